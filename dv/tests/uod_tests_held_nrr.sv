// ============================================================================
// uod_tests_held_nrr.sv : held NRR requests in REF slots and NRR pairs
// ============================================================================

  // ==========================================================================
  // Common steps
  // ==========================================================================
  localparam int HELD_THRESHOLD = 30;
  localparam int HELD_LOW       = 3;

  typedef enum {
    HELD_REFSB,
    HELD_REFAB_FLOOR,
    HELD_REFAB_RESET
  } held_slot_e;

  // Rows of the step that the reference model predicts for the last NRR of
  // a bank, checked against the array model's adjacency
  task automatic held_predicted(int bank, int radius, output bit [17:0] prow, output int rows [$]);
    int adjacent [$];
    rows.delete();
    if (!u_ref.nrr_last_prow(bank, prow)) begin
      check_fail($sformatf("the model holds no NRR of bank %0d", bank));
      return;
    end
    u_ref.directed_step_rows(prow, radius, rows);
    nrr_step_rows(prow, radius, adjacent);
    if (rows != adjacent)
      check_fail($sformatf("model victims of bank %0d row %s are%s, the array's%s", bank, nrr_row_text(int'(prow)),
                           nrr_rows_text(rows), nrr_rows_text(adjacent)));
  endtask

  // Lane B ACTs of banks other than bank from cycle first on, and lane B
  // operations from cycle last on
  task automatic held_lane_b(int bank, longint first, longint last, output int stray, output int outside);
    stray   = 0;
    outside = 0;
    for (int i = 0; i < u_array.lane_b_cycle.size(); i++) begin
      if (u_array.lane_b_cycle[i] < first) continue;
      if (u_array.lane_b_cycle[i] >= last) outside++;
      if (u_array.lane_b_op[i] == UOD_AOP_ACT && u_array.lane_b_bank[i] != 5'(bank)) stray++;
    end
  endtask

  // Counter fields of a row and its neighbours within 2
  task automatic held_preset(int bank, int row, int count);
    bit [17:0] nrow;
    u_array.preset_count(5'(bank), 18'(row), count);
    for (int d = -2; d <= 2; d++)
      if (d != 0 && u_array.neighbour(18'(row), d, nrow)) u_array.preset_count(5'(bank), nrow, HELD_LOW);
  endtask

  task automatic held_expect_field(int bank, int row, int expected, string where);
    int count;
    count = u_array.field_count(5'(bank), 18'(row));
    if (count != expected)
      check_fail($sformatf("%s: counter of bank %0d row %s is %0d, expected %0d", where, bank, nrr_row_text(row), count,
                           expected));
  endtask

  // Refreshes of each bank in a window against the banks a slot covers
  task automatic held_expect_refreshes(bit [31:0] covered, longint first, longint last, string where);
    int per_bank [32];
    refresh_count(first, last, per_bank);
    for (int b = 0; b < 32; b++)
      if (per_bank[b] != (covered[b] ? 1 : 0))
        check_fail($sformatf("%s: bank %0d refreshed %0d groups, expected %0d", where, b, per_bank[b], covered[b] ? 1 : 0));
  endtask

  function automatic string held_slot_name(held_slot_e kind);
    case (kind)
      HELD_REFSB:       return "REFSB";
      HELD_REFAB_FLOOR: return "REFAB at 136";
      default:          return "REFAB at 164";
    endcase
  endfunction

  // A REF slot that must run the held request of bank as its only lane B
  // step, with every covered bank refreshed
  task automatic held_expect_slot(int bank, bit same_bank, int radius, int named, string where);
    longint    start;
    int        length;
    int        seen [$];
    int        expected [$];
    int        prior [$];
    int        stray;
    int        outside;
    bit [17:0] prow;
    bit [31:0] covered;

    held_predicted(bank, radius, prow, expected);
    if (int'(prow) != named)
      check_fail($sformatf("%s: model maps the NRR of bank %0d to row %s, expected %0d", where, bank,
                           nrr_row_text(int'(prow)), named));
    foreach (expected[i]) prior.push_back(u_array.field_count(5'(bank), 18'(expected[i])));
    neighbor_refresh(same_bank, bank, start, length);
    lane_b_acts(bank, start, start + length, seen);
    $display("tb: %s: lane B ACTs of bank %0d in the slot of cycle %0d:%s", where, bank, start, nrr_rows_text(seen));
    if (seen != expected)
      check_fail($sformatf("%s: lane B ACTs of bank %0d in the slot were%s, expected the held step%s", where, bank,
                           nrr_rows_text(seen), nrr_rows_text(expected)));
    held_lane_b(bank, start, start + length, stray, outside);
    if (stray != 0) check_fail($sformatf("%s: %0d lane B ACTs of other banks in the slot", where, stray));
    if (outside != 0) check_fail($sformatf("%s: %0d lane B operations after the slot ended", where, outside));
    covered = same_bank ? u_ref.slot_banks(UOD_ROP_REFSB, 3'd0, 2'(bank % 4)) : '1;
    held_expect_refreshes(covered, start, start + length, where);
    held_expect_field(bank, named, 1, where);
    for (int i = 0; i < expected.size() - 1; i++)
      if (prior[i] >= 0 && prior[i] < UOD_CNT_MAX) held_expect_field(bank, expected[i], prior[i] + 1, where);
    neighbor_expect_status('0, 1'b0, 0, where);
    if (alert !== 1'b0) check_fail($sformatf("%s: alert high after the held step", where));
  endtask

  // ==========================================================================
  // A held request of a bank early or late in the refresh order runs in the
  // next REF slot covering it
  // ==========================================================================
  task automatic held_case(int bank, held_slot_e kind, int radius, int base, string where);
    int        hot_row;
    int        named;
    int        hot;
    longint    start;
    int        seen [$];
    int        expected [$];
    bit [31:0] pending;

    hot_row = base;
    named   = base + 40;
    hot     = HELD_THRESHOLD - 2 * radius;
    held_preset(bank, hot_row, hot - 1);
    held_preset(bank, named, HELD_LOW);

    // The hot row meets the NRR, whose row goes into the holder
    neighbor_quiet();
    hammer_row(bank, hot_row, 1);
    repeat (12) @(posedge clk);
    #0.2ns;
    if (alert !== 1'b1) check_fail($sformatf("%s: no alert after row %0d became hot", where, hot_row));
    neighbor_pending(pending);
    if (!pending[bank]) check_fail($sformatf("%s: MIT_PEND %h without bank %0d", where, pending, bank));
    neighbor_request(bank, named, start);
    u_ref.directed_step_rows(18'(hot_row), radius, expected);
    lane_b_acts(bank, start, start + neighbor_length, seen);
    if (seen != expected)
      check_fail($sformatf("%s, NRR slot: lane B ACTs of bank %0d were%s, expected the step on the hot row%s", where,
                           bank, nrr_rows_text(seen), nrr_rows_text(expected)));
    neighbor_expect_status(32'(1) << bank, 1'b0, 0, {where, ", NRR slot"});
    neighbor_end_episode(where);
    neighbor_expect_status(32'(1) << bank, 1'b0, 0, {where, ", after the episode"});
    held_expect_field(bank, named, HELD_LOW, {where, ", before the REF slot"});

    held_expect_slot(bank, kind == HELD_REFSB, radius, named, where);
  endtask

  task automatic test_held_nrr_ref_slot();
    int         banks [7];
    int         base;
    int         radius;
    int         only_slot;
    int         only_radius;
    held_slot_e kind;

    banks = '{28, 31, 16, 21, 2, 5, 7};
    // +held_slot=0, 1 or 2 and +held_radius=1 or 2 run one kind of slot or
    // one radius
    if (!$value$plusargs("held_slot=%d", only_slot)) only_slot = -1;
    if (!$value$plusargs("held_radius=%d", only_radius)) only_radius = 0;
    start_block(6);
    u_host.backoff_enable = 0;
    u_ref.viol_care[UOD_VIOL_REFRESH] = 1'b0;
    u_host.regw_n(UOD_REG_T_REFI, 2, 32'(UOD_TREFI_MIN));
    u_host.regw_n(UOD_REG_MIT_PTHR, 2, 32'd2047);
    u_host.regw_n(UOD_REG_MIT_HOLD, 2, 32'd1);
    all_minima_floor();
    base = 1000;

    for (int r = 0; r < 2; r++) begin
      radius = r + 1;
      if (only_radius != 0 && radius != only_radius) continue;
      set_threshold(HELD_THRESHOLD, radius == 2);
      for (int k = 0; k < 3; k++) begin
        kind = held_slot_e'(k);
        if (only_slot >= 0 && k != only_slot) continue;
        if (kind == HELD_REFAB_FLOOR) u_host.regw_n(UOD_REG_T_RFCAB, 2, 32'(UOD_TRFCAB_MIN));
        if (kind == HELD_REFAB_RESET) u_host.regw_n(UOD_REG_T_RFCAB, 2, 32'(UOD_TRFCAB_RST));
        foreach (banks[i]) begin
          held_case(banks[i], kind, radius, base,
                    $sformatf("bank %0d, %s, radius %0d", banks[i], held_slot_name(kind), radius));
          base += 200;
        end
      end
    end
    $display("tb: held requests of banks 28 31 16 21 2 5 7 checked in their REF slots");
  endtask

  // ==========================================================================
  // NRRs to two banks 1, 2 and 3 cycles apart
  // ==========================================================================
  // The first slot runs its directed step. The second either runs its whole
  // step inside its slot or, with lane B busy, holds its row for the next
  // REF slot, which then runs it.
  task automatic pair_case(int first_bank, int second_bank, int first_row, int second_row, int gap, string where,
                           output bit held);
    longint    start [2];
    int        bank [2];
    int        row [2];
    int        seen [$];
    int        expected [$];
    int        other;
    int        outside;
    bit [17:0] prow;
    bit [31:0] pending;

    bank = '{first_bank, second_bank};
    row  = '{first_row, second_row};
    held = 0;
    foreach (bank[i]) held_preset(bank[i], row[i], HELD_LOW);
    neighbor_quiet();

    start[0] = cycle + 2;
    start[1] = start[0] + gap;
    foreach (bank[i]) begin
      goto_cycle(start[i]);
      u_host.nrr(3'(bank[i] / 4), 2'(bank[i] % 4), 17'(row[i]));
      if (u_host.last_cycle != start[i] || !u_host.last_executed)
        check_fail($sformatf("%s: NRR to bank %0d in cycle %0d (executed %b), intended %0d", where, bank[i],
                             u_host.last_cycle, u_host.last_executed, start[i]));
      neighbor_slot_end[bank[i]] = start[i] + neighbor_length;
    end
    goto_cycle(start[1] + neighbor_length + 4);

    // First slot: its own directed step
    held_predicted(bank[0], nrr_radius(), prow, expected);
    lane_b_acts(bank[0], start[0], start[0] + neighbor_length, seen);
    if (seen != expected)
      check_fail($sformatf("%s: lane B ACTs of bank %0d were%s, expected its directed step%s", where, bank[0],
                           nrr_rows_text(seen), nrr_rows_text(expected)));
    held_expect_field(bank[0], row[0], 1, where);

    // Second slot: the whole step or none
    held_predicted(bank[1], nrr_radius(), prow, expected);
    lane_b_acts(bank[1], start[1], start[1] + neighbor_length, seen);
    if (seen.size() == 0) held = 1;
    else if (seen != expected)
      check_fail($sformatf("%s: lane B ACTs of bank %0d were%s, expected its directed step%s or none", where, bank[1],
                           nrr_rows_text(seen), nrr_rows_text(expected)));
    held_expect_field(bank[1], row[1], held ? HELD_LOW : 1, where);
    $display("tb: %s: second step %s", where, held ? "held" : "ran in its own slot");

    // Nothing else on lane B, nothing dropped, no pending work
    other   = 0;
    outside = 0;
    for (int i = 0; i < u_array.lane_b_cycle.size(); i++) begin
      if (u_array.lane_b_cycle[i] < start[0]) continue;
      if (u_array.lane_b_cycle[i] >= start[1] + neighbor_length) outside++;
      if (u_array.lane_b_op[i] == UOD_AOP_ACT && u_array.lane_b_bank[i] != 5'(bank[0]) &&
          u_array.lane_b_bank[i] != 5'(bank[1]))
        other++;
    end
    if (other != 0) check_fail($sformatf("%s: %0d lane B ACTs of other banks", where, other));
    if (outside != 0) check_fail($sformatf("%s: %0d lane B operations after the second slot ended", where, outside));
    neighbor_expect_status(held ? 32'(1) << bank[1] : '0, 1'b0, 0, where);
    neighbor_pending(pending);
    if (pending != 0 || alert !== 1'b0)
      check_fail($sformatf("%s: MIT_PEND %h alert %b after two directed steps", where, pending, alert));

    // A held row runs in the next REFAB
    if (held) held_expect_slot(bank[1], 1'b0, nrr_radius(), row[1], {where, ", REFAB"});
  endtask

  task automatic test_nrr_back_to_back();
    int pairs [5][2];
    int base;
    int holds;
    bit held;

    pairs = '{'{0, 25}, '{25, 0}, '{3, 17}, '{12, 13}, '{30, 1}};
    start_block(6);
    u_host.backoff_enable = 0;
    u_ref.viol_care[UOD_VIOL_REFRESH] = 1'b0;
    u_host.regw_n(UOD_REG_T_REFI, 2, 32'(UOD_TREFI_MIN));
    all_minima_floor();
    base  = 17'h0AB;
    holds = 0;

    // The example rows first, then new rows for every pair
    for (int gap = 1; gap <= 3; gap++)
      foreach (pairs[p]) begin
        pair_case(pairs[p][0], pairs[p][1], (p == 0 && gap == 1) ? 17'h0AB : base,
                  (p == 0 && gap == 1) ? 17'h0B1 : base + 6, gap,
                  $sformatf("NRR to bank %0d then bank %0d at gap %0d", pairs[p][0], pairs[p][1], gap), held);
        if (held) holds++;
        base += 100;
      end
    $display("tb: %0d of 15 second requests held and run in a REFAB", holds);
  endtask
