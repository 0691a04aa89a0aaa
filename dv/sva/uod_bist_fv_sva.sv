// ============================================================================
// uod_bist_fv_sva.sv : proved self-test properties as bound checkers
// ============================================================================

// ============================================================================
// Walk order and skip count, bound into uod_bist_walk
// ============================================================================

module uod_bist_walk_fv_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        walk_start,
    input logic        walk_clear,
    input logic        walk_limit,
    input logic [ 4:0] walk_k,
    input logic        walk_stop,
    input logic        walk_next,
    input logic        walk_skip,
    input logic [ 7:0] walk_free,
    input logic        walk_valid,
    input logic [ 4:0] walk_bank,
    input logic        walk_spare,
    input logic [16:0] walk_row,
    input logic [ 2:0] walk_index,
    input logic [23:0] walk_skip_cnt
);

  localparam int KEY_W = 23;
  localparam int COUNT_W = 24;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  function automatic logic [3:0] popcount(logic [7:0] mask);
    popcount = '0;
    for (int i = 0; i < 8; i++) popcount += 4'(mask[i]);
  endfunction

  // ==========================================================================
  // Previous cycle
  // ==========================================================================

  logic       valid_prev;
  logic [4:0] bank_prev;
  logic [7:0] free_prev;
  logic       start_prev;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_prev <= 1'b0;
      bank_prev  <= '0;
      free_prev  <= '0;
      start_prev <= 1'b0;
    end else begin
      valid_prev <= walk_valid;
      bank_prev  <= walk_bank;
      free_prev  <= walk_free;
      start_prev <= walk_start;
    end
  end

  // ==========================================================================
  // Test, witness and row count
  // ==========================================================================

  // The proof takes any fixed position. Here a new one is drawn at each
  // start, a logical row up to one past the last so that a row outside the
  // range is drawn too.
  logic [16:0] last_row;
  logic [17:0] bank_rows;
  logic [ 4:0] wit_bank;
  logic        wit_spare;
  logic [16:0] wit_row;
  logic [ 2:0] wit_index;
  logic [16:0] start_last;

  assign bank_rows  = {1'b0, last_row} + 18'd1;
  assign start_last = (walk_limit && walk_k < 5'd17) ? ~(17'h1ffff << walk_k) : 17'h1ffff;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_row  <= 17'h1ffff;
      wit_bank  <= '0;
      wit_spare <= 1'b0;
      wit_row   <= '0;
      wit_index <= '0;
    end else if (walk_start) begin
      last_row  <= start_last;
      wit_bank  <= 5'($urandom);
      wit_spare <= 1'($urandom);
      wit_row   <= 17'($urandom % (32'(start_last) + 32'd2));
      wit_index <= 3'($urandom);
    end
  end

  logic move;
  logic visit;
  assign move  = walk_valid && (walk_next || walk_skip) && !walk_start && !walk_stop;
  assign visit = move && walk_next;

  logic stopped;
  logic ended;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stopped <= 1'b0;
      ended   <= 1'b0;
    end else if (walk_start) begin
      stopped <= 1'b0;
      ended   <= 1'b0;
    end else begin
      if (walk_valid && walk_stop) stopped <= 1'b1;
      if (valid_prev && !walk_valid) ended <= !stopped;
    end
  end

  logic [KEY_W-1:0] walk_key;
  logic [KEY_W-1:0] wit_key;
  assign walk_key = {walk_bank, walk_spare, walk_spare ? {14'd0, walk_index} : walk_row};
  assign wit_key  = {wit_bank, wit_spare, wit_spare ? {14'd0, wit_index} : wit_row};

  logic wit_free_seen;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wit_free_seen <= 1'b0;
    else if (walk_valid && walk_bank == wit_bank) wit_free_seen <= walk_free[wit_index];
  end

  logic wit_free;
  logic wit_in_range;
  logic wit_visited;
  logic wit_skipped;
  assign wit_free = (walk_valid && walk_bank == wit_bank) ? walk_free[wit_index] : wit_free_seen;
  assign wit_in_range = wit_spare ? wit_free : (wit_row <= last_row);
  assign wit_visited = visit && walk_key == wit_key;
  assign wit_skipped = walk_valid && walk_skip && !walk_start && walk_bank == wit_bank &&
      wit_key >= walk_key && wit_in_range;

  // The witness drawn at a start is followed from the next cycle
  logic [1:0] wit_count;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wit_count <= 2'd0;
    else if (walk_start) wit_count <= 2'd0;
    else if ((wit_visited || wit_skipped) && wit_count != 2'd3) wit_count <= wit_count + 2'd1;
  end

  // ==========================================================================
  // Visit order and totals
  // ==========================================================================

  logic             visited_any;
  logic [KEY_W-1:0] last_visit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visited_any <= 1'b0;
      last_visit  <= '0;
    end else if (walk_start) begin
      visited_any <= 1'b0;
    end else if (visit) begin
      visited_any <= 1'b1;
      last_visit  <= walk_key;
    end
  end

  logic [COUNT_W-1:0] passed;
  logic [COUNT_W-1:0] passed_now;
  logic [COUNT_W-1:0] visits;
  logic [COUNT_W-1:0] moves;
  logic               move_prev;
  logic [COUNT_W-1:0] all_positions;

  assign passed_now = (move_prev && (!walk_valid || walk_bank != bank_prev)) ?
      passed + COUNT_W'(bank_rows) + COUNT_W'(popcount(free_prev)) : passed;
  assign all_positions = {1'b0, bank_rows, 5'd0} + 24'd256;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed    <= '0;
      visits    <= '0;
      moves     <= '0;
      move_prev <= 1'b0;
    end else if (walk_start || walk_clear) begin
      passed    <= '0;
      visits    <= '0;
      moves     <= '0;
      move_prev <= 1'b0;
    end else begin
      move_prev <= move;
      passed    <= passed_now;
      if (visit) visits <= visits + 1'b1;
      if (move) moves <= moves + 1'b1;
    end
  end

  // ==========================================================================
  // Input contract
  // ==========================================================================

  // The sequencer moves the walker by one request at a time, clears the
  // count only outside the walk, and the free-spare mask of a bank holds
  // while the walker is in it. The formal proof assumes these.
  walk_in_one_move :
  assert property (!(walk_next && walk_skip))
  else $error("walker asked to visit and skip in one cycle");

  walk_in_clear_idle :
  assert property (!walk_clear || !walk_valid)
  else $error("skip count cleared during the walk");

  walk_in_free_steady :
  assert property (!(valid_prev && walk_valid && !start_prev && walk_bank == bank_prev) ||
                   walk_free == free_prev)
  else $error("free-spare mask of bank %0d changed under the walker", walk_bank);

  // ==========================================================================
  // Properties
  // ==========================================================================

  walk_once :
  assert property (wit_count <= 2'd1)
  else $error("position %0h visited or skipped twice", wit_key);

  walk_all :
  assert property (!ended || wit_count == {1'b0, wit_in_range})
  else $error("position %0h consumed %0d times in a finished walk", wit_key, wit_count);

  walk_order :
  assert property (!(visit && visited_any) || walk_key > last_visit)
  else $error("walker visited %0h after %0h", walk_key, last_visit);

  walk_skip_total :
  assert property (!ended || walk_skip_cnt + visits == passed_now)
  else $error("skip count %0d with %0d visits does not cover %0d positions", walk_skip_cnt,
              visits, passed_now);

  walk_ends :
  assert property (!walk_valid || moves < all_positions)
  else $error("walker still running after %0d moves", moves);

endmodule

// ============================================================================
// End after an abort, bound into uod_bist
// ============================================================================

module uod_bist_end_fv_sva (
    input logic clk,
    input logic rst_n,
    input logic bist_abort_take,
    input logic bist_active,
    input logic bist_end,
    input logic bist_lb_req,
    input logic ref_lb_bist_gnt,
    input logic bist_map_req,
    input logic row_bist_map_valid,
    input logic list_rpr_busy,
    input logic row_bist_rpr_done,
    input logic bist_end_req,
    input logic ref_bist_idle
);

  localparam int AGE_W = 9;

  // A row started in the cycle of the abort, with tRCD, its three elements
  // and tRP, the cycle after its release, and no wait for any answer
  localparam int OWN_BOUND = 18 + 192;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // The march gives up a waiting bank request after the abort, so a wait
  // for the bank is not a stall
  logic stalled;
  assign stalled = (bist_lb_req && !ref_lb_bist_gnt) ||
      (bist_map_req && !row_bist_map_valid) || (list_rpr_busy && !row_bist_rpr_done) ||
      (bist_end_req && !ref_bist_idle);

  logic             abort_open;
  logic [AGE_W-1:0] abort_age;
  logic [AGE_W-1:0] stall;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_open <= 1'b0;
      abort_age  <= '0;
      stall      <= '0;
    end else if (bist_end) begin
      abort_open <= 1'b0;
      abort_age  <= '0;
      stall      <= '0;
    end else if (abort_open) begin
      if (abort_age != '1) abort_age <= abort_age + 1'b1;
      if (stalled && stall != '1) stall <= stall + 1'b1;
    end else if (bist_abort_take) begin
      abort_open <= 1'b1;
      abort_age  <= AGE_W'(1);
    end
  end

  bist_abort_end_own :
  assert property (!abort_open || 32'(abort_age) <= OWN_BOUND + 32'(stall))
  else $error("period still running %0d cycles after an abort, %0d of them waiting", abort_age,
              stall);

  bist_end_in_period :
  assert property (!bist_end || bist_active)
  else $error("end pulse outside the period");

endmodule

bind uod_bist_walk uod_bist_walk_fv_sva u_walk_fv_sva (.*);
bind uod_bist uod_bist_end_fv_sva u_end_fv_sva (.*);
