// ============================================================================
// uod_reg_time.v : timing minima, slot lengths and refresh registers
// ============================================================================

module uod_reg_time (
    input wire clk,
    input wire rst_n,

    // Decoded register access
    input wire       reg_write,
    input wire       reg_read,
    input wire [7:0] reg_addr,
    input wire [7:0] reg_wdata,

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
    output reg [11:0] reg_t_nrr,
    output reg [15:0] reg_t_refi,
    output reg [ 4:0] reg_ref_sel,
    output reg        reg_ref_init_short,
    output reg [ 3:0] reg_ref_init_k,

    // Refresh readback
    input wire [ 3:0] ref_sel_credit,
    input wire [13:0] ref_sel_ptr,

    // Read byte of this group
    output reg [7:0] reg_time_rdata
);

  // The include files hold more constants than this group uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "uod_geom.vh"
  `include "uod_timing.vh"
  `include "uod_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BYTE_W = 8;
  localparam [7:0] ZERO_BYTE = 8'h00;
  localparam [7:0] BYTE1 = 8'd1;

  localparam integer SLOT_W = 12;
  localparam integer REFI_W = 16;
  localparam integer REF_K_W = 4;
  localparam integer REF_PTR_W = 14;
  localparam integer CREDIT_W = 4;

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

  `include "uod_reg_access.vh"

  // ==========================================================================
  // Host minima
  // ==========================================================================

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
  reg [   SLOT_W-1:0] reg_t_nrr_q;
  reg [   REFI_W-1:0] reg_t_refi_q;
  reg [   BYTE_W-1:0] reg_t_rfcab_stage;
  reg [   BYTE_W-1:0] reg_t_rfcsb_stage;
  reg [   BYTE_W-1:0] reg_t_rfm_stage;
  reg [   BYTE_W-1:0] reg_t_ecsm_stage;
  reg [   BYTE_W-1:0] reg_t_nrr_stage;
  reg [   BYTE_W-1:0] reg_t_refi_stage;
  reg [REF_PTR_W-BYTE_W-1:0] reg_ref_ptr_latch;

  wire [SLOT_W-1:0] reg_t_rfcab_new;
  wire [SLOT_W-1:0] reg_t_rfcsb_new;
  wire [SLOT_W-1:0] reg_t_rfm_new;
  wire [SLOT_W-1:0] reg_t_ecsm_new;
  wire [SLOT_W-1:0] reg_t_nrr_new;
  wire [REFI_W-1:0] reg_t_refi_new;

  assign reg_t_rfcab_new = {reg_wdata[SLOT_W-BYTE_W-1:0], reg_t_rfcab_stage};
  assign reg_t_rfcsb_new = {reg_wdata[SLOT_W-BYTE_W-1:0], reg_t_rfcsb_stage};
  assign reg_t_rfm_new   = {reg_wdata[SLOT_W-BYTE_W-1:0], reg_t_rfm_stage};
  assign reg_t_ecsm_new  = {reg_wdata[SLOT_W-BYTE_W-1:0], reg_t_ecsm_stage};
  assign reg_t_nrr_new   = {reg_wdata[SLOT_W-BYTE_W-1:0], reg_t_nrr_stage};
  assign reg_t_refi_new  = {reg_wdata, reg_t_refi_stage};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_t_rfcab_q      <= UOD_TRFCAB_RST;
      reg_t_rfcsb_q      <= UOD_TRFCSB_RST;
      reg_t_rfm_q        <= UOD_TRFM_RST;
      reg_t_ecsm_q       <= UOD_TECSM_RST;
      reg_t_nrr_q        <= UOD_TNRR_RST;
      reg_t_refi_q       <= UOD_TREFI_RST;
      reg_t_rfcab_stage  <= UOD_TRFCAB_RST[BYTE_W-1:0];
      reg_t_rfcsb_stage  <= UOD_TRFCSB_RST[BYTE_W-1:0];
      reg_t_rfm_stage    <= UOD_TRFM_RST[BYTE_W-1:0];
      reg_t_ecsm_stage   <= UOD_TECSM_RST[BYTE_W-1:0];
      reg_t_nrr_stage    <= UOD_TNRR_RST[BYTE_W-1:0];
      reg_t_refi_stage   <= UOD_TREFI_RST[BYTE_W-1:0];
      reg_t_rfcab        <= floor12(UOD_TRFCAB_RST, UOD_TRFCAB_MIN);
      reg_t_rfcsb        <= floor12(UOD_TRFCSB_RST, UOD_TRFCSB_MIN);
      reg_t_rfm          <= floor12(UOD_TRFM_RST, UOD_TRFM_MIN);
      reg_t_ecsm         <= floor12(UOD_TECSM_RST, UOD_TECSM_MIN);
      reg_t_nrr          <= floor12(UOD_TNRR_RST, UOD_TNRR_MIN);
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
      if (write_at(UOD_REG_T_NRR)) reg_t_nrr_stage <= reg_wdata;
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
      if (write_at(UOD_REG_T_NRR + BYTE1)) begin
        reg_t_nrr_q <= reg_t_nrr_new;
        reg_t_nrr   <= floor12(reg_t_nrr_new, UOD_TNRR_MIN);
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
  // Read data
  // ==========================================================================

  always @(*) begin
    reg_time_rdata = ZERO_BYTE;
    case (reg_addr)
      UOD_REG_T_RCD:      reg_time_rdata = reg_t_rcd_q;
      UOD_REG_T_RP:       reg_time_rdata = reg_t_rp_q;
      UOD_REG_T_RAS:      reg_time_rdata = reg_t_ras_q;
      UOD_REG_T_RC:       reg_time_rdata = reg_t_rc_q;
      UOD_REG_T_RRD_S:    reg_time_rdata = reg_t_rrd_s_q;
      UOD_REG_T_RRD_L:    reg_time_rdata = reg_t_rrd_l_q;
      UOD_REG_T_FAW:      reg_time_rdata = reg_t_faw_q;
      UOD_REG_T_CCD_S:    reg_time_rdata = reg_t_ccd_s_q;
      UOD_REG_T_CCD_L:    reg_time_rdata = reg_t_ccd_l_q;
      UOD_REG_T_CCD_L_WR: reg_time_rdata = reg_t_ccd_l_wr_q;
      UOD_REG_T_CCD_M:    reg_time_rdata = reg_t_ccd_m_q;
      UOD_REG_T_WTR_S:    reg_time_rdata = reg_t_wtr_s_q;
      UOD_REG_T_WTR_L:    reg_time_rdata = reg_t_wtr_l_q;
      UOD_REG_T_RTW:      reg_time_rdata = reg_t_rtw_q;
      UOD_REG_T_WR:       reg_time_rdata = reg_t_wr_q;
      UOD_REG_T_RTP:      reg_time_rdata = reg_t_rtp_q;

      UOD_REG_T_RFCAB:         reg_time_rdata = reg_t_rfcab_q[0+:BYTE_W];
      UOD_REG_T_RFCAB + BYTE1: reg_time_rdata = {4'h0, reg_t_rfcab_q[SLOT_W-1:BYTE_W]};
      UOD_REG_T_RFCSB:         reg_time_rdata = reg_t_rfcsb_q[0+:BYTE_W];
      UOD_REG_T_RFCSB + BYTE1: reg_time_rdata = {4'h0, reg_t_rfcsb_q[SLOT_W-1:BYTE_W]};
      UOD_REG_T_RFM:           reg_time_rdata = reg_t_rfm_q[0+:BYTE_W];
      UOD_REG_T_RFM + BYTE1:   reg_time_rdata = {4'h0, reg_t_rfm_q[SLOT_W-1:BYTE_W]};
      UOD_REG_T_ECSM:          reg_time_rdata = reg_t_ecsm_q[0+:BYTE_W];
      UOD_REG_T_ECSM + BYTE1:  reg_time_rdata = {4'h0, reg_t_ecsm_q[SLOT_W-1:BYTE_W]};
      UOD_REG_T_NRR:           reg_time_rdata = reg_t_nrr_q[0+:BYTE_W];
      UOD_REG_T_NRR + BYTE1:   reg_time_rdata = {4'h0, reg_t_nrr_q[SLOT_W-1:BYTE_W]};
      UOD_REG_T_REFI:          reg_time_rdata = reg_t_refi_q[0+:BYTE_W];
      UOD_REG_T_REFI + BYTE1:  reg_time_rdata = reg_t_refi_q[BYTE_W+:BYTE_W];
      UOD_REG_REF_INIT:        reg_time_rdata = {reg_ref_init_short, 3'b000, reg_ref_init_k};
      UOD_REG_REF_SEL:         reg_time_rdata = {3'b000, reg_ref_sel};
      UOD_REG_REF_CREDIT: begin
        reg_time_rdata = {{(BYTE_W - CREDIT_W) {ref_sel_credit[CREDIT_W-1]}}, ref_sel_credit};
      end
      UOD_REG_REF_PTR:         reg_time_rdata = ref_sel_ptr[0+:BYTE_W];
      UOD_REG_REF_PTR + BYTE1: reg_time_rdata = {2'b00, reg_ref_ptr_latch};
      default:                 reg_time_rdata = ZERO_BYTE;
    endcase
  end

endmodule
