// ============================================================================
// uod_eccchk_wr_fv.sv : write check proof harness
// ============================================================================

module uod_eccchk_wr_fv (
    input logic         clk,
    input logic         rst_n,
    input logic         rmw_wr_valid,
    input logic [  4:0] rmw_wr_bank,
    input logic [  5:0] rmw_wr_col,
    input logic [127:0] rmw_wr_data,
    input logic [  1:0] rmw_wr_mark,
    input logic         rmw_wr_host,
    input logic         rmw_raw_valid,
    input logic [  1:0] rmw_raw_pat
);

  /* verilator lint_off UNUSEDPARAM */
  `include "uod_hmatrix.vh"
  /* verilator lint_on UNUSEDPARAM */

  wire         enc_inj_done;
  wire         arr_wr_en;
  wire [  4:0] arr_wr_bank;
  wire [  5:0] arr_wr_col;
  wire [135:0] arr_wr_data;
  wire [  7:0] enc_wr_exp_syn;
  wire         enc_wr_skip;
  wire         chk_wr_fail;

  // Test modes off
  uod_enc u_enc (
      .clk            (clk),
      .rst_n          (rst_n),
      .rmw_wr_valid   (rmw_wr_valid),
      .rmw_wr_bank    (rmw_wr_bank),
      .rmw_wr_col     (rmw_wr_col),
      .rmw_wr_data    (rmw_wr_data),
      .rmw_wr_mark    (rmw_wr_mark),
      .rmw_wr_host    (rmw_wr_host),
      .rmw_raw_valid  (rmw_raw_valid),
      .rmw_raw_pat    (rmw_raw_pat),
      .reg_chk_ovr_en (1'b0),
      .reg_chk_ovr_val(8'h00),
      .reg_inj_arm    (1'b0),
      .reg_inj_two    (1'b0),
      .reg_inj_pos0   (8'h00),
      .reg_inj_pos1   (8'h00),
      .enc_inj_done   (enc_inj_done),
      .arr_wr_en      (arr_wr_en),
      .arr_wr_bank    (arr_wr_bank),
      .arr_wr_col     (arr_wr_col),
      .arr_wr_data    (arr_wr_data),
      .enc_wr_exp_syn (enc_wr_exp_syn),
      .enc_wr_skip    (enc_wr_skip)
  );

  // Wired as in uod_top, with the checker test off
  uod_eccchk u_chk_wr (
      .clk         (clk),
      .rst_n       (rst_n),
      .chk_valid   (arr_wr_en),
      .chk_skip    (enc_wr_skip),
      .chk_cw      (arr_wr_data),
      .chk_exp_en  (1'b1),
      .chk_exp_syn (enc_wr_exp_syn),
      .chk_test_en (1'b0),
      .chk_test_pos(8'h00),
      .chk_fail    (chk_wr_fail)
  );

  // ==========================================================================
  // Inputs
  // ==========================================================================

  // One reset at the start, then none
  reg started;
  initial started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) assume (rst_n == started);

  // The merge stage never sends a raw write with a merged one
  always @(*) assume (!(rmw_raw_valid && rmw_wr_valid));

  // ==========================================================================
  // Properties
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      wr_check_quiet : assert property (!chk_wr_fail);
    end
  end

  // A write of every mark reaches the compare unskipped
  always @(posedge clk) begin
    if (rst_n) begin
      cover_write_plain : cover property (arr_wr_en && !enc_wr_skip && enc_wr_exp_syn == 8'h00);
      cover_write_mark_lo : cover property (arr_wr_en && !enc_wr_skip &&
                                            enc_wr_exp_syn == UOD_MARK_LO_SYN);
      cover_write_mark_hi : cover property (arr_wr_en && !enc_wr_skip &&
                                            enc_wr_exp_syn == UOD_MARK_HI_SYN);
      cover_write_poison : cover property (arr_wr_en && !enc_wr_skip && enc_wr_exp_syn == UOD_POISON_SYN);
      cover_write_raw : cover property (arr_wr_en && enc_wr_skip && arr_wr_data[0] != arr_wr_data[1]);
    end
  end

endmodule
