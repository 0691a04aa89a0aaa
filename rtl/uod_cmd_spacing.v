// ============================================================================
// uod_cmd_spacing.v : host command spacing counters and checks
// ============================================================================

module uod_cmd_spacing (
    input wire clk,
    input wire rst_n,

    // Effective minima
    input wire [7:0] reg_t_rcd,
    input wire [7:0] reg_t_rp,
    input wire [7:0] reg_t_ras,
    input wire [7:0] reg_t_rc,
    input wire [7:0] reg_t_rrd_s,
    input wire [7:0] reg_t_rrd_l,
    input wire [7:0] reg_t_faw,
    input wire [7:0] reg_t_ccd_s,
    input wire [7:0] reg_t_ccd_l,
    input wire [7:0] reg_t_ccd_l_wr,
    input wire [7:0] reg_t_ccd_m,
    input wire [7:0] reg_t_wtr_s,
    input wire [7:0] reg_t_wtr_l,
    input wire [7:0] reg_t_rtw,
    input wire [7:0] reg_t_wr,
    input wire [7:0] reg_t_rtp,

    // Row lane in the check cycle
    input wire        cmd_row_act_p1,
    input wire        cmd_row_close_p1,
    input wire        cmd_row_slot_p1,
    input wire [ 4:0] cmd_row_bank_p1,
    input wire [31:0] cmd_row_cover_p1,
    input wire        cmd_row_accept_p1,

    // Column lane in the check cycle
    input wire [1:0] cmd_col_op_p1,
    input wire [4:0] cmd_col_bank_p1,
    input wire       cmd_col_accept_p1,

    input wire [31:0] cmd_open_banks,

    // Results
    output wire [31:0] cmd_row_space_mask_p1,
    output wire        cmd_row_space_viol_p1,
    output wire        cmd_col_space_viol_p1,
    output wire        cmd_col_rcd_floor_p1,

    // Executed commands of the previous check cycle
    output reg [31:0] cmd_due_banks,
    output reg [31:0] cmd_pre_banks
);

  // The include files hold more constants than this unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "uod_geom.vh"
  `include "uod_ops.vh"
  `include "uod_timing.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SINCE_W = 8;
  localparam [SINCE_W-1:0] SINCE_MAX = {SINCE_W{1'b1}};
  localparam [SINCE_W-1:0] SINCE_ONE = {{(SINCE_W - 1) {1'b0}}, 1'b1};
  localparam integer FAW_DEPTH = 4;

  integer                index;

  // ==========================================================================
  // Check-cycle decode
  // ==========================================================================

  wire    [UOD_BG_W-1:0] cmd_row_bg_p1;
  wire    [UOD_BG_W-1:0] cmd_col_bg_p1;
  wire                   cmd_col_rd_p1;
  wire                   cmd_col_wrm_p1;
  wire                   cmd_act_take_p1;
  wire                   cmd_rd_take_p1;
  wire                   cmd_write_take_p1;

  assign cmd_row_bg_p1     = cmd_row_bank_p1[UOD_BANK_W-1:UOD_BA_W];
  assign cmd_col_bg_p1     = cmd_col_bank_p1[UOD_BANK_W-1:UOD_BA_W];
  assign cmd_col_rd_p1     = (cmd_col_op_p1 == UOD_COP_RD);
  assign cmd_col_wrm_p1    = (cmd_col_op_p1 == UOD_COP_WRM);
  assign cmd_act_take_p1   = cmd_row_accept_p1 & cmd_row_act_p1;
  assign cmd_rd_take_p1    = cmd_col_accept_p1 & cmd_col_rd_p1;
  assign cmd_write_take_p1 = cmd_col_accept_p1 & ~cmd_col_rd_p1;

  // ==========================================================================
  // Per-bank counters and checks
  // ==========================================================================

  reg  [SINCE_W-1:0] cmd_act_since_q   [0:UOD_NUM_BANKS-1];
  reg  [SINCE_W-1:0] cmd_pre_since_q   [0:UOD_NUM_BANKS-1];
  reg  [SINCE_W-1:0] cmd_rd_since_q    [0:UOD_NUM_BANKS-1];
  reg  [SINCE_W-1:0] cmd_wr_since_q    [0:UOD_NUM_BANKS-1];

  wire [       31:0] cmd_close_mask_p1;
  wire [       31:0] cmd_open_mask_p1;
  wire [       31:0] cmd_rcd_mask_p1;
  wire [       31:0] cmd_rrd_l_mask_p1;
  wire [       31:0] cmd_due_next_p1;
  wire [       31:0] cmd_pre_next_p1;

  genvar bank;
  generate
    for (bank = 0; bank < UOD_NUM_BANKS; bank = bank + 1) begin : g_bank
      localparam integer BANK_INDEX = bank;
      localparam [UOD_BG_W-1:0] BANK_BG = BANK_INDEX[UOD_BANK_W-1:UOD_BA_W];

      wire cmd_act_here_p1;
      wire cmd_pre_here_p1;
      wire cmd_rd_here_p1;
      wire cmd_write_here_p1;

      assign cmd_act_here_p1 = cmd_act_take_p1 & (cmd_row_bank_p1 == bank);
      assign cmd_pre_here_p1 = cmd_row_accept_p1 & cmd_row_close_p1 & cmd_row_cover_p1[bank];
      assign cmd_rd_here_p1 = cmd_rd_take_p1 & (cmd_col_bank_p1 == bank);
      assign cmd_write_here_p1 = cmd_write_take_p1 & (cmd_col_bank_p1 == bank);

      assign cmd_due_next_p1[bank] = cmd_act_here_p1 | cmd_write_here_p1;
      assign cmd_pre_next_p1[bank] = cmd_pre_here_p1;

      // A RD in the same cycle counts as gap 0 for the close checks, because
      // the column lane is ordered ahead of the row lane. An executed write in
      // the same cycle drops the PRE, so it needs no term here.
      assign cmd_close_mask_p1[bank] = cmd_open_banks[bank] &
          ((cmd_act_since_q[bank] < reg_t_ras) |
           (cmd_wr_since_q[bank] < reg_t_wr) |
           (cmd_rd_since_q[bank] < reg_t_rtp) |
           cmd_rd_here_p1);

      assign cmd_open_mask_p1[bank] = (cmd_pre_since_q[bank] < reg_t_rp) |
          (cmd_row_act_p1 & (cmd_act_since_q[bank] < reg_t_rc));

      assign cmd_rcd_mask_p1[bank] = (cmd_act_since_q[bank] < reg_t_rcd);

      // tRRD_L counts only ACTs to the other banks of the group
      assign cmd_rrd_l_mask_p1[bank] = (cmd_row_bg_p1 == BANK_BG) &
          (cmd_row_bank_p1 != bank) & (cmd_act_since_q[bank] < reg_t_rrd_l);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cmd_act_since_q[bank] <= SINCE_MAX;
          cmd_pre_since_q[bank] <= SINCE_MAX;
          cmd_rd_since_q[bank]  <= SINCE_MAX;
          cmd_wr_since_q[bank]  <= SINCE_MAX;
        end else begin
          cmd_act_since_q[bank] <= cmd_act_here_p1 ? SINCE_ONE : cmd_act_since_q[bank] +
              {{(SINCE_W - 1) {1'b0}}, (cmd_act_since_q[bank] != SINCE_MAX)};
          cmd_pre_since_q[bank] <= cmd_pre_here_p1 ? SINCE_ONE : cmd_pre_since_q[bank] +
              {{(SINCE_W - 1) {1'b0}}, (cmd_pre_since_q[bank] != SINCE_MAX)};
          cmd_rd_since_q[bank] <= cmd_rd_here_p1 ? SINCE_ONE : cmd_rd_since_q[bank] +
              {{(SINCE_W - 1) {1'b0}}, (cmd_rd_since_q[bank] != SINCE_MAX)};
          cmd_wr_since_q[bank] <= cmd_write_here_p1 ? SINCE_ONE : cmd_wr_since_q[bank] +
              {{(SINCE_W - 1) {1'b0}}, (cmd_wr_since_q[bank] != SINCE_MAX)};
        end
      end
    end
  endgenerate

  // Banks of the last cycle's ACT, WR, WRM, PRE and PREA
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_due_banks <= {UOD_NUM_BANKS{1'b0}};
      cmd_pre_banks <= {UOD_NUM_BANKS{1'b0}};
    end else begin
      cmd_due_banks <= cmd_due_next_p1;
      cmd_pre_banks <= cmd_pre_next_p1;
    end
  end

  // ==========================================================================
  // Per-bank-group counters and checks
  // ==========================================================================

  reg [SINCE_W-1:0] cmd_grp_act_since_q[0:UOD_NUM_BG-1];
  reg [SINCE_W-1:0] cmd_grp_rd_since_q[0:UOD_NUM_BG-1];
  reg [SINCE_W-1:0] cmd_grp_wr_since_q[0:UOD_NUM_BG-1];

  wire [UOD_NUM_BG-1:0] cmd_rrd_hit_p1;
  wire [UOD_NUM_BG-1:0] cmd_ccd_hit_p1;

  genvar group;
  generate
    for (group = 0; group < UOD_NUM_BG; group = group + 1) begin : g_group
      wire cmd_row_same_p1;
      wire cmd_col_same_p1;
      wire [SINCE_W-1:0] cmd_rd_min_p1;
      wire [SINCE_W-1:0] cmd_wr_min_p1;

      assign cmd_row_same_p1 = (cmd_row_bg_p1 == group);
      assign cmd_col_same_p1 = (cmd_col_bg_p1 == group);

      assign cmd_rrd_hit_p1[group] = ~cmd_row_same_p1 & (cmd_grp_act_since_q[group] < reg_t_rrd_s);

      // Minimum gap from the last RD and from the last write in this group
      assign cmd_rd_min_p1 = cmd_col_rd_p1 ? (cmd_col_same_p1 ? reg_t_ccd_l : reg_t_ccd_s) :
          reg_t_rtw;
      assign cmd_wr_min_p1 = cmd_col_rd_p1 ? (cmd_col_same_p1 ? reg_t_wtr_l : reg_t_wtr_s) :
          !cmd_col_same_p1 ? reg_t_ccd_s :
          cmd_col_wrm_p1 ? reg_t_ccd_m : reg_t_ccd_l_wr;

      assign cmd_ccd_hit_p1[group] = (cmd_grp_rd_since_q[group] < cmd_rd_min_p1) |
          (cmd_grp_wr_since_q[group] < cmd_wr_min_p1);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cmd_grp_act_since_q[group] <= SINCE_MAX;
          cmd_grp_rd_since_q[group]  <= SINCE_MAX;
          cmd_grp_wr_since_q[group]  <= SINCE_MAX;
        end else begin
          cmd_grp_act_since_q[group] <= (cmd_act_take_p1 & cmd_row_same_p1) ? SINCE_ONE :
              cmd_grp_act_since_q[group] +
              {{(SINCE_W - 1) {1'b0}}, (cmd_grp_act_since_q[group] != SINCE_MAX)};
          cmd_grp_rd_since_q[group] <= (cmd_rd_take_p1 & cmd_col_same_p1) ? SINCE_ONE :
              cmd_grp_rd_since_q[group] +
              {{(SINCE_W - 1) {1'b0}}, (cmd_grp_rd_since_q[group] != SINCE_MAX)};
          cmd_grp_wr_since_q[group] <= (cmd_write_take_p1 & cmd_col_same_p1) ? SINCE_ONE :
              cmd_grp_wr_since_q[group] +
              {{(SINCE_W - 1) {1'b0}}, (cmd_grp_wr_since_q[group] != SINCE_MAX)};
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Four-activate window
  // ==========================================================================

  reg [SINCE_W-1:0] cmd_faw_since_q[0:FAW_DEPTH-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (index = 0; index < FAW_DEPTH; index = index + 1) begin
        cmd_faw_since_q[index] <= SINCE_MAX;
      end
    end else if (cmd_act_take_p1) begin
      cmd_faw_since_q[0] <= SINCE_ONE;
      for (index = 1; index < FAW_DEPTH; index = index + 1) begin
        cmd_faw_since_q[index] <= cmd_faw_since_q[index-1] +
            {{(SINCE_W - 1) {1'b0}}, (cmd_faw_since_q[index-1] != SINCE_MAX)};
      end
    end else begin
      for (index = 0; index < FAW_DEPTH; index = index + 1) begin
        cmd_faw_since_q[index] <= cmd_faw_since_q[index] +
            {{(SINCE_W - 1) {1'b0}}, (cmd_faw_since_q[index] != SINCE_MAX)};
      end
    end
  end

  // ==========================================================================
  // Results
  // ==========================================================================

  wire cmd_act_group_viol_p1;

  assign cmd_act_group_viol_p1 = cmd_row_act_p1 &
      ((|cmd_rrd_hit_p1) | (|cmd_rrd_l_mask_p1) | (cmd_faw_since_q[FAW_DEPTH-1] < reg_t_faw));

  assign cmd_row_space_mask_p1 = cmd_row_cover_p1 &
      (cmd_row_close_p1 ? cmd_close_mask_p1 :
       (cmd_row_act_p1 | cmd_row_slot_p1) ? cmd_open_mask_p1 : {UOD_NUM_BANKS{1'b0}});

  assign cmd_row_space_viol_p1 = (|cmd_row_space_mask_p1) | cmd_act_group_viol_p1;

  assign cmd_col_space_viol_p1 = cmd_rcd_mask_p1[cmd_col_bank_p1] | (|cmd_ccd_hit_p1);

  // The last ACT to the column bank arrived 1 or 2 cycles before. The counter
  // restarts at 1 in the cycle after the ACT's check.
  assign cmd_col_rcd_floor_p1 = (cmd_act_since_q[cmd_col_bank_p1] < UOD_TRCD_MIN);

endmodule
