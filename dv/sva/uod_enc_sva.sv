// ============================================================================
// uod_enc_sva.sv : encoder checker, bound into uod_enc
// ============================================================================

module uod_enc_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         rmw_wr_valid,
    input logic [127:0] rmw_wr_data,
    input logic [  1:0] rmw_wr_mark,
    input logic         rmw_wr_host,
    input logic         rmw_raw_valid,
    input logic [  1:0] rmw_raw_pat,
    input logic         reg_chk_ovr_en,
    input logic [  7:0] reg_chk_ovr_val,
    input logic         reg_inj_arm,
    input logic         reg_inj_two,
    input logic [  7:0] reg_inj_pos0,
    input logic [  7:0] reg_inj_pos1,
    input logic         enc_inj_done,
    input logic         arr_wr_en,
    input logic [135:0] arr_wr_data,
    input logic [  7:0] enc_wr_exp_syn,
    input logic         enc_wr_skip
);

  /* verilator lint_off UNUSEDPARAM */
  `include "uod_geom.vh"
  `include "uod_ops.vh"
  `include "uod_hmatrix.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Column-wise syndrome, independent of the encoder's row masks
  // Tests that force a fault into the check-bit trees or the write register
  // name it with this plusarg, and the write check reports it instead.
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

  function automatic logic [UOD_CHK_W-1:0] mark_syndrome(input logic [UOD_MARK_W-1:0] mark);
    case (mark)
      2'b01:   return UOD_MARK_LO_SYN;
      2'b10:   return UOD_MARK_HI_SYN;
      2'b11:   return UOD_POISON_SYN;
      default: return '0;
    endcase
  endfunction

  // Raw self-test pattern, bit by bit
  function automatic logic [UOD_CW_W-1:0] raw_pattern(input logic [UOD_BPAT_W-1:0] pat);
    logic [UOD_CW_W-1:0] result;
    for (int pos = 0; pos < UOD_CW_W; pos++) begin
      result[pos] = pat[UOD_BPAT_PHASE] ^ (pat[UOD_BPAT_ALT] & (pos % 2 == 1));
    end
    return result;
  endfunction

  // Bits flipped by an injection, one bit when both positions are equal
  function automatic logic [UOD_CW_W-1:0] flip_mask(input logic [7:0] pos0, input logic [7:0] pos1,
                                                    input logic two);
    logic [UOD_CW_W-1:0] result;
    result = '0;
    if (pos0 < UOD_CW_W) result[pos0] = 1'b1;
    if (two && pos1 < UOD_CW_W) result[pos1] = 1'b1;
    return result;
  endfunction

  // Injection of the previous cycle
  logic inj_prev;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) inj_prev <= 1'b0;
    else inj_prev <= enc_inj_done;
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  a_wr_lane_follows : assert property (arr_wr_en == $past(rmw_wr_valid || rmw_raw_valid))
  else $error("write lane enable is not the registered merge-stage request");

  a_raw_alone : assert property (!(rmw_raw_valid && rmw_wr_valid))
  else $error("raw write and merged write in one cycle");

  a_raw_pattern : assert property (arr_wr_en && $past(rmw_raw_valid) |->
      arr_wr_data == raw_pattern($past(rmw_raw_pat)) && enc_wr_skip && !inj_prev)
  else $error("raw write %h, expected pattern %b", $sampled(arr_wr_data), $past(rmw_raw_pat));

  // An armed injection waits for the next host write
  a_raw_keeps_arm : assert property (rmw_raw_valid |-> !enc_inj_done)
  else $error("raw write consumed the armed injection");

  a_ovr_whole_byte : assert property (arr_wr_en && $past(rmw_wr_host) && $past(reg_chk_ovr_en) &&
      !inj_prev |-> arr_wr_data[UOD_CW_W-1:UOD_DATA_W] == $past(reg_chk_ovr_val))
  else $error("override did not replace the whole check byte");

  a_inj_with_write : assert property (enc_inj_done |-> rmw_wr_valid && rmw_wr_host && reg_inj_arm)
  else $error("injection reported without an armed host write");

  a_inj_taken : assert property (rmw_wr_valid && rmw_wr_host && reg_inj_arm |-> enc_inj_done)
  else $error("armed host write not injected");

  // Data bits against the merged data, check byte against the override or
  // by its syndrome
  logic [UOD_CW_W-1:0] inj_flip_prev;
  always_ff @(posedge clk) inj_flip_prev <= flip_mask(reg_inj_pos0, reg_inj_pos1, reg_inj_two);

  a_inj_flips : assert property (!forced_faults && inj_prev |->
      (arr_wr_data[UOD_DATA_W-1:0] ^ $past(rmw_wr_data)) == inj_flip_prev[UOD_DATA_W-1:0] &&
      ($past(reg_chk_ovr_en) ?
          arr_wr_data[UOD_CW_W-1:UOD_DATA_W] ==
              ($past(reg_chk_ovr_val) ^ inj_flip_prev[UOD_CW_W-1:UOD_DATA_W]) :
          syndrome(arr_wr_data) == (mark_syndrome($past(rmw_wr_mark)) ^ syndrome(inj_flip_prev))))
  else $error("injected write %h flips other bits than positions %0d and %0d",
              $sampled(arr_wr_data), $past(reg_inj_pos0), $past(reg_inj_pos1));

  a_data_passes : assert property (!forced_faults && arr_wr_en && !inj_prev &&
      !$past(rmw_raw_valid) |->
      arr_wr_data[UOD_DATA_W-1:0] == $past(rmw_wr_data))
  else $error("written data differs from the merged data");

  a_check_bits : assert property (!forced_faults && arr_wr_en && !inj_prev &&
      !$past(rmw_raw_valid) && !($past(rmw_wr_host) && $past(reg_chk_ovr_en)) |->
      syndrome(arr_wr_data) == mark_syndrome($past(rmw_wr_mark)))
  else $error("written codeword has syndrome %02x", syndrome(arr_wr_data));

  a_ecs_wb_clean : assert property (!forced_faults && arr_wr_en && !$past(rmw_wr_host) &&
      !$past(rmw_raw_valid) |->
      !inj_prev && $past(rmw_wr_mark) == '0 && syndrome(arr_wr_data) == '0)
  else $error("ECS write-back is not a clean codeword");

  a_write_check_inputs : assert property (arr_wr_en |->
      enc_wr_exp_syn == mark_syndrome($past(rmw_wr_mark)) &&
      enc_wr_skip == (inj_prev || $past(rmw_raw_valid) ||
                      ($past(rmw_wr_host) && $past(reg_chk_ovr_en))))
  else $error("write check expects syndrome %02x, skip %b", $sampled(enc_wr_exp_syn),
              $sampled(enc_wr_skip));

endmodule

bind uod_enc uod_enc_sva u_enc_sva (.*);
