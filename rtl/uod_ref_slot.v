// ============================================================================
// uod_ref_slot.v : slot windows, bank busy and job admission
// ============================================================================

module uod_ref_slot (
    input wire clk,
    input wire rst_n,

    // Slot command (cycle 2)
    input wire       cmd_slot_valid_p2,
    input wire [1:0] cmd_slot_op_p2,
    input wire [4:0] cmd_slot_bank_p2,

    // Slot lengths
    input wire [11:0] reg_t_rfcab,
    input wire [11:0] reg_t_rfcsb,
    input wire [11:0] reg_t_rfm,
    input wire [11:0] reg_t_ecsm,

    // Refresh jobs
    input  wire [31:0] credit_at_min,
    output wire [31:0] slot_ref_need,
    input  wire        lb_ref_gnt,
    input  wire [ 4:0] lb_ref_gnt_bank,

    // Mitigation steps
    input  wire [31:0] mit_pending,
    input  wire [31:0] mit_proact,
    input  wire [31:0] mit_any,
    input  wire [31:0] mit_step_busy,
    output reg         ref_mit_go,
    output reg  [ 4:0] ref_mit_go_bank,
    output reg  [ 1:0] ref_mit_go_kind,

    // ECS chunks
    input  wire        ecs_want,
    input  wire [ 4:0] ecs_bank,
    input  wire        ecs_busy,
    input  wire        ecs_done,
    output reg         ref_ecs_go,
    output reg         ref_ecs_go_manual,
    output reg  [11:0] ref_ecs_go_budget,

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
  // lane B waits it ends STEP_LEN cycles after the go.
  localparam integer STEP_SETUP = 2;
  localparam integer STEP_ROWS = 5;
  localparam integer STEP_OPS = 2 * STEP_ROWS;
  localparam integer STEP_LEN = STEP_SETUP + STEP_ROWS * (UOD_ARR_TRAS + UOD_ARR_TRP);
  localparam integer ECS_OPS = 2;

  // Every lane B op of another job can delay a job by one cycle and let one
  // refresh op pass it under the round robin, hence the factor of two. The
  // job's own ops can each let one refresh op pass as well.
  localparam integer STEP_DELAY = 2 * STEP_OPS;
  localparam integer ECS_DELAY = 2 * ECS_OPS;
  localparam integer STEP_BASE = 1 + STEP_LEN + STEP_OPS;
  localparam integer ECS_RESERVE = STEP_DELAY;
  localparam integer ECS_BASE = 1 + ECS_OPS + ECS_RESERVE;
  localparam integer ECS_MIN_BUDGET = 24;

  // A maintenance job may start HOLD_LEN + 3 cycles after the bank's REF
  // grant, so its first ACT reaches the array UOD_ARR_TREF cycles after REF.
  localparam integer HOLD_W = 5;
  localparam integer HOLD_COUNT = UOD_ARR_TREF - 4;
  localparam [HOLD_W-1:0] HOLD_LEN = HOLD_COUNT[HOLD_W-1:0];

  // ==========================================================================
  // Bank phases
  // ==========================================================================

  localparam integer PHASE_W = 3;
  localparam [PHASE_W-1:0] PH_IDLE = 3'd0;
  localparam [PHASE_W-1:0] PH_REF = 3'd1;
  localparam [PHASE_W-1:0] PH_HOLD = 3'd2;
  localparam [PHASE_W-1:0] PH_MAINT = 3'd3;
  localparam [PHASE_W-1:0] PH_GO = 3'd4;
  localparam [PHASE_W-1:0] PH_RUN = 3'd5;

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

  function [COUNT_W-1:0] popcount;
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
  // Slot decode
  // ==========================================================================

  reg  [UOD_NUM_BANKS-1:0] slot_cover;
  reg  [       LEFT_W-1:0] slot_len;
  wire                     slot_refresh;

  assign slot_refresh = (cmd_slot_op_p2 == UOD_SLOT_REFAB) | (cmd_slot_op_p2 == UOD_SLOT_REFSB);

  always @* begin : p_cover
    integer k;
    slot_cover = {UOD_NUM_BANKS{1'b0}};
    for (k = 0; k < UOD_NUM_BANKS; k = k + 1) begin
      case (cmd_slot_op_p2)
        UOD_SLOT_REFSB: slot_cover[k] = k[UOD_BA_W-1:0] == cmd_slot_bank_p2[UOD_BA_W-1:0];
        UOD_SLOT_RFM:   slot_cover[k] = k[UOD_BANK_W-1:0] == cmd_slot_bank_p2;
        default:        slot_cover[k] = 1'b1;
      endcase
    end
    if (!cmd_slot_valid_p2) slot_cover = {UOD_NUM_BANKS{1'b0}};
  end

  always @* begin
    case (cmd_slot_op_p2)
      UOD_SLOT_REFAB: slot_len = reg_t_rfcab;
      UOD_SLOT_REFSB: slot_len = reg_t_rfcsb;
      UOD_SLOT_RFM:   slot_len = reg_t_rfm;
      default:        slot_len = reg_t_ecsm;
    endcase
  end

  // ==========================================================================
  // Admission thresholds
  // ==========================================================================

  // The thresholds are registered from the current job count plus the job
  // admitted in this cycle. A job that ends still counts for one cycle, which
  // only makes the next decision more cautious.
  wire [UOD_NUM_BANKS-1:0] step_active;
  wire [UOD_NUM_BANKS-1:0] job_active;
  reg                      ecs_job;
  wire                     admit_step;
  wire                     admit_ecs;
  reg  [       LEFT_W-1:0] step_threshold;
  reg  [       LEFT_W-1:0] ecs_threshold;
  reg  [       LEFT_W-1:0] ecs_offset;
  wire [      COUNT_W-1:0] step_count;
  wire [       LEFT_W-1:0] step_count_w;
  wire                     ecs_count;

  assign step_count = popcount(step_active) + {{(COUNT_W - 1) {1'b0}}, admit_step};
  assign step_count_w = {{(LEFT_W - COUNT_W) {1'b0}}, step_count};
  assign ecs_count = ecs_job | admit_ecs;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_threshold <= STEP_BASE[LEFT_W-1:0];
      ecs_threshold  <= ECS_BASE[LEFT_W-1:0] + ECS_MIN_BUDGET[LEFT_W-1:0];
      ecs_offset     <= ECS_BASE[LEFT_W-1:0];
    end else begin
      step_threshold <= STEP_BASE[LEFT_W-1:0] + step_count_w * STEP_DELAY[LEFT_W-1:0]
          + (ecs_count ? ECS_DELAY[LEFT_W-1:0] : {LEFT_W{1'b0}});
      ecs_threshold  <= ECS_BASE[LEFT_W-1:0] + ECS_MIN_BUDGET[LEFT_W-1:0]
          + step_count_w * STEP_DELAY[LEFT_W-1:0];
      ecs_offset <= ECS_BASE[LEFT_W-1:0] + step_count_w * STEP_DELAY[LEFT_W-1:0];
    end
  end

  // ==========================================================================
  // Registered job inputs
  // ==========================================================================

  // The job choice works from registered copies to keep the unit's inputs off
  // the admission path. The ECS job stays marked one cycle past ecs_done so
  // that a new chunk is never chosen from the bank of the last one.
  reg [UOD_NUM_BANKS-1:0] pending_q;
  reg [UOD_NUM_BANKS-1:0] proact_q;
  reg [UOD_NUM_BANKS-1:0] any_q;
  reg                     ecs_want_q;
  reg [   UOD_BANK_W-1:0] ecs_bank_q;
  reg                     ecs_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q  <= {UOD_NUM_BANKS{1'b0}};
      proact_q   <= {UOD_NUM_BANKS{1'b0}};
      any_q      <= {UOD_NUM_BANKS{1'b0}};
      ecs_want_q <= 1'b0;
      ecs_bank_q <= {UOD_BANK_W{1'b0}};
      ecs_done_q <= 1'b0;
    end else begin
      pending_q  <= mit_pending;
      proact_q   <= mit_proact;
      any_q      <= mit_any;
      ecs_want_q <= ecs_want;
      ecs_bank_q <= ecs_bank;
      ecs_done_q <= ecs_done;
    end
  end

  // ==========================================================================
  // Per-bank slot state
  // ==========================================================================

  reg  [                     1:0] share_count;
  wire                            share_ecs_turn;
  wire [       UOD_NUM_BANKS-1:0] bank_maint;
  wire [       UOD_NUM_BANKS-1:0] step_want;
  wire [       UOD_NUM_BANKS-1:0] step_fits;
  wire [       UOD_NUM_BANKS-1:0] ecs_pick;
  wire [       UOD_NUM_BANKS-1:0] ecs_contend;
  wire [       UOD_NUM_BANKS-1:0] slack_ok_step;
  wire [       UOD_NUM_BANKS-1:0] slack_ok_ecs;
  wire [     UOD_NUM_BANKS*2-1:0] step_kind_flat;
  wire [UOD_NUM_BANKS*LEFT_W-1:0] left_flat;
  wire [     UOD_NUM_BANKS*2-1:0] kind_flat;
  wire [          UOD_BANK_W-1:0] admit_bank;
  wire [       UOD_NUM_BANKS-1:0] busy_next;

  assign share_ecs_turn = (share_count == 2'd3);

  genvar b;
  generate
    for (b = 0; b < UOD_NUM_BANKS; b = b + 1) begin : g_bank
      reg  [ LEFT_W-1:0] left;
      reg  [PHASE_W-1:0] phase;
      reg  [        1:0] kind;
      reg  [ HOLD_W-1:0] hold;
      reg                job_ecs;
      reg                ecs_used;
      reg  [ LEFT_W-1:0] slack;
      wire               start;
      wire               here;
      wire               is_ecs_bank;
      wire               ecs_free;
      wire               refresh_kind;
      wire               job_end;

      assign start = slot_cover[b];
      assign here = (admit_step | admit_ecs) & (admit_bank == b);
      assign is_ecs_bank = (ecs_bank_q == b);
      assign refresh_kind = (kind == UOD_SLOT_REFAB) | (kind == UOD_SLOT_REFSB);
      assign ecs_free = is_ecs_bank & ~ecs_used & ~pending_q[b];
      assign job_end = job_ecs ? ecs_done : ~mit_step_busy[b];

      // Job choice
      assign ecs_contend[b] = refresh_kind & ecs_free & ecs_want_q & proact_q[b];
      assign ecs_pick[b] = (refresh_kind & ecs_free & ecs_want_q & (~proact_q[b] | share_ecs_turn))
          | ((kind == UOD_SLOT_ECSM) & ecs_free);
      assign step_want[b] = (kind == UOD_SLOT_RFM) ? any_q[b]
          : (kind == UOD_SLOT_ECSM) ? (is_ecs_bank & pending_q[b])
          : (pending_q[b] | (proact_q[b] & ~ecs_pick[b]));
      assign step_kind_flat[b*2+:2] = (kind == UOD_SLOT_RFM) ? UOD_MJOB_RFM
          : pending_q[b] ? UOD_MJOB_PENDING : UOD_MJOB_PROACT;

      assign bank_maint[b] = (phase == PH_MAINT);
      assign step_fits[b] = (left >= step_threshold);
      assign slot_ref_need[b] = (phase == PH_REF);
      assign job_active[b] = (phase == PH_GO) | (phase == PH_RUN);
      assign step_active[b] = job_active[b] & ~job_ecs;
      assign slack_ok_step[b] = ~job_active[b] | (slack >= STEP_DELAY[LEFT_W-1:0]);
      assign slack_ok_ecs[b] = ~job_active[b] | (slack >= ECS_DELAY[LEFT_W-1:0]);
      assign left_flat[b*LEFT_W+:LEFT_W] = left;
      assign kind_flat[b*2+:2] = kind;
      assign busy_next[b] = start | (left > 12'd3);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          left     <= {LEFT_W{1'b0}};
          phase    <= PH_IDLE;
          kind     <= UOD_SLOT_REFAB;
          hold     <= {HOLD_W{1'b0}};
          job_ecs  <= 1'b0;
          ecs_used <= 1'b0;
        end else if (start) begin
          left     <= slot_len;
          kind     <= cmd_slot_op_p2;
          ecs_used <= 1'b0;
          phase    <= (slot_refresh && !credit_at_min[b]) ? PH_REF : PH_MAINT;
        end else if (left != {LEFT_W{1'b0}}) begin
          left <= left - 12'd1;

          // One ECS job per ECSM slot: an admission in any bank closes ECS
          // for the whole slot, so an ECSM checks exactly one codeword.
          if (admit_ecs && (kind == UOD_SLOT_ECSM)) ecs_used <= 1'b1;

          if (left == 12'd1) begin
            phase <= PH_IDLE;
          end else begin
            case (phase)
              PH_REF: begin
                if (lb_ref_gnt && (lb_ref_gnt_bank == b)) begin
                  phase <= PH_HOLD;
                  hold  <= HOLD_LEN;
                end
              end
              PH_HOLD: begin
                if (hold == {HOLD_W{1'b0}}) phase <= PH_MAINT;
                else hold <= hold - 5'd1;
              end
              PH_MAINT: begin
                if (here) begin
                  phase   <= PH_GO;
                  job_ecs <= admit_ecs;
                  if (admit_ecs) ecs_used <= 1'b1;
                end
              end
              PH_GO:   phase <= PH_RUN;
              PH_RUN:  if (job_end) phase <= PH_MAINT;
              default: phase <= PH_IDLE;
            endcase
          end
        end
      end

      // Each admission elsewhere spends part of this job's slack. Both results
      // are formed ahead of the admission to keep the adders off its path.
      wire [LEFT_W-1:0] slack_after_step;
      wire [LEFT_W-1:0] slack_after_ecs;

      assign slack_after_step = slack_ok_step[b] ? slack - STEP_DELAY[LEFT_W-1:0] : {LEFT_W{1'b0}};
      assign slack_after_ecs  = slack_ok_ecs[b] ? slack - ECS_DELAY[LEFT_W-1:0] : {LEFT_W{1'b0}};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slack <= {LEFT_W{1'b0}};
        end else if (here) begin
          slack <= admit_ecs ? ECS_RESERVE[LEFT_W-1:0] : left - step_threshold;
        end else if ((admit_step || admit_ecs) && job_active[b]) begin
          slack <= admit_ecs ? slack_after_ecs : slack_after_step;
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Admission, one job per cycle
  // ==========================================================================

  wire [UOD_NUM_BANKS-1:0] step_ready;
  wire [       LEFT_W-1:0] ecs_left;
  wire                     ecs_ready;
  wire [       LEFT_W-1:0] ecs_budget;
  wire [   UOD_BANK_W-1:0] step_bank;

  assign step_ready = bank_maint & step_want & step_fits & {UOD_NUM_BANKS{&slack_ok_step}};
  assign step_bank = lowest_bank(step_ready);
  assign ecs_left = left_flat[ecs_bank_q*LEFT_W+:LEFT_W];
  assign ecs_budget = ecs_left - ecs_offset;
  assign ecs_ready = |(bank_maint & ecs_pick) & (ecs_left >= ecs_threshold) & (&slack_ok_ecs)
      & ~ecs_job & ~ecs_busy;

  assign admit_ecs = ecs_ready;
  assign admit_step = ~ecs_ready & (|step_ready);
  assign admit_bank = ecs_ready ? ecs_bank_q : step_bank;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_mit_go        <= 1'b0;
      ref_mit_go_bank   <= {UOD_BANK_W{1'b0}};
      ref_mit_go_kind   <= UOD_MJOB_RFM;
      ref_ecs_go        <= 1'b0;
      ref_ecs_go_manual <= 1'b0;
      ref_ecs_go_budget <= {LEFT_W{1'b0}};
    end else begin
      ref_mit_go        <= admit_step;
      ref_mit_go_bank   <= step_bank;
      ref_mit_go_kind   <= step_kind_flat[step_bank*2+:2];
      ref_ecs_go        <= admit_ecs;
      ref_ecs_go_manual <= (kind_flat[ecs_bank_q*2+:2] == UOD_SLOT_ECSM);
      ref_ecs_go_budget <= ecs_budget;
    end
  end

  // ==========================================================================
  // ECS job and share
  // ==========================================================================

  // Where ECS and a proactive step contend for the ECS bank, the step wins
  // three times and ECS the fourth.
  wire contend_here;

  assign contend_here = |(ecs_contend & bank_maint);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecs_job     <= 1'b0;
      share_count <= 2'd0;
    end else begin
      if (admit_ecs) ecs_job <= 1'b1;
      else if (ecs_done_q) ecs_job <= 1'b0;

      if (contend_here && admit_ecs) begin
        share_count <= 2'd0;
      end else if (contend_here && admit_step && (step_bank == ecs_bank_q) && !share_ecs_turn) begin
        share_count <= share_count + 2'd1;
      end
    end
  end

  // ==========================================================================
  // Busy vector
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ref_busy <= {UOD_NUM_BANKS{1'b0}};
    else ref_busy <= busy_next;
  end

endmodule
