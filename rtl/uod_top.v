// ============================================================================
// uod_top.v : Ulysses-ODECC on-die ECC and reliability block
// ============================================================================

module uod_top (
    input  wire         clk,
    input  wire         rst_n,

    // Organization strap
    input  wire         org_x4,

    // Temperature sensor range, Gray code, asynchronous to clk
    input  wire [  2:0] temp_code,

    // Host row lane
    input  wire         host_row_valid,
    input  wire [  2:0] host_row_op,
    input  wire [  2:0] host_row_bg,
    input  wire [  1:0] host_row_ba,
    input  wire [ 16:0] host_row_row,

    // Host column lane
    input  wire         host_col_valid,
    input  wire [  1:0] host_col_op,
    input  wire [  2:0] host_col_bg,
    input  wire [  1:0] host_col_ba,
    input  wire [  6:0] host_col_col,

    // Write and read data
    input  wire [127:0] host_wdata,
    input  wire [ 15:0] host_wmask,
    output wire         host_rvalid,
    output wire [127:0] host_rdata,
    output wire         host_rcorr,
    output wire         host_rue,

    // Array row lane A
    output wire         arr_a_valid,
    output wire [  2:0] arr_a_op,
    output wire [  4:0] arr_a_bank,
    output wire [ 17:0] arr_a_prow,
    input  wire [ 11:0] arr_a_cnt_rdata,
    output wire         arr_a_cnt_wvalid,
    output wire [  4:0] arr_a_cnt_wbank,
    output wire [ 11:0] arr_a_cnt_wdata,

    // Array row lane B
    output wire         arr_b_valid,
    output wire [  2:0] arr_b_op,
    output wire [  4:0] arr_b_bank,
    output wire [ 17:0] arr_b_prow,
    input  wire [ 11:0] arr_b_cnt_rdata,
    output wire         arr_b_cnt_wvalid,
    output wire [  4:0] arr_b_cnt_wbank,
    output wire [ 11:0] arr_b_cnt_wdata,

    // Array read and write lanes
    output wire         arr_rd_en,
    output wire [  4:0] arr_rd_bank,
    output wire [  5:0] arr_rd_col,
    input  wire [135:0] arr_rd_data,
    output wire         arr_wr_en,
    output wire [  4:0] arr_wr_bank,
    output wire [  5:0] arr_wr_col,
    output wire [135:0] arr_wr_data,

    // Alert
    output wire         alert,

    // Fuse load and program
    output wire         fuse_load_req,
    input  wire         fuse_load_valid,
    input  wire         fuse_load_bit,
    output wire         fuse_prog_req,
    output wire [  4:0] fuse_prog_bank,
    output wire [  2:0] fuse_prog_entry,
    output wire [ 16:0] fuse_prog_row,
    input  wire         fuse_prog_ack,

    // Register port
    input  wire         reg_req,
    input  wire         reg_wr,
    input  wire [  7:0] reg_addr,
    input  wire [  7:0] reg_wdata,
    output wire         reg_rvalid,
    output wire [  7:0] reg_rdata
);

  // ==========================================================================
  // Internal nets
  // ==========================================================================

  wire         rst_sync_n;

  // uod_cmd dispatch
  wire         cmd_row_valid_p2;
  wire [  2:0] cmd_row_op_p2;
  wire [  4:0] cmd_row_bank_p2;
  wire [ 16:0] cmd_row_row_p2;
  wire         cmd_slot_valid_p2;
  wire [  2:0] cmd_slot_op_p2;
  wire [  4:0] cmd_slot_bank_p2;
  wire         cmd_nrr_valid_p2;
  wire         cmd_col_valid_p2;
  wire [  1:0] cmd_col_op_p2;
  wire [  4:0] cmd_col_bank_p2;
  wire [ 16:0] cmd_col_row_p2;
  wire [  5:0] cmd_col_col_p2;
  wire         cmd_col_half_p2;
  wire         cmd_org_x4;
  wire [  6:0] cmd_viol_flags;
  wire         cmd_viol_first_valid;
  wire [  2:0] cmd_viol_first_class;
  wire [  4:0] cmd_viol_first_bank;
  wire [ 31:0] cmd_open_banks;

  // uod_reg configuration
  wire [  7:0] reg_t_rcd;
  wire [  7:0] reg_t_rp;
  wire [  7:0] reg_t_ras;
  wire [  7:0] reg_t_rc;
  wire [  7:0] reg_t_rrd_s;
  wire [  7:0] reg_t_rrd_l;
  wire [  7:0] reg_t_faw;
  wire [  7:0] reg_t_ccd_s;
  wire [  7:0] reg_t_ccd_l;
  wire [  7:0] reg_t_ccd_l_wr;
  wire [  7:0] reg_t_ccd_m;
  wire [  7:0] reg_t_wtr_s;
  wire [  7:0] reg_t_wtr_l;
  wire [  7:0] reg_t_rtw;
  wire [  7:0] reg_t_wr;
  wire [  7:0] reg_t_rtp;
  wire [ 11:0] reg_t_rfcab;
  wire [ 11:0] reg_t_rfcsb;
  wire [ 11:0] reg_t_rfm;
  wire [ 11:0] reg_t_ecsm;
  wire [ 11:0] reg_t_nrr;
  wire [ 15:0] reg_t_refi;
  wire [  4:0] reg_ref_sel;
  wire         reg_ref_init_short;
  wire [  3:0] reg_ref_init_k;
  wire [  6:0] reg_viol_clr;
  wire         reg_ecc_bypass;
  wire         reg_chk_ovr_en;
  wire [  7:0] reg_chk_ovr_val;
  wire         reg_inj_arm;
  wire         reg_inj_two;
  wire [  7:0] reg_inj_pos0;
  wire [  7:0] reg_inj_pos1;
  wire         reg_chk_test_wr;
  wire         reg_chk_test_rd;
  wire [  7:0] reg_chk_tpos;
  wire [ 10:0] reg_mit_thr;
  wire [ 10:0] reg_mit_pthr;
  wire         reg_mit_radius2;
  wire [  7:0] reg_mit_bolim;
  wire [ 15:0] reg_mit_hold;
  wire         reg_mit_ovf_clr;
  wire         reg_mit_nrr_clr;
  wire         reg_mit_cnt_clr;
  wire [  1:0] reg_ecs_mode;
  wire [  5:0] reg_ecs_hours;
  wire [  6:0] reg_ecs_rthr;
  wire         reg_ecs_tmode_en;
  wire [  4:0] reg_ecs_tmode_k;
  wire         reg_ecs_preset;
  wire [ 27:0] reg_ecs_preset_pos;
  wire         reg_trn_clear;
  wire [  4:0] reg_rpr_bank;
  wire         reg_sppr_req;
  wire [ 16:0] reg_sppr_row;
  wire         reg_hppr_req;
  wire [ 16:0] reg_hppr_row;
  wire         reg_sppr_clr;
  wire         reg_rpr_err_clr;
  wire         reg_log_en;
  wire         reg_log_clr;
  wire [  3:0] reg_log_idx;
  wire         reg_temp_force;
  wire [  2:0] reg_temp_range;
  wire [ 31:0] reg_temp_scale;
  wire         reg_rtab_scrub_en;
  wire         reg_rtab_reload;
  wire         reg_rtab_clear;

  // uod_row
  wire         row_init_done;
  wire         row_nrr_valid_p4;
  wire [  4:0] row_nrr_bank_p4;
  wire [ 17:0] row_nrr_prow_p4;
  wire         row_nrr_lost_p4;
  wire         row_ecs_map_valid;
  wire [ 17:0] row_ecs_map_prow;
  wire         row_ecs_map_served;
  wire [ 17:0] row_nbr_prow_m2;
  wire [ 17:0] row_nbr_prow_m1;
  wire [ 17:0] row_nbr_prow_p1;
  wire [ 17:0] row_nbr_prow_p2;
  wire [  3:0] row_nbr_valid;
  wire         row_rpr_busy;
  wire         row_rpr_err;
  wire [  3:0] row_soft_used;
  wire [  7:0] row_hard_used;
  wire         row_ram_rd_en;
  wire [  4:0] row_ram_rd_addr;
  wire [191:0] row_ram_rd_data;
  wire         row_ram_wr_en;
  wire [  4:0] row_ram_wr_addr;
  wire [191:0] row_ram_wr_data;
  wire         row_log_ret_valid;
  wire [  4:0] row_log_ret_bank;
  wire [ 16:0] row_log_ret_row;
  wire [  4:0] row_log_ret_tag;
  wire         row_log_rel_valid;
  wire [  4:0] row_log_rel_bank;
  wire [  3:0] row_log_rel_mask;
  wire [ 67:0] row_log_rel_rows;
  wire [ 31:0] row_rtab_refuse;
  wire         row_rtab_untrust_valid;
  wire [  4:0] row_rtab_untrust_bank;
  wire         row_rtab_block_ecs;
  wire [  7:0] row_rtab_ce_cnt;
  wire         row_rtab_ce_seen;
  wire         row_rtab_reloading;
  wire [ 31:0] row_rtab_lost;
  wire         row_rtab_first_valid;
  wire [  4:0] row_rtab_first_bank;
  wire         row_rtab_wb_pend;

  // Column datapath
  wire         rmw_rd_valid;
  wire [  1:0] rmw_rd_src;
  wire         rmw_rd_half;
  wire         rmw_wr_valid;
  wire [  4:0] rmw_wr_bank;
  wire [  5:0] rmw_wr_col;
  wire [127:0] rmw_wr_data;
  wire [  1:0] rmw_wr_mark;
  wire         rmw_wr_host;
  wire [ 16:0] rmw_wr_row;
  wire         rmw_raw_valid;
  wire [  1:0] rmw_raw_pat;
  wire [  4:0] rmw_log_bank;
  wire [ 16:0] rmw_log_row;
  wire [  5:0] rmw_log_col;
  wire         rmw_log_fwd;
  wire         rmw_ecs_col_gnt;
  wire         enc_inj_done;
  wire         dec_res_valid;
  wire [  1:0] dec_res_src;
  wire [127:0] dec_res_data;
  wire         dec_res_corr;
  wire         dec_res_ue;
  wire [  1:0] dec_res_unk;
  wire [  7:0] dec_res_chk;
  wire [  7:0] dec_res_syn;
  wire         dec_res_qmark;
  wire [  7:0] dec_last_syn;
  wire [  7:0] dec_last_chk;
  wire         dec_last_corr;
  wire         dec_last_ue;

  // Self-checking trees
  wire [  7:0] enc_wr_exp_syn;
  wire         enc_wr_skip;
  wire         chk_wr_fail;
  wire         chk_rd_fail;

  // uod_ecs
  wire         ecs_busy;
  wire         ecs_done;
  wire         ecs_want;
  wire [  4:0] ecs_bank;
  wire         ecs_lb_req;
  wire [  2:0] ecs_lb_op;
  wire [  4:0] ecs_lb_bank;
  wire [ 17:0] ecs_lb_prow;
  wire         ecs_map_req;
  wire [  4:0] ecs_map_bank;
  wire [ 16:0] ecs_map_row;
  wire         ecs_col_req;
  wire [  4:0] ecs_col_bank;
  wire [ 16:0] ecs_col_row;
  wire [  5:0] ecs_col_col;
  wire         ecs_ev_cw_valid;
  wire         ecs_ev_cw_corr;
  wire         ecs_ev_cw_ue;
  wire         ecs_ev_row_valid;
  wire [  4:0] ecs_ev_row_bank;
  wire [ 16:0] ecs_ev_row_row;
  wire [  6:0] ecs_ev_row_tally;
  wire         ecs_ev_pass_end;
  wire [ 27:0] ecs_pos;
  wire         ecs_behind;
  wire         ecs_active;

  // uod_trn
  wire [ 23:0] trn_ec;
  wire [ 23:0] trn_ue;
  wire [  4:0] trn_row_bank;
  wire [ 16:0] trn_row_row;
  wire [  6:0] trn_rowcnt;
  wire [ 15:0] trn_passcnt;

  // uod_log
  wire [ 63:0] log_entry;
  wire [ 15:0] log_events;
  wire [ 15:0] log_lost;
  wire [ 15:0] log_missed;

  // uod_temp
  wire [  2:0] temp_range_acc;
  wire [  2:0] temp_range_use;
  wire         temp_rise_wait;
  wire [ 10:0] temp_t_eff;
  wire [ 10:0] temp_hot_thr;
  wire [ 10:0] temp_hot_thr_next;
  wire [ 10:0] temp_pro_thr;

  // Self-test
  wire         reg_bist_repair;
  wire         reg_bist_checker;
  wire         reg_bist_limit;
  wire [  4:0] reg_bist_k;
  wire         reg_bist_start;
  wire         reg_bist_abort;
  wire         reg_bist_clear;
  wire [  3:0] reg_bist_idx;
  wire         cmd_bist_go;
  wire         cmd_bist_refused;
  wire         bist_active;
  wire         bist_end;
  wire         bist_bank_req;
  wire [  4:0] bist_bank_sel;
  wire         bist_bank_rel;
  wire         bist_end_req;
  wire         ref_bist_gnt;
  wire         ref_bist_idle;
  wire         bist_lb_req;
  wire [  2:0] bist_lb_op;
  wire [  4:0] bist_lb_bank;
  wire [ 17:0] bist_lb_prow;
  wire         ref_lb_bist_gnt;
  wire         bist_map_req;
  wire [  4:0] bist_map_bank;
  wire [ 16:0] bist_map_row;
  wire         row_bist_map_valid;
  wire [ 17:0] row_bist_map_prow;
  wire         row_bist_map_served;
  wire [  4:0] bist_free_bank;
  wire [  7:0] row_bist_free;
  wire         bist_col_req;
  wire [  4:0] bist_col_bank;
  wire [  5:0] bist_col_col;
  wire         bist_col_rd;
  wire         bist_col_wr;
  wire [  1:0] bist_col_pat;
  wire         bist_rpr_req;
  wire [  4:0] bist_rpr_bank;
  wire [ 16:0] bist_rpr_row;
  wire [  7:0] bist_rpr_good;
  wire         row_bist_rpr_done;
  wire [  1:0] row_bist_rpr_result;
  wire [  2:0] row_bist_rpr_entry;
  wire         row_rpr_take;
  wire [  7:0] bist_stat;
  wire [ 31:0] bist_entry;
  wire [ 15:0] bist_fail_cnt;
  wire [ 23:0] bist_skip_cnt;
  wire [  4:0] bist_rpr_cnt;
  wire [  4:0] bist_unrpr_cnt;
  wire [  7:0] bist_spfail_cnt;

  // uod_ref
  wire [ 31:0] ref_busy;
  wire         ref_init_done;
  wire         ref_ref_viol_valid;
  wire [  4:0] ref_ref_viol_bank;
  wire [  3:0] ref_sel_credit;
  wire [ 13:0] ref_sel_ptr;
  wire         ref_lb_reset;
  wire         ref_mit_go;
  wire [  4:0] ref_mit_go_bank;
  wire [  2:0] ref_mit_go_kind;
  wire         ref_mit_go_radius2;
  wire [ 31:0] ref_nrr_close;
  wire         ref_lb_mit_gnt;
  wire         ref_ecs_go;
  wire         ref_ecs_go_manual;
  wire [ 11:0] ref_ecs_go_budget;
  wire         ref_lb_ecs_gnt;

  // uod_act
  wire         act_a_upd_valid;
  wire [  4:0] act_a_upd_bank;
  wire [ 17:0] act_a_upd_prow;
  wire [ 10:0] act_a_upd_cnt;
  wire         act_b_upd_valid;
  wire [  4:0] act_b_upd_bank;
  wire [ 17:0] act_b_upd_prow;
  wire [ 10:0] act_b_upd_cnt;
  wire         act_b_upd_reset;
  wire [ 15:0] act_perr_cnt;

  // uod_mit
  wire         mit_a_track_hit;
  wire [ 10:0] mit_a_track_cnt;
  wire         mit_b_track_hit;
  wire [ 10:0] mit_b_track_cnt;
  wire [ 31:0] mit_pending;
  wire         mit_upd_s2;
  wire [ 31:0] mit_proact;
  wire [ 31:0] mit_any;
  wire [ 31:0] mit_step_busy;
  wire         mit_lb_req;
  wire [  2:0] mit_lb_op;
  wire [  4:0] mit_lb_bank;
  wire [ 17:0] mit_lb_prow;
  wire         mit_lb_reset;
  wire [ 17:0] mit_nbr_prow;
  wire         mit_bo_viol_valid;
  wire [  4:0] mit_bo_viol_bank;
  wire         mit_ovf_flag;
  wire [ 15:0] mit_ovf_cnt;
  wire [ 31:0] mit_held;
  wire         mit_nrr_drop_flag;
  wire [  4:0] mit_nrr_drop_bank;

  // ==========================================================================
  // Reset and storage wrappers
  // ==========================================================================

  uod_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  uod_ram_1r1w #(
      .DEPTH (32),
      .ADDR_W(5),
      .WIDTH (192)
  ) u_hard_ram (
      .clk    (clk),
      .rd_en  (row_ram_rd_en),
      .rd_addr(row_ram_rd_addr),
      .rd_data(row_ram_rd_data),
      .wr_en  (row_ram_wr_en),
      .wr_addr(row_ram_wr_addr),
      .wr_data(row_ram_wr_data)
  );

  // ==========================================================================
  // Command front end and registers
  // ==========================================================================

  uod_cmd u_cmd (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .org_x4                (org_x4),
      .host_row_valid        (host_row_valid),
      .host_row_op           (host_row_op),
      .host_row_bg           (host_row_bg),
      .host_row_ba           (host_row_ba),
      .host_row_row          (host_row_row),
      .host_col_valid        (host_col_valid),
      .host_col_op           (host_col_op),
      .host_col_bg           (host_col_bg),
      .host_col_ba           (host_col_ba),
      .host_col_col          (host_col_col),
      .reg_t_rcd             (reg_t_rcd),
      .reg_t_rp              (reg_t_rp),
      .reg_t_ras             (reg_t_ras),
      .reg_t_rc              (reg_t_rc),
      .reg_t_rrd_s           (reg_t_rrd_s),
      .reg_t_rrd_l           (reg_t_rrd_l),
      .reg_t_faw             (reg_t_faw),
      .reg_t_ccd_s           (reg_t_ccd_s),
      .reg_t_ccd_l           (reg_t_ccd_l),
      .reg_t_ccd_l_wr        (reg_t_ccd_l_wr),
      .reg_t_ccd_m           (reg_t_ccd_m),
      .reg_t_wtr_s           (reg_t_wtr_s),
      .reg_t_wtr_l           (reg_t_wtr_l),
      .reg_t_rtw             (reg_t_rtw),
      .reg_t_wr              (reg_t_wr),
      .reg_t_rtp             (reg_t_rtp),
      .reg_viol_clr          (reg_viol_clr),
      .ref_busy              (ref_busy),
      .ref_init_done         (ref_init_done),
      .row_init_done         (row_init_done),
      .row_rtab_refuse       (row_rtab_refuse),
      .row_rtab_untrust_valid(row_rtab_untrust_valid),
      .row_rtab_untrust_bank (row_rtab_untrust_bank),
      .reg_bist_start        (reg_bist_start),
      .bist_end              (bist_end),
      .row_rpr_busy          (row_rpr_busy),
      .row_rpr_take          (row_rpr_take),
      .row_rtab_reloading    (row_rtab_reloading),
      .mit_bo_viol_valid     (mit_bo_viol_valid),
      .mit_bo_viol_bank      (mit_bo_viol_bank),
      .ref_ref_viol_valid    (ref_ref_viol_valid),
      .ref_ref_viol_bank     (ref_ref_viol_bank),
      .cmd_row_valid_p2      (cmd_row_valid_p2),
      .cmd_row_op_p2         (cmd_row_op_p2),
      .cmd_row_bank_p2       (cmd_row_bank_p2),
      .cmd_row_row_p2        (cmd_row_row_p2),
      .cmd_slot_valid_p2     (cmd_slot_valid_p2),
      .cmd_slot_op_p2        (cmd_slot_op_p2),
      .cmd_slot_bank_p2      (cmd_slot_bank_p2),
      .cmd_nrr_valid_p2      (cmd_nrr_valid_p2),
      .cmd_col_valid_p2      (cmd_col_valid_p2),
      .cmd_col_op_p2         (cmd_col_op_p2),
      .cmd_col_bank_p2       (cmd_col_bank_p2),
      .cmd_col_row_p2        (cmd_col_row_p2),
      .cmd_col_col_p2        (cmd_col_col_p2),
      .cmd_col_half_p2       (cmd_col_half_p2),
      .cmd_org_x4            (cmd_org_x4),
      .cmd_viol_flags        (cmd_viol_flags),
      .cmd_viol_first_valid  (cmd_viol_first_valid),
      .cmd_viol_first_class  (cmd_viol_first_class),
      .cmd_viol_first_bank   (cmd_viol_first_bank),
      .cmd_open_banks        (cmd_open_banks),
      .cmd_bist_go           (cmd_bist_go),
      .cmd_bist_refused      (cmd_bist_refused)
  );

  uod_reg u_reg (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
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
  // Row mapping and repair
  // ==========================================================================

  uod_row u_row (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .cmd_row_valid_p2      (cmd_row_valid_p2),
      .cmd_row_op_p2         (cmd_row_op_p2),
      .cmd_row_bank_p2       (cmd_row_bank_p2),
      .cmd_row_row_p2        (cmd_row_row_p2),
      .cmd_nrr_valid_p2      (cmd_nrr_valid_p2),
      .arr_a_valid           (arr_a_valid),
      .arr_a_op              (arr_a_op),
      .arr_a_bank            (arr_a_bank),
      .arr_a_prow            (arr_a_prow),
      .row_nrr_valid_p4      (row_nrr_valid_p4),
      .row_nrr_bank_p4       (row_nrr_bank_p4),
      .row_nrr_prow_p4       (row_nrr_prow_p4),
      .row_nrr_lost_p4       (row_nrr_lost_p4),
      .row_init_done         (row_init_done),
      .fuse_load_req         (fuse_load_req),
      .fuse_load_valid       (fuse_load_valid),
      .fuse_load_bit         (fuse_load_bit),
      .fuse_prog_req         (fuse_prog_req),
      .fuse_prog_bank        (fuse_prog_bank),
      .fuse_prog_entry       (fuse_prog_entry),
      .fuse_prog_row         (fuse_prog_row),
      .fuse_prog_ack         (fuse_prog_ack),
      .ecs_map_req           (ecs_map_req),
      .ecs_map_bank          (ecs_map_bank),
      .ecs_map_row           (ecs_map_row),
      .row_ecs_map_valid     (row_ecs_map_valid),
      .row_ecs_map_prow      (row_ecs_map_prow),
      .row_ecs_map_served    (row_ecs_map_served),
      .mit_nbr_prow          (mit_nbr_prow),
      .row_nbr_prow_m2       (row_nbr_prow_m2),
      .row_nbr_prow_m1       (row_nbr_prow_m1),
      .row_nbr_prow_p1       (row_nbr_prow_p1),
      .row_nbr_prow_p2       (row_nbr_prow_p2),
      .row_nbr_valid         (row_nbr_valid),
      .reg_rpr_bank          (reg_rpr_bank),
      .reg_sppr_req          (reg_sppr_req),
      .reg_sppr_row          (reg_sppr_row),
      .reg_hppr_req          (reg_hppr_req),
      .reg_hppr_row          (reg_hppr_row),
      .reg_sppr_clr          (reg_sppr_clr),
      .reg_rpr_err_clr       (reg_rpr_err_clr),
      .row_rpr_busy          (row_rpr_busy),
      .row_rpr_err           (row_rpr_err),
      .row_soft_used         (row_soft_used),
      .row_hard_used         (row_hard_used),
      .row_ram_rd_en         (row_ram_rd_en),
      .row_ram_rd_addr       (row_ram_rd_addr),
      .row_ram_rd_data       (row_ram_rd_data),
      .row_ram_wr_en         (row_ram_wr_en),
      .row_ram_wr_addr       (row_ram_wr_addr),
      .row_ram_wr_data       (row_ram_wr_data),
      .reg_rtab_scrub_en     (reg_rtab_scrub_en),
      .reg_rtab_reload       (reg_rtab_reload),
      .reg_rtab_clear        (reg_rtab_clear),
      .row_rtab_refuse       (row_rtab_refuse),
      .row_rtab_untrust_valid(row_rtab_untrust_valid),
      .row_rtab_untrust_bank (row_rtab_untrust_bank),
      .row_rtab_block_ecs    (row_rtab_block_ecs),
      .row_rtab_ce_cnt       (row_rtab_ce_cnt),
      .row_rtab_ce_seen      (row_rtab_ce_seen),
      .row_rtab_reloading    (row_rtab_reloading),
      .row_rtab_lost         (row_rtab_lost),
      .row_rtab_first_valid  (row_rtab_first_valid),
      .row_rtab_first_bank   (row_rtab_first_bank),
      .row_rtab_wb_pend      (row_rtab_wb_pend),
      .row_log_ret_valid     (row_log_ret_valid),
      .row_log_ret_bank      (row_log_ret_bank),
      .row_log_ret_row       (row_log_ret_row),
      .row_log_ret_tag       (row_log_ret_tag),
      .row_log_rel_valid     (row_log_rel_valid),
      .row_log_rel_bank      (row_log_rel_bank),
      .row_log_rel_mask      (row_log_rel_mask),
      .row_log_rel_rows      (row_log_rel_rows),
      .cmd_bist_go           (cmd_bist_go),
      .bist_active           (bist_active),
      .row_rpr_take          (row_rpr_take),
      .bist_map_req          (bist_map_req),
      .bist_map_bank         (bist_map_bank),
      .bist_map_row          (bist_map_row),
      .row_bist_map_valid    (row_bist_map_valid),
      .row_bist_map_prow     (row_bist_map_prow),
      .row_bist_map_served   (row_bist_map_served),
      .bist_free_bank        (bist_free_bank),
      .row_bist_free         (row_bist_free),
      .bist_rpr_req          (bist_rpr_req),
      .bist_rpr_bank         (bist_rpr_bank),
      .bist_rpr_row          (bist_rpr_row),
      .bist_rpr_good         (bist_rpr_good),
      .row_bist_rpr_done     (row_bist_rpr_done),
      .row_bist_rpr_result   (row_bist_rpr_result),
      .row_bist_rpr_entry    (row_bist_rpr_entry)
  );

  // ==========================================================================
  // Self-test and self-repair
  // ==========================================================================

  uod_bist u_bist (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .cmd_bist_go        (cmd_bist_go),
      .cmd_bist_refused   (cmd_bist_refused),
      .reg_bist_repair    (reg_bist_repair),
      .reg_bist_checker   (reg_bist_checker),
      .reg_bist_limit     (reg_bist_limit),
      .reg_bist_k         (reg_bist_k),
      .reg_bist_abort     (reg_bist_abort),
      .reg_bist_clear     (reg_bist_clear),
      .reg_bist_idx       (reg_bist_idx),
      .bist_active        (bist_active),
      .bist_end           (bist_end),
      .bist_bank_req      (bist_bank_req),
      .bist_bank_sel      (bist_bank_sel),
      .ref_bist_gnt       (ref_bist_gnt),
      .bist_bank_rel      (bist_bank_rel),
      .bist_end_req       (bist_end_req),
      .ref_bist_idle      (ref_bist_idle),
      .bist_lb_req        (bist_lb_req),
      .bist_lb_op         (bist_lb_op),
      .bist_lb_bank       (bist_lb_bank),
      .bist_lb_prow       (bist_lb_prow),
      .ref_lb_bist_gnt    (ref_lb_bist_gnt),
      .bist_map_req       (bist_map_req),
      .bist_map_bank      (bist_map_bank),
      .bist_map_row       (bist_map_row),
      .row_bist_map_valid (row_bist_map_valid),
      .row_bist_map_prow  (row_bist_map_prow),
      .row_bist_map_served(row_bist_map_served),
      .bist_free_bank     (bist_free_bank),
      .row_bist_free      (row_bist_free),
      .row_rtab_lost      (row_rtab_lost),
      .bist_col_req       (bist_col_req),
      .bist_col_bank      (bist_col_bank),
      .bist_col_col       (bist_col_col),
      .bist_col_rd        (bist_col_rd),
      .bist_col_wr        (bist_col_wr),
      .bist_col_pat       (bist_col_pat),
      .arr_rd_data        (arr_rd_data),
      .bist_rpr_req       (bist_rpr_req),
      .bist_rpr_bank      (bist_rpr_bank),
      .bist_rpr_row       (bist_rpr_row),
      .bist_rpr_good      (bist_rpr_good),
      .row_bist_rpr_done  (row_bist_rpr_done),
      .row_bist_rpr_result(row_bist_rpr_result),
      .row_bist_rpr_entry (row_bist_rpr_entry),
      .bist_stat          (bist_stat),
      .bist_entry         (bist_entry),
      .bist_fail_cnt      (bist_fail_cnt),
      .bist_skip_cnt      (bist_skip_cnt),
      .bist_rpr_cnt       (bist_rpr_cnt),
      .bist_unrpr_cnt     (bist_unrpr_cnt),
      .bist_spfail_cnt    (bist_spfail_cnt)
  );

  // ==========================================================================
  // Column datapath
  // ==========================================================================

  uod_rmw u_rmw (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .cmd_org_x4      (cmd_org_x4),
      .cmd_col_valid_p2(cmd_col_valid_p2),
      .cmd_col_op_p2   (cmd_col_op_p2),
      .cmd_col_bank_p2 (cmd_col_bank_p2),
      .cmd_col_row_p2  (cmd_col_row_p2),
      .cmd_col_col_p2  (cmd_col_col_p2),
      .cmd_col_half_p2 (cmd_col_half_p2),
      .host_wdata      (host_wdata),
      .host_wmask      (host_wmask),
      .dec_res_valid   (dec_res_valid),
      .dec_res_src     (dec_res_src),
      .dec_res_data    (dec_res_data),
      .dec_res_corr    (dec_res_corr),
      .dec_res_ue      (dec_res_ue),
      .dec_res_unk     (dec_res_unk),
      .ecs_col_req     (ecs_col_req),
      .ecs_col_bank    (ecs_col_bank),
      .ecs_col_row     (ecs_col_row),
      .ecs_col_col     (ecs_col_col),
      .rmw_ecs_col_gnt (rmw_ecs_col_gnt),
      .bist_col_req    (bist_col_req),
      .bist_col_bank   (bist_col_bank),
      .bist_col_col    (bist_col_col),
      .bist_col_rd     (bist_col_rd),
      .bist_col_wr     (bist_col_wr),
      .bist_col_pat    (bist_col_pat),
      .reg_ecc_bypass  (reg_ecc_bypass),
      .arr_rd_en       (arr_rd_en),
      .arr_rd_bank     (arr_rd_bank),
      .arr_rd_col      (arr_rd_col),
      .rmw_rd_valid    (rmw_rd_valid),
      .rmw_rd_src      (rmw_rd_src),
      .rmw_rd_half     (rmw_rd_half),
      .rmw_wr_valid    (rmw_wr_valid),
      .rmw_wr_bank     (rmw_wr_bank),
      .rmw_wr_col      (rmw_wr_col),
      .rmw_wr_data     (rmw_wr_data),
      .rmw_wr_mark     (rmw_wr_mark),
      .rmw_wr_host     (rmw_wr_host),
      .rmw_wr_row      (rmw_wr_row),
      .rmw_raw_valid   (rmw_raw_valid),
      .rmw_raw_pat     (rmw_raw_pat),
      .rmw_log_bank    (rmw_log_bank),
      .rmw_log_row     (rmw_log_row),
      .rmw_log_col     (rmw_log_col),
      .rmw_log_fwd     (rmw_log_fwd)
  );

  uod_enc u_enc (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .rmw_wr_valid   (rmw_wr_valid),
      .rmw_wr_bank    (rmw_wr_bank),
      .rmw_wr_col     (rmw_wr_col),
      .rmw_wr_data    (rmw_wr_data),
      .rmw_wr_mark    (rmw_wr_mark),
      .rmw_wr_host    (rmw_wr_host),
      .rmw_raw_valid  (rmw_raw_valid),
      .rmw_raw_pat    (rmw_raw_pat),
      .reg_chk_ovr_en (reg_chk_ovr_en),
      .reg_chk_ovr_val(reg_chk_ovr_val),
      .reg_inj_arm    (reg_inj_arm),
      .reg_inj_two    (reg_inj_two),
      .reg_inj_pos0   (reg_inj_pos0),
      .reg_inj_pos1   (reg_inj_pos1),
      .enc_inj_done   (enc_inj_done),
      .arr_wr_en      (arr_wr_en),
      .arr_wr_bank    (arr_wr_bank),
      .arr_wr_col     (arr_wr_col),
      .arr_wr_data    (arr_wr_data),
      .enc_wr_exp_syn (enc_wr_exp_syn),
      .enc_wr_skip    (enc_wr_skip)
  );

  uod_dec u_dec (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .cmd_org_x4    (cmd_org_x4),
      .rmw_rd_valid  (rmw_rd_valid),
      .rmw_rd_src    (rmw_rd_src),
      .rmw_rd_half   (rmw_rd_half),
      .arr_rd_data   (arr_rd_data),
      .reg_ecc_bypass(reg_ecc_bypass),
      .host_rvalid   (host_rvalid),
      .host_rdata    (host_rdata),
      .host_rcorr    (host_rcorr),
      .host_rue      (host_rue),
      .dec_res_valid (dec_res_valid),
      .dec_res_src   (dec_res_src),
      .dec_res_data  (dec_res_data),
      .dec_res_corr  (dec_res_corr),
      .dec_res_ue    (dec_res_ue),
      .dec_res_unk   (dec_res_unk),
      .dec_res_chk   (dec_res_chk),
      .dec_res_syn   (dec_res_syn),
      .dec_res_qmark (dec_res_qmark),
      .dec_last_syn  (dec_last_syn),
      .dec_last_chk  (dec_last_chk),
      .dec_last_corr (dec_last_corr),
      .dec_last_ue   (dec_last_ue)
  );

  // ==========================================================================
  // Self-checking trees
  // ==========================================================================

  uod_eccchk u_chk_wr (
      .clk         (clk),
      .rst_n       (rst_sync_n),
      .chk_valid   (arr_wr_en),
      .chk_skip    (enc_wr_skip),
      .chk_cw      (arr_wr_data),
      .chk_exp_en  (1'b1),
      .chk_exp_syn (enc_wr_exp_syn),
      .chk_test_en (reg_chk_test_wr),
      .chk_test_pos(reg_chk_tpos),
      .chk_fail    (chk_wr_fail)
  );

  // An uncorrectable result leaves the decoder unaltered, so it must still
  // carry the syndrome that the decoder saw.
  uod_eccchk u_chk_rd (
      .clk         (clk),
      .rst_n       (rst_sync_n),
      .chk_valid   (dec_res_valid),
      .chk_skip    (1'b0),
      .chk_cw      ({dec_res_chk, dec_res_data}),
      .chk_exp_en  (dec_res_ue),
      .chk_exp_syn (dec_res_syn),
      .chk_test_en (reg_chk_test_rd),
      .chk_test_pos(reg_chk_tpos),
      .chk_fail    (chk_rd_fail)
  );

  // ==========================================================================
  // Error check and scrub, transparency
  // ==========================================================================

  uod_ecs u_ecs (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .reg_ecs_mode      (reg_ecs_mode),
      .reg_ecs_hours     (reg_ecs_hours),
      .reg_ecs_tmode_en  (reg_ecs_tmode_en),
      .reg_ecs_tmode_k   (reg_ecs_tmode_k),
      .reg_ecs_preset    (reg_ecs_preset),
      .reg_ecs_preset_pos(reg_ecs_preset_pos),
      .reg_ecc_bypass    (reg_ecc_bypass),
      .reg_trn_clear     (reg_trn_clear),
      .ref_ecs_go        (ref_ecs_go),
      .ref_ecs_go_manual (ref_ecs_go_manual),
      .ref_ecs_go_budget (ref_ecs_go_budget),
      .ecs_busy          (ecs_busy),
      .ecs_done          (ecs_done),
      .ecs_want          (ecs_want),
      .ecs_bank          (ecs_bank),
      .ecs_lb_req        (ecs_lb_req),
      .ecs_lb_op         (ecs_lb_op),
      .ecs_lb_bank       (ecs_lb_bank),
      .ecs_lb_prow       (ecs_lb_prow),
      .ref_lb_ecs_gnt    (ref_lb_ecs_gnt),
      .ecs_map_req       (ecs_map_req),
      .ecs_map_bank      (ecs_map_bank),
      .ecs_map_row       (ecs_map_row),
      .row_ecs_map_valid (row_ecs_map_valid),
      .row_ecs_map_prow  (row_ecs_map_prow),
      .row_ecs_map_served(row_ecs_map_served),
      .row_rtab_block_ecs(row_rtab_block_ecs),
      .ecs_col_req       (ecs_col_req),
      .ecs_col_bank      (ecs_col_bank),
      .ecs_col_row       (ecs_col_row),
      .ecs_col_col       (ecs_col_col),
      .rmw_ecs_col_gnt   (rmw_ecs_col_gnt),
      .dec_res_valid     (dec_res_valid),
      .dec_res_src       (dec_res_src),
      .dec_res_corr      (dec_res_corr),
      .dec_res_ue        (dec_res_ue),
      .ecs_ev_cw_valid   (ecs_ev_cw_valid),
      .ecs_ev_cw_corr    (ecs_ev_cw_corr),
      .ecs_ev_cw_ue      (ecs_ev_cw_ue),
      .ecs_ev_row_valid  (ecs_ev_row_valid),
      .ecs_ev_row_bank   (ecs_ev_row_bank),
      .ecs_ev_row_row    (ecs_ev_row_row),
      .ecs_ev_row_tally  (ecs_ev_row_tally),
      .ecs_ev_pass_end   (ecs_ev_pass_end),
      .ecs_pos           (ecs_pos),
      .ecs_behind        (ecs_behind),
      .ecs_active        (ecs_active)
  );

  uod_trn u_trn (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .reg_ecs_rthr    (reg_ecs_rthr),
      .reg_trn_clear   (reg_trn_clear),
      .ecs_ev_cw_valid (ecs_ev_cw_valid),
      .ecs_ev_cw_corr  (ecs_ev_cw_corr),
      .ecs_ev_cw_ue    (ecs_ev_cw_ue),
      .ecs_ev_row_valid(ecs_ev_row_valid),
      .ecs_ev_row_bank (ecs_ev_row_bank),
      .ecs_ev_row_row  (ecs_ev_row_row),
      .ecs_ev_row_tally(ecs_ev_row_tally),
      .ecs_ev_pass_end (ecs_ev_pass_end),
      .trn_ec          (trn_ec),
      .trn_ue          (trn_ue),
      .trn_row_bank    (trn_row_bank),
      .trn_row_row     (trn_row_row),
      .trn_rowcnt      (trn_rowcnt),
      .trn_passcnt     (trn_passcnt)
  );

  // ==========================================================================
  // Errant-address log
  // ==========================================================================

  uod_log u_log (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .dec_res_valid    (dec_res_valid),
      .dec_res_src      (dec_res_src),
      .dec_res_corr     (dec_res_corr),
      .dec_res_ue       (dec_res_ue),
      .dec_res_qmark    (dec_res_qmark),
      .dec_res_syn      (dec_res_syn),
      .rmw_log_bank     (rmw_log_bank),
      .rmw_log_row      (rmw_log_row),
      .rmw_log_col      (rmw_log_col),
      .rmw_log_fwd      (rmw_log_fwd),
      .rmw_wr_valid     (rmw_wr_valid),
      .rmw_wr_bank      (rmw_wr_bank),
      .rmw_wr_row       (rmw_wr_row),
      .rmw_wr_col       (rmw_wr_col),
      .arr_a_valid      (arr_a_valid),
      .arr_a_op         (arr_a_op),
      .arr_a_bank       (arr_a_bank),
      .arr_a_prow       (arr_a_prow),
      .arr_b_valid      (arr_b_valid),
      .arr_b_op         (arr_b_op),
      .arr_b_bank       (arr_b_bank),
      .arr_b_prow       (arr_b_prow),
      .row_log_ret_valid(row_log_ret_valid),
      .row_log_ret_bank (row_log_ret_bank),
      .row_log_ret_row  (row_log_ret_row),
      .row_log_ret_tag  (row_log_ret_tag),
      .row_log_rel_valid(row_log_rel_valid),
      .row_log_rel_bank (row_log_rel_bank),
      .row_log_rel_mask (row_log_rel_mask),
      .row_log_rel_rows (row_log_rel_rows),
      .reg_log_en       (reg_log_en),
      .reg_log_clr      (reg_log_clr),
      .reg_log_idx      (reg_log_idx),
      .log_entry        (log_entry),
      .log_events       (log_events),
      .log_lost         (log_lost),
      .log_missed       (log_missed)
  );

  // ==========================================================================
  // Refresh, slots and lane B
  // ==========================================================================

  uod_ref u_ref (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .cmd_slot_valid_p2 (cmd_slot_valid_p2),
      .cmd_slot_op_p2    (cmd_slot_op_p2),
      .cmd_slot_bank_p2  (cmd_slot_bank_p2),
      .reg_t_rfcab       (reg_t_rfcab),
      .reg_t_rfcsb       (reg_t_rfcsb),
      .reg_t_rfm         (reg_t_rfm),
      .reg_t_ecsm        (reg_t_ecsm),
      .reg_t_nrr         (reg_t_nrr),
      .reg_t_refi        (reg_t_refi),
      .reg_ref_sel       (reg_ref_sel),
      .reg_ref_init_short(reg_ref_init_short),
      .reg_ref_init_k    (reg_ref_init_k),
      .row_init_done     (row_init_done),
      .mit_pending       (mit_pending),
      .mit_proact        (mit_proact),
      .mit_any           (mit_any),
      .mit_step_busy     (mit_step_busy),
      .mit_held          (mit_held),
      .reg_mit_radius2   (reg_mit_radius2),
      .ref_mit_go        (ref_mit_go),
      .ref_mit_go_bank   (ref_mit_go_bank),
      .ref_mit_go_kind   (ref_mit_go_kind),
      .ref_mit_go_radius2(ref_mit_go_radius2),
      .ref_nrr_close     (ref_nrr_close),
      .mit_lb_req        (mit_lb_req),
      .mit_lb_op         (mit_lb_op),
      .mit_lb_bank       (mit_lb_bank),
      .mit_lb_prow       (mit_lb_prow),
      .mit_lb_reset      (mit_lb_reset),
      .ref_lb_mit_gnt    (ref_lb_mit_gnt),
      .ecs_want          (ecs_want),
      .ecs_bank          (ecs_bank),
      .ecs_busy          (ecs_busy),
      .ecs_done          (ecs_done),
      .ref_ecs_go        (ref_ecs_go),
      .ref_ecs_go_manual (ref_ecs_go_manual),
      .ref_ecs_go_budget (ref_ecs_go_budget),
      .ecs_lb_req        (ecs_lb_req),
      .ecs_lb_op         (ecs_lb_op),
      .ecs_lb_bank       (ecs_lb_bank),
      .ecs_lb_prow       (ecs_lb_prow),
      .ref_lb_ecs_gnt    (ref_lb_ecs_gnt),
      .arr_b_valid       (arr_b_valid),
      .arr_b_op          (arr_b_op),
      .arr_b_bank        (arr_b_bank),
      .arr_b_prow        (arr_b_prow),
      .ref_lb_reset      (ref_lb_reset),
      .ref_busy          (ref_busy),
      .ref_init_done     (ref_init_done),
      .ref_ref_viol_valid(ref_ref_viol_valid),
      .ref_ref_viol_bank (ref_ref_viol_bank),
      .ref_sel_credit    (ref_sel_credit),
      .ref_sel_ptr       (ref_sel_ptr),
      .bist_active       (bist_active),
      .bist_bank_req     (bist_bank_req),
      .bist_bank_sel     (bist_bank_sel),
      .bist_bank_rel     (bist_bank_rel),
      .bist_end_req      (bist_end_req),
      .ref_bist_gnt      (ref_bist_gnt),
      .ref_bist_idle     (ref_bist_idle),
      .bist_lb_req       (bist_lb_req),
      .bist_lb_op        (bist_lb_op),
      .bist_lb_bank      (bist_lb_bank),
      .bist_lb_prow      (bist_lb_prow),
      .ref_lb_bist_gnt   (ref_lb_bist_gnt)
  );

  // ==========================================================================
  // Temperature scaling
  // ==========================================================================

  uod_temp u_temp (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .temp_code        (temp_code),
      .reg_temp_force   (reg_temp_force),
      .reg_temp_range   (reg_temp_range),
      .reg_temp_scale   (reg_temp_scale),
      .reg_mit_thr      (reg_mit_thr),
      .reg_mit_pthr     (reg_mit_pthr),
      .reg_mit_radius2  (reg_mit_radius2),
      .alert            (alert),
      .mit_pending      (mit_pending),
      .mit_upd_s2       (mit_upd_s2),
      .temp_range_acc   (temp_range_acc),
      .temp_range_use   (temp_range_use),
      .temp_rise_wait   (temp_rise_wait),
      .temp_t_eff       (temp_t_eff),
      .temp_hot_thr     (temp_hot_thr),
      .temp_hot_thr_next(temp_hot_thr_next),
      .temp_pro_thr     (temp_pro_thr)
  );

  // ==========================================================================
  // Activation counting and mitigation
  // ==========================================================================

  uod_act u_act (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .arr_a_valid     (arr_a_valid),
      .arr_a_op        (arr_a_op),
      .arr_a_bank      (arr_a_bank),
      .arr_a_prow      (arr_a_prow),
      .arr_a_cnt_rdata (arr_a_cnt_rdata),
      .arr_b_valid     (arr_b_valid),
      .arr_b_op        (arr_b_op),
      .arr_b_bank      (arr_b_bank),
      .arr_b_prow      (arr_b_prow),
      .ref_lb_reset    (ref_lb_reset),
      .arr_b_cnt_rdata (arr_b_cnt_rdata),
      .mit_a_track_hit (mit_a_track_hit),
      .mit_a_track_cnt (mit_a_track_cnt),
      .mit_b_track_hit (mit_b_track_hit),
      .mit_b_track_cnt (mit_b_track_cnt),
      .temp_t_eff      (temp_t_eff),
      .reg_mit_cnt_clr (reg_mit_cnt_clr),
      .arr_a_cnt_wvalid(arr_a_cnt_wvalid),
      .arr_a_cnt_wbank (arr_a_cnt_wbank),
      .arr_a_cnt_wdata (arr_a_cnt_wdata),
      .arr_b_cnt_wvalid(arr_b_cnt_wvalid),
      .arr_b_cnt_wbank (arr_b_cnt_wbank),
      .arr_b_cnt_wdata (arr_b_cnt_wdata),
      .act_a_upd_valid (act_a_upd_valid),
      .act_a_upd_bank  (act_a_upd_bank),
      .act_a_upd_prow  (act_a_upd_prow),
      .act_a_upd_cnt   (act_a_upd_cnt),
      .act_b_upd_valid (act_b_upd_valid),
      .act_b_upd_bank  (act_b_upd_bank),
      .act_b_upd_prow  (act_b_upd_prow),
      .act_b_upd_cnt   (act_b_upd_cnt),
      .act_b_upd_reset (act_b_upd_reset),
      .act_perr_cnt    (act_perr_cnt)
  );

  uod_mit u_mit (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .arr_a_valid      (arr_a_valid),
      .arr_a_op         (arr_a_op),
      .arr_a_bank       (arr_a_bank),
      .arr_a_prow       (arr_a_prow),
      .arr_b_valid      (arr_b_valid),
      .arr_b_op         (arr_b_op),
      .arr_b_bank       (arr_b_bank),
      .arr_b_prow       (arr_b_prow),
      .mit_a_track_hit  (mit_a_track_hit),
      .mit_a_track_cnt  (mit_a_track_cnt),
      .mit_b_track_hit  (mit_b_track_hit),
      .mit_b_track_cnt  (mit_b_track_cnt),
      .act_a_upd_valid  (act_a_upd_valid),
      .act_a_upd_bank   (act_a_upd_bank),
      .act_a_upd_prow   (act_a_upd_prow),
      .act_a_upd_cnt    (act_a_upd_cnt),
      .act_b_upd_valid  (act_b_upd_valid),
      .act_b_upd_bank   (act_b_upd_bank),
      .act_b_upd_prow   (act_b_upd_prow),
      .act_b_upd_cnt    (act_b_upd_cnt),
      .act_b_upd_reset  (act_b_upd_reset),
      .ref_mit_go       (ref_mit_go),
      .ref_mit_go_bank  (ref_mit_go_bank),
      .ref_mit_go_kind  (ref_mit_go_kind),
      .ref_mit_go_radius2(ref_mit_go_radius2),
      .ref_nrr_close    (ref_nrr_close),
      .row_nrr_valid_p4 (row_nrr_valid_p4),
      .row_nrr_bank_p4  (row_nrr_bank_p4),
      .row_nrr_prow_p4  (row_nrr_prow_p4),
      .row_nrr_lost_p4  (row_nrr_lost_p4),
      .mit_step_busy    (mit_step_busy),
      .mit_lb_req       (mit_lb_req),
      .mit_lb_op        (mit_lb_op),
      .mit_lb_bank      (mit_lb_bank),
      .mit_lb_prow      (mit_lb_prow),
      .mit_lb_reset     (mit_lb_reset),
      .ref_lb_mit_gnt   (ref_lb_mit_gnt),
      .mit_nbr_prow     (mit_nbr_prow),
      .row_nbr_prow_m2  (row_nbr_prow_m2),
      .row_nbr_prow_m1  (row_nbr_prow_m1),
      .row_nbr_prow_p1  (row_nbr_prow_p1),
      .row_nbr_prow_p2  (row_nbr_prow_p2),
      .row_nbr_valid    (row_nbr_valid),
      .temp_hot_thr     (temp_hot_thr),
      .temp_hot_thr_next(temp_hot_thr_next),
      .temp_pro_thr     (temp_pro_thr),
      .reg_mit_bolim    (reg_mit_bolim),
      .reg_mit_hold     (reg_mit_hold),
      .reg_mit_ovf_clr  (reg_mit_ovf_clr),
      .reg_mit_nrr_clr  (reg_mit_nrr_clr),
      .reg_mit_cnt_clr  (reg_mit_cnt_clr),
      .alert            (alert),
      .mit_pending      (mit_pending),
      .mit_upd_s2       (mit_upd_s2),
      .mit_proact       (mit_proact),
      .mit_any          (mit_any),
      .mit_bo_viol_valid(mit_bo_viol_valid),
      .mit_bo_viol_bank (mit_bo_viol_bank),
      .mit_ovf_flag     (mit_ovf_flag),
      .mit_ovf_cnt      (mit_ovf_cnt),
      .mit_held         (mit_held),
      .mit_nrr_drop_flag(mit_nrr_drop_flag),
      .mit_nrr_drop_bank(mit_nrr_drop_bank)
  );

endmodule
