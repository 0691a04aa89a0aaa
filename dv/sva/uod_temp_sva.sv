// ============================================================================
// uod_temp_sva.sv : temperature unit checker, bound into uod_temp
// ============================================================================

module uod_temp_sva (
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
    input logic [ 2:0] temp_range_acc,
    input logic [ 2:0] temp_range_use,
    input logic        temp_rise_wait,
    input logic [10:0] temp_t_eff,
    input logic [10:0] temp_hot_thr,
    input logic [10:0] temp_hot_thr_next,
    input logic [10:0] temp_pro_thr,
    input logic [ 2:0] temp_code_sync,
    input logic        temp_valid_s1,
    input logic [10:0] temp_thr_scaled_s1,
    input logic        temp_radius2_s1,
    input logic        temp_win_raise_s1,
    input logic [10:0] temp_cand_t_eff_s2,
    input logic [10:0] temp_cand_hot_s2,
    input logic [10:0] temp_cand_pro_s2
);

  localparam int FilterLen = 16;
  localparam int RunMax = 31;
  localparam logic [10:0] ThrReset = 11'd2047;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  function automatic logic [10:0] floor_of(logic radius2);
    return radius2 ? 11'd18 : 11'd14;
  endfunction

  function automatic logic [10:0] margin_of(logic radius2);
    return radius2 ? 11'd4 : 11'd2;
  endfunction

  // Candidate set by the formula table of the specification
  function automatic logic [32:0] formula(logic [10:0] thr, logic [10:0] pthr, logic radius2,
                                          logic [3:0] scale);
    int t_eff, hot, window, window_scaled, pro;
    int r = radius2 ? 2 : 1;
    t_eff = int'(thr) * (int'(scale) + 1) / 16;
    if (t_eff < 10 + 4 * r) t_eff = 10 + 4 * r;
    hot = t_eff - 2 * r;
    window = int'(thr) - 2 * r - int'(pthr);
    if (window < 0) window = 0;
    window_scaled = window * (int'(scale) + 1) / 16;
    if (window >= 1 && window_scaled == 0) window_scaled = 1;
    pro = hot - window_scaled;
    if (pro < 0) pro = 0;
    return {t_eff[10:0], hot[10:0], pro[10:0]};
  endfunction

  // ==========================================================================
  // Run length of the synchronized code
  // ==========================================================================

  // code_last and run_last describe the value that S showed up to the last
  // cycle and for how many cycles. Reset counts as the start of a run of 0.
  logic [2:0] code_last;
  logic [4:0] run_last;
  logic [4:0] run_now;

  always_comb begin
    if (temp_code_sync != code_last) run_now = 5'd1;
    else if (run_last == 5'(RunMax)) run_now = run_last;
    else run_now = run_last + 5'd1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_last <= 3'd0;
      run_last  <= 5'd0;
    end else begin
      code_last <= temp_code_sync;
      run_last  <= run_now;
    end
  end

  // ==========================================================================
  // Sets by stage, with the radius each was computed with
  // ==========================================================================

  // cand_real is set once the candidate comes from the registers, and
  // live_real once the set in force does. live_radius2 is taken from the
  // candidate whenever the set in force changes to it.
  logic cand_real;
  logic cand_radius2;
  logic live_real;
  logic live_radius2;

  wire [3:0] scale_use = reg_temp_scale[{temp_range_use, 2'b00}+:4];
  wire busy = alert || mit_pending != '0;
  wire apply = temp_cand_hot_s2 <= temp_hot_thr || !busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_real    <= 1'b0;
      cand_radius2 <= 1'b0;
      live_real    <= 1'b0;
      live_radius2 <= 1'b0;
    end else begin
      if (temp_valid_s1) begin
        cand_real    <= 1'b1;
        cand_radius2 <= temp_radius2_s1;
      end
      if (apply) begin
        live_real    <= cand_real;
        live_radius2 <= cand_radius2;
      end
    end
  end

  // Set in force and candidate of the last cycle
  logic [32:0] live_last;
  logic [32:0] cand_last;

  wire  [32:0] live_now = {temp_t_eff, temp_hot_thr, temp_pro_thr};
  wire  [32:0] cand_now = {temp_cand_t_eff_s2, temp_cand_hot_s2, temp_cand_pro_s2};
  wire         set_changed = live_now != live_last;
  wire         set_is_last_cand = live_now == cand_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_last <= {3{ThrReset}};
      cand_last <= {3{ThrReset}};
    end else begin
      live_last <= live_now;
      cand_last <= cand_now;
    end
  end

  // ==========================================================================
  // Filter and range select
  // ==========================================================================

  a_filter_late :
  assert property (run_now == 5'(FilterLen) |=> temp_range_acc == $past(temp_code_sync))
  else $error("code held for 16 cycles not accepted in the next cycle");

  a_filter_early :
  assert property (temp_range_acc != $past(
      temp_range_acc
  ) |-> $past(
      run_now
  ) >= 5'(FilterLen) && temp_range_acc == $past(
      temp_code_sync
  ))
  else $error("accepted range changed without 16 equal synchronized cycles");

  a_range_use :
  assert property (temp_range_use == (reg_temp_force ? reg_temp_range : temp_range_acc))
  else $error("range in use differs from the selected range");

  // ==========================================================================
  // Candidate set
  // ==========================================================================

  a_cand_reset :
  assert property (!cand_real |-> temp_cand_t_eff_s2 == ThrReset &&
      temp_cand_hot_s2 == ThrReset && temp_cand_pro_s2 == ThrReset)
  else $error("candidate left its reset set before the products were valid");

  a_cand_formula :
  assert property (cand_real |-> cand_now == formula(
      $past(reg_mit_thr, 2), $past(reg_mit_pthr, 2), $past(reg_mit_radius2, 2), $past(scale_use, 2)
  ))
  else $error("candidate differs from the formula of the registers two cycles earlier");

  a_cand_hot :
  assert property (cand_real |-> temp_cand_hot_s2 == temp_cand_t_eff_s2 - margin_of(cand_radius2))
  else $error("candidate hot threshold is not T_eff - 2r");

  a_cand_pro :
  assert property (cand_real |-> temp_cand_pro_s2 <= temp_cand_hot_s2)
  else $error("candidate proactive threshold above its hot threshold");

  a_cand_floor :
  assert property (cand_real |-> temp_cand_t_eff_s2 >= floor_of(cand_radius2))
  else $error("candidate T_eff below 10 + 4r");

  // ==========================================================================
  // Change rule and set in force
  // ==========================================================================

  a_next_hot :
  assert property (1'b1 |=> temp_hot_thr == $past(temp_hot_thr_next))
  else $error("hot threshold differs from the next value given a cycle earlier");

  a_change_together :
  assert property (set_changed |-> set_is_last_cand)
  else $error("set in force changed other than to the whole candidate");

  a_lower_at_once :
  assert property (temp_cand_hot_s2 <= temp_hot_thr |=> set_is_last_cand)
  else $error("candidate at or below the hot threshold in force not applied");

  a_quiet_applies :
  assert property (!busy |=> set_is_last_cand)
  else $error("candidate not applied in a quiet cycle");

  a_no_rise_busy :
  assert property (busy |=> temp_hot_thr <= $past(temp_hot_thr))
  else $error("hot threshold rose in a cycle with the alert or pending work");

  a_rise_wait :
  assert property (temp_rise_wait == (temp_cand_hot_s2 > temp_hot_thr))
  else $error("rise-waiting bit differs from the compare of the hot thresholds");

  a_live_reset :
  assert property (!live_real |-> temp_t_eff == ThrReset && temp_hot_thr == ThrReset &&
      temp_pro_thr == ThrReset)
  else $error("set in force left its reset values other than to a computed candidate");

  a_live_hot :
  assert property (live_real |-> temp_hot_thr == temp_t_eff - margin_of(live_radius2))
  else $error("hot threshold in force is not T_eff - 2r");

  a_live_pro :
  assert property (temp_pro_thr <= temp_hot_thr)
  else $error("proactive threshold in force above the hot threshold");

  a_live_floor :
  assert property (live_real |-> temp_t_eff >= floor_of(live_radius2))
  else $error("T_eff in force below 10 + 4r");

  // ==========================================================================
  // Cover points
  // ==========================================================================

  c_temp_filter_reject :
  cover property (temp_code_sync != code_last && code_last != temp_range_acc &&
                  run_last < 5'(FilterLen));

  c_temp_filter_accept :
  cover property (temp_range_acc != $past(temp_range_acc));

  c_temp_forced_range :
  cover property (reg_temp_force && reg_temp_range != temp_range_acc);

  c_temp_lower_applied :
  cover property (temp_cand_hot_s2 < temp_hot_thr);

  c_temp_rise_waiting :
  cover property (temp_rise_wait && busy);

  c_temp_rise_applied :
  cover property (temp_rise_wait && busy ##1 temp_rise_wait && !busy);

  c_temp_floor_clamp :
  cover property (temp_valid_s1 && temp_thr_scaled_s1 < floor_of(temp_radius2_s1));

  c_temp_window_kept :
  cover property (temp_valid_s1 && temp_win_raise_s1);

endmodule

bind uod_temp uod_temp_sva u_temp_sva (.*);
