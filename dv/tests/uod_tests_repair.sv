// ============================================================================
// uod_tests_repair.sv : soft and hard row repair
// ============================================================================

  function automatic bit [17:0] spare_row(int index);
    return {1'b1, 13'd0, 4'(index)};
  endfunction

  task automatic settle_repair();
    repeat (8) @(posedge clk);
    #0.2ns;
  endtask

  task automatic soft_repair(int bank, bit [16:0] row);
    u_host.regw(UOD_REG_RPR_BANK, 8'(bank));
    u_host.regw_n(UOD_REG_SPPR_ROW, 3, {15'd0, row});
    settle_repair();
  endtask

  // Start a hard repair and wait for its acknowledge
  task automatic hard_repair(int bank, bit [16:0] row);
    longint start;
    u_host.regw(UOD_REG_RPR_BANK, 8'(bank));
    u_host.regw_n(UOD_REG_HPPR_ROW, 3, {15'd0, row});
    start = cycle;
    while (fuse_prog_ack !== 1'b1 && cycle - start < 2000) @(posedge clk);
    if (fuse_prog_ack !== 1'b1) check_fail($sformatf("hard repair of bank %0d row %h never acknowledged", bank, row));
    settle_repair();
  endtask

  // The model takes a soft request that the specification refuses (during
  // the fuse load or a program), so its mirror is put back by hand
  task automatic refused_soft_in_model(int bank);
    for (int j = 0; j < UOD_NUM_SOFT; j++) u_ref.soft_valid[bank][j] = 0;
    u_ref.value[UOD_REG_RPR_STAT][UOD_RPR_STAT_ERR] = 1'b1;
  endtask

  task automatic check_reg(bit [7:0] addr, bit [7:0] expected, bit [7:0] care, string where);
    bit [7:0] data;
    u_host.regr(addr, data);
    if (((data ^ expected) & care) != 0) check_fail($sformatf("%s: register %h reads %h, expected %h", where, addr, data, expected));
  endtask

  // ACT, then the physical row that lane A opened must be the expected one
  task automatic act_expect(int bank, bit [16:0] row, bit [17:0] prow, string where);
    u_host.act(3'(bank / 4), 2'(bank % 4), row);
    u_host.drain();
    if (!u_array.bank_open[bank] || u_array.bank_row[bank] != prow)
      check_fail($sformatf("%s: ACT of bank %0d row %h opened physical row %h, expected %h", where, bank, row,
             u_array.bank_row[bank], prow));
  endtask

  task automatic hammer(int bank, bit [16:0] row, int count);
    for (int a = 0; a < count; a++) begin
      u_host.act(3'(bank / 4), 2'(bank % 4), row);
      repeat (13) @(posedge clk);
      #0.2ns;
      u_host.pre(3'(bank / 4), 2'(bank % 4));
    end
  endtask

  // RFM to a bank whose highest entry is prow, then exactly the expected
  // victims in its region and the counter reset at prow. The slot may run
  // further steps for lower entries after that reset, which are not checked
  // here.
  task automatic rfm_expect(int bank, bit [17:0] prow, int victims [$], string where);
    longint    rfm_cycle;
    int        seen [$];
    bit        reset_seen;
    bit [31:0] pending;

    u_host.regr_n(UOD_REG_MIT_PEND, 4, pending);
    if (pending != 32'(1) << bank) check_fail($sformatf("%s: MIT_PEND %h, expected bank %0d alone", where, pending, bank));
    rfm_cycle = cycle;
    u_host.rfm(3'(bank / 4), 2'(bank % 4));
    repeat (UOD_TRFM_RST + 20) @(posedge clk);
    #0.2ns;
    reset_seen = 0;
    for (int i = 0; i < u_array.lane_b_cycle.size(); i++) begin
      if (u_array.lane_b_cycle[i] < rfm_cycle || u_array.lane_b_op[i] != UOD_AOP_ACT) continue;
      if (u_array.lane_b_bank[i] != bank) begin
        check_fail($sformatf("%s: lane B ACT in bank %0d during an RFM of bank %0d", where, u_array.lane_b_bank[i], bank));
        continue;
      end
      if (reset_seen) continue;
      if (u_array.lane_b_row[i] == prow) reset_seen = 1;
      else begin
        if (!u_array.lane_b_row[i][UOD_PROW_SPARE])
          check_fail($sformatf("%s: victim refresh of normal row %h for a spare aggressor", where, u_array.lane_b_row[i]));
        seen.push_back(u_array.lane_b_row[i][3:0]);
      end
    end
    seen.sort();
    victims.sort();
    if (seen != victims) begin
      string text;
      text = "";
      foreach (seen[i]) text = {text, $sformatf(" %0d", seen[i])};
      check_fail($sformatf("%s: spare victims refreshed:%s, expected %0d of them around spare %0d", where, text,
             victims.size(), prow[3:0]));
    end
    if (!reset_seen) check_fail($sformatf("%s: counter of spare %0d not reset", where, prow[3:0]));
    if (u_array.field_peek(5'(bank), prow) != u_array.make_field(1))
      check_fail($sformatf("%s: spare %0d counter field %h after mitigation, expected count 1", where, prow[3:0],
             u_array.field_peek(5'(bank), prow)));
    while (alert === 1'b1 && cycle - rfm_cycle < 2000) @(posedge clk);
    if (alert === 1'b1) check_fail($sformatf("%s: alert still high after the RFM", where));
  endtask

  // --------------------------------------------------------------------------
  // Soft repair, data on the spare and neighbour refresh at the spare (the
  // requirement's example)
  // --------------------------------------------------------------------------
  task automatic test_repair_soft_example();
    localparam int        BANK      = 13;
    localparam bit [16:0] ROW       = 17'h12345;
    localparam int        THRESHOLD = 24;
    bit [127:0] data [4];
    bit [127:0] value;
    bit         corr;
    bit         ue;
    int         victims [$];

    start_block(2);
    soft_repair(BANK, ROW);
    check_reg(UOD_REG_RPR_SOFT, 8'h01, 8'hFF, "after one soft repair");
    check_reg(UOD_REG_RPR_STAT, 8'h04, 8'h07, "after one soft repair");

    // Data written to the row lands on spare 8 and reads back from it
    act_expect(BANK, ROW, spare_row(8), "soft repair");
    for (int c = 0; c < 4; c++) begin
      data[c] = random_data();
      u_host.wr(3'(BANK / 4), 2'(BANK % 4), 6'(c), data[c]);
    end
    u_host.drain();
    for (int c = 0; c < 4; c++) begin
      u_host.rd_wait(3'(BANK / 4), 2'(BANK % 4), 6'(c), value, corr, ue);
      if (value != data[c] || corr || ue) check_fail($sformatf("read of repaired row col %0d %h, expected %h", c, value, data[c]));
      if (u_array.peek(5'(BANK), spare_row(8), 6'(c)) != u_ref.encode(data[c]))
        check_fail($sformatf("spare 8 col %0d does not hold the written codeword", c));
      if (u_array.peek(5'(BANK), {1'b0, ROW}, 6'(c)) != 0)
        check_fail($sformatf("the repaired physical row was written at col %0d", c));
    end
    u_host.pre(3'(BANK / 4), 2'(BANK % 4));

    // Hammered to T, the aggressor is mitigated at spare 8
    set_threshold(THRESHOLD, 1'b1);
    u_host.backoff_enable = 0;
    hammer(BANK, ROW, THRESHOLD);
    repeat (20) @(posedge clk);
    if (alert !== 1'b1) check_fail($sformatf("no alert after %0d ACTs of a repaired row at T %0d", THRESHOLD, THRESHOLD));
    victims = '{6, 7, 9, 10};
    rfm_expect(BANK, spare_row(8), victims, "aggressor on spare 8");
  endtask

  // --------------------------------------------------------------------------
  // Aggressors on spare rows at both ends of the spare region
  // --------------------------------------------------------------------------
  task automatic test_repair_spare_aggressor();
    localparam int THRESHOLD = 20;
    bit [16:0] rows [4];
    int        victims [$];

    start_block(2);
    for (int j = 0; j < 4; j++) begin
      rows[j] = 17'(1000 + 37 * j);
      soft_repair(6, rows[j]);
    end
    hard_repair(6, 17'd2000);
    check_reg(UOD_REG_RPR_SOFT, 8'h0F, 8'hFF, "four soft repairs");
    check_reg(UOD_REG_RPR_HARD, 8'h01, 8'hFF, "one hard repair");
    set_threshold(THRESHOLD, 1'b1);
    u_host.backoff_enable = 0;

    // Spare 11, the last spare: no neighbour past it
    hammer(6, rows[3], THRESHOLD);
    repeat (20) @(posedge clk);
    victims = '{9, 10};
    rfm_expect(6, spare_row(11), victims, "aggressor on spare 11");

    // Spare 0, the first spare, radius 1
    u_host.regw(UOD_REG_MIT_CTL, 8'h00);
    u_array.hammer_radius = 1;
    hammer(6, 17'd2000, THRESHOLD);
    repeat (20) @(posedge clk);
    victims = '{1};
    rfm_expect(6, spare_row(0), victims, "aggressor on spare 0");
  endtask

  // --------------------------------------------------------------------------
  // Hard repair through the program handshake, kept across a reset
  // --------------------------------------------------------------------------
  task automatic test_repair_hard();
    localparam int        BANK = 20;
    localparam bit [16:0] ROW  = 17'h0ABCD;
    bit [127:0] data;
    bit [127:0] value;
    bit [7:0]   status;
    bit         corr;
    bit         ue;
    longint     start;

    start_block(2);
    u_fuse.prog_delay = 60;
    u_host.regw(UOD_REG_RPR_BANK, 8'(BANK));
    u_host.regw_n(UOD_REG_HPPR_ROW, 3, {15'd0, ROW});
    start = cycle;
    while (fuse_prog_req !== 1'b1 && cycle - start < 200) @(posedge clk);
    #0.2ns;
    if (fuse_prog_req !== 1'b1) check_fail("no fuse program request after HPPR_ROW");
    else if (fuse_prog_bank != BANK || fuse_prog_entry != 0 || fuse_prog_row != ROW)
      check_fail($sformatf("fuse program of bank %0d entry %0d row %h, expected bank %0d entry 0 row %h", fuse_prog_bank,
             fuse_prog_entry, fuse_prog_row, BANK, ROW));
    check_reg(UOD_REG_RPR_STAT, 8'h05, 8'h07, "during the program");
    u_host.regr(UOD_REG_STATUS, status);
    if (!status[UOD_STATUS_RPR_BUSY]) check_fail("STATUS shows no repair busy during the program");
    while (fuse_prog_ack !== 1'b1 && cycle - start < 2000) @(posedge clk);
    @(posedge clk);
    #0.2ns;
    if (fuse_prog_req !== 1'b0) check_fail("fuse program request still high after the acknowledge");
    settle_repair();
    check_reg(UOD_REG_RPR_STAT, 8'h04, 8'h07, "after the acknowledge");
    check_reg(UOD_REG_RPR_HARD, 8'h01, 8'hFF, "after the acknowledge");

    // The spare opens, and its data outlives a reset
    act_expect(BANK, ROW, spare_row(0), "hard repair");
    data = random_data();
    u_host.wr(3'(BANK / 4), 2'(BANK % 4), 6'd5, data);
    u_host.drain();
    u_host.pre(3'(BANK / 4), 2'(BANK % 4));
    start_block(2);
    if (!u_fuse.entry_valid[BANK][0] || u_fuse.entry_row[BANK][0] != ROW) check_fail("fuse entry not programmed");
    u_host.regw(UOD_REG_RPR_BANK, 8'(BANK));
    settle_repair();
    check_reg(UOD_REG_RPR_HARD, 8'h01, 8'hFF, "after the fuse load");
    act_expect(BANK, ROW, spare_row(0), "hard repair after reset and fuse load");
    u_host.rd_wait(3'(BANK / 4), 2'(BANK % 4), 6'd5, value, corr, ue);
    if (value != data || corr || ue) check_fail($sformatf("spare 0 read %h after reset, expected %h", value, data));
    u_host.pre(3'(BANK / 4), 2'(BANK % 4));

    // Repaired again, the row moves to the newer entry
    hard_repair(BANK, ROW);
    check_reg(UOD_REG_RPR_HARD, 8'h03, 8'hFF, "second hard repair of the row");
    act_expect(BANK, ROW, spare_row(1), "second hard repair of the row");
    u_host.pre(3'(BANK / 4), 2'(BANK % 4));

    // A reset during a program leaves the entry unprogrammed
    u_host.regw_n(UOD_REG_HPPR_ROW, 3, 32'h00777);
    start = cycle;
    while (fuse_prog_req !== 1'b1 && cycle - start < 200) @(posedge clk);
    repeat (10) @(posedge clk);
    start_block(2);
    if (u_fuse.entry_valid[BANK][2]) check_fail("hard entry programmed although a reset withdrew the request");
    check_reg(UOD_REG_RPR_BANK, 8'h00, 8'hFF, "after reset");
    u_host.regw(UOD_REG_RPR_BANK, 8'(BANK));
    settle_repair();
    check_reg(UOD_REG_RPR_HARD, 8'h03, 8'hFF, "after a reset during a program");
    act_expect(BANK, 17'h00777, {1'b0, 17'h00777}, "row whose program a reset withdrew");
    u_host.pre(3'(BANK / 4), 2'(BANK % 4));
  endtask

  // --------------------------------------------------------------------------
  // Full soft and hard tables, priorities and the soft clear
  // --------------------------------------------------------------------------
  task automatic test_repair_full_tables();
    bit [16:0] soft_rows [4];
    int        programs;

    start_block(2);
    u_fuse.prog_delay = 5;
    for (int j = 0; j < 4; j++) begin
      soft_rows[j] = 17'(300 + j);
      soft_repair(7, soft_rows[j]);
    end
    check_reg(UOD_REG_RPR_SOFT, 8'h0F, 8'hFF, "four soft repairs");
    check_reg(UOD_REG_RPR_STAT, 8'h04, 8'h07, "four soft repairs");
    soft_repair(7, 17'd400);
    check_reg(UOD_REG_RPR_STAT, 8'h06, 8'h07, "fifth soft repair");
    check_reg(UOD_REG_RPR_SOFT, 8'h0F, 8'hFF, "fifth soft repair");
    act_expect(7, 17'd400, {1'b0, 17'd400}, "row of the refused soft repair");
    u_host.pre(3'd1, 2'd3);
    for (int j = 0; j < 4; j++) begin
      act_expect(7, soft_rows[j], spare_row(8 + j), "full soft table");
      u_host.pre(3'd1, 2'd3);
    end
    u_host.regw(UOD_REG_RPR_STAT, 8'h02);
    settle_repair();
    check_reg(UOD_REG_RPR_STAT, 8'h04, 8'h07, "error cleared");

    // Clear, then new soft entries from entry 0
    u_host.regw(UOD_REG_RPR_CMD, 8'h01);
    settle_repair();
    check_reg(UOD_REG_RPR_SOFT, 8'h00, 8'hFF, "soft clear");
    act_expect(7, soft_rows[0], {1'b0, soft_rows[0]}, "after the soft clear");
    u_host.pre(3'd1, 2'd3);
    soft_repair(7, soft_rows[2]);
    soft_repair(7, soft_rows[1]);
    act_expect(7, soft_rows[1], spare_row(9), "second entry after the clear");
    u_host.pre(3'd1, 2'd3);

    // Eight hard repairs, the ninth refused without a program
    for (int e = 0; e < 8; e++) hard_repair(9, 17'(500 + e));
    check_reg(UOD_REG_RPR_HARD, 8'hFF, 8'hFF, "eight hard repairs");
    programs = u_fuse.programs;
    u_host.regw_n(UOD_REG_HPPR_ROW, 3, 32'd600);
    repeat (100) begin
      @(posedge clk);
      if (fuse_prog_req !== 1'b0) check_fail("fuse program requested for a full hard table");
    end
    if (u_fuse.programs != programs) check_fail("a full hard table was programmed");
    check_reg(UOD_REG_RPR_STAT, 8'h06, 8'h07, "ninth hard repair");
    act_expect(9, 17'd600, {1'b0, 17'd600}, "row of the refused hard repair");
    u_host.pre(3'd2, 2'd1);
    for (int e = 0; e < 8; e++) begin
      act_expect(9, 17'(500 + e), spare_row(e), "full hard table");
      u_host.pre(3'd2, 2'd1);
    end

    // A soft entry wins over a hard one for the same row
    soft_repair(9, 17'd503);
    act_expect(9, 17'd503, spare_row(8), "soft over hard");
    u_host.pre(3'd2, 2'd1);
  endtask

  // --------------------------------------------------------------------------
  // Requests during the fuse load and during a program
  // --------------------------------------------------------------------------
  task automatic test_repair_refused();
    bit [7:0] data;
    longint   start;

    apply_reset(8);
    @(negedge clk);
    u_host.regw(UOD_REG_REF_INIT, 8'h82);
    u_host.regw(UOD_REG_T_REFI, 8'hFF);
    u_host.regw(UOD_REG_T_REFI + 1, 8'hFF);
    u_host.regw(UOD_REG_RPR_BANK, 8'd4);
    u_host.regw_n(UOD_REG_SPPR_ROW, 3, 32'd100);
    if (fuse_load_req !== 1'b1) check_fail("fuse load already over, the request does not test it");
    refused_soft_in_model(4);
    u_host.regw_n(UOD_REG_HPPR_ROW, 3, 32'd101);
    if (fuse_load_req !== 1'b1) check_fail("fuse load already over, the request does not test it");
    settle_repair();
    u_host.regr(UOD_REG_RPR_STAT, data);
    if (data[2:0] != 3'b010) check_fail($sformatf("RPR_STAT %h during the load after refused requests, expected error only", data));
    wait_init();
    check_reg(UOD_REG_RPR_STAT, 8'h06, 8'h07, "requests during the load");
    check_reg(UOD_REG_RPR_SOFT, 8'h00, 8'hFF, "requests during the load");
    check_reg(UOD_REG_RPR_HARD, 8'h00, 8'hFF, "requests during the load");
    if (u_fuse.programs != 0) check_fail("a hard repair requested during the load was programmed");
    act_expect(4, 17'd100, {1'b0, 17'd100}, "soft request during the load");
    u_host.pre(3'd1, 2'd0);
    act_expect(4, 17'd101, {1'b0, 17'd101}, "hard request during the load");
    u_host.pre(3'd1, 2'd0);
    u_host.regw(UOD_REG_RPR_STAT, 8'h02);

    // Soft and hard requests, in this bank and another, while a program runs
    u_fuse.prog_delay = 80;
    u_host.regw_n(UOD_REG_HPPR_ROW, 3, 32'd102);
    start = cycle;
    while (fuse_prog_req !== 1'b1 && cycle - start < 200) @(posedge clk);
    u_host.regw_n(UOD_REG_SPPR_ROW, 3, 32'd103);
    refused_soft_in_model(4);
    u_host.regw_n(UOD_REG_HPPR_ROW, 3, 32'd104);
    u_host.regw(UOD_REG_RPR_BANK, 8'd5);
    u_host.regw_n(UOD_REG_SPPR_ROW, 3, 32'd105);
    refused_soft_in_model(5);
    if (fuse_prog_ack === 1'b1 || u_fuse.programs != 0) check_fail("program ended before the requests, they test nothing");
    u_host.regw(UOD_REG_RPR_BANK, 8'd4);
    while (fuse_prog_ack !== 1'b1 && cycle - start < 2000) @(posedge clk);
    settle_repair();
    check_reg(UOD_REG_RPR_STAT, 8'h06, 8'h07, "requests during a program");
    check_reg(UOD_REG_RPR_HARD, 8'h01, 8'hFF, "requests during a program");
    check_reg(UOD_REG_RPR_SOFT, 8'h00, 8'hFF, "requests during a program");
    if (u_fuse.programs != 1) check_fail($sformatf("%0d fuse programs, expected 1", u_fuse.programs));
    act_expect(4, 17'd102, spare_row(0), "the program in progress");
    u_host.pre(3'd1, 2'd0);
    act_expect(4, 17'd103, {1'b0, 17'd103}, "soft request during a program");
    u_host.pre(3'd1, 2'd0);
    act_expect(4, 17'd104, {1'b0, 17'd104}, "hard request during a program");
    u_host.pre(3'd1, 2'd0);
    act_expect(5, 17'd105, {1'b0, 17'd105}, "soft request in another bank during a program");
    u_host.pre(3'd1, 2'd1);
  endtask

  // --------------------------------------------------------------------------
  // Repair of an open row, and a repair commit in the cycle of an ACT
  // --------------------------------------------------------------------------
  task automatic test_repair_open_row();
    localparam int BANK  = 22;
    localparam int OTHER = 23;
    bit [127:0] first;
    bit [127:0] second;
    bit [127:0] value;
    bit         corr;
    bit         ue;
    longint     write_cycle;
    longint     act_cycle;
    bit [17:0]  expected;

    start_block(2);
    first  = random_data();
    second = random_data();
    act_expect(BANK, 17'd50, {1'b0, 17'd50}, "before the repair");
    u_host.wr(3'(BANK / 4), 2'(BANK % 4), 6'd0, first);
    soft_repair(BANK, 17'd50);
    u_host.wr(3'(BANK / 4), 2'(BANK % 4), 6'd1, second);
    u_host.drain();
    u_host.rd_wait(3'(BANK / 4), 2'(BANK % 4), 6'd0, value, corr, ue);
    if (value != first) check_fail($sformatf("open row read %h after its repair, expected %h", value, first));
    if (u_array.peek(5'(BANK), {1'b0, 17'd50}, 6'd1) != u_ref.encode(second))
      check_fail("write to an open row after its repair missed the old physical row");
    if (u_array.peek(5'(BANK), spare_row(8), 6'd1) != 0) check_fail("write to an open row reached the spare");
    u_host.pre(3'(BANK / 4), 2'(BANK % 4));
    act_expect(BANK, 17'd50, spare_row(8), "next ACT after the repair");
    u_host.rd_wait(3'(BANK / 4), 2'(BANK % 4), 6'd0, value, corr, ue);
    if (value != 0) check_fail($sformatf("spare read %h, expected the empty spare", value));
    u_host.pre(3'(BANK / 4), 2'(BANK % 4));

    // Commit of SPPR_ROW and an ACT to the row in one cycle: old mapping
    u_host.regw(UOD_REG_RPR_BANK, 8'(OTHER));
    u_host.regw(UOD_REG_SPPR_ROW, 8'd60);
    u_host.regw(UOD_REG_SPPR_ROW + 1, 8'd0);
    fork
      u_host.act(3'(OTHER / 4), 2'(OTHER % 4), 17'd60);
      u_host.regw(UOD_REG_SPPR_ROW + 2, 8'd0);
    join
    write_cycle = u_host.reg_cycle;
    act_cycle   = u_host.last_cycle;
    expected    = (act_cycle <= write_cycle) ? {1'b0, 17'd60} : spare_row(8);
    $display("tb: SPPR_ROW committed in cycle %0d, ACT in cycle %0d", write_cycle, act_cycle);
    if (act_cycle != write_cycle) check_fail("the ACT and the commit did not meet in one cycle");
    // The model applies the repair to an ACT of the same cycle; the ACT must
    // see the mapping from before the commit
    if (u_ref.bank_prow[OTHER] != expected) begin
      u_ref.bank_prow[OTHER] = expected;
      if (u_sb.lane_a.exists(act_cycle + UOD_ROWA_OFS)) u_sb.lane_a[act_cycle + UOD_ROWA_OFS].prow = expected;
    end
    u_host.drain();
    if (u_array.bank_row[OTHER] != expected)
      check_fail($sformatf("ACT in the cycle of the commit opened %h, expected %h", u_array.bank_row[OTHER], expected));
    u_host.pre(3'(OTHER / 4), 2'(OTHER % 4));

    // Commit, then an ACT in the next cycle: new mapping
    u_host.regw_n(UOD_REG_SPPR_ROW, 3, 32'd61);
    u_host.act(3'(OTHER / 4), 2'(OTHER % 4), 17'd61);
    $display("tb: SPPR_ROW committed in cycle %0d, ACT in cycle %0d", u_host.reg_cycle, u_host.last_cycle);
    u_host.drain();
    if (u_array.bank_row[OTHER] != spare_row(9))
      check_fail($sformatf("ACT after the commit opened %h, expected spare 9", u_array.bank_row[OTHER]));
    u_host.pre(3'(OTHER / 4), 2'(OTHER % 4));
  endtask

  // --------------------------------------------------------------------------
  // Hard and soft repairs during an automatic ECS pass, one hard program
  // overlapping a slot and one finished between slots
  // --------------------------------------------------------------------------
  task automatic test_repair_during_ecs();
    localparam int K    = 1;
    localparam int ROWS = 1 << K;
    bit [31:0]   position;
    int          slots;
    int          passes;
    int          repairs;
    bit [21:0]   loose;
    bit          loose_set;
    ecs_result_t expected;

    start_block(2);
    for (int i = 0; i < 10; i++) plant_corrected($urandom % 32, $urandom % ROWS, $urandom % 64);
    plant_uncorrectable(12, 1, 7);
    ecs_auto_setup(K, 1);
    ecs_watch_clear();
    u_fuse.prog_delay = 30;

    slots     = 0;
    repairs   = 0;
    loose_set = 0;
    ecs_read_passes(passes);
    while (passes == 0 && slots < 40 * ROWS * 32) begin
      u_host.regr_n(UOD_REG_ECS_POS, 4, position);
      if (u_ref.open_map() != 0) u_host.prea();

      // A hard repair of the row ECS is in, programmed while the slot runs.
      // A chunk whose lookup came before the entry went live may keep the
      // old row, so either mapping is accepted for that row in this slot.
      if (repairs == 0 && slots > 6 && position[5:0] != 0) begin
        u_host.regw(UOD_REG_RPR_BANK, {3'd0, position[10:6]});
        u_host.regw_n(UOD_REG_HPPR_ROW, 3, {15'd0, position[27:11]});
        loose     = position[27:6];
        loose_set = 1;
        ecs_map_loose[{loose[4:0], loose[21:5]}] = 1;
        $display("tb: hard repair of bank %0d row %0d during the slot, ECS at column %0d", position[10:6],
                 position[27:11], position[5:0]);
        repairs++;
      end else if (repairs == 1 && slots > 14 && position[5:0] != 0) begin
        hard_repair(position[10:6], position[27:11]);
        $display("tb: hard repair of bank %0d row %0d between slots, ECS at column %0d", position[10:6],
                 position[27:11], position[5:0]);
        repairs++;
      end else if (repairs == 2 && slots > 20 && position[5:0] != 0) begin
        soft_repair(position[10:6], position[27:11]);
        plant_corrected(position[10:6], position[27:11], 63);
        $display("tb: soft repair of bank %0d row %0d, ECS at column %0d", position[10:6], position[27:11],
                 position[5:0]);
        repairs++;
      end

      u_host.ref_ab();
      slots++;
      ecs_wait_slots();
      if (loose_set && u_fuse.programs > 0) begin
        ecs_map_loose.delete();
        loose_set = 0;
      end
      ecs_read_passes(passes);
    end
    if (passes != 1) check_fail($sformatf("no ECS pass end after %0d REFAB slots", slots));
    if (repairs != 3) check_fail($sformatf("%0d repairs made during the pass, expected 3", repairs));
    $display("tb: ECS read %0d codewords of spare rows", ecs_spare_reads());
    if (ecs_spare_reads() < 2) check_fail("ECS read fewer than two spare codewords, the repair cases were not exercised");
    void'(ecs_check_visits(ecs_key(0, 0, 0), ecs_key(ROWS - 1, 31, 63), "pass with repairs"));
    expected = ecs_observed(1);
    ecs_check_snapshot(expected, 1, "pass with repairs");
    if (ecs_errors != 0) check_fail($sformatf("%0d ECS watch errors", ecs_errors));
    u_host.regw(UOD_REG_ECS_CTL, {6'd0, UOD_ECS_OFF});
  endtask

  // --------------------------------------------------------------------------
  // A row repaired twice in the soft table opens its newest spare
  // --------------------------------------------------------------------------
  task automatic test_repair_soft_twice();
    start_block(2);
    soft_repair(11, 17'd700);
    soft_repair(11, 17'd701);
    soft_repair(11, 17'd700);
    check_reg(UOD_REG_RPR_SOFT, 8'h07, 8'hFF, "three soft repairs");
    act_expect(11, 17'd700, spare_row(10), "row repaired twice");
    u_host.pre(3'd2, 2'd3);
    act_expect(11, 17'd701, spare_row(9), "row repaired once");
    u_host.pre(3'd2, 2'd3);
  endtask

  // --------------------------------------------------------------------------
  // Repair registers read in the cycle after a write
  // --------------------------------------------------------------------------
  task automatic test_repair_reg_next_cycle();
    start_block(2);
    u_fuse.prog_delay = 5;
    for (int e = 0; e < 8; e++) hard_repair(9, 17'(500 + e));
    soft_repair(7, 17'd300);
    soft_repair(7, 17'd301);
    u_host.regw(UOD_REG_RPR_BANK, 8'd7);
    check_reg(UOD_REG_RPR_HARD, 8'h00, 8'hFF, "RPR_HARD in the cycle after RPR_BANK changed to 7");
    u_host.regw(UOD_REG_RPR_BANK, 8'd9);
    check_reg(UOD_REG_RPR_HARD, 8'hFF, 8'hFF, "RPR_HARD in the cycle after RPR_BANK changed to 9");
    u_host.regw(UOD_REG_RPR_BANK, 8'd7);
    check_reg(UOD_REG_RPR_SOFT, 8'h03, 8'hFF, "RPR_SOFT in the cycle after RPR_BANK changed to 7");

    // Error set by a refused request, then cleared by W1C
    u_host.regw(UOD_REG_RPR_BANK, 8'd9);
    u_host.regw_n(UOD_REG_HPPR_ROW, 3, 32'd600);
    settle_repair();
    check_reg(UOD_REG_RPR_STAT, 8'h06, 8'h07, "ninth hard repair");
    // The error bit is held in the repair unit and reads clear from the
    // third cycle after its W1C (interface specification, section 8.1).
    u_host.regw(UOD_REG_RPR_STAT, 8'h02);
    repeat (2) @(posedge clk);
    check_reg(UOD_REG_RPR_STAT, 8'h04, 8'h07, "RPR_STAT in the third cycle after its W1C");
  endtask
