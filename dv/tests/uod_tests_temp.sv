// ============================================================================
// uod_tests_temp.sv : temperature input, effective thresholds, change rule
// ============================================================================

  // ==========================================================================
  // Common steps
  // ==========================================================================
  // Cycles after a pin change by which the range is accepted and its set in
  // force, with margin
  localparam int TEMP_SETTLE   = 40;
  localparam int TEMP_PHASE_LO = 100;
  localparam int TEMP_PHASE_HI = 2400;
  // From a register write in cycle w to the set in force, and from the pin
  // change to acceptance with S two edges behind the pin
  localparam int TEMP_REG_LAT  = 4;
  localparam int TEMP_PIN_ACC  = 18;
  localparam int TEMP_ACC_SET  = 3;

  // Alert in every cycle while recording
  bit temp_recording;
  bit temp_alert_at [longint];

  initial temp_recording = 0;

  always @(posedge clk) if (temp_recording) temp_alert_at[cycle] = (alert === 1'b1);

  function automatic int temp_phase();
    return $urandom_range(TEMP_PHASE_HI, TEMP_PHASE_LO);
  endfunction

  function automatic string temp_text(bit [39:0] v);
    return $sformatf("accepted %0d rise %0d range %0d T_eff %0d P %0d", v[UOD_TEMP_F_ACCEPTED +: 3],
                     v[UOD_TEMP_F_RISE], v[UOD_TEMP_F_RANGE +: 3], v[UOD_TEMP_F_TEFF +: 11],
                     v[UOD_TEMP_F_PTHR +: 11]);
  endfunction

  // Expected values of a range with the registers as the model holds them
  function automatic int temp_scale_of(int range);
    return int'(u_ref.reg_value(UOD_REG_TEMP_SCALE0 + range));
  endfunction

  function automatic int temp_t_of(int range);
    return u_ref.temp_t_eff_of(u_ref.reg_value(UOD_REG_MIT_THR), u_ref.reg_value(UOD_REG_MIT_PTHR),
                               u_ref.reg_value(UOD_REG_MIT_CTL) & 1, temp_scale_of(range));
  endfunction

  function automatic int temp_p_of(int range);
    return u_ref.temp_pro_of(u_ref.reg_value(UOD_REG_MIT_THR), u_ref.reg_value(UOD_REG_MIT_PTHR),
                             u_ref.reg_value(UOD_REG_MIT_CTL) & 1, temp_scale_of(range));
  endfunction

  // Fields of a TEMP_STAT value against expected ones, -1 for a field left out
  function automatic void temp_expect(bit [39:0] seen, int accepted, int rise, int range, int t_eff, int pro,
                                      string where);
    if ((accepted >= 0 && seen[UOD_TEMP_F_ACCEPTED +: 3] != 3'(accepted)) ||
        (rise >= 0 && seen[UOD_TEMP_F_RISE] != 1'(rise)) ||
        (range >= 0 && seen[UOD_TEMP_F_RANGE +: 3] != 3'(range)) ||
        (t_eff >= 0 && seen[UOD_TEMP_F_TEFF +: 11] != 11'(t_eff)) ||
        (pro >= 0 && seen[UOD_TEMP_F_PTHR +: 11] != 11'(pro)))
      check_fail($sformatf("%s: TEMP_STAT %s, expected accepted %0d rise %0d range %0d T_eff %0d P %0d", where,
                           temp_text(seen), accepted, rise, range, t_eff, pro));
  endfunction

  // TEMP_STAT latched in cycle at
  task automatic temp_read_at(longint at, output bit [39:0] seen);
    longint got;
    goto_cycle(at);
    u_host.temp_stat_read(seen, got);
    if (got != at) check_fail($sformatf("TEMP_STAT latched in cycle %0d, planned for %0d", got, at));
  endtask

  // Low byte of TEMP_STAT of one poll cycle
  function automatic bit [7:0] temp_low(int i);
    return u_host.burst_data[i];
  endfunction

  // Threshold registers and the scale of every range
  task automatic temp_program(int thr, int pthr, bit radius2, int scales [8]);
    u_host.regw(UOD_REG_MIT_CTL, {7'd0, radius2});
    u_host.regw_n(UOD_REG_MIT_THR, 2, 32'(thr));
    u_host.regw_n(UOD_REG_MIT_PTHR, 2, 32'(pthr));
    for (int i = 0; i < UOD_TEMP_RANGES; i++) u_host.regw(UOD_REG_TEMP_SCALE0 + 8'(i), 8'(scales[i]));
    repeat (TEMP_SETTLE) @(posedge clk);
  endtask

  // MIT_THR 1024 with scale 15 - 2i in range i gives T_eff 1024 - 128i
  task automatic temp_distinct_scales();
    int scales [8];
    foreach (scales[i]) scales[i] = 15 - 2 * i;
    temp_program(1024, 768, 1'b1, scales);
  endtask

  task automatic temp_move(int range);
    u_host.temp_set(3'(range), temp_phase());
    repeat (TEMP_SETTLE) @(posedge clk);
  endtask

  // An episode: a row preset one below hot and activated once, then the
  // cycle in which alert rose
  task automatic temp_episode(int bank, int row, int hot, output longint rose);
    longint start;
    u_array.preset_count(5'(bank), 18'(row), hot - 1);
    start = cycle;
    hammer_row(bank, row, 1);
    while (alert !== 1'b1 && cycle - start < 60) @(posedge clk);
    if (alert !== 1'b1) check_fail($sformatf("no alert after row %0d of bank %0d reached %0d", row, bank, hot));
    rose = cycle;
    while (temp_alert_at.exists(rose - 1) && temp_alert_at[rose - 1]) rose--;
  endtask

  // RFM to every bank that MIT_PEND shows, until it reads 0
  task automatic temp_service();
    bit [31:0] pending;
    int        rounds;
    rounds = 0;
    do begin
      u_host.regr_n(UOD_REG_MIT_PEND, 4, pending);
      for (int b = 0; b < 32; b++)
        if (pending[b]) begin
          u_host.rfm(3'(b / 4), 2'(b % 4));
          repeat (UOD_TRFM_RST + 10) @(posedge clk);
        end
      rounds++;
    end while (pending != 0 && rounds < 8);
    if (pending != 0) check_fail($sformatf("MIT_PEND %h after %0d rounds of RFM", pending, rounds));
  endtask

  // First cycle at or after from with alert low, waiting for it
  task automatic temp_alert_fall(longint from, int limit, output longint fell);
    while ((alert === 1'b1 || cycle <= from) && cycle - from < limit) @(posedge clk);
    repeat (2) @(posedge clk);
    fell = -1;
    for (longint c = from; c <= cycle && fell < 0; c++)
      if (temp_alert_at.exists(c) && !temp_alert_at[c]) fell = c;
    if (fell < 0) check_fail($sformatf("alert still high %0d cycles after cycle %0d", limit, from));
  endtask

  // ==========================================================================
  // Sensor pin, synchronizer and filter
  // ==========================================================================
  // One change of the pin from one range to another, made three times: with
  // TEMP_STAT's low byte read in every cycle for the acceptance, then with
  // the set in force read in the cycle before its change and in the cycle of
  // it. Bits change at skew_ps after an edge, all equal for a plain step.
  int temp_seen_t_eff [8];

  task automatic temp_sensor_step(int from, int to, int skew_ps [3]);
    bit [39:0] seen;
    bit [7:0]  low;
    longint    changed;
    longint    first;
    longint    accepted_at;
    bit [7:0]  lows [$];
    int        latency;
    bit        rise;
    string     where;

    where = $sformatf("range %0d to %0d", from, to);
    rise  = temp_t_of(to) > temp_t_of(from);
    u_host.temp_set_skewed(u_host.range_to_gray(3'(to)), skew_ps);
    changed = u_host.temp_cycle;
    goto_cycle(changed + 1);
    u_host.temp_stat_poll(26, lows, first);
    accepted_at = -1;
    foreach (lows[i]) begin
      low = lows[i];
      if (low[2:0] != 3'(from) && low[2:0] != 3'(to))
        check_fail($sformatf("%s: accepted range %0d in cycle %0d", where, low[2:0], first + i));
      if (low[6:4] != low[2:0]) check_fail($sformatf("%s: range in use %0d, accepted %0d", where, low[6:4], low[2:0]));
      if (accepted_at >= 0 && low[2:0] != 3'(to))
        check_fail($sformatf("%s: accepted range back to %0d in cycle %0d", where, low[2:0], first + i));
      if (accepted_at < 0 && low[2:0] == 3'(to)) accepted_at = first + i;
    end
    latency = int'(accepted_at - changed);
    // S follows the pin after two rising edges, or three close to an edge,
    // and the filter accepts 16 cycles after S first shows the code
    if (accepted_at < 0 || latency < 16 + 2 || latency > 16 + 3)
      check_fail($sformatf("%s: pin changed in cycle %0d, accepted in cycle %0d, expected %0d or %0d", where, changed,
                           accepted_at, changed + 18, changed + 19));
    // A rise in a quiet cycle shows as waiting in its decision cycle alone
    if (accepted_at >= 0)
      for (int i = 0; i < lows.size(); i++) begin
        low = lows[i];
        if (low[3] != (rise && first + i == accepted_at + 2))
          check_fail($sformatf("%s: rise waiting %0d in cycle %0d", where, low[3], first + i));
      end
    $display("tb: %s, pin changed in cycle %0d, accepted in cycle %0d: %0d cycles after the pin, S %0d edges behind",
             where, changed, accepted_at, latency, latency - 16);
    if (accepted_at < 0) return;

    // The set changes in the third cycle after acceptance, 19 after S
    temp_move(from);
    u_host.temp_set_skewed(u_host.range_to_gray(3'(to)), skew_ps);
    temp_read_at(u_host.temp_cycle + latency + TEMP_ACC_SET - 1, seen);
    temp_expect(seen, to, rise, to, temp_t_of(from), temp_p_of(from), {where, ", cycle before the change"});
    temp_move(from);
    u_host.temp_set_skewed(u_host.range_to_gray(3'(to)), skew_ps);
    temp_read_at(u_host.temp_cycle + latency + TEMP_ACC_SET, seen);
    temp_expect(seen, to, 0, to, temp_t_of(to), temp_p_of(to), {where, ", cycle of the change"});
    $display("tb: %s, old set in cycle %0d, new set (T_eff %0d P %0d) from cycle %0d: acceptance + %0d, pin + %0d",
             where, latency + TEMP_ACC_SET - 1, seen[UOD_TEMP_F_TEFF +: 11], seen[UOD_TEMP_F_PTHR +: 11],
             latency + TEMP_ACC_SET, TEMP_ACC_SET, latency + TEMP_ACC_SET);
    temp_seen_t_eff[to] = seen[UOD_TEMP_F_TEFF +: 11];
    repeat (TEMP_SETTLE) @(posedge clk);
  endtask

  // A stay of another code on the pin for a number of cycles (0: inside one
  // cycle), then back, with the low byte read in every cycle from the change
  // to well past the filter
  task automatic temp_glitch(int base, int other, int cycles);
    bit [39:0] prior;
    bit [39:0] after;
    bit [7:0]  lows [$];
    bit [7:0]  low;
    longint    first;
    longint    changed;
    longint    read_at;
    int        phase;
    string     where;

    where = $sformatf("%0d-cycle stay of range %0d on range %0d", cycles, other, base);
    u_host.temp_stat_read(prior, read_at);
    phase = temp_phase();
    if (cycles == 0) begin
      u_host.temp_pulse(3'(other), 300, 1500);
      changed = u_host.temp_cycle;
      goto_cycle(changed + 1);
      u_host.temp_stat_poll(40, lows, first);
    end else begin
      u_host.temp_set(3'(other), phase);
      changed = u_host.temp_cycle;
      fork
        begin
          goto_cycle(changed + 1);
          u_host.temp_stat_poll(cycles + 40, lows, first);
        end
        begin
          goto_cycle(changed + cycles - 1);
          u_host.temp_set(3'(base), phase);
        end
      join
    end
    foreach (lows[i]) begin
      low = lows[i];
      // S holds the other code for exactly the given cycles from changed + 2
      if (cycles >= 16 && first + i >= changed + 18 && first + i < changed + cycles + 18) begin
        if (low[2:0] != 3'(other)) check_fail($sformatf("%s: accepted %0d in cycle %0d", where, low[2:0], first + i));
      end else if (low != prior[7:0] && !(cycles >= 16 && first + i < changed + cycles + 18 + 3))
        check_fail($sformatf("%s: low byte %h in cycle %0d, before it %h", where, low, first + i, prior[7:0]));
    end
    repeat (TEMP_SETTLE) @(posedge clk);
    u_host.temp_stat_read(after, read_at);
    if (after != prior) check_fail($sformatf("%s: TEMP_STAT %s after it, %s before", where, temp_text(after),
                                             temp_text(prior)));
    $display("tb: %s: %0s", where, cycles >= 16 ? "accepted for its stay, then the base again" : "ignored");
  endtask

  task automatic test_temp_sensor();
    int plain [3];
    int skew [3];
    int steps [$];
    int from;
    int phase;

    start_block(2);
    temp_distinct_scales();
    foreach (temp_seen_t_eff[i]) temp_seen_t_eff[i] = -1;

    // Single steps up, then jumps of several ranges and Gray bits
    steps = '{1, 2, 3, 4, 5, 6, 7, 0, 5, 2, 6, 1, 7, 3, 0};
    from  = 0;
    foreach (steps[i]) begin
      phase = temp_phase();
      plain = '{phase, phase, phase};
      temp_sensor_step(from, steps[i], plain);
      from = steps[i];
    end

    // All three bits of 0 to 5 (000 to 111) with the high bit one edge
    // later, so that S shows 011 (range 2) for one cycle, and back the same
    // way
    skew = '{2300, 2300, 2700};
    temp_sensor_step(0, 5, skew);
    temp_move(5);
    skew = '{2700, 2200, 2200};
    temp_sensor_step(5, 0, skew);
    temp_move(0);
    // 2 to 7 (011 to 100) with bit 1 one edge later, so that S shows 110
    // (range 4) for one cycle
    temp_move(2);
    skew = '{2450, 2600, 2350};
    temp_sensor_step(2, 7, skew);
    temp_move(3);

    // Stays shorter than the filter, and the boundary of 16
    temp_glitch(3, 6, 0);
    temp_glitch(3, 6, 1);
    temp_glitch(3, 0, 5);
    temp_glitch(3, 7, 15);
    temp_glitch(3, 1, 16);

    // Every range accepted showed its own T_eff
    foreach (temp_seen_t_eff[i]) begin
      if (temp_seen_t_eff[i] != 1024 - 128 * i)
        check_fail($sformatf("range %0d showed T_eff %0d, expected %0d", i, temp_seen_t_eff[i], 1024 - 128 * i));
      for (int j = 0; j < i; j++)
        if (temp_seen_t_eff[j] == temp_seen_t_eff[i]) check_fail($sformatf("ranges %0d and %0d show one T_eff", j, i));
      $display("tb: range %0d T_eff %0d", i, temp_seen_t_eff[i]);
    end
  endtask

  // ==========================================================================
  // Software range
  // ==========================================================================
  // The low byte of the last burst in cycles base+from to base+to against
  // the accepted range and range in use, four values a segment, then
  // TEMP_STAT against the last segment and the set of its range in use
  task automatic temp_expect_segments(longint base, int segments [$], string where);
    bit [39:0] seen;
    bit [7:0]  low;
    longint    at;
    int        accepted;
    int        range;
    for (int s = 0; s + 3 < segments.size(); s += 4) begin
      accepted = segments[s + 2];
      range    = segments[s + 3];
      for (longint c = base + segments[s]; c <= base + segments[s + 1]; c++) begin
        low = temp_low(int'(c - u_host.burst_first));
        if (low[2:0] != 3'(accepted) || low[6:4] != 3'(range))
          check_fail($sformatf("%s: cycle %0d accepted %0d range %0d, expected accepted %0d range %0d", where, c,
                               low[2:0], low[6:4], accepted, range));
      end
    end
    repeat (TEMP_REG_LAT + 1) @(posedge clk);
    u_host.temp_stat_read(seen, at);
    temp_expect(seen, accepted, 0, range, temp_t_of(range), temp_p_of(range), where);
  endtask

  // The pin to a range, then from the next cycle a TEMP_CTL write at each
  // given offset from the change and a read of the low byte in every other
  // cycle, up to the last offset
  task automatic temp_count_plan(int range, int offsets [$], bit [7:0] values [$], int last, output longint changed);
    int next;
    u_host.temp_set(3'(range), temp_phase());
    changed = u_host.temp_cycle;
    goto_cycle(changed + 1);
    next = 0;
    for (int k = 1; k <= last; k++)
      if (next < offsets.size() && offsets[next] == k) begin
        u_host.plan_write(UOD_REG_TEMP_CTL, values[next]);
        next++;
      end else u_host.plan_read(UOD_REG_TEMP_STAT);
    u_host.plan_run();
    if (u_host.burst_first != changed + 1)
      check_fail($sformatf("reads from cycle %0d, planned from %0d", u_host.burst_first, changed + 1));
  endtask

  task automatic test_temp_forced();
    longint   changed;
    int       no_writes [$];
    bit [7:0] no_values [$];

    start_block(2);
    temp_distinct_scales();
    temp_move(2);

    // Forced range 6 from the cycle after the write, accepted range kept
    u_host.plan_write(UOD_REG_TEMP_CTL, 8'h86);
    repeat (8) u_host.plan_read(UOD_REG_TEMP_STAT);
    u_host.plan_run();
    temp_expect_segments(u_host.burst_first, '{1, 8, 2, 6}, "forced range 6");

    // The filter keeps counting on the pin under the forced range
    temp_count_plan(4, no_writes, no_values, 24, changed);
    temp_expect_segments(changed, '{1, 17, 2, 6, 18, 24, 4, 6}, "pin to 4 under force");

    // Force cleared during a count: the accepted range at once, the new one
    // when the count ends. Range bits without bit 7 are not used.
    temp_count_plan(1, '{8}, '{8'h06}, 28, changed);
    temp_expect_segments(changed, '{1, 7, 4, 6, 9, 17, 4, 4, 18, 28, 1, 1}, "force cleared during a count");

    // Force set during a count, so the new accepted range waits behind it
    temp_count_plan(7, '{5}, '{8'h83}, 25, changed);
    temp_expect_segments(changed, '{1, 4, 1, 1, 6, 17, 1, 3, 18, 25, 7, 3}, "force set during a count");

    // Software range changed under force, then force cleared
    u_host.plan_write(UOD_REG_TEMP_CTL, 8'h85);
    u_host.plan_read(UOD_REG_TEMP_STAT);
    u_host.plan_write(UOD_REG_TEMP_CTL, 8'h80);
    repeat (2) u_host.plan_read(UOD_REG_TEMP_STAT);
    u_host.plan_write(UOD_REG_TEMP_CTL, 8'h00);
    repeat (2) u_host.plan_read(UOD_REG_TEMP_STAT);
    u_host.plan_run();
    temp_expect_segments(u_host.burst_first, '{1, 1, 7, 5, 3, 4, 7, 0, 6, 7, 7, 7}, "software range, then cleared");

    // Set and cleared inside one count
    temp_count_plan(2, '{4, 10}, '{8'h84, 8'h04}, 26, changed);
    temp_expect_segments(changed, '{1, 3, 7, 7, 5, 9, 7, 4, 11, 17, 7, 7, 18, 26, 2, 2}, "force inside one count");
    $display("tb: range in use followed TEMP_CTL bit 7 from the cycle after each write, the filter counted under it");
  endtask

  // ==========================================================================
  // Effective thresholds
  // ==========================================================================
  // Writes of the settings in consecutive cycles, the last one forcing the
  // range, and TEMP_STAT latched four cycles after it
  task automatic temp_apply(int thr, int pthr, bit radius2, int range, int scale, output bit [39:0] seen);
    u_host.plan_write(UOD_REG_MIT_CTL, {7'($urandom), radius2});
    u_host.plan_write(UOD_REG_MIT_THR, 8'(thr));
    u_host.plan_write(UOD_REG_MIT_THR + 1, 8'(thr >> 8) | 8'($urandom & 32'hF8));
    u_host.plan_write(UOD_REG_MIT_PTHR, 8'(pthr));
    u_host.plan_write(UOD_REG_MIT_PTHR + 1, 8'(pthr >> 8));
    u_host.plan_write(UOD_REG_TEMP_SCALE0 + 8'(range), {4'($urandom), 4'(scale)});
    u_host.plan_write(UOD_REG_TEMP_CTL, {1'b1, 4'($urandom), 3'(range)});
    u_host.plan_idle(TEMP_REG_LAT - 1);
    for (int i = 0; i < UOD_TEMP_STAT_BYTES; i++) u_host.plan_read(UOD_REG_TEMP_STAT + 8'(i));
    u_host.plan_run();
    for (int i = 0; i < UOD_TEMP_STAT_BYTES; i++) seen[8*i +: 8] = u_host.burst_data[TEMP_REG_LAT + 6 + i];
  endtask

  // One register write in cycle w, with TEMP_STAT latched in w+3 and then,
  // after the old value is written back, in w+4. A multi-byte register has
  // its low byte staged the cycle before.
  task automatic temp_latency(bit [7:0] addr, int bytes, int value, string name);
    bit [39:0] prior;
    bit [39:0] after;
    int        old_value;
    int        t_old;
    int        p_old;
    int        h_old;
    int        t_new;
    int        p_new;
    int        h_new;
    bit        radius2;
    int        range;
    int        latch;
    longint    w;

    old_value = u_ref.reg_value(addr);
    range     = u_ref.temp_range_use();
    radius2   = u_ref.reg_value(UOD_REG_MIT_CTL) & 1;
    t_old     = temp_t_of(range);
    p_old     = temp_p_of(range);
    h_old     = t_old - (radius2 ? 4 : 2);
    for (int pass = 0; pass < 2; pass++) begin
      latch = TEMP_REG_LAT - 1 + pass;
      if (bytes > 1) u_host.plan_write(addr, 8'(value));
      u_host.plan_write(addr + 8'(bytes - 1), 8'(value >> (8 * (bytes - 1))));
      u_host.plan_idle(latch - 1);
      for (int i = 0; i < UOD_TEMP_STAT_BYTES; i++) u_host.plan_read(UOD_REG_TEMP_STAT + 8'(i));
      u_host.plan_run();
      w = u_host.burst_first + bytes - 1;
      for (int i = 0; i < UOD_TEMP_STAT_BYTES; i++) after[8*i +: 8] = u_host.burst_data[bytes - 1 + latch + i];
      if (pass == 0) prior = after;
      if (pass == 1) begin
        range   = u_ref.temp_range_use();
        radius2 = u_ref.reg_value(UOD_REG_MIT_CTL) & 1;
        t_new   = temp_t_of(range);
        p_new   = temp_p_of(range);
        h_new   = t_new - (radius2 ? 4 : 2);
      end
      u_host.regw_n(addr, bytes, old_value);
      repeat (12) @(posedge clk);
    end
    temp_expect(prior, -1, h_new > h_old, -1, t_old, p_old, {name, " write, cycle w+3"});
    temp_expect(after, -1, 0, -1, t_new, p_new, {name, " write, cycle w+4"});
    if (t_new == t_old && p_new == p_old && h_new <= h_old)
      check_fail({name, " write changes nothing that TEMP_STAT shows"});
    $display("tb: %s write: T_eff %0d P %0d in cycle w+3, T_eff %0d P %0d in cycle w+4", name,
             prior[UOD_TEMP_F_TEFF +: 11], prior[UOD_TEMP_F_PTHR +: 11], after[UOD_TEMP_F_TEFF +: 11],
             after[UOD_TEMP_F_PTHR +: 11]);
  endtask

  task automatic test_temp_arith();
    // MIT_THR, MIT_PTHR, r, s, T_eff, P of the worked examples of the
    // interface specification, section 15.2
    int        examples [7][6];
    bit [39:0] seen;
    int        thr;
    int        pthr;
    int        scale;
    int        range;
    bit        radius2;
    int        floor_value;
    int        t_eff;
    int        pro;
    int        hot;
    int        combos;
    int        scales [8];

    examples = '{'{1024, 768, 2, 15, 1024, 768}, '{1024, 768, 2, 7, 512, 382}, '{1024, 768, 2, 0, 64, 45},
                 '{64, 56, 2, 7, 32, 26}, '{64, 56, 2, 3, 18, 13}, '{200, 150, 1, 3, 50, 36},
                 '{200, 198, 2, 0, 18, 14}};
    start_block(2);
    foreach (examples[i]) begin
      temp_apply(examples[i][0], examples[i][1], examples[i][2] == 2, i % 8, examples[i][3], seen);
      temp_expect(seen, 0, -1, i % 8, examples[i][4], examples[i][5], $sformatf("worked example %0d", i + 1));
      $display("tb: MIT_THR %0d MIT_PTHR %0d r %0d s %0d: T_eff %0d P %0d", examples[i][0], examples[i][1],
               examples[i][2], examples[i][3], seen[UOD_TEMP_F_TEFF +: 11], seen[UOD_TEMP_F_PTHR +: 11]);
    end

    // Random settings through the software range, MIT_THR at least 10 + 4r
    combos = 0;
    for (int i = 0; i < 300; i++) begin
      radius2     = 1'($urandom);
      floor_value = radius2 ? 18 : 14;
      case (i % 4)
        0: thr = $urandom_range(2047, floor_value);
        1: thr = $urandom_range(floor_value + 40, floor_value);
        2: thr = 2047 - $urandom_range(20);
        default: thr = $urandom_range(400, floor_value);
      endcase
      case (i % 3)
        0: pthr = $urandom_range(2047);
        1: pthr = thr - (radius2 ? 4 : 2) - $urandom_range(40) + 20;
        default: pthr = $urandom_range(thr);
      endcase
      if (pthr < 0) pthr = 0;
      if (pthr > 2047) pthr = 2047;
      scale = $urandom_range(15);
      range = $urandom_range(7);
      temp_apply(thr, pthr, radius2, range, scale, seen);
      t_eff = seen[UOD_TEMP_F_TEFF +: 11];
      pro   = seen[UOD_TEMP_F_PTHR +: 11];
      hot   = t_eff - (radius2 ? 4 : 2);
      temp_expect(seen, 0, 0, range, u_ref.temp_t_eff_of(thr, pthr, radius2, scale),
                  u_ref.temp_pro_of(thr, pthr, radius2, scale),
                  $sformatf("MIT_THR %0d MIT_PTHR %0d r %0d s %0d", thr, pthr, radius2 ? 2 : 1, scale));
      // Bounds that hold whatever the products give
      if (t_eff < floor_value || t_eff > thr || pro > hot)
        check_fail($sformatf("MIT_THR %0d s %0d: T_eff %0d P %0d outside the floor, MIT_THR or H", thr, scale, t_eff, pro));
      if (scale == 15 && (t_eff != thr || (pthr < hot && pro != pthr)))
        check_fail($sformatf("scale 15, MIT_THR %0d MIT_PTHR %0d: T_eff %0d P %0d, expected the programmed values",
                             thr, pthr, t_eff, pro));
      combos++;
    end
    $display("tb: %0d random settings checked", combos);

    // Latency of each cause of a change, from a register write in cycle w
    scales = '{15, 13, 11, 9, 7, 5, 3, 1};
    temp_program(1024, 768, 1'b1, scales);
    u_host.regw(UOD_REG_TEMP_CTL, 8'h00);
    repeat (8) @(posedge clk);
    temp_latency(UOD_REG_TEMP_CTL, 1, 8'h83, "TEMP_CTL");
    temp_latency(UOD_REG_TEMP_SCALE0, 1, 9, "TEMP_SCALE0");
    temp_latency(UOD_REG_MIT_CTL, 1, 0, "MIT_CTL");
    temp_latency(UOD_REG_MIT_THR, 2, 1536, "MIT_THR");
    temp_latency(UOD_REG_MIT_THR, 2, 700, "MIT_THR falling");
    temp_latency(UOD_REG_MIT_PTHR, 2, 512, "MIT_PTHR");
  endtask

  // ==========================================================================
  // Change rule
  // ==========================================================================
  localparam int TEMP_ALERT_HOLD = 600;
  localparam int TEMP_EPISODE_B  = 13;
  localparam int TEMP_TRACKED_B  = 4;

  // MIT_THR 200, MIT_PTHR 150, radius 2 and a long alert hold, with range 0
  // at the given scale and range 1 at scale 7
  task automatic temp_rule_setup(int scale0);
    int scales [8];
    scales = '{scale0, 7, 11, 15, 15, 15, 15, 15};
    start_block(6);
    u_host.backoff_enable = 0;
    temp_program(200, 150, 1'b1, scales);
    u_host.regw_n(UOD_REG_MIT_HOLD, 2, TEMP_ALERT_HOLD);
    u_alert.hold      = TEMP_ALERT_HOLD;
    u_alert.threshold = u_ref.temp_force_t_eff();
    temp_alert_at.delete();
    temp_recording = 1;
  endtask

  task automatic test_temp_change_rule();
    bit [39:0] seen;
    bit [7:0]  lows [$];
    bit [7:0]  low;
    longint    w;
    longint    at;
    longint    rose;
    longint    fell;
    longint    first;
    longint    changed;
    longint    accepted_at;
    longint    pend_at;
    int        p_low;

    temp_rule_setup(15);

    // A lowering with no episode, a tracked row at 150 between the new H 96
    // and the old H 196: alert high in the cycle after the lower set is in
    // force
    u_array.preset_count(5'(TEMP_TRACKED_B), 18'd300, 149);
    hammer_row(TEMP_TRACKED_B, 300, 1);
    repeat (20) @(posedge clk);
    if (alert !== 1'b0) check_fail("alert with the tracked row at 150 below H 196");
    u_host.plan_write(UOD_REG_TEMP_SCALE0, 8'd7);
    repeat (8) u_host.plan_read(UOD_REG_TEMP_STAT);
    u_host.plan_run();
    w = u_host.burst_first;
    repeat (2) @(posedge clk);
    if (temp_alert_at[w + TEMP_REG_LAT] != 1'b0 || temp_alert_at[w + TEMP_REG_LAT + 1] != 1'b1)
      check_fail($sformatf("lowering written in cycle %0d: alert %0d in cycle w+4 and %0d in w+5, expected 0 and 1", w,
                           temp_alert_at[w + TEMP_REG_LAT], temp_alert_at[w + TEMP_REG_LAT + 1]));
    for (longint c = w; c <= w + 8; c++)
      if (temp_alert_at[c]) begin
        $display("tb: lowering written in cycle %0d, in force from w+4, alert high from w+%0d", w, c - w);
        break;
      end
    p_low = temp_p_of(0);
    u_host.temp_stat_read(seen, at);
    temp_expect(seen, 0, 0, 0, 100, p_low, "lowering with no episode");
    u_alert.threshold = 100;

    // A rise during the episode waits from its decision cycle w+3, with
    // T_eff unchanged, also once nothing is pending
    u_host.plan_write(UOD_REG_TEMP_SCALE0, 8'd15);
    repeat (6) u_host.plan_read(UOD_REG_TEMP_STAT);
    u_host.plan_run();
    w = u_host.burst_first;
    for (int i = 1; i <= 6; i++) begin
      low = temp_low(i);
      if (low[3] != (i >= TEMP_REG_LAT - 1))
        check_fail($sformatf("rise written in cycle %0d: rise waiting %0d in cycle w+%0d", w, low[3], i));
    end
    u_host.temp_stat_read(seen, at);
    temp_expect(seen, 0, 1, 0, 100, p_low, "rise during an episode");
    temp_service();
    u_host.temp_stat_read(seen, at);
    if (alert !== 1'b1) check_fail("alert fell before MIT_HOLD");
    temp_expect(seen, 0, 1, 0, 100, p_low, "rise with MIT_PEND 0 and alert held");

    // The rise applies at the end of the first quiet cycle: the low byte in
    // every cycle across the end of the hold
    rose = at;
    while (temp_alert_at.exists(rose - 1) && temp_alert_at[rose - 1]) rose--;
    goto_cycle(rose + TEMP_ALERT_HOLD - 20 > cycle + 2 ? rose + TEMP_ALERT_HOLD - 20 : cycle + 2);
    u_host.temp_stat_poll(240, lows, first);
    temp_alert_fall(first, 400, fell);
    if (fell < first || fell >= first + 239) check_fail($sformatf("alert fell in cycle %0d, outside the poll", fell));
    else begin
      foreach (lows[i]) begin
        low = lows[i];
        if (low[3] != (first + i <= fell))
          check_fail($sformatf("alert fell in cycle %0d: rise waiting %0d in cycle %0d", fell, low[3], first + i));
      end
      $display("tb: alert rose in cycle %0d and fell in cycle %0d, the waiting rise in force from cycle %0d", rose,
               fell, fell + 1);
    end
    u_host.temp_stat_read(seen, at);
    temp_expect(seen, 0, 0, 0, 200, temp_p_of(0), "rise after the episode");
    u_alert.threshold = 200;

    // A lowering through the pin in mid-episode makes a tracked row of
    // another bank hot: MIT_PEND's low byte in every cycle from acceptance
    u_array.preset_count(5'(TEMP_TRACKED_B), 18'd320, 119);
    hammer_row(TEMP_TRACKED_B, 320, 1);
    temp_episode(TEMP_EPISODE_B, 500, 196, rose);
    u_host.temp_set(3'd1, temp_phase());
    changed = u_host.temp_cycle;
    goto_cycle(changed + TEMP_PIN_ACC - 1);
    repeat (2) u_host.plan_read(UOD_REG_TEMP_STAT);
    repeat (8) u_host.plan_read(UOD_REG_MIT_PEND);
    u_host.plan_run();
    first       = u_host.burst_first;
    accepted_at = first + 1;
    low         = temp_low(0);
    if (low[2:0] != 3'd0) check_fail($sformatf("range %0d accepted in cycle %0d", low[2:0], first));
    low = temp_low(1);
    if (low[2:0] != 3'd1) check_fail($sformatf("range 1 not accepted in cycle %0d", accepted_at));
    pend_at = -1;
    for (int i = 2; i < 10; i++) begin
      low = temp_low(i);
      if (low[TEMP_TRACKED_B] && pend_at < 0) pend_at = first + i;
    end
    // The lower set is in force three cycles after acceptance and the row
    // hot from then, alert being raised in the cycle after
    if (pend_at < accepted_at + TEMP_ACC_SET || pend_at > accepted_at + TEMP_ACC_SET + 1)
      check_fail($sformatf("bank %0d in MIT_PEND from cycle %0d, lower set in force from %0d", TEMP_TRACKED_B, pend_at,
                           accepted_at + TEMP_ACC_SET));
    $display("tb: lower set in force from cycle %0d in mid-episode, bank %0d pending from cycle %0d",
             accepted_at + TEMP_ACC_SET, TEMP_TRACKED_B, pend_at);
    if (alert !== 1'b1) check_fail("alert fell in mid-episode");
    temp_service();
    temp_alert_fall(cycle, 2 * TEMP_ALERT_HOLD, fell);
    temp_recording = 0;
  endtask

  // ==========================================================================
  // Same-cycle cases
  // ==========================================================================
  // A pin change from one range to another, and a write of a register (its
  // lower bytes staged the cycle before) whose value reaches the unit in the
  // cycle of the acceptance. The set in force is latched in the cycle
  // before the change and in the cycle of it, each on a pass of its own.
  task automatic temp_meet(int from, int to, bit [7:0] base, int bytes, int value, bit wait_rise, string name);
    bit [39:0] seen [2];
    int        old_value;
    int        t_new;
    int        p_new;
    int        t_old;
    int        p_old;
    int        latch;
    longint    changed;
    longint    w;
    int        phase;

    old_value = u_ref.reg_value(base);
    t_old     = u_ref.temp_force_t_eff();
    phase     = temp_phase();
    for (int pass = 0; pass < 2; pass++) begin
      latch = TEMP_REG_LAT - 1 + pass;
      u_host.temp_set(3'(to), phase);
      changed = u_host.temp_cycle;
      w       = changed + TEMP_PIN_ACC - 1;
      goto_cycle(w - bytes + 1);
      for (int i = 0; i < bytes; i++) u_host.plan_write(base + 8'(i), 8'(value >> (8 * i)));
      u_host.plan_idle(latch - 1);
      for (int i = 0; i < UOD_TEMP_STAT_BYTES; i++) u_host.plan_read(UOD_REG_TEMP_STAT + 8'(i));
      u_host.plan_run();
      if (u_host.burst_first + bytes - 1 != w)
        check_fail($sformatf("%s: write in cycle %0d, planned for %0d", name, u_host.burst_first + bytes - 1, w));
      for (int i = 0; i < UOD_TEMP_STAT_BYTES; i++) seen[pass][8*i +: 8] = u_host.burst_data[bytes - 1 + latch + i];
      t_new = temp_t_of(u_ref.temp_range_use());
      p_new = temp_p_of(u_ref.temp_range_use());
      u_host.regw_n(base, bytes, old_value);
      u_host.temp_set(3'(from), temp_phase());
      repeat (TEMP_SETTLE) @(posedge clk);
    end
    p_old = seen[0][UOD_TEMP_F_PTHR +: 11];
    temp_expect(seen[0], to, -1, -1, t_old, -1, {name, ", cycle before the set changes"});
    if (wait_rise) temp_expect(seen[1], to, 1, -1, t_old, p_old, {name, ", the whole set waits"});
    else temp_expect(seen[1], to, 0, -1, t_new, p_new, {name, ", cycle the set changes"});
    $display("tb: %s meeting the acceptance of range %0d: T_eff %0d P %0d, then T_eff %0d P %0d", name, to,
             seen[0][UOD_TEMP_F_TEFF +: 11], seen[0][UOD_TEMP_F_PTHR +: 11], seen[1][UOD_TEMP_F_TEFF +: 11],
             seen[1][UOD_TEMP_F_PTHR +: 11]);
  endtask

  // One register write, then TEMP_STAT against the set the registers give
  // (or, for a rise that waits, the set in force before) after four cycles
  task automatic temp_write_check(bit [7:0] base, int bytes, int value, bit wait_rise, string name);
    bit [39:0] seen;
    longint    at;
    int        t_old;
    int        p_old;
    t_old = u_ref.temp_force_t_eff();
    u_host.temp_stat_read(seen, at);
    p_old = seen[UOD_TEMP_F_PTHR +: 11];
    u_host.regw_n(base, bytes, value);
    repeat (TEMP_REG_LAT + 1) @(posedge clk);
    u_host.temp_stat_read(seen, at);
    if (wait_rise) temp_expect(seen, -1, 1, -1, t_old, p_old, name);
    else temp_expect(seen, -1, 0, -1, temp_t_of(u_ref.temp_range_use()), temp_p_of(u_ref.temp_range_use()), name);
    $display("tb: %s: %s", name, temp_text(seen));
  endtask

  task automatic test_temp_same_cycle();
    bit [39:0] seen;
    bit [7:0]  low;
    longint    rose;
    longint    fell;
    longint    w;
    longint    at;
    int        span;

    start_block(6);
    u_host.backoff_enable = 0;
    temp_distinct_scales();
    temp_move(2);

    // Acceptance of range 3 meeting each register write
    temp_meet(2, 3, UOD_REG_TEMP_SCALE0 + 8'd3, 1, 2, 0, "TEMP_SCALE3");
    temp_meet(2, 3, UOD_REG_TEMP_SCALE0 + 8'd2, 1, 2, 0, "TEMP_SCALE2");
    temp_meet(2, 3, UOD_REG_MIT_THR, 2, 1536, 0, "MIT_THR");
    temp_meet(2, 3, UOD_REG_MIT_PTHR, 2, 256, 0, "MIT_PTHR");
    temp_meet(2, 3, UOD_REG_MIT_CTL, 1, 0, 0, "MIT_CTL");
    u_host.regw(UOD_REG_TEMP_CTL, 8'h86);
    repeat (TEMP_SETTLE) @(posedge clk);
    temp_meet(2, 3, UOD_REG_TEMP_CTL, 1, 8'h06, 0, "TEMP_CTL");
    u_host.regw(UOD_REG_TEMP_CTL, 8'h00);
    repeat (TEMP_SETTLE) @(posedge clk);

    // In an episode the rule applies to the whole set
    u_host.regw_n(UOD_REG_MIT_HOLD, 2, TEMP_ALERT_HOLD);
    u_alert.hold = TEMP_ALERT_HOLD;
    temp_alert_at.delete();
    temp_recording    = 1;
    u_alert.threshold = u_ref.temp_force_t_eff();
    temp_episode(TEMP_EPISODE_B, 600, u_ref.temp_force_hot(), rose);
    // A hotter range whose scale a write raises in the same cycle: a rise
    temp_meet(2, 4, UOD_REG_TEMP_SCALE0 + 8'd4, 1, 15, 1, "TEMP_SCALE4 in an episode");
    // Lower H, and H kept with P raised and lowered, apply at once
    temp_write_check(UOD_REG_TEMP_SCALE0 + 8'd2, 1, 10, 0, "TEMP_SCALE2 lowering in an episode");
    temp_write_check(UOD_REG_MIT_PTHR, 2, 1000, 0, "MIT_PTHR raising P in an episode");
    temp_write_check(UOD_REG_MIT_PTHR, 2, 768, 0, "MIT_PTHR lowering P in an episode");
    // Radius 2 to 1 with T_eff kept raises H by 2, which waits
    temp_write_check(UOD_REG_MIT_CTL, 1, 0, 1, "radius 1 in an episode");
    temp_service();
    temp_alert_fall(rose, 2 * TEMP_ALERT_HOLD, fell);
    span = int'(fell - rose);
    $display("tb: episode from cycle %0d to %0d, %0d cycles", rose, fell, span);
    repeat (8) @(posedge clk);
    u_host.temp_stat_read(seen, at);
    temp_expect(seen, 2, 0, 2, temp_t_of(2), temp_p_of(2), "radius 1 after the episode");

    // The same episode again. Radius 1 to 2 lowers H by 2 at once, a rise
    // waits, and a lowering is planned to be the candidate of the first
    // quiet cycle.
    u_alert.threshold = u_ref.temp_force_t_eff();
    temp_episode(TEMP_EPISODE_B, 640, u_ref.temp_force_hot(), rose);
    temp_write_check(UOD_REG_MIT_CTL, 1, 1, 0, "radius 2 in an episode");
    temp_write_check(UOD_REG_TEMP_SCALE0 + 8'd2, 1, 13, 1, "TEMP_SCALE2 rising in an episode");
    temp_service();
    w = rose + span - (TEMP_REG_LAT - 1);
    goto_cycle(w);
    u_host.plan_write(UOD_REG_TEMP_SCALE0 + 8'd2, 8'd6);
    repeat (TEMP_REG_LAT - 1) u_host.plan_read(UOD_REG_TEMP_STAT);
    for (int i = 0; i < UOD_TEMP_STAT_BYTES; i++) u_host.plan_read(UOD_REG_TEMP_STAT + 8'(i));
    u_host.plan_run();
    if (u_host.burst_first != w) check_fail($sformatf("lowering written in cycle %0d, planned for %0d", u_host.burst_first, w));
    temp_alert_fall(w - 2, 4 * TEMP_ALERT_HOLD, fell);
    if (fell != w + TEMP_REG_LAT - 1)
      check_fail($sformatf("the episode ended in cycle %0d, not %0d cycles after its start as the first one did", fell,
                           span));
    for (int i = 1; i < TEMP_REG_LAT; i++) begin
      low = temp_low(i);
      if (low[3] != (i < TEMP_REG_LAT - 1))
        check_fail($sformatf("lowering written in cycle %0d: rise waiting %0d in cycle %0d", w, low[3], w + i));
    end
    for (int i = 0; i < UOD_TEMP_STAT_BYTES; i++) seen[8*i +: 8] = u_host.burst_data[TEMP_REG_LAT + i];
    temp_expect(seen, 2, 0, 2, temp_t_of(2), temp_p_of(2), "lowering in the first quiet cycle");
    $display("tb: lowering the candidate of the first quiet cycle %0d: T_eff %0d in force from cycle %0d, the rise gone",
             fell, seen[UOD_TEMP_F_TEFF +: 11], fell + 1);
    temp_recording = 0;
  endtask

  // ==========================================================================
  // Reset
  // ==========================================================================
  // Reset with the filter counting towards range 6. In the first cycle
  // after reset ends TEMP_STAT's low byte is read (the first register
  // access), optionally with an ACT, and REF_INIT is written in the next.
  // TEMP_STAT is latched again in cycle R+2+offset when offset is above 0,
  // and the low byte is polled until the pin is accepted again.
  task automatic temp_reset_pass(int offset, bit act_first, output bit [39:0] seen, output longint accepted_at);
    longint   start;
    int       bytes_at;
    bit [7:0] low;

    u_host.temp_set(3'd6, temp_phase());
    repeat (8) @(posedge clk);
    reset_org(org_x4, 8);
    start = u_ref.accept_from;
    fork
      if (act_first) early_row(UOD_ROP_ACT, 3, 17'd40, start, 0);
      begin
        goto_cycle(start);
        u_host.plan_read(UOD_REG_TEMP_STAT);
        u_host.plan_write(UOD_REG_REF_INIT, 8'h82);
        if (offset > 0) begin
          u_host.plan_idle(offset - 2);
          u_host.plan_read(UOD_REG_TEMP_STAT);
        end
        for (int i = 1; i < UOD_TEMP_STAT_BYTES; i++) u_host.plan_read(UOD_REG_TEMP_STAT + 8'(i));
        repeat (24) u_host.plan_read(UOD_REG_TEMP_STAT);
        u_host.plan_run();
        if (u_host.burst_first != start)
          check_fail($sformatf("first access in cycle %0d, not %0d", u_host.burst_first, start));
      end
    join
    // Bytes 1 to 4 follow the latching read, or the REF_INIT write after it
    bytes_at = (offset > 0) ? offset : 1;
    seen     = '0;
    seen[7:0] = u_host.burst_data[offset];
    for (int i = 1; i < UOD_TEMP_STAT_BYTES; i++) seen[8*i +: 8] = u_host.burst_data[bytes_at + i];
    accepted_at = -1;
    for (int i = bytes_at + UOD_TEMP_STAT_BYTES; i < u_host.burst_data.size(); i++) begin
      low = u_host.burst_data[i];
      if (accepted_at < 0 && low[2:0] == 3'd6) accepted_at = start + i;
      if (accepted_at < 0 && low[2:0] != 3'd0)
        check_fail($sformatf("accepted %0d in cycle %0d after reset", low[2:0], start + i));
    end
  endtask

  task automatic test_temp_reset();
    bit [39:0] seen;
    longint    accepted_at;
    longint    rose;
    longint    at;
    int        scales [8];

    // First access: the reset values, and the ACT of the same cycle refused
    start_block(2);
    temp_move(3);
    temp_reset_pass(0, 1, seen, accepted_at);
    temp_expect(seen, 0, 0, 0, 2047, 2047, "first cycle after reset ends");
    // S shows the pin from R+4 and holds it 16 cycles
    if (accepted_at != u_ref.accept_from + 18)
      check_fail($sformatf("pin accepted in cycle %0d after reset, expected %0d (R+20)", accepted_at,
                           u_ref.accept_from + 18));
    $display("tb: reset: TEMP_STAT %s in cycle R+2, pin accepted again in cycle R+%0d", temp_text(seen),
             accepted_at - u_ref.accept_from + 2);
    u_host.regw(UOD_REG_T_REFI, 8'hFF);
    u_host.regw(UOD_REG_T_REFI + 1, 8'hFF);
    wait_init();
    check_viol(6'h08, "ACT in the first cycle after reset ends");
    clear_viol();

    // The set of the reset registers in force from the third cycle after
    // reset ends
    temp_move(3);
    temp_reset_pass(2, 0, seen, accepted_at);
    temp_expect(seen, 0, 0, 0, 1024, 768, "third cycle after reset ends");
    $display("tb: reset: TEMP_STAT %s in cycle R+4", temp_text(seen));
    u_host.regw(UOD_REG_T_REFI, 8'hFF);
    u_host.regw(UOD_REG_T_REFI + 1, 8'hFF);
    wait_init();

    // Reset with a rise waiting in an episode
    u_host.backoff_enable = 0;
    scales = '{7, 15, 15, 15, 15, 15, 15, 15};
    temp_program(200, 150, 1'b1, scales);
    temp_move(0);
    u_host.regw_n(UOD_REG_MIT_HOLD, 2, TEMP_ALERT_HOLD);
    u_alert.hold = TEMP_ALERT_HOLD;
    temp_alert_at.delete();
    temp_recording = 1;
    temp_episode(TEMP_EPISODE_B, 700, 96, rose);
    u_host.regw(UOD_REG_TEMP_SCALE0, 8'd15);
    repeat (TEMP_REG_LAT + 1) @(posedge clk);
    u_host.temp_stat_read(seen, at);
    temp_expect(seen, 0, 1, 0, 100, -1, "rise waiting before the reset");
    temp_recording = 0;
    temp_reset_pass(0, 0, seen, accepted_at);
    temp_expect(seen, 0, 0, 0, 2047, 2047, "reset with a rise waiting");
    if (alert !== 1'b0) check_fail("alert high after the reset");
    u_host.temp_stat_read(seen, at);
    temp_expect(seen, 6, 0, 6, 1024, 768, "after the reset with a rise waiting");
    $display("tb: reset with a rise waiting: TEMP_STAT %s afterwards", temp_text(seen));
    u_host.regw(UOD_REG_T_REFI, 8'hFF);
    u_host.regw(UOD_REG_T_REFI + 1, 8'hFF);
    wait_init();
  endtask
