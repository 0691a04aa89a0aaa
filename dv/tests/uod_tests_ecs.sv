// ============================================================================
// uod_tests_ecs.sv : error check-and-scrub and transparency registers
// ============================================================================

  // ==========================================================================
  // ECS watch on the array port
  // ==========================================================================
  // A codeword read from a row that lane B opened is an ECS read, because
  // host reads only reach rows opened on lane A and mitigation reads none.
  // Reads are listed in order with their logical key (laid out as ECS_POS)
  // and decoded outcome. A read of key 0 right after the last codeword of a
  // bank 31 row starts the next pass.
  typedef struct {
    bit [135:0] word;
    bit [127:0] data;
    bit         corr;
    bit         ue;
    longint     cycle;
  } ecs_read_t;

  bit          ecs_lb_open    [32];
  bit [17:0]   ecs_lb_row     [32];
  bit [27:0]   ecs_order      [$];
  bit [1:0]    ecs_flags      [$];
  longint      ecs_when       [$];
  int          ecs_wrap_at;
  ecs_read_t   ecs_last       [bit [28:0]];
  int          ecs_owed       [bit [28:0]];
  int          ecs_writes;
  int          ecs_errors;
  bit          ecs_rd_pending;
  bit [28:0]   ecs_rd_place;
  int          ecs_rd_index;
  bit          ecs_map_loose  [bit [21:0]];
  bit          ecs_trace;

  initial begin
    ecs_writes     = 0;
    ecs_errors     = 0;
    ecs_rd_pending = 0;
    ecs_wrap_at    = -1;
    ecs_trace      = $test$plusargs("ecs_trace");
    for (int b = 0; b < 32; b++) begin
      ecs_lb_open[b] = 0;
      ecs_lb_row[b]  = '0;
    end
  end

  // A host write to the codeword reached the array at or after the given
  // cycle, so an ECS write-back of a read made then would lose it
  function automatic bit host_write_since(bit [28:0] place, longint since);
    foreach (u_ref.recent[i])
      if (u_ref.recent[i].key == place && u_ref.recent[i].cycle + UOD_COL_WR_OFS >= since &&
          u_ref.recent[i].cycle + UOD_COL_WR_OFS < cycle)
        return 1;
    return 0;
  endfunction

  function automatic void ecs_fail(string text);
    ecs_errors++;
    check_fail(text);
  endfunction

  // Logical row held by a physical row, through the repair mirror
  function automatic bit [16:0] ecs_logical_row(bit [4:0] bank, bit [17:0] prow);
    if (!prow[UOD_PROW_SPARE]) return prow[16:0];
    if (prow[3:0] >= UOD_NUM_HARD) return u_ref.soft_row[bank][prow[3:0] - UOD_NUM_HARD];
    return u_ref.hard_row[bank][prow[3:0]];
  endfunction

  always @(posedge clk) begin
    bit [4:0]   bank;
    bit [16:0]  row;
    bit [17:0]  prow;
    bit [27:0]  key;
    bit [28:0]  place;
    ecs_read_t  result;

    if (rst_n !== 1'b1) begin
      ecs_rd_pending = 0;
      for (int b = 0; b < 32; b++) ecs_lb_open[b] = 0;
    end else begin
      // Data of last cycle's ECS read
      if (ecs_rd_pending) begin
        result.word  = arr_rd_data;
        result.cycle = cycle - UOD_ARL;
        u_ref.decode(arr_rd_data, 1'b0, result.data, result.corr, result.ue);
        ecs_last[ecs_rd_place] = result;
        if (result.corr) ecs_owed[ecs_rd_place] = 1;
        if (ecs_rd_index < ecs_flags.size()) ecs_flags[ecs_rd_index] = {result.ue, result.corr};
      end
      ecs_rd_pending = 0;

      // ECS read
      if (arr_rd_en === 1'b1 && ecs_lb_open[arr_rd_bank] && !u_ref.bist_owns_array(cycle)) begin
        bank = arr_rd_bank;
        prow = ecs_lb_row[bank];
        row  = ecs_logical_row(bank, prow);
        if (u_ref.map_row(bank, row) != prow && !ecs_map_loose.exists({bank, row}))
          ecs_fail($sformatf("ECS read of bank %0d logical row %h from physical row %h, mapped to %h", bank, row,
                             prow, u_ref.map_row(bank, row)));
        key = {row, bank, arr_rd_col};
        if (ecs_wrap_at < 0 && key == 0 && ecs_order.size() > 0 && ecs_order[ecs_order.size() - 1][10:0] == 11'h7FF)
          ecs_wrap_at = ecs_order.size();
        ecs_rd_place   = {bank, prow, arr_rd_col};
        ecs_rd_index   = ecs_order.size();
        ecs_rd_pending = 1;
        ecs_order.push_back(key);
        ecs_flags.push_back(2'b00);
        ecs_when.push_back(cycle);
      end

      // ECS write-back: only of a corrected codeword, with its corrected value
      if (arr_wr_en === 1'b1 && ecs_lb_open[arr_wr_bank] && !u_ref.bist_owns_array(cycle)) begin
        bank  = arr_wr_bank;
        place = {bank, ecs_lb_row[bank], arr_wr_col};
        ecs_writes++;
        if (!ecs_last.exists(place)) ecs_fail($sformatf("ECS write of bank %0d row %h col %0d never read", bank,
                                                        ecs_lb_row[bank], arr_wr_col));
        else if (!ecs_last[place].corr)
          ecs_fail($sformatf("ECS wrote bank %0d row %h col %0d, whose read was %s", bank, ecs_lb_row[bank],
                             arr_wr_col, ecs_last[place].ue ? "uncorrectable" : "clean"));
        else if (!ecs_owed.exists(place))
          ecs_fail($sformatf("ECS wrote bank %0d row %h col %0d twice", bank, ecs_lb_row[bank], arr_wr_col));
        else if (arr_wr_data !== u_ref.encode(ecs_last[place].data))
          ecs_fail($sformatf("ECS wrote %h to bank %0d row %h col %0d, expected %h", arr_wr_data, bank,
                             ecs_lb_row[bank], arr_wr_col, u_ref.encode(ecs_last[place].data)));
        else if (host_write_since(place, ecs_last[place].cycle))
          ecs_fail($sformatf("ECS wrote back bank %0d row %h col %0d over a host write made after its read", bank,
                             ecs_lb_row[bank], arr_wr_col));
        else u_ref.poke(bank, ecs_lb_row[bank], arr_wr_col, arr_wr_data);
        if (ecs_owed.exists(place)) ecs_owed.delete(place);
      end

      // Row state after this cycle's row operations
      if (ecs_trace && arr_b_valid === 1'b1 && arr_b_op != UOD_AOP_REF)
        $display("tb: cycle %0d lane B op %0d bank %0d row %h", cycle, arr_b_op, arr_b_bank, arr_b_prow);
      if (ecs_trace && arr_rd_en === 1'b1)
        $display("tb: cycle %0d array read bank %0d col %0d", cycle, arr_rd_bank, arr_rd_col);
      if (ecs_trace && arr_wr_en === 1'b1)
        $display("tb: cycle %0d array write bank %0d col %0d", cycle, arr_wr_bank, arr_wr_col);
      // The self-test march also opens its rows on lane B
      if (arr_b_valid === 1'b1) begin
        if (arr_b_op == UOD_AOP_ACT && !u_ref.bist_owns_array(cycle)) begin
          ecs_lb_open[arr_b_bank] = 1;
          ecs_lb_row[arr_b_bank]  = arr_b_prow;
        end else if (arr_b_op == UOD_AOP_PRE) ecs_lb_open[arr_b_bank] = 0;
      end
      if (arr_a_valid === 1'b1) begin
        if (arr_a_op == UOD_AOP_PREA) for (int b = 0; b < 32; b++) ecs_lb_open[b] = 0;
        else ecs_lb_open[arr_a_bank] = 0;
      end
    end
  end

  // ==========================================================================
  // Pass bookkeeping and expected values
  // ==========================================================================
  typedef struct {
    int        ec;
    int        ue;
    bit [21:0] row;
    int        count;
  } ecs_result_t;

  // Reads of the pass being watched, up to the start of the next pass
  function automatic int ecs_pass_reads();
    return (ecs_wrap_at < 0) ? ecs_order.size() : ecs_wrap_at;
  endfunction

  // Start watching a new pass. Reads that already belong to it (after a
  // wrap) are kept unless a preset has abandoned them.
  task automatic ecs_watch_clear(bit keep_next = 1'b1);
    int from;
    from = (keep_next && ecs_wrap_at >= 0) ? ecs_wrap_at : ecs_order.size();
    repeat (from) begin
      void'(ecs_order.pop_front());
      void'(ecs_flags.pop_front());
      void'(ecs_when.pop_front());
    end
    if (!keep_next) begin
      ecs_order.delete();
      ecs_flags.delete();
      ecs_when.delete();
    end
    ecs_wrap_at = -1;
  endtask

  // Worst row among tallies at or above the threshold, first in scan order on
  // a tie. Row keys are {row, bank}, so ascending key order is scan order.
  function automatic void ecs_worst(input int tally [bit [21:0]], input int threshold, output bit [21:0] row,
                                    output int count);
    row   = '0;
    count = 0;
    foreach (tally[key])
      if (tally[key] >= threshold && tally[key] > count) begin
        count = tally[key];
        row   = {key[4:0], key[21:5]};
      end
  endfunction

  // Expected result of a whole pass over rows 0 to rows-1, from the array
  // contents before the pass
  function automatic ecs_result_t ecs_predict(int rows, int threshold);
    ecs_result_t expected;
    int          tally [bit [21:0]];
    bit [135:0]  word;
    bit [127:0]  data;
    bit          corr;
    bit          ue;
    expected.ec = 0;
    expected.ue = 0;
    for (int r = 0; r < rows; r++)
      for (int b = 0; b < 32; b++)
        for (int c = 0; c < 64; c++) begin
          word = u_array.peek(5'(b), u_ref.map_row(5'(b), 17'(r)), 6'(c));
          u_ref.decode(word, 1'b0, data, corr, ue);
          if (corr) expected.ec++;
          if (ue) expected.ue++;
          if (corr || ue) begin
            if (!tally.exists({17'(r), 5'(b)})) tally[{17'(r), 5'(b)}] = 0;
            tally[{17'(r), 5'(b)}]++;
          end
        end
    ecs_worst(tally, threshold, expected.row, expected.count);
    return expected;
  endfunction

  // Result that the watched reads of the pass give. Reads before index first
  // were made before an ECS_CMD clear, which drops them from the counts and
  // from the tally of their row alike.
  function automatic ecs_result_t ecs_observed(int threshold, int first = 0);
    ecs_result_t seen;
    int          tally [bit [21:0]];
    seen.ec = 0;
    seen.ue = 0;
    for (int i = first; i < ecs_pass_reads(); i++) begin
      if (ecs_flags[i][0]) seen.ec++;
      if (ecs_flags[i][1]) seen.ue++;
      if (ecs_flags[i] != 0) begin
        if (!tally.exists(ecs_order[i][27:6])) tally[ecs_order[i][27:6]] = 0;
        tally[ecs_order[i][27:6]]++;
      end
    end
    ecs_worst(tally, threshold, seen.row, seen.count);
    return seen;
  endfunction

  // Every codeword from first to last visited exactly once in the pass,
  // nothing else, and every corrected codeword written back
  function automatic int ecs_check_visits(bit [27:0] first, bit [27:0] last, string where);
    int     visits [bit [27:0]];
    longint first_seen [bit [27:0]];
    longint last_seen [bit [27:0]];
    int     bad;
    bad = 0;
    for (int i = 0; i < ecs_pass_reads(); i++) begin
      if (!visits.exists(ecs_order[i])) begin
        visits[ecs_order[i]]     = 0;
        first_seen[ecs_order[i]] = ecs_when[i];
      end
      visits[ecs_order[i]]++;
      last_seen[ecs_order[i]] = ecs_when[i];
    end
    for (longint k = first; k <= last; k++) begin
      if (!visits.exists(28'(k))) begin
        bad++;
        if (bad <= 8)
          ecs_fail($sformatf("%s: bank %0d row %0d col %0d never read by ECS", where, k[10:6], k[27:11], k[5:0]));
      end else if (visits[28'(k)] != 1) begin
        bad++;
        if (bad <= 8)
          ecs_fail($sformatf("%s: bank %0d row %0d col %0d read %0d times by ECS, first in cycle %0d, last in %0d",
                             where, k[10:6], k[27:11], k[5:0], visits[28'(k)], first_seen[28'(k)],
                             last_seen[28'(k)]));
      end
    end
    foreach (visits[key])
      if (key < first || key > last) begin
        bad++;
        if (bad <= 8) ecs_fail($sformatf("%s: ECS read bank %0d row %0d col %0d outside the pass in cycle %0d", where,
                                         key[10:6], key[27:11], key[5:0], first_seen[key]));
      end
    if (ecs_owed.size() != 0) begin
      bad++;
      ecs_fail($sformatf("%s: %0d corrected codewords never written back", where, ecs_owed.size()));
    end
    if (bad == 0) $display("tb: %s: %0d codewords each read once by ECS", where, last - first + 1);
    if (ecs_wrap_at >= 0)
      $display("tb: %s: %0d reads of the next pass already made", where, ecs_order.size() - ecs_wrap_at);
    $display("tb: %s: %0d slots so far ran chunks in more than one bank", where, ecs_multi_chunk_slots);
    return bad;
  endfunction

  // Codewords of spare rows that ECS has read, so a repair test can tell that
  // the pass really moved onto a spare
  function automatic int ecs_spare_reads();
    int count;
    count = 0;
    foreach (ecs_last[place]) if (place[23]) count++;
    return count;
  endfunction

  function automatic bit ecs_was_read(bit [27:0] key);
    foreach (ecs_order[i]) if (ecs_order[i] == key) return 1;
    return 0;
  endfunction

  // Each covered bank runs at most one maintenance job in a slot, so the ECS
  // reads of one slot (from index first on) hold at most one chunk per bank.
  // A slot that moves on to the next bank is counted, not failed.
  int ecs_multi_chunk_slots;
  initial ecs_multi_chunk_slots = 0;

  function automatic void ecs_check_chunks(int first, string where);
    int runs [bit [4:0]];
    int total;
    total = 0;
    for (int i = first; i < ecs_order.size(); i++)
      if (i == first || ecs_order[i][27:6] != ecs_order[i - 1][27:6]) begin
        if (!runs.exists(ecs_order[i][10:6])) runs[ecs_order[i][10:6]] = 0;
        runs[ecs_order[i][10:6]]++;
        total++;
      end
    foreach (runs[bank])
      if (runs[bank] > 1) ecs_fail($sformatf("%s: one slot ran %0d ECS chunks in bank %0d", where, runs[bank], bank));
    if (total > 1) ecs_multi_chunk_slots++;
  endfunction

  function automatic bit [27:0] ecs_key(int row, int bank, int col);
    return {17'(row), 5'(bank), 6'(col)};
  endfunction

  // Snapshot registers read in ascending byte order
  task automatic ecs_read_snapshot(output ecs_result_t seen, output int passes);
    bit [31:0] value;
    u_host.regr_n(UOD_REG_ECS_EC, 3, value);
    seen.ec = value;
    u_host.regr_n(UOD_REG_ECS_UE, 3, value);
    seen.ue = value;
    u_host.regr_n(UOD_REG_ECS_ROW, 3, value);
    seen.row = value[21:0];
    u_host.regr_n(UOD_REG_ECS_ROWCNT, 1, value);
    seen.count = value;
    u_host.regr_n(UOD_REG_ECS_PASSCNT, 2, value);
    passes = value;
  endtask

  task automatic ecs_check_snapshot(ecs_result_t expected, int passes, string where);
    ecs_result_t seen;
    int          seen_passes;
    ecs_read_snapshot(seen, seen_passes);
    if (seen.ec != expected.ec || seen.ue != expected.ue || seen.row != expected.row ||
        seen.count != expected.count || seen_passes != passes)
      check_fail($sformatf("%s: ECS_EC %0d ECS_UE %0d ECS_ROW bank %0d row %0d ECS_ROWCNT %0d ECS_PASSCNT %0d, expected %0d %0d bank %0d row %0d %0d %0d",
             where, seen.ec, seen.ue, seen.row[21:17], seen.row[16:0], seen.count, seen_passes, expected.ec,
             expected.ue, expected.row[21:17], expected.row[16:0], expected.count, passes));
    else
      $display("tb: %s: ECS_EC %0d ECS_UE %0d worst bank %0d row %0d tally %0d, pass %0d", where, seen.ec, seen.ue,
               seen.row[21:17], seen.row[16:0], seen.count, seen_passes);
  endtask

  task automatic ecs_read_passes(output int passes);
    bit [31:0] value;
    u_host.regr_n(UOD_REG_ECS_PASSCNT, 2, value);
    passes = value;
  endtask

  // Wait until every bank's slot is over and its write-backs have landed
  task automatic ecs_wait_slots();
    longint last_end;
    last_end = 0;
    for (int b = 0; b < 32; b++) if (u_ref.slot_end[b] > last_end) last_end = u_ref.slot_end[b];
    while (cycle < last_end + 8) @(posedge clk);
    #0.2ns;
  endtask

  // REFAB slots until the pass counter moves, at most max_slots of them
  task automatic ecs_refab_pass(int max_slots, output int slots);
    int initial_count;
    int passes;
    ecs_read_passes(initial_count);
    slots  = 0;
    passes = initial_count;
    while (passes == initial_count && slots < max_slots) begin
      int first;
      if (u_ref.open_map() != 0) u_host.prea();
      first = ecs_order.size();
      u_host.ref_ab();
      slots++;
      ecs_wait_slots();
      ecs_check_chunks(first, $sformatf("REFAB %0d", slots));
      ecs_read_passes(passes);
    end
    if (passes == initial_count) check_fail($sformatf("no ECS pass end after %0d REFAB slots", slots));
    else $display("tb: ECS pass ended after %0d REFAB slots", slots);
  endtask

  // A codeword with random data, then flips at the given positions
  task automatic plant_errors(int bank, int row, int col, int first, int second);
    plant_word(5'(bank), u_ref.map_row(5'(bank), 17'(row)), 6'(col), u_ref.encode(random_data()));
    if (first >= 0) plant_flip(5'(bank), u_ref.map_row(5'(bank), 17'(row)), 6'(col), first);
    if (second >= 0) plant_flip(5'(bank), u_ref.map_row(5'(bank), 17'(row)), 6'(col), second);
  endtask

  // Two bit positions whose double error the code flags
  task automatic flagged_pair(output int first, output int second);
    do begin
      first  = $urandom % UOD_CW_W;
      second = $urandom % UOD_CW_W;
    end while (first == second || u_ref.syn_to_pos[u_ref.h_col[first] ^ u_ref.h_col[second]] >= 0);
  endtask

  task automatic plant_corrected(int bank, int row, int col);
    plant_errors(bank, row, col, $urandom % UOD_CW_W, -1);
  endtask

  task automatic plant_uncorrectable(int bank, int row, int col);
    int first;
    int second;
    flagged_pair(first, second);
    plant_errors(bank, row, col, first, second);
  endtask

  // Automatic mode over the first 2^k rows without pacing
  task automatic ecs_auto_setup(int k, int threshold);
    u_host.regw(UOD_REG_ECS_RTHR, 8'(threshold));
    u_host.regw(UOD_REG_ECS_TMODE, 8'h80 | 8'(k));
    u_host.regw(UOD_REG_ECS_CTL, {6'd0, UOD_ECS_AUTO});
    u_ref.ecs_pos_known = 0;
  endtask

  // Corrected codewords of the pass must now be clean in the array, and
  // uncorrectable ones unchanged
  task automatic ecs_check_array(bit [28:0] cells [$], bit [135:0] earlier [$], string where);
    bit [135:0] now;
    bit [127:0] data;
    bit         corr;
    bit         ue;
    for (int i = 0; i < cells.size(); i++) begin
      now = u_array.peek(cells[i][28:24], cells[i][23:6], cells[i][5:0]);
      u_ref.decode(earlier[i], 1'b0, data, corr, ue);
      if (corr && now !== u_ref.encode(data))
        check_fail($sformatf("%s: corrected codeword bank %0d row %h col %0d holds %h, expected %h", where, cells[i][28:24],
               cells[i][23:6], cells[i][5:0], now, u_ref.encode(data)));
      if (ue && now !== earlier[i])
        check_fail($sformatf("%s: uncorrectable codeword bank %0d row %h col %0d changed to %h", where, cells[i][28:24],
               cells[i][23:6], cells[i][5:0], now));
    end
  endtask

  // Array contents of every codeword of the first rows with an error
  task automatic ecs_errant_cells(int rows, output bit [28:0] cells [$], output bit [135:0] words [$]);
    bit [17:0] prow;
    cells.delete();
    words.delete();
    for (int r = 0; r < rows; r++)
      for (int b = 0; b < 32; b++) begin
        prow = u_ref.map_row(5'(b), 17'(r));
        for (int c = 0; c < 64; c++)
          if (u_ref.syndrome(u_array.peek(5'(b), prow, 6'(c))) != 0) begin
            cells.push_back({5'(b), prow, 6'(c)});
            words.push_back(u_array.peek(5'(b), prow, 6'(c)));
          end
      end
  endtask

  function automatic bit ecs_result_same(ecs_result_t seen, ecs_result_t expected);
    return seen.ec == expected.ec && seen.ue == expected.ue && seen.row == expected.row &&
           seen.count == expected.count;
  endfunction

  function automatic void ecs_result_check(ecs_result_t seen, ecs_result_t expected, string where);
    if (!ecs_result_same(seen, expected))
      check_fail($sformatf("%s: %0d corrected, %0d uncorrectable, worst bank %0d row %0d tally %0d; expected %0d %0d bank %0d row %0d tally %0d",
             where, seen.ec, seen.ue, seen.row[21:17], seen.row[16:0], seen.count, expected.ec, expected.ue,
             expected.row[21:17], expected.row[16:0], expected.count));
  endfunction

  // --------------------------------------------------------------------------
  // Automatic pass with planted errors (the requirement's example)
  // --------------------------------------------------------------------------
  task automatic test_ecs_auto_example();
    localparam int K    = 1;
    localparam int ROWS = 1 << K;
    localparam int RTHR = 4;
    ecs_result_t expected;
    ecs_result_t zero;
    bit [28:0]   cells [$];
    bit [135:0]  words [$];
    int          slots;

    start_block(2);
    zero = '{0, 0, '0, 0};
    ecs_check_snapshot(zero, 0, "before any pass");

    // Tie at six between row 0 bank 25 and row 1 bank 2: scan order takes
    // row 0 bank 25, where the lower bank would take row 1 bank 2
    for (int c = 0; c < 5; c++) plant_corrected(25, 0, 3 * c);
    plant_uncorrectable(25, 0, 63);
    for (int c = 0; c < 4; c++) plant_corrected(2, 1, 10 + c);
    plant_uncorrectable(2, 1, 0);
    plant_uncorrectable(2, 1, 40);
    // Below the threshold, at the threshold, and check-bit errors
    for (int c = 0; c < 3; c++) plant_corrected(3, 0, 20 + c);
    for (int c = 0; c < 4; c++) plant_errors(31, 1, c, 128 + c, -1);
    plant_corrected(0, 0, 0);
    plant_corrected(31, 1, 63);

    expected = ecs_predict(ROWS, RTHR);
    if (expected.ec != 18 || expected.ue != 3 || expected.row != {5'd25, 17'd0} || expected.count != 6)
      check_fail($sformatf("planted counts give %0d %0d bank %0d row %0d tally %0d, expected 18 3 bank 25 row 0 tally 6",
             expected.ec, expected.ue, expected.row[21:17], expected.row[16:0], expected.count));
    ecs_errant_cells(ROWS, cells, words);

    ecs_auto_setup(K, RTHR);
    ecs_watch_clear();
    ecs_refab_pass(8 * ROWS * 32, slots);
    ecs_check_snapshot(expected, 1, "first pass");
    ecs_result_check(ecs_observed(RTHR), expected, "first pass, reads seen at the array");
    void'(ecs_check_visits(ecs_key(0, 0, 0), ecs_key(ROWS - 1, 31, 63), "first pass"));
    ecs_check_array(cells, words, "first pass");

    // Second pass: the corrected codewords were scrubbed, the others remain
    expected = ecs_predict(ROWS, RTHR);
    if (expected.ec != 0 || expected.ue != 3) check_fail($sformatf("array after the first pass gives %0d corrected, %0d uncorrectable",
                                                     expected.ec, expected.ue));
    ecs_watch_clear();
    ecs_refab_pass(8 * ROWS * 32, slots);
    ecs_check_snapshot(expected, 2, "second pass");
    void'(ecs_check_visits(ecs_key(0, 0, 0), ecs_key(ROWS - 1, 31, 63), "second pass"));
    u_host.regw(UOD_REG_ECS_CTL, {6'd0, UOD_ECS_OFF});
    if (ecs_errors != 0) check_fail($sformatf("%0d ECS watch errors", ecs_errors));
  endtask

  // --------------------------------------------------------------------------
  // Flip, masked write, read, then a clean pass (the requirement's example)
  // --------------------------------------------------------------------------
  task automatic test_ecs_wrm_example();
    localparam int K = 0;
    bit [127:0]  base;
    bit [127:0]  fresh;
    bit [127:0]  value;
    bit [15:0]   mask;
    bit          corr;
    bit          ue;
    ecs_result_t expected;
    int          slots;

    start_block(2);
    base  = random_data();
    fresh = random_data();
    mask  = 16'hF0F0;
    u_host.act(3'd2, 2'd1, 17'd0);
    u_host.wr(3'd2, 2'd1, 6'd17, base);
    u_host.drain();
    plant_flip(5'd9, 18'd0, 6'd17, 77);
    u_host.wrm(3'd2, 2'd1, 6'd17, fresh, mask);
    u_host.drain();
    u_host.rd_wait(3'd2, 2'd1, 6'd17, value, corr, ue);
    if (value != merge(base, fresh, mask) || corr || ue)
      check_fail($sformatf("read after the masked write %h corr %b ue %b, expected %h clean", value, corr, ue,
             merge(base, fresh, mask)));
    u_host.pre(3'd2, 2'd1);

    // A second flip elsewhere, so the pass must count something
    plant_corrected(9, 0, 18);
    expected = ecs_predict(1 << K, 1);
    if (expected.ec != 1 || expected.ue != 0 || expected.row != {5'd9, 17'd0} || expected.count != 1)
      check_fail($sformatf("array before the pass gives %0d corrected, %0d uncorrectable", expected.ec, expected.ue));

    ecs_auto_setup(K, 1);
    ecs_watch_clear();
    ecs_refab_pass(8 * 32, slots);
    ecs_check_snapshot(expected, 1, "pass after the masked write");
    void'(ecs_check_visits(ecs_key(0, 0, 0), ecs_key(0, 31, 63), "pass after the masked write"));
    if (ecs_last.exists({5'd9, 18'd0, 6'd17}) && (ecs_last[{5'd9, 18'd0, 6'd17}].corr || ecs_last[{5'd9, 18'd0, 6'd17}].ue))
      check_fail("ECS found the masked-write codeword in error");
    if (ecs_errors != 0) check_fail($sformatf("%0d ECS watch errors", ecs_errors));
    u_host.regw(UOD_REG_ECS_CTL, {6'd0, UOD_ECS_OFF});
  endtask

  // --------------------------------------------------------------------------
  // Manual mode: one codeword per ECSM, three passes, clear (DR-7), and a
  // multi-byte register latched across a pass end
  // --------------------------------------------------------------------------
  // One ECSM, which must check exactly the codeword at key. The next key is
  // the one after the last codeword checked, so one fault is reported once.
  task automatic ecs_manual_one(input bit [27:0] key, output bit [27:0] next_key);
    int         earlier;
    bit [17:0]  prow;
    bit [135:0] old_word;
    bit [127:0] data;
    bit         corr;
    bit         ue;
    prow     = u_ref.map_row(key[10:6], key[27:11]);
    old_word = u_array.peek(key[10:6], prow, key[5:0]);
    earlier  = ecs_order.size();
    u_host.ecs_manual();
    ecs_wait_slots();
    next_key = key + 1;
    if (ecs_order.size() == earlier) begin
      check_fail($sformatf("ECSM at bank %0d row %0d col %0d checked no codeword", key[10:6], key[27:11], key[5:0]));
      next_key = key;
      return;
    end
    next_key = ecs_order[ecs_order.size() - 1] + 1;
    if (ecs_order.size() != earlier + 1)
      check_fail($sformatf("ECSM at bank %0d row %0d col %0d checked %0d codewords, expected 1 (last bank %0d row %0d col %0d)",
                          key[10:6], key[27:11], key[5:0], ecs_order.size() - earlier,
                          ecs_order[ecs_order.size() - 1][10:6], ecs_order[ecs_order.size() - 1][27:11],
                          ecs_order[ecs_order.size() - 1][5:0]));
    if (ecs_order[earlier] != key)
      check_fail($sformatf("ECSM checked bank %0d row %0d col %0d, expected bank %0d row %0d col %0d",
                          ecs_order[earlier][10:6], ecs_order[earlier][27:11], ecs_order[earlier][5:0], key[10:6],
                          key[27:11], key[5:0]));
    u_ref.decode(old_word, 1'b0, data, corr, ue);
    if (corr && u_array.peek(key[10:6], prow, key[5:0]) !== u_ref.encode(data))
      check_fail($sformatf("ECSM left corrected codeword bank %0d col %0d unscrubbed", key[10:6], key[5:0]));
    if (!corr && u_array.peek(key[10:6], prow, key[5:0]) !== old_word)
      check_fail($sformatf("ECSM changed %s codeword bank %0d col %0d", ue ? "uncorrectable" : "clean", key[10:6],
                          key[5:0]));
  endtask

  // ECSMs from first up to and including last
  task automatic ecs_manual_range(bit [27:0] first, bit [27:0] last);
    bit [27:0] key;
    int        count;
    key   = first;
    count = 0;
    while (!ecs_was_read(last) && count < 4096) begin
      ecs_manual_one(key, key);
      count++;
    end
  endtask

  task automatic ecs_preset(bit [27:0] key);
    u_host.regw_n(UOD_REG_ECS_POS, 4, {4'd0, key});
    u_ref.ecs_pos_known = 0;
  endtask

  task automatic test_ecs_manual();
    localparam int RTHR = 2;
    ecs_result_t expected;
    ecs_result_t zero;
    bit [27:0]   key;
    bit [31:0]   value;
    bit [7:0]    old_byte2;
    bit [7:0]    trains [$];
    int          torn;
    longint      last_row_cmd;

    start_block(2);
    zero = '{0, 0, '0, 0};
    u_host.regw(UOD_REG_ECS_RTHR, 8'(RTHR));
    u_host.regw(UOD_REG_ECS_TMODE, 8'h80);
    u_host.regw(UOD_REG_ECS_CTL, {6'd0, UOD_ECS_MANUAL});

    // Pass A from bank 31 column 40 of row 0
    plant_corrected(31, 0, 41);
    plant_corrected(31, 0, 45);
    plant_uncorrectable(31, 0, 50);
    ecs_preset(ecs_key(0, 31, 40));
    ecs_watch_clear(1'b0);
    expected = '{2, 1, {5'd31, 17'd0}, 3};
    ecs_manual_range(ecs_key(0, 31, 40), ecs_key(0, 31, 63));
    ecs_check_snapshot(expected, 1, "manual pass A");
    ecs_result_check(ecs_observed(RTHR), expected, "manual pass A, reads seen at the array");
    void'(ecs_check_visits(ecs_key(0, 31, 40), ecs_key(0, 31, 63), "manual pass A"));

    // Pass B from bank 30 column 56, worst row in bank 30
    plant_corrected(30, 0, 57);
    plant_corrected(30, 0, 58);
    plant_corrected(30, 0, 60);
    plant_uncorrectable(30, 0, 62);
    plant_corrected(31, 0, 3);
    plant_corrected(31, 0, 10);
    ecs_preset(ecs_key(0, 30, 56));
    ecs_watch_clear(1'b0);
    expected = '{5, 2, {5'd30, 17'd0}, 4};
    ecs_manual_range(ecs_key(0, 30, 56), ecs_key(0, 31, 62));

    // The last ECSM ends the pass while the top byte of ECS_ROW is read
    // every cycle from the latch taken before it
    u_host.regr(UOD_REG_ECS_ROW, old_byte2);
    trains.delete();
    last_row_cmd = u_host.row_cycle;
    fork
      ecs_manual_one(ecs_key(0, 31, 63), key);
      begin
        bit [7:0] byte2;
        while (u_host.row_cycle == last_row_cmd || cycle <= u_host.row_cycle + UOD_TECSM_MIN + 8) begin
          u_host.regr(UOD_REG_ECS_ROW + 8'd2, byte2);
          trains.push_back(byte2);
        end
      end
      begin
        bit [7:0] byte2;
        @(posedge clk);
        while (u_host.row_cycle == last_row_cmd || cycle <= u_host.row_cycle + UOD_TECSM_MIN + 8) begin
          u_host.regr(UOD_REG_ECS_ROW + 8'd2, byte2);
          trains.push_back(byte2);
        end
      end
    join
    torn = 0;
    foreach (trains[i]) if (trains[i] != {2'b0, 5'd31, 1'b0}) torn++;
    if (torn != 0)
      check_fail($sformatf("%0d of %0d reads of ECS_ROW byte 2 across the pass end left the latch (bank 31 expected)", torn,
             trains.size()));
    else $display("tb: %0d reads of ECS_ROW byte 2 across the pass end held the latched value", trains.size());
    ecs_check_snapshot(expected, 2, "manual pass B");
    ecs_result_check(ecs_observed(RTHR), expected, "manual pass B, reads seen at the array");
    void'(ecs_check_visits(ecs_key(0, 30, 56), ecs_key(0, 31, 63), "manual pass B"));

    // Pass C, clean: the pass counter keeps counting while the rest restarts
    ecs_preset(ecs_key(0, 31, 60));
    ecs_watch_clear(1'b0);
    ecs_manual_range(ecs_key(0, 31, 60), ecs_key(0, 31, 63));
    ecs_check_snapshot(zero, 3, "manual pass C");
    void'(ecs_check_visits(ecs_key(0, 31, 60), ecs_key(0, 31, 63), "manual pass C"));

    // Clear zeroes the snapshot and the pass counter
    u_host.regw(UOD_REG_ECS_CMD, 8'h01);
    repeat (4) @(posedge clk);
    ecs_check_snapshot(zero, 0, "after the clear");

    // Counting restarts from zero
    plant_uncorrectable(31, 0, 62);
    plant_uncorrectable(31, 0, 63);
    ecs_preset(ecs_key(0, 31, 62));
    ecs_watch_clear(1'b0);
    ecs_manual_range(ecs_key(0, 31, 62), ecs_key(0, 31, 63));
    expected = '{0, 2, {5'd31, 17'd0}, 2};
    ecs_check_snapshot(expected, 1, "first pass after the clear");
    u_host.regr_n(UOD_REG_ECS_POS, 4, value);
    if (value[27:0] != 0) check_fail($sformatf("ECS_POS %h after the pass end, expected 0", value));
    if (ecs_errors != 0) check_fail($sformatf("%0d ECS watch errors", ecs_errors));
    u_host.regw(UOD_REG_ECS_CTL, {6'd0, UOD_ECS_OFF});
  endtask

  // --------------------------------------------------------------------------
  // Each codeword once per pass despite slot ends, mitigation in the ECS
  // bank and a soft repair in the middle of a row
  // --------------------------------------------------------------------------
  task automatic test_ecs_visit_once();
    localparam int K         = 2;
    localparam int ROWS      = 1 << K;
    localparam int THRESHOLD = 16;
    localparam int AGGRESSOR = 40;
    bit [31:0]   position;
    bit [31:0]   pending;
    int          slots;
    int          passes;
    int          split_rows;
    int          mitigations;
    int          repaired;
    bit [4:0]    repair_bank;
    bit [16:0]   repair_row;
    bit [21:0]   row_slot [bit [21:0]];
    bit [21:0]   key;
    ecs_result_t expected;

    start_block(2);
    set_threshold(THRESHOLD, 1'b0);
    u_host.backoff_enable = 0;
    for (int i = 0; i < 12; i++) plant_corrected($urandom % 32, $urandom % ROWS, $urandom % 64);
    for (int i = 0; i < 4; i++) plant_uncorrectable($urandom % 32, $urandom % ROWS, $urandom % 64);
    ecs_auto_setup(K, 1);
    ecs_watch_clear();

    slots       = 0;
    split_rows  = 0;
    mitigations = 0;
    repaired    = 0;
    ecs_read_passes(passes);
    while (passes == 0 && slots < 40 * ROWS * 32) begin
      int earlier;
      earlier = ecs_order.size();
      u_host.regr_n(UOD_REG_ECS_POS, 4, position);

      // Hammer a row of the ECS bank to T, so the next slot mitigates there
      if (slots % 23 == 5) begin
        bit [2:0] bg;
        bit [1:0] ba;
        bg = position[10:8];
        ba = position[7:6];
        for (int a = 0; a < THRESHOLD; a++) begin
          u_host.act(bg, ba, 17'(AGGRESSOR));
          repeat (13) @(posedge clk);
          #0.2ns;
          u_host.pre(bg, ba);
        end
        repeat (20) @(posedge clk);
        u_host.regr_n(UOD_REG_MIT_PEND, 4, pending);
        if (pending[position[10:6]]) mitigations++;
        else check_fail($sformatf("bank %0d not pending after %0d ACTs at T %0d", position[10:6], THRESHOLD, THRESHOLD));
      end

      // Soft repair of the row ECS is in, when it has started it
      if (repaired < 2 && slots > 10 && position[5:0] != 0) begin
        repair_bank = position[10:6];
        repair_row  = position[27:11];
        u_host.regw(UOD_REG_RPR_BANK, {3'd0, repair_bank});
        u_host.regw_n(UOD_REG_SPPR_ROW, 3, {15'd0, repair_row});
        plant_corrected(repair_bank, repair_row, 63);
        repeat (8) @(posedge clk);
        $display("tb: bank %0d row %0d repaired at column %0d of the ECS pass", repair_bank, repair_row,
                 position[5:0]);
        repaired++;
      end

      if (u_ref.open_map() != 0) u_host.prea();
      u_host.ref_ab();
      slots++;
      ecs_wait_slots();
      ecs_check_chunks(earlier, $sformatf("REFAB %0d", slots));
      for (int i = earlier; i < ecs_order.size(); i++) begin
        key = ecs_order[i][27:6];
        if (row_slot.exists(key) && row_slot[key] != 22'(slots)) split_rows++;
        row_slot[key] = 22'(slots);
      end
      ecs_read_passes(passes);
    end
    if (passes != 1) check_fail($sformatf("no ECS pass end after %0d REFAB slots", slots));
    $display("tb: pass in %0d slots, %0d rows split across slots, %0d mitigations in the ECS bank, %0d repairs",
             slots, split_rows, mitigations, repaired);
    if (split_rows == 0) check_fail("no row was split across slots, the slot-end case was not exercised");
    if (ecs_spare_reads() == 0) check_fail("ECS read no spare row, the repair case was not exercised");
    void'(ecs_check_visits(ecs_key(0, 0, 0), ecs_key(ROWS - 1, 31, 63), "pass with preemption and repair"));
    expected = ecs_observed(1);
    ecs_check_snapshot(expected, 1, "pass with preemption and repair");
    if (ecs_errors != 0) check_fail($sformatf("%0d ECS watch errors", ecs_errors));
    u_host.regw(UOD_REG_ECS_CTL, {6'd0, UOD_ECS_OFF});
  endtask

  // --------------------------------------------------------------------------
  // REFSB-only host with column traffic to other banks (DR-5)
  // --------------------------------------------------------------------------
  // REFSB slots in turn on ba 0 to 3 until the pass counter moves, with
  // column commands to the banks outside each slot for its whole length and
  // every bank open on the host row between slots. The traffic is x4 reads
  // and writes when x4 is set.
  task automatic ecs_refsb_pass(int host_row, int max_slots, bit x4, output int slots, output int host_cols);
    int passes;
    int mark;

    slots     = 0;
    host_cols = 0;
    ecs_read_passes(passes);
    while (passes == 0 && slots < max_slots) begin
      bit [1:0] ba;
      longint   slot_end;
      ba = 2'(slots % 4);
      for (int g = 0; g < 8; g++) if (u_ref.bank_open[g * 4 + ba]) u_host.pre(3'(g), ba);
      mark = ecs_order.size();
      u_host.ref_sb(ba);
      slot_end = u_ref.slot_end[ba];
      while (cycle < slot_end) begin
        int bank;
        do bank = $urandom % 32; while (bank % 4 == ba);
        if (x4) x4_slot_column(bank);
        else if ($urandom % 2) u_host.rd(3'(bank / 4), 2'(bank % 4), 6'($urandom));
        else u_host.wr(3'(bank / 4), 2'(bank % 4), 6'($urandom), random_data());
        host_cols++;
      end
      ecs_wait_slots();
      ecs_check_chunks(mark, $sformatf("REFSB %0d", slots));
      for (int g = 0; g < 8; g++) u_host.act(3'(g), ba, 17'(host_row));
      slots++;
      ecs_read_passes(passes);
    end
    $display("tb: REFSB-only pass in %0d slots with %0d host column commands", slots, host_cols);
    if (passes != 1) check_fail($sformatf("no ECS pass end after %0d REFSB slots", slots));
  endtask

  task automatic test_ecs_refsb_only();
    localparam int K       = 0;
    localparam int HOSTROW = 8;
    ecs_result_t expected;
    int          slots;
    int          host_cols;

    start_block(2);
    for (int i = 0; i < 10; i++) plant_corrected($urandom % 32, 0, $urandom % 64);
    plant_uncorrectable(17, 0, 5);
    expected = ecs_predict(1 << K, 1);
    for (int b = 0; b < 32; b++) u_host.act(3'(b / 4), 2'(b % 4), 17'(HOSTROW));
    ecs_auto_setup(K, 1);
    ecs_watch_clear();
    ecs_refsb_pass(HOSTROW, 600, 1'b0, slots, host_cols);
    void'(ecs_check_visits(ecs_key(0, 0, 0), ecs_key(0, 31, 63), "REFSB-only pass"));
    ecs_check_snapshot(expected, 1, "REFSB-only pass");
    if (ecs_errors != 0) check_fail($sformatf("%0d ECS watch errors", ecs_errors));
    u_host.prea();
    u_host.regw(UOD_REG_ECS_CTL, {6'd0, UOD_ECS_OFF});
  endtask

  // --------------------------------------------------------------------------
  // ECS in a burst of pulled-in REFABs
  // --------------------------------------------------------------------------
  task automatic test_ecs_pullin_burst();
    localparam int K             = 0;
    localparam int REFI_LONG = 65535;
    ecs_result_t expected;
    int          slots;
    int          passes;
    int          refs;
    int          mark;
    bit [7:0]    credit;
    longint      start;

    start_block(2);
    for (int i = 0; i < 6; i++) plant_corrected($urandom % 32, 0, $urandom % 64);
    plant_uncorrectable(0, 0, 1);
    expected = ecs_predict(1 << K, 1);
    ecs_auto_setup(K, 1);
    ecs_watch_clear();

    // Four REFABs back to back, each at the earliest legal cycle. The credit
    // starts at 0 because the refresh interval has not yet elapsed.
    slots = 0;
    ecs_read_passes(passes);
    while (passes == 0 && slots < 200) begin
      mark  = ecs_order.size();
      start = cycle;
      u_host.ref_ab();
      slots++;
      ecs_wait_slots();
      refs = 0;
      for (int i = 0; i < u_array.lane_b_cycle.size(); i++)
        if (u_array.lane_b_cycle[i] >= start && u_array.lane_b_op[i] == UOD_AOP_REF) refs++;
      // Refresh counts hold only before the first refresh interval ends
      if (cycle < REFI_LONG && slots <= 5 && refs != 32) check_fail($sformatf("REFAB %0d of the burst refreshed %0d banks, expected 32", slots, refs));
      if (cycle < REFI_LONG && slots > 5 && refs != 0) check_fail($sformatf("REFAB %0d at credit -5 refreshed %0d banks, expected none", slots, refs));
      if (ecs_order.size() == mark) check_fail($sformatf("REFAB %0d of the burst ran no ECS chunk", slots));
      ecs_check_chunks(mark, $sformatf("REFAB %0d", slots));
      if (slots == 4) begin
        u_host.regw(UOD_REG_REF_SEL, 8'd0);
        u_host.regr(UOD_REG_REF_CREDIT, credit);
        if (credit != 8'hFC) check_fail($sformatf("REF_CREDIT %h after four pulled-in REFABs, expected -4", credit));
        u_host.regw(UOD_REG_REF_SEL, 8'd31);
        u_host.regr(UOD_REG_REF_CREDIT, credit);
        if (credit != 8'hFC) check_fail($sformatf("REF_CREDIT of bank 31 %h after four pulled-in REFABs, expected -4", credit));
        $display("tb: %0d codewords scrubbed in the four pulled-in REFABs", ecs_order.size());
      end
      ecs_read_passes(passes);
    end
    if (passes != 1) check_fail($sformatf("no ECS pass end after %0d REFAB slots", slots));
    void'(ecs_check_visits(ecs_key(0, 0, 0), ecs_key(0, 31, 63), "pass in pulled-in REFABs"));
    ecs_check_snapshot(expected, 1, "pass in pulled-in REFABs");
    if (ecs_errors != 0) check_fail($sformatf("%0d ECS watch errors", ecs_errors));
    u_host.regw(UOD_REG_ECS_CTL, {6'd0, UOD_ECS_OFF});
  endtask

  // --------------------------------------------------------------------------
  // WRM after a WR with check-bit override or injection to the same
  // codeword, at gaps 1 to 8, then reads and an ECS pass
  // --------------------------------------------------------------------------
  typedef enum int {
    MODE_OVERRIDE,
    MODE_ONE_BIT,
    MODE_TWO_FLAGGED,
    MODE_TWO_MISCORRECTED
  } wrm_mode_e;

  typedef struct {
    wrm_mode_e  mode;
    int         gap;
    bit [4:0]   bank;
    bit [5:0]   col;
    bit [135:0] word;
  } wrm_mode_case_t;

  // Mask bit of the byte holding a data bit, none for a check bit or -1
  function automatic bit [15:0] keep_byte(int position);
    return (position >= 0 && position < UOD_DATA_W) ? 16'(1) << (position / 8) : 16'd0;
  endfunction

  // Data bits of a codeword bit pattern
  function automatic bit [127:0] data_flips(int first, int second);
    bit [127:0] flips;
    flips = '0;
    if (first >= 0 && first < UOD_DATA_W) flips[first] = 1'b1;
    if (second >= 0 && second < UOD_DATA_W) flips[second] = 1'b1;
    return flips;
  endfunction

  // One WR in the test mode and one WRM at the gap. Returns the codeword
  // that the specification gives for the array after both.
  task automatic wrm_mode_pair(wrm_mode_e mode, int gap, bit [4:0] bank, bit [5:0] col, output bit [135:0] word);
    bit [127:0] first_data;
    bit [127:0] second_data;
    bit [127:0] old_data;
    bit [15:0]  mask;
    bit [7:0]   check;
    bit [7:0]   control;
    int         first;
    int         second;
    int         alias_bit;
    bit         poison;
    longint     first_cycle;

    first_data  = random_data();
    second_data = ~first_data;
    first       = -1;
    second      = -1;
    alias_bit   = -1;
    case (mode)
      MODE_OVERRIDE: begin
        // A check byte that reads as a single error at a kept data bit
        alias_bit = $urandom % UOD_DATA_W;
        check     = u_ref.check_bits(first_data) ^ u_ref.h_col[alias_bit];
        control   = 8'h02;
      end
      MODE_ONE_BIT: begin
        first   = $urandom % UOD_CW_W;
        control = 8'h04;
      end
      MODE_TWO_FLAGGED: begin
        flagged_pair(first, second);
        control = 8'h0C;
      end
      default: begin
        do begin
          first     = $urandom % UOD_DATA_W;
          second    = $urandom % UOD_DATA_W;
          alias_bit = (first == second) ? -1 : u_ref.syn_to_pos[u_ref.h_col[first] ^ u_ref.h_col[second]];
        end while (alias_bit < 0 || alias_bit >= UOD_DATA_W);
        control = 8'h0C;
      end
    endcase

    // Keep the bytes that an error touches and replace at least one other
    mask = keep_byte(first) | keep_byte(second) | keep_byte(alias_bit) | (16'($urandom) & 16'($urandom));
    if (mask == 16'hFFFF) mask = keep_byte(first) | keep_byte(second) | keep_byte(alias_bit);
    if (mask == 16'h0000) mask = 16'h0001;

    if (mode == MODE_OVERRIDE) u_host.regw(UOD_REG_ECC_CHK, check);
    if (first >= 0) u_host.regw(UOD_REG_ECC_POS0, 8'(first));
    if (second >= 0) u_host.regw(UOD_REG_ECC_POS1, 8'(second));
    u_host.regw(UOD_REG_ECC_CTL, control);
    repeat (4) @(posedge clk);
    #0.2ns;

    u_host.wr(3'(bank / 4), 2'(bank % 4), col, first_data);
    first_cycle = u_host.last_cycle;
    goto_cycle(first_cycle + gap);
    u_host.wrm(3'(bank / 4), 2'(bank % 4), col, second_data, mask);
    if (u_host.last_cycle != first_cycle + gap)
      check_fail($sformatf("WRM issued %0d cycles after the WR, intended %0d", u_host.last_cycle - first_cycle, gap));
    u_host.drain();
    u_host.regr(UOD_REG_ECC_CTL, control);
    if (control[UOD_ECC_CTL_INJ_ARM]) check_fail("injection still armed after the injected write");
    u_host.regw(UOD_REG_ECC_CTL, 8'h00);

    // Old data of the WRM: the WR's data within four cycles, else the array
    // word as decoded. A flagged pair is uncorrectable, and the WRM keeps a
    // byte, so it poisons the codeword.
    old_data = first_data;
    poison   = 0;
    if (gap > UOD_COL_WR_OFS - UOD_COL_RD_OFS)
      case (mode)
        MODE_OVERRIDE:         old_data = first_data ^ data_flips(alias_bit, -1);
        MODE_ONE_BIT:          old_data = first_data;
        MODE_TWO_FLAGGED: begin
          old_data = first_data ^ data_flips(first, second);
          poison   = 1;
        end
        default:               old_data = first_data ^ data_flips(first, second) ^ data_flips(alias_bit, -1);
      endcase
    word = u_ref.encode(merge(old_data, second_data, mask));
    if (poison) word[135:128] ^= UOD_POISON_SYN;
    if (mode == MODE_OVERRIDE) word[135:128] = check;

    if (u_array.peek(bank, 18'd0, col) !== word)
      check_fail($sformatf("mode %s gap %0d mask %h: array holds %h, expected %h", mode.name(), gap, mask,
             u_array.peek(bank, 18'd0, col), word));
  endtask

  // A read of the codeword against the decoder outcome of the given word
  task automatic wrm_mode_read(wrm_mode_case_t item, bit [135:0] word, string where);
    bit [127:0] value;
    bit [127:0] data;
    bit         corr;
    bit         ue;
    bit         exp_corr;
    bit         exp_ue;
    u_ref.decode(word, 1'b0, data, exp_corr, exp_ue);
    u_host.rd_wait(3'(item.bank / 4), 2'(item.bank % 4), item.col, value, corr, ue);
    if (value != data || corr != exp_corr || ue != exp_ue)
      check_fail($sformatf("%s: mode %s gap %0d: read %h corr %b ue %b, expected %h corr %b ue %b", where,
             item.mode.name(), item.gap, value, corr, ue, data, exp_corr, exp_ue));
  endtask

  task automatic test_wrm_test_modes();
    wrm_mode_case_t cases [$];
    wrm_mode_case_t item;
    ecs_result_t    expected;
    bit [28:0]      cells [$];
    bit [135:0]     words [$];
    bit [127:0]     data;
    bit             corr;
    bit             ue;
    int             own_ec;
    int             own_ue;
    int             slots;

    start_block(2);
    write_minima_floor();
    for (int m = 0; m < 4; m++) u_host.act(3'(2 * m + 1), 2'(m), 17'd0);

    // Every mode at gaps 1 to 8, twice, in row 0 of one bank per mode
    for (int m = 0; m < 4; m++)
      for (int rep = 0; rep < 2; rep++)
        for (int gap = 1; gap <= 8; gap++) begin
          item.mode = wrm_mode_e'(m);
          item.gap  = gap;
          item.bank = 5'(4 * (2 * m + 1) + m);
          item.col  = 6'(8 * rep + gap - 1);
          wrm_mode_pair(item.mode, gap, item.bank, item.col, item.word);
          wrm_mode_read(item, item.word, "read after the WRM");
          cases.push_back(item);
        end
    u_host.prea();

    // ECS finds each codeword as the decoder outcome of its word
    own_ec = 0;
    own_ue = 0;
    foreach (cases[i]) begin
      u_ref.decode(cases[i].word, 1'b0, data, corr, ue);
      own_ec += corr;
      own_ue += ue;
    end
    if (compare_array() != 0) check_fail("the array differs from the model before the ECS pass");
    expected = ecs_predict(1, 1);
    if (expected.ec != own_ec || expected.ue != own_ue)
      check_fail($sformatf("row 0 holds %0d corrected and %0d uncorrectable codewords, the cases give %0d and %0d",
             expected.ec, expected.ue, own_ec, own_ue));
    $display("tb: before the pass %0d corrected and %0d uncorrectable codewords", own_ec, own_ue);
    ecs_errant_cells(1, cells, words);
    ecs_auto_setup(0, 1);
    ecs_watch_clear();
    ecs_refab_pass(8 * 32, slots);
    ecs_check_snapshot(expected, 1, "pass after the masked writes");
    void'(ecs_check_visits(ecs_key(0, 0, 0), ecs_key(0, 31, 63), "pass after the masked writes"));
    ecs_check_array(cells, words, "pass after the masked writes");
    foreach (cases[i]) begin
      bit [28:0] place;
      place = {cases[i].bank, 18'd0, cases[i].col};
      u_ref.decode(cases[i].word, 1'b0, data, corr, ue);
      if (!ecs_last.exists(place)) check_fail($sformatf("ECS never read mode %s gap %0d", cases[i].mode.name(), cases[i].gap));
      else if (ecs_last[place].corr != corr || ecs_last[place].ue != ue)
        check_fail($sformatf("ECS read mode %s gap %0d with corr %b ue %b, expected %b %b", cases[i].mode.name(),
               cases[i].gap, ecs_last[place].corr, ecs_last[place].ue, corr, ue));
    end
    u_host.regw(UOD_REG_ECS_CTL, {6'd0, UOD_ECS_OFF});
    ecs_wait_slots();

    // After the pass a corrected codeword reads clean with the corrected
    // data, and an uncorrectable one is unchanged
    for (int m = 0; m < 4; m++) u_host.act(3'(2 * m + 1), 2'(m), 17'd0);
    foreach (cases[i]) begin
      bit [135:0] after;
      u_ref.decode(cases[i].word, 1'b0, data, corr, ue);
      after = corr ? u_ref.encode(data) : cases[i].word;
      wrm_mode_read(cases[i], after, "read after the ECS pass");
    end
    u_host.prea();
    if (ecs_errors != 0) check_fail($sformatf("%0d ECS watch errors", ecs_errors));
  endtask
