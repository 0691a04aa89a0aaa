// ============================================================================
// uod_timing.vh : command minima, slot lengths and array row timing
// ============================================================================

// Array row timing on lane B, in cycles
localparam integer UOD_ARR_TRAS   = 13;
localparam integer UOD_ARR_TRP    = 7;
localparam integer UOD_ARR_TRCD   = 7;
localparam integer UOD_ARR_TREF   = 20;

// Host minima: reset value and hardware floor, in cycles
localparam [7:0] UOD_TRCD_RST     = 8'd7;    localparam [7:0] UOD_TRCD_MIN     = 8'd3;
localparam [7:0] UOD_TRP_RST      = 8'd7;    localparam [7:0] UOD_TRP_MIN      = 8'd7;
localparam [7:0] UOD_TRAS_RST     = 8'd13;   localparam [7:0] UOD_TRAS_MIN     = 8'd13;
localparam [7:0] UOD_TRC_RST      = 8'd20;   localparam [7:0] UOD_TRC_MIN      = 8'd20;
localparam [7:0] UOD_TRRDS_RST    = 8'd1;    localparam [7:0] UOD_TRRDS_MIN    = 8'd1;
localparam [7:0] UOD_TRRDL_RST    = 8'd2;    localparam [7:0] UOD_TRRDL_MIN    = 8'd1;
localparam [7:0] UOD_TFAW_RST     = 8'd4;    localparam [7:0] UOD_TFAW_MIN     = 8'd1;
localparam [7:0] UOD_TCCDS_RST    = 8'd1;    localparam [7:0] UOD_TCCDS_MIN    = 8'd1;
localparam [7:0] UOD_TCCDL_RST    = 8'd2;    localparam [7:0] UOD_TCCDL_MIN    = 8'd1;
localparam [7:0] UOD_TCCDLWR_RST  = 8'd4;    localparam [7:0] UOD_TCCDLWR_MIN  = 8'd1;
localparam [7:0] UOD_TCCDM_RST    = 8'd4;    localparam [7:0] UOD_TCCDM_MIN    = 8'd1;
localparam [7:0] UOD_TWTRS_RST    = 8'd4;    localparam [7:0] UOD_TWTRS_MIN    = 8'd1;
localparam [7:0] UOD_TWTRL_RST    = 8'd9;    localparam [7:0] UOD_TWTRL_MIN    = 8'd5;
localparam [7:0] UOD_TRTW_RST     = 8'd4;    localparam [7:0] UOD_TRTW_MIN     = 8'd1;
localparam [7:0] UOD_TWR_RST      = 8'd14;   localparam [7:0] UOD_TWR_MIN      = 8'd3;
localparam [7:0] UOD_TRTP_RST     = 8'd3;    localparam [7:0] UOD_TRTP_MIN     = 8'd1;

// Slot lengths: reset value and floor, in cycles
localparam [11:0] UOD_TRFCAB_RST  = 12'd164; localparam [11:0] UOD_TRFCAB_MIN  = 12'd136;
localparam [11:0] UOD_TRFCSB_RST  = 12'd136; localparam [11:0] UOD_TRFCSB_MIN  = 12'd136;
localparam [11:0] UOD_TRFM_RST    = 12'd120; localparam [11:0] UOD_TRFM_MIN    = 12'd120;
localparam [11:0] UOD_TECSM_RST   = 12'd120; localparam [11:0] UOD_TECSM_MIN   = 12'd120;
localparam [11:0] UOD_TNRR_RST    = 12'd120; localparam [11:0] UOD_TNRR_MIN    = 12'd120;

// Refresh interval and credit
localparam [15:0] UOD_TREFI_RST   = 16'd1560; localparam [15:0] UOD_TREFI_MIN  = 16'd200;
localparam integer UOD_CREDIT_MAX = 5;
localparam integer UOD_CREDIT_MIN = -5;

// Mitigation and ECS defaults
localparam [10:0] UOD_MIT_THR_RST   = 11'd1024;
localparam [10:0] UOD_MIT_PTHR_RST  = 11'd768;
localparam [7:0]  UOD_MIT_BOLIM_RST = 8'd8;
localparam [15:0] UOD_MIT_HOLD_RST  = 16'd64;
localparam [5:0]  UOD_ECS_HOURS_RST = 6'd24;
localparam [5:0]  UOD_ECS_HOURS_MIN = 6'd12;
localparam [5:0]  UOD_ECS_HOURS_MAX = 6'd48;
localparam [6:0]  UOD_ECS_RTHR_RST  = 7'd1;

// Self-test: cycles from the start's decision to the march's first operation,
// covering the last host write and a lane A PRE with its array tRP
localparam integer UOD_BIST_DRAIN = 16;
