// ============================================================================
// uod_tests_log_edge.sv : errant-address log edges and test-mode timing
// ============================================================================

  // ==========================================================================
  // Expected log, worked by hand from the log's rules
  // ==========================================================================
  // The tests below call these steps in the order in which the block applies
  // them, so that each test states its own expectation of every entry and
  // counter. The steps take the array word that the read decoded.
  typedef struct {
    bit        valid;
    bit        current;
    bit        ue;
    bit        written;
    int        rank;
    int        count;
    bit [7:0]  syndrome;
    bit [1:0]  source;
    bit [5:0]  col;
    bit [16:0] row;
    bit [4:0]  bank;
    bit [4:0]  tag;
  } edge_slot_t;

  localparam bit [1:0] SOURCE_HOST_READ = 2'd0;
  localparam bit [1:0] SOURCE_WRITE     = 2'd1;
  localparam bit [1:0] SOURCE_ECS       = 2'd2;
  localparam int       COUNTER_MAX      = 65535;
  localparam int       OCCURRENCE_MAX   = 255;

  edge_slot_t edge_slots [UOD_LOG_ENTRIES];
  int         edge_events;
  int         edge_lost;
  int         edge_missed;
  bit         edge_enabled;

  function automatic bit [4:0] edge_tag(bit [17:0] prow);
    return prow[UOD_PROW_SPARE] ? 5'h10 + 5'(prow[3:0]) : 5'h00;
  endfunction

  function automatic void edge_clear();
    for (int i = 0; i < UOD_LOG_ENTRIES; i++) edge_slots[i] = '{default: 0};
    edge_events = 0;
    edge_lost   = 0;
    edge_missed = 0;
  endfunction

  function automatic void edge_reset();
    edge_clear();
    edge_enabled = 1;
  endfunction

  function automatic bit edge_same(int i, bit [4:0] bank, bit [16:0] row, bit [5:0] col, bit [4:0] tag);
    return edge_slots[i].valid && edge_slots[i].bank == bank && edge_slots[i].row == row &&
           edge_slots[i].col == col && edge_slots[i].tag == tag;
  endfunction

  // Errant read outcome of a decoded word: 0 not an event, 1 corrected, 2
  // uncorrectable. A qualified half mark is no event in x4.
  function automatic int edge_outcome(bit [135:0] word);
    bit [1:0] unknown;
    if (u_ref.syndrome(word) == 8'h00) return 0;
    unknown = unknown_halves(word, u_ref.org_x4);
    if (unknown == 2'b01 || unknown == 2'b10) return 0;
    return (unknown == 2'b11) ? 2 : 1;
  endfunction

  function automatic void edge_event(bit [4:0] bank, bit [16:0] row, bit [5:0] col, bit [4:0] tag, bit [135:0] word,
                                     bit [1:0] source);
    int outcome;
    int hit;
    int slot;
    outcome = edge_outcome(word);
    if (outcome == 0) return;
    if (!edge_enabled) begin
      if (edge_missed < COUNTER_MAX) edge_missed++;
      return;
    end
    if (edge_events < COUNTER_MAX) edge_events++;

    hit = -1;
    for (int i = 0; i < UOD_LOG_ENTRIES; i++)
      if (edge_slots[i].current && edge_same(i, bank, row, col, tag)) hit = i;

    if (hit >= 0) begin
      for (int i = 0; i < UOD_LOG_ENTRIES; i++)
        if (edge_slots[i].valid && edge_slots[i].rank < edge_slots[hit].rank) edge_slots[i].rank++;
      edge_slots[hit].rank     = 0;
      edge_slots[hit].ue       = edge_slots[hit].ue || outcome == 2;
      edge_slots[hit].syndrome = u_ref.syndrome(word);
      edge_slots[hit].source   = source;
      if (edge_slots[hit].written) begin
        if (edge_slots[hit].count < OCCURRENCE_MAX) edge_slots[hit].count++;
        edge_slots[hit].written = 0;
      end
      return;
    end

    // Lowest empty slot, or the slot of rank 15 whose address is lost
    slot = -1;
    for (int i = UOD_LOG_ENTRIES - 1; i >= 0; i--) if (!edge_slots[i].valid) slot = i;
    if (slot < 0) begin
      for (int i = 0; i < UOD_LOG_ENTRIES; i++) if (edge_slots[i].rank == UOD_LOG_ENTRIES - 1) slot = i;
      if (edge_lost < COUNTER_MAX) edge_lost++;
    end
    for (int i = 0; i < UOD_LOG_ENTRIES; i++) if (i != slot && edge_slots[i].valid) edge_slots[i].rank++;
    edge_slots[slot] = '{valid: 1, current: 1, ue: outcome == 2, written: 0, rank: 0, count: 1,
                         syndrome: u_ref.syndrome(word), source: source, col: col, row: row, bank: bank, tag: tag};
  endfunction

  function automatic void edge_write(bit [4:0] bank, bit [16:0] row, bit [5:0] col, bit [4:0] tag);
    for (int i = 0; i < UOD_LOG_ENTRIES; i++) if (edge_same(i, bank, row, col, tag)) edge_slots[i].written = 1;
  endfunction

  function automatic void edge_repair(bit [4:0] bank, bit [16:0] row, bit [4:0] tag);
    for (int i = 0; i < UOD_LOG_ENTRIES; i++)
      if (edge_slots[i].valid && edge_slots[i].bank == bank && edge_slots[i].row == row && edge_slots[i].tag == tag)
        edge_slots[i].current = 0;
  endfunction

  // A release marks every entry of the released row outside the soft spares
  function automatic void edge_release(bit [4:0] bank, bit [16:0] row);
    for (int i = 0; i < UOD_LOG_ENTRIES; i++)
      if (edge_slots[i].valid && edge_slots[i].bank == bank && edge_slots[i].row == row &&
          !(edge_slots[i].tag[4] && edge_slots[i].tag[3:0] >= UOD_NUM_HARD))
        edge_slots[i].current = 0;
  endfunction

  function automatic bit [63:0] edge_word(int slot);
    bit [63:0] word;
    word = '0;
    if (!edge_slots[slot].valid) return word;
    word[UOD_LOG_F_VALID]           = 1'b1;
    word[UOD_LOG_F_CURRENT]         = edge_slots[slot].current;
    word[UOD_LOG_F_UE]              = edge_slots[slot].ue;
    word[UOD_LOG_F_WRITTEN]         = edge_slots[slot].written;
    word[UOD_LOG_F_RANK +: 4]       = 4'(edge_slots[slot].rank);
    word[UOD_LOG_F_COUNT +: 8]      = 8'(edge_slots[slot].count);
    word[UOD_LOG_F_SYN +: 8]        = edge_slots[slot].syndrome;
    word[UOD_LOG_F_SRC +: 2]        = edge_slots[slot].source;
    word[UOD_LOG_F_COL +: 6]        = edge_slots[slot].col;
    word[UOD_LOG_F_ROW +: 17]       = edge_slots[slot].row;
    word[UOD_LOG_F_BANK +: 5]       = edge_slots[slot].bank;
    word[UOD_LOG_F_TAG +: 5]        = edge_slots[slot].tag;
    return word;
  endfunction

  function automatic string edge_text(bit [63:0] word);
    if (!word[UOD_LOG_F_VALID]) return $sformatf("%h (empty)", word);
    return $sformatf("%h (current %b ue %b written %b rank %0d count %0d syndrome %h source %0d bank %0d row %h col %0d tag %h)",
                     word, word[UOD_LOG_F_CURRENT], word[UOD_LOG_F_UE], word[UOD_LOG_F_WRITTEN],
                     word[UOD_LOG_F_RANK +: 4], word[UOD_LOG_F_COUNT +: 8], word[UOD_LOG_F_SYN +: 8],
                     word[UOD_LOG_F_SRC +: 2], word[UOD_LOG_F_BANK +: 5], word[UOD_LOG_F_ROW +: 17],
                     word[UOD_LOG_F_COL +: 6], word[UOD_LOG_F_TAG +: 5]);
  endfunction

  // ==========================================================================
  // Log registers
  // ==========================================================================
  task automatic edge_entry(int slot, output bit [63:0] entry);
    bit [7:0] data;
    u_host.regw(UOD_REG_LOG_IDX, 8'(slot));
    for (int i = 0; i < 8; i++) begin
      u_host.regr(UOD_REG_LOG_ENTRY + 8'(i), data);
      entry[8*i +: 8] = data;
    end
  endtask

  task automatic edge_counter(bit [7:0] addr, int expected, string name, string where);
    bit [31:0] value;
    u_host.regr_n(addr, 2, value);
    if (value != 32'(expected)) check_fail($sformatf("%s: %s reads %0d, expected %0d", where, name, value, expected));
  endtask

  // Every slot and counter against the expected log
  task automatic edge_check(string where);
    bit [63:0] entry;
    bit [7:0]  control;
    int        bad;
    u_host.drain();
    edge_counter(UOD_REG_LOG_EVENTS, edge_events, "LOG_EVENTS", where);
    edge_counter(UOD_REG_LOG_LOST, edge_lost, "LOG_LOST", where);
    edge_counter(UOD_REG_LOG_MISSED, edge_missed, "LOG_MISSED", where);
    u_host.regr(UOD_REG_LOG_CTL, control);
    if (control != {7'd0, edge_enabled}) check_fail($sformatf("%s: LOG_CTL reads %h, expected %h", where, control, edge_enabled));
    // The reference model must agree with the expectation worked here, or
    // one of the two has read the log's rules wrongly
    if (u_ref.log_events() != edge_events || u_ref.log_lost() != edge_lost || u_ref.log_missed() != edge_missed)
      check_fail($sformatf("%s: reference model counters %0d %0d %0d, expected %0d %0d %0d", where, u_ref.log_events(),
                           u_ref.log_lost(), u_ref.log_missed(), edge_events, edge_lost, edge_missed));
    for (int slot = 0; slot < UOD_LOG_ENTRIES; slot++)
      if (u_ref.log_entry(slot) !== edge_word(slot))
        check_fail($sformatf("%s: reference model slot %0d holds %s, expected %s", where, slot,
                             edge_text(u_ref.log_entry(slot)), edge_text(edge_word(slot))));
    bad = 0;
    for (int slot = 0; slot < UOD_LOG_ENTRIES; slot++) begin
      edge_entry(slot, entry);
      if (entry !== edge_word(slot)) begin
        bad++;
        check_fail($sformatf("%s: slot %0d reads %s, expected %s", where, slot, edge_text(entry),
                             edge_text(edge_word(slot))));
      end
    end
    if (bad == 0) $display("tb: %s: log of %0d events checked", where, edge_events);
  endtask

  task automatic edge_log_clear();
    u_host.regw(UOD_REG_LOG_CMD, 8'h01);
    edge_clear();
    repeat (2) @(posedge clk);
    #0.2ns;
  endtask

  // ==========================================================================
  // Host steps that also update the expected log
  // ==========================================================================
  function automatic bit [5:0] edge_codeword(bit [6:0] col);
    return u_ref.org_x4 ? col[6:1] : col[5:0];
  endfunction

  function automatic bit [135:0] edge_open_word(int bank, bit [6:0] col);
    return u_array.peek(5'(bank), u_ref.bank_prow[bank], edge_codeword(col));
  endfunction

  // A read of an open bank whose codeword no write in flight will change
  task automatic edge_read(int bank, bit [6:0] col);
    bit [135:0] word;
    word = edge_open_word(bank, col);
    u_host.rd(3'(bank / 4), 2'(bank % 4), col);
    if (!u_host.last_executed) check_fail($sformatf("RD to bank %0d col %0d dropped", bank, col));
    edge_event(5'(bank), u_ref.bank_lrow[bank], edge_codeword(col), edge_tag(u_ref.bank_prow[bank]), word,
               SOURCE_HOST_READ);
  endtask

  // A write of an open bank, with the event of its own old-codeword read on
  // the masked-write path and then the written bit of its write-back
  task automatic edge_host_write(int bank, bit [6:0] col, bit masked, bit [127:0] data, bit [15:0] mask);
    bit [135:0] word;
    word = edge_open_word(bank, col);
    if (masked) u_host.wrm(3'(bank / 4), 2'(bank % 4), col, data, mask);
    else u_host.wr(3'(bank / 4), 2'(bank % 4), col, data);
    if (!u_host.last_executed) check_fail($sformatf("write to bank %0d col %0d dropped", bank, col));
    if (masked || u_ref.org_x4)
      edge_event(5'(bank), u_ref.bank_lrow[bank], edge_codeword(col), edge_tag(u_ref.bank_prow[bank]), word,
                 SOURCE_WRITE);
    edge_write(5'(bank), u_ref.bank_lrow[bank], edge_codeword(col), edge_tag(u_ref.bank_prow[bank]));
  endtask

  task automatic edge_reg_at(longint at, bit write, bit [7:0] addr, bit [7:0] data, output bit [7:0] result);
    goto_cycle(at);
    if (write) u_host.regw(addr, data);
    else u_host.regr(addr, result);
    if (u_host.reg_cycle != at)
      check_fail($sformatf("register access to %h in cycle %0d, intended %0d", addr, u_host.reg_cycle, at));
  endtask

  task automatic edge_col_at(longint at, bit [1:0] op, int bank, bit [6:0] col, bit [127:0] data, bit [15:0] mask);
    goto_cycle(at);
    case (op)
      UOD_COP_RD:  u_host.rd(3'(bank / 4), 2'(bank % 4), col);
      UOD_COP_WR:  u_host.wr(3'(bank / 4), 2'(bank % 4), col, data);
      default:     u_host.wrm(3'(bank / 4), 2'(bank % 4), col, data, mask);
    endcase
    if (u_host.last_cycle != at || !u_host.last_executed)
      check_fail($sformatf("column op %0d to bank %0d in cycle %0d (executed %b), intended %0d", op, bank,
                           u_host.last_cycle, u_host.last_executed, at));
  endtask

  // A clean codeword with random data, then one flip
  function automatic bit [135:0] edge_plant(int bank, bit [17:0] prow, bit [5:0] col, int position);
    plant_word(5'(bank), prow, col, u_ref.encode(random_data()));
    if (position >= 0) plant_flip(5'(bank), prow, col, position);
    return u_array.peek(5'(bank), prow, col);
  endfunction

  function automatic bit [7:0] edge_log_ctl_value();
    return {7'd0, edge_enabled};
  endfunction

  // ==========================================================================
  // Repair of a logged row: soft, release and hard, with the row open
  // ==========================================================================
  task automatic test_log_repair();
    localparam int        BANK = 9;
    localparam bit [16:0] ROW  = 17'h00321;
    localparam bit [5:0]  COL  = 6'd5;
    bit [2:0]  bg;
    bit [1:0]  ba;
    bit [17:0] prow;

    bg = 3'(BANK / 4);
    ba = 2'(BANK % 4);
    start_block(2);
    edge_reset();

    // Error on the normal row, read twice: one occurrence
    u_host.act(bg, ba, ROW);
    edge_host_write(BANK, COL, 1'b0, random_data(), '0);
    u_host.drain();
    plant_flip(5'(BANK), {1'b0, ROW}, COL, 17);
    edge_read(BANK, COL);
    u_host.drain();
    edge_read(BANK, COL);
    edge_check("error on the normal row");

    // Soft repair committed while the row is open: reads before the
    // precharge, the first one right behind the commit, still hit slot 0
    u_host.regw(UOD_REG_RPR_BANK, 8'(BANK));
    u_host.regw_n(UOD_REG_SPPR_ROW, 3, {15'd0, ROW});
    edge_read(BANK, COL);
    prow = u_ref.map_row(5'(BANK), ROW);
    if (prow != spare_row(8)) check_fail($sformatf("soft repair maps row %h to %h in the model, expected spare 8", ROW, prow));
    edge_repair(5'(BANK), ROW, edge_tag(prow));
    settle_repair();
    edge_read(BANK, COL);
    edge_check("soft repair with the row open");

    // After the precharge the row is on spare 8, where a new error makes a
    // new entry and slot 0 stays current
    u_host.pre(bg, ba);
    act_expect(BANK, ROW, spare_row(8), "soft repair");
    edge_host_write(BANK, COL, 1'b0, random_data(), '0);
    u_host.drain();
    plant_flip(5'(BANK), spare_row(8), COL, 100);
    edge_read(BANK, COL);
    edge_check("error on spare 8");

    // Release with the row open on spare 8: its read still hits slot 1, and
    // slot 0, of the normal row, reads current 0
    u_host.regw(UOD_REG_RPR_BANK, 8'(BANK));
    u_host.regw(UOD_REG_RPR_CMD, 8'h01);
    edge_read(BANK, COL);
    edge_release(5'(BANK), ROW);
    settle_repair();
    edge_check("release with the row open");

    // A fresh error on the normal row makes a new entry. The write before it
    // sets the written bit of slot 0, which is valid but no longer current.
    u_host.pre(bg, ba);
    act_expect(BANK, ROW, {1'b0, ROW}, "release");
    edge_host_write(BANK, COL, 1'b0, random_data(), '0);
    u_host.drain();
    plant_flip(5'(BANK), {1'b0, ROW}, COL, 131);
    edge_read(BANK, COL);
    edge_check("error on the normal row after the release");

    // Hard repair with the row open: reads up to the precharge hit slot 2
    hard_repair(BANK, ROW);
    prow = u_ref.map_row(5'(BANK), ROW);
    if (!prow[UOD_PROW_SPARE] || prow[3:0] >= UOD_NUM_HARD)
      check_fail($sformatf("hard repair maps row %h to %h in the model, expected a hard spare", ROW, prow));
    edge_repair(5'(BANK), ROW, edge_tag(prow));
    edge_read(BANK, COL);
    edge_check("hard repair with the row open");

    u_host.pre(bg, ba);
    act_expect(BANK, ROW, prow, "hard repair");
    edge_host_write(BANK, COL, 1'b0, random_data(), '0);
    u_host.drain();
    plant_flip(5'(BANK), prow, COL, 64);
    edge_read(BANK, COL);
    edge_check("error on the hard spare");

    // A second soft repair takes soft entry 0 again and maps the row back to
    // spare 8, so slot 1 reads current 0 and the error still on spare 8
    // makes a new entry
    u_host.pre(bg, ba);
    soft_repair(BANK, ROW);
    prow = u_ref.map_row(5'(BANK), ROW);
    if (prow != spare_row(8)) check_fail($sformatf("second soft repair maps row %h to %h in the model", ROW, prow));
    edge_repair(5'(BANK), ROW, edge_tag(prow));
    act_expect(BANK, ROW, spare_row(8), "second soft repair");
    edge_read(BANK, COL);
    edge_check("second soft repair");

    // Release with the row open on spare 8 while the hard entry is live. The
    // entries of the normal row (slot 2) and of the hard spare (slot 3) read
    // current 0, although the row now maps to the hard spare. Slot 4, of
    // spare 8, stays current and the open row still hits it.
    u_host.regw(UOD_REG_RPR_BANK, 8'(BANK));
    u_host.regw(UOD_REG_RPR_CMD, 8'h01);
    edge_read(BANK, COL);
    edge_release(5'(BANK), ROW);
    settle_repair();
    edge_check("release with a hard entry live");

    // The error still on the hard spare then makes a new entry
    u_host.pre(bg, ba);
    prow = u_ref.map_row(5'(BANK), ROW);
    act_expect(BANK, ROW, prow, "release to the hard spare");
    edge_read(BANK, COL);
    edge_check("error on the hard spare after the release");
    u_host.pre(bg, ba);
  endtask

  // ==========================================================================
  // Sources: host read, masked and x4 writes, forwarding, ECS
  // ==========================================================================
  task automatic test_log_sources();
    localparam int        BANK = 6;
    localparam bit [16:0] ROW  = 17'd100;
    bit         x4;
    bit [2:0]   bg;
    bit [1:0]   ba;
    bit [135:0] word;
    bit [135:0] stored;
    bit [127:0] data;
    bit [15:0]  keep;
    bit [28:0]  place;
    bit [135:0] planted [bit [28:0]];
    int         first;
    int         second;
    longint     first_cycle;
    int         slots;

    bg = 3'(BANK / 4);
    ba = 2'(BANK % 4);
    start_block(2);
    x4 = u_ref.org_x4;
    require_org(x4);
    write_minima_floor();
    edge_reset();
    u_host.act(bg, ba, ROW);

    // Host read of a single flip (source 0), both halves in x4
    word = edge_plant(BANK, {1'b0, ROW}, 6'd0, 40);
    edge_read(BANK, 7'd0);
    if (x4) edge_read(BANK, 7'd1);
    edge_check("host read");

    // Masked write onto a flip (source 1): the read returns the merged
    // corrected data, and the write-back sets the written bit in the event's
    // own cycle
    word = edge_plant(BANK, {1'b0, ROW}, 6'd1, 9);
    data = random_data();
    if (x4) begin
      edge_host_write(BANK, {6'd1, 1'b0}, 1'b1, {64'd0, data[63:0]}, 16'h005A);
      u_host.drain();
      stored = write_onto(word, placed(1'b0, data[63:0]), half_keep(1'b0, 8'h5A), 1'b1);
      half_check(BANK, 1, 1'b0, stored, "x4 WRM onto a flip");
      half_check(BANK, 1, 1'b1, stored, "x4 WRM onto a flip");
    end else begin
      edge_host_write(BANK, 7'd1, 1'b1, data, 16'h0F0F);
      u_host.drain();
      stored = write_onto(word, data, 16'h0F0F, 1'b0);
      whole_check(BANK, 1, stored, "WRM onto a flip");
    end
    array_check(BANK, ROW, 1, stored, "masked write onto a flip");
    edge_check("masked write onto a flip");

    // x4 WR onto a flip in the other half is an event of source 1. An x8
    // WR reads nothing and is no event.
    word = edge_plant(BANK, {1'b0, ROW}, 6'd2, 3);
    data = random_data();
    if (x4) begin
      edge_host_write(BANK, {6'd2, 1'b1}, 1'b0, {64'd0, data[63:0]}, '0);
      u_host.drain();
      stored = write_onto(word, placed(1'b1, data[63:0]), half_keep(1'b1, 8'h00), 1'b1);
      half_check(BANK, 2, 1'b0, stored, "x4 WR onto a flip");
    end else begin
      edge_host_write(BANK, 7'd2, 1'b0, data, '0);
      u_host.drain();
      stored = u_ref.encode(data);
      whole_check(BANK, 2, stored, "WR onto a flip");
    end
    array_check(BANK, ROW, 2, stored, "write onto a flip");
    edge_check("write onto a flip");

    // A masked write onto a double error that keeps bytes of both halves
    // writes P. A second masked write 1 to 4 cycles later takes it by
    // forwarding and is no event. At a gap of 5 it reads the poisoned
    // codeword from the array, an uncorrectable event that hits the entry of
    // the first write as a new occurrence.
    for (int gap = 1; gap <= 5; gap++) begin
      bit [5:0] codeword;
      codeword = 6'(8 + gap);
      generic_pair(first, second);
      word = edge_plant(BANK, {1'b0, ROW}, codeword, first);
      plant_flip(5'(BANK), {1'b0, ROW}, codeword, second);
      word = u_array.peek(5'(BANK), {1'b0, ROW}, codeword);
      data = random_data();
      if (x4) begin
        keep = half_keep(1'b0, 8'h0F);
        u_host.wrm(bg, ba, {codeword, 1'b0}, {64'd0, data[63:0]}, 16'h000F);
        stored = write_onto(word, placed(1'b0, data[63:0]), keep, 1'b1);
      end else begin
        keep = 16'h00FF;
        u_host.wrm(bg, ba, {1'b0, codeword}, data, keep);
        stored = write_onto(word, data, keep, 1'b0);
      end
      first_cycle = u_host.last_cycle;
      edge_event(5'(BANK), ROW, codeword, 5'h00, word, SOURCE_WRITE);
      edge_write(5'(BANK), ROW, codeword, 5'h00);
      if (u_ref.syndrome(stored) != UOD_POISON_SYN)
        check_fail($sformatf("gap %0d: first write stores syndrome %h, expected P", gap, u_ref.syndrome(stored)));

      data = random_data();
      if (x4) edge_col_at(first_cycle + gap, UOD_COP_WRM, BANK, {codeword, 1'b1}, {64'd0, data[63:0]}, 16'h00F0);
      else edge_col_at(first_cycle + gap, UOD_COP_WRM, BANK, {1'b0, codeword}, data, 16'hFF00);
      if (gap > UOD_COL_WR_OFS - UOD_COL_RD_OFS) edge_event(5'(BANK), ROW, codeword, 5'h00, stored, SOURCE_WRITE);
      edge_write(5'(BANK), ROW, codeword, 5'h00);
      u_host.drain();
      edge_check($sformatf("second masked write at gap %0d", gap));
    end
    u_host.pre(bg, ba);

    // ECS pass over row 0 in the row-limited test mode (source 2). A
    // corrected codeword is written back in its event's cycle.
    planted.delete();
    plant_errors(3, 0, 7, 70, -1);
    plant_errors(3, 0, 40, 130, -1);
    plant_errors(20, 0, 0, 5, -1);
    generic_pair(first, second);
    plant_errors(10, 0, 9, first, second);
    planted[{5'd3, 18'd0, 6'd7}]  = u_array.peek(5'd3, 18'd0, 6'd7);
    planted[{5'd3, 18'd0, 6'd40}] = u_array.peek(5'd3, 18'd0, 6'd40);
    planted[{5'd20, 18'd0, 6'd0}] = u_array.peek(5'd20, 18'd0, 6'd0);
    planted[{5'd10, 18'd0, 6'd9}] = u_array.peek(5'd10, 18'd0, 6'd9);
    ecs_auto_setup(0, 1);
    ecs_watch_clear(1'b0);
    ecs_refab_pass(8 * 32, slots);
    u_host.regw(UOD_REG_ECS_CTL, {6'd0, UOD_ECS_OFF});
    ecs_wait_slots();
    u_host.drain();
    // Only a flagged read is an event, so a codeword re-read after its
    // write-back adds nothing
    for (int i = 0; i < ecs_order.size(); i++) begin
      if (ecs_flags[i] == 2'b00) continue;
      place = {ecs_order[i][10:6], u_ref.map_row(ecs_order[i][10:6], ecs_order[i][27:11]), ecs_order[i][5:0]};
      if (!planted.exists(place)) begin
        check_fail($sformatf("ECS found an error at bank %0d row %0d col %0d, where none was planted", place[28:24],
                             place[23:6], place[5:0]));
        continue;
      end
      edge_event(place[28:24], ecs_order[i][27:11], place[5:0], edge_tag(place[23:6]), planted[place], SOURCE_ECS);
      if (ecs_flags[i][0]) edge_write(place[28:24], ecs_order[i][27:11], place[5:0], edge_tag(place[23:6]));
    end
    if (ecs_errors != 0) check_fail($sformatf("%0d ECS watch errors", ecs_errors));
    edge_check("ECS pass");
  endtask

  // ==========================================================================
  // Reads that are no event, and reads under bypass
  // ==========================================================================
  task automatic test_log_nonevents();
    localparam int        BANK = 14;
    localparam bit [16:0] ROW  = 17'd200;
    bit         x4;
    bit [2:0]   bg;
    bit [1:0]   ba;
    bit [127:0] data;
    bit [135:0] word;
    bit [135:0] stored;
    bit [7:0]   syndrome;
    int         first;
    int         second;
    int         events_before;

    bg = 3'(BANK / 4);
    ba = 2'(BANK % 4);
    start_block(2);
    x4 = u_ref.org_x4;
    require_org(x4);
    edge_reset();
    u_host.act(bg, ba, ROW);

    // Planted qualified marks, high then low, and a clean codeword
    plant_word(5'(BANK), {1'b0, ROW}, 6'd0, with_mark(random_data(), 2'b10));
    plant_word(5'(BANK), {1'b0, ROW}, 6'd1, with_mark(random_data(), 2'b01));
    plant_word(5'(BANK), {1'b0, ROW}, 6'd2, u_ref.encode(random_data()));
    for (int c = 0; c < 3; c++) begin
      if (x4) begin
        edge_read(BANK, {6'(c), 1'b0});
        edge_read(BANK, {6'(c), 1'b1});
      end else edge_read(BANK, 7'(c));
    end
    u_host.drain();
    if (x4 && edge_events != 0) check_fail("the expected log took a qualified half mark as an event");
    if (!x4 && edge_events != 2) check_fail("the expected log missed a half mark read in x8");
    edge_check(x4 ? "reads of qualified half marks" : "x8 reads of half-mark syndromes");

    // Mark made by a write of one half onto a double error in the other
    // half: the write is an event, the reads of both halves are not
    do begin
      first    = 64 + $urandom % 64;
      second   = 64 + $urandom % 64;
      syndrome = u_ref.h_col[first] ^ u_ref.h_col[second];
    end while (first == second || !flagged_syndrome(syndrome) || syndrome == UOD_MARK_LO_SYN ||
               syndrome == UOD_MARK_HI_SYN || syndrome == UOD_POISON_SYN);
    word = edge_plant(BANK, {1'b0, ROW}, 6'd3, first);
    plant_flip(5'(BANK), {1'b0, ROW}, 6'd3, second);
    word = u_array.peek(5'(BANK), {1'b0, ROW}, 6'd3);
    data = random_data();
    if (x4) begin
      edge_host_write(BANK, {6'd3, 1'b0}, 1'b0, {64'd0, data[63:0]}, '0);
      u_host.drain();
      stored = write_onto(word, placed(1'b0, data[63:0]), half_keep(1'b0, 8'h00), 1'b1);
      if (unknown_halves(stored, 1'b1) != 2'b10)
        check_fail($sformatf("x4 WR onto a high-half double error stores syndrome %h, expected a qualified high mark",
                             u_ref.syndrome(stored)));
      array_check(BANK, ROW, 3, stored, "x4 WR onto a double error");
      events_before = edge_events;
      half_check(BANK, 3, 1'b0, stored, "known half of a written mark");
      half_check(BANK, 3, 1'b1, stored, "marked half of a written mark");
      edge_read(BANK, {6'd3, 1'b0});
      edge_read(BANK, {6'd3, 1'b1});
      if (edge_events != events_before) check_fail("the expected log took a read of a written mark as an event");
    end else begin
      // x8: a masked write that keeps bytes writes P, and reads of P are
      // events
      edge_host_write(BANK, 7'd3, 1'b1, data, 16'hF000);
      u_host.drain();
      stored = write_onto(word, data, 16'hF000, 1'b0);
      array_check(BANK, ROW, 3, stored, "WRM onto a double error");
      edge_read(BANK, 7'd3);
    end
    edge_check("mark written over a double error");

    // P_lo without the fill, and P, are events in both organizations
    data         = random_data();
    data[63:0]   = UOD_HALF_FILL ^ 64'h0000_0100_0000_0001;
    word         = u_ref.encode(data);
    word[135:128] ^= UOD_MARK_LO_SYN;
    plant_word(5'(BANK), {1'b0, ROW}, 6'd4, word);
    plant_word(5'(BANK), {1'b0, ROW}, 6'd5, with_mark(random_data(), 2'b11));
    for (int c = 4; c < 6; c++) begin
      if (x4) begin
        edge_read(BANK, {6'(c), 1'b1});
        edge_read(BANK, {6'(c), 1'b0});
      end else edge_read(BANK, 7'(c));
    end
    edge_check("P_lo without the fill, and P");

    // Bypass: the read returns the raw data and is logged by the decoder's
    // flags, so a flip and a double error are events and a qualified half
    // mark is none
    u_host.regw(UOD_REG_ECC_CTL, 8'h01);
    word = edge_plant(BANK, {1'b0, ROW}, 6'd6, 77);
    generic_pair(first, second);
    word = edge_plant(BANK, {1'b0, ROW}, 6'd7, first);
    plant_flip(5'(BANK), {1'b0, ROW}, 6'd7, second);
    plant_word(5'(BANK), {1'b0, ROW}, 6'd8, u_ref.encode(random_data()));
    for (int c = 6; c < 9; c++) begin
      if (x4) half_check(BANK, c, 1'b1, u_array.peek(5'(BANK), {1'b0, ROW}, 6'(c)), "bypass");
      else whole_check(BANK, c, u_array.peek(5'(BANK), {1'b0, ROW}, 6'(c)), "bypass");
      edge_event(5'(BANK), ROW, 6'(c), 5'h00, u_array.peek(5'(BANK), {1'b0, ROW}, 6'(c)), SOURCE_HOST_READ);
    end
    if (x4) begin
      half_check(BANK, 0, 1'b1, u_array.peek(5'(BANK), {1'b0, ROW}, 6'd0), "bypass read of a marked half");
      half_check(BANK, 0, 1'b0, u_array.peek(5'(BANK), {1'b0, ROW}, 6'd0), "bypass read of a known half");
    end
    u_host.drain();
    u_host.regw(UOD_REG_ECC_CTL, 8'h00);
    edge_check("reads under bypass");
    u_host.pre(bg, ba);
  endtask

  // ==========================================================================
  // Requests that meet an event in one cycle
  // ==========================================================================
  // Make an errant codeword and read it, so that the log holds its entry
  task automatic edge_errant(int bank, bit [5:0] col, int position);
    void'(edge_plant(bank, u_ref.bank_prow[bank], col, position));
    edge_read(bank, 7'(col));
    u_host.drain();
  endtask

  task automatic test_log_same_cycle();
    localparam int        BANK = 17;
    localparam bit [16:0] ROW  = 17'd300;
    bit [2:0]   bg;
    bit [1:0]   ba;
    bit [135:0] word;
    bit [7:0]   data;
    bit [63:0]  entry;
    bit [63:0]  old_entry;
    bit [63:0]  new_entry;
    bit [5:0]   col;
    longint     at;
    longint     event_cycle;
    int         flip;

    bg = 3'(BANK / 4);
    ba = 2'(BANK % 4);
    start_block(2);
    require_org(1'b0);
    edge_reset();
    write_minima_floor();
    u_host.regw(UOD_REG_T_RTW, 8'd1);
    u_host.act(bg, ba, ROW);
    col = 6'd0;

    // LOG_CMD in cycle c empties the log at the end of c+1, so an event
    // applied in c+1 or later survives it and one applied in c or earlier
    // does not. The masked write's event and write-back in c+1 leave the
    // new entry written.
    for (int offset = -1; offset <= 2; offset++)
      for (int masked = 0; masked < 2; masked++) begin
        edge_errant(BANK, col, 20);
        col++;
        edge_errant(BANK, col, 21);
        col++;
        word = edge_plant(BANK, u_ref.bank_prow[BANK], col, 22);
        at   = cycle + 4;
        event_cycle = at + UOD_COL_WR_OFS;
        fork
          edge_col_at(at, masked ? UOD_COP_WRM : UOD_COP_RD, BANK, 7'(col), random_data(), 16'h00FF);
          edge_reg_at(event_cycle - offset, 1'b1, UOD_REG_LOG_CMD, 8'h01, data);
        join
        if (offset < 1) begin
          edge_event(5'(BANK), ROW, col, 5'h00, word, masked ? SOURCE_WRITE : SOURCE_HOST_READ);
          if (masked) edge_write(5'(BANK), ROW, col, 5'h00);
          edge_clear();
        end else begin
          edge_clear();
          edge_event(5'(BANK), ROW, col, 5'h00, word, masked ? SOURCE_WRITE : SOURCE_HOST_READ);
          if (masked) edge_write(5'(BANK), ROW, col, 5'h00);
        end
        col++;
        edge_check($sformatf("LOG_CMD %0d cycles before the event of a %s", offset, masked ? "WRM" : "RD"));
      end

    // A write with no event landing in the cycle of the clear, onto the
    // codeword of an entry, leaves the log empty
    edge_errant(BANK, col, 30);
    at = cycle + 4;
    fork
      edge_col_at(at, UOD_COP_WR, BANK, 7'(col), random_data(), '0);
      edge_reg_at(at + UOD_COL_WR_OFS - 1, 1'b1, UOD_REG_LOG_CMD, 8'h01, data);
    join
    edge_clear();
    col++;
    edge_check("write in the cycle of the clear");

    // LOG_CTL in cycle c decides for events applied in c+1 and later. Both
    // directions, with the event one cycle before, in and after the write's
    // cycle and one more after.
    for (int enable = 0; enable < 2; enable++)
      for (int offset = -1; offset <= 2; offset++) begin
        u_host.regw(UOD_REG_LOG_CTL, enable ? 8'h00 : 8'h01);
        edge_enabled = !enable;
        word = edge_plant(BANK, u_ref.bank_prow[BANK], col, 40 + offset);
        at   = cycle + 4;
        event_cycle = at + UOD_COL_WR_OFS;
        fork
          edge_col_at(at, UOD_COP_RD, BANK, 7'(col), '0, '0);
          edge_reg_at(event_cycle - offset, 1'b1, UOD_REG_LOG_CTL, enable ? 8'h01 : 8'h00, data);
        join
        if (offset >= 1) edge_enabled = enable;
        edge_event(5'(BANK), ROW, col, 5'h00, word, SOURCE_HOST_READ);
        edge_enabled = enable;
        col++;
        edge_check($sformatf("LOG_CTL to %0d, %0d cycles before the event", enable, offset));
      end
    u_host.regw(UOD_REG_LOG_CTL, 8'h01);
    edge_enabled = 1;
    edge_log_clear();

    // Masked write onto a flip: event and own write-back in cycle 6 leave
    // the entry written, so the next error there is a new occurrence
    word = edge_plant(BANK, u_ref.bank_prow[BANK], col, 90);
    edge_host_write(BANK, 7'(col), 1'b1, random_data(), 16'h0FF0);
    u_host.drain();
    edge_check("masked write onto a flip");
    plant_flip(5'(BANK), u_ref.bank_prow[BANK], col, 91);
    edge_read(BANK, 7'(col));
    edge_read(BANK, 7'(col));
    edge_check("second occurrence after a masked write");
    col++;

    // A write landing one cycle after the event sets the written bit after
    // the hit. One landing one cycle before it, from a WR issued a cycle
    // before the RD (a tWTR_L violation, still executed), sets it before the
    // hit, which then counts. The RD decodes the array as it was before the
    // write.
    edge_errant(BANK, col, 50);
    word = u_array.peek(5'(BANK), u_ref.bank_prow[BANK], col);
    at   = cycle + 4;
    fork
      edge_col_at(at, UOD_COP_RD, BANK, 7'(col), '0, '0);
      edge_col_at(at + 1, UOD_COP_WR, BANK, 7'(col), random_data(), '0);
    join
    edge_event(5'(BANK), ROW, col, 5'h00, word, SOURCE_HOST_READ);
    edge_write(5'(BANK), ROW, col, 5'h00);
    u_host.drain();
    edge_check("write landing one cycle after the event");

    plant_flip(5'(BANK), u_ref.bank_prow[BANK], col, 51);
    edge_read(BANK, 7'(col));
    u_host.drain();
    word = u_array.peek(5'(BANK), u_ref.bank_prow[BANK], col);
    at   = cycle + 4;
    fork
      edge_col_at(at, UOD_COP_WR, BANK, 7'(col), random_data(), '0);
      begin
        goto_cycle(at + 1);
        u_host.inject = 1;
        u_host.rd(bg, ba, 7'(col));
        u_host.inject = 0;
        if (u_host.last_cycle != at + 1) check_fail($sformatf("RD in cycle %0d, intended %0d", u_host.last_cycle, at + 1));
      end
    join
    edge_write(5'(BANK), ROW, col, 5'h00);
    edge_event(5'(BANK), ROW, col, 5'h00, word, SOURCE_HOST_READ);
    check_viol(6'h01, "RD one cycle after a WR to its codeword");
    clear_viol();
    edge_check("write landing one cycle before the event");
    col++;

    // LOG_IDX in cycle c, low byte of LOG_ENTRY in c+1: the new slot
    edge_errant(BANK, col, 60);
    col++;
    edge_errant(BANK, col, 61);
    col++;
    for (int slot = 2; slot >= 0; slot--) begin
      new_entry = edge_word(slot);
      u_host.regw(UOD_REG_LOG_IDX, 8'(slot));
      at = u_host.reg_cycle;
      u_host.regr(UOD_REG_LOG_ENTRY, data);
      if (u_host.reg_cycle != at + 1) check_fail($sformatf("low-byte read in cycle %0d, intended %0d", u_host.reg_cycle, at + 1));
      entry[7:0] = data;
      for (int i = 1; i < 8; i++) begin
        u_host.regr(UOD_REG_LOG_ENTRY + 8'(i), data);
        entry[8*i +: 8] = data;
      end
      if (entry !== new_entry)
        check_fail($sformatf("slot %0d read from the cycle after LOG_IDX: %s, expected %s", slot, edge_text(entry),
                             edge_text(new_entry)));
    end

    // Low byte read before, in and after the cycle of an event that hits
    // the slot with a new syndrome and rank. Bytes 1 to 7, read after
    // LOG_IDX has moved, return the latch.
    for (int offset = -1; offset <= 1; offset++) begin
      edge_log_clear();
      edge_errant(BANK, col, 70);
      edge_errant(BANK, col + 6'd1, 71);
      flip = 72 + offset;
      plant_word(5'(BANK), u_ref.bank_prow[BANK], col, u_ref.encode(random_data()));
      plant_flip(5'(BANK), u_ref.bank_prow[BANK], col, flip);
      word      = u_array.peek(5'(BANK), u_ref.bank_prow[BANK], col);
      old_entry = edge_word(0);
      u_host.regw(UOD_REG_LOG_IDX, 8'd0);
      at          = cycle + 4;
      event_cycle = at + UOD_COL_WR_OFS;
      fork
        edge_col_at(at, UOD_COP_RD, BANK, 7'(col), '0, '0);
        begin
          edge_reg_at(event_cycle + offset, 1'b0, UOD_REG_LOG_ENTRY, 8'h00, data);
          u_host.regw(UOD_REG_LOG_IDX, 8'd1);
          for (int i = 1; i < 8; i++) begin
            bit [7:0] byte_value;
            u_host.regr(UOD_REG_LOG_ENTRY + 8'(i), byte_value);
            entry[8*i +: 8] = byte_value;
          end
        end
      join
      entry[7:0] = data;
      edge_event(5'(BANK), ROW, col, 5'h00, word, SOURCE_HOST_READ);
      new_entry = edge_word(0);
      if (old_entry == new_entry) check_fail("the event under the latch changes nothing in its entry");
      if (entry !== (offset < 1 ? old_entry : new_entry))
        check_fail($sformatf("low byte read %0d cycles after the event: entry %s, expected %s", offset, edge_text(entry),
                             edge_text(offset < 1 ? old_entry : new_entry)));
      col += 2;
      edge_check($sformatf("latch read %0d cycles after the event", offset));
    end
    u_host.pre(bg, ba);
  endtask

  // ==========================================================================
  // Reset with entries present, and the first errant read after it
  // ==========================================================================
  task automatic test_log_reset();
    localparam int        BANK = 5;
    localparam bit [16:0] ROW  = 17'd50;
    bit [2:0]   bg;
    bit [1:0]   ba;
    bit [7:0]   data;
    bit [135:0] word;
    longint     release_cycle;

    bg = 3'(BANK / 4);
    ba = 2'(BANK % 4);
    start_block(2);
    edge_reset();
    u_host.act(bg, ba, ROW);
    for (int c = 0; c < 6; c++) edge_errant(BANK, 6'(c), 10 + c);
    u_host.regw(UOD_REG_LOG_CTL, 8'h00);
    edge_enabled = 0;
    edge_read(BANK, 7'd0);
    edge_read(BANK, 7'd1);
    u_host.regw(UOD_REG_LOG_IDX, 8'd5);
    edge_check("before the reset");
    u_host.regw(UOD_REG_LOG_CTL, 8'h01);
    edge_enabled = 1;
    u_host.regw(UOD_REG_LOG_IDX, 8'd5);

    // Errant reads in flight when the reset comes
    fork
      for (int i = 0; i < 200; i++) u_host.rd(bg, ba, 7'(i % 6));
      begin
        repeat (60 + $urandom % 20) @(posedge clk);
        #0.1ns;
      end
    join_any
    disable fork;
    u_host.flush();
    u_host.host_row_valid = 1'b0;
    u_host.host_col_valid = 1'b0;
    u_host.reg_req        = 1'b0;
    enter_reset();
    repeat (6) @(negedge clk);
    leave_reset();
    release_cycle = cycle;
    edge_reset();

    // R+2 is the first cycle that the block takes. The register port reads
    // the reset log, and a RD to the closed bank is refused with no event.
    goto_cycle(release_cycle + 2);
    u_host.inject = 1;
    fork
      u_host.regr(UOD_REG_LOG_CTL, data);
      u_host.rd(bg, ba, 7'd0);
    join
    u_host.inject = 0;
    if (u_host.reg_cycle != release_cycle + 2 || u_host.col_cycle != release_cycle + 2)
      check_fail($sformatf("first accesses after reset in cycles %0d and %0d, expected R+2 = %0d", u_host.reg_cycle,
                           u_host.col_cycle, release_cycle + 2));
    if (data != 8'h01) check_fail($sformatf("LOG_CTL reads %h in the first cycle after reset, expected 01", data));
    u_host.regr(UOD_REG_LOG_IDX, data);
    if (data != 8'h00) check_fail($sformatf("LOG_IDX reads %h after reset, expected 00", data));
    edge_check("first cycles after reset");

    u_host.regw(UOD_REG_REF_INIT, 8'h82);
    u_host.regw(UOD_REG_T_REFI, 8'hFF);
    u_host.regw(UOD_REG_T_REFI + 1, 8'hFF);
    wait_init();
    u_host.regr(UOD_REG_VIOL, data);
    if (data != 8'h02) check_fail($sformatf("VIOL %h after a RD to a closed bank in R+2, expected 02", data));
    clear_viol();

    // The first RD that the block can take, tRCD after the first ACT, finds
    // the error that the array kept through the reset
    u_host.act(bg, ba, ROW);
    word = edge_open_word(BANK, 7'd3);
    if (edge_outcome(word) != 1) check_fail("the planted error did not stay in the array through the reset");
    edge_read(BANK, 7'd3);
    if (u_host.last_cycle != u_host.row_cycle + u_ref.reg_min(UOD_REG_T_RCD, UOD_TRCD_MIN))
      check_fail($sformatf("first RD %0d cycles after the ACT, expected tRCD", u_host.last_cycle - u_host.row_cycle));
    edge_check("first errant read after reset");
    u_host.pre(bg, ba);
  endtask

  // ==========================================================================
  // Test-mode change against host writes in flight
  // ==========================================================================
  // A write of ECC_CTL, ECC_CHK or ECC_POS0 in cycle c applies to host
  // writes whose cycle 0 is c-4 or later. The host write has cycle 0 at c-6
  // to c+1. An injection that the write does not take goes to the next one.
  typedef enum int {
    CHANGE_OVERRIDE_ON,
    CHANGE_OVERRIDE_OFF,
    CHANGE_CHECK_BYTE,
    CHANGE_ARM,
    CHANGE_POSITION
  } mode_change_e;

  localparam int MODE_CHANGES = 5;
  localparam int NEW_FROM     = -4;

  task automatic test_ecc_mode_offsets();
    localparam int        BANK     = 22;
    localparam bit [16:0] ROW      = 17'd400;
    localparam bit [7:0]  CHECK_A  = 8'hA5;
    localparam bit [7:0]  CHECK_B  = 8'h3C;
    localparam bit [7:0]  POSITION_A = 8'd19;
    localparam bit [7:0]  POSITION_B = 8'd133;
    bit           x4;
    bit [2:0]     bg;
    bit [1:0]     ba;
    bit [135:0]   old_word;
    bit [135:0]   expected;
    bit [135:0]   next_expected;
    bit [135:0]   next_old;
    bit [127:0]   data;
    bit [127:0]   next_data;
    bit [15:0]    keep;
    bit [7:0]     control;
    bit [7:0]     unused;
    bit [6:0]     col;
    bit [6:0]     next_col;
    bit           half;
    bit           taken;
    int           position;
    int           trial;
    int           codeword;
    longint       change_cycle;
    mode_change_e change;

    bg = 3'(BANK / 4);
    ba = 2'(BANK % 4);
    start_block(2);
    x4 = u_ref.org_x4;
    require_org(x4);
    write_minima_floor();
    trial = 0;

    for (int c = 0; c < MODE_CHANGES; c++)
      for (int offset = -6; offset <= 1; offset++)
        for (int masked = 0; masked < 2; masked++) begin
          change   = mode_change_e'(c);
          codeword = trial % 32;
          half     = 1'(trial / 32);
          if (trial % 32 == 0) begin
            if (trial != 0) u_host.pre(bg, ba);
            u_host.act(bg, ba, ROW + 17'(trial / 32));
          end
          col      = x4 ? {6'(codeword), half} : 7'(codeword);
          next_col = x4 ? {6'(codeword + 32), half} : 7'(codeword + 32);

          // Start state of the modes
          u_host.regw(UOD_REG_ECC_CHK, CHECK_A);
          u_host.regw(UOD_REG_ECC_POS0, POSITION_A);
          case (change)
            CHANGE_OVERRIDE_OFF, CHANGE_CHECK_BYTE: u_host.regw(UOD_REG_ECC_CTL, 8'h02);
            CHANGE_POSITION:                        u_host.regw(UOD_REG_ECC_CTL, 8'h04);
            default:                                u_host.regw(UOD_REG_ECC_CTL, 8'h00);
          endcase
          old_word = u_ref.encode(random_data());
          plant_word(5'(BANK), u_ref.bank_prow[BANK], 6'(codeword), old_word);
          next_old = u_ref.encode(random_data());
          plant_word(5'(BANK), u_ref.bank_prow[BANK], 6'(codeword + 32), next_old);
          data      = random_data();
          next_data = random_data();
          keep      = masked ? 16'($urandom) : 16'h0000;
          repeat (8) @(posedge clk);
          #0.2ns;

          change_cycle = cycle + 10;
          fork
            if (masked) edge_col_at(change_cycle + offset, UOD_COP_WRM, BANK, col, data, keep);
            else edge_col_at(change_cycle + offset, UOD_COP_WR, BANK, col, data, '0);
            case (change)
              CHANGE_OVERRIDE_ON:  edge_reg_at(change_cycle, 1'b1, UOD_REG_ECC_CTL, 8'h02, unused);
              CHANGE_OVERRIDE_OFF: edge_reg_at(change_cycle, 1'b1, UOD_REG_ECC_CTL, 8'h00, unused);
              CHANGE_CHECK_BYTE:   edge_reg_at(change_cycle, 1'b1, UOD_REG_ECC_CHK, CHECK_B, unused);
              CHANGE_ARM:          edge_reg_at(change_cycle, 1'b1, UOD_REG_ECC_CTL, 8'h04, unused);
              default:             edge_reg_at(change_cycle, 1'b1, UOD_REG_ECC_POS0, POSITION_B, unused);
            endcase
          join
          // A later write, to take an injection left armed
          edge_col_at(change_cycle + 8, UOD_COP_WR, BANK, next_col, next_data, '0);
          u_host.drain();

          // Expected words by the window rule
          taken = offset >= NEW_FROM;
          if (x4) expected = write_onto(old_word, placed(half, data[63:0]), half_keep(half, masked ? keep[7:0] : 8'h00), 1'b1);
          else if (masked) expected = write_onto(old_word, data, keep, 1'b0);
          else expected = u_ref.encode(data);
          if (x4) next_expected = write_onto(next_old, placed(half, next_data[63:0]), half_keep(half, 8'h00), 1'b1);
          else next_expected = u_ref.encode(next_data);
          position   = -1;
          case (change)
            CHANGE_OVERRIDE_ON:  if (taken) expected[135:128] = CHECK_A;
            CHANGE_OVERRIDE_OFF: if (!taken) expected[135:128] = CHECK_A;
            CHANGE_CHECK_BYTE:   expected[135:128] = taken ? CHECK_B : CHECK_A;
            CHANGE_ARM: begin
              if (taken) expected[POSITION_A] = ~expected[POSITION_A];
              else next_expected[POSITION_A] = ~next_expected[POSITION_A];
            end
            default: begin
              position = taken ? POSITION_B : POSITION_A;
              expected[position] = ~expected[position];
            end
          endcase
          // The next write sees the mode as left by the change
          case (change)
            CHANGE_OVERRIDE_ON:  next_expected[135:128] = CHECK_A;
            CHANGE_CHECK_BYTE:   next_expected[135:128] = CHECK_B;
            default: ;
          endcase
          array_check(BANK, int'(u_ref.bank_prow[BANK]), codeword, expected,
                      $sformatf("%s, host write %s at %0d from the register write", change.name(),
                                masked ? "WRM" : "WR", offset));
          array_check(BANK, int'(u_ref.bank_prow[BANK]), codeword + 32, next_expected,
                      $sformatf("%s, next write after a host write at %0d", change.name(), offset));
          u_host.regr(UOD_REG_ECC_CTL, control);
          if (control[UOD_ECC_CTL_INJ_ARM]) check_fail($sformatf("%s at %0d: injection still armed", change.name(), offset));
          u_host.regw(UOD_REG_ECC_CTL, 8'h00);
          trial++;
        end
    u_host.pre(bg, ba);
  endtask
