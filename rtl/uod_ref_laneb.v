// ============================================================================
// uod_ref_laneb.v : refresh engine, counter sweep and lane B arbiter
// ============================================================================

module uod_ref_laneb (
    input wire clk,
    input wire rst_n,

    // Counter initialization sweep
    input  wire       row_init_done,
    input  wire       reg_ref_init_short,
    input  wire [3:0] reg_ref_init_k,
    output reg        ref_init_done,

    // Refresh jobs
    input  wire [ 31:0] slot_ref_need,
    input  wire [ 31:0] mit_pending,
    input  wire [447:0] group_ptr,
    output wire         lb_ref_gnt,
    output wire [  4:0] lb_ref_gnt_bank,

    // Mitigation requests
    input  wire        mit_lb_req,
    input  wire [ 2:0] mit_lb_op,
    input  wire [ 4:0] mit_lb_bank,
    input  wire [17:0] mit_lb_prow,
    input  wire        mit_lb_reset,
    output wire        ref_lb_mit_gnt,

    // ECS requests
    input  wire        ecs_lb_req,
    input  wire [ 2:0] ecs_lb_op,
    input  wire [ 4:0] ecs_lb_bank,
    input  wire [17:0] ecs_lb_prow,
    output wire        ref_lb_ecs_gnt,

    // Array lane B
    output reg        arr_b_valid,
    output reg [ 2:0] arr_b_op,
    output reg [ 4:0] arr_b_bank,
    output reg [17:0] arr_b_prow,
    output reg        ref_lb_reset
);

  /* verilator lint_off UNUSEDPARAM */
  `include "uod_geom.vh"
  `include "uod_ops.vh"
  `include "uod_timing.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer OP_W = 3;
  localparam integer DRAIN_W = 5;
  localparam [DRAIN_W-1:0] DRAIN_LEN = UOD_ARR_TREF[DRAIN_W-1:0];
  localparam [UOD_GROUP_W-1:0] SPARE_GROUP = UOD_SPARE_GROUP[UOD_GROUP_W-1:0];
  localparam [UOD_GROUP_W-1:0] LAST_NORMAL = SPARE_GROUP - 14'd1;
  localparam integer LAST_BANK_INDEX = UOD_NUM_BANKS - 1;
  localparam [UOD_BANK_W-1:0] LAST_BANK = LAST_BANK_INDEX[UOD_BANK_W-1:0];

  // Sweep states
  localparam [1:0] INIT_WAIT = 2'd0;
  localparam [1:0] INIT_SWEEP = 2'd1;
  localparam [1:0] INIT_DRAIN = 2'd2;
  localparam [1:0] INIT_DONE = 2'd3;

  // Requesters, also the round-robin pointer values
  localparam [1:0] RQ_ENGINE = 2'd0;
  localparam [1:0] RQ_MIT = 2'd1;
  localparam [1:0] RQ_ECS = 2'd2;

  function [UOD_BANK_W-1:0] lowest_bank;
    input [UOD_NUM_BANKS-1:0] vec;
    integer k;
    begin
      lowest_bank = {UOD_BANK_W{1'b0}};
      for (k = UOD_NUM_BANKS - 1; k >= 0; k = k - 1) begin
        if (vec[k]) lowest_bank = k[UOD_BANK_W-1:0];
      end
    end
  endfunction

  // ==========================================================================
  // Counter initialization sweep
  // ==========================================================================

  reg  [            1:0] init_state;
  reg  [ UOD_BANK_W-1:0] sweep_bank;
  reg  [UOD_GROUP_W-1:0] sweep_group;
  reg  [UOD_GROUP_W-1:0] sweep_last;
  reg  [    DRAIN_W-1:0] drain_count;
  wire                   sweeping;
  wire                   engine_gnt;
  wire [UOD_GROUP_W-1:0] short_last;

  assign sweeping = (init_state == INIT_SWEEP);
  assign short_last = (reg_ref_init_k >= 4'd13) ? LAST_NORMAL
      : ({{(UOD_GROUP_W - 1) {1'b0}}, 1'b1} << reg_ref_init_k) - 14'd1;

  // Groups run in the outer loop and banks in the inner one, so a bank sees
  // one REFCLR every 32 lane B cycles, above UOD_ARR_TREF. The done flag waits
  // out the last REFCLR so that the first host ACT finds its bank ready.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_state    <= INIT_WAIT;
      sweep_bank    <= {UOD_BANK_W{1'b0}};
      sweep_group   <= {UOD_GROUP_W{1'b0}};
      sweep_last    <= LAST_NORMAL;
      drain_count   <= DRAIN_LEN;
      ref_init_done <= 1'b0;
    end else begin
      case (init_state)
        INIT_WAIT: begin
          if (row_init_done) begin
            init_state  <= INIT_SWEEP;
            sweep_bank  <= {UOD_BANK_W{1'b0}};
            sweep_group <= {UOD_GROUP_W{1'b0}};
            sweep_last  <= reg_ref_init_short ? short_last : LAST_NORMAL;
          end
        end
        INIT_SWEEP: begin
          if (engine_gnt) begin
            sweep_bank <= sweep_bank + 5'd1;
            if (sweep_bank == LAST_BANK) begin
              if (sweep_group == SPARE_GROUP) begin
                init_state  <= INIT_DRAIN;
                drain_count <= DRAIN_LEN;
              end else if (sweep_group == sweep_last) begin
                sweep_group <= SPARE_GROUP;
              end else begin
                sweep_group <= sweep_group + 14'd1;
              end
            end
          end
        end
        INIT_DRAIN: begin
          if (drain_count == {DRAIN_W{1'b0}}) begin
            init_state    <= INIT_DONE;
            ref_init_done <= 1'b1;
          end else begin
            drain_count <= drain_count - 5'd1;
          end
        end
        default: init_state <= INIT_DONE;
      endcase
    end
  end

  // ==========================================================================
  // Refresh engine
  // ==========================================================================

  // The engine holds one registered refresh request. Banks with pending
  // mitigation work go first so their steps can start early in the slot.
  reg                      refresh_req;
  reg  [   UOD_BANK_W-1:0] refresh_bank;
  wire [UOD_NUM_BANKS-1:0] refresh_cand;
  wire [UOD_NUM_BANKS-1:0] refresh_first;
  wire                     refresh_load;

  assign refresh_cand = slot_ref_need
      & ~(({{(UOD_NUM_BANKS-1){1'b0}}, refresh_req}) << refresh_bank);
  assign refresh_first = refresh_cand & mit_pending;
  assign refresh_load = ~refresh_req | (engine_gnt & ~sweeping);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refresh_req  <= 1'b0;
      refresh_bank <= {UOD_BANK_W{1'b0}};
    end else if (refresh_load) begin
      refresh_req <= (init_state == INIT_DONE) & (|refresh_cand);
      if (|refresh_cand) begin
        refresh_bank <= (|refresh_first) ? lowest_bank(refresh_first) : lowest_bank(refresh_cand);
      end
    end
  end

  wire                   engine_req;
  wire [       OP_W-1:0] engine_op;
  wire [ UOD_BANK_W-1:0] engine_bank;
  wire [UOD_GROUP_W-1:0] engine_group;

  assign engine_req = sweeping | refresh_req;
  assign engine_op = sweeping ? UOD_AOP_REFCLR : UOD_AOP_REF;
  assign engine_bank = sweeping ? sweep_bank : refresh_bank;
  assign engine_group = sweeping ? sweep_group : group_ptr[refresh_bank*UOD_GROUP_W+:UOD_GROUP_W];

  assign lb_ref_gnt = engine_gnt & ~sweeping;
  assign lb_ref_gnt_bank = refresh_bank;

  // ==========================================================================
  // Round-robin arbiter
  // ==========================================================================

  reg [1:0] last_gnt;
  reg       gnt_engine;
  reg       gnt_mit;
  reg       gnt_ecs;

  always @* begin
    gnt_engine = 1'b0;
    gnt_mit    = 1'b0;
    gnt_ecs    = 1'b0;
    case (last_gnt)
      RQ_ENGINE: begin
        if (mit_lb_req) gnt_mit = 1'b1;
        else if (ecs_lb_req) gnt_ecs = 1'b1;
        else if (engine_req) gnt_engine = 1'b1;
      end
      RQ_MIT: begin
        if (ecs_lb_req) gnt_ecs = 1'b1;
        else if (engine_req) gnt_engine = 1'b1;
        else if (mit_lb_req) gnt_mit = 1'b1;
      end
      default: begin
        if (engine_req) gnt_engine = 1'b1;
        else if (mit_lb_req) gnt_mit = 1'b1;
        else if (ecs_lb_req) gnt_ecs = 1'b1;
      end
    endcase
  end

  assign engine_gnt     = gnt_engine;
  assign ref_lb_mit_gnt = gnt_mit;
  assign ref_lb_ecs_gnt = gnt_ecs;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_gnt <= RQ_ECS;
    end else if (gnt_engine) begin
      last_gnt <= RQ_ENGINE;
    end else if (gnt_mit) begin
      last_gnt <= RQ_MIT;
    end else if (gnt_ecs) begin
      last_gnt <= RQ_ECS;
    end
  end

  // ==========================================================================
  // Lane B driver
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arr_b_valid  <= 1'b0;
      arr_b_op     <= UOD_AOP_ACT;
      arr_b_bank   <= {UOD_BANK_W{1'b0}};
      arr_b_prow   <= {UOD_PROW_W{1'b0}};
      ref_lb_reset <= 1'b0;
    end else begin
      arr_b_valid  <= gnt_engine | gnt_mit | gnt_ecs;
      ref_lb_reset <= gnt_mit & mit_lb_reset & (mit_lb_op == UOD_AOP_ACT);
      if (gnt_mit) begin
        arr_b_op   <= mit_lb_op;
        arr_b_bank <= mit_lb_bank;
        arr_b_prow <= mit_lb_prow;
      end else if (gnt_ecs) begin
        arr_b_op   <= ecs_lb_op;
        arr_b_bank <= ecs_lb_bank;
        arr_b_prow <= ecs_lb_prow;
      end else begin
        arr_b_op   <= engine_op;
        arr_b_bank <= engine_bank;
        arr_b_prow <= {{(UOD_PROW_W - UOD_GROUP_W) {1'b0}}, engine_group};
      end
    end
  end

endmodule
