// ============================================================================
// uod_temp_fv.sv : temperature scaling proof harness
// ============================================================================

module uod_temp_fv (
    input logic        clk,
    input logic        rst_n,
    input logic [ 2:0] temp_code,
    input logic        reg_temp_force,
    input logic [ 2:0] reg_temp_range,
    input logic [31:0] reg_temp_scale,
    input logic [10:0] reg_mit_thr,
    input logic [10:0] reg_mit_pthr,
    input logic        reg_mit_radius2,
    input logic        alert,
    input logic [31:0] mit_pending,
    input logic        mit_upd_s2
);

  localparam integer CNT_W = 11;

  wire [      2:0] temp_range_acc;
  wire [      2:0] temp_range_use;
  wire             temp_rise_wait;
  wire [CNT_W-1:0] temp_t_eff;
  wire [CNT_W-1:0] temp_hot_thr;
  wire [CNT_W-1:0] temp_hot_thr_next;
  wire [CNT_W-1:0] temp_pro_thr;

  uod_temp dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .temp_code        (temp_code),
      .reg_temp_force   (reg_temp_force),
      .reg_temp_range   (reg_temp_range),
      .reg_temp_scale   (reg_temp_scale),
      .reg_mit_thr      (reg_mit_thr),
      .reg_mit_pthr     (reg_mit_pthr),
      .reg_mit_radius2  (reg_mit_radius2),
      .alert            (alert),
      .mit_pending      (mit_pending),
      .mit_upd_s2       (mit_upd_s2),
      .temp_range_acc   (temp_range_acc),
      .temp_range_use   (temp_range_use),
      .temp_rise_wait   (temp_rise_wait),
      .temp_t_eff       (temp_t_eff),
      .temp_hot_thr     (temp_hot_thr),
      .temp_hot_thr_next(temp_hot_thr_next),
      .temp_pro_thr     (temp_pro_thr)
  );

  // ==========================================================================
  // Inputs
  // ==========================================================================

  reg started;
  initial started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) assume (rst_n == started);

  // ==========================================================================
  // Synchronizer
  // ==========================================================================

  // Two stages of the pin, the older in bits 5:3
  reg [5:0] sync_stages;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sync_stages <= 6'd0;
    else sync_stages <= {sync_stages[2:0], temp_code};
  end

  always @(posedge clk) begin
    if (rst_n) begin
      temp_sync_two_flops : assert property (dut.temp_code_sync == sync_stages[5:3]);
      temp_range_gray : assert property ((dut.temp_range_sync ^ (dut.temp_range_sync >> 1)) ==
                                         sync_stages[5:3]);
    end
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================

  // The bound checker uod_temp_fv_sva holds the properties and the history
  // that the cover points read.
  wire             hist_valid = dut.u_temp_fv_sva.hist_valid;
  wire             live_valid = dut.u_temp_fv_sva.live_valid;
  wire             quiet_prev = dut.u_temp_fv_sva.quiet_prev;
  wire             rise_long_prev = dut.u_temp_fv_sva.rise_long_prev;
  wire             floor_raised = dut.u_temp_fv_sva.ref_floor_raised;
  wire             window_raised = dut.u_temp_fv_sva.ref_window_raised;
  wire [      2:0] acc_prev = dut.u_temp_fv_sva.acc_prev;
  wire [CNT_W-1:0] hot_prev = dut.u_temp_fv_sva.hot_prev;

  always @(posedge clk) begin
    if (rst_n) begin
      cover_accept_hot_range : cover property (temp_range_acc == 3'd7 && acc_prev != 3'd7);
      cover_rise_waited : cover property (rise_long_prev && temp_hot_thr > hot_prev);
      cover_lower_busy : cover property (!quiet_prev && live_valid && temp_hot_thr < hot_prev);
      cover_rise_after_lowering :
      cover property (temp_rise_wait && !alert && mit_pending == 32'd0 && temp_hot_thr < hot_prev);
      cover_rise_held_by_update :
      cover property (temp_rise_wait && !alert && mit_pending == 32'd0 && temp_hot_thr >= hot_prev &&
                      mit_upd_s2);
      cover_floor_raised : cover property (hist_valid && floor_raised);
      cover_window_raised : cover property (hist_valid && window_raised);
      cover_pro_zero : cover property (hist_valid && dut.temp_cand_pro_s2 == 11'd0);
    end
  end

endmodule
