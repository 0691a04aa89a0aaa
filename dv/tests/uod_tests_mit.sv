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
    // A row is hot, and the alert rises, at T - 2r (interface specification,
    // section 11.2), with blast radius 2 here.
    if (acts != THRESHOLD - 4)
      check_fail($sformatf("alert after %0d activations, expected at the %0dth", acts, THRESHOLD - 4));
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

    // Seeds three to six rows apart, their neighbours already at T-1 in part
    // of the banks (the design review's adversarial start)
    for (int b = 0; b < 32; b++)
      for (int s = 0; s < 4; s++) begin
        if (s == 0) seeds[b][s] = 100 + 40 * (b % 8) + $urandom % 16;
        else        seeds[b][s] = seeds[b][s - 1] + 3 + $urandom % 4;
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

  // Activate and precharge one row count times, host spacing kept
  task automatic hammer_row(int bank, int row, int count);
    for (int i = 0; i < count; i++) begin
      u_host.act(3'(bank / 4), 2'(bank % 4), 17'(row));
      u_host.pre(3'(bank / 4), 2'(bank % 4));
    end
  endtask

  // Lane B ACTs of a bank since a cycle, in order
  task automatic lane_b_acts(int bank, longint first, longint last, output int rows [$]);
    rows.delete();
    for (int i = 0; i < u_array.lane_b_cycle.size(); i++)
      if (u_array.lane_b_cycle[i] >= first && u_array.lane_b_cycle[i] < last && u_array.lane_b_bank[i] == 5'(bank) &&
          u_array.lane_b_op[i] == UOD_AOP_ACT)
        rows.push_back(int'(u_array.lane_b_row[i]));
  endtask

  // Check one mitigation step: victims at distance 1 and 2, then the row
  task automatic check_step(int bank, int row, longint first, longint last, string where);
    int rows [$];
    int victims;
    lane_b_acts(bank, first, last, rows);
    victims = 0;
    foreach (rows[i]) begin
      if (rows[i] == row) begin
        if (victims != 4) check_fail($sformatf("%s: row %0d reset after %0d victims", where, row, victims));
        return;
      end
      if (rows[i] - row >= -2 && rows[i] - row <= 2) victims++;
      else check_fail($sformatf("%s: lane B ACT of row %0d in bank %0d is no victim of row %0d", where, rows[i], bank, row));
    end
    check_fail($sformatf("%s: no mitigation of row %0d in bank %0d (%0d lane B ACTs)", where, row, bank, rows.size()));
  endtask

  // --------------------------------------------------------------------------
  // Counter parity errors on a tracked row above T and on an untracked row
  // (DR-4)
  // --------------------------------------------------------------------------
  task automatic test_mit_parity();
    localparam int THRESHOLD = 48;
    localparam int BANK      = 2;
    localparam int ROW_A     = 400;
    localparam int ROW_C     = 700;
    bit [31:0] errors_before;
    bit [31:0] errors_after;
    bit [11:0] field;
    longint    since;

    start_block(6);
    set_threshold(THRESHOLD, 1'b1);
    u_host.backoff_enable = 0;
    u_host.regr_n(UOD_REG_ACT_PERRCNT, 2, errors_before);

    // Row A tracked at T+4, then a field with bad parity
    u_array.preset_count(5'(BANK), 18'(ROW_A), THRESHOLD - 1);
    hammer_row(BANK, ROW_A, 5);
    repeat (8) @(posedge clk);
    if (alert !== 1'b1) check_fail("no alert with row A over T");
    field = u_array.field_peek(5'(BANK), 18'(ROW_A));
    if (field != u_array.make_field(THRESHOLD + 4)) check_fail($sformatf("row A field %h, expected count %0d", field, THRESHOLD + 4));
    u_array.field_poke(5'(BANK), 18'(ROW_A), field ^ 12'h800);
    hammer_row(BANK, ROW_A, 1);
    repeat (8) @(posedge clk);
    field = u_array.field_peek(5'(BANK), 18'(ROW_A));
    if (field != u_array.make_field(THRESHOLD + 5))
      check_fail($sformatf("row A field %h after a parity error, expected the tracked count plus one, %0d", field, THRESHOLD + 5));

    // Row C never activated, field with bad parity
    u_array.field_poke(5'(BANK), 18'(ROW_C), 12'h800);
    hammer_row(BANK, ROW_C, 1);
    repeat (8) @(posedge clk);
    field = u_array.field_peek(5'(BANK), 18'(ROW_C));
    if (field != u_array.make_field(THRESHOLD + 1))
      check_fail($sformatf("row C field %h after a parity error, expected T plus one, %0d", field, THRESHOLD + 1));
    u_host.regr_n(UOD_REG_ACT_PERRCNT, 2, errors_after);
    if (errors_after != errors_before + 2)
      check_fail($sformatf("ACT_PERRCNT went from %0d to %0d, expected two more", errors_before, errors_after));

    // Highest first: A, then C
    since = cycle;
    u_host.rfm(3'(BANK / 4), 2'(BANK % 4));
    repeat (UOD_TRFM_RST + 10) @(posedge clk);
    check_step(BANK, ROW_A, since, cycle, "first RFM");
    since = cycle;
    u_host.rfm(3'(BANK / 4), 2'(BANK % 4));
    repeat (UOD_TRFM_RST + 10) @(posedge clk);
    check_step(BANK, ROW_C, since, cycle, "second RFM");
    $display("METRIC max_over_T %0d", u_array.max_true_count - THRESHOLD);
  endtask

  // --------------------------------------------------------------------------
  // RFM and ECSM at their floor length with radius 2, host commands to the
  // bank in the first cycle after (DR-8)
  // --------------------------------------------------------------------------
  task automatic test_rfm_floor();
    localparam int THRESHOLD = 48;
    longint start;
    bit [7:0] data;

    start_block(6);
    set_threshold(THRESHOLD, 1'b1);
    u_host.backoff_enable = 0;
    u_host.regw_n(UOD_REG_T_RFM, 2, 32'(UOD_TRFM_MIN));
    u_host.regw_n(UOD_REG_T_ECSM, 2, 32'(UOD_TECSM_MIN));

    // RFM
    u_array.preset_count(5'd9, 18'd500, THRESHOLD - 1);
    hammer_row(9, 500, 1);
    u_host.rfm(3'd2, 2'd1);
    start = u_host.last_cycle;
    early_row(UOD_ROP_ACT, 9, 17'd501, start, UOD_TRFM_MIN);
    if (!u_host.last_executed) check_fail("ACT in the first cycle after the RFM slot not executed in the model");
    check_step(9, 500, start, start + UOD_TRFM_MIN, "RFM at its floor");
    repeat (20) @(posedge clk);
    u_host.pre(3'd2, 2'd1);

    // ECSM with the ECS bank pending: a mitigation step instead of a codeword
    u_host.regw(UOD_REG_ECS_CTL, {6'd0, UOD_ECS_MANUAL});
    u_host.regw_n(UOD_REG_ECS_POS, 4, {4'd0, 17'd0, 5'd12, 6'd0});
    u_array.preset_count(5'd12, 18'd800, THRESHOLD - 1);
    hammer_row(12, 800, 1);
    u_host.ecs_manual();
    start = u_host.last_cycle;
    early_row(UOD_ROP_ACT, 12, 17'd801, start, UOD_TECSM_MIN);
    check_step(12, 800, start, start + UOD_TECSM_MIN, "ECSM at its floor");
    repeat (20) @(posedge clk);
    u_host.pre(3'd3, 2'd0);
    check_viol(6'h00, "host commands right after floor-length slots");
    u_host.regw(UOD_REG_ECS_CTL, 8'd0);
  endtask

  // --------------------------------------------------------------------------
  // Alerts on two banks with overlapping back-off
  // --------------------------------------------------------------------------
  task automatic test_alert_two_banks();
    localparam int THRESHOLD = 40;
    bit [31:0] pending;
    bit [7:0]  data;

    start_block(6);
    set_threshold(THRESHOLD, 1'b1);
    u_host.backoff_enable = 1;
    u_array.preset_count(5'd3, 18'd200, THRESHOLD - 2);
    u_array.preset_count(5'd28, 18'd210, THRESHOLD - 2);
    for (int i = 0; i < 12; i++) begin
      fork
        begin
          u_host.act(3'd0, 2'd3, 17'd200);
          u_host.act(3'd7, 2'd0, 17'd210);
        end
      join
      u_host.pre(3'd0, 2'd3);
      u_host.pre(3'd7, 2'd0);
      if (i == 3) begin
        u_host.regr_n(UOD_REG_MIT_PEND, 4, pending);
        u_alert.pending_seen(pending);
        if (pending != 32'h1000_0008) check_fail($sformatf("MIT_PEND %h, expected banks 3 and 28", pending));
      end
    end
    if (alert === 1'b1) u_host.service_alert();
    u_host.regr_n(UOD_REG_MIT_PEND, 4, pending);
    if (pending != 0) check_fail($sformatf("MIT_PEND %h after the alert fell", pending));
    u_host.regr(UOD_REG_VIOL, data);
    if (data[UOD_VIOL_BACKOFF]) check_fail("back-off violation by a compliant host");
    $display("METRIC max_over_T %0d", u_array.max_true_count - THRESHOLD);
  endtask

  // --------------------------------------------------------------------------
  // A row at T+8 is not opened again by ECS, REFAB or the mitigation itself
  // before its victims are refreshed (DR-3)
  // --------------------------------------------------------------------------
  task automatic test_t8_ecs_cursor();
    localparam int THRESHOLD = 48;
    localparam int BANK      = 6;
    localparam int ROW       = 640;
    longint since;

    start_block(6);
    set_threshold(THRESHOLD, 1'b1);
    u_host.backoff_enable = 0;
    u_host.regw(UOD_REG_ECS_CTL, {6'd0, UOD_ECS_MANUAL});
    u_host.regw_n(UOD_REG_ECS_POS, 4, {4'd0, 17'(ROW), 5'(BANK), 6'd0});

    // The ACT that reaches T, then the eight back-off ACTs of a compliant host
    u_array.preset_count(5'(BANK), 18'(ROW), THRESHOLD - 1);
    hammer_row(BANK, ROW, 9);
    if (u_array.true_count(5'(BANK), 18'(ROW), 2) != THRESHOLD + 8)
      check_fail($sformatf("row at %0d activations, expected T+8", u_array.true_count(5'(BANK), 18'(ROW), 2)));

    since = cycle;
    u_host.ecs_manual();
    repeat (UOD_TECSM_RST + 5) @(posedge clk);
    u_host.ref_ab();
    repeat (UOD_TRFCAB_RST + 5) @(posedge clk);
    u_host.rfm(3'(BANK / 4), 2'(BANK % 4));
    repeat (UOD_TRFM_RST + 5) @(posedge clk);
    check_step(BANK, ROW, since, cycle, "mitigation of a row at T+8");
    $display("METRIC max_over_T %0d", u_array.max_true_count - THRESHOLD);
    u_host.regw(UOD_REG_ECS_CTL, 8'd0);
  endtask

  // --------------------------------------------------------------------------
  // Back-off violation: a ninth host ACT in one bank while the alert is high
  // is flagged and executed
  // --------------------------------------------------------------------------
  task automatic test_backoff_violation();
    localparam int THRESHOLD = 48;
    bit [7:0] data;

    start_block(6);
    set_threshold(THRESHOLD, 1'b1);
    u_host.backoff_enable = 0;
    u_host.regw_n(UOD_REG_MIT_HOLD, 2, 32'd4000);
    u_alert.hold = 4000;
    u_array.preset_count(5'd13, 18'd260, THRESHOLD - 1);
    hammer_row(13, 260, 1);
    repeat (12) @(posedge clk);
    if (alert !== 1'b1) check_fail("no alert after the ACT that reached T");

    // Eight ACTs on other rows of the bank are within the limit
    for (int i = 0; i < 8; i++) hammer_row(13, 300 + 4 * i, 1);
    check_viol(6'h00, "eight ACTs in back-off");
    if (alert !== 1'b1) check_fail("alert fell during the back-off ACTs");
    u_host.act(3'd3, 2'd1, 17'd340);
    if (!u_host.last_executed) check_fail("the ninth back-off ACT was not executed in the model");
    u_host.pre(3'd3, 2'd1);
    check_viol(6'h10, "a ninth ACT in back-off");
    u_host.regr(UOD_REG_VIOL_FCLASS, data);
    u_host.regr(UOD_REG_VIOL_FBANK, data);
    clear_viol();
    u_host.service_alert();
  endtask
