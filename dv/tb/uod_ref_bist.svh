// ============================================================================
// uod_ref_bist.svh : reference model of the array self-test
// ============================================================================

  localparam int     BIST_LIST_SIZE   = 16;
  localparam int     BIST_FAIL_MAX    = 65535;
  localparam int     BIST_SPFAIL_MAX  = 255;
  localparam int     BIST_ROWS_FULL   = 131072;
  localparam longint BIST_OPEN_END    = longint'(1) << 60;

  // Period and settings
  bit         bist_running;
  bit         bist_predicted;
  longint     bist_start_t;
  longint     bist_end_r;
  longint     bist_abort_t;
  bit [7:0]   bist_ctl;
  bit         bist_refused;
  int         bist_rows_per_bank;

  // Results
  bit [4:0]   bist_list_bank  [BIST_LIST_SIZE];
  bit [16:0]  bist_list_row   [BIST_LIST_SIZE];
  bit [2:0]   bist_list_state [BIST_LIST_SIZE];
  bit [2:0]   bist_list_entry [BIST_LIST_SIZE];
  int         bist_listed;
  bit         bist_overflow;
  bit         bist_failed;
  int         bist_fail_count;
  int         bist_skip_count;
  int         bist_skip_other;
  int         bist_spfail_count;
  int         bist_rpr_count;
  int         bist_unrpr_count;

  // Rows tested in walk order, and the programs the repairs make
  bit [4:0]   bist_tested_bank [$];
  bit [17:0]  bist_tested_prow [$];
  bit [4:0]   bist_program_bank  [$];
  bit [2:0]   bist_program_entry [$];
  bit [16:0]  bist_program_row   [$];
  int         bist_programs_seen;

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  // The counts and the list are compared by the self-test tasks, which know
  // when a run has ended, so the register compare leaves them out.
  function automatic void bist_define_map();
    define_reg(UOD_REG_BIST_CTL,    1, KIND_RW, 0, 32'hFF,     0);
    define_reg(UOD_REG_BIST_CMD,    1, KIND_WO, 0, 32'h07,     0);
    define_reg(UOD_REG_BIST_STAT,   1, KIND_RO, 0, 32'h7F,     1);
    define_reg(UOD_REG_BIST_IDX,    1, KIND_RW, 0, 32'h0F,     0);
    define_reg(UOD_REG_BIST_ENTRY,  4, KIND_RO, 0, 32'h0FFFFFFF, 1);
    define_reg(UOD_REG_BIST_FAIL,   2, KIND_RO, 0, 32'hFFFF,   1);
    define_reg(UOD_REG_BIST_SKIP,   3, KIND_RO, 0, 32'hFFFFFF, 1);
    define_reg(UOD_REG_BIST_RPR,    1, KIND_RO, 0, 32'h1F,     1);
    define_reg(UOD_REG_BIST_UNRPR,  1, KIND_RO, 0, 32'h1F,     1);
    define_reg(UOD_REG_BIST_SPFAIL, 1, KIND_RO, 0, 32'hFF,     1);
  endfunction

  function automatic void bist_clear_results();
    for (int i = 0; i < BIST_LIST_SIZE; i++) begin
      bist_list_bank[i]  = '0;
      bist_list_row[i]   = '0;
      bist_list_state[i] = UOD_BIST_E_EMPTY;
      bist_list_entry[i] = '0;
    end
    bist_listed       = 0;
    bist_overflow     = 0;
    bist_failed       = 0;
    bist_fail_count   = 0;
    bist_skip_count   = 0;
    bist_skip_other   = 0;
    bist_spfail_count = 0;
    bist_rpr_count    = 0;
    bist_unrpr_count  = 0;
    bist_tested_bank.delete();
    bist_tested_prow.delete();
    bist_program_bank.delete();
    bist_program_entry.delete();
    bist_program_row.delete();
    bist_programs_seen = 0;
  endfunction

  function automatic void bist_reset();
    bist_running       = 0;
    bist_predicted     = 0;
    bist_start_t       = -1;
    bist_end_r         = -1;
    bist_abort_t       = -1;
    bist_ctl           = '0;
    bist_refused       = 0;
    bist_rows_per_bank = 0;
    bist_clear_results();
  endfunction

  // --------------------------------------------------------------------------
  // Background
  // --------------------------------------------------------------------------
  function automatic bit [135:0] bist_pattern(bit [17:0] prow, bit [5:0] col, bit checkerboard);
    bit [135:0] p;
    p = '0;
    if (checkerboard)
      for (int i = 0; i < UOD_CW_W; i++) p[i] = prow[0] ^ col[0] ^ 1'(i);
    return p;
  endfunction

  // --------------------------------------------------------------------------
  // Start, abort and clear
  // --------------------------------------------------------------------------
  function automatic bit bist_start_allowed(longint t);
    bit known;
    if (!init_done || bist_running || hard_busy) return 0;
    if (rtab_reload_running(t + 1)) return 0;
    for (int b = 0; b < 32; b++) begin
      if (bank_open[b]) return 0;
      if (in_slot(b, t + 1)) return 0;
    end
    return 1;
  endfunction

  // BIST_CMD write
  function automatic void bist_command(bit [7:0] data, longint t);
    if (data[UOD_BIST_CMD_START]) begin
      if (!bist_start_allowed(t)) begin
        bist_refused = 1;
        cover_hit("bist_start_refused");
        return;
      end
      bist_clear_results();
      bist_refused   = 0;
      bist_running   = 1;
      bist_start_t   = t;
      bist_end_r     = -1;
      bist_abort_t   = -1;
      bist_ctl       = 8'(value[UOD_REG_BIST_CTL]);
      for (int b = 0; b < 32; b++) begin
        slot_start[b] = t + 1;
        slot_end[b]   = BIST_OPEN_END;
      end
      bist_predict(t + 1);
      cover_hit("bist_started");
      return;
    end
    if (data[UOD_BIST_CMD_ABORT] && bist_running) begin
      bist_abort_t = t;
      cover_hit("bist_abort");
    end
    if (data[UOD_BIST_CMD_CLEAR] && !bist_running) begin
      bist_clear_results();
      bist_refused  = 0;
      bist_abort_t  = -1;
      bist_predicted = 0;
    end
  endfunction

  // --------------------------------------------------------------------------
  // March and repair prediction
  // --------------------------------------------------------------------------
  // Stuck cells are asked of the array model by physical row
  function automatic bit bist_row_fails(bit [4:0] bank, bit [17:0] prow);
    return tb_top.u_array.row_has_stuck(bank, prow);
  endfunction

  // Walk order of tested rows
  function automatic void bist_tested(bit [4:0] bank, bit [17:0] prow);
    bist_tested_bank.push_back(bank);
    bist_tested_prow.push_back(prow);
  endfunction

  // The whole run is predicted when its start is taken, from the tables and
  // the stuck cells as they are then. Every cell of a tested row is written
  // with both values and read back, so a row fails exactly when it holds a
  // stuck cell. A bank lost later in the run and an abort are not predicted.
  function automatic void bist_predict(longint t);
    bit        spare_free   [32][UOD_NUM_HARD];
    bit        spare_passed [32][UOD_NUM_HARD];
    bit        lost         [32];
    bit        known;
    bit [17:0] prow;
    bit [16:0] entry_row;
    int        rows;

    rows = BIST_ROWS_FULL;
    if (bist_ctl[UOD_BIST_CTL_LIMIT] && bist_ctl[7:3] < 17) rows = 1 << bist_ctl[7:3];
    bist_rows_per_bank = rows;

    // March
    for (int b = 0; b < 32; b++) begin
      lost[b] = rtab_is_lost(b, t, known);
      if (!known) fail($sformatf("self-test start while bank %0d may or may not be lost", b));
      for (int e = 0; e < UOD_NUM_HARD; e++) begin
        spare_free[b][e]   = !rtab_entry(5'(b), e, entry_row);
        spare_passed[b][e] = 0;
      end
      // Whether an uncorrectable entry leaves its spare free is not given,
      // so a lost bank's skipped spares are counted both ways
      if (lost[b]) begin
        bist_skip_count += rows;
        bist_skip_other += rows;
        for (int e = 0; e < UOD_NUM_HARD; e++) begin
          bit [17:0] data;
          if (spare_free[b][e]) bist_skip_count++;
          if (spare_free[b][e] && rtab_decode(rtab_word[b][RTAB_ENTRY_W*e +: RTAB_ENTRY_W], data) != RTAB_UNCORRECTABLE)
            bist_skip_other++;
        end
        cover_hit("bist_lost_bank_skipped");
        continue;
      end
      for (int row = 0; row < rows; row++) begin
        prow = map_row_at(5'(b), 17'(row), t);
        bist_tested(5'(b), prow);
        if (!bist_row_fails(5'(b), prow)) continue;
        if (prow[UOD_PROW_SPARE]) cover_hit("bist_mapped_row_failed");
        bist_failed = 1;
        if (bist_fail_count < BIST_FAIL_MAX) bist_fail_count++;
        if (bist_listed < BIST_LIST_SIZE) begin
          bist_list_bank[bist_listed]  = 5'(b);
          bist_list_row[bist_listed]   = 17'(row);
          bist_list_state[bist_listed] = UOD_BIST_E_FAILING;
          bist_listed++;
        end else bist_overflow = 1;
      end
      for (int e = 0; e < UOD_NUM_HARD; e++) begin
        if (!spare_free[b][e]) continue;
        prow = {1'b1, 13'd0, 4'(e)};
        bist_tested(5'(b), prow);
        if (bist_row_fails(5'(b), prow)) begin
          bist_failed = 1;
          if (bist_spfail_count < BIST_SPFAIL_MAX) bist_spfail_count++;
          cover_hit("bist_spare_failed");
        end else spare_passed[b][e] = 1;
      end
    end
    if (bist_overflow) cover_hit("bist_list_overflow");

    // Repairs in list order
    if (!bist_ctl[UOD_BIST_CTL_REPAIR]) return;
    for (int i = 0; i < bist_listed; i++) begin
      int        b;
      int        highest;
      int        chosen;
      bit        mapped_soft;
      bit [16:0] row;
      b   = bist_list_bank[i];
      row = bist_list_row[i];
      mapped_soft = 0;
      for (int j = 0; j < UOD_NUM_SOFT; j++) if (soft_valid[b][j] && soft_row[b][j] == row) mapped_soft = 1;
      if (lost[b]) begin
        bist_list_state[i] = UOD_BIST_E_LOST;
        bist_unrpr_count++;
        continue;
      end
      if (mapped_soft) begin
        bist_list_state[i] = UOD_BIST_E_SOFT;
        bist_unrpr_count++;
        cover_hit("bist_repair_soft");
        continue;
      end
      highest = -1;
      for (int e = 0; e < UOD_NUM_HARD; e++) if (rtab_entry(5'(b), e, entry_row) && entry_row == row) highest = e;
      chosen = -1;
      for (int e = highest + 1; e < UOD_NUM_HARD && chosen < 0; e++) if (spare_free[b][e] && spare_passed[b][e]) chosen = e;
      if (chosen < 0) begin
        bist_list_state[i] = UOD_BIST_E_NOSPARE;
        bist_unrpr_count++;
        cover_hit("bist_repair_no_spare");
        continue;
      end
      if (highest >= 0) cover_hit("bist_repair_above_own");
      spare_free[b][chosen] = 0;
      bist_list_state[i]    = UOD_BIST_E_REPAIRED;
      bist_list_entry[i]    = 3'(chosen);
      bist_rpr_count++;
      bist_program_bank.push_back(5'(b));
      bist_program_entry.push_back(3'(chosen));
      bist_program_row.push_back(row);
    end
  endfunction

  // A fuse acknowledge with no register repair pending belongs to the self
  // test. The next expected program is loaded as the pending repair, so the
  // common acknowledge code checks it and makes the entry valid.
  function automatic void bist_program_taken(bit [4:0] bank, bit [2:0] entry, bit [16:0] row);
    if (bist_programs_seen >= bist_program_bank.size()) return;
    hard_busy        = 1;
    hard_bank        = bist_program_bank[bist_programs_seen];
    hard_entry       = bist_program_entry[bist_programs_seen];
    hard_rrow        = bist_program_row[bist_programs_seen];
    rtab_repair_word = rtab_word[hard_bank];
    bist_programs_seen++;
    cover_hit("bist_fuse_program");
  endfunction

  // Register repairs written from the cycle after the start on are refused
  function automatic bit bist_refuses_repair(longint t);
    return bist_running && t > bist_start_t;
  endfunction

  // The array ports carry march traffic only while the period runs
  function automatic bit bist_owns_array(longint c);
    return bist_running && c > bist_start_t;
  endfunction

  // --------------------------------------------------------------------------
  // End
  // --------------------------------------------------------------------------
  // Every tested codeword then holds the inverse of its background, and host
  // commands are executed again from the read that saw the end.
  function automatic void bist_seen_end(longint r, bit [7:0] stat);
    bit [135:0] word;
    bit [4:0]   bank;
    bit [17:0]  prow;
    if (!bist_running) return;
    bist_running = 0;
    bist_end_r   = r;
    for (int b = 0; b < 32; b++) slot_end[b] = r;
    if (bist_abort_t >= 0) begin
      bist_predicted = 0;
      return;
    end
    bist_predicted = 1;
    foreach (bist_tested_bank[i]) begin
      bank = bist_tested_bank[i];
      prow = bist_tested_prow[i];
      for (int c = 0; c < UOD_NUM_COLS; c++) begin
        word = ~bist_pattern(prow, 6'(c), bist_ctl[UOD_BIST_CTL_CHECKER]);
        mem[cell_key(bank, prow, 6'(c))] = tb_top.u_array.stuck_apply(bank, prow, 6'(c), word);
      end
    end
    if (bist_programs_seen != bist_program_bank.size())
      fail($sformatf("self-test made %0d fuse programs by its end, expected %0d", bist_programs_seen,
                     bist_program_bank.size()));
  endfunction

  // The march writes every bit, so a stuck cell that is taken away shows the
  // inverse background that the last run wrote under it
  function automatic void bist_stuck_released();
    bit        tested [bit [22:0]];
    bit [28:0] key;
    if (!bist_predicted) return;
    foreach (bist_tested_bank[i]) tested[{bist_tested_bank[i], bist_tested_prow[i]}] = 1;
    foreach (tb_top.u_array.stuck_mask[k]) begin
      key = k;
      if (tested.exists(key[28:6]) && mem.exists(key))
        mem[key] = ~bist_pattern(key[23:6], key[5:0], bist_ctl[UOD_BIST_CTL_CHECKER]);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Expected registers after a predicted run
  // --------------------------------------------------------------------------
  // BIST_ENTRY of list slot
  function automatic bit [31:0] bist_expected_entry(int i);
    bit [31:0] v;
    v = '0;
    v[UOD_BIST_F_ROW +: 17]  = bist_list_row[i];
    v[UOD_BIST_F_BANK +: 5]  = bist_list_bank[i];
    v[UOD_BIST_F_STATE +: 3] = bist_list_state[i];
    v[UOD_BIST_F_ENTRY +: 3] = bist_list_entry[i];
    return v;
  endfunction

  // BIST_STAT after the end
  function automatic bit [7:0] bist_expected_stat();
    bit [7:0] v;
    v = '0;
    v[UOD_BIST_STAT_DONE]   = 1'b1;
    v[UOD_BIST_STAT_FAIL]   = bist_failed;
    v[UOD_BIST_STAT_REFUSE] = bist_refused;
    v[UOD_BIST_STAT_OVF]    = bist_overflow;
    return v;
  endfunction

  // Rows a predicted run tests
  function automatic int bist_row_total();
    return bist_tested_bank.size();
  endfunction
