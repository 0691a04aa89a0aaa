// ============================================================================
// uod_tests_chk.sv : self-checking trees and CHK_FAULT
// ============================================================================

  localparam bit [2:0] CHK_BG  = 3'd5;
  localparam bit [1:0] CHK_BA  = 2'd1;
  localparam bit [4:0] CHK_BANK = {CHK_BG, CHK_BA};
  localparam bit [16:0] CHK_ROW = 17'd77;

  // Column field of a codeword and half in the captured organization
  function automatic bit [6:0] chk_col(int codeword, int half);
    return u_ref.org_x4 ? 7'({codeword[5:0], half[0]}) : 7'(codeword);
  endfunction

  // First data bit whose column holds check bit j, so that flipping it
  // flips check bit j
  function automatic int chk_partner(int j);
    for (int p = 0; p < UOD_DATA_W; p++) if (u_ref.h_col[p][j]) return p;
    return -1;
  endfunction

  // Data bit to flip so that codeword bit k changes
  function automatic int chk_flip_for(int k);
    return (k < UOD_DATA_W) ? k : chk_partner(k - UOD_DATA_W);
  endfunction

  // CHK_FAULT read low byte first, compared with the model by the scoreboard
  task automatic chk_read_fault(output bit [15:0] value);
    bit [31:0] both;
    u_host.regr_n(CHK_REG_FAULT, 2, both);
    value = both[15:0];
  endtask

  task automatic chk_clear();
    u_host.regw(CHK_REG_CMD, 8'h01);
  endtask

  // Every pulse of the accesses so far has reached CHK_FAULT
  task automatic chk_settle();
    u_host.drain();
    repeat (4) @(posedge clk);
  endtask

  task automatic chk_expect_fault(bit [15:0] expected, string where);
    bit [15:0] seen;
    chk_settle();
    chk_read_fault(seen);
    if (seen !== expected) check_fail($sformatf("%s: CHK_FAULT %h, expected %h", where, seen, expected));
  endtask

  task automatic chk_open_bank();
    u_host.act(CHK_BG, CHK_BA, CHK_ROW);
  endtask

  // Forcing names nets inside the block, which a netlist need not keep, so
  // the forced-fault tests stay out of gate-level runs.
`ifndef UOD_GLS
  // ==========================================================================
  // Forced faults
  // ==========================================================================
  typedef struct {
    int faults;
    int excited;
    int detected;
  } chk_tally_t;

  // One access of the traffic after a fault. A write sets data bit flip of
  // the base data (none for -1) in the half that holds it, a read returns
  // the half that holds the bit.
  task automatic chk_fault_access(bit write, int codeword, bit [127:0] base, int flip, int bit_of_interest);
    bit [127:0] data;
    int         half;
    data = base;
    if (flip >= 0) data[flip] = ~data[flip];
    half = (bit_of_interest >= 0 && bit_of_interest < UOD_DATA_W) ? bit_of_interest / 64 : 0;
    if (write) begin
      if (u_ref.org_x4) u_host.wr(CHK_BG, CHK_BA, chk_col(codeword, half), {64'd0, data[64*half +: 64]});
      else u_host.wr(CHK_BG, CHK_BA, chk_col(codeword, 0), data);
    end else begin
      u_host.rd(CHK_BG, CHK_BA, chk_col(codeword, half));
    end
  endtask

  // Forces one stuck bit, runs three accesses that read CHK_FAULT after
  // each, and releases the fault. The first two accesses differ at the
  // forced site, so one of them alters the checked codeword or syndrome.
  task automatic chk_one_fault(int site, int position, bit value, int kind, inout chk_tally_t tally);
    bit [127:0] base;
    bit [15:0]  seen;
    bit         write;
    bit         first_seen;
    int         codewords [3];
    int         flips [3];
    int         target;
    string      where;

    write = (site == FAULT_ENC_CHECK || site == FAULT_WRITE_REG);
    base  = u_ref.peek(CHK_BANK, u_ref.bank_prow[CHK_BANK], 0);
    where = $sformatf("site %0d bit %0d stuck at %0d", site, position, value);

    // Writes go to codeword 40 with the base data and with the data bit
    // that changes the forced bit. Reads use the prepared codewords.
    target = (site == FAULT_ENC_CHECK) ? UOD_DATA_W + position : position;
    if (write) begin
      codewords = '{40, 40, 40};
      flips     = '{-1, chk_flip_for(target), ($urandom % UOD_DATA_W)};
    end else if (site == FAULT_SYNDROME) begin
      codewords = '{0, 10 + position, 1};
      flips     = '{-1, -1, -1};
    end else begin
      codewords = '{0, (position < UOD_DATA_W) ? 1 : 2 + position - UOD_DATA_W, 20};
      flips     = '{-1, -1, -1};
    end

    u_chk.force_fault(site, position, value);
    repeat (2) @(posedge clk);
    tally.faults++;
    first_seen = 0;
    for (int i = 0; i < 3; i++) begin
      chk_fault_access(write, codewords[i], base, flips[i], write ? chk_flip_for(target) : target);
      chk_settle();
      chk_read_fault(seen);
      if (u_ref.fault_excited && !first_seen) begin
        first_seen = 1;
        tally.excited++;
        if (seen[kind] && seen[15:8] == 8'd1) tally.detected++;
        else check_fail($sformatf("%s: first altering access not reported, CHK_FAULT %h", where, seen));
      end
    end
    if (!first_seen) check_fail($sformatf("%s: no access altered the forced site", where));
    u_chk.release_fault();
    chk_clear();
    chk_expect_fault(16'h0000, {where, ", after the release and clear"});
  endtask

  task automatic chk_report_tally(string name, chk_tally_t tally);
    $display("tb: forced faults %s: %0d faults, %0d altered an access, %0d reported on the first altering access",
             name, tally.faults, tally.excited, tally.detected);
    $display("METRIC chk_%s_faults %0d", name, tally.faults);
    $display("METRIC chk_%s_detected_first %0d", name, tally.detected);
  endtask

  // --------------------------------------------------------------------------
  // Stuck-at 0 and 1 on every encoder check-bit output, syndrome bit, array
  // write register bit and result bus bit
  // --------------------------------------------------------------------------
  task automatic test_chk_forced_faults();
    chk_tally_t enc;
    chk_tally_t syn;
    chk_tally_t write_reg;
    chk_tally_t result;
    bit [127:0] base;
    bit [127:0] data;
    bit [135:0] word;

    start_block(2);
    chk_open_bank();
    enc       = '{0, 0, 0};
    syn       = '{0, 0, 0};
    write_reg = '{0, 0, 0};
    result    = '{0, 0, 0};

    // Prepared codewords: 0 the base data, 1 its complement, 2 to 9 the base
    // with the partner bit of check bit j flipped, 10 to 17 the base with
    // check bit j flipped in the array, 20 random, 40 written by the tests
    base = random_data();
    plant_word(CHK_BANK, u_ref.bank_prow[CHK_BANK], 6'd0, u_ref.encode(base));
    plant_word(CHK_BANK, u_ref.bank_prow[CHK_BANK], 6'd1, u_ref.encode(~base));
    for (int j = 0; j < 8; j++) begin
      data = base;
      data[chk_partner(j)] = ~data[chk_partner(j)];
      plant_word(CHK_BANK, u_ref.bank_prow[CHK_BANK], 6'(2 + j), u_ref.encode(data));
      word = u_ref.encode(base);
      word[UOD_DATA_W + j] = ~word[UOD_DATA_W + j];
      plant_word(CHK_BANK, u_ref.bank_prow[CHK_BANK], 6'(10 + j), word);
    end
    plant_word(CHK_BANK, u_ref.bank_prow[CHK_BANK], 6'd20, u_ref.encode(random_data()));
    plant_word(CHK_BANK, u_ref.bank_prow[CHK_BANK], 6'd40, u_ref.encode(base));

    for (int j = 0; j < 8; j++)
      for (int v = 0; v < 2; v++) chk_one_fault(FAULT_ENC_CHECK, j, 1'(v), CHK_WRITE, enc);
    for (int j = 0; j < 8; j++)
      for (int v = 0; v < 2; v++) chk_one_fault(FAULT_SYNDROME, j, 1'(v), CHK_READ, syn);
    for (int k = 0; k < UOD_CW_W; k++)
      for (int v = 0; v < 2; v++) chk_one_fault(FAULT_WRITE_REG, k, 1'(v), CHK_WRITE, write_reg);
    for (int k = 0; k < UOD_CW_W; k++)
      for (int v = 0; v < 2; v++) chk_one_fault(FAULT_RESULT, k, 1'(v), CHK_READ, result);

    chk_report_tally("encoder_check_bits", enc);
    chk_report_tally("syndrome_bits", syn);
    chk_report_tally("write_register", write_reg);
    chk_report_tally("result_bus", result);
    u_host.pre(CHK_BG, CHK_BA);
  endtask

  // --------------------------------------------------------------------------
  // Design review case SC-1: a stuck result bit in the known half of a
  // half-marked codeword (x4), and a stuck syndrome bit that makes a
  // correctable codeword uncorrectable and a clean one miscorrected
  // --------------------------------------------------------------------------
  task automatic test_chk_sc1();
    bit [127:0] data;
    bit [135:0] word;
    bit [127:0] value;
    bit [15:0]  seen;
    bit [7:0]   changed;
    bit         corr;
    bit         ue;
    int         first;
    int         second;
    int         position;
    int         stuck_bit;
    int         cases;

    start_block(2);
    chk_open_bank();

    if (u_ref.org_x4) begin
      // A WR of one half onto a codeword with both halves unknown marks the
      // other half with the fill
      for (int known = 0; known < 2; known++)
        for (int trial = 0; trial < 4; trial++) begin
          int codeword;
          codeword = 8 * known + trial;
          do begin
            first  = $urandom % UOD_CW_W;
            second = $urandom % UOD_CW_W;
            word   = u_ref.encode(random_data()) ^ (136'(1) << first) ^ (136'(1) << second);
          end while (first == second || u_ref.unknown_halves(word) != 2'b11);
          plant_word(CHK_BANK, u_ref.bank_prow[CHK_BANK], 6'(codeword), word);
          u_host.wr(CHK_BG, CHK_BA, chk_col(codeword, known), {64'd0, random_data()});
          chk_settle();
          word = u_array.peek(CHK_BANK, u_ref.bank_prow[CHK_BANK], 6'(codeword));
          if (u_ref.unknown_halves(word) != (known ? 2'b01 : 2'b10))
            check_fail($sformatf("codeword %0d: no half mark after the WR of half %0d, syndrome %h", codeword, known,
                                 u_ref.syndrome(word)));

          // Stuck bit in the known half, at a value that alters it
          position = 64 * known + $urandom % 64;
          u_chk.force_fault(FAULT_RESULT, position, ~word[position]);
          repeat (2) @(posedge clk);
          u_host.rd_wait(CHK_BG, CHK_BA, chk_col(codeword, known), value, corr, ue);
          chk_settle();
          chk_read_fault(seen);
          if (!seen[CHK_READ] || seen[15:8] != 8'd1 || ue)
            check_fail($sformatf("SC-1 known half %0d bit %0d: CHK_FAULT %h ue %b, expected a read check failure", known,
                                 position, seen, ue));
          u_chk.release_fault();
          chk_clear();
          chk_expect_fault(16'h0000, "SC-1 after the release");
        end
    end

    // A correctable codeword whose syndrome turns into an even non-column,
    // and a clean codeword whose syndrome turns into a check column
    cases = 0;
    for (int trial = 0; trial < 64 && cases < 6; trial++) begin
      position  = $urandom % UOD_DATA_W;
      stuck_bit = $urandom % 8;
      changed   = u_ref.h_col[position] ^ (8'(1) << stuck_bit);
      if (changed == 0 || u_ref.syn_to_pos[changed] >= 0) continue;
      data = random_data();
      word = u_ref.encode(data);
      word[position] = ~word[position];
      plant_word(CHK_BANK, u_ref.bank_prow[CHK_BANK], 6'(30 + cases), word);
      plant_word(CHK_BANK, u_ref.bank_prow[CHK_BANK], 6'(50 + cases), u_ref.encode(data));
      u_chk.force_fault(FAULT_SYNDROME, stuck_bit, ~u_ref.h_col[position][stuck_bit]);
      repeat (2) @(posedge clk);

      u_host.rd_wait(CHK_BG, CHK_BA, chk_col(30 + cases, position / 64), value, corr, ue);
      chk_settle();
      chk_read_fault(seen);
      if (!ue || corr || !seen[CHK_READ] || seen[15:8] != 8'd1)
        check_fail($sformatf("correctable bit %0d, syndrome bit %0d stuck: corr %b ue %b CHK_FAULT %h, expected uncorrectable and reported",
                             position, stuck_bit, corr, ue, seen));
      u_chk.release_fault();
      chk_clear();
      chk_expect_fault(16'h0000, "after the correctable case");

      u_chk.force_fault(FAULT_SYNDROME, stuck_bit, 1'b1);
      repeat (2) @(posedge clk);
      u_host.rd_wait(CHK_BG, CHK_BA, chk_col(50 + cases, 0), value, corr, ue);
      chk_settle();
      chk_read_fault(seen);
      if (!corr || ue || !seen[CHK_READ] || seen[15:8] != 8'd1)
        check_fail($sformatf("clean codeword, syndrome bit %0d stuck at 1: corr %b ue %b CHK_FAULT %h, expected corrected and reported",
                             stuck_bit, corr, ue, seen));
      u_chk.release_fault();
      chk_clear();
      chk_expect_fault(16'h0000, "after the clean case");
      cases++;
    end
    if (cases < 6) check_fail($sformatf("only %0d syndrome cases found", cases));
    u_host.pre(CHK_BG, CHK_BA);
  endtask
`endif

  // ==========================================================================
  // Checker test
  // ==========================================================================
  // Mixed traffic on the open bank: returns the checks that it makes of each
  // kind, counted from the rules of the checks
  task automatic chk_traffic(int accesses, output int write_checks, output int read_checks);
    int op;
    write_checks = 0;
    read_checks  = 0;
    for (int i = 0; i < accesses; i++) begin
      op = $urandom % 3;
      case (op)
        0: begin
          u_host.rd(CHK_BG, CHK_BA, chk_col($urandom % 16, $urandom % 2));
          read_checks++;
        end
        1: begin
          u_host.wr(CHK_BG, CHK_BA, chk_col($urandom % 16, $urandom % 2), random_data());
          write_checks++;
          if (u_ref.org_x4) read_checks++;
        end
        default: begin
          u_host.wrm(CHK_BG, CHK_BA, chk_col($urandom % 16, $urandom % 2), random_data(), 16'($urandom));
          write_checks++;
          read_checks++;
        end
      endcase
    end
  endtask

  // --------------------------------------------------------------------------
  // Each checker tested at the eight check-bit positions and two data
  // positions, then the enable cleared in mid-traffic
  // --------------------------------------------------------------------------
  task automatic test_chk_selftest();
    int         positions [$];
    int         write_checks;
    int         read_checks;
    int         expected;
    bit [15:0]  seen;

    start_block(2);
    chk_open_bank();
    for (int c = 0; c < 16; c++) u_host.wr(CHK_BG, CHK_BA, chk_col(c, 0), random_data());
    if (u_ref.org_x4) for (int c = 0; c < 16; c++) u_host.wr(CHK_BG, CHK_BA, chk_col(c, 1), random_data());
    chk_settle();
    positions = '{128, 129, 130, 131, 132, 133, 134, 135, 5, 100};

    for (int kind = 0; kind < 2; kind++)
      foreach (positions[i]) begin
        u_host.regw(CHK_REG_TPOS, 8'(positions[i]));
        u_host.regw(CHK_REG_TEST, 8'(1 << kind));
        repeat (2) @(posedge clk);
        chk_traffic(12, write_checks, read_checks);
        chk_settle();
        chk_read_fault(seen);
        expected = (kind == CHK_WRITE) ? write_checks : read_checks;
        if (seen[15:8] != 8'(expected) || seen[1:0] != ((expected != 0) ? 2'(1 << kind) : 2'b00))
          check_fail($sformatf("%s test at bit %0d: CHK_FAULT %h, expected %0d failed checks",
                               kind == CHK_WRITE ? "write" : "read", positions[i], seen, expected));

        // The enable cleared while traffic runs: the model places the last
        // failing check by the w+1 rule, and CHK_FAULT must then stay still.
        // At RTL the monitor also allows no later pulse.
        chk_clear();
        fork
          chk_traffic(10, write_checks, read_checks);
          begin
            repeat (4 + i % 12) @(posedge clk);
            u_host.regw(CHK_REG_TEST, 8'h00);
          end
        join
        chk_settle();
        chk_read_fault(seen);
        chk_traffic(6, write_checks, read_checks);
        chk_expect_fault(seen, "traffic after the enable cleared");
        chk_clear();
      end

    // A position above 135 inverts nothing
    u_host.regw(CHK_REG_TPOS, 8'd136);
    u_host.regw(CHK_REG_TEST, 8'h03);
    chk_traffic(8, write_checks, read_checks);
    chk_expect_fault(16'h0000, "both tests at bit 136");
    u_host.regw(CHK_REG_TEST, 8'h00);
    u_host.pre(CHK_BG, CHK_BA);
  endtask

  // ==========================================================================
  // No false pulse
  // ==========================================================================
  // Writes under check-bit override and injection, reads under bypass, and
  // a whole automatic ECS pass over planted single and double errors. With
  // the write test enabled, only the unaltered writes fail. The test modes
  // change only with no write in flight, because the model applies them to
  // the writes issued after the register write.
  task automatic test_chk_no_false();
    localparam int K = 0;
    int          slots;
    int          first;
    int          second;
    bit [15:0]   seen;

    start_block(2);
    chk_open_bank();
    for (int c = 0; c < 16; c++) u_host.wr(CHK_BG, CHK_BA, chk_col(c, 0), random_data());
    chk_settle();

    // Override and injection
    for (int pass = 0; pass < 2; pass++) begin
      if (pass == 1) begin
        u_host.regw(CHK_REG_TPOS, 8'd131);
        u_host.regw(CHK_REG_TEST, 8'h01);
      end
      u_host.regw(UOD_REG_ECC_CHK, 8'($urandom));
      u_host.regw(UOD_REG_ECC_CTL, 8'h02);
      for (int i = 0; i < 8; i++)
        if (i % 2) u_host.wr(CHK_BG, CHK_BA, chk_col(i, i % 2), random_data());
        else u_host.wrm(CHK_BG, CHK_BA, chk_col(i, 0), random_data(), 16'($urandom));
      chk_settle();
      u_host.regw(UOD_REG_ECC_CTL, 8'h00);
      for (int i = 0; i < 6; i++) begin
        chk_settle();
        u_host.regw(UOD_REG_ECC_POS0, (i == 5) ? 8'd200 : 8'($urandom % UOD_CW_W));
        u_host.regw(UOD_REG_ECC_POS1, (i >= 4) ? 8'd140 : 8'($urandom % UOD_CW_W));
        u_host.regw(UOD_REG_ECC_CTL, (i % 2) ? 8'h0C : 8'h04);
        if (i % 3 == 0) u_host.wrm(CHK_BG, CHK_BA, chk_col(8 + i, 1), random_data(), 16'($urandom));
        else u_host.wr(CHK_BG, CHK_BA, chk_col(8 + i, 0), random_data());
      end
      if (pass == 1) begin
        // One unaltered write, which the enabled test fails
        chk_settle();
        u_host.wr(CHK_BG, CHK_BA, chk_col(15, 0), random_data());
        chk_expect_fault({8'd1, 8'h01}, "write test with altered writes and one plain write");
        u_host.regw(CHK_REG_TEST, 8'h00);
        chk_clear();
      end else begin
        chk_expect_fault(16'h0000, "writes under override and injection");
      end
    end

    // Reads under bypass of clean, corrected and flagged codewords
    for (int c = 0; c < 16; c++) begin
      if (c % 3 == 1) plant_flip(CHK_BANK, u_ref.bank_prow[CHK_BANK], 6'(c), $urandom % UOD_CW_W);
      if (c % 3 == 2) begin
        flagged_pair(first, second);
        plant_flip(CHK_BANK, u_ref.bank_prow[CHK_BANK], 6'(c), first);
        plant_flip(CHK_BANK, u_ref.bank_prow[CHK_BANK], 6'(c), second);
      end
    end
    u_host.regw(UOD_REG_ECC_CTL, 8'h01);
    for (int c = 0; c < 16; c++) u_host.rd(CHK_BG, CHK_BA, chk_col(c, c % 2));
    chk_settle();
    u_host.regw(UOD_REG_ECC_CTL, 8'h00);
    chk_expect_fault(16'h0000, "reads under bypass");
    u_host.pre(CHK_BG, CHK_BA);

    // A whole ECS pass over single and double errors
    for (int b = 0; b < 32; b += 3) begin
      plant_corrected(b, 0, b % 64);
      plant_uncorrectable(b, 0, (b + 7) % 64);
      plant_errors(b, 0, (b + 20) % 64, UOD_DATA_W + b % 8, -1);
    end
    ecs_auto_setup(K, 1);
    ecs_watch_clear();
    ecs_refab_pass(8 * 32, slots);
    u_host.regw(UOD_REG_ECS_CTL, {6'd0, UOD_ECS_OFF});
    chk_expect_fault(16'h0000, "after an ECS pass");
    if (ecs_errors != 0) check_fail($sformatf("%0d ECS watch errors", ecs_errors));
  endtask

  // ==========================================================================
  // Count rules
  // ==========================================================================
  task automatic test_chk_count();
    bit [15:0] seen;
    longint    issued;
`ifndef UOD_GLS
    longint    both_before;
`endif

    start_block(2);
    chk_open_bank();
    u_host.act(3'd2, 2'd0, 17'd9);
    for (int c = 0; c < 64; c++) u_host.wr(CHK_BG, CHK_BA, chk_col(c, 0), random_data());
    for (int c = 0; c < 4; c++) u_host.wr(3'd2, 2'd0, chk_col(c, 0), random_data());

    // Saturation at 255
    u_host.regw(CHK_REG_TPOS, 8'd130);
    u_host.regw(CHK_REG_TEST, 8'h02);
    for (int i = 0; i < 250; i++) u_host.rd(CHK_BG, CHK_BA, chk_col(i % 64, 0));
    chk_expect_fault({8'd250, 8'h02}, "250 failed reads");
    for (int i = 0; i < 10; i++) u_host.rd(CHK_BG, CHK_BA, chk_col(i % 64, 0));
    chk_expect_fault({8'd255, 8'h02}, "260 failed reads");
    u_host.regw(CHK_REG_TEST, 8'h00);
    chk_clear();
    chk_expect_fault(16'h0000, "after the clear");

    // Both checks failing in one cycle: a WR's write check and the read
    // check of a RD in the next cycle, in another bank group, fall together
    u_host.regw(UOD_REG_T_WTR_S, 8'd1);
    u_host.regw(CHK_REG_TEST, 8'h03);
`ifndef UOD_GLS
    both_before = u_chk.both_pulse_cycles;
`endif
    for (int i = 0; i < 4; i++) begin
      fork
        u_host.wr(CHK_BG, CHK_BA, chk_col(i, 0), random_data());
        begin
          @(negedge clk);
          u_host.rd(3'd2, 2'd0, chk_col(i, 0));
        end
      join
    end
    chk_expect_fault({8'd8, 8'h03}, "four WR and RD pairs with both tests");
`ifndef UOD_GLS
    if (u_chk.both_pulse_cycles - both_before != 4)
      check_fail($sformatf("%0d cycles with both pulses, expected 4", u_chk.both_pulse_cycles - both_before));
`endif
    u_host.regw(CHK_REG_TEST, 8'h00);
    u_host.regw(UOD_REG_T_WTR_S, 8'(UOD_TWTRS_RST));
    chk_clear();

    // A clear in cycles t+4 to t+8 of a failing RD in cycle t, whose pulse
    // is in cycle t+6: the pulse survives a clear in its own cycle or earlier
    u_host.regw(CHK_REG_TEST, 8'h02);
    for (int offset = 4; offset <= 8; offset++) begin
      for (int i = 0; i < 3; i++) u_host.rd(CHK_BG, CHK_BA, chk_col(i, 0));
      chk_settle();
      u_host.rd(CHK_BG, CHK_BA, chk_col(5, 0));
      issued = u_host.last_cycle;
      wait (cycle == issued + offset);
      chk_clear();
      if (u_host.reg_cycle != issued + offset)
        check_fail($sformatf("clear in cycle %0d, expected %0d", u_host.reg_cycle, issued + offset));
      chk_expect_fault((offset <= 6) ? {8'd1, 8'h02} : 16'h0000, $sformatf("clear at RD cycle + %0d", offset));
      chk_clear();
    end
    u_host.regw(CHK_REG_TEST, 8'h00);
    u_host.prea();
  endtask

  // ==========================================================================
  // Reset
  // ==========================================================================
  // Reset in mid-traffic with both tests enabled: the registers read zero in
  // the first cycle after reset, and the first access the block accepts
  // after init is checked
  task automatic test_chk_reset();
    bit [7:0] data;
    int       write_checks;
    int       read_checks;
    longint   release_cycle;

    start_block(2);
    chk_open_bank();
    u_host.regw(CHK_REG_TPOS, 8'd133);
    u_host.regw(CHK_REG_TEST, 8'h03);
    fork
      chk_traffic(200, write_checks, read_checks);
      begin
        repeat (100 + $urandom % 50) @(posedge clk);
        #0.1ns;
      end
    join_any
    disable fork;
    u_host.flush();
    u_host.host_row_valid = 1'b0;
    u_host.host_col_valid = 1'b0;
    u_host.reg_req        = 1'b0;
    enter_reset();
    repeat (4) @(negedge clk);
    leave_reset();
    release_cycle = cycle;
    wait (cycle == u_ref.accept_from);

    u_host.regr(CHK_REG_TEST, data);
    if (u_host.reg_cycle != release_cycle + 2)
      check_fail($sformatf("first register read in cycle %0d, expected R+2 = %0d", u_host.reg_cycle, release_cycle + 2));
    if (data != 0) check_fail($sformatf("CHK_TEST %h after reset", data));
    u_host.regr(CHK_REG_TPOS, data);
    if (data != 0) check_fail($sformatf("CHK_TPOS %h after reset", data));
    u_host.regr(CHK_REG_FAULT, data);
    if (data != 0) check_fail($sformatf("CHK_FAULT low byte %h after reset", data));
    u_host.regr(CHK_REG_FAULT + 1, data);
    if (data != 0) check_fail($sformatf("CHK_FAULT count %h after reset", data));
    repeat (40) @(posedge clk);
    chk_expect_fault(16'h0000, "40 cycles after reset");

    // The first column access after init, a WR under the write test
    u_host.regw(CHK_REG_TPOS, 8'd128);
    u_host.regw(CHK_REG_TEST, 8'h01);
    init_block(2);
    chk_open_bank();
    u_host.wr(CHK_BG, CHK_BA, chk_col(3, 0), random_data());
    chk_expect_fault({8'd1, 8'h01}, "first write after reset");
    u_host.regw(CHK_REG_TEST, 8'h00);
    u_host.rd(CHK_BG, CHK_BA, chk_col(3, 0));
    chk_expect_fault({8'd1, 8'h01}, "read with no test");
    u_host.pre(CHK_BG, CHK_BA);
  endtask
