// ============================================================================
// uod_ops.vh : command, slot and array opcodes
// ============================================================================

// Host row lane
localparam [2:0] UOD_ROP_ACT   = 3'd0;
localparam [2:0] UOD_ROP_PRE   = 3'd1;
localparam [2:0] UOD_ROP_PREA  = 3'd2;
localparam [2:0] UOD_ROP_REFAB = 3'd3;
localparam [2:0] UOD_ROP_REFSB = 3'd4;
localparam [2:0] UOD_ROP_RFM   = 3'd5;
localparam [2:0] UOD_ROP_ECSM  = 3'd6;
localparam [2:0] UOD_ROP_NRR   = 3'd7;

// Host column lane
localparam [1:0] UOD_COP_RD    = 2'd0;
localparam [1:0] UOD_COP_WR    = 2'd1;
localparam [1:0] UOD_COP_WRM   = 2'd2;

// Maintenance slots
localparam [2:0] UOD_SLOT_REFAB = 3'd0;
localparam [2:0] UOD_SLOT_REFSB = 3'd1;
localparam [2:0] UOD_SLOT_RFM   = 3'd2;
localparam [2:0] UOD_SLOT_ECSM  = 3'd3;
localparam [2:0] UOD_SLOT_NRR   = 3'd4;
localparam [2:0] UOD_SLOT_TEST  = 3'd5;

// Array row lanes A and B
localparam [2:0] UOD_AOP_ACT    = 3'd0;
localparam [2:0] UOD_AOP_PRE    = 3'd1;
localparam [2:0] UOD_AOP_PREA   = 3'd2;
localparam [2:0] UOD_AOP_REF    = 3'd3;
localparam [2:0] UOD_AOP_REFCLR = 3'd4;

// Read-lane source tags
localparam [1:0] UOD_SRC_HOST  = 2'd0;
localparam [1:0] UOD_SRC_RMW   = 2'd1;
localparam [1:0] UOD_SRC_ECS   = 2'd2;
localparam [1:0] UOD_SRC_BIST  = 2'd3;

// Violation classes, also the bit index in the VIOL register
localparam [2:0] UOD_VIOL_SPACING = 3'd0;
localparam [2:0] UOD_VIOL_STATE   = 3'd1;
localparam [2:0] UOD_VIOL_SLOT    = 3'd2;
localparam [2:0] UOD_VIOL_INIT    = 3'd3;
localparam [2:0] UOD_VIOL_BACKOFF = 3'd4;
localparam [2:0] UOD_VIOL_REFRESH = 3'd5;
localparam [2:0] UOD_VIOL_TABLE   = 3'd6;
localparam integer UOD_NUM_VIOL   = 7;

// Mitigation job kinds granted by the slot scheduler
localparam [2:0] UOD_MJOB_RFM     = 3'd0;
localparam [2:0] UOD_MJOB_PENDING = 3'd1;
localparam [2:0] UOD_MJOB_PROACT  = 3'd2;
localparam [2:0] UOD_MJOB_NRR     = 3'd3;
localparam [2:0] UOD_MJOB_HELD    = 3'd4;

// ECS modes
localparam [1:0] UOD_ECS_OFF    = 2'd0;
localparam [1:0] UOD_ECS_MANUAL = 2'd1;
localparam [1:0] UOD_ECS_AUTO   = 2'd2;

// Self-test repair results from the row unit
localparam [1:0] UOD_BRPR_DONE  = 2'd0;
localparam [1:0] UOD_BRPR_NONE  = 2'd1;
localparam [1:0] UOD_BRPR_LOST  = 2'd2;
localparam [1:0] UOD_BRPR_SOFT  = 2'd3;

// Self-test background pattern: bit 1 alternates with the bit index, bit 0
// is the value of bit 0 of the codeword
localparam integer UOD_BPAT_W     = 2;
localparam integer UOD_BPAT_ALT   = 1;
localparam integer UOD_BPAT_PHASE = 0;
