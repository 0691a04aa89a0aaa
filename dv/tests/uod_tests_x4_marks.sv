// ============================================================================
// uod_tests_x4_marks.sv : double errors against half marks and the fill
// ============================================================================

  // ==========================================================================
  // Common steps
  // ==========================================================================
  // Random data whose halves each differ from the fill in two or more bits
  function automatic bit [127:0] far_data();
    bit [127:0] data;
    do data = random_data();
    while ($countones(data[63:0] ^ UOD_HALF_FILL) < 2 || $countones(data[127:64] ^ UOD_HALF_FILL) < 2);
    return data;
  endfunction

  // Data bits of half h among the given codeword bits, -1 standing for none
  function automatic bit hits_half(bit half, int first, int second, int third);
    int bits [3];
    bits = '{first, second, third};
    foreach (bits[i]) if (bits[i] >= 64 * half && bits[i] < 64 * half + 64) return 1;
    return 0;
  endfunction

  // Clean codeword planted, then the pair flipped in the array model
  function automatic void plant_pair(int bank, int row, int codeword, bit [127:0] data, int first, int second);
    plant_word(5'(bank), 18'(row), 6'(codeword), u_ref.encode(data));
    plant_flip(5'(bank), 18'(row), 6'(codeword), first);
    plant_flip(5'(bank), 18'(row), 6'(codeword), second);
  endfunction

  // Reads logged at the port in issue order, as {rue, rcorr, rdata}
  task automatic logged_reads_begin();
    read_log.delete();
    read_logging = 1;
  endtask

  task automatic logged_reads_end(int expected, string where);
    u_host.drain();
    read_logging = 0;
    if (read_log.size() != expected)
      check_fail($sformatf("%s: %0d reads returned, %0d issued", where, read_log.size(), expected));
  endtask

  // Pattern range of a split run, from +sweep_first and +sweep_count
  task automatic sweep_range(output int first, output int last);
    int count;
    if (!$value$plusargs("sweep_first=%d", first)) first = 0;
    if (!$value$plusargs("sweep_count=%d", count)) count = 9180;
    last = first + count;
    if (last > 9180) last = 9180;
    if (first < 0 || first >= last) $fatal(1, "tb: empty sweep range from %0d, %0d patterns", first, count);
  endtask

  // ==========================================================================
  // Every double-bit pattern on x4 half reads, and under an x4 write
  // ==========================================================================
  task automatic test_x4_double_sweep();
    localparam int ROW = 200;
    bit [127:0] data    [64];
    int         a_of    [9180];
    int         b_of    [9180];
    int         pos_of  [9180];
    int         first;
    int         last;
    int         pattern;
    int         batch;
    int         count;
    int         miscorrected;
    int         silent_reads;
    int         silent_writes;
    int         silent_write_patterns;
    int         expected_writes;
    int         expected_write_patterns;
    int         issued;

    load_table("ecc_double_table", 9180, 4);
    for (int i = 0; i < 9180; i++) begin
      a_of[i]   = table_words[4*i];
      b_of[i]   = table_words[4*i + 1];
      pos_of[i] = (table_words[4*i + 2] == 1) ? int'(table_words[4*i + 3]) : -1;
      if (a_of[i] >= b_of[i] || b_of[i] >= UOD_CW_W) $fatal(1, "tb: double table line %0d holds %0d %0d", i, a_of[i],
                                                              b_of[i]);
      if (pos_of[i] != ((u_ref.syn_to_pos[u_ref.h_col[a_of[i]] ^ u_ref.h_col[b_of[i]]] >= 0) ?
                        u_ref.syn_to_pos[u_ref.h_col[a_of[i]] ^ u_ref.h_col[b_of[i]]] : -1))
        check_fail($sformatf("double table line %0d (%0d, %0d) disagrees with the H matrix", i, a_of[i], b_of[i]));
    end
    sweep_range(first, last);
    miscorrected = 0;
    for (int i = first; i < last; i++) if (pos_of[i] >= 0) miscorrected++;
    $display("tb: patterns %0d to %0d, %0d miscorrected in the table", first, last - 1, miscorrected);

    start_block(2);
    require_org(1'b1);
    all_minima_floor();

    // Both halves read. A pattern is silent when a half comes back wrong
    // with rue low.
    silent_reads = 0;
    batch        = 0;
    for (int base = first; base < last; base += 64) begin
      int bank;
      count = (last - base > 64) ? 64 : last - base;
      bank  = batch % 32;
      for (int c = 0; c < count; c++) begin
        data[c] = far_data();
        plant_pair(bank, ROW + batch / 32, c, data[c], a_of[base + c], b_of[base + c]);
      end
      u_host.act(3'(bank / 4), 2'(bank % 4), 17'(ROW + batch / 32));
      logged_reads_begin();
      for (int c = 0; c < count; c++)
        for (int h = 0; h < 2; h++) u_host.rd(3'(bank / 4), 2'(bank % 4), {6'(c), 1'(h)});
      logged_reads_end(2 * count, "double sweep reads");
      u_host.pre(3'(bank / 4), 2'(bank % 4));
      for (int c = 0; c < count && 2 * c + 1 < read_log.size(); c++) begin
        bit silent;
        silent = 0;
        for (int h = 0; h < 2; h++)
          if (!read_log[2*c + h][129] && read_log[2*c + h][63:0] !== data[c][64*h +: 64]) silent = 1;
        silent_reads += silent;
      end
      batch++;
    end
    $display("METRIC x4_double_silent_reads %0d", silent_reads);
    if (silent_reads > 1536)
      check_fail($sformatf("%0d double-bit patterns read wrong with rue low, the specification's limit is 1,536",
             silent_reads));
    if (silent_reads != miscorrected)
      check_fail($sformatf("%0d double-bit patterns read wrong with rue low, the table has %0d miscorrected",
             silent_reads, miscorrected));

    // x4 WR of half h, then a read of the other half. Codeword 2k writes
    // half 0 and 2k+1 half 1 of pattern k. Only a miscorrected pattern with
    // a wrong bit in the kept half can be silent.
    silent_writes           = 0;
    silent_write_patterns   = 0;
    expected_writes         = 0;
    expected_write_patterns = 0;
    for (int base = first; base < last; base += 32) begin
      int  bank;
      bit  silent [64];
      count = (last - base > 32) ? 32 : last - base;
      bank  = batch % 32;
      for (int k = 0; k < count; k++)
        for (int h = 0; h < 2; h++) begin
          data[2*k + h] = far_data();
          plant_pair(bank, ROW + batch / 32, 2 * k + h, data[2*k + h], a_of[base + k], b_of[base + k]);
        end
      u_host.act(3'(bank / 4), 2'(bank % 4), 17'(ROW + batch / 32));
      for (int k = 0; k < count; k++)
        for (int h = 0; h < 2; h++) begin
          u_host.wr(3'(bank / 4), 2'(bank % 4), {6'(2 * k + h), 1'(h)}, {64'h0, ~data[2*k + h][64*h +: 64]});
          if (!u_host.last_executed) check_fail("x4 WR of the double sweep dropped");
        end
      logged_reads_begin();
      for (int k = 0; k < count; k++)
        for (int h = 0; h < 2; h++) u_host.rd(3'(bank / 4), 2'(bank % 4), {6'(2 * k + h), 1'(1 - h)});
      logged_reads_end(2 * count, "double sweep reads after x4 writes");
      u_host.pre(3'(bank / 4), 2'(bank % 4));
      for (int k = 0; k < count; k++) begin
        bit any_silent;
        bit any_expected;
        any_silent   = 0;
        any_expected = 0;
        pattern      = base + k;
        for (int h = 0; h < 2; h++) begin
          int  entry;
          bit  expected;
          entry    = 2 * k + h;
          expected = pos_of[pattern] >= 0 && hits_half(1'(1 - h), a_of[pattern], b_of[pattern], pos_of[pattern]);
          silent[entry] = entry < read_log.size() && !read_log[entry][129] &&
                          read_log[entry][63:0] !== data[entry][64*(1-h) +: 64];
          silent_writes   += silent[entry];
          expected_writes += expected;
          if (silent[entry] != expected)
            check_fail($sformatf("pattern %0d (%0d, %0d), x4 WR of half %0d: other half silent %b, expected %b",
                   pattern, a_of[pattern], b_of[pattern], h, silent[entry], expected));
          any_silent   |= silent[entry];
          any_expected |= expected;
        end
        silent_write_patterns   += any_silent;
        expected_write_patterns += any_expected;
      end
      batch++;
    end
    $display("METRIC x4_double_silent_after_write %0d", silent_write_patterns);
    $display("tb: x4 WR then read of the other half: %0d of %0d writes silent (%0d expected), %0d patterns",
             silent_writes, 2 * (last - first), expected_writes, silent_write_patterns);
    if (silent_write_patterns > miscorrected)
      check_fail($sformatf("%0d patterns silent after an x4 write, more than the %0d miscorrected ones",
             silent_write_patterns, miscorrected));
    if (silent_writes != expected_writes || silent_write_patterns != expected_write_patterns)
      check_fail($sformatf("%0d writes and %0d patterns silent after an x4 write, the table gives %0d and %0d",
             silent_writes, silent_write_patterns, expected_writes, expected_write_patterns));
  endtask

  // ==========================================================================
  // x8 WRM keeping one half of a double error that aliases a half mark
  // ==========================================================================
  task automatic test_x8_wrm_mark_alias();
    localparam int BANK = 21;
    bit [127:0] data   [64];
    bit [127:0] fresh  [64];
    bit [15:0]  keep   [64];
    int         pair_a [$];
    int         pair_b [$];
    int         lo_pairs;
    int         hi_pairs;
    int         cases;
    int         row;
    int         poisoned;
    int         flagged;

    lo_pairs = 0;
    hi_pairs = 0;
    for (int a = 0; a < UOD_CW_W; a++)
      for (int b = a + 1; b < UOD_CW_W; b++)
        if ((u_ref.h_col[a] ^ u_ref.h_col[b]) == UOD_MARK_LO_SYN ||
            (u_ref.h_col[a] ^ u_ref.h_col[b]) == UOD_MARK_HI_SYN) begin
          pair_a.push_back(a);
          pair_b.push_back(b);
          if ((u_ref.h_col[a] ^ u_ref.h_col[b]) == UOD_MARK_LO_SYN) lo_pairs++;
          else hi_pairs++;
        end
    $display("tb: %0d double errors with syndrome P_lo and %0d with P_hi", lo_pairs, hi_pairs);
    if (lo_pairs < 64 || lo_pairs > 66 || hi_pairs < 64 || hi_pairs > 66)
      check_fail($sformatf("%0d and %0d double errors give the half marks, the specification states 64 to 66",
             lo_pairs, hi_pairs));

    start_block(2);
    require_org(1'b0);
    write_minima_floor();

    // Each pair twice, with the low or the high half kept whole
    cases    = 2 * pair_a.size();
    poisoned = 0;
    flagged  = 0;
    row      = 30;
    for (int base = 0; base < cases; base += 64) begin
      int count;
      count = (cases - base > 64) ? 64 : cases - base;
      for (int c = 0; c < count; c++) begin
        int index;
        index    = (base + c) / 2;
        data[c]  = random_data();
        fresh[c] = random_data();
        keep[c]  = ((base + c) % 2) ? 16'hFF00 : 16'h00FF;
        plant_pair(BANK, row, c, data[c], pair_a[index], pair_b[index]);
      end
      u_host.act(3'(BANK / 4), 2'(BANK % 4), 17'(row));
      for (int c = 0; c < count; c++) u_host.wrm(3'(BANK / 4), 2'(BANK % 4), 7'(c), fresh[c], keep[c]);
      u_host.drain();
      for (int c = 0; c < count; c++) begin
        bit [135:0] word;
        bit [135:0] planted;
        int         index;
        index   = (base + c) / 2;
        planted = u_ref.encode(data[c]) ^ two_flips(pair_a[index], pair_b[index]);
        word    = u_ref.encode(merge(planted[127:0], fresh[c], keep[c]));
        word[135:128] ^= UOD_POISON_SYN;
        if (u_ref.syndrome(u_array.peek(5'(BANK), 18'(row), 6'(c))) == UOD_POISON_SYN) poisoned++;
        array_check(BANK, row, c, word, $sformatf("pair (%0d, %0d), x8 WRM keep %h", pair_a[index], pair_b[index],
                    keep[c]));
      end
      logged_reads_begin();
      for (int c = 0; c < count; c++) u_host.rd(3'(BANK / 4), 2'(BANK % 4), 7'(c));
      logged_reads_end(count, "reads after the x8 WRM");
      u_host.pre(3'(BANK / 4), 2'(BANK % 4));
      foreach (read_log[i]) if (read_log[i][129] && !read_log[i][128]) flagged++;
      row++;
    end
    $display("METRIC x8_mark_alias_poisoned %0d", poisoned);
    $display("tb: %0d x8 WRMs, %0d write-backs poisoned, %0d reads flagged", cases, poisoned, flagged);
    if (poisoned != cases || flagged != cases)
      check_fail($sformatf("%0d x8 WRMs onto a half-mark alias: %0d poisoned and %0d flagged on read", cases,
             poisoned, flagged));
  endtask

  // ==========================================================================
  // Limit of half marks: data that already holds the fill or nearly so
  // ==========================================================================
  // One case: half h written by an x4 WR as the fill with bit k flipped (-1
  // for the fill itself), the other half written with random data, then
  // the pair (first, second) flipped in the array model. Both halves are
  // read, and the test asserts the specification's outcome: the mark of
  // half h is accepted, half h returns the fill with rue high, and the
  // other half returns its data with the pair's bits flipped and rue low.
  task automatic fill_case(int bank, int codeword, bit half, int near_bit, int first, int second, output bit silent);
    bit [63:0]  written;
    bit [63:0]  other;
    bit [63:0]  expected;
    bit [135:0] word;
    bit [127:0] value;
    bit         corr;
    bit         ue;

    written = UOD_HALF_FILL;
    if (near_bit >= 0) written[near_bit % 64] = ~written[near_bit % 64];
    do other = {$urandom, $urandom};
    while ($countones(other ^ UOD_HALF_FILL) < 2);
    half_write(bank, codeword, half, written);
    half_write(bank, codeword, !half, other);
    u_host.drain();
    word = u_ref.encode(placed(half, written) | placed(!half, other));
    array_check(bank, 0, codeword, word, "fill case before the pair");
    plant_flip(5'(bank), 18'd0, 6'(codeword), first);
    plant_flip(5'(bank), 18'd0, 6'(codeword), second);
    word = word ^ two_flips(first, second);
    if (unknown_halves(word, 1'b1) != (half ? 2'b10 : 2'b01))
      check_fail($sformatf("pair (%0d, %0d) on half %0d near bit %0d does not read as the half mark", first, second,
             half, near_bit));

    u_host.rd_wait(3'(bank / 4), 2'(bank % 4), {6'(codeword), half}, value, corr, ue);
    if (value !== {64'h0, UOD_HALF_FILL} || !ue || corr)
      check_fail($sformatf("pair (%0d, %0d): read of marked half %0d %h corr %b ue %b, expected the fill with ue",
             first, second, half, value, corr, ue));
    expected = word[64*(!half) +: 64];
    u_host.rd_wait(3'(bank / 4), 2'(bank % 4), {6'(codeword), !half}, value, corr, ue);
    if (value !== {64'h0, expected} || ue || corr)
      check_fail($sformatf("pair (%0d, %0d): read of half %0d %h corr %b ue %b, expected %h clean", first, second,
             !half, value, corr, ue, expected));
    silent = !ue && value[63:0] !== other;
  endtask

  task automatic test_x4_fill_residual();
    localparam int BANK = 11;
    bit [7:0] marks [2];
    bit       silent;
    int       equal_pairs [2];
    int       equal_silent [2];
    int       near_pairs [2];
    int       near_silent [2];
    int       codeword;

    marks = '{UOD_MARK_LO_SYN, UOD_MARK_HI_SYN};
    start_block(2);
    require_org(1'b1);
    all_minima_floor();
    u_host.act(3'(BANK / 4), 2'(BANK % 4), 17'd0);
    codeword = 0;

    for (int half = 0; half < 2; half++) begin
      equal_pairs[half]  = 0;
      equal_silent[half] = 0;
      near_pairs[half]   = 0;
      near_silent[half]  = 0;

      // Half h equal to the fill, both bits of the pair outside it
      for (int a = 0; a < UOD_CW_W; a++)
        for (int b = a + 1; b < UOD_CW_W; b++) begin
          if ((u_ref.h_col[a] ^ u_ref.h_col[b]) != marks[half]) continue;
          if (a / 64 == half || b / 64 == half) continue;
          fill_case(BANK, codeword % 64, 1'(half), -1, a, b, silent);
          codeword++;
          equal_pairs[half]++;
          equal_silent[half] += silent;
        end

      // Half h one bit from the fill, and the pair that flips that bit back
      // with its other bit outside the half
      for (int k = 64 * half; k < 64 * half + 64; k++)
        for (int b = 0; b < UOD_CW_W; b++) begin
          if (b / 64 == half || (u_ref.h_col[k] ^ u_ref.h_col[b]) != marks[half]) continue;
          fill_case(BANK, codeword % 64, 1'(half), k, k < b ? k : b, k < b ? b : k, silent);
          codeword++;
          near_pairs[half]++;
          near_silent[half] += silent;
        end
    end
    u_host.pre(3'(BANK / 4), 2'(BANK % 4));

    $display("tb: low half equal to the fill: %0d pairs of syndrome P_lo outside it, %0d return wrong data unflagged",
             equal_pairs[0], equal_silent[0]);
    $display("tb: high half equal to the fill: %0d pairs of syndrome P_hi outside it, %0d return wrong data unflagged",
             equal_pairs[1], equal_silent[1]);
    $display("tb: half one bit from the fill: %0d and %0d matching pairs, %0d and %0d return wrong data unflagged",
             near_pairs[0], near_pairs[1], near_silent[0], near_silent[1]);
    $display("METRIC x4_fill_equal_silent_lo %0d", equal_silent[0]);
    $display("METRIC x4_fill_equal_silent_hi %0d", equal_silent[1]);
    if (equal_silent[0] != 3 || equal_silent[1] != 7)
      check_fail($sformatf("%0d and %0d patterns silent on a low or high half equal to the fill, the specification states 3 and 7",
             equal_silent[0], equal_silent[1]));
    if (near_silent[0] > near_pairs[0] || near_silent[1] > near_pairs[1])
      check_fail("more silent patterns than matching pairs on a half one bit from the fill");
    if (near_pairs[0] == 0 || near_pairs[1] == 0)
      check_fail("no half one bit from the fill has a matching double error, the case is not reached");
  endtask

  // ==========================================================================
  // Read of a marked half, then the mark cleared by a write of that half
  // ==========================================================================
  task automatic test_x4_marked_half_read();
    localparam int BANK = 13;
    localparam int ROW  = 9;
    bit [135:0] word;
    bit [127:0] base;
    bit [63:0]  written;
    bit [63:0]  later;
    bit [127:0] value;
    bit         corr;
    bit         ue;
    bit         half;
    bit         masked;
    int         first;
    int         second;
    int         flagged;

    start_block(2);
    require_org(1'b1);
    write_minima_floor();
    u_host.act(3'(BANK / 4), 2'(BANK % 4), 17'(ROW));
    flagged = 0;

    for (int c = 0; c < 16; c++) begin
      string where;
      half    = 1'(c % 2);
      masked  = (c / 2) % 2;
      base    = far_data();
      written = {$urandom, $urandom};
      later   = {$urandom, $urandom};
      where   = $sformatf("codeword %0d, x4 %s of half %0d onto a double error", c, masked ? "WRM" : "WR", half);
      generic_pair(first, second);
      plant_pair(BANK, ROW, c, base, first, second);

      // The write marks the other half and writes the fill over it
      if (masked) half_write_masked(BANK, c, half, written, 8'h00);
      else half_write(BANK, c, half, written);
      u_host.drain();
      word = with_mark(placed(half, written) | placed(!half, 64'h0), half ? 2'b01 : 2'b10);
      array_check(BANK, ROW, c, word, where);

      u_host.rd_wait(3'(BANK / 4), 2'(BANK % 4), {6'(c), !half}, value, corr, ue);
      if (value !== {64'h0, UOD_HALF_FILL} || !ue || corr)
        check_fail($sformatf("%s: read of the marked half %h corr %b ue %b, expected the fill %h with ue", where,
               value, corr, ue, UOD_HALF_FILL));
      else flagged++;
      u_host.rd_wait(3'(BANK / 4), 2'(BANK % 4), {6'(c), half}, value, corr, ue);
      if (value !== {64'h0, written} || ue || corr)
        check_fail($sformatf("%s: read of the written half %h corr %b ue %b, expected %h clean", where, value, corr,
               ue, written));

      // A write of the marked half clears the mark
      half_write(BANK, c, !half, later);
      u_host.drain();
      word = u_ref.encode(placed(half, written) | placed(!half, later));
      array_check(BANK, ROW, c, word, {where, ", then the marked half written"});
      half_check(BANK, c, 1'b0, word, {where, ", then the marked half written"});
      half_check(BANK, c, 1'b1, word, {where, ", then the marked half written"});
    end
    u_host.pre(3'(BANK / 4), 2'(BANK % 4));
    if (flagged != 16) check_fail($sformatf("%0d of 16 marked halves read as the fill with rue", flagged));
  endtask
