// ============================================================================
// uod_tests_x4.sv : x4 organization, half marks and write merges
// ============================================================================

  // ==========================================================================
  // Decoder and write rules of the organizations, worked by hand
  // ==========================================================================

  // A syndrome that no single error gives
  function automatic bit flagged_syndrome(bit [7:0] syndrome);
    return syndrome != 8'h00 && u_ref.syn_to_pos[syndrome] < 0;
  endfunction

  // Unknown halves of a stored word, bit 0 the low half and bit 1 the high
  // half. Only x4 takes a half mark, and only over a half that holds the fill.
  function automatic bit [1:0] unknown_halves(bit [135:0] word, bit x4);
    bit [7:0] syndrome;
    syndrome = u_ref.syndrome(word);
    if (!flagged_syndrome(syndrome)) return 2'b00;
    if (x4 && syndrome == UOD_MARK_LO_SYN && word[63:0] == UOD_HALF_FILL) return 2'b01;
    if (x4 && syndrome == UOD_MARK_HI_SYN && word[127:64] == UOD_HALF_FILL) return 2'b10;
    return 2'b11;
  endfunction

  function automatic bit [7:0] mark_syndrome(bit [1:0] mark);
    case (mark)
      2'b01:   return UOD_MARK_LO_SYN;
      2'b10:   return UOD_MARK_HI_SYN;
      2'b11:   return UOD_POISON_SYN;
      default: return 8'h00;
    endcase
  endfunction

  // Data of a stored word as the decoder returns it, its rcorr and its
  // unknown halves
  function automatic void decode_word(input bit [135:0] word, input bit x4, input bit bypass, output bit [127:0] data,
                                      output bit corr, output bit [1:0] unknown);
    bit [7:0] syndrome;
    int       position;
    syndrome = u_ref.syndrome(word);
    position = (syndrome == 8'h00) ? -1 : u_ref.syn_to_pos[syndrome];
    data     = word[127:0];
    corr     = position >= 0;
    unknown  = unknown_halves(word, x4);
    if (position >= 0 && position < UOD_DATA_W && !bypass) data[position] = ~data[position];
  endfunction

  // Port view of an x4 read of one half and of an x8 read
  function automatic void expected_half(input bit [135:0] word, input bit half, input bit bypass,
                                        output bit [127:0] data, output bit corr, output bit ue);
    bit [127:0] full;
    bit [  1:0] unknown;
    decode_word(word, 1'b1, bypass, full, corr, unknown);
    data = {64'h0, full[64*half +: 64]};
    ue   = unknown[half];
  endfunction

  function automatic void expected_whole(input bit [135:0] word, input bit bypass, output bit [127:0] data,
                                         output bit corr, output bit ue);
    bit [1:0] unknown;
    decode_word(word, 1'b0, bypass, data, corr, unknown);
    ue = unknown != 2'b00;
  endfunction

  // Keep mask of an x4 write over the codeword, and its data in place
  function automatic bit [15:0] half_keep(bit half, bit [7:0] keep);
    return half ? {keep, 8'hFF} : {8'hFF, keep};
  endfunction

  function automatic bit [127:0] placed(bit half, bit [63:0] data);
    return half ? {data, 64'h0} : {64'h0, data};
  endfunction

  // Word that a write stores from the old data and unknown halves that it
  // takes, with its data as written and its mark. In x8 a kept byte poisons
  // the whole codeword. In x4 each unknown half that keeps a byte is marked,
  // and a half marked alone is written as the fill.
  function automatic bit [135:0] written_word(input bit [127:0] old_data, input bit [1:0] unknown,
                                              input bit [127:0] data, input bit [15:0] keep, input bit x4,
                                              output bit [127:0] written, output bit [1:0] mark);
    bit [135:0] word;
    if (x4) begin
      mark[0] = unknown[0] && keep[7:0] != 8'h00;
      mark[1] = unknown[1] && keep[15:8] != 8'h00;
    end else mark = (unknown != 2'b00 && keep != 16'h0000) ? 2'b11 : 2'b00;
    word    = with_mark(merge(old_data, data, keep), mark);
    written = word[127:0];
    return word;
  endfunction

  // A write that reads its old codeword from the array
  function automatic bit [135:0] write_onto(bit [135:0] old_word, bit [127:0] data, bit [15:0] keep, bit x4);
    bit [127:0] old_data;
    bit [127:0] written;
    bit         corr;
    bit [  1:0] unknown;
    bit [  1:0] mark;
    decode_word(old_word, x4, 1'b0, old_data, corr, unknown);
    return written_word(old_data, unknown, data, keep, x4, written, mark);
  endfunction

  // Word as a write with the given mark stores it, the fill over a half
  // marked alone
  function automatic bit [135:0] with_mark(bit [127:0] data, bit [1:0] mark);
    bit [135:0] word;
    if (mark == 2'b01) data[63:0] = UOD_HALF_FILL;
    if (mark == 2'b10) data[127:64] = UOD_HALF_FILL;
    word          = u_ref.encode(data);
    word[135:128] = word[135:128] ^ mark_syndrome(mark);
    return word;
  endfunction

  // Two bit positions whose double error reads uncorrectable in both halves
  // with a syndrome that is none of the reserved marks
  function automatic void generic_pair(output int first, output int second);
    bit [7:0] syndrome;
    do begin
      first    = $urandom % UOD_CW_W;
      second   = $urandom % UOD_CW_W;
      syndrome = u_ref.h_col[first] ^ u_ref.h_col[second];
    end while (first == second || !flagged_syndrome(syndrome) || syndrome == UOD_MARK_LO_SYN ||
               syndrome == UOD_MARK_HI_SYN || syndrome == UOD_POISON_SYN);
  endfunction

  function automatic bit [135:0] two_flips(int first, int second);
    return (136'(1) << first) ^ (136'(1) << second);
  endfunction

  // ==========================================================================
  // Host steps of the x4 tests
  // ==========================================================================
  task automatic half_write(int bank, int codeword, bit half, bit [63:0] data);
    u_host.wr(3'(bank / 4), 2'(bank % 4), {6'(codeword), half}, {64'h0, data});
    if (!u_host.last_executed) check_fail($sformatf("x4 WR to bank %0d codeword %0d dropped", bank, codeword));
  endtask

  task automatic half_write_masked(int bank, int codeword, bit half, bit [63:0] data, bit [7:0] keep);
    u_host.wrm(3'(bank / 4), 2'(bank % 4), {6'(codeword), half}, {64'h0, data}, {8'h00, keep});
    if (!u_host.last_executed) check_fail($sformatf("x4 WRM to bank %0d codeword %0d dropped", bank, codeword));
  endtask

  // x4 read of one half against the port view of the given word
  task automatic half_check(int bank, int codeword, bit half, bit [135:0] word, string where);
    bit [127:0] value;
    bit [127:0] data;
    bit         corr;
    bit         ue;
    bit         exp_corr;
    bit         exp_ue;
    expected_half(word, half, bypass_set(), data, exp_corr, exp_ue);
    u_host.rd_wait(3'(bank / 4), 2'(bank % 4), {6'(codeword), half}, value, corr, ue);
    if (value !== data || corr !== exp_corr || ue !== exp_ue)
      check_fail($sformatf("%s: x4 read of bank %0d codeword %0d half %0d: %h corr %b ue %b, expected %h corr %b ue %b",
             where, bank, codeword, half, value, corr, ue, data, exp_corr, exp_ue));
  endtask

  task automatic whole_check(int bank, int codeword, bit [135:0] word, string where);
    bit [127:0] value;
    bit [127:0] data;
    bit         corr;
    bit         ue;
    bit         exp_corr;
    bit         exp_ue;
    expected_whole(word, bypass_set(), data, exp_corr, exp_ue);
    u_host.rd_wait(3'(bank / 4), 2'(bank % 4), 7'(codeword), value, corr, ue);
    if (value !== data || corr !== exp_corr || ue !== exp_ue)
      check_fail($sformatf("%s: x8 read of bank %0d codeword %0d: %h corr %b ue %b, expected %h corr %b ue %b", where,
             bank, codeword, value, corr, ue, data, exp_corr, exp_ue));
  endtask

  function automatic bit bypass_set();
    bit [31:0] control;
    control = u_ref.reg_value(UOD_REG_ECC_CTL);
    return control[UOD_ECC_CTL_BYPASS];
  endfunction

  // The array holds exactly the given word
  function automatic void array_check(int bank, int row, int codeword, bit [135:0] word, string where);
    bit [135:0] seen;
    seen = u_array.peek(5'(bank), 18'(row), 6'(codeword));
    if (seen !== word)
      check_fail($sformatf("%s: bank %0d row %0d codeword %0d holds %h (syndrome %h), expected %h (syndrome %h)", where,
             bank, row, codeword, seen, u_ref.syndrome(seen), word, u_ref.syndrome(word)));
  endfunction

  // Capture registers after the last host read, of the given stored word
  task automatic capture_check(bit [135:0] word, bit [1:0] flags, string where);
    bit [7:0] syndrome;
    bit [7:0] check;
    bit [7:0] seen_flags;
    u_host.regr(UOD_REG_ECC_SYN, syndrome);
    u_host.regr(UOD_REG_ECC_LCHK, check);
    u_host.regr(UOD_REG_ECC_LFLAGS, seen_flags);
    if (syndrome !== u_ref.syndrome(word) || check !== word[135:128] || seen_flags !== {6'd0, flags})
      check_fail($sformatf("%s: ECC_SYN %h ECC_LCHK %h ECC_LFLAGS %h, expected %h %h %h", where, syndrome, check,
             seen_flags, u_ref.syndrome(word), word[135:128], flags));
  endtask

  // The organization that the block captured at its last reset
  task automatic require_org(bit x4);
    bit [7:0] status;
    u_host.regr(UOD_REG_STATUS, status);
    if (status[UOD_STATUS_ORG_X4] !== x4)
      check_fail($sformatf("STATUS %h reads organization %s, the test runs in %s", status,
             status[UOD_STATUS_ORG_X4] ? "x4" : "x8", x4 ? "x4" : "x8"));
  endtask

  // Every spacing minimum at its floor
  task automatic all_minima_floor();
    bit [7:0] floors [bit [7:0]];
    floors[UOD_REG_T_RCD]      = UOD_TRCD_MIN;
    floors[UOD_REG_T_RP]       = UOD_TRP_MIN;
    floors[UOD_REG_T_RAS]      = UOD_TRAS_MIN;
    floors[UOD_REG_T_RC]       = UOD_TRC_MIN;
    floors[UOD_REG_T_RRD_S]    = UOD_TRRDS_MIN;
    floors[UOD_REG_T_RRD_L]    = UOD_TRRDL_MIN;
    floors[UOD_REG_T_FAW]      = UOD_TFAW_MIN;
    floors[UOD_REG_T_CCD_S]    = UOD_TCCDS_MIN;
    floors[UOD_REG_T_CCD_L]    = UOD_TCCDL_MIN;
    floors[UOD_REG_T_CCD_L_WR] = UOD_TCCDLWR_MIN;
    floors[UOD_REG_T_CCD_M]    = UOD_TCCDM_MIN;
    floors[UOD_REG_T_WTR_S]    = UOD_TWTRS_MIN;
    floors[UOD_REG_T_WTR_L]    = UOD_TWTRL_MIN;
    floors[UOD_REG_T_RTW]      = UOD_TRTW_MIN;
    floors[UOD_REG_T_WR]       = UOD_TWR_MIN;
    floors[UOD_REG_T_RTP]      = UOD_TRTP_MIN;
    foreach (floors[address]) u_host.regw(address, floors[address]);
  endtask

  // ==========================================================================
  // Reads checked against the hand rules at full rate
  // ==========================================================================
  typedef struct {
    bit [127:0] data;
    bit         corr;
    bit         ue;
    string      where;
  } hand_read_t;

  hand_read_t hand_reads [longint];
  longint     hand_checked;
  initial hand_checked = 0;

  // Expected port values of the read that the last column command issued
  function automatic void expect_hand(bit [127:0] data, bit corr, bit ue, string where);
    hand_read_t entry;
    if (!u_host.last_executed) begin
      check_fail($sformatf("%s: read dropped", where));
      return;
    end
    entry.data  = data;
    entry.corr  = corr;
    entry.ue    = ue;
    entry.where = where;
    hand_reads[u_host.last_cycle + UOD_RL] = entry;
  endfunction

  always @(posedge clk)
    if (rst_n === 1'b1 && hand_reads.exists(cycle)) begin
      if (host_rvalid !== 1'b1 || host_rdata !== hand_reads[cycle].data || host_rcorr !== hand_reads[cycle].corr ||
          host_rue !== hand_reads[cycle].ue)
        check_fail($sformatf("%s: rvalid %b data %h corr %b ue %b, expected data %h corr %b ue %b",
               hand_reads[cycle].where, host_rvalid, host_rdata, host_rcorr, host_rue, hand_reads[cycle].data,
               hand_reads[cycle].corr, hand_reads[cycle].ue));
      hand_checked++;
      hand_reads.delete(cycle);
    end

  // ==========================================================================
  // Full-rate x4 stream across bank groups
  // ==========================================================================
  typedef struct {
    bit [1:0]  op;
    bit [4:0]  bank;
    bit [6:0]  col;
    bit [63:0] data;
    bit [7:0]  keep;
  } burst_t;

  burst_t     stream_bursts [$];
  bit [127:0] stream_data   [bit [10:0]];

  function automatic burst_t stream_burst(bit [1:0] op, int bank, int codeword, bit half);
    burst_t burst;
    burst.op   = op;
    burst.bank = 5'(bank);
    burst.col  = {6'(codeword), half};
    burst.data = {$urandom, $urandom};
    burst.keep = 8'($urandom);
    return burst;
  endfunction

  // Both halves of codewords 0 to 15 in every group of one ba, in
  // consecutive cycles. A write op of 3 picks WR or WRM at random.
  function automatic void stream_sweep(int ba, bit [1:0] op, bit high_first);
    stream_bursts.delete();
    for (int c = 0; c < 16; c++)
      for (int g = 0; g < 8; g++)
        for (int h = 0; h < 2; h++) begin
          bit [1:0] burst_op;
          burst_op = (op == 2'd3) ? (($urandom % 2) ? UOD_COP_WR : UOD_COP_WRM) : op;
          stream_bursts.push_back(stream_burst(burst_op, 4 * g + ba, c, 1'(high_first ? 1 - h : h)));
        end
  endfunction

  // Writes to ba 2 and reads of ba 1 in turn, four groups apart so that
  // every read keeps tWTR_L from the last write of its group
  function automatic void stream_turns();
    stream_bursts.delete();
    for (int r = 0; r < 128; r++) begin
      for (int h = 0; h < 2; h++) stream_bursts.push_back(stream_burst(UOD_COP_WR, 4 * (r % 8) + 2, r / 8, 1'(h)));
      for (int h = 0; h < 2; h++)
        stream_bursts.push_back(stream_burst(UOD_COP_RD, 4 * ((r + 4) % 8) + 1, r / 8, 1'(h)));
    end
  endfunction

  task automatic stream_issue(burst_t burst, string where);
    bit [10:0]  key;
    bit [127:0] now;
    bit         half;
    key  = {burst.bank, burst.col[6:1]};
    half = burst.col[0];
    now  = stream_data.exists(key) ? stream_data[key] : '0;
    case (burst.op)
      UOD_COP_WR:  u_host.wr(burst.bank[4:2], burst.bank[1:0], burst.col, {64'h0, burst.data});
      UOD_COP_WRM: u_host.wrm(burst.bank[4:2], burst.bank[1:0], burst.col, {64'h0, burst.data}, {8'h00, burst.keep});
      default:     u_host.rd(burst.bank[4:2], burst.bank[1:0], burst.col);
    endcase
    if (burst.op == UOD_COP_RD)
      expect_hand({64'h0, now[64*half +: 64]}, 1'b0, 1'b0,
                  $sformatf("%s: bank %0d col %0d", where, burst.bank, burst.col));
    else if (!u_host.last_executed) check_fail($sformatf("%s: write to bank %0d col %0d dropped", where, burst.bank,
                                                         burst.col));
    else stream_data[key] = merge(now, placed(half, burst.data), half_keep(half, burst.op == UOD_COP_WRM ? burst.keep : 8'h00));
  endtask

  // One phase of the stream, with the banks of ba 3 closed and opened again
  // on the row lane meanwhile
  task automatic stream_phase(string name, int phase, inout real worst);
    longint first;
    longint last;
    real    rate;
    fork
      begin
        first = -1;
        foreach (stream_bursts[i]) begin
          stream_issue(stream_bursts[i], name);
          if (first < 0) first = u_host.last_cycle;
        end
        last = u_host.last_cycle;
      end
      begin
        for (int g = 0; g < 8; g++) u_host.pre(3'(g), 2'd3);
        for (int g = 0; g < 8; g++) u_host.act(3'(g), 2'd3, 17'(1000 + 8 * phase + g));
      end
    join
    rate = real'(stream_bursts.size()) / real'(last - first + 1);
    if (rate < worst) worst = rate;
    $display("tb: phase %0d %s: %0d bursts in %0d cycles", phase, name, stream_bursts.size(), last - first + 1);
  endtask

  task automatic test_x4_rw_stream();
    real    worst;
    longint checked_before;
    int     reads;

    start_block(6);
    require_org(1'b1);
    all_minima_floor();
    for (int b = 0; b < 32; b++) u_host.act(3'(b / 4), 2'(b % 4), 17'(400 + b));
    worst          = 2.0;
    checked_before = hand_checked;
    reads          = 0;

    stream_sweep(0, UOD_COP_WR, 1'b0);
    stream_phase("writes", 0, worst);
    stream_sweep(0, UOD_COP_RD, 1'b0);
    stream_phase("reads", 1, worst);
    stream_sweep(0, UOD_COP_WRM, 1'b0);
    stream_phase("masked writes", 2, worst);
    stream_sweep(0, UOD_COP_RD, 1'b1);
    stream_phase("reads", 3, worst);
    stream_sweep(1, 2'd3, 1'b1);
    stream_phase("writes and masked writes, high half first", 4, worst);
    stream_sweep(1, UOD_COP_RD, 1'b0);
    stream_phase("reads", 5, worst);
    stream_turns();
    stream_phase("writes and reads in turn", 6, worst);
    stream_sweep(2, UOD_COP_RD, 1'b0);
    stream_phase("reads", 7, worst);
    reads = 256 * 4 + 256;
    u_host.drain();

    $display("METRIC bursts_per_cycle %0.3f", worst);
    if (worst < 1.0) check_fail($sformatf("%0.3f bursts per cycle, the target is one per cycle", worst));
    if (hand_checked - checked_before != reads)
      check_fail($sformatf("%0d reads checked by hand, %0d issued", hand_checked - checked_before, reads));
    check_viol(6'h00, "after the stream");
    u_host.prea();

    foreach (stream_data[key])
      array_check(key[10:6], 400 + key[10:6], key[5:0], u_ref.encode(stream_data[key]), "after the stream");
  endtask

  // ==========================================================================
  // Flip in the other half, x4 write, reads and an ECS pass
  // ==========================================================================
  // Base data with a single flip, then one x4 write, under bypass if asked
  task automatic flip_half_write(int bank, int row, int codeword, bit half, bit masked, bit [7:0] keep, int position,
                                 bit bypass);
    bit [127:0] base;
    bit [127:0] expected;
    bit [63:0]  fresh;
    string      where;
    base  = random_data();
    fresh = {$urandom, $urandom};
    where = $sformatf("flip at bit %0d, %s of half %0d%s", position, masked ? "WRM" : "WR", half,
                      bypass ? " under bypass" : "");
    plant_word(5'(bank), 18'(row), 6'(codeword), u_ref.encode(base));
    plant_flip(5'(bank), 18'(row), 6'(codeword), position);

    if (bypass) begin
      u_host.regw(UOD_REG_ECC_CTL, 8'h01);
      if (position < UOD_DATA_W)
        half_check(bank, codeword, 1'(position / 64), u_ref.encode(base) ^ (136'(1) << position),
                   {where, ", read before the write"});
    end else begin
      half_check(bank, codeword, 1'b0, u_ref.encode(base) ^ (136'(1) << position), {where, ", read before the write"});
      half_check(bank, codeword, 1'b1, u_ref.encode(base) ^ (136'(1) << position), {where, ", read before the write"});
    end
    if (masked) half_write_masked(bank, codeword, half, fresh, keep);
    else half_write(bank, codeword, half, fresh);
    u_host.drain();
    if (bypass) u_host.regw(UOD_REG_ECC_CTL, 8'h00);

    expected = merge(base, placed(half, fresh), half_keep(half, masked ? keep : 8'h00));
    array_check(bank, row, codeword, u_ref.encode(expected), where);
    half_check(bank, codeword, 1'b0, u_ref.encode(expected), where);
    half_check(bank, codeword, 1'b1, u_ref.encode(expected), where);
  endtask

  // Automatic ECS pass over row 0 of every bank, which must find the
  // corrected codewords given and no uncorrectable one
  task automatic row_zero_pass(int corrected, string where);
    ecs_result_t counts;
    int          slots;
    if (compare_array() != 0) check_fail("the array differs from the model before the ECS pass");
    counts = ecs_predict(1, 1);
    if (counts.ec != corrected || counts.ue != 0)
      check_fail($sformatf("the model gives %0d corrected and %0d uncorrectable codewords, expected %0d and 0",
             counts.ec, counts.ue, corrected));

    ecs_auto_setup(0, 1);
    ecs_watch_clear();
    ecs_refab_pass(8 * 32, slots);
    ecs_check_snapshot(counts, 1, where);
    void'(ecs_check_visits(ecs_key(0, 0, 0), ecs_key(0, 31, 63), where));
    u_host.regw(UOD_REG_ECS_CTL, {6'd0, UOD_ECS_OFF});
    if (ecs_errors != 0) check_fail($sformatf("%0d ECS watch errors", ecs_errors));
  endtask

  task automatic test_x4_wrm_flip_example();
    localparam int BANK = 9;
    bit [7:0] keep;
    bit       half;
    int       position;

    start_block(2);
    require_org(1'b1);
    u_host.act(3'(BANK / 4), 2'(BANK % 4), 17'd0);
    for (int trial = 0; trial < 32; trial++) begin
      half = 1'(trial % 2);
      case (trial)
        2, 3:    keep = 8'h00;
        6, 7:    keep = 8'hFF;
        default: keep = 8'($urandom);
      endcase
      if (trial < 24) position = 64 * (1 - half) + $urandom % 64;
      else if (trial < 28) position = UOD_DATA_W + $urandom % UOD_CHK_W;
      else position = 64 * half + $urandom % 64;
      flip_half_write(BANK, 0, trial, half, (trial / 2) % 2 == 1, keep, position, 1'b0);
    end
    u_host.pre(3'(BANK / 4), 2'(BANK % 4));

    // One flip elsewhere, so that the pass counts a corrected codeword
    plant_flip(5'd20, 18'd0, 6'd5, $urandom % UOD_CW_W);
    row_zero_pass(1, "pass after the x4 writes");
    for (int c = 0; c < 32; c++)
      if (!ecs_last.exists({5'(BANK), 18'd0, 6'(c)})) check_fail($sformatf("ECS never read codeword %0d", c));
      else if (ecs_last[{5'(BANK), 18'd0, 6'(c)}].corr || ecs_last[{5'(BANK), 18'd0, 6'(c)}].ue)
        check_fail($sformatf("ECS found x4-written codeword %0d in error", c));
  endtask

  // ==========================================================================
  // Double error, x4 write of one half, then of the other at gaps 1 to 8
  // ==========================================================================
  task automatic test_x4_double_gap_sweep();
    localparam int BANK = 14;
    localparam int ROW  = 77;
    bit [135:0] words [64];
    bit         known [64];
    bit [135:0] start;
    bit [135:0] word;
    bit [127:0] base;
    bit [63:0]  first_data;
    bit [63:0]  second_data;
    bit         half;
    bit         masked;
    int         first;
    int         second;
    int         codeword;
    longint     first_cycle;

    start_block(2);
    require_org(1'b1);
    write_minima_floor();
    u_host.act(3'(BANK / 4), 2'(BANK % 4), 17'(ROW));
    for (int c = 0; c < 64; c++) known[c] = 0;

    // One half written: the other half keeps its mark
    for (int trial = 0; trial < 8; trial++) begin
      half = 1'(trial % 2);
      base = random_data();
      generic_pair(first, second);
      start = u_ref.encode(base) ^ two_flips(first, second);
      plant_word(5'(BANK), 18'(ROW), 6'(trial), start);
      first_data = {$urandom, $urandom};
      half_write(BANK, trial, half, first_data);
      u_host.drain();
      word = with_mark(merge(start[127:0], placed(half, first_data), half_keep(half, 8'h00)), half ? 2'b01 : 2'b10);
      array_check(BANK, ROW, trial, word, "one half written onto a double error");
      if (trial < 4) begin
        half_check(BANK, trial, half, word, "written half");
        half_check(BANK, trial, !half, word, "other half");
      end else begin
        half_check(BANK, trial, !half, word, "other half");
        half_check(BANK, trial, half, word, "written half");
      end
      u_host.drain();
      capture_check(word, (trial < 4) ? 2'b10 : 2'b00, "after the reads of both halves");
      words[trial] = word;
      known[trial] = 1;
    end

    // One half written onto a codeword that already has a half mark
    for (int trial = 0; trial < 4; trial++) begin
      bit [1:0] mark;
      codeword = 8 + trial;
      half     = 1'(trial % 2);
      mark     = (trial < 2) ? 2'b01 : 2'b10;
      base     = random_data();
      start    = with_mark(base, mark);
      plant_word(5'(BANK), 18'(ROW), 6'(codeword), start);
      first_data = {$urandom, $urandom};
      half_write(BANK, codeword, half, first_data);
      u_host.drain();
      word = with_mark(merge(base, placed(half, first_data), half_keep(half, 8'h00)), mark & (half ? 2'b01 : 2'b10));
      array_check(BANK, ROW, codeword, word, $sformatf("half %0d written onto mark %b", half, mark));
      half_check(BANK, codeword, 1'b0, word, $sformatf("half %0d written onto mark %b", half, mark));
      half_check(BANK, codeword, 1'b1, word, $sformatf("half %0d written onto mark %b", half, mark));
      words[codeword] = word;
      known[codeword] = 1;
    end

    // Both halves at every gap: the second write clears the mark
    for (int order = 0; order < 2; order++)
      for (int variant = 0; variant < 2; variant++)
        for (int gap = 1; gap <= 8; gap++) begin
          codeword    = 16 + 16 * order + 8 * variant + gap - 1;
          half        = 1'(order);
          masked      = variant == 1;
          base        = random_data();
          first_data  = {$urandom, $urandom};
          second_data = {$urandom, $urandom};
          generic_pair(first, second);
          plant_word(5'(BANK), 18'(ROW), 6'(codeword), u_ref.encode(base) ^ two_flips(first, second));
          if (masked) half_write_masked(BANK, codeword, half, first_data, 8'h00);
          else half_write(BANK, codeword, half, first_data);
          first_cycle = u_host.last_cycle;
          goto_cycle(first_cycle + gap);
          if (masked) half_write_masked(BANK, codeword, !half, second_data, 8'h00);
          else half_write(BANK, codeword, !half, second_data);
          if (u_host.last_cycle != first_cycle + gap)
            check_fail($sformatf("second half written %0d cycles after the first, intended %0d",
                   u_host.last_cycle - first_cycle, gap));
          u_host.drain();
          word = u_ref.encode(placed(half, first_data) | placed(!half, second_data));
          array_check(BANK, ROW, codeword, word, $sformatf("both halves at gap %0d", gap));
          half_check(BANK, codeword, 1'b0, word, $sformatf("both halves at gap %0d", gap));
          half_check(BANK, codeword, 1'b1, word, $sformatf("both halves at gap %0d", gap));
          words[codeword] = word;
          known[codeword] = 1;
        end
    u_host.pre(3'(BANK / 4), 2'(BANK % 4));

    // The same codewords read whole in x8
    start_block_org(1'b0, 2);
    require_org(1'b0);
    u_host.act(3'(BANK / 4), 2'(BANK % 4), 17'(ROW));
    for (int c = 0; c < 64; c++) if (known[c]) whole_check(BANK, c, words[c], "x8 read after the x4 writes");
    u_host.pre(3'(BANK / 4), 2'(BANK % 4));
  endtask

  // ==========================================================================
  // Random array contents written by one sequential x4 pass
  // ==========================================================================
  task automatic test_x4_random_init();
    bit [127:0]  written [bit [10:0]];
    bit [135:0]  word;
    bit [127:0]  data;
    bit [63:0]   fresh;
    bit          corr;
    bit [1:0]    unknown;
    int          classes [4];
    int          dirty;
    longint      checked_before;

    start_block(2);
    require_org(1'b1);
    all_minima_floor();

    // Row 0 of every bank, with each syndrome class planted at least once
    for (int i = 0; i < 4; i++) classes[i] = 0;
    for (int b = 0; b < 32; b++)
      for (int c = 0; c < 64; c++) begin
        int first;
        int second;
        case (c)
          0:       word = u_ref.encode(random_data());
          1:       word = u_ref.encode(random_data()) ^ (136'(1) << ($urandom % UOD_CW_W));
          2:       word = with_mark(random_data(), 2'b01);
          3:       word = with_mark(random_data(), 2'b10);
          4:       word = with_mark(random_data(), 2'b11);
          5: begin
            generic_pair(first, second);
            word = u_ref.encode(random_data()) ^ two_flips(first, second);
          end
          default: word = {$urandom, random_data()};
        endcase
        plant_word(5'(b), 18'd0, 6'(c), word);
        decode_word(word, 1'b1, 1'b0, data, corr, unknown);
        classes[unknown]++;
      end
    $display("tb: before the pass %0d codewords with no unknown half, %0d low, %0d high, %0d both", classes[0],
             classes[1], classes[2], classes[3]);
    if (classes[1] + classes[2] + classes[3] < 32 * 64 * 4 / 10)
      check_fail("fewer than 40 % of the codewords read uncorrectable before the pass");

    // One sequential pass over both halves of every codeword
    for (int b = 0; b < 32; b++) u_host.act(3'(b / 4), 2'(b % 4), 17'd0);
    for (int b = 0; b < 32; b++)
      for (int col = 0; col < 128; col++) begin
        bit [10:0] key;
        key   = {5'(b), 6'(col / 2)};
        fresh = {$urandom, $urandom};
        half_write(b, col / 2, 1'(col % 2), fresh);
        written[key] = (col % 2) ? {fresh, written[key][63:0]} : {64'h0, fresh};
      end
    u_host.drain();

    checked_before = hand_checked;
    for (int b = 0; b < 32; b++)
      for (int col = 0; col < 128; col++) begin
        data = written[{5'(b), 6'(col / 2)}];
        u_host.rd(3'(b / 4), 2'(b % 4), 7'(col));
        expect_hand({64'h0, data[64*(col % 2) +: 64]}, 1'b0, 1'b0, $sformatf("bank %0d col %0d", b, col));
      end
    u_host.drain();
    if (hand_checked - checked_before != 32 * 128)
      check_fail($sformatf("%0d reads checked by hand, %0d issued", hand_checked - checked_before, 32 * 128));
    dirty = 0;
    for (int b = 0; b < 32; b++)
      for (int c = 0; c < 64; c++)
        if (u_array.peek(5'(b), 18'd0, 6'(c)) !== u_ref.encode(written[{5'(b), 6'(c)}])) dirty++;
    if (dirty != 0) check_fail($sformatf("%0d codewords not clean with the written data after the pass", dirty));
    u_host.prea();

    // Single flips in a few codewords, so that the ECS pass counts some
    for (int i = 0; i < 6; i++) plant_flip(5'(5 * i + 1), 18'd0, 6'(11 * i), $urandom % UOD_CW_W);
    row_zero_pass(6, "pass after the x4 initialization");
  endtask

  // ==========================================================================
  // x8 masked writes that replace one half of a marked codeword
  // ==========================================================================
  // Start word of a case: 0 both halves marked, 1 a double error, 2 the low
  // half marked, 3 the high half marked, with the fill in the marked half as
  // an x4 write leaves it. x8 takes no half mark, so every start reads
  // uncorrectable with both halves unknown.
  function automatic bit [135:0] marked_start(int kind, bit [127:0] base);
    int first;
    int second;
    case (kind)
      0: return with_mark(base, 2'b11);
      1: begin
        generic_pair(first, second);
        return u_ref.encode(base) ^ two_flips(first, second);
      end
      2: return with_mark(base, 2'b01);
      default: return with_mark(base, 2'b10);
    endcase
  endfunction

  // An x8 WRM that replaces every byte of one half of a marked codeword
  // keeps bytes of the other half, so the write-back is poisoned whole, and
  // so is a second WRM that replaces every byte of the other half. Only a
  // WRM with an all-zero mask or an x8 WR clears the poison.
  task automatic test_x8_wrm_clear_half();
    localparam int BANK = 27;
    localparam int ROW  = 3;
    bit [135:0] start;
    bit [135:0] word;
    bit [127:0] base;
    bit [127:0] data;
    bit [127:0] merged;
    bit [15:0]  keep;
    bit [7:0]   other_keep;
    bit         half;
    int         codeword;
    longint     first_cycle;
    string      where;

    start_block(2);
    require_org(1'b0);
    write_minima_floor();
    u_host.act(3'(BANK / 4), 2'(BANK % 4), 17'(ROW));

    // Every byte of one half replaced, then every byte of the other
    for (int kind = 0; kind < 4; kind++)
      for (int variant = 0; variant < 4; variant++) begin
        codeword   = 4 * kind + variant;
        half       = 1'(variant % 2);
        other_keep = (variant < 2) ? 8'hFF : (8'($urandom) | 8'h01);
        base       = random_data();
        start      = marked_start(kind, base);
        plant_word(5'(BANK), 18'(ROW), 6'(codeword), start);
        where      = $sformatf("start %0d, half %0d replaced, other half keep %h", kind, half, other_keep);

        keep = half ? {8'h00, other_keep} : {other_keep, 8'h00};
        data = random_data();
        u_host.wrm(3'(BANK / 4), 2'(BANK % 4), 7'(codeword), data, keep);
        u_host.drain();
        word = with_mark(merge(start[127:0], data, keep), 2'b11);
        array_check(BANK, ROW, codeword, word, where);
        if (u_ref.syndrome(u_array.peek(5'(BANK), 18'(ROW), 6'(codeword))) != UOD_POISON_SYN)
          check_fail($sformatf("%s: stored syndrome %h, expected the poison syndrome %h", where,
                 u_ref.syndrome(u_array.peek(5'(BANK), 18'(ROW), 6'(codeword))), UOD_POISON_SYN));
        whole_check(BANK, codeword, word, where);
        u_host.drain();
        capture_check(word, 2'b10, where);

        keep = half ? 16'hFF00 : 16'h00FF;
        data = random_data();
        u_host.wrm(3'(BANK / 4), 2'(BANK % 4), 7'(codeword), data, keep);
        u_host.drain();
        word = with_mark(merge(word[127:0], data, keep), 2'b11);
        array_check(BANK, ROW, codeword, word, {where, ", then the other half"});
        whole_check(BANK, codeword, word, {where, ", then the other half"});
        u_host.drain();
        capture_check(word, 2'b10, {where, ", then the other half"});
      end

    // Kept bytes in both halves poison the codeword as well
    for (int kind = 0; kind < 4; kind++) begin
      codeword = 16 + kind;
      base     = random_data();
      start    = marked_start(kind, base);
      plant_word(5'(BANK), 18'(ROW), 6'(codeword), start);
      keep = {8'($urandom) | 8'h10, 8'($urandom) | 8'h02};
      data = random_data();
      u_host.wrm(3'(BANK / 4), 2'(BANK % 4), 7'(codeword), data, keep);
      u_host.drain();
      word = with_mark(merge(start[127:0], data, keep), 2'b11);
      array_check(BANK, ROW, codeword, word, $sformatf("start %0d, bytes kept in both halves", kind));
      whole_check(BANK, codeword, word, $sformatf("start %0d, bytes kept in both halves", kind));
    end

    // An all-zero mask writes normal check bits
    for (int kind = 0; kind < 4; kind++) begin
      codeword = 20 + kind;
      start    = marked_start(kind, random_data());
      plant_word(5'(BANK), 18'(ROW), 6'(codeword), start);
      data = random_data();
      u_host.wrm(3'(BANK / 4), 2'(BANK % 4), 7'(codeword), data, 16'h0000);
      u_host.drain();
      array_check(BANK, ROW, codeword, u_ref.encode(data), $sformatf("start %0d, all-zero mask", kind));
      whole_check(BANK, codeword, u_ref.encode(data), $sformatf("start %0d, all-zero mask", kind));
    end

    // The second write at gaps 1 to 8 takes the first one's poison, from
    // the forwarding up to a gap of 4 and from the array after
    for (int gap = 1; gap <= 8; gap++) begin
      codeword = 24 + gap;
      half     = 1'(gap % 2);
      base     = random_data();
      start    = marked_start(2 + gap % 2, base);
      plant_word(5'(BANK), 18'(ROW), 6'(codeword), start);
      keep = half ? 16'h00FF : 16'hFF00;
      data = random_data();
      u_host.wrm(3'(BANK / 4), 2'(BANK % 4), 7'(codeword), data, keep);
      merged      = merge(start[127:0], data, keep);
      first_cycle = u_host.last_cycle;
      goto_cycle(first_cycle + gap);
      keep = ~keep;
      data = random_data();
      u_host.wrm(3'(BANK / 4), 2'(BANK % 4), 7'(codeword), data, keep);
      if (u_host.last_cycle != first_cycle + gap)
        check_fail($sformatf("second WRM %0d cycles after the first, intended %0d", u_host.last_cycle - first_cycle, gap));
      u_host.drain();
      word = with_mark(merge(merged, data, keep), 2'b11);
      array_check(BANK, ROW, codeword, word, $sformatf("both halves replaced at gap %0d", gap));
      whole_check(BANK, codeword, word, $sformatf("both halves replaced at gap %0d", gap));
    end

    // An x8 WR clears the poison
    for (int c = 0; c < 4; c++) begin
      data = random_data();
      u_host.wr(3'(BANK / 4), 2'(BANK % 4), 7'(c), data);
      u_host.drain();
      array_check(BANK, ROW, c, u_ref.encode(data), "x8 WR onto a poisoned codeword");
      whole_check(BANK, c, u_ref.encode(data), "x8 WR onto a poisoned codeword");
    end
    u_host.pre(3'(BANK / 4), 2'(BANK % 4));
  endtask

  // ==========================================================================
  // Check-bit override and injection on an x4 write, other half at gaps 1 to 8
  // ==========================================================================
  // The error bits lie in the first half or its check byte, so that the
  // second write keeps them.
  task automatic half_mode_pair(input wrm_mode_e mode, input int gap, input int bank, input int codeword,
                                input bit half, input bit masked, output bit [135:0] word);
    bit [135:0] stored;
    bit [127:0] base;
    bit [127:0] merged;
    bit [127:0] old_data;
    bit [63:0]  first_data;
    bit [63:0]  second_data;
    bit [7:0]   keep;
    bit [7:0]   check;
    bit [7:0]   control;
    bit [1:0]   unknown;
    bit [1:0]   mark;
    bit         corr;
    int         first;
    int         second;
    int         low;
    longint     first_cycle;

    base        = random_data();
    first_data  = {$urandom, $urandom};
    second_data = {$urandom, $urandom};
    keep        = masked ? 8'($urandom) : 8'h00;
    low         = 64 * half;
    first       = -1;
    second      = -1;
    check       = 8'h00;
    plant_word(5'(bank), 18'd0, 6'(codeword), u_ref.encode(base));
    merged = merge(base, placed(half, first_data), half_keep(half, 8'h00));
    case (mode)
      MODE_OVERRIDE: begin
        check   = u_ref.check_bits(merged) ^ u_ref.h_col[low + $urandom % 64];
        control = 8'h02;
      end
      MODE_ONE_BIT: begin
        first   = ($urandom % 4 == 0) ? UOD_DATA_W + $urandom % UOD_CHK_W : low + $urandom % 64;
        control = 8'h04;
      end
      MODE_TWO_FLAGGED: begin
        do begin
          first  = low + $urandom % 72;
          second = low + $urandom % 72;
          if (first >= low + 64) first = UOD_DATA_W + first - low - 64;
          if (second >= low + 64) second = UOD_DATA_W + second - low - 64;
        end while (first == second || u_ref.syn_to_pos[u_ref.h_col[first] ^ u_ref.h_col[second]] >= 0);
        control = 8'h0C;
      end
      default: begin
        do begin
          first  = low + $urandom % 64;
          second = low + $urandom % 64;
        end while (first == second || u_ref.syn_to_pos[u_ref.h_col[first] ^ u_ref.h_col[second]] < 0);
        control = 8'h0C;
      end
    endcase

    if (mode == MODE_OVERRIDE) u_host.regw(UOD_REG_ECC_CHK, check);
    if (first >= 0) u_host.regw(UOD_REG_ECC_POS0, 8'(first));
    if (second >= 0) u_host.regw(UOD_REG_ECC_POS1, 8'(second));
    u_host.regw(UOD_REG_ECC_CTL, control);
    repeat (4) @(posedge clk);
    #0.2ns;

    half_write(bank, codeword, half, first_data);
    first_cycle = u_host.last_cycle;
    goto_cycle(first_cycle + gap);
    if (masked) half_write_masked(bank, codeword, !half, second_data, keep);
    else half_write(bank, codeword, !half, second_data);
    if (u_host.last_cycle != first_cycle + gap)
      check_fail($sformatf("second x4 write %0d cycles after the first, intended %0d", u_host.last_cycle - first_cycle,
             gap));
    u_host.drain();
    u_host.regr(UOD_REG_ECC_CTL, control);
    if (control[UOD_ECC_CTL_INJ_ARM]) check_fail("injection still armed after the injected write");
    u_host.regw(UOD_REG_ECC_CTL, 8'h00);

    // The second write takes the first one's merged data up to a gap of 4,
    // and the decoded array word from a gap of 5
    stored = u_ref.encode(merged);
    if (mode == MODE_OVERRIDE) stored[135:128] = check;
    if (first >= 0) stored[first] = ~stored[first];
    if (second >= 0) stored[second] = ~stored[second];
    if (gap <= UOD_COL_WR_OFS - UOD_COL_RD_OFS) begin
      old_data = merged;
      unknown  = 2'b00;
    end else decode_word(stored, 1'b1, 1'b0, old_data, corr, unknown);
    word = written_word(old_data, unknown, placed(!half, second_data), half_keep(!half, keep), 1'b1, merged, mark);
    if (mode == MODE_OVERRIDE) word[135:128] = check;
    array_check(bank, 0, codeword, word, $sformatf("mode %s gap %0d", mode.name(), gap));
  endtask

  task automatic test_x4_test_modes();
    bit [135:0] word;
    bit [127:0] data;
    bit         corr;
    bit         ue;
    wrm_mode_e  mode;
    int         bank;
    int         codeword;

    start_block(2);
    require_org(1'b1);
    write_minima_floor();
    for (int m = 0; m < 4; m++) u_host.act(3'(2 * m + 1), 2'(m), 17'd0);

    for (int m = 0; m < 4; m++)
      for (int rep = 0; rep < 2; rep++)
        for (int gap = 1; gap <= 8; gap++) begin
          mode     = wrm_mode_e'(m);
          bank     = 4 * (2 * m + 1) + m;
          codeword = 8 * rep + gap - 1;
          half_mode_pair(mode, gap, bank, codeword, 1'(rep), rep == 1, word);
          half_check(bank, codeword, 1'b0, word, $sformatf("mode %s gap %0d", mode.name(), gap));
          half_check(bank, codeword, 1'b1, word, $sformatf("mode %s gap %0d", mode.name(), gap));
          u_host.drain();
          expected_half(word, 1'b1, 1'b0, data, corr, ue);
          capture_check(word, {ue, corr}, $sformatf("mode %s gap %0d, after the read of half 1", mode.name(), gap));
        end
    u_host.prea();
  endtask

  // ==========================================================================
  // Bypass during a write onto a single-bit error
  // ==========================================================================
  task automatic test_x4_bypass_merge();
    localparam int BANK = 6;
    bit [7:0] keep;
    bit       half;
    bit       masked;
    int       position;

    start_block(2);
    require_org(1'b1);
    u_host.act(3'(BANK / 4), 2'(BANK % 4), 17'd5);
    for (int trial = 0; trial < 16; trial++) begin
      half     = 1'(trial % 2);
      masked   = (trial / 2) % 2;
      position = (trial < 12) ? 64 * (1 - half) + $urandom % 64 : 64 * half + $urandom % 64;
      keep     = masked ? (8'($urandom) | 8'(keep_byte(position % 64))) : 8'h00;
      flip_half_write(BANK, 5, trial, half, masked, keep, position, 1'b1);
    end
    u_host.pre(3'(BANK / 4), 2'(BANK % 4));
  endtask

  task automatic test_x8_wrm_bypass_merge();
    localparam int BANK = 17;
    bit [127:0] base;
    bit [127:0] fresh;
    bit [127:0] expected;
    bit [15:0]  keep;
    int         position;

    start_block(2);
    require_org(1'b0);
    u_host.act(3'(BANK / 4), 2'(BANK % 4), 17'd9);
    for (int trial = 0; trial < 16; trial++) begin
      position = (trial < 14) ? $urandom % UOD_DATA_W : UOD_DATA_W + $urandom % UOD_CHK_W;
      keep     = keep_byte(position) | (16'($urandom) & 16'($urandom));
      base     = random_data();
      fresh    = random_data();
      plant_word(5'(BANK), 18'd9, 6'(trial), u_ref.encode(base));
      plant_flip(5'(BANK), 18'd9, 6'(trial), position);

      u_host.regw(UOD_REG_ECC_CTL, 8'h01);
      whole_check(BANK, trial, u_ref.encode(base) ^ (136'(1) << position), "read under bypass");
      u_host.wrm(3'(BANK / 4), 2'(BANK % 4), 7'(trial), fresh, keep);
      u_host.drain();
      u_host.regw(UOD_REG_ECC_CTL, 8'h00);

      expected = merge(base, fresh, keep);
      array_check(BANK, 9, trial, u_ref.encode(expected), $sformatf("flip at bit %0d, WRM under bypass", position));
      whole_check(BANK, trial, u_ref.encode(expected), $sformatf("flip at bit %0d, WRM under bypass", position));
    end
    u_host.pre(3'(BANK / 4), 2'(BANK % 4));
  endtask

  // ==========================================================================
  // Ignored bits of the column field and the data buses
  // ==========================================================================
  typedef struct {
    bit [1:0]   op;
    bit [5:0]   codeword;
    bit         half;
    bit [127:0] data;
    bit [15:0]  keep;
    bit [127:0] noise_data;
    bit [15:0]  noise_keep;
    bit         noise_col;
  } twin_command_t;

  twin_command_t twin_commands [$];
  bit [135:0]    twin_start    [16];
  bit            read_logging;
  bit [129:0]    read_log      [$];

  initial read_logging = 0;

  always @(posedge clk)
    if (read_logging && rst_n === 1'b1 && host_rvalid === 1'b1) read_log.push_back({host_rue, host_rcorr, host_rdata});

  // Start words of every syndrome class, and one traffic list for both runs
  function automatic void twin_prepare(bit x4);
    int first;
    int second;
    twin_commands.delete();
    for (int c = 0; c < 16; c++)
      case (c % 6)
        0: twin_start[c] = u_ref.encode(random_data());
        1: twin_start[c] = u_ref.encode(random_data()) ^ (136'(1) << ($urandom % UOD_CW_W));
        2: twin_start[c] = with_mark(random_data(), 2'b01);
        3: twin_start[c] = with_mark(random_data(), 2'b10);
        4: twin_start[c] = with_mark(random_data(), 2'b11);
        default: begin
          do begin
            first  = $urandom % UOD_CW_W;
            second = $urandom % UOD_CW_W;
          end while (first == second || u_ref.syn_to_pos[u_ref.h_col[first] ^ u_ref.h_col[second]] >= 0);
          twin_start[c] = u_ref.encode(random_data()) ^ two_flips(first, second);
        end
      endcase
    for (int i = 0; i < 400; i++) begin
      twin_command_t command;
      case ($urandom % 5)
        0, 1:    command.op = UOD_COP_RD;
        2:       command.op = UOD_COP_WR;
        default: command.op = UOD_COP_WRM;
      endcase
      command.codeword   = 6'($urandom % 16);
      command.half       = 1'($urandom);
      command.data       = x4 ? {64'h0, $urandom, $urandom} : random_data();
      command.keep       = x4 ? {8'h00, 8'($urandom)} : 16'($urandom);
      command.noise_data = x4 ? {$urandom, $urandom, 64'h0} : '0;
      command.noise_keep = x4 ? {8'($urandom), 8'h00} : 16'h0000;
      command.noise_col  = x4 ? 1'b0 : 1'($urandom);
      twin_commands.push_back(command);
    end
  endfunction

  // One run of the traffic in one bank, with or without the noise. Returns
  // the reads seen at the port and the commands that carried noise.
  task automatic twin_run(bit x4, int bank, bit noisy, output bit [129:0] reads [$], output int noisy_commands);
    bit [6:0]   col;
    bit [127:0] data;
    bit [15:0]  keep;
    noisy_commands = 0;
    for (int c = 0; c < 16; c++) plant_word(5'(bank), 18'd0, 6'(c), twin_start[c]);
    u_host.act(3'(bank / 4), 2'(bank % 4), 17'd0);
    read_log.delete();
    read_logging = 1;
    foreach (twin_commands[i]) begin
      twin_command_t command;
      command = twin_commands[i];
      col     = x4 ? {command.codeword, command.half} : {noisy & command.noise_col, command.codeword};
      data    = command.data | (noisy ? command.noise_data : '0);
      keep    = (command.op == UOD_COP_WR && !x4) ? 16'h0000 : command.keep | (noisy ? command.noise_keep : '0);
      if (noisy && (col[6] != 0 && !x4 || command.noise_data != 0 && command.op != UOD_COP_RD)) noisy_commands++;
      u_host.col_issue(command.op, 3'(bank / 4), 2'(bank % 4), col, command.op == UOD_COP_RD ? '0 : data,
                       command.op == UOD_COP_RD ? '0 : keep, 1'b1);
      if (!u_host.last_executed) check_fail($sformatf("twin command %0d dropped", i));
    end
    u_host.drain();
    read_logging = 0;
    reads = read_log;
    u_host.pre(3'(bank / 4), 2'(bank % 4));
  endtask

  task automatic twin_compare(bit x4, int noisy_bank, int quiet_bank);
    bit [129:0] noisy_reads [$];
    bit [129:0] quiet_reads [$];
    int         noisy_commands;
    int         unused;
    int         reads;
    string      org;
    org = x4 ? "x4" : "x8";
    twin_prepare(x4);
    twin_run(x4, noisy_bank, 1'b1, noisy_reads, noisy_commands);
    twin_run(x4, quiet_bank, 1'b0, quiet_reads, unused);
    reads = 0;
    foreach (twin_commands[i]) if (twin_commands[i].op == UOD_COP_RD) reads++;
    if (noisy_commands < 100) check_fail($sformatf("%s: only %0d commands carried noise", org, noisy_commands));
    if (noisy_reads.size() != reads || quiet_reads.size() != reads)
      check_fail($sformatf("%s: %0d and %0d reads returned, %0d issued", org, noisy_reads.size(), quiet_reads.size(),
             reads));
    else
      foreach (noisy_reads[i])
        if (noisy_reads[i] !== quiet_reads[i])
          check_fail($sformatf("%s: read %0d with noise %h, without %h", org, i, noisy_reads[i], quiet_reads[i]));
    for (int c = 0; c < 16; c++)
      if (u_array.peek(5'(noisy_bank), 18'd0, 6'(c)) !== u_array.peek(5'(quiet_bank), 18'd0, 6'(c)))
        check_fail($sformatf("%s: codeword %0d holds %h after the run with noise, %h after the run without", org, c,
               u_array.peek(5'(noisy_bank), 18'd0, 6'(c)), u_array.peek(5'(quiet_bank), 18'd0, 6'(c))));
    $display("tb: %s: %0d commands, %0d with noise, %0d reads compared", org, twin_commands.size(), noisy_commands,
             reads);
  endtask

  task automatic test_x4_ignored_bits();
    start_block_org(1'b0, 2);
    require_org(1'b0);
    write_minima_floor();
    twin_compare(1'b0, 3, 22);

    start_block_org(1'b1, 2);
    require_org(1'b1);
    write_minima_floor();
    twin_compare(1'b1, 12, 29);
  endtask
