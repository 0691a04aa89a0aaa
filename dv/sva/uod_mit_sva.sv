// ============================================================================
// uod_mit_sva.sv : mitigation checkers, bound into uod_mit and its banks
// ============================================================================

module uod_mit_sva (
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
    input logic        act_a_upd_valid,
    input logic [ 4:0] act_a_upd_bank,
    input logic [17:0] act_a_upd_prow,
    input logic [10:0] act_a_upd_cnt,
    input logic        act_b_upd_valid,
    input logic [ 4:0] act_b_upd_bank,
    input logic [17:0] act_b_upd_prow,
    input logic [10:0] act_b_upd_cnt,
    input logic        act_b_upd_reset,
    input logic        ref_mit_go,
    input logic [ 4:0] ref_mit_go_bank,
    input logic [ 2:0] ref_mit_go_kind,
    input logic [31:0] ref_nrr_close,
    input logic [31:0] mit_step_busy,
    input logic        mit_lb_req,
    input logic [ 2:0] mit_lb_op,
    input logic [ 4:0] mit_lb_bank,
    input logic [17:0] mit_lb_prow,
    input logic        mit_lb_reset,
    input logic        ref_lb_mit_gnt,
    input logic        reg_mit_ovf_clr,
    input logic        reg_mit_cnt_clr,
    input logic        reg_mit_nrr_clr,
    input logic        row_nrr_valid_p4,
    input logic        row_nrr_lost_p4,
    input logic [ 4:0] row_nrr_bank_p4,
    input logic [10:0] temp_hot_thr,
    input logic [10:0] temp_hot_thr_next,
    input logic        alert,
    input logic [31:0] mit_pending,
    input logic [31:0] mit_hot_any,
    input logic        mit_bo_viol_valid,
    input logic        mit_ovf_flag,
    input logic [15:0] mit_ovf_cnt,
    input logic [31:0] mit_held,
    input logic [31:0] mit_nrr_drop,
    input logic [31:0] mit_drop_all,
    input logic        mit_nrr_drop_flag,
    input logic [ 4:0] mit_nrr_drop_bank,
    input logic [ 4:0] mit_round_robin_next,
    input logic [31:0] mit_round_robin_mask,
    input logic [31:0] mit_lane_b_onehot
);

  /* verilator lint_off UNUSEDPARAM */
  `include "uod_geom.vh"
  `include "uod_ops.vh"
  `include "uod_pipe.vh"
  /* verilator lint_on UNUSEDPARAM */

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire look_a = arr_a_valid && arr_a_op == UOD_AOP_ACT;
  wire look_b = arr_b_valid && arr_b_op == UOD_AOP_ACT;

  // Lane B request handshake
  a_lb_hold :
  assert property (mit_lb_req && !ref_lb_mit_gnt |=> mit_lb_req && $stable(
      mit_lb_op
  ) && $stable(
      mit_lb_bank
  ) && $stable(
      mit_lb_prow
  ) && $stable(
      mit_lb_reset
  ))
  else $error("lane B request changed before its grant");

  // Round-robin mask and loaded bank kept beside their indices
  a_rr_mask :
  assert property (mit_round_robin_mask == ~((32'd1 << mit_round_robin_next) - 32'd1))
  else $error("round-robin mask differs from its start bank");

  a_lb_onehot :
  assert property (mit_lb_req |-> mit_lane_b_onehot == 32'd1 << mit_lb_bank)
  else $error("one-hot of the loaded bank differs from its index");

  a_lb_in_step :
  assert property (mit_lb_req |-> mit_step_busy[mit_lb_bank])
  else $error("lane B request from a bank without a step");

  a_lb_reset_is_act :
  assert property (mit_lb_req && mit_lb_reset |-> mit_lb_op == UOD_AOP_ACT)
  else $error("counter reset on an operation other than ACT");

  // Step start
  a_go_idle :
  assert property (ref_mit_go |-> !mit_step_busy[ref_mit_go_bank])
  else $error("step started on a busy bank");

  a_busy_after_go :
  assert property (ref_mit_go |=> mit_step_busy[$past(ref_mit_go_bank)])
  else $error("step busy not raised after the start");

  // The lookup pipeline takes one ACT a bank in any two cycles
  a_lanes_other_banks :
  assert property (look_a && look_b |-> arr_a_bank != arr_b_bank)
  else $error("both lanes activate one bank in one cycle");

  a_a_spacing :
  assert property (look_a |=> !(look_a && arr_a_bank == $past(
      arr_a_bank
  )) && !(look_b && arr_b_bank == $past(
      arr_a_bank
  )))
  else $error("bank activated again in the next cycle after a lane A ACT");

  a_b_spacing :
  assert property (look_b |=> !(look_a && arr_a_bank == $past(
      arr_b_bank
  )) && !(look_b && arr_b_bank == $past(
      arr_b_bank
  )))
  else $error("bank activated again in the next cycle after a lane B ACT");

  // Updates follow their ACTs
  a_a_update :
  assert property (act_a_upd_valid |-> $past(
      look_a, UOD_CNT_WB_OFS
  ) && act_a_upd_bank == $past(
      arr_a_bank, UOD_CNT_WB_OFS
  ) && act_a_upd_prow == $past(
      arr_a_prow, UOD_CNT_WB_OFS
  ))
  else $error("lane A update without its ACT");

  a_b_update :
  assert property (act_b_upd_valid |-> $past(
      look_b, UOD_CNT_WB_OFS
  ) && act_b_upd_bank == $past(
      arr_b_bank, UOD_CNT_WB_OFS
  ) && act_b_upd_prow == $past(
      arr_b_prow, UOD_CNT_WB_OFS
  ))
  else $error("lane B update without its ACT");

  // Hot threshold one register behind its D input, which the entries' hot
  // flags are registered against
  logic        threshold_prev_valid;
  logic [10:0] threshold_next_prev;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      threshold_prev_valid <= 1'b0;
      threshold_next_prev  <= '0;
    end else begin
      threshold_prev_valid <= 1'b1;
      threshold_next_prev  <= temp_hot_thr_next;
    end
  end

  a_threshold_register :
  assert property (threshold_prev_valid |-> temp_hot_thr == threshold_next_prev)
  else $error("hot threshold %0d differs from its D input %0d of the cycle before",
              $sampled(temp_hot_thr), $sampled(threshold_next_prev));

  // A rise of the hot threshold is applied only at the end of a cycle in
  // which no row is hot, by an entry's hot flag or by a count update: no
  // entry of any bank is hot and no count update reaches the table
  // (interface specification, section 15.3). The bank's proof harness
  // assumes this for its bank (Mutation Tests, section 3.3).
  a_rise_not_hot :
  assert property (temp_hot_thr_next > temp_hot_thr |->
                   mit_hot_any == '0 && !act_a_upd_valid && !act_b_upd_valid)
  else $error("hot threshold rises from %0d to %0d with hot entries %08h or a count update",
              $sampled(temp_hot_thr), $sampled(temp_hot_thr_next), $sampled(mit_hot_any));

  // Alert
  a_alert_on_hot :
  assert property ((act_a_upd_valid && act_a_upd_cnt >= temp_hot_thr) ||
                   (act_b_upd_valid && !act_b_upd_reset && act_b_upd_cnt >= temp_hot_thr)
                   |=> alert)
  else $error("alert not raised the cycle after a hot count");

  a_pending_alert :
  assert property (|mit_pending |-> alert)
  else $error("pending work with the alert low");

  a_bo_on_act :
  assert property (mit_bo_viol_valid |-> $past(look_a))
  else $error("back-off pulse without a host ACT");

  // Overflow status
  a_ovf_sticky :
  assert property (mit_ovf_flag && !reg_mit_ovf_clr |=> mit_ovf_flag)
  else $error("overflow flag dropped without a clear");

  a_ovf_no_wrap :
  assert property (!reg_mit_cnt_clr |=> mit_ovf_cnt >= $past(mit_ovf_cnt))
  else $error("overflow counter wrapped");

  // ==========================================================================
  // Neighbor refresh
  // ==========================================================================

  function automatic logic [4:0] lowest_bank(logic [31:0] banks);
    for (int b = 0; b < 32; b++) if (banks[b]) return 5'(b);
    return 5'd0;
  endfunction

  // The go of the previous cycle is compared with the bank of the row that
  // arrives now, so an NRR to another bank one cycle earlier does not match.
  a_nrr_row_idle_bank :
  assert property (row_nrr_valid_p4 |-> !mit_step_busy[row_nrr_bank_p4] &&
      !($past(ref_mit_go) && $past(ref_mit_go_bank) == row_nrr_bank_p4))
  else $error("NRR row for bank %0d arrived after its step started", $sampled(row_nrr_bank_p4));

  a_request_kind_go :
  assert property (ref_mit_go && ref_mit_go_kind == UOD_MJOB_HELD |-> mit_held[ref_mit_go_bank])
  else $error("held step started in bank %0d with an empty holder", $sampled(ref_mit_go_bank));

  a_drop_full :
  assert property ((mit_nrr_drop & ~mit_held) == '0)
  else $error("NRR row dropped beside an empty holder");

  a_drop_flag_sticky :
  assert property (mit_nrr_drop_flag && !reg_mit_nrr_clr |=> mit_nrr_drop_flag && $stable(
      mit_nrr_drop_bank
  ) || $past(
      mit_drop_all != '0
  ))
  else $error("NRR drop flag or bank changed without a clear");

  a_drop_first_bank :
  assert property (mit_drop_all != '0 && (!mit_nrr_drop_flag || reg_mit_nrr_clr) |=>
      mit_nrr_drop_flag && mit_nrr_drop_bank == lowest_bank(
      $past(mit_drop_all)
  ))
  else $error("first NRR drop not recorded with its lowest bank");

  a_drop_kept_bank :
  assert property (mit_drop_all != '0 && mit_nrr_drop_flag && !reg_mit_nrr_clr |=>
      mit_nrr_drop_flag && $stable(
      mit_nrr_drop_bank
  ))
  else $error("later NRR drop replaced the first bank");

  a_drop_clear :
  assert property (mit_drop_all == '0 && reg_mit_nrr_clr |=> !mit_nrr_drop_flag)
  else $error("NRR drop flag not cleared");

  a_lost_reported :
  assert property (row_nrr_valid_p4 && row_nrr_lost_p4 |=> mit_nrr_drop_flag)
  else $error("NRR row lost by its lookup not reported as a drop");

  a_drop_bank_zero :
  assert property (!mit_nrr_drop_flag |-> mit_nrr_drop_bank == 5'd0)
  else $error("NRR drop bank nonzero while the flag is clear");

  // Cover points, gathered from the banks
  logic [31:0] directed_nrr;
  logic [31:0] directed_spare;
  logic [31:0] held_write;
  logic [31:0] directed_wave;

  for (genvar b = 0; b < 32; b++) begin : g_nrr_cover
    logic directed_running;

    assign directed_nrr[b] = g_bank[b].u_bank.mit_step_directed && g_bank[b].u_bank.mit_kind_nrr;
    assign directed_spare[b] = g_bank[b].u_bank.mit_step_directed &&
        g_bank[b].u_bank.mit_request_prow[UOD_PROW_SPARE];
    assign held_write[b] = g_bank[b].u_bank.mit_held_write;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) directed_running <= 1'b0;
      else if (g_bank[b].u_bank.mit_step_directed) directed_running <= 1'b1;
      else if (!mit_step_busy[b]) directed_running <= 1'b0;
    end

    assign directed_wave[b] = directed_running && act_b_upd_valid && !act_b_upd_reset &&
        act_b_upd_bank == 5'(b) && act_b_upd_cnt >= temp_hot_thr;
  end

  c_directed_nrr :
  cover property (directed_nrr != '0);
  c_request_held :
  cover property (held_write != '0);
  c_request_dropped :
  cover property (mit_nrr_drop != '0);
  c_lost_dropped :
  cover property (row_nrr_valid_p4 && row_nrr_lost_p4);
  c_directed_wave :
  cover property (directed_wave != '0);
  c_directed_spare :
  cover property (directed_spare != '0);

endmodule

module uod_mit_bank_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [17:0] mit_entry_valid,
    input logic [17:0] mit_entry_prow     [0:17],
    input logic [10:0] mit_entry_count    [0:17],
    input logic [17:0] mit_entry_hot,
    input logic [10:0] mit_threshold,
    input logic        mit_valid_s0,
    input logic        mit_hit_s0,
    input logic [10:0] mit_count_s0,
    input logic        mit_go,
    input logic        mit_step_busy,
    input logic        mit_valid_s2,
    input logic        mit_reset_s2,
    input logic        mit_hit_s2,
    input logic [ 4:0] mit_index_s2,
    input logic [10:0] mit_hit_count_s2,
    input logic [17:0] mit_write_onehot_s2,
    input logic        mit_overflow_s2,
    input logic        mit_hot_any,
    input logic        mit_best_hot,
    input logic        mit_choice_hot,
    input logic [ 4:0] mit_choice_index,
    input logic        mit_step_take,
    input logic        mit_step_choose,
    input logic        mit_kind_nrr,
    input logic        mit_kind_held,
    input logic        mit_step_directed,
    input logic        mit_nrr_load,
    input logic        mit_nrr_close,
    input logic        mit_nrr_valid,
    input logic [17:0] mit_nrr_prow,
    input logic        mit_held,
    input logic [17:0] mit_held_prow,
    input logic        mit_nrr_drop,
    input logic [17:0] mit_step_prow
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  function automatic logic has_duplicate(logic [17:0] valid, logic [17:0] prow[0:17]);
    for (int i = 0; i < 18; i++) begin
      for (int j = i + 1; j < 18; j++) begin
        if (valid[i] && valid[j] && prow[i] == prow[j]) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic [17:0] hot_by_count(logic [17:0] valid, logic [10:0] cnt[0:17],
                                                logic [10:0] thr);
    for (int i = 0; i < 18; i++) hot_by_count[i] = valid[i] && cnt[i] >= thr;
  endfunction

  // Table invariants
  a_hot_flags :
  assert property (mit_entry_hot == hot_by_count(mit_entry_valid, mit_entry_count, mit_threshold))
  else $error("registered hot flags differ from the counts");

  a_hit_count :
  assert property (mit_valid_s2 && mit_hit_s2 |-> mit_index_s2 < 18 &&
                   mit_hit_count_s2 == mit_entry_count[mit_index_s2])
  else $error("carried count of a tracked row differs from its entry");

  a_miss_count :
  assert property (mit_valid_s0 && !mit_hit_s0 |-> mit_count_s0 == 11'd0)
  else $error("lookup miss with a nonzero count");

  a_no_duplicate :
  assert property (!has_duplicate(mit_entry_valid, mit_entry_prow))
  else $error("a row is held by two entries");

  // Insertion into a free or cold entry only
  wire insert_s2 = mit_valid_s2 && !mit_hit_s2 && !mit_reset_s2;
  wire [17:0] hot_in_force = hot_by_count(mit_entry_valid, mit_entry_count, mit_threshold);

  a_insert_cold :
  assert property (insert_s2 |-> (mit_write_onehot_s2 & hot_in_force) == '0)
  else $error("insertion replaced an entry that is hot under the threshold in force");

  a_ovf_only_miss :
  assert property (mit_overflow_s2 |-> mit_valid_s2 && !mit_hit_s2 && !mit_reset_s2)
  else $error("overflow on a tracked row");

  // Neighbor refresh row and holder
  wire nrr_end = mit_nrr_close || (mit_step_choose && mit_kind_nrr);
  wire held_start = mit_step_directed && mit_kind_held;
  wire holder_taken = mit_nrr_valid && !mit_held && nrr_end && !(mit_step_directed && mit_kind_nrr);

  a_nrr_row_at_choice :
  assert property (mit_step_choose && mit_kind_nrr |-> mit_nrr_valid)
  else $error("NRR step chose without its row");

  a_nrr_load_empty :
  assert property (mit_nrr_load |-> !mit_nrr_valid)
  else $error("NRR row loaded over a waiting row");

  a_nrr_row_kept :
  assert property (mit_nrr_valid && !nrr_end |=> mit_nrr_valid && $stable(mit_nrr_prow))
  else $error("NRR row lost or changed before its step or close");

  a_nrr_one_end :
  assert property (mit_nrr_valid && nrr_end |-> $onehot(
      {mit_step_directed && mit_kind_nrr, holder_taken, mit_nrr_drop}
  ))
  else $error("NRR row ended other than by one directed step, hold or drop");

  a_nrr_row_gone :
  assert property (nrr_end && !mit_nrr_load |=> !mit_nrr_valid)
  else $error("NRR row kept after its step or close");

  a_holder_kept :
  assert property (mit_held && !held_start |=> mit_held && $stable(mit_held_prow))
  else $error("held request changed or lost without its step");

  a_holder_written :
  assert property (!mit_held ##1 mit_held |-> $past(
      holder_taken
  ) && mit_held_prow == $past(
      mit_nrr_prow
  ))
  else $error("holder filled other than by a parked NRR row");

  // Step choice
  a_choice_sees_hot :
  assert property (mit_step_choose |-> mit_choice_hot == mit_hot_any)
  else $error("choice and hot flags disagree on pending work");

  a_choice_hot_row :
  assert property (mit_step_choose && mit_step_take && mit_hot_any |-> mit_choice_index < 18 &&
                   mit_entry_hot[mit_choice_index])
  else $error("step chose a cold row in a bank with a hot entry");

  a_request_one_step :
  assert property (mit_step_choose && (mit_kind_nrr || mit_kind_held && mit_held) |->
                   mit_step_directed || mit_step_take)
  else $error("NRR or held step chose no step");

  a_directed_cold :
  assert property (mit_step_directed |-> !mit_hot_any && !mit_choice_hot)
  else $error("directed step started beside a hot entry");

  a_directed_row :
  assert property (mit_step_directed |=> mit_step_prow == $past(
      mit_kind_held ? mit_held_prow : mit_nrr_prow
  ))
  else $error("directed step aggressor is not the request's row");

endmodule

bind uod_mit uod_mit_sva u_mit_sva (.*);
bind uod_mit_bank uod_mit_bank_sva u_bank_sva (.*);
