// ============================================================================
// uod_mit_tb.sv : mitigation unit testbench
// ============================================================================

module uod_mit_tb;

  `include "uod_geom.vh"
  `include "uod_ops.vh"
  `include "uod_pipe.vh"
  `include "uod_timing.vh"

  localparam int NB = UOD_NUM_BANKS;
  localparam int TAB_N = 12;
  localparam int ENT_N = 18;
  localparam int HOST_TRC = 20;
  localparam int SLOT_GAP = 20;
  localparam int BOUND_EXTRA = 8;
  localparam int LAST_NORMAL = UOD_NUM_ROWS - 1;
  localparam longint WATCHDOG_CYCLES = 3000000;

  // ==========================================================================
  // Clock, reset and DUT nets
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic        arr_a_valid = 1'b0;
  logic [ 2:0] arr_a_op = UOD_AOP_ACT;
  logic [ 4:0] arr_a_bank = '0;
  logic [17:0] arr_a_prow = '0;
  logic        arr_b_valid = 1'b0;
  logic [ 2:0] arr_b_op = UOD_AOP_ACT;
  logic [ 4:0] arr_b_bank = '0;
  logic [17:0] arr_b_prow = '0;
  logic        mit_a_track_hit;
  logic [10:0] mit_a_track_cnt;
  logic        mit_b_track_hit;
  logic [10:0] mit_b_track_cnt;
  logic        act_a_upd_valid = 1'b0;
  logic [ 4:0] act_a_upd_bank = '0;
  logic [17:0] act_a_upd_prow = '0;
  logic [10:0] act_a_upd_cnt = '0;
  logic        act_b_upd_valid = 1'b0;
  logic [ 4:0] act_b_upd_bank = '0;
  logic [17:0] act_b_upd_prow = '0;
  logic [10:0] act_b_upd_cnt = '0;
  logic        act_b_upd_reset = 1'b0;
  logic        ref_mit_go = 1'b0;
  logic [ 4:0] ref_mit_go_bank = '0;
  logic [ 2:0] ref_mit_go_kind = UOD_MJOB_RFM;
  logic [31:0] ref_nrr_close = '0;
  logic        row_nrr_valid_p4 = 1'b0;
  logic        row_nrr_lost_p4 = 1'b0;
  logic [ 4:0] row_nrr_bank_p4 = '0;
  logic [17:0] row_nrr_prow_p4 = '0;
  logic        reg_mit_nrr_clr = 1'b0;
  logic [31:0] mit_held;
  logic        mit_nrr_drop_flag;
  logic [ 4:0] mit_nrr_drop_bank;
  logic [31:0] mit_step_busy;
  logic        mit_lb_req;
  logic [ 2:0] mit_lb_op;
  logic [ 4:0] mit_lb_bank;
  logic [17:0] mit_lb_prow;
  logic        mit_lb_reset;
  logic        ref_lb_mit_gnt;
  logic [17:0] mit_nbr_prow;
  logic [17:0] row_nbr_prow_m2;
  logic [17:0] row_nbr_prow_m1;
  logic [17:0] row_nbr_prow_p1;
  logic [17:0] row_nbr_prow_p2;
  logic [ 3:0] row_nbr_valid;
  logic [10:0] reg_mit_thr = 11'd200;
  logic [10:0] reg_mit_pthr = 11'd150;
  logic [10:0] temp_hot_thr;
  logic [10:0] temp_hot_thr_next;
  logic [10:0] temp_pro_thr;
  logic        reg_mit_radius2 = 1'b1;
  logic [ 7:0] reg_mit_bolim = 8'd8;
  logic [15:0] reg_mit_hold = 16'd64;
  logic        reg_mit_ovf_clr = 1'b0;
  logic        reg_mit_cnt_clr = 1'b0;
  logic        alert;
  logic [31:0] mit_pending;
  logic        mit_upd_s2;
  logic [31:0] mit_proact;
  logic [31:0] mit_any;
  logic        mit_bo_viol_valid;
  logic [ 4:0] mit_bo_viol_bank;
  logic        mit_ovf_flag;
  logic [15:0] mit_ovf_cnt;

  logic        gnt_en = 1'b1;

  assign ref_lb_mit_gnt = mit_lb_req & gnt_en;

  uod_mit u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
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
      .ref_mit_go_radius2(reg_mit_radius2),
      .ref_nrr_close    (ref_nrr_close),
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
      .row_nrr_valid_p4 (row_nrr_valid_p4),
      .row_nrr_lost_p4  (row_nrr_lost_p4),
      .row_nrr_bank_p4  (row_nrr_bank_p4),
      .row_nrr_prow_p4  (row_nrr_prow_p4),
      .temp_hot_thr     (temp_hot_thr),
      .temp_hot_thr_next(temp_hot_thr_next),
      .temp_pro_thr     (temp_pro_thr),
      .reg_mit_bolim    (reg_mit_bolim),
      .reg_mit_hold     (reg_mit_hold),
      .reg_mit_ovf_clr  (reg_mit_ovf_clr),
      .reg_mit_cnt_clr  (reg_mit_cnt_clr),
      .reg_mit_nrr_clr  (reg_mit_nrr_clr),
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

  // ==========================================================================
  // Thresholds in force, as the temperature unit gives them
  // ==========================================================================

  // Every scale is at its reset value 15, so T_eff is MIT_THR above its floor
  // of 10 + 4r, and the proactive window is not scaled.
  function automatic int hot_of(logic [10:0] thr, logic radius2);
    int margin = radius2 ? 4 : 2;
    int t_eff = int'(thr) > 10 + 2 * margin ? int'(thr) : 10 + 2 * margin;
    return t_eff - margin;
  endfunction

  function automatic int pro_of(logic [10:0] thr, logic [10:0] pthr, logic radius2);
    int margin = radius2 ? 4 : 2;
    int window = int'(thr) - margin - int'(pthr);
    int hot = hot_of(thr, radius2);
    if (window < 0) window = 0;
    return hot > window ? hot - window : 0;
  endfunction

  // The hot threshold register and its D input, both reset to 2047
  logic [10:0] sim_hot_thr;
  logic [10:0] sim_pro_thr;
  wire  [10:0] sim_hot_thr_next = 11'(hot_of(reg_mit_thr, reg_mit_radius2));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sim_hot_thr <= '1;
      sim_pro_thr <= '1;
    end else begin
      sim_hot_thr <= sim_hot_thr_next;
      sim_pro_thr <= 11'(pro_of(reg_mit_thr, reg_mit_pthr, reg_mit_radius2));
    end
  end

  // The temperature unit itself, for the tests of its change rule against
  // the mitigation unit. It takes the alert and MIT_PEND of the DUT, and a
  // test selects it only while reset is asserted, so that every checker
  // sees one threshold register from reset.
  logic        temp_real = 1'b0;
  logic [31:0] reg_temp_scale = '1;
  wire  [ 2:0] temp_range_acc;
  wire  [ 2:0] temp_range_use;
  wire         temp_rise_wait;
  wire  [10:0] temp_t_eff;
  wire  [10:0] unit_hot_thr;
  wire  [10:0] unit_hot_thr_next;
  wire  [10:0] unit_pro_thr;

  uod_temp u_temp (
      .clk              (clk),
      .rst_n            (rst_n),
      .temp_code        (3'd0),
      .reg_temp_force   (1'b0),
      .reg_temp_range   (3'd0),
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
      .temp_hot_thr     (unit_hot_thr),
      .temp_hot_thr_next(unit_hot_thr_next),
      .temp_pro_thr     (unit_pro_thr)
  );

  assign temp_hot_thr      = temp_real ? unit_hot_thr : sim_hot_thr;
  assign temp_hot_thr_next = temp_real ? unit_hot_thr_next : sim_hot_thr_next;
  assign temp_pro_thr      = temp_real ? unit_pro_thr : sim_pro_thr;

  // ==========================================================================
  // Physical neighbours, as row mapping computes them
  // ==========================================================================

  function automatic logic nbr_ok(logic [17:0] prow, int delta);
    int idx;
    if (prow[UOD_PROW_SPARE]) begin
      idx = int'(prow[3:0]) + delta;
      return idx >= 0 && idx < UOD_NUM_SPARES;
    end
    idx = int'(prow[16:0]) + delta;
    return idx >= 0 && idx <= LAST_NORMAL;
  endfunction

  function automatic logic [17:0] nbr_row(logic [17:0] prow, int delta);
    logic [17:0] row;
    row = prow;
    if (prow[UOD_PROW_SPARE]) row[3:0] = 4'(int'(prow[3:0]) + delta);
    else row[16:0] = 17'(int'(prow[16:0]) + delta);
    return row;
  endfunction

  always_comb begin
    row_nbr_prow_m2 = nbr_row(mit_nbr_prow, -2);
    row_nbr_prow_m1 = nbr_row(mit_nbr_prow, -1);
    row_nbr_prow_p1 = nbr_row(mit_nbr_prow, 1);
    row_nbr_prow_p2 = nbr_row(mit_nbr_prow, 2);
    row_nbr_valid = {
      nbr_ok(mit_nbr_prow, 2),
      nbr_ok(mit_nbr_prow, 1),
      nbr_ok(mit_nbr_prow, -1),
      nbr_ok(mit_nbr_prow, -2)
    };
  end

  // ==========================================================================
  // Array model: counter fields and true activation counts
  // ==========================================================================

  typedef longint unsigned key_t;

  longint cyc;

  int field[key_t];
  int true_cnt[key_t];

  function automatic key_t row_key(int bank, logic [17:0] prow);
    return (key_t'(bank) << UOD_PROW_W) | key_t'(prow);
  endfunction

  function automatic int get_field(int bank, logic [17:0] prow);
    key_t key = row_key(bank, prow);
    return field.exists(key) ? field[key] : 0;
  endfunction

  function automatic int get_true(int bank, logic [17:0] prow);
    key_t key = row_key(bank, prow);
    return true_cnt.exists(key) ? true_cnt[key] : 0;
  endfunction

  function automatic logic [17:0] spare(int idx);
    return {1'b1, 13'd0, 4'(idx)};
  endfunction

  // ==========================================================================
  // Reference model of the table, pending list and step choice
  // ==========================================================================

  logic          m_valid   [NB] [ENT_N];
  logic   [17:0] m_row     [NB] [ENT_N];
  int            m_cnt     [NB] [ENT_N];
  logic          m_wave    [NB] [ENT_N];
  logic          m_gen     [NB] [ENT_N];
  logic          m_serve   [NB];
  logic          m_stepgen [NB];
  int            m_ovf;
  longint        m_changed [NB];
  logic          m_hot_bank[NB];

  // Neighbor refresh: NRR row, holder and drop status
  logic          m_nrr     [NB];
  logic   [17:0] m_nrr_row [NB];
  logic          m_held    [NB];
  logic   [17:0] m_held_row[NB];
  logic          m_drop_flag;
  int            m_drop_bank;
  int            m_drops;
  int            m_lost;
  int            m_directed;
  int            m_parked;

  // With the temperature unit, the hot threshold of the cycle that the next
  // edge starts is the D input of its register, as the stand-in's is. The
  // proactive threshold is taken as it is in force, and the tests that run
  // the unit change it only away from steps.
  function automatic int thr_int();
    if (temp_real) return int'(unit_hot_thr_next);
    return hot_of(reg_mit_thr, reg_mit_radius2);
  endfunction

  function automatic int pro_int();
    if (temp_real) return int'(unit_pro_thr);
    return pro_of(reg_mit_thr, reg_mit_pthr, reg_mit_radius2);
  endfunction

  function automatic int m_find(int bank, logic [17:0] prow);
    for (int i = 0; i < ENT_N; i++) if (m_valid[bank][i] && m_row[bank][i] == prow) return i;
    return -1;
  endfunction

  function automatic logic m_hot(int bank, int i);
    return m_valid[bank][i] && m_cnt[bank][i] >= thr_int();
  endfunction

  function automatic int m_key(int bank, int i);
    logic wave_hot = m_hot(bank, i) && m_wave[bank][i];
    logic layer = wave_hot && (m_gen[bank][i] == m_serve[bank]);
    return (int'(wave_hot) << 12) | (int'(layer) << 11) | m_cnt[bank][i];
  endfunction

  function automatic int m_best(int bank);
    int best = -1;
    for (int i = 0; i < ENT_N; i++) begin
      if (m_valid[bank][i] && (best < 0 || m_key(bank, i) > m_key(bank, best))) best = i;
    end
    return best;
  endfunction

  function automatic logic m_any_hot(int bank);
    for (int i = 0; i < ENT_N; i++) if (m_hot(bank, i)) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void m_apply(int bank, logic lane_b, logic [17:0] prow, int cnt, logic reset,
                                  logic mine);
    m_changed[bank] = cyc;
    m_apply_entry(bank, lane_b, prow, cnt, reset, mine);
    m_hot_bank[bank] = m_any_hot(bank);
  endfunction

  function automatic void m_apply_entry(int bank, logic lane_b, logic [17:0] prow, int cnt,
                                        logic reset, logic mine);
    int   hit = m_find(bank, prow);
    logic hot = cnt >= thr_int();
    int   list_free = -1;
    int   low = -1;
    int   low_key = 0;
    logic tab_ok;
    logic put_list;
    int   slot;
    if (reset) begin
      if (hit >= 0) m_valid[bank][hit] = 1'b0;
      return;
    end
    if (hit >= 0) begin
      if (cnt > m_cnt[bank][hit]) m_cnt[bank][hit] = cnt;
      if (lane_b && mine && hot && !m_wave[bank][hit]) begin
        m_wave[bank][hit] = 1'b1;
        m_gen[bank][hit]  = m_stepgen[bank];
      end
      return;
    end
    for (int i = TAB_N; i < ENT_N; i++) if (!m_valid[bank][i] && list_free < 0) list_free = i;
    for (int i = 0; i < TAB_N; i++) begin
      int key = m_valid[bank][i] ? m_cnt[bank][i] : 0;
      if (m_hot(bank, i)) continue;
      if (low < 0 || key < low_key) begin
        low = i;
        low_key = key;
      end
    end
    tab_ok   = low >= 0 && low_key < cnt;
    put_list = hot && list_free >= 0 && (lane_b || !tab_ok);
    if (put_list) slot = list_free;
    else if (tab_ok) slot = low;
    else begin
      if (hot) m_ovf++;
      return;
    end
    m_valid[bank][slot] = 1'b1;
    m_row[bank][slot]   = prow;
    m_cnt[bank][slot]   = cnt;
    m_wave[bank][slot]  = lane_b && mine && hot;
    m_gen[bank][slot]   = m_stepgen[bank];
  endfunction

  // ==========================================================================
  // Bench state
  // ==========================================================================

  string         test_name;
  int            errors;
  int            max_over;
  int            alert_lat_max;
  logic          compliant;
  logic          rfm_auto;
  int            ref_rate;
  int            gnt_rate;

  // Host: per-bank queues of rows, four cycles of lane A delay
  logic   [17:0] host_q          [            NB] [$];
  logic          host_force_q    [            NB] [$];
  longint        host_last       [            NB];
  int            host_bo         [            NB];
  logic          host_alert_prev;
  logic          lane_a_v        [UOD_ROWA_OFS+1];
  int            lane_a_bank     [UOD_ROWA_OFS+1];
  logic   [17:0] lane_a_row      [UOD_ROWA_OFS+1];
  int            host_rr;

  // Steps
  typedef struct {
    int bank;
    logic [2:0] kind;
    logic load;
    logic [17:0] row;
    bit lost;
  } go_t;
  go_t           go_q        [ $];
  logic          in_slot     [NB];
  logic          busy_seen   [NB];
  longint        slot_go     [NB];
  logic          exp_step    [NB];
  logic   [17:0] exp_agg     [NB];
  logic   [17:0] exp_vict    [NB] [$];
  logic   [17:0] got_vict    [NB] [$];
  logic          got_reset   [NB];
  logic          step_radius2[NB];
  longint        last_b_act  [NB];
  longint        last_b_pre  [NB];
  logic          b_open      [NB];
  int            steps_done;

  // Neighbor refresh requests to the engine, applied in its next cycle
  go_t           nrr_load_q  [ $];
  logic   [31:0] close_req;
  logic          clear_req;
  logic          row_nrr_loaded;
  logic   [31:0] lost_drops = '0;

  // Step start timed one cycle after a lane A ACT of its bank, so that the
  // ACT's count update lands between the go and the choice. The model makes
  // its choice in the cycle of that update, after applying it.
  go_t           late_go;
  logic          late_go_armed;
  int            late_go_stage;

  // ACT records for the counter stand-in and the tracked-count check
  typedef struct {
    logic valid;
    int bank;
    logic [17:0] prow;
    logic reset;
    logic exp_hit;
    int exp_cnt;
    longint host_cycle;
  } act_t;
  act_t               a_pipe         [ 3];
  act_t               b_pipe         [ 3];

  // Alert monitor
  logic               alert_hist     [ 8];
  longint             alert_rise_at;
  longint             hot_since;
  logic               hot_pending;
  int                 exp_bo         [NB];
  logic               exp_viol;
  int                 exp_viol_bank;
  logic               exp_viol1;
  int                 exp_viol_bank1;
  int                 viol_count     [NB];

  // Entries of every bank, read from the DUT
  wire    [ENT_N-1:0] dut_valid      [NB];
  wire    [     17:0] dut_row        [NB] [ENT_N];
  wire    [     10:0] dut_cnt        [NB] [ENT_N];

  for (genvar b = 0; b < NB; b++) begin : g_dut_entries
    assign dut_valid[b] = u_dut.g_bank[b].u_bank.mit_entry_valid;
    for (genvar i = 0; i < ENT_N; i++) begin : g_entry
      assign dut_row[b][i] = u_dut.g_bank[b].u_bank.mit_entry_prow[i];
      assign dut_cnt[b][i] = u_dut.g_bank[b].u_bank.mit_entry_count[i];
    end
  end

  // Cycle in which the hot threshold in force last changed, and the cycle of
  // the last lane A count update of each row, so that a test can show which
  // cycle it built
  longint        mon_cycle = 0;
  longint        thr_change_at = -1;
  logic   [10:0] hot_thr_seen = '1;
  longint        a_upd_at           [key_t];


  // ==========================================================================
  // Change rule of the temperature unit against the hot rows
  // ==========================================================================

  // Each call sees the values of the cycle that the edge ends (cycle x, by
  // mon_cycle). A rise is applied at the end of x when the D input of the
  // hot threshold is above the threshold in force. It must not be applied
  // while a row is hot, by an entry's hot flag or by a count update at or
  // above the threshold in force, and a waiting rise must be applied at the
  // end of every quiet cycle (interface specification, section 15.3): the
  // alert low, MIT_PEND 0, the threshold not lowered at the end of x - 1
  // and no count update in x. An alert must show its pending bank by the
  // cycle after it rose.
  wire    [NB-1:0] dut_hot_any;

  for (genvar b = 0; b < NB; b++) begin : g_dut_hot
    assign dut_hot_any[b] = u_dut.g_bank[b].u_bank.mit_hot_any;
  end

  logic            rise_watch = 1'b0;
  logic   [  10:0] rise_hot_prev = '1;
  logic            rise_alert_prev = 1'b0;
  longint          rise_alert_at = -1;
  logic            rise_pend_seen = 1'b0;
  logic            rise_pend_told = 1'b0;
  longint          rise_wait_at = -1;
  longint          rise_force_at = -1;
  longint          rise_quiet_at = -1;
  int              rise_alerts = 0;
  int              rise_errors = 0;
  longint          b_first_at         [key_t];

  task automatic rise_fail(string msg);
    rise_errors++;
    fail(msg);
  endtask

  task automatic rise_monitor();
    longint x = mon_cycle;
    logic   a_hot = act_a_upd_valid && act_a_upd_cnt >= temp_hot_thr;
    logic   b_hot = act_b_upd_valid && !act_b_upd_reset && act_b_upd_cnt >= temp_hot_thr;
    logic   lowered = temp_hot_thr < rise_hot_prev;
    logic   updated = act_a_upd_valid || act_b_upd_valid;
    logic   quiet = !alert && mit_pending == '0 && !lowered && !updated;
    int     hot_bank = -1;

    for (int b = NB - 1; b >= 0; b--) if (dut_hot_any[b]) hot_bank = b;
    if (temp_hot_thr_next > temp_hot_thr) begin
      if (hot_bank >= 0)
        rise_fail($sformatf("hot threshold rose from %0d to %0d at the end of cycle %0d, %s %0d",
                            temp_hot_thr, temp_hot_thr_next, x, "with a hot entry in bank",
                            hot_bank));
      if (a_hot || b_hot)
        rise_fail($sformatf(
                  "hot threshold rose from %0d to %0d at the end of cycle %0d, %s %0d %s %0d",
                  temp_hot_thr, temp_hot_thr_next, x, "in which a count update of",
                  a_hot ? act_a_upd_cnt : act_b_upd_cnt, "made a row of bank",
                  a_hot ? act_a_upd_bank : act_b_upd_bank));
      if (rise_force_at < 0) rise_force_at = x + 1;
    end

    // A waiting rise and the first quiet cycle from its decision
    if (temp_rise_wait) begin
      logic [10:0] expected = quiet ? u_temp.temp_cand_hot_s2 : temp_hot_thr;
      if (rise_wait_at < 0) rise_wait_at = x;
      if (quiet && rise_quiet_at < 0) rise_quiet_at = x;
      if (temp_hot_thr_next != expected)
        rise_fail($sformatf("rise waiting in cycle %0d, %s: hot threshold %0d next, expected %0d",
                            x, quiet ? "quiet" : "not quiet", temp_hot_thr_next, expected));
    end

    // Alert and MIT_PEND
    if (alert && !rise_alert_prev) begin
      rise_alert_at  = x;
      rise_pend_seen = mit_pending != '0;
      rise_pend_told = 1'b0;
      rise_alerts++;
    end else if (alert) begin
      if (mit_pending != '0) rise_pend_seen = 1'b1;
      else if (!rise_pend_seen && !rise_pend_told) begin
        rise_pend_told = 1'b1;
        rise_fail($sformatf("alert high with MIT_PEND 0 in cycle %0d, %s %0d",
                            x, "after it rose with no bank pending in cycle", rise_alert_at));
      end
    end
  endtask

  always @(posedge clk) begin
    mon_cycle++;
    if (temp_hot_thr !== hot_thr_seen) thr_change_at = mon_cycle;
    hot_thr_seen = temp_hot_thr;
    if (act_a_upd_valid) a_upd_at[row_key(int'(act_a_upd_bank), act_a_upd_prow)] = mon_cycle;
    if (act_b_upd_valid && !b_first_at.exists(row_key(int'(act_b_upd_bank), act_b_upd_prow)))
      b_first_at[row_key(int'(act_b_upd_bank), act_b_upd_prow)] = mon_cycle;
    if (rst_n && rise_watch) rise_monitor();
    rise_hot_prev = temp_hot_thr;
    rise_alert_prev = alert;
  end

  // ==========================================================================
  // Checks
  // ==========================================================================

  task automatic fail(string msg);
    errors++;
    $error("[%0d] %s: %s", cyc, test_name, msg);
  endtask

  // Entry of the DUT that holds a row, -1 for none
  function automatic int dut_find(int bank, logic [17:0] prow);
    for (int i = 0; i < ENT_N; i++) if (dut_valid[bank][i] && dut_row[bank][i] == prow) return i;
    return -1;
  endfunction

  // The rows and counts that a bank's entries hold, against the model's
  task automatic check_entries(int bank);
    for (int i = 0; i < ENT_N; i++) begin
      int m;
      if (!dut_valid[bank][i]) continue;
      m = m_find(bank, dut_row[bank][i]);
      if (m < 0)
        fail($sformatf(
             "bank %0d entry %0d holds row %05h, which the model does not track",
             bank,
             i,
             dut_row[bank][i]
             ));
      else if (m_cnt[bank][m] != int'(dut_cnt[bank][i]))
        fail($sformatf(
             "bank %0d row %05h held at %0d, model %0d",
             bank,
             dut_row[bank][i],
             dut_cnt[bank][i],
             m_cnt[bank][m]
             ));
    end
    for (int i = 0; i < ENT_N; i++) begin
      if (m_valid[bank][i] && dut_find(bank, m_row[bank][i]) < 0)
        fail($sformatf("bank %0d row %05h tracked by the model is in no entry", bank, m_row[bank][i]
             ));
    end
  endtask

  function automatic logic model_hot_any();
    for (int b = 0; b < NB; b++) if (m_hot_bank[b]) return 1'b1;
    return 1'b0;
  endfunction

  // ==========================================================================
  // Cycle engine
  // ==========================================================================

  task automatic engine_reset();
    for (int b = 0; b < NB; b++) begin
      for (int i = 0; i < ENT_N; i++) begin
        m_valid[b][i] = 1'b0;
        m_row[b][i]   = '0;
        m_cnt[b][i]   = 0;
        m_wave[b][i]  = 1'b0;
        m_gen[b][i]   = 1'b0;
      end
      m_serve[b] = 1'b0;
      m_stepgen[b] = 1'b0;
      m_changed[b] = 0;
      m_hot_bank[b] = 1'b0;
      host_q[b].delete();
      host_force_q[b].delete();
      host_last[b] = -1000;
      host_bo[b]   = 0;
      in_slot[b]   = 1'b0;
      busy_seen[b] = 1'b0;
      exp_step[b]  = 1'b0;
      exp_vict[b].delete();
      got_vict[b].delete();
      got_reset[b]  = 1'b0;
      last_b_act[b] = -1000;
      last_b_pre[b] = -1000;
      b_open[b]     = 1'b0;
      exp_bo[b]     = 0;
    end
    for (int b = 0; b < NB; b++) begin
      m_nrr[b]      = 1'b0;
      m_nrr_row[b]  = '0;
      m_held[b]     = 1'b0;
      m_held_row[b] = '0;
    end
    m_drop_flag = 1'b0;
    m_drop_bank = 0;
    nrr_load_q.delete();
    late_go_armed = 1'b0;
    late_go_stage = 0;
    close_req = '0;
    clear_req = 1'b0;
    m_ovf = 0;
    go_q.delete();
    for (int i = 0; i <= UOD_ROWA_OFS; i++) lane_a_v[i] = 1'b0;
    for (int i = 0; i < 3; i++) begin
      a_pipe[i].valid = 1'b0;
      b_pipe[i].valid = 1'b0;
    end
    for (int i = 0; i < 8; i++) alert_hist[i] = 1'b0;
    host_alert_prev = 1'b0;
    alert_rise_at = -1;
    hot_pending = 1'b0;
    exp_viol = 1'b0;
    exp_viol1 = 1'b0;
    for (int b = 0; b < NB; b++) viol_count[b] = 0;
    field.delete();
    true_cnt.delete();
  endtask

  // Count update of the counter stand-in, then the model
  task automatic counter_update(input act_t rec, input logic lane_b);
    int   cnt;
    key_t key = row_key(rec.bank, rec.prow);
    cnt = rec.reset ? 1 : (get_field(rec.bank, rec.prow) >= UOD_CNT_MAX ? UOD_CNT_MAX :
                           get_field(rec.bank, rec.prow) + 1);
    field[key] = cnt;
    m_apply(rec.bank, lane_b, rec.prow, cnt, rec.reset, lane_b && in_slot[rec.bank]);
    if (lane_b) begin
      act_b_upd_valid <= 1'b1;
      act_b_upd_bank  <= 5'(rec.bank);
      act_b_upd_prow  <= rec.prow;
      act_b_upd_cnt   <= 11'(cnt);
      act_b_upd_reset <= rec.reset;
    end else begin
      act_a_upd_valid <= 1'b1;
      act_a_upd_bank  <= 5'(rec.bank);
      act_a_upd_prow  <= rec.prow;
      act_a_upd_cnt   <= 11'(cnt);
    end
    if (!rec.reset && rec.host_cycle >= 0 && cnt >= thr_int()) begin
      if (!hot_pending) begin
        hot_pending = 1'b1;
        hot_since   = rec.host_cycle;
      end
    end
  endtask

  // True activation count and the bound, at the ACT
  task automatic count_act(int bank, logic [17:0] prow, logic reset);
    key_t key = row_key(bank, prow);
    int   t;
    if (reset) begin
      true_cnt[key] = 1;
      return;
    end
    t = get_true(bank, prow) + 1;
    true_cnt[key] = t;
    if (compliant) begin
      if (t - int'(reg_mit_thr) > max_over) max_over = t - int'(reg_mit_thr);
      if (t > int'(reg_mit_thr) + BOUND_EXTRA)
        fail($sformatf(
             "bank %0d row %05h reached %0d activations, T+8 is %0d",
             bank,
             prow,
             t,
             int'(reg_mit_thr) + BOUND_EXTRA
             ));
    end
  endtask

  task automatic check_track(input act_t rec, input logic hit, input logic [10:0] cnt,
                             input string lane);
    if (hit !== rec.exp_hit || (hit && int'(cnt) != rec.exp_cnt))
      fail($sformatf(
           "lane %s track of bank %0d row %05h: got %0b/%0d, model %0b/%0d",
           lane,
           rec.bank,
           rec.prow,
           hit,
           cnt,
           rec.exp_hit,
           rec.exp_cnt
           ));
    if (rec.exp_hit && rec.exp_cnt != get_field(rec.bank, rec.prow) && !rec.reset)
      fail($sformatf(
           "model tracks bank %0d row %05h at %0d, field is %0d",
           rec.bank,
           rec.prow,
           rec.exp_cnt,
           get_field(
               rec.bank, rec.prow
           )
           ));
  endtask

  function automatic act_t lookup(int bank, logic [17:0] prow, logic reset, longint host_cycle);
    act_t rec;
    int   i = m_find(bank, prow);
    rec.valid = 1'b1;
    rec.bank = bank;
    rec.prow = prow;
    rec.reset = reset;
    rec.exp_hit = i >= 0;
    rec.exp_cnt = i >= 0 ? m_cnt[bank][i] : 0;
    rec.host_cycle = host_cycle;
    return rec;
  endfunction

  // NRR row from row mapping, to the model and the DUT in one cycle. A row
  // whose lookup found the bank's table uncorrectable is dropped at once.
  task automatic nrr_load(input go_t load);
    if (m_nrr[load.bank]) fail($sformatf("bench loads an NRR row over a waiting one in bank %0d",
                                         load.bank));
    if (load.lost) begin
      lost_drops[load.bank] = 1'b1;
      m_drops++;
      m_lost++;
    end else begin
      m_nrr[load.bank]     = 1'b1;
      m_nrr_row[load.bank] = load.row;
    end
    row_nrr_valid_p4 <= 1'b1;
    row_nrr_lost_p4  <= load.lost;
    row_nrr_bank_p4  <= 5'(load.bank);
    row_nrr_prow_p4  <= load.row;
    row_nrr_loaded = 1'b1;
  endtask

  // An NRR row that meets pending work or a closed slot
  function automatic logic m_park(int bank);
    if (!m_nrr[bank]) return 1'b0;
    m_nrr[bank] = 1'b0;
    if (!m_held[bank]) begin
      m_held[bank] = 1'b1;
      m_held_row[bank] = m_nrr_row[bank];
      m_parked++;
      return 1'b0;
    end
    m_drops++;
    return 1'b1;
  endfunction

  function automatic void m_drop_update(logic [31:0] drops, logic clear);
    if (drops != '0) begin
      if (!m_drop_flag || clear) begin
        for (int b = NB - 1; b >= 0; b--) if (drops[b]) m_drop_bank = b;
      end
      m_drop_flag = 1'b1;
    end else if (clear) begin
      m_drop_flag = 1'b0;
      m_drop_bank = 0;
    end
  endfunction

  // Step start: the model's choice and the expected victims
  task automatic start_step(int bank, logic [2:0] kind);
    int   best = m_best(bank);
    logic take;
    logic request = kind == UOD_MJOB_NRR || kind == UOD_MJOB_HELD;
    logic directed = request && !m_any_hot(bank) && (kind == UOD_MJOB_HELD || m_nrr[bank]);
    exp_vict[bank].delete();
    got_vict[bank].delete();
    got_reset[bank] = 1'b0;
    take = best >= 0 && (kind == UOD_MJOB_RFM || m_cnt[bank][best] >= thr_int() ||
                         (kind == UOD_MJOB_PROACT && m_cnt[bank][best] >= pro_int()));
    if (directed) begin
      take = 1'b1;
      m_stepgen[bank] = ~m_serve[bank];
      exp_agg[bank] = (kind == UOD_MJOB_HELD) ? m_held_row[bank] : m_nrr_row[bank];
      if (kind == UOD_MJOB_HELD) m_held[bank] = 1'b0;
      m_directed++;
    end else if (kind == UOD_MJOB_NRR && m_park(bank)) begin
      m_drop_update(32'd1 << bank, 1'b0);
    end
    if (kind == UOD_MJOB_NRR) m_nrr[bank] = 1'b0;
    exp_step[bank] = take;
    if (!take) return;
    m_changed[bank] = cyc;
    if (!directed) begin
      if (m_hot(bank, best) && m_wave[bank][best]) begin
        m_serve[bank]   = m_gen[bank][best];
        m_stepgen[bank] = ~m_gen[bank][best];
      end else begin
        m_stepgen[bank] = ~m_serve[bank];
      end
      exp_agg[bank] = m_row[bank][best];
    end
    step_radius2[bank] = reg_mit_radius2;
    for (int d = -2; d <= 2; d++) begin
      if (d == 0 || (!reg_mit_radius2 && (d == -2 || d == 2))) continue;
      if (nbr_ok(exp_agg[bank], d)) exp_vict[bank].push_back(nbr_row(exp_agg[bank], d));
    end
  endtask

  task automatic lane_b_op(int bank, logic [2:0] op, logic [17:0] prow, logic reset);
    if (!in_slot[bank]) fail($sformatf("lane B operation on bank %0d outside a step", bank));
    if (op == UOD_AOP_ACT) begin
      if (b_open[bank]) fail($sformatf("lane B ACT on open bank %0d", bank));
      if (cyc - last_b_pre[bank] < UOD_ARR_TRP)
        fail($sformatf("lane B ACT on bank %0d %0d cycles after PRE", bank, cyc - last_b_pre[bank]
             ));
      b_open[bank] = 1'b1;
      last_b_act[bank] = cyc;
      if (reset) begin
        if (!exp_step[bank] || prow != exp_agg[bank])
          fail($sformatf(
               "bank %0d reset ACT on row %05h, model chose %05h (step %0b)",
               bank,
               prow,
               exp_agg[bank],
               exp_step[bank]
               ));
        if (got_vict[bank].size() != exp_vict[bank].size())
          fail($sformatf(
               "bank %0d reset of %05h after %0d victims, expected %0d",
               bank,
               prow,
               got_vict[bank].size(),
               exp_vict[bank].size()
               ));
        for (int i = 0; i < exp_vict[bank].size(); i++) begin
          int n = 0;
          for (int j = 0; j < got_vict[bank].size(); j++) begin
            if (got_vict[bank][j] == exp_vict[bank][i]) n++;
          end
          if (n != 1)
            fail($sformatf("bank %0d victim %05h refreshed %0d times", bank, exp_vict[bank][i], n));
        end
        got_reset[bank] = 1'b1;
      end else begin
        got_vict[bank].push_back(prow);
      end
    end else begin
      if (!b_open[bank]) fail($sformatf("lane B PRE on closed bank %0d", bank));
      if (cyc - last_b_act[bank] < UOD_ARR_TRAS)
        fail($sformatf("lane B PRE on bank %0d %0d cycles after ACT", bank, cyc - last_b_act[bank]
             ));
      b_open[bank] = 1'b0;
      last_b_pre[bank] = cyc;
    end
  endtask

  // Step start of a queued go, an NRR's with its row in the same cycle
  task automatic issue_go(input go_t go);
    ref_mit_go      <= 1'b1;
    ref_mit_go_bank <= 5'(go.bank);
    ref_mit_go_kind <= go.kind;
    if (go.load) nrr_load(go);
    in_slot[go.bank]   = 1'b1;
    busy_seen[go.bank] = 1'b0;
    slot_go[go.bank]   = cyc;
  endtask

  always @(posedge clk) begin
    cyc = cyc + 1;
    if (rst_n) engine();
  end

  // With the temperature unit, a change of the hot threshold changes the
  // model's hot rows without an update, so every bank counts as changed
  logic [10:0] engine_thr_seen = '1;

  task automatic engine();
    act_t        rec;
    int          pick;
    logic [31:0] close_drops;
    logic        close_clear;
    logic        host_alert;
    logic        dut_alert = alert;

    if (temp_real) begin
      if (unit_hot_thr_next != engine_thr_seen)
        for (int b = 0; b < NB; b++) m_changed[b] = cyc;
      engine_thr_seen = unit_hot_thr_next;
      for (int b = 0; b < NB; b++) m_hot_bank[b] = m_any_hot(b);
    end

    // Tracked counts of the ACTs two cycles back
    if (a_pipe[1].valid) check_track(a_pipe[1], mit_a_track_hit, mit_a_track_cnt, "A");
    if (b_pipe[1].valid) check_track(b_pipe[1], mit_b_track_hit, mit_b_track_cnt, "B");

    // Back-off pulse of the last lane A ACT
    if (mit_bo_viol_valid !== exp_viol1 || (exp_viol1 && mit_bo_viol_bank != 5'(exp_viol_bank1)))
      fail($sformatf(
           "back-off pulse %0b bank %0d, expected %0b bank %0d",
           mit_bo_viol_valid,
           mit_bo_viol_bank,
           exp_viol1,
           exp_viol_bank1
           ));
    if (mit_bo_viol_valid) viol_count[mit_bo_viol_bank]++;
    exp_viol1 = exp_viol;
    exp_viol_bank1 = exp_viol_bank;
    exp_viol = 1'b0;

    // Overflow count
    if (int'(mit_ovf_cnt) != m_ovf)
      fail($sformatf("overflow count %0d, model %0d", mit_ovf_cnt, m_ovf));

    // Alert history, newest first
    for (int i = 7; i > 0; i--) alert_hist[i] = alert_hist[i-1];
    alert_hist[0] = dut_alert;

    // Alert raise latency, counted from the host cycle of the ACT
    if (hot_pending) begin
      int lat = int'(cyc - 1 - hot_since);
      if (dut_alert) begin
        if (lat > alert_lat_max) alert_lat_max = lat;
        hot_pending = 1'b0;
      end else if (lat > UOD_ALERT_LAT) begin
        fail($sformatf("alert still low %0d cycles after the host ACT", lat));
        hot_pending = 1'b0;
      end
    end

    // Alert must hold while the model has a hot row, and for the hold time
    if (dut_alert && !alert_hist[1]) alert_rise_at = cyc - 1;
    if (!dut_alert && alert_hist[1]) begin
      if (cyc - 1 - alert_rise_at < longint'(reg_mit_hold))
        fail($sformatf("alert held %0d cycles, hold is %0d", cyc - 1 - alert_rise_at, reg_mit_hold
             ));
    end
    if (!dut_alert && model_hot_any()) begin
      logic stale = 1'b0;
      for (int b = 0; b < NB; b++) if (m_hot_bank[b] && cyc - m_changed[b] <= 3) stale = 1'b1;
      if (!stale) fail("alert low while a hot row is tracked");
    end

    // Per-bank status against the model once it has settled
    for (int b = 0; b < NB; b++) begin
      int best;
      if (in_slot[b] || cyc - m_changed[b] <= 4) continue;
      if (cyc - m_changed[b] != 5 && (cyc % 64) != b) continue;
      best = m_best(b);
      if (mit_pending[b] !== m_any_hot(b))
        fail($sformatf("pending of bank %0d is %0b, model %0b", b, mit_pending[b], m_any_hot(b)));
      if (mit_any[b] !== (best >= 0)) fail($sformatf("any of bank %0d is %0b", b, mit_any[b]));
      if (mit_proact[b] !== (best >= 0 && m_cnt[b][best] >= pro_int()))
        fail($sformatf("proact of bank %0d is %0b", b, mit_proact[b]));
      check_entries(b);
    end

    // Step ends
    for (int b = 0; b < NB; b++) begin
      if (!in_slot[b]) continue;
      if (mit_step_busy[b]) busy_seen[b] = 1'b1;
      else if (cyc - 1 > slot_go[b]) begin
        if (!busy_seen[b]) fail($sformatf("bank %0d step never busy", b));
        if (exp_step[b] && !got_reset[b])
          fail($sformatf("bank %0d step ended without the counter reset", b));
        if (!exp_step[b] && got_vict[b].size() != 0)
          fail($sformatf("bank %0d ran a step the model did not expect", b));
        if (exp_step[b] && cyc - last_b_pre[b] != UOD_ARR_TRP)
          fail($sformatf(
               "bank %0d busy fell %0d cycles after the last PRE grant", b, cyc - last_b_pre[b]));
        if (b_open[b]) fail($sformatf("bank %0d left open", b));
        in_slot[b] = 1'b0;
        if (exp_step[b]) steps_done++;
      end
    end

    // Lane B: the operation granted in the last cycle
    arr_b_valid <= 1'b0;
    if (mit_lb_req && ref_lb_mit_gnt) begin
      arr_b_valid <= 1'b1;
      arr_b_op    <= mit_lb_op;
      arr_b_bank  <= mit_lb_bank;
      arr_b_prow  <= mit_lb_prow;
      lane_b_op(int'(mit_lb_bank), mit_lb_op, mit_lb_prow, mit_lb_reset);
    end

    // Lane A: the host command of four cycles ago
    arr_a_valid <= lane_a_v[UOD_ROWA_OFS-1];
    arr_a_op    <= UOD_AOP_ACT;
    arr_a_bank  <= 5'(lane_a_bank[UOD_ROWA_OFS-1]);
    arr_a_prow  <= lane_a_row[UOD_ROWA_OFS-1];
    if (late_go_armed && lane_a_v[UOD_ROWA_OFS-1] &&
        lane_a_bank[UOD_ROWA_OFS-1] == late_go.bank) begin
      late_go_armed = 1'b0;
      late_go_stage = 1;
    end

    // Counter updates for the ACTs of two cycles back
    act_a_upd_valid <= 1'b0;
    act_b_upd_valid <= 1'b0;
    act_b_upd_reset <= 1'b0;
    if (a_pipe[1].valid) counter_update(a_pipe[1], 1'b0);
    if (b_pipe[1].valid) counter_update(b_pipe[1], 1'b1);

    // Lookups of this cycle's ACTs, after this cycle's updates
    a_pipe[1] = a_pipe[0];
    b_pipe[1] = b_pipe[0];
    a_pipe[0].valid = 1'b0;
    b_pipe[0].valid = 1'b0;
    if (lane_a_v[UOD_ROWA_OFS-1]) begin
      int bank = lane_a_bank[UOD_ROWA_OFS-1];
      logic [17:0] prow = lane_a_row[UOD_ROWA_OFS-1];
      a_pipe[0] = lookup(bank, prow, 1'b0, cyc - UOD_ROWA_OFS);
      count_act(bank, prow, 1'b0);

      // Back-off: the alert the host saw in the cycle before its command
      if (alert_hist[UOD_ROWA_OFS] && !alert_hist[UOD_ROWA_OFS+1])
        for (int b = 0; b < NB; b++) exp_bo[b] = 0;
      if (alert_hist[UOD_ROWA_OFS]) begin
        exp_viol = exp_bo[bank] >= int'(reg_mit_bolim);
        exp_viol_bank = bank;
        exp_bo[bank]++;
      end
    end else if (alert_hist[UOD_ROWA_OFS] && !alert_hist[UOD_ROWA_OFS+1]) begin
      for (int b = 0; b < NB; b++) exp_bo[b] = 0;
    end
    if (mit_lb_req && ref_lb_mit_gnt && mit_lb_op == UOD_AOP_ACT) begin
      b_pipe[0] = lookup(int'(mit_lb_bank), mit_lb_prow, mit_lb_reset, -1);
      count_act(int'(mit_lb_bank), mit_lb_prow, mit_lb_reset);
    end

    // Closes and the drop clear, which meet the drops of lost NRR rows of
    // the same cycle below
    ref_nrr_close   <= '0;
    reg_mit_nrr_clr <= 1'b0;
    close_drops = '0;
    close_clear = 1'b0;
    if (close_req != '0 || clear_req) begin
      for (int b = 0; b < NB; b++) if (close_req[b] && m_park(b)) close_drops[b] = 1'b1;
      close_clear = clear_req;
      ref_nrr_close   <= close_req;
      reg_mit_nrr_clr <= clear_req;
      close_req = '0;
      clear_req = 1'b0;
    end

    // Step starts, an NRR's with its row in the same cycle
    ref_mit_go <= 1'b0;
    row_nrr_valid_p4 <= 1'b0;
    row_nrr_lost_p4 <= 1'b0;
    row_nrr_loaded = 1'b0;
    if (late_go_stage == 3) begin
      start_step(late_go.bank, late_go.kind);
      late_go_stage = 0;
    end
    if (late_go_stage == 1) begin
      late_go_stage = 2;
    end else if (late_go_stage == 2) begin
      issue_go(late_go);
      late_go_stage = 3;
    end else if (go_q.size() != 0) begin
      go_t go = go_q[0];
      if (!in_slot[go.bank] && cyc - host_last[go.bank] >= SLOT_GAP) begin
        void'(go_q.pop_front());
        issue_go(go);
        start_step(go.bank, go.kind);
      end
    end else if (rfm_auto || ref_rate != 0) begin
      for (int k = 0; k < NB; k++) begin
        int b = (int'(cyc) + k) % NB;
        logic want_rfm = rfm_auto && dut_alert && mit_pending[b];
        logic want_ref = ref_rate != 0 && ($urandom % 1000) < ref_rate &&
            (mit_pending[b] || mit_proact[b]);
        if (in_slot[b] || cyc - host_last[b] < SLOT_GAP) continue;
        if (want_rfm || want_ref) begin
          logic [2:0] kind = want_rfm ? UOD_MJOB_RFM :
              (mit_pending[b] ? UOD_MJOB_PENDING : UOD_MJOB_PROACT);
          ref_mit_go      <= 1'b1;
          ref_mit_go_bank <= 5'(b);
          ref_mit_go_kind <= kind;
          in_slot[b]   = 1'b1;
          busy_seen[b] = 1'b0;
          slot_go[b]   = cyc;
          start_step(b, kind);
          break;
        end
      end
    end

    // NRR rows without a step start
    if (nrr_load_q.size() != 0 && !row_nrr_loaded) nrr_load(nrr_load_q.pop_front());
    if (close_drops != '0 || close_clear || lost_drops != '0)
      m_drop_update(close_drops | lost_drops, close_clear);
    lost_drops = '0;

    // Host: one ACT a cycle, compliant with the back-off rule it can see
    host_alert = dut_alert;
    if (host_alert && !host_alert_prev) for (int b = 0; b < NB; b++) host_bo[b] = 0;
    host_alert_prev = host_alert;
    for (int i = UOD_ROWA_OFS; i > 0; i--) begin
      lane_a_v[i]    = lane_a_v[i-1];
      lane_a_bank[i] = lane_a_bank[i-1];
      lane_a_row[i]  = lane_a_row[i-1];
    end
    lane_a_v[0] = 1'b0;
    pick = -1;
    for (int k = 0; k < NB; k++) begin
      int   b = (host_rr + k) % NB;
      logic budget_ok;
      if (host_q[b].size() == 0 || in_slot[b] || cyc - host_last[b] < HOST_TRC) continue;
      if (go_q.size() != 0 && go_q[0].bank == b) continue;
      budget_ok = !host_alert || host_bo[b] < int'(reg_mit_bolim) || !compliant ||
          host_force_q[b][0];
      if (!budget_ok) continue;
      pick = b;
      break;
    end
    if (pick >= 0) begin
      lane_a_v[0]    = 1'b1;
      lane_a_bank[0] = pick;
      lane_a_row[0]  = host_q[pick].pop_front();
      void'(host_force_q[pick].pop_front());
      host_last[pick] = cyc;
      if (host_alert) host_bo[pick]++;
      host_rr = pick + 1;
    end

    gnt_en <= ($urandom % 100) < gnt_rate;
  endtask

  // ==========================================================================
  // Test tasks
  // ==========================================================================

  task automatic do_reset(int thr, logic radius2, int pthr = 0, int hold = 64, logic unit = 1'b0);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    temp_real = unit;
    reg_temp_scale = '1;
    engine_reset();
    reg_mit_thr     <= 11'(thr);
    reg_mit_radius2 <= radius2;
    reg_mit_pthr    <= 11'(pthr == 0 ? thr - 40 : pthr);
    reg_mit_hold    <= 16'(hold);
    reg_mit_bolim   <= 8'd8;
    compliant = 1'b1;
    rfm_auto  = 1'b1;
    ref_rate  = 0;
    gnt_rate  = 70;
    arr_a_valid <= 1'b0;
    arr_b_valid <= 1'b0;
    act_a_upd_valid <= 1'b0;
    act_b_upd_valid <= 1'b0;
    ref_mit_go <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
  endtask

  task automatic preload(int bank, logic [17:0] prow, int count);
    field[row_key(bank, prow)] = count;
    true_cnt[row_key(bank, prow)] = count;
  endtask

  task automatic act(int bank, logic [17:0] prow, logic force_it = 1'b0);
    host_q[bank].push_back(prow);
    host_force_q[bank].push_back(force_it);
  endtask

  function automatic logic host_idle();
    for (int b = 0; b < NB; b++) if (host_q[b].size() != 0) return 1'b0;
    for (int i = 0; i <= UOD_ROWA_OFS; i++) if (lane_a_v[i]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic logic steps_idle();
    for (int b = 0; b < NB; b++) if (in_slot[b]) return 1'b0;
    return go_q.size() == 0;
  endfunction

  task automatic wait_host();
    while (!host_idle()) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  task automatic wait_quiet();
    wait_host();
    while (!steps_idle() || alert || model_hot_any()) @(posedge clk);
    repeat (8) @(posedge clk);
  endtask

  task automatic step(int bank, logic [2:0] kind = UOD_MJOB_RFM);
    go_t go;
    go.bank = bank;
    go.kind = kind;
    go.load = 1'b0;
    go.row  = '0;
    go_q.push_back(go);
    while (go_q.size() != 0) @(posedge clk);
    while (in_slot[bank]) @(posedge clk);
  endtask

  task automatic expect_track(int bank, logic [17:0] prow, logic hit, string what);
    if ((m_find(bank, prow) >= 0) != hit)
      fail($sformatf(
           "%s: bank %0d row %05h tracked %0b, rule says %0b",
           what,
           bank,
           prow,
           m_find(
               bank, prow
           ) >= 0,
           hit
           ));
  endtask

  task automatic report(string name);
    $display("METRIC max_over_T %0d test=%s", max_over, name);
    $display("METRIC alert_latency_max %0d test=%s", alert_lat_max, name);
    if (mit_ovf_flag) fail("overflow flag set");
  endtask

  task automatic begin_test(string name);
    test_name = name;
    max_over = -1000000;
    alert_lat_max = -1;
    $display("---- %s", name);
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  // Replacement: lowest cold entry goes, hot entries stay, list takes hot rows
  task automatic t_replace();
    int thr = 200;
    begin_test("replace");
    do_reset(thr, 1'b1);
    rfm_auto = 1'b0;
    for (int i = 0; i < 12; i++) begin
      preload(3, 18'(100 + 4 * i), 20 + i);
      act(3, 18'(100 + 4 * i));
    end
    wait_host();
    for (int i = 0; i < 12; i++) expect_track(3, 18'(100 + 4 * i), 1'b1, "fill");
    preload(3, 18'(200), 5);
    act(3, 18'(200));
    wait_host();
    expect_track(3, 18'(200), 1'b0, "lower row not inserted");
    preload(3, 18'(204), 40);
    act(3, 18'(204));
    wait_host();
    expect_track(3, 18'(204), 1'b1, "higher row inserted");
    expect_track(3, 18'(100), 1'b0, "lowest entry replaced");
    act(3, 18'(104));
    wait_host();
    expect_track(3, 18'(104), 1'b1, "update keeps entry");
    for (int i = 1; i < 12; i++) begin
      preload(3, 18'(300 + 4 * i), thr - 5);
      act(3, 18'(300 + 4 * i));
    end
    compliant = 1'b0;
    wait_host();
    for (int i = 1; i < 12; i++) expect_track(3, 18'(300 + 4 * i), 1'b1, "hot inserted");
    preload(3, 18'(400), thr - 5);
    act(3, 18'(400));
    wait_host();
    expect_track(3, 18'(400), 1'b1, "hot row into list");
    preload(3, 18'(408), thr - 5);
    act(3, 18'(408));
    wait_host();
    expect_track(3, 18'(408), 1'b1, "hot row into the pending list");
    if (m_find(3, 18'(408)) < TAB_N) fail("hot row with a full table not in the pending list");
    preload(3, 18'(404), 150);
    act(3, 18'(404));
    wait_host();
    expect_track(3, 18'(404), 1'b0, "cold row with no cold slot");
    rfm_auto  = 1'b1;
    compliant = 1'b1;
    wait_quiet();
    report("replace");
  endtask

  // Alert latency and hold
  task automatic t_alert_hold(int hold);
    int thr = 120;
    begin_test($sformatf("alert_hold_%0d", hold));
    do_reset(thr, 1'b0, 0, hold);
    preload(7, 18'd5000, thr - 3);
    act(7, 18'd5000);
    wait_quiet();
    preload(12, spare(4), thr - 3);
    act(12, spare(4));
    wait_quiet();
    if (steps_done == 0) fail("no step ran");
    report($sformatf("alert_hold_%0d", hold));
  endtask

  // Back-off at the limit and one past it, on two banks at once
  task automatic t_backoff();
    int thr = 150;
    begin_test("backoff");
    do_reset(thr, 1'b1, 0, 2000);
    rfm_auto  = 1'b0;
    compliant = 1'b0;
    preload(5, 18'd700, thr - 5);
    preload(9, 18'd710, thr - 5);
    act(5, 18'd700);
    act(9, 18'd710);
    wait_host();
    while (!alert) @(posedge clk);
    for (int i = 0; i < 8; i++) begin
      act(5, 18'(800 + i));
      act(9, 18'(900 + i));
    end
    wait_host();
    if (mit_ovf_flag) fail("overflow");
    if (viol_count[5] != 0 || viol_count[9] != 0) fail("back-off flagged within the limit");
    act(5, 18'd820);
    act(9, 18'd920);
    act(9, 18'd921);
    wait_host();
    repeat (4) @(posedge clk);
    if (viol_count[5] != 1 || viol_count[9] != 2)
      fail($sformatf("back-off pulses %0d and %0d, expected 1 and 2", viol_count[5], viol_count[9]
           ));
    rfm_auto  = 1'b1;
    compliant = 1'b1;
    wait_quiet();
    preload(9, 18'd950, thr - 5);
    act(9, 18'd950);
    wait_host();
    for (int i = 0; i < 8; i++) act(9, 18'(960 + i));
    wait_quiet();
    if (viol_count[9] != 2) fail("back-off count not restarted at the alert rise");
    report("backoff");
  endtask

  // One refresh on each victim within the region, and the aggressor at 1
  task automatic check_victims(int bank, logic [17:0] prow, logic radius2, int count);
    for (int d = -2; d <= 2; d++) begin
      int want;
      if (d == 0 || !nbr_ok(prow, d)) continue;
      want = (!radius2 && (d == -2 || d == 2)) ? count : count + 1;
      if (get_field(bank, nbr_row(prow, d)) != want)
        fail($sformatf(
             "victim %05h of %05h has count %0d, expected %0d",
             nbr_row(
                 prow, d
             ),
             prow,
             get_field(
                 bank, nbr_row(prow, d)
             ),
             want
             ));
    end
    if (get_field(bank, prow) != 1) fail($sformatf("aggressor %05h not reset to 1", prow));
  endtask

  // Victim refreshes at region edges, counted on the victims
  task automatic t_victims(logic radius2);
    int thr = 100;
    logic [17:0] rows[$];
    begin_test($sformatf("victims_r%0d", radius2 ? 2 : 1));
    do_reset(thr, radius2);
    rows = '{18'd0, 18'd1, 18'(LAST_NORMAL), 18'd5000, spare(0), spare(1), spare(11), spare(6)};
    foreach (rows[i]) begin
      int b = i + 1;
      for (int d = -2; d <= 2; d++) if (nbr_ok(rows[i], d)) preload(b, nbr_row(rows[i], d), 50);
      preload(b, rows[i], thr - 6);
      act(b, rows[i]);
    end
    wait_host();
    foreach (rows[i]) step(i + 1, UOD_MJOB_RFM);
    foreach (rows[i]) begin
      check_victims(i + 1, rows[i], radius2, 50);
    end
    wait_quiet();
    report($sformatf("victims_r%0d", radius2 ? 2 : 1));
  endtask

  // Second review case 1: proactive step pushes a neighbour to the threshold
  task automatic t_case1();
    int thr = 300;
    int ti;
    begin_test("case1_proactive");
    do_reset(thr, 1'b0, thr - 3);
    ti = thr_int();
    rfm_auto = 1'b0;
    preload(4, 18'd1000, ti - 2);
    preload(4, 18'd1001, ti - 1);
    act(4, 18'd1000);
    wait_host();
    if (alert) fail("alert before the proactive step");
    step(4, UOD_MJOB_PROACT);
    repeat (4) @(posedge clk);
    if (!alert) fail("alert low after a victim reached the threshold");
    for (int i = 0; i < 8; i++) act(4, 18'd1001);
    wait_host();
    rfm_auto = 1'b1;
    for (int i = 0; i < 4; i++) act(4, 18'd1001);
    wait_quiet();
    report("case1_proactive");
  endtask

  // Second review case 2: victim refreshes plus the back-off ACTs
  task automatic t_case2();
    int thr = 300;
    int ti;
    begin_test("case2_radius2_chain");
    do_reset(thr, 1'b1);
    ti = thr_int();
    rfm_auto = 1'b0;
    for (int r = 0; r < 3; r++) preload(6, 18'(2000 + r), ti - 1);
    act(6, 18'd2000);
    wait_host();
    step(6);
    step(6);
    for (int i = 0; i < 8; i++) act(6, 18'd2002);
    wait_host();
    rfm_auto = 1'b1;
    for (int i = 0; i < 4; i++) act(6, 18'd2002);
    wait_quiet();
    report("case2_radius2_chain");
  endtask

  // Second review case 5: a crafted region that overflowed a six-entry list
  task automatic t_case5();
    int thr = 300;
    int ti;
    int base = 3000;
    begin_test("case5_list_overflow");
    do_reset(thr, 1'b1);
    ti = thr_int();
    rfm_auto = 1'b0;
    for (int r = -2; r <= 6; r++) preload(8, 18'(base + r), ti - 1);
    preload(8, 18'(base + 7), ti - 2);
    preload(8, 18'(base + 8), ti - 1);
    preload(8, 18'(base + 10), ti - 1);
    act(8, 18'(base));
    wait_host();
    act(8, 18'(base));
    act(8, 18'(base + 2));
    wait_host();
    step(8);
    for (int i = 0; i < 2; i++) begin
      act(8, 18'(base + 4));
      act(8, 18'(base + 6));
      act(8, 18'(base + 8));
    end
    wait_host();
    for (int i = 0; i < 4; i++) step(8);
    rfm_auto = 1'b1;
    wait_quiet();
    for (int i = 0; i < 10; i++) act(8, 18'(base + 10));
    wait_quiet();
    report("case5_list_overflow");
  endtask

  // DR-2: four seeds pushed above the threshold in a region one below it
  task automatic t_dr2_seeds();
    int thr = 400;
    int ti;
    begin_test("dr2_four_seeds");
    do_reset(thr, 1'b1);
    ti = thr_int();
    for (int bank = 0; bank < NB; bank += 5) begin
      for (int r = 0; r < 60; r++) preload(bank, 18'(6000 + r), ti - 1);
      for (int s = 0; s < 4; s++) begin
        act(bank, 18'(6010 + 12 * s));
        act(bank, 18'(6010 + 12 * s));
      end
    end
    wait_quiet();
    report("dr2_four_seeds");
  endtask

  // DR-2: a whole region one below the threshold and a single trigger
  task automatic t_dr2_region();
    int thr = 400;
    int ti;
    begin_test("dr2_region");
    do_reset(thr, 1'b1);
    ti = thr_int();
    for (int i = 0; i < UOD_NUM_SPARES; i++) preload(2, spare(i), ti - 1);
    act(2, spare(5));
    for (int r = 0; r < 80; r++) preload(11, 18'(9000 + r), ti - 1);
    act(11, 18'd9040);
    for (int i = 0; i < 8; i++) act(11, 18'(9000 + 10 * i));
    wait_quiet();
    report("dr2_region");
  endtask

  // Randomized adversarial episodes on many banks, both radii
  task automatic t_adversarial(int episodes);
    begin_test("adversarial");
    for (int ep = 0; ep < episodes; ep++) begin
      logic radius2 = ($urandom % 2) == 1;
      int   thr = 200 + $urandom % 200;
      int   ti;
      do_reset(thr, radius2, thr - 20 - $urandom % 40);
      ti = thr_int();
      ref_rate = $urandom % 30;
      for (int bank = 0; bank < NB; bank++) begin
        int base = 1000 + $urandom % 100000;
        int len = 20 + $urandom % 40;
        int period = 1 + $urandom % 5;
        int pattern[8];
        if (($urandom % 3) == 0) continue;
        for (int k = 0; k < 8; k++) pattern[k] = ti - 1 - (($urandom % 3 == 0) ? $urandom % 5 : 0);
        for (int r = 0; r < len; r++) preload(bank, 18'(base + r), pattern[r%period]);
        for (int k = 0; k < 9; k++) begin
          int r = base + $urandom % len;
          act(bank, 18'(r));
          if (($urandom % 2) == 0) act(bank, 18'(r));
        end
      end
      wait_quiet();
    end
    report("adversarial");
  endtask

  // Many-sided hammering on all 32 banks with the host obeying the alert
  task automatic t_hammer32();
    int   alerts = 0;
    logic alert_prev = 1'b0;
    begin_test("hammer32");
    do_reset(150, 1'b1, 140);
    ref_rate = 3;
    for (int bank = 0; bank < NB; bank++)
      for (int r = 0; r < 8; r++) preload(bank, 18'(500 + 64 * bank + r), 125 + $urandom % 20);
    for (int round = 0; round < 40; round++) begin
      for (int bank = 0; bank < NB; bank++) begin
        int base = 500 + 64 * bank;
        for (int s = 0; s < 4; s++) act(bank, 18'(base + 2 * s + (round % 2)));
      end
      while (!host_idle()) begin
        @(posedge clk);
        if (alert && !alert_prev) alerts++;
        alert_prev = alert;
      end
    end
    wait_quiet();
    if (steps_done == 0) fail("no step ran");
    if (alerts == 0) fail("hammering never raised the alert");
    $display("hammer32: %0d alert periods, %0d steps", alerts, steps_done);
    report("hammer32");
  endtask

  // Radius 1 adversarial run with random lane B back-pressure
  task automatic t_radius1_random();
    begin_test("radius1_random");
    do_reset(250, 1'b0, 230);
    ref_rate = 10;
    gnt_rate = 30;
    for (int bank = 0; bank < NB; bank += 2) begin
      int base = 20000 + 100 * bank;
      for (int r = 0; r < 30; r++) preload(bank, 18'(base + r), thr_int() - 1 - ($urandom % 2));
      for (int k = 0; k < 9; k++) act(bank, 18'(base + $urandom % 30));
    end
    wait_quiet();
    report("radius1_random");
  endtask

  // A lower threshold in force makes the tracked rows at or above it hot at
  // once. With the value decided in cycle d, the threshold and the entries'
  // hot flags change at the end of d, and the alert and the bank's pending
  // bit are high in cycle d+2, with no ACT to the rows.
  task automatic t_lowering();
    int thr = 300;
    int low = 160;
    begin_test("lowering");
    do_reset(thr, 1'b1);
    rfm_auto = 1'b0;
    preload(6, 18'd2000, 150);
    preload(6, 18'd2001, 160);
    preload(6, 18'd2002, 100);
    act(6, 18'd2000);
    act(6, 18'd2001);
    act(6, 18'd2002);
    wait_quiet();
    if (alert || mit_pending != '0) fail("alert or pending work before the lowering");

    // Lower away from the cycles in which the engine compares bank 6 with the
    // model, so that the compare never falls in the cycles of the change
    while (cyc % 64 < 16 || cyc % 64 > 40) @(posedge clk);
    reg_mit_thr <= 11'(low);
    @(posedge clk);
    #1;
    if (int'(temp_hot_thr) != hot_of(11'(low), 1'b1))
      fail($sformatf("hot threshold %0d in cycle d+1", temp_hot_thr));
    if (mit_pending[6] || alert) fail("pending work or alert in cycle d+1");
    @(posedge clk);
    #1;
    if (!alert) fail("alert low in cycle d+2");
    if (mit_pending != 32'd1 << 6) fail($sformatf("pending banks %08h in cycle d+2", mit_pending));

    // The pending step takes the row above the new threshold
    step(6, UOD_MJOB_PENDING);
    wait_quiet();
    if (get_field(6, 18'd2001) != 1) fail("row above the new threshold not mitigated");
    if (get_field(6, 18'd2000) != 152) fail("row 2000 is not at its count plus one refresh");
    report("lowering");
  endtask

  // A lower hot threshold comes into force one cycle before, in or one cycle
  // after the count update of a lane A ACT that inserts a new row into a
  // table of 12 cold rows. The lowering makes all 12 rows hot, and the new
  // row is hot under the lower threshold only. When the lower value is in
  // force at the update, the table has no cold entry, so the new row takes a
  // list entry and the 12 rows stay. One cycle later, the insertion is an
  // ordinary one under the old value and replaces the lowest row.
  task automatic t_lowering_insert();
    int          thr = 300;
    int          low = 150;
    int          bank = 6;
    logic [17:0] new_row = 18'd3000;
    begin_test("lowering_insert");
    for (int offset = -1; offset <= 1; offset++) begin
      logic lowered_first = offset <= 0;
      int   slot;
      int   built;
      do_reset(thr, 1'b1);
      rfm_auto = 1'b0;
      for (int i = 0; i < TAB_N; i++) begin
        preload(bank, 18'(2000 + 8 * i), 150 + i);
        act(bank, 18'(2000 + 8 * i));
      end
      preload(bank, new_row, 199);
      act(bank, new_row);

      // Lower the threshold relative to the new row's ACT on lane A (cycle a),
      // whose count update falls in cycle a+2
      do begin
        @(posedge clk);
        #1;
      end while (!(arr_a_valid && int'(arr_a_bank) == bank && arr_a_prow == new_row));
      repeat (offset + 1) @(posedge clk);
      reg_mit_thr <= 11'(low);
      m_changed[bank] = cyc;
      wait_host();
      repeat (8) @(posedge clk);

      built = int'(thr_change_at - a_upd_at[row_key(bank, new_row)]);
      if (built != offset)
        fail($sformatf("lowering in force %0d cycles from the update, %0d meant", built, offset));

      // Rows held afterwards, by the insertion rules
      for (int i = 0; i < TAB_N; i++) begin
        logic [17:0] row = 18'(2000 + 8 * i);
        logic keep = lowered_first || i != 0;
        if ((dut_find(bank, row) >= 0) != keep)
          fail($sformatf(
               "offset %0d: row %05h at count %0d tracked %0b, rule says %0b",
               offset,
               row,
               151 + i,
               dut_find(
                   bank, row
               ) >= 0,
               keep
               ));
      end
      slot = dut_find(bank, new_row);
      if (slot < 0) fail($sformatf("offset %0d: new row not tracked", offset));
      else if ((slot >= TAB_N) != lowered_first)
        fail($sformatf("offset %0d: new row in entry %0d", offset, slot));
      if (mit_ovf_cnt != 16'd0)
        fail($sformatf("offset %0d: overflow count %0d", offset, mit_ovf_cnt));
      if (!alert || mit_pending != 32'd1 << bank)
        fail($sformatf("offset %0d: alert %0b, pending banks %08h", offset, alert, mit_pending));

      // Pending steps take the hot rows, highest count first
      for (int i = 0; i <= TAB_N; i++) step(bank, UOD_MJOB_PENDING);
      if (get_field(bank, new_row) != 1)
        fail($sformatf("offset %0d: new row not mitigated", offset));
      for (int i = 0; i < TAB_N; i++) begin
        int want = (lowered_first || i != 0) ? 1 : 151;
        if (get_field(bank, 18'(2000 + 8 * i)) != want)
          fail($sformatf(
               "offset %0d: row %05h at %0d after the steps, expected %0d",
               offset,
               18'(2000 + 8 * i),
               get_field(
                   bank, 18'(2000 + 8 * i)
               ),
               want
               ));
      end
    end
    report("lowering_insert");
  endtask

  // A rise of the hot threshold meets a count update that makes a row hot.
  // The temperature unit runs in the bench, with TEMP_SCALE0 lowered from 15
  // to 11 (H 196 to 146) and written back to 15 so that the rise is decided
  // in cycle d, and the row's update, from 149 to 150, falls in cycle
  // d + offset. The row is hot under 146 only. At an offset of 0 or less the
  // update is at or before the decision, so the rise waits for the episode,
  // the row is mitigated and the rise is in force after the first quiet
  // cycle. At a positive offset the rise is in force first and the row stays
  // cold. The update is that of a host ACT on lane A, then that of a victim
  // refresh of a proactive step on lane B. The monitor of the change rule
  // runs in every cycle.
  localparam int RISE_SPAN = 3;
  localparam int RISE_POLL_TO_UPDATE = 6;
  localparam int RISE_WRITE_TO_DECISION = 3;

  // Reset with the temperature unit, the lower set in force and the monitor on
  task automatic rise_start(string where, output int h_high, output int h_low);
    do_reset(200, 1'b1, 150, 64, 1'b1);
    repeat (10) @(posedge clk);
    h_high = int'(temp_hot_thr);
    reg_temp_scale[3:0] = 4'd11;
    repeat (10) @(posedge clk);
    h_low = int'(temp_hot_thr);
    if (h_high != 196 || h_low != 146)
      fail($sformatf("%s: hot threshold %0d and %0d, expected 196 and 146", where, h_high, h_low));
    rise_wait_at  = -1;
    rise_force_at = -1;
    rise_quiet_at = -1;
    rise_watch    = 1'b1;
  endtask

  task automatic rise_next_cycles(int n);
    repeat (n) begin
      @(posedge clk);
      #1;
    end
  endtask

  // After the episode: the offset built, the threshold, the row and the
  // alert. The update is the row's last on lane A, or its first on lane B
  // since the round began.
  task automatic rise_end(string where, int offset, int bank, logic [17:0] row, logic lane_b,
                          int alerts, int h_high, logic calibrate = 1'b0);
    logic mitigated;
    int   built;
    wait_quiet();
    repeat (8) @(posedge clk);
    rise_watch = 1'b0;
    if (calibrate) return;
    built = int'((lane_b ? b_first_at[row_key(bank, row)] : a_upd_at[row_key(bank, row)]) -
                 rise_wait_at);
    if (built != offset)
      fail($sformatf("%s: update %0d cycles from the decision, %0d meant", where, built, offset));
    if (int'(temp_hot_thr) != h_high)
      fail($sformatf("%s: hot threshold %0d after the episode, expected %0d", where, temp_hot_thr,
                     h_high));
    // A mitigated row was reset to 1 and may since have had a victim
    // refresh from an RFM step on one of its own victims
    mitigated = get_field(bank, row) < 149;
    if (mitigated != (offset <= 0))
      fail($sformatf("%s: row at %0d after the episode, %s", where, get_field(bank, row),
                     offset <= 0 ? "not mitigated" : "mitigated"));
    if ((rise_alerts != alerts) != (offset <= 0))
      fail($sformatf("%s: %0d alerts", where, rise_alerts - alerts));
    $display("%s: rise decided in cycle %0d, first quiet cycle %0d, in force from %0d,", where,
             rise_wait_at, rise_quiet_at, rise_force_at, " row at %0d, %0d alerts",
             get_field(bank, row), rise_alerts - alerts);
  endtask

  task automatic t_rise_hot_update();
    int          bank = 5;
    logic [17:0] row = 18'd3000;
    logic [17:0] victim = 18'd3001;
    int          h_high;
    int          h_low;
    int          go_to_update = -1;
    begin_test("rise_hot_update");

    // Lane A. Counted by mon_cycle after an edge, the update of a row that
    // has just left the host queue falls 6 cycles later, and a register
    // written then is decided 3 cycles later (in cycle c + 2 of the design
    // document, section 1). The offset built is measured at the end.
    for (int offset = -RISE_SPAN; offset <= RISE_SPAN; offset++) begin
      string where = $sformatf("lane A, offset %0d", offset);
      int    alerts;
      rise_start(where, h_high, h_low);
      alerts = rise_alerts;
      preload(bank, row, 149);
      act(bank, row);
      do rise_next_cycles(1); while (host_q[bank].size() != 0);
      rise_next_cycles(RISE_POLL_TO_UPDATE - RISE_WRITE_TO_DECISION - offset);
      reg_temp_scale[3:0] = 4'd15;
      rise_end(where, offset, bank, row, 1'b0, alerts, h_high);
    end

    // Lane B. The aggressor at 120 is cold and at or above P (112), so a
    // proactive step runs on it, with every lane B request granted at once.
    // Its victim at distance +1 goes from 149 to 150. The cycles from the go
    // to that update are measured in a first round without a rise.
    for (int offset = -RISE_SPAN - 1; offset <= RISE_SPAN; offset++) begin
      logic   calibrate = offset < -RISE_SPAN;
      string  where = calibrate ? "lane B, no rise" : $sformatf("lane B, offset %0d", offset);
      int     alerts;
      longint go_at;
      go_t    go;
      rise_start(where, h_high, h_low);
      gnt_rate = 100;
      alerts = rise_alerts;
      preload(bank, row, 119);
      act(bank, row);
      wait_host();
      preload(bank, victim, 149);
      b_first_at.delete(row_key(bank, victim));
      go.bank = bank;
      go.kind = UOD_MJOB_PROACT;
      go.load = 1'b0;
      go.row  = '0;
      go_q.push_back(go);
      do rise_next_cycles(1); while (!in_slot[bank]);
      go_at = mon_cycle;
      if (!calibrate) begin
        rise_next_cycles(go_to_update - RISE_WRITE_TO_DECISION - offset);
        reg_temp_scale[3:0] = 4'd15;
      end
      while (!b_first_at.exists(row_key(bank, victim))) @(posedge clk);
      if (calibrate) go_to_update = int'(b_first_at[row_key(bank, victim)] - go_at);
      rise_end(where, offset, bank, victim, 1'b1, alerts, h_high, calibrate);
      if (calibrate) $display("%s: update of the victim %0d cycles after the go", where, go_to_update);
    end
    do_reset(200, 1'b1);
    report("rise_hot_update");
  endtask

  // ==========================================================================
  // Neighbor refresh tests
  // ==========================================================================

  // NRR row from row mapping, lost when its lookup found the bank's table
  // uncorrectable
  function automatic go_t nrr_request(int bank, logic [17:0] prow, bit lost);
    go_t go;
    go.bank = bank;
    go.kind = UOD_MJOB_NRR;
    go.load = 1'b1;
    go.row  = prow;
    go.lost = lost;
    return go;
  endfunction

  // NRR step start with its row from row mapping in the same cycle
  task automatic nrr(int bank, logic [17:0] prow, bit lost = 1'b0);
    go_q.push_back(nrr_request(bank, prow, lost));
    while (go_q.size() != 0) @(posedge clk);
    while (in_slot[bank]) @(posedge clk);
  endtask

  // NRR row whose slot has not ended yet
  task automatic nrr_row(int bank, logic [17:0] prow);
    nrr_load_q.push_back(nrr_request(bank, prow, 1'b0));
    while (nrr_load_q.size() != 0) @(posedge clk);
  endtask

  // NRR slots ending without a step, and the drop clear, in one cycle
  task automatic close(logic [31:0] banks, logic clear = 1'b0);
    close_req = banks;
    clear_req = clear;
    @(posedge clk);
    @(posedge clk);
  endtask

  task automatic check_nrr(string what);
    repeat (4) @(posedge clk);
    for (int b = 0; b < NB; b++) begin
      if (mit_held[b] !== m_held[b])
        fail($sformatf("%s: holder of bank %0d is %0b, model %0b", what, b, mit_held[b], m_held[b]));
    end
    if (mit_nrr_drop_flag !== m_drop_flag || int'(mit_nrr_drop_bank) != m_drop_bank)
      fail($sformatf(
           "%s: drop flag %0b bank %0d, model %0b bank %0d",
           what,
           mit_nrr_drop_flag,
           mit_nrr_drop_bank,
           m_drop_flag,
           m_drop_bank
           ));
  endtask

  // Directed steps at both ends of both regions, on tracked and untracked rows
  task automatic t_nrr_directed(logic radius2);
    int thr = 100;
    int directed;
    logic [17:0] rows[$];
    string name = $sformatf("nrr_directed_r%0d", radius2 ? 2 : 1);
    begin_test(name);
    do_reset(thr, radius2);
    rows = '{18'd0, 18'd1, 18'(LAST_NORMAL), 18'(LAST_NORMAL - 1), 18'd5000, spare(0), spare(1),
             spare(11), spare(6)};
    foreach (rows[i]) begin
      int b = i + 1;
      for (int d = -2; d <= 2; d++) if (nbr_ok(rows[i], d)) preload(b, nbr_row(rows[i], d), 50);
      preload(b, rows[i], 60);
      if (i % 2 == 0) act(b, rows[i]);
    end
    wait_host();
    foreach (rows[i]) expect_track(i + 1, rows[i], i % 2 == 0, "aggressor before its NRR");
    directed = m_directed;
    foreach (rows[i]) nrr(i + 1, rows[i]);
    if (m_directed - directed != rows.size()) fail("model ran fewer directed steps than NRRs");
    foreach (rows[i]) begin
      check_victims(i + 1, rows[i], radius2, 50);
      expect_track(i + 1, rows[i], 1'b0, "NRR row entry after its directed step");
    end
    if (mit_pending != '0 || alert) fail("directed steps on cold victims left pending work");
    check_nrr(name);
    wait_quiet();
    report(name);
  endtask

  // A victim one below hot becomes a wave entry, and the NRR row stays at 1
  task automatic t_nrr_wave();
    int thr = 200;
    int ti;
    int i;
    begin_test("nrr_wave");
    do_reset(thr, 1'b1);
    rfm_auto = 1'b0;
    ti = thr_int();
    preload(4, 18'd7001, ti - 1);
    preload(4, 18'd6999, 20);
    preload(4, 18'd7000, 30);
    nrr(4, 18'd7000);
    repeat (4) @(posedge clk);
    if (!alert || !mit_pending[4]) fail("victim at the hot threshold raised no alert or pending work");
    if (get_field(4, 18'd7000) != 1) fail("NRR row counter is not 1");
    i = m_find(4, 18'd7001);
    if (i < 0 || !m_wave[4][i]) fail("victim of the directed step is not a wave entry");
    expect_track(4, 18'd7000, 1'b0, "NRR row after its directed step");

    // The next slot's step takes the wave entry
    step(4, UOD_MJOB_RFM);
    if (get_field(4, 18'd7001) != 1) fail("wave entry not mitigated in the next slot");
    rfm_auto = 1'b1;
    wait_quiet();
    check_nrr("nrr_wave");
    report("nrr_wave");
  endtask

  // NRR with pending work: held, then dropped with a full holder; HELD steps
  // with and without pending work
  task automatic t_nrr_pending();
    int thr = 200;
    int ti;
    begin_test("nrr_pending");
    do_reset(thr, 1'b1);
    rfm_auto = 1'b0;
    ti = thr_int();
    for (int d = -2; d <= 2; d++) preload(6, 18'(4000 + d), 40);

    preload(6, 18'd3000, ti - 1);
    act(6, 18'd3000);
    wait_host();
    nrr(6, 18'd4000);
    if (get_field(6, 18'd3000) != 1) fail("NRR with pending work did not mitigate the hot row");
    if (get_field(6, 18'd4001) != 40) fail("NRR with pending work refreshed its own victims");
    check_nrr("NRR held");
    if (!mit_held[6]) fail("NRR row not held");

    preload(6, 18'd3100, ti - 1);
    act(6, 18'd3100);
    wait_host();
    nrr(6, 18'd4100);
    if (get_field(6, 18'd3100) != 1) fail("second NRR did not mitigate the hot row");
    check_nrr("NRR dropped");
    if (!mit_nrr_drop_flag || mit_nrr_drop_bank != 5'd6) fail("drop not recorded for bank 6");

    // Held step meets pending work: the pending step runs, the holder stays
    preload(6, 18'd3200, ti - 1);
    act(6, 18'd3200);
    wait_host();
    step(6, UOD_MJOB_HELD);
    if (get_field(6, 18'd3200) != 1) fail("held step with pending work did not mitigate");
    if (get_field(6, 18'd4001) != 40) fail("held request ran beside pending work");
    check_nrr("held step with pending work");
    if (!mit_held[6]) fail("holder released by a pending step");

    // Held step on a bank without pending work runs the held row
    step(6, UOD_MJOB_HELD);
    if (get_field(6, 18'd4001) != 41 || get_field(6, 18'd3998) != 41 ||
        get_field(6, 18'd4000) != 1)
      fail("held request not run as a directed step");
    check_nrr("held request released");
    if (mit_held[6]) fail("holder not released");
    reg_mit_nrr_clr <= 1'b0;
    rfm_auto = 1'b1;
    wait_quiet();
    report("nrr_pending");
  endtask

  // Slots closed without a step, drops on two banks at once, and the clear
  // in the cycle of a drop
  task automatic t_nrr_close();
    begin_test("nrr_close");
    do_reset(200, 1'b0);
    rfm_auto = 1'b0;
    nrr_row(9, 18'd500);
    close(32'd1 << 9);
    check_nrr("close parks");
    if (!mit_held[9]) fail("closed NRR row not held");
    nrr_row(9, 18'd600);
    close(32'd1 << 9);
    check_nrr("close drops");
    close('0, 1'b1);
    check_nrr("clear");
    if (mit_nrr_drop_flag || mit_nrr_drop_bank != 5'd0) fail("clear left the flag or bank");

    nrr_row(20, 18'd700);
    nrr_row(4, 18'd710);
    close((32'd1 << 20) | (32'd1 << 4));
    nrr_row(20, 18'd720);
    nrr_row(4, 18'd730);
    close((32'd1 << 20) | (32'd1 << 4));
    check_nrr("two drops in one cycle");
    if (mit_nrr_drop_bank != 5'd4) fail("two drops in one cycle did not record the lower bank");
    nrr_row(9, 18'd620);
    close(32'd1 << 9);
    check_nrr("later drop");
    nrr_row(20, 18'd740);
    close(32'd1 << 20, 1'b1);
    check_nrr("drop in the cycle of the clear");
    if (!mit_nrr_drop_flag || mit_nrr_drop_bank != 5'd20) fail("drop lost to the clear");
    close('0, 1'b1);
    check_nrr("clear after the drop");

    // The held rows run as directed steps, the first held row of each bank
    step(9, UOD_MJOB_HELD);
    step(20, UOD_MJOB_HELD);
    step(4, UOD_MJOB_HELD);
    if (get_field(9, 18'd501) != 1 || get_field(20, 18'd701) != 1 || get_field(4, 18'd711) != 1)
      fail("held rows not refreshed");
    if (get_field(9, 18'd601) != 0 || get_field(20, 18'd721) != 0) fail("dropped row refreshed");
    check_nrr("held rows run");
    rfm_auto = 1'b1;
    wait_quiet();
    report("nrr_close");
  endtask

  // Lost NRR row in the cycle of slot closes and the drop clear
  task automatic nrr_lost_close(int bank, logic [17:0] prow, logic [31:0] banks, logic clear);
    nrr_load_q.push_back(nrr_request(bank, prow, 1'b1));
    close(banks, clear);
  endtask

  // Lost NRR rows: dropped and reported, the holder kept, and the slot runs
  // the pending step or none
  task automatic t_nrr_lost();
    int thr = 200;
    int ti;
    int lost;
    begin_test("nrr_lost");
    do_reset(thr, 1'b1);
    rfm_auto = 1'b0;
    ti = thr_int();
    lost = m_lost;
    for (int d = -2; d <= 2; d++) begin
      preload(7, 18'(2000 + d), 40);
      preload(7, 18'(2100 + d), 40);
      preload(8, 18'(2200 + d), 40);
    end

    // No pending work and an empty holder: no step
    nrr(7, 18'd2000, 1'b1);
    check_nrr("lost NRR in an idle bank");
    if (get_field(
            7, 18'd2001
        ) != 40 || get_field(
            7, 18'd1999
        ) != 40 || get_field(
            7, 18'd2000
        ) != 40)
      fail("lost NRR row ran a directed step");
    if (mit_held[7]) fail("lost NRR row went into the holder");
    if (!mit_nrr_drop_flag || mit_nrr_drop_bank != 5'd7)
      fail("lost NRR row not reported for bank 7");
    close('0, 1'b1);
    check_nrr("clear after a lost NRR");

    // A held request stays held and runs in a later slot
    nrr_row(7, 18'd2100);
    close(32'd1 << 7);
    nrr(7, 18'd2000, 1'b1);
    check_nrr("lost NRR beside a held request");
    if (!mit_held[7]) fail("lost NRR row released the holder");
    if (get_field(7, 18'd2101) != 40) fail("lost NRR slot ran the held request");
    step(7, UOD_MJOB_HELD);
    if (get_field(7, 18'd2101) != 41 || get_field(7, 18'd2099) != 41 || get_field(7, 18'd2100) != 1)
      fail("held request not run after a lost NRR");
    if (get_field(7, 18'd2001) != 40) fail("lost NRR row refreshed by the held step");
    check_nrr("held request after a lost NRR");
    close('0, 1'b1);

    // Pending work: the pending step runs and the holder stays empty
    preload(8, 18'd3000, ti - 1);
    act(8, 18'd3000);
    wait_host();
    nrr(8, 18'd2200, 1'b1);
    if (get_field(8, 18'd3000) != 1) fail("lost NRR slot did not run the pending step");
    if (get_field(8, 18'd2201) != 40) fail("lost NRR slot refreshed the lost row's victims");
    check_nrr("lost NRR with pending work");
    if (mit_held[8]) fail("lost NRR row went into the holder beside pending work");

    // Pending work and a held request: the pending step, the request kept
    nrr_row(8, 18'd2300);
    close(32'd1 << 8);
    preload(8, 18'd3100, ti - 1);
    act(8, 18'd3100);
    wait_host();
    nrr(8, 18'd2200, 1'b1);
    if (get_field(8, 18'd3100) != 1) fail("lost NRR slot did not run the pending step");
    check_nrr("lost NRR with pending work and a held request");
    if (!mit_held[8]) fail("lost NRR row released the holder beside pending work");
    step(8, UOD_MJOB_HELD);
    if (get_field(8, 18'd2301) != 1 || get_field(8, 18'd2300) != 1)
      fail("held request not run after a lost NRR with pending work");
    close('0, 1'b1);

    // A lost row of a lower bank beside a close drop, and a lost row in the
    // cycle of the clear
    nrr_row(20, 18'd700);
    close(32'd1 << 20);
    nrr_row(20, 18'd720);
    nrr_lost_close(4, 18'd710, 32'd1 << 20, 1'b0);
    check_nrr("lost row beside a close drop");
    if (mit_nrr_drop_bank != 5'd4) fail("lost row of the lower bank not recorded first");
    nrr_lost_close(12, 18'd730, '0, 1'b1);
    check_nrr("lost row in the cycle of the clear");
    if (!mit_nrr_drop_flag || mit_nrr_drop_bank != 5'd12) fail("lost row lost to the clear");
    close('0, 1'b1);
    step(20, UOD_MJOB_HELD);
    check_nrr("end of lost rows");

    if (m_lost - lost != 6) fail($sformatf("%0d lost rows, expected 6", m_lost - lost));
    rfm_auto = 1'b1;
    wait_quiet();
    report("nrr_lost");
  endtask

  // Reset with every holder full, NRR rows waiting and the drop flag set
  task automatic t_nrr_reset();
    begin_test("nrr_reset");
    do_reset(200, 1'b1);
    rfm_auto = 1'b0;
    for (int b = 0; b < NB; b++) nrr_row(b, 18'(1000 + 8 * b));
    close('1);
    for (int b = 0; b < NB; b += 3) nrr_row(b, 18'(3000 + 8 * b));
    close(32'd1 << 3);
    check_nrr("before reset");
    if (mit_held != '1 || !mit_nrr_drop_flag) fail("holders or drop flag not set before reset");
    do_reset(200, 1'b1);
    #1;
    if (mit_held != '0 || mit_nrr_drop_flag || mit_nrr_drop_bank != 5'd0)
      fail("reset left a holder or the drop flag");
    check_nrr("after reset");

    // A new NRR meets empty registers and runs as a directed step
    nrr(0, 18'd5000);
    nrr(3, 18'd5100);
    if (get_field(0, 18'd5001) != 1 || get_field(3, 18'd5101) != 1)
      fail("NRR after reset did not run its directed step");
    check_nrr("NRR after reset");
    wait_quiet();
    report("nrr_reset");
  endtask

  // The choice cycles in which a bank's registered pick had not yet seen a
  // hot entry, so that a test can show that it built that cycle
  int stale_choices[NB];

  for (genvar b = 0; b < NB; b++) begin : g_stale_choice
    initial stale_choices[b] = 0;
    always @(posedge clk) begin
      if (u_dut.g_bank[b].u_bank.mit_step_choose && u_dut.g_bank[b].u_bank.mit_hot_any &&
          !u_dut.g_bank[b].u_bank.mit_best_hot)
        stale_choices[b]++;
    end
  end

  // NRR or held step started one cycle after a host ACT that makes a row hot,
  // so that the row turns hot between the go and the choice
  task automatic late_step(int bank, logic [2:0] kind, logic [17:0] hot_row, logic [17:0] nrr_prow);
    late_go.bank  = bank;
    late_go.kind  = kind;
    late_go.load  = kind == UOD_MJOB_NRR;
    late_go.row   = nrr_prow;
    late_go_armed = 1'b1;
    act(bank, hot_row);
    while (late_go_armed || late_go_stage != 0) @(posedge clk);
    while (in_slot[bank]) @(posedge clk);
  endtask

  // A row turns hot in the cycle between an NRR or held step's go and its
  // choice. The bank has pending work when the step is chosen, so the step
  // mitigates the hot row, the NRR row goes to the empty holder and a held
  // request stays held. Bank 7 holds a colder tracked row that the
  // registered pick shows, bank 8 holds no row, and bank 9 holds a request.
  task automatic t_nrr_choice();
    int thr = 200;
    int ti;
    int steps;
    int stale[3];
    logic [17:0] hot_row[3] = '{18'd3000, 18'd3100, 18'd3200};
    logic [17:0] nrr_prow[3] = '{18'd5000, 18'd5100, 18'd5200};
    begin_test("nrr_choice");
    do_reset(thr, 1'b1);
    rfm_auto = 1'b0;
    ti = thr_int();
    for (int i = 0; i < 3; i++) begin
      preload(7 + i, hot_row[i], ti - 1);
      for (int d = -2; d <= 2; d++) preload(7 + i, nrr_prow[i] + 18'(d), 40);
    end
    preload(7, 18'd2000, ti - 46);
    act(7, 18'd2000);
    nrr_row(9, nrr_prow[2]);
    close(32'd1 << 9);
    wait_host();
    repeat (HOST_TRC) @(posedge clk);
    check_nrr("before the steps");
    if (mit_held != 32'd1 << 9) fail("bank 9 holds no request before its held step");

    steps = steps_done;
    for (int i = 0; i < 3; i++) stale[i] = stale_choices[7+i];
    late_step(7, UOD_MJOB_NRR, hot_row[0], nrr_prow[0]);
    late_step(8, UOD_MJOB_NRR, hot_row[1], nrr_prow[1]);
    late_step(9, UOD_MJOB_HELD, hot_row[2], nrr_prow[2]);
    for (int i = 0; i < 3; i++) begin
      if (stale_choices[7+i] - stale[i] != 1)
        fail($sformatf(
             "bank %0d: the pick had not seen the hot row in %0d choices, 1 built",
             7 + i,
             stale_choices[7+i] - stale[i]
             ));
    end
    if (steps_done - steps != 3) fail($sformatf("%0d steps in three slots", steps_done - steps));
    for (int i = 0; i < 3; i++) begin
      if (get_field(7 + i, hot_row[i]) != 1)
        fail($sformatf("bank %0d: row that turned hot before the choice not mitigated", 7 + i));
      if (get_field(7 + i, hot_row[i] + 18'd1) != 1 || get_field(7 + i, hot_row[i] - 18'd2) != 1)
        fail($sformatf("bank %0d: victims of the hot row not refreshed", 7 + i));
      if (get_field(7 + i, nrr_prow[i] + 18'd1) != 40)
        fail($sformatf("bank %0d: directed step ran beside pending work", 7 + i));
    end
    if (get_field(7, 18'd2000) != ti - 45) fail("bank 7: colder row refreshed or reset");
    expect_track(7, 18'd2000, 1'b1, "colder row after the pending step");
    check_nrr("after the steps");
    if (mit_held[9:7] != 3'b111) fail($sformatf("holders %03b of banks 9 to 7", mit_held[9:7]));
    if (mit_nrr_drop_flag) fail("NRR row dropped beside an empty holder");

    // The held requests then run as directed steps
    for (int i = 0; i < 3; i++) step(7 + i, UOD_MJOB_HELD);
    for (int i = 0; i < 3; i++) begin
      if (get_field(7 + i, nrr_prow[i]) != 1 || get_field(7 + i, nrr_prow[i] + 18'd2) != 41)
        fail($sformatf("bank %0d: held request not run as a directed step", 7 + i));
    end
    check_nrr("held requests run");
    rfm_auto = 1'b1;
    wait_quiet();
    report("nrr_choice");
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    string only;
    int seed;
    cyc = 0;
    errors = 0;
    steps_done = 0;
    host_rr = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("UOD_TEST=%s", only)) only = "all";
    engine_reset();
    compliant = 1'b1;
    rfm_auto  = 1'b1;
    ref_rate  = 0;
    gnt_rate  = 70;

    if (only == "all" || only == "replace") t_replace();
    if (only == "all" || only == "alert_hold") begin
      t_alert_hold(64);
      t_alert_hold(600);
    end
    if (only == "all" || only == "backoff") t_backoff();
    if (only == "all" || only == "victims") begin
      t_victims(1'b1);
      t_victims(1'b0);
    end
    if (only == "all" || only == "case1") t_case1();
    if (only == "all" || only == "case2") t_case2();
    if (only == "all" || only == "case5") t_case5();
    if (only == "all" || only == "dr2_seeds") t_dr2_seeds();
    if (only == "all" || only == "dr2_region") t_dr2_region();
    if (only == "all" || only == "adversarial") t_adversarial(12);
    if (only == "all" || only == "hammer32") t_hammer32();
    if (only == "all" || only == "radius1_random") t_radius1_random();
    if (only == "all" || only == "lowering") t_lowering();
    if (only == "all" || only == "nrr") begin
      t_nrr_directed(1'b1);
      t_nrr_directed(1'b0);
      t_nrr_wave();
      t_nrr_pending();
      t_nrr_close();
      t_nrr_lost();
      t_nrr_reset();
    end
    if (only == "nrr_lost") t_nrr_lost();
    if (only == "nrr_choice") t_nrr_choice();
    if (only == "lowering_insert") t_lowering_insert();
    if (only == "rise_hot_update") t_rise_hot_update();

    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  end

  // Cycle watchdog
  always @(posedge clk) begin
    if (cyc > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles in test %s", cyc, test_name);
  end

endmodule
