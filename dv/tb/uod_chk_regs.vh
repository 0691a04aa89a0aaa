// ============================================================================
// uod_chk_regs.vh : self-check registers and fault sites of the testbench
// ============================================================================

// Registers
localparam [7:0] CHK_REG_FAULT = 8'h38;
localparam [7:0] CHK_REG_CMD   = 8'h3A;
localparam [7:0] CHK_REG_TEST  = 8'h3B;
localparam [7:0] CHK_REG_TPOS  = 8'h3C;

// Check index, the same bit in CHK_FAULT and CHK_TEST
localparam integer CHK_WRITE = 0;
localparam integer CHK_READ  = 1;

// Forced-fault sites
localparam integer FAULT_NONE      = 0;
localparam integer FAULT_ENC_CHECK = 1;
localparam integer FAULT_SYNDROME  = 2;
localparam integer FAULT_WRITE_REG = 3;
localparam integer FAULT_RESULT    = 4;
