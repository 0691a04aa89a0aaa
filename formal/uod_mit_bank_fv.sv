// ============================================================================
// uod_mit_bank_fv.sv : NRR request holder proof harness
// ============================================================================

module uod_mit_bank_fv (
    input logic        clk,
    input logic        rst_n,
    input logic [10:0] mit_threshold_next,
    input logic [10:0] mit_pro_threshold,
    input logic        reg_mit_radius2,
    input logic        mit_valid_s0,
    input logic [17:0] mit_prow_s0,
    input logic        mit_valid_s2,
    input logic        mit_lane_b_s2,
    input logic [17:0] mit_prow_s2,
    input logic [10:0] mit_a_count_s2,
    input logic [10:0] mit_b_count_s2,
    input logic        mit_hot_s2,
    input logic        mit_reset_s2,
    input logic        mit_hit_s2,
    input logic [ 4:0] mit_index_s2,
    input logic        mit_same_row_s2,
    input logic        mit_go,
    input logic [ 2:0] mit_go_kind,
    input logic        mit_nrr_load,
    input logic [17:0] mit_nrr_load_prow,
    input logic        mit_nrr_close,
    input logic        mit_op_grant,
    input logic        mit_op_skip
);

  localparam integer CNT_W = 11;
  localparam integer ROW_W = 18;

  // ==========================================================================
  // Hot threshold register
  // ==========================================================================

  // As in uod_temp, the threshold in force is a register of its next value
  // and both reset to 2047.
  reg [CNT_W-1:0] mit_threshold;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) mit_threshold <= {CNT_W{1'b1}};
    else mit_threshold <= mit_threshold_next;
  end

  wire             mit_hit_s0;
  wire [      4:0] mit_index_s0;
  wire [CNT_W-1:0] mit_count_s0;
  wire             mit_overflow_s2;
  wire             mit_held;
  wire             mit_nrr_drop;
  wire             mit_op_ready;
  wire [      2:0] mit_op_index;
  wire             mit_op_pre;
  wire [ROW_W-1:0] mit_step_prow;
  wire             mit_step_busy;
  wire             mit_hot_any;
  wire             mit_pending;
  wire             mit_proact;
  wire             mit_any;

  uod_mit_bank dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .mit_threshold     (mit_threshold),
      .mit_threshold_next(mit_threshold_next),
      .mit_pro_threshold (mit_pro_threshold),
      .mit_valid_s0      (mit_valid_s0),
      .mit_prow_s0       (mit_prow_s0),
      .mit_hit_s0        (mit_hit_s0),
      .mit_index_s0      (mit_index_s0),
      .mit_count_s0      (mit_count_s0),
      .mit_valid_s2      (mit_valid_s2),
      .mit_lane_b_s2     (mit_lane_b_s2),
      .mit_prow_s2       (mit_prow_s2),
      .mit_a_count_s2    (mit_a_count_s2),
      .mit_b_count_s2    (mit_b_count_s2),
      .mit_hot_s2        (mit_hot_s2),
      .mit_reset_s2      (mit_reset_s2),
      .mit_hit_s2        (mit_hit_s2),
      .mit_index_s2      (mit_index_s2),
      .mit_same_row_s2   (mit_same_row_s2),
      .mit_overflow_s2   (mit_overflow_s2),
      .mit_go            (mit_go),
      .mit_go_kind       (mit_go_kind),
      .mit_go_radius2    (reg_mit_radius2),
      .mit_nrr_load      (mit_nrr_load),
      .mit_nrr_load_prow (mit_nrr_load_prow),
      .mit_nrr_close     (mit_nrr_close),
      .mit_held          (mit_held),
      .mit_nrr_drop      (mit_nrr_drop),
      .mit_op_ready      (mit_op_ready),
      .mit_op_index      (mit_op_index),
      .mit_op_pre        (mit_op_pre),
      .mit_step_prow     (mit_step_prow),
      .mit_op_grant      (mit_op_grant),
      .mit_op_skip       (mit_op_skip),
      .mit_step_busy     (mit_step_busy),
      .mit_hot_any       (mit_hot_any),
      .mit_pending       (mit_pending),
      .mit_proact        (mit_proact),
      .mit_any           (mit_any)
  );

  // ==========================================================================
  // Inputs
  // ==========================================================================

  reg started;
  initial started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) assume (rst_n == started);

  // The change rule of uod_temp: the hot threshold never rises after a cycle
  // in which the bank had pending work, nor in the cycle after a lowering
  reg mit_threshold_lowered;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) mit_threshold_lowered <= 1'b0;
    else mit_threshold_lowered <= mit_threshold_next < mit_threshold;
  end

  always @(*) begin
    if (rst_n) assume (!mit_pending || mit_threshold_next <= mit_threshold);
    if (rst_n) assume (!mit_threshold_lowered || mit_threshold_next <= mit_threshold);
  end

  // ==========================================================================
  // Induction helpers
  // ==========================================================================

  // The k-induction needs the shadow state of the checker tied to the unit's
  // registers. These are proved like the properties.
  localparam [2:0] STATE_SELECT1 = 3'd1;
  localparam [2:0] STATE_SELECT2 = 3'd2;
  localparam [2:0] STATE_DONE = 3'd4;
  localparam [2:0] KIND_NRR = 3'd3;

  wire             slot_open = dut.u_bank_fv_sva.slot_open;
  wire             nrr_out = dut.u_bank_fv_sva.nrr_out;
  wire [ROW_W-1:0] nrr_row = dut.u_bank_fv_sva.nrr_row;
  wire [ROW_W-1:0] held_row = dut.u_bank_fv_sva.held_row;
  wire [ROW_W-1:0] end_row_d1 = dut.u_bank_fv_sva.end_row_d1;
  wire             go_d1 = dut.u_bank_fv_sva.go_d1;
  wire             go_d2 = dut.u_bank_fv_sva.go_d2;
  wire             choice_d1 = dut.u_bank_fv_sva.choice_d1;
  wire [      2:0] kind_d1 = dut.u_bank_fv_sva.kind_d1;
  wire [      2:0] kind_d2 = dut.u_bank_fv_sva.kind_d2;
  wire [      2:0] kind_d3 = dut.u_bank_fv_sva.kind_d3;
  wire [      1:0] nrr_steps = dut.u_bank_fv_sva.nrr_steps;
  wire             nrr_go_d1 = go_d1 && kind_d1 == KIND_NRR;
  wire             nrr_go_d2 = go_d2 && kind_d2 == KIND_NRR;
  wire             nrr_go_d3 = choice_d1 && kind_d3 == KIND_NRR;

  always @(posedge clk) begin
    if (rst_n) begin
      helper_state : assert property (dut.mit_step_state <= STATE_DONE);
      helper_select1 : assert property (go_d1 == (dut.mit_step_state == STATE_SELECT1));
      helper_select2 : assert property (go_d2 == (dut.mit_step_state == STATE_SELECT2));
      helper_kind1 : assert property (!go_d1 || dut.mit_step_kind == kind_d1);
      helper_kind2 : assert property (!go_d2 || dut.mit_step_kind == kind_d2);
      helper_after_choice : assert property (!choice_d1 || dut.mit_step_state != STATE_SELECT1);
      helper_nrr_valid : assert property (nrr_out == dut.mit_nrr_valid);
      helper_nrr_row : assert property (!nrr_out || dut.mit_nrr_prow == nrr_row);
      helper_nrr_slot : assert property (nrr_out == (slot_open || nrr_go_d1 || nrr_go_d2));
      helper_held_row :
      assert property (!mit_held || dut.mit_held_prow ==
                                         (dut.u_bank_fv_sva.end_d1 &&
                                          dut.u_bank_fv_sva.held_rise ? end_row_d1 : held_row));
      helper_one_go :
      assert property (nrr_steps == 2'd0 || !(slot_open || nrr_go_d1 || nrr_go_d2 || nrr_go_d3));
    end
  end

  // ==========================================================================
  // Count updates around the choice
  // ==========================================================================

  // A host ACT reaches the bank no later than the cycle of the slot's
  // earliest go, and the bank's own activations end with its last job, so no
  // count update arrives in the two cycles after a go.
  always @(*) begin
    if (rst_n) assume (!mit_valid_s2 || !(go_d1 || go_d2));
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================

  // The bound checker uod_mit_bank_fv_sva holds the properties and the
  // shadow state that the cover points read.
  wire end_seen = dut.u_bank_fv_sva.end_d1;
  wire directed = dut.u_bank_fv_sva.directed;
  wire held_step = dut.u_bank_fv_sva.held_step;
  wire held_rise = dut.u_bank_fv_sva.held_rise;
  wire drop_seen = dut.u_bank_fv_sva.drop_d1;
  wire end_choice = dut.u_bank_fv_sva.end_choice_d1;

  always @(posedge clk) begin
    if (rst_n) begin
      cover_directed : cover property (end_seen && directed);
      cover_held : cover property (end_seen && end_choice && held_rise);
      cover_held_close : cover property (end_seen && !end_choice && held_rise);
      cover_dropped : cover property (end_seen && drop_seen);
      cover_released : cover property (held_step);
    end
  end

endmodule
