// ============================================================================
// uod_tests_log.sv : errant-address log
// ============================================================================

  // ==========================================================================
  // Scan and entry fields
  // ==========================================================================
  typedef struct {
    int        events_before;
    int        lost_before;
    int        events_after;
    int        lost_after;
    bit [63:0] entries [UOD_LOG_ENTRIES];
  } log_scan_t;

  // The scan that software makes with the log running: counters, every slot
  // through LOG_IDX with the entry bytes in ascending order, counters again.
  // The scoreboard checks every byte read against the model.
  task automatic log_scan(output log_scan_t scan);
    bit [31:0] value;
    bit [7:0]  data;
    u_host.regr_n(UOD_REG_LOG_EVENTS, 2, value);
    scan.events_before = value;
    u_host.regr_n(UOD_REG_LOG_LOST, 2, value);
    scan.lost_before = value;
    for (int slot = 0; slot < UOD_LOG_ENTRIES; slot++) begin
      u_host.regw(UOD_REG_LOG_IDX, 8'(slot));
      for (int i = 0; i < 8; i++) begin
        u_host.regr(UOD_REG_LOG_ENTRY + 8'(i), data);
        scan.entries[slot][8*i +: 8] = data;
      end
    end
    u_host.regr_n(UOD_REG_LOG_EVENTS, 2, value);
    scan.events_after = value;
    u_host.regr_n(UOD_REG_LOG_LOST, 2, value);
    scan.lost_after = value;
  endtask

  task automatic log_read_missed(output int missed);
    bit [31:0] value;
    u_host.regr_n(UOD_REG_LOG_MISSED, 2, value);
    missed = value;
  endtask

  function automatic bit log_valid(bit [63:0] entry);
    return entry[UOD_LOG_F_VALID];
  endfunction

  function automatic int log_rank(bit [63:0] entry);
    return entry[UOD_LOG_F_RANK +: 4];
  endfunction

  function automatic int log_count(bit [63:0] entry);
    return entry[UOD_LOG_F_COUNT +: UOD_LOG_CNT_W];
  endfunction

  // Bank, logical row, column and tag of an entry, as one key
  function automatic bit [32:0] log_address(bit [63:0] entry);
    return {entry[UOD_LOG_F_BANK +: UOD_BANK_W], entry[UOD_LOG_F_ROW +: UOD_ROW_W],
            entry[UOD_LOG_F_COL +: UOD_COL_W], entry[UOD_LOG_F_TAG +: UOD_LOG_TAG_W]};
  endfunction

  function automatic bit [32:0] log_key(int bank, bit [16:0] row, int col, bit [4:0] tag);
    return {5'(bank), row, 6'(col), tag};
  endfunction

  // Slot of the current entry of an address in a scan, -1 when none
  function automatic int log_slot_of(log_scan_t scan, bit [32:0] address);
    foreach (scan.entries[slot])
      if (log_valid(scan.entries[slot]) && scan.entries[slot][UOD_LOG_F_CURRENT] &&
          log_address(scan.entries[slot]) == address)
        return slot;
    return -1;
  endfunction

  // Ranks of the valid entries are 0 to n-1, each once, and no address is
  // held by two current entries
  function automatic void log_check_shape(log_scan_t scan, string where);
    bit [15:0] ranks;
    int        valid;
    valid = 0;
    ranks = '0;
    foreach (scan.entries[slot]) begin
      if (!log_valid(scan.entries[slot])) begin
        if (scan.entries[slot] != 0) check_fail($sformatf("%s: empty slot %0d reads %h", where, slot, scan.entries[slot]));
        continue;
      end
      valid++;
      if (ranks[log_rank(scan.entries[slot])])
        check_fail($sformatf("%s: rank %0d held twice", where, log_rank(scan.entries[slot])));
      ranks[log_rank(scan.entries[slot])] = 1'b1;
      for (int other = 0; other < slot; other++)
        if (log_valid(scan.entries[other]) && scan.entries[other][UOD_LOG_F_CURRENT] &&
            scan.entries[slot][UOD_LOG_F_CURRENT] && log_address(scan.entries[other]) == log_address(scan.entries[slot]))
          check_fail($sformatf("%s: slots %0d and %0d hold one address", where, other, slot));
    end
    if (valid > 0 && ranks != (17'(1) << valid) - 1)
      check_fail($sformatf("%s: ranks %b of %0d valid entries", where, ranks, valid));
  endfunction

  // The scanned entries and counters against the model after the traffic
  // has stopped
  function automatic void log_check_model(log_scan_t scan, string where);
    if (scan.events_after != u_ref.log_events() || scan.lost_after != u_ref.log_lost())
      check_fail($sformatf("%s: LOG_EVENTS %0d LOG_LOST %0d, model %0d and %0d", where, scan.events_after,
             scan.lost_after, u_ref.log_events(), u_ref.log_lost()));
    foreach (scan.entries[slot])
      if (scan.entries[slot] != u_ref.log_entry(slot))
        check_fail($sformatf("%s: slot %0d reads %h, model %h", where, slot, scan.entries[slot], u_ref.log_entry(slot)));
  endfunction

  // Count of the entry of one address, read through LOG_IDX
  task automatic log_count_of(bit [32:0] address, output int count, output bit written, input string where);
    log_scan_t scan;
    int        slot;
    log_scan(scan);
    slot    = log_slot_of(scan, address);
    count   = 0;
    written = 0;
    if (slot < 0) check_fail($sformatf("%s: no entry for bank %0d row %h col %0d tag %h", where, address[32:28],
                                  address[27:11], address[10:5], address[4:0]));
    else begin
      count   = log_count(scan.entries[slot]);
      written = scan.entries[slot][UOD_LOG_F_WRITTEN];
    end
  endtask

  task automatic log_expect_count(bit [32:0] address, int expected, string where);
    int count;
    bit written;
    log_count_of(address, count, written, where);
    if (count != expected) check_fail($sformatf("%s: count %0d, expected %0d", where, count, expected));
  endtask

  // ==========================================================================
  // Traffic
  // ==========================================================================
  // Host column field of a codeword, on the given half in x4
  function automatic bit [6:0] log_col(int codeword, bit half);
    return u_ref.org_x4 ? {6'(codeword), half} : {1'b0, 6'(codeword)};
  endfunction

  task automatic log_open_rows(bit [16:0] row);
    for (int b = 0; b < 8; b++) u_host.act(3'(b), 2'd0, row + 17'(b));
    u_host.drain();
  endtask

  // One flip in every one of 40 codewords, five columns in each of eight
  // banks (ba 0 of every bank group), and a flagged pair in four of them
  task automatic log_plant_40(bit [16:0] row, int first_col);
    int first;
    int second;
    for (int i = 0; i < 40; i++) begin
      if (i % 10 == 9) begin
        flagged_pair(first, second);
        plant_flip(5'((i % 8) * 4), {1'b0, row + 17'(i % 8)}, 6'(first_col + i / 8), first);
        plant_flip(5'((i % 8) * 4), {1'b0, row + 17'(i % 8)}, 6'(first_col + i / 8), second);
      end else begin
        plant_flip(5'((i % 8) * 4), {1'b0, row + 17'(i % 8)}, 6'(first_col + i / 8), $urandom % UOD_CW_W);
      end
    end
  endtask

  // Back-to-back reads of the 40 codewords, the bank group changing on
  // every read, so the column lane carries a read in every cycle
  task automatic log_read_40(int first_col, int count, int start);
    for (int n = 0; n < count; n++) begin
      int i;
      i = (start + n) % 40;
      u_host.rd(3'(i % 8), 2'd0, log_col(first_col + i / 8, 1'(n)));
    end
  endtask

  // ==========================================================================
  // Full-rate events across bank groups
  // ==========================================================================
  task automatic test_log_full_rate();
    log_scan_t scan;
    longint    first_cycle;
    longint    last_cycle;
    int        distinct;

    start_block(2);
    log_open_rows(17'd200);
    log_plant_40(17'd200, 10);

    // 40 distinct addresses, then the last 12 again, which hit
    u_host.rd(3'd0, 2'd0, log_col(10, 1'b0));
    first_cycle = u_host.last_cycle;
    log_read_40(10, 39, 1);
    log_read_40(10, 12, 28);
    last_cycle = u_host.last_cycle;
    u_host.drain();
    $display("tb: 52 reads issued in %0d cycles", last_cycle - first_cycle + 1);
    if (last_cycle - first_cycle + 1 != 52)
      check_fail($sformatf("52 reads across bank groups took %0d cycles, expected one a cycle", last_cycle - first_cycle + 1));

    log_scan(scan);
    log_check_shape(scan, "full rate");
    log_check_model(scan, "full rate");
    distinct = 40;
    if (scan.events_after != 52) check_fail($sformatf("LOG_EVENTS %0d after 52 errant reads", scan.events_after));
    if (scan.lost_after != distinct - UOD_LOG_ENTRIES)
      check_fail($sformatf("LOG_LOST %0d after %0d distinct addresses", scan.lost_after, distinct));
    // The 16 entries are the last 16 distinct addresses read, the most
    // recent at rank 0
    for (int n = 0; n < UOD_LOG_ENTRIES; n++) begin
      int i;
      int slot;
      i    = (39 - n + 40) % 40;
      slot = log_slot_of(scan, log_key((i % 8) * 4, 17'(200 + i % 8), 10 + i / 8, 5'd0));
      if (slot < 0) check_fail($sformatf("codeword %0d, read %0d reads before the end, is not in the log", i, n));
      else if (log_rank(scan.entries[slot]) != n)
        check_fail($sformatf("codeword %0d has rank %0d, expected %0d", i, log_rank(scan.entries[slot]), n));
    end

    // The ue bit of the flagged pairs
    foreach (scan.entries[slot])
      if (scan.entries[slot][UOD_LOG_F_UE] != (u_ref.syn_to_pos[scan.entries[slot][UOD_LOG_F_SYN +: 8]] < 0))
        check_fail($sformatf("slot %0d: ue %b with syndrome %h", slot, scan.entries[slot][UOD_LOG_F_UE],
               scan.entries[slot][UOD_LOG_F_SYN +: 8]));
    u_host.prea();
  endtask

  // ==========================================================================
  // Occurrences
  // ==========================================================================
  // A write-back of the codeword: an x8 WRM that keeps half the bytes, or
  // an x4 WR of half 0
  task automatic log_write_back(int bank, int codeword);
    if (u_ref.org_x4) u_host.wr(3'(bank / 4), 2'(bank % 4), log_col(codeword, 1'b0), random_data());
    else u_host.wrm(3'(bank / 4), 2'(bank % 4), log_col(codeword, 1'b0), random_data(), 16'h00FF);
    u_host.drain();
  endtask

  task automatic test_log_occurrence();
    localparam int BANK = 5;
    localparam int ECS_BANK = 2;
    bit [32:0]  address;
    log_scan_t  scan;
    log_scan_t  earlier;
    bit [127:0] marked;
    bit [27:0]  next_key;
    int         count;
    int         slot;
    bit         written;

    start_block(2);
    u_host.act(3'(BANK / 4), 2'(BANK % 4), 17'd40);
    u_host.drain();

    // 200 reads of one planted flip are one occurrence
    address = log_key(BANK, 17'd40, 3, 5'd0);
    plant_flip(5'(BANK), 18'd40, 6'd3, 77);
    for (int n = 0; n < 200; n++) u_host.rd(3'(BANK / 4), 2'(BANK % 4), log_col(3, 1'(n)));
    u_host.drain();
    log_expect_count(address, 1, "200 reads of one flip");

    // A write-back, a new flip and a read are a second occurrence. The
    // write's own read of the flipped codeword hits without counting.
    log_write_back(BANK, 3);
    log_count_of(address, count, written, "after the write-back");
    if (count != 1 || !written) check_fail($sformatf("after the write-back: count %0d written %b, expected 1 and 1", count, written));
    plant_flip(5'(BANK), 18'd40, 6'd3, 12);
    u_host.rd(3'(BANK / 4), 2'(BANK % 4), log_col(3, 1'b1));
    u_host.drain();
    log_count_of(address, count, written, "new flip after the write-back");
    if (count != 2 || written) check_fail($sformatf("new flip after the write-back: count %0d written %b, expected 2 and 0", count, written));

    // In x4 the two halves of one flipped codeword are one occurrence
    if (u_ref.org_x4) begin
      address = log_key(BANK, 17'd40, 20, 5'd0);
      plant_flip(5'(BANK), 18'd40, 6'd20, 100);
      u_host.rd(3'(BANK / 4), 2'(BANK % 4), log_col(20, 1'b0));
      u_host.rd(3'(BANK / 4), 2'(BANK % 4), log_col(20, 1'b1));
      u_host.drain();
      log_expect_count(address, 1, "x4 reads of both halves");

      // A qualified half mark is no event on either half
      marked = {64'(random_data()), UOD_HALF_FILL};
      plant_word(5'(BANK), 18'd40, 6'd25, {u_ref.check_bits(marked) ^ UOD_MARK_LO_SYN, marked});
      log_scan(earlier);
      u_host.rd(3'(BANK / 4), 2'(BANK % 4), log_col(25, 1'b0));
      u_host.rd(3'(BANK / 4), 2'(BANK % 4), log_col(25, 1'b1));
      u_host.drain();
      log_scan(scan);
      if (scan.events_after != earlier.events_after)
        check_fail($sformatf("reads of a half-marked codeword moved LOG_EVENTS from %0d to %0d", earlier.events_after,
               scan.events_after));

      // P_lo over data that is not the fill is uncorrectable, so an event
      marked = random_data();
      plant_word(5'(BANK), 18'd40, 6'd26, {u_ref.check_bits(marked) ^ UOD_MARK_LO_SYN, marked});
      u_host.rd(3'(BANK / 4), 2'(BANK % 4), log_col(26, 1'b1));
      u_host.drain();
      log_scan(scan);
      slot = log_slot_of(scan, log_key(BANK, 17'd40, 26, 5'd0));
      if (slot < 0 || !scan.entries[slot][UOD_LOG_F_UE])
        check_fail("P_lo without the fill not logged as uncorrectable");
    end

    // Written bits are set with the log disabled too
    address = log_key(BANK, 17'd40, 60, 5'd0);
    plant_flip(5'(BANK), 18'd40, 6'd60, 33);
    u_host.rd(3'(BANK / 4), 2'(BANK % 4), log_col(60, 1'b0));
    u_host.drain();
    u_host.regw(UOD_REG_LOG_CTL, 8'h00);
    log_write_back(BANK, 60);
    u_host.regw(UOD_REG_LOG_CTL, 8'h01);
    plant_flip(5'(BANK), 18'd40, 6'd60, 34);
    u_host.rd(3'(BANK / 4), 2'(BANK % 4), log_col(60, 1'b1));
    u_host.drain();
    log_expect_count(address, 2, "write-back with the log disabled");

    // A write at a gap of 4 forwards into the masked-write path, whose array
    // read of the flipped codeword is then no event
    plant_flip(5'(BANK), 18'd40, 6'd30, 5);
    u_host.wr(3'(BANK / 4), 2'(BANK % 4), log_col(30, 1'b1), random_data());
    if (u_ref.org_x4) u_host.wr(3'(BANK / 4), 2'(BANK % 4), log_col(30, 1'b0), random_data());
    else u_host.wrm(3'(BANK / 4), 2'(BANK % 4), log_col(30, 1'b0), random_data(), 16'h0F0F);
    u_host.drain();
    log_scan(scan);
    log_check_model(scan, "forwarded write");
    if (!u_ref.org_x4 && log_slot_of(scan, log_key(BANK, 17'd40, 30, 5'd0)) >= 0)
      check_fail("a forwarded masked write made an event");

    // ECS write-back: manual scrub of bank 2 row 0 column 9
    address = log_key(ECS_BANK, 17'd0, 9, 5'd0);
    u_host.regw(UOD_REG_ECS_TMODE, 8'h80);
    u_host.regw(UOD_REG_ECS_CTL, {6'd0, UOD_ECS_MANUAL});
    u_host.act(3'(ECS_BANK / 4), 2'(ECS_BANK % 4), 17'd0);
    u_host.drain();
    plant_flip(5'(ECS_BANK), 18'd0, 6'd9, 40);
    u_host.rd(3'(ECS_BANK / 4), 2'(ECS_BANK % 4), log_col(9, 1'b0));
    u_host.drain();
    log_expect_count(address, 1, "first flip before ECS");
    u_host.prea();
    repeat (UOD_TRP_RST + 2) @(posedge clk);
    #0.2ns;
    ecs_preset(ecs_key(0, ECS_BANK, 9));
    ecs_manual_one(ecs_key(0, ECS_BANK, 9), next_key);
    log_count_of(address, count, written, "after the ECS write-back");
    if (count != 1 || !written) check_fail($sformatf("after the ECS write-back: count %0d written %b, expected 1 and 1", count, written));
    u_host.regw(UOD_REG_ECS_CTL, {6'd0, UOD_ECS_OFF});
    u_host.act(3'(ECS_BANK / 4), 2'(ECS_BANK % 4), 17'd0);
    u_host.act(3'(BANK / 4), 2'(BANK % 4), 17'd40);
    u_host.drain();
    plant_flip(5'(ECS_BANK), 18'd0, 6'd9, 42);
    u_host.rd(3'(ECS_BANK / 4), 2'(ECS_BANK % 4), log_col(9, 1'b1));
    u_host.drain();
    log_expect_count(address, 2, "new flip after the ECS write-back");

    // A repeating fault: flip and write back until the count saturates
    address = log_key(BANK, 17'd40, 50, 5'd0);
    for (int n = 0; n < 258; n++) begin
      plant_flip(5'(BANK), 18'd40, 6'd50, $urandom % UOD_CW_W);
      log_write_back(BANK, 50);
    end
    log_count_of(address, count, written, "repeating fault");
    if (count != 255 || !written) check_fail($sformatf("repeating fault: count %0d written %b, expected 255 and 1", count, written));
    log_scan(scan);
    log_check_shape(scan, "occurrences");
    log_check_model(scan, "occurrences");
    u_host.prea();
  endtask

  // ==========================================================================
  // Scans while the log runs, and with it disabled
  // ==========================================================================
  task automatic log_traffic(int rounds);
    for (int r = 0; r < rounds; r++) log_read_40(10, 40, r * 7);
  endtask

  task automatic test_log_scan_running();
    log_scan_t scan;
    log_scan_t again;
    int        missed_before;
    int        missed_after;

    start_block(2);
    log_open_rows(17'd300);
    log_plant_40(17'd300, 10);
    log_traffic(1);
    u_host.drain();

    // A scan under full-rate errant traffic. Software sees both counters
    // move, so it takes the scan as inconsistent.
    fork
      log_traffic(8);
      begin
        repeat (20) @(posedge clk);
        #0.2ns;
        log_scan(scan);
      end
    join
    u_host.drain();
    if (scan.events_after <= scan.events_before)
      check_fail($sformatf("LOG_EVENTS %0d then %0d across a scan under traffic", scan.events_before, scan.events_after));
    if (scan.lost_after <= scan.lost_before)
      check_fail($sformatf("LOG_LOST %0d then %0d across a scan under traffic", scan.lost_before, scan.lost_after));
    // An address evicted and logged again during the scan can be read in
    // two slots, so only the full log is checked here
    foreach (scan.entries[slot])
      if (!log_valid(scan.entries[slot])) check_fail($sformatf("slot %0d empty in a full log", slot));

    // With the traffic stopped the scan is consistent
    log_scan(scan);
    if (scan.events_after != scan.events_before || scan.lost_after != scan.lost_before)
      check_fail("counters moved across a scan with no traffic");
    log_check_shape(scan, "quiet scan");
    log_check_model(scan, "quiet scan");

    // Disabled: events count in LOG_MISSED only and no entry moves
    u_host.regw(UOD_REG_LOG_CTL, 8'h00);
    log_read_missed(missed_before);
    fork
      log_traffic(4);
      begin
        repeat (20) @(posedge clk);
        #0.2ns;
        log_scan(again);
      end
    join
    u_host.drain();
    log_read_missed(missed_after);
    if (missed_after - missed_before != 160)
      check_fail($sformatf("LOG_MISSED moved by %0d over 160 errant reads with the log disabled", missed_after - missed_before));
    if (again.events_after != scan.events_after || again.lost_after != scan.lost_after)
      check_fail("LOG_EVENTS or LOG_LOST moved with the log disabled");
    foreach (again.entries[slot])
      if (again.entries[slot] != scan.entries[slot])
        check_fail($sformatf("slot %0d changed with the log disabled: %h, before %h", slot, again.entries[slot],
               scan.entries[slot]));

    // Enabled again: the next reads are logged
    u_host.regw(UOD_REG_LOG_CTL, 8'h01);
    log_traffic(1);
    u_host.drain();
    log_scan(again);
    if (again.events_after != scan.events_after + 40)
      check_fail($sformatf("LOG_EVENTS %0d after 40 reads re-enabled, expected %0d", again.events_after, scan.events_after + 40));
    log_check_model(again, "re-enabled");

    // A clear under traffic keeps the event of the clear's second cycle
    fork
      log_traffic(2);
      begin
        repeat (30) @(posedge clk);
        #0.2ns;
        u_host.regw(UOD_REG_LOG_CMD, 8'h01);
      end
    join
    u_host.drain();
    log_scan(again);
    log_check_shape(again, "after a clear under traffic");
    log_check_model(again, "after a clear under traffic");
    log_read_missed(missed_after);
    if (missed_after != 0) check_fail($sformatf("LOG_MISSED %0d after the clear", missed_after));
    u_host.prea();
  endtask

  // ==========================================================================
  // Mission example: find the errant row in the log and repair it
  // ==========================================================================
  task automatic test_log_mission();
    localparam int BANK_A = 13;
    localparam int BANK_B = 22;
    localparam bit [16:0] ROW_A = 17'h0123;
    localparam bit [16:0] ROW_B = 17'h0456;
    log_scan_t  scan;
    bit [127:0] data [4];
    bit [127:0] value;
    bit         corr;
    bit         ue;
    int         slot;
    int         worst;
    bit [4:0]   bank;
    bit [16:0]  row;

    start_block(2);
    u_host.act(3'(BANK_A / 4), 2'(BANK_A % 4), ROW_A);
    u_host.act(3'(BANK_B / 4), 2'(BANK_B % 4), ROW_B);
    u_host.drain();
    for (int c = 0; c < 4; c++) begin
      data[c] = random_data();
      for (int h = 0; h < (u_ref.org_x4 ? 2 : 1); h++)
        u_host.wr(3'(BANK_A / 4), 2'(BANK_A % 4), log_col(c, 1'(h)), h ? data[c] >> 64 : data[c]);
    end
    u_host.drain();

    // Three codewords of row A fail, one of row B
    plant_flip(5'(BANK_A), {1'b0, ROW_A}, 6'd0, 3);
    plant_flip(5'(BANK_A), {1'b0, ROW_A}, 6'd1, 90);
    plant_flip(5'(BANK_A), {1'b0, ROW_A}, 6'd2, 131);
    plant_flip(5'(BANK_B), {1'b0, ROW_B}, 6'd7, 64);
    for (int c = 0; c < 4; c++) u_host.rd(3'(BANK_A / 4), 2'(BANK_A % 4), log_col(c, 1'b0));
    u_host.rd(3'(BANK_B / 4), 2'(BANK_B % 4), log_col(7, 1'b0));
    u_host.drain();

    // Software picks the row with the most logged codewords
    log_scan(scan);
    log_check_model(scan, "mission, before repair");
    worst = 0;
    bank  = '0;
    row   = '0;
    foreach (scan.entries[s]) begin
      int same;
      if (!log_valid(scan.entries[s])) continue;
      same = 0;
      foreach (scan.entries[t])
        if (log_valid(scan.entries[t]) && scan.entries[t][UOD_LOG_F_BANK +: 5] == scan.entries[s][UOD_LOG_F_BANK +: 5] &&
            scan.entries[t][UOD_LOG_F_ROW +: 17] == scan.entries[s][UOD_LOG_F_ROW +: 17])
          same++;
      if (same > worst) begin
        worst = same;
        bank  = scan.entries[s][UOD_LOG_F_BANK +: 5];
        row   = scan.entries[s][UOD_LOG_F_ROW +: 17];
      end
    end
    if (bank != BANK_A || row != ROW_A || worst != 3)
      check_fail($sformatf("worst row in the log: bank %0d row %h with %0d entries, expected bank %0d row %h with 3",
             bank, row, worst, BANK_A, ROW_A));

    // Soft repair of row A, the data copied to the spare
    u_host.pre(3'(BANK_A / 4), 2'(BANK_A % 4));
    u_host.drain();
    u_host.regw(UOD_REG_RPR_BANK, 8'(BANK_A));
    u_host.regw_n(UOD_REG_SPPR_ROW, 3, {15'd0, ROW_A});
    repeat (8) @(posedge clk);
    #0.2ns;
    u_host.act(3'(BANK_A / 4), 2'(BANK_A % 4), ROW_A);
    u_host.drain();
    if (u_array.bank_row[BANK_A] != {1'b1, 13'd0, 4'd8})
      check_fail($sformatf("repaired row opened physical row %h, expected spare 8", u_array.bank_row[BANK_A]));
    for (int c = 0; c < 4; c++)
      for (int h = 0; h < (u_ref.org_x4 ? 2 : 1); h++)
        u_host.wr(3'(BANK_A / 4), 2'(BANK_A % 4), log_col(c, 1'(h)), h ? data[c] >> 64 : data[c]);
    u_host.drain();
    for (int c = 0; c < 4; c++) begin
      u_host.rd_wait(3'(BANK_A / 4), 2'(BANK_A % 4), log_col(c, 1'b0), value, corr, ue);
      if (corr || ue || value != (u_ref.org_x4 ? {64'd0, data[c][63:0]} : data[c]))
        check_fail($sformatf("repaired row codeword %0d: read %h corr %b ue %b", c, value, corr, ue));
    end
    u_host.drain();

    // The old entries of the normal row stay current, and an error on the
    // spare makes an entry of its own tag
    log_scan(scan);
    log_check_model(scan, "mission, after repair");
    for (int c = 0; c < 3; c++) begin
      slot = log_slot_of(scan, log_key(BANK_A, ROW_A, c, 5'd0));
      if (slot < 0) check_fail($sformatf("entry of row A codeword %0d lost at the repair", c));
    end
    plant_flip(5'(BANK_A), {1'b1, 13'd0, 4'd8}, 6'd1, 20);
    u_host.rd(3'(BANK_A / 4), 2'(BANK_A % 4), log_col(1, 1'b0));
    u_host.drain();
    log_scan(scan);
    log_check_model(scan, "mission, error on the spare");
    slot = log_slot_of(scan, log_key(BANK_A, ROW_A, 1, 5'h18));
    if (slot < 0) check_fail("no entry with the spare's tag");
    else if (log_rank(scan.entries[slot]) != 0) check_fail("entry of the spare is not the newest");

    // Releasing the soft entry maps the row back to its normal row, whose
    // old entries then read current 0
    u_host.pre(3'(BANK_A / 4), 2'(BANK_A % 4));
    u_host.drain();
    u_host.regw(UOD_REG_RPR_CMD, 8'h01);
    repeat (8) @(posedge clk);
    #0.2ns;
    log_scan(scan);
    log_check_model(scan, "mission, after the release");
    foreach (scan.entries[s])
      if (log_valid(scan.entries[s]) && scan.entries[s][UOD_LOG_F_BANK +: 5] == BANK_A &&
          scan.entries[s][UOD_LOG_F_TAG +: 5] == 5'd0 && scan.entries[s][UOD_LOG_F_CURRENT])
        check_fail($sformatf("slot %0d of the released row still current", s));
    if (log_slot_of(scan, log_key(BANK_A, ROW_A, 1, 5'h18)) < 0) check_fail("entry of the spare retired at the release");
    u_host.prea();
  endtask

  // ==========================================================================
  // Cycle of an event, a LOG_CTL change, a clear and the entry latch
  // ==========================================================================
  // LOG_EVENTS low byte read every other cycle from the given cycle to
  // last, each checked by the scoreboard, and the cycle in which its value
  // first differed from the first read
  task automatic log_poll_events(longint from, longint last, output longint changed);
    bit [7:0] first;
    bit [7:0] data;
    goto_cycle(from);
    u_host.regr(UOD_REG_LOG_EVENTS, first);
    changed = -1;
    while (u_host.reg_cycle + 2 <= last) begin
      u_host.regr(UOD_REG_LOG_EVENTS, data);
      if (data != first && changed < 0) changed = u_host.reg_cycle;
    end
  endtask

  // A RD of a flipped codeword, returning its cycle 0
  task automatic log_errant_read(int bank, int codeword, output longint issued);
    plant_flip(5'(bank), u_ref.bank_prow[bank], 6'(codeword), $urandom % UOD_CW_W);
    u_host.rd(3'(bank / 4), 2'(bank % 4), log_col(codeword, 1'b0));
    issued = u_host.last_cycle;
  endtask

  task automatic test_log_timing();
    localparam int BANK = 9;
    longint   t;
    longint   changed;
    int       events;
    int       missed;
    bit [7:0] data;

    start_block(2);
    u_host.act(3'(BANK / 4), 2'(BANK % 4), 17'd60);
    u_host.drain();

    // An event is seen by a read in cycle 7 of its command, not in cycle 6.
    // The two passes read in odd and in even cycles.
    for (int phase = 0; phase < 2; phase++) begin
      log_errant_read(BANK, phase, t);
      log_poll_events(t + 1 + phase, t + 12, changed);
      if (changed != t + 7 + phase)
        check_fail($sformatf("LOG_EVENTS read in every other cycle from cycle %0d of the read changed in cycle %0d, expected %0d",
               1 + phase, changed - t, 7 + phase));
      u_host.drain();
    end

    // LOG_CTL cleared in cycle 5 of the read disables its event, in cycle 6
    // it does not
    for (int offset = 5; offset <= 6; offset++) begin
      u_host.regr(UOD_REG_LOG_EVENTS, data);
      events = data;
      log_read_missed(missed);
      log_errant_read(BANK, 10 + offset, t);
      goto_cycle(t + offset);
      u_host.regw(UOD_REG_LOG_CTL, 8'h00);
      if (u_host.reg_cycle != t + offset) check_fail($sformatf("LOG_CTL written in cycle %0d of the read, intended %0d",
                                                               u_host.reg_cycle - t, offset));
      u_host.drain();
      u_host.regr(UOD_REG_LOG_EVENTS, data);
      if (data != 8'(events + ((offset == 6) ? 1 : 0)))
        check_fail($sformatf("LOG_CTL cleared in cycle %0d of the read: LOG_EVENTS %0d, before %0d", offset, data, events));
      u_host.regr(UOD_REG_LOG_MISSED, data);
      if (data != 8'(missed + ((offset == 5) ? 1 : 0)))
        check_fail($sformatf("LOG_CTL cleared in cycle %0d of the read: LOG_MISSED %0d, before %0d", offset, data, missed));
      u_host.regw(UOD_REG_LOG_CTL, 8'h01);
    end

    // A clear written in cycle c empties the log at the end of c+1: the
    // event of cycle c is lost, those of c+1 and c+2 are kept
    for (int k = 0; k <= 2; k++) begin
      log_errant_read(BANK, 20 + k, t);
      goto_cycle(t + 6 - k);
      u_host.regw(UOD_REG_LOG_CMD, 8'h01);
      if (u_host.reg_cycle != t + 6 - k) check_fail($sformatf("LOG_CMD written in cycle %0d of the read, intended %0d",
                                                              u_host.reg_cycle - t, 6 - k));
      u_host.drain();
      u_host.regr(UOD_REG_LOG_EVENTS, data);
      if (data != ((k == 0) ? 8'd0 : 8'd1))
        check_fail($sformatf("event applied %0d cycles after the clear write: LOG_EVENTS %0d", k, data));
    end

    // The clear itself: old counters in cycle c+1, zero from c+2
    for (int gap = 1; gap <= 2; gap++) begin
      log_errant_read(BANK, 30 + gap, t);
      u_host.drain();
      u_host.regw(UOD_REG_LOG_CMD, 8'h01);
      t = u_host.reg_cycle;
      goto_cycle(t + gap);
      u_host.regr(UOD_REG_LOG_EVENTS, data);
      if (u_host.reg_cycle != t + gap || (data == 0) != (gap == 2))
        check_fail($sformatf("LOG_EVENTS read %0d cycles after the clear write: %0d", u_host.reg_cycle - t, data));
    end

    // Bytes 1 to 7 of LOG_ENTRY come from the latch of the low-byte read
    // while a hit changes the entry's rank, syndrome and source
    log_errant_read(BANK, 40, t);
    log_errant_read(BANK, 41, t);
    u_host.drain();
    u_host.regw(UOD_REG_LOG_IDX, 8'(u_ref.log_find(5'(BANK), 17'd60, 6'd40, 5'd0)));
    u_host.wrm(3'(BANK / 4), 2'(BANK % 4), log_col(40, 1'b0), random_data(), 16'h0F0F);
    t = u_host.last_cycle;
    goto_cycle(t + 2);
    for (int i = 0; i < 8; i++) u_host.regr(UOD_REG_LOG_ENTRY + 8'(i), data);
    if (u_host.reg_cycle <= t + 6) check_fail("LOG_ENTRY bytes all read before the hit");
    u_host.drain();
    for (int i = 0; i < 8; i++) u_host.regr(UOD_REG_LOG_ENTRY + 8'(i), data);
    u_host.prea();
  endtask
