// ============================================================================
// uod_rmw_sva.sv : lane scheduling and history checker, bound into uod_rmw
// ============================================================================

module uod_rmw_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         cmd_col_valid_p2,
    input logic [  1:0] cmd_col_op_p2,
    input logic         dec_res_valid,
    input logic [  1:0] dec_res_src,
    input logic         dec_res_corr,
    input logic         dec_res_ue,
    input logic         ecs_col_req,
    input logic [  4:0] ecs_col_bank,
    input logic [ 16:0] ecs_col_row,
    input logic [  5:0] ecs_col_col,
    input logic         rmw_ecs_col_gnt,
    input logic         reg_ecc_bypass,
    input logic         rmw_wr_valid,
    input logic         rmw_wr_poison,
    input logic         rmw_wr_host,
    input logic         rmw_valid_p5,
    input logic [  1:0] rmw_kind_p5,
    input logic [ 15:0] rmw_keep_p5,
    input logic [  3:0] hist_valid
);

  /* verilator lint_off UNUSEDPARAM */
  `include "uod_ops.vh"
  `include "uod_pipe.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam logic [1:0] KIND_ECS = 2'd3;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Lanes
  a_op_legal : assert property (cmd_col_valid_p2 |-> cmd_col_op_p2 != KIND_ECS)
  else $error("illegal column opcode");

  a_read_lane_free : assert property (rmw_ecs_col_gnt |-> !cmd_col_valid_p2)
  else $error("ECS read granted on a host read-lane slot");

  a_write_slot_free : assert property (rmw_ecs_col_gnt |-> ##3 !(rmw_wr_valid && rmw_wr_host))
  else $error("host write in the slot reserved for an ECS write-back");

  a_ecs_wb_slot : assert property (rmw_wr_valid && !rmw_wr_host |->
      $past(rmw_ecs_col_gnt, 3) && !$past(cmd_col_valid_p2, 3))
  else $error("ECS write-back without its granted read");

  // ECS may withdraw a request that was never granted, when its slot budget
  // runs out, but never change its address while it waits.
  a_ecs_req_held : assert property (ecs_col_req && !rmw_ecs_col_gnt ##1 ecs_col_req |->
      $stable(ecs_col_bank) && $stable(ecs_col_row) && $stable(ecs_col_col))
  else $error("ECS request changed before its grant");

  // Write-back and poison rules
  a_ecs_wb_rule : assert property (rmw_wr_valid && !rmw_wr_host |->
      dec_res_corr && !dec_res_ue && !reg_ecc_bypass && !rmw_wr_poison)
  else $error("ECS write-back of a codeword that was not corrected");

  a_poison_needs_keep : assert property (rmw_wr_poison |->
      rmw_wr_host && rmw_kind_p5 == UOD_COP_WRM && rmw_keep_p5 != '0)
  else $error("poison on a write that keeps no old byte");

  // History
  a_hist_age : assert property (hist_valid == {$past(hist_valid[UOD_HIST_DEPTH-2:0]), $past(rmw_wr_valid)})
  else $error("write history entries out of age order");

  // Every result has a pending read of the same source
  a_result_pending : assert property (dec_res_valid |->
      rmw_valid_p5 && rmw_kind_p5 != UOD_COP_WR &&
      dec_res_src == (rmw_kind_p5 == UOD_COP_RD  ? UOD_SRC_HOST :
                      rmw_kind_p5 == UOD_COP_WRM ? UOD_SRC_RMW : UOD_SRC_ECS))
  else $error("decoder result without a pending read of its source");

  a_read_answered : assert property (rmw_valid_p5 && rmw_kind_p5 != UOD_COP_WR |-> dec_res_valid)
  else $error("pending read got no decoder result");

endmodule

bind uod_rmw uod_rmw_sva u_rmw_sva (.*);
