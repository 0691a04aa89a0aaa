// ============================================================================
// uod_dec.v : syndrome and correction stages of the read path
// ============================================================================

module uod_dec (
    input wire clk,
    input wire rst_n,

    // Read lane
    input wire         rmw_rd_valid,
    input wire [  1:0] rmw_rd_src,
    input wire         rmw_rd_half,
    input wire [135:0] arr_rd_data,
    input wire         cmd_org_x4,
    input wire         reg_ecc_bypass,

    // Host read port
    output reg         host_rvalid,
    output reg [127:0] host_rdata,
    output reg         host_rcorr,
    output reg         host_rue,

    // Every result, to the merge stage and ECS
    output reg         dec_res_valid,
    output reg [  1:0] dec_res_src,
    output reg [127:0] dec_res_data,
    output reg         dec_res_corr,
    output reg         dec_res_ue,
    output reg [  1:0] dec_res_unk,
    output reg [  7:0] dec_res_chk,
    output reg [  7:0] dec_res_syn,
    output reg         dec_res_qmark,

    // Last host read
    output reg [7:0] dec_last_syn,
    output reg [7:0] dec_last_chk,
    output reg       dec_last_corr,
    output reg       dec_last_ue
);

  // The include files hold more constants than this unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "uod_geom.vh"
  `include "uod_ops.vh"
  `include "uod_hmatrix.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SRC_W = 2;

  localparam [UOD_MARK_W-1:0] UNK_NONE = {UOD_MARK_W{1'b0}};

  // ==========================================================================
  // Syndrome stage (cycle 3)
  // ==========================================================================

  reg                  dec_valid_p3;
  reg  [    SRC_W-1:0] dec_src_p3;
  reg                  dec_half_p3;
  wire [UOD_CHK_W-1:0] dec_syn_p3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid_p3 <= 1'b0;
      dec_src_p3   <= UOD_SRC_HOST;
      dec_half_p3  <= 1'b0;
    end else begin
      dec_valid_p3 <= rmw_rd_valid;
      dec_src_p3   <= rmw_rd_src;
      dec_half_p3  <= rmw_rd_half;
    end
  end

  genvar row;
  generate
    for (row = 0; row < UOD_CHK_W; row = row + 1) begin : g_syn
      assign dec_syn_p3[row] = arr_rd_data[UOD_DATA_W+row] ^
          (^(arr_rd_data[UOD_DATA_W-1:0] & UOD_H_ROWS[row*UOD_DATA_W+:UOD_DATA_W]));
    end
  endgenerate

  reg                 dec_valid_p4;
  reg [    SRC_W-1:0] dec_src_p4;
  reg                 dec_half_p4;
  reg [UOD_CHK_W-1:0] dec_syn_p4;
  reg [ UOD_CW_W-1:0] dec_cw_p4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid_p4 <= 1'b0;
      dec_src_p4   <= UOD_SRC_HOST;
      dec_half_p4  <= 1'b0;
      dec_syn_p4   <= {UOD_CHK_W{1'b0}};
    end else begin
      dec_valid_p4 <= dec_valid_p3;
      dec_src_p4   <= dec_src_p3;
      dec_half_p4  <= dec_half_p3;
      dec_syn_p4   <= dec_syn_p3;
    end
  end

  always @(posedge clk) begin
    if (dec_valid_p3) begin
      dec_cw_p4 <= arr_rd_data;
    end
  end

  // ==========================================================================
  // Correction stage (cycle 4)
  // ==========================================================================

  wire [  UOD_CW_W-1:0] dec_match_p4;
  wire [UOD_DATA_W-1:0] dec_data_p4;
  wire [ UOD_CHK_W-1:0] dec_chk_p4;
  wire                  dec_corr_p4;
  wire                  dec_ue_p4;
  wire [UOD_MARK_W-1:0] dec_unk_p4;
  wire                  dec_host_p4;

  genvar pos;
  generate
    for (pos = 0; pos < UOD_CW_W; pos = pos + 1) begin : g_match
      assign dec_match_p4[pos] = (dec_syn_p4 == UOD_H_COLS[pos*UOD_CHK_W+:UOD_CHK_W]);
    end
  endgenerate

  assign dec_corr_p4 = |dec_match_p4;
  assign dec_ue_p4 = (|dec_syn_p4) & ~dec_corr_p4;
  assign dec_data_p4 = dec_cw_p4[UOD_DATA_W-1:0] ^ dec_match_p4[UOD_DATA_W-1:0];
  assign dec_chk_p4 = dec_cw_p4[UOD_CW_W-1:UOD_DATA_W] ^ dec_match_p4[UOD_CW_W-1:UOD_DATA_W];
  assign dec_host_p4 = dec_valid_p4 & (dec_src_p4 == UOD_SRC_HOST);

  // Half marks, x4 only. A half mark counts only when its half holds the
  // fill, because every mark syndrome is also reached by double errors.
  wire dec_fill_lo_p4;
  wire dec_fill_hi_p4;
  wire dec_mark_lo_p4;
  wire dec_mark_hi_p4;

  assign dec_fill_lo_p4 = dec_cw_p4[UOD_HALF_W-1:0] == UOD_HALF_FILL;
  assign dec_fill_hi_p4 = dec_cw_p4[UOD_DATA_W-1:UOD_HALF_W] == UOD_HALF_FILL;
  assign dec_mark_lo_p4 = cmd_org_x4 & (dec_syn_p4 == UOD_MARK_LO_SYN) & dec_fill_lo_p4;
  assign dec_mark_hi_p4 = cmd_org_x4 & (dec_syn_p4 == UOD_MARK_HI_SYN) & dec_fill_hi_p4;

  // Unknown halves. A mark syndrome is never a column, so an uncorrectable
  // codeword leaves a half known only when it carries the other half's mark.
  assign dec_unk_p4[0] = dec_ue_p4 & ~dec_mark_hi_p4;
  assign dec_unk_p4[1] = dec_ue_p4 & ~dec_mark_lo_p4;

  // ==========================================================================
  // Host read port
  // ==========================================================================

  // Bypass acts on the port only. The result bus stays corrected because a
  // write-back of uncorrected data would make a correctable error permanent.
  wire [UOD_DATA_W-1:0] dec_port_data_p4;
  wire [UOD_HALF_W-1:0] dec_port_low_p4;
  wire [UOD_HALF_W-1:0] dec_port_high_p4;
  wire [UOD_DATA_W-1:0] dec_rdata_p4;
  wire                  dec_rue_p4;

  assign dec_port_data_p4 = reg_ecc_bypass ? dec_cw_p4[UOD_DATA_W-1:0] : dec_data_p4;
  assign dec_port_low_p4 = dec_port_data_p4[UOD_HALF_W-1:0];
  assign dec_port_high_p4 = dec_port_data_p4[UOD_DATA_W-1:UOD_HALF_W];
  assign dec_rdata_p4 = !cmd_org_x4 ? dec_port_data_p4
                      : {{UOD_HALF_W{1'b0}}, dec_half_p4 ? dec_port_high_p4 : dec_port_low_p4};
  assign dec_rue_p4 = cmd_org_x4 ? dec_unk_p4[dec_half_p4] : dec_ue_p4;

  // ==========================================================================
  // Output registers (cycle 5)
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_res_valid <= 1'b0;
      dec_res_src   <= UOD_SRC_HOST;
      dec_res_corr  <= 1'b0;
      dec_res_ue    <= 1'b0;
      dec_res_unk   <= UNK_NONE;
      dec_res_qmark <= 1'b0;
    end else begin
      dec_res_valid <= dec_valid_p4;
      dec_res_src   <= dec_src_p4;
      dec_res_corr  <= dec_valid_p4 & dec_corr_p4;
      dec_res_ue    <= dec_valid_p4 & dec_ue_p4;
      dec_res_unk   <= {UOD_MARK_W{dec_valid_p4}} & dec_unk_p4;
      dec_res_qmark <= dec_valid_p4 & (dec_mark_lo_p4 | dec_mark_hi_p4);
    end
  end

  // The corrected check bits and the syndrome go to the read check only.
  always @(posedge clk) begin
    if (dec_valid_p4) begin
      dec_res_data <= dec_data_p4;
      dec_res_chk  <= dec_chk_p4;
      dec_res_syn  <= dec_syn_p4;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_rvalid <= 1'b0;
      host_rdata  <= {UOD_DATA_W{1'b0}};
      host_rcorr  <= 1'b0;
      host_rue    <= 1'b0;
    end else begin
      host_rvalid <= dec_host_p4;
      host_rdata  <= dec_host_p4 ? dec_rdata_p4 : {UOD_DATA_W{1'b0}};
      host_rcorr  <= dec_host_p4 & dec_corr_p4;
      host_rue    <= dec_host_p4 & dec_rue_p4;
    end
  end

  // Last host read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_last_syn  <= {UOD_CHK_W{1'b0}};
      dec_last_chk  <= {UOD_CHK_W{1'b0}};
      dec_last_corr <= 1'b0;
      dec_last_ue   <= 1'b0;
    end else if (dec_host_p4) begin
      dec_last_syn  <= dec_syn_p4;
      dec_last_chk  <= dec_cw_p4[UOD_CW_W-1:UOD_DATA_W];
      dec_last_corr <= dec_corr_p4;
      dec_last_ue   <= dec_rue_p4;
    end
  end

endmodule
