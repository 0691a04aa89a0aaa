// ============================================================================
// uod_bist_walk_fv.sv : self-test walker proof harness
// ============================================================================

module uod_bist_walk_fv (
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
    input logic [ 4:0] wit_bank,
    input logic        wit_spare,
    input logic [16:0] wit_row,
    input logic [ 2:0] wit_index
);

  localparam integer KEY_W = 23;
  localparam integer COUNT_W = 24;
  localparam [4:0] LAST_BANK = 5'd31;

  wire        walk_valid;
  wire [ 4:0] walk_bank;
  wire        walk_spare;
  wire [16:0] walk_row;
  wire [ 2:0] walk_index;
  wire [17:0] walk_prow;
  wire [23:0] walk_skip_cnt;

  uod_bist_walk dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .walk_start   (walk_start),
      .walk_clear   (walk_clear),
      .walk_limit   (walk_limit),
      .walk_k       (walk_k),
      .walk_stop    (walk_stop),
      .walk_next    (walk_next),
      .walk_skip    (walk_skip),
      .walk_free    (walk_free),
      .walk_valid   (walk_valid),
      .walk_bank    (walk_bank),
      .walk_spare   (walk_spare),
      .walk_row     (walk_row),
      .walk_index   (walk_index),
      .walk_prow    (walk_prow),
      .walk_skip_cnt(walk_skip_cnt)
  );

  function automatic [3:0] popcount;
    input [7:0] mask;
    integer i;
    begin
      popcount = 4'd0;
      for (i = 0; i < 8; i = i + 1) popcount = popcount + {3'd0, mask[i]};
    end
  endfunction

  // ==========================================================================
  // Inputs
  // ==========================================================================

  reg started;
  initial started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) assume (rst_n == started);

  // Witness position, fixed over the trace
  always @(posedge clk) begin
    if (started) begin
      assume (wit_bank == $past(wit_bank));
      assume (wit_spare == $past(wit_spare));
      assume (wit_row == $past(wit_row));
      assume (wit_index == $past(wit_index));
    end
  end

  // Handshake of uod_bist. One move at a time, a clear only outside the walk,
  // and the free-spare mask of a bank steady while the walker is in it.
  reg       valid_prev;
  reg [4:0] bank_prev;
  reg [7:0] free_prev;
  reg       start_prev;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_prev <= 1'b0;
      bank_prev  <= 5'd0;
      free_prev  <= 8'd0;
      start_prev <= 1'b0;
    end else begin
      valid_prev <= walk_valid;
      bank_prev  <= walk_bank;
      free_prev  <= walk_free;
      start_prev <= walk_start;
    end
  end

  always @(*) begin
    if (rst_n) begin
      assume (!(walk_next && walk_skip));
      assume (!walk_clear || !walk_valid);
      assume (!(valid_prev && walk_valid && !start_prev && walk_bank == bank_prev) ||
              walk_free == free_prev);
      // The cover task limits the rows so that a whole walk fits its depth
