// ============================================================================
// uod_reg_ecc.v : ECC test mode and tree checker registers
// ============================================================================

module uod_reg_ecc (
    input wire clk,
    input wire rst_n,

    // Decoded register access
    input wire       reg_write,
    input wire       reg_read,
    input wire [7:0] reg_addr,
    input wire [7:0] reg_wdata,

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

    // Status from the datapath
    input wire       enc_inj_done,
    input wire [7:0] dec_last_syn,
    input wire [7:0] dec_last_chk,
    input wire       dec_last_corr,
    input wire       dec_last_ue,
    input wire       chk_wr_fail,
    input wire       chk_rd_fail,

    // Read byte of this group
    output reg [7:0] reg_ecc_rdata
);

  // The include file holds more constants than this group uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "uod_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BYTE_W = 8;
  localparam [7:0] ZERO_BYTE = 8'h00;
  localparam [7:0] BYTE1 = 8'd1;

  localparam integer CHK_PULSES_W = 2;
  localparam [7:0] CHK_CNT_MAX = 8'hFF;

  `include "uod_reg_access.vh"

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

  assign reg_chk_clear = write_at(UOD_REG_CHK_CMD) & reg_wdata[UOD_CHK_CMD_CLEAR];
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
  // Read data
  // ==========================================================================

  always @(*) begin
    reg_ecc_rdata = ZERO_BYTE;
    case (reg_addr)
      UOD_REG_ECC_CTL: begin
        reg_ecc_rdata[UOD_ECC_CTL_BYPASS]  = reg_ecc_bypass;
        reg_ecc_rdata[UOD_ECC_CTL_CHK_OVR] = reg_chk_ovr_en;
        reg_ecc_rdata[UOD_ECC_CTL_INJ_ARM] = reg_inj_arm;
        reg_ecc_rdata[UOD_ECC_CTL_INJ_TWO] = reg_inj_two;
      end
      UOD_REG_ECC_CHK:    reg_ecc_rdata = reg_chk_ovr_val;
      UOD_REG_ECC_POS0:   reg_ecc_rdata = reg_inj_pos0;
      UOD_REG_ECC_POS1:   reg_ecc_rdata = reg_inj_pos1;
      UOD_REG_ECC_SYN:    reg_ecc_rdata = dec_last_syn;
      UOD_REG_ECC_LCHK:   reg_ecc_rdata = dec_last_chk;
      UOD_REG_ECC_LFLAGS: reg_ecc_rdata = {6'b000000, dec_last_ue, dec_last_corr};

      UOD_REG_CHK_FAULT: begin
        reg_ecc_rdata[UOD_CHK_FAULT_WR] = reg_chk_fault_wr;
        reg_ecc_rdata[UOD_CHK_FAULT_RD] = reg_chk_fault_rd;
      end
      UOD_REG_CHK_FAULT + BYTE1: reg_ecc_rdata = reg_chk_fault_latch;
      UOD_REG_CHK_TEST: begin
        reg_ecc_rdata[UOD_CHK_TEST_WR] = reg_chk_test_wr;
        reg_ecc_rdata[UOD_CHK_TEST_RD] = reg_chk_test_rd;
      end
      UOD_REG_CHK_TPOS:          reg_ecc_rdata = reg_chk_tpos;
      default:                   reg_ecc_rdata = ZERO_BYTE;
    endcase
  end

endmodule
