// ============================================================================
// uod_row_sva.sv : lane A, fuse and repair checker, bound into uod_row
// ============================================================================

module uod_row_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        cmd_row_valid_p2,
    input logic [ 2:0] cmd_row_op_p2,
    input logic [ 4:0] cmd_row_bank_p2,
    input logic        arr_a_valid,
    input logic [ 2:0] arr_a_op,
    input logic [ 4:0] arr_a_bank,
    input logic [17:0] arr_a_prow,
    input logic        row_init_done,
    input logic        fuse_load_req,
    input logic        fuse_prog_req,
    input logic [ 4:0] fuse_prog_bank,
    input logic [ 2:0] fuse_prog_entry,
    input logic [16:0] fuse_prog_row,
    input logic        fuse_prog_ack,
    input logic        ecs_map_req,
    input logic [ 4:0] ecs_map_bank,
    input logic [16:0] ecs_map_row,
    input logic        row_ecs_map_valid,
    input logic [17:0] row_ecs_map_prow,
    input logic        row_rpr_busy,
    input logic        row_ram_rd_en,
    input logic        row_ram_wr_en,
    input logic        row_load_last,
    input logic [ 3:0] row_soft_valid_q [32]
);

  /* verilator lint_off UNUSEDPARAM */
  `include "uod_geom.vh"
  `include "uod_ops.vh"
  `include "uod_pipe.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int LANE_DELAY = UOD_ROWA_OFS - 2;
  localparam int ECS_WAIT_MAX = 64;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  function automatic logic spare_ok(logic [UOD_PROW_W-1:0] prow);
    return !prow[UOD_PROW_SPARE] ||
        (prow[UOD_PROW_SPARE-1:UOD_SPARE_W] == '0 && prow[UOD_SPARE_W-1:0] < UOD_NUM_SPARES);
  endfunction

  // Lane A keeps the host order at a fixed offset
  a_lane_follows_cmd : assert property (cmd_row_valid_p2 |-> ##LANE_DELAY arr_a_valid &&
      arr_a_op == $past(cmd_row_op_p2, LANE_DELAY) &&
      arr_a_bank == $past(cmd_row_bank_p2, LANE_DELAY))
  else $error("lane A operation missing or out of order");

  a_lane_has_cmd : assert property (arr_a_valid |-> $past(cmd_row_valid_p2, LANE_DELAY))
  else $error("lane A operation without a host command");

  a_lane_spare_ok : assert property (arr_a_valid && arr_a_op == UOD_AOP_ACT |->
      spare_ok(arr_a_prow))
  else $error("lane A ACT to a spare row that does not exist");

  a_act_after_init : assert property (cmd_row_valid_p2 |-> row_init_done)
  else $error("host row command before the fuse load ended");

  // Fuse load
  a_load_drop : assert property ($fell(fuse_load_req) |-> $past(row_load_last))
  else $error("fuse load request dropped before the last bit");

  a_load_once : assert property (!fuse_load_req && row_init_done |=> !fuse_load_req)
  else $error("fuse load request raised again");

  a_init_stays : assert property (row_init_done |=> row_init_done)
  else $error("init done fell without a reset");

  // Fuse program handshake
  a_prog_held : assert property (fuse_prog_req && !fuse_prog_ack |=> fuse_prog_req &&
      $stable(fuse_prog_bank) && $stable(fuse_prog_entry) && $stable(fuse_prog_row))
  else $error("fuse program request dropped or changed before its acknowledge");

  a_prog_drop : assert property (fuse_prog_req && fuse_prog_ack |=> !fuse_prog_req)
  else $error("fuse program request held after its acknowledge");

  a_prog_ack_has_req : assert property (fuse_prog_ack |-> fuse_prog_req)
  else $error("fuse acknowledge without a request");

  a_prog_busy : assert property (fuse_prog_req |-> row_rpr_busy && row_init_done)
  else $error("fuse program outside a busy repair");

  a_ram_write_legal : assert property (row_ram_wr_en |-> !row_init_done || row_rpr_busy)
  else $error("hard table written outside the load and a repair");

  // ECS mapping handshake
  a_ecs_answer_has_req : assert property (row_ecs_map_valid |-> $past(ecs_map_req, 2))
  else $error("ECS mapping answer without a request");

  // The requester may drop the request in the cycle of the answer.
  a_ecs_req_held : assert property (ecs_map_req && !row_ecs_map_valid |=>
      row_ecs_map_valid || (ecs_map_req && $stable(ecs_map_bank) && $stable(ecs_map_row)))
  else $error("ECS mapping request dropped or changed before its answer");

  a_ecs_answered : assert property (ecs_map_req && row_init_done |->
      ##[0:ECS_WAIT_MAX] row_ecs_map_valid)
  else $error("ECS mapping request not answered in time");

  a_ecs_spare_ok : assert property (row_ecs_map_valid |-> spare_ok(row_ecs_map_prow))
  else $error("ECS mapped to a spare row that does not exist");

  // Soft entries fill from entry 0 without holes
  genvar bank;
  generate
    for (bank = 0; bank < UOD_NUM_BANKS; bank = bank + 1) begin : g_soft
      a_soft_packed : assert property (
          ((row_soft_valid_q[bank] + 4'd1) & row_soft_valid_q[bank]) == '0)
      else $error("soft entries of bank %0d not packed from entry 0", bank);
    end
  endgenerate

  // RAM port use
  c_ram_rd_wr : cover property (row_ram_rd_en && row_ram_wr_en);

endmodule

bind uod_row uod_row_sva u_row_sva (.*);
