// ============================================================================
// uod_eccchk.v : concurrent syndrome check of one codeword a cycle
// ============================================================================

module uod_eccchk (
    input wire clk,
    input wire rst_n,

    // Checked codeword
    input wire         chk_valid,
    input wire         chk_skip,
    input wire [135:0] chk_cw,
    input wire [  7:0] chk_exp_syn,

    // Checker test
    input wire       chk_test_en,
    input wire [7:0] chk_test_pos,

    output reg chk_fail
);

  // The include files hold more constants than this unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "uod_geom.vh"
  `include "uod_hmatrix.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Test inversion
  // ==========================================================================

  wire [UOD_CW_W-1:0] chk_flip;
  wire [UOD_CW_W-1:0] chk_word;

  genvar pos;
  generate
    for (pos = 0; pos < UOD_CW_W; pos = pos + 1) begin : g_flip
      assign chk_flip[pos] = chk_test_en & (chk_test_pos == pos);
    end
  endgenerate

  assign chk_word = chk_cw ^ chk_flip;

  // ==========================================================================
  // Syndrome tree
  // ==========================================================================

  // Each row is gathered from the columns of the H matrix, so the tree shares
  // no description with the row masks of the encoder and the decoder.
  wire [UOD_CHK_W*UOD_CW_W-1:0] chk_term;
  wire [         UOD_CHK_W-1:0] chk_syn;

  genvar row;
  generate
    for (row = 0; row < UOD_CHK_W; row = row + 1) begin : g_row
      for (pos = 0; pos < UOD_CW_W; pos = pos + 1) begin : g_col
        assign chk_term[row*UOD_CW_W+pos] = chk_word[pos] & UOD_H_COLS[pos*UOD_CHK_W+row];
      end
      assign chk_syn[row] = ^chk_term[row*UOD_CW_W+:UOD_CW_W];
    end
  endgenerate

  // ==========================================================================
  // Compare and fault pulse
  // ==========================================================================

  wire chk_mismatch;

  assign chk_mismatch = chk_valid & ~chk_skip & (chk_syn != chk_exp_syn);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_fail <= 1'b0;
    end else begin
      chk_fail <= chk_mismatch;
    end
  end

endmodule
