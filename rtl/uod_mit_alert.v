// ============================================================================
// uod_mit_alert.v : alert hold, back-off counting and overflow status
// ============================================================================

module uod_mit_alert (
    input wire clk,
    input wire rst_n,

    // Hot rows
    input wire upd_hot,
    input wire hot_now,
    input wire pending_any,

    // Host ACTs on lane A
    input wire       host_act,
    input wire [4:0] host_act_bank,

    // Table overflow events
    input wire [1:0] ovf_events,

    // Registers
    input wire [ 7:0] reg_mit_bolim,
    input wire [15:0] reg_mit_hold,
    input wire        reg_mit_ovf_clr,
    input wire        reg_mit_cnt_clr,

    output reg        alert,
    output reg        mit_bo_viol_valid,
    output reg [ 4:0] mit_bo_viol_bank,
    output reg        mit_ovf_flag,
    output reg [15:0] mit_ovf_cnt
);

  /* verilator lint_off UNUSEDPARAM */
  `include "uod_geom.vh"
  `include "uod_pipe.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BO_W = 8;
  localparam integer OVF_W = 16;

  integer        i;

  // ==========================================================================
  // Alert raise and hold
  // ==========================================================================

  reg     [15:0] hold_left;
  wire           raise = upd_hot | hot_now;
  wire           keep = pending_any | (hold_left > 16'd1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alert     <= 1'b0;
      hold_left <= 16'd0;
    end else begin
      if (!alert) begin
        alert     <= raise;
        hold_left <= reg_mit_hold;
      end else begin
        alert <= raise | keep;
        if (hold_left != 16'd0) hold_left <= hold_left - 16'd1;
      end
    end
  end

  // ==========================================================================
  // Back-off counting
  // ==========================================================================

  // Count an ACT on lane A against the alert of the cycle before its command
  // was on the host lane, which is the value the host saw when it sent it.
  reg [UOD_ROWA_OFS+1:0] alert_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) alert_seen <= {(UOD_ROWA_OFS + 2) {1'b0}};
    else alert_seen <= {alert_seen[UOD_ROWA_OFS:0], alert};
  end

  wire            host_alert = alert_seen[UOD_ROWA_OFS];
  wire            host_rise = host_alert & ~alert_seen[UOD_ROWA_OFS+1];
  wire            bo_count = host_act & host_alert;

  reg  [BO_W-1:0] bo_cnt                                                    [0:UOD_NUM_BANKS-1];
  wire [BO_W-1:0] bo_now = host_rise ? {BO_W{1'b0}} : bo_cnt[host_act_bank];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < UOD_NUM_BANKS; i = i + 1) bo_cnt[i] <= {BO_W{1'b0}};
      mit_bo_viol_valid <= 1'b0;
      mit_bo_viol_bank  <= {UOD_BANK_W{1'b0}};
    end else begin
      for (i = 0; i < UOD_NUM_BANKS; i = i + 1) begin
        if (host_rise) bo_cnt[i] <= {BO_W{1'b0}};
      end
      if (bo_count && bo_now != {BO_W{1'b1}}) bo_cnt[host_act_bank] <= bo_now + 1'b1;
      mit_bo_viol_valid <= bo_count & (bo_now >= reg_mit_bolim);
      mit_bo_viol_bank  <= host_act_bank;
    end
  end

  // ==========================================================================
  // Overflow flag and counter
  // ==========================================================================

  wire [OVF_W:0] ovf_base = {1'b0, reg_mit_cnt_clr ? {OVF_W{1'b0}} : mit_ovf_cnt};
  wire [OVF_W:0] ovf_sum = ovf_base + {{OVF_W{1'b0}}, ovf_events[0]} +
                           {{OVF_W{1'b0}}, ovf_events[1]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mit_ovf_flag <= 1'b0;
      mit_ovf_cnt  <= {OVF_W{1'b0}};
    end else begin
      mit_ovf_flag <= (|ovf_events) | (mit_ovf_flag & ~reg_mit_ovf_clr);
      mit_ovf_cnt  <= ovf_sum[OVF_W] ? {OVF_W{1'b1}} : ovf_sum[OVF_W-1:0];
    end
  end

endmodule
