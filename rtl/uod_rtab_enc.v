// ============================================================================
// uod_rtab_enc.v : check bits of one hard-repair entry
// ============================================================================

module uod_rtab_enc (
    input  wire [17:0] rtab_enc_data,
    output wire [23:0] rtab_enc_entry
);

  // The include file holds more constants than this unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "uod_rtab.vh"
  /* verilator lint_on UNUSEDPARAM */

  wire [UOD_RTAB_SYN_W-1:0] rtab_enc_hamming;
  wire                      rtab_enc_parity;

  // Hamming check bits
  genvar check;
  generate
    for (check = 0; check < UOD_RTAB_SYN_W; check = check + 1) begin : g_check
      assign rtab_enc_hamming[check] =
          ^(rtab_enc_data & UOD_RTAB_CHK_MASK[check*UOD_RTAB_DATA_W+:UOD_RTAB_DATA_W]);
    end
  endgenerate

  // Overall parity
  assign rtab_enc_parity = ^rtab_enc_data ^ (^rtab_enc_hamming);

  assign rtab_enc_entry  = {rtab_enc_parity, rtab_enc_hamming, rtab_enc_data};

endmodule
