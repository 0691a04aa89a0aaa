// ============================================================================
// uod_tests_traffic.sv : random traffic and violation classes
// ============================================================================

  // ==========================================================================
  // Random traffic of both organizations
  // ==========================================================================
  // Banks that the row process is about to close take no new column command,
  // so that the column stream cannot hold off a PRE for ever
  bit        traffic_rows_done;
  bit [31:0] traffic_closing;

  // Random legal minima around the floors
  task automatic traffic_minima();
    u_host.regw(UOD_REG_T_RCD, 8'(3 + $urandom % 6));
    u_host.regw(UOD_REG_T_CCD_L, 8'(1 + $urandom % 3));
    u_host.regw(UOD_REG_T_CCD_L_WR, 8'(1 + $urandom % 4));
    u_host.regw(UOD_REG_T_CCD_M, 8'(1 + $urandom % 4));
    u_host.regw(UOD_REG_T_WTR_L, 8'(5 + $urandom % 5));
    u_host.regw(UOD_REG_T_WTR_S, 8'(1 + $urandom % 4));
    u_host.regw(UOD_REG_T_RTW, 8'(1 + $urandom % 4));
    u_host.regw(UOD_REG_T_WR, 8'(3 + $urandom % 12));
    u_host.regw(UOD_REG_T_RTP, 8'(1 + $urandom % 3));
    u_host.regw(UOD_REG_T_FAW, 8'(1 + $urandom % 6));
    u_host.skip_closed = 1;
    if ($test$plusargs("UOD_VERBOSE")) u_host.quiet = 0;
    traffic_rows_done = 0;
    traffic_closing   = '0;
  endtask

  // Random row operations. Every plant_every operations one flip is
  // planted, with a second one in one case of double_in, or in one case of
  // mark_in (0 for never) the check byte is changed so that the codeword
  // decodes to a random mark.
  task automatic traffic_rows(int count, int plant_every, int double_in, int mark_in);
    int row_ops;
    row_ops = 0;
    while (row_ops < count) begin
      int        choice;
      int        bank;
      int        open_count;
      bit [31:0] open_banks;
      choice     = $urandom % 100;
      open_banks = u_ref.open_map();
      open_count = $countones(open_banks);
      bank       = $urandom % 32;
      if (choice < 2) begin
        traffic_closing = '1;
        u_host.prea();
      end else if (choice < 4) begin
        traffic_closing = '1;
        if (open_count != 0) u_host.prea();
        u_host.ref_ab();
      end else if (choice < 6) begin
        bit [1:0] ba;
        ba = 2'($urandom);
        for (int g = 0; g < 8; g++) traffic_closing[g * 4 + ba] = 1'b1;
        for (int g = 0; g < 8; g++) if (u_ref.bank_open[g * 4 + ba]) u_host.pre(3'(g), ba);
        u_host.ref_sb(ba);
      end else if (open_count < 12 || choice < 55) begin
        if (!u_ref.bank_open[bank])
          u_host.act(3'(bank / 4), 2'(bank % 4), 17'(($urandom % 2) ? $urandom % 8 : $urandom % 1024));
      end else begin
        traffic_closing[bank] = 1'b1;
        if (u_ref.bank_open[bank]) u_host.pre(3'(bank / 4), 2'(bank % 4));
      end
      traffic_closing = '0;
      row_ops++;
      // Flip one or two bits of a recently written codeword in a closed
      // bank, where no access is in flight. A write lands in the array six
      // cycles after its command and a RD reads it two cycles after, so a
      // bank whose last write or RD is more recent than that may still take
      // one after its PRE.
      if (row_ops % plant_every == 0 && u_ref.recent.size() != 0) begin
        bit [28:0] key;
        key = u_ref.recent[$urandom % u_ref.recent.size()].key;
        if (!u_ref.bank_open[key[28:24]] && !u_ref.in_slot(key[28:24], cycle) &&
            cycle - u_ref.last_wr[key[28:24]] > UOD_COL_WR_OFS + 2 &&
            cycle - u_ref.last_rd[key[28:24]] > UOD_COL_RD_OFS + 2) begin
          if (mark_in != 0 && $urandom % mark_in == 0)
            plant_check_xor(key[28:24], key[23:6], key[5:0], u_ref.mark_syndrome(2'(1 + $urandom % 3)));
          else begin
            plant_flip(key[28:24], key[23:6], key[5:0], $urandom % UOD_CW_W);
            if ($urandom % double_in == 0) plant_flip(key[28:24], key[23:6], key[5:0], $urandom % UOD_CW_W);
          end
        end
      end
      if (row_ops % 500 == 0)
        $display("tb: cycle %0d, %0d row and %0d column commands", cycle, u_host.row_cmds, u_host.col_cmds);
    end
    traffic_rows_done = 1;
  endtask

  // An open bank that is not closing, or -1 a cycle later when there is none
  task automatic traffic_bank(output int bank);
    bit [31:0] open_banks;
    open_banks = u_ref.open_map() & ~traffic_closing;
    if (open_banks == 0) begin
      @(posedge clk);
      #0.2ns;
      bank = -1;
      return;
    end
    do bank = $urandom % 32; while (!open_banks[bank]);
  endtask

  // Legal traffic must leave every violation flag but refresh clear
  task automatic traffic_finish();
    bit [7:0] data;
    u_host.skip_closed = 0;
    u_host.drain();
    u_host.regr(UOD_REG_VIOL, data);
    if (u_ref.viol[4:0] != 0) check_fail($sformatf("the model saw violations in legal traffic: %b", u_ref.viol));
    $display("tb: %0d row commands, %0d column commands", u_host.row_cmds, u_host.col_cmds);
    u_host.prea();
  endtask

  // --------------------------------------------------------------------------
  // Random legal traffic on every bank, checked against the model
  // --------------------------------------------------------------------------
  task automatic test_random_traffic();
    start_block(6);
    traffic_minima();
    fork
      traffic_rows(3000, 10, 3, 0);
      while (!traffic_rows_done) begin
        int bank;
        int choice;
        traffic_bank(bank);
        if (bank < 0) continue;
        choice = $urandom % 10;
        if (choice < 4) u_host.rd(3'(bank / 4), 2'(bank % 4), 6'($urandom % 8));
        else if (choice < 7) u_host.wr(3'(bank / 4), 2'(bank % 4), 6'($urandom % 8), random_data());
        else u_host.wrm(3'(bank / 4), 2'(bank % 4), 6'($urandom % 8), random_data(), 16'($urandom));
      end
    join
    traffic_finish();
  endtask

  // --------------------------------------------------------------------------
  // Violation classes
  // --------------------------------------------------------------------------
  // Issue the later command of a spacing rule one cycle early
  task automatic spacing_case(string name, int rule_reg, int minimum);
    bit [7:0] data;
    if (u_ref.viol[UOD_VIOL_SPACING] == 0) check_fail($sformatf("%s one cycle early did not make a spacing violation in the model", name));
    if (!u_host.last_executed) check_fail($sformatf("%s one cycle early was not executed", name));
    repeat (8) @(posedge clk);
    #0.2ns;
    u_host.regr(UOD_REG_VIOL, data);
    if (data[4:0] != 5'h01) check_fail($sformatf("%s: VIOL %h, expected 01", name, data));
    u_host.regr(UOD_REG_VIOL_FCLASS, data);
    u_host.regr(UOD_REG_VIOL_FBANK, data);
    u_host.drain();
    clear_viol();
    $display("tb: spacing case %s checked", name);
  endtask

  task automatic early_row(bit [2:0] op, int bank, bit [16:0] row, longint earlier, int gap);
    goto_cycle(earlier + gap);
    u_host.inject = 1;
    u_host.row_issue(op, 3'(bank / 4), 2'(bank % 4), row);
    u_host.inject = 0;
  endtask

  task automatic early_col(bit [1:0] op, int bank, bit [5:0] col, longint earlier, int gap);
    goto_cycle(earlier + gap);
    u_host.inject = 1;
    u_host.col_issue(op, 3'(bank / 4), 2'(bank % 4), col, random_data(), 16'($urandom), 1'b1);
    u_host.inject = 0;
  endtask

  task automatic settle();
    repeat (40) @(posedge clk);
    #0.2ns;
  endtask

  task automatic test_violations();
    localparam int X = 0;
    localparam int Y = 1;
    localparam int Z = 4;
    longint   t0;
    bit [7:0] data;

    start_block(6);
    u_array.lane_a_timing = 0;
    u_host.regw(UOD_REG_T_RC, 8'd30);
    u_host.regw(UOD_REG_T_RRD_S, 8'd3);
    u_host.regw(UOD_REG_T_CCD_S, 8'd3);
    u_host.regw(UOD_REG_T_FAW, 8'd10);

    // Row spacing
    u_host.act(3'd0, 2'd0, 17'd1);
    early_col(UOD_COP_RD, X, 6'd0, u_host.last_cycle, 6);
    spacing_case("tRCD", UOD_REG_T_RCD, 7);
    u_host.prea();
    settle();
    u_host.act(3'd0, 2'd0, 17'd1);
    early_row(UOD_ROP_PRE, X, 17'd0, u_host.last_cycle, 12);
    spacing_case("tRAS", UOD_REG_T_RAS, 13);
    settle();
    u_host.act(3'd0, 2'd0, 17'd2);
    settle();
    u_host.pre(3'd0, 2'd0);
    early_row(UOD_ROP_ACT, X, 17'd3, u_host.last_cycle, 6);
    spacing_case("tRP", UOD_REG_T_RP, 7);
    settle();
    u_host.pre(3'd0, 2'd0);
    settle();
    u_host.act(3'd0, 2'd0, 17'd4);
    t0 = u_host.last_cycle;
    goto_cycle(t0 + 13);
    u_host.pre(3'd0, 2'd0);
    early_row(UOD_ROP_ACT, X, 17'd5, t0, 29);
    spacing_case("tRC", UOD_REG_T_RC, 30);
    u_host.prea();
    settle();
    u_host.act(3'd0, 2'd0, 17'd6);
    early_row(UOD_ROP_ACT, Z, 17'd6, u_host.last_cycle, 2);
    spacing_case("tRRD_S", UOD_REG_T_RRD_S, 3);
    u_host.prea();
    settle();
    u_host.act(3'd0, 2'd0, 17'd6);
    early_row(UOD_ROP_ACT, Y, 17'd6, u_host.last_cycle, 1);
    spacing_case("tRRD_L", UOD_REG_T_RRD_L, 2);
    u_host.prea();
    settle();
    u_host.regw(UOD_REG_T_RRD_S, 8'd1);
    t0 = cycle + 2;
    for (int g = 0; g < 4; g++) early_row(UOD_ROP_ACT, 4 * g, 17'd7, t0, g);
    if (u_ref.viol != 0) check_fail("four ACTs one cycle apart broke a minimum in the model");
    early_row(UOD_ROP_ACT, 16, 17'd7, t0, 9);
    spacing_case("tFAW", UOD_REG_T_FAW, 10);
    u_host.prea();
    settle();

    // Column spacing, banks X, Y and Z open
    u_host.act(3'd0, 2'd0, 17'd8);
    u_host.act(3'd0, 2'd1, 17'd8);
    u_host.act(3'd1, 2'd0, 17'd8);
    settle();
    u_host.rd(3'd0, 2'd0, 6'd0);
    early_col(UOD_COP_RD, Z, 6'd0, u_host.last_cycle, 2);
    spacing_case("tCCD_S", UOD_REG_T_CCD_S, 3);
    u_host.rd(3'd0, 2'd0, 6'd0);
    early_col(UOD_COP_RD, Y, 6'd0, u_host.last_cycle, 1);
    spacing_case("tCCD_L", UOD_REG_T_CCD_L, 2);
    u_host.wr(3'd0, 2'd0, 6'd1, random_data());
    early_col(UOD_COP_WR, Y, 6'd1, u_host.last_cycle, 3);
    spacing_case("tCCD_L_WR", UOD_REG_T_CCD_L_WR, 4);
    u_host.wr(3'd0, 2'd0, 6'd2, random_data());
    early_col(UOD_COP_WRM, Y, 6'd2, u_host.last_cycle, 3);
    spacing_case("tCCD_M", UOD_REG_T_CCD_M, 4);
    u_host.wr(3'd0, 2'd0, 6'd3, random_data());
    early_col(UOD_COP_RD, Z, 6'd3, u_host.last_cycle, 3);
    spacing_case("tWTR_S", UOD_REG_T_WTR_S, 4);
    u_host.wr(3'd0, 2'd0, 6'd4, random_data());
    early_col(UOD_COP_RD, Y, 6'd4, u_host.last_cycle, 8);
    spacing_case("tWTR_L", UOD_REG_T_WTR_L, 9);
    u_host.rd(3'd0, 2'd0, 6'd5);
    early_col(UOD_COP_WR, Y, 6'd5, u_host.last_cycle, 3);
    spacing_case("tRTW", UOD_REG_T_RTW, 4);
    u_host.wr(3'd0, 2'd0, 6'd6, random_data());
    early_row(UOD_ROP_PRE, X, 17'd0, u_host.last_cycle, 13);
    spacing_case("tWR", UOD_REG_T_WR, 14);
    settle();
    u_host.act(3'd0, 2'd0, 17'd9);
    settle();
    u_host.rd(3'd0, 2'd0, 6'd7);
    early_row(UOD_ROP_PRE, X, 17'd0, u_host.last_cycle, 2);
    spacing_case("tRTP", UOD_REG_T_RTP, 3);

    // A read soon after a write to the same codeword sees the old data
    u_host.wr(3'd0, 2'd1, 6'd9, random_data());
    settle();
    u_host.wr(3'd0, 2'd1, 6'd9, random_data());
    early_col(UOD_COP_RD, Y, 6'd9, u_host.last_cycle, 4);
    spacing_case("tWTR_L, read before the write lands", UOD_REG_T_WTR_L, 9);
    u_host.prea();
    settle();

    // State: dropped commands
    u_host.inject = 1;
    u_host.rd(3'd2, 2'd2, 6'd0);
    if (u_host.last_executed) check_fail("RD to a closed bank executed in the model");
    check_viol(6'h02, "RD to a closed bank");
    u_host.regr(UOD_REG_VIOL_FCLASS, data);
    if (data != 8'h81) check_fail($sformatf("VIOL_FCLASS %h after a state violation, expected 81", data));
    u_host.regr(UOD_REG_VIOL_FBANK, data);
    if (data != 8'd10) check_fail($sformatf("VIOL_FBANK %h, expected 0a", data));
    clear_viol();
    u_host.inject = 0;
    u_host.act(3'd2, 2'd2, 17'd10);
    settle();
    u_host.inject = 1;
    u_host.act(3'd2, 2'd2, 17'd11);
    check_viol(6'h02, "ACT to an open bank");
    clear_viol();
    u_host.ref_ab();
    check_viol(6'h02, "REFAB with a bank open");
    clear_viol();
    u_host.ecs_manual();
    check_viol(6'h02, "ECSM with a bank open");
    clear_viol();
    u_host.ref_sb(2'd2);
    check_viol(6'h02, "REFSB with a covered bank open");
    clear_viol();
    u_host.rfm(3'd2, 2'd2);
    check_viol(6'h02, "RFM to an open bank");
    clear_viol();
    u_host.pre(3'd3, 2'd3);
    check_viol(6'h00, "PRE to a closed bank");
    u_host.inject = 0;
    u_host.prea();
    settle();

    // Slot: commands inside are dropped, the first cycle after is taken
    u_host.ref_ab();
    t0 = u_host.last_cycle;
    early_row(UOD_ROP_ACT, 3, 17'd12, t0, 50);
    if (u_host.last_executed) check_fail("ACT inside a REFAB slot executed in the model");
    check_viol(6'h04, "ACT inside a REFAB slot");
    clear_viol();
    early_row(UOD_ROP_PREA, 0, 17'd0, t0, 100);
    check_viol(6'h04, "PREA inside a REFAB slot");
    clear_viol();
    early_row(UOD_ROP_ACT, 3, 17'd12, t0, UOD_TRFCAB_RST);
    if (!u_host.last_executed) check_fail("ACT in the first cycle after the slot not executed in the model");
    check_viol(6'h00, "ACT in the first cycle after a REFAB slot");
    settle();
    u_host.pre(3'd0, 2'd3);
    settle();
    u_host.rfm(3'd4, 2'd1);
    t0 = u_host.last_cycle;
    early_row(UOD_ROP_ACT, 17, 17'd13, t0, 30);
    early_row(UOD_ROP_ACT, 18, 17'd13, t0, 31);
    if (!u_host.last_executed) check_fail("ACT to another bank during an RFM slot not executed in the model");
    check_viol(6'h04, "ACT inside an RFM slot");
    clear_viol();
    early_row(UOD_ROP_ACT, 17, 17'd13, t0, UOD_TRFM_RST);
    check_viol(6'h00, "ACT in the first cycle after an RFM slot");
    settle();
    u_host.prea();
    settle();

    // Same cycle: the column command sees the bank before the row command
    t0 = cycle + 2;
    fork
      early_row(UOD_ROP_ACT, 20, 17'd14, t0, 0);
      early_col(UOD_COP_RD, 20, 6'd0, t0, 0);
    join
    check_viol(6'h02, "ACT and RD to a closed bank in one cycle");
    clear_viol();
    settle();
    t0 = cycle + 2;
    fork
      early_row(UOD_ROP_PRE, 20, 17'd0, t0, 0);
      early_col(UOD_COP_RD, 20, 6'd1, t0, 0);
    join
    // Whether the RD counts as earlier than the PRE of its own cycle for tRTP
    // is not specified, so only the execution of both is checked here
    if (!u_host.last_executed) check_fail("PRE and RD to an open bank in one cycle: RD not executed in the model");
    settle();
    clear_viol();
    settle();

    // First violation: lowest class, row lane before column lane
    u_host.act(3'd5, 2'd0, 17'd15);
    t0 = u_host.last_cycle;
    fork
      early_row(UOD_ROP_PRE, 20, 17'd0, t0, 3);
      early_col(UOD_COP_RD, 21, 6'd0, t0, 3);
    join
    u_host.regr(UOD_REG_VIOL, data);
    u_host.regr(UOD_REG_VIOL_FCLASS, data);
    if (data != 8'h80) check_fail($sformatf("VIOL_FCLASS %h with spacing and state in one cycle, expected 80", data));
    u_host.regr(UOD_REG_VIOL_FBANK, data);
    if (data != 8'd20) check_fail($sformatf("VIOL_FBANK %h, expected the row lane's bank 20", data));
    clear_viol();
    settle();

    // Refresh: no REF for more than six intervals at the floor. The model
    // does not know the timer's phase, so VIOL bit 5 is checked here alone.
    u_ref.viol_care[UOD_VIOL_REFRESH] = 1'b0;
    u_host.regw(UOD_REG_T_REFI, 8'd200);
    u_host.regw(UOD_REG_T_REFI + 1, 8'd0);
    repeat (12 * 200 + 50) @(posedge clk);
    u_host.regr(UOD_REG_VIOL, data);
    if (!data[UOD_VIOL_REFRESH]) check_fail("no refresh violation after seven intervals without REF");
    u_host.regw(UOD_REG_T_REFI, 8'h18);
    u_host.regw(UOD_REG_T_REFI + 1, 8'h06);
    clear_viol();
    u_host.prea();
  endtask

  // --------------------------------------------------------------------------
  // Refresh credit limits: five pulled-in REFs refresh, the sixth skips, and
  // the timer takes the credit to +5 without a flag and past it with one
  // (DR-6)
  // --------------------------------------------------------------------------
  task automatic refresh_count(longint first, longint last, output int per_bank [32]);
    for (int b = 0; b < 32; b++) per_bank[b] = 0;
    for (int i = 0; i < u_array.lane_b_cycle.size(); i++)
      if (u_array.lane_b_cycle[i] >= first && u_array.lane_b_cycle[i] < last && u_array.lane_b_op[i] == UOD_AOP_REF)
        per_bank[u_array.lane_b_bank[i]]++;
  endtask

  task automatic read_credit(int bank, output int credit);
    bit [7:0] data;
    u_host.regw(UOD_REG_REF_SEL, 8'(bank));
    u_host.regr(UOD_REG_REF_CREDIT, data);
    credit = int'($signed(data));
  endtask

  task automatic test_refresh_credit();
    int       credit;
    int       start_credit;
    int       per_bank [32];
    bit [7:0] data;
    longint   slot;
    longint   tick;

    start_block(6);
    u_ref.viol_care[UOD_VIOL_REFRESH] = 1'b0;
    read_credit(0, start_credit);
    $display("tb: refresh credit %0d after init", start_credit);
    while (start_credit > 0) begin
      u_host.ref_ab();
      repeat (UOD_TRFCAB_RST) @(posedge clk);
      read_credit(0, start_credit);
    end
    if (start_credit != 0) check_fail($sformatf("refresh credit %0d after init, expected 0 or more", start_credit));

    // Pull-in: five REFABs refresh every bank, the sixth skips
    for (int i = 0; i < 6; i++) begin
      u_host.ref_ab();
      slot = u_host.last_cycle;
      repeat (UOD_TRFCAB_RST + 2) @(posedge clk);
      refresh_count(slot, slot + UOD_TRFCAB_RST, per_bank);
      for (int b = 0; b < 32; b++)
        if (per_bank[b] != (i < 5 ? 1 : 0))
          check_fail($sformatf("pulled-in REFAB %0d: bank %0d refreshed %0d groups", i + 1, b, per_bank[b]));
      read_credit(b_of(i), credit);
      if (credit != (i < 5 ? -(i + 1) : -5)) check_fail($sformatf("credit %0d after %0d pulled-in REFABs", credit, i + 1));
    end
    u_host.regr(UOD_REG_VIOL, data);
    if (data[UOD_VIOL_REFRESH]) check_fail("refresh flag after pulled-in REFs");

    // Postpone: ten timer ticks take -5 to +5, the eleventh sets the flag
    u_host.regw_n(UOD_REG_T_REFI, 2, 32'd300);
    read_credit(0, credit);
    tick = cycle;
    while (credit == -5 && cycle - tick < 1000) read_credit(0, credit);
    if (credit != -4) check_fail($sformatf("credit %0d after the first tick at a 300-cycle interval", credit));
    tick = cycle;
    repeat (9 * 300 + 100) @(posedge clk);
    read_credit(0, credit);
    if (credit != 5) check_fail($sformatf("credit %0d after ten ticks from -5", credit));
    u_host.regr(UOD_REG_VIOL, data);
    if (data[UOD_VIOL_REFRESH]) check_fail("refresh flag with the credit at +5");
    repeat (300) @(posedge clk);
    read_credit(0, credit);
    if (credit != 5) check_fail($sformatf("credit %0d after a tick at +5, expected it to stay at 5", credit));
    u_host.regr(UOD_REG_VIOL, data);
    if (!data[UOD_VIOL_REFRESH]) check_fail("no refresh flag after a tick at +5");
    u_host.regw_n(UOD_REG_T_REFI, 2, 32'hFFFF);
    clear_viol();
  endtask

  function automatic int b_of(int i);
    return (i * 7) % 32;
  endfunction

  // --------------------------------------------------------------------------
  // Refresh credit with the host's REFs just before and just after the timer
  // tick: 4, 5 and 6 postponed and pulled-in REFABs at each phase (DR-6).
  // +refresh_phase=before or after runs one phase only.
  // --------------------------------------------------------------------------
  // Floor slot length and a short interval that still holds seven slots
  localparam int PHASE_REFI   = 1160;
  localparam int PHASE_RFC    = 136;
  localparam int PHASE_MARGIN = 60;

  // Expected state, from the rules of the refresh section
  longint     phase_tick;
  int         phase_credit;
  bit         phase_flag;
  bit [13:0]  phase_ptr [32];
  int         phase_skips;

  // Credit of one bank and the cycle of the read, which returns the state at
  // the start of that cycle. Called right after a clock edge, the read goes
  // out in the current cycle.
  task automatic phase_read_credit(int bank, bit select, output int credit, output longint when);
    bit [7:0] data;
    if (select) u_host.regw(UOD_REG_REF_SEL, 8'(bank));
    when = cycle;
    u_host.regr(UOD_REG_REF_CREDIT, data);
    credit = int'($signed(data));
  endtask

  // First cycle in which bank 0 reads a credit one above the previous read
  task automatic phase_find_tick(longint limit, output longint tick, output int credit);
    int     previous;
    int     now;
    longint when;
    phase_read_credit(0, 1'b1, previous, when);
    tick = -1;
    while (cycle < limit) begin
      phase_read_credit(0, 1'b0, now, when);
      if (now == previous + 1) begin
        tick   = when;
        credit = now;
        return;
      end
      if (now != previous) check_fail($sformatf("credit moved from %0d to %0d without a tick", previous, now));
      previous = now;
    end
  endtask

  // A tick that would take the credit above +5 sets the flag instead
  task automatic phase_timer_tick();
    if (phase_credit == 5) phase_flag = 1;
    else phase_credit++;
  endtask

  task automatic phase_check_credit(string where);
    int     credit;
    longint when;
    for (int i = 0; i < 3; i++) begin
      int bank;
      bank = (i == 0) ? 0 : ((i == 1) ? 17 : 31);
      phase_read_credit(bank, 1'b1, credit, when);
      if (credit != phase_credit)
        check_fail($sformatf("%s: bank %0d credit %0d, expected %0d", where, bank, credit, phase_credit));
    end
  endtask

  task automatic phase_check_flag(string where);
    bit [7:0] data;
    u_host.regr(UOD_REG_VIOL, data);
    if (data[UOD_VIOL_REFRESH] != phase_flag)
      check_fail($sformatf("%s: refresh flag %b, expected %b", where, data[UOD_VIOL_REFRESH], phase_flag));
    if (phase_flag) begin
      clear_viol();
      phase_flag = 0;
    end
  endtask

  // One REFAB slot, then its lane B refreshes against the credit rule
  task automatic phase_refab(string where);
    longint slot;
    bit     refresh;
    int     count [32];
    bit [13:0] group [32];
    u_host.ref_ab();
    slot    = u_host.last_cycle;
    refresh = phase_credit > -5;
    if (refresh) phase_credit--;
    else phase_skips++;
    goto_cycle(slot + PHASE_RFC + 2);
    for (int b = 0; b < 32; b++) count[b] = 0;
    for (int i = 0; i < u_array.lane_b_cycle.size(); i++)
      if (u_array.lane_b_cycle[i] >= slot && u_array.lane_b_cycle[i] < slot + PHASE_RFC) begin
        if (u_array.lane_b_op[i] == UOD_AOP_REF) begin
          count[u_array.lane_b_bank[i]]++;
          group[u_array.lane_b_bank[i]] = u_array.lane_b_row[i][13:0];
        end else check_fail($sformatf("%s: lane B op %0d in bank %0d inside the REFAB slot", where,
                                      u_array.lane_b_op[i], u_array.lane_b_bank[i]));
      end
    for (int b = 0; b < 32; b++) begin
      if (count[b] != (refresh ? 1 : 0))
        check_fail($sformatf("%s: REFAB in cycle %0d refreshed bank %0d %0d times, expected %0d", where, slot, b,
               count[b], refresh ? 1 : 0));
      else if (refresh && group[b] != phase_ptr[b])
        check_fail($sformatf("%s: REFAB in cycle %0d refreshed group %0d of bank %0d, expected %0d", where, slot,
               group[b], b, phase_ptr[b]));
      if (refresh) phase_ptr[b] = (phase_ptr[b] == UOD_SPARE_GROUP) ? 14'd0 : phase_ptr[b] + 14'd1;
    end
  endtask

  // One timer interval with the given REFABs, placed so that the last slot
  // ends PHASE_MARGIN cycles before the tick or the first starts
  // PHASE_MARGIN cycles after it
  task automatic phase_interval(bit early, int refs, string where);
    longint next_tick;
    next_tick = phase_tick + PHASE_REFI;
    if (early) begin
      goto_cycle(next_tick - PHASE_MARGIN - refs * (PHASE_RFC + 2));
      for (int i = 0; i < refs; i++) phase_refab(where);
      if (cycle > next_tick - PHASE_MARGIN / 2) check_fail($sformatf("%s: REFABs ran into the tick", where));
      if (refs != 0) phase_check_credit(where);
      goto_cycle(next_tick);
      phase_tick = next_tick;
      phase_timer_tick();
    end else begin
      goto_cycle(next_tick);
      phase_tick = next_tick;
      phase_timer_tick();
      goto_cycle(next_tick + PHASE_MARGIN);
      for (int i = 0; i < refs; i++) phase_refab(where);
      if (cycle > next_tick + PHASE_REFI - PHASE_MARGIN) check_fail($sformatf("%s: REFABs ran into the tick", where));
      phase_check_credit(where);
    end
  endtask

  // Steady state of an on-time host: one REFAB per interval, the credit at 0
  // after it with REFs after the tick and at -1 with REFs before it
  task automatic phase_settle(bit early, string where);
    int level;
    int rounds;
    level  = early ? -1 : 0;
    rounds = 0;
    do begin
      int refs;
      refs = phase_credit + (early ? 0 : 1) - level;
      phase_interval(early, (refs > 0) ? refs : 0, where);
      rounds++;
    end while (phase_credit != level + (early ? 1 : 0) && rounds < 8);
    phase_interval(early, 1, where);
    phase_check_flag({where, ", steady"});
  endtask

  task automatic phase_case(bit early, bit postpone, int count);
    string where;
    int    skips;
    bit    flagged;
    where = $sformatf("%0d %s REFs %s the tick", count, postpone ? "postponed" : "pulled-in",
                      early ? "before" : "after");
    phase_settle(early, where);
    skips = phase_skips;
    if (postpone) begin
      for (int i = 0; i < count; i++) phase_interval(early, 0, where);
      phase_interval(early, count + 1, where);
    end else begin
      phase_interval(early, count + 1, where);
      for (int i = 0; i < count; i++) phase_interval(early, 0, where);
    end
    if (cycle < phase_tick + PHASE_MARGIN) goto_cycle(phase_tick + PHASE_MARGIN);
    flagged = phase_flag;
    phase_check_flag(where);
    $display("tb: %s: refresh flag %b, %0d skipped", where, flagged, phase_skips - skips);
    // From a steady host, postponed REFs take the credit to count+1 with
    // REFs after the tick and to count before it, and pulled-in REFs take it
    // to -count after the tick and to -(count+1) before it. So 4 never
    // flags or skips, 5 flags only after the tick and skips only before it,
    // and 6 flags and skips at both phases.
    if (postpone && flagged != (count == 6 || (count == 5 && !early)))
      check_fail($sformatf("%s: refresh flag %b against the rule", where, flagged));
    if (!postpone && (phase_skips != skips) != (count == 6 || (count == 5 && early)))
      check_fail($sformatf("%s: %0d REFABs skipped against the rule", where, phase_skips - skips));
    if (postpone && phase_skips != skips) check_fail($sformatf("%s: postponed REFs skipped", where));
    if (!postpone && flagged) check_fail($sformatf("%s: refresh flag after pulled-in REFs", where));
  endtask

  task automatic test_refresh_phases();
    int     credit;
    longint when;
    longint tick;
    bit [31:0] pointer;
    string  phase;

    if (!$value$plusargs("refresh_phase=%s", phase)) phase = "both";
    if (phase != "both" && phase != "before" && phase != "after") $fatal(1, "tb: +refresh_phase=%s", phase);
    apply_reset(8);
    @(negedge clk);
    u_host.regw(UOD_REG_REF_INIT, 8'h82);
    u_host.regw_n(UOD_REG_T_REFI, 2, PHASE_REFI);
    u_host.regw_n(UOD_REG_T_RFCAB, 2, PHASE_RFC);
    wait_init();
    u_ref.viol_care[UOD_VIOL_REFRESH] = 1'b0;
    phase_flag  = 0;
    phase_skips = 0;

    for (int b = 0; b < 32; b++) begin
      u_host.regw(UOD_REG_REF_SEL, 8'(b));
      u_host.regr_n(UOD_REG_REF_PTR, 2, pointer);
      phase_ptr[b] = pointer[13:0];
    end

    // Timer phase from the credit register, and its interval
    phase_find_tick(cycle + PHASE_REFI + 100, tick, credit);
    if (tick < 0) $fatal(1, "tb: no refresh timer tick seen within one interval");
    phase_tick   = tick;
    phase_credit = credit;
    $display("tb: timer tick in cycle %0d, credit %0d", tick, credit);
    goto_cycle(tick + PHASE_REFI - 20);
    phase_find_tick(tick + PHASE_REFI + 20, tick, credit);
    if (tick < 0 || tick - phase_tick < PHASE_REFI - 2 || tick - phase_tick > PHASE_REFI + 2)
      check_fail($sformatf("second tick %0d cycles after the first, expected %0d", tick - phase_tick, PHASE_REFI));
    else phase_tick = tick;
    phase_timer_tick();
    if (credit != phase_credit) check_fail($sformatf("credit %0d after the second tick, expected %0d", credit, phase_credit));

    for (int early = 0; early < 2; early++) begin
      if ((early && phase == "after") || (!early && phase == "before")) continue;
      for (int count = 4; count <= 6; count++) begin
        phase_case(early, 1'b1, count);
        phase_case(early, 1'b0, count);
      end
    end
  endtask
