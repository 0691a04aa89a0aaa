// ============================================================================
// uod_bist_fv.sv : self-test end after an abort proof harness
// ============================================================================

module uod_bist_fv (
    input logic         clk,
    input logic         rst_n,
    input logic         cmd_bist_go,
    input logic         cmd_bist_refused,
    input logic         reg_bist_repair,
    input logic         reg_bist_checker,
    input logic         reg_bist_limit,
    input logic [  4:0] reg_bist_k,
    input logic         reg_bist_abort,
    input logic         reg_bist_clear,
    input logic [  3:0] reg_bist_idx,
    input logic         ref_bist_gnt,
    input logic         ref_bist_idle,
    input logic         ref_lb_bist_gnt,
    input logic         row_bist_map_valid,
    input logic [ 17:0] row_bist_map_prow,
    input logic         row_bist_map_served,
    input logic [  7:0] row_bist_free,
    input logic [ 31:0] row_rtab_lost,
    input logic [135:0] arr_rd_data,
    input logic         row_bist_rpr_done,
    input logic [  1:0] row_bist_rpr_result,
    input logic [  2:0] row_bist_rpr_entry
);

  /* verilator lint_off UNUSEDPARAM */
  `include "uod_geom.vh"
  `include "uod_timing.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Answer bounds and the end bound
  // ==========================================================================

  // Longest wait, in cycles, of each answer of the environment
  localparam integer BANK_WAIT = 4;
  localparam integer LANE_WAIT = 2;
  localparam integer MAP_WAIT = 4;
  localparam integer RPR_WAIT = 8;
  localparam integer IDLE_WAIT = 4;

  // A row that starts in the cycle of the abort still runs its ACT, tRCD, three
  // elements and its PRE with tRP. The march is over in the cycle after the
  // release, and the end then waits for the refresh side to go idle. The ACT,
  // the PRE and the idle wait for their answers.
  localparam integer OWN_BOUND = 4 + UOD_ARR_TRCD + 3 * UOD_NUM_COLS + UOD_ARR_TRP;
  localparam integer END_BOUND = OWN_BOUND + 2 * LANE_WAIT + IDLE_WAIT;
  localparam integer WAIT_W = 4;
  localparam integer AGE_W = 9;

  wire         bist_active;
  wire         bist_end;
  wire         bist_bank_req;
  wire [  4:0] bist_bank_sel;
  wire         bist_bank_rel;
  wire         bist_end_req;
  wire         bist_lb_req;
  wire [  2:0] bist_lb_op;
  wire [  4:0] bist_lb_bank;
  wire [ 17:0] bist_lb_prow;
  wire         bist_map_req;
  wire [  4:0] bist_map_bank;
  wire [ 16:0] bist_map_row;
  wire [  4:0] bist_free_bank;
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
  wire [  7:0] bist_stat;
  wire [ 31:0] bist_entry;
  wire [ 15:0] bist_fail_cnt;
  wire [ 23:0] bist_skip_cnt;
  wire [  4:0] bist_rpr_cnt;
  wire [  4:0] bist_unrpr_cnt;
  wire [  7:0] bist_spfail_cnt;

  uod_bist dut (
      .clk                (clk),
      .rst_n              (rst_n),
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
  // Inputs
  // ==========================================================================

  reg started;
  initial started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) assume (rst_n == started);

  // Waits of the answers so far, and an outstanding repair
  reg [WAIT_W-1:0] bank_wait;
  reg [WAIT_W-1:0] lane_wait;
  reg [WAIT_W-1:0] map_wait;
  reg [WAIT_W-1:0] rpr_wait;
  reg [WAIT_W-1:0] idle_wait;
  reg              rpr_out;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_wait <= {WAIT_W{1'b0}};
      lane_wait <= {WAIT_W{1'b0}};
      map_wait  <= {WAIT_W{1'b0}};
      rpr_wait  <= {WAIT_W{1'b0}};
      idle_wait <= {WAIT_W{1'b0}};
      rpr_out   <= 1'b0;
    end else begin
      bank_wait <= (bist_bank_req && !ref_bist_gnt && !dut.bist_abort_q) ?
          bank_wait + 1'b1 : {WAIT_W{1'b0}};
      lane_wait <= (bist_lb_req && !ref_lb_bist_gnt) ? lane_wait + 1'b1 : {WAIT_W{1'b0}};
      map_wait  <= (bist_map_req && !row_bist_map_valid) ? map_wait + 1'b1 : {WAIT_W{1'b0}};
      rpr_wait  <= (rpr_out && !row_bist_rpr_done) ? rpr_wait + 1'b1 : {WAIT_W{1'b0}};
      idle_wait <= (bist_end_req && !ref_bist_idle) ? idle_wait + 1'b1 : {WAIT_W{1'b0}};
      if (bist_rpr_req) rpr_out <= 1'b1;
      else if (row_bist_rpr_done) rpr_out <= 1'b0;
    end
  end

  // A start comes only outside the period and is never also refused. Every
  // answer follows its request and comes within its bound. The bank grant
  // is free once the abort is taken, because the march then gives up a
  // waiting request.
  always @(*) begin
    if (rst_n) begin
      assume (!cmd_bist_go || (!bist_active && !cmd_bist_refused));
      assume (!ref_bist_gnt || bist_bank_req);
      assume (!ref_lb_bist_gnt || bist_lb_req);
      assume (!row_bist_map_valid || bist_map_req);
      assume (!row_bist_rpr_done || rpr_out);
      assume (!ref_bist_idle || bist_end_req);
      assume (!bist_bank_req || ref_bist_gnt || bank_wait < BANK_WAIT || dut.bist_abort_q);
      assume (!bist_lb_req || ref_lb_bist_gnt || lane_wait < LANE_WAIT);
      assume (!bist_map_req || row_bist_map_valid || map_wait < MAP_WAIT);
      assume (!rpr_out || row_bist_rpr_done || rpr_wait < RPR_WAIT);
      assume (!bist_end_req || ref_bist_idle || idle_wait < IDLE_WAIT);
    end
  end

  // ==========================================================================
  // Age of an abort
  // ==========================================================================

  // An abort counts from the cycle in which the unit takes it
  reg             abort_open;
  reg [AGE_W-1:0] abort_age;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_open <= 1'b0;
      abort_age  <= {AGE_W{1'b0}};
    end else if (bist_end) begin
      abort_open <= 1'b0;
      abort_age  <= {AGE_W{1'b0}};
    end else if (abort_open) begin
      if (abort_age != {AGE_W{1'b1}}) abort_age <= abort_age + 1'b1;
    end else if (dut.bist_abort_take) begin
      abort_open <= 1'b1;
      abort_age  <= {{(AGE_W - 1) {1'b0}}, 1'b1};
    end
  end

  // ==========================================================================
  // Cycles left to the end
  // ==========================================================================

  // Upper bound on the cycles from now to the end pulse, by phase, row step,
  // march state and the waits so far. The proof shows that the age plus this
  // bound never exceeds the end bound.
  localparam [2:0] PHASE_DRAIN = 3'd1;
  localparam [2:0] PHASE_MARCH = 3'd2;
  localparam [2:0] PHASE_REPAIR = 3'd3;
  localparam [2:0] PHASE_FINISH = 3'd4;
  localparam [1:0] STEP_DUE = 2'd0;
  localparam [1:0] STEP_BANK = 2'd1;
  localparam [1:0] STEP_TEST = 2'd2;
  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_ACT = 3'd1;
  localparam [2:0] STATE_TRCD = 3'd2;
  localparam [2:0] STATE_STREAM = 3'd3;
  localparam [2:0] STATE_PRE = 3'd4;
  localparam [2:0] STATE_TRP = 3'd5;
  localparam integer LAST_OP = 3 * UOD_NUM_COLS - 1;
  localparam integer TRCD = UOD_ARR_TRCD;
  localparam integer TRP_LEFT = UOD_ARR_TRP;
  localparam integer LEFT_W = 10;

  wire [2:0] phase = dut.bist_phase;
  wire [1:0] step = dut.bist_step;
  wire [2:0] march_state = dut.u_march.march_state;
  wire [3:0] march_timer = dut.u_march.march_timer;
  wire [1:0] march_element = dut.u_march.march_element;
  wire [5:0] march_col = bist_col_col;

  wire [LEFT_W-1:0] finish_left = IDLE_WAIT + 1;
  wire [LEFT_W-1:0] stream_left = LAST_OP - ({march_element, 6'd0} + {2'd0, march_col}) +
      LANE_WAIT + TRP_LEFT;
  reg  [LEFT_W-1:0] row_left;
  reg  [LEFT_W-1:0] march_left;
  reg  [LEFT_W-1:0] end_left;
  wire [LEFT_W-1:0] map_left = bist_map_req ? MAP_WAIT - map_wait + 1 : 0;

  always @(*) begin
    case (march_state)
      STATE_ACT:    row_left = LANE_WAIT - lane_wait + 1 + TRCD + LAST_OP + LANE_WAIT + TRP_LEFT;
      STATE_TRCD:   row_left = march_timer + LAST_OP + LANE_WAIT + TRP_LEFT;
      STATE_STREAM: row_left = stream_left;
      STATE_PRE:    row_left = LANE_WAIT - lane_wait + TRP_LEFT;
      STATE_TRP:    row_left = march_timer;
      default:      row_left = 0;
    endcase
    case (step)
      STEP_BANK: march_left = BANK_WAIT - bank_wait + 1;
      STEP_TEST: march_left = row_left + 1;
      default:   march_left = 0;
    endcase
    if (march_left < map_left) march_left = map_left;
    case (phase)
      PHASE_DRAIN:  end_left = dut.bist_drain + 2 + finish_left;
      PHASE_MARCH:  end_left = march_left + 1 + finish_left;
      PHASE_REPAIR: end_left = dut.list_rpr_busy ?
          (rpr_out ? RPR_WAIT - rpr_wait : RPR_WAIT + 1) + 2 + finish_left : 1 + finish_left;
      PHASE_FINISH: end_left = bist_end ? 0 : IDLE_WAIT - idle_wait + 1;
      default:      end_left = 0;
    endcase
  end

  // Cycles left without the answer waits. A cycle in which the unit waits
  // for an answer is a stall, and every stall after the abort extends the
  // bound by one. A bank request left after the abort is not a stall.
  wire stalled = (bist_lb_req && !ref_lb_bist_gnt) ||
      (bist_map_req && !row_bist_map_valid) || (dut.list_rpr_busy && !row_bist_rpr_done) ||
      (bist_end_req && !ref_bist_idle);

  reg [AGE_W-1:0] stall;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) stall <= {AGE_W{1'b0}};
    else if (!abort_open) stall <= {AGE_W{1'b0}};
    else if (stalled && stall != {AGE_W{1'b1}}) stall <= stall + 1'b1;
  end

  reg [LEFT_W-1:0] own_row_left;
  reg [LEFT_W-1:0] own_march_left;
  reg [LEFT_W-1:0] own_left;

  always @(*) begin
    case (march_state)
      STATE_ACT:    own_row_left = 1 + TRCD + LAST_OP + TRP_LEFT;
      STATE_TRCD:   own_row_left = march_timer + LAST_OP + TRP_LEFT;
      STATE_STREAM: own_row_left = LAST_OP - ({march_element, 6'd0} + {2'd0, march_col}) + TRP_LEFT;
      STATE_PRE:    own_row_left = TRP_LEFT;
      STATE_TRP:    own_row_left = march_timer;
      default:      own_row_left = 0;
    endcase
    case (step)
      STEP_BANK: own_march_left = 1;
      STEP_TEST: own_march_left = own_row_left + 1;
      default:   own_march_left = 0;
    endcase
    if (bist_map_req && own_march_left == 0) own_march_left = 1;
    case (phase)
      PHASE_DRAIN:  own_left = dut.bist_drain + 3;
      PHASE_MARCH:  own_left = own_march_left + 2;
      PHASE_REPAIR: own_left = dut.list_rpr_busy ? 3 : 2;
      PHASE_FINISH: own_left = bist_end ? 0 : 1;
      default:      own_left = 0;
    endcase
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      bist_abort_end_own : assert property (!abort_open || abort_age <= OWN_BOUND + stall);
      bist_abort_end : assert property (!abort_open || abort_age <= END_BOUND);
      bist_end_in_period : assert property (!bist_end || bist_active);
    end
  end

  // ==========================================================================
  // Induction helpers
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      helper_left : assert property (!abort_open || abort_age + end_left <= END_BOUND);
      helper_own_left : assert property (!abort_open || abort_age + own_left <= OWN_BOUND + stall);
      helper_aborted : assert property (!abort_open || dut.bist_abort_q);
      helper_phase : assert property (!abort_open || (phase >= PHASE_DRAIN && phase <= PHASE_FINISH));
      helper_finish : assert property (phase != PHASE_FINISH || bist_end_req);
      helper_test : assert property (step != STEP_TEST || march_state != STATE_IDLE ||
                                     dut.march_rel);
      helper_march_idle : assert property (step == STEP_TEST || march_state == STATE_IDLE);
      helper_element : assert property (march_state != STATE_STREAM || march_element <= 2'd2);
      helper_trcd : assert property (march_state != STATE_TRCD ||
                                     (march_timer >= 4'd1 && march_timer <= TRCD));
      helper_trp : assert property (march_state != STATE_TRP ||
                                    (march_timer >= 4'd1 && march_timer <= TRP_LEFT - 1));
      helper_lane : assert property (bist_lb_req == (march_state == STATE_ACT ||
                                                     march_state == STATE_PRE ||
                                                     (march_state == STATE_STREAM &&
                                                      march_element == 2'd2 &&
                                                      march_col == 6'd63)));
      helper_bank : assert property ((step == STEP_BANK) == bist_bank_req);
      helper_rpr : assert property (!dut.u_list.list_rpr_wait || rpr_out || bist_rpr_req);
      helper_rpr_busy : assert property (dut.list_rpr_busy == dut.u_list.list_rpr_wait);
      helper_rpr_phase : assert property (!dut.list_rpr_busy || phase == PHASE_REPAIR);
      helper_active : assert property (phase == 3'd0 || bist_active);
      helper_step : assert property (step <= STEP_TEST);
      helper_bank_wait : assert property (bank_wait <= BANK_WAIT &&
                                          (bank_wait == 0 || bist_bank_req));
      helper_lane_wait : assert property (lane_wait <= LANE_WAIT &&
                                          (lane_wait == 0 || bist_lb_req));
      helper_map_wait : assert property (map_wait <= MAP_WAIT && (map_wait == 0 || bist_map_req));
      helper_rpr_wait : assert property (rpr_wait <= RPR_WAIT && (rpr_wait == 0 || rpr_out));
      helper_idle_wait : assert property (idle_wait <= IDLE_WAIT);
      helper_drain : assert property (phase != PHASE_DRAIN || dut.bist_drain < 16);
      helper_map : assert property (!bist_map_req || phase == PHASE_MARCH);
      helper_phase_known : assert property (phase <= PHASE_FINISH && march_state <= STATE_TRP);
      helper_end_req : assert property (!bist_end_req || phase == PHASE_FINISH ||
                                                      (phase == 3'd0 && dut.bist_end_last &&
                                                       bist_active));
      helper_step_phase : assert property (phase == PHASE_MARCH || (step == STEP_DUE &&
                                                                    march_state == STATE_IDLE));
    end
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      cover_abort_in_row : cover property (dut.bist_abort_take && bist_lb_req);
      cover_abort_drain : cover property (dut.bist_abort_take && dut.bist_phase == PHASE_DRAIN);
      cover_abort_end : cover property (abort_open && bist_end);
      cover_abort_withdraw : cover property (dut.bist_abort_q && bist_bank_req && !ref_bist_gnt);
    end
  end

endmodule
