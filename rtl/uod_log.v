// ============================================================================
// uod_log.v : errant-address log of the last 16 codewords
// ============================================================================

module uod_log (
    input wire clk,
    input wire rst_n,

    // Decoded results (cycle 5)
    input wire       dec_res_valid,
    input wire [1:0] dec_res_src,
    input wire       dec_res_corr,
    input wire       dec_res_ue,
    input wire       dec_res_qmark,
    input wire [7:0] dec_res_syn,

    // Address of the result and the array write of the next cycle (cycle 5)
    input wire [ 4:0] rmw_log_bank,
    input wire [16:0] rmw_log_row,
    input wire [ 5:0] rmw_log_col,
    input wire        rmw_log_fwd,
    input wire        rmw_wr_valid,
    input wire [ 4:0] rmw_wr_bank,
    input wire [16:0] rmw_wr_row,
    input wire [ 5:0] rmw_wr_col,

    // Array row lanes
    input wire        arr_a_valid,
    input wire [ 2:0] arr_a_op,
    input wire [ 4:0] arr_a_bank,
    input wire [17:0] arr_a_prow,
    input wire        arr_b_valid,
    input wire [ 2:0] arr_b_op,
    input wire [ 4:0] arr_b_bank,
    input wire [17:0] arr_b_prow,

    // Rows whose mapping changed
    input wire        row_log_ret_valid,
    input wire [ 4:0] row_log_ret_bank,
    input wire [16:0] row_log_ret_row,
    input wire [ 4:0] row_log_ret_tag,
    input wire        row_log_rel_valid,
    input wire [ 4:0] row_log_rel_bank,
    input wire [ 3:0] row_log_rel_mask,
    input wire [67:0] row_log_rel_rows,

    // Registers
    input  wire        reg_log_en,
    input  wire        reg_log_clr,
    input  wire [ 3:0] reg_log_idx,
    output reg  [63:0] log_entry,
    output reg  [15:0] log_events,
    output reg  [15:0] log_lost,
    output reg  [15:0] log_missed
);

  // The include files hold more constants than this unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "uod_geom.vh"
  `include "uod_ops.vh"
  `include "uod_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ENTRIES = UOD_LOG_ENTRIES;
  localparam integer RANK_W = UOD_LOG_IDX_W;
  localparam integer CNT_W = UOD_LOG_CNT_W;
  localparam integer CTR_W = UOD_LOG_CTR_W;
  localparam integer TAG_W = UOD_LOG_TAG_W;
  localparam integer SYN_W = UOD_CHK_W;
  localparam integer SRC_W = 2;
  localparam integer BANK_W = UOD_BANK_W;
  localparam integer ROW_W = UOD_ROW_W;
  localparam integer COL_W = UOD_COL_W;

  // A release changes the mapping of up to one row per soft entry
  localparam integer RETIRE_ROWS = UOD_NUM_SOFT;

  // Address key, tag in the low bits
  localparam integer KEY_W = BANK_W + ROW_W + COL_W + TAG_W;
  localparam integer KEY_TAG = 0;
  localparam integer KEY_COL = KEY_TAG + TAG_W;
  localparam integer KEY_ROW = KEY_COL + COL_W;
  localparam integer KEY_BANK = KEY_ROW + ROW_W;

  localparam [RANK_W-1:0] RANK_OLDEST = {RANK_W{1'b1}};
  localparam [CNT_W-1:0] COUNT_MAX = {CNT_W{1'b1}};
  localparam [CNT_W-1:0] COUNT_FIRST = {{(CNT_W - 1) {1'b0}}, 1'b1};
  localparam [CTR_W-1:0] CTR_MAX = {CTR_W{1'b1}};

  // ==========================================================================
  // Physical row tag of each bank's last ACT
  // ==========================================================================

  wire                           log_act_a = arr_a_valid & (arr_a_op == UOD_AOP_ACT);
  wire                           log_act_b = arr_b_valid & (arr_b_op == UOD_AOP_ACT);
  wire [              TAG_W-1:0] log_act_a_tag;
  wire [              TAG_W-1:0] log_act_b_tag;

  reg  [UOD_NUM_BANKS*TAG_W-1:0] log_bank_tag;
  wire [UOD_NUM_BANKS*TAG_W-1:0] log_bank_tag_next;

  assign log_act_a_tag = arr_a_prow[UOD_PROW_SPARE] ?
      {1'b1, arr_a_prow[UOD_SPARE_W-1:0]} : {TAG_W{1'b0}};
  assign log_act_b_tag = arr_b_prow[UOD_PROW_SPARE] ?
      {1'b1, arr_b_prow[UOD_SPARE_W-1:0]} : {TAG_W{1'b0}};

  // Only the spare bit and the spare index form the tag.
  wire unused_prow = ^{
    arr_a_prow[UOD_PROW_SPARE-1:UOD_SPARE_W], arr_b_prow[UOD_PROW_SPARE-1:UOD_SPARE_W]
  };

  genvar b;
  generate
    for (b = 0; b < UOD_NUM_BANKS; b = b + 1) begin : g_bank
      assign log_bank_tag_next[b*TAG_W+:TAG_W] =
          (log_act_a && arr_a_bank == b) ? log_act_a_tag :
          (log_act_b && arr_b_bank == b) ? log_act_b_tag : log_bank_tag[b*TAG_W+:TAG_W];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_bank_tag <= {(UOD_NUM_BANKS * TAG_W) {1'b0}};
    end else begin
      log_bank_tag <= log_bank_tag_next;
    end
  end

  // ==========================================================================
  // Event and write (cycle 5)
  // ==========================================================================

  // An old-codeword read whose data came from the write history was replaced
  // by that write, so it is no event. Self-test reads compare raw patterns
  // that are not codewords and are never logged.
  wire log_ev_valid_p5 = dec_res_valid & (dec_res_corr | (dec_res_ue & ~dec_res_qmark)) &
      ~((dec_res_src == UOD_SRC_RMW) & rmw_log_fwd) & (dec_res_src != UOD_SRC_BIST);

  wire [KEY_W-1:0] log_ev_key_p5 = {
    rmw_log_bank, rmw_log_row, rmw_log_col, log_bank_tag[rmw_log_bank*TAG_W+:TAG_W]
  };
  wire [KEY_W-1:0] log_wr_key_p5 = {
    rmw_wr_bank, rmw_wr_row, rmw_wr_col, log_bank_tag[rmw_wr_bank*TAG_W+:TAG_W]
  };

  reg log_ev_valid_p6;
  reg [KEY_W-1:0] log_ev_key_p6;
  reg log_ev_ue_p6;
  reg [SYN_W-1:0] log_ev_syn_p6;
  reg [SRC_W-1:0] log_ev_src_p6;
  reg log_wr_valid_p6;
  reg [KEY_W-1:0] log_wr_key_p6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_ev_valid_p6 <= 1'b0;
      log_ev_key_p6   <= {KEY_W{1'b0}};
      log_ev_ue_p6    <= 1'b0;
      log_ev_syn_p6   <= {SYN_W{1'b0}};
      log_ev_src_p6   <= UOD_SRC_HOST;
      log_wr_valid_p6 <= 1'b0;
      log_wr_key_p6   <= {KEY_W{1'b0}};
    end else begin
      log_ev_valid_p6 <= log_ev_valid_p5;
      log_wr_valid_p6 <= rmw_wr_valid;
      if (log_ev_valid_p5) begin
        log_ev_key_p6 <= log_ev_key_p5;
        log_ev_ue_p6  <= dec_res_ue;
        log_ev_syn_p6 <= dec_res_syn;
        log_ev_src_p6 <= dec_res_src;
      end
      if (rmw_wr_valid) begin
        log_wr_key_p6 <= log_wr_key_p5;
      end
    end
  end

  // ==========================================================================
  // Entries
  // ==========================================================================

  reg  [       ENTRIES-1:0] log_valid;
  reg  [       ENTRIES-1:0] log_current;
  reg  [       ENTRIES-1:0] log_ue;
  reg  [       ENTRIES-1:0] log_written;
  reg  [ ENTRIES*KEY_W-1:0] log_key;
  reg  [ENTRIES*RANK_W-1:0] log_rank;
  reg  [ ENTRIES*CNT_W-1:0] log_count;
  reg  [ ENTRIES*SYN_W-1:0] log_syn;
  reg  [ ENTRIES*SRC_W-1:0] log_src;

  wire [       ENTRIES-1:0] log_valid_next;
  wire [       ENTRIES-1:0] log_current_next;
  wire [       ENTRIES-1:0] log_ue_next;
  wire [       ENTRIES-1:0] log_written_next;
  wire [ ENTRIES*KEY_W-1:0] log_key_next;
  wire [ENTRIES*RANK_W-1:0] log_rank_next;
  wire [ ENTRIES*CNT_W-1:0] log_count_next;
  wire [ ENTRIES*SYN_W-1:0] log_syn_next;
  wire [ ENTRIES*SRC_W-1:0] log_src_next;

  // ==========================================================================
  // Clear and retire (cycle 6)
  // ==========================================================================

  wire [       ENTRIES-1:0] log_live_p6 = log_valid & {ENTRIES{~reg_log_clr}};
  wire [       ENTRIES-1:0] log_retire_match;
  wire [       ENTRIES-1:0] log_current_p6 = log_current & ~log_retire_match;

  genvar e;
  genvar r;
  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_retire
      wire [     BANK_W-1:0] bank = log_key[e*KEY_W+KEY_BANK+:BANK_W];
      wire [      ROW_W-1:0] row = log_key[e*KEY_W+KEY_ROW+:ROW_W];
      wire [      TAG_W-1:0] tag = log_key[e*KEY_W+KEY_TAG+:TAG_W];
      wire [RETIRE_ROWS-1:0] rel_match;
      wire                   soft_tag = tag[TAG_W-1] & tag[TAG_W-2];

      for (r = 0; r < RETIRE_ROWS; r = r + 1) begin : g_row
        assign rel_match[r] = row_log_rel_mask[r] & (row == row_log_rel_rows[r*ROW_W+:ROW_W]);
      end

      assign log_retire_match[e] =
          (row_log_ret_valid & (bank == row_log_ret_bank) & (row == row_log_ret_row) &
           (tag == row_log_ret_tag)) |
          (row_log_rel_valid & (bank == row_log_rel_bank) & (|rel_match) & ~soft_tag);
    end
  endgenerate

  // ==========================================================================
  // Event lookup (cycle 6)
  // ==========================================================================

  wire [ENTRIES-1:0] log_hit_vec_p6;
  wire [ENTRIES-1:0] log_oldest_p6;
  wire [ENTRIES-1:0] log_wr_match_p6;
  reg  [ RANK_W-1:0] log_hit_rank_p6;

  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_match
      wire [KEY_W-1:0] key = log_key[e*KEY_W+:KEY_W];
      assign log_hit_vec_p6[e]  = log_live_p6[e] & log_current_p6[e] & (key == log_ev_key_p6);
      assign log_wr_match_p6[e] = log_live_p6[e] & (key == log_wr_key_p6);
      assign log_oldest_p6[e]   = log_valid[e] & (log_rank[e*RANK_W+:RANK_W] == RANK_OLDEST);
    end
  endgenerate

  // At most one current entry holds an address, so the ranks are ORed.
  always @* begin : p_hit_rank
    integer i;
    log_hit_rank_p6 = {RANK_W{1'b0}};
    for (i = 0; i < ENTRIES; i = i + 1) begin
      log_hit_rank_p6 = log_hit_rank_p6 |
          ({RANK_W{log_hit_vec_p6[i]}} & log_rank[i*RANK_W+:RANK_W]);
    end
  end

  // Lowest empty slot, or the oldest entry of a full log
  wire [ENTRIES-1:0] log_free_p6 = ~log_live_p6;
  wire [ENTRIES-1:0] log_free_first_p6 = log_free_p6 & (~log_free_p6 + 1'b1);
  wire               log_full_p6 = &log_live_p6;
  wire [ENTRIES-1:0] log_slot_p6 = log_full_p6 ? log_oldest_p6 : log_free_first_p6;

  wire               log_apply_p6 = log_ev_valid_p6 & reg_log_en;
  wire               log_hit_p6 = |log_hit_vec_p6;
  wire               log_apply_hit_p6 = log_apply_p6 & log_hit_p6;
  wire               log_apply_miss_p6 = log_apply_p6 & ~log_hit_p6;
  wire [ENTRIES-1:0] log_take_p6 = {ENTRIES{log_apply_hit_p6}} & log_hit_vec_p6;
  wire [ENTRIES-1:0] log_fill_p6 = {ENTRIES{log_apply_miss_p6}} & log_slot_p6;
  wire               log_wr_event_p6 = log_wr_valid_p6 & (log_wr_key_p6 == log_ev_key_p6);

  // ==========================================================================
  // Entry update (cycle 6)
  // ==========================================================================

  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_update
      wire [RANK_W-1:0] rank = log_rank[e*RANK_W+:RANK_W];
      wire [CNT_W-1:0] count = log_count[e*CNT_W+:CNT_W];
      wire fill = log_fill_p6[e];
      wire take = log_take_p6[e];
      wire step = take & log_written[e] & (count != COUNT_MAX);
      wire              age = log_live_p6[e] & ~fill & ~take &
          (log_apply_miss_p6 | (log_apply_hit_p6 & (rank < log_hit_rank_p6)));

      assign log_valid_next[e] = fill | log_live_p6[e];
      assign log_current_next[e] = fill | (log_live_p6[e] & log_current_p6[e]);
      assign log_ue_next[e] = fill ? log_ev_ue_p6 : (log_ue[e] | (take & log_ev_ue_p6));

      // The event is applied before the write of its cycle, so a write to
      // the event's own codeword leaves the written bit set.
      assign log_written_next[e] = fill ? log_wr_event_p6 :
          ((log_live_p6[e] & log_written[e] & ~take) | (log_wr_valid_p6 & log_wr_match_p6[e]));

      assign log_key_next[e*KEY_W+:KEY_W] = fill ? log_ev_key_p6 : log_key[e*KEY_W+:KEY_W];
      assign log_rank_next[e*RANK_W+:RANK_W] = (fill | take) ? {RANK_W{1'b0}} :
          age ? rank + 1'b1 : rank;
      assign log_count_next[e*CNT_W+:CNT_W] = fill ? COUNT_FIRST : step ? count + 1'b1 : count;
      assign log_syn_next[e*SYN_W+:SYN_W] = (fill | take) ? log_ev_syn_p6 : log_syn[e*SYN_W+:SYN_W];
      assign log_src_next[e*SRC_W+:SRC_W] = (fill | take) ? log_ev_src_p6 : log_src[e*SRC_W+:SRC_W];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_valid   <= {ENTRIES{1'b0}};
      log_current <= {ENTRIES{1'b0}};
      log_ue      <= {ENTRIES{1'b0}};
      log_written <= {ENTRIES{1'b0}};
      log_key     <= {(ENTRIES * KEY_W) {1'b0}};
      log_rank    <= {(ENTRIES * RANK_W) {1'b0}};
      log_count   <= {(ENTRIES * CNT_W) {1'b0}};
      log_syn     <= {(ENTRIES * SYN_W) {1'b0}};
      log_src     <= {(ENTRIES * SRC_W) {1'b0}};
    end else begin
      log_valid   <= log_valid_next;
      log_current <= log_current_next;
      log_ue      <= log_ue_next;
      log_written <= log_written_next;
      log_key     <= log_key_next;
      log_rank    <= log_rank_next;
      log_count   <= log_count_next;
      log_syn     <= log_syn_next;
      log_src     <= log_src_next;
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================

  // A clear zeroes the counters before the event of its cycle is counted.
  wire [CTR_W-1:0] log_events_base = reg_log_clr ? {CTR_W{1'b0}} : log_events;
  wire [CTR_W-1:0] log_missed_base = reg_log_clr ? {CTR_W{1'b0}} : log_missed;
  wire [CTR_W-1:0] log_lost_base = reg_log_clr ? {CTR_W{1'b0}} : log_lost;

  wire             log_events_inc = log_apply_p6 & (log_events_base != CTR_MAX);
  wire             log_missed_inc = log_ev_valid_p6 & ~reg_log_en & (log_missed_base != CTR_MAX);
  wire             log_lost_inc = log_apply_miss_p6 & log_full_p6 & (log_lost_base != CTR_MAX);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_events <= {CTR_W{1'b0}};
      log_missed <= {CTR_W{1'b0}};
      log_lost   <= {CTR_W{1'b0}};
    end else begin
      log_events <= log_events_base + {{(CTR_W - 1) {1'b0}}, log_events_inc};
      log_missed <= log_missed_base + {{(CTR_W - 1) {1'b0}}, log_missed_inc};
      log_lost   <= log_lost_base + {{(CTR_W - 1) {1'b0}}, log_lost_inc};
    end
  end

  // ==========================================================================
  // Entry read-out
  // ==========================================================================

  wire             log_read_valid = log_valid[reg_log_idx];
  wire [KEY_W-1:0] log_read_key = log_key[reg_log_idx*KEY_W+:KEY_W];

  always @* begin
    log_entry = {UOD_LOG_ENTRY_W{1'b0}};
    if (log_read_valid) begin
      log_entry[UOD_LOG_F_VALID]        = 1'b1;
      log_entry[UOD_LOG_F_CURRENT]      = log_current[reg_log_idx];
      log_entry[UOD_LOG_F_UE]           = log_ue[reg_log_idx];
      log_entry[UOD_LOG_F_WRITTEN]      = log_written[reg_log_idx];
      log_entry[UOD_LOG_F_RANK+:RANK_W] = log_rank[reg_log_idx*RANK_W+:RANK_W];
      log_entry[UOD_LOG_F_COUNT+:CNT_W] = log_count[reg_log_idx*CNT_W+:CNT_W];
      log_entry[UOD_LOG_F_SYN+:SYN_W]   = log_syn[reg_log_idx*SYN_W+:SYN_W];
      log_entry[UOD_LOG_F_SRC+:SRC_W]   = log_src[reg_log_idx*SRC_W+:SRC_W];
      log_entry[UOD_LOG_F_COL+:COL_W]   = log_read_key[KEY_COL+:COL_W];
      log_entry[UOD_LOG_F_ROW+:ROW_W]   = log_read_key[KEY_ROW+:ROW_W];
      log_entry[UOD_LOG_F_BANK+:BANK_W] = log_read_key[KEY_BANK+:BANK_W];
      log_entry[UOD_LOG_F_TAG+:TAG_W]   = log_read_key[KEY_TAG+:TAG_W];
    end
  end

endmodule
