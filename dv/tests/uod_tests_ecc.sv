// ============================================================================
// uod_tests_ecc.sv : code, masked writes, poison and test modes
// ============================================================================

  // Data of a codeword after the merge of a masked write
  function automatic bit [127:0] merge(bit [127:0] old_data, bit [127:0] new_data, bit [15:0] mask);
    for (int i = 0; i < 16; i++) merge[8*i +: 8] = mask[i] ? old_data[8*i +: 8] : new_data[8*i +: 8];
  endfunction

  // --------------------------------------------------------------------------
  // Single flip, then masked write, then read (the requirement's example)
  // --------------------------------------------------------------------------
  task automatic test_wrm_flip_example();
    bit [127:0] base;
    bit [127:0] fresh;
    bit [127:0] value;
    bit [15:0]  mask;
    bit         corr;
    bit         ue;
    int         position;

    start_block(6);
    u_host.act(3'd4, 2'd2, 17'd300);
    for (int trial = 0; trial < 40; trial++) begin
      bit [5:0] col;
      col      = 6'(trial);
      base     = random_data();
      fresh    = random_data();
      mask     = (trial == 0) ? 16'hFF00 : 16'($urandom);
      position = (trial < 36) ? $urandom % UOD_CW_W : 128 + (trial - 36);
      u_host.wr(3'd4, 2'd2, col, base);
      u_host.drain();
      plant_flip(5'd18, 18'd300, col, position);
      u_host.wrm(3'd4, 2'd2, col, fresh, mask);
      u_host.drain();
      u_host.rd_wait(3'd4, 2'd2, col, value, corr, ue);
      if (value != merge(base, fresh, mask) || corr || ue)
        check_fail($sformatf("flip at bit %0d, masked write %h: read %h corr %b ue %b, expected %h clean", position, mask,
               value, corr, ue, merge(base, fresh, mask)));
      if (u_ref.syndrome(u_array.peek(5'd18, 18'd300, col)) != 0)
        check_fail("codeword written back by the masked write is not clean");
    end
    u_host.pre(3'd4, 2'd2);
  endtask

  // --------------------------------------------------------------------------
  // Masked write onto a double error: poisoned write-back whenever an old
  // byte is kept, in either half or both, later reads flag it and never
  // alter it
  // --------------------------------------------------------------------------
  task automatic test_wrm_double_poison();
    bit [127:0] base;
    bit [127:0] fresh;
    bit [127:0] value;
    bit [127:0] first_value;
    bit [135:0] stored;
    bit [15:0]  mask;
    bit         corr;
    bit         ue;
    int         a;
    int         b;
    int         done;

    start_block(6);
    u_host.act(3'd1, 2'd3, 17'd512);
    done = 0;
    while (done < 24) begin
      bit [5:0] col;
      col   = 6'(done);
      a     = $urandom % UOD_CW_W;
      b     = $urandom % UOD_CW_W;
      if (a == b) continue;
      base  = random_data();
      fresh = random_data();
      // Only flagged pairs: a miscorrected pair is a single error to the block
      if (u_ref.syn_to_pos[u_ref.h_col[a] ^ u_ref.h_col[b]] >= 0) continue;
      // Masks that replace every byte, keep every byte, keep bytes of both
      // halves, and keep bytes of the low or the high half only
      case (done % 8)
        0, 4:    mask = 16'h0000;
        1, 5:    mask = 16'hFFFF;
        2, 6:    mask = 16'($urandom | 16'h0101);
        3:       mask = 16'($urandom | 1) & 16'h00FF;
        default: mask = 16'($urandom | 16'h0100) & 16'hFF00;
      endcase
      u_host.wr(3'd1, 2'd3, col, base);
      u_host.drain();
      plant_flip(5'd7, 18'd512, col, a);
      plant_flip(5'd7, 18'd512, col, b);
      u_host.wrm(3'd1, 2'd3, col, fresh, mask);
      u_host.drain();
      stored = u_array.peek(5'd7, 18'd512, col);
      u_host.rd_wait(3'd1, 2'd3, col, first_value, corr, ue);
      if (mask == 0) begin
        if (ue || corr || first_value != fresh) check_fail("all-zero mask onto a double error was poisoned");
        if (u_ref.syndrome(stored) != 8'h00)
          check_fail($sformatf("all-zero mask onto a double error: syndrome %h, expected 00", u_ref.syndrome(stored)));
      end else begin
        if (!ue || corr)
          check_fail($sformatf("masked write %h onto a double error: read corr %b ue %b, expected ue", mask, corr, ue));
        if (u_ref.syndrome(stored) != UOD_POISON_SYN)
          check_fail($sformatf("masked write %h onto a double error: syndrome %h, expected the poison syndrome %h",
                 mask, u_ref.syndrome(stored), UOD_POISON_SYN));
      end
      // Reads never alter a flagged codeword
      for (int i = 0; i < 3; i++) begin
        u_host.rd_wait(3'd1, 2'd3, col, value, corr, ue);
        if (value != first_value) check_fail("repeated read of a flagged codeword changed its data");
      end
      if (u_array.peek(5'd7, 18'd512, col) != stored) check_fail("a read altered the stored codeword");
      // A masked write that keeps the low half of a poisoned codeword and
      // replaces the whole high half stays poisoned
      if (mask != 0) begin
        u_host.wrm(3'd1, 2'd3, col, ~fresh, 16'h00FF);
        u_host.drain();
        u_host.rd_wait(3'd1, 2'd3, col, value, corr, ue);
        if (!ue || corr || value != merge(stored[127:0], ~fresh, 16'h00FF))
          check_fail($sformatf("masked write 00ff onto a poisoned codeword: read %h corr %b ue %b, expected %h ue",
                 value, corr, ue, merge(stored[127:0], ~fresh, 16'h00FF)));
        if (u_ref.syndrome(u_array.peek(5'd7, 18'd512, col)) != UOD_POISON_SYN)
          check_fail($sformatf("masked write 00ff onto a poisoned codeword: syndrome %h, expected %h",
                 u_ref.syndrome(u_array.peek(5'd7, 18'd512, col)), UOD_POISON_SYN));
      end
      done++;
    end
    u_host.pre(3'd1, 2'd3);
  endtask

  // Floors of the write-to-write minima, so that gaps 1 to 3 are legal
  task automatic write_minima_floor();
    u_host.regw(UOD_REG_T_CCD_L_WR, 8'd1);
    u_host.regw(UOD_REG_T_CCD_M, 8'd1);
    u_host.regw(UOD_REG_T_CCD_L, 8'd1);
  endtask

  // --------------------------------------------------------------------------
  // WR or WRM then WRM to the same codeword at gaps 1 to 8 (DR-1), then a
  // full-rate stream of writes to a few codewords across bank groups
  // --------------------------------------------------------------------------
  task automatic test_wrm_gap_sweep();
    bit [127:0] start_data;
    bit [127:0] data_a;
    bit [127:0] data_b;
    bit [15:0]  mask_a;
    bit [15:0]  mask_b;
    bit [127:0] expected;
    bit [127:0] value;
    bit         corr;
    bit         ue;
    int         col;
    longint     first_cycle;

    start_block(6);
    write_minima_floor();
    for (int g = 0; g < 8; g++) u_host.act(3'(g), 2'd0, 17'(600 + g));

    col = 0;
    for (int first_wrm = 0; first_wrm < 2; first_wrm++) begin
      for (int gap = 1; gap <= 8; gap++) begin
        for (int rep = 0; rep < 4; rep++) begin
          bit [2:0] bg;
          bg         = 3'($urandom % 8);
          start_data = random_data();
          data_a     = random_data();
          data_b     = random_data();
          mask_a     = 16'($urandom);
          mask_b     = ~mask_a ^ 16'($urandom & 32'h0101);
          u_host.wr(bg, 2'd0, 6'(col), start_data);
          u_host.drain();
          if (first_wrm) u_host.wrm(bg, 2'd0, 6'(col), data_a, mask_a);
          else           u_host.wr(bg, 2'd0, 6'(col), data_a);
          first_cycle = u_host.last_cycle;
          goto_cycle(first_cycle + gap);
          u_host.wrm(bg, 2'd0, 6'(col), data_b, mask_b);
          if (u_host.last_cycle != first_cycle + gap)
            check_fail($sformatf("WRM issued %0d cycles after the first write, intended %0d", u_host.last_cycle - first_cycle, gap));
          u_host.drain();
          expected = merge(first_wrm ? merge(start_data, data_a, mask_a) : data_a, data_b, mask_b);
          u_host.rd_wait(bg, 2'd0, 6'(col), value, corr, ue);
          if (value != expected || corr || ue)
            check_fail($sformatf("%s then WRM at gap %0d: read %h, expected %h", first_wrm ? "WRM" : "WR", gap, value,
                   expected));
          col = (col + 1) % 64;
        end
      end
    end

    // Full-rate random writes to two codewords in each of three groups, so
    // that writes to one codeword meet at every gap
    for (int i = 0; i < 3000; i++) begin
      bit [2:0] bg;
      bg = 3'($urandom % 3);
      if ($urandom % 3 == 0) u_host.wr(bg, 2'd0, 6'($urandom % 2), random_data());
      else u_host.wrm(bg, 2'd0, 6'($urandom % 2), random_data(), 16'($urandom));
    end
    u_host.drain();
    for (int i = 0; i < 32; i++) u_host.rd(3'(i % 8), 2'd0, 6'(i / 8));
    u_host.drain();
    u_host.prea();
  endtask

  // --------------------------------------------------------------------------
  // Error tables
  // --------------------------------------------------------------------------
  bit [7:0] table_words [0:9180*4-1];

  task automatic load_table(string plusarg, int lines, int fields);
    string path;
    int    fd;
    if (!$value$plusargs({plusarg, "=%s"}, path)) $fatal(1, "tb: +%s=<path> is missing", plusarg);
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "tb: cannot open %s", path);
    $fclose(fd);
    for (int i = 0; i < 9180 * 4; i++) table_words[i] = 8'hEE;
    $readmemh(path, table_words, 0, lines * fields - 1);
    if (table_words[lines * fields - 1] == 8'hEE && table_words[lines * fields - 2] == 8'hEE)
      $fatal(1, "tb: %s has fewer than %0d lines", path, lines);
  endtask

  // Plant up to 64 words in one row, read them back to back, then check
  task automatic read_planted(bit [4:0] bank, bit [16:0] row, int count, bit [135:0] words[64]);
    for (int c = 0; c < count; c++) plant_word(bank, {1'b0, row}, 6'(c), words[c]);
    u_host.act(3'(bank / 4), 2'(bank % 4), row);
    for (int c = 0; c < count; c++) u_host.rd(3'(bank / 4), 2'(bank % 4), 6'(c));
    u_host.pre(3'(bank / 4), 2'(bank % 4));
  endtask

  task automatic test_ecc_single_all();
    bit [135:0] words [64];
    bit [127:0] base  [136];
    int         corr_before;
    int         done;

    load_table("ecc_single_table", 136, 2);
    for (int i = 0; i < 136; i++) begin
      if (table_words[2*i] != 8'(i)) $fatal(1, "tb: single table line %0d names bit %0d", i, table_words[2*i]);
      if (table_words[2*i + 1] != 8'(i)) check_fail($sformatf("single table: bit %0d decodes to bit %0d", i, table_words[2*i + 1]));
      if (u_ref.syn_to_pos[u_ref.h_col[i]] != i) check_fail($sformatf("model decodes bit %0d to %0d", i, u_ref.syn_to_pos[u_ref.h_col[i]]));
    end

    start_block(6);
    corr_before = u_sb.reads_corr;
    done        = 0;
    while (done < 136) begin
      int count;
      count = (136 - done > 64) ? 64 : 136 - done;
      for (int c = 0; c < count; c++) begin
        base[done + c] = random_data();
        words[c] = u_ref.encode(base[done + c]) ^ (136'(1) << (done + c));
      end
      read_planted(5'((done / 64) * 11), 17'(40 + done / 64), count, words);
      done += count;
    end
    u_host.drain();
    $display("METRIC single_corrected %0d", u_sb.reads_corr - corr_before);
    if (u_sb.reads_corr - corr_before != 136)
      check_fail($sformatf("%0d of 136 single-bit errors reported corrected", u_sb.reads_corr - corr_before));
  endtask

  task automatic test_ecc_double_all();
    bit [135:0] words [64];
    int         a_of  [9180];
    int         b_of  [9180];
    int         table_miscorrected;
    int         corr_before;
    int         ue_before;
    int         done;
    int         row;

    load_table("ecc_double_table", 9180, 4);
    table_miscorrected = 0;
    for (int i = 0; i < 9180; i++) begin
      bit [7:0] a;
      bit [7:0] b;
      bit [7:0] outcome;
      bit [7:0] pos;
      int       model_pos;
      a       = table_words[4*i];
      b       = table_words[4*i + 1];
      outcome = table_words[4*i + 2];
      pos     = table_words[4*i + 3];
      a_of[i] = a;
      b_of[i] = b;
      if (a >= b || b >= UOD_CW_W) $fatal(1, "tb: double table line %0d holds %0d %0d", i, a, b);
      model_pos = u_ref.syn_to_pos[u_ref.h_col[a] ^ u_ref.h_col[b]];
      if (outcome == 1) table_miscorrected++;
      if ((outcome == 1) != (model_pos >= 0) || (outcome == 1 && model_pos != pos))
        check_fail($sformatf("double table line %0d (%0d, %0d) outcome %0d pos %0d, model decodes to %0d", i, a, b,
               outcome, pos, model_pos));
    end

    start_block(4);
    corr_before = u_sb.reads_corr;
    ue_before   = u_sb.reads_ue;
    done        = 0;
    row         = 0;
    while (done < 9180) begin
      int count;
      count = (9180 - done > 64) ? 64 : 9180 - done;
      for (int c = 0; c < count; c++) begin
        bit [135:0] word;
        word     = (row % 3 == 0) ? '0 : u_ref.encode(random_data());
        words[c] = word ^ (136'(1) << a_of[done + c]) ^ (136'(1) << b_of[done + c]);
      end
      read_planted(5'(row % 32), 17'(row / 32), count, words);
      done += count;
      row++;
    end
    u_host.drain();
    $display("METRIC double_miscorrected %0d", u_sb.reads_corr - corr_before);
    $display("METRIC double_flagged %0d", u_sb.reads_ue - ue_before);
    if (u_sb.reads_corr - corr_before > 1536)
      check_fail($sformatf("%0d double-bit patterns miscorrected, the specification's limit is 1,536",
             u_sb.reads_corr - corr_before));
    if (u_sb.reads_corr - corr_before != table_miscorrected || u_sb.reads_ue - ue_before != 9180 - table_miscorrected)
      check_fail($sformatf("the block miscorrected %0d and flagged %0d, the table says %0d and %0d",
             u_sb.reads_corr - corr_before, u_sb.reads_ue - ue_before, table_miscorrected, 9180 - table_miscorrected));
  endtask

  // --------------------------------------------------------------------------
  // Bypass, check-bit override, injection and capture
  // --------------------------------------------------------------------------
  task automatic test_ecc_test_modes();
    bit [127:0] base;
    bit [127:0] value;
    bit [7:0]   data;
    bit         corr;
    bit         ue;

    start_block(6);
    u_host.act(3'd6, 2'd1, 17'd900);

    // Bypass: no correction on reads, flags still reported, and the WRM
    // merges corrected data into the byte that holds the flip
    base = random_data();
    u_host.wr(3'd6, 2'd1, 6'd0, base);
    u_host.wr(3'd6, 2'd1, 6'd1, base);
    u_host.drain();
    plant_flip(5'd25, 18'd900, 6'd0, 17);
    plant_flip(5'd25, 18'd900, 6'd1, 99);
    u_host.regw(UOD_REG_ECC_CTL, 8'h01);
    u_host.rd_wait(3'd6, 2'd1, 6'd0, value, corr, ue);
    if (value != (base ^ (128'(1) << 17)) || !corr || ue) check_fail("bypass read corrected the data or lost the flag");
    u_host.wrm(3'd6, 2'd1, 6'd1, ~base, 16'h100F);
    u_host.drain();
    u_host.regr(UOD_REG_ECC_SYN, data);
    u_host.regr(UOD_REG_ECC_LCHK, data);
    u_host.regr(UOD_REG_ECC_LFLAGS, data);
    if (data != 8'h01) check_fail($sformatf("ECC_LFLAGS %h after a corrected read, expected 01", data));
    u_host.regw(UOD_REG_ECC_CTL, 8'h00);
    u_host.rd_wait(3'd6, 2'd1, 6'd1, value, corr, ue);
    if (value != merge(base, ~base, 16'h100F) || corr || ue)
      check_fail($sformatf("WRM under bypass: read %h corr %b ue %b, expected %h clean", value, corr, ue,
             merge(base, ~base, 16'h100F)));
    u_host.rd(3'd6, 2'd1, 6'd0);
    u_host.drain();

    // Check-bit override on WR and WRM
    u_host.regw(UOD_REG_ECC_CHK, 8'h5A);
    u_host.regw(UOD_REG_ECC_CTL, 8'h02);
    u_host.wr(3'd6, 2'd1, 6'd2, random_data());
    u_host.wrm(3'd6, 2'd1, 6'd3, random_data(), 16'h00FF);
    u_host.drain();
    u_host.regw(UOD_REG_ECC_CTL, 8'h00);
    if (u_array.peek(5'd25, 18'd900, 6'd2) >> 128 != 8'h5A) check_fail("check-bit override not written");
    u_host.rd(3'd6, 2'd1, 6'd2);
    u_host.rd(3'd6, 2'd1, 6'd3);
    u_host.drain();

    // One-bit and two-bit injection, positions above 135 flip nothing
    for (int trial = 0; trial < 12; trial++) begin
      bit [7:0] pos0;
      bit [7:0] pos1;
      bit       two;
      pos0 = (trial == 10) ? 8'd200 : 8'($urandom % UOD_CW_W);
      pos1 = (trial == 11) ? 8'd136 : 8'($urandom % UOD_CW_W);
      two  = trial % 2;
      u_host.regw(UOD_REG_ECC_POS0, pos0);
      u_host.regw(UOD_REG_ECC_POS1, pos1);
      u_host.regw(UOD_REG_ECC_CTL, two ? 8'h0C : 8'h04);
      u_host.wr(3'd6, 2'd1, 6'(8 + trial), random_data());
      u_host.wr(3'd6, 2'd1, 6'(32 + trial), random_data());
      u_host.drain();
      u_host.regr(UOD_REG_ECC_CTL, data);
      if (data[UOD_ECC_CTL_INJ_ARM]) check_fail("injection arm bit still set after the injected write");
      u_host.rd(3'd6, 2'd1, 6'(8 + trial));
      u_host.rd(3'd6, 2'd1, 6'(32 + trial));
      u_host.drain();
      u_host.regr(UOD_REG_ECC_SYN, data);
      u_host.regr(UOD_REG_ECC_LFLAGS, data);
    end
    u_host.pre(3'd6, 2'd1);
  endtask
