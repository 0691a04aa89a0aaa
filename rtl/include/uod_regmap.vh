// ============================================================================
// uod_regmap.vh : register addresses and field positions
// ============================================================================

// Identification and status
localparam [7:0] UOD_REG_ID          = 8'h00;
localparam [7:0] UOD_REG_REV         = 8'h01;
localparam [7:0] UOD_REG_STATUS      = 8'h02;
localparam [7:0] UOD_REG_OPEN0       = 8'h03;
localparam [7:0] UOD_REG_VIOL        = 8'h08;
localparam [7:0] UOD_REG_VIOL_FCLASS = 8'h09;
localparam [7:0] UOD_REG_VIOL_FBANK  = 8'h0A;

localparam [7:0] UOD_ID_VALUE        = 8'hEC;
localparam [7:0] UOD_REV_VALUE       = 8'h01;

// STATUS bits
localparam integer UOD_STATUS_INIT_DONE = 0;
localparam integer UOD_STATUS_ALERT     = 1;
localparam integer UOD_STATUS_ECS_BEHIND = 2;
localparam integer UOD_STATUS_RPR_BUSY  = 3;
localparam integer UOD_STATUS_ORG_X4   = 4;

// Host timing minima, one byte each
localparam [7:0] UOD_REG_T_RCD       = 8'h10;
localparam [7:0] UOD_REG_T_RP        = 8'h11;
localparam [7:0] UOD_REG_T_RAS       = 8'h12;
localparam [7:0] UOD_REG_T_RC        = 8'h13;
localparam [7:0] UOD_REG_T_RRD_S     = 8'h14;
localparam [7:0] UOD_REG_T_RRD_L     = 8'h15;
localparam [7:0] UOD_REG_T_FAW       = 8'h16;
localparam [7:0] UOD_REG_T_CCD_S     = 8'h17;
localparam [7:0] UOD_REG_T_CCD_L     = 8'h18;
localparam [7:0] UOD_REG_T_CCD_L_WR  = 8'h19;
localparam [7:0] UOD_REG_T_CCD_M     = 8'h1A;
localparam [7:0] UOD_REG_T_WTR_S     = 8'h1B;
localparam [7:0] UOD_REG_T_WTR_L     = 8'h1C;
localparam [7:0] UOD_REG_T_RTW       = 8'h1D;
localparam [7:0] UOD_REG_T_WR        = 8'h1E;
localparam [7:0] UOD_REG_T_RTP       = 8'h1F;

// Slot lengths and refresh interval, two bytes each, low byte first
localparam [7:0] UOD_REG_T_RFCAB     = 8'h20;
localparam [7:0] UOD_REG_T_RFCSB     = 8'h22;
localparam [7:0] UOD_REG_T_RFM       = 8'h24;
localparam [7:0] UOD_REG_T_ECSM      = 8'h26;
localparam [7:0] UOD_REG_T_REFI      = 8'h28;

// Refresh readback for the bank in REF_SEL
localparam [7:0] UOD_REG_REF_INIT    = 8'h2B;
localparam [7:0] UOD_REG_REF_SEL     = 8'h2C;
localparam [7:0] UOD_REG_REF_CREDIT  = 8'h2D;
localparam [7:0] UOD_REG_REF_PTR     = 8'h2E;

// ECC test modes and last host read capture
localparam [7:0] UOD_REG_ECC_CTL     = 8'h30;
localparam [7:0] UOD_REG_ECC_CHK     = 8'h31;
localparam [7:0] UOD_REG_ECC_POS0    = 8'h32;
localparam [7:0] UOD_REG_ECC_POS1    = 8'h33;
localparam [7:0] UOD_REG_ECC_SYN     = 8'h34;
localparam [7:0] UOD_REG_ECC_LCHK    = 8'h35;
localparam [7:0] UOD_REG_ECC_LFLAGS  = 8'h36;

localparam integer UOD_ECC_CTL_BYPASS  = 0;
localparam integer UOD_ECC_CTL_CHK_OVR = 1;
localparam integer UOD_ECC_CTL_INJ_ARM = 2;
localparam integer UOD_ECC_CTL_INJ_TWO = 3;

// Self-checking trees
localparam [7:0] UOD_REG_CHK_FAULT   = 8'h38;
localparam [7:0] UOD_REG_CHK_CMD     = 8'h3A;
localparam [7:0] UOD_REG_CHK_TEST    = 8'h3B;
localparam [7:0] UOD_REG_CHK_TPOS    = 8'h3C;

localparam integer UOD_CHK_FAULT_WR    = 0;
localparam integer UOD_CHK_FAULT_RD    = 1;
localparam integer UOD_CHK_FAULT_CNT   = 8;
localparam integer UOD_CHK_CMD_CLEAR   = 0;
localparam integer UOD_CHK_TEST_WR     = 0;
localparam integer UOD_CHK_TEST_RD     = 1;

