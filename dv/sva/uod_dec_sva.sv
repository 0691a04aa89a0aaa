// ============================================================================
// uod_dec_sva.sv : decoder checker, bound into uod_dec
// ============================================================================

module uod_dec_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         rmw_rd_valid,
    input logic [  1:0] rmw_rd_src,
    input logic [135:0] arr_rd_data,
    input logic         reg_ecc_bypass,
    input logic         host_rvalid,
    input logic [127:0] host_rdata,
    input logic         host_rcorr,
    input logic         host_rue,
    input logic         dec_res_valid,
    input logic [  1:0] dec_res_src,
    input logic [127:0] dec_res_data,
    input logic         dec_res_corr,
    input logic         dec_res_ue
);

  /* verilator lint_off UNUSEDPARAM */
  `include "uod_geom.vh"
  `include "uod_ops.vh"
  `include "uod_hmatrix.vh"
  /* verilator lint_on UNUSEDPARAM */

  function automatic logic [UOD_CHK_W-1:0] syndrome(input logic [UOD_CW_W-1:0] codeword);
    logic [UOD_CHK_W-1:0] result;
    result = '0;
    for (int pos = 0; pos < UOD_CW_W; pos++) begin
      if (codeword[pos]) result ^= UOD_H_COLS[pos*UOD_CHK_W+:UOD_CHK_W];
    end
    return result;
  endfunction

  // Received codeword of the result now at the outputs
  logic [UOD_CW_W-1:0] received_p4;
  logic [UOD_CW_W-1:0] received;
  always_ff @(posedge clk) begin
    received_p4 <= arr_rd_data;
    received    <= received_p4;
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  a_latency : assert property (dec_res_valid == $past(rmw_rd_valid, 3))
  else $error("result valid is not three cycles after the read");

  a_src : assert property (dec_res_valid |-> dec_res_src == $past(rmw_rd_src, 3))
  else $error("result tag differs from the read tag");

  a_host_valid : assert property (host_rvalid == (dec_res_valid && dec_res_src == UOD_SRC_HOST))
  else $error("host read valid does not follow the source tag");

  a_host_idle_zero : assert property (!host_rvalid |-> host_rdata == '0 && !host_rcorr && !host_rue)
  else $error("host read port not zero while idle");

  a_host_same : assert property (host_rvalid |->
      host_rdata == dec_res_data && host_rcorr == dec_res_corr && host_rue == dec_res_ue)
  else $error("host read port and result bus differ");

  a_flags_exclusive : assert property (!(dec_res_corr && dec_res_ue))
  else $error("corrected and uncorrectable both set");

  a_clean : assert property (dec_res_valid && syndrome(received) == '0 |->
      !dec_res_corr && !dec_res_ue && dec_res_data == received[UOD_DATA_W-1:0])
  else $error("clean codeword altered or flagged");

  a_ue_unchanged : assert property (dec_res_ue |-> dec_res_data == received[UOD_DATA_W-1:0])
  else $error("uncorrectable codeword altered");

  a_bypass_unchanged : assert property (dec_res_valid && $past(reg_ecc_bypass) |->
      dec_res_data == received[UOD_DATA_W-1:0])
  else $error("codeword altered under bypass");

endmodule

bind uod_dec uod_dec_sva u_dec_sva (.*);
