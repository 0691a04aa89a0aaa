// ============================================================================
// uod_rtab.vh : extended Hamming code of a hard-repair entry
// ============================================================================

// Entry fields
localparam integer UOD_RTAB_DATA_W  = 18;
localparam integer UOD_RTAB_SYN_W   = 5;
localparam integer UOD_RTAB_CHK_LSB = 18;

// Hamming position of data bit i in [5i+4:5i]
localparam [89:0] UOD_RTAB_DATA_POS = {
    5'd23, 5'd22, 5'd21, 5'd20, 5'd19, 5'd18, 5'd17, 5'd15, 5'd14,
    5'd13, 5'd12, 5'd11, 5'd10, 5'd9,  5'd7,  5'd6,  5'd5,  5'd3
};

// Data bits of check bit j in [18j+17:18j], the positions with bit j set
localparam [89:0] UOD_RTAB_CHK_MASK = {
    18'b111111100000000000,  // c4
    18'b000000011111110000,  // c3
    18'b111100011110001110,  // c2
    18'b110011011001101101,  // c1
    18'b101010110101011011   // c0
};
