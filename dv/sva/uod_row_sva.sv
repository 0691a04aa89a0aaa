// ============================================================================
// uod_row_sva.sv : lane A, fuse and repair checker, bound into uod_row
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
    input logic        row_rtab_reloading,
    input logic        row_rtab_wb_pend,
    input logic        row_rtab_untrust_valid,
    input logic        row_ecs_map_served,
    input logic        row_look_host_p3,
    input logic        row_look_ecs_read_p3,
    input logic        row_host_look_p2,
    input logic        row_ecs_gnt_p2,
    input logic        rpr_rd_gnt_p2,
    input logic        tab_scrub_rd,
    input logic [ 2:0] rpr_state_q,
    input logic [ 4:0] row_ram_rd_addr,
    input logic        tab_reload_go,
    input logic [ 4:0] row_load_bit_q,
    input logic [ 2:0] row_load_entry_q,
    input logic [ 4:0] row_load_bank_q,
    input logic        row_load_last,
    input logic [ 3:0] row_soft_valid_q [32],
    input logic        row_log_ret_valid,
    input logic [ 4:0] row_log_ret_bank,
    input logic [16:0] row_log_ret_row,
    input logic [ 4:0] row_log_ret_tag,
    input logic        row_log_rel_valid,
    input logic [ 4:0] row_log_rel_bank,
    input logic [ 3:0] row_log_rel_mask,
    input logic [67:0] row_log_rel_rows,
    input logic [16:0] row_soft_row_q  [128],
    input logic        rpr_clr_r1,
    input logic [ 4:0] rpr_bank_r1,
    input logic [16:0] rpr_soft_row_r1,
    input logic        rpr_soft_take,
    input logic        ret_hard_take,
    input logic        ret_rel_new
);

  /* verilator lint_off UNUSEDPARAM */
  `include "uod_geom.vh"
  `include "uod_ops.vh"
  `include "uod_pipe.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int LANE_DELAY = UOD_ROWA_OFS - 2;
  localparam int ECS_WAIT_MAX = 64;
  localparam int TAG_W = UOD_LOG_TAG_W;
  localparam logic [TAG_W-1:0] TAG_SOFT_FIRST = {1'b1, 4'(UOD_NUM_HARD)};
  localparam logic [TAG_W-1:0] TAG_SOFT_LAST = {1'b1, 4'(UOD_NUM_SPARES - 1)};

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

  // Fuse load
  a_load_drop : assert property ($fell(fuse_load_req) |-> $past(row_load_last))
  else $error("fuse load request dropped before the last bit");

  a_load_once : assert property (!fuse_load_req && row_init_done && !row_rtab_reloading |=>
      !fuse_load_req)
  else $error("fuse load request raised again outside a reload");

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

  // Soft entries fill from entry 0 without holes
  genvar bank;
  generate
    for (bank = 0; bank < UOD_NUM_BANKS; bank = bank + 1) begin : g_soft
      a_soft_packed : assert property (
          ((row_soft_valid_q[bank] + 4'd1) & row_soft_valid_q[bank]) == '0)
      else $error("soft entries of bank %0d not packed from entry 0", bank);
    end
  endgenerate

  // ==========================================================================
  // Retire records
  // ==========================================================================

  function automatic logic soft_tag(logic [TAG_W-1:0] tag);
    return tag >= TAG_SOFT_FIRST && tag <= TAG_SOFT_LAST;
  endfunction

  // Soft and hard retires
  logic [UOD_NUM_SOFT-1:0] soft_before;
  logic                    first_prev;

  assign soft_before = rpr_clr_r1 ? '0 : row_soft_valid_q[rpr_bank_r1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_prev <= 1'b0;
    end else begin
      first_prev <= rpr_soft_take || ret_hard_take;
    end
  end

  a_ret_idle : assert property (!row_log_ret_valid |->
      row_log_ret_bank == '0 && row_log_ret_row == '0 && row_log_ret_tag == '0)
  else $error("retire fields not zero while idle");

  a_ret_tag_legal : assert property (row_log_ret_valid |->
      row_log_ret_tag[TAG_W-1] && row_log_ret_tag[UOD_SPARE_W-1:0] < UOD_NUM_SPARES)
  else $error("retire record with an illegal tag");

  a_ret_has_repair : assert property (row_log_ret_valid |-> first_prev)
  else $error("retire record without a soft or hard repair in the previous cycle");

  // A soft repair takes the lowest free entry, so its tag follows the count of
  // entries left after any clear of the same cycle.
  a_ret_soft : assert property (rpr_soft_take |=> row_log_ret_valid &&
      row_log_ret_bank == $past(rpr_bank_r1) && row_log_ret_row == $past(rpr_soft_row_r1) &&
      row_log_ret_tag == TAG_SOFT_FIRST + TAG_W'($past($countones(soft_before))))
  else $error("soft repair without its retire record in the next cycle");

  // The hard record goes out two cycles after the acknowledge, with the
  // programmed entry unless a soft entry of the row wins over it.
  a_ret_hard : assert property (fuse_prog_ack |-> ##2 row_log_ret_valid &&
      row_log_ret_bank == $past(fuse_prog_bank, 2) && row_log_ret_row == $past(fuse_prog_row, 2) &&
      (row_log_ret_tag == {2'b10, $past(fuse_prog_entry, 2)} || soft_tag(row_log_ret_tag)))
  else $error("hard repair without its retire record two cycles after the acknowledge");

  a_ret_first_exclusive : assert property (!(rpr_soft_take && ret_hard_take))
  else $error("soft repair taken in the commit cycle of a hard repair");

  // Release model
  logic                              rel_due;
  logic [            UOD_BANK_W-1:0] rel_bank_exp;
  logic [          UOD_NUM_SOFT-1:0] rel_mask_exp;
  logic [UOD_NUM_SOFT*UOD_ROW_W-1:0] rel_rows_exp;
  logic [UOD_NUM_SOFT*UOD_ROW_W-1:0] rel_rows_now;

  assign rel_due = rpr_clr_r1 && row_soft_valid_q[rpr_bank_r1] != '0;

  always_comb begin
    for (int slot = 0; slot < UOD_NUM_SOFT; slot++) begin
      rel_rows_now[slot*UOD_ROW_W+:UOD_ROW_W] = row_soft_valid_q[rpr_bank_r1][slot] ?
          row_soft_row_q[rpr_bank_r1*UOD_NUM_SOFT+slot] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (rel_due) begin
      rel_bank_exp <= rpr_bank_r1;
      rel_mask_exp <= row_soft_valid_q[rpr_bank_r1];
      rel_rows_exp <= rel_rows_now;
    end
  end

  a_rel_new : assert property (ret_rel_new == rel_due)
  else $error("release start disagrees with the clear and the soft table");

  a_rel_pulse : assert property (rel_due |=> row_log_rel_valid)
  else $error("release with a valid soft entry not sent in the next cycle");

  a_rel_has_clear : assert property (row_log_rel_valid |-> $past(rel_due))
  else $error("release record without a clear of a bank with soft entries");

  a_rel_fields : assert property (row_log_rel_valid |-> row_log_rel_bank == rel_bank_exp &&
      row_log_rel_mask == rel_mask_exp && row_log_rel_rows == rel_rows_exp)
  else $error("release record differs from the soft table before the clear");

  a_rel_idle : assert property (!row_log_rel_valid |->
      row_log_rel_bank == '0 && row_log_rel_mask == '0 && row_log_rel_rows == '0)
  else $error("release fields not zero while idle");

  genvar pair;
  generate
    for (pair = 0; pair < UOD_NUM_SOFT; pair = pair + 1) begin : g_pair
      a_rel_pair_unused : assert property (!row_log_rel_mask[pair] |->
          row_log_rel_rows[pair*UOD_ROW_W+:UOD_ROW_W] == '0)
      else $error("release pair %0d outside the mask not zero", pair);
    end
  endgenerate

  c_ret_soft : cover property (row_log_ret_valid && $past(rpr_soft_take));
  c_ret_hard : cover property (row_log_ret_valid && $past(ret_hard_take));
  c_ret_hard_soft_wins : cover property (row_log_ret_valid && $past(ret_hard_take) &&
      soft_tag(row_log_ret_tag));
  c_rel : cover property (row_log_rel_valid);
  c_rel_rows : cover property (row_log_rel_valid && $countones(row_log_rel_mask) > 1);
  c_rel_back_to_back : cover property (row_log_rel_valid && $past(row_log_rel_valid));
  c_rel_with_soft : cover property (row_log_rel_valid && row_log_ret_valid);

  // RAM port use
  c_ram_rd_wr : cover property (row_ram_rd_en && row_ram_wr_en);

  // ==========================================================================
  // Protected table
  // ==========================================================================

  localparam logic [2:0] RPR_READ = 3'd1;

  // The read port goes to host lookups, then ECS, then the repair, then scrub
  a_host_reads : assert property (row_host_look_p2 |->
      row_ram_rd_en && row_ram_rd_addr == cmd_row_bank_p2)
  else $error("host lookup without its table read");

  a_scrub_lowest : assert property (tab_scrub_rd |->
      !row_host_look_p2 && !row_ecs_gnt_p2 && !rpr_rd_gnt_p2 && rpr_state_q != RPR_READ)
  else $error("table scrub read displaced a higher-priority read");

  a_reload_from_zero : assert property (tab_reload_go |->
      row_load_bit_q == '0 && row_load_entry_q == '0 && row_load_bank_q == '0)
  else $error("reload started away from bit 0 of the image");

  a_reload_fuse_req : assert property ($rose(row_rtab_reloading) |=> fuse_load_req)
  else $error("fuse load request not raised in the cycle after a reload starts");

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
