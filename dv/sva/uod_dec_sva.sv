// ============================================================================
// uod_dec_sva.sv : decoder checker, bound into uod_dec
// ============================================================================

module uod_dec_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         rmw_rd_valid,
    input logic [  1:0] rmw_rd_src,
    input logic         rmw_rd_half,
    input logic [135:0] arr_rd_data,
    input logic         cmd_org_x4,
    input logic         reg_ecc_bypass,
    input logic         host_rvalid,
    input logic [127:0] host_rdata,
    input logic         host_rcorr,
    input logic         host_rue,
    input logic         dec_res_valid,
    input logic [  1:0] dec_res_src,
    input logic [127:0] dec_res_data,
    input logic         dec_res_corr,
    input logic         dec_res_ue,
    input logic [  1:0] dec_res_unk,
    input logic [  7:0] dec_res_chk,
    input logic [  7:0] dec_res_syn,
    input logic         dec_res_qmark,
    input logic [  7:0] dec_last_syn,
    input logic [  7:0] dec_last_chk,
    input logic         dec_last_corr,
    input logic         dec_last_ue
);

  /* verilator lint_off UNUSEDPARAM */
  `include "uod_geom.vh"
  `include "uod_ops.vh"
  `include "uod_hmatrix.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Tests that force a fault into the syndrome trees name it with this
  // plusarg. The properties below that take the decoder's trees as fault-free
  // are then left out, and the tree checks report the fault instead.
  bit forced_faults;
  initial forced_faults = $test$plusargs("UOD_CHK_FORCED");

  function automatic logic [UOD_CHK_W-1:0] syndrome(input logic [UOD_CW_W-1:0] codeword);
    logic [UOD_CHK_W-1:0] result;
    result = '0;
    for (int pos = 0; pos < UOD_CW_W; pos++) begin
      if (codeword[pos]) result ^= UOD_H_COLS[pos*UOD_CHK_W+:UOD_CHK_W];
    end
    return result;
  endfunction

  // Data with the bit of a matching column flipped
  function automatic logic [UOD_DATA_W-1:0] corrected(input logic [UOD_CW_W-1:0] codeword);
    logic [UOD_DATA_W-1:0] result;
    logic [ UOD_CHK_W-1:0] syn;
    result = codeword[UOD_DATA_W-1:0];
    syn    = syndrome(codeword);
    for (int pos = 0; pos < UOD_DATA_W; pos++) begin
      if (syn != '0 && syn == UOD_H_COLS[pos*UOD_CHK_W+:UOD_CHK_W]) result[pos] = ~result[pos];
    end
    return result;
  endfunction

  // Check bits with the bit of a matching check column flipped
  function automatic logic [UOD_CHK_W-1:0] corrected_check(input logic [UOD_CW_W-1:0] codeword);
    logic [UOD_CHK_W-1:0] result;
    logic [UOD_CHK_W-1:0] syn;
    result = codeword[UOD_CW_W-1:UOD_DATA_W];
    syn    = syndrome(codeword);
    for (int bit_index = 0; bit_index < UOD_CHK_W; bit_index++) begin
      if (syn != '0 && syn == UOD_H_COLS[(UOD_DATA_W+bit_index)*UOD_CHK_W+:UOD_CHK_W]) begin
        result[bit_index] = ~result[bit_index];
      end
    end
    return result;
  endfunction

  // Halves left unknown by an uncorrectable codeword. A half mark needs x4
  // and the fill in the marked half.
  function automatic logic [UOD_MARK_W-1:0] unknown(input logic [UOD_CW_W-1:0] codeword,
                                                    input logic ue, input logic x4);
    logic [UOD_CHK_W-1:0] syn;
    syn = syndrome(codeword);
    if (!ue) return 2'b00;
    if (x4 && syn == UOD_MARK_LO_SYN && codeword[UOD_HALF_W-1:0] == UOD_HALF_FILL) return 2'b01;
    if (x4 && syn == UOD_MARK_HI_SYN && codeword[UOD_DATA_W-1:UOD_HALF_W] == UOD_HALF_FILL)
      return 2'b10;
    return 2'b11;
  endfunction

  // Received codeword of the result now at the outputs
  logic [UOD_CW_W-1:0] received_p4;
  logic [UOD_CW_W-1:0] received;
  logic                half_p3;
  logic                half_p4;
  logic                half;
  logic                bypass;
  always_ff @(posedge clk) begin
    bypass      <= reg_ecc_bypass;
    received_p4 <= arr_rd_data;
    received    <= received_p4;
    half_p3     <= rmw_rd_half;
    half_p4     <= half_p3;
    half        <= half_p4;
  end

  // Syndrome and halves of the result now at the outputs
  logic [UOD_CHK_W-1:0] res_syn;
  logic                 res_fill_lo;
  logic                 res_fill_hi;
  assign res_syn     = syndrome(received);
  assign res_fill_lo = received[UOD_HALF_W-1:0] == UOD_HALF_FILL;
  assign res_fill_hi = received[UOD_DATA_W-1:UOD_HALF_W] == UOD_HALF_FILL;

  // Host read port as the organization places it
  logic [UOD_DATA_W-1:0] port_data;
  logic [UOD_DATA_W-1:0] placed;
  logic                  port_ue;
  assign port_data = bypass ? received[UOD_DATA_W-1:0] : dec_res_data;
  assign placed = !cmd_org_x4 ? port_data
                : {{UOD_HALF_W{1'b0}}, half ? port_data[UOD_DATA_W-1:UOD_HALF_W]
                                            : port_data[UOD_HALF_W-1:0]};
  assign port_ue = cmd_org_x4 ? dec_res_unk[half] : dec_res_ue;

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

  a_host_placed : assert property (!forced_faults && host_rvalid |->
      host_rdata == placed && host_rcorr == dec_res_corr && host_rue == port_ue)
  else $error("host read port differs from the placed result");

  a_capture : assert property (!forced_faults && host_rvalid |->
      dec_last_syn == syndrome(received) && dec_last_chk == received[UOD_CW_W-1:UOD_DATA_W] &&
      dec_last_corr == host_rcorr && dec_last_ue == host_rue)
  else $error("capture registers differ from the read returned on the port");

  // Only host reads reach the port and the capture registers, which load at
  // the edge that brings the result
  a_capture_host_only : assert property (dec_res_valid && dec_res_src != UOD_SRC_HOST |->
      $stable(dec_last_syn) && $stable(dec_last_chk) && $stable(dec_last_corr) &&
      $stable(dec_last_ue))
  else $error("capture registers loaded by a result of source %0d", $sampled(dec_res_src));

  a_bist_no_port : assert property (dec_res_valid && dec_res_src == UOD_SRC_BIST |-> !host_rvalid)
  else $error("self-test result on the host read port");

  c_bist_result : cover property (dec_res_valid && dec_res_src == UOD_SRC_BIST);

  a_unknown : assert property (!forced_faults && dec_res_valid |->
      dec_res_unk == unknown(received, dec_res_ue, cmd_org_x4))
  else $error("unknown halves %b for syndrome %02x", $sampled(dec_res_unk), $sampled(res_syn));

  a_x8_no_half_mark : assert property (dec_res_valid && !cmd_org_x4 && dec_res_ue |->
      dec_res_unk == 2'b11)
  else $error("x8 result with one half known");

  a_marked_half_fill : assert property (!forced_faults && host_rvalid && cmd_org_x4 && host_rue &&
      dec_res_unk != 2'b11 |-> host_rdata == {{UOD_HALF_W{1'b0}}, UOD_HALF_FILL})
  else $error("marked half read %h instead of the fill", $sampled(host_rdata));

  a_corrected : assert property (!forced_faults && dec_res_valid |-> dec_res_data == corrected(received))
  else $error("result data is not the corrected codeword");

  a_res_syn : assert property (!forced_faults && dec_res_valid |-> dec_res_syn == syndrome(received))
  else $error("result syndrome %02x, received codeword has %02x", $sampled(dec_res_syn),
              syndrome($sampled(received)));

  a_res_chk : assert property (!forced_faults && dec_res_valid |-> dec_res_chk == corrected_check(received))
  else $error("result check bits are not the corrected check bits");

  a_flags_exclusive : assert property (!(dec_res_corr && dec_res_ue))
  else $error("corrected and uncorrectable both set");

  a_clean : assert property (!forced_faults && dec_res_valid && syndrome(received) == '0 |->
      !dec_res_corr && !dec_res_ue && dec_res_data == received[UOD_DATA_W-1:0])
  else $error("clean codeword altered or flagged");

  a_ue_unchanged : assert property (!forced_faults && dec_res_ue |-> dec_res_data == received[UOD_DATA_W-1:0])
  else $error("uncorrectable codeword altered");

  a_bypass_unchanged : assert property (host_rvalid && !cmd_org_x4 && bypass |->
      host_rdata == received[UOD_DATA_W-1:0])
  else $error("codeword altered on the read port under bypass");

  // Qualified half mark
  a_qmark_rule : assert property (!forced_faults && dec_res_valid |->
      dec_res_qmark == (cmd_org_x4 && ((res_syn == UOD_MARK_LO_SYN && res_fill_lo) ||
                                       (res_syn == UOD_MARK_HI_SYN && res_fill_hi))))
  else $error("qualified half mark %b for syndrome %02x", $sampled(dec_res_qmark),
              $sampled(res_syn));

  a_qmark_one_half : assert property (dec_res_qmark |->
      dec_res_valid && dec_res_ue && cmd_org_x4 && (dec_res_unk == 2'b01 || dec_res_unk == 2'b10))
  else $error("qualified half mark without exactly one unknown half");

  a_one_half_qmark : assert property (dec_res_valid && dec_res_ue &&
      (dec_res_unk == 2'b01 || dec_res_unk == 2'b10) |-> dec_res_qmark)
  else $error("one unknown half without a qualified half mark");

  a_qmark_idle : assert property (!dec_res_valid |-> !dec_res_qmark)
  else $error("qualified half mark without a result");

  c_qmark_lo : cover property (dec_res_qmark && dec_res_unk == 2'b01);
  c_qmark_hi : cover property (dec_res_qmark && dec_res_unk == 2'b10);

  c_x4_half_outside_mark : cover property (host_rvalid && cmd_org_x4 && dec_res_ue && !host_rue);

  // Fill compare of each mark syndrome, both outcomes
  c_x4_mark_lo_fill :
  cover property (dec_res_valid && cmd_org_x4 && res_syn == UOD_MARK_LO_SYN && res_fill_lo);
  c_x4_mark_lo_not_fill :
  cover property (dec_res_valid && cmd_org_x4 && res_syn == UOD_MARK_LO_SYN && !res_fill_lo);
  c_x4_mark_hi_fill :
  cover property (dec_res_valid && cmd_org_x4 && res_syn == UOD_MARK_HI_SYN && res_fill_hi);
  c_x4_mark_hi_not_fill :
  cover property (dec_res_valid && cmd_org_x4 && res_syn == UOD_MARK_HI_SYN && !res_fill_hi);

endmodule

bind uod_dec uod_dec_sva u_dec_sva (.*);
