// ============================================================================
// uod_mit_alert.v : alert hold, back-off counting and overflow status
// ============================================================================

module uod_mit_alert (
    input wire clk,
    input wire rst_n,

    // Hot rows
    input wire mit_hot_s2,
    input wire mit_hot_now,
    input wire mit_pending_any,

    // Host ACTs on lane A
    input wire       mit_host_act_s0,
    input wire [4:0] mit_host_act_bank_s0,

    // Table overflow events
    input wire [1:0] mit_overflow_events_s2,

    // Registers
    input wire [ 7:0] reg_mit_bolim,
    input wire [15:0] reg_mit_hold,
    input wire        reg_mit_ovf_clr,
    input wire        reg_mit_cnt_clr,

    output reg        mit_alert,
    output reg        mit_backoff_violation_valid,
    output reg [ 4:0] mit_backoff_violation_bank,
    output reg        mit_overflow_flag,
    output reg [15:0] mit_overflow_count
);

  /* verilator lint_off UNUSEDPARAM */
  `include "uod_geom.vh"
  `include "uod_pipe.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BACKOFF_W = 8;
  localparam integer OVERFLOW_W = 16;

  integer        i;

  // ==========================================================================
  // Alert raise and hold
  // ==========================================================================

  reg     [15:0] mit_hold_left;
  wire           mit_alert_raise = mit_hot_s2 | mit_hot_now;
  wire           mit_alert_keep = mit_pending_any | (mit_hold_left > 16'd1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mit_alert     <= 1'b0;
      mit_hold_left <= 16'd0;
    end else begin
      if (!mit_alert) begin
        mit_alert     <= mit_alert_raise;
        mit_hold_left <= reg_mit_hold;
      end else begin
        mit_alert <= mit_alert_raise | mit_alert_keep;
        if (mit_hold_left != 16'd0) mit_hold_left <= mit_hold_left - 16'd1;
      end
    end
  end

  // ==========================================================================
  // Back-off counting
  // ==========================================================================

  // Count an ACT on lane A against the alert of the cycle before its command
  // was on the host lane, which is the value the host saw when it sent it.
  reg [UOD_ROWA_OFS+1:0] mit_alert_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) mit_alert_seen <= {(UOD_ROWA_OFS + 2) {1'b0}};
    else mit_alert_seen <= {mit_alert_seen[UOD_ROWA_OFS:0], mit_alert};
  end

  wire mit_host_alert_s0 = mit_alert_seen[UOD_ROWA_OFS];
  wire mit_host_rise_s0 = mit_host_alert_s0 & ~mit_alert_seen[UOD_ROWA_OFS+1];
  wire mit_backoff_take_s0 = mit_host_act_s0 & mit_host_alert_s0;

  reg [BACKOFF_W-1:0] mit_backoff_count[0:UOD_NUM_BANKS-1];
  wire [BACKOFF_W-1:0] mit_backoff_now_s0 = mit_host_rise_s0 ? {BACKOFF_W{1'b0}} :
      mit_backoff_count[mit_host_act_bank_s0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < UOD_NUM_BANKS; i = i + 1) mit_backoff_count[i] <= {BACKOFF_W{1'b0}};
      mit_backoff_violation_valid <= 1'b0;
      mit_backoff_violation_bank  <= {UOD_BANK_W{1'b0}};
    end else begin
      for (i = 0; i < UOD_NUM_BANKS; i = i + 1) begin
        if (mit_host_rise_s0) mit_backoff_count[i] <= {BACKOFF_W{1'b0}};
      end
      if (mit_backoff_take_s0 && mit_backoff_now_s0 != {BACKOFF_W{1'b1}})
        mit_backoff_count[mit_host_act_bank_s0] <= mit_backoff_now_s0 + 1'b1;
      mit_backoff_violation_valid <= mit_backoff_take_s0 & (mit_backoff_now_s0 >= reg_mit_bolim);
      mit_backoff_violation_bank  <= mit_host_act_bank_s0;
    end
  end

  // ==========================================================================
  // Overflow flag and counter
  // ==========================================================================

  wire [OVERFLOW_W:0] mit_overflow_base = {
    1'b0, reg_mit_cnt_clr ? {OVERFLOW_W{1'b0}} : mit_overflow_count
  };
  wire [OVERFLOW_W:0] mit_overflow_sum = mit_overflow_base +
                                         {{OVERFLOW_W{1'b0}}, mit_overflow_events_s2[0]} +
                                         {{OVERFLOW_W{1'b0}}, mit_overflow_events_s2[1]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mit_overflow_flag  <= 1'b0;
      mit_overflow_count <= {OVERFLOW_W{1'b0}};
    end else begin
      mit_overflow_flag <= (|mit_overflow_events_s2) | (mit_overflow_flag & ~reg_mit_ovf_clr);
      mit_overflow_count <= mit_overflow_sum[OVERFLOW_W] ? {OVERFLOW_W{1'b1}} :
          mit_overflow_sum[OVERFLOW_W-1:0];
    end
  end

endmodule
