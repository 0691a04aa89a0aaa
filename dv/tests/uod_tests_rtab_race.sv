// ============================================================================
// uod_tests_rtab_race.sv : table races, resets and random flips
// ============================================================================

  // ==========================================================================
  // Entry code and table words
  // ==========================================================================
  localparam int RACE_SCRUB_PERIOD = 256;
  localparam int RACE_SWEEP        = 32 * RACE_SCRUB_PERIOD;

  // Hamming position of data bit k
  function automatic int race_position(int k);
    int position;
    int count;
    count = -1;
    for (position = 3; position < 24; position++)
      if ((position & (position - 1)) != 0) begin
        count++;
        if (count == k) return position;
      end
    return -1;
  endfunction

  function automatic bit [UOD_RTAB_ENT_W-1:0] race_entry(bit valid, bit [16:0] row);
    bit [17:0]               data;
    bit [4:0]                check;
    bit [UOD_RTAB_ENT_W-1:0] entry;
    data  = {valid, row};
    check = '0;
    for (int k = 0; k < 18; k++) if (data[k]) check ^= 5'(race_position(k));
    entry     = {1'b0, check, data};
    entry[23] = ^entry[22:0];
    return entry;
  endfunction

  // Clean word of the fuse image of a bank, programmed entries included
  function automatic bit [UOD_RTAB_WORD_W-1:0] race_fuse_word(int bank);
    bit [UOD_RTAB_WORD_W-1:0] word;
    for (int i = 0; i < UOD_NUM_HARD; i++)
      word[UOD_RTAB_ENT_W*i +: UOD_RTAB_ENT_W] = race_entry(u_fuse.entry_valid[bank][i], u_fuse.entry_row[bank][i]);
    return word;
  endfunction

  // ==========================================================================
  // Table RAM access
  // ==========================================================================
  function automatic bit [UOD_RTAB_WORD_W-1:0] race_ram(int bank);
    return rtab_ram_word(bank);
  endfunction

  task automatic race_flip(int bank, int index);
    rtab_flip_word_bit(bank, index);
  endtask

  task automatic race_poke(int bank, bit [UOD_RTAB_WORD_W-1:0] word);
    rtab_write(bank, word);
  endtask

  // Two bits of one entry, which the code flags
  task automatic race_double(int bank, int entry);
    int first;
    int second;
    first = $urandom % UOD_RTAB_ENT_W;
    do second = $urandom % UOD_RTAB_ENT_W; while (second == first);
    race_flip(bank, UOD_RTAB_ENT_W * entry + first);
    race_flip(bank, UOD_RTAB_ENT_W * entry + second);
  endtask

  // ==========================================================================
  // Registers and expectations
  // ==========================================================================
  typedef struct {
    bit [7:0]  stat;
    bit [7:0]  cecnt;
    bit [7:0]  flost;
    bit [31:0] lost;
  } race_regs_t;

  task automatic race_read_lost(output bit [31:0] lost);
    bit [7:0] low;
    longint   at;
    u_host.regr(UOD_REG_RTAB_LOST, low);
    at = u_host.reg_cycle;
    u_host.regr_n(UOD_REG_RTAB_LOST + 8'd1, UOD_RTAB_LOST_BYTES - 1, lost);
    lost = {lost[23:0], low};
    u_ref.rtab_observe_lost(at, lost);
  endtask

  task automatic race_read_regs(output race_regs_t seen);
    race_read_lost(seen.lost);
    u_host.regr(UOD_REG_RTAB_STAT, seen.stat);
    u_host.regr(UOD_REG_RTAB_CECNT, seen.cecnt);
    u_host.regr(UOD_REG_RTAB_FLOST, seen.flost);
  endtask

  // The expected state, with the sticky corrected bit taken from the count
  task automatic race_check_regs(int cecnt, bit [31:0] lost, int first_lost, bit reload, string where);
    race_regs_t seen;
    bit [7:0]   stat;
    bit [7:0]   flost;
    race_read_regs(seen);
    stat                          = '0;
    stat[UOD_RTAB_STAT_CE]        = (cecnt != 0);
    stat[UOD_RTAB_STAT_RELOAD]    = reload;
    stat[UOD_RTAB_STAT_LOST]      = (lost != 0) || reload;
    flost                         = (first_lost >= 0) ? (8'h80 | 8'(first_lost)) : 8'h00;
    if (seen.cecnt != 8'(cecnt) || seen.lost != lost || seen.stat != stat || seen.flost != flost)
      check_fail($sformatf("%s: RTAB_STAT %h RTAB_CECNT %0d RTAB_FLOST %h RTAB_LOST %h, expected %h %0d %h %h", where,
                           seen.stat, seen.cecnt, seen.flost, seen.lost, stat, cecnt, flost, lost));
    else
      $display("tb: %s: RTAB_STAT %h RTAB_CECNT %0d RTAB_FLOST %h RTAB_LOST %h", where, seen.stat, seen.cecnt,
               seen.flost, seen.lost);
  endtask

  task automatic race_check_word(int bank, bit [UOD_RTAB_WORD_W-1:0] expected, string where);
    if (race_ram(bank) !== expected)
      check_fail($sformatf("%s: table word %0d holds %h, expected %h", where, bank, race_ram(bank), expected));
  endtask

  // Every word against the fuse image
  task automatic race_check_all_words(string where);
    int bad;
    bad = 0;
    for (int b = 0; b < 32; b++)
      if (race_ram(b) !== race_fuse_word(b)) begin
        bad++;
        if (bad <= 4) check_fail($sformatf("%s: table word %0d holds %h, the fuse image gives %h", where, b, race_ram(b),
                                          race_fuse_word(b)));
      end
  endtask

  // Wait, cycle by cycle, until the word is clean again, at most limit cycles.
  // Returns the cycles waited, or -1.
  task automatic race_wait_clean(int bank, bit [UOD_RTAB_WORD_W-1:0] clean, int limit, output int waited);
    waited = 0;
    @(negedge clk);
    while (race_ram(bank) !== clean && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    if (race_ram(bank) !== clean) waited = -1;
    else u_ref.rtab_observe_word(bank, clean, cycle);
  endtask

  // Cycles in which words bank and bank+1 are seen clean again, -1 if not
  // within a sweep
  task automatic race_wait_pair(int bank, output int first, output int second);
    int waited;
    first  = -1;
    second = -1;
    waited = 0;
    while ((first < 0 || second < 0) && waited < RACE_SWEEP + RACE_SCRUB_PERIOD) begin
      @(negedge clk);
      waited++;
      if (first < 0 && race_ram(bank) === race_fuse_word(bank)) first = waited;
      if (second < 0 && race_ram(bank + 1) === race_fuse_word(bank + 1)) second = waited;
    end
  endtask

  task automatic race_reload(output longint written);
    rtab_reload(written);
    rtab_wait_reload();
  endtask

  // Random valid entries in the fuse image before the load
  function automatic void race_fuse_preset(int banks, int entries_max);
    for (int i = 0; i < banks; i++) begin
      int bank;
      int count;
      bank  = $urandom % 32;
      count = 1 + $urandom % entries_max;
      for (int e = 0; e < count; e++) u_fuse.preset(bank, e, 1'b1, 17'($urandom % 64));
    end
  endfunction

  // ==========================================================================
  // Cover points
  // ==========================================================================
  initial begin
    string names [$];
    names = '{"rtab_race_commit_read_before", "rtab_race_commit_read_same", "rtab_race_commit_read_after",
              "rtab_race_scrub_two_entries", "rtab_race_scrub_disabled_held", "rtab_race_scrub_double",
              "rtab_race_reset_in_reload", "rtab_race_reset_wb_waiting", "rtab_race_reset_scrub_waiting",
              "rtab_race_ecs_not_served", "rtab_race_ecs_served", "rtab_race_random_lost",
              "rtab_race_random_corrected"};
    foreach (names[i]) if (!u_ref.cover_counts.exists(names[i])) u_ref.cover_counts[names[i]] = 0;
  end

  // ==========================================================================
  // Table scrub sweep
  // ==========================================================================
  task automatic test_rtab_scrub_sweep();
    localparam int QUIET = 21;
    localparam int PAIR  = 3;
    localparam int LOST  = 22;
    bit [UOD_RTAB_WORD_W-1:0] clean;
    bit [UOD_RTAB_WORD_W-1:0] planted;
    int                       waited;
    int                       first;
    int                       second;
    longint                   written;

    for (int e = 0; e < 3; e++) u_fuse.preset(QUIET, e, 1'b1, 17'(40 + e));
    u_fuse.preset(PAIR, 0, 1'b1, 17'd7);
    u_fuse.preset(PAIR + 1, 5, 1'b1, 17'd9);
    u_fuse.preset(LOST, 1, 1'b1, 17'd33);
    start_block(2);
    race_check_all_words("after the load");
    race_check_regs(0, 0, -1, 0, "after the load");

    // A single flip in a word that no command touches
    clean = race_fuse_word(QUIET);
    race_flip(QUIET, $urandom % UOD_RTAB_WORD_W);
    race_wait_clean(QUIET, clean, RACE_SWEEP + 8, waited);
    if (waited < 0) check_fail($sformatf("flip in word %0d not written back within %0d cycles", QUIET, RACE_SWEEP + 8));
    else $display("tb: flip in word %0d written back after %0d cycles", QUIET, waited);
    repeat (4) @(posedge clk);
    race_check_regs(1, 0, -1, 0, "one flip scrubbed");

    // Flips in two neighbouring words, scrubbed one period apart
    race_flip(PAIR, $urandom % UOD_RTAB_WORD_W);
    race_flip(PAIR + 1, $urandom % UOD_RTAB_WORD_W);
    race_wait_pair(PAIR, first, second);
    if (first < 0 || second < 0) check_fail($sformatf("flips in words %0d and %0d not both written back", PAIR, PAIR + 1));
    else if (second - first != RACE_SCRUB_PERIOD && first - second != RACE_SWEEP - RACE_SCRUB_PERIOD)
      check_fail($sformatf("words %0d and %0d written back in cycles %0d and %0d, expected %0d apart in scan order",
                           PAIR, PAIR + 1, first, second, RACE_SCRUB_PERIOD));
    repeat (4) @(posedge clk);
    race_check_regs(3, 0, -1, 0, "two words scrubbed");

    // Single flips in two entries of one word: one corrected read
    first = $urandom % UOD_RTAB_ENT_W;
    race_flip(QUIET, first);
    race_flip(QUIET, UOD_RTAB_ENT_W * 6 + $urandom % UOD_RTAB_ENT_W);
    race_wait_clean(QUIET, clean, RACE_SWEEP + 8, waited);
    if (waited < 0) check_fail("flips in two entries of one word not written back");
    else u_ref.cover_hit("rtab_race_scrub_two_entries");
    repeat (4) @(posedge clk);
    race_check_regs(4, 0, -1, 0, "two entries of one word scrubbed");

    // Scrub disabled: the flip stays for two sweeps, then goes once enabled
    u_host.regw(UOD_REG_RTAB_CTL, 8'h00);
    repeat (4) @(posedge clk);
    race_flip(QUIET, $urandom % UOD_RTAB_WORD_W);
    planted = race_ram(QUIET);
    race_wait_clean(QUIET, clean, 2 * RACE_SWEEP + 64, waited);
    if (waited >= 0) check_fail($sformatf("flip written back %0d cycles after it with the scrub disabled", waited));
    else if (race_ram(QUIET) !== planted) check_fail("word changed with the scrub disabled");
    else u_ref.cover_hit("rtab_race_scrub_disabled_held");
    race_check_regs(4, 0, -1, 0, "scrub disabled for two sweeps");
    u_host.regw(UOD_REG_RTAB_CTL, 8'h01);
    race_wait_clean(QUIET, clean, RACE_SWEEP + RACE_SCRUB_PERIOD + 8, waited);
    if (waited < 0) check_fail("flip not written back within a sweep after the scrub was enabled again");
    repeat (4) @(posedge clk);
    race_check_regs(5, 0, -1, 0, "scrub enabled again");

    // A double flip found by the scrub: bank lost, word never written
    race_double(LOST, 1);
    planted = race_ram(LOST);
    waited  = 0;
    while (waited < RACE_SWEEP + 8) begin
      bit [7:0] stat;
      repeat (64) @(posedge clk);
      waited += 64;
      u_host.regr(UOD_REG_RTAB_STAT, stat);
      if (stat[UOD_RTAB_STAT_LOST]) break;
    end
    race_check_regs(5, 32'(1) << LOST, LOST, 0, "double flip found by the scrub");
    repeat (RACE_SWEEP + 64) begin
      @(negedge clk);
      if (race_ram(LOST) !== planted) begin
        check_fail($sformatf("word %0d with an uncorrectable entry was written to %h", LOST, race_ram(LOST)));
        break;
      end
    end
    if (race_ram(LOST) === planted) u_ref.cover_hit("rtab_race_scrub_double");
    race_check_regs(5, 32'(1) << LOST, LOST, 0, "a sweep after the double flip");

    // The reload brings the bank back
    race_reload(written);
    race_check_all_words("after the reload");
    race_check_regs(5, 0, -1, 0, "after the reload");
    act_expect(LOST, 17'd33, spare_row(1), "entry of the reloaded word");
    u_host.pre(3'(LOST / 4), 2'(LOST % 4));
  endtask

  // ==========================================================================
  // Write-back and hard repair commit
  // ==========================================================================
  // Start a hard repair of row in bank, and return the first cycle of its
  // fuse program request
  task automatic race_hard_start(int bank, bit [16:0] row, output longint request);
    longint start;
    u_host.regw(UOD_REG_RPR_BANK, 8'(bank));
    u_host.regw_n(UOD_REG_HPPR_ROW, 3, {15'd0, row});
    start = cycle;
    @(negedge clk);
    while (fuse_prog_req !== 1'b1 && cycle - start < 200) @(negedge clk);
    request = cycle;
    if (fuse_prog_req !== 1'b1) check_fail($sformatf("no fuse program request for bank %0d row %h", bank, row));
  endtask

  // Watch from a falling edge before the acknowledge for the acknowledge and
  // for the commit, whose cycle is the one before the falling edge that first
  // shows the new word. With plant_after the flip at index goes in at that
  // edge.
  task automatic race_hard_finish(int bank, bit [UOD_RTAB_WORD_W-1:0] earlier, bit plant_after, int index,
                                  output longint ack, output longint commit);
    ack    = -1;
    commit = -1;
    repeat (400) begin
      if (fuse_prog_ack === 1'b1 && ack < 0) ack = cycle;
      if (race_ram(bank) !== earlier && commit < 0) begin
        commit = cycle - 1;
        if (plant_after) race_flip(bank, index);
        break;
      end
      @(negedge clk);
    end
    if (commit < 0) check_fail($sformatf("table word %0d never took the new entry", bank));
  endtask

  // The commit race with the scrub read of the word in place of the ACT
  // lookup. A flip written back in the word before gives the scrub phase,
  // and the repair is started so that its commit falls offset cycles before
  // the next scrub read, which must be that of the word. The read that the
  // scrub makes is found from the cycle in which RTAB_CECNT moves. The
  // repaired rows are added to race_repaired.
  bit [16:0] race_repaired [$];

  task automatic race_scrub_commit(int bank, int request_to_commit, longint write_to_request, inout int entry,
                                   inout int cecnt);
    longint                   scrub_read;
    longint                   top_write;
    longint                   request;
    longint                   ack;
    longint                   commit;
    int                       waited;
    int                       index;
    int                       seen;
    bit [UOD_RTAB_WORD_W-1:0] earlier;

    u_host.regw(UOD_REG_RTAB_CTL, 8'h01);
    for (int offset = -1; offset <= 1; offset++) begin
      bit [16:0] row;
      string     where;
      row   = 17'(220 + offset);
      where = $sformatf("repair raced by a scrub read at offset %0d", offset);
      race_flip(bank - 1, $urandom % UOD_RTAB_WORD_W);
      race_wait_clean(bank - 1, race_fuse_word(bank - 1), RACE_SWEEP + 8, waited);
      cecnt++;
      if (waited < 0) begin
        check_fail($sformatf("%s: flip in word %0d never written back", where, bank - 1));
        continue;
      end
      scrub_read = cycle - 3 + RACE_SCRUB_PERIOD;
      top_write  = scrub_read - offset - request_to_commit - write_to_request;
      u_host.regw(UOD_REG_RPR_BANK, 8'(bank));
      u_host.regw(UOD_REG_HPPR_ROW, row[7:0]);
      u_host.regw(UOD_REG_HPPR_ROW + 1, {7'd0, row[16:8]});
      goto_cycle(top_write);
      fork
        begin
          u_host.regw(UOD_REG_HPPR_ROW + 2, 8'd0);
          if (u_host.reg_cycle != top_write)
            check_fail($sformatf("%s: HPPR_ROW committed in cycle %0d, intended %0d", where, u_host.reg_cycle, top_write));
          repeat (6) @(posedge clk);
          for (int i = 0; i < 24; i++) u_host.plan_read(UOD_REG_RTAB_CECNT);
          goto_cycle(scrub_read - 10);
          u_host.plan_run();
        end
        begin
          @(negedge clk);
          while (fuse_prog_req !== 1'b1) @(negedge clk);
          request = cycle;
          earlier = race_ram(bank);
          index   = $urandom % UOD_RTAB_WORD_W;
          if (offset <= 0) begin
            repeat (10) @(negedge clk);
            race_flip(bank, index);
            earlier = race_ram(bank);
          end
          race_hard_finish(bank, earlier, offset > 0, index, ack, commit);
        end
      join
      race_repaired.push_back(row);
      cecnt++;
      seen = -1;
      foreach (u_host.burst_data[i])
        if (seen < 0 && i > 0 && u_host.burst_data[i] != u_host.burst_data[0]) seen = i;
      if (seen < 0) check_fail($sformatf("%s: RTAB_CECNT did not move around the scrub read", where));
      else begin
        $display("tb: %s: scrub read in cycle %0d, commit in %0d (offset %0d)", where, u_host.burst_first + seen - 2,
                 commit, u_host.burst_first + seen - 2 - commit);
        if (u_host.burst_first + seen - 2 - commit != offset)
          check_fail($sformatf("%s: the scrub read fell %0d cycles from the commit", where,
                               u_host.burst_first + seen - 2 - commit));
        else
          u_ref.cover_hit(offset < 0 ? "rtab_race_commit_read_before" :
                          offset == 0 ? "rtab_race_commit_read_same" : "rtab_race_commit_read_after");
      end
      // The model does not place the scrub read, so the corrected read and
      // its write-back are told to it here
      settle_repair();
      race_check_word(bank, race_fuse_word(bank), where);
      if (race_ram(bank) === race_fuse_word(bank)) u_ref.rtab_observe_word(bank, race_ram(bank), cycle);
      race_check_regs(cecnt, 0, -1, 0, where);
      act_expect(bank, row, spare_row(entry), where);
      u_host.pre(3'(bank / 4), 2'(bank % 4));
      entry++;
    end
    u_host.regw(UOD_REG_RTAB_CTL, 8'h00);
  endtask

  task automatic test_rtab_wb_commit_race();
    localparam int        BANK  = 5;
    localparam bit [16:0] OTHER = 17'd300;
    longint                   request;
    longint                   ack;
    longint                   commit;
    longint                   act_at;
    longint                   to_ack;
    int                       to_commit;
    int                       cecnt;
    int                       index;
    int                       entry;
    bit [UOD_RTAB_WORD_W-1:0] earlier;
    bit [16:0]                rows [$];
    longint                   written;
    longint                   hq;
    string                    source;
    bit                       offsets_act;

    u_fuse.preset(BANK, 0, 1'b1, 17'd100);
    u_fuse.preset(BANK, 1, 1'b1, 17'd101);
    start_block(2);
    u_fuse.prog_delay = 40;
    u_host.regw(UOD_REG_RTAB_CTL, 8'h00);

    // Calibration: the commit cycle against the acknowledge
    earlier = race_ram(BANK);
    race_hard_start(BANK, 17'd200, request);
    hq = request - u_host.reg_cycle;
    race_hard_finish(BANK, earlier, 1'b0, 0, ack, commit);
    to_ack    = ack - request;
    to_commit = commit - ack;
    rows.push_back(17'd200);
    $display("tb: program request in cycle %0d, acknowledge in %0d, commit in %0d", request, ack, commit);
    if (to_commit < 0 || to_commit > 2)
      check_fail($sformatf("commit %0d cycles after the acknowledge, which makes the entry live", to_commit));
    settle_repair();
    race_check_word(BANK, race_fuse_word(BANK), "after the first repair");
    cecnt = 0;
    entry = 3;

    // The scrub takes the place of the ACT lookup on a line with
    // +race_source=scrub
    if ($value$plusargs("race_source=%s", source) && source == "scrub") begin
      race_repaired.delete();
      race_scrub_commit(BANK, to_ack + to_commit, hq, entry, cecnt);
      foreach (race_repaired[i]) rows.push_back(race_repaired[i]);
      offsets_act = 0;
    end else offsets_act = 1;

    // A corrected read of the word one cycle before the commit, in it and in
    // the two cycles after it, made by an ACT lookup in the ACT's cycle 2
    for (int offset = -1; offset <= 2 && offsets_act; offset++) begin
      bit [16:0] row;
      row    = 17'(210 + offset);
      earlier = race_ram(BANK);
      index  = $urandom % UOD_RTAB_WORD_W;
      race_hard_start(BANK, row, request);
      act_at = request + to_ack + to_commit + offset - 2;
      if (offset <= 0) begin
        repeat (10) @(negedge clk);
        race_flip(BANK, index);
        earlier = race_ram(BANK);
      end
      fork
        begin
          goto_cycle(act_at);
          u_host.act(3'(BANK / 4), 2'(BANK % 4), OTHER);
          if (u_host.last_cycle != act_at)
            check_fail($sformatf("ACT issued in cycle %0d, intended %0d", u_host.last_cycle, act_at));
        end
        race_hard_finish(BANK, earlier, offset > 0, index, ack, commit);
      join
      rows.push_back(row);
      cecnt++;
      $display("tb: lookup in cycle %0d, commit in %0d (offset %0d)", u_host.last_cycle + 2, commit,
               u_host.last_cycle + 2 - commit);
      if (commit != act_at + 2 - offset)
        check_fail($sformatf("commit in cycle %0d, the calibration gives %0d", commit, act_at + 2 - offset));
      else
        u_ref.cover_hit(offset < 0 ? "rtab_race_commit_read_before" :
                        offset == 0 ? "rtab_race_commit_read_same" : "rtab_race_commit_read_after");
      // The model predicts a lookup in the ACT's cycle 0, before a flip
      // planted after the commit lands, so that corrected read and its
      // write-back are told to it here
      if (offset > 0) u_ref.rtab_count_ce(act_at + 2);
      u_host.drain();
      u_host.pre(3'(BANK / 4), 2'(BANK % 4));
      settle_repair();
      race_check_word(BANK, race_fuse_word(BANK), $sformatf("repair raced by a read at offset %0d", offset));
      if (offset > 0 && race_ram(BANK) === race_fuse_word(BANK)) u_ref.rtab_poked(BANK, race_ram(BANK), cycle);
      race_check_regs(cecnt, 0, -1, 0, $sformatf("repair raced by a read at offset %0d", offset));
      act_expect(BANK, row, spare_row(entry), $sformatf("row repaired against a read at offset %0d", offset));
      u_host.pre(3'(BANK / 4), 2'(BANK % 4));
      entry++;
    end

    // Kept across a scrub sweep and a reload
    u_host.regw(UOD_REG_RTAB_CTL, 8'h01);
    repeat (RACE_SWEEP + 64) @(posedge clk);
    race_check_word(BANK, race_fuse_word(BANK), "after a scrub sweep");
    race_check_regs(cecnt, 0, -1, 0, "after a scrub sweep");
    foreach (rows[i]) begin
      act_expect(BANK, rows[i], spare_row(2 + i), "after a scrub sweep");
      u_host.pre(3'(BANK / 4), 2'(BANK % 4));
    end
    race_reload(written);
    race_check_all_words("after the reload");
    foreach (rows[i]) begin
      act_expect(BANK, rows[i], spare_row(2 + i), "after the reload");
      u_host.pre(3'(BANK / 4), 2'(BANK % 4));
    end
    race_check_regs(cecnt, 0, -1, 0, "after the reload");
  endtask

  // ==========================================================================
  // ECS lookups against a reload and a lost bank
  // ==========================================================================
  typedef enum int {
    RACE_BY_RELOAD,
    RACE_BY_SCRUB
  } race_blocker_e;

  task automatic race_ecs_pos(output bit [27:0] position);
    bit [31:0] value;
    u_host.regr_n(UOD_REG_ECS_POS, 4, value);
    position = value[27:0];
  endtask

  // Clear the lost banks with a reload, if any
  task automatic race_recover();
    bit [31:0] lost;
    longint    written;
    race_read_lost(lost);
    if (lost != 0) race_reload(written);
  endtask

  // One ECSM, and a reload written offset cycles after it, or a scrub read
  // offset cycles after it that finds a double flip. The codeword is checked
  // (served) or not, and ECS_POS must agree.
  task automatic race_ecsm_trial(race_blocker_e blocker, inout int offset, output bit served);
    bit [27:0] before_pos;
    bit [27:0] after_pos;
    bit [31:0] lost;
    longint    slot;
    longint    blocked;
    longint    scrub_read;
    int        mark;
    int        word;
    string     where;

    where = $sformatf("%s at offset %0d", blocker.name(), offset);
    race_ecs_pos(before_pos);
    mark = ecs_order.size();
    slot = cycle + 24;

    // The scrub phase from the first of 32 flips written back. The next
    // word gets a double flip, and the ECSM is placed against its read.
    if (blocker == RACE_BY_SCRUB) begin
      bit [UOD_RTAB_WORD_W-1:0] dirty [32];
      for (int b = 0; b < 32; b++) begin
        race_flip(b, UOD_RTAB_ENT_W * 7 + $urandom % UOD_RTAB_ENT_W);
        dirty[b] = race_ram(b);
      end
      word = -1;
      repeat (RACE_SCRUB_PERIOD + 16) begin
        @(negedge clk);
        for (int b = 0; b < 32; b++) if (word < 0 && race_ram(b) !== dirty[b]) word = b;
        if (word >= 0) break;
      end
      if (word < 0) begin
        check_fail($sformatf("%s: no scrub write-back within a period", where));
        word = 0;
      end
      // The ECS bank's word would be found by the ECS lookup itself, so the
      // word after it is taken then
      scrub_read = cycle - 3 + RACE_SCRUB_PERIOD;
      word       = (word + 1) % 32;
      if (word == before_pos[10:6]) begin
        scrub_read += RACE_SCRUB_PERIOD;
        word = (word + 1) % 32;
      end
      race_double(word, $urandom % 7);
      slot = scrub_read - offset;
    end

    fork
      begin
        goto_cycle(slot);
        u_host.ecs_manual();
        if (u_host.row_cycle != slot) check_fail($sformatf("%s: ECSM in cycle %0d, intended %0d", where, u_host.row_cycle, slot));
      end
      if (blocker == RACE_BY_SCRUB) begin
        goto_cycle(slot - 8);
        for (int i = 0; i < 48; i++) u_host.plan_read(UOD_REG_RTAB_STAT);
        u_host.plan_run();
      end
      if (blocker == RACE_BY_RELOAD) begin
        goto_cycle(slot + offset);
        u_host.regw(UOD_REG_RTAB_CMD, 8'h01);
        blocked = u_host.reg_cycle;
        if (blocked != slot + offset)
          check_fail($sformatf("%s: write in cycle %0d, intended %0d", where, blocked, slot + offset));
      end
    join
    ecs_wait_slots();
    served = ecs_order.size() > mark;

    // A chunk answered before the reload may go on reading, but none starts
    // while it runs
    if (blocker == RACE_BY_RELOAD) begin
      rtab_wait_reload();
      if (served && blocked + 2 <= slot)
        check_fail($sformatf("%s: ECS read in cycle %0d, reload running from %0d before the slot", where, ecs_when[mark],
                             blocked + 2));
    end

    // The first cycle that shows the bank lost gives the real scrub read
    if (blocker == RACE_BY_SCRUB) begin
      int seen;
      seen = -1;
      foreach (u_host.burst_data[i]) if (seen < 0 && u_host.burst_data[i][UOD_RTAB_STAT_LOST]) seen = i;
      if (seen < 0) check_fail($sformatf("%s: RTAB_STAT never showed the bank lost around the slot", where));
      else begin
        scrub_read = u_host.burst_first + seen - 2;
        $display("tb: %s: scrub read of word %0d in cycle %0d of the slot", where, word, scrub_read - slot);
        offset = scrub_read - slot;
      end
    end
    race_ecs_pos(after_pos);
    if (served) begin
      u_ref.cover_hit("rtab_race_ecs_served");
      if (ecs_order.size() != mark + 1 || ecs_order[mark] != before_pos || after_pos != before_pos + 1)
        check_fail($sformatf("%s: %0d codewords checked from %h, ECS_POS %h then %h", where, ecs_order.size() - mark,
                             ecs_order[mark], before_pos, after_pos));
    end else begin
      u_ref.cover_hit("rtab_race_ecs_not_served");
      if (after_pos != before_pos)
        check_fail($sformatf("%s: no codeword checked, ECS_POS moved from %h to %h", where, before_pos, after_pos));
    end
    $display("tb: %s: ECSM in cycle %0d %s", where, slot, served ? "served" : "not served");

    if (blocker == RACE_BY_SCRUB) begin
      race_read_lost(lost);
      if (!lost[word]) check_fail($sformatf("%s: bank %0d not lost after the scrub read of its double flip", where, word));
      race_recover();
    end
  endtask

  // Every offset of the blocker from lo to hi against one ECSM each, by the
  // offset seen for a scrub read, which loses the port to the ECS lookup and
  // then lands a cycle late. Not served up to a point and served after it,
  // with lo not served and hi served.
  task automatic race_ecsm_sweep(race_blocker_e blocker, int lo, int hi);
    bit    served [int];
    bit    seen_served;
    string text;

    for (int offset = lo; offset <= hi; offset++) begin
      int probe;
      bit one;
      probe = offset;
      race_ecsm_trial(blocker, probe, one);
      if (probe != offset) $display("tb: %s: offset %0d not made, the read came at %0d", blocker.name(), offset, probe);
      if (served.exists(probe) && served[probe] != one)
        check_fail($sformatf("%s at offset %0d: served %b and %b in two trials", blocker.name(), probe, one,
                             served[probe]));
      served[probe] = one;
    end
    seen_served = 0;
    text        = "";
    // Walk the offsets in signed order. A foreach over the array follows its
    // key order, which one simulator takes as unsigned, so -2 came last.
    for (int offset = lo - 2; offset <= hi + 2; offset++) begin
      if (!served.exists(offset)) continue;
      text = {text, $sformatf(" %0d:%b", offset, served[offset])};
      if (!served[offset] && seen_served)
        check_fail($sformatf("%s at offset %0d: not served, though a blocker at a smaller offset was", blocker.name(),
                             offset));
      seen_served |= served[offset];
    end
    $display("tb: %s: served by offset%s", blocker.name(), text);
    if (!served.exists(lo) || served[lo] || !served.exists(hi) || !served[hi])
      check_fail($sformatf("%s: offsets %0d to %0d do not straddle the ECS lookup:%s", blocker.name(), lo, hi, text));
  endtask

  // A REFSB of the ECS bank's ba, with host ACTs to the 24 other banks in
  // consecutive cycles from cycle slot + start (skipping the slot command's
  // cycle), whose lookups hold the ECS lookup off the read port. The
  // blocker is none (0), a reload written in cycle slot + offset (1), or a
  // double flip in the word of the bank of ACT number offset (2). Blocker 3
  // sends no ACTs. Returns the first ECS read and the ECS row's ACT on lane
  // B, counted from the slot, or -1.
  task automatic race_refsb_trial(int blocker, int offset, int start, output longint read_at, output longint act_at);
    bit [27:0] before_pos;
    bit [27:0] after_pos;
    bit [1:0]  ba;
    longint    slot;
    longint    written;
    longint    when [$];
    int        mark;
    int        lane_mark;
    int        banks [$];
    string     where;

    where = $sformatf("REFSB with blocker %0d at offset %0d", blocker, offset);
    race_ecs_pos(before_pos);
    ba = before_pos[7:6];
    slot = cycle + 40;
    for (int i = 0; i < 24; i++) begin
      banks.push_back((i % 8) * 4 + (ba + 1 + i / 8) % 4);
      when.push_back(slot + start + i + ((start + i >= 0 && start <= 0) ? 1 : 0));
    end
    if (blocker == 2) begin
      race_double(banks[offset], $urandom % UOD_NUM_HARD);
      // With the scrub off the only background reader is the ECS lookup,
      // which reads the word of the ECS bank alone, so the model is told that
      // no background read finds this one
      foreach (u_ref.rtab_items[i])
        if (u_ref.rtab_items[i].bank == banks[offset]) u_ref.rtab_items[i].start = u_ref.RTAB_NEVER;
    end
    mark      = ecs_order.size();
    lane_mark = u_array.lane_b_cycle.size();
    written   = -1;
    fork
      begin
        goto_cycle(slot);
        u_host.ref_sb(ba);
        if (u_host.row_cycle != slot)
          check_fail($sformatf("%s: REFSB in cycle %0d, intended %0d", where, u_host.row_cycle, slot));
      end
      if (blocker != 3)
        for (int i = 0; i < 24; i++) begin
          goto_cycle(when[i]);
          u_host.act(3'(banks[i] / 4), 2'(banks[i] % 4), 17'd5);
          if (u_host.row_cycle != when[i])
            check_fail($sformatf("%s: ACT %0d in cycle %0d, intended %0d", where, i, u_host.row_cycle, when[i]));
        end
      if (blocker == 1) begin
        goto_cycle(slot + offset);
        u_host.regw(UOD_REG_RTAB_CMD, 8'h01);
        written = u_host.reg_cycle;
      end
    join
    ecs_wait_slots();
    read_at = (ecs_order.size() > mark) ? ecs_when[mark] - slot : -1;
    act_at  = -1;
    for (int i = lane_mark; i < u_array.lane_b_cycle.size(); i++)
      if (act_at < 0 && u_array.lane_b_op[i] == UOD_AOP_ACT && u_array.lane_b_bank[i] == before_pos[10:6])
        act_at = u_array.lane_b_cycle[i] - slot;
    if (written >= 0) begin
      rtab_wait_reload();
      if (read_at >= 0 && written + 2 <= slot)
        check_fail($sformatf("%s: ECS read %0d cycles into the slot, reload running from before it", where, read_at));
    end
    race_ecs_pos(after_pos);
    if (read_at < 0 && after_pos != before_pos)
      check_fail($sformatf("%s: no codeword checked, ECS_POS moved from %h to %h", where, before_pos, after_pos));
    if (read_at >= 0 && (ecs_order[mark] != before_pos || after_pos != before_pos + (ecs_order.size() - mark)))
      check_fail($sformatf("%s: %0d codewords checked from %h, ECS_POS %h then %h", where, ecs_order.size() - mark,
                           ecs_order[mark], before_pos, after_pos));
    u_ref.cover_hit(read_at < 0 ? "rtab_race_ecs_not_served" : "rtab_race_ecs_served");
    $display("tb: %s: ECS lane B ACT %0d and first read %0d cycles into the slot", where, act_at, read_at);
    for (int i = 0; i < 24; i++) if (u_ref.bank_open[banks[i]]) u_host.pre(3'(banks[i] / 4), 2'(banks[i] % 4));
    u_host.drain();
    race_recover();
  endtask

  // Outcomes by ascending offset: not served, then served
  function automatic void race_check_order(bit served [$], string where);
    string text;
    text = "";
    foreach (served[i]) text = {text, served[i] ? "1" : "0"};
    $display("tb: %s: served by offset %s", where, text);
    foreach (served[i])
      if (i > 0 && served[i - 1] && !served[i]) check_fail($sformatf("%s: served by offset %s", where, text));
    if (served[0] || !served[served.size() - 1]) check_fail($sformatf("%s: served by offset %s, no straddle", where, text));
  endfunction

  // The part of the test that a line runs (+ecs_part=): a reload or a scrub
  // read against an ECSM lookup, a reload or a lost bank against a waiting
  // REFSB lookup, or (pass, the default) an ECS lookup that finds its own
  // bank lost. Every part ends with a whole pass.
  task automatic test_rtab_ecs_lost();
    localparam int OTHER = 9;
    ecs_result_t expected;
    string       part;
    bit [27:0]   position;
    bit [27:0]   after;
    bit [31:0]   lost;
    int          lead;
    int          mark;
    int          slots;
    int          passes;
    longint      written;
    longint      read_at;
    longint      act_at;
    bit          served [$];
    int          refsb_offsets [$];
    int          refsb_indices [$];
    int          scrub_lost;

    if (!$value$plusargs("ecs_part=%s", part)) part = "pass";
    refsb_offsets = '{-14, -12, -10, -8, -6, -4, -3, -2, -1, 0, 1, 2};
    refsb_indices = '{0, 23};
    for (int e = 0; e < 4; e++) u_fuse.preset(OTHER, e, 1'b1, 17'(50 + e));
    start_block(2);
    u_fuse.pause_percent = 0;
    u_host.regw(UOD_REG_RTAB_CTL, 8'h00);
    u_host.regw(UOD_REG_ECS_TMODE, 8'h80);

    if (part == "reload" || part == "scrub") begin
      u_host.regw(UOD_REG_ECS_CTL, {6'd0, UOD_ECS_MANUAL});
      ecs_preset(ecs_key(0, 3, 10));
      ecs_watch_clear(1'b0);

      // The ECS read of a plain ECSM bounds the sweep
      mark = ecs_order.size();
      u_host.ecs_manual();
      ecs_wait_slots();
      if (ecs_order.size() != mark + 1) check_fail("a plain ECSM checked no codeword");
      else begin
        lead = ecs_when[mark] - u_host.row_cycle;
        $display("tb: ECSM codeword read %0d cycles after the command", lead);
        if (part == "scrub") u_host.regw(UOD_REG_RTAB_CTL, 8'h01);
        race_ecsm_sweep(part == "scrub" ? RACE_BY_SCRUB : RACE_BY_RELOAD, -2, lead + 1);
        u_host.regw(UOD_REG_RTAB_CTL, 8'h00);
      end
      u_host.regw(UOD_REG_ECS_CTL, {6'd0, UOD_ECS_OFF});
    end

    // A lookup held off the port by host lookups in a REFSB slot, met by a
    // reload and by a bank that one of those lookups finds lost
    if (part == "refsb") begin
      longint plain_act;
      int     start;
      int     answer;
      bit     waited;
      // A short refresh interval keeps every REFSB refreshing, so that the
      // ECS chunk starts at the same point of every slot
      u_host.regw(UOD_REG_T_REFI, 8'hE8);
      u_host.regw(UOD_REG_T_REFI + 1, 8'h03);
      ecs_preset(ecs_key(0, 2, 0));
      ecs_auto_setup(0, 1);
      ecs_watch_clear(1'b0);

      // The ECS row's ACT in a plain slot places the lookup request a few
      // cycles before it. The host ACTs start 14 cycles before that request,
      // so that it waits for the end of their 24 lookups.
      race_refsb_trial(3, 0, 0, read_at, plain_act);
      start = plain_act - 18;
      race_refsb_trial(0, 0, start, read_at, act_at);
      waited = act_at >= plain_act + 6;
      answer = act_at - 2;
      $display("tb: ECS lane B ACT %0d cycles into a plain REFSB and %0d with host ACTs from %0d, lookup %s", plain_act,
               act_at, start, waited ? "waited" : "did not wait");
      if (!waited) check_fail("host lookups did not hold the ECS lookup off the port, so the waiting case was not made");
      served.delete();
      foreach (refsb_offsets[i]) begin
        race_refsb_trial(1, answer + refsb_offsets[i], start, read_at, act_at);
        served.push_back(read_at >= 0);
      end
      race_check_order(served, "reload against a waiting REFSB lookup");

      // Every host lookup of the run comes before the ECS answer, so a bank
      // that one of them finds lost leaves the chunk unserved
      foreach (refsb_indices[i]) begin
        race_refsb_trial(2, refsb_indices[i], start, read_at, act_at);
        if (read_at >= 0 && waited)
          check_fail($sformatf("lost bank found by host ACT %0d of the run, ECS read %0d cycles into the slot",
                               refsb_indices[i], read_at));
      end
      u_host.regw(UOD_REG_ECS_CTL, {6'd0, UOD_ECS_OFF});
    end

    if (part == "pass") begin
      // The ECS lookup's own read finds the bank lost, and no chunk starts
      // until the reload
      u_host.regw(UOD_REG_ECS_CTL, {6'd0, UOD_ECS_MANUAL});
      ecs_preset(ecs_key(0, 3, 10));
      ecs_watch_clear(1'b0);
      repeat (8) @(posedge clk);
      race_ecs_pos(position);
      if (position != ecs_key(0, 3, 10)) check_fail($sformatf("ECS_POS %h after its preset to %h", position, ecs_key(0, 3, 10)));
      race_double(position[10:6], $urandom % UOD_NUM_HARD);
      mark = ecs_order.size();
      for (int i = 0; i < 3; i++) begin
        u_host.ecs_manual();
        ecs_wait_slots();
      end
      race_read_lost(lost);
      if (lost != 32'(1) << position[10:6])
        check_fail($sformatf("RTAB_LOST %h after the ECS lookup of a double flip in bank %0d", lost, position[10:6]));
      if (ecs_order.size() != mark)
        check_fail($sformatf("%0d codewords checked with bank %0d lost", ecs_order.size() - mark, position[10:6]));
      race_ecs_pos(after);
      if (after != position) check_fail($sformatf("ECS_POS moved from %h to %h with a lost bank", position, after));
      race_reload(written);
      u_host.regw(UOD_REG_ECS_CTL, {6'd0, UOD_ECS_OFF});
    end

    // After the races of every part, a whole pass in REFAB slots, a reload
    // in the middle of one slot and the ECS lookup of a double flip in
    // another
    u_host.regw(UOD_REG_ECS_CMD, 8'h01);
    for (int i = 0; i < 8; i++) plant_corrected($urandom % 32, 0, $urandom % 64);
    plant_uncorrectable(30, 0, 1);
    plant_uncorrectable(2, 0, 63);
    expected = ecs_predict(1, 1);
    ecs_preset(ecs_key(0, 0, 0));
    ecs_auto_setup(0, 1);
    ecs_watch_clear(1'b0);
    slots  = 0;
    passes = 0;
    u_host.regw(UOD_REG_RTAB_CTL, 8'h01);
    scrub_lost = 0;
    while (passes == 0 && slots < 8 * 32) begin
      longint slot;
      if (u_ref.open_map() != 0) u_host.prea();
      if (slots == 17) begin
        race_ecs_pos(position);
        race_double(position[10:6], $urandom % UOD_NUM_HARD);
      end
      // A double flip that the scrub finds at a time of its own, and a slot
      // that starts with a bank lost runs no chunk
      if (slots == 7) race_double(20, $urandom % UOD_NUM_HARD);
      race_read_lost(lost);
      mark = ecs_order.size();
      slot = cycle + 4;
      fork
        begin
          goto_cycle(slot);
          u_host.ref_ab();
        end
        if (slots == 5) begin
          goto_cycle(slot + 2 + $urandom % 60);
          u_host.regw(UOD_REG_RTAB_CMD, 8'h01);
        end
      join
      ecs_wait_slots();
      ecs_check_chunks(mark, $sformatf("REFAB %0d", slots));
      if (slots == 17 && ecs_order.size() != mark)
        check_fail($sformatf("REFAB %0d: %0d codewords checked after the lookup of a double flip", slots,
                             ecs_order.size() - mark));
      if (lost != 0 && ecs_order.size() != mark)
        check_fail($sformatf("REFAB %0d: %0d codewords checked with RTAB_LOST %h before the slot", slots,
                             ecs_order.size() - mark, lost));
      if (lost[20]) begin
        scrub_lost++;
        race_recover();
      end
      if (slots == 5 || slots == 17) begin
        repeat (8) @(posedge clk);
        if (slots == 5) rtab_wait_reload();
        race_recover();
      end
      slots++;
      ecs_read_passes(passes);
    end
    u_host.regw(UOD_REG_RTAB_CTL, 8'h00);
    if (passes != 1) check_fail($sformatf("no ECS pass end after %0d REFAB slots", slots));
    if (scrub_lost == 0) $display("tb: the scrub found bank 20 lost only after the pass");
    void'(ecs_check_visits(ecs_key(0, 0, 0), ecs_key(0, 31, 63), "pass with a reload and a lost bank"));
    ecs_check_snapshot(expected, 1, "pass with a reload and a lost bank");
    if (ecs_errors != 0) check_fail($sformatf("%0d ECS watch errors", ecs_errors));
    u_host.regw(UOD_REG_ECS_CTL, {6'd0, UOD_ECS_OFF});
  endtask

  // ==========================================================================
  // Random traffic with flips in the table
  // ==========================================================================
  int race_flips;
  int race_doubles;
  int race_reloads;
  int race_act_waits;
  bit race_doubles_anywhere;

  // Banks whose last detecting ACT the model recorded
  function automatic int race_detecting();
    int count;
    count = 0;
    for (int b = 0; b < 32; b++) if (u_ref.rtab_act_detected[b] >= 0) count++;
    return count;
  endfunction
  bit race_trace;
  initial race_trace = $test$plusargs("race_trace");

  // A flip in a random word and entry, a double flip in one case of
  // double_in. The model predicts an ACT's lookup when the ACT is issued, so
  // a bank whose ACT of the last three cycles has not yet read its word is
  // left alone. While background reads run, double flips go to banks
  // without host traffic, because the model cannot tell whether a
  // background read found one before a host ACT, and such ACTs would be
  // held back for a whole scrub round.
  task automatic race_random_flip(int double_in, int banks [$]);
    int  bank;
    int  entry;
    bit  double;
    bit  busy;
    double = ($urandom % double_in == 0);
    do begin
      bank = $urandom % 32;
      busy = 0;
      foreach (banks[i]) if (banks[i] == bank) busy = double && !race_doubles_anywhere;
    end while (cycle - u_ref.last_act[bank] <= 3 || busy);
    entry = $urandom % UOD_NUM_HARD;
    // A flip still waiting for a background read may have been written back
    // already. The model learns this from the RAM before a new flip goes in,
    // or it would take a second flip in the same entry for a double one.
    u_ref.rtab_observe_word(bank, race_ram(bank), cycle);
    if (double) begin
      race_double(bank, entry);
      race_doubles++;
    end else begin
      race_flip(bank, UOD_RTAB_ENT_W * entry + $urandom % UOD_RTAB_ENT_W);
      race_flips++;
    end
    if (race_trace) $display("tb: cycle %0d: table word %0d now %h", cycle, bank, race_ram(bank));
  endtask

  // Row operations on a few rows of a few banks, so that rows reach the
  // alert threshold, with table flips, reloads and register reads
  task automatic race_traffic_rows(int count, int banks [$], bit [16:0] rows [$]);
    int row_ops;
    row_ops = 0;
    while (row_ops < count) begin
      int        choice;
      int        bank;
      bit [7:0]  data;
      bit [31:0] lost;
      longint    written;
      choice = $urandom % 1000;
      bank   = banks[$urandom % banks.size()];
      if (choice < 20) begin
        traffic_closing = '1;
        if (u_ref.open_map() != 0) u_host.prea();
        u_host.ref_ab();
      end else if (choice < 40) begin
        bit [1:0] ba;
        ba = 2'($urandom);
        for (int g = 0; g < 8; g++) traffic_closing[g * 4 + ba] = 1'b1;
        for (int g = 0; g < 8; g++) if (u_ref.bank_open[g * 4 + ba]) u_host.pre(3'(g), ba);
        u_host.ref_sb(ba);
      end else if (choice < 55) begin
        traffic_closing[bank] = 1'b1;
        if (u_ref.bank_open[bank]) u_host.pre(3'(bank / 4), 2'(bank % 4));
        u_host.rfm(3'(bank / 4), 2'(bank % 4));
      end else if (choice < 62) begin
        traffic_closing = '1;
        if (u_ref.open_map() != 0) u_host.prea();
        u_host.ecs_manual();
      end else if (choice < 92) begin
        case ($urandom % 4)
          0: u_host.regr(UOD_REG_RTAB_STAT, data);
          1: begin
            u_host.regr(UOD_REG_RTAB_CECNT, data);
            if (data != 0) u_ref.cover_hit("rtab_race_random_corrected");
          end
          2: u_host.regr(UOD_REG_RTAB_FLOST, data);
          default: begin
            race_read_lost(lost);
            if (lost != 0) u_ref.cover_hit("rtab_race_random_lost");
          end
        endcase
      end else if (choice < 142) begin
        // The load rewrites each word when its fuse bits arrive, which the
        // model does not follow word by word, so no flip goes in during one
        if (!u_ref.rtab_reload_running(cycle)) race_random_flip(race_doubles_anywhere ? 3 : 6, banks);
      end else if (choice < 144) begin
        if (!u_ref.rtab_reload_running(cycle)) begin
          rtab_reload(written);
          race_reloads++;
        end
      end else if (choice < 620) begin
        bit known_now;
        bit known_later;
        // The model cannot tell an ACT's outcome while a background read may
        // or may not have found a bad word of its bank, so such ACTs wait
        void'(u_ref.rtab_is_lost(bank, cycle, known_now));
        void'(u_ref.rtab_is_lost(bank, cycle + 32, known_later));
        if (!u_ref.bank_open[bank] && known_now && known_later)
          u_host.act(3'(bank / 4), 2'(bank % 4), rows[$urandom % rows.size()]);
        else if (!known_now || !known_later) race_act_waits++;
      end else begin
        traffic_closing[bank] = 1'b1;
        if (u_ref.bank_open[bank]) u_host.pre(3'(bank / 4), 2'(bank % 4));
      end
      traffic_closing = '0;
      row_ops++;
      if (row_ops % 200 == 0)
        $display("tb: cycle %0d, %0d row and %0d column commands, %0d flips, %0d double flips, %0d reloads", cycle,
                 u_host.row_cmds, u_host.col_cmds, race_flips, race_doubles, race_reloads);
    end
    traffic_rows_done = 1;
  endtask

  // Column commands to the open banks until the row process ends, mostly
  // reads, so that a read of a row whose ACT found its bank lost, or a wrong
  // read without a flag, comes soon after the flip
  task automatic race_columns();
    while (!traffic_rows_done) begin
      int        bank;
      bit [6:0]  col;
      traffic_bank(bank);
      if (bank < 0) continue;
      col = 7'($urandom % 16);
      case ($urandom % 8)
        0, 1, 2, 3, 4: u_host.rd(3'(bank / 4), 2'(bank % 4), col);
        5, 6:          u_host.wr(3'(bank / 4), 2'(bank % 4), col, random_data());
        default:       u_host.wrm(3'(bank / 4), 2'(bank % 4), col, random_data(), 16'($urandom));
      endcase
    end
  endtask

  task automatic test_rtab_random_flips();
    localparam int THRESHOLD = 16;
    int          banks [$];
    bit [16:0]   rows [$];
    int          slots;
    int          passes;
    longint      written;

    race_flips     = 0;
    race_doubles   = 0;
    race_reloads   = 0;
    race_act_waits = 0;
    // Few rows in few banks, two of the three rows of each bank on spares, so
    // that rows reach the threshold
    for (int i = 0; i < 4; i++) banks.push_back(8 * i + $urandom % 8);
    for (int i = 0; i < 3; i++) rows.push_back(17'(8 + 16 * i + $urandom % 16));
    foreach (banks[i])
      for (int e = 0; e < 2; e++) u_fuse.preset(banks[i], e, 1'b1, rows[(i + e) % rows.size()]);
    start_block(2);
    u_fuse.pause_percent = 0;
    set_threshold(THRESHOLD, 1'b0);
    traffic_minima();
    u_host.regw(UOD_REG_ECS_CMD, 8'h01);
    for (int i = 0; i < 6; i++) plant_corrected($urandom % 32, 0, $urandom % 64);
    ecs_preset(ecs_key(0, 0, 0));
    ecs_auto_setup(0, 1);
    ecs_watch_clear(1'b0);

    // Traffic with every background read running, then with the scrub and
    // ECS off, where double flips also go to the traffic's banks and an ACT
    // finds them itself
    for (int phase = 0; phase < 2; phase++) begin
      race_doubles_anywhere = (phase == 1);
      if (phase == 1) begin
        u_host.regw(UOD_REG_RTAB_CTL, 8'h00);
        u_host.regw(UOD_REG_ECS_CTL, {6'd0, UOD_ECS_OFF});
      end
      traffic_rows_done = 0;
      fork
        race_traffic_rows(phase == 0 ? 3000 : 1000, banks, rows);
        race_columns();
      join
    end

    // A run whose reloads refused most of its ACTs can end the two phases
    // with no row at the hot threshold, so it hammers on, with no double
    // flips in its own banks, until the alert has risen
    race_doubles_anywhere = 0;
    for (int extra = 0; extra < 4 && u_alert.rises == 0; extra++) begin
      traffic_rows_done = 0;
      fork
        race_traffic_rows(1000, banks, rows);
        race_columns();
      join
    end
    u_host.skip_closed = 0;
    u_host.drain();
    if (u_ref.viol[4:0] != 0) check_fail($sformatf("the model saw violations in legal traffic: %b", u_ref.viol));
    u_host.prea();
    u_host.regw(UOD_REG_RTAB_CTL, 8'h01);
    u_host.regw(UOD_REG_ECS_CTL, {6'd0, UOD_ECS_AUTO});
    $display("tb: %0d ACTs found their own bank lost, %0d column commands dropped on untrusted rows", race_detecting(),
             u_ref.rtab_col_refusals);

    // Table back in service, then the pass completed in REFAB slots. A double
    // flip of the second phase can sit in a word that no read has found yet,
    // and the scrub would mark its bank lost during the pass, which stops ECS
    // until a reload. The reload rewrites every word, so it always runs here.
    if (u_ref.rtab_reload_running(cycle)) rtab_wait_reload();
    race_reload(written);
    slots = 0;
    ecs_read_passes(passes);
    while (passes == 0 && slots < 8 * 32) begin
      if (u_ref.open_map() != 0) u_host.prea();
      u_host.ref_ab();
      slots++;
      ecs_wait_slots();
      ecs_read_passes(passes);
    end
    if (passes == 0) check_fail($sformatf("no ECS pass end after the traffic and %0d REFAB slots", slots));
    void'(ecs_check_visits(ecs_key(0, 0, 0), ecs_key(0, 31, 63), "pass under traffic with table flips"));
    if (ecs_errors != 0) check_fail($sformatf("%0d ECS watch errors", ecs_errors));
    u_host.regw(UOD_REG_ECS_CTL, {6'd0, UOD_ECS_OFF});
    $display("tb: %0d flips, %0d double flips, %0d reloads, %0d alerts, %0d ACTs held back", race_flips, race_doubles,
             race_reloads, u_alert.rises, race_act_waits);
    if (u_alert.rises == 0) check_fail("the traffic never raised the alert, so the bound was not exercised");
    $display("METRIC max_over_T %0d", u_array.max_true_count - THRESHOLD);
  endtask

  // ==========================================================================
  // Reset in a reload
  // ==========================================================================
  // The first accepted cycle after a reset: a register read and a row
  // command, which init refuses
  task automatic race_first_cycle(longint release_cycle, string where);
    bit [7:0] data;
    goto_cycle(release_cycle + 2);
    fork
      u_host.regr(UOD_REG_RTAB_STAT, data);
      u_host.act(3'd0, 2'd1, 17'd3);
    join
    if (u_host.reg_cycle != release_cycle + 2 || u_host.row_cycle != release_cycle + 2)
      check_fail($sformatf("%s: first accesses in cycles %0d and %0d, expected R+2 = %0d", where, u_host.reg_cycle,
                           u_host.row_cycle, release_cycle + 2));
    if (u_host.last_executed) check_fail($sformatf("%s: ACT in the first cycle after reset executed", where));
    if (data != 8'h00) check_fail($sformatf("%s: RTAB_STAT %h in the first cycle after reset, expected 0", where, data));
  endtask

  task automatic race_reset(string where);
    longint release_cycle;
    u_host.flush();
    u_host.host_row_valid = 1'b0;
    u_host.host_col_valid = 1'b0;
    u_host.reg_req        = 1'b0;
    enter_reset();
    repeat (8) @(negedge clk);
    leave_reset();
    release_cycle = cycle;
    race_first_cycle(release_cycle, where);
    clear_viol();
  endtask

  task automatic test_rtab_reset_reload();
    int     points [3];
    int     started;
    longint written;
    bit [7:0] stat;

    race_fuse_preset(12, 4);
    start_block(2);
    points = '{12, UOD_FUSE_BITS / 2, UOD_FUSE_BITS - 3};
    foreach (points[p]) begin
      string where;
      where = $sformatf("reset at fuse bit %0d of a reload", points[p]);

      // A flip and a changed image make the rewrite visible
      race_flip($urandom % 32, $urandom % UOD_RTAB_WORD_W);
      race_fuse_preset(2, 3);
      rtab_reload(written);
      repeat (4) @(posedge clk);
      while (u_fuse.load_index < points[p] && cycle - written < 20000) @(posedge clk);
      #0.2ns;
      if (fuse_load_req !== 1'b1 || u_fuse.load_index < points[p] || u_fuse.load_index >= UOD_FUSE_BITS)
        check_fail($sformatf("%s: load request %b at fuse bit %0d", where, fuse_load_req, u_fuse.load_index));
      else begin
        u_ref.cover_hit("rtab_race_reset_in_reload");
        $display("tb: %s: reset with %0d fuse bits taken", where, u_fuse.load_index);
      end
      started = u_fuse.loads_started;
      race_reset(where);
      init_block(2);
      if (u_fuse.loads_started != started + 1 || u_fuse.load_index != UOD_FUSE_BITS)
        check_fail($sformatf("%s: %0d loads started, last at bit %0d, expected one whole load", where,
                             u_fuse.loads_started - started, u_fuse.load_index));
      u_host.regr(UOD_REG_RPR_STAT, stat);
      if (!stat[2]) check_fail($sformatf("%s: RPR_STAT %h, fuse load not done", where, stat));
      race_check_all_words(where);
      race_check_regs(0, 0, -1, 0, where);
      for (int b = 0; b < 32; b++)
        for (int e = UOD_NUM_HARD - 1; e >= 0; e--)
          if (u_fuse.entry_valid[b][e]) begin
            act_expect(b, u_fuse.entry_row[b][e], u_ref.map_row(5'(b), u_fuse.entry_row[b][e]), where);
            u_host.pre(3'(b / 4), 2'(b % 4));
            break;
          end
    end
  endtask

  // ==========================================================================
  // Reset in a table scrub
  // ==========================================================================
  task automatic test_rtab_reset_scrub();
    localparam int BANK = 14;
    longint                   act_at;
    longint                   expire;
    int                       waited;
    bit [UOD_RTAB_WORD_W-1:0] clean;
    bit [UOD_RTAB_WORD_W-1:0] stale;
    int                       stream [$];
    longint                   issued [$];
    bit                       busy;

    u_fuse.preset(BANK, 0, 1'b1, 17'd12);
    u_fuse.preset(BANK, 2, 1'b1, 17'd13);
    start_block(2);
    clean = race_fuse_word(BANK);

    // A write-back waiting in the slot: an ACT whose lookup in its cycle 2
    // corrects the word, and a reset from the middle of cycle 2, 3, 4 or 5
    // of the ACT. The write-back enters the slot at the end of cycle 3 and
    // is written in cycle 4, so only the last reset comes after it. A word
    // with a further valid entry that the fuses lack shows the rewrite.
    for (int offset = 2; offset <= 5; offset++) begin
      string                    where;
      bit [UOD_RTAB_WORD_W-1:0] dirty;
      where = $sformatf("reset in cycle %0d of a correcting ACT", offset);
      stale = clean;
      stale[UOD_RTAB_ENT_W*5 +: UOD_RTAB_ENT_W] = race_entry(1'b1, 17'd77);
      race_poke(BANK, stale);
      race_flip(BANK, $urandom % UOD_RTAB_WORD_W);
      dirty = race_ram(BANK);
      u_host.act(3'(BANK / 4), 2'(BANK % 4), 17'd20);
      act_at = u_host.last_cycle;
      goto_cycle(act_at + offset);
      @(negedge clk);
      if (offset < 5 && race_ram(BANK) !== dirty)
        check_fail($sformatf("%s: word written back before cycle 4 of the ACT", where));
      else if (offset == 5 && race_ram(BANK) !== stale)
        check_fail($sformatf("%s: word %h, the write-back of cycle 4 gives %h", where, race_ram(BANK), stale));
      else if (offset == 4) u_ref.cover_hit("rtab_race_reset_wb_waiting");
      race_reset(where);
      init_block(2);
      race_check_word(BANK, clean, where);
      race_check_regs(0, 0, -1, 0, where);
    end

    // A scrub read waiting behind ACT lookups in every cycle. The timer
    // phase comes from a flip written back, and the reset falls in the run
    // of lookups over the next read, of a word with a flip and an entry that
    // the fuses lack. The word still holding its flip at the reset shows
    // that the read was waiting.
    race_flip(BANK + 1, $urandom % UOD_RTAB_WORD_W);
    race_wait_clean(BANK + 1, race_fuse_word(BANK + 1), RACE_SWEEP + 8, waited);
    if (waited < 0) check_fail("flip for the scrub phase never written back");
    expire = cycle - 3 + RACE_SCRUB_PERIOD;
    stale = race_fuse_word(BANK + 2);
    stale[UOD_RTAB_ENT_W*6 +: UOD_RTAB_ENT_W] = race_entry(1'b1, 17'd78);
    race_poke(BANK + 2, stale);
    race_flip(BANK + 2, $urandom % UOD_RTAB_WORD_W);
    stale = race_ram(BANK + 2);
    for (int ba = 0; ba < 4; ba++)
      for (int g = 0; g < 8; g++) if (g * 4 + ba != BANK + 2 && stream.size() < 24) stream.push_back(g * 4 + ba);
    goto_cycle(expire - 14);
    fork
      foreach (stream[i]) begin
        u_host.act(3'(stream[i] / 4), 2'(stream[i] % 4), 17'd21);
        issued.push_back(u_host.row_cycle);
      end
    join_none
    goto_cycle(expire + 4);
    @(negedge clk);
    busy = 1;
    for (longint c = expire - 2; c <= expire + 2; c++) begin
      bit found;
      found = 0;
      foreach (issued[i]) if (issued[i] == c) found = 1;
      if (!found) busy = 0;
    end
    if (!busy) check_fail("the ACT lookups left the port free around the scrub read");
    else if (race_ram(BANK + 2) !== stale) check_fail("the scrub read of the word was made before the reset");
    else u_ref.cover_hit("rtab_race_reset_scrub_waiting");
    disable fork;
    race_reset("reset with a scrub read waiting");
    init_block(2);
    race_check_all_words("reset with a scrub read waiting");
    race_check_regs(0, 0, -1, 0, "reset with a scrub read waiting");
  endtask
