// ============================================================================
// uod_rmw.v : column lane scheduling, masked-write merge and forwarding
// ============================================================================

module uod_rmw (
    input wire clk,
    input wire rst_n,

    // Accepted host column command (cycle 2)
    input wire        cmd_col_valid_p2,
    input wire [ 1:0] cmd_col_op_p2,
    input wire [ 4:0] cmd_col_bank_p2,
    input wire [16:0] cmd_col_row_p2,
    input wire [ 5:0] cmd_col_col_p2,
    input wire        cmd_col_half_p2,
    input wire        cmd_org_x4,

    // Write data port (cycle 4)
    input wire [127:0] host_wdata,
    input wire [ 15:0] host_wmask,

    // Decoded results (cycle 5)
    input wire         dec_res_valid,
    input wire [  1:0] dec_res_src,
    input wire [127:0] dec_res_data,
    input wire         dec_res_corr,
    input wire         dec_res_ue,
    input wire [  1:0] dec_res_unk,

    // ECS codeword reads
    input  wire        ecs_col_req,
    input  wire [ 4:0] ecs_col_bank,
    input  wire [16:0] ecs_col_row,
    input  wire [ 5:0] ecs_col_col,
    output wire        rmw_ecs_col_gnt,

    // Self-test march ops
    input wire       bist_col_req,
    input wire [4:0] bist_col_bank,
    input wire [5:0] bist_col_col,
    input wire       bist_col_rd,
    input wire       bist_col_wr,
    input wire [1:0] bist_col_pat,

    input wire reg_ecc_bypass,

    // Array read lane
    output wire       arr_rd_en,
    output wire [4:0] arr_rd_bank,
    output wire [5:0] arr_rd_col,
    output wire       rmw_rd_valid,
    output wire [1:0] rmw_rd_src,
    output wire       rmw_rd_half,

    // Merge stage to the encoder (cycle 5)
    output wire         rmw_wr_valid,
    output wire [  4:0] rmw_wr_bank,
    output wire [  5:0] rmw_wr_col,
    output wire [127:0] rmw_wr_data,
    output wire [  1:0] rmw_wr_mark,
    output wire         rmw_wr_host,
    output wire [ 16:0] rmw_wr_row,
    output wire         rmw_raw_valid,
    output wire [  1:0] rmw_raw_pat,

    // Errant-address log (cycle 5, with dec_res_*)
    output wire [ 4:0] rmw_log_bank,
    output wire [16:0] rmw_log_row,
    output wire [ 5:0] rmw_log_col,
    output reg         rmw_log_fwd
);

  // The include files hold more constants than this unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "uod_geom.vh"
  `include "uod_ops.vh"
  `include "uod_pipe.vh"
  `include "uod_hmatrix.vh"
  /* verilator lint_on UNUSEDPARAM */

  reg rmw_bypass_p5;

  // Slot kinds, equal to the host opcodes plus one for ECS
  localparam [1:0] KIND_RD = UOD_COP_RD;
  localparam [1:0] KIND_WR = UOD_COP_WR;
  localparam [1:0] KIND_WRM = UOD_COP_WRM;
  localparam [1:0] KIND_ECS = 2'd3;

  localparam integer KIND_W = 2;
  localparam integer BYTE_W = 8;
  localparam integer HIST_W = UOD_HIST_DEPTH;

  localparam [UOD_HALF_MASK_W-1:0] KEEP_HALF = {UOD_HALF_MASK_W{1'b1}};

  // ==========================================================================
  // Read lane (cycle 2)
  // ==========================================================================

  wire              rmw_host_rd_p2;
  wire              rmw_slot_valid_p2;
  wire [KIND_W-1:0] rmw_kind_p2;
  wire              rmw_march_p2;
  wire              rmw_raw_p2;

  // A march op never shares a cycle with a host command, which the bound
  // checker asserts. ECS yields to it, because a scrub job that started
  // before the test period can still be asking for codewords.
  assign rmw_march_p2 = bist_col_req & ~cmd_col_valid_p2;
  assign rmw_raw_p2 = rmw_march_p2 & bist_col_wr;

  assign rmw_ecs_col_gnt = ecs_col_req & ~cmd_col_valid_p2 & ~bist_col_req;
  assign rmw_host_rd_p2 = cmd_col_valid_p2 & ((cmd_col_op_p2 != UOD_COP_WR) | cmd_org_x4);
  assign rmw_slot_valid_p2 = cmd_col_valid_p2 | rmw_ecs_col_gnt;
  assign rmw_kind_p2 = cmd_col_valid_p2 ? cmd_col_op_p2 : KIND_ECS;

  assign arr_rd_en = rmw_host_rd_p2 | rmw_ecs_col_gnt | (rmw_march_p2 & bist_col_rd);
  assign arr_rd_bank  = cmd_col_valid_p2 ? cmd_col_bank_p2
                      : bist_col_req     ? bist_col_bank : ecs_col_bank;
  assign arr_rd_col = cmd_col_valid_p2 ? cmd_col_col_p2 : bist_col_req ? bist_col_col : ecs_col_col;
  assign rmw_rd_valid = arr_rd_en;
  assign rmw_rd_src   = cmd_col_valid_p2 ?
                        ((cmd_col_op_p2 == UOD_COP_RD) ? UOD_SRC_HOST : UOD_SRC_RMW)
                      : bist_col_req ? UOD_SRC_BIST : UOD_SRC_ECS;
  assign rmw_rd_half = cmd_col_valid_p2 & cmd_col_half_p2;

  // ==========================================================================
  // Slot pipeline (cycles 3 to 5)
  // ==========================================================================

  reg rmw_valid_p3;
  reg rmw_valid_p4;
  reg rmw_valid_p5;
  reg [KIND_W-1:0] rmw_kind_p3;
  reg [KIND_W-1:0] rmw_kind_p4;
  reg [KIND_W-1:0] rmw_kind_p5;
  reg [UOD_BANK_W-1:0] rmw_bank_p3;
  reg [UOD_BANK_W-1:0] rmw_bank_p4;
  reg [UOD_BANK_W-1:0] rmw_bank_p5;
  reg [UOD_ROW_W-1:0] rmw_row_p3;
  reg [UOD_ROW_W-1:0] rmw_row_p4;
  reg [UOD_ROW_W-1:0] rmw_row_p5;
  reg [UOD_COL_W-1:0] rmw_col_p3;
  reg [UOD_COL_W-1:0] rmw_col_p4;
  reg [UOD_COL_W-1:0] rmw_col_p5;
  reg rmw_half_p3;
  reg rmw_half_p4;
  reg rmw_raw_p3;
  reg rmw_raw_p4;
  reg rmw_raw_p5;
  reg [UOD_BPAT_W-1:0] rmw_pat_p3;
  reg [UOD_BPAT_W-1:0] rmw_pat_p4;
  reg [UOD_BPAT_W-1:0] rmw_pat_p5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rmw_valid_p3 <= 1'b0;
      rmw_valid_p4 <= 1'b0;
      rmw_valid_p5 <= 1'b0;
      rmw_kind_p3  <= KIND_RD;
      rmw_kind_p4  <= KIND_RD;
      rmw_kind_p5  <= KIND_RD;
      rmw_bank_p3  <= {UOD_BANK_W{1'b0}};
      rmw_bank_p4  <= {UOD_BANK_W{1'b0}};
      rmw_bank_p5  <= {UOD_BANK_W{1'b0}};
      rmw_row_p3   <= {UOD_ROW_W{1'b0}};
      rmw_row_p4   <= {UOD_ROW_W{1'b0}};
      rmw_row_p5   <= {UOD_ROW_W{1'b0}};
      rmw_col_p3   <= {UOD_COL_W{1'b0}};
      rmw_col_p4   <= {UOD_COL_W{1'b0}};
      rmw_col_p5   <= {UOD_COL_W{1'b0}};
      rmw_half_p3  <= 1'b0;
      rmw_half_p4  <= 1'b0;
      rmw_raw_p3   <= 1'b0;
      rmw_raw_p4   <= 1'b0;
      rmw_raw_p5   <= 1'b0;
      rmw_pat_p3   <= {UOD_BPAT_W{1'b0}};
      rmw_pat_p4   <= {UOD_BPAT_W{1'b0}};
      rmw_pat_p5   <= {UOD_BPAT_W{1'b0}};
    end else begin
      rmw_valid_p3 <= rmw_slot_valid_p2;
      rmw_valid_p4 <= rmw_valid_p3;
      rmw_valid_p5 <= rmw_valid_p4;
      rmw_kind_p3  <= rmw_kind_p2;
      rmw_kind_p4  <= rmw_kind_p3;
      rmw_kind_p5  <= rmw_kind_p4;
      rmw_bank_p3  <= arr_rd_bank;
      rmw_bank_p4  <= rmw_bank_p3;
      rmw_bank_p5  <= rmw_bank_p4;
      rmw_row_p3   <= cmd_col_valid_p2 ? cmd_col_row_p2 : ecs_col_row;
      rmw_row_p4   <= rmw_row_p3;
      rmw_row_p5   <= rmw_row_p4;
      rmw_col_p3   <= arr_rd_col;
      rmw_col_p4   <= rmw_col_p3;
      rmw_col_p5   <= rmw_col_p4;
      rmw_half_p3  <= rmw_rd_half;
      rmw_half_p4  <= rmw_half_p3;
      rmw_raw_p3   <= rmw_raw_p2;
      rmw_raw_p4   <= rmw_raw_p3;
      rmw_raw_p5   <= rmw_raw_p4;
      rmw_pat_p3   <= bist_col_pat;
      rmw_pat_p4   <= rmw_pat_p3;
      rmw_pat_p5   <= rmw_pat_p4;
    end
  end

  // ==========================================================================
  // Write data and keep mask (cycle 4)
  // ==========================================================================

  // In x4 the burst is copied into both halves and the mask keeps every byte
  // of the other half, so the merge below serves both organizations.
  wire                       rmw_host_wr_p4;
  wire                       rmw_wrm_p4;
  wire [UOD_HALF_MASK_W-1:0] rmw_half_keep_p4;
  wire [     UOD_MASK_W-1:0] rmw_keep_p4;
  wire [     UOD_MARK_W-1:0] rmw_kept_p4;
  wire [     UOD_DATA_W-1:0] rmw_wdata_p4;

  assign rmw_host_wr_p4 = rmw_valid_p4 & ((rmw_kind_p4 == KIND_WR) | (rmw_kind_p4 == KIND_WRM));
  assign rmw_wrm_p4 = rmw_kind_p4 == KIND_WRM;
  assign rmw_half_keep_p4 = rmw_wrm_p4 ? host_wmask[UOD_HALF_MASK_W-1:0] : {UOD_HALF_MASK_W{1'b0}};
  assign rmw_keep_p4 = !cmd_org_x4 ? (rmw_wrm_p4 ? host_wmask : {UOD_MASK_W{1'b0}})
                     : rmw_half_p4 ? {rmw_half_keep_p4, KEEP_HALF}
                                   : {KEEP_HALF, rmw_half_keep_p4};
  assign rmw_kept_p4[0] = |rmw_keep_p4[UOD_HALF_MASK_W-1:0];
  assign rmw_kept_p4[1] = |rmw_keep_p4[UOD_MASK_W-1:UOD_HALF_MASK_W];
  assign rmw_wdata_p4 = cmd_org_x4 ? {UOD_NUM_HALVES{host_wdata[UOD_HALF_W-1:0]}} : host_wdata;

  reg [UOD_DATA_W-1:0] rmw_wdata_p5;
  reg [UOD_MASK_W-1:0] rmw_keep_p5;
  reg [UOD_MARK_W-1:0] rmw_kept_p5;

  always @(posedge clk) begin
    if (rmw_host_wr_p4) begin
      rmw_wdata_p5 <= rmw_wdata_p4;
      rmw_keep_p5  <= rmw_keep_p4;
      rmw_kept_p5  <= rmw_kept_p4;
    end
  end

  // ==========================================================================
  // Write history
  // ==========================================================================

  // Entry 0 is the write on the array port in this cycle. A read issued in
  // cycle 2 misses the writes of cycles 2 to 5, which are exactly the four
  // entries seen at its merge stage.
  reg  [    HIST_W-1:0] hist_valid;
  reg  [UOD_BANK_W-1:0] hist_bank   [0:HIST_W-1];
  reg  [ UOD_ROW_W-1:0] hist_row    [0:HIST_W-1];
  reg  [ UOD_COL_W-1:0] hist_col    [0:HIST_W-1];
  reg  [UOD_DATA_W-1:0] hist_data   [0:HIST_W-1];
  reg  [UOD_MARK_W-1:0] hist_mark   [0:HIST_W-1];

  wire [    HIST_W-1:0] hist_hit_p5;

  genvar entry;
  generate
    for (entry = 0; entry < HIST_W; entry = entry + 1) begin : g_hit
      assign hist_hit_p5[entry] = hist_valid[entry] &
          (hist_bank[entry] == rmw_bank_p5) &
          (hist_row[entry] == rmw_row_p5) &
          (hist_col[entry] == rmw_col_p5);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_valid    <= {HIST_W{1'b0}};
      rmw_bypass_p5 <= 1'b0;
    end else begin
      hist_valid    <= {hist_valid[HIST_W-2:0], rmw_wr_valid};
      rmw_bypass_p5 <= reg_ecc_bypass;
    end
  end

  always @(posedge clk) begin : p_hist_shift
    integer i;
    hist_bank[0] <= rmw_wr_bank;
    hist_row[0]  <= rmw_row_p5;
    hist_col[0]  <= rmw_wr_col;
    hist_data[0] <= rmw_wr_data;
    hist_mark[0] <= rmw_wr_mark;
    for (i = 1; i < HIST_W; i = i + 1) begin
      hist_bank[i] <= hist_bank[i-1];
      hist_row[i]  <= hist_row[i-1];
      hist_col[i]  <= hist_col[i-1];
      hist_data[i] <= hist_data[i-1];
      hist_mark[i] <= hist_mark[i-1];
    end
  end

  // ==========================================================================
  // Merge stage (cycle 5)
  // ==========================================================================

  reg  [UOD_DATA_W-1:0] rmw_old_data_p5;
  reg  [UOD_MARK_W-1:0] rmw_old_unk_p5;
  wire                  rmw_fwd_p5;
  wire                  rmw_is_ecs_p5;
  wire                  rmw_host_wr_p5;
  wire                  rmw_ecs_wb_p5;
  wire [UOD_DATA_W-1:0] rmw_merged_p5;

  assign rmw_fwd_p5 = |hist_hit_p5;

  // Youngest match first
  always @(*) begin : p_old_select
    integer i;
    rmw_old_data_p5 = dec_res_data;
    rmw_old_unk_p5  = dec_res_unk;
    for (i = HIST_W - 1; i >= 0; i = i - 1) begin
      if (hist_hit_p5[i]) begin
        rmw_old_data_p5 = hist_data[i];
        rmw_old_unk_p5  = hist_mark[i];
      end
    end
  end

  assign rmw_is_ecs_p5  = rmw_valid_p5 & (rmw_kind_p5 == KIND_ECS);
  assign rmw_host_wr_p5 = rmw_valid_p5 & ((rmw_kind_p5 == KIND_WR) | (rmw_kind_p5 == KIND_WRM));

  genvar byte_index;
  generate
    for (byte_index = 0; byte_index < UOD_MASK_W; byte_index = byte_index + 1) begin : g_merge
      assign rmw_merged_p5[byte_index*BYTE_W+:BYTE_W] = rmw_keep_p5[byte_index]
          ? rmw_old_data_p5[byte_index*BYTE_W+:BYTE_W]
          : rmw_wdata_p5[byte_index*BYTE_W+:BYTE_W];
    end
  endgenerate

  // An ECS write-back is dropped when a host write to the codeword was issued
  // after the ECS read, because that write holds newer data. Bypass in the
  // decoder's correction cycle or in this one drops it too, as ECS then
  // drops the result.
  assign rmw_ecs_wb_p5 = rmw_is_ecs_p5 & dec_res_corr & ~dec_res_ue & ~reg_ecc_bypass
      & ~rmw_bypass_p5 & ~rmw_fwd_p5;

  // Marks. x8 poisons the whole codeword whenever an unknown byte is kept. In
  // x4 a mark of one half writes the fill over that half, which is what lets
  // the decoder tell the mark from a double error with the same syndrome.
  wire [UOD_MARK_W-1:0] rmw_unk_kept_p5;
  wire [UOD_MARK_W-1:0] rmw_mark_p5;
  wire [UOD_DATA_W-1:0] rmw_filled_p5;

  assign rmw_unk_kept_p5 = {UOD_MARK_W{rmw_host_wr_p5}} & rmw_old_unk_p5 & rmw_kept_p5;
  assign rmw_mark_p5 = cmd_org_x4 ? rmw_unk_kept_p5 : {UOD_MARK_W{|rmw_unk_kept_p5}};

  assign rmw_filled_p5[UOD_HALF_W-1:0] = (rmw_mark_p5 == UOD_MARK_LO) ? UOD_HALF_FILL
                                       : rmw_merged_p5[UOD_HALF_W-1:0];
  assign rmw_filled_p5[UOD_DATA_W-1:UOD_HALF_W] = (rmw_mark_p5 == UOD_MARK_HI) ? UOD_HALF_FILL
                                                : rmw_merged_p5[UOD_DATA_W-1:UOD_HALF_W];

  assign rmw_wr_valid = rmw_host_wr_p5 | rmw_ecs_wb_p5;
  assign rmw_wr_bank = rmw_bank_p5;
  assign rmw_wr_col = rmw_col_p5;
  assign rmw_wr_data = rmw_is_ecs_p5 ? dec_res_data : rmw_filled_p5;
  assign rmw_wr_mark = rmw_mark_p5;
  assign rmw_wr_host = rmw_host_wr_p5;
  assign rmw_wr_row = rmw_row_p5;

  // Raw march writes bypass the merge and stay out of the history and the
  // log, so they leave rmw_wr_valid low and carry only their pattern.
  assign rmw_raw_valid = rmw_raw_p5;
  assign rmw_raw_pat = rmw_pat_p5;

  // ==========================================================================
  // Log address (cycle 5)
  // ==========================================================================

  // The forwarding flag is computed a cycle early against the history as it
  // will stand in cycle 5 (the write now on the port becomes entry 0), so the
  // log sees a flop rather than the history compare.
  wire              rmw_wpath_p4;
  wire              rmw_port_hit_p4;
  wire [HIST_W-2:0] rmw_hist_hit_p4;

  assign rmw_wpath_p4 = rmw_valid_p4 &
      ((rmw_kind_p4 == KIND_WRM) | ((rmw_kind_p4 == KIND_WR) & cmd_org_x4));
  assign rmw_port_hit_p4 = rmw_wr_valid & (rmw_wr_bank == rmw_bank_p4) &
      (rmw_row_p5 == rmw_row_p4) & (rmw_wr_col == rmw_col_p4);

  generate
    for (entry = 0; entry < HIST_W - 1; entry = entry + 1) begin : g_hit_early
      assign rmw_hist_hit_p4[entry] = hist_valid[entry] &
          (hist_bank[entry] == rmw_bank_p4) &
          (hist_row[entry] == rmw_row_p4) &
          (hist_col[entry] == rmw_col_p4);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rmw_log_fwd <= 1'b0;
    end else begin
      rmw_log_fwd <= rmw_wpath_p4 & (rmw_port_hit_p4 | (|rmw_hist_hit_p4));
    end
  end

  assign rmw_log_bank = rmw_bank_p5;
  assign rmw_log_row  = rmw_row_p5;
  assign rmw_log_col  = rmw_col_p5;

  // Flags and source are checked by the bound assertions only.
  wire unused_dec = dec_res_valid ^ (^dec_res_src);

endmodule
