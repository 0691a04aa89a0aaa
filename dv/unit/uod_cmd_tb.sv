// ============================================================================
// uod_cmd_tb.sv : command front end and register file unit testbench
// ============================================================================

module uod_cmd_tb;

  `include "uod_geom.vh"
  `include "uod_ops.vh"
  `include "uod_regmap.vh"

  localparam longint WATCHDOG_CYCLES = 400000;
  localparam longint NEVER = -1000000;
  localparam int RANDOM_CYCLES = 40000;
  localparam int QUIET_CYCLES = 40;
  localparam int INIT_DELAY = 6;

  // Register kinds of the bench model
  localparam int KIND_NONE = 0;
  localparam int KIND_RO = 1;
  localparam int KIND_RW = 2;
  localparam int KIND_W1C = 3;
  localparam int KIND_WO = 4;
  localparam int KIND_RPR_STAT = 5;
  localparam int KIND_ECS_POS = 6;

  // Minima by register address offset from T_RCD
  localparam int MIN_RCD = 0;
  localparam int MIN_RP = 1;
  localparam int MIN_RAS = 2;
  localparam int MIN_RC = 3;
  localparam int MIN_RRD_S = 4;
  localparam int MIN_RRD_L = 5;
  localparam int MIN_FAW = 6;
  localparam int MIN_CCD_S = 7;
  localparam int MIN_CCD_L = 8;
  localparam int MIN_CCD_L_WR = 9;
  localparam int MIN_CCD_M = 10;
  localparam int MIN_WTR_S = 11;
  localparam int MIN_WTR_L = 12;
  localparam int MIN_RTW = 13;
  localparam int MIN_WR = 14;
  localparam int MIN_RTP = 15;

  // Reset values and floors of the minima, from the register map table
  localparam int MIN_RESET[16] = '{7, 7, 13, 20, 1, 2, 4, 1, 2, 4, 4, 4, 9, 4, 14, 3};
  localparam int MIN_FLOOR[16] = '{3, 7, 13, 20, 1, 1, 1, 1, 1, 1, 1, 1, 5, 1, 3, 1};

  // ==========================================================================
  // Clock, reset and nets
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic org_x4 = 1'b0;
  longint cycle = 0;
  int errors = 0;
  int checks = 0;

  always #5 clk = ~clk;

  logic        host_row_valid = 1'b0;
  logic [ 2:0] host_row_op = '0;
  logic [ 2:0] host_row_bg = '0;
  logic [ 1:0] host_row_ba = '0;
  logic [16:0] host_row_row = '0;
  logic        host_col_valid = 1'b0;
  logic [ 1:0] host_col_op = '0;
  logic [ 2:0] host_col_bg = '0;
  logic [ 1:0] host_col_ba = '0;
  logic [ 6:0] host_col_col = '0;

  logic        reg_req = 1'b0;
  logic        reg_wr = 1'b0;
  logic [ 7:0] reg_addr = '0;
  logic [ 7:0] reg_wdata = '0;
  logic        reg_rvalid;
  logic [ 7:0] reg_rdata;

  // Stand-ins for the other units
  logic [31:0] ref_busy;
  logic [31:0] extra_busy = '0;
  logic        ref_init_done = 1'b0;
  logic        row_init_done = 1'b0;
  logic        mit_bo_viol_valid = 1'b0;
  logic [ 4:0] mit_bo_viol_bank = '0;
  logic        ref_ref_viol_valid = 1'b0;
  logic [ 4:0] ref_ref_viol_bank = '0;
  logic        enc_inj_done = 1'b0;
  logic [ 7:0] dec_last_syn = '0;
  logic [ 7:0] dec_last_chk = '0;
  logic        dec_last_corr = 1'b0;
  logic        dec_last_ue = 1'b0;
  logic        alert = 1'b0;
  logic [31:0] mit_pending = '0;
  logic        mit_ovf_flag = 1'b0;
  logic [31:0] mit_held = '0;
  logic        mit_nrr_drop_flag = 1'b0;
  logic [ 4:0] mit_nrr_drop_bank = '0;
  logic [15:0] mit_ovf_cnt = '0;
  logic [15:0] act_perr_cnt = '0;
  logic [27:0] ecs_pos = '0;
  logic        ecs_behind = 1'b0;
  logic        ecs_active = 1'b0;
  logic [23:0] trn_ec = '0;
  logic [23:0] trn_ue = '0;
  logic [ 4:0] trn_row_bank = '0;
  logic [16:0] trn_row_row = '0;
  logic [ 6:0] trn_rowcnt = '0;
  logic [15:0] trn_passcnt = '0;
  logic        row_rpr_busy = 1'b0;
  logic        row_rpr_err = 1'b0;
  logic [ 3:0] row_soft_used = '0;
  logic [ 7:0] row_hard_used = '0;
  logic [ 3:0] ref_sel_credit = '0;
  logic [13:0] ref_sel_ptr = '0;
  logic        chk_wr_fail = 1'b0;
  logic        chk_rd_fail = 1'b0;

  // Hard-table stand-ins of the row unit
  logic [31:0] row_rtab_refuse = '0;
  logic        row_rtab_untrust_valid = 1'b0;
  logic [ 4:0] row_rtab_untrust_bank = '0;
  logic [ 7:0] row_rtab_ce_cnt = '0;
  logic        row_rtab_ce_seen = 1'b0;
  logic        row_rtab_reloading = 1'b0;
  logic [31:0] row_rtab_lost = '0;
  logic        row_rtab_first_valid = 1'b0;
  logic [ 4:0] row_rtab_first_bank = '0;
  logic        row_rtab_wb_pend = 1'b0;

  // Self-test stand-ins
  logic        bist_end = 1'b0;
  logic        row_rpr_take = 1'b0;
  logic [ 7:0] bist_stat = '0;
  logic [31:0] bist_entry_slot           [16];
  logic [31:0] bist_entry;
  logic [15:0] bist_fail_cnt = '0;
  logic [23:0] bist_skip_cnt = '0;
  logic [ 4:0] bist_rpr_cnt = '0;
  logic [ 4:0] bist_unrpr_cnt = '0;
  logic [ 7:0] bist_spfail_cnt = '0;

  // Log stand-in: the entry follows the slot select without a register, as
  // the log drives it
  logic [63:0] log_slot                  [16];
  logic [63:0] log_entry;
  logic [15:0] log_events = '0;
  logic [15:0] log_lost = '0;
  logic [15:0] log_missed = '0;

  initial foreach (log_slot[slot]) log_slot[slot] = '0;
  always_comb log_entry = log_slot[reg_log_idx];

  // The fail list follows the index select without a register, as the
  // self-test unit drives it
  initial foreach (bist_entry_slot[slot]) bist_entry_slot[slot] = '0;
  always_comb bist_entry = bist_entry_slot[reg_bist_idx];

  // Temperature unit stand-in
  logic [ 2:0] temp_range_acc = '0;
  logic [ 2:0] temp_range_use = '0;
  logic        temp_rise_wait = 1'b0;
  logic [10:0] temp_t_eff = '0;
  logic [10:0] temp_pro_thr = '0;

  // Register outputs
  logic [ 7:0] reg_t_min                 [16];
  logic [11:0] reg_t_rfcab;
  logic [11:0] reg_t_rfcsb;
  logic [11:0] reg_t_rfm;
  logic [11:0] reg_t_ecsm;
  logic [11:0] reg_t_nrr;
  logic [15:0] reg_t_refi;
  logic [ 4:0] reg_ref_sel;
  logic        reg_ref_init_short;
  logic [ 3:0] reg_ref_init_k;
  logic [ 6:0] reg_viol_clr;
  logic        reg_ecc_bypass;
  logic        reg_chk_ovr_en;
  logic [ 7:0] reg_chk_ovr_val;
  logic        reg_inj_arm;
  logic        reg_inj_two;
  logic [ 7:0] reg_inj_pos0;
  logic [ 7:0] reg_inj_pos1;
  logic        reg_chk_test_wr;
  logic        reg_chk_test_rd;
  logic [ 7:0] reg_chk_tpos;
  logic [10:0] reg_mit_thr;
  logic [10:0] reg_mit_pthr;
  logic        reg_mit_radius2;
  logic [ 7:0] reg_mit_bolim;
  logic [15:0] reg_mit_hold;
  logic        reg_mit_ovf_clr;
  logic        reg_mit_nrr_clr;
  logic        reg_mit_cnt_clr;
  logic [ 1:0] reg_ecs_mode;
  logic [ 5:0] reg_ecs_hours;
  logic [ 6:0] reg_ecs_rthr;
  logic        reg_ecs_tmode_en;
  logic [ 4:0] reg_ecs_tmode_k;
  logic        reg_ecs_preset;
  logic [27:0] reg_ecs_preset_pos;
  logic        reg_trn_clear;
  logic [ 4:0] reg_rpr_bank;
  logic        reg_sppr_req;
  logic [16:0] reg_sppr_row;
  logic        reg_hppr_req;
  logic [16:0] reg_hppr_row;
  logic        reg_sppr_clr;
  logic        reg_rpr_err_clr;
  logic        reg_log_en;
  logic        reg_log_clr;
  logic [ 3:0] reg_log_idx;
  logic        reg_temp_force;
  logic [ 2:0] reg_temp_range;
  logic [31:0] reg_temp_scale;
  logic        reg_rtab_scrub_en;
  logic        reg_rtab_reload;
  logic        reg_rtab_clear;
  logic        reg_bist_repair;
  logic        reg_bist_checker;
  logic        reg_bist_limit;
  logic [ 4:0] reg_bist_k;
  logic        reg_bist_start;
  logic        reg_bist_abort;
  logic        reg_bist_clear;
  logic [ 3:0] reg_bist_idx;

  // Command outputs
  logic        cmd_row_valid_p2;
  logic [ 2:0] cmd_row_op_p2;
  logic [ 4:0] cmd_row_bank_p2;
  logic [16:0] cmd_row_row_p2;
  logic        cmd_slot_valid_p2;
  logic [ 2:0] cmd_slot_op_p2;
  logic [ 4:0] cmd_slot_bank_p2;
  logic        cmd_nrr_valid_p2;
  logic        cmd_col_valid_p2;
  logic [ 1:0] cmd_col_op_p2;
  logic [ 4:0] cmd_col_bank_p2;
  logic [16:0] cmd_col_row_p2;
  logic [ 5:0] cmd_col_col_p2;
  logic        cmd_col_half_p2;
  logic        cmd_org_x4;
  logic [ 6:0] cmd_viol_flags;
  logic        cmd_viol_first_valid;
  logic [ 2:0] cmd_viol_first_class;
  logic [ 4:0] cmd_viol_first_bank;
  logic [31:0] cmd_open_banks;
  logic        cmd_bist_go;
  logic        cmd_bist_refused;

  // ==========================================================================
  // Units under test
  // ==========================================================================

  uod_cmd u_cmd (
      .clk                 (clk),
      .rst_n               (rst_n),
      .org_x4              (org_x4),
      .host_row_valid      (host_row_valid),
      .host_row_op         (host_row_op),
      .host_row_bg         (host_row_bg),
      .host_row_ba         (host_row_ba),
      .host_row_row        (host_row_row),
      .host_col_valid      (host_col_valid),
      .host_col_op         (host_col_op),
      .host_col_bg         (host_col_bg),
      .host_col_ba         (host_col_ba),
      .host_col_col        (host_col_col),
      .reg_t_rcd           (reg_t_min[MIN_RCD]),
      .reg_t_rp            (reg_t_min[MIN_RP]),
      .reg_t_ras           (reg_t_min[MIN_RAS]),
      .reg_t_rc            (reg_t_min[MIN_RC]),
      .reg_t_rrd_s         (reg_t_min[MIN_RRD_S]),
      .reg_t_rrd_l         (reg_t_min[MIN_RRD_L]),
      .reg_t_faw           (reg_t_min[MIN_FAW]),
      .reg_t_ccd_s         (reg_t_min[MIN_CCD_S]),
      .reg_t_ccd_l         (reg_t_min[MIN_CCD_L]),
      .reg_t_ccd_l_wr      (reg_t_min[MIN_CCD_L_WR]),
      .reg_t_ccd_m         (reg_t_min[MIN_CCD_M]),
      .reg_t_wtr_s         (reg_t_min[MIN_WTR_S]),
      .reg_t_wtr_l         (reg_t_min[MIN_WTR_L]),
      .reg_t_rtw           (reg_t_min[MIN_RTW]),
      .reg_t_wr            (reg_t_min[MIN_WR]),
      .reg_t_rtp           (reg_t_min[MIN_RTP]),
      .reg_viol_clr        (reg_viol_clr),
      .ref_busy            (ref_busy),
      .ref_init_done       (ref_init_done),
      .row_init_done       (row_init_done),
      .row_rtab_refuse       (row_rtab_refuse),
      .row_rtab_untrust_valid(row_rtab_untrust_valid),
      .row_rtab_untrust_bank (row_rtab_untrust_bank),
      .reg_bist_start        (reg_bist_start),
      .bist_end              (bist_end),
      .row_rpr_busy          (row_rpr_busy),
      .row_rpr_take          (row_rpr_take),
      .row_rtab_reloading    (row_rtab_reloading),
      .mit_bo_viol_valid   (mit_bo_viol_valid),
      .mit_bo_viol_bank    (mit_bo_viol_bank),
      .ref_ref_viol_valid  (ref_ref_viol_valid),
      .ref_ref_viol_bank   (ref_ref_viol_bank),
      .cmd_row_valid_p2    (cmd_row_valid_p2),
      .cmd_row_op_p2       (cmd_row_op_p2),
      .cmd_row_bank_p2     (cmd_row_bank_p2),
      .cmd_row_row_p2      (cmd_row_row_p2),
      .cmd_slot_valid_p2   (cmd_slot_valid_p2),
      .cmd_slot_op_p2      (cmd_slot_op_p2),
      .cmd_slot_bank_p2    (cmd_slot_bank_p2),
      .cmd_nrr_valid_p2    (cmd_nrr_valid_p2),
      .cmd_col_valid_p2    (cmd_col_valid_p2),
      .cmd_col_op_p2       (cmd_col_op_p2),
      .cmd_col_bank_p2     (cmd_col_bank_p2),
      .cmd_col_row_p2      (cmd_col_row_p2),
      .cmd_col_col_p2      (cmd_col_col_p2),
      .cmd_col_half_p2     (cmd_col_half_p2),
      .cmd_org_x4          (cmd_org_x4),
      .cmd_viol_flags      (cmd_viol_flags),
      .cmd_viol_first_valid(cmd_viol_first_valid),
      .cmd_viol_first_class(cmd_viol_first_class),
      .cmd_viol_first_bank (cmd_viol_first_bank),
      .cmd_open_banks      (cmd_open_banks),
      .cmd_bist_go         (cmd_bist_go),
      .cmd_bist_refused    (cmd_bist_refused)
  );

  uod_reg u_reg (
      .clk                 (clk),
      .rst_n               (rst_n),
      .reg_req             (reg_req),
      .reg_wr              (reg_wr),
      .reg_addr            (reg_addr),
      .reg_wdata           (reg_wdata),
      .reg_rvalid          (reg_rvalid),
      .reg_rdata           (reg_rdata),
      .reg_t_rcd           (reg_t_min[MIN_RCD]),
      .reg_t_rp            (reg_t_min[MIN_RP]),
      .reg_t_ras           (reg_t_min[MIN_RAS]),
      .reg_t_rc            (reg_t_min[MIN_RC]),
      .reg_t_rrd_s         (reg_t_min[MIN_RRD_S]),
      .reg_t_rrd_l         (reg_t_min[MIN_RRD_L]),
      .reg_t_faw           (reg_t_min[MIN_FAW]),
      .reg_t_ccd_s         (reg_t_min[MIN_CCD_S]),
      .reg_t_ccd_l         (reg_t_min[MIN_CCD_L]),
      .reg_t_ccd_l_wr      (reg_t_min[MIN_CCD_L_WR]),
      .reg_t_ccd_m         (reg_t_min[MIN_CCD_M]),
      .reg_t_wtr_s         (reg_t_min[MIN_WTR_S]),
      .reg_t_wtr_l         (reg_t_min[MIN_WTR_L]),
      .reg_t_rtw           (reg_t_min[MIN_RTW]),
      .reg_t_wr            (reg_t_min[MIN_WR]),
      .reg_t_rtp           (reg_t_min[MIN_RTP]),
      .reg_t_rfcab         (reg_t_rfcab),
      .reg_t_rfcsb         (reg_t_rfcsb),
      .reg_t_rfm           (reg_t_rfm),
      .reg_t_ecsm          (reg_t_ecsm),
      .reg_t_nrr           (reg_t_nrr),
      .reg_t_refi          (reg_t_refi),
      .reg_ref_sel         (reg_ref_sel),
      .reg_ref_init_short  (reg_ref_init_short),
      .reg_ref_init_k      (reg_ref_init_k),
      .reg_viol_clr        (reg_viol_clr),
      .reg_ecc_bypass      (reg_ecc_bypass),
      .reg_chk_ovr_en      (reg_chk_ovr_en),
      .reg_chk_ovr_val     (reg_chk_ovr_val),
      .reg_inj_arm         (reg_inj_arm),
      .reg_inj_two         (reg_inj_two),
      .reg_inj_pos0        (reg_inj_pos0),
      .reg_inj_pos1        (reg_inj_pos1),
      .reg_chk_test_wr     (reg_chk_test_wr),
      .reg_chk_test_rd     (reg_chk_test_rd),
      .reg_chk_tpos        (reg_chk_tpos),
      .reg_mit_thr         (reg_mit_thr),
      .reg_mit_pthr        (reg_mit_pthr),
      .reg_mit_radius2     (reg_mit_radius2),
      .reg_mit_bolim       (reg_mit_bolim),
      .reg_mit_hold        (reg_mit_hold),
      .reg_mit_ovf_clr     (reg_mit_ovf_clr),
      .reg_mit_nrr_clr     (reg_mit_nrr_clr),
      .reg_mit_cnt_clr     (reg_mit_cnt_clr),
      .reg_ecs_mode        (reg_ecs_mode),
      .reg_ecs_hours       (reg_ecs_hours),
      .reg_ecs_rthr        (reg_ecs_rthr),
      .reg_ecs_tmode_en    (reg_ecs_tmode_en),
      .reg_ecs_tmode_k     (reg_ecs_tmode_k),
      .reg_ecs_preset      (reg_ecs_preset),
      .reg_ecs_preset_pos  (reg_ecs_preset_pos),
      .reg_trn_clear       (reg_trn_clear),
      .reg_rpr_bank        (reg_rpr_bank),
      .reg_sppr_req        (reg_sppr_req),
      .reg_sppr_row        (reg_sppr_row),
      .reg_hppr_req        (reg_hppr_req),
      .reg_hppr_row        (reg_hppr_row),
      .reg_sppr_clr        (reg_sppr_clr),
      .reg_rpr_err_clr     (reg_rpr_err_clr),
      .cmd_org_x4          (cmd_org_x4),
      .cmd_viol_flags      (cmd_viol_flags),
      .cmd_viol_first_valid(cmd_viol_first_valid),
      .cmd_viol_first_class(cmd_viol_first_class),
      .cmd_viol_first_bank (cmd_viol_first_bank),
      .cmd_open_banks      (cmd_open_banks),
      .enc_inj_done        (enc_inj_done),
      .dec_last_syn        (dec_last_syn),
      .dec_last_chk        (dec_last_chk),
      .dec_last_corr       (dec_last_corr),
      .dec_last_ue         (dec_last_ue),
      .chk_wr_fail         (chk_wr_fail),
      .chk_rd_fail         (chk_rd_fail),
      .alert               (alert),
      .mit_pending         (mit_pending),
      .mit_ovf_flag        (mit_ovf_flag),
      .mit_held            (mit_held),
      .mit_nrr_drop_flag   (mit_nrr_drop_flag),
      .mit_nrr_drop_bank   (mit_nrr_drop_bank),
      .mit_ovf_cnt         (mit_ovf_cnt),
      .act_perr_cnt        (act_perr_cnt),
      .ecs_pos             (ecs_pos),
      .ecs_behind          (ecs_behind),
      .ecs_active          (ecs_active),
      .trn_ec              (trn_ec),
      .trn_ue              (trn_ue),
      .trn_row_bank        (trn_row_bank),
      .trn_row_row         (trn_row_row),
      .trn_rowcnt          (trn_rowcnt),
      .trn_passcnt         (trn_passcnt),
      .row_init_done       (row_init_done),
      .row_rpr_busy        (row_rpr_busy),
      .row_rpr_err         (row_rpr_err),
      .row_soft_used       (row_soft_used),
      .row_hard_used       (row_hard_used),
      .ref_init_done       (ref_init_done),
      .ref_sel_credit      (ref_sel_credit),
      .ref_sel_ptr         (ref_sel_ptr),
      .reg_log_en          (reg_log_en),
      .reg_log_clr         (reg_log_clr),
      .reg_log_idx         (reg_log_idx),
      .log_entry           (log_entry),
      .log_events          (log_events),
      .log_lost            (log_lost),
      .log_missed          (log_missed),
      .reg_temp_force      (reg_temp_force),
      .reg_temp_range      (reg_temp_range),
      .reg_temp_scale      (reg_temp_scale),
      .temp_range_acc      (temp_range_acc),
      .temp_range_use      (temp_range_use),
      .temp_rise_wait      (temp_rise_wait),
      .temp_t_eff          (temp_t_eff),
      .temp_pro_thr        (temp_pro_thr),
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
      .reg_bist_repair     (reg_bist_repair),
      .reg_bist_checker    (reg_bist_checker),
      .reg_bist_limit      (reg_bist_limit),
      .reg_bist_k          (reg_bist_k),
      .reg_bist_start      (reg_bist_start),
      .reg_bist_abort      (reg_bist_abort),
      .reg_bist_clear      (reg_bist_clear),
      .reg_bist_idx        (reg_bist_idx),
      .bist_stat           (bist_stat),
      .bist_entry          (bist_entry),
      .bist_fail_cnt       (bist_fail_cnt),
      .bist_skip_cnt       (bist_skip_cnt),
      .bist_rpr_cnt        (bist_rpr_cnt),
      .bist_unrpr_cnt      (bist_unrpr_cnt),
      .bist_spfail_cnt     (bist_spfail_cnt)
  );

  // ==========================================================================
  // Slot stand-in: busy from cycle s+3 to s+L, as the slot scheduler drives it
  // ==========================================================================

  int slot_left[32];

  function automatic logic [31:0] slot_cover(input logic [2:0] op, input logic [4:0] bank);
    logic [31:0] covered = '0;
    case (op)
      UOD_SLOT_RFM, UOD_SLOT_NRR: covered[bank] = 1'b1;
      UOD_SLOT_REFSB: for (int group = 0; group < 8; group++) covered[group*4+bank[1:0]] = 1'b1;
      default: covered = '1;
    endcase
    return covered;
  endfunction

  function automatic int slot_length(input logic [2:0] op);
    case (op)
      UOD_SLOT_REFAB: return int'(reg_t_rfcab);
      UOD_SLOT_REFSB: return int'(reg_t_rfcsb);
      UOD_SLOT_RFM:   return int'(reg_t_rfm);
      UOD_SLOT_NRR:   return int'(reg_t_nrr);
      default:        return int'(reg_t_ecsm);
    endcase
  endfunction

  always_comb begin
    for (int bank = 0; bank < 32; bank++) ref_busy[bank] = (slot_left[bank] > 0) | extra_busy[bank];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int bank = 0; bank < 32; bank++) slot_left[bank] <= 0;
    end else begin
      logic [31:0] covered;
      covered = cmd_slot_valid_p2 ? slot_cover(cmd_slot_op_p2, cmd_slot_bank_p2) : '0;
      for (int bank = 0; bank < 32; bank++) begin
        if (covered[bank]) slot_left[bank] <= slot_length(cmd_slot_op_p2) - 2;
        else if (slot_left[bank] > 0) slot_left[bank] <= slot_left[bank] - 1;
      end
    end
  end

  // ==========================================================================
  // Register model
  // ==========================================================================

  int          m_kind        [256];
  int          m_base        [256];
  int          m_bytes       [256];
  logic [ 7:0] m_mask        [256];
  logic [ 7:0] m_reset       [256];
  logic [ 7:0] m_val         [256];
  logic [ 7:0] m_stage       [256];
  logic [63:0] m_latch       [256];
  logic [27:0] m_preset_pos;

  // Pulses expected in the current cycle
  logic [ 6:0] m_viol_clr;
  logic        m_mit_ovf_clr;
  logic        m_mit_nrr_clr;
  logic        m_mit_cnt_clr;
  logic        m_trn_clear;
  logic        m_ecs_preset;
  logic        m_sppr_req;
  logic        m_hppr_req;
  logic        m_sppr_clr;
  logic        m_rpr_err_clr;
  logic        m_log_clr;
  logic        m_rtab_reload;
  logic        m_rtab_clear;
  logic        m_bist_start;
  logic        m_bist_abort;
  logic        m_bist_clear;

  // Self-checking tree faults
  bit          m_chk_wr;
  bit          m_chk_rd;
  int          m_chk_count;

  bit          m_read_due;
  logic [ 7:0] m_read_data;
  logic [ 7:0] m_read_addr;

  task automatic define_reg(input int base, input int bytes, input int kind,
                            input logic [63:0] reset, input logic [63:0] mask);
    for (int index = 0; index < bytes; index++) begin
      m_kind[base+index]  = kind;
      m_base[base+index]  = base;
      m_bytes[base+index] = bytes;
      m_mask[base+index]  = mask[8*index+:8];
      m_reset[base+index] = reset[8*index+:8];
    end
  endtask

  // Register map as the specification's table gives it
  initial begin
    for (int addr = 0; addr < 256; addr++) begin
      m_kind[addr]  = KIND_NONE;
      m_base[addr]  = addr;
      m_bytes[addr] = 1;
      m_mask[addr]  = '0;
      m_reset[addr] = '0;
    end
    define_reg('h00, 1, KIND_RO, 'hEC, 'hFF);
    define_reg('h01, 1, KIND_RO, 'h01, 'hFF);
    define_reg('h02, 1, KIND_RO, 0, 'h1F);
    define_reg('h03, 4, KIND_RO, 0, 'hFFFF_FFFF);
    define_reg('h08, 1, KIND_W1C, 0, 'h7F);
    define_reg('h09, 1, KIND_RO, 0, 'h87);
    define_reg('h0A, 1, KIND_RO, 0, 'h1F);
    for (int index = 0; index < 16; index++)
    define_reg('h10 + index, 1, KIND_RW, MIN_RESET[index], 'hFF);
    define_reg('h20, 2, KIND_RW, 164, 'h0FFF);
    define_reg('h22, 2, KIND_RW, 136, 'h0FFF);
    define_reg('h24, 2, KIND_RW, 120, 'h0FFF);
    define_reg('h26, 2, KIND_RW, 120, 'h0FFF);
    define_reg('h28, 2, KIND_RW, 1560, 'hFFFF);
    define_reg('h2B, 1, KIND_RW, 0, 'h8F);
    define_reg('h2C, 1, KIND_RW, 0, 'h1F);
    define_reg('h2D, 1, KIND_RO, 0, 'hFF);
    define_reg('h2E, 2, KIND_RO, 0, 'h3FFF);
    define_reg('h30, 1, KIND_RW, 0, 'h0F);
    define_reg('h31, 1, KIND_RW, 0, 'hFF);
    define_reg('h32, 1, KIND_RW, 0, 'hFF);
    define_reg('h33, 1, KIND_RW, 0, 'hFF);
    define_reg('h34, 1, KIND_RO, 0, 'hFF);
    define_reg('h35, 1, KIND_RO, 0, 'hFF);
    define_reg('h36, 1, KIND_RO, 0, 'h03);
    define_reg('h38, 2, KIND_RO, 0, 'hFF03);
    define_reg('h3A, 1, KIND_WO, 0, 'h01);
    define_reg('h3B, 1, KIND_RW, 0, 'h03);
    define_reg('h3C, 1, KIND_RW, 0, 'hFF);
    define_reg('h40, 1, KIND_RW, 1, 'h01);
    define_reg('h41, 2, KIND_RW, 1024, 'h07FF);
    define_reg('h43, 2, KIND_RW, 768, 'h07FF);
    define_reg('h45, 1, KIND_RW, 8, 'hFF);
    define_reg('h46, 2, KIND_RW, 64, 'hFFFF);
    define_reg('h48, 4, KIND_RO, 0, 'hFFFF_FFFF);
    define_reg('h4C, 1, KIND_W1C, 0, 'h03);
    define_reg('h4D, 2, KIND_RO, 0, 'hFFFF);
    define_reg('h4F, 2, KIND_RO, 0, 'hFFFF);
    define_reg('h51, 1, KIND_WO, 0, 'h01);
    define_reg('h54, 2, KIND_RW, 120, 'h0FFF);
    define_reg('h58, 4, KIND_RO, 0, 'hFFFF_FFFF);
    define_reg('h5C, 1, KIND_RO, 0, 'h1F);
    define_reg('h60, 1, KIND_RW, 0, 'h03);
    define_reg('h61, 1, KIND_WO, 0, 'h01);
    define_reg('h62, 1, KIND_RW, 24, 'h3F);
    define_reg('h63, 1, KIND_RW, 1, 'h7F);
    define_reg('h64, 1, KIND_RW, 0, 'h9F);
    define_reg('h65, 1, KIND_RO, 0, 'h03);
    define_reg('h68, 4, KIND_ECS_POS, 0, 'h0FFF_FFFF);
    define_reg('h70, 3, KIND_RO, 0, 'hFF_FFFF);
    define_reg('h73, 3, KIND_RO, 0, 'hFF_FFFF);
    define_reg('h76, 3, KIND_RO, 0, 'h3F_FFFF);
    define_reg('h79, 1, KIND_RO, 0, 'h7F);
    define_reg('h7A, 2, KIND_RO, 0, 'hFFFF);
    define_reg('h80, 1, KIND_RW, 0, 'h1F);
    define_reg('h81, 3, KIND_RW, 0, 'h1_FFFF);
    define_reg('h84, 3, KIND_RW, 0, 'h1_FFFF);
    define_reg('h87, 1, KIND_WO, 0, 'h01);
    define_reg('h88, 1, KIND_RPR_STAT, 0, 'h07);
    define_reg('h89, 1, KIND_RO, 0, 'h0F);
    define_reg('h8A, 1, KIND_RO, 0, 'hFF);
    define_reg('h90, 1, KIND_RW, 1, 'h01);
    define_reg('h91, 1, KIND_WO, 0, 'h01);
    define_reg('h92, 1, KIND_RW, 0, 'h0F);
    define_reg('h94, 2, KIND_RO, 0, 'hFFFF);
    define_reg('h96, 2, KIND_RO, 0, 'hFFFF);
    define_reg('h98, 2, KIND_RO, 0, 'hFFFF);
    define_reg('hA0, 8, KIND_RO, 0, 'h07FF_FFFF_FFFF_FFFF);
    define_reg('hB0, 1, KIND_RW, 0, 'h87);
    define_reg('hB2, 5, KIND_RO, 0, 'h07_FF07_FF7F);
    for (int index = 0; index < 8; index++) define_reg('hB8 + index, 1, KIND_RW, 15, 'h0F);
    define_reg('hC0, 1, KIND_RW, 1, 'h01);
    define_reg('hC1, 1, KIND_WO, 0, 'h03);
    define_reg('hC2, 1, KIND_RO, 0, 'h0F);
    define_reg('hC3, 1, KIND_RO, 0, 'hFF);
    define_reg('hC4, 1, KIND_RO, 0, 'h9F);
    define_reg('hC8, 4, KIND_RO, 0, 'hFFFF_FFFF);
    define_reg('hD0, 1, KIND_RW, 0, 'hFF);
    define_reg('hD1, 1, KIND_WO, 0, 'h07);
    define_reg('hD2, 1, KIND_RO, 0, 'h7F);
    define_reg('hD3, 1, KIND_RW, 0, 'h0F);
    define_reg('hD4, 4, KIND_RO, 0, 'h0FFF_FFFF);
    define_reg('hD8, 2, KIND_RO, 0, 'hFFFF);
    define_reg('hDA, 3, KIND_RO, 0, 'hFF_FFFF);
    define_reg('hDD, 1, KIND_RO, 0, 'h1F);
    define_reg('hDE, 1, KIND_RO, 0, 'h1F);
    define_reg('hDF, 1, KIND_RO, 0, 'hFF);
  end

  // ==========================================================================
  // Command model
  // ==========================================================================

  bit            m_open          [32];
  bit            m_untrust       [32];
  logic   [16:0] m_row           [32];
  longint        m_act_t         [32];
  longint        m_pre_t         [32];
  longint        m_rd_t          [32];
  longint        m_wr_t          [32];
  longint        m_slot_to       [32];
  longint        m_faw           [ $];
  logic   [ 6:0] m_flags;
  bit            m_first_valid;
  logic   [ 2:0] m_first_class;
  logic   [ 4:0] m_first_bank;
  bit            m_org_x4;
  bit            m_org_taken;
  bit            m_period;
  bit            m_end_seen;
  bit            e_bist_go;
  bit            e_bist_refused;
  int            n_bist_go;
  int            n_bist_refused;
  int            n_floor_drop;
  int            n_array_floor_drop;

  // Arrivals waiting for their check cycle
  bit            p_row_valid;
  logic   [ 2:0] p_row_op;
  logic   [ 4:0] p_row_bank;
  logic   [16:0] p_row_row;
  bit            p_col_valid;
  logic   [ 1:0] p_col_op;
  logic   [ 4:0] p_col_bank;
  logic   [ 6:0] p_col_col;
  bit            p_init_done;
  longint        p_arrival;

  // Expected dispatch in the current cycle
  bit            e_row_valid;
  logic   [ 2:0] e_row_op;
  logic   [ 4:0] e_row_bank;
  logic   [16:0] e_row_row;
  bit            e_slot_valid;
  logic   [ 2:0] e_slot_op;
  logic   [ 4:0] e_slot_bank;
  bit            e_nrr_valid;
  logic   [ 4:0] e_nrr_bank;
  logic   [16:0] e_nrr_row;
  bit            e_col_valid;
  logic   [ 1:0] e_col_op;
  logic   [ 4:0] e_col_bank;
  logic   [16:0] e_col_row;
  logic   [ 5:0] e_col_col;
  bit            e_col_half;

  // Event counts and the last column dispatch, for the directed checks
  int            n_row_dispatch;
  int            n_slot_dispatch;
  int            n_nrr_dispatch;
  int            n_col_dispatch;
  logic   [ 5:0] last_col_col;
  logic          last_col_half;
  int            n_chk_clear_pulse;
  int            n_chk_both;
  int            n_chk_saturated;

  function automatic int effective_min(input int index);
    int programmed = int'(m_val['h10+index]);
    return (programmed < MIN_FLOOR[index]) ? MIN_FLOOR[index] : programmed;
  endfunction

  function automatic int value_of(input int base);
    int value = 0;
    for (int index = 0; index < m_bytes[base]; index++)
    value |= int'(m_val[base+index]) << (8 * index);
    return value;
  endfunction

  function automatic int floored(input int value, input int floor);
    return (value < floor) ? floor : value;
  endfunction

  function automatic int lowest(input logic [31:0] mask, input int fallback);
    for (int bank = 0; bank < 32; bank++) if (mask[bank]) return bank;
    return fallback;
  endfunction

  task automatic model_reset();
    for (int bank = 0; bank < 32; bank++) begin
      m_open[bank] = 0;
      m_untrust[bank] = 0;
      m_row[bank] = '0;
      m_act_t[bank] = NEVER;
      m_pre_t[bank] = NEVER;
      m_rd_t[bank] = NEVER;
      m_wr_t[bank] = NEVER;
      m_slot_to[bank] = NEVER;
    end
    m_faw.delete();
    m_flags = '0;
    m_first_valid = 0;
    m_first_class = '0;
    m_first_bank = '0;
    m_org_x4 = 0;
    m_org_taken = 0;
    p_row_valid = 0;
    p_col_valid = 0;
    p_init_done = 0;
    {e_row_valid, e_slot_valid, e_nrr_valid, e_col_valid} = '0;
    for (int addr = 0; addr < 256; addr++) begin
      m_val[addr]   = m_reset[addr];
      m_stage[addr] = m_reset[addr];
      m_latch[addr] = '0;
    end
    m_preset_pos = '0;
    m_chk_wr = 0;
    m_chk_rd = 0;
    m_chk_count = 0;
    {m_viol_clr, m_mit_ovf_clr, m_mit_nrr_clr, m_mit_cnt_clr, m_trn_clear, m_ecs_preset} = '0;
    {m_sppr_req, m_hppr_req, m_sppr_clr, m_rpr_err_clr, m_log_clr} = '0;
    {m_rtab_reload, m_rtab_clear} = '0;
    {m_bist_start, m_bist_abort, m_bist_clear} = '0;
    m_period = 0;
    m_end_seen = 0;
    {e_bist_go, e_bist_refused} = '0;
    m_read_due = 0;
  endtask

  // Check of the commands that arrived in the previous cycle
  task automatic model_check();
    longint a = p_arrival;
    bit row_viol = 0, col_viol = 0;
    int row_class = 0, col_class = 0, row_bank = 0;
    logic [31:0] covered = '0, busy = '0, open = '0, space = '0, slot_busy = '0, floor = '0;
    bit reads, holds = 0, start_ok;
    logic [6:0] set = '0, kept;
    logic [31:0] untrust = '0;
    bit lane_viol, lane_first;
    int lane_class, lane_bank;
    bit col_take = 0, row_take = 0, row_space = 0, col_space = 0;
    int group;
    bit init_done = p_init_done;

    for (int bank = 0; bank < 32; bank++) begin
      slot_busy[bank] = extra_busy[bank] || (a <= m_slot_to[bank]);
      busy[bank] = slot_busy[bank] || m_period;
      open[bank] = m_open[bank];
      untrust[bank] = m_untrust[bank] ||
          (row_rtab_untrust_valid && row_rtab_untrust_bank == bank);
    end
    {e_row_valid, e_slot_valid, e_nrr_valid, e_col_valid} = '0;

    // Column lane, against the state before the row command
    if (p_col_valid && p_col_op != 2'd3) begin
      int bank = p_col_bank;
      group = bank / 4;
      reads = p_col_op == UOD_COP_RD || p_col_op == UOD_COP_WRM ||
          (m_org_x4 && p_col_op == UOD_COP_WR);
      if (busy[bank]) begin
        col_viol  = 1;
        col_class = UOD_VIOL_SLOT;
      end else if (!open[bank]) begin
        col_viol  = 1;
        col_class = UOD_VIOL_STATE;
      end else if (reads && a - m_act_t[bank] < 3) begin
        col_viol  = 1;
        col_class = UOD_VIOL_STATE;
        n_floor_drop++;
      end else if (untrust[bank]) begin
        col_viol  = 1;
        col_class = UOD_VIOL_TABLE;
      end else begin
        col_take = 1;
        if (a - m_act_t[bank] < effective_min(MIN_RCD)) col_space = 1;
        for (int other = 0; other < 32; other++) begin
          bit same = (other / 4) == group;
          int rd_min, wr_min;
          if (p_col_op == UOD_COP_RD) begin
            rd_min = same ? effective_min(MIN_CCD_L) : effective_min(MIN_CCD_S);
            wr_min = same ? effective_min(MIN_WTR_L) : effective_min(MIN_WTR_S);
          end else begin
            rd_min = effective_min(MIN_RTW);
            wr_min = !same ? effective_min(MIN_CCD_S) : (p_col_op == UOD_COP_WRM) ?
                effective_min(MIN_CCD_M) : effective_min(MIN_CCD_L_WR);
          end
          if (a - m_rd_t[other] < rd_min || a - m_wr_t[other] < wr_min) col_space = 1;
        end
        if (col_space) begin
          col_viol  = 1;
          col_class = UOD_VIOL_SPACING;
        end
        e_col_valid = 1;
        e_col_op = p_col_op;
        e_col_bank = p_col_bank;
        e_col_row = m_row[bank];
        e_col_col = m_org_x4 ? p_col_col[6:1] : p_col_col[5:0];
        e_col_half = m_org_x4 && p_col_col[0];
        if (p_col_op == UOD_COP_RD) m_rd_t[bank] = a;
        else m_wr_t[bank] = a;
      end
    end

    // Row lane
    if (p_row_valid) begin
      int bank = p_row_bank;
      group = bank / 4;
      case (p_row_op)
        UOD_ROP_PREA, UOD_ROP_REFAB, UOD_ROP_ECSM: covered = '1;
        UOD_ROP_REFSB: for (int g = 0; g < 8; g++) covered[g*4+bank%4] = 1'b1;
        default: covered[bank] = 1'b1;
      endcase

      // A PRE or PREA closing a row that still owes a write, and a slot
      // command one cycle after a PRE of a covered bank
      for (int other = 0; other < 32; other++) begin
        if (!covered[other]) continue;
        if (p_row_op == UOD_ROP_PRE || p_row_op == UOD_ROP_PREA)
          floor[other] = open[other] && (a - m_act_t[other] == 1 || a - m_wr_t[other] <= 1);
        else if (p_row_op != UOD_ROP_ACT)
          floor[other] = (a - m_pre_t[other] == 1);
      end

      if (!init_done) begin
        row_viol  = 1;
        row_class = UOD_VIOL_INIT;
        row_bank  = lowest(covered, 0);
      end else if ((covered & busy) != 0) begin
        row_viol  = 1;
        row_class = UOD_VIOL_SLOT;
        row_bank  = lowest(covered & busy, 0);
      end else if (p_row_op != UOD_ROP_PRE && p_row_op != UOD_ROP_PREA && (covered & open) != 0) begin
        row_viol  = 1;
        row_class = UOD_VIOL_STATE;
        row_bank  = lowest(covered & open, 0);
      end else if (floor != 0) begin
        row_viol  = 1;
        row_class = UOD_VIOL_STATE;
        row_bank  = lowest(floor, 0);
        n_array_floor_drop++;
      end else if ((p_row_op == UOD_ROP_ACT || p_row_op == UOD_ROP_NRR) &&
                   row_rtab_refuse[bank]) begin
        row_viol  = 1;
        row_class = UOD_VIOL_TABLE;
        row_bank  = bank;
      end else if (p_row_op == UOD_ROP_PRE && !open[bank]) begin
        row_take = 0;
      end else begin
        row_take = 1;
        for (int other = 0; other < 32; other++) begin
          if (!covered[other]) continue;
          if (p_row_op == UOD_ROP_PRE || p_row_op == UOD_ROP_PREA) begin
            if (open[other] && (a - m_act_t[other] < effective_min(
                    MIN_RAS
                ) || a - m_wr_t[other] < effective_min(
                    MIN_WR
                ) || a - m_rd_t[other] < effective_min(
                    MIN_RTP
                )))
              space[other] = 1'b1;
          end else begin
            if (a - m_pre_t[other] < effective_min(MIN_RP)) space[other] = 1'b1;
            if (p_row_op == UOD_ROP_ACT && a - m_act_t[other] < effective_min(MIN_RC))
              space[other] = 1'b1;
          end
        end
        row_space = (space != 0);
        if (p_row_op == UOD_ROP_ACT) begin
          for (int other = 0; other < 32; other++) begin
            if (other / 4 != group && a - m_act_t[other] < effective_min(MIN_RRD_S)) row_space = 1;
            if (other / 4 == group && other != bank && a - m_act_t[other] < effective_min(
                    MIN_RRD_L
                ))
              row_space = 1;
          end
          if (m_faw.size() >= 4 && a - m_faw[m_faw.size()-4] < effective_min(MIN_FAW))
            row_space = 1;
        end
        if (row_space) begin
          row_viol  = 1;
          row_class = UOD_VIOL_SPACING;
          row_bank  = lowest(space, bank);
        end

        holds = p_row_op != UOD_ROP_PRE && p_row_op != UOD_ROP_PREA;

        // Execute
        case (p_row_op)
          UOD_ROP_ACT: begin
            m_open[bank]  = 1;
            m_row[bank]   = p_row_row;
            m_act_t[bank] = a;
            m_faw.push_back(a);
            if (m_faw.size() > 4) void'(m_faw.pop_front());
          end
          UOD_ROP_PRE: begin
            m_open[bank]  = 0;
            m_pre_t[bank] = a;
          end
          UOD_ROP_PREA: begin
            for (int other = 0; other < 32; other++) begin
              m_open[other]  = 0;
              m_pre_t[other] = a;
            end
          end
          default: begin
            int length;
            case (p_row_op)
              UOD_ROP_REFAB: length = floored(value_of('h20), 136);
              UOD_ROP_REFSB: length = floored(value_of('h22), 136);
              UOD_ROP_RFM:   length = floored(value_of('h24), 120);
              UOD_ROP_NRR:   length = floored(value_of('h54), 120);
              default:       length = floored(value_of('h26), 120);
            endcase
            for (int other = 0; other < 32; other++)
            if (covered[other]) m_slot_to[other] = a + length - 1;
          end
        endcase
        if (p_row_op <= UOD_ROP_PREA) begin
          e_row_valid = 1;
          e_row_op = (p_row_op == UOD_ROP_ACT) ? UOD_AOP_ACT :
                     (p_row_op == UOD_ROP_PRE) ? UOD_AOP_PRE : UOD_AOP_PREA;
          e_row_bank = p_row_bank;
          e_row_row = p_row_row;
        end else begin
          e_slot_valid = 1;
          e_slot_op = (p_row_op == UOD_ROP_REFAB) ? UOD_SLOT_REFAB :
                      (p_row_op == UOD_ROP_REFSB) ? UOD_SLOT_REFSB :
                      (p_row_op == UOD_ROP_RFM) ? UOD_SLOT_RFM :
                      (p_row_op == UOD_ROP_NRR) ? UOD_SLOT_NRR : UOD_SLOT_ECSM;
          e_slot_bank = (p_row_op == UOD_ROP_RFM || p_row_op == UOD_ROP_NRR) ? p_row_bank :
                        (p_row_op == UOD_ROP_REFSB) ? {3'b000, p_row_bank[1:0]} : 5'd0;
          e_nrr_valid = (p_row_op == UOD_ROP_NRR);
          e_nrr_bank = p_row_bank;
          e_nrr_row = p_row_row;
        end
      end
    end

    // Self-test start, decided with the row command of the write cycle
    start_ok = row_init_done && ref_init_done && slot_busy == 0 && !row_rtab_reloading &&
        !row_rpr_busy && !row_rpr_take && !holds && !m_period;
    for (int bank = 0; bank < 32; bank++) if (m_open[bank]) start_ok = 0;
    e_bist_go = m_bist_start && start_ok;
    e_bist_refused = m_bist_start && !start_ok;
    if (e_bist_go) m_period = 1;
    else if (m_end_seen) m_period = 0;
    m_end_seen = bist_end;

    // A mark stays only on a bank that is open after this cycle's row command
    for (int bank = 0; bank < 32; bank++) m_untrust[bank] = untrust[bank] && m_open[bank];

    // Flags and the first-violation latch
    if (row_viol) set[row_class] = 1'b1;
    if (col_viol) set[col_class] = 1'b1;
    if (mit_bo_viol_valid) set[UOD_VIOL_BACKOFF] = 1'b1;
    if (ref_ref_viol_valid) set[UOD_VIOL_REFRESH] = 1'b1;
    kept = m_flags & ~m_viol_clr;
    if ((kept | set) == 0) begin
      m_first_valid = 0;
      m_first_class = '0;
      m_first_bank  = '0;
    end else begin
      m_first_valid = 1;
      if (kept == 0) begin
        lane_viol = row_viol || col_viol;
        if (row_viol && (!col_viol || row_class <= col_class)) begin
          lane_class = row_class;
          lane_bank  = row_bank;
        end else begin
          lane_class = col_class;
          lane_bank  = p_col_bank;
        end
        lane_first = lane_viol && (!mit_bo_viol_valid || lane_class < UOD_VIOL_BACKOFF) &&
            (!ref_ref_viol_valid || lane_class < UOD_VIOL_REFRESH);
        if (lane_first) begin
          m_first_class = lane_class;
          m_first_bank  = lane_bank;
        end else if (mit_bo_viol_valid) begin
          m_first_class = UOD_VIOL_BACKOFF;
          m_first_bank  = mit_bo_viol_bank;
        end else if (ref_ref_viol_valid) begin
          m_first_class = UOD_VIOL_REFRESH;
          m_first_bank  = ref_ref_viol_bank;
        end else begin
          m_first_class = lane_class;
          m_first_bank  = lane_bank;
        end
      end
    end
    m_flags = kept | set;
  endtask

  // Live value of a read-only register, from the stand-ins and the model
  function automatic logic [63:0] live_value(input int base);
    logic [31:0] open = '0;
    for (int bank = 0; bank < 32; bank++) open[bank] = m_open[bank];
    case (base)
      'h00: return 32'hEC;
      'h01: return 32'h01;
      'h02: return {m_org_x4, row_rpr_busy, ecs_behind, alert, row_init_done & ref_init_done};
      'h03: return open;
      'h08: return m_flags;
      'h09: return {m_first_valid, 4'b0000, m_first_class};
      'h0A: return m_first_bank;
      'h2D: return {{4{ref_sel_credit[3]}}, ref_sel_credit};
      'h2E: return ref_sel_ptr;
      'h34: return dec_last_syn;
      'h35: return dec_last_chk;
      'h36: return {dec_last_ue, dec_last_corr};
      'h38: return {m_chk_count[7:0], 6'b000000, m_chk_rd, m_chk_wr};
      'h48: return mit_pending;
      'h4C: return {mit_nrr_drop_flag, mit_ovf_flag};
      'h58: return mit_held;
      'h5C: return mit_nrr_drop_bank;
      'h4D: return mit_ovf_cnt;
      'h4F: return act_perr_cnt;
      'h65: return {ecs_active, ecs_behind};
      'h68: return ecs_pos;
      'h70: return trn_ec;
      'h73: return trn_ue;
      'h76: return {trn_row_bank, trn_row_row};
      'h79: return trn_rowcnt;
      'h7A: return trn_passcnt;
      'h88: return {row_init_done, row_rpr_err, row_rpr_busy};
      'h89: return row_soft_used;
      'h8A: return row_hard_used;
      'h94: return log_events;
      'h96: return log_lost;
      'h98: return log_missed;
      'hA0: return log_slot[m_val['h92][3:0]];
      'hB2: begin
        return {temp_pro_thr, 5'b00000, temp_t_eff, 1'b0, temp_range_use, temp_rise_wait,
                temp_range_acc};
      end
      'hC2: return {row_rtab_wb_pend, |row_rtab_lost, row_rtab_reloading, row_rtab_ce_seen};
      'hC3: return row_rtab_ce_cnt;
      'hC4: return {row_rtab_first_valid, 2'b00, row_rtab_first_bank};
      'hC8: return row_rtab_lost;
      'hD2: return bist_stat;
      'hD4: return bist_entry_slot[m_val['hD3][3:0]];
      'hD8: return bist_fail_cnt;
      'hDA: return bist_skip_cnt;
      'hDD: return bist_rpr_cnt;
      'hDE: return bist_unrpr_cnt;
      'hDF: return bist_spfail_cnt;
      default: return '0;
    endcase
  endfunction

  function automatic logic [7:0] expected_read(input int addr);
    int base = m_base[addr];
    int index = addr - base;
    case (m_kind[addr])
      KIND_RW: return m_val[addr];
      KIND_RO, KIND_W1C, KIND_RPR_STAT, KIND_ECS_POS: begin
        if (index == 0) return live_value(base) & m_mask[addr];
        return m_latch[base][8*index+:8] & m_mask[addr];
      end
      default: return '0;
    endcase
  endfunction

  // Register access of the current cycle, in its read and write halves
  task automatic model_read();
    m_read_due = reg_req && !reg_wr;
    if (m_read_due) begin
      int base = m_base[reg_addr];
      m_read_addr = reg_addr;
      m_read_data = expected_read(reg_addr);
      if (reg_addr == base && m_bytes[base] > 1 && m_kind[base] != KIND_RW)
        m_latch[base] = live_value(base);
    end
  endtask

  // Fault pulses of the cycle, after the read has taken the old value. A
  // clear keeps the pulses of its own cycle.
  task automatic model_chk();
    bit clear = reg_req && reg_wr && reg_addr == 'h3A && reg_wdata[0];
    int count = clear ? 0 : m_chk_count;
    if (clear && (chk_wr_fail || chk_rd_fail)) n_chk_clear_pulse++;
    if (chk_wr_fail && chk_rd_fail) n_chk_both++;
    if (m_chk_count == 255 && (chk_wr_fail || chk_rd_fail)) n_chk_saturated++;
    m_chk_wr = chk_wr_fail || (m_chk_wr && !clear);
    m_chk_rd = chk_rd_fail || (m_chk_rd && !clear);
    count += int'(chk_wr_fail) + int'(chk_rd_fail);
    m_chk_count = (count > 255) ? 255 : count;
  endtask

  task automatic model_write();
    bit write = reg_req && reg_wr;
    int addr = reg_addr;
    int base = m_base[addr];
    int top = base + m_bytes[base] - 1;
    logic [7:0] data = reg_wdata & m_mask[addr];

    m_viol_clr = (write && addr == 'h08) ? reg_wdata[6:0] : '0;
    m_mit_ovf_clr = write && addr == 'h4C && reg_wdata[0];
    m_mit_nrr_clr = write && addr == 'h4C && reg_wdata[1];
    m_mit_cnt_clr = write && addr == 'h51 && reg_wdata[0];
    m_trn_clear = write && addr == 'h61 && reg_wdata[0];
    m_ecs_preset = write && addr == 'h6B;
    m_sppr_req = write && addr == 'h83;
    m_hppr_req = write && addr == 'h86;
    m_sppr_clr = write && addr == 'h87 && reg_wdata[0];
    m_rpr_err_clr = write && addr == 'h88 && reg_wdata[1];
    m_log_clr = write && addr == 'h91 && reg_wdata[0];
    m_rtab_reload = write && addr == 'hC1 && reg_wdata[0];
    m_rtab_clear = write && addr == 'hC1 && reg_wdata[1];
    m_bist_start = write && addr == 'hD1 && reg_wdata[0];
    m_bist_abort = write && addr == 'hD1 && reg_wdata[1] && !reg_wdata[0];
    m_bist_clear = write && addr == 'hD1 && reg_wdata[2];

    if (!(write && addr == 'h30) && enc_inj_done) m_val['h30][2] = 1'b0;
    if (!write) return;
    if (m_kind[addr] == KIND_RW) begin
      if (addr == top) begin
        for (int index = base; index < top; index++) m_val[index] = m_stage[index];
        m_val[addr] = data;
      end else begin
        m_stage[addr] = data;
      end
    end else if (m_kind[addr] == KIND_ECS_POS) begin
      if (addr == top) m_preset_pos = {data[3:0], m_stage[base+2], m_stage[base+1], m_stage[base]};
      else m_stage[addr] = data;
    end
  endtask

  // ==========================================================================
  // Comparison of every output against the model
  // ==========================================================================

  task automatic expect_equal(input string what, input logic [31:0] actual,
                              input logic [31:0] expected);
    checks++;
    if (actual !== expected) begin
      errors++;
      if (errors <= 30)
        $error("cycle %0d: %s is 0x%0h, model expects 0x%0h", cycle, what, actual, expected);
    end
  endtask

  task automatic compare_outputs();
    logic [31:0] open = '0;
    int hours = value_of('h62);
    for (int bank = 0; bank < 32; bank++) open[bank] = m_open[bank];

    // Command front end
    expect_equal("cmd_row_valid_p2", cmd_row_valid_p2, e_row_valid);
    if (e_row_valid) begin
      expect_equal("cmd_row_op_p2", cmd_row_op_p2, e_row_op);
      if (e_row_op != UOD_AOP_PREA) expect_equal("cmd_row_bank_p2", cmd_row_bank_p2, e_row_bank);
      if (e_row_op == UOD_AOP_ACT) expect_equal("cmd_row_row_p2", cmd_row_row_p2, e_row_row);
      n_row_dispatch++;
    end
    expect_equal("cmd_slot_valid_p2", cmd_slot_valid_p2, e_slot_valid);
    if (e_slot_valid) begin
      expect_equal("cmd_slot_op_p2", cmd_slot_op_p2, e_slot_op);
      expect_equal("cmd_slot_bank_p2", cmd_slot_bank_p2, e_slot_bank);
      n_slot_dispatch++;
    end
    expect_equal("cmd_nrr_valid_p2", cmd_nrr_valid_p2, e_nrr_valid);
    if (e_nrr_valid) begin
      expect_equal("NRR cmd_row_bank_p2", cmd_row_bank_p2, e_nrr_bank);
      expect_equal("NRR cmd_row_row_p2", cmd_row_row_p2, e_nrr_row);
      n_nrr_dispatch++;
    end
    expect_equal("cmd_col_valid_p2", cmd_col_valid_p2, e_col_valid);
    if (e_col_valid) begin
      expect_equal("cmd_col_op_p2", cmd_col_op_p2, e_col_op);
      expect_equal("cmd_col_bank_p2", cmd_col_bank_p2, e_col_bank);
      expect_equal("cmd_col_row_p2", cmd_col_row_p2, e_col_row);
      expect_equal("cmd_col_col_p2", cmd_col_col_p2, e_col_col);
      expect_equal("cmd_col_half_p2", cmd_col_half_p2, e_col_half);
      last_col_col  = cmd_col_col_p2;
      last_col_half = cmd_col_half_p2;
      n_col_dispatch++;
    end
    expect_equal("cmd_org_x4", cmd_org_x4, m_org_x4);
    expect_equal("cmd_open_banks", cmd_open_banks, open);
    expect_equal("cmd_viol_flags", cmd_viol_flags, m_flags);
    expect_equal("cmd_viol_first_valid", cmd_viol_first_valid, m_first_valid);
    expect_equal("cmd_viol_first_class", cmd_viol_first_class, m_first_class);
    expect_equal("cmd_viol_first_bank", cmd_viol_first_bank, m_first_bank);

    // Register read port
    expect_equal("reg_rvalid", reg_rvalid, m_read_due);
    if (m_read_due) expect_equal($sformatf("read of 0x%02h", m_read_addr), reg_rdata, m_read_data);

    // Configuration outputs
    for (int index = 0; index < 16; index++)
      expect_equal($sformatf("minimum %0d", index), reg_t_min[index], effective_min(index));
    expect_equal("reg_t_rfcab", reg_t_rfcab, floored(value_of('h20), 136));
    expect_equal("reg_t_rfcsb", reg_t_rfcsb, floored(value_of('h22), 136));
    expect_equal("reg_t_rfm", reg_t_rfm, floored(value_of('h24), 120));
    expect_equal("reg_t_ecsm", reg_t_ecsm, floored(value_of('h26), 120));
    expect_equal("reg_t_nrr", reg_t_nrr, floored(value_of('h54), 120));
    expect_equal("reg_t_refi", reg_t_refi, floored(value_of('h28), 200));
    expect_equal("reg_ref_init_short", reg_ref_init_short, m_val['h2B][7]);
    expect_equal("reg_ref_init_k", reg_ref_init_k, m_val['h2B][3:0]);
    expect_equal("reg_ref_sel", reg_ref_sel, m_val['h2C]);
    expect_equal("reg_ecc_bypass", reg_ecc_bypass, m_val['h30][0]);
    expect_equal("reg_chk_ovr_en", reg_chk_ovr_en, m_val['h30][1]);
    expect_equal("reg_inj_arm", reg_inj_arm, m_val['h30][2]);
    expect_equal("reg_inj_two", reg_inj_two, m_val['h30][3]);
    expect_equal("reg_chk_ovr_val", reg_chk_ovr_val, m_val['h31]);
    expect_equal("reg_inj_pos0", reg_inj_pos0, m_val['h32]);
    expect_equal("reg_inj_pos1", reg_inj_pos1, m_val['h33]);
    expect_equal("reg_chk_test_wr", reg_chk_test_wr, m_val['h3B][0]);
    expect_equal("reg_chk_test_rd", reg_chk_test_rd, m_val['h3B][1]);
    expect_equal("reg_chk_tpos", reg_chk_tpos, m_val['h3C]);
    expect_equal("reg_mit_radius2", reg_mit_radius2, m_val['h40][0]);
    expect_equal("reg_mit_thr", reg_mit_thr, value_of('h41));
    expect_equal("reg_mit_pthr", reg_mit_pthr, value_of('h43));
    expect_equal("reg_mit_bolim", reg_mit_bolim, m_val['h45]);
    expect_equal("reg_mit_hold", reg_mit_hold, value_of('h46));
    expect_equal("reg_ecs_mode", reg_ecs_mode, m_val['h60][1:0]);
    expect_equal("reg_ecs_hours", reg_ecs_hours, hours < 12 ? 12 : hours > 48 ? 48 : hours);
    expect_equal("reg_ecs_rthr", reg_ecs_rthr, m_val['h63]);
    expect_equal("reg_ecs_tmode_en", reg_ecs_tmode_en, m_val['h64][7]);
    expect_equal("reg_ecs_tmode_k", reg_ecs_tmode_k, m_val['h64][4:0]);
    expect_equal("reg_ecs_preset_pos", reg_ecs_preset_pos, m_preset_pos);
    expect_equal("reg_rpr_bank", reg_rpr_bank, m_val['h80]);
    expect_equal("reg_sppr_row", reg_sppr_row, value_of('h81));
    expect_equal("reg_hppr_row", reg_hppr_row, value_of('h84));
    expect_equal("reg_log_en", reg_log_en, m_val['h90][0]);
    expect_equal("reg_rtab_scrub_en", reg_rtab_scrub_en, m_val['hC0][0]);
    expect_equal("reg_log_idx", reg_log_idx, m_val['h92][3:0]);
    expect_equal("reg_temp_force", reg_temp_force, m_val['hB0][7]);
    expect_equal("reg_temp_range", reg_temp_range, m_val['hB0][2:0]);
    for (int index = 0; index < 8; index++)
      expect_equal($sformatf("reg_temp_scale %0d", index), reg_temp_scale[4*index+:4],
                   m_val['hB8+index][3:0]);

    // Command pulses
    expect_equal("reg_viol_clr", reg_viol_clr, m_viol_clr);
    expect_equal("reg_mit_ovf_clr", reg_mit_ovf_clr, m_mit_ovf_clr);
    expect_equal("reg_mit_nrr_clr", reg_mit_nrr_clr, m_mit_nrr_clr);
    expect_equal("reg_mit_cnt_clr", reg_mit_cnt_clr, m_mit_cnt_clr);
    expect_equal("reg_trn_clear", reg_trn_clear, m_trn_clear);
    expect_equal("reg_ecs_preset", reg_ecs_preset, m_ecs_preset);
    expect_equal("reg_sppr_req", reg_sppr_req, m_sppr_req);
    expect_equal("reg_hppr_req", reg_hppr_req, m_hppr_req);
    expect_equal("reg_sppr_clr", reg_sppr_clr, m_sppr_clr);
    expect_equal("reg_rpr_err_clr", reg_rpr_err_clr, m_rpr_err_clr);
    expect_equal("reg_log_clr", reg_log_clr, m_log_clr);
    expect_equal("reg_rtab_reload", reg_rtab_reload, m_rtab_reload);
    expect_equal("reg_rtab_clear", reg_rtab_clear, m_rtab_clear);
    expect_equal("reg_bist_start", reg_bist_start, m_bist_start);
    expect_equal("reg_bist_abort", reg_bist_abort, m_bist_abort);
    expect_equal("reg_bist_clear", reg_bist_clear, m_bist_clear);
    expect_equal("reg_bist_repair", reg_bist_repair, m_val['hD0][0]);
    expect_equal("reg_bist_checker", reg_bist_checker, m_val['hD0][1]);
    expect_equal("reg_bist_limit", reg_bist_limit, m_val['hD0][2]);
    expect_equal("reg_bist_k", reg_bist_k, m_val['hD0][7:3]);
    expect_equal("reg_bist_idx", reg_bist_idx, m_val['hD3][3:0]);
    expect_equal("cmd_bist_go", cmd_bist_go, e_bist_go);
    expect_equal("cmd_bist_refused", cmd_bist_refused, e_bist_refused);
    if (e_bist_go) n_bist_go++;
    if (e_bist_refused) n_bist_refused++;
  endtask

  // One model step per clock edge, on the values of the cycle that ends
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no end after %0d cycles", cycle);
    if (!rst_n) begin
      model_reset();
    end else begin
      compare_outputs();
      model_read();
      model_chk();
      model_check();
      model_write();

      // The strap is taken at the end of the first cycle after reset
      if (!m_org_taken) begin
        m_org_x4 = org_x4;
        m_org_taken = 1;
      end
      p_row_valid = host_row_valid;
      p_row_op = host_row_op;
      p_row_bank = {host_row_bg, host_row_ba};
      p_row_row = host_row_row;
      p_col_valid = host_col_valid;
      p_col_op = host_col_op;
      p_col_bank = {host_col_bg, host_col_ba};
      p_col_col = host_col_col;
      p_init_done = row_init_done && ref_init_done;
      p_arrival = cycle;
    end
  end

  // ==========================================================================
  // Drivers, one cycle per call of tick
  // ==========================================================================

  // Fault pulse rates: chk_rate per mille for each check, and a burst of
  // 50 to 400 cycles with both checks failing three times in four starts
  // with chance chk_burst per 10,000 cycles.
  int chk_rate = 20;
  int chk_burst = 10;
  int chk_burst_left = 0;

  task automatic draw_chk_pulses();
    if (chk_burst_left > 0) begin
      chk_burst_left--;
      chk_wr_fail = $urandom_range(0, 3) != 0;
      chk_rd_fail = $urandom_range(0, 3) != 0;
    end else begin
      if ($urandom_range(0, 9999) < chk_burst) chk_burst_left = $urandom_range(50, 400);
      chk_wr_fail = $urandom_range(0, 999) < chk_rate;
      chk_rd_fail = $urandom_range(0, 999) < chk_rate;
    end
  endtask

  task automatic tick(input int count = 1);
    repeat (count) begin
      @(negedge clk);
      host_row_valid = 1'b0;
      host_col_valid = 1'b0;
      reg_req = 1'b0;
      reg_wr = 1'b0;
      mit_bo_viol_valid = 1'b0;
      ref_ref_viol_valid = 1'b0;
      row_rtab_untrust_valid = 1'b0;
      enc_inj_done = 1'b0;
      bist_end = 1'b0;
      row_rpr_take = 1'b0;
      draw_chk_pulses();
    end
  endtask

  task automatic set_row(input logic [2:0] op, input int bank, input logic [16:0] row = '0);
    host_row_valid = 1'b1;
    host_row_op = op;
    host_row_bg = bank[4:2];
    host_row_ba = bank[1:0];
    host_row_row = row;
  endtask

  task automatic set_col(input logic [1:0] op, input int bank, input logic [6:0] col = '0);
    host_col_valid = 1'b1;
    host_col_op = op;
    host_col_bg = bank[4:2];
    host_col_ba = bank[1:0];
    host_col_col = col;
  endtask

  task automatic row_cmd(input logic [2:0] op, input int bank, input logic [16:0] row = '0);
    set_row(op, bank, row);
    tick();
  endtask

  task automatic col_cmd(input logic [1:0] op, input int bank, input logic [6:0] col = '0);
    set_col(op, bank, col);
    tick();
  endtask

  task automatic regw(input logic [7:0] addr, input logic [7:0] data);
    reg_req = 1'b1;
    reg_wr = 1'b1;
    reg_addr = addr;
    reg_wdata = data;
    tick();
  endtask

  // The read data is compared against the model at its rvalid cycle.
  task automatic regr(input logic [7:0] addr, output logic [7:0] data);
    reg_req  = 1'b1;
    reg_wr   = 1'b0;
    reg_addr = addr;
    tick();
    data = reg_rdata;
  endtask

  task automatic reset_dut(input int cycles = 3);
    rst_n = 1'b0;
    row_init_done = 1'b0;
    ref_init_done = 1'b0;
    extra_busy = '0;
    tick(cycles);
    rst_n = 1'b1;
  endtask

  task automatic init_done_now();
    row_init_done = 1'b1;
    ref_init_done = 1'b1;
  endtask

  // ==========================================================================
  // Directed checks against expectations written into the test
  // ==========================================================================

  task automatic expect_flag(input string what, input int class_index, input bit expected);
    logic [7:0] data;
    tick(3);
    regr(UOD_REG_VIOL, data);
    checks++;
    if (m_flags[class_index] !== expected || data[class_index] !== expected) begin
      errors++;
      $error("%s: flag %0d model %0b read %0b, test expects %0b", what, class_index,
             m_flags[class_index], data[class_index], expected);
    end
  endtask

  task automatic expect_count(input string what, input int actual, input int expected);
    checks++;
    if (actual != expected) begin
      errors++;
      $error("%s: %0d dispatches, test expects %0d", what, actual, expected);
    end
  endtask

  task automatic clear_flags();
    regw(UOD_REG_VIOL, 8'h7F);
    tick(2);
  endtask

  // Close every bank, wait out every minimum and clear the flags
  task automatic quiet();
    tick(QUIET_CYCLES);
    row_cmd(UOD_ROP_PREA, 0);
    tick(QUIET_CYCLES);
    clear_flags();
  endtask

  task automatic set_min(input int index, input int value);
    regw(UOD_REG_T_RCD + index, value[7:0]);
  endtask

  task automatic restore_minima();
    for (int index = 0; index < 16; index++) set_min(index, MIN_RESET[index]);
  endtask

  // ==========================================================================
  // Spacing rules, each at its minimum and one cycle early
  // ==========================================================================

  task automatic spacing_case(input string name, input int rule, input int gap);
    int count_before;
    bit early;
    quiet();
    early = gap < effective_min(rule);
    case (rule)
      MIN_RCD: begin
        row_cmd(UOD_ROP_ACT, 5, 17'd100);
        tick(gap - 1);
        count_before = n_col_dispatch;
        col_cmd(UOD_COP_RD, 5, 6'd3);
        tick(4);
        expect_count({name, " executed"}, n_col_dispatch - count_before, 1);
      end
      MIN_RP: begin
        row_cmd(UOD_ROP_ACT, 6, 17'd7);
        tick(40);
        row_cmd(UOD_ROP_PRE, 6);
        tick(gap - 1);
        row_cmd(UOD_ROP_ACT, 6, 17'd8);
      end
      MIN_RAS: begin
        row_cmd(UOD_ROP_ACT, 9, 17'd1);
        tick(gap - 1);
        row_cmd(UOD_ROP_PRE, 9);
      end
      MIN_RC: begin
        row_cmd(UOD_ROP_ACT, 10, 17'd1);
        tick(effective_min(MIN_RAS) - 1);
        row_cmd(UOD_ROP_PRE, 10);
        tick(gap - effective_min(MIN_RAS) - 1);
        row_cmd(UOD_ROP_ACT, 10, 17'd2);
      end
      MIN_RRD_S: begin
        row_cmd(UOD_ROP_ACT, 0, 17'd1);
        tick(gap - 1);
        row_cmd(UOD_ROP_ACT, 4, 17'd1);
      end
      MIN_RRD_L: begin
        row_cmd(UOD_ROP_ACT, 8, 17'd1);
        tick(gap - 1);
        row_cmd(UOD_ROP_ACT, 9, 17'd1);
      end
      MIN_FAW: begin
        for (int index = 0; index < 4; index++) begin
          row_cmd(UOD_ROP_ACT, index * 4, 17'd1);
          tick(effective_min(MIN_RRD_S) - 1);
        end
        tick(gap - 4 * effective_min(MIN_RRD_S));
        row_cmd(UOD_ROP_ACT, 16, 17'd1);
      end
      MIN_CCD_S, MIN_CCD_L, MIN_CCD_L_WR, MIN_CCD_M, MIN_WTR_S, MIN_WTR_L, MIN_RTW: begin
        logic [1:0] first_op, second_op;
        int second_bank;
        first_op = (rule == MIN_CCD_S || rule == MIN_CCD_L || rule == MIN_RTW) ? UOD_COP_RD : UOD_COP_WR;
        second_op = (rule == MIN_CCD_S || rule == MIN_CCD_L || rule == MIN_WTR_S || rule == MIN_WTR_L) ?
                    UOD_COP_RD : (rule == MIN_CCD_M) ? UOD_COP_WRM : UOD_COP_WR;
        if (rule == MIN_CCD_M) first_op = UOD_COP_WRM;
        second_bank = (rule == MIN_CCD_S || rule == MIN_WTR_S) ? 12 : 2;
        row_cmd(UOD_ROP_ACT, 1, 17'd11);
        tick(8);
        row_cmd(UOD_ROP_ACT, second_bank, 17'd12);
        tick(20);
        count_before = n_col_dispatch;
        col_cmd(first_op, 1, 6'd0);
        tick(gap - 1);
        col_cmd(second_op, second_bank, 6'd1);
        tick(4);
        expect_count({name, " executed"}, n_col_dispatch - count_before, 2);
      end
      MIN_WR, MIN_RTP: begin
        row_cmd(UOD_ROP_ACT, 3, 17'd5);
        tick(30);
        col_cmd(rule == MIN_WR ? UOD_COP_WRM : UOD_COP_RD, 3, 6'd9);
        tick(gap - 1);
        count_before = n_row_dispatch;
        row_cmd(UOD_ROP_PRE, 3);
        tick(4);
        expect_count({name, " executed"}, n_row_dispatch - count_before, 1);
      end
      default: ;
    endcase
    expect_flag($sformatf("%s gap %0d", name, gap), UOD_VIOL_SPACING, early);
  endtask

  task automatic test_spacing();
    string names[16] = '{
        "tRCD",
        "tRP",
        "tRAS",
        "tRC",
        "tRRD_S",
        "tRRD_L",
        "tFAW",
        "tCCD_S",
        "tCCD_L",
        "tCCD_L_WR",
        "tCCD_M",
        "tWTR_S",
        "tWTR_L",
        "tRTW",
        "tWR",
        "tRTP"
    };
    // Programmed so that each rule is the only one that binds in its case
    int programmed[16] = '{6, 10, 16, 40, 3, 4, 16, 3, 5, 6, 7, 5, 9, 6, 14, 5};
    logic [7:0] data;
    $display("test: spacing");
    for (int index = 0; index < 16; index++) set_min(index, programmed[index]);
    for (int rule = 0; rule < 16; rule++) begin
      int minimum = effective_min(rule);
      spacing_case(names[rule], rule, minimum);
      spacing_case(names[rule], rule, minimum - 1);
    end

    // tRRD_L counts only the other banks of the group, so a re-ACT meets tRC alone
    quiet();
    set_min(MIN_RRD_L, 60);
    row_cmd(UOD_ROP_ACT, 11, 17'd1);
    tick(effective_min(MIN_RAS) - 1);
    row_cmd(UOD_ROP_PRE, 11);
    tick(effective_min(MIN_RC) - effective_min(MIN_RAS) - 1);
    row_cmd(UOD_ROP_ACT, 11, 17'd2);
    expect_flag("re-ACT of one bank inside tRRD_L", UOD_VIOL_SPACING, 0);
    row_cmd(UOD_ROP_ACT, 10, 17'd2);
    expect_flag("ACT to another bank of the group inside tRRD_L", UOD_VIOL_SPACING, 1);
    set_min(MIN_RRD_L, programmed[MIN_RRD_L]);

    // PREA checks tRAS, tWR and tRTP for each open bank and tRP for the next ACT
    quiet();
    row_cmd(UOD_ROP_ACT, 20, 17'd3);
    tick(effective_min(MIN_RAS) - 2);
    row_cmd(UOD_ROP_PREA, 0);
    expect_flag("PREA tRAS early", UOD_VIOL_SPACING, 1);
    quiet();
    row_cmd(UOD_ROP_ACT, 21, 17'd3);
    tick(30);
    col_cmd(UOD_COP_WR, 21, 6'd1);
    tick(effective_min(MIN_WR) - 1);
    row_cmd(UOD_ROP_PREA, 0);
    expect_flag("PREA tWR at minimum", UOD_VIOL_SPACING, 0);
    row_cmd(UOD_ROP_ACT, 22, 17'd3);
    expect_flag("ACT after PREA inside tRP", UOD_VIOL_SPACING, 1);

    // A slot command inside tRP of a PRE to a covered bank
    quiet();
    row_cmd(UOD_ROP_ACT, 7, 17'd3);
    tick(30);
    row_cmd(UOD_ROP_PRE, 7);
    tick(effective_min(MIN_RP) - 2);
    row_cmd(UOD_ROP_RFM, 7);
    expect_flag("RFM inside tRP", UOD_VIOL_SPACING, 1);
    tick(200);
    quiet();
    row_cmd(UOD_ROP_ACT, 7, 17'd3);
    tick(30);
    row_cmd(UOD_ROP_PRE, 7);
    tick(effective_min(MIN_RP) - 1);
    row_cmd(UOD_ROP_REFSB, 3);
    expect_flag("REFSB at tRP", UOD_VIOL_SPACING, 0);
    tick(200);

    // Same cycle: PRE and RD to one open bank both execute, RD counts at gap 0
    quiet();
    row_cmd(UOD_ROP_ACT, 13, 17'd44);
    tick(40);
    set_row(UOD_ROP_PRE, 13);
    set_col(UOD_COP_RD, 13, 6'd2);
    tick();
    expect_flag("PRE with RD in one cycle", UOD_VIOL_SPACING, 1);
    regr(UOD_REG_VIOL_FBANK, data);
    restore_minima();
  endtask

  // ==========================================================================
  // Drop rules
  // ==========================================================================

  task automatic expect_dropped(input string what, input int class_index, input int row_before,
                                input int slot_before, input int col_before);
    tick(4);
    expect_count({what, " row"}, n_row_dispatch - row_before, 0);
    expect_count({what, " slot"}, n_slot_dispatch - slot_before, 0);
    expect_count({what, " column"}, n_col_dispatch - col_before, 0);
    if (class_index >= 0) expect_flag(what, class_index, 1);
  endtask

  task automatic test_drops();
    int row_before, slot_before, col_before;
    logic [7:0] data;
    $display("test: drops");
    quiet();

    // Column commands to a closed bank, a dropped RD gives no dispatch
    for (int op = 0; op < 3; op++) begin
      quiet();
      row_before  = n_row_dispatch;
      slot_before = n_slot_dispatch;
      col_before  = n_col_dispatch;
      col_cmd(op[1:0], 14, 6'd5);
      expect_dropped($sformatf("column op %0d to a closed bank", op), UOD_VIOL_STATE, row_before,
                     slot_before, col_before);
    end

    // ACT to an open bank
    quiet();
    row_cmd(UOD_ROP_ACT, 15, 17'd1);
    tick(40);
    {row_before, slot_before, col_before} = {n_row_dispatch, n_slot_dispatch, n_col_dispatch};
    row_cmd(UOD_ROP_ACT, 15, 17'd2);
    expect_dropped("ACT to an open bank", UOD_VIOL_STATE, row_before, slot_before, col_before);

    // PRE to a closed bank is a silent no-op
    quiet();
    {row_before, slot_before, col_before} = {n_row_dispatch, n_slot_dispatch, n_col_dispatch};
    row_cmd(UOD_ROP_PRE, 16);
    tick(4);
    expect_dropped("PRE to a closed bank", -1, row_before, slot_before, col_before);
    expect_flag("PRE to a closed bank", UOD_VIOL_STATE, 0);
    expect_flag("PRE to a closed bank", UOD_VIOL_SPACING, 0);

    // Slot commands over open banks
    for (int op = UOD_ROP_REFAB; op <= UOD_ROP_ECSM; op++) begin
      quiet();
      row_cmd(UOD_ROP_ACT, 17, 17'd1);
      tick(40);
      {row_before, slot_before, col_before} = {n_row_dispatch, n_slot_dispatch, n_col_dispatch};
      row_cmd(op[2:0], 17);
      expect_dropped($sformatf("slot op %0d over an open bank", op), UOD_VIOL_STATE, row_before,
                     slot_before, col_before);
    end

    // REFSB that covers no open bank runs
    quiet();
    row_cmd(UOD_ROP_ACT, 17, 17'd1);
    tick(40);
    slot_before = n_slot_dispatch;
    row_cmd(UOD_ROP_REFSB, 2);
    tick(4);
    expect_count("REFSB beside an open bank", n_slot_dispatch - slot_before, 1);
    expect_flag("REFSB beside an open bank", UOD_VIOL_STATE, 0);
    row_cmd(UOD_ROP_RFM, 17);
    expect_flag("RFM to an open bank", UOD_VIOL_STATE, 1);
    tick(200);

    // Commands inside a slot: s+1 and s+L-1 dropped, s+L accepted
    quiet();
    row_cmd(UOD_ROP_RFM, 18);
    row_cmd(UOD_ROP_ACT, 18, 17'd1);
    expect_flag("ACT at s+1", UOD_VIOL_SLOT, 1);
    clear_flags();
    col_cmd(UOD_COP_RD, 18);
    row_cmd(UOD_ROP_PRE, 18);
    row_cmd(UOD_ROP_PREA, 0);
    row_cmd(UOD_ROP_REFAB, 0);
    row_cmd(UOD_ROP_ECSM, 0);
    row_cmd(UOD_ROP_REFSB, 2);
    row_cmd(UOD_ROP_ACT, 19, 17'd3);
    expect_flag("commands inside an RFM slot", UOD_VIOL_SLOT, 1);
    expect_flag("RD inside an RFM slot", UOD_VIOL_STATE, 0);
    wait_until_arrival(m_slot_to[18]);
    regw_now(UOD_REG_VIOL, 8'h3F);
    row_cmd(UOD_ROP_ACT, 18, 17'd1);
    expect_flag("ACT at s+L-1 with a clear", UOD_VIOL_SLOT, 1);
    tick(200);

    quiet();
    row_cmd(UOD_ROP_REFAB, 0);
    tick();
    wait_until_arrival(m_slot_to[0] + 1);
    row_before = n_row_dispatch;
    row_cmd(UOD_ROP_ACT, 30, 17'd9);
    tick(4);
    expect_count("ACT at s+L", n_row_dispatch - row_before, 1);
    expect_flag("ACT at s+L", UOD_VIOL_SLOT, 0);

    // Busy from the slot scheduler alone
    quiet();
    extra_busy[25] = 1'b1;
    row_cmd(UOD_ROP_ACT, 25, 17'd9);
    row_cmd(UOD_ROP_ACT, 24, 17'd9);
    extra_busy[25] = 1'b0;
    expect_flag("ACT to a busy bank", UOD_VIOL_SLOT, 1);
    tick(30);
    extra_busy[24] = 1'b1;
    col_cmd(UOD_COP_WR, 24);
    tick();
    extra_busy[24] = 1'b0;
    regr(UOD_REG_VIOL_FBANK, data);

    // Initialization: row commands refused, column commands meet closed banks
    quiet();
    row_init_done = 1'b0;
    {row_before, slot_before, col_before} = {n_row_dispatch, n_slot_dispatch, n_col_dispatch};
    row_cmd(UOD_ROP_ACT, 1, 17'd1);
    row_cmd(UOD_ROP_PREA, 0);
    row_cmd(UOD_ROP_REFAB, 0);
    col_cmd(UOD_COP_RD, 1);
    expect_dropped("commands count_before init done", UOD_VIOL_INIT, row_before, slot_before,
                   col_before);
    expect_flag("RD count_before init done", UOD_VIOL_STATE, 1);
    row_init_done = 1'b1;
    ref_init_done = 1'b0;
    row_cmd(UOD_ROP_PRE, 1);
    tick();
    ref_init_done = 1'b1;
    tick(4);

    // Row and column to one closed bank in one cycle: the RD is dropped
    quiet();
    {row_before, col_before} = {n_row_dispatch, n_col_dispatch};
    set_row(UOD_ROP_ACT, 26, 17'd77);
    set_col(UOD_COP_RD, 26);
    tick(4);
    expect_count("ACT with RD, row", n_row_dispatch - row_before, 1);
    expect_count("ACT with RD, column", n_col_dispatch - col_before, 0);
    expect_flag("ACT with RD in one cycle", UOD_VIOL_STATE, 1);

    // The reserved column opcode is ignored
    quiet();
    {row_before, slot_before, col_before} = {n_row_dispatch, n_slot_dispatch, n_col_dispatch};
    set_col(2'd3, 3);
    tick();
    expect_dropped("reserved column opcode", -1, row_before, slot_before, col_before);
    expect_flag("reserved column opcode", UOD_VIOL_STATE, 0);
  endtask

  // ==========================================================================
  // Neighbor refresh command
  // ==========================================================================

  task automatic expect_first(input string what, input int class_index, input int bank);
    logic [7:0] fclass, fbank;
    tick(3);
    regr(UOD_REG_VIOL_FCLASS, fclass);
    regr(UOD_REG_VIOL_FBANK, fbank);
    checks++;
    if (fclass !== {1'b1, 4'b0000, 3'(class_index)} || fbank !== 8'(bank)) begin
      errors++;
      $error("%s: first violation read class 0x%02h bank %0d, test expects class %0d bank %0d",
             what, fclass, fbank, class_index, bank);
    end
  endtask

  task automatic expect_no_flags(input string what);
    logic [7:0] data;
    tick(3);
    regr(UOD_REG_VIOL, data);
    checks++;
    if (data !== 8'h00) begin
      errors++;
      $error("%s: VIOL read 0x%02h, test expects no flag", what, data);
    end
  endtask

  // One NRR that the checks drop: no dispatch of any kind, its flag and the
  // first-violation record
  task automatic nrr_dropped(input string what, input int bank, input int class_index,
                             input int first_bank);
    int row_before, slot_before, nrr_before, col_before;
    {row_before, slot_before, nrr_before, col_before} = {
      n_row_dispatch, n_slot_dispatch, n_nrr_dispatch, n_col_dispatch
    };
    row_cmd(UOD_ROP_NRR, bank, 17'd77);
    tick(4);
    expect_count({what, " lookup"}, n_nrr_dispatch - nrr_before, 0);
    expect_dropped(what, class_index, row_before, slot_before, col_before);
    expect_first(what, class_index, first_bank);
  endtask

  task automatic test_nrr();
    int row_before, slot_before, nrr_before;
    longint arrival;
    $display("test: nrr");

    // Accepted on a closed bank: a slot on its bank and a lookup, no row dispatch
    quiet();
    {row_before, slot_before, nrr_before} = {n_row_dispatch, n_slot_dispatch, n_nrr_dispatch};
    set_row(UOD_ROP_NRR, 13, 17'h1_2345);
    tick();
    tick();
    checks++;
    if (!(cmd_nrr_valid_p2 && cmd_slot_valid_p2 && !cmd_row_valid_p2 &&
          cmd_slot_op_p2 == UOD_SLOT_NRR && cmd_slot_bank_p2 == 5'd13 &&
          cmd_row_bank_p2 == 5'd13 && cmd_row_row_p2 == 17'h1_2345)) begin
      errors++;
      $error("NRR in cycle 2: lookup %b slot %b op %0d bank %0d, row valid %b bank %0d row 0x%0h",
             cmd_nrr_valid_p2, cmd_slot_valid_p2, cmd_slot_op_p2, cmd_slot_bank_p2,
             cmd_row_valid_p2, cmd_row_bank_p2, cmd_row_row_p2);
    end
    tick(4);
    expect_count("NRR row dispatch", n_row_dispatch - row_before, 0);
    expect_count("NRR slot dispatch", n_slot_dispatch - slot_before, 1);
    expect_count("NRR lookup", n_nrr_dispatch - nrr_before, 1);
    expect_no_flags("NRR to a closed bank");
    tick(200);

    // The slot covers its bank only, from s+1 to s+L-1, with L from T_NRR
    quiet();
    regw(UOD_REG_T_NRR, 8'd200);
    regw(UOD_REG_T_NRR + 1, 8'd0);
    expect_count("reg_t_nrr after a write of 200", int'(reg_t_nrr), 200);
    arrival = cycle;
    row_cmd(UOD_ROP_NRR, 20, 17'd5);
    tick();
    expect_count("NRR slot end", int'(m_slot_to[20] - arrival), 199);
    row_before = n_row_dispatch;
    row_cmd(UOD_ROP_ACT, 21, 17'd5);
    tick(4);
    expect_count("ACT beside an NRR slot", n_row_dispatch - row_before, 1);
    expect_no_flags("ACT beside an NRR slot");
    row_cmd(UOD_ROP_ACT, 20, 17'd6);
    expect_flag("ACT inside an NRR slot", UOD_VIOL_SLOT, 1);
    expect_first("ACT inside an NRR slot", UOD_VIOL_SLOT, 20);
    clear_flags();
    row_cmd(UOD_ROP_PREA, 0);
    expect_flag("PREA inside an NRR slot", UOD_VIOL_SLOT, 1);
    clear_flags();
    row_cmd(UOD_ROP_REFSB, 0);
    expect_flag("REFSB covering an NRR slot", UOD_VIOL_SLOT, 1);
    clear_flags();
    nrr_dropped("NRR inside its own bank's NRR slot", 20, UOD_VIOL_SLOT, 20);
    clear_flags();
    wait_until_arrival(m_slot_to[20]);
    row_before = n_row_dispatch;
    row_cmd(UOD_ROP_ACT, 20, 17'd6);
    row_cmd(UOD_ROP_ACT, 20, 17'd6);
    tick(4);
    expect_count("ACT at s+L-1 and s+L of an NRR slot", n_row_dispatch - row_before, 1);
    expect_flag("ACT at s+L-1 of an NRR slot", UOD_VIOL_SLOT, 1);
    expect_flag("ACT at s+L of an NRR slot", UOD_VIOL_STATE, 0);

    // A length below the floor gives the floor
    quiet();
    regw(UOD_REG_T_NRR, 8'd50);
    regw(UOD_REG_T_NRR + 1, 8'd0);
    expect_count("reg_t_nrr after a write of 50", int'(reg_t_nrr), 120);
    regw(UOD_REG_T_NRR, 8'd200);
    expect_count("reg_t_nrr after a low-byte write", int'(reg_t_nrr), 120);
    regw(UOD_REG_T_NRR, 8'd120);
    regw(UOD_REG_T_NRR + 1, 8'd0);

    // Drops: init, slot (scheduler busy and inside other slots), state
    quiet();
    row_init_done = 1'b0;
    nrr_dropped("NRR before init done", 9, UOD_VIOL_INIT, 9);
    row_init_done = 1'b1;
    quiet();
    extra_busy[9] = 1'b1;
    nrr_dropped("NRR to a busy bank", 9, UOD_VIOL_SLOT, 9);
    extra_busy[9] = 1'b0;
    quiet();
    row_cmd(UOD_ROP_REFSB, 2);
    tick(4);
    nrr_dropped("NRR inside a REFSB slot", 6, UOD_VIOL_SLOT, 6);
    tick(200);
    quiet();
    row_cmd(UOD_ROP_RFM, 31);
    tick(4);
    nrr_dropped("NRR inside an RFM slot", 31, UOD_VIOL_SLOT, 31);
    tick(200);
    quiet();
    row_cmd(UOD_ROP_ACT, 17, 17'd1);
    tick(40);
    clear_flags();
    nrr_dropped("NRR to an open bank", 17, UOD_VIOL_STATE, 17);
    row_init_done = 1'b0;
    clear_flags();
    nrr_dropped("NRR to an open bank before init done", 17, UOD_VIOL_INIT, 17);
    row_init_done = 1'b1;

    // The init level of the command's own cycle decides: an NRR one cycle
    // before init done is dropped, and one in the cycle of init done executed
    quiet();
    row_init_done = 1'b0;
    nrr_before = n_nrr_dispatch;
    set_row(UOD_ROP_NRR, 8, 17'd1);
    tick();
    row_init_done = 1'b1;
    set_row(UOD_ROP_NRR, 9, 17'd2);
    tick();
    tick(4);
    expect_count("NRRs around init done", n_nrr_dispatch - nrr_before, 1);
    expect_first("NRR one cycle before init done", UOD_VIOL_INIT, 8);
    tick(200);

    // Spacing: the NRR is a slot command covering its bank, so tRP applies
    for (int gap = effective_min(MIN_RP) - 1; gap <= effective_min(MIN_RP); gap++) begin
      quiet();
      row_cmd(UOD_ROP_ACT, 11, 17'd3);
      tick(30);
      row_cmd(UOD_ROP_PRE, 11);
      tick(gap - 1);
      nrr_before = n_nrr_dispatch;
      row_cmd(UOD_ROP_NRR, 11, 17'd4);
      tick(4);
      expect_count($sformatf("NRR at tRP gap %0d", gap), n_nrr_dispatch - nrr_before, 1);
      if (gap < effective_min(MIN_RP)) begin
        expect_flag("NRR inside tRP", UOD_VIOL_SPACING, 1);
        expect_first("NRR inside tRP", UOD_VIOL_SPACING, 11);
      end else begin
        expect_no_flags("NRR at tRP");
      end
      tick(200);
    end

    // A PRE to another bank does not space the NRR
    quiet();
    row_cmd(UOD_ROP_ACT, 12, 17'd3);
    tick(30);
    row_cmd(UOD_ROP_PRE, 12);
    row_cmd(UOD_ROP_NRR, 14, 17'd4);
    expect_no_flags("NRR after a PRE to another bank");
    tick(200);
  endtask

  // Wait so that the next command set arrives in the given cycle
  task automatic wait_until_arrival(input longint arrival);
    while (cycle < arrival) tick();
  endtask

  // ==========================================================================
  // Flags, clear and the first-violation latch
  // ==========================================================================

  task automatic test_flags();
    logic [7:0] data;
    $display("test: flags");
    quiet();

    // Lowest class wins, row lane count_before column lane
    set_row(UOD_ROP_ACT, 2, 17'd1);
    tick();
    tick(30);
    set_row(UOD_ROP_ACT, 2, 17'd2);
    set_col(UOD_COP_WR, 9, 6'd0);
    tick();
    tick(3);
    regr(UOD_REG_VIOL_FCLASS, data);
    checks++;
    if (m_first_class != UOD_VIOL_STATE || m_first_bank != 2) begin
      errors++;
      $error("first latch: class %0d bank %0d, test expects state on bank 2", m_first_class,
             m_first_bank);
    end

    // A later violation does not replace the latch
    mit_bo_viol_valid = 1'b1;
    mit_bo_viol_bank  = 5'd30;
    tick();
    regr(UOD_REG_VIOL_FBANK, data);
    checks++;
    if (m_first_bank != 2) begin
      errors++;
      $error("first latch replaced by a later violation");
    end

    // Clearing some flags keeps the latch, clearing all re-arms it
    regw(UOD_REG_VIOL, 8'h02);
    tick(2);
    regr(UOD_REG_VIOL_FCLASS, data);
    clear_flags();
    checks++;
    if (m_first_valid || m_flags != 0) begin
      errors++;
      $error("latch not re-armed after every flag was cleared");
    end

    // Back-off and refresh events in one cycle: back-off is latched
    mit_bo_viol_valid  = 1'b1;
    mit_bo_viol_bank   = 5'd12;
    ref_ref_viol_valid = 1'b1;
    ref_ref_viol_bank  = 5'd13;
    tick(2);
    checks++;
    if (m_first_class != UOD_VIOL_BACKOFF || m_first_bank != 12 || m_flags != 6'h30) begin
      errors++;
      $error("event latch: class %0d bank %0d flags %0h", m_first_class, m_first_bank, m_flags);
    end
    regr(UOD_REG_VIOL_FBANK, data);

    // A flag set in the cycle of its clear stays set
    clear_flags();
    regw(UOD_REG_VIOL, 8'h10);
    mit_bo_viol_valid = 1'b1;
    mit_bo_viol_bank  = 5'd4;
    tick();
    expect_flag("back-off set with its clear", UOD_VIOL_BACKOFF, 1);
    clear_flags();
    ref_ref_viol_valid = 1'b1;
    ref_ref_viol_bank  = 5'd6;
    tick();
    mit_bo_viol_valid  = 1'b1;
    ref_ref_viol_valid = 1'b1;
    tick(3);
    expect_flag("refresh event", UOD_VIOL_REFRESH, 1);

    // Column spacing beats a row state violation in the same cycle
    quiet();
    row_cmd(UOD_ROP_ACT, 5, 17'd1);
    row_cmd(UOD_ROP_ACT, 27, 17'd1);
    tick(effective_min(MIN_RCD) - 3);
    set_row(UOD_ROP_ACT, 5, 17'd2);
    set_col(UOD_COP_RD, 27, 6'd1);
    tick();
    tick(3);
    checks++;
    if (m_first_class != UOD_VIOL_SPACING || m_first_bank != 27) begin
      errors++;
      $error("column spacing not latched ahead of row state: class %0d bank %0d", m_first_class,
             m_first_bank);
    end
    regr(UOD_REG_VIOL_FCLASS, data);
    regr(UOD_REG_VIOL_FBANK, data);

    // Clear of one flag in the cycle another violation arrives
    quiet();
    mit_bo_viol_valid = 1'b1;
    tick();
    regw(UOD_REG_VIOL, 8'h10);
    ref_ref_viol_valid = 1'b1;
    ref_ref_viol_bank  = 5'd21;
    tick();
    tick(2);
    checks++;
    if (!(m_first_class == UOD_VIOL_REFRESH && m_first_bank == 21)) begin
      errors++;
      $error("latch did not take the violation that met the last clear");
    end
    regr(UOD_REG_VIOL_FCLASS, data);
  endtask

  // ==========================================================================
  // Registers
  // ==========================================================================

  task automatic randomize_standins();
    dec_last_syn = $urandom;
    dec_last_chk = $urandom;
    {dec_last_ue, dec_last_corr} = $urandom;
    alert = $urandom;
    mit_pending = $urandom;
    mit_ovf_flag = $urandom;
    mit_held = $urandom;
    mit_nrr_drop_flag = $urandom;
    mit_nrr_drop_bank = mit_nrr_drop_flag ? 5'($urandom) : 5'd0;
    mit_ovf_cnt = $urandom;
    act_perr_cnt = $urandom;
    ecs_pos = $urandom;
    {ecs_behind, ecs_active} = $urandom;
    trn_ec = $urandom;
    trn_ue = $urandom;
    trn_row_bank = $urandom;
    trn_row_row = $urandom;
    trn_rowcnt = $urandom;
    trn_passcnt = $urandom;
    row_rpr_busy = $urandom;
    row_rpr_err = $urandom;
    row_soft_used = $urandom;
    row_hard_used = $urandom;
    ref_sel_credit = $urandom_range(0, 10) - 5;
    ref_sel_ptr = $urandom;
    log_events = $urandom;
    log_lost = $urandom;
    log_missed = $urandom;
    foreach (log_slot[slot]) log_slot[slot] = {$urandom, $urandom};
    {temp_rise_wait, temp_range_use, temp_range_acc} = 7'($urandom);
    temp_t_eff = 11'($urandom);
    temp_pro_thr = 11'($urandom);
    row_rtab_ce_cnt = $urandom;
    {row_rtab_ce_seen, row_rtab_reloading, row_rtab_wb_pend} = 3'($urandom);
    row_rtab_lost = ($urandom_range(0, 1) == 0) ? 32'd0 : $urandom;
    row_rtab_first_valid = $urandom;
    row_rtab_first_bank = $urandom;
    bist_stat = $urandom;
    foreach (bist_entry_slot[slot]) bist_entry_slot[slot] = $urandom;
    bist_fail_cnt = $urandom;
    bist_skip_cnt = $urandom;
    bist_rpr_cnt = $urandom;
    bist_unrpr_cnt = $urandom;
    bist_spfail_cnt = $urandom;
  endtask

  task automatic test_registers();
    logic [7:0] data;
    logic [7:0] patterns[3] = '{8'hFF, 8'h00, 8'hA5};
    $display("test: registers");

    // Reset values, including undefined addresses
    for (int addr = 0; addr < 256; addr++) regr(addr[7:0], data);
    regr(UOD_REG_ID, data);
    tick();
    checks++;
    if (reg_rdata !== 8'h00 || data !== 8'hEC) begin
      errors++;
      $error("ID read 0x%02h", data);
    end

    // Access types: write patterns everywhere, in ascending order, and read back
    foreach (patterns[index]) begin
      randomize_standins();
      for (int addr = 0; addr < 256; addr++) regw(addr[7:0], patterns[index]);
      for (int addr = 0; addr < 256; addr++) regr(addr[7:0], data);
      reset_dut();
      init_done_now();
    end

    // Staged bytes commit only with the top byte
    regw(UOD_REG_MIT_THR, 8'h34);
    regr(UOD_REG_MIT_THR, data);
    regr(UOD_REG_MIT_THR + 1, data);
    regw(UOD_REG_MIT_THR + 1, 8'h02);
    regr(UOD_REG_MIT_THR, data);
    regw(UOD_REG_MIT_THR + 1, 8'h05);
    regw(UOD_REG_T_REFI, 8'h10);
    regw(UOD_REG_T_REFI + 1, 8'h00);
    regw(UOD_REG_T_RFCAB, 8'h00);
    regw(UOD_REG_T_RFCAB + 1, 8'h0F);
    regw(UOD_REG_ECS_HOURS, 8'd5);
    regw(UOD_REG_ECS_HOURS, 8'd60);
    regw(UOD_REG_ECS_HOURS, 8'd30);
    for (int index = 0; index < 16; index++) set_min(index, 0);
    restore_minima();
    regw(UOD_REG_SPPR_ROW, 8'h11);
    regw(UOD_REG_SPPR_ROW + 1, 8'h22);
    regw(UOD_REG_SPPR_ROW + 2, 8'h33);
    regw(UOD_REG_HPPR_ROW + 2, 8'h01);
    regw(UOD_REG_ECS_POS, 8'h01);
    regw(UOD_REG_ECS_POS + 1, 8'h02);
    regw(UOD_REG_ECS_POS + 2, 8'h03);
    regw(UOD_REG_ECS_POS + 3, 8'hF4);
    regw(UOD_REG_RPR_CMD, 8'h01);
    regw(UOD_REG_RPR_STAT, 8'h02);
    regw(UOD_REG_MIT_STAT, 8'h01);
    regw(UOD_REG_MIT_STAT, 8'h02);
    regw(UOD_REG_MIT_STAT, 8'h03);
    regw(UOD_REG_T_NRR, 8'h10);
    regw(UOD_REG_T_NRR + 1, 8'h00);
    regw(UOD_REG_T_NRR, 8'h34);
    regw(UOD_REG_T_NRR + 1, 8'hF2);
    regw(UOD_REG_MIT_CMD, 8'h01);
    regw(UOD_REG_ECS_CMD, 8'h01);
    for (int addr = 'h10; addr < 'h90; addr++) regr(addr[7:0], data);
    reset_dut();
    init_done_now();

    // Latches: the low byte takes the whole value, updates meet the read
    for (int round = 0; round < 8; round++) begin
      int bases[17] = '{'h03, 'h2E, 'h48, 'h4D, 'h4F, 'h58, 'h68, 'h70, 'h73, 'h76, 'h7A, 'h94,
                        'h96, 'h98, 'hA0, 'hB2, 'hC8};
      foreach (bases[index]) begin
        int base = bases[index];
        regr(base[7:0], data);
        if (round[0]) randomize_standins();
        for (int offset = 1; offset < m_bytes[base]; offset++) begin
          regr(base[7:0] + offset[7:0], data);
          if (round[1]) randomize_standins();
        end
      end
    end

    // Update in the cycle of the low-byte read: the read and latch see the old value
    trn_ec   = 24'h123456;
    reg_req  = 1'b1;
    reg_wr   = 1'b0;
    reg_addr = UOD_REG_ECS_EC;
    @(negedge clk);
    reg_req = 1'b0;
    trn_ec = 24'hABCDEF;
    data = reg_rdata;
    regr(UOD_REG_ECS_EC + 1, data);
    checks++;
    if (data !== 8'h34) begin
      errors++;
      $error("ECS_EC byte 1 read 0x%02h after an update met the latch, expects 0x34", data);
    end
    tick();

    // Hardware clear of the arm bit against a write in the same cycle
    regw(UOD_REG_ECC_CTL, 8'h0F);
    enc_inj_done = 1'b1;
    regw(UOD_REG_ECC_CTL, 8'h04);
    regr(UOD_REG_ECC_CTL, data);
    checks++;
    if (data !== 8'h04) begin
      errors++;
      $error("ECC_CTL read 0x%02h, the write should win over the clear", data);
    end
    enc_inj_done = 1'b1;
    tick();
    regr(UOD_REG_ECC_CTL, data);
    checks++;
    if (data !== 8'h00) begin
      errors++;
      $error("ECC_CTL read 0x%02h, the arm bit should have cleared", data);
    end

    // Back-to-back reads and writes, one per cycle
    for (int index = 0; index < 200; index++) begin
      reg_req = 1'b1;
      reg_wr = $urandom_range(0, 1);
      reg_addr = $urandom_range(0, 'hCF);
      reg_wdata = $urandom;
      if (reg_addr == UOD_REG_T_RFCAB + 1 || reg_addr == UOD_REG_T_RFCSB + 1 ||
          reg_addr == UOD_REG_T_RFM + 1 || reg_addr == UOD_REG_T_ECSM + 1 ||
          reg_addr == UOD_REG_T_NRR + 1)
        reg_wr = 1'b0;
      if ($urandom_range(0, 7) == 0) randomize_standins();
      draw_chk_pulses();
      @(negedge clk);
    end
    tick();
  endtask

  // ==========================================================================
  // Reset in mid-traffic, then an access in the first cycle after reset
  // ==========================================================================

  task automatic test_reset();
    logic [7:0] data;
    int row_before, col_before;
    $display("test: reset");
    for (int round = 0; round < 4; round++) begin
      random_traffic(300 + round * 97);
      rst_n = 1'b0;
      row_init_done = 1'b0;
      ref_init_done = 1'b0;
      extra_busy = '0;
      @(negedge clk);
      @(negedge clk);

      // First cycle after reset: a register access and a command on each lane,
      // and a strap level that alternates from round to round
      rst_n = 1'b1;
      org_x4 = round[0];
      reg_req = 1'b1;
      reg_wr = round[0];
      reg_addr = round[0] ? UOD_REG_T_RCD : UOD_REG_T_RAS;
      reg_wdata = 8'd9;
      set_row(round[1] ? UOD_ROP_NRR : UOD_ROP_ACT, 4, 17'd1);
      set_col(UOD_COP_RD, 4);
      tick();
      expect_flag("row command in the first cycle after reset", UOD_VIOL_INIT, 1);
      expect_flag("RD in the first cycle after reset", UOD_VIOL_STATE, 1);
      regr(UOD_REG_T_RCD, data);
      regr(UOD_REG_STATUS, data);
      expect_bit("STATUS organization after reset", data[UOD_STATUS_ORG_X4], round[0]);
      tick(INIT_DELAY);
      init_done_now();
      clear_flags();
      row_before = n_row_dispatch;
      row_cmd(UOD_ROP_ACT, 4, 17'd1);
      tick(10);
      col_before = n_col_dispatch;
      col_cmd(UOD_COP_RD, 4);
      tick(4);
      expect_count("ACT after init done", n_row_dispatch - row_before, 1);
      expect_count("RD after init done", n_col_dispatch - col_before, 1);
    end
  endtask

  // ==========================================================================
  // Organization strap and column decode
  // ==========================================================================

  task automatic expect_bit(input string what, input logic actual, input logic expected);
    checks++;
    if (actual !== expected) begin
      errors++;
      $error("%s: %0b, test expects %0b", what, actual, expected);
    end
  endtask

  // Reset with the strap at the other level until the first cycle after
  // reset, and move the pin again as soon as it has been taken
  task automatic reset_org(input bit org);
    org_x4 = ~org;
    reset_dut();
    org_x4 = org;
    tick();
    org_x4 = ~org;
    tick(INIT_DELAY);
    init_done_now();
    tick(4);
    expect_bit("captured organization", cmd_org_x4, org);
  endtask

  task automatic test_strap();
    logic [7:0] data;
    logic [1:0] ops[3] = '{UOD_COP_RD, UOD_COP_WR, UOD_COP_WRM};
    logic [6:0] cols[5] = '{7'h01, 7'h40, 7'h55, 7'h2A, 7'h7F};
    logic [5:0] x8_codeword[5] = '{6'h01, 6'h00, 6'h15, 6'h2A, 6'h3F};
    logic [5:0] x4_codeword[5] = '{6'h00, 6'h20, 6'h2A, 6'h15, 6'h3F};
    bit x4_half[5] = '{1, 0, 1, 0, 1};
    $display("test: strap");

    // Levels 0, 1, 1, 0: a new value across a reset and the same value twice
    for (int round = 0; round < 4; round++) begin
      bit org = round[0] ^ round[1];
      org_x4 = ~org;
      reset_dut();
      org_x4 = org;
      regr(UOD_REG_STATUS, data);
      expect_bit("STATUS organization in the first cycle after reset", data[UOD_STATUS_ORG_X4], 0);
      org_x4 = ~org;
      regr(UOD_REG_STATUS, data);
      expect_bit("STATUS organization after the pin moved", data[UOD_STATUS_ORG_X4], org);
      tick(INIT_DELAY);
      init_done_now();

      // The pin moves before every column command and the decode ignores it
      row_cmd(UOD_ROP_ACT, 6, 17'd3);
      tick(30);
      foreach (cols[index]) begin
        int count_before = n_col_dispatch;
        org_x4 = ~org_x4;
        col_cmd(ops[index%3], 6, cols[index]);
        tick(12);
        expect_count($sformatf("column 0x%02h", cols[index]), n_col_dispatch - count_before, 1);
        expect_equal($sformatf("codeword of column 0x%02h, x4 %0b", cols[index], org), last_col_col,
                     org ? x4_codeword[index] : x8_codeword[index]);
        expect_bit($sformatf("half of column 0x%02h, x4 %0b", cols[index], org), last_col_half,
                   org ? x4_half[index] : 1'b0);
      end
      regr(UOD_REG_STATUS, data);
      expect_bit("STATUS organization after traffic", data[UOD_STATUS_ORG_X4], org);
      expect_bit("captured organization after traffic", cmd_org_x4, org);
    end

    // An x4 WR is spaced as a WR, not as the masked write it becomes
    reset_org(1);
    set_min(MIN_CCD_L_WR, 5);
    set_min(MIN_CCD_M, 8);
    spacing_case("x4 tCCD_L_WR", MIN_CCD_L_WR, 5);
    spacing_case("x4 tCCD_L_WR", MIN_CCD_L_WR, 4);
    spacing_case("x4 tCCD_M", MIN_CCD_M, 8);
    spacing_case("x4 tCCD_M", MIN_CCD_M, 7);
    restore_minima();

    random_traffic(RANDOM_CYCLES / 4);
    tick(20);
    reset_org(0);
  endtask

  // ==========================================================================
  // Self-checking tree registers
  // ==========================================================================

  task automatic expect_byte(input string what, input logic [7:0] actual,
                             input logic [7:0] expected);
    checks++;
    if (actual !== expected) begin
      errors++;
      $error("%s: read 0x%02h, test expects 0x%02h", what, actual, expected);
    end
  endtask

  task automatic expect_chk(input string what, input bit wr, input bit rd, input int count);
    logic [7:0] low, high;
    regr(UOD_REG_CHK_FAULT, low);
    regr(UOD_REG_CHK_FAULT + 1, high);
    expect_byte({what, ", CHK_FAULT low byte"}, low, {6'b000000, rd, wr});
    expect_byte({what, ", CHK_FAULT count"}, high, count[7:0]);
  endtask

  // Fault pulses in one cycle, beside any access already set up for it
  task automatic chk_pulse(input bit wr, input bit rd);
    chk_wr_fail = wr;
    chk_rd_fail = rd;
    tick();
  endtask

  task automatic chk_clear(input bit wr = 0, input bit rd = 0);
    regw_now(UOD_REG_CHK_CMD, 8'h01);
    chk_pulse(wr, rd);
  endtask

  // Clear, then count up to the given value in cycles of two pulses
  task automatic chk_count_to(input int count);
    chk_clear();
    repeat (count / 2) chk_pulse(1, 1);
    if (count % 2 != 0) chk_pulse(0, 1);
  endtask

  task automatic test_checks();
    logic [7:0] data;
    logic [7:0] positions[6] = '{8'h00, 8'h80, 8'h87, 8'h88, 8'hFF, 8'h5A};
    int tops[4] = '{100, 253, 252, 254};
    int saved_rate = chk_rate;
    int saved_burst = chk_burst;
    $display("test: checks");
    chk_rate = 0;
    chk_burst = 0;
    chk_burst_left = 0;
    tick();

    // Sticky bits and count, one pulse and both pulses
    chk_clear();
    expect_chk("clear with no pulse", 0, 0, 0);
    chk_pulse(1, 0);
    expect_chk("write check pulse", 1, 0, 1);
    chk_pulse(0, 1);
    expect_chk("read check pulse", 1, 1, 2);
    chk_pulse(1, 1);
    expect_chk("both pulses at count 2", 1, 1, 4);
    regr(UOD_REG_CHK_CMD, data);
    expect_byte("CHK_CMD read", data, 8'h00);

    // Read in the cycle of a pulse: the old value, and the latch takes the old count
    chk_clear();
    reg_req  = 1'b1;
    reg_wr   = 1'b0;
    reg_addr = UOD_REG_CHK_FAULT;
    chk_pulse(1, 1);
    expect_byte("low byte read with both pulses", reg_rdata, 8'h00);
    regr(UOD_REG_CHK_FAULT + 1, data);
    expect_byte("count latched with both pulses", data, 8'h00);
    expect_chk("after the pulses met the read", 1, 1, 2);
    chk_pulse(1, 0);
    regr(UOD_REG_CHK_FAULT + 1, data);
    expect_byte("count held in the latch", data, 8'h02);
    expect_chk("after the latch was read", 1, 1, 3);

    // Clear against pulses in its own cycle
    chk_clear(1, 0);
    expect_chk("clear with a write check pulse", 1, 0, 1);
    chk_pulse(1, 1);
    chk_clear(0, 1);
    expect_chk("clear with a read check pulse", 0, 1, 1);
    chk_clear(1, 1);
    expect_chk("clear with both pulses", 1, 1, 2);
    chk_clear();
    expect_chk("clear after both pulses", 0, 0, 0);
    chk_pulse(1, 0);
    regw(UOD_REG_CHK_CMD, 8'hFE);
    expect_chk("CHK_CMD write with bit 0 low", 1, 0, 1);

    // Adding two below the top, at 253, 254 and 255
    foreach (tops[index]) begin
      chk_count_to(tops[index]);
      expect_chk($sformatf("count %0d", tops[index]), 1, 1, tops[index]);
      chk_pulse(1, 1);
      expect_chk($sformatf("both pulses at count %0d", tops[index]), 1, 1,
                 tops[index] + 2 > 255 ? 255 : tops[index] + 2);
    end
    chk_pulse(1, 1);
    expect_chk("both pulses at count 255", 1, 1, 255);
    chk_pulse(0, 1);
    expect_chk("one pulse at count 255", 1, 1, 255);
    chk_count_to(254);
    chk_pulse(1, 0);
    expect_chk("one pulse at count 254", 1, 1, 255);

    // A long burst saturates, and a clear at 255 keeps its own pulses
    chk_clear();
    repeat (400) chk_pulse($urandom_range(0, 1), 1'b1);
    expect_chk("burst of 400 cycles", 1, 1, 255);
    chk_clear(1, 1);
    expect_chk("clear at count 255 with both pulses", 1, 1, 2);

    // Test enables and position
    foreach (positions[index]) begin
      regw(UOD_REG_CHK_TEST, positions[index]);
      regw(UOD_REG_CHK_TPOS, positions[index]);
      expect_bit("reg_chk_test_wr", reg_chk_test_wr, positions[index][0]);
      expect_bit("reg_chk_test_rd", reg_chk_test_rd, positions[index][1]);
      expect_equal("reg_chk_tpos", reg_chk_tpos, positions[index]);
      regr(UOD_REG_CHK_TEST, data);
      expect_byte("CHK_TEST readback", data, positions[index] & 8'h03);
      regr(UOD_REG_CHK_TPOS, data);
      expect_byte("CHK_TPOS readback", data, positions[index]);
    end
    chk_pulse(1, 1);
    expect_chk("test writes leave the faults alone", 1, 1, 4);

    // Reset in the middle clears all four, even with pulses held through it
    regw(UOD_REG_CHK_TEST, 8'h03);
    regw(UOD_REG_CHK_TPOS, 8'h77);
    regr(UOD_REG_CHK_FAULT, data);
    rst_n = 1'b0;
    row_init_done = 1'b0;
    ref_init_done = 1'b0;
    chk_wr_fail = 1'b1;
    chk_rd_fail = 1'b1;
    @(negedge clk);
    @(negedge clk);
    expect_bit("reg_chk_test_wr in reset", reg_chk_test_wr, 1'b0);
    expect_bit("reg_chk_test_rd in reset", reg_chk_test_rd, 1'b0);
    expect_equal("reg_chk_tpos in reset", reg_chk_tpos, 8'h00);
    rst_n = 1'b1;
    chk_wr_fail = 1'b0;
    chk_rd_fail = 1'b0;
    regr(UOD_REG_CHK_FAULT + 1, data);
    expect_byte("CHK_FAULT count latch after reset", data, 8'h00);
    expect_chk("after reset", 0, 0, 0);
    regr(UOD_REG_CHK_TEST, data);
    expect_byte("CHK_TEST after reset", data, 8'h00);
    regr(UOD_REG_CHK_TPOS, data);
    expect_byte("CHK_TPOS after reset", data, 8'h00);
    tick(INIT_DELAY);
    init_done_now();
    tick(4);

    chk_rate  = saved_rate;
    chk_burst = saved_burst;
  endtask

  // ==========================================================================
  // Log registers
  // ==========================================================================

  localparam logic [63:0] LOG_ENTRY_MASK = 64'h07FF_FFFF_FFFF_FFFF;

  // The write is set up, the pulse checked low in the write's own cycle, high
  // in the next and low again after.
  task automatic log_clear(input logic [7:0] data, input bit pulse);
    regw_now(UOD_REG_LOG_CMD, data);
    expect_bit("reg_log_clr in the cycle of the LOG_CMD write", reg_log_clr, 1'b0);
    tick();
    expect_bit($sformatf("reg_log_clr in the cycle after LOG_CMD 0x%02h", data), reg_log_clr,
               pulse);
    tick();
    expect_bit("reg_log_clr two cycles after the LOG_CMD write", reg_log_clr, 1'b0);
  endtask

  task automatic expect_entry(input string what, input logic [63:0] value);
    logic [7:0] data;
    for (int offset = 0; offset < 8; offset++) begin
      regr(UOD_REG_LOG_ENTRY + offset[7:0], data);
      expect_byte($sformatf("%s, LOG_ENTRY byte %0d", what, offset), data,
                  value[8*offset+:8] & LOG_ENTRY_MASK[8*offset+:8]);
    end
  endtask

  task automatic test_log();
    logic [ 7:0] data;
    logic [63:0] first;
    logic [15:0] counts  [3];
    logic [ 7:0] bases   [3] = '{UOD_REG_LOG_EVENTS, UOD_REG_LOG_LOST, UOD_REG_LOG_MISSED};
    logic [ 7:0] unused  [4] = '{8'h91, 8'h93, 8'h9A, 8'h9F};
    $display("test: log");

    // Reset values
    reset_dut();
    expect_bit("reg_log_en in reset", reg_log_en, 1'b1);
    expect_equal("reg_log_idx in reset", reg_log_idx, 4'd0);
    init_done_now();
    regr(UOD_REG_LOG_CTL, data);
    expect_byte("LOG_CTL after reset", data, 8'h01);
    regr(UOD_REG_LOG_IDX, data);
    expect_byte("LOG_IDX after reset", data, 8'h00);

    // Enable and slot select, with the unused bits written high
    regw(UOD_REG_LOG_CTL, 8'hFE);
    expect_bit("reg_log_en after LOG_CTL 0xFE", reg_log_en, 1'b0);
    regr(UOD_REG_LOG_CTL, data);
    expect_byte("LOG_CTL after 0xFE", data, 8'h00);
    regw(UOD_REG_LOG_CTL, 8'h01);
    expect_bit("reg_log_en after LOG_CTL 0x01", reg_log_en, 1'b1);
    for (int slot = 0; slot < 16; slot++) begin
      regw(UOD_REG_LOG_IDX, {4'hA, slot[3:0]});
      expect_equal("reg_log_idx", reg_log_idx, slot[3:0]);
      regr(UOD_REG_LOG_IDX, data);
      expect_byte("LOG_IDX readback", data, {4'h0, slot[3:0]});
    end

    // Clear pulse, alone, with bit 0 low, and back to back
    log_clear(8'h01, 1'b1);
    log_clear(8'hFE, 1'b0);
    log_clear(8'hFF, 1'b1);
    regw(UOD_REG_LOG_CMD, 8'h01);
    expect_bit("first of two LOG_CMD writes", reg_log_clr, 1'b1);
    regw(UOD_REG_LOG_CMD, 8'h01);
    expect_bit("second of two LOG_CMD writes", reg_log_clr, 1'b1);
    tick();
    expect_bit("after two LOG_CMD writes", reg_log_clr, 1'b0);

    // A slot select written in one cycle applies to a low-byte read in the next
    foreach (log_slot[slot]) log_slot[slot] = {$urandom, $urandom} | 64'hF800_0000_0000_0000;
    for (int slot = 15; slot >= 0; slot -= 5) begin
      regw(UOD_REG_LOG_IDX, slot[7:0]);
      expect_entry($sformatf("slot %0d", slot), log_slot[slot]);
    end

    // Bytes 1 to 7 keep the latched entry while the slot and LOG_IDX move on
    first = log_slot[4];
    regw(UOD_REG_LOG_IDX, 8'd4);
    regr(UOD_REG_LOG_ENTRY, data);
    expect_byte("LOG_ENTRY byte 0 of slot 4", data, first[7:0]);
    log_slot[4] = ~first;
    regw(UOD_REG_LOG_IDX, 8'd9);
    for (int offset = 1; offset < 8; offset++) begin
      regr(UOD_REG_LOG_ENTRY + offset[7:0], data);
      expect_byte($sformatf("latched LOG_ENTRY byte %0d", offset), data,
                  first[8*offset+:8] & LOG_ENTRY_MASK[8*offset+:8]);
      log_slot[9] = {$urandom, $urandom};
    end

    // A slot update in the cycle of the low-byte read: the latch takes the old entry
    regw(UOD_REG_LOG_IDX, 8'd2);
    log_slot[2] = 64'h0123_4567_89AB_CDEF;
    reg_req = 1'b1;
    reg_wr = 1'b0;
    reg_addr = UOD_REG_LOG_ENTRY;
    @(negedge clk);
    reg_req = 1'b0;
    log_slot[2] = 64'h0765_4321_0FED_CBA9;
    expect_byte("LOG_ENTRY byte 0 against an update", reg_rdata, 8'hEF);
    regr(UOD_REG_LOG_ENTRY + 8'd1, data);
    expect_byte("LOG_ENTRY byte 1 against an update", data, 8'hCD);
    regr(UOD_REG_LOG_ENTRY + 8'd7, data);
    expect_byte("LOG_ENTRY byte 7 against an update", data, 8'h01);

    // Counters: the high byte reads the value of the low byte's read
    foreach (bases[index]) begin
      counts[index] = 16'h1234 + 16'(index * 16'h1111);
      case (index)
        0: log_events = counts[index];
        1: log_lost = counts[index];
        default: log_missed = counts[index];
      endcase
      regr(bases[index], data);
      expect_byte($sformatf("counter 0x%02h low byte", bases[index]), data, counts[index][7:0]);
      {log_events, log_lost, log_missed} = {3{16'hFFFF}};
      regr(bases[index] + 8'd1, data);
      expect_byte($sformatf("counter 0x%02h high byte", bases[index]), data, counts[index][15:8]);
    end

    // Writes to the read-only registers change nothing, and unused addresses read 0
    {log_events, log_lost, log_missed} = {16'h0102, 16'h0304, 16'h0506};
    foreach (bases[index]) begin
      regw(bases[index], 8'hFF);
      regw(bases[index] + 8'd1, 8'hFF);
      regr(bases[index], data);
      expect_byte("counter after a write", data, 8'(2 * index + 2));
    end
    foreach (unused[index]) begin
      regw(unused[index], 8'hFF);
      regr(unused[index], data);
      expect_byte($sformatf("address 0x%02h", unused[index]), data, 8'h00);
    end
    for (int addr = 'hA8; addr < 256; addr++) begin
      if (m_kind[addr] != KIND_NONE) continue;
      regr(addr[7:0], data);
      expect_byte($sformatf("address 0x%02h", addr), data, 8'h00);
    end

    // Reset returns the control registers and empties the latches
    regw(UOD_REG_LOG_CTL, 8'h00);
    regw(UOD_REG_LOG_IDX, 8'd11);
    regr(UOD_REG_LOG_ENTRY, data);
    regr(UOD_REG_LOG_EVENTS, data);
    reset_dut();
    init_done_now();
    regr(UOD_REG_LOG_CTL, data);
    expect_byte("LOG_CTL after a reset in use", data, 8'h01);
    regr(UOD_REG_LOG_IDX, data);
    expect_byte("LOG_IDX after a reset in use", data, 8'h00);
    regr(UOD_REG_LOG_EVENTS + 8'd1, data);
    expect_byte("LOG_EVENTS latch after reset", data, 8'h00);
    for (int offset = 1; offset < 8; offset++) begin
      regr(UOD_REG_LOG_ENTRY + offset[7:0], data);
      expect_byte($sformatf("LOG_ENTRY latch byte %0d after reset", offset), data, 8'h00);
    end
    tick(4);
  endtask

  // ==========================================================================
  // Hard-table refusal and untrusted rows
  // ==========================================================================

  task automatic untrust_pulse(input int bank);
    row_rtab_untrust_valid = 1'b1;
    row_rtab_untrust_bank  = bank[4:0];
  endtask

  // An ACT in the current cycle, the row unit's untrust pulse in its cycle 4
  // and a column command at the given gap (0 for none)
  task automatic act_untrusted(input int bank, input int gap, input logic [1:0] op);
    set_row(UOD_ROP_ACT, bank, 17'd40);
    tick();
    for (int offset = 1; offset <= 6; offset++) begin
      if (offset == gap) set_col(op, bank, 7'd3);
      if (offset == 4) untrust_pulse(bank);
      tick();
    end
  endtask

  task automatic expect_open(input string what, input int bank, input bit expected);
    checks++;
    if (cmd_open_banks[bank] !== expected) begin
      errors++;
      $error("%s: bank %0d open %b, test expects %b", what, bank, cmd_open_banks[bank], expected);
    end
  endtask

  // A RD to the bank once every minimum has passed, which must be executed
  task automatic expect_trusted(input string what, input int bank);
    int col_before;
    tick(20);
    col_before = n_col_dispatch;
    col_cmd(UOD_COP_RD, bank, 7'd9);
    tick(4);
    expect_count({what, ", later RD"}, n_col_dispatch - col_before, 1);
    expect_flag({what, ", later RD"}, UOD_VIOL_TABLE, 0);
  endtask

  task automatic test_rtab();
    int row_before, slot_before, nrr_before, col_before;
    logic [1:0] op;
    $display("test: rtab");

    // ACT to a refused bank: no dispatch, no open bank, no spacing effect
    quiet();
    row_rtab_refuse[7] = 1'b1;
    {row_before, slot_before, col_before} = {n_row_dispatch, n_slot_dispatch, n_col_dispatch};
    row_cmd(UOD_ROP_ACT, 7, 17'd5);
    tick(4);
    expect_count("ACT to a refused bank", n_row_dispatch - row_before, 0);
    expect_open("ACT to a refused bank", 7, 0);
    expect_first("ACT to a refused bank", UOD_VIOL_TABLE, 7);
    expect_flag("ACT to a refused bank", UOD_VIOL_SPACING, 0);
    quiet();
    row_before = n_row_dispatch;
    row_cmd(UOD_ROP_ACT, 7, 17'd5);
    row_cmd(UOD_ROP_ACT, 6, 17'd5);
    row_rtab_refuse[7] = 1'b0;
    tick();
    row_cmd(UOD_ROP_ACT, 7, 17'd5);
    tick(4);
    expect_count("refused ACT beside ACTs at tRRD_L and tRC", n_row_dispatch - row_before, 2);
    expect_flag("refused ACT counts for no minimum", UOD_VIOL_SPACING, 0);
    expect_flag("refused ACT sets the table flag", UOD_VIOL_TABLE, 1);
    quiet();
    row_rtab_refuse[7] = 1'b1;
    row_cmd(UOD_ROP_ACT, 7, 17'd5);
    tick(10);
    col_before = n_col_dispatch;
    col_cmd(UOD_COP_RD, 7);
    expect_dropped("RD after a refused ACT", UOD_VIOL_STATE, n_row_dispatch, n_slot_dispatch,
                   col_before);
    row_rtab_refuse[7] = 1'b0;

    // NRR to a refused bank opens no slot
    quiet();
    row_rtab_refuse[8] = 1'b1;
    nrr_dropped("NRR to a refused bank", 8, UOD_VIOL_TABLE, 8);
    row_rtab_refuse[8] = 1'b0;
    row_before = n_row_dispatch;
    row_cmd(UOD_ROP_ACT, 8, 17'd6);
    tick(4);
    expect_count("ACT after a refused NRR", n_row_dispatch - row_before, 1);
    expect_flag("ACT after a refused NRR", UOD_VIOL_SLOT, 0);

    // Drop priority: init, slot and state come before table
    quiet();
    row_rtab_refuse[9] = 1'b1;
    row_init_done = 1'b0;
    row_cmd(UOD_ROP_ACT, 9, 17'd1);
    row_init_done = 1'b1;
    expect_first("ACT before init done to a refused bank", UOD_VIOL_INIT, 9);
    expect_flag("ACT before init done to a refused bank", UOD_VIOL_TABLE, 0);
    quiet();
    extra_busy[9] = 1'b1;
    row_cmd(UOD_ROP_ACT, 9, 17'd1);
    row_cmd(UOD_ROP_NRR, 9, 17'd1);
    tick();
    extra_busy[9] = 1'b0;
    expect_first("ACT and NRR to a busy refused bank", UOD_VIOL_SLOT, 9);
    expect_flag("ACT and NRR to a busy refused bank", UOD_VIOL_TABLE, 0);
    quiet();
    row_rtab_refuse[9] = 1'b0;
    row_cmd(UOD_ROP_ACT, 9, 17'd1);
    tick(30);
    clear_flags();
    row_rtab_refuse[9] = 1'b1;
    row_cmd(UOD_ROP_ACT, 9, 17'd2);
    row_cmd(UOD_ROP_NRR, 9, 17'd2);
    expect_first("ACT and NRR to an open refused bank", UOD_VIOL_STATE, 9);
    expect_flag("ACT and NRR to an open refused bank", UOD_VIOL_TABLE, 0);

    // A refused bank still takes PRE, PREA and slot commands
    clear_flags();
    {row_before, slot_before} = {n_row_dispatch, n_slot_dispatch};
    row_cmd(UOD_ROP_PRE, 9);
    tick(20);
    row_rtab_refuse = '1;
    row_cmd(UOD_ROP_PREA, 0);
    tick(20);
    row_cmd(UOD_ROP_REFAB, 0);
    tick(200);
    row_cmd(UOD_ROP_RFM, 9);
    tick(200);
    expect_count("PRE and PREA in refused banks", n_row_dispatch - row_before, 2);
    expect_count("slots over refused banks", n_slot_dispatch - slot_before, 2);
    expect_no_flags("PRE, PREA and slots in refused banks");
    row_rtab_refuse = '0;

    // Column commands at gaps 1 to 6 after the detecting ACT: at gaps 1 and 2
    // an x8 WR breaks tRCD and is executed and the others fall under the tRCD
    // floor, and from gap 3 on they are dropped with the table flag
    for (int gap = 1; gap <= 6; gap++) begin
      op = 2'(gap % 3);
      quiet();
      col_before = n_col_dispatch;
      act_untrusted(10, gap, op);
      tick(4);
      if (gap <= 2 && (op != UOD_COP_WR || cmd_org_x4)) begin
        expect_count($sformatf("op %0d at gap %0d", op, gap), n_col_dispatch - col_before, 0);
        expect_first($sformatf("op %0d at gap %0d", op, gap), UOD_VIOL_STATE, 10);
        expect_flag($sformatf("op %0d at gap %0d", op, gap), UOD_VIOL_TABLE, 0);
      end else if (gap <= 2) begin
        expect_count($sformatf("op %0d at gap %0d", op, gap), n_col_dispatch - col_before, 1);
        expect_first($sformatf("op %0d at gap %0d", op, gap), UOD_VIOL_SPACING, 10);
        expect_flag($sformatf("op %0d at gap %0d", op, gap), UOD_VIOL_TABLE, 0);
      end else begin
        expect_count($sformatf("op %0d at gap %0d", op, gap), n_col_dispatch - col_before, 0);
        expect_first($sformatf("op %0d at gap %0d", op, gap), UOD_VIOL_TABLE, 10);
        expect_flag($sformatf("op %0d at gap %0d", op, gap), UOD_VIOL_SPACING, 0);
      end
      clear_flags();
      col_before = n_col_dispatch;
      col_cmd(op, 10, 7'd4);
      tick(4);
      expect_count($sformatf("op %0d to the untrusted row later", op),
                   n_col_dispatch - col_before, 0);
      expect_flag($sformatf("op %0d to the untrusted row later", op), UOD_VIOL_TABLE, 1);
    end

    // PRE clears the mark, and a column command in the PRE's cycle still sees it
    quiet();
    act_untrusted(11, 0, UOD_COP_RD);
    tick(20);
    {row_before, col_before} = {n_row_dispatch, n_col_dispatch};
    set_row(UOD_ROP_PRE, 11);
    set_col(UOD_COP_WR, 11, 7'd2);
    tick(4);
    expect_count("PRE with a WR to its untrusted row, row", n_row_dispatch - row_before, 1);
    expect_count("PRE with a WR to its untrusted row, column", n_col_dispatch - col_before, 0);
    expect_first("PRE with a WR to its untrusted row", UOD_VIOL_TABLE, 11);
    expect_open("PRE of an untrusted row", 11, 0);
    tick(20);
    clear_flags();
    row_cmd(UOD_ROP_ACT, 11, 17'd41);
    expect_trusted("ACT after the PRE of an untrusted row", 11);

    // PREA clears every mark
    quiet();
    act_untrusted(12, 0, UOD_COP_RD);
    act_untrusted(13, 0, UOD_COP_RD);
    tick(20);
    row_cmd(UOD_ROP_PREA, 0);
    tick(20);
    row_cmd(UOD_ROP_ACT, 12, 17'd1);
    tick(2);
    row_cmd(UOD_ROP_ACT, 13, 17'd1);
    expect_trusted("ACT after PREA, bank 12", 12);
    expect_trusted("ACT after PREA, bank 13", 13);

    // A PRE whose cycle 1 is the pulse cycle closes the bank and leaves no
    // mark. The RD in the same cycle sees the pulse and is dropped.
    quiet();
    {row_before, col_before} = {n_row_dispatch, n_col_dispatch};
    set_row(UOD_ROP_ACT, 15, 17'd40);
    tick(3);
    set_row(UOD_ROP_PRE, 15);
    set_col(UOD_COP_RD, 15, 7'd1);
    tick();
    untrust_pulse(15);
    tick(4);
    expect_count("PRE in the pulse cycle, row", n_row_dispatch - row_before, 2);
    expect_count("RD in the pulse cycle", n_col_dispatch - col_before, 0);
    expect_open("PRE in the pulse cycle", 15, 0);
    expect_bit("no mark after a PRE in the pulse cycle", u_cmd.cmd_untrust_q[15], 1'b0);
    expect_flag("PRE in the pulse cycle breaks tRAS", UOD_VIOL_SPACING, 1);
    expect_flag("RD in the pulse cycle", UOD_VIOL_TABLE, 1);
    quiet();
    row_cmd(UOD_ROP_ACT, 15, 17'd42);
    expect_trusted("ACT after a PRE in the pulse cycle", 15);

    // A pulse for a closed bank marks nothing
    quiet();
    untrust_pulse(16);
    tick();
    row_cmd(UOD_ROP_ACT, 16, 17'd3);
    expect_trusted("ACT after a pulse on a closed bank", 16);

    // Column drop priority: slot and state before table
    quiet();
    act_untrusted(17, 0, UOD_COP_RD);
    tick(20);
    clear_flags();
    extra_busy[17] = 1'b1;
    col_cmd(UOD_COP_RD, 17);
    tick();
    extra_busy[17] = 1'b0;
    expect_first("RD to a busy untrusted row", UOD_VIOL_SLOT, 17);
    expect_flag("RD to a busy untrusted row", UOD_VIOL_TABLE, 0);
    quiet();
    set_col(UOD_COP_WRM, 18);
    untrust_pulse(18);
    tick();
    expect_first("WRM to a closed bank with a pulse", UOD_VIOL_STATE, 18);
    expect_flag("WRM to a closed bank with a pulse", UOD_VIOL_TABLE, 0);

    // First-violation latch with the table class
    quiet();
    act_untrusted(22, 0, UOD_COP_RD);
    row_cmd(UOD_ROP_ACT, 21, 17'd7);
    tick(20);
    clear_flags();
    row_rtab_refuse[7] = 1'b1;
    set_row(UOD_ROP_ACT, 7, 17'd1);
    set_col(UOD_COP_RD, 22);
    tick();
    expect_first("refused ACT beside an untrusted RD", UOD_VIOL_TABLE, 7);
    clear_flags();
    set_row(UOD_ROP_ACT, 21, 17'd1);
    set_col(UOD_COP_RD, 22);
    tick();
    expect_first("ACT to an open bank beside an untrusted RD", UOD_VIOL_STATE, 21);
    expect_flag("ACT to an open bank beside an untrusted RD", UOD_VIOL_TABLE, 1);
    clear_flags();
    set_row(UOD_ROP_ACT, 7, 17'd1);
    tick();
    mit_bo_viol_valid = 1'b1;
    mit_bo_viol_bank  = 5'd30;
    tick();
    expect_first("refused ACT beside a back-off event", UOD_VIOL_BACKOFF, 30);
    clear_flags();
    set_col(UOD_COP_WR, 22);
    tick();
    ref_ref_viol_valid = 1'b1;
    ref_ref_viol_bank  = 5'd29;
    tick();
    expect_first("untrusted WR beside a refresh event", UOD_VIOL_REFRESH, 29);
    clear_flags();
    row_cmd(UOD_ROP_PRE, 21);
    tick(20);
    row_cmd(UOD_ROP_ACT, 21, 17'd2);
    set_row(UOD_ROP_ACT, 7, 17'd1);
    set_col(UOD_COP_RD, 21);
    tick();
    expect_first("refused ACT beside a RD under the tRCD floor", UOD_VIOL_STATE, 21);
    row_rtab_refuse[7] = 1'b0;

    // The table flag is cleared through VIOL bit 6 alone
    clear_flags();
    col_cmd(UOD_COP_RD, 22);
    mit_bo_viol_valid = 1'b1;
    tick();
    expect_flag("table and back-off flags", UOD_VIOL_TABLE, 1);
    regw(UOD_REG_VIOL, 8'h40);
    expect_flag("table flag after its clear", UOD_VIOL_TABLE, 0);
    expect_flag("back-off flag after the table clear", UOD_VIOL_BACKOFF, 1);

    // Reset clears the marks
    quiet();
    act_untrusted(23, 0, UOD_COP_RD);
    tick(5);
    reset_dut();
    tick(INIT_DELAY);
    init_done_now();
    tick(4);
    row_cmd(UOD_ROP_ACT, 23, 17'd8);
    expect_trusted("ACT after a reset that met a mark", 23);
  endtask

  // ==========================================================================
  // Random traffic
  // ==========================================================================

  // ==========================================================================
  // Column commands under the tRCD floor
  // ==========================================================================

  // ACT to bank 6 in cycle c, then one column command in c+gap
  task automatic floor_case(input string what, input logic [1:0] op, input int gap,
                            input bit executed, input int class_index);
    int col_before;
    quiet();
    col_before = n_col_dispatch;
    row_cmd(UOD_ROP_ACT, 6, 17'd5);
    tick(gap - 1);
    col_cmd(op, 6, 7'd2);
    tick(4);
    expect_count(what, n_col_dispatch - col_before, int'(executed));
    expect_first(what, class_index, 6);
  endtask

  task automatic test_rcd_floor();
    int col_before;
    $display("test: rcd_floor");
    if (cmd_org_x4) reset_org(1'b0);
    n_floor_drop = 0;

    // x8: reads and masked writes dropped at gaps 1 and 2, WR executed
    for (int gap = 1; gap <= 3; gap++) begin
      floor_case($sformatf("x8 RD at gap %0d", gap), UOD_COP_RD, gap, gap == 3,
                 gap == 3 ? UOD_VIOL_SPACING : UOD_VIOL_STATE);
      floor_case($sformatf("x8 WRM at gap %0d", gap), UOD_COP_WRM, gap, gap == 3,
                 gap == 3 ? UOD_VIOL_SPACING : UOD_VIOL_STATE);
      floor_case($sformatf("x8 WR at gap %0d", gap), UOD_COP_WR, gap, 1, UOD_VIOL_SPACING);
    end

    // At the programmed floor a RD at gap 3 is clean
    set_min(MIN_RCD, 0);
    quiet();
    col_before = n_col_dispatch;
    row_cmd(UOD_ROP_ACT, 6, 17'd5);
    tick(2);
    col_cmd(UOD_COP_RD, 6);
    tick(4);
    expect_count("RD at gap 3 with tRCD at its floor", n_col_dispatch - col_before, 1);
    expect_no_flags("RD at gap 3 with tRCD at its floor");

    // A dropped RD is no earlier command for tRTW
    quiet();
    col_before = n_col_dispatch;
    row_cmd(UOD_ROP_ACT, 6, 17'd5);
    tick(1);
    col_cmd(UOD_COP_RD, 6);
    tick(1);
    col_cmd(UOD_COP_WR, 6);
    tick(4);
    expect_count("WR two cycles after a dropped RD", n_col_dispatch - col_before, 1);
    expect_first("WR two cycles after a dropped RD", UOD_VIOL_STATE, 6);
    expect_flag("WR two cycles after a dropped RD", UOD_VIOL_SPACING, 0);

    // The slot flag ranks before the floor
    quiet();
    row_cmd(UOD_ROP_ACT, 6, 17'd5);
    extra_busy[6] = 1'b1;
    col_cmd(UOD_COP_RD, 6);
    tick(2);
    extra_busy[6] = 1'b0;
    expect_first("RD at gap 1 to a bank inside a slot", UOD_VIOL_SLOT, 6);
    expect_flag("RD at gap 1 to a bank inside a slot", UOD_VIOL_STATE, 0);
    restore_minima();

    // x4: every write reads the array, so a WR is dropped too
    reset_org(1'b1);
    for (int gap = 1; gap <= 3; gap++) begin
      floor_case($sformatf("x4 WR at gap %0d", gap), UOD_COP_WR, gap, gap == 3,
                 gap == 3 ? UOD_VIOL_SPACING : UOD_VIOL_STATE);
      floor_case($sformatf("x4 RD at gap %0d", gap), UOD_COP_RD, gap, gap == 3,
                 gap == 3 ? UOD_VIOL_SPACING : UOD_VIOL_STATE);
    end
    reset_org(1'b0);
    checks++;
    if (n_floor_drop != 9) begin
      errors++;
      $error("%0d column commands fell under the tRCD floor, test expects 9", n_floor_drop);
    end
  endtask

  // ==========================================================================
  // PRE and slot commands under the array floors
  // ==========================================================================

  // Dispatches since the given counts, then the first violation (-1: none)
  task automatic expect_floor(input string what, input int row_before, input int slot_before,
                              input int rows, input int slots, input int class_index,
                              input int bank);
    tick(4);
    expect_count({what, " row"}, n_row_dispatch - row_before, rows);
    expect_count({what, " slot"}, n_slot_dispatch - slot_before, slots);
    if (class_index < 0) expect_no_flags(what);
    else expect_first(what, class_index, bank);
  endtask

  // ACT to bank 21 in cycle c, then a PRE or PREA in c+gap
  task automatic pre_after_act(input logic [2:0] op, input int gap);
    int row_before, slot_before;
    bit executed = gap >= 2;
    string what = $sformatf("%s at gap %0d after the ACT", op == UOD_ROP_PRE ? "PRE" : "PREA",
                            gap);
    quiet();
    {row_before, slot_before} = {n_row_dispatch, n_slot_dispatch};
    row_cmd(UOD_ROP_ACT, 21, 17'd9);
    tick(gap - 1);
    row_cmd(op, 21);
    expect_floor(what, row_before, slot_before, 1 + int'(executed), 0,
                 executed ? UOD_VIOL_SPACING : UOD_VIOL_STATE, 21);
    expect_open(what, 21, !executed);
    expect_flag(what, UOD_VIOL_SPACING, executed);
  endtask

  // WR or WRM to open bank 21 in cycle w, then a PRE or PREA in w+gap
  task automatic pre_after_write(input logic [1:0] col_op, input logic [2:0] op, input int gap);
    int row_before, slot_before, col_before;
    bit executed = gap >= 2;
    string what = $sformatf("%s%s at gap %0d after %s", cmd_org_x4 ? "x4 " : "",
                            op == UOD_ROP_PRE ? "PRE" : "PREA", gap,
                            col_op == UOD_COP_WR ? "WR" : "WRM");
    quiet();
    row_cmd(UOD_ROP_ACT, 21, 17'd9);
    tick(30);
    {row_before, slot_before, col_before} = {n_row_dispatch, n_slot_dispatch, n_col_dispatch};
    set_col(col_op, 21, 7'd3);
    if (gap == 0) begin
      set_row(op, 21);
      tick();
    end else begin
      tick(gap);
      row_cmd(op, 21);
    end
    expect_floor(what, row_before, slot_before, int'(executed), 0,
                 executed ? UOD_VIOL_SPACING : UOD_VIOL_STATE, 21);
    expect_count({what, " column"}, n_col_dispatch - col_before, 1);
    expect_open(what, 21, !executed);
  endtask

  // PRE or PREA to bank 8 in cycle t, then a slot command in t+gap
  task automatic slot_after_pre(input logic [2:0] close_op, input logic [2:0] slot_op,
                                input int slot_bank, input int gap, input bit executed,
                                input int class_index, input int first_bank);
    int row_before, slot_before, nrr_before;
    string what = $sformatf("slot op %0d at gap %0d after %s", slot_op, gap,
                            close_op == UOD_ROP_PRE ? "PRE" : "PREA");
    quiet();
    row_cmd(UOD_ROP_ACT, 8, 17'd50);
    tick(30);
    {row_before, slot_before, nrr_before} = {n_row_dispatch, n_slot_dispatch, n_nrr_dispatch};
    row_cmd(close_op, 8);
    tick(gap - 1);
    row_cmd(slot_op, slot_bank, 17'd50);
    expect_floor(what, row_before, slot_before, 1, int'(executed), class_index, first_bank);
    if (slot_op == UOD_ROP_NRR)
      expect_count({what, " lookup"}, n_nrr_dispatch - nrr_before, int'(executed));
    tick(200);
  endtask

  task automatic test_pre_floor();
    int row_before, slot_before, col_before;
    logic [2:0] slots[5] = '{UOD_ROP_RFM, UOD_ROP_NRR, UOD_ROP_REFSB, UOD_ROP_REFAB, UOD_ROP_ECSM};
    $display("test: pre_floor");
    n_array_floor_drop = 0;
    if (cmd_org_x4) reset_org(1'b0);
    restore_minima();

    // PRE and PREA after the ACT of their bank
    for (int gap = 1; gap <= 2; gap++) begin
      pre_after_act(UOD_ROP_PRE, gap);
      pre_after_act(UOD_ROP_PREA, gap);
    end

    // PRE and PREA beside or after a write of their bank
    for (int gap = 0; gap <= 2; gap++) begin
      pre_after_write(UOD_COP_WR, UOD_ROP_PRE, gap);
      pre_after_write(UOD_COP_WRM, UOD_ROP_PRE, gap);
      pre_after_write(UOD_COP_WR, UOD_ROP_PREA, gap);
    end

    // PREA owed by two banks, with a lower open bank that owes nothing
    quiet();
    row_cmd(UOD_ROP_ACT, 2, 17'd1);
    tick(30);
    row_cmd(UOD_ROP_ACT, 21, 17'd9);
    tick(30);
    {row_before, slot_before} = {n_row_dispatch, n_slot_dispatch};
    set_row(UOD_ROP_ACT, 14, 17'd37);
    set_col(UOD_COP_WR, 21, 7'd3);
    tick();
    row_cmd(UOD_ROP_PREA, 0);
    expect_floor("PREA after an ACT and a WR", row_before, slot_before, 1, 0, UOD_VIOL_STATE, 14);
    expect_open("PREA after an ACT and a WR, bank 2", 2, 1);
    expect_open("PREA after an ACT and a WR, bank 14", 14, 1);
    expect_open("PREA after an ACT and a WR, bank 21", 21, 1);

    // A write dropped under the tRCD floor leaves its bank nothing to owe
    quiet();
    {row_before, slot_before, col_before} = {n_row_dispatch, n_slot_dispatch, n_col_dispatch};
    row_cmd(UOD_ROP_ACT, 6, 17'd5);
    tick(1);
    set_col(UOD_COP_WRM, 6, 7'd2);
    set_row(UOD_ROP_PRE, 6);
    tick();
    expect_floor("PRE beside a dropped WRM", row_before, slot_before, 2, 0, UOD_VIOL_SPACING, 6);
    expect_count("PRE beside a dropped WRM, column", n_col_dispatch - col_before, 0);
    expect_open("PRE beside a dropped WRM", 6, 0);

    // x4 WR
    reset_org(1'b1);
    for (int gap = 0; gap <= 2; gap++) pre_after_write(UOD_COP_WR, UOD_ROP_PRE, gap);
    reset_org(1'b0);

    // Every slot kind one and two cycles after a PRE or PREA of a covered bank
    for (int index = 0; index < 5; index++) begin
      int bank = (slots[index] == UOD_ROP_REFSB) ? 0 : 8;
      bit one_bank = slots[index] == UOD_ROP_RFM || slots[index] == UOD_ROP_NRR;
      for (int gap = 1; gap <= 2; gap++) begin
        slot_after_pre(UOD_ROP_PRE, slots[index], bank, gap, gap == 2,
                       gap == 2 ? UOD_VIOL_SPACING : UOD_VIOL_STATE, 8);
        slot_after_pre(UOD_ROP_PREA, slots[index], bank, gap, gap == 2,
                       gap == 2 ? UOD_VIOL_SPACING : UOD_VIOL_STATE, one_bank ? 8 : 0);
      end
    end

    // No window for a REFSB that misses the bank, or after a PRE to a closed bank
    slot_after_pre(UOD_ROP_PRE, UOD_ROP_REFSB, 1, 1, 1, -1, 0);
    quiet();
    {row_before, slot_before} = {n_row_dispatch, n_slot_dispatch};
    row_cmd(UOD_ROP_PRE, 8);
    row_cmd(UOD_ROP_RFM, 8);
    expect_floor("RFM after a PRE to a closed bank", row_before, slot_before, 0, 1, -1, 0);
    tick(200);

    // The open-bank check names its bank first, and the state flag ranks
    // before the table
    quiet();
    row_cmd(UOD_ROP_ACT, 3, 17'd1);
    row_cmd(UOD_ROP_ACT, 8, 17'd50);
    tick(30);
    {row_before, slot_before} = {n_row_dispatch, n_slot_dispatch};
    row_cmd(UOD_ROP_PRE, 8);
    row_cmd(UOD_ROP_REFAB, 0);
    expect_floor("REFAB after a PRE with bank 3 open", row_before, slot_before, 1, 0,
                 UOD_VIOL_STATE, 3);
    quiet();
    row_cmd(UOD_ROP_ACT, 8, 17'd50);
    tick(30);
    {row_before, slot_before, col_before} = {n_row_dispatch, n_slot_dispatch, n_nrr_dispatch};
    row_cmd(UOD_ROP_PRE, 8);
    row_rtab_refuse[8] = 1'b1;
    row_cmd(UOD_ROP_NRR, 8, 17'd77);
    expect_floor("NRR to a refused bank after a PRE", row_before, slot_before, 1, 0,
                 UOD_VIOL_STATE, 8);
    expect_count("NRR to a refused bank after a PRE, lookup", n_nrr_dispatch - col_before, 0);
    expect_flag("NRR to a refused bank after a PRE", UOD_VIOL_TABLE, 0);
    row_rtab_refuse[8] = 1'b0;
    checks++;
    if (n_array_floor_drop != 22) begin
      errors++;
      $error("%0d commands fell under the array floors, test expects 22", n_array_floor_drop);
    end
  endtask

  // ==========================================================================
  // Self-test start decision and period
  // ==========================================================================

  // BIST_CMD start written in cycle t with an optional row command in t
  task automatic start_case(input string what, input bit row_valid, input logic [2:0] op,
                            input int bank, input bit expect_go);
    int go_before = n_bist_go;
    int refused_before = n_bist_refused;
    if (row_valid) set_row(op, bank, 17'd9);
    regw(UOD_REG_BIST_CMD, 8'h01);
    tick(2);
    checks++;
    if (n_bist_go - go_before != int'(expect_go) ||
        n_bist_refused - refused_before != int'(!expect_go)) begin
      errors++;
      $error("%s: %0d accepted and %0d refused starts, test expects %s", what,
             n_bist_go - go_before, n_bist_refused - refused_before,
             expect_go ? "acceptance" : "refusal");
    end
  endtask

  // End the period: bist_end in cycle x
  task automatic end_period();
    bist_end = 1'b1;
    tick();
    tick(2);
  endtask

  task automatic test_bist();
    int row_before, col_before, slot_before;
    logic [7:0] data;
    $display("test: bist");

    // Refusals, one condition at a time
    quiet();
    row_cmd(UOD_ROP_ACT, 3, 17'd1);
    tick(30);
    start_case("start with a bank open", 0, 0, 0, 0);
    row_cmd(UOD_ROP_PRE, 3);
    tick(10);
    start_case("start with the ACT of its own cycle", 1, UOD_ROP_ACT, 12, 0);
    tick(30);
    row_cmd(UOD_ROP_PRE, 12);
    tick(10);
    start_case("start with the REFAB of its own cycle", 1, UOD_ROP_REFAB, 0, 0);
    start_case("start inside the REFAB slot", 0, 0, 0, 0);
    tick(200);
    start_case("start with the NRR of its own cycle", 1, UOD_ROP_NRR, 4, 0);
    tick(150);
    row_rpr_busy = 1'b1;
    start_case("start while a repair is busy", 0, 0, 0, 0);
    row_rpr_busy = 1'b0;
    row_rtab_reloading = 1'b1;
    start_case("start during a reload", 0, 0, 0, 0);
    row_rtab_reloading = 1'b0;
    extra_busy[17] = 1'b1;
    start_case("start with one bank inside a slot", 0, 0, 0, 0);
    extra_busy = '0;

    // A repair taken in cycle t+1 refuses the start
    begin
      int refused_before = n_bist_refused;
      regw_now(UOD_REG_BIST_CMD, 8'h01);
      tick();
      row_rpr_take = 1'b1;
      tick(3);
      expect_count("start with a repair taken in t+1", n_bist_refused - refused_before, 1);
    end

    // The PRE of cycle t closes the last open bank, so the start is accepted
    row_cmd(UOD_ROP_ACT, 9, 17'd2);
    tick(30);
    clear_flags();
    start_case("start with the PRE of the last open bank", 1, UOD_ROP_PRE, 9, 1);

    // Inside the period every host command is dropped with the slot flag
    row_before = n_row_dispatch;
    col_before = n_col_dispatch;
    slot_before = n_slot_dispatch;
    row_cmd(UOD_ROP_ACT, 5, 17'd3);
    row_cmd(UOD_ROP_REFAB, 0);
    row_cmd(UOD_ROP_PRE, 20);
    col_cmd(UOD_COP_RD, 5);
    tick(4);
    expect_count("row commands during the period", n_row_dispatch - row_before, 0);
    expect_count("slot commands during the period", n_slot_dispatch - slot_before, 0);
    expect_count("column commands during the period", n_col_dispatch - col_before, 0);
    expect_first("ACT during the period", UOD_VIOL_SLOT, 5);
    expect_flag("PRE to a closed bank during the period", UOD_VIOL_STATE, 0);
    start_case("start during the period", 0, 0, 0, 0);
    regw(UOD_REG_BIST_CMD, 8'h03);
    tick(2);

    // bist_end in cycle x: the ACT of x is dropped, the one of x+1 executed
    clear_flags();
    row_before = n_row_dispatch;
    bist_end = 1'b1;
    set_row(UOD_ROP_ACT, 5, 17'd3);
    tick();
    set_row(UOD_ROP_ACT, 6, 17'd4);
    tick();
    tick(4);
    expect_count("ACTs in the end cycle and the one after", n_row_dispatch - row_before, 1);
    expect_open("ACT in the end cycle", 5, 0);
    expect_open("ACT in the cycle after the end", 6, 1);
    expect_first("ACT in the end cycle", UOD_VIOL_SLOT, 5);

    // A start right after the period is accepted again once the banks close
    quiet();
    start_case("start after the period", 0, 0, 0, 1);
    end_period();
    tick(4);

    // Start before init done
    row_init_done = 1'b0;
    start_case("start before init done", 0, 0, 0, 0);
    row_init_done = 1'b1;

    // Register group: the entry follows BIST_IDX from the cycle after its write
    foreach (bist_entry_slot[slot]) bist_entry_slot[slot] = {$urandom} ^ (32'(slot) << 28);
    regw(UOD_REG_BIST_IDX, 8'h05);
    regr(UOD_REG_BIST_ENTRY, data);
    expect_byte("BIST_ENTRY byte 0 after BIST_IDX", data, bist_entry_slot[5][7:0]);
    bist_entry_slot[5] = ~bist_entry_slot[5];
    regr(UOD_REG_BIST_ENTRY + 8'd3, data);
    expect_byte("BIST_ENTRY byte 3 from the latch", data, {4'h0, ~bist_entry_slot[5][27:24]});
    regw_now(UOD_REG_BIST_IDX, 8'h0A);
    tick();
    regr(UOD_REG_BIST_ENTRY, data);
    expect_byte("BIST_ENTRY byte 0 in the cycle after BIST_IDX", data,
                bist_entry_slot[10][7:0]);
    bist_skip_cnt = 24'hA5_5A_3C;
    regr(UOD_REG_BIST_SKIP, data);
    bist_skip_cnt = 24'h00_00_00;
    regr(UOD_REG_BIST_SKIP + 8'd2, data);
    expect_byte("BIST_SKIP byte 2 from the latch", data, 8'hA5);
  endtask

  task automatic random_traffic(input int cycles);
    int banks[6] = '{0, 1, 4, 5, 9, 31};
    for (int index = 0; index < cycles; index++) begin
      int pick = $urandom_range(0, 99);
      int bank = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 31) : banks[$urandom_range(0, 5)];
      if (pick < 45) begin
        int op_pick = $urandom_range(0, 99);
        logic [2:0] op = op_pick < 50 ? UOD_ROP_ACT : op_pick < 80 ? UOD_ROP_PRE :
                         op_pick < 88 ? UOD_ROP_PREA : op_pick < 90 ? UOD_ROP_REFAB :
                         op_pick < 93 ? UOD_ROP_REFSB : op_pick < 96 ? UOD_ROP_RFM :
                         op_pick < 98 ? UOD_ROP_ECSM : 3'd7;
        set_row(op, bank, 17'($urandom));
      end
      if ($urandom_range(0, 99) < 45) begin
        int col_bank = ($urandom_range(
            0, 3
        ) == 0) ? $urandom_range(
            0, 31
        ) : banks[$urandom_range(
            0, 5
        )];
        set_col($urandom_range(0, 19) == 0 ? 2'd3 : 2'($urandom_range(0, 2)), col_bank,
                7'($urandom));
      end
      pick = $urandom_range(0, 99);
      if (pick < 10) begin
        reg_req  = 1'b1;
        reg_wr   = 1'b0;
        reg_addr = $urandom_range(0, 'hE3);
      end else if (pick < 13) begin
        regw_now(UOD_REG_VIOL, 8'($urandom));
      end else if (pick < 15) begin
        regw_now(UOD_REG_T_RCD + $urandom_range(0, 15), 8'($urandom_range(0, 24)));
      end else if (pick < 16) begin
        regw_now(UOD_REG_T_RRD_L + $urandom_range(0, 1), 8'($urandom_range(20, 60)));
      end else if (pick < 17) begin
        regw_now(UOD_REG_CHK_TEST + $urandom_range(0, 1), 8'($urandom));
      end else if (pick < 18 && $urandom_range(0, 3) == 0) begin
        regw_now(UOD_REG_CHK_CMD, 8'($urandom));
      end else if (pick < 19) begin
        regw_now(UOD_REG_LOG_CTL + $urandom_range(0, 2), 8'($urandom));
      end else if (pick < 20) begin
        regw_now(UOD_REG_BIST_CTL + $urandom_range(0, 3), 8'($urandom));
      end
      if ($urandom_range(0, 99) < 2) extra_busy[$urandom_range(0, 31)] = 1'b1;
      if ($urandom_range(0, 99) < 4) extra_busy = '0;
      if ($urandom_range(0, 199) == 0) begin
        mit_bo_viol_valid = 1'b1;
        mit_bo_viol_bank  = $urandom;
      end
      if ($urandom_range(0, 199) == 0) begin
        ref_ref_viol_valid = 1'b1;
        ref_ref_viol_bank  = $urandom;
      end
      if ($urandom_range(0, 99) == 0) enc_inj_done = 1'b1;
      if ($urandom_range(0, 99) == 0) row_rtab_refuse[banks[$urandom_range(0, 5)]] = 1'b1;
      if ($urandom_range(0, 99) < 2) row_rtab_refuse = '0;
      if ($urandom_range(0, 299) == 0) row_rtab_refuse = '1;
      if ($urandom_range(0, 49) == 0) begin
        row_rtab_untrust_valid = 1'b1;
        row_rtab_untrust_bank  = ($urandom_range(0, 3) == 0) ? 5'($urandom) :
            5'(banks[$urandom_range(0, 5)]);
      end
      if ($urandom_range(0, 299) == 0) bist_end = 1'b1;
      if ($urandom_range(0, 99) == 0) row_rpr_take = 1'b1;
      if ($urandom_range(0, 999) == 0) row_init_done = ~row_init_done;
      if (!row_init_done && $urandom_range(0, 19) == 0) row_init_done = 1'b1;
      if ($urandom_range(0, 63) == 0) randomize_standins();
      if ($urandom_range(0, 99) == 0) org_x4 = ~org_x4;
      tick();
    end
    extra_busy = '0;
    row_rtab_refuse = '0;
    row_init_done = 1'b1;
  endtask

  task automatic regw_now(input logic [7:0] addr, input logic [7:0] data);
    reg_req = 1'b1;
    reg_wr = 1'b1;
    reg_addr = addr;
    reg_wdata = data;
  endtask

  task automatic test_random();
    $display("test: random");
    for (int index = 0; index < 16; index++) set_min(index, $urandom_range(0, 12));
    random_traffic(RANDOM_CYCLES);
    tick(20);
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================

  initial begin
    automatic string test = "all";
    automatic int seed = 1;
    void'($value$plusargs("UOD_TEST=%s", test));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("chk_rate=%d", chk_rate));
    void'($value$plusargs("chk_burst=%d", chk_burst));
    void'($urandom(seed));
    $display("uod_cmd_tb: test %s, seed %0d", test, seed);

    // Reset by an edge, so that flops from a random start state see it
    #1;
    $display("start state: reg_rdata %h", reg_rdata);
    reset_dut(4);
    tick(INIT_DELAY);
    init_done_now();
    tick(4);

    if (!(test inside {"registers", "spacing", "drops", "flags", "nrr", "reset", "strap",
                       "checks", "log", "rtab", "rcd_floor", "pre_floor", "bist", "random"}))
      test = "all";
    if (test == "all" || test == "registers") test_registers();
    if (test == "all" || test == "spacing") test_spacing();
    if (test == "all" || test == "drops") test_drops();
    if (test == "all" || test == "flags") test_flags();
    if (test == "all" || test == "nrr") test_nrr();
    if (test == "all" || test == "reset") test_reset();
    if (test == "all" || test == "strap") test_strap();
    if (test == "all" || test == "checks") test_checks();
    if (test == "all" || test == "log") test_log();
    if (test == "all" || test == "rtab") test_rtab();
    if (test == "all" || test == "rcd_floor") test_rcd_floor();
    if (test == "all" || test == "pre_floor") test_pre_floor();
    if (test == "all" || test == "bist") test_bist();
    if (test == "all" || test == "random") test_random();
    tick(10);

    $display("uod_cmd_tb: %0d checks, %0d errors, %0d row, %0d slot, %0d NRR and %0d column dispatches",
             checks, errors, n_row_dispatch, n_slot_dispatch, n_nrr_dispatch, n_col_dispatch);
    $display("uod_cmd_tb: %0d cycles with both faults, %0d clears with a fault, %0d faults at 255",
             n_chk_both, n_chk_clear_pulse, n_chk_saturated);
    $display("uod_cmd_tb: %0d self-test starts accepted, %0d refused, %0d tRCD floor drops",
             n_bist_go, n_bist_refused, n_floor_drop);
    $display("uod_cmd_tb: %0d PRE, PREA and slot commands dropped under the array floors",
             n_array_floor_drop);
    if (checks < 1000) $fatal(1, "too few checks ran: %0d", checks);
    if (errors != 0) $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  end

endmodule
