// ============================================================================
// uod_tests_cover.sv : corner cases of the bound checkers' cover points
// ============================================================================

  // One REFSB slot on the banks of ba with no host traffic, banks reopened
  // on the host row afterwards
  task automatic cover_quiet_refsb(bit [1:0] ba, int host_row);
    for (int g = 0; g < 8; g++) if (u_ref.bank_open[g * 4 + ba]) u_host.pre(3'(g), ba);
    u_host.ref_sb(ba);
    ecs_wait_slots();
    for (int g = 0; g < 8; g++) u_host.act(3'(g), ba, 17'(host_row));
  endtask

  // --------------------------------------------------------------------------
  // ECS reads starved by host reads for a whole REFSB slot
  // --------------------------------------------------------------------------
  // Host reads take the column lane in every cycle of the slot, so the ECS
  // read requests are withdrawn when the budget runs out. The position must
  // not move for them: the next ECS read is the codeword after the last one
  // read before the starved slot.
  task automatic test_ecs_read_starved();
    localparam int HOSTROW = 8;
    bit [27:0] next_key;
    bit [1:0]  ba;
    bit [1:0]  other;
    longint    slot_end;
    int        mark;
    int        starved;
    int        host_reads;

    start_block(2);
    for (int i = 0; i < 6; i++) plant_corrected($urandom % 32, 0, $urandom % 64);
    for (int b = 0; b < 32; b++) u_host.act(3'(b / 4), 2'(b % 4), 17'(HOSTROW));
    ecs_auto_setup(0, 1);
    ecs_watch_clear();

    // Quiet slots until ECS has read a codeword
    for (int slot = 0; slot < 8 && ecs_order.size() == 0; slot++) cover_quiet_refsb(2'(slot), HOSTROW);
    if (ecs_order.size() == 0) begin
      check_fail("no ECS read in eight quiet REFSB slots");
      return;
    end
    next_key = ecs_order[ecs_order.size() - 1] + 1;
    ba       = next_key[7:6];
    other    = ba + 2'd1;

    // Starved slot on the banks of the next position
    for (int g = 0; g < 8; g++) if (u_ref.bank_open[g * 4 + ba]) u_host.pre(3'(g), ba);
    mark = ecs_order.size();
    u_host.ref_sb(ba);
    slot_end   = u_ref.slot_end[ba];
    host_reads = 0;
    while (cycle < slot_end) begin
      u_host.rd(3'(host_reads % 8), other, 6'(host_reads / 8));
      host_reads++;
    end
    ecs_wait_slots();
    starved = ecs_order.size() - mark;
    $display("tb: starved REFSB slot on ba %0d: %0d host reads, %0d ECS reads", ba, host_reads, starved);
    for (int g = 0; g < 8; g++) u_host.act(3'(g), ba, 17'(HOSTROW));

    // Quiet slot on the same banks
    cover_quiet_refsb(ba, HOSTROW);
    if (ecs_order.size() == mark)
      check_fail($sformatf("no ECS read in the quiet REFSB slot on ba %0d after the starved one", ba));
    else if (ecs_order[mark] != next_key)
      check_fail($sformatf("ECS went on at bank %0d row %0d col %0d, expected bank %0d row %0d col %0d",
                           ecs_order[mark][10:6], ecs_order[mark][27:11], ecs_order[mark][5:0], next_key[10:6],
                           next_key[27:11], next_key[5:0]));
    if (ecs_errors != 0) check_fail($sformatf("%0d ECS watch errors", ecs_errors));
    u_host.prea();
    u_host.regw(UOD_REG_ECS_CTL, {6'd0, UOD_ECS_OFF});
  endtask

  // --------------------------------------------------------------------------
  // Bypass set while an ECS job is reading
  // --------------------------------------------------------------------------
  // Results that return after bypass is seen are dropped and the position
  // stays on the first of them, so those codewords are read again in a later
  // slot. The pass must still count every error once and scrub every
  // corrected codeword.
  task automatic test_ecs_bypass_abort();
    localparam int RTHR = 1;
    ecs_result_t expected;
    bit [28:0]   cells [$];
    bit [135:0]  words [$];
    int          visits [bit [27:0]];
    int          twice;
    int          slots;
    longint      slot_end;

    start_block(2);
    for (int c = 0; c < 64; c += 3) plant_corrected(0, 0, c);
    plant_uncorrectable(0, 0, 40);
    plant_corrected(17, 0, 9);
    expected = ecs_predict(1, RTHR);
    ecs_errant_cells(1, cells, words);
    ecs_auto_setup(0, RTHR);
    ecs_watch_clear();

    // Bypass from the eighth ECS read of the first slot
    u_host.ref_ab();
    slot_end = u_ref.slot_end[0];
    while (ecs_order.size() < 8 && cycle < slot_end) @(posedge clk);
    if (ecs_order.size() < 8) check_fail("fewer than eight ECS reads in the first REFAB slot");
    u_host.regw(UOD_REG_ECC_CTL, 8'(1 << UOD_ECC_CTL_BYPASS));
    ecs_wait_slots();
    u_host.regw(UOD_REG_ECC_CTL, 8'd0);
    $display("tb: %0d ECS reads in the slot with bypass set", ecs_order.size());

    ecs_refab_pass(8 * 32, slots);
    ecs_check_snapshot(expected, 1, "pass with bypass in its first slot");
    ecs_check_array(cells, words, "pass with bypass in its first slot");

    // Every codeword read, the dropped ones exactly twice
    for (int i = 0; i < ecs_pass_reads(); i++) begin
      if (!visits.exists(ecs_order[i])) visits[ecs_order[i]] = 0;
      visits[ecs_order[i]]++;
    end
    twice = 0;
    for (int k = 0; k < 32 * 64; k++)
      if (!visits.exists(28'(k)) || visits[28'(k)] > 2)
        check_fail($sformatf("bank %0d col %0d read %0d times by ECS in the pass", k / 64, k % 64,
                             visits.exists(28'(k)) ? visits[28'(k)] : 0));
      else if (visits[28'(k)] == 2) twice++;
    if (twice == 0) check_fail("no codeword was read again after bypass");
    $display("tb: %0d codewords read again after bypass", twice);
    if (ecs_errors != 0) check_fail($sformatf("%0d ECS watch errors", ecs_errors));
    u_host.regw(UOD_REG_ECS_CTL, {6'd0, UOD_ECS_OFF});
  endtask

  // --------------------------------------------------------------------------
  // ECS_CMD clear in mid-row and swept across the cycle of a pass end
  // --------------------------------------------------------------------------
  // A clear zeroes the live counts and the tally of the row in progress, so
  // the snapshot of the next pass counts only codewords checked after it.
  // The first part clears the last row between two errors checked before and
  // two after. Each trial of the sweep then checks column 62 of that row (one
  // corrected error) and column 63, whose check ends the pass, with a clear
  // written a given number of cycles after that ECSM. A clear before the pass
  // end leaves a counted pass with nothing in it, and a clear in the same
  // cycle or later leaves everything at zero. A counted pass that holds the
  // error shows a pass end that won over the clear.
  task automatic test_ecs_clear_at_pass_end();
    localparam int TRIALS = 64;
    localparam int RTHR   = 1;
    ecs_result_t seen;
    ecs_result_t expected;
    ecs_result_t zero;
    ecs_result_t by_hand;
    bit [27:0]   last_key;
    bit [27:0]   key;
    int          passes;
    int          counted;
    int          cleared;
    int          mark;

    start_block(2);
    zero     = '{0, 0, '0, 0};
    by_hand  = '{1, 1, {5'd31, 17'd0}, 2};
    last_key = ecs_key(0, 31, 63);
    u_host.regw(UOD_REG_ECS_RTHR, 8'(RTHR));
    u_host.regw(UOD_REG_ECS_TMODE, 8'h80);
    u_host.regw(UOD_REG_ECS_CTL, {6'd0, UOD_ECS_MANUAL});

    // Clear between columns 61 and 62 of the last row
    plant_corrected(31, 0, 60);
    plant_corrected(31, 0, 61);
    plant_uncorrectable(31, 0, 62);
    plant_corrected(31, 0, 63);
    ecs_preset(last_key - 3);
    ecs_watch_clear(1'b0);
    ecs_manual_range(last_key - 3, last_key - 2);
    mark = ecs_order.size();
    u_host.regw(UOD_REG_ECS_CMD, 8'(1 << UOD_ECS_CMD_CLEAR));
    repeat (4) @(posedge clk);
    ecs_manual_range(last_key - 1, last_key);
    expected = ecs_observed(RTHR, mark);
    ecs_result_check(expected, by_hand, "model of the clear in mid-row");
    ecs_check_snapshot(expected, 1, "pass with a clear in mid-row");

    // Clear swept across the pass end
    counted = 0;
    cleared = 0;
    for (int delay = 0; delay < TRIALS; delay++) begin
      u_host.regw(UOD_REG_ECS_CMD, 8'(1 << UOD_ECS_CMD_CLEAR));
      plant_corrected(31, 0, 62);
      ecs_preset(last_key - 1);
      ecs_watch_clear(1'b0);
      ecs_manual_one(last_key - 1, key);
      u_host.ecs_manual();
      repeat (delay) @(posedge clk);
      mark = ecs_order.size();
      u_host.regw(UOD_REG_ECS_CMD, 8'(1 << UOD_ECS_CMD_CLEAR));
      ecs_wait_slots();
      if (!ecs_was_read(last_key)) check_fail($sformatf("trial %0d: the ECSM did not check the last codeword", delay));
      expected = ecs_observed(RTHR, mark);
      ecs_read_snapshot(seen, passes);
      if (passes == 1 && ecs_result_same(seen, expected)) counted++;
      else if (passes == 0 && ecs_result_same(seen, zero)) cleared++;
      else
        check_fail($sformatf("trial %0d: ECS_PASSCNT %0d ECS_EC %0d ECS_UE %0d ECS_ROW bank %0d row %0d ECS_ROWCNT %0d after a clear %0d cycles after the ECSM, expected a counted pass of %0d %0d bank %0d row %0d %0d or all zero",
                             delay, passes, seen.ec, seen.ue, seen.row[21:17], seen.row[16:0], seen.count, delay,
                             expected.ec, expected.ue, expected.row[21:17], expected.row[16:0], expected.count));
    end
    $display("tb: %0d trials counted the pass after the clear, %0d ended cleared", counted, cleared);
    if (counted == 0 || cleared == 0) check_fail("the clear did not sweep across the pass end");
    if (ecs_errors != 0) check_fail($sformatf("%0d ECS watch errors", ecs_errors));
    u_host.regw(UOD_REG_ECS_CTL, {6'd0, UOD_ECS_OFF});
  endtask

  // --------------------------------------------------------------------------
  // ECS_CMD clear swept across an automatic chunk in mid-row
  // --------------------------------------------------------------------------
  // Each trial plants corrected errors in the first columns of bank 0 row 0
  // and one in column 20, runs the first REFAB chunk of a fresh pass there,
  // and writes the clear a given number of cycles after its first read. The decoder
  // latency from the array read to the ECS result is not an interface figure,
  // so the trial accepts the first counted codeword anywhere from the first
  // read seen at or after the write less RESULT_LAG up to the first read after
  // the write, and the sweep must show a clear that split the row's errors.
  task automatic test_ecs_clear_mid_chunk();
    localparam int TRIALS     = 16;
    localparam int STEP       = 3;
    localparam int RTHR       = 1;
    localparam int RESULT_LAG = 8;
    localparam int MAX_SLOTS  = 8 * 32;
    ecs_result_t seen;
    ecs_result_t expected;
    longint      write_start;
    longint      write_end;
    int          passes;
    int          slots;
    int          first;
    int          last;
    int          found;
    int          split;

    start_block(2);
    ecs_auto_setup(0, RTHR);
    split = 0;
    for (int delay = 0; delay < TRIALS; delay++) begin
      // Errors at the start of the pass
      for (int c = 0; c < 4; c++) plant_corrected(0, 0, c);
      plant_corrected(0, 0, 20);
      ecs_watch_clear(1'b0);

      // Clear during the first chunk
      if (u_ref.open_map() != 0) u_host.prea();
      u_host.ref_ab();
      while (ecs_order.size() == 0) @(posedge clk);
      repeat (STEP * delay) @(posedge clk);
      write_start = cycle;
      u_host.regw(UOD_REG_ECS_CMD, 8'(1 << UOD_ECS_CMD_CLEAR));
      write_end = cycle;
      ecs_wait_slots();
      if (!ecs_was_read(ecs_key(0, 0, 0))) check_fail($sformatf("trial %0d: the first chunk did not start at bank 0 row 0", delay));

      // Rest of the pass, then the snapshot against every allowed split
      ecs_refab_pass(MAX_SLOTS, slots);
      ecs_read_snapshot(seen, passes);
      first = 0;
      while (first < ecs_pass_reads() && ecs_when[first] < write_start - RESULT_LAG) first++;
      last = first;
      while (last < ecs_pass_reads() && ecs_when[last] <= write_end) last++;
      found = -1;
      for (int mark = first; mark <= last && found < 0; mark++)
        if (ecs_result_same(seen, ecs_observed(RTHR, mark))) found = mark;
      expected = ecs_observed(RTHR, first);
      if (passes != 1 || found < 0)
        check_fail($sformatf("trial %0d: ECS_PASSCNT %0d ECS_EC %0d ECS_UE %0d ECS_ROW bank %0d row %0d ECS_ROWCNT %0d, expected a pass counted from read %0d to %0d, from read %0d %0d %0d bank %0d row %0d %0d",
                             delay, passes, seen.ec, seen.ue, seen.row[21:17], seen.row[16:0], seen.count, first, last,
                             first, expected.ec, expected.ue, expected.row[21:17], expected.row[16:0], expected.count));
      else begin
        $display("tb: trial %0d: counted from read %0d (bank %0d row %0d col %0d), ECS_EC %0d ECS_ROWCNT %0d",
                 delay, found, ecs_order[found][10:6], ecs_order[found][27:11], ecs_order[found][5:0], seen.ec, seen.count);
        if (seen.ec > 0 && seen.ec < 5) split++;
      end
    end
    $display("tb: %0d trials split the row's errors at the clear", split);
    if (split == 0) check_fail("no clear fell between the errors of the row");
    if (ecs_errors != 0) check_fail($sformatf("%0d ECS watch errors", ecs_errors));
    u_host.regw(UOD_REG_ECS_CTL, {6'd0, UOD_ECS_OFF});
  endtask

  // --------------------------------------------------------------------------
  // Hard repair committed next to a host ACT
  // --------------------------------------------------------------------------
  // The row RAM is written in the cycle after the fuse acknowledge and read
  // by every host ACT. Each trial moves a host ACT to another bank one cycle
  // later against the program, so that one trial reads the RAM in the cycle
  // of the write. Every repaired row must then open its spare.
  task automatic test_repair_commit_act();
    localparam int ACT_BANK = 3;
    localparam int TRIALS   = 16;
    bit [16:0] row;
    int        bank;
    longint    requested;

    start_block(2);
    u_fuse.prog_delay = 20;
    for (int trial = 0; trial < TRIALS; trial++) begin
      bank = 8 + trial / 4;
      row  = 17'h0ABC0 + 17'(trial);
      u_host.regw(UOD_REG_RPR_BANK, 8'(bank));
      u_host.regw_n(UOD_REG_HPPR_ROW, 3, {15'd0, row});
      requested = cycle;
      while (fuse_prog_req !== 1'b1 && cycle - requested < 200) @(posedge clk);
      if (fuse_prog_req !== 1'b1) begin
        check_fail($sformatf("trial %0d: no fuse program request after HPPR_ROW", trial));
        return;
      end
      fork
        begin
          while (fuse_prog_ack !== 1'b1 && cycle - requested < 2000) @(posedge clk);
          if (fuse_prog_ack !== 1'b1) check_fail($sformatf("trial %0d: program never acknowledged", trial));
        end
        begin
          repeat (12 + trial) @(posedge clk);
          u_host.act(3'(ACT_BANK / 4), 2'(ACT_BANK % 4), 17'd1);
        end
      join
      settle_repair();
      u_host.pre(3'(ACT_BANK / 4), 2'(ACT_BANK % 4));
      act_expect(bank, row, spare_row(trial % 4), $sformatf("trial %0d", trial));
      u_host.pre(3'(bank / 4), 2'(bank % 4));
    end
  endtask
