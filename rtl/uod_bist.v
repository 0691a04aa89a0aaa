// ============================================================================
// uod_bist.v : array self-test and self-repair
// ============================================================================

module uod_bist (
    input wire clk,
    input wire rst_n,

    // Start decision
    input wire cmd_bist_go,
    input wire cmd_bist_refused,

    // Registers
    input wire       reg_bist_repair,
    input wire       reg_bist_checker,
    input wire       reg_bist_limit,
    input wire [4:0] reg_bist_k,
    input wire       reg_bist_abort,
    input wire       reg_bist_clear,
    input wire [3:0] reg_bist_idx,

    // Test period
    output reg bist_active,
    output reg bist_end,

    // Bank grant
    output reg        bist_bank_req,
    output wire [4:0] bist_bank_sel,
    input  wire       ref_bist_gnt,
    output wire       bist_bank_rel,
    output reg        bist_end_req,
    input  wire       ref_bist_idle,

    // Lane B
    output wire        bist_lb_req,
    output wire [ 2:0] bist_lb_op,
    output wire [ 4:0] bist_lb_bank,
    output wire [17:0] bist_lb_prow,
    input  wire        ref_lb_bist_gnt,

    // Row mapping
    output reg         bist_map_req,
    output wire [ 4:0] bist_map_bank,
    output wire [16:0] bist_map_row,
    input  wire        row_bist_map_valid,
    input  wire [17:0] row_bist_map_prow,
    input  wire        row_bist_map_served,

    // Free spares and lost banks
    output wire [ 4:0] bist_free_bank,
    input  wire [ 7:0] row_bist_free,
    input  wire [31:0] row_rtab_lost,

    // Column operations
    output wire       bist_col_req,
    output wire [4:0] bist_col_bank,
    output wire [5:0] bist_col_col,
    output wire       bist_col_rd,
    output wire       bist_col_wr,
    output wire [1:0] bist_col_pat,

    // Array read data
    input wire [135:0] arr_rd_data,

    // Repairs
    output wire        bist_rpr_req,
    output wire [ 4:0] bist_rpr_bank,
    output wire [16:0] bist_rpr_row,
    output wire [ 7:0] bist_rpr_good,
    input  wire        row_bist_rpr_done,
    input  wire [ 1:0] row_bist_rpr_result,
    input  wire [ 2:0] row_bist_rpr_entry,

    // Readback
    output wire [ 7:0] bist_stat,
    output wire [31:0] bist_entry,
    output wire [15:0] bist_fail_cnt,
    output wire [23:0] bist_skip_cnt,
    output wire [ 4:0] bist_rpr_cnt,
    output wire [ 4:0] bist_unrpr_cnt,
    output wire [ 7:0] bist_spfail_cnt
);

  /* verilator lint_off UNUSEDPARAM */
  `include "uod_geom.vh"
  `include "uod_timing.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Phases
  // ==========================================================================

  localparam integer PHASE_W = 3;
  localparam [PHASE_W-1:0] PHASE_IDLE = 3'd0;
  localparam [PHASE_W-1:0] PHASE_DRAIN = 3'd1;
  localparam [PHASE_W-1:0] PHASE_MARCH = 3'd2;
  localparam [PHASE_W-1:0] PHASE_REPAIR = 3'd3;
  localparam [PHASE_W-1:0] PHASE_FINISH = 3'd4;

  localparam integer STEP_W = 2;
  localparam [STEP_W-1:0] STEP_DUE = 2'd0;
  localparam [STEP_W-1:0] STEP_BANK = 2'd1;
  localparam [STEP_W-1:0] STEP_TEST = 2'd2;

  localparam integer K_W = 5;

  localparam integer DRAIN_W = 5;
  localparam [DRAIN_W-1:0] DRAIN_LEN = UOD_BIST_DRAIN[DRAIN_W-1:0];

  reg  [   PHASE_W-1:0] bist_phase;
  reg  [    STEP_W-1:0] bist_step;
  reg  [   DRAIN_W-1:0] bist_drain;
  reg                   bist_end_last;
  reg                   bist_repair_q;
  reg                   bist_checker_q;
  reg                   bist_abort_q;
  reg                   bist_rel_q;
  reg                   bist_ctl_repair_q;
  reg                   bist_ctl_checker_q;
  reg                   bist_ctl_limit_q;
  reg  [       K_W-1:0] bist_ctl_k_q;

  wire                  bist_abort_take;
  wire                  bist_aborted;
  wire                  bist_clear_take;
  wire                  bist_march_over;
  wire                  bist_ready;
  wire                  bist_repair_start;
  wire                  bist_end_next;

  wire                  walk_valid;
  wire [UOD_BANK_W-1:0] walk_bank;
  wire                  walk_spare;
  wire [ UOD_ROW_W-1:0] walk_row;
  wire [UOD_HARD_W-1:0] walk_index;
  wire [UOD_PROW_W-1:0] walk_prow;
  wire                  walk_lost;
  reg                   walk_next;
  reg                   walk_skip;

  reg                   map_answered;
  reg                   map_served;
  reg  [UOD_PROW_W-1:0] map_prow;
  wire                  map_issue;

  reg                   march_start;
  wire                  march_busy;
  wire                  march_rel;
  wire                  march_fail;
  wire [UOD_BANK_W-1:0] march_bank;
  wire [UOD_PROW_W-1:0] march_prow;
  wire [ UOD_ROW_W-1:0] march_row;
  wire                  march_spare;

  wire                  list_rpr_busy;
  wire [           4:0] list_count;

  // An abort counts from the go until the march is over, and during the
  // repairs while one is still running or due. An abort in the go cycle was
  // written in the cycle after the start and belongs to the new period.
  assign bist_abort_take = reg_bist_abort & (cmd_bist_go | (bist_phase == PHASE_DRAIN) |
      (bist_phase == PHASE_MARCH) | ((bist_phase == PHASE_REPAIR) & list_rpr_busy));
  assign bist_aborted = bist_abort_q | bist_abort_take;

  // A clear arriving while the period runs, including its last cycle, is
  // dropped. The go of its own cycle clears everything anyway.
  assign bist_clear_take = reg_bist_clear & ~bist_active & ~cmd_bist_go;

  assign walk_lost = row_rtab_lost[walk_bank];
  assign bist_ready = (bist_step == STEP_DUE) | ((bist_step == STEP_TEST) & march_rel);
  // The march is over one cycle after the last row's release, once the list
  // and the good spares hold that row's result.
  assign bist_march_over = (bist_phase == PHASE_MARCH) & (bist_step == STEP_DUE) &
      (~walk_valid | bist_abort_q) & ~bist_map_req;
  assign bist_repair_start = bist_march_over & bist_repair_q & ~bist_aborted & (list_count != 5'd0);
  assign bist_end_next = (bist_phase == PHASE_FINISH) & bist_end_req & ref_bist_idle & ~bist_end;

  assign bist_bank_sel = walk_bank;
  assign bist_map_bank = walk_bank;
  assign bist_map_row = walk_row;
  assign bist_free_bank = walk_bank;
  assign bist_bank_rel = bist_rel_q | march_rel;

  // ==========================================================================
  // Test control
  // ==========================================================================

  // BIST_CTL is delayed one cycle, so the go takes the value of the cycle in
  // which the start was decided and a write in that cycle waits for the next
  // test.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bist_ctl_repair_q  <= 1'b0;
      bist_ctl_checker_q <= 1'b0;
      bist_ctl_limit_q   <= 1'b0;
      bist_ctl_k_q       <= {K_W{1'b0}};
    end else begin
      bist_ctl_repair_q  <= reg_bist_repair;
      bist_ctl_checker_q <= reg_bist_checker;
      bist_ctl_limit_q   <= reg_bist_limit;
      bist_ctl_k_q       <= reg_bist_k;
    end
  end

  // ==========================================================================
  // Period and phase
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bist_phase     <= PHASE_IDLE;
      bist_drain     <= {DRAIN_W{1'b0}};
      bist_active    <= 1'b0;
      bist_end       <= 1'b0;
      bist_end_last  <= 1'b0;
      bist_end_req   <= 1'b0;
      bist_repair_q  <= 1'b0;
      bist_checker_q <= 1'b0;
      bist_abort_q   <= 1'b0;
    end else begin
      bist_end <= bist_end_next;
      bist_end_last <= bist_end;

      // The period and the end request last one cycle past the end pulse,
      // so the refresh side starts no job in the cycle the command side
      // takes back the banks.
      bist_active <= cmd_bist_go | (bist_active & ~bist_end_last);
      bist_end_req  <= (bist_end_req & ~bist_end_last) |
          (bist_march_over & ~bist_repair_start) |
          ((bist_phase == PHASE_REPAIR) & ~list_rpr_busy);

      if (cmd_bist_go) begin
        bist_abort_q <= reg_bist_abort;
      end else if (bist_abort_take) begin
        bist_abort_q <= 1'b1;
      end

      case (bist_phase)
        PHASE_IDLE: begin
          if (cmd_bist_go) begin
            bist_phase     <= PHASE_DRAIN;
            bist_drain     <= DRAIN_LEN - 1'b1;
            bist_repair_q  <= bist_ctl_repair_q;
            bist_checker_q <= bist_ctl_checker_q;
          end
        end

        PHASE_DRAIN: begin
          bist_drain <= bist_drain - 1'b1;
          if (bist_drain == {DRAIN_W{1'b0}}) begin
            bist_phase <= PHASE_MARCH;
          end
        end

        PHASE_MARCH: begin
          if (bist_repair_start) begin
            bist_phase <= PHASE_REPAIR;
          end else if (bist_march_over) begin
            bist_phase <= PHASE_FINISH;
          end
        end

        PHASE_REPAIR: begin
          if (~list_rpr_busy) begin
            bist_phase <= PHASE_FINISH;
          end
        end

        PHASE_FINISH: begin
          if (bist_end) begin
            bist_phase <= PHASE_IDLE;
          end
        end

        default: begin
          bist_phase <= PHASE_IDLE;
        end
      endcase
    end
  end

  // ==========================================================================
  // Lookup of the next logical row
  // ==========================================================================

  // The next row's mapping is read while the current row runs. The walker
  // holds its position until the answer is used, so the request stays valid.
  assign map_issue = (bist_phase == PHASE_MARCH) & walk_valid & ~walk_spare & ~map_answered &
      ~bist_map_req & ~bist_abort_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bist_map_req <= 1'b0;
      map_answered <= 1'b0;
      map_served   <= 1'b0;
      map_prow     <= {UOD_PROW_W{1'b0}};
    end else begin
      if (row_bist_map_valid & bist_map_req) begin
        bist_map_req <= 1'b0;
      end else if (map_issue) begin
        bist_map_req <= 1'b1;
      end

      if (cmd_bist_go | walk_next | walk_skip) begin
        map_answered <= 1'b0;
      end else if (row_bist_map_valid & bist_map_req) begin
        map_answered <= 1'b1;
        map_served   <= row_bist_map_served;
        map_prow     <= row_bist_map_prow;
      end
    end
  end

  // ==========================================================================
  // Row steps
  // ==========================================================================

  // A row is due when the walker holds it and its mapping is known. A lost
  // bank or a lookup not served skips the rest of the bank. The bank is
  // checked again at its grant, and a row whose grant came after an abort
  // is released untested.
  always @(*) begin
    walk_next   = 1'b0;
    walk_skip   = 1'b0;
    march_start = 1'b0;
    if ((bist_phase == PHASE_MARCH) & bist_ready & walk_valid & ~bist_abort_q &
        (walk_spare | map_answered)) begin
      walk_skip = walk_lost | (~walk_spare & ~map_served);
    end
    if ((bist_step == STEP_BANK) & ref_bist_gnt) begin
      walk_skip   = walk_lost & ~bist_abort_q;
      march_start = ~walk_lost & ~bist_abort_q;
      walk_next   = march_start;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bist_step     <= STEP_DUE;
      bist_bank_req <= 1'b0;
      bist_rel_q    <= 1'b0;
    end else begin
      bist_rel_q <= 1'b0;
      case (bist_step)
        // An abort withdraws a request that has not been granted, so that
        // the period ends without waiting for the bank's pending steps.
        STEP_BANK: begin
          if (ref_bist_gnt) begin
            bist_bank_req <= 1'b0;
            bist_step     <= march_start ? STEP_TEST : STEP_DUE;
            bist_rel_q    <= ~march_start;
          end else if (bist_abort_q) begin
            bist_bank_req <= 1'b0;
            bist_step     <= STEP_DUE;
          end
        end

        default: begin
          if (bist_ready) begin
            bist_step <= STEP_DUE;
            if ((bist_phase == PHASE_MARCH) & walk_valid & ~bist_abort_q &
                (walk_spare | map_answered) & ~walk_skip) begin
              bist_step     <= STEP_BANK;
              bist_bank_req <= 1'b1;
            end
          end
        end
      endcase
    end
  end

  // ==========================================================================
  // Walker
  // ==========================================================================

  uod_bist_walk u_walk (
      .clk          (clk),
      .rst_n        (rst_n),
      .walk_start   (cmd_bist_go),
      .walk_clear   (bist_clear_take),
      .walk_limit   (bist_ctl_limit_q),
      .walk_k       (bist_ctl_k_q),
      .walk_stop    (bist_abort_take),
      .walk_next    (walk_next),
      .walk_skip    (walk_skip),
      .walk_free    (row_bist_free),
      .walk_valid   (walk_valid),
      .walk_bank    (walk_bank),
      .walk_spare   (walk_spare),
      .walk_row     (walk_row),
      .walk_index   (walk_index),
      .walk_prow    (walk_prow),
      .walk_skip_cnt(bist_skip_cnt)
  );

  // The index is part of the spare's physical row
  wire unused_walk_index = ^walk_index;

  // ==========================================================================
  // Row sequence and compare
  // ==========================================================================

  uod_bist_march u_march (
      .clk              (clk),
      .rst_n            (rst_n),
      .march_start      (march_start),
      .march_start_bank (walk_bank),
      .march_start_prow (walk_spare ? walk_prow : map_prow),
      .march_start_row  (walk_row),
      .march_start_spare(walk_spare),
      .march_checker    (bist_checker_q),
      .march_busy       (march_busy),
      .march_rel        (march_rel),
      .march_fail       (march_fail),
      .march_bank       (march_bank),
      .march_prow       (march_prow),
      .march_row        (march_row),
      .march_spare      (march_spare),
      .bist_lb_req      (bist_lb_req),
      .bist_lb_op       (bist_lb_op),
      .bist_lb_bank     (bist_lb_bank),
      .bist_lb_prow     (bist_lb_prow),
      .ref_lb_bist_gnt  (ref_lb_bist_gnt),
      .bist_col_req     (bist_col_req),
      .bist_col_bank    (bist_col_bank),
      .bist_col_col     (bist_col_col),
      .bist_col_rd      (bist_col_rd),
      .bist_col_wr      (bist_col_wr),
      .bist_col_pat     (bist_col_pat),
      .arr_rd_data      (arr_rd_data)
  );

  // The busy flag is read by the bound checker only, and a spare's physical
  // row carries its index in the low bits
  wire unused_march_busy = march_busy;
  wire unused_march_prow = ^march_prow[UOD_PROW_W-1:UOD_HARD_W];

  // ==========================================================================
  // Fail list, counts, repairs and status
  // ==========================================================================

  uod_bist_list u_list (
      .clk                (clk),
      .rst_n              (rst_n),
      .list_go            (cmd_bist_go),
      .list_clear         (bist_clear_take),
      .list_refused       (cmd_bist_refused),
      .list_abort         (bist_abort_take),
      .list_end           (bist_end),
      .list_row_valid     (march_rel),
      .list_row_fail      (march_fail),
      .list_row_bank      (march_bank),
      .list_row_index     (march_prow[UOD_HARD_W-1:0]),
      .list_row_row       (march_row),
      .list_row_spare     (march_spare),
      .list_rpr_start     (bist_repair_start),
      .list_rpr_stop      (bist_aborted),
      .list_rpr_busy      (list_rpr_busy),
      .list_count         (list_count),
      .bist_rpr_req       (bist_rpr_req),
      .bist_rpr_bank      (bist_rpr_bank),
      .bist_rpr_row       (bist_rpr_row),
      .bist_rpr_good      (bist_rpr_good),
      .row_bist_rpr_done  (row_bist_rpr_done),
      .row_bist_rpr_result(row_bist_rpr_result),
      .row_bist_rpr_entry (row_bist_rpr_entry),
      .reg_bist_idx       (reg_bist_idx),
      .bist_stat          (bist_stat),
      .bist_entry         (bist_entry),
      .bist_fail_cnt      (bist_fail_cnt),
      .bist_rpr_cnt       (bist_rpr_cnt),
      .bist_unrpr_cnt     (bist_unrpr_cnt),
      .bist_spfail_cnt    (bist_spfail_cnt)
  );

endmodule
