// ============================================================================
// uod_tests_bist.sv : array self-test and self-repair
// ============================================================================

  localparam int BIST_WAIT_LIMIT = 4000000;

  // ==========================================================================
  // Common steps
  // ==========================================================================
  function automatic bit [17:0] bist_spare(int index);
    return {1'b1, 13'd0, 4'(index)};
  endfunction

  // Hard entries of every bank valid on rows far above any tested range, so
  // that no free spare is tested
  function automatic void bist_fill_fuses();
    for (int b = 0; b < 32; b++)
      for (int e = 0; e < UOD_NUM_HARD; e++) u_fuse.preset(b, e, 1'b1, 17'h1F000 + 17'(e));
  endfunction

  function automatic void bist_clear_fuses();
    for (int b = 0; b < 32; b++)
      for (int e = 0; e < UOD_NUM_HARD; e++) u_fuse.preset(b, e, 1'b0, '0);
  endfunction

  // Block up with the alert kept quiet. The counter fields of every row a
  // run can test start at zero, because a field with bad parity would make
  // its row hot on the march's ACT.
  task automatic bist_block_up(int rows);
    start_block(4);
    u_host.regw_n(UOD_REG_MIT_THR, 2, 32'h7FF);
    u_host.regw_n(UOD_REG_MIT_PTHR, 2, 32'h7FF);
    for (int b = 0; b < 32; b++) begin
      for (int r = 0; r < rows; r++) u_array.field_poke(5'(b), {1'b0, 17'(r)}, u_array.make_field(0));
      for (int s = 0; s < UOD_NUM_SPARES; s++) u_array.field_poke(5'(b), bist_spare(s), u_array.make_field(0));
    end
  endtask

  function automatic int bist_log2(int rows);
    int k;
    k = 0;
    while ((1 << k) < rows) k++;
    return k;
  endfunction

  // Activation counts of every row the array has seen
  function automatic void bist_act_snapshot(output int unsigned counts [bit [22:0]]);
    counts.delete();
    foreach (u_array.act_total[key]) counts[key] = u_array.act_total[key];
  endfunction

  // Exactly one ACT on every tested row and none on any other
  function automatic void bist_check_acts(int unsigned earlier [bit [22:0]], string where);
    int unsigned expected [bit [22:0]];
    int unsigned seen;
    int unsigned was;
    int          wrong;
    wrong = 0;
    foreach (u_ref.bist_tested_bank[i]) expected[{u_ref.bist_tested_bank[i], u_ref.bist_tested_prow[i]}] = 1;
    foreach (u_array.act_total[key]) begin
      seen = u_array.act_total[key];
      was  = earlier.exists(key) ? earlier[key] : 0;
      if (seen - was != (expected.exists(key) ? 1 : 0)) begin
        wrong++;
        if (wrong <= 8)
          check_fail($sformatf("%s: bank %0d row %h has %0d ACTs in the run, expected %0d", where, key[22:18],
                               key[17:0], seen - was, expected.exists(key) ? 1 : 0));
      end
    end
    foreach (expected[key])
      if (!u_array.act_total.exists(key)) begin
        wrong++;
        if (wrong <= 8) check_fail($sformatf("%s: bank %0d row %h was never opened", where, key[22:18], key[17:0]));
      end
    if (wrong != 0) check_fail($sformatf("%s: %0d rows with a wrong ACT count", where, wrong));
  endfunction

  // Registers after a run, against the model
  task automatic bist_check_results(string where);
    byte       stat;
    bit [31:0] entry;
    bit [31:0] expected;
    int        fail_count;
    int        skip_count;
    int        rpr_count;
    int        unrpr_count;
    int        spfail_count;

    bist_read_stat(stat);
    if (8'(stat) != u_ref.bist_expected_stat())
      check_fail($sformatf("%s: BIST_STAT %h, expected %h", where, 8'(stat), u_ref.bist_expected_stat()));
    bist_read_counts(fail_count, skip_count, rpr_count, unrpr_count, spfail_count);
    if (fail_count != u_ref.bist_fail_count)
      check_fail($sformatf("%s: BIST_FAIL %0d, expected %0d", where, fail_count, u_ref.bist_fail_count));
    if (skip_count != u_ref.bist_skip_count && skip_count != u_ref.bist_skip_other)
      check_fail($sformatf("%s: BIST_SKIP %0d, expected %0d or %0d", where, skip_count, u_ref.bist_skip_count,
                           u_ref.bist_skip_other));
    if (rpr_count != u_ref.bist_rpr_count)
      check_fail($sformatf("%s: BIST_RPR %0d, expected %0d", where, rpr_count, u_ref.bist_rpr_count));
    if (unrpr_count != u_ref.bist_unrpr_count)
      check_fail($sformatf("%s: BIST_UNRPR %0d, expected %0d", where, unrpr_count, u_ref.bist_unrpr_count));
    if (spfail_count != u_ref.bist_spfail_count)
      check_fail($sformatf("%s: BIST_SPFAIL %0d, expected %0d", where, spfail_count, u_ref.bist_spfail_count));
    for (int i = 0; i < u_ref.BIST_LIST_SIZE; i++) begin
      bist_read_entry(i, entry);
      expected = u_ref.bist_expected_entry(i);
      if (entry[27:0] != expected[27:0])
        check_fail($sformatf("%s: BIST_ENTRY %0d is %h (bank %0d row %h state %0d entry %0d), expected %h (bank %0d row %h state %0d entry %0d)",
                             where, i, entry, entry[UOD_BIST_F_BANK +: 5], entry[UOD_BIST_F_ROW +: 17],
                             entry[UOD_BIST_F_STATE +: 3], entry[UOD_BIST_F_ENTRY +: 3], expected,
                             expected[UOD_BIST_F_BANK +: 5], expected[UOD_BIST_F_ROW +: 17],
                             expected[UOD_BIST_F_STATE +: 3], expected[UOD_BIST_F_ENTRY +: 3]));
    end
    if (compare_array() != 0) check_fail($sformatf("%s: the array differs from the model after the run", where));
    $display("tb: %s: %0d rows tested, BIST_FAIL %0d, BIST_SKIP %0d, BIST_RPR %0d, BIST_UNRPR %0d, BIST_SPFAIL %0d, BIST_STAT %h",
             where, u_ref.bist_row_total(), fail_count, skip_count, rpr_count, unrpr_count, spfail_count, 8'(stat));
  endtask

  // One run from start to end, with the start checked as taken
  task automatic bist_run(bit repair, bit board, int k, string where, output int cycles);
    bist_start(repair, board, 1'b1, k);
    if (!u_ref.bist_running) check_fail($sformatf("%s: the model refused the start", where));
    bist_wait_end(BIST_WAIT_LIMIT, cycles);
  endtask

  // ==========================================================================
  // Every single stuck cell
  // ==========================================================================
  // Case n (0 to 543) is bit (n/2)%136 of one codeword stuck at n%2, planted
  // in row 0 of bank 2*(n%16) in run n/16, whose background is zero for an
  // even run and checkerboard for an odd one. Cases n and n+272 are the same
  // cell 17 runs apart, so each of the 272 faults meets both backgrounds. The
  // fuse image fills every hard entry, so a run tests row 0 of each bank and
  // no spare. +stuck_first and +stuck_count select a part of the cases.
  task automatic test_bist_stuck_table();
    int first;
    int count;
    int cycles;
    int cases_seen;
    int runs;

    if (!$value$plusargs("stuck_first=%d", first)) first = 0;
    if (!$value$plusargs("stuck_count=%d", count)) count = 544;
    bist_fill_fuses();
    bist_block_up(1);
    cases_seen = 0;
    runs       = 0;

    for (int run_first = first - (first % 16); run_first < first + count; run_first += 16) begin
      int        run;
      bit        board;
      bit [5:0]  col;
      string     where;

      run   = run_first / 16;
      board = 1'(run % 2);
      col   = 6'($urandom_range(0, UOD_NUM_COLS - 1));
      bist_stuck_clear();
      for (int n = run_first; n < run_first + 16; n++) begin
        int position;
        bit value;
        if (n < first || n >= first + count || n >= 544) continue;
        position = (n / 2) % UOD_CW_W;
        value    = 1'(n % 2);
        u_array.stuck_add(5'(2 * (n % 16)), 18'd0, col, position, value);
        cases_seen++;
      end
      where = $sformatf("stuck table run %0d (background %s, codeword %0d)", run, board ? "checkerboard" : "zero", col);
      bist_run(1'b0, board, 0, where, cycles);
      bist_check_results(where);
      runs++;
    end
    bist_stuck_clear();
    if (cases_seen != count && first + count <= 544)
      check_fail($sformatf("%0d stuck cases run, expected %0d", cases_seen, count));
    $display("tb: %0d single stuck cells in %0d runs", cases_seen, runs);
  endtask

  // ==========================================================================
  // Random stuck sets
  // ==========================================================================
  // Two runs: a sparse set that lists every faulty row and a dense one that
  // overflows the list. Random hard entries (some on tested rows) and soft
  // repairs move logical rows onto spares, and stuck cells are also placed
  // on the normal rows those mappings hide, which must then pass.
  task automatic test_bist_random_stuck();
    int          seed;
    int          k;
    int          rows;
    int          cycles;
    int unsigned earlier [bit [22:0]];

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    k    = 2;
    rows = 1 << k;

    // Fuse image: about a third of the entries valid, a few on tested rows
    bist_clear_fuses();
    for (int b = 0; b < 32; b++)
      for (int e = 0; e < UOD_NUM_HARD; e++)
        if ($urandom_range(0, 2) == 0)
          u_fuse.preset(b, e, 1'b1, ($urandom_range(0, 3) == 0) ? 17'($urandom_range(0, rows - 1))
                                                                 : 17'($urandom_range(4096, 131071)));
    bist_block_up(rows);

    // Soft repairs of tested rows in a few banks
    for (int i = 0; i < 4; i++) begin
      int bank;
      bank = $urandom_range(0, 31);
      u_host.regw(UOD_REG_RPR_BANK, 8'(bank));
      u_host.regw_n(UOD_REG_SPPR_ROW, 3, 32'($urandom_range(0, rows - 1)));
      repeat (8) @(posedge clk);
    end

    for (int pass = 0; pass < 2; pass++) begin
      int    faults;
      string where;
      bit    board;

      board  = 1'($urandom);
      faults = (pass == 0) ? $urandom_range(6, 14) : $urandom_range(8, 20);
      bist_stuck_clear();

      // The dense pass first fails 20 logical rows of 20 banks, so it must
      // overflow whatever the random cells add
      if (pass == 1)
        for (int b = 0; b < 20; b++)
          u_array.stuck_add(5'(b), u_ref.map_row(5'(b), 17'($urandom_range(0, rows - 1))),
                            6'($urandom_range(0, UOD_NUM_COLS - 1)), $urandom_range(0, UOD_CW_W - 1), 1'($urandom));

      for (int i = 0; i < faults; i++) begin
        bit [4:0]  bank;
        bit [17:0] prow;
        int        cells;
        bank = 5'($urandom_range(0, 31));
        case ($urandom_range(0, 5))
          0:       prow = bist_spare($urandom_range(0, UOD_NUM_SPARES - 1));
          1:       prow = {1'b0, 17'($urandom_range(0, rows - 1))};
          default: prow = u_ref.map_row(bank, 17'($urandom_range(0, rows - 1)));
        endcase
        cells = $urandom_range(1, 3);
        for (int c = 0; c < cells; c++)
          u_array.stuck_add(bank, prow, 6'($urandom_range(0, UOD_NUM_COLS - 1)), $urandom_range(0, UOD_CW_W - 1),
                            1'($urandom));
      end

      where = $sformatf("random stuck pass %0d (%0d stuck cells, background %s)", pass, u_array.stuck_count(),
                        board ? "checkerboard" : "zero");
      bist_act_snapshot(earlier);
      bist_run(1'b0, board, k, where, cycles);
      bist_check_results(where);
      bist_check_acts(earlier, where);
      if (pass == 1 && !u_ref.bist_overflow) check_fail($sformatf("%s: the stuck set did not overflow the list", where));
      if (alert !== 1'b0) check_fail($sformatf("%s: alert high after a run with the alert threshold at its top", where));
    end
    bist_stuck_clear();
  endtask

  // ==========================================================================
  // Repair
  // ==========================================================================
  // One bank a case, all in one run with the repair bit set
  //   bank 0  row 1 fails, every spare good             entry 0
  //   bank 1  row 2 fails, spare 0 stuck                entry 1, one spare fail
  //   bank 2  row 3 on hard entry 2, spare 2 stuck      entry 3 (above 2)
  //   bank 3  row 0 on soft entry 0, spare 8 stuck      soft, no program
  //   bank 4  every hard entry in use, row 1 fails      no spare
  //   bank 5  entries 0-5 in use, spares 6, 7 stuck     no spare, two spare fails
  //   bank 6  rows 0 and 3 fail                         entries 0 and 1
  //   bank 7  row 5 on entries 1 and 4, spare 4 stuck   entry 5
  //   bank 9  lost before the start, row 2 stuck        skipped, not listed
  // After the end every repaired row must open its spare on the next ACT and
  // read back what is written there.
  task automatic test_bist_repair();
    int          k;
    int          cycles;
    int          programs;
    int unsigned earlier [bit [22:0]];
    string       where;

    k = 3;
    bist_clear_fuses();
    u_fuse.preset(2, 2, 1'b1, 17'd3);
    for (int e = 0; e < UOD_NUM_HARD; e++) u_fuse.preset(4, e, 1'b1, 17'h1F000 + 17'(e));
    for (int e = 0; e < 6; e++) u_fuse.preset(5, e, 1'b1, 17'h1F100 + 17'(e));
    u_fuse.preset(7, 1, 1'b1, 17'd5);
    u_fuse.preset(7, 4, 1'b1, 17'd5);
    bist_block_up(1 << k);

    u_host.regw(UOD_REG_RPR_BANK, 8'd3);
    u_host.regw_n(UOD_REG_SPPR_ROW, 3, 32'd0);
    repeat (8) @(posedge clk);
    #0.2ns;

    rtab_double(9, 3, 2, 11);
    rtab_wait_scrub_round();
    rtab_sync("lost bank before the run");

    bist_stuck_clear();
    u_array.stuck_add(0, {1'b0, 17'd1}, 6'd10, 5, 1'b1);
    u_array.stuck_add(1, {1'b0, 17'd2}, 6'd63, 135, 1'b0);
    u_array.stuck_add(1, bist_spare(0), 6'd0, 0, 1'b1);
    u_array.stuck_add(2, bist_spare(2), 6'd33, 70, 1'b0);
    u_array.stuck_add(2, {1'b0, 17'd3}, 6'd1, 1, 1'b1);
    u_array.stuck_add(3, bist_spare(8), 6'd7, 128, 1'b1);
    u_array.stuck_add(4, {1'b0, 17'd1}, 6'd5, 64, 1'b0);
    u_array.stuck_add(5, {1'b0, 17'd2}, 6'd4, 12, 1'b1);
    u_array.stuck_add(5, bist_spare(6), 6'd9, 99, 1'b0);
    u_array.stuck_add(5, bist_spare(7), 6'd9, 100, 1'b1);
    u_array.stuck_add(6, {1'b0, 17'd0}, 6'd2, 3, 1'b0);
    u_array.stuck_add(6, {1'b0, 17'd3}, 6'd2, 4, 1'b1);
    u_array.stuck_add(7, bist_spare(4), 6'd40, 41, 1'b1);
    u_array.stuck_add(9, {1'b0, 17'd2}, 6'd3, 17, 1'b0);

    programs = u_fuse.programs;
    where    = "repair run";
    bist_act_snapshot(earlier);
    bist_run(1'b1, 1'b1, k, where, cycles);
    bist_check_results(where);
    bist_check_acts(earlier, where);

    // The model's own states, so that a model slip cannot pass unseen
    begin
      int        banks    [9] = '{0, 1, 2, 3, 4, 5, 6, 6, 7};
      int        row_of   [9] = '{1, 2, 3, 0, 1, 2, 0, 3, 5};
      bit [2:0]  state_of [9] = '{UOD_BIST_E_REPAIRED, UOD_BIST_E_REPAIRED, UOD_BIST_E_REPAIRED, UOD_BIST_E_SOFT,
                                  UOD_BIST_E_NOSPARE, UOD_BIST_E_NOSPARE, UOD_BIST_E_REPAIRED,
                                  UOD_BIST_E_REPAIRED, UOD_BIST_E_REPAIRED};
      int        index_of [9] = '{0, 1, 3, 0, 0, 0, 0, 1, 5};
      if (u_ref.bist_listed != 9) check_fail($sformatf("model lists %0d rows, expected 9", u_ref.bist_listed));
      for (int i = 0; i < 9 && i < u_ref.bist_listed; i++)
        if (u_ref.bist_list_bank[i] != banks[i] || u_ref.bist_list_row[i] != row_of[i] ||
            u_ref.bist_list_state[i] != state_of[i] || u_ref.bist_list_entry[i] != index_of[i])
          check_fail($sformatf("model entry %0d is bank %0d row %0d state %0d entry %0d, expected %0d %0d %0d %0d", i,
                               u_ref.bist_list_bank[i], u_ref.bist_list_row[i], u_ref.bist_list_state[i],
                               u_ref.bist_list_entry[i], banks[i], row_of[i], state_of[i], index_of[i]));
      if (u_ref.bist_spfail_count != 3) check_fail($sformatf("model counts %0d spare fails, expected 3", u_ref.bist_spfail_count));
      if (u_ref.bist_skip_count != 16 || u_ref.bist_skip_other != 15)
        check_fail($sformatf("model skips %0d or %0d rows, expected 16 or 15", u_ref.bist_skip_count, u_ref.bist_skip_other));
    end

    if (u_fuse.programs - programs != u_ref.bist_rpr_count)
      check_fail($sformatf("%0d fuse programs, expected %0d", u_fuse.programs - programs, u_ref.bist_rpr_count));
    for (int i = 0; i < u_ref.bist_program_bank.size(); i++) begin
      int b;
      int e;
      b = u_ref.bist_program_bank[i];
      e = u_ref.bist_program_entry[i];
      if (!u_fuse.entry_valid[b][e] || u_fuse.entry_row[b][e] != u_ref.bist_program_row[i])
        check_fail($sformatf("fuse bank %0d entry %0d holds valid %0d row %h, expected row %h", b, e,
                             u_fuse.entry_valid[b][e], u_fuse.entry_row[b][e], u_ref.bist_program_row[i]));
    end
    if (u_fuse.entry_valid[3][0]) check_fail("a soft-mapped row was programmed into the fuses");

    // Traffic on every repaired row goes to its spare
    bist_stuck_clear();
    for (int i = 0; i < u_ref.bist_listed; i++) begin
      bit [127:0] data;
      int         b;
      bit [17:0]  prow;
      b    = u_ref.bist_list_bank[i];
      prow = u_ref.map_row(5'(b), u_ref.bist_list_row[i]);
      if (u_ref.bist_list_state[i] == UOD_BIST_E_REPAIRED && prow != bist_spare(u_ref.bist_list_entry[i]))
        check_fail($sformatf("model maps bank %0d row %0d to %h after its repair", b, u_ref.bist_list_row[i], prow));
      act_expect(b, u_ref.bist_list_row[i], prow, $sformatf("after the repair of list entry %0d", i));
      repeat (UOD_TRCD_RST + 2) @(posedge clk);
      data = random_data();
      u_host.wr(3'(b / 4), 2'(b % 4), 7'd12, data);
      repeat (8) @(posedge clk);
      u_host.rd(3'(b / 4), 2'(b % 4), 7'd12);
      repeat (12) @(posedge clk);
      u_host.pre(3'(b / 4), 2'(b % 4));
      u_host.drain();
      repeat (8) @(posedge clk);
      #0.2ns;
    end
  endtask

  // ==========================================================================
  // Throughput
  // ==========================================================================
  // A fault-free run over all 32 banks with the alert quiet. The full-die
  // figure scales the measured cycles per row to 131,080 rows in each bank.
  task automatic test_bist_throughput();
    int    k;
    int    cycles;
    int    rows;
    real   per_row;
    real   full_die;

    if (!$value$plusargs("bist_k=%d", k)) k = 3;
    bist_clear_fuses();
    bist_block_up(1 << k);
    bist_stuck_clear();

    // Refresh at its reset interval, so that the period's refresh counts
    u_host.regw_n(UOD_REG_T_REFI, 2, 32'(UOD_TREFI_RST));
    bist_run(1'b0, 1'b1, k, "throughput run", cycles);
    bist_check_results("throughput run");
    rows = u_ref.bist_row_total();
    if (rows == 0) check_fail("the model counts no tested row");
    else begin
      per_row  = real'(cycles) / real'(rows);
      full_die = 32.0 * 131080.0 * per_row;
      $display("tb: throughput: %0d rows in %0d cycles, %.2f cycles a row, full die %.0f cycles (%.3f s at 400 MHz), target 2^30 = %0d",
               rows, cycles, per_row, full_die, full_die * 2.5e-9, 1 << 30);
      $display("METRIC bist_cycles_per_row %0.2f", per_row);
      $display("METRIC bist_full_die_cycles %0.0f", full_die);
      if (full_die > real'(1 << 30))
        check_fail($sformatf("full-die self-test estimate %.0f cycles is above 2^30", full_die));
    end
  endtask
