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
    input  wire [ 1:0] ref_mit_go_kind,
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

    // Registers
    input wire [10:0] reg_mit_thr,
    input wire [10:0] reg_mit_pthr,
    input wire        reg_mit_radius2,
    input wire [ 7:0] reg_mit_bolim,
    input wire [15:0] reg_mit_hold,
    input wire        reg_mit_ovf_clr,
    input wire        reg_mit_cnt_clr,

    // Alert and status
    output wire        alert,
    output wire [31:0] mit_pending,
    output wire [31:0] mit_proact,
    output wire [31:0] mit_any,
    output wire        mit_bo_viol_valid,
    output wire [ 4:0] mit_bo_viol_bank,
    output wire        mit_ovf_flag,
    output wire [15:0] mit_ovf_cnt
);

  /* verilator lint_off UNUSEDPARAM */
  `include "uod_geom.vh"
  `include "uod_ops.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NB = UOD_NUM_BANKS;
  localparam integer IDX_W = 5;

  // Pending work starts this many counts below T: one per victim refresh
  // that a hot row can still take before its own step.
  localparam [UOD_CNT_W-1:0] MARGIN_R1 = 11'd2;
  localparam [UOD_CNT_W-1:0] MARGIN_R2 = 11'd4;

  localparam [2:0] OP_M2 = 3'd0;
  localparam [2:0] OP_M1 = 3'd1;
  localparam [2:0] OP_P1 = 3'd2;
  localparam [2:0] OP_P2 = 3'd3;

  integer b;

  // ==========================================================================
  // Internal threshold
  // ==========================================================================

  reg [UOD_CNT_W-1:0] thr_int;
  wire [UOD_CNT_W-1:0] margin = reg_mit_radius2 ? MARGIN_R2 : MARGIN_R1;
  wire [UOD_CNT_W-1:0] thr_next = (reg_mit_thr > margin) ? reg_mit_thr - margin :
                                  {{(UOD_CNT_W - 1) {1'b0}}, 1'b1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) thr_int <= {UOD_CNT_W{1'b1}};
    else thr_int <= thr_next;
  end

  // ==========================================================================
  // Lookups (cycle a) and their pipeline to the update (cycle a+2)
  // ==========================================================================

  wire                    look_a = arr_a_valid & (arr_a_op == UOD_AOP_ACT);
  wire                    look_b = arr_b_valid & (arr_b_op == UOD_AOP_ACT);

  wire [          NB-1:0] lk_a_sel;
  wire [          NB-1:0] lk_b_sel;
  wire [          NB-1:0] lk_hit;
  wire [    NB*IDX_W-1:0] lk_idx;
  wire [NB*UOD_CNT_W-1:0] lk_cnt;

  reg                     a_hit;
  reg  [       IDX_W-1:0] a_idx;
  reg  [   UOD_CNT_W-1:0] a_cnt;
  reg                     b_hit;
  reg  [       IDX_W-1:0] b_idx;
  reg  [   UOD_CNT_W-1:0] b_cnt;

  always @* begin
    a_hit = 1'b0;
    a_idx = {IDX_W{1'b0}};
    a_cnt = {UOD_CNT_W{1'b0}};
    b_hit = 1'b0;
    b_idx = {IDX_W{1'b0}};
    b_cnt = {UOD_CNT_W{1'b0}};
    // A bank returns a zero count on a miss, so the count is selected by the
    // lane's bank alone, and the later hit flag stays off the count path.
    for (b = 0; b < NB; b = b + 1) begin
      if (lk_a_sel[b]) begin
        a_hit = a_hit | lk_hit[b];
        a_cnt = a_cnt | lk_cnt[b*UOD_CNT_W+:UOD_CNT_W];
      end
      if (lk_b_sel[b]) begin
        b_hit = b_hit | lk_hit[b];
        b_cnt = b_cnt | lk_cnt[b*UOD_CNT_W+:UOD_CNT_W];
      end
      if (lk_a_sel[b] && lk_hit[b]) a_idx = a_idx | lk_idx[b*IDX_W+:IDX_W];
      if (lk_b_sel[b] && lk_hit[b]) b_idx = b_idx | lk_idx[b*IDX_W+:IDX_W];
    end
  end

  reg             a_hit_p1;
  reg [IDX_W-1:0] a_slot_p1;
  reg             a_hit_p2;
  reg [IDX_W-1:0] a_slot_p2;
  reg             b_hit_p1;
  reg [IDX_W-1:0] b_slot_p1;
  reg             b_hit_p2;
  reg [IDX_W-1:0] b_slot_p2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mit_a_track_hit <= 1'b0;
      mit_a_track_cnt <= {UOD_CNT_W{1'b0}};
      mit_b_track_hit <= 1'b0;
      mit_b_track_cnt <= {UOD_CNT_W{1'b0}};
      a_hit_p1        <= 1'b0;
      a_slot_p1       <= {IDX_W{1'b0}};
      a_hit_p2        <= 1'b0;
      a_slot_p2       <= {IDX_W{1'b0}};
      b_hit_p1        <= 1'b0;
      b_slot_p1       <= {IDX_W{1'b0}};
      b_hit_p2        <= 1'b0;
      b_slot_p2       <= {IDX_W{1'b0}};
    end else begin
      mit_a_track_hit <= a_hit;
      mit_a_track_cnt <= a_cnt;
      mit_b_track_hit <= b_hit;
      mit_b_track_cnt <= b_cnt;
      a_hit_p1        <= a_hit;
      a_slot_p1       <= a_idx;
      a_hit_p2        <= a_hit_p1;
      a_slot_p2       <= a_slot_p1;
      b_hit_p1        <= b_hit;
      b_slot_p1       <= b_idx;
      b_hit_p2        <= b_hit_p1;
      b_slot_p2       <= b_slot_p1;
    end
  end

  // ==========================================================================
  // Banks
  // ==========================================================================

  wire [           NB-1:0] up_ovf;
  wire [           NB-1:0] hot_any;
  wire [           NB-1:0] op_ready;
  wire [         NB*3-1:0] op_index;
  wire [           NB-1:0] op_pre;
  wire [NB*UOD_PROW_W-1:0] step_prow;
  reg  [           NB-1:0] op_gnt;
  reg  [           NB-1:0] op_skip;
  wire [           NB-1:0] up_a_sel;
  wire [           NB-1:0] up_b_sel;

  // Row and threshold compares of the lanes, shared by the banks so that the
  // forward does not wait for the bank's lane select
  wire                     same_aa = act_a_upd_prow == arr_a_prow;
  wire                     same_ab = act_a_upd_prow == arr_b_prow;
  wire                     same_ba = act_b_upd_prow == arr_a_prow;
  wire                     same_bb = act_b_upd_prow == arr_b_prow;
  wire                     cnt_a_hot = act_a_upd_cnt >= thr_int;
  wire                     cnt_b_hot = act_b_upd_cnt >= thr_int;

  genvar g;
  generate
    for (g = 0; g < NB; g = g + 1) begin : g_bank
      wire up_lane_b = up_b_sel[g];
      wire up_lk_same = up_lane_b ? (lk_b_sel[g] ? same_bb : same_ba) :
                                    (lk_b_sel[g] ? same_ab : same_aa);

      assign lk_a_sel[g] = look_a & (arr_a_bank == g);
      assign lk_b_sel[g] = look_b & (arr_b_bank == g);
      assign up_a_sel[g] = act_a_upd_valid & (act_a_upd_bank == g);
      assign up_b_sel[g] = act_b_upd_valid & (act_b_upd_bank == g);

      uod_mit_bank u_bank (
          .clk            (clk),
          .rst_n          (rst_n),
          .thr_int        (thr_int),
          .thr_next       (thr_next),
          .reg_mit_pthr   (reg_mit_pthr),
          .reg_mit_radius2(reg_mit_radius2),
          .lk_valid       (lk_a_sel[g] | lk_b_sel[g]),
          .lk_prow        (lk_b_sel[g] ? arr_b_prow : arr_a_prow),
          .lk_hit         (lk_hit[g]),
          .lk_idx         (lk_idx[g*IDX_W+:IDX_W]),
          .lk_cnt         (lk_cnt[g*UOD_CNT_W+:UOD_CNT_W]),
          .up_valid       (up_a_sel[g] | up_b_sel[g]),
          .up_lane_b      (up_lane_b),
          .up_prow        (up_lane_b ? act_b_upd_prow : act_a_upd_prow),
          .up_a_cnt       (act_a_upd_cnt),
          .up_b_cnt       (act_b_upd_cnt),
          .up_hot         (up_lane_b ? cnt_b_hot : cnt_a_hot),
          .up_reset       (up_lane_b & act_b_upd_reset),
          .up_hit         (up_lane_b ? b_hit_p2 : a_hit_p2),
          .up_idx         (up_lane_b ? b_slot_p2 : a_slot_p2),
          .up_lk_same     (up_lk_same),
          .up_ovf         (up_ovf[g]),
          .go             (ref_mit_go & (ref_mit_go_bank == g)),
          .go_kind        (ref_mit_go_kind),
          .op_ready       (op_ready[g]),
          .op_index       (op_index[g*3+:3]),
          .op_pre         (op_pre[g]),
          .step_prow      (step_prow[g*UOD_PROW_W+:UOD_PROW_W]),
          .op_gnt         (op_gnt[g]),
          .op_skip        (op_skip[g]),
          .step_busy      (mit_step_busy[g]),
          .hot_any        (hot_any[g]),
          .pending        (mit_pending[g]),
          .proact         (mit_proact[g]),
          .any            (mit_any[g])
      );
    end
  endgenerate

  // ==========================================================================
  // Lane B request, one bank at a time, round-robin
  // ==========================================================================

  // The round-robin start is kept as a mask of the banks at or after it, and
  // the loaded bank as a one-hot, so that the choice is two priority encoders
  // and one-hot selects rather than a rotated scan.
  reg  [     IDX_W-1:0] rr_next;
  reg  [        NB-1:0] rr_mask;
  reg  [        NB-1:0] lb_onehot;
  reg  [        NB-1:0] cand;
  reg  [        NB-1:0] cand_sel;
  reg  [        NB-1:0] cand_below;
  reg  [        NB-1:0] pick_onehot;
  reg  [        NB-1:0] pick_mux;
  reg                   pick_found;
  reg  [     IDX_W-1:0] pick_bank;
  reg  [           2:0] pick_op;
  reg                   pick_pre;
  reg  [UOD_PROW_W-1:0] pick_agg;
  wire                  slot_free = ~mit_lb_req | ref_lb_mit_gnt;

  always @* begin
    cand          = op_ready & ~(mit_lb_req ? lb_onehot : {NB{1'b0}});
    pick_found    = |cand;
    cand_sel      = (|(cand & rr_mask)) ? (cand & rr_mask) : cand;

    cand_below[0] = 1'b0;
    for (b = 1; b < NB; b = b + 1) cand_below[b] = cand_below[b-1] | cand_sel[b-1];
    pick_onehot = cand_sel & ~cand_below;

    // With no candidate the select rests on rr_next, which sets mit_nbr_prow
    pick_mux[0] = pick_found ? pick_onehot[0] : rr_mask[0];
    for (b = 1; b < NB; b = b + 1) begin
      pick_mux[b] = pick_found ? pick_onehot[b] : rr_mask[b] & ~rr_mask[b-1];
    end

    pick_bank = pick_found ? {IDX_W{1'b0}} : rr_next;
    pick_op   = 3'd0;
    pick_pre  = 1'b0;
    pick_agg  = {UOD_PROW_W{1'b0}};
    for (b = 0; b < NB; b = b + 1) begin
      if (pick_onehot[b]) pick_bank = pick_bank | b[IDX_W-1:0];
      if (pick_mux[b]) begin
        pick_op  = pick_op | op_index[b*3+:3];
        pick_pre = pick_pre | op_pre[b];
        pick_agg = pick_agg | step_prow[b*UOD_PROW_W+:UOD_PROW_W];
      end
    end
  end

  reg [UOD_PROW_W-1:0] pick_prow;
  reg                  pick_exists;

  assign mit_nbr_prow = pick_agg;

  always @* begin
    case (pick_op)
      OP_M2: begin
        pick_prow   = row_nbr_prow_m2;
        pick_exists = row_nbr_valid[0];
      end
      OP_M1: begin
        pick_prow   = row_nbr_prow_m1;
        pick_exists = row_nbr_valid[1];
      end
      OP_P1: begin
        pick_prow   = row_nbr_prow_p1;
        pick_exists = row_nbr_valid[2];
      end
      OP_P2: begin
        pick_prow   = row_nbr_prow_p2;
        pick_exists = row_nbr_valid[3];
      end
      default: begin
        pick_prow   = pick_agg;
        pick_exists = 1'b1;
      end
    endcase
  end

  wire pick_load = slot_free & pick_found & (pick_pre | pick_exists);
  wire pick_skip = slot_free & pick_found & ~pick_pre & ~pick_exists;

  always @* begin
    op_gnt  = {NB{1'b0}};
    op_skip = {NB{1'b0}};
    if (mit_lb_req && ref_lb_mit_gnt) op_gnt = lb_onehot;
    if (pick_skip) op_skip = pick_onehot;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mit_lb_req   <= 1'b0;
      mit_lb_op    <= UOD_AOP_ACT;
      mit_lb_bank  <= {UOD_BANK_W{1'b0}};
      mit_lb_prow  <= {UOD_PROW_W{1'b0}};
      mit_lb_reset <= 1'b0;
      rr_next      <= {IDX_W{1'b0}};
      rr_mask      <= {NB{1'b1}};
      lb_onehot    <= {NB{1'b0}};
    end else begin
      if (pick_load) begin
        mit_lb_req   <= 1'b1;
        mit_lb_op    <= pick_pre ? UOD_AOP_PRE : UOD_AOP_ACT;
        mit_lb_bank  <= pick_bank;
        mit_lb_prow  <= pick_prow;
        mit_lb_reset <= ~pick_pre & (pick_op > OP_P2);
        rr_next      <= pick_bank + 1'b1;
        rr_mask      <= pick_onehot[NB-1] ? {NB{1'b1}} : cand_below;
        lb_onehot    <= pick_onehot;
      end else if (ref_lb_mit_gnt) begin
        mit_lb_req <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Alert, back-off and overflow
  // ==========================================================================

  wire upd_hot = (act_a_upd_valid & cnt_a_hot) | (act_b_upd_valid & ~act_b_upd_reset & cnt_b_hot);

  uod_mit_alert u_alert (
      .clk              (clk),
      .rst_n            (rst_n),
      .upd_hot          (upd_hot),
      .hot_now          (|hot_any),
      .pending_any      (|mit_pending),
      .host_act         (look_a),
      .host_act_bank    (arr_a_bank),
      .ovf_events       ({|(up_ovf & up_b_sel), |(up_ovf & up_a_sel)}),
      .reg_mit_bolim    (reg_mit_bolim),
      .reg_mit_hold     (reg_mit_hold),
      .reg_mit_ovf_clr  (reg_mit_ovf_clr),
      .reg_mit_cnt_clr  (reg_mit_cnt_clr),
      .alert            (alert),
      .mit_bo_viol_valid(mit_bo_viol_valid),
      .mit_bo_viol_bank (mit_bo_viol_bank),
      .mit_ovf_flag     (mit_ovf_flag),
      .mit_ovf_cnt      (mit_ovf_cnt)
  );

endmodule
