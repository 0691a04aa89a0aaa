// ============================================================================
// uod_tests_basic.sv : reset, registers, reads, writes and latency
// ============================================================================

  // Continue in cycle t, before its command edge
  task automatic goto_cycle(longint t);
    if (cycle > t) check_fail($sformatf("cycle %0d already passed, now %0d", t, cycle));
    while (cycle < t) begin
      @(posedge clk);
      #0.2ns;
    end
  endtask

  // Check that a REFCLR sweep covered exactly groups 0 to 2^k-1 and the
  // spare group of every bank once, and left their counter fields at zero
  task automatic check_sweep(int k, int sweeps);
    int bad;
    int groups;
    bad    = 0;
    groups = 1 << k;
    foreach (u_array.refclr_count[key]) begin
      if (key[13:0] != UOD_SPARE_GROUP && key[13:0] >= groups) begin
        bad++;
        if (bad < 5) check_fail($sformatf("sweep cleared bank %0d group %0d", key[18:14], key[13:0]));
      end
    end
    for (int b = 0; b < UOD_NUM_BANKS; b++) begin
      for (int g = 0; g <= groups; g++) begin
        int group;
        group = (g == groups) ? UOD_SPARE_GROUP : g;
        if (!u_array.refclr_count.exists({5'(b), 14'(group)}) || u_array.refclr_count[{5'(b), 14'(group)}] != sweeps) begin
          bad++;
          if (bad < 5) check_fail($sformatf("sweep did not clear bank %0d group %0d exactly %0d times", b, group, sweeps));
        end
      end
      for (int r = 0; r < groups * 16; r++)
        if (u_array.field_peek(5'(b), {1'b0, 17'(r)}) != 0) begin
          bad++;
          if (bad < 5) check_fail($sformatf("counter field of bank %0d row %0d is not zero after the sweep", b, r));
        end
      for (int s = 0; s < UOD_NUM_SPARES; s++)
        if (u_array.field_peek(5'(b), {1'b1, 13'd0, 4'(s)}) != 0) begin
          bad++;
          if (bad < 5) check_fail($sformatf("counter field of bank %0d spare %0d is not zero after the sweep", b, s));
        end
    end
    if (bad == 0) $display("tb: sweep of %0d groups and the spare group checked on %0d banks", groups, UOD_NUM_BANKS);
  endtask

  // --------------------------------------------------------------------------
  // Reset and initialization
  // --------------------------------------------------------------------------
  task automatic test_reset_init();
    bit [7:0]   data;
    bit [127:0] value;
    bit         corr;
    bit         ue;
    longint     done_cycle;

    // Hard repairs already in the fuses
    u_fuse.preset(3, 2, 1'b1, 17'h00040);
    u_fuse.preset(3, 5, 1'b1, 17'h00041);
    u_fuse.preset(31, 7, 1'b1, 17'h00042);
    u_fuse.preset(3, 6, 1'b0, 17'h00043);

    apply_reset(8);
    @(negedge clk);
    u_host.regw(UOD_REG_REF_INIT, 8'h86);
    u_host.regr(UOD_REG_STATUS, data);
    if (data[UOD_STATUS_INIT_DONE]) check_fail("init done right after reset");
    u_host.regr(UOD_REG_RPR_STAT, data);
    if (data[UOD_RPR_STAT_LOADED]) check_fail("fuse load done right after reset");

    // Row commands are refused until init is done
    u_host.inject = 1;
    u_host.act(3'd0, 2'd0, 17'd5);
    u_host.inject = 0;
    if (u_host.last_executed) check_fail("ACT before init done was executed");
    repeat (8) @(posedge clk);
    u_host.regr(UOD_REG_VIOL, data);
    if (data != 8'h08) check_fail($sformatf("VIOL %h after an ACT before init done, expected 08", data));
    u_host.regr(UOD_REG_VIOL_FCLASS, data);
    if (data != 8'h83) check_fail($sformatf("VIOL_FCLASS %h, expected 83", data));
    clear_viol();

    wait_init();
    done_cycle = cycle;
    if (u_fuse.loads_started != 1 || u_fuse.loads_done != 1)
      check_fail($sformatf("%0d fuse loads started and %0d done, expected one", u_fuse.loads_started, u_fuse.loads_done));
    if (u_array.first_refclr < 0 || u_array.first_refclr < u_fuse.load_done_time)
      check_fail($sformatf("counter sweep started at cycle %0d, before the fuse load ended at %0d", u_array.first_refclr,
             u_fuse.load_done_time));
    check_sweep(6, 1);
    $display("METRIC init_cycles %0d", done_cycle - u_ref.accept_from);

    // Registers after init
    u_host.regr(UOD_REG_RPR_STAT, data);
    u_host.regw(UOD_REG_RPR_BANK, 8'd3);
    u_host.regr(UOD_REG_RPR_HARD, data);
    if (data != 8'h24) check_fail($sformatf("RPR_HARD of bank 3 reads %h in the cycle after RPR_BANK is written, expected 24", data));
    repeat (4) @(posedge clk);
    u_host.regr(UOD_REG_RPR_HARD, data);
    if (data != 8'h24) check_fail($sformatf("RPR_HARD of bank 3 reads %h, expected 24", data));
    u_host.regr(UOD_REG_VIOL, data);

    // Normal access, and the fuse-loaded repairs on lane A
    u_host.act(3'd0, 2'd3, 17'h00040);
    u_host.act(3'd7, 2'd3, 17'h00042);
    u_host.wr(3'd0, 2'd3, 6'd9, 128'h0123_4567_89ab_cdef_fedc_ba98_7654_3210);
    u_host.drain();
    u_host.rd_wait(3'd0, 2'd3, 6'd9, value, corr, ue);
    if (value != 128'h0123_4567_89ab_cdef_fedc_ba98_7654_3210 || corr || ue)
      check_fail($sformatf("read after write returned %h corr %b ue %b", value, corr, ue));
    if (u_array.peek(5'd3, {1'b1, 13'd0, 4'd2}, 6'd9) != u_ref.encode(128'h0123_4567_89ab_cdef_fedc_ba98_7654_3210))
      check_fail("the write did not land on spare row 2 of bank 3");
    u_host.pre(3'd0, 2'd3);
    u_host.pre(3'd7, 2'd3);

    // A second reset loads the fuses again and sweeps again
    apply_reset(3);
    @(negedge clk);
    u_host.regw(UOD_REG_REF_INIT, 8'h86);
    wait_init();
    if (u_fuse.loads_started != 2 || u_fuse.loads_done != 2)
      check_fail($sformatf("%0d fuse loads after two resets", u_fuse.loads_done));
    check_sweep(6, 2);
    u_host.act(3'd0, 2'd3, 17'h00041);
    u_host.rd(3'd0, 2'd3, 6'd9);
    u_host.drain();
    u_host.pre(3'd0, 2'd3);
  endtask

  // --------------------------------------------------------------------------
  // Register reset values and access types
  // --------------------------------------------------------------------------
  // Every address is read and compared with the model; writable registers
  // are written with two patterns and read back, multi-byte ones also before
  // their top byte is written.
  task automatic test_reg_access();
    bit [7:0]  data;
    bit [31:0] word;
    int        base;
    int        bytes;
    bit [31:0] saved;

    start_block(3);
    for (int a = 0; a < 256; a++) u_host.regr(8'(a), data);

    for (int a = 0; a < 256; a++) begin
      if (u_ref.kind_of[a] != u_ref.KIND_RW || u_ref.base_of[a] != a) continue;
      if (a == UOD_REG_SPPR_ROW || a == UOD_REG_HPPR_ROW || a == UOD_REG_ECS_CTL || a == UOD_REG_ECS_POS) continue;
      base  = a;
      bytes = u_ref.bytes_of[a];
      saved = u_ref.reg_value(base);
      u_host.regw_n(8'(base), bytes, 32'hA5A5_A5A5);
      for (int i = 0; i < bytes; i++) u_host.regr(8'(base + i), data);
      u_host.regw_n(8'(base), bytes, 32'h5A5A_5A5A);
      for (int i = 0; i < bytes; i++) u_host.regr(8'(base + i), data);
      if (bytes > 1) begin
        u_host.regw(8'(base), 8'h3C);
        u_host.regr(8'(base), data);
        u_host.regw(8'(base + bytes - 1), 8'h00);
        u_host.regr(8'(base), data);
      end
      u_host.regw_n(8'(base), bytes, saved);
      u_host.regr(8'(base), data);
    end

    // Write-only registers read zero, undefined addresses ignore writes
    u_host.regw(UOD_REG_MIT_CMD, 8'h01);
    u_host.regr(UOD_REG_MIT_CMD, data);
    u_host.regw(UOD_REG_ECS_CMD, 8'h01);
    u_host.regr(UOD_REG_ECS_CMD, data);
    u_host.regw(8'h0C, 8'hFF);
    u_host.regr(8'h0C, data);
    u_host.regw(8'hF0, 8'hFF);
    u_host.regr(8'hF0, data);

    // Read-only registers ignore writes
    u_host.regw(UOD_REG_ID, 8'h00);
    u_host.regr(UOD_REG_ID, data);
    u_host.regw(UOD_REG_REV, 8'h00);
    u_host.regr(UOD_REG_REV, data);

    // W1C: make a state violation, clear another bit, then clear it
    u_host.inject = 1;
    u_host.rd(3'd2, 2'd1, 6'd0);
    u_host.inject = 0;
    repeat (8) @(posedge clk);
    u_host.regr(UOD_REG_VIOL, data);
    u_host.regr(UOD_REG_VIOL_FCLASS, data);
    u_host.regr(UOD_REG_VIOL_FBANK, data);
    // A write-1-to-clear reads clear from the third cycle after the write
    u_host.regw(UOD_REG_VIOL, 8'h01);
    goto_cycle(u_host.reg_cycle + 3);
    u_host.regr(UOD_REG_VIOL, data);
    if (data != 8'h02) check_fail($sformatf("VIOL %h after clearing another bit, expected 02", data));
    u_host.regw(UOD_REG_VIOL, 8'h02);
    goto_cycle(u_host.reg_cycle + 3);
    u_host.regr(UOD_REG_VIOL, data);
    if (data != 8'h00) check_fail($sformatf("VIOL %h in the third cycle after its W1C, expected 00", data));

    // The register port takes one access every cycle
    fork
      for (int i = 0; i < 16; i++) u_host.regw(UOD_REG_ECC_CHK, 8'(i * 17));
    join
    for (int i = 0; i < 8; i++) u_host.regr(8'(UOD_REG_T_RCD + i), data);
    regr_n_check(UOD_REG_OPEN0, 4);
  endtask

  task automatic regr_n_check(bit [7:0] base, int bytes);
    bit [31:0] word;
    u_host.regr_n(base, bytes, word);
  endtask

  // --------------------------------------------------------------------------
  // Single read and write
  // --------------------------------------------------------------------------
  task automatic test_rw_single();
    bit [127:0] data;
    bit [127:0] value;
    bit         corr;
    bit         ue;

    start_block(6);
    data = random_data();
    u_host.act(3'd2, 2'd1, 17'd77);
    u_host.wr(3'd2, 2'd1, 6'd63, data);
    u_host.rd(3'd2, 2'd1, 6'd62);
    u_host.drain();
    u_host.rd_wait(3'd2, 2'd1, 6'd63, value, corr, ue);
    if (value != data || corr || ue) check_fail($sformatf("read %h corr %b ue %b, expected %h", value, corr, ue, data));
    if (u_array.peek(5'd9, 18'd77, 6'd63) != u_ref.encode(data)) check_fail("array codeword differs from the code");
    u_host.wrm(3'd2, 2'd1, 6'd63, ~data, 16'hF0F0);
    u_host.drain();
    u_host.rd_wait(3'd2, 2'd1, 6'd63, value, corr, ue);
    for (int i = 0; i < 16; i++)
      if (value[8*i +: 8] != ((16'hF0F0 >> i) & 1 ? data[8*i +: 8] : ~data[8*i +: 8]))
        check_fail($sformatf("masked write byte %0d reads %h", i, value[8*i +: 8]));
    u_host.pre(3'd2, 2'd1);
    u_host.act(3'd2, 2'd1, 17'd78);
    u_host.rd(3'd2, 2'd1, 6'd63);
    u_host.prea();
  endtask

  // --------------------------------------------------------------------------
  // Full-rate reads and writes across bank groups with ACT and PRE interleaved
  // --------------------------------------------------------------------------
  task automatic test_rw_stream();
    longint first;
    longint count;
    real    rate;
    real    worst;
    int     phases;

    start_block(6);
    worst  = 2.0;
    phases = 8;

    // Banks of ba 0 open first
    for (int g = 0; g < 8; g++) u_host.act(3'(g), 2'd0, 17'(100 + g));

    for (int p = 0; p < phases; p++) begin
      bit [1:0] ba;
      bit [1:0] ba_next;
      bit [1:0] ba_last;
      bit       writing;
      ba      = 2'(p);
      ba_next = 2'(p + 1);
      ba_last = 2'(p - 1);
      writing = (p % 2) == 0;
      fork
        begin
          first = -1;
          count = 0;
          for (int i = 0; i < 512; i++) begin
            if (writing) u_host.wr(3'(i % 8), ba, 6'(i / 8), random_data());
            else         u_host.rd(3'(i % 8), ba, 6'(i / 8));
            if (first < 0) first = u_host.last_cycle;
            count++;
          end
          rate = real'(count) / real'(u_host.last_cycle - first + 1);
          if (rate < worst) worst = rate;
          $display("tb: phase %0d %s %0d codewords in %0d cycles", p, writing ? "writes" : "reads", count,
                   u_host.last_cycle - first + 1);
        end
        begin
          for (int g = 0; g < 8; g++) if (p > 0) u_host.pre(3'(g), ba_last);
          for (int g = 0; g < 8; g++) u_host.act(3'(g), ba_next, 17'(100 + 8 * p + g));
        end
      join
      // Reads of a phase return what the writes of the previous phase wrote
      // to the same columns, so the next read phase revisits those banks.
    end
    u_host.prea();
    $display("METRIC codewords_per_cycle %0.3f", worst);
    if (worst < 1.0) check_fail($sformatf("%0.3f codewords per cycle, the target is one per cycle", worst));
  endtask

  // --------------------------------------------------------------------------
  // Fixed read latency, and write data taken exactly at WL
  // --------------------------------------------------------------------------
  task automatic test_rl_fixed();
    longint issued;
    int     seen;
    int     worst;
    bit [127:0] value;
    bit         corr;
    bit         ue;

    start_block(6);
    worst = 0;
    for (int b = 0; b < 32; b++) u_host.act(3'(b / 4), 2'(b % 4), 17'(b * 3));
    for (int b = 0; b < 32; b++) u_host.wr(3'(b / 4), 2'(b % 4), 6'(b), random_data());
    u_host.drain();
    for (int i = 0; i < 64; i++) begin
      int b;
      b = $urandom % 32;
      u_host.rd(3'(b / 4), 2'(b % 4), 6'(b));
      issued = u_host.last_cycle;
      while (cycle <= issued + 12 && u_sb.last_rcycle < issued) @(posedge clk);
      #0.2ns;
      seen = int'(u_sb.last_rcycle - issued);
      if (seen > worst) worst = seen;
      if (seen != UOD_RL) check_fail($sformatf("read data %0d cycles after RD, RL is %0d", seen, UOD_RL));
    end
    $display("METRIC rl %0d", worst);
    u_host.prea();
  endtask

  // --------------------------------------------------------------------------
  // Reset in mid-traffic, commands in reset, access in the first cycle after
  // --------------------------------------------------------------------------
  // Traffic to the open banks of ba 2 is cut by a reset. Commands while in
  // reset and in cycle R+1 are not taken, and in cycle R+2 a register write
  // is taken while ACT and RD are refused (init and state flags). STATUS in
  // R+3 shows the organization captured at the end of R+2. Returns after
  // init done, with VIOL checked and cleared.
  task automatic reset_mid_traffic(bit x4);
    bit [7:0] data;
    bit [6:0] col;
    longint   release_cycle;

    // The lanes are cleared after the clock edge, so the command of the
    // cycle that ends there is taken whole
    fork
      if (x4) x4_bank_traffic(2'd2, 400);
      else
        for (int i = 0; i < 400; i++) begin
          if ($urandom % 2) u_host.rd(3'(i % 8), 2'd2, 6'($urandom % 8));
          else u_host.wrm(3'(i % 8), 2'd2, 6'($urandom % 8), random_data(), 16'($urandom));
        end
      begin
        repeat (150 + $urandom % 50) @(posedge clk);
        #0.1ns;
      end
    join_any
    disable fork;
    u_host.flush();
    u_host.host_row_valid = 1'b0;
    u_host.host_col_valid = 1'b0;
    u_host.reg_req        = 1'b0;

    // Commands while in reset are not taken
    col = x4 ? 7'd1 : 7'd0;
    enter_reset();
    u_host.drive_in_reset = 1;
    u_host.inject         = 1;
    u_host.regw(UOD_REG_T_RCD, 8'h33);
    u_host.act(3'd1, 2'd1, 17'd1);
    u_host.wr(3'd1, 2'd2, col + 7'd2, random_data());
    u_host.rd(3'd1, 2'd2, col);
    u_host.regr(UOD_REG_ID, data);
    repeat (4) @(negedge clk);

    // Release in the middle of cycle R, the block takes accesses from R+2
    leave_reset();
    release_cycle         = cycle;
    u_host.drive_in_reset = 0;
    fork
      u_host.regw(UOD_REG_T_RCD, 8'h44);
      u_host.act(3'd0, 2'd0, 17'd0);
      u_host.wr(3'd1, 2'd2, col + 7'd4, random_data());
    join
    fork
      u_host.regw(UOD_REG_T_RP, 8'h21);
      u_host.act(3'd0, 2'd1, 17'd0);
      u_host.rd(3'd1, 2'd2, col);
    join
    if (u_host.reg_cycle != release_cycle + 2 || u_host.row_cycle != release_cycle + 2 ||
        u_host.col_cycle != release_cycle + 2)
      check_fail($sformatf("first accesses after reset in cycles %0d %0d %0d, expected R+2 = %0d", u_host.reg_cycle,
                           u_host.row_cycle, u_host.col_cycle, release_cycle + 2));
    u_host.regr(UOD_REG_STATUS, data);
    if (u_host.reg_cycle != release_cycle + 3) check_fail("STATUS read not in cycle R+3");
    if (data[UOD_STATUS_ORG_X4] !== x4 || data[UOD_STATUS_INIT_DONE] !== 1'b0)
      check_fail($sformatf("STATUS %h in cycle R+3, expected organization bit %b and init done clear", data, x4));
    u_host.regr(UOD_REG_T_RP, data);
    if (data != 8'h21) check_fail($sformatf("register write in the first cycle after reset lost, T_RP reads %h", data));
    u_host.regr(UOD_REG_T_RCD, data);
    if (data != UOD_TRCD_RST) check_fail($sformatf("register write before the reset ended was taken, T_RCD reads %h", data));
    u_host.inject = 0;
    u_host.regw(UOD_REG_REF_INIT, 8'h84);
    u_host.regw(UOD_REG_T_REFI, 8'hFF);
    u_host.regw(UOD_REG_T_REFI + 1, 8'hFF);
    wait_init();
    u_host.regr(UOD_REG_VIOL, data);
    if (data != 8'h0A) check_fail($sformatf("VIOL %h after ACT and RD in the first cycle after reset, expected 0A", data));
    clear_viol();
  endtask

  task automatic test_reset_traffic();
    start_block(4);
    for (int g = 0; g < 8; g++) u_host.act(3'(g), 2'd2, 17'(10 + g));
    for (int i = 0; i < 64; i++) u_host.wr(3'(i % 8), 2'd2, 6'(i / 8), random_data());
    u_host.drain();
    reset_mid_traffic(1'b0);

    // The array kept its contents
    for (int g = 0; g < 8; g++) u_host.act(3'(g), 2'd2, 17'(10 + g));
    for (int i = 0; i < 64; i++) u_host.rd(3'(i % 8), 2'd2, 6'(i / 8));
    u_host.drain();
    u_host.prea();
  endtask
