// ============================================================================
// uod_row_sva.sv : lane A, lookup and table checker, bound into uod_row
// ============================================================================

module uod_row_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        cmd_row_valid_p2,
    input logic [ 2:0] cmd_row_op_p2,
    input logic [ 4:0] cmd_row_bank_p2,
    input logic        cmd_nrr_valid_p2,
    input logic        arr_a_valid,
    input logic [ 2:0] arr_a_op,
    input logic [ 4:0] arr_a_bank,
    input logic [17:0] arr_a_prow,
    input logic        row_nrr_valid_p4,
    input logic [ 4:0] row_nrr_bank_p4,
    input logic [17:0] row_nrr_prow_p4,
    input logic        row_look_nrr_p3,
    input logic [ 3:0] row_soft_hit_p3,
    input logic [ 7:0] row_hard_hit_p3,
    input logic        row_init_done,
    input logic        ecs_map_req,
    input logic [ 4:0] ecs_map_bank,
    input logic [16:0] ecs_map_row,
    input logic        row_ecs_map_valid,
    input logic [17:0] row_ecs_map_prow,
    input logic        bist_map_req,
    input logic [ 4:0] bist_map_bank,
    input logic [16:0] bist_map_row,
    input logic        row_bist_map_valid,
    input logic [17:0] row_bist_map_prow,
    input logic        row_bist_map_served,
    input logic        row_rpr_busy,
    input logic        row_ram_rd_en,
    input logic        row_ram_wr_en,
    input logic        row_rtab_reloading,
    input logic        row_rtab_wb_pend,
    input logic        row_rtab_untrust_valid,
    input logic [31:0] row_rtab_refuse,
    input logic        row_ecs_map_served,
    input logic        row_look_host_p3,
    input logic        row_look_ecs_read_p3,
    input logic        row_look_bist_read_p3,
    input logic        row_host_look_p2,
    input logic        row_ecs_gnt_p2,
    input logic        row_bist_gnt_p2,
    input logic        rpr_rd_req,
    input logic        rpr_rd_gnt_p2,
    input logic        tab_scrub_rd,
    input logic [ 4:0] row_ram_rd_addr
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

  // NRR rows take the lookup path of an ACT and never reach lane A
  a_nrr_follows_cmd : assert property (cmd_nrr_valid_p2 |-> ##LANE_DELAY row_nrr_valid_p4 &&
      row_nrr_bank_p4 == $past(cmd_row_bank_p2, LANE_DELAY) && !arr_a_valid)
  else $error("NRR row missing two cycles after its lookup, or lane A busy for it");

  a_nrr_has_cmd : assert property (row_nrr_valid_p4 |-> $past(cmd_nrr_valid_p2, LANE_DELAY))
  else $error("NRR row without a lookup two cycles before");

  a_nrr_alone : assert property (cmd_nrr_valid_p2 |-> !cmd_row_valid_p2 && row_init_done)
  else $error("NRR lookup together with a lane A command or before the fuse load ended");

  a_nrr_spare_ok : assert property (row_nrr_valid_p4 |-> spare_ok(row_nrr_prow_p4))
  else $error("NRR mapped to a spare row that does not exist");

  c_nrr_soft : cover property (row_look_nrr_p3 && row_soft_hit_p3 != '0);
  c_nrr_hard : cover property (row_look_nrr_p3 && row_soft_hit_p3 == '0 && row_hard_hit_p3 != '0);
  c_nrr_normal : cover property (row_look_nrr_p3 && row_soft_hit_p3 == '0 &&
      row_hard_hit_p3 == '0);

  a_ram_write_legal : assert property (row_ram_wr_en |->
      !row_init_done || row_rtab_reloading || row_rpr_busy || row_rtab_wb_pend)
  else $error("hard table written outside a load, a repair and a write-back");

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

  // Self-test mapping handshake, with the timing of ECS
  a_bist_answer_has_req : assert property (row_bist_map_valid |-> $past(bist_map_req, 2))
  else $error("self-test mapping answer without a request");

  a_bist_req_held : assert property (bist_map_req && !row_bist_map_valid |=>
      row_bist_map_valid || (bist_map_req && $stable(bist_map_bank) && $stable(bist_map_row)))
  else $error("self-test mapping request dropped or changed before its answer");

  a_bist_answered : assert property (bist_map_req && row_init_done |->
      ##[0:ECS_WAIT_MAX] row_bist_map_valid)
  else $error("self-test mapping request not answered in time");

  a_bist_spare_ok : assert property (row_bist_map_valid |-> spare_ok(row_bist_map_prow))
  else $error("self-test lookup mapped to a spare row that does not exist");

  a_bist_served_read : assert property (row_bist_map_served |->
      row_bist_map_valid && $past(row_look_bist_read_p3))
  else $error("self-test answer served without a table read");

  // A bank refused in the cycle of the answer was lost by then or by its read.
  a_bist_served_bank : assert property (row_bist_map_served |->
      !row_rtab_refuse[$past(bist_map_bank, 2)])
  else $error("self-test answer served for a refused bank");

  // The two map users share one slot of the read port.
  a_map_share : assert property (!(ecs_map_req && bist_map_req))
  else $error("ECS and self-test mapping requests at once");

  a_map_one_gnt : assert property (!(row_ecs_gnt_p2 && row_bist_gnt_p2))
  else $error("ECS and self-test lookups granted in one cycle");

  c_bist_not_served : cover property (row_bist_map_valid && !row_bist_map_served);
  c_bist_spare : cover property (row_bist_map_served && row_bist_map_prow[UOD_PROW_SPARE]);

  // RAM port use
  c_ram_rd_wr : cover property (row_ram_rd_en && row_ram_wr_en);

  // ==========================================================================
  // Protected table
  // ==========================================================================

  // The read port goes to host lookups, then the map users, then the repair,
  // then scrub
  a_host_reads : assert property (row_host_look_p2 |->
      row_ram_rd_en && row_ram_rd_addr == cmd_row_bank_p2)
  else $error("host lookup without its table read");

  a_scrub_lowest : assert property (tab_scrub_rd |->
      !row_host_look_p2 && !row_ecs_gnt_p2 && !row_bist_gnt_p2 && !rpr_rd_gnt_p2 && !rpr_rd_req)
  else $error("table scrub read displaced a higher-priority read");

  a_untrust_host : assert property (row_rtab_untrust_valid |-> $past(row_look_host_p3))
  else $error("untrusted pulse without a host ACT lookup");

  a_served_read : assert property (row_ecs_map_served |->
      row_ecs_map_valid && $past(row_look_ecs_read_p3))
  else $error("ECS answer served without a table read");

  c_ecs_not_served : cover property (row_ecs_map_valid && !row_ecs_map_served);
  c_untrust : cover property (row_rtab_untrust_valid);

endmodule

bind uod_row uod_row_sva u_row_sva (.*);

// ============================================================================
// Table check, scrub and write-back checker, bound into uod_row_tab
// ============================================================================

module uod_row_tab_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         tab_init_done,
    input logic         tab_load_end,
    input logic         tab_rd_en,
    input logic [  4:0] tab_rd_addr,
    input logic         tab_scrub_rd,
    input logic         tab_rd_valid_dec,
    input logic [  4:0] tab_rd_bank_dec,
    input logic         tab_rd_ue,
    input logic [  7:0] tab_dec_corr,
    input logic         tab_wb_go,
    input logic [  4:0] tab_slot_bank_q,
    input logic         tab_reload_go,
    input logic         tab_reloading_q,
    input logic         reg_rtab_clear,
    input logic         row_ram_wr_en,
    input logic [  4:0] row_ram_wr_addr,
    input logic [ 31:0] row_rtab_refuse,
    input logic [ 31:0] row_rtab_lost,
    input logic [  7:0] row_rtab_ce_cnt,
    input logic         row_rtab_ce_seen,
    input logic         row_rtab_first_valid,
    input logic         row_rtab_wb_pend
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // A word may be written back only after a read of it with a corrected entry
  // and no uncorrectable one, and no write of the word since that read began.
  logic [31:0] clean_read;
  logic        wrote_in_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clean_read    <= '0;
      wrote_in_read <= 1'b0;
    end else begin
      wrote_in_read <= tab_rd_en && row_ram_wr_en && row_ram_wr_addr == tab_rd_addr;
      for (int bank = 0; bank < 32; bank++) begin
        if (row_ram_wr_en && row_ram_wr_addr == 5'(bank)) begin
          clean_read[bank] <= 1'b0;
        end else if (tab_rd_valid_dec && tab_init_done && tab_rd_bank_dec == 5'(bank) &&
                     !tab_rd_ue && tab_dec_corr != '0 && !wrote_in_read) begin
          clean_read[bank] <= 1'b1;
        end
      end
    end
  end

  a_wb_clean : assert property (tab_wb_go |-> clean_read[tab_slot_bank_q])
  else $error("write-back of word %0d without a clean corrected read since its last write",
              tab_slot_bank_q);

  a_wb_reload : assert property (tab_reload_go |=> !row_rtab_wb_pend)
  else $error("write-back slot kept across a reload start");

  // Nothing before the load after reset ends
  a_quiet_before_init : assert property (!tab_init_done |->
      row_rtab_lost == '0 && row_rtab_ce_cnt == '0 && !row_rtab_ce_seen &&
      !row_rtab_first_valid && !row_rtab_wb_pend && !tab_scrub_rd && !tab_rd_en)
  else $error("table read, count, mark or write-back before the load after reset ended");

  a_lost_clear : assert property (tab_load_end |=> row_rtab_lost == '0 && !row_rtab_first_valid)
  else $error("lost vector not cleared at the end of a load");

  a_refuse_lost : assert property ((row_rtab_lost & ~row_rtab_refuse) == '0)
  else $error("lost bank not refused");

  a_refuse_reload : assert property (tab_reloading_q |-> row_rtab_refuse == '1)
  else $error("bank not refused during a reload");

  a_first_has_lost : assert property (row_rtab_first_valid |-> row_rtab_lost != '0)
  else $error("first lost bank valid with no bank lost");

  a_count_holds : assert property (row_rtab_ce_cnt == 8'hff && !reg_rtab_clear |=>
      row_rtab_ce_cnt == 8'hff)
  else $error("corrected count left saturation without a clear");

  c_wb : cover property (tab_wb_go);
  c_count_saturated : cover property (row_rtab_ce_cnt == 8'hff);

endmodule

bind uod_row_tab uod_row_tab_sva u_row_tab_sva (.*);
