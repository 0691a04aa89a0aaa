// ============================================================================
// uod_row_rpr_sva.sv : fuse, repair and retire checker
// ============================================================================

module uod_row_rpr_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        row_init_done,
    input logic        fuse_load_req,
    input logic        fuse_prog_req,
    input logic [ 4:0] fuse_prog_bank,
    input logic [ 2:0] fuse_prog_entry,
    input logic [16:0] fuse_prog_row,
    input logic        fuse_prog_ack,
    input logic        row_rpr_busy,
    input logic        row_rpr_take,
    input logic        row_rtab_reloading,
    input logic [31:0] row_rtab_refuse,
    input logic        tab_reload_go,
    input logic        tab_rd_ue,
    input logic [ 4:0] row_load_bit_q,
    input logic [ 2:0] row_load_entry_q,
    input logic [ 4:0] row_load_bank_q,
    input logic        row_load_last,
    input logic [ 3:0] row_soft_valid_q [32],
    input logic [ 7:0] row_hard_valid_q [32],
    input logic [16:0] row_soft_row_q  [128],
    input logic        row_log_ret_valid,
    input logic [ 4:0] row_log_ret_bank,
    input logic [16:0] row_log_ret_row,
    input logic [ 4:0] row_log_ret_tag,
    input logic        row_log_rel_valid,
    input logic [ 4:0] row_log_rel_bank,
    input logic [ 3:0] row_log_rel_mask,
    input logic [67:0] row_log_rel_rows,
    input logic        rpr_soft_req_r1,
    input logic        rpr_hard_req_r1,
    input logic        rpr_clr_r1,
    input logic        rpr_bist_r1,
    input logic        rpr_clr_take,
    input logic [ 4:0] rpr_bank_r1,
    input logic [16:0] rpr_soft_row_r1,
    input logic        rpr_soft_take,
    input logic        rpr_hard_take,
    input logic        ret_hard_take,
    input logic        ret_rel_new,
    input logic [ 2:0] rpr_state_q,
    input logic        rpr_bist_q,
    input logic [ 4:0] rpr_bank_q,
    input logic [ 2:0] rpr_entry_q,
    input logic [16:0] rpr_row_q,
    input logic [ 7:0] rpr_good_q,
    input logic [ 7:0] bist_pick,
    input logic        bist_found,
    input logic [ 7:0] bist_word_valid,
    input logic [ 7:0] bist_word_hit,
    input logic        bist_active,
    input logic        bist_rpr_req,
    input logic [ 4:0] bist_rpr_bank,
    input logic [16:0] bist_rpr_row,
    input logic        row_bist_rpr_done,
    input logic [ 1:0] row_bist_rpr_result,
    input logic [ 2:0] row_bist_rpr_entry
);

  /* verilator lint_off UNUSEDPARAM */
  `include "uod_geom.vh"
  `include "uod_ops.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int TAG_W = UOD_LOG_TAG_W;
  localparam logic [TAG_W-1:0] TAG_SOFT_FIRST = {1'b1, 4'(UOD_NUM_HARD)};
  localparam logic [TAG_W-1:0] TAG_SOFT_LAST = {1'b1, 4'(UOD_NUM_SPARES - 1)};
  localparam logic [2:0] RPR_IDLE = 3'd0;
  localparam logic [2:0] RPR_WAIT = 3'd2;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ==========================================================================
  // Fuse load and program
  // ==========================================================================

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

  a_reload_from_zero : assert property (tab_reload_go |->
      row_load_bit_q == '0 && row_load_entry_q == '0 && row_load_bank_q == '0)
  else $error("reload started away from bit 0 of the image");

  a_reload_fuse_req : assert property ($rose(row_rtab_reloading) |=> fuse_load_req)
  else $error("fuse load request not raised in the cycle after a reload starts");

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
  // Register requests during the self-test
  // ==========================================================================

  a_take : assert property (row_rpr_take == (rpr_soft_take || rpr_hard_take || rpr_clr_take))
  else $error("repair take disagrees with the soft, hard and release takes");

  a_bist_refuse : assert property (rpr_bist_r1 |-> !rpr_soft_take && !rpr_hard_take &&
      !rpr_clr_take)
  else $error("register repair taken while the self-test holds the tables");

  a_bist_reload : assert property (bist_active |-> !tab_reload_go)
  else $error("reload started during the self-test period");

  c_bist_refuse : cover property (rpr_bist_r1 && (rpr_soft_req_r1 || rpr_hard_req_r1 || rpr_clr_r1));

  // ==========================================================================
  // Self-test repairs
  // ==========================================================================

  logic       bist_open;
  logic       bist_programmed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bist_open       <= 1'b0;
      bist_programmed <= 1'b0;
    end else begin
      if (bist_rpr_req) begin
        bist_open       <= 1'b1;
        bist_programmed <= 1'b0;
      end else if (row_bist_rpr_done) begin
        bist_open <= 1'b0;
      end
      if (bist_open && fuse_prog_ack) bist_programmed <= 1'b1;
    end
  end

  a_bist_req_idle : assert property (bist_rpr_req |->
      bist_active && !bist_open && !row_rpr_busy && !rpr_hard_take)
  else $error("self-test repair request while the sequencer is busy or outside the period");

  a_bist_done_has_req : assert property (row_bist_rpr_done |-> bist_open)
  else $error("self-test repair answer without a request");

  a_bist_done_idle : assert property (row_bist_rpr_done |-> !row_rpr_busy)
  else $error("self-test repair answered while the sequencer is still busy");

  // Only a completed repair has programmed the fuse.
  a_bist_done_prog : assert property (row_bist_rpr_done |->
      (row_bist_rpr_result == UOD_BRPR_DONE) == bist_programmed)
  else $error("self-test repair result %0d disagrees with the fuse program", row_bist_rpr_result);

  a_bist_done_entry : assert property (row_bist_rpr_done && row_bist_rpr_result == UOD_BRPR_DONE |->
      row_hard_valid_q[$past(rpr_bank_q)][row_bist_rpr_entry])
  else $error("self-test repair done with its entry not valid");

  a_bist_entry_zero : assert property (row_bist_rpr_done && row_bist_rpr_result != UOD_BRPR_DONE |->
      row_bist_rpr_entry == '0)
  else $error("self-test repair entry not zero without a repair");

  // The choice, stated entry by entry: free, passed, above every entry that
  // maps the row, and no lower entry with the same properties
  function automatic logic pick_ok(logic [7:0] valid, logic [7:0] hit, logic [7:0] good,
                                   logic [7:0] pick, logic found);
    int chosen = -1;
    int high = -1;
    for (int entry = 0; entry < UOD_NUM_HARD; entry++) if (hit[entry]) high = entry;
    for (int entry = UOD_NUM_HARD - 1; entry > high; entry--) begin
      if (!valid[entry] && good[entry]) chosen = entry;
    end
    if (chosen < 0) return !found && pick == '0;
    return found && pick == 8'(1 << chosen);
  endfunction

  a_bist_pick : assert property (rpr_state_q == RPR_WAIT && rpr_bist_q |->
      pick_ok(bist_word_valid, bist_word_hit, rpr_good_q, bist_pick, bist_found))
  else $error("self-test repair choice %b breaks the entry rule", bist_pick);

  a_bist_prog_entry : assert property (fuse_prog_req && rpr_bist_q |->
      !row_hard_valid_q[fuse_prog_bank][fuse_prog_entry] && rpr_good_q[fuse_prog_entry])
  else $error("self-test repair programs a used or failing spare");

  a_bist_lost_read : assert property (rpr_state_q == RPR_WAIT && rpr_bist_q && tab_rd_ue |=>
      row_bist_rpr_done && row_bist_rpr_result == UOD_BRPR_LOST && !fuse_prog_req)
  else $error("self-test repair went on after an uncorrectable word read");

  c_bist_done : cover property (row_bist_rpr_done && row_bist_rpr_result == UOD_BRPR_DONE);
  c_bist_none : cover property (row_bist_rpr_done && row_bist_rpr_result == UOD_BRPR_NONE);
  c_bist_lost : cover property (row_bist_rpr_done && row_bist_rpr_result == UOD_BRPR_LOST);
  c_bist_soft : cover property (row_bist_rpr_done && row_bist_rpr_result == UOD_BRPR_SOFT);
  c_bist_above : cover property (rpr_state_q == RPR_WAIT && rpr_bist_q && bist_found &&
      bist_word_hit != '0);

  // ==========================================================================
  // Retire records
  // ==========================================================================
  // ==========================================================================
  // Retire records
  // ==========================================================================

  function automatic logic soft_tag(logic [TAG_W-1:0] tag);
    return tag >= TAG_SOFT_FIRST && tag <= TAG_SOFT_LAST;
  endfunction

  // Soft and hard retires
  logic [UOD_NUM_SOFT-1:0] soft_before;
  logic                    first_prev;

  assign soft_before = rpr_clr_take ? '0 : row_soft_valid_q[rpr_bank_r1];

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

  assign rel_due = rpr_clr_take && row_soft_valid_q[rpr_bank_r1] != '0;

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

endmodule

bind uod_row_rpr uod_row_rpr_sva u_row_rpr_sva (.*);
