// ============================================================================
// uod_tests_mit.sv : activation counting, alert and victim refresh
// ============================================================================

  task automatic set_threshold(int threshold, bit radius2);
    u_host.regw(UOD_REG_MIT_THR, 8'(threshold));
    u_host.regw(UOD_REG_MIT_THR + 1, 8'(threshold >> 8));
    u_host.regw(UOD_REG_MIT_CTL, {7'd0, radius2});
    u_alert.threshold        = threshold;
    u_array.hammer_threshold = threshold;
    u_array.hammer_radius    = radius2 ? 2 : 1;
    u_array.hammer_check     = 1;
    u_array.clear_hammer();
  endtask

  // --------------------------------------------------------------------------
  // Alert and RFM on bank 5 (the requirement's example)
  // --------------------------------------------------------------------------
  task automatic test_alert_rfm_bank5();
    localparam int THRESHOLD = 48;
    localparam int ROW       = 300;
    int        acts;
    int        victims_seen;
    bit        reset_seen;
    longint    rfm_cycle;
    longint    wait_start;
    bit [31:0] pending;
    bit [11:0] victim_before [5];

    start_block(6);
    set_threshold(THRESHOLD, 1'b1);
    u_host.backoff_enable = 0;
    for (int d = -2; d <= 2; d++) victim_before[d + 2] = u_array.field_peek(5'd5, 18'(ROW + d));

    acts = 0;
    while (alert !== 1'b1 && acts < 4 * THRESHOLD) begin
      u_host.act(3'd1, 2'd1, 17'(ROW));
      acts++;
      repeat (12) @(posedge clk);
      #0.2ns;
      u_host.pre(3'd1, 2'd1);
    end
    $display("tb: alert after %0d activations of row %0d, T is %0d, counter field %h", acts, ROW, THRESHOLD,
             u_array.field_peek(5'd5, 18'(ROW)));
    if (acts != THRESHOLD) check_fail($sformatf("alert after %0d activations, expected at the %0dth", acts, THRESHOLD));
    u_host.regr_n(UOD_REG_MIT_PEND, 4, pending);
    u_alert.pending_seen(pending);
    if (pending != 32'h20) check_fail($sformatf("MIT_PEND %h, expected bank 5 alone", pending));

    rfm_cycle = cycle;
    u_host.rfm(3'd1, 2'd1);
    repeat (UOD_TRFM_RST + 20) @(posedge clk);
    #0.2ns;

    // Victims at distance 1 and 2 first, then the aggressor
    victims_seen = 0;
    reset_seen   = 0;
    for (int i = 0; i < u_array.lane_b_cycle.size(); i++) begin
      int d;
      if (u_array.lane_b_cycle[i] < rfm_cycle || u_array.lane_b_op[i] != UOD_AOP_ACT) continue;
      if (u_array.lane_b_bank[i] != 5'd5) check_fail($sformatf("lane B ACT in bank %0d during an RFM of bank 5", u_array.lane_b_bank[i]));
      d = int'(u_array.lane_b_row[i]) - ROW;
      if (d == 0) reset_seen = 1;
      else if (d >= -2 && d <= 2) begin
        victims_seen++;
        if (reset_seen) check_fail($sformatf("victim %0d refreshed after the aggressor's counter reset", d));
      end else check_fail($sformatf("lane B ACT of row %0d is no victim of row %0d", u_array.lane_b_row[i], ROW));
    end
    if (victims_seen != 4) check_fail($sformatf("%0d victims refreshed, expected 4", victims_seen));
    if (!reset_seen) check_fail("aggressor counter not reset");
    if (u_array.field_peek(5'd5, 18'(ROW)) != u_array.make_field(1))
      check_fail($sformatf("aggressor counter field %h after mitigation, expected count 1", u_array.field_peek(5'd5, 18'(ROW))));
    for (int d = -2; d <= 2; d++)
      if (d != 0 && u_array.field_peek(5'd5, 18'(ROW + d)) != u_array.make_field(victim_before[d + 2][10:0] + 1))
        check_fail($sformatf("victim %0d counter field %h, its own refresh was not counted", d, u_array.field_peek(5'd5, 18'(ROW + d))));

    // Alert falls once nothing is pending
    wait_start = cycle;
    while (alert === 1'b1 && cycle - wait_start < 2000) @(posedge clk);
    if (alert === 1'b1) check_fail($sformatf("alert still high %0d cycles after the RFM", cycle - wait_start));
    u_host.regr_n(UOD_REG_MIT_PEND, 4, pending);
    if (pending != 0) check_fail($sformatf("MIT_PEND %h after the alert fell", pending));
    u_host.regr(UOD_REG_MIT_STAT, pending[7:0]);
    $display("METRIC max_over_T %0d", u_array.max_true_count - THRESHOLD);
  endtask

  // --------------------------------------------------------------------------
  // Many-sided hammering on all 32 banks with a compliant host (T+8)
  // --------------------------------------------------------------------------
  task automatic test_hammer_t8();
    localparam int THRESHOLD = 40;
    int        rounds;
    int        seeds [32][4];
    bit [7:0]  data;

    start_block(7);
    u_ref.viol_care = 6'h1F;
    set_threshold(THRESHOLD, 1'b1);
    u_host.backoff_enable = 1;

    // Seeds spaced five rows apart, their neighbours already at T-1 in part
    // of the banks (the design review's adversarial start)
    for (int b = 0; b < 32; b++)
      for (int s = 0; s < 4; s++) begin
        seeds[b][s] = 100 + 5 * s + 40 * (b % 8);
        if (b % 2 == 1)
          for (int d = -2; d <= 2; d++)
            if (d != 0) u_array.preset_count(5'(b), 18'(seeds[b][s] + d), THRESHOLD - 1);
      end

    for (rounds = 0; rounds < 3 * THRESHOLD; rounds++) begin
      for (int s = 0; s < 4; s++) begin
        for (int b = 0; b < 32; b++) u_host.act(3'(b / 4), 2'(b % 4), 17'(seeds[b][s]));
        for (int b = 0; b < 32; b++) u_host.pre(3'(b / 4), 2'(b % 4));
      end
      if (rounds % 16 == 15) begin
        u_host.prea();
        u_host.ref_ab();
      end
    end
    if (alert === 1'b1) u_host.service_alert();
    u_host.regr(UOD_REG_MIT_STAT, data);
    if (data[UOD_MIT_STAT_OVF]) check_fail("aggressor table or pending list overflow");
    u_host.regr(UOD_REG_VIOL, data);
    if (data[UOD_VIOL_BACKOFF]) check_fail("back-off violation by a compliant host");
    $display("tb: %0d alerts, %0d RFM, most back-off ACTs in one bank %0d", u_alert.rises, u_host.rfm_sent,
             u_alert.max_backoff);
    $display("METRIC max_over_T %0d", u_array.max_true_count - THRESHOLD);
    if (u_alert.rises == 0) check_fail("hammering never raised the alert");
  endtask
