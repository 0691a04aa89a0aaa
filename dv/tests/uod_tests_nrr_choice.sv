// ============================================================================
// uod_tests_nrr_choice.sv : NRR step choice against a threshold lowering
// ============================================================================

  // ==========================================================================
  // Common steps
  // ==========================================================================
  // MIT_THR 64 with radius 2 gives H 60. Each lowering takes T_eff to 60 and
  // H to 56, so the three rows tracked at 57 to 59 turn hot together.
  localparam int CHOICE_T_HIGH  = 64;
  localparam int CHOICE_T_LOW   = 60;
  localparam int CHOICE_SCALE   = 14;
  localparam int CHOICE_RADIUS  = 2;
  localparam int CHOICE_HOT     = CHOICE_T_HIGH - 2 * CHOICE_RADIUS;
  localparam int CHOICE_ROWS    = 3;
  localparam int CHOICE_FIRST   = 700;
  localparam int CHOICE_SPACING = 10;
  localparam int CHOICE_REUSE   = 40;
  localparam int CHOICE_NRR_ROW = 900;
  localparam int CHOICE_HELD    = 960;
  localparam int CHOICE_EARLIER = 500;
  localparam int CHOICE_BANKS   = 31;

  typedef enum int {
    CHOICE_NONE,
    CHOICE_PENDING,
    CHOICE_DIRECTED,
    CHOICE_OTHER
  } choice_outcome_e;

  function automatic string choice_letter(choice_outcome_e outcome);
    case (outcome)
      CHOICE_NONE:     return "none";
      CHOICE_PENDING:  return "P";
      CHOICE_DIRECTED: return "D";
      default:         return "other";
    endcase
  endfunction

  function automatic string choice_name(choice_outcome_e outcome);
    case (outcome)
      CHOICE_NONE:     return "no step";
      CHOICE_PENDING:  return "pending step";
      CHOICE_DIRECTED: return "directed step";
      default:         return "other activations";
    endcase
  endfunction

  // The register write that commits a lowering (or the return to the high
  // threshold) in cycle w. MIT_THR stages its low byte in cycle w-1.
  task automatic choice_write(string cause, bit lower, longint w);
    longint at;
    case (cause)
      "thr": begin
        goto_cycle(w - 1);
        u_host.plan_write(UOD_REG_MIT_THR, 8'(lower ? CHOICE_T_LOW : CHOICE_T_HIGH));
        u_host.plan_write(UOD_REG_MIT_THR + 1, 8'(0));
        u_host.plan_run();
        at = u_host.burst_first + 1;
      end
      default: begin
        goto_cycle(w);
        u_host.plan_write(UOD_REG_TEMP_SCALE0, 8'(lower ? CHOICE_SCALE : UOD_TEMP_SCALE_RESET));
        u_host.plan_run();
        at = u_host.burst_first;
      end
    endcase
    if (at != w) check_fail($sformatf("threshold write committed in cycle %0d, planned for %0d", at, w));
  endtask

  task automatic choice_expect_t_eff(int expected, string where);
    bit [39:0] seen;
    longint    at;
    u_host.temp_stat_read(seen, at);
    if (seen[UOD_TEMP_F_TEFF +: 11] != 11'(expected))
      check_fail($sformatf("%s: TEMP_STAT shows T_eff %0d, expected %0d", where, seen[UOD_TEMP_F_TEFF +: 11],
                           expected));
  endtask

  // An NRR to an idle bank with no lowering, which gives the cycle of its
  // first lane B ACT counted from the NRR
  task automatic choice_reference_step(int bank, output int first_act);
    longint start;
    int     seen [$];
    neighbor_quiet();
    nrr_issue(bank, 17'(CHOICE_NRR_ROW), start);
    goto_cycle(start + nrr_length() + 4);
    neighbor_expect_step(bank, CHOICE_NRR_ROW, start, start + nrr_length(), "NRR without a lowering");
    neighbor_expect_status(32'd0, 1'b0, 0, "NRR without a lowering");
    first_act = -1;
    for (int i = 0; i < u_array.lane_b_cycle.size() && first_act < 0; i++)
      if (u_array.lane_b_cycle[i] >= start && u_array.lane_b_bank[i] == 5'(bank) &&
          u_array.lane_b_op[i] == UOD_AOP_ACT)
        first_act = int'(u_array.lane_b_cycle[i] - start);
    $display("tb: NRR without a lowering: first lane B ACT in cycle s+%0d", first_act);
    if (first_act < 0) check_fail("NRR without a lowering ran no step");
  endtask

  // A request held in the bank before the sweep's NRR: a row made hot, an
  // NRR that meets it, and RFMs until the episode ends
  task automatic choice_fill_holder(int bank, int round, string where);
    longint start;
    int     hot_row;
    hot_row = CHOICE_EARLIER + CHOICE_REUSE * round;
    neighbor_quiet();
    u_array.preset_count(5'(bank), 18'(hot_row), CHOICE_HOT - 1);
    hammer_row(bank, hot_row, 1);
    repeat (12) @(posedge clk);
    neighbor_request(bank, CHOICE_HELD, start);
    neighbor_expect_step(bank, hot_row, start, start + nrr_length(), {where, ", NRR that fills the holder"});
    neighbor_end_episode({where, ", episode that fills the holder"});
    neighbor_expect_status(32'(1) << bank, 1'b0, 0, {where, ", holder filled"});
  endtask

  // ==========================================================================
  // One NRR with a lowering committed offset cycles after it
  // ==========================================================================
  // Rows at H-1, H-2 and H-3 are tracked from one host ACT each, the highest
  // last. The NRR is issued in cycle s and the lowering committed in cycle
  // w = s + offset, so the rows are hot from cycle w+4 (interface
  // specification, section 15.3). The slot must run exactly one step
  // (section 16.3): the pending step on the highest row with the NRR's row
  // held when the rows were hot at the NRR, the directed step when they
  // turned hot only after the step started, and either of the two in
  // between (section 17). With the holder full the pending step drops the
  // NRR's row, and the directed step leaves the earlier request held.
  task automatic choice_one(string cause, bit full, int offset, int bank, int round, int first_act,
                            output choice_outcome_e outcome);
    int        rows [CHOICE_ROWS];
    int        counts [CHOICE_ROWS];
    int        seen [$];
    int        pending_rows [$];
    int        directed_rows [$];
    int        nrr_prow;
    int        length;
    int        hot_from;
    int        nrr_before;
    int        held_prow;
    bit [31:0] pending;
    bit [31:0] held_expected;
    bit        drop_expected;
    bit [31:0] held;
    bit        dropped;
    int        drop_bank;
    longint    s;
    longint    w;
    longint    issued;
    longint    start;
    bit        accepted;
    string     where;
    string     expected;

    where     = $sformatf("offset %0d, bank %0d", offset, bank);
    nrr_prow  = int'(u_ref.map_row(5'(bank), 17'(CHOICE_NRR_ROW)));
    held_prow = full ? int'(u_ref.map_row(5'(bank), 17'(CHOICE_HELD))) : nrr_prow;
    length    = nrr_length();
    if (full) choice_fill_holder(bank, round, where);

    // Rows just below hot, tracked by host ACTs, the highest activated last
    neighbor_quiet();
    for (int i = CHOICE_ROWS - 1; i >= 0; i--) begin
      rows[i]   = CHOICE_FIRST + CHOICE_REUSE * round + CHOICE_SPACING * i;
      counts[i] = CHOICE_HOT - 1 - i;
      u_array.preset_count(5'(bank), 18'(rows[i]), counts[i] - 1);
      hammer_row(bank, rows[i], 1);
    end
    repeat (20) @(posedge clk);
    #0.2ns;
    foreach (rows[i]) neighbor_expect_field(bank, rows[i], counts[i], {where, ", before the NRR"});
    neighbor_pending(pending);
    if (alert !== 1'b0 || pending != 0)
      check_fail($sformatf("%s: alert %b and MIT_PEND %h with the rows below H", where, alert, pending));
    nrr_before = u_array.field_count(5'(bank), 18'(nrr_prow));

    // NRR in cycle s, lowering committed in cycle s + offset
    neighbor_quiet();
    s = cycle + 12 + ((offset < 0) ? -offset : 0);
    w = s + offset;
    hot_from = offset + TEMP_REG_LAT;
    temp_alert_at.delete();
    temp_recording = 1;
    fork
      begin
        early_row(UOD_ROP_NRR, bank, 17'(CHOICE_NRR_ROW), s, 0);
        issued   = u_host.last_cycle;
        accepted = u_host.last_executed;
      end
      choice_write(cause, 1'b1, w);
    join
    if (issued != s || !accepted)
      check_fail($sformatf("%s: NRR in cycle %0d %s, planned for %0d", where, issued,
                           accepted ? "accepted" : "dropped", s));
    goto_cycle(s + length + 4);
    temp_recording = 0;

    // Alert in the cycle after the lower set is in force
    if (temp_alert_at[w + TEMP_REG_LAT] != 1'b0 || temp_alert_at[w + TEMP_REG_LAT + 1] != 1'b1)
      check_fail($sformatf("%s: alert %0d in cycle w+4 and %0d in w+5, expected 0 and 1", where,
                           temp_alert_at[w + TEMP_REG_LAT], temp_alert_at[w + TEMP_REG_LAT + 1]));

    // The one step of the slot
    lane_b_acts(bank, s, s + length, seen);
    nrr_step_rows(18'(rows[0]), CHOICE_RADIUS, pending_rows);
    nrr_step_rows(18'(nrr_prow), CHOICE_RADIUS, directed_rows);
    if (seen.size() == 0) outcome = CHOICE_NONE;
    else if (seen == pending_rows) outcome = CHOICE_PENDING;
    else if (seen == directed_rows) outcome = CHOICE_DIRECTED;
    else outcome = CHOICE_OTHER;
    neighbor_status(held, dropped, drop_bank);
    $display("tb: %s: NRR in cycle %0d, lowering in cycle %0d, rows hot from s%s%0d: %s, lane B ACTs%s, NRR_PEND %h, drop %0d",
             where, s, w, (hot_from < 0) ? "" : "+", hot_from, choice_name(outcome), nrr_rows_text(seen), held, dropped);

    if (hot_from <= 0) expected = "pending";
    else if (hot_from > first_act) expected = "directed";
    else expected = "either";
    if (outcome == CHOICE_NONE || outcome == CHOICE_OTHER ||
        (expected == "pending" && outcome != CHOICE_PENDING) ||
        (expected == "directed" && outcome != CHOICE_DIRECTED))
      check_fail($sformatf({"%s: the NRR slot ran %s (lane B ACTs%s), expected %s: the pending step on row %0d%s ",
                            "or the directed step on row %0d%s"}, where, choice_name(outcome), nrr_rows_text(seen),
                           (expected == "either") ? "exactly one step" : {"the ", expected, " step"}, rows[0],
                           nrr_rows_text(pending_rows), nrr_prow, nrr_rows_text(directed_rows)));
    if (expected == "either" && outcome == CHOICE_PENDING) u_ref.cover_hit("nrr_hot_before_step_pending");
    if (expected == "either" && outcome == CHOICE_DIRECTED) u_ref.cover_hit("nrr_hot_before_step_directed");

    // Holder, drop and counters as the step leaves them
    held_expected = (full || outcome != CHOICE_DIRECTED) ? 32'(1) << bank : 32'd0;
    drop_expected = full && outcome != CHOICE_DIRECTED;
    if (held != held_expected || dropped != drop_expected || drop_bank != (drop_expected ? bank : 0))
      check_fail($sformatf("%s: after the %s NRR_PEND %h, MIT_STAT bit 1 %0d, NRR_DROP %0d, expected %h, %0d, %0d",
                           where, choice_name(outcome), held, dropped, drop_bank, held_expected, drop_expected,
                           drop_expected ? bank : 0));
    if (outcome == CHOICE_PENDING) begin
      neighbor_expect_field(bank, rows[0], 1, {where, ", highest row after its step"});
      neighbor_expect_field(bank, nrr_prow, nrr_before, {where, ", held NRR row"});
    end
    if (outcome == CHOICE_DIRECTED) begin
      neighbor_expect_field(bank, rows[0], counts[0], {where, ", highest row after the directed step"});
      neighbor_expect_field(bank, nrr_prow, 1, {where, ", NRR row after its step"});
    end
    for (int i = 1; i < CHOICE_ROWS; i++) neighbor_expect_field(bank, rows[i], counts[i], {where, ", lower rows"});
    neighbor_pending(pending);
    if (!pending[bank] || alert !== 1'b1)
      check_fail($sformatf("%s: MIT_PEND %h and alert %b after the slot, hot rows are left", where, pending, alert));
    choice_expect_t_eff(CHOICE_T_LOW, {where, ", lower set in force"});

    // RFMs end the episode, a REFAB runs a held row, then the high threshold
    neighbor_end_episode(where);
    if (dropped) neighbor_clear_drop();
    if (held[bank]) begin
      neighbor_refresh(1'b0, bank, start, length);
      neighbor_expect_step(bank, held_prow, start, start + length, {where, ", held row in the REFAB"});
      neighbor_expect_field(bank, held_prow, 1, {where, ", held row after the REFAB"});
    end
    neighbor_expect_status(32'd0, 1'b0, 0, {where, ", at the end"});
    choice_write(cause, 1'b0, cycle + 2);
    repeat (TEMP_REG_LAT + 2) @(posedge clk);
    choice_expect_t_eff(CHOICE_T_HIGH, {where, ", high threshold again"});
  endtask

  // ==========================================================================
  // Sweep of the lowering across the choice of the NRR step
  // (+lower_by=thr or scale, +holder=empty or full, +offset_first=N,
  // +offset_last=N)
  // ==========================================================================
  task automatic test_nrr_choice_lowering();
    string           cause;
    string           holder;
    int              first;
    int              last;
    int              first_act;
    int              index;
    int              offsets [$];
    choice_outcome_e outcomes [$];
    choice_outcome_e outcome;
    string           line;

    if (!$value$plusargs("lower_by=%s", cause)) cause = "thr";
    if (cause != "thr" && cause != "scale") $fatal(1, "tb: +lower_by=%s, expected thr or scale", cause);
    if (!$value$plusargs("holder=%s", holder)) holder = "empty";
    if (holder != "empty" && holder != "full") $fatal(1, "tb: +holder=%s, expected empty or full", holder);
    if (!$value$plusargs("offset_first=%d", first)) first = -8;
    if (!$value$plusargs("offset_last=%d", last)) last = 24;

    start_block(6);
    set_threshold(CHOICE_T_HIGH, 1'b1);
    u_host.backoff_enable = 0;
    repeat (TEMP_SETTLE) @(posedge clk);
    choice_expect_t_eff(CHOICE_T_HIGH, "before the sweep");
    $display("tb: lowering by %s, T_eff %0d to %0d, holder %s, offsets %0d to %0d", cause, CHOICE_T_HIGH,
             CHOICE_T_LOW, holder, first, last);

    choice_reference_step(0, first_act);
    if (first + TEMP_REG_LAT > 0 || last + TEMP_REG_LAT <= first_act)
      check_fail($sformatf("offsets %0d to %0d do not pass the start of the step (s+%0d) on both sides", first, last,
                           first_act));

    index = 0;
    for (int offset = first; offset <= last; offset++) begin
      choice_one(cause, holder == "full", offset, 1 + index % CHOICE_BANKS, index / CHOICE_BANKS, first_act, outcome);
      offsets.push_back(offset);
      outcomes.push_back(outcome);
      index++;
    end

    line = "";
    foreach (offsets[i]) line = {line, $sformatf(" %0d:%s", offsets[i], choice_letter(outcomes[i]))};
    $display("tb: outcome by offset (P pending step, D directed step):%s", line);
    $display("METRIC max_over_T %0d", u_array.max_true_count - CHOICE_T_HIGH);
    check_viol(6'h00, "NRRs across a lowering");
  endtask
