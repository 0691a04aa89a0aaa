// ============================================================================
// uod_rtab_dec_sva.sv : hard-repair entry decoder checker
// ============================================================================

// The decoder has no clock, so its properties are deferred immediate
// assertions, checked on the settled values of each time step.
module uod_rtab_dec_sva (
    input logic [23:0] rtab_dec_entry,
    input logic [17:0] rtab_dec_data,
    input logic        rtab_dec_corr,
    input logic        rtab_dec_ue
);

  localparam int BITS = 24;
  localparam int DATA_BITS = 18;

  // Hamming position of entry bit b: data bits skip the powers of two, check
  // bit cj sits at 2^j and c5 at position 0
  function automatic int position(input int b);
    int data_seen;
    if (b >= DATA_BITS) return (b == BITS - 1) ? 0 : (1 << (b - DATA_BITS));
    data_seen = -1;
    for (int p = 3; p < BITS; p++) begin
      if ((p & (p - 1)) != 0) data_seen++;
      if (data_seen == b) return p;
    end
    return -1;
  endfunction

  // A codeword has an even weight and a zero XOR of the positions of its ones
  function automatic bit is_codeword(input logic [BITS-1:0] entry);
    int syndrome = 0;
    for (int b = 0; b < BITS; b++) if (entry[b]) syndrome ^= position(b);
    return syndrome == 0 && !(^entry);
  endfunction

  // Distance to the code, 0 or 1, or 2 for anything further
  int                   distance;
  logic [DATA_BITS-1:0] nearest;

  always_comb begin
    distance = 2;
    nearest  = rtab_dec_entry[DATA_BITS-1:0];
    if (is_codeword(rtab_dec_entry)) begin
      distance = 0;
    end else begin
      for (int b = 0; b < BITS; b++) begin
        if (distance == 2 && is_codeword(rtab_dec_entry ^ (BITS'(1) << b))) begin
          distance = 1;
          nearest  = rtab_dec_entry[DATA_BITS-1:0] ^ (DATA_BITS'(1) << b);
        end
      end
    end
  end

  // A word not yet loaded or read holds unknown bits, and its decode is not
  // checked.
  wire known = !$isunknown(rtab_dec_entry);

  always_comb begin
    a_rtab_clean :
    assert final (!known || distance != 0 || (!rtab_dec_corr && !rtab_dec_ue &&
                                    rtab_dec_data == rtab_dec_entry[DATA_BITS-1:0]))
    else $error("entry %h is a codeword but did not decode clean", rtab_dec_entry);

    a_rtab_single :
    assert final (!known || distance != 1 || (rtab_dec_corr && !rtab_dec_ue && rtab_dec_data == nearest))
    else $error("entry %h is one flip from a codeword but was not corrected", rtab_dec_entry);

    a_rtab_double :
    assert final (!known || distance != 2 || (rtab_dec_ue && !rtab_dec_corr))
    else $error("entry %h is two or more flips from the code but was not flagged", rtab_dec_entry);
  end

endmodule

bind uod_rtab_dec uod_rtab_dec_sva u_rtab_dec_sva (.*);
