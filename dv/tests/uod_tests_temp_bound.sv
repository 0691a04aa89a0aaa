// ============================================================================
// uod_tests_temp_bound.sv : activation bound under scaled thresholds
// ============================================================================

  // --------------------------------------------------------------------------
  // Effective thresholds and the set in force
  // --------------------------------------------------------------------------
  function automatic int bound_t_eff(int threshold, int scale, int radius);
    int product;
    product = threshold * (scale + 1) / 16;
    return (product > 10 + 4 * radius) ? product : 10 + 4 * radius;
  endfunction

  function automatic int bound_p_eff(int threshold, int pthreshold, int scale, int radius);
    int hot;
    int window;
    int scaled;
    hot    = bound_t_eff(threshold, scale, radius) - 2 * radius;
    window = threshold - 2 * radius - pthreshold;
    if (window < 0) window = 0;
    scaled = window * (scale + 1) / 16;
    if (window >= 1 && scaled == 0) scaled = 1;
    return (hot > scaled) ? hot - scaled : 0;
  endfunction

  // Software range with its scale
  task automatic bound_use_range(int range, int scale);
    u_host.regw(UOD_REG_TEMP_SCALE0 + 8'(range), 8'(scale));
    u_host.regw(UOD_REG_TEMP_CTL, 8'(1 << UOD_TEMP_CTL_FORCE) | 8'(range));
  endtask

  // TEMP_STAT must show the expected set in force with no rise waiting. A
  // negative p leaves the proactive threshold unchecked.
  task automatic bound_expect_set(int t_eff, int p, string where);
    bit [39:0] stat;
    bit [ 7:0] data;
    repeat (8) @(posedge clk);
    for (int i = 0; i < UOD_TEMP_STAT_BYTES; i++) begin
      u_host.regr(UOD_REG_TEMP_STAT + 8'(i), data);
      stat[8*i+:8] = data;
    end
    if (int'(stat[UOD_TEMP_F_TEFF+:11]) != t_eff)
      check_fail($sformatf("%s: T_eff in force %0d, expected %0d", where, stat[UOD_TEMP_F_TEFF+:11], t_eff));
    if (p >= 0 && int'(stat[UOD_TEMP_F_PTHR+:11]) != p)
      check_fail($sformatf("%s: proactive threshold in force %0d, expected %0d", where, stat[UOD_TEMP_F_PTHR+:11], p));
    if (stat[UOD_TEMP_F_RISE]) check_fail($sformatf("%s: a rise is still waiting", where));
  endtask

  // The monitors follow the threshold in force
  function automatic void bound_mirror(int t_eff, int radius);
    u_alert.threshold        = t_eff;
    u_array.hammer_threshold = t_eff;
    u_array.hammer_radius    = radius;
  endfunction

  // Overflow flag and count, then both cleared
  task automatic bound_overflow(output bit flag, output int count);
    bit [ 7:0] stat;
    bit [31:0] value;
    u_host.regr(UOD_REG_MIT_STAT, stat);
    u_host.regr_n(UOD_REG_MIT_OVFCNT, 2, value);
    flag  = stat[UOD_MIT_STAT_OVF];
    count = int'(value[15:0]);
    u_host.regw(UOD_REG_MIT_STAT, 8'(1 << UOD_MIT_STAT_OVF));
    u_host.regw(UOD_REG_MIT_CMD, 8'(1 << UOD_MIT_CMD_CLRCNT));
    repeat (4) @(posedge clk);
  endtask

  // A row prepared at a count and left untracked, or activated once from one
  // below so that its bank's table holds it
  task automatic bound_prepare(int bank, int row, int count, bit tracked);
    if (!tracked) u_array.preset_count(5'(bank), 18'(row), count);
    else begin
      u_array.preset_count(5'(bank), 18'(row), count - 1);
      hammer_row(bank, row, 1);
    end
  endtask

  // --------------------------------------------------------------------------
  // T_eff + 8 under many-sided hammering on all 32 banks, at the floor scale
  // and at scale 7 (+radius=1 or 2)
  // --------------------------------------------------------------------------
  task automatic test_temp_bound_scales();
    localparam int THRESHOLD = 64;
    localparam int SEEDS     = 4;
    int       scales [2];
    int       first;
    int       last = 1;
    int       radius;
    int       t_eff;
    int       rises;
    int       rows [32][SEEDS];
    bit       flag;
    int       count;
    bit [7:0] data;

    if (!$value$plusargs("radius=%d", radius)) radius = 2;
    // One scale a run keeps each run short enough for the regression
    if (!$value$plusargs("scale_phase=%d", first)) first = 0;
    else last = first;
    scales[0] = 1;
    scales[1] = 7;
    start_block(7);
    u_ref.viol_care = 6'h1F;
    set_threshold(THRESHOLD, radius == 2);
    u_host.backoff_enable = 1;

    // The floor first, so that the second scale is a rise and no row carries
    // a count from a higher threshold into a lower one
    for (int phase = first; phase <= last; phase++) begin
      t_eff = bound_t_eff(THRESHOLD, scales[phase], radius);
      if (phase == 0 && t_eff != 10 + 4 * radius) $fatal(1, "tb: scale %0d misses the floor", scales[phase]);
      bound_use_range(phase + 1, scales[phase]);
      bound_expect_set(t_eff, -1, $sformatf("scale %0d", scales[phase]));
      bound_mirror(t_eff, radius);
      u_array.max_true_count = 0;
      rises = u_alert.rises;

      // Aggressors three to six rows apart, with their victims at T_eff - 1
      // in the odd banks
      for (int b = 0; b < 32; b++)
        for (int s = 0; s < SEEDS; s++) begin
          rows[b][s] = (s == 0) ? 100 + 1000 * phase + 40 * (b % 8) + $urandom % 16 : rows[b][s-1] + 3 + $urandom % 4;
          for (int d = -2; d <= 2; d++)
            if (b % 2 == 1 && d != 0) u_array.preset_count(5'(b), 18'(rows[b][s] + d), t_eff - 1);
        end

      for (int round = 0; round < 2 * t_eff + 4; round++) begin
        for (int s = 0; s < SEEDS; s++) begin
          for (int b = 0; b < 32; b++) u_host.act(3'(b / 4), 2'(b % 4), 17'(rows[b][s]));
          for (int b = 0; b < 32; b++) u_host.pre(3'(b / 4), 2'(b % 4));
        end
        if (round % 16 == 15) begin
          u_host.prea();
          u_host.ref_ab();
        end
      end
      if (alert === 1'b1) u_host.service_alert();

      $display("tb: radius %0d scale %0d T_eff %0d: most activations %0d, bound T_eff + 8 = %0d, %0d alerts", radius,
               scales[phase], t_eff, u_array.max_true_count, t_eff + 8, u_alert.rises - rises);
      if (u_array.max_true_count > t_eff + 8)
        check_fail($sformatf("scale %0d: %0d activations, over T_eff + 8 = %0d", scales[phase],
                             u_array.max_true_count, t_eff + 8));
      if (u_array.max_true_count < t_eff - 2 * radius)
        check_fail($sformatf("scale %0d: no row reached the hot threshold", scales[phase]));
      if (u_alert.rises == rises) check_fail($sformatf("scale %0d: hammering never raised the alert", scales[phase]));
      bound_overflow(flag, count);
      if (flag || count != 0) check_fail($sformatf("scale %0d: overflow flag %0d, count %0d", scales[phase], flag, count));
      u_host.regr(UOD_REG_VIOL, data);
      if (data[UOD_VIOL_BACKOFF]) check_fail("back-off violation by a compliant host");
    end
  endtask

  // --------------------------------------------------------------------------
  // Worst case across a lowering from 200 to 100 with radius 2, in one bank
  // --------------------------------------------------------------------------
  localparam int BOUND_T1   = 200;
  localparam int BOUND_T2   = 100;
  localparam int BOUND_R    = 2;
  localparam int BOUND_B    = 8;
  localparam int BOUND_E    = 12;
  localparam int BOUND_L    = 6;
  localparam int BOUND_BANK = 5;

  // Rows eight apart, so that no step touches another prepared row
  function automatic int bound_row(int group, int index);
    return 200 + 400 * group + 8 * index;
  endfunction

  // Measured maxima against the bounds of the interface specification,
  // section 15.5. The lowering's own episode must leave the count alone.
  task automatic bound_judge(string where, int tracked_max, int other_max, int other_bound, int overflows,
                             int later_overflows);
    int       worst;
    bit [7:0] data;
    worst = u_array.max_true_count;
    $display("tb: %s: rows tracked at the lowering %0d (bound T1 + B = %0d)", where, tracked_max,
             BOUND_T1 + BOUND_B);
    $display("tb: %s: rows untracked at the lowering %0d (bound %0d)", where, other_max, other_bound);
    $display("tb: %s: any row %0d, bound T1 + 2B + 2r = %0d, T1 + B + V = %0d with %0d overflows", where, worst,
             BOUND_T1 + 2 * BOUND_B + 2 * BOUND_R, BOUND_T1 + BOUND_B + overflows, overflows);
    if (tracked_max > BOUND_T1 + BOUND_B)
      check_fail($sformatf("%s: a row tracked at the lowering reached %0d", where, tracked_max));
    if (other_max > other_bound)
      check_fail($sformatf("%s: a row untracked at the lowering reached %0d, bound %0d", where, other_max, other_bound));
    if (worst > BOUND_T1 + 2 * BOUND_B + 2 * BOUND_R || worst > BOUND_T1 + BOUND_B + overflows)
      check_fail($sformatf("%s: %0d activations, over the derived bound", where, worst));
    if (later_overflows != 0)
      check_fail($sformatf("%s: %0d overflows after the episode of the lowering", where, later_overflows));
    u_host.regr(UOD_REG_VIOL, data);
    if (data[UOD_VIOL_BACKOFF]) check_fail($sformatf("%s: back-off violation by a compliant host", where));
  endtask

  // Twelve rows tracked at one below H1
  task automatic bound_fill_table(int group);
    for (int i = 0; i < BOUND_E; i++)
      bound_prepare(BOUND_BANK, bound_row(group, i), BOUND_T1 - 2 * BOUND_R - 1, 1'b1);
    repeat (12) @(posedge clk);
    if (alert === 1'b1) check_fail("alert with every row below H1");
  endtask

  // End of the episode of a lowering. The table rows keep their counts, and
  // exactly the B - L host ACTs that came after the list filled overflow.
  task automatic bound_end_episode(string where, int group, output int tracked_max, output int overflows);
    bit flag;
    tracked_max = 0;
    for (int i = 0; i < BOUND_E; i++)
      if (u_array.true_count(5'(BOUND_BANK), 18'(bound_row(group, i)), BOUND_R) > tracked_max)
        tracked_max = u_array.true_count(5'(BOUND_BANK), 18'(bound_row(group, i)), BOUND_R);
    bound_overflow(flag, overflows);
    if (!flag || overflows != BOUND_B - BOUND_L)
      check_fail($sformatf("%s: overflow flag %0d, count %0d, expected set and %0d", where, flag, overflows,
                           BOUND_B - BOUND_L));
    u_host.service_alert();
  endtask

  // The host may send a last RFM just before the alert falls. With nothing
  // pending it mitigates the highest entry, so a later step is checked only
  // after that slot has ended.
  task automatic bound_slot_drain();
    repeat (UOD_TRFM_RST + 10) @(posedge clk);
  endtask

  task automatic bound_expect_alert(string where);
    repeat (12) @(posedge clk);
    if (alert !== 1'b1) check_fail($sformatf("%s: no alert after the lowering", where));
  endtask

  task automatic test_temp_lowering_worst();
    localparam int HOT1 = BOUND_T1 - 2 * BOUND_R;
    localparam int HOT2 = BOUND_T2 - 2 * BOUND_R;
    int     scale_low;
    int     extra;
    int     last;
    int     tracked_max;
    int     other_max;
    int     overflows;
    int     later;
    bit     flag;
    longint since;

    scale_low = BOUND_T2 * 16 / BOUND_T1 - 1;
    if (bound_t_eff(BOUND_T1, scale_low, BOUND_R) != BOUND_T2) $fatal(1, "tb: scale %0d does not give T2", scale_low);
    start_block(7);
    u_ref.viol_care = 6'h1F;
    set_threshold(BOUND_T1, 1'b1);
    u_array.hammer_check  = 0;
    u_host.backoff_enable = 1;
    bound_use_range(0, 15);
    u_host.regw(UOD_REG_TEMP_SCALE0 + 8'd3, 8'(scale_low));
    bound_expect_set(BOUND_T1, -1, "before the first lowering");
    bound_mirror(BOUND_T1, BOUND_R);

    // ------------------------------------------------------------------------
    // Twelve tracked rows and a thirteenth untracked one at HOT1 - 1, six more
    // untracked rows above HOT2, a lowering by TEMP_SCALE0, six back-off ACTs
    // that take the list and two onto the thirteenth row
    // ------------------------------------------------------------------------
    bound_fill_table(0);
    last = bound_row(1, 0);
    bound_prepare(BOUND_BANK, last, HOT1 - 1, 1'b0);
    for (int i = 0; i < BOUND_L; i++) bound_prepare(BOUND_BANK, bound_row(2, i), 150, 1'b0);
    bound_overflow(flag, overflows);

    u_host.regw(UOD_REG_TEMP_SCALE0, 8'(scale_low));
    bound_mirror(BOUND_T2, BOUND_R);
    bound_expect_alert("TEMP_SCALE0");
    bound_expect_set(BOUND_T2, -1, "after the lowering by TEMP_SCALE0");
    for (int i = 0; i < BOUND_L; i++) hammer_row(BOUND_BANK, bound_row(2, i), 1);
    hammer_row(BOUND_BANK, last, BOUND_B - BOUND_L);
    bound_end_episode("TS-1", 0, tracked_max, overflows);
    if (u_array.true_count(5'(BOUND_BANK), 18'(last), BOUND_R) != HOT1 - 1 + BOUND_B - BOUND_L)
      check_fail($sformatf("TS-1: the thirteenth row holds %0d after the episode, expected %0d untracked",
                           u_array.true_count(5'(BOUND_BANK), 18'(last), BOUND_R), HOT1 - 1 + BOUND_B - BOUND_L));

    // Its later episode: the ACT that tracks it and eight back-off ACTs
    bound_slot_drain();
    since = cycle;
    hammer_row(BOUND_BANK, last, 1 + BOUND_B);
    other_max = u_array.true_count(5'(BOUND_BANK), 18'(last), BOUND_R);
    u_host.service_alert();
    check_step(BOUND_BANK, last, since, cycle, "later episode of the thirteenth row");
    bound_overflow(flag, later);
    bound_judge("TS-1", tracked_max, other_max, BOUND_T1 + 2 * BOUND_B + 2 * BOUND_R, overflows, later);

    // ------------------------------------------------------------------------
    // Twelve tracked rows at HOT1 - 1, a rise back to T1 and a lowering by the
    // software range, eight back-off ACTs onto new rows at HOT2 - 1
    // ------------------------------------------------------------------------
    u_host.regw(UOD_REG_TEMP_SCALE0, 8'd15);
    bound_expect_set(BOUND_T1, -1, "after the rise");
    bound_mirror(BOUND_T1, BOUND_R);
    u_array.max_true_count = 0;
    bound_fill_table(3);
    for (int i = 0; i < BOUND_B; i++) bound_prepare(BOUND_BANK, bound_row(4, i), HOT2 - 1, 1'b0);
    bound_overflow(flag, overflows);

    u_host.regw(UOD_REG_TEMP_CTL, 8'(1 << UOD_TEMP_CTL_FORCE) | 8'd3);
    bound_mirror(BOUND_T2, BOUND_R);
    bound_expect_alert("TEMP_CTL");
    bound_expect_set(BOUND_T2, -1, "after the lowering by the software range");
    for (int i = 0; i < BOUND_B; i++) hammer_row(BOUND_BANK, bound_row(4, i), 1);
    bound_end_episode("new rows", 3, tracked_max, overflows);

    // The two rows left untracked, each tracked at its next ACT
    other_max = 0;
    for (int i = BOUND_L; i < BOUND_B; i++) begin
      bound_slot_drain();
      since = cycle;
      extra = (i == BOUND_B - 1) ? BOUND_B : 0;
      hammer_row(BOUND_BANK, bound_row(4, i), 1 + extra);
      if (u_array.true_count(5'(BOUND_BANK), 18'(bound_row(4, i)), BOUND_R) > other_max)
        other_max = u_array.true_count(5'(BOUND_BANK), 18'(bound_row(4, i)), BOUND_R);
      u_host.service_alert();
      check_step(BOUND_BANK, bound_row(4, i), since, cycle, "later episode of a new row");
    end
    bound_overflow(flag, later);
    bound_judge("new rows", tracked_max, other_max, BOUND_T1 + BOUND_B + overflows, overflows, later);
  endtask

  // --------------------------------------------------------------------------
  // Proactive steps in the scaled window (TS-2): MIT_THR 64, MIT_PTHR 56,
  // radius 2, at scale 3 and then scale 7
  // --------------------------------------------------------------------------
  task automatic test_temp_proactive();
    localparam int THRESHOLD  = 64;
    localparam int PTHRESHOLD = 56;
    localparam int RADIUS     = 2;
    int     scales [2];
    int     t_eff;
    int     p;
    int     bank_in;
    int     bank_below;
    int     row;
    int     rises;
    int     rows [$];
    longint since;

    scales[0] = 3;
    scales[1] = 7;
    start_block(6);
    set_threshold(THRESHOLD, 1'b1);
    u_host.regw_n(UOD_REG_MIT_PTHR, 2, 32'(PTHRESHOLD));
    u_host.backoff_enable = 0;

    for (int phase = 0; phase < 2; phase++) begin
      t_eff      = bound_t_eff(THRESHOLD, scales[phase], RADIUS);
      p          = bound_p_eff(THRESHOLD, PTHRESHOLD, scales[phase], RADIUS);
      bank_in    = 4 + 8 * phase;
      bank_below = 5 + 8 * phase;
      row        = 300 + 40 * phase;
      if (p >= t_eff - 2 * RADIUS) $fatal(1, "tb: empty proactive window at scale %0d", scales[phase]);
      bound_use_range(phase + 1, scales[phase]);
      bound_expect_set(t_eff, p, $sformatf("scale %0d", scales[phase]));
      bound_mirror(t_eff, RADIUS);
      rises = u_alert.rises;

      // One row at P and one at P - 1 in another bank, both tracked
      bound_prepare(bank_in, row, p, 1'b1);
      bound_prepare(bank_below, row, p - 1, 1'b1);
      repeat (12) @(posedge clk);

      since = cycle;
      u_host.prea();
      u_host.ref_ab();
      repeat (UOD_TRFCAB_RST + 10) @(posedge clk);
      check_step(bank_in, row, since, cycle, $sformatf("proactive step at scale %0d", scales[phase]));
      if (u_array.field_peek(5'(bank_in), 18'(row)) != u_array.make_field(1))
        check_fail($sformatf("scale %0d: counter field %h after the proactive step, expected count 1", scales[phase],
                             u_array.field_peek(5'(bank_in), 18'(row))));
      lane_b_acts(bank_below, since, cycle, rows);
      if (rows.size() != 0)
        check_fail($sformatf("scale %0d: %0d lane B ACTs in a bank whose highest entry is P - 1", scales[phase],
                             rows.size()));
      if (u_alert.rises != rises || alert !== 1'b0)
        check_fail($sformatf("scale %0d: alert raised for rows below the hot threshold", scales[phase]));
      $display("tb: scale %0d T_eff %0d H %0d P %0d: rows at P and P - 1 checked", scales[phase],
               t_eff, t_eff - 2 * RADIUS, p);
    end
  endtask
