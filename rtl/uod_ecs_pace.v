// ============================================================================
// uod_ecs_pace.v : ECS pacing accumulator and credit counter
// ============================================================================

module uod_ecs_pace #(
    // One codeword per hours x MODULUS / STEP cycles. The defaults give
    // 2^28 codewords per hours x 1.44e12 cycles, reduced by 2^14.
    parameter integer STEP     = 16384,
    parameter integer MODULUS  = 87890625,
    parameter integer FRAC_W   = 27,
    parameter integer CREDIT_W = 10
) (
    input wire clk,
    input wire rst_n,

    input wire       pace_run,
    input wire [5:0] reg_ecs_hours,
    input wire       pace_consume,

    output reg  [CREDIT_W-1:0] pace_credit,
    output reg                 pace_behind,
    output wire                pace_earn
);

  // The include files hold more constants than this unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "uod_timing.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer HOURS_W = 6;
  localparam integer WRAP = MODULUS - STEP;
  localparam [FRAC_W-1:0] FRAC_STEP = STEP[FRAC_W-1:0];
  localparam [FRAC_W-1:0] FRAC_WRAP = WRAP[FRAC_W-1:0];
  localparam [CREDIT_W-1:0] CREDIT_MAX = {CREDIT_W{1'b1}};

  // ==========================================================================
  // Clamped period
  // ==========================================================================

  reg [HOURS_W-1:0] pace_hours_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pace_hours_last <= UOD_ECS_HOURS_RST - 1'b1;
    end else if (reg_ecs_hours < UOD_ECS_HOURS_MIN) begin
      pace_hours_last <= UOD_ECS_HOURS_MIN - 1'b1;
    end else if (reg_ecs_hours > UOD_ECS_HOURS_MAX) begin
      pace_hours_last <= UOD_ECS_HOURS_MAX - 1'b1;
    end else begin
      pace_hours_last <= reg_ecs_hours - 1'b1;
    end
  end

  // ==========================================================================
  // Fraction of one hour step
  // ==========================================================================

  // The fraction gains STEP every cycle and wraps at MODULUS with a tick, so
  // ticks come at exactly STEP / MODULUS per cycle. Both sums are formed in
  // parallel to keep one adder in the path.
  reg  [ FRAC_W-1:0] pace_frac;
  reg  [HOURS_W-1:0] pace_ticks;
  wire               pace_tick;

  wire               pace_wrap;
  wire [ FRAC_W-1:0] pace_frac_step;
  wire [ FRAC_W-1:0] pace_frac_wrap;

  assign pace_wrap = (pace_frac >= FRAC_WRAP);
  assign pace_frac_step = pace_frac + FRAC_STEP;
  assign pace_frac_wrap = pace_frac - FRAC_WRAP;
  assign pace_tick = pace_run & pace_wrap;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pace_frac <= {FRAC_W{1'b0}};
    end else if (pace_run) begin
      pace_frac <= pace_wrap ? pace_frac_wrap : pace_frac_step;
    end
  end

  // ==========================================================================
  // Hour steps to credit
  // ==========================================================================

  // A credit is earned on every hours-th tick. A period shortened below the
  // tick count earns at the next tick, so a change never stalls the credit.
  assign pace_earn = pace_tick & (pace_ticks >= pace_hours_last);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pace_ticks <= {HOURS_W{1'b0}};
    end else if (pace_earn) begin
      pace_ticks <= {HOURS_W{1'b0}};
    end else if (pace_tick) begin
      pace_ticks <= pace_ticks + 1'b1;
    end
  end

  // ==========================================================================
  // Credit and behind flag
  // ==========================================================================

  reg [CREDIT_W-1:0] pace_credit_next;

  always @(*) begin
    pace_credit_next = pace_credit;
    if (pace_earn & ~pace_consume & (pace_credit != CREDIT_MAX)) begin
      pace_credit_next = pace_credit + 1'b1;
    end else if (~pace_earn & pace_consume & (pace_credit != {CREDIT_W{1'b0}})) begin
      pace_credit_next = pace_credit - 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pace_credit <= {CREDIT_W{1'b0}};
      pace_behind <= 1'b0;
    end else begin
      pace_credit <= pace_credit_next;
      pace_behind <= (pace_credit_next == CREDIT_MAX) |
          (pace_behind & (pace_credit_next != {CREDIT_W{1'b0}}));
    end
  end

endmodule
