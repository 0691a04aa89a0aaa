// ============================================================================
// uod_trn.v : ECS transparency counters and pass snapshot
// ============================================================================

module uod_trn #(
    parameter integer COUNT_W = 24,
    parameter integer PASS_W  = 16
) (
    input wire clk,
    input wire rst_n,

    input wire [6:0] reg_ecs_rthr,
    input wire       reg_trn_clear,

    // ECS events
    input wire        ecs_ev_cw_valid,
    input wire        ecs_ev_cw_corr,
    input wire        ecs_ev_cw_ue,
    input wire        ecs_ev_row_valid,
    input wire [ 4:0] ecs_ev_row_bank,
    input wire [16:0] ecs_ev_row_row,
    input wire [ 6:0] ecs_ev_row_tally,
    input wire        ecs_ev_pass_end,

    // Snapshot of the last completed pass
    output reg [COUNT_W-1:0] trn_ec,
    output reg [COUNT_W-1:0] trn_ue,
    output reg [4:0] trn_row_bank,
    output reg [16:0] trn_row_row,
    output reg [6:0] trn_rowcnt,
    output reg [PASS_W-1:0] trn_passcnt
);

  // The include files hold more constants than this unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "uod_geom.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Updates of this cycle
  // ==========================================================================

  reg  [    COUNT_W-1:0] trn_live_ec;
  reg  [    COUNT_W-1:0] trn_live_ue;
  reg                    trn_live_found;
  reg  [ UOD_BANK_W-1:0] trn_live_bank;
  reg  [  UOD_ROW_W-1:0] trn_live_row;
  reg  [UOD_TALLY_W-1:0] trn_live_cnt;

  wire [    COUNT_W-1:0] trn_ec_upd;
  wire [    COUNT_W-1:0] trn_ue_upd;
  wire                   trn_row_take;
  wire                   trn_found_upd;
  wire [ UOD_BANK_W-1:0] trn_bank_upd;
  wire [  UOD_ROW_W-1:0] trn_row_upd;
  wire [UOD_TALLY_W-1:0] trn_cnt_upd;
  wire [     PASS_W-1:0] trn_pass_upd;

  assign trn_ec_upd = (ecs_ev_cw_valid & ecs_ev_cw_corr & ~(&trn_live_ec)) ?
      trn_live_ec + 1'b1 : trn_live_ec;
  assign trn_ue_upd = (ecs_ev_cw_valid & ecs_ev_cw_ue & ~(&trn_live_ue)) ?
      trn_live_ue + 1'b1 : trn_live_ue;

  // A later row must beat the held tally, so the first row in scan order
  // keeps a tie.
  assign trn_row_take = ecs_ev_row_valid & (ecs_ev_row_tally >= reg_ecs_rthr) &
      (~trn_live_found | (ecs_ev_row_tally > trn_live_cnt));
  assign trn_found_upd = trn_live_found | trn_row_take;
  assign trn_bank_upd = trn_row_take ? ecs_ev_row_bank : trn_live_bank;
  assign trn_row_upd = trn_row_take ? ecs_ev_row_row : trn_live_row;
  assign trn_cnt_upd = trn_row_take ? ecs_ev_row_tally : trn_live_cnt;

  assign trn_pass_upd = (&trn_passcnt) ? trn_passcnt : trn_passcnt + 1'b1;

  // ==========================================================================
  // Live values
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trn_live_ec    <= {COUNT_W{1'b0}};
      trn_live_ue    <= {COUNT_W{1'b0}};
      trn_live_found <= 1'b0;
      trn_live_bank  <= {UOD_BANK_W{1'b0}};
      trn_live_row   <= {UOD_ROW_W{1'b0}};
      trn_live_cnt   <= {UOD_TALLY_W{1'b0}};
    end else if (reg_trn_clear | ecs_ev_pass_end) begin
      trn_live_ec    <= {COUNT_W{1'b0}};
      trn_live_ue    <= {COUNT_W{1'b0}};
      trn_live_found <= 1'b0;
      trn_live_bank  <= {UOD_BANK_W{1'b0}};
      trn_live_row   <= {UOD_ROW_W{1'b0}};
      trn_live_cnt   <= {UOD_TALLY_W{1'b0}};
    end else begin
      trn_live_ec    <= trn_ec_upd;
      trn_live_ue    <= trn_ue_upd;
      trn_live_found <= trn_found_upd;
      trn_live_bank  <= trn_bank_upd;
      trn_live_row   <= trn_row_upd;
      trn_live_cnt   <= trn_cnt_upd;
    end
  end

  // ==========================================================================
  // Snapshot and pass counter
  // ==========================================================================

  // A clear in the cycle of a pass end wins, and the pass is not counted.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trn_ec       <= {COUNT_W{1'b0}};
      trn_ue       <= {COUNT_W{1'b0}};
      trn_row_bank <= {UOD_BANK_W{1'b0}};
      trn_row_row  <= {UOD_ROW_W{1'b0}};
      trn_rowcnt   <= {UOD_TALLY_W{1'b0}};
      trn_passcnt  <= {PASS_W{1'b0}};
    end else if (reg_trn_clear) begin
      trn_ec       <= {COUNT_W{1'b0}};
      trn_ue       <= {COUNT_W{1'b0}};
      trn_row_bank <= {UOD_BANK_W{1'b0}};
      trn_row_row  <= {UOD_ROW_W{1'b0}};
      trn_rowcnt   <= {UOD_TALLY_W{1'b0}};
      trn_passcnt  <= {PASS_W{1'b0}};
    end else if (ecs_ev_pass_end) begin
      trn_ec       <= trn_ec_upd;
      trn_ue       <= trn_ue_upd;
      trn_row_bank <= trn_bank_upd;
      trn_row_row  <= trn_row_upd;
      trn_rowcnt   <= trn_cnt_upd;
      trn_passcnt  <= trn_pass_upd;
    end
  end

endmodule
