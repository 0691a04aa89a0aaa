// ============================================================================
// uod_reg.v : register file and register port
// ============================================================================

module uod_reg (
    input wire clk,
    input wire rst_n,

    // Register port
    input  wire       reg_req,
    input  wire       reg_wr,
    input  wire [7:0] reg_addr,
    input  wire [7:0] reg_wdata,
    output reg        reg_rvalid,
    output reg  [7:0] reg_rdata,

    // Effective host minima
    output reg [7:0] reg_t_rcd,
    output reg [7:0] reg_t_rp,
    output reg [7:0] reg_t_ras,
    output reg [7:0] reg_t_rc,
    output reg [7:0] reg_t_rrd_s,
    output reg [7:0] reg_t_rrd_l,
    output reg [7:0] reg_t_faw,
    output reg [7:0] reg_t_ccd_s,
    output reg [7:0] reg_t_ccd_l,
    output reg [7:0] reg_t_ccd_l_wr,
    output reg [7:0] reg_t_ccd_m,
    output reg [7:0] reg_t_wtr_s,
    output reg [7:0] reg_t_wtr_l,
    output reg [7:0] reg_t_rtw,
    output reg [7:0] reg_t_wr,
    output reg [7:0] reg_t_rtp,

    // Effective slot lengths and refresh
    output reg [11:0] reg_t_rfcab,
    output reg [11:0] reg_t_rfcsb,
    output reg [11:0] reg_t_rfm,
    output reg [11:0] reg_t_ecsm,
    output reg [15:0] reg_t_refi,
    output reg [ 4:0] reg_ref_sel,
    output reg        reg_ref_init_short,
    output reg [ 3:0] reg_ref_init_k,
    output reg [ 5:0] reg_viol_clr,

    // ECC test modes
    output reg       reg_ecc_bypass,
    output reg       reg_chk_ovr_en,
    output reg [7:0] reg_chk_ovr_val,
    output reg       reg_inj_arm,
    output reg       reg_inj_two,
    output reg [7:0] reg_inj_pos0,
    output reg [7:0] reg_inj_pos1,

    // Self-checking trees
    output reg       reg_chk_test_wr,
    output reg       reg_chk_test_rd,
    output reg [7:0] reg_chk_tpos,

    // Mitigation
    output reg [10:0] reg_mit_thr,
    output reg [10:0] reg_mit_pthr,
    output reg        reg_mit_radius2,
    output reg [ 7:0] reg_mit_bolim,
    output reg [15:0] reg_mit_hold,
    output reg        reg_mit_ovf_clr,
    output reg        reg_mit_cnt_clr,

    // ECS
    output reg [ 1:0] reg_ecs_mode,
    output reg [ 5:0] reg_ecs_hours,
    output reg [ 6:0] reg_ecs_rthr,
    output reg        reg_ecs_tmode_en,
    output reg [ 4:0] reg_ecs_tmode_k,
    output reg        reg_ecs_preset,
    output reg [27:0] reg_ecs_preset_pos,
    output reg        reg_trn_clear,

    // Repair
    output reg [ 4:0] reg_rpr_bank,
    output reg        reg_sppr_req,
    output reg [16:0] reg_sppr_row,
    output reg        reg_hppr_req,
    output reg [16:0] reg_hppr_row,
    output reg        reg_sppr_clr,
    output reg        reg_rpr_err_clr,

    // Status from the units
    input wire        cmd_org_x4,
    input wire [ 5:0] cmd_viol_flags,
    input wire        cmd_viol_first_valid,
    input wire [ 2:0] cmd_viol_first_class,
    input wire [ 4:0] cmd_viol_first_bank,
    input wire [31:0] cmd_open_banks,
    input wire        enc_inj_done,
    input wire [ 7:0] dec_last_syn,
    input wire [ 7:0] dec_last_chk,
    input wire        dec_last_corr,
    input wire        dec_last_ue,
    input wire        chk_wr_fail,
    input wire        chk_rd_fail,
    input wire        alert,
    input wire [31:0] mit_pending,
    input wire        mit_ovf_flag,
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
    input wire        ref_init_done,
    input wire [ 3:0] ref_sel_credit,
    input wire [13:0] ref_sel_ptr
);

  // The include files hold more constants than this unit uses.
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
  localparam integer SLOT_W = 12;
  localparam integer REFI_W = 16;
  localparam integer REF_K_W = 4;
  localparam integer REF_PTR_W = 14;
  localparam integer CREDIT_W = 4;
  localparam integer THR_W = 11;
  localparam integer OVFCNT_W = 16;
  localparam integer HOURS_W = 6;
  localparam integer RTHR_W = 7;
  localparam integer TMODE_K_W = 5;
  localparam integer PASSCNT_W = 16;
  localparam integer EC_W = 24;
  localparam integer ECSROW_W = 22;
  localparam integer MODE_W = 2;
  localparam integer CHK_PULSES_W = 2;

  localparam [7:0] CHK_CNT_MAX = 8'hFF;

  function automatic [7:0] floor8;
    input [7:0] value;
    input [7:0] floor;
    begin
      floor8 = (value < floor) ? floor : value;
    end
  endfunction

  function automatic [SLOT_W-1:0] floor12;
    input [SLOT_W-1:0] value;
    input [SLOT_W-1:0] floor;
    begin
      floor12 = (value < floor) ? floor : value;
    end
  endfunction

  function automatic [REFI_W-1:0] floor16;
    input [REFI_W-1:0] value;
    input [REFI_W-1:0] floor;
    begin
      floor16 = (value < floor) ? floor : value;
    end
  endfunction

  // ==========================================================================
  // Access decode
  // ==========================================================================

  wire reg_write;
  wire reg_read;

  assign reg_write = reg_req & reg_wr;
  assign reg_read  = reg_req & ~reg_wr;

  function automatic write_at;
    input [7:0] address;
    begin
      write_at = reg_write & (reg_addr == address);
    end
  endfunction

  function automatic read_at;
    input [7:0] address;
    begin
      read_at = reg_read & (reg_addr == address);
    end
  endfunction

  // ==========================================================================
  // Host minima
  // ==========================================================================

  reg [UOD_NUM_BANKS-BYTE_W-1:0] reg_open_latch;

  reg [7:0] reg_t_rcd_q;
  reg [7:0] reg_t_rp_q;
  reg [7:0] reg_t_ras_q;
  reg [7:0] reg_t_rc_q;
  reg [7:0] reg_t_rrd_s_q;
  reg [7:0] reg_t_rrd_l_q;
  reg [7:0] reg_t_faw_q;
  reg [7:0] reg_t_ccd_s_q;
  reg [7:0] reg_t_ccd_l_q;
  reg [7:0] reg_t_ccd_l_wr_q;
  reg [7:0] reg_t_ccd_m_q;
  reg [7:0] reg_t_wtr_s_q;
  reg [7:0] reg_t_wtr_l_q;
  reg [7:0] reg_t_rtw_q;
  reg [7:0] reg_t_wr_q;
  reg [7:0] reg_t_rtp_q;

  // The programmed value is kept for readback and the clamped value for the
  // units, so that no compare sits in front of the spacing checks.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_t_rcd_q      <= UOD_TRCD_RST;
      reg_t_rp_q       <= UOD_TRP_RST;
      reg_t_ras_q      <= UOD_TRAS_RST;
      reg_t_rc_q       <= UOD_TRC_RST;
      reg_t_rrd_s_q    <= UOD_TRRDS_RST;
      reg_t_rrd_l_q    <= UOD_TRRDL_RST;
      reg_t_faw_q      <= UOD_TFAW_RST;
      reg_t_ccd_s_q    <= UOD_TCCDS_RST;
      reg_t_ccd_l_q    <= UOD_TCCDL_RST;
      reg_t_ccd_l_wr_q <= UOD_TCCDLWR_RST;
      reg_t_ccd_m_q    <= UOD_TCCDM_RST;
      reg_t_wtr_s_q    <= UOD_TWTRS_RST;
      reg_t_wtr_l_q    <= UOD_TWTRL_RST;
      reg_t_rtw_q      <= UOD_TRTW_RST;
      reg_t_wr_q       <= UOD_TWR_RST;
      reg_t_rtp_q      <= UOD_TRTP_RST;
      reg_t_rcd        <= floor8(UOD_TRCD_RST, UOD_TRCD_MIN);
      reg_t_rp         <= floor8(UOD_TRP_RST, UOD_TRP_MIN);
      reg_t_ras        <= floor8(UOD_TRAS_RST, UOD_TRAS_MIN);
      reg_t_rc         <= floor8(UOD_TRC_RST, UOD_TRC_MIN);
      reg_t_rrd_s      <= floor8(UOD_TRRDS_RST, UOD_TRRDS_MIN);
      reg_t_rrd_l      <= floor8(UOD_TRRDL_RST, UOD_TRRDL_MIN);
      reg_t_faw        <= floor8(UOD_TFAW_RST, UOD_TFAW_MIN);
      reg_t_ccd_s      <= floor8(UOD_TCCDS_RST, UOD_TCCDS_MIN);
      reg_t_ccd_l      <= floor8(UOD_TCCDL_RST, UOD_TCCDL_MIN);
      reg_t_ccd_l_wr   <= floor8(UOD_TCCDLWR_RST, UOD_TCCDLWR_MIN);
      reg_t_ccd_m      <= floor8(UOD_TCCDM_RST, UOD_TCCDM_MIN);
      reg_t_wtr_s      <= floor8(UOD_TWTRS_RST, UOD_TWTRS_MIN);
      reg_t_wtr_l      <= floor8(UOD_TWTRL_RST, UOD_TWTRL_MIN);
      reg_t_rtw        <= floor8(UOD_TRTW_RST, UOD_TRTW_MIN);
      reg_t_wr         <= floor8(UOD_TWR_RST, UOD_TWR_MIN);
      reg_t_rtp        <= floor8(UOD_TRTP_RST, UOD_TRTP_MIN);
    end else begin
      if (write_at(UOD_REG_T_RCD)) begin
        reg_t_rcd_q <= reg_wdata;
        reg_t_rcd   <= floor8(reg_wdata, UOD_TRCD_MIN);
      end
      if (write_at(UOD_REG_T_RP)) begin
        reg_t_rp_q <= reg_wdata;
        reg_t_rp   <= floor8(reg_wdata, UOD_TRP_MIN);
      end
      if (write_at(UOD_REG_T_RAS)) begin
        reg_t_ras_q <= reg_wdata;
        reg_t_ras   <= floor8(reg_wdata, UOD_TRAS_MIN);
      end
      if (write_at(UOD_REG_T_RC)) begin
        reg_t_rc_q <= reg_wdata;
        reg_t_rc   <= floor8(reg_wdata, UOD_TRC_MIN);
      end
      if (write_at(UOD_REG_T_RRD_S)) begin
        reg_t_rrd_s_q <= reg_wdata;
        reg_t_rrd_s   <= floor8(reg_wdata, UOD_TRRDS_MIN);
      end
      if (write_at(UOD_REG_T_RRD_L)) begin
        reg_t_rrd_l_q <= reg_wdata;
        reg_t_rrd_l   <= floor8(reg_wdata, UOD_TRRDL_MIN);
      end
      if (write_at(UOD_REG_T_FAW)) begin
        reg_t_faw_q <= reg_wdata;
        reg_t_faw   <= floor8(reg_wdata, UOD_TFAW_MIN);
      end
      if (write_at(UOD_REG_T_CCD_S)) begin
        reg_t_ccd_s_q <= reg_wdata;
        reg_t_ccd_s   <= floor8(reg_wdata, UOD_TCCDS_MIN);
      end
      if (write_at(UOD_REG_T_CCD_L)) begin
        reg_t_ccd_l_q <= reg_wdata;
        reg_t_ccd_l   <= floor8(reg_wdata, UOD_TCCDL_MIN);
      end
      if (write_at(UOD_REG_T_CCD_L_WR)) begin
        reg_t_ccd_l_wr_q <= reg_wdata;
        reg_t_ccd_l_wr   <= floor8(reg_wdata, UOD_TCCDLWR_MIN);
      end
      if (write_at(UOD_REG_T_CCD_M)) begin
        reg_t_ccd_m_q <= reg_wdata;
        reg_t_ccd_m   <= floor8(reg_wdata, UOD_TCCDM_MIN);
      end
      if (write_at(UOD_REG_T_WTR_S)) begin
        reg_t_wtr_s_q <= reg_wdata;
        reg_t_wtr_s   <= floor8(reg_wdata, UOD_TWTRS_MIN);
      end
      if (write_at(UOD_REG_T_WTR_L)) begin
        reg_t_wtr_l_q <= reg_wdata;
        reg_t_wtr_l   <= floor8(reg_wdata, UOD_TWTRL_MIN);
      end
      if (write_at(UOD_REG_T_RTW)) begin
        reg_t_rtw_q <= reg_wdata;
        reg_t_rtw   <= floor8(reg_wdata, UOD_TRTW_MIN);
      end
      if (write_at(UOD_REG_T_WR)) begin
        reg_t_wr_q <= reg_wdata;
        reg_t_wr   <= floor8(reg_wdata, UOD_TWR_MIN);
      end
      if (write_at(UOD_REG_T_RTP)) begin
        reg_t_rtp_q <= reg_wdata;
        reg_t_rtp   <= floor8(reg_wdata, UOD_TRTP_MIN);
      end
    end
  end

  // ==========================================================================
  // Slot lengths, refresh interval and refresh readback
  // ==========================================================================

  reg [   SLOT_W-1:0] reg_t_rfcab_q;
  reg [   SLOT_W-1:0] reg_t_rfcsb_q;
  reg [   SLOT_W-1:0] reg_t_rfm_q;
  reg [   SLOT_W-1:0] reg_t_ecsm_q;
  reg [   REFI_W-1:0] reg_t_refi_q;
  reg [   BYTE_W-1:0] reg_t_rfcab_stage;
  reg [   BYTE_W-1:0] reg_t_rfcsb_stage;
  reg [   BYTE_W-1:0] reg_t_rfm_stage;
  reg [   BYTE_W-1:0] reg_t_ecsm_stage;
  reg [   BYTE_W-1:0] reg_t_refi_stage;
  reg [REF_PTR_W-BYTE_W-1:0] reg_ref_ptr_latch;

  wire [SLOT_W-1:0] reg_t_rfcab_new;
  wire [SLOT_W-1:0] reg_t_rfcsb_new;
  wire [SLOT_W-1:0] reg_t_rfm_new;
  wire [SLOT_W-1:0] reg_t_ecsm_new;
  wire [REFI_W-1:0] reg_t_refi_new;

  assign reg_t_rfcab_new = {reg_wdata[SLOT_W-BYTE_W-1:0], reg_t_rfcab_stage};
  assign reg_t_rfcsb_new = {reg_wdata[SLOT_W-BYTE_W-1:0], reg_t_rfcsb_stage};
  assign reg_t_rfm_new   = {reg_wdata[SLOT_W-BYTE_W-1:0], reg_t_rfm_stage};
  assign reg_t_ecsm_new  = {reg_wdata[SLOT_W-BYTE_W-1:0], reg_t_ecsm_stage};
  assign reg_t_refi_new  = {reg_wdata, reg_t_refi_stage};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_t_rfcab_q      <= UOD_TRFCAB_RST;
      reg_t_rfcsb_q      <= UOD_TRFCSB_RST;
      reg_t_rfm_q        <= UOD_TRFM_RST;
      reg_t_ecsm_q       <= UOD_TECSM_RST;
      reg_t_refi_q       <= UOD_TREFI_RST;
      reg_t_rfcab_stage  <= UOD_TRFCAB_RST[BYTE_W-1:0];
      reg_t_rfcsb_stage  <= UOD_TRFCSB_RST[BYTE_W-1:0];
      reg_t_rfm_stage    <= UOD_TRFM_RST[BYTE_W-1:0];
      reg_t_ecsm_stage   <= UOD_TECSM_RST[BYTE_W-1:0];
      reg_t_refi_stage   <= UOD_TREFI_RST[BYTE_W-1:0];
      reg_t_rfcab        <= floor12(UOD_TRFCAB_RST, UOD_TRFCAB_MIN);
      reg_t_rfcsb        <= floor12(UOD_TRFCSB_RST, UOD_TRFCSB_MIN);
      reg_t_rfm          <= floor12(UOD_TRFM_RST, UOD_TRFM_MIN);
      reg_t_ecsm         <= floor12(UOD_TECSM_RST, UOD_TECSM_MIN);
      reg_t_refi         <= floor16(UOD_TREFI_RST, UOD_TREFI_MIN);
      reg_ref_init_short <= 1'b0;
      reg_ref_init_k     <= {REF_K_W{1'b0}};
      reg_ref_sel        <= {UOD_BANK_W{1'b0}};
      reg_ref_ptr_latch  <= {(REF_PTR_W - BYTE_W) {1'b0}};
    end else begin
      if (write_at(UOD_REG_T_RFCAB)) reg_t_rfcab_stage <= reg_wdata;
      if (write_at(UOD_REG_T_RFCSB)) reg_t_rfcsb_stage <= reg_wdata;
      if (write_at(UOD_REG_T_RFM)) reg_t_rfm_stage <= reg_wdata;
      if (write_at(UOD_REG_T_ECSM)) reg_t_ecsm_stage <= reg_wdata;
      if (write_at(UOD_REG_T_REFI)) reg_t_refi_stage <= reg_wdata;

      if (write_at(UOD_REG_T_RFCAB + BYTE1)) begin
        reg_t_rfcab_q <= reg_t_rfcab_new;
        reg_t_rfcab   <= floor12(reg_t_rfcab_new, UOD_TRFCAB_MIN);
      end
      if (write_at(UOD_REG_T_RFCSB + BYTE1)) begin
        reg_t_rfcsb_q <= reg_t_rfcsb_new;
        reg_t_rfcsb   <= floor12(reg_t_rfcsb_new, UOD_TRFCSB_MIN);
      end
      if (write_at(UOD_REG_T_RFM + BYTE1)) begin
        reg_t_rfm_q <= reg_t_rfm_new;
        reg_t_rfm   <= floor12(reg_t_rfm_new, UOD_TRFM_MIN);
      end
      if (write_at(UOD_REG_T_ECSM + BYTE1)) begin
        reg_t_ecsm_q <= reg_t_ecsm_new;
        reg_t_ecsm   <= floor12(reg_t_ecsm_new, UOD_TECSM_MIN);
      end
      if (write_at(UOD_REG_T_REFI + BYTE1)) begin
        reg_t_refi_q <= reg_t_refi_new;
        reg_t_refi   <= floor16(reg_t_refi_new, UOD_TREFI_MIN);
      end

      if (write_at(UOD_REG_REF_INIT)) begin
        reg_ref_init_short <= reg_wdata[UOD_REF_INIT_SHORT];
        reg_ref_init_k     <= reg_wdata[REF_K_W-1:0];
      end
      if (write_at(UOD_REG_REF_SEL)) reg_ref_sel <= reg_wdata[UOD_BANK_W-1:0];
      if (read_at(UOD_REG_REF_PTR)) reg_ref_ptr_latch <= ref_sel_ptr[REF_PTR_W-1:BYTE_W];
    end
  end

  // ==========================================================================
  // ECC test modes
  // ==========================================================================

  // A register write wins over the hardware clear of the arm bit.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_ecc_bypass  <= 1'b0;
      reg_chk_ovr_en  <= 1'b0;
      reg_inj_arm     <= 1'b0;
      reg_inj_two     <= 1'b0;
      reg_chk_ovr_val <= ZERO_BYTE;
      reg_inj_pos0    <= ZERO_BYTE;
      reg_inj_pos1    <= ZERO_BYTE;
    end else begin
      if (write_at(UOD_REG_ECC_CTL)) begin
        reg_ecc_bypass <= reg_wdata[UOD_ECC_CTL_BYPASS];
        reg_chk_ovr_en <= reg_wdata[UOD_ECC_CTL_CHK_OVR];
        reg_inj_arm    <= reg_wdata[UOD_ECC_CTL_INJ_ARM];
        reg_inj_two    <= reg_wdata[UOD_ECC_CTL_INJ_TWO];
      end else if (enc_inj_done) begin
        reg_inj_arm <= 1'b0;
      end
      if (write_at(UOD_REG_ECC_CHK)) reg_chk_ovr_val <= reg_wdata;
      if (write_at(UOD_REG_ECC_POS0)) reg_inj_pos0 <= reg_wdata;
      if (write_at(UOD_REG_ECC_POS1)) reg_inj_pos1 <= reg_wdata;
    end
  end

  // ==========================================================================
  // Self-checking trees
  // ==========================================================================

  reg                     reg_chk_fault_wr;
  reg                     reg_chk_fault_rd;
  reg  [      BYTE_W-1:0] reg_chk_fault_cnt;
  reg  [      BYTE_W-1:0] reg_chk_fault_latch;

  wire                    reg_chk_clear;
  wire [CHK_PULSES_W-1:0] reg_chk_pulses;
  wire [      BYTE_W-1:0] reg_chk_cnt_base;
  wire [        BYTE_W:0] reg_chk_cnt_sum;
  wire [      BYTE_W-1:0] reg_chk_cnt_next;

  assign reg_chk_clear = reg_write & (reg_addr == UOD_REG_CHK_CMD) & reg_wdata[UOD_CHK_CMD_CLEAR];
  assign reg_chk_pulses = {1'b0, chk_wr_fail} + {1'b0, chk_rd_fail};
  assign reg_chk_cnt_base = reg_chk_clear ? ZERO_BYTE : reg_chk_fault_cnt;
  assign reg_chk_cnt_sum = {1'b0, reg_chk_cnt_base} + {{(BYTE_W + 1 - CHK_PULSES_W) {1'b0}},
                                                        reg_chk_pulses};
  assign reg_chk_cnt_next = reg_chk_cnt_sum[BYTE_W] ? CHK_CNT_MAX : reg_chk_cnt_sum[BYTE_W-1:0];

  // A clear keeps the pulses of its own cycle, so a fault reported in the
  // cycle of the clear is not lost.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_chk_fault_wr    <= 1'b0;
      reg_chk_fault_rd    <= 1'b0;
      reg_chk_fault_cnt   <= ZERO_BYTE;
      reg_chk_fault_latch <= ZERO_BYTE;
      reg_chk_test_wr     <= 1'b0;
      reg_chk_test_rd     <= 1'b0;
      reg_chk_tpos        <= ZERO_BYTE;
    end else begin
      reg_chk_fault_wr  <= chk_wr_fail | (reg_chk_fault_wr & ~reg_chk_clear);
      reg_chk_fault_rd  <= chk_rd_fail | (reg_chk_fault_rd & ~reg_chk_clear);
      reg_chk_fault_cnt <= reg_chk_cnt_next;
      if (read_at(UOD_REG_CHK_FAULT)) reg_chk_fault_latch <= reg_chk_fault_cnt;
      if (write_at(UOD_REG_CHK_TEST)) begin
        reg_chk_test_wr <= reg_wdata[UOD_CHK_TEST_WR];
        reg_chk_test_rd <= reg_wdata[UOD_CHK_TEST_RD];
      end
      if (write_at(UOD_REG_CHK_TPOS)) reg_chk_tpos <= reg_wdata;
    end
  end

  // ==========================================================================
  // Mitigation
  // ==========================================================================

  reg [BYTE_W-1:0] reg_mit_thr_stage;
  reg [BYTE_W-1:0] reg_mit_pthr_stage;
  reg [BYTE_W-1:0] reg_mit_hold_stage;
  reg [UOD_NUM_BANKS-BYTE_W-1:0] reg_mit_pend_latch;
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
  // Command pulses
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_viol_clr    <= {UOD_NUM_VIOL{1'b0}};
      reg_mit_ovf_clr <= 1'b0;
      reg_mit_cnt_clr <= 1'b0;
      reg_trn_clear   <= 1'b0;
      reg_ecs_preset  <= 1'b0;
      reg_sppr_req    <= 1'b0;
      reg_hppr_req    <= 1'b0;
      reg_sppr_clr    <= 1'b0;
      reg_rpr_err_clr <= 1'b0;
    end else begin
      reg_viol_clr <= write_at(UOD_REG_VIOL) ? reg_wdata[UOD_NUM_VIOL-1:0] : {UOD_NUM_VIOL{1'b0}};
      reg_mit_ovf_clr <= write_at(UOD_REG_MIT_STAT) & reg_wdata[UOD_MIT_STAT_OVF];
      reg_mit_cnt_clr <= write_at(UOD_REG_MIT_CMD) & reg_wdata[UOD_MIT_CMD_CLRCNT];
      reg_trn_clear <= write_at(UOD_REG_ECS_CMD) & reg_wdata[UOD_ECS_CMD_CLEAR];
      reg_ecs_preset <= write_at(UOD_REG_ECS_POS + BYTE3);
      reg_sppr_req <= write_at(UOD_REG_SPPR_ROW + BYTE2);
      reg_hppr_req <= write_at(UOD_REG_HPPR_ROW + BYTE2);
      reg_sppr_clr <= write_at(UOD_REG_RPR_CMD) & reg_wdata[UOD_RPR_CMD_SOFT_CLR];
      reg_rpr_err_clr <= write_at(UOD_REG_RPR_STAT) & reg_wdata[UOD_RPR_STAT_ERR];
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================

  reg [BYTE_W-1:0] reg_read_data;

  always @(*) begin
    reg_read_data = ZERO_BYTE;
    case (reg_addr)
      UOD_REG_ID:            reg_read_data = UOD_ID_VALUE;
      UOD_REG_REV:           reg_read_data = UOD_REV_VALUE;
      UOD_REG_STATUS: begin
        reg_read_data[UOD_STATUS_INIT_DONE]  = row_init_done & ref_init_done;
        reg_read_data[UOD_STATUS_ALERT]      = alert;
        reg_read_data[UOD_STATUS_ECS_BEHIND] = ecs_behind;
        reg_read_data[UOD_STATUS_RPR_BUSY]   = row_rpr_busy;
        reg_read_data[UOD_STATUS_ORG_X4]     = cmd_org_x4;
      end
      UOD_REG_OPEN0:         reg_read_data = cmd_open_banks[0+:BYTE_W];
      UOD_REG_OPEN0 + BYTE1: reg_read_data = reg_open_latch[0+:BYTE_W];
      UOD_REG_OPEN0 + BYTE2: reg_read_data = reg_open_latch[BYTE_W+:BYTE_W];
      UOD_REG_OPEN0 + BYTE3: reg_read_data = reg_open_latch[2*BYTE_W+:BYTE_W];
      UOD_REG_VIOL:          reg_read_data = {2'b00, cmd_viol_flags};
      UOD_REG_VIOL_FCLASS:   reg_read_data = {cmd_viol_first_valid, 4'b0000, cmd_viol_first_class};
      UOD_REG_VIOL_FBANK:    reg_read_data = {3'b000, cmd_viol_first_bank};

      UOD_REG_T_RCD:      reg_read_data = reg_t_rcd_q;
      UOD_REG_T_RP:       reg_read_data = reg_t_rp_q;
      UOD_REG_T_RAS:      reg_read_data = reg_t_ras_q;
      UOD_REG_T_RC:       reg_read_data = reg_t_rc_q;
      UOD_REG_T_RRD_S:    reg_read_data = reg_t_rrd_s_q;
      UOD_REG_T_RRD_L:    reg_read_data = reg_t_rrd_l_q;
      UOD_REG_T_FAW:      reg_read_data = reg_t_faw_q;
      UOD_REG_T_CCD_S:    reg_read_data = reg_t_ccd_s_q;
      UOD_REG_T_CCD_L:    reg_read_data = reg_t_ccd_l_q;
      UOD_REG_T_CCD_L_WR: reg_read_data = reg_t_ccd_l_wr_q;
      UOD_REG_T_CCD_M:    reg_read_data = reg_t_ccd_m_q;
      UOD_REG_T_WTR_S:    reg_read_data = reg_t_wtr_s_q;
      UOD_REG_T_WTR_L:    reg_read_data = reg_t_wtr_l_q;
      UOD_REG_T_RTW:      reg_read_data = reg_t_rtw_q;
      UOD_REG_T_WR:       reg_read_data = reg_t_wr_q;
      UOD_REG_T_RTP:      reg_read_data = reg_t_rtp_q;

      UOD_REG_T_RFCAB:         reg_read_data = reg_t_rfcab_q[0+:BYTE_W];
      UOD_REG_T_RFCAB + BYTE1: reg_read_data = {4'h0, reg_t_rfcab_q[SLOT_W-1:BYTE_W]};
      UOD_REG_T_RFCSB:         reg_read_data = reg_t_rfcsb_q[0+:BYTE_W];
      UOD_REG_T_RFCSB + BYTE1: reg_read_data = {4'h0, reg_t_rfcsb_q[SLOT_W-1:BYTE_W]};
      UOD_REG_T_RFM:           reg_read_data = reg_t_rfm_q[0+:BYTE_W];
      UOD_REG_T_RFM + BYTE1:   reg_read_data = {4'h0, reg_t_rfm_q[SLOT_W-1:BYTE_W]};
      UOD_REG_T_ECSM:          reg_read_data = reg_t_ecsm_q[0+:BYTE_W];
      UOD_REG_T_ECSM + BYTE1:  reg_read_data = {4'h0, reg_t_ecsm_q[SLOT_W-1:BYTE_W]};
      UOD_REG_T_REFI:          reg_read_data = reg_t_refi_q[0+:BYTE_W];
      UOD_REG_T_REFI + BYTE1:  reg_read_data = reg_t_refi_q[BYTE_W+:BYTE_W];
      UOD_REG_REF_INIT:        reg_read_data = {reg_ref_init_short, 3'b000, reg_ref_init_k};
      UOD_REG_REF_SEL:         reg_read_data = {3'b000, reg_ref_sel};
      UOD_REG_REF_CREDIT: begin
        reg_read_data = {{(BYTE_W - CREDIT_W) {ref_sel_credit[CREDIT_W-1]}}, ref_sel_credit};
      end
      UOD_REG_REF_PTR:         reg_read_data = ref_sel_ptr[0+:BYTE_W];
      UOD_REG_REF_PTR + BYTE1: reg_read_data = {2'b00, reg_ref_ptr_latch};

      UOD_REG_ECC_CTL: begin
        reg_read_data[UOD_ECC_CTL_BYPASS]  = reg_ecc_bypass;
        reg_read_data[UOD_ECC_CTL_CHK_OVR] = reg_chk_ovr_en;
        reg_read_data[UOD_ECC_CTL_INJ_ARM] = reg_inj_arm;
        reg_read_data[UOD_ECC_CTL_INJ_TWO] = reg_inj_two;
      end
      UOD_REG_ECC_CHK:    reg_read_data = reg_chk_ovr_val;
      UOD_REG_ECC_POS0:   reg_read_data = reg_inj_pos0;
      UOD_REG_ECC_POS1:   reg_read_data = reg_inj_pos1;
      UOD_REG_ECC_SYN:    reg_read_data = dec_last_syn;
      UOD_REG_ECC_LCHK:   reg_read_data = dec_last_chk;
      UOD_REG_ECC_LFLAGS: reg_read_data = {6'b000000, dec_last_ue, dec_last_corr};

      UOD_REG_CHK_FAULT: begin
        reg_read_data[UOD_CHK_FAULT_WR] = reg_chk_fault_wr;
        reg_read_data[UOD_CHK_FAULT_RD] = reg_chk_fault_rd;
      end
      UOD_REG_CHK_FAULT + BYTE1: reg_read_data = reg_chk_fault_latch;
      UOD_REG_CHK_TEST: begin
        reg_read_data[UOD_CHK_TEST_WR] = reg_chk_test_wr;
        reg_read_data[UOD_CHK_TEST_RD] = reg_chk_test_rd;
      end
      UOD_REG_CHK_TPOS: reg_read_data = reg_chk_tpos;

      UOD_REG_MIT_CTL:             reg_read_data = {7'b0000000, reg_mit_radius2};
      UOD_REG_MIT_THR:             reg_read_data = reg_mit_thr[0+:BYTE_W];
      UOD_REG_MIT_THR + BYTE1:     reg_read_data = {5'b00000, reg_mit_thr[THR_W-1:BYTE_W]};
      UOD_REG_MIT_PTHR:            reg_read_data = reg_mit_pthr[0+:BYTE_W];
      UOD_REG_MIT_PTHR + BYTE1:    reg_read_data = {5'b00000, reg_mit_pthr[THR_W-1:BYTE_W]};
      UOD_REG_MIT_BOLIM:           reg_read_data = reg_mit_bolim;
      UOD_REG_MIT_HOLD:            reg_read_data = reg_mit_hold[0+:BYTE_W];
      UOD_REG_MIT_HOLD + BYTE1:    reg_read_data = reg_mit_hold[BYTE_W+:BYTE_W];
      UOD_REG_MIT_PEND:            reg_read_data = mit_pending[0+:BYTE_W];
      UOD_REG_MIT_PEND + BYTE1:    reg_read_data = reg_mit_pend_latch[0+:BYTE_W];
      UOD_REG_MIT_PEND + BYTE2:    reg_read_data = reg_mit_pend_latch[BYTE_W+:BYTE_W];
      UOD_REG_MIT_PEND + BYTE3:    reg_read_data = reg_mit_pend_latch[2*BYTE_W+:BYTE_W];
      UOD_REG_MIT_STAT:            reg_read_data = {7'b0000000, mit_ovf_flag};
      UOD_REG_MIT_OVFCNT:          reg_read_data = mit_ovf_cnt[0+:BYTE_W];
      UOD_REG_MIT_OVFCNT + BYTE1:  reg_read_data = reg_mit_ovfcnt_latch[0+:BYTE_W];
      UOD_REG_ACT_PERRCNT:         reg_read_data = act_perr_cnt[0+:BYTE_W];
      UOD_REG_ACT_PERRCNT + BYTE1: reg_read_data = reg_act_perrcnt_latch[0+:BYTE_W];

      UOD_REG_ECS_CTL:         reg_read_data = {6'b000000, reg_ecs_mode};
      UOD_REG_ECS_HOURS:       reg_read_data = {2'b00, reg_ecs_hours_q};
      UOD_REG_ECS_RTHR:        reg_read_data = {1'b0, reg_ecs_rthr};
      UOD_REG_ECS_TMODE:       reg_read_data = {reg_ecs_tmode_en, 2'b00, reg_ecs_tmode_k};
      UOD_REG_ECS_STAT:        reg_read_data = {6'b000000, ecs_active, ecs_behind};
      UOD_REG_ECS_POS:         reg_read_data = ecs_pos[0+:BYTE_W];
      UOD_REG_ECS_POS + BYTE1: reg_read_data = reg_ecs_pos_latch[0+:BYTE_W];
      UOD_REG_ECS_POS + BYTE2: reg_read_data = reg_ecs_pos_latch[BYTE_W+:BYTE_W];
      UOD_REG_ECS_POS + BYTE3: begin
        reg_read_data = {4'h0, reg_ecs_pos_latch[UOD_ECSPOS_W-BYTE_W-1:2*BYTE_W]};
      end

      UOD_REG_ECS_EC:              reg_read_data = trn_ec[0+:BYTE_W];
      UOD_REG_ECS_EC + BYTE1:      reg_read_data = reg_ecs_ec_latch[0+:BYTE_W];
      UOD_REG_ECS_EC + BYTE2:      reg_read_data = reg_ecs_ec_latch[BYTE_W+:BYTE_W];
      UOD_REG_ECS_UE:              reg_read_data = trn_ue[0+:BYTE_W];
      UOD_REG_ECS_UE + BYTE1:      reg_read_data = reg_ecs_ue_latch[0+:BYTE_W];
      UOD_REG_ECS_UE + BYTE2:      reg_read_data = reg_ecs_ue_latch[BYTE_W+:BYTE_W];
      UOD_REG_ECS_ROW:             reg_read_data = trn_row_row[0+:BYTE_W];
      UOD_REG_ECS_ROW + BYTE1:     reg_read_data = reg_ecs_row_latch[0+:BYTE_W];
      UOD_REG_ECS_ROW + BYTE2: begin
        reg_read_data = {2'b00, reg_ecs_row_latch[ECSROW_W-BYTE_W-1:BYTE_W]};
      end
      UOD_REG_ECS_ROWCNT:          reg_read_data = {1'b0, trn_rowcnt};
      UOD_REG_ECS_PASSCNT:         reg_read_data = trn_passcnt[0+:BYTE_W];
      UOD_REG_ECS_PASSCNT + BYTE1: reg_read_data = reg_ecs_passcnt_latch[0+:BYTE_W];

      UOD_REG_RPR_BANK:         reg_read_data = {3'b000, reg_rpr_bank};
      UOD_REG_SPPR_ROW:         reg_read_data = reg_sppr_row[0+:BYTE_W];
      UOD_REG_SPPR_ROW + BYTE1: reg_read_data = reg_sppr_row[BYTE_W+:BYTE_W];
      UOD_REG_SPPR_ROW + BYTE2: reg_read_data = {7'b0000000, reg_sppr_row[UOD_ROW_W-1]};
      UOD_REG_HPPR_ROW:         reg_read_data = reg_hppr_row[0+:BYTE_W];
      UOD_REG_HPPR_ROW + BYTE1: reg_read_data = reg_hppr_row[BYTE_W+:BYTE_W];
      UOD_REG_HPPR_ROW + BYTE2: reg_read_data = {7'b0000000, reg_hppr_row[UOD_ROW_W-1]};
      UOD_REG_RPR_STAT: begin
        reg_read_data[UOD_RPR_STAT_BUSY]   = row_rpr_busy;
        reg_read_data[UOD_RPR_STAT_ERR]    = row_rpr_err;
        reg_read_data[UOD_RPR_STAT_LOADED] = row_init_done;
      end
      UOD_REG_RPR_SOFT:         reg_read_data = {4'h0, row_soft_used};
      UOD_REG_RPR_HARD:         reg_read_data = row_hard_used;
      default:                  reg_read_data = ZERO_BYTE;
    endcase
  end

  // ==========================================================================
  // Open-bank latch and read port
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_open_latch <= {(UOD_NUM_BANKS - BYTE_W) {1'b0}};
      reg_rvalid     <= 1'b0;
      reg_rdata      <= ZERO_BYTE;
    end else begin
      if (read_at(UOD_REG_OPEN0)) reg_open_latch <= cmd_open_banks[UOD_NUM_BANKS-1:BYTE_W];
      reg_rvalid <= reg_read;
      reg_rdata  <= reg_read ? reg_read_data : ZERO_BYTE;
    end
  end

endmodule