`ifdef WALK_SMALL
      assume (!walk_start || (walk_limit && walk_k <= 5'd2));
`endif
    end
  end

  // ==========================================================================
  // Test and its row count
  // ==========================================================================

  // Last logical row of the test, from the row limit at the start
  reg  [16:0] last_row;
  wire [17:0] bank_rows = {1'b0, last_row} + 18'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) last_row <= 17'h1ffff;
    else if (walk_start)
      last_row <= (walk_limit && walk_k < 5'd17) ? ~(17'h1ffff << walk_k) : 17'h1ffff;
  end

  wire move = walk_valid && (walk_next || walk_skip) && !walk_start && !walk_stop;
  wire visit = move && walk_next;

  // A stopped walk, also one stopped at its start, is not checked for
  // completeness
  reg stopped;
  reg ended;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stopped <= 1'b0;
      ended   <= 1'b0;
    end else if (walk_start) begin
      stopped <= walk_stop;
      ended   <= 1'b0;
    end else begin
      if (walk_valid && walk_stop) stopped <= 1'b1;
      if (valid_prev && !walk_valid) ended <= !stopped;
    end
  end

  // ==========================================================================
  // Witness
  // ==========================================================================

  wire [KEY_W-1:0] walk_key = {walk_bank, walk_spare, walk_spare ? {14'd0, walk_index} : walk_row};
  wire [KEY_W-1:0] wit_key = {wit_bank, wit_spare, wit_spare ? {14'd0, wit_index} : wit_row};

  // Free bit of the witness spare, seen while the walker is in its bank
  reg wit_free_seen;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) wit_free_seen <= 1'b0;
    else if (walk_valid && walk_bank == wit_bank) wit_free_seen <= walk_free[wit_index];
  end

  wire wit_free = (walk_valid && walk_bank == wit_bank) ? walk_free[wit_index] : wit_free_seen;
  wire wit_in_range = wit_spare ? wit_free : (wit_row <= last_row);

  // A skip takes the current position and every later one of its bank
  wire wit_visited = visit && walk_key == wit_key;
  wire wit_skipped = walk_valid && walk_skip && !walk_start && walk_bank == wit_bank &&
      wit_key >= walk_key && wit_in_range;

  reg [1:0] wit_count;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) wit_count <= 2'd0;
    else if (walk_start) wit_count <= 2'd0;
    else if ((wit_visited || wit_skipped) && wit_count != 2'd3) wit_count <= wit_count + 2'd1;
  end

  // ==========================================================================
  // Visit order and totals
  // ==========================================================================

  reg             visited_any;
  reg [KEY_W-1:0] last_visit;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visited_any <= 1'b0;
      last_visit  <= {KEY_W{1'b0}};
    end else if (walk_start) begin
      visited_any <= 1'b0;
    end else if (visit) begin
      visited_any <= 1'b1;
      last_visit  <= walk_key;
    end
  end

  // Positions of the banks left so far, rows visited and moves made. A bank
  // is seen to be left in the cycle after the move that left it.
  reg  [COUNT_W-1:0] passed;
  wire [COUNT_W-1:0] passed_now;
  reg  [COUNT_W-1:0] visits;
  reg  [COUNT_W-1:0] moves;
  reg                move_prev;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed    <= {COUNT_W{1'b0}};
      visits    <= {COUNT_W{1'b0}};
      moves     <= {COUNT_W{1'b0}};
      move_prev <= 1'b0;
    end else if (walk_start || walk_clear) begin
      passed    <= {COUNT_W{1'b0}};
      visits    <= {COUNT_W{1'b0}};
      moves     <= {COUNT_W{1'b0}};
      move_prev <= 1'b0;
    end else begin
      move_prev <= move;
      passed    <= passed_now;
      if (visit) visits <= visits + 1'b1;
      if (move) moves <= moves + 1'b1;
    end
  end

  assign passed_now = (move_prev && (!walk_valid || walk_bank != bank_prev)) ?
      passed + {6'd0, bank_rows} + {20'd0, popcount(free_prev)} : passed;

  // Positions of the current bank before the walker
  wire [7:0] spares_below = walk_free & ((8'd1 << walk_index) - 8'd1);
  wire [COUNT_W-1:0] walk_offset = walk_spare ?
      {6'd0, bank_rows} + {20'd0, popcount(spares_below)} : {7'd0, walk_row};
  wire [COUNT_W-1:0] all_positions = {1'b0, bank_rows, 5'd0} + 24'd256;
  wire [COUNT_W-1:0] pending = dut.walk_amount_valid ? {5'd0, dut.walk_amount} : {COUNT_W{1'b0}};
  wire [COUNT_W-1:0] consumed = walk_valid ? passed_now + walk_offset : passed_now;

  // ==========================================================================
  // Properties
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      walk_once : assert property (wit_count <= 2'd1);
      walk_all : assert property (!ended || wit_count == {1'b0, wit_in_range});
      walk_order : assert property (!(visit && visited_any) || walk_key > last_visit);
      walk_skip_total : assert property (!ended || walk_skip_cnt + visits == passed_now);
      walk_ends : assert property (!walk_valid || moves < all_positions);
    end
  end

  // ==========================================================================
  // Induction helpers
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      helper_stopped : assert property (!stopped || !walk_valid);
      helper_ended : assert property (!ended || (!walk_valid && !stopped && !move_prev));
      helper_last_row : assert property (dut.walk_last_row == last_row);
      helper_row : assert property (!walk_valid || walk_spare || walk_row <= last_row);
      helper_spare : assert property (!walk_valid || !walk_spare || walk_free[walk_index]);
      helper_count : assert property (stopped || !walk_valid ||
                                      wit_count == {1'b0, wit_key < walk_key && wit_in_range});
      helper_order : assert property (stopped || !walk_valid || !visited_any ||
                                      last_visit < walk_key);
      helper_total : assert property (stopped || walk_skip_cnt + pending + visits == consumed);
      helper_moves : assert property (stopped || moves <= walk_skip_cnt + pending + visits);
      helper_passed : assert property (stopped || !walk_valid || passed_now <=
                                       {19'd0, walk_bank} * ({6'd0, bank_rows} + 24'd8));
    end
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      cover_spare_visit : cover property (wit_visited && wit_spare && wit_bank == 5'd1);
      cover_skip_spare : cover property (wit_skipped && wit_spare && walk_key < wit_key);
      cover_end : cover property (ended && wit_count == 2'd1 && walk_skip_cnt != 24'd0);
    end
  end

endmodule
