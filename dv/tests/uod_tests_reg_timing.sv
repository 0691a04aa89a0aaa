// ============================================================================
// uod_tests_reg_timing.sv : re-arming, REF_SEL readback and flag clears
// ============================================================================

  // ==========================================================================
  // Injection re-armed around the take of the previous arming
  // ==========================================================================
  // Word that a WR stores with injection at position (or none at -1)
  function automatic bit [135:0] rearm_word(bit [135:0] old_word, bit [6:0] col, bit [127:0] data, int position);
    bit [135:0] word;
    if (u_ref.org_x4) word = write_onto(old_word, placed(col[0], data[63:0]), half_keep(col[0], 8'h00), 1'b1);
    else word = u_ref.encode(data);
    if (position >= 0) word[position] = ~word[position];
    return word;
  endfunction

  // Arm bit read in cycle r, with A taking the first arming in cycle ta, the
  // second arming written in cycle c and its taker in cycle tb (-1 for A).
  // Each take clears the bit at the end of its cycle 5, and the arming wins
  // over a clear of the same cycle.
  function automatic bit rearm_armed(longint r, longint ta, longint c, longint tb);
    longint last_set;
    longint last_clear;
    last_set   = (c < r) ? c : ta - 100;
    last_clear = ta - 1000;
    if (ta + 5 < r) last_clear = ta + 5;
    if (tb >= 0 && tb + 5 < r && tb + 5 > last_clear) last_clear = tb + 5;
    return last_set >= last_clear;
  endfunction

  task automatic rearm_expect_ctl(bit [7:0] expected, string where);
    bit [7:0] control;
    u_host.regr(UOD_REG_ECC_CTL, control);
    if (control != expected) check_fail($sformatf("%s: ECC_CTL %h, expected %h", where, control, expected));
  endtask

  // Write A in cycle ta takes the first arming, ECC_CTL is armed again in
  // cycle c = ta + delay, write B in cycle c + offset and write C 40 cycles
  // after the later of B and c
  task automatic rearm_case(int bank, int row_index, int delay, int offset, int position, string where);
    localparam int WRITES = 3;
    localparam int READS  = 10;
    bit [135:0] old_word [WRITES];
    bit [135:0] expected [WRITES];
    bit [127:0] data [WRITES];
    bit [6:0]   col [WRITES];
    int         codeword [WRITES];
    longint     at [WRITES];
    longint     arm;
    bit [7:0]   control [READS];
    int         taker;
    bit         x4;
    bit [2:0]   bg;
    bit [1:0]   ba;

    x4 = u_ref.org_x4;
    bg = 3'(bank / 4);
    ba = 2'(bank % 4);
    u_host.act(bg, ba, 17'(row_index));
    for (int i = 0; i < WRITES; i++) begin
      codeword[i] = 8 * i + (row_index % 8);
      col[i]      = x4 ? {6'(codeword[i]), 1'(row_index + i)} : 7'(codeword[i]);
      old_word[i] = u_ref.encode(random_data());
      data[i]     = random_data();
      plant_word(5'(bank), u_ref.bank_prow[bank], 6'(codeword[i]), old_word[i]);
    end
    u_host.regw(UOD_REG_ECC_POS0, 8'(position));
    u_host.regw(UOD_REG_ECC_CTL, 8'h04);
    repeat (8) @(posedge clk);
    #0.2ns;

    at[0] = cycle + 4;
    arm   = at[0] + delay;
    at[1] = arm + offset;
    at[2] = ((at[1] > arm) ? at[1] : arm) + 40;
    fork
      begin
        for (int i = 0; i < WRITES; i++) edge_col_at(at[i], UOD_COP_WR, bank, col[i], data[i], '0);
      end
      begin
        // ECC_CTL read in every cycle from ta+1 to ta+10 but the arming
        for (int i = 0; i < READS; i++)
          if (at[0] + 1 + i == arm) u_host.plan_write(UOD_REG_ECC_CTL, 8'h04);
          else u_host.plan_read(UOD_REG_ECC_CTL);
        goto_cycle(at[0] + 1);
        u_host.plan_run();
        if (u_host.burst_first != at[0] + 1)
          check_fail($sformatf("%s: ECC_CTL reads from cycle %0d, intended %0d", where, u_host.burst_first, at[0] + 1));
        for (int i = 0; i < READS; i++) control[i] = u_host.burst_data[i];
        // Armed again and no write in flight, once A has left the second
        // arming alone
        if (offset >= 40 && delay >= 5) begin
          goto_cycle(arm + 20);
          rearm_expect_ctl(8'h04, {where, ", before write B"});
        end
      end
    join
    u_host.drain();

    // The first arming goes to A. The second goes to the first write whose
    // cycle 0 is c-4 or later, which is A itself while c is ta+4 or earlier.
    taker = (at[0] >= arm - 4) ? 0 : (at[1] >= arm - 4) ? 1 : 2;
    for (int i = 0; i < READS; i++) begin
      bit [7:0] want;
      if (at[0] + 1 + i == arm) continue;
      want = rearm_armed(at[0] + 1 + i, at[0], arm, (taker == 0) ? -1 : at[taker]) ? 8'h04 : 8'h00;
      if (control[i] != want)
        check_fail($sformatf("%s, ECC_CTL read in cycle ta+%0d: %h, expected %h", where, i + 1, control[i], want));
    end
    for (int i = 0; i < WRITES; i++)
      expected[i] = rearm_word(old_word[i], col[i], data[i], (i == 0 || i == taker) ? position : -1);
    for (int i = 0; i < WRITES; i++)
      array_check(bank, int'(u_ref.bank_prow[bank]), codeword[i], expected[i],
                  $sformatf("%s, write %0d in cycle c%s%0d", where, i, (at[i] >= arm) ? "+" : "", at[i] - arm));
    rearm_expect_ctl(8'h00, where);
    u_host.pre(bg, ba);
  endtask

  task automatic test_inject_rearm();
    int offsets [4];
    int positions [4];
    int trial;

    offsets   = '{-4, -3, 0, 40};
    positions = '{5, 70, 131, 135};
    start_block(2);
    all_minima_floor();
    trial = 0;
    for (int delay = 1; delay <= 10; delay++)
      foreach (offsets[o]) begin
        // Write B must follow write A
        if (delay + offsets[o] <= 0) continue;
        rearm_case(9 + 4 * (trial % 3), 300 + trial, delay, offsets[o], (trial * 37) % UOD_CW_W,
                   $sformatf("re-armed at ta+%0d, write B at c%s%0d", delay, offsets[o] >= 0 ? "+" : "", offsets[o]));
        trial++;
      end
    $display("tb: %0d re-arming trials in %s", trial, u_ref.org_x4 ? "x4" : "x8");

    // Two-bit injection with equal positions flips one bit
    foreach (positions[p]) begin
      bit [135:0] old_word;
      bit [135:0] expected;
      bit [127:0] data;
      bit [6:0]   col;
      int         codeword;
      int         bank;

      bank     = 10 + p;
      codeword = 5 + p;
      col      = u_ref.org_x4 ? {6'(codeword), 1'(p)} : 7'(codeword);
      old_word = u_ref.encode(random_data());
      data     = random_data();
      u_host.act(3'(bank / 4), 2'(bank % 4), 17'(300 + p));
      plant_word(5'(bank), u_ref.bank_prow[bank], 6'(codeword), old_word);
      u_host.regw(UOD_REG_ECC_POS0, 8'(positions[p]));
      u_host.regw(UOD_REG_ECC_POS1, 8'(positions[p]));
      u_host.regw(UOD_REG_ECC_CTL, 8'h0C);
      u_host.wr(3'(bank / 4), 2'(bank % 4), col, data);
      if (!u_host.last_executed) check_fail($sformatf("equal positions %0d: write dropped", positions[p]));
      u_host.drain();
      expected = rearm_word(old_word, col, data, positions[p]);
      array_check(bank, int'(u_ref.bank_prow[bank]), codeword, expected,
                  $sformatf("two-bit injection at equal positions %0d", positions[p]));
      rearm_expect_ctl(8'h08, $sformatf("equal positions %0d", positions[p]));
      u_host.regw(UOD_REG_ECC_CTL, 8'h00);
      u_host.pre(3'(bank / 4), 2'(bank % 4));
    end
  endtask

  // ==========================================================================
  // REF_CREDIT and REF_PTR in the cycles after a REF_SEL write
  // ==========================================================================
  // Credit and pointer of a bank, read well after its selection
  task automatic refsel_settled(int bank, output bit [7:0] credit, output bit [15:0] pointer);
    u_host.plan_write(UOD_REG_REF_SEL, 8'(bank));
    u_host.plan_idle(4);
    u_host.plan_read(UOD_REG_REF_CREDIT);
    u_host.plan_read(UOD_REG_REF_PTR);
    u_host.plan_read(UOD_REG_REF_PTR + 1);
    u_host.plan_run();
    credit  = u_host.burst_data[5];
    pointer = {u_host.burst_data[7], u_host.burst_data[6]};
  endtask

  // REF_SEL = first, then second in cycle w after spacing cycles, then the
  // reads of order from cycle w + delay. Order 0 reads REF_CREDIT, order 1
  // both bytes of REF_PTR, order 2 REF_CREDIT and both bytes of REF_PTR.
  task automatic refsel_trial(int first, int second, int spacing, int delay, int order, output bit [7:0] credit,
                              output bit [15:0] pointer);
    int reads;
    u_host.plan_write(UOD_REG_REF_SEL, 8'(first));
    u_host.plan_idle(spacing - 1);
    u_host.plan_write(UOD_REG_REF_SEL, 8'(second));
    u_host.plan_idle(delay - 1);
    if (order != 1) u_host.plan_read(UOD_REG_REF_CREDIT);
    if (order != 0) begin
      u_host.plan_read(UOD_REG_REF_PTR);
      u_host.plan_read(UOD_REG_REF_PTR + 1);
    end
    reads = (order == 2) ? 3 : (order == 1) ? 2 : 1;
    u_host.plan_run();
    credit  = '0;
    pointer = '0;
    if (order != 1) credit = u_host.burst_data[spacing + delay];
    if (order != 0) pointer = {u_host.burst_data[spacing + delay + reads - 1], u_host.burst_data[spacing + delay + reads - 2]};
  endtask

  task automatic refsel_pair(int first, int second, output int distinct);
    bit [7:0]  credit_before;
    bit [7:0]  credit_after;
    bit [7:0]  credit;
    bit [7:0]  first_credit;
    bit [15:0] pointer_before;
    bit [15:0] pointer_after;
    bit [15:0] pointer;
    bit [15:0] first_pointer;
    string     where;
    int        attempt;
    bit        done;

    distinct = 0;
    refsel_settled(first, first_credit, first_pointer);
    for (int spacing = 1; spacing <= 4; spacing += 3)
      for (int delay = 1; delay <= 3; delay++)
        for (int order = 0; order < 3; order++) begin
          where = $sformatf("REF_SEL %0d then %0d %0d cycles later, read %0d cycles after", first, second, spacing,
                            delay);
          done  = 0;
          // A timer tick between the settled reads moves the credit, so the
          // trial is repeated until both agree
          for (attempt = 0; attempt < 4 && !done; attempt++) begin
            refsel_settled(second, credit_before, pointer_before);
            refsel_trial(first, second, spacing, delay, order, credit, pointer);
            refsel_settled(second, credit_after, pointer_after);
            done = credit_before == credit_after && pointer_before == pointer_after;
          end
          if (!done) begin
            check_fail($sformatf("%s: credit of bank %0d never steady", where, second));
            continue;
          end
          if (pointer_before == first_pointer)
            check_fail($sformatf("%s: banks %0d and %0d share pointer %h, the pair tells nothing", where, first,
                                 second, pointer_before));
          if (credit_before != first_credit) distinct++;
          if (order != 1 && credit != credit_before)
            check_fail($sformatf("%s (cycle w+%0d): REF_CREDIT %h, expected %h (bank %0d reads %h)", where, delay, credit,
                                 credit_before, first, first_credit));
          if (order != 0 && pointer != pointer_before)
            check_fail($sformatf("%s (cycle w+%0d): REF_PTR %h, expected %h (bank %0d reads %h)", where,
                                 delay + (order == 2 ? 1 : 0), pointer, pointer_before, first, first_pointer));
        end
  endtask

  task automatic test_ref_sel_readback();
    int pairs [6][2];
    int distinct;
    int total;

    pairs = '{'{5, 4}, '{29, 30}, '{30, 1}, '{1, 30}, '{13, 7}, '{2, 31}};
    start_block(2);
    all_minima_floor();
    u_ref.viol_care[UOD_VIOL_REFRESH] = 1'b0;
    u_host.regw_n(UOD_REG_T_REFI, 2, 32'(UOD_TREFI_MIN));
    repeat (6 * UOD_TREFI_MIN) @(posedge clk);

    // Pointers 0 (ba 0 and 3), 1 (ba 1) and 3 (ba 2) with the timer running
    refsel_refresh(1, 1);
    refsel_refresh(2, 3);
    total = 0;
    foreach (pairs[p]) begin
      refsel_pair(pairs[p][0], pairs[p][1], distinct);
      total += distinct;
    end
    $display("tb: REF_SEL readback over 6 bank pairs at a %0d-cycle interval, %0d trials with credits that differ",
             UOD_TREFI_MIN, total);

    // Timer stopped, pointers 0 (ba 0), 4 (ba 1), 3 (ba 2) and 1 (ba 3), and
    // credits that stay apart
    u_host.regw_n(UOD_REG_T_REFI, 2, 32'hFFFF);
    refsel_refresh(1, 3);
    refsel_refresh(3, 1);
    total = 0;
    foreach (pairs[p]) begin
      refsel_pair(pairs[p][0], pairs[p][1], distinct);
      total += distinct;
    end
    $display("tb: REF_SEL readback over 6 bank pairs with the timer stopped, %0d trials with credits that differ",
             total);
    if (total == 0) check_fail("no trial had two banks of different credit");
  endtask

  task automatic refsel_refresh(int ba, int count);
    for (int i = 0; i < count; i++) begin
      u_host.ref_sb(2'(ba));
      repeat (UOD_TRFCSB_RST + 2) @(posedge clk);
    end
  endtask

  // ==========================================================================
  // VIOL clear after a tick that overflowed the credits
  // ==========================================================================
  // Cycle of the first tick found: the first read of a higher credit of bank
  // 0 returns the state after the tick
  task automatic flagclr_find_tick(output longint tick);
    bit [7:0] previous;
    tick = -1;
    for (int round = 0; round < 4 && tick < 0; round++) begin
      for (int i = 0; i < UOD_TREFI_MIN + 10; i++) u_host.plan_read(UOD_REG_REF_CREDIT);
      u_host.plan_run();
      previous = u_host.burst_data[0];
      for (int i = 1; i < UOD_TREFI_MIN + 10 && tick < 0; i++) begin
        if ($signed(u_host.burst_data[i]) == $signed(previous) + 1) tick = u_host.burst_first + i - 1;
        else if (u_host.burst_data[i] != previous)
          check_fail($sformatf("credit of bank 0 moved from %h to %h without a tick", previous, u_host.burst_data[i]));
        previous = u_host.burst_data[i];
      end
    end
    if (tick < 0) $fatal(1, "tb: no refresh timer tick found");
  endtask

  // Setup of one tick: 0 every credit at +5, 1 the banks of one ba below
  // by a REFSB, 2 every bank below by a REFAB, so that no credit overflows
  typedef enum {
    FLAGCLR_ALL,
    FLAGCLR_SOME,
    FLAGCLR_NONE
  } flagclr_mode_e;

  // VIOL written with 0x7F in cycle tick + k, read in tick + k + 3 and
  // tick + k + 4, and again just before the next tick
  task automatic flagclr_trial(longint tick, int k, flagclr_mode_e mode, int ba, output bit [7:0] late);
    bit [7:0] seen [2];
    bit       expect_set;
    string    where;

    where = $sformatf("%s, VIOL cleared %0d cycles after the tick of cycle %0d", mode.name(), k, tick);
    // The REF slot ends before the tick, after the tick before it
    if (mode == FLAGCLR_SOME) begin
      goto_cycle(tick - 180);
      u_host.ref_sb(2'(ba));
    end
    if (mode == FLAGCLR_NONE) begin
      goto_cycle(tick - 180);
      u_host.ref_ab();
    end
    goto_cycle(tick + k);
    u_host.plan_write(UOD_REG_VIOL, 8'h7F);
    u_host.plan_idle(2);
    u_host.plan_read(UOD_REG_VIOL);
    u_host.plan_read(UOD_REG_VIOL);
    u_host.plan_run();
    if (u_host.burst_first != tick + k)
      check_fail($sformatf("%s: VIOL written in cycle %0d, intended %0d", where, u_host.burst_first, tick + k));
    seen[0] = u_host.burst_data[3];
    seen[1] = u_host.burst_data[4];
    goto_cycle(tick + UOD_TREFI_MIN - 20);
    u_host.regr(UOD_REG_VIOL, late);

    // A clear before the tick is undone by it. One in the tick's own cycle
    // may lose to the set, and every later one wins.
    expect_set = k < 0 && mode != FLAGCLR_NONE;
    if (k == 0 && mode != FLAGCLR_NONE) begin
      if (seen[0][UOD_VIOL_REFRESH] != seen[1][UOD_VIOL_REFRESH] || seen[1][UOD_VIOL_REFRESH] != late[UOD_VIOL_REFRESH])
        check_fail($sformatf("%s: refresh flag %b %b then %b", where, seen[0][UOD_VIOL_REFRESH],
                             seen[1][UOD_VIOL_REFRESH], late[UOD_VIOL_REFRESH]));
    end else begin
      if (k >= 0 && (seen[0][UOD_VIOL_REFRESH] || seen[1][UOD_VIOL_REFRESH]))
        check_fail($sformatf("%s: refresh flag set 3 and 4 cycles after the clear (VIOL %h %h)", where, seen[0],
                             seen[1]));
      if (late[UOD_VIOL_REFRESH] != expect_set)
        check_fail($sformatf("%s: VIOL %h before the next tick, refresh flag expected %0d", where, late, expect_set));
    end
    if (seen[1][6:0] & ~(7'(1) << UOD_VIOL_REFRESH))
      check_fail($sformatf("%s: VIOL %h with flags other than refresh", where, seen[1]));
  endtask

  task automatic test_viol_refresh_clear();
    int       some [12];
    bit [7:0] late;
    longint   tick;
    longint   next;
    int       credit;

    some = '{-2, -1, 0, 1, 2, 3, 8, 16, 31, 32, 33, 40};
    start_block(2);
    all_minima_floor();
    u_ref.viol_care[UOD_VIOL_REFRESH] = 1'b0;
    u_host.regw_n(UOD_REG_T_REFI, 2, 32'(UOD_TREFI_MIN));
    read_credit(0, credit);
    while (credit >= 3) begin
      u_host.ref_ab();
      repeat (UOD_TRFCAB_RST + 2) @(posedge clk);
      read_credit(0, credit);
    end

    // Timer phase, checked on the next tick as well
    flagclr_find_tick(tick);
    goto_cycle(tick + UOD_TREFI_MIN - 1);
    u_host.plan_read(UOD_REG_REF_CREDIT);
    u_host.plan_read(UOD_REG_REF_CREDIT);
    u_host.plan_read(UOD_REG_REF_CREDIT);
    u_host.plan_run();
    if (u_host.burst_first != tick + UOD_TREFI_MIN - 1 ||
        $signed(u_host.burst_data[2]) != $signed(u_host.burst_data[1]) + 1 || u_host.burst_data[0] != u_host.burst_data[1])
      check_fail($sformatf("credits %h %h %h read from cycle %0d around the tick expected in cycle %0d",
                           u_host.burst_data[0], u_host.burst_data[1], u_host.burst_data[2], u_host.burst_first,
                           tick + UOD_TREFI_MIN));
    $display("tb: refresh timer ticks in cycle %0d and every %0d cycles", tick, UOD_TREFI_MIN);

    // Every credit at +5 after ten ticks at most
    next = tick + 11 * UOD_TREFI_MIN;
    goto_cycle(next - UOD_TREFI_MIN + 10);
    for (int b = 0; b < 32; b++) begin
      read_credit(b, credit);
      if (credit != 5) check_fail($sformatf("credit of bank %0d is %0d after ten ticks, expected 5", b, credit));
    end

    // Every bank overflows
    for (int k = -2; k <= 40; k++) begin
      flagclr_trial(next, k, FLAGCLR_ALL, 0, late);
      next += UOD_TREFI_MIN;
    end

    // The banks of one ba below +5, then no bank at +5. The tick before each
    // trial has no trial, so that the REF slot fits between the two.
    foreach (some[i]) begin
      next += UOD_TREFI_MIN;
      flagclr_trial(next, some[i], FLAGCLR_SOME, i % 4, late);
      next += UOD_TREFI_MIN;
    end
    for (int k = -1; k <= 2; k++) begin
      next += UOD_TREFI_MIN;
      flagclr_trial(next, k, FLAGCLR_NONE, 0, late);
      next += UOD_TREFI_MIN;
    end
    $display("tb: VIOL clears swept from 2 cycles before to 40 cycles after an overflowing tick");
  endtask
