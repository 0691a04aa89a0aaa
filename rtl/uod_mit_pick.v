// ============================================================================
// uod_mit_pick.v : highest or lowest key among table entries
// ============================================================================

module uod_mit_pick #(
    parameter integer NUM    = 18,
    parameter integer KEY_W  = 13,
    parameter integer IDX_W  = 5,
    parameter integer GROUP  = 3,
    parameter integer LOWEST = 0
) (
    input  wire [      NUM-1:0] cand,
    input  wire [NUM*KEY_W-1:0] keys,
    output reg                  found,
    output reg  [    IDX_W-1:0] idx,
    output reg  [    KEY_W-1:0] key,
    output reg  [      NUM-1:0] win
);

  localparam integer FINALS = (NUM + GROUP - 1) / GROUP;

  // Two rounds of all-pair compares, within groups of GROUP entries and then
  // among the group winners. This keeps two compares on the path where a
  // binary tree over 18 entries has five. Groups hold ascending indices, so
  // ties going to the lower index in both rounds give the order of a tree.

  integer              a;
  integer              b;

  reg     [   NUM-1:0] round_win;
  reg     [FINALS-1:0] final_ok;
  reg     [ KEY_W-1:0] final_key [0:FINALS-1];
  reg     [ IDX_W-1:0] final_idx [0:FINALS-1];
  reg     [FINALS-1:0] final_win;

  function wins;
    input [KEY_W-1:0] first;
    input [KEY_W-1:0] second;
    input first_lower;
    begin
      if (LOWEST != 0) wins = first_lower ? (first <= second) : (first < second);
      else wins = first_lower ? (first >= second) : (first > second);
    end
  endfunction

  // Group round
  always @* begin
    for (a = 0; a < FINALS; a = a + 1) begin
      final_ok[a]  = 1'b0;
      final_key[a] = {KEY_W{1'b0}};
      final_idx[a] = {IDX_W{1'b0}};
    end
    for (a = 0; a < NUM; a = a + 1) begin
      round_win[a] = cand[a];
      for (b = (a / GROUP) * GROUP; b < (a / GROUP + 1) * GROUP && b < NUM; b = b + 1) begin
        if (b != a) begin
          round_win[a] = round_win[a] &
              (~cand[b] | wins(keys[a*KEY_W+:KEY_W], keys[b*KEY_W+:KEY_W], a < b));
        end
      end
      if (cand[a]) final_ok[a/GROUP] = 1'b1;
      if (round_win[a]) begin
        final_key[a/GROUP] = final_key[a/GROUP] | keys[a*KEY_W+:KEY_W];
        final_idx[a/GROUP] = final_idx[a/GROUP] | a[IDX_W-1:0];
      end
    end
  end

  // Final round
  always @* begin
    found = |final_ok;
    idx   = {IDX_W{1'b0}};
    key   = {KEY_W{1'b0}};
    for (a = 0; a < FINALS; a = a + 1) begin
      final_win[a] = final_ok[a];
      for (b = 0; b < FINALS; b = b + 1) begin
        if (b != a) begin
          final_win[a] = final_win[a] & (~final_ok[b] | wins(final_key[a], final_key[b], a < b));
        end
      end
      if (final_win[a]) begin
        idx = idx | final_idx[a];
        key = key | final_key[a];
      end
    end
    for (a = 0; a < NUM; a = a + 1) win[a] = round_win[a] & final_win[a/GROUP];
  end

endmodule
