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

  // ==========================================================================
  // Testbench access
  // ==========================================================================

  // The hooks write the array at once, so several calls in one time step all
  // take effect. A call in the cycle of a port write to the same word races
  // with it.
  task flip_bit;
    input integer addr;
    input integer index;
    reg [WIDTH-1:0] word;
    begin
      if (addr < 0 || addr >= DEPTH || index < 0 || index >= WIDTH) begin
        $display("Error: uod_ram_1r1w flip_bit(%0d, %0d) is out of range", addr, index);
      end else begin
        word = mem[addr];
        word[index] = ~word[index];
        mem[addr] = word;
      end
    end
  endtask

  task write_word;
    input integer addr;
    input [WIDTH-1:0] value;
    begin
      if (addr < 0 || addr >= DEPTH) begin
        $display("Error: uod_ram_1r1w write_word(%0d) is out of range", addr);
      end else begin
        mem[addr] = value;
      end
    end
  endtask

  function [WIDTH-1:0] read_word;
    input integer addr;
    begin
      if (addr < 0 || addr >= DEPTH) begin
        $display("Error: uod_ram_1r1w read_word(%0d) is out of range", addr);
        read_word = {WIDTH{1'bx}};
      end else begin
        read_word = mem[addr];
      end
    end
  endfunction

endmodule
