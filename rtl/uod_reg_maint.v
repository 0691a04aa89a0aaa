// ============================================================================
// uod_reg_maint.v : mitigation, ECS, transparency and repair registers
// ============================================================================

module uod_reg_maint (
    input wire clk,
    input wire rst_n,

    // Decoded register access
    input wire       reg_write,
    input wire       reg_read,
    input wire [7:0] reg_addr,
    input wire [7:0] reg_wdata,

    // Mitigation
    output reg [10:0] reg_mit_thr,
    output reg [10:0] reg_mit_pthr,
    output reg        reg_mit_radius2,
    output reg [ 7:0] reg_mit_bolim,
    output reg [15:0] reg_mit_hold,

    // ECS
    output reg [ 1:0] reg_ecs_mode,
    output reg [ 5:0] reg_ecs_hours,
    output reg [ 6:0] reg_ecs_rthr,
    output reg        reg_ecs_tmode_en,
    output reg [ 4:0] reg_ecs_tmode_k,
    output reg [27:0] reg_ecs_preset_pos,

    // Repair
    output reg [ 4:0] reg_rpr_bank,
    output reg [16:0] reg_sppr_row,
    output reg [16:0] reg_hppr_row,

    // Status from the units
    input wire [31:0] mit_pending,
    input wire        mit_ovf_flag,
    input wire [31:0] mit_held,
    input wire        mit_nrr_drop_flag,
    input wire [ 4:0] mit_nrr_drop_bank,
    input wire [15:0] mit_ovf_cnt,
    input wire [15:0] act_perr_cnt,
    input wire [27:0] ecs_pos,
    input wire        ecs_behind,
    input wire        ecs_active,
    input wire [23:0] trn_ec,
    input wire [23:0] trn_ue,
    input wire [ 4:0] trn_row_bank,
    input wire [16:0] trn_row_row,
    input wire [ 6:0] trn_rowcnt,
    input wire [15:0] trn_passcnt,
    input wire        row_init_done,
    input wire        row_rpr_busy,
    input wire        row_rpr_err,
    input wire [ 3:0] row_soft_used,
    input wire [ 7:0] row_hard_used,

    // Read byte of this group
    output reg [7:0] reg_maint_rdata
);

  // The include files hold more constants than this group uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "uod_geom.vh"
  `include "uod_ops.vh"
  `include "uod_timing.vh"
  `include "uod_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BYTE_W = 8;
  localparam [7:0] ZERO_BYTE = 8'h00;

  // Byte offsets inside multi-byte registers
  localparam [7:0] BYTE1 = 8'd1;
  localparam [7:0] BYTE2 = 8'd2;
  localparam [7:0] BYTE3 = 8'd3;

  // Field widths that the register map leaves implicit
  localparam integer THR_W = 11;
  localparam integer OVFCNT_W = 16;
  localparam integer HOURS_W = 6;
  localparam integer RTHR_W = 7;
  localparam integer TMODE_K_W = 5;
  localparam integer PASSCNT_W = 16;
  localparam integer EC_W = 24;
  localparam integer ECSROW_W = 22;
  localparam integer MODE_W = 2;

  `include "uod_reg_access.vh"

  // ==========================================================================
  // Mitigation
  // ==========================================================================

  reg [BYTE_W-1:0] reg_mit_thr_stage;
  reg [BYTE_W-1:0] reg_mit_pthr_stage;
  reg [BYTE_W-1:0] reg_mit_hold_stage;
  reg [UOD_NUM_BANKS-BYTE_W-1:0] reg_mit_pend_latch;
  reg [UOD_NUM_BANKS-BYTE_W-1:0] reg_nrr_pend_latch;
  reg [OVFCNT_W-BYTE_W-1:0] reg_mit_ovfcnt_latch;
  reg [OVFCNT_W-BYTE_W-1:0] reg_act_perrcnt_latch;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_mit_radius2       <= 1'b1;
      reg_mit_thr           <= UOD_MIT_THR_RST;
      reg_mit_pthr          <= UOD_MIT_PTHR_RST;
      reg_mit_bolim         <= UOD_MIT_BOLIM_RST;
      reg_mit_hold          <= UOD_MIT_HOLD_RST;
      reg_mit_thr_stage     <= UOD_MIT_THR_RST[BYTE_W-1:0];
      reg_mit_pthr_stage    <= UOD_MIT_PTHR_RST[BYTE_W-1:0];
      reg_mit_hold_stage    <= UOD_MIT_HOLD_RST[BYTE_W-1:0];
      reg_mit_pend_latch    <= {(UOD_NUM_BANKS - BYTE_W) {1'b0}};
      reg_nrr_pend_latch    <= {(UOD_NUM_BANKS - BYTE_W) {1'b0}};
      reg_mit_ovfcnt_latch  <= {(OVFCNT_W - BYTE_W) {1'b0}};
      reg_act_perrcnt_latch <= {(OVFCNT_W - BYTE_W) {1'b0}};
    end else begin
      if (write_at(UOD_REG_MIT_CTL)) reg_mit_radius2 <= reg_wdata[UOD_MIT_CTL_RADIUS2];
      if (write_at(UOD_REG_MIT_THR)) reg_mit_thr_stage <= reg_wdata;
      if (write_at(UOD_REG_MIT_THR + BYTE1)) begin
        reg_mit_thr <= {reg_wdata[THR_W-BYTE_W-1:0], reg_mit_thr_stage};
      end
      if (write_at(UOD_REG_MIT_PTHR)) reg_mit_pthr_stage <= reg_wdata;
      if (write_at(UOD_REG_MIT_PTHR + BYTE1)) begin
        reg_mit_pthr <= {reg_wdata[THR_W-BYTE_W-1:0], reg_mit_pthr_stage};
      end
      if (write_at(UOD_REG_MIT_BOLIM)) reg_mit_bolim <= reg_wdata;
      if (write_at(UOD_REG_MIT_HOLD)) reg_mit_hold_stage <= reg_wdata;
      if (write_at(UOD_REG_MIT_HOLD + BYTE1)) begin
        reg_mit_hold <= {reg_wdata, reg_mit_hold_stage};
      end
      if (read_at(UOD_REG_MIT_PEND)) reg_mit_pend_latch <= mit_pending[UOD_NUM_BANKS-1:BYTE_W];
      if (read_at(UOD_REG_NRR_PEND)) reg_nrr_pend_latch <= mit_held[UOD_NUM_BANKS-1:BYTE_W];
      if (read_at(UOD_REG_MIT_OVFCNT)) reg_mit_ovfcnt_latch <= mit_ovf_cnt[OVFCNT_W-1:BYTE_W];
      if (read_at(UOD_REG_ACT_PERRCNT)) reg_act_perrcnt_latch <= act_perr_cnt[OVFCNT_W-1:BYTE_W];
    end
  end

  // ==========================================================================
  // ECS and transparency
  // ==========================================================================

  reg [            HOURS_W-1:0] reg_ecs_hours_q;
  reg [           3*BYTE_W-1:0] reg_ecs_pos_stage;
  reg [UOD_ECSPOS_W-BYTE_W-1:0] reg_ecs_pos_latch;
  reg [        EC_W-BYTE_W-1:0] reg_ecs_ec_latch;
  reg [        EC_W-BYTE_W-1:0] reg_ecs_ue_latch;
  reg [    ECSROW_W-BYTE_W-1:0] reg_ecs_row_latch;
  reg [   PASSCNT_W-BYTE_W-1:0] reg_ecs_passcnt_latch;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_ecs_mode          <= UOD_ECS_OFF;
      reg_ecs_hours_q       <= UOD_ECS_HOURS_RST;
      reg_ecs_hours         <= UOD_ECS_HOURS_RST;
      reg_ecs_rthr          <= UOD_ECS_RTHR_RST;
      reg_ecs_tmode_en      <= 1'b0;
      reg_ecs_tmode_k       <= {TMODE_K_W{1'b0}};
      reg_ecs_pos_stage     <= {(3 * BYTE_W) {1'b0}};
      reg_ecs_preset_pos    <= {UOD_ECSPOS_W{1'b0}};
      reg_ecs_pos_latch     <= {(UOD_ECSPOS_W - BYTE_W) {1'b0}};
      reg_ecs_ec_latch      <= {(EC_W - BYTE_W) {1'b0}};
      reg_ecs_ue_latch      <= {(EC_W - BYTE_W) {1'b0}};
      reg_ecs_row_latch     <= {(ECSROW_W - BYTE_W) {1'b0}};
      reg_ecs_passcnt_latch <= {(PASSCNT_W - BYTE_W) {1'b0}};
    end else begin
      if (write_at(UOD_REG_ECS_CTL)) reg_ecs_mode <= reg_wdata[MODE_W-1:0];
      if (write_at(UOD_REG_ECS_HOURS)) begin
        reg_ecs_hours_q <= reg_wdata[HOURS_W-1:0];
        reg_ecs_hours   <= (reg_wdata[HOURS_W-1:0] < UOD_ECS_HOURS_MIN) ? UOD_ECS_HOURS_MIN :
                           (reg_wdata[HOURS_W-1:0] > UOD_ECS_HOURS_MAX) ? UOD_ECS_HOURS_MAX :
                           reg_wdata[HOURS_W-1:0];
      end
      if (write_at(UOD_REG_ECS_RTHR)) reg_ecs_rthr <= reg_wdata[RTHR_W-1:0];
      if (write_at(UOD_REG_ECS_TMODE)) begin
        reg_ecs_tmode_en <= reg_wdata[UOD_ECS_TMODE_EN];
        reg_ecs_tmode_k  <= reg_wdata[TMODE_K_W-1:0];
      end

      if (write_at(UOD_REG_ECS_POS)) reg_ecs_pos_stage[0+:BYTE_W] <= reg_wdata;
      if (write_at(UOD_REG_ECS_POS + BYTE1)) reg_ecs_pos_stage[BYTE_W+:BYTE_W] <= reg_wdata;
      if (write_at(UOD_REG_ECS_POS + BYTE2)) reg_ecs_pos_stage[2*BYTE_W+:BYTE_W] <= reg_wdata;
      if (write_at(UOD_REG_ECS_POS + BYTE3)) begin
        reg_ecs_preset_pos <= {reg_wdata[UOD_ECSPOS_W-3*BYTE_W-1:0], reg_ecs_pos_stage};
      end

      if (read_at(UOD_REG_ECS_POS)) reg_ecs_pos_latch <= ecs_pos[UOD_ECSPOS_W-1:BYTE_W];
      if (read_at(UOD_REG_ECS_EC)) reg_ecs_ec_latch <= trn_ec[EC_W-1:BYTE_W];
      if (read_at(UOD_REG_ECS_UE)) reg_ecs_ue_latch <= trn_ue[EC_W-1:BYTE_W];
      if (read_at(UOD_REG_ECS_ROW))
        reg_ecs_row_latch <= {trn_row_bank, trn_row_row[UOD_ROW_W-1:BYTE_W]};
      if (read_at(UOD_REG_ECS_PASSCNT)) reg_ecs_passcnt_latch <= trn_passcnt[PASSCNT_W-1:BYTE_W];
    end
  end

  // ==========================================================================
  // Repair
  // ==========================================================================

  reg [2*BYTE_W-1:0] reg_sppr_stage;
  reg [2*BYTE_W-1:0] reg_hppr_stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_rpr_bank   <= {UOD_BANK_W{1'b0}};
      reg_sppr_row   <= {UOD_ROW_W{1'b0}};
      reg_hppr_row   <= {UOD_ROW_W{1'b0}};
      reg_sppr_stage <= {(2 * BYTE_W) {1'b0}};
      reg_hppr_stage <= {(2 * BYTE_W) {1'b0}};
    end else begin
      if (write_at(UOD_REG_RPR_BANK)) reg_rpr_bank <= reg_wdata[UOD_BANK_W-1:0];
      if (write_at(UOD_REG_SPPR_ROW)) reg_sppr_stage[0+:BYTE_W] <= reg_wdata;
      if (write_at(UOD_REG_SPPR_ROW + BYTE1)) reg_sppr_stage[BYTE_W+:BYTE_W] <= reg_wdata;
      if (write_at(UOD_REG_SPPR_ROW + BYTE2)) begin
        reg_sppr_row <= {reg_wdata[UOD_ROW_W-2*BYTE_W-1:0], reg_sppr_stage};
      end
      if (write_at(UOD_REG_HPPR_ROW)) reg_hppr_stage[0+:BYTE_W] <= reg_wdata;
      if (write_at(UOD_REG_HPPR_ROW + BYTE1)) reg_hppr_stage[BYTE_W+:BYTE_W] <= reg_wdata;
      if (write_at(UOD_REG_HPPR_ROW + BYTE2)) begin
        reg_hppr_row <= {reg_wdata[UOD_ROW_W-2*BYTE_W-1:0], reg_hppr_stage};
      end
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================

  always @(*) begin
    reg_maint_rdata = ZERO_BYTE;
    case (reg_addr)
      UOD_REG_MIT_CTL:             reg_maint_rdata = {7'b0000000, reg_mit_radius2};
      UOD_REG_MIT_THR:             reg_maint_rdata = reg_mit_thr[0+:BYTE_W];
      UOD_REG_MIT_THR + BYTE1:     reg_maint_rdata = {5'b00000, reg_mit_thr[THR_W-1:BYTE_W]};
      UOD_REG_MIT_PTHR:            reg_maint_rdata = reg_mit_pthr[0+:BYTE_W];
      UOD_REG_MIT_PTHR + BYTE1:    reg_maint_rdata = {5'b00000, reg_mit_pthr[THR_W-1:BYTE_W]};
      UOD_REG_MIT_BOLIM:           reg_maint_rdata = reg_mit_bolim;
      UOD_REG_MIT_HOLD:            reg_maint_rdata = reg_mit_hold[0+:BYTE_W];
      UOD_REG_MIT_HOLD + BYTE1:    reg_maint_rdata = reg_mit_hold[BYTE_W+:BYTE_W];
      UOD_REG_MIT_PEND:            reg_maint_rdata = mit_pending[0+:BYTE_W];
      UOD_REG_MIT_PEND + BYTE1:    reg_maint_rdata = reg_mit_pend_latch[0+:BYTE_W];
      UOD_REG_MIT_PEND + BYTE2:    reg_maint_rdata = reg_mit_pend_latch[BYTE_W+:BYTE_W];
      UOD_REG_MIT_PEND + BYTE3:    reg_maint_rdata = reg_mit_pend_latch[2*BYTE_W+:BYTE_W];
      UOD_REG_MIT_STAT: begin
        reg_maint_rdata[UOD_MIT_STAT_OVF]      = mit_ovf_flag;
        reg_maint_rdata[UOD_MIT_STAT_NRR_DROP] = mit_nrr_drop_flag;
      end
      UOD_REG_MIT_OVFCNT:          reg_maint_rdata = mit_ovf_cnt[0+:BYTE_W];
      UOD_REG_MIT_OVFCNT + BYTE1:  reg_maint_rdata = reg_mit_ovfcnt_latch[0+:BYTE_W];
      UOD_REG_ACT_PERRCNT:         reg_maint_rdata = act_perr_cnt[0+:BYTE_W];
      UOD_REG_ACT_PERRCNT + BYTE1: reg_maint_rdata = reg_act_perrcnt_latch[0+:BYTE_W];
      UOD_REG_NRR_PEND:            reg_maint_rdata = mit_held[0+:BYTE_W];
      UOD_REG_NRR_PEND + BYTE1:    reg_maint_rdata = reg_nrr_pend_latch[0+:BYTE_W];
      UOD_REG_NRR_PEND + BYTE2:    reg_maint_rdata = reg_nrr_pend_latch[BYTE_W+:BYTE_W];
      UOD_REG_NRR_PEND + BYTE3:    reg_maint_rdata = reg_nrr_pend_latch[2*BYTE_W+:BYTE_W];
      UOD_REG_NRR_DROP:            reg_maint_rdata = {3'b000, mit_nrr_drop_bank};

      UOD_REG_ECS_CTL:         reg_maint_rdata = {6'b000000, reg_ecs_mode};
      UOD_REG_ECS_HOURS:       reg_maint_rdata = {2'b00, reg_ecs_hours_q};
      UOD_REG_ECS_RTHR:        reg_maint_rdata = {1'b0, reg_ecs_rthr};
      UOD_REG_ECS_TMODE:       reg_maint_rdata = {reg_ecs_tmode_en, 2'b00, reg_ecs_tmode_k};
      UOD_REG_ECS_STAT:        reg_maint_rdata = {6'b000000, ecs_active, ecs_behind};
      UOD_REG_ECS_POS:         reg_maint_rdata = ecs_pos[0+:BYTE_W];
      UOD_REG_ECS_POS + BYTE1: reg_maint_rdata = reg_ecs_pos_latch[0+:BYTE_W];
      UOD_REG_ECS_POS + BYTE2: reg_maint_rdata = reg_ecs_pos_latch[BYTE_W+:BYTE_W];
      UOD_REG_ECS_POS + BYTE3: begin
        reg_maint_rdata = {4'h0, reg_ecs_pos_latch[UOD_ECSPOS_W-BYTE_W-1:2*BYTE_W]};
      end

      UOD_REG_ECS_EC:              reg_maint_rdata = trn_ec[0+:BYTE_W];
      UOD_REG_ECS_EC + BYTE1:      reg_maint_rdata = reg_ecs_ec_latch[0+:BYTE_W];
      UOD_REG_ECS_EC + BYTE2:      reg_maint_rdata = reg_ecs_ec_latch[BYTE_W+:BYTE_W];
      UOD_REG_ECS_UE:              reg_maint_rdata = trn_ue[0+:BYTE_W];
      UOD_REG_ECS_UE + BYTE1:      reg_maint_rdata = reg_ecs_ue_latch[0+:BYTE_W];
      UOD_REG_ECS_UE + BYTE2:      reg_maint_rdata = reg_ecs_ue_latch[BYTE_W+:BYTE_W];
      UOD_REG_ECS_ROW:             reg_maint_rdata = trn_row_row[0+:BYTE_W];
      UOD_REG_ECS_ROW + BYTE1:     reg_maint_rdata = reg_ecs_row_latch[0+:BYTE_W];
      UOD_REG_ECS_ROW + BYTE2: begin
        reg_maint_rdata = {2'b00, reg_ecs_row_latch[ECSROW_W-BYTE_W-1:BYTE_W]};
      end
      UOD_REG_ECS_ROWCNT:          reg_maint_rdata = {1'b0, trn_rowcnt};
      UOD_REG_ECS_PASSCNT:         reg_maint_rdata = trn_passcnt[0+:BYTE_W];
      UOD_REG_ECS_PASSCNT + BYTE1: reg_maint_rdata = reg_ecs_passcnt_latch[0+:BYTE_W];

      UOD_REG_RPR_BANK:         reg_maint_rdata = {3'b000, reg_rpr_bank};
      UOD_REG_SPPR_ROW:         reg_maint_rdata = reg_sppr_row[0+:BYTE_W];
      UOD_REG_SPPR_ROW + BYTE1: reg_maint_rdata = reg_sppr_row[BYTE_W+:BYTE_W];
      UOD_REG_SPPR_ROW + BYTE2: reg_maint_rdata = {7'b0000000, reg_sppr_row[UOD_ROW_W-1]};
      UOD_REG_HPPR_ROW:         reg_maint_rdata = reg_hppr_row[0+:BYTE_W];
      UOD_REG_HPPR_ROW + BYTE1: reg_maint_rdata = reg_hppr_row[BYTE_W+:BYTE_W];
      UOD_REG_HPPR_ROW + BYTE2: reg_maint_rdata = {7'b0000000, reg_hppr_row[UOD_ROW_W-1]};
      UOD_REG_RPR_STAT: begin
        reg_maint_rdata[UOD_RPR_STAT_BUSY]   = row_rpr_busy;
        reg_maint_rdata[UOD_RPR_STAT_ERR]    = row_rpr_err;
        reg_maint_rdata[UOD_RPR_STAT_LOADED] = row_init_done;
      end
      UOD_REG_RPR_SOFT:         reg_maint_rdata = {4'h0, row_soft_used};
      UOD_REG_RPR_HARD:         reg_maint_rdata = row_hard_used;
      default:                  reg_maint_rdata = ZERO_BYTE;
    endcase
  end

endmodule
