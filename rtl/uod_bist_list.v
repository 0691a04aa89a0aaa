// ============================================================================
// uod_bist_list.v : self-test fail list, counts, repairs and status
// ============================================================================

module uod_bist_list (
    input wire clk,
    input wire rst_n,

    // Period events
    input wire list_go,
    input wire list_clear,
    input wire list_refused,
    input wire list_abort,
    input wire list_end,

    // Tested rows
    input wire        list_row_valid,
    input wire        list_row_fail,
    input wire [ 4:0] list_row_bank,
    input wire [ 2:0] list_row_index,
    input wire [16:0] list_row_row,
    input wire        list_row_spare,

    // Repair queue
    input  wire        list_rpr_start,
    input  wire        list_rpr_stop,
    output reg         list_rpr_busy,
    output reg  [ 4:0] list_count,
    output reg         bist_rpr_req,
    output reg  [ 4:0] bist_rpr_bank,
    output reg  [16:0] bist_rpr_row,
    output reg  [ 7:0] bist_rpr_good,
    input  wire        row_bist_rpr_done,
    input  wire [ 1:0] row_bist_rpr_result,
    input  wire [ 2:0] row_bist_rpr_entry,

    // Readback
    input  wire [ 3:0] reg_bist_idx,
    output wire [ 7:0] bist_stat,
    output wire [31:0] bist_entry,
    output reg  [15:0] bist_fail_cnt,
    output reg  [ 4:0] bist_rpr_cnt,
    output reg  [ 4:0] bist_unrpr_cnt,
    output reg  [ 7:0] bist_spfail_cnt
);

  /* verilator lint_off UNUSEDPARAM */
  `include "uod_geom.vh"
  `include "uod_ops.vh"
  `include "uod_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Widths
  // ==========================================================================

  localparam integer ENTRIES = 16;
  localparam integer IDX_W = 4;
  localparam integer PTR_W = IDX_W + 1;
  localparam integer STATE_W = 3;
  localparam integer FAIL_W = 16;
  localparam integer SPFAIL_W = 8;
  localparam integer RPR_W = 5;
  localparam integer STAT_W = 8;
  localparam integer ENTRY_W = 32;

  localparam [PTR_W-1:0] FULL = ENTRIES[PTR_W-1:0];
  localparam [FAIL_W-1:0] FAIL_MAX = {FAIL_W{1'b1}};
  localparam [SPFAIL_W-1:0] SPFAIL_MAX = {SPFAIL_W{1'b1}};

  // ==========================================================================
  // Row results
  // ==========================================================================

  wire list_reset;
  wire list_logical_fail;
  wire list_spare_fail;
  wire list_spare_pass;
  wire list_room;

  assign list_reset = list_go | list_clear;
  // A logical row can sit on a spare through its repair, so the walker's
  // flag tells the kinds apart, not the physical row.
  assign list_logical_fail = list_row_valid & list_row_fail & ~list_row_spare;
  assign list_spare_fail = list_row_valid & list_row_fail & list_row_spare;
  assign list_spare_pass = list_row_valid & ~list_row_fail & list_row_spare;
  assign list_room = (list_count != FULL);

  // Spares tested and passed in this test, per bank
  reg [UOD_NUM_HARD-1:0] list_good[0:UOD_NUM_BANKS-1];

  integer g;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (g = 0; g < UOD_NUM_BANKS; g = g + 1) begin
        list_good[g] <= {UOD_NUM_HARD{1'b0}};
      end
    end else if (list_go) begin
      for (g = 0; g < UOD_NUM_BANKS; g = g + 1) begin
        list_good[g] <= {UOD_NUM_HARD{1'b0}};
      end
    end else if (list_spare_pass) begin
      list_good[list_row_bank][list_row_index] <= 1'b1;
    end
  end

  // ==========================================================================
  // Fail list
  // ==========================================================================

  reg  [ UOD_ROW_W-1:0] list_row          [0:ENTRIES-1];
  reg  [UOD_BANK_W-1:0] list_bank         [0:ENTRIES-1];
  reg  [   STATE_W-1:0] list_state        [0:ENTRIES-1];
  reg  [UOD_HARD_W-1:0] list_hard         [0:ENTRIES-1];
  reg  [     PTR_W-1:0] list_rd_ptr;
  reg                   list_rpr_wait;
  wire [     IDX_W-1:0] list_wr_idx;
  wire [     IDX_W-1:0] list_rd_idx;
  wire [     PTR_W-1:0] list_rd_next;
  reg  [   STATE_W-1:0] list_result_state;

  assign list_wr_idx  = list_count[IDX_W-1:0];
  assign list_rd_idx  = list_rd_ptr[IDX_W-1:0];
  assign list_rd_next = list_rd_ptr + 1'b1;

  always @(*) begin
    case (row_bist_rpr_result)
      UOD_BRPR_DONE: list_result_state = UOD_BIST_E_REPAIRED;
      UOD_BRPR_NONE: list_result_state = UOD_BIST_E_NOSPARE;
      UOD_BRPR_LOST: list_result_state = UOD_BIST_E_LOST;
      default:       list_result_state = UOD_BIST_E_SOFT;
    endcase
  end

  integer e;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        list_row[e]   <= {UOD_ROW_W{1'b0}};
        list_bank[e]  <= {UOD_BANK_W{1'b0}};
        list_state[e] <= UOD_BIST_E_EMPTY;
        list_hard[e]  <= {UOD_HARD_W{1'b0}};
      end
      list_count <= {PTR_W{1'b0}};
    end else if (list_reset) begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        list_row[e]   <= {UOD_ROW_W{1'b0}};
        list_bank[e]  <= {UOD_BANK_W{1'b0}};
        list_state[e] <= UOD_BIST_E_EMPTY;
        list_hard[e]  <= {UOD_HARD_W{1'b0}};
      end
      list_count <= {PTR_W{1'b0}};
    end else begin
      if (list_logical_fail & list_room) begin
        list_row[list_wr_idx]   <= list_row_row;
        list_bank[list_wr_idx]  <= list_row_bank;
        list_state[list_wr_idx] <= UOD_BIST_E_FAILING;
        list_count              <= list_count + 1'b1;
      end
      if (list_rpr_wait & row_bist_rpr_done) begin
        list_state[list_rd_idx] <= list_result_state;
        if (row_bist_rpr_result == UOD_BRPR_DONE) begin
          list_hard[list_rd_idx] <= row_bist_rpr_entry;
        end
      end
    end
  end

  assign bist_entry[UOD_BIST_F_ROW+:UOD_ROW_W] = list_row[reg_bist_idx];
  assign bist_entry[UOD_BIST_F_BANK+:UOD_BANK_W] = list_bank[reg_bist_idx];
  assign bist_entry[UOD_BIST_F_STATE+:STATE_W] = list_state[reg_bist_idx];
  assign bist_entry[UOD_BIST_F_ENTRY+:UOD_HARD_W] = list_hard[reg_bist_idx];
  assign bist_entry[ENTRY_W-1:UOD_BIST_F_ENTRY+UOD_HARD_W] = {(ENTRY_W - UOD_BIST_F_ENTRY - UOD_HARD_W) {1'b0}};

  // ==========================================================================
  // Repair queue
  // ==========================================================================

  // Entries are repaired from the first one in list order. A repair runs
  // until the row unit reports it, and an abort only stops the next one.
  wire list_rpr_more;

  assign list_rpr_more = (list_rd_next != list_count) & ~list_rpr_stop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_rpr_busy <= 1'b0;
      list_rpr_wait <= 1'b0;
      list_rd_ptr   <= {PTR_W{1'b0}};
      bist_rpr_req  <= 1'b0;
      bist_rpr_bank <= {UOD_BANK_W{1'b0}};
      bist_rpr_row  <= {UOD_ROW_W{1'b0}};
      bist_rpr_good <= {UOD_NUM_HARD{1'b0}};
    end else begin
      bist_rpr_req <= 1'b0;
      if (list_go) begin
        list_rpr_busy <= 1'b0;
        list_rpr_wait <= 1'b0;
        list_rd_ptr   <= {PTR_W{1'b0}};
      end else if (list_rpr_start) begin
        list_rpr_busy <= 1'b1;
        list_rpr_wait <= 1'b1;
        list_rd_ptr   <= {PTR_W{1'b0}};
        bist_rpr_req  <= 1'b1;
        bist_rpr_bank <= list_bank[0];
        bist_rpr_row  <= list_row[0];
        bist_rpr_good <= list_good[list_bank[0]];
      end else if (list_rpr_wait & row_bist_rpr_done) begin
        list_rd_ptr   <= list_rd_next;
        list_rpr_wait <= list_rpr_more;
        list_rpr_busy <= list_rpr_more;
        bist_rpr_req  <= list_rpr_more;
        bist_rpr_bank <= list_bank[list_rd_next[IDX_W-1:0]];
        bist_rpr_row  <= list_row[list_rd_next[IDX_W-1:0]];
        bist_rpr_good <= list_good[list_bank[list_rd_next[IDX_W-1:0]]];
      end
    end
  end

  // ==========================================================================
  // Counts
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bist_fail_cnt   <= {FAIL_W{1'b0}};
      bist_spfail_cnt <= {SPFAIL_W{1'b0}};
      bist_rpr_cnt    <= {RPR_W{1'b0}};
      bist_unrpr_cnt  <= {RPR_W{1'b0}};
    end else if (list_reset) begin
      bist_fail_cnt   <= {FAIL_W{1'b0}};
      bist_spfail_cnt <= {SPFAIL_W{1'b0}};
      bist_rpr_cnt    <= {RPR_W{1'b0}};
      bist_unrpr_cnt  <= {RPR_W{1'b0}};
    end else begin
      if (list_logical_fail & (bist_fail_cnt != FAIL_MAX)) begin
        bist_fail_cnt <= bist_fail_cnt + 1'b1;
      end
      if (list_spare_fail & (bist_spfail_cnt != SPFAIL_MAX)) begin
        bist_spfail_cnt <= bist_spfail_cnt + 1'b1;
      end
      if (list_rpr_wait & row_bist_rpr_done) begin
        if (row_bist_rpr_result == UOD_BRPR_DONE) begin
          bist_rpr_cnt <= bist_rpr_cnt + 1'b1;
        end else begin
          bist_unrpr_cnt <= bist_unrpr_cnt + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Status
  // ==========================================================================

  // A go clears bits 1 to 6 and a clear bits 2 to 6. A refusal in the cycle
  // of a clear still sets its bit, because the refusal is the later event.
  reg list_running;
  reg list_repairing;
  reg list_done;
  reg list_failed;
  reg list_aborted;
  reg list_refusal;
  reg list_overflow;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_running   <= 1'b0;
      list_repairing <= 1'b0;
      list_done      <= 1'b0;
      list_failed    <= 1'b0;
      list_aborted   <= 1'b0;
      list_refusal   <= 1'b0;
      list_overflow  <= 1'b0;
    end else if (list_go) begin
      list_running   <= 1'b1;
      list_repairing <= 1'b0;
      list_done      <= 1'b0;
      list_failed    <= 1'b0;
      list_aborted   <= list_abort;
      list_refusal   <= 1'b0;
      list_overflow  <= 1'b0;
    end else begin
      if (list_end) begin
        list_running   <= 1'b0;
        list_repairing <= 1'b0;
        list_done      <= 1'b1;
      end else if (list_rpr_start) begin
        list_repairing <= 1'b1;
      end
      if (list_clear) begin
        list_done     <= 1'b0;
        list_failed   <= 1'b0;
        list_aborted  <= 1'b0;
        list_refusal  <= list_refused;
        list_overflow <= 1'b0;
      end else begin
        list_failed   <= list_failed | (list_row_valid & list_row_fail);
        list_aborted  <= list_aborted | list_abort;
        list_refusal  <= list_refusal | list_refused;
        list_overflow <= list_overflow | (list_logical_fail & ~list_room);
      end
    end
  end

  assign bist_stat[UOD_BIST_STAT_RUN] = list_running;
  assign bist_stat[UOD_BIST_STAT_RPR] = list_repairing;
  assign bist_stat[UOD_BIST_STAT_DONE] = list_done;
  assign bist_stat[UOD_BIST_STAT_FAIL] = list_failed;
  assign bist_stat[UOD_BIST_STAT_ABORT] = list_aborted;
  assign bist_stat[UOD_BIST_STAT_REFUSE] = list_refusal;
  assign bist_stat[UOD_BIST_STAT_OVF] = list_overflow;
  assign bist_stat[STAT_W-1] = 1'b0;

endmodule
