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

  function automatic bit [6:0] x4_col(int codeword, int half);
    return {6'(codeword), 1'(half)};
  endfunction

  // A half of a codeword as an x4 read returns it
  function automatic bit [127:0] x4_half(bit [127:0] data, int half);
    return {64'd0, data[64*half +: 64]};
  endfunction

  task automatic x4_check_org(bit x4, string where);
    bit [7:0] status;
    u_host.regr(UOD_REG_STATUS, status);
    if (status[UOD_STATUS_ORG_X4] !== x4)
      check_fail($sformatf("%s: STATUS %h, organization bit expected %b", where, status, x4));
  endtask

  // Read and compare with values worked out by hand, on top of the model's
  // own check of the same read
  task automatic x4_read_check(int bank, bit [6:0] col, bit [127:0] data, bit corr, bit ue, string where);
    bit [127:0] value;
    bit         seen_corr;
    bit         seen_ue;
    u_host.rd_wait(3'(bank / 4), 2'(bank % 4), col, value, seen_corr, seen_ue);
    if (value !== data || seen_corr !== corr || seen_ue !== ue)
      check_fail($sformatf("%s: read of bank %0d col %h returned %h corr %b ue %b, expected %h corr %b ue %b", where,
                           bank, col, value, seen_corr, seen_ue, data, corr, ue));
  endtask

  // A write to bank b, WR when the mask is not given
  task automatic x4_write(int bank, bit [6:0] col, bit [127:0] data, int mask = -1);
    if (mask < 0) u_host.wr(3'(bank / 4), 2'(bank % 4), col, data);
    else u_host.wrm(3'(bank / 4), 2'(bank % 4), col, data, 16'(mask));
  endtask

  task automatic x4_array_check(bit [4:0] bank, bit [17:0] prow, bit [5:0] codeword, bit [135:0] word, string where);
    if (u_array.peek(bank, prow, codeword) !== word)
      check_fail($sformatf("%s: array bank %0d row %h codeword %0d holds %h, expected %h", where, bank, prow, codeword,
                           u_array.peek(bank, prow, codeword), word));
  endtask

  // A codeword of random data whose check byte decodes to the given mark,
  // with one more flip at position flip unless it is negative
  task automatic x4_plant_mark(int bank, int row, int col, bit [1:0] mark, int flip);
    bit [135:0] word;
    word = u_ref.encode(random_data());
    word[135:128] ^= u_ref.mark_syndrome(mark);
    if (flip >= 0) word[flip] = ~word[flip];
    plant_word(5'(bank), u_ref.map_row(5'(bank), 17'(row)), 6'(col), word);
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
    x4_check_org(1'b1, "after init");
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
    x4_check_org(1'b1, "after the traffic");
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
    x4_check_org(1'b1, "after init");
    for (int g = 0; g < 8; g++) u_host.act(3'(g), 2'd2, 17'(10 + g));
    for (int i = 0; i < 128; i++) u_host.wr(3'(i % 8), 2'd2, 7'(i / 8), random_data());
    u_host.drain();
    reset_mid_traffic(1'b1);
    x4_check_org(1'b1, "after init following the reset");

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
    x4_check_org(captured, {where, ", after init"});
    if (org_x4 == captured) check_fail($sformatf("%s: strap not left at the other organization", where));
  endtask

  localparam bit [4:0]  STRAP_BANK_A = 5'd6;
  localparam bit [4:0]  STRAP_BANK_B = 5'd21;
  localparam bit [17:0] STRAP_ROW    = 18'd3;

  task automatic strap_open_banks();
    u_host.act(3'(STRAP_BANK_A / 4), 2'(STRAP_BANK_A % 4), 17'(STRAP_ROW));
    u_host.act(3'(STRAP_BANK_B / 4), 2'(STRAP_BANK_B % 4), 17'(STRAP_ROW));
  endtask

  task automatic test_x4_strap();
    localparam bit [4:0]  BANK_A = STRAP_BANK_A;
    localparam bit [4:0]  BANK_B = STRAP_BANK_B;
    localparam bit [17:0] ROW    = STRAP_ROW;
    bit [127:0] data_a;
    bit [127:0] data_b;
    bit [127:0] data_c;
    bit [127:0] fresh;
    bit [127:0] word9;
    bit [127:0] word10;
    bit [127:0] word20;
    bit [135:0] marked;
    int         first;
    int         second;

    data_a = random_data();
    data_b = random_data();
    data_c = random_data();

    // x8, then the strap raised out of reset
    start_block_org(1'b0, 2);
    x4_check_org(1'b0, "x8 after init");
    strap_open_banks();
    set_strap(1'b1);
    repeat (20) @(posedge clk);
    x4_check_org(1'b0, "x8 with the strap raised");
    // col[6] is ignored in x8
    x4_write(BANK_A, 7'h49, data_a);
    x4_write(BANK_B, 7'd10, data_b);
    x4_write(BANK_A, 7'd11, data_c);
    u_host.drain();
    x4_array_check(BANK_A, ROW, 6'd9, u_ref.encode(data_a), "x8 WR with col[6] set");
    x4_array_check(BANK_B, ROW, 6'd10, u_ref.encode(data_b), "x8 WR");
    x4_array_check(BANK_A, ROW, 6'd11, u_ref.encode(data_c), "x8 WR");
    x4_read_check(BANK_A, 7'd9, data_a, 1'b0, 1'b0, "x8 with the strap raised");
    x4_read_check(BANK_A, 7'h4B, data_c, 1'b0, 1'b0, "x8 with the strap raised, col[6] set");
    fresh = random_data();
    word9 = merge(data_a, fresh, 16'h0FF0);
    x4_write(BANK_A, 7'd9, fresh, 16'h0FF0);
    u_host.drain();
    x4_read_check(BANK_A, 7'd9, word9, 1'b0, 1'b0, "x8 WRM with the strap raised");

    // x4 captured from the single cycle in which the strap was high
    strap_reset(1'b1, 1'b0, 2, "x4 reset, STATUS in R+2");
    strap_open_banks();
    for (int h = 0; h < 2; h++) begin
      x4_read_check(BANK_A, x4_col(9, h), x4_half(word9, h), 1'b0, 1'b0, "x4 read of an x8 write");
      x4_read_check(BANK_A, x4_col(11, h), x4_half(data_c, h), 1'b0, 1'b0, "x4 read of an x8 write");
    end
    fresh  = random_data();
    word10 = {fresh[63:0], data_b[63:0]};
    x4_write(BANK_B, x4_col(10, 1), fresh);
    u_host.drain();
    x4_array_check(BANK_B, ROW, 6'd10, u_ref.encode(word10), "x4 WR of the high half");
    x4_read_check(BANK_B, x4_col(10, 0), x4_half(word10, 0), 1'b0, 1'b0, "x4 read after WR");
    x4_read_check(BANK_B, x4_col(10, 1), x4_half(word10, 1), 1'b0, 1'b0, "x4 read after WR");

    // A mark written in x4: WR of the low half onto a double error with both
    // halves unknown
    flagged_pair(first, second, 1'b1);
    marked = u_ref.encode(random_data());
    plant_word(BANK_A, ROW, 6'd20, marked);
    plant_flip(BANK_A, ROW, 6'd20, first);
    plant_flip(BANK_A, ROW, 6'd20, second);
    marked = u_ref.peek(BANK_A, ROW, 6'd20);
    fresh  = random_data();
    word20 = {marked[127:64], fresh[63:0]};
    x4_write(BANK_A, x4_col(20, 0), fresh);
    u_host.drain();
    marked = u_ref.encode(word20);
    marked[135:128] ^= u_ref.mark_syndrome(2'b10);
    x4_array_check(BANK_A, ROW, 6'd20, marked, "x4 WR of the low half onto a double error");
    x4_read_check(BANK_A, x4_col(20, 0), x4_half(word20, 0), 1'b0, 1'b0, "written half");
    x4_read_check(BANK_A, x4_col(20, 1), x4_half(word20, 1), 1'b0, 1'b1, "marked half");

    // x8 again, STATUS read in R+3 with the strap already back high
    strap_reset(1'b0, 1'b1, 3, "x8 reset, STATUS in R+3");
    strap_open_banks();
    x4_read_check(BANK_B, 7'd10, word10, 1'b0, 1'b0, "x8 read of an x4 write");
    x4_read_check(BANK_A, 7'h54, word20, 1'b0, 1'b1, "x8 read of an x4 mark");
    // Replacing every byte of the marked high half clears the mark
    fresh  = random_data();
    word20 = merge(word20, fresh, 16'h00FF);
    x4_write(BANK_A, 7'd20, fresh, 16'h00FF);
    u_host.drain();
    x4_array_check(BANK_A, ROW, 6'd20, u_ref.encode(word20), "x8 WRM replacing the marked half");
    x4_read_check(BANK_A, 7'd20, word20, 1'b0, 1'b0, "x8 read after the mark was cleared");
    data_c = random_data();
    x4_write(BANK_B, 7'd12, data_c);
    u_host.drain();
    x4_array_check(BANK_B, ROW, 6'd12, u_ref.encode(data_c), "x8 WR after the switch back");

    // x4 again, STATUS read in R+3
    strap_reset(1'b1, 1'b0, 3, "x4 reset, STATUS in R+3");
    u_host.act(3'(BANK_B / 4), 2'(BANK_B % 4), 17'(ROW));
    for (int h = 0; h < 2; h++)
      x4_read_check(BANK_B, x4_col(12, h), x4_half(data_c, h), 1'b0, 1'b0, "x4 read of an x8 write");
    fresh  = random_data();
    data_c = merge(data_c, {fresh[63:0], 64'd0}, 16'h3CFF);
    x4_write(BANK_B, x4_col(12, 1), fresh, 16'hA53C);
    u_host.drain();
    x4_array_check(BANK_B, ROW, 6'd12, u_ref.encode(data_c), "x4 WRM of the high half");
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
    bit [1:0]    marks [int];
    int          bank;
    int          slots;
    int          host_cols;

    start_block_org(1'b1, 2);
    x4_check_org(1'b1, "after init");

    // The worst row, bank 6 row 0: three corrected, a flagged double and a
    // low mark
    for (int c = 1; c <= 3; c++) plant_corrected(WORST, 0, c);
    plant_uncorrectable(WORST, 0, 4);
    x4_plant_mark(WORST, 0, 5, 2'b01, -1);
    marks[WORST] = 2'b01;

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
      marks[bank] = 2'(1 + i % 3);
      x4_plant_mark(bank, 0, 40, marks[bank], -1);
      bank++;
    end
    for (int i = 0; i < 4; i++) begin
      x4_plant_mark(bank, 0, $urandom % 64, 2'(1 + $urandom % 3), x4_data_bit(i < 2));
      bank++;
    end
    if (bank != WRITTEN) check_fail($sformatf("planted codewords end at bank %0d", bank));

    // Two marks written by x4 writes onto double errors with both halves
    // unknown in bank 23
    plant_uncorrectable(WRITTEN, 0, 20, 1'b1);
    plant_uncorrectable(WRITTEN, 0, 21, 1'b1);
    u_host.act(3'(WRITTEN / 4), 2'(WRITTEN % 4), 17'd0);
    x4_write(WRITTEN, x4_col(20, 0), random_data());
    x4_write(WRITTEN, x4_col(21, 1), random_data());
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

    // Halves outside a mark read clean, marked halves uncorrectable
    foreach (marks[b]) begin
      bit [135:0] word;
      word = u_array.peek(5'(b), 18'd0, (b == WORST) ? 6'd5 : 6'd40);
      u_host.act(3'(b / 4), 2'(b % 4), 17'd0);
      for (int h = 0; h < 2; h++)
        x4_read_check(b, x4_col((b == WORST) ? 5 : 40, h), x4_half(word[127:0], h), 1'b0,
                      marks[b][h], "marked codeword after the pass");
    end
    u_host.prea();
  endtask
