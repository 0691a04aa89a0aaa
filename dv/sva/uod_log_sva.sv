// ============================================================================
// uod_log_sva.sv : errant-address log checker, bound into uod_log
// ============================================================================

module uod_log_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         dec_res_valid,
    input logic [  1:0] dec_res_src,
    input logic         dec_res_corr,
    input logic         dec_res_ue,
    input logic         dec_res_qmark,
    input logic [  4:0] rmw_log_bank,
    input logic [ 16:0] rmw_log_row,
    input logic [  5:0] rmw_log_col,
    input logic         rmw_log_fwd,
    input logic         rmw_wr_valid,
    input logic         row_log_ret_valid,
    input logic [  4:0] row_log_ret_bank,
    input logic [ 16:0] row_log_ret_row,
    input logic [  4:0] row_log_ret_tag,
    input logic         row_log_rel_valid,
    input logic [  4:0] row_log_rel_bank,
    input logic [  3:0] row_log_rel_mask,
    input logic [ 67:0] row_log_rel_rows,
    input logic         reg_log_en,
    input logic         reg_log_clr,
    input logic [  3:0] reg_log_idx,
    input logic [ 63:0] log_entry,
    input logic [ 15:0] log_events,
    input logic [ 15:0] log_lost,
    input logic [ 15:0] log_missed,
    input logic         log_ev_valid_p6,
    input logic [ 32:0] log_ev_key_p6,
    input logic [ 15:0] log_valid,
    input logic [ 15:0] log_current,
    input logic [ 15:0] log_written,
    input logic [527:0] log_key,
    input logic [ 63:0] log_rank,
    input logic [127:0] log_count,
    input logic [ 15:0] log_take_p6,
    input logic [ 15:0] log_fill_p6,
    input logic         log_apply_hit_p6,
    input logic         log_apply_miss_p6,
    input logic         log_full_p6
);

  /* verilator lint_off UNUSEDPARAM */
  `include "uod_geom.vh"
  `include "uod_ops.vh"
  `include "uod_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int Entries = UOD_LOG_ENTRIES;
  localparam int KeyW = 33;
  localparam int RankW = UOD_LOG_IDX_W;
  localparam int CountW = UOD_LOG_CNT_W;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ==========================================================================
  // Events, rebuilt from the unit's inputs
  // ==========================================================================

  wire event_p5 = dec_res_valid && (dec_res_corr || (dec_res_ue && !dec_res_qmark)) &&
      !(dec_res_src == UOD_SRC_RMW && rmw_log_fwd) && dec_res_src != UOD_SRC_BIST;

  logic event_p6;
  logic [27:0] place_p6;
  logic write_p6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_p6 <= 1'b0;
      place_p6 <= '0;
      write_p6 <= 1'b0;
    end else begin
      event_p6 <= event_p5;
      place_p6 <= {rmw_log_bank, rmw_log_row, rmw_log_col};
      write_p6 <= rmw_wr_valid;
    end
  end

  wire logged_p6 = event_p6 && reg_log_en;
  wire missed_p6 = event_p6 && !reg_log_en;

  // ==========================================================================
  // Entry invariants
  // ==========================================================================

  function automatic logic ranks_dense(logic [15:0] valid, logic [63:0] rank);
    int used;
    used = $countones(valid);
    for (int i = 0; i < Entries; i++) begin
      if (valid[i] && int'(rank[i*RankW+:RankW]) >= used) return 1'b0;
      for (int j = i + 1; j < Entries; j++) begin
        if (valid[i] && valid[j] && rank[i*RankW+:RankW] == rank[j*RankW+:RankW]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic current_twice(logic [15:0] live, logic [527:0] key);
    for (int i = 0; i < Entries; i++) begin
      for (int j = i + 1; j < Entries; j++) begin
        if (live[i] && live[j] && key[i*KeyW+:KeyW] == key[j*KeyW+:KeyW]) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic count_zero(logic [15:0] valid, logic [127:0] count);
    for (int i = 0; i < Entries; i++) begin
      if (valid[i] && count[i*CountW+:CountW] == '0) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic holds_key(logic [15:0] live, logic [527:0] key, logic [32:0] want);
    for (int i = 0; i < Entries; i++) begin
      if (live[i] && key[i*KeyW+:KeyW] == want) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Entries that a retire or a release marks. A retire names bank, row and
  // tag. A release names bank and rows and spares the soft spares' entries,
  // because those rows may have been mapped again in the same cycle.
  function automatic logic [15:0] retired(logic [527:0] key);
    logic [15:0] hit;
    for (int i = 0; i < Entries; i++) begin
      hit[i] = row_log_ret_valid && key[i*KeyW+28+:5] == row_log_ret_bank &&
          key[i*KeyW+11+:17] == row_log_ret_row && key[i*KeyW+:5] == row_log_ret_tag;
      for (int j = 0; j < 4; j++) begin
        if (row_log_rel_valid && row_log_rel_mask[j] && key[i*KeyW+28+:5] == row_log_rel_bank &&
            key[i*KeyW+11+:17] == row_log_rel_rows[j*17+:17] && !(key[i*KeyW+4] && key[i*KeyW+3]))
          hit[i] = 1'b1;
      end
    end
    return hit;
  endfunction

  // Rank 0 entry holding the given key, current and valid
  function automatic logic newest_is(logic [15:0] live, logic [63:0] rank, logic [527:0] key,
                                     logic [32:0] want);
    for (int i = 0; i < Entries; i++) begin
      if (live[i] && rank[i*RankW+:RankW] == '0 && key[i*KeyW+:KeyW] == want) return 1'b1;
    end
    return 1'b0;
  endfunction

  a_ranks_dense :
  assert property (ranks_dense(log_valid, log_rank))
  else $error("ranks of the valid entries are not distinct and dense from 0");

  a_one_current :
  assert property (!current_twice(log_valid & log_current, log_key))
  else $error("two current entries hold one address");

  a_count_nonzero :
  assert property (!count_zero(log_valid, log_count))
  else $error("valid entry with a count of 0");

  a_current_valid :
  assert property ((log_current & ~log_valid) == '0)
  else $error("current bit on an empty slot");

  a_empty_reads_zero :
  assert property (!log_valid[reg_log_idx] |-> log_entry == '0)
  else $error("empty slot reads nonzero");

  // ==========================================================================
  // Updates
  // ==========================================================================

  a_event_stage :
  assert property (log_ev_valid_p6 == event_p6 && (!event_p6 || log_ev_key_p6[32:5] == place_p6))
  else $error("event stage differs from the decoded result");

  a_bist_not_event :
  assert property (dec_res_valid && dec_res_src == UOD_SRC_BIST |=> !log_ev_valid_p6)
  else $error("self-test read taken as a log event");

  a_logged_newest :
  assert property (logged_p6 |=> newest_is(
      log_valid & log_current, log_rank, log_key, $past(log_ev_key_p6)
  ))
  else $error("logged event left no current entry of rank 0 at its address");

  a_hit_is_match :
  assert property (logged_p6 && !reg_log_clr |-> log_apply_hit_p6 == holds_key(
      log_valid & log_current & ~retired(log_key), log_key, log_ev_key_p6
  ) && log_apply_miss_p6 == !log_apply_hit_p6)
  else $error("hit or miss differs from the entries");

  a_frozen :
  assert property (!logged_p6 && !reg_log_clr |=> $stable(
      log_valid
  ) && $stable(
      log_rank
  ) && $stable(
      log_count
  ) && $stable(
      log_key
  ))
  else $error("entries changed without an event or a clear");

  a_current_drop :
  assert property (!logged_p6 && !reg_log_clr && !row_log_ret_valid && !row_log_rel_valid |=>
      $stable(log_current))
  else $error("current bit changed without an event, retire or clear");

  // The marked entries are held in a register of the checker, because a
  // function that reads the retire inputs itself is not sampled by $past.
  logic [15:0] marked_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) marked_q <= '0;
    else marked_q <= retired(log_key) & ~log_take_p6 & ~log_fill_p6;
  end

  a_retire_marks :
  assert property ((log_current & marked_q) == '0)
  else $error("entry named by a retire or release still current");

  a_written_by_write :
  assert property (!$past(write_p6) |-> (log_written & ~$past(log_written)) == '0)
  else $error("written bit set without an array write");

  a_clear_empties :
  assert property (reg_log_clr |=> $countones(log_valid) == 32'($past(logged_p6)))
  else $error("clear left entries in the log");

  // ==========================================================================
  // Counters
  // ==========================================================================

  a_events_step :
  assert property (!reg_log_clr |=> log_events == $past(
      log_events
  ) + 16'($past(
      logged_p6 && log_events != '1
  )))
  else $error("LOG_EVENTS did not follow the logged events");

  a_missed_step :
  assert property (!reg_log_clr |=> log_missed == $past(
      log_missed
  ) + 16'($past(
      missed_p6 && log_missed != '1
  )))
  else $error("LOG_MISSED did not follow the events while disabled");

  a_lost_step :
  assert property (!reg_log_clr |=> log_lost == $past(
      log_lost
  ) + 16'($past(
      log_apply_miss_p6 && (&log_valid) && log_lost != '1
  )))
  else $error("LOG_LOST moved other than by one eviction");

  a_clear_counters :
  assert property (reg_log_clr |=> log_events == 16'($past(
      logged_p6
  )) && log_missed == 16'($past(
      missed_p6
  )) && log_lost == '0)
  else $error("clear left a counter");

  // ==========================================================================
  // Cover points
  // ==========================================================================

  log_hit :
  cover property (log_apply_hit_p6);
  log_miss_empty :
  cover property (log_apply_miss_p6 && !log_full_p6);
  log_evict :
  cover property (log_apply_miss_p6 && log_full_p6);
  log_count_saturated :
  cover property (|(log_take_p6 & log_written & count_max_vec(log_count)));
  log_written_set :
  cover property (|(log_written & ~$past(log_written)));
  log_written_cleared :
  cover property (|(log_take_p6 & log_written));
  log_event_with_clear :
  cover property (event_p6 && reg_log_clr);
  log_event_disabled :
  cover property (missed_p6);
  log_retire :
  cover property (|(log_valid & log_current & retired(log_key)));

  function automatic logic [15:0] count_max_vec(logic [127:0] count);
    logic [15:0] at_max;
    for (int i = 0; i < Entries; i++) at_max[i] = count[i*CountW+:CountW] == '1;
    return at_max;
  endfunction

endmodule

bind uod_log uod_log_sva u_log_sva (.*);
