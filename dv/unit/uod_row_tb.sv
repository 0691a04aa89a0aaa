// ============================================================================
// uod_row_tb.sv : row mapping, repair and counter unit testbench
// ============================================================================

module uod_row_tb;

  timeunit 1ns; timeprecision 1ps;

  `include "uod_geom.vh"
  `include "uod_ops.vh"
  `include "uod_pipe.vh"
  `include "uod_timing.vh"

  localparam int WATCHDOG_CYCLES = 200000;
  localparam int LANE_DELAY = UOD_ROWA_OFS - 2;
  localparam int NEVER = 32'h7fff_ffff;
  localparam int SPARE_LAST = UOD_NUM_SPARES - 1;
  localparam int NORMAL_LAST = UOD_NUM_ROWS - 1;
  localparam int RET_ROWS_W = UOD_NUM_SOFT * UOD_ROW_W;

  typedef logic [UOD_PROW_W-1:0] prow_t;
  typedef logic [UOD_ROW_W-1:0] row_t;
  typedef logic [UOD_LOG_TAG_W-1:0] tag_t;

  // ==========================================================================
  // Clock, reset and DUT nets
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // A falling edge at time 0 resets the flops before the first clock edge,
  // which a start from random state needs.
  initial rst_n = 1'b0;
  wire  rst_sync_n;

  always #1.25 clk = ~clk;

  logic                        cmd_row_valid_p2 = 1'b0;
  logic  [                2:0] cmd_row_op_p2 = UOD_AOP_ACT;
  logic  [     UOD_BANK_W-1:0] cmd_row_bank_p2 = '0;
  row_t                        cmd_row_row_p2 = '0;
  logic                        cmd_nrr_valid_p2 = 1'b0;
  logic                        row_nrr_valid_p4;
  logic  [     UOD_BANK_W-1:0] row_nrr_bank_p4;
  prow_t                       row_nrr_prow_p4;
  logic                        row_nrr_lost_p4;

  logic                        arr_a_valid;
  logic  [                2:0] arr_a_op;
  logic  [     UOD_BANK_W-1:0] arr_a_bank;
  prow_t                       arr_a_prow;
  logic  [     UOD_CNTF_W-1:0] arr_a_cnt_rdata = '0;
  logic                        arr_a_cnt_wvalid;
  logic  [     UOD_BANK_W-1:0] arr_a_cnt_wbank;
  logic  [     UOD_CNTF_W-1:0] arr_a_cnt_wdata;

  logic                        arr_b_valid = 1'b0;
  logic  [                2:0] arr_b_op = UOD_AOP_ACT;
  logic  [     UOD_BANK_W-1:0] arr_b_bank = '0;
  prow_t                       arr_b_prow = '0;
  logic                        ref_lb_reset = 1'b0;
  logic  [     UOD_CNTF_W-1:0] arr_b_cnt_rdata = '0;
  logic                        arr_b_cnt_wvalid;
  logic  [     UOD_BANK_W-1:0] arr_b_cnt_wbank;
  logic  [     UOD_CNTF_W-1:0] arr_b_cnt_wdata;

  logic                        row_init_done;
  logic                        fuse_load_req;
  logic                        fuse_load_valid = 1'b0;
  logic                        fuse_load_bit = 1'b0;
  logic                        fuse_prog_req;
  logic  [     UOD_BANK_W-1:0] fuse_prog_bank;
  logic  [     UOD_HARD_W-1:0] fuse_prog_entry;
  row_t                        fuse_prog_row;
  logic                        fuse_prog_ack = 1'b0;

  logic                        ecs_map_req = 1'b0;
  logic  [     UOD_BANK_W-1:0] ecs_map_bank = '0;
  row_t                        ecs_map_row = '0;
  logic                        row_ecs_map_valid;
  prow_t                       row_ecs_map_prow;
  logic                        row_ecs_map_served;

  prow_t                       mit_nbr_prow = '0;
  prow_t                       row_nbr_prow_m2;
  prow_t                       row_nbr_prow_m1;
  prow_t                       row_nbr_prow_p1;
  prow_t                       row_nbr_prow_p2;
  logic  [                3:0] row_nbr_valid;

  logic  [     UOD_BANK_W-1:0] reg_rpr_bank = '0;
  logic                        reg_sppr_req = 1'b0;
  row_t                        reg_sppr_row = '0;
  logic                        reg_hppr_req = 1'b0;
  row_t                        reg_hppr_row = '0;
  logic                        reg_sppr_clr = 1'b0;
  logic                        reg_rpr_err_clr = 1'b0;
  logic                        row_rpr_busy;
  logic                        row_rpr_err;
  logic  [   UOD_NUM_SOFT-1:0] row_soft_used;
  logic  [   UOD_NUM_HARD-1:0] row_hard_used;

  logic                        row_ram_rd_en;
  logic  [     UOD_BANK_W-1:0] row_ram_rd_addr;
  logic  [UOD_RTAB_WORD_W-1:0] row_ram_rd_data;
  logic                        row_ram_wr_en;
  logic  [     UOD_BANK_W-1:0] row_ram_wr_addr;
  logic  [UOD_RTAB_WORD_W-1:0] row_ram_wr_data;

  logic                        reg_rtab_scrub_en = 1'b1;
  logic                        reg_rtab_reload = 1'b0;
  logic                        reg_rtab_clear = 1'b0;
  logic  [  UOD_NUM_BANKS-1:0] row_rtab_refuse;
  logic                        row_rtab_untrust_valid;
  logic  [     UOD_BANK_W-1:0] row_rtab_untrust_bank;
  logic                        row_rtab_block_ecs;
  logic  [                7:0] row_rtab_ce_cnt;
  logic                        row_rtab_ce_seen;
  logic                        row_rtab_reloading;
  logic  [  UOD_NUM_BANKS-1:0] row_rtab_lost;
  logic                        row_rtab_first_valid;
  logic  [     UOD_BANK_W-1:0] row_rtab_first_bank;
  logic                        row_rtab_wb_pend;

  logic                        row_log_ret_valid;
  logic  [     UOD_BANK_W-1:0] row_log_ret_bank;
  logic  [      UOD_ROW_W-1:0] row_log_ret_row;
  logic  [  UOD_LOG_TAG_W-1:0] row_log_ret_tag;
  logic                        row_log_rel_valid;
  logic  [     UOD_BANK_W-1:0] row_log_rel_bank;
  logic  [   UOD_NUM_SOFT-1:0] row_log_rel_mask;
  logic  [     RET_ROWS_W-1:0] row_log_rel_rows;

  logic                        cmd_bist_go = 1'b0;
  logic                        bist_active = 1'b0;
  logic                        row_rpr_take;
  logic                        bist_map_req = 1'b0;
  logic  [     UOD_BANK_W-1:0] bist_map_bank = '0;
  row_t                        bist_map_row = '0;
  logic                        row_bist_map_valid;
  prow_t                       row_bist_map_prow;
  logic                        row_bist_map_served;
  logic  [     UOD_BANK_W-1:0] bist_free_bank = '0;
  logic  [   UOD_NUM_HARD-1:0] row_bist_free;
  logic                        bist_rpr_req = 1'b0;
  logic  [     UOD_BANK_W-1:0] bist_rpr_bank = '0;
  row_t                        bist_rpr_row = '0;
  logic  [   UOD_NUM_HARD-1:0] bist_rpr_good = '0;
  logic                        row_bist_rpr_done;
  logic  [                1:0] row_bist_rpr_result;
  logic  [     UOD_HARD_W-1:0] row_bist_rpr_entry;

  logic                        mit_a_track_hit = 1'b0;
  logic  [      UOD_CNT_W-1:0] mit_a_track_cnt = '0;
  logic                        mit_b_track_hit = 1'b0;
  logic  [      UOD_CNT_W-1:0] mit_b_track_cnt = '0;
  logic  [      UOD_CNT_W-1:0] temp_t_eff = UOD_MIT_THR_RST;
  logic                        reg_mit_cnt_clr = 1'b0;

  logic                        act_a_upd_valid;
  logic  [     UOD_BANK_W-1:0] act_a_upd_bank;
  prow_t                       act_a_upd_prow;
  logic  [      UOD_CNT_W-1:0] act_a_upd_cnt;
  logic                        act_b_upd_valid;
  logic  [     UOD_BANK_W-1:0] act_b_upd_bank;
  prow_t                       act_b_upd_prow;
  logic  [      UOD_CNT_W-1:0] act_b_upd_cnt;
  logic                        act_b_upd_reset;
  logic  [               15:0] act_perr_cnt;

  // ==========================================================================
  // DUT
  // ==========================================================================

  uod_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  uod_ram_1r1w #(
      .DEPTH (UOD_NUM_BANKS),
      .ADDR_W(UOD_BANK_W),
      .WIDTH (UOD_RTAB_WORD_W)
  ) u_hard_ram (
      .clk    (clk),
      .rd_en  (row_ram_rd_en),
      .rd_addr(row_ram_rd_addr),
      .rd_data(row_ram_rd_data),
      .wr_en  (row_ram_wr_en),
      .wr_addr(row_ram_wr_addr),
      .wr_data(row_ram_wr_data)
  );

  uod_row u_row (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .cmd_row_valid_p2 (cmd_row_valid_p2),
      .cmd_row_op_p2    (cmd_row_op_p2),
      .cmd_row_bank_p2  (cmd_row_bank_p2),
      .cmd_row_row_p2   (cmd_row_row_p2),
      .cmd_nrr_valid_p2 (cmd_nrr_valid_p2),
      .arr_a_valid      (arr_a_valid),
      .arr_a_op         (arr_a_op),
      .arr_a_bank       (arr_a_bank),
      .arr_a_prow       (arr_a_prow),
      .row_nrr_valid_p4 (row_nrr_valid_p4),
      .row_nrr_bank_p4  (row_nrr_bank_p4),
      .row_nrr_prow_p4  (row_nrr_prow_p4),
      .row_nrr_lost_p4  (row_nrr_lost_p4),
      .row_init_done    (row_init_done),
      .fuse_load_req    (fuse_load_req),
      .fuse_load_valid  (fuse_load_valid),
      .fuse_load_bit    (fuse_load_bit),
      .fuse_prog_req    (fuse_prog_req),
      .fuse_prog_bank   (fuse_prog_bank),
      .fuse_prog_entry  (fuse_prog_entry),
      .fuse_prog_row    (fuse_prog_row),
      .fuse_prog_ack    (fuse_prog_ack),
      .ecs_map_req      (ecs_map_req),
      .ecs_map_bank     (ecs_map_bank),
      .ecs_map_row      (ecs_map_row),
      .row_ecs_map_valid(row_ecs_map_valid),
      .row_ecs_map_prow (row_ecs_map_prow),
      .row_ecs_map_served(row_ecs_map_served),
      .mit_nbr_prow     (mit_nbr_prow),
      .row_nbr_prow_m2  (row_nbr_prow_m2),
      .row_nbr_prow_m1  (row_nbr_prow_m1),
      .row_nbr_prow_p1  (row_nbr_prow_p1),
      .row_nbr_prow_p2  (row_nbr_prow_p2),
      .row_nbr_valid    (row_nbr_valid),
      .reg_rpr_bank     (reg_rpr_bank),
      .reg_sppr_req     (reg_sppr_req),
      .reg_sppr_row     (reg_sppr_row),
      .reg_hppr_req     (reg_hppr_req),
      .reg_hppr_row     (reg_hppr_row),
      .reg_sppr_clr     (reg_sppr_clr),
      .reg_rpr_err_clr  (reg_rpr_err_clr),
      .row_rpr_busy     (row_rpr_busy),
      .row_rpr_err      (row_rpr_err),
      .row_soft_used    (row_soft_used),
      .row_hard_used    (row_hard_used),
      .row_ram_rd_en    (row_ram_rd_en),
      .row_ram_rd_addr  (row_ram_rd_addr),
      .row_ram_rd_data  (row_ram_rd_data),
      .row_ram_wr_en    (row_ram_wr_en),
      .row_ram_wr_addr  (row_ram_wr_addr),
      .row_ram_wr_data  (row_ram_wr_data),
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
      .row_log_ret_valid(row_log_ret_valid),
      .row_log_ret_bank (row_log_ret_bank),
      .row_log_ret_row  (row_log_ret_row),
      .row_log_ret_tag  (row_log_ret_tag),
      .row_log_rel_valid(row_log_rel_valid),
      .row_log_rel_bank (row_log_rel_bank),
      .row_log_rel_mask (row_log_rel_mask),
      .row_log_rel_rows (row_log_rel_rows),
      .cmd_bist_go        (cmd_bist_go),
      .bist_active        (bist_active),
      .row_rpr_take       (row_rpr_take),
      .bist_map_req       (bist_map_req),
      .bist_map_bank      (bist_map_bank),
      .bist_map_row       (bist_map_row),
      .row_bist_map_valid (row_bist_map_valid),
      .row_bist_map_prow  (row_bist_map_prow),
      .row_bist_map_served(row_bist_map_served),
      .bist_free_bank     (bist_free_bank),
      .row_bist_free      (row_bist_free),
      .bist_rpr_req       (bist_rpr_req),
      .bist_rpr_bank      (bist_rpr_bank),
      .bist_rpr_row       (bist_rpr_row),
      .bist_rpr_good      (bist_rpr_good),
      .row_bist_rpr_done  (row_bist_rpr_done),
      .row_bist_rpr_result(row_bist_rpr_result),
      .row_bist_rpr_entry (row_bist_rpr_entry)
  );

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
      .temp_t_eff     (temp_t_eff),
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

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================

  // Cycle n runs from posedge n to posedge n+1. The checker and the fuse model
  // act at the falling edge, where the inputs still hold the previous cycle's
  // values, and the stimulus tasks drive 0.2 ns later.
  int cycle = 0;
  int failures = 0;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
  end

  function automatic void fail(input string message);
    failures++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  int n_lane_checks = 0;
  int n_spare_acts = 0;
  int n_nrr_checks = 0;
  int n_nrr_soft = 0;
  int n_nrr_hard = 0;
  int n_nrr_normal = 0;
  int n_ecs_answers = 0;
  int n_ecs_waits = 0;
  int n_act_a = 0;
  int n_act_b = 0;
  int n_act_both = 0;
  int n_perr = 0;
  int n_perr_hit = 0;
  int n_saturated = 0;
  int n_reset_acts = 0;
  int n_rpr_errors = 0;
  int n_nbr_checks = 0;
  int n_loads = 0;
  int n_programs = 0;
  int n_ret_soft = 0;
  int n_ret_hard = 0;
  int n_ret_hard_soft = 0;
  int n_rel = 0;
  int n_rel_rows = 0;
  int n_rel_back = 0;
  int n_rel_with_soft = 0;
  int n_tab_ce = 0;
  int n_tab_ue = 0;
  int n_tab_wb = 0;
  int n_ecs_unserved = 0;
  int n_untrust = 0;
  int n_nrr_lost = 0;
  int n_tab_checks = 0;
  int n_bist_answers = 0;
  int n_bist_unserved = 0;
  int n_bist_spare = 0;
  int n_bist_waits = 0;
  int n_bist_results[4] = '{default: 0};
  int n_bist_refused = 0;
  int n_takes = 0;
  int n_free_checks = 0;

  // ==========================================================================
  // Reference model of the repair tables
  // ==========================================================================

  logic model_soft_v[UOD_NUM_BANKS][UOD_NUM_SOFT];
  row_t model_soft_r[UOD_NUM_BANKS][UOD_NUM_SOFT];
  logic model_hard_v[UOD_NUM_BANKS][UOD_NUM_HARD];
  row_t model_hard_r[UOD_NUM_BANKS][UOD_NUM_HARD];

  // Fuse contents, kept across resets
  logic image_v[UOD_NUM_BANKS][UOD_NUM_HARD];
  row_t image_r[UOD_NUM_BANKS][UOD_NUM_HARD];

  typedef enum int {
    EV_SOFT_CLR,
    EV_SOFT_SET,
    EV_HARD_SET
  } event_kind_e;

  typedef struct {
    int          due;
    event_kind_e kind;
    int          bank;
    int          entry;
    row_t        row;
  } model_event_t;

  model_event_t events[$];

  // Expected retire and release records, each due in the cycle in which the
  // table shows its change
  typedef enum int {
    RET_SOFT,
    RET_HARD,
    RET_RELEASE
  } ret_kind_e;

  typedef struct {
    int                      due;
    ret_kind_e               kind;
    int                      bank;
    logic [UOD_NUM_SOFT-1:0] mask;
    logic [RET_ROWS_W-1:0]   rows;
    tag_t                    tag;
  } ret_exp_t;

  ret_exp_t ret_first_q[$];
  ret_exp_t ret_release_q[$];
  int rel_last = NEVER;

  logic model_err = 1'b0;

  // Self-test repair expected by the model
  typedef struct {
    logic [1:0]            result;
    logic [UOD_HARD_W-1:0] entry;
  } bist_done_t;

  bist_done_t bist_done_due[int];
  logic bist_read_due = 1'b0;
  logic bist_prog = 1'b0;
  int bist_check_at = NEVER;
  int bist_bank = 0;
  row_t bist_row = '0;
  logic [UOD_NUM_HARD-1:0] bist_good = '0;
  logic [UOD_NUM_BANKS-1:0] refuse_hist[int];
  int release_cycle = NEVER;
  int load_last_cycle = NEVER;
  int load_from = NEVER;
  int init_cycle = NEVER;
  int reload_from = NEVER;
  int last_ack_cycle = NEVER;
  int fuse_index = 0;
  int busy_from = NEVER;
  int busy_until = NEVER;
  int prog_bank = 0;
  int prog_entry = 0;
  row_t prog_row = '0;

  function automatic prow_t spare_prow(input int index);
    return {1'b1, {(UOD_PROW_W - 1 - UOD_SPARE_W) {1'b0}}, index[UOD_SPARE_W-1:0]};
  endfunction

  // ==========================================================================
  // Reference model of the protected table
  // ==========================================================================

  localparam int CODE_W = UOD_RTAB_ENT_W;
  localparam int WORD_W = UOD_RTAB_WORD_W;

  typedef logic [WORD_W-1:0] word_t;

  // Stored bits inverted by the test and not yet rewritten, kept per word
  word_t flip_mask[UOD_NUM_BANKS] = '{default: '0};

  // Hamming position of each data bit: 3, 5 to 7, 9 to 15, 17 to 23
  function automatic int data_pos(input int index);
    int pos = 0;
    int seen = 0;
    for (pos = 1; pos < 32; pos++) begin
      if ((pos & (pos - 1)) != 0) begin
        if (seen == index) return pos;
        seen++;
      end
    end
    return -1;
  endfunction

  function automatic logic [CODE_W-1:0] entry_code(input logic [UOD_FUSE_ENT_W-1:0] data);
    logic [CODE_W-1:0] code;
    code = '0;
    code[UOD_FUSE_ENT_W-1:0] = data;
    for (int check = 0; check < 5; check++) begin
      for (int index = 0; index < UOD_FUSE_ENT_W; index++) begin
        if ((data_pos(index) >> check) & 1) code[UOD_FUSE_ENT_W+check] ^= data[index];
      end
    end
    code[CODE_W-1] = ^code[CODE_W-2:0];
    return code;
  endfunction

  // The stored word of a bank as the image and the programs made it
  function automatic word_t image_word(input int bank);
    word_t word;
    for (int entry = 0; entry < UOD_NUM_HARD; entry++) begin
      word[entry*CODE_W+:CODE_W] = entry_code({image_v[bank][entry], image_r[bank][entry]});
    end
    return word;
  endfunction

  function automatic int entry_flips(input int bank, input int entry);
    return $countones(flip_mask[bank][entry*CODE_W+:CODE_W]);
  endfunction

  function automatic logic entry_ue(input int bank, input int entry);
    return entry_flips(bank, entry) >= 2;
  endfunction

  function automatic logic word_ue(input int bank);
    for (int entry = 0; entry < UOD_NUM_HARD; entry++) if (entry_ue(bank, entry)) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic word_ce(input int bank);
    logic corrected = 1'b0;
    for (int entry = 0; entry < UOD_NUM_HARD; entry++) begin
      if (entry_flips(bank, entry) == 1) corrected = 1'b1;
    end
    return corrected && !word_ue(bank);
  endfunction

  // Status expected in the current cycle
  logic [UOD_NUM_BANKS-1:0] m_lost;
  int m_cnt;
  logic m_seen;
  logic m_first_v;
  int m_first_b;
  logic prog_read_due;
  logic block_hist[int];

  // Reads seen on the RAM port, classified against the planted flips
  typedef struct {
    logic rpr;
    logic ue;
    logic ce;
    int   bank;
  } read_rec_t;

  read_rec_t rd_rec[int];
  int rd_log_cycle[$];
  int rd_log_bank[$];
  int wr_count[UOD_NUM_BANKS];
  int wr_last[UOD_NUM_BANKS];
  int untrust_due[int];
  bit nrr_lost_due[int];

  function automatic void tab_reset();
    m_lost = '0;
    m_cnt = 0;
    m_seen = 1'b0;
    m_first_v = 1'b0;
    m_first_b = 0;
    prog_read_due = 1'b0;
    rd_rec.delete();
    block_hist.delete();
    untrust_due.delete();
    nrr_lost_due.delete();
  endfunction

  // Uncorrectable entries take part in no compare
  function automatic prow_t model_map(input int bank, input row_t row);
    for (int entry = UOD_NUM_SOFT - 1; entry >= 0; entry--) begin
      if (model_soft_v[bank][entry] && model_soft_r[bank][entry] == row) begin
        return spare_prow(UOD_NUM_HARD + entry);
      end
    end
    for (int entry = UOD_NUM_HARD - 1; entry >= 0; entry--) begin
      if (model_hard_v[bank][entry] && model_hard_r[bank][entry] == row && !entry_ue(bank, entry))
        return spare_prow(entry);
    end
    return {1'b0, row};
  endfunction

  function automatic logic model_init(input int at);
    return init_cycle != NEVER && at >= init_cycle;
  endfunction

  function automatic logic model_reloading(input int at);
    return at >= reload_from && (load_last_cycle == NEVER || at <= load_last_cycle + 1);
  endfunction

  function automatic logic model_busy(input int at);
    return at >= busy_from && at <= busy_until;
  endfunction

  function automatic logic [UOD_NUM_SOFT-1:0] soft_bits(input int bank);
    logic [UOD_NUM_SOFT-1:0] bits;
    for (int entry = 0; entry < UOD_NUM_SOFT; entry++) bits[entry] = model_soft_v[bank][entry];
    return bits;
  endfunction

  function automatic logic [UOD_NUM_HARD-1:0] hard_bits(input int bank);
    logic [UOD_NUM_HARD-1:0] bits;
    for (int entry = 0; entry < UOD_NUM_HARD; entry++) bits[entry] = model_hard_v[bank][entry];
    return bits;
  endfunction

  // The next entry is the one above the highest entry in use.
  function automatic int next_entry(input logic [7:0] used, input int size);
    int next = 0;
    for (int entry = 0; entry < size; entry++) if (used[entry]) next = entry + 1;
    return next;
  endfunction

  function automatic logic image_bit(input int index);
    int bank = index / (UOD_NUM_HARD * UOD_FUSE_ENT_W);
    int entry = (index / UOD_FUSE_ENT_W) % UOD_NUM_HARD;
    int bit_index = index % UOD_FUSE_ENT_W;
    if (bit_index == 0) return image_v[bank][entry];
    return image_r[bank][entry][UOD_FUSE_ENT_W-1-bit_index];
  endfunction

  function automatic void model_reset();
    for (int bank = 0; bank < UOD_NUM_BANKS; bank++) begin
      for (int entry = 0; entry < UOD_NUM_SOFT; entry++) model_soft_v[bank][entry] = 1'b0;
      for (int entry = 0; entry < UOD_NUM_HARD; entry++) model_hard_v[bank][entry] = 1'b0;
    end
    events.delete();
    ret_first_q.delete();
    ret_release_q.delete();
    rel_last = NEVER;
    model_err = 1'b0;
    load_last_cycle = NEVER;
    load_from = NEVER;
    init_cycle = NEVER;
    reload_from = NEVER;
    busy_from = NEVER;
    busy_until = NEVER;
    bist_done_due.delete();
    bist_read_due = 1'b0;
    bist_prog = 1'b0;
    bist_check_at = NEVER;
    refuse_hist.delete();
    tab_reset();
  endfunction

  function automatic tag_t prow_tag(input prow_t prow);
    return prow[UOD_PROW_SPARE] ? {1'b1, prow[UOD_SPARE_W-1:0]} : '0;
  endfunction

  function automatic void apply_events(input int at);
    model_event_t later[$];
    ret_exp_t made[$];
    foreach (events[index]) begin
      model_event_t item = events[index];
      ret_exp_t record;
      record = '{due: at, kind: RET_SOFT, bank: item.bank, mask: '0, rows: '0, tag: '0};
      if (item.due < at) fail("model event left behind");
      if (item.due != at) begin
        later.push_back(item);
      end else begin
        case (item.kind)
          EV_SOFT_CLR: begin
            record.kind = RET_RELEASE;
            for (int entry = 0; entry < UOD_NUM_SOFT; entry++) begin
              record.mask[entry] = model_soft_v[item.bank][entry];
              if (model_soft_v[item.bank][entry]) begin
                record.rows[entry*UOD_ROW_W+:UOD_ROW_W] = model_soft_r[item.bank][entry];
              end
              model_soft_v[item.bank][entry] = 1'b0;
            end
            if (record.mask != 0) made.push_back(record);
          end
          EV_SOFT_SET: begin
            model_soft_v[item.bank][item.entry] = 1'b1;
            model_soft_r[item.bank][item.entry] = item.row;
            record.rows[UOD_ROW_W-1:0] = item.row;
            record.tag = prow_tag(spare_prow(UOD_NUM_HARD + item.entry));
            made.push_back(record);
          end
          default: begin
            model_hard_v[item.bank][item.entry] = 1'b1;
            model_hard_r[item.bank][item.entry] = item.row;
            record.kind = RET_HARD;
            record.rows[UOD_ROW_W-1:0] = item.row;
            made.push_back(record);
          end
        endcase
      end
    end
    events = later;

    // A hard record names the mapping once every change of this cycle is in.
    foreach (made[index]) begin
      ret_exp_t record = made[index];
      if (record.kind == RET_HARD) record.tag = prow_tag(model_map(record.bank, record.rows[UOD_ROW_W-1:0]));
      if (record.kind == RET_RELEASE) ret_release_q.push_back(record);
      else ret_first_q.push_back(record);
    end
  endfunction

  function automatic void check_retire(input int now);
    ret_exp_t expected;
    logic have = 1'b0;
    while (ret_first_q.size() > 0 && ret_first_q[0].due < now) begin
      fail("retire record left behind");
      void'(ret_first_q.pop_front());
    end
    if (ret_first_q.size() > 0 && ret_first_q[0].due == now) begin
      expected = ret_first_q.pop_front();
      have = 1'b1;
    end

    if (row_log_ret_valid !== 1'b1) begin
      if (row_log_ret_valid !== 1'b0) fail("retire valid unknown");
      if (have) fail($sformatf("retire of kind %0d bank %0d missing", expected.kind, expected.bank));
      else if (row_log_ret_bank !== '0 || row_log_ret_row !== '0 || row_log_ret_tag !== '0)
        fail("retire fields not zero without a pulse");
      return;
    end
    if (!have) begin
      fail($sformatf("retire pulse not expected, bank %0d row %0d tag %h", row_log_ret_bank,
                     row_log_ret_row, row_log_ret_tag));
      return;
    end
    if (row_log_ret_bank !== 5'(expected.bank) || row_log_ret_row !== expected.rows[UOD_ROW_W-1:0] ||
        row_log_ret_tag !== expected.tag) begin
      fail($sformatf(
           "retire kind %0d: bank %0d row %0d tag %h, expected %0d %0d %h",
           expected.kind,
           row_log_ret_bank,
           row_log_ret_row,
           row_log_ret_tag,
           expected.bank,
           expected.rows[UOD_ROW_W-1:0],
           expected.tag
           ));
    end
    if (expected.kind == RET_SOFT) begin
      n_ret_soft++;
    end else begin
      n_ret_hard++;
      if (expected.tag >= tag_t'(16 + UOD_NUM_HARD)) n_ret_hard_soft++;
    end
  endfunction

  function automatic void check_release(input int now);
    ret_exp_t expected;
    logic have = 1'b0;
    while (ret_release_q.size() > 0 && ret_release_q[0].due < now) begin
      fail("release record left behind");
      void'(ret_release_q.pop_front());
    end
    if (ret_release_q.size() > 0 && ret_release_q[0].due == now) begin
      expected = ret_release_q.pop_front();
      have = 1'b1;
    end

    if (row_log_rel_valid !== 1'b1) begin
      if (row_log_rel_valid !== 1'b0) fail("release valid unknown");
      if (have) fail($sformatf("release of bank %0d missing", expected.bank));
      else if (row_log_rel_bank !== '0 || row_log_rel_mask !== '0 || row_log_rel_rows !== '0)
        fail("release fields not zero without a pulse");
      return;
    end
    if (!have) begin
      fail($sformatf("release pulse not expected, bank %0d mask %b", row_log_rel_bank,
                     row_log_rel_mask));
      return;
    end
    if (row_log_rel_bank !== 5'(expected.bank) || row_log_rel_mask !== expected.mask ||
        row_log_rel_rows !== expected.rows) begin
      fail($sformatf(
           "release: bank %0d mask %b rows %h, expected %0d %b %h",
           row_log_rel_bank,
           row_log_rel_mask,
           row_log_rel_rows,
           expected.bank,
           expected.mask,
           expected.rows
           ));
    end
    n_rel++;
    if ($countones(expected.mask) > 1) n_rel_rows++;
    if (rel_last == now - 1) n_rel_back++;
    if (row_log_ret_valid === 1'b1 && expected.bank == int'(row_log_ret_bank)) n_rel_with_soft++;
    rel_last = now;
  endfunction

  // Repair requests are decided in the cycle after their pulse, against the
  // tables in force in that cycle. Table changes take effect one cycle later.
  function automatic void model_requests(input int at, input logic soft_req, input logic hard_req,
                                         input logic clear, input logic err_clear, input int bank,
                                         input row_t soft_row, input row_t hard_row,
                                         input logic hold);
    logic [UOD_NUM_SOFT-1:0] soft_now;
    logic blocked;
    logic set_err = 1'b0;
    logic take = 1'b0;
    soft_now = (clear && !hold) ? '0 : soft_bits(bank);
    blocked  = !model_init(at) || model_busy(at) || model_reloading(at) || hold;
    if (clear) begin
      if (hold) begin
        set_err = 1'b1;
      end else begin
        events.push_back(model_event_t'{at + 1, EV_SOFT_CLR, bank, 0, '0});
        take = 1'b1;
      end
    end
    if (soft_req) begin
      if (blocked || soft_now[UOD_NUM_SOFT-1]) begin
        set_err = 1'b1;
      end else begin
        events.push_back(model_event_t
'{at + 1, EV_SOFT_SET, bank, next_entry(8'(soft_now), UOD_NUM_SOFT), soft_row});
        take = 1'b1;
      end
    end
    if (hold && (soft_req || hard_req || clear)) n_bist_refused++;
    if (hard_req) begin
      if (blocked || model_hard_v[bank][UOD_NUM_HARD-1] || m_lost[bank]) begin
        set_err = 1'b1;
      end else begin
        take = 1'b1;
        busy_from  = at + 1;
        busy_until = NEVER;
        prog_bank  = bank;
        prog_entry = next_entry(8'(hard_bits(bank)), UOD_NUM_HARD);
        prog_row   = hard_row;
        prog_read_due = 1'b1;
      end
    end
    if (set_err) n_rpr_errors++;
    model_err = set_err | (model_err & ~err_clear);
    if (row_rpr_take !== take) fail($sformatf("repair take %b, expected %b", row_rpr_take, take));
    if (take) n_takes++;
  endfunction

  // Self-test repair rule on the model tables: a lost bank, then a soft entry
  // of the row, end it before the word read.
  function automatic void bist_check(input int now);
    logic soft_hit = 1'b0;
    for (int entry = 0; entry < UOD_NUM_SOFT; entry++) begin
      if (model_soft_v[bist_bank][entry] && model_soft_r[bist_bank][entry] == bist_row)
        soft_hit = 1'b1;
    end
    if (m_lost[bist_bank] || model_reloading(now)) begin
      bist_done_due[now+1] = '{UOD_BRPR_LOST, '0};
      busy_until = now;
    end else if (soft_hit) begin
      bist_done_due[now+1] = '{UOD_BRPR_SOFT, '0};
      busy_until = now;
    end else begin
      bist_read_due = 1'b1;
    end
  endfunction

  // The word read of a self-test repair, decoded in cycle now-1
  function automatic void bist_word(input int now, input logic ue, input logic lost_before);
    int high = -1;
    int chosen = -1;
    if (ue || lost_before) begin
      bist_done_due[now] = '{UOD_BRPR_LOST, '0};
      busy_until = now - 1;
      return;
    end
    for (int entry = 0; entry < UOD_NUM_HARD; entry++) begin
      if (model_hard_v[bist_bank][entry] && model_hard_r[bist_bank][entry] == bist_row) high = entry;
    end
    for (int entry = UOD_NUM_HARD - 1; entry > high; entry--) begin
      if (!model_hard_v[bist_bank][entry] && bist_good[entry]) chosen = entry;
    end
    if (chosen < 0) begin
      bist_done_due[now] = '{UOD_BRPR_NONE, '0};
      busy_until = now - 1;
      return;
    end
    prog_bank  = bist_bank;
    prog_entry = chosen;
    prog_row   = bist_row;
    bist_prog  = 1'b1;
  endfunction

  function automatic void bist_done_check(input int now);
    bist_done_t expected;
    foreach (bist_done_due[due]) if (due < now) fail("self-test repair answer left behind");
    if (!bist_done_due.exists(now)) begin
      if (row_bist_rpr_done !== 1'b0) fail("self-test repair answer not expected");
      return;
    end
    expected = bist_done_due[now];
    bist_done_due.delete(now);
    if (row_bist_rpr_done !== 1'b1 || row_bist_rpr_result !== expected.result ||
        row_bist_rpr_entry !== expected.entry) begin
      fail($sformatf("self-test repair answer %b result %0d entry %0d, expected result %0d entry %0d",
                     row_bist_rpr_done, row_bist_rpr_result, row_bist_rpr_entry, expected.result,
                     expected.entry));
    end else begin
      n_bist_results[expected.result]++;
    end
  endfunction

  // The status of cycle now, from the reads decoded in cycle now-1 and the
  // register pulses of cycle now-1
  function automatic void tab_update(input int now);
    read_rec_t rec;
    logic accept;
    logic [UOD_NUM_BANKS-1:0] lost_before;
    int pulse = now - 1;

    lost_before = m_lost;

    if (reg_rtab_clear) begin
      m_cnt  = 0;
      m_seen = 1'b0;
    end
    if (rd_rec.exists(now - 2)) begin
      rec = rd_rec[now-2];
      rd_rec.delete(now - 2);
      if (model_init(now - 1)) begin
        if (rec.ue) begin
          if (m_lost == '0) begin
            m_first_v = 1'b1;
            m_first_b = rec.bank;
          end
          m_lost[rec.bank] = 1'b1;
          n_tab_ue++;
        end else if (rec.ce) begin
          if (m_cnt < 255) m_cnt++;
          m_seen = 1'b1;
          n_tab_ce++;
        end
      end
      if (rec.rpr && bist_read_due) begin
        bist_read_due = 1'b0;
        bist_word(now, rec.ue, lost_before[bist_bank]);
      end else if (rec.rpr) begin
        if (!prog_read_due) fail("repair word read without a repair");
        prog_read_due = 1'b0;
        if (rec.ue) begin
          model_err  = 1'b1;
          busy_until = now - 1;
        end
      end
    end
    if (load_last_cycle != NEVER && now == load_last_cycle + 2) begin
      m_lost    = '0;
      m_first_v = 1'b0;
      m_first_b = 0;
    end

    // A reload is refused while a load runs or a hard repair is busy or taken
    if (reg_rtab_reload) begin
      accept = model_init(pulse) && !model_reloading(pulse) && !model_busy(pulse) &&
          busy_from != pulse + 1 && !cmd_bist_go && !bist_active;
      if (accept) begin
        reload_from = pulse + 1;
        load_from = pulse + 2;
        load_last_cycle = NEVER;
        fuse_index = 0;
      end else begin
        model_err = 1'b1;
        n_rpr_errors++;
      end
    end
    block_hist[now] = (m_lost != '0) || model_reloading(now);
    refuse_hist[now] = m_lost | {UOD_NUM_BANKS{model_reloading(now)}};
  endfunction

  function automatic logic refused_at(input int at, input int bank);
    return refuse_hist.exists(at) ? refuse_hist[at][bank] : 1'b0;
  endfunction

  function automatic logic blocked_at(input int at);
    return block_hist.exists(at) ? block_hist[at] : 1'b0;
  endfunction

  function automatic void tab_check(input int now);
    logic [UOD_NUM_BANKS-1:0] refuse;
    refuse = m_lost | {UOD_NUM_BANKS{model_reloading(now)}};
    if (row_rtab_lost !== m_lost) fail($sformatf("lost %h, expected %h", row_rtab_lost, m_lost));
    if (row_rtab_refuse !== refuse)
      fail($sformatf("refuse %h, expected %h", row_rtab_refuse, refuse));
    if (row_rtab_block_ecs !== blocked_at(now)) fail("ECS block out of place");
    if (row_rtab_reloading !== model_reloading(now)) begin
      fail($sformatf("reloading %b, expected %b", row_rtab_reloading, model_reloading(now)));
    end
    if (row_rtab_ce_cnt !== 8'(m_cnt) || row_rtab_ce_seen !== m_seen) begin
      fail($sformatf("corrected count %0d seen %b, expected %0d %b", row_rtab_ce_cnt,
                     row_rtab_ce_seen, m_cnt, m_seen));
    end
    if (row_rtab_first_valid !== m_first_v ||
        (m_first_v && row_rtab_first_bank !== 5'(m_first_b))) begin
      fail($sformatf("first lost %b bank %0d, expected %b %0d", row_rtab_first_valid,
                     row_rtab_first_bank, m_first_v, m_first_b));
    end
    if (untrust_due.exists(now)) begin
      if (row_rtab_untrust_valid !== 1'b1 || row_rtab_untrust_bank !== 5'(untrust_due[now]))
        fail($sformatf("untrusted ACT of bank %0d not flagged", untrust_due[now]));
      else n_untrust++;
      untrust_due.delete(now);
    end else if (row_rtab_untrust_valid !== 1'b0) begin
      fail("untrusted pulse without an ACT that found an uncorrectable entry");
    end
    n_tab_checks++;
  endfunction

  // ==========================================================================
  // Counter field model
  // ==========================================================================

  logic [UOD_CNTF_W-1:0] field_mem[int];
  int perr_rate = 0;
  logic lane_b_on = 1'b0;
  logic lane_b_dense = 1'b0;
  int lane_b_first = UOD_NUM_BANKS / 2;

  typedef struct {
    logic                  valid;
    logic [UOD_BANK_W-1:0] bank;
    prow_t                 prow;
    logic [UOD_CNTF_W-1:0] field;
    logic                  hit;
    logic [UOD_CNT_W-1:0]  tracked;
    logic                  reset;
  } response_t;

  response_t pend_a = '{default: '0};
  response_t pend_b = '{default: '0};
  response_t resp_a = '{default: '0};
  response_t resp_b = '{default: '0};
  int exp_perr = 0;

  function automatic int field_key(input logic [UOD_BANK_W-1:0] bank, input prow_t prow);
    return int'({bank, prow});
  endfunction

  function automatic logic [UOD_CNTF_W-1:0] make_field(input int count);
    logic [UOD_CNT_W-1:0] value = count[UOD_CNT_W-1:0];
    return {^value, value};
  endfunction

  function automatic logic [UOD_CNT_W-1:0] model_count(input response_t resp,
                                                       input logic [UOD_CNT_W-1:0] threshold);
    int base;
    if (resp.reset) return 1;
    if (^resp.field) begin
      base = threshold;
      if (resp.hit && resp.tracked > threshold) base = resp.tracked;
    end else begin
      base = resp.field[UOD_CNT_W-1:0];
    end
    return (base >= UOD_CNT_MAX) ? UOD_CNT_MAX[UOD_CNT_W-1:0] : UOD_CNT_W'(base + 1);
  endfunction

  function automatic response_t respond(input response_t pend);
    response_t resp = pend;
    int key = field_key(pend.bank, pend.prow);
    resp.field = field_mem.exists(key) ? field_mem[key] : '0;
    if (pend.valid && $urandom_range(99) < perr_rate) resp.field ^= 12'(1) << $urandom_range(11);
    resp.hit = $urandom_range(1);
    case ($urandom_range(
        3
    ))
      0: resp.tracked = UOD_CNT_MAX;
      1: resp.tracked = temp_t_eff + $urandom_range(8);
      2: resp.tracked = $urandom_range(UOD_CNT_MAX);
      default: resp.tracked = temp_t_eff - $urandom_range(8);
    endcase
    if (!pend.valid) resp.field = $urandom_range(4095);
    return resp;
  endfunction

  function automatic void check_write(
      input string lane, input response_t resp, input logic wvalid,
      input logic [UOD_BANK_W-1:0] wbank, input logic [UOD_CNTF_W-1:0] wdata, input logic uvalid,
      input logic [UOD_BANK_W-1:0] ubank, input prow_t uprow, input logic [UOD_CNT_W-1:0] ucnt,
      input logic [UOD_CNT_W-1:0] threshold);
    logic [UOD_CNT_W-1:0] expected;
    if (wvalid !== resp.valid || uvalid !== resp.valid) begin
      fail(
          $sformatf(
          "lane %s counter write valid %b, update %b, expected %b", lane, wvalid, uvalid, resp.valid
          ));
      return;
    end
    if (!resp.valid) return;
    expected = model_count(resp, threshold);
    if (wbank !== resp.bank || wdata !== make_field(
            expected
        ) || ubank !== resp.bank || uprow !== resp.prow || ucnt !== expected) begin
      fail($sformatf(
           "lane %s bank %0d row %h field %h: wrote %h count %0d, expected %h",
           lane,
           resp.bank,
           resp.prow,
           resp.field,
           wdata,
           ucnt,
           make_field(
               expected
           )
           ));
    end
    field_mem[field_key(resp.bank, resp.prow)] = make_field(expected);
    if (^resp.field && !resp.reset) begin
      n_perr++;
      if (resp.hit && resp.tracked > threshold) n_perr_hit++;
    end
    if (expected == UOD_CNT_MAX) n_saturated++;
  endfunction

  // ==========================================================================
  // Lane A and ECS expectations
  // ==========================================================================

  typedef struct {
    int                    due;
    logic [2:0]            op;
    logic [UOD_BANK_W-1:0] bank;
    prow_t                 prow;
  } lane_exp_t;

  lane_exp_t lane_q[$];
  lane_exp_t nrr_q[$];
  bit host_act_at[int];
  prow_t ecs_exp[int];
  logic ecs_on = 1'b0;
  logic ecs_answered = 1'b0;
  int ecs_start = 0;

  // ==========================================================================
  // Checker, fuse model and counter field responder
  // ==========================================================================

  logic prev_sync_n = 1'b0;
  int prog_wait = -1;
  int prog_hold = 0;
  int fuse_pause = 25;
  int act_b_first_cycle = NEVER;

  always @(negedge clk) begin
    int now;
    int choice;
    now = cycle;

    if (!rst_sync_n) begin
      model_reset();
      lane_q.delete();
      nrr_q.delete();
      ecs_exp.delete();
      pend_a = '{default: '0};
      pend_b = '{default: '0};
      resp_a = '{default: '0};
      resp_b = '{default: '0};
      exp_perr = 0;
      fuse_index = 0;
      fuse_load_valid = 1'b0;
      fuse_prog_ack = 1'b0;
      prog_wait = -1;
      release_cycle = NEVER;
      arr_b_valid = 1'b0;
      ref_lb_reset = 1'b0;
      if (row_bist_map_valid || row_bist_rpr_done || row_rpr_take ||
          arr_a_valid || row_nrr_valid_p4 || arr_a_cnt_wvalid || arr_b_cnt_wvalid || fuse_load_req ||
          fuse_prog_req ||
          row_ecs_map_valid || row_init_done || row_rpr_busy || row_rpr_err || act_perr_cnt != 0 ||
          row_log_ret_valid || row_log_rel_valid) begin
        fail("output active in reset");
      end
    end else begin
      if (!prev_sync_n) begin
        release_cycle = now;
        load_from = now + 1;
      end
      tab_update(now);
      tab_check(now);
      if (prev_sync_n && bist_rpr_req) begin
        busy_from = now;
        busy_until = NEVER;
        bist_check_at = now;
        bist_bank = int'(bist_rpr_bank);
        bist_row = bist_rpr_row;
        bist_good = bist_rpr_good;
      end
      bist_done_check(now);

      if (row_rpr_err !== model_err)
        fail($sformatf("repair error %b, expected %b", row_rpr_err, model_err));
      if (row_rpr_busy !== model_busy(now)) begin
        fail($sformatf("repair busy %b, expected %b", row_rpr_busy, model_busy(now)));
      end
      if (row_init_done !== model_init(now)) begin
        fail($sformatf("init done %b, expected %b", row_init_done, model_init(now)));
      end
      if (fuse_load_req !== (now >= load_from && (load_last_cycle == NEVER || now <= load_last_cycle))) begin
        fail($sformatf("fuse load request %b out of place", fuse_load_req));
      end

      // Lane A
      if (lane_q.size() > 0 && lane_q[0].due < now) begin
        fail("lane A operation missing");
        void'(lane_q.pop_front());
      end
      if (arr_a_valid) begin
        if (lane_q.size() == 0 || lane_q[0].due != now) begin
          fail("lane A operation not expected in this cycle");
        end else begin
          lane_exp_t expected;
          expected = lane_q.pop_front();
          if (arr_a_op !== expected.op || arr_a_bank !== expected.bank ||
              (expected.op == UOD_AOP_ACT && arr_a_prow !== expected.prow)) begin
            fail($sformatf(
                 "lane A op %0d bank %0d prow %h, expected op %0d bank %0d prow %h",
                 arr_a_op,
                 arr_a_bank,
                 arr_a_prow,
                 expected.op,
                 expected.bank,
                 expected.prow
                 ));
          end
          n_lane_checks++;
          if (expected.op == UOD_AOP_ACT && expected.prow[UOD_PROW_SPARE]) n_spare_acts++;
        end
      end

      // NRR rows, in cycle 4 of their command and never on lane A
      if (nrr_q.size() > 0 && nrr_q[0].due < now) begin
        fail("NRR row missing");
        void'(nrr_q.pop_front());
      end
      if (row_nrr_valid_p4 !== 1'b1) begin
        if (row_nrr_valid_p4 !== 1'b0) fail("NRR row valid unknown");
      end else if (nrr_q.size() == 0 || nrr_q[0].due != now) begin
        fail("NRR row not expected in this cycle");
      end else begin
        lane_exp_t expected;
        expected = nrr_q.pop_front();
        if (row_nrr_lost_p4 !== nrr_lost_due.exists(now)) begin
          fail($sformatf("NRR lost flag %b out of place", row_nrr_lost_p4));
        end
        if (nrr_lost_due.exists(now)) n_nrr_lost++;
        nrr_lost_due.delete(now);
        if (row_nrr_bank_p4 !== expected.bank || row_nrr_prow_p4 !== expected.prow) begin
          fail($sformatf(
               "NRR row bank %0d prow %h, expected bank %0d prow %h",
               row_nrr_bank_p4,
               row_nrr_prow_p4,
               expected.bank,
               expected.prow
               ));
        end
        n_nrr_checks++;
        if (!expected.prow[UOD_PROW_SPARE]) n_nrr_normal++;
        else if (int'(expected.prow[UOD_SPARE_W-1:0]) >= UOD_NUM_HARD) n_nrr_soft++;
        else n_nrr_hard++;
      end

      // ECS answers
      ecs_answered = 1'b0;
      if (row_ecs_map_valid) begin
        if (row_ecs_map_served !== !(blocked_at(now - 2) || blocked_at(now - 1) || blocked_at(now))) begin
          fail($sformatf("ECS answer served %b out of place", row_ecs_map_served));
        end
        if (!row_ecs_map_served) n_ecs_unserved++;
        if (!ecs_exp.exists(now - 2)) begin
          fail("ECS answer without a request two cycles before");
        end else if (row_ecs_map_served && row_ecs_map_prow !== ecs_exp[now-2]) begin
          fail($sformatf(
               "ECS bank %0d row %0d mapped to %h, expected %h",
               ecs_map_bank,
               ecs_map_row,
               row_ecs_map_prow,
               ecs_exp[now-2]
               ));
        end
        if (row_ecs_map_served && host_act_at.exists(now - 2))
          fail("ECS lookup granted in a host ACT cycle");
        if (now - 2 > ecs_start) n_ecs_waits++;
        n_ecs_answers++;
        ecs_answered = 1'b1;
      end

      // Self-test map answers
      bist_answered = 1'b0;
      if (row_bist_map_valid) begin
        logic served;
        served = !(refused_at(now - 2, bist_look_bank) || refused_at(now - 1, bist_look_bank) ||
                   refused_at(now, bist_look_bank));
        if (row_bist_map_served !== served) begin
          fail($sformatf("self-test answer of bank %0d served %b, expected %b", bist_look_bank,
                         row_bist_map_served, served));
        end
        if (!bist_exp.exists(now - 2)) begin
          fail("self-test answer without a request two cycles before");
        end else if (served && row_bist_map_prow !== bist_exp[now-2]) begin
          fail($sformatf("self-test bank %0d row %0d mapped to %h, expected %h", bist_look_bank,
                         bist_map_row, row_bist_map_prow, bist_exp[now-2]));
        end
        if (!host_act_at.exists(bist_start) && now != bist_start + 2) begin
          fail($sformatf("self-test lookup answered %0d cycles after its request", now - bist_start));
        end
        if (!served) n_bist_unserved++;
        if (served && row_bist_map_prow[UOD_PROW_SPARE]) n_bist_spare++;
        if (now - 2 > bist_start) n_bist_waits++;
        n_bist_answers++;
        bist_answered = 1'b1;
      end

      // Counter writes and parity errors
      check_write("A", resp_a, arr_a_cnt_wvalid, arr_a_cnt_wbank, arr_a_cnt_wdata, act_a_upd_valid,
                  act_a_upd_bank, act_a_upd_prow, act_a_upd_cnt, temp_t_eff);
      check_write("B", resp_b, arr_b_cnt_wvalid, arr_b_cnt_wbank, arr_b_cnt_wdata, act_b_upd_valid,
                  act_b_upd_bank, act_b_upd_prow, act_b_upd_cnt, temp_t_eff);
      if (act_b_upd_valid && act_b_upd_reset !== resp_b.reset) fail("lane B reset flag wrong");
      if (resp_a.valid) n_act_a++;
      if (resp_b.valid) n_act_b++;
      if (resp_a.valid && resp_b.valid) n_act_both++;
      if (resp_b.valid && resp_b.reset) n_reset_acts++;
      if (prev_sync_n) begin
        exp_perr = reg_mit_cnt_clr ? 0 : exp_perr;
        exp_perr += int'(resp_a.valid && ^resp_a.field);
        exp_perr += int'(resp_b.valid && !resp_b.reset && ^resp_b.field);
        if (exp_perr > 16'hffff) exp_perr = 16'hffff;
      end
      if (act_perr_cnt !== 16'(exp_perr)) begin
        fail($sformatf("parity error count %0d, expected %0d", act_perr_cnt, exp_perr));
      end

      // Model state for this cycle, then the requests registered last cycle
      apply_events(now);
      check_retire(now);
      check_release(now);
      // Entry valid bits of the selected bank, read straight from the tables
      if (model_init(now - 1) && row_hard_used !== hard_bits(int'(reg_rpr_bank))) begin
        fail($sformatf(
             "hard entries of bank %0d read %b, expected %b",
             reg_rpr_bank,
             row_hard_used,
             hard_bits(
                 int'(reg_rpr_bank)
             )
             ));
      end
      if (now > release_cycle && row_soft_used !== soft_bits(int'(reg_rpr_bank))) begin
        fail($sformatf(
             "soft entries of bank %0d read %b, expected %b",
             reg_rpr_bank,
             row_soft_used,
             soft_bits(
                 int'(reg_rpr_bank)
             )
             ));
      end
      if (model_init(now - 1)) begin
        if (row_bist_free !== ~hard_bits(int'(bist_free_bank))) begin
          fail($sformatf("free spares of bank %0d read %b, expected %b", bist_free_bank,
                         row_bist_free, ~hard_bits(int'(bist_free_bank))));
        end
        n_free_checks++;
      end
      if (bist_check_at == now) bist_check(now);
      if (prev_sync_n) begin
        model_requests(now, reg_sppr_req, reg_hppr_req, reg_sppr_clr, reg_rpr_err_clr,
                       int'(reg_rpr_bank), reg_sppr_row, reg_hppr_row, cmd_bist_go | bist_active);
      end

      // Fuse load, pausing at random
      fuse_load_valid = 1'b0;
      if (fuse_load_req && fuse_index < UOD_FUSE_BITS && $urandom_range(99) >= fuse_pause) begin
        fuse_load_valid = 1'b1;
        fuse_load_bit   = image_bit(fuse_index);
        if (fuse_index == UOD_FUSE_BITS - 1) begin
          load_last_cycle = now;
          if (init_cycle == NEVER) init_cycle = now + 2;
          for (int bank = 0; bank < UOD_NUM_BANKS; bank++) begin
            for (int entry = 0; entry < UOD_NUM_HARD; entry++) begin
              model_hard_v[bank][entry] = image_v[bank][entry];
              model_hard_r[bank][entry] = image_r[bank][entry];
            end
          end
          n_loads++;
        end
        fuse_index++;
      end else begin
        fuse_load_bit = $urandom_range(1);
      end

      // Fuse program with a delay
      fuse_prog_ack = 1'b0;
      if (fuse_prog_req) begin
        if (prog_wait < 0) begin
          prog_wait = prog_hold > 0 ? prog_hold : $urandom_range(12, 2);
          if (int'(fuse_prog_bank) != prog_bank || int'(fuse_prog_entry) != prog_entry ||
              fuse_prog_row !== prog_row) begin
            fail($sformatf(
                 "fuse program bank %0d entry %0d row %0d, expected %0d %0d %0d",
                 fuse_prog_bank,
                 fuse_prog_entry,
                 fuse_prog_row,
                 prog_bank,
                 prog_entry,
                 prog_row
                 ));
          end
        end else if (prog_wait == 0) begin
          fuse_prog_ack = 1'b1;
          last_ack_cycle = now;
          prog_wait = -1;
          image_v[prog_bank][prog_entry] = 1'b1;
          image_r[prog_bank][prog_entry] = prog_row;
          events.push_back(model_event_t'{now + 2, EV_HARD_SET, prog_bank, prog_entry, prog_row});
          busy_until = now + 1;
          if (bist_prog) bist_done_due[now+2] = '{UOD_BRPR_DONE, UOD_HARD_W'(prog_entry)};
          bist_prog = 1'b0;
          n_programs++;
        end else begin
          prog_wait--;
        end
      end

      // Counter fields of the ACTs seen last cycle
      resp_a = respond(pend_a);
      resp_b = respond(pend_b);
      arr_a_cnt_rdata = resp_a.field;
      mit_a_track_hit = resp_a.hit;
      mit_a_track_cnt = resp_a.tracked;
      arr_b_cnt_rdata = resp_b.field;
      mit_b_track_hit = resp_b.hit;
      mit_b_track_cnt = resp_b.tracked;

      pend_a = '{default: '0};
      if (arr_a_valid && arr_a_op == UOD_AOP_ACT) begin
        pend_a.valid = 1'b1;
        pend_a.bank  = arr_a_bank;
        pend_a.prow  = arr_a_prow;
      end

      // Lane B traffic in the upper half of the banks
      pend_b = '{default: '0};
      arr_b_valid = 1'b0;
      ref_lb_reset = 1'b0;
      if (lane_b_on || now == act_b_first_cycle) begin
        choice = $urandom_range(3);
        if (choice < 2 || lane_b_dense || now == act_b_first_cycle) begin
          arr_b_valid = 1'b1;
          arr_b_op = UOD_AOP_ACT;
          arr_b_bank = UOD_BANK_W'($urandom_range(UOD_NUM_BANKS - 1, lane_b_first));
          arr_b_prow = pick_prow();
          ref_lb_reset = ($urandom_range(5) == 0);
          pend_b.valid = 1'b1;
          pend_b.bank = arr_b_bank;
          pend_b.prow = arr_b_prow;
          pend_b.reset = ref_lb_reset;
        end else if (choice == 2) begin
          arr_b_valid = 1'b1;
          arr_b_op = ($urandom_range(1) == 0) ? UOD_AOP_PRE : UOD_AOP_REF;
          arr_b_bank = UOD_BANK_W'($urandom_range(UOD_NUM_BANKS - 1, lane_b_first));
          ref_lb_reset = $urandom_range(1);
        end
      end
    end
    prev_sync_n = rst_sync_n;
  end

  // Rows that the counter tests keep returning to
  function automatic prow_t pick_prow();
    case ($urandom_range(
        7
    ))
      0: return {1'b0, 17'd0};
      1: return {1'b0, 17'd5};
      2: return {1'b0, 17'd6};
      3: return {1'b0, 17'd7};
      4: return {1'b0, row_t'(NORMAL_LAST)};
      5: return spare_prow(0);
      6: return spare_prow(SPARE_LAST);
      default: return {1'b0, row_t'($urandom_range(NORMAL_LAST))};
    endcase
  endfunction

  // ==========================================================================
  // Hard table RAM monitor
  // ==========================================================================

  int wr_bank;

  // Sampled late in the cycle, once every input of the cycle is driven. A read
  // returns the word from before a write in its own cycle. The repair's own
  // word read is told apart by the unit's grant.
  always @(negedge clk) begin
    #0.9;
    if (rst_sync_n) begin
      if (row_ram_rd_en) begin
        rd_rec[cycle] = '{u_row.rpr_rd_gnt_p2, word_ue(int'(row_ram_rd_addr)),
                          word_ce(int'(row_ram_rd_addr)), int'(row_ram_rd_addr)};
        rd_log_cycle.push_back(cycle);
        rd_log_bank.push_back(int'(row_ram_rd_addr));
      end
      if (row_ram_wr_en) begin
        wr_bank = int'(row_ram_wr_addr);
        // A write-back in the acknowledge cycle still holds the old entry.
        if (!(wr_bank == prog_bank && cycle == last_ack_cycle) &&
            row_ram_wr_data !== image_word(wr_bank)) begin
          fail($sformatf("table word %0d written as %h, expected %h", wr_bank, row_ram_wr_data,
                         image_word(wr_bank)));
        end
        flip_mask[wr_bank] = '0;
        wr_count[wr_bank]++;
        wr_last[wr_bank] = cycle;
      end
    end
  end

  // ==========================================================================
  // ECS requester
  // ==========================================================================

  always @(negedge clk) begin
    #0.3;
    if (!rst_sync_n) begin
      ecs_map_req = 1'b0;
    end else begin
      if (ecs_map_req && ecs_answered) begin
        ecs_map_req = 1'b0;
      end else if (!ecs_map_req && ecs_on && $urandom_range(2) == 0) begin
        ecs_map_req = 1'b1;
        ecs_map_bank = UOD_BANK_W'($urandom_range(UOD_NUM_BANKS - 1));
        ecs_map_row = pick_row(int'(ecs_map_bank));
        ecs_start = cycle;
      end
      if (ecs_map_req) ecs_exp[cycle] = model_map(int'(ecs_map_bank), ecs_map_row);
    end
  end

  // ==========================================================================
  // Self-test map requester
  // ==========================================================================

  prow_t bist_exp[int];
  logic bist_map_on = 1'b0;
  logic bist_answered = 1'b0;
  int bist_start = 0;
  int bist_look_bank = 0;
  int bist_bias_bank = -1;

  always @(negedge clk) begin
    #0.3;
    if (!rst_sync_n) begin
      bist_map_req = 1'b0;
    end else begin
      if (bist_map_req && bist_answered) begin
        bist_map_req = 1'b0;
      end else if (!bist_map_req && bist_map_on && $urandom_range(2) == 0) begin
        bist_map_req = 1'b1;
        bist_map_bank = UOD_BANK_W'($urandom_range(UOD_NUM_BANKS - 1));
        if (bist_bias_bank >= 0 && $urandom_range(3) == 0) bist_map_bank = UOD_BANK_W'(bist_bias_bank);
        bist_map_row = pick_row(int'(bist_map_bank));
        bist_start = cycle;
        bist_look_bank = int'(bist_map_bank);
      end
      if (bist_map_req) bist_exp[cycle] = model_map(int'(bist_map_bank), bist_map_row);
      bist_free_bank = UOD_BANK_W'($urandom_range(UOD_NUM_BANKS - 1));
    end
  end

  // Mostly rows that are repaired somewhere
  function automatic row_t pick_row(input int bank);
    int entry = $urandom_range(UOD_NUM_HARD - 1);
    case ($urandom_range(
        3
    ))
      0: return image_r[bank][entry];
      1: return model_soft_r[bank][entry%UOD_NUM_SOFT];
      default: return row_t'($urandom_range(NORMAL_LAST));
    endcase
  endfunction

  // ==========================================================================
  // Stimulus tasks
  // ==========================================================================

  // Pulses last one cycle unless a task drives them again.
  always @(negedge clk) begin
    #0.1;
    cmd_row_valid_p2 = 1'b0;
    cmd_nrr_valid_p2 = 1'b0;
    reg_sppr_req = 1'b0;
    reg_hppr_req = 1'b0;
    reg_sppr_clr = 1'b0;
    reg_rpr_err_clr = 1'b0;
    reg_mit_cnt_clr = 1'b0;
    reg_rtab_reload = 1'b0;
    reg_rtab_clear = 1'b0;
    cmd_bist_go = 1'b0;
    bist_rpr_req = 1'b0;
  end

  task automatic tick();
    @(negedge clk);
    #0.2;
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) tick();
  endtask

  task automatic row_cmd(input logic [2:0] op, input int bank, input row_t row);
    tick();
    row_drive(op, bank, row);
  endtask

  // Drives the row bus in the current cycle
  task automatic row_drive(input logic [2:0] op, input int bank, input row_t row);
    if (op == UOD_AOP_ACT && word_ue(bank)) untrust_due[cycle+LANE_DELAY] = bank;
    cmd_row_valid_p2 = 1'b1;
    cmd_row_op_p2 = op;
    cmd_row_bank_p2 = UOD_BANK_W'(bank);
    cmd_row_row_p2 = row;
    if (op == UOD_AOP_ACT) host_act_at[cycle] = 1'b1;
    lane_q.push_back(lane_exp_t'{cycle + LANE_DELAY, op, UOD_BANK_W'(bank), model_map(bank, row)});
  endtask

  // Every ACT needs a closed bank, so a legal host sends at most one ACT per
  // bank between precharges. A PREA breaks runs of lookups longer than that.
  // NRRs count in the run because they hold the RAM read port as ACTs do.
  int look_run = 0;
  int last_look_cycle = NEVER;

  // The NRR lookup: bank and row on the row bus with the row valid low
  task automatic nrr(input int bank, input row_t row);
    if (look_run >= UOD_NUM_BANKS && last_look_cycle == cycle) row_cmd(UOD_AOP_PREA, 0, '0);
    tick();
    look_run = (last_look_cycle == cycle - 1) ? look_run + 1 : 1;
    last_look_cycle = cycle;
    cmd_nrr_valid_p2 = 1'b1;
    cmd_row_op_p2 = UOD_AOP_ACT;
    cmd_row_bank_p2 = UOD_BANK_W'(bank);
    cmd_row_row_p2 = row;
    host_act_at[cycle] = 1'b1;
    nrr_q.push_back(lane_exp_t'{cycle + LANE_DELAY, UOD_AOP_ACT, UOD_BANK_W'(bank),
                                model_map(bank, row)});
    if (word_ue(bank)) nrr_lost_due[cycle+LANE_DELAY] = 1'b1;
  endtask

  task automatic act(input int bank, input row_t row);
    if (look_run >= UOD_NUM_BANKS && last_look_cycle == cycle) row_cmd(UOD_AOP_PREA, 0, '0);
    row_cmd(UOD_AOP_ACT, bank, row);
    look_run = (last_look_cycle == cycle - 1) ? look_run + 1 : 1;
    last_look_cycle = cycle;
  endtask

  task automatic soft_repair(input int bank, input row_t row);
    tick();
    reg_rpr_bank = UOD_BANK_W'(bank);
    reg_sppr_row = row;
    reg_sppr_req = 1'b1;
  endtask

  task automatic hard_repair(input int bank, input row_t row);
    tick();
    reg_rpr_bank = UOD_BANK_W'(bank);
    reg_hppr_row = row;
    reg_hppr_req = 1'b1;
  endtask

  task automatic soft_clear(input int bank);
    tick();
    reg_rpr_bank = UOD_BANK_W'(bank);
    reg_sppr_clr = 1'b1;
  endtask

  task automatic err_clear();
    tick();
    reg_rpr_err_clr = 1'b1;
  endtask

  task automatic expect_err(input logic value, input string what);
    idle(3);
    if (row_rpr_err !== value)
      fail($sformatf("%s: repair error %b, expected %b", what, row_rpr_err, value));
  endtask

  task automatic wait_init();
    int limit = 3 * UOD_FUSE_BITS;
    while (!row_init_done && limit > 0) begin
      tick();
      limit--;
    end
    if (!row_init_done) fail("fuse load did not end");
  endtask

  task automatic wait_idle_repair();
    int limit = 200;
    while (row_rpr_busy && limit > 0) begin
      tick();
      limit--;
    end
    if (row_rpr_busy) fail("repair stayed busy");
  endtask

  task automatic reset_block(input int cycles);
    tick();
    rst_n = 1'b0;
    #0.05;
    if (rst_sync_n !== 1'b0) fail("synchronized reset not asserted at once");
    idle(cycles);
    rst_n = 1'b1;
    @(posedge clk);
    #0.05;
    if (rst_sync_n !== 1'b0) fail("synchronized reset released after one edge");
    @(posedge clk);
    #0.05;
    if (rst_sync_n !== 1'b1) fail("synchronized reset not released after two edges");
    tick();
  endtask

  // Every hard and soft row of every bank, and one unrepaired row, with PRE
  // and PREA in between to check the lane order
  task automatic sweep_mapping();
    for (int bank = 0; bank < UOD_NUM_BANKS; bank++) begin
      for (int entry = 0; entry < UOD_NUM_HARD; entry++) begin
        act(bank, image_r[bank][entry]);
        if (entry % 3 == 0) row_cmd(UOD_AOP_PRE, bank, '0);
      end
      for (int entry = 0; entry < UOD_NUM_SOFT; entry++) act(bank, model_soft_r[bank][entry]);
      act(bank, row_t'(bank * 977 + 3));
      row_cmd(UOD_AOP_PREA, 0, '0);
    end
  endtask

  // NRRs of the same rows, back to back and between ACTs
  task automatic sweep_nrr();
    for (int bank = 0; bank < UOD_NUM_BANKS; bank++) begin
      for (int entry = 0; entry < UOD_NUM_HARD; entry++) begin
        nrr(bank, image_r[bank][entry]);
        if (entry % 2 == 0) act(bank, image_r[bank][entry]);
      end
      for (int entry = 0; entry < UOD_NUM_SOFT; entry++) nrr(bank, model_soft_r[bank][entry]);
      nrr(bank, row_t'(bank * 977 + 3));
      row_cmd(UOD_AOP_PREA, 0, '0);
    end
  endtask

  // ==========================================================================
  // Neighbour check, combinational
  // ==========================================================================

  task automatic check_nbr(input prow_t prow);
    int index = prow[UOD_PROW_SPARE] ? int'(prow[UOD_SPARE_W-1:0]) : int'(prow[UOD_ROW_W-1:0]);
    int last = prow[UOD_PROW_SPARE] ? SPARE_LAST : NORMAL_LAST;
    int offset[4] = '{-2, -1, 1, 2};
    prow_t got[4];
    mit_nbr_prow = prow;
    #0.05;
    got = '{row_nbr_prow_m2, row_nbr_prow_m1, row_nbr_prow_p1, row_nbr_prow_p2};
    for (int side = 0; side < 4; side++) begin
      int target = index + offset[side];
      logic within_region = target >= 0 && target <= last;
      prow_t expected = prow[UOD_PROW_SPARE] ? spare_prow(target) : {1'b0, row_t'(target)};
      if (row_nbr_valid[side] !== within_region || (within_region && got[side] !== expected)) begin
        fail($sformatf(
             "neighbour %0d of %h: valid %b prow %h, expected %b %h",
             offset[side],
             prow,
             row_nbr_valid[side],
             got[side],
             within_region,
             expected
             ));
      end
    end
    n_nbr_checks++;
  endtask

  // ==========================================================================
  // Fuse image
  // ==========================================================================

  // Bank 3: row 100 in entries 1 and 5, row 200 in entry 2, entry 6 for row
  // 300 and entry 7 free. Bank 7 is full, bank 9 uses only entry 7 and bank 0
  // is empty. The other banks get random entries with holes.
  task automatic build_image();
    for (int bank = 0; bank < UOD_NUM_BANKS; bank++) begin
      for (int entry = 0; entry < UOD_NUM_HARD; entry++) begin
        image_v[bank][entry] = ($urandom_range(2) == 0) && entry < UOD_NUM_HARD - 1;
        image_r[bank][entry] = row_t'($urandom_range(NORMAL_LAST));
        model_soft_r[bank][entry%UOD_NUM_SOFT] = row_t'($urandom_range(NORMAL_LAST));
      end
    end
    for (int entry = 0; entry < UOD_NUM_HARD; entry++) begin
      image_v[0][entry] = 1'b0;
      image_v[3][entry] = 1'b0;
      image_v[7][entry] = 1'b1;
      image_r[7][entry] = row_t'(1000 + entry);
      image_v[9][entry] = (entry == UOD_NUM_HARD - 1);
    end
    image_v[3][1] = 1'b1;
    image_r[3][1] = 17'd100;
    image_v[3][5] = 1'b1;
    image_r[3][5] = 17'd100;
    image_v[3][2] = 1'b1;
    image_r[3][2] = 17'd200;
    image_v[3][6] = 1'b0;
    image_r[3][6] = 17'd300;
    image_v[3][0] = 1'b1;
    image_r[3][0] = NORMAL_LAST;
  endtask

  // ==========================================================================
  // Protected table tests
  // ==========================================================================

  // The flip lands in the RAM at the end of this time step, so a read made in
  // this cycle already returns it.
  task automatic flip(input int bank, input int index);
    u_hard_ram.flip_bit(bank, index);
    flip_mask[bank][index] = ~flip_mask[bank][index];
  endtask

  task automatic reload_cmd();
    tick();
    reg_rtab_reload = 1'b1;
  endtask

  task automatic tab_clear();
    tick();
    reg_rtab_clear = 1'b1;
  endtask

  task automatic wait_reload();
    int limit = 6 * UOD_FUSE_BITS;
    idle(2);
    while ((row_rtab_reloading || model_reloading(cycle)) && limit > 0) begin
      tick();
      limit--;
    end
    if (row_rtab_reloading) fail("reload did not end");
    idle(2);
  endtask

  task automatic check_word(input int bank, input string what);
    word_t stored = u_hard_ram.read_word(bank);
    word_t expected = image_word(bank) ^ flip_mask[bank];
    if (stored !== expected) begin
      fail($sformatf("%s: word %0d holds %h, expected %h", what, bank, stored, expected));
    end
  endtask

  task automatic ecs_lookup(input int bank, input row_t row, input logic with_act);
    int start;
    tick();
    ecs_map_req = 1'b1;
    ecs_map_bank = UOD_BANK_W'(bank);
    ecs_map_row = row;
    ecs_start = cycle;
    start = cycle;
    if (with_act) row_drive(UOD_AOP_ACT, UOD_NUM_BANKS - 1, 17'd77);
    while (!row_ecs_map_valid && cycle < start + 70) tick();
    if (!row_ecs_map_valid) fail("ECS lookup not answered");
    else if (blocked_at(start) && cycle != start + 2)
      fail($sformatf("blocked ECS lookup answered %0d cycles after its request", cycle - start));
    tick();
  endtask

  // A hard repair of bank 0 whose word takes a single flip after its own
  // read, then an ACT to the bank reading the flipped word in the cycle
  // before the acknowledge, the acknowledge cycle or the commit cycle. Its
  // write-back must be cancelled, so the new entry survives.
  localparam int RACE_BANK = 0;

  task automatic commit_race(input int offset, input row_t row);
    int commit;
    int start;
    int corrected = n_tab_ce;
    prog_hold = 12;
    hard_repair(RACE_BANK, row);
    start = cycle;
    while (!fuse_prog_req && cycle < start + 100) tick();
    if (!fuse_prog_req) fail("race repair not started");
    idle(2);
    flip(RACE_BANK, offset * 5 + 2);
    if (offset == 0) begin
      while (!(prog_wait == 0 && !fuse_prog_ack)) tick();
      row_drive(UOD_AOP_ACT, RACE_BANK, row);
    end else begin
      while (!fuse_prog_ack) tick();
      if (offset == 1) row_drive(UOD_AOP_ACT, RACE_BANK, row);
      else act(RACE_BANK, row);
    end
    prog_hold = 0;
    wait_idle_repair();
    commit = last_ack_cycle + 1;
    idle(6);
    if (wr_last[RACE_BANK] != commit) begin
      fail($sformatf("word %0d written after the commit (offset %0d)", RACE_BANK, offset));
    end
    if (n_tab_ce != corrected + 1) fail("race ACT did not read the flipped word");
    check_word(RACE_BANK, "repair meeting a corrected read");
    act(RACE_BANK, row);
    row_cmd(UOD_AOP_PREA, 0, '0);
  endtask

  task automatic tab_sequence();
    int base;
    int start;
    int writes;

    // Reset with random table contents and a slow fuse. Nothing is checked,
    // counted or marked before the load ends.
    $display("phase at cycle %0d: Load after reset over random table contents", cycle);
    fuse_pause = 75;
    idle(3);
    for (int bank = 0; bank < UOD_NUM_BANKS; bank++) begin
      u_hard_ram.write_word(bank, {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    end
    rst_n = 1'b1;
    while (!row_init_done && cycle < 8 * UOD_FUSE_BITS) tick();
    if (!row_init_done) fail("slow fuse load did not end");
    fuse_pause = 25;

    // Scrub sweep from the end of the load, with a single flip in a word that
    // no command touches
    $display("phase at cycle %0d: Scrub sweep of all 32 words", cycle);
    flip(20, 3 * CODE_W + 5);
    rd_log_cycle.delete();
    rd_log_bank.delete();
    idle(UOD_NUM_BANKS * 256 + 20);
    if (rd_log_cycle.size() != UOD_NUM_BANKS) begin
      fail($sformatf("scrub made %0d reads in a sweep", rd_log_cycle.size()));
    end
    for (int index = 0; index < rd_log_cycle.size() && index < UOD_NUM_BANKS; index++) begin
      if (rd_log_cycle[index] != init_cycle + 256 * (index + 1) || rd_log_bank[index] != index) begin
        fail($sformatf("scrub read %0d of word %0d in cycle %0d, expected word %0d in %0d", index,
                       rd_log_bank[index], rd_log_cycle[index], index,
                       init_cycle + 256 * (index + 1)));
      end
    end
    check_word(20, "scrub write-back");
    if (wr_count[20] != 2) fail("scrub wrote word 20 other than once");

    // A disabled scrub makes no read, and a scrub read waits behind host ACTs
    reg_rtab_scrub_en = 1'b0;
    rd_log_cycle.delete();
    idle(600);
    if (rd_log_cycle.size() != 0) fail("scrub read while disabled");
    reg_rtab_scrub_en = 1'b1;
    base = cycle;
    idle(250);
    for (int step = 0; step < 12; step++) act(step, 17'd50 + step);
    idle(30);
    if (rd_log_bank.size() == 0 || rd_log_cycle[$] < base + 256) fail("scrub read missing");
    reg_rtab_scrub_en = 1'b0;
    idle(4);

    // Every single flip of one entry, found by host ACTs and written back
    $display("phase at cycle %0d: Single flips through the lookup", cycle);
    for (int index = 0; index < CODE_W; index++) begin
      writes = wr_count[7];
      flip(7, 4 * CODE_W + index);
      tick();
      act(7, image_r[7][4]);
      idle(4);
      check_word(7, "single flip written back");
      if (wr_count[7] != writes + 1) fail("single flip not written back once");
      row_cmd(UOD_AOP_PREA, 0, '0);
    end
    for (int entry = 0; entry < UOD_NUM_HARD; entry++) begin
      flip(21, entry * CODE_W + $urandom_range(CODE_W - 1));
      tick();
      nrr(21, image_r[21][entry]);
      idle(4);
      check_word(21, "single flip through an NRR");
    end

    // Two corrected reads of one word back to back make one write-back
    $display("phase at cycle %0d: Write-back slot", cycle);
    writes = wr_count[5];
    flip(5, 7);
    tick();
    act(5, 17'd1);
    act(5, 17'd2);
    idle(4);
    if (wr_count[5] != writes + 1) fail("back-to-back reads wrote the word twice");
    check_word(5, "back-to-back corrected reads");

    // A corrected read of another word while the slot is full is not queued
    writes = wr_count[6];
    flip(5, 30);
    flip(6, 31);
    tick();
    act(5, 17'd1);
    act(6, 17'd2);
    idle(4);
    if (wr_count[6] != writes) fail("second word queued while the slot was full");
    check_word(6, "read of another word while the slot is full");
    act(6, 17'd3);
    idle(4);
    check_word(6, "later read of the second word");
    row_cmd(UOD_AOP_PREA, 0, '0);

    // Commit race in each of the three cycles
    $display("phase at cycle %0d: Repair commit meeting a corrected read", cycle);
    commit_race(0, 17'd601);
    commit_race(1, 17'd602);
    commit_race(2, 17'd603);

    // Corrected read counts up to saturation, then clears
    $display("phase at cycle %0d: Corrected read count", cycle);
    for (int step = 0; step < 260; step++) begin
      flip(12, $urandom_range(WORD_W - 1));
      tick();
      act(12, 17'd9);
      idle(3);
      if (step % 30 == 0) row_cmd(UOD_AOP_PREA, 0, '0);
    end
    if (row_rtab_ce_cnt != 8'd255) fail("corrected count not saturated");
    tab_clear();
    idle(2);
    flip(12, 40);
    tick();
    act(12, 17'd9);
    tab_clear();
    idle(3);
    if (row_rtab_ce_cnt != 8'd1) fail("read in the clear cycle not counted after the clear");

    // Double flips in check bits, which leave the stored row and valid bit
    // intact, so only the uncorrectable flag keeps the entry out of the
    // compare. Then lost banks, the first lost bank, refused hard repair,
    // served soft repair, no write-back, NRR drop and ECS not served
    $display("phase at cycle %0d: Uncorrectable entries and lost banks", cycle);
    writes = wr_count[8];
    flip(8, 2 * CODE_W + 18);
    flip(8, 2 * CODE_W + 20);
    tick();
    act(8, image_r[8][2]);
    idle(6);
    if (wr_count[8] != writes) fail("word with an uncorrectable entry written back");
    flip(9, 7 * CODE_W + 19);
    flip(9, 7 * CODE_W + 23);
    tick();
    nrr(9, image_r[9][7]);
    idle(4);
    hard_repair(8, 17'd4000);
    expect_err(1'b1, "hard repair of a lost bank");
    err_clear();
    soft_repair(8, 17'd4001);
    expect_err(1'b0, "soft repair of a lost bank");
    ecs_lookup(3, 17'd100, 1'b1);
    ecs_lookup(8, 17'd4001, 1'b0);
    reload_cmd();
    idle(3);
    hard_repair(4, 17'd4002);
    expect_err(1'b1, "hard repair during a reload");
    err_clear();
    soft_repair(4, 17'd4003);
    expect_err(1'b1, "soft repair during a reload");
    err_clear();
    reload_cmd();
    expect_err(1'b1, "reload during a reload");
    err_clear();
    wait_reload();
    act(8, 17'd4001);
    act(8, image_r[8][2]);
    act(9, image_r[9][7]);
    check_word(8, "reload");
    check_word(9, "reload");

    // ECS lookups whose own read, or a host read just before, finds an
    // uncorrectable entry, and one in flight when a reload starts
    $display("phase at cycle %0d: ECS lookups not served", cycle);
    flip(13, 5);
    flip(13, 6);
    tick();
    ecs_lookup(13, image_r[13][0], 1'b0);
    reload_cmd();
    wait_reload();
    flip(14, 50);
    flip(14, 51);
    tick();
    act(14, 17'd5);
    tick();
    ecs_map_req = 1'b1;
    ecs_map_bank = 5'd2;
    ecs_map_row = 17'd6;
    ecs_start = cycle;
    reg_rtab_reload = 1'b0;
    while (!row_ecs_map_valid) tick();
    tick();
    reload_cmd();
    wait_reload();
    tick();
    ecs_map_req = 1'b1;
    ecs_map_bank = 5'd2;
    ecs_map_row = 17'd6;
    ecs_start = cycle;
    reg_rtab_reload = 1'b1;
    while (!row_ecs_map_valid) tick();
    tick();
    wait_reload();
    ecs_lookup(2, 17'd6, 1'b0);

    // A corrected read followed by a reload leaves the word to the load
    $display("phase at cycle %0d: Reload cancels the write-back", cycle);
    writes = wr_count[31];
    flip(31, 100);
    tick();
    act(31, 17'd8);
    reload_cmd();
    idle(8);
    if (wr_count[31] != writes) fail("write-back made after the reload started");
    wait_reload();
    check_word(31, "reload after a corrected read");

    // Reload refused while a hard repair is busy, and in the cycle in which
    // one is taken
    $display("phase at cycle %0d: Reload refusals", cycle);
    prog_hold = 30;
    hard_repair(15, 17'd700);
    idle(4);
    reload_cmd();
    expect_err(1'b1, "reload during a hard repair");
    err_clear();
    prog_hold = 0;
    wait_idle_repair();
    hard_repair(16, 17'd701);
    reload_cmd();
    expect_err(1'b1, "reload in the cycle a hard repair is taken");
    err_clear();
    wait_idle_repair();
    idle(4);
    act(15, 17'd700);
    act(16, 17'd701);

    // A hard repair whose own word read finds an uncorrectable entry stops
    // before the fuse program
    $display("phase at cycle %0d: Hard repair abandoned on its own read", cycle);
    flip(17, 8);
    flip(17, 9);
    tick();
    start = n_programs;
    hard_repair(17, 17'd702);
    idle(10);
    if (n_programs != start || row_rpr_busy) fail("repair of an uncorrectable word programmed");
    expect_err(1'b1, "repair abandoned on its own read");
    err_clear();
    reload_cmd();
    wait_reload();
    act(17, 17'd702);
    idle(10);

    if (lane_q.size() != 0) fail("lane A operations still expected at the end");
    if (nrr_q.size() != 0) fail("NRR rows still expected at the end");
    $display("table checks %0d, corrected %0d, uncorrectable %0d, untrusted %0d, NRR lost %0d",
             n_tab_checks, n_tab_ce, n_tab_ue, n_untrust, n_nrr_lost);
    $display("ECS answers %0d (not served %0d), repair errors %0d, programs %0d, loads %0d",
             n_ecs_answers, n_ecs_unserved, n_rpr_errors, n_programs, n_loads);
    if (n_tab_ce < 290 || n_tab_ue < 5 || n_untrust < 2 || n_nrr_lost < 1 ||
        n_ecs_unserved < 4 || n_ecs_answers < 6 || n_loads < 7 || n_programs < 5) begin
      fail("a table test phase ran fewer checks than planned");
    end
    if (failures == 0) $display("TEST PASSED");
    else $fatal(1, "%0d checks failed", failures);
  endtask

  // ==========================================================================
  // Self-test tests
  // ==========================================================================

  task automatic bist_repair(input int bank, input row_t row, input logic [UOD_NUM_HARD-1:0] good,
                             input logic [1:0] result, input int entry);
    int start;
    int limit = 300;
    tick();
    bist_rpr_req  = 1'b1;
    bist_rpr_bank = UOD_BANK_W'(bank);
    bist_rpr_row  = row;
    bist_rpr_good = good;
    start = cycle;
    tick();
    while (!row_bist_rpr_done && limit > 0) begin
      tick();
      limit--;
    end
    if (!row_bist_rpr_done) begin
      fail($sformatf("self-test repair of bank %0d row %0d not answered", bank, row));
    end else if (row_bist_rpr_result !== result ||
                 (result == UOD_BRPR_DONE && row_bist_rpr_entry !== UOD_HARD_W'(entry))) begin
      fail($sformatf("self-test repair of bank %0d row %0d: result %0d entry %0d, planned %0d %0d",
                     bank, row, row_bist_rpr_result, row_bist_rpr_entry, result, entry));
    end
    idle(2);
  endtask

  task automatic bist_sequence();
    int start;
    int programs;

    $display("phase at cycle %0d: Load and free spares", cycle);
    idle(3);
    rst_n = 1'b1;
    @(posedge rst_sync_n);
    wait_init();
    idle(4);

    // A soft repair of bank 4 row 700, for the soft result later
    soft_repair(4, 17'd700);
    idle(4);

    // Register requests and reloads from the start pulse on are refused
    $display("phase at cycle %0d: Register requests refused during the self-test", cycle);
    tick();
    cmd_bist_go = 1'b1;
    reg_rpr_bank = 5'd5;
    reg_sppr_row = 17'd10;
    reg_sppr_req = 1'b1;
    expect_err(1'b1, "soft repair with the start pulse");
    err_clear();
    tick();
    cmd_bist_go = 1'b1;
    reg_rtab_reload = 1'b1;
    expect_err(1'b1, "reload with the start pulse");
    err_clear();
    bist_active = 1'b1;
    hard_repair(6, 17'd11);
    expect_err(1'b1, "hard repair during the self-test");
    err_clear();
    soft_clear(4);
    expect_err(1'b1, "release during the self-test");
    err_clear();
    reload_cmd();
    expect_err(1'b1, "reload during the self-test");
    err_clear();
    soft_repair(5, 17'd12);
    expect_err(1'b1, "soft repair during the self-test");
    err_clear();
    idle(4);

    // Lookups of every bank, against host ACTs now and then
    $display("phase at cycle %0d: Self-test lookups", cycle);
    bist_map_on = 1'b1;
    for (int step = 0; step < 600; step++) begin
      if ($urandom_range(9) == 0) act($urandom_range(UOD_NUM_BANKS - 1), pick_row(3));
      else tick();
      if (step % 100 == 99) row_cmd(UOD_AOP_PREA, 0, '0);
    end

    // A lost bank serves no lookup, and the other banks go on
    $display("phase at cycle %0d: Self-test lookups with a lost bank", cycle);
    flip(11, 2 * CODE_W + 3);
    flip(11, 2 * CODE_W + 9);
    flip(22, 5 * CODE_W + 1);
    bist_bias_bank = 11;
    tick();
    for (int step = 0; step < 600; step++) begin
      if (step == 300) act(22, 17'd3);
      tick();
    end
    bist_map_on = 1'b0;
    bist_bias_bank = -1;
    while (bist_map_req) tick();
    idle(4);
    if (row_rtab_lost[11] !== 1'b1) fail("bank 11 not lost by its self-test lookup");

    // Repairs: lost bank, soft entry, full bank
    $display("phase at cycle %0d: Self-test repairs", cycle);
    programs = n_programs;
    bist_repair(11, 17'd40, 8'hff, UOD_BRPR_LOST, 0);
    bist_repair(4, 17'd700, 8'hff, UOD_BRPR_SOFT, 0);
    bist_repair(7, 17'd41, 8'hff, UOD_BRPR_NONE, 0);
    if (n_programs != programs) fail("fuse programmed for a repair without a free spare");

    // Bank 3 maps row 100 in entries 1 and 5 and row 200 in entry 2. A row
    // already repaired takes an entry above its own, and a failing spare is
    // never taken.
    bist_repair(3, 17'd100, 8'hff, UOD_BRPR_DONE, 6);
    bist_repair(3, 17'd100, 8'h7f, UOD_BRPR_NONE, 0);
    bist_repair(3, 17'd200, 8'hf7, UOD_BRPR_DONE, 4);
    bist_repair(3, 17'd999, 8'h8f, UOD_BRPR_DONE, 3);
    bist_repair(0, 17'd5, 8'h04, UOD_BRPR_DONE, 2);
    bist_repair(0, 17'd6, 8'h04, UOD_BRPR_NONE, 0);
    bist_repair(0, 17'd5, 8'hfc, UOD_BRPR_DONE, 3);

    // A repair read against host ACTs holding the port
    prog_hold = 8;
    tick();
    bist_rpr_req  = 1'b1;
    bist_rpr_bank = 5'd1;
    bist_rpr_row  = 17'd321;
    bist_rpr_good = 8'hff;
    start = cycle;
    for (int step = 0; step < 6; step++) act(step + 20, 17'd321);
    while (!row_bist_rpr_done && cycle < start + 200) tick();
    prog_hold = 0;
    idle(4);

    // An uncorrectable entry in the repair's own read
    flip(17, 6 * CODE_W + 2);
    flip(17, 6 * CODE_W + 12);
    tick();
    programs = n_programs;
    bist_repair(17, 17'd77, 8'hff, UOD_BRPR_LOST, 0);
    if (n_programs != programs) fail("fuse programmed after an uncorrectable word read");
    if (row_rtab_lost[17] !== 1'b1) fail("bank 17 not lost by the repair read");
    if (row_rpr_err !== 1'b0) fail("repair error set by a self-test repair");

    // The mapping after the repairs, and the end of the period
    bist_active = 1'b0;
    idle(2);
    act(3, 17'd100);
    act(3, 17'd200);
    act(3, 17'd999);
    act(0, 17'd5);
    act(1, 17'd321);
    row_cmd(UOD_AOP_PREA, 0, '0);
    soft_repair(5, 17'd13);
    expect_err(1'b0, "soft repair after the self-test");
    hard_repair(2, 17'd14);
    wait_idle_repair();
    expect_err(1'b0, "hard repair after the self-test");
    idle(10);

    if (lane_q.size() != 0) fail("lane A operations still expected at the end");
    $display("self-test lookups %0d (not served %0d, spare %0d, waited %0d), free checks %0d",
             n_bist_answers, n_bist_unserved, n_bist_spare, n_bist_waits, n_free_checks);
    $display("self-test repairs done %0d, none %0d, lost %0d, soft %0d; refused requests %0d, takes %0d",
             n_bist_results[UOD_BRPR_DONE], n_bist_results[UOD_BRPR_NONE],
             n_bist_results[UOD_BRPR_LOST], n_bist_results[UOD_BRPR_SOFT], n_bist_refused,
             n_takes);
    if (n_bist_answers < 200 || n_bist_unserved < 10 || n_bist_spare < 10 || n_bist_waits < 5 ||
        n_bist_results[UOD_BRPR_DONE] < 6 || n_bist_results[UOD_BRPR_NONE] < 3 ||
        n_bist_results[UOD_BRPR_LOST] < 2 || n_bist_results[UOD_BRPR_SOFT] < 1 ||
        n_bist_refused < 4 || n_takes < 3 || n_free_checks < 1000) begin
      fail("a self-test phase ran fewer checks than planned");
    end
    if (failures == 0) $display("TEST PASSED");
    else $fatal(1, "%0d checks failed", failures);
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================

  int ack_cycle;
  int pulse_cycle;
  int choice;

  initial begin
    for (int bank = 0; bank < UOD_NUM_BANKS; bank++) begin
      for (int entry = 0; entry < UOD_NUM_SOFT; entry++) model_soft_r[bank][entry] = '0;
    end
    build_image();
    model_reset();
    if ($test$plusargs("UOD_TEST=row_tab")) begin
      tab_sequence();
      $finish;
    end
    if ($test$plusargs("UOD_TEST=row_bist")) begin
      bist_sequence();
      $finish;
    end

    // Reset, a request in the first cycle after it, and a reset in mid-load
    $display(
        "phase at cycle %0d: Reset, a request in the first cycle after it, and a reset in mid-load",
        cycle);
    idle(3);
    rst_n = 1'b1;
    @(posedge rst_sync_n);
    soft_repair(2, 17'd11);
    expect_err(1'b1, "soft repair in the first cycle after reset");
    err_clear();
    idle(300);
    hard_repair(2, 17'd12);
    expect_err(1'b1, "hard repair during the fuse load");
    if (fuse_prog_req) fail("fuse program started during the load");
    reset_block(4);
    if (row_rpr_err) fail("repair error survived reset");
    wait_init();
    idle(4);

    // Mapping through the loaded hard entries, every bank
    $display("phase at cycle %0d: Mapping through the loaded hard entries, every bank", cycle);
    sweep_mapping();
    for (int bank = 0; bank < UOD_NUM_BANKS; bank++) begin
      tick();
      reg_rpr_bank = UOD_BANK_W'(bank);
    end
    idle(4);

    // NRR lookups through the same entries
    $display("phase at cycle %0d: NRR lookups through the loaded hard entries", cycle);
    sweep_nrr();
    idle(4);

    // Soft repair, with ACTs on both sides of the boundary
    $display("phase at cycle %0d: Soft repair, with ACTs on both sides of the boundary", cycle);
    soft_repair(3, 17'd100);
    pulse_cycle = cycle;
    act(3, 17'd100);
    act(3, 17'd100);
    if (cycle != pulse_cycle + 2) fail("boundary ACTs not back to back");
    act(3, 17'd200);
    soft_repair(3, 17'd100);
    act(3, 17'd100);
    act(3, 17'd100);
    soft_repair(3, 17'd200);
    soft_repair(3, 17'd555);
    idle(2);
    act(3, 17'd200);
    act(3, 17'd555);
    act(3, 17'd100);
    expect_err(1'b0, "four soft repairs");

    // NRRs on both sides of a soft repair boundary, alone and beside ACTs
    $display("phase at cycle %0d: NRRs on both sides of a soft repair boundary", cycle);
    soft_repair(4, 17'd100);
    pulse_cycle = cycle;
    nrr(4, 17'd100);
    nrr(4, 17'd100);
    if (cycle != pulse_cycle + 2) fail("boundary NRRs not back to back");
    nrr(4, 17'd100);
    soft_repair(4, 17'd101);
    act(4, 17'd101);
    nrr(4, 17'd101);
    nrr(4, 17'd101);
    soft_repair(4, 17'd102);
    nrr(4, 17'd102);
    act(4, 17'd102);
    nrr(4, 17'd102);
    idle(2);
    nrr(4, 17'd100);
    nrr(4, 17'd101);
    nrr(4, 17'd102);
    nrr(4, 17'd103);
    expect_err(1'b0, "soft repairs met by NRRs");

    // Full soft table
    $display("phase at cycle %0d: Full soft table", cycle);
    soft_repair(3, 17'd777);
    act(3, 17'd777);
    act(3, 17'd777);
    expect_err(1'b1, "fifth soft repair");
    err_clear();
    expect_err(1'b0, "error clear");

    // Clear and request in one cycle leave only the new entry
    $display("phase at cycle %0d: Clear and request in one cycle leave only the new entry", cycle);
    tick();
    reg_rpr_bank = 5'd3;
    reg_sppr_clr = 1'b1;
    reg_sppr_row = 17'd888;
    reg_sppr_req = 1'b1;
    act(3, 17'd100);
    act(3, 17'd888);
    act(3, 17'd100);
    idle(2);
    soft_clear(3);
    act(3, 17'd888);
    act(3, 17'd888);
    act(3, 17'd100);
    idle(4);

    // Hard repair of an empty bank, with ACTs around the acknowledge
    $display("phase at cycle %0d: Hard repair of an empty bank, with ACTs around the acknowledge",
             cycle);
    hard_repair(0, 17'd42);
    // Two ACTs hold the RAM read port when the repair first asks for it.
    while (!fuse_prog_req) begin
      act(0, 17'd42);
      act(1, 17'd42);
      tick();
    end
    while (!fuse_prog_ack) act(0, 17'd42);
    ack_cycle = cycle;
    act(0, 17'd42);
    act(0, 17'd42);
    act(0, 17'd42);
    if (cycle != ack_cycle + 3) fail("ACTs after the acknowledge not back to back");
    wait_idle_repair();
    expect_err(1'b0, "hard repair");

    // The same with NRRs, which hold the RAM read port as ACTs do
    $display("phase at cycle %0d: Hard repair with NRRs around the acknowledge", cycle);
    hard_repair(1, 17'd43);
    while (!fuse_prog_req) begin
      nrr(1, 17'd43);
      nrr(2, 17'd43);
      tick();
    end
    while (!fuse_prog_ack) nrr(1, 17'd43);
    ack_cycle = cycle;
    nrr(1, 17'd43);
    nrr(1, 17'd43);
    act(1, 17'd43);
    nrr(1, 17'd43);
    if (cycle != ack_cycle + 4) fail("NRRs after the acknowledge not back to back");
    wait_idle_repair();
    expect_err(1'b0, "hard repair met by NRRs");

    // Requests during a program change nothing
    $display("phase at cycle %0d: Requests during a program change nothing", cycle);
    prog_hold = 30;
    hard_repair(3, 17'd300);
    idle(4);
    soft_repair(3, 17'd301);
    expect_err(1'b1, "soft repair during a program");
    err_clear();
    hard_repair(4, 17'd302);
    expect_err(1'b1, "hard repair during a program");
    err_clear();
    prog_hold = 0;
    wait_idle_repair();
    act(3, 17'd300);
    act(3, 17'd301);
    act(4, 17'd302);

    // Full hard tables: bank 3 takes entry 7 and is then full, bank 7 is
    // full and bank 9 holds only entry 7
    $display(
        "phase at cycle %0d: Full hard tables: bank 3 takes entry 7 and is then full, bank 7 is full and bank 9 holds only entry 7",
        cycle);
    hard_repair(3, 17'd303);
    wait_idle_repair();
    expect_err(1'b0, "hard repair into entry 7");
    hard_repair(3, 17'd306);
    expect_err(1'b1, "hard repair of full bank 3");
    err_clear();
    hard_repair(9, 17'd304);
    expect_err(1'b1, "hard repair of bank 9");
    err_clear();
    tick();
    reg_rpr_bank = 5'd7;
    reg_hppr_row = 17'd305;
    reg_hppr_req = 1'b1;
    reg_rpr_err_clr = 1'b1;
    expect_err(1'b1, "error set and clear in one cycle");
    err_clear();
    idle(2);
    for (int bank = 0; bank < UOD_NUM_BANKS; bank++) begin
      tick();
      reg_rpr_bank = UOD_BANK_W'(bank);
    end

    // Soft repairs on several banks, then a full sweep with ECS lookups
    $display(
        "phase at cycle %0d: Soft repairs on several banks, then a full sweep with ECS lookups",
        cycle);
    for (int bank = 10; bank < 20; bank++) begin
      soft_repair(bank, image_r[bank][1]);
      soft_repair(bank, model_soft_r[bank][1]);
    end
    idle(4);
    ecs_on = 1'b1;
    sweep_mapping();
    sweep_nrr();

    // ECS against bursts of host ACTs
    $display("phase at cycle %0d: ECS against bursts of host ACTs", cycle);
    for (int burst = 0; burst < 20; burst++) begin
      for (int step = 0; step < 24; step++) begin
        if ($urandom_range(3) == 0) nrr($urandom_range(UOD_NUM_BANKS - 1), pick_row(3));
        else act($urandom_range(UOD_NUM_BANKS - 1), pick_row(3));
      end
      idle($urandom_range(3));
    end
    idle(10);

    // Retire records: a hard repair behind a soft entry, then releases of
    // banks with hard entries behind their soft ones, met by host ACTs
    $display("phase at cycle %0d: Retire and release records under host ACTs", cycle);
    hard_repair(10, image_r[10][1]);
    idle(4);
    wait_idle_repair();
    idle(2);
    for (int bank = 10; bank < 20; bank++) begin
      soft_clear(bank);
      repeat ((bank - 10) % 4) act($urandom_range(UOD_NUM_BANKS - 1), pick_row(3));
      idle(2);
    end
    soft_repair(11, 17'd9);
    soft_clear(11);
    soft_repair(11, 17'd9);
    idle(8);

    // Back-to-back releases, the last of an empty bank
    soft_repair(12, 17'd20);
    soft_repair(13, 17'd21);
    soft_repair(13, 17'd22);
    idle(2);
    soft_clear(12);
    soft_clear(13);
    soft_clear(13);
    idle(4);

    // Neighbours at both ends of both regions
    $display("phase at cycle %0d: Neighbours at both ends of both regions", cycle);
    for (int index = 0; index < 3; index++) begin
      check_nbr({1'b0, row_t'(index)});
      check_nbr({1'b0, row_t'(NORMAL_LAST - index)});
    end
    for (int index = 0; index < UOD_NUM_SPARES; index++) check_nbr(spare_prow(index));
    for (int count = 0; count < 200; count++)
    check_nbr({1'b0, row_t'($urandom_range(NORMAL_LAST))});

    // Counters on both lanes at once
    $display("phase at cycle %0d: Counters on both lanes at once", cycle);
    for (int bank = 0; bank < UOD_NUM_BANKS; bank++) begin
      field_mem[field_key(UOD_BANK_W'(bank), {1'b0, 17'd5})] = make_field(UOD_CNT_MAX - 1);
      field_mem[field_key(UOD_BANK_W'(bank), {1'b0, 17'd6})] = make_field(UOD_CNT_MAX);
      field_mem[field_key(UOD_BANK_W'(bank), spare_prow(0))] = make_field(UOD_CNT_MAX - 2);
    end
    perr_rate = 15;
    lane_b_on = 1'b1;
    for (int step = 0; step < 3000; step++) begin
      choice = $urandom_range(9);
      if (choice < 6) begin
        act($urandom_range(lane_b_first - 1), pick_act_row());
      end else if (choice == 6) begin
        row_cmd(UOD_AOP_PRE, $urandom_range(lane_b_first - 1), '0);
      end else if (choice == 7) begin
        tick();
        if ($urandom_range(9) == 0) reg_mit_cnt_clr = 1'b1;
        case ($urandom_range(
            4
        ))
          0: temp_t_eff = UOD_CNT_MAX;
          1: temp_t_eff = '0;
          2: temp_t_eff = UOD_MIT_THR_RST;
          default: temp_t_eff = UOD_CNT_W'($urandom_range(UOD_CNT_MAX));
        endcase
      end else begin
        tick();
      end
      if (step == 1500) soft_repair(2, 17'd5);
    end

    // Parity error counter up to saturation, then a clear
    $display("phase at cycle %0d: Parity error counter up to saturation, then a clear", cycle);
    perr_rate = 100;
    lane_b_dense = 1'b1;
    while (act_perr_cnt != 16'hffff && cycle < WATCHDOG_CYCLES - 20000) begin
      act($urandom_range(lane_b_first - 1), pick_act_row());
    end
    repeat (200) act($urandom_range(lane_b_first - 1), pick_act_row());
    if (act_perr_cnt != 16'hffff) fail("parity error counter did not hold at its maximum");
    tick();
    reg_mit_cnt_clr = 1'b1;
    idle(3);
    lane_b_dense = 1'b0;
    perr_rate = 15;

    // Reset in mid-traffic, then a lane B ACT in the first cycle after it
    $display(
        "phase at cycle %0d: Reset in mid-traffic, then a lane B ACT in the first cycle after it",
        cycle);
    ecs_on = 1'b0;
    while (ecs_map_req) tick();
    reset_block(3);
    act_b_first_cycle = cycle + 1;
    lane_b_on = 1'b0;
    idle(6);
    if (n_reset_acts == 0) fail("no counter-reset ACT seen");

    // Reset during a program: the entry does not go live and stays unfused
    $display(
        "phase at cycle %0d: Reset during a program: the entry does not go live and stays unfused",
        cycle);
    wait_init();
    idle(2);
    prog_hold = 40;
    hard_repair(5, 17'd4321);
    while (!fuse_prog_req) tick();
    idle(5);
    reset_block(2);
    prog_hold = 0;
    wait_init();
    idle(2);
    act(5, 17'd4321);
    act(0, 17'd42);
    act(3, 17'd300);
    sweep_mapping();
    idle(10);

    if (lane_q.size() != 0) fail("lane A operations still expected at the end");
    if (nrr_q.size() != 0) fail("NRR rows still expected at the end");
    $display("lane A checks %0d (spare %0d), ECS answers %0d (waited %0d)", n_lane_checks,
             n_spare_acts, n_ecs_answers, n_ecs_waits);
    $display("NRR rows %0d (soft %0d, hard %0d, normal %0d)", n_nrr_checks, n_nrr_soft,
             n_nrr_hard, n_nrr_normal);
    $display("counter writes A %0d B %0d both %0d, parity errors %0d (tracked %0d), saturated %0d",
             n_act_a, n_act_b, n_act_both, n_perr, n_perr_hit, n_saturated);
    $display("reset ACTs %0d, repair errors %0d, programs %0d, loads %0d, neighbour checks %0d",
             n_reset_acts, n_rpr_errors, n_programs, n_loads, n_nbr_checks);
    $display("retires soft %0d, hard %0d (behind a soft entry %0d)", n_ret_soft, n_ret_hard,
             n_ret_hard_soft);
    $display("releases %0d (several rows %0d, back to back %0d, with a soft repair %0d)", n_rel,
             n_rel_rows, n_rel_back, n_rel_with_soft);
    if (n_lane_checks < 1000 || n_spare_acts < 100 || n_ecs_answers < 100 || n_ecs_waits < 10 ||
        n_act_both < 300 || n_perr < 100 || n_perr_hit < 20 || n_saturated < 50 ||
        n_reset_acts < 50 || n_rpr_errors < 8 || n_programs < 3 || n_loads < 3 ||
        n_ret_soft < 20 || n_ret_hard < 4 || n_ret_hard_soft < 1 || n_rel < 10 || n_rel_rows < 3 ||
        n_rel_back < 1 || n_rel_with_soft < 1 || n_nrr_checks < 500 || n_nrr_soft < 20 ||
        n_nrr_hard < 50 || n_nrr_normal < 100) begin
      fail("a test phase ran fewer checks than planned");
    end
    if (failures == 0) $display("TEST PASSED");
    else $fatal(1, "%0d checks failed", failures);
    $finish;
  end

  function automatic row_t pick_act_row();
    case ($urandom_range(
        4
    ))
      0: return 17'd5;
      1: return 17'd6;
      2: return 17'd100;
      3: return image_r[$urandom_range(lane_b_first-1)][$urandom_range(UOD_NUM_HARD-1)];
      default: return row_t'($urandom_range(NORMAL_LAST));
    endcase
  endfunction

endmodule
