// ============================================================================
// uod_ram_1r1w_macro.v : RAM wrapper mapped to ASAP7 register files
// ============================================================================

// Synthesis reads this file in place of the behavioral wrapper. Only depths of
// up to 128 words have a register-file macro, and any deeper instance is left
// as an unknown module so that synthesis stops instead of building flops.

module uod_ram_1r1w #(
    parameter integer DEPTH  = 32,
    parameter integer ADDR_W = 5,
    parameter integer WIDTH  = 144
) (
    input  wire              clk,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data
);

  // --------------------------------------------------------------------------
  // Macro geometry
  // --------------------------------------------------------------------------
  localparam integer MACRO_DEPTH = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
  localparam integer MACRO_WIDTH = (DEPTH <= 32) ? 46 : 64;
  localparam integer MACRO_ADDR  = $clog2(MACRO_DEPTH);
  localparam integer COLUMNS     = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam integer PAD_WIDTH   = COLUMNS * MACRO_WIDTH;

  wire [ MACRO_ADDR-1:0] macro_rd_addr;
  wire [ MACRO_ADDR-1:0] macro_wr_addr;
  wire [  PAD_WIDTH-1:0] macro_wr_data;
  wire [  PAD_WIDTH-1:0] macro_rd_data;
  wire [MACRO_WIDTH-1:0] macro_wr_mask;
  reg                    rd_en_q;
  reg  [      WIDTH-1:0] rd_hold_q;

  assign macro_rd_addr = {{(MACRO_ADDR - ADDR_W) {1'b0}}, rd_addr};
  assign macro_wr_addr = {{(MACRO_ADDR - ADDR_W) {1'b0}}, wr_addr};
  assign macro_wr_data = {{(PAD_WIDTH - WIDTH) {1'b0}}, wr_data};
  assign macro_wr_mask = {MACRO_WIDTH{1'b1}};
  assign rd_data       = rd_en_q ? macro_rd_data[WIDTH-1:0] : rd_hold_q;

  // Read data hold
  // The macro output is not defined after a cycle without a read, so the
  // last word read is kept here to match the behavioral wrapper.
  always @(posedge clk) begin
    rd_en_q   <= rd_en;
    rd_hold_q <= rd_data;
  end

  // --------------------------------------------------------------------------
  // Macro columns
  // --------------------------------------------------------------------------
  genvar column;
  generate
    for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
      if (DEPTH <= 32) begin : g_32x46
        fakeregfile_32x46 u_macro (
            .rclk     (clk),
            .ren_in   (rd_en),
            .raddr_in (macro_rd_addr),
            .rdata_out(macro_rd_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wclk     (clk),
            .wen_in   (wr_en),
            .waddr_in (macro_wr_addr),
            .wdata_in (macro_wr_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in (macro_wr_mask)
        );
      end else if (DEPTH <= 64) begin : g_64x64
        fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .ren_in   (rd_en),
            .raddr_in (macro_rd_addr),
            .rdata_out(macro_rd_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wclk     (clk),
            .wen_in   (wr_en),
            .waddr_in (macro_wr_addr),
            .wdata_in (macro_wr_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in (macro_wr_mask)
        );
      end else if (DEPTH <= 128) begin : g_128x64
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .ren_in   (rd_en),
            .raddr_in (macro_rd_addr),
            .rdata_out(macro_rd_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wclk     (clk),
            .wen_in   (wr_en),
            .waddr_in (macro_wr_addr),
            .wdata_in (macro_wr_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in (macro_wr_mask)
        );
      end else begin : g_too_deep
        uod_ram_1r1w_depth_unsupported u_macro ();
      end
    end
  endgenerate

endmodule
