// ============================================================================
// uod_tests_nrr.sv : directed tests of neighbor refresh
// ============================================================================

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic string nrr_row_text(int prow);
    if (prow >= UOD_NUM_ROWS) return $sformatf("s%0d", prow - UOD_NUM_ROWS);
    return $sformatf("%0d", prow);
  endfunction

  function automatic string nrr_rows_text(int rows [$]);
    string text;
    text = "";
    foreach (rows[i]) text = {text, " ", nrr_row_text(rows[i])};
    return (rows.size() == 0) ? " none" : text;
  endfunction

  // Lane B ACTs of one directed step on prow: A-2, A-1, A+1, A+2 inside A's
  // region, then A
  function automatic void nrr_step_rows(bit [17:0] prow, int radius, output int rows [$]);
    bit [17:0] victim;
    rows.delete();
    for (int d = -radius; d <= radius; d++)
      if (d != 0 && u_array.neighbour(prow, d, victim)) rows.push_back(int'(victim));
    rows.push_back(int'(prow));
  endfunction

  function automatic int nrr_radius();
    return u_ref.reg_value(UOD_REG_MIT_CTL) & 1 ? 2 : 1;
  endfunction

  function automatic int nrr_length();
    return u_ref.slot_length(UOD_ROP_NRR);
  endfunction

  // Lane B ACTs of a bank in cycles first to last-1, exactly as expected
  task automatic nrr_expect_acts(int bank, longint first, longint last, int expected [$], string where);
    int seen [$];
    lane_b_acts(bank, first, last, seen);
    $display("tb: %s: lane B ACTs of bank %0d in cycles %0d to %0d:%s", where, bank, first, last - 1,
             nrr_rows_text(seen));
    if (seen != expected)
      check_fail($sformatf("%s: lane B ACTs of bank %0d were%s, expected%s", where, bank, nrr_rows_text(seen),
                           nrr_rows_text(expected)));
  endtask

  // Neither prow nor any row within radius 2 of it activated on lane B
  task automatic nrr_expect_untouched(int bank, bit [17:0] prow, longint first, longint last, string where);
    int seen [$];
    int near [$];
    nrr_step_rows(prow, 2, near);
    lane_b_acts(bank, first, last, seen);
    foreach (seen[i])
      foreach (near[j])
        if (seen[i] == near[j])
          check_fail($sformatf("%s: row %s of bank %0d activated on lane B near dropped row %s", where,
                               nrr_row_text(seen[i]), bank, nrr_row_text(int'(prow))));
  endtask

  task automatic nrr_expect_count(int bank, bit [17:0] prow, int expected, string where);
    int count;
    count = u_array.field_count(5'(bank), prow);
    $display("tb: %s: counter of bank %0d row %s is %0d", where, bank, nrr_row_text(int'(prow)), count);
    if (count != expected)
      check_fail($sformatf("%s: counter of bank %0d row %s is %0d, expected %0d", where, bank,
                           nrr_row_text(int'(prow)), count, expected));
  endtask

  // NRR_PEND, MIT_STAT bit 1 and NRR_DROP
  task automatic nrr_expect_regs(bit [31:0] pend, bit dropped, int drop_bank, string where);
    bit [31:0] pending;
    bit [7:0]  status;
    bit [7:0]  drop;
    u_host.regr_n(UOD_REG_NRR_PEND, 4, pending);
    u_host.regr(UOD_REG_MIT_STAT, status);
    u_host.regr(UOD_REG_NRR_DROP, drop);
    $display("tb: %s: NRR_PEND %h MIT_STAT %h NRR_DROP %h", where, pending, status, drop);
    if (pending != pend) check_fail($sformatf("%s: NRR_PEND %h, expected %h", where, pending, pend));
    if (status[UOD_MIT_STAT_NRR_DROP] != dropped)
      check_fail($sformatf("%s: MIT_STAT bit 1 is %0d, expected %0d", where, status[UOD_MIT_STAT_NRR_DROP], dropped));
    if (drop != (dropped ? 8'(drop_bank) : 8'd0))
      check_fail($sformatf("%s: NRR_DROP %h, expected %h", where, drop, dropped ? 8'(drop_bank) : 8'd0));
  endtask

  // VIOL after a single violation, its first-violation record, then cleared
  task automatic nrr_expect_viol(bit [5:0] flags, int cls, int bank, string where);
    bit [7:0] fclass;
    bit [7:0] fbank;
    check_viol(flags, where);
    u_host.regr(UOD_REG_VIOL_FCLASS, fclass);
    $display("tb: %s: VIOL_FCLASS %h", where, fclass);
    if (fclass != {5'b10000, 3'(cls)}) check_fail($sformatf("%s: VIOL_FCLASS %h, expected %h", where, fclass, {5'b10000, 3'(cls)}));
    // The bank of a REFSB, whose bank group is ignored, is not compared
    if (bank >= 0) begin
      u_host.regr(UOD_REG_VIOL_FBANK, fbank);
      $display("tb: %s: VIOL_FBANK %h", where, fbank);
      if (fbank != 8'(bank)) check_fail($sformatf("%s: VIOL_FBANK %h, expected %h", where, fbank, 8'(bank)));
    end
    clear_viol();
    repeat (4) @(posedge clk);
    #0.2ns;
  endtask

  task automatic nrr_issue(int bank, bit [16:0] row, output longint start);
    u_host.nrr(3'(bank / 4), 2'(bank % 4), row);
    start = u_host.last_cycle;
    if (!u_host.last_executed) check_fail($sformatf("NRR to bank %0d row %0d dropped in the model: %s", bank, row, u_host.last_note));
  endtask

  // An NRR on an idle bank runs the directed step on prow within its slot,
  // and the registers show no request held and no drop
  task automatic nrr_directed(int bank, bit [16:0] row, bit [17:0] prow, string where);
    longint start;
    int     expected [$];
    int     prior [$];
    nrr_step_rows(prow, nrr_radius(), expected);
    foreach (expected[i]) prior.push_back(u_array.field_count(5'(bank), 18'(expected[i])));
    nrr_issue(bank, row, start);
    goto_cycle(start + nrr_length() + 4);
    nrr_expect_acts(bank, start, start + nrr_length(), expected, where);
    nrr_expect_count(bank, prow, 1, where);
    for (int i = 0; i < expected.size() - 1; i++)
      if (prior[i] >= 0 && prior[i] < UOD_CNT_MAX && u_array.field_count(5'(bank), 18'(expected[i])) != prior[i] + 1)
        check_fail($sformatf("%s: victim %s counter %0d, expected %0d", where, nrr_row_text(expected[i]),
                             u_array.field_count(5'(bank), 18'(expected[i])), prior[i] + 1));
    nrr_expect_regs(32'd0, 1'b0, 0, where);
    if (alert !== 1'b0) check_fail($sformatf("%s: alert high after a directed step on rows below hot", where));
  endtask

  // A row one activation from hot, then the ACT that makes it hot
  task automatic nrr_make_hot(int bank, int row, int threshold);
    u_array.preset_count(5'(bank), 18'(row), threshold - 2 * nrr_radius() - 1);
    hammer_row(bank, row, 1);
    repeat (12) @(posedge clk);
    #0.2ns;
    if (alert !== 1'b1) check_fail($sformatf("no alert after row %0d of bank %0d became hot", row, bank));
  endtask

  // An NRR to a bank with pending work: a mitigation step of the hot row in
  // the slot, and the NRR's own row neither refreshed nor reset
  task automatic nrr_meets_pending(int bank, bit [16:0] row, int hot_row, string where);
    longint start;
    int     expected [$];
    nrr_step_rows(18'(hot_row), nrr_radius(), expected);
    nrr_issue(bank, row, start);
    goto_cycle(start + nrr_length() + 4);
    nrr_expect_acts(bank, start, start + nrr_length(), expected, where);
    nrr_expect_untouched(bank, u_ref.map_row(5'(bank), row), start, start + nrr_length(), where);
  endtask

  task automatic nrr_read_pend(output bit [31:0] pending);
    u_host.regr_n(UOD_REG_NRR_PEND, 4, pending);
  endtask

  // ==========================================================================
  // NRR on an idle bank, radius 1 and 2, and removal of the row's table entry
  // ==========================================================================
  task automatic test_nrr_idle();
    int        banks [2];
    int        rows  [2];
    int        others [2];
    int        expected [$];
    longint    start;

    banks  = '{5, 9};
    rows   = '{300, 400};
    others = '{600, 700};
    start_block(6);
    u_host.backoff_enable = 0;
    for (int pass = 0; pass < 2; pass++) begin
      string where;
      int    bank;
      bank  = banks[pass];
      where = $sformatf("radius %0d", pass + 1);
      u_host.regw(UOD_REG_MIT_CTL, 8'(pass));

      // Both rows tracked well below the proactive threshold, r the higher
      hammer_row(bank, rows[pass], 5);
      hammer_row(bank, others[pass], 3);
      repeat (20) @(posedge clk);
      #0.2ns;
      nrr_directed(bank, 17'(rows[pass]), 18'(rows[pass]), {where, " NRR"});

      // r's entry is gone, so the RFM takes the second row
      u_host.rfm(3'(bank / 4), 2'(bank % 4));
      start = u_host.last_cycle;
      goto_cycle(start + UOD_TRFM_RST + 4);
      nrr_step_rows(18'(others[pass]), pass + 1, expected);
      nrr_expect_acts(bank, start, start + UOD_TRFM_RST, expected, {where, " RFM after the NRR"});
      nrr_expect_count(bank, 18'(rows[pass]), 1, {where, " NRR row after the RFM"});
    end
    check_viol(6'h00, "NRRs on idle banks");
  endtask

  // ==========================================================================
  // Ends of the normal and spare regions
  // ==========================================================================
  task automatic test_nrr_region_ends();
    localparam int NORMAL_BANK = 16;
    localparam int SPARE_BANK  = 17;
    int        normal [4];
    bit [16:0] soft_rows [4];

    // Hard entries 0 and 1 from the fuses, soft entries 0 to 3 by repair
    u_fuse.preset(SPARE_BANK, 0, 1'b1, 17'h02000);
    u_fuse.preset(SPARE_BANK, 1, 1'b1, 17'h02001);
    start_block(6);
    for (int j = 0; j < UOD_NUM_SOFT; j++) begin
      soft_rows[j] = 17'h03000 + 17'(j);
      soft_repair(SPARE_BANK, soft_rows[j]);
    end
    check_reg(UOD_REG_RPR_SOFT, 8'h0F, 8'hFF, "four soft repairs");

    // The top rows lie outside the short sweep, so their fields are set
    for (int r = UOD_NUM_ROWS - 6; r < UOD_NUM_ROWS; r++) u_array.field_poke(5'(NORMAL_BANK), 18'(r), 12'd0);

    for (int pass = 0; pass < 2; pass++) begin
      string radius;
      u_host.regw(UOD_REG_MIT_CTL, 8'(1 - pass));
      radius = $sformatf("radius %0d", 2 - pass);
      normal = '{0, 1, UOD_NUM_ROWS - 2, UOD_NUM_ROWS - 1};
      foreach (normal[i])
        nrr_directed(NORMAL_BANK, 17'(normal[i]), 18'(normal[i]), $sformatf("%s normal row %0d", radius, normal[i]));
      nrr_directed(SPARE_BANK, 17'h02000, spare_row(0), {radius, " spare 0"});
      nrr_directed(SPARE_BANK, 17'h02001, spare_row(1), {radius, " spare 1"});
      nrr_directed(SPARE_BANK, soft_rows[2], spare_row(10), {radius, " spare 10"});
      nrr_directed(SPARE_BANK, soft_rows[3], spare_row(11), {radius, " spare 11"});
    end
    check_viol(6'h00, "NRRs at the region ends");
  endtask

  // A soft repair of row committed in cycle c and an NRR to it in cycle c+gap
  task automatic nrr_commit_race(int bank, bit [16:0] row, int gap, bit [17:0] prow, string where);
    longint commit;
    longint start;
    int     expected [$];
    u_host.regw(UOD_REG_RPR_BANK, 8'(bank));
    u_host.regw(UOD_REG_SPPR_ROW, row[7:0]);
    u_host.regw(UOD_REG_SPPR_ROW + 1, row[15:8]);
    commit = cycle + 4;
    fork
      begin
        goto_cycle(commit);
        u_host.regw(UOD_REG_SPPR_ROW + 2, {7'd0, row[16]});
      end
      early_row(UOD_ROP_NRR, bank, row, commit, gap);
    join
    start = u_host.last_cycle;
    $display("tb: %s: commit in cycle %0d, NRR in cycle %0d", where, u_host.reg_cycle, start);
    if (start != commit + gap || u_host.reg_cycle != commit)
      check_fail($sformatf("%s: commit in cycle %0d and NRR in cycle %0d, expected %0d and %0d", where,
                           u_host.reg_cycle, start, commit, commit + gap));
    goto_cycle(start + nrr_length() + 4);
    nrr_step_rows(prow, nrr_radius(), expected);
    nrr_expect_acts(bank, start, start + nrr_length(), expected, where);
    nrr_expect_count(bank, prow, 1, where);
    nrr_expect_regs(32'd0, 1'b0, 0, where);
  endtask

  // ==========================================================================
  // Soft- and hard-repaired rows, and a repair commit in the NRR's cycle
  // ==========================================================================
  task automatic test_nrr_repaired();
    localparam int        SOFT_BANK = 10;
    localparam int        HARD_BANK = 14;
    localparam int        SAME_BANK = 11;
    localparam int        NEXT_BANK = 12;
    localparam bit [16:0] SOFT_ROW  = 17'h1A2B3;
    localparam bit [16:0] HARD_ROW  = 17'h0C0DE;
    localparam bit [16:0] SAME_ROW  = 17'd500;
    localparam bit [16:0] NEXT_ROW  = 17'd520;

    for (int e = 0; e < 4; e++) u_fuse.preset(HARD_BANK, e, 1'b1, 17'h00100 + 17'(e));
    start_block(6);

    // The mission example: regw(SPPR_ROW, r), then NRR to r
    soft_repair(SOFT_BANK, SOFT_ROW);
    nrr_directed(SOFT_BANK, SOFT_ROW, spare_row(8), "soft-repaired row");
    nrr_expect_untouched(SOFT_BANK, {1'b0, SOFT_ROW}, 0, cycle, "soft-repaired row");

    hard_repair(HARD_BANK, HARD_ROW);
    check_reg(UOD_REG_RPR_HARD, 8'h1F, 8'hFF, "hard repair after four fused entries");
    nrr_directed(HARD_BANK, HARD_ROW, spare_row(4), "hard-repaired row");
    nrr_expect_untouched(HARD_BANK, {1'b0, HARD_ROW}, 0, cycle, "hard-repaired row");

    // Commit and NRR in one cycle: the NRR keeps the old physical row. One
    // cycle later it takes the spare.
    nrr_commit_race(SAME_BANK, SAME_ROW, 0, {1'b0, SAME_ROW}, "commit in the NRR's cycle");
    nrr_commit_race(NEXT_BANK, NEXT_ROW, 1, spare_row(8), "commit in the cycle before the NRR");
    check_viol(6'h00, "NRRs to repaired rows");
  endtask

  // ==========================================================================
  // A held request keeps its physical row across a repair (NR-2)
  // ==========================================================================
  task automatic test_nrr_repair_held();
    localparam int        THRESHOLD = 32;
    localparam int        BANK      = 5;
    localparam bit [16:0] ROW       = 17'd300;
    localparam int        HOT_ROW   = 600;
    bit [31:0] pending;
    longint    start;
    int        expected [$];
    int        length;

    start_block(6);
    set_threshold(THRESHOLD, 1'b1);
    u_host.backoff_enable = 0;
    nrr_make_hot(BANK, HOT_ROW, THRESHOLD);
    u_host.regr_n(UOD_REG_MIT_PEND, 4, pending);
    u_alert.pending_seen(pending);
    if (pending != 32'(1) << BANK) check_fail($sformatf("MIT_PEND %h, expected bank %0d alone", pending, BANK));

    // The NRR meets pending work and its row is held
    nrr_meets_pending(BANK, ROW, HOT_ROW, "NRR with pending work");
    nrr_expect_regs(32'(1) << BANK, 1'b0, 0, "NRR with pending work");

    // Repair after the NRR, then the episode ends
    soft_repair(BANK, ROW);
    if (alert === 1'b1) u_host.service_alert();
    nrr_expect_regs(32'(1) << BANK, 1'b0, 0, "held across the repair and the episode");

    // A held request is no pending work and does not hold the alert
    u_host.regr_n(UOD_REG_MIT_PEND, 4, pending);
    if (pending != 0 || alert !== 1'b0)
      check_fail($sformatf("MIT_PEND %h and alert %b with only a request held, expected 0 and 0", pending, alert));

    // The next REFAB runs the held step on the old physical row
    u_host.ref_ab();
    start  = u_host.last_cycle;
    length = u_ref.slot_length(UOD_ROP_REFAB);
    goto_cycle(start + length + 4);
    nrr_step_rows({1'b0, ROW}, nrr_radius(), expected);
    nrr_expect_acts(BANK, start, start + length, expected, "held step in the REFAB slot");
    nrr_expect_count(BANK, {1'b0, ROW}, 1, "held step in the REFAB slot");
    nrr_expect_regs(32'd0, 1'b0, 0, "after the held step");

    // A new NRR to the row reaches the spare
    nrr_directed(BANK, ROW, spare_row(8), "NRR after the repair");
    check_viol(6'h00, "held request across a repair");
  endtask

  // ==========================================================================
  // Dropped NRRs and the spacing flag
  // ==========================================================================
  task automatic test_nrr_errors();
    longint    start;
    longint    probe;
    longint    precharge;
    bit [7:0]  status;
    int        expected [$];
    int        length;

    // Init flag, during the fuse load and during the counter sweep
    apply_reset(8);
    @(negedge clk);
    u_host.regw(UOD_REG_REF_INIT, 8'h86);
    u_host.regw(UOD_REG_T_REFI, 8'hFF);
    u_host.regw(UOD_REG_T_REFI + 1, 8'hFF);
    while (!(fuse_load_req === 1'b1 && u_fuse.load_index > 100)) @(posedge clk);
    #0.2ns;
    u_host.nrr(3'd1, 2'd2, 17'd300);
    probe = u_host.last_cycle;
    if (u_host.last_executed) check_fail("NRR during the fuse load executed in the model");
    if (fuse_load_req !== 1'b1) check_fail("the fuse load ended before the probe");
    nrr_expect_viol(6'h08, UOD_VIOL_INIT, 6, "NRR during the fuse load");

    while (!(fuse_load_req === 1'b0 && u_array.first_refclr >= 0)) @(posedge clk);
    repeat (20) @(posedge clk);
    #0.2ns;
    u_host.nrr(3'd1, 2'd3, 17'd310);
    if (u_host.last_executed) check_fail("NRR during the counter sweep executed in the model");
    u_host.regr(UOD_REG_STATUS, status);
    if (status[UOD_STATUS_INIT_DONE]) check_fail("init done before the sweep probe, the probe proves nothing");
    nrr_expect_viol(6'h08, UOD_VIOL_INIT, 7, "NRR during the counter sweep");
    wait_init();
    nrr_expect_untouched(6, 18'd300, probe, cycle, "NRR during the fuse load");
    nrr_expect_untouched(7, 18'd310, probe, cycle, "NRR during the counter sweep");
    length = nrr_length();

    // State flag, bank open: no slot is opened, so the PRE after it runs
    u_host.act(3'd0, 2'd2, 17'd100);
    repeat (10) @(posedge clk);
    u_host.inject = 1;
    u_host.nrr(3'd0, 2'd2, 17'd200);
    u_host.inject = 0;
    start = u_host.last_cycle;
    if (u_host.last_executed) check_fail("NRR to an open bank executed in the model");
    nrr_expect_viol(6'h02, UOD_VIOL_STATE, 2, "NRR to an open bank");
    u_host.pre(3'd0, 2'd2);
    goto_cycle(start + length + 20);
    expected.delete();
    nrr_expect_acts(2, start, cycle, expected, "NRR to an open bank");
    nrr_expect_regs(32'd0, 1'b0, 0, "NRR to an open bank");

    // Slot flag, inside its bank's RFM slot
    u_host.rfm(3'd0, 2'd3);
    start = u_host.last_cycle;
    early_row(UOD_ROP_NRR, 3, 17'd220, start, 10);
    if (u_host.last_executed) check_fail("NRR inside an RFM slot executed in the model");
    nrr_expect_viol(6'h04, UOD_VIOL_SLOT, 3, "NRR inside its bank's RFM slot");
    early_row(UOD_ROP_ACT, 3, 17'd100, start, UOD_TRFM_RST);
    if (!u_host.last_executed) check_fail("ACT at the end of the RFM slot dropped in the model");
    u_host.pre(3'd0, 2'd3);
    goto_cycle(start + UOD_TRFM_RST + length);
    nrr_expect_untouched(3, 18'd220, start, cycle, "NRR inside its bank's RFM slot");

    // Slot flag, inside an earlier NRR slot of its bank
    nrr_issue(4, 17'd240, start);
    early_row(UOD_ROP_NRR, 4, 17'd260, start, 5);
    if (u_host.last_executed) check_fail("NRR inside an NRR slot executed in the model");
    nrr_expect_viol(6'h04, UOD_VIOL_SLOT, 4, "NRR inside an earlier NRR slot");
    goto_cycle(start + 2 * length);
    nrr_step_rows(18'd240, nrr_radius(), expected);
    nrr_expect_acts(4, start, cycle, expected, "NRR inside an earlier NRR slot");
    nrr_expect_regs(32'd0, 1'b0, 0, "NRR inside an earlier NRR slot");

    // One row command per cycle: REFSB, then an NRR of a covered bank, and
    // the reverse
    u_host.ref_sb(2'd2);
    start = u_host.last_cycle;
    early_row(UOD_ROP_NRR, 6, 17'd280, start, 3);
    if (u_host.last_executed) check_fail("NRR inside a REFSB slot executed in the model");
    nrr_expect_viol(6'h04, UOD_VIOL_SLOT, 6, "NRR inside a REFSB slot covering its bank");
    goto_cycle(start + u_ref.slot_length(UOD_ROP_REFSB) + 4);
    nrr_expect_untouched(6, 18'd280, start, cycle, "NRR inside a REFSB slot covering its bank");

    nrr_issue(10, 17'd290, start);
    early_row(UOD_ROP_REFSB, 2, 17'd0, start, 3);
    if (u_host.last_executed) check_fail("REFSB inside an NRR slot executed in the model");
    nrr_expect_viol(6'h04, UOD_VIOL_SLOT, -1, "REFSB covering a bank in an NRR slot");
    goto_cycle(start + length + 4);
    nrr_step_rows(18'd290, nrr_radius(), expected);
    nrr_expect_acts(10, start, start + length, expected, "REFSB covering a bank in an NRR slot");
    for (int g = 0; g < UOD_NUM_BG; g++)
      for (int i = 0; i < u_array.lane_b_cycle.size(); i++)
        if (u_array.lane_b_cycle[i] > start && u_array.lane_b_bank[i] == 5'(4 * g + 2) &&
            u_array.lane_b_op[i] == UOD_AOP_REF)
          check_fail($sformatf("bank %0d refreshed by a REFSB that was dropped", 4 * g + 2));

    // Spacing flag, earlier than tRP after PRE, still executed
    u_host.act(3'd2, 2'd0, 17'd100);
    u_host.pre(3'd2, 2'd0);
    precharge = u_host.last_cycle;
    early_row(UOD_ROP_NRR, 8, 17'd330, precharge, 3);
    start = u_host.last_cycle;
    if (!u_host.last_executed) check_fail("NRR after a short tRP dropped in the model");
    nrr_expect_viol(6'h01, UOD_VIOL_SPACING, 8, "NRR earlier than tRP after PRE");
    goto_cycle(start + length + 4);
    nrr_step_rows(18'd330, nrr_radius(), expected);
    nrr_expect_acts(8, start, start + length, expected, "NRR earlier than tRP after PRE");
    nrr_expect_count(8, 18'd330, 1, "NRR earlier than tRP after PRE");
  endtask

  // ==========================================================================
  // T_NRR, NRR_PEND, NRR_DROP and MIT_STAT bit 1
  // ==========================================================================
  // A host ACT to the bank one cycle before the slot ends is dropped, and one
  // at its end is accepted
  task automatic nrr_slot_edge(int bank, int length, string where);
    longint start;
    nrr_issue(bank, 17'd100, start);
    early_row(UOD_ROP_ACT, bank, 17'd50, start, length - 1);
    if (u_host.last_executed) check_fail($sformatf("%s: ACT at s+%0d executed in the model", where, length - 1));
    early_row(UOD_ROP_ACT, bank, 17'd50, start, length);
    if (!u_host.last_executed) check_fail($sformatf("%s: ACT at s+%0d dropped in the model", where, length));
    nrr_expect_viol(6'h04, UOD_VIOL_SLOT, bank, where);
    repeat (16) @(posedge clk);
    if (!u_array.bank_open[bank] || u_array.bank_row[bank] != 18'd50)
      check_fail($sformatf("%s: the ACT at s+%0d did not open row 50 of bank %0d", where, length, bank));
    u_host.pre(3'(bank / 4), 2'(bank % 4));
  endtask

  task automatic test_nrr_regs();
    localparam int THRESHOLD = 32;
    localparam int HELD_BANK = 13;
    localparam int DROP_BANK = 22;
    bit [31:0] value;
    bit [7:0]  data;
    longint    start;
    longint    written;

    start_block(6);

    // T_NRR reset, write, unused bits and floor
    u_host.regr_n(UOD_REG_T_NRR, 2, value);
    $display("tb: T_NRR after reset %0d", value);
    if (value != 32'(UOD_TNRR_RST)) check_fail($sformatf("T_NRR reads %0d after reset, expected %0d", value, UOD_TNRR_RST));
    u_host.regw_n(UOD_REG_T_NRR, 2, 32'hFFFF);
    u_host.regr_n(UOD_REG_T_NRR, 2, value);
    if (value != 32'h0FFF) check_fail($sformatf("T_NRR reads %h after writing FFFF, expected 0FFF", value));
    u_host.regw_n(UOD_REG_T_NRR, 2, 32'd200);
    u_host.regr_n(UOD_REG_T_NRR, 2, value);
    if (value != 32'd200) check_fail($sformatf("T_NRR reads %0d, expected 200", value));
    nrr_slot_edge(1, 200, "T_NRR 200");
    u_host.regw_n(UOD_REG_T_NRR, 2, 32'd50);
    u_host.regr_n(UOD_REG_T_NRR, 2, value);
    if (value != 32'd50) check_fail($sformatf("T_NRR reads %0d, expected 50", value));
    nrr_slot_edge(2, UOD_TNRR_MIN, "T_NRR 50 used as its floor");

    // A held request in bank 13, bit 5 of NRR_PEND's second byte
    set_threshold(THRESHOLD, 1'b1);
    u_host.backoff_enable = 0;
    nrr_expect_regs(32'd0, 1'b0, 0, "before any NRR with pending work");
    nrr_make_hot(HELD_BANK, 600, THRESHOLD);
    nrr_meets_pending(HELD_BANK, 17'd300, 600, "NRR with pending work in bank 13");
    nrr_expect_regs(32'(1) << HELD_BANK, 1'b0, 0, "held in bank 13");

    // The low byte latches the register, and the upper bytes read the latch
    u_host.regr(UOD_REG_NRR_PEND, data);
    if (alert === 1'b1) u_host.service_alert();
    u_host.ref_ab();
    start = u_host.last_cycle;
    goto_cycle(start + u_ref.slot_length(UOD_ROP_REFAB) + 4);
    u_host.regr(UOD_REG_NRR_PEND + 1, data);
    $display("tb: NRR_PEND byte 1 from the latch taken while held: %h", data);
    if (data != 8'h20) check_fail($sformatf("NRR_PEND byte 1 reads %h from the latch, expected 20", data));
    u_host.regr_n(UOD_REG_NRR_PEND, 4, value);
    if (value != 0) check_fail($sformatf("NRR_PEND reads %h after the held step, expected 0", value));

    // The reverse: latched while empty, read after a request is held
    u_host.regr(UOD_REG_NRR_PEND, data);
    nrr_make_hot(HELD_BANK, 640, THRESHOLD);
    nrr_meets_pending(HELD_BANK, 17'd320, 640, "second NRR with pending work in bank 13");
    u_host.regr(UOD_REG_NRR_PEND + 1, data);
    if (data != 8'h00) check_fail($sformatf("NRR_PEND byte 1 reads %h from the latch taken while empty, expected 00", data));
    nrr_expect_regs(32'(1) << HELD_BANK, 1'b0, 0, "held again in bank 13");
    if (alert === 1'b1) u_host.service_alert();

    // A drop: two hot rows, one NRR held, the next dropped
    nrr_make_hot(DROP_BANK, 500, THRESHOLD);
    nrr_make_hot(DROP_BANK, 700, THRESHOLD);
    nrr_issue(DROP_BANK, 17'd300, start);
    goto_cycle(start + nrr_length() + 4);
    nrr_expect_regs((32'(1) << HELD_BANK) | (32'(1) << DROP_BANK), 1'b0, 0, "first of two NRRs with two hot rows");
    nrr_issue(DROP_BANK, 17'd320, start);
    goto_cycle(start + nrr_length() + 4);
    nrr_expect_regs((32'(1) << HELD_BANK) | (32'(1) << DROP_BANK), 1'b1, DROP_BANK, "second of two NRRs, dropped");
    nrr_expect_untouched(DROP_BANK, 18'd320, start, cycle, "dropped NRR");

    // Writing 1 to bit 0 alone leaves bit 1 and NRR_DROP
    u_host.regw(UOD_REG_MIT_STAT, 8'h01);
    repeat (4) @(posedge clk);
    nrr_expect_regs((32'(1) << HELD_BANK) | (32'(1) << DROP_BANK), 1'b1, DROP_BANK, "MIT_STAT bit 0 written");

    // Write 1 to clear bit 1: clear from the third cycle after the write
    u_host.plan_write(UOD_REG_MIT_STAT, 8'h02);
    u_host.plan_idle(2);
    u_host.plan_read(UOD_REG_MIT_STAT);
    u_host.plan_read(UOD_REG_NRR_DROP);
    u_host.plan_run();
    written = u_host.burst_first;
    $display("tb: clear written in cycle %0d, MIT_STAT %h three cycles and NRR_DROP %h four cycles after", written,
             u_host.burst_data[3], u_host.burst_data[4]);
    if (u_host.burst_data[3][UOD_MIT_STAT_NRR_DROP]) check_fail("MIT_STAT bit 1 set in the third cycle after its clear");
    if (u_host.burst_data[4] != 8'd0) check_fail($sformatf("NRR_DROP %h after the clear, expected 0", u_host.burst_data[4]));
    nrr_expect_regs((32'(1) << HELD_BANK) | (32'(1) << DROP_BANK), 1'b0, 0, "after the clear");
    if (alert === 1'b1) u_host.service_alert();
  endtask

  // ==========================================================================
  // Reset with requests held and a directed step in progress
  // ==========================================================================
  localparam int NRR_INIT_FIRST = 6000;
  localparam int NRR_INIT_READS = 1500;

  // From the first cycle after reset ends: the short sweep and the longest
  // refresh interval written, the NRR registers read, then STATUS in every
  // cycle of a window. Returns the first cycle, from the end of reset, whose
  // STATUS read shows init done, and the NRR registers as read.
  task automatic nrr_init_window(output int offset, output bit [7:0] regs [$]);
    longint ends;
    ends = u_ref.accept_from;
    goto_cycle(ends);
    u_host.plan_write(UOD_REG_REF_INIT, 8'h86);
    u_host.plan_write(UOD_REG_T_REFI, 8'hFF);
    u_host.plan_write(UOD_REG_T_REFI + 1, 8'hFF);
    for (int i = 0; i < 4; i++) u_host.plan_read(UOD_REG_NRR_PEND + 8'(i));
    u_host.plan_read(UOD_REG_MIT_STAT);
    u_host.plan_read(UOD_REG_NRR_DROP);
    u_host.plan_read(UOD_REG_T_NRR);
    u_host.plan_read(UOD_REG_T_NRR + 1);
    u_host.plan_idle(NRR_INIT_FIRST - 11);
    for (int i = 0; i < NRR_INIT_READS; i++) u_host.plan_read(UOD_REG_STATUS);
    u_host.plan_run();
    if (u_host.burst_first != ends) check_fail($sformatf("register plan started in cycle %0d, expected %0d", u_host.burst_first, ends));
    regs.delete();
    for (int i = 3; i < 11; i++) regs.push_back(u_host.burst_data[i]);
    offset = -1;
    for (int i = 0; i < NRR_INIT_READS && offset < 0; i++)
      if (u_host.burst_data[NRR_INIT_FIRST + i][UOD_STATUS_INIT_DONE]) offset = NRR_INIT_FIRST + i;
    if (offset < 0) check_fail($sformatf("init done not seen between %0d and %0d cycles after reset", NRR_INIT_FIRST,
                                         NRR_INIT_FIRST + NRR_INIT_READS));
    if (offset == NRR_INIT_FIRST) check_fail("init done already at the start of the STATUS window");
  endtask

  // Row commands are accepted from here. STATUS bit 0 is compared from the
  // next cycle on, when a read shows the new state.
  task automatic nrr_model_init_done();
    u_ref.init_done = 1;
    u_ref.load_fuses();
    fork
      begin
        @(posedge clk);
        #0.2ns;
        u_ref.init_unknown = 0;
      end
    join_none
  endtask

  task automatic test_nrr_reset();
    localparam int THRESHOLD = 32;
    localparam int BANK_A    = 6;
    localparam int BANK_B    = 19;
    localparam int BANK_C    = 27;
    localparam int EARLY     = 11;
    localparam int LATE      = 12;
    int         status_first;
    int         accept;
    int         seen_first [2];
    bit [7:0]   regs [$];
    bit [31:0]  held;
    longint     start;
    longint     ends;
    longint     cut;
    longint     refab;
    int         rows [$];
    int         expected [$];
    int         length;
    bit [16:0]  held_rows [2];
    int         held_banks [2];
    int         near [$];
    int         acts_at_cut [2][$];

    // The fuse load runs without pauses, so that init takes the same time
    // after every reset
    u_fuse.pause_percent = 0;
    apply_reset(8);
    nrr_init_window(status_first, regs);
    nrr_model_init_done();

    // Row commands are accepted from the first cycle whose STATUS read shows
    // init done, and refused before it. ACTs after a second reset check it.
    accept = status_first;
    $display("tb: STATUS shows init done %0d cycles after reset ends, row commands accepted from %0d", status_first,
             accept);
    reset_org(1'b0, 8);
    ends = u_ref.accept_from;
    fork
      nrr_init_window(seen_first[0], regs);
      begin
        early_row(UOD_ROP_ACT, EARLY, 17'd400, ends, accept - 1);
        if (u_host.last_executed) check_fail("ACT before init done executed in the model");
        goto_cycle(ends + accept);
        nrr_model_init_done();
        early_row(UOD_ROP_ACT, LATE, 17'd420, ends, accept);
        if (!u_host.last_executed) check_fail("ACT at init done dropped in the model");
      end
    join
    if (u_array.bank_open[EARLY] || !u_array.bank_open[LATE] || u_array.bank_row[LATE] != 18'd420)
      check_fail($sformatf("ACTs a cycle before and in the cycle of init done: bank %0d open %0d, bank %0d open %0d",
                           EARLY, u_array.bank_open[EARLY], LATE, u_array.bank_open[LATE]));
    nrr_expect_viol(6'h08, UOD_VIOL_INIT, EARLY, "ACT a cycle before init done");
    u_host.pre(3'(LATE / 4), 2'(LATE % 4));

    // Two requests held (A and B), a drop in A, then a step in progress in C
    set_threshold(THRESHOLD, 1'b1);
    u_host.backoff_enable = 0;
    held_banks = '{BANK_A, BANK_B};
    held_rows  = '{17'd300, 17'd340};
    nrr_make_hot(BANK_A, 500, THRESHOLD);
    nrr_make_hot(BANK_A, 700, THRESHOLD);
    nrr_make_hot(BANK_B, 600, THRESHOLD);
    for (int i = 0; i < 2; i++) begin
      nrr_issue(held_banks[i], held_rows[i], start);
      goto_cycle(start + nrr_length() + 4);
    end
    nrr_issue(BANK_A, 17'd320, start);
    goto_cycle(start + nrr_length() + 4);
    held = (32'(1) << BANK_A) | (32'(1) << BANK_B);
    nrr_expect_regs(held, 1'b1, BANK_A, "before the reset");
    if (alert === 1'b1) u_host.service_alert();
    u_host.regw_n(UOD_REG_T_NRR, 2, 32'd200);
    u_host.act(3'd0, 2'd1, 17'd50);
    nrr_issue(BANK_C, 17'd360, start);
    goto_cycle(start + 30);
    lane_b_acts(BANK_C, start, cycle, rows);
    if (rows.size() == 0) check_fail("no directed step in progress in bank C when the reset was applied");
    cut = cycle;
    foreach (held_banks[i]) begin
      nrr_step_rows({1'b0, held_rows[i]}, 2, near);
      foreach (near[j]) acts_at_cut[i].push_back(u_array.act_count(5'(held_banks[i]), 18'(near[j])));
    end
    reset_org(1'b0, 8);
    u_alert.threshold        = UOD_MIT_THR_RST;
    u_array.hammer_check     = 0;
    u_host.backoff_enable    = 1;
    ends = u_ref.accept_from;

    // NRRs in the first cycle after reset, one cycle before init done and in
    // the cycle of init done
    fork
      nrr_init_window(seen_first[1], regs);
      begin
        early_row(UOD_ROP_NRR, EARLY, 17'd400, ends, 0);
        if (u_host.last_cycle != ends) check_fail($sformatf("first NRR in cycle %0d, expected %0d", u_host.last_cycle, ends));
        if (u_host.last_executed) check_fail("NRR in the first cycle after reset executed in the model");
        early_row(UOD_ROP_NRR, LATE, 17'd420, ends, accept - 1);
        if (u_host.last_executed) check_fail("NRR before init done executed in the model");
        goto_cycle(ends + accept);
        nrr_model_init_done();
        early_row(UOD_ROP_NRR, LATE, 17'd440, ends, accept);
        start = u_host.last_cycle;
        if (start != ends + accept) check_fail($sformatf("NRR at init done in cycle %0d, expected %0d", start, ends + accept));
        if (!u_host.last_executed) check_fail("NRR in the cycle of init done dropped in the model");
      end
    join
    $display("tb: STATUS shows init done %0d, %0d and %0d cycles after the three resets end", status_first,
             seen_first[0], seen_first[1]);
    if (seen_first[0] != status_first || seen_first[1] != status_first)
      check_fail("init done took a different time after another reset");
    $display("tb: after reset NRR_PEND %h%h%h%h MIT_STAT %h NRR_DROP %h T_NRR %0d", regs[3], regs[2], regs[1], regs[0],
             regs[4], regs[5], {regs[7], regs[6]});
    if ({regs[3], regs[2], regs[1], regs[0]} != 0) check_fail("NRR_PEND not 0 after reset");
    if (regs[4] != 0) check_fail($sformatf("MIT_STAT %h after reset, expected 0", regs[4]));
    if (regs[5] != 0) check_fail($sformatf("NRR_DROP %h after reset, expected 0", regs[5]));
    if ({regs[7], regs[6]} != 16'(UOD_TNRR_RST)) check_fail($sformatf("T_NRR %0d after reset, expected %0d", {regs[7], regs[6]}, UOD_TNRR_RST));

    // The STATUS window outlasts the slot
    length = nrr_length();
    if (cycle < start + length + 4) goto_cycle(start + length + 4);
    nrr_step_rows(18'd440, nrr_radius(), expected);
    nrr_expect_acts(LATE, start, start + length, expected, "NRR in the cycle of init done");
    nrr_expect_count(LATE, 18'd440, 1, "NRR in the cycle of init done");
    nrr_expect_untouched(LATE, 18'd420, ends, cycle, "NRR one cycle before init done");
    nrr_expect_untouched(EARLY, 18'd400, ends, cycle, "NRR in the first cycle after reset");
    nrr_expect_viol(6'h08, UOD_VIOL_INIT, EARLY, "NRRs before init done");
    nrr_expect_regs(32'd0, 1'b0, 0, "after reset and init");

    // No REF slot runs the requests held before the reset
    u_host.ref_ab();
    refab = u_host.last_cycle;
    goto_cycle(refab + u_ref.slot_length(UOD_ROP_REFAB) + 4);
    expected.delete();
    foreach (held_banks[i]) begin
      nrr_expect_acts(held_banks[i], cut, cycle, expected, "REFAB after the reset");
      nrr_step_rows({1'b0, held_rows[i]}, 2, near);
      foreach (near[j])
        if (u_array.act_count(5'(held_banks[i]), 18'(near[j])) != acts_at_cut[i][j])
          check_fail($sformatf("row %0d of bank %0d activated %0d times after the reset, near the request held before it",
                               near[j], held_banks[i], u_array.act_count(5'(held_banks[i]), 18'(near[j])) - acts_at_cut[i][j]));
    end
    nrr_expect_acts(BANK_C, ends, cycle, expected, "bank C after the reset");
    nrr_expect_regs(32'd0, 1'b0, 0, "after the REFAB");
  endtask

  // ==========================================================================
  // An NRR slot whose step another slot's step keeps off lane B
  // ==========================================================================
  // With T_NRR at its floor and the step of an RFM slot running, the NRR
  // slot may end before its own step could start (interface specification,
  // section 16.3). The row must then be held, not lost: either its victims
  // are refreshed inside the slot and nothing is held, or no row of the bank
  // is activated, the holder shows the bank and the next REFAB runs the row.
  task automatic test_nrr_slot_closed();
    localparam int RFM_BANK = 2;
    localparam int NRR_BANK = 3;
    localparam int RFM_ROW  = 800;
    localparam int NRR_ROW  = 900;
    int        expected [$];
    int        seen [$];
    bit [31:0] pending;
    longint    start;

    start_block(6);
    u_host.backoff_enable = 0;
    hammer_row(RFM_BANK, RFM_ROW, 3);
    repeat (20) @(posedge clk);
    #0.2ns;

    u_host.rfm(3'(RFM_BANK / 4), 2'(RFM_BANK % 4));
    nrr_issue(NRR_BANK, 17'(NRR_ROW), start);
    goto_cycle(start + nrr_length() + 4);
    nrr_step_rows(18'(NRR_ROW), nrr_radius(), expected);
    lane_b_acts(NRR_BANK, start, start + nrr_length(), seen);
    nrr_read_pend(pending);
    $display("tb: NRR beside an RFM step: lane B ACTs of bank %0d in its slot:%s, NRR_PEND %h", NRR_BANK,
             nrr_rows_text(seen), pending);

    if (seen.size() == 0) begin
      if (pending != (32'd1 << NRR_BANK))
        check_fail($sformatf("NRR slot ended without a step: NRR_PEND %h, expected %h", pending,
                             32'd1 << NRR_BANK));
      u_host.ref_ab();
      start = u_host.last_cycle;
      goto_cycle(start + u_ref.slot_length(UOD_ROP_REFAB) + 4);
      nrr_expect_acts(NRR_BANK, start, start + u_ref.slot_length(UOD_ROP_REFAB), expected,
                      "REFAB after an NRR slot without a step");
    end else if (seen != expected) begin
      check_fail($sformatf("NRR beside an RFM step: lane B ACTs of bank %0d were%s, expected%s", NRR_BANK,
                           nrr_rows_text(seen), nrr_rows_text(expected)));
    end
    nrr_expect_count(NRR_BANK, 18'(NRR_ROW), 1, "NRR row after its step");
    nrr_expect_regs(32'd0, 1'b0, 0, "NRR beside an RFM step, at the end");
    check_viol(6'h00, "NRR beside an RFM step");
  endtask
