// ============================================================================
// uod_chk_fault_sva.sv : fault register checker, bound into uod_reg_ecc
// ============================================================================

module uod_chk_fault_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       reg_write,
    input logic       reg_read,
    input logic [7:0] reg_addr,
    input logic [7:0] reg_wdata,
    input logic [7:0] reg_ecc_rdata,
    input logic       chk_wr_fail,
    input logic       chk_rd_fail,
    input logic       reg_chk_fault_wr,
    input logic       reg_chk_fault_rd,
    input logic [7:0] reg_chk_fault_cnt,
    input logic       reg_chk_test_wr,
    input logic       reg_chk_test_rd,
    input logic [7:0] reg_chk_tpos
);

  /* verilator lint_off UNUSEDPARAM */
  `include "uod_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int COUNT_MAX = 255;

  logic clear;
  int   pulses;

  assign clear = reg_write && reg_addr == UOD_REG_CHK_CMD && reg_wdata[UOD_CHK_CMD_CLEAR];
  assign pulses = int'(chk_wr_fail) + int'(chk_rd_fail);

  // Register writes of the previous cycle, and the count as the low byte's
  // read latched it
  logic       write_prev;
  logic [7:0] addr_prev;
  logic [7:0] wdata_prev;
  logic [7:0] latched_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_prev    <= 1'b0;
      addr_prev     <= '0;
      wdata_prev    <= '0;
      latched_count <= '0;
    end else begin
      write_prev <= reg_write;
      addr_prev  <= reg_addr;
      wdata_prev <= reg_wdata;
      if (reg_read && reg_addr == UOD_REG_CHK_FAULT) latched_count <= reg_chk_fault_cnt;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ==========================================================================
  // Sticky bits and count
  // ==========================================================================

  a_sticky_set : assert property (chk_wr_fail || chk_rd_fail |=>
      (reg_chk_fault_wr || !$past(chk_wr_fail)) && (reg_chk_fault_rd || !$past(chk_rd_fail)))
  else $error("a fault pulse did not set its sticky bit");

  a_sticky_hold : assert property (!clear |=>
      (reg_chk_fault_wr || !$past(reg_chk_fault_wr)) &&
      (reg_chk_fault_rd || !$past(reg_chk_fault_rd)))
  else $error("a sticky bit fell without a clear");

  a_sticky_source : assert property (!clear |=>
      reg_chk_fault_wr == ($past(reg_chk_fault_wr) || $past(chk_wr_fail)) &&
      reg_chk_fault_rd == ($past(reg_chk_fault_rd) || $past(chk_rd_fail)))
  else $error("a sticky bit rose without a fault pulse");

  a_count : assert property (!clear |=>
      int'(reg_chk_fault_cnt) == ((int'($past(reg_chk_fault_cnt)) + $past(pulses) > COUNT_MAX) ?
                                  COUNT_MAX : int'($past(reg_chk_fault_cnt)) + $past(pulses)))
  else $error("failed-check count %0d after %0d and %0d pulses", $sampled(reg_chk_fault_cnt),
              $past(reg_chk_fault_cnt), $past(pulses));

  a_clear : assert property (clear |=>
      reg_chk_fault_wr == $past(chk_wr_fail) && reg_chk_fault_rd == $past(chk_rd_fail) &&
      int'(reg_chk_fault_cnt) == $past(pulses))
  else $error("the fault register after a clear is not the pulses of the clear's cycle");

  // ==========================================================================
  // Checker test registers and readback
  // ==========================================================================

  a_test_write : assert property (
      (write_prev && addr_prev == UOD_REG_CHK_TEST) ?
      (reg_chk_test_wr == wdata_prev[UOD_CHK_TEST_WR] &&
       reg_chk_test_rd == wdata_prev[UOD_CHK_TEST_RD]) :
      $stable(reg_chk_test_wr) && $stable(reg_chk_test_rd))
  else $error("checker test enables differ from the last CHK_TEST write");

  a_tpos_write : assert property (
      (write_prev && addr_prev == UOD_REG_CHK_TPOS) ? reg_chk_tpos == wdata_prev :
      $stable(reg_chk_tpos))
  else $error("checker test position differs from the last CHK_TPOS write");

  // The group's read byte is taken in the cycle of the read, and the port
  // checker covers the stage from there to reg_rdata.
  a_read_flags : assert property (reg_read && reg_addr == UOD_REG_CHK_FAULT |->
      reg_ecc_rdata == {6'd0, reg_chk_fault_rd, reg_chk_fault_wr})
  else $error("CHK_FAULT low byte read %02x", reg_ecc_rdata);

  a_read_count : assert property (reg_read && reg_addr == UOD_REG_CHK_FAULT + 8'd1 |->
      reg_ecc_rdata == latched_count)
  else $error("CHK_FAULT count byte read %02x, latched %02x", reg_ecc_rdata, latched_count);

  a_read_cmd_zero : assert property (reg_read && reg_addr == UOD_REG_CHK_CMD |->
      reg_ecc_rdata == '0)
  else $error("CHK_CMD did not read 0");

  // ==========================================================================
  // Cover points
  // ==========================================================================

  c_both_checks_fail : cover property (chk_wr_fail && chk_rd_fail);
  c_count_saturated : cover property (reg_chk_fault_cnt == 8'(COUNT_MAX) && pulses != 0 && !clear);
  c_clear_meets_pulse : cover property (clear && (chk_wr_fail || chk_rd_fail));

endmodule

bind uod_reg_ecc uod_chk_fault_sva u_chk_fault_sva (.*);
