// ============================================================================
// uod_rmw_sva.sv : lane scheduling, merge and history checker, bound into uod_rmw
// ============================================================================

module uod_rmw_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         cmd_col_valid_p2,
    input logic [  1:0] cmd_col_op_p2,
    input logic [  4:0] cmd_col_bank_p2,
    input logic [ 16:0] cmd_col_row_p2,
    input logic [  5:0] cmd_col_col_p2,
    input logic         cmd_col_half_p2,
    input logic         cmd_org_x4,
    input logic [127:0] host_wdata,
    input logic [ 15:0] host_wmask,
    input logic         dec_res_valid,
    input logic [  1:0] dec_res_src,
    input logic         dec_res_corr,
    input logic         dec_res_ue,
    input logic [  1:0] dec_res_unk,
    input logic         ecs_col_req,
    input logic [  4:0] ecs_col_bank,
    input logic [ 16:0] ecs_col_row,
    input logic [  5:0] ecs_col_col,
    input logic         rmw_ecs_col_gnt,
    input logic         bist_col_req,
    input logic [  4:0] bist_col_bank,
    input logic [  5:0] bist_col_col,
    input logic         bist_col_rd,
    input logic         bist_col_wr,
    input logic [  1:0] bist_col_pat,
    input logic         reg_ecc_bypass,
    input logic         arr_rd_en,
    input logic [  4:0] arr_rd_bank,
    input logic [  5:0] arr_rd_col,
    input logic [  1:0] rmw_rd_src,
    input logic         rmw_rd_half,
    input logic         rmw_wr_valid,
    input logic [  4:0] rmw_wr_bank,
    input logic [  5:0] rmw_wr_col,
    input logic [127:0] rmw_wr_data,
    input logic [  1:0] rmw_wr_mark,
    input logic         rmw_wr_host,
    input logic [ 16:0] rmw_wr_row,
    input logic         rmw_raw_valid,
    input logic [  1:0] rmw_raw_pat,
    input logic [  4:0] rmw_log_bank,
    input logic [ 16:0] rmw_log_row,
    input logic [  5:0] rmw_log_col,
    input logic         rmw_log_fwd,
    input logic         rmw_valid_p5,
    input logic [  1:0] rmw_kind_p5,
    input logic [ 15:0] rmw_keep_p5,
    input logic [  3:0] hist_valid
);

  /* verilator lint_off UNUSEDPARAM */
  `include "uod_geom.vh"
  `include "uod_ops.vh"
  `include "uod_pipe.vh"
  `include "uod_hmatrix.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam logic [1:0] KIND_ECS = 2'd3;
  localparam int TAG_W = UOD_BANK_W + UOD_ROW_W + UOD_COL_W;
  localparam int AGE_N = UOD_HIST_DEPTH;

  localparam logic [UOD_MARK_W-1:0] MARK_NONE = 2'b00;
  localparam logic [UOD_MARK_W-1:0] MARK_LO = 2'b01;
  localparam logic [UOD_MARK_W-1:0] MARK_HI = 2'b10;
  localparam logic [UOD_MARK_W-1:0] MARK_BOTH = 2'b11;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ==========================================================================
  // Slot pipeline of the checker
  // ==========================================================================

  logic [TAG_W-1:0] tag_p2;
  logic             host_wr_p2;
  assign tag_p2 = cmd_col_valid_p2 ? {cmd_col_bank_p2, cmd_col_row_p2, cmd_col_col_p2}
                                   : {ecs_col_bank, ecs_col_row, ecs_col_col};
  assign host_wr_p2 = cmd_col_valid_p2 && cmd_col_op_p2 != UOD_COP_RD;

  logic [TAG_W-1:0] tag_p3, tag_p4, tag_p5;
  logic wrm_p3, wrm_p4;
  logic wpath_p3, wpath_p4, wpath_p5;
  logic half_p3, half_p4;
  logic [UOD_MASK_W-1:0] keep_p5;
  logic [UOD_DATA_W-1:0] placed_p5;

  // Previous host command on the lane
  logic             prev_x4_wr;
  logic [TAG_W-1:0] prev_tag;
  logic             prev_half;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_p3     <= '0;
      tag_p4     <= '0;
      tag_p5     <= '0;
      wrm_p3     <= 1'b0;
      wrm_p4     <= 1'b0;
      wpath_p3   <= 1'b0;
      wpath_p4   <= 1'b0;
      wpath_p5   <= 1'b0;
      half_p3    <= 1'b0;
      half_p4    <= 1'b0;
      keep_p5    <= '0;
      placed_p5  <= '0;
      prev_x4_wr <= 1'b0;
      prev_tag   <= '0;
      prev_half  <= 1'b0;
    end else begin
      tag_p3     <= tag_p2;
      tag_p4     <= tag_p3;
      tag_p5     <= tag_p4;
      wrm_p3     <= cmd_col_valid_p2 && cmd_col_op_p2 == UOD_COP_WRM;
      wrm_p4     <= wrm_p3;
      wpath_p3   <= host_wr_p2 && (cmd_col_op_p2 == UOD_COP_WRM || cmd_org_x4);
      wpath_p4   <= wpath_p3;
      wpath_p5   <= wpath_p4;
      half_p3    <= cmd_col_half_p2;
      half_p4    <= half_p3;
      prev_x4_wr <= cmd_org_x4 && host_wr_p2;
      prev_tag   <= tag_p2;
      prev_half  <= cmd_col_half_p2;
      if (!cmd_org_x4) begin
        keep_p5   <= wrm_p4 ? host_wmask : '0;
        placed_p5 <= host_wdata;
      end else begin
        for (int b = 0; b < UOD_MASK_W; b++) begin
          keep_p5[b] <= (b >= UOD_HALF_MASK_W) != half_p4 ||
              (wrm_p4 && host_wmask[b%UOD_HALF_MASK_W]);
        end
        placed_p5 <= {UOD_NUM_HALVES{host_wdata[UOD_HALF_W-1:0]}};
      end
    end
  end

  // March ops in cycles 3 to 5
  logic                    march_rd_p3, march_rd_p4, march_rd_p5;
  logic                    march_wr_p3, march_wr_p4, march_wr_p5;
  logic [UOD_BPAT_W-1:0]   march_pat_p3, march_pat_p4, march_pat_p5;
  logic [UOD_BANK_W-1:0]   march_bank_p3, march_bank_p4, march_bank_p5;
  logic [ UOD_COL_W-1:0]   march_col_p3, march_col_p4, march_col_p5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      march_rd_p3   <= 1'b0;
      march_rd_p4   <= 1'b0;
      march_rd_p5   <= 1'b0;
      march_wr_p3   <= 1'b0;
      march_wr_p4   <= 1'b0;
      march_wr_p5   <= 1'b0;
      march_pat_p3  <= '0;
      march_pat_p4  <= '0;
      march_pat_p5  <= '0;
      march_bank_p3 <= '0;
      march_bank_p4 <= '0;
      march_bank_p5 <= '0;
      march_col_p3  <= '0;
      march_col_p4  <= '0;
      march_col_p5  <= '0;
    end else begin
      march_rd_p3   <= bist_col_req && bist_col_rd;
      march_rd_p4   <= march_rd_p3;
      march_rd_p5   <= march_rd_p4;
      march_wr_p3   <= bist_col_req && bist_col_wr;
      march_wr_p4   <= march_wr_p3;
      march_wr_p5   <= march_wr_p4;
      march_pat_p3  <= bist_col_pat;
      march_pat_p4  <= march_pat_p3;
      march_pat_p5  <= march_pat_p4;
      march_bank_p3 <= bist_col_bank;
      march_bank_p4 <= march_bank_p3;
      march_bank_p5 <= march_bank_p4;
      march_col_p3  <= bist_col_col;
      march_col_p4  <= march_col_p3;
      march_col_p5  <= march_col_p4;
    end
  end

  // Writes that left the merge stage 1 to 4 cycles ago, with their marks
  logic                  past_write[1:AGE_N];
  logic [     TAG_W-1:0] past_tag  [1:AGE_N];
  logic [UOD_MARK_W-1:0] past_mark [1:AGE_N];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int age = 1; age <= AGE_N; age++) begin
        past_write[age] <= 1'b0;
        past_tag[age]   <= '0;
        past_mark[age]  <= '0;
      end
    end else begin
      past_write[1] <= rmw_wr_valid;
      past_tag[1]   <= tag_p5;
      past_mark[1]  <= rmw_wr_mark;
      for (int age = 2; age <= AGE_N; age++) begin
        past_write[age] <= past_write[age-1];
        past_tag[age]   <= past_tag[age-1];
        past_mark[age]  <= past_mark[age-1];
      end
    end
  end

  // Unknown halves of the old codeword, the youngest earlier write first
  logic                  forwarded;
  logic [UOD_MARK_W-1:0] old_unk;
  logic [UOD_MARK_W-1:0] kept;
  logic [UOD_DATA_W-1:0] keep_bits;
  logic                  host_wr_p5;
  logic                  read_wr_p5;

  always_comb begin
    forwarded = 1'b0;
    old_unk   = dec_res_unk;
    for (int age = AGE_N; age >= 1; age--) begin
      if (past_write[age] && past_tag[age] == tag_p5) begin
        forwarded = 1'b1;
        old_unk   = past_mark[age];
      end
    end
    kept = {|keep_p5[UOD_MASK_W-1:UOD_HALF_MASK_W], |keep_p5[UOD_HALF_MASK_W-1:0]};
    for (int b = 0; b < UOD_DATA_W; b++) keep_bits[b] = keep_p5[b/8];
  end

  assign host_wr_p5 = rmw_wr_valid && rmw_wr_host;
  assign read_wr_p5 = host_wr_p5 && (cmd_org_x4 || rmw_kind_p5 == UOD_COP_WRM);

  // Mark of the write. x4 marks the unknown halves that keep a byte, and x8
  // poisons the whole codeword when any unknown byte is kept.
  logic [UOD_MARK_W-1:0] expected_mark;
  logic [UOD_DATA_W-1:0] fill_bits;
  assign expected_mark = cmd_org_x4 ? old_unk & kept : {UOD_MARK_W{|(old_unk & kept)}};
  assign fill_bits = !cmd_org_x4 ? '0
                   : rmw_wr_mark == MARK_LO ? {{UOD_HALF_W{1'b0}}, {UOD_HALF_W{1'b1}}}
                   : rmw_wr_mark == MARK_HI ? {{UOD_HALF_W{1'b1}}, {UOD_HALF_W{1'b0}}} : '0;

  // Syndrome of the old codeword, which this unit never sees. It is taken
  // from the decoder's checker by an upward name, because the decoder is
  // u_dec beside this unit in the block top and in the datapath bench. It is
  // valid with dec_res_valid.
  logic [UOD_CHK_W-1:0] old_syn;
  assign old_syn = u_dec.u_dec_sva.res_syn;

  // ==========================================================================
  // Lanes
  // ==========================================================================

  a_op_legal : assert property (cmd_col_valid_p2 |-> cmd_col_op_p2 != KIND_ECS)
  else $error("illegal column opcode");

  a_read_lane_free : assert property (rmw_ecs_col_gnt |-> !cmd_col_valid_p2)
  else $error("ECS read granted on a host read-lane slot");

  a_write_slot_free : assert property (rmw_ecs_col_gnt |-> ##3 !(rmw_wr_valid && rmw_wr_host))
  else $error("host write in the slot reserved for an ECS write-back");

  a_ecs_wb_slot : assert property (rmw_wr_valid && !rmw_wr_host |->
      $past(rmw_ecs_col_gnt, 3) && !$past(cmd_col_valid_p2, 3))
  else $error("ECS write-back without its granted read");

  // ECS may withdraw a request that was never granted, when its slot budget
  // runs out, but never change its address while it waits.
  a_ecs_req_held : assert property (ecs_col_req && !rmw_ecs_col_gnt ##1 ecs_col_req |->
      $stable(ecs_col_bank) && $stable(ecs_col_row) && $stable(ecs_col_col))
  else $error("ECS request changed before its grant");

  a_host_read : assert property (cmd_col_valid_p2 |->
      arr_rd_en == (cmd_col_op_p2 != UOD_COP_WR || cmd_org_x4))
  else $error("host command read the array against its organization and opcode");

  a_read_half : assert property (arr_rd_en |-> rmw_rd_half == (cmd_col_valid_p2 && cmd_col_half_p2))
  else $error("read-lane half is not the addressed half");

  // ==========================================================================
  // March ops
  // ==========================================================================

  // The march owns the column lanes without a grant, so a host command or an
  // ECS grant in its cycle would be a collision on both lanes.
  a_march_no_host : assert property (bist_col_req |-> !cmd_col_valid_p2)
  else $error("host column command in the cycle of a march op");

  a_march_no_ecs : assert property (bist_col_req |-> !rmw_ecs_col_gnt)
  else $error("ECS read granted in the cycle of a march op");

  a_march_write_alone : assert property (rmw_raw_valid |-> !rmw_wr_valid)
  else $error("host write or ECS write-back on the write lane with a raw march write");

  a_march_read : assert property (bist_col_req |->
      arr_rd_en == bist_col_rd &&
      (!bist_col_rd || (arr_rd_bank == bist_col_bank && arr_rd_col == bist_col_col &&
                        rmw_rd_src == UOD_SRC_BIST && !rmw_rd_half)))
  else $error("march read not on the read lane in its own cycle");

  a_march_source_only : assert property (arr_rd_en && rmw_rd_src == UOD_SRC_BIST |->
      bist_col_req && bist_col_rd)
  else $error("self-test source tag without a march read");

  a_march_write_lane : assert property (rmw_raw_valid == march_wr_p5)
  else $error("raw write not three cycles after its march op");

  a_march_write_addr : assert property (rmw_raw_valid |->
      rmw_raw_pat == march_pat_p5 && rmw_wr_bank == march_bank_p5 && rmw_wr_col == march_col_p5)
  else $error("raw write pattern %b bank %0d col %0d, expected %b %0d %0d",
              $sampled(rmw_raw_pat), $sampled(rmw_wr_bank), $sampled(rmw_wr_col),
              $sampled(march_pat_p5), $sampled(march_bank_p5), $sampled(march_col_p5));

  // ==========================================================================
  // Merge and marks
  // ==========================================================================

  a_ecs_wb_rule : assert property (rmw_wr_valid && !rmw_wr_host |->
      dec_res_corr && !dec_res_ue && !reg_ecc_bypass && rmw_wr_mark == MARK_NONE)
  else $error("ECS write-back of a codeword that was not corrected");

  a_keep_mask : assert property (host_wr_p5 |-> rmw_keep_p5 == keep_p5)
  else $error("keep mask %h, expected %h", $sampled(rmw_keep_p5), $sampled(keep_p5));

  a_new_bytes : assert property (host_wr_p5 |->
      (rmw_wr_data & ~keep_bits & ~fill_bits) == (placed_p5 & ~keep_bits & ~fill_bits))
  else $error("a byte that is not kept differs from the write data");

  a_mark_rule : assert property (host_wr_p5 |-> rmw_wr_mark == expected_mark)
  else
    $error(
        "mark %b, expected %b from unknown %b and kept halves %b",
        $sampled(rmw_wr_mark),
        $sampled(expected_mark),
        $sampled(old_unk),
        $sampled(kept)
    );

  a_fill_lo : assert property (host_wr_p5 && cmd_org_x4 && rmw_wr_mark == MARK_LO |->
      rmw_wr_data[UOD_HALF_W-1:0] == UOD_HALF_FILL)
  else $error("low half mark written without the fill");

  a_fill_hi : assert property (host_wr_p5 && cmd_org_x4 && rmw_wr_mark == MARK_HI |->
      rmw_wr_data[UOD_DATA_W-1:UOD_HALF_W] == UOD_HALF_FILL)
  else $error("high half mark written without the fill");

  a_x8_whole_mark : assert property (host_wr_p5 && !cmd_org_x4 |->
      rmw_wr_mark == MARK_NONE || rmw_wr_mark == MARK_BOTH)
  else $error("x8 write with a half mark");

  a_mark_host_only : assert property (rmw_wr_mark != MARK_NONE |-> host_wr_p5)
  else $error("mark outside a host write");

  // ==========================================================================
  // History and results
  // ==========================================================================

  a_hist_age : assert property (hist_valid == {$past(hist_valid[UOD_HIST_DEPTH-2:0]), $past(rmw_wr_valid)})
  else $error("write history entries out of age order");

  // Every result has a pending read of the same source
  a_result_pending : assert property (dec_res_valid && dec_res_src != UOD_SRC_BIST |->
      rmw_valid_p5 && (rmw_kind_p5 != UOD_COP_WR || cmd_org_x4) &&
      dec_res_src == (rmw_kind_p5 == UOD_COP_RD  ? UOD_SRC_HOST :
                      rmw_kind_p5 == KIND_ECS    ? UOD_SRC_ECS : UOD_SRC_RMW))
  else $error("decoder result without a pending read of its source");

  a_march_result_pending : assert property (dec_res_valid && dec_res_src == UOD_SRC_BIST |->
      march_rd_p5 && !rmw_valid_p5)
  else $error("self-test result without a pending march read");

  a_march_read_answered : assert property (march_rd_p5 |->
      dec_res_valid && dec_res_src == UOD_SRC_BIST)
  else $error("march read got no self-test result");

  a_read_answered : assert property (rmw_valid_p5 && (rmw_kind_p5 != UOD_COP_WR || cmd_org_x4)
      |-> dec_res_valid)
  else $error("pending read got no decoder result");

  // ==========================================================================
  // Log address
  // ==========================================================================

  a_log_address : assert property (rmw_valid_p5 |->
      {rmw_log_bank, rmw_log_row, rmw_log_col} == tag_p5)
  else $error("log address is not the address of the slot in cycle 5");

  a_wr_row : assert property (rmw_wr_valid |-> rmw_wr_row == tag_p5[UOD_COL_W+:UOD_ROW_W])
  else $error("row of the array write is not the row of its slot");

  // The flag follows this checker's own history, and only on the masked-write path
  a_log_fwd : assert property (rmw_log_fwd == (rmw_valid_p5 && wpath_p5 && forwarded))
  else
    $error(
        "forwarding flag %b, expected %b (masked-write slot %b, forwarded %b)",
        $sampled(rmw_log_fwd),
        $sampled(rmw_valid_p5 && wpath_p5 && forwarded),
        $sampled(wpath_p5),
        $sampled(forwarded)
    );

  a_log_fwd_has_read : assert property (rmw_log_fwd |-> dec_res_valid && dec_res_src == UOD_SRC_RMW)
  else $error("forwarding flag without a masked-write read result");

  // ==========================================================================
  // Cover points
  // ==========================================================================

  c_log_fwd_gap1 : cover property (rmw_log_fwd && past_write[1] && past_tag[1] == tag_p5);
  c_log_fwd_gap4 : cover property (rmw_log_fwd && past_write[4] && past_tag[4] == tag_p5 &&
                                   !(past_write[1] && past_tag[1] == tag_p5));
  c_log_fwd_flagged : cover property (rmw_log_fwd && (dec_res_corr || dec_res_ue));
  c_ecs_forwarded : cover property (rmw_valid_p5 && rmw_kind_p5 == KIND_ECS && forwarded);

  c_mark_both_to_lo :
  cover property (read_wr_p5 && old_unk == MARK_BOTH && rmw_wr_mark == MARK_LO);
  c_mark_both_to_hi :
  cover property (read_wr_p5 && old_unk == MARK_BOTH && rmw_wr_mark == MARK_HI);
  c_mark_both_to_both :
  cover property (read_wr_p5 && old_unk == MARK_BOTH && rmw_wr_mark == MARK_BOTH);
  c_mark_both_to_none :
  cover property (read_wr_p5 && old_unk == MARK_BOTH && rmw_wr_mark == MARK_NONE);
  c_mark_lo_to_lo :
  cover property (read_wr_p5 && old_unk == MARK_LO && rmw_wr_mark == MARK_LO);
  c_mark_lo_to_none :
  cover property (read_wr_p5 && old_unk == MARK_LO && rmw_wr_mark == MARK_NONE);
  c_mark_hi_to_hi :
  cover property (read_wr_p5 && old_unk == MARK_HI && rmw_wr_mark == MARK_HI);
  c_mark_hi_to_none :
  cover property (read_wr_p5 && old_unk == MARK_HI && rmw_wr_mark == MARK_NONE);
  c_mark_forwarded :
  cover property (read_wr_p5 && forwarded && old_unk != MARK_NONE);
  c_x4_fill_written :
  cover property (host_wr_p5 && cmd_org_x4 && fill_bits != '0 && (rmw_wr_data & fill_bits) ==
                  (fill_bits & {UOD_NUM_HALVES{UOD_HALF_FILL}}));
  // Bytes kept only in the half that the mark syndrome would leave known
  c_x8_poison_mark_syn :
  cover property (host_wr_p5 && !cmd_org_x4 && !forwarded && dec_res_valid && dec_res_ue &&
                  rmw_wr_mark == MARK_BOTH &&
                  ((old_syn == UOD_MARK_LO_SYN && kept == MARK_HI) ||
                   (old_syn == UOD_MARK_HI_SYN && kept == MARK_LO)));
  c_march_read : cover property (bist_col_req && bist_col_rd && !bist_col_wr);
  c_march_write : cover property (bist_col_req && bist_col_wr && !bist_col_rd);
  c_march_read_write : cover property (bist_col_req && bist_col_rd && bist_col_wr);
  c_march_checkerboard : cover property (rmw_raw_valid && rmw_raw_pat[UOD_BPAT_ALT]);

  c_x4_halves_gap1 :
  cover property (cmd_org_x4 && host_wr_p2 && prev_x4_wr && tag_p2 == prev_tag &&
                  cmd_col_half_p2 != prev_half);

endmodule

bind uod_rmw uod_rmw_sva u_rmw_sva (.*);
