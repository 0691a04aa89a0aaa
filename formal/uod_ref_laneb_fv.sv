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
    input logic [447:0] ref_group_pointer_flat,
    input logic         mit_lb_req,
    input logic [  2:0] mit_lb_op,
    input logic [  4:0] mit_lb_bank,
    input logic [ 17:0] mit_lb_prow,
    input logic         mit_lb_reset,
    input logic         ecs_lb_req,
    input logic [  2:0] ecs_lb_op,
    input logic [  4:0] ecs_lb_bank,
    input logic [ 17:0] ecs_lb_prow
);

  wire        ref_init_done;
  wire        ref_lb_refresh_gnt;
  wire [ 4:0] ref_lb_refresh_gnt_bank;
  wire        ref_lb_mit_gnt;
  wire        ref_lb_ecs_gnt;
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
  reg [2:0] mit_op_held;
  reg [4:0] mit_bank_held;
  reg [2:0] ecs_op_held;
  reg [4:0] ecs_bank_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mit_held      <= 1'b0;
      ecs_held      <= 1'b0;
      mit_op_held   <= 3'd0;
      mit_bank_held <= 5'd0;
      ecs_op_held   <= 3'd0;
      ecs_bank_held <= 5'd0;
    end else begin
      mit_held      <= mit_lb_req && !ref_lb_mit_gnt;
      ecs_held      <= ecs_lb_req && !ref_lb_ecs_gnt;
      mit_op_held   <= mit_lb_op;
      mit_bank_held <= mit_lb_bank;
      ecs_op_held   <= ecs_lb_op;
      ecs_bank_held <= ecs_lb_bank;
    end
  end

  always @(*) begin
    if (rst_n) begin
      assume (!mit_held || (mit_lb_req && mit_lb_op == mit_op_held && mit_lb_bank == mit_bank_held));
      assume (!ecs_held || (ecs_lb_req && ecs_lb_op == ecs_op_held && ecs_lb_bank == ecs_bank_held));
    end
  end

  // ==========================================================================
  // Waiting cycles of each held request
  // ==========================================================================

  reg [1:0] mit_wait;
  reg [1:0] ecs_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mit_wait <= 2'd0;
      ecs_wait <= 2'd0;
    end else begin
      mit_wait <= (mit_lb_req && !ref_lb_mit_gnt) ? mit_wait + 2'd1 : 2'd0;
      ecs_wait <= (ecs_lb_req && !ref_lb_ecs_gnt) ? ecs_wait + 2'd1 : 2'd0;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  wire [2:0] grants = {dut.ref_engine_gnt, ref_lb_mit_gnt, ref_lb_ecs_gnt};

  always @(posedge clk) begin
    if (rst_n) begin
      laneb_one_grant : assert property ((grants & (grants - 3'd1)) == 3'd0);
      laneb_mit_gnt_requested : assert property (!ref_lb_mit_gnt || mit_lb_req);
      laneb_ecs_gnt_requested : assert property (!ref_lb_ecs_gnt || ecs_lb_req);
      laneb_mit_served : assert property (!(mit_lb_req && !ref_lb_mit_gnt && mit_wait == 2'd2));
      laneb_ecs_served : assert property (!(ecs_lb_req && !ref_lb_ecs_gnt && ecs_wait == 2'd2));
      laneb_no_idle : assert property (!(mit_lb_req || ecs_lb_req) || (grants != 3'd0));
    end
  end

  // Both requesters wait their longest while the engine also requests
  always @(posedge clk) begin
    if (rst_n) begin
      cover_mit_waits_two : cover property (mit_lb_req && ref_lb_mit_gnt && mit_wait == 2'd2);
      cover_ecs_waits_two : cover property (ecs_lb_req && ref_lb_ecs_gnt && ecs_wait == 2'd2);
    end
  end

endmodule
