// ============================================================================
// uod_temp_fv_sva.sv : proved temperature properties, bound into uod_temp
// ============================================================================

module uod_temp_fv_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        reg_temp_force,
    input logic [ 2:0] reg_temp_range,
    input logic [31:0] reg_temp_scale,
    input logic [10:0] reg_mit_thr,
    input logic [10:0] reg_mit_pthr,
    input logic        reg_mit_radius2,
    input logic        alert,
    input logic [31:0] mit_pending,
    input logic        mit_upd_s2,
    input logic [ 2:0] temp_range_sync,
    input logic [ 2:0] temp_range_acc,
    input logic [ 2:0] temp_range_use,
    input logic        temp_rise_wait,
    input logic [10:0] temp_t_eff,
    input logic [10:0] temp_hot_thr,
    input logic [10:0] temp_hot_thr_next,
    input logic [10:0] temp_pro_thr,
    input logic [10:0] temp_cand_t_eff_s2,
    input logic [10:0] temp_cand_hot_s2,
    input logic [10:0] temp_cand_pro_s2
);

  localparam int CNT_W = 11;
  localparam int PROD_W = 16;
  localparam int FILTER_CYCLES = 16;

  // Margin 2r and floor 10 + 4r of each radius
  localparam [CNT_W-1:0] MARGIN_RADIUS1 = 11'd2;
  localparam [CNT_W-1:0] MARGIN_RADIUS2 = 11'd4;
  localparam [CNT_W-1:0] FLOOR_RADIUS1 = 11'd14;
  localparam [CNT_W-1:0] FLOOR_RADIUS2 = 11'd18;

  // ==========================================================================
  // Run of the synchronized range
  // ==========================================================================

  // run_range and run_len describe the range decoded from S, the
  // synchronizer's output, up to the previous cycle.
  logic [2:0] run_range;
  logic [4:0] run_len;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_range <= 3'd0;
      run_len   <= 5'd0;
    end else begin
      run_range <= temp_range_sync;
      if (temp_range_sync != run_range || run_len == 5'd0) begin
        run_len <= 5'd1;
      end else if (run_len != FILTER_CYCLES) begin
        run_len <= run_len + 5'd1;
      end
    end
  end

  // ==========================================================================
  // Inputs of two cycles earlier
  // ==========================================================================

  logic [2:0] range_use;
  logic [3:0] scale_use;
  assign range_use = reg_temp_force ? reg_temp_range : temp_range_acc;
  assign scale_use = reg_temp_scale[4*range_use+:4];

  logic             hist_valid_d1;
  logic             hist_valid;
  logic [CNT_W-1:0] thr_d1;
  logic [CNT_W-1:0] thr_d2;
  logic [CNT_W-1:0] pthr_d1;
  logic [CNT_W-1:0] pthr_d2;
  logic             radius2_d1;
  logic             radius2_d2;
  logic [      3:0] scale_d1;
  logic [      3:0] scale_d2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_valid_d1 <= 1'b0;
      hist_valid    <= 1'b0;
      thr_d1        <= '0;
      thr_d2        <= '0;
      pthr_d1       <= '0;
      pthr_d2       <= '0;
      radius2_d1    <= 1'b0;
      radius2_d2    <= 1'b0;
      scale_d1      <= 4'd0;
      scale_d2      <= 4'd0;
    end else begin
      hist_valid_d1 <= 1'b1;
      hist_valid    <= hist_valid_d1;
      thr_d1        <= reg_mit_thr;
      thr_d2        <= thr_d1;
      pthr_d1       <= reg_mit_pthr;
      pthr_d2       <= pthr_d1;
      radius2_d1    <= reg_mit_radius2;
      radius2_d2    <= radius2_d1;
      scale_d1      <= scale_use;
      scale_d2      <= scale_d1;
    end
  end

  // ==========================================================================
  // Effective thresholds of the inputs of two cycles earlier
  // ==========================================================================

  logic [ CNT_W-1:0] margin;
  logic [ CNT_W-1:0] t_floor;
  logic [PROD_W-1:0] factor;
  logic [PROD_W-1:0] thr_product;
  logic [ CNT_W-1:0] thr_scaled;
  logic              ref_floor_raised;
  logic [ CNT_W-1:0] ref_t_eff;
  logic [ CNT_W-1:0] ref_hot;

  assign margin           = radius2_d2 ? MARGIN_RADIUS2 : MARGIN_RADIUS1;
  assign t_floor          = radius2_d2 ? FLOOR_RADIUS2 : FLOOR_RADIUS1;
  assign factor           = {12'd0, scale_d2} + 16'd1;
  assign thr_product      = {5'd0, thr_d2} * factor;
  assign thr_scaled       = thr_product[4+:CNT_W];
  assign ref_floor_raised = thr_scaled < t_floor;
  assign ref_t_eff        = ref_floor_raised ? t_floor : thr_scaled;
  assign ref_hot          = ref_t_eff - margin;

  logic [   CNT_W:0] window_base;
  logic [ CNT_W-1:0] window;
  logic [PROD_W-1:0] window_product;
  logic [ CNT_W-1:0] window_floor;
  logic              ref_window_raised;
  logic [ CNT_W-1:0] window_scaled;
  logic [ CNT_W-1:0] ref_pro;

  assign window_base       = {1'b0, pthr_d2} + {1'b0, margin};
  assign window            = {1'b0, thr_d2} > window_base ? thr_d2 - window_base[CNT_W-1:0] : '0;
  assign window_product    = {5'd0, window} * factor;
  assign window_floor      = window_product[4+:CNT_W];
  assign ref_window_raised = window != 0 && window_floor == 0;
  assign window_scaled     = ref_window_raised ? 11'd1 : window_floor;
  assign ref_pro           = ref_hot > window_scaled ? ref_hot - window_scaled : '0;

  // ==========================================================================
  // Set in force and its decision
  // ==========================================================================

  logic [      2:0] acc_prev;
  logic             lower_prev;
  logic             quiet_prev;
  logic [CNT_W-1:0] cand_t_eff_prev;
  logic [CNT_W-1:0] cand_hot_prev;
  logic [CNT_W-1:0] cand_pro_prev;
  logic [CNT_W-1:0] t_eff_prev;
  logic [CNT_W-1:0] hot_prev;
  logic [CNT_W-1:0] pro_prev;
  logic [CNT_W-1:0] hot_next_prev;
  logic             live_valid;
  logic             live_radius2;
  logic [      1:0] rise_busy_len;
  logic             rise_long_prev;

  // The alert and MIT_PEND show a lowering one cycle late, so the first cycle
  // of a lower H in force is not quiet, and a cycle with a count update is
  // not quiet either.
  logic             quiet;
  logic             lower;
  logic             apply;
  logic             hot_cause_prev;
  assign quiet = !alert && mit_pending == 32'd0 && temp_hot_thr >= hot_prev && !mit_upd_s2;
  assign lower = temp_cand_hot_s2 <= temp_hot_thr;
  assign apply = lower || quiet;

  // live_valid and live_radius2 belong to the candidate last taken into force
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_prev        <= 3'd0;
      lower_prev      <= 1'b0;
      quiet_prev      <= 1'b0;
      cand_t_eff_prev <= '0;
      cand_hot_prev   <= '0;
      cand_pro_prev   <= '0;
      t_eff_prev      <= '1;
      hot_prev        <= '1;
      pro_prev        <= '1;
      hot_next_prev   <= '1;
      live_valid      <= 1'b0;
      live_radius2    <= 1'b0;
      rise_busy_len   <= 2'd0;
      rise_long_prev  <= 1'b0;
      hot_cause_prev  <= 1'b0;
    end else begin
      hot_cause_prev  <= mit_upd_s2 || alert || mit_pending != 32'd0;
      acc_prev        <= temp_range_acc;
      lower_prev      <= lower;
      quiet_prev      <= quiet;
      cand_t_eff_prev <= temp_cand_t_eff_s2;
      cand_hot_prev   <= temp_cand_hot_s2;
      cand_pro_prev   <= temp_cand_pro_s2;
      t_eff_prev      <= temp_t_eff;
      hot_prev        <= temp_hot_thr;
      pro_prev        <= temp_pro_thr;
      hot_next_prev   <= temp_hot_thr_next;
      if (apply) begin
        live_valid   <= hist_valid;
        live_radius2 <= radius2_d2;
      end

      // A rise that waited three busy cycles and meets a quiet one
      rise_long_prev <= !lower && quiet && rise_busy_len == 2'd3;
      if (lower || quiet) begin
        rise_busy_len <= 2'd0;
      end else if (rise_busy_len != 2'd3) begin
        rise_busy_len <= rise_busy_len + 2'd1;
      end
    end
  end

  logic             set_changed;
  logic             set_is_candidate;
  logic [CNT_W-1:0] live_margin;
  logic [CNT_W-1:0] live_floor;

  assign set_changed = temp_t_eff != t_eff_prev || temp_hot_thr != hot_prev ||
                       temp_pro_thr != pro_prev;
  assign set_is_candidate = temp_t_eff == cand_t_eff_prev && temp_hot_thr == cand_hot_prev &&
                            temp_pro_thr == cand_pro_prev;
  assign live_margin = live_radius2 ? MARGIN_RADIUS2 : MARGIN_RADIUS1;
  assign live_floor = live_radius2 ? FLOOR_RADIUS2 : FLOOR_RADIUS1;

  // ==========================================================================
  // Filter
  // ==========================================================================

  temp_filter_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   temp_range_acc == acc_prev ||
                   (run_range == temp_range_acc && run_len == FILTER_CYCLES))
  else $error("accepted range changed to a range held fewer than 16 cycles");

  temp_filter_accepts :
  assert property (@(posedge clk) disable iff (!rst_n)
                   run_len != FILTER_CYCLES || temp_range_acc == run_range)
  else $error("range held 16 cycles not accepted");

  temp_range_select :
  assert property (@(posedge clk) disable iff (!rst_n) temp_range_use == range_use)
  else $error("range in use differs from the TEMP_CTL select");

  // ==========================================================================
  // Change rule
  // ==========================================================================

  temp_no_rise_busy :
  assert property (@(posedge clk) disable iff (!rst_n) quiet_prev || temp_hot_thr <= hot_prev)
  else $error("hot threshold rose after a cycle that was not quiet");

  // The rule that the bank's proof harness assumes, stated on the inputs
  // alone: no rise at the end of a cycle with a count update, the alert or
  // pending work (Formal Proofs, section 3.8)
  temp_no_rise_hot :
  assert property (@(posedge clk) disable iff (!rst_n) !hot_cause_prev || temp_hot_thr <= hot_prev)
  else $error("hot threshold rose after a cycle with a count update, the alert or pending work");

  temp_change_to_candidate :
  assert property (@(posedge clk) disable iff (!rst_n) !set_changed || set_is_candidate)
  else $error("set in force changed to other than the candidate");

  temp_lower_at_once :
  assert property (@(posedge clk) disable iff (!rst_n) !lower_prev || set_is_candidate)
  else $error("lower or equal candidate not applied");

  temp_rise_when_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lower_prev || !quiet_prev || set_is_candidate)
  else $error("waiting rise not applied after a quiet cycle");

  temp_rise_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
                   temp_rise_wait == (temp_cand_hot_s2 > temp_hot_thr))
  else $error("rise-waiting flag differs from the compare");

  temp_hot_next :
  assert property (@(posedge clk) disable iff (!rst_n) temp_hot_thr == hot_next_prev)
  else $error("hot threshold differs from the previous next value");

  // ==========================================================================
  // Set in force
  // ==========================================================================

  temp_set_hot_margin :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !live_valid || temp_hot_thr == temp_t_eff - live_margin)
  else $error("hot threshold is not T_eff - 2r");

  temp_set_t_eff_floor :
  assert property (@(posedge clk) disable iff (!rst_n) !live_valid || temp_t_eff >= live_floor)
  else $error("T_eff below 10 + 4r");

  temp_set_pro_below_hot :
  assert property (@(posedge clk) disable iff (!rst_n) temp_pro_thr <= temp_hot_thr)
  else $error("proactive threshold above the hot threshold");

  // ==========================================================================
  // Candidate arithmetic
  // ==========================================================================

  temp_cand_t_eff :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !hist_valid || temp_cand_t_eff_s2 == ref_t_eff)
  else $error("candidate T_eff %0d, expected %0d", temp_cand_t_eff_s2, ref_t_eff);

  temp_cand_hot :
  assert property (@(posedge clk) disable iff (!rst_n) !hist_valid || temp_cand_hot_s2 == ref_hot)
  else $error("candidate hot threshold %0d, expected %0d", temp_cand_hot_s2, ref_hot);

  temp_cand_pro :
  assert property (@(posedge clk) disable iff (!rst_n) !hist_valid || temp_cand_pro_s2 == ref_pro)
  else $error("candidate proactive threshold %0d, expected %0d", temp_cand_pro_s2, ref_pro);

endmodule

bind uod_temp uod_temp_fv_sva u_temp_fv_sva (.*);
