// ============================================================================
// uod_temp_tb.sv : temperature unit testbench
// ============================================================================

module uod_temp_tb;

  localparam int PERIOD = 100;
  localparam int RANGES = 8;
  localparam int FILTER_LEN = 16;
  localparam int THR_MAX = 2047;
  localparam int ERRORS_SHOWN = 30;
  localparam longint WATCHDOG_CYCLES = 1_000_000;

  // Latencies of the interface specification, section 15
  localparam int ACCEPT_LAT = 16;
  localparam int SETTLE_LAT = 19;
  localparam int WRITE_LAT = 4;
  localparam int RESET_LAT = 3;

  // ==========================================================================
  // Clock, reset and DUT nets
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #(PERIOD / 2) clk = ~clk;

  // Reset is asserted before the first edge so that it acts asynchronously
  initial #1 rst_n = 1'b0;

  logic [ 2:0] temp_code = '0;
  logic        reg_temp_force = 1'b0;
  logic [ 2:0] reg_temp_range = '0;
  logic [31:0] reg_temp_scale = '1;
  logic [10:0] reg_mit_thr = 11'd1024;
  logic [10:0] reg_mit_pthr = 11'd768;
  logic        reg_mit_radius2 = 1'b1;
  logic        alert = 1'b0;
  logic [31:0] mit_pending = '0;
  logic        mit_upd = 1'b0;

  logic [ 2:0] temp_range_acc;
  logic [ 2:0] temp_range_use;
  logic        temp_rise_wait;
  logic [10:0] temp_t_eff;
  logic [10:0] temp_hot_thr;
  logic [10:0] temp_hot_thr_next;
  logic [10:0] temp_pro_thr;

  // The mitigation model drives the alert and MIT_PEND while it runs, and
  // the tests drive them directly otherwise
  logic        mit_model_on = 1'b0;
  logic        mit_model_alert = 1'b0;
  logic [31:0] mit_model_pending = '0;
  wire         dut_alert = mit_model_on ? mit_model_alert : alert;
  wire  [31:0] dut_pending = mit_model_on ? mit_model_pending : mit_pending;
  wire         dut_upd = mit_model_on ? 1'b0 : mit_upd;

  uod_temp u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .temp_code        (temp_code),
      .reg_temp_force   (reg_temp_force),
      .reg_temp_range   (reg_temp_range),
      .reg_temp_scale   (reg_temp_scale),
      .reg_mit_thr      (reg_mit_thr),
      .reg_mit_pthr     (reg_mit_pthr),
      .reg_mit_radius2  (reg_mit_radius2),
      .alert            (dut_alert),
      .mit_pending      (dut_pending),
      .mit_upd_s2       (dut_upd),
      .temp_range_acc   (temp_range_acc),
      .temp_range_use   (temp_range_use),
      .temp_rise_wait   (temp_rise_wait),
      .temp_t_eff       (temp_t_eff),
      .temp_hot_thr     (temp_hot_thr),
      .temp_hot_thr_next(temp_hot_thr_next),
      .temp_pro_thr     (temp_pro_thr)
  );

  // ==========================================================================
  // Formula of the specification, section 15.2
  // ==========================================================================

  typedef struct packed {
    logic [10:0] t_eff;
    logic [10:0] hot;
    logic [10:0] pro;
  } thr_set_t;

  localparam thr_set_t RESET_SET = '{t_eff: 11'd2047, hot: 11'd2047, pro: 11'd2047};

  function automatic int radius_of(logic radius2);
    return radius2 ? 2 : 1;
  endfunction

  function automatic int window_of(int thr, int pthr, logic radius2);
    int w = thr - 2 * radius_of(radius2) - pthr;
    return w < 0 ? 0 : w;
  endfunction

  function automatic int window_scaled_of(int window, int scale);
    int ws = window * (scale + 1) / 16;
    return (window >= 1 && ws == 0) ? 1 : ws;
  endfunction

  function automatic thr_set_t formula(int thr, int pthr, logic radius2, int scale);
    int r = radius_of(radius2);
    int t_eff = thr * (scale + 1) / 16;
    int hot;
    int pro;
    thr_set_t result;
    if (t_eff < 10 + 4 * r) t_eff = 10 + 4 * r;
    hot = t_eff - 2 * r;
    pro = hot - window_scaled_of(window_of(thr, pthr, radius2), scale);
    if (pro < 0) pro = 0;
    result.t_eff = 11'(t_eff);
    result.hot   = 11'(hot);
    result.pro   = 11'(pro);
    return result;
  endfunction

  function automatic int scale_of(logic [31:0] scales, int range);
    return int'(scales[range*4+:4]);
  endfunction

  // ==========================================================================
  // Gray code of the sensor range, section 15.1
  // ==========================================================================

  function automatic logic [2:0] gray_of(logic [2:0] range);
    return range ^ (range >> 1);
  endfunction

  // Bit i of the range is the XOR of code bits i and above
  function automatic logic [2:0] range_of(logic [2:0] code);
    logic [2:0] range;
    for (int i = 0; i < 3; i++) range[i] = ^(code >> i);
    return range;
  endfunction

  function automatic int bits_changed(logic [2:0] from, logic [2:0] to);
    return $countones(gray_of(from) ^ gray_of(to));
  endfunction

  // ==========================================================================
  // Cycle model
  // ==========================================================================

  // Every value below is that of the cycle the next rising edge ends. The
  // bench changes its inputs 1 time unit after an edge, and the pin at any
  // phase away from an edge, so an edge samples them without a race.
  int             cyc = 0;
  int             reset_end_cyc = 0;
  int             errors = 0;
  string          test_name = "";

  logic     [2:0] m_first;
  logic     [2:0] m_sync;
  logic     [2:0] m_sync_last;
  int             m_run_last;
  logic     [2:0] m_accepted;
  logic           m_s1_valid;
  int             m_s1_thr;
  int             m_s1_pthr;
  logic           m_s1_radius2;
  int             m_s1_scale;
  thr_set_t       m_cand;
  thr_set_t       m_live;
  logic           m_lowered;
  logic           m_reset_seen = 1'b0;
  logic           m_started = 1'b0;

  // Events seen on the DUT, by cycle
  int             ev_sync_cyc = -1;
  int             ev_acc_cyc = -1;
  int             ev_live_cyc = -1;
  logic     [2:0] dut_sync_last = '0;
  logic     [2:0] dut_acc_last = '0;
  thr_set_t       dut_live_last = RESET_SET;

  // Counts of rule cases met by the model
  int             n_lower_busy = 0;
  int             n_rise_waited = 0;
  int             n_rise_applied = 0;
  int             n_rise_after_lowering = 0;
  int             n_rise_held_by_update = 0;
  int             n_accepts = 0;
  int             n_multi_bit_steps = 0;
  int             n_skewed_steps = 0;

  task automatic fail(string msg);
    errors++;
    if (errors <= ERRORS_SHOWN) $error("[%0d] %s: %s", cyc, test_name, msg);
  endtask

  task automatic model_reset();
    m_first      = '0;
    m_sync       = '0;
    m_sync_last  = '0;
    m_run_last   = 0;
    m_accepted   = '0;
    m_s1_valid   = 1'b0;
    m_s1_thr     = 0;
    m_s1_pthr    = 0;
    m_s1_radius2 = 1'b0;
    m_s1_scale   = 0;
    m_cand       = RESET_SET;
    m_live       = RESET_SET;
    m_lowered    = 1'b0;
  endtask

  function automatic string set_text(thr_set_t set);
    return $sformatf("(T_eff %0d, H %0d, P %0d)", set.t_eff, set.hot, set.pro);
  endfunction

  always @(negedge rst_n) begin
    model_reset();
    m_reset_seen = 1'b1;
    m_started    = 1'b1;
  end

  task automatic model_cycle();
    logic [2:0] use_range;
    logic busy;
    logic apply;
    thr_set_t live_next;
    thr_set_t dut_live;
    int run_now;

    // Expected values of this cycle. The first cycle of a lower H is busy
    // whatever the alert and MIT_PEND show, and so is a cycle with a count
    // update.
    use_range = reg_temp_force ? reg_temp_range : m_accepted;
    busy = dut_alert || dut_pending != '0 || m_lowered || dut_upd;
    apply = m_cand.hot <= m_live.hot || !busy;
    live_next = apply ? m_cand : m_live;
    if (m_sync == m_sync_last) run_now = m_run_last + 1;
    else run_now = 1;
    if (run_now > 99) run_now = 99;

    dut_live = '{t_eff: temp_t_eff, hot: temp_hot_thr, pro: temp_pro_thr};
    if (!m_started) begin
      cyc++;
      return;
    end
    if (u_dut.temp_code_sync !== m_sync)
      fail($sformatf("synchronized code %b, expected %b", u_dut.temp_code_sync, m_sync));
    if (u_dut.temp_range_sync !== range_of(m_sync))
      fail($sformatf("synchronized range %0d, expected %0d", u_dut.temp_range_sync, range_of(m_sync)
           ));
    if (temp_range_acc !== m_accepted)
      fail($sformatf("accepted range %0d, expected %0d", temp_range_acc, m_accepted));
    if (temp_range_use !== use_range)
      fail($sformatf("range in use %0d, expected %0d", temp_range_use, use_range));
    if (dut_live !== m_live)
      fail($sformatf("set in force %s, expected %s", set_text(dut_live), set_text(m_live)));
    if (temp_rise_wait !== (m_cand.hot > m_live.hot))
      fail($sformatf("rise waiting %b, expected %b", temp_rise_wait, m_cand.hot > m_live.hot));
    if (temp_hot_thr_next !== live_next.hot)
      fail($sformatf("next hot threshold %0d, expected %0d", temp_hot_thr_next, live_next.hot));

    // Events on the DUT
    if (u_dut.temp_code_sync != dut_sync_last) ev_sync_cyc = cyc;
    if (temp_range_acc != dut_acc_last) ev_acc_cyc = cyc;
    if (dut_live != dut_live_last) ev_live_cyc = cyc;
    dut_sync_last = u_dut.temp_code_sync;
    dut_acc_last  = temp_range_acc;
    dut_live_last = dut_live;

    if (rst_n) begin
      if (m_reset_seen) begin
        reset_end_cyc = cyc;
        m_reset_seen  = 1'b0;
      end
      if (m_cand.hot < m_live.hot && busy) n_lower_busy++;
      if (m_cand.hot > m_live.hot && busy) n_rise_waited++;
      if (m_cand.hot > m_live.hot && !busy) n_rise_applied++;
      if (m_cand.hot > m_live.hot && m_lowered && !dut_alert && dut_pending == '0)
        n_rise_after_lowering++;
      if (m_cand.hot > m_live.hot && dut_upd && !m_lowered && !dut_alert && dut_pending == '0)
        n_rise_held_by_update++;
      if (run_now == FILTER_LEN && range_of(m_sync) != m_accepted) n_accepts++;

      // Next cycle
      if (run_now >= FILTER_LEN) m_accepted = range_of(m_sync);
      m_sync_last = m_sync;
      m_run_last = run_now;
      m_sync = m_first;
      m_first = temp_code;
      m_cand = m_s1_valid ? formula(m_s1_thr, m_s1_pthr, m_s1_radius2, m_s1_scale) : RESET_SET;
      m_s1_valid = 1'b1;
      m_s1_thr = int'(reg_mit_thr);
      m_s1_pthr = int'(reg_mit_pthr);
      m_s1_radius2 = reg_mit_radius2;
      m_s1_scale = scale_of(reg_temp_scale, int'(use_range));
      m_lowered = live_next.hot < m_live.hot;
      m_live = live_next;
    end
    cyc++;
  endtask

  // ==========================================================================
  // Mitigation model
  // ==========================================================================

  // Tracked rows of up to two banks, far enough apart that no step refreshes
  // another tracked row. The hot flags equal the compare with the H in force
  // of the same cycle, and MIT_PEND and the alert are registered from them,
  // so both show a lowering one cycle after it is in force (Ulysses-ODECC
  // Mitigation Unit, sections 2, 4 and 6, and the interface specification,
  // section 15.3). The host sends RFM to the banks in MIT_PEND while the
  // alert is high (interface specification, section 11.4), and each RFM
  // runs a step of the bank's highest row (Ulysses-ODECC Mitigation Unit,
  // section 3).
  localparam int BANKS = 32;
  localparam int TRACKED = 6;
  localparam int MIT_HOLD = 64;
  localparam int GO_TO_CHOICE = 2;
  localparam int STEP_LEN_R1 = 62;
  localparam int STEP_LEN_R2 = 102;

  int               row_bank              [TRACKED];
  int               row_count             [TRACKED];
  int               go_wait               [  BANKS];
  int               step_left             [  BANKS];
  int               step_row              [  BANKS];
  logic             step_hot              [  BANKS];
  int               mit_alert_len = 0;
  logic             mit_idle = 1'b1;
  logic             mit_alert_next = 1'b0;
  logic [BANKS-1:0] mit_pending_next = '0;

  // Pending work seen by the model, by cycle
  logic             work_prev = 1'b0;
  int               hot_prev = THR_MAX;
  int               work_first_cyc = -1;
  int               work_last_cyc = -1;
  int               rise_cyc = -1;
  int               n_rise_under_work = 0;

  task automatic mit_model_clear();
    for (int i = 0; i < TRACKED; i++) begin
      row_bank[i]  = 0;
      row_count[i] = 0;
    end
    for (int b = 0; b < BANKS; b++) begin
      go_wait[b]   = 0;
      step_left[b] = 0;
      step_row[b]  = 0;
      step_hot[b]  = 1'b0;
    end
    mit_alert_len = 0;
    mit_idle = 1'b1;
    mit_alert_next = 1'b0;
    mit_pending_next = '0;
    work_prev = 1'b0;
  endtask

  // The highest tracked row of a bank, or -1
  function automatic int top_row(int bank);
    int row = -1;
    for (int i = 0; i < TRACKED; i++) begin
      if (row_bank[i] == bank && (row < 0 || row_count[i] > row_count[row])) row = i;
    end
    return row;
  endfunction

  // Called at the edge that ends the cycle, before the cycle model, and
  // sets the alert and MIT_PEND of the next cycle
  task automatic mit_model_cycle();
    int hot_thr = int'(temp_hot_thr);
    logic [BANKS-1:0] hot_banks = '0;
    logic [BANKS-1:0] work;
    logic busy = 1'b0;

    if (!mit_model_on || !rst_n) begin
      mit_model_clear();
      hot_prev = hot_thr;
      return;
    end

    // Pending work of this cycle: a hot row or an unfinished step on one
    for (int i = 0; i < TRACKED; i++) if (row_count[i] >= hot_thr) hot_banks[row_bank[i]] = 1'b1;
    work = hot_banks;
    for (int b = 0; b < BANKS; b++) if (step_hot[b]) work[b] = 1'b1;

    // A rise in force after a cycle with pending work
    if (work_prev && hot_thr > hot_prev) begin
      n_rise_under_work++;
      fail($sformatf(
           "H in force rose from %0d to %0d after cycle %0d, which had pending work (%s)",
           hot_prev,
           hot_thr,
           cyc - 1,
           "interface specification, sections 11.2 and 15.3"
           ));
    end
    if (hot_thr > hot_prev && rise_cyc < 0) rise_cyc = cyc;
    if (work != '0) begin
      if (work_first_cyc < 0) work_first_cyc = cyc;
      work_last_cyc = cyc;
    end
    work_prev = work != '0;
    hot_prev  = hot_thr;

    // RFM go, choice two cycles later, and the counter-reset ACT at the end
    for (int b = 0; b < BANKS; b++) begin
      if (step_left[b] > 0) begin
        step_left[b]--;
        if (step_left[b] == 0) begin
          row_count[step_row[b]] = 1;
          step_hot[b] = 1'b0;
        end
      end else if (go_wait[b] > 0) begin
        go_wait[b]--;
        if (go_wait[b] == 0 && top_row(b) >= 0) begin
          step_row[b]  = top_row(b);
          step_hot[b]  = row_count[step_row[b]] >= hot_thr;
          step_left[b] = (reg_mit_radius2 ? STEP_LEN_R2 : STEP_LEN_R1) - GO_TO_CHOICE;
        end
      end else if (mit_model_pending[b] && mit_model_alert) begin
        go_wait[b] = GO_TO_CHOICE + 1;
      end
      if (go_wait[b] != 0 || step_left[b] != 0) busy = 1'b1;
    end

    // Registered outputs of the next cycle
    if (mit_model_alert) mit_alert_len++;
    else mit_alert_len = 0;
    mit_alert_next = hot_banks != '0 ||
        (mit_model_alert && (mit_alert_len < MIT_HOLD || work != '0));
    mit_pending_next = work;
    mit_idle = !mit_alert_next && mit_pending_next == '0 && !busy;
  endtask

  // The model's outputs change 1 time unit after the edge, as the bench's
  // other inputs do
  always @(posedge clk) begin
    mit_model_cycle();
    model_cycle();
    #1;
    mit_model_alert   = mit_alert_next;
    mit_model_pending = mit_pending_next;
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  // After next_cycle, cyc is the cycle that has just begun, and an input
  // changed now is a register output of that cycle (written in cyc - 1).
  task automatic next_cycle(int n = 1);
    repeat (n) begin
      @(posedge clk);
      #1;
    end
  endtask

  function automatic int phase();
    return 2 + $urandom % (PERIOD - 4);
  endfunction

  // Changes the pin to the Gray code of a range at a random phase of the
  // current cycle, so that the edge ending it samples the new code. Returns
  // that cycle.
  task automatic pin_set(logic [2:0] range, output int changed_cyc);
    changed_cyc = cyc;
    #(phase() - 1);
    temp_code = gray_of(range);
  endtask

  // Holds the pin at a range for a number of edges from a random phase, then
  // returns to where it was.
  task automatic pin_glitch(logic [2:0] range, int cycles);
    logic [2:0] prior = range_of(temp_code);
    int changed;
    pin_set(range, changed);
    next_cycle(cycles);
    pin_set(prior, changed);
  endtask

  // Changes one bit in the current cycle and the others in the next, so
  // that S shows an intermediate code for one cycle.
  task automatic pin_skewed(logic [2:0] range, output int last_cyc);
    logic [2:0] code = gray_of(range);
    logic [2:0] flip = temp_code ^ code;
    int first_bit = -1;
    for (int b = 0; b < 3; b++) if (flip[b] && first_bit < 0) first_bit = b;
    last_cyc = cyc;
    #(phase() - 1);
    if (first_bit >= 0) temp_code[first_bit] = code[first_bit];
    if (temp_code == code) return;
    next_cycle();
    last_cyc = cyc;
    #(phase() - 1);
    temp_code = code;
  endtask

  task automatic do_reset(int cycles = 3);
    #(phase() - 1);
    rst_n = 1'b0;
    next_cycle(cycles);
    #(PERIOD / 2 - 1);
    rst_n = 1'b1;
    next_cycle();
  endtask

  function automatic logic [31:0] distinct_scales();
    logic [15:0] used = '0;
    logic [31:0] scales;
    for (int r = 0; r < RANGES; r++) begin
      int s;
      do s = $urandom % 16; while (used[s]);
      used[s] = 1'b1;
      scales[r*4+:4] = 4'(s);
    end
    return scales;
  endfunction

  function automatic logic [2:0] other_range(logic [2:0] a, logic [2:0] b);
    logic [2:0] r;
    do r = 3'($urandom); while (r == a || r == b);
    return r;
  endfunction

  // A range one step away, whose code differs in one bit
  function automatic logic [2:0] next_range(logic [2:0] from);
    if (from == 3'd0 || (from != 3'd7 && $urandom % 2 == 0)) return from + 3'd1;
    return from - 3'd1;
  endfunction

  // A range whose code differs in two or three bits
  function automatic logic [2:0] far_range(logic [2:0] from);
    logic [2:0] r;
    do r = 3'($urandom); while (bits_changed(from, r) < 2);
    return r;
  endfunction

  function automatic thr_set_t dut_set();
    return '{t_eff: temp_t_eff, hot: temp_hot_thr, pro: temp_pro_thr};
  endfunction

  task automatic begin_test(string name);
    test_name = name;
    $display("---- %s", name);
  endtask

  task automatic settle(int cycles = 30);
    next_cycle(cycles);
  endtask

  // Pin ranges with distinct scales, no alert and no pending work
  task automatic quiet_ranges();
    reg_temp_force = 1'b0;
    reg_temp_scale = distinct_scales();
    alert = 1'b0;
    mit_pending = '0;
    settle();
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  // Worked examples of section 15.2, each through the software range
  task automatic t_examples();
    int rows[7][9] = '{
        '{1024, 768, 2, 15, 1024, 1020, 252, 252, 768},
        '{1024, 768, 2, 7, 512, 508, 252, 126, 382},
        '{1024, 768, 2, 0, 64, 60, 252, 15, 45},
        '{64, 56, 2, 7, 32, 28, 4, 2, 26},
        '{64, 56, 2, 3, 18, 14, 4, 1, 13},
        '{200, 150, 1, 3, 50, 48, 48, 12, 36},
        '{200, 198, 2, 0, 18, 14, 0, 0, 14}
    };
    begin_test("examples");
    for (int i = 0; i < 7; i++) begin
      int thr = rows[i][0];
      int pthr = rows[i][1];
      logic radius2 = rows[i][2] == 2;
      int s = rows[i][3];
      int window = window_of(thr, pthr, radius2);
      thr_set_t model = formula(thr, pthr, radius2, s);
      logic [2:0] range = 3'($urandom);
      thr_set_t prior;
      int w;

      if (window != rows[i][6] || window_scaled_of(
              window, s
          ) != rows[i][7] || model.t_eff != rows[i][4] || model.hot != rows[i][5] ||
              model.pro != rows[i][8])
        fail($sformatf("bench formula differs from example row %0d", i + 1));

      reg_temp_scale = '1;
      reg_temp_scale[range*4+:4] = 4'(s);
      reg_temp_force = 1'b1;
      reg_temp_range = range;
      reg_mit_thr = 11'(thr);
      reg_mit_pthr = 11'(pthr);
      reg_mit_radius2 = radius2;
      w = cyc - 1;
      prior = dut_set();
      next_cycle(WRITE_LAT - 2);
      if (prior != model && dut_set() != prior)
        fail($sformatf("example row %0d in force before cycle w+4", i + 1));
      next_cycle();
      if (temp_t_eff != rows[i][4] || temp_hot_thr != rows[i][5] || temp_pro_thr != rows[i][8])
        fail($sformatf("example row %0d: %s in cycle w+4", i + 1, set_text(dut_set())));
      settle(4);
    end
    reg_temp_force = 1'b0;
    settle();
  endtask

  // Every MIT_THR at every scale and radius, one value a cycle
  task automatic t_sweep();
    begin_test("sweep");
    reg_temp_force = 1'b1;
    reg_temp_range = 3'($urandom);
    alert = 1'b0;
    mit_pending = '0;
    for (int r2 = 0; r2 < 2; r2++) begin
      for (int s = 0; s < 16; s++) begin
        reg_mit_radius2 = r2[0];
        reg_temp_scale[reg_temp_range*4+:4] = 4'(s);
        for (int thr = 0; thr <= THR_MAX; thr++) begin
          int pthr;
          case ($urandom % 4)
            0: pthr = $urandom % (THR_MAX + 1);
            1: pthr = thr - 2 * radius_of(r2[0]) - int'($urandom % 8);
            2: pthr = thr - 2 * radius_of(r2[0]) - int'($urandom % 64);
            default: pthr = thr - 2 * radius_of(r2[0]) + int'($urandom % 3);
          endcase
          if (pthr < 0) pthr = 0;
          if (pthr > THR_MAX) pthr = THR_MAX;
          reg_mit_thr  = 11'(thr);
          reg_mit_pthr = 11'(pthr);
          next_cycle();
        end
      end
    end
    reg_temp_force = 1'b0;
    settle();
  endtask

  // Every range held on the pin as its Gray code, in random order, with a
  // different scale in each TEMP_SCALE register
  task automatic t_ranges();
    logic [2:0] order[$];
    begin_test("ranges");
    reg_mit_thr  = 11'd1024;
    reg_mit_pthr = 11'd900;
    quiet_ranges();
    for (int r = 0; r < RANGES; r++) order.push_back(3'(r));
    order.shuffle();
    foreach (order[i]) begin
      int changed;
      int scale = scale_of(reg_temp_scale, int'(order[i]));
      thr_set_t expected = formula(reg_mit_thr, reg_mit_pthr, reg_mit_radius2, scale);
      pin_set(order[i], changed);
      settle(SETTLE_LAT + 4);
      if (temp_range_acc != order[i] || temp_range_use != order[i])
        fail($sformatf(
             "pin %b accepted as range %0d, expected %0d", temp_code, temp_range_acc, order[i]));
      if (dut_set() != expected)
        fail($sformatf("range %0d, scale %0d: set in force %s", order[i], scale, set_text(dut_set())
             ));
    end
  endtask

  // Steps of the pin at random phases, glitches of 1 to 15 cycles, jumps
  // that change several code bits at once or a cycle apart, and the
  // latencies k+16 and k+19
  task automatic t_filter(int steps);
    begin_test("filter");
    reg_mit_thr  = 11'd1024;
    reg_mit_pthr = 11'd900;
    quiet_ranges();
    for (int i = 0; i < steps; i++) begin
      logic [2:0] from = temp_range_acc;
      logic [2:0] to;
      logic skewed;
      thr_set_t expected;
      int order[$];
      int pin_cyc;
      int k;
      int acc_before = ev_acc_cyc;

      // Glitches, each length once in random order
      for (int l = 1; l < FILTER_LEN; l++) order.push_back(l);
      order.shuffle();
      for (int l = 0; l < order.size(); l++) begin
        pin_glitch(other_range(from, from), order[l]);
        next_cycle(1 + $urandom % 3);
      end
      settle(FILTER_LEN + 4);
      if (ev_acc_cyc != acc_before || temp_range_acc != from)
        fail("a glitch of fewer than 16 cycles was accepted");

      // The step, by turns to the next range, a far range with the bits a
      // cycle apart, a far range at once, and any range
      case (i % 4)
        0: begin
          to = next_range(from);
          skewed = 1'b0;
        end
        1: begin
          to = far_range(from);
          skewed = 1'b1;
        end
        2: begin
          to = far_range(from);
          skewed = 1'b0;
        end
        default: begin
          to = other_range(from, from);
          skewed = $urandom % 3 == 0;
        end
      endcase
      if (bits_changed(from, to) > 1) begin
        n_multi_bit_steps++;
        if (skewed) n_skewed_steps++;
      end
      expected =
          formula(reg_mit_thr, reg_mit_pthr, reg_mit_radius2, scale_of(reg_temp_scale, int'(to)));
      if (skewed) begin
        pin_skewed(to, pin_cyc);
      end else begin
        pin_set(to, pin_cyc);
      end
      next_cycle(SETTLE_LAT + 6);
      k = ev_sync_cyc;
      if (k != pin_cyc + 2)
        fail($sformatf("pin changed in cycle %0d, S showed it in cycle %0d", pin_cyc, k));
      if (temp_range_acc != to || ev_acc_cyc != k + ACCEPT_LAT)
        fail($sformatf("S showed %0d in cycle %0d, accepted in cycle %0d", to, k, ev_acc_cyc));
      if (ev_live_cyc != k + SETTLE_LAT)
        fail($sformatf("S showed %0d in cycle %0d, in force from cycle %0d", to, k, ev_live_cyc));
      if (dut_set() != expected)
        fail($sformatf(
             "range %0d: set in force %s, expected %s", to, set_text(dut_set()), set_text(expected)
             ));
    end
    if (n_multi_bit_steps == 0 || n_skewed_steps == 0)
      fail("no step changed several code bits, at once and a cycle apart");
    $display("METRIC temp_multi_bit_steps %0d test=%s", n_multi_bit_steps, test_name);
    $display("METRIC temp_accept_latency %0d test=%s", ev_acc_cyc - ev_sync_cyc, test_name);
    $display("METRIC temp_in_force_latency %0d test=%s", ev_live_cyc - ev_sync_cyc, test_name);
  endtask

  // The software range selected and released while the filter counts
  task automatic t_force(int rounds);
    begin_test("force");
    quiet_ranges();
    for (int i = 0; i < rounds; i++) begin
      logic [2:0] from = temp_range_acc;
      logic [2:0] to = other_range(from, from);
      logic [2:0] software = other_range(from, to);
      int pin_cyc;
      int on_at = 3 + $urandom % 12;
      int hold = 1 + $urandom % 20;

      pin_set(to, pin_cyc);
      next_cycle(on_at);
      reg_temp_force = 1'b1;
      reg_temp_range = software;
      next_cycle();
      if (temp_range_use != software)
        fail("software range not in use in the cycle after its write");
      next_cycle(hold);
      reg_temp_force = 1'b0;
      next_cycle();
      if (temp_range_use != temp_range_acc) fail("accepted range not in use after the release");
      if (cyc >= pin_cyc + 2 + ACCEPT_LAT && temp_range_use != to)
        fail("release after acceptance did not return to the new range");
      if (cyc < pin_cyc + 2 + ACCEPT_LAT && temp_range_use != from)
        fail("release before acceptance did not return to the old range");
      settle(SETTLE_LAT + 4);
      if (temp_range_acc != to) fail("filter stopped while the software range was selected");
    end
  endtask

  // Lowering at once, rises held by the alert and by pending work, a rise
  // replaced by a lower candidate, and radius changes
  task automatic t_change_rule(int rounds);
    begin_test("change_rule");
    reg_temp_force = 1'b1;
    reg_temp_range = 3'($urandom);
    reg_mit_thr = 11'(800 + $urandom % 1200);
    reg_mit_pthr = reg_mit_thr - 11'(20 + $urandom % 200);
    reg_mit_radius2 = 1'b1;
    alert = 1'b0;
    mit_pending = '0;
    reg_temp_scale[reg_temp_range*4+:4] = 4'd8;
    settle();
    for (int i = 0; i < rounds; i++) begin
      int low = 1 + $urandom % 6;
      int high = 8 + $urandom % 8;
      int w;
      int quiet_cyc;
      thr_set_t prior;

      // Lowering under the alert or under pending work
      if ($urandom % 2 == 0) alert = 1'b1;
      else mit_pending = 32'd1 << ($urandom % 32);
      reg_temp_scale[reg_temp_range*4+:4] = 4'(low);
      w = cyc - 1;
      prior = dut_set();
      next_cycle(WRITE_LAT - 2);
      if (dut_set() != prior) fail("lowering in force before cycle w+4");
      next_cycle(2);
      if (temp_t_eff != formula(
              reg_mit_thr, reg_mit_pthr, reg_mit_radius2, low
          ).t_eff || ev_live_cyc != w + WRITE_LAT)
        fail($sformatf("lowering written in cycle %0d in force from cycle %0d", w, ev_live_cyc));

      // Rise under the alert, then pending work, then quiet
      alert = 1'b1;
      reg_temp_scale[reg_temp_range*4+:4] = 4'(high);
      prior = dut_set();
      next_cycle(WRITE_LAT + 5 + $urandom % 20);
      if (!temp_rise_wait || dut_set() != prior) fail("rise not held by the alert");
      alert = 1'b0;
      mit_pending = 32'd1 << ($urandom % 32);
      next_cycle(1 + $urandom % 10);
      if (!temp_rise_wait || dut_set() != prior) fail("rise not held by pending work");

      // Then by count updates alone, in one cycle or in a run of cycles
      mit_pending = '0;
      mit_upd = 1'b1;
      next_cycle(1 + ($urandom % 2) * ($urandom % 6));
      mit_upd = 1'b0;
      if (!temp_rise_wait || dut_set() != prior) fail("rise not held by a count update");
      mit_pending = 32'd1 << ($urandom % 32);
      next_cycle();

      // Half the rounds replace the waiting rise with a lower candidate
      if ($urandom % 2 == 0) begin
        reg_temp_scale[reg_temp_range*4+:4] = 4'(low - 1);
        w = cyc - 1;
        next_cycle(WRITE_LAT);
        if (ev_live_cyc != w + WRITE_LAT || temp_rise_wait)
          fail("waiting rise not replaced by the lower candidate");
        reg_temp_scale[reg_temp_range*4+:4] = 4'(high);
        next_cycle(WRITE_LAT);
        if (!temp_rise_wait) fail("second rise not waiting");
      end
      mit_pending = '0;
      quiet_cyc   = cyc;
      next_cycle();
      if (temp_rise_wait) fail("rise still waiting after the quiet cycle");
      next_cycle();
      if (ev_live_cyc != quiet_cyc + 1)
        fail($sformatf(
             "rise after the quiet cycle %0d in force from cycle %0d", quiet_cyc, ev_live_cyc));
      settle(5);
    end

    // Radius 1 to 2 lowers H by 2 at once, 2 to 1 waits
    reg_temp_scale[reg_temp_range*4+:4] = 4'd15;
    reg_mit_radius2 = 1'b0;
    settle();
    alert = 1'b1;
    radius_change : begin
      int w;
      int hot_r1 = temp_hot_thr;
      reg_mit_radius2 = 1'b1;
      w = cyc - 1;
      next_cycle(WRITE_LAT);
      if (temp_hot_thr != hot_r1 - 2 || ev_live_cyc != w + WRITE_LAT)
        fail("radius 1 to 2 not applied at once");
      reg_mit_radius2 = 1'b0;
      next_cycle(WRITE_LAT + 10);
      if (!temp_rise_wait || temp_hot_thr != hot_r1 - 2) fail("radius 2 to 1 not held");
      alert = 1'b0;
      next_cycle();
      next_cycle();
      if (temp_hot_thr != hot_r1) fail("radius 2 to 1 not applied in a quiet cycle");
    end
    reg_temp_force = 1'b0;
    settle();
  endtask

  // Causes of a lowering and of the rise back
  localparam int CAUSE_SCALE = 0;
  localparam int CAUSE_THR = 1;
  localparam int CAUSE_FORCE = 2;
  localparam int CAUSE_RADIUS = 3;
  localparam int CAUSES = 4;
  localparam int GAPS = 7;
  localparam int QUIET_LIMIT = 4000;

  typedef struct {
    logic        force_range;
    logic [2:0]  range;
    logic [31:0] scales;
    int          thr;
    int          pthr;
    logic        radius2;
  } temp_regs_t;

  function automatic string cause_name(int cause);
    case (cause)
      CAUSE_SCALE: return "TEMP_SCALE";
      CAUSE_THR:   return "MIT_THR";
      CAUSE_FORCE: return "TEMP_CTL";
      default:     return "MIT_CTL";
    endcase
  endfunction

  function automatic thr_set_t set_of(temp_regs_t regs);
    logic [2:0] range = regs.force_range ? regs.range : temp_range_acc;
    return formula(regs.thr, regs.pthr, regs.radius2, scale_of(regs.scales, int'(range)));
  endfunction

  task automatic write_regs(temp_regs_t regs);
    reg_temp_force  = regs.force_range;
    reg_temp_range  = regs.range;
    reg_temp_scale  = regs.scales;
    reg_mit_thr     = 11'(regs.thr);
    reg_mit_pthr    = 11'(regs.pthr);
    reg_mit_radius2 = regs.radius2;
  endtask

  // Register values before the lowering and after it, for one cause. The
  // rise writes the first set back.
  task automatic draw_lowering(int cause, output temp_regs_t high, output temp_regs_t low);
    logic lowered;
    do begin
      high.force_range = 1'b1;
      high.range = 3'($urandom);
      high.scales = distinct_scales();
      high.thr = 400 + $urandom % (THR_MAX - 399);
      high.pthr = high.thr - 100;
      high.radius2 = 1'($urandom);
      low = high;
      case (cause)
        CAUSE_SCALE: begin
          high.scales[high.range*4+:4] = 4'(4 + $urandom % 12);
          low.scales[high.range*4+:4]  = 4'($urandom % scale_of(high.scales, int'(high.range)));
        end
        CAUSE_THR: begin
          low.thr   = 100 + $urandom % (high.thr - 100);
          high.pthr = low.thr - 50;
          low.pthr  = high.pthr;
        end
        CAUSE_FORCE: begin
          high.force_range = 1'b0;
          high.range = temp_range_acc;
          low.range = other_range(temp_range_acc, temp_range_acc);
        end
        default: begin
          high.radius2 = 1'b0;
          low.radius2  = 1'b1;
        end
      endcase
      lowered = set_of(low).hot < set_of(high).hot;
    end while (!lowered);
  endtask

  // A lowering and the rise back, the rise decided a number of cycles (the
  // gap) after the lowering is in force, with the mitigation model giving
  // the alert and MIT_PEND
  task automatic rise_round(int cause, int gap, ref int early[GAPS]);
    temp_regs_t high;
    temp_regs_t low;
    thr_set_t high_set;
    thr_set_t low_set;
    int banks[2];
    int w;
    int waited = 0;
    int under_work_start = n_rise_under_work;

    // Start from the higher set, quiet, with no row hot
    draw_lowering(cause, high, low);
    high_set = set_of(high);
    low_set  = set_of(low);
    for (int i = 0; i < TRACKED; i++) row_count[i] = 0;
    write_regs(high);
    settle(WRITE_LAT + 4);
    if (dut_set() != high_set) fail({"set in force ", set_text(dut_set()), " before the lowering"});

    // One row at or above the lowered H, the others anywhere below the H in
    // force
    banks[0] = $urandom % BANKS;
    do banks[1] = $urandom % BANKS; while (banks[1] == banks[0]);
    for (int i = 0; i < TRACKED; i++) begin
      int floor_count = int'(low_set.hot) - 30;
      if (floor_count < 1) floor_count = 1;
      row_bank[i]  = banks[$urandom%2];
      row_count[i] = floor_count + $urandom % (int'(high_set.hot) - floor_count);
    end
    row_count[0] = int'(low_set.hot) + $urandom % (int'(high_set.hot - low_set.hot));
    next_cycle(2);
    work_first_cyc = -1;
    work_last_cyc = -1;
    rise_cyc = -1;

    // Lowering written in cycle w, the rise in cycle w + gap + 1
    write_regs(low);
    w = cyc - 1;
    next_cycle(gap + 1);
    write_regs(high);
    next_cycle(WRITE_LAT);
    while (!(mit_idle && !temp_rise_wait && dut_set() == high_set) && waited < QUIET_LIMIT) begin
      next_cycle();
      waited++;
    end
    if (waited >= QUIET_LIMIT) fail($sformatf("gap %0d: rise not in force by cycle %0d", gap, cyc));
    if (work_first_cyc != w + WRITE_LAT)
      fail($sformatf("lowering written in cycle %0d, rows hot from cycle %0d", w, work_first_cyc));
    if (n_rise_under_work != under_work_start) early[gap]++;
    $display("gap %0d, %s, H %0d to %0d and back: lowered from cycle %0d, %s %0d, %s %0d", gap,
             cause_name(cause), high_set.hot, low_set.hot, w + WRITE_LAT, "pending work until",
             work_last_cyc, "risen from", rise_cyc);
  endtask

  task automatic t_rise_after_lowering(int rounds);
    int early[GAPS] = '{default: 0};
    int held_start = n_rise_after_lowering;
    begin_test("rise_after_lowering");
    alert = 1'b0;
    mit_pending = '0;
    mit_model_on = 1'b1;
    next_cycle();

    // Gap 0 runs last, because Verilator stops at the first error and the
    // other gaps should still be run there
    for (int gap = GAPS - 1; gap >= 0; gap--)
      for (int i = 0; i < rounds; i++)
        for (int cause = 0; cause < CAUSES; cause++) rise_round(cause, gap, early);
    for (int i = 0; i < TRACKED; i++) row_count[i] = 0;
    mit_model_on = 1'b0;
    for (int gap = 0; gap < GAPS; gap++)
      $display("METRIC temp_rises_under_work_gap%0d %0d", gap, early[gap]);
    $display("METRIC temp_rises_held_by_lowering %0d", n_rise_after_lowering - held_start);
    if (n_rise_after_lowering == held_start)
      fail("no rise was decided in the first cycle of a lowering with the alert low");
    reg_temp_force = 1'b0;
    settle();
  endtask

  // Reset in mid-filter and with a rise waiting
  task automatic t_reset();
    int pin_cyc;
    logic [2:0] to;
    thr_set_t regs_set;
    begin_test("reset");
    quiet_ranges();

    // Mid-filter: the pin stays, so S shows it in cycle 2 after reset and it is
    // accepted in cycle 18
    to = other_range(temp_range_acc, 3'd0);
    pin_set(to, pin_cyc);
    next_cycle(4 + $urandom % 10);
    do_reset(1 + $urandom % 4);
    while (cyc - reset_end_cyc <= 2 + ACCEPT_LAT + 1) begin
      int rel = cyc - reset_end_cyc;
      if (temp_range_acc != (rel >= 2 + ACCEPT_LAT ? to : 3'd0))
        fail($sformatf("accepted range %0d in cycle %0d after reset", temp_range_acc, rel));
      next_cycle();
    end
    settle();

    // Rise waiting at reset: the set in force returns to 2047 and the one
    // that the registers give is in force from cycle 3
    reg_temp_force = 1'b1;
    reg_temp_range = 3'($urandom);
    reg_temp_scale[reg_temp_range*4+:4] = 4'd3;
    settle();
    alert = 1'b1;
    reg_temp_scale[reg_temp_range*4+:4] = 4'd12;
    settle(10);
    if (!temp_rise_wait) fail("no rise waiting before the reset");
    regs_set = formula(reg_mit_thr, reg_mit_pthr, reg_mit_radius2, 12);
    do_reset(1 + $urandom % 4);
    while (cyc - reset_end_cyc <= RESET_LAT + 1) begin
      int rel = cyc - reset_end_cyc;
      if (rel < RESET_LAT && (dut_set() != RESET_SET || temp_rise_wait))
        fail($sformatf("set in force %s in cycle %0d after reset", set_text(dut_set()), rel));
      if (rel >= RESET_LAT && dut_set() != regs_set)
        fail($sformatf(
             "set in force %s in cycle %0d after reset, expected %s",
             set_text(
                 dut_set()
             ),
             rel,
             set_text(
                 regs_set
             )
             ));
      next_cycle();
    end
    alert = 1'b0;
    reg_temp_force = 1'b0;
    settle();
  endtask

  // Random registers, pin, software range, alert and pending work
  task automatic t_random(int cycles);
    int episode = 0;
    begin_test("random");
    for (int i = 0; i < cycles; i++) begin
      int pick = $urandom % 1000;
      int changed;
      if (pick < 8) reg_mit_thr = 11'($urandom % (THR_MAX + 1));
      else if (pick < 16) reg_mit_pthr = 11'($urandom % (THR_MAX + 1));
      else if (pick < 24) reg_mit_pthr = reg_mit_thr - 11'($urandom % 64);
      else if (pick < 28) reg_mit_radius2 = ~reg_mit_radius2;
      else if (pick < 40) reg_temp_scale[($urandom%8)*4+:4] = 4'($urandom);
      else if (pick < 44) reg_temp_force = ~reg_temp_force;
      else if (pick < 50) reg_temp_range = 3'($urandom);
      else if (pick < 70) pin_set(3'($urandom), changed);
      else if (pick < 73) begin
        int skewed;
        pin_skewed(3'($urandom), skewed);
      end
      mit_upd = $urandom % 4 == 0;
      if (episode == 0) begin
        if ($urandom % 100 < 3) begin
          episode = 5 + $urandom % 60;
          alert   = 1'b1;
        end
      end else begin
        episode--;
        if (episode < 10) alert = $urandom % 2 == 0;
        mit_pending = (episode > 2 && $urandom % 3 != 0) ? 32'd1 << ($urandom % 32) : '0;
        if (episode == 0) begin
          alert = 1'b0;
          mit_pending = '0;
        end
      end
      next_cycle();
    end
    alert = 1'b0;
    mit_pending = '0;
    mit_upd = 1'b0;
    reg_temp_force = 1'b0;
    settle();
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    string only;
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("UOD_TEST=%s", only)) only = "temp_unit";
    if (only == "temp_unit") only = "all";
    #(PERIOD * 3);
    rst_n = 1'b1;
    next_cycle(RESET_LAT + 2);

    if (only == "all" || only == "examples") t_examples();
    if (only == "all" || only == "ranges") t_ranges();
    if (only == "all" || only == "filter") t_filter(40);
    if (only == "all" || only == "force") t_force(30);
    if (only == "all" || only == "change_rule") t_change_rule(30);
    if (only == "all" || only == "reset") begin
      t_reset();
      t_reset();
    end
    if (only == "all" || only == "random") t_random(40000);
    if (only == "all" || only == "sweep") t_sweep();

    // Runs on lines of its own only
    if (only == "rise_after_lowering") t_rise_after_lowering(2);

    $display("METRIC temp_lowerings_under_alert %0d", n_lower_busy);
    $display("METRIC temp_rise_wait_cycles %0d", n_rise_waited);
    $display("METRIC temp_rises_applied %0d", n_rise_applied);
    $display("METRIC temp_accepts %0d", n_accepts);
    $display("METRIC temp_rises_held_by_update %0d", n_rise_held_by_update);
    if (n_lower_busy == 0 || n_rise_waited == 0 || n_rise_applied == 0 || n_accepts == 0 ||
        n_rise_held_by_update == 0)
      if (only == "all") fail("a case of the change rule or the filter was never reached");
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  end

  // Cycle watchdog
  always @(posedge clk) begin
    if (cyc > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles in test %s", cyc, test_name);
  end

endmodule
