// ============================================================================
// uod_reg_fv.sv : register port proof harness
// ============================================================================

module uod_reg_fv (
    input logic        clk,
    input logic        rst_n,
    input logic        reg_req,
    input logic        reg_wr,
    input logic [7:0]  reg_addr,
    input logic [7:0]  reg_wdata,
    input logic        cmd_org_x4,
    input logic [ 6:0] cmd_viol_flags,
    input logic        cmd_viol_first_valid,
    input logic [ 2:0] cmd_viol_first_class,
    input logic [ 4:0] cmd_viol_first_bank,
    input logic [31:0] cmd_open_banks,
    input logic        enc_inj_done,
    input logic [ 7:0] dec_last_syn,
    input logic [ 7:0] dec_last_chk,
    input logic        dec_last_corr,
    input logic        dec_last_ue,
    input logic        alert,
    input logic [31:0] mit_pending,
    input logic        mit_ovf_flag,
    input logic [31:0] mit_held,
    input logic        mit_nrr_drop_flag,
    input logic [ 4:0] mit_nrr_drop_bank,
    input logic [15:0] mit_ovf_cnt,
    input logic [15:0] act_perr_cnt,
    input logic [27:0] ecs_pos,
    input logic        ecs_behind,
    input logic        ecs_active,
    input logic [23:0] trn_ec,
    input logic [23:0] trn_ue,
    input logic [ 4:0] trn_row_bank,
    input logic [16:0] trn_row_row,
    input logic [ 6:0] trn_rowcnt,
    input logic [15:0] trn_passcnt,
    input logic        row_init_done,
    input logic        row_rpr_busy,
    input logic        row_rpr_err,
    input logic [ 3:0] row_soft_used,
    input logic [ 7:0] row_hard_used,
    input logic        ref_init_done,
    input logic [ 3:0] ref_sel_credit,
    input logic [13:0] ref_sel_ptr,
    input logic [63:0] log_entry,
    input logic [15:0] log_events,
    input logic [15:0] log_lost,
    input logic [15:0] log_missed,
    input logic [ 2:0] temp_range_acc,
    input logic [ 2:0] temp_range_use,
    input logic        temp_rise_wait,
    input logic [10:0] temp_t_eff,
    input logic [10:0] temp_pro_thr,
    input logic [ 7:0] row_rtab_ce_cnt,
    input logic        row_rtab_ce_seen,
    input logic        row_rtab_reloading,
    input logic [31:0] row_rtab_lost,
    input logic        row_rtab_first_valid,
    input logic [ 4:0] row_rtab_first_bank,
    input logic        row_rtab_wb_pend,
    input logic [ 7:0] bist_stat,
    input logic [31:0] bist_entry,
    input logic [15:0] bist_fail_cnt,
    input logic [23:0] bist_skip_cnt,
    input logic [ 4:0] bist_rpr_cnt,
    input logic [ 4:0] bist_unrpr_cnt,
    input logic [ 7:0] bist_spfail_cnt
);

  `include "uod_timing.vh"
  `include "uod_regmap.vh"

  wire        reg_rvalid;
  wire [7:0]  reg_rdata;
  wire [7:0]  reg_t_rcd;
  wire [7:0]  reg_t_rp;
  wire [7:0]  reg_t_ras;
  wire [7:0]  reg_t_rc;
  wire [7:0]  reg_t_rrd_s;
  wire [7:0]  reg_t_rrd_l;
  wire [7:0]  reg_t_faw;
  wire [7:0]  reg_t_ccd_s;
  wire [7:0]  reg_t_ccd_l;
  wire [7:0]  reg_t_ccd_l_wr;
  wire [7:0]  reg_t_ccd_m;
  wire [7:0]  reg_t_wtr_s;
  wire [7:0]  reg_t_wtr_l;
  wire [7:0]  reg_t_rtw;
  wire [7:0]  reg_t_wr;
  wire [7:0]  reg_t_rtp;
  wire [11:0] reg_t_rfcab;
  wire [11:0] reg_t_rfcsb;
  wire [11:0] reg_t_rfm;
  wire [11:0] reg_t_ecsm;
  wire [11:0] reg_t_nrr;
  wire [15:0] reg_t_refi;
  wire [ 4:0] reg_ref_sel;
  wire        reg_ref_init_short;
  wire [ 3:0] reg_ref_init_k;
  wire [ 6:0] reg_viol_clr;
  wire        reg_ecc_bypass;
  wire        reg_chk_ovr_en;
  wire [7:0]  reg_chk_ovr_val;
  wire        reg_inj_arm;
  wire        reg_inj_two;
  wire [7:0]  reg_inj_pos0;
  wire [7:0]  reg_inj_pos1;
  wire [10:0] reg_mit_thr;
  wire [10:0] reg_mit_pthr;
  wire        reg_mit_radius2;
  wire [ 7:0] reg_mit_bolim;
  wire [15:0] reg_mit_hold;
  wire        reg_mit_ovf_clr;
  wire        reg_mit_nrr_clr;
  wire        reg_mit_cnt_clr;
  wire [ 1:0] reg_ecs_mode;
  wire [ 5:0] reg_ecs_hours;
  wire [ 6:0] reg_ecs_rthr;
  wire        reg_ecs_tmode_en;
  wire [ 4:0] reg_ecs_tmode_k;
  wire        reg_ecs_preset;
  wire [27:0] reg_ecs_preset_pos;
  wire        reg_trn_clear;
  wire [ 4:0] reg_rpr_bank;
  wire        reg_sppr_req;
  wire [16:0] reg_sppr_row;
  wire        reg_hppr_req;
  wire [16:0] reg_hppr_row;
  wire        reg_sppr_clr;
  wire        reg_rpr_err_clr;
  wire        reg_log_en;
  wire        reg_log_clr;
  wire [ 3:0] reg_log_idx;
  wire        reg_temp_force;
  wire [ 2:0] reg_temp_range;
  wire [31:0] reg_temp_scale;
  wire        reg_rtab_scrub_en;
  wire        reg_rtab_reload;
  wire        reg_rtab_clear;

  wire       reg_bist_repair;
  wire       reg_bist_checker;
  wire       reg_bist_limit;
  wire [4:0] reg_bist_k;
  wire       reg_bist_start;
  wire       reg_bist_abort;
  wire       reg_bist_clear;
  wire [3:0] reg_bist_idx;

  uod_reg dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .reg_req             (reg_req),
      .reg_wr              (reg_wr),
      .reg_addr            (reg_addr),
      .reg_wdata           (reg_wdata),
      .reg_rvalid          (reg_rvalid),
      .reg_rdata           (reg_rdata),
      .reg_t_rcd           (reg_t_rcd),
      .reg_t_rp            (reg_t_rp),
      .reg_t_ras           (reg_t_ras),
      .reg_t_rc            (reg_t_rc),
      .reg_t_rrd_s         (reg_t_rrd_s),
      .reg_t_rrd_l         (reg_t_rrd_l),
      .reg_t_faw           (reg_t_faw),
      .reg_t_ccd_s         (reg_t_ccd_s),
      .reg_t_ccd_l         (reg_t_ccd_l),
      .reg_t_ccd_l_wr      (reg_t_ccd_l_wr),
      .reg_t_ccd_m         (reg_t_ccd_m),
      .reg_t_wtr_s         (reg_t_wtr_s),
      .reg_t_wtr_l         (reg_t_wtr_l),
      .reg_t_rtw           (reg_t_rtw),
      .reg_t_wr            (reg_t_wr),
      .reg_t_rtp           (reg_t_rtp),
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
  // Inputs
  // ==========================================================================

  reg started;
  initial started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) assume (rst_n == started);

  // ==========================================================================
  // Requests of the previous cycle
  // ==========================================================================

  reg        read_prev;
  reg        write_prev;
  reg  [7:0] addr_prev;
  reg  [7:0] wdata_prev;
  reg  [7:0] ec_low_prev;
  reg        ec_snap_valid;
  reg [23:0] ec_snap;
  reg        entry_snap_valid;
  reg [63:0] entry_snap;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_prev   <= 1'b0;
      write_prev  <= 1'b0;
      addr_prev   <= 8'd0;
      wdata_prev  <= 8'd0;
      ec_low_prev <= 8'd0;
    end else begin
      read_prev   <= reg_req && !reg_wr;
      write_prev  <= reg_req && reg_wr;
      addr_prev   <= reg_addr;
      wdata_prev  <= reg_wdata;
      ec_low_prev <= trn_ec[7:0];
    end
  end

  // LOG_ENTRY as it was when its low byte was last read, reserved bits 0
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_snap_valid <= 1'b0;
      entry_snap       <= 64'd0;
    end else if (reg_req && !reg_wr && reg_addr == UOD_REG_LOG_ENTRY) begin
      entry_snap_valid <= 1'b1;
      entry_snap       <= {5'd0, log_entry[58:0]};
    end
  end

  // NRR_PEND as it was when its low byte was last read
  reg        held_snap_valid;
  reg [31:0] held_snap;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_snap_valid <= 1'b0;
      held_snap       <= 32'd0;
    end else if (reg_req && !reg_wr && reg_addr == UOD_REG_NRR_PEND) begin
      held_snap_valid <= 1'b1;
      held_snap       <= mit_held;
    end
  end

  // ECS_EC as it was when its low byte was last read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ec_snap_valid <= 1'b0;
      ec_snap       <= 24'd0;
    end else if (reg_req && !reg_wr && reg_addr == UOD_REG_ECS_EC) begin
      ec_snap_valid <= 1'b1;
      ec_snap       <= trn_ec;
    end
  end

  // RTAB_LOST as it was when its low byte was last read
  reg        lost_snap_valid;
  reg [31:0] lost_snap;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_snap_valid <= 1'b0;
      lost_snap       <= 32'd0;
    end else if (reg_req && !reg_wr && reg_addr == UOD_REG_RTAB_LOST) begin
      lost_snap_valid <= 1'b1;
      lost_snap       <= row_rtab_lost;
    end
  end

  // BIST_ENTRY as it was when its low byte was last read, reserved bits 0
  reg        bist_snap_valid;
  reg [31:0] bist_snap;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bist_snap_valid <= 1'b0;
      bist_snap       <= 32'd0;
    end else if (reg_req && !reg_wr && reg_addr == UOD_REG_BIST_ENTRY) begin
      bist_snap_valid <= 1'b1;
      bist_snap       <= {4'd0, bist_entry[27:0]};
    end
  end

  wire ec_read_done = reg_rvalid && read_prev;
  wire entry_byte_read = ec_read_done && entry_snap_valid &&
                         addr_prev > UOD_REG_LOG_ENTRY && addr_prev <= UOD_REG_LOG_ENTRY + 8'd7;
  wire [2:0] entry_byte = addr_prev[2:0];
  wire held_byte_read = ec_read_done && held_snap_valid &&
                        addr_prev > UOD_REG_NRR_PEND && addr_prev <= UOD_REG_NRR_PEND + 8'd3;
  wire [1:0] held_byte = addr_prev[1:0];
  wire lost_byte_read = ec_read_done && lost_snap_valid &&
                        addr_prev > UOD_REG_RTAB_LOST && addr_prev <= UOD_REG_RTAB_LOST + 8'd3;
  wire [1:0] lost_byte = addr_prev[1:0];
  wire bist_byte_read = ec_read_done && bist_snap_valid &&
                        addr_prev > UOD_REG_BIST_ENTRY && addr_prev <= UOD_REG_BIST_ENTRY + 8'd3;
  wire [1:0] bist_byte = addr_prev[1:0];
  wire bist_cmd_prev = write_prev && addr_prev == UOD_REG_BIST_CMD;

  // ==========================================================================
  // Properties
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      reg_rvalid_latency : assert property (reg_rvalid == read_prev);
      reg_rdata_idle : assert property (reg_rvalid || reg_rdata == 8'd0);
      reg_ec_low_now : assert property (!(ec_read_done && addr_prev == UOD_REG_ECS_EC) ||
                                        reg_rdata == ec_low_prev);
      reg_ec_mid_latched : assert property (!(ec_read_done && ec_snap_valid &&
                                              addr_prev == UOD_REG_ECS_EC + 8'd1) ||
                                            reg_rdata == ec_snap[15:8]);
      reg_ec_high_latched : assert property (!(ec_read_done && ec_snap_valid &&
                                               addr_prev == UOD_REG_ECS_EC + 8'd2) ||
                                             reg_rdata == ec_snap[23:16]);
      reg_floors : assert property (reg_t_rcd >= UOD_TRCD_MIN && reg_t_rp >= UOD_TRP_MIN &&
                                    reg_t_ras >= UOD_TRAS_MIN && reg_t_rc >= UOD_TRC_MIN &&
                                    reg_t_wtr_l >= UOD_TWTRL_MIN && reg_t_wr >= UOD_TWR_MIN &&
                                    reg_t_rfcab >= UOD_TRFCAB_MIN &&
                                    reg_t_rfcsb >= UOD_TRFCSB_MIN &&
                                    reg_t_rfm >= UOD_TRFM_MIN && reg_t_ecsm >= UOD_TECSM_MIN &&
                                    reg_t_nrr >= UOD_TNRR_MIN &&
                                    reg_t_refi >= UOD_TREFI_MIN &&
                                    reg_ecs_hours >= UOD_ECS_HOURS_MIN &&
                                    reg_ecs_hours <= UOD_ECS_HOURS_MAX);
      reg_log_clr_pulse : assert property (reg_log_clr == (write_prev &&
                                                           addr_prev == UOD_REG_LOG_CMD &&
                                                           wdata_prev[UOD_LOG_CMD_CLEAR]));
      reg_log_entry_latched : assert property (!entry_byte_read ||
                                               reg_rdata == entry_snap[8*entry_byte+:8]);
      reg_nrr_pend_latched : assert property (!held_byte_read ||
                                              reg_rdata == held_snap[8*held_byte+:8]);
      reg_nrr_clr_pulse : assert property (reg_mit_nrr_clr == (write_prev &&
                                                           addr_prev == UOD_REG_MIT_STAT &&
                                                           wdata_prev[UOD_MIT_STAT_NRR_DROP]));
      reg_rtab_lost_latched : assert property (!lost_byte_read ||
                                               reg_rdata == lost_snap[8*lost_byte+:8]);
      reg_rtab_reload_pulse : assert property (reg_rtab_reload == (write_prev &&
                                                   addr_prev == UOD_REG_RTAB_CMD &&
                                                   wdata_prev[UOD_RTAB_CMD_RELOAD]));
      reg_rtab_clear_pulse : assert property (reg_rtab_clear == (write_prev &&
                                                  addr_prev == UOD_REG_RTAB_CMD &&
                                                  wdata_prev[UOD_RTAB_CMD_CLEAR]));
      reg_bist_start_pulse : assert property (reg_bist_start == (bist_cmd_prev &&
                                                  wdata_prev[UOD_BIST_CMD_START]));
      reg_bist_abort_pulse : assert property (reg_bist_abort == (bist_cmd_prev &&
                                                  wdata_prev[UOD_BIST_CMD_ABORT] &&
                                                  !wdata_prev[UOD_BIST_CMD_START]));
      reg_bist_clear_pulse : assert property (reg_bist_clear == (bist_cmd_prev &&
                                                  wdata_prev[UOD_BIST_CMD_CLEAR]));
      reg_bist_entry_latched : assert property (!bist_byte_read ||
                                                reg_rdata == bist_snap[8*bist_byte+:8]);
      reg_viol_clr_pulse : assert property (reg_viol_clr == ((write_prev &&
                                                addr_prev == UOD_REG_VIOL) ?
                                                wdata_prev[6:0] : 7'd0));
    end
  end

  // A changing count read across three cycles
  always @(posedge clk) begin
    if (rst_n) begin
      cover_ec_high_changed : cover property (ec_read_done && ec_snap_valid &&
                                              addr_prev == UOD_REG_ECS_EC + 8'd2 &&
                                              trn_ec != ec_snap);
      cover_entry_top_changed : cover property (entry_byte_read && entry_byte == 3'd7 &&
                                                log_entry != entry_snap);
      cover_held_top_changed : cover property (held_byte_read && held_byte == 2'd3 &&
                                               mit_held != held_snap);
      cover_bist_top_changed : cover property (bist_byte_read && bist_byte == 2'd3 &&
                                               bist_entry[27:24] != bist_snap[27:24]);
      cover_lost_top_changed : cover property (lost_byte_read && lost_byte == 2'd3 &&
                                               row_rtab_lost != lost_snap);
    end
  end

endmodule
