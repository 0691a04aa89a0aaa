// ============================================================================
// uod_mit_pick.v : highest or lowest key among table entries
// ============================================================================

module uod_mit_pick #(
    parameter integer NUM    = 18,
    parameter integer KEY_W  = 13,
    parameter integer IDX_W  = 5,
    parameter integer LOWEST = 0
) (
    input  wire [      NUM-1:0] cand,
    input  wire [NUM*KEY_W-1:0] keys,
    output wire                 found,
    output wire [    IDX_W-1:0] idx,
    output wire [    KEY_W-1:0] key
);

  localparam integer LEAVES = 1 << IDX_W;
  localparam integer NODES = 2 * LEAVES - 1;

  wire             node_ok [0:NODES-1];
  wire [KEY_W-1:0] node_key[0:NODES-1];
  wire [IDX_W-1:0] node_idx[0:NODES-1];

  genvar n;

  // Leaves, padded to a power of two
  generate
    for (n = 0; n < LEAVES; n = n + 1) begin : g_leaf
      if (n < NUM) begin : g_used
        assign node_ok[LEAVES-1+n]  = cand[n];
        assign node_key[LEAVES-1+n] = keys[n*KEY_W+:KEY_W];
      end else begin : g_pad
        assign node_ok[LEAVES-1+n]  = 1'b0;
        assign node_key[LEAVES-1+n] = {KEY_W{1'b0}};
      end
      assign node_idx[LEAVES-1+n] = n[IDX_W-1:0];
    end
  endgenerate

  // Tree, ties to the lower index
  generate
    for (n = 0; n < LEAVES - 1; n = n + 1) begin : g_node
      wire left_ok = node_ok[2*n+1];
      wire right_ok = node_ok[2*n+2];
      wire left_wins;
      if (LOWEST != 0) begin : g_low
        assign left_wins = left_ok & (~right_ok | (node_key[2*n+1] <= node_key[2*n+2]));
      end else begin : g_high
        assign left_wins = left_ok & (~right_ok | (node_key[2*n+1] >= node_key[2*n+2]));
      end
      assign node_ok[n]  = left_ok | right_ok;
      assign node_key[n] = left_wins ? node_key[2*n+1] : node_key[2*n+2];
      assign node_idx[n] = left_wins ? node_idx[2*n+1] : node_idx[2*n+2];
    end
  endgenerate

  assign found = node_ok[0];
  assign idx   = node_idx[0];
  assign key   = node_key[0];

endmodule
