// ============================================================================
// uod_ecs_sva.sv : ECS job and sequencer checker, bound into uod_ecs
// ============================================================================

module uod_ecs_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [ 1:0] reg_ecs_mode,
    input logic        reg_ecc_bypass,
    input logic        reg_trn_clear,
    input logic        ref_ecs_go,
    input logic        ref_ecs_go_manual,
    input logic [11:0] ref_ecs_go_budget,
    input logic        ecs_busy,
    input logic        ecs_done,
    input logic        ecs_lb_req,
    input logic [ 2:0] ecs_lb_op,
    input logic [ 4:0] ecs_lb_bank,
    input logic [17:0] ecs_lb_prow,
    input logic        ref_lb_ecs_gnt,
    input logic        ecs_map_req,
    input logic [ 4:0] ecs_map_bank,
    input logic [16:0] ecs_map_row,
    input logic        row_ecs_map_valid,
    input logic        row_ecs_map_served,
    input logic        row_rtab_block_ecs,
    input logic        ecs_want,
    input logic        ecs_col_req,
    input logic [ 4:0] ecs_col_bank,
    input logic [16:0] ecs_col_row,
    input logic [ 5:0] ecs_col_col,
    input logic        rmw_ecs_col_gnt,
    input logic        ecs_ev_cw_valid,
    input logic        ecs_ev_cw_corr,
    input logic        ecs_ev_cw_ue,
    input logic        ecs_ev_row_valid,
    input logic [ 6:0] ecs_ev_row_tally,
    input logic        ecs_ev_pass_end,
    input logic [ 2:0] ecs_state,
    input logic        ecs_abort,
    input logic [11:0] ecs_left,
    input logic [ 6:0] ecs_issue_left,
    input logic [ 9:0] ecs_credit,
    input logic        ecs_consume,
    input logic        ecs_res_mine,
    input logic        ecs_res_keep,
    input logic        ecs_preset_now,
    input logic        ecs_res_err,
    input logic        ecs_row_end,
    input logic [ 6:0] ecs_tally,
    input logic [27:0] ecs_pos_q
);

  /* verilator lint_off UNUSEDPARAM */
  `include "uod_geom.vh"
  `include "uod_ops.vh"
  `include "uod_timing.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam logic [2:0] STATE_IDLE = 3'd0;
  localparam logic [2:0] STATE_MAP = 3'd1;
  localparam logic [2:0] STATE_READ = 3'd3;
  localparam logic [2:0] STATE_PRE = 3'd4;
  localparam int RD_TO_PRE = 5;
  localparam int READ_TAIL = RD_TO_PRE + UOD_ARR_TRP;
  localparam int DEC_LAT = 3;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ==========================================================================
  // Job bookkeeping
  // ==========================================================================

  int since_act;
  int since_read;
  int since_go;
  int budget;
  int lane_b_wait;
  int job_reads;
  bit row_open;
  bit job_opened;
  bit job_manual;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_act   <= 0;
      since_read  <= 0;
      since_go    <= 0;
      budget      <= 0;
      lane_b_wait <= 0;
      job_reads   <= 0;
      row_open    <= 1'b0;
      job_opened  <= 1'b0;
      job_manual  <= 1'b0;
    end else begin
      since_act  <= since_act + 1;
      since_read <= since_read + 1;
      since_go   <= since_go + 1;
      if (ref_ecs_go && ecs_state == STATE_IDLE) begin
        since_go    <= 1;
        budget      <= int'(ref_ecs_go_budget);
        lane_b_wait <= 0;
        job_reads   <= 0;
        job_opened  <= 1'b0;
        job_manual  <= ref_ecs_go_manual;
      end else begin
        if (ecs_lb_req && !ref_lb_ecs_gnt) lane_b_wait <= lane_b_wait + 1;
        if (rmw_ecs_col_gnt) job_reads <= job_reads + 1;
      end
      if (ecs_lb_req && ref_lb_ecs_gnt && ecs_lb_op == UOD_AOP_ACT) begin
        since_act  <= 1;
        row_open   <= 1'b1;
        job_opened <= 1'b1;
      end
      if (ecs_lb_req && ref_lb_ecs_gnt && ecs_lb_op == UOD_AOP_PRE) row_open <= 1'b0;
      if (rmw_ecs_col_gnt) since_read <= 1;
    end
  end

  // ==========================================================================
  // Handshakes
  // ==========================================================================

  a_go_idle :
  assert property (ref_ecs_go |-> ecs_state == STATE_IDLE)
  else $error("ECS go while a job runs");

  a_busy_def :
  assert property (ecs_busy == (ecs_state != STATE_IDLE || ecs_done))
  else $error("ECS busy does not cover the job");

  a_idle_quiet :
  assert property (ecs_state == STATE_IDLE |-> !ecs_map_req && !ecs_lb_req && !ecs_col_req)
  else $error("ECS request while idle");

  a_map_held :
  assert property (ecs_map_req && !row_ecs_map_valid |=> ecs_map_req && $stable(
      ecs_map_bank
  ) && $stable(
      ecs_map_row
  ))
  else $error("mapping request dropped or changed before its answer");

  a_lb_held :
  assert property (ecs_lb_req && !ref_lb_ecs_gnt |=> ecs_lb_req && $stable(
      ecs_lb_op
  ) && $stable(
      ecs_lb_bank
  ) && $stable(
      ecs_lb_prow
  ))
  else $error("lane B request dropped or changed before its grant");

  a_lb_op :
  assert property (ecs_lb_req |-> ecs_lb_op inside {UOD_AOP_ACT, UOD_AOP_PRE})
  else $error("ECS lane B operation is neither ACT nor PRE");

  // A read request may be withdrawn only when the budget or bypass ends the
  // reads of the job.
  a_col_held :
  assert property (ecs_col_req && !rmw_ecs_col_gnt |=> (ecs_col_req && $stable(
      ecs_col_bank
  ) && $stable(
      ecs_col_row
  ) && $stable(
      ecs_col_col
  )) || int'(ecs_left) < READ_TAIL || ecs_abort)
  else $error("ECS read request withdrawn with budget left");

  a_col_same_row :
  assert property (ecs_col_req |->
      ecs_col_bank == ecs_lb_bank && ecs_col_bank == ecs_map_bank && ecs_col_row == ecs_map_row)
  else $error("ECS read outside the row of its job");

  // ==========================================================================
  // Table block and lookups not served
  // ==========================================================================

  a_block_no_start :
  assert property (ecs_state == STATE_IDLE && row_rtab_block_ecs |=> ecs_state == STATE_IDLE)
  else $error("ECS chunk started while the repair table blocks it");

  a_block_no_want :
  assert property (row_rtab_block_ecs |-> !ecs_want)
  else $error("ECS asks for a slot while the repair table blocks it");

  a_unserved_ends :
  assert property (ecs_state == STATE_MAP && row_ecs_map_valid && !row_ecs_map_served |=>
      ecs_state == STATE_IDLE && ecs_done && !ecs_lb_req)
  else $error("ECS chunk went on after a lookup that was not served");

  a_unserved_pos :
  assert property (ecs_state == STATE_MAP && row_ecs_map_valid && !row_ecs_map_served |=> $stable(
      ecs_pos_q
  ))
  else $error("ECS position moved across a lookup that was not served");

  // ==========================================================================
  // Row timing on lane B
  // ==========================================================================

  a_read_open :
  assert property (rmw_ecs_col_gnt |-> row_open && since_act >= UOD_ARR_TRCD + 1)
  else $error("ECS read before tRCD of its ACT");

  a_pre_tras :
  assert property (ecs_lb_req && ref_lb_ecs_gnt && ecs_lb_op == UOD_AOP_PRE |->
      row_open && since_act >= UOD_ARR_TRAS && since_read >= RD_TO_PRE)
  else $error("ECS PRE before tRAS or before the last write-back");

  a_act_closed :
  assert property (ecs_lb_req && ecs_lb_op == UOD_AOP_ACT |-> !row_open)
  else $error("ECS ACT with its row still open");

  a_done_closed :
  assert property (ecs_done |-> !row_open)
  else $error("ECS done with its row open");

  // The budget binds a job that opened a row. Lane B grants that came late
  // are added, because the job cannot see them coming.
  a_budget :
  assert property (ecs_done && job_opened |-> since_go <= budget + lane_b_wait)
  else $error("ECS job overran its budget: %0d of %0d", since_go, budget);

  a_manual_one :
  assert property (ecs_done && job_manual |-> job_reads <= 1)
  else $error("manual ECS job read more than one codeword");

  // ==========================================================================
  // Results and position
  // ==========================================================================

  a_result_read :
  assert property (ecs_res_mine |-> $past(rmw_ecs_col_gnt, DEC_LAT))
  else $error("ECS result without its read");

  a_result_in_job :
  assert property (ecs_res_mine |-> ecs_state inside {STATE_READ, STATE_PRE})
  else $error("ECS result outside the read phase of a job");

  a_keep_bypass :
  assert property (ecs_res_keep |-> !reg_ecc_bypass && !$past(reg_ecc_bypass))
  else $error("ECS result kept across bypass");

  a_pos_moves :
  assert property (!$past(ecs_res_keep) && !$past(ecs_preset_now) |-> $stable(ecs_pos_q))
  else $error("ECS position moved without a finished codeword");

  a_pos_step :
  assert property (ecs_res_keep && !ecs_preset_now |=> ecs_pos_q == $past(
      ecs_pos_q
  ) + 1 || ecs_pos_q == '0)
  else $error("ECS position skipped");

  a_issue_bound :
  assert property (ecs_state != STATE_IDLE |-> int'(ecs_issue_left) <= UOD_NUM_COLS)
  else $error("ECS chunk longer than a row");

  a_credit_floor :
  assert property (ecs_consume |-> ecs_credit != '0)
  else $error("ECS credit consumed below zero");

  // ==========================================================================
  // Events
  // ==========================================================================

  a_cw_flags :
  assert property (ecs_ev_cw_valid |-> !(ecs_ev_cw_corr && ecs_ev_cw_ue))
  else $error("codeword event both corrected and uncorrectable");

  a_cw_quiet :
  assert property (!ecs_ev_cw_valid |-> !ecs_ev_cw_corr && !ecs_ev_cw_ue && !ecs_ev_row_valid)
  else $error("ECS event flags without a codeword event");

  a_pass_row :
  assert property (ecs_ev_pass_end |-> ecs_ev_row_valid)
  else $error("pass end without its last row event");

  a_tally_bound :
  assert property (ecs_ev_row_valid |-> int'(ecs_ev_row_tally) <= UOD_NUM_COLS)
  else $error("row tally above the codewords of a row");

  // A clear keeps only the result of its own cycle in the tally
  a_clear_tally :
  assert property (reg_trn_clear |=> ecs_tally == 7'($past(
      ecs_res_keep && ecs_res_err && !ecs_row_end && !ecs_preset_now
  )))
  else $error("row tally kept a result from before a clear");

  a_clear_row_tally :
  assert property (reg_trn_clear && ecs_res_keep && ecs_row_end && !ecs_preset_now |=>
      ecs_ev_row_tally == 7'($past(
      ecs_res_err
  )))
  else $error("row event after a clear tallied a result from before it");

  // ==========================================================================
  // Cover points
  // ==========================================================================

  c_manual_job :
  cover property (ecs_done && job_manual && job_reads == 1);
  c_full_row :
  cover property (ecs_done && job_reads == UOD_NUM_COLS);
  c_read_withdrawn :
  cover property (ecs_col_req && !rmw_ecs_col_gnt ##1 !ecs_col_req && !ecs_abort);
  c_bypass_abort :
  cover property (ecs_res_mine && !ecs_res_keep);
  c_pass_end :
  cover property (ecs_ev_pass_end);
  c_unserved :
  cover property (ecs_state == STATE_MAP && row_ecs_map_valid && !row_ecs_map_served);
  c_blocked_go :
  cover property (ref_ecs_go && row_rtab_block_ecs);
  c_clear_mid_row :
  cover property (reg_trn_clear && ecs_tally != '0 && ecs_res_keep && !ecs_row_end);

  // The mode is checked by the unit testbench against its own model.
  wire unused_mode = ^reg_ecs_mode;

endmodule

bind uod_ecs uod_ecs_sva u_ecs_sva (.*);
