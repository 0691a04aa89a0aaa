// ============================================================================
// uod_tests_bist_period.sv : self-test period edges and tRCD floor
// ============================================================================

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int PERIOD_THRESHOLD = 40;
  localparam int PERIOD_HOT       = PERIOD_THRESHOLD - 4;
  localparam int PERIOD_REFI      = 200;
  localparam int PERIOD_ROW_OPS   = 2 * UOD_NUM_COLS;
  localparam int PERIOD_FUSE_ROW  = 5000;

  // ==========================================================================
  // Array port record
  // ==========================================================================
  // A march row is a lane B row that takes column operations. Rows are kept
  // in the order they close, with their operation counts.
  typedef struct {
    bit [4:0]  bank;
    bit [17:0] prow;
    longint    opened;
    longint    closed;
    int        reads;
    int        writes;
  } period_row_t;

  period_row_t period_rows [$];
  period_row_t period_open_row [32];
  bit          period_lane_b_open [32];
  longint      period_lane_b_last;
  longint      period_lane_a_cycle [$];
  bit [4:0]    period_lane_a_bank [$];
  bit [17:0]   period_lane_a_prow [$];
  longint      period_col_cycle [$];
  bit [4:0]    period_col_bank [$];
  bit          period_col_write [$];

  // Banks whose march rows must find no hot row, and the rows to look at
  bit          period_quiet_check;
  int          period_quiet_rows [$];
  int          period_quiet_spares [$];
  int          period_quiet_errors;
  int          period_quiet_checked;

  initial begin
    period_lane_b_last   = -1;
    period_quiet_check   = 0;
    period_quiet_errors  = 0;
    period_quiet_checked = 0;
    for (int b = 0; b < 32; b++) period_lane_b_open[b] = 0;
  end

  function automatic void period_forget();
    period_rows.delete();
    period_lane_a_cycle.delete();
    period_lane_a_bank.delete();
    period_lane_a_prow.delete();
    period_col_cycle.delete();
    period_col_bank.delete();
    period_col_write.delete();
  endfunction

  // A march row may open only in a bank with no hot row. The check runs at
  // the row's first write, because mitigation ACTs the same rows and only
  // the march writes.
  function automatic void period_check_quiet(bit [4:0] bank, bit [17:0] prow);
    int count;
    period_quiet_checked++;
    foreach (period_quiet_rows[i]) begin
      if (prow == 18'(period_quiet_rows[i])) continue;
      count = u_array.field_count(bank, {1'b0, 17'(period_quiet_rows[i])});
      if (count >= PERIOD_HOT) begin
        period_quiet_errors++;
        check_fail($sformatf("march opens bank %0d row %h while row %0d holds %0d activations (hot at %0d)", bank, prow,
                             period_quiet_rows[i], count, PERIOD_HOT));
      end
    end
    foreach (period_quiet_spares[i]) begin
      if (prow == spare_row(period_quiet_spares[i])) continue;
      count = u_array.field_count(bank, spare_row(period_quiet_spares[i]));
      if (count >= PERIOD_HOT) begin
        period_quiet_errors++;
        check_fail($sformatf("march opens bank %0d row %h while spare %0d holds %0d activations (hot at %0d)", bank,
                             prow, period_quiet_spares[i], count, PERIOD_HOT));
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      for (int b = 0; b < 32; b++) period_lane_b_open[b] = 0;
    end else begin
      if (arr_rd_en === 1'b1) begin
        period_col_cycle.push_back(cycle);
        period_col_bank.push_back(arr_rd_bank);
        period_col_write.push_back(1'b0);
        if (period_lane_b_open[arr_rd_bank]) period_open_row[arr_rd_bank].reads++;
      end
      if (arr_wr_en === 1'b1) begin
        period_col_cycle.push_back(cycle);
        period_col_bank.push_back(arr_wr_bank);
        period_col_write.push_back(1'b1);
        if (period_lane_b_open[arr_wr_bank]) begin
          if (period_quiet_check && period_open_row[arr_wr_bank].writes == 0)
            period_check_quiet(arr_wr_bank, period_open_row[arr_wr_bank].prow);
          period_open_row[arr_wr_bank].writes++;
        end
      end
      if (arr_a_valid === 1'b1 && arr_a_op == UOD_AOP_ACT) begin
        period_lane_a_cycle.push_back(cycle);
        period_lane_a_bank.push_back(arr_a_bank);
        period_lane_a_prow.push_back(arr_a_prow);
      end
      if (arr_b_valid === 1'b1) begin
        period_lane_b_last = cycle;
        if (arr_b_op == UOD_AOP_ACT) begin
          period_open_row[arr_b_bank]    = '{arr_b_bank, arr_b_prow, cycle, -1, 0, 0};
          period_lane_b_open[arr_b_bank] = 1;
        end else if (arr_b_op == UOD_AOP_PRE && period_lane_b_open[arr_b_bank]) begin
          period_lane_b_open[arr_b_bank] = 0;
          if (period_open_row[arr_b_bank].reads + period_open_row[arr_b_bank].writes > 0) begin
            period_open_row[arr_b_bank].closed = cycle;
            period_rows.push_back(period_open_row[arr_b_bank]);
          end
        end
      end
    end
  end

  // Column operations of a bank in cycles first to last
  function automatic int period_col_ops(int bank, longint first, longint last);
    int count;
    count = 0;
    foreach (period_col_cycle[i])
      if (period_col_bank[i] == 5'(bank) && period_col_cycle[i] >= first && period_col_cycle[i] <= last) count++;
    return count;
  endfunction

  function automatic int period_lane_a_acts(longint first, longint last);
    int count;
    count = 0;
    foreach (period_lane_a_cycle[i]) if (period_lane_a_cycle[i] >= first && period_lane_a_cycle[i] <= last) count++;
    return count;
  endfunction

  // March row of a bank and physical row, -1 when none was tested
  function automatic int period_find_row(int bank, bit [17:0] prow);
    foreach (period_rows[i]) if (period_rows[i].bank == 5'(bank) && period_rows[i].prow == prow) return i;
    return -1;
  endfunction

  // ==========================================================================
  // Timing helpers
  // ==========================================================================
  // Places the caller in the first half of cycle at, so that a request
  // queued now goes on its lane in cycle at
  task automatic period_wait_before(longint at, string where);
    if (cycle > at) check_fail($sformatf("%s: asked for cycle %0d in cycle %0d", where, at, cycle));
    while (cycle < at) begin
      @(posedge clk);
      #0.3ns;
    end
  endtask

  task automatic period_regw_at(longint at, bit [7:0] addr, bit [7:0] data, string where);
    period_wait_before(at, where);
    u_host.regw(addr, data);
    if (u_host.reg_cycle != at)
      check_fail($sformatf("%s: register %h written in cycle %0d, expected %0d", where, addr, u_host.reg_cycle, at));
  endtask

  task automatic period_regr_at(longint at, bit [7:0] addr, output bit [7:0] data, input string where);
    period_wait_before(at, where);
    u_host.regr(addr, data);
    if (u_host.reg_cycle != at)
      check_fail($sformatf("%s: register %h read in cycle %0d, expected %0d", where, addr, u_host.reg_cycle, at));
  endtask

  // The start is driven on the pins a moment after the row lane, so that
  // the model sees the row command of the same cycle first, as the block
  // decides them together
  task automatic period_start_at(longint at, string where);
    period_wait_before(at, where);
    @(negedge clk);
    #0.1ns;
    if (cycle != at) check_fail($sformatf("%s: start written in cycle %0d, expected %0d", where, cycle, at));
    u_host.reg_req   = 1'b1;
    u_host.reg_wr    = 1'b1;
    u_host.reg_addr  = UOD_REG_BIST_CMD;
    u_host.reg_wdata = 8'h01 << UOD_BIST_CMD_START;
    u_host.reg_cycle = cycle;
    u_ref.reg_write(UOD_REG_BIST_CMD, 8'h01 << UOD_BIST_CMD_START, cycle);
    @(posedge clk);
    #0.2ns;
    u_host.reg_req = 1'b0;
  endtask

  task automatic period_row_at(longint at, bit [2:0] op, int bank, bit [16:0] row, string where);
    period_wait_before(at, where);
    u_host.row_issue(op, 3'(bank / 4), 2'(bank % 4), row);
    if (u_host.last_cycle != at)
      check_fail($sformatf("%s: row op %0d in cycle %0d, expected %0d", where, op, u_host.last_cycle, at));
  endtask

  // ==========================================================================
  // Common steps
  // ==========================================================================
  // Hard entries 0 to 7-free valid, so that only the top spares are free
  function automatic void period_fuses(int bank, int free);
    for (int e = 0; e < UOD_NUM_HARD - free; e++) u_fuse.preset(bank, e, 1'b1, 17'(PERIOD_FUSE_ROW + e));
  endfunction

  task automatic period_refi(int interval);
    u_host.regw(UOD_REG_T_REFI, 8'(interval));
    u_host.regw(UOD_REG_T_REFI + 1, 8'(interval >> 8));
  endtask

  task automatic period_expect_reg(bit [7:0] addr, bit [7:0] mask, bit [7:0] expected, string where);
    bit [7:0] seen;
    u_host.regr(addr, seen);
    if ((seen & mask) != (expected & mask))
      check_fail($sformatf("%s: register %h reads %h, expected %h under mask %h", where, addr, seen, expected, mask));
  endtask

  // Ends a period by abort, waits for the end and clears the results
  task automatic period_abort_and_clear(string where);
    int       cycles;
    bit [7:0] stat;
    bist_abort();
    bist_wait_end(200000, cycles);
    bist_read_stat(stat);
    if (!stat[UOD_BIST_STAT_DONE] || !stat[UOD_BIST_STAT_ABORT] || stat[UOD_BIST_STAT_RUN])
      check_fail($sformatf("%s: BIST_STAT %h after an abort, expected done and aborted", where, stat));
    bist_clear();
    repeat (4) @(posedge clk);
  endtask

  // Every credit read back through REF_SEL must lie in -5 to +5
  task automatic period_check_credits(string where);
    bit [7:0] credit;
    for (int b = 0; b < 32; b++) begin
      u_host.regw(UOD_REG_REF_SEL, 8'(b));
      u_host.regr(UOD_REG_REF_CREDIT, credit);
      if ($signed(credit) > 5 || $signed(credit) < -5)
        check_fail($sformatf("%s: bank %0d refresh credit %0d out of range", where, b, $signed(credit)));
    end
  endtask

  // Rows 0 to last of a bank just below the hot threshold, so that the
  // march's ACT of row 0 starts a wave of steps through them
  function automatic void period_wave(int bank, int last);
    for (int r = 0; r <= last; r++) u_array.preset_count(5'(bank), 18'(r), PERIOD_HOT - 1);
  endfunction

  // ==========================================================================
  // Period end window
  // ==========================================================================
  // From cycle first, an ACT of the given bank and row and a BIST_STAT read
  // are driven on the pins in every cycle until a read shows bit 0 clear.
  // The ACTs up to that read's cycle f are the only ones sent, so the ACT of
  // cycle f must be served and every earlier one dropped with the slot flag.
  // The model and the scoreboard learn the outcome afterwards, because the
  // end is known only from the read.
  task automatic period_end_window(int bank, bit [16:0] row, int limit, output longint f, output bit [7:0] stat,
                                   input string where);
    longint   issued [$];
    bit [7:0] seen;
    bit [2:0] lane_op;
    bit [4:0] lane_bank;
    bit [17:0] lane_prow;
    string    note;
    bit       executed;
    int       open_at_end;

    f = -1;
    stat = '0;
    u_sb.lane_a_check = 0;
    @(negedge clk);
    while (f < 0 && issued.size() < limit) begin
      if (issued.size() > 0 && reg_rvalid === 1'b1) begin
        seen = reg_rdata;
        if (!seen[UOD_BIST_STAT_RUN]) begin
          f           = issued[issued.size() - 1];
          stat        = seen;
          open_at_end = 0;
          for (int b = 0; b < 32; b++) if (u_array.bank_open[b]) open_at_end++;
          break;
        end
      end
      u_host.host_row_valid = 1'b1;
      u_host.host_row_op    = UOD_ROP_ACT;
      u_host.host_row_bg    = 3'(bank / 4);
      u_host.host_row_ba    = 2'(bank % 4);
      u_host.host_row_row   = row;
      u_host.reg_req        = 1'b1;
      u_host.reg_wr         = 1'b0;
      u_host.reg_addr       = UOD_REG_BIST_STAT;
      u_sb.expect_reg(cycle, UOD_REG_BIST_STAT, 8'd0, 8'd0);
      issued.push_back(cycle);
      @(negedge clk);
    end
    u_host.host_row_valid = 1'b0;
    u_host.reg_req        = 1'b0;
    u_host.row_cycle      = cycle;
    u_host.reg_cycle      = cycle;
    if (f < 0) begin
      check_fail($sformatf("%s: BIST_STAT never read bit 0 clear in %0d cycles", where, limit));
      u_sb.lane_a_check = 1;
      return;
    end
    repeat (8) @(posedge clk);
    #0.2ns;

    // All banks precharged after the end cycle f-1, the ACT of cycle f served
    // and the one before it dropped
    if (open_at_end != 0)
      check_fail($sformatf("%s: %0d banks open in the array when BIST_STAT first read bit 0 clear (cycle %0d)", where,
                           open_at_end, f));
    if (period_lane_a_acts(issued[0], f + UOD_ROWA_OFS - 1) != 0)
      check_fail($sformatf("%s: a host ACT before cycle %0d reached lane A", where, f));
    if (period_lane_a_acts(f + UOD_ROWA_OFS, f + UOD_ROWA_OFS) != 1)
      check_fail($sformatf("%s: the host ACT of cycle %0d, the first whose BIST_STAT read shows bit 0 clear, was not served",
                           where, f));
    else if (u_array.bank_row[bank] != {1'b0, row} || !u_array.bank_open[bank])
      check_fail($sformatf("%s: bank %0d holds row %h after the served ACT", where, bank, u_array.bank_row[bank]));
    $display("tb: %s: %0d host ACTs in the window, the first read with bit 0 clear in cycle %0d, BIST_STAT %h", where,
             issued.size(), f, stat);

    // The model learns of the end and of the two last ACTs
    u_ref.bist_seen_end(f, stat);
    if (issued.size() > 1) executed = u_ref.row_cmd(f - 1, UOD_ROP_ACT, 3'(bank / 4), 2'(bank % 4), row, lane_op,
                                                    lane_bank, lane_prow, note);
    executed = u_ref.row_cmd(f, UOD_ROP_ACT, 3'(bank / 4), 2'(bank % 4), row, lane_op, lane_bank, lane_prow, note);
    if (!executed) check_fail($sformatf("%s: the model drops the ACT of cycle %0d (%s)", where, f, note));
    u_sb.lane_a_check = 1;
  endtask

  // No lane B operation from cycle first on, checked after the wait
  task automatic period_expect_lane_b_quiet(longint first, int wait_cycles, string where);
    repeat (wait_cycles) @(posedge clk);
    #0.2ns;
    if (period_lane_b_last >= first)
      check_fail($sformatf("%s: lane B operation in cycle %0d, after the period ended (read in cycle %0d)", where,
                           period_lane_b_last, first));
  endtask

  // ==========================================================================
  // ST-1: start against row commands and a repair at offsets -3 to +3
  // ==========================================================================
  // The start is written in cycle t and the other request comes at t+d. The
  // start runs exactly for d >= 1, and the other request is then dropped with
  // the slot flag (or the repair refused). For d <= 0 the request runs and
  // the start is refused.
  localparam int SWEEP_BANK = 1;

  task automatic period_sweep_one(int kind, int d);
    string    where;
    longint   t;
    longint   read_at;
    bit [7:0] stat;
    bit [7:0] viol;
    bit [7:0] rpr;
    int       programs;
    bit       runs;
    bit [2:0] op;

    case (kind)
      0: op = UOD_ROP_ACT;
      1: op = UOD_ROP_REFAB;
      2: op = UOD_ROP_NRR;
      default: op = 3'd0;
    endcase
    where = $sformatf("start at offset %0d of %s", d, kind == 0 ? "ACT" : kind == 1 ? "REFAB" : kind == 2 ? "NRR" :
                      "hard repair");
    runs     = (d >= 1);
    programs = u_fuse.programs;
    $display("tb: cycle %0d: %s", cycle, where);

    // Quiet start, with the repair's low bytes staged
    clear_viol();
    u_host.regw(UOD_REG_RPR_STAT, 8'h02);
    if (kind == 3) begin
      u_host.regw(UOD_REG_RPR_BANK, 8'(SWEEP_BANK));
      u_host.regw(UOD_REG_HPPR_ROW, 8'(8'h40 + d));
      u_host.regw(UOD_REG_HPPR_ROW + 1, 8'h00);
    end
    repeat (8) @(posedge clk);
    #0.3ns;
    t       = cycle + 8;
    read_at = (kind == 3 && d == 3) ? t + 4 : t + 3;

    u_host.inject = 1;
    fork
      period_start_at(t, where);
      period_regr_at(read_at, UOD_REG_BIST_STAT, stat, where);
      if (kind == 3) period_regw_at(t + d, UOD_REG_HPPR_ROW + 2, 8'h00, where);
      else period_row_at(t + d, op, SWEEP_BANK, 17'h00023, where);
    join
    u_host.inject = 0;
    bist_start_cycle = t;

    // Start outcome
    if (runs && (!stat[UOD_BIST_STAT_RUN] || stat[UOD_BIST_STAT_REFUSE]))
      check_fail($sformatf("%s: BIST_STAT %h in cycle %0d, expected the start to run", where, stat, read_at));
    if (!runs && (stat[UOD_BIST_STAT_RUN] || !stat[UOD_BIST_STAT_REFUSE]))
      check_fail($sformatf("%s: BIST_STAT %h in cycle %0d, expected the start refused", where, stat, read_at));

    // Other request outcome
    repeat (8) @(posedge clk);
    u_host.regr(UOD_REG_VIOL, viol);
    u_host.regr(UOD_REG_RPR_STAT, rpr);
    if (kind == 3) begin
      if (runs && !rpr[UOD_RPR_STAT_ERR]) check_fail($sformatf("%s: RPR_STAT %h, expected the repair refused", where, rpr));
      if (!runs && rpr[UOD_RPR_STAT_ERR]) check_fail($sformatf("%s: RPR_STAT %h, expected the repair taken", where, rpr));
    end else begin
      if (runs && !viol[UOD_VIOL_SLOT])
        check_fail($sformatf("%s: VIOL %h, expected the command dropped with the slot flag", where, viol));
      if (!runs && viol[UOD_VIOL_SLOT])
        check_fail($sformatf("%s: VIOL %h, expected the command executed", where, viol));
      if (kind == 0 && u_array.bank_open[SWEEP_BANK] != !runs)
        check_fail($sformatf("%s: bank %0d %s in the array", where, SWEEP_BANK,
                             u_array.bank_open[SWEEP_BANK] ? "open" : "closed"));
    end

    // Back to quiet
    if (runs) period_abort_and_clear(where);
    if (kind == 0 && !runs) u_host.pre(3'(SWEEP_BANK / 4), 2'(SWEEP_BANK % 4));
    if ((kind == 1 || kind == 2) && !runs) repeat (200) @(posedge clk);
    if (kind == 3 && !runs) begin
      // The busy bit's fall around the acknowledge is not given to the cycle,
      // so the register is read well after it
      for (int wait_cycles = 0; wait_cycles < 2000 && u_fuse.programs != programs + 1;
           wait_cycles++)
        @(posedge clk);
      repeat (8) @(posedge clk);
      u_host.regr(UOD_REG_RPR_STAT, rpr);
      if (u_fuse.programs != programs + 1 || rpr[UOD_RPR_STAT_BUSY])
        check_fail($sformatf("%s: the hard repair made no fuse program (RPR_STAT %h)", where, rpr));
    end
    if (kind == 3 && runs && u_fuse.programs != programs)
      check_fail($sformatf("%s: a refused hard repair programmed a fuse", where));
    u_host.drain();
    bist_clear();
    clear_viol();
    u_host.regw(UOD_REG_RPR_STAT, 8'h02);
    repeat (4) @(posedge clk);
  endtask

  task automatic test_bist_start_sweep();
    bit [7:0] stat;
    longint   w;
    int       cycles;

    // Bank 1 keeps four free hard entries for the repairs of the sweep, and
    // the other banks test row 0 only
    for (int b = 0; b < 32; b++) period_fuses(b, b == SWEEP_BANK ? 4 : 0);

    // Refused before init done
    apply_reset(8);
    @(negedge clk);
    u_host.regw(UOD_REG_REF_INIT, 8'h82);
    u_host.regw(UOD_REG_BIST_CMD, 8'h01);
    w = u_host.reg_cycle;
    repeat (2) @(posedge clk);
    bist_read_stat(stat);
    if (stat[UOD_BIST_STAT_RUN] || !stat[UOD_BIST_STAT_REFUSE])
      check_fail($sformatf("start before init done: BIST_STAT %h, expected refused", stat));
    u_host.regw(UOD_REG_T_REFI, 8'hFF);
    u_host.regw(UOD_REG_T_REFI + 1, 8'hFF);
    wait_init();
    bist_clear();
    u_host.regw(UOD_REG_T_RCD, 8'd3);
    u_host.regw(UOD_REG_BIST_CTL, 8'h04);

    // Refused with a bank open
    u_host.act(3'd2, 2'd3, 17'h00037);
    u_host.drain();
    u_host.regw(UOD_REG_BIST_CMD, 8'h01);
    repeat (2) @(posedge clk);
    bist_read_stat(stat);
    if (stat[UOD_BIST_STAT_RUN] || !stat[UOD_BIST_STAT_REFUSE])
      check_fail($sformatf("start with bank 11 open: BIST_STAT %h, expected refused", stat));
    u_host.pre(3'd2, 2'd3);
    bist_clear();

    // Refused while a reload runs
    rtab_reload(w);
    u_host.regw(UOD_REG_BIST_CMD, 8'h01);
    repeat (2) @(posedge clk);
    bist_read_stat(stat);
    if (stat[UOD_BIST_STAT_RUN] || !stat[UOD_BIST_STAT_REFUSE])
      check_fail($sformatf("start during a reload: BIST_STAT %h, expected refused", stat));
    rtab_wait_reload();
    bist_clear();
    u_host.regw(UOD_REG_RPR_STAT, 8'h02);

    // The sweep
    for (int kind = 0; kind < 4; kind++)
      for (int d = -3; d <= 3; d++) begin
        if (kind == 3 && d == 0) continue;
        period_sweep_one(kind, d);
      end

    // A start during a period is refused and the test runs on to its end
    bist_start(1'b0, 1'b0, 1'b1, 0);
    repeat (40) @(posedge clk);
    u_host.regw(UOD_REG_BIST_CMD, 8'h01);
    repeat (2) @(posedge clk);
    bist_read_stat(stat);
    if (!stat[UOD_BIST_STAT_RUN] || !stat[UOD_BIST_STAT_REFUSE])
      check_fail($sformatf("second start during a period: BIST_STAT %h, expected running and refused", stat));
    period_forget();
    bist_wait_end(400000, cycles);
    bist_read_stat(stat);
    if (stat[UOD_BIST_STAT_ABORT] || !stat[UOD_BIST_STAT_DONE] || stat[UOD_BIST_STAT_FAIL])
      check_fail($sformatf("test with a refused second start: BIST_STAT %h at the end", stat));
    if (period_rows.size() != u_ref.bist_row_total())
      check_fail($sformatf("test with a refused second start tested %0d rows, the model %0d", period_rows.size(),
                           u_ref.bist_row_total()));
    $display("tb: full test of %0d rows took %0d cycles", period_rows.size(), cycles);
  endtask

  // ==========================================================================
  // ST-2: end and abort with steps and REFs in flight
  // ==========================================================================
  // Banks 0 to 23 have no free spare and test row 0 only. Banks 24 to 30 also
  // test row 0 only, and their row 0 starts a long wave of steps. Bank 31
  // tests row 0 and spares 6 and 7, and the ACT of spare 7 leaves a hot row
  // for the host. REFs come every 200 cycles.
  localparam int INFLIGHT_WAVE = 24;

  task automatic period_inflight_setup();
    for (int b = 0; b < 31; b++) period_fuses(b, 0);
    period_fuses(31, 2);
    start_block(2);
    set_threshold(PERIOD_THRESHOLD, 1'b1);
    u_host.regw(UOD_REG_T_RCD, 8'd3);
    for (int b = 24; b < 31; b++) period_wave(b, INFLIGHT_WAVE);
    period_wave(31, 2);
    u_array.preset_count(5'd31, spare_row(7), PERIOD_HOT - 1);
    period_refi(PERIOD_REFI);
    period_forget();
  endtask

  // The refresh flag is read first, because with T_REFI at 200 and no REF
  // from the host a credit may leave its range soon after the end
  task automatic period_after_end(longint f, int bank, string where);
    bit [31:0] pending;
    bit [7:0]  viol;
    u_host.regr(UOD_REG_VIOL, viol);
    if (viol[UOD_VIOL_REFRESH]) check_fail($sformatf("%s: refresh flag set (VIOL %h)", where, viol));
    if (!viol[UOD_VIOL_SLOT]) check_fail($sformatf("%s: host ACTs of the period set no slot flag (VIOL %h)", where, viol));
    period_refi(16'hFFFF);
    period_expect_lane_b_quiet(f, 60, where);
    u_host.regr_n(UOD_REG_MIT_PEND, 4, pending);
    $display("tb: %s: MIT_PEND %h after the end", where, pending);
    if (pending == 0) check_fail($sformatf("%s: no pending work left for the host", where));

    // The host then serves the work as usual
    u_host.pre(3'(bank / 4), 2'(bank % 4));
    if (alert === 1'b1) u_host.service_alert();
    u_host.drain();
    clear_viol();
  endtask

  task automatic test_bist_end_inflight();
    longint   f;
    bit [7:0] stat;
    int       last;

    period_inflight_setup();
    bist_start(1'b0, 1'b0, 1'b1, 0);
    wait (period_lane_b_open[31] && period_open_row[31].writes > 0);
    period_end_window(31, 17'h00031, 40000, f, stat, "end with work in flight");
    if (f < 0) return;
    if (stat[UOD_BIST_STAT_RPR] || !stat[UOD_BIST_STAT_DONE] || stat[UOD_BIST_STAT_ABORT])
      check_fail($sformatf("end with work in flight: BIST_STAT %h at the end, expected done", stat));

    // Every row of the walk tested in full
    if (period_rows.size() != 34)
      check_fail($sformatf("end with work in flight: %0d march rows, expected 34", period_rows.size()));
    foreach (period_rows[i])
      if (period_rows[i].reads != PERIOD_ROW_OPS || period_rows[i].writes != PERIOD_ROW_OPS)
        check_fail($sformatf("march row bank %0d row %h took %0d reads and %0d writes", period_rows[i].bank,
                             period_rows[i].prow, period_rows[i].reads, period_rows[i].writes));
    last = period_rows.size() - 1;
    if (last >= 0 && (period_rows[last].bank != 5'd31 || period_rows[last].prow != spare_row(7)))
      check_fail($sformatf("last march row bank %0d row %h, expected spare 7 of bank 31", period_rows[last].bank,
                           period_rows[last].prow));
    period_after_end(f, 31, "end with work in flight");
  endtask

  task automatic test_bist_abort_inflight();
    localparam int ABORT_BANK = 27;
    longint   f;
    longint   abort_cycle;
    bit [7:0] stat;
    int       after;

    period_inflight_setup();
    bist_start(1'b0, 1'b0, 1'b1, 0);
    wait (period_lane_b_open[ABORT_BANK] && period_open_row[ABORT_BANK].writes > 4);
    @(negedge clk);
    bist_abort();
    abort_cycle = u_host.reg_cycle;
    period_end_window(ABORT_BANK, 17'h00031, 40000, f, stat, "abort with work in flight");
    if (f < 0) return;
    if (!stat[UOD_BIST_STAT_DONE] || !stat[UOD_BIST_STAT_ABORT])
      check_fail($sformatf("abort with work in flight: BIST_STAT %h at the end, expected done and aborted", stat));

    // The row in progress completes, no later row is tested
    after = 0;
    foreach (period_rows[i]) begin
      if (period_rows[i].reads != PERIOD_ROW_OPS || period_rows[i].writes != PERIOD_ROW_OPS)
        check_fail($sformatf("march row bank %0d row %h took %0d reads and %0d writes", period_rows[i].bank,
                             period_rows[i].prow, period_rows[i].reads, period_rows[i].writes));
      if (period_rows[i].opened > abort_cycle + 1) after++;
    end
    if (period_find_row(ABORT_BANK, 18'd0) < 0)
      check_fail($sformatf("the row in progress in bank %0d at the abort was not completed", ABORT_BANK));
    if (after != 0) check_fail($sformatf("%0d march rows opened after the abort", after));
    for (int b = ABORT_BANK + 1; b < 32; b++)
      if (period_col_ops(b, abort_cycle, f) != 0) check_fail($sformatf("column operations in bank %0d after the abort", b));
    period_after_end(f, ABORT_BANK, "abort with work in flight");
  endtask

  // ==========================================================================
  // ST-3: repairs inside the period, resets in the repair and in the march
  // ==========================================================================
  localparam int REPAIR_HOST_BANK = 12;

  // Host commands every few cycles until stopped, all dropped in the period
  bit period_host_run;

  task automatic period_host_noise();
    int i;
    i = 0;
    u_host.inject = 1;
    while (period_host_run) begin
      case (i % 4)
        0: u_host.act(3'(REPAIR_HOST_BANK / 4), 2'(REPAIR_HOST_BANK % 4), 17'h00010);
        1: u_host.wr(3'(REPAIR_HOST_BANK / 4), 2'(REPAIR_HOST_BANK % 4), 7'd3, random_data());
        2: u_host.rd(3'(REPAIR_HOST_BANK / 4), 2'(REPAIR_HOST_BANK % 4), 7'd3);
        default: u_host.rfm(3'(REPAIR_HOST_BANK / 4), 2'(REPAIR_HOST_BANK % 4));
      endcase
      i++;
      repeat (37) @(posedge clk);
    end
    u_host.inject = 0;
  endtask

  // ACT of a repaired row, then a write and a read of one codeword there
  task automatic period_use_spare(int bank, bit [16:0] row, int spare, string where);
    bit [127:0] data;
    bit [127:0] seen;
    bit         corr;
    bit         ue;
    data = random_data();
    u_host.act(3'(bank / 4), 2'(bank % 4), row);
    u_host.drain();
    if (u_array.bank_row[bank] != spare_row(spare))
      check_fail($sformatf("%s: ACT of row %h opened %h, expected spare %0d", where, row, u_array.bank_row[bank], spare));
    u_host.wr(3'(bank / 4), 2'(bank % 4), 7'd9, data);
    repeat (UOD_TWTRL_MIN) @(posedge clk);
    u_host.rd_wait(3'(bank / 4), 2'(bank % 4), 7'd9, seen, corr, ue);
    if (seen != data || corr || ue) check_fail($sformatf("%s: read back %h corr %b ue %b, expected %h", where, seen, corr,
                                                        ue, data));
    if (u_array.peek(5'(bank), spare_row(spare), 6'd9) != u_ref.encode(data))
      check_fail($sformatf("%s: the write did not land in spare %0d", where, spare));
    u_host.pre(3'(bank / 4), 2'(bank % 4));
  endtask

  // First cycles after a reset: a register write and read are taken and an
  // ACT is refused with the init flag until init done
  // The model cannot know what an interrupted march wrote, so the rows that
  // it tested or had open are left out of the final array compare
  task automatic period_reset_now(string where);
    bit [7:0] data;
    longint   release_cycle;
    foreach (period_rows[i])
      if (period_rows[i].opened > bist_start_cycle)
        for (int c = 0; c < UOD_NUM_COLS; c++) u_ref.mem.delete(u_ref.cell_key(period_rows[i].bank, period_rows[i].prow, 6'(c)));
    for (int b = 0; b < 32; b++)
      if (period_lane_b_open[b] && period_open_row[b].writes > 0)
        for (int c = 0; c < UOD_NUM_COLS; c++) u_ref.mem.delete(u_ref.cell_key(5'(b), period_open_row[b].prow, 6'(c)));
    u_host.flush();
    u_host.host_row_valid = 1'b0;
    u_host.host_col_valid = 1'b0;
    u_host.reg_req        = 1'b0;
    enter_reset();
    repeat (4) @(negedge clk);
    leave_reset();
    release_cycle = cycle;
    @(negedge clk);
    u_host.inject = 1;
    fork
      u_host.regw(UOD_REG_T_RP, 8'h21);
      u_host.act(3'd0, 2'd1, 17'd0);
    join
    if (u_host.reg_cycle != release_cycle + 2 || u_host.row_cycle != release_cycle + 2)
      check_fail($sformatf("%s: first accesses after reset in cycles %0d and %0d, expected %0d", where,
                           u_host.reg_cycle, u_host.row_cycle, release_cycle + 2));
    u_host.inject = 0;
    u_host.regr(UOD_REG_T_RP, data);
    if (data != 8'h21) check_fail($sformatf("%s: register write in the first cycle after reset lost", where));
    u_host.regr(UOD_REG_BIST_STAT, data);
    if (data != 8'h00) check_fail($sformatf("%s: BIST_STAT %h after reset", where, data));
    u_host.regw(UOD_REG_T_RP, UOD_TRP_RST);
    u_host.regw(UOD_REG_REF_INIT, 8'h82);
    u_host.regw(UOD_REG_T_REFI, 8'hFF);
    u_host.regw(UOD_REG_T_REFI + 1, 8'hFF);
    wait_init();
    u_host.regr(UOD_REG_VIOL, data);
    if (data != 8'h08) check_fail($sformatf("%s: VIOL %h after an ACT in the first cycle after reset, expected 08", where,
                                            data));
    clear_viol();
  endtask

  task automatic test_bist_repair_period();
    localparam int BANK_A = 3;
    localparam int BANK_B = 7;
    localparam int BANK_C = 9;
    bit [31:0] entry;
    bit [7:0]  stat;
    int        cycles;
    int        fail;
    int        skip;
    int        rpr;
    int        unrpr;
    int        spfail;
    longint    end_cycle;
    int        march_ops;

    // Spares 6 and 7 free in every bank, so each bank tests three rows
    for (int b = 0; b < 32; b++) period_fuses(b, 2);
    start_block(2);
    u_host.regw(UOD_REG_T_RCD, 8'd3);
    u_array.stuck_add(5'(BANK_A), 18'd0, 6'd10, 7, 1'b1);
    u_array.stuck_add(5'(BANK_B), 18'd0, 6'd0, 135, 1'b0);
    period_forget();

    bist_start(1'b1, 1'b0, 1'b1, 0);
    period_host_run = 1;
    fork
      period_host_noise();
      begin
        bist_wait_end(400000, cycles);
        period_host_run = 0;
      end
    join
    end_cycle = bist_end_cycle;
    u_host.drain();
    bist_read_stat(stat);
    if (stat != 8'h0C) check_fail($sformatf("repair period: BIST_STAT %h, expected 0C", stat));

    // No host command reached the array during the period, and the repairs
    // were all made before its end
    if (period_lane_a_acts(bist_start_cycle + 1, end_cycle) != 0)
      check_fail("repair period: a host ACT reached lane A during the period");
    march_ops = 0;
    foreach (period_rows[i])
      if (period_rows[i].bank == 5'(REPAIR_HOST_BANK)) march_ops += period_rows[i].reads + period_rows[i].writes;
    if (period_col_ops(REPAIR_HOST_BANK, bist_start_cycle + 1, end_cycle) != march_ops)
      check_fail("repair period: a host column command reached the array during the period");
    if (u_fuse.programs != 2) check_fail($sformatf("repair period: %0d fuse programs, expected 2", u_fuse.programs));
    bist_read_counts(fail, skip, rpr, unrpr, spfail);
    if (fail != 2 || skip != 0 || rpr != 2 || unrpr != 0 || spfail != 0)
      check_fail($sformatf("repair period: counts %0d %0d %0d %0d %0d, expected 2 0 2 0 0", fail, skip, rpr, unrpr,
                           spfail));
    bist_read_entry(0, entry);
    if (entry != {4'd0, 3'd6, UOD_BIST_E_REPAIRED, 5'(BANK_A), 17'd0})
      check_fail($sformatf("repair period: entry 0 reads %h", entry));
    bist_read_entry(1, entry);
    if (entry != {4'd0, 3'd6, UOD_BIST_E_REPAIRED, 5'(BANK_B), 17'd0})
      check_fail($sformatf("repair period: entry 1 reads %h", entry));

    // Every listed row opens its spare
    period_use_spare(BANK_A, 17'd0, 6, "bank 3 row 0 after the period");
    period_use_spare(BANK_B, 17'd0, 6, "bank 7 row 0 after the period");
    bist_clear();

    // Reset while the fuse program handshake runs
    u_array.stuck_add(5'(BANK_C), 18'd0, 6'd33, 64, 1'b1);
    bist_start(1'b1, 1'b0, 1'b1, 0);
    wait (fuse_prog_req === 1'b1);
    repeat (10) @(posedge clk);
    if (fuse_prog_ack === 1'b1 || fuse_prog_bank != 5'(BANK_C))
      check_fail($sformatf("reset in the repair: program of bank %0d, expected %0d", fuse_prog_bank, BANK_C));
    period_reset_now("reset in the repair");
    if (u_fuse.entry_valid[BANK_C][6]) check_fail("reset in the repair: the interrupted fuse program was made live");
    u_host.act(3'(BANK_C / 4), 2'(BANK_C % 4), 17'd0);
    u_host.drain();
    if (u_array.bank_row[BANK_C] != 18'd0)
      check_fail($sformatf("reset in the repair: row 0 of bank %0d opened %h", BANK_C, u_array.bank_row[BANK_C]));
    u_host.pre(3'(BANK_C / 4), 2'(BANK_C % 4));

    // Reset in the march
    bist_start(1'b0, 1'b0, 1'b1, 0);
    wait (period_lane_b_open[14] && period_open_row[14].writes > 10);
    repeat ($urandom % 100) @(posedge clk);
    period_reset_now("reset in the march");
    for (int b = 0; b < 32; b++)
      if (u_array.bank_open[b]) check_fail($sformatf("reset in the march: bank %0d open after reset", b));
  endtask

  // ==========================================================================
  // ST-5: mitigation waves in all 32 banks during the period
  // ==========================================================================
  localparam int WAVES_LAST = 6;

  task automatic test_bist_waves();
    int       cycles;
    bit [7:0] stat;
    bit [7:0] viol;
    bit       done;

    for (int b = 0; b < 32; b++) period_fuses(b, 2);
    start_block(2);
    set_threshold(PERIOD_THRESHOLD, 1'b1);
    for (int b = 0; b < 32; b++) begin
      period_wave(b, WAVES_LAST);
      u_array.preset_count(5'(b), spare_row(6), PERIOD_HOT - 1);
    end
    for (int r = 0; r <= WAVES_LAST + 2; r++) period_quiet_rows.push_back(r);
    period_quiet_spares = '{4, 5, 6, 7};
    period_refi(PERIOD_REFI);
    clear_viol();
    period_forget();

    period_quiet_check = 1;
    bist_start(1'b0, 1'b0, 1'b1, 0);
    done = 0;
    while (!done) begin
      // The status is polled often, because after the end the host owes the
      // refreshes again and VIOL must be read before the next ticks.
      for (int poll = 0; poll < 30 && !done; poll++) begin
        repeat (50) @(posedge clk);
        bist_read_stat(stat);
        done = !stat[UOD_BIST_STAT_RUN];
      end
      period_check_credits("during the period");
      u_host.regr(UOD_REG_VIOL, viol);
      if (viol[UOD_VIOL_REFRESH])
        check_fail($sformatf("waves: refresh flag set during the period (VIOL %h)", viol));
      if (cycle - bist_start_cycle > 300000) begin
        check_fail("waves: the period did not end in 300000 cycles");
        done = 1;
      end
    end
    bist_wait_end(1000, cycles);
    period_quiet_check = 0;
    u_host.regr(UOD_REG_VIOL, viol);
    if (viol[UOD_VIOL_REFRESH]) check_fail($sformatf("waves: refresh flag set at the end (VIOL %h)", viol));
    period_refi(16'hFFFF);
    period_check_credits("after the period");
    if (period_rows.size() != 96) check_fail($sformatf("waves: %0d march rows, expected 96", period_rows.size()));
    if (period_quiet_checked < 96)
      check_fail($sformatf("waves: only %0d march ACTs were checked for pending work", period_quiet_checked));
    for (int b = 0; b < 32; b++)
      if (u_array.act_count(5'(b), 18'(WAVES_LAST)) == 0)
        check_fail($sformatf("waves: the wave of bank %0d never reached row %0d", b, WAVES_LAST));
    $display("tb: waves: %0d cycles, %0d march rows, most activations over T %0d", cycles, period_rows.size(),
             u_array.max_true_count - PERIOD_THRESHOLD);
    if (alert === 1'b1) u_host.service_alert();
  endtask

  // ==========================================================================
  // Lost bank before the start
  // ==========================================================================
  task automatic test_bist_lost_bank();
    localparam int LOST = 5;
    int        cycles;
    int        fail;
    int        skip;
    int        rpr;
    int        unrpr;
    int        spfail;
    bit [7:0]  stat;
    bit [31:0] lost;
    longint    t;

    for (int b = 0; b < 32; b++) if (b != LOST) period_fuses(b, 0);
    start_block(2);
    rtab_scrub(1'b0);
    u_host.regw(UOD_REG_T_RCD, 8'd3);

    // A double flip found by an ACT marks the bank lost
    rtab_double(LOST, 3, 2, 19);
    u_host.act(3'(LOST / 4), 2'(LOST % 4), 17'h00030);
    u_host.drain();
    repeat (20) @(posedge clk);
    u_host.pre(3'(LOST / 4), 2'(LOST % 4));
    rtab_read_lost(lost, t);
    if (lost != 32'(1) << LOST) check_fail($sformatf("lost bank: RTAB_LOST %h before the start", lost));

    period_forget();
    bist_start(1'b0, 1'b0, 1'b1, 0);
    bist_wait_end(100000, cycles);
    bist_read_stat(stat);
    if (stat != 8'h04) check_fail($sformatf("lost bank: BIST_STAT %h, expected 04", stat));
    bist_read_counts(fail, skip, rpr, unrpr, spfail);
    if (skip != 9 || fail != 0 || spfail != 0)
      check_fail($sformatf("lost bank: BIST_SKIP %0d BIST_FAIL %0d BIST_SPFAIL %0d, expected 9 0 0", skip, fail, spfail));
    if (period_col_ops(LOST, bist_start_cycle, bist_end_cycle) != 0)
      check_fail("lost bank: column operations in the lost bank during the period");
    for (int i = 0; i < u_array.lane_b_cycle.size(); i++)
      if (u_array.lane_b_cycle[i] > bist_start_cycle && u_array.lane_b_bank[i] == 5'(LOST) &&
          u_array.lane_b_op[i] == UOD_AOP_ACT)
        check_fail($sformatf("lost bank: lane B ACT of row %h in the lost bank", u_array.lane_b_row[i]));
    for (int b = 0; b < 32; b++)
      if (b != LOST && period_find_row(b, 18'd0) < 0) check_fail($sformatf("lost bank: row 0 of bank %0d not tested", b));
    if (period_rows.size() != 31) check_fail($sformatf("lost bank: %0d march rows, expected 31", period_rows.size()));
    clear_viol();
    u_host.drain();
  endtask

  // ==========================================================================
  // Registers during the period
  // ==========================================================================
  task automatic test_bist_regs();
    int        cycles;
    int        fail;
    int        skip;
    int        rpr;
    int        unrpr;
    int        spfail;
    bit [7:0]  stat;
    bit [7:0]  data;
    bit [31:0] entry;
    bit [31:0] value;

    for (int b = 0; b < 32; b++) period_fuses(b, 0);
    start_block(2);
    u_array.stuck_add(5'd2, 18'd0, 6'd1, 3, 1'b0);
    u_array.stuck_add(5'd4, 18'd0, 6'd63, 100, 1'b1);
    u_array.stuck_add(5'd6, 18'd0, 6'd20, 130, 1'b1);
    period_forget();

    bist_start(1'b0, 1'b0, 1'b1, 0);
    wait (period_lane_b_open[5] && period_open_row[5].writes > 0);
    @(negedge clk);

    // Running, failed, counts live
    bist_read_stat(stat);
    if (stat != 8'h09) check_fail($sformatf("regs: BIST_STAT %h in the march after two failing rows, expected 09", stat));
    u_host.regr_n(UOD_REG_BIST_FAIL, 2, value);
    if (value != 2) check_fail($sformatf("regs: BIST_FAIL %0d live, expected 2", value));

    // The window: an IDX write applies to the next ENTRY read, and the
    // upper bytes come from the latch of the low byte
    u_host.plan_write(UOD_REG_BIST_IDX, 8'd1);
    u_host.plan_read(UOD_REG_BIST_ENTRY);
    u_host.plan_write(UOD_REG_BIST_IDX, 8'd0);
    u_host.plan_read(UOD_REG_BIST_ENTRY + 8'd1);
    u_host.plan_read(UOD_REG_BIST_ENTRY + 8'd2);
    u_host.plan_read(UOD_REG_BIST_ENTRY + 8'd3);
    u_host.plan_run();
    entry = {u_host.burst_data[5], u_host.burst_data[4], u_host.burst_data[3], u_host.burst_data[1]};
    if (entry != {4'd0, 3'd0, UOD_BIST_E_FAILING, 5'd4, 17'd0})
      check_fail($sformatf("regs: entry 1 through the window reads %h", entry));
    u_host.regr_n(UOD_REG_BIST_ENTRY, 4, entry);
    if (entry != {4'd0, 3'd0, UOD_BIST_E_FAILING, 5'd2, 17'd0})
      check_fail($sformatf("regs: entry 0 reads %h", entry));

    // Clear ignored, CTL kept for the next test
    bist_clear();
    u_host.regw(UOD_REG_BIST_CTL, 8'h0E);
    u_host.regr(UOD_REG_BIST_CTL, data);
    if (data != 8'h0E) check_fail($sformatf("regs: BIST_CTL reads %h after a write in the period", data));
    repeat (4) @(posedge clk);
    u_host.regr_n(UOD_REG_BIST_FAIL, 2, value);
    if (value != 2) check_fail($sformatf("regs: BIST_FAIL %0d after a clear in the period, expected 2", value));

    bist_wait_end(100000, cycles);
    bist_read_stat(stat);
    if (stat != 8'h0C) check_fail($sformatf("regs: BIST_STAT %h at the end, expected 0C", stat));
    bist_read_counts(fail, skip, rpr, unrpr, spfail);
    if (fail != 3 || skip != 0 || rpr != 0 || unrpr != 0 || spfail != 0)
      check_fail($sformatf("regs: counts %0d %0d %0d %0d %0d, expected 3 0 0 0 0", fail, skip, rpr, unrpr, spfail));
    bist_read_entry(2, entry);
    if (entry != {4'd0, 3'd0, UOD_BIST_E_FAILING, 5'd6, 17'd0}) check_fail($sformatf("regs: entry 2 reads %h", entry));
    bist_read_entry(3, entry);
    if (entry != 0) check_fail($sformatf("regs: entry 3 reads %h, expected empty", entry));

    // The test ran with the settings of its start: one row a bank, zero
    // background, so every tested codeword holds all ones
    if (period_rows.size() != 32) check_fail($sformatf("regs: %0d march rows, expected 32", period_rows.size()));
    foreach (period_rows[i])
      if (period_rows[i].prow != 18'd0) check_fail($sformatf("regs: march row %h tested", period_rows[i].prow));
    for (int c = 0; c < UOD_NUM_COLS; c++)
      if (u_array.peek(5'd9, 18'd0, 6'(c)) != '1)
        check_fail($sformatf("regs: bank 9 row 0 codeword %0d holds %h after the test", c, u_array.peek(5'd9, 18'd0, 6'(c))));

    // Clear after the period
    bist_clear();
    repeat (2) @(posedge clk);
    bist_read_stat(stat);
    if (stat != 8'h00) check_fail($sformatf("regs: BIST_STAT %h after the clear", stat));
    bist_read_counts(fail, skip, rpr, unrpr, spfail);
    if (fail != 0) check_fail($sformatf("regs: BIST_FAIL %0d after the clear", fail));
    bist_read_entry(0, entry);
    if (entry != 0) check_fail($sformatf("regs: entry 0 reads %h after the clear", entry));
  endtask

  // ==========================================================================
  // Column commands under the tRCD floor
  // ==========================================================================
  localparam int FLOOR_BANK = 10;

  // A column command driven on the pins in cycle at, unknown to the model
  task automatic floor_drive_col(longint at, bit [1:0] op, bit [6:0] col);
    period_wait_before(at, "floor");
    @(negedge clk);
    u_host.host_col_valid = 1'b1;
    u_host.host_col_op    = op;
    u_host.host_col_bg    = 3'(FLOOR_BANK / 4);
    u_host.host_col_ba    = 2'(FLOOR_BANK % 4);
    u_host.host_col_col   = col;
    u_host.col_cycle      = cycle;
    @(posedge clk);
    #0.2ns;
    u_host.host_col_valid = 1'b0;
  endtask

  task automatic floor_one(bit [1:0] op, int gap);
    string    where;
    longint   a;
    bit       x4;
    bit       reads_array;
    bit       dropped;
    bit [6:0] col;
    bit [6:0] expected;
    int       ops_before;

    x4          = u_ref.org_x4;
    reads_array = (op != UOD_COP_WR) || x4;
    dropped     = (gap == 0) || (reads_array && gap <= 2);
    col         = x4 ? 7'(2 * gap + 1) : 7'(gap);
    where       = $sformatf("%s op %0d at gap %0d", x4 ? "x4" : "x8", op, gap);

    // Spacing flag from an executed x8 WR under the floor of 3
    if (gap == 0)          expected = 7'h02;
    else if (dropped)      expected = 7'h02;
    else if (gap <= 2)     expected = 7'h01;
    else                   expected = 7'h00;

    u_host.inject = 1;
    if (gap == 0) begin
      fork
        u_host.act(3'(FLOOR_BANK / 4), 2'(FLOOR_BANK % 4), 17'h00025);
        u_host.col_issue(op, 3'(FLOOR_BANK / 4), 2'(FLOOR_BANK % 4), col, random_data(), 16'h00FF, 1'b1);
      join
      a = u_host.row_cycle;
      if (u_host.col_cycle != a) check_fail($sformatf("%s: column command not in the ACT's cycle", where));
    end else begin
      u_host.act(3'(FLOOR_BANK / 4), 2'(FLOOR_BANK % 4), 17'h00025);
      a = u_host.last_cycle;
      ops_before = period_col_ops(FLOOR_BANK, a, a + 20);
      if (dropped) begin
        floor_drive_col(a + gap, op, col);
        u_ref.violation(a + gap, UOD_VIOL_STATE, 5'(FLOOR_BANK), 0);
      end else begin
        period_wait_before(a + gap, where);
        u_host.col_issue(op, 3'(FLOOR_BANK / 4), 2'(FLOOR_BANK % 4), col, random_data(), 16'h00FF, 1'b1);
        if (u_host.col_cycle != a + gap) check_fail($sformatf("%s: column command in cycle %0d", where, u_host.col_cycle));
      end
    end
    u_host.inject = 0;
    u_host.drain();
    repeat (4) @(posedge clk);

    // Dropped commands reach neither array lane and return no data
    if (dropped && period_col_ops(FLOOR_BANK, a, a + 20) != 0)
      check_fail($sformatf("%s: the dropped command reached the array", where));
    if (!dropped && period_col_ops(FLOOR_BANK, a, a + 20) == 0)
      check_fail($sformatf("%s: the executed command never reached the array", where));
    check_viol(expected, where);
    clear_viol();
    u_host.pre(3'(FLOOR_BANK / 4), 2'(FLOOR_BANK % 4));
    u_host.drain();
    repeat (4) @(posedge clk);
  endtask

  task automatic test_trcd_floor();
    bit [1:0] ops [3];
    start_block(2);
    u_host.regw(UOD_REG_T_RCD, 8'd3);
    // A dropped command is no earlier command of a minimum, so the longer
    // tCCD_L and tRTW would show one at gap 3
    u_host.regw(UOD_REG_T_CCD_L, 8'd4);
    u_host.regw(UOD_REG_T_RTW, 8'd4);
    u_host.regw(UOD_REG_T_CCD_M, 8'd4);
    clear_viol();
    repeat (4) @(posedge clk);
    ops = '{UOD_COP_RD, UOD_COP_WR, UOD_COP_WRM};
    foreach (ops[i])
      for (int gap = 0; gap <= 3; gap++) floor_one(ops[i], gap);

    // A dropped RD at gap 1, then a RD at gap 3 that the dropped one must
    // not hold to tCCD_L
    u_host.inject = 1;
    u_host.act(3'(FLOOR_BANK / 4), 2'(FLOOR_BANK % 4), 17'h00026);
    begin
      longint a;
      a = u_host.last_cycle;
      floor_drive_col(a + 1, UOD_COP_RD, 7'd0);
      u_ref.violation(a + 1, UOD_VIOL_STATE, 5'(FLOOR_BANK), 0);
      period_wait_before(a + 3, "RD after a dropped RD");
      u_host.rd(3'(FLOOR_BANK / 4), 2'(FLOOR_BANK % 4), 7'd2);
    end
    u_host.inject = 0;
    u_host.drain();
    check_viol(7'h02, "RD at gap 3 after a dropped RD at gap 1");
    clear_viol();
    u_host.pre(3'(FLOOR_BANK / 4), 2'(FLOOR_BANK % 4));
  endtask
