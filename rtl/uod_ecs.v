// ============================================================================
// uod_ecs.v : error check-and-scrub sequencer and slot jobs
// ============================================================================

module uod_ecs (
    input wire clk,
    input wire rst_n,

    // Configuration
    input wire [ 1:0] reg_ecs_mode,
    input wire [ 5:0] reg_ecs_hours,
    input wire        reg_ecs_tmode_en,
    input wire [ 4:0] reg_ecs_tmode_k,
    input wire        reg_ecs_preset,
    input wire [27:0] reg_ecs_preset_pos,
    input wire        reg_ecc_bypass,
    input wire        reg_trn_clear,

    // Jobs from the slot scheduler
    input  wire        ref_ecs_go,
    input  wire        ref_ecs_go_manual,
    input  wire [11:0] ref_ecs_go_budget,
    output wire        ecs_busy,
    output reg         ecs_done,
    output wire        ecs_want,
    output wire [ 4:0] ecs_bank,

    // Lane B
    output reg         ecs_lb_req,
    output reg  [ 2:0] ecs_lb_op,
    output wire [ 4:0] ecs_lb_bank,
    output reg  [17:0] ecs_lb_prow,
    input  wire        ref_lb_ecs_gnt,

    // Row mapping
    output reg         ecs_map_req,
    output wire [ 4:0] ecs_map_bank,
    output wire [16:0] ecs_map_row,
    input  wire        row_ecs_map_valid,
    input  wire        row_ecs_map_served,
    input  wire [17:0] row_ecs_map_prow,
    input  wire        row_rtab_block_ecs,

    // Codeword reads
    output reg         ecs_col_req,
    output wire [ 4:0] ecs_col_bank,
    output wire [16:0] ecs_col_row,
    output reg  [ 5:0] ecs_col_col,
    input  wire        rmw_ecs_col_gnt,

    // Decoded results
    input wire       dec_res_valid,
    input wire [1:0] dec_res_src,
    input wire       dec_res_corr,
    input wire       dec_res_ue,

    // Events to the transparency counters
    output reg         ecs_ev_cw_valid,
    output reg         ecs_ev_cw_corr,
    output reg         ecs_ev_cw_ue,
    output reg         ecs_ev_row_valid,
    output reg  [ 4:0] ecs_ev_row_bank,
    output reg  [16:0] ecs_ev_row_row,
    output reg  [ 6:0] ecs_ev_row_tally,
    output reg         ecs_ev_pass_end,
    output wire [27:0] ecs_pos,
    output wire        ecs_behind,
    output wire        ecs_active
);

  // The include files hold more constants than this unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "uod_geom.vh"
  `include "uod_ops.vh"
  `include "uod_timing.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Job states and limits
  // ==========================================================================

  localparam integer STATE_W = 3;
  localparam [STATE_W-1:0] STATE_IDLE = 3'd0;
  localparam [STATE_W-1:0] STATE_MAP = 3'd1;
  localparam [STATE_W-1:0] STATE_ACT = 3'd2;
  localparam [STATE_W-1:0] STATE_READ = 3'd3;
  localparam [STATE_W-1:0] STATE_PRE = 3'd4;
  localparam [STATE_W-1:0] STATE_TRP = 3'd5;

  localparam integer LEN_W = UOD_COL_W + 1;
  localparam integer BUDGET_W = 12;
  localparam integer TIMER_W = 4;
  localparam integer CREDIT_W = 10;

  // A PRE may be granted this many cycles after the last read, so that the
  // write-back four cycles after the read reaches the array first.
  localparam integer RD_TO_PRE = 5;

  // Budget cycles that must be left at a read grant and at an ACT request.
  // The ACT figure covers one read at the earliest slot after the ACT.
  localparam integer READ_TAIL = RD_TO_PRE + UOD_ARR_TRP;
  localparam integer ONE_READ = 1 + UOD_ARR_TRCD + READ_TAIL;
  localparam integer ACT_TAIL = (UOD_ARR_TRAS + UOD_ARR_TRP > ONE_READ) ?
      UOD_ARR_TRAS + UOD_ARR_TRP : ONE_READ;

  localparam [LEN_W-1:0] ROW_CODEWORDS = UOD_NUM_COLS[LEN_W-1:0];
  localparam [UOD_COL_W-1:0] LAST_COL = {UOD_COL_W{1'b1}};
  localparam [UOD_BANK_W-1:0] LAST_BANK = {UOD_BANK_W{1'b1}};
  localparam [UOD_ROW_W-1:0] LAST_ROW = {UOD_ROW_W{1'b1}};
  localparam [4:0] ROW_BITS = UOD_ROW_W[4:0];

  // ==========================================================================
  // Position
  // ==========================================================================

  reg  [UOD_ECSPOS_W-1:0] ecs_pos_q;
  wire [   UOD_COL_W-1:0] ecs_pos_col;
  wire [  UOD_BANK_W-1:0] ecs_pos_bank;
  wire [   UOD_ROW_W-1:0] ecs_pos_row;

  assign ecs_pos_col  = ecs_pos_q[UOD_COL_W-1:0];
  assign ecs_pos_bank = ecs_pos_q[UOD_COL_W+:UOD_BANK_W];
  assign ecs_pos_row  = ecs_pos_q[UOD_COL_W+UOD_BANK_W+:UOD_ROW_W];
  assign ecs_pos      = ecs_pos_q;
  assign ecs_bank     = ecs_pos_bank;

  // Last row of a pass, registered from the test-mode fields
  reg [UOD_ROW_W-1:0] ecs_row_limit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecs_row_limit <= LAST_ROW;
    end else if (reg_ecs_tmode_en & (reg_ecs_tmode_k < ROW_BITS)) begin
      ecs_row_limit <= ~({UOD_ROW_W{1'b1}} << reg_ecs_tmode_k);
    end else begin
      ecs_row_limit <= LAST_ROW;
    end
  end

  // ==========================================================================
  // Pacing
  // ==========================================================================

  reg                 ecs_pace_run;
  wire                ecs_consume;
  wire [CREDIT_W-1:0] ecs_credit;
  wire                ecs_earn;

  // Registered so that the mode register does not reach the fraction adder
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecs_pace_run <= 1'b0;
    end else begin
      ecs_pace_run <= (reg_ecs_mode == UOD_ECS_AUTO) & ~reg_ecs_tmode_en;
    end
  end

  uod_ecs_pace #(
      .CREDIT_W(CREDIT_W)
  ) u_pace (
      .clk          (clk),
      .rst_n        (rst_n),
      .pace_run     (ecs_pace_run),
      .reg_ecs_hours(reg_ecs_hours),
      .pace_consume (ecs_consume),
      .pace_credit  (ecs_credit),
      .pace_behind  (ecs_behind),
      .pace_earn    (ecs_earn)
  );

  // Credit pulses are read only by the unit testbench.
  wire                    unused_earn = ecs_earn;

  // ==========================================================================
  // Job start
  // ==========================================================================

  reg  [     STATE_W-1:0] ecs_state;
  reg                     ecs_abort;
  reg                     ecs_paced;
  reg  [  UOD_BANK_W-1:0] ecs_job_bank;
  reg  [   UOD_ROW_W-1:0] ecs_job_row;
  reg  [       LEN_W-1:0] ecs_issue_left;
  reg  [    BUDGET_W-1:0] ecs_left;
  reg  [     TIMER_W-1:0] ecs_trcd_wait;
  reg  [     TIMER_W-1:0] ecs_tras_wait;
  reg  [     TIMER_W-1:0] ecs_tail_wait;
  reg  [     TIMER_W-1:0] ecs_trp_wait;

  localparam integer SETTLE_W = 2;
  localparam [SETTLE_W-1:0] SETTLE_CYCLES = 2'd3;

  reg                     ecs_preset_pend;
  reg  [    SETTLE_W-1:0] ecs_settle;
  wire                    ecs_settled;
  reg  [UOD_ECSPOS_W-1:0] ecs_preset_val;
  wire                    ecs_preset_now;
  wire [UOD_ECSPOS_W-1:0] ecs_preset_pos;
  wire [UOD_ECSPOS_W-1:0] ecs_start_pos;
  wire [   UOD_COL_W-1:0] ecs_start_col;

  wire                    ecs_idle;
  wire                    ecs_auto;
  wire                    ecs_manual;
  wire                    ecs_start;
  wire                    ecs_start_ok;
  wire [       LEN_W-1:0] ecs_row_rest;
  wire [       LEN_W-1:0] ecs_start_len;

  assign ecs_idle = (ecs_state == STATE_IDLE);
  assign ecs_auto = (reg_ecs_mode == UOD_ECS_AUTO);
  assign ecs_manual = (reg_ecs_mode == UOD_ECS_MANUAL);

  // A preset waits for the running job to end, and a go in the cycle it
  // lands starts from the preset position.
  assign ecs_preset_now = ecs_idle & (reg_ecs_preset | ecs_preset_pend);
  assign ecs_preset_pos = reg_ecs_preset ? reg_ecs_preset_pos : ecs_preset_val;
  assign ecs_start_pos = ecs_preset_now ? ecs_preset_pos : ecs_pos_q;
  assign ecs_start_col = ecs_start_pos[UOD_COL_W-1:0];

  assign ecs_start = ref_ecs_go & ecs_idle;

  // The slot scheduler chose this job from the bank it saw a few cycles ago.
  // A go that meets a preset which moved the position since then is declined,
  // so a chunk never runs in a bank that the slot does not cover.
  assign ecs_settled = ~ecs_preset_now & (ecs_settle == {SETTLE_W{1'b0}});
  assign ecs_start_ok = ecs_settled & ~reg_ecc_bypass & ~row_rtab_block_ecs &
      (ref_ecs_go_manual ? ecs_manual
                         : ecs_auto & (reg_ecs_tmode_en | (ecs_credit != {CREDIT_W{1'b0}})));

  assign ecs_row_rest = ROW_CODEWORDS - {1'b0, ecs_start_col};
  assign ecs_start_len = ref_ecs_go_manual ? {{(LEN_W - 1) {1'b0}}, 1'b1}
                       : reg_ecs_tmode_en ? ecs_row_rest
                       : ({{(CREDIT_W - LEN_W) {1'b0}}, ecs_row_rest} <= ecs_credit) ? ecs_row_rest
                       : ecs_credit[LEN_W-1:0];

  // Manual work needs no request, because every ECSM slot offers a go.
  assign ecs_want = ecs_settled & ~reg_ecc_bypass & ~row_rtab_block_ecs & ecs_auto &
      (reg_ecs_tmode_en | (ecs_credit != {CREDIT_W{1'b0}}));
  assign ecs_active = (reg_ecs_mode != UOD_ECS_OFF);
  assign ecs_busy = ~ecs_idle | ecs_done;

  assign ecs_map_bank = ecs_job_bank;
  assign ecs_map_row = ecs_job_row;
  assign ecs_lb_bank = ecs_job_bank;
  assign ecs_col_bank = ecs_job_bank;
  assign ecs_col_row = ecs_job_row;

  // ==========================================================================
  // Job sequence
  // ==========================================================================

  reg [ STATE_W-1:0] ecs_state_next;
  reg                ecs_done_next;
  reg                ecs_map_req_next;
  reg                ecs_lb_req_next;
  reg [         2:0] ecs_lb_op_next;
  reg                ecs_col_req_next;
  reg [   LEN_W-1:0] ecs_issue_left_next;
  reg [BUDGET_W-1:0] ecs_left_next;
  reg [ TIMER_W-1:0] ecs_trcd_wait_next;
  reg [ TIMER_W-1:0] ecs_tras_wait_next;
  reg [ TIMER_W-1:0] ecs_tail_wait_next;
  reg [ TIMER_W-1:0] ecs_trp_wait_next;
  reg                ecs_abort_next;
  reg                ecs_reads_over;

  function automatic [TIMER_W-1:0] count_down;
    input [TIMER_W-1:0] value;
    begin
      count_down = (value == {TIMER_W{1'b0}}) ? value : value - 1'b1;
    end
  endfunction

  always @(*) begin
    ecs_state_next = ecs_state;
    ecs_done_next = 1'b0;
    ecs_map_req_next = ecs_map_req;
    ecs_lb_req_next = ecs_lb_req;
    ecs_lb_op_next = ecs_lb_op;
    ecs_col_req_next = 1'b0;
    ecs_issue_left_next = ecs_issue_left - {{(LEN_W - 1) {1'b0}}, rmw_ecs_col_gnt};
    ecs_left_next = (ecs_left == {BUDGET_W{1'b0}}) ? ecs_left : ecs_left - 1'b1;
    ecs_trcd_wait_next = count_down(ecs_trcd_wait);
    ecs_tras_wait_next = count_down(ecs_tras_wait);
    ecs_tail_wait_next = rmw_ecs_col_gnt ? RD_TO_PRE[TIMER_W-1:0] - 1'b1 :
        count_down(ecs_tail_wait);
    ecs_trp_wait_next = count_down(ecs_trp_wait);
    ecs_abort_next = ecs_abort | reg_ecc_bypass;
    ecs_reads_over      = (ecs_issue_left_next == {LEN_W{1'b0}}) | ecs_abort_next |
        (ecs_left_next < READ_TAIL[BUDGET_W-1:0]);

    case (ecs_state)
      STATE_IDLE: begin
        if (ecs_start) begin
          ecs_abort_next = 1'b0;
          ecs_issue_left_next = ecs_start_len;
          ecs_left_next       = (ref_ecs_go_budget == {BUDGET_W{1'b0}}) ?
              ref_ecs_go_budget : ref_ecs_go_budget - 1'b1;
          if (ecs_start_ok) begin
            ecs_state_next   = STATE_MAP;
            ecs_map_req_next = 1'b1;
          end else begin
            ecs_done_next = 1'b1;
          end
        end
      end

      // A row is opened only if one read and its PRE fit the budget when
      // lane B grants the ACT at once. A lookup that the table could not
      // serve ends the chunk before any read, so the position stays.
      STATE_MAP: begin
        if (row_ecs_map_valid) begin
          ecs_map_req_next = 1'b0;
          if (row_ecs_map_served & ~ecs_abort_next &
              (ecs_left_next >= ACT_TAIL[BUDGET_W-1:0])) begin
            ecs_state_next  = STATE_ACT;
            ecs_lb_req_next = 1'b1;
            ecs_lb_op_next  = UOD_AOP_ACT;
          end else begin
            ecs_state_next = STATE_IDLE;
            ecs_done_next  = 1'b1;
          end
        end
      end

      STATE_ACT: begin
        if (ref_lb_ecs_gnt) begin
          ecs_lb_req_next    = 1'b0;
          ecs_state_next     = STATE_READ;
          ecs_trcd_wait_next = UOD_ARR_TRCD[TIMER_W-1:0];
          ecs_tras_wait_next = UOD_ARR_TRAS[TIMER_W-1:0] - 1'b1;
        end
      end

      // A read request is dropped, not held, once the budget has no room
      // for it. The column lane keeps no state, so this is safe.
      STATE_READ: begin
        if (ecs_reads_over) begin
          ecs_state_next = STATE_PRE;
        end else begin
          ecs_col_req_next = (ecs_trcd_wait_next == {TIMER_W{1'b0}});
        end
      end

      STATE_PRE: begin
        if (ecs_lb_req & ref_lb_ecs_gnt) begin
          ecs_lb_req_next   = 1'b0;
          ecs_state_next    = STATE_TRP;
          ecs_trp_wait_next = UOD_ARR_TRP[TIMER_W-1:0] - 1'b1;
        end else if ((ecs_tras_wait_next == {TIMER_W{1'b0}}) &
                     (ecs_tail_wait_next == {TIMER_W{1'b0}})) begin
          ecs_lb_req_next = 1'b1;
          ecs_lb_op_next  = UOD_AOP_PRE;
        end
      end

      STATE_TRP: begin
        if (ecs_trp_wait_next == {TIMER_W{1'b0}}) begin
          ecs_state_next = STATE_IDLE;
          ecs_done_next  = 1'b1;
        end
      end

      default: begin
        ecs_state_next = STATE_IDLE;
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecs_state      <= STATE_IDLE;
      ecs_done       <= 1'b0;
      ecs_map_req    <= 1'b0;
      ecs_lb_req     <= 1'b0;
      ecs_lb_op      <= UOD_AOP_ACT;
      ecs_col_req    <= 1'b0;
      ecs_issue_left <= {LEN_W{1'b0}};
      ecs_left       <= {BUDGET_W{1'b0}};
      ecs_trcd_wait  <= {TIMER_W{1'b0}};
      ecs_tras_wait  <= {TIMER_W{1'b0}};
      ecs_tail_wait  <= {TIMER_W{1'b0}};
      ecs_trp_wait   <= {TIMER_W{1'b0}};
      ecs_abort      <= 1'b0;
    end else begin
      ecs_state      <= ecs_state_next;
      ecs_done       <= ecs_done_next;
      ecs_map_req    <= ecs_map_req_next;
      ecs_lb_req     <= ecs_lb_req_next;
      ecs_lb_op      <= ecs_lb_op_next;
      ecs_col_req    <= ecs_col_req_next;
      ecs_issue_left <= ecs_issue_left_next;
      ecs_left       <= ecs_left_next;
      ecs_trcd_wait  <= ecs_trcd_wait_next;
      ecs_tras_wait  <= ecs_tras_wait_next;
      ecs_tail_wait  <= ecs_tail_wait_next;
      ecs_trp_wait   <= ecs_trp_wait_next;
      ecs_abort      <= ~ecs_idle & ecs_abort_next;
    end
  end

  // Job address and column pointer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecs_job_bank <= {UOD_BANK_W{1'b0}};
      ecs_job_row  <= {UOD_ROW_W{1'b0}};
      ecs_col_col  <= {UOD_COL_W{1'b0}};
      ecs_lb_prow  <= {UOD_PROW_W{1'b0}};
      ecs_paced    <= 1'b0;
    end else begin
      if (ecs_start) begin
        ecs_job_bank <= ecs_start_pos[UOD_COL_W+:UOD_BANK_W];
        ecs_job_row  <= ecs_start_pos[UOD_COL_W+UOD_BANK_W+:UOD_ROW_W];
        ecs_col_col  <= ecs_start_col;
        ecs_paced    <= ~ref_ecs_go_manual & ~reg_ecs_tmode_en;
      end else if (rmw_ecs_col_gnt) begin
        ecs_col_col <= ecs_col_col + 1'b1;
      end
      if ((ecs_state == STATE_MAP) & row_ecs_map_valid) begin
        ecs_lb_prow <= row_ecs_map_prow;
      end
    end
  end

  // ==========================================================================
  // Results, position and tally
  // ==========================================================================

  // A result counts only if bypass stayed low from the go to the result,
  // because the decoder and the write-back sample bypass in different
  // cycles. Later results of the job are dropped with it, so the position
  // stops at the first dropped codeword.
  wire                    ecs_res_mine;
  wire                    ecs_res_keep;
  wire                    ecs_res_err;
  wire                    ecs_row_end;
  wire                    ecs_pass_wrap;
  wire [UOD_ECSPOS_W-1:0] ecs_pos_inc;
  reg  [ UOD_TALLY_W-1:0] ecs_tally;
  wire [ UOD_TALLY_W-1:0] ecs_tally_base;
  wire [ UOD_TALLY_W-1:0] ecs_tally_inc;

  assign ecs_res_mine = dec_res_valid & (dec_res_src == UOD_SRC_ECS);
  assign ecs_res_keep = ecs_res_mine & ~ecs_abort & ~reg_ecc_bypass;
  assign ecs_res_err = dec_res_corr | dec_res_ue;
  assign ecs_row_end = (ecs_pos_col == LAST_COL);
  assign ecs_pass_wrap = ecs_row_end & (ecs_pos_bank == LAST_BANK) & (ecs_pos_row >= ecs_row_limit);
  assign ecs_pos_inc = ecs_pos_q + 1'b1;
  assign ecs_consume = ecs_res_keep & ecs_paced;

  // A clear restarts the tally from the result of its own cycle. uod_trn
  // sees that result as an event one cycle later, after its own clear, so
  // the tally and the live counts put every codeword on the same side.
  assign ecs_tally_base = reg_trn_clear ? {UOD_TALLY_W{1'b0}} : ecs_tally;
  assign ecs_tally_inc = ecs_tally_base + {{(UOD_TALLY_W - 1) {1'b0}}, ecs_res_err};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecs_pos_q       <= {UOD_ECSPOS_W{1'b0}};
      ecs_tally       <= {UOD_TALLY_W{1'b0}};
      ecs_preset_pend <= 1'b0;
      ecs_preset_val  <= {UOD_ECSPOS_W{1'b0}};
      ecs_settle      <= {SETTLE_W{1'b0}};
    end else begin
      if (ecs_preset_now) begin
        ecs_settle <= SETTLE_CYCLES;
      end else if (ecs_settle != {SETTLE_W{1'b0}}) begin
        ecs_settle <= ecs_settle - 1'b1;
      end

      if (reg_ecs_preset) begin
        ecs_preset_val <= reg_ecs_preset_pos;
      end
      ecs_preset_pend <= ~ecs_idle & (reg_ecs_preset | ecs_preset_pend);

      if (ecs_preset_now) begin
        ecs_pos_q <= ecs_preset_pos;
        ecs_tally <= {UOD_TALLY_W{1'b0}};
      end else if (ecs_res_keep) begin
        ecs_pos_q <= ecs_pass_wrap ? {UOD_ECSPOS_W{1'b0}} : ecs_pos_inc;
        ecs_tally <= ecs_row_end ? {UOD_TALLY_W{1'b0}} : ecs_tally_inc;
      end else if (reg_trn_clear) begin
        ecs_tally <= {UOD_TALLY_W{1'b0}};
      end
    end
  end

  // ==========================================================================
  // Events
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecs_ev_cw_valid  <= 1'b0;
      ecs_ev_cw_corr   <= 1'b0;
      ecs_ev_cw_ue     <= 1'b0;
      ecs_ev_row_valid <= 1'b0;
      ecs_ev_row_bank  <= {UOD_BANK_W{1'b0}};
      ecs_ev_row_row   <= {UOD_ROW_W{1'b0}};
      ecs_ev_row_tally <= {UOD_TALLY_W{1'b0}};
      ecs_ev_pass_end  <= 1'b0;
    end else begin
      ecs_ev_cw_valid  <= ecs_res_keep;
      ecs_ev_cw_corr   <= ecs_res_keep & dec_res_corr;
      ecs_ev_cw_ue     <= ecs_res_keep & dec_res_ue;
      ecs_ev_row_valid <= ecs_res_keep & ecs_row_end;
      ecs_ev_pass_end  <= ecs_res_keep & ecs_pass_wrap;
      if (ecs_res_keep & ecs_row_end) begin
        ecs_ev_row_bank  <= ecs_pos_bank;
        ecs_ev_row_row   <= ecs_pos_row;
        ecs_ev_row_tally <= ecs_tally_inc;
      end
    end
  end

endmodule
