// ============================================================================
// tb_top.sv : top-level testbench of the block
// ============================================================================

`timescale 1ns / 1ps

module tb_top;

`include "uod_geom.vh"
`include "uod_ops.vh"
`include "uod_pipe.vh"
`include "uod_timing.vh"
`include "uod_regmap.vh"
`include "uod_hmatrix.vh"
`include "uod_chk_regs.vh"

  localparam realtime CLK_PERIOD = 2.5ns;

  // ==========================================================================
  // Clock, reset and cycle count
  // ==========================================================================
  logic   clk;
  logic   rst_n;
  logic   org_x4;
  longint cycle;

  // rst_n falls before the first clock edge, so the asynchronous reset
  // clears the flops at once whatever their starting value. The strap takes
  // +org_x4=1 for the first reset.
  initial begin
    int strap;
    clk   = 1'b0;
    rst_n = 1'b1;
    cycle = 0;
    if (!$value$plusargs("org_x4=%d", strap)) strap = 0;
    org_x4 = 1'(strap);
    #0.5ns;
    rst_n = 1'b0;
  end

  always #(CLK_PERIOD / 2) clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Block and models
  // ==========================================================================
  logic         host_row_valid;
  logic [  2:0] host_row_op;
  logic [  2:0] host_row_bg;
  logic [  1:0] host_row_ba;
  logic [ 16:0] host_row_row;
  logic         host_col_valid;
  logic [  1:0] host_col_op;
  logic [  2:0] host_col_bg;
  logic [  1:0] host_col_ba;
  logic [  6:0] host_col_col;
  logic [127:0] host_wdata;
  logic [ 15:0] host_wmask;
  logic         host_rvalid;
  logic [127:0] host_rdata;
  logic         host_rcorr;
  logic         host_rue;
  logic         arr_a_valid;
  logic [  2:0] arr_a_op;
  logic [  4:0] arr_a_bank;
  logic [ 17:0] arr_a_prow;
  logic [ 11:0] arr_a_cnt_rdata;
  logic         arr_a_cnt_wvalid;
  logic [  4:0] arr_a_cnt_wbank;
  logic [ 11:0] arr_a_cnt_wdata;
  logic         arr_b_valid;
  logic [  2:0] arr_b_op;
  logic [  4:0] arr_b_bank;
  logic [ 17:0] arr_b_prow;
  logic [ 11:0] arr_b_cnt_rdata;
  logic         arr_b_cnt_wvalid;
  logic [  4:0] arr_b_cnt_wbank;
  logic [ 11:0] arr_b_cnt_wdata;
  logic         arr_rd_en;
  logic [  4:0] arr_rd_bank;
  logic [  5:0] arr_rd_col;
  logic [135:0] arr_rd_data;
  logic         arr_wr_en;
  logic [  4:0] arr_wr_bank;
  logic [  5:0] arr_wr_col;
  logic [135:0] arr_wr_data;
  logic         alert;
  logic         fuse_load_req;
  logic         fuse_load_valid;
  logic         fuse_load_bit;
  logic         fuse_prog_req;
  logic [  4:0] fuse_prog_bank;
  logic [  2:0] fuse_prog_entry;
  logic [ 16:0] fuse_prog_row;
  logic         fuse_prog_ack;
  logic         reg_req;
  logic         reg_wr;
  logic [  7:0] reg_addr;
  logic [  7:0] reg_wdata;
  logic         reg_rvalid;
  logic [  7:0] reg_rdata;
  logic [  2:0] temp_code;

  // Start state, printed so that runs from a random start can be compared
  initial #0.25ns $display("start state: host_rdata %h", host_rdata);

  uod_top u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .org_x4           (org_x4),
      .temp_code        (temp_code),
      .host_row_valid   (host_row_valid),
      .host_row_op      (host_row_op),
      .host_row_bg      (host_row_bg),
      .host_row_ba      (host_row_ba),
      .host_row_row     (host_row_row),
      .host_col_valid   (host_col_valid),
      .host_col_op      (host_col_op),
      .host_col_bg      (host_col_bg),
      .host_col_ba      (host_col_ba),
      .host_col_col     (host_col_col),
      .host_wdata       (host_wdata),
      .host_wmask       (host_wmask),
      .host_rvalid      (host_rvalid),
      .host_rdata       (host_rdata),
      .host_rcorr       (host_rcorr),
      .host_rue         (host_rue),
      .arr_a_valid      (arr_a_valid),
      .arr_a_op         (arr_a_op),
      .arr_a_bank       (arr_a_bank),
      .arr_a_prow       (arr_a_prow),
      .arr_a_cnt_rdata  (arr_a_cnt_rdata),
      .arr_a_cnt_wvalid (arr_a_cnt_wvalid),
      .arr_a_cnt_wbank  (arr_a_cnt_wbank),
      .arr_a_cnt_wdata  (arr_a_cnt_wdata),
      .arr_b_valid      (arr_b_valid),
      .arr_b_op         (arr_b_op),
      .arr_b_bank       (arr_b_bank),
      .arr_b_prow       (arr_b_prow),
      .arr_b_cnt_rdata  (arr_b_cnt_rdata),
      .arr_b_cnt_wvalid (arr_b_cnt_wvalid),
      .arr_b_cnt_wbank  (arr_b_cnt_wbank),
      .arr_b_cnt_wdata  (arr_b_cnt_wdata),
      .arr_rd_en        (arr_rd_en),
      .arr_rd_bank      (arr_rd_bank),
      .arr_rd_col       (arr_rd_col),
      .arr_rd_data      (arr_rd_data),
      .arr_wr_en        (arr_wr_en),
      .arr_wr_bank      (arr_wr_bank),
      .arr_wr_col       (arr_wr_col),
      .arr_wr_data      (arr_wr_data),
      .alert            (alert),
      .fuse_load_req    (fuse_load_req),
      .fuse_load_valid  (fuse_load_valid),
      .fuse_load_bit    (fuse_load_bit),
      .fuse_prog_req    (fuse_prog_req),
      .fuse_prog_bank   (fuse_prog_bank),
      .fuse_prog_entry  (fuse_prog_entry),
      .fuse_prog_row    (fuse_prog_row),
      .fuse_prog_ack    (fuse_prog_ack),
      .reg_req          (reg_req),
      .reg_wr           (reg_wr),
      .reg_addr         (reg_addr),
      .reg_wdata        (reg_wdata),
      .reg_rvalid       (reg_rvalid),
      .reg_rdata        (reg_rdata)
  );

  uod_host_bfm u_host (
      .clk            (clk),
      .rst_n          (rst_n),
      .cycle          (cycle),
      .alert          (alert),
      .host_row_valid (host_row_valid),
      .host_row_op    (host_row_op),
      .host_row_bg    (host_row_bg),
      .host_row_ba    (host_row_ba),
      .host_row_row   (host_row_row),
      .host_col_valid (host_col_valid),
      .host_col_op    (host_col_op),
      .host_col_bg    (host_col_bg),
      .host_col_ba    (host_col_ba),
      .host_col_col   (host_col_col),
      .host_wdata     (host_wdata),
      .host_wmask     (host_wmask),
      .reg_req        (reg_req),
      .reg_wr         (reg_wr),
      .reg_addr       (reg_addr),
      .reg_wdata      (reg_wdata),
      .reg_rvalid     (reg_rvalid),
      .reg_rdata      (reg_rdata),
      .temp_code      (temp_code)
  );

  uod_array_model u_array (
      .clk              (clk),
      .rst_n            (rst_n),
      .arr_a_valid      (arr_a_valid),
      .arr_a_op         (arr_a_op),
      .arr_a_bank       (arr_a_bank),
      .arr_a_prow       (arr_a_prow),
      .arr_a_cnt_rdata  (arr_a_cnt_rdata),
      .arr_a_cnt_wvalid (arr_a_cnt_wvalid),
      .arr_a_cnt_wbank  (arr_a_cnt_wbank),
      .arr_a_cnt_wdata  (arr_a_cnt_wdata),
      .arr_b_valid      (arr_b_valid),
      .arr_b_op         (arr_b_op),
      .arr_b_bank       (arr_b_bank),
      .arr_b_prow       (arr_b_prow),
      .arr_b_cnt_rdata  (arr_b_cnt_rdata),
      .arr_b_cnt_wvalid (arr_b_cnt_wvalid),
      .arr_b_cnt_wbank  (arr_b_cnt_wbank),
      .arr_b_cnt_wdata  (arr_b_cnt_wdata),
      .arr_rd_en        (arr_rd_en),
      .arr_rd_bank      (arr_rd_bank),
      .arr_rd_col       (arr_rd_col),
      .arr_rd_data      (arr_rd_data),
      .arr_wr_en        (arr_wr_en),
      .arr_wr_bank      (arr_wr_bank),
      .arr_wr_col       (arr_wr_col),
      .arr_wr_data      (arr_wr_data)
  );

  uod_fuse_model u_fuse (
      .clk             (clk),
      .fuse_load_req   (fuse_load_req),
      .fuse_load_valid (fuse_load_valid),
      .fuse_load_bit   (fuse_load_bit),
      .fuse_prog_req   (fuse_prog_req),
      .fuse_prog_bank  (fuse_prog_bank),
      .fuse_prog_entry (fuse_prog_entry),
      .fuse_prog_row   (fuse_prog_row),
      .fuse_prog_ack   (fuse_prog_ack)
  );

  uod_alert_monitor u_alert (
      .clk             (clk),
      .rst_n           (rst_n),
      .cycle           (cycle),
      .alert           (alert),
      .arr_a_valid     (arr_a_valid),
      .arr_a_op        (arr_a_op),
      .arr_a_bank      (arr_a_bank),
      .arr_a_prow      (arr_a_prow),
      .arr_a_cnt_rdata (arr_a_cnt_rdata)
  );

  uod_known_monitor u_known (
      .clk              (clk),
      .rst_n            (rst_n),
      .cycle            (cycle),
      .host_rvalid      (host_rvalid),
      .arr_a_valid      (arr_a_valid),
      .arr_a_cnt_wvalid (arr_a_cnt_wvalid),
      .arr_b_valid      (arr_b_valid),
      .arr_b_cnt_wvalid (arr_b_cnt_wvalid),
      .arr_rd_en        (arr_rd_en),
      .arr_wr_en        (arr_wr_en),
      .alert            (alert),
      .fuse_load_req    (fuse_load_req),
      .fuse_prog_req    (fuse_prog_req),
      .reg_rvalid       (reg_rvalid)
  );

  uod_ref_model u_ref ();

  // The monitor forces and watches nets inside the block, which a gate-level
  // netlist need not keep, so gate-level runs leave it and the forced-fault
  // tests out. CHK_FAULT is still checked there against the model.
