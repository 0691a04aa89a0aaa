// ============================================================================
// uod_rmw_fwd_fv.sv : masked-write forwarding proof harness
// ============================================================================

module uod_rmw_fwd_fv (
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
    input logic [127:0] dec_res_data,
    input logic         dec_res_corr,
    input logic         dec_res_ue,
    input logic [  1:0] dec_res_unk,
    input logic         ecs_col_req,
    input logic [  4:0] ecs_col_bank,
    input logic [ 16:0] ecs_col_row,
    input logic [  5:0] ecs_col_col,
    input logic         bist_col_req,
    input logic [  4:0] bist_col_bank,
    input logic [  5:0] bist_col_col,
    input logic         bist_col_rd,
    input logic         bist_col_wr,
    input logic [  1:0] bist_col_pat,
    input logic         reg_ecc_bypass,
    input logic [  4:0] tag_bank,
    input logic [ 16:0] tag_row,
    input logic [  5:0] tag_col
);

  `include "uod_ops.vh"
  `include "uod_hmatrix.vh"

  localparam integer GAP_W = 3;
  localparam [GAP_W-1:0] GAP_FAR = 3'd7;

  wire         rmw_ecs_col_gnt;
  wire         arr_rd_en;
  wire [  4:0] arr_rd_bank;
  wire [  5:0] arr_rd_col;
  wire         rmw_rd_valid;
  wire [  1:0] rmw_rd_src;
  wire         rmw_rd_half;
  wire         rmw_wr_valid;
  wire [  4:0] rmw_wr_bank;
  wire [  5:0] rmw_wr_col;
  wire [127:0] rmw_wr_data;
  wire [  1:0] rmw_wr_mark;
  wire         rmw_wr_host;
  wire         rmw_raw_valid;
  wire [  1:0] rmw_raw_pat;

  uod_rmw dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cmd_col_valid_p2(cmd_col_valid_p2),
      .cmd_col_op_p2   (cmd_col_op_p2),
      .cmd_col_bank_p2 (cmd_col_bank_p2),
      .cmd_col_row_p2  (cmd_col_row_p2),
      .cmd_col_col_p2  (cmd_col_col_p2),
      .cmd_col_half_p2 (cmd_col_half_p2),
      .cmd_org_x4      (cmd_org_x4),
      .host_wdata      (host_wdata),
      .host_wmask      (host_wmask),
      .dec_res_valid   (dec_res_valid),
      .dec_res_src     (dec_res_src),
      .dec_res_data    (dec_res_data),
      .dec_res_corr    (dec_res_corr),
      .dec_res_ue      (dec_res_ue),
      .dec_res_unk     (dec_res_unk),
      .ecs_col_req     (ecs_col_req),
      .ecs_col_bank    (ecs_col_bank),
      .ecs_col_row     (ecs_col_row),
      .ecs_col_col     (ecs_col_col),
      .rmw_ecs_col_gnt (rmw_ecs_col_gnt),
      .bist_col_req    (bist_col_req),
      .bist_col_bank   (bist_col_bank),
      .bist_col_col    (bist_col_col),
      .bist_col_rd     (bist_col_rd),
      .bist_col_wr     (bist_col_wr),
      .bist_col_pat    (bist_col_pat),
      .reg_ecc_bypass  (reg_ecc_bypass),
      .arr_rd_en       (arr_rd_en),
      .arr_rd_bank     (arr_rd_bank),
      .arr_rd_col      (arr_rd_col),
      .rmw_rd_valid    (rmw_rd_valid),
      .rmw_rd_src      (rmw_rd_src),
      .rmw_rd_half     (rmw_rd_half),
      .rmw_wr_valid    (rmw_wr_valid),
      .rmw_wr_bank     (rmw_wr_bank),
      .rmw_wr_col      (rmw_wr_col),
      .rmw_wr_data     (rmw_wr_data),
      .rmw_wr_mark     (rmw_wr_mark),
      .rmw_wr_host     (rmw_wr_host),
      .rmw_raw_valid   (rmw_raw_valid),
      .rmw_raw_pat     (rmw_raw_pat)
  );

  // ==========================================================================
  // Inputs
  // ==========================================================================

  // One reset at the start, then none
  reg started;
  initial started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) assume (rst_n == started);

  always @(*) assume (!cmd_col_valid_p2 || cmd_col_op_p2 != 2'd3);

  // March ops may come in any cycle without a host command
  always @(*) assume (!(bist_col_req && cmd_col_valid_p2));

  // ==========================================================================
  // Symbolic codeword
  // ==========================================================================

  // The tag and the organization are free inputs held constant over the trace
  always @(posedge clk) begin
    if (started) assume (tag_bank == $past(tag_bank) && tag_row == $past(tag_row) &&
                         tag_col == $past(tag_col) && cmd_org_x4 == $past(cmd_org_x4));
  end

  wire tag_write_p2 = cmd_col_valid_p2 && cmd_col_op_p2 != UOD_COP_RD &&
      cmd_col_bank_p2 == tag_bank && cmd_col_row_p2 == tag_row && cmd_col_col_p2 == tag_col;

  // Cycles since the previous host write to the codeword, saturating
  reg [GAP_W-1:0] since_write;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_write <= GAP_FAR;
    else if (tag_write_p2) since_write <= 3'd1;
    else if (since_write != GAP_FAR) since_write <= since_write + 3'd1;
  end

  // Writes to the codeword in cycles 3 to 5, with their gap. Every x4 write
  // and every x8 WRM merges with the old codeword.
  reg             write_p3;
  reg             write_p4;
  reg             write_p5;
  reg             wrm_p3;
  reg             wrm_p4;
  reg             merge_p3;
  reg             merge_p4;
  reg             merge_p5;
  reg             half_p3;
  reg             half_p4;
  reg             half_p5;
  reg [GAP_W-1:0] gap_p3;
  reg [GAP_W-1:0] gap_p4;
  reg [GAP_W-1:0] gap_p5;
  reg [127:0]     wdata_p5;
  reg [ 15:0]     wmask_p5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_p3 <= 1'b0;
      write_p4 <= 1'b0;
      write_p5 <= 1'b0;
      wrm_p3   <= 1'b0;
      wrm_p4   <= 1'b0;
      merge_p3 <= 1'b0;
      merge_p4 <= 1'b0;
      merge_p5 <= 1'b0;
      half_p3  <= 1'b0;
      half_p4  <= 1'b0;
      half_p5  <= 1'b0;
      gap_p3   <= GAP_FAR;
      gap_p4   <= GAP_FAR;
      gap_p5   <= GAP_FAR;
      wdata_p5 <= '0;
      wmask_p5 <= '0;
    end else begin
      write_p3 <= tag_write_p2;
      write_p4 <= write_p3;
      write_p5 <= write_p4;
      wrm_p3   <= tag_write_p2 && cmd_col_op_p2 == UOD_COP_WRM;
      wrm_p4   <= wrm_p3;
      merge_p3 <= tag_write_p2 && (cmd_col_op_p2 == UOD_COP_WRM || cmd_org_x4);
      merge_p4 <= merge_p3;
      merge_p5 <= merge_p4;
      half_p3  <= cmd_col_half_p2;
      half_p4  <= half_p3;
      half_p5  <= half_p4;
      gap_p3   <= since_write;
      gap_p4   <= gap_p3;
      gap_p5   <= gap_p4;
      if (!cmd_org_x4) begin
        wdata_p5 <= host_wdata;
        wmask_p5 <= wrm_p4 ? host_wmask : 16'h0000;
      end else begin
        wdata_p5 <= half_p4 ? {host_wdata[63:0], 64'd0} : {64'd0, host_wdata[63:0]};
        wmask_p5 <= half_p4 ? {wrm_p4 ? host_wmask[7:0] : 8'h00, 8'hff}
                            : {8'hff, wrm_p4 ? host_wmask[7:0] : 8'h00};
      end
    end
  end

  // Merged data, mark and half of the latest host write to the codeword
  reg [127:0] last_merged;
  reg [  1:0] last_mark;
  reg         last_half;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_merged <= '0;
      last_mark   <= 2'b00;
      last_half   <= 1'b0;
    end else if (write_p5) begin
      last_merged <= rmw_wr_data;
      last_mark   <= rmw_wr_mark;
      last_half   <= half_p5;
    end
  end

  // Kept bytes come from the previous write, the rest from the new data, and
  // the previous mark survives in the halves that keep a byte
  logic [127:0] expected;
  logic [  1:0] expected_mark;
  logic [  1:0] unknown_kept;
  always @(*) begin
    for (int b = 0; b < 16; b++) begin
      expected[b*8+:8] = wmask_p5[b] ? last_merged[b*8+:8] : wdata_p5[b*8+:8];
    end
    // x8 poisons the whole codeword, x4 fills a half marked alone
    unknown_kept  = last_mark & {|wmask_p5[15:8], |wmask_p5[7:0]};
    expected_mark = cmd_org_x4 ? unknown_kept : {2{|unknown_kept}};
    if (expected_mark == 2'b01) expected[63:0] = UOD_HALF_FILL;
    if (expected_mark == 2'b10) expected[127:64] = UOD_HALF_FILL;
  end

  wire checked = merge_p5 && gap_p5 >= 3'd1 && gap_p5 <= 3'd4;

  // ECS reads of the codeword, and host writes to it that left the merge
  // stage in the last four cycles
  wire ecs_tag_p2 = rmw_ecs_col_gnt && ecs_col_bank == tag_bank && ecs_col_row == tag_row &&
      ecs_col_col == tag_col;

  reg       ecs_p3;
  reg       ecs_p4;
  reg       ecs_p5;
  reg [3:0] recent_write;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecs_p3       <= 1'b0;
      ecs_p4       <= 1'b0;
      ecs_p5       <= 1'b0;
      recent_write <= 4'd0;
    end else begin
      ecs_p3       <= ecs_tag_p2;
      ecs_p4       <= ecs_p3;
      ecs_p5       <= ecs_p4;
      recent_write <= {recent_write[2:0], write_p5};
    end
  end

  wire ecs_writeback = ecs_p5 && rmw_wr_valid && !rmw_wr_host;

  // Raw march write in the previous cycle
  reg raw_prev;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) raw_prev <= 1'b0;
    else raw_prev <= rmw_raw_valid;
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      fwd_no_byte_lost : assert property (!checked || (rmw_wr_valid && rmw_wr_data == expected));
      fwd_mark_kept : assert property (!checked || rmw_wr_mark == expected_mark);
      ecs_wb_not_stale : assert property (!ecs_writeback || recent_write == 4'd0);
      raw_not_merged : assert property (!(rmw_raw_valid && rmw_wr_valid));
    end
  end

  // The proof must reach a forwarded masked write at every gap
  always @(posedge clk) begin
    if (rst_n) begin
      cover_gap_1 : cover property (checked && gap_p5 == 3'd1);
      cover_gap_4 : cover property (checked && gap_p5 == 3'd4 && wmask_p5 == 16'h5555);
      cover_x4_halves_gap_1 : cover property (checked && cmd_org_x4 && gap_p5 == 3'd1 &&
                                              half_p5 != last_half);
      cover_mark_forwarded : cover property (checked && gap_p5 == 3'd3 && rmw_wr_mark == 2'b10);
      cover_ecs_writeback : cover property (ecs_writeback);
      cover_raw_between : cover property (checked && gap_p5 == 3'd4 && raw_prev);
    end
  end

endmodule
