// ============================================================================
// uod_tests_nrr_bound.sv : neighbor refresh holder, drops, bound and ECS
// ============================================================================

  // ==========================================================================
  // Common steps
  // ==========================================================================
  localparam int NEIGHBOR_THRESHOLD = 40;
  localparam int NEIGHBOR_RADIUS    = 2;
  localparam int NEIGHBOR_HOT       = NEIGHBOR_THRESHOLD - 2 * NEIGHBOR_RADIUS;

  int     neighbor_length;
  longint neighbor_slot_end [32];
  int     neighbor_held [32];

  initial begin
    neighbor_length = UOD_TNRR_RST;
    for (int b = 0; b < 32; b++) begin
      neighbor_slot_end[b] = -1;
      neighbor_held[b]     = -1;
    end
  end

  // Threshold 40, radius 2, no proactive window and every holder empty
  task automatic neighbor_setup(int k);
    start_block(k);
    set_threshold(NEIGHBOR_THRESHOLD, 1'b1);
    u_host.backoff_enable = 0;
    neighbor_length = UOD_TNRR_RST;
    for (int b = 0; b < 32; b++) neighbor_held[b] = -1;
  endtask

  task automatic neighbor_set_length(int length);
    u_host.regw_n(UOD_REG_T_NRR, 2, 32'(length));
    neighbor_length = (length > UOD_TNRR_MIN) ? length : UOD_TNRR_MIN;
  endtask

  // Rows that a step on prow activates, victims from A-2 up, then A
  task automatic neighbor_step_rows(int prow, output int rows [$]);
    bit [17:0] nrow;
    rows.delete();
    for (int d = -NEIGHBOR_RADIUS; d <= NEIGHBOR_RADIUS; d++)
      if (d != 0 && u_array.neighbour(18'(prow), d, nrow)) rows.push_back(int'(nrow));
    rows.push_back(prow);
  endtask

  function automatic string neighbor_list(int rows [$]);
    string text;
    text = "";
    foreach (rows[i]) text = {text, $sformatf("%s%0d", (i == 0) ? "" : " ", rows[i])};
    return text;
  endfunction

  function automatic bit neighbor_same(int seen [$], int expected [$]);
    if (seen.size() != expected.size()) return 0;
    foreach (seen[i]) if (seen[i] != expected[i]) return 0;
    return 1;
  endfunction

  // Index of expected as a contiguous run in seen, or -1
  function automatic int neighbor_find(int seen [$], int expected [$]);
    bit match;
    for (int i = 0; i + expected.size() <= seen.size(); i++) begin
      match = 1;
      foreach (expected[j]) if (seen[i + j] != expected[j]) match = 0;
      if (match) return i;
    end
    return -1;
  endfunction

  // The bank's lane B ACTs in a window must be exactly one step on prow
  task automatic neighbor_expect_step(int bank, int prow, longint first, longint last, string where);
    int seen [$];
    int expected [$];
    lane_b_acts(bank, first, last, seen);
    neighbor_step_rows(prow, expected);
    if (!neighbor_same(seen, expected))
      check_fail($sformatf("%s: lane B ACTs of bank %0d are [%s], expected the step on row %0d [%s]", where, bank,
                           neighbor_list(seen), prow, neighbor_list(expected)));
  endtask

  // The bank's lane B ACTs in a window must hold one step on prow
  task automatic neighbor_expect_within(int bank, int prow, longint first, longint last, string where);
    int seen [$];
    int expected [$];
    lane_b_acts(bank, first, last, seen);
    neighbor_step_rows(prow, expected);
    if (neighbor_find(seen, expected) < 0)
      check_fail($sformatf("%s: lane B ACTs of bank %0d are [%s], with no step on row %0d", where, bank,
                           neighbor_list(seen), prow));
  endtask

  // The bank's lane B ACTs in a window must be one mitigation step on a row
  // other than prow. Returns the aggressor, or -1.
  task automatic neighbor_expect_other(int bank, int prow, longint first, longint last, string where,
                                       output int aggressor);
    int seen [$];
    int expected [$];
    lane_b_acts(bank, first, last, seen);
    aggressor = -1;
    if (seen.size() == 0) begin
      check_fail($sformatf("%s: no lane B ACT in bank %0d, expected a step of its pending work", where, bank));
      return;
    end
    neighbor_step_rows(seen[seen.size()-1], expected);
    if (!neighbor_same(seen, expected) || seen[seen.size()-1] == prow)
      check_fail($sformatf("%s: lane B ACTs of bank %0d are [%s], expected a step of pending work, not of row %0d",
                           where, bank, neighbor_list(seen), prow));
    else aggressor = seen[seen.size()-1];
  endtask

  // Count since the row's victims were last refreshed
  function automatic int neighbor_count(int bank, int prow);
    return u_array.true_count(5'(bank), 18'(prow), NEIGHBOR_RADIUS);
  endfunction

  task automatic neighbor_expect_count(int bank, int prow, int expected, string where);
    if (neighbor_count(bank, prow) != expected)
      check_fail($sformatf("%s: row %0d of bank %0d has %0d activations since its victims were refreshed, expected %0d",
                           where, prow, bank, neighbor_count(bank, prow), expected));
  endtask

  task automatic neighbor_expect_field(int bank, int prow, int expected, string where);
    if (u_array.field_count(5'(bank), 18'(prow)) != expected)
      check_fail($sformatf("%s: counter field of row %0d in bank %0d holds %0d, expected %0d", where, prow, bank,
                           u_array.field_count(5'(bank), 18'(prow)), expected));
  endtask

  // NRR_PEND, MIT_STAT bit 1 and NRR_DROP
  task automatic neighbor_status(output bit [31:0] held, output bit dropped, output int drop_bank);
    bit [7:0] data;
    u_host.regr_n(UOD_REG_NRR_PEND, 4, held);
    u_host.regr(UOD_REG_MIT_STAT, data);
    dropped = data[UOD_MIT_STAT_NRR_DROP];
    u_host.regr(UOD_REG_NRR_DROP, data);
    drop_bank = int'(data);
  endtask

  task automatic neighbor_expect_status(bit [31:0] held, bit dropped, int drop_bank, string where);
    bit [31:0] seen_held;
    bit        seen_dropped;
    int        seen_bank;
    neighbor_status(seen_held, seen_dropped, seen_bank);
    if (seen_held != held || seen_dropped != dropped || seen_bank != drop_bank)
      check_fail($sformatf("%s: NRR_PEND %h, MIT_STAT bit 1 %0d, NRR_DROP %0d, expected %h, %0d, %0d", where,
                           seen_held, seen_dropped, seen_bank, held, dropped, drop_bank));
  endtask

  task automatic neighbor_clear_drop();
    u_host.regw(UOD_REG_MIT_STAT, 8'(1 << UOD_MIT_STAT_NRR_DROP));
    repeat (4) @(posedge clk);
  endtask

  task automatic neighbor_pending(output bit [31:0] pending);
    u_host.regr_n(UOD_REG_MIT_PEND, 4, pending);
    u_alert.pending_seen(pending);
  endtask

  // Every slot over and every bank precharged for at least tRP
  task automatic neighbor_quiet();
    longint last;
    longint precharged;
    for (int b = 0; b < 32; b++)
      if (u_ref.bank_open[b]) u_host.pre(3'(b / 4), 2'(b % 4));
    last = cycle;
    for (int b = 0; b < 32; b++) begin
      precharged = u_ref.last_pre[b] + u_ref.reg_min(UOD_REG_T_RP, UOD_TRP_MIN);
      if (u_ref.slot_end[b] > last) last = u_ref.slot_end[b];
      if (neighbor_slot_end[b] > last) last = neighbor_slot_end[b];
      if (precharged > last) last = precharged;
    end
    while (cycle < last + 2) @(posedge clk);
    #0.2ns;
  endtask

  // An NRR, then a wait until its outcome shows (cycle s + L + 4)
  task automatic neighbor_request(int bank, int row, output longint start);
    neighbor_quiet();
    u_host.nrr(3'(bank / 4), 2'(bank % 4), 17'(row));
    start = u_host.last_cycle;
    if (!u_host.last_executed) check_fail($sformatf("NRR to bank %0d row %0d not accepted: %s", bank, row,
                                                    u_host.last_note));
    neighbor_slot_end[bank] = start + neighbor_length;
    while (cycle < start + neighbor_length + 4) @(posedge clk);
    #0.2ns;
  endtask

  // A REF slot covering the bank, then a wait until its outcome shows
  task automatic neighbor_refresh(bit same_bank, int bank, output longint start, output int length);
    neighbor_quiet();
    if (same_bank) begin
      u_host.ref_sb(2'(bank % 4));
      length = u_ref.reg_min(UOD_REG_T_RFCSB, UOD_TRFCSB_MIN);
    end else begin
      u_host.ref_ab();
      length = u_ref.reg_min(UOD_REG_T_RFCAB, UOD_TRFCAB_MIN);
    end
    start = u_host.last_cycle;
    if (!u_host.last_executed) check_fail($sformatf("REF slot not accepted: %s", u_host.last_note));
    while (cycle < start + length + 4) @(posedge clk);
    #0.2ns;
  endtask

  // A row made hot by one host ACT from one below the hot threshold
  task automatic neighbor_make_hot(int bank, int row, string where);
    bit [31:0] pending;
    u_array.preset_count(5'(bank), 18'(row), NEIGHBOR_HOT - 1);
    hammer_row(bank, row, 1);
    repeat (12) @(posedge clk);
    if (alert !== 1'b1) check_fail($sformatf("%s: no alert after row %0d of bank %0d became hot", where, row, bank));
    neighbor_pending(pending);
    if (!pending[bank]) check_fail($sformatf("%s: MIT_PEND %h without bank %0d", where, pending, bank));
  endtask

  // The episode ends: RFM to the banks in MIT_PEND until the alert falls
  task automatic neighbor_end_episode(string where);
    bit [31:0] pending;
    if (alert === 1'b1) u_host.service_alert();
    neighbor_quiet();
    neighbor_pending(pending);
    if (alert !== 1'b0 || pending != 0)
      check_fail($sformatf("%s: alert %b, MIT_PEND %h after the episode", where, alert, pending));
  endtask

  function automatic bit neighbor_same_bank();
    string kind;
    if (!$value$plusargs("ref_kind=%s", kind)) kind = "ab";
    if (kind != "ab" && kind != "sb") $fatal(1, "tb: +ref_kind=%s, expected ab or sb", kind);
    return kind == "sb";
  endfunction

  // ==========================================================================
  // NR-1: a held request and a later NRR of the same bank
  // (+ref_kind=ab or sb for the REF slot that runs the held request)
  // ==========================================================================
  task automatic test_nrr_held_then_own();
    localparam int BANK   = 5;
    localparam int HOT    = 200;
    localparam int FIRST  = 400;
    localparam int SECOND = 600;
    localparam int COUNT  = 20;
    bit     same_bank;
    longint start;
    int     length;

    same_bank = neighbor_same_bank();
    neighbor_setup(6);
    u_array.preset_count(5'(BANK), 18'(FIRST), COUNT);
    u_array.preset_count(5'(BANK), 18'(SECOND), COUNT);

    // Pending work meets the first request
    neighbor_make_hot(BANK, HOT, "NR-1");
    neighbor_request(BANK, FIRST, start);
    neighbor_expect_step(BANK, HOT, start, start + neighbor_length, "NRR with pending work");
    neighbor_expect_status(32'(1) << BANK, 1'b0, 0, "NRR with pending work");
    neighbor_expect_count(BANK, FIRST, COUNT, "held row after its NRR slot");

    // End of the episode
    neighbor_end_episode("NR-1");
    neighbor_expect_status(32'(1) << BANK, 1'b0, 0, "after the episode");
    neighbor_expect_count(BANK, FIRST, COUNT, "held row after the episode");

    // The second request runs in its own slot
    neighbor_request(BANK, SECOND, start);
    neighbor_expect_step(BANK, SECOND, start, start + neighbor_length, "NRR after the episode");
    neighbor_expect_field(BANK, SECOND, 1, "NRR after the episode");
    neighbor_expect_count(BANK, SECOND, 1, "NRR after the episode");
    neighbor_expect_status(32'(1) << BANK, 1'b0, 0, "NRR after the episode");
    neighbor_expect_count(BANK, FIRST, COUNT, "held row after the second NRR");

    // The next REF slot covering the bank runs the held request
    neighbor_refresh(same_bank, BANK, start, length);
    neighbor_expect_within(BANK, FIRST, start, start + length, same_bank ? "REFSB" : "REFAB");
    neighbor_expect_field(BANK, FIRST, 1, "held row after the REF slot");
    neighbor_expect_count(BANK, FIRST, 1, "held row after the REF slot");
    neighbor_expect_status('0, 1'b0, 0, "after the REF slot");
    $display("tb: NR-1 with %s: held row %0d ran in the REF slot, row %0d in its own NRR slot",
             same_bank ? "REFSB" : "REFAB", FIRST, SECOND);
  endtask

  // The two NRR slots of a bank mitigated its two hot rows, one each
  task automatic neighbor_expect_pair(int aggressor [2], int hot [2], string where);
    if (!(aggressor[0] == hot[0] && aggressor[1] == hot[1]) && !(aggressor[0] == hot[1] && aggressor[1] == hot[0]))
      check_fail($sformatf("%s: the NRR slots mitigated rows %0d and %0d, expected %0d and %0d", where, aggressor[0],
                           aggressor[1], hot[0], hot[1]));
  endtask

  // ==========================================================================
  // Drops: a held request and pending work, the first bank recorded, the
  // clear, and no drop in an idle bank
  // ==========================================================================
  task automatic test_nrr_drop();
    localparam int BANK   = 5;
    localparam int OTHER  = 9;
    localparam int COUNT  = 20;
    int        hot [2];
    int        aggressor [2];
    longint    start;
    int        length;
    bit [31:0] pending;
    bit [31:0] held;

    hot[0] = 200;
    hot[1] = 260;
    neighbor_setup(6);
    for (int row = 400; row <= 520; row += 40) begin
      u_array.preset_count(5'(BANK), 18'(row), COUNT);
      u_array.preset_count(5'(OTHER), 18'(row), COUNT);
    end

    // Two hot rows in bank 5: the first NRR is held, the second dropped
    foreach (hot[i]) neighbor_make_hot(BANK, hot[i], "bank 5");
    neighbor_request(BANK, 400, start);
    neighbor_expect_other(BANK, 400, start, start + neighbor_length, "first NRR of bank 5", aggressor[0]);
    neighbor_expect_status(32'(1) << BANK, 1'b0, 0, "first NRR of bank 5");
    neighbor_pending(pending);
    if (!pending[BANK]) check_fail($sformatf("MIT_PEND %h without bank 5 after one of two hot rows", pending));
    neighbor_request(BANK, 440, start);
    neighbor_expect_other(BANK, 440, start, start + neighbor_length, "second NRR of bank 5", aggressor[1]);
    neighbor_expect_pair(aggressor, hot, "bank 5");
    neighbor_expect_status(32'(1) << BANK, 1'b1, BANK, "drop in bank 5");

    // A drop in bank 9 leaves the first bank recorded
    neighbor_make_hot(OTHER, 200, "bank 9");
    neighbor_make_hot(OTHER, 260, "bank 9");
    neighbor_request(OTHER, 400, start);
    neighbor_expect_other(OTHER, 400, start, start + neighbor_length, "first NRR of bank 9", aggressor[0]);
    held = (32'(1) << BANK) | (32'(1) << OTHER);
    neighbor_expect_status(held, 1'b1, BANK, "held request in bank 9");
    neighbor_request(OTHER, 440, start);
    neighbor_expect_other(OTHER, 440, start, start + neighbor_length, "second NRR of bank 9", aggressor[1]);
    neighbor_expect_pair(aggressor, hot, "bank 9");
    neighbor_expect_status(held, 1'b1, BANK, "drop in bank 9 after one in bank 5");

    // The clear, then a new drop records the new bank
    neighbor_clear_drop();
    neighbor_expect_status(held, 1'b0, 0, "after the clear");
    neighbor_make_hot(OTHER, 320, "bank 9 again");
    neighbor_request(OTHER, 480, start);
    neighbor_expect_other(OTHER, 480, start, start + neighbor_length, "third NRR of bank 9", aggressor[0]);
    neighbor_expect_status(held, 1'b1, OTHER, "drop after the clear");

    // No drop without pending work: the idle bank runs its own row
    neighbor_end_episode("drops");
    neighbor_clear_drop();
    neighbor_request(BANK, 520, start);
    neighbor_expect_step(BANK, 520, start, start + neighbor_length, "NRR to an idle bank holding a request");
    neighbor_expect_field(BANK, 520, 1, "NRR to an idle bank holding a request");
    neighbor_expect_status(held, 1'b0, 0, "NRR to an idle bank holding a request");

    // The held requests run, the dropped rows never do
    neighbor_refresh(1'b0, BANK, start, length);
    neighbor_expect_within(BANK, 400, start, start + length, "REFAB, bank 5");
    neighbor_expect_within(OTHER, 400, start, start + length, "REFAB, bank 9");
    neighbor_expect_status('0, 1'b0, 0, "after the REFAB");
    neighbor_expect_count(BANK, 440, COUNT, "dropped row of bank 5");
    neighbor_expect_count(OTHER, 440, COUNT, "dropped row of bank 9");
    neighbor_expect_count(OTHER, 480, COUNT, "dropped row of bank 9 after the clear");
    $display("tb: drops in banks 5 and 9 reported, held rows ran in the REFAB, dropped rows never refreshed");
  endtask

  // ==========================================================================
  // NR-3: an RFM with a request held mitigates the highest table entry
  // ==========================================================================
  task automatic test_nrr_rfm_held();
    localparam int BANK    = 5;
    localparam int HOT     = 200;
    localparam int TRACKED = 300;
    localparam int HELD    = 500;
    localparam int COUNT   = 20;
    longint start;
    int     length;

    neighbor_setup(6);
    u_array.preset_count(5'(BANK), 18'(HELD), COUNT);

    // A tracked row below hot, then a hot row that the NRR slot mitigates
    u_array.preset_count(5'(BANK), 18'(TRACKED), NEIGHBOR_HOT - 7);
    hammer_row(BANK, TRACKED, 1);
    neighbor_make_hot(BANK, HOT, "NR-3");
    neighbor_request(BANK, HELD, start);
    neighbor_expect_step(BANK, HOT, start, start + neighbor_length, "NRR with pending work");
    neighbor_expect_status(32'(1) << BANK, 1'b0, 0, "NRR with pending work");
    neighbor_end_episode("NR-3");

    // The RFM takes the highest entry, and the request stays held
    neighbor_quiet();
    u_host.rfm(3'(BANK / 4), 2'(BANK % 4));
    start = u_host.last_cycle;
    while (cycle < start + UOD_TRFM_RST + 4) @(posedge clk);
    neighbor_expect_step(BANK, TRACKED, start, start + UOD_TRFM_RST, "RFM with a request held");
    neighbor_expect_count(BANK, TRACKED, 1, "RFM with a request held");
    neighbor_expect_count(BANK, HELD, COUNT, "held row after the RFM");
    neighbor_expect_status(32'(1) << BANK, 1'b0, 0, "after the RFM");

    // The held request is still there for the next REF slot
    neighbor_refresh(1'b0, BANK, start, length);
    neighbor_expect_within(BANK, HELD, start, start + length, "REFAB after the RFM");
    neighbor_expect_status('0, 1'b0, 0, "after the REFAB");
    $display("tb: NR-3: RFM mitigated the tracked row %0d with row %0d held", TRACKED, HELD);
  endtask

  // ==========================================================================
  // NR-4: a long NRR slot runs one step, and its hot victim waits
  // ==========================================================================
  task automatic test_nrr_wave_long();
    localparam int BANK   = 5;
    localparam int ROW    = 500;
    localparam int VICTIM = ROW + 1;
    localparam int LENGTH = 600;
    longint    start;
    longint    rise;
    bit [31:0] pending;

    neighbor_setup(6);
    neighbor_set_length(LENGTH);
    u_array.preset_count(5'(BANK), 18'(ROW), 10);
    u_array.preset_count(5'(BANK), 18'(VICTIM), NEIGHBOR_HOT - 1);
    neighbor_quiet();

    // The directed step makes the victim hot inside the slot
    u_host.nrr(3'(BANK / 4), 2'(BANK % 4), 17'(ROW));
    start = u_host.last_cycle;
    neighbor_slot_end[BANK] = start + LENGTH;
    rise = -1;
    while (cycle < start + LENGTH / 2) begin
      @(posedge clk);
      if (alert === 1'b1 && rise < 0) rise = cycle;
    end
    if (rise < 0) check_fail("no alert inside the NRR slot after the victim became hot");
    else rise = rise - start;
    neighbor_pending(pending);
    if (pending != 32'(1) << BANK) check_fail($sformatf("MIT_PEND %h inside the NRR slot, expected bank %0d", pending, BANK));
    while (cycle < start + LENGTH + 4) @(posedge clk);
    #0.2ns;

    // One step only: the victim's own victims wait, and the row stays at 1
    neighbor_expect_step(BANK, ROW, start, start + LENGTH, "long NRR slot");
    neighbor_expect_field(BANK, ROW, 1, "NRR row after its long slot");
    neighbor_expect_count(BANK, VICTIM, NEIGHBOR_HOT, "hot victim after the NRR slot");
    neighbor_expect_status('0, 1'b0, 0, "long NRR slot");
    neighbor_pending(pending);
    if (pending != 32'(1) << BANK) check_fail($sformatf("MIT_PEND %h after the NRR slot, expected bank %0d", pending, BANK));

    // A later RFM serves the victim
    u_host.rfm(3'(BANK / 4), 2'(BANK % 4));
    start = u_host.last_cycle;
    while (cycle < start + UOD_TRFM_RST + 4) @(posedge clk);
    neighbor_expect_step(BANK, VICTIM, start, start + UOD_TRFM_RST, "RFM after the long NRR slot");
    neighbor_expect_count(BANK, VICTIM, 1, "victim after its RFM");
    neighbor_end_episode("NR-4");
    $display("tb: NR-4: alert %0d cycles into the %0d-cycle NRR slot, victim %0d served by the next RFM", rise, LENGTH,
             VICTIM);
  endtask

  // ==========================================================================
  // T+8 under many-sided hammering with NRRs interleaved
  // ==========================================================================
  int neighbor_issued;
  int neighbor_ran;
  int neighbor_kept;
  int neighbor_dropped;
  int neighbor_released;

  // One NRR with its outcome judged from the pending work before it and the
  // holder of its bank
  task automatic neighbor_bound_request(int bank, int row);
    bit [31:0] pending;
    bit [31:0] held_before;
    bit [31:0] held_after;
    bit        dropped;
    int        drop_bank;
    int        aggressor;
    longint    start;
    string     where;

    neighbor_quiet();
    repeat (12) @(posedge clk);
    neighbor_pending(pending);
    neighbor_status(held_before, dropped, drop_bank);
    if (dropped) check_fail("MIT_STAT bit 1 set before an NRR");
    for (int b = 0; b < 32; b++)
      if (held_before[b] != (neighbor_held[b] >= 0))
        check_fail($sformatf("NRR_PEND %h, bank %0d expected %s", held_before, b, (neighbor_held[b] >= 0) ? "held" : "empty"));

    where = $sformatf("NRR %0d to bank %0d row %0d%s", neighbor_issued, bank, row,
                      pending[bank] ? " with pending work" : "");
    $display("tb: cycle %0d: %s", cycle, where);
    neighbor_request(bank, row, start);
    neighbor_issued++;
    neighbor_status(held_after, dropped, drop_bank);
    if (!pending[bank]) begin
      neighbor_expect_step(bank, row, start, start + neighbor_length, where);
      if (held_after != held_before || dropped)
        check_fail($sformatf("%s: no pending work, NRR_PEND %h -> %h, drop %0d", where, held_before, held_after, dropped));
      neighbor_ran++;
    end else begin
      neighbor_expect_other(bank, -1, start, start + neighbor_length, where, aggressor);
      if (!held_before[bank]) begin
        if (held_after != (held_before | (32'(1) << bank)) || dropped)
          check_fail($sformatf("%s: pending work, NRR_PEND %h -> %h, drop %0d, expected held", where, held_before, held_after,
                               dropped));
        neighbor_held[bank] = row;
        neighbor_kept++;
      end else begin
        if (held_after != held_before || !dropped || drop_bank != bank)
          check_fail($sformatf("%s: pending work and a request held, NRR_PEND %h -> %h, drop %0d bank %0d", where,
                               held_before, held_after, dropped, drop_bank));
        neighbor_dropped++;
        neighbor_clear_drop();
      end
    end
  endtask

  // A REFAB: every holder that reads empty after it ran its row in it
  task automatic neighbor_bound_refresh();
    longint    start;
    int        length;
    bit [31:0] held;
    bit        dropped;
    int        drop_bank;

    neighbor_refresh(1'b0, 0, start, length);
    neighbor_status(held, dropped, drop_bank);
    if (dropped) check_fail("MIT_STAT bit 1 set by a REFAB");
    for (int b = 0; b < 32; b++) begin
      if (held[b] && neighbor_held[b] < 0) check_fail($sformatf("NRR_PEND bit %0d set with no request held", b));
      if (!held[b] && neighbor_held[b] >= 0) begin
        neighbor_expect_within(b, neighbor_held[b], start, start + length,
                               $sformatf("REFAB releasing row %0d of bank %0d", neighbor_held[b], b));
        neighbor_held[b] = -1;
        neighbor_released++;
      end
    end
  endtask

  task automatic test_nrr_bound();
    localparam int SEEDS  = 4;
    localparam int ROUNDS = 12;
    int        seeds [32][SEEDS];
    int        bank;
    int        row;
    int        left;
    bit [31:0] pending;
    bit [31:0] full;
    int        count;
    bit [ 7:0] data;

    neighbor_setup(5);
    u_ref.viol_care = 6'h1F;
    u_host.backoff_enable = 1;
    neighbor_issued   = 0;
    neighbor_ran      = 0;
    neighbor_kept     = 0;
    neighbor_dropped  = 0;
    neighbor_released = 0;

    // Seeds three to six rows apart, each from 4 to 19 activations below hot
    // so that every bank has an episode early in the run, and their
    // neighbours at T-1 in every eighth bank
    for (int b = 0; b < 32; b++)
      for (int s = 0; s < SEEDS; s++) begin
        seeds[b][s] = (s == 0) ? 100 + 40 * (b % 8) + $urandom % 16 : seeds[b][s-1] + 3 + $urandom % 4;
        if (b % 8 == 1)
          for (int d = -2; d <= 2; d++)
            if (d != 0) u_array.preset_count(5'(b), 18'(seeds[b][s] + d), NEIGHBOR_THRESHOLD - 1);
        u_array.preset_count(5'(b), 18'(seeds[b][s]), NEIGHBOR_HOT - 4 - $urandom % 16);
      end

    for (int round = 0; round < ROUNDS; round++) begin
      for (int s = 0; s < SEEDS; s++) begin
        for (int b = 0; b < 32; b++) u_host.act(3'(b / 4), 2'(b % 4), 17'(seeds[b][s]));
        for (int b = 0; b < 32; b++) u_host.pre(3'(b / 4), 2'(b % 4));
      end

      // Every round sends one or two NRRs, naming a seed, a seed's neighbour
      // or any swept row. Half the rounds pick a bank with pending work when
      // there is one, preferring one that holds a request, which makes a
      // drop, and send it two.
      neighbor_quiet();
      neighbor_pending(pending);
      full = '0;
      for (int b = 0; b < 32; b++) full[b] = pending[b] && neighbor_held[b] >= 0;
      if (full != 0) pending = full;
      if (pending != 0 && $urandom % 2 == 0) begin
        do bank = $urandom % 32; while (!pending[bank]);
        count = 2;
      end else begin
        bank  = $urandom % 32;
        count = ($urandom % 3 == 0) ? 2 : 1;
      end
      for (int n = 0; n < count; n++) begin
        case ($urandom % 3)
          0:       row = seeds[bank][$urandom % SEEDS];
          1:       row = seeds[bank][$urandom % SEEDS] + (($urandom % 2) ? 1 : -2);
          default: row = 2 + $urandom % 508;
        endcase
        neighbor_bound_request(bank, row);
      end

      if (round % 6 == 5) neighbor_bound_refresh();
    end

    // End the episode, then REFABs until every holder is empty
    if (alert === 1'b1) u_host.service_alert();
    for (int i = 0; i < 8; i++) begin
      left = 0;
      for (int b = 0; b < 32; b++) if (neighbor_held[b] >= 0) left++;
      if (left == 0) break;
      neighbor_bound_refresh();
    end
    for (int b = 0; b < 32; b++)
      if (neighbor_held[b] >= 0) check_fail($sformatf("row %0d of bank %0d still held after eight REFABs", neighbor_held[b], b));

    $display("tb: %0d NRRs: %0d ran in their own slot, %0d held and %0d of them run by a REFAB, %0d dropped and reported",
             neighbor_issued, neighbor_ran, neighbor_kept, neighbor_released, neighbor_dropped);
    $display("tb: %0d alerts, %0d RFM, most back-off ACTs in one bank %0d", u_alert.rises, u_host.rfm_sent,
             u_alert.max_backoff);
    $display("tb: bound max %0d against T+8 = %0d", u_array.max_true_count, NEIGHBOR_THRESHOLD + 8);
    if (u_array.max_true_count > NEIGHBOR_THRESHOLD + 8)
      check_fail($sformatf("%0d activations before the victims' refresh, over T+8 = %0d", u_array.max_true_count,
                           NEIGHBOR_THRESHOLD + 8));
    if (u_array.max_true_count < NEIGHBOR_HOT) check_fail("no row reached the hot threshold");
    if (u_alert.rises == 0) check_fail("hammering never raised the alert");
    if (neighbor_ran == 0 || neighbor_kept == 0)
      check_fail($sformatf("%0d NRRs ran and %0d were held, expected some of each", neighbor_ran, neighbor_kept));
    if (neighbor_kept != neighbor_released)
      check_fail($sformatf("%0d requests held, %0d run by a REFAB", neighbor_kept, neighbor_released));
    u_host.regr(UOD_REG_MIT_STAT, data);
    if (data[UOD_MIT_STAT_OVF]) check_fail("aggressor table or pending list overflow");
    u_host.regr(UOD_REG_VIOL, data);
    if (data[UOD_VIOL_BACKOFF]) check_fail("back-off violation by a compliant host");
  endtask

  // ==========================================================================
  // ECS share with NRRs and held requests (+ref_kind=ab or sb)
  // ==========================================================================
  // Every REF slot covers the ECS bank, a REFSB by taking that bank's ba. In
  // the run with NRRs every slot follows an NRR that runs its own step in
  // another bank, and every other slot finds a request held in the ECS bank,
  // which goes first.
  typedef struct {
    int slots;
    int codewords;
    int contended;
    int contended_served;
    int free_unserved;
  } neighbor_share_t;

  task automatic neighbor_ecs_bank(output int bank);
    bit [31:0] position;
    u_host.regr_n(UOD_REG_ECS_POS, 4, position);
    bank = int'(position[10:6]);
  endtask

  // The held request in the ECS bank ran in the slot, before any ECS read of
  // that bank
  task automatic neighbor_held_first(int bank, int row, longint start, int length, int mark, string where);
    bit [4:0]  position_bank;
    bit [31:0] held;
    bit        dropped;
    int        drop_bank;
    longint    reset_act;
    neighbor_expect_within(bank, row, start, start + length, where);
    neighbor_status(held, dropped, drop_bank);
    if (held[bank]) check_fail($sformatf("%s: bank %0d still holds a request", where, bank));
    reset_act = -1;
    for (int i = 0; i < u_array.lane_b_cycle.size(); i++)
      if (u_array.lane_b_cycle[i] >= start && u_array.lane_b_bank[i] == 5'(bank) && u_array.lane_b_op[i] == UOD_AOP_ACT &&
          int'(u_array.lane_b_row[i]) == row)
        reset_act = u_array.lane_b_cycle[i];
    for (int i = mark; i < ecs_order.size(); i++) begin
      position_bank = ecs_order[i][10:6];
      if (position_bank == 5'(bank) && ecs_when[i] < reset_act)
        check_fail($sformatf("%s: ECS read of bank %0d in cycle %0d before the held step ended in cycle %0d", where,
                             bank, ecs_when[i], reset_act));
    end
  endtask

  task automatic neighbor_ecs_pass(bit same_bank, bit with_nrr, int max_slots, output neighbor_share_t share);
    int     initial_passes;
    int     passes;
    int     ecs_bank;
    int     other;
    int     mark;
    int     words;
    int     length;
    int     hot;
    int     row;
    bit     contend;
    longint start;
    string  where;

    share = '{0, 0, 0, 0, 0};
    ecs_read_passes(initial_passes);
    passes = initial_passes;
    while (passes == initial_passes && share.slots < max_slots) begin
      neighbor_quiet();
      neighbor_ecs_bank(ecs_bank);
      contend = with_nrr && share.slots % 2 == 1;
      where   = $sformatf("%s %0d%s", same_bank ? "REFSB" : "REFAB", share.slots, with_nrr ? " with NRRs" : "");

      // An NRR in an idle bank runs its own row, and one in the ECS bank with
      // pending work is held
      if (with_nrr) begin
        do other = $urandom % 32; while (other == ecs_bank);
        row = 100 + 8 * ($urandom % 16);
        neighbor_request(other, row, start);
        neighbor_expect_step(other, row, start, start + neighbor_length, {where, ", NRR to an idle bank"});
      end
      if (contend) begin
        hot = 40 + 8 * (share.contended % 4);
        row = 150 + 8 * (share.contended % 8);
        neighbor_make_hot(ecs_bank, hot, where);
        neighbor_request(ecs_bank, row, start);
        neighbor_expect_step(ecs_bank, hot, start, start + neighbor_length, {where, ", NRR with pending work"});
        neighbor_end_episode(where);
        neighbor_expect_status(32'(1) << ecs_bank, 1'b0, 0, {where, ", request held in the ECS bank"});
      end

      // The REF slot
      mark = ecs_order.size();
      neighbor_refresh(same_bank, ecs_bank, start, length);
      ecs_wait_slots();
      words = ecs_order.size() - mark;
      share.codewords += words;
      if (contend) begin
        share.contended++;
        if (words > 0) share.contended_served++;
        neighbor_held_first(ecs_bank, row, start, length, mark, where);
      end else if (words == 0) begin
        share.free_unserved++;
        check_fail($sformatf("%s: no ECS codeword in a slot covering ECS bank %0d with no held request", where,
                             ecs_bank));
      end
      share.slots++;
      ecs_read_passes(passes);
    end
    if (passes == initial_passes) check_fail($sformatf("no ECS pass end after %0d slots%s", share.slots,
                                                       with_nrr ? " with NRRs" : ""));
  endtask

  task automatic test_nrr_ecs_share();
    localparam int MAX_SLOTS = 200;
    bit              same_bank;
    neighbor_share_t base;
    neighbor_share_t mixed;
    string           kind;
    int              served;

    same_bank = neighbor_same_bank();
    kind      = same_bank ? "REFSB" : "REFAB";
    neighbor_setup(4);
    ecs_auto_setup(0, 1);
    ecs_watch_clear();

    neighbor_ecs_pass(same_bank, 1'b0, MAX_SLOTS, base);
    void'(ecs_check_visits(ecs_key(0, 0, 0), ecs_key(0, 31, 63), {kind, " pass without NRRs"}));
    ecs_watch_clear();
    neighbor_ecs_pass(same_bank, 1'b1, MAX_SLOTS, mixed);
    void'(ecs_check_visits(ecs_key(0, 0, 0), ecs_key(0, 31, 63), {kind, " pass with NRRs"}));

    served = mixed.slots - mixed.free_unserved - mixed.contended + mixed.contended_served;
    $display("tb: ECS share %s without NRRs: pass in %0d slots, %0d ECS reads in them, %0.1f per slot", kind,
             base.slots, base.codewords, real'(base.codewords) / real'(base.slots));
    $display("tb: ECS share %s with NRRs: pass in %0d slots, %0d ECS reads in them, %0.1f per slot", kind,
             mixed.slots, mixed.codewords, real'(mixed.codewords) / real'(mixed.slots));
    $display("tb: ECS share %s with NRRs: %0d of %0d slots had a request held in the ECS bank, ECS ran in %0d of them",
             kind, mixed.contended, mixed.slots, mixed.contended_served);
    $display("tb: ECS share %s with NRRs: ECS ran in %0d of %0d slots (at least one in four required)", kind, served,
             mixed.slots);
    if (mixed.contended == 0) check_fail("no slot found a request held in the ECS bank");
    if (4 * served < mixed.slots) check_fail("ECS ran in fewer than one in four slots with NRRs");
    if (ecs_errors != 0) check_fail($sformatf("%0d ECS watch errors", ecs_errors));
    u_host.regw(UOD_REG_ECS_CTL, {6'd0, UOD_ECS_OFF});
  endtask