// Activation counting and mitigation
localparam [7:0] UOD_REG_MIT_CTL     = 8'h40;
localparam [7:0] UOD_REG_MIT_THR     = 8'h41;
localparam [7:0] UOD_REG_MIT_PTHR    = 8'h43;
localparam [7:0] UOD_REG_MIT_BOLIM   = 8'h45;
localparam [7:0] UOD_REG_MIT_HOLD    = 8'h46;
localparam [7:0] UOD_REG_MIT_PEND    = 8'h48;
localparam [7:0] UOD_REG_MIT_STAT    = 8'h4C;
localparam [7:0] UOD_REG_MIT_OVFCNT  = 8'h4D;
localparam [7:0] UOD_REG_ACT_PERRCNT = 8'h4F;
localparam [7:0] UOD_REG_MIT_CMD     = 8'h51;
localparam [7:0] UOD_REG_T_NRR       = 8'h54;
localparam [7:0] UOD_REG_NRR_PEND    = 8'h58;
localparam [7:0] UOD_REG_NRR_DROP    = 8'h5C;

localparam integer UOD_MIT_CTL_RADIUS2 = 0;
localparam integer UOD_MIT_STAT_OVF    = 0;
localparam integer UOD_MIT_STAT_NRR_DROP = 1;
localparam integer UOD_MIT_CMD_CLRCNT  = 0;

// ECS control
localparam [7:0] UOD_REG_ECS_CTL     = 8'h60;
localparam [7:0] UOD_REG_ECS_CMD     = 8'h61;
localparam [7:0] UOD_REG_ECS_HOURS   = 8'h62;
localparam [7:0] UOD_REG_ECS_RTHR    = 8'h63;
localparam [7:0] UOD_REG_ECS_TMODE   = 8'h64;
localparam [7:0] UOD_REG_ECS_STAT    = 8'h65;
localparam [7:0] UOD_REG_ECS_POS     = 8'h68;

localparam integer UOD_ECS_CMD_CLEAR   = 0;
localparam integer UOD_ECS_TMODE_EN    = 7;
localparam integer UOD_ECS_STAT_BEHIND = 0;
localparam integer UOD_ECS_STAT_ACTIVE = 1;

// Transparency snapshot
localparam [7:0] UOD_REG_ECS_EC      = 8'h70;
localparam [7:0] UOD_REG_ECS_UE      = 8'h73;
localparam [7:0] UOD_REG_ECS_ROW     = 8'h76;
localparam [7:0] UOD_REG_ECS_ROWCNT  = 8'h79;
localparam [7:0] UOD_REG_ECS_PASSCNT = 8'h7A;

// Repair
localparam [7:0] UOD_REG_RPR_BANK    = 8'h80;
localparam [7:0] UOD_REG_SPPR_ROW    = 8'h81;
localparam [7:0] UOD_REG_HPPR_ROW    = 8'h84;
localparam [7:0] UOD_REG_RPR_CMD     = 8'h87;
localparam [7:0] UOD_REG_RPR_STAT    = 8'h88;
localparam [7:0] UOD_REG_RPR_SOFT    = 8'h89;
localparam [7:0] UOD_REG_RPR_HARD    = 8'h8A;

localparam integer UOD_RPR_CMD_SOFT_CLR = 0;
localparam integer UOD_RPR_STAT_BUSY    = 0;
localparam integer UOD_RPR_STAT_ERR     = 1;
localparam integer UOD_RPR_STAT_LOADED  = 2;

// REF_INIT fields
localparam integer UOD_REF_INIT_SHORT   = 7;

// Errant-address log
localparam [7:0] UOD_REG_LOG_CTL     = 8'h90;
localparam [7:0] UOD_REG_LOG_CMD     = 8'h91;
localparam [7:0] UOD_REG_LOG_IDX     = 8'h92;
localparam [7:0] UOD_REG_LOG_EVENTS  = 8'h94;
localparam [7:0] UOD_REG_LOG_LOST    = 8'h96;
localparam [7:0] UOD_REG_LOG_MISSED  = 8'h98;
localparam [7:0] UOD_REG_LOG_ENTRY   = 8'hA0;

localparam integer UOD_LOG_CTL_EN      = 0;
localparam integer UOD_LOG_CMD_CLEAR   = 0;

// LOG_ENTRY fields, bit positions in the 64-bit entry
localparam integer UOD_LOG_F_VALID     = 0;
localparam integer UOD_LOG_F_CURRENT   = 1;
localparam integer UOD_LOG_F_UE        = 2;
localparam integer UOD_LOG_F_WRITTEN   = 3;
localparam integer UOD_LOG_F_RANK      = 4;
localparam integer UOD_LOG_F_COUNT     = 8;
localparam integer UOD_LOG_F_SYN       = 16;
localparam integer UOD_LOG_F_SRC       = 24;
localparam integer UOD_LOG_F_COL       = 26;
localparam integer UOD_LOG_F_ROW       = 32;
localparam integer UOD_LOG_F_BANK      = 49;
localparam integer UOD_LOG_F_TAG       = 54;

