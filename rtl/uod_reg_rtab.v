// ============================================================================
// uod_reg_rtab.v : protected hard-repair table registers
// ============================================================================

module uod_reg_rtab (
    input wire clk,
    input wire rst_n,

    // Decoded register access
    input wire       reg_write,
    input wire       reg_read,
    input wire [7:0] reg_addr,
    input wire [7:0] reg_wdata,

    // Table control
    output reg reg_rtab_scrub_en,
    output reg reg_rtab_reload,
    output reg reg_rtab_clear,

    // Table state of the row unit
    input wire [ 7:0] row_rtab_ce_cnt,
    input wire        row_rtab_ce_seen,
    input wire        row_rtab_reloading,
    input wire [31:0] row_rtab_lost,
    input wire        row_rtab_first_valid,
    input wire [ 4:0] row_rtab_first_bank,
    input wire        row_rtab_wb_pend,

    // Read byte of this group
    output reg [7:0] reg_rtab_rdata
);

  // The include files hold more constants than this group uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "uod_geom.vh"
  `include "uod_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BYTE_W = 8;
  localparam [7:0] ZERO_BYTE = 8'h00;

  // Byte offsets inside RTAB_LOST
  localparam [7:0] BYTE1 = 8'd1;
  localparam [7:0] BYTE2 = 8'd2;
  localparam [7:0] BYTE3 = 8'd3;

  localparam integer LOST_LATCH_W = UOD_NUM_BANKS - BYTE_W;

  `include "uod_reg_access.vh"

  // ==========================================================================
  // Scrub enable and command pulses
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_rtab_scrub_en <= 1'b1;
      reg_rtab_reload   <= 1'b0;
      reg_rtab_clear    <= 1'b0;
    end else begin
      if (write_at(UOD_REG_RTAB_CTL)) reg_rtab_scrub_en <= reg_wdata[UOD_RTAB_CTL_SCRUB];
      reg_rtab_reload <= write_at(UOD_REG_RTAB_CMD) & reg_wdata[UOD_RTAB_CMD_RELOAD];
      reg_rtab_clear  <= write_at(UOD_REG_RTAB_CMD) & reg_wdata[UOD_RTAB_CMD_CLEAR];
    end
  end

  // ==========================================================================
  // RTAB_LOST read latch
  // ==========================================================================

  reg [LOST_LATCH_W-1:0] reg_rtab_lost_latch;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_rtab_lost_latch <= {LOST_LATCH_W{1'b0}};
    end else if (read_at(UOD_REG_RTAB_LOST)) begin
      reg_rtab_lost_latch <= row_rtab_lost[UOD_NUM_BANKS-1:BYTE_W];
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================

  always @(*) begin
    reg_rtab_rdata = ZERO_BYTE;
    case (reg_addr)
      UOD_REG_RTAB_CTL:          reg_rtab_rdata[UOD_RTAB_CTL_SCRUB] = reg_rtab_scrub_en;
      UOD_REG_RTAB_STAT: begin
        reg_rtab_rdata[UOD_RTAB_STAT_CE]     = row_rtab_ce_seen;
        reg_rtab_rdata[UOD_RTAB_STAT_RELOAD] = row_rtab_reloading;
        reg_rtab_rdata[UOD_RTAB_STAT_LOST]   = |row_rtab_lost;
        reg_rtab_rdata[UOD_RTAB_STAT_WBPEND] = row_rtab_wb_pend;
      end
      UOD_REG_RTAB_CECNT:        reg_rtab_rdata = row_rtab_ce_cnt;
      UOD_REG_RTAB_FLOST: begin
        reg_rtab_rdata[UOD_RTAB_FLOST_VALID] = row_rtab_first_valid;
        reg_rtab_rdata[UOD_BANK_W-1:0]       = row_rtab_first_bank;
      end
      UOD_REG_RTAB_LOST:         reg_rtab_rdata = row_rtab_lost[0+:BYTE_W];
      UOD_REG_RTAB_LOST + BYTE1: reg_rtab_rdata = reg_rtab_lost_latch[0+:BYTE_W];
      UOD_REG_RTAB_LOST + BYTE2: reg_rtab_rdata = reg_rtab_lost_latch[BYTE_W+:BYTE_W];
      UOD_REG_RTAB_LOST + BYTE3: reg_rtab_rdata = reg_rtab_lost_latch[2*BYTE_W+:BYTE_W];
      default:                   reg_rtab_rdata = ZERO_BYTE;
    endcase
  end

endmodule
