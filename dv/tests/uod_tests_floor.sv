// ============================================================================
// uod_tests_floor.sv : PRE and slot commands under the array's floors
// ============================================================================

  // ==========================================================================
  // Common steps
  // ==========================================================================
  // Every spacing minimum at its floor. Lane A breaks tRAS and tWR on purpose
  // here, so the array model checks lane B's row timing only.
  task automatic floor_minima();
    u_host.regw(UOD_REG_T_RCD, UOD_TRCD_MIN);
    u_host.regw(UOD_REG_T_RP, UOD_TRP_MIN);
    u_host.regw(UOD_REG_T_RAS, UOD_TRAS_MIN);
    u_host.regw(UOD_REG_T_RC, UOD_TRC_MIN);
    u_host.regw(UOD_REG_T_RRD_S, UOD_TRRDS_MIN);
    u_host.regw(UOD_REG_T_RRD_L, UOD_TRRDL_MIN);
    u_host.regw(UOD_REG_T_FAW, UOD_TFAW_MIN);
    u_host.regw(UOD_REG_T_CCD_S, UOD_TCCDS_MIN);
    u_host.regw(UOD_REG_T_CCD_L, UOD_TCCDL_MIN);
    u_host.regw(UOD_REG_T_CCD_L_WR, UOD_TCCDLWR_MIN);
    u_host.regw(UOD_REG_T_CCD_M, UOD_TCCDM_MIN);
    u_host.regw(UOD_REG_T_WTR_S, UOD_TWTRS_MIN);
    u_host.regw(UOD_REG_T_WTR_L, UOD_TWTRL_MIN);
    u_host.regw(UOD_REG_T_RTW, UOD_TRTW_MIN);
    u_host.regw(UOD_REG_T_WR, UOD_TWR_MIN);
    u_host.regw(UOD_REG_T_RTP, UOD_TRTP_MIN);
    u_array.lane_a_timing = 0;
    u_host.backoff_enable = 0;
    clear_viol();
    repeat (4) @(posedge clk);
  endtask

  // A row command on the pins in cycle at, past the host's legality check
  task automatic floor_row_at(longint at, bit [2:0] op, int bank, bit [16:0] row, string where);
    goto_cycle(at);
    u_host.row_issue(op, 3'(bank / 4), 2'(bank % 4), row);
    if (u_host.row_cycle != at) check_fail($sformatf("%s: row op %0d in cycle %0d, expected %0d", where, op,
                                                     u_host.row_cycle, at));
  endtask

  task automatic floor_col_at(longint at, bit [1:0] op, int bank, bit [6:0] col, bit [127:0] data, bit [15:0] mask,
                              string where);
    goto_cycle(at);
    u_host.col_issue(op, 3'(bank / 4), 2'(bank % 4), col, data, mask, 1'b1);
    if (u_host.col_cycle != at) check_fail($sformatf("%s: column op %0d in cycle %0d, expected %0d", where, op,
                                                     u_host.col_cycle, at));
  endtask

  // VIOL and, when a flag is expected, the first-violation latch; then a
  // clear. An unspecified bank is not read.
  task automatic floor_viol(bit [6:0] expected, bit bank_known, int bank, string where);
    bit [7:0] data;
    check_viol(expected, where);
    if (expected != 0) begin
      u_host.regr(UOD_REG_VIOL_FCLASS, data);
      if (data != (expected[UOD_VIOL_SPACING] ? 8'h80 : 8'h81))
        check_fail($sformatf("%s: VIOL_FCLASS %h, expected %h", where, data,
                             expected[UOD_VIOL_SPACING] ? 8'h80 : 8'h81));
      if (bank_known) begin
        u_host.regr(UOD_REG_VIOL_FBANK, data);
        if (data != 8'(bank)) check_fail($sformatf("%s: VIOL_FBANK %0d, expected %0d", where, data, bank));
      end
    end
    clear_viol();
    repeat (4) @(posedge clk);
  endtask

  task automatic floor_open(bit [31:0] expected, string where);
    bit [31:0] seen;
    u_host.regr_n(UOD_REG_OPEN0, 4, seen);
    if (seen != expected) check_fail($sformatf("%s: OPEN %h, expected %h", where, seen, expected));
  endtask

  // First lane B operation on a bank in cycles first to last-1, -1 for none
  function automatic longint floor_lane_b(int bank, longint first, longint last, bit act_only);
    for (int i = 0; i < u_array.lane_b_cycle.size(); i++)
      if (u_array.lane_b_cycle[i] >= first && u_array.lane_b_cycle[i] < last &&
          u_array.lane_b_bank[i] == 5'(bank) && (!act_only || u_array.lane_b_op[i] == UOD_AOP_ACT))
        return u_array.lane_b_cycle[i];
    return -1;
  endfunction

  function automatic int floor_lane_b_refs(int bank, longint first, longint last);
    int count;
    count = 0;
    for (int i = 0; i < u_array.lane_b_cycle.size(); i++)
      if (u_array.lane_b_cycle[i] >= first && u_array.lane_b_cycle[i] < last &&
          u_array.lane_b_bank[i] == 5'(bank) && u_array.lane_b_op[i] == UOD_AOP_REF)
        count++;
    return count;
  endfunction

  function automatic string floor_op_name(bit [2:0] op);
    case (op)
      UOD_ROP_PRE:   return "PRE";
      UOD_ROP_PREA:  return "PREA";
      UOD_ROP_REFAB: return "REFAB";
      UOD_ROP_REFSB: return "REFSB";
      UOD_ROP_RFM:   return "RFM";
      UOD_ROP_ECSM:  return "ECSM";
      UOD_ROP_NRR:   return "NRR";
      default:       return "ACT";
    endcase
  endfunction

  // ==========================================================================
  // PRE and PREA after a write
  // ==========================================================================
  localparam int WRITE_BANK  = 21;
  localparam int WRITE_ROW   = 9;
  localparam int WRITE_OTHER = 2;

  task automatic write_floor_case(bit [1:0] op, bit [2:0] close_op, int gap, int index);
    string      where;
    bit         x4;
    bit         dropped;
    bit [5:0]   word;
    bit [6:0]   col;
    bit [6:0]   expected;
    bit [31:0]  open_map;
    bit [135:0] stored;
    longint     a;
    longint     w;

    x4       = u_ref.org_x4;
    word     = 6'(3 + index);
    col      = x4 ? {word, 1'(index)} : {1'b0, word};
    dropped  = (gap <= 1);
    where    = $sformatf("%s %s then %s at gap %0d", x4 ? "x4" : "x8", op == UOD_COP_WR ? "WR" : "WRM",
                         floor_op_name(close_op), gap);
    if (dropped)                expected = 7'h02;
    else if (gap < UOD_TWR_MIN) expected = 7'h01;
    else                        expected = 7'h00;

    // A second open bank outside the window, which a dropped PREA leaves open
    if (close_op == UOD_ROP_PREA) u_host.act(3'(WRITE_OTHER / 4), 2'(WRITE_OTHER % 4), 17'd100);
    u_host.act(3'(WRITE_BANK / 4), 2'(WRITE_BANK % 4), 17'(WRITE_ROW));
    a = u_host.last_cycle;
    w = a + 21;

    u_host.inject = 1;
    fork
      floor_col_at(w, op, WRITE_BANK, col, random_data(), 16'($urandom), where);
      floor_row_at(w + gap, close_op, WRITE_BANK, 17'd0, where);
    join
    u_host.inject = 0;
    if (u_ref.bank_open[WRITE_BANK] != dropped)
      check_fail($sformatf("%s: the model has bank %0d %s", where, WRITE_BANK, dropped ? "closed" : "open"));
    u_host.drain();

    // The write is in its own row whether or not the bank was closed
    stored = u_array.peek(5'(WRITE_BANK), 18'(WRITE_ROW), word);
    if (stored !== u_ref.peek(5'(WRITE_BANK), 18'(WRITE_ROW), word))
      check_fail($sformatf("%s: codeword %0d of row %0d holds %h, expected %h", where, word, WRITE_ROW, stored,
                           u_ref.peek(5'(WRITE_BANK), 18'(WRITE_ROW), word)));
    floor_viol(expected, close_op == UOD_ROP_PRE || dropped, WRITE_BANK, where);

    open_map = '0;
    if (dropped) begin
      open_map[WRITE_BANK] = 1'b1;
      if (close_op == UOD_ROP_PREA) open_map[WRITE_OTHER] = 1'b1;
    end
    floor_open(open_map, where);

    if (dropped) begin
      // Still open: a RD returns the new data, and a PRE at tWR closes it
      u_host.rd(3'(WRITE_BANK / 4), 2'(WRITE_BANK % 4), col);
      if (!u_host.last_executed) check_fail($sformatf("%s: RD to the open bank not executed in the model", where));
      if (close_op == UOD_ROP_PREA) u_host.prea();
      else                          u_host.pre(3'(WRITE_BANK / 4), 2'(WRITE_BANK % 4));
      u_host.drain();
      floor_viol(7'h00, 0, 0, {where, ", closing"});
    end else begin
      // Closed: a second PRE is no operation, and a RD is dropped
      u_host.pre(3'(WRITE_BANK / 4), 2'(WRITE_BANK % 4));
      u_host.inject = 1;
      u_host.rd(3'(WRITE_BANK / 4), 2'(WRITE_BANK % 4), col);
      u_host.inject = 0;
      if (u_host.last_executed) check_fail($sformatf("%s: RD to the closed bank executed in the model", where));
      u_host.drain();
      floor_viol(7'h02, 1, WRITE_BANK, {where, ", RD after"});
    end
    floor_open('0, {where, ", closed"});

    // Reopen the row and read the codeword back
    u_host.act(3'(WRITE_BANK / 4), 2'(WRITE_BANK % 4), 17'(WRITE_ROW));
    u_host.rd(3'(WRITE_BANK / 4), 2'(WRITE_BANK % 4), col);
    u_host.pre(3'(WRITE_BANK / 4), 2'(WRITE_BANK % 4));
    u_host.drain();
    floor_viol(7'h00, 0, 0, {where, ", read back"});
    $display("tb: %s checked", where);
  endtask

  task automatic test_pre_write_floor();
    bit [1:0] ops [2];
    bit [2:0] closes [2];
    int       index;
    start_block(6);
    floor_minima();
    ops    = '{UOD_COP_WR, UOD_COP_WRM};
    closes = '{UOD_ROP_PRE, UOD_ROP_PREA};
    index  = 0;
    // The issue's case first: WR, then PRE one cycle later
    write_floor_case(UOD_COP_WR, UOD_ROP_PRE, 1, index++);
    foreach (ops[i])
      foreach (closes[j])
        for (int gap = 0; gap <= 4; gap++) write_floor_case(ops[i], closes[j], gap, index++);
  endtask

  // ==========================================================================
  // PRE and PREA after an ACT
  // ==========================================================================
  localparam int COUNT_BANK  = 14;
  localparam int COUNT_ROW   = 37;
  localparam int COUNT_OTHER = 20;
  localparam int OTHER_ROW   = 44;

  int count_acts [bit [22:0]];

  function automatic void count_expect(int bank, int row);
    bit [22:0] key;
    key = {5'(bank), 18'(row)};
    if (!count_acts.exists(key)) count_acts[key] = 0;
    count_acts[key]++;
  endfunction

  function automatic void count_check(int bank, int row, string where);
    bit [22:0] key;
    int        expected;
    key      = {5'(bank), 18'(row)};
    expected = count_acts.exists(key) ? count_acts[key] : 0;
    if (u_array.field_count(5'(bank), 18'(row)) != expected)
      check_fail($sformatf("%s: bank %0d row %0d counter field holds %0d, expected %0d executed ACTs", where, bank,
                           row, u_array.field_count(5'(bank), 18'(row)), expected));
  endfunction

  task automatic act_floor_case(bit [2:0] close_op, int gap);
    string     where;
    bit        dropped;
    bit [31:0] open_map;
    longint    a;

    dropped = (gap == 1);
    where   = $sformatf("ACT then %s at gap %0d", floor_op_name(close_op), gap);
    u_host.act(3'(COUNT_BANK / 4), 2'(COUNT_BANK % 4), 17'(COUNT_ROW));
    a = u_host.last_cycle;
    count_expect(COUNT_BANK, COUNT_ROW);
    u_host.inject = 1;
    floor_row_at(a + gap, close_op, COUNT_BANK, 17'd0, where);
    u_host.inject = 0;
    u_host.drain();
    floor_viol(dropped ? 7'h02 : 7'h01, close_op == UOD_ROP_PRE || dropped, COUNT_BANK, where);
    open_map = '0;
    open_map[COUNT_BANK] = dropped;
    floor_open(open_map, where);
    if (dropped) begin
      u_host.pre(3'(COUNT_BANK / 4), 2'(COUNT_BANK % 4));
      u_host.drain();
      floor_viol(7'h00, 0, 0, {where, ", closing"});
    end else begin
      u_host.pre(3'(COUNT_BANK / 4), 2'(COUNT_BANK % 4));
      u_host.drain();
      floor_viol(7'h00, 0, 0, {where, ", second PRE"});
    end
    count_check(COUNT_BANK, COUNT_ROW, where);
    $display("tb: %s checked", where);
  endtask

  // A PREA with one bank in the ACT window and, in the second case, a lower
  // bank in the write window: the lowest bank in a window is latched
  task automatic act_floor_prea_two(bit write_first, string where);
    longint    a;
    bit [31:0] open_map;
    u_host.act(3'(COUNT_BANK / 4), 2'(COUNT_BANK % 4), 17'(COUNT_ROW));
    count_expect(COUNT_BANK, COUNT_ROW);
    a = u_host.last_cycle;
    u_host.inject = 1;
    if (write_first) begin
      fork
        floor_row_at(a + 10, UOD_ROP_ACT, COUNT_OTHER, 17'(OTHER_ROW), where);
        floor_col_at(a + 10, UOD_COP_WR, COUNT_BANK, 7'd5, random_data(), 16'h0000, where);
      join
    end else floor_row_at(a + 10, UOD_ROP_ACT, COUNT_OTHER, 17'(OTHER_ROW), where);
    count_expect(COUNT_OTHER, OTHER_ROW);
    floor_row_at(a + 11, UOD_ROP_PREA, 0, 17'd0, where);
    u_host.inject = 0;
    u_host.drain();
    floor_viol(7'h02, 1, write_first ? COUNT_BANK : COUNT_OTHER, where);
    open_map = '0;
    open_map[COUNT_BANK]  = 1'b1;
    open_map[COUNT_OTHER] = 1'b1;
    floor_open(open_map, where);
    u_host.prea();
    u_host.drain();
    floor_viol(7'h00, 0, 0, {where, ", closing"});
    floor_open('0, {where, ", closed"});
    count_check(COUNT_BANK, COUNT_ROW, where);
    count_check(COUNT_OTHER, OTHER_ROW, where);
    $display("tb: %s checked", where);
  endtask

  task automatic test_pre_act_floor();
    bit [2:0] closes [2];
    start_block(6);
    floor_minima();
    count_acts.delete();
    if (u_array.field_count(5'(COUNT_BANK), 18'(COUNT_ROW)) != 0)
      check_fail("the counter field is not zero after the sweep");
    closes = '{UOD_ROP_PRE, UOD_ROP_PREA};
    // The issue's case first: PRE one cycle after the ACT
    act_floor_case(UOD_ROP_PRE, 1);
    act_floor_case(UOD_ROP_PREA, 1);
    for (int round = 0; round < 2; round++)
      foreach (closes[j])
        for (int gap = 1; gap <= 4; gap++) act_floor_case(closes[j], gap);
    act_floor_prea_two(1'b0, "PREA one cycle after an ACT of a second bank");
    act_floor_prea_two(1'b1, "PREA one cycle after an ACT and a WR to a lower bank");
  endtask

  // ==========================================================================
  // Slot commands after a PRE or PREA
  // ==========================================================================
  localparam int SLOT_BANK      = 8;
  localparam int SLOT_THRESHOLD = 40;
  localparam int TABLE_ROW      = 50;

  int slot_case;

  // Work for lane B in bank 8, and the row that the step is expected on
  task automatic slot_work(bit [2:0] op, output int row);
    longint a;
    row = 0;
    case (op)
      UOD_ROP_RFM: begin
        // A table entry from three activations of one row
        for (int i = 0; i < 3; i++) begin
          u_host.act(3'(SLOT_BANK / 4), 2'(SLOT_BANK % 4), 17'(TABLE_ROW));
          a = u_host.last_cycle;
          goto_cycle(a + 14);
          u_host.pre(3'(SLOT_BANK / 4), 2'(SLOT_BANK % 4));
        end
        row = TABLE_ROW;
      end
      UOD_ROP_NRR: row = 300 + 8 * slot_case;
      UOD_ROP_ECSM: begin
        row = 200 + slot_case;
        u_host.regw_n(UOD_REG_ECS_POS, 4, {4'd0, 17'(row), 5'(SLOT_BANK), 6'(slot_case)});
        u_ref.ecs_pos_known = 0;
      end
      default: begin
        // A row one activation below hot, so that the ACT before the PRE
        // makes it pending work of the bank
        row = 600 + 8 * slot_case;
        u_array.preset_count(5'(SLOT_BANK), 18'(row), SLOT_THRESHOLD - 4 - 1);
      end
    endcase
  endtask

  function automatic bit [31:0] slot_cover(bit [2:0] op);
    return u_ref.slot_banks(op, 3'(SLOT_BANK / 4), 2'(SLOT_BANK % 4));
  endfunction

  function automatic int slot_lowest(bit [31:0] banks);
    for (int b = 0; b < 32; b++) if (banks[b]) return b;
    return -1;
  endfunction

  // The maintenance of one executed slot in cycle s
  task automatic slot_done_check(bit [2:0] op, int row, longint s, int pointer_before, string where);
    int        length;
    longint    first;
    bit [31:0] value;
    length = u_ref.slot_length(op);
    first  = floor_lane_b(SLOT_BANK, s, s + length, 1'b1);
    case (op)
      UOD_ROP_ECSM: begin
        if (first < 0) check_fail($sformatf("%s: no lane B ACT in bank %0d", where, SLOT_BANK));
        for (int i = 0; i < u_array.lane_b_cycle.size(); i++)
          if (u_array.lane_b_cycle[i] >= s && u_array.lane_b_cycle[i] < s + length &&
              u_array.lane_b_op[i] == UOD_AOP_ACT &&
              (u_array.lane_b_bank[i] != 5'(SLOT_BANK) || u_array.lane_b_row[i] != 18'(row)))
            check_fail($sformatf("%s: lane B ACT of bank %0d row %0d, expected bank %0d row %0d alone", where,
                                 u_array.lane_b_bank[i], u_array.lane_b_row[i], SLOT_BANK, row));
        u_host.regr_n(UOD_REG_ECS_POS, 4, value);
        if (value[27:0] != {17'(row), 5'(SLOT_BANK), 6'(slot_case + 1)})
          check_fail($sformatf("%s: ECS_POS %h, expected %h after one codeword", where, value,
                               {4'd0, 17'(row), 5'(SLOT_BANK), 6'(slot_case + 1)}));
      end
      default: begin
        check_step(SLOT_BANK, row, s, s + length, where);
        if (u_array.field_count(5'(SLOT_BANK), 18'(row)) != 1)
          check_fail($sformatf("%s: row %0d counter field holds %0d after the step, expected 1", where, row,
                               u_array.field_count(5'(SLOT_BANK), 18'(row))));
      end
    endcase
    if (op == UOD_ROP_REFSB || op == UOD_ROP_REFAB) begin
      if (floor_lane_b_refs(SLOT_BANK, s, s + length) != 1)
        check_fail($sformatf("%s: %0d lane B REFs of bank %0d, expected 1", where,
                             floor_lane_b_refs(SLOT_BANK, s, s + length), SLOT_BANK));
      u_host.regr_n(UOD_REG_REF_PTR, 2, value);
      if (int'(value[13:0]) != pointer_before + 1)
        check_fail($sformatf("%s: REF_PTR %0d, expected %0d", where, value[13:0], pointer_before + 1));
    end
  endtask

  task automatic slot_floor_case(bit [2:0] op, bit [2:0] close_op, int gap);
    string     where;
    bit        dropped;
    bit [31:0] covered;
    bit [31:0] value;
    int        row;
    int        fbank;
    int        pointer;
    longint    a;
    longint    t;
    longint    s;
    longint    first;

    dropped = (gap == 1);
    covered = slot_cover(op);
    where   = $sformatf("%s then %s at gap %0d", floor_op_name(close_op), floor_op_name(op), gap);
    slot_work(op, row);
    u_host.regw(UOD_REG_REF_SEL, 8'(SLOT_BANK));
    u_host.regr_n(UOD_REG_REF_PTR, 2, value);
    pointer = value[13:0];

    u_host.act(3'(SLOT_BANK / 4), 2'(SLOT_BANK % 4),
               17'((op == UOD_ROP_RFM || op == UOD_ROP_REFAB || op == UOD_ROP_REFSB) ? row : 100 + slot_case));
    a = u_host.last_cycle;
    t = a + 15;
    u_host.inject = 1;
    floor_row_at(t, close_op, SLOT_BANK, 17'd0, where);
    floor_row_at(t + gap, op, SLOT_BANK, 17'(row), where);
    u_host.inject = 0;
    if (u_host.last_executed == dropped)
      check_fail($sformatf("%s: the model %s the slot command", where, dropped ? "executed" : "dropped"));

    if (dropped) begin
      // State flag, nothing on lane B, and the same command once tRP has
      // passed does the work
      fbank = (close_op == UOD_ROP_PRE) ? SLOT_BANK : slot_lowest(covered);
      floor_viol(7'h02, 1, fbank, where);
      u_host.row_issue(op, 3'(SLOT_BANK / 4), 2'(SLOT_BANK % 4), 17'(row));
      s = u_host.last_cycle;
      if (!u_host.last_executed) check_fail($sformatf("%s: the later %s was not executed in the model", where,
                                                      floor_op_name(op)));
      for (int b = 0; b < 32; b++)
        if (covered[b] && floor_lane_b(b, t, s + 1, 1'b0) >= 0)
          check_fail($sformatf("%s: lane B operation on bank %0d in cycle %0d after the dropped command", where, b,
                               floor_lane_b(b, t, s + 1, 1'b0)));
    end else begin
      s = t + gap;
    end

    goto_cycle(s + u_ref.slot_length(op) + 8);
    if (!dropped) floor_viol(7'h01, op == UOD_ROP_RFM || op == UOD_ROP_NRR, SLOT_BANK, where);
    else          floor_viol(7'h00, 0, 0, {where, ", later command"});
    first = floor_lane_b(SLOT_BANK, t, s + u_ref.slot_length(op), 1'b1);
    if (first >= 0 && first - (t + UOD_ROWA_OFS) < UOD_ARR_TRP)
      check_fail($sformatf("%s: lane B ACT of bank %0d in cycle %0d, %0d cycles after the lane A PRE", where,
                           SLOT_BANK, first, first - (t + UOD_ROWA_OFS)));
    slot_done_check(op, row, s, pointer, where);

    // Alert and pending work end with the step
    while (alert === 1'b1 && cycle < s + 2000) @(posedge clk);
    if (alert === 1'b1) check_fail($sformatf("%s: alert still high", where));
    repeat (4) @(posedge clk);
    #0.2ns;
    $display("tb: %s checked, lane B's first ACT of bank %0d %0d cycles after the lane A PRE", where, SLOT_BANK,
             first < 0 ? -1 : first - (t + UOD_ROWA_OFS));
    slot_case++;
  endtask

  task automatic slot_floor_start();
    start_block(6);
    floor_minima();
    set_threshold(SLOT_THRESHOLD, 1'b1);
  endtask

  task automatic test_slot_after_pre();
    bit [2:0] ops [5];
    bit [2:0] closes [2];
    slot_case = 0;
    slot_floor_start();
    // The issue's case first: PRE of bank 8, RFM one cycle later
    slot_floor_case(UOD_ROP_RFM, UOD_ROP_PRE, 1);
    ops    = '{UOD_ROP_RFM, UOD_ROP_NRR, UOD_ROP_ECSM, UOD_ROP_REFSB, UOD_ROP_REFAB};
    closes = '{UOD_ROP_PRE, UOD_ROP_PREA};
    foreach (ops[i])
      foreach (closes[j]) begin
        // A reset gives every bank its refresh credit back
        if (i != 0 || j != 0) slot_floor_start();
        if (ops[i] == UOD_ROP_ECSM) u_host.regw(UOD_REG_ECS_CTL, {6'd0, UOD_ECS_MANUAL});
        for (int gap = 1; gap <= 3; gap++) slot_floor_case(ops[i], closes[j], gap);
      end
  endtask