// Temperature scaling
localparam [7:0] UOD_REG_TEMP_CTL    = 8'hB0;
localparam [7:0] UOD_REG_TEMP_STAT   = 8'hB2;
localparam [7:0] UOD_REG_TEMP_SCALE0 = 8'hB8;

localparam integer UOD_TEMP_RANGES       = 8;
localparam integer UOD_TEMP_STAT_BYTES   = 5;
localparam integer UOD_TEMP_CTL_FORCE    = 7;
localparam integer UOD_TEMP_CTL_RANGE    = 0;
localparam integer UOD_TEMP_SCALE_RESET  = 15;

// TEMP_STAT fields, bit positions in the 40-bit value
localparam integer UOD_TEMP_F_ACCEPTED   = 0;
localparam integer UOD_TEMP_F_RISE       = 3;
localparam integer UOD_TEMP_F_RANGE      = 4;
localparam integer UOD_TEMP_F_TEFF       = 8;
localparam integer UOD_TEMP_F_PTHR       = 24;

// Protected hard-repair table
localparam [7:0] UOD_REG_RTAB_CTL    = 8'hC0;
localparam [7:0] UOD_REG_RTAB_CMD    = 8'hC1;
localparam [7:0] UOD_REG_RTAB_STAT   = 8'hC2;
localparam [7:0] UOD_REG_RTAB_CECNT  = 8'hC3;
localparam [7:0] UOD_REG_RTAB_FLOST  = 8'hC4;
localparam [7:0] UOD_REG_RTAB_LOST   = 8'hC8;

localparam integer UOD_RTAB_CTL_SCRUB   = 0;
localparam integer UOD_RTAB_CMD_RELOAD  = 0;
localparam integer UOD_RTAB_CMD_CLEAR   = 1;
localparam integer UOD_RTAB_STAT_CE     = 0;
localparam integer UOD_RTAB_STAT_RELOAD = 1;
localparam integer UOD_RTAB_STAT_LOST   = 2;
localparam integer UOD_RTAB_STAT_WBPEND = 3;
localparam integer UOD_RTAB_FLOST_VALID = 7;
localparam integer UOD_RTAB_LOST_BYTES  = 4;

// Self-test and self-repair
localparam [7:0] UOD_REG_BIST_CTL    = 8'hD0;
localparam [7:0] UOD_REG_BIST_CMD    = 8'hD1;
localparam [7:0] UOD_REG_BIST_STAT   = 8'hD2;
localparam [7:0] UOD_REG_BIST_IDX    = 8'hD3;
localparam [7:0] UOD_REG_BIST_ENTRY  = 8'hD4;
localparam [7:0] UOD_REG_BIST_FAIL   = 8'hD8;
localparam [7:0] UOD_REG_BIST_SKIP   = 8'hDA;
localparam [7:0] UOD_REG_BIST_RPR    = 8'hDD;
localparam [7:0] UOD_REG_BIST_UNRPR  = 8'hDE;
localparam [7:0] UOD_REG_BIST_SPFAIL = 8'hDF;

localparam integer UOD_BIST_CTL_REPAIR  = 0;
localparam integer UOD_BIST_CTL_CHECKER = 1;
localparam integer UOD_BIST_CTL_LIMIT   = 2;
localparam integer UOD_BIST_CTL_K       = 3;
localparam integer UOD_BIST_CMD_START   = 0;
localparam integer UOD_BIST_CMD_ABORT   = 1;
localparam integer UOD_BIST_CMD_CLEAR   = 2;
localparam integer UOD_BIST_STAT_RUN    = 0;
localparam integer UOD_BIST_STAT_RPR    = 1;
localparam integer UOD_BIST_STAT_DONE   = 2;
localparam integer UOD_BIST_STAT_FAIL   = 3;
localparam integer UOD_BIST_STAT_ABORT  = 4;
localparam integer UOD_BIST_STAT_REFUSE = 5;
localparam integer UOD_BIST_STAT_OVF    = 6;
localparam integer UOD_BIST_ENTRY_BYTES = 4;
localparam integer UOD_BIST_FAIL_BYTES  = 2;
localparam integer UOD_BIST_SKIP_BYTES  = 3;

// BIST_ENTRY fields, bit positions in the 32-bit value
localparam integer UOD_BIST_F_ROW       = 0;
localparam integer UOD_BIST_F_BANK      = 17;
localparam integer UOD_BIST_F_STATE     = 22;
localparam integer UOD_BIST_F_ENTRY     = 25;

// Fail-list entry states
localparam [2:0] UOD_BIST_E_EMPTY    = 3'd0;
localparam [2:0] UOD_BIST_E_FAILING  = 3'd1;
localparam [2:0] UOD_BIST_E_REPAIRED = 3'd2;
localparam [2:0] UOD_BIST_E_NOSPARE  = 3'd3;
localparam [2:0] UOD_BIST_E_LOST     = 3'd4;
localparam [2:0] UOD_BIST_E_SOFT     = 3'd5;
