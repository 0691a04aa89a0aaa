// ============================================================================
// uod_sync.v : two-flop synchronizer, one per bit
// ============================================================================

module uod_sync #(
    parameter integer WIDTH = 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [WIDTH-1:0] sync_in,
    output wire [WIDTH-1:0] sync_out
);

  // Every bit is synchronized on its own, so a bus that changes several bits
  // at once can show a mix of old and new bits for one cycle.
  genvar i;
  generate
    for (i = 0; i < WIDTH; i = i + 1) begin : g_bit
      reg sync_meta;
      reg sync_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sync_meta <= 1'b0;
          sync_q    <= 1'b0;
        end else begin
          sync_meta <= sync_in[i];
          sync_q    <= sync_meta;
        end
      end

      assign sync_out[i] = sync_q;
    end
  endgenerate

endmodule
