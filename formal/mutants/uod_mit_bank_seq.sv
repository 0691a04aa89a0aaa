// ============================================================================
// uod_mit_bank_seq.sv : sequential mutant proof harness of the bank
// ============================================================================

module uod_mit_bank_seq (
    input wire        clk,
    input wire        rst_n,
    input wire [10:0] mit_threshold,
    input wire [10:0] mit_threshold_next,
    input wire [10:0] mit_pro_threshold,
    input wire        reg_mit_radius2,
    input wire        mit_valid_s0,
    input wire [17:0] mit_prow_s0,
    input wire        mit_valid_s2,
    input wire        mit_lane_b_s2,
    input wire [17:0] mit_prow_s2,
    input wire [10:0] mit_a_count_s2,
    input wire [10:0] mit_b_count_s2,
    input wire        mit_hot_s2,
    input wire        mit_reset_s2,
    input wire        mit_hit_s2,
    input wire [ 4:0] mit_index_s2,
    input wire        mit_same_row_s2,
    input wire        mit_go,
    input wire [ 2:0] mit_go_kind,
    input wire        mit_nrr_load,
    input wire [17:0] mit_nrr_load_prow,
    input wire        mit_nrr_close,
    input wire        mit_op_grant,
    input wire        mit_op_skip
);

  `include "uod_ops.vh"

  localparam integer ENTRIES = 18;
  localparam integer TABLE_ENTRIES = 12;
  localparam integer PROW_W = 18;
  localparam integer CNT_W = 11;
  localparam [2:0] STEP_SELECT2 = 3'd2;
  localparam [2:0] STEP_RUN = 3'd3;

  // ==========================================================================
  // Original and faulted bank
  // ==========================================================================

  // The miter is built by the mutant runner. Its gold_ ports show the
  // original bank's outputs and, through Yosys's expose -dff, its registers.
  wire                      bank_hit_s0;
  wire [               4:0] bank_index_s0;
  wire                      bank_hot_any;
  wire                      bank_op_pre;
  wire [       ENTRIES-1:0] entry_valid;
  wire [       ENTRIES-1:0] entry_hot;
  wire [ENTRIES*PROW_W-1:0] entry_prow;
  wire [ ENTRIES*CNT_W-1:0] entry_count;
  wire [         CNT_W-1:0] hit_count_s1;
  wire [         CNT_W-1:0] hit_count_s2;
  wire                      best_found;
  wire [               4:0] best_index;
  wire [         CNT_W+1:0] best_key;
  wire                      low_found;
  wire [               4:0] low_index;
  wire [ TABLE_ENTRIES-1:0] low_win;
  wire [         CNT_W-1:0] low_count;
  wire                      late_hot;
  wire [               4:0] late_index;
  wire [               2:0] step_state;
  wire [               2:0] step_kind;
  wire                      step_pre;
  wire                      nrr_valid;

  miter u_miter (
      .in_clk               (clk),
      .in_rst_n             (rst_n),
      .in_mit_threshold     (mit_threshold),
      .in_mit_threshold_next(mit_threshold_next),
      .in_mit_pro_threshold (mit_pro_threshold),
      .in_mit_valid_s0      (mit_valid_s0),
      .in_mit_prow_s0       (mit_prow_s0),
      .in_mit_valid_s2      (mit_valid_s2),
      .in_mit_lane_b_s2     (mit_lane_b_s2),
      .in_mit_prow_s2       (mit_prow_s2),
      .in_mit_a_count_s2    (mit_a_count_s2),
      .in_mit_b_count_s2    (mit_b_count_s2),
      .in_mit_hot_s2        (mit_hot_s2),
      .in_mit_reset_s2      (mit_reset_s2),
      .in_mit_hit_s2        (mit_hit_s2),
      .in_mit_index_s2      (mit_index_s2),
      .in_mit_same_row_s2   (mit_same_row_s2),
      .in_mit_go            (mit_go),
      .in_mit_go_kind       (mit_go_kind),
      .in_mit_go_radius2    (reg_mit_radius2),
      .in_mit_nrr_load      (mit_nrr_load),
      .in_mit_nrr_load_prow (mit_nrr_load_prow),
      .in_mit_nrr_close     (mit_nrr_close),
      .in_mit_op_grant      (mit_op_grant),
      .in_mit_op_skip       (mit_op_skip),
      .gold_mit_hit_s0      (bank_hit_s0),
      .gold_mit_index_s0    (bank_index_s0),
      .gold_mit_hot_any     (bank_hot_any),
      .gold_mit_op_pre      (bank_op_pre),
      .gold_mit_entry_valid (entry_valid),
      .gold_mit_entry_hot   (entry_hot),
      .gold_mit_entry_prow  (entry_prow),
      .gold_mit_entry_count (entry_count),
      .gold_mit_hit_count_s1(hit_count_s1),
      .gold_mit_hit_count_s2(hit_count_s2),
      .gold_mit_best_found  (best_found),
      .gold_mit_best_index  (best_index),
      .gold_mit_best_key    (best_key),
      .gold_mit_low_found   (low_found),
      .gold_mit_low_index   (low_index),
      .gold_mit_low_win     (low_win),
      .gold_mit_low_count   (low_count),
      .gold_mit_late_hot    (late_hot),
      .gold_mit_late_index  (late_index),
      .gold_mit_step_state  (step_state),
      .gold_mit_step_kind   (step_kind),
      .gold_mit_step_pre    (step_pre),
      .gold_mit_nrr_valid   (nrr_valid)
  );

  // Entry e of an unpacked array sits at the top of the exposed vector
  function automatic [PROW_W-1:0] prow_of;
    input [ENTRIES*PROW_W-1:0] rows;
    input integer e;
    prow_of = rows[(ENTRIES-1-e)*PROW_W+:PROW_W];
  endfunction

  function automatic [CNT_W-1:0] count_of;
    input [ENTRIES*CNT_W-1:0] counts;
    input integer e;
    count_of = counts[(ENTRIES-1-e)*CNT_W+:CNT_W];
  endfunction

  // ==========================================================================
  // Reset and lookup history
  // ==========================================================================

  reg started;
  initial started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

  reg              look_valid_d1;
  reg              look_valid_d2;
  reg              look_hit_d1;
  reg              look_hit_d2;
  reg [       4:0] look_index_d1;
  reg [       4:0] look_index_d2;
  reg [PROW_W-1:0] look_prow_d1;
  reg [PROW_W-1:0] look_prow_d2;
  reg [ CNT_W-1:0] threshold_next_d1;

  always @(posedge clk) begin
    look_valid_d1     <= rst_n & mit_valid_s0;
    look_valid_d2     <= rst_n & look_valid_d1;
    look_hit_d1       <= bank_hit_s0;
    look_hit_d2       <= look_hit_d1;
    look_index_d1     <= bank_index_s0;
    look_index_d2     <= look_index_d1;
    look_prow_d1      <= mit_prow_s0;
    look_prow_d2      <= look_prow_d1;
    threshold_next_d1 <= mit_threshold_next;
  end

  // ==========================================================================
  // Contract of the inputs
  // ==========================================================================

  always @(*) begin
    // Hot threshold register
    if (started) assume (mit_threshold == threshold_next_d1);

    // No rise while a row is hot
    if (mit_threshold_next > mit_threshold) assume (!bank_hot_any);

    // Two lookups of one bank at least two cycles apart
    if (look_valid_d1) assume (!mit_valid_s0);

    // Update of the lookup two cycles earlier
    if (mit_valid_s2) begin
      assume (look_valid_d2);
      assume (mit_hit_s2 == look_hit_d2);
      assume (mit_index_s2 == look_index_d2);
      assume (mit_prow_s2 == look_prow_d2);
    end

    // Row compare of the forward
    assume (mit_same_row_s2 == (mit_prow_s2 == mit_prow_s0));

    // Counter reset from the step's own aggressor ACT
    if (mit_valid_s2 && mit_reset_s2) assume (bank_op_pre);
  end

  // ==========================================================================
  // Lemmas
  // ==========================================================================

  // These hold in every state reached from reset under the contract. The
  // runner proves them once on the original bank and assumes them in the
  // proof of each faulted copy, so that an induction of depth 1 closes.
  wire       best_hot = best_found && (best_key[CNT_W-1:0] >= mit_threshold);
  wire       choice_hot = best_hot || late_hot;

  reg        row_twice;
  reg        look_wrong_d1;
  reg        look_wrong_d2;
  reg        hot_wrong;
  reg        low_wrong;
  integer    e;
  integer    other;

  always @(*) begin
    row_twice     = 1'b0;
    look_wrong_d1 = look_valid_d1 && look_hit_d1 && (look_index_d1 >= ENTRIES);
    look_wrong_d2 = look_valid_d2 && look_hit_d2 && (look_index_d2 >= ENTRIES);
    hot_wrong     = 1'b0;
    low_wrong     = low_found && (low_index >= TABLE_ENTRIES);

    for (e = 0; e < ENTRIES; e = e + 1) begin
      for (other = e + 1; other < ENTRIES; other = other + 1) begin
        if (entry_valid[e] && entry_valid[other] &&
            prow_of(entry_prow, e) == prow_of(entry_prow, other))
          row_twice = 1'b1;
      end

      // Lookups in flight against the entries they will update
      if (look_valid_d1 && !look_hit_d1 && entry_valid[e] &&
          prow_of(entry_prow, e) == look_prow_d1)
        look_wrong_d1 = 1'b1;
      if (look_valid_d2 && !look_hit_d2 && entry_valid[e] &&
          prow_of(entry_prow, e) == look_prow_d2)
        look_wrong_d2 = 1'b1;
      if (look_valid_d1 && look_hit_d1 && look_index_d1 == e &&
          !(entry_valid[e] && prow_of(entry_prow, e) == look_prow_d1 &&
            count_of(entry_count, e) == hit_count_s1))
        look_wrong_d1 = 1'b1;
      if (look_valid_d2 && look_hit_d2 && look_index_d2 == e &&
          !(entry_valid[e] && prow_of(entry_prow, e) == look_prow_d2 &&
            count_of(entry_count, e) == hit_count_s2))
        look_wrong_d2 = 1'b1;

      if (entry_hot[e] != (entry_valid[e] && count_of(entry_count, e) >= mit_threshold))
        hot_wrong = 1'b1;

      // The lowest cold entry is one-hot, and its count is current when an
      // update can write it
      if (e < TABLE_ENTRIES) begin
        if (low_win[e] != (low_found && low_index == e)) low_wrong = 1'b1;
        if (look_valid_d2 && low_found && low_index == e &&
            low_count != (entry_valid[e] ? count_of(entry_count, e) : {CNT_W{1'b0}}))
          low_wrong = 1'b1;
      end
    end

    if (started && rst_n) begin
      assert (!row_twice);
      assert (!look_wrong_d1);
      assert (!look_wrong_d2);
      assert (!(look_valid_d1 && look_valid_d2));
      assert (!hot_wrong);
      assert (!low_wrong);
      assert (best_index < ENTRIES);
      assert (!step_pre || step_state == STEP_RUN);
      if (step_state == STEP_SELECT2) assert (choice_hot == bank_hot_any);
      if (step_state == STEP_SELECT2 && late_hot) assert (late_index < ENTRIES);
    end
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================

  // Each shows that the contract leaves a case of the choice reachable
  always @(*) begin
    if (started && rst_n) begin
      cover (mit_valid_s2 && mit_hit_s2);
      cover (mit_valid_s2 && mit_reset_s2);
      cover (step_state == STEP_SELECT2 && late_hot && !best_hot);
      cover (step_state == STEP_SELECT2 && step_kind == UOD_MJOB_NRR && nrr_valid && bank_hot_any);
      cover (step_state == STEP_SELECT2 && step_kind == UOD_MJOB_NRR && nrr_valid && !bank_hot_any);
      cover (mit_threshold_next > mit_threshold && entry_valid != {ENTRIES{1'b0}});
    end
  end

endmodule
