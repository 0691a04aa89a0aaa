// ============================================================================
// uod_tb_rtab.svh : hard table backdoor and checks of the testbench
// ============================================================================

  // The hard table RAM holds 32 words of 192 bits, one word a bank, with
  // entry i in bits 24i+23:24i. Every backdoor change below is told to the
  // model in the same call, so call them between clock edges (after a
  // falling edge); the model takes the change as seen by every table read
  // from the next cycle on. The changes are tasks, because the RAM model's
  // own hooks are, and rtab_ram_word and rtab_check_ram are functions.
  //
  //   rtab_flip(bank, entry, position)   flip bit position (0 to 23) of entry
  //   rtab_flip_word_bit(bank, index)    flip word bit index (0 to 191)
  //   rtab_double(bank, entry, a, b)     flip two bits of one entry
  //   rtab_write(bank, word)             write a whole word
  //   rtab_ram_word(bank)                the word the RAM holds
  //   rtab_fill_random(seed)             random words in all 32 banks, told
  //                                      to the model (a reset and its load
  //                                      rewrite them)
  //   rtab_check_ram(where)              every word against the model
  //   rtab_sync(where)                   reads RTAB_LOST and the RAM, checks
  //                                      them against the allowed outcomes
  //                                      and resolves the background findings
  //                                      of the model
  //   rtab_check_regs(where)             RTAB_STAT, RTAB_CECNT, RTAB_FLOST
  //                                      and RTAB_LOST against the model,
  //                                      with the count's allowed range
  //   rtab_scrub(enable)                 RTAB_CTL bit 0
  //   rtab_reload(w)                     RTAB_CMD bit 0, w is its cycle
  //   rtab_wait_reload()                 until the load ends, then 4 cycles
  //   rtab_wait_scrub_round()            a whole scrub round and its margin
  //
  // Gate-level runs have no backdoor, so a test that plants flips fails there.

`ifdef UOD_GLS
  task automatic rtab_flip_word_bit(int bank, int index);
    check_fail("the table RAM backdoor is not available in gate-level runs");
  endtask

  task automatic rtab_write(int bank, bit [191:0] word);
    check_fail("the table RAM backdoor is not available in gate-level runs");
  endtask

  function automatic bit [191:0] rtab_ram_word(int bank);
    check_fail("the table RAM backdoor is not available in gate-level runs");
    return '0;
  endfunction
`else
  task automatic rtab_flip_word_bit(int bank, int index);
    u_dut.u_hard_ram.flip_bit(bank, index);
    u_ref.rtab_planted(bank, index, cycle);
  endtask

  task automatic rtab_write(int bank, bit [191:0] word);
    u_dut.u_hard_ram.write_word(bank, word);
    u_ref.rtab_poked(bank, word, cycle);
  endtask

  function automatic bit [191:0] rtab_ram_word(int bank);
    return u_dut.u_hard_ram.read_word(bank);
  endfunction
`endif

  task automatic rtab_flip(int bank, int entry, int position);
    rtab_flip_word_bit(bank, 24 * entry + position);
  endtask

  task automatic rtab_double(int bank, int entry, int first, int second);
    rtab_flip(bank, entry, first);
    rtab_flip(bank, entry, second);
  endtask

  task automatic rtab_fill_random(int seed);
    int state;
    bit [191:0] word;
    state = seed;
    for (int b = 0; b < 32; b++) begin
      for (int i = 0; i < 6; i++) word[32*i +: 32] = $random(state);
      rtab_write(b, word);
    end
  endtask

  function automatic int rtab_check_ram(string where);
    bit [191:0] expected;
    bit [191:0] other;
    bit [191:0] seen;
    int         mismatches;
    mismatches = 0;
    for (int b = 0; b < 32; b++) begin
      void'(u_ref.rtab_expected_word(b, cycle, expected, other));
      seen = rtab_ram_word(b);
      if (seen !== expected && seen !== other) begin
        mismatches++;
        check_fail($sformatf("%s: table word %0d holds %h, expected %h", where, b, seen, expected));
      end
    end
    return mismatches;
  endfunction

  task automatic rtab_scrub(bit enable);
    u_host.regw(UOD_REG_RTAB_CTL, {7'd0, enable});
  endtask

  task automatic rtab_reload(output longint w);
    u_host.regw(UOD_REG_RTAB_CMD, 8'h01);
    w = u_host.reg_cycle;
  endtask

  task automatic rtab_wait_reload();
    longint start;
    start = cycle;
    while (!(u_ref.rtab_reload_end >= 0 && cycle > u_ref.rtab_reload_end + 4) && cycle - start < 100000) begin
      @(posedge clk);
      u_ref.rtab_advance(cycle);
    end
    if (u_ref.rtab_reload_end < 0) check_fail("the reload never ended");
    #0.2ns;
  endtask

  task automatic rtab_wait_scrub_round();
    repeat (u_ref.RTAB_ROUND + u_ref.RTAB_MARGIN + 8) @(posedge clk);
    #0.2ns;
  endtask

  // RTAB_LOST, with the cycle of its low-byte read, which latches it
  task automatic rtab_read_lost(output bit [31:0] lost, output longint t);
    bit [7:0] b;
    u_host.regr(UOD_REG_RTAB_LOST, b);
    t = u_host.reg_cycle;
    lost[7:0] = b;
    for (int i = 1; i < UOD_RTAB_LOST_BYTES; i++) begin
      u_host.regr(UOD_REG_RTAB_LOST + 8'(i), b);
      lost[8*i +: 8] = b;
    end
  endtask

  task automatic rtab_sync(string where);
    bit [31:0]  lost;
    bit [191:0] seen;
    longint     t;
    rtab_read_lost(lost, t);
    u_ref.rtab_observe_lost(t, lost);
    for (int b = 0; b < 32; b++) begin
      seen = rtab_ram_word(b);
      u_ref.rtab_observe_word(b, seen, cycle);
    end
    void'(rtab_check_ram(where));
  endtask

  // The scoreboard compares every byte with the model's care mask, and the
  // count is also checked here against its whole allowed range
  task automatic rtab_check_regs(string where);
    bit [7:0]  stat;
    bit [7:0]  cecnt;
    bit [7:0]  flost;
    bit [31:0] lost;
    int        lo;
    int        hi;
    longint    t;
    u_host.regr(UOD_REG_RTAB_STAT, stat);
    u_host.regr(UOD_REG_RTAB_CECNT, cecnt);
    t = u_host.reg_cycle;
    u_ref.rtab_cecnt_range(t, lo, hi);
    if (!u_ref.rtab_clear_in_flight(t) && (cecnt < lo || cecnt > hi)) check_fail($sformatf("%s: RTAB_CECNT %0d, expected %0d to %0d", where, cecnt, lo, hi));
    u_host.regr(UOD_REG_RTAB_FLOST, flost);
    u_host.regr_n(UOD_REG_RTAB_LOST, UOD_RTAB_LOST_BYTES, lost);
    $display("tb: %s: RTAB_STAT %h RTAB_CECNT %0d RTAB_FLOST %h RTAB_LOST %h", where, stat, cecnt, flost, lost);
  endtask
