// ============================================================================
// uod_eccchk_rd_fv.sv : read check proof harness
// ============================================================================

module uod_eccchk_rd_fv (
    input logic         clk,
    input logic         rst_n,
    input logic         rmw_rd_valid,
    input logic [  1:0] rmw_rd_src,
    input logic         rmw_rd_half,
    input logic [135:0] arr_rd_data,
    input logic         cmd_org_x4,
    input logic         reg_ecc_bypass
);

  wire         host_rvalid;
  wire [127:0] host_rdata;
  wire         host_rcorr;
  wire         host_rue;
  wire         dec_res_valid;
  wire [  1:0] dec_res_src;
  wire [127:0] dec_res_data;
  wire         dec_res_corr;
  wire         dec_res_ue;
  wire [  1:0] dec_res_unk;
  wire [  7:0] dec_res_chk;
  wire [  7:0] dec_res_syn;
  wire [  7:0] dec_last_syn;
  wire [  7:0] dec_last_chk;
  wire         dec_last_corr;
  wire         dec_last_ue;
  wire         chk_rd_fail;

  uod_dec u_dec (
      .clk           (clk),
      .rst_n         (rst_n),
      .rmw_rd_valid  (rmw_rd_valid),
      .rmw_rd_src    (rmw_rd_src),
      .rmw_rd_half   (rmw_rd_half),
      .arr_rd_data   (arr_rd_data),
      .cmd_org_x4    (cmd_org_x4),
      .reg_ecc_bypass(reg_ecc_bypass),
      .host_rvalid   (host_rvalid),
      .host_rdata    (host_rdata),
      .host_rcorr    (host_rcorr),
      .host_rue      (host_rue),
      .dec_res_valid (dec_res_valid),
      .dec_res_src   (dec_res_src),
      .dec_res_data  (dec_res_data),
      .dec_res_corr  (dec_res_corr),
      .dec_res_ue    (dec_res_ue),
      .dec_res_unk   (dec_res_unk),
      .dec_res_chk   (dec_res_chk),
      .dec_res_syn   (dec_res_syn),
      .dec_last_syn  (dec_last_syn),
      .dec_last_chk  (dec_last_chk),
      .dec_last_corr (dec_last_corr),
      .dec_last_ue   (dec_last_ue)
  );

  // Wired as in uod_top, with the checker test off
  uod_eccchk u_chk_rd (
      .clk         (clk),
      .rst_n       (rst_n),
      .chk_valid   (dec_res_valid),
      .chk_skip    (1'b0),
      .chk_cw      ({dec_res_chk, dec_res_data}),
      .chk_exp_en  (dec_res_ue),
      .chk_exp_syn (dec_res_syn),
      .chk_test_en (1'b0),
      .chk_test_pos(8'h00),
      .chk_fail    (chk_rd_fail)
  );

  // ==========================================================================
  // Inputs
  // ==========================================================================

  // One reset at the start, then none
  reg started;
  initial started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) assume (rst_n == started);

  // The organization is a free input held constant over the trace
  always @(posedge clk) begin
    if (started) assume (cmd_org_x4 == $past(cmd_org_x4));
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      rd_check_quiet : assert property (!chk_rd_fail);
    end
  end

  // Clean, corrected and uncorrectable results and x4 half marks all reach
  // the compare
  always @(posedge clk) begin
    if (rst_n) begin
      cover_read_clean : cover property (dec_res_valid && !dec_res_corr && !dec_res_ue);
      cover_read_corrected_data : cover property (dec_res_valid && dec_res_corr &&
                                                  (dec_res_syn & (dec_res_syn - 8'd1)) != 8'h00);
      cover_read_corrected_check : cover property (dec_res_valid && dec_res_corr &&
                                                   (dec_res_syn & (dec_res_syn - 8'd1)) == 8'h00);
      cover_read_uncorrectable : cover property (dec_res_valid && dec_res_ue &&
                                                 dec_res_unk == 2'b11 && !cmd_org_x4);
      cover_read_x4_half_mark : cover property (dec_res_valid && dec_res_ue &&
                                                dec_res_unk == 2'b01 && cmd_org_x4);
    end
  end

endmodule
