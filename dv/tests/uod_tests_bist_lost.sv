// ============================================================================
// uod_tests_bist_lost.sv : self-test start with abort, lost listed banks
// ============================================================================

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int LOST_FAIL_BANK  = 6;
  localparam int LOST_ABORT_BANK = 12;
  localparam int LOST_BANK       = 1;
  localparam int LOST_OTHER_BANK = 9;
  localparam int LOST_SPARE      = 6;
  localparam int LOST_WAIT       = 200000;

  // ==========================================================================
  // Fuse program record
  // ==========================================================================
  bit [4:0]  lost_prog_bank  [$];
  bit [2:0]  lost_prog_entry [$];
  bit [16:0] lost_prog_row   [$];
  bit        lost_prog_req_q;

  initial lost_prog_req_q = 0;

  always @(posedge clk) begin
    if (rst_n === 1'b1 && fuse_prog_req === 1'b1 && !lost_prog_req_q) begin
      lost_prog_bank.push_back(fuse_prog_bank);
      lost_prog_entry.push_back(fuse_prog_entry);
      lost_prog_row.push_back(fuse_prog_row);
    end
    lost_prog_req_q = (rst_n === 1'b1 && fuse_prog_req === 1'b1);
  end

  function automatic int lost_programs_of(int bank, int first);
    int count;
    count = 0;
    for (int i = first; i < lost_prog_bank.size(); i++) if (lost_prog_bank[i] == 5'(bank)) count++;
    return count;
  endfunction

  // ==========================================================================
  // Common steps
  // ==========================================================================
  function automatic bit [31:0] lost_entry(int bank, bit [16:0] row, bit [2:0] state, int index);
    bit [31:0] v;
    v = '0;
    v[UOD_BIST_F_ROW +: 17]  = row;
    v[UOD_BIST_F_BANK +: 5]  = 5'(bank);
    v[UOD_BIST_F_STATE +: 3] = state;
    v[UOD_BIST_F_ENTRY +: 3] = 3'(index);
    return v;
  endfunction

  // BIST_CTL, then the command bytes in consecutive register cycles. The
  // start cycle is the first of them.
  task automatic lost_start_burst(bit repair, int k, bit [7:0] commands [$]);
    u_host.regw(UOD_REG_BIST_CTL, {5'(k), 1'b1, 1'b0, repair});
    foreach (commands[i]) u_host.plan_write(UOD_REG_BIST_CMD, commands[i]);
    u_host.plan_run();
    bist_start_cycle = u_host.burst_first;
    bist_end_cycle   = -1;
  endtask

  task automatic lost_expect_counts(int fail, int skip, int rpr, int unrpr, int spfail, string where);
    int fail_seen;
    int skip_seen;
    int rpr_seen;
    int unrpr_seen;
    int spfail_seen;
    bist_read_counts(fail_seen, skip_seen, rpr_seen, unrpr_seen, spfail_seen);
    if (fail_seen != fail || skip_seen != skip || rpr_seen != rpr || unrpr_seen != unrpr || spfail_seen != spfail)
      check_fail($sformatf("%s: BIST_FAIL %0d SKIP %0d RPR %0d UNRPR %0d SPFAIL %0d, expected %0d %0d %0d %0d %0d",
                           where, fail_seen, skip_seen, rpr_seen, unrpr_seen, spfail_seen, fail, skip, rpr, unrpr,
                           spfail));
  endtask

  task automatic lost_expect_entry(int index, bit [31:0] expected, string where);
    bit [31:0] entry;
    bist_read_entry(index, entry);
    if (entry[27:0] != expected[27:0])
      check_fail($sformatf("%s: BIST_ENTRY %0d reads %h (bank %0d row %h state %0d entry %0d), expected %h", where,
                           index, entry, entry[UOD_BIST_F_BANK +: 5], entry[UOD_BIST_F_ROW +: 17],
                           entry[UOD_BIST_F_STATE +: 3], entry[UOD_BIST_F_ENTRY +: 3], expected));
  endtask

  task automatic lost_expect_stat(bit [7:0] expected, string where);
    byte stat;
    bist_read_stat(stat);
    if (8'(stat) != expected) check_fail($sformatf("%s: BIST_STAT %h at the end, expected %h", where, 8'(stat), expected));
  endtask

  // Every march row took all three elements, and each row the model says the
  // start tests holds the inverse of its background
  function automatic void lost_check_rows(string where);
    bit [135:0] expected;
    bit [135:0] seen;
    int         wrong;
    if (period_rows.size() != u_ref.bist_row_total())
      check_fail($sformatf("%s: %0d march rows, expected %0d", where, period_rows.size(), u_ref.bist_row_total()));
    foreach (period_rows[i])
      if (period_rows[i].reads != PERIOD_ROW_OPS || period_rows[i].writes != PERIOD_ROW_OPS)
        check_fail($sformatf("%s: march row bank %0d row %h took %0d reads and %0d writes", where, period_rows[i].bank,
                             period_rows[i].prow, period_rows[i].reads, period_rows[i].writes));
    wrong = 0;
    foreach (u_ref.bist_tested_bank[i])
      for (int c = 0; c < UOD_NUM_COLS; c++) begin
        expected = ~u_ref.bist_pattern(u_ref.bist_tested_prow[i], 6'(c), u_ref.bist_ctl[UOD_BIST_CTL_CHECKER]);
        expected = u_array.stuck_apply(u_ref.bist_tested_bank[i], u_ref.bist_tested_prow[i], 6'(c), expected);
        seen     = u_array.peek(u_ref.bist_tested_bank[i], u_ref.bist_tested_prow[i], 6'(c));
        if (seen !== expected) begin
          wrong++;
          if (wrong <= 4)
            check_fail($sformatf("%s: bank %0d row %h codeword %0d holds %h, expected %h", where,
                                 u_ref.bist_tested_bank[i], u_ref.bist_tested_prow[i], c, seen, expected));
        end
      end
    if (wrong != 0) check_fail($sformatf("%s: %0d tested codewords without the inverse background", where, wrong));
  endfunction

  // A repaired row opens its spare. x4 only checks the ACT, because the
  // codeword check of the write is an x8 one.
  task automatic lost_check_spare(int bank, bit [16:0] row, int spare, string where);
    if (!u_ref.org_x4) begin
      period_use_spare(bank, row, spare, where);
      return;
    end
    u_host.act(3'(bank / 4), 2'(bank % 4), row);
    u_host.drain();
    if (!u_array.bank_open[bank] || u_array.bank_row[bank] != spare_row(spare))
      check_fail($sformatf("%s: ACT of row %h opened %h, expected spare %0d", where, row, u_array.bank_row[bank], spare));
    u_host.pre(3'(bank / 4), 2'(bank % 4));
  endtask

  // ==========================================================================
  // Start and abort in one write
  // ==========================================================================
  // Every bank but one tests row 0 only. The failing bank also tests spares
  // 6 and 7, and its row 0 holds one stuck cell. Each case starts from a
  // reset with both spares free again, so that a repair made by one case
  // cannot hide the failing row from the next. The abort cases run first,
  // so that the full runs after them leave the array as the model has it.
  task automatic lost_start_setup();
    for (int b = 0; b < 32; b++) period_fuses(b, b == LOST_FAIL_BANK ? 2 : 0);
    for (int e = UOD_NUM_HARD - 2; e < UOD_NUM_HARD; e++) u_fuse.preset(LOST_FAIL_BANK, e, 1'b0, '0);
    start_block(2);
    bist_stuck_clear();
    u_array.stuck_add(5'(LOST_FAIL_BANK), 18'd0, 6'd17, 40, 1'b0);
  endtask

  task automatic lost_abort_case(bit next_cycle, string where);
    int        cycles;
    int        first_program;
    int        fuse_before;
    int        after;
    longint    abort_cycle;
    bit [31:0] entry;
    bit [7:0]  commands [$];

    period_forget();
    first_program = lost_prog_bank.size();
    fuse_before   = u_fuse.programs;
    commands      = '{8'h03};
    if (next_cycle) commands.push_back(8'h01 << UOD_BIST_CMD_ABORT);
    lost_start_burst(1'b1, 0, commands);
    if (next_cycle) abort_cycle = bist_start_cycle + 1;
    else begin
      wait (period_lane_b_open[LOST_ABORT_BANK] && period_open_row[LOST_ABORT_BANK].writes > 8);
      @(negedge clk);
      bist_abort();
      abort_cycle = u_host.reg_cycle;
    end
    bist_wait_end(LOST_WAIT, cycles);

    // Aborted, with no repair and no row opened after the abort reached it.
    // An abort right after the start may still find the first row taken.
    after = 0;
    foreach (period_rows[i]) begin
      if (!next_cycle && period_rows[i].opened > abort_cycle + 1) after++;
      if (period_rows[i].reads != PERIOD_ROW_OPS || period_rows[i].writes != PERIOD_ROW_OPS)
        check_fail($sformatf("%s: march row bank %0d row %h took %0d reads and %0d writes", where, period_rows[i].bank,
                             period_rows[i].prow, period_rows[i].reads, period_rows[i].writes));
    end
    if (after != 0) check_fail($sformatf("%s: %0d march rows opened after the abort", where, after));
    if (lost_prog_bank.size() != first_program || u_fuse.programs != fuse_before)
      check_fail($sformatf("%s: a repair programmed a fuse after the abort", where));
    if (next_cycle) begin
      if (period_rows.size() > 1) check_fail($sformatf("%s: %0d march rows tested", where, period_rows.size()));
      lost_expect_stat(8'h14, where);
      lost_expect_counts(0, 0, 0, 0, 0, where);
      lost_expect_entry(0, '0, where);
    end else begin
      if (period_find_row(LOST_ABORT_BANK, 18'd0) < 0)
        check_fail($sformatf("%s: the row in progress in bank %0d was not completed", where, LOST_ABORT_BANK));
      for (int b = LOST_ABORT_BANK + 1; b < 32; b++)
        if (period_col_ops(b, abort_cycle, bist_end_cycle) != 0)
          check_fail($sformatf("%s: column operations in bank %0d after the abort", where, b));
      lost_expect_stat(8'h1C, where);
      lost_expect_counts(1, 0, 0, 0, 0, where);
      lost_expect_entry(0, lost_entry(LOST_FAIL_BANK, 17'd0, UOD_BIST_E_FAILING, 0), where);
      lost_expect_entry(1, '0, where);
    end
    $display("tb: %s: %0d cycles, %0d march rows, abort written in cycle %0d", where, cycles, period_rows.size(),
             abort_cycle);
  endtask

  task automatic lost_full_case(bit repair, string where);
    int          cycles;
    int          first_program;
    int          fuse_before;
    int unsigned earlier [bit [22:0]];
    byte         stat;
    bit [7:0]    commands [$];

    period_forget();
    bist_act_snapshot(earlier);
    first_program = lost_prog_bank.size();
    fuse_before   = u_fuse.programs;
    commands = '{8'h03};
    lost_start_burst(repair, 0, commands);
    if (!u_ref.bist_running) check_fail($sformatf("%s: the model refused the start", where));
    repeat (4) @(posedge clk);
    bist_read_stat(stat);
    if (!stat[UOD_BIST_STAT_RUN] || stat[UOD_BIST_STAT_ABORT] || stat[UOD_BIST_STAT_REFUSE])
      check_fail($sformatf("%s: BIST_STAT %h after the start, expected running", where, 8'(stat)));
    bist_wait_end(LOST_WAIT, cycles);

    lost_expect_stat(8'h0C, where);
    lost_check_rows(where);
    bist_check_results(where);
    bist_check_acts(earlier, where);
    if (repair) begin
      lost_expect_counts(1, 0, 1, 0, 0, where);
      lost_expect_entry(0, lost_entry(LOST_FAIL_BANK, 17'd0, UOD_BIST_E_REPAIRED, LOST_SPARE), where);
      if (lost_prog_bank.size() != first_program + 1 || u_fuse.programs != fuse_before + 1)
        check_fail($sformatf("%s: %0d fuse programs, expected 1", where, lost_prog_bank.size() - first_program));
      else if (lost_prog_bank[first_program] != 5'(LOST_FAIL_BANK) || lost_prog_entry[first_program] != 3'(LOST_SPARE) ||
               lost_prog_row[first_program] != 17'd0)
        check_fail($sformatf("%s: fuse program of bank %0d entry %0d row %h", where, lost_prog_bank[first_program],
                             lost_prog_entry[first_program], lost_prog_row[first_program]));
      lost_check_spare(LOST_FAIL_BANK, 17'd0, LOST_SPARE, where);
    end else begin
      lost_expect_counts(1, 0, 0, 0, 0, where);
      lost_expect_entry(0, lost_entry(LOST_FAIL_BANK, 17'd0, UOD_BIST_E_FAILING, 0), where);
      if (lost_prog_bank.size() != first_program || u_fuse.programs != fuse_before)
        check_fail($sformatf("%s: a fuse was programmed with the repair bit clear", where));
    end
    lost_expect_entry(1, '0, where);
    $display("tb: %s: %0d cycles, %0d march rows", where, cycles, period_rows.size());
  endtask

  task automatic test_bist_start_abort();
    lost_start_setup();
    lost_abort_case(1'b1, "start+abort, abort in the next cycle");
    lost_start_setup();
    lost_abort_case(1'b0, "start+abort, abort in the march");
    lost_start_setup();
    lost_full_case(1'b0, "start+abort without repair");
    lost_start_setup();
    lost_full_case(1'b1, "start+abort with repair");
    bist_clear();
    u_host.drain();
    $display("tb: bist_start_abort: 4 cases, %0d errors", total_errors());
  endtask

  // ==========================================================================
  // Bank lost between its listing and its repair
  // ==========================================================================
  // The model predicts a whole run at its start, so a bank lost later is
  // told to it here: its listed rows end lost and its programs are dropped.
  function automatic void lost_model_bank(int bank, string where);
    if (u_ref.bist_programs_seen != 0) check_fail($sformatf("%s: a repair was made before the flip", where));
    for (int i = 0; i < u_ref.bist_listed; i++) begin
      if (u_ref.bist_list_bank[i] != 5'(bank)) continue;
      if (u_ref.bist_list_state[i] == UOD_BIST_E_REPAIRED) begin
        u_ref.bist_rpr_count--;
        u_ref.bist_unrpr_count++;
      end
      u_ref.bist_list_state[i] = UOD_BIST_E_LOST;
      u_ref.bist_list_entry[i] = '0;
    end
    for (int i = u_ref.bist_program_bank.size() - 1; i >= 0; i--)
      if (u_ref.bist_program_bank[i] == 5'(bank)) begin
        u_ref.bist_program_bank.delete(i);
        u_ref.bist_program_entry.delete(i);
        u_ref.bist_program_row.delete(i);
      end
  endfunction

  task automatic lost_listed_case(bit scrub, string where);
    int        k;
    int        cycles;
    int        first_program;
    int        fuse_before;
    longint    t;
    longint    planted;
    bit [31:0] value;
    bit [31:0] lost;
    bit [7:0]  stat;
    bit [7:0]  flost;
    bit        found;

    for (int b = 0; b < 32; b++) period_fuses(b, (b == LOST_BANK || b == LOST_OTHER_BANK) ? 2 : 0);
    for (int e = UOD_NUM_HARD - 2; e < UOD_NUM_HARD; e++) begin
      u_fuse.preset(LOST_BANK, e, 1'b0, '0);
      u_fuse.preset(LOST_OTHER_BANK, e, 1'b0, '0);
    end
    start_block(2);
    rtab_scrub(scrub);
    bist_stuck_clear();
    u_array.stuck_add(5'(LOST_BANK), 18'd0, 6'd5, 77, 1'b1);
    u_array.stuck_add(5'(LOST_OTHER_BANK), 18'd0, 6'd40, 130, 1'b0);
    clear_viol();

    // With the scrub on the march runs long enough for a whole scrub round
    // to follow the flip
    k = scrub ? 2 : 0;
    period_forget();
    first_program = lost_prog_bank.size();
    fuse_before   = u_fuse.programs;
    bist_start(1'b1, 1'b0, 1'b1, k);
    if (!u_ref.bist_running) check_fail($sformatf("%s: the model refused the start", where));

    // Listed, then the march leaves the bank
    do begin
      repeat (32) @(posedge clk);
      u_host.regr_n(UOD_REG_BIST_FAIL, UOD_BIST_FAIL_BYTES, value);
    end while (value == 0 && cycle - bist_start_cycle < LOST_WAIT);
    lost_expect_entry(0, lost_entry(LOST_BANK, 17'd0, UOD_BIST_E_FAILING, 0), $sformatf("%s, listed", where));
    wait (period_lane_b_open[LOST_BANK + 1] && period_open_row[LOST_BANK + 1].writes > 0);

    // Double flip in valid entry 0 of the bank word
    @(negedge clk);
    rtab_double(LOST_BANK, 0, 2, 11);
    planted = cycle;
    lost_model_bank(LOST_BANK, where);
    bist_read_stat(stat);
    if (!stat[UOD_BIST_STAT_RUN] || stat[UOD_BIST_STAT_RPR])
      check_fail($sformatf("%s: BIST_STAT %h right after the flip, expected the march running", where, stat));

    // The scrub must find the word before the repairs begin
    if (scrub) begin
      found = 0;
      while (!found && cycle - planted < LOST_WAIT) begin
        repeat (128) @(posedge clk);
        rtab_read_lost(lost, t);
        u_ref.rtab_observe_lost(t, lost);
        bist_read_stat(stat);
        if (lost[LOST_BANK]) found = 1;
        else if (!stat[UOD_BIST_STAT_RUN] || stat[UOD_BIST_STAT_RPR]) break;
      end
      if (!found || !stat[UOD_BIST_STAT_RUN] || stat[UOD_BIST_STAT_RPR])
        check_fail($sformatf("%s: the scrub did not mark bank %0d lost before the repairs (BIST_STAT %h)", where,
                             LOST_BANK, stat));
      else $display("tb: %s: scrub marked bank %0d lost %0d cycles after the flip", where, LOST_BANK, t - planted);
    end
    bist_wait_end(LOST_WAIT, cycles);

    // The repair's own read came before the end, so the model takes the
    // loss from there
    if (!scrub) void'(u_ref.rtab_read(LOST_BANK, bist_end_cycle - 2));

    // Period results
    lost_expect_stat(8'h0C, where);
    lost_expect_counts(2, 0, 1, 1, 0, where);
    lost_expect_entry(0, lost_entry(LOST_BANK, 17'd0, UOD_BIST_E_LOST, 0), where);
    lost_expect_entry(1, lost_entry(LOST_OTHER_BANK, 17'd0, UOD_BIST_E_REPAIRED, LOST_SPARE), where);
    lost_expect_entry(2, '0, where);
    lost_check_rows(where);
    bist_check_results(where);

    // Fuses: the other bank only
    if (lost_programs_of(LOST_BANK, first_program) != 0)
      check_fail($sformatf("%s: a fuse of lost bank %0d was programmed", where, LOST_BANK));
    if (lost_programs_of(LOST_OTHER_BANK, first_program) != 1 || u_fuse.programs != fuse_before + 1)
      check_fail($sformatf("%s: %0d fuse programs of bank %0d, %0d in all, expected 1 and 1", where,
                           lost_programs_of(LOST_OTHER_BANK, first_program), LOST_OTHER_BANK,
                           u_fuse.programs - fuse_before));
    for (int e = UOD_NUM_HARD - 2; e < UOD_NUM_HARD; e++)
      if (u_fuse.entry_valid[LOST_BANK][e]) check_fail($sformatf("%s: fuse entry %0d of lost bank %0d valid", where, e,
                                                                 LOST_BANK));
    if (!u_fuse.entry_valid[LOST_OTHER_BANK][LOST_SPARE] || u_fuse.entry_row[LOST_OTHER_BANK][LOST_SPARE] != 17'd0)
      check_fail($sformatf("%s: fuse entry %0d of bank %0d not programmed with row 0", where, LOST_SPARE,
                           LOST_OTHER_BANK));

    // Table registers
    rtab_read_lost(lost, t);
    u_ref.rtab_observe_lost(t, lost);
    if (lost != 32'(1) << LOST_BANK) check_fail($sformatf("%s: RTAB_LOST %h, expected bank %0d", where, lost, LOST_BANK));
    u_host.regr(UOD_REG_RTAB_FLOST, flost);
    if (flost != {1'b1, 2'b00, 5'(LOST_BANK)}) check_fail($sformatf("%s: RTAB_FLOST %h", where, flost));
    u_host.regr(UOD_REG_RTAB_STAT, stat);
    if (!stat[UOD_RTAB_STAT_LOST]) check_fail($sformatf("%s: RTAB_STAT %h without the lost bit", where, stat));

    // After the end: the repaired row opens its spare, ACTs of the lost bank
    // are dropped with the table flag
    lost_check_spare(LOST_OTHER_BANK, 17'd0, LOST_SPARE, where);
    u_host.drain();
    clear_viol();
    u_host.act(3'(LOST_BANK / 4), 2'(LOST_BANK % 4), 17'd0);
    if (u_host.last_executed) check_fail($sformatf("%s: the model executes an ACT of lost bank %0d", where, LOST_BANK));
    u_host.drain();
    repeat (8) @(posedge clk);
    if (u_array.bank_open[LOST_BANK])
      check_fail($sformatf("%s: ACT of lost bank %0d opened row %h", where, LOST_BANK, u_array.bank_row[LOST_BANK]));
    check_viol(7'h01 << UOD_VIOL_TABLE, $sformatf("%s, ACT of the lost bank", where));
    clear_viol();
    $display("tb: %s: %0d cycles, %0d march rows", where, cycles, period_rows.size());
  endtask

  task automatic test_bist_lost_listed();
    lost_listed_case(1'b0, "lost listed bank, scrub off");
    lost_listed_case(1'b1, "lost listed bank, scrub on");
    u_host.drain();
    $display("tb: bist_lost_listed: 2 cases, %0d errors", total_errors());
  endtask
