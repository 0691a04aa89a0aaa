// ============================================================================
// uod_temp_sva.sv : temperature unit checker, bound into uod_temp
// ============================================================================

module uod_temp_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        reg_temp_force,
    input logic [ 2:0] reg_temp_range,
    input logic        alert,
    input logic [31:0] mit_pending,
    input logic        mit_upd_s2,
    input logic [ 2:0] temp_range_acc,
    input logic        temp_rise_wait,
    input logic [10:0] temp_t_eff,
    input logic [10:0] temp_hot_thr,
    input logic [10:0] temp_pro_thr,
    input logic [ 2:0] temp_code_sync,
    input logic [ 2:0] temp_range_sync,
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

  // ==========================================================================
  // Run length of the synchronized range
  // ==========================================================================

  // range_last and run_last describe the range that S showed up to the last
  // cycle and for how many cycles. Reset counts as the start of a run of 0.
  logic [2:0] range_last;
  logic [4:0] run_last;
  logic [4:0] run_now;

  always_comb begin
    if (temp_range_sync != range_last) run_now = 5'd1;
    else if (run_last == 5'(RunMax)) run_now = run_last;
    else run_now = run_last + 5'd1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_last <= 3'd0;
      run_last   <= 5'd0;
    end else begin
      range_last <= temp_range_sync;
      run_last   <= run_now;
    end
  end

  // ==========================================================================
  // Candidate and set in force out of reset
  // ==========================================================================

  // cand_real is set once the candidate comes from the registers, and
  // live_real once the set in force does. hot_last is the H in force of the
  // previous cycle, and the first cycle of a lower H counts as busy, as does
  // a cycle with a count update.
  logic        cand_real;
  logic        live_real;
  logic [10:0] hot_last;

  wire         busy = alert || mit_pending != '0 || temp_hot_thr < hot_last || mit_upd_s2;
  wire         apply = temp_cand_hot_s2 <= temp_hot_thr || !busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_real <= 1'b0;
      live_real <= 1'b0;
      hot_last  <= ThrReset;
    end else begin
      if (temp_valid_s1) cand_real <= 1'b1;
      if (apply) live_real <= cand_real;
      hot_last <= temp_hot_thr;
    end
  end

  // ==========================================================================
  // Decode and reset sets
  // ==========================================================================

  // The filter, range select, candidate arithmetic, change rule and the set
  // in force are asserted by uod_temp_fv_sva, which the proof reads too.

  // Encoding the range again must give the synchronized code
  a_range_decode :
  assert property (temp_code_sync == (temp_range_sync ^ (temp_range_sync >> 1)))
  else $error("synchronized range is not the Gray decode of the synchronized code");

  a_cand_reset :
  assert property (!cand_real |-> temp_cand_t_eff_s2 == ThrReset &&
      temp_cand_hot_s2 == ThrReset && temp_cand_pro_s2 == ThrReset)
  else $error("candidate left its reset set before the products were valid");

  a_live_reset :
  assert property (!live_real |-> temp_t_eff == ThrReset && temp_hot_thr == ThrReset &&
      temp_pro_thr == ThrReset)
  else $error("set in force left its reset values other than to a computed candidate");

  // ==========================================================================
  // Cover points
  // ==========================================================================

  c_temp_filter_reject :
  cover property (temp_range_sync != range_last && range_last != temp_range_acc &&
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

  c_temp_rise_update :
  cover property (temp_rise_wait && mit_upd_s2 && !alert && mit_pending == '0 &&
                  temp_hot_thr >= hot_last);

  c_temp_floor_clamp :
  cover property (temp_valid_s1 && temp_thr_scaled_s1 < floor_of(temp_radius2_s1));

  c_temp_window_kept :
  cover property (temp_valid_s1 && temp_win_raise_s1);

endmodule

bind uod_temp uod_temp_sva u_temp_sva (.*);
