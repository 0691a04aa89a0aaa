// ============================================================================
// uod_reg.v : register port, decode and read path
// ============================================================================

module uod_reg (
    input wire clk,
    input wire rst_n,

    // Register port
    input  wire       reg_req,
    input  wire       reg_wr,
    input  wire [7:0] reg_addr,
    input  wire [7:0] reg_wdata,
    output reg        reg_rvalid,
    output reg  [7:0] reg_rdata,

    // Effective host minima
    output wire [7:0] reg_t_rcd,
    output wire [7:0] reg_t_rp,
    output wire [7:0] reg_t_ras,
    output wire [7:0] reg_t_rc,
    output wire [7:0] reg_t_rrd_s,
    output wire [7:0] reg_t_rrd_l,
    output wire [7:0] reg_t_faw,
    output wire [7:0] reg_t_ccd_s,
    output wire [7:0] reg_t_ccd_l,
    output wire [7:0] reg_t_ccd_l_wr,
    output wire [7:0] reg_t_ccd_m,
    output wire [7:0] reg_t_wtr_s,
    output wire [7:0] reg_t_wtr_l,
    output wire [7:0] reg_t_rtw,
    output wire [7:0] reg_t_wr,
    output wire [7:0] reg_t_rtp,

    // Effective slot lengths and refresh
    output wire [11:0] reg_t_rfcab,
    output wire [11:0] reg_t_rfcsb,
    output wire [11:0] reg_t_rfm,
    output wire [11:0] reg_t_ecsm,
    output wire [11:0] reg_t_nrr,
    output wire [15:0] reg_t_refi,
    output wire [ 4:0] reg_ref_sel,
    output wire        reg_ref_init_short,
    output wire [ 3:0] reg_ref_init_k,
    output reg  [ 6:0] reg_viol_clr,

    // ECC test modes
    output wire       reg_ecc_bypass,
    output wire       reg_chk_ovr_en,
    output wire [7:0] reg_chk_ovr_val,
    output wire       reg_inj_arm,
    output wire       reg_inj_two,
    output wire [7:0] reg_inj_pos0,
    output wire [7:0] reg_inj_pos1,

    // Self-checking trees
    output wire       reg_chk_test_wr,
    output wire       reg_chk_test_rd,
    output wire [7:0] reg_chk_tpos,

    // Mitigation
    output wire [10:0] reg_mit_thr,
    output wire [10:0] reg_mit_pthr,
    output wire        reg_mit_radius2,
    output wire [ 7:0] reg_mit_bolim,
    output wire [15:0] reg_mit_hold,
    output reg         reg_mit_ovf_clr,
    output reg         reg_mit_nrr_clr,
    output reg         reg_mit_cnt_clr,

    // ECS
    output wire [ 1:0] reg_ecs_mode,
    output wire [ 5:0] reg_ecs_hours,
    output wire [ 6:0] reg_ecs_rthr,
    output wire        reg_ecs_tmode_en,
    output wire [ 4:0] reg_ecs_tmode_k,
    output reg         reg_ecs_preset,
    output wire [27:0] reg_ecs_preset_pos,
    output reg         reg_trn_clear,

    // Repair
    output wire [ 4:0] reg_rpr_bank,
    output reg         reg_sppr_req,
    output wire [16:0] reg_sppr_row,
    output reg         reg_hppr_req,
    output wire [16:0] reg_hppr_row,
    output reg         reg_sppr_clr,
    output reg         reg_rpr_err_clr,

    // Status from the units
    input wire        cmd_org_x4,
    input wire [ 6:0] cmd_viol_flags,
    input wire        cmd_viol_first_valid,
    input wire [ 2:0] cmd_viol_first_class,
    input wire [ 4:0] cmd_viol_first_bank,
    input wire [31:0] cmd_open_banks,
    input wire        enc_inj_done,
    input wire [ 7:0] dec_last_syn,
    input wire [ 7:0] dec_last_chk,
    input wire        dec_last_corr,
    input wire        dec_last_ue,
    input wire        chk_wr_fail,
    input wire        chk_rd_fail,
    input wire        alert,
    input wire [31:0] mit_pending,
    input wire        mit_ovf_flag,
    input wire [31:0] mit_held,
    input wire        mit_nrr_drop_flag,
    input wire [ 4:0] mit_nrr_drop_bank,
    input wire [15:0] mit_ovf_cnt,
    input wire [15:0] act_perr_cnt,
    input wire [27:0] ecs_pos,
    input wire        ecs_behind,
    input wire        ecs_active,
    input wire [23:0] trn_ec,
    input wire [23:0] trn_ue,
    input wire [ 4:0] trn_row_bank,
    input wire [16:0] trn_row_row,
    input wire [ 6:0] trn_rowcnt,
    input wire [15:0] trn_passcnt,
    input wire        row_init_done,
    input wire        row_rpr_busy,
    input wire        row_rpr_err,
    input wire [ 3:0] row_soft_used,
    input wire [ 7:0] row_hard_used,
    input wire        ref_init_done,
    input wire [ 3:0] ref_sel_credit,
    input wire [13:0] ref_sel_ptr,

    // Errant-address log
    output wire        reg_log_en,
    output wire        reg_log_clr,
    output wire [ 3:0] reg_log_idx,
    input  wire [63:0] log_entry,
    input  wire [15:0] log_events,
    input  wire [15:0] log_lost,
    input  wire [15:0] log_missed,

    // Temperature scaling
    output wire        reg_temp_force,
    output wire [ 2:0] reg_temp_range,
    output wire [31:0] reg_temp_scale,
    input  wire [ 2:0] temp_range_acc,
    input  wire [ 2:0] temp_range_use,
    input  wire        temp_rise_wait,
    input  wire [10:0] temp_t_eff,
    input  wire [10:0] temp_pro_thr,

    // Protected hard-repair table
    output wire        reg_rtab_scrub_en,
    output wire        reg_rtab_reload,
    output wire        reg_rtab_clear,
    input  wire [ 7:0] row_rtab_ce_cnt,
    input  wire        row_rtab_ce_seen,
    input  wire        row_rtab_reloading,
    input  wire [31:0] row_rtab_lost,
    input  wire        row_rtab_first_valid,
    input  wire [ 4:0] row_rtab_first_bank,
    input  wire        row_rtab_wb_pend,

    // Self-test and self-repair
    output wire        reg_bist_repair,
    output wire        reg_bist_checker,
    output wire        reg_bist_limit,
    output wire [ 4:0] reg_bist_k,
    output wire        reg_bist_start,
    output wire        reg_bist_abort,
    output wire        reg_bist_clear,
    output wire [ 3:0] reg_bist_idx,
    input  wire [ 7:0] bist_stat,
    input  wire [31:0] bist_entry,
    input  wire [15:0] bist_fail_cnt,
    input  wire [23:0] bist_skip_cnt,
    input  wire [ 4:0] bist_rpr_cnt,
    input  wire [ 4:0] bist_unrpr_cnt,
    input  wire [ 7:0] bist_spfail_cnt
);

  // The include files hold more constants than this unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "uod_geom.vh"
  `include "uod_ops.vh"
  `include "uod_timing.vh"
  `include "uod_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BYTE_W = 8;
  localparam [7:0] ZERO_BYTE = 8'h00;

  // Byte offsets inside multi-byte registers
  localparam [7:0] BYTE1 = 8'd1;
  localparam [7:0] BYTE2 = 8'd2;
  localparam [7:0] BYTE3 = 8'd3;

  // ==========================================================================
  // Access decode
  // ==========================================================================

  wire reg_write;
  wire reg_read;

  assign reg_write = reg_req & reg_wr;
  assign reg_read  = reg_req & ~reg_wr;

  `include "uod_reg_access.vh"

  // ==========================================================================
  // Register groups
  // ==========================================================================

  wire [BYTE_W-1:0] reg_time_rdata;
  wire [BYTE_W-1:0] reg_ecc_rdata;
  wire [BYTE_W-1:0] reg_maint_rdata;
  wire [BYTE_W-1:0] reg_log_rdata;
  wire [BYTE_W-1:0] reg_temp_rdata;
  wire [BYTE_W-1:0] reg_rtab_rdata;
  wire [BYTE_W-1:0] reg_bist_rdata;

  uod_reg_time u_time (
      .clk               (clk),
      .rst_n             (rst_n),
      .reg_write         (reg_write),
      .reg_read          (reg_read),
      .reg_addr          (reg_addr),
      .reg_wdata         (reg_wdata),
      .reg_t_rcd         (reg_t_rcd),
      .reg_t_rp          (reg_t_rp),
      .reg_t_ras         (reg_t_ras),
      .reg_t_rc          (reg_t_rc),
      .reg_t_rrd_s       (reg_t_rrd_s),
      .reg_t_rrd_l       (reg_t_rrd_l),
      .reg_t_faw         (reg_t_faw),
      .reg_t_ccd_s       (reg_t_ccd_s),
      .reg_t_ccd_l       (reg_t_ccd_l),
      .reg_t_ccd_l_wr    (reg_t_ccd_l_wr),
      .reg_t_ccd_m       (reg_t_ccd_m),
      .reg_t_wtr_s       (reg_t_wtr_s),
      .reg_t_wtr_l       (reg_t_wtr_l),
      .reg_t_rtw         (reg_t_rtw),
      .reg_t_wr          (reg_t_wr),
      .reg_t_rtp         (reg_t_rtp),
      .reg_t_rfcab       (reg_t_rfcab),
      .reg_t_rfcsb       (reg_t_rfcsb),
      .reg_t_rfm         (reg_t_rfm),
      .reg_t_ecsm        (reg_t_ecsm),
      .reg_t_nrr         (reg_t_nrr),
      .reg_t_refi        (reg_t_refi),
      .reg_ref_sel       (reg_ref_sel),
      .reg_ref_init_short(reg_ref_init_short),
      .reg_ref_init_k    (reg_ref_init_k),
      .ref_sel_credit    (ref_sel_credit),
      .ref_sel_ptr       (ref_sel_ptr),
      .reg_time_rdata    (reg_time_rdata)
  );

  uod_reg_ecc u_ecc (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_write      (reg_write),
      .reg_read       (reg_read),
      .reg_addr       (reg_addr),
      .reg_wdata      (reg_wdata),
      .reg_ecc_bypass (reg_ecc_bypass),
      .reg_chk_ovr_en (reg_chk_ovr_en),
      .reg_chk_ovr_val(reg_chk_ovr_val),
      .reg_inj_arm    (reg_inj_arm),
      .reg_inj_two    (reg_inj_two),
      .reg_inj_pos0   (reg_inj_pos0),
      .reg_inj_pos1   (reg_inj_pos1),
      .reg_chk_test_wr(reg_chk_test_wr),
      .reg_chk_test_rd(reg_chk_test_rd),
      .reg_chk_tpos   (reg_chk_tpos),
      .enc_inj_done   (enc_inj_done),
      .dec_last_syn   (dec_last_syn),
      .dec_last_chk   (dec_last_chk),
      .dec_last_corr  (dec_last_corr),
      .dec_last_ue    (dec_last_ue),
      .chk_wr_fail    (chk_wr_fail),
      .chk_rd_fail    (chk_rd_fail),
      .reg_ecc_rdata  (reg_ecc_rdata)
  );

  uod_reg_maint u_maint (
      .clk               (clk),
      .rst_n             (rst_n),
      .reg_write         (reg_write),
      .reg_read          (reg_read),
      .reg_addr          (reg_addr),
      .reg_wdata         (reg_wdata),
      .reg_mit_thr       (reg_mit_thr),
      .reg_mit_pthr      (reg_mit_pthr),
      .reg_mit_radius2   (reg_mit_radius2),
      .reg_mit_bolim     (reg_mit_bolim),
      .reg_mit_hold      (reg_mit_hold),
      .reg_ecs_mode      (reg_ecs_mode),
      .reg_ecs_hours     (reg_ecs_hours),
      .reg_ecs_rthr      (reg_ecs_rthr),
      .reg_ecs_tmode_en  (reg_ecs_tmode_en),
      .reg_ecs_tmode_k   (reg_ecs_tmode_k),
      .reg_ecs_preset_pos(reg_ecs_preset_pos),
      .reg_rpr_bank      (reg_rpr_bank),
      .reg_sppr_row      (reg_sppr_row),
      .reg_hppr_row      (reg_hppr_row),
      .mit_pending       (mit_pending),
      .mit_ovf_flag      (mit_ovf_flag),
      .mit_held          (mit_held),
      .mit_nrr_drop_flag (mit_nrr_drop_flag),
      .mit_nrr_drop_bank (mit_nrr_drop_bank),
      .mit_ovf_cnt       (mit_ovf_cnt),
      .act_perr_cnt      (act_perr_cnt),
      .ecs_pos           (ecs_pos),
      .ecs_behind        (ecs_behind),
      .ecs_active        (ecs_active),
      .trn_ec            (trn_ec),
      .trn_ue            (trn_ue),
      .trn_row_bank      (trn_row_bank),
      .trn_row_row       (trn_row_row),
      .trn_rowcnt        (trn_rowcnt),
      .trn_passcnt       (trn_passcnt),
      .row_init_done     (row_init_done),
      .row_rpr_busy      (row_rpr_busy),
      .row_rpr_err       (row_rpr_err),
      .row_soft_used     (row_soft_used),
      .row_hard_used     (row_hard_used),
      .reg_maint_rdata   (reg_maint_rdata)
  );

  uod_reg_log u_log (
      .clk          (clk),
      .rst_n        (rst_n),
      .reg_write    (reg_write),
      .reg_read     (reg_read),
      .reg_addr     (reg_addr),
      .reg_wdata    (reg_wdata),
      .reg_log_en   (reg_log_en),
      .reg_log_clr  (reg_log_clr),
      .reg_log_idx  (reg_log_idx),
      .log_entry    (log_entry),
      .log_events   (log_events),
      .log_lost     (log_lost),
      .log_missed   (log_missed),
      .reg_log_rdata(reg_log_rdata)
  );

  uod_reg_temp u_temp (
      .clk           (clk),
      .rst_n         (rst_n),
      .reg_write     (reg_write),
      .reg_read      (reg_read),
      .reg_addr      (reg_addr),
      .reg_wdata     (reg_wdata),
      .reg_temp_force(reg_temp_force),
      .reg_temp_range(reg_temp_range),
      .reg_temp_scale(reg_temp_scale),
      .temp_range_acc(temp_range_acc),
      .temp_range_use(temp_range_use),
      .temp_rise_wait(temp_rise_wait),
      .temp_t_eff    (temp_t_eff),
      .temp_pro_thr  (temp_pro_thr),
      .reg_temp_rdata(reg_temp_rdata)
  );

  uod_reg_rtab u_rtab (
      .clk                 (clk),
      .rst_n               (rst_n),
      .reg_write           (reg_write),
      .reg_read            (reg_read),
      .reg_addr            (reg_addr),
      .reg_wdata           (reg_wdata),
      .reg_rtab_scrub_en   (reg_rtab_scrub_en),
      .reg_rtab_reload     (reg_rtab_reload),
      .reg_rtab_clear      (reg_rtab_clear),
      .row_rtab_ce_cnt     (row_rtab_ce_cnt),
      .row_rtab_ce_seen    (row_rtab_ce_seen),
      .row_rtab_reloading  (row_rtab_reloading),
      .row_rtab_lost       (row_rtab_lost),
      .row_rtab_first_valid(row_rtab_first_valid),
      .row_rtab_first_bank (row_rtab_first_bank),
      .row_rtab_wb_pend    (row_rtab_wb_pend),
      .reg_rtab_rdata      (reg_rtab_rdata)
  );

  uod_reg_bist u_bist (
      .clk             (clk),
      .rst_n           (rst_n),
      .reg_write       (reg_write),
      .reg_read        (reg_read),
      .reg_addr        (reg_addr),
      .reg_wdata       (reg_wdata),
      .reg_bist_repair (reg_bist_repair),
      .reg_bist_checker(reg_bist_checker),
      .reg_bist_limit  (reg_bist_limit),
      .reg_bist_k      (reg_bist_k),
      .reg_bist_start  (reg_bist_start),
      .reg_bist_abort  (reg_bist_abort),
      .reg_bist_clear  (reg_bist_clear),
      .reg_bist_idx    (reg_bist_idx),
      .bist_stat       (bist_stat),
      .bist_entry      (bist_entry),
      .bist_fail_cnt   (bist_fail_cnt),
      .bist_skip_cnt   (bist_skip_cnt),
      .bist_rpr_cnt    (bist_rpr_cnt),
      .bist_unrpr_cnt  (bist_unrpr_cnt),
      .bist_spfail_cnt (bist_spfail_cnt),
      .reg_bist_rdata  (reg_bist_rdata)
  );

  // ==========================================================================
  // Command pulses
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_viol_clr    <= {UOD_NUM_VIOL{1'b0}};
      reg_mit_ovf_clr <= 1'b0;
      reg_mit_nrr_clr <= 1'b0;
      reg_mit_cnt_clr <= 1'b0;
      reg_trn_clear   <= 1'b0;
      reg_ecs_preset  <= 1'b0;
      reg_sppr_req    <= 1'b0;
      reg_hppr_req    <= 1'b0;
      reg_sppr_clr    <= 1'b0;
      reg_rpr_err_clr <= 1'b0;
    end else begin
      reg_viol_clr <= write_at(UOD_REG_VIOL) ? reg_wdata[UOD_NUM_VIOL-1:0] : {UOD_NUM_VIOL{1'b0}};
      reg_mit_ovf_clr <= write_at(UOD_REG_MIT_STAT) & reg_wdata[UOD_MIT_STAT_OVF];
      reg_mit_nrr_clr <= write_at(UOD_REG_MIT_STAT) & reg_wdata[UOD_MIT_STAT_NRR_DROP];
      reg_mit_cnt_clr <= write_at(UOD_REG_MIT_CMD) & reg_wdata[UOD_MIT_CMD_CLRCNT];
      reg_trn_clear <= write_at(UOD_REG_ECS_CMD) & reg_wdata[UOD_ECS_CMD_CLEAR];
      reg_ecs_preset <= write_at(UOD_REG_ECS_POS + BYTE3);
      reg_sppr_req <= write_at(UOD_REG_SPPR_ROW + BYTE2);
      reg_hppr_req <= write_at(UOD_REG_HPPR_ROW + BYTE2);
      reg_sppr_clr <= write_at(UOD_REG_RPR_CMD) & reg_wdata[UOD_RPR_CMD_SOFT_CLR];
      reg_rpr_err_clr <= write_at(UOD_REG_RPR_STAT) & reg_wdata[UOD_RPR_STAT_ERR];
    end
  end

  // ==========================================================================
  // Identification and status
  // ==========================================================================

  reg [UOD_NUM_BANKS-BYTE_W-1:0] reg_open_latch;
  reg [              BYTE_W-1:0] reg_status_rdata;

  always @(*) begin
    reg_status_rdata = ZERO_BYTE;
    case (reg_addr)
      UOD_REG_ID:            reg_status_rdata = UOD_ID_VALUE;
      UOD_REG_REV:           reg_status_rdata = UOD_REV_VALUE;
      UOD_REG_STATUS: begin
        reg_status_rdata[UOD_STATUS_INIT_DONE]  = row_init_done & ref_init_done;
        reg_status_rdata[UOD_STATUS_ALERT]      = alert;
        reg_status_rdata[UOD_STATUS_ECS_BEHIND] = ecs_behind;
        reg_status_rdata[UOD_STATUS_RPR_BUSY]   = row_rpr_busy;
        reg_status_rdata[UOD_STATUS_ORG_X4]     = cmd_org_x4;
      end
      UOD_REG_OPEN0:         reg_status_rdata = cmd_open_banks[0+:BYTE_W];
      UOD_REG_OPEN0 + BYTE1: reg_status_rdata = reg_open_latch[0+:BYTE_W];
      UOD_REG_OPEN0 + BYTE2: reg_status_rdata = reg_open_latch[BYTE_W+:BYTE_W];
      UOD_REG_OPEN0 + BYTE3: reg_status_rdata = reg_open_latch[2*BYTE_W+:BYTE_W];
      UOD_REG_VIOL:          reg_status_rdata = {1'b0, cmd_viol_flags};
      UOD_REG_VIOL_FCLASS: begin
        reg_status_rdata = {cmd_viol_first_valid, 4'b0000, cmd_viol_first_class};
      end
      UOD_REG_VIOL_FBANK:    reg_status_rdata = {3'b000, cmd_viol_first_bank};
      default:               reg_status_rdata = ZERO_BYTE;
    endcase
  end

  // ==========================================================================
  // Read port
  // ==========================================================================

  // Every group reads 0 outside its own addresses, so an OR merges them.
  wire [BYTE_W-1:0] reg_read_data;

  assign reg_read_data = reg_status_rdata | reg_time_rdata | reg_ecc_rdata | reg_maint_rdata |
                         reg_log_rdata | reg_temp_rdata | reg_rtab_rdata | reg_bist_rdata;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_open_latch <= {(UOD_NUM_BANKS - BYTE_W) {1'b0}};
      reg_rvalid     <= 1'b0;
      reg_rdata      <= ZERO_BYTE;
    end else begin
      if (read_at(UOD_REG_OPEN0)) reg_open_latch <= cmd_open_banks[UOD_NUM_BANKS-1:BYTE_W];
      reg_rvalid <= reg_read;
      reg_rdata  <= reg_read ? reg_read_data : ZERO_BYTE;
    end
  end

endmodule
