// ============================================================================
// uod_tb_bist.svh : self-test register tasks of the testbench
// ============================================================================

  // Register cycles of the last start and of the read that saw the end
  longint bist_start_cycle;
  longint bist_end_cycle;

  initial begin
    bist_start_cycle = -1;
    bist_end_cycle   = -1;
  end

  // Control and commands
  task automatic bist_start(input bit repair, input bit checkerboard, input bit limit, input int k);
    u_host.regw(UOD_REG_BIST_CTL, {5'(k), limit, checkerboard, repair});
    u_host.regw(UOD_REG_BIST_CMD, 8'h01 << UOD_BIST_CMD_START);
    bist_start_cycle = u_host.reg_cycle;
    bist_end_cycle   = -1;
  endtask

  task automatic bist_abort();
    u_host.regw(UOD_REG_BIST_CMD, 8'h01 << UOD_BIST_CMD_ABORT);
  endtask

  task automatic bist_clear();
    u_host.regw(UOD_REG_BIST_CMD, 8'h01 << UOD_BIST_CMD_CLEAR);
  endtask

  // Status and results
  task automatic bist_read_stat(output byte stat);
    bit [7:0] value;
    u_host.regr(UOD_REG_BIST_STAT, value);
    stat = value;
  endtask

  // Polls until the period has ended. cycles runs from the start write to the
  // read that saw the end, so it is at most a few cycles late. A read before
  // cycle t+3 of the start can still show the last run's done bit, so it
  // does not count.
  task automatic bist_wait_end(input int max_cycles, output int cycles);
    bit [7:0] value;
    longint   first;
    first = (bist_start_cycle >= 0) ? bist_start_cycle : cycle;
    forever begin
      u_host.regr(UOD_REG_BIST_STAT, value);
      if (!value[UOD_BIST_STAT_RUN] && value[UOD_BIST_STAT_DONE] && u_host.reg_cycle >= first + 3) break;
      if (cycle - first > max_cycles) begin
        $error("tb: cycle %0d: the self-test did not end within %0d cycles, BIST_STAT %h", cycle, max_cycles, value);
        check_errors++;
        break;
      end
    end
    bist_end_cycle = u_host.reg_cycle;
    cycles         = int'(bist_end_cycle - first);
    u_ref.bist_seen_end(bist_end_cycle, value);
  endtask

  task automatic bist_read_entry(input int idx, output bit [31:0] entry);
    u_host.regw(UOD_REG_BIST_IDX, 8'(idx));
    u_host.regr_n(UOD_REG_BIST_ENTRY, UOD_BIST_ENTRY_BYTES, entry);
  endtask

  task automatic bist_read_counts(output int fail, output int skip, output int rpr, output int unrpr,
                                  output int spfail);
    bit [31:0] value;
    bit [7:0]  b;
    u_host.regr_n(UOD_REG_BIST_FAIL, UOD_BIST_FAIL_BYTES, value);
    fail = int'(value);
    u_host.regr_n(UOD_REG_BIST_SKIP, UOD_BIST_SKIP_BYTES, value);
    skip = int'(value);
    u_host.regr(UOD_REG_BIST_RPR, b);
    rpr = int'(b);
    u_host.regr(UOD_REG_BIST_UNRPR, b);
    unrpr = int'(b);
    u_host.regr(UOD_REG_BIST_SPFAIL, b);
    spfail = int'(b);
  endtask

  // Takes every stuck cell away, in the array and in the model
  task automatic bist_stuck_clear();
    u_ref.bist_stuck_released();
    u_array.stuck_clear();
  endtask
