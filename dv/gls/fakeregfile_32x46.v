// ============================================================================
// fakeregfile_32x46.v : register-file macro, gate-level simulation model
// ============================================================================

`timescale 1ns / 1ps

// Testbench model of the platform macro, written from its Liberty pins. The
// read port is registered on rclk, the write port on wclk with a bit mask.
module fakeregfile_32x46 (
    rdata_out,
    raddr_in,
    ren_in,
    wdata_in,
    waddr_in,
    wen_in,
    wmask_in,
    rclk,
    wclk
);

  localparam integer WORDS  = 32;
  localparam integer ADDR_W = 5;
  localparam integer WIDTH  = 46;

  output reg [ WIDTH-1:0] rdata_out;
  input wire [ADDR_W-1:0] raddr_in;
  input wire              ren_in;
  input wire [ WIDTH-1:0] wdata_in;
  input wire [ADDR_W-1:0] waddr_in;
  input wire              wen_in;
  input wire [ WIDTH-1:0] wmask_in;
  input wire              rclk;
  input wire              wclk;

  reg [WIDTH-1:0] mem[0:WORDS-1];
  integer word;

  // Write port
  // An unknown enable or address may have written any word, so every word
  // turns unknown and a later read shows it.
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0) begin
      for (word = 0; word < WORDS; word = word + 1) begin
        mem[word] <= {WIDTH{1'bx}};
      end
    end
  end

  // Read port
  // The output is unknown after an edge without a read, because the macro
  // does not hold its last word.
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && ^raddr_in !== 1'bx) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= {WIDTH{1'bx}};
    end
  end

endmodule
