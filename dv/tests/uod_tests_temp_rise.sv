// ============================================================================
// uod_tests_temp_rise.sv : a rise of the hot threshold across a host ACT that
// makes a row hot
// ============================================================================

  // ==========================================================================
  // Common steps
  // ==========================================================================
  // MIT_THR 200 with radius 1 gives H 198, lowered to T_eff 150 and H 148 by
  // TEMP_SCALE0 11 or by MIT_THR 150. The row is preset to 148, so its host
  // ACT takes it to 149: hot under H 148, cold under H 198, and below T_eff
  // 150, so the alert monitor expects no alert of its own either way.
  localparam int RISE_T_HIGH  = 200;
  localparam int RISE_T_LOW   = 150;
  localparam int RISE_SCALE   = 11;
  localparam int RISE_RADIUS  = 1;
  localparam int RISE_H_HIGH  = RISE_T_HIGH - 2 * RISE_RADIUS;
  localparam int RISE_H_LOW   = RISE_T_LOW - 2 * RISE_RADIUS;
  localparam int RISE_PRESET  = RISE_H_LOW;
  localparam int RISE_BANK    = 5;
  // Rows of the counter sweep of start_block(6), groups 0 to 63
  localparam int RISE_FIRST   = 300;
  localparam int RISE_REUSE   = 40;
  localparam int RISE_SPAN    = 4;
  localparam int RISE_HOLD    = 300;
  // A host ACT in cycle s has its count update in cycle s+6 (lane A in cycle
  // s+4, section 6.2), and a rise written in cycle w is decided in w+3
  localparam int RISE_ACT_TO_UPDATE = UOD_ROWA_OFS + UOD_CNT_WB_OFS;
  localparam int RISE_DECIDE  = TEMP_REG_LAT - 1;
  localparam int RISE_POLL    = 12;

  // Counter write-backs in every cycle while recording, beside the alert
  bit temp_cnt_write_at [longint];

  always @(posedge clk)
    if (temp_recording) temp_cnt_write_at[cycle] = (arr_a_cnt_wvalid === 1'b1 || arr_b_cnt_wvalid === 1'b1);

  function automatic string rise_cause();
    string cause;
    if (!$value$plusargs("rise_by=%s", cause)) cause = "scale";
    if (cause != "scale" && cause != "thr") $fatal(1, "tb: +rise_by=%s, expected scale or thr", cause);
    return cause;
  endfunction

  // The register write that lowers or raises the threshold, committed in
  // cycle w, then TEMP_STAT's low byte in the cycles w+1 to w+RISE_POLL.
  // MIT_THR stages its low byte in cycle w-1.
  task automatic rise_write(string cause, bit lower, longint w, output bit [7:0] lows [$]);
    int     first;
    longint at;
    if (cause == "thr") begin
      goto_cycle(w - 1);
      u_host.plan_write(UOD_REG_MIT_THR, 8'(lower ? RISE_T_LOW : RISE_T_HIGH));
      u_host.plan_write(UOD_REG_MIT_THR + 1, 8'd0);
      first = 2;
    end else begin
      goto_cycle(w);
      u_host.plan_write(UOD_REG_TEMP_SCALE0, 8'(lower ? RISE_SCALE : UOD_TEMP_SCALE_RESET));
      first = 1;
    end
    repeat (RISE_POLL) u_host.plan_read(UOD_REG_TEMP_STAT);
    u_host.plan_run();
    at = u_host.burst_first + first - 1;
    if (at != w) check_fail($sformatf("threshold write committed in cycle %0d, planned for %0d", at, w));
    lows.delete();
    for (int i = 0; i < RISE_POLL; i++) lows.push_back(u_host.burst_data[first + i]);
  endtask

  // The first quiet cycle at or after cycle d, from the recorded alert and
  // counter write-backs: alert low, so MIT_PEND 0, and no count update. The
  // lowering of each round lies far back, so no cycle here follows one.
  function automatic longint rise_first_quiet(longint d, longint last);
    for (longint c = d; c <= last; c++)
      if (temp_alert_at.exists(c) && temp_cnt_write_at.exists(c) && !temp_alert_at[c] && !temp_cnt_write_at[c])
        return c;
    return -1;
  endfunction

  // The rise-waiting bit of TEMP_STAT in polled cycles, set from the
  // decision cycle d through the first quiet cycle q and clear after it
  function automatic void rise_expect_wait(bit [7:0] lows [$], longint first, longint d, longint q, string where);
    bit [7:0] low;
    bit       expected;
    foreach (lows[i]) begin
      low      = lows[i];
      expected = (first + i >= d) && (first + i <= q);
      if (low[3] != expected)
        check_fail($sformatf("%s: rise waiting %0d in cycle %0d, expected %0d (decided in %0d, first quiet cycle %0d)",
                             where, low[3], first + i, expected, d, q));
    end
  endfunction

  task automatic rise_expect_t_eff(int expected, string where);
    bit [39:0] seen;
    longint    at;
    u_host.temp_stat_read(seen, at);
    if (seen[UOD_TEMP_F_TEFF +: 11] != 11'(expected) || seen[UOD_TEMP_F_RISE])
      check_fail($sformatf("%s: TEMP_STAT shows T_eff %0d, rise waiting %0d, expected T_eff %0d and no rise",
                           where, seen[UOD_TEMP_F_TEFF +: 11], seen[UOD_TEMP_F_RISE], expected));
    if (!u_ref.temp_known() || u_ref.temp_force_t_eff() != expected)
      check_fail($sformatf("%s: the model holds %0d sets in force, T_eff %0d, expected %0d", where,
                           u_ref.temp_force.size(), u_ref.temp_force_t_eff(), expected));
  endtask

  // ==========================================================================
  // One round: the host ACT in cycle s, the rise decided in cycle d
  // ==========================================================================
  // The update falls in cycle u = s+6 and d = u - offset. At an offset of 0
  // or less the row is hot under the lowered H when the rise is decided, or
  // turns hot in the decision cycle itself, which is therefore not quiet:
  // the alert rises in u+1, MIT_PEND shows the bank, RFM mitigates the row,
  // the alert falls after MIT_HOLD with MIT_PEND 0, and the rise is in force
  // from the cycle after the first quiet cycle, the one in which the alert
  // has fallen. At a positive offset the decision cycle is quiet, the rise
  // is in force from d+1, the row stays cold under it and no alert rises.
  task automatic rise_one(string cause, int offset, int round);
    bit [7:0]  lows [$];
    bit [7:0]  low;
    int        seen [$];
    bit [31:0] pending;
    bit        hot;
    int        row;
    int        rises;
    int        count;
    longint    s;
    longint    u;
    longint    d;
    longint    w;
    longint    q;
    longint    rose;
    longint    fell;
    longint    first;
    longint    issued;
    bit        accepted;
    string     where;

    where = $sformatf("%s, offset %0d", cause, offset);
    hot   = offset <= 0;
    row   = RISE_FIRST + RISE_REUSE * round;

    // The lowered set in force, no episode, the row below the lowered H
    rise_write(cause, 1'b1, cycle + 4, lows);
    repeat (8) @(posedge clk);
    rise_expect_t_eff(RISE_T_LOW, {where, ", lowered"});
    u_alert.threshold = RISE_T_LOW;
    u_array.preset_count(5'(RISE_BANK), 18'(row), RISE_PRESET);
    neighbor_quiet();
    neighbor_pending(pending);
    if (alert !== 1'b0 || pending != 0)
      check_fail($sformatf("%s: alert %b and MIT_PEND %h before the round", where, alert, pending));

    // Host ACT in cycle s, the rise committed in cycle w = d - 3
    s = cycle + 16;
    u = s + RISE_ACT_TO_UPDATE;
    d = u - offset;
    w = d - RISE_DECIDE;
    rises = u_alert.rises;
    temp_alert_at.delete();
    temp_cnt_write_at.delete();
    temp_recording = 1;
    fork
      begin
        early_row(UOD_ROP_ACT, RISE_BANK, 17'(row), s, 0);
        issued   = u_host.last_cycle;
        accepted = u_host.last_executed;
      end
      rise_write(cause, 1'b0, w, lows);
    join
    if (issued != s || !accepted)
      check_fail($sformatf("%s: host ACT in cycle %0d %s, planned for %0d", where, issued,
                           accepted ? "accepted" : "dropped", s));
    goto_cycle(d + RISE_POLL);
    if (!temp_cnt_write_at.exists(u) || !temp_cnt_write_at[u])
      check_fail($sformatf("%s: no count update in cycle %0d, 6 cycles after the host ACT", where, u));
    u_host.pre(3'(RISE_BANK / 4), 2'(RISE_BANK % 4));

    if (!hot) begin
      // Quiet decision cycle: the rise is in force first and the row cold,
      // with no step
      q = rise_first_quiet(d, d + RISE_POLL);
      if (q != d) check_fail($sformatf("%s: first quiet cycle %0d, the decision cycle %0d expected", where, q, d));
      rise_expect_wait(lows, w + 1, d, q, where);
      repeat (20) @(posedge clk);
      temp_recording = 0;
      if (u_alert.rises != rises) check_fail($sformatf("%s: alert rose for a row cold under the raised H", where));
      lane_b_acts(RISE_BANK, s, cycle, seen);
      if (seen.size() != 0)
        check_fail($sformatf("%s: lane B ACTs of bank %0d%s, expected none", where, RISE_BANK, nrr_rows_text(seen)));
      count = u_array.field_count(5'(RISE_BANK), 18'(row));
      if (count != RISE_PRESET + 1)
        check_fail($sformatf("%s: row %0d at %0d, expected %0d and no step", where, row, count, RISE_PRESET + 1));
      $display("tb: %s: update in cycle %0d, rise decided in cycle %0d, quiet, in force from %0d, no alert, row at %0d",
               where, u, d, q + 1, count);
      rise_expect_t_eff(RISE_T_HIGH, {where, ", risen"});
      u_alert.threshold = RISE_T_HIGH;

      // An RFM resets the row, which the next lowering would make hot
      u_host.rfm(3'(RISE_BANK / 4), 2'(RISE_BANK % 4));
      repeat (UOD_TRFM_RST + 10) @(posedge clk);
      count = u_array.field_count(5'(RISE_BANK), 18'(row));
      if (count != 1) check_fail($sformatf("%s: row %0d at %0d after an RFM, expected 1", where, row, count));
      return;
    end

    // The episode: the alert in the cycle after the update, the bank pending
    rose = -1;
    for (longint c = u; c <= d + RISE_POLL && rose < 0; c++)
      if (temp_alert_at.exists(c) && temp_alert_at[c]) rose = c;
    if (rose != u + 1) check_fail($sformatf("%s: alert rose in cycle %0d, expected %0d", where, rose, u + 1));
    rise_expect_wait(lows, w + 1, d, d + 2 * RISE_POLL, where);
    neighbor_pending(pending);
    if (alert !== 1'b1 || pending != 32'(1) << RISE_BANK)
      check_fail($sformatf("%s: alert %b and MIT_PEND %h in the episode, expected bank %0d pending", where, alert,
                           pending, RISE_BANK));
    temp_service();
    neighbor_quiet();
    lane_b_acts(RISE_BANK, s, cycle, seen);
    if (seen != '{row - 1, row + 1, row})
      check_fail($sformatf("%s: lane B ACTs of bank %0d%s, expected the step on row %0d (%0d, %0d, %0d)", where,
                           RISE_BANK, nrr_rows_text(seen), row, row - 1, row + 1, row));
    count = u_array.field_count(5'(RISE_BANK), 18'(row));
    if (count != 1) check_fail($sformatf("%s: row %0d at %0d after the episode, expected 1", where, row, count));

    // MIT_PEND in the cycles before the alert falls after MIT_HOLD, then
    // TEMP_STAT across the fall
    if (rose >= 0 && rose + RISE_HOLD - 10 > cycle + 2) begin
      goto_cycle(rose + RISE_HOLD - 10);
      repeat (8) u_host.plan_read(UOD_REG_MIT_PEND);
      repeat (2 * RISE_POLL) u_host.plan_read(UOD_REG_TEMP_STAT);
      u_host.plan_run();
      first = u_host.burst_first;
      goto_cycle(first + 8 + 2 * RISE_POLL + 2);
      temp_recording = 0;
      fell = -1;
      for (longint c = rose; c <= first + 8 + 2 * RISE_POLL && fell < 0; c++)
        if (temp_alert_at.exists(c) && !temp_alert_at[c]) fell = c;
      if (fell != rose + RISE_HOLD)
        check_fail($sformatf("%s: alert rose in cycle %0d and fell in %0d, MIT_HOLD is %0d", where, rose, fell,
                             RISE_HOLD));
      for (int i = 0; i < 8; i++) begin
        low = u_host.burst_data[i];
        if (low != 8'd0) check_fail($sformatf("%s: MIT_PEND low byte %h in cycle %0d", where, low, first + i));
        if (!temp_alert_at[first + i]) check_fail($sformatf("%s: alert low in cycle %0d", where, first + i));
      end
      q = rise_first_quiet(d, first + 8 + 2 * RISE_POLL);
      if (q != fell)
        check_fail($sformatf("%s: first quiet cycle %0d, the cycle %0d in which the alert fell expected", where, q,
                             fell));
      lows.delete();
      for (int i = 0; i < 2 * RISE_POLL; i++) lows.push_back(u_host.burst_data[8 + i]);
      rise_expect_wait(lows, first + 8, d, q, where);
      $display("tb: %s: update in cycle %0d, rise decided in cycle %0d, alert from %0d to %0d, first quiet cycle %0d, in force from %0d",
               where, u, d, rose, fell - 1, q, q + 1);
    end else begin
      check_fail($sformatf("%s: the episode ran past the planned end of the alert", where));
      temp_recording = 0;
    end
    rise_expect_t_eff(RISE_T_HIGH, {where, ", risen after the episode"});
    u_alert.threshold = RISE_T_HIGH;
  endtask

  // ==========================================================================
  // The sweep
  // ==========================================================================
  task automatic test_temp_rise_hot_act();
    int    scales [8];
    string cause;
    cause = rise_cause();
    foreach (scales[i]) scales[i] = UOD_TEMP_SCALE_RESET;
    start_block(6);
    u_host.backoff_enable = 0;
    temp_program(RISE_T_HIGH, 150, RISE_RADIUS == 2, scales);
    u_host.regw_n(UOD_REG_MIT_HOLD, 2, RISE_HOLD);
    u_alert.hold      = RISE_HOLD;
    u_alert.threshold = RISE_T_HIGH;
    rise_expect_t_eff(RISE_T_HIGH, "start");
    for (int offset = -RISE_SPAN; offset <= RISE_SPAN; offset++)
      rise_one(cause, offset, offset + RISE_SPAN);
  endtask
