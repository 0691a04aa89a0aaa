// ============================================================================
// uod_pipe.vh : fixed pipeline offsets, in cycles after a command arrives
// ============================================================================

// Column path
localparam integer UOD_COL_RD_OFS  = 2;
localparam integer UOD_COL_WR_OFS  = 6;
localparam integer UOD_WL          = 4;
localparam integer UOD_RL          = 5;
localparam integer UOD_ARL         = 1;

// Row lane A, and the counter field around an ACT on either lane
localparam integer UOD_ROWA_OFS    = 4;
localparam integer UOD_CNT_RL      = 1;
localparam integer UOD_CNT_WB_OFS  = 2;

// Register port read latency
localparam integer UOD_REG_RL      = 1;

// Alert within this many cycles of the host ACT that reaches T
localparam integer UOD_ALERT_LAT   = 10;

// Write history depth for masked-write forwarding
localparam integer UOD_HIST_DEPTH  = 4;
