// ============================================================================
// uod_ram_1r1w.v : one-read one-write RAM, simulation model
// ============================================================================

module uod_ram_1r1w #(
    parameter integer DEPTH  = 32,
    parameter integer ADDR_W = 5,
    parameter integer WIDTH  = 144
) (
    input  wire              clk,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output reg  [ WIDTH-1:0] rd_data,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  // Read before write, so a read of the address being written returns the old
  // word. The read data holds while rd_en is low.
  always @(posedge clk) begin
    if (wr_en) begin
      mem[wr_addr] <= wr_data;
    end
    if (rd_en) begin
      rd_data <= mem[rd_addr];
    end
  end

endmodule
