// ============================================================================
// uod_ref_window_fv.sv : lane B slot window proof harness
// ============================================================================

module uod_ref_window_fv (
    input logic         clk,
    input logic         rst_n,
    input logic         cmd_slot_valid_p2,
    input logic [  2:0] cmd_slot_op_p2,
    input logic [  4:0] cmd_slot_bank_p2,
    input logic [ 11:0] reg_t_rfcab,
    input logic [ 11:0] reg_t_rfcsb,
    input logic [ 11:0] reg_t_rfm,
    input logic [ 11:0] reg_t_ecsm,
    input logic [ 11:0] reg_t_nrr,
    input logic         row_init_done,
    input logic [ 31:0] ref_credit_at_min,
    input logic [447:0] ref_group_pointer_flat,
    input logic [ 31:0] mit_pending,
    input logic [ 31:0] mit_proact,
    input logic [ 31:0] mit_any,
    input logic [ 31:0] mit_holder_full,
    input logic         reg_mit_radius2,
    input logic         ecs_want,
    input logic [  4:0] ecs_bank,
    // Requester choices
    input logic [ 31:0] step_ready_next,
    input logic [ 31:0] step_end,
    input logic [  4:0] mit_choice,
    input logic [  2:0] mit_lb_op,
    input logic [ 17:0] mit_lb_prow,
    input logic         mit_lb_reset,
    input logic         ecs_ready_next,
    input logic         ecs_end,
    input logic [  2:0] ecs_lb_op,
    input logic [ 17:0] ecs_lb_prow
);

  /* verilator lint_off UNUSEDPARAM */
  `include "uod_geom.vh"
  `include "uod_ops.vh"
  `include "uod_timing.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Requester contract of the refresh scheduler, a step of 3 rows at radius
  // 1 and 5 at radius 2
  localparam integer STEP_LEN_R1 = 2 + 3 * (UOD_ARR_TRAS + UOD_ARR_TRP);
  localparam integer STEP_LEN_R2 = 2 + 5 * (UOD_ARR_TRAS + UOD_ARR_TRP);
  localparam integer STEP_OPS_R1 = 6;
  localparam integer STEP_OPS_R2 = 10;
  localparam integer ECS_OPS = 2;
  localparam [6:0] STEP_END_R1 = STEP_LEN_R1[6:0];
  localparam [6:0] STEP_END_R2 = STEP_LEN_R2[6:0];
  localparam [6:0] STEP_LAST_OP_R1 = STEP_END_R1 - UOD_ARR_TRP[6:0];
  localparam [6:0] STEP_LAST_OP_R2 = STEP_END_R2 - UOD_ARR_TRP[6:0];

  wire        ref_init_done;
  wire [31:0] ref_refresh_need;
  wire        ref_lb_refresh_gnt;
  wire [ 4:0] ref_lb_refresh_gnt_bank;
  wire [31:0] mit_step_busy;
  wire        ref_mit_go;
  wire [ 4:0] ref_mit_go_bank;
  wire [ 2:0] ref_mit_go_kind;
  wire        ref_mit_go_radius2;
  wire [31:0] ref_nrr_close;
  wire        ecs_busy;
  wire        ecs_done;
  wire        ref_ecs_go;
  wire        ref_ecs_go_manual;
  wire [11:0] ref_ecs_go_budget;
  wire [31:0] ref_busy;
  wire        mit_lb_req;
  wire [ 4:0] mit_lb_bank;
  wire        ref_lb_mit_gnt;
  wire        ecs_lb_req;
  wire [ 4:0] ecs_lb_bank;
  wire        ref_lb_ecs_gnt;
  wire        arr_b_valid;
  wire [ 2:0] arr_b_op;
  wire [ 4:0] arr_b_bank;
  wire [17:0] arr_b_prow;
  wire        ref_lb_reset;

  uod_ref_slot u_slot (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cmd_slot_valid_p2      (cmd_slot_valid_p2),
      .cmd_slot_op_p2         (cmd_slot_op_p2),
      .cmd_slot_bank_p2       (cmd_slot_bank_p2),
      .reg_t_rfcab            (reg_t_rfcab),
      .reg_t_rfcsb            (reg_t_rfcsb),
      .reg_t_rfm              (reg_t_rfm),
      .reg_t_ecsm             (reg_t_ecsm),
      .reg_t_nrr              (reg_t_nrr),
      .ref_credit_at_min      (ref_credit_at_min),
      .ref_credit_above_zero  ({32{1'b0}}),
      .ref_refresh_need       (ref_refresh_need),
      .ref_lb_refresh_gnt     (ref_lb_refresh_gnt),
      .ref_lb_refresh_gnt_bank(ref_lb_refresh_gnt_bank),
      .mit_pending            (mit_pending),
      .mit_proact             (mit_proact),
      .mit_any                (mit_any),
      .mit_step_busy          (mit_step_busy),
      .mit_held               (mit_holder_full),
      .reg_mit_radius2        (reg_mit_radius2),
      .ref_mit_go             (ref_mit_go),
      .ref_mit_go_bank        (ref_mit_go_bank),
      .ref_mit_go_kind        (ref_mit_go_kind),
      .ref_mit_go_radius2     (ref_mit_go_radius2),
      .ref_nrr_close          (ref_nrr_close),
      .ecs_want               (ecs_want),
      .ecs_bank               (ecs_bank),
      .ecs_busy               (ecs_busy),
      .ecs_done               (ecs_done),
      .ref_ecs_go             (ref_ecs_go),
      .ref_ecs_go_manual      (ref_ecs_go_manual),
      .ref_ecs_go_budget      (ref_ecs_go_budget),
      .bist_active            (1'b0),
      .bist_bank_req          (1'b0),
      .bist_bank_sel          (5'd0),
      .bist_bank_rel          (1'b0),
      .bist_end_req           (1'b0),
      .ref_bist_gnt           (),
      .ref_bist_idle          (),
      .ref_busy               (ref_busy)
  );

  uod_ref_laneb u_laneb (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .row_init_done          (row_init_done),
      .reg_ref_init_short     (1'b1),
      .reg_ref_init_k         (4'd0),
      .ref_init_done          (ref_init_done),
      .ref_refresh_need       (ref_refresh_need),
      .mit_pending            (mit_pending),
      .mit_held               (mit_holder_full),
      .mit_proact             (mit_proact),
      .ref_group_pointer_flat (ref_group_pointer_flat),
      .ref_lb_refresh_gnt     (ref_lb_refresh_gnt),
      .ref_lb_refresh_gnt_bank(ref_lb_refresh_gnt_bank),
      .mit_lb_req             (mit_lb_req),
      .mit_lb_op              (mit_lb_op),
      .mit_lb_bank            (mit_lb_bank),
      .mit_lb_prow            (mit_lb_prow),
      .mit_lb_reset           (mit_lb_reset),
      .ref_lb_mit_gnt         (ref_lb_mit_gnt),
      .ecs_lb_req             (ecs_lb_req),
      .ecs_lb_op              (ecs_lb_op),
      .ecs_lb_bank            (ecs_lb_bank),
      .ecs_lb_prow            (ecs_lb_prow),
      .ref_lb_ecs_gnt         (ref_lb_ecs_gnt),
      .bist_active            (1'b0),
      .bist_lb_req            (1'b0),
      .bist_lb_op             (3'd0),
      .bist_lb_bank           (5'd0),
      .bist_lb_prow           (18'd0),
      .ref_lb_bist_gnt        (),
      .arr_b_valid            (arr_b_valid),
      .arr_b_op               (arr_b_op),
      .arr_b_bank             (arr_b_bank),
      .arr_b_prow             (arr_b_prow),
      .ref_lb_reset           (ref_lb_reset)
  );

  // ==========================================================================
  // Reset and configuration
  // ==========================================================================

  reg started;
  initial started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) assume (rst_n == started);

  // Slot lengths are static registers at or above their floors
  always @(posedge clk) begin
    if (started) begin
      assume (reg_t_rfcab == $past(reg_t_rfcab) && reg_t_rfcsb == $past(reg_t_rfcsb) &&
              reg_t_rfm == $past(reg_t_rfm) && reg_t_ecsm == $past(reg_t_ecsm) &&
              reg_t_nrr == $past(reg_t_nrr));
    end
  end

  always @(*) begin
    assume (reg_t_rfcab >= UOD_TRFCAB_MIN && reg_t_rfcsb >= UOD_TRFCSB_MIN &&
            reg_t_rfm >= UOD_TRFM_MIN && reg_t_ecsm >= UOD_TECSM_MIN &&
            reg_t_nrr >= UOD_TNRR_MIN);
  end

  // ==========================================================================
  // Slot commands and shadow windows
  // ==========================================================================

  // For a slot on the dispatch bus in cycle t of length L, lane B may touch
  // a covered bank from t+2 to t+L+1. A later slot on the bank replaces the
  // window, as in the bound checker.
  reg  [31:0] slot_hits;
  reg  [11:0] slot_len;
  reg  [31:0] prior_busy;
  wire [31:0] in_window;

  always @(*) begin
    integer bank;
    for (bank = 0; bank < 32; bank = bank + 1) begin
      slot_hits[bank] = cmd_slot_valid_p2 &&
          (cmd_slot_op_p2 == UOD_SLOT_REFAB || cmd_slot_op_p2 == UOD_SLOT_ECSM ||
           (cmd_slot_op_p2 == UOD_SLOT_REFSB && cmd_slot_bank_p2[1:0] == bank[1:0]) ||
           ((cmd_slot_op_p2 == UOD_SLOT_RFM || cmd_slot_op_p2 == UOD_SLOT_NRR) &&
            cmd_slot_bank_p2 == bank[4:0]));
    end
    case (cmd_slot_op_p2)
      UOD_SLOT_REFAB: slot_len = reg_t_rfcab;
      UOD_SLOT_REFSB: slot_len = reg_t_rfcsb;
      UOD_SLOT_RFM:   slot_len = reg_t_rfm;
      UOD_SLOT_NRR:   slot_len = reg_t_nrr;
      default:        slot_len = reg_t_ecsm;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) prior_busy <= 32'd0;
    else prior_busy <= ref_busy | slot_hits;
  end

  genvar window_bank;
  generate
    for (window_bank = 0; window_bank < 32; window_bank = window_bank + 1) begin : g_window
      reg [12:0] window_left;
      reg        window_fresh;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          window_left  <= 13'd0;
          window_fresh <= 1'b0;
        end else begin
          window_fresh <= slot_hits[window_bank];
          if (slot_hits[window_bank]) window_left <= {1'b0, slot_len} + 13'd1;
          else if (window_left != 13'd0) window_left <= window_left - 13'd1;
        end
      end

      assign in_window[window_bank] = (window_left != 13'd0) && !window_fresh;
    end
  endgenerate

  // The command front end sends slots only after the sweep and never to a
  // bank inside a slot.
  always @(*) begin
    if (rst_n) begin
      assume (!cmd_slot_valid_p2 || ref_init_done);
      assume (!cmd_slot_valid_p2 || cmd_slot_op_p2 <= UOD_SLOT_NRR);
      assume ((slot_hits & prior_busy) == 32'd0);
    end
  end

  // ==========================================================================
  // Mitigation requester
  // ==========================================================================

  // Each bank's step starts at its go and ends on its own. It may present at
  // most STEP_OPS operations, and it must end STEP_LEN cycles after the go,
  // not counting the cycles in which it has an operation ready and not
  // granted, both for the radius that the go carries. Its last operation
  // leaves room for tRP before that end. MIT_CTL may change in any cycle.
  reg  [31:0] step_busy;
  reg  [31:0] step_ready;
  reg         mit_held;
  reg  [ 4:0] mit_held_bank;
  reg  [ 2:0] mit_held_op;
  reg  [17:0] mit_held_prow;
  reg         mit_held_reset;
  wire [31:0] step_granted;
  wire [31:0] step_waiting;
  wire [31:0] step_go;

  assign mit_step_busy = step_busy;
  assign mit_lb_req    = |step_ready;
  assign mit_lb_bank   = mit_choice;

  genvar step_bank;
  generate
    for (step_bank = 0; step_bank < 32; step_bank = step_bank + 1) begin : g_step
      assign step_go[step_bank] = ref_mit_go && (ref_mit_go_bank == step_bank);
      assign step_granted[step_bank] = ref_lb_mit_gnt && (mit_lb_bank == step_bank);
      assign step_waiting[step_bank] = step_ready[step_bank] && !step_granted[step_bank];

      reg       step_radius2;
      reg [6:0] step_age;
      reg [3:0] step_ops;
      wire [6:0] step_end_age = step_radius2 ? STEP_END_R2 : STEP_END_R1;
      wire [6:0] step_last_op = step_radius2 ? STEP_LAST_OP_R2 : STEP_LAST_OP_R1;
      wire [3:0] step_op_limit = step_radius2 ? STEP_OPS_R2[3:0] : STEP_OPS_R1[3:0];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          step_busy[step_bank] <= 1'b0;
          step_ready[step_bank] <= 1'b0;
          step_radius2 <= 1'b1;
          step_age <= 7'd0;
          step_ops <= 4'd0;
        end else if (step_go[step_bank]) begin
          step_busy[step_bank] <= 1'b1;
          step_ready[step_bank] <= 1'b0;
          step_radius2 <= ref_mit_go_radius2;
          step_age <= 7'd0;
          step_ops <= 4'd0;
        end else begin
          if (step_busy[step_bank] && step_end[step_bank]) step_busy[step_bank] <= 1'b0;
          step_ready[step_bank] <= step_waiting[step_bank] || step_ready_next[step_bank];
          if (step_busy[step_bank] && !step_waiting[step_bank]) begin
            step_age <= step_age + 7'd1;
          end
          if (step_granted[step_bank]) step_ops <= step_ops + 4'd1;
        end
      end

      always @(*) begin
        if (rst_n) begin
          assume (!step_end[step_bank] || !step_ready[step_bank]);
          assume (!(step_busy[step_bank] && step_age >= step_end_age) || step_end[step_bank]);
          assume (!step_ready_next[step_bank] ||
                  (step_busy[step_bank] && !step_end[step_bank] && !step_waiting[step_bank] &&
                   step_age < step_last_op &&
                   step_ops + {3'd0, step_granted[step_bank]} < step_op_limit));
        end
      end
    end
  endgenerate

  // One request is presented at a time and held with its fields until the
  // grant, and a request is presented whenever a step has one ready.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mit_held       <= 1'b0;
      mit_held_bank  <= 5'd0;
      mit_held_op    <= UOD_AOP_ACT;
      mit_held_prow  <= 18'd0;
      mit_held_reset <= 1'b0;
    end else begin
      mit_held       <= mit_lb_req && !ref_lb_mit_gnt;
      mit_held_bank  <= mit_lb_bank;
      mit_held_op    <= mit_lb_op;
      mit_held_prow  <= mit_lb_prow;
      mit_held_reset <= mit_lb_reset;
    end
  end

  always @(*) begin
    if (rst_n) begin
      assume (!mit_lb_req || step_ready[mit_lb_bank]);
      assume (mit_lb_op == UOD_AOP_ACT || mit_lb_op == UOD_AOP_PRE);
      assume (!mit_held || (mit_lb_bank == mit_held_bank && mit_lb_op == mit_held_op &&
                            mit_lb_prow == mit_held_prow && mit_lb_reset == mit_held_reset));
    end
  end

  // ==========================================================================
  // ECS requester
  // ==========================================================================

  // A chunk runs in the bank that ecs_bank shows at its go, presents at most
  // ECS_OPS operations and ends with ecs_done within its budget, not counting
  // its waits. ecs_bank changes only while a chunk runs.
  reg         chunk_busy;
  reg         chunk_ready;
  reg  [ 4:0] chunk_bank;
  reg  [11:0] chunk_age;
  reg  [11:0] chunk_budget;
  reg  [ 1:0] chunk_ops;
  reg         ecs_held;
  reg  [ 2:0] ecs_held_op;
  reg  [17:0] ecs_held_prow;
  reg  [ 4:0] ecs_bank_prior;
  reg         ecs_bank_free;
  wire        chunk_waiting;

  assign ecs_busy      = chunk_busy;
  assign ecs_done      = chunk_busy && ecs_end;
  assign ecs_lb_req    = chunk_ready;
  assign ecs_lb_bank   = chunk_bank;
  assign chunk_waiting = chunk_ready && !ref_lb_ecs_gnt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_busy     <= 1'b0;
      chunk_ready    <= 1'b0;
      chunk_bank     <= 5'd0;
      chunk_age      <= 12'd0;
      chunk_budget   <= 12'd0;
      chunk_ops      <= 2'd0;
      ecs_held       <= 1'b0;
      ecs_held_op    <= UOD_AOP_ACT;
      ecs_held_prow  <= 18'd0;
      ecs_bank_prior <= 5'd0;
      ecs_bank_free  <= 1'b1;
    end else begin
      if (ref_ecs_go) begin
        chunk_busy   <= 1'b1;
        chunk_ready  <= 1'b0;
        chunk_bank   <= ecs_bank;
        chunk_age    <= 12'd0;
        chunk_budget <= ref_ecs_go_budget;
        chunk_ops    <= 2'd0;
      end else begin
        if (ecs_done) chunk_busy <= 1'b0;
        chunk_ready <= chunk_waiting || ecs_ready_next;
        if (chunk_busy && !chunk_waiting) chunk_age <= chunk_age + 12'd1;
        if (ref_lb_ecs_gnt) chunk_ops <= chunk_ops + 2'd1;
      end
      ecs_held       <= ecs_lb_req && !ref_lb_ecs_gnt;
      ecs_held_op    <= ecs_lb_op;
      ecs_held_prow  <= ecs_lb_prow;
      ecs_bank_prior <= ecs_bank;
      ecs_bank_free  <= chunk_busy && !ecs_done;
    end
  end

  always @(*) begin
    if (rst_n) begin
      assume (!ecs_done || !chunk_ready);
      assume (!(chunk_busy && chunk_age >= chunk_budget) || ecs_done);
      assume (!ecs_ready_next || (chunk_busy && !ecs_done && !chunk_waiting &&
                                  chunk_age < chunk_budget &&
                                  chunk_ops + {1'b0, ref_lb_ecs_gnt} < ECS_OPS));
      assume (ecs_lb_op == UOD_AOP_ACT || ecs_lb_op == UOD_AOP_PRE);
      assume (!ecs_held || (ecs_lb_op == ecs_held_op && ecs_lb_prow == ecs_held_prow));
      assume (ecs_bank_free || ecs_bank == ecs_bank_prior);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      laneb_op_in_window :
      assert property (!(arr_b_valid && arr_b_op != UOD_AOP_REFCLR) || in_window[arr_b_bank]);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cover_first_refresh : cover property (arr_b_valid && arr_b_op == UOD_AOP_REF);
      cover_mit_grant : cover property (ref_lb_mit_gnt);
      cover_ecs_grant : cover property (ref_lb_ecs_gnt);
      cover_nrr_step : cover property (ref_mit_go && ref_mit_go_kind == UOD_MJOB_NRR);
    end
  end

endmodule
