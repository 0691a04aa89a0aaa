// ============================================================================
// uod_enc.v : check-bit encoder and array write lane
// ============================================================================

module uod_enc (
    input wire clk,
    input wire rst_n,

    // Merge stage
    input wire         rmw_wr_valid,
    input wire [  4:0] rmw_wr_bank,
    input wire [  5:0] rmw_wr_col,
    input wire [127:0] rmw_wr_data,
    input wire [  1:0] rmw_wr_mark,
    input wire         rmw_wr_host,

    // Raw march write
    input wire       rmw_raw_valid,
    input wire [1:0] rmw_raw_pat,

    // Test modes
    input  wire       reg_chk_ovr_en,
    input  wire [7:0] reg_chk_ovr_val,
    input  wire       reg_inj_arm,
    input  wire       reg_inj_two,
    input  wire [7:0] reg_inj_pos0,
    input  wire [7:0] reg_inj_pos1,
    output wire       enc_inj_done,

    // Array write lane
    output reg         arr_wr_en,
    output reg [  4:0] arr_wr_bank,
    output reg [  5:0] arr_wr_col,
    output reg [135:0] arr_wr_data,

    // Write check
    output reg [7:0] enc_wr_exp_syn,
    output reg       enc_wr_skip
);

  // The include files hold more constants than this unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "uod_geom.vh"
  `include "uod_ops.vh"
  `include "uod_hmatrix.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [UOD_MARK_W-1:0] MARK_BOTH = UOD_MARK_LO | UOD_MARK_HI;
  localparam [UOD_CW_W-1:0] ODD_BITS = {(UOD_CW_W / 2) {2'b10}};

  // ==========================================================================
  // Check bits
  // ==========================================================================

  wire [UOD_CHK_W-1:0] enc_calc_chk_p5;
  reg  [UOD_CHK_W-1:0] enc_mark_syn_p5;
  wire [UOD_CHK_W-1:0] enc_chk_p5;
  wire                 enc_ovr_p5;

  genvar row;
  generate
    for (row = 0; row < UOD_CHK_W; row = row + 1) begin : g_chk
      assign enc_calc_chk_p5[row] = ^(rmw_wr_data & UOD_H_ROWS[row*UOD_DATA_W+:UOD_DATA_W]);
    end
  endgenerate

  // Mark syndrome
  always @(*) begin
    case (rmw_wr_mark)
      UOD_MARK_LO: enc_mark_syn_p5 = UOD_MARK_LO_SYN;
      UOD_MARK_HI: enc_mark_syn_p5 = UOD_MARK_HI_SYN;
      MARK_BOTH:   enc_mark_syn_p5 = UOD_POISON_SYN;
      default:     enc_mark_syn_p5 = {UOD_CHK_W{1'b0}};
    endcase
  end

  assign enc_ovr_p5 = rmw_wr_host & reg_chk_ovr_en;
  assign enc_chk_p5 = enc_ovr_p5 ? reg_chk_ovr_val : enc_calc_chk_p5 ^ enc_mark_syn_p5;

  // ==========================================================================
  // Error injection
  // ==========================================================================

  // The register file clears the arm bit at the end of the take cycle, so
  // the next host write in the encoder already sees it low.
  wire                enc_inj_take_p5;
  wire [UOD_CW_W-1:0] enc_flip_p5;

  assign enc_inj_take_p5 = rmw_wr_valid & rmw_wr_host & reg_inj_arm;
  assign enc_inj_done    = enc_inj_take_p5;

  genvar pos;
  generate
    for (pos = 0; pos < UOD_CW_W; pos = pos + 1) begin : g_flip
      assign enc_flip_p5[pos] = enc_inj_take_p5 &
          ((reg_inj_pos0 == pos) | (reg_inj_two & (reg_inj_pos1 == pos)));
    end
  endgenerate

  // ==========================================================================
  // Raw pattern
  // ==========================================================================

  // Even bits carry the phase and odd bits the phase XOR the alternate bit.
  // The pattern replaces the whole codeword by an AND and an OR after the
  // flip, because a raw write never takes an injection.
  wire [UOD_CW_W-1:0] enc_raw_cw_p5;
  wire                enc_wr_any_p5;

  assign enc_raw_cw_p5 = {UOD_CW_W{rmw_raw_valid}} & ({UOD_CW_W{rmw_raw_pat[UOD_BPAT_PHASE]}} ^
      ({UOD_CW_W{rmw_raw_pat[UOD_BPAT_ALT]}} & ODD_BITS));
  assign enc_wr_any_p5 = rmw_wr_valid | rmw_raw_valid;

  // ==========================================================================
  // Write lane registers
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arr_wr_en   <= 1'b0;
      arr_wr_bank <= {UOD_BANK_W{1'b0}};
      arr_wr_col  <= {UOD_COL_W{1'b0}};
    end else begin
      arr_wr_en   <= enc_wr_any_p5;
      arr_wr_bank <= rmw_wr_bank;
      arr_wr_col  <= rmw_wr_col;
    end
  end

  always @(posedge clk) begin
    if (enc_wr_any_p5) begin
      arr_wr_data <= (({enc_chk_p5, rmw_wr_data} ^ enc_flip_p5) & {UOD_CW_W{~rmw_raw_valid}}) |
          enc_raw_cw_p5;
    end
  end

  // Expected syndrome of the written codeword. A host write altered by the
  // override or an injection, and a raw write, have no syndrome to expect,
  // so they are skipped.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_wr_exp_syn <= {UOD_CHK_W{1'b0}};
      enc_wr_skip    <= 1'b0;
    end else if (enc_wr_any_p5) begin
      enc_wr_exp_syn <= enc_mark_syn_p5;
      enc_wr_skip    <= enc_ovr_p5 | enc_inj_take_p5 | rmw_raw_valid;
    end
  end

endmodule
