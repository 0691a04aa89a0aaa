// ============================================================================
// uod_mit_bank.v : aggressor table, pending list and step of one bank
// ============================================================================

module uod_mit_bank (
    input wire clk,
    input wire rst_n,

    // Thresholds
    input wire [10:0] thr_int,
    input wire [10:0] thr_next,
    input wire [10:0] reg_mit_pthr,
    input wire        reg_mit_radius2,

    // Lookup of an ACT on either lane (cycle a)
    input  wire        lk_valid,
    input  wire [17:0] lk_prow,
    output wire        lk_hit,
    output wire [ 4:0] lk_idx,
    output wire [10:0] lk_cnt,

    // Count update of that ACT (cycle a+2)
    input  wire        up_valid,
    input  wire        up_lane_b,
    input  wire [17:0] up_prow,
    input  wire [10:0] up_a_cnt,
    input  wire [10:0] up_b_cnt,
    input  wire        up_hot,
    input  wire        up_reset,
    input  wire        up_hit,
    input  wire [ 4:0] up_idx,
    input  wire        up_lk_same,
    output wire        up_ovf,

    // Step start
    input wire       go,
    input wire [1:0] go_kind,

    // Lane B operations of the running step
    output wire        op_ready,
    output wire [ 2:0] op_index,
    output wire        op_pre,
    output reg  [17:0] step_prow,
    input  wire        op_gnt,
    input  wire        op_skip,

    // Status
    output wire step_busy,
    output wire hot_any,
    output reg  pending,
    output reg  proact,
    output reg  any
);

  /* verilator lint_off UNUSEDPARAM */
  `include "uod_geom.vh"
  `include "uod_ops.vh"
  `include "uod_timing.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TAB_N = 12;
  localparam integer LIST_N = 6;
  localparam integer ENT_N = TAB_N + LIST_N;
  localparam integer IDX_W = 5;
  localparam integer KEY_W = UOD_CNT_W + 2;
  localparam integer TIMER_W = 5;

  // Step states
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_SEL1 = 3'd1;
  localparam [2:0] ST_SEL2 = 3'd2;
  localparam [2:0] ST_RUN = 3'd3;
  localparam [2:0] ST_DONE = 3'd4;

  // Step operations: victims at -2, -1, +1, +2, then the aggressor
  localparam [2:0] OP_M2 = 3'd0;
  localparam [2:0] OP_M1 = 3'd1;
  localparam [2:0] OP_P1 = 3'd2;
  localparam [2:0] OP_P2 = 3'd3;
  localparam [2:0] OP_AGG = 3'd4;

  localparam integer TRAS_WAIT_N = UOD_ARR_TRAS - 1;
  localparam integer TRP_WAIT_N = UOD_ARR_TRP - 1;
  localparam [TIMER_W-1:0] TRAS_WAIT = TRAS_WAIT_N[TIMER_W-1:0];
  localparam [TIMER_W-1:0] TRP_WAIT = TRP_WAIT_N[TIMER_W-1:0];

  integer                       i;

  // ==========================================================================
  // Entries: 0 to 11 aggressor table, 12 to 17 pending list
  // ==========================================================================

  reg     [          ENT_N-1:0] ent_valid;
  reg     [     UOD_PROW_W-1:0] ent_prow     [0:ENT_N-1];
  reg     [      UOD_CNT_W-1:0] ent_cnt      [0:ENT_N-1];
  reg     [          ENT_N-1:0] ent_wave;
  reg     [          ENT_N-1:0] ent_gen;
  reg     [          ENT_N-1:0] ent_hot;

  reg                           serve_gen;
  reg                           step_gen;

  wire    [          ENT_N-1:0] ent_wave_hot;
  wire    [          ENT_N-1:0] ent_proact;
  wire    [    ENT_N*KEY_W-1:0] best_keys;
  wire    [TAB_N*UOD_CNT_W-1:0] low_keys;
  wire    [          TAB_N-1:0] low_cand;

  genvar e;
  generate
    for (e = 0; e < ENT_N; e = e + 1) begin : g_ent
      assign ent_wave_hot[e] = ent_hot[e] & ent_wave[e];
      assign ent_proact[e] = ent_cnt[e] >= reg_mit_pthr;
      assign best_keys[e*KEY_W+:KEY_W] = {
        ent_wave_hot[e], ent_wave_hot[e] & (ent_gen[e] == serve_gen), ent_cnt[e]
      };
      if (e < TAB_N) begin : g_tab
        assign low_cand[e] = ~ent_hot[e];
        assign low_keys[e*UOD_CNT_W+:UOD_CNT_W] = ent_valid[e] ? ent_cnt[e] : {UOD_CNT_W{1'b0}};
      end
    end
  endgenerate

  assign hot_any = |ent_hot;

  // ==========================================================================
  // Highest entry and lowest cold table entry, registered
  // ==========================================================================

  wire                 best_found_c;
  wire [    IDX_W-1:0] best_idx_c;
  wire [    KEY_W-1:0] best_key_c;
  wire                 low_found_c;
  wire [    IDX_W-1:0] low_idx_c;
  wire [UOD_CNT_W-1:0] low_key_c;
  wire [    ENT_N-1:0] best_win_c;
  wire [    TAB_N-1:0] low_win_c;

  uod_mit_pick #(
      .NUM   (ENT_N),
      .KEY_W (KEY_W),
      .IDX_W (IDX_W),
      .LOWEST(0)
  ) u_best (
      .cand (ent_valid),
      .keys (best_keys),
      .found(best_found_c),
      .idx  (best_idx_c),
      .key  (best_key_c),
      .win  (best_win_c)
  );

  uod_mit_pick #(
      .NUM   (TAB_N),
      .KEY_W (UOD_CNT_W),
      .IDX_W (IDX_W),
      .LOWEST(1)
  ) u_low (
      .cand (low_cand),
      .keys (low_keys),
      .found(low_found_c),
      .idx  (low_idx_c),
      .key  (low_key_c),
      .win  (low_win_c)
  );

  // The winner's MIT_PTHR flag is compared ahead of the pick and selected by
  // its one-hot win, to keep a compare off the end of the pick.
  wire                 best_proact_c = |(best_win_c & ent_proact);

  reg                  best_found;
  reg  [    IDX_W-1:0] best_idx;
  reg  [    KEY_W-1:0] best_key;
  reg                  low_found;
  reg  [    IDX_W-1:0] low_idx;
  reg  [    TAB_N-1:0] low_win;
  reg  [UOD_CNT_W-1:0] low_cnt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_found <= 1'b0;
      best_idx   <= {IDX_W{1'b0}};
      best_key   <= {KEY_W{1'b0}};
      low_found  <= 1'b0;
      low_idx    <= {IDX_W{1'b0}};
      low_win    <= {TAB_N{1'b0}};
      low_cnt    <= {UOD_CNT_W{1'b0}};
    end else begin
      best_found <= best_found_c;
      best_idx   <= best_idx_c;
      best_key   <= best_key_c;
      low_found  <= low_found_c;
      low_idx    <= low_idx_c;
      low_win    <= low_win_c;
      low_cnt    <= low_key_c;
    end
  end

  wire [UOD_CNT_W-1:0] best_cnt = best_key[UOD_CNT_W-1:0];
  wire                 best_wave_hot = best_key[KEY_W-1];
  wire                 best_gen = best_key[KEY_W-2] ? serve_gen : ~serve_gen;
  wire                 best_hot = best_found & (best_cnt >= thr_int);

  // ==========================================================================
  // Count update and insertion (cycle a+2)
  // ==========================================================================

  reg  [    ENT_N-1:0] list_free_onehot;
  reg                  list_free;

  always @* begin
    list_free_onehot = {ENT_N{1'b0}};
    list_free = 1'b0;
    for (i = TAB_N; i < ENT_N; i = i + 1) begin
      if (!ent_valid[i] && !list_free) begin
        list_free_onehot[i] = 1'b1;
        list_free = 1'b1;
      end
    end
  end

  // Compares run on both lanes' counts ahead of the lane select, whose bank
  // decode arrives late and has a wide fan-out.
  wire [ UOD_CNT_W-1:0] up_cnt = up_lane_b ? up_b_cnt : up_a_cnt;
  wire                  tab_below_a = low_cnt < up_a_cnt;
  wire                  tab_below_b = low_cnt < up_b_cnt;
  wire                  up_mine = up_lane_b & step_busy;
  wire                  up_wave = up_mine & up_hot;
  wire                  tab_ok = low_found & (up_lane_b ? tab_below_b : tab_below_a);
  wire                  up_miss = up_valid & ~up_reset & ~up_hit;
  wire                  put_list = up_miss & up_hot & list_free & (up_lane_b | ~tab_ok);
  wire                  put_tab = up_miss & tab_ok & ~put_list;
  reg  [UOD_PROW_W-1:0] best_prow;

  // Entry reads by index, written as muxes over the 18 entries only
  always @* begin
    best_prow = {UOD_PROW_W{1'b0}};
    for (i = 0; i < ENT_N; i = i + 1) begin
      if (best_idx == i[IDX_W-1:0]) best_prow = ent_prow[i];
    end
  end

  // The count of a tracked row is taken from its lookup two cycles earlier
  // instead of a read by up_idx, to shorten the path into the forward. No
  // other update reaches the bank in between, because two ACTs to one bank
  // are at least two cycles apart, so it equals the entry's count.
  reg [UOD_CNT_W-1:0] hit_cnt_p1;
  reg [UOD_CNT_W-1:0] hit_cnt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_cnt_p1 <= {UOD_CNT_W{1'b0}};
      hit_cnt    <= {UOD_CNT_W{1'b0}};
    end else begin
      hit_cnt_p1 <= lk_cnt;
      hit_cnt    <= hit_cnt_p1;
    end
  end

  wire [UOD_CNT_W-1:0] raise_a_cnt = (up_a_cnt > hit_cnt) ? up_a_cnt : hit_cnt;
  wire [UOD_CNT_W-1:0] raise_b_cnt = (up_b_cnt > hit_cnt) ? up_b_cnt : hit_cnt;
  wire [UOD_CNT_W-1:0] raise_cnt = up_lane_b ? raise_b_cnt : raise_a_cnt;

  reg  [    ENT_N-1:0] wr_onehot;
  reg  [    IDX_W-1:0] wr_idx;
  reg                  wr_keep;
  reg  [UOD_CNT_W-1:0] wr_cnt;

  always @* begin
    wr_onehot = {ENT_N{1'b0}};
    wr_idx    = up_idx;
    wr_keep   = 1'b0;
    wr_cnt    = up_cnt;
    if (up_valid && up_hit) begin
      wr_onehot[up_idx] = 1'b1;
      wr_keep = ~up_reset;
      wr_cnt = raise_cnt;
    end else if (put_list) begin
      wr_onehot = list_free_onehot;
      wr_keep   = 1'b1;
      for (i = TAB_N; i < ENT_N; i = i + 1) begin
        if (list_free_onehot[i]) wr_idx = i[IDX_W-1:0];
      end
    end else if (put_tab) begin
      wr_onehot[TAB_N-1:0] = low_win;
      wr_idx = low_idx;
      wr_keep = 1'b1;
    end
  end

  assign up_ovf = up_miss & up_hot & ~put_list & ~put_tab;

  // Hot flags are registered and compared against the threshold of the next
  // cycle, so they always equal valid and count at or above thr_int. This
  // keeps the threshold compare out of both picks.
  wire wr_hot = wr_cnt >= thr_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_valid <= {ENT_N{1'b0}};
      ent_wave  <= {ENT_N{1'b0}};
      ent_gen   <= {ENT_N{1'b0}};
      ent_hot   <= {ENT_N{1'b0}};
      for (i = 0; i < ENT_N; i = i + 1) begin
        ent_prow[i] <= {UOD_PROW_W{1'b0}};
        ent_cnt[i]  <= {UOD_CNT_W{1'b0}};
      end
    end else begin
      for (i = 0; i < ENT_N; i = i + 1) begin
        if (wr_onehot[i]) ent_hot[i] <= wr_keep & wr_hot;
        else ent_hot[i] <= ent_valid[i] & (ent_cnt[i] >= thr_next);

        if (wr_onehot[i]) begin
          ent_valid[i] <= wr_keep;
          ent_prow[i]  <= up_prow;
          ent_cnt[i]   <= wr_cnt;
          if (!up_hit) begin
            ent_wave[i] <= up_wave;
            ent_gen[i]  <= step_gen;
          end else if (up_wave && !ent_wave[i]) begin
            ent_wave[i] <= 1'b1;
            ent_gen[i]  <= step_gen;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Lookup with forwarding of the update in the same cycle
  // ==========================================================================

  reg [ENT_N-1:0] lk_match;

  always @* begin
    for (i = 0; i < ENT_N; i = i + 1) begin
      lk_match[i] = ent_valid[i] & ~wr_onehot[i] & (ent_prow[i] == lk_prow);
    end
  end

  wire                 lk_fwd = wr_keep & up_lk_same;
  reg  [    IDX_W-1:0] lk_match_idx;
  reg  [UOD_CNT_W-1:0] lk_match_cnt;

  always @* begin
    lk_match_idx = {IDX_W{1'b0}};
    lk_match_cnt = {UOD_CNT_W{1'b0}};
    for (i = 0; i < ENT_N; i = i + 1) begin
      if (lk_match[i]) begin
        lk_match_idx = lk_match_idx | i[IDX_W-1:0];
        lk_match_cnt = lk_match_cnt | ent_cnt[i];
      end
    end
  end

  assign lk_hit = lk_valid & (lk_fwd | (|lk_match));
  assign lk_idx = lk_fwd ? wr_idx : lk_match_idx;
  assign lk_cnt = lk_fwd ? wr_cnt : lk_match_cnt;

  // ==========================================================================
  // Step sequencer
  // ==========================================================================

  reg  [        2:0] state;
  reg  [        1:0] kind;
  reg  [        2:0] op;
  reg                op_pre_q;
  reg  [TIMER_W-1:0] timer;
  reg                radius2;
  reg                step_hot;

  wire               take_step;
  wire [        2:0] first_op = reg_mit_radius2 ? OP_M2 : OP_M1;
  reg  [        2:0] next_op;

  assign take_step = best_found & (
      (kind == UOD_MJOB_RFM) | best_hot |
      ((kind == UOD_MJOB_PROACT) & (best_cnt >= reg_mit_pthr)));

  always @* begin
    case (op)
      OP_M2:   next_op = OP_M1;
      OP_M1:   next_op = OP_P1;
      OP_P1:   next_op = radius2 ? OP_P2 : OP_AGG;
      default: next_op = OP_AGG;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state     <= ST_IDLE;
      kind      <= UOD_MJOB_RFM;
      op        <= OP_M1;
      op_pre_q  <= 1'b0;
      timer     <= {TIMER_W{1'b0}};
      radius2   <= 1'b0;
      step_hot  <= 1'b0;
      step_prow <= {UOD_PROW_W{1'b0}};
      serve_gen <= 1'b0;
      step_gen  <= 1'b0;
    end else begin
      if (timer != {TIMER_W{1'b0}}) timer <= timer - 1'b1;

      case (state)
        ST_IDLE: begin
          if (go) begin
            state <= ST_SEL1;
            kind  <= go_kind;
          end
        end

        // Wait one cycle so that the registered pick sees the last update
        ST_SEL1: state <= ST_SEL2;

        ST_SEL2: begin
          if (take_step) begin
            state     <= ST_RUN;
            op        <= first_op;
            op_pre_q  <= 1'b0;
            timer     <= {TIMER_W{1'b0}};
            radius2   <= reg_mit_radius2;
            step_hot  <= best_hot;
            step_prow <= best_prow;
            if (best_wave_hot) begin
              serve_gen <= best_gen;
              step_gen  <= ~best_gen;
            end else begin
              step_gen <= ~serve_gen;
            end
          end else begin
            state <= ST_IDLE;
          end
        end

        ST_RUN: begin
          if (op_gnt) begin
            if (!op_pre_q) begin
              op_pre_q <= 1'b1;
              timer    <= TRAS_WAIT;
            end else begin
              op_pre_q <= 1'b0;
              timer    <= TRP_WAIT;
              if (op == OP_AGG) state <= ST_DONE;
              else op <= next_op;
            end
          end else if (op_skip) begin
            op <= next_op;
          end
        end

        ST_DONE: begin
          if (timer <= {{(TIMER_W - 1) {1'b0}}, 1'b1}) begin
            state    <= ST_IDLE;
            step_hot <= 1'b0;
          end
        end

        default: state <= ST_IDLE;
      endcase
    end
  end

  assign step_busy = (state != ST_IDLE);
  assign op_ready  = (state == ST_RUN) & (timer <= {{(TIMER_W - 1) {1'b0}}, 1'b1});
  assign op_index  = op;
  assign op_pre    = op_pre_q;

  // ==========================================================================
  // Status
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= 1'b0;
      proact  <= 1'b0;
      any     <= 1'b0;
    end else begin
      pending <= hot_any | step_hot;
      proact  <= best_found_c & best_proact_c;
      any     <= |ent_valid;
    end
  end

endmodule
