// ============================================================================
// uod_temp.v : temperature range filter and scaled thresholds
// ============================================================================

module uod_temp (
    input wire clk,
    input wire rst_n,

    // Sensor range, Gray code, asynchronous to clk
    input wire [2:0] temp_code,

    // Registers
    input wire        reg_temp_force,
    input wire [ 2:0] reg_temp_range,
    input wire [31:0] reg_temp_scale,
    input wire [10:0] reg_mit_thr,
    input wire [10:0] reg_mit_pthr,
    input wire        reg_mit_radius2,

    // Mitigation state
    input wire        alert,
    input wire [31:0] mit_pending,
    input wire        mit_upd_s2,

    // Ranges and thresholds
    output wire [ 2:0] temp_range_acc,
    output wire [ 2:0] temp_range_use,
    output wire        temp_rise_wait,
    output wire [10:0] temp_t_eff,
    output wire [10:0] temp_hot_thr,
    output wire [10:0] temp_hot_thr_next,
    output wire [10:0] temp_pro_thr
);

  /* verilator lint_off UNUSEDPARAM */
  `include "uod_geom.vh"
  `include "uod_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer RANGE_W = 3;
  localparam integer SCALE_W = 4;
  localparam integer FACTOR_W = SCALE_W + 1;
  localparam integer THR_W = UOD_CNT_W;

  // The factor s+1 is at most 16, so a product never reaches bit THR_W+SCALE_W.
  localparam integer PROD_W = THR_W + SCALE_W;

  // Window difference with room for its sign
  localparam integer DIFF_W = THR_W + 2;

  // Filter length in cycles of the synchronized code
  localparam integer FILTER_W = 4;
  localparam [FILTER_W-1:0] FILTER_LAST = 4'd14;
  localparam [FILTER_W-1:0] FILTER_MAX = {FILTER_W{1'b1}};

  // Floor 10 + 4r and margin 2r of the hot threshold
  localparam [THR_W-1:0] FLOOR_RADIUS1 = 11'd14;
  localparam [THR_W-1:0] FLOOR_RADIUS2 = 11'd18;
  localparam [THR_W-1:0] MARGIN_RADIUS1 = 11'd2;
  localparam [THR_W-1:0] MARGIN_RADIUS2 = 11'd4;

  localparam [THR_W-1:0] THR_RESET = {THR_W{1'b1}};
  localparam [THR_W-1:0] THR_ZERO = {THR_W{1'b0}};

  // ==========================================================================
  // Synchronizer, Gray decode and filter
  // ==========================================================================

  wire [RANGE_W-1:0] temp_code_sync;

  uod_sync #(
      .WIDTH(RANGE_W)
  ) u_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .sync_in (temp_code),
      .sync_out(temp_code_sync)
  );

  // Gray decode
  wire [RANGE_W-1:0] temp_range_sync;

  assign temp_range_sync[2] = temp_code_sync[2];
  assign temp_range_sync[1] = temp_code_sync[2] ^ temp_code_sync[1];
  assign temp_range_sync[0] = temp_code_sync[2] ^ temp_code_sync[1] ^ temp_code_sync[0];

  // temp_seen is the range being counted and temp_held the cycles it has been
  // held before the current one.
  reg  [ RANGE_W-1:0] temp_seen;
  reg  [FILTER_W-1:0] temp_held;
  reg  [ RANGE_W-1:0] temp_accepted;

  wire                temp_same = temp_range_sync == temp_seen;
  wire                temp_settle = temp_same & (temp_held == FILTER_LAST);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      temp_seen     <= {RANGE_W{1'b0}};
      temp_held     <= {FILTER_W{1'b0}};
      temp_accepted <= {RANGE_W{1'b0}};
    end else begin
      if (!temp_same) begin
        temp_seen <= temp_range_sync;
        temp_held <= {FILTER_W{1'b0}};
      end else if (temp_held != FILTER_MAX) begin
        temp_held <= temp_held + 1'b1;
      end
      if (temp_settle) temp_accepted <= temp_range_sync;
    end
  end

  assign temp_range_acc = temp_accepted;

  // ==========================================================================
  // Range select and products (stage 1)
  // ==========================================================================

  assign temp_range_use = reg_temp_force ? reg_temp_range : temp_accepted;

  wire [SCALE_W-1:0] temp_scale_s0 = reg_temp_scale[temp_range_use*SCALE_W+:SCALE_W];
  wire [FACTOR_W-1:0] temp_factor_s0 = {1'b0, temp_scale_s0} + 1'b1;
  wire [THR_W-1:0] temp_margin_s0 = reg_mit_radius2 ? MARGIN_RADIUS2 : MARGIN_RADIUS1;

  wire [  DIFF_W-1:0] temp_diff_s0 = {2'b00, reg_mit_thr} - {2'b00, reg_mit_pthr} -
      {2'b00, temp_margin_s0};
  wire [THR_W-1:0] temp_window_s0 = temp_diff_s0[DIFF_W-1] ? THR_ZERO : temp_diff_s0[THR_W-1:0];

  wire [PROD_W-1:0] temp_thr_prod_s0 = reg_mit_thr * temp_factor_s0;
  wire [PROD_W-1:0] temp_win_prod_s0 = temp_window_s0 * temp_factor_s0;

  // A difference that is not negative is below 2048, so bit THR_W is clear,
  // and the threshold's product is kept only as its quotient.
  wire unused_bits = ^{temp_diff_s0[THR_W], temp_thr_prod_s0[SCALE_W-1:0]};

  reg temp_valid_s1;
  reg [THR_W-1:0] temp_thr_scaled_s1;
  reg [PROD_W-1:0] temp_win_prod_s1;
  reg temp_radius2_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      temp_valid_s1      <= 1'b0;
      temp_thr_scaled_s1 <= {THR_W{1'b0}};
      temp_win_prod_s1   <= {PROD_W{1'b0}};
      temp_radius2_s1    <= 1'b0;
    end else begin
      temp_valid_s1      <= 1'b1;
      temp_thr_scaled_s1 <= temp_thr_prod_s0[PROD_W-1:SCALE_W];
      temp_win_prod_s1   <= temp_win_prod_s0;
      temp_radius2_s1    <= reg_mit_radius2;
    end
  end

  // ==========================================================================
  // Candidate set (stage 2)
  // ==========================================================================

  wire [THR_W-1:0] temp_win_floor_s1 = temp_win_prod_s1[PROD_W-1:SCALE_W];

  // A window of at least 1 keeps at least 1 after scaling.
  wire temp_win_raise_s1 = (temp_win_floor_s1 == THR_ZERO) & (|temp_win_prod_s1[SCALE_W-1:0]);
  wire [THR_W-1:0] temp_win_scaled_s1 = temp_win_floor_s1 |
      {{(THR_W - 1) {1'b0}}, temp_win_raise_s1};

  wire [THR_W-1:0] temp_floor_s1 = temp_radius2_s1 ? FLOOR_RADIUS2 : FLOOR_RADIUS1;
  wire [THR_W-1:0] temp_margin_s1 = temp_radius2_s1 ? MARGIN_RADIUS2 : MARGIN_RADIUS1;
  wire [THR_W-1:0] temp_t_eff_s1 = (temp_thr_scaled_s1 > temp_floor_s1) ? temp_thr_scaled_s1 :
      temp_floor_s1;
  wire [THR_W-1:0] temp_hot_s1 = temp_t_eff_s1 - temp_margin_s1;
  wire [THR_W-1:0] temp_pro_s1 = (temp_hot_s1 > temp_win_scaled_s1) ?
      temp_hot_s1 - temp_win_scaled_s1 : THR_ZERO;

  reg [THR_W-1:0] temp_cand_t_eff_s2;
  reg [THR_W-1:0] temp_cand_hot_s2;
  reg [THR_W-1:0] temp_cand_pro_s2;

  // The candidate holds the reset set until the products are valid, so the
  // first candidate taken from the registers is the first change after reset.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      temp_cand_t_eff_s2 <= THR_RESET;
      temp_cand_hot_s2   <= THR_RESET;
      temp_cand_pro_s2   <= THR_RESET;
    end else if (temp_valid_s1) begin
      temp_cand_t_eff_s2 <= temp_t_eff_s1;
      temp_cand_hot_s2   <= temp_hot_s1;
      temp_cand_pro_s2   <= temp_pro_s1;
    end
  end

  // ==========================================================================
  // Change rule and set in force
  // ==========================================================================

  reg  [THR_W-1:0] temp_live_t_eff;
  reg  [THR_W-1:0] temp_live_hot;
  reg  [THR_W-1:0] temp_live_pro;
  reg              temp_live_lowered;

  // Kept to one compare and a mux, because the next hot threshold feeds the
  // hot compare of every table entry. Every term of the quiet test is a flop
  // or a gate on flops.
  //
  // A count update in this cycle is compared with the H in force for the
  // alert and the table's insertion, but its entry's hot flag is registered
  // against the next H. A rise applied at its end would leave the alert
  // raised by a row that the raised H makes cold, so a cycle with a count
  // update on either lane is not quiet. The update's own compare is not
  // waited for, because it would lie on the path of the next H.
  wire             temp_lower_s2 = temp_cand_hot_s2 <= temp_live_hot;
  wire             temp_quiet_s2 = ~alert & ~(|mit_pending) & ~temp_live_lowered & ~mit_upd_s2;
  wire             temp_apply_s2 = temp_lower_s2 | temp_quiet_s2;

  assign temp_hot_thr_next = temp_apply_s2 ? temp_cand_hot_s2 : temp_live_hot;

  // The alert and MIT_PEND are registered from the hot flags, so they show the
  // rows that a lowering makes hot one cycle late. The first cycle of a lower
  // H is therefore not quiet. A rise or an equal H leaves no such gap.
  wire temp_drop_s2 = temp_cand_hot_s2 < temp_live_hot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      temp_live_t_eff   <= THR_RESET;
      temp_live_hot     <= THR_RESET;
      temp_live_pro     <= THR_RESET;
      temp_live_lowered <= 1'b0;
    end else begin
      temp_live_lowered <= temp_drop_s2;
      if (temp_apply_s2) begin
        temp_live_t_eff <= temp_cand_t_eff_s2;
        temp_live_hot   <= temp_cand_hot_s2;
        temp_live_pro   <= temp_cand_pro_s2;
      end
    end
  end

  assign temp_rise_wait = ~temp_lower_s2;
  assign temp_t_eff     = temp_live_t_eff;
  assign temp_hot_thr   = temp_live_hot;
  assign temp_pro_thr   = temp_live_pro;

endmodule
