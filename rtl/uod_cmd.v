// ============================================================================
// uod_cmd.v : host command checks, bank state and dispatch
// ============================================================================

module uod_cmd (
    input wire clk,
    input wire rst_n,

    // Organization strap
    input wire org_x4,

    // Host row lane (cycle 0)
    input wire        host_row_valid,
    input wire [ 2:0] host_row_op,
    input wire [ 2:0] host_row_bg,
    input wire [ 1:0] host_row_ba,
    input wire [16:0] host_row_row,

    // Host column lane (cycle 0)
    input wire       host_col_valid,
    input wire [1:0] host_col_op,
    input wire [2:0] host_col_bg,
    input wire [1:0] host_col_ba,
    input wire [6:0] host_col_col,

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
    input wire [6:0] reg_viol_clr,

    // Slot and initialization state
    input wire [31:0] ref_busy,
    input wire        ref_init_done,
    input wire        row_init_done,

    // Hard-table state of the row unit
    input wire [31:0] row_rtab_refuse,
    input wire        row_rtab_untrust_valid,
    input wire [ 4:0] row_rtab_untrust_bank,

    // Self-test start and end, repair and reload state
    input wire reg_bist_start,
    input wire bist_end,
    input wire row_rpr_busy,
    input wire row_rpr_take,
    input wire row_rtab_reloading,

    // Violation events of other units
    input wire       mit_bo_viol_valid,
    input wire [4:0] mit_bo_viol_bank,
    input wire       ref_ref_viol_valid,
    input wire [4:0] ref_ref_viol_bank,

    // Row dispatch (cycle 2)
    output reg        cmd_row_valid_p2,
    output reg [ 2:0] cmd_row_op_p2,
    output reg [ 4:0] cmd_row_bank_p2,
    output reg [16:0] cmd_row_row_p2,

    // Slot dispatch (cycle 2)
    output reg       cmd_slot_valid_p2,
    output reg [2:0] cmd_slot_op_p2,
    output reg [4:0] cmd_slot_bank_p2,

    // Neighbor refresh row lookup (cycle 2), bank and row on the row bus
    output reg cmd_nrr_valid_p2,

    // Column dispatch (cycle 2)
    output reg        cmd_col_valid_p2,
    output reg [ 1:0] cmd_col_op_p2,
    output reg [ 4:0] cmd_col_bank_p2,
    output reg [16:0] cmd_col_row_p2,
    output reg [ 5:0] cmd_col_col_p2,
    output reg        cmd_col_half_p2,

    // Captured organization
    output reg cmd_org_x4,

    // Violations and bank state
    output wire [ 6:0] cmd_viol_flags,
    output wire        cmd_viol_first_valid,
    output wire [ 2:0] cmd_viol_first_class,
    output wire [ 4:0] cmd_viol_first_bank,
    output wire [31:0] cmd_open_banks,

    // Self-test start decision (cycle 2)
    output reg cmd_bist_go,
    output reg cmd_bist_refused
);

  // The include files hold more constants than this unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "uod_geom.vh"
  `include "uod_ops.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer HALF_BIT = 0;
  localparam [UOD_NUM_BANKS-1:0] ALL_BANKS = {UOD_NUM_BANKS{1'b1}};
  localparam [UOD_NUM_BANKS-1:0] NO_BANKS = {UOD_NUM_BANKS{1'b0}};

  integer index;


  // ==========================================================================
  // Organization strap
  // ==========================================================================

  reg cmd_org_taken_q;

  // The strap is sampled at the first edge after reset and ignored from then
  // on, so a pin that moves later cannot change the column decode.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_org_x4      <= 1'b0;
      cmd_org_taken_q <= 1'b0;
    end else if (!cmd_org_taken_q) begin
      cmd_org_x4      <= org_x4;
      cmd_org_taken_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Lane registers (cycle 0 to 1)
  // ==========================================================================

  reg                      cmd_row_valid_p1;
  reg [               2:0] cmd_row_op_p1;
  reg [    UOD_BANK_W-1:0] cmd_row_bank_p1;
  reg [     UOD_ROW_W-1:0] cmd_row_row_p1;
  reg                      cmd_col_valid_p1;
  reg [               1:0] cmd_col_op_p1;
  reg [    UOD_BANK_W-1:0] cmd_col_bank_p1;
  reg [UOD_HOST_COL_W-1:0] cmd_col_col_p1;
  reg                      cmd_init_done_p1;

  // The init level is taken in cycle 0 with the commands, so that a row
  // command on the lane before STATUS shows init done is refused.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_row_valid_p1 <= 1'b0;
      cmd_row_op_p1    <= UOD_ROP_ACT;
      cmd_row_bank_p1  <= {UOD_BANK_W{1'b0}};
      cmd_row_row_p1   <= {UOD_ROW_W{1'b0}};
      cmd_col_valid_p1 <= 1'b0;
      cmd_col_op_p1    <= UOD_COP_RD;
      cmd_col_bank_p1  <= {UOD_BANK_W{1'b0}};
      cmd_col_col_p1   <= {UOD_HOST_COL_W{1'b0}};
      cmd_init_done_p1 <= 1'b0;
    end else begin
      cmd_row_valid_p1 <= host_row_valid;
      cmd_row_op_p1    <= host_row_op;
      cmd_row_bank_p1  <= {host_row_bg, host_row_ba};
      cmd_row_row_p1   <= host_row_row;
      cmd_col_valid_p1 <= host_col_valid;
      cmd_col_op_p1    <= host_col_op;
      cmd_col_bank_p1  <= {host_col_bg, host_col_ba};
      cmd_col_col_p1   <= host_col_col;
      cmd_init_done_p1 <= row_init_done & ref_init_done;
    end
  end

  // ==========================================================================
  // Row lane decode (cycle 1)
  // ==========================================================================

  wire                     cmd_row_act_p1;
  wire                     cmd_row_pre_p1;
  wire                     cmd_row_prea_p1;
  wire                     cmd_row_close_p1;
  wire                     cmd_row_slot_p1;
  wire                     cmd_row_nrr_p1;
  wire                     cmd_row_all_p1;
  wire                     cmd_row_sb_p1;
  wire                     cmd_row_known_p1;
  wire [UOD_NUM_BANKS-1:0] cmd_row_onehot_p1;
  wire [UOD_NUM_BANKS-1:0] cmd_row_sb_mask_p1;
  wire [UOD_NUM_BANKS-1:0] cmd_row_cover_p1;

  assign cmd_row_act_p1 = cmd_row_valid_p1 & (cmd_row_op_p1 == UOD_ROP_ACT);
  assign cmd_row_pre_p1 = cmd_row_valid_p1 & (cmd_row_op_p1 == UOD_ROP_PRE);
  assign cmd_row_prea_p1 = cmd_row_valid_p1 & (cmd_row_op_p1 == UOD_ROP_PREA);
  assign cmd_row_close_p1 = cmd_row_pre_p1 | cmd_row_prea_p1;
  assign cmd_row_nrr_p1 = cmd_row_valid_p1 & (cmd_row_op_p1 == UOD_ROP_NRR);
  assign cmd_row_slot_p1 = cmd_row_valid_p1 &
      ((cmd_row_op_p1 == UOD_ROP_REFAB) | (cmd_row_op_p1 == UOD_ROP_REFSB) |
       (cmd_row_op_p1 == UOD_ROP_RFM) | (cmd_row_op_p1 == UOD_ROP_ECSM) |
       (cmd_row_op_p1 == UOD_ROP_NRR));
  assign cmd_row_all_p1 = cmd_row_valid_p1 &
      ((cmd_row_op_p1 == UOD_ROP_PREA) | (cmd_row_op_p1 == UOD_ROP_REFAB) |
       (cmd_row_op_p1 == UOD_ROP_ECSM));
  assign cmd_row_sb_p1 = cmd_row_valid_p1 & (cmd_row_op_p1 == UOD_ROP_REFSB);
  assign cmd_row_known_p1 = cmd_row_act_p1 | cmd_row_close_p1 | cmd_row_slot_p1;

  genvar bank;
  generate
    for (bank = 0; bank < UOD_NUM_BANKS; bank = bank + 1) begin : g_cover
      localparam integer BANK_INDEX = bank;
      localparam [UOD_BA_W-1:0] BANK_BA = BANK_INDEX[UOD_BA_W-1:0];

      assign cmd_row_onehot_p1[bank]  = (cmd_row_bank_p1 == bank);
      assign cmd_row_sb_mask_p1[bank] = (cmd_row_bank_p1[UOD_BA_W-1:0] == BANK_BA);
    end
  endgenerate

  // Banks that the row command touches: one bank, one bank in every group, or all
  assign cmd_row_cover_p1 = cmd_row_all_p1 ? ALL_BANKS :
                            cmd_row_sb_p1  ? cmd_row_sb_mask_p1 :
                            cmd_row_known_p1 ? cmd_row_onehot_p1 : NO_BANKS;

  // ==========================================================================
  // Bank state
  // ==========================================================================

  reg  [UOD_NUM_BANKS-1:0] cmd_open_q;
  reg  [    UOD_ROW_W-1:0] cmd_open_row_q     [0:UOD_NUM_BANKS-1];
  reg  [UOD_NUM_BANKS-1:0] cmd_slot_cover_p2;
  reg  [UOD_NUM_BANKS-1:0] cmd_untrust_q;
  reg                      cmd_bist_period_q;
  wire [UOD_NUM_BANKS-1:0] cmd_busy_p1;
  wire [UOD_NUM_BANKS-1:0] cmd_block_p1;
  wire [UOD_NUM_BANKS-1:0] cmd_untrust_set_p1;
  wire [UOD_NUM_BANKS-1:0] cmd_untrust_p1;

  assign cmd_open_banks = cmd_open_q;

  // The slot dispatched last cycle is not yet in ref_busy, so cover it here.
  assign cmd_busy_p1 = ref_busy | cmd_slot_cover_p2;

  // A self-test period takes every bank like a slot.
  assign cmd_block_p1 = cmd_busy_p1 | {UOD_NUM_BANKS{cmd_bist_period_q}};

  // The row unit's untrust pulse is used in the cycle it arrives, because a
  // column command 3 cycles after the detecting ACT is checked in that cycle.
  assign cmd_untrust_set_p1 = row_rtab_untrust_valid ?
      ({{(UOD_NUM_BANKS - 1) {1'b0}}, 1'b1} << row_rtab_untrust_bank) : NO_BANKS;
  assign cmd_untrust_p1 = cmd_untrust_q | cmd_untrust_set_p1;

  // ==========================================================================
  // Row lane checks
  // ==========================================================================

  wire [UOD_NUM_BANKS-1:0] cmd_row_busy_mask_p1;
  wire [UOD_NUM_BANKS-1:0] cmd_row_open_mask_p1;
  wire [UOD_NUM_BANKS-1:0] cmd_row_space_mask_p1;
  wire [UOD_NUM_BANKS-1:0] cmd_row_floor_mask_p1;
  wire [UOD_NUM_BANKS-1:0] cmd_row_state_mask_p1;
  wire                     cmd_row_floor_viol_p1;
  wire                     cmd_row_space_viol_p1;
  wire                     cmd_row_init_viol_p1;
  wire                     cmd_row_slot_viol_p1;
  wire                     cmd_row_state_viol_p1;
  wire                     cmd_row_table_viol_p1;
  wire                     cmd_row_noop_p1;
  wire                     cmd_row_accept_p1;

  assign cmd_row_busy_mask_p1 = cmd_row_cover_p1 & cmd_block_p1;
  assign cmd_row_open_mask_p1 = cmd_row_cover_p1 & cmd_open_q;

  assign cmd_row_init_viol_p1 = cmd_row_known_p1 & ~cmd_init_done_p1;
  assign cmd_row_slot_viol_p1 = cmd_row_known_p1 & cmd_init_done_p1 & (|cmd_row_busy_mask_p1);
  assign cmd_row_state_viol_p1 = cmd_init_done_p1 & ~(|cmd_row_busy_mask_p1) &
      (((cmd_row_act_p1 | cmd_row_slot_p1) & (|cmd_row_open_mask_p1)) | cmd_row_floor_viol_p1);

  // Only ACT and NRR need the bank's mapping, so only they are refused.
  assign cmd_row_table_viol_p1 = (cmd_row_act_p1 | cmd_row_nrr_p1) & cmd_init_done_p1 &
      ~(|cmd_row_busy_mask_p1) & ~(|cmd_row_open_mask_p1) & ~cmd_row_floor_viol_p1 &
      (|(cmd_row_cover_p1 & row_rtab_refuse));

  // PRE to a closed bank is legal and does nothing
  assign cmd_row_noop_p1 = cmd_row_pre_p1 & cmd_init_done_p1 & ~(|cmd_row_busy_mask_p1) &
      ~(|cmd_row_open_mask_p1);

  assign cmd_row_accept_p1 = cmd_row_known_p1 & cmd_init_done_p1 & ~cmd_row_slot_viol_p1 &
      ~cmd_row_state_viol_p1 & ~cmd_row_table_viol_p1 & ~cmd_row_noop_p1;

  // ==========================================================================
  // Column lane checks
  // ==========================================================================

  // The column lane sees the bank state from before the row command of the
  // same cycle.
  wire cmd_col_known_p1;
  wire cmd_col_reads_p1;
  wire cmd_col_rcd_floor_p1;
  wire cmd_col_early_p1;
  wire cmd_col_slot_viol_p1;
  wire cmd_col_state_viol_p1;
  wire cmd_col_table_viol_p1;
  wire cmd_col_accept_p1;
  wire cmd_col_space_viol_p1;

  assign cmd_col_known_p1 = cmd_col_valid_p1 &
      ((cmd_col_op_p1 == UOD_COP_RD) | (cmd_col_op_p1 == UOD_COP_WR) |
       (cmd_col_op_p1 == UOD_COP_WRM));

  // Commands that read the array in cycle 2 would meet a row that lane A has
  // not opened yet, so they are dropped under the tRCD floor.
  assign cmd_col_reads_p1 = (cmd_col_op_p1 == UOD_COP_RD) | (cmd_col_op_p1 == UOD_COP_WRM) |
      (cmd_org_x4 & (cmd_col_op_p1 == UOD_COP_WR));
  assign cmd_col_early_p1 = cmd_col_reads_p1 & cmd_col_rcd_floor_p1;

  assign cmd_col_slot_viol_p1 = cmd_col_known_p1 & cmd_block_p1[cmd_col_bank_p1];
  assign cmd_col_state_viol_p1 = cmd_col_known_p1 & ~cmd_block_p1[cmd_col_bank_p1] &
      (~cmd_open_q[cmd_col_bank_p1] | cmd_col_early_p1);
  assign cmd_col_table_viol_p1 = cmd_col_known_p1 & ~cmd_block_p1[cmd_col_bank_p1] &
      cmd_open_q[cmd_col_bank_p1] & ~cmd_col_early_p1 & cmd_untrust_p1[cmd_col_bank_p1];
  assign cmd_col_accept_p1 = cmd_col_known_p1 & ~cmd_col_slot_viol_p1 & ~cmd_col_state_viol_p1 &
      ~cmd_col_table_viol_p1;

  // ==========================================================================
  // Array floors of PRE and slot commands
  // ==========================================================================

  // Lane A takes a PRE in its cycle 4, but the write-back of an ACT and the
  // codeword write of a WR or WRM land in their cycle 6. A PRE within one
  // cycle of the ACT, or within one cycle of the write or beside it, would
  // close the row first, so it is dropped. A slot command one cycle after a
  // PRE would let lane B open the bank 6 cycles after lane A closed it.
  wire                     cmd_col_write_take_p1;
  wire                     cmd_col_write_here_p1;
  wire [UOD_NUM_BANKS-1:0] cmd_col_write_mask_p1;
  wire [UOD_NUM_BANKS-1:0] cmd_due_banks;
  wire [UOD_NUM_BANKS-1:0] cmd_pre_banks;
  wire                     cmd_row_owed_p1;
  wire                     cmd_row_after_pre_p1;

  assign cmd_col_write_take_p1 = cmd_col_accept_p1 & (cmd_col_op_p1 != UOD_COP_RD);
  assign cmd_col_write_here_p1 = cmd_col_write_take_p1 &
      (cmd_row_prea_p1 | (cmd_col_bank_p1 == cmd_row_bank_p1));
  assign cmd_col_write_mask_p1 = cmd_col_write_take_p1 ?
      ({{(UOD_NUM_BANKS - 1) {1'b0}}, 1'b1} << cmd_col_bank_p1) : NO_BANKS;

  assign cmd_row_owed_p1 = cmd_row_close_p1 &
      ((|(cmd_row_cover_p1 & cmd_due_banks)) | cmd_col_write_here_p1);
  assign cmd_row_after_pre_p1 = cmd_row_slot_p1 & (|(cmd_row_cover_p1 & cmd_pre_banks));
  assign cmd_row_floor_viol_p1 = cmd_row_owed_p1 | cmd_row_after_pre_p1;

  // First-violation bank of a state drop
  assign cmd_row_floor_mask_p1 = cmd_row_cover_p1 &
      (cmd_row_close_p1 ? (cmd_due_banks | cmd_col_write_mask_p1) : cmd_pre_banks);
  assign cmd_row_state_mask_p1 = (cmd_row_close_p1 | ~(|cmd_row_open_mask_p1)) ?
      cmd_row_floor_mask_p1 : cmd_row_open_mask_p1;

  // ==========================================================================
  // Spacing
  // ==========================================================================

  uod_cmd_spacing u_spacing (
      .clk                  (clk),
      .rst_n                (rst_n),
      .reg_t_rcd            (reg_t_rcd),
      .reg_t_rp             (reg_t_rp),
      .reg_t_ras            (reg_t_ras),
      .reg_t_rc             (reg_t_rc),
      .reg_t_rrd_s          (reg_t_rrd_s),
      .reg_t_rrd_l          (reg_t_rrd_l),
      .reg_t_faw            (reg_t_faw),
      .reg_t_ccd_s          (reg_t_ccd_s),
      .reg_t_ccd_l          (reg_t_ccd_l),
      .reg_t_ccd_l_wr       (reg_t_ccd_l_wr),
      .reg_t_ccd_m          (reg_t_ccd_m),
      .reg_t_wtr_s          (reg_t_wtr_s),
      .reg_t_wtr_l          (reg_t_wtr_l),
      .reg_t_rtw            (reg_t_rtw),
      .reg_t_wr             (reg_t_wr),
      .reg_t_rtp            (reg_t_rtp),
      .cmd_row_act_p1       (cmd_row_act_p1),
      .cmd_row_close_p1     (cmd_row_close_p1),
      .cmd_row_slot_p1      (cmd_row_slot_p1),
      .cmd_row_bank_p1      (cmd_row_bank_p1),
      .cmd_row_cover_p1     (cmd_row_cover_p1),
      .cmd_row_accept_p1    (cmd_row_accept_p1),
      .cmd_col_op_p1        (cmd_col_op_p1),
      .cmd_col_bank_p1      (cmd_col_bank_p1),
      .cmd_col_accept_p1    (cmd_col_accept_p1),
      .cmd_open_banks       (cmd_open_q),
      .cmd_row_space_mask_p1(cmd_row_space_mask_p1),
      .cmd_row_space_viol_p1(cmd_row_space_viol_p1),
      .cmd_col_space_viol_p1(cmd_col_space_viol_p1),
      .cmd_col_rcd_floor_p1 (cmd_col_rcd_floor_p1),
      .cmd_due_banks        (cmd_due_banks),
      .cmd_pre_banks        (cmd_pre_banks)
  );

  // ==========================================================================
  // Bank state update
  // ==========================================================================

  reg [UOD_NUM_BANKS-1:0] cmd_open_next_p1;

  always @(*) begin
    cmd_open_next_p1 = cmd_open_q;
    if (cmd_row_accept_p1 & cmd_row_act_p1) begin
      cmd_open_next_p1 = cmd_open_q | cmd_row_onehot_p1;
    end else if (cmd_row_accept_p1 & cmd_row_close_p1) begin
      cmd_open_next_p1 = cmd_open_q & ~cmd_row_cover_p1;
    end
  end

  // A mark lives only on an open bank. A PRE or PREA in the cycle of the
  // untrust pulse closes the bank and leaves no mark behind.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_open_q    <= NO_BANKS;
      cmd_untrust_q <= NO_BANKS;
    end else begin
      cmd_open_q    <= cmd_open_next_p1;
      cmd_untrust_q <= cmd_untrust_p1 & cmd_open_next_p1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (index = 0; index < UOD_NUM_BANKS; index = index + 1) begin
        cmd_open_row_q[index] <= {UOD_ROW_W{1'b0}};
      end
    end else if (cmd_row_accept_p1 & cmd_row_act_p1) begin
      cmd_open_row_q[cmd_row_bank_p1] <= cmd_row_row_p1;
    end
  end

  // ==========================================================================
  // Self-test start and period
  // ==========================================================================

  wire cmd_row_holds_p1;
  wire cmd_bist_ok_p1;
  reg  cmd_bist_end_q;

  // The start is decided with the row command of the write cycle. An executed
  // ACT or slot command refuses it even though the bank state does not show
  // it yet. A slot command includes NRR.
  assign cmd_row_holds_p1 = cmd_row_accept_p1 & (cmd_row_act_p1 | cmd_row_slot_p1);

  assign cmd_bist_ok_p1 = row_init_done & ref_init_done & ~(|cmd_open_next_p1) &
      ~(|cmd_busy_p1) & ~row_rtab_reloading & ~row_rpr_busy & ~row_rpr_take &
      ~cmd_row_holds_p1 & ~cmd_bist_period_q;

  // The end pulse is delayed one cycle, so the command that arrives with it
  // is still dropped and BIST_STAT shows the period over from the next one.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_bist_go       <= 1'b0;
      cmd_bist_refused  <= 1'b0;
      cmd_bist_end_q    <= 1'b0;
      cmd_bist_period_q <= 1'b0;
    end else begin
      cmd_bist_go      <= reg_bist_start & cmd_bist_ok_p1;
      cmd_bist_refused <= reg_bist_start & ~cmd_bist_ok_p1;
      cmd_bist_end_q   <= bist_end;
      if (reg_bist_start & cmd_bist_ok_p1) begin
        cmd_bist_period_q <= 1'b1;
      end else if (cmd_bist_end_q) begin
        cmd_bist_period_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Column decode
  // ==========================================================================

  wire [UOD_COL_W-1:0] cmd_col_cw_p1;
  wire                 cmd_col_half_p1;

  assign cmd_col_cw_p1 = cmd_org_x4 ? cmd_col_col_p1[UOD_HOST_COL_W-1:HALF_BIT+1] :
      cmd_col_col_p1[UOD_COL_W-1:0];
  assign cmd_col_half_p1 = cmd_org_x4 & cmd_col_col_p1[HALF_BIT];

  // ==========================================================================
  // Dispatch (cycle 1 to 2)
  // ==========================================================================

  reg [2:0] cmd_row_aop_p1;
  reg [2:0] cmd_row_slot_op_p1;
  reg [4:0] cmd_row_slot_bank_p1;

  always @(*) begin
    cmd_row_aop_p1       = UOD_AOP_ACT;
    cmd_row_slot_op_p1   = UOD_SLOT_REFAB;
    cmd_row_slot_bank_p1 = {UOD_BANK_W{1'b0}};
    case (cmd_row_op_p1)
      UOD_ROP_PRE: cmd_row_aop_p1 = UOD_AOP_PRE;
      UOD_ROP_PREA: cmd_row_aop_p1 = UOD_AOP_PREA;
      UOD_ROP_REFSB: begin
        cmd_row_slot_op_p1   = UOD_SLOT_REFSB;
        cmd_row_slot_bank_p1 = {{UOD_BG_W{1'b0}}, cmd_row_bank_p1[UOD_BA_W-1:0]};
      end
      UOD_ROP_RFM: begin
        cmd_row_slot_op_p1   = UOD_SLOT_RFM;
        cmd_row_slot_bank_p1 = cmd_row_bank_p1;
      end
      UOD_ROP_ECSM: cmd_row_slot_op_p1 = UOD_SLOT_ECSM;
      UOD_ROP_NRR: begin
        cmd_row_slot_op_p1   = UOD_SLOT_NRR;
        cmd_row_slot_bank_p1 = cmd_row_bank_p1;
      end
      default: ;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_row_valid_p2  <= 1'b0;
      cmd_row_op_p2     <= UOD_AOP_ACT;
      cmd_row_bank_p2   <= {UOD_BANK_W{1'b0}};
      cmd_row_row_p2    <= {UOD_ROW_W{1'b0}};
      cmd_slot_valid_p2 <= 1'b0;
      cmd_slot_op_p2    <= UOD_SLOT_REFAB;
      cmd_slot_bank_p2  <= {UOD_BANK_W{1'b0}};
      cmd_slot_cover_p2 <= NO_BANKS;
      cmd_nrr_valid_p2  <= 1'b0;
      cmd_col_valid_p2  <= 1'b0;
      cmd_col_op_p2     <= UOD_COP_RD;
      cmd_col_bank_p2   <= {UOD_BANK_W{1'b0}};
      cmd_col_row_p2    <= {UOD_ROW_W{1'b0}};
      cmd_col_col_p2    <= {UOD_COL_W{1'b0}};
      cmd_col_half_p2   <= 1'b0;
    end else begin
      cmd_row_valid_p2  <= cmd_row_accept_p1 & ~cmd_row_slot_p1;
      cmd_row_op_p2     <= cmd_row_aop_p1;
      cmd_row_bank_p2   <= cmd_row_bank_p1;
      cmd_row_row_p2    <= cmd_row_row_p1;
      cmd_slot_valid_p2 <= cmd_row_accept_p1 & cmd_row_slot_p1;
      cmd_slot_op_p2    <= cmd_row_slot_op_p1;
      cmd_slot_bank_p2  <= cmd_row_slot_bank_p1;
      cmd_slot_cover_p2 <= (cmd_row_accept_p1 & cmd_row_slot_p1) ? cmd_row_cover_p1 : NO_BANKS;
      cmd_nrr_valid_p2  <= cmd_row_accept_p1 & cmd_row_nrr_p1;
      cmd_col_valid_p2  <= cmd_col_accept_p1;
      cmd_col_op_p2     <= cmd_col_op_p1;
      cmd_col_bank_p2   <= cmd_col_bank_p1;
      cmd_col_row_p2    <= cmd_open_row_q[cmd_col_bank_p1];
      cmd_col_col_p2    <= cmd_col_cw_p1;
      cmd_col_half_p2   <= cmd_col_half_p1;
    end
  end

  // ==========================================================================
  // Violation flags
  // ==========================================================================

  uod_cmd_viol u_viol (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cmd_row_cover_p1     (cmd_row_cover_p1),
      .cmd_row_busy_mask_p1 (cmd_row_busy_mask_p1),
      .cmd_row_state_mask_p1(cmd_row_state_mask_p1),
      .cmd_row_space_mask_p1(cmd_row_space_mask_p1),
      .cmd_row_init_viol_p1 (cmd_row_init_viol_p1),
      .cmd_row_slot_viol_p1 (cmd_row_slot_viol_p1),
      .cmd_row_state_viol_p1(cmd_row_state_viol_p1),
      .cmd_row_table_viol_p1(cmd_row_table_viol_p1),
      .cmd_row_space_viol_p1(cmd_row_space_viol_p1),
      .cmd_row_accept_p1    (cmd_row_accept_p1),
      .cmd_col_bank_p1      (cmd_col_bank_p1),
      .cmd_col_slot_viol_p1 (cmd_col_slot_viol_p1),
      .cmd_col_state_viol_p1(cmd_col_state_viol_p1),
      .cmd_col_table_viol_p1(cmd_col_table_viol_p1),
      .cmd_col_space_viol_p1(cmd_col_space_viol_p1),
      .cmd_col_accept_p1    (cmd_col_accept_p1),
      .mit_bo_viol_valid    (mit_bo_viol_valid),
      .mit_bo_viol_bank     (mit_bo_viol_bank),
      .ref_ref_viol_valid   (ref_ref_viol_valid),
      .ref_ref_viol_bank    (ref_ref_viol_bank),
      .reg_viol_clr         (reg_viol_clr),
      .cmd_viol_flags       (cmd_viol_flags),
      .cmd_viol_first_valid (cmd_viol_first_valid),
      .cmd_viol_first_class (cmd_viol_first_class),
      .cmd_viol_first_bank  (cmd_viol_first_bank)
  );

endmodule
