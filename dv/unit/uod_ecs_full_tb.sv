// ============================================================================
// uod_ecs_full_tb.sv : one full-size ECS pass over the die
// ============================================================================

module uod_ecs_full_tb;

  `include "uod_geom.vh"
  `include "uod_ops.vh"
  `include "uod_timing.vh"

  localparam longint CW_PER_PASS = 64'd1 << UOD_ECSPOS_W;
  localparam longint ROWS_PER_PASS = CW_PER_PASS / longint'(UOD_NUM_COLS);
  localparam longint WATCHDOG_CYCLES = 64'd1 << 29;
  localparam int DEC_LAT = 3;
  localparam int MAP_DELAY = 2;
  localparam int ROW_BUDGET = 128;
  localparam int TMODE_K = 17;
  localparam int ROW_THRESHOLD = 5;
  localparam int RANDOM_ERRORS = 300;
  localparam int QUIET_CYCLES = 200;
  localparam longint PROGRESS_STEP = 64'd1 << 24;

  typedef logic [UOD_ECSPOS_W-1:0] pos_t;

  localparam pos_t LAST_POS = {UOD_ECSPOS_W{1'b1}};

  // ==========================================================================
  // Clock, reset and DUT nets
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;

  always #5 clk = ~clk;

  logic [            1:0] reg_ecs_mode = UOD_ECS_AUTO;
  logic [            5:0] reg_ecs_hours = 6'd24;
  logic                   reg_ecs_tmode_en = 1'b1;
  logic [            4:0] reg_ecs_tmode_k = 5'(TMODE_K);
  logic                   reg_ecs_preset = 1'b0;
  pos_t                   reg_ecs_preset_pos = '0;
  logic                   reg_ecc_bypass = 1'b0;
  logic [            6:0] reg_ecs_rthr = 7'(ROW_THRESHOLD);
  logic                   reg_trn_clear = 1'b0;

  logic                   ref_ecs_go;
  logic                   ref_ecs_go_manual = 1'b0;
  logic [           11:0] ref_ecs_go_budget = 12'(ROW_BUDGET);
  logic                   ecs_busy;
  logic                   ecs_done;
  logic                   ecs_want;
  logic [ UOD_BANK_W-1:0] ecs_bank;

  logic                   ecs_lb_req;
  logic [            2:0] ecs_lb_op;
  logic [ UOD_BANK_W-1:0] ecs_lb_bank;
  logic [ UOD_PROW_W-1:0] ecs_lb_prow;
  logic                   ref_lb_ecs_gnt;

  logic                   ecs_map_req;
  logic [ UOD_BANK_W-1:0] ecs_map_bank;
  logic [  UOD_ROW_W-1:0] ecs_map_row;
  logic                   row_ecs_map_valid;
  logic [ UOD_PROW_W-1:0] row_ecs_map_prow;

  logic                   ecs_col_req;
  logic [ UOD_BANK_W-1:0] ecs_col_bank;
  logic [  UOD_ROW_W-1:0] ecs_col_row;
  logic [  UOD_COL_W-1:0] ecs_col_col;
  logic                   rmw_ecs_col_gnt;

  logic                   dec_res_valid;
  logic [            1:0] dec_res_src;
  logic                   dec_res_corr;
  logic                   dec_res_ue;

  logic                   ecs_ev_cw_valid;
  logic                   ecs_ev_cw_corr;
  logic                   ecs_ev_cw_ue;
  logic                   ecs_ev_row_valid;
  logic [ UOD_BANK_W-1:0] ecs_ev_row_bank;
  logic [  UOD_ROW_W-1:0] ecs_ev_row_row;
  logic [UOD_TALLY_W-1:0] ecs_ev_row_tally;
  logic                   ecs_ev_pass_end;
  pos_t                   ecs_pos;
  logic                   ecs_behind;
  logic                   ecs_active;

  logic [           23:0] trn_ec;
  logic [           23:0] trn_ue;
  logic [ UOD_BANK_W-1:0] trn_row_bank;
  logic [  UOD_ROW_W-1:0] trn_row_row;
  logic [UOD_TALLY_W-1:0] trn_rowcnt;
  logic [           15:0] trn_passcnt;

  uod_ecs u_ecs (
      .clk               (clk),
      .rst_n             (rst_n),
      .reg_ecs_mode      (reg_ecs_mode),
      .reg_ecs_hours     (reg_ecs_hours),
      .reg_ecs_tmode_en  (reg_ecs_tmode_en),
      .reg_ecs_tmode_k   (reg_ecs_tmode_k),
      .reg_ecs_preset    (reg_ecs_preset),
      .reg_ecs_preset_pos(reg_ecs_preset_pos),
      .reg_ecc_bypass    (reg_ecc_bypass),
      .reg_trn_clear     (reg_trn_clear),
      .ref_ecs_go        (ref_ecs_go),
      .ref_ecs_go_manual (ref_ecs_go_manual),
      .ref_ecs_go_budget (ref_ecs_go_budget),
      .ecs_busy          (ecs_busy),
      .ecs_done          (ecs_done),
      .ecs_want          (ecs_want),
      .ecs_bank          (ecs_bank),
      .ecs_lb_req        (ecs_lb_req),
      .ecs_lb_op         (ecs_lb_op),
      .ecs_lb_bank       (ecs_lb_bank),
      .ecs_lb_prow       (ecs_lb_prow),
      .ref_lb_ecs_gnt    (ref_lb_ecs_gnt),
      .ecs_map_req       (ecs_map_req),
      .ecs_map_bank      (ecs_map_bank),
      .ecs_map_row       (ecs_map_row),
      .row_ecs_map_valid (row_ecs_map_valid),
      .row_ecs_map_served(1'b1),
      .row_ecs_map_prow  (row_ecs_map_prow),
      .row_rtab_block_ecs(1'b0),
      .ecs_col_req       (ecs_col_req),
      .ecs_col_bank      (ecs_col_bank),
      .ecs_col_row       (ecs_col_row),
      .ecs_col_col       (ecs_col_col),
      .rmw_ecs_col_gnt   (rmw_ecs_col_gnt),
      .dec_res_valid     (dec_res_valid),
      .dec_res_src       (dec_res_src),
      .dec_res_corr      (dec_res_corr),
      .dec_res_ue        (dec_res_ue),
      .ecs_ev_cw_valid   (ecs_ev_cw_valid),
      .ecs_ev_cw_corr    (ecs_ev_cw_corr),
      .ecs_ev_cw_ue      (ecs_ev_cw_ue),
      .ecs_ev_row_valid  (ecs_ev_row_valid),
      .ecs_ev_row_bank   (ecs_ev_row_bank),
      .ecs_ev_row_row    (ecs_ev_row_row),
      .ecs_ev_row_tally  (ecs_ev_row_tally),
      .ecs_ev_pass_end   (ecs_ev_pass_end),
      .ecs_pos           (ecs_pos),
      .ecs_behind        (ecs_behind),
      .ecs_active        (ecs_active)
  );

  uod_trn u_trn (
      .clk             (clk),
      .rst_n           (rst_n),
      .reg_ecs_rthr    (reg_ecs_rthr),
      .reg_trn_clear   (reg_trn_clear),
      .ecs_ev_cw_valid (ecs_ev_cw_valid),
      .ecs_ev_cw_corr  (ecs_ev_cw_corr),
      .ecs_ev_cw_ue    (ecs_ev_cw_ue),
      .ecs_ev_row_valid(ecs_ev_row_valid),
      .ecs_ev_row_bank (ecs_ev_row_bank),
      .ecs_ev_row_row  (ecs_ev_row_row),
      .ecs_ev_row_tally(ecs_ev_row_tally),
      .ecs_ev_pass_end (ecs_ev_pass_end),
      .trn_ec          (trn_ec),
      .trn_ue          (trn_ue),
      .trn_row_bank    (trn_row_bank),
      .trn_row_row     (trn_row_row),
      .trn_rowcnt      (trn_rowcnt),
      .trn_passcnt     (trn_passcnt)
  );

  task automatic fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
    if (errors >= 20) $fatal(1, "too many errors");
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // ==========================================================================
  // Planted error map
  // ==========================================================================

  // Outcome by position (1 corrected, 2 uncorrectable) and tally by row key,
  // the position without its column
  bit     [1:0] error_map                           [int];
  int           row_tally_map                       [int];
  longint       planted_corr;
  longint       planted_ue;
  bit           expect_found;
  int           expect_row_key;
  int           expect_tally;
  longint       lcg_state = 64'h2545_f491_4f6c_dd1d;

  function automatic pos_t make_pos(input int bank, input int row, input int col);
    return {UOD_ROW_W'(row), UOD_BANK_W'(bank), UOD_COL_W'(col)};
  endfunction

  function automatic bit [1:0] outcome(input pos_t pos);
    if (error_map.exists(int'(pos))) return error_map[int'(pos)];
    return 2'd0;
  endfunction

  function automatic void plant(input pos_t pos, input bit [1:0] kind);
    if (!error_map.exists(int'(pos))) error_map[int'(pos)] = kind;
  endfunction

  // A row of given size spread over the columns, every third one uncorrectable
  function automatic void plant_row(input int bank, input int row, input int count);
    for (int index = 0; index < count; index++) begin
      plant(make_pos(bank, row, (index * 7) % UOD_NUM_COLS), (index % 3 == 2) ? 2'd2 : 2'd1);
    end
  endfunction

  // Fixed-seed generator, so that every simulator plants the same map
  function automatic longint unsigned next_random();
    lcg_state = lcg_state * 64'd6364136223846793005 + 64'd1442695040888963407;
    return lcg_state;
  endfunction

  task automatic plant_map();
    longint unsigned value;
    int key;
    int tally;

    // Ends of the die
    plant('0, 2'd1);
    plant(LAST_POS, 2'd2);

    // A row at the threshold, a hot row that beats it, and a later tie
    plant_row(0, 10, ROW_THRESHOLD);
    plant_row(17, 77_777, ROW_THRESHOLD + 4);
    plant_row(3, 100_000, ROW_THRESHOLD + 4);

    for (int count = 0; count < RANDOM_ERRORS; count++) begin
      value = next_random();
      plant(pos_t'(value >> 36), (value[35:34] == 2'd0) ? 2'd2 : 2'd1);
    end

    // Expected totals and worst row, in scan order
    foreach (error_map[pos]) begin
      if (error_map[pos] == 2'd1) planted_corr++;
      else planted_ue++;
      key = pos >> UOD_COL_W;
      if (row_tally_map.exists(key)) row_tally_map[key]++;
      else row_tally_map[key] = 1;
    end

    expect_found   = 1'b0;
    expect_row_key = 0;
    expect_tally   = 0;
    foreach (row_tally_map[row]) begin
      tally = row_tally_map[row];
      if (tally >= ROW_THRESHOLD && (!expect_found || tally > expect_tally)) begin
        expect_found   = 1'b1;
        expect_row_key = row;
        expect_tally   = tally;
      end
    end

    $display("planted %0d codewords in %0d rows: %0d corrected, %0d uncorrectable",
             error_map.num(), row_tally_map.num(), planted_corr, planted_ue);
    $display("expected worst row: bank %0d row %0d tally %0d", expect_row_key % UOD_NUM_BANKS,
             expect_row_key / UOD_NUM_BANKS, expect_tally);
  endtask

  // ==========================================================================
  // Stand-ins for the neighbouring units
  // ==========================================================================

  // Slot scheduler: a go in every cycle that can take one, until the pass end
  bit go_enable = 1'b0;

  assign ref_ecs_go = go_enable && (!ecs_busy || ecs_done);

  // Lane B and the read lane grant at once
  assign ref_lb_ecs_gnt = ecs_lb_req;
  assign rmw_ecs_col_gnt = ecs_col_req;

  // Identity row mapping after a fixed wait
  int map_wait = 0;

  assign row_ecs_map_valid = ecs_map_req && (map_wait == MAP_DELAY);
  assign row_ecs_map_prow  = {1'b0, ecs_map_row};

  always @(posedge clk) begin
    if (!rst_n || row_ecs_map_valid) map_wait <= 0;
    else if (ecs_map_req) map_wait <= map_wait + 1;
  end

  // Decoder, three cycles from the read grant to the result
  logic [DEC_LAT-1:0] pipe_valid;
  logic [DEC_LAT-1:0] pipe_corr;
  logic [DEC_LAT-1:0] pipe_ue;
  bit   [        1:0] read_outcome;

  assign read_outcome  = outcome({ecs_col_row, ecs_col_bank, ecs_col_col});
  assign dec_res_valid = pipe_valid[DEC_LAT-1];
  assign dec_res_src   = UOD_SRC_ECS;
  assign dec_res_corr  = pipe_corr[DEC_LAT-1];
  assign dec_res_ue    = pipe_ue[DEC_LAT-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid <= '0;
      pipe_corr  <= '0;
      pipe_ue    <= '0;
    end else begin
      pipe_valid <= {pipe_valid[DEC_LAT-2:0], rmw_ecs_col_gnt};
      pipe_corr  <= {pipe_corr[DEC_LAT-2:0], rmw_ecs_col_gnt && read_outcome == 2'd1};
      pipe_ue    <= {pipe_ue[DEC_LAT-2:0], rmw_ecs_col_gnt && read_outcome == 2'd2};
    end
  end

  // ==========================================================================
  // Sequence and event checks
  // ==========================================================================

  longint reads = 0;
  longint events = 0;
  longint rows_seen = 0;
  longint jobs = 0;
  longint seen_corr = 0;
  longint seen_ue = 0;
  int     pass_ends = 0;
  longint pass_end_cycle = -1;
  longint next_progress = PROGRESS_STEP;
  longint cw_limit = 0;
  int     job_reads = 0;

  always @(posedge clk) begin
    pos_t         read_pos;
    bit     [1:0] expect_kind;
    longint       expect_bank;
    longint       expect_row;
    int           expect_row_tally;

    if (rst_n) begin
      // Reads in column, bank, row order from position 0
      if (rmw_ecs_col_gnt) begin
        read_pos = {ecs_col_row, ecs_col_bank, ecs_col_col};
        if (reads >= CW_PER_PASS) fail($sformatf("read of %h after the last codeword", read_pos));
        else if (longint'(read_pos) != reads)
          fail($sformatf("read of %h, expected %h", read_pos, pos_t'(reads)));
        reads++;
        job_reads++;
      end

      if (ref_lb_ecs_gnt && ecs_lb_op == UOD_AOP_ACT && ecs_lb_prow != {1'b0, ecs_col_row})
        fail($sformatf("ACT of physical row %h for logical row %h", ecs_lb_prow, ecs_col_row));

      // Every job covers one whole row
      if (ecs_done) begin
        if (job_reads != UOD_NUM_COLS)
          fail($sformatf("job %0d read %0d codewords", jobs, job_reads));
        job_reads = 0;
        jobs++;
      end

      // Accepted codewords, position and outcome
      if (ecs_ev_cw_valid) begin
        expect_kind = outcome(pos_t'(events));
        if ({ecs_ev_cw_ue, ecs_ev_cw_corr} != expect_kind)
          fail($sformatf(
               "codeword %h reported ue %b corr %b, planted %0d",
               pos_t'(events),
               ecs_ev_cw_ue,
               ecs_ev_cw_corr,
               expect_kind
               ));
        events++;
        if (ecs_pos != pos_t'(events))
          fail($sformatf("position %h after codeword %0d", ecs_pos, events));
        if (ecs_ev_cw_corr) seen_corr++;
        if (ecs_ev_cw_ue) seen_ue++;
      end

      // Row events with the planted tally
      if (ecs_ev_row_valid) begin
        expect_bank = rows_seen % longint'(UOD_NUM_BANKS);
        expect_row = rows_seen / longint'(UOD_NUM_BANKS);
        expect_row_tally = 0;
        if (row_tally_map.exists(int'(rows_seen)))
          expect_row_tally = row_tally_map[int'(rows_seen)];
        if (!ecs_ev_cw_valid || events % longint'(UOD_NUM_COLS) != 0)
          fail($sformatf("row event after codeword %0d", events));
        if (longint'(ecs_ev_row_bank) != expect_bank || longint'(ecs_ev_row_row) != expect_row)
          fail($sformatf(
               "row event for bank %0d row %0d, expected bank %0d row %0d",
               ecs_ev_row_bank,
               ecs_ev_row_row,
               expect_bank,
               expect_row
               ));
        if (int'(ecs_ev_row_tally) != expect_row_tally)
          fail($sformatf(
               "bank %0d row %0d tally %0d, planted %0d",
               ecs_ev_row_bank,
               ecs_ev_row_row,
               ecs_ev_row_tally,
               expect_row_tally
               ));
        rows_seen++;
      end

      // Pass end with the last row event and nowhere else
      if (ecs_ev_pass_end) begin
        pass_ends++;
        pass_end_cycle = cycle;
        go_enable = 1'b0;
        if (pass_ends > 1) fail("second pass end");
        if (!ecs_ev_row_valid || rows_seen != ROWS_PER_PASS)
          fail($sformatf("pass end after %0d rows", rows_seen));
      end else if (ecs_ev_row_valid && rows_seen == ROWS_PER_PASS) begin
        fail("last row event without the pass end");
      end

      if (events >= next_progress) begin
        $display("%0d codewords in %0d cycles", events, cycle);
        next_progress += PROGRESS_STEP;
      end
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    if (!$value$plusargs("cw_limit=%d", cw_limit)) cw_limit = 0;
    plant_map();

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    go_enable = 1'b1;

    // A partial run only measures the rate and is never a pass.
    if (cw_limit > 0) begin
      wait (events >= cw_limit);
      $display("METRIC ecs_full_cycles %0d", cycle);
      $display("METRIC ecs_full_codewords %0d", events);
      $display("partial run: %0d of %0d codewords, %0d errors, the pass was not completed", events,
               CW_PER_PASS, errors);
      $finish;
    end

    wait (pass_ends > 0);
    wait (!ecs_busy);
    repeat (QUIET_CYCLES) @(posedge clk);

    // Totals and the snapshot at the pass end
    if (reads != CW_PER_PASS) fail($sformatf("%0d reads in the pass", reads));
    if (events != CW_PER_PASS) fail($sformatf("%0d codewords accepted", events));
    if (rows_seen != ROWS_PER_PASS) fail($sformatf("%0d row events", rows_seen));
    if (jobs != ROWS_PER_PASS) fail($sformatf("%0d jobs", jobs));
    if (pass_ends != 1) fail($sformatf("%0d pass ends", pass_ends));
    if (seen_corr != planted_corr || seen_ue != planted_ue)
      fail($sformatf("events counted %0d corrected and %0d uncorrectable", seen_corr, seen_ue));
    if (longint'(trn_ec) != planted_corr || longint'(trn_ue) != planted_ue)
      fail($sformatf(
           "snapshot %0d corrected and %0d uncorrectable, planted %0d and %0d",
           trn_ec,
           trn_ue,
           planted_corr,
           planted_ue
           ));
    if (!expect_found) fail("no planted row reaches the threshold");
    if (int'(trn_row_bank) != expect_row_key % UOD_NUM_BANKS ||
        int'(trn_row_row) != expect_row_key / UOD_NUM_BANKS || int'(trn_rowcnt) != expect_tally)
      fail($sformatf(
           "snapshot worst row bank %0d row %0d tally %0d", trn_row_bank, trn_row_row, trn_rowcnt));
    if (trn_passcnt != 16'd1) fail($sformatf("pass counter %0d", trn_passcnt));

    $display(
        "pass end in cycle %0d: %0d corrected, %0d uncorrectable, worst bank %0d row %0d tally %0d",
        pass_end_cycle, trn_ec, trn_ue, trn_row_bank, trn_row_row, trn_rowcnt);
    $display("METRIC ecs_full_cycles %0d", pass_end_cycle);
    $display("METRIC ecs_full_codewords %0d", events);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
