// ============================================================================
// uod_tests_bist_abort.sv : self-test aborts in repairs and bank waits
// ============================================================================

  // ==========================================================================
  // Fuse program and lane B record
  // ==========================================================================
  typedef struct {
    longint    requested;
    longint    acknowledged;
    bit [4:0]  bank;
    bit [2:0]  entry;
    bit [16:0] row;
  } abort_program_t;

  abort_program_t abort_programs [$];
  bit             abort_prog_req_q;
  longint         abort_lane_b_cycle [$];
  bit [4:0]       abort_lane_b_bank [$];
  bit [17:0]      abort_lane_b_prow [$];
  bit [2:0]       abort_lane_b_op [$];

  initial abort_prog_req_q = 0;

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      abort_prog_req_q = 0;
    end else begin
      if (fuse_prog_req === 1'b1 && !abort_prog_req_q)
        abort_programs.push_back('{cycle, -1, fuse_prog_bank, fuse_prog_entry, fuse_prog_row});
      if (fuse_prog_ack === 1'b1 && abort_programs.size() > 0)
        abort_programs[abort_programs.size() - 1].acknowledged = cycle;
      abort_prog_req_q = (fuse_prog_req === 1'b1);
      if (arr_b_valid === 1'b1 && arr_b_op != UOD_AOP_PRE) begin
        abort_lane_b_cycle.push_back(cycle);
        abort_lane_b_bank.push_back(arr_b_bank);
        abort_lane_b_prow.push_back(arr_b_prow);
        abort_lane_b_op.push_back(arr_b_op);
      end
    end
  end

  function automatic void abort_forget();
    period_forget();
    abort_programs.delete();
    abort_lane_b_cycle.delete();
    abort_lane_b_bank.delete();
    abort_lane_b_prow.delete();
    abort_lane_b_op.delete();
  endfunction

  // ==========================================================================
  // Common steps
  // ==========================================================================
  // Every march row must hold the inverse of its background. The model then
  // takes the row over, except codewords with stuck cells, which it forgets
  // because the next period may take the cells away.
  function automatic int abort_settle_rows(bit board, longint since, string where);
    bit [135:0] expected;
    int         wrong;
    wrong = 0;
    foreach (period_rows[i]) begin
      if (period_rows[i].opened <= since) continue;
      for (int c = 0; c < UOD_NUM_COLS; c++) begin
        expected = u_array.stuck_apply(period_rows[i].bank, period_rows[i].prow, 6'(c),
                                       ~u_ref.bist_pattern(period_rows[i].prow, 6'(c), board));
        if (u_array.peek(period_rows[i].bank, period_rows[i].prow, 6'(c)) != expected) begin
          wrong++;
          if (wrong <= 4)
            check_fail($sformatf("%s: bank %0d row %h codeword %0d holds %h after the march, expected %h", where,
                                 period_rows[i].bank, period_rows[i].prow, c,
                                 u_array.peek(period_rows[i].bank, period_rows[i].prow, 6'(c)), expected));
        end
        if (u_array.stuck_mask.exists(u_array.cell_key(period_rows[i].bank, period_rows[i].prow, 6'(c))))
          u_ref.mem.delete(u_ref.cell_key(period_rows[i].bank, period_rows[i].prow, 6'(c)));
        else u_ref.poke(period_rows[i].bank, period_rows[i].prow, 6'(c), expected);
      end
    end
    return wrong;
  endfunction

  // Every march row took the three elements in full and no bank is left open
  function automatic void abort_check_rows_full(longint since, string where);
    foreach (period_rows[i]) begin
      if (period_rows[i].opened <= since) continue;
      if (period_rows[i].reads != PERIOD_ROW_OPS || period_rows[i].writes != PERIOD_ROW_OPS)
        check_fail($sformatf("%s: march row bank %0d row %h took %0d reads and %0d writes, expected %0d each", where,
                             period_rows[i].bank, period_rows[i].prow, period_rows[i].reads, period_rows[i].writes,
                             PERIOD_ROW_OPS));
    end
    for (int b = 0; b < 32; b++)
      if (period_lane_b_open[b] || u_array.bank_open[b])
        check_fail($sformatf("%s: bank %0d still open after the end", where, b));
  endfunction

  // ==========================================================================
  // Abort during the repairs
  // ==========================================================================
  // Each period tests row 0 of every bank with the repair bit set. Five banks
  // fail row 0 through a stuck cell and keep one to three free hard entries
  // with good spares, and every other bank has all eight entries in use. The
  // block is reset between periods with a fresh fuse image, so every period
  // starts from the same tables. The abort is written delay cycles after the
  // return of the first BIST_STAT read that shows the repairing bit.
  localparam int ABORT_RPR_BANKS = 5;
  localparam int ABORT_RPR_WAIT  = 200000;
  localparam int ABORT_DELAYS [18] = '{0, 1, 2, 3, 5, 8, 13, 21, 40, 46, 55, 70, 90, 110, 140, 175, 200, 230};

  int abort_rpr_bank [ABORT_RPR_BANKS];
  int abort_rpr_free [ABORT_RPR_BANKS];

  task automatic abort_repair_setup(int p);
    bist_stuck_clear();
    bist_clear_fuses();
    for (int b = 0; b < 32; b++) period_fuses(b, 0);
    for (int j = 0; j < ABORT_RPR_BANKS; j++) abort_rpr_bank[j] = (7 * p + 6 * j) % 32;
    abort_rpr_bank.sort();
    for (int j = 0; j < ABORT_RPR_BANKS; j++) begin
      abort_rpr_free[j] = 1 + (p + j) % 3;
      for (int e = 0; e < UOD_NUM_HARD; e++) u_fuse.preset(abort_rpr_bank[j], e, 1'b0, '0);
      period_fuses(abort_rpr_bank[j], abort_rpr_free[j]);
      u_array.stuck_add(5'(abort_rpr_bank[j]), 18'd0, 6'((13 * p + 5 * j) % UOD_NUM_COLS),
                        (31 * p + 17 * j) % UOD_CW_W, 1'((p + j) % 2));
    end
    start_block(2);
    clear_viol();
    abort_forget();
  endtask

  // Outcome of one period. m entries reached a final state and the rest
  // must still read failing.
  task automatic abort_repair_check(longint abort_at, bit ignored, string where, output int m, output bit in_flight);
    bit [7:0]  stat;
    bit [31:0] entry;
    bit [31:0] expected;
    int        fail_count;
    int        skip_count;
    int        rpr_count;
    int        unrpr_count;
    int        spfail_count;
    int        late;

    // Model list, as built from the setup
    if (u_ref.bist_listed != ABORT_RPR_BANKS) check_fail($sformatf("%s: model lists %0d rows", where, u_ref.bist_listed));
    for (int j = 0; j < ABORT_RPR_BANKS && j < u_ref.bist_listed; j++)
      if (u_ref.bist_list_bank[j] != 5'(abort_rpr_bank[j]) || u_ref.bist_list_row[j] != 17'd0 ||
          u_ref.bist_list_state[j] != UOD_BIST_E_REPAIRED ||
          u_ref.bist_list_entry[j] != 3'(UOD_NUM_HARD - abort_rpr_free[j]))
        check_fail($sformatf("%s: model entry %0d is bank %0d row %0d state %0d entry %0d", where, j,
                             u_ref.bist_list_bank[j], u_ref.bist_list_row[j], u_ref.bist_list_state[j],
                             u_ref.bist_list_entry[j]));

    // Status and counts
    bist_read_stat(stat);
    if (stat != (ignored ? 8'h0C : 8'h1C))
      check_fail($sformatf("%s: BIST_STAT %h, expected %h", where, stat, ignored ? 8'h0C : 8'h1C));
    bist_read_counts(fail_count, skip_count, rpr_count, unrpr_count, spfail_count);

    // Programs: every request acknowledged, in list order, with the right
    // bank, entry and row. The abort reaches the test in abort_at + 1, so at
    // most the repair then in progress may still raise its request.
    m         = 0;
    late      = 0;
    in_flight = 0;
    foreach (abort_programs[i]) begin
      if (abort_programs[i].acknowledged < 0)
        check_fail($sformatf("%s: fuse program %0d was never acknowledged", where, i));
      if (i >= ABORT_RPR_BANKS) begin
        check_fail($sformatf("%s: fuse program %0d beyond the list", where, i));
        continue;
      end
      if (abort_programs[i].bank != 5'(abort_rpr_bank[i]) ||
          abort_programs[i].entry != 3'(UOD_NUM_HARD - abort_rpr_free[i]) || abort_programs[i].row != 17'd0)
        check_fail($sformatf("%s: fuse program %0d of bank %0d entry %0d row %h, expected bank %0d entry %0d row 0",
                             where, i, abort_programs[i].bank, abort_programs[i].entry, abort_programs[i].row,
                             abort_rpr_bank[i], UOD_NUM_HARD - abort_rpr_free[i]));
      if (abort_programs[i].requested <= abort_at + 1 &&
          (abort_programs[i].acknowledged < 0 || abort_programs[i].acknowledged >= abort_at + 1))
        in_flight = 1;
      if (abort_programs[i].requested > abort_at + 1) late++;
      m++;
    end
    if (!ignored && (late > 1 || (late == 1 && in_flight)))
      check_fail($sformatf("%s: %0d fuse programs started after the abort reached the test (one %s in flight)", where,
                           late, in_flight ? "already" : "not"));
    if (ignored && m != ABORT_RPR_BANKS)
      check_fail($sformatf("%s: %0d fuse programs after an ignored abort, expected %0d", where, m, ABORT_RPR_BANKS));
    if (fail_count != ABORT_RPR_BANKS || skip_count != 0 || spfail_count != 0 || rpr_count != m || unrpr_count != 0)
      check_fail($sformatf("%s: BIST_FAIL %0d BIST_SKIP %0d BIST_SPFAIL %0d BIST_RPR %0d BIST_UNRPR %0d, expected %0d 0 0 %0d 0",
                           where, fail_count, skip_count, spfail_count, rpr_count, unrpr_count, ABORT_RPR_BANKS, m));

    // Entries: the first m final, the rest failing, then empty
    for (int i = 0; i < u_ref.BIST_LIST_SIZE; i++) begin
      bist_read_entry(i, entry);
      expected = '0;
      if (i < m) expected = u_ref.bist_expected_entry(i);
      else if (i < ABORT_RPR_BANKS) begin
        expected[UOD_BIST_F_ROW +: 17]  = 17'd0;
        expected[UOD_BIST_F_BANK +: 5]  = 5'(abort_rpr_bank[i]);
        expected[UOD_BIST_F_STATE +: 3] = UOD_BIST_E_FAILING;
      end
      if (entry != expected)
        check_fail($sformatf("%s: BIST_ENTRY %0d reads %h (state %0d), expected %h (state %0d)", where, i, entry,
                             entry[UOD_BIST_F_STATE +: 3], expected, expected[UOD_BIST_F_STATE +: 3]));
    end

    // Fuses: the repaired entries valid with row 0, no other free entry
    // programmed
    for (int j = 0; j < ABORT_RPR_BANKS; j++)
      for (int e = UOD_NUM_HARD - abort_rpr_free[j]; e < UOD_NUM_HARD; e++) begin
        bit repaired;
        repaired = (j < m) && (e == UOD_NUM_HARD - abort_rpr_free[j]);
        if (u_fuse.entry_valid[abort_rpr_bank[j]][e] != repaired ||
            (repaired && u_fuse.entry_row[abort_rpr_bank[j]][e] != 17'd0))
          check_fail($sformatf("%s: fuse bank %0d entry %0d valid %0d row %h, expected valid %0d", where,
                               abort_rpr_bank[j], e, u_fuse.entry_valid[abort_rpr_bank[j]][e],
                               u_fuse.entry_row[abort_rpr_bank[j]][e], repaired));
      end
  endtask

  // Host traffic after the end: a repaired row opens its spare, a failing
  // one its own physical row. In x8 a codeword of the spare is also written
  // and read back.
  task automatic abort_repair_after(int m, string where);
    for (int j = 0; j < ABORT_RPR_BANKS; j++) begin
      if (j < m && !u_ref.org_x4) begin
        period_use_spare(abort_rpr_bank[j], 17'd0, UOD_NUM_HARD - abort_rpr_free[j],
                         $sformatf("%s, entry %0d", where, j));
      end else begin
        act_expect(abort_rpr_bank[j], 17'd0, j < m ? spare_row(UOD_NUM_HARD - abort_rpr_free[j]) : 18'd0,
                   $sformatf("%s, entry %0d", where, j));
        repeat (UOD_TRCD_RST + 14) @(posedge clk);
        u_host.pre(3'(abort_rpr_bank[j] / 4), 2'(abort_rpr_bank[j] % 4));
      end
      u_host.drain();
    end
  endtask

  localparam int ABORT_MODE_DELAY = 0;
  localparam int ABORT_MODE_AFTER = 1;
  localparam int ABORT_MODE_EDGE  = 2;

  // End of the last repair after its acknowledge, measured in an
  // ABORT_MODE_AFTER period
  int abort_end_gap;

  task automatic abort_repair_period(int p, int delay, int mode, output int m, output bit in_flight);
    string    where;
    bit [7:0] stat;
    longint   seen;
    longint   abort_at;
    int       cycles;
    int       wrong;
    int       seen_offset;
    longint   end_at;

    case (mode)
      ABORT_MODE_AFTER: where = $sformatf("period %0d, abort after the end of the last repair", p);
      ABORT_MODE_EDGE:  where = $sformatf("period %0d, abort in the cycle the last repair ends", p);
      default:          where = $sformatf("period %0d, abort %0d cycles after the repairing bit", p, delay);
    endcase
    abort_repair_setup(p);
    bist_start(1'b1, 1'b0, 1'b1, 0);
    if (!u_ref.bist_running) check_fail($sformatf("%s: the model refused the start", where));

    // Repairing bit
    seen = -1;
    while (seen < 0 && cycle - bist_start_cycle < ABORT_RPR_WAIT) begin
      bist_read_stat(stat);
      if (stat[UOD_BIST_STAT_RPR]) seen = u_host.reg_cycle;
      else if (!stat[UOD_BIST_STAT_RUN] && u_host.reg_cycle >= bist_start_cycle + 3) break;
    end
    seen_offset = int'(seen - bist_start_cycle);
    if (seen < 0) begin
      check_fail($sformatf("%s: BIST_STAT never showed the repairing bit (last read %h)", where, stat));
      abort_at = cycle;
    end else if (mode == ABORT_MODE_AFTER) begin
      wait (abort_programs.size() == ABORT_RPR_BANKS && abort_programs[ABORT_RPR_BANKS - 1].acknowledged >= 0);
      abort_after_repairs(abort_at, end_at, where);
      abort_end_gap = int'(end_at - abort_programs[ABORT_RPR_BANKS - 1].acknowledged);
      if (abort_end_gap < 2) check_fail($sformatf("%s: the last repair ended %0d cycles after its acknowledge", where,
                                                  abort_end_gap));
    end else if (mode == ABORT_MODE_EDGE) begin
      abort_at_last_end(abort_end_gap, abort_at, where);
    end else begin
      abort_at = seen + 2 + delay;
      period_regw_at(abort_at, UOD_REG_BIST_CMD, 8'h01 << UOD_BIST_CMD_ABORT, where);
    end
    bist_wait_end(ABORT_RPR_WAIT, cycles);

    abort_repair_check(abort_at, mode == ABORT_MODE_AFTER, where, m, in_flight);
    if (mode != ABORT_MODE_DELAY && m != ABORT_RPR_BANKS)
      check_fail($sformatf("%s: %0d entries repaired, expected all %0d", where, m, ABORT_RPR_BANKS));
    if (period_rows.size() != u_ref.bist_row_total())
      check_fail($sformatf("%s: %0d march rows, the model tests %0d", where, period_rows.size(), u_ref.bist_row_total()));
    abort_check_rows_full(bist_start_cycle, where);
    wrong = abort_settle_rows(1'b0, bist_start_cycle, where);
    if (wrong != 0) check_fail($sformatf("%s: %0d codewords off the inverse background", where, wrong));
    abort_repair_after(m, where);
    $display("tb: %s: repairing bit read %0d cycles after the start, abort in cycle %0d, programs %0d%s, end %0d cycles after the start",
             where, seen_offset, abort_at, m, in_flight ? " (one in flight at the abort)" : "", cycles);
    if (mode == ABORT_MODE_AFTER)
      $display("tb: %s: the last repair ended in cycle %0d, %0d cycles after its acknowledge", where, end_at,
               abort_end_gap);
    foreach (abort_programs[i])
      $display("tb:   program %0d bank %0d entry %0d requested %0d acknowledged %0d, %0d cycles from the abort", i,
               abort_programs[i].bank, abort_programs[i].entry, abort_programs[i].requested,
               abort_programs[i].acknowledged, abort_programs[i].requested - abort_at);
  endtask

  // BIST_RPR is read in every cycle once the last program is acknowledged.
  // The first read that shows every entry repaired is in the cycle after
  // the one in which the last repair ended, and the abort is written in the
  // next cycle, so it reaches the test three cycles after that end.
  task automatic abort_after_repairs(output longint abort_at, output longint end_at, input string where);
    int reads;
    abort_at = -1;
    end_at   = -1;
    reads    = 0;
    @(negedge clk);
    while (reads < 2000) begin
      if (reads > 0 && reg_rvalid === 1'b1 && reg_rdata[4:0] == 5'(ABORT_RPR_BANKS)) begin
        end_at = cycle - 2;
        break;
      end
      u_host.reg_req  = 1'b1;
      u_host.reg_wr   = 1'b0;
      u_host.reg_addr = UOD_REG_BIST_RPR;
      u_sb.expect_reg(cycle, UOD_REG_BIST_RPR, 8'd0, 8'd0);
      reads++;
      @(negedge clk);
    end
    if (end_at < 0) begin
      check_fail($sformatf("%s: BIST_RPR never read %0d", where, ABORT_RPR_BANKS));
      u_host.reg_req   = 1'b0;
      u_host.reg_cycle = cycle;
      return;
    end
    u_host.reg_wr    = 1'b1;
    u_host.reg_addr  = UOD_REG_BIST_CMD;
    u_host.reg_wdata = 8'h01 << UOD_BIST_CMD_ABORT;
    u_ref.reg_write(UOD_REG_BIST_CMD, 8'h01 << UOD_BIST_CMD_ABORT, cycle);
    abort_at = cycle;
    @(negedge clk);
    u_host.reg_req   = 1'b0;
    u_host.reg_cycle = cycle;
  endtask

  // The abort reaches the test in the cycle in which the last repair ends,
  // gap cycles after the last acknowledge. BIST_RPR is read in that cycle
  // and the next, and must step to the full count between the two reads.
  task automatic abort_at_last_end(int gap, output longint abort_at, input string where);
    longint ack;
    wait (abort_programs.size() == ABORT_RPR_BANKS && abort_programs[ABORT_RPR_BANKS - 1].acknowledged >= 0);
    #0.3ns;
    ack      = abort_programs[ABORT_RPR_BANKS - 1].acknowledged;
    abort_at = ack + gap - 1;
    period_wait_before(abort_at, where);
    u_host.plan_write(UOD_REG_BIST_CMD, 8'h01 << UOD_BIST_CMD_ABORT);
    u_host.plan_read(UOD_REG_BIST_RPR);
    u_host.plan_read(UOD_REG_BIST_RPR);
    u_host.plan_run();
    if (u_host.burst_first != abort_at)
      check_fail($sformatf("%s: abort written in cycle %0d, expected %0d", where, u_host.burst_first, abort_at));
    if (u_host.burst_data[1][4:0] != 5'(ABORT_RPR_BANKS - 1) || u_host.burst_data[2][4:0] != 5'(ABORT_RPR_BANKS))
      check_fail($sformatf("%s: BIST_RPR reads %0d then %0d around the abort, expected %0d then %0d", where,
                           u_host.burst_data[1], u_host.burst_data[2], ABORT_RPR_BANKS - 1, ABORT_RPR_BANKS));
  endtask

  task automatic test_bist_abort_repair();
    int m;
    int reached [ABORT_RPR_BANKS + 1];
    int in_flight_count;
    bit in_flight;

    foreach (reached[i]) reached[i] = 0;
    in_flight_count = 0;
    for (int p = 0; p < $size(ABORT_DELAYS); p++) begin
      abort_repair_period(p, ABORT_DELAYS[p], ABORT_MODE_DELAY, m, in_flight);
      if (m <= ABORT_RPR_BANKS) reached[m]++;
      if (in_flight) in_flight_count++;
    end

    // The last repair's end: measured with an abort just after it, which is
    // ignored, then hit by an abort in a period with the same tables
    abort_end_gap = -1;
    abort_repair_period($size(ABORT_DELAYS), 0, ABORT_MODE_AFTER, m, in_flight);
    if (abort_end_gap >= 2) abort_repair_period($size(ABORT_DELAYS), 0, ABORT_MODE_EDGE, m, in_flight);

    if (reached[0] + reached[ABORT_RPR_BANKS] == $size(ABORT_DELAYS))
      check_fail("abort in the repairs: no abort left a listed row failing after a repair");
    if (in_flight_count == 0) check_fail("abort in the repairs: no abort came while a fuse program was in flight");
    $display("tb: abort in the repairs: %0d periods, %0d with a program in flight at the abort, repairs made 0 to %0d: %p, last repair ends %0d cycles after its acknowledge",
             $size(ABORT_DELAYS) + 2, in_flight_count, ABORT_RPR_BANKS, reached, abort_end_gap);
  endtask

  // ==========================================================================
  // Abort while the march waits for a bank
  // ==========================================================================
  // Bounds on the end after an aborted march. A row takes three elements of
  // 64 cycles and its row timing, below the 256-cycle row average of the
  // throughput figure, and a lane B job already running (one mitigation step
  // of at most five ACT and PRE pairs, or a REF and its hold) is shorter than
  // a row. Polling adds a few cycles.
  //
  // Row limit of one bit, so each bank tests rows 0 and 1, and every hard
  // entry in use, so no spare is tested. Rows 0 to GRANT_WAVE_LAST of the
  // first banks sit one below hot, so the march's ACT of row 0 starts a wave
  // of steps that row 1 of the same bank must wait for. The refresh interval
  // is short during the period, so the march also waits for refreshes.
  localparam int        GRANT_K           = 1;
  localparam int        GRANT_ROWS        = 1 << GRANT_K;
  localparam int        GRANT_WAVE_BANKS  = 4;
  localparam int        GRANT_WAVE_LAST   = 4;
  localparam int        GRANT_PLANT_BANKS = 6;
  localparam int        GRANT_HOST_BANK   = 31;
  localparam bit [16:0] GRANT_HOST_ROW    = 17'h00040;
  localparam int        GRANT_WAIT        = 100000;
  localparam int        GRANT_IDLE_BOUND  = 256;
  localparam int        GRANT_ROW_BOUND   = 512;
  localparam int        GRANT_SWEEP_LAST  = 1100;
  localparam int        GRANT_DENSE       = 40;
  localparam int        GRANT_QUIET       = 200;

  bit [28:0] abort_planted [$];
  int        abort_over_count;
  int        abort_over_first;
  int        abort_over_last;

  task automatic abort_grant_prepare(int pending_bank);
    bit [135:0] word;
    for (int b = 0; b < 32; b++)
      for (int r = 0; r <= GRANT_WAVE_LAST + 2; r++) u_array.preset_count(5'(b), 18'(r), 0);
    for (int b = 0; b < GRANT_WAVE_BANKS; b++) period_wave(b, GRANT_WAVE_LAST);
    u_array.preset_count(5'(GRANT_HOST_BANK), {1'b0, GRANT_HOST_ROW}, 0);

    // Known data in three codewords of every row the sweep can reach
    abort_planted.delete();
    for (int b = 0; b < GRANT_PLANT_BANKS; b++)
      for (int r = 0; r < GRANT_ROWS; r++)
        for (int c = 0; c < UOD_NUM_COLS; c += 31) begin
          word = {random_data(), 8'($urandom)};
          plant_word(5'(b), 18'(r), 6'(c), word);
          abort_planted.push_back(u_ref.cell_key(5'(b), 18'(r), 6'(c)));
        end

    // A host ACT that makes a row hot leaves pending work at the start
    if (pending_bank >= 0) begin
      u_array.preset_count(5'(pending_bank), 18'd0, PERIOD_HOT - 1);
      u_host.act(3'(pending_bank / 4), 2'(pending_bank % 4), 17'd0);
      repeat (UOD_ARR_TRAS + 2) @(posedge clk);
      u_host.pre(3'(pending_bank / 4), 2'(pending_bank % 4));
      u_host.drain();
    end
    clear_viol();

    // Slots of the host's RFM and REFAB commands end before the start
    for (int i = 0; i < 1000 && !u_ref.bist_start_allowed(cycle + 4); i++) @(posedge clk);
    if (!u_ref.bist_start_allowed(cycle + 4)) check_fail("abort in a bank wait: a slot is still open before the start");
    period_refi(PERIOD_REFI);
    abort_forget();
  endtask

  // The host pulls every credit down to zero or below between periods.
  // Bank 31 is never reached by an aborted march, so its credit is the
  // highest.
  task automatic abort_grant_refresh();
    bit [7:0] credit;
    u_host.regw(UOD_REG_REF_SEL, 8'(GRANT_HOST_BANK));
    u_host.regr(UOD_REG_REF_CREDIT, credit);
    if ($signed(credit) <= 0) return;
    for (int i = 0; i < $signed(credit); i++) u_host.ref_ab();
    u_host.drain();
    repeat (UOD_TRFCAB_RST) @(posedge clk);
  endtask

  // The steps of the host's RFMs can make further rows hot, so the alert is
  // served until it has stayed low for a while
  task automatic abort_grant_quiet(string where);
    int low;
    int rounds;
    low    = 0;
    rounds = 0;
    while (low < GRANT_QUIET && rounds < 100) begin
      if (alert === 1'b1) begin
        u_host.service_alert();
        low = 0;
        rounds++;
      end else low++;
      @(posedge clk);
    end
    if (alert === 1'b1) check_fail($sformatf("%s: the alert stays high after the host's RFMs", where));
  endtask

  // Index of the march row open in cycle c, -1 when none
  function automatic int abort_row_at(longint c);
    foreach (period_rows[i]) if (period_rows[i].opened <= c && period_rows[i].closed >= c) return i;
    return -1;
  endfunction

  // Lane B work in one bank and cycles first to last other than march rows:
  // the ACTs of steps, and refreshes too when with_refresh is set
  function automatic int abort_steps(int bank, longint first, longint last, bit with_refresh);
    int count;
    int row;
    count = 0;
    foreach (abort_lane_b_cycle[i]) begin
      if (abort_lane_b_bank[i] != 5'(bank) || abort_lane_b_cycle[i] < first || abort_lane_b_cycle[i] > last) continue;
      if (abort_lane_b_op[i] != UOD_AOP_ACT) begin
        if (with_refresh) count++;
        continue;
      end
      row = period_find_row(bank, abort_lane_b_prow[i]);
      if (row >= 0 && period_rows[row].opened == abort_lane_b_cycle[i]) continue;
      count++;
    end
    return count;
  endfunction

  // One period with the abort written offset cycles after the start write,
  // or none for offset 0. waited is set when the abort came between rows
  // while the next bank of the walk still had steps or a refresh to run.
  task automatic abort_grant_period(int offset, int pending_bank, output int after_abort, output bit waited,
                                    output int rows);
    string    where;
    longint   t;
    longint   a;
    int       cycles;
    int       late;
    int       wrong;
    int       next_bank;
    bit       in_row;
    bit       over;
    bit [7:0] stat;
    bit [7:0] viol;

    where = offset > 0 ? $sformatf("abort %0d cycles after the start", offset) : "period without an abort";
    if (pending_bank >= 0) where = $sformatf("%s, bank %0d with pending work", where, pending_bank);
    abort_grant_prepare(pending_bank);
    bist_start(1'b0, 1'b1, 1'b1, GRANT_K);
    t = bist_start_cycle;
    a = t + offset;
    if (!u_ref.bist_running) check_fail($sformatf("%s: the model refused the start", where));

    // The start must be taken, seen by a read in cycle t+3, or just after
    // the abort when the abort would collide with that read
    fork
      period_regr_at((offset == 3 || offset == 4) ? t + offset + 1 : t + 3, UOD_REG_BIST_STAT, stat, where);
      if (offset > 0) period_regw_at(a, UOD_REG_BIST_CMD, 8'h01 << UOD_BIST_CMD_ABORT, where);
    join
    if (!stat[UOD_BIST_STAT_RUN] || stat[UOD_BIST_STAT_REFUSE] || !u_ref.bist_running) begin
      check_fail($sformatf("%s: BIST_STAT %h after the start, expected it taken", where, stat));
      if (u_ref.bist_running) bist_wait_end(GRANT_WAIT, cycles);
      after_abort = 0;
      waited      = 0;
      rows        = 0;
      return;
    end
    bist_wait_end(GRANT_WAIT, cycles);
    after_abort = int'(bist_end_cycle - a);

    // The refresh flag first, while the credits are fresh
    u_host.regr(UOD_REG_VIOL, viol);
    if (viol[UOD_VIOL_REFRESH]) check_fail($sformatf("%s: refresh flag set (VIOL %h)", where, viol));
    period_refi(16'hFFFF);
    bist_read_stat(stat);
    if (stat != (offset > 0 ? 8'h14 : 8'h04))
      check_fail($sformatf("%s: BIST_STAT %h, expected %h", where, stat, offset > 0 ? 8'h14 : 8'h04));

    // Walk order, full rows, nothing after the abort but the row in progress
    rows = 0;
    late = 0;
    foreach (period_rows[i]) begin
      if (period_rows[i].opened <= t) continue;
      if (period_rows[i].bank != 5'(rows / GRANT_ROWS) || period_rows[i].prow != 18'(rows % GRANT_ROWS))
        check_fail($sformatf("%s: march row %0d is bank %0d row %h, expected bank %0d row %0d", where, rows,
                             period_rows[i].bank, period_rows[i].prow, rows / GRANT_ROWS, rows % GRANT_ROWS));
      if (offset > 0 && period_rows[i].opened > a + 1) begin
        late++;
        if (abort_steps(period_rows[i].bank, a + 1, period_rows[i].opened, 1'b0) != 0)
          check_fail($sformatf("%s: bank %0d row %h opened in cycle %0d after steps in its bank that followed the abort",
                               where, period_rows[i].bank, period_rows[i].prow, period_rows[i].opened));
      end
      rows++;
    end
    if (late > 1) check_fail($sformatf("%s: %0d march rows opened after the abort reached the test", where, late));
    if (offset == 0 && rows != 32 * GRANT_ROWS)
      check_fail($sformatf("%s: %0d march rows, expected %0d", where, rows, 32 * GRANT_ROWS));
    abort_check_rows_full(t, where);

    // Between rows while the next bank of the walk is being served
    waited = 0;
    if (offset > 0 && abort_row_at(a + 1) < 0 && late == 0) begin
      next_bank = 0;
      foreach (period_rows[i]) if (period_rows[i].opened > t && period_rows[i].opened <= a + 1) next_bank++;
      next_bank = next_bank / GRANT_ROWS;
      if (next_bank < 32 && abort_steps(next_bank, a + 1, bist_end_cycle, 1'b1) != 0) waited = 1;
    end

    // Tested rows hold the inverse background, the others their data
    wrong = abort_settle_rows(1'b1, t, where);
    foreach (abort_planted[i]) begin
      bit [28:0] key;
      key = abort_planted[i];
      if (period_find_row(key[28:24], key[23:6]) >= 0) continue;
      if (u_array.peek(key[28:24], key[23:6], key[5:0]) != u_ref.mem[key]) begin
        wrong++;
        check_fail($sformatf("%s: untested bank %0d row %h codeword %0d holds %h, expected %h", where, key[28:24],
                             key[23:6], key[5:0], u_array.peek(key[28:24], key[23:6], key[5:0]), u_ref.mem[key]));
      end
    end

    // End after the abort: the row in progress, if any, then the lane B jobs
    // already running. Only the first few periods over the bound are
    // reported one by one, the rest in the summary.
    in_row = (abort_row_at(a + 1) >= 0) || (late != 0);
    over   = offset > 0 && after_abort > (in_row ? GRANT_ROW_BOUND : GRANT_IDLE_BOUND);
    if (over) begin
      if (abort_over_count == 0 || offset < abort_over_first) abort_over_first = offset;
      if (abort_over_count == 0 || offset > abort_over_last) abort_over_last = offset;
      abort_over_count++;
      if (abort_over_count <= 3) begin
        int steps;
        steps = 0;
        for (int b = 0; b < 32; b++) steps += abort_steps(b, a + 1, bist_end_cycle, 1'b0);
        check_fail($sformatf("%s: the end was read %0d cycles after the abort with %s, bound %0d, %0d step ACTs on lane B after the abort",
                             where, after_abort, in_row ? "a row in progress" : "no row in progress",
                             in_row ? GRANT_ROW_BOUND : GRANT_IDLE_BOUND, steps));
      end
    end

    // Credits, host command, pending work for the host
    period_check_credits(where);
    act_expect(GRANT_HOST_BANK, GRANT_HOST_ROW, {1'b0, GRANT_HOST_ROW}, $sformatf("%s, host ACT after the end", where));
    repeat (UOD_ARR_TRAS + 2) @(posedge clk);
    u_host.pre(3'(GRANT_HOST_BANK / 4), 2'(GRANT_HOST_BANK % 4));
    u_host.drain();
    abort_grant_quiet(where);
    abort_grant_refresh();
    if (wrong != 0 || offset == 0 || offset % 25 == 0 || pending_bank >= 0)
      $display("tb: %s: %0d rows, end read %0d cycles after the start, %0d after the abort%s", where, rows, cycles,
               after_abort, waited ? ", abort in a wait" : "");
  endtask

  task automatic test_bist_abort_grant();
    int after_abort;
    int first_close;
    int grant_open;
    int offsets [$];
    int worst;
    int waits;
    int rows;
    bit waited;

    for (int b = 0; b < 32; b++) period_fuses(b, 0);
    start_block(2);
    set_threshold(PERIOD_THRESHOLD, 1'b1);

    // Reference period, then one period for every abort offset
    abort_grant_period(0, -1, after_abort, waited, rows);
    foreach (period_rows[i])
      if (period_rows[i].opened > bist_start_cycle && i < 12)
        $display("tb: reference row bank %0d row %h opened %0d closed %0d after the start", period_rows[i].bank,
                 period_rows[i].prow, period_rows[i].opened - bist_start_cycle, period_rows[i].closed - bist_start_cycle);

    // Every offset over the drain and the first row, every fourth one up to
    // the second bank, and every offset again around the grant of bank 0's
    // second row. The later periods start with other credits than the
    // reference, so the window is wide.
    first_close = -1;
    grant_open  = -1;
    foreach (period_rows[i]) begin
      if (period_rows[i].opened <= bist_start_cycle) continue;
      if (period_rows[i].bank == 5'd0 && period_rows[i].prow == 18'd0)
        first_close = int'(period_rows[i].closed - bist_start_cycle);
      if (period_rows[i].bank == 5'd0 && period_rows[i].prow == 18'd1)
        grant_open = int'(period_rows[i].opened - bist_start_cycle);
    end
    if (first_close < 0 || grant_open < 0) check_fail("abort in a bank wait: the reference period did not test bank 0");
    for (int offset = 1; offset <= GRANT_SWEEP_LAST; offset++)
      if (offset <= first_close + GRANT_DENSE || (offset >= grant_open - GRANT_DENSE && offset <= grant_open + GRANT_DENSE) ||
          offset % 4 == 0)
        offsets.push_back(offset);

    worst            = 0;
    waits            = 0;
    abort_over_count = 0;
    foreach (offsets[i]) begin
      abort_grant_period(offsets[i], -1, after_abort, waited, rows);
      if (after_abort > worst) worst = after_abort;
      if (waited) waits++;
    end

    // The earliest abort again, with a row of bank 5 hot at the start
    for (int offset = 1; offset <= 2; offset++) abort_grant_period(offset, 5, after_abort, waited, rows);
    if (waits == 0) check_fail("abort in a bank wait: no abort came between rows while the next bank was served");
    if (abort_over_count != 0)
      check_fail($sformatf("abort in a bank wait: %0d periods ended after their bound, offsets %0d to %0d", abort_over_count,
                           abort_over_first, abort_over_last));
    $display("tb: abort in a bank wait: %0d offsets from 1 to %0d, %0d aborts in a wait, end at most %0d cycles after the abort (bounds %0d and %0d)",
             offsets.size(), GRANT_SWEEP_LAST, waits, worst, GRANT_IDLE_BOUND, GRANT_ROW_BOUND);
  endtask
