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
    input  wire [ 31:0] ref_refresh_need,
    input  wire [ 31:0] mit_pending,
    input  wire [ 31:0] mit_held,
    input  wire [ 31:0] mit_proact,
    input  wire [447:0] ref_group_pointer_flat,
    output wire         ref_lb_refresh_gnt,
    output wire [  4:0] ref_lb_refresh_gnt_bank,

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

    // Self-test requests
    input  wire        bist_active,
    input  wire        bist_lb_req,
    input  wire [ 2:0] bist_lb_op,
    input  wire [ 4:0] bist_lb_bank,
    input  wire [17:0] bist_lb_prow,
    output wire        ref_lb_bist_gnt,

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
  localparam [UOD_GROUP_W-1:0] LAST_NORMAL_GROUP = SPARE_GROUP - 14'd1;
  localparam integer LAST_BANK_INDEX = UOD_NUM_BANKS - 1;
  localparam [UOD_BANK_W-1:0] LAST_BANK = LAST_BANK_INDEX[UOD_BANK_W-1:0];

  // Sweep states
  localparam [1:0] INIT_WAIT = 2'd0;
  localparam [1:0] INIT_SWEEP = 2'd1;
  localparam [1:0] INIT_DRAIN = 2'd2;
  localparam [1:0] INIT_DONE = 2'd3;

  // Requesters, also the round-robin pointer values
  localparam [1:0] REQUESTER_ENGINE = 2'd0;
  localparam [1:0] REQUESTER_MIT = 2'd1;
  localparam [1:0] REQUESTER_ECS = 2'd2;
  localparam [1:0] REQUESTER_BIST = 2'd3;

  function automatic [UOD_BANK_W-1:0] lowest_bank;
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

  reg  [            1:0] ref_init_state;
  reg  [ UOD_BANK_W-1:0] ref_sweep_bank;
  reg  [UOD_GROUP_W-1:0] ref_sweep_group;
  reg  [UOD_GROUP_W-1:0] ref_sweep_last_group;
  reg  [    DRAIN_W-1:0] ref_drain_count;
  wire                   ref_sweeping;
  wire                   ref_engine_gnt;
  wire [UOD_GROUP_W-1:0] ref_short_last_group;

  assign ref_sweeping = (ref_init_state == INIT_SWEEP);
  assign ref_short_last_group = (reg_ref_init_k >= 4'd13) ? LAST_NORMAL_GROUP
      : ({{(UOD_GROUP_W - 1) {1'b0}}, 1'b1} << reg_ref_init_k) - 14'd1;

  // Groups run in the outer loop and banks in the inner one, so a bank sees
  // one REFCLR every 32 lane B cycles, above UOD_ARR_TREF. The done flag waits
  // out the last REFCLR so that the first host ACT finds its bank ready.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_init_state       <= INIT_WAIT;
      ref_sweep_bank       <= {UOD_BANK_W{1'b0}};
      ref_sweep_group      <= {UOD_GROUP_W{1'b0}};
      ref_sweep_last_group <= LAST_NORMAL_GROUP;
      ref_drain_count      <= DRAIN_LEN;
      ref_init_done        <= 1'b0;
    end else begin
      case (ref_init_state)
        INIT_WAIT: begin
          if (row_init_done) begin
            ref_init_state       <= INIT_SWEEP;
            ref_sweep_bank       <= {UOD_BANK_W{1'b0}};
            ref_sweep_group      <= {UOD_GROUP_W{1'b0}};
            ref_sweep_last_group <= reg_ref_init_short ? ref_short_last_group : LAST_NORMAL_GROUP;
          end
        end
        INIT_SWEEP: begin
          if (ref_engine_gnt) begin
            ref_sweep_bank <= ref_sweep_bank + 5'd1;
            if (ref_sweep_bank == LAST_BANK) begin
              if (ref_sweep_group == SPARE_GROUP) begin
                ref_init_state  <= INIT_DRAIN;
                ref_drain_count <= DRAIN_LEN;
              end else if (ref_sweep_group == ref_sweep_last_group) begin
                ref_sweep_group <= SPARE_GROUP;
              end else begin
                ref_sweep_group <= ref_sweep_group + 14'd1;
              end
            end
          end
        end
        INIT_DRAIN: begin
          if (ref_drain_count == {DRAIN_W{1'b0}}) begin
            ref_init_state <= INIT_DONE;
            ref_init_done  <= 1'b1;
          end else begin
            ref_drain_count <= ref_drain_count - 5'd1;
          end
        end
        default: ref_init_state <= INIT_DONE;
      endcase
    end
  end

  // ==========================================================================
  // Refresh engine
  // ==========================================================================

  // The engine holds one registered refresh request. Banks with pending
  // mitigation work go first, then banks with a held neighbor refresh
  // request, then banks with a proactive candidate, each group lowest bank
  // first, so that the steps can start early in the slot. A request whose
  // bank no longer needs its REF is dropped, which happens only when the end
  // of a self-test period withdraws it.
  reg                      ref_refresh_req;
  reg  [   UOD_BANK_W-1:0] ref_refresh_bank;
  wire [UOD_NUM_BANKS-1:0] ref_refresh_candidate;
  wire [UOD_NUM_BANKS-1:0] ref_refresh_first;
  wire [UOD_NUM_BANKS-1:0] ref_refresh_held;
  wire [UOD_NUM_BANKS-1:0] ref_refresh_proact;
  wire [   UOD_BANK_W-1:0] ref_first_bank;
  wire [   UOD_BANK_W-1:0] ref_held_bank;
  wire [   UOD_BANK_W-1:0] ref_proact_bank;
  wire [   UOD_BANK_W-1:0] ref_other_bank;
  wire [   UOD_BANK_W-1:0] ref_refresh_pick;
  wire                     ref_refresh_load;
  wire                     ref_refresh_live;

  assign ref_refresh_candidate = ref_refresh_need
      & ~(({{(UOD_NUM_BANKS-1){1'b0}}, ref_refresh_req}) << ref_refresh_bank);
  assign ref_refresh_first = ref_refresh_candidate & mit_pending;
  assign ref_refresh_held = ref_refresh_candidate & mit_held;
  assign ref_refresh_proact = ref_refresh_candidate & mit_proact;
  assign ref_first_bank = lowest_bank(ref_refresh_first);
  assign ref_held_bank = lowest_bank(ref_refresh_held);
  assign ref_proact_bank = lowest_bank(ref_refresh_proact);
  assign ref_other_bank = lowest_bank(ref_refresh_candidate);
  assign ref_refresh_pick = (|ref_refresh_first) ? ref_first_bank
      : (|ref_refresh_held) ? ref_held_bank
      : (|ref_refresh_proact) ? ref_proact_bank : ref_other_bank;
  assign ref_refresh_live = ref_refresh_req & ref_refresh_need[ref_refresh_bank];
  assign ref_refresh_load = ~ref_refresh_live | (ref_engine_gnt & ~ref_sweeping);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_refresh_req  <= 1'b0;
      ref_refresh_bank <= {UOD_BANK_W{1'b0}};
    end else if (ref_refresh_load) begin
      ref_refresh_req <= (ref_init_state == INIT_DONE) & (|ref_refresh_candidate);
      if (|ref_refresh_candidate) ref_refresh_bank <= ref_refresh_pick;
    end
  end

  wire                   ref_engine_req;
  wire [       OP_W-1:0] ref_engine_op;
  wire [ UOD_BANK_W-1:0] ref_engine_bank;
  wire [UOD_GROUP_W-1:0] ref_engine_group;

  assign ref_engine_req = ref_sweeping | ref_refresh_live;
  assign ref_engine_op = ref_sweeping ? UOD_AOP_REFCLR : UOD_AOP_REF;
  assign ref_engine_bank = ref_sweeping ? ref_sweep_bank : ref_refresh_bank;
  assign ref_engine_group = ref_sweeping ? ref_sweep_group
      : ref_group_pointer_flat[ref_refresh_bank*UOD_GROUP_W+:UOD_GROUP_W];

  assign ref_lb_refresh_gnt = ref_engine_gnt & ~ref_sweeping;
  assign ref_lb_refresh_gnt_bank = ref_refresh_bank;

  // ==========================================================================
  // Arbiter
  // ==========================================================================

  // Outside a self-test period the three requesters are served round robin.
  // During the period the engine goes first, and mitigation and the march
  // share what is left round robin. ECS never asks in the period and is
  // served last should it do so.
  reg [1:0] ref_last_gnt;
  reg       ref_share_mit_last;
  reg       ref_arbiter_engine_gnt;
  reg       ref_arbiter_mit_gnt;
  reg       ref_arbiter_ecs_gnt;
  reg       ref_arbiter_bist_gnt;

  always @* begin
    ref_arbiter_engine_gnt = 1'b0;
    ref_arbiter_mit_gnt    = 1'b0;
    ref_arbiter_ecs_gnt    = 1'b0;
    ref_arbiter_bist_gnt   = 1'b0;
    if (bist_active) begin
      if (ref_engine_req) ref_arbiter_engine_gnt = 1'b1;
      else if (mit_lb_req && (!bist_lb_req || !ref_share_mit_last)) ref_arbiter_mit_gnt = 1'b1;
      else if (bist_lb_req) ref_arbiter_bist_gnt = 1'b1;
      else if (ecs_lb_req) ref_arbiter_ecs_gnt = 1'b1;
    end else begin
      case (ref_last_gnt)
        REQUESTER_ENGINE: begin
          if (mit_lb_req) ref_arbiter_mit_gnt = 1'b1;
          else if (ecs_lb_req) ref_arbiter_ecs_gnt = 1'b1;
          else if (ref_engine_req) ref_arbiter_engine_gnt = 1'b1;
        end
        REQUESTER_MIT: begin
          if (ecs_lb_req) ref_arbiter_ecs_gnt = 1'b1;
          else if (ref_engine_req) ref_arbiter_engine_gnt = 1'b1;
          else if (mit_lb_req) ref_arbiter_mit_gnt = 1'b1;
        end
        default: begin
          if (ref_engine_req) ref_arbiter_engine_gnt = 1'b1;
          else if (mit_lb_req) ref_arbiter_mit_gnt = 1'b1;
          else if (ecs_lb_req) ref_arbiter_ecs_gnt = 1'b1;
        end
      endcase
    end
  end

  assign ref_engine_gnt  = ref_arbiter_engine_gnt;
  assign ref_lb_mit_gnt  = ref_arbiter_mit_gnt;
  assign ref_lb_ecs_gnt  = ref_arbiter_ecs_gnt;
  assign ref_lb_bist_gnt = ref_arbiter_bist_gnt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_last_gnt <= REQUESTER_ECS;
    end else if (ref_arbiter_engine_gnt) begin
      ref_last_gnt <= REQUESTER_ENGINE;
    end else if (ref_arbiter_mit_gnt) begin
      ref_last_gnt <= REQUESTER_MIT;
    end else if (ref_arbiter_ecs_gnt) begin
      ref_last_gnt <= REQUESTER_ECS;
    end else if (ref_arbiter_bist_gnt) begin
      ref_last_gnt <= REQUESTER_BIST;
    end
  end

  // Mitigation against the march, ignoring the grants between them
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_share_mit_last <= 1'b0;
    end else if (ref_arbiter_mit_gnt) begin
      ref_share_mit_last <= 1'b1;
    end else if (ref_arbiter_bist_gnt) begin
      ref_share_mit_last <= 1'b0;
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
      arr_b_valid  <= ref_arbiter_engine_gnt | ref_arbiter_mit_gnt | ref_arbiter_ecs_gnt
          | ref_arbiter_bist_gnt;
      ref_lb_reset <= ref_arbiter_mit_gnt & mit_lb_reset & (mit_lb_op == UOD_AOP_ACT);
      if (ref_arbiter_mit_gnt) begin
        arr_b_op   <= mit_lb_op;
        arr_b_bank <= mit_lb_bank;
        arr_b_prow <= mit_lb_prow;
      end else if (ref_arbiter_ecs_gnt) begin
        arr_b_op   <= ecs_lb_op;
        arr_b_bank <= ecs_lb_bank;
        arr_b_prow <= ecs_lb_prow;
      end else if (ref_arbiter_bist_gnt) begin
        arr_b_op   <= bist_lb_op;
        arr_b_bank <= bist_lb_bank;
        arr_b_prow <= bist_lb_prow;
      end else begin
        arr_b_op   <= ref_engine_op;
        arr_b_bank <= ref_engine_bank;
        arr_b_prow <= {{(UOD_PROW_W - UOD_GROUP_W) {1'b0}}, ref_engine_group};
      end
    end
  end

endmodule
