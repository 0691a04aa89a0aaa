// ============================================================================
// uod_geom.vh : die geometry and datapath widths
// ============================================================================

// Banks
localparam integer UOD_BG_W        = 3;
localparam integer UOD_BA_W        = 2;
localparam integer UOD_BANK_W      = 5;
localparam integer UOD_NUM_BG      = 8;
localparam integer UOD_NUM_BA      = 4;
localparam integer UOD_NUM_BANKS   = 32;

// Rows and columns
localparam integer UOD_ROW_W       = 17;
localparam integer UOD_NUM_ROWS    = 131072;
localparam integer UOD_PROW_W      = 18;
localparam integer UOD_PROW_SPARE  = 17;
localparam integer UOD_SPARE_W     = 4;
localparam integer UOD_NUM_SPARES  = 12;
localparam integer UOD_NUM_HARD    = 8;
localparam integer UOD_HARD_W      = 3;
localparam integer UOD_NUM_SOFT    = 4;
localparam integer UOD_SOFT_W      = 2;
localparam integer UOD_COL_W       = 6;
localparam integer UOD_NUM_COLS    = 64;

// Host column field: codeword in [5:0] for x8, in [6:1] for x4 with the
// half in [0]
localparam integer UOD_HOST_COL_W  = 7;

// Refresh groups: 8,192 groups of 16 normal rows, then one spare group
localparam integer UOD_GROUP_W     = 14;
localparam integer UOD_NUM_GROUPS  = 8193;
localparam integer UOD_SPARE_GROUP = 8192;

// Codeword
localparam integer UOD_DATA_W      = 128;
localparam integer UOD_CHK_W       = 8;
localparam integer UOD_CW_W        = 136;
localparam integer UOD_CWPOS_W     = 8;
localparam integer UOD_MASK_W      = 16;

// x4 half of a codeword and per-half poison mark (bit 0 low, bit 1 high)
localparam integer UOD_HALF_W      = 64;
localparam integer UOD_HALF_MASK_W = 8;
localparam integer UOD_NUM_HALVES  = 2;
localparam integer UOD_MARK_W      = 2;
localparam [1:0]   UOD_MARK_LO     = 2'b01;
localparam [1:0]   UOD_MARK_HI     = 2'b10;

// Per-row activation counter field: count in [10:0], even parity in [11]
localparam integer UOD_CNT_W       = 11;
localparam integer UOD_CNTF_W      = 12;
localparam integer UOD_CNT_MAX     = 2047;

// ECS position: column [5:0], bank [10:6], row [27:11]
localparam integer UOD_ECSPOS_W    = 28;
localparam integer UOD_TALLY_W     = 7;

// Fuse image: per hard entry a valid bit and a row
localparam integer UOD_FUSE_ENT_W  = 18;
localparam integer UOD_FUSE_BANK_W = 144;
localparam integer UOD_FUSE_BITS   = 4608;

// Hard table word: per entry the fuse entry in [17:0] and six check bits of
// an extended Hamming code in [23:18], eight entries per bank word
localparam integer UOD_RTAB_CHK_W  = 6;
localparam integer UOD_RTAB_ENT_W  = 24;
localparam integer UOD_RTAB_WORD_W = 192;

// Errant-address log: 16 slots, 8-bit occurrence count, 16-bit event
// counters, and a 5-bit tag of the physical row (bit 4 spare, 3:0 index)
localparam integer UOD_LOG_ENTRIES = 16;
localparam integer UOD_LOG_IDX_W   = 4;
localparam integer UOD_LOG_CNT_W   = 8;
localparam integer UOD_LOG_CTR_W   = 16;
localparam integer UOD_LOG_TAG_W   = 5;
localparam integer UOD_LOG_ENTRY_W = 64;
