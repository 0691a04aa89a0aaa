// ============================================================================
// uod_ref_tb.sv : refresh scheduler and lane B unit testbench
// ============================================================================

module uod_ref_tb;

  `include "uod_geom.vh"
  `include "uod_ops.vh"
  `include "uod_pipe.vh"
  `include "uod_timing.vh"

  localparam int NB = UOD_NUM_BANKS;
  localparam longint WATCHDOG_CYCLES = 5_000_000;
  localparam longint NEVER = -100000;

  // Overflow event, in the call of the model that applies its tick
  localparam longint VIOL_DUE = 0;

  // Step and ECS stand-ins take the longest setup the scheduler allows
  localparam int STEP_SETUP = 2;
  localparam int ECS_SETUP = 2;

  // Host cycles from a slot command to the decision of the k-th bank to get
  // its REF, with nothing else on lane B, less k
  localparam int REF_DECIDE = 18;

  // Admission rule of the specification, used by the expectation model
  function automatic int step_ops(input bit radius2);
    return radius2 ? 10 : 6;
  endfunction

  function automatic int step_base(input bit radius2);
    return 1 + STEP_SETUP + (step_ops(radius2) / 2) * (UOD_ARR_TRAS + UOD_ARR_TRP) + step_ops(radius2);
  endfunction

  function automatic int step_delay(input bit radius2);
    return 2 * step_ops(radius2);
  endfunction

  // Sweep length: every group of every bank, then the drain
  localparam int SWEEP_DRAIN = UOD_ARR_TREF + 2;

  // ==========================================================================
  // Clock, reset and DUT nets
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  // Reset is asserted before the first edge so that it acts asynchronously
  initial #1 rst_n = 1'b0;

  logic                   cmd_slot_valid_p2 = 1'b0;
  logic [            2:0] cmd_slot_op_p2 = '0;
  logic [ UOD_BANK_W-1:0] cmd_slot_bank_p2 = '0;
  logic [           11:0] reg_t_rfcab = UOD_TRFCAB_MIN;
  logic [           11:0] reg_t_rfcsb = UOD_TRFCSB_MIN;
  logic [           11:0] reg_t_rfm = UOD_TRFM_MIN;
  logic [           11:0] reg_t_ecsm = UOD_TECSM_MIN;
  logic [           11:0] reg_t_nrr = UOD_TNRR_MIN;
  logic [           15:0] reg_t_refi = UOD_TREFI_RST;
  logic [ UOD_BANK_W-1:0] reg_ref_sel = '0;
  logic                   reg_ref_init_short = 1'b0;
  logic [            3:0] reg_ref_init_k = '0;
  logic                   row_init_done = 1'b0;

  logic [         NB-1:0] mit_pending;
  logic [         NB-1:0] mit_proact;
  logic [         NB-1:0] mit_any;
  logic [         NB-1:0] mit_step_busy;
  logic [         NB-1:0] mit_held;
  logic                   reg_mit_radius2 = 1'b1;
  logic                   ref_mit_go;
  logic [ UOD_BANK_W-1:0] ref_mit_go_bank;
  logic [            2:0] ref_mit_go_kind;
  logic                   ref_mit_go_radius2;
  logic [         NB-1:0] ref_nrr_close;
  logic                   mit_lb_req;
  logic [            2:0] mit_lb_op;
  logic [ UOD_BANK_W-1:0] mit_lb_bank;
  logic [ UOD_PROW_W-1:0] mit_lb_prow;
  logic                   mit_lb_reset;
  logic                   ref_lb_mit_gnt;

  logic                   ecs_want;
  logic [ UOD_BANK_W-1:0] ecs_bank;
  logic                   ecs_busy;
  logic                   ecs_done;
  logic                   ref_ecs_go;
  logic                   ref_ecs_go_manual;
  logic [           11:0] ref_ecs_go_budget;
  logic                   ecs_lb_req;
  logic [            2:0] ecs_lb_op;
  logic [ UOD_BANK_W-1:0] ecs_lb_bank;
  logic [ UOD_PROW_W-1:0] ecs_lb_prow;
  logic                   ref_lb_ecs_gnt;

  logic                   bist_active = 1'b0;
  logic                   bist_bank_req = 1'b0;
  logic [ UOD_BANK_W-1:0] bist_bank_sel = '0;
  logic                   bist_bank_rel = 1'b0;
  logic                   bist_end_req = 1'b0;
  logic                   ref_bist_gnt;
  logic                   ref_bist_idle;
  logic                   bist_lb_req = 1'b0;
  logic [            2:0] bist_lb_op = UOD_AOP_ACT;
  logic [ UOD_BANK_W-1:0] bist_lb_bank = '0;
  logic [ UOD_PROW_W-1:0] bist_lb_prow = '0;
  logic                   ref_lb_bist_gnt;

  logic                   arr_b_valid;
  logic [            2:0] arr_b_op;
  logic [ UOD_BANK_W-1:0] arr_b_bank;
  logic [ UOD_PROW_W-1:0] arr_b_prow;
  logic                   ref_lb_reset;
  logic [         NB-1:0] ref_busy;
  logic                   ref_init_done;
  logic                   ref_ref_viol_valid;
  logic [ UOD_BANK_W-1:0] ref_ref_viol_bank;
  logic [            3:0] ref_sel_credit;
  logic [UOD_GROUP_W-1:0] ref_sel_ptr;

  uod_ref dut (
      .clk               (clk),
      .rst_n             (rst_n),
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
      .ref_lb_bist_gnt   (ref_lb_bist_gnt),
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
      .ref_sel_ptr       (ref_sel_ptr)
  );

  // ==========================================================================
  // Bench state
  // ==========================================================================

  longint cycle = 0;
  int     errors = 0;
  bit     trace = 0;

  // Self-test period: march stand-in and period checks
  localparam int MARCH_OPEN = 200;
  bit     period_q;
  bit     step_in_period     [NB];
  int     march_state;
  int     march_rows         [ $];
  int     march_bank_m;
  bit     march_held;
  longint march_next;
  longint march_req_since;
  longint march_gnt_wait_max;
  int     march_rows_done;
  int     period_rows0;
  int     period_refs;
  int     period_credit_max;
  int     period_credit_min;
  int     period_steps;
  int     period_overflows;
  longint ref_due_since      [NB];
  longint ref_latency_max;
  int     priority_checks;

  function automatic void fail(input string text);
    errors++;
    $error("[%0d] %s", cycle, text);
  endfunction

  // Slot windows in host cycles: busy s+3..s+L, lane B s+4..s+L+3
  longint slot_s             [NB];
  longint slot_len_m         [NB];
  int     slot_kind          [NB];
  longint prev_win_hi        [NB];
  bit     ref_expect         [NB];
  bit     host_after         [NB];

  // Array row state seen on lane B and the host's lane A
  bit     row_open           [NB];
  longint last_act           [NB];
  longint last_pre           [NB];
  longint last_ref           [NB];

  // Refresh model
  int     credit_m           [NB];
  int     ptr_m              [NB];
  longint init_rise;
  int     refi_count_m;
  bit     tick_prev;
  int     viol_expect        [ $];
  longint viol_due           [ $];
  int     overflow_ticks;
  int     refs_done;
  int     refs_skipped;
  int     viols_seen;

  // Mitigation stand-in
  int     pend_steps         [NB];
  bit     proact_m           [NB];
  bit     any_m              [NB];
  bit     held_m             [NB];
  bit     step_on            [NB];
  int     step_idx           [NB];
  longint step_ready         [NB];
  longint step_end           [NB];
  longint step_go            [NB];
  int     step_kind          [NB];
  bit     step_r2            [NB];
  int     step_ops_m         [NB];
  bit     radius_q1;
  bit     radius_q2;
  int     radius_runs        [ 2];
  bit     mit_hold;
  int     mit_cur;
  int     mit_rr;
  int     steps_started;
  int     steps_done;
  int     kind_count         [ 8];

  // ECS stand-in
  bit     ecs_on;
  int     ecs_state;
  bit     ecs_manual_m;
  longint ecs_go_at;
  longint ecs_waits;
  longint ecs_ready;
  longint ecs_end;
  int     ecs_job_bank;
  int     ecs_budget_m;
  int     ecs_started;
  int     ecs_manual_started;

  // Sweep monitor
  int     sweep_ops;
  int     sweep_seen         [NB] [int];
  bit     sweep_order_ok;
  int     sweep_expect_group;
  int     sweep_expect_bank;
  int     sweep_last;

  // Job log for the share rule
  int     job_log            [ $];

  // Jobs of each bank in its current slot, ECS as -1, and NRR closes
  int     bank_jobs          [NB] [$];
  longint close_due          [NB] [$];
  int     closes_seen;
  int     held_runs          [ 8];

  // Admission check: slack of every running job under the specification's
  // bound, with the exact job count (the design may count more)
  int     job_slack          [NB];
  int     ecs_slack;
  int     admit_checks;

  function automatic longint deadline(input int bank);
    return slot_s[bank] + slot_len_m[bank] + 3;
  endfunction

  // ==========================================================================
  // Model reset
  // ==========================================================================

  task automatic model_reset();
    for (int b = 0; b < NB; b++) begin
      slot_s[b]      = NEVER;
      slot_len_m[b]  = 0;
      slot_kind[b]   = 0;
      prev_win_hi[b] = NEVER;
      ref_expect[b]  = 0;
      host_after[b]  = 0;
      row_open[b]    = 0;
      last_act[b]    = NEVER;
      last_pre[b]    = NEVER;
      last_ref[b]    = NEVER;
      credit_m[b]    = 0;
      ptr_m[b]       = 0;
      pend_steps[b]  = 0;
      proact_m[b]    = 0;
      any_m[b]       = 0;
      held_m[b]      = 0;
      step_on[b]     = 0;
      step_idx[b]    = 0;
      step_ready[b]  = 0;
      step_end[b]    = 0;
      step_go[b]     = 0;
      step_r2[b]     = 1;
      step_ops_m[b]  = step_ops(1);
      step_in_period[b] = 0;
      ref_due_since[b] = -1;
      bank_jobs[b].delete();
      close_due[b].delete();
      sweep_seen[b].delete();
    end
    viol_expect.delete();
    viol_due.delete();
    init_rise          = -1;
    refi_count_m       = 0;
    tick_prev          = 0;
    mit_hold           = 0;
    mit_cur            = 0;
    mit_rr             = 0;
    radius_q1          = 1;
    radius_q2          = 1;
    ecs_on             = 0;
    ecs_state          = 0;
    sweep_ops          = 0;
    sweep_order_ok     = 1;
    sweep_expect_group = 0;
    sweep_expect_bank  = 0;
    period_q           = 0;
    march_state        = 0;
    march_held         = 0;
    march_rows.delete();
  endtask

  // ==========================================================================
  // Per-cycle models and checks
  // ==========================================================================

  logic [NB-1:0] step_busy_q = '0;
  logic          ecs_busy_q = 1'b0;
  logic          ecs_done_q = 1'b0;

  assign mit_step_busy = step_busy_q;
  assign ecs_busy      = ecs_busy_q;
  assign ecs_done      = ecs_done_q;

  always_comb begin
    for (int b = 0; b < NB; b++) begin
      mit_pending[b] = pend_steps[b] > 0;
      mit_proact[b]  = proact_m[b];
      mit_any[b]     = any_m[b] || pend_steps[b] > 0;
      mit_held[b]    = held_m[b];
    end
  end

  always @(posedge clk) begin
    longint t;
    t = cycle;
    if (!rst_n) begin
      step_busy_q <= '0;
      ecs_busy_q  <= 1'b0;
      ecs_done_q  <= 1'b0;
      mit_lb_req  <= 1'b0;
      ecs_lb_req  <= 1'b0;
      bist_bank_req <= 1'b0;
      bist_bank_rel <= 1'b0;
      bist_lb_req <= 1'b0;
      if (arr_b_valid || ref_mit_go || ref_ecs_go || ref_busy != '0) fail("activity during reset");
    end else begin
      check_busy(t);
      check_lane_b(t);
      check_go_radius(t);
      refresh_model(t);
      slot_ends(t);
      nrr_close_model(t);
      mit_model(t);
      ecs_model(t);
      march_model(t);
      period_checks(t);
      period_q = bist_active;
    end
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  function automatic void check_busy(input longint t);
    for (int b = 0; b < NB; b++) begin
      bit expect_busy;
      expect_busy = (t >= slot_s[b] + 3) && (t <= slot_s[b] + slot_len_m[b]);
      if (ref_busy[b] !== expect_busy) begin
        fail($sformatf(
             "busy of bank %0d is %b, slot at %0d length %0d",
             b,
             ref_busy[b],
             slot_s[b],
             slot_len_m[b]
             ));
      end
    end
  endfunction

  // Lane B against the windows and the array's row timing
  function automatic void check_lane_b(input longint t);
    int b;
    if (!arr_b_valid) return;
    b = arr_b_bank;
    if (arr_b_op != UOD_AOP_REFCLR) begin
      bit in_win;
      in_win = (t >= slot_s[b] + 4 && t <= deadline(b)) || (t <= prev_win_hi[b]) || period_q;
      if (!in_win) fail($sformatf("lane B op %0d to bank %0d outside its window", arr_b_op, b));
    end
    case (arr_b_op)
      UOD_AOP_ACT: begin
        if (row_open[b] || t - last_pre[b] < UOD_ARR_TRP || t - last_ref[b] < UOD_ARR_TREF)
          fail($sformatf("lane B ACT to bank %0d too early", b));
        row_open[b] = 1;
        last_act[b] = t;
      end
      UOD_AOP_PRE: begin
        if (!row_open[b] || t - last_act[b] < UOD_ARR_TRAS)
          fail($sformatf("lane B PRE to bank %0d too early", b));
        row_open[b] = 0;
        last_pre[b] = t;
      end
      UOD_AOP_REF, UOD_AOP_REFCLR: begin
        if (row_open[b] || t - last_pre[b] < UOD_ARR_TRP || t - last_ref[b] < UOD_ARR_TREF)
          fail($sformatf("lane B refresh to bank %0d too early", b));
        last_ref[b] = t;
      end
      default: fail("unknown lane B op");
    endcase
    if (ref_lb_reset && arr_b_op != UOD_AOP_ACT) fail("counter reset flag on a non-ACT");
    if (arr_b_op == UOD_AOP_REFCLR) sweep_op(t);
  endfunction

  function automatic void sweep_op(input longint t);
    int g;
    g = int'(arr_b_prow[UOD_GROUP_W-1:0]);
    sweep_ops++;
    if (sweep_seen[arr_b_bank].exists(g)) fail("group swept twice");
    sweep_seen[arr_b_bank][g] = 1;
    if (arr_b_bank != sweep_expect_bank || g != sweep_expect_group) sweep_order_ok = 0;
    if (sweep_expect_bank == NB - 1) begin
      sweep_expect_bank = 0;
      sweep_expect_group = (sweep_expect_group == sweep_last) ? UOD_SPARE_GROUP
          : sweep_expect_group + 1;
    end else begin
      sweep_expect_bank++;
    end
  endfunction

  // Credit and pointer model: ticks every tREFI cycles from init done, one
  // credit per REF, one overflow event per tick naming the lowest bank
  function automatic void refresh_model(input longint t);
    bit exec [NB];
    bit tick;
    int over_bank;
    over_bank = -1;
    for (int b = 0; b < NB; b++) exec[b] = 0;
    if (init_rise < 0 && ref_init_done) init_rise = t;
    if (arr_b_valid && arr_b_op == UOD_AOP_REF) begin
      int b;
      b = arr_b_bank;
      exec[b] = 1;
      if (period_q) begin
        if (credit_m[b] <= 0) fail($sformatf("REF to bank %0d in the period at credit %0d", b,
                                             credit_m[b]));
        period_refs++;
        if (ref_due_since[b] >= 0 && t - ref_due_since[b] > ref_latency_max)
          ref_latency_max = t - ref_due_since[b];
        ref_due_since[b] = -1;
      end else if (!ref_expect[b]) begin
        fail($sformatf("unexpected REF to bank %0d", b));
      end
      ref_expect[b] = 0;
      if (int'(arr_b_prow) != ptr_m[b])
        fail($sformatf("REF to bank %0d group %0d, model %0d", b, arr_b_prow, ptr_m[b]));
      ptr_m[b] = (ptr_m[b] == UOD_SPARE_GROUP) ? 0 : ptr_m[b] + 1;
      refs_done++;
    end
    // Timer: counts from init done, ticks when the count reaches tREFI - 1
    tick = tick_prev;
    tick_prev = ref_init_done && (refi_count_m >= int'(reg_t_refi) - 1);
    refi_count_m = (!ref_init_done || tick_prev) ? 0 : refi_count_m + 1;
    for (int b = 0; b < NB; b++) begin
      if (tick && !exec[b]) begin
        if (credit_m[b] != UOD_CREDIT_MAX) credit_m[b]++;
        else if (over_bank < 0) over_bank = b;
        if (period_q && credit_m[b] == UOD_CREDIT_MAX) period_overflows++;
      end else if (exec[b] && !tick) begin
        credit_m[b]--;
      end
      if (period_q) begin
        if (credit_m[b] > period_credit_max) period_credit_max = credit_m[b];
        if (credit_m[b] < period_credit_min) period_credit_min = credit_m[b];
        if (credit_m[b] > 0 && ref_due_since[b] < 0) ref_due_since[b] = t;
      end
    end
    if (over_bank >= 0) begin
      viol_expect.push_back(over_bank);
      viol_due.push_back(t + VIOL_DUE);
      overflow_ticks++;
    end
    if (ref_ref_viol_valid) begin
      viols_seen++;
      if (viol_expect.size() == 0) begin
        fail("refresh violation not expected");
      end else begin
        if (viol_due[0] != t) fail($sformatf("refresh violation due in cycle %0d", viol_due[0]));
        if (viol_expect[0] != ref_ref_viol_bank) fail("refresh violation bank");
        void'(viol_expect.pop_front());
        void'(viol_due.pop_front());
      end
    end else if (viol_due.size() != 0 && viol_due[0] <= t) begin
      fail("refresh violation missing");
      void'(viol_expect.pop_front());
      void'(viol_due.pop_front());
    end
  endfunction

  // Window end: the bank is closed and out of its row timing, the refresh ran
  // and a host ACT on lane A in the same cycle would find the bank ready
  function automatic void slot_ends(input longint t);
    for (int b = 0; b < NB; b++) begin
      if (t == deadline(b) + 1) begin
        if (row_open[b] || t - last_pre[b] < UOD_ARR_TRP || t - last_ref[b] < UOD_ARR_TREF)
          fail($sformatf("bank %0d not ready at the end of its slot", b));
        if (ref_expect[b]) fail($sformatf("refresh of bank %0d not executed", b));
        if (step_on[b]) fail($sformatf("step of bank %0d still running at slot end", b));
        if (ecs_on && ecs_job_bank == b) fail("ECS chunk still running at slot end");
        if (host_after[b]) begin
          if (arr_b_valid && arr_b_bank == b) fail("lane A and lane B meet on one bank");
          row_open[b]   = 1;
          last_act[b]   = t;
          host_after[b] = 0;
        end
      end
      if (t == deadline(
              b
          ) + 1 + UOD_ARR_TRAS && row_open[b] && last_act[b] == deadline(
              b
          ) + 1) begin
        row_open[b] = 0;
        last_pre[b] = t;
      end
    end
  endfunction

  // An NRR slot dispatched in cycle s + 2 with length L and no job is closed
  // in cycle s + 2 + L, its last cycle, which can be the dispatch cycle of
  // the bank's next slot
  function automatic void nrr_close_model(input longint t);
    for (int b = 0; b < NB; b++) begin
      bit expect_close;
      while (close_due[b].size() != 0 && close_due[b][0] < t) void'(close_due[b].pop_front());
      expect_close = close_due[b].size() != 0 && close_due[b][0] == t;
      if (ref_nrr_close[b] !== expect_close)
        fail($sformatf("NRR close of bank %0d is %b, expected %b", b, ref_nrr_close[b], expect_close
             ));
      if (ref_nrr_close[b]) closes_seen++;
    end
  endfunction

  // Two cycles for each lane B op of every running step, by its radius
  function automatic int running_delay(input int except_bank);
    int n;
    n = 0;
    for (int b = 0; b < NB; b++) if (b != except_bank && step_on[b]) n += step_delay(step_r2[b]);
    return n;
  endfunction

  // A go carries the radius in force two cycles earlier, the one its
  // admission was sized for
  function automatic void check_go_radius(input longint t);
    if (ref_mit_go && ref_mit_go_radius2 !== radius_q2)
      fail($sformatf("go for bank %0d with radius flag %b, MIT_CTL two cycles earlier %b",
                     ref_mit_go_bank, ref_mit_go_radius2, radius_q2));
    radius_q2 = radius_q1;
    radius_q1 = reg_mit_radius2;
  endfunction

  // Every admitted job must meet the bound: its own length plus two cycles
  // for each lane B op of every other job, plus one per own op
  function automatic void check_step_admission(input int bank, input longint t);
    int left, need, delay;
    left  = int'(deadline(bank) - (t - 1));
    need  = step_base(step_r2[bank]) + running_delay(bank) + (ecs_on ? 4 : 0);
    delay = step_delay(step_r2[bank]);
    admit_checks++;
    if (left < need)
      fail($sformatf("step in bank %0d admitted with %0d cycles left, bound %0d", bank, left, need
           ));
    for (int b = 0; b < NB; b++) begin
      if (b != bank && step_on[b]) begin
        if (job_slack[b] < delay)
          fail($sformatf("step admitted over the slack of bank %0d", b));
        job_slack[b] -= delay;
      end
    end
    if (ecs_on) begin
      if (ecs_slack < delay) fail("step admitted over the slack of the ECS chunk");
      ecs_slack -= delay;
    end
    job_slack[bank] = left - need;
  endfunction

  function automatic void check_ecs_admission(input int bank, input longint t);
    int left, limit;
    left  = int'(deadline(bank) - (t - 1));
    limit = left - 3 - running_delay(-1);
    admit_checks++;
    if (int'(ref_ecs_go_budget) > limit)
      fail($sformatf("ECS budget %0d above the bound %0d", ref_ecs_go_budget, limit));
    for (int b = 0; b < NB; b++) begin
      if (step_on[b]) begin
        if (job_slack[b] < 4) fail($sformatf("ECS admitted over the slack of bank %0d", b));
        job_slack[b] -= 4;
      end
    end
    ecs_slack = limit - int'(ref_ecs_go_budget);
  endfunction

  // Step of the go's radius: three or five ACT and PRE pairs, the last ACT
  // resets the counter
  function automatic void mit_model(input longint t);
    if (ref_lb_mit_gnt) begin
      int b;
      b = mit_cur;
      if (!mit_hold || !mit_lb_req) fail("mitigation grant without a request");
      mit_hold = 0;
      if (step_idx[b] % 2 == 0) step_ready[b] = t + UOD_ARR_TRAS;
      else step_ready[b] = t + UOD_ARR_TRP;
      step_idx[b]++;
      if (step_idx[b] == step_ops_m[b]) step_end[b] = t + UOD_ARR_TRP;
    end
    if (ref_mit_go) begin
      int b;
      b = ref_mit_go_bank;
      if (step_on[b]) fail("go for a bank with a running step");
      if (!period_q && (t > slot_s[b] + slot_len_m[b] + 3 || t < slot_s[b] + 2))
        fail("go outside the slot");
      if (period_q && (ref_mit_go_kind != UOD_MJOB_PENDING || pend_steps[b] == 0))
        fail($sformatf("step of kind %0d in the period in bank %0d", ref_mit_go_kind, b));
      if (period_q && march_held && march_bank_m == b) fail("step in the bank the march holds");
      if (period_q) period_steps++;
      step_in_period[b] = period_q;
      step_on[b]    = 1;
      step_idx[b]   = 0;
      step_go[b]    = t;
      step_ready[b] = t + STEP_SETUP;
      step_kind[b]  = ref_mit_go_kind;
      step_r2[b]    = ref_mit_go_radius2;
      step_ops_m[b] = step_ops(ref_mit_go_radius2);
      radius_runs[ref_mit_go_radius2]++;
      kind_count[ref_mit_go_kind]++;
      if (slot_kind[b] == UOD_SLOT_NRR && bank_jobs[b].size() != 0)
        fail($sformatf("second job in the NRR slot of bank %0d", b));
      if (!period_q && (slot_kind[b] == UOD_SLOT_NRR) != (ref_mit_go_kind == UOD_MJOB_NRR))
        fail($sformatf("step kind %0d in a slot of kind %0d", ref_mit_go_kind, slot_kind[b]));
      if (ref_mit_go_kind == UOD_MJOB_HELD) begin
        if (!held_m[b] || pend_steps[b] > 0) fail("held step without a held request or with pending work");
        held_runs[slot_kind[b]]++;
        held_m[b] = 0;
      end
      if (slot_kind[b] == UOD_SLOT_NRR && close_due[b].size() != 0) void'(close_due[b].pop_back());
      bank_jobs[b].push_back(ref_mit_go_kind);
      steps_started++;
      job_log.push_back(ref_mit_go_kind);
      if (trace)
        $display("  [%0d] go bank %0d kind %0d slot %0d", t, b, ref_mit_go_kind, slot_s[b]);
      step_busy_q[b] <= 1'b1;
      if (!period_q) check_step_admission(b, t);
    end
    for (int b = 0; b < NB; b++) begin
      if (step_on[b] && step_idx[b] == step_ops_m[b] && t + 1 == step_end[b]) begin
        step_on[b] = 0;
        step_busy_q[b] <= 1'b0;
        steps_done++;
        if (!step_in_period[b] && step_end[b] > deadline(b))
          fail($sformatf("step of bank %0d overran its slot", b));
        if (step_kind[b] == UOD_MJOB_RFM) any_m[b] = 0;
        if (pend_steps[b] > 0) pend_steps[b]--;
      end
    end
    if (!mit_hold) begin
      for (int k = 1; k <= NB; k++) begin
        int b;
        b = (mit_rr + k) % NB;
        if (!mit_hold && step_on[b] && step_idx[b] < step_ops_m[b] && step_ready[b] <= t + 1) begin
          mit_hold = 1;
          mit_cur  = b;
          mit_rr   = b;
        end
      end
    end
    mit_lb_req   <= mit_hold;
    mit_lb_bank  <= mit_cur[UOD_BANK_W-1:0];
    mit_lb_op    <= (step_idx[mit_cur] % 2 == 0) ? UOD_AOP_ACT : UOD_AOP_PRE;
    mit_lb_prow  <= 18'(1000 + step_idx[mit_cur] / 2);
    // The reset mark stays up on the final PRE, where it has no meaning
    mit_lb_reset <= (step_idx[mit_cur] >= step_ops_m[mit_cur] - 2);
  endfunction

  // ECS chunk: ACT, reads, PRE. A manual chunk closes as soon as it can, an
  // automatic one spends its whole budget, which excludes its lane B waits.
  function automatic void ecs_model(input longint t);
    ecs_done_q <= 1'b0;
    if (ecs_lb_req && !ref_lb_ecs_gnt) ecs_waits++;
    if (ref_lb_ecs_gnt) begin
      if (ecs_state == 1) begin
        ecs_state = 2;
        ecs_ready = ecs_manual_m ? t + UOD_ARR_TRAS
            : ecs_go_at + ecs_budget_m - UOD_ARR_TRP + ecs_waits;
        if (ecs_ready < t + UOD_ARR_TRAS) ecs_ready = t + UOD_ARR_TRAS;
      end else if (ecs_state == 3) begin
        ecs_state = 4;
        ecs_end   = t + UOD_ARR_TRP;
        if (ecs_end > ecs_go_at + ecs_budget_m + ecs_waits) fail("ECS model overran its budget");
      end
    end
    if (ref_ecs_go) begin
      if (ecs_on) fail("ECS go while a chunk runs");
      ecs_on       = 1;
      ecs_state    = 0;
      ecs_go_at    = t;
      ecs_waits    = 0;
      ecs_ready    = t + ECS_SETUP;
      ecs_manual_m = ref_ecs_go_manual;
      ecs_budget_m = ref_ecs_go_budget;
      ecs_job_bank = ecs_bank;
      ecs_started++;
      if (slot_kind[ecs_bank] == UOD_SLOT_NRR) fail("ECS chunk in an NRR slot");
      bank_jobs[ecs_bank].push_back(-1);
      if (ref_ecs_go_manual) ecs_manual_started++;
      job_log.push_back(-1);
      if (trace) $display("  [%0d] ECS go bank %0d budget %0d", t, ecs_bank, ref_ecs_go_budget);
      if (pend_steps[ecs_bank] > 0) fail("ECS go for a bank with pending work");
      if (ecs_budget_m < 24) fail("ECS budget below its minimum");
      ecs_busy_q <= 1'b1;
      check_ecs_admission(ecs_job_bank, t);
    end
    if (ecs_on && ecs_state == 0 && t + 1 >= ecs_ready) ecs_state = 1;
    if (ecs_on && ecs_state == 2 && t + 1 >= ecs_ready) ecs_state = 3;
    if (ecs_on && ecs_state == 4 && t + 1 == ecs_end) begin
      ecs_on = 0;
      ecs_busy_q <= 1'b0;
      ecs_done_q <= 1'b1;
      if (ecs_end > deadline(ecs_job_bank)) fail("ECS chunk overran its slot");
    end
    ecs_lb_req  <= ecs_on && (ecs_state == 1 || ecs_state == 3);
    ecs_lb_op   <= (ecs_state == 1) ? UOD_AOP_ACT : UOD_AOP_PRE;
    ecs_lb_bank <= ecs_job_bank[UOD_BANK_W-1:0];
    ecs_lb_prow <= 18'd77;
  endfunction

  // March stand-in: bank grant, ACT, the row open for MARCH_OPEN cycles, PRE,
  // then the release once tRP has passed
  function automatic void march_model(input longint t);
    bist_bank_rel <= 1'b0;
    case (march_state)
      0: begin
        if (bist_active && !bist_end_req && march_rows.size() != 0) begin
          march_bank_m = march_rows.pop_front();
          march_state = 1;
          march_req_since = t + 1;
          bist_bank_req <= 1'b1;
          bist_bank_sel <= 5'(march_bank_m);
        end
      end
      1: begin
        if (ref_bist_gnt) begin
          if (t - march_req_since > march_gnt_wait_max) march_gnt_wait_max = t - march_req_since;
          march_held = 1;
          march_state = 2;
          bist_bank_req <= 1'b0;
          bist_lb_req <= 1'b1;
          bist_lb_op <= UOD_AOP_ACT;
          bist_lb_bank <= 5'(march_bank_m);
          bist_lb_prow <= 18'(3000 + march_rows_done);
        end
      end
      2: begin
        if (ref_lb_bist_gnt) begin
          bist_lb_req <= 1'b0;
          march_next = t + 1 + MARCH_OPEN;
          march_state = 3;
        end
      end
      3: begin
        if (t + 1 >= march_next) begin
          bist_lb_req <= 1'b1;
          bist_lb_op <= UOD_AOP_PRE;
          march_state = 4;
        end
      end
      4: begin
        if (ref_lb_bist_gnt) begin
          bist_lb_req <= 1'b0;
          march_next = t + 1 + UOD_ARR_TRP;
          march_state = 5;
        end
      end
      default: begin
        if (t + 1 >= march_next) begin
          bist_bank_rel <= 1'b1;
          march_held = 0;
          march_rows_done++;
          march_state = 0;
        end
      end
    endcase
  endfunction

  // Grants, engine priority and the idle level
  function automatic void period_checks(input longint t);
    if (ref_bist_gnt) begin
      int b;
      b = bist_bank_sel;
      if (!bist_active || bist_end_req || !bist_bank_req) fail("march grant outside its rules");
      if (pend_steps[b] > 0 || step_on[b]) fail($sformatf("march grant to bank %0d with work", b));
      if (credit_m[b] > 0) fail($sformatf("march grant to bank %0d at credit %0d", b, credit_m[b]));
    end
    if (bist_active && (mit_lb_req || bist_lb_req) && dut.u_laneb.ref_engine_req) begin
      priority_checks++;
      if (ref_lb_mit_gnt || ref_lb_bist_gnt) fail("lane B passed the refresh engine in the period");
    end
    if (ref_bist_idle) begin
      if (!bist_end_req) fail("idle without the end request");
      if (step_on.or() || march_held) fail("idle with a job running");
      for (int b = 0; b < NB; b++) begin
        if (row_open[b]) fail($sformatf("idle with bank %0d open", b));
        if (t - last_ref[b] < UOD_ARR_TREF - 3) fail($sformatf("idle in the REF hold of bank %0d", b));
      end
    end
    if (!bist_active && (ref_bist_gnt || ref_lb_bist_gnt || ref_bist_idle))
      fail("self-test output outside the period");
  endfunction

  // ==========================================================================
  // Stimulus tasks
  // ==========================================================================

  function automatic int slot_length(input int op);
    case (op)
      UOD_SLOT_REFAB: return reg_t_rfcab;
      UOD_SLOT_REFSB: return reg_t_rfcsb;
      UOD_SLOT_RFM:   return reg_t_rfm;
      UOD_SLOT_NRR:   return reg_t_nrr;
      default:        return reg_t_ecsm;
    endcase
  endfunction

  // Records the windows of a slot on the dispatch bus in the current cycle
  function automatic void record_slot(input int op, input int bank, input bit host);
    if (trace)
      $display("  [%0d] slot op %0d bank %0d length %0d", cycle, op, bank, slot_length(op));
    for (int b = 0; b < NB; b++) begin
      bit covered;
      case (op)
        UOD_SLOT_RFM:   covered = (b == bank);
        UOD_SLOT_NRR:   covered = (b == bank);
        UOD_SLOT_REFSB: covered = (b % UOD_NUM_BA) == (bank % UOD_NUM_BA);
        default:        covered = 1;
      endcase
      if (covered) begin
        if (slot_s[b] + slot_len_m[b] + 3 >= cycle) prev_win_hi[b] = deadline(b);
        slot_s[b]     = cycle - 2;
        slot_len_m[b] = slot_length(op);
        slot_kind[b]  = op;
        host_after[b] = host;
        bank_jobs[b].delete();
        if (op == UOD_SLOT_NRR) close_due[b].push_back(slot_s[b] + 2 + slot_len_m[b]);
        if (op == UOD_SLOT_REFAB || op == UOD_SLOT_REFSB) begin
          if (credit_m[b] > UOD_CREDIT_MIN) ref_expect[b] = 1;
          else refs_skipped++;
        end
      end
    end
  endfunction

  // Drives the dispatch bus in host cycle s + 2
  task automatic slot(input int op, input int bank, input bit host = 0);
    @(posedge clk);
    cmd_slot_valid_p2 <= 1'b1;
    cmd_slot_op_p2    <= 3'(op);
    cmd_slot_bank_p2  <= 5'(bank);
    #1;
    record_slot(op, bank, host);
    @(posedge clk);
    cmd_slot_valid_p2 <= 1'b0;
  endtask

  // RFM to every bank in consecutive cycles
  task automatic rfm_all_banks();
    for (int b = 0; b < NB; b++) begin
      @(posedge clk);
      cmd_slot_valid_p2 <= 1'b1;
      cmd_slot_op_p2    <= UOD_SLOT_RFM;
      cmd_slot_bank_p2  <= 5'(b);
      #1;
      record_slot(UOD_SLOT_RFM, b, 1);
    end
    @(posedge clk);
    cmd_slot_valid_p2 <= 1'b0;
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic wait_quiet();
    int guard;
    guard = 0;
    while ((ref_busy != '0 || step_on.or() || ecs_on || mit_lb_req || ecs_lb_req) && guard < 5000) begin
      @(posedge clk);
      guard++;
    end
    idle(UOD_ARR_TREF + 4);
  endtask

  task automatic do_reset(input bit short_mode, input int k);
    @(negedge clk);
    rst_n = 1'b0;
    row_init_done = 1'b0;
    reg_ref_init_short = short_mode;
    reg_ref_init_k = 4'(k);
    repeat (3) @(negedge clk);
    model_reset();
    sweep_last = short_mode ? ((k >= 13) ? UOD_SPARE_GROUP - 1 : (1 << k) - 1) : UOD_SPARE_GROUP - 1;
    rst_n = 1'b1;
  endtask

  // Sweep after reset: REFCLR count and order, and the done flag timing
  task automatic run_sweep(input int groups, input string label);
    longint start;
    idle(5);
    @(negedge clk);
    row_init_done = 1'b1;
    start = cycle;
    while (!ref_init_done && cycle < start + 400000) @(posedge clk);
    #1;
    if (!ref_init_done) fail({label, ": initialization never finished"});
    if (sweep_ops != groups * NB)
      fail($sformatf("%s: %0d REFCLR ops, expected %0d", label, sweep_ops, groups * NB));
    if (!sweep_order_ok) fail({label, ": REFCLR order differs from groups outer, banks inner"});
    if (init_rise - start != longint'(groups * NB + SWEEP_DRAIN))
      fail($sformatf(
           "%s: done after %0d cycles, expected %0d",
           label,
           init_rise - start,
           groups * NB + SWEEP_DRAIN
           ));
    for (int b = 0; b < NB; b++) begin
      if (sweep_seen[b].num() != groups) fail($sformatf("%s: bank %0d group count", label, b));
      if (!sweep_seen[b].exists(UOD_SPARE_GROUP)) fail($sformatf("%s: spare group missed", label));
    end
    $display("%s: %0d REFCLR ops, ref_init_done %0d cycles after row_init_done", label, sweep_ops,
             init_rise - start);
  endtask

  // Readback of every bank's credit and pointer against the model
  task automatic check_readback(input string label);
    for (int b = 0; b < NB; b++) begin
      @(posedge clk);
      reg_ref_sel <= 5'(b);
      idle(2);
      #1;
      if ($signed(ref_sel_credit) != credit_m[b] || int'(ref_sel_ptr) != ptr_m[b])
        fail($sformatf(
             "%s: bank %0d credit %0d ptr %0d, model %0d %0d",
             label,
             b,
             $signed(
                 ref_sel_credit
             ),
             ref_sel_ptr,
             credit_m[b],
             ptr_m[b]
             ));
    end
  endtask

  // Next cycle at which the tREFI timer ticks
  function automatic longint next_tick_after(input longint t);
    longint k;
    k = (t - init_rise) / longint'(reg_t_refi) + 1;
    return init_rise + k * longint'(reg_t_refi) - 1;
  endfunction

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic test_busy_windows();
    $display("busy windows and lane B windows for every slot kind");
    reg_t_rfcab = 12'd150;
    reg_t_rfcsb = 12'd140;
    reg_t_rfm   = 12'd125;
    reg_t_ecsm  = 12'd130;
    slot(UOD_SLOT_RFM, 7, 1);
    idle(140);
    slot(UOD_SLOT_REFSB, 2, 1);
    idle(160);
    slot(UOD_SLOT_ECSM, 0, 1);
    idle(150);
    slot(UOD_SLOT_REFAB, 0, 1);
    idle(170);
    reg_t_rfcab = UOD_TRFCAB_MIN;
    reg_t_rfcsb = UOD_TRFCSB_MIN;
    reg_t_rfm   = UOD_TRFM_MIN;
    reg_t_ecsm  = UOD_TECSM_MIN;
    // Back-to-back slots on one bank, the second at s + L
    slot(UOD_SLOT_RFM, 9);
    idle(UOD_TRFM_MIN - 2);
    slot(UOD_SLOT_RFM, 9);
    idle(UOD_TRFM_MIN + 10);
    wait_quiet();
  endtask

  task automatic test_pointer_advance();
    int refs_before, skips_before;
    $display("refresh pointer advance in all-bank and same-bank modes");
    refs_before  = refs_done;
    skips_before = refs_skipped;
    for (int i = 0; i < 3; i++) begin
      slot(UOD_SLOT_REFAB, 0);
      idle(UOD_TRFCAB_MIN);
    end
    for (int ba = 0; ba < UOD_NUM_BA; ba++) begin
      slot(UOD_SLOT_REFSB, ba);
      idle(2);
    end
    idle(UOD_TRFCSB_MIN + 10);
    wait_quiet();
    if (refs_done - refs_before + refs_skipped - skips_before != 3 * NB + NB)
      fail("refresh count in the pointer test");
    $display("  %0d refreshes executed, %0d skipped at credit -5", refs_done - refs_before,
             refs_skipped - skips_before);
    check_readback("pointer advance");
  endtask

  // Waits for the chosen phase of a tick, leaving the previous slot time to end
  task automatic wait_phase(input bit late_phase);
    longint tick, offset;
    offset = late_phase ? -900 : 40;
    tick   = next_tick_after(cycle + UOD_TRFCAB_MIN + 4 - offset);
    while (cycle < tick + offset) @(posedge clk);
  endtask

  // Postpone or pull in n REFs at a phase close after or close before a tick
  task automatic credit_case(input bit pull_in, input int n, input bit late_phase, output int viols,
                             output int skips);
    int v0, s0;
    do_reset(1, 0);
    run_sweep(2, "sweep before a credit case");
    v0 = viols_seen;
    s0 = refs_skipped;
    // Steady state: one REFab per interval at the chosen phase
    for (int i = 0; i < 3; i++) begin
      wait_phase(late_phase);
      slot(UOD_SLOT_REFAB, 0);
    end
    if (!pull_in) begin
      // n intervals without a REF, then n + 1 REFs in a burst
      for (int i = 0; i < n; i++) idle(int'(reg_t_refi));
      wait_phase(late_phase);
      for (int i = 0; i <= n; i++) begin
        slot(UOD_SLOT_REFAB, 0);
        idle(UOD_TRFCAB_MIN - 2);
      end
    end else begin
      // n + 1 REFs in a burst, then n intervals without a REF
      wait_phase(late_phase);
      for (int i = 0; i <= n; i++) begin
        slot(UOD_SLOT_REFAB, 0);
        idle(UOD_TRFCAB_MIN - 2);
      end
      for (int i = 0; i < n; i++) idle(int'(reg_t_refi));
    end
    for (int i = 0; i < 2; i++) begin
      wait_phase(late_phase);
      slot(UOD_SLOT_REFAB, 0);
    end
    wait_quiet();
    idle(NB + 4);
    if (viol_expect.size() != 0) fail("refresh violations missing");
    viols = viols_seen - v0;
    skips = refs_skipped - s0;
    $display("  %s %0d at the %s phase: %0d violation events, %0d skipped refreshes",
             pull_in ? "pull-in" : "postpone", n, late_phase ? "late" : "early", viols, skips);
  endtask

  task automatic test_credit();
    int viols, skips;
    $display("refresh credit at both phases (DR-6)");
    reg_t_refi = 16'd2000;
    for (int phase = 0; phase < 2; phase++) begin
      credit_case(0, 4, phase[0], viols, skips);
      if (viols != 0 || skips != 0) fail("four postponed REFs raised a flag or skipped");
      credit_case(1, 4, phase[0], viols, skips);
      if (viols != 0 || skips != 0) fail("four pulled-in REFs raised a flag or skipped");
    end
    credit_case(0, 5, 0, viols, skips);
    if (viols == 0) fail("five postponed REFs at the early phase raised no flag");
    credit_case(1, 5, 1, viols, skips);
    if (skips == 0) fail("five pulled-in REFs at the late phase skipped nothing");
    check_readback("credit");
    reg_t_refi = UOD_TREFI_RST;
  endtask

  // Readback seen in one cycle. The model holds the state from the start of
  // that cycle only after the next edge.
  typedef struct {
    int sel;
    int credit;
    int ptr;
  } sel_view_t;

  function automatic sel_view_t sel_view();
    return '{int'(reg_ref_sel), int'($signed(ref_sel_credit)), int'(ref_sel_ptr)};
  endfunction

  function automatic void sel_compare(input sel_view_t view, input string label);
    if (view.credit != credit_m[view.sel] || view.ptr != ptr_m[view.sel]) begin
      fail($sformatf("%s: bank %0d credit %0d ptr %0d, model %0d %0d", label, view.sel,
                     view.credit, view.ptr, credit_m[view.sel], ptr_m[view.sel]));
    end
  endfunction

  // Called just after an edge, checks the readback of every following cycle
  task automatic track_readback(input int cycles, input string label);
    sel_view_t view;
    repeat (cycles) begin
      view = sel_view();
      @(posedge clk);
      #1;
      sel_compare(view, label);
    end
  endtask

  // Every credit saturated at the tREFI floor: one overflow event per tick,
  // and the readback of a new select in the cycle after it is written
  task automatic test_credit_overflow();
    localparam int SB_BA = 0;
    localparam int OTHER_BA = 1;
    int ticks0, viols0;
    $display("overflow events and readback select at the tREFI floor");
    reg_t_refi = UOD_TREFI_MIN;
    do_reset(1, 0);
    run_sweep(2, "sweep before the overflow case");
    ticks0 = overflow_ticks;
    viols0 = viols_seen;

    // No REF for eight intervals, so the last ticks overflow every bank
    @(posedge clk);
    reg_ref_sel <= 5'(NB - 1);
    #1;
    track_readback(8 * int'(reg_t_refi), "credits rising");
    if (overflow_ticks - ticks0 < 2) fail("fewer than two overflowing ticks");

    // REFSB of one bank address, then a tick that overflows the other banks
    slot(UOD_SLOT_REFSB, SB_BA);
    wait_quiet();
    for (int bg = 0; bg < NB / UOD_NUM_BA; bg++) begin
      sel_view_t view;
      @(posedge clk);
      reg_ref_sel <= 5'(bg * UOD_NUM_BA + SB_BA);
      #1;
      view = sel_view();
      @(posedge clk);
      reg_ref_sel <= 5'(bg * UOD_NUM_BA + OTHER_BA);
      #1;
      sel_compare(view, "refreshed bank selected in the previous cycle");
      view = sel_view();
      @(posedge clk);
      #1;
      sel_compare(view, "other bank selected in the previous cycle");
    end
    track_readback(2 * int'(reg_t_refi), "after the REFsb");

    // Credit and pointer change under a fixed select
    @(posedge clk);
    reg_ref_sel <= 5'(SB_BA);
    #1;
    fork
      track_readback(int'(reg_t_refi), "REFsb under the select");
      slot(UOD_SLOT_REFSB, SB_BA);
    join
    wait_quiet();
    idle(4);
    if (viol_expect.size() != 0) fail("refresh violations missing");
    if (viols_seen - viols0 != overflow_ticks - ticks0)
      fail($sformatf("%0d overflow events for %0d overflowing ticks", viols_seen - viols0,
                     overflow_ticks - ticks0));
    $display("  %0d overflow events for %0d overflowing ticks", viols_seen - viols0,
             overflow_ticks - ticks0);
    reg_t_refi = UOD_TREFI_RST;
  endtask

  // RFM and ECSM at their floors, each followed at once by a host ACT
  task automatic test_floor_slots();
    int started, done, ecs0, manual0;
    $display("RFM and ECSM at floor spacing with radius-2 steps (DR-8)");
    started = steps_started;
    done = steps_done;
    pend_steps[5] = 8;
    slot(UOD_SLOT_RFM, 5, 1);
    for (int i = 0; i < 3; i++) begin
      idle(UOD_TRFM_MIN - 2);
      slot(UOD_SLOT_RFM, 5, 1);
    end
    idle(UOD_TRFM_MIN + 30);
    if (steps_started - started != 4)
      fail($sformatf("%0d RFM steps, expected 4", steps_started - started));
    if (steps_done - done != 4) fail("RFM steps not all completed");
    pend_steps[5] = 0;
    wait_quiet();

    ecs0 = ecs_started;
    manual0 = ecs_manual_started;
    started = steps_started;
    ecs_bank = 5'd12;
    ecs_want = 1'b0;
    pend_steps[12] = 1;
    slot(UOD_SLOT_ECSM, 0, 1);
    idle(UOD_TECSM_MIN - 2);
    slot(UOD_SLOT_ECSM, 0, 1);
    idle(UOD_TECSM_MIN - 2);
    slot(UOD_SLOT_ECSM, 0, 1);
    idle(UOD_TECSM_MIN + 30);
    if (steps_started - started != 1) fail("ECSM with pending work ran no step");
    if (ecs_started - ecs0 != 2 || ecs_manual_started - manual0 != 2) fail("ECSM manual chunks");
    if (kind_count[UOD_MJOB_PENDING] == 0) fail("ECSM step kind");
    wait_quiet();
  endtask

  // Admission model: banks deciding one per cycle, in order, each with the
  // given cycles left in its slot and one step to run
  function automatic int expected_admits(input int lefts[$], input bit radius2);
    int slack[$];
    int admitted;
    admitted = 0;
    foreach (lefts[i]) begin
      bit ok;
      int thr;
      thr = step_base(radius2) + step_delay(radius2) * slack.size();
      ok  = lefts[i] >= thr;
      foreach (slack[j]) if (slack[j] < step_delay(radius2)) ok = 0;
      if (ok) begin
        foreach (slack[j]) slack[j] -= step_delay(radius2);
        slack.push_back(lefts[i] - thr);
        admitted++;
      end
    end
    return admitted;
  endfunction

  // Consecutive single-bank slots of length L
  function automatic int expected_burst(input int len, input int banks, input bit radius2);
    int lefts[$];
    for (int i = 0; i < banks; i++) lefts.push_back(len);
    return expected_admits(lefts, radius2);
  endfunction

  // Beyond about 220 cycles at radius 2, and already at the floor at radius
  // 1, a bank can still be admitted after the first steps end. The static
  // model counts only the first wave, so such bursts are checked for safety
  // and for at least the first wave.
  task automatic rfm_burst(input int len, input bit use_model, input bit radius2 = 1);
    int started, completed, expected, left_pending;
    reg_t_rfm = 12'(len);
    reg_mit_radius2 = radius2;
    started   = steps_started;
    completed = steps_done;
    for (int b = 0; b < NB; b++) pend_steps[b] = 2;
    rfm_all_banks();
    idle(len + 20);
    wait_quiet();
    expected = expected_burst(len, NB, radius2);
    left_pending = 0;
    for (int b = 0; b < NB; b++) if (pend_steps[b] == 2) left_pending++;
    $display("  tRFM %0d, radius %0d: %0d of 32 steps admitted (model %0d), %0d banks left pending",
             len, radius2 ? 2 : 1, steps_started - started, expected, left_pending);
    if (use_model && steps_started - started != expected)
      fail("RFM burst admissions differ from the model");
    if (!use_model && steps_started - started < expected)
      fail("RFM burst admitted less than the first wave of the model");
    if (steps_done - completed != steps_started - started) fail("RFM burst steps not completed");
    for (int b = 0; b < NB; b++) if (pend_steps[b] < 0) fail("RFM burst pending work");
    if (steps_started == started) fail("RFM burst admitted no step");
    for (int b = 0; b < NB; b++) pend_steps[b] = 0;
    reg_t_rfm = UOD_TRFM_MIN;
    reg_mit_radius2 = 1'b1;
  endtask

  task automatic test_rfm_burst();
    $display("32 RFMs in consecutive cycles");
    rfm_burst(UOD_TRFM_MIN, 1);
    rfm_burst(160, 1);
    rfm_burst(400, 0);
    rfm_burst(UOD_TRFM_MIN, 0, 0);
    rfm_burst(160, 0, 0);
  endtask

  // MIT_CTL flipping in every cycle of an RFM burst. Each step runs with the
  // radius that its go carries and is checked against the bound for it.
  task automatic test_radius_flip();
    int r1, r2;
    $display("radius flipping in every cycle of an RFM burst");
    reg_t_rfm = 12'd160;
    r1 = radius_runs[0];
    r2 = radius_runs[1];
    for (int b = 0; b < NB; b++) pend_steps[b] = 1;
    fork
      repeat (220) begin
        @(negedge clk);
        reg_mit_radius2 = ~reg_mit_radius2;
      end
    join_none
    rfm_all_banks();
    idle(220);
    wait_quiet();
    r1 = radius_runs[0] - r1;
    r2 = radius_runs[1] - r2;
    $display("  %0d radius-1 and %0d radius-2 steps", r1, r2);
    if (r1 == 0 || r2 == 0) fail("radius flip: steps of one radius only");
    for (int b = 0; b < NB; b++) pend_steps[b] = 0;
    reg_mit_radius2 = 1'b1;
    reg_t_rfm = UOD_TRFM_MIN;
  endtask

  task automatic test_refab_pending();
    int started;
    $display("REFab with all 32 banks pending");
    started = steps_started;
    for (int b = 0; b < NB; b++) pend_steps[b] = 1;
    slot(UOD_SLOT_REFAB, 0, 1);
    idle(UOD_TRFCAB_MIN + 10);
    wait_quiet();
    $display("  tRFCab %0d: %0d steps admitted", UOD_TRFCAB_MIN, steps_started - started);
    if (steps_started - started < 1) fail("REFab admitted no step");
    reg_t_rfcab = 12'd400;
    started = steps_started;
    slot(UOD_SLOT_REFAB, 0, 1);
    idle(410);
    wait_quiet();
    $display("  tRFCab 400: %0d steps admitted", steps_started - started);
    for (int b = 0; b < NB; b++) pend_steps[b] = 0;
    reg_t_rfcab = UOD_TRFCAB_MIN;
  endtask

  // REFsb slots while RFM steps run in banks of another ba
  task automatic test_refsb_overlap();
    int started;
    $display("REFsb overlapping RFM steps");
    reg_t_rfm = 12'd160;
    started = steps_started;
    pend_steps[1] = 1;
    pend_steps[6] = 1;
    pend_steps[8] = 1;
    slot(UOD_SLOT_RFM, 1, 1);
    slot(UOD_SLOT_RFM, 6, 1);
    idle(10);
    slot(UOD_SLOT_REFSB, 0, 1);
    slot(UOD_SLOT_REFSB, 3, 1);
    idle(200);
    wait_quiet();
    if (steps_started - started < 2) fail("RFM steps beside REFsb");
    reg_t_rfm = UOD_TRFM_MIN;
    for (int b = 0; b < NB; b++) pend_steps[b] = 0;
    check_readback("REFsb overlap");
  endtask

  // ECS against proactive steps in the ECS bank: ECS wins one of four
  task automatic test_share();
    int ecs_runs, pro_runs, streak, max_streak;
    $display("ECS and proactive share");
    reg_t_refi = 16'd200;
    do_reset(1, 0);
    run_sweep(2, "sweep before the share test");
    reg_t_rfcab = UOD_TRFCAB_RST;
    ecs_bank = 5'd3;
    ecs_want = 1'b1;
    proact_m[3] = 1;
    job_log.delete();
    for (int i = 0; i < 12; i++) begin
      slot(UOD_SLOT_REFAB, 0);
      idle(198);
    end
    wait_quiet();
    ecs_runs = 0;
    pro_runs = 0;
    streak = 0;
    max_streak = 0;
    foreach (job_log[i]) begin
      if (job_log[i] < 0) begin
        ecs_runs++;
        streak = 0;
      end else begin
        pro_runs++;
        streak++;
        if (streak > max_streak) max_streak = streak;
      end
    end
    $display("  12 REFab slots: %0d ECS chunks, %0d proactive steps", ecs_runs, pro_runs);
    if (ecs_runs != 3 || pro_runs != 9 || max_streak > 3) fail("share rule");

    // Pending work in the ECS bank keeps ECS out
    proact_m[3]   = 0;
    pend_steps[3] = 1;
    job_log.delete();
    slot(UOD_SLOT_REFAB, 0);
    idle(198);
    wait_quiet();
    if (job_log.size() == 0 || job_log[0] != UOD_MJOB_PENDING) fail("pending bank not mitigated");
    pend_steps[3] = 0;
    ecs_want = 1'b0;
    reg_t_rfcab = UOD_TRFCAB_MIN;
    reg_t_refi = UOD_TREFI_RST;
  endtask

  // Every group of every bank, through the spare group and back to zero
  task automatic test_pointer_wrap();
    $display("refresh pointer wrap after the spare group");
    reg_t_refi = 16'd200;
    do_reset(1, 0);
    run_sweep(2, "sweep before the wrap test");
    for (int i = 0; i <= UOD_NUM_GROUPS; i++) begin
      slot(UOD_SLOT_REFAB, 0);
      idle(198);
    end
    wait_quiet();
    for (int b = 0; b < NB; b++) if (ptr_m[b] != 1) fail("model pointer after the wrap");
    check_readback("pointer wrap");
    reg_t_refi = UOD_TREFI_RST;
  endtask

  // Random slots, lengths and pending work, checked every cycle. A bank gets a
  // new slot only after the host's ACT and PRE that follow the last one.
  task automatic test_random(input int slots);
    int op, bank, gap;
    $display("random slots: %0d", slots);
    for (int i = 0; i < slots; i++) begin
      // Inputs change away from the clock edge to avoid racing the design
      @(negedge clk);
      for (int b = 0; b < NB; b++) begin
        if ($urandom_range(0, 3) == 0) pend_steps[b] = $urandom_range(0, 3);
        proact_m[b] = ($urandom_range(0, 7) == 0);
        any_m[b] = ($urandom_range(0, 1) == 0);
      end
      ecs_want = $urandom_range(0, 1);
      ecs_bank = 5'($urandom_range(0, NB - 1));
      reg_t_rfm = 12'($urandom_range(UOD_TRFM_MIN, 400));
      reg_t_rfcsb = 12'($urandom_range(UOD_TRFCSB_MIN, 400));
      op = $urandom_range(0, 9);
      if (op < 6) begin
        // Burst of RFMs to free banks, in consecutive cycles
        int count;
        count = $urandom_range(1, 12);
        for (int k = 0; k < count; k++) begin
          bank = $urandom_range(0, NB - 1);
          if (ref_busy[bank] || slot_s[bank] + slot_len_m[bank] + 30 >= cycle) continue;
          slot(UOD_SLOT_RFM, bank, $urandom_range(0, 1));
        end
      end else begin
        bank = $urandom_range(0, UOD_NUM_BA - 1);
        for (int k = 0; k < 40 && !free_ba(bank); k++) @(posedge clk);
        if (free_ba(bank)) slot(UOD_SLOT_REFSB, bank, $urandom_range(0, 1));
      end
      gap = $urandom_range(0, 60);
      idle(gap);
    end
    wait_quiet();
    for (int b = 0; b < NB; b++) begin
      pend_steps[b] = 0;
      proact_m[b] = 0;
      any_m[b] = 0;
    end
    ecs_want = 1'b0;
    reg_t_rfm = UOD_TRFM_MIN;
    reg_t_rfcsb = UOD_TRFCSB_MIN;
  endtask

  function automatic bit free_ba(input int ba);
    for (int b = ba; b < NB; b += UOD_NUM_BA)
    if (ref_busy[b] || slot_s[b] + slot_len_m[b] + 30 >= cycle) return 0;
    return 1;
  endfunction

  // Reset in the middle of a step, then a readback in the first cycle
  task automatic test_reset_mid_traffic();
    $display("reset during a running step");
    pend_steps[4] = 1;
    slot(UOD_SLOT_RFM, 4);
    idle(40);
    if (!step_on[4]) fail("step not running before the reset");
    @(negedge clk);
    rst_n = 1'b0;
    idle(3);
    @(negedge clk);
    if (ref_sel_credit != 4'd0 || ref_sel_ptr != '0) fail("readback not at its reset value in reset");
    model_reset();
    reg_ref_sel = 5'd4;
    rst_n = 1'b1;
    @(posedge clk);
    #1;
    if (ref_busy != '0 || arr_b_valid || ref_init_done) fail("state left over after reset");
    @(posedge clk);
    #1;
    if (ref_sel_credit != 4'd0 || ref_sel_ptr != '0) fail("readback after reset");
  endtask

  // ==========================================================================
  // Neighbor refresh tests
  // ==========================================================================

  // Slot commands in consecutive cycles, each to its own bank
  task automatic slot_burst(input int ops[$], input int banks[$]);
    foreach (ops[i]) begin
      @(posedge clk);
      cmd_slot_valid_p2 <= 1'b1;
      cmd_slot_op_p2    <= 3'(ops[i]);
      cmd_slot_bank_p2  <= 5'(banks[i]);
      #1;
      record_slot(ops[i], banks[i], 1);
    end
    @(posedge clk);
    cmd_slot_valid_p2 <= 1'b0;
  endtask

  function automatic void clear_work();
    for (int b = 0; b < NB; b++) begin
      pend_steps[b] = 0;
      proact_m[b]   = 0;
      any_m[b]      = 0;
      held_m[b]     = 0;
    end
    ecs_want = 1'b0;
  endfunction

  // One step of kind NRR, at once on an idle lane B, whatever the bank's work
  task automatic test_nrr_slot();
    int started, ecs0;
    $display("NRR slot runs exactly one step");
    started = steps_started;
    slot(UOD_SLOT_NRR, 5, 1);
    idle(UOD_TNRR_MIN + 10);
    wait_quiet();
    if (steps_started - started != 1 || bank_jobs[5].size() != 1)
      fail("NRR slot at the floor did not run one step");
    if (step_go[5] != slot_s[5] + 4)
      fail($sformatf("NRR step started %0d cycles after the slot dispatch", step_go[5] - slot_s[5] - 2));

    // Pending work, a proactive entry, a held request, ECS wanting the bank
    // and room for three steps
    reg_t_nrr = 12'd400;
    pend_steps[5] = 3;
    proact_m[5] = 1;
    any_m[5] = 1;
    held_m[5] = 1;
    ecs_bank = 5'd5;
    ecs_want = 1'b1;
    ecs0 = ecs_started;
    started = steps_started;
    slot(UOD_SLOT_NRR, 5, 1);
    idle(410);
    wait_quiet();
    if (steps_started - started != 1 || bank_jobs[5].size() != 1 || bank_jobs[5][0] != UOD_MJOB_NRR)
      fail("long NRR slot with pending work did not run exactly one NRR step");
    if (ecs_started != ecs0) fail("ECS ran in an NRR slot");
    if (pend_steps[5] != 2 || !held_m[5]) fail("NRR slot consumed more than one step of work");
    clear_work();
    reg_t_nrr = UOD_TNRR_MIN;
  endtask

  // NRR slots that end without a step while lane B serves other slots
  task automatic test_nrr_close();
    int ops[$], banks[$];
    int closes0, started;
    $display("NRR slots closed while lane B is loaded");
    closes0 = closes_seen;
    for (int b = 0; b < 30; b++) begin
      pend_steps[b] = 2;
      ops.push_back(UOD_SLOT_RFM);
      banks.push_back(b);
    end
    ops.push_back(UOD_SLOT_NRR);
    banks.push_back(31);
    slot_burst(ops, banks);
    idle(UOD_TNRR_MIN + 20);
    wait_quiet();
    if (closes_seen - closes0 != 1 || bank_jobs[31].size() != 0)
      fail("loaded NRR slot not closed without a step");

    // Two NRR slots dispatched two cycles apart that end in the same cycle
    ops.delete();
    banks.delete();
    for (int b = 0; b < 29; b++) begin
      ops.push_back(UOD_SLOT_RFM);
      banks.push_back(b);
    end
    slot_burst(ops, banks);
    reg_t_nrr = UOD_TNRR_MIN + 2;
    slot(UOD_SLOT_NRR, 30, 1);
    @(negedge clk);
    reg_t_nrr = UOD_TNRR_MIN;
    slot(UOD_SLOT_NRR, 29, 1);
    idle(UOD_TNRR_MIN + 20);
    wait_quiet();
    if (closes_seen - closes0 != 3) fail("two NRR slots ending in one cycle not both closed");

    // An NRR slot after a closed one on the same bank, at s + L
    started = steps_started;
    slot(UOD_SLOT_NRR, 31, 1);
    idle(UOD_TNRR_MIN - 2);
    slot(UOD_SLOT_NRR, 31, 1);
    idle(UOD_TNRR_MIN + 20);
    wait_quiet();
    if (steps_started - started != 2) fail("back-to-back NRR slots did not run a step each");
    clear_work();
  endtask

  // Held requests in REFab and REFsb ahead of proactive steps and ECS, never
  // in RFM, ECSM or NRR slots
  task automatic test_held();
    int held0, ecs0;
    $display("held requests in REFab and REFsb slots");
    reg_t_rfcab = 12'd400;
    reg_t_rfcsb = 12'd300;
    held_m[3] = 1;
    proact_m[3] = 1;
    held_m[7] = 1;
    pend_steps[7] = 1;
    held_m[10] = 1;
    ecs_bank = 5'd10;
    ecs_want = 1'b1;
    slot(UOD_SLOT_REFAB, 0);
    idle(410);
    wait_quiet();
    if (bank_jobs[3].size() < 2 || bank_jobs[3][0] != UOD_MJOB_HELD ||
        bank_jobs[3][1] != UOD_MJOB_PROACT)
      fail("REFab: held request not run ahead of the proactive step");
    if (bank_jobs[7].size() < 2 || bank_jobs[7][0] != UOD_MJOB_PENDING ||
        bank_jobs[7][1] != UOD_MJOB_HELD)
      fail("REFab: pending step not run ahead of the held request");
    if (bank_jobs[10].size() < 2 || bank_jobs[10][0] != UOD_MJOB_HELD || bank_jobs[10][1] != -1)
      fail("REFab: held request not run ahead of ECS in the ECS bank");
    for (int b = 0; b < NB; b++) if (held_m[b]) fail("REFab left a held request");
    clear_work();

    held_m[5]   = 1;
    proact_m[5] = 1;
    held_m[6]   = 1;
    slot(UOD_SLOT_REFSB, 1);
    idle(310);
    wait_quiet();
    if (bank_jobs[5].size() < 1 || bank_jobs[5][0] != UOD_MJOB_HELD)
      fail("REFsb: held request not run ahead of the proactive step");
    if (!held_m[6] || bank_jobs[6].size() != 0) fail("REFsb ran a held request of an uncovered bank");
    clear_work();

    held0 = kind_count[UOD_MJOB_HELD];
    held_m[9] = 1;
    any_m[9] = 1;
    slot(UOD_SLOT_RFM, 9, 1);
    idle(UOD_TRFM_MIN + 10);
    wait_quiet();
    if (bank_jobs[9].size() != 1 || bank_jobs[9][0] != UOD_MJOB_RFM) fail("RFM with a held request");
    any_m[9] = 0;
    ecs_bank = 5'd9;
    ecs0 = ecs_started;
    slot(UOD_SLOT_ECSM, 0, 1);
    idle(UOD_TECSM_MIN + 10);
    wait_quiet();
    if (ecs_started - ecs0 != 1 || bank_jobs[9].size() != 1 || bank_jobs[9][0] != -1)
      fail("ECSM with a held request in the ECS bank");
    slot(UOD_SLOT_NRR, 9, 1);
    idle(UOD_TNRR_MIN + 10);
    wait_quiet();
    if (bank_jobs[9].size() != 1 || bank_jobs[9][0] != UOD_MJOB_NRR) fail("NRR with a held request");
    if (kind_count[UOD_MJOB_HELD] != held0 || !held_m[9]) fail("held request run outside REFab and REFsb");
    if (held_runs[UOD_SLOT_REFAB] == 0 || held_runs[UOD_SLOT_REFSB] == 0)
      fail("no held request run in REFab or REFsb");
    clear_work();
    reg_t_rfcab = UOD_TRFCAB_MIN;
    reg_t_rfcsb = UOD_TRFCSB_MIN;
  endtask

  // A REF slot with the given work and nothing else on lane B. The work banks
  // get their REFs first, pending work ahead of held requests ahead of
  // proactive candidates, and the k-th decides with L - REF_DECIDE - k left.
  task automatic ref_order_case(input int op, input int bank, input int len, input bit radius2,
                                input bit [NB-1:0] pend_banks, input bit [NB-1:0] held_banks,
                                input bit [NB-1:0] proact_banks, input bit [NB-1:0] expect_held);
    int order[$], lefts[$];
    int started, expected;
    clear_work();
    reg_mit_radius2 = radius2;
    if (op == UOD_SLOT_REFAB) reg_t_rfcab = 12'(len);
    else reg_t_rfcsb = 12'(len);
    for (int b = 0; b < NB; b++) begin
      if (pend_banks[b]) pend_steps[b] = 1;
      if (held_banks[b]) held_m[b] = 1;
      if (proact_banks[b]) proact_m[b] = 1;
    end
    for (int b = 0; b < NB; b++) if (pend_steps[b] > 0) order.push_back(b);
    for (int b = 0; b < NB; b++) if (held_m[b] && pend_steps[b] == 0) order.push_back(b);
    for (int b = 0; b < NB; b++) if (proact_m[b] && !held_m[b] && pend_steps[b] == 0) order.push_back(b);
    foreach (order[k]) begin
      if (credit_m[order[k]] == UOD_CREDIT_MIN) fail("refresh order case: work bank skips its REF");
      lefts.push_back(len - REF_DECIDE - (k + 1));
    end
    expected = expected_admits(lefts, radius2);
    started  = steps_started;
    slot(op, bank);
    idle(len + 10);
    wait_quiet();
    $display("  %s %0d, radius %0d, %0d work banks, last bank %0d: %0d steps (model %0d)",
             op == UOD_SLOT_REFAB ? "REFab" : "REFsb", len, radius2 ? 2 : 1, order.size(),
             order[order.size()-1], steps_started - started, expected);
    if (steps_started - started != expected)
      fail("refresh order case: steps admitted differ from the model");
    for (int b = 0; b < NB; b++) begin
      if (expect_held[b] && (held_m[b] || bank_jobs[b].size() == 0 || bank_jobs[b][0] != UOD_MJOB_HELD))
        fail($sformatf("refresh order case: held request of bank %0d not run in its slot", b));
    end
    clear_work();
  endtask

  function automatic bit [NB-1:0] bank_bit(int b);
    return {{(NB - 1) {1'b0}}, 1'b1} << b;
  endfunction

  // Work of the last banks in refresh order at the slot floors and the reset
  // lengths, both radii
  task automatic test_ref_order();
    $display("held and pending steps late in the refresh order");
    reg_t_refi = 16'd200;
    do_reset(1, 0);
    run_sweep(2, "sweep before the refresh order test");
    ref_order_case(UOD_SLOT_REFSB, 0, UOD_TRFCSB_MIN, 0, '0, bank_bit(28), '0, bank_bit(28));
    ref_order_case(UOD_SLOT_REFSB, 0, UOD_TRFCSB_MIN, 1, '0, bank_bit(28), '0, bank_bit(28));
    ref_order_case(UOD_SLOT_REFSB, 3, UOD_TRFCSB_MIN, 1, '0, bank_bit(31), '0, bank_bit(31));
    ref_order_case(UOD_SLOT_REFAB, 0, UOD_TRFCAB_MIN, 0, '0, bank_bit(31), '0, bank_bit(31));
    ref_order_case(UOD_SLOT_REFAB, 0, UOD_TRFCAB_MIN, 1, '0, bank_bit(31), '0, bank_bit(31));
    ref_order_case(UOD_SLOT_REFAB, 0, UOD_TRFCAB_RST, 0, '0, bank_bit(31), '0, bank_bit(31));
    ref_order_case(UOD_SLOT_REFAB, 0, UOD_TRFCAB_RST, 1, '0, bank_bit(31), '0, bank_bit(31));
    ref_order_case(UOD_SLOT_REFSB, 1, UOD_TRFCSB_RST, 1, '0, bank_bit(29), '0, bank_bit(29));
    ref_order_case(UOD_SLOT_REFAB, 0, UOD_TRFCAB_MIN, 1, '0, bank_bit(30), bank_bit(2), bank_bit(30));
    ref_order_case(UOD_SLOT_REFAB, 0, UOD_TRFCAB_MIN, 1, '0, bank_bit(16) | bank_bit(21), '0, bank_bit(16));
    ref_order_case(UOD_SLOT_REFAB, 0, UOD_TRFCAB_MIN, 1, bank_bit(31), bank_bit(0), '0, '0);
    ref_order_case(UOD_SLOT_REFSB, 3, UOD_TRFCSB_MIN, 0, bank_bit(27) | bank_bit(31), '0, '0, '0);
    ref_order_case(UOD_SLOT_REFAB, 0, UOD_TRFCAB_MIN, 0, bank_bit(7) | bank_bit(15) | bank_bit(23) | bank_bit(31), '0, '0, '0);
    ref_order_case(UOD_SLOT_REFAB, 0, UOD_TRFCAB_MIN, 0, bank_bit(3) | bank_bit(7) | bank_bit(15) | bank_bit(23) | bank_bit(31), '0, '0, '0);
    ref_order_case(UOD_SLOT_REFAB, 0, UOD_TRFCAB_MIN, 0, '0, bank_bit(3) | bank_bit(31), '0, bank_bit(3) | bank_bit(31));
    reg_mit_radius2 = 1'b1;
    reg_t_rfcab = UOD_TRFCAB_MIN;
    reg_t_rfcsb = UOD_TRFCSB_MIN;
    reg_t_refi = UOD_TREFI_RST;
  endtask

  // Random NRR slots beside RFM and REFsb slots, with random held requests
  task automatic test_random_nrr(input int slots);
    int bank, gap;
    $display("random slots with NRR: %0d", slots);
    for (int i = 0; i < slots; i++) begin
      @(negedge clk);
      for (int b = 0; b < NB; b++) begin
        if ($urandom_range(0, 3) == 0) pend_steps[b] = $urandom_range(0, 2);
        proact_m[b] = ($urandom_range(0, 7) == 0);
        any_m[b] = ($urandom_range(0, 1) == 0);
        if ($urandom_range(0, 5) == 0) held_m[b] = 1;
      end
      ecs_want = $urandom_range(0, 1);
      if (!ecs_on) ecs_bank = 5'($urandom_range(0, NB - 1));
      reg_t_nrr = 12'($urandom_range(UOD_TNRR_MIN, 300));
      reg_t_rfm = 12'($urandom_range(UOD_TRFM_MIN, 300));
      case ($urandom_range(0, 2))
        0, 1: begin
          int count;
          count = $urandom_range(1, 12);
          for (int k = 0; k < count; k++) begin
            bank = $urandom_range(0, NB - 1);
            if (ref_busy[bank] || slot_s[bank] + slot_len_m[bank] + 30 >= cycle) continue;
            slot(($urandom_range(0, 1) == 0) ? UOD_SLOT_NRR : UOD_SLOT_RFM, bank, 1);
          end
        end
        default: begin
          bank = $urandom_range(0, UOD_NUM_BA - 1);
          for (int k = 0; k < 400 && !free_ba(bank); k++) @(posedge clk);
          if (free_ba(bank)) slot(UOD_SLOT_REFSB, bank, 1);
        end
      endcase
      gap = $urandom_range(0, 60);
      idle(gap);
    end
    wait_quiet();
    clear_work();
    reg_t_nrr = UOD_TNRR_MIN;
    reg_t_rfm = UOD_TRFM_MIN;
  endtask

  // ==========================================================================
  // Self-test period tests
  // ==========================================================================

  task automatic period_begin();
    @(negedge clk);
    bist_active = 1'b1;
    period_credit_max = -100;
    period_credit_min = 100;
    period_refs = 0;
    period_steps = 0;
    period_overflows = 0;
    ref_latency_max = 0;
    march_gnt_wait_max = 0;
    period_rows0 = march_rows_done;
    for (int b = 0; b < NB; b++) ref_due_since[b] = -1;
  endtask

  // End request, then the idle level, then the period falls. Nothing may
  // happen on lane B or in the go and grant outputs after that.
  task automatic period_finish(input int limit, output longint wait_cycles);
    longint start;
    int quiet, refs0;
    @(negedge clk);
    bist_end_req = 1'b1;
    start = cycle;
    refs0 = refs_done;
    do begin
      @(posedge clk);
      #1;
    end while (!ref_bist_idle && cycle < start + limit);
    wait_cycles = cycle - start;
    if (!ref_bist_idle) fail($sformatf("no idle within %0d cycles of the end request", limit));

    // The REFs granted in the cycle before the request and in its first
    // cycle may still issue, and no later one
    if (refs_done - refs0 > 2)
      fail($sformatf("%0d REFs issued after the end request", refs_done - refs0));
    @(negedge clk);
    bist_active  = 1'b0;
    bist_end_req = 1'b0;
    quiet = 0;
    repeat (40) begin
      @(posedge clk);
      #1;
      if (arr_b_valid || ref_mit_go || ref_ecs_go || ref_busy != '0 || ref_bist_gnt) quiet++;
    end
    if (quiet != 0) fail("activity after the period fell");
  endtask

  function automatic void period_report(input string label);
    $display("  %s: %0d REFs, %0d steps, %0d march rows, credit %0d to %0d, REF latency %0d",
             label, period_refs, period_steps, march_rows_done - period_rows0, period_credit_min,
             period_credit_max, ref_latency_max);
    if (period_overflows != 0) fail({label, ": credit overflow in the period"});
    if (period_credit_max > UOD_CREDIT_MAX || period_credit_min < UOD_CREDIT_MIN)
      fail({label, ": credit out of range"});
  endfunction

  // Refresh by credit alone: every tick refreshes every bank once
  task automatic test_period_refresh();
    longint wait_cycles;
    int refs0;
    $display("test period: refresh by credit");
    reg_t_refi = 16'd200;
    do_reset(1, 0);
    run_sweep(2, "sweep before the period");
    idle(50);
    period_begin();
    refs0 = refs_done;
    idle(20 * 200);
    period_finish(200, wait_cycles);
    period_report("refresh only");
    if (period_refs < 19 * NB || period_refs > 21 * NB) fail("period REF count");
    if (period_credit_max > 1) fail("credit above 1 in an idle period");
    if (ref_latency_max > NB + 8) fail("REF latency in an idle period");
    $display("  idle %0d cycles after the end request", wait_cycles);
    check_readback("after the refresh period");

    // A REFab right after the period behaves as ever
    slot(UOD_SLOT_REFAB, 0, 1);
    idle(UOD_TRFCAB_MIN + 10);
    wait_quiet();
  endtask

  // March rows in a few banks at the floor tREFI, with pending work raised
  // in the march bank while a row runs
  task automatic test_period_march();
    longint wait_cycles;
    int rows0;
    $display("test period: march rows, refresh between rows, pending work first");
    reg_t_refi = 16'd200;
    period_begin();
    rows0 = march_rows_done;
    for (int i = 0; i < 12; i++) march_rows.push_back(i < 8 ? 0 : 1);
    while (!march_held) @(posedge clk);
    idle(30);
    @(negedge clk);
    pend_steps[0] = 2;
    while (march_rows.size() != 0 || march_state != 0) @(posedge clk);
    if (pend_steps[0] != 0) fail("pending work in the march bank not served between rows");
    idle(20);
    period_finish(400, wait_cycles);
    period_report("march");
    if (march_rows_done - rows0 != 12) fail("march rows not all run");
    if (period_steps != 2) fail("steps in the march test");
    $display("  longest bank grant wait %0d cycles", march_gnt_wait_max);
    wait_quiet();
  endtask

  // Waves of steps back to back in eight banks beside the march, tREFI 200
  task automatic test_period_steps();
    longint wait_cycles;
    $display("test period: steps back to back beside the march at tREFI 200");
    reg_t_refi = 16'd200;
    period_begin();
    @(negedge clk);
    for (int b = 0; b < 8; b++) pend_steps[b] = 30;
    for (int i = 0; i < 16; i++) march_rows.push_back(8 + i % 4);
    while ((pend_steps[0] + pend_steps[1] + pend_steps[2] + pend_steps[3] + pend_steps[4] +
            pend_steps[5] + pend_steps[6] + pend_steps[7]) != 0 || march_rows.size() != 0 ||
           march_state != 0)
    @(posedge clk);
    period_finish(400, wait_cycles);
    period_report("steps");
    if (period_steps != 240) fail($sformatf("%0d steps in the period, expected 240", period_steps));
    if (priority_checks == 0) fail("engine priority never exercised");
    wait_quiet();
  endtask

  // End request with a step running, a march row open and REFs just due
  task automatic test_period_end();
    longint wait_cycles, tick;
    int due, granted;
    $display("test period: end with a step, a march row and REFs in flight");
    reg_t_refi = 16'd200;
    period_begin();
    @(negedge clk);
    pend_steps[3] = 1;
    march_rows.push_back(5);
    while (!step_on[3] || !march_held) @(posedge clk);
    tick = next_tick_after(cycle);
    while (cycle < tick + 3) @(posedge clk);
    period_finish(400, wait_cycles);
    due = 0;
    for (int b = 0; b < NB; b++) if (credit_m[b] > 0) due++;
    $display("  idle %0d cycles after the end request, %0d banks left with credit above 0",
             wait_cycles, due);
    period_report("end");
    if (due == 0) fail("no REF was withdrawn by the end request");
    if (step_on[3] || march_held) fail("job left running at the end");
    check_readback("after the end");
    slot(UOD_SLOT_REFAB, 0, 1);
    idle(UOD_TRFCAB_MIN + 10);
    wait_quiet();
    reg_t_refi = UOD_TREFI_RST;
  endtask

  task automatic test_period();
    test_period_refresh();
    test_period_march();
    test_period_steps();
    test_period_end();
    $display("period: engine priority checked in %0d cycles", priority_checks);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    string only;
    trace = $test$plusargs("trace");
    if (!$value$plusargs("UOD_TEST=%s", only)) only = "ref_unit";
    ecs_bank = '0;
    ecs_want = 1'b0;
    model_reset();
    for (int k = 0; k < 8; k++) begin
      kind_count[k] = 0;
      held_runs[k]  = 0;
    end
    radius_runs = '{0, 0};

    if (only == "ref_test") begin
      do_reset(1, 0);
      run_sweep(2, "short sweep k=0");
      test_period();
      if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
      $display("TEST PASSED");
      $finish;
    end

    if (only == "ref_nrr") begin
      do_reset(1, 0);
      run_sweep(2, "short sweep k=0");
      test_nrr_slot();
      test_nrr_close();
      test_held();
      test_random_nrr(300);
      test_ref_order();
      $display("NRR closes %0d, held requests run %0d (REFsb %0d), steps %0d, ECS chunks %0d",
               closes_seen, kind_count[UOD_MJOB_HELD], held_runs[UOD_SLOT_REFSB], steps_done,
               ecs_started);
      if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
      $display("TEST PASSED");
      $finish;
    end

    do_reset(0, 0);
    run_sweep(UOD_NUM_GROUPS, "full sweep");
    do_reset(1, 3);
    run_sweep(9, "short sweep k=3");
    do_reset(1, 0);
    run_sweep(2, "short sweep k=0");

    test_busy_windows();
    test_pointer_advance();
    test_floor_slots();
    test_rfm_burst();
    test_radius_flip();
    test_refab_pending();
    test_refsb_overlap();
    test_share();
    test_credit();
    test_credit_overflow();
    test_random(400);
    test_pointer_wrap();
    test_reset_mid_traffic();
    do_reset(1, 1);
    run_sweep(3, "short sweep after a mid-traffic reset");
    test_period();

    $display("refreshes %0d, skipped %0d, steps %0d, ECS chunks %0d, violations %0d", refs_done,
             refs_skipped, steps_done, ecs_started, viols_seen);
    $display("admission checks %0d", admit_checks);
    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
