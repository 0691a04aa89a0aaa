// ============================================================================
// uod_ref_laneb_fv.sv : lane B arbiter proof harness
// ============================================================================

module uod_ref_laneb_fv (
    input logic         clk,
    input logic         rst_n,
    input logic         row_init_done,
    input logic         reg_ref_init_short,
    input logic [  3:0] reg_ref_init_k,
    input logic [ 31:0] ref_refresh_need,
    input logic [ 31:0] mit_pending,
    input logic [ 31:0] mit_holder_full,
    input logic [ 31:0] mit_proact,
    input logic [447:0] ref_group_pointer_flat,
    input logic         mit_lb_req,
    input logic [  2:0] mit_lb_op,
    input logic [  4:0] mit_lb_bank,
    input logic [ 17:0] mit_lb_prow,
    input logic         mit_lb_reset,
    input logic         ecs_lb_req,
    input logic [  2:0] ecs_lb_op,
    input logic [  4:0] ecs_lb_bank,
    input logic [ 17:0] ecs_lb_prow,
    input logic         bist_active,
    input logic         bist_lb_req,
    input logic [  2:0] bist_lb_op,
    input logic [  4:0] bist_lb_bank,
    input logic [ 17:0] bist_lb_prow
);

  wire        ref_init_done;
  wire        ref_lb_refresh_gnt;
  wire [ 4:0] ref_lb_refresh_gnt_bank;
  wire        ref_lb_mit_gnt;
  wire        ref_lb_ecs_gnt;
  wire        ref_lb_bist_gnt;
  wire        arr_b_valid;
  wire [ 2:0] arr_b_op;
  wire [ 4:0] arr_b_bank;
  wire [17:0] arr_b_prow;
  wire        ref_lb_reset;

  uod_ref_laneb dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .row_init_done          (row_init_done),
      .reg_ref_init_short     (reg_ref_init_short),
      .reg_ref_init_k         (reg_ref_init_k),
      .ref_init_done          (ref_init_done),
      .ref_refresh_need       (ref_refresh_need),
      .mit_pending            (mit_pending),
      .mit_held               (mit_holder_full),
      .mit_proact             (mit_proact),
      .ref_group_pointer_flat (ref_group_pointer_flat),
      .ref_lb_refresh_gnt     (ref_lb_refresh_gnt),
      .ref_lb_refresh_gnt_bank(ref_lb_refresh_gnt_bank),
      .mit_lb_req             (mit_lb_req),
      .mit_lb_op              (mit_lb_op),
      .mit_lb_bank            (mit_lb_bank),
      .mit_lb_prow            (mit_lb_prow),
      .mit_lb_reset           (mit_lb_reset),
      .ref_lb_mit_gnt         (ref_lb_mit_gnt),
      .ecs_lb_req             (ecs_lb_req),
      .ecs_lb_op              (ecs_lb_op),
      .ecs_lb_bank            (ecs_lb_bank),
      .ecs_lb_prow            (ecs_lb_prow),
      .ref_lb_ecs_gnt         (ref_lb_ecs_gnt),
      .bist_active            (bist_active),
      .bist_lb_req            (bist_lb_req),
      .bist_lb_op             (bist_lb_op),
      .bist_lb_bank           (bist_lb_bank),
      .bist_lb_prow           (bist_lb_prow),
      .ref_lb_bist_gnt        (ref_lb_bist_gnt),
      .arr_b_valid            (arr_b_valid),
      .arr_b_op               (arr_b_op),
      .arr_b_bank             (arr_b_bank),
      .arr_b_prow             (arr_b_prow),
      .ref_lb_reset           (ref_lb_reset)
  );

  // ==========================================================================
  // Inputs
  // ==========================================================================

  reg started;
  initial started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) assume (rst_n == started);

  // Requesters hold a request with its operation until the grant
  reg       mit_held;
  reg       ecs_held;
  reg       bist_held;
  reg [2:0] mit_op_held;
  reg [4:0] mit_bank_held;
  reg [2:0] ecs_op_held;
  reg [4:0] ecs_bank_held;
  reg [2:0] bist_op_held;
  reg [4:0] bist_bank_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mit_held       <= 1'b0;
      ecs_held       <= 1'b0;
      bist_held      <= 1'b0;
      mit_op_held    <= 3'd0;
      mit_bank_held  <= 5'd0;
      ecs_op_held    <= 3'd0;
      ecs_bank_held  <= 5'd0;
      bist_op_held   <= 3'd0;
      bist_bank_held <= 5'd0;
    end else begin
      mit_held       <= mit_lb_req && !ref_lb_mit_gnt;
      ecs_held       <= ecs_lb_req && !ref_lb_ecs_gnt;
      bist_held      <= bist_lb_req && !ref_lb_bist_gnt;
      mit_op_held    <= mit_lb_op;
      mit_bank_held  <= mit_lb_bank;
      ecs_op_held    <= ecs_lb_op;
      ecs_bank_held  <= ecs_lb_bank;
      bist_op_held   <= bist_lb_op;
      bist_bank_held <= bist_lb_bank;
    end
  end

  // The march asks only inside the period, and the period never ends with a
  // march request waiting
  always @(*) begin
    if (rst_n) begin
      assume (!mit_held || (mit_lb_req && mit_lb_op == mit_op_held && mit_lb_bank == mit_bank_held));
      assume (!ecs_held || (ecs_lb_req && ecs_lb_op == ecs_op_held && ecs_lb_bank == ecs_bank_held));
      assume (!bist_held || (bist_lb_req && bist_lb_op == bist_op_held
          && bist_lb_bank == bist_bank_held));
      assume (!bist_lb_req || bist_active);
    end
  end

  // ==========================================================================
  // Waiting cycles of each held request
  // ==========================================================================

  // Outside the period only. Inside it mitigation and the march never lose
  // two grants in a row to each other.
  reg [1:0] mit_wait;
  reg [1:0] ecs_wait;
  reg [1:0] mit_lost;
  reg [1:0] bist_lost;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mit_wait  <= 2'd0;
      ecs_wait  <= 2'd0;
      mit_lost  <= 2'd0;
      bist_lost <= 2'd0;
    end else begin
      mit_wait <= (mit_lb_req && !ref_lb_mit_gnt && !bist_active) ? mit_wait + 2'd1 : 2'd0;
      ecs_wait <= (ecs_lb_req && !ref_lb_ecs_gnt && !bist_active) ? ecs_wait + 2'd1 : 2'd0;
      if (!bist_active || !mit_lb_req || ref_lb_mit_gnt) mit_lost <= 2'd0;
      else if (ref_lb_bist_gnt && mit_lost != 2'd3) mit_lost <= mit_lost + 2'd1;
      if (!bist_active || !bist_lb_req || ref_lb_bist_gnt) bist_lost <= 2'd0;
      else if (ref_lb_mit_gnt && bist_lost != 2'd3) bist_lost <= bist_lost + 2'd1;
    end
  end

  // ==========================================================================
  // Refresh order
  // ==========================================================================

  // A loaded request names the lowest bank of the first group that has a
  // candidate: pending work, a held request, a proactive candidate, the rest
  reg         order_check;
  reg         order_held;
  reg  [31:0] order_group;
  wire [31:0] order_below;

  assign order_below = (32'd1 << dut.ref_refresh_bank) - 32'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_check <= 1'b0;
      order_held  <= 1'b0;
      order_group <= 32'd0;
    end else begin
      order_check <= dut.ref_refresh_load && (dut.ref_refresh_candidate != 32'd0);
      order_held  <= (dut.ref_refresh_candidate & mit_pending) == 32'd0
          && (dut.ref_refresh_candidate & mit_holder_full) != 32'd0;
      if ((dut.ref_refresh_candidate & mit_pending) != 32'd0) begin
        order_group <= dut.ref_refresh_candidate & mit_pending;
      end else if ((dut.ref_refresh_candidate & mit_holder_full) != 32'd0) begin
        order_group <= dut.ref_refresh_candidate & mit_holder_full;
      end else if ((dut.ref_refresh_candidate & mit_proact) != 32'd0) begin
        order_group <= dut.ref_refresh_candidate & mit_proact;
      end else begin
        order_group <= dut.ref_refresh_candidate;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  wire [3:0] grants = {dut.ref_engine_gnt, ref_lb_mit_gnt, ref_lb_ecs_gnt, ref_lb_bist_gnt};

  always @(posedge clk) begin
    if (rst_n) begin
      laneb_one_grant : assert property ((grants & (grants - 4'd1)) == 4'd0);
      laneb_mit_gnt_requested : assert property (!ref_lb_mit_gnt || mit_lb_req);
      laneb_ecs_gnt_requested : assert property (!ref_lb_ecs_gnt || ecs_lb_req);
      laneb_bist_gnt_requested : assert property (!ref_lb_bist_gnt || bist_lb_req);
      laneb_mit_served :
      assert property (!(mit_lb_req && !ref_lb_mit_gnt && mit_wait == 2'd2 && !bist_active));
      laneb_ecs_served :
      assert property (!(ecs_lb_req && !ref_lb_ecs_gnt && ecs_wait == 2'd2 && !bist_active));
      laneb_no_idle :
      assert property (!(mit_lb_req || ecs_lb_req || bist_lb_req) || (grants != 4'd0));
      laneb_engine_first :
      assert property (!(bist_active && dut.ref_engine_req && !dut.ref_engine_gnt));
      laneb_share : assert property (mit_lost <= 2'd1 && bist_lost <= 2'd1);
      laneb_refresh_order :
      assert property (!order_check ||
          (order_group[dut.ref_refresh_bank] && (order_group & order_below) == 32'd0));
    end
  end

  // Both requesters wait their longest while the engine also requests
  always @(posedge clk) begin
    if (rst_n) begin
      cover_mit_waits_two : cover property (mit_lb_req && ref_lb_mit_gnt && mit_wait == 2'd2);
      cover_ecs_waits_two : cover property (ecs_lb_req && ref_lb_ecs_gnt && ecs_wait == 2'd2);
      cover_bist_after_mit : cover property (bist_active && ref_lb_bist_gnt && mit_lb_req);
      cover_mit_after_bist : cover property (bist_active && ref_lb_mit_gnt && bist_lb_req);
      cover_held_first :
      cover property (order_check && order_held && dut.ref_refresh_bank == 5'd31);
    end
  end

endmodule
