// ============================================================================
// uod_ref_slot.v : slot windows, bank busy and job admission
// ============================================================================

module uod_ref_slot (
    input wire clk,
    input wire rst_n,

    // Slot command (cycle 2)
    input wire       cmd_slot_valid_p2,
    input wire [2:0] cmd_slot_op_p2,
    input wire [4:0] cmd_slot_bank_p2,

    // Slot lengths
    input wire [11:0] reg_t_rfcab,
    input wire [11:0] reg_t_rfcsb,
    input wire [11:0] reg_t_rfm,
    input wire [11:0] reg_t_ecsm,
    input wire [11:0] reg_t_nrr,

    // Refresh jobs
    input  wire [31:0] ref_credit_at_min,
    input  wire [31:0] ref_credit_above_zero,
    output wire [31:0] ref_refresh_need,
    input  wire        ref_lb_refresh_gnt,
    input  wire [ 4:0] ref_lb_refresh_gnt_bank,

    // Mitigation steps
    input  wire [31:0] mit_pending,
    input  wire [31:0] mit_proact,
    input  wire [31:0] mit_any,
    input  wire [31:0] mit_step_busy,
    input  wire [31:0] mit_held,
    input  wire        reg_mit_radius2,
    output reg         ref_mit_go,
    output reg  [ 4:0] ref_mit_go_bank,
    output reg  [ 2:0] ref_mit_go_kind,
    output reg         ref_mit_go_radius2,
    output reg  [31:0] ref_nrr_close,

    // ECS chunks
    input  wire        ecs_want,
    input  wire [ 4:0] ecs_bank,
    input  wire        ecs_busy,
    input  wire        ecs_done,
    output reg         ref_ecs_go,
    output reg         ref_ecs_go_manual,
    output reg  [11:0] ref_ecs_go_budget,

    // Self-test period
    input  wire       bist_active,
    input  wire       bist_bank_req,
    input  wire [4:0] bist_bank_sel,
    input  wire       bist_bank_rel,
    input  wire       bist_end_req,
    output wire       ref_bist_gnt,
    output wire       ref_bist_idle,

    output reg [31:0] ref_busy
);

  /* verilator lint_off UNUSEDPARAM */
  `include "uod_geom.vh"
  `include "uod_ops.vh"
  `include "uod_timing.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Budgets
  // ==========================================================================

  localparam integer LEFT_W = 12;
  localparam integer COUNT_W = 6;

  // A step of uod_mit raises its first request within STEP_SETUP cycles of
  // the go and every later one as soon as its row timing allows, so without
  // lane B waits it ends STEP_LEN cycles after the go. A step has 3 rows at
  // radius 1 and 5 at radius 2.
  localparam integer STEP_SETUP = 2;
  localparam integer ROW_CYCLE = UOD_ARR_TRAS + UOD_ARR_TRP;
  localparam integer STEP_ROWS_R1 = 3;
  localparam integer STEP_ROWS_R2 = 5;
  localparam integer STEP_OPS_R1 = 2 * STEP_ROWS_R1;
  localparam integer STEP_OPS_R2 = 2 * STEP_ROWS_R2;
  localparam integer STEP_LEN_R1 = STEP_SETUP + STEP_ROWS_R1 * ROW_CYCLE;
  localparam integer STEP_LEN_R2 = STEP_SETUP + STEP_ROWS_R2 * ROW_CYCLE;
  localparam integer ECS_OPS = 2;

  // Every lane B op of another job can delay a job by one cycle and let one
  // refresh op pass it under the round robin, hence the factor of two. The
  // job's own ops can each let one refresh op pass as well. The chunk keeps
  // room for a later radius-2 step whatever the radius in force.
  localparam integer STEP_DELAY_R1 = 2 * STEP_OPS_R1;
  localparam integer STEP_DELAY_R2 = 2 * STEP_OPS_R2;
  localparam integer STEP_DELAY_WIDE = STEP_DELAY_R2 - STEP_DELAY_R1;
  localparam integer ECS_DELAY = 2 * ECS_OPS;
  localparam integer STEP_BASE_R1 = 1 + STEP_LEN_R1 + STEP_OPS_R1;
  localparam integer STEP_BASE_R2 = 1 + STEP_LEN_R2 + STEP_OPS_R2;
  localparam integer ECS_RESERVE = STEP_DELAY_R2;
  localparam integer ECS_BASE = 1 + ECS_OPS + ECS_RESERVE;
  localparam integer ECS_MIN_BUDGET = 24;

  localparam [LEFT_W-1:0] DELAY_R1 = STEP_DELAY_R1[LEFT_W-1:0];
  localparam [LEFT_W-1:0] DELAY_R2 = STEP_DELAY_R2[LEFT_W-1:0];
  localparam [LEFT_W-1:0] DELAY_WIDE = STEP_DELAY_WIDE[LEFT_W-1:0];
  localparam [LEFT_W-1:0] BASE_R1 = STEP_BASE_R1[LEFT_W-1:0];
  localparam [LEFT_W-1:0] BASE_R2 = STEP_BASE_R2[LEFT_W-1:0];

  // A maintenance job may start HOLD_LEN + 3 cycles after the bank's REF
  // grant, so its first ACT reaches the array UOD_ARR_TREF cycles after REF.
  localparam integer HOLD_W = 5;
  localparam integer HOLD_COUNT = UOD_ARR_TREF - 4;
  localparam [HOLD_W-1:0] HOLD_LEN = HOLD_COUNT[HOLD_W-1:0];

  // ==========================================================================
  // Bank phases
  // ==========================================================================

  localparam integer PHASE_W = 3;
  localparam [PHASE_W-1:0] PHASE_IDLE = 3'd0;
  localparam [PHASE_W-1:0] PHASE_REF = 3'd1;
  localparam [PHASE_W-1:0] PHASE_HOLD = 3'd2;
  localparam [PHASE_W-1:0] PHASE_MAINTENANCE = 3'd3;
  localparam [PHASE_W-1:0] PHASE_GO = 3'd4;
  localparam [PHASE_W-1:0] PHASE_RUN = 3'd5;
  localparam [PHASE_W-1:0] PHASE_MARCH = 3'd6;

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

  function automatic [COUNT_W-1:0] popcount;
    input [UOD_NUM_BANKS-1:0] vec;
    integer k;
    begin
      popcount = {COUNT_W{1'b0}};
      for (k = 0; k < UOD_NUM_BANKS; k = k + 1) begin
        popcount = popcount + {{(COUNT_W - 1) {1'b0}}, vec[k]};
      end
    end
  endfunction

  // ==========================================================================
  // Self-test period
  // ==========================================================================

  // No job starts before the commands executed ahead of the period have left
  // the pipeline, because a host PRE of the start cycle may still be on its
  // way to the array.
  localparam integer DRAIN_W = 5;
  localparam [DRAIN_W-1:0] DRAIN_LEN = UOD_BIST_DRAIN[DRAIN_W-1:0];

  reg  [DRAIN_W-1:0] ref_test_drain;
  wire               ref_test_ready;
  wire               ref_test_start;

  assign ref_test_ready = bist_active & (ref_test_drain == {DRAIN_W{1'b0}});
  assign ref_test_start = ref_test_ready & ~bist_end_req;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_test_drain <= DRAIN_LEN;
    end else if (!bist_active) begin
      ref_test_drain <= DRAIN_LEN;
    end else if (ref_test_drain != {DRAIN_W{1'b0}}) begin
      ref_test_drain <= ref_test_drain - 5'd1;
    end
  end

  // ==========================================================================
  // Slot decode
  // ==========================================================================

  reg  [UOD_NUM_BANKS-1:0] ref_slot_cover_p2;
  reg  [       LEFT_W-1:0] ref_slot_length_p2;
  wire                     ref_slot_refresh_p2;

  assign ref_slot_refresh_p2 = (cmd_slot_op_p2 == UOD_SLOT_REFAB)
      | (cmd_slot_op_p2 == UOD_SLOT_REFSB);

  always @* begin : p_slot_cover
    integer k;
    ref_slot_cover_p2 = {UOD_NUM_BANKS{1'b0}};
    for (k = 0; k < UOD_NUM_BANKS; k = k + 1) begin
      case (cmd_slot_op_p2)
        UOD_SLOT_REFSB: ref_slot_cover_p2[k] = k[UOD_BA_W-1:0] == cmd_slot_bank_p2[UOD_BA_W-1:0];
        UOD_SLOT_RFM:   ref_slot_cover_p2[k] = k[UOD_BANK_W-1:0] == cmd_slot_bank_p2;
        UOD_SLOT_NRR:   ref_slot_cover_p2[k] = k[UOD_BANK_W-1:0] == cmd_slot_bank_p2;
        default:        ref_slot_cover_p2[k] = 1'b1;
      endcase
    end
    if (!cmd_slot_valid_p2) ref_slot_cover_p2 = {UOD_NUM_BANKS{1'b0}};
  end

  always @* begin
    case (cmd_slot_op_p2)
      UOD_SLOT_REFAB: ref_slot_length_p2 = reg_t_rfcab;
      UOD_SLOT_REFSB: ref_slot_length_p2 = reg_t_rfcsb;
      UOD_SLOT_RFM:   ref_slot_length_p2 = reg_t_rfm;
      UOD_SLOT_NRR:   ref_slot_length_p2 = reg_t_nrr;
      default:        ref_slot_length_p2 = reg_t_ecsm;
    endcase
  end

  // ==========================================================================
  // Admission thresholds
  // ==========================================================================

  // The thresholds are registered from the running steps plus the job
  // admitted in this cycle, each step charged by its own radius. A job that
  // ends still counts for one cycle, which only makes the next decision more
  // cautious. The step threshold is formed for the radius in force, which
  // ref_step_radius2 registers beside it, and the go carries that radius so
  // that a MIT_CTL write never lengthens an admitted step.
  wire [UOD_NUM_BANKS-1:0] ref_step_active;
  wire [UOD_NUM_BANKS-1:0] ref_step_wide;
  wire [UOD_NUM_BANKS-1:0] ref_job_active;
  reg                      ref_ecs_job;
  reg                      ref_step_radius2;
  wire                     ref_admit_step;
  wire                     ref_admit_ecs;
  reg  [       LEFT_W-1:0] ref_step_threshold;
  reg  [       LEFT_W-1:0] ref_ecs_threshold;
  reg  [       LEFT_W-1:0] ref_ecs_offset;
  wire [       LEFT_W-1:0] ref_step_count;
  wire [       LEFT_W-1:0] ref_wide_count;
  wire [       LEFT_W-1:0] ref_admit_delay;
  wire [       LEFT_W-1:0] ref_run_delay;
  wire [       LEFT_W-1:0] ref_run_delay_more;
  wire [       LEFT_W-1:0] ref_step_delay;
  wire [       LEFT_W-1:0] ref_step_base;
  wire                     ref_ecs_count;

  assign ref_step_count = {{(LEFT_W - COUNT_W) {1'b0}}, popcount(ref_step_active)};
  assign ref_wide_count = {{(LEFT_W - COUNT_W) {1'b0}}, popcount(ref_step_wide)};
  assign ref_admit_delay = ref_step_radius2 ? DELAY_R2 : DELAY_R1;
  assign ref_run_delay = ref_step_count * DELAY_R1 + ref_wide_count * DELAY_WIDE;
  assign ref_run_delay_more = ref_run_delay + ref_admit_delay;
  assign ref_step_delay = ref_admit_step ? ref_run_delay_more : ref_run_delay;
  assign ref_step_base = reg_mit_radius2 ? BASE_R2 : BASE_R1;
  assign ref_ecs_count = ref_ecs_job | ref_admit_ecs;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_step_radius2   <= 1'b1;
      ref_step_threshold <= BASE_R2;
      ref_ecs_threshold  <= ECS_BASE[LEFT_W-1:0] + ECS_MIN_BUDGET[LEFT_W-1:0];
      ref_ecs_offset     <= ECS_BASE[LEFT_W-1:0];
    end else begin
      ref_step_radius2 <= reg_mit_radius2;
      ref_step_threshold <= ref_step_base + ref_step_delay
          + (ref_ecs_count ? ECS_DELAY[LEFT_W-1:0] : {LEFT_W{1'b0}});
      ref_ecs_threshold <= ECS_BASE[LEFT_W-1:0] + ECS_MIN_BUDGET[LEFT_W-1:0] + ref_step_delay;
      ref_ecs_offset <= ECS_BASE[LEFT_W-1:0] + ref_step_delay;
    end
  end

  // ==========================================================================
  // Registered job inputs
  // ==========================================================================

  // The job choice works from registered copies to keep the unit's inputs off
  // the admission path. The ECS job stays marked one cycle past ecs_done so
  // that a new chunk is never chosen from the bank of the last one.
  reg [UOD_NUM_BANKS-1:0] ref_mit_pending_q;
  reg [UOD_NUM_BANKS-1:0] ref_mit_proact_q;
  reg [UOD_NUM_BANKS-1:0] ref_mit_any_q;
  reg [UOD_NUM_BANKS-1:0] ref_mit_held_q;
  reg                     ref_ecs_want_q;
  reg [   UOD_BANK_W-1:0] ref_ecs_bank_q;
  reg                     ref_ecs_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_mit_pending_q <= {UOD_NUM_BANKS{1'b0}};
      ref_mit_proact_q  <= {UOD_NUM_BANKS{1'b0}};
      ref_mit_any_q     <= {UOD_NUM_BANKS{1'b0}};
      ref_mit_held_q    <= {UOD_NUM_BANKS{1'b0}};
      ref_ecs_want_q    <= 1'b0;
      ref_ecs_bank_q    <= {UOD_BANK_W{1'b0}};
      ref_ecs_done_q    <= 1'b0;
    end else begin
      ref_mit_pending_q <= mit_pending;
      ref_mit_proact_q  <= mit_proact;
      ref_mit_any_q     <= mit_any;
      ref_mit_held_q    <= mit_held;
      ref_ecs_want_q    <= ecs_want;
      ref_ecs_bank_q    <= ecs_bank;
      ref_ecs_done_q    <= ecs_done;
    end
  end

  // ==========================================================================
  // Per-bank slot state
  // ==========================================================================

  reg  [                     1:0] ref_share_count;
  wire                            ref_share_ecs_turn;
  wire [       UOD_NUM_BANKS-1:0] ref_bank_maintenance;
  wire [       UOD_NUM_BANKS-1:0] ref_step_want;
  wire [       UOD_NUM_BANKS-1:0] ref_step_fits;
  wire [       UOD_NUM_BANKS-1:0] ref_ecs_pick;
  wire [       UOD_NUM_BANKS-1:0] ref_ecs_contend;
  wire [       UOD_NUM_BANKS-1:0] ref_step_slack_ok;
  wire [       UOD_NUM_BANKS-1:0] ref_ecs_slack_ok;
  wire [     UOD_NUM_BANKS*3-1:0] ref_step_kind_flat;
  wire [UOD_NUM_BANKS*LEFT_W-1:0] ref_slot_left_flat;
  wire [     UOD_NUM_BANKS*3-1:0] ref_slot_kind_flat;
  wire [          UOD_BANK_W-1:0] ref_admit_bank;
  wire [       UOD_NUM_BANKS-1:0] ref_busy_next;
  wire [       UOD_NUM_BANKS-1:0] ref_nrr_close_next;
  wire [       UOD_NUM_BANKS-1:0] ref_test_refresh;
  wire [       UOD_NUM_BANKS-1:0] ref_test_busy;
  wire [       UOD_NUM_BANKS-1:0] ref_march_free;
  wire [       UOD_NUM_BANKS-1:0] ref_march_hold;
  wire [       UOD_NUM_BANKS-1:0] ref_march_gnt_vec;

  assign ref_share_ecs_turn = (ref_share_count == 2'd3);

  genvar b;
  generate
    for (b = 0; b < UOD_NUM_BANKS; b = b + 1) begin : g_bank
      reg  [ LEFT_W-1:0] ref_slot_left;
      reg  [PHASE_W-1:0] ref_slot_phase;
      reg  [        2:0] ref_slot_kind;
      reg  [ HOLD_W-1:0] ref_hold_count;
      reg                ref_job_is_ecs;
      reg                ref_ecs_used;
      reg                ref_step_used;
      reg                ref_hold_over;
      reg  [ LEFT_W-1:0] ref_job_slack;
      reg                ref_job_radius2;
      wire               ref_slot_start;
      wire               ref_admit_here;
      wire               ref_is_ecs_bank;
      wire               ref_ecs_free;
      wire               ref_refresh_kind;
      wire               ref_nrr_kind;
      wire               ref_test_kind;
      wire               ref_held_here;
      wire               ref_job_end;

      assign ref_slot_start = ref_slot_cover_p2[b];
      assign ref_admit_here = (ref_admit_step | ref_admit_ecs) & (ref_admit_bank == b);
      assign ref_is_ecs_bank = (ref_ecs_bank_q == b);
      assign ref_refresh_kind = (ref_slot_kind == UOD_SLOT_REFAB)
          | (ref_slot_kind == UOD_SLOT_REFSB);
      assign ref_nrr_kind = (ref_slot_kind == UOD_SLOT_NRR);
      assign ref_test_kind = (ref_slot_kind == UOD_SLOT_TEST);
      assign ref_held_here = ref_mit_held_q[b] & ~ref_mit_pending_q[b];
      assign ref_ecs_free = ref_is_ecs_bank & ~ref_ecs_used & ~ref_mit_pending_q[b];
      assign ref_job_end = ref_job_is_ecs ? ecs_done : ~mit_step_busy[b];

      // Job choice: pending work, then a held request, then a proactive step
      // or ECS
      assign ref_ecs_contend[b] = ref_refresh_kind & ref_ecs_free & ~ref_held_here
          & ref_ecs_want_q & ref_mit_proact_q[b];
      assign ref_ecs_pick[b] = (ref_refresh_kind & ref_ecs_free & ~ref_held_here & ref_ecs_want_q
          & (~ref_mit_proact_q[b] | ref_share_ecs_turn))
          | ((ref_slot_kind == UOD_SLOT_ECSM) & ref_ecs_free);
      assign ref_step_want[b] = ref_test_kind ? (ref_test_start & ref_mit_pending_q[b]
          & ~ref_credit_above_zero[b])
          : (ref_slot_kind == UOD_SLOT_RFM) ? ref_mit_any_q[b]
          : (ref_slot_kind == UOD_SLOT_ECSM) ? (ref_is_ecs_bank & ref_mit_pending_q[b])
          : ref_nrr_kind ? ~ref_step_used
          : (ref_mit_pending_q[b] | ref_held_here | (ref_mit_proact_q[b] & ~ref_ecs_pick[b]));
      assign ref_step_kind_flat[b*3+:3] = (ref_slot_kind == UOD_SLOT_RFM) ? UOD_MJOB_RFM
          : ref_nrr_kind ? UOD_MJOB_NRR
          : ref_mit_pending_q[b] ? UOD_MJOB_PENDING
          : ref_held_here ? UOD_MJOB_HELD : UOD_MJOB_PROACT;

      assign ref_bank_maintenance[b] = (ref_slot_phase == PHASE_MAINTENANCE)
          & (~ref_test_kind | bist_active);
      assign ref_step_fits[b] = ref_test_kind | (ref_slot_left >= ref_step_threshold);
      assign ref_refresh_need[b] = (ref_slot_phase == PHASE_REF);
      assign ref_job_active[b] = (ref_slot_phase == PHASE_GO) | (ref_slot_phase == PHASE_RUN);
      assign ref_step_active[b] = ref_job_active[b] & ~ref_job_is_ecs;
      assign ref_step_wide[b] = ref_step_active[b] & ref_job_radius2;
      assign ref_step_slack_ok[b] = ~ref_job_active[b] | ref_test_kind
          | (ref_step_radius2 ? (ref_job_slack >= DELAY_R2) : (ref_job_slack >= DELAY_R1));
      assign ref_ecs_slack_ok[b] = ~ref_job_active[b] | ref_test_kind
          | (ref_job_slack >= ECS_DELAY[LEFT_W-1:0]);
      assign ref_slot_left_flat[b*LEFT_W+:LEFT_W] = ref_slot_left;
      assign ref_slot_kind_flat[b*3+:3] = ref_slot_kind;
      assign ref_busy_next[b] = ref_slot_start | (ref_slot_left > 12'd3);

      // Test period: refresh first, then pending work, then the march
      assign ref_test_refresh[b] = ref_test_kind & ref_bank_maintenance[b] & ref_test_start
          & ref_credit_above_zero[b];
      assign ref_march_free[b] = ref_test_kind & ref_bank_maintenance[b] & ~ref_hold_over
          & ~ref_credit_above_zero[b] & ~ref_mit_pending_q[b] & ~mit_pending[b];
      assign ref_march_hold[b] = (ref_slot_phase == PHASE_MARCH);
      assign ref_test_busy[b] = ref_test_kind & (ref_slot_phase != PHASE_MAINTENANCE)
          & (ref_slot_phase != PHASE_IDLE);

      // An NRR slot that admitted no step is closed in its last cycle. No job
      // fits with two cycles left, so the admission stays off this term.
      assign ref_nrr_close_next[b] = ref_nrr_kind & ~ref_step_used & (ref_slot_left == 12'd2);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ref_slot_left  <= {LEFT_W{1'b0}};
          ref_slot_phase <= PHASE_IDLE;
          ref_slot_kind  <= UOD_SLOT_REFAB;
          ref_hold_count <= {HOLD_W{1'b0}};
          ref_job_is_ecs <= 1'b0;
          ref_ecs_used   <= 1'b0;
          ref_step_used  <= 1'b0;
        end else if (ref_slot_start) begin
          ref_slot_left <= ref_slot_length_p2;
          ref_slot_kind <= cmd_slot_op_p2;
          ref_ecs_used <= 1'b0;
          ref_step_used <= 1'b0;
          ref_slot_phase <= (ref_slot_refresh_p2 && !ref_credit_at_min[b]) ? PHASE_REF
              : PHASE_MAINTENANCE;
        end else if (bist_active) begin
          ref_slot_kind <= UOD_SLOT_TEST;
          case (ref_slot_phase)
            PHASE_IDLE:  ref_slot_phase <= PHASE_MAINTENANCE;
            PHASE_REF: begin
              if (ref_lb_refresh_gnt && (ref_lb_refresh_gnt_bank == b)) begin
                ref_slot_phase <= PHASE_HOLD;
                ref_hold_count <= HOLD_LEN;
              end else if (bist_end_req) begin
                ref_slot_phase <= PHASE_MAINTENANCE;
              end
            end
            PHASE_HOLD: begin
              if (ref_hold_count == {HOLD_W{1'b0}}) ref_slot_phase <= PHASE_MAINTENANCE;
              else ref_hold_count <= ref_hold_count - 5'd1;
            end
            PHASE_MAINTENANCE: begin
              if (ref_test_refresh[b]) begin
                ref_slot_phase <= PHASE_REF;
              end else if (ref_admit_here) begin
                ref_slot_phase <= PHASE_GO;
                ref_job_is_ecs <= 1'b0;
              end else if (ref_march_gnt_vec[b]) begin
                ref_slot_phase <= PHASE_MARCH;
              end
            end
            PHASE_GO:    ref_slot_phase <= PHASE_RUN;
            PHASE_RUN:   if (ref_job_end) ref_slot_phase <= PHASE_MAINTENANCE;
            PHASE_MARCH: if (bist_bank_rel) ref_slot_phase <= PHASE_MAINTENANCE;
            default:     ref_slot_phase <= PHASE_MAINTENANCE;
          endcase
        end else if (ref_test_kind) begin
          ref_slot_phase <= PHASE_IDLE;
          ref_slot_kind  <= UOD_SLOT_REFAB;
        end else if (ref_slot_left != {LEFT_W{1'b0}}) begin
          ref_slot_left <= ref_slot_left - 12'd1;

          // One ECS job per ECSM slot: an admission in any bank closes ECS
          // for the whole slot, so an ECSM checks exactly one codeword.
          if (ref_admit_ecs && (ref_slot_kind == UOD_SLOT_ECSM)) ref_ecs_used <= 1'b1;

          if (ref_slot_left == 12'd1) begin
            ref_slot_phase <= PHASE_IDLE;
          end else begin
            case (ref_slot_phase)
              PHASE_REF: begin
                if (ref_lb_refresh_gnt && (ref_lb_refresh_gnt_bank == b)) begin
                  ref_slot_phase <= PHASE_HOLD;
                  ref_hold_count <= HOLD_LEN;
                end
              end
              PHASE_HOLD: begin
                if (ref_hold_count == {HOLD_W{1'b0}}) ref_slot_phase <= PHASE_MAINTENANCE;
                else ref_hold_count <= ref_hold_count - 5'd1;
              end
              PHASE_MAINTENANCE: begin
                if (ref_admit_here) begin
                  ref_slot_phase <= PHASE_GO;
                  ref_job_is_ecs <= ref_admit_ecs;
                  if (ref_admit_ecs) ref_ecs_used <= 1'b1;
                  else ref_step_used <= 1'b1;
                end
              end
              PHASE_GO:  ref_slot_phase <= PHASE_RUN;
              PHASE_RUN: if (ref_job_end) ref_slot_phase <= PHASE_MAINTENANCE;
              default:   ref_slot_phase <= PHASE_IDLE;
            endcase
          end
        end
      end

      // The march may request its ACT in the cycle after its grant, one cycle
      // sooner than a step after its go, so it waits one more cycle after a
      // REF hold.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ref_hold_over <= 1'b0;
        end else begin
          ref_hold_over <= (ref_slot_phase == PHASE_HOLD) & (ref_hold_count == {HOLD_W{1'b0}});
        end
      end

      // Each admission elsewhere spends part of this job's slack. Both results
      // are formed ahead of the admission to keep the adders off its path.
      wire [LEFT_W-1:0] ref_slack_after_step;
      wire [LEFT_W-1:0] ref_slack_after_ecs;

      assign ref_slack_after_step = ref_step_slack_ok[b] ? ref_job_slack - ref_admit_delay
          : {LEFT_W{1'b0}};
      assign ref_slack_after_ecs = ref_ecs_slack_ok[b] ? ref_job_slack - ECS_DELAY[LEFT_W-1:0]
          : {LEFT_W{1'b0}};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ref_job_slack <= {LEFT_W{1'b0}};
        end else if (ref_admit_here) begin
          ref_job_slack <= ref_admit_ecs ? ECS_RESERVE[LEFT_W-1:0]
              : ref_slot_left - ref_step_threshold;
        end else if ((ref_admit_step || ref_admit_ecs) && ref_job_active[b]) begin
          ref_job_slack <= ref_admit_ecs ? ref_slack_after_ecs : ref_slack_after_step;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ref_job_radius2 <= 1'b1;
        end else if (ref_admit_here && !ref_admit_ecs) begin
          ref_job_radius2 <= ref_step_radius2;
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Admission, one job per cycle
  // ==========================================================================

  wire [UOD_NUM_BANKS-1:0] ref_step_ready;
  wire [       LEFT_W-1:0] ref_ecs_left;
  wire                     ref_ecs_ready;
  wire [       LEFT_W-1:0] ref_ecs_budget;
  wire [   UOD_BANK_W-1:0] ref_step_bank;

  assign ref_step_ready = ref_bank_maintenance & ref_step_want & ref_step_fits
      & {UOD_NUM_BANKS{&ref_step_slack_ok}};
  assign ref_step_bank = lowest_bank(ref_step_ready);
  assign ref_ecs_left = ref_slot_left_flat[ref_ecs_bank_q*LEFT_W+:LEFT_W];
  assign ref_ecs_budget = ref_ecs_left - ref_ecs_offset;
  assign ref_ecs_ready = |(ref_bank_maintenance & ref_ecs_pick)
      & (ref_ecs_left >= ref_ecs_threshold) & (&ref_ecs_slack_ok) & ~ref_ecs_job & ~ecs_busy;

  assign ref_admit_ecs = ref_ecs_ready;
  assign ref_admit_step = ~ref_ecs_ready & (|ref_step_ready);
  assign ref_admit_bank = ref_ecs_ready ? ref_ecs_bank_q : ref_step_bank;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_mit_go         <= 1'b0;
      ref_mit_go_bank    <= {UOD_BANK_W{1'b0}};
      ref_mit_go_kind    <= UOD_MJOB_RFM;
      ref_mit_go_radius2 <= 1'b1;
      ref_ecs_go         <= 1'b0;
      ref_ecs_go_manual  <= 1'b0;
      ref_ecs_go_budget  <= {LEFT_W{1'b0}};
    end else begin
      ref_mit_go         <= ref_admit_step;
      ref_mit_go_bank    <= ref_step_bank;
      ref_mit_go_kind    <= ref_step_kind_flat[ref_step_bank*3+:3];
      ref_mit_go_radius2 <= ref_step_radius2;
      ref_ecs_go         <= ref_admit_ecs;
      ref_ecs_go_manual  <= (ref_slot_kind_flat[ref_ecs_bank_q*3+:3] == UOD_SLOT_ECSM);
      ref_ecs_go_budget  <= ref_ecs_budget;
    end
  end

  // ==========================================================================
  // March bank grant and period idle
  // ==========================================================================

  // The march holds one bank at a time and its release names no bank. The
  // grant answers the request of the same cycle, so the march can drop a
  // request that was not granted without leaving a bank behind.
  wire [UOD_NUM_BANKS-1:0] ref_march_want;

  assign ref_march_want = {{(UOD_NUM_BANKS - 1) {1'b0}}, bist_bank_req} << bist_bank_sel;
  assign ref_march_gnt_vec = ref_march_want & ref_march_free
      & {UOD_NUM_BANKS{ref_test_start & ~(|ref_march_hold) & ~ref_admit_step}};
  assign ref_bist_gnt = |ref_march_gnt_vec;
  assign ref_bist_idle = bist_active & bist_end_req & ~(|ref_test_busy);

  // ==========================================================================
  // ECS job and share
  // ==========================================================================

  // Where ECS and a proactive step contend for the ECS bank, the step wins
  // three times and ECS the fourth.
  wire ref_contend_here;

  assign ref_contend_here = |(ref_ecs_contend & ref_bank_maintenance);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_ecs_job     <= 1'b0;
      ref_share_count <= 2'd0;
    end else begin
      if (ref_admit_ecs) ref_ecs_job <= 1'b1;
      else if (ref_ecs_done_q) ref_ecs_job <= 1'b0;

      if (ref_contend_here && ref_admit_ecs) begin
        ref_share_count <= 2'd0;
      end else if (ref_contend_here && ref_admit_step && (ref_step_bank == ref_ecs_bank_q)
          && !ref_share_ecs_turn) begin
        ref_share_count <= ref_share_count + 2'd1;
      end
    end
  end

  // ==========================================================================
  // Busy vector and NRR close
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ref_busy <= {UOD_NUM_BANKS{1'b0}};
    else ref_busy <= ref_busy_next;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ref_nrr_close <= {UOD_NUM_BANKS{1'b0}};
    else ref_nrr_close <= ref_nrr_close_next;
  end

endmodule
