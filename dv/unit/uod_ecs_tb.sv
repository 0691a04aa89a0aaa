// ============================================================================
// uod_ecs_tb.sv : ECS and transparency unit testbench
// ============================================================================

module uod_ecs_tb;

  `include "uod_geom.vh"
  `include "uod_ops.vh"
  `include "uod_timing.vh"

  localparam longint WATCHDOG_CYCLES = 3_000_000;
  localparam int JOB_LIMIT = 4000;
  localparam int DEC_LAT = 3;
  localparam int RD_TO_PRE = 5;
  localparam int CREDIT_MAX = 1023;
  localparam longint CW_PER_PASS = 64'd1 << 28;
  localparam longint HOUR_CYCLES = 64'd1_440_000_000_000;
  localparam int PACE_HOURS = 12;
  localparam int PACE_CREDITS = 12;

  // Scaled pacing copy: one hour step every 5625 / 64 cycles
  localparam int SCALE_STEP = 64;
  localparam int SCALE_MOD = 5625;
  localparam int SCALE_CREDIT_W = 4;
  localparam int SCALE_CREDIT_MAX = (1 << SCALE_CREDIT_W) - 1;
  localparam int SCALE_SEGMENT = 40000;

  // Narrow transparency copy for saturation
  localparam int SMALL_COUNT_W = 4;
  localparam int SMALL_PASS_W = 3;

  typedef logic [UOD_ECSPOS_W-1:0] pos_t;
  typedef logic [UOD_BANK_W+UOD_PROW_W+UOD_COL_W-1:0] cell_t;

  typedef struct packed {
    logic                  valid;
    logic [1:0]            src;
    logic                  corr;
    logic                  ue;
    logic [UOD_BANK_W-1:0] bank;
    logic [UOD_ROW_W-1:0]  row;
    logic [UOD_COL_W-1:0]  col;
  } read_t;

  // ==========================================================================
  // Clock, reset and DUT nets
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;

  always #5 clk = ~clk;

  logic [            1:0] reg_ecs_mode = UOD_ECS_OFF;
  logic [            5:0] reg_ecs_hours = 6'(PACE_HOURS);
  logic                   reg_ecs_tmode_en = 1'b0;
  logic [            4:0] reg_ecs_tmode_k = '0;
  logic                   reg_ecs_preset = 1'b0;
  pos_t                   reg_ecs_preset_pos = '0;
  logic                   reg_ecc_bypass = 1'b0;
  logic [            6:0] reg_ecs_rthr = 7'd1;
  logic                   reg_trn_clear = 1'b0;

  logic                   ref_ecs_go = 1'b0;
  logic                   ref_ecs_go_manual = 1'b0;
  logic [           11:0] ref_ecs_go_budget = '0;
  logic                   ecs_busy;
  logic                   ecs_done;
  logic                   ecs_want;
  logic [ UOD_BANK_W-1:0] ecs_bank;

  logic                   ecs_lb_req;
  logic [            2:0] ecs_lb_op;
  logic [ UOD_BANK_W-1:0] ecs_lb_bank;
  logic [ UOD_PROW_W-1:0] ecs_lb_prow;
  logic                   ref_lb_ecs_gnt;

  logic                   ecs_map_req;
  logic [ UOD_BANK_W-1:0] ecs_map_bank;
  logic [  UOD_ROW_W-1:0] ecs_map_row;
  logic                   row_ecs_map_valid;
  logic                   row_ecs_map_served;
  logic [ UOD_PROW_W-1:0] row_ecs_map_prow;
  logic                   row_rtab_block_ecs = 1'b0;

  logic                   ecs_col_req;
  logic [ UOD_BANK_W-1:0] ecs_col_bank;
  logic [  UOD_ROW_W-1:0] ecs_col_row;
  logic [  UOD_COL_W-1:0] ecs_col_col;
  logic                   rmw_ecs_col_gnt;

  logic                   dec_res_valid;
  logic [            1:0] dec_res_src;
  logic                   dec_res_corr;
  logic                   dec_res_ue;

  logic                   ecs_ev_cw_valid;
  logic                   ecs_ev_cw_corr;
  logic                   ecs_ev_cw_ue;
  logic                   ecs_ev_row_valid;
  logic [ UOD_BANK_W-1:0] ecs_ev_row_bank;
  logic [  UOD_ROW_W-1:0] ecs_ev_row_row;
  logic [UOD_TALLY_W-1:0] ecs_ev_row_tally;
  logic                   ecs_ev_pass_end;
  pos_t                   ecs_pos;
  logic                   ecs_behind;
  logic                   ecs_active;

  logic [           23:0] trn_ec;
  logic [           23:0] trn_ue;
  logic [ UOD_BANK_W-1:0] trn_row_bank;
  logic [  UOD_ROW_W-1:0] trn_row_row;
  logic [UOD_TALLY_W-1:0] trn_rowcnt;
  logic [           15:0] trn_passcnt;

  uod_ecs u_ecs (
      .clk               (clk),
      .rst_n             (rst_n),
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
      .row_ecs_map_served(row_ecs_map_served),
      .row_ecs_map_prow  (row_ecs_map_prow),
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
      .rst_n           (rst_n),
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

  task automatic fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // ==========================================================================
  // Stand-ins for the neighbouring units
  // ==========================================================================

  // Host column traffic blocks ECS reads in the cycles it takes
  int   host_load = 0;
  logic host_col_p2 = 1'b0;

  assign rmw_ecs_col_gnt = ecs_col_req & ~host_col_p2;

  // Lane B grant after a random wait
  int lane_b_delay_max = 0;
  int lane_b_delay = 0;

  assign ref_lb_ecs_gnt = ecs_lb_req && (lane_b_delay == 0);

  // Mapping answer after a random wait, from a small repair table per bank.
  // An answer is not served at a random rate or while forced.
  int                    map_delay_min = 0;
  int                    map_delay_max = 2;
  int                    unserved_pct = 0;
  bit                    unserved_force = 1'b0;
  bit                    served_roll = 1'b1;
  int                    map_delay = 1;
  logic                  repair_valid          [UOD_NUM_BANKS][2];
  logic [ UOD_ROW_W-1:0] repair_row            [UOD_NUM_BANKS][2];
  logic [UOD_PROW_W-1:0] map_answer;

  always_comb begin
    map_answer = {1'b0, ecs_map_row};
    for (int entry = 0; entry < 2; entry++) begin
      if (repair_valid[ecs_map_bank][entry] && repair_row[ecs_map_bank][entry] == ecs_map_row) begin
        map_answer = {1'b1, 13'd0, 4'(8 + entry)};
      end
    end
  end

  assign row_ecs_map_valid  = ecs_map_req && (map_delay == 0);
  assign row_ecs_map_served = served_roll && !unserved_force;
  assign row_ecs_map_prow   = map_answer;

  // Error map by physical codeword: 0 clean, 1 corrected, 2 uncorrectable
  int err_corr_pct = 4;
  int err_ue_pct = 1;
  bit [1:0] error_map[cell_t];

  function automatic bit [1:0] outcome(input logic [UOD_BANK_W-1:0] bank,
                                       input logic [UOD_PROW_W-1:0] prow,
                                       input logic [UOD_COL_W-1:0] col);
    cell_t key = {bank, prow, col};
    int    roll;
    if (!error_map.exists(key)) begin
      roll = $urandom_range(99);
      error_map[key] = (roll < err_ue_pct) ? 2'd2 : (roll < err_ue_pct + err_corr_pct) ? 2'd1 : 2'd0;
    end
    return error_map[key];
  endfunction

  // Array rows on lane B, with the array's own timing checked
  bit                      row_open  [UOD_NUM_BANKS];
  logic   [UOD_PROW_W-1:0] row_prow  [UOD_NUM_BANKS];
  longint                  act_cycle [UOD_NUM_BANKS];
  longint                  pre_cycle [UOD_NUM_BANKS];
  longint                  read_cycle[UOD_NUM_BANKS];
  read_t                   read_pipe [      DEC_LAT];

  assign dec_res_valid = read_pipe[DEC_LAT-1].valid;
  assign dec_res_src   = read_pipe[DEC_LAT-1].src;
  assign dec_res_corr  = read_pipe[DEC_LAT-1].corr;
  assign dec_res_ue    = read_pipe[DEC_LAT-1].ue;

  task automatic clear_array();
    for (int bank = 0; bank < UOD_NUM_BANKS; bank++) begin
      row_open[bank]   = 1'b0;
      row_prow[bank]   = '0;
      act_cycle[bank]  = -1000;
      pre_cycle[bank]  = -1000;
      read_cycle[bank] = -1000;
    end
    for (int stage = 0; stage < DEC_LAT; stage++) read_pipe[stage] = '0;
  endtask

  always @(posedge clk) begin
    read_t entry;
    bit [1:0] result;

    host_col_p2 <= rst_n && ($urandom_range(99) < host_load);
    served_roll <= ($urandom_range(99) >= unserved_pct);

    if (ref_lb_ecs_gnt) lane_b_delay <= $urandom_range(lane_b_delay_max);
    else if (ecs_lb_req && lane_b_delay > 0) lane_b_delay <= lane_b_delay - 1;

    if (row_ecs_map_valid) map_delay <= $urandom_range(map_delay_max, map_delay_min);
    else if (ecs_map_req && map_delay > 0) map_delay <= map_delay - 1;

    if (!rst_n) begin
      clear_array();
    end else begin
      // Lane B operations
      if (ref_lb_ecs_gnt && ecs_lb_op == UOD_AOP_ACT) begin
        if (row_open[ecs_lb_bank]) fail($sformatf("ACT to open bank %0d", ecs_lb_bank));
        if (cycle - pre_cycle[ecs_lb_bank] < UOD_ARR_TRP) fail("ACT within tRP of the PRE");
        row_open[ecs_lb_bank]  = 1'b1;
        row_prow[ecs_lb_bank]  = ecs_lb_prow;
        act_cycle[ecs_lb_bank] = cycle;
      end else if (ref_lb_ecs_gnt && ecs_lb_op == UOD_AOP_PRE) begin
        if (!row_open[ecs_lb_bank]) fail($sformatf("PRE to closed bank %0d", ecs_lb_bank));
        if (cycle - act_cycle[ecs_lb_bank] < UOD_ARR_TRAS) fail("PRE within tRAS of the ACT");
        if (cycle - read_cycle[ecs_lb_bank] < RD_TO_PRE) fail("PRE before the last write-back");
        row_open[ecs_lb_bank]  = 1'b0;
        pre_cycle[ecs_lb_bank] = cycle;
      end else if (ref_lb_ecs_gnt) begin
        fail($sformatf("unexpected lane B operation %0d", ecs_lb_op));
      end

      // Read lane and decoder, three cycles from the read to the result
      entry = '0;
      if (rmw_ecs_col_gnt) begin
        if (!row_open[ecs_col_bank]) fail($sformatf("ECS read of closed bank %0d", ecs_col_bank));
        if (cycle - act_cycle[ecs_col_bank] < UOD_ARR_TRCD + 1) fail("ECS read within tRCD");
        read_cycle[ecs_col_bank] = cycle;
        result                   = outcome(ecs_col_bank, row_prow[ecs_col_bank], ecs_col_col);
        entry.valid              = 1'b1;
        entry.src                = UOD_SRC_ECS;
        entry.corr               = (result == 2'd1);
        entry.ue                 = (result == 2'd2);
        entry.bank               = ecs_col_bank;
        entry.row                = ecs_col_row;
        entry.col                = ecs_col_col;
      end else if (host_col_p2 && $urandom_range(2) != 0) begin
        entry.valid = 1'b1;
        entry.src   = $urandom_range(1) ? UOD_SRC_HOST : UOD_SRC_RMW;
        entry.corr  = $urandom_range(1);
        entry.ue    = !entry.corr && $urandom_range(1);
      end
      read_pipe[0] <= entry;
      for (int stage = 1; stage < DEC_LAT; stage++) read_pipe[stage] <= read_pipe[stage-1];
    end
  end

  // ==========================================================================
  // Reference model
  // ==========================================================================

  // Position and tally
  pos_t                    m_pos;
  int                      m_tally;
  bit                      m_preset_pend;
  pos_t                    m_preset_val;

  // Current job
  bit                      m_job;
  bit                      m_job_ok;
  bit                      m_manual;
  bit                      m_paced;
  bit                      m_exact;
  bit                      m_bypass_seen;
  longint                  m_go;
  longint                  m_settle_last = -1;
  int                      m_budget;
  int                      m_len;
  int                      m_kept;
  int                      m_reads;
  int                      m_lane_b_wait;
  longint                  m_map_answer;
  logic   [UOD_PROW_W-1:0] m_prow;
  bit                      m_act_expected;
  longint                  m_act_req;
  longint                  m_act_gnt;
  longint                  m_last_read;
  longint                  m_reads_end;
  longint                  m_pre_gnt;
  bit                      m_prev_lb_req;

  // Pacing
  bit                      m_pace_run;
  longint                  m_run_cycles;
  longint                  m_earned;
  int                      m_credit;

  // Expected events of the next cycle
  bit                      x_cw;
  bit                      x_corr;
  bit                      x_ue;
  bit                      x_row;
  bit                      x_pass;
  logic   [UOD_BANK_W-1:0] x_bank;
  logic   [ UOD_ROW_W-1:0] x_row_row;
  int                      x_tally;

  // Transparency
  longint                  m_live_ec;
  longint                  m_live_ue;
  bit                      m_found;
  logic   [UOD_BANK_W-1:0] m_worst_bank;
  logic   [ UOD_ROW_W-1:0] m_worst_row;
  int                      m_worst_cnt;
  longint                  s_ec;
  longint                  s_ue;
  logic   [UOD_BANK_W-1:0] s_bank;
  logic   [ UOD_ROW_W-1:0] s_row;
  int                      s_cnt;
  int                      s_pass;

  // Pass bookkeeping
  bit                      visited            [pos_t];
  bit                      m_pass_clean;
  int                      m_passes;
  int                      m_clean_passes;
  longint                  m_checked;
  int                      m_jobs;
  int                      m_dropped;
  int                      m_withheld;
  int                      m_spare_jobs;
  int                      m_unserved;
  int                      m_blocked;

  function automatic int last_row();
    if (reg_ecs_tmode_en && reg_ecs_tmode_k < UOD_ROW_W) return (1 << reg_ecs_tmode_k) - 1;
    return UOD_NUM_ROWS - 1;
  endfunction

  function automatic int pos_col(input pos_t pos);
    return int'(pos[UOD_COL_W-1:0]);
  endfunction

  function automatic int pos_bank(input pos_t pos);
    return int'(pos[UOD_COL_W+:UOD_BANK_W]);
  endfunction

  function automatic int pos_row(input pos_t pos);
    return int'(pos[UOD_COL_W+UOD_BANK_W+:UOD_ROW_W]);
  endfunction

  function automatic pos_t make_pos(input int row, input int bank, input int col);
    return {UOD_ROW_W'(row), UOD_BANK_W'(bank), UOD_COL_W'(col)};
  endfunction

  function automatic bit is_pass_end(input pos_t pos);
    return pos_col(pos) == UOD_NUM_COLS - 1 && pos_bank(pos) == UOD_NUM_BANKS - 1 &&
        pos_row(pos) >= last_row();
  endfunction

  // Column first, then bank, then row, back to 0 after the last row
  function automatic pos_t step_pos(input pos_t pos);
    int col = pos_col(pos);
    int bank = pos_bank(pos);
    int row = pos_row(pos);
    if (col < UOD_NUM_COLS - 1) return make_pos(row, bank, col + 1);
    if (bank < UOD_NUM_BANKS - 1) return make_pos(row, bank + 1, 0);
    if (row >= last_row()) return '0;
    return make_pos(row + 1, 0, 0);
  endfunction

  function automatic longint sat_add(input longint value, input int bits);
    return (value == (64'd1 << bits) - 1) ? value : value + 1;
  endfunction

  task automatic model_reset();
    m_pos = '0;
    m_tally = 0;
    m_preset_pend = 0;
    m_preset_val = '0;
    m_job = 0;
    m_pace_run = 0;
    m_run_cycles = 0;
    m_earned = 0;
    m_credit = 0;
    {x_cw, x_corr, x_ue, x_row, x_pass} = '0;
    x_bank = '0;
    x_row_row = '0;
    x_tally = 0;
    m_live_ec = 0;
    m_live_ue = 0;
    m_found = 0;
    m_worst_bank = '0;
    m_worst_row = '0;
    m_worst_cnt = 0;
    s_ec = 0;
    s_ue = 0;
    s_bank = '0;
    s_row = '0;
    s_cnt = 0;
    s_pass = 0;
    visited.delete();
    m_pass_clean  = 1;
    m_prev_lb_req = 0;
  endtask

  task automatic apply_preset(input pos_t pos);
    m_settle_last = cycle + 3;
    m_pos = pos;
    m_tally = 0;
    visited.delete();
    m_pass_clean = (pos == '0);
  endtask

  initial model_reset();

  always @(posedge clk) begin
    bit           want;
    bit           pace_run;
    bit           earn;
    bit           consume;
    bit           keep;
    read_t        res;
    longint       earned;
    longint       ec_upd;
    longint       ue_upd;
    bit           take;
    longint       pre_due;
    bit     [1:0] expect_result;

    if (!rst_n) begin
      model_reset();
    end else begin
      // Outputs against the model
      if (ecs_pos !== m_pos) fail($sformatf("ecs_pos %h, model %h", ecs_pos, m_pos));
      if (ecs_bank !== UOD_BANK_W'(pos_bank(m_pos))) fail("ecs_bank is not the position's bank");
      if (ecs_active !== (reg_ecs_mode != UOD_ECS_OFF)) fail("ecs_active wrong");
      want = cycle > m_settle_last && !(reg_ecs_preset && (!m_job || ecs_done)) &&
          !(m_preset_pend && ecs_done) && !reg_ecc_bypass && !row_rtab_block_ecs &&
          reg_ecs_mode == UOD_ECS_AUTO &&
          (reg_ecs_tmode_en || m_credit > 0);
      if (ecs_want !== want) fail($sformatf("ecs_want %b, model %b", ecs_want, want));
      if (ecs_busy !== m_job) fail($sformatf("ecs_busy %b, model %b", ecs_busy, m_job));
      if (u_ecs.ecs_credit !== 10'(m_credit))
        fail($sformatf("credit %0d, model %0d", u_ecs.ecs_credit, m_credit));
      if (ecs_behind !== 1'b0) fail("behind set below the credit maximum");

      if (ecs_ev_cw_valid !== x_cw || (x_cw && (ecs_ev_cw_corr !== x_corr || ecs_ev_cw_ue !== x_ue)))
        fail($sformatf(
             "codeword event %b%b%b, model %b%b%b",
             ecs_ev_cw_valid,
             ecs_ev_cw_corr,
             ecs_ev_cw_ue,
             x_cw,
             x_corr,
             x_ue
             ));
      if (ecs_ev_row_valid !== x_row || ecs_ev_pass_end !== x_pass)
        fail($sformatf(
             "row event %b pass end %b, model %b %b",
             ecs_ev_row_valid,
             ecs_ev_pass_end,
             x_row,
             x_pass
             ));
      if (x_row && (ecs_ev_row_bank !== x_bank || ecs_ev_row_row !== x_row_row ||
                    ecs_ev_row_tally !== UOD_TALLY_W'(x_tally)))
        fail($sformatf(
             "row event %0d/%0d tally %0d, model %0d/%0d tally %0d",
             ecs_ev_row_bank,
             ecs_ev_row_row,
             ecs_ev_row_tally,
             x_bank,
             x_row_row,
             x_tally
             ));

      if (trn_ec !== 24'(s_ec) || trn_ue !== 24'(s_ue) || trn_row_bank !== s_bank ||
          trn_row_row !== s_row || trn_rowcnt !== UOD_TALLY_W'(s_cnt) || trn_passcnt !== 16'(s_pass))
        fail($sformatf(
             "snapshot ec %0d ue %0d row %0d/%0d cnt %0d pass %0d, model %0d %0d %0d/%0d %0d %0d",
             trn_ec,
             trn_ue,
             trn_row_bank,
             trn_row_row,
             trn_rowcnt,
             trn_passcnt,
             s_ec,
             s_ue,
             s_bank,
             s_row,
             s_cnt,
             s_pass
             ));

      // Pacing at the exact rational rate, one cycle behind the mode
      pace_run = m_pace_run;
      m_pace_run = (reg_ecs_mode == UOD_ECS_AUTO) && !reg_ecs_tmode_en;
      earn = 0;
      if (pace_run) begin
        m_run_cycles++;
        earned = (m_run_cycles * CW_PER_PASS) / (longint'(PACE_HOURS) * HOUR_CYCLES);
        earn = (earned != m_earned);
        m_earned = earned;
      end
      if (u_ecs.ecs_earn !== earn)
        fail($sformatf("credit earned %b, model %b", u_ecs.ecs_earn, earn));

      // Trancparency update from this cycle's events
      ec_upd = (x_cw && x_corr) ? sat_add(m_live_ec, 24) : m_live_ec;
      ue_upd = (x_cw && x_ue) ? sat_add(m_live_ue, 24) : m_live_ue;
      take   = x_row && x_tally >= reg_ecs_rthr && (!m_found || x_tally > m_worst_cnt);
      // A clear also restarts the row tally, before this cycle's result
      if (reg_trn_clear) begin
        m_tally = 0;
        m_live_ec = 0;
        m_live_ue = 0;
        m_found = 0;
        m_worst_bank = '0;
        m_worst_row = '0;
        m_worst_cnt = 0;
        s_ec = 0;
        s_ue = 0;
        s_bank = '0;
        s_row = '0;
        s_cnt = 0;
        s_pass = 0;
      end else begin
        m_live_ec = ec_upd;
        m_live_ue = ue_upd;
        if (take) begin
          m_found = 1;
          m_worst_bank = x_bank;
          m_worst_row = x_row_row;
          m_worst_cnt = x_tally;
        end
        if (x_pass) begin
          s_ec = m_live_ec;
          s_ue = m_live_ue;
          s_bank = m_worst_bank;
          s_row = m_worst_row;
          s_cnt = m_worst_cnt;
          s_pass = int'(sat_add(s_pass, 16));
          m_live_ec = 0;
          m_live_ue = 0;
          m_found = 0;
          m_worst_bank = '0;
          m_worst_row = '0;
          m_worst_cnt = 0;
        end
      end

      // Results of this cycle
      {x_cw, x_corr, x_ue, x_row, x_pass} = '0;
      consume = 0;
      res = read_pipe[DEC_LAT-1];
      if (res.valid && res.src == UOD_SRC_ECS) begin
        if (!m_job) fail("ECS result outside a job");
        keep = !m_bypass_seen && !reg_ecc_bypass;
        if (keep) begin
          if ({res.row, res.bank, res.col} !== m_pos)
            fail($sformatf(
                 "codeword %0d/%0d/%0d out of order, model %0d/%0d/%0d",
                 res.bank,
                 res.row,
                 res.col,
                 pos_bank(
                     m_pos
                 ),
                 pos_row(
                     m_pos
                 ),
                 pos_col(
                     m_pos
                 )
                 ));
          if (visited.exists(m_pos)) fail($sformatf("codeword %h visited twice in a pass", m_pos));
          visited[m_pos] = 1;
          expect_result = outcome(UOD_BANK_W'(pos_bank(m_pos)), m_prow, UOD_COL_W'(pos_col(m_pos)));
          x_cw = 1;
          x_corr = (expect_result == 2'd1);
          x_ue = (expect_result == 2'd2);
          if (x_corr || x_ue) m_tally++;
          if (pos_col(m_pos) == UOD_NUM_COLS - 1) begin
            x_row = 1;
            x_bank = UOD_BANK_W'(pos_bank(m_pos));
            x_row_row = UOD_ROW_W'(pos_row(m_pos));
            x_tally = m_tally;
            m_tally = 0;
          end
          if (is_pass_end(m_pos)) begin
            x_pass = 1;
            m_passes++;
            if (m_pass_clean) begin
              if (visited.num() != (last_row() + 1) * UOD_NUM_BANKS * UOD_NUM_COLS)
                fail($sformatf("pass visited %0d codewords", visited.num()));
              m_clean_passes++;
            end
            visited.delete();
            m_pass_clean = 1;
          end
          m_pos = step_pos(m_pos);
          m_kept++;
          m_checked++;
          consume = m_paced;
        end else begin
          m_dropped++;
        end
      end

      if (earn && !consume && m_credit < CREDIT_MAX) m_credit++;
      else if (!earn && consume) m_credit--;

      // Job sequence
      if (m_job) begin
        if (reg_ecc_bypass) m_bypass_seen = 1;
        if (ecs_lb_req && !ref_lb_ecs_gnt) m_lane_b_wait++;
        if (rmw_ecs_col_gnt) begin
          m_reads++;
          m_last_read = cycle;
          if (m_reads == m_len) m_reads_end = cycle;
        end

        if (ecs_map_req && !$past(ecs_map_req) && cycle != m_go + 1)
          fail("mapping not requested after go");
        if (row_ecs_map_valid) begin
          m_map_answer = cycle;
          m_prow = row_ecs_map_prow;
          if (ecs_map_bank !== UOD_BANK_W'(pos_bank(
                  m_pos
              )) || ecs_map_row !== UOD_ROW_W'(pos_row(
                  m_pos
              )))
            fail("mapping request is not the current row");
          m_act_expected = !m_bypass_seen && row_ecs_map_served &&
              (cycle + 1 - m_go <= m_budget - (UOD_ARR_TRAS + UOD_ARR_TRP));
          if (!row_ecs_map_served) m_unserved++;
        end

        if (ecs_lb_req && !m_prev_lb_req && ecs_lb_op == UOD_AOP_ACT) begin
          m_act_req = cycle;
          if (!m_act_expected || cycle != m_map_answer + 1) fail("ACT request not due");
          if (ecs_lb_prow !== m_prow) fail("ACT is not to the mapped row");
          if (m_prow[UOD_PROW_SPARE]) m_spare_jobs++;
        end
        if (ref_lb_ecs_gnt && ecs_lb_op == UOD_AOP_ACT) begin
          m_act_gnt   = cycle;
          m_reads_end = -1;
        end
        if (ecs_lb_req && !m_prev_lb_req && ecs_lb_op == UOD_AOP_PRE && !m_bypass_seen) begin
          pre_due = m_act_gnt + UOD_ARR_TRAS;
          if (m_reads > 0 && m_last_read + RD_TO_PRE > pre_due) pre_due = m_last_read + RD_TO_PRE;
          if (m_reads_end < 0) m_reads_end = m_go + m_budget - (RD_TO_PRE + UOD_ARR_TRP);
          if (m_reads_end < m_act_gnt + 1) m_reads_end = m_act_gnt + 1;
          if (m_reads_end + 2 > pre_due) pre_due = m_reads_end + 2;
          if (cycle != pre_due)
            fail($sformatf("PRE requested at %0d, due %0d", cycle - m_go, pre_due - m_go));
        end
        if (ref_lb_ecs_gnt && ecs_lb_op == UOD_AOP_PRE) m_pre_gnt = cycle;

        if (ecs_done) begin
          if (!m_job_ok) begin
            if (cycle != m_go + 1) fail("refused job not done at once");
          end else if (m_act_gnt < m_go) begin
            if (cycle != m_map_answer + 1) fail("job without ACT not done after the mapping");
          end else begin
            if (cycle != m_pre_gnt + UOD_ARR_TRP) fail("done is not tRP after the PRE grant");
            if (cycle - m_go > m_budget + m_lane_b_wait)
              fail($sformatf("job took %0d cycles, budget %0d", cycle - m_go, m_budget));
          end
          if (m_kept > m_len) fail("job checked more codewords than its chunk");
          if (m_exact && m_job_ok && !m_bypass_seen) begin
            int due;
            due = 0;
            if (m_act_gnt >= m_go) begin
              due = m_budget - (RD_TO_PRE + UOD_ARR_TRP) - int'(m_act_gnt - m_go) - UOD_ARR_TRCD;
              if (due < 0) due = 0;
              if (due > m_len) due = m_len;
            end
            if (m_kept != due) fail($sformatf("job checked %0d codewords, model %0d", m_kept, due));
          end
          if (m_job_ok && m_kept < m_len) m_withheld++;
          m_job = 0;
          if (m_preset_pend) begin
            apply_preset(m_preset_val);
            m_preset_pend = 0;
          end
        end
      end else if (ecs_done) begin
        fail("done without a job");
      end
      m_prev_lb_req = ecs_lb_req;

      // Preset and go, which meet the idle sequencer
      if (reg_ecs_preset) begin
        if (m_job) begin
          m_preset_pend = 1;
          m_preset_val  = reg_ecs_preset_pos;
        end else begin
          apply_preset(reg_ecs_preset_pos);
        end
      end

      if (ref_ecs_go) begin
        if (m_job) fail("bench issued go during a job");
        m_job = 1;
        m_jobs++;
        m_go = cycle;
        m_budget = int'(ref_ecs_go_budget);
        m_manual = ref_ecs_go_manual;
        m_exact = (host_load == 0) && (lane_b_delay_max == 0);
        m_bypass_seen = 0;
        m_kept = 0;
        m_reads = 0;
        m_lane_b_wait = 0;
        m_act_gnt = -1;
        m_act_expected = 0;
        m_pre_gnt = -1;
        if (row_rtab_block_ecs) m_blocked++;
        m_job_ok = cycle > m_settle_last && !reg_ecc_bypass && !row_rtab_block_ecs &&
            (m_manual ? reg_ecs_mode == UOD_ECS_MANUAL :
            reg_ecs_mode == UOD_ECS_AUTO && (reg_ecs_tmode_en || m_credit > 0));
        m_paced = !m_manual && !reg_ecs_tmode_en;
        if (m_manual) m_len = 1;
        else begin
          m_len = UOD_NUM_COLS - pos_col(m_pos);
          if (!reg_ecs_tmode_en && m_credit < m_len) m_len = m_credit;
        end
      end
    end
  end

  // ==========================================================================
  // Bench tasks
  // ==========================================================================

  task automatic tick(input int count = 1);
    repeat (count) @(negedge clk);
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    tick(3);
    rst_n = 1'b1;
    tick(1);
  endtask

  task automatic run_job(input bit manual, input int budget);
    int waited = 0;
    ref_ecs_go = 1'b1;
    ref_ecs_go_manual = manual;
    ref_ecs_go_budget = 12'(budget);
    tick();
    ref_ecs_go = 1'b0;
    while (!ecs_done) begin
      tick();
      waited++;
      if (waited > JOB_LIMIT) $fatal(1, "job watchdog at cycle %0d", cycle);
    end
    tick();
  endtask

  task automatic preset(input pos_t pos);
    reg_ecs_preset = 1'b1;
    reg_ecs_preset_pos = pos;
    tick();
    reg_ecs_preset = 1'b0;
    // Let the declined-go window after a preset pass
    tick(4);
  endtask

  task automatic clear_counts();
    reg_trn_clear = 1'b1;
    tick();
    reg_trn_clear = 1'b0;
  endtask

  task automatic set_environment(input int load, input int lane_b_max, input int map_max);
    host_load = load;
    lane_b_delay_max = lane_b_max;
    map_delay_max = map_max;
  endtask

  // Auto chunks with slot-like budgets until the model counts the passes
  task automatic run_passes(input int passes, input int budget_min, input int budget_max);
    int target = m_passes + passes;
    while (m_passes < target) begin
      run_job(1'b0, $urandom_range(budget_max, budget_min));
      tick($urandom_range(3));
    end
  endtask

  task automatic expect_snapshot(input longint ec, input longint ue, input int bank, input int row,
                                 input int count, input int passes);
    if (trn_ec !== 24'(ec) || trn_ue !== 24'(ue) || trn_row_bank !== UOD_BANK_W'(bank) ||
        trn_row_row !== UOD_ROW_W'(row) || trn_rowcnt !== UOD_TALLY_W'(count) ||
        trn_passcnt !== 16'(passes))
      fail($sformatf(
           "snapshot %0d %0d %0d/%0d %0d %0d, expected %0d %0d %0d/%0d %0d %0d",
           trn_ec,
           trn_ue,
           trn_row_bank,
           trn_row_row,
           trn_rowcnt,
           trn_passcnt,
           ec,
           ue,
           bank,
           row,
           count,
           passes
           ));
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic test_refused();
    $display("test: refused jobs");
    reg_ecs_mode = UOD_ECS_OFF;
    run_job(1'b0, 200);
    run_job(1'b1, 200);
    reg_ecs_mode = UOD_ECS_MANUAL;
    run_job(1'b0, 200);
    reg_ecc_bypass = 1'b1;
    tick();
    run_job(1'b1, 200);
    reg_ecc_bypass = 1'b0;
    reg_ecs_mode   = UOD_ECS_AUTO;
    tick();
    run_job(1'b1, 200);
    run_job(1'b0, 200);
    if (m_checked != 0) fail("a refused job checked a codeword");
  endtask

  task automatic test_manual();
    longint start_count = m_checked;
    $display("test: manual one-codeword jobs");
    reg_ecs_mode = UOD_ECS_MANUAL;
    set_environment(0, 0, 2);
    for (int job = 0; job < 70; job++) run_job(1'b1, $urandom_range(120, 24));
    // Budgets too short to open a row
    for (int job = 0; job < 5; job++) run_job(1'b1, $urandom_range(19, 0));
    if (m_checked - start_count < 70) fail("manual jobs checked too few codewords");
    reg_ecs_mode = UOD_ECS_OFF;
    tick(2);
    preset('0);
  endtask

  task automatic test_tmode_passes();
    $display("test: row-limited passes, exact slot timing");
    reg_ecs_tmode_en = 1'b1;
    reg_ecs_tmode_k = 5'd0;
    reg_ecs_mode = UOD_ECS_AUTO;
    set_environment(0, 0, 3);
    tick(2);
    run_passes(1, 20, 120);
    expect_snapshot(s_ec, s_ue, s_bank, s_row, s_cnt, 1);
  endtask

  task automatic test_random();
    int target;
    $display("test: random slots, traffic, modes, bypass and repair");
    reg_ecs_tmode_k = 5'd1;
    set_environment(30, 3, 4);
    target = m_passes + 3;
    while (m_passes < target) begin
      int pick = $urandom_range(99);
      if (pick < 4) begin
        reg_ecs_mode = 2'($urandom_range(2));
      end else if (pick < 7) begin
        reg_ecc_bypass = !reg_ecc_bypass;
      end else if (pick < 9) begin
        int bank = pos_bank(m_pos);
        int entry = $urandom_range(1);
        repair_valid[bank][entry] = 1'b1;
        repair_row[bank][entry]   = UOD_ROW_W'(pos_row(m_pos));
      end else if (pick < 10) begin
        set_environment($urandom_range(80), $urandom_range(3), $urandom_range(4));
      end
      if (reg_ecc_bypass && $urandom_range(3) == 0) reg_ecc_bypass = 1'b0;
      if (reg_ecs_mode == UOD_ECS_OFF && $urandom_range(1) == 0) reg_ecs_mode = UOD_ECS_AUTO;
      fork
        run_job(reg_ecs_mode == UOD_ECS_MANUAL ? 1'b1 : ($urandom_range(9) == 0), $urandom_range(
                200, 10));
        begin
          // Mode and bypass changes in the middle of a job
          tick($urandom_range(40));
          if ($urandom_range(9) == 0) reg_ecs_mode = 2'($urandom_range(2));
          if ($urandom_range(14) == 0) reg_ecc_bypass = 1'b1;
        end
      join
      tick($urandom_range(2));
    end
    reg_ecc_bypass = 1'b0;
    reg_ecs_mode   = UOD_ECS_AUTO;
    set_environment(0, 0, 2);
    for (int bank = 0; bank < UOD_NUM_BANKS; bank++) repair_valid[bank] = '{1'b0, 1'b0};
    if (m_dropped == 0) fail("random test dropped no result under bypass");
    if (m_spare_jobs == 0) fail("random test opened no spare row");
  endtask

  task automatic test_worst_row();
    $display("test: worst row, tie rule and threshold");
    reg_ecs_mode = UOD_ECS_AUTO;
    reg_ecs_tmode_en = 1'b1;
    reg_ecs_tmode_k = 5'd0;
    err_corr_pct = 0;
    err_ue_pct = 0;
    error_map.delete();
    // Bank 3 and bank 9 both reach 5, bank 20 reaches 4
    for (int col = 0; col < 5; col++) error_map[{5'd3, 18'd0, 6'(col*7)}] = 2'd1;
    for (int col = 0; col < 3; col++) error_map[{5'd9, 18'd0, 6'(col+10)}] = 2'd1;
    for (int col = 0; col < 2; col++) error_map[{5'd9, 18'd0, 6'(col+40)}] = 2'd2;
    for (int col = 0; col < 4; col++) error_map[{5'd20, 18'd0, 6'(col)}] = 2'd1;
    preset('0);
    clear_counts();
    reg_ecs_rthr = 7'd5;
    run_passes(1, 100, 120);
    expect_snapshot(12, 2, 3, 0, 5, 1);
    reg_ecs_rthr = 7'd6;
    run_passes(1, 100, 120);
    expect_snapshot(12, 2, 0, 0, 0, 2);
    reg_ecs_rthr = 7'd0;
    error_map[{5'd0, 18'd0, 6'd0}] = 2'd2;
    run_passes(1, 100, 120);
    expect_snapshot(12, 3, 3, 0, 5, 3);
    reg_ecs_rthr = 7'd1;
    err_corr_pct = 4;
    err_ue_pct   = 1;
  endtask

  task automatic test_clear();
    $display("test: three passes, clear, and clear meeting a pass end");
    clear_counts();
    expect_snapshot(0, 0, 0, 0, 0, 0);
    run_passes(3, 60, 140);
    if (trn_passcnt != 3) fail("pass counter is not 3 after three passes");
    clear_counts();
    expect_snapshot(0, 0, 0, 0, 0, 0);
    // Clear in the cycle of a pass end
    preset(make_pos(0, UOD_NUM_BANKS - 1, UOD_NUM_COLS - 2));
    fork
      run_job(1'b0, 100);
      begin
        while (!(rmw_ecs_col_gnt && ecs_col_col == 6'(UOD_NUM_COLS - 1))) tick();
        tick(DEC_LAT + 1);
        if (!ecs_ev_pass_end) fail("pass end not where the clear was aimed");
        clear_counts();
      end
    join
    expect_snapshot(0, 0, 0, 0, 0, 0);
    run_passes(1, 100, 140);
    if (trn_passcnt != 1) fail("pass counter is not 1 after clear and one pass");
  endtask

  // Clears in the middle of row 0 of banks 5 to 7, which hold errors at fixed
  // columns. The clear meets the result of column 40, the result after it,
  // or the row's last result, and the row event must count only the errors
  // from the clear's cycle on.
  task automatic test_clear_mid_row();
    int clear_col [3] = '{40, 41, 63};
    int expected  [3] = '{3, 2, 1};
    int error_cols[7] = '{3, 7, 20, 39, 40, 50, 63};
    $display("test: clear in the middle of a row");
    reg_ecs_mode = UOD_ECS_AUTO;
    reg_ecs_tmode_en = 1'b1;
    reg_ecs_tmode_k = 5'd0;
    reg_ecs_rthr = 7'd1;
    set_environment(0, 0, 2);
    for (int index = 0; index < 3; index++) begin
      int bank = 5 + index;
      int seen = -1;
      for (int col = 0; col < UOD_NUM_COLS; col++) error_map[{5'(bank), 18'd0, 6'(col)}] = 2'd0;
      foreach (error_cols[entry]) begin
        error_map[{5'(bank), 18'd0, 6'(error_cols[entry])}] = (entry == 2) ? 2'd2 : 2'd1;
      end
      preset(make_pos(0, bank, 0));
      fork
        run_job(1'b0, 200);
        begin
          while (!(read_pipe[DEC_LAT-1].valid && read_pipe[DEC_LAT-1].src == UOD_SRC_ECS &&
                   read_pipe[DEC_LAT-1].col == 6'(clear_col[index]))) begin
            tick();
          end
          if (m_tally == 0) fail("no errors tallied before the mid-row clear");
          clear_counts();
        end
        begin
          int waited = 0;
          while (!(ecs_ev_row_valid && ecs_ev_row_bank == 5'(bank))) begin
            tick();
            waited++;
            if (waited > JOB_LIMIT) $fatal(1, "row event watchdog at cycle %0d", cycle);
          end
          seen = int'(ecs_ev_row_tally);
          if (seen != x_tally) fail($sformatf("row tally %0d, model %0d", seen, x_tally));
        end
      join
      if (seen != expected[index])
        fail($sformatf(
             "row tally %0d after a clear at column %0d, expected %0d",
             seen,
             clear_col[index],
             expected[index]
             ));
    end
    preset('0);
    clear_counts();
  endtask

  task automatic test_full_wrap();
    $display("test: full-size wrap in manual mode");
    reg_ecs_tmode_en = 1'b0;
    reg_ecs_mode = UOD_ECS_MANUAL;
    tick(2);
    preset(make_pos(UOD_NUM_ROWS - 1, UOD_NUM_BANKS - 1, UOD_NUM_COLS - 3));
    for (int job = 0; job < 3; job++) run_job(1'b1, 60);
    if (ecs_pos != '0) fail("position did not wrap to 0 after the last codeword");
    // Test mode row limit 2^17 is the full bank
    reg_ecs_tmode_en = 1'b1;
    reg_ecs_tmode_k = 5'd20;
    reg_ecs_mode = UOD_ECS_AUTO;
    tick(2);
    preset(make_pos(UOD_NUM_ROWS - 1, UOD_NUM_BANKS - 1, 0));
    run_job(1'b0, 120);
    if (ecs_pos != '0) fail("row limit above 17 bits did not wrap at the last row");
    // A preset above the test-mode limit ends the pass after that row
    reg_ecs_tmode_k = 5'd2;
    tick(2);
    preset(make_pos(9, UOD_NUM_BANKS - 1, 0));
    run_job(1'b0, 120);
    if (ecs_pos != '0) fail("row above the test-mode limit did not end the pass");
  endtask

  task automatic test_preset_in_job();
    pos_t target = make_pos(1, 7, 3);
    $display("test: preset during a job waits for its end");
    reg_ecs_mode = UOD_ECS_AUTO;
    reg_ecs_tmode_en = 1'b1;
    reg_ecs_tmode_k = 5'd1;
    preset(make_pos(0, 2, 10));
    fork
      run_job(1'b0, 120);
      begin
        tick(15);
        preset(target);
      end
    join
    if (ecs_pos != target) fail("deferred preset not applied at the job end");
    // Preset in the cycle of a go starts the job there
    reg_ecs_preset = 1'b1;
    reg_ecs_preset_pos = make_pos(0, 4, 60);
    ref_ecs_go = 1'b1;
    ref_ecs_go_manual = 1'b0;
    ref_ecs_go_budget = 12'd120;
    tick();
    reg_ecs_preset = 1'b0;
    ref_ecs_go = 1'b0;
    while (!ecs_done) tick();
    tick();
    if (ecs_pos != make_pos(0, 4, 60)) fail("go in the preset cycle was not declined");
    tick(4);
    run_job(1'b0, 120);
    if (ecs_pos != make_pos(0, 5, 0)) fail("job after the preset did not start at the preset");
    preset('0);
  endtask

  // Auto chunks of a REFab and of a REFsb slot, and the codeword of an ECSM
  localparam int SLOT_KINDS = 3;
  localparam int SLOT_KIND_AB = 0;
  localparam int SLOT_KIND_SB = 1;
  localparam int SLOT_KIND_ECSM = 2;

  task automatic run_slot_job(input int kind);
    reg_ecs_mode = (kind == SLOT_KIND_ECSM) ? UOD_ECS_MANUAL : UOD_ECS_AUTO;
    tick();
    case (kind)
      SLOT_KIND_AB: run_job(1'b0, 200);
      SLOT_KIND_SB: run_job(1'b0, 60);
      default:      run_job(1'b1, 120);
    endcase
  endtask

  task automatic test_table_block();
    pos_t start_pos;
    int   blocked = m_blocked;
    $display("test: table block around chunks");
    reg_ecs_tmode_en = 1'b1;
    reg_ecs_tmode_k = 5'd1;
    reg_ecs_mode = UOD_ECS_AUTO;
    set_environment(0, 0, 2);
    preset(make_pos(1, 6, 0));

    // Raised start_pos and in the cycle of the go, for every slot kind
    for (int kind = 0; kind < SLOT_KINDS; kind++) begin
      start_pos = ecs_pos;
      row_rtab_block_ecs = 1'b1;
      tick(2);
      if (ecs_want) fail("ecs_want high while the table blocks ECS");
      run_slot_job(kind);
      if (ecs_pos != start_pos) fail("a blocked chunk moved the position");
      run_slot_job(kind);
      row_rtab_block_ecs = 1'b0;
      if (ecs_pos != start_pos) fail("a chunk blocked at its go moved the position");
      run_slot_job(kind);
      if (ecs_pos == start_pos) fail("the first chunk after the block checked nothing");
    end

    // Raised in the middle of a chunk, which runs to its end
    for (int wait_cycles = 1; wait_cycles < 40; wait_cycles += 3) begin
      start_pos = ecs_pos;
      fork
        run_slot_job(SLOT_KIND_AB);
        begin
          tick(wait_cycles + 1);
          row_rtab_block_ecs = 1'b1;
        end
      join
      row_rtab_block_ecs = 1'b0;
      if (ecs_pos == start_pos) fail("a chunk blocked after its start checked nothing");
    end
    if (m_blocked - blocked < 2 * SLOT_KINDS) fail("too few blocked goes");
  endtask

  task automatic test_unserved();
    pos_t start_pos;
    int   unserved = m_unserved;
    $display("test: lookups not served at each answer delay and slot kind");
    reg_ecs_tmode_en = 1'b1;
    reg_ecs_tmode_k  = 5'd1;
    set_environment(0, 0, 0);
    preset(make_pos(0, 9, 0));
    for (int kind = 0; kind < SLOT_KINDS; kind++) begin
      for (int delay = 0; delay <= 4; delay++) begin
        map_delay_min = delay;
        map_delay_max = delay;
        // The delay of an answer is drawn at the answer start_pos it
        run_slot_job(kind);
        start_pos = ecs_pos;
        unserved_force = 1'b1;
        run_slot_job(kind);
        unserved_force = 1'b0;
        if (ecs_pos != start_pos)
          fail($sformatf("not-served answer after %0d cycles moved the position", delay));
        run_slot_job(kind);
        if (ecs_pos == start_pos) fail("the chunk after a not-served answer checked nothing");
      end
    end
    map_delay_min = 0;
    if (m_unserved - unserved != 5 * SLOT_KINDS) fail("not every forced answer was seen unserved");
  endtask

  // Whole row-limited passes with answers not served at random and the
  // block raised around and inside chunks
  task automatic test_unserved_passes();
    int target;
    int clean = m_clean_passes;
    int unserved = m_unserved;
    int blocked = m_blocked;
    $display("test: row-limited passes with lookups not served and the table block");
    reg_ecs_tmode_en = 1'b1;
    reg_ecs_tmode_k  = 5'd1;
    set_environment(20, 2, 4);
    unserved_pct = 30;
    preset('0);
    target = m_passes + 2;
    while (m_passes < target) begin
      if ($urandom_range(9) == 0) row_rtab_block_ecs = !row_rtab_block_ecs;
      fork
        run_slot_job($urandom_range(SLOT_KINDS - 1));
        begin
          tick($urandom_range(30));
          if ($urandom_range(7) == 0) row_rtab_block_ecs = !row_rtab_block_ecs;
        end
      join
      tick($urandom_range(2));
    end
    row_rtab_block_ecs = 1'b0;
    unserved_pct = 0;
    set_environment(0, 0, 2);
    reg_ecs_mode = UOD_ECS_AUTO;
    if (m_clean_passes - clean < 1) fail("no whole pass with lookups not served");
    if (m_unserved == unserved) fail("no lookup was left unserved in the passes");
    if (m_blocked == blocked) fail("no go met the block in the passes");
    preset('0);
  endtask

  task automatic test_pacing();
    int chunks = 0;
    $display("test: pacing at the exact rate, credit-limited chunks");
    reg_ecs_tmode_en = 1'b0;
    reg_ecs_mode = UOD_ECS_AUTO;
    set_environment(0, 0, 2);
    preset('0);
    // Let credit build up, then take it in one chunk
    while (m_earned < 3) tick();
    tick(5);
    run_job(1'b0, 200);
    if (m_credit != 0) fail("a chunk left credit behind");
    while (m_earned < 3 + PACE_CREDITS) begin
      tick(1000);
      if (ecs_want) begin
        run_job(1'b0, 200);
        chunks++;
      end
    end
    if (chunks == 0) fail("no credit-limited chunk ran");
    // Manual and off stop the accumulator
    reg_ecs_mode = UOD_ECS_MANUAL;
    tick(70000);
    reg_ecs_mode = UOD_ECS_AUTO;
    tick(100);
    $display("pacing: %0d credits in %0d run cycles at %0d hours", m_earned, m_run_cycles,
             PACE_HOURS);
  endtask

  task automatic test_reset_in_job();
    $display("test: reset in the middle of a job");
    reg_ecs_tmode_en = 1'b1;
    reg_ecs_tmode_k = 5'd1;
    reg_ecs_mode = UOD_ECS_AUTO;
    preset(make_pos(1, 3, 0));
    ref_ecs_go = 1'b1;
    ref_ecs_go_manual = 1'b0;
    ref_ecs_go_budget = 12'd150;
    tick();
    ref_ecs_go = 1'b0;
    tick(30);
    rst_n = 1'b0;
    tick();
    if (ecs_busy || ecs_lb_req || ecs_map_req || ecs_col_req || ecs_ev_cw_valid || ecs_pos != '0 ||
        trn_passcnt != 0)
      fail("outputs not at reset values during reset");
    tick(2);
    rst_n = 1'b1;
    // First cycle after reset: a go is accepted
    ref_ecs_go = 1'b1;
    tick();
    ref_ecs_go = 1'b0;
    while (!ecs_done) tick();
    tick();
    run_passes(1, 60, 140);
  endtask

  // ==========================================================================
  // Scaled pacing copy
  // ==========================================================================

  logic                      scale_rst_n = 1'b0;
  logic                      scale_run = 1'b0;
  logic [               5:0] scale_hours = 6'd12;
  logic                      scale_consume = 1'b0;
  logic [SCALE_CREDIT_W-1:0] scale_credit;
  logic                      scale_behind;
  logic                      scale_earn;
  bit                        scale_done = 0;

  uod_ecs_pace #(
      .STEP    (SCALE_STEP),
      .MODULUS (SCALE_MOD),
      .FRAC_W  (13),
      .CREDIT_W(SCALE_CREDIT_W)
  ) u_pace_scaled (
      .clk          (clk),
      .rst_n        (scale_rst_n),
      .pace_run     (scale_run),
      .reg_ecs_hours(scale_hours),
      .pace_consume (scale_consume),
      .pace_credit  (scale_credit),
      .pace_behind  (scale_behind),
      .pace_earn    (scale_earn)
  );

  function automatic int clamp_hours(input int hours);
    return hours < 12 ? 12 : hours > 48 ? 48 : hours;
  endfunction

  // Hours fixed per segment: earned credit equals floor(n * STEP / (MOD * H))
  // after n run cycles, checked in every cycle. The last segment changes the
  // hours at random, and the model then counts hour steps: a credit at the
  // step that brings the steps since the last credit to the clamped hours.
  initial begin
    int     hours_list   [7];
    longint runs;
    longint earned;
    longint steps;
    longint steps_now;
    int     since_credit;
    int     hours_prev;
    int     credit;
    bit     behind;
    bit     earn;
    int     total;
    hours_list = '{12, 5, 13, 30, 48, 63, 20};
    total = 0;
    wait (rst_n);
    for (int segment = 0; segment < 8; segment++) begin
      @(negedge clk);
      scale_rst_n = 1'b0;
      scale_hours = 6'(segment < 7 ? hours_list[segment] : 24);
      @(negedge clk);
      scale_rst_n = 1'b1;
      runs = 0;
      earned = 0;
      steps = 0;
      since_credit = 0;
      hours_prev = clamp_hours(scale_hours);
      credit = 0;
      behind = 0;
      for (int step = 0; step < SCALE_SEGMENT; step++) begin
        scale_run = ($urandom_range(9) != 0);
        scale_consume = (credit > 0) && ($urandom_range(99) < (segment == 2 ? 0 : 2));
        if (segment == 7 && $urandom_range(499) == 0) scale_hours = 6'($urandom_range(63));
        @(posedge clk);
        earn = 0;
        if (scale_run) begin
          runs++;
          if (segment < 7) begin
            steps_now = (runs * SCALE_STEP) /
                (longint'(SCALE_MOD) * clamp_hours(hours_list[segment]));
            earn = (steps_now != earned);
            earned = steps_now;
          end else begin
            steps_now = (runs * SCALE_STEP) / SCALE_MOD;
            if (steps_now != steps) begin
              since_credit++;
              if (since_credit >= hours_prev) begin
                earn = 1;
                since_credit = 0;
              end
            end
            steps = steps_now;
          end
        end
        if (scale_earn !== earn) begin
          fail($sformatf(
               "scaled pacing: earned %b, model %b in segment %0d", scale_earn, earn, segment));
        end
        if (scale_credit !== SCALE_CREDIT_W'(credit) || scale_behind !== behind)
          fail($sformatf(
               "scaled credit %0d behind %b, model %0d %b",
               scale_credit,
               scale_behind,
               credit,
               behind
               ));
        if (earn) total++;
        if (earn && !scale_consume && credit < SCALE_CREDIT_MAX) credit++;
        else if (!earn && scale_consume) credit--;
        behind = (credit == SCALE_CREDIT_MAX) || (behind && credit != 0);
        hours_prev = clamp_hours(scale_hours);
        @(negedge clk);
      end
    end
    $display("scaled pacing: %0d credits checked", total);
    scale_done = 1;
  end

  // ==========================================================================
  // Narrow transparency copy for saturation
  // ==========================================================================

  logic                     small_clear = 1'b0;
  logic                     small_cw = 1'b0;
  logic                     small_corr = 1'b0;
  logic                     small_ue = 1'b0;
  logic                     small_row = 1'b0;
  logic [   UOD_BANK_W-1:0] small_bank = '0;
  logic [    UOD_ROW_W-1:0] small_row_row = '0;
  logic [  UOD_TALLY_W-1:0] small_tally = '0;
  logic                     small_pass = 1'b0;
  logic [SMALL_COUNT_W-1:0] small_ec;
  logic [SMALL_COUNT_W-1:0] small_ue_cnt;
  logic [   UOD_BANK_W-1:0] small_row_bank;
  logic [    UOD_ROW_W-1:0] small_row_out;
  logic [  UOD_TALLY_W-1:0] small_rowcnt;
  logic [ SMALL_PASS_W-1:0] small_passcnt;
  bit                       small_done = 0;

  uod_trn #(
      .COUNT_W(SMALL_COUNT_W),
      .PASS_W (SMALL_PASS_W)
  ) u_trn_small (
      .clk             (clk),
      .rst_n           (rst_n),
      .reg_ecs_rthr    (7'd2),
      .reg_trn_clear   (small_clear),
      .ecs_ev_cw_valid (small_cw),
      .ecs_ev_cw_corr  (small_corr),
      .ecs_ev_cw_ue    (small_ue),
      .ecs_ev_row_valid(small_row),
      .ecs_ev_row_bank (small_bank),
      .ecs_ev_row_row  (small_row_row),
      .ecs_ev_row_tally(small_tally),
      .ecs_ev_pass_end (small_pass),
      .trn_ec          (small_ec),
      .trn_ue          (small_ue_cnt),
      .trn_row_bank    (small_row_bank),
      .trn_row_row     (small_row_out),
      .trn_rowcnt      (small_rowcnt),
      .trn_passcnt     (small_passcnt)
  );

  initial begin
    int ec, ue, found, wbank, wrow, wcnt;
    int snap_ec, snap_ue, snap_bank, snap_row, snap_cnt, passes;
    int count_max;
    int pass_max;
    int saturated;
    {ec, ue, found, wbank, wrow, wcnt} = '0;
    {snap_ec, snap_ue, snap_bank, snap_row, snap_cnt, passes} = '0;
    count_max = (1 << SMALL_COUNT_W) - 1;
    pass_max = (1 << SMALL_PASS_W) - 1;
    saturated = 0;
    wait (rst_n);
    for (int step = 0; step < 6000; step++) begin
      @(negedge clk);
      small_cw = $urandom_range(1);
      small_corr = small_cw && $urandom_range(1);
      small_ue = small_cw && !small_corr && $urandom_range(1);
      small_row = small_cw && ($urandom_range(3) == 0);
      small_bank = 5'($urandom_range(31));
      small_row_row = 17'($urandom_range(3));
      small_tally = 7'($urandom_range(4));
      small_pass = small_row && ($urandom_range(9) == 0);
      small_clear = ($urandom_range(299) == 0) || (small_pass && $urandom_range(19) == 0);
      @(posedge clk);
      if (small_ec !== 4'(snap_ec) || small_ue_cnt !== 4'(snap_ue) || small_row_bank !== 5'(snap_bank) ||
          small_row_out !== 17'(snap_row) || small_rowcnt !== 7'(snap_cnt) || small_passcnt !== 3'(passes))
        fail("narrow transparency copy differs from its model");
      if (ec == count_max || passes == pass_max) saturated++;
      if (small_corr && ec < count_max) ec++;
      if (small_ue && ue < count_max) ue++;
      if (small_row && small_tally >= 2 && (!found || small_tally > wcnt)) begin
        found = 1;
        wbank = small_bank;
        wrow  = small_row_row;
        wcnt  = small_tally;
      end
      if (small_clear) begin
        {ec, ue, found, wbank, wrow, wcnt} = '0;
        {snap_ec, snap_ue, snap_bank, snap_row, snap_cnt, passes} = '0;
      end else if (small_pass) begin
        {snap_ec, snap_ue, snap_bank, snap_row, snap_cnt} = {ec, ue, wbank, wrow, wcnt};
        if (passes < pass_max) passes++;
        {ec, ue, found, wbank, wrow, wcnt} = '0;
      end
    end
    @(negedge clk);
    {small_cw, small_corr, small_ue, small_row, small_pass, small_clear} = '0;
    if (saturated == 0) fail("narrow transparency copy never saturated");
    small_done = 1;
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    for (int bank = 0; bank < UOD_NUM_BANKS; bank++) repair_valid[bank] = '{1'b0, 1'b0};
    clear_array();
    do_reset();
    if (ecs_busy || ecs_want || ecs_active || ecs_pos != '0) fail("outputs not idle after reset");

    test_refused();
    test_manual();
    test_tmode_passes();
    test_random();
    test_worst_row();
    test_clear();
    test_clear_mid_row();
    test_full_wrap();
    test_preset_in_job();
    test_table_block();
    test_unserved();
    test_unserved_passes();
    test_reset_in_job();
    test_pacing();

    wait (scale_done && small_done);
    tick(5);
    $display(
        "checked %0d codewords in %0d jobs, %0d passes (%0d whole), %0d results dropped, %0d chunks cut short, %0d jobs on spare rows, %0d lookups not served, %0d goes blocked",
        m_checked, m_jobs, m_passes, m_clean_passes, m_dropped, m_withheld, m_spare_jobs,
        m_unserved, m_blocked);
    if (errors != 0) $fatal(1, "TEST FAILED: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
