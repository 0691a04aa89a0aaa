// ============================================================================
// uod_rtab_dec.v : correction of one hard-repair entry
// ============================================================================

module uod_rtab_dec (
    input  wire [23:0] rtab_dec_entry,
    output wire [17:0] rtab_dec_data,
    output wire        rtab_dec_corr,
    output wire        rtab_dec_ue
);

  // The include file holds more constants than this unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "uod_rtab.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer RECODE_W = UOD_RTAB_CHK_LSB + UOD_RTAB_SYN_W + 1;

  wire [UOD_RTAB_DATA_W-1:0] rtab_dec_stored;
  wire [ UOD_RTAB_SYN_W-1:0] rtab_dec_check;
  wire [ UOD_RTAB_SYN_W-1:0] rtab_dec_syn;
  wire                       rtab_dec_parity;
  wire                       rtab_dec_syn_zero;
  wire                       rtab_dec_syn_high;
  wire [UOD_RTAB_DATA_W-1:0] rtab_dec_flip;

  // The encoder's own parity and data bits are not used, because the parity
  // here is taken over the stored bits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       RECODE_W-1:0] rtab_dec_recode;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rtab_dec_stored = rtab_dec_entry[UOD_RTAB_DATA_W-1:0];
  assign rtab_dec_check  = rtab_dec_entry[UOD_RTAB_CHK_LSB+:UOD_RTAB_SYN_W];

  // ==========================================================================
  // Syndrome and parity
  // ==========================================================================

  uod_rtab_enc u_enc (
      .rtab_enc_data (rtab_dec_stored),
      .rtab_enc_entry(rtab_dec_recode)
  );

  assign rtab_dec_syn = rtab_dec_check ^ rtab_dec_recode[UOD_RTAB_CHK_LSB+:UOD_RTAB_SYN_W];

  // Taken over the stored bits directly, so that it runs beside the syndrome
  assign rtab_dec_parity = ^rtab_dec_entry;

  // ==========================================================================
  // Position decode and correction
  // ==========================================================================

  genvar data;
  generate
    for (data = 0; data < UOD_RTAB_DATA_W; data = data + 1) begin : g_flip
      assign rtab_dec_flip[data] = rtab_dec_parity &
          (rtab_dec_syn == UOD_RTAB_DATA_POS[data*UOD_RTAB_SYN_W+:UOD_RTAB_SYN_W]);
    end
  endgenerate

  assign rtab_dec_data = rtab_dec_stored ^ rtab_dec_flip;

  // ==========================================================================
  // Flags
  // ==========================================================================

  // Syndromes 24 to 31 name no bit of the entry.
  assign rtab_dec_syn_zero = (rtab_dec_syn == {UOD_RTAB_SYN_W{1'b0}});
  assign rtab_dec_syn_high = &rtab_dec_syn[4:3];

  assign rtab_dec_corr = rtab_dec_parity & ~rtab_dec_syn_high;
  assign rtab_dec_ue = rtab_dec_parity ? rtab_dec_syn_high : ~rtab_dec_syn_zero;

endmodule
