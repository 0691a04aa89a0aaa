// ============================================================================
// uod_mit.v : aggressor tracking, mitigation steps and alert
// ============================================================================

module uod_mit (
    input wire clk,
    input wire rst_n,

    // Array row lanes
    input wire        arr_a_valid,
    input wire [ 2:0] arr_a_op,
    input wire [ 4:0] arr_a_bank,
    input wire [17:0] arr_a_prow,
    input wire        arr_b_valid,
    input wire [ 2:0] arr_b_op,
    input wire [ 4:0] arr_b_bank,
    input wire [17:0] arr_b_prow,

    // Tracked counts to the counter unit (cycle a+1)
    output reg        mit_a_track_hit,
    output reg [10:0] mit_a_track_cnt,
    output reg        mit_b_track_hit,
    output reg [10:0] mit_b_track_cnt,

    // New counts from the counter unit (cycle a+2)
    input wire        act_a_upd_valid,
    input wire [ 4:0] act_a_upd_bank,
    input wire [17:0] act_a_upd_prow,
    input wire [10:0] act_a_upd_cnt,
    input wire        act_b_upd_valid,
    input wire [ 4:0] act_b_upd_bank,
    input wire [17:0] act_b_upd_prow,
    input wire [10:0] act_b_upd_cnt,
    input wire        act_b_upd_reset,

    // Steps and lane B
    input  wire        ref_mit_go,
    input  wire [ 4:0] ref_mit_go_bank,
    input  wire [ 2:0] ref_mit_go_kind,
    input  wire        ref_mit_go_radius2,
    input  wire [31:0] ref_nrr_close,
    output wire [31:0] mit_step_busy,
    output reg         mit_lb_req,
    output reg  [ 2:0] mit_lb_op,
    output reg  [ 4:0] mit_lb_bank,
    output reg  [17:0] mit_lb_prow,
    output reg         mit_lb_reset,
    input  wire        ref_lb_mit_gnt,

    // Neighbours from row mapping, combinational
    output wire [17:0] mit_nbr_prow,
    input  wire [17:0] row_nbr_prow_m2,
    input  wire [17:0] row_nbr_prow_m1,
    input  wire [17:0] row_nbr_prow_p1,
    input  wire [17:0] row_nbr_prow_p2,
    input  wire [ 3:0] row_nbr_valid,

    // Neighbor refresh rows from row mapping (cycle 4)
    input wire        row_nrr_valid_p4,
    input wire        row_nrr_lost_p4,
    input wire [ 4:0] row_nrr_bank_p4,
    input wire [17:0] row_nrr_prow_p4,

    // Thresholds in force, from temperature scaling
    input wire [10:0] temp_hot_thr,
    input wire [10:0] temp_hot_thr_next,
    input wire [10:0] temp_pro_thr,

    // Registers
    input wire [ 7:0] reg_mit_bolim,
    input wire [15:0] reg_mit_hold,
    input wire        reg_mit_ovf_clr,
    input wire        reg_mit_cnt_clr,
    input wire        reg_mit_nrr_clr,

    // Alert and status
    output wire        alert,
    output wire [31:0] mit_pending,
    output wire        mit_upd_s2,
    output wire [31:0] mit_proact,
    output wire [31:0] mit_any,
    output wire        mit_bo_viol_valid,
    output wire [ 4:0] mit_bo_viol_bank,
    output wire        mit_ovf_flag,
    output wire [15:0] mit_ovf_cnt,
    output wire [31:0] mit_held,
    output wire        mit_nrr_drop_flag,
    output wire [ 4:0] mit_nrr_drop_bank
);

  /* verilator lint_off UNUSEDPARAM */
  `include "uod_geom.vh"
  `include "uod_ops.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NUM_BANKS = UOD_NUM_BANKS;
  localparam integer INDEX_W = 5;

  localparam [2:0] OP_VICTIM_M2 = 3'd0;
  localparam [2:0] OP_VICTIM_M1 = 3'd1;
  localparam [2:0] OP_VICTIM_P1 = 3'd2;
  localparam [2:0] OP_VICTIM_P2 = 3'd3;

  // ==========================================================================
  // Lookups (cycle a) and their pipeline to the update (cycle a+2)
  // ==========================================================================

  wire                           mit_a_act_s0 = arr_a_valid & (arr_a_op == UOD_AOP_ACT);
  wire                           mit_b_act_s0 = arr_b_valid & (arr_b_op == UOD_AOP_ACT);

  wire [          NUM_BANKS-1:0] mit_a_select_s0;
  wire [          NUM_BANKS-1:0] mit_b_select_s0;
  wire [          NUM_BANKS-1:0] mit_hit_s0;
  wire [  NUM_BANKS*INDEX_W-1:0] mit_index_s0;
  wire [NUM_BANKS*UOD_CNT_W-1:0] mit_count_s0;

  reg                            mit_a_hit_s0;
  reg  [            INDEX_W-1:0] mit_a_index_s0;
  reg  [          UOD_CNT_W-1:0] mit_a_count_s0;
  reg                            mit_b_hit_s0;
  reg  [            INDEX_W-1:0] mit_b_index_s0;
  reg  [          UOD_CNT_W-1:0] mit_b_count_s0;

  always @* begin : p_lookup_select
    integer b;
    mit_a_hit_s0   = 1'b0;
    mit_a_index_s0 = {INDEX_W{1'b0}};
    mit_a_count_s0 = {UOD_CNT_W{1'b0}};
    mit_b_hit_s0   = 1'b0;
    mit_b_index_s0 = {INDEX_W{1'b0}};
    mit_b_count_s0 = {UOD_CNT_W{1'b0}};
    // A bank returns a zero count on a miss, so the count is selected by the
    // lane's bank alone, and the later hit flag stays off the count path.
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      if (mit_a_select_s0[b]) begin
        mit_a_hit_s0   = mit_a_hit_s0 | mit_hit_s0[b];
        mit_a_count_s0 = mit_a_count_s0 | mit_count_s0[b*UOD_CNT_W+:UOD_CNT_W];
      end
      if (mit_b_select_s0[b]) begin
        mit_b_hit_s0   = mit_b_hit_s0 | mit_hit_s0[b];
        mit_b_count_s0 = mit_b_count_s0 | mit_count_s0[b*UOD_CNT_W+:UOD_CNT_W];
      end
      if (mit_a_select_s0[b] && mit_hit_s0[b])
        mit_a_index_s0 = mit_a_index_s0 | mit_index_s0[b*INDEX_W+:INDEX_W];
      if (mit_b_select_s0[b] && mit_hit_s0[b])
        mit_b_index_s0 = mit_b_index_s0 | mit_index_s0[b*INDEX_W+:INDEX_W];
    end
  end

  reg               mit_a_hit_s1;
  reg [INDEX_W-1:0] mit_a_index_s1;
  reg               mit_a_hit_s2;
  reg [INDEX_W-1:0] mit_a_index_s2;
  reg               mit_b_hit_s1;
  reg [INDEX_W-1:0] mit_b_index_s1;
  reg               mit_b_hit_s2;
  reg [INDEX_W-1:0] mit_b_index_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mit_a_track_hit <= 1'b0;
      mit_a_track_cnt <= {UOD_CNT_W{1'b0}};
      mit_b_track_hit <= 1'b0;
      mit_b_track_cnt <= {UOD_CNT_W{1'b0}};
      mit_a_hit_s1    <= 1'b0;
      mit_a_index_s1  <= {INDEX_W{1'b0}};
      mit_a_hit_s2    <= 1'b0;
      mit_a_index_s2  <= {INDEX_W{1'b0}};
      mit_b_hit_s1    <= 1'b0;
      mit_b_index_s1  <= {INDEX_W{1'b0}};
      mit_b_hit_s2    <= 1'b0;
      mit_b_index_s2  <= {INDEX_W{1'b0}};
    end else begin
      mit_a_track_hit <= mit_a_hit_s0;
      mit_a_track_cnt <= mit_a_count_s0;
      mit_b_track_hit <= mit_b_hit_s0;
      mit_b_track_cnt <= mit_b_count_s0;
      mit_a_hit_s1    <= mit_a_hit_s0;
      mit_a_index_s1  <= mit_a_index_s0;
      mit_a_hit_s2    <= mit_a_hit_s1;
      mit_a_index_s2  <= mit_a_index_s1;
      mit_b_hit_s1    <= mit_b_hit_s0;
      mit_b_index_s1  <= mit_b_index_s0;
      mit_b_hit_s2    <= mit_b_hit_s1;
      mit_b_index_s2  <= mit_b_index_s1;
    end
  end

  // ==========================================================================
  // Banks
  // ==========================================================================

  wire [           NUM_BANKS-1:0] mit_overflow_s2;
  wire [           NUM_BANKS-1:0] mit_hot_any;
  wire [           NUM_BANKS-1:0] mit_op_ready;
  wire [         NUM_BANKS*3-1:0] mit_op_index;
  wire [           NUM_BANKS-1:0] mit_op_pre;
  wire [NUM_BANKS*UOD_PROW_W-1:0] mit_step_prow;
  reg  [           NUM_BANKS-1:0] mit_op_grant;
  reg  [           NUM_BANKS-1:0] mit_op_skip;
  wire [           NUM_BANKS-1:0] mit_a_select_s2;
  wire [           NUM_BANKS-1:0] mit_b_select_s2;
  wire [           NUM_BANKS-1:0] mit_nrr_drop;
  wire [           NUM_BANKS-1:0] mit_nrr_lost;
  reg  [           NUM_BANKS-1:0] mit_lost_wait;

  // Row and threshold compares of the lanes, shared by the banks so that the
  // forward does not wait for the bank's lane select
  wire                            mit_same_row_aa = act_a_upd_prow == arr_a_prow;
  wire                            mit_same_row_ab = act_a_upd_prow == arr_b_prow;
  wire                            mit_same_row_ba = act_b_upd_prow == arr_a_prow;
  wire                            mit_same_row_bb = act_b_upd_prow == arr_b_prow;
  wire                            mit_a_hot_s2 = act_a_upd_cnt >= temp_hot_thr;
  wire                            mit_b_hot_s2 = act_b_upd_cnt >= temp_hot_thr;

  genvar g;
  generate
    for (g = 0; g < NUM_BANKS; g = g + 1) begin : g_bank
      wire mit_lane_b_s2 = mit_b_select_s2[g];
      wire mit_same_row_s2 = mit_lane_b_s2 ?
          (mit_b_select_s0[g] ? mit_same_row_bb : mit_same_row_ba) :
          (mit_b_select_s0[g] ? mit_same_row_ab : mit_same_row_aa);

      assign mit_a_select_s0[g] = mit_a_act_s0 & (arr_a_bank == g);
      assign mit_b_select_s0[g] = mit_b_act_s0 & (arr_b_bank == g);
      assign mit_a_select_s2[g] = act_a_upd_valid & (act_a_upd_bank == g);
      assign mit_b_select_s2[g] = act_b_upd_valid & (act_b_upd_bank == g);

      // A row whose own lookup found the bank's table uncorrectable never
      // reaches the bank, and its slot's go is passed on as a pending step,
      // which runs only if the bank has pending work. The bank therefore
      // never sees an NRR go without its row, and its holder stays as it was.
      wire mit_lost_go = (ref_mit_go_kind == UOD_MJOB_NRR) & (mit_nrr_lost[g] | mit_lost_wait[g]);

      assign mit_nrr_lost[g] = row_nrr_valid_p4 & row_nrr_lost_p4 & (row_nrr_bank_p4 == g);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mit_lost_wait[g] <= 1'b0;
        end else if ((ref_mit_go & (ref_mit_go_bank == g)) | ref_nrr_close[g]) begin
          mit_lost_wait[g] <= 1'b0;
        end else if (mit_nrr_lost[g]) begin
          mit_lost_wait[g] <= 1'b1;
        end
      end

      uod_mit_bank u_bank (
          .clk               (clk),
          .rst_n             (rst_n),
          .mit_threshold     (temp_hot_thr),
          .mit_threshold_next(temp_hot_thr_next),
          .mit_pro_threshold (temp_pro_thr),
          .mit_valid_s0      (mit_a_select_s0[g] | mit_b_select_s0[g]),
          .mit_prow_s0       (mit_b_select_s0[g] ? arr_b_prow : arr_a_prow),
          .mit_hit_s0        (mit_hit_s0[g]),
          .mit_index_s0      (mit_index_s0[g*INDEX_W+:INDEX_W]),
          .mit_count_s0      (mit_count_s0[g*UOD_CNT_W+:UOD_CNT_W]),
          .mit_valid_s2      (mit_a_select_s2[g] | mit_b_select_s2[g]),
          .mit_lane_b_s2     (mit_lane_b_s2),
          .mit_prow_s2       (mit_lane_b_s2 ? act_b_upd_prow : act_a_upd_prow),
          .mit_a_count_s2    (act_a_upd_cnt),
          .mit_b_count_s2    (act_b_upd_cnt),
          .mit_hot_s2        (mit_lane_b_s2 ? mit_b_hot_s2 : mit_a_hot_s2),
          .mit_reset_s2      (mit_lane_b_s2 & act_b_upd_reset),
          .mit_hit_s2        (mit_lane_b_s2 ? mit_b_hit_s2 : mit_a_hit_s2),
          .mit_index_s2      (mit_lane_b_s2 ? mit_b_index_s2 : mit_a_index_s2),
          .mit_same_row_s2   (mit_same_row_s2),
          .mit_overflow_s2   (mit_overflow_s2[g]),
          .mit_go            (ref_mit_go & (ref_mit_go_bank == g)),
          .mit_go_kind       (mit_lost_go ? UOD_MJOB_PENDING : ref_mit_go_kind),
          .mit_go_radius2    (ref_mit_go_radius2),
          .mit_nrr_load      (row_nrr_valid_p4 & ~row_nrr_lost_p4 & (row_nrr_bank_p4 == g)),
          .mit_nrr_load_prow (row_nrr_prow_p4),
          .mit_nrr_close     (ref_nrr_close[g]),
          .mit_held          (mit_held[g]),
          .mit_nrr_drop      (mit_nrr_drop[g]),
          .mit_op_ready      (mit_op_ready[g]),
          .mit_op_index      (mit_op_index[g*3+:3]),
          .mit_op_pre        (mit_op_pre[g]),
          .mit_step_prow     (mit_step_prow[g*UOD_PROW_W+:UOD_PROW_W]),
          .mit_op_grant      (mit_op_grant[g]),
          .mit_op_skip       (mit_op_skip[g]),
          .mit_step_busy     (mit_step_busy[g]),
          .mit_hot_any       (mit_hot_any[g]),
          .mit_pending       (mit_pending[g]),
          .mit_proact        (mit_proact[g]),
          .mit_any           (mit_any[g])
      );
    end
  endgenerate

  // ==========================================================================
  // Lane B request, one bank at a time, round-robin
  // ==========================================================================

  // The round-robin start is kept as a mask of the banks at or after it, and
  // the loaded bank as a one-hot, so that the choice is two priority encoders
  // and one-hot selects rather than a rotated scan.
  reg  [   INDEX_W-1:0] mit_round_robin_next;
  reg  [ NUM_BANKS-1:0] mit_round_robin_mask;
  reg  [ NUM_BANKS-1:0] mit_lane_b_onehot;
  reg  [ NUM_BANKS-1:0] mit_candidate;
  reg  [ NUM_BANKS-1:0] mit_candidate_select;
  reg  [ NUM_BANKS-1:0] mit_candidate_below;
  reg  [ NUM_BANKS-1:0] mit_pick_onehot;
  reg  [ NUM_BANKS-1:0] mit_pick_mux;
  reg                   mit_pick_found;
  reg  [   INDEX_W-1:0] mit_pick_bank;
  reg  [           2:0] mit_pick_op;
  reg                   mit_pick_pre;
  reg  [UOD_PROW_W-1:0] mit_pick_aggressor;
  wire                  mit_slot_free = ~mit_lb_req | ref_lb_mit_gnt;

  always @* begin : p_step_pick
    integer b;
    mit_candidate = mit_op_ready & ~(mit_lb_req ? mit_lane_b_onehot : {NUM_BANKS{1'b0}});
    mit_pick_found = |mit_candidate;
    mit_candidate_select = (|(mit_candidate & mit_round_robin_mask)) ?
        (mit_candidate & mit_round_robin_mask) : mit_candidate;

    mit_candidate_below[0] = 1'b0;
    for (b = 1; b < NUM_BANKS; b = b + 1) begin
      mit_candidate_below[b] = mit_candidate_below[b-1] | mit_candidate_select[b-1];
    end
    mit_pick_onehot = mit_candidate_select & ~mit_candidate_below;

    // With no candidate the select rests on mit_round_robin_next, which sets
    // mit_nbr_prow
    mit_pick_mux[0] = mit_pick_found ? mit_pick_onehot[0] : mit_round_robin_mask[0];
    for (b = 1; b < NUM_BANKS; b = b + 1) begin
      mit_pick_mux[b] = mit_pick_found ? mit_pick_onehot[b] :
          mit_round_robin_mask[b] & ~mit_round_robin_mask[b-1];
    end

    mit_pick_bank      = mit_pick_found ? {INDEX_W{1'b0}} : mit_round_robin_next;
    mit_pick_op        = 3'd0;
    mit_pick_pre       = 1'b0;
    mit_pick_aggressor = {UOD_PROW_W{1'b0}};
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      if (mit_pick_onehot[b]) mit_pick_bank = mit_pick_bank | b[INDEX_W-1:0];
      if (mit_pick_mux[b]) begin
        mit_pick_op        = mit_pick_op | mit_op_index[b*3+:3];
        mit_pick_pre       = mit_pick_pre | mit_op_pre[b];
        mit_pick_aggressor = mit_pick_aggressor | mit_step_prow[b*UOD_PROW_W+:UOD_PROW_W];
      end
    end
  end

  reg [UOD_PROW_W-1:0] mit_pick_prow;
  reg                  mit_pick_exists;

  assign mit_nbr_prow = mit_pick_aggressor;

  always @* begin
    case (mit_pick_op)
      OP_VICTIM_M2: begin
        mit_pick_prow   = row_nbr_prow_m2;
        mit_pick_exists = row_nbr_valid[0];
      end
      OP_VICTIM_M1: begin
        mit_pick_prow   = row_nbr_prow_m1;
        mit_pick_exists = row_nbr_valid[1];
      end
      OP_VICTIM_P1: begin
        mit_pick_prow   = row_nbr_prow_p1;
        mit_pick_exists = row_nbr_valid[2];
      end
      OP_VICTIM_P2: begin
        mit_pick_prow   = row_nbr_prow_p2;
        mit_pick_exists = row_nbr_valid[3];
      end
      default: begin
        mit_pick_prow   = mit_pick_aggressor;
        mit_pick_exists = 1'b1;
      end
    endcase
  end

  wire mit_pick_take = mit_slot_free & mit_pick_found;
  wire mit_pick_load = mit_pick_take & (mit_pick_pre | mit_pick_exists);
  wire mit_pick_skip = mit_pick_take & ~mit_pick_pre & ~mit_pick_exists;

  always @* begin
    mit_op_grant = {NUM_BANKS{1'b0}};
    mit_op_skip  = {NUM_BANKS{1'b0}};
    if (mit_lb_req && ref_lb_mit_gnt) mit_op_grant = mit_lane_b_onehot;
    if (mit_pick_skip) mit_op_skip = mit_pick_onehot;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mit_lb_req           <= 1'b0;
      mit_lb_op            <= UOD_AOP_ACT;
      mit_lb_bank          <= {UOD_BANK_W{1'b0}};
      mit_lb_prow          <= {UOD_PROW_W{1'b0}};
      mit_lb_reset         <= 1'b0;
      mit_round_robin_next <= {INDEX_W{1'b0}};
      mit_round_robin_mask <= {NUM_BANKS{1'b1}};
      mit_lane_b_onehot    <= {NUM_BANKS{1'b0}};
    end else begin
      // A skip loads the request fields and moves the round-robin start as a
      // load does, with the request low, so that the neighbour compare stays
      // off the enables of these registers.
      if (mit_pick_take) begin
        mit_lb_req <= mit_pick_load;
        mit_lb_op <= mit_pick_pre ? UOD_AOP_PRE : UOD_AOP_ACT;
        mit_lb_bank <= mit_pick_bank;
        mit_lb_prow <= mit_pick_prow;
        mit_lb_reset <= ~mit_pick_pre & (mit_pick_op > OP_VICTIM_P2);
        mit_round_robin_next <= mit_pick_bank + 1'b1;
        mit_round_robin_mask <= mit_pick_onehot[NUM_BANKS-1] ? {NUM_BANKS{1'b1}} :
            mit_candidate_below;
        mit_lane_b_onehot <= mit_pick_onehot;
      end else if (ref_lb_mit_gnt) begin
        mit_lb_req <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Neighbor refresh drops
  // ==========================================================================

  // A drop in the cycle of the clear is recorded as the first after it
  reg  [NUM_BANKS-1:0] mit_drop_below;
  reg  [  INDEX_W-1:0] mit_drop_lowest;
  reg                  mit_drop_flag_q;
  reg  [  INDEX_W-1:0] mit_drop_bank_q;
  wire [NUM_BANKS-1:0] mit_drop_all = mit_nrr_drop | mit_nrr_lost;
  wire                 mit_drop_any = |mit_drop_all;

  always @* begin : p_drop_lowest
    integer b;
    mit_drop_below[0] = 1'b0;
    for (b = 1; b < NUM_BANKS; b = b + 1) begin
      mit_drop_below[b] = mit_drop_below[b-1] | mit_drop_all[b-1];
    end
    mit_drop_lowest = {INDEX_W{1'b0}};
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      if (mit_drop_all[b] && !mit_drop_below[b]) mit_drop_lowest = mit_drop_lowest | b[INDEX_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mit_drop_flag_q <= 1'b0;
      mit_drop_bank_q <= {INDEX_W{1'b0}};
    end else if (mit_drop_any) begin
      mit_drop_flag_q <= 1'b1;
      if (!mit_drop_flag_q || reg_mit_nrr_clr) mit_drop_bank_q <= mit_drop_lowest;
    end else if (reg_mit_nrr_clr) begin
      mit_drop_flag_q <= 1'b0;
      mit_drop_bank_q <= {INDEX_W{1'b0}};
    end
  end

  assign mit_nrr_drop_flag = mit_drop_flag_q;
  assign mit_nrr_drop_bank = mit_drop_bank_q;

  // ==========================================================================
  // Alert, back-off and overflow
  // ==========================================================================

  wire mit_any_hot_s2 = (act_a_upd_valid & mit_a_hot_s2) |
      (act_b_upd_valid & ~act_b_upd_reset & mit_b_hot_s2);

  // A count update reaches the table in this cycle, on either lane. The
  // temperature unit holds a rise in such a cycle, because the update is
  // compared with the hot threshold in force and its entry's hot flag with
  // the next one. Both valids are registers of the counter unit.
  assign mit_upd_s2 = act_a_upd_valid | act_b_upd_valid;

  uod_mit_alert u_alert (
      .clk(clk),
      .rst_n(rst_n),
      .mit_hot_s2(mit_any_hot_s2),
      .mit_hot_now(|mit_hot_any),
      .mit_pending_any(|mit_pending),
      .mit_host_act_s0(mit_a_act_s0),
      .mit_host_act_bank_s0(arr_a_bank),
      .mit_overflow_events_s2({
        |(mit_overflow_s2 & mit_b_select_s2), |(mit_overflow_s2 & mit_a_select_s2)
      }),
      .reg_mit_bolim(reg_mit_bolim),
      .reg_mit_hold(reg_mit_hold),
      .reg_mit_ovf_clr(reg_mit_ovf_clr),
      .reg_mit_cnt_clr(reg_mit_cnt_clr),
      .mit_alert(alert),
      .mit_backoff_violation_valid(mit_bo_viol_valid),
      .mit_backoff_violation_bank(mit_bo_viol_bank),
      .mit_overflow_flag(mit_ovf_flag),
      .mit_overflow_count(mit_ovf_cnt)
  );

endmodule