`ifndef UOD_GLS
  uod_chk_monitor u_chk (
      .clk         (clk),
      .rst_n       (rst_n),
      .cycle       (cycle),
      .reg_req     (reg_req),
      .reg_wr      (reg_wr),
      .reg_addr    (reg_addr),
      .reg_wdata   (reg_wdata),
      .chk_wr_fail (u_dut.chk_wr_fail),
      .chk_rd_fail (u_dut.chk_rd_fail)
  );
`endif

  uod_scoreboard u_sb (
      .clk         (clk),
      .rst_n       (rst_n),
      .cycle       (cycle),
      .host_rvalid (host_rvalid),
      .host_rdata  (host_rdata),
      .host_rcorr  (host_rcorr),
      .host_rue    (host_rue),
      .reg_rvalid  (reg_rvalid),
      .reg_rdata   (reg_rdata),
      .arr_a_valid (arr_a_valid),
      .arr_a_op    (arr_a_op),
      .arr_a_bank  (arr_a_bank),
      .arr_a_prow  (arr_a_prow)
  );

  // ==========================================================================
  // Quiet outputs in reset and fuse program bookkeeping
  // ==========================================================================
  int reset_errors;
  initial reset_errors = 0;

  // Checked from the second edge, because a flop that starts at a random
  // value in simulation sees no reset edge and clears only at the first one
  always @(posedge clk) begin
    if (rst_n === 1'b0 && cycle >= 1) begin
      if (arr_a_valid !== 1'b0 || arr_b_valid !== 1'b0 || arr_rd_en !== 1'b0 || arr_wr_en !== 1'b0 ||
          arr_a_cnt_wvalid !== 1'b0 || arr_b_cnt_wvalid !== 1'b0 || fuse_load_req !== 1'b0 ||
          fuse_prog_req !== 1'b0 || host_rvalid !== 1'b0 || reg_rvalid !== 1'b0 || alert !== 1'b0) begin
        reset_errors++;
        check_fail($sformatf({"an output is active or unknown in reset: arr_a %b arr_b %b rd %b wr %b ",
                              "counter writes %b %b fuse %b %b rvalid %b reg_rvalid %b alert %b"}, arr_a_valid,
                             arr_b_valid, arr_rd_en, arr_wr_en, arr_a_cnt_wvalid, arr_b_cnt_wvalid, fuse_load_req,
                             fuse_prog_req, host_rvalid, reg_rvalid, alert));
      end
    end
  end

  always @(posedge clk)
    if (rst_n === 1'b1 && fuse_prog_ack === 1'b1)
      u_ref.hard_acknowledged(fuse_prog_bank, fuse_prog_entry, fuse_prog_row);

  // ==========================================================================
  // Watchdog
  // ==========================================================================
  longint watchdog_limit;
  string  test_name;

  initial begin
    if (!$value$plusargs("UOD_MAX_CYCLES=%d", watchdog_limit)) watchdog_limit = 400000;
  end

  always @(posedge clk)
    if (cycle > watchdog_limit) $fatal(1, "tb: watchdog, test %s passed %0d cycles", test_name, watchdog_limit);

  // ==========================================================================
  // Common steps of the tests
  // ==========================================================================
  // Reset for the given cycles. rst_n rises in the middle of cycle R, and the
  // block accepts accesses from cycle R+2 (two-stage synchronizer).
  task automatic apply_reset(int cycles);
    enter_reset();
    repeat (cycles) @(negedge clk);
    leave_reset();
  endtask

  task automatic enter_reset();
    @(negedge clk);
    if (u_sb.pending_reads() != 0) u_ref.cover_hit("reset_with_reads_in_flight");
    u_ref.chk_advance(cycle);
    rst_n          = 1'b0;
    u_ref.in_reset = 1;
    u_ref.reset_writes(cycle);
    u_array.block_reset();
    u_sb.flush();
    u_host.write_data.delete();
  endtask

  task automatic leave_reset();
    rst_n             = 1'b1;
    u_ref.reset_state();
    u_ref.accept_from = cycle + 2;
    u_ref.in_reset    = 0;
    u_ref.init_unknown = 1;
  endtask

  // ==========================================================================
  // Organization strap
  // ==========================================================================
  // set_strap(x4) drives the pin at the next falling edge and nothing else,
  // so the block keeps the organization it captured at its last reset.
  //
  // reset_org(x4, cycles) ends the host traffic in flight (lane valids low,
  // queued requests dropped), holds the block in reset for the given cycles
  // with the strap at x4, and releases it. The block then needs
  // init_block(k) or wait_init().
  //
  // start_block_org(x4, k) is start_block(k) with the strap set first.
  task automatic set_strap(bit x4);
    @(negedge clk);
    org_x4 = x4;
  endtask

  task automatic reset_org(bit x4, int cycles);
    u_host.flush();
    u_host.host_row_valid = 1'b0;
    u_host.host_col_valid = 1'b0;
    u_host.reg_req        = 1'b0;
    enter_reset();
    org_x4 = x4;
    repeat (cycles) @(negedge clk);
    leave_reset();
  endtask

  task automatic start_block_org(bit x4, int k);
    set_strap(x4);
    start_block(k);
  endtask

  // Wait for init done, polling STATUS
  task automatic wait_init();
    bit [7:0] status;
    longint   start;
    start = cycle;
    u_ref.init_unknown = 1;
    do begin
      repeat (16) @(posedge clk);
      u_host.regr(UOD_REG_STATUS, status);
      if (cycle - start > 300000) $fatal(1, "tb: init done never reported");
    end while (!status[UOD_STATUS_INIT_DONE]);
    u_ref.init_done    = 1;
    u_ref.init_unknown = 0;
    u_ref.load_fuses();
    $display("tb: init done at cycle %0d", cycle);
  endtask

  // Reset, short counter sweep over groups 0 to 2^k-1, wait for init done
  task automatic start_block(int k);
    apply_reset(8);
    init_block(k);
  endtask

  // Short counter sweep and wait for init done, after any reset
  task automatic init_block(int k);
    @(negedge clk);
    u_host.regw(UOD_REG_REF_INIT, 8'h80 | 8'(k));
    // The longest refresh interval keeps the refresh flag clear in tests
    // that issue no REF
    u_host.regw(UOD_REG_T_REFI, 8'hFF);
    u_host.regw(UOD_REG_T_REFI + 1, 8'hFF);
    wait_init();
  endtask

  // A failed check of a test, counted like the checkers' errors
  int check_errors;
  initial check_errors = 0;

  function automatic void check_fail(string text);
    check_errors++;
    $error("tb: cycle %0d: %s", cycle, text);
  endfunction

  function automatic int total_errors();
    return u_ref.errors + u_sb.errors + u_array.errors + u_fuse.errors + u_alert.errors + u_known.errors +
           reset_errors + check_errors;
  endfunction

  // Every codeword the model knows must be in the array as the model says
  bit array_compare;
  initial array_compare = 1;

  function automatic int compare_array();
    int mismatches;
    mismatches = 0;
    foreach (u_ref.mem[key]) begin
      if (u_array.peek(key[28:24], key[23:6], key[5:0]) !== u_ref.mem[key]) begin
        mismatches++;
        if (mismatches <= 10)
          check_fail($sformatf("array bank %0d row %h col %0d holds %h, expected %h", key[28:24], key[23:6], key[5:0],
                 u_array.peek(key[28:24], key[23:6], key[5:0]), u_ref.mem[key]));
      end
    end
    return mismatches;
  endfunction

  // Final checks common to every test
  task automatic finish_test();
    u_host.drain();
    if (array_compare && compare_array() != 0) check_fail("the array differs from the model");
    if (u_sb.pending_reads() != 0) check_fail($sformatf("%0d expected reads never returned", u_sb.pending_reads()));
    if (u_known.samples == 0) check_fail("the control outputs were never sampled out of reset");
`ifndef UOD_GLS
    if (u_chk.final_check() != 0) check_fail("fault pulses differ from the model");
`endif
    $display("tb: %0d cycles, %0d reads checked (%0d x4), %0d register reads checked, %0d lane A operations checked",
             cycle, u_sb.reads_checked, u_sb.reads_checked_x4, u_sb.regs_checked, u_sb.lane_checked);
    $display("tb: control outputs known in %0d cycles out of reset", u_known.samples);
    $display("tb: array %0d reads %0d writes %0d lane A ACTs %0d lane B ACTs %0d refreshes", u_array.reads,
             u_array.writes, u_array.acts_a, u_array.acts_b, u_array.refs);
    u_ref.cover_report();
    if (total_errors() == 0) $display("TEST PASSED");
    else check_fail($sformatf("test %s failed with %0d errors", test_name, total_errors()));
    $finish;
  endtask

  function automatic bit [127:0] random_data();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  // A flip planted in the array and in the model together
  function automatic void plant_flip(bit [4:0] bank, bit [17:0] prow, bit [5:0] col, int position);
    u_array.flip(bank, prow, col, position);
    u_ref.flip(bank, prow, col, position);
  endfunction

  function automatic void plant_word(bit [4:0] bank, bit [17:0] prow, bit [5:0] col, bit [135:0] word);
    u_array.poke(bank, prow, col, word);
    u_ref.poke(bank, prow, col, word);
  endfunction

  // Expected and seen VIOL, then clear it
  task automatic check_viol(bit [6:0] expected, string where);
    bit [7:0] seen;
    repeat (8) @(posedge clk);
    #0.2ns;
    u_host.regr(UOD_REG_VIOL, seen);
    if (seen[6:0] != expected) check_fail($sformatf("%s: VIOL %h, expected %h", where, seen[6:0], expected));
  endtask

  task automatic clear_viol();
    u_host.regw(UOD_REG_VIOL, 8'h7F);
  endtask

  // ==========================================================================
  // Hard table backdoor
  // ==========================================================================
`include "uod_tb_rtab.svh"

  // ==========================================================================
  // Self-test tasks
  // ==========================================================================
`include "uod_tb_bist.svh"

  // ==========================================================================
  // Tests
  // ==========================================================================
`include "uod_tests_basic.sv"
`include "uod_tests_ecc.sv"
`include "uod_tests_traffic.sv"
`include "uod_tests_mit.sv"
`include "uod_tests_temp_bound.sv"
`include "uod_tests_ecs.sv"
`include "uod_tests_repair.sv"
`include "uod_tests_cover.sv"
`include "uod_tests_x4.sv"
`include "uod_tests_x4_traffic.sv"
`include "uod_tests_x4_marks.sv"
`include "uod_tests_chk.sv"
`include "uod_tests_log.sv"
`include "uod_tests_log_edge.sv"
`include "uod_tests_log_ecs.sv"
`include "uod_tests_temp.sv"
`include "uod_tests_nrr.sv"
`include "uod_tests_nrr_bound.sv"
`include "uod_tests_nrr_choice.sv"
`include "uod_tests_temp_rise.sv"
`include "uod_tests_rtab.sv"
`include "uod_tests_rtab_race.sv"
`include "uod_tests_bist.sv"
`include "uod_tests_bist_period.sv"
`include "uod_tests_bist_abort.sv"
`include "uod_tests_bist_lost.sv"
`include "uod_tests_floor.sv"
`include "uod_tests_held_nrr.sv"
`include "uod_tests_reg_timing.sv"

  // One process per test: Verilator builds every test into a single
  // coroutine when they share a case statement, and its memory then grows past
  // what a build machine holds.
  bit test_go;
  bit test_started;

`define UOD_TEST(name) \
  initial begin \
    wait (test_go); \
    if (test_name == `"name`") begin \
      test_started = 1'b1; \
      test_``name(); \
      finish_test(); \
    end \
  end

  initial begin
    // Let every model's own initial block run first
    #1ns;
    if (!$value$plusargs("UOD_TEST=%s", test_name)) test_name = "reset_init";
    $display("tb: test %s", test_name);
    test_go = 1'b1;
    #1ns;
    if (!test_started) $fatal(1, "tb: unknown test %s", test_name);
  end

  `UOD_TEST(reset_init)
  `UOD_TEST(reg_access)
  `UOD_TEST(rw_single)
  `UOD_TEST(rw_stream)
  `UOD_TEST(rl_fixed)
  `UOD_TEST(reset_traffic)
  `UOD_TEST(wrm_flip_example)
  `UOD_TEST(wrm_double_poison)
  `UOD_TEST(wrm_gap_sweep)
  `UOD_TEST(ecc_single_all)
  `UOD_TEST(ecc_double_all)
  `UOD_TEST(ecc_test_modes)
  `UOD_TEST(random_traffic)
  `UOD_TEST(violations)
  `UOD_TEST(refresh_credit)
  `UOD_TEST(refresh_phases)
  `UOD_TEST(alert_rfm_bank5)
  `UOD_TEST(hammer_t8)
  `UOD_TEST(mit_parity)
  `UOD_TEST(rfm_floor)
  `UOD_TEST(alert_two_banks)
  `UOD_TEST(t8_ecs_cursor)
  `UOD_TEST(backoff_violation)
  `UOD_TEST(temp_bound_scales)
  `UOD_TEST(temp_lowering_worst)
  `UOD_TEST(temp_proactive)
  `UOD_TEST(ecs_auto_example)
  `UOD_TEST(ecs_wrm_example)
  `UOD_TEST(ecs_manual)
  `UOD_TEST(ecs_visit_once)
  `UOD_TEST(ecs_refsb_only)
  `UOD_TEST(ecs_pullin_burst)
  `UOD_TEST(wrm_test_modes)
  `UOD_TEST(repair_soft_example)
  `UOD_TEST(repair_spare_aggressor)
  `UOD_TEST(repair_hard)
  `UOD_TEST(repair_full_tables)
  `UOD_TEST(repair_refused)
  `UOD_TEST(repair_open_row)
  `UOD_TEST(repair_during_ecs)
  `UOD_TEST(repair_soft_twice)
  `UOD_TEST(repair_reg_next_cycle)
  `UOD_TEST(ecs_read_starved)
  `UOD_TEST(ecs_bypass_abort)
  `UOD_TEST(ecs_clear_at_pass_end)
  `UOD_TEST(ecs_clear_mid_chunk)
  `UOD_TEST(repair_commit_act)
  `UOD_TEST(x4_rw_stream)
  `UOD_TEST(x4_wrm_flip_example)
  `UOD_TEST(x4_double_gap_sweep)
  `UOD_TEST(x4_random_init)
  `UOD_TEST(x8_wrm_clear_half)
  `UOD_TEST(x4_test_modes)
  `UOD_TEST(x4_bypass_merge)
  `UOD_TEST(x8_wrm_bypass_merge)
  `UOD_TEST(x4_ignored_bits)
  `UOD_TEST(x4_random_traffic)
  `UOD_TEST(x4_reset_traffic)
  `UOD_TEST(x4_double_sweep)
  `UOD_TEST(x8_wrm_mark_alias)
  `UOD_TEST(x4_fill_residual)
  `UOD_TEST(x4_marked_half_read)
  `UOD_TEST(x4_strap)
  `UOD_TEST(x4_ecs_refsb)
  `UOD_TEST(chk_selftest)
  `UOD_TEST(chk_no_false)
  `UOD_TEST(chk_count)
  `UOD_TEST(chk_reset)
  `UOD_TEST(log_full_rate)
  `UOD_TEST(log_occurrence)
  `UOD_TEST(log_scan_running)
  `UOD_TEST(log_mission)
  `UOD_TEST(log_timing)
  `UOD_TEST(log_repair)
  `UOD_TEST(log_sources)
  `UOD_TEST(log_nonevents)
  `UOD_TEST(log_same_cycle)
  `UOD_TEST(log_reset)
  `UOD_TEST(log_ecs_spare)
  `UOD_TEST(ecc_mode_offsets)
  `UOD_TEST(temp_sensor)
  `UOD_TEST(temp_forced)
  `UOD_TEST(temp_arith)
  `UOD_TEST(temp_change_rule)
  `UOD_TEST(temp_same_cycle)
  `UOD_TEST(temp_reset)
  `UOD_TEST(nrr_idle)
  `UOD_TEST(nrr_region_ends)
  `UOD_TEST(nrr_repaired)
  `UOD_TEST(nrr_repair_held)
  `UOD_TEST(nrr_errors)
  `UOD_TEST(nrr_regs)
  `UOD_TEST(nrr_reset)
  `UOD_TEST(nrr_slot_closed)
  `UOD_TEST(nrr_held_then_own)
  `UOD_TEST(nrr_drop)
  `UOD_TEST(nrr_rfm_held)
  `UOD_TEST(nrr_wave_long)
  `UOD_TEST(nrr_bound)
  `UOD_TEST(nrr_ecs_share)
  `UOD_TEST(nrr_choice_lowering)
  `UOD_TEST(temp_rise_hot_act)
  `UOD_TEST(rtab_code_table)
  `UOD_TEST(rtab_act_double)
  `UOD_TEST(rtab_reset_slow_fuse)
  `UOD_TEST(rtab_reload_traffic)
  `UOD_TEST(rtab_regs)
  `UOD_TEST(rtab_nrr_lost)
  `UOD_TEST(rtab_reload_map)
  `UOD_TEST(rtab_ecs_lost)
  `UOD_TEST(rtab_wb_commit_race)
  `UOD_TEST(rtab_random_flips)
  `UOD_TEST(rtab_reset_reload)
  `UOD_TEST(rtab_reset_scrub)
  `UOD_TEST(rtab_scrub_sweep)
  `UOD_TEST(bist_stuck_table)
  `UOD_TEST(bist_random_stuck)
  `UOD_TEST(bist_repair)
  `UOD_TEST(bist_throughput)
  `UOD_TEST(bist_start_sweep)
  `UOD_TEST(bist_end_inflight)
  `UOD_TEST(bist_abort_inflight)
  `UOD_TEST(bist_repair_period)
  `UOD_TEST(bist_waves)
  `UOD_TEST(bist_lost_bank)
  `UOD_TEST(bist_regs)
  `UOD_TEST(trcd_floor)
  `UOD_TEST(bist_abort_repair)
  `UOD_TEST(bist_abort_grant)
  `UOD_TEST(bist_start_abort)
  `UOD_TEST(bist_lost_listed)
  `UOD_TEST(pre_write_floor)
  `UOD_TEST(pre_act_floor)
  `UOD_TEST(slot_after_pre)
  `UOD_TEST(held_nrr_ref_slot)
  `UOD_TEST(nrr_back_to_back)
  `UOD_TEST(inject_rearm)
  `UOD_TEST(ref_sel_readback)
  `UOD_TEST(viol_refresh_clear)
`ifndef UOD_GLS
  `UOD_TEST(chk_forced_faults)
  `UOD_TEST(chk_sc1)
`endif

endmodule
