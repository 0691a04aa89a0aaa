// ============================================================================
// uod_tests_rtab.sv : protected hard-repair table
// ============================================================================

  // ==========================================================================
  // Common steps
  // ==========================================================================
  bit [16:0] table_rows [32][8];

  function automatic bit [2:0] table_bg(int bank);
    return 3'(bank / 4);
  endfunction

  function automatic bit [1:0] table_ba(int bank);
    return 2'(bank % 4);
  endfunction

  // Every entry of every bank in use, with random rows that differ within a
  // bank and stay clear of the rows 0 to 4095 that the tests use unrepaired
  function automatic void table_full_image(int seed);
    int state;
    bit repeated;
    state = seed;
    for (int b = 0; b < 32; b++)
      for (int e = 0; e < 8; e++) begin
        do begin
          table_rows[b][e] = 17'($random(state)) | 17'h01000;
          repeated = 0;
          for (int f = 0; f < e; f++) if (table_rows[b][f] == table_rows[b][e]) repeated = 1;
        end while (repeated);
        u_fuse.preset(b, e, 1'b1, table_rows[b][e]);
      end
  endfunction

  // Counter fields outside the swept groups start random, and a count near
  // the threshold or with bad parity would raise the alert, so the rows that
  // the tests open start from zero
  function automatic void table_zero_count(int bank, bit [17:0] prow);
    u_array.preset_count(5'(bank), prow, 0);
  endfunction

  // Random codewords at column 0 of every spare and of every repaired row's
  // own physical row, so that a read shows which row a lookup opened
  function automatic void table_fill_rows();
    for (int b = 0; b < 32; b++)
      for (int e = 0; e < 8; e++) begin
        plant_word(5'(b), spare_row(e), 6'd0, u_ref.encode(random_data()));
        plant_word(5'(b), {1'b0, table_rows[b][e]}, 6'd0, u_ref.encode(random_data()));
        table_zero_count(b, {1'b0, table_rows[b][e]});
      end
  endfunction

  // The clean word of a bank as the fuse image gives it
  function automatic bit [191:0] table_clean_word(int bank);
    bit [191:0] word;
    for (int e = 0; e < 8; e++)
      word[24*e +: 24] = u_ref.rtab_encode({u_fuse.entry_valid[bank][e], u_fuse.entry_row[bank][e]});
    return word;
  endfunction

  // An ACT that the model drops, and that must not reach lane A
  task automatic table_act_refused(int bank, bit [16:0] row, string where);
    longint acts;
    acts = u_array.acts_a;
    u_host.act(table_bg(bank), table_ba(bank), row);
    if (u_host.last_executed) check_fail($sformatf("%s: the model executed the ACT of bank %0d", where, bank));
    u_host.drain();
    repeat (UOD_ROWA_OFS + 2) @(posedge clk);
    #0.2ns;
    if (u_array.acts_a != acts || u_array.bank_open[bank])
      check_fail($sformatf("%s: a refused ACT of bank %0d reached the array", where, bank));
  endtask

  task automatic table_expect_reg(bit [7:0] addr, bit [7:0] expected, string where);
    bit [7:0] seen;
    u_host.regr(addr, seen);
    if (seen != expected) check_fail($sformatf("%s: register %h reads %h, expected %h", where, addr, seen, expected));
  endtask

  task automatic table_expect_lost(bit [31:0] expected, string where);
    bit [31:0] lost;
    longint    t;
    rtab_read_lost(lost, t);
    if (lost != expected) check_fail($sformatf("%s: RTAB_LOST %h, expected %h", where, lost, expected));
  endtask

  // Reload at the present fuse rate and wait for its end
  task automatic table_reload(string where);
    longint w;
    rtab_reload(w);
    rtab_wait_reload();
    table_expect_lost(32'd0, {where, ", after the reload"});
    table_expect_reg(UOD_REG_RTAB_FLOST, 8'h00, {where, ", after the reload"});
  endtask

  // A column command exactly gap cycles after an ACT, on the same bank
  task automatic table_act_then_col(int bank, bit [16:0] row, int gap, bit [1:0] op, bit [127:0] data,
                                    output longint act_cycle);
    // The ACT itself keeps every row minimum, so only the gap breaks one
    u_host.drain();
    @(negedge clk);
    while (!u_host.row_legal(UOD_ROP_ACT, table_bg(bank), table_ba(bank))) @(negedge clk);
    u_host.inject = 1;
    fork
      u_host.act(table_bg(bank), table_ba(bank), row);
      begin
        repeat (gap) @(negedge clk);
        case (op)
          UOD_COP_RD:  u_host.rd(table_bg(bank), table_ba(bank), 7'd0);
          UOD_COP_WR:  u_host.wr(table_bg(bank), table_ba(bank), 7'd1, data);
          default:     u_host.wrm(table_bg(bank), table_ba(bank), 7'd2, data, 16'h00FF);
        endcase
      end
    join
    u_host.inject = 0;
    act_cycle = u_host.row_cycle;
    if (u_host.col_cycle - u_host.row_cycle != gap)
      check_fail($sformatf("column command %0d cycles after the ACT, expected %0d", u_host.col_cycle - u_host.row_cycle,
                           gap));
  endtask

  // ==========================================================================
  // Exhaustive single and double flips of one entry, in every entry position
  // ==========================================================================
  // A run checks the single and double flips of the entries +code_first to
  // +code_first + +code_count - 1, so that the list can split the 192 and
  // 2,208 cases over short runs.
  task automatic test_rtab_code_table();
    localparam int PAIRS   = 276;
    int        pair_a [PAIRS];
    int        pair_b [PAIRS];
    int        first_entry;
    int        entries;
    int        first_case;
    int        first_single;
    int        singles;
    int        doubles;
    int        corrected;
    int        detected;
    int        count;
    int        errors_before [32];
    bit [31:0] used;
    bit [31:0] lost;
    longint    t;

    if (!$value$plusargs("code_first=%d", first_entry)) first_entry = 0;
    if (!$value$plusargs("code_count=%d", entries)) entries = 8;
    first_case   = first_entry * PAIRS;
    doubles      = entries * PAIRS;
    first_single = first_entry * 24;
    singles      = entries * 24;

    count = 0;
    for (int a = 0; a < 24; a++)
      for (int b = a + 1; b < 24; b++) begin
        pair_a[count] = a;
        pair_b[count] = b;
        count++;
      end
    table_full_image(7);
    u_fuse.pause_percent = 0;
    start_block(2);
    u_host.quiet = 1;
    rtab_scrub(1'b0);
    table_fill_rows();

    // Singles: 32 cases a round, one in each bank word
    corrected = 0;
    count     = 0;
    for (int round = 0; round < (singles + 31) / 32; round++) begin
      used = '0;
      for (int b = 0; b < 32 && round * 32 + b < singles; b++) begin
        int c;
        c       = first_single + round * 32 + b;
        used[b] = 1'b1;
        rtab_flip(b, c / 24, c % 24);
      end
      for (int b = 0; b < 32 && used[b]; b++) begin
        int    c;
        int    entry;
        int    other;
        string where;
        c     = first_single + round * 32 + b;
        entry = c / 24;
        other = (entry + 1 + b % 7) % 8;
        where = $sformatf("bank %0d entry %0d bit %0d flipped", b, entry, c % 24);
        errors_before[b] = total_errors();
        act_expect(b, table_rows[b][entry], spare_row(entry), where);
        u_host.rd(table_bg(b), table_ba(b), 7'd0);
        u_host.pre(table_bg(b), table_ba(b));
        act_expect(b, table_rows[b][other], spare_row(other), {where, ", other entry"});
        u_host.rd(table_bg(b), table_ba(b), 7'd0);
        u_host.pre(table_bg(b), table_ba(b));
      end
      u_host.drain();
      repeat (8) @(posedge clk);
      #0.2ns;
      count += $countones(used);
      table_expect_lost(32'd0, $sformatf("single round %0d", round));
      table_expect_reg(UOD_REG_RTAB_CECNT, 8'(count), $sformatf("single round %0d", round));
      table_expect_reg(UOD_REG_RTAB_STAT, 8'h01, $sformatf("single round %0d", round));
      table_expect_reg(UOD_REG_RTAB_FLOST, 8'h00, $sformatf("single round %0d", round));
      for (int b = 0; b < 32; b++) begin
        if (rtab_ram_word(b) != table_clean_word(b))
          check_fail($sformatf("single round %0d: word %0d not written back clean: %h", round, b, rtab_ram_word(b)));
        else if (used[b] && total_errors() == errors_before[b]) corrected++;
      end
    end
    check_viol(7'h00, "single flips");
    u_host.regw(UOD_REG_RTAB_CMD, 8'h02);

    // Doubles: 32 cases a round, then a reload brings every bank back. Half
    // the detecting ACTs name the flipped entry's row, which then opens
    // unrepaired, and half name another entry's row, which opens its spare.
    detected = 0;
    for (int round = 0; round < (doubles + 31) / 32; round++) begin
      used = '0;
      for (int b = 0; b < 32 && round * 32 + b < doubles; b++) begin
        int c;
        c       = first_case + round * 32 + b;
        used[b] = 1'b1;
        rtab_double(b, c / PAIRS, pair_a[c % PAIRS], pair_b[c % PAIRS]);
      end
      for (int b = 0; b < 32 && used[b]; b++) begin
        int    c;
        int    entry;
        int    other;
        string where;
        c     = first_case + round * 32 + b;
        entry = c / PAIRS;
        other = (entry + 1 + b % 7) % 8;
        where = $sformatf("bank %0d entry %0d bits %0d and %0d flipped", b, entry, pair_a[c % PAIRS], pair_b[c % PAIRS]);
        errors_before[b] = total_errors();
        if (c % 2 == 0) act_expect(b, table_rows[b][entry], {1'b0, table_rows[b][entry]}, where);
        else act_expect(b, table_rows[b][other], spare_row(other), {where, ", other entry"});
        u_host.rd(table_bg(b), table_ba(b), 7'd0);
        u_host.pre(table_bg(b), table_ba(b));
        table_act_refused(b, table_rows[b][(c % 2 == 0) ? other : entry], {where, ", second ACT"});
      end
      rtab_read_lost(lost, t);
      for (int b = 0; b < 32; b++)
        if (used[b] && lost[b] && total_errors() == errors_before[b]) detected++;
      if (lost != used) check_fail($sformatf("double round %0d: RTAB_LOST %h, expected %h", round, lost, used));
      table_expect_reg(UOD_REG_RTAB_FLOST, 8'h80, $sformatf("double round %0d", round));
      table_expect_reg(UOD_REG_RTAB_CECNT, 8'h00, $sformatf("double round %0d", round));
      table_expect_reg(UOD_REG_RTAB_STAT, 8'h04, $sformatf("double round %0d", round));
      check_viol(7'h40, $sformatf("double round %0d", round));
      clear_viol();
      table_reload($sformatf("double round %0d", round));
    end

    // Every bank back in service with the fuse image's mapping
    for (int b = 0; b < 32; b++) begin
      act_expect(b, table_rows[b][b % 8], spare_row(b % 8), "after the last reload");
      u_host.rd(table_bg(b), table_ba(b), 7'd0);
      u_host.pre(table_bg(b), table_ba(b));
    end
    $display("tb: rtab_code_table: %0d of %0d single flips corrected, %0d of %0d double flips detected (entries %0d to %0d)",
             corrected, singles, detected, doubles, first_entry, first_entry + entries - 1);
    if (corrected != singles || detected != doubles) check_fail("not every flip of the code table was handled");
  endtask

  // ==========================================================================
  // A double flip found by an ACT's own lookup (RT-1)
  // ==========================================================================
  task automatic test_rtab_act_double();
    localparam int        BANK   = 9;
    localparam int        ENTRY  = 3;
    localparam bit [16:0] ROW    = 17'h01234;
    localparam bit [16:0] HAMMER = 17'h00200;
    localparam bit [16:0] OTHER  = 17'h00300;
    bit [1:0]   ops [7];
    bit [127:0] data;
    longint     act_cycle;
    longint     start;
    int         refs;
    int         rows [$];
    int         seen [$];

    for (int e = 0; e <= ENTRY; e++) u_fuse.preset(BANK, e, 1'b1, ROW - 17'(ENTRY - e) * 17'h10);
    start_block(2);
    rtab_scrub(1'b0);
    u_host.regw(UOD_REG_T_RCD, 8'd3);
    for (int c = 0; c < 8; c++) begin
      plant_word(5'(BANK), spare_row(ENTRY), 6'(c), u_ref.encode(random_data()));
      plant_word(5'(BANK), {1'b0, ROW}, 6'(c), u_ref.encode(random_data()));
    end
    // The highest mitigation table entry of the bank, for the RFM below
    table_zero_count(BANK, {1'b0, ROW});
    table_zero_count(BANK, {1'b0, HAMMER});
    hammer_row(BANK, int'(HAMMER), 24);

    // A command under the tRCD floor reaches the array read lane before the
    // ACT opens the row, so gaps 1 and 2 use WR, whose array write comes
    // after it. The final array compare shows where those writes landed.
    ops = '{UOD_COP_RD, UOD_COP_WR, UOD_COP_WR, UOD_COP_RD, UOD_COP_WR, UOD_COP_WRM, UOD_COP_RD};
    for (int gap = 1; gap <= 6; gap++) begin
      string where;
      where = $sformatf("column command %0d cycles after the detecting ACT", gap);
      rtab_double(BANK, ENTRY, gap, 20 - gap);
      data = random_data();
      table_act_then_col(BANK, ROW, gap, ops[gap], data, act_cycle);
      u_host.drain();
      if (u_array.bank_row[BANK] != {1'b0, ROW})
        check_fail($sformatf("%s: detecting ACT opened %h, expected the unrepaired row", where, u_array.bank_row[BANK]));
      if ((gap <= 2) != u_host.last_executed)
        check_fail($sformatf("%s: the model %s it", where, u_host.last_executed ? "executed" : "dropped"));

      // Every later column command is dropped
      u_host.rd(table_bg(BANK), table_ba(BANK), 7'd3);
      u_host.wr(table_bg(BANK), table_ba(BANK), 7'd4, random_data());
      u_host.wrm(table_bg(BANK), table_ba(BANK), 7'd5, random_data(), 16'h0F0F);
      u_host.drain();
      repeat (10) @(posedge clk);
      table_expect_lost(32'(1) << BANK, where);
      table_expect_reg(UOD_REG_RTAB_FLOST, 8'h80 | 8'(BANK), where);
      check_viol((gap <= 2) ? 7'h41 : 7'h40, where);
      table_expect_reg(UOD_REG_VIOL_FCLASS, (gap <= 2) ? 8'h80 : 8'h86, where);
      table_expect_reg(UOD_REG_VIOL_FBANK, 8'(BANK), where);
      clear_viol();

      // A reload with the row open leaves the mark, so the row stays closed
      // to column commands until its PRE
      if (gap == 4) begin
        table_reload(where);
        u_host.rd(table_bg(BANK), table_ba(BANK), 7'd0);
        u_host.drain();
        check_viol(7'h40, {where, ", RD after a reload with the row open"});
        clear_viol();
      end

      u_host.pre(table_bg(BANK), table_ba(BANK));
      u_host.drain();
      repeat (UOD_ROWA_OFS + 2) @(posedge clk);
      if (u_array.bank_open[BANK]) check_fail($sformatf("%s: the PRE left the bank open", where));

      // Refresh and mitigation go on in the lost bank
      if (gap == 3) begin
        refs  = u_array.refs;
        start = cycle;
        u_host.ref_ab();
        u_host.drain();
        repeat (UOD_TRFCAB_RST + 8) @(posedge clk);
        if (u_array.refs - refs != 32 || u_array.last_ref[BANK] < start)
          check_fail($sformatf("%s: REFAB made %0d refreshes, expected 32 with bank %0d", where, u_array.refs - refs,
                               BANK));
        refs  = u_array.refs;
        start = cycle;
        u_host.ref_sb(table_ba(BANK));
        u_host.drain();
        repeat (UOD_TRFCSB_RST + 8) @(posedge clk);
        if (u_array.refs - refs != 8 || u_array.last_ref[BANK] < start)
          check_fail($sformatf("%s: REFSB made %0d refreshes, expected 8 with bank %0d", where, u_array.refs - refs,
                               BANK));
        start = cycle;
        u_host.rfm(table_bg(BANK), table_ba(BANK));
        u_host.drain();
        repeat (UOD_TRFM_RST + 8) @(posedge clk);
        nrr_step_rows({1'b0, HAMMER}, 2, rows);
        lane_b_acts(BANK, start, cycle, seen);
        if (seen != rows) check_fail($sformatf("%s: RFM of the lost bank activated%s, expected%s", where,
                                               nrr_rows_text(seen), nrr_rows_text(rows)));
        table_act_refused(BANK, OTHER, {where, ", later ACT"});
        check_viol(7'h40, {where, ", later ACT"});
        clear_viol();
      end

      // After a reload the row maps to its spare again
      if (gap != 4) table_reload(where);
      act_expect(BANK, ROW, spare_row(ENTRY), {where, ", after the reload"});
      u_host.rd(table_bg(BANK), table_ba(BANK), 7'd0);
      u_host.pre(table_bg(BANK), table_ba(BANK));
      u_host.drain();
      check_viol(7'h00, {where, ", after the reload"});
    end
    $display("tb: rtab_act_double: %0d column commands refused, %0d ACTs refused", u_ref.rtab_col_refusals,
             u_ref.rtab_act_refusals);
  endtask

  // ==========================================================================
  // Random table RAM at reset, slow fuse (RT-2)
  // ==========================================================================
  task automatic test_rtab_reset_slow_fuse();
    int        seed;
    int        state;
    int        banks [$];
    int        entries [$];
    bit [16:0] rows [$];
    bit [127:0] data;
    bit [127:0] value;
    bit        corr;
    bit        ue;
    longint    rise;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    state = seed;
    for (int i = 0; i < 12; i++) begin
      int bank;
      bank = $unsigned($random(state)) % 32;
      banks.push_back(bank);
      entries.push_back(i % 8);
      rows.push_back(17'($random(state)) | 17'h02000);
      u_fuse.preset(bank, i % 8, 1'b1, rows[i]);
    end
    u_fuse.set_period(4);

    rtab_fill_random(seed);
    enter_reset();
    repeat (3) @(negedge clk);
    rtab_fill_random(seed + 100);
    repeat (3) @(negedge clk);
    leave_reset();
    rise = -1;
    while (fuse_load_req !== 1'b1 && cycle < 100) @(posedge clk);
    rise = cycle;
    init_block(2);
    if (u_fuse.load_done_time - rise < 4 * (UOD_FUSE_BITS - 1))
      check_fail($sformatf("the load took %0d cycles at one bit every 4", u_fuse.load_done_time - rise));

    table_expect_lost(32'd0, "after the load");
    table_expect_reg(UOD_REG_RTAB_CECNT, 8'h00, "after the load");
    table_expect_reg(UOD_REG_RTAB_STAT, 8'h00, "after the load");
    table_expect_reg(UOD_REG_RTAB_FLOST, 8'h00, "after the load");
    for (int b = 0; b < 32; b++)
      if (rtab_ram_word(b) != table_clean_word(b))
        check_fail($sformatf("word %0d after the load is %h, expected %h", b, rtab_ram_word(b), table_clean_word(b)));

    // A whole scrub round finds nothing
    rtab_wait_scrub_round();
    table_expect_lost(32'd0, "after a scrub round");
    table_expect_reg(UOD_REG_RTAB_CECNT, 8'h00, "after a scrub round");
    table_expect_reg(UOD_REG_RTAB_STAT, 8'h00, "after a scrub round");

    // Normal service: the newest entry of each row wins
    foreach (banks[i]) begin
      int newest;
      newest = -1;
      for (int e = 0; e < 8; e++)
        if (u_fuse.entry_valid[banks[i]][e] && u_fuse.entry_row[banks[i]][e] == rows[i]) newest = e;
      act_expect(banks[i], rows[i], spare_row(newest), $sformatf("repaired row %h of bank %0d", rows[i], banks[i]));
      data = random_data();
      u_host.wr(table_bg(banks[i]), table_ba(banks[i]), 7'd9, data);
      u_host.drain();
      u_host.rd_wait(table_bg(banks[i]), table_ba(banks[i]), 7'd9, value, corr, ue);
      if (value != data || corr || ue) check_fail($sformatf("read of repaired row %h: %h, expected %h", rows[i], value, data));
      u_host.pre(table_bg(banks[i]), table_ba(banks[i]));
      table_zero_count(banks[i], {1'b0, 17'h00100 + 17'(i)});
      act_expect(banks[i], 17'h00100 + 17'(i), {1'b0, 17'h00100 + 17'(i)}, "unrepaired row");
      u_host.wr(table_bg(banks[i]), table_ba(banks[i]), 7'd3, random_data());
      u_host.rd(table_bg(banks[i]), table_ba(banks[i]), 7'd3);
      u_host.pre(table_bg(banks[i]), table_ba(banks[i]));
    end
    u_host.drain();
    check_viol(7'h00, "normal service after a reset with random table contents");
  endtask

  // ==========================================================================
  // Reload in refresh and RFM traffic at a slow fuse rate (RT-3)
  // ==========================================================================
  bit table_traffic_run;
  bit table_traffic_hold;
  bit table_traffic_idle;
  int table_refabs;
  int table_refsbs;
  int table_rfms;

  // One REFAB or four REFSBs each refresh interval, and an RFM to bank 30
  // between them, until the test stops it
  task automatic table_refresh_traffic(int interval);
    longint next;
    int     turn;
    next = cycle;
    turn = 0;
    while (table_traffic_run) begin
      table_traffic_idle = 1;
      while ((table_traffic_hold || cycle < next) && table_traffic_run) @(posedge clk);
      if (!table_traffic_run) break;
      table_traffic_idle = 0;
      if (turn % 2 == 0) begin
        u_host.ref_ab();
        table_refabs++;
      end else begin
        for (int ba = 0; ba < 4; ba++) u_host.ref_sb(2'(ba));
        table_refsbs += 4;
      end
      u_host.rfm(3'd7, 2'd2);
      table_rfms++;
      turn++;
      next += interval;
    end
    table_traffic_idle = 1;
  endtask

  task automatic table_traffic_pause();
    table_traffic_hold = 1;
    wait (table_traffic_idle);
    u_host.drain();
    while (u_ref.in_slot(30, cycle) || u_ref.in_slot(0, cycle)) @(posedge clk);
    #0.2ns;
  endtask

  task automatic test_rtab_reload_traffic();
    localparam int        INTERVAL  = 1600;
    localparam int        BANK_OLD  = 4;
    localparam int        BANK_NEW  = 12;
    localparam int        BANK_SOFT = 20;
    localparam int        BANK_LOST = 7;
    localparam bit [16:0] ROW_OLD   = 17'h00A00;
    localparam bit [16:0] ROW_NEW   = 17'h00C00;
    localparam bit [16:0] ROW_SOFT  = 17'h00300;
    longint     w;
    longint     first_act;
    longint     lost_cycle;
    bit [31:0]  lost_seen;
    longint     burst [$];
    int         burst_bank [$];
    bit         burst_done [$];
    int         refs;
    int         next_bank;
    bit [7:0]   soft_map;

    u_fuse.preset(BANK_OLD, 0, 1'b1, ROW_OLD);
    start_block(2);
    table_zero_count(BANK_OLD, {1'b0, ROW_OLD});
    for (int n = 0; n < 2048; n++) table_zero_count(n % 8 * 4 + n / 8 % 4, {1'b0, 17'h00800 + 17'(n)});
    rtab_scrub(1'b0);
    u_host.regw_n(UOD_REG_T_REFI, 2, INTERVAL);
    soft_repair(BANK_SOFT, ROW_SOFT);

    // A lost bank, so that the lost vector clearing at the end is seen
    rtab_double(BANK_LOST, 0, 2, 11);
    act_expect(BANK_LOST, 17'h00040, {1'b0, 17'h00040}, "detecting ACT");
    u_host.pre(table_bg(BANK_LOST), table_ba(BANK_LOST));
    u_host.drain();
    clear_viol();

    // The fuse image changes, so that the new table is visible
    u_fuse.preset(BANK_OLD, 0, 1'b0, ROW_OLD);
    u_fuse.preset(BANK_NEW, 0, 1'b1, ROW_NEW);
    u_fuse.set_period(4);

    refs               = u_array.refs;
    table_refabs       = 0;
    table_refsbs       = 0;
    table_rfms         = 0;
    table_traffic_run  = 1;
    table_traffic_hold = 1;
    table_traffic_idle = 1;
    fork
      table_refresh_traffic(INTERVAL);
    join_none

    // The write in cycle w, an ACT in cycle w served with the old table, one
    // in w+1 dropped, and RTAB_STAT read in w+1 and w+2
    u_host.plan_write(UOD_REG_RTAB_CMD, 8'h01);
    u_host.plan_read(UOD_REG_RTAB_STAT);
    u_host.plan_read(UOD_REG_RTAB_STAT);
    fork
      u_host.plan_run();
      begin
        u_host.act(table_bg(BANK_OLD), table_ba(BANK_OLD), ROW_OLD);
        first_act = u_host.row_cycle;
        u_host.act(table_bg(BANK_SOFT), table_ba(BANK_SOFT), ROW_SOFT);
      end
    join
    w = u_host.burst_first;
    if (first_act != w) check_fail($sformatf("ACT in cycle %0d, reload written in %0d", first_act, w));
    if (u_host.row_cycle != w + 1 || u_host.last_executed)
      check_fail($sformatf("ACT in cycle %0d after the reload write in %0d: %s", u_host.row_cycle, w,
                           u_host.last_executed ? "executed" : "dropped"));
    u_host.drain();
    if (u_array.bank_row[BANK_OLD] != spare_row(0)) check_fail("the ACT in the reload's cycle did not use the old table");
    u_host.pre(table_bg(BANK_OLD), table_ba(BANK_OLD));
    u_host.drain();
    table_traffic_hold = 0;

    // While the load runs: ACTs and NRRs refused, repairs refused, REFs go on
    forever begin
      repeat (700) @(posedge clk);
      #0.2ns;
      if (u_fuse.load_index >= UOD_FUSE_BITS - 400) break;
      table_traffic_pause();
      // The specification does not say what RTAB_LOST shows while every bank
      // counts as lost, so it is only printed
      rtab_read_lost(lost_seen, lost_cycle);
      $display("tb: RTAB_LOST %h in cycle %0d of the reload", lost_seen, lost_cycle);
      table_act_refused(BANK_NEW, ROW_NEW, "ACT during the reload");
      u_host.regw(UOD_REG_RPR_BANK, 8'(BANK_SOFT));
      u_host.regw_n(UOD_REG_SPPR_ROW, 3, 32'h00500);
      settle_repair();
      u_host.regr(UOD_REG_RPR_SOFT, soft_map);
      if (soft_map != 8'h01) check_fail($sformatf("a soft repair during the reload changed RPR_SOFT to %h", soft_map));
      check_reg(UOD_REG_RPR_STAT, 8'h02, 8'h03, "soft repair during the reload");
      u_host.regw(UOD_REG_RPR_STAT, 8'h02);
      table_traffic_hold = 0;
    end

    // ACTs in every cycle across the load end, one bank group after another
    table_traffic_pause();
    while (u_fuse.load_index < UOD_FUSE_BITS - 3) @(posedge clk);
    next_bank = 0;
    u_host.inject = 1;
    while (!(u_ref.rtab_reload_end >= 0 && burst.size() > 0 && burst[burst.size()-1] >= u_ref.rtab_reload_end)) begin
      u_host.act(3'(next_bank % 8), 2'(next_bank / 8 % 4), 17'h00800 + 17'(next_bank));
      burst.push_back(u_host.row_cycle);
      burst_bank.push_back(next_bank % 8 * 4 + next_bank / 8 % 4);
      burst_done.push_back(u_host.last_executed);
      next_bank++;
      if (burst.size() > 2000) break;
    end
    u_host.inject = 0;
    foreach (burst[i])
      if (burst_done[i] != (burst[i] + 1 >= u_ref.rtab_reload_end))
        check_fail($sformatf("ACT in cycle %0d with the load ending in %0d was %s", burst[i], u_ref.rtab_reload_end,
                             burst_done[i] ? "executed" : "dropped"));
    $display("tb: reload written in cycle %0d, load end in cycle %0d, %0d ACTs across the end", w,
             u_ref.rtab_reload_end, burst.size());
    u_host.drain();
    repeat (8) @(posedge clk);
    u_host.prea();
    u_host.drain();
    repeat (8) @(posedge clk);
    #0.2ns;
    table_expect_reg(UOD_REG_RTAB_STAT, 8'h00, "after the reload");
    table_expect_lost(32'd0, "after the reload");
    table_expect_reg(UOD_REG_RTAB_FLOST, 8'h00, "after the reload");

    // The fuse image's mapping, soft entries kept, the lost bank back
    table_traffic_hold = 0;
    repeat (INTERVAL) @(posedge clk);
    table_traffic_run = 0;
    wait (table_traffic_idle);
    u_host.drain();
    while (u_ref.in_slot(30, cycle) || u_ref.in_slot(0, cycle)) @(posedge clk);
    #0.2ns;
    act_expect(BANK_NEW, ROW_NEW, spare_row(0), "entry added to the fuse image");
    act_expect(BANK_OLD, ROW_OLD, {1'b0, ROW_OLD}, "entry removed from the fuse image");
    act_expect(BANK_SOFT, ROW_SOFT, spare_row(8), "soft entry across the reload");
    act_expect(BANK_LOST, 17'h00040, {1'b0, 17'h00040}, "bank lost before the reload");
    u_host.prea();
    u_host.drain();
    repeat (UOD_ROWA_OFS + 4) @(posedge clk);
    if (u_array.refs - refs != 32 * table_refabs + 8 * table_refsbs)
      check_fail($sformatf("%0d refreshes for %0d REFABs and %0d REFSBs", u_array.refs - refs, table_refabs,
                           table_refsbs));
    $display("tb: %0d REFABs, %0d REFSBs and %0d RFMs across the reload, %0d refreshes", table_refabs, table_refsbs,
             table_rfms, u_array.refs - refs);
    check_viol(7'h40, "refresh traffic across the reload");
  endtask

  // ==========================================================================
  // Table registers
  // ==========================================================================
  task automatic test_rtab_regs();
    localparam int        BANK_A = 5;
    localparam int        BANK_B = 17;
    localparam int        BANK_C = 26;
    localparam int        BANK_D = 11;
    localparam int        BANK_E = 12;
    bit [7:0]  data;
    bit [31:0] lost;
    longint    t;
    int        bank;

    for (int b = 0; b < 32; b++) u_fuse.preset(b, 0, 1'b1, 17'h04000 + 17'(b));
    start_block(2);

    // Reset values and RW
    table_expect_reg(UOD_REG_RTAB_CTL, 8'h01, "reset");
    table_expect_reg(UOD_REG_RTAB_CMD, 8'h00, "reset");
    table_expect_reg(UOD_REG_RTAB_STAT, 8'h00, "reset");
    table_expect_reg(UOD_REG_RTAB_CECNT, 8'h00, "reset");
    table_expect_reg(UOD_REG_RTAB_FLOST, 8'h00, "reset");
    table_expect_lost(32'd0, "reset");
    u_host.regw(UOD_REG_RTAB_CTL, 8'hFE);
    table_expect_reg(UOD_REG_RTAB_CTL, 8'h00, "RTAB_CTL written 0xFE");
    u_host.regw(UOD_REG_RTAB_CTL, 8'hFF);
    table_expect_reg(UOD_REG_RTAB_CTL, 8'h01, "RTAB_CTL written 0xFF");

    // RTAB_CTL bit 0 runs the scrub: a flip stays while it is clear, and a
    // round after it is set the flip is counted and written back. A double
    // flip found by the scrub marks its bank lost.
    rtab_scrub(1'b0);
    rtab_flip(BANK_D, 0, 13);
    rtab_wait_scrub_round();
    table_expect_reg(UOD_REG_RTAB_CECNT, 8'h00, "a round with the scrub off");
    if (rtab_ram_word(BANK_D) == table_clean_word(BANK_D))
      check_fail("the flip was written back with the scrub off");
    rtab_scrub(1'b1);
    rtab_wait_scrub_round();
    rtab_sync("a round with the scrub on");
    rtab_check_regs("a round with the scrub on");
    u_host.regr(UOD_REG_RTAB_CECNT, data);
    if (data < 1 || data > 3) check_fail($sformatf("RTAB_CECNT %0d after the scrub found one flip", data));
    table_expect_reg(UOD_REG_RTAB_STAT, 8'h01, "a round with the scrub on");
    if (rtab_ram_word(BANK_D) != table_clean_word(BANK_D))
      check_fail("the scrub did not write the corrected word back");
    rtab_double(BANK_E, 0, 2, 22);
    rtab_wait_scrub_round();
    rtab_sync("a double flip found by the scrub");
    table_expect_lost(32'(1) << BANK_E, "a double flip found by the scrub");
    table_expect_reg(UOD_REG_RTAB_FLOST, 8'h80 | 8'(BANK_E), "a double flip found by the scrub");
    rtab_scrub(1'b0);
    table_reload("a double flip found by the scrub");
    u_host.regw(UOD_REG_RTAB_CMD, 8'h02);
    repeat (2) @(posedge clk);

    // 300 corrected reads saturate the count at 255
    for (int i = 0; i < 300; i++) begin
      bank = i % 32;
      rtab_flip(bank, 0, i % 24);
      u_host.act(table_bg(bank), table_ba(bank), 17'h04000 + 17'(bank));
      u_host.pre(table_bg(bank), table_ba(bank));
      if (i == 254 || i == 255) begin
        u_host.drain();
        repeat (6) @(posedge clk);
        table_expect_reg(UOD_REG_RTAB_CECNT, (i < 255) ? 8'(i + 1) : 8'hFF, "near saturation");
      end
    end
    u_host.drain();
    repeat (8) @(posedge clk);
    table_expect_reg(UOD_REG_RTAB_CECNT, 8'hFF, "300 corrected reads");
    table_expect_reg(UOD_REG_RTAB_STAT, 8'h01, "300 corrected reads");

    // The clear, and its same-cycle rule: a corrected read whose cycle r+1
    // is the clear's cycle is cleared, one a cycle later is counted after it
    u_host.regw(UOD_REG_RTAB_CMD, 8'h02);
    repeat (2) @(posedge clk);
    table_expect_reg(UOD_REG_RTAB_CECNT, 8'h00, "after the clear");
    table_expect_reg(UOD_REG_RTAB_STAT, 8'h00, "after the clear");
    for (int gap = 3; gap >= 2; gap--) begin
      rtab_flip(BANK_C, 0, gap + 5);
      fork
        u_host.act(table_bg(BANK_C), table_ba(BANK_C), 17'h04000 + 17'(BANK_C));
        begin
          repeat (gap) @(negedge clk);
          u_host.regw(UOD_REG_RTAB_CMD, 8'h02);
        end
      join
      if (u_host.reg_cycle - u_host.row_cycle != gap)
        check_fail($sformatf("clear %0d cycles after the ACT, expected %0d", u_host.reg_cycle - u_host.row_cycle, gap));
      u_host.pre(table_bg(BANK_C), table_ba(BANK_C));
      u_host.drain();
      repeat (4) @(posedge clk);
      table_expect_reg(UOD_REG_RTAB_CECNT, (gap == 3) ? 8'h00 : 8'h01, $sformatf("clear %0d cycles after the ACT", gap));
      table_expect_reg(UOD_REG_RTAB_STAT, (gap == 3) ? 8'h00 : 8'h01, $sformatf("clear %0d cycles after the ACT", gap));
      u_host.regw(UOD_REG_RTAB_CMD, 8'h02);
    end

    // The first lost bank, and RTAB_LOST latched by its low byte
    rtab_double(BANK_A, 0, 1, 9);
    act_expect(BANK_A, 17'h00010, {1'b0, 17'h00010}, "first lost bank");
    u_host.pre(table_bg(BANK_A), table_ba(BANK_A));
    u_host.drain();
    u_host.regr(UOD_REG_RTAB_LOST, data);
    rtab_double(BANK_B, 0, 0, 23);
    act_expect(BANK_B, 17'h00011, {1'b0, 17'h00011}, "second lost bank");
    u_host.pre(table_bg(BANK_B), table_ba(BANK_B));
    u_host.drain();
    repeat (4) @(posedge clk);
    for (int i = 1; i < 4; i++) begin
      u_host.regr(UOD_REG_RTAB_LOST + 8'(i), data);
      if (data != 8'h00) check_fail($sformatf("RTAB_LOST byte %0d reads %h from the latch, expected 00", i, data));
    end
    table_expect_lost((32'(1) << BANK_A) | (32'(1) << BANK_B), "two banks lost");
    table_expect_reg(UOD_REG_RTAB_FLOST, 8'h80 | 8'(BANK_A), "two banks lost");
    table_expect_reg(UOD_REG_RTAB_STAT, 8'h04, "two banks lost");

    // Hard repair of a lost bank refused
    u_host.regw(UOD_REG_RPR_BANK, 8'(BANK_A));
    u_host.regw_n(UOD_REG_HPPR_ROW, 3, 32'h00700);
    settle_repair();
    check_reg(UOD_REG_RPR_STAT, 8'h06, 8'h07, "hard repair of a lost bank");
    if (fuse_prog_req === 1'b1) check_fail("a hard repair of a lost bank requested a fuse program");
    u_host.regw(UOD_REG_RPR_STAT, 8'h02);
    settle_repair();

    // The other order after a reload
    table_reload("first order");
    rtab_double(BANK_B, 0, 5, 6);
    act_expect(BANK_B, 17'h00012, {1'b0, 17'h00012}, "first lost bank, other order");
    u_host.pre(table_bg(BANK_B), table_ba(BANK_B));
    rtab_double(BANK_A, 0, 12, 13);
    act_expect(BANK_A, 17'h00013, {1'b0, 17'h00013}, "second lost bank, other order");
    u_host.pre(table_bg(BANK_A), table_ba(BANK_A));
    u_host.drain();
    repeat (4) @(posedge clk);
    table_expect_reg(UOD_REG_RTAB_FLOST, 8'h80 | 8'(BANK_B), "two banks lost, other order");
    table_reload("second order");

    // A reload refused while a hard repair is busy and while a reload runs
    u_fuse.prog_delay = 300;
    u_host.regw(UOD_REG_RPR_BANK, 8'(BANK_C));
    u_host.regw_n(UOD_REG_HPPR_ROW, 3, 32'h00701);
    repeat (20) @(posedge clk);
    u_host.regw(UOD_REG_RTAB_CMD, 8'h01);
    repeat (4) @(posedge clk);
    check_reg(UOD_REG_RPR_STAT, 8'h07, 8'h07, "reload during a hard repair");
    table_expect_reg(UOD_REG_RTAB_STAT, 8'h00, "reload during a hard repair");
    while (fuse_prog_ack !== 1'b1) @(posedge clk);
    settle_repair();
    u_host.regw(UOD_REG_RPR_STAT, 8'h02);
    settle_repair();
    check_reg(UOD_REG_RPR_STAT, 8'h04, 8'h07, "after the hard repair");
    act_expect(BANK_C, 17'h00701, spare_row(1), "hard repair next to a refused reload");
    u_host.pre(table_bg(BANK_C), table_ba(BANK_C));
    u_host.regw(UOD_REG_RTAB_CMD, 8'h01);
    repeat (10) @(posedge clk);
    u_host.regw(UOD_REG_RTAB_CMD, 8'h01);
    repeat (4) @(posedge clk);
    check_reg(UOD_REG_RPR_STAT, 8'h02, 8'h03, "reload during a reload");
    u_host.regw(UOD_REG_RPR_BANK, 8'(BANK_C));
    u_host.regw_n(UOD_REG_HPPR_ROW, 3, 32'h00702);
    settle_repair();
    if (fuse_prog_req === 1'b1) check_fail("a hard repair during a reload requested a fuse program");
    rtab_wait_reload();
    u_host.regw(UOD_REG_RPR_STAT, 8'h02);
    settle_repair();
    check_reg(UOD_REG_RPR_STAT, 8'h04, 8'h07, "after the reload");
    check_reg(UOD_REG_RPR_HARD, 8'h03, 8'hFF, "after the reload");
    act_expect(BANK_C, 17'h00701, spare_row(1), "hard repair across a reload");
    u_host.pre(table_bg(BANK_C), table_ba(BANK_C));
    u_host.drain();
  endtask

  // ==========================================================================
  // NRR whose own lookup finds a double flip
  // ==========================================================================
  task automatic test_rtab_nrr_lost();
    localparam int BANK = 5;
    longint    start;
    int        length;
    int        aggressor;
    int        seen [$];

    u_fuse.preset(BANK, 0, 1'b1, 17'h01000);
    neighbor_setup(6);
    rtab_scrub(1'b0);

    // A held request: two hot rows, the first NRR runs a pending step and
    // its row is held
    neighbor_make_hot(BANK, 200, "first hot row");
    neighbor_make_hot(BANK, 260, "second hot row");
    neighbor_request(BANK, 400, start);
    neighbor_expect_other(BANK, 400, start, start + neighbor_length, "first NRR", aggressor);
    neighbor_expect_status(32'(1) << BANK, 1'b0, 0, "first NRR");

    // With pending work the pending step runs, the row is dropped and the
    // held request stays
    rtab_double(BANK, 0, 3, 4);
    neighbor_request(BANK, 440, start);
    neighbor_expect_other(BANK, 440, start, start + neighbor_length, "NRR finding the double flip", aggressor);
    neighbor_expect_status(32'(1) << BANK, 1'b1, BANK, "NRR finding the double flip");
    if (u_ref.rtab_nrr_lost_drops != 1) check_fail("the model did not drop the NRR's row");
    table_expect_lost(32'(1) << BANK, "NRR finding the double flip");
    table_expect_reg(UOD_REG_RTAB_FLOST, 8'h80 | 8'(BANK), "NRR finding the double flip");
    check_viol(7'h00, "NRR finding the double flip");

    // A later NRR to the lost bank is refused
    u_host.nrr(table_bg(BANK), table_ba(BANK), 17'd480);
    if (u_host.last_executed) check_fail("the model accepted an NRR to a lost bank");
    check_viol(7'h40, "NRR to a lost bank");
    clear_viol();

    // Without pending work no step runs, with a request held and without
    neighbor_end_episode("after the pending steps");
    neighbor_clear_drop();
    table_reload("NRR with pending work");
    for (int pass = 0; pass < 2; pass++) begin
      int    row;
      string where;
      row   = 520 + 80 * pass;
      where = pass ? "NRR finding the double flip with nothing pending or held"
                   : "NRR finding the double flip with a request held and nothing pending";
      if (pass == 1) begin
        neighbor_refresh(1'b0, BANK, start, length);
        neighbor_expect_status(32'd0, 1'b0, 0, "REFAB running the held request");
      end
      rtab_double(BANK, 0, 7 + pass, 21);
      neighbor_request(BANK, row, start);
      lane_b_acts(BANK, start, start + neighbor_length, seen);
      if (seen.size() != 0) check_fail($sformatf("%s: lane B activated%s", where, nrr_rows_text(seen)));
      neighbor_expect_status(pass ? 32'd0 : 32'(1) << BANK, 1'b1, BANK, where);
      table_expect_lost(32'(1) << BANK, where);
      if (alert !== 1'b0) check_fail($sformatf("%s: alert high after an NRR that ran no step", where));
      table_reload(where);
      neighbor_clear_drop();
    end
  endtask

  // ==========================================================================
  // Reload with hard repairs made since reset, without the RAM backdoor
  // ==========================================================================
  task automatic test_rtab_reload_map();
    localparam int        BANK_A = 3;
    localparam int        BANK_B = 22;
    localparam bit [16:0] ROW_A  = 17'h00345;
    localparam bit [16:0] ROW_B  = 17'h11111;
    localparam bit [16:0] ROW_F  = 17'h00999;
    longint w;

    u_fuse.preset(BANK_B, 0, 1'b1, ROW_F);
    u_fuse.prog_delay = 20;
    start_block(2);
    table_zero_count(BANK_A, {1'b0, ROW_B});
    hard_repair(BANK_A, ROW_A);
    hard_repair(BANK_B, ROW_B);
    soft_repair(BANK_B, ROW_F);
    act_expect(BANK_A, ROW_A, spare_row(0), "hard repair before the reload");
    u_host.pre(table_bg(BANK_A), table_ba(BANK_A));
    act_expect(BANK_B, ROW_B, spare_row(1), "hard repair before the reload");
    u_host.pre(table_bg(BANK_B), table_ba(BANK_B));
    u_host.drain();

    rtab_reload(w);
    repeat (4) @(posedge clk);
    table_act_refused(BANK_A, ROW_A, "ACT during the reload");
    rtab_wait_reload();
    clear_viol();

    act_expect(BANK_A, ROW_A, spare_row(0), "hard repair after the reload");
    u_host.pre(table_bg(BANK_A), table_ba(BANK_A));
    act_expect(BANK_B, ROW_B, spare_row(1), "hard repair after the reload");
    u_host.pre(table_bg(BANK_B), table_ba(BANK_B));
    act_expect(BANK_B, ROW_F, spare_row(8), "soft entry over a fuse entry after the reload");
    u_host.pre(table_bg(BANK_B), table_ba(BANK_B));
    act_expect(BANK_A, ROW_B, {1'b0, ROW_B}, "unrepaired row after the reload");
    u_host.pre(table_bg(BANK_A), table_ba(BANK_A));
    u_host.drain();
    u_host.regw(UOD_REG_RPR_BANK, 8'(BANK_B));
    check_reg(UOD_REG_RPR_HARD, 8'h03, 8'hFF, "after the reload");
    table_expect_reg(UOD_REG_RTAB_STAT, 8'h00, "after the reload");
    table_expect_reg(UOD_REG_RTAB_CECNT, 8'h00, "after the reload");
    table_expect_lost(32'd0, "after the reload");
    check_viol(7'h00, "after the reload");
  endtask
