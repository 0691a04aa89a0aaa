// ============================================================================
// uod_eccchk_sva.sv : syndrome tree checker, bound into uod_eccchk
// ============================================================================

module uod_eccchk_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         chk_valid,
    input logic         chk_skip,
    input logic [135:0] chk_cw,
    input logic [  7:0] chk_exp_syn,
    input logic         chk_test_en,
    input logic [  7:0] chk_test_pos,
    input logic         chk_fail
);

  /* verilator lint_off UNUSEDPARAM */
  `include "uod_geom.vh"
  `include "uod_hmatrix.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Column-wise syndrome of the codeword as the checker sees it, with the
  // test position inverted
  function automatic logic [UOD_CHK_W-1:0] seen_syndrome(input logic [UOD_CW_W-1:0] codeword,
                                                         input logic test_en,
                                                         input logic [7:0] test_pos);
    logic [UOD_CHK_W-1:0] result;
    logic                 bit_seen;
    result = '0;
    for (int pos = 0; pos < UOD_CW_W; pos++) begin
      bit_seen = codeword[pos] ^ (test_en && int'(test_pos) == pos);
      if (bit_seen) result ^= UOD_H_COLS[pos*UOD_CHK_W+:UOD_CHK_W];
    end
    return result;
  endfunction

  // A testbench that forces a fault into the datapath sets this plusarg to
  // allow pulses with the checker test off.
  bit forced_faults;
  initial forced_faults = $test$plusargs("UOD_CHK_FORCED");

  // Check of the previous cycle, taken only out of reset
  logic       fail_due;
  logic       test_prev;
  logic [7:0] test_pos_prev;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_due      <= 1'b0;
      test_prev     <= 1'b0;
      test_pos_prev <= '0;
    end else begin
      fail_due <= chk_valid && !chk_skip &&
          seen_syndrome(chk_cw, chk_test_en, chk_test_pos) != chk_exp_syn;
      test_prev     <= chk_test_en;
      test_pos_prev <= chk_test_pos;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ==========================================================================
  // Pulse rules
  // ==========================================================================

  a_fail_needs_valid : assert property (chk_fail |-> $past(chk_valid))
  else $error("fault pulse without a checked codeword");

  a_fail_not_skipped : assert property (chk_fail |-> !$past(chk_skip))
  else $error("fault pulse for a skipped codeword");

  a_fail_rule : assert property (chk_fail == fail_due)
  else $error("fault pulse %b, expected %b from the syndrome of the checked codeword",
              $sampled(chk_fail), $sampled(fail_due));

  a_quiet : assert property (!forced_faults && chk_fail |-> test_prev)
  else $error("fault pulse with the checker test off");

  // ==========================================================================
  // Cover points
  // ==========================================================================

  c_fault_forced : cover property (chk_fail && !test_prev);
  c_fault_by_test : cover property (chk_fail && test_prev && test_pos_prev < UOD_CW_W);

endmodule

bind uod_eccchk uod_eccchk_sva u_eccchk_sva (.*);
