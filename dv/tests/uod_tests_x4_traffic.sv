// ============================================================================
// uod_tests_x4_traffic.sv : x4 random traffic, reset, strap and ECS
// ============================================================================

  // ==========================================================================
  // x4 helpers
  // ==========================================================================
  // Check bits flipped in the array and the model alike
  function automatic void plant_check_xor(bit [4:0] bank, bit [17:0] prow, bit [5:0] col, bit [7:0] pattern);
    for (int i = 0; i < 8; i++) if (pattern[i]) plant_flip(bank, prow, col, UOD_DATA_W + i);
  endfunction

  function automatic void plant_at(int bank, int row, int col, bit [135:0] word);
    plant_word(5'(bank), u_ref.map_row(5'(bank), 17'(row)), 6'(col), word);
  endfunction

  function automatic bit [6:0] x4_col(int codeword, int half);
    return {6'(codeword), 1'(half)};
  endfunction

  // A write in either organization, WRM when a mask is given
  task automatic bank_write(int bank, bit [6:0] col, bit [127:0] data, int mask = -1);
    if (mask < 0) u_host.wr(3'(bank / 4), 2'(bank % 4), col, data);
    else u_host.wrm(3'(bank / 4), 2'(bank % 4), col, data, 16'(mask));
  endtask

  // A data bit whose column of H has even or odd weight
  function automatic int x4_data_bit(bit even);
    int position;
    do position = $urandom % UOD_DATA_W; while (($countones(u_ref.h_col[position]) % 2 == 0) != even);
    return position;
  endfunction

  // WRM mask of an x4 burst: no byte, every byte or random bytes of the half
  // kept, and noise in the ignored bits 15:8
  function automatic bit [15:0] x4_random_mask();
    bit [15:0] mask;
    mask = 16'($urandom);
    case ($urandom % 8)
      0:       mask[7:0] = 8'h00;
      1:       mask[7:0] = 8'hFF;
      default: ;
    endcase
    return mask;
  endfunction

  // Write data carries noise in the ignored bits 127:64
  task automatic x4_random_write(bit [2:0] bg, bit [1:0] ba, bit [6:0] col);
    if ($urandom % 2) u_host.wr(bg, ba, col, random_data());
    else u_host.wrm(bg, ba, col, random_data(), x4_random_mask());
  endtask

  // One x4 command to the first codewords of the bank's open row, or two
  // writes to one codeword at the earliest legal gap, mostly on its two
  // halves
  task automatic x4_traffic_column(int bank, int codewords);
    bit [2:0] bg;
    bit [1:0] ba;
    bit [6:0] col;
    int       choice;
    bg     = 3'(bank / 4);
    ba     = 2'(bank % 4);
    col    = x4_col($urandom % codewords, $urandom % 2);
    choice = $urandom % 20;
    if (choice < 7) u_host.rd(bg, ba, col);
    else if (choice < 15) x4_random_write(bg, ba, col);
    else begin
      x4_random_write(bg, ba, col);
      x4_random_write(bg, ba, (choice < 19) ? col ^ 7'd1 : col);
    end
  endtask

  // Traffic of an x4 host during a REFSB slot: mostly writes, which read
  // the array too, and idle cycles that leave the read lane to ECS
  task automatic x4_slot_column(int bank);
    int choice;
    choice = $urandom % 8;
    if (choice < 2) begin
      @(posedge clk);
      #0.2ns;
    end else if (choice < 3) u_host.rd(3'(bank / 4), 2'(bank % 4), 7'($urandom));
    else x4_random_write(3'(bank / 4), 2'(bank % 4), 7'($urandom));
  endtask

  // --------------------------------------------------------------------------
  // Random legal x4 traffic on every bank, checked against the model
  // --------------------------------------------------------------------------
  task automatic test_x4_random_traffic();
    start_block_org(1'b1, 6);
    require_org(1'b1);
    traffic_minima();
    // Half the seeds let both halves of a codeword go in consecutive cycles
    if ($urandom % 2) begin
      u_host.regw(UOD_REG_T_CCD_L_WR, 8'd1);
      u_host.regw(UOD_REG_T_CCD_M, 8'd1);
    end
    fork
      traffic_rows(3000, 3, 2, 3);
      while (!traffic_rows_done) begin
        int bank;
        traffic_bank(bank);
        if (bank >= 0) x4_traffic_column(bank, 8);
      end
    join
    traffic_finish();
    require_org(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // Reset in mid x4 traffic, commands in reset, access in the first cycle
  // after it, then x4 traffic again
  // --------------------------------------------------------------------------
  task automatic x4_bank_traffic(bit [1:0] ba, int commands);
    for (int i = 0; i < commands; i++) x4_traffic_column(4 * ($urandom % 8) + ba, 8);
  endtask

  task automatic x4_read_all(bit [1:0] ba);
    for (int i = 0; i < 128; i++) u_host.rd(3'(i % 8), ba, 7'(i / 8));
    u_host.drain();
  endtask

  task automatic test_x4_reset_traffic();
    start_block_org(1'b1, 4);
    require_org(1'b1);
    for (int g = 0; g < 8; g++) u_host.act(3'(g), 2'd2, 17'(10 + g));
    for (int i = 0; i < 128; i++) u_host.wr(3'(i % 8), 2'd2, 7'(i / 8), random_data());
    u_host.drain();
    reset_mid_traffic(1'b1);
    require_org(1'b1);

    // The array kept its contents, and x4 traffic runs again
    for (int g = 0; g < 8; g++) u_host.act(3'(g), 2'd2, 17'(10 + g));
    x4_read_all(2'd2);
    x4_bank_traffic(2'd2, 300);
    u_host.drain();
    x4_read_all(2'd2);
    u_host.prea();
  endtask

  // --------------------------------------------------------------------------
  // Strap: ignored out of reset, captured in the first cycle after reset
  // --------------------------------------------------------------------------
  // Reset with the strap at captured in the capture cycle R+2 only, and at
  // others before and after it. STATUS is read in cycle R+read_at, which
  // returns the organization bit clear in R+2 and captured from R+3.
  task automatic strap_reset(bit captured, bit others, int read_at, string where);
    bit [7:0] status;
    longint   release_cycle;

    u_host.prea();
    u_host.drain();
    enter_reset();
    org_x4 = others;
    repeat (6) @(negedge clk);
    leave_reset();
    release_cycle = cycle;
    fork
      begin
        goto_cycle(release_cycle + 2);
        org_x4 = captured;
        goto_cycle(release_cycle + 3);
        org_x4 = others;
      end
      begin
        goto_cycle(release_cycle + read_at);
        u_host.regr(UOD_REG_STATUS, status);
      end
    join
    if (u_host.reg_cycle != release_cycle + read_at)
      check_fail($sformatf("%s: STATUS read in cycle R+%0d, intended R+%0d", where, u_host.reg_cycle - release_cycle,
                           read_at));
    if (status[UOD_STATUS_ORG_X4] !== (read_at >= 3 ? captured : 1'b0) || status[UOD_STATUS_INIT_DONE] !== 1'b0)
      check_fail($sformatf("%s: STATUS %h in cycle R+%0d, expected organization bit %b and init done clear", where,
                           status, read_at, read_at >= 3 ? captured : 1'b0));
    u_host.regw(UOD_REG_REF_INIT, 8'h82);
    u_host.regw(UOD_REG_T_REFI, 8'hFF);
    u_host.regw(UOD_REG_T_REFI + 1, 8'hFF);
    wait_init();
    require_org(captured);
    if (org_x4 == captured) check_fail($sformatf("%s: strap not left at the other organization", where));
  endtask

  localparam int STRAP_BANK_A = 6;
  localparam int STRAP_BANK_B = 21;
  localparam int STRAP_ROW    = 3;

  task automatic strap_open_banks();
    u_host.act(3'(STRAP_BANK_A / 4), 2'(STRAP_BANK_A % 4), 17'(STRAP_ROW));
    u_host.act(3'(STRAP_BANK_B / 4), 2'(STRAP_BANK_B % 4), 17'(STRAP_ROW));
  endtask

  // Codewords written and read in both organizations, with the strap at the
  // other organization whenever the block is out of reset. The expected
  // words follow the write rules worked by hand, and reads are checked
  // against them on top of the model's own check.
  task automatic test_x4_strap();
    localparam int A   = STRAP_BANK_A;
    localparam int B   = STRAP_BANK_B;
    localparam int ROW = STRAP_ROW;
    bit [127:0] fresh;
    bit [135:0] word9;
    bit [135:0] word10;
    bit [135:0] word11;
    bit [135:0] word12;
    bit [135:0] word20;
    int         first;
    int         second;

    // x8, then the strap raised out of reset. col[6] is ignored in x8.
    start_block_org(1'b0, 2);
    require_org(1'b0);
    strap_open_banks();
    set_strap(1'b1);
    repeat (20) @(posedge clk);
    require_org(1'b0);
    word9  = u_ref.encode(random_data());
    word10 = u_ref.encode(random_data());
    word11 = u_ref.encode(random_data());
    bank_write(A, 7'h49, word9[127:0]);
    bank_write(B, 7'd10, word10[127:0]);
    bank_write(A, 7'd11, word11[127:0]);
    u_host.drain();
    array_check(A, ROW, 9, word9, "x8 WR with col[6] set");
    array_check(B, ROW, 10, word10, "x8 WR");
    array_check(A, ROW, 11, word11, "x8 WR");
    whole_check(A, 9, word9, "x8 read with the strap raised");
    whole_check(A, 64 + 11, word11, "x8 read with col[6] set");
    fresh = random_data();
    word9 = write_onto(word9, fresh, 16'h0FF0, 1'b0);
    bank_write(A, 7'd9, fresh, 16'h0FF0);
    u_host.drain();
    array_check(A, ROW, 9, word9, "x8 WRM with the strap raised");

    // x4 captured from the single cycle in which the strap was high
    strap_reset(1'b1, 1'b0, 2, "x4 reset, STATUS in R+2");
    strap_open_banks();
    for (int h = 0; h < 2; h++) begin
      half_check(A, 9, h, word9, "x4 read of an x8 WRM");
      half_check(A, 11, h, word11, "x4 read of an x8 WR");
    end
    fresh  = random_data();
    word10 = write_onto(word10, placed(1'b1, fresh[63:0]), half_keep(1'b1, 8'h00), 1'b1);
    bank_write(B, x4_col(10, 1), fresh);
    u_host.drain();
    array_check(B, ROW, 10, word10, "x4 WR of the high half");
    for (int h = 0; h < 2; h++) half_check(B, 10, h, word10, "x4 read after WR");

    // A high mark written in x4: WR of the low half onto a double error
    // with both halves unknown
    generic_pair(first, second);
    word20 = u_ref.encode(random_data()) ^ two_flips(first, second);
    plant_at(A, ROW, 20, word20);
    fresh  = random_data();
    word20 = write_onto(word20, placed(1'b0, fresh[63:0]), half_keep(1'b0, 8'h00), 1'b1);
    if (unknown_halves(word20, 1'b1) != 2'b10) check_fail("the double error case does not give a high mark");
    bank_write(A, x4_col(20, 0), fresh);
    u_host.drain();
    array_check(A, ROW, 20, word20, "x4 WR of the low half onto a double error");
    for (int h = 0; h < 2; h++) half_check(A, 20, h, word20, "x4 read of a high mark");

    // x8 again, STATUS read in R+3 with the strap already back high
    strap_reset(1'b0, 1'b1, 3, "x8 reset, STATUS in R+3");
    strap_open_banks();
    whole_check(B, 10, word10, "x8 read of an x4 WR");
    whole_check(A, 64 + 20, word20, "x8 read of an x4 mark");
    // x8 takes no half mark, so a WRM that replaces every byte of the marked
    // high half and keeps the low half poisons the whole codeword
    fresh  = random_data();
    word20 = write_onto(word20, fresh, 16'h00FF, 1'b0);
    if (unknown_halves(word20, 1'b0) != 2'b11 || u_ref.syndrome(word20) != UOD_POISON_SYN)
      check_fail("the x8 WRM case does not poison the codeword");
    bank_write(A, 7'd20, fresh, 16'h00FF);
    word12 = u_ref.encode(random_data());
    bank_write(B, 7'd12, word12[127:0]);
    u_host.drain();
    array_check(A, ROW, 20, word20, "x8 WRM replacing the marked half");
    array_check(B, ROW, 12, word12, "x8 WR after the switch back");
    whole_check(A, 20, word20, "x8 read after the WRM poisoned the codeword");

    // x4 again, STATUS read in R+3
    strap_reset(1'b1, 1'b0, 3, "x4 reset, STATUS in R+3");
    strap_open_banks();
    for (int h = 0; h < 2; h++) half_check(B, 12, h, word12, "x4 read of an x8 WR");
    fresh  = random_data();
    word12 = write_onto(word12, placed(1'b1, fresh[63:0]), half_keep(1'b1, 8'h3C), 1'b1);
    bank_write(B, x4_col(12, 1), fresh, 16'hA53C);
    u_host.drain();
    array_check(B, ROW, 12, word12, "x4 WRM of the high half");
    u_host.prea();
  endtask

  // --------------------------------------------------------------------------
  // ECS pass in REFSB slots only under x4 writes to the other banks, with
  // corrected, flagged and marked codewords
  // --------------------------------------------------------------------------
  task automatic test_x4_ecs_refsb();
    localparam int HOSTROW = 8;
    localparam int RTHR    = 2;
    localparam int WORST   = 6;
    localparam int WRITTEN = 23;
    ecs_result_t expected;
    ecs_result_t by_hand;
    bit [28:0]   cells [$];
    bit [135:0]  words [$];
    bit [135:0]  marked [int];
    int          bank;
    int          first;
    int          second;
    int          slots;
    int          host_cols;

    start_block_org(1'b1, 2);
    require_org(1'b1);

    // The worst row, bank 6 row 0: three corrected, a flagged double and a
    // low mark
    for (int c = 1; c <= 3; c++) plant_corrected(WORST, 0, c);
    plant_uncorrectable(WORST, 0, 4);
    marked[64 * WORST + 5] = with_mark(random_data(), 2'b01);

    // One codeword each in banks 7 to 22: six corrected, a flagged double,
    // five marks, two marks with a further error in an even column, which
    // read uncorrectable, and two with one in an odd column, which alias to
    // a correctable syndrome as a limit of the code
    bank = 7;
    for (int i = 0; i < 6; i++) begin
      plant_corrected(bank, 0, $urandom % 64);
      bank++;
    end
    plant_uncorrectable(bank, 0, $urandom % 64);
    bank++;
    for (int i = 0; i < 5; i++) begin
      marked[64 * bank + 40] = with_mark(random_data(), 2'(1 + i % 3));
      bank++;
    end
    foreach (marked[key]) plant_at(key / 64, 0, key % 64, marked[key]);
    for (int i = 0; i < 4; i++) begin
      plant_at(bank, 0, $urandom % 64,
               with_mark(random_data(), 2'(1 + $urandom % 3)) ^ (136'(1) << x4_data_bit(i < 2)));
      bank++;
    end
    if (bank != WRITTEN) check_fail($sformatf("planted codewords end at bank %0d", bank));

    // Two marks written by x4 writes onto double errors with both halves
    // unknown in bank 23
    for (int c = 20; c <= 21; c++) begin
      generic_pair(first, second);
      plant_errors(WRITTEN, 0, c, first, second);
    end
    u_host.act(3'(WRITTEN / 4), 2'(WRITTEN % 4), 17'd0);
    bank_write(WRITTEN, x4_col(20, 0), random_data());
    bank_write(WRITTEN, x4_col(21, 1), random_data());
    u_host.drain();
    u_host.pre(3'(WRITTEN / 4), 2'(WRITTEN % 4));
    if (compare_array() != 0) check_fail("the array differs from the model before the ECS pass");

    // 11 corrected and 12 uncorrectable codewords, worst row bank 6 row 0
    // with 5, then the model's decoding of the array
    by_hand  = '{11, 12, {5'(WORST), 17'd0}, 5};
    expected = ecs_predict(1, RTHR);
    ecs_result_check(expected, by_hand, "the model's decoding of the planted array");
    ecs_errant_cells(1, cells, words);

    for (int b = 0; b < 32; b++) u_host.act(3'(b / 4), 2'(b % 4), 17'(HOSTROW));
    ecs_auto_setup(0, RTHR);
    ecs_watch_clear();
    ecs_refsb_pass(HOSTROW, 600, 1'b1, slots, host_cols);
    void'(ecs_check_visits(ecs_key(0, 0, 0), ecs_key(0, 31, 63), "x4 REFSB-only pass"));
    ecs_check_snapshot(by_hand, 1, "x4 REFSB-only pass");
    ecs_result_check(ecs_observed(RTHR), by_hand, "x4 REFSB-only pass, reads seen at the array");
    ecs_check_array(cells, words, "x4 REFSB-only pass");
    if (ecs_errors != 0) check_fail($sformatf("%0d ECS watch errors", ecs_errors));
    u_host.regw(UOD_REG_ECS_CTL, {6'd0, UOD_ECS_OFF});
    ecs_wait_slots();
    u_host.prea();

    // Marked codewords are unchanged, a half outside the mark reads clean
    // and a marked half uncorrectable
    foreach (marked[key]) begin
      array_check(key / 64, 0, key % 64, marked[key], "marked codeword after the pass");
      u_host.act(3'(key / 256), 2'((key / 64) % 4), 17'd0);
      for (int h = 0; h < 2; h++) half_check(key / 64, key % 64, h, marked[key], "marked codeword after the pass");
    end
    u_host.prea();
  endtask
