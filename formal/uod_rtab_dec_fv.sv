// ============================================================================
// uod_rtab_dec_fv.sv : hard-repair entry code proof harnesses
// ============================================================================

// Entry of a data word built position by position from the code's
// definition, with no use of the masks of the include file
function automatic logic [23:0] rtab_reference_entry(input logic [17:0] data);
  logic [23:1] position;
  logic [ 5:0] check;
  int          next;
  position = '0;
  next     = 0;
  for (int p = 1; p < 24; p++) begin
    if ((p & (p - 1)) != 0) begin
      position[p] = data[next];
      next++;
    end
  end
  for (int j = 0; j < 5; j++) begin
    check[j] = 1'b0;
    for (int p = 1; p < 24; p++) begin
      if (((p >> j) & 1) != 0) check[j] ^= position[p];
    end
  end
  check[5] = ^data ^ (^check[4:0]);
  return {check, data};
endfunction

// ============================================================================
// Free data and a free error pattern of weight 0, 1 or 2
// ============================================================================

module uod_rtab_dec_fv (
    input logic [17:0] data,
    input logic [ 1:0] weight,
    input logic [ 4:0] first,
    input logic [ 4:0] second
);

  wire  [23:0] entry;
  logic [23:0] pattern;
  wire  [23:0] stored;
  wire  [17:0] decoded;
  wire         corrected;
  wire         uncorrectable;

  uod_rtab_enc u_enc (
      .rtab_enc_data (data),
      .rtab_enc_entry(entry)
  );

  always @(*) begin
    pattern = '0;
    if (weight != 2'd0) pattern = pattern ^ (24'd1 << first);
    if (weight == 2'd2) pattern = pattern ^ (24'd1 << second);
  end

  assign stored = entry ^ pattern;

  uod_rtab_dec u_dec (
      .rtab_dec_entry(stored),
      .rtab_dec_data (decoded),
      .rtab_dec_corr (corrected),
      .rtab_dec_ue   (uncorrectable)
  );

  // ==========================================================================
  // Inputs
  // ==========================================================================

  always @(*) begin
    assume (weight <= 2'd2);
    assume (first < 5'd24);
    assume (second < 5'd24);
    assume (weight != 2'd2 || first != second);
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always @(*) begin
    rtab_enc_code : assert (entry == rtab_reference_entry(data));
    rtab_clean : assert (weight != 2'd0 || (!corrected && !uncorrectable && decoded == data));
    rtab_single : assert (weight != 2'd1 || (corrected && !uncorrectable && decoded == data));
    rtab_double : assert (weight != 2'd2 || (uncorrectable && !corrected));
  end

  // A flip of each kind of bit is reached
  always @(*) begin
    cover_data_fixed : cover (weight == 2'd1 && first < 5'd18 && decoded != stored[17:0]);
    cover_check_fixed : cover (weight == 2'd1 && first >= 5'd18 && first < 5'd23 && corrected);
    cover_parity_fixed : cover (weight == 2'd1 && first == 5'd23 && corrected);
    cover_double_high : cover (weight == 2'd2 && uncorrectable && first < 5'd18 && second < 5'd18);
  end

endmodule

// ============================================================================
// Every weight-1 and weight-2 pattern on its own decoder
// ============================================================================

module uod_rtab_dec_table_fv (
    input logic [17:0] data
);

  localparam integer BITS = 24;

  wire [BITS-1:0] entry;

  uod_rtab_enc u_enc (
      .rtab_enc_data (data),
      .rtab_enc_entry(entry)
  );

  genvar first;
  genvar second;
  generate
    for (first = 0; first < BITS; first = first + 1) begin : g_first
      wire [17:0] single_data;
      wire        single_corr;
      wire        single_ue;

      uod_rtab_dec u_single (
          .rtab_dec_entry(entry ^ (24'd1 << first)),
          .rtab_dec_data (single_data),
          .rtab_dec_corr (single_corr),
          .rtab_dec_ue   (single_ue)
      );

      always @(*) begin
        rtab_table_single : assert (single_corr && !single_ue && single_data == data);
      end

      for (second = first + 1; second < BITS; second = second + 1) begin : g_second
        wire [17:0] double_data;
        wire        double_corr;
        wire        double_ue;

        uod_rtab_dec u_double (
            .rtab_dec_entry(entry ^ (24'd1 << first) ^ (24'd1 << second)),
            .rtab_dec_data (double_data),
            .rtab_dec_corr (double_corr),
            .rtab_dec_ue   (double_ue)
        );

        always @(*) begin
          rtab_table_double : assert (double_ue && !double_corr);
        end
      end
    end
  endgenerate

  // Double data is left as stored and has no property.
  always @(*) begin
    cover_table_clean : cover (data != 18'd0);
  end

endmodule
