// ============================================================================
// uod_tests_log_ecs.sv : log entries of ECS reads of spare rows
// ============================================================================

  // ==========================================================================
  // ECS on a soft spare, a hard spare and a normal row
  // ==========================================================================
  typedef struct {
    bit [16:0]  row;
    bit [5:0]   col;
    bit [17:0]  prow;
    bit [4:0]   tag;
    bit [135:0] word;
    string      name;
  } log_ecs_case_t;

  // One ECSM at the codeword of a case, then its event and write-back in the
  // expected log. A single flip must be corrected and written back.
  task automatic log_ecs_scrub(int bank, log_ecs_case_t target);
    bit [27:0] next_key;
    int        index;

    ecs_preset(ecs_key(target.row, bank, target.col));
    index = ecs_order.size();
    ecs_manual_one(ecs_key(target.row, bank, target.col), next_key);
    if (ecs_order.size() <= index) return;
    if (ecs_flags[index] != 2'b01)
      check_fail($sformatf("%s: ECS read flags %b, expected corrected", target.name, ecs_flags[index]));
    if (!ecs_last.exists({5'(bank), target.prow, target.col}))
      check_fail($sformatf("%s: ECS never read physical row %h", target.name, target.prow));

    edge_event(5'(bank), target.row, target.col, target.tag, target.word, SOURCE_ECS);
    if (ecs_flags[index][0]) edge_write(5'(bank), target.row, target.col, target.tag);
  endtask

  // The entry of a case in a scan, with its source, tag, logical row, column
  // and count checked field by field, and no entry of the same codeword
  // under any other tag
  function automatic void log_ecs_expect(log_scan_t scan, int bank, log_ecs_case_t target, bit [1:0] source,
                                         int count, string where);
    int        slot;
    bit [63:0] entry;

    slot = log_slot_of(scan, log_key(bank, target.row, target.col, target.tag));
    if (slot < 0) begin
      check_fail($sformatf("%s: %s has no entry with tag %h", where, target.name, target.tag));
      foreach (scan.entries[i])
        if (log_valid(scan.entries[i])) $display("tb: %s: slot %0d %s", where, i, edge_text(scan.entries[i]));
      return;
    end
    entry = scan.entries[slot];
    if (entry[UOD_LOG_F_SRC +: 2] != source)
      check_fail($sformatf("%s: %s entry source %0d, expected %0d", where, target.name, entry[UOD_LOG_F_SRC +: 2],
                           source));
    if (entry[UOD_LOG_F_TAG +: UOD_LOG_TAG_W] != target.tag)
      check_fail($sformatf("%s: %s entry tag %h, expected %h", where, target.name,
                           entry[UOD_LOG_F_TAG +: UOD_LOG_TAG_W], target.tag));
    if (entry[UOD_LOG_F_ROW +: UOD_ROW_W] != target.row || entry[UOD_LOG_F_COL +: UOD_COL_W] != target.col ||
        entry[UOD_LOG_F_BANK +: UOD_BANK_W] != 5'(bank))
      check_fail($sformatf("%s: %s entry %s, expected bank %0d row %h col %0d", where, target.name, edge_text(entry),
                           bank, target.row, target.col));
    if (log_count(entry) != count)
      check_fail($sformatf("%s: %s entry count %0d, expected %0d", where, target.name, log_count(entry), count));

    foreach (scan.entries[i])
      if (i != slot && log_valid(scan.entries[i]) &&
          scan.entries[i][UOD_LOG_F_BANK +: UOD_BANK_W] == 5'(bank) &&
          scan.entries[i][UOD_LOG_F_ROW +: UOD_ROW_W] == target.row &&
          scan.entries[i][UOD_LOG_F_COL +: UOD_COL_W] == target.col)
        check_fail($sformatf("%s: %s has a second entry in slot %0d, %s", where, target.name, i,
                             edge_text(scan.entries[i])));
  endfunction

  task automatic test_log_ecs_spare();
    localparam int K    = 2;
    localparam int BANK = 13;
    log_ecs_case_t cases [3];
    log_scan_t     scan;
    int            hard_next;
    bit [2:0]      bg;
    bit [1:0]      ba;

    bg = 3'(BANK / 4);
    ba = 2'(BANK % 4);
    start_block(2);
    edge_reset();
    cases[0] = '{row: 17'd1, col: 6'd5,  prow: '0, tag: '0, word: '0, name: "soft-repaired row"};
    cases[1] = '{row: 17'd2, col: 6'd20, prow: '0, tag: '0, word: '0, name: "hard-repaired row"};
    cases[2] = '{row: 17'd3, col: 6'd40, prow: '0, tag: '0, word: '0, name: "normal row"};

    // Soft repair onto spare 8
    soft_repair(BANK, cases[0].row);
    cases[0].prow = u_ref.map_row(5'(BANK), cases[0].row);
    if (cases[0].prow != spare_row(UOD_NUM_HARD))
      check_fail($sformatf("soft repair maps row %h to %h in the model, expected spare 8", cases[0].row,
                           cases[0].prow));
    cases[0].tag = 5'h18;

    // Hard repair onto the next free hard entry, live at the acknowledge
    hard_next = 0;
    for (int e = 0; e < UOD_NUM_HARD; e++) if (u_ref.hard_valid[BANK][e]) hard_next = e + 1;
    if (hard_next >= UOD_NUM_HARD) check_fail($sformatf("bank %0d has no free hard entry after the fuse load", BANK));
    hard_repair(BANK, cases[1].row);
    cases[1].prow = u_ref.map_row(5'(BANK), cases[1].row);
    if (cases[1].prow != spare_row(hard_next))
      check_fail($sformatf("hard repair maps row %h to %h in the model, expected spare %0d", cases[1].row,
                           cases[1].prow, hard_next));
    cases[1].tag = 5'h10 + 5'(hard_next);
    check_reg(UOD_REG_RPR_STAT, 8'h00, 8'h03, "after the hard repair");

    cases[2].prow = {1'b0, cases[2].row};
    cases[2].tag  = 5'h00;

    // Check the mappings at the array before ECS relies on them
    act_expect(BANK, cases[0].row, cases[0].prow, "soft repair");
    u_host.pre(bg, ba);
    act_expect(BANK, cases[1].row, cases[1].prow, "hard repair");
    u_host.pre(bg, ba);
    u_host.drain();
    edge_check("repairs before ECS");

    // One flip in each physical row that ECS will read
    foreach (cases[i]) begin
      cases[i].word = edge_plant(BANK, cases[i].prow, cases[i].col, $urandom % UOD_CW_W);
      if (edge_outcome(cases[i].word) != 1)
        check_fail($sformatf("%s: planted word %h is no corrected event", cases[i].name, cases[i].word));
    end

    // Manual ECS over the three codewords, one ECSM each from a preset
    u_host.regw(UOD_REG_ECS_RTHR, 8'd1);
    u_host.regw(UOD_REG_ECS_TMODE, 8'h80 | 8'(K));
    u_host.regw(UOD_REG_ECS_CTL, {6'd0, UOD_ECS_MANUAL});
    ecs_watch_clear(1'b0);
    foreach (cases[i]) log_ecs_scrub(BANK, cases[i]);
    u_host.regw(UOD_REG_ECS_CTL, {6'd0, UOD_ECS_OFF});
    if (ecs_spare_reads() != 2)
      check_fail($sformatf("ECS read %0d spare codewords, expected 2", ecs_spare_reads()));
    if (ecs_errors != 0) check_fail($sformatf("%0d ECS watch errors", ecs_errors));
    edge_check("ECS of the three rows");

    // Scan as software does, against the model and case by case
    log_scan(scan);
    log_check_shape(scan, "scan after ECS");
    log_check_model(scan, "scan after ECS");
    foreach (cases[i]) log_ecs_expect(scan, BANK, cases[i], SOURCE_ECS, 1, "scan after ECS");

    // A new flip on each spare, then a host read of the codeword. The read
    // must hit the entry that ECS made, so the scrub's written bit makes it
    // a second occurrence and no new entry appears.
    for (int i = 0; i < 2; i++) begin
      plant_flip(5'(BANK), cases[i].prow, cases[i].col, $urandom % UOD_CW_W);
      act_expect(BANK, cases[i].row, cases[i].prow, cases[i].name);
      edge_read(BANK, log_col(cases[i].col, 1'b0));
      u_host.drain();
      u_host.pre(bg, ba);
      u_host.drain();
    end
    edge_check("host reads of the spare codewords");

    log_scan(scan);
    log_check_shape(scan, "scan after the host reads");
    log_check_model(scan, "scan after the host reads");
    for (int i = 0; i < 2; i++) log_ecs_expect(scan, BANK, cases[i], SOURCE_HOST_READ, 2, "scan after the host reads");
    log_ecs_expect(scan, BANK, cases[2], SOURCE_ECS, 1, "scan after the host reads");
  endtask
