// ============================================================================
// uod_ref_rtab.svh : reference model of the protected hard table
// ============================================================================

  // Model API used by the tests and the testbench tasks
  //   rtab_encode(data18)                 entry with its six check bits
  //   rtab_decode(entry24, data18)        clean, corrected or uncorrectable
  //   rtab_planted(bank, index, t)        a flip planted in word bit index
  //   rtab_poked(bank, word, t)           a whole word written by the tests
  //   rtab_expected_word(bank, alt)       RAM word expected, and the other
  //                                       allowed value while a write-back
  //                                       may still be waiting
  //   rtab_is_lost(bank, t, known)        lost as a register read sees it
  //   rtab_cecnt_range(t, lo, hi)         allowed RTAB_CECNT values
  //   rtab_quiet(bank)                    no background read can change the
  //                                       bank's outcome
  //   rtab_observe_lost(t, lost)          resolve background findings from
  //                                       an RTAB_LOST read
  //   rtab_observe_word(bank, word)       resolve a write-back from the RAM
  //   rtab_reload_running(t)              reload between its start and end
  //   rtab_ecs_blocked(t)                 ECS serves no lookup (a bank lost
  //                                       or a reload running)
  //   rtab_untrusted(bank, t)             column commands of the bank drop
  //   rtab_reload_w, rtab_reload_end      cycle of the reload write, and the
  //                                       load end once known (else -1)
  //   rtab_act_detected[bank]             cycle of the last ACT whose own
  //                                       lookup marked the bank lost
  //   rtab_nrr_lost_drops                 NRRs dropped by their own lookup

  typedef enum int {
    RTAB_CLEAN,
    RTAB_CORRECTED,
    RTAB_UNCORRECTABLE
  } rtab_result_e;

  localparam int RTAB_ENTRY_W    = 24;
  localparam int RTAB_DATA_W     = 18;
  // A scrub round reads all 32 words within 8,192 cycles plus the cycles in
  // which other reads took the port. The margin covers the lookups of the
  // tests' traffic and a corrected word found again in the next round.
  localparam int RTAB_ROUND      = 8192;
  localparam int RTAB_MARGIN     = 1024;
  localparam longint RTAB_NEVER  = longint'(1) << 60;

  // --------------------------------------------------------------------------
  // Entry code
  // --------------------------------------------------------------------------
  // Hamming position of data bit k: the positions from 3 to 23 that are no
  // power of two, in ascending order
  function automatic int rtab_data_pos(int k);
    int n;
    n = 0;
    for (int p = 3; p < 24; p++)
      if ((p & (p - 1)) != 0) begin
        if (n == k) return p;
        n++;
      end
    return -1;
  endfunction

  function automatic int rtab_data_index(int position);
    for (int k = 0; k < RTAB_DATA_W; k++) if (rtab_data_pos(k) == position) return k;
    return -1;
  endfunction

  function automatic bit [23:0] rtab_encode(bit [17:0] data);
    bit [4:0] c;
    c = '0;
    for (int k = 0; k < RTAB_DATA_W; k++) if (data[k]) c ^= 5'(rtab_data_pos(k));
    return {^{c, data}, c, data};
  endfunction

  function automatic rtab_result_e rtab_decode(input bit [23:0] stored, output bit [17:0] data);
    bit [4:0] s;
    bit       q;
    int       k;
    s = stored[22:18];
    for (int i = 0; i < RTAB_DATA_W; i++) if (stored[i]) s ^= 5'(rtab_data_pos(i));
    q    = ^stored;
    data = stored[17:0];
    if (!q) return (s == 0) ? RTAB_CLEAN : RTAB_UNCORRECTABLE;
    if (s == 0) return RTAB_CORRECTED;
    if (s > 23) return RTAB_UNCORRECTABLE;
    k = rtab_data_index(s);
    if (k >= 0) data[k] = ~data[k];
    return RTAB_CORRECTED;
  endfunction

  // Decode of a whole word: any uncorrectable entry, any corrected entry, and
  // the word with every correctable entry rewritten with fresh check bits
  function automatic void rtab_decode_word(input bit [191:0] word, output bit bad, output bit corrected,
                                           output bit [191:0] fixed, output bit [7:0] bad_entries);
    bit [17:0]    data;
    rtab_result_e result;
    bad         = 0;
    corrected   = 0;
    fixed       = word;
    bad_entries = '0;
    for (int e = 0; e < 8; e++) begin
      result = rtab_decode(word[RTAB_ENTRY_W*e +: RTAB_ENTRY_W], data);
      if (result == RTAB_UNCORRECTABLE) begin
        bad            = 1;
        bad_entries[e] = 1;
      end else begin
        if (result == RTAB_CORRECTED) corrected = 1;
        fixed[RTAB_ENTRY_W*e +: RTAB_ENTRY_W] = rtab_encode(data);
      end
    end
  endfunction

  // Entry e of a bank as a lookup uses it: an uncorrectable entry is empty
  function automatic bit rtab_entry(bit [4:0] bank, int e, output bit [16:0] row);
    bit [17:0] data;
    row = '0;
    if (rtab_decode(rtab_word[bank][RTAB_ENTRY_W*e +: RTAB_ENTRY_W], data) == RTAB_UNCORRECTABLE) return 0;
    row = data[16:0];
    return data[17];
  endfunction

  function automatic bit [191:0] rtab_word_of_mirror(int bank);
    bit [191:0] word;
    for (int e = 0; e < 8; e++) word[RTAB_ENTRY_W*e +: RTAB_ENTRY_W] = rtab_encode({hard_valid[bank][e], hard_row[bank][e]});
    return word;
  endfunction

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  // A finding of a background read (table scrub or ECS lookup) at a cycle
  // the specification does not give. It can happen from cycle from on, is
  // certain to have happened by cycle until (RTAB_NEVER while the scrub is
  // off) and cannot happen after closed (a reload, a commit or a write of
  // the word, or the scrub turned off).
  typedef struct {
    bit [4:0] bank;
    bit       bad;
    longint   start;
    longint   due;
    longint   stop;
    bit       seen;
  } rtab_item_t;

  // A lost mark of a read at a known cycle r, seen from r+2
  typedef struct {
    bit [4:0] bank;
    longint   r;
  } rtab_loss_t;

  bit [191:0]  rtab_word      [32];
  bit [191:0]  rtab_repair_word;
  rtab_item_t  rtab_items     [$];
  rtab_loss_t  rtab_losses    [$];
  longint      rtab_ce_events [$];
  longint      rtab_clears    [$];
  longint      rtab_untrusted_from [32];
  longint      rtab_untrusted_to   [32];
  longint      rtab_act_detected   [32];
  longint      rtab_last_ce;
  longint      rtab_reload_w;
  longint      rtab_reload_end;
  int          rtab_loads_seen;
  longint      rtab_lost_clear;
  longint      rtab_scrub_on_since;
  bit          rtab_scrub_on;
  int          rtab_nrr_lost_drops;
  int          rtab_act_refusals;
  int          rtab_col_refusals;

  function automatic void rtab_reset();
    for (int b = 0; b < 32; b++) begin
      rtab_untrusted_from[b] = RTAB_NEVER;
      rtab_untrusted_to[b]   = RTAB_NEVER;
      rtab_act_detected[b]   = -1;
    end
    rtab_items.delete();
    rtab_losses.delete();
    rtab_ce_events.delete();
    rtab_clears.delete();
    rtab_last_ce        = -1000;
    rtab_reload_w       = -1;
    rtab_reload_end     = -1;
    rtab_lost_clear     = -1;
    rtab_scrub_on       = 1;
    rtab_scrub_on_since = 0;
  endfunction

  initial begin
    rtab_nrr_lost_drops = 0;
    rtab_act_refusals   = 0;
    rtab_col_refusals   = 0;
    for (int b = 0; b < 32; b++) rtab_word[b] = '0;
    rtab_reset();
  end

  // Every load writes all 32 words from the fuse image
  function automatic void rtab_load_words();
    for (int b = 0; b < 32; b++) rtab_word[b] = rtab_word_of_mirror(b);
  endfunction

  // Background reads are possible while the scrub is on or ECS runs
  function automatic bit rtab_background();
    return rtab_scrub_on || value[UOD_REG_ECS_CTL][1:0] != 0;
  endfunction

  // A word that holds an error while background reads run gets an item
  function automatic void rtab_word_changed(int bank, longint t);
    bit         bad;
    bit         corrected;
    bit [191:0] fixed;
    bit [7:0]   entries;
    rtab_item_t item;
    rtab_close_items(bank, t);
    rtab_decode_word(rtab_word[bank], bad, corrected, fixed, entries);
    if (!bad && !corrected) return;
    item.bank   = 5'(bank);
    item.bad    = bad;
    item.start   = rtab_background() ? t + 1 : RTAB_NEVER;
    item.due  = rtab_scrub_on ? t + RTAB_ROUND + RTAB_MARGIN : RTAB_NEVER;
    item.stop = RTAB_NEVER;
    item.seen   = 0;
    rtab_items.push_back(item);
  endfunction

  // The word is rewritten at t, so an open item can no longer happen later
  function automatic void rtab_close_items(int bank, longint t);
    foreach (rtab_items[i])
      if (rtab_items[i].bank == bank && rtab_items[i].stop > t) rtab_items[i].stop = t;
  endfunction

  function automatic bit rtab_item_possible(rtab_item_t item, longint t);
    return item.start <= t && item.start <= item.stop;
  endfunction

  function automatic bit rtab_item_certain(rtab_item_t item, longint t);
    return item.seen || (item.due <= t && item.due <= item.stop);
  endfunction

  // Scrub enable and ECS mode changes written in cycle t
  function automatic void rtab_background_changed(longint t);
    bit on;
    on = rtab_background();
    foreach (rtab_items[i]) begin
      if (rtab_items[i].stop <= t || rtab_item_certain(rtab_items[i], t)) continue;
      if (on && rtab_items[i].start == RTAB_NEVER) rtab_items[i].start = t + 1;
      if (rtab_scrub_on && rtab_items[i].due == RTAB_NEVER) rtab_items[i].due = t + RTAB_ROUND + RTAB_MARGIN;
      if (!rtab_scrub_on) rtab_items[i].due = RTAB_NEVER;
      // With every background read off, a read in flight ends within two
      // cycles and no later one starts
      if (!on && rtab_items[i].start != RTAB_NEVER) rtab_items[i].stop = t + 2;
      if (!on && rtab_items[i].start == RTAB_NEVER) rtab_items[i].stop = t;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Reload
  // --------------------------------------------------------------------------
  // The load ends in the second cycle after the last fuse bit is taken. The
  // fuse model sends a bit in the cycle after the edge at which it counts it,
  // so the end is three cycles after its load_done_time.
  function automatic void rtab_advance(longint t);
    if (rtab_reload_w < 0 || rtab_reload_end >= 0) return;
    if (tb_top.u_fuse.loads_done > rtab_loads_seen) begin
      rtab_reload_end = tb_top.u_fuse.load_done_time + 3;
      load_fuses();
      rtab_lost_clear = rtab_reload_end;
      // Marks from before the load no longer count
      for (int i = rtab_losses.size() - 1; i >= 0; i--) if (rtab_losses[i].r < rtab_lost_clear) rtab_losses.delete(i);
      cover_hit("rtab_reload_done");
    end
  endfunction

  function automatic bit rtab_reload_running(longint t);
    rtab_advance(t);
    if (rtab_reload_w < 0 || t < rtab_reload_w + 2) return 0;
    return rtab_reload_end < 0 || t < rtab_reload_end;
  endfunction

  // An ACT or NRR in cycle t is dropped by a reload written in cycle w when
  // its cycle 0 is w+1 or later and its cycle 1 is before the load end
  function automatic bit rtab_reload_refuses(longint t);
    rtab_advance(t);
    if (rtab_reload_w < 0 || t < rtab_reload_w + 1) return 0;
    return rtab_reload_end < 0 || t + 1 < rtab_reload_end;
  endfunction

  function automatic void rtab_start_reload(longint w);
    if (hard_busy || !init_done || rtab_reload_refuses(w) || rtab_reload_running(w)) begin
      value[UOD_REG_RPR_STAT][UOD_RPR_STAT_ERR] = 1'b1;
      cover_hit("rtab_reload_refused");
      return;
    end
    rtab_reload_w   = w;
    rtab_reload_end = -1;
    rtab_loads_seen = tb_top.u_fuse.loads_done;
    for (int b = 0; b < 32; b++) rtab_close_items(b, w);
  endfunction

  // --------------------------------------------------------------------------
  // Lost banks
  // --------------------------------------------------------------------------
  // Lost as a read in cycle t sees it. known is 0 where a background finding
  // may or may not have been seen yet.
  function automatic bit rtab_is_lost(int bank, longint t, output bit known);
    known = 1;
    foreach (rtab_losses[i])
      if (rtab_losses[i].bank == bank && rtab_losses[i].r + 2 <= t && rtab_losses[i].r > rtab_lost_clear) return 1;
    foreach (rtab_items[i]) begin
      if (rtab_items[i].bank != bank || !rtab_items[i].bad) continue;
      if (rtab_item_certain(rtab_items[i], t - 2) && !rtab_item_cleared(rtab_items[i])) return 1;
    end
    foreach (rtab_items[i]) begin
      if (rtab_items[i].bank != bank || !rtab_items[i].bad) continue;
      if (rtab_item_possible(rtab_items[i], t - 2) && !rtab_item_cleared(rtab_items[i])) known = 0;
    end
    return 0;
  endfunction

  // An item whose window lies wholly before the last clear of the lost vector
  function automatic bit rtab_item_cleared(rtab_item_t item);
    return rtab_lost_clear >= 0 && item.stop < rtab_lost_clear;
  endfunction

  // Lost as a row command in cycle t sees it (its cycle 1 after r+2)
  function automatic bit rtab_refuses(int bank, longint t, output bit known);
    return rtab_is_lost(bank, t + 1, known);
  endfunction

  function automatic bit rtab_any_lost(longint t, output bit known);
    bit any;
    bit k;
    any   = 0;
    known = 1;
    for (int b = 0; b < 32; b++) begin
      if (rtab_is_lost(b, t, k)) any = 1;
      if (!k) known = 0;
    end
    if (any) known = 1;
    return any;
  endfunction

  function automatic bit rtab_ecs_blocked(longint t);
    bit known;
    return rtab_any_lost(t, known) || rtab_reload_running(t) || !known;
  endfunction

  // First lost bank since the lost vector last cleared: the read with the
  // lowest cycle, known only when no background finding could come first
  function automatic void rtab_flost(input longint t, output bit [7:0] v, output bit [7:0] care);
    longint first;
    int     bank;
    bit     ambiguous;
    first     = RTAB_NEVER;
    bank      = -1;
    ambiguous = 0;
    foreach (rtab_losses[i])
      if (rtab_losses[i].r > rtab_lost_clear && rtab_losses[i].r + 2 <= t && rtab_losses[i].r < first) begin
        first = rtab_losses[i].r;
        bank  = rtab_losses[i].bank;
      end
    foreach (rtab_items[i]) begin
      if (!rtab_items[i].bad || rtab_item_cleared(rtab_items[i])) continue;
      if (!rtab_item_possible(rtab_items[i], t - 2)) continue;
      if (rtab_items[i].start < first) ambiguous = 1;
    end
    v    = (bank >= 0) ? {1'b1, 2'b00, 5'(bank)} : 8'h00;
    care = ambiguous ? 8'h00 : 8'h9F;
  endfunction

  // --------------------------------------------------------------------------
  // Corrected reads and RTAB_CECNT
  // --------------------------------------------------------------------------
  // A corrected read at a known cycle r is counted in cycle r+1, and a clear
  // written in cycle w takes the reads counted in w or earlier
  function automatic void rtab_count_ce(longint r);
    rtab_ce_events.push_back(r + 1);
    rtab_last_ce = r;
    cover_hit("rtab_corrected_read");
  endfunction

  // The clear is a command, which reaches the table in the cycle after its
  // write, so a read in that cycle may show the count either side of it
  function automatic bit rtab_clear_in_flight(longint t);
    foreach (rtab_clears[i]) if (rtab_clears[i] == t - 1) return 1;
    return 0;
  endfunction

  function automatic longint rtab_last_clear(longint t);
    longint w;
    w = -1;
    foreach (rtab_clears[i]) if (rtab_clears[i] <= t - 1 && rtab_clears[i] > w) w = rtab_clears[i];
    return w;
  endfunction

  // A background finding of a correctable word counts once, and can count up
  // to three times when its word was found while the write-back slot held
  // another word
  function automatic void rtab_cecnt_range(input longint t, output int lo, output int hi);
    longint w;
    w  = rtab_last_clear(t);
    lo = 0;
    foreach (rtab_ce_events[i]) if (rtab_ce_events[i] > w && rtab_ce_events[i] <= t - 1) lo++;
    hi = lo;
    foreach (rtab_items[i]) begin
      if (rtab_items[i].bad || !rtab_item_possible(rtab_items[i], t - 2)) continue;
      if (w >= rtab_items[i].stop) continue;
      if (rtab_item_certain(rtab_items[i], t - 2) && w < rtab_items[i].start) lo++;
      hi += 3;
    end
    if (lo > 255) lo = 255;
    if (hi > 255) hi = 255;
  endfunction

  // RTAB_STAT bit 0: a definite count since the clear, or no possible one
  function automatic void rtab_stat(input longint t, output bit [7:0] v, output bit [7:0] care);
    int lo;
    int hi;
    bit lost_known;
    bit any;
    rtab_cecnt_range(t, lo, hi);
    v    = '0;
    care = 8'h0F;
    // A saturated count can hide the clear, so bit 0 follows the events
    v[UOD_RTAB_STAT_CE] = (lo > 0);
    if ((lo == 0 && hi > 0) || rtab_clear_in_flight(t)) care[UOD_RTAB_STAT_CE] = 1'b0;
    v[UOD_RTAB_STAT_RELOAD] = rtab_reload_running(t);
    any = rtab_any_lost(t, lost_known);
    v[UOD_RTAB_STAT_LOST] = any;
    if (!lost_known) care[UOD_RTAB_STAT_LOST] = 1'b0;
    // Every bank counts as lost during a reload, and the specification does
    // not say whether bit 2 shows it, so it is not compared then
    if (rtab_reload_w >= 0 && t >= rtab_reload_w + 1 && (rtab_reload_end < 0 || t <= rtab_reload_end))
      care[UOD_RTAB_STAT_LOST] = 1'b0;
    // The end cycle of a load may read either side of its clear
    if (t == rtab_reload_end) care[UOD_RTAB_STAT_RELOAD] = 1'b0;
    // A write-back waits only briefly after a corrected read
    if (t - rtab_last_ce < 16 || hi > lo || rtab_reload_running(t)) care[UOD_RTAB_STAT_WBPEND] = 1'b0;
    foreach (rtab_items[i])
      if (!rtab_items[i].bad && rtab_item_possible(rtab_items[i], t)) care[UOD_RTAB_STAT_WBPEND] = 1'b0;
  endfunction

  function automatic void rtab_lost_reg(input longint t, output bit [31:0] v, output bit [31:0] care);
    bit known;
    for (int b = 0; b < 32; b++) begin
      v[b]    = rtab_is_lost(b, t, known);
      care[b] = known;
    end
    if (rtab_reload_w >= 0 && t >= rtab_reload_w + 1 && (rtab_reload_end < 0 || t <= rtab_reload_end)) care = '0;
  endfunction

  // --------------------------------------------------------------------------
  // Reads at known cycles
  // --------------------------------------------------------------------------
  // A lookup or repair read of a bank word in cycle r. Returns 1 when an
  // uncorrectable entry marks the bank lost. An open background item of the
  // same word is taken as resolved by this read: a bad word is then seen by
  // whichever read came first, and a corrected one is written back.
  function automatic bit rtab_read(int bank, longint r);
    bit         bad;
    bit         corrected;
    bit [191:0] fixed;
    bit [7:0]   entries;
    rtab_loss_t loss;
    rtab_decode_word(rtab_word[bank], bad, corrected, fixed, entries);
    if (bad) begin
      loss.bank = 5'(bank);
      loss.r    = r;
      rtab_losses.push_back(loss);
      cover_hit("rtab_read_uncorrectable");
      return 1;
    end
    if (corrected) begin
      rtab_count_ce(r);
      rtab_close_items(bank, r);
      rtab_word[bank] = fixed;
    end
    return 0;
  endfunction

  function automatic bit rtab_untrusted(int bank, longint t);
    return t >= rtab_untrusted_from[bank] && t <= rtab_untrusted_to[bank];
  endfunction

  // --------------------------------------------------------------------------
  // Backdoor changes of the RAM, told by the testbench
  // --------------------------------------------------------------------------
  function automatic void rtab_planted(int bank, int index, longint t);
    rtab_word[bank][index] = ~rtab_word[bank][index];
    rtab_word_changed(bank, t);
    cover_hit("rtab_flip_planted");
  endfunction

  function automatic void rtab_poked(int bank, bit [191:0] word, longint t);
    rtab_word[bank] = word;
    rtab_word_changed(bank, t);
  endfunction

  // The RAM word expected now, and another allowed one while a background
  // read may have written the corrected word back
  function automatic bit rtab_expected_word(input int bank, input longint t, output bit [191:0] word,
                                            output bit [191:0] other);
    bit         bad;
    bit         corrected;
    bit [7:0]   entries;
    word  = rtab_word[bank];
    other = word;
    rtab_decode_word(word, bad, corrected, other, entries);
    if (bad || !corrected) return 0;
    foreach (rtab_items[i])
      if (rtab_items[i].bank == bank && !rtab_items[i].bad && rtab_item_possible(rtab_items[i], t)) return 1;
    return 0;
  endfunction

  // No open background finding on the bank
  function automatic bit rtab_quiet(int bank, longint t);
    foreach (rtab_items[i])
      if (rtab_items[i].bank == bank && rtab_item_possible(rtab_items[i], t) && !rtab_item_certain(rtab_items[i], t) &&
          rtab_items[i].stop > t)
        return 0;
    return 1;
  endfunction

  // A register read of RTAB_LOST in cycle t shows which background findings
  // of bad words have been made, so the model takes them as seen or moves
  // their start past t-2
  function automatic void rtab_observe_lost(longint t, bit [31:0] lost);
    foreach (rtab_items[i]) begin
      if (!rtab_items[i].bad || rtab_item_certain(rtab_items[i], t - 2) || !rtab_item_possible(rtab_items[i], t - 2))
        continue;
      if (lost[rtab_items[i].bank]) rtab_items[i].seen = 1;
      else rtab_items[i].start = t - 1;
    end
  endfunction

  // The RAM word of a bank, read by the testbench, shows whether a background
  // write-back has landed
  function automatic void rtab_observe_word(int bank, bit [191:0] word, longint t);
    bit         bad;
    bit         corrected;
    bit [191:0] fixed;
    bit [7:0]   entries;
    rtab_decode_word(rtab_word[bank], bad, corrected, fixed, entries);
    if (bad || !corrected || word != fixed) return;
    foreach (rtab_items[i])
      if (rtab_items[i].bank == bank && !rtab_items[i].bad && rtab_item_possible(rtab_items[i], t)) begin
        rtab_items[i].seen = 1;
        if (rtab_items[i].stop > t) rtab_items[i].stop = t;
      end
    rtab_word[bank] = fixed;
  endfunction

  // fuse_load_req rises exactly in cycle w+3 of a reload and stays low
  // between loads
  longint rtab_req_rise;
  bit     rtab_req_q;
  initial begin
    rtab_req_rise = -1;
    rtab_req_q    = 0;
  end

  always @(negedge tb_top.clk) begin
    if (!in_reset && tb_top.rst_n === 1'b1) begin
      if (tb_top.fuse_load_req === 1'b1 && !rtab_req_q) begin
        rtab_req_rise = tb_top.cycle;
        if (init_done) begin
          if (rtab_reload_w < 0 || tb_top.cycle != rtab_reload_w + 3)
            fail($sformatf("fuse_load_req rose in cycle %0d, expected a reload written in cycle %0d + 3",
                           tb_top.cycle, rtab_reload_w));
        end
      end
      if (init_done && rtab_reload_w >= 0 && tb_top.cycle == rtab_reload_w + 3 && tb_top.fuse_load_req !== 1'b1)
        fail($sformatf("fuse_load_req low in cycle %0d, three cycles after the reload", tb_top.cycle));
      rtab_req_q = (tb_top.fuse_load_req === 1'b1);
    end else rtab_req_q = 0;
  end

  // --------------------------------------------------------------------------
  // Row commands
  // --------------------------------------------------------------------------
  // An ACT or NRR to a lost bank, or during a reload, is dropped with the
  // table flag. A bank whose bad word a background read may or may not have
  // found cannot be predicted, so the test must resolve it first.
  function automatic bit rtab_row_refused(input longint t, input bit [2:0] op, input int bank, inout string note);
    bit known;
    if (rtab_reload_refuses(t)) begin
      violation(t, UOD_VIOL_TABLE, 5'(bank), 1);
      note = "table reload";
      rtab_act_refusals++;
      cover_hit((op == UOD_ROP_NRR) ? "rtab_nrr_refused" : "rtab_act_refused_reload");
      return 1;
    end
    if (rtab_refuses(bank, t, known)) begin
      violation(t, UOD_VIOL_TABLE, 5'(bank), 1);
      note = "table lost";
      rtab_act_refusals++;
      cover_hit((op == UOD_ROP_NRR) ? "rtab_nrr_refused" : "rtab_act_refused_lost");
      return 1;
    end
    if (!known)
      fail($sformatf("row command to bank %0d, whose bad table word a background read may or may not have found", bank));
    return 0;
  endfunction

  // PRE or PREA in cycle t clears the untrusted mark, and a column command
  // in the same cycle still sees it
  function automatic void rtab_closed(int bank, longint t);
    if (rtab_untrusted_from[bank] == RTAB_NEVER || rtab_untrusted_to[bank] != RTAB_NEVER) return;
    rtab_untrusted_to[bank] = t;
    cover_hit("rtab_pre_clears_untrusted");
  endfunction
