// ============================================================================
// uod_bist_walk.v : self-test bank, row and spare walker
// ============================================================================

module uod_bist_walk (
    input wire clk,
    input wire rst_n,

    // Test control
    input wire       walk_start,
    input wire       walk_clear,
    input wire       walk_limit,
    input wire [4:0] walk_k,
    input wire       walk_stop,

    // Position and its consumers
    input  wire        walk_next,
    input  wire        walk_skip,
    input  wire [ 7:0] walk_free,
    output reg         walk_valid,
    output reg  [ 4:0] walk_bank,
    output reg         walk_spare,
    output reg  [16:0] walk_row,
    output reg  [ 2:0] walk_index,
    output wire [17:0] walk_prow,

    // Rows skipped in lost banks
    output reg [23:0] walk_skip_cnt
);

  /* verilator lint_off UNUSEDPARAM */
  `include "uod_geom.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Widths and limits
  // ==========================================================================

  localparam integer SKIP_W = 24;
  localparam integer AMOUNT_W = UOD_ROW_W + 1;
  localparam integer POP_W = UOD_HARD_W + 1;

  localparam [UOD_BANK_W-1:0] LAST_BANK = {UOD_BANK_W{1'b1}};
  localparam [UOD_ROW_W-1:0] LAST_ROW = {UOD_ROW_W{1'b1}};
  localparam [4:0] ROW_BITS = UOD_ROW_W[4:0];
  localparam [UOD_NUM_HARD-1:0] ONE_SPARE = {{(UOD_NUM_HARD - 1) {1'b0}}, 1'b1};
  localparam [UOD_NUM_HARD-1:0] TWO_SPARES = {{(UOD_NUM_HARD - 2) {1'b0}}, 2'b10};

  function automatic [UOD_HARD_W-1:0] lowest_spare;
    input [UOD_NUM_HARD-1:0] mask;
    integer k;
    begin
      lowest_spare = {UOD_HARD_W{1'b0}};
      for (k = UOD_NUM_HARD - 1; k >= 0; k = k - 1) begin
        if (mask[k]) lowest_spare = k[UOD_HARD_W-1:0];
      end
    end
  endfunction

  function automatic [POP_W-1:0] spare_count;
    input [UOD_NUM_HARD-1:0] mask;
    integer k;
    begin
      spare_count = {POP_W{1'b0}};
      for (k = 0; k < UOD_NUM_HARD; k = k + 1) begin
        spare_count = spare_count + {{(POP_W - 1) {1'b0}}, mask[k]};
      end
    end
  endfunction

  // ==========================================================================
  // Next position
  // ==========================================================================

  reg  [   UOD_ROW_W-1:0] walk_last_row;
  wire [UOD_NUM_HARD-1:0] walk_rest;
  wire [UOD_NUM_HARD-1:0] walk_above;
  wire                    walk_row_last;
  wire                    walk_bank_last;
  wire                    walk_move;

  // Spares from the current one up, and those strictly after it. In the
  // logical part of a bank every free spare is still ahead.
  assign walk_rest = walk_spare ? walk_free & ~((ONE_SPARE << walk_index) - ONE_SPARE) : walk_free;
  assign walk_above = walk_spare ? walk_free & ~((TWO_SPARES << walk_index) - ONE_SPARE) : walk_free;
  assign walk_row_last = walk_spare | (walk_row == walk_last_row);
  assign walk_bank_last = (walk_bank == LAST_BANK);
  assign walk_move = walk_valid & (walk_next | walk_skip);

  assign walk_prow = walk_spare ?
      {1'b1, {(UOD_PROW_W - 1 - UOD_HARD_W) {1'b0}}, walk_index} : {1'b0, walk_row};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_valid    <= 1'b0;
      walk_bank     <= {UOD_BANK_W{1'b0}};
      walk_spare    <= 1'b0;
      walk_row      <= {UOD_ROW_W{1'b0}};
      walk_index    <= {UOD_HARD_W{1'b0}};
      walk_last_row <= LAST_ROW;
    end else if (walk_start) begin
      walk_valid <= ~walk_stop;
      walk_bank <= {UOD_BANK_W{1'b0}};
      walk_spare <= 1'b0;
      walk_row <= {UOD_ROW_W{1'b0}};
      walk_index <= {UOD_HARD_W{1'b0}};
      walk_last_row <= (walk_limit & (walk_k < ROW_BITS)) ?
          ~({UOD_ROW_W{1'b1}} << walk_k) : LAST_ROW;
    end else if (walk_stop) begin
      walk_valid <= 1'b0;
    end else if (walk_move) begin
      if (walk_next & ~walk_row_last) begin
        walk_row <= walk_row + 1'b1;
      end else if (walk_next & (|walk_above)) begin
        walk_spare <= 1'b1;
        walk_index <= lowest_spare(walk_above);
      end else begin
        walk_valid <= ~walk_bank_last;
        walk_bank  <= walk_bank + 1'b1;
        walk_spare <= 1'b0;
        walk_row   <= {UOD_ROW_W{1'b0}};
        walk_index <= {UOD_HARD_W{1'b0}};
      end
    end
  end

  // ==========================================================================
  // Skip count
  // ==========================================================================

  // The amount is registered and added in the next cycle, which keeps the
  // subtractor, the spare count and the 24-bit adder out of one path.
  // Back-to-back skips of consecutive banks still add every amount.
  reg                 walk_amount_valid;
  reg  [AMOUNT_W-1:0] walk_amount;
  wire [AMOUNT_W-1:0] walk_rows_left;

  assign walk_rows_left = walk_spare ? {AMOUNT_W{1'b0}} :
      {1'b0, walk_last_row} - {1'b0, walk_row} + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_amount_valid <= 1'b0;
      walk_amount       <= {AMOUNT_W{1'b0}};
      walk_skip_cnt     <= {SKIP_W{1'b0}};
    end else if (walk_start | walk_clear) begin
      walk_amount_valid <= 1'b0;
      walk_skip_cnt     <= {SKIP_W{1'b0}};
    end else begin
      walk_amount_valid <= walk_valid & walk_skip;
      if (walk_valid & walk_skip) begin
        walk_amount <= walk_rows_left + {{(AMOUNT_W - POP_W) {1'b0}}, spare_count(walk_rest)};
      end
      if (walk_amount_valid) begin
        walk_skip_cnt <= walk_skip_cnt + {{(SKIP_W - AMOUNT_W) {1'b0}}, walk_amount};
      end
    end
  end

endmodule
