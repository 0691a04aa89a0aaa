// ============================================================================
// uod_mit_pick.v : highest or lowest key among table entries
// ============================================================================

module uod_mit_pick #(
    parameter integer ENTRIES = 18,
    parameter integer KEY_W   = 13,
    parameter integer INDEX_W = 5,
    parameter integer GROUP   = 3,
    parameter integer LOWEST  = 0
) (
    input  wire [      ENTRIES-1:0] mit_pick_candidate,
    input  wire [ENTRIES*KEY_W-1:0] mit_pick_keys,
    output reg                      mit_pick_found,
    output reg  [      INDEX_W-1:0] mit_pick_index,
    output reg  [        KEY_W-1:0] mit_pick_key,
    output reg  [      ENTRIES-1:0] mit_pick_win
);

  localparam integer FINALS = (ENTRIES + GROUP - 1) / GROUP;

  // Two rounds of all-pair compares, within groups of GROUP entries and then
  // among the group winners. This keeps two compares on the path where a
  // binary tree over 18 entries has five. Groups hold ascending indices, so
  // ties going to the lower index in both rounds give the order of a tree.

  reg [ENTRIES-1:0] mit_pick_round_win;
  reg [ FINALS-1:0] mit_pick_final_found;
  reg [  KEY_W-1:0] mit_pick_final_key   [0:FINALS-1];
  reg [INDEX_W-1:0] mit_pick_final_index [0:FINALS-1];
  reg [ FINALS-1:0] mit_pick_final_win;

  function automatic wins;
    input [KEY_W-1:0] first;
    input [KEY_W-1:0] second;
    input first_lower;
    begin
      if (LOWEST != 0) wins = first_lower ? (first <= second) : (first < second);
      else wins = first_lower ? (first >= second) : (first > second);
    end
  endfunction

  // Group round
  always @* begin : p_group_round
    integer a;
    integer b;
    for (a = 0; a < FINALS; a = a + 1) begin
      mit_pick_final_found[a] = 1'b0;
      mit_pick_final_key[a]   = {KEY_W{1'b0}};
      mit_pick_final_index[a] = {INDEX_W{1'b0}};
    end
    for (a = 0; a < ENTRIES; a = a + 1) begin
      mit_pick_round_win[a] = mit_pick_candidate[a];
      for (b = (a / GROUP) * GROUP; b < (a / GROUP + 1) * GROUP && b < ENTRIES; b = b + 1) begin
        if (b != a) begin
          mit_pick_round_win[a] = mit_pick_round_win[a] &
              (~mit_pick_candidate[b] |
               wins(mit_pick_keys[a*KEY_W+:KEY_W], mit_pick_keys[b*KEY_W+:KEY_W], a < b));
        end
      end
      if (mit_pick_candidate[a]) mit_pick_final_found[a/GROUP] = 1'b1;
      if (mit_pick_round_win[a]) begin
        mit_pick_final_key[a/GROUP]   = mit_pick_final_key[a/GROUP] | mit_pick_keys[a*KEY_W+:KEY_W];
        mit_pick_final_index[a/GROUP] = mit_pick_final_index[a/GROUP] | a[INDEX_W-1:0];
      end
    end
  end

  // Final round
  always @* begin : p_final_round
    integer a;
    integer b;
    mit_pick_found = |mit_pick_final_found;
    mit_pick_index = {INDEX_W{1'b0}};
    mit_pick_key   = {KEY_W{1'b0}};
    for (a = 0; a < FINALS; a = a + 1) begin
      mit_pick_final_win[a] = mit_pick_final_found[a];
      for (b = 0; b < FINALS; b = b + 1) begin
        if (b != a) begin
          mit_pick_final_win[a] = mit_pick_final_win[a] & (
              ~mit_pick_final_found[b] | wins(mit_pick_final_key[a], mit_pick_final_key[b], a < b));
        end
      end
      if (mit_pick_final_win[a]) begin
        mit_pick_index = mit_pick_index | mit_pick_final_index[a];
        mit_pick_key   = mit_pick_key | mit_pick_final_key[a];
      end
    end
    for (a = 0; a < ENTRIES; a = a + 1) begin
      mit_pick_win[a] = mit_pick_round_win[a] & mit_pick_final_win[a/GROUP];
    end
  end

endmodule
