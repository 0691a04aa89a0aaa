// ============================================================================
// uod_act_sva.sv : counter write-back checker, bound into uod_act
// ============================================================================

module uod_act_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        arr_a_valid,
    input logic [ 2:0] arr_a_op,
    input logic [ 4:0] arr_a_bank,
    input logic [17:0] arr_a_prow,
    input logic        arr_b_valid,
    input logic [ 2:0] arr_b_op,
    input logic [ 4:0] arr_b_bank,
    input logic [17:0] arr_b_prow,
    input logic        ref_lb_reset,
    input logic        reg_mit_cnt_clr,
    input logic        arr_a_cnt_wvalid,
    input logic [ 4:0] arr_a_cnt_wbank,
    input logic [11:0] arr_a_cnt_wdata,
    input logic        arr_b_cnt_wvalid,
    input logic [ 4:0] arr_b_cnt_wbank,
    input logic [11:0] arr_b_cnt_wdata,
    input logic        act_a_upd_valid,
    input logic [ 4:0] act_a_upd_bank,
    input logic [17:0] act_a_upd_prow,
    input logic [10:0] act_a_upd_cnt,
    input logic        act_b_upd_valid,
    input logic [ 4:0] act_b_upd_bank,
    input logic [17:0] act_b_upd_prow,
    input logic [10:0] act_b_upd_cnt,
    input logic        act_b_upd_reset,
    input logic [15:0] act_perr_cnt
);

  /* verilator lint_off UNUSEDPARAM */
  `include "uod_geom.vh"
  `include "uod_ops.vh"
  `include "uod_pipe.vh"
  /* verilator lint_on UNUSEDPARAM */

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Write-back timing
  a_a_wb_after_act : assert property (arr_a_valid && arr_a_op == UOD_AOP_ACT |->
      ##UOD_CNT_WB_OFS arr_a_cnt_wvalid && arr_a_cnt_wbank == $past(arr_a_bank, UOD_CNT_WB_OFS))
  else $error("lane A ACT without its counter write-back");

  a_b_wb_after_act : assert property (arr_b_valid && arr_b_op == UOD_AOP_ACT |->
      ##UOD_CNT_WB_OFS arr_b_cnt_wvalid && arr_b_cnt_wbank == $past(arr_b_bank, UOD_CNT_WB_OFS))
  else $error("lane B ACT without its counter write-back");

  a_a_wb_has_act : assert property (arr_a_cnt_wvalid |->
      $past(arr_a_valid && arr_a_op == UOD_AOP_ACT, UOD_CNT_WB_OFS))
  else $error("lane A counter write without an ACT");

  a_b_wb_has_act : assert property (arr_b_cnt_wvalid |->
      $past(arr_b_valid && arr_b_op == UOD_AOP_ACT, UOD_CNT_WB_OFS))
  else $error("lane B counter write without an ACT");

  // Field contents
  a_a_parity : assert property (arr_a_cnt_wvalid |-> ^arr_a_cnt_wdata == 1'b0)
  else $error("lane A counter field written with bad parity");

  a_b_parity : assert property (arr_b_cnt_wvalid |-> ^arr_b_cnt_wdata == 1'b0)
  else $error("lane B counter field written with bad parity");

  a_a_upd_match : assert property (arr_a_cnt_wvalid |-> act_a_upd_valid &&
      act_a_upd_bank == arr_a_cnt_wbank && act_a_upd_cnt == arr_a_cnt_wdata[UOD_CNT_W-1:0] &&
      act_a_upd_prow == $past(arr_a_prow, UOD_CNT_WB_OFS) && act_a_upd_cnt != '0)
  else $error("lane A update differs from its counter write");

  a_b_upd_match : assert property (arr_b_cnt_wvalid |-> act_b_upd_valid &&
      act_b_upd_bank == arr_b_cnt_wbank && act_b_upd_cnt == arr_b_cnt_wdata[UOD_CNT_W-1:0] &&
      act_b_upd_prow == $past(arr_b_prow, UOD_CNT_WB_OFS) && act_b_upd_cnt != '0)
  else $error("lane B update differs from its counter write");

  a_b_reset_writes_one : assert property (act_b_upd_valid && act_b_upd_reset |->
      act_b_upd_cnt == 11'd1 && $past(ref_lb_reset, UOD_CNT_WB_OFS))
  else $error("counter-reset ACT did not write 1");

  // Parity error counter never wraps and moves by at most two
  a_perr_no_wrap : assert property (!reg_mit_cnt_clr |=>
      act_perr_cnt >= $past(act_perr_cnt) && act_perr_cnt <= $past(act_perr_cnt) + 17'd2)
  else $error("parity error counter wrapped or jumped");

  a_perr_clear : assert property (reg_mit_cnt_clr |=> act_perr_cnt <= 16'd2)
  else $error("parity error counter not cleared");

endmodule

bind uod_act uod_act_sva u_act_sva (.*);
