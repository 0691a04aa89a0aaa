// ============================================================================
// uod_row_rpr.v : fuse load, repair tables and repair sequencer
// ============================================================================

module uod_row_rpr (
    input wire clk,
    input wire rst_n,

    // Fuse load
    output wire         fuse_load_req,
    input  wire         fuse_load_valid,
    input  wire         fuse_load_bit,
    output wire         row_init_done,
    output wire         rpr_load_run,
    output wire         rpr_load_end,
    output reg          rpr_load_wr,
    output reg  [  4:0] rpr_load_bank,
    output reg  [143:0] rpr_load_word,

    // Fuse program
    output reg         fuse_prog_req,
    output wire [ 4:0] fuse_prog_bank,
    output wire [ 2:0] fuse_prog_entry,
    output wire [16:0] fuse_prog_row,
    input  wire        fuse_prog_ack,

    // Register requests
    input  wire [ 4:0] reg_rpr_bank,
    input  wire        reg_sppr_req,
    input  wire [16:0] reg_sppr_row,
    input  wire        reg_hppr_req,
    input  wire [16:0] reg_hppr_row,
    input  wire        reg_sppr_clr,
    input  wire        reg_rpr_err_clr,
    output wire        row_rpr_busy,
    output reg         row_rpr_err,
    output wire [ 3:0] row_soft_used,
    output wire [ 7:0] row_hard_used,
    output wire        row_rpr_take,
    output wire        rpr_hard_take,

    // Self-test
    input  wire        cmd_bist_go,
    input  wire        bist_active,
    input  wire [ 4:0] bist_free_bank,
    output wire [ 7:0] row_bist_free,
    input  wire        bist_rpr_req,
    input  wire [ 4:0] bist_rpr_bank,
    input  wire [16:0] bist_rpr_row,
    input  wire [ 7:0] bist_rpr_good,
    output reg         row_bist_rpr_done,
    output reg  [ 1:0] row_bist_rpr_result,
    output reg  [ 2:0] row_bist_rpr_entry,

    // Table state
    input wire [31:0] row_rtab_lost,
    input wire [31:0] row_rtab_refuse,
    input wire        row_rtab_reloading,
    input wire        tab_reload_go,
    input wire        tab_reload_refused,

    // Word read and commit
    output wire         rpr_rd_req,
    output wire [  4:0] rpr_rd_bank,
    input  wire         rpr_rd_gnt_p2,
    input  wire [143:0] tab_rd_word,
    input  wire         tab_rd_ue,
    output wire         rpr_commit_wr,
    output wire [  4:0] rpr_commit_bank,
    output wire [143:0] rpr_commit_word,

    // Soft lookup
    input  wire [ 4:0] rpr_look_bank,
    input  wire [16:0] rpr_look_row,
    output wire [ 3:0] rpr_look_soft_hit,

    // Repair retire to the errant-address log
    output reg        row_log_ret_valid,
    output reg [ 4:0] row_log_ret_bank,
    output reg [16:0] row_log_ret_row,
    output reg [ 4:0] row_log_ret_tag,
    output reg        row_log_rel_valid,
    output reg [ 4:0] row_log_rel_bank,
    output reg [ 3:0] row_log_rel_mask,
    output reg [67:0] row_log_rel_rows
);

  // The include files hold more constants than this unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "uod_geom.vh"
  `include "uod_ops.vh"
  /* verilator lint_on UNUSEDPARAM */

  `include "uod_row_spare.vh"

  localparam integer ENT_W = UOD_FUSE_ENT_W;
  localparam integer WORD_W = UOD_FUSE_BANK_W;
  localparam integer SOFT_BASE = UOD_NUM_HARD;
  localparam integer LOAD_BIT_W = 5;
  localparam integer LOAD_LAST_BIT = ENT_W - 1;
  localparam integer LOAD_LAST_ENTRY = UOD_NUM_HARD - 1;
  localparam integer LOAD_LAST_BANK = UOD_NUM_BANKS - 1;
  localparam integer RESULT_W = 2;

  // Fuse load states
  localparam integer LOAD_STATE_W = 2;
  localparam [LOAD_STATE_W-1:0] LOAD_START = 2'd0;
  localparam [LOAD_STATE_W-1:0] LOAD_SHIFT = 2'd1;
  localparam [LOAD_STATE_W-1:0] LOAD_FLUSH = 2'd2;
  localparam [LOAD_STATE_W-1:0] LOAD_DONE = 2'd3;

  // Repair states
  localparam integer RPR_STATE_W = 3;
  localparam [RPR_STATE_W-1:0] RPR_IDLE = 3'd0;
  localparam [RPR_STATE_W-1:0] RPR_READ = 3'd1;
  localparam [RPR_STATE_W-1:0] RPR_WAIT = 3'd2;
  localparam [RPR_STATE_W-1:0] RPR_PROG = 3'd3;
  localparam [RPR_STATE_W-1:0] RPR_COMMIT = 3'd4;
  localparam [RPR_STATE_W-1:0] RPR_CHECK = 3'd5;

  function automatic [UOD_HARD_W-1:0] next_hard;
    input [UOD_NUM_HARD-1:0] used;
    integer i;
    begin
      next_hard = {UOD_HARD_W{1'b0}};
      for (i = 0; i < UOD_NUM_HARD - 1; i = i + 1) begin
        if (used[i]) next_hard = i[UOD_HARD_W-1:0] + 1'b1;
      end
    end
  endfunction

  function automatic [UOD_SOFT_W-1:0] next_soft;
    input [UOD_NUM_SOFT-1:0] used;
    integer i;
    begin
      next_soft = {UOD_SOFT_W{1'b0}};
      for (i = 0; i < UOD_NUM_SOFT - 1; i = i + 1) begin
        if (used[i]) next_soft = i[UOD_SOFT_W-1:0] + 1'b1;
      end
    end
  endfunction

  function automatic [UOD_HARD_W-1:0] hard_index;
    input [UOD_NUM_HARD-1:0] one_hot;
    integer i;
    begin
      hard_index = {UOD_HARD_W{1'b0}};
      for (i = 0; i < UOD_NUM_HARD; i = i + 1) begin
        if (one_hot[i]) hard_index = hard_index | i[UOD_HARD_W-1:0];
      end
    end
  endfunction

  reg  [UOD_NUM_SOFT-1:0] row_soft_valid_q   [             0:UOD_NUM_BANKS-1];
  reg  [   UOD_ROW_W-1:0] row_soft_row_q     [0:UOD_NUM_BANKS*UOD_NUM_SOFT-1];
  reg  [UOD_NUM_HARD-1:0] row_hard_valid_q   [             0:UOD_NUM_BANKS-1];

  // ==========================================================================
  // Fuse load
  // ==========================================================================

  reg  [LOAD_STATE_W-1:0] row_load_state_q;
  reg  [  LOAD_BIT_W-1:0] row_load_bit_q;
  reg  [  UOD_HARD_W-1:0] row_load_entry_q;
  reg  [  UOD_BANK_W-1:0] row_load_bank_q;
  reg  [       ENT_W-2:0] row_load_shift_q;
  reg                     row_init_q;

  wire                    row_load_take;
  wire [       ENT_W-1:0] row_load_entry_val;
  wire                    row_load_entry_end;
  wire                    row_load_bank_end;
  wire                    row_load_last;

  // The load after reset sets init done, which a reload leaves set.
  assign fuse_load_req = (row_load_state_q == LOAD_SHIFT);
  assign row_init_done = row_init_q;
  assign rpr_load_run = (row_load_state_q != LOAD_DONE);
  assign rpr_load_end = (row_load_state_q == LOAD_FLUSH);

  assign row_load_take = fuse_load_req & fuse_load_valid;
  assign row_load_entry_val = {row_load_shift_q[ENT_W-2:0], fuse_load_bit};
  assign row_load_entry_end = row_load_take & (row_load_bit_q == LOAD_LAST_BIT[LOAD_BIT_W-1:0]);
  assign row_load_bank_end  = row_load_entry_end & (row_load_entry_q == LOAD_LAST_ENTRY[UOD_HARD_W-1:0]);
  assign row_load_last = row_load_bank_end & (row_load_bank_q == LOAD_LAST_BANK[UOD_BANK_W-1:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_load_state_q <= LOAD_START;
      row_load_bit_q   <= {LOAD_BIT_W{1'b0}};
      row_load_entry_q <= {UOD_HARD_W{1'b0}};
      row_load_bank_q  <= {UOD_BANK_W{1'b0}};
      rpr_load_wr      <= 1'b0;
      rpr_load_bank    <= {UOD_BANK_W{1'b0}};
      row_init_q       <= 1'b0;
    end else begin
      case (row_load_state_q)
        LOAD_START: row_load_state_q <= LOAD_SHIFT;
        LOAD_SHIFT: if (row_load_last) row_load_state_q <= LOAD_FLUSH;
        LOAD_FLUSH: row_load_state_q <= LOAD_DONE;
        default:    if (tab_reload_go) row_load_state_q <= LOAD_START;
      endcase

      if (rpr_load_end) begin
        row_init_q <= 1'b1;
      end

      // A complete load leaves the bit, entry and bank counts at zero, where
      // a reload starts.
      if (row_load_take) begin
        row_load_bit_q <= row_load_entry_end ? {LOAD_BIT_W{1'b0}} : row_load_bit_q + 1'b1;
      end
      if (row_load_entry_end) begin
        row_load_entry_q <= row_load_entry_q + 1'b1;
      end
      if (row_load_bank_end) begin
        row_load_bank_q <= row_load_bank_q + 1'b1;
      end

      rpr_load_wr <= row_load_bank_end;
      if (row_load_bank_end) begin
        rpr_load_bank <= row_load_bank_q;
      end
    end
  end

  // Entry assembly, written to the RAM in the cycle after a bank completes
  always @(posedge clk) begin
    if (row_load_take) begin
      row_load_shift_q <= row_load_entry_val[ENT_W-2:0];
    end
    if (row_load_entry_end) begin
      rpr_load_word[row_load_entry_q*ENT_W+:ENT_W] <= row_load_entry_val;
    end
  end

  // ==========================================================================
  // Register requests
  // ==========================================================================

  // Every request is registered once and acted on in the following cycle. The
  // soft table therefore changes two cycles after the pulse, which places the
  // mapping boundary exactly at the port cycle of the register write. The
  // self-test hold is sampled with the pulse, so a write in the last cycle of
  // the test period is still refused.
  reg                     rpr_soft_req_r1;
  reg                     rpr_hard_req_r1;
  reg                     rpr_clr_r1;
  reg                     rpr_err_clr_r1;
  reg                     rpr_bist_r1;
  reg  [  UOD_BANK_W-1:0] rpr_bank_r1;
  reg  [   UOD_ROW_W-1:0] rpr_soft_row_r1;
  reg  [   UOD_ROW_W-1:0] rpr_hard_row_r1;

  reg  [ RPR_STATE_W-1:0] rpr_state_q;
  reg                     rpr_bist_q;
  reg  [  UOD_BANK_W-1:0] rpr_bank_q;
  reg  [  UOD_HARD_W-1:0] rpr_entry_q;
  reg  [   UOD_ROW_W-1:0] rpr_row_q;
  reg  [UOD_NUM_HARD-1:0] rpr_good_q;
  reg  [      WORD_W-1:0] rpr_word_q;

  wire [UOD_NUM_SOFT-1:0] rpr_soft_cur;
  wire [UOD_NUM_HARD-1:0] rpr_hard_cur;
  wire [  UOD_SOFT_W-1:0] rpr_soft_next;
  wire [  UOD_HARD_W-1:0] rpr_hard_next;
  wire                    rpr_blocked;
  wire                    rpr_soft_err;
  wire                    rpr_hard_err;
  wire                    rpr_clr_err;
  wire                    rpr_soft_take;
  wire                    rpr_clr_take;
  wire                    rpr_abandon;
  wire                    rpr_lost;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rpr_soft_req_r1 <= 1'b0;
      rpr_hard_req_r1 <= 1'b0;
      rpr_clr_r1      <= 1'b0;
      rpr_err_clr_r1  <= 1'b0;
      rpr_bist_r1     <= 1'b0;
      rpr_bank_r1     <= {UOD_BANK_W{1'b0}};
      rpr_soft_row_r1 <= {UOD_ROW_W{1'b0}};
      rpr_hard_row_r1 <= {UOD_ROW_W{1'b0}};
    end else begin
      rpr_soft_req_r1 <= reg_sppr_req;
      rpr_hard_req_r1 <= reg_hppr_req;
      rpr_clr_r1      <= reg_sppr_clr;
      rpr_err_clr_r1  <= reg_rpr_err_clr;
      rpr_bist_r1     <= cmd_bist_go | bist_active;
      rpr_bank_r1     <= reg_rpr_bank;
      rpr_soft_row_r1 <= reg_sppr_row;
      rpr_hard_row_r1 <= reg_hppr_row;
    end
  end

  // A clear in the same cycle as a soft request is applied first, so the
  // request takes soft entry 0.
  assign rpr_clr_take  = rpr_clr_r1 & ~rpr_bist_r1;
  assign rpr_soft_cur  = rpr_clr_take ? {UOD_NUM_SOFT{1'b0}} : row_soft_valid_q[rpr_bank_r1];
  assign rpr_hard_cur  = row_hard_valid_q[rpr_bank_r1];

  // Next entry is one above the highest used one, so a later repair of the
  // same row always has the higher index and wins.
  assign rpr_soft_next = next_soft(rpr_soft_cur);
  assign rpr_hard_next = next_hard(rpr_hard_cur);

  assign rpr_lost      = row_rtab_lost[rpr_bank_r1];
  assign rpr_blocked   = ~row_init_done | row_rpr_busy | row_rtab_reloading | rpr_bist_r1;
  assign rpr_soft_err  = rpr_soft_req_r1 & (rpr_blocked | rpr_soft_cur[UOD_NUM_SOFT-1]);
  assign rpr_hard_err  = rpr_hard_req_r1 & (rpr_blocked | rpr_hard_cur[UOD_NUM_HARD-1] | rpr_lost);
  assign rpr_clr_err   = rpr_clr_r1 & rpr_bist_r1;
  assign rpr_soft_take = rpr_soft_req_r1 & ~rpr_soft_err;
  assign rpr_hard_take = rpr_hard_req_r1 & ~rpr_hard_err;
  assign row_rpr_take  = rpr_soft_take | rpr_hard_take | rpr_clr_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_rpr_err <= 1'b0;
    end else begin
      row_rpr_err <= rpr_soft_err | rpr_hard_err | rpr_clr_err | tab_reload_refused | rpr_abandon |
                     (row_rpr_err & ~rpr_err_clr_r1);
    end
  end

  // ==========================================================================
  // Soft and hard valid bits
  // ==========================================================================

  wire    ret_hard_take;
  integer bank;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (bank = 0; bank < UOD_NUM_BANKS; bank = bank + 1) begin
        row_soft_valid_q[bank] <= {UOD_NUM_SOFT{1'b0}};
        row_hard_valid_q[bank] <= {UOD_NUM_HARD{1'b0}};
      end
    end else begin
      if (rpr_clr_take | rpr_soft_take) begin
        row_soft_valid_q[rpr_bank_r1] <= rpr_soft_cur | ({UOD_NUM_SOFT{rpr_soft_take}} &
                                                         ({{(UOD_NUM_SOFT - 1) {1'b0}}, 1'b1} << rpr_soft_next));
      end
      if (row_load_entry_end) begin
        row_hard_valid_q[row_load_bank_q][row_load_entry_q] <= row_load_entry_val[ENT_W-1];
      end
      if (ret_hard_take) begin
        row_hard_valid_q[rpr_bank_q][rpr_entry_q] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rpr_soft_take) begin
      row_soft_row_q[{rpr_bank_r1, rpr_soft_next}] <= rpr_soft_row_r1;
    end
  end

  // Entry valid bits of the selected bank, read straight from the flops so a
  // read of RPR_SOFT or RPR_HARD sees an RPR_BANK written one cycle earlier
  assign row_soft_used = row_soft_valid_q[reg_rpr_bank];
  assign row_hard_used = row_hard_valid_q[reg_rpr_bank];
  assign row_bist_free = ~row_hard_valid_q[bist_free_bank];

  // Soft match of a lookup
  genvar slot;
  generate
    for (slot = 0; slot < UOD_NUM_SOFT; slot = slot + 1) begin : g_look
      assign rpr_look_soft_hit[slot] = row_soft_valid_q[rpr_look_bank][slot] &
          (row_soft_row_q[{rpr_look_bank, slot[UOD_SOFT_W-1:0]}] == rpr_look_row);
    end
  endgenerate

  // ==========================================================================
  // Hard repair sequencer
  // ==========================================================================

  // Soft entries of the sequencer's row. A release of the bank applied in
  // this same cycle has already removed them.
  wire [UOD_NUM_SOFT-1:0] ret_hard_soft_valid;
  wire [UOD_NUM_SOFT-1:0] ret_hard_soft_hit;

  assign ret_hard_soft_valid = (rpr_clr_take & (rpr_bank_r1 == rpr_bank_q)) ? {UOD_NUM_SOFT{1'b0}}
                             : row_soft_valid_q[rpr_bank_q];

  generate
    for (slot = 0; slot < UOD_NUM_SOFT; slot = slot + 1) begin : g_ret_hard
      assign ret_hard_soft_hit[slot] = ret_hard_soft_valid[slot] &
          (row_soft_row_q[{rpr_bank_q, slot[UOD_SOFT_W-1:0]}] == rpr_row_q);
    end
  endgenerate

  // Self-test choice on the decoded word: above the highest entry that maps
  // the row, the lowest entry that is free and whose spare passed
  wire [UOD_NUM_HARD-1:0] bist_word_valid;
  wire [UOD_NUM_HARD-1:0] bist_word_hit;
  wire [UOD_NUM_HARD-1:0] bist_above;
  wire [UOD_NUM_HARD-1:0] bist_cand;
  wire [UOD_NUM_HARD-1:0] bist_pick;
  wire                    bist_found;
  wire                    bist_early;
  wire                    bist_early_lost;
  wire                    bist_late_lost;
  wire [UOD_NUM_HARD-1:0] rpr_entry_hot;

  genvar entry;
  generate
    for (entry = 0; entry < UOD_NUM_HARD; entry = entry + 1) begin : g_pick
      assign bist_word_valid[entry] = tab_rd_word[entry*ENT_W+ENT_W-1];
      assign bist_word_hit[entry] = bist_word_valid[entry] &
          (tab_rd_word[entry*ENT_W+:UOD_ROW_W] == rpr_row_q);
      assign bist_above[entry] = ~(|bist_word_hit[UOD_NUM_HARD-1:entry]);
    end
  endgenerate

  assign bist_cand = ~bist_word_valid & rpr_good_q & bist_above;
  assign bist_pick = bist_cand & (~bist_cand + 1'b1);
  assign bist_found = |bist_cand;

  // A lost bank, then a soft entry of the row, end the request before the
  // word read.
  assign bist_early_lost = row_rtab_refuse[rpr_bank_q];
  assign bist_early = (rpr_state_q == RPR_CHECK) & (bist_early_lost | (|ret_hard_soft_hit));
  assign bist_late_lost = tab_rd_ue | row_rtab_refuse[rpr_bank_q];

  assign rpr_entry_hot = rpr_bist_q ? bist_pick : ({{(UOD_NUM_HARD - 1) {1'b0}}, 1'b1} << rpr_entry_q);

  assign row_rpr_busy = (rpr_state_q != RPR_IDLE);
  assign rpr_rd_req = (rpr_state_q == RPR_READ);
  assign rpr_rd_bank = rpr_bank_q;
  assign fuse_prog_bank = rpr_bank_q;
  assign fuse_prog_entry = rpr_entry_q;
  assign fuse_prog_row = rpr_row_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rpr_state_q   <= RPR_IDLE;
      rpr_bist_q    <= 1'b0;
      rpr_bank_q    <= {UOD_BANK_W{1'b0}};
      rpr_entry_q   <= {UOD_HARD_W{1'b0}};
      rpr_row_q     <= {UOD_ROW_W{1'b0}};
      rpr_good_q    <= {UOD_NUM_HARD{1'b0}};
      fuse_prog_req <= 1'b0;
    end else begin
      case (rpr_state_q)
        RPR_IDLE: begin
          if (rpr_hard_take) begin
            rpr_state_q <= RPR_READ;
            rpr_bist_q  <= 1'b0;
            rpr_bank_q  <= rpr_bank_r1;
            rpr_entry_q <= rpr_hard_next;
            rpr_row_q   <= rpr_hard_row_r1;
          end else if (bist_rpr_req) begin
            rpr_state_q <= RPR_CHECK;
            rpr_bist_q  <= 1'b1;
            rpr_bank_q  <= bist_rpr_bank;
            rpr_entry_q <= {UOD_HARD_W{1'b0}};
            rpr_row_q   <= bist_rpr_row;
            rpr_good_q  <= bist_rpr_good;
          end
        end
        RPR_CHECK: begin
          rpr_state_q <= bist_early ? RPR_IDLE : RPR_READ;
        end
        RPR_READ: begin
          if (rpr_rd_gnt_p2) rpr_state_q <= RPR_WAIT;
        end
        RPR_WAIT: begin
          if (rpr_bist_q & (bist_late_lost | ~bist_found)) begin
            rpr_state_q <= RPR_IDLE;
          end else if (rpr_abandon) begin
            rpr_state_q <= RPR_IDLE;
          end else begin
            rpr_state_q   <= RPR_PROG;
            fuse_prog_req <= 1'b1;
            if (rpr_bist_q) rpr_entry_q <= hard_index(bist_pick);
          end
        end
        RPR_PROG: begin
          if (fuse_prog_ack) begin
            rpr_state_q   <= RPR_COMMIT;
            fuse_prog_req <= 1'b0;
          end
        end
        default: rpr_state_q <= RPR_IDLE;
      endcase
    end
  end

  // A word read with an uncorrectable entry would write a wrong entry back,
  // so the repair ends before the fuse is programmed.
  assign rpr_abandon = (rpr_state_q == RPR_WAIT) & ~rpr_bist_q & tab_rd_ue;

  // Read-modify-write of the bank word, since the RAM has no write mask
  wire [WORD_W-1:0] rpr_word_ins;

  generate
    for (entry = 0; entry < UOD_NUM_HARD; entry = entry + 1) begin : g_ins
      assign rpr_word_ins[entry*ENT_W+:ENT_W] = rpr_entry_hot[entry] ? {1'b1, rpr_row_q}
                                                : tab_rd_word[entry*ENT_W+:ENT_W];
    end
  endgenerate

  always @(posedge clk) begin
    if (rpr_state_q == RPR_WAIT) begin
      rpr_word_q <= rpr_word_ins;
    end
  end

  assign ret_hard_take   = (rpr_state_q == RPR_COMMIT);
  assign rpr_commit_wr   = ret_hard_take;
  assign rpr_commit_bank = rpr_bank_q;
  assign rpr_commit_word = rpr_word_q;

  // ==========================================================================
  // Self-test repair result
  // ==========================================================================

  wire                bist_end_check;
  wire                bist_end_wait;
  wire                bist_end_commit;
  reg  [RESULT_W-1:0] bist_result;

  assign bist_end_check  = rpr_bist_q & bist_early;
  assign bist_end_wait   = rpr_bist_q & (rpr_state_q == RPR_WAIT) & (bist_late_lost | ~bist_found);
  assign bist_end_commit = rpr_bist_q & ret_hard_take;

  always @(*) begin
    if (bist_end_commit) begin
      bist_result = UOD_BRPR_DONE;
    end else if (bist_end_check & ~bist_early_lost) begin
      bist_result = UOD_BRPR_SOFT;
    end else if (bist_end_wait & ~bist_late_lost) begin
      bist_result = UOD_BRPR_NONE;
    end else begin
      bist_result = UOD_BRPR_LOST;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_bist_rpr_done   <= 1'b0;
      row_bist_rpr_result <= UOD_BRPR_DONE;
      row_bist_rpr_entry  <= {UOD_HARD_W{1'b0}};
    end else begin
      row_bist_rpr_done   <= bist_end_check | bist_end_wait | bist_end_commit;
      row_bist_rpr_result <= bist_result;
      row_bist_rpr_entry  <= bist_end_commit ? rpr_entry_q : {UOD_HARD_W{1'b0}};
    end
  end

  // ==========================================================================
  // Repair retire
  // ==========================================================================

  localparam integer TAG_W = UOD_LOG_TAG_W;
  localparam integer RET_ROWS_W = UOD_NUM_SOFT * UOD_ROW_W;
  localparam [UOD_SPARE_W-1:0] SOFT_FIRST = SOFT_BASE[UOD_SPARE_W-1:0];

  // Soft repair, in force from the cycle after rpr_soft_take
  wire [TAG_W-1:0] ret_soft_tag;

  assign ret_soft_tag = {1'b1, SOFT_FIRST + {{(UOD_SPARE_W - UOD_SOFT_W) {1'b0}}, rpr_soft_next}};

  // Hard repair at its commit, where a soft entry of the row wins
  wire [UOD_SPARE_W-1:0] ret_hard_soft_top;
  wire [      TAG_W-1:0] ret_hard_tag;

  assign ret_hard_soft_top = top_soft(ret_hard_soft_hit);
  assign ret_hard_tag = (|ret_hard_soft_hit) ? {1'b1, ret_hard_soft_top} : {1'b1, 1'b0, rpr_entry_q};

  // Release. The rows of the released entries go out in the cycle after the
  // clear on a record of their own, and the log marks their entries on any
  // physical row outside the soft spares, so no hard-table read is needed. A
  // soft repair taken with the clear reuses soft entry 0, so the rows are
  // copied out here before it is overwritten.
  wire ret_rel_new;

  assign ret_rel_new = rpr_clr_take & (|row_soft_valid_q[rpr_bank_r1]);

  wire [RET_ROWS_W-1:0] ret_rel_rows;

  generate
    for (slot = 0; slot < UOD_NUM_SOFT; slot = slot + 1) begin : g_rel_rows
      assign ret_rel_rows[slot*UOD_ROW_W+:UOD_ROW_W] = row_soft_valid_q[rpr_bank_r1][slot] ?
          row_soft_row_q[{rpr_bank_r1, slot[UOD_SOFT_W-1:0]}] : {UOD_ROW_W{1'b0}};
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_log_rel_valid <= 1'b0;
      row_log_rel_bank  <= {UOD_BANK_W{1'b0}};
      row_log_rel_mask  <= {UOD_NUM_SOFT{1'b0}};
      row_log_rel_rows  <= {RET_ROWS_W{1'b0}};
    end else if (ret_rel_new) begin
      row_log_rel_valid <= 1'b1;
      row_log_rel_bank  <= rpr_bank_r1;
      row_log_rel_mask  <= row_soft_valid_q[rpr_bank_r1];
      row_log_rel_rows  <= ret_rel_rows;
    end else begin
      row_log_rel_valid <= 1'b0;
      row_log_rel_bank  <= {UOD_BANK_W{1'b0}};
      row_log_rel_mask  <= {UOD_NUM_SOFT{1'b0}};
      row_log_rel_rows  <= {RET_ROWS_W{1'b0}};
    end
  end

  // Soft and hard retires go out in the cycle after their change and never
  // meet, because soft repairs are refused while a hard repair is busy.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_log_ret_valid <= 1'b0;
      row_log_ret_bank  <= {UOD_BANK_W{1'b0}};
      row_log_ret_row   <= {UOD_ROW_W{1'b0}};
      row_log_ret_tag   <= {TAG_W{1'b0}};
    end else if (rpr_soft_take) begin
      row_log_ret_valid <= 1'b1;
      row_log_ret_bank  <= rpr_bank_r1;
      row_log_ret_row   <= rpr_soft_row_r1;
      row_log_ret_tag   <= ret_soft_tag;
    end else if (ret_hard_take) begin
      row_log_ret_valid <= 1'b1;
      row_log_ret_bank  <= rpr_bank_q;
      row_log_ret_row   <= rpr_row_q;
      row_log_ret_tag   <= ret_hard_tag;
    end else begin
      row_log_ret_valid <= 1'b0;
      row_log_ret_bank  <= {UOD_BANK_W{1'b0}};
      row_log_ret_row   <= {UOD_ROW_W{1'b0}};
      row_log_ret_tag   <= {TAG_W{1'b0}};
    end
  end

endmodule
