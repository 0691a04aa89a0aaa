// ============================================================================
// uod_bist_sva.sv : self-test checker, bound into uod_bist
// ============================================================================

module uod_bist_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        cmd_bist_go,
    input logic        cmd_bist_refused,
    input logic        reg_bist_repair,
    input logic        reg_bist_checker,
    input logic        reg_bist_abort,
    input logic        reg_bist_clear,
    input logic        bist_active,
    input logic        bist_end,
    input logic        bist_bank_req,
    input logic [ 4:0] bist_bank_sel,
    input logic        ref_bist_gnt,
    input logic        bist_bank_rel,
    input logic        bist_end_req,
    input logic        ref_bist_idle,
    input logic        bist_lb_req,
    input logic [ 2:0] bist_lb_op,
    input logic [ 4:0] bist_lb_bank,
    input logic [17:0] bist_lb_prow,
    input logic        ref_lb_bist_gnt,
    input logic        bist_map_req,
    input logic [ 4:0] bist_map_bank,
    input logic [16:0] bist_map_row,
    input logic        row_bist_map_valid,
    input logic        bist_col_req,
    input logic [ 4:0] bist_col_bank,
    input logic [ 5:0] bist_col_col,
    input logic        bist_col_rd,
    input logic        bist_col_wr,
    input logic [ 1:0] bist_col_pat,
    input logic        bist_rpr_req,
    input logic        row_bist_rpr_done,
    input logic [ 7:0] bist_stat,
    input logic [15:0] bist_fail_cnt,
    input logic [23:0] bist_skip_cnt,
    input logic [ 4:0] bist_rpr_cnt,
    input logic [ 4:0] bist_unrpr_cnt,
    input logic [ 7:0] bist_spfail_cnt,
    input logic [ 2:0] bist_phase,
    input logic        bist_abort_q,
    input logic        bist_repair_q,
    input logic        bist_checker_q,
    input logic        bist_repair_start,
    input logic        walk_valid,
    input logic [ 4:0] walk_bank,
    input logic        walk_spare,
    input logic [16:0] walk_row,
    input logic [ 2:0] walk_index,
    input logic        walk_next,
    input logic        walk_skip,
    input logic        march_start,
    input logic        march_busy,
    input logic        march_rel,
    input logic        march_fail,
    input logic [17:0] march_prow,
    input logic [135:0] arr_rd_data,
    input logic [ 4:0] list_count,
    input logic        list_rpr_busy
);

  /* verilator lint_off UNUSEDPARAM */
  `include "uod_geom.vh"
  `include "uod_ops.vh"
  `include "uod_timing.vh"
  `include "uod_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam logic [2:0] PHASE_IDLE = 3'd0;
  localparam logic [2:0] PHASE_DRAIN = 3'd1;
  localparam logic [2:0] PHASE_MARCH = 3'd2;
  localparam logic [2:0] PHASE_REPAIR = 3'd3;
  localparam logic [2:0] PHASE_FINISH = 3'd4;
  localparam int ROW_OPS = 3 * UOD_NUM_COLS;
  localparam int WR_TO_PRE = 5;
  localparam int LIST_SIZE = 16;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ==========================================================================
  // Row bookkeeping
  // ==========================================================================

  bit         bank_owned;
  logic [4:0] owned_bank;
  bit         row_open;
  int         since_act;
  int         since_write;
  int         since_pre;
  int         row_ops;
  int         since_go;
  bit         repair_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_owned  <= 1'b0;
      owned_bank  <= '0;
      row_open    <= 1'b0;
      since_act   <= 0;
      since_write <= 0;
      since_pre   <= 0;
      row_ops     <= 0;
      since_go    <= 0;
      repair_wait <= 1'b0;
    end else begin
      since_act   <= since_act + 1;
      since_write <= since_write + 1;
      since_pre   <= since_pre + 1;
      since_go    <= cmd_bist_go ? 1 : since_go + 1;
      if (ref_bist_gnt) begin
        bank_owned <= 1'b1;
        owned_bank <= bist_bank_sel;
      end else if (bist_bank_rel) begin
        bank_owned <= 1'b0;
      end
      if (bist_lb_req && ref_lb_bist_gnt && bist_lb_op == UOD_AOP_ACT) begin
        row_open  <= 1'b1;
        since_act <= 1;
        row_ops   <= 0;
      end
      if (bist_lb_req && ref_lb_bist_gnt && bist_lb_op == UOD_AOP_PRE) begin
        row_open  <= 1'b0;
        since_pre <= 1;
      end
      if (bist_col_req) row_ops <= row_ops + 1;
      if (bist_col_req && bist_col_wr) since_write <= 1;
      if (bist_rpr_req) repair_wait <= 1'b1;
      else if (row_bist_rpr_done) repair_wait <= 1'b0;
    end
  end

  // ==========================================================================
  // Row result from a compare of the checker's own
  // ==========================================================================

  // Element 2 reads expect the background and element 3 its inverse
  logic [UOD_CW_W-1:0] model_expect;
  logic [UOD_CW_W-1:0] model_expect_q;
  bit                  model_read_q;
  bit                  model_fail;
  bit                  model_row_seen;

  always_comb begin
    for (int i = 0; i < UOD_CW_W; i++) begin
      model_expect[i] = (bist_checker_q & (march_prow[0] ^ bist_col_col[0] ^ i[0])) ^
          (row_ops >= 2 * UOD_NUM_COLS);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_read_q   <= 1'b0;
      model_expect_q <= '0;
      model_fail     <= 1'b0;
      model_row_seen <= 1'b0;
    end else begin
      model_read_q   <= bist_col_req && bist_col_rd;
      model_expect_q <= model_expect;
      if (march_start) begin
        model_fail     <= 1'b0;
        model_row_seen <= 1'b1;
      end else if (model_read_q && arr_rd_data !== model_expect_q) begin
        model_fail <= 1'b1;
      end
    end
  end

  a_row_result :
  assert property (march_rel |-> march_fail == model_fail)
  else $error("row result %0d, the checker's compare gives %0d", march_fail, model_fail);

  a_no_fail_before_rows :
  assert property (!model_row_seen |-> !march_fail)
  else $error("row failure flagged before any row was tested");

  // ==========================================================================
  // Handshakes
  // ==========================================================================

  a_bank_held :
  assert property (bist_bank_req && !ref_bist_gnt && !bist_abort_q |=> bist_bank_req &&
      $stable(bist_bank_sel))
  else $error("bank request dropped or changed before its grant");

  a_bank_withdrawn :
  assert property (bist_bank_req && !ref_bist_gnt && bist_abort_q |=> !bist_bank_req)
  else $error("bank request kept after an abort");

  a_bank_gnt_req :
  assert property (ref_bist_gnt |-> bist_bank_req && !bank_owned)
  else $error("bank grant without a request or while a bank is held");

  a_bank_rel_owned :
  assert property (bist_bank_rel |-> bank_owned && !row_open)
  else $error("bank released while not held or with its row open");

  a_lb_held :
  assert property (bist_lb_req && !ref_lb_bist_gnt |=> bist_lb_req && $stable(
      bist_lb_op
  ) && $stable(
      bist_lb_bank
  ) && $stable(
      bist_lb_prow
  ))
  else $error("lane B request dropped or changed before its grant");

  a_lb_op :
  assert property (bist_lb_req |-> bist_lb_op inside {UOD_AOP_ACT, UOD_AOP_PRE})
  else $error("self-test lane B operation is neither ACT nor PRE");

  a_map_held :
  assert property (bist_map_req && !row_bist_map_valid |=> bist_map_req && $stable(
      bist_map_bank
  ) && $stable(
      bist_map_row
  ))
  else $error("mapping request dropped or changed before its answer");

  a_repair_one :
  assert property (bist_rpr_req |-> !repair_wait && bist_phase == PHASE_REPAIR)
  else $error("repair request while one runs or outside the repairs");

  // ==========================================================================
  // Bank ownership and row timing
  // ==========================================================================

  a_lb_owned :
  assert property (bist_lb_req |-> bank_owned && bist_lb_bank == owned_bank)
  else $error("lane B request outside the granted bank");

  a_col_owned :
  assert property (bist_col_req |-> bank_owned && row_open && bist_col_bank == owned_bank)
  else $error("column operation without a granted bank and open row");

  a_act_closed :
  assert property (bist_lb_req && bist_lb_op == UOD_AOP_ACT |-> !row_open)
  else $error("ACT with the march's row still open");

  a_col_trcd :
  assert property (bist_col_req |-> since_act >= UOD_ARR_TRCD + 1)
  else $error("column operation before tRCD of its ACT");

  a_pre_timing :
  assert property (bist_lb_req && ref_lb_bist_gnt && bist_lb_op == UOD_AOP_PRE |->
      row_open && since_act >= UOD_ARR_TRAS && since_write >= WR_TO_PRE - 1 &&
      row_ops + 1 >= ROW_OPS)
  else $error("PRE before tRAS, before the last write lands or before the stream ends");

  a_rel_trp :
  assert property (march_rel |-> since_pre >= UOD_ARR_TRP)
  else $error("bank released before tRP of its PRE");

  a_drain :
  assert property ((bist_bank_req || bist_lb_req || bist_col_req || bist_map_req) |->
      bist_active && since_go > UOD_BIST_DRAIN)
  else $error("march request inside the drain or outside the period");

  // ==========================================================================
  // Codeword stream
  // ==========================================================================

  // One operation a cycle from the first to the 192nd, with no gap, in the
  // order of the three elements
  a_stream_gapless :
  assert property (bist_col_req && row_ops + 1 < ROW_OPS |=> bist_col_req)
  else $error("gap in the codeword stream");

  a_stream_end :
  assert property (bist_col_req && row_ops + 1 == ROW_OPS |=> !bist_col_req)
  else $error("codeword stream longer than three elements");

  a_stream_order :
  assert property (bist_col_req |-> bist_col_col == 6'(row_ops % UOD_NUM_COLS) &&
      bist_col_rd == (row_ops >= UOD_NUM_COLS) && bist_col_wr == (row_ops < 2 * UOD_NUM_COLS))
  else $error("operation %0d out of element order", row_ops);

  a_stream_pattern :
  assert property (bist_col_req && bist_col_wr |->
      bist_col_pat[UOD_BPAT_ALT] == bist_checker_q &&
      bist_col_pat[UOD_BPAT_PHASE] == ((bist_checker_q & (march_prow[0] ^ bist_col_col[0])) ^
      (row_ops >= UOD_NUM_COLS)))
  else $error("write pattern off the background rule");

  // ==========================================================================
  // Walker
  // ==========================================================================

  // The position grows strictly, so no row is visited twice in a test
  logic [25:0] walk_key;
  assign walk_key = {walk_bank, walk_spare, walk_spare ? {14'd0, walk_index} : walk_row};

  a_walk_grows :
  assert property (walk_valid && (walk_next || walk_skip) && !cmd_bist_go ##1 walk_valid |->
      walk_key > $past(
      walk_key
  ))
  else $error("walker did not move forward");

  a_walk_still :
  assert property (walk_valid && !walk_next && !walk_skip && !cmd_bist_go |=> $stable(walk_key))
  else $error("walker moved without a consumer");

  a_walk_one :
  assert property (!(walk_next && walk_skip))
  else $error("walker told to move and skip at once");

  a_march_start :
  assert property (march_start |-> !march_busy && !bist_abort_q && ref_bist_gnt)
  else $error("row started while one runs, after an abort or without a grant");

  // ==========================================================================
  // Counts, list and status
  // ==========================================================================

  a_counts_grow :
  assert property (!cmd_bist_go && !reg_bist_clear |=> bist_fail_cnt >= $past(
      bist_fail_cnt
  ) && bist_skip_cnt >= $past(
      bist_skip_cnt
  ) && bist_spfail_cnt >= $past(
      bist_spfail_cnt
  ) && bist_rpr_cnt >= $past(
      bist_rpr_cnt
  ) && bist_unrpr_cnt >= $past(
      bist_unrpr_cnt
  ))
  else $error("a self-test count went down or wrapped");

  a_list_bound :
  assert property (int'(list_count) <= LIST_SIZE &&
      int'(bist_rpr_cnt) + int'(bist_unrpr_cnt) <= int'(list_count))
  else $error("fail list or repair counts beyond 16");

  a_list_fail_count :
  assert property (int'(list_count) <= int'(bist_fail_cnt))
  else $error("more listed rows than failing rows");

  a_run_active :
  assert property (bist_stat[UOD_BIST_STAT_RUN] |-> bist_active)
  else $error("running without the period");

  a_active_run :
  assert property (bist_active && !bist_stat[UOD_BIST_STAT_RUN] |-> $past(bist_end))
  else $error("period without running, other than the cycle after the end");

  a_repairing_run :
  assert property (bist_stat[UOD_BIST_STAT_RPR] |-> bist_stat[UOD_BIST_STAT_RUN])
  else $error("repairing without running");

  a_done_run :
  assert property (!(bist_stat[UOD_BIST_STAT_DONE] && bist_stat[UOD_BIST_STAT_RUN]))
  else $error("done while running");

  a_stat_reserved :
  assert property (!bist_stat[7])
  else $error("reserved status bit set");

  a_go_idle :
  assert property (cmd_bist_go |-> bist_phase == PHASE_IDLE && !bist_active && !bank_owned &&
      !bist_end_req && !march_busy)
  else $error("go while a period runs");

  a_go_status :
  assert property (cmd_bist_go |=> bist_active &&
      bist_stat == {3'b000, $past(reg_bist_abort), 4'b0001})
  else $error("go not visible in the next cycle");

  // BIST_CTL as it stood in the cycle before the go, when the start was
  // decided
  a_go_ctl :
  assert property (cmd_bist_go |=> bist_repair_q == $past(reg_bist_repair, 2) &&
      bist_checker_q == $past(reg_bist_checker, 2))
  else $error("test control not taken from the cycle of the start decision");

  a_refused_status :
  assert property (cmd_bist_refused |=> bist_stat[UOD_BIST_STAT_REFUSE])
  else $error("refusal not visible in the next cycle");

  a_end_idle :
  assert property (bist_end |-> $past(
      bist_end_req && ref_bist_idle
  ) && !bank_owned && !march_busy && !bist_lb_req && !bist_col_req && !bist_map_req &&
      !bist_bank_req)
  else $error("end without idle, or with march work left");

  a_end_status :
  assert property (bist_end |=> bist_stat[UOD_BIST_STAT_DONE] && !bist_stat[UOD_BIST_STAT_RUN] &&
      !bist_stat[UOD_BIST_STAT_RPR] && bist_active && bist_end_req ##1 !bist_active && !bist_end_req)
  else $error("end not visible in the next cycle, or the period not over the cycle after");

  a_end_req_quiet :
  assert property (bist_end_req |-> !bist_bank_req && !bank_owned && !bist_rpr_req && !repair_wait)
  else $error("end requested with march or repair work left");

  a_abort_no_repair :
  assert property (bist_abort_q && bist_phase == PHASE_MARCH |-> !bist_rpr_req)
  else $error("repair after an abort in the march");

  a_abort_taken :
  assert property (reg_bist_abort && (cmd_bist_go || bist_phase == PHASE_DRAIN ||
      bist_phase == PHASE_MARCH) |=> bist_abort_q && bist_stat[UOD_BIST_STAT_ABORT])
  else $error("abort between the go and the end of the march not taken");

  // The last row's result must be in the list and the good spares before
  // the first repair reads them
  a_repair_after_rows :
  assert property (bist_repair_start |-> !march_rel && !march_busy && !bank_owned)
  else $error("repairs started while a row result is still being written");

  a_phase_legal :
  assert property (bist_phase inside {PHASE_IDLE, PHASE_DRAIN, PHASE_MARCH, PHASE_REPAIR,
                                      PHASE_FINISH})
  else $error("self-test phase out of range");

  // ==========================================================================
  // Cover points
  // ==========================================================================

  c_row_done :
  cover property (march_rel);
  c_skip :
  cover property (walk_skip);
  c_spare_row :
  cover property (march_start && walk_spare);
  c_abort_go :
  cover property (cmd_bist_go && reg_bist_abort);
  c_abort_march :
  cover property (reg_bist_abort && bist_phase == PHASE_MARCH && march_busy);
  c_abort_repair :
  cover property (reg_bist_abort && bist_phase == PHASE_REPAIR && list_rpr_busy);
  c_list_full :
  cover property (int'(list_count) == LIST_SIZE);
  c_release_untested :
  cover property (bist_bank_rel && !march_rel);
  c_request_withdrawn :
  cover property (bist_bank_req && !ref_bist_gnt && bist_abort_q ##1 !bist_bank_req);
  c_end :
  cover property (bist_end);

endmodule

bind uod_bist uod_bist_sva u_bist_sva (.*);
