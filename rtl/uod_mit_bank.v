// ============================================================================
// uod_mit_bank.v : aggressor table, pending list and step of one bank
// ============================================================================

module uod_mit_bank (
    input wire clk,
    input wire rst_n,

    // Thresholds
    input wire [10:0] mit_threshold,
    input wire [10:0] mit_threshold_next,
    input wire [10:0] mit_pro_threshold,

    // Lookup of an ACT on either lane (cycle a)
    input  wire        mit_valid_s0,
    input  wire [17:0] mit_prow_s0,
    output wire        mit_hit_s0,
    output wire [ 4:0] mit_index_s0,
    output wire [10:0] mit_count_s0,

    // Count update of that ACT (cycle a+2)
    input  wire        mit_valid_s2,
    input  wire        mit_lane_b_s2,
    input  wire [17:0] mit_prow_s2,
    input  wire [10:0] mit_a_count_s2,
    input  wire [10:0] mit_b_count_s2,
    input  wire        mit_hot_s2,
    input  wire        mit_reset_s2,
    input  wire        mit_hit_s2,
    input  wire [ 4:0] mit_index_s2,
    input  wire        mit_same_row_s2,
    output wire        mit_overflow_s2,

    // Step start
    input wire       mit_go,
    input wire [2:0] mit_go_kind,
    input wire       mit_go_radius2,

    // Neighbor refresh request and holder
    input  wire        mit_nrr_load,
    input  wire [17:0] mit_nrr_load_prow,
    input  wire        mit_nrr_close,
    output reg         mit_held,
    output wire        mit_nrr_drop,

    // Lane B operations of the running step
    output wire        mit_op_ready,
    output wire [ 2:0] mit_op_index,
    output wire        mit_op_pre,
    output reg  [17:0] mit_step_prow,
    input  wire        mit_op_grant,
    input  wire        mit_op_skip,

    // Status
    output wire mit_step_busy,
    output wire mit_hot_any,
    output reg  mit_pending,
    output reg  mit_proact,
    output reg  mit_any
);

  /* verilator lint_off UNUSEDPARAM */
  `include "uod_geom.vh"
  `include "uod_ops.vh"
  `include "uod_timing.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TABLE_ENTRIES = 12;
  localparam integer LIST_ENTRIES = 6;
  localparam integer ENTRIES = TABLE_ENTRIES + LIST_ENTRIES;
  localparam integer INDEX_W = 5;
  localparam integer KEY_W = UOD_CNT_W + 2;
  localparam integer TIMER_W = 5;

  // Step states
  localparam [2:0] STEP_IDLE = 3'd0;
  localparam [2:0] STEP_SELECT1 = 3'd1;
  localparam [2:0] STEP_SELECT2 = 3'd2;
  localparam [2:0] STEP_RUN = 3'd3;
  localparam [2:0] STEP_DONE = 3'd4;

  // Step operations: victims at -2, -1, +1, +2, then the aggressor
  localparam [2:0] OP_VICTIM_M2 = 3'd0;
  localparam [2:0] OP_VICTIM_M1 = 3'd1;
  localparam [2:0] OP_VICTIM_P1 = 3'd2;
  localparam [2:0] OP_VICTIM_P2 = 3'd3;
  localparam [2:0] OP_AGGRESSOR = 3'd4;

  localparam integer TRAS_WAIT_COUNT = UOD_ARR_TRAS - 1;
  localparam integer TRP_WAIT_COUNT = UOD_ARR_TRP - 1;
  localparam [TIMER_W-1:0] TRAS_WAIT = TRAS_WAIT_COUNT[TIMER_W-1:0];
  localparam [TIMER_W-1:0] TRP_WAIT = TRP_WAIT_COUNT[TIMER_W-1:0];

  // ==========================================================================
  // Entries: 0 to 11 aggressor table, 12 to 17 pending list
  // ==========================================================================

  reg  [                ENTRIES-1:0] mit_entry_valid;
  reg  [             UOD_PROW_W-1:0] mit_entry_prow     [0:ENTRIES-1];
  reg  [              UOD_CNT_W-1:0] mit_entry_count    [0:ENTRIES-1];
  reg  [                ENTRIES-1:0] mit_entry_wave;
  reg  [                ENTRIES-1:0] mit_entry_layer;
  reg  [                ENTRIES-1:0] mit_entry_hot;

  reg                                mit_serve_layer;
  reg                                mit_step_layer;

  wire [                ENTRIES-1:0] mit_entry_wave_hot;
  wire [                ENTRIES-1:0] mit_entry_proact;
  wire [          ENTRIES*KEY_W-1:0] mit_best_keys;
  wire [TABLE_ENTRIES*UOD_CNT_W-1:0] mit_low_keys;
  wire [          TABLE_ENTRIES-1:0] mit_low_candidate;

  genvar e;
  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_entry
      assign mit_entry_wave_hot[e] = mit_entry_hot[e] & mit_entry_wave[e];
      assign mit_entry_proact[e] = mit_entry_count[e] >= mit_pro_threshold;
      assign mit_best_keys[e*KEY_W+:KEY_W] = {
        mit_entry_wave_hot[e],
        mit_entry_wave_hot[e] & (mit_entry_layer[e] == mit_serve_layer),
        mit_entry_count[e]
      };
      if (e < TABLE_ENTRIES) begin : g_table
        assign mit_low_candidate[e] = ~mit_entry_hot[e];
        assign mit_low_keys[e*UOD_CNT_W+:UOD_CNT_W] = mit_entry_valid[e] ? mit_entry_count[e] :
            {UOD_CNT_W{1'b0}};
      end
    end
  endgenerate

  assign mit_hot_any = |mit_entry_hot;

  // ==========================================================================
  // Highest entry and lowest cold table entry, registered
  // ==========================================================================

  wire                     mit_best_found_next;
  wire [      INDEX_W-1:0] mit_best_index_next;
  wire [        KEY_W-1:0] mit_best_key_next;
  wire                     mit_low_found_next;
  wire [      INDEX_W-1:0] mit_low_index_next;
  wire [    UOD_CNT_W-1:0] mit_low_key_next;
  wire [      ENTRIES-1:0] mit_best_win_next;
  wire [TABLE_ENTRIES-1:0] mit_low_win_next;

  uod_mit_pick #(
      .ENTRIES(ENTRIES),
      .KEY_W  (KEY_W),
      .INDEX_W(INDEX_W),
      .LOWEST (0)
  ) u_best (
      .mit_pick_candidate(mit_entry_valid),
      .mit_pick_keys     (mit_best_keys),
      .mit_pick_found    (mit_best_found_next),
      .mit_pick_index    (mit_best_index_next),
      .mit_pick_key      (mit_best_key_next),
      .mit_pick_win      (mit_best_win_next)
  );

  uod_mit_pick #(
      .ENTRIES(TABLE_ENTRIES),
      .KEY_W  (UOD_CNT_W),
      .INDEX_W(INDEX_W),
      .LOWEST (1)
  ) u_low (
      .mit_pick_candidate(mit_low_candidate),
      .mit_pick_keys     (mit_low_keys),
      .mit_pick_found    (mit_low_found_next),
      .mit_pick_index    (mit_low_index_next),
      .mit_pick_key      (mit_low_key_next),
      .mit_pick_win      (mit_low_win_next)
  );

  // The winner's MIT_PTHR flag is compared ahead of the pick and selected by
  // its one-hot win, to keep a compare off the end of the pick.
  wire                     mit_best_proact_next = |(mit_best_win_next & mit_entry_proact);

  reg                      mit_best_found;
  reg  [      INDEX_W-1:0] mit_best_index;
  reg  [        KEY_W-1:0] mit_best_key;
  reg                      mit_low_found;
  reg  [      INDEX_W-1:0] mit_low_index;
  reg  [TABLE_ENTRIES-1:0] mit_low_win;
  reg  [    UOD_CNT_W-1:0] mit_low_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mit_best_found <= 1'b0;
      mit_best_index <= {INDEX_W{1'b0}};
      mit_best_key   <= {KEY_W{1'b0}};
      mit_low_found  <= 1'b0;
      mit_low_index  <= {INDEX_W{1'b0}};
      mit_low_win    <= {TABLE_ENTRIES{1'b0}};
      mit_low_count  <= {UOD_CNT_W{1'b0}};
    end else begin
      mit_best_found <= mit_best_found_next;
      mit_best_index <= mit_best_index_next;
      mit_best_key   <= mit_best_key_next;
      mit_low_found  <= mit_low_found_next;
      mit_low_index  <= mit_low_index_next;
      mit_low_win    <= mit_low_win_next;
      mit_low_count  <= mit_low_key_next;
    end
  end

  wire [UOD_CNT_W-1:0] mit_best_count = mit_best_key[UOD_CNT_W-1:0];
  wire                 mit_best_wave_hot = mit_best_key[KEY_W-1];
  wire                 mit_best_layer = mit_best_key[KEY_W-2] ? mit_serve_layer : ~mit_serve_layer;
  wire                 mit_best_hot = mit_best_found & (mit_best_count >= mit_threshold);

  // ==========================================================================
  // Count update and insertion (cycle a+2)
  // ==========================================================================

  reg  [  ENTRIES-1:0] mit_list_free_onehot;
  reg                  mit_list_free;

  always @* begin : p_list_free
    integer i;
    mit_list_free_onehot = {ENTRIES{1'b0}};
    mit_list_free        = 1'b0;
    for (i = TABLE_ENTRIES; i < ENTRIES; i = i + 1) begin
      if (!mit_entry_valid[i] && !mit_list_free) begin
        mit_list_free_onehot[i] = 1'b1;
        mit_list_free           = 1'b1;
      end
    end
  end

  // Compares run on both lanes' counts ahead of the lane select, whose bank
  // decode arrives late and has a wide fan-out.
  wire [ UOD_CNT_W-1:0] mit_count_s2 = mit_lane_b_s2 ? mit_b_count_s2 : mit_a_count_s2;
  wire                  mit_table_below_a_s2 = mit_low_count < mit_a_count_s2;
  wire                  mit_table_below_b_s2 = mit_low_count < mit_b_count_s2;
  wire                  mit_own_step_s2 = mit_lane_b_s2 & mit_step_busy;
  wire                  mit_wave_s2 = mit_own_step_s2 & mit_hot_s2;
  wire                  mit_low_hot_s2 = |(mit_low_win & mit_entry_hot[TABLE_ENTRIES-1:0]);
  wire                  mit_table_ok_s2;
  wire                  mit_miss_s2 = mit_valid_s2 & ~mit_reset_s2 & ~mit_hit_s2;
  wire                  mit_put_list_s2;
  wire                  mit_put_table_s2 = mit_miss_s2 & mit_table_ok_s2 & ~mit_put_list_s2;
  reg  [UOD_PROW_W-1:0] mit_choice_prow;
  wire [   INDEX_W-1:0] mit_choice_index;

  // The lowest cold entry is picked a cycle before the hot flags. A threshold
  // lowered in between can make it hot, and every table entry with it, so the
  // table then has no room.
  assign mit_table_ok_s2 = mit_low_found & ~mit_low_hot_s2 &
      (mit_lane_b_s2 ? mit_table_below_b_s2 : mit_table_below_a_s2);
  assign mit_put_list_s2 = mit_miss_s2 & mit_hot_s2 & mit_list_free &
      (mit_lane_b_s2 | ~mit_table_ok_s2);

  // Entry reads by index, written as muxes over the 18 entries only
  always @* begin : p_choice_prow
    integer i;
    mit_choice_prow = {UOD_PROW_W{1'b0}};
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (mit_choice_index == i[INDEX_W-1:0]) mit_choice_prow = mit_entry_prow[i];
    end
  end

  // The count of a tracked row is taken from its lookup two cycles earlier
  // instead of a read by mit_index_s2, to shorten the path into the forward.
  // No other update reaches the bank in between, because two ACTs to one bank
  // are at least two cycles apart, so it equals the entry's count.
  reg [UOD_CNT_W-1:0] mit_hit_count_s1;
  reg [UOD_CNT_W-1:0] mit_hit_count_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mit_hit_count_s1 <= {UOD_CNT_W{1'b0}};
      mit_hit_count_s2 <= {UOD_CNT_W{1'b0}};
    end else begin
      mit_hit_count_s1 <= mit_count_s0;
      mit_hit_count_s2 <= mit_hit_count_s1;
    end
  end

  wire [UOD_CNT_W-1:0] mit_raise_a_count_s2;
  wire [UOD_CNT_W-1:0] mit_raise_b_count_s2;
  wire [UOD_CNT_W-1:0] mit_raise_count_s2;

  assign mit_raise_a_count_s2 = (mit_a_count_s2 > mit_hit_count_s2) ? mit_a_count_s2 :
      mit_hit_count_s2;
  assign mit_raise_b_count_s2 = (mit_b_count_s2 > mit_hit_count_s2) ? mit_b_count_s2 :
      mit_hit_count_s2;
  assign mit_raise_count_s2 = mit_lane_b_s2 ? mit_raise_b_count_s2 : mit_raise_a_count_s2;

  reg [  ENTRIES-1:0] mit_write_onehot_s2;
  reg [  INDEX_W-1:0] mit_write_index_s2;
  reg                 mit_write_keep_s2;
  reg [UOD_CNT_W-1:0] mit_write_count_s2;

  always @* begin : p_write_select
    integer i;
    mit_write_onehot_s2 = {ENTRIES{1'b0}};
    mit_write_index_s2  = mit_index_s2;
    mit_write_keep_s2   = 1'b0;
    mit_write_count_s2  = mit_count_s2;
    if (mit_valid_s2 && mit_hit_s2) begin
      mit_write_onehot_s2[mit_index_s2] = 1'b1;
      mit_write_keep_s2                 = ~mit_reset_s2;
      mit_write_count_s2                = mit_raise_count_s2;
    end else if (mit_put_list_s2) begin
      mit_write_onehot_s2 = mit_list_free_onehot;
      mit_write_keep_s2   = 1'b1;
      for (i = TABLE_ENTRIES; i < ENTRIES; i = i + 1) begin
        if (mit_list_free_onehot[i]) mit_write_index_s2 = i[INDEX_W-1:0];
      end
    end else if (mit_put_table_s2) begin
      mit_write_onehot_s2[TABLE_ENTRIES-1:0] = mit_low_win;
      mit_write_index_s2                     = mit_low_index;
      mit_write_keep_s2                      = 1'b1;
    end
  end

  assign mit_overflow_s2 = mit_miss_s2 & mit_hot_s2 & ~mit_put_list_s2 & ~mit_put_table_s2;

  // Hot flags are registered and compared against the threshold of the next
  // cycle, so they always equal valid and count at or above mit_threshold.
  // This keeps the threshold compare out of both picks.
  wire mit_write_hot_s2 = mit_write_count_s2 >= mit_threshold_next;

  always @(posedge clk or negedge rst_n) begin : p_entries
    integer i;
    if (!rst_n) begin
      mit_entry_valid <= {ENTRIES{1'b0}};
      mit_entry_wave  <= {ENTRIES{1'b0}};
      mit_entry_layer <= {ENTRIES{1'b0}};
      mit_entry_hot   <= {ENTRIES{1'b0}};
      for (i = 0; i < ENTRIES; i = i + 1) begin
        mit_entry_prow[i]  <= {UOD_PROW_W{1'b0}};
        mit_entry_count[i] <= {UOD_CNT_W{1'b0}};
      end
    end else begin
      for (i = 0; i < ENTRIES; i = i + 1) begin
        if (mit_write_onehot_s2[i]) mit_entry_hot[i] <= mit_write_keep_s2 & mit_write_hot_s2;
        else mit_entry_hot[i] <= mit_entry_valid[i] & (mit_entry_count[i] >= mit_threshold_next);

        if (mit_write_onehot_s2[i]) begin
          mit_entry_valid[i] <= mit_write_keep_s2;
          mit_entry_prow[i]  <= mit_prow_s2;
          mit_entry_count[i] <= mit_write_count_s2;
          if (!mit_hit_s2) begin
            mit_entry_wave[i]  <= mit_wave_s2;
            mit_entry_layer[i] <= mit_step_layer;
          end else if (mit_wave_s2 && !mit_entry_wave[i]) begin
            mit_entry_wave[i]  <= 1'b1;
            mit_entry_layer[i] <= mit_step_layer;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Lookup with forwarding of the update in the same cycle
  // ==========================================================================

  reg [ENTRIES-1:0] mit_match_s0;

  always @* begin : p_match
    integer i;
    for (i = 0; i < ENTRIES; i = i + 1) begin
      mit_match_s0[i] = mit_entry_valid[i] & ~mit_write_onehot_s2[i] &
          (mit_entry_prow[i] == mit_prow_s0);
    end
  end

  wire                 mit_forward_s0 = mit_write_keep_s2 & mit_same_row_s2;
  reg  [  INDEX_W-1:0] mit_match_index_s0;
  reg  [UOD_CNT_W-1:0] mit_match_count_s0;

  always @* begin : p_match_read
    integer i;
    mit_match_index_s0 = {INDEX_W{1'b0}};
    mit_match_count_s0 = {UOD_CNT_W{1'b0}};
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (mit_match_s0[i]) begin
        mit_match_index_s0 = mit_match_index_s0 | i[INDEX_W-1:0];
        mit_match_count_s0 = mit_match_count_s0 | mit_entry_count[i];
      end
    end
  end

  assign mit_hit_s0   = mit_valid_s0 & (mit_forward_s0 | (|mit_match_s0));
  assign mit_index_s0 = mit_forward_s0 ? mit_write_index_s2 : mit_match_index_s0;
  assign mit_count_s0 = mit_forward_s0 ? mit_write_count_s2 : mit_match_count_s0;

  // ==========================================================================
  // Step sequencer
  // ==========================================================================

  reg  [        2:0] mit_step_state;
  reg  [        2:0] mit_step_kind;
  reg  [        2:0] mit_step_op;
  reg                mit_step_pre;
  reg  [TIMER_W-1:0] mit_step_timer;
  reg                mit_step_radius2;
  reg                mit_step_hot;

  wire               mit_step_take;
  wire [        2:0] mit_step_first_op = mit_step_radius2 ? OP_VICTIM_M2 : OP_VICTIM_M1;
  reg  [        2:0] mit_step_next_op;

  // ==========================================================================
  // Choice (STEP_SELECT2)
  // ==========================================================================

  // The registered pick misses an update written in STEP_SELECT1. An update
  // that leaves its entry hot there is kept and outranks a cold pick, so that
  // the choice sees the entries as the hot flags do.
  reg                mit_late_hot;
  reg  [INDEX_W-1:0] mit_late_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mit_late_hot   <= 1'b0;
      mit_late_index <= {INDEX_W{1'b0}};
    end else begin
      mit_late_hot   <= (mit_step_state == STEP_SELECT1) & mit_write_keep_s2 & mit_write_hot_s2;
      mit_late_index <= mit_write_index_s2;
    end
  end

  wire mit_late_take = mit_late_hot & ~mit_best_hot;
  wire mit_choice_found = mit_best_found | mit_late_hot;
  wire mit_choice_hot = mit_best_hot | mit_late_hot;

  assign mit_choice_index = mit_late_take ? mit_late_index : mit_best_index;

  // An NRR or held step that finds the bank hot runs a pending step from the
  // chosen entry, as an RFM step does
  wire mit_step_choose = (mit_step_state == STEP_SELECT2);
  wire mit_kind_nrr = (mit_step_kind == UOD_MJOB_NRR);
  wire mit_kind_held = (mit_step_kind == UOD_MJOB_HELD);
  wire mit_bank_hot = mit_choice_hot | mit_hot_any;

  assign mit_step_take = mit_choice_found & (
      (mit_step_kind == UOD_MJOB_RFM) | mit_choice_hot |
      ((mit_kind_nrr | mit_kind_held) & mit_bank_hot) |
      ((mit_step_kind == UOD_MJOB_PROACT) & (mit_best_count >= mit_pro_threshold)));

  // ==========================================================================
  // Neighbor refresh row and request holder
  // ==========================================================================

  reg mit_nrr_valid;
  reg [UOD_PROW_W-1:0] mit_nrr_prow;
  reg [UOD_PROW_W-1:0] mit_held_prow;

  wire mit_request_valid = mit_kind_held ? mit_held : mit_nrr_valid;
  wire [UOD_PROW_W-1:0] mit_request_prow = mit_kind_held ? mit_held_prow : mit_nrr_prow;
  wire                  mit_step_directed = mit_step_choose & (mit_kind_nrr | mit_kind_held)
      & mit_request_valid & ~mit_bank_hot;

  // An NRR row that meets pending work, or a slot that ends before its step,
  // goes to the holder if it is empty and is dropped if it is full
  wire                  mit_nrr_park = mit_nrr_valid & (mit_nrr_close |
      (mit_step_choose & mit_kind_nrr & mit_bank_hot));
  wire mit_nrr_end = mit_nrr_close | (mit_step_choose & mit_kind_nrr);
  wire mit_held_write = mit_nrr_park & ~mit_held;
  wire mit_held_release = mit_step_directed & mit_kind_held;

  assign mit_nrr_drop = mit_nrr_park & mit_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mit_nrr_valid <= 1'b0;
      mit_nrr_prow  <= {UOD_PROW_W{1'b0}};
      mit_held      <= 1'b0;
      mit_held_prow <= {UOD_PROW_W{1'b0}};
    end else begin
      if (mit_nrr_load) begin
        mit_nrr_valid <= 1'b1;
        mit_nrr_prow  <= mit_nrr_load_prow;
      end else if (mit_nrr_end) begin
        mit_nrr_valid <= 1'b0;
      end

      if (mit_held_write) begin
        mit_held      <= 1'b1;
        mit_held_prow <= mit_nrr_prow;
      end else if (mit_held_release) begin
        mit_held <= 1'b0;
      end
    end
  end

  always @* begin
    case (mit_step_op)
      OP_VICTIM_M2: mit_step_next_op = OP_VICTIM_M1;
      OP_VICTIM_M1: mit_step_next_op = OP_VICTIM_P1;
      OP_VICTIM_P1: mit_step_next_op = mit_step_radius2 ? OP_VICTIM_P2 : OP_AGGRESSOR;
      default:      mit_step_next_op = OP_AGGRESSOR;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mit_step_state   <= STEP_IDLE;
      mit_step_kind    <= UOD_MJOB_RFM;
      mit_step_op      <= OP_VICTIM_M1;
      mit_step_pre     <= 1'b0;
      mit_step_timer   <= {TIMER_W{1'b0}};
      mit_step_radius2 <= 1'b0;
      mit_step_hot     <= 1'b0;
      mit_step_prow    <= {UOD_PROW_W{1'b0}};
      mit_serve_layer  <= 1'b0;
      mit_step_layer   <= 1'b0;
    end else begin
      if (mit_step_timer != {TIMER_W{1'b0}}) mit_step_timer <= mit_step_timer - 1'b1;

      case (mit_step_state)
        STEP_IDLE: begin
          // The radius is sampled with the go, which carries the radius
          // that the scheduler sized the step for
          if (mit_go) begin
            mit_step_state   <= STEP_SELECT1;
            mit_step_kind    <= mit_go_kind;
            mit_step_radius2 <= mit_go_radius2;
          end
        end

        // Wait one cycle so that the registered pick sees the last update
        STEP_SELECT1: mit_step_state <= STEP_SELECT2;

        STEP_SELECT2: begin
          if (mit_step_directed || mit_step_take) begin
            mit_step_state <= STEP_RUN;
            mit_step_op    <= mit_step_first_op;
            mit_step_pre   <= 1'b0;
            mit_step_timer <= {TIMER_W{1'b0}};
            mit_step_hot   <= mit_choice_hot & ~mit_step_directed;
            mit_step_prow  <= mit_step_directed ? mit_request_prow : mit_choice_prow;
            if (mit_best_wave_hot && !mit_late_take && !mit_step_directed) begin
              mit_serve_layer <= mit_best_layer;
              mit_step_layer  <= ~mit_best_layer;
            end else begin
              mit_step_layer <= ~mit_serve_layer;
            end
          end else begin
            mit_step_state <= STEP_IDLE;
          end
        end

        STEP_RUN: begin
          if (mit_op_grant) begin
            if (!mit_step_pre) begin
              mit_step_pre   <= 1'b1;
              mit_step_timer <= TRAS_WAIT;
            end else begin
              mit_step_pre   <= 1'b0;
              mit_step_timer <= TRP_WAIT;
              if (mit_step_op == OP_AGGRESSOR) mit_step_state <= STEP_DONE;
              else mit_step_op <= mit_step_next_op;
            end
          end else if (mit_op_skip) begin
            mit_step_op <= mit_step_next_op;
          end
        end

        STEP_DONE: begin
          if (mit_step_timer <= {{(TIMER_W - 1) {1'b0}}, 1'b1}) begin
            mit_step_state <= STEP_IDLE;
            mit_step_hot   <= 1'b0;
          end
        end

        default: mit_step_state <= STEP_IDLE;
      endcase
    end
  end

  assign mit_step_busy = (mit_step_state != STEP_IDLE);
  assign mit_op_ready = (mit_step_state == STEP_RUN) &
      (mit_step_timer <= {{(TIMER_W - 1) {1'b0}}, 1'b1});
  assign mit_op_index = mit_step_op;
  assign mit_op_pre = mit_step_pre;

  // ==========================================================================
  // Status
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mit_pending <= 1'b0;
      mit_proact  <= 1'b0;
      mit_any     <= 1'b0;
    end else begin
      mit_pending <= mit_hot_any | mit_step_hot;
      mit_proact  <= mit_best_found_next & mit_best_proact_next;
      mit_any     <= |mit_entry_valid;
    end
  end

endmodule
