// ============================================================================
// uod_reg_log.v : errant-address log registers
// ============================================================================

module uod_reg_log (
    input wire clk,
    input wire rst_n,

    // Decoded register access
    input wire       reg_write,
    input wire       reg_read,
    input wire [7:0] reg_addr,
    input wire [7:0] reg_wdata,

    // Log control
    output reg       reg_log_en,
    output reg       reg_log_clr,
    output reg [3:0] reg_log_idx,

    // Log state
    input wire [63:0] log_entry,
    input wire [15:0] log_events,
    input wire [15:0] log_lost,
    input wire [15:0] log_missed,

    // Read byte of this group
    output reg [7:0] reg_log_rdata
);

  // The include files hold more constants than this group uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "uod_geom.vh"
  `include "uod_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BYTE_W = 8;
  localparam [7:0] ZERO_BYTE = 8'h00;
  localparam [7:0] BYTE1 = 8'd1;

  // Entry bits up to the tag, the rest reserved
  localparam integer ENTRY_USED_W = UOD_LOG_F_TAG + UOD_LOG_TAG_W;
  localparam integer ENTRY_LATCH_W = ENTRY_USED_W - BYTE_W;
  localparam integer ENTRY_SEL_W = 3;
  localparam integer CTR_LATCH_W = UOD_LOG_CTR_W - BYTE_W;

  `include "uod_reg_access.vh"

  // ==========================================================================
  // Control, slot select and clear pulse
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_log_en  <= 1'b1;
      reg_log_idx <= {UOD_LOG_IDX_W{1'b0}};
      reg_log_clr <= 1'b0;
    end else begin
      if (write_at(UOD_REG_LOG_CTL)) reg_log_en <= reg_wdata[UOD_LOG_CTL_EN];
      if (write_at(UOD_REG_LOG_IDX)) reg_log_idx <= reg_wdata[UOD_LOG_IDX_W-1:0];
      reg_log_clr <= write_at(UOD_REG_LOG_CMD) & reg_wdata[UOD_LOG_CMD_CLEAR];
    end
  end

  // ==========================================================================
  // Read latches
  // ==========================================================================

  reg [  CTR_LATCH_W-1:0] reg_log_events_latch;
  reg [  CTR_LATCH_W-1:0] reg_log_lost_latch;
  reg [  CTR_LATCH_W-1:0] reg_log_missed_latch;
  reg [ENTRY_LATCH_W-1:0] reg_log_entry_latch;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_log_events_latch <= {CTR_LATCH_W{1'b0}};
      reg_log_lost_latch   <= {CTR_LATCH_W{1'b0}};
      reg_log_missed_latch <= {CTR_LATCH_W{1'b0}};
      reg_log_entry_latch  <= {ENTRY_LATCH_W{1'b0}};
    end else begin
      if (read_at(UOD_REG_LOG_EVENTS)) begin
        reg_log_events_latch <= log_events[UOD_LOG_CTR_W-1:BYTE_W];
      end
      if (read_at(UOD_REG_LOG_LOST)) reg_log_lost_latch <= log_lost[UOD_LOG_CTR_W-1:BYTE_W];
      if (read_at(UOD_REG_LOG_MISSED)) begin
        reg_log_missed_latch <= log_missed[UOD_LOG_CTR_W-1:BYTE_W];
      end
      if (read_at(UOD_REG_LOG_ENTRY)) begin
        reg_log_entry_latch <= log_entry[ENTRY_USED_W-1:BYTE_W];
      end
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================

  // Bytes 1 to 7 of LOG_ENTRY read the latch with the reserved bits as 0.
  wire [UOD_LOG_ENTRY_W-1:0] reg_log_entry_view;
  wire [    ENTRY_SEL_W-1:0] reg_log_entry_byte;
  wire                       reg_log_entry_hit;

  assign reg_log_entry_view = {
    {(UOD_LOG_ENTRY_W - ENTRY_USED_W) {1'b0}}, reg_log_entry_latch, log_entry[BYTE_W-1:0]
  };
  assign reg_log_entry_byte = reg_addr[ENTRY_SEL_W-1:0];
  assign reg_log_entry_hit = (reg_addr[7:ENTRY_SEL_W] == UOD_REG_LOG_ENTRY[7:ENTRY_SEL_W]);

  always @(*) begin
    reg_log_rdata = ZERO_BYTE;
    case (reg_addr)
      UOD_REG_LOG_CTL:            reg_log_rdata = {7'b0000000, reg_log_en};
      UOD_REG_LOG_IDX:            reg_log_rdata = {4'h0, reg_log_idx};
      UOD_REG_LOG_EVENTS:         reg_log_rdata = log_events[0+:BYTE_W];
      UOD_REG_LOG_EVENTS + BYTE1: reg_log_rdata = reg_log_events_latch;
      UOD_REG_LOG_LOST:           reg_log_rdata = log_lost[0+:BYTE_W];
      UOD_REG_LOG_LOST + BYTE1:   reg_log_rdata = reg_log_lost_latch;
      UOD_REG_LOG_MISSED:         reg_log_rdata = log_missed[0+:BYTE_W];
      UOD_REG_LOG_MISSED + BYTE1: reg_log_rdata = reg_log_missed_latch;
      default: begin
        if (reg_log_entry_hit) begin
          reg_log_rdata = reg_log_entry_view[reg_log_entry_byte*BYTE_W+:BYTE_W];
        end
      end
    endcase
  end

endmodule
