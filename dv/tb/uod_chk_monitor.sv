// ============================================================================
// uod_chk_monitor.sv : fault pulse watch and forced faults
// ============================================================================

`timescale 1ns / 1ps

module uod_chk_monitor (
    input logic         clk,
    input logic         rst_n,
    input longint       cycle,
    input logic         reg_req,
    input logic         reg_wr,
    input logic [  7:0] reg_addr,
    input logic [  7:0] reg_wdata,
    input logic         chk_wr_fail,
    input logic         chk_rd_fail
);

`include "uod_geom.vh"
`include "uod_chk_regs.vh"

  localparam int DATA_W  = 128;
  localparam int CHECK_W = 8;

  // ==========================================================================
  // Checker test enables seen on the register port
  // ==========================================================================
  // test_reg holds the register as it stands in the current cycle, and
  // test_check the value that the checks of the previous cycle used, whose
  // pulses are in the current cycle.
  bit [1:0] test_reg;
  bit [7:0] tpos_reg;
  bit [1:0] test_check;
  bit [7:0] tpos_check;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      test_reg   <= '0;
      tpos_reg   <= '0;
      test_check <= '0;
      tpos_check <= '0;
    end else begin
      test_check <= test_reg;
      tpos_check <= tpos_reg;
      if (reg_req === 1'b1 && reg_wr === 1'b1 && cycle >= tb_top.u_ref.accept_from) begin
        if (reg_addr == CHK_REG_TEST) test_reg <= reg_wdata[1:0];
        if (reg_addr == CHK_REG_TPOS) tpos_reg <= reg_wdata;
      end
    end
  end

  // ==========================================================================
  // Forced faults
  // ==========================================================================
  // A fault is declared from its force to the cycle after its release, so
  // that the pulse of a check made just before the release is allowed.
  bit     fault_on;
  int     fault_site;
  int     fault_bit;
  bit     fault_value;
  int     fault_request;
  longint fault_released;

  initial begin
    fault_on       = 0;
    fault_site     = FAULT_NONE;
    fault_bit      = 0;
    fault_value    = 0;
    fault_request  = 0;
    fault_released = -100;
  end

  // The bound checkers' properties that take the trees as fault-free are
  // left out by the +UOD_CHK_FORCED plusarg of the forced-fault tests, and
  // the assertions of this monitor stay on.
  task automatic force_fault(int site, int position, bit value);
    @(negedge clk);
    fault_site    = site;
    fault_bit     = position;
    fault_value   = value;
    fault_on      = 1;
    fault_request++;
    tb_top.u_ref.fault_site  = site;
    tb_top.u_ref.fault_bit   = position;
    tb_top.u_ref.fault_value = value;
  endtask

  task automatic release_fault();
    @(negedge clk);
    fault_on = 0;
    fault_request++;
    fault_released = cycle;
    tb_top.u_ref.fault_site = FAULT_NONE;
    repeat (2) @(negedge clk);
  endtask

  // Force and release take constant bit selects, so every forced bit has a
  // block of its own.
  for (genvar k = 0; k < CHECK_W; k++) begin : g_enc
    always @(fault_request)
      if (fault_site == FAULT_ENC_CHECK && fault_bit == k) begin
        if (!fault_on) release tb_top.u_dut.u_enc.enc_calc_chk_p5[k];
        else if (fault_value) force tb_top.u_dut.u_enc.enc_calc_chk_p5[k] = 1'b1;
        else force tb_top.u_dut.u_enc.enc_calc_chk_p5[k] = 1'b0;
      end
  end

  for (genvar k = 0; k < CHECK_W; k++) begin : g_syn
    always @(fault_request)
      if (fault_site == FAULT_SYNDROME && fault_bit == k) begin
        if (!fault_on) release tb_top.u_dut.u_dec.dec_syn_p3[k];
        else if (fault_value) force tb_top.u_dut.u_dec.dec_syn_p3[k] = 1'b1;
        else force tb_top.u_dut.u_dec.dec_syn_p3[k] = 1'b0;
      end
  end

  for (genvar k = 0; k < UOD_CW_W; k++) begin : g_write_reg
    always @(fault_request)
      if (fault_site == FAULT_WRITE_REG && fault_bit == k) begin
        if (!fault_on) release tb_top.u_dut.arr_wr_data[k];
        else if (fault_value) force tb_top.u_dut.arr_wr_data[k] = 1'b1;
        else force tb_top.u_dut.arr_wr_data[k] = 1'b0;
      end
  end

  for (genvar k = 0; k < DATA_W; k++) begin : g_result_data
    always @(fault_request)
      if (fault_site == FAULT_RESULT && fault_bit == k) begin
        if (!fault_on) release tb_top.u_dut.dec_res_data[k];
        else if (fault_value) force tb_top.u_dut.dec_res_data[k] = 1'b1;
        else force tb_top.u_dut.dec_res_data[k] = 1'b0;
      end
  end

  for (genvar k = 0; k < CHECK_W; k++) begin : g_result_check
    always @(fault_request)
      if (fault_site == FAULT_RESULT && fault_bit == DATA_W + k) begin
        if (!fault_on) release tb_top.u_dut.dec_res_chk[k];
        else if (fault_value) force tb_top.u_dut.dec_res_chk[k] = 1'b1;
        else force tb_top.u_dut.dec_res_chk[k] = 1'b0;
      end
  end

  // ==========================================================================
  // No pulse without a test or a declared fault
  // ==========================================================================
  wire declared       = fault_on || cycle <= fault_released + 1;
  wire write_test_due = test_check[CHK_WRITE] && tpos_check < UOD_CW_W;
  wire read_test_due  = test_check[CHK_READ] && tpos_check < UOD_CW_W;
  wire clear_written  = reg_req === 1'b1 && reg_wr === 1'b1 && reg_addr == CHK_REG_CMD && reg_wdata[0];

  a_no_false_write_pulse :
  assert property (@(posedge clk) cycle >= 1 && chk_wr_fail !== 1'b0 |-> write_test_due || declared)
  else $error("chk monitor: cycle %0d: write check pulse %b with no checker test and no forced fault", cycle,
              chk_wr_fail);

  a_no_false_read_pulse :
  assert property (@(posedge clk) cycle >= 1 && chk_rd_fail !== 1'b0 |-> read_test_due || declared)
  else $error("chk monitor: cycle %0d: read check pulse %b with no checker test and no forced fault", cycle,
              chk_rd_fail);

  c_write_pulse_under_test : cover property (@(posedge clk) rst_n && chk_wr_fail === 1'b1 && write_test_due);
  c_read_pulse_under_test  : cover property (@(posedge clk) rst_n && chk_rd_fail === 1'b1 && read_test_due);
  c_write_pulse_forced     : cover property (@(posedge clk) rst_n && chk_wr_fail === 1'b1 && declared);
  c_read_pulse_forced      : cover property (@(posedge clk) rst_n && chk_rd_fail === 1'b1 && declared);
  c_both_pulses            : cover property (@(posedge clk) rst_n && chk_wr_fail === 1'b1 && chk_rd_fail === 1'b1);
  c_pulse_with_clear       : cover property (@(posedge clk) rst_n && (chk_wr_fail === 1'b1 || chk_rd_fail === 1'b1)
                                             && clear_written);

  // ==========================================================================
  // Pulse counts against the model
  // ==========================================================================
  longint pulses_seen [2];
  longint both_pulse_cycles;

  initial begin
    pulses_seen       = '{0, 0};
    both_pulse_cycles = 0;
  end

  always @(posedge clk) begin
    if (cycle >= 1 && rst_n === 1'b1) begin
      if (chk_wr_fail === 1'b1) pulses_seen[CHK_WRITE]++;
      if (chk_rd_fail === 1'b1) pulses_seen[CHK_READ]++;
      if (chk_wr_fail === 1'b1 && chk_rd_fail === 1'b1) both_pulse_cycles++;
    end
  end

  // Every pulse of the run must be one that the model predicted
  function automatic int final_check();
    tb_top.u_ref.chk_advance(cycle);
    $display("tb: fault pulses seen: write %0d read %0d, predicted: write %0d read %0d", pulses_seen[CHK_WRITE],
             pulses_seen[CHK_READ], tb_top.u_ref.chk_pulses[CHK_WRITE], tb_top.u_ref.chk_pulses[CHK_READ]);
    if (pulses_seen[CHK_WRITE] != tb_top.u_ref.chk_pulses[CHK_WRITE] ||
        pulses_seen[CHK_READ] != tb_top.u_ref.chk_pulses[CHK_READ]) begin
      $error("chk monitor: the fault pulses of the run differ from the model's");
      return 1;
    end
    return 0;
  endfunction

endmodule
