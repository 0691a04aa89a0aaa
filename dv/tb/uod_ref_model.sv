// ============================================================================
// uod_ref_model.sv : transaction-level reference model of the block
// ============================================================================

`timescale 1ns / 1ps

module uod_ref_model;

`include "uod_geom.vh"
`include "uod_ops.vh"
`include "uod_pipe.vh"
`include "uod_timing.vh"
`include "uod_regmap.vh"
`include "uod_hmatrix.vh"
`include "uod_chk_regs.vh"

  typedef enum int {
    KIND_NONE,
    KIND_RO,
    KIND_RW,
    KIND_W1C,
    KIND_WO,
    KIND_MIXED
  } reg_kind_e;

  localparam int VIOL_SETTLE = 6;

  // Cycle of a host write at the encoder, where the test modes apply, and
  // from an array read to its log event
  localparam int ENCODE_OFS    = 5;
  localparam int LOG_EVENT_OFS = 4;

  // From a repair register write, and from the fuse acknowledge of a hard
  // repair, to the cycle by whose end the log has taken the new mapping
  localparam int LOG_SOFT_OFS  = 4;
  localparam int LOG_HARD_OFS  = 2;

  // Mark syndromes of the specification, by unknown halves (bit 0 low half,
  // bit 1 high half), and the fill of a half-marked half
  localparam bit [7:0]  MARK_LO_SYN   = 8'h84;
  localparam bit [7:0]  MARK_HI_SYN   = 8'h90;
  localparam bit [7:0]  MARK_BOTH_SYN = 8'hFF;
  localparam bit [63:0] HALF_FILL     = 64'h3A2E9F5F5193062A;

  typedef struct {
    longint     cycle;
    bit [28:0]  key;
    bit [135:0] previous;
    bit [127:0] written;
    bit [1:0]   mark;
    bit         x4;
    bit         half;
    longint     seq;
  } write_t;

  // A host write waiting for its encoder cycle, where the test modes apply
  typedef struct {
    longint     seq;
    longint     cycle;
    bit [28:0]  key;
    bit [127:0] merged;
    bit [1:0]   mark;
  } encode_t;

  // ==========================================================================
  // Code
  // ==========================================================================
  // Forced fault of the testbench, and whether it changed the last command
  // Organization captured at reset, which decides half marks
  bit         org_x4;

  int         fault_site;
  int         fault_bit;
  bit         fault_value;
  bit         fault_excited;

  bit [  7:0] h_col  [136];
  bit [127:0] h_row  [8];
  int         syn_to_pos [256];

  function automatic bit [7:0] check_bits(bit [127:0] data);
    bit [7:0] check;
    for (int i = 0; i < 8; i++) check[i] = ^(data & h_row[i]);
    return check;
  endfunction

  function automatic bit [135:0] encode(bit [127:0] data);
    return {check_bits(data), data};
  endfunction

  function automatic bit [7:0] syndrome(bit [135:0] word);
    return check_bits(word[127:0]) ^ word[135:128];
  endfunction

  // Decoder outcome of the specification's table, with bypass
  function automatic void decode(input bit [135:0] word, input bit bypass, output bit [127:0] data,
                                 output bit corrected, output bit uncorrectable);
    bit [7:0] s;
    int       pos;
    s             = syndrome(word);
    data          = word[127:0];
    corrected     = 0;
    uncorrectable = 0;
    if (s != 0) begin
      pos = syn_to_pos[s];
      if (pos < 0) uncorrectable = 1;
      else begin
        corrected = 1;
        if (pos < UOD_DATA_W && !bypass) data[pos] = ~data[pos];
      end
    end
  endfunction

  // Decoder result of an array read with the forced fault of the test, if
  // any: the full corrected codeword, the syndrome the decoder acted on and
  // the outcome. excited tells whether the fault changed a bit at its site.
  // A stuck result bus bit is applied to result only, and port_data keeps
  // the value before it, because the decoder drives the read port from its
  // own registers and the forced bus feeds the checker and the merge.
  function automatic void decode_result(input bit [135:0] word, output bit [135:0] result, output bit [127:0] port_data,
                                        output bit [7:0] used, output bit corrected, output bit [1:0] unknown,
                                        output bit excited);
    int pos;
    used    = syndrome(word);
    excited = 0;
    if (fault_site == FAULT_SYNDROME) begin
      excited             = used[fault_bit] != fault_value;
      used[fault_bit]     = fault_value;
    end
    result    = word;
    corrected = 0;
    pos       = (used == 0) ? -1 : syn_to_pos[used];
    if (pos >= 0) begin
      result[pos] = ~result[pos];
      corrected   = 1;
    end
    unknown   = unknown_of_syndrome(word, used);
    port_data = result[127:0];
    if (fault_site == FAULT_RESULT) begin
      excited                 = result[fault_bit] != fault_value;
      result[fault_bit]       = fault_value;
    end
  endfunction

  // Syndrome the read check expects of a decoder result
  function automatic bit [7:0] read_expected(bit [7:0] used);
    return (used == 0 || syn_to_pos[used] >= 0) ? 8'h00 : used;
  endfunction

  function automatic bit [7:0] mark_syndrome(bit [1:0] mark);
    case (mark)
      2'b01:   return MARK_LO_SYN;
      2'b10:   return MARK_HI_SYN;
      2'b11:   return MARK_BOTH_SYN;
      default: return 8'h00;
    endcase
  endfunction

  // Halves of a codeword whose data is not known: none for a clean or
  // correctable word, the marked half for a half mark with the fill in that
  // half (x4 only), and both for any other uncorrectable syndrome
  function automatic bit [1:0] unknown_halves(bit [135:0] word);
    return unknown_of_syndrome(word, syndrome(word));
  endfunction

  function automatic bit [1:0] unknown_of_syndrome(bit [135:0] word, bit [7:0] s);
    if (s == 0 || syn_to_pos[s] >= 0) return 2'b00;
    if (org_x4 && s == MARK_LO_SYN && word[63:0] == HALF_FILL) return 2'b01;
    if (org_x4 && s == MARK_HI_SYN && word[127:64] == HALF_FILL) return 2'b10;
    return 2'b11;
  endfunction

  function automatic string mark_name(bit [1:0] mark);
    case (mark)
      2'b01:   return "lo";
      2'b10:   return "hi";
      2'b11:   return "both";
      default: return "none";
    endcase
  endfunction

  // ==========================================================================
  // Expected array contents, by physical address
  // ==========================================================================
  bit [135:0] mem [bit [28:0]];
  write_t     recent [$];
  encode_t    encoding [$];
  longint     write_seq;

  // Errant-address log
  typedef struct {
    bit         valid;
    bit         current;
    bit         ue;
    bit         written;
    bit [3:0]   rank;
    bit [7:0]   count;
    bit [7:0]   syndrome;
    bit [1:0]   source;
    bit [5:0]   col;
    bit [16:0]  row;
    bit [4:0]   bank;
    bit [4:0]   tag;
  } log_entry_t;

  // Actions in one cycle apply in this order
  typedef enum int {
    LOG_CLEAR,
    LOG_EVENT,
    LOG_WRITE,
    LOG_REPAIR,
    LOG_RELEASE
  } log_kind_e;

  typedef struct {
    longint     cycle;
    log_kind_e  kind;
    longint     seq;
    bit [4:0]   bank;
    bit [16:0]  row;
    bit [5:0]   col;
    bit [4:0]   tag;
    bit [7:0]   syndrome;
    bit [1:0]   source;
    bit         ue;
    bit [28:0]  place;
  } log_action_t;

  localparam int LOG_COUNT_MAX = 255;
  localparam int LOG_CTR_MAX   = 65535;

  log_entry_t  log_slots [UOD_LOG_ENTRIES];
  int          log_event_total;
  int          log_lost_total;
  int          log_missed_total;
  log_action_t log_queue [$];
  longint      log_seq;
  longint      log_done_until;
  longint      log_clear_cycle;
  bit [63:0]   log_latch;
  bit [63:0]   log_latch_care;

  // Array reads of host commands and writes of host commands by cycle, and
  // the ECS write-backs seen on the array write lane
  bit [28:0]   host_reads  [longint];
  bit [28:0]   host_writes [longint];
  longint      ecs_write_cycle [$];
  bit [28:0]   ecs_write_place [$];

  // ECC_CTL injection arm bookkeeping
  bit          arm_clear_pending;
  longint      arm_clear_cycle;
  longint      ecc_ctl_write_cycle;

  function automatic bit [28:0] cell_key(bit [4:0] bank, bit [17:0] prow, bit [5:0] col);
    return {bank, prow, col};
  endfunction

  function automatic bit [135:0] mem_get(bit [28:0] key);
    return mem.exists(key) ? mem[key] : '0;
  endfunction

  // Array value seen by a read issued in cycle t + UOD_COL_RD_OFS
  function automatic bit [135:0] mem_seen_by_read(bit [28:0] key, longint t);
    bit [135:0] value;
    value = mem_get(key);
    for (int i = recent.size() - 1; i >= 0; i--)
      if (recent[i].key == key && recent[i].cycle + UOD_COL_WR_OFS >= t + UOD_COL_RD_OFS)
        value = recent[i].previous;
    return value;
  endfunction

  function automatic longint mem_write(bit [28:0] key, bit [135:0] value, bit [127:0] written, bit [1:0] mark, bit x4,
                                      bit half, longint t);
    write_t entry;
    write_seq++;
    entry.seq      = write_seq;
    entry.cycle    = t;
    entry.key      = key;
    entry.previous = mem_get(key);
    entry.written  = written;
    entry.mark     = mark;
    entry.x4       = x4;
    entry.half     = half;
    recent.push_back(entry);
    while (recent.size() > 16) void'(recent.pop_front());
    mem[key] = value;
    return entry.seq;
  endfunction

  // The word of a write known only at its encoder cycle replaces the value
  // that it left in the array, which is the previous value of the next
  // write to the codeword when there is one
  function automatic void mem_settle_write(longint seq, bit [28:0] key, bit [135:0] value);
    int found;
    found = -1;
    foreach (recent[i]) if (recent[i].seq == seq) found = i;
    if (found < 0) begin
      fail($sformatf("write %0d left the write history before its encoder cycle", seq));
      return;
    end
    for (int i = found + 1; i < recent.size(); i++)
      if (recent[i].key == key) begin
        recent[i].previous = value;
        return;
      end
    mem[key] = value;
  endfunction

  // Writes whose array write falls at or after a reset in cycle x are lost
  function automatic void reset_writes(longint x);
    settle(x);
    encoding.delete();
    for (int i = recent.size() - 1; i >= 0; i--)
      if (recent[i].cycle + UOD_COL_WR_OFS >= x) mem[recent[i].key] = recent[i].previous;
  endfunction

  // Backdoor changes made by the tests together with the array model
  function automatic void flip(bit [4:0] bank, bit [17:0] prow, bit [5:0] col, int position);
    bit [28:0] key;
    key = cell_key(bank, prow, col);
    mem[key] = mem_get(key) ^ (136'(1) << position);
  endfunction

  function automatic void poke(bit [4:0] bank, bit [17:0] prow, bit [5:0] col, bit [135:0] value);
    mem[cell_key(bank, prow, col)] = value;
  endfunction

  function automatic bit [135:0] peek(bit [4:0] bank, bit [17:0] prow, bit [5:0] col);
    return mem_get(cell_key(bank, prow, col));
  endfunction

  // ==========================================================================
  // Bank, slot and spacing state (host view)
  // ==========================================================================
  bit         bank_open      [32];
  bit         bank_open_prev [32];
  longint     bank_change    [32];
  bit [16:0]  bank_lrow      [32];
  bit [17:0]  bank_prow      [32];
  longint     slot_start     [32];
  longint     slot_end       [32];
  longint     last_act       [32];
  longint     last_pre       [32];
  longint     last_rd        [32];
  longint     last_wr        [32];
  longint     act_history    [$];
  bit         init_done;
  bit         init_unknown;
  bit         in_reset;
  longint     accept_from;
  bit         strap_differs;

  // Repair mirror
  bit         hard_valid [32][8];
  bit [16:0]  hard_row   [32][8];
  bit         soft_valid [32][4];
  bit [16:0]  soft_row   [32][4];
  longint     soft_cycle [32][4];
  bit         hard_busy;
  bit [ 4:0]  hard_bank;
  bit [ 2:0]  hard_entry;
  bit [16:0]  hard_rrow;
  bit         ecs_pos_known;

  // Violations
  bit [ 6:0]  viol;
  bit [ 6:0]  viol_care;
  bit [ 7:0]  viol_fclass;
  bit [ 4:0]  viol_fbank;
  longint     viol_cycle;
  longint     last_violation;
  bit [ 6:0]  viol_at_cycle_start;
  bit         viol_cand_valid;
  int         viol_cand_class;
  bit         viol_cand_row;
  int         viol_counts [7];

  // Cover points of the test plan, counted by name
  int         cover_counts [string];

  function automatic void cover_hit(string name);
    if (!cover_counts.exists(name)) cover_counts[name] = 0;
    cover_counts[name]++;
  endfunction

  function automatic void cover_report();
    foreach (cover_counts[name]) $display("COVER %s %0d", name, cover_counts[name]);
  endfunction

  // Every cover point of the test plan is reported from zero, so that the
  // coverage report sees the unreached ones too.
  initial begin
    string names[$];
    string log_names[$];
    string rtab_names[$];
    log_names = '{"log_hit", "log_miss_empty", "log_evict", "log_count_saturated", "log_written_set",
                  "log_written_cleared", "log_event_with_clear", "log_event_disabled", "log_retire",
                  "log_retire_release", "log_forwarded_no_event", "log_qmark_no_event"};
    names = '{"read_clean", "read_corrected", "read_uncorrectable", "read_bypass",
              "wrm_onto_corrected", "wrm_poison", "wrm_full_mask_onto_uncorrectable",
              "check_override_write", "inject_one_bit", "inject_two_bits",
              "prea_open_banks", "prea_no_bank_open", "act_spare_row",
              "row_and_column_same_bank_same_cycle", "reset_with_reads_in_flight",
              "alert_rise", "alert_fall", "alert_two_banks_pending",
              "backoff_limit_reached", "chk_write_fail", "chk_read_fail", "chk_both_fail_one_cycle",
              "chk_clear_with_pulse", "chk_count_saturated", "chk_write_skipped", "chk_test_write",
              "chk_test_read"};
    for (int gap = 1; gap <= 8; gap++) names.push_back($sformatf("wrm_after_write_gap_%0d", gap));
    for (int gap = 1; gap <= 8; gap++) names.push_back($sformatf("x4_other_half_gap_%0d", gap));
    // All 16 pairs of old unknown halves and new mark, the 7 that the mark
    // rule cannot give among them, so that the report lists them as excluded
    for (int old = 0; old < 4; old++)
      for (int mark = 0; mark < 4; mark++) names.push_back({"mark_", mark_name(2'(old)), "_to_", mark_name(2'(mark))});
    names.push_back("x4_read_unmarked_half");
    names.push_back("write_forwarded_mark");
    names.push_back("strap_change_after_capture");
    names.push_back("nrr_spare_row");
    names.push_back("nrr_hot_before_step_pending");
    names.push_back("nrr_hot_before_step_directed");
    names.push_back("pre_dropped_write_owed");
    names.push_back("prea_dropped_write_owed");
    names.push_back("slot_dropped_after_pre");
    foreach (log_names[i]) names.push_back(log_names[i]);
    for (int cls = 0; cls < 5; cls++) names.push_back($sformatf("violation_class_%0d", cls));
    names.push_back("violation_class_6");
    rtab_names = '{"rtab_flip_planted", "rtab_corrected_read", "rtab_read_uncorrectable", "rtab_act_detecting",
                   "rtab_act_refused_lost", "rtab_act_refused_reload", "rtab_col_untrusted",
                   "rtab_col_early_executed", "rtab_pre_clears_untrusted", "rtab_nrr_detecting",
                   "rtab_nrr_refused", "rtab_hard_refused_lost", "rtab_repair_refused_reload",
                   "rtab_reload_done", "rtab_reload_refused", "rtab_cecnt_saturated", "rtab_clear_cecnt"};
    foreach (rtab_names[i]) names.push_back(rtab_names[i]);
    for (int op = 3; op <= 7; op++) names.push_back($sformatf("slot_op_%0d", op));
    foreach (names[i]) if (!cover_counts.exists(names[i])) cover_counts[names[i]] = 0;
  end

  // Statistics
  int         errors;
  longint     reads_predicted;
  longint     writes_predicted;

  // ==========================================================================
  // Self-checking trees
  // ==========================================================================
  typedef struct {
    longint     cycle;
    int         kind;
    bit [135:0] word;
    bit [7:0]   expected;
  } check_t;

  // Checks not yet taken into CHK_FAULT, pulses and clears by cycle (bits
  // 1:0 pulses, bit 2 clear), CHK_TEST and CHK_TPOS by write cycle
  check_t     chk_checks [$];
  bit [2:0]   chk_events [longint];
  bit [1:0]   chk_test_at [longint];
  bit [7:0]   chk_tpos_at [longint];
  bit [1:0]   chk_sticky;
  int         chk_count;
  longint     chk_pulses [2];

  function automatic void chk_reset();
    chk_checks.delete();
    chk_events.delete();
    chk_test_at.delete();
    chk_tpos_at.delete();
    chk_sticky = '0;
    chk_count  = 0;
  endfunction

  function automatic void chk_record(longint c, int kind, bit [135:0] word, bit [7:0] expected);
    check_t entry;
    entry.cycle    = c;
    entry.kind     = kind;
    entry.word     = word;
    entry.expected = expected;
    chk_checks.push_back(entry);
  endfunction

  // A register write in cycle w applies to the checks of cycle w+1 onwards.
  // The latest write before c is searched for in full, because prev() of an
  // associative array returns nothing in Verilator 5.052.
  function automatic bit [1:0] chk_test_for(longint c);
    bit [1:0] test;
    longint   latest;
    test   = 2'b00;
    latest = -1;
    foreach (chk_test_at[w])
      if (w < c && w > latest) begin
        latest = w;
        test   = chk_test_at[w];
      end
    return test;
  endfunction

  function automatic bit [7:0] chk_tpos_for(longint c);
    bit [7:0] position;
    longint   latest;
    position = 8'd0;
    latest   = -1;
    foreach (chk_tpos_at[w])
      if (w < c && w > latest) begin
        latest   = w;
        position = chk_tpos_at[w];
      end
    return position;
  endfunction

  // The checker sees bit CHK_TPOS inverted while its test is enabled
  function automatic bit chk_fails(check_t entry);
    bit [135:0] seen;
    bit [  1:0] test;
    bit [  7:0] position;
    seen     = entry.word;
    test     = chk_test_for(entry.cycle);
    position = chk_tpos_for(entry.cycle);
    if (test[entry.kind] && position < UOD_CW_W) seen[position] = ~seen[position];
    if (test[entry.kind]) cover_hit(entry.kind == CHK_WRITE ? "chk_test_write" : "chk_test_read");
    return syndrome(seen) != entry.expected;
  endfunction

  // Takes every pulse before cycle r into the sticky bits and the count
  function automatic void chk_advance(longint r);
    check_t   pending [$];
    longint   p;
    bit [2:0] bits;
    int       pulses;

    foreach (chk_checks[i]) begin
      if (chk_checks[i].cycle + 1 >= r) pending.push_back(chk_checks[i]);
      else if (chk_fails(chk_checks[i])) begin
        p = chk_checks[i].cycle + 1;
        if (!chk_events.exists(p)) chk_events[p] = '0;
        chk_events[p][chk_checks[i].kind] = 1'b1;
      end
    end
    chk_checks = pending;

    while (chk_events.first(p) && p < r) begin
      bits   = chk_events[p];
      pulses = int'(bits[0]) + int'(bits[1]);
      chk_events.delete(p);
      if (bits[0]) chk_pulses[CHK_WRITE]++;
      if (bits[1]) chk_pulses[CHK_READ]++;
      if (bits[0]) cover_hit("chk_write_fail");
      if (bits[1]) cover_hit("chk_read_fail");
      if (pulses == 2) cover_hit("chk_both_fail_one_cycle");
      if (bits[2]) begin
        if (pulses != 0) cover_hit("chk_clear_with_pulse");
        chk_sticky = bits[1:0];
        chk_count  = pulses;
      end else begin
        chk_sticky |= bits[1:0];
        chk_count  += pulses;
        if (chk_count >= 255) begin
          if (chk_count > 255) cover_hit("chk_count_saturated");
          chk_count = 255;
        end
      end
    end
  endfunction

  function automatic bit [15:0] chk_fault_value(longint r);
    chk_advance(r);
    return {8'(chk_count), 6'd0, chk_sticky};
  endfunction

  // ==========================================================================
  // Registers
  // ==========================================================================
  reg_kind_e  kind_of   [256];
  int         base_of   [256];
  int         bytes_of  [256];
  bit [31:0]  mask_of   [256];
  bit [31:0]  reset_of  [256];
  bit [31:0]  value     [256];
  bit [31:0]  staged    [256];
  bit [31:0]  latch     [256];
  bit [31:0]  latch_care [256];
  longint     w1c_cycle  [256];
  bit         dynamic   [256];
  longint     capture_cycle;

  function automatic void define_reg(bit [7:0] base, int bytes, reg_kind_e kind, bit [31:0] reset,
                                     bit [31:0] mask, bit is_dynamic);
    for (int i = 0; i < bytes; i++) begin
      kind_of[base + i]  = kind;
      base_of[base + i]  = base;
      bytes_of[base + i] = bytes;
    end
    mask_of[base]  = mask;
    reset_of[base] = reset;
    dynamic[base]  = is_dynamic;
  endfunction

  function automatic void define_map();
    for (int a = 0; a < 256; a++) begin
      kind_of[a]  = KIND_NONE;
      base_of[a]  = a;
      bytes_of[a] = 1;
      mask_of[a]  = 0;
      reset_of[a] = 0;
      dynamic[a]  = 0;
    end
    define_reg(UOD_REG_ID,          1, KIND_RO,    UOD_ID_VALUE,     32'hFF,       0);
    define_reg(UOD_REG_REV,         1, KIND_RO,    UOD_REV_VALUE,    32'hFF,       0);
    define_reg(UOD_REG_STATUS,      1, KIND_RO,    0,                32'h1F,       1);
    define_reg(UOD_REG_OPEN0,       4, KIND_RO,    0,                32'hFFFFFFFF, 1);
    define_reg(UOD_REG_VIOL,        1, KIND_W1C,   0,                32'h7F,       1);
    define_reg(UOD_REG_VIOL_FCLASS, 1, KIND_RO,    0,                32'h87,       1);
    define_reg(UOD_REG_VIOL_FBANK,  1, KIND_RO,    0,                32'h1F,       1);
    define_reg(UOD_REG_T_RCD,       1, KIND_RW,    UOD_TRCD_RST,     32'hFF,       0);
    define_reg(UOD_REG_T_RP,        1, KIND_RW,    UOD_TRP_RST,      32'hFF,       0);
    define_reg(UOD_REG_T_RAS,       1, KIND_RW,    UOD_TRAS_RST,     32'hFF,       0);
    define_reg(UOD_REG_T_RC,        1, KIND_RW,    UOD_TRC_RST,      32'hFF,       0);
    define_reg(UOD_REG_T_RRD_S,     1, KIND_RW,    UOD_TRRDS_RST,    32'hFF,       0);
    define_reg(UOD_REG_T_RRD_L,     1, KIND_RW,    UOD_TRRDL_RST,    32'hFF,       0);
    define_reg(UOD_REG_T_FAW,       1, KIND_RW,    UOD_TFAW_RST,     32'hFF,       0);
    define_reg(UOD_REG_T_CCD_S,     1, KIND_RW,    UOD_TCCDS_RST,    32'hFF,       0);
    define_reg(UOD_REG_T_CCD_L,     1, KIND_RW,    UOD_TCCDL_RST,    32'hFF,       0);
    define_reg(UOD_REG_T_CCD_L_WR,  1, KIND_RW,    UOD_TCCDLWR_RST,  32'hFF,       0);
    define_reg(UOD_REG_T_CCD_M,     1, KIND_RW,    UOD_TCCDM_RST,    32'hFF,       0);
    define_reg(UOD_REG_T_WTR_S,     1, KIND_RW,    UOD_TWTRS_RST,    32'hFF,       0);
    define_reg(UOD_REG_T_WTR_L,     1, KIND_RW,    UOD_TWTRL_RST,    32'hFF,       0);
    define_reg(UOD_REG_T_RTW,       1, KIND_RW,    UOD_TRTW_RST,     32'hFF,       0);
    define_reg(UOD_REG_T_WR,        1, KIND_RW,    UOD_TWR_RST,      32'hFF,       0);
    define_reg(UOD_REG_T_RTP,       1, KIND_RW,    UOD_TRTP_RST,     32'hFF,       0);
    define_reg(UOD_REG_T_RFCAB,     2, KIND_RW,    UOD_TRFCAB_RST,   32'h0FFF,     0);
    define_reg(UOD_REG_T_RFCSB,     2, KIND_RW,    UOD_TRFCSB_RST,   32'h0FFF,     0);
    define_reg(UOD_REG_T_RFM,       2, KIND_RW,    UOD_TRFM_RST,     32'h0FFF,     0);
    define_reg(UOD_REG_T_ECSM,      2, KIND_RW,    UOD_TECSM_RST,    32'h0FFF,     0);
    define_reg(UOD_REG_T_REFI,      2, KIND_RW,    UOD_TREFI_RST,    32'hFFFF,     0);
    define_reg(UOD_REG_REF_INIT,    1, KIND_RW,    0,                32'h8F,       0);
    define_reg(UOD_REG_REF_SEL,     1, KIND_RW,    0,                32'h1F,       0);
    define_reg(UOD_REG_REF_CREDIT,  1, KIND_RO,    0,                32'hFF,       1);
    define_reg(UOD_REG_REF_PTR,     2, KIND_RO,    0,                32'h3FFF,     1);
    define_reg(UOD_REG_ECC_CTL,     1, KIND_RW,    0,                32'h0F,       0);
    define_reg(UOD_REG_ECC_CHK,     1, KIND_RW,    0,                32'hFF,       0);
    define_reg(UOD_REG_ECC_POS0,    1, KIND_RW,    0,                32'hFF,       0);
    define_reg(UOD_REG_ECC_POS1,    1, KIND_RW,    0,                32'hFF,       0);
    define_reg(UOD_REG_ECC_SYN,     1, KIND_RO,    0,                32'hFF,       0);
    define_reg(UOD_REG_ECC_LCHK,    1, KIND_RO,    0,                32'hFF,       0);
    define_reg(UOD_REG_ECC_LFLAGS,  1, KIND_RO,    0,                32'h03,       0);
    define_reg(CHK_REG_FAULT,       2, KIND_RO,    0,                32'hFF03,     1);
    define_reg(CHK_REG_CMD,         1, KIND_WO,    0,                32'h01,       0);
    define_reg(CHK_REG_TEST,        1, KIND_RW,    0,                32'h03,       0);
    define_reg(CHK_REG_TPOS,        1, KIND_RW,    0,                32'hFF,       0);
    define_reg(UOD_REG_MIT_CTL,     1, KIND_RW,    1,                32'h01,       0);
    define_reg(UOD_REG_MIT_THR,     2, KIND_RW,    UOD_MIT_THR_RST,  32'h7FF,      0);
    define_reg(UOD_REG_MIT_PTHR,    2, KIND_RW,    UOD_MIT_PTHR_RST, 32'h7FF,      0);
    define_reg(UOD_REG_MIT_BOLIM,   1, KIND_RW,    UOD_MIT_BOLIM_RST, 32'hFF,      0);
    define_reg(UOD_REG_MIT_HOLD,    2, KIND_RW,    UOD_MIT_HOLD_RST, 32'hFFFF,     0);
    define_reg(UOD_REG_MIT_PEND,    4, KIND_RO,    0,                32'hFFFFFFFF, 1);
    define_reg(UOD_REG_MIT_STAT,    1, KIND_W1C,   0,                32'h03,       1);
    define_reg(UOD_REG_MIT_OVFCNT,  2, KIND_RO,    0,                32'hFFFF,     1);
    define_reg(UOD_REG_ACT_PERRCNT, 2, KIND_RO,    0,                32'hFFFF,     1);
    define_reg(UOD_REG_MIT_CMD,     1, KIND_WO,    0,                32'h01,       0);
    define_reg(UOD_REG_T_NRR,       2, KIND_RW,    UOD_TNRR_RST,     32'h0FFF,     0);
    define_reg(UOD_REG_NRR_PEND,    4, KIND_RO,    0,                32'hFFFFFFFF, 1);
    define_reg(UOD_REG_NRR_DROP,    1, KIND_RO,    0,                32'h1F,       1);
    define_reg(UOD_REG_ECS_CTL,     1, KIND_RW,    0,                32'h03,       0);
    define_reg(UOD_REG_ECS_CMD,     1, KIND_WO,    0,                32'h01,       0);
    define_reg(UOD_REG_ECS_HOURS,   1, KIND_RW,    UOD_ECS_HOURS_RST, 32'h3F,      0);
    define_reg(UOD_REG_ECS_RTHR,    1, KIND_RW,    UOD_ECS_RTHR_RST, 32'h7F,       0);
    define_reg(UOD_REG_ECS_TMODE,   1, KIND_RW,    0,                32'h9F,       0);
    define_reg(UOD_REG_ECS_STAT,    1, KIND_RO,    0,                32'h03,       1);
    define_reg(UOD_REG_ECS_POS,     4, KIND_RW,    0,                32'h0FFFFFFF, 1);
    define_reg(UOD_REG_ECS_EC,      3, KIND_RO,    0,                32'hFFFFFF,   1);
    define_reg(UOD_REG_ECS_UE,      3, KIND_RO,    0,                32'hFFFFFF,   1);
    define_reg(UOD_REG_ECS_ROW,     3, KIND_RO,    0,                32'h3FFFFF,   1);
    define_reg(UOD_REG_ECS_ROWCNT,  1, KIND_RO,    0,                32'h7F,       1);
    define_reg(UOD_REG_ECS_PASSCNT, 2, KIND_RO,    0,                32'hFFFF,     1);
    define_reg(UOD_REG_RPR_BANK,    1, KIND_RW,    0,                32'h1F,       0);
    define_reg(UOD_REG_SPPR_ROW,    3, KIND_RW,    0,                32'h1FFFF,    0);
    define_reg(UOD_REG_HPPR_ROW,    3, KIND_RW,    0,                32'h1FFFF,    0);
    define_reg(UOD_REG_RPR_CMD,     1, KIND_WO,    0,                32'h01,       0);
    define_reg(UOD_REG_RPR_STAT,    1, KIND_MIXED, 0,                32'h07,       1);
    define_reg(UOD_REG_RPR_SOFT,    1, KIND_RO,    0,                32'h0F,       1);
    define_reg(UOD_REG_RPR_HARD,    1, KIND_RO,    0,                32'hFF,       1);
    define_reg(UOD_REG_LOG_CTL,     1, KIND_RW,    1,                32'h01,       0);
    define_reg(UOD_REG_LOG_CMD,     1, KIND_WO,    0,                32'h01,       0);
    define_reg(UOD_REG_LOG_IDX,     1, KIND_RW,    0,                32'h0F,       0);
    define_reg(UOD_REG_LOG_EVENTS,  2, KIND_RO,    0,                32'hFFFF,     1);
    define_reg(UOD_REG_LOG_LOST,    2, KIND_RO,    0,                32'hFFFF,     1);
    define_reg(UOD_REG_LOG_MISSED,  2, KIND_RO,    0,                32'hFFFF,     1);
    define_reg(UOD_REG_LOG_ENTRY,   8, KIND_RO,    0,                32'hFFFFFFFF, 1);
    define_reg(UOD_REG_TEMP_CTL,    1, KIND_RW,    0,                32'h87,       0);
    define_reg(UOD_REG_TEMP_STAT,   5, KIND_RO,    0,                32'hFFFFFFFF, 1);
    for (int i = 0; i < UOD_TEMP_RANGES; i++)
      define_reg(UOD_REG_TEMP_SCALE0 + 8'(i), 1, KIND_RW, UOD_TEMP_SCALE_RESET, 32'h0F, 0);
    define_reg(UOD_REG_RTAB_CTL,    1, KIND_RW,    1,                32'h01,       0);
    define_reg(UOD_REG_RTAB_CMD,    1, KIND_WO,    0,                32'h03,       0);
    define_reg(UOD_REG_RTAB_STAT,   1, KIND_RO,    0,                32'h0F,       1);
    define_reg(UOD_REG_RTAB_CECNT,  1, KIND_RO,    0,                32'hFF,       1);
    define_reg(UOD_REG_RTAB_FLOST,  1, KIND_RO,    0,                32'h9F,       1);
    define_reg(UOD_REG_RTAB_LOST,   4, KIND_RO,    0,                32'hFFFFFFFF, 1);
    bist_define_map();
  endfunction

  function automatic bit [31:0] reg_value(int base);
    return value[base] & mask_of[base];
  endfunction

  function automatic int reg_min(bit [7:0] base, int floor_value);
    int v;
    v = reg_value(base);
    return (v > floor_value) ? v : floor_value;
  endfunction

  // ==========================================================================
  // Temperature scaling
  // ==========================================================================
  localparam int TEMP_HOLD      = 16;
  localparam int TEMP_THR_RESET = 2047;

  // MIT_PEND can lead alert by a few cycles after an ACT makes a row hot or a
  // lowering takes effect. The model does not see MIT_PEND, so a rise that
  // would apply in such a cycle is kept as two possible sets in force until
  // they agree again, and TEMP_STAT fields that differ are not compared.
  localparam int TEMP_PEND_SPAN = 12;

  typedef struct packed {
    int t_eff;
    int hot;
    int pro;
  } temp_set_t;

  // Registers as the block sees them in one cycle
  typedef struct packed {
    bit [10:0] thr;
    bit [10:0] pthr;
    bit        radius2;
    bit        force_sw;
    bit [2:0]  range;
    bit [31:0] scales;
  } temp_view_t;

  temp_view_t temp_view;
  bit [2:0]   temp_sync_first;
  bit [2:0]   temp_sync;
  longint     temp_sync_since;
  bit [2:0]   temp_accepted;
  temp_set_t  temp_product;
  temp_set_t  temp_cand;
  temp_set_t  temp_force [$];
  longint     temp_last_act;
  longint     temp_last_lower;
  bit         temp_acts_seen;
  longint     temp_set_changes;
  bit [39:0]  temp_latch;
  bit [39:0]  temp_latch_care;

  function automatic bit [2:0] gray_to_range(bit [2:0] code);
    return {code[2], code[2] ^ code[1], code[2] ^ code[1] ^ code[0]};
  endfunction

  // Effective thresholds (interface specification, section 15.2)
  function automatic temp_set_t temp_compute(int thr, int pthr, bit radius2, int scale);
    temp_set_t set;
    int        r;
    int        window;
    int        scaled;
    r         = radius2 ? 2 : 1;
    set.t_eff = thr * (scale + 1) / 16;
    if (set.t_eff < 10 + 4 * r) set.t_eff = 10 + 4 * r;
    set.hot = set.t_eff - 2 * r;
    window  = thr - 2 * r - pthr;
    if (window < 0) window = 0;
    scaled = window * (scale + 1) / 16;
    if (window >= 1 && scaled == 0) scaled = 1;
    set.pro = set.hot - scaled;
    if (set.pro < 0) set.pro = 0;
    return set;
  endfunction

  function automatic bit [31:0] temp_reg(int base, bit from_reset);
    return from_reset ? reset_of[base] & mask_of[base] : reg_value(base);
  endfunction

  function automatic temp_view_t temp_view_read(bit from_reset);
    temp_view_t v;
    v.thr      = 11'(temp_reg(UOD_REG_MIT_THR, from_reset));
    v.pthr     = 11'(temp_reg(UOD_REG_MIT_PTHR, from_reset));
    v.radius2  = temp_reg(UOD_REG_MIT_CTL, from_reset) & 1;
    v.force_sw = temp_reg(UOD_REG_TEMP_CTL, from_reset) >> UOD_TEMP_CTL_FORCE;
    v.range    = 3'(temp_reg(UOD_REG_TEMP_CTL, from_reset));
    for (int i = 0; i < UOD_TEMP_RANGES; i++)
      v.scales[4*i +: 4] = 4'(temp_reg(UOD_REG_TEMP_SCALE0 + i, from_reset));
    return v;
  endfunction

  function automatic temp_set_t temp_of_view(temp_view_t v, bit [2:0] range);
    return temp_compute(v.thr, v.pthr, v.radius2, v.scales[4*range +: 4]);
  endfunction

  function automatic bit [2:0] temp_range_use();
    return temp_view.force_sw ? temp_view.range : temp_accepted;
  endfunction

  function automatic void temp_reset();
    temp_view       = temp_view_read(1'b1);
    temp_sync_first = '0;
    temp_sync       = '0;
    temp_sync_since = tb_top.cycle;
    temp_accepted   = '0;
    // The pipeline holds the reset set until the registers reach it, so the
    // registers' set is in force from cycle 4 after reset (section 15.4)
    temp_product    = '{TEMP_THR_RESET, TEMP_THR_RESET, TEMP_THR_RESET};
    temp_cand       = temp_product;
    temp_force.delete();
    temp_force.push_back('{TEMP_THR_RESET, TEMP_THR_RESET, TEMP_THR_RESET});
    temp_last_act   = -1000;
    temp_last_lower = -1000;
    temp_acts_seen  = 0;
  endfunction

  // Change rule (section 15.3) on the candidate of cycle c, for each set
  // that may be in force
  function automatic void temp_decide(longint c);
    temp_set_t next [$];
    bit        known;
    bit        quiet;
    bit        seen;

    quiet = (tb_top.alert === 1'b0);
    // A lowering can make a row hot only once some row has been activated
    known = (tb_top.alert === 1'b1) ||
            (quiet && c - temp_last_act > TEMP_PEND_SPAN &&
             (!temp_acts_seen || c - temp_last_lower > TEMP_PEND_SPAN));
    // A cycle with a count update, a counter write-back on either lane, is
    // never quiet (section 15.3)
    if (tb_top.arr_a_cnt_wvalid === 1'b1 || tb_top.arr_b_cnt_wvalid === 1'b1) begin
      quiet = 0;
      known = 1;
    end
    foreach (temp_force[i]) begin
      if (temp_cand.hot < temp_force[i].hot) temp_last_lower = c + 1;
      if (temp_cand.hot <= temp_force[i].hot || (known && quiet)) next.push_back(temp_cand);
      else begin
        next.push_back(temp_force[i]);
        if (!known) next.push_back(temp_cand);
      end
    end
    if (next[0] != temp_force[0]) temp_set_changes++;
    temp_force.delete();
    foreach (next[i]) begin
      seen = 0;
      foreach (temp_force[j]) if (temp_force[j] == next[i]) seen = 1;
      if (!seen) temp_force.push_back(next[i]);
    end
  endfunction

  // One clock edge, at the end of cycle c
  function automatic void temp_step(longint c);
    bit [2:0] accepted_next;

    if (in_reset || tb_top.rst_n !== 1'b1 || c < accept_from) begin
      temp_reset();
      return;
    end
    if ((tb_top.arr_a_valid === 1'b1 && tb_top.arr_a_op == UOD_AOP_ACT) ||
        (tb_top.arr_b_valid === 1'b1 && tb_top.arr_b_op == UOD_AOP_ACT)) begin
      temp_last_act  = c;
      temp_acts_seen = 1;
    end
    temp_decide(c);

    // Products of this cycle's registers and range, then the candidate
    temp_cand    = temp_product;
    temp_product = temp_of_view(temp_view, temp_range_use());

    // Filter on S, then the two synchronizer flops
    accepted_next = temp_accepted;
    if (c - temp_sync_since + 1 >= TEMP_HOLD) accepted_next = gray_to_range(temp_sync);
    if (temp_sync_first != temp_sync) temp_sync_since = c + 1;
    temp_sync       = temp_sync_first;
    temp_sync_first = tb_top.temp_code;
    temp_accepted   = accepted_next;

    // Register writes of cycle c reach the unit in the next cycle
    temp_view = temp_view_read(1'b0);
  endfunction

  always @(posedge tb_top.clk) temp_step(tb_top.cycle);

  // TEMP_STAT in the current cycle, and the fields the model is sure of
  function automatic void temp_stat(output bit [39:0] v, output bit [39:0] care);
    v    = '0;
    care = '1;
    v[UOD_TEMP_F_ACCEPTED +: 3] = temp_accepted;
    v[UOD_TEMP_F_RISE]          = temp_cand.hot > temp_force[0].hot;
    v[UOD_TEMP_F_RANGE +: 3]    = temp_range_use();
    v[UOD_TEMP_F_TEFF +: 11]    = 11'(temp_force[0].t_eff);
    v[UOD_TEMP_F_PTHR +: 11]    = 11'(temp_force[0].pro);
    foreach (temp_force[i]) begin
      if ((temp_cand.hot > temp_force[i].hot) != v[UOD_TEMP_F_RISE]) care[UOD_TEMP_F_RISE] = 1'b0;
      if (temp_force[i].t_eff != temp_force[0].t_eff) care[UOD_TEMP_F_TEFF +: 11] = '0;
      if (temp_force[i].pro != temp_force[0].pro) care[UOD_TEMP_F_PTHR +: 11] = '0;
    end
  endfunction

  // Values of given settings, and of the set in force, for the tests
  function automatic int temp_t_eff_of(int thr, int pthr, bit radius2, int scale);
    temp_set_t set;
    set = temp_compute(thr, pthr, radius2, scale);
    return set.t_eff;
  endfunction

  function automatic int temp_pro_of(int thr, int pthr, bit radius2, int scale);
    temp_set_t set;
    set = temp_compute(thr, pthr, radius2, scale);
    return set.pro;
  endfunction

  function automatic int temp_force_t_eff();
    return temp_force[0].t_eff;
  endfunction

  function automatic int temp_force_hot();
    return temp_force[0].hot;
  endfunction

  function automatic bit temp_known();
    return temp_force.size() == 1;
  endfunction

  // ==========================================================================
  // Reset and initialization
  // ==========================================================================
  function automatic void reset_state();
    for (int a = 0; a < 256; a++) begin
      value[a]  = reset_of[a];
      staged[a] = reset_of[a];
      latch[a]  = 0;
      latch_care[a] = '1;
      w1c_cycle[a]  = -1000;
    end
    for (int b = 0; b < 32; b++) begin
      bank_open[b]      = 0;
      bank_open_prev[b] = 0;
      bank_change[b]    = -1;
      bank_lrow[b]      = '0;
      bank_prow[b]      = '0;
      slot_start[b]     = -100000;
      slot_end[b]       = -100000;
      last_act[b]       = -100000;
      last_pre[b]       = -100000;
      last_rd[b]        = -100000;
      last_wr[b]        = -100000;
      for (int j = 0; j < 4; j++) soft_valid[b][j] = 0;
      for (int e = 0; e < 8; e++) hard_valid[b][e] = 0;
    end
    act_history.delete();
    nrr_log.delete();
    recent.delete();
    init_done           = 0;
    hard_busy           = 0;
    ecs_pos_known       = 1;
    viol                = '0;
    viol_fclass         = '0;
    viol_fbank          = '0;
    viol_cycle          = -1;
    last_violation      = -1000;
    viol_at_cycle_start = '0;
    viol_cand_valid     = 0;
    capture_cycle       = -1000;
    org_x4              = 0;
    strap_differs       = 0;
    encoding.delete();
    arm_clear_pending   = 0;
    arm_clear_cycle     = -1000;
    ecc_ctl_write_cycle = -1000;
    chk_reset();
    log_reset();
    temp_reset();
    rtab_reset();
    bist_reset();
    temp_latch      = '0;
    temp_latch_care = '1;
  endfunction

  // The organization is taken from the strap at the end of the first cycle
  // after reset ends (accept_from), and is x8 until then
  always @(posedge tb_top.clk) begin
    if (!in_reset && tb_top.rst_n === 1'b1) begin
      if (tb_top.cycle == accept_from) org_x4 = tb_top.org_x4;
      else if (tb_top.cycle > accept_from) begin
        if (tb_top.org_x4 !== org_x4 && !strap_differs) cover_hit("strap_change_after_capture");
        strap_differs = (tb_top.org_x4 !== org_x4);
      end
    end
  end

  // The fuse image becomes the hard table when the load ends
  function automatic void load_fuses();
    for (int b = 0; b < 32; b++)
      for (int e = 0; e < 8; e++) begin
        hard_valid[b][e] = tb_top.u_fuse.entry_valid[b][e];
        hard_row[b][e]   = tb_top.u_fuse.entry_row[b][e];
      end
    rtab_load_words();
  endfunction

  initial begin
    bit [1023:0] rows_given;
    errors           = 0;
    reads_predicted  = 0;
    writes_predicted = 0;
    temp_set_changes = 0;
    in_reset         = 1;
    accept_from      = 0;
    init_unknown     = 1;
    viol_care        = 7'b111_1111;
    for (int i = 0; i < 7; i++) viol_counts[i] = 0;
    for (int s = 0; s < 256; s++) syn_to_pos[s] = -1;
    for (int p = 0; p < UOD_CW_W; p++) begin
      h_col[p] = UOD_H_COLS[8*p +: 8];
      if (syn_to_pos[h_col[p]] >= 0) fail($sformatf("H columns %0d and %0d are equal", syn_to_pos[h_col[p]], p));
      syn_to_pos[h_col[p]] = p;
    end
    for (int i = 0; i < 8; i++)
      for (int p = 0; p < UOD_DATA_W; p++) h_row[i][p] = h_col[p][i];
    for (int i = 0; i < 8; i++) rows_given[128*i +: 128] = UOD_H_ROWS[128*i +: 128];
    for (int i = 0; i < 8; i++)
      if (rows_given[128*i +: 128] != h_row[i]) fail($sformatf("H row %0d disagrees with the columns", i));
    fault_site       = FAULT_NONE;
    fault_bit        = 0;
    fault_value      = 0;
    fault_excited    = 0;
    chk_pulses       = '{0, 0};
    check_marks();
    define_map();
    reset_state();
  end

  // The mark syndromes are even, no column, no XOR of two even columns, and
  // no two of them differ by an even column. The include must agree, and
  // give the same fill.
  function automatic void check_marks();
    bit [7:0] marks [3];
    bit [7:0] given [3];
    bit [7:0] evens [$];
    marks = '{MARK_LO_SYN, MARK_HI_SYN, MARK_BOTH_SYN};
    given = '{UOD_MARK_LO_SYN, UOD_MARK_HI_SYN, UOD_POISON_SYN};
    foreach (marks[m])
      if (given[m] != marks[m]) fail($sformatf("include gives mark syndrome %h, expected %h", given[m], marks[m]));
    if (UOD_HALF_FILL != HALF_FILL) fail($sformatf("include gives fill %h, expected %h", UOD_HALF_FILL, HALF_FILL));
    for (int p = 0; p < UOD_CW_W; p++) if (!(^h_col[p])) evens.push_back(h_col[p]);
    foreach (marks[m]) begin
      if (^marks[m]) fail($sformatf("mark syndrome %h has odd weight", marks[m]));
      if (syn_to_pos[marks[m]] >= 0) fail($sformatf("mark syndrome %h is a column", marks[m]));
      foreach (evens[i])
        foreach (evens[j])
          if (i < j && (evens[i] ^ evens[j]) == marks[m])
            fail($sformatf("mark syndrome %h is the XOR of two even columns", marks[m]));
      foreach (marks[n])
        foreach (evens[i])
          if (m < n && (marks[m] ^ marks[n]) == evens[i])
            fail($sformatf("mark syndromes %h and %h differ by an even column", marks[m], marks[n]));
    end
  endfunction

  // ==========================================================================
  // Violations
  // ==========================================================================
  function automatic void fail(string text);
    errors++;
    $error("ref: %s", text);
  endfunction

  function automatic void violation(longint t, int cls, bit [4:0] bank, bit row_lane);
    last_violation = t;
    if (viol_cycle != t) begin
      viol_cycle          = t;
      viol_at_cycle_start = viol;
      viol_cand_valid     = 0;
    end
    viol[cls] = 1'b1;
    viol_counts[cls]++;
    cover_hit($sformatf("violation_class_%0d", cls));
    if (viol_at_cycle_start == 0) begin
      if (!viol_cand_valid || cls < viol_cand_class || (cls == viol_cand_class && row_lane && !viol_cand_row)) begin
        viol_cand_valid = 1;
        viol_cand_class = cls;
        viol_cand_row   = row_lane;
        viol_fclass     = {1'b1, 4'b0, 3'(cls)};
        viol_fbank      = bank;
      end
    end
  endfunction

  // ==========================================================================
  // Row mapping
  // ==========================================================================
  function automatic bit [17:0] map_row(bit [4:0] bank, bit [16:0] row);
    return map_row_at(bank, row, longint'(1) << 62);
  endfunction

  // Mapping that a row command in cycle t uses: a soft repair committed in
  // cycle t or later does not apply yet (interface specification, section 17)
  function automatic bit [17:0] map_row_at(bit [4:0] bank, bit [16:0] row, longint t);
    for (int j = UOD_NUM_SOFT - 1; j >= 0; j--)
      if (soft_valid[bank][j] && soft_row[bank][j] == row && soft_cycle[bank][j] < t) return {1'b1, 13'd0, 4'(8 + j)};
    for (int e = UOD_NUM_HARD - 1; e >= 0; e--) begin
      bit [16:0] entry_row;
      if (rtab_entry(bank, e, entry_row) && entry_row == row) return {1'b1, 13'd0, 4'(e)};
    end
    return {1'b0, row};
  endfunction

  // ==========================================================================
  // Spacing
  // ==========================================================================
  function automatic int group_of(int bank);
    return bank / UOD_NUM_BA;
  endfunction

  function automatic longint latest(longint stamps[32], int bank, int same_group, int exclude_bank);
    longint t;
    t = -100000;
    for (int b = 0; b < 32; b++) begin
      if (b == exclude_bank) continue;
      if (same_group == 1 && group_of(b) != group_of(bank)) continue;
      if (same_group == 0 && group_of(b) == group_of(bank)) continue;
      if (stamps[b] > t) t = stamps[b];
    end
    return t;
  endfunction

  function automatic string check_gap(longint t, longint earlier, bit [7:0] reg_addr, int floor_value,
                                      string name);
    if (t - earlier < reg_min(reg_addr, floor_value)) return {name, " "};
    return "";
  endfunction

  function automatic bit [4:0] bank_of(bit [2:0] bg, bit [1:0] ba);
    return {bg, ba};
  endfunction

  // Spacing rules broken by a row command, empty when none
  function automatic string row_spacing(longint t, bit [2:0] op, int bank);
    string broken;
    broken = "";
    case (op)
      UOD_ROP_ACT: begin
        broken = {broken, check_gap(t, last_pre[bank], UOD_REG_T_RP, UOD_TRP_MIN, "tRP")};
        broken = {broken, check_gap(t, last_act[bank], UOD_REG_T_RC, UOD_TRC_MIN, "tRC")};
        broken = {broken, check_gap(t, latest(last_act, bank, 0, -1), UOD_REG_T_RRD_S, UOD_TRRDS_MIN, "tRRD_S")};
        broken = {broken, check_gap(t, latest(last_act, bank, 1, bank), UOD_REG_T_RRD_L, UOD_TRRDL_MIN, "tRRD_L")};
        if (act_history.size() >= 4)
          broken = {broken, check_gap(t, act_history[act_history.size() - 4], UOD_REG_T_FAW, UOD_TFAW_MIN, "tFAW")};
      end
      UOD_ROP_PRE: begin
        broken = {broken, check_gap(t, last_act[bank], UOD_REG_T_RAS, UOD_TRAS_MIN, "tRAS")};
        broken = {broken, check_gap(t, last_wr[bank], UOD_REG_T_WR, UOD_TWR_MIN, "tWR")};
        broken = {broken, check_gap(t, last_rd[bank], UOD_REG_T_RTP, UOD_TRTP_MIN, "tRTP")};
      end
      default: ;
    endcase
    return broken;
  endfunction

  function automatic string col_spacing(longint t, bit [1:0] op, int bank);
    string broken;
    broken = check_gap(t, last_act[bank], UOD_REG_T_RCD, UOD_TRCD_MIN, "tRCD");
    case (op)
      UOD_COP_RD: begin
        broken = {broken, check_gap(t, latest(last_rd, bank, 0, -1), UOD_REG_T_CCD_S, UOD_TCCDS_MIN, "tCCD_S")};
        broken = {broken, check_gap(t, latest(last_rd, bank, 1, -1), UOD_REG_T_CCD_L, UOD_TCCDL_MIN, "tCCD_L")};
        broken = {broken, check_gap(t, latest(last_wr, bank, 0, -1), UOD_REG_T_WTR_S, UOD_TWTRS_MIN, "tWTR_S")};
        broken = {broken, check_gap(t, latest(last_wr, bank, 1, -1), UOD_REG_T_WTR_L, UOD_TWTRL_MIN, "tWTR_L")};
      end
      UOD_COP_WR, UOD_COP_WRM: begin
        broken = {broken, check_gap(t, latest(last_wr, bank, 0, -1), UOD_REG_T_CCD_S, UOD_TCCDS_MIN, "tCCD_S")};
        if (op == UOD_COP_WR)
          broken = {broken, check_gap(t, latest(last_wr, bank, 1, -1), UOD_REG_T_CCD_L_WR, UOD_TCCDLWR_MIN, "tCCD_L_WR")};
        else
          broken = {broken, check_gap(t, latest(last_wr, bank, 1, -1), UOD_REG_T_CCD_M, UOD_TCCDM_MIN, "tCCD_M")};
        broken = {broken, check_gap(t, latest(last_rd, bank, 0, -1), UOD_REG_T_RTW, UOD_TRTW_MIN, "tRTW")};
        broken = {broken, check_gap(t, latest(last_rd, bank, 1, -1), UOD_REG_T_RTW, UOD_TRTW_MIN, "tRTW")};
      end
      default: ;
    endcase
    return broken;
  endfunction

  // ==========================================================================
  // Slots
  // ==========================================================================
  function automatic bit in_slot(int bank, longint t);
    return t >= slot_start[bank] && t < slot_end[bank];
  endfunction

  function automatic int slot_length(bit [2:0] op);
    case (op)
      UOD_ROP_REFAB: return reg_min(UOD_REG_T_RFCAB, UOD_TRFCAB_MIN);
      UOD_ROP_REFSB: return reg_min(UOD_REG_T_RFCSB, UOD_TRFCSB_MIN);
      UOD_ROP_RFM:   return reg_min(UOD_REG_T_RFM, UOD_TRFM_MIN);
      UOD_ROP_NRR:   return reg_min(UOD_REG_T_NRR, UOD_TNRR_MIN);
      default:       return reg_min(UOD_REG_T_ECSM, UOD_TECSM_MIN);
    endcase
  endfunction

  // Banks a slot command covers
  function automatic bit [31:0] slot_banks(bit [2:0] op, bit [2:0] bg, bit [1:0] ba);
    bit [31:0] banks;
    banks = '0;
    case (op)
      UOD_ROP_REFAB, UOD_ROP_ECSM: banks = '1;
      UOD_ROP_REFSB: for (int g = 0; g < UOD_NUM_BG; g++) banks[g*4 + ba] = 1'b1;
      UOD_ROP_RFM, UOD_ROP_NRR: banks[bank_of(bg, ba)] = 1'b1;
      default: ;
    endcase
    return banks;
  endfunction

  function automatic bit open_before(int bank, longint t);
    return (bank_change[bank] == t) ? bank_open_prev[bank] : bank_open[bank];
  endfunction

  function automatic void set_open(int bank, bit state, longint t);
    if (bank_change[bank] != t) bank_open_prev[bank] = bank_open[bank];
    bank_change[bank] = t;
    bank_open[bank]   = state;
  endfunction

  function automatic bit [31:0] open_map();
    bit [31:0] map;
    for (int b = 0; b < 32; b++) map[b] = bank_open[b];
    return map;
  endfunction

  // A PRE in cycle t would reach lane A before the counter write-back of
  // the bank's ACT or the array write of an executed WR or WRM (interface
  // specification, section 9.5)
  function automatic bit owes_write(int bank, longint t);
    return bank_open[bank] && (t - last_act[bank] == 1 || (t - last_wr[bank] >= 0 && t - last_wr[bank] <= 1));
  endfunction

  // ==========================================================================
  // Row commands
  // ==========================================================================
  // Returns 1 when executed. The expected lane A operation is returned for
  // the scoreboard, whose op is 7 when none is expected.
  function automatic bit row_cmd(input longint t, input bit [2:0] op, input bit [2:0] bg, input bit [1:0] ba,
                                 input bit [16:0] row, output bit [2:0] lane_op, output bit [4:0] lane_bank,
                                 output bit [17:0] lane_prow, output string note);
    int        bank;
    bit [31:0] covered;
    bit        busy;
    bit        any_open;
    bit        known;
    string     broken;

    bank      = bank_of(bg, ba);
    lane_op   = 3'd7;
    lane_bank = 5'(bank);
    lane_prow = '0;
    note      = "";

    if (in_reset || t < accept_from) return 0;
    if (!init_done) begin
      violation(t, UOD_VIOL_INIT, 5'(bank), 1);
      note = "init";
      return 0;
    end

    case (op)
      UOD_ROP_ACT: begin
        if (in_slot(bank, t)) begin
          violation(t, UOD_VIOL_SLOT, 5'(bank), 1);
          note = "slot";
          return 0;
        end
        if (bank_open[bank]) begin
          violation(t, UOD_VIOL_STATE, 5'(bank), 1);
          note = "state";
          return 0;
        end
        if (rtab_row_refused(t, op, bank, note)) return 0;
        broken = row_spacing(t, op, bank);
        if (broken != "") begin
          violation(t, UOD_VIOL_SPACING, 5'(bank), 1);
          note = {"spacing ", broken};
        end
        set_open(bank, 1, t);
        bank_lrow[bank] = row;
        bank_prow[bank] = map_row_at(5'(bank), row, t);
        // The lookup reads the word in cycle 2. One that finds an
        // uncorrectable entry still opens the row it mapped, and marks it
        // untrusted for column commands from cycle 3.
        rtab_untrusted_from[bank] = RTAB_NEVER;
        rtab_untrusted_to[bank]   = RTAB_NEVER;
        if (rtab_read(bank, t + 2)) begin
          rtab_untrusted_from[bank] = t + 3;
          rtab_act_detected[bank]   = t;
          note = {note, " table lost"};
          cover_hit("rtab_act_detecting");
        end
        last_act[bank]  = t;
        act_history.push_back(t);
        while (act_history.size() > 8) void'(act_history.pop_front());
        lane_op   = UOD_AOP_ACT;
        lane_prow = bank_prow[bank];
        if (lane_prow[UOD_PROW_SPARE]) cover_hit("act_spare_row");
        if (tb_top.u_alert.host_act(t, 5'(bank), bank_prow[bank])) begin
          violation(t, UOD_VIOL_BACKOFF, 5'(bank), 1);
          note = {note, " back-off"};
        end
        return 1;
      end

      UOD_ROP_PRE: begin
        if (in_slot(bank, t)) begin
          violation(t, UOD_VIOL_SLOT, 5'(bank), 1);
          note = "slot";
          return 0;
        end
        if (!bank_open[bank]) begin
          note = "closed";
          return 0;
        end
        // The host driver hands over the column command of a cycle first
        if (last_rd[bank] == t || last_wr[bank] == t) cover_hit("row_and_column_same_bank_same_cycle");
        if (owes_write(bank, t)) begin
          violation(t, UOD_VIOL_STATE, 5'(bank), 1);
          note = "state, a write is owed";
          cover_hit("pre_dropped_write_owed");
          return 0;
        end
        broken = row_spacing(t, op, bank);
        if (broken != "") begin
          violation(t, UOD_VIOL_SPACING, 5'(bank), 1);
          note = {"spacing ", broken};
        end
        set_open(bank, 0, t);
        last_pre[bank] = t;
        lane_op        = UOD_AOP_PRE;
        rtab_closed(bank, t);
        return 1;
      end

      UOD_ROP_PREA: begin
        busy = 0;
        for (int b = 0; b < 32; b++) if (in_slot(b, t)) busy = 1;
        if (busy) begin
          violation(t, UOD_VIOL_SLOT, 5'(bank), 1);
          note = "slot";
          return 0;
        end
        for (int b = 0; b < 32; b++)
          if (owes_write(b, t)) begin
            violation(t, UOD_VIOL_STATE, 5'(b), 1);
            note = "state, a write is owed";
            cover_hit("prea_dropped_write_owed");
            return 0;
          end
        broken = "";
        for (int b = 0; b < 32; b++)
          if (bank_open[b]) broken = {broken, row_spacing(t, UOD_ROP_PRE, b)};
        if (broken != "") begin
          violation(t, UOD_VIOL_SPACING, 5'(bank), 1);
          note = {"spacing ", broken};
        end
        any_open = 0;
        for (int b = 0; b < 32; b++) begin
          if (bank_open[b]) any_open = 1;
          if (bank_open[b]) set_open(b, 0, t);
          rtab_closed(b, t);
          last_pre[b] = t;
        end
        lane_op = any_open ? UOD_AOP_PREA : 3'd6;
        cover_hit(any_open ? "prea_open_banks" : "prea_no_bank_open");
        return 1;
      end

      UOD_ROP_REFAB, UOD_ROP_REFSB, UOD_ROP_RFM, UOD_ROP_ECSM, UOD_ROP_NRR: begin
        covered  = slot_banks(op, bg, ba);
        busy     = 0;
        any_open = 0;
        for (int b = 0; b < 32; b++) begin
          if (!covered[b]) continue;
          if (in_slot(b, t)) busy = 1;
          if (bank_open[b]) any_open = 1;
        end
        if (op == UOD_ROP_REFAB || op == UOD_ROP_ECSM)
          for (int b = 0; b < 32; b++) if (in_slot(b, t)) busy = 1;
        if (busy) begin
          violation(t, UOD_VIOL_SLOT, 5'(bank), 1);
          note = "slot";
          return 0;
        end
        if (any_open) begin
          violation(t, UOD_VIOL_STATE, 5'(bank), 1);
          note = "state";
          return 0;
        end
        // Lane B would open a covered bank too soon after a PRE or PREA of
        // the cycle before (section 9.5)
        for (int b = 0; b < 32; b++)
          if (covered[b] && last_pre[b] == t - 1) begin
            violation(t, UOD_VIOL_STATE, 5'(b), 1);
            note = "state, PRE one cycle before";
            cover_hit("slot_dropped_after_pre");
            return 0;
          end
        if (op == UOD_ROP_NRR && rtab_row_refused(t, op, bank, note)) return 0;
        broken = "";
        for (int b = 0; b < 32; b++)
          if (covered[b]) broken = {broken, check_gap(t, last_pre[b], UOD_REG_T_RP, UOD_TRP_MIN, "tRP")};
        if (broken != "") begin
          violation(t, UOD_VIOL_SPACING, 5'(bank), 1);
          note = {"spacing ", broken};
        end
        for (int b = 0; b < 32; b++)
          if (covered[b]) begin
            slot_start[b] = t;
            slot_end[b]   = t + slot_length(op);
          end
        if (op == UOD_ROP_NRR) begin
          nrr_accepted(t, bank, row);
          // An NRR whose own lookup finds an uncorrectable entry drops its row
          if (rtab_read(bank, t + 2)) begin
            nrr_log[nrr_log.size() - 1].lost = 1;
            rtab_nrr_lost_drops++;
            note = {note, " table lost"};
            cover_hit("rtab_nrr_detecting");
          end
        end
        cover_hit($sformatf("slot_op_%0d", op));
        return 1;
      end

      default: return 0;
    endcase
  endfunction

  // ==========================================================================
  // Neighbor refresh requests
  // ==========================================================================
  // The row of an NRR is mapped in the cycle it is accepted, with the repair
  // mirror as an ACT in that cycle sees it. Whether the step runs at once, is
  // held or is dropped depends on the bank's pending work, which the model
  // does not track, so the holders, NRR_PEND, NRR_DROP and MIT_STAT are left
  // to the tests.
  typedef struct {
    longint    cycle;
    bit [4:0]  bank;
    bit [16:0] row;
    bit [17:0] prow;
    int        length;
    bit        lost;
  } nrr_request_t;

  nrr_request_t nrr_log [$];

  function automatic void nrr_accepted(longint t, int bank, bit [16:0] row);
    nrr_request_t request;
    request.cycle  = t;
    request.bank   = 5'(bank);
    request.row    = row;
    request.prow   = map_row_at(5'(bank), row, t);
    request.length = slot_length(UOD_ROP_NRR);
    request.lost   = 0;
    nrr_log.push_back(request);
    while (nrr_log.size() > 64) void'(nrr_log.pop_front());
    if (request.prow[UOD_PROW_SPARE]) cover_hit("nrr_spare_row");
  endfunction

  // The last NRR accepted on a bank, and whether there is one
  function automatic bit nrr_last(int bank, output nrr_request_t request);
    for (int i = nrr_log.size() - 1; i >= 0; i--)
      if (nrr_log[i].bank == 5'(bank)) begin
        request = nrr_log[i];
        return 1;
      end
    return 0;
  endfunction

  function automatic bit nrr_last_prow(int bank, output bit [17:0] prow);
    nrr_request_t request;
    prow = '0;
    if (!nrr_last(bank, request)) return 0;
    prow = request.prow;
    return 1;
  endfunction

  // Rows that a directed step on prow activates: A-2, A-1, A+1, A+2 inside
  // A's region (A-1, A+1 with radius 1), then A
  function automatic void directed_step_rows(bit [17:0] prow, int radius, output int rows [$]);
    int index;
    int last;
    rows.delete();
    index = prow[UOD_PROW_SPARE] ? int'(prow[3:0]) : int'(prow[16:0]);
    last  = prow[UOD_PROW_SPARE] ? UOD_NUM_SPARES - 1 : UOD_NUM_ROWS - 1;
    for (int d = -radius; d <= radius; d++)
      if (d != 0 && index + d >= 0 && index + d <= last)
        rows.push_back(prow[UOD_PROW_SPARE] ? int'({1'b1, 13'd0, 4'(index + d)}) : index + d);
    rows.push_back(int'(prow));
  endfunction

  // ==========================================================================
  // Column commands
  // ==========================================================================
  bit [127:0] exp_data;
  bit         exp_corr;
  bit         exp_ue;

  function automatic bit col_cmd(input longint t, input bit [1:0] op, input bit [2:0] bg, input bit [1:0] ba,
                                 input bit [6:0] col, input bit [127:0] data, input bit [15:0] mask,
                                 output string note);
    int         bank;
    bit [28:0]  key;
    bit [5:0]   index;
    bit         half;
    string      broken;

    bank = bank_of(bg, ba);
    note = "";
    settle(t);
    if (op == 2'd3) return 0;
    if (in_reset || t < accept_from) return 0;

    if (in_slot(bank, t)) begin
      violation(t, UOD_VIOL_SLOT, 5'(bank), 0);
      note = "slot";
      return 0;
    end
    if (!open_before(bank, t)) begin
      violation(t, UOD_VIOL_STATE, 5'(bank), 0);
      note = "state";
      return 0;
    end
    if (rtab_untrusted(bank, t)) begin
      violation(t, UOD_VIOL_TABLE, 5'(bank), 0);
      note = "table";
      rtab_col_refusals++;
      cover_hit("rtab_col_untrusted");
      return 0;
    end
    if (rtab_untrusted_from[bank] != RTAB_NEVER && t < rtab_untrusted_from[bank]) cover_hit("rtab_col_early_executed");
    broken = col_spacing(t, op, bank);
    if (broken != "") begin
      violation(t, UOD_VIOL_SPACING, 5'(bank), 0);
      note = {"spacing ", broken};
    end

    // Codeword and half
    fault_excited = 0;
    index = org_x4 ? col[6:1] : col[5:0];
    half  = org_x4 ? col[0] : 1'b0;
    key   = cell_key(5'(bank), bank_prow[bank], index);
    if (bank_change[bank] == t) cover_hit("row_and_column_same_bank_same_cycle");

    if (op == UOD_COP_RD) begin
      read_cmd(key, half, t);
      last_rd[bank] = t;
      reads_predicted++;
    end else begin
      write_cmd(key, op, half, data, mask, t);
      last_wr[bank] = t;
      writes_predicted++;
    end
    return 1;
  endfunction

  // A read decodes the array as it stands at its array read. In x4 it returns
  // the addressed half in bits 63:0, with rue of that half only.
  function automatic void read_cmd(bit [28:0] key, bit half, longint t);
    bit [135:0] word;
    bit [135:0] result;
    bit [127:0] port_data;
    bit [127:0] data;
    bit [  7:0] used;
    bit [1:0]   unknown;
    bit         bypass;
    bit         ue;

    bypass  = value[UOD_REG_ECC_CTL][UOD_ECC_CTL_BYPASS];
    word    = mem_seen_by_read(key, t);
    decode_result(word, result, port_data, used, exp_corr, unknown, fault_excited);
    chk_record(t + UOD_RL, CHK_READ, result, read_expected(used));
    ue      = unknown != 0;
    data    = bypass ? word[127:0] : port_data;
    if (org_x4) begin
      exp_data = {64'd0, half ? data[127:64] : data[63:0]};
      exp_ue   = unknown[half];
      if (unknown != 0 && !unknown[half]) cover_hit("x4_read_unmarked_half");
    end else begin
      exp_data = data;
      exp_ue   = ue;
    end

    host_reads[t + UOD_COL_RD_OFS] = key;
    log_host_event(t, key, used, exp_corr, unknown, UOD_SRC_HOST);

    cover_hit(ue ? "read_uncorrectable" : (exp_corr ? "read_corrected" : "read_clean"));
    if (bypass) cover_hit("read_bypass");
    value[UOD_REG_ECC_SYN]    = used;
    value[UOD_REG_ECC_LCHK]   = word[135:128];
    value[UOD_REG_ECC_LFLAGS] = {exp_ue, exp_corr};
    capture_cycle             = t;
  endfunction

  // An x8 WR writes its data whole. Every other write merges its new bytes
  // into the corrected old codeword under a keep mask, whatever the bypass
  // bit. Onto an uncorrectable codeword an x8 WRM that keeps a byte poisons
  // the whole codeword, and an x4 write marks each unknown half that still
  // holds an old byte, with the fill over a half marked alone.
  function automatic void write_cmd(bit [28:0] key, bit [1:0] op, bit half, bit [127:0] data, bit [15:0] mask,
                                    longint t);
    bit [135:0] old_word;
    bit [135:0] result;
    bit [127:0] port_data;
    bit [  7:0] used;
    bit         corr_array;
    bit [  1:0] unknown_array;
    encode_t    pending;
    bit [127:0] old_data;
    bit [127:0] new_data;
    bit [127:0] merged;
    bit [ 15:0] keep;
    bit [  1:0] unknown;
    bit [  1:0] mark;
    bit         corr;
    bit         ue;
    bit         forwarded;

    // Cover points of writes to one codeword
    for (int i = 0; i < recent.size(); i++) begin
      if (recent[i].key != key || t - recent[i].cycle < 1 || t - recent[i].cycle > 8) continue;
      if (op == UOD_COP_WRM && !org_x4) cover_hit($sformatf("wrm_after_write_gap_%0d", t - recent[i].cycle));
      if (org_x4 && recent[i].x4 && recent[i].half != half)
        cover_hit($sformatf("x4_other_half_gap_%0d", t - recent[i].cycle));
    end

    if (op == UOD_COP_WR && !org_x4) begin
      merged = data;
      mark   = 2'b00;
    end else begin
      // Old codeword: the array, or the youngest write that lands after
      // this write's array read, with its merged data and mark
      old_word = mem_seen_by_read(key, t);
      decode_result(old_word, result, port_data, used, corr, unknown, fault_excited);
      chk_record(t + UOD_RL, CHK_READ, result, read_expected(used));
      corr_array    = corr;
      unknown_array = unknown;
      old_data      = result[127:0];
      forwarded     = 0;
      for (int i = 0; i < recent.size(); i++)
        if (recent[i].key == key && recent[i].cycle + UOD_COL_WR_OFS >= t + UOD_COL_RD_OFS) begin
          old_data  = recent[i].written;
          unknown   = recent[i].mark;
          corr      = 0;
          forwarded = 1;
        end

      // Keep mask and new bytes
      if (org_x4) begin
        keep     = half ? {(op == UOD_COP_WRM) ? mask[7:0] : 8'h00, 8'hFF}
                        : {8'hFF, (op == UOD_COP_WRM) ? mask[7:0] : 8'h00};
        new_data = half ? {data[63:0], 64'd0} : {64'd0, data[63:0]};
      end else begin
        keep     = mask;
        new_data = data;
      end
      for (int i = 0; i < UOD_MASK_W; i++) merged[8*i +: 8] = keep[i] ? old_data[8*i +: 8] : new_data[8*i +: 8];
      if (org_x4) begin
        mark[0] = unknown[0] && (keep[7:0] != 0);
        mark[1] = unknown[1] && (keep[15:8] != 0);
      end else begin
        mark = (unknown != 0 && keep != 0) ? 2'b11 : 2'b00;
      end
      // A mark of one half writes the fill over that half
      if (mark == 2'b01) merged[63:0] = HALF_FILL;
      if (mark == 2'b10) merged[127:64] = HALF_FILL;

      cover_hit({"mark_", mark_name(unknown), "_to_", mark_name(mark)});
      if (forwarded && mark != 0) cover_hit("write_forwarded_mark");
      if (!org_x4 && unknown != 0) cover_hit(mask != 0 ? "wrm_poison" : "wrm_full_mask_onto_uncorrectable");
      if (corr) cover_hit("wrm_onto_corrected");
    end
    // Log event of the old-codeword read and the written bit of the write
    if (op != UOD_COP_WR || org_x4) begin
      host_reads[t + UOD_COL_RD_OFS] = key;
      if (forwarded && log_errant(corr_array, unknown_array)) cover_hit("log_forwarded_no_event");
      if (!forwarded) log_host_event(t, key, used, corr_array, unknown_array, UOD_SRC_RMW);
    end
    host_writes[t + UOD_COL_WR_OFS] = key;
    log_queue_write(t + UOD_COL_WR_OFS, key[28:24], bank_lrow[key[28:24]], key[5:0], tag_of(key[23:6]));

    // The array word waits for the encoder cycle, and until then holds the
    // word without test modes
    pending.seq    = mem_write(key, {check_bits(merged) ^ mark_syndrome(mark), merged}, merged, mark, org_x4, half, t);
    pending.cycle  = t;
    pending.key    = key;
    pending.merged = merged;
    pending.mark   = mark;
    encoding.push_back(pending);
  endfunction

  // Check bits, test modes and forced faults of a write in its encoder
  // cycle. Override and injection take the register values written up to
  // the cycle before.
  function automatic void encode_write(encode_t pending);
    bit [135:0] new_word;
    bit [  7:0] check;
    bit         skipped;

    check = check_bits(pending.merged);
    if (fault_site == FAULT_ENC_CHECK) begin
      fault_excited    = check[fault_bit] != fault_value;
      check[fault_bit] = fault_value;
    end
    new_word = {check ^ mark_syndrome(pending.mark), pending.merged};

    // Test modes act on the codeword sent to the array, after the mark, and
    // the write check skips the writes that they alter
    skipped = value[UOD_REG_ECC_CTL][UOD_ECC_CTL_CHK_OVR] || value[UOD_REG_ECC_CTL][UOD_ECC_CTL_INJ_ARM];
    if (value[UOD_REG_ECC_CTL][UOD_ECC_CTL_CHK_OVR]) begin
      new_word[135:128] = value[UOD_REG_ECC_CHK][7:0];
      cover_hit("check_override_write");
    end
    if (value[UOD_REG_ECC_CTL][UOD_ECC_CTL_INJ_ARM]) begin
      if (value[UOD_REG_ECC_POS0][7:0] < UOD_CW_W) new_word[value[UOD_REG_ECC_POS0][7:0]] ^= 1'b1;
      // Equal positions flip that bit once
      if (value[UOD_REG_ECC_CTL][UOD_ECC_CTL_INJ_TWO] && value[UOD_REG_ECC_POS1][7:0] < UOD_CW_W
          && value[UOD_REG_ECC_POS1][7:0] != value[UOD_REG_ECC_POS0][7:0])
        new_word[value[UOD_REG_ECC_POS1][7:0]] ^= 1'b1;
      arm_clear_pending = 1;
      arm_clear_cycle   = pending.cycle + ENCODE_OFS;
      cover_hit(value[UOD_REG_ECC_CTL][UOD_ECC_CTL_INJ_TWO] ? "inject_two_bits" : "inject_one_bit");
    end

    if (fault_site == FAULT_WRITE_REG) begin
      fault_excited          = new_word[fault_bit] != fault_value;
      new_word[fault_bit]    = fault_value;
    end
    if (skipped) cover_hit("chk_write_skipped");
    else chk_record(pending.cycle + UOD_COL_WR_OFS, CHK_WRITE, new_word, mark_syndrome(pending.mark));

    mem_settle_write(pending.seq, pending.key, new_word);
  endfunction

  // The arm bit clears at the end of the injected write's encoder cycle and
  // reads clear from the next cycle, unless a write of ECC_CTL in that same
  // cycle wins
  function automatic void clear_arm(longint now);
    if (!arm_clear_pending || arm_clear_cycle >= now) return;
    if (ecc_ctl_write_cycle != arm_clear_cycle) value[UOD_REG_ECC_CTL][UOD_ECC_CTL_INJ_ARM] = 1'b0;
    arm_clear_pending = 0;
  endfunction

  // Brings the writes and the arm bit up to the start of cycle now, when
  // every register write before it is known
  function automatic void settle(longint now);
    encode_t pending;
    while (encoding.size() != 0 && encoding[0].cycle + ENCODE_OFS <= now) begin
      pending = encoding.pop_front();
      clear_arm(pending.cycle + ENCODE_OFS);
      encode_write(pending);
    end
    clear_arm(now);
  endfunction

  always @(posedge tb_top.clk) if (!in_reset) settle(tb_top.cycle + 1);


  // ==========================================================================
  // Errant-address log
  // ==========================================================================

  function automatic void log_reset();
    foreach (log_slots[i]) log_slots[i] = '{default: '0};
    log_event_total  = 0;
    log_lost_total   = 0;
    log_missed_total = 0;
    log_queue.delete();
    log_seq          = 0;
    log_done_until   = -1;
    log_clear_cycle  = -1000;
    log_latch        = '0;
    log_latch_care   = '1;
    host_reads.delete();
    host_writes.delete();
    ecs_write_cycle.delete();
    ecs_write_place.delete();
  endfunction

  function automatic bit [4:0] tag_of(bit [17:0] prow);
    return prow[UOD_PROW_SPARE] ? {1'b1, prow[3:0]} : 5'd0;
  endfunction

  // Logical row held by a physical row, through the repair mirror
  function automatic bit [16:0] logical_row(bit [4:0] bank, bit [17:0] prow);
    if (!prow[UOD_PROW_SPARE]) return prow[16:0];
    if (prow[3:0] >= UOD_NUM_HARD) return soft_row[bank][prow[3:0] - UOD_NUM_HARD];
    return hard_row[bank][prow[3:0]];
  endfunction

  // A read is an event when corrected, or uncorrectable with both halves
  // unknown. A qualified x4 half mark is not.
  function automatic bit log_errant(bit corrected, bit [1:0] unknown);
    return corrected || unknown == 2'b11;
  endfunction

  function automatic bit [63:0] log_pack(log_entry_t entry);
    bit [63:0] word;
    word = '0;
    if (!entry.valid) return word;
    word[UOD_LOG_F_VALID]                        = 1'b1;
    word[UOD_LOG_F_CURRENT]                      = entry.current;
    word[UOD_LOG_F_UE]                           = entry.ue;
    word[UOD_LOG_F_WRITTEN]                      = entry.written;
    word[UOD_LOG_F_RANK +: 4]                    = entry.rank;
    word[UOD_LOG_F_COUNT +: UOD_LOG_CNT_W]       = entry.count;
    word[UOD_LOG_F_SYN +: 8]                     = entry.syndrome;
    word[UOD_LOG_F_SRC +: 2]                     = entry.source;
    word[UOD_LOG_F_COL +: UOD_COL_W]             = entry.col;
    word[UOD_LOG_F_ROW +: UOD_ROW_W]             = entry.row;
    word[UOD_LOG_F_BANK +: UOD_BANK_W]           = entry.bank;
    word[UOD_LOG_F_TAG +: UOD_LOG_TAG_W]         = entry.tag;
    return word;
  endfunction

  function automatic log_action_t log_blank(longint c, log_kind_e kind);
    log_action_t action;
    action.cycle    = c;
    action.kind     = kind;
    action.seq      = 0;
    action.bank     = '0;
    action.row      = '0;
    action.col      = '0;
    action.tag      = '0;
    action.syndrome = '0;
    action.source   = '0;
    action.ue       = 0;
    action.place    = '0;
    return action;
  endfunction

  function automatic void log_push(log_action_t action);
    log_seq++;
    action.seq = log_seq;
    if (action.cycle <= log_done_until && action.kind != LOG_WRITE)
      fail($sformatf("log action of cycle %0d queued after the log passed cycle %0d", action.cycle, log_done_until));
    log_queue.push_back(action);
  endfunction

  // Event of a host command's array read, applied in its cycle 6
  function automatic void log_host_event(longint t, bit [28:0] key, bit [7:0] syndrome, bit corrected,
                                         bit [1:0] unknown, bit [1:0] source);
    log_action_t action;
    if (unknown == 2'b01 || unknown == 2'b10) cover_hit("log_qmark_no_event");
    if (!log_errant(corrected, unknown)) return;
    action          = log_blank(t + UOD_COL_RD_OFS + LOG_EVENT_OFS, LOG_EVENT);
    action.bank     = key[28:24];
    action.row      = bank_lrow[key[28:24]];
    action.col      = key[5:0];
    action.tag      = tag_of(key[23:6]);
    action.syndrome = syndrome;
    action.source   = source;
    action.ue       = unknown == 2'b11;
    action.place    = key;
    log_push(action);
  endfunction

  function automatic void log_queue_write(longint c, bit [4:0] bank, bit [16:0] row, bit [5:0] col, bit [4:0] tag);
    log_action_t action;
    action       = log_blank(c, LOG_WRITE);
    action.bank  = bank;
    action.row   = row;
    action.col   = col;
    action.tag   = tag;
    log_push(action);
  endfunction

  // A soft or hard repair retires the entries of the row's new physical row.
  // The log takes a soft repair by the fourth cycle after the register write
  // and a hard repair by the second cycle after the fuse acknowledge, so the
  // action is applied then and the current bit is not compared before.
  function automatic void log_repair(longint c, bit [4:0] bank, bit [16:0] row, bit [17:0] old_prow);
    log_action_t action;
    if (map_row(bank, row) == old_prow) return;
    action       = log_blank(c, LOG_REPAIR);
    action.bank  = bank;
    action.row   = row;
    action.tag   = tag_of(map_row(bank, row));
    log_push(action);
  endfunction

  // A release retires every entry of a released row whose tag is not a soft
  // spare's, whatever the row maps to afterwards
  function automatic void log_release(longint c, bit [4:0] bank, bit [16:0] row);
    log_action_t action;
    action       = log_blank(c, LOG_RELEASE);
    action.bank  = bank;
    action.row   = row;
    log_push(action);
  endfunction

  function automatic bit soft_tag(bit [4:0] tag);
    return tag[4] && tag[3:0] >= UOD_NUM_HARD;
  endfunction

  // Whether a repair or release action marks an entry
  function automatic bit log_marks(log_action_t action, log_entry_t entry);
    if (!entry.valid || entry.bank != action.bank || entry.row != action.row) return 0;
    if (action.kind == LOG_RELEASE) return !soft_tag(entry.tag);
    return action.kind == LOG_REPAIR && entry.tag == action.tag;
  endfunction

  // Array port hooks of the array model. A read that is no host command's
  // cycle-2 read is an ECS read, and a write that is no host write is an
  // ECS write-back. Both take the logical row of the open physical row.
  function automatic void array_read(longint c, bit [4:0] bank, bit [17:0] prow, bit [5:0] col, bit [135:0] word);
    log_action_t action;
    bit [7:0]    used;
    bit [1:0]    unknown;
    if (in_reset) return;
    if (host_reads.exists(c)) begin
      if (host_reads[c] != {bank, prow, col})
        fail($sformatf("array read of bank %0d row %h col %0d in cycle %0d, a host command expects bank %0d row %h col %0d",
                       bank, prow, col, c, host_reads[c][28:24], host_reads[c][23:6], host_reads[c][5:0]));
      host_reads.delete(c);
      return;
    end
    if (bist_owns_array(c)) return;
    used    = syndrome(word);
    unknown = unknown_of_syndrome(word, used);
    if (unknown == 2'b01 || unknown == 2'b10) cover_hit("log_qmark_no_event");
    if (!log_errant(used != 0 && syn_to_pos[used] >= 0, unknown)) return;
    action          = log_blank(c + LOG_EVENT_OFS, LOG_EVENT);
    action.bank     = bank;
    action.row      = logical_row(bank, prow);
    action.col      = col;
    action.tag      = tag_of(prow);
    action.syndrome = used;
    action.source   = UOD_SRC_ECS;
    action.ue       = unknown == 2'b11;
    action.place    = {bank, prow, col};
    log_push(action);
  endfunction

  function automatic void array_write(longint c, bit [4:0] bank, bit [17:0] prow, bit [5:0] col);
    if (in_reset) return;
    if (host_writes.exists(c)) begin
      host_writes.delete(c);
      return;
    end
    if (bist_owns_array(c)) return;
    ecs_write_cycle.push_back(c);
    ecs_write_place.push_back({bank, prow, col});
    while (ecs_write_cycle.size() > 16) begin
      void'(ecs_write_cycle.pop_front());
      void'(ecs_write_place.pop_front());
    end
    log_queue_write(c, bank, logical_row(bank, prow), col, tag_of(prow));
  endfunction

  // A masked write whose array read is followed within four cycles by an
  // ECS write-back of its codeword takes the write-back by forwarding
  function automatic bit ecs_forwarded(log_action_t action);
    longint read_cycle;
    if (action.source != UOD_SRC_RMW) return 0;
    read_cycle = action.cycle - LOG_EVENT_OFS;
    foreach (ecs_write_cycle[i])
      if (ecs_write_place[i] == action.place && ecs_write_cycle[i] >= read_cycle &&
          ecs_write_cycle[i] < read_cycle + LOG_EVENT_OFS)
        return 1;
    return 0;
  endfunction

  function automatic void log_age(int except, int below);
    foreach (log_slots[i])
      if (i != except && log_slots[i].valid && log_slots[i].rank < below) log_slots[i].rank++;
  endfunction

  function automatic void log_apply_event(log_action_t action);
    int hit;
    int slot;
    if (ecs_forwarded(action)) begin
      cover_hit("log_forwarded_no_event");
      return;
    end
    if (log_clear_cycle == action.cycle) cover_hit("log_event_with_clear");
    if (!value[UOD_REG_LOG_CTL][UOD_LOG_CTL_EN]) begin
      if (log_missed_total < LOG_CTR_MAX) log_missed_total++;
      cover_hit("log_event_disabled");
      return;
    end
    if (log_event_total < LOG_CTR_MAX) log_event_total++;

    hit = -1;
    foreach (log_slots[i])
      if (log_slots[i].valid && log_slots[i].current && log_slots[i].bank == action.bank &&
          log_slots[i].row == action.row && log_slots[i].col == action.col && log_slots[i].tag == action.tag) begin
        if (hit >= 0) fail($sformatf("log slots %0d and %0d hold one address", hit, i));
        hit = i;
      end

    if (hit >= 0) begin
      cover_hit("log_hit");
      log_age(hit, log_slots[hit].rank);
      log_slots[hit].rank     = 0;
      log_slots[hit].ue       = log_slots[hit].ue | action.ue;
      log_slots[hit].syndrome = action.syndrome;
      log_slots[hit].source   = action.source;
      if (log_slots[hit].written) begin
        cover_hit("log_written_cleared");
        log_slots[hit].written = 0;
        if (log_slots[hit].count == LOG_COUNT_MAX) cover_hit("log_count_saturated");
        else log_slots[hit].count++;
      end
      return;
    end

    slot = -1;
    foreach (log_slots[i]) if (slot < 0 && !log_slots[i].valid) slot = i;
    if (slot >= 0) cover_hit("log_miss_empty");
    else begin
      foreach (log_slots[i]) if (log_slots[i].rank == UOD_LOG_ENTRIES - 1) slot = i;
      if (slot < 0) begin
        fail("full log with no entry of rank 15");
        slot = 0;
      end
      cover_hit("log_evict");
      if (log_lost_total < LOG_CTR_MAX) log_lost_total++;
    end
    log_age(slot, UOD_LOG_ENTRIES);
    log_slots[slot]          = '{default: '0};
    log_slots[slot].valid    = 1;
    log_slots[slot].current  = 1;
    log_slots[slot].ue       = action.ue;
    log_slots[slot].count    = 1;
    log_slots[slot].syndrome = action.syndrome;
    log_slots[slot].source   = action.source;
    log_slots[slot].col      = action.col;
    log_slots[slot].row      = action.row;
    log_slots[slot].bank     = action.bank;
    log_slots[slot].tag      = action.tag;
  endfunction

  function automatic void log_apply(log_action_t action);
    case (action.kind)
      LOG_CLEAR: begin
        foreach (log_slots[i]) log_slots[i] = '{default: '0};
        log_event_total  = 0;
        log_lost_total   = 0;
        log_missed_total = 0;
        log_clear_cycle  = action.cycle;
      end
      LOG_EVENT: log_apply_event(action);
      LOG_WRITE:
        foreach (log_slots[i])
          if (log_slots[i].valid && log_slots[i].bank == action.bank && log_slots[i].row == action.row &&
              log_slots[i].col == action.col && log_slots[i].tag == action.tag) begin
            if (!log_slots[i].written) cover_hit("log_written_set");
            log_slots[i].written = 1;
          end
      default:
        foreach (log_slots[i])
          if (log_slots[i].current && log_marks(action, log_slots[i])) begin
            cover_hit(action.kind == LOG_RELEASE ? "log_retire_release" : "log_retire");
            log_slots[i].current = 0;
          end
    endcase
  endfunction

  // Applies every action of the cycles before now, in cycle order and in the
  // order of log_kind_e within a cycle
  function automatic void log_settle(longint now);
    int next;
    forever begin
      next = -1;
      foreach (log_queue[i])
        if (log_queue[i].cycle < now &&
            (next < 0 || log_queue[i].cycle < log_queue[next].cycle ||
             (log_queue[i].cycle == log_queue[next].cycle &&
              (log_queue[i].kind < log_queue[next].kind ||
               (log_queue[i].kind == log_queue[next].kind && log_queue[i].seq < log_queue[next].seq)))))
          next = i;
      if (next < 0) break;
      log_apply(log_queue[next]);
      if (log_queue[next].cycle > log_done_until) log_done_until = log_queue[next].cycle;
      log_queue.delete(next);
    end
    foreach (host_reads[c]) if (c < now - 8) host_reads.delete(c);
    foreach (host_writes[c]) if (c < now - 8) host_writes.delete(c);
  endfunction

  // Compare mask of an entry read in cycle r: the current bit of an entry
  // that a repair not yet applied may retire
  function automatic bit [63:0] log_care(log_entry_t entry, longint r);
    bit [63:0] care;
    care = '1;
    foreach (log_queue[i])
      if (log_queue[i].cycle >= r && log_marks(log_queue[i], entry)) care[UOD_LOG_F_CURRENT] = 1'b0;
    return care;
  endfunction

  // Expected log as a register read in the current cycle sees it
  function automatic bit [63:0] log_entry(int slot);
    log_settle(tb_top.cycle);
    return log_pack(log_slots[slot]);
  endfunction

  function automatic int log_events();
    log_settle(tb_top.cycle);
    return log_event_total;
  endfunction

  function automatic int log_lost();
    log_settle(tb_top.cycle);
    return log_lost_total;
  endfunction

  function automatic int log_missed();
    log_settle(tb_top.cycle);
    return log_missed_total;
  endfunction

  function automatic int log_valid_count();
    int count;
    log_settle(tb_top.cycle);
    count = 0;
    foreach (log_slots[i]) if (log_slots[i].valid) count++;
    return count;
  endfunction

  // Slot of the current entry of an address, -1 when none
  function automatic int log_find(bit [4:0] bank, bit [16:0] row, bit [5:0] col, bit [4:0] tag);
    log_settle(tb_top.cycle);
    foreach (log_slots[i])
      if (log_slots[i].valid && log_slots[i].current && log_slots[i].bank == bank && log_slots[i].row == row &&
          log_slots[i].col == col && log_slots[i].tag == tag)
        return i;
    return -1;
  endfunction

  // ==========================================================================
  // Protected hard table
  // ==========================================================================
`include "uod_ref_rtab.svh"
`include "uod_ref_bist.svh"

  // ==========================================================================
  // Register port
  // ==========================================================================
  // Dynamic values that only the block knows are left out of the compare by
  // a zero care mask. Tests that can predict them check them directly.
  function automatic void dynamic_value(input int base, input longint t, output bit [31:0] v,
                                        output bit [31:0] care);
    v    = reg_value(base);
    care = '1;
    case (base)
      UOD_REG_STATUS: begin
        v    = {27'd0, org_x4, 2'b00, tb_top.alert, init_done};
        care = init_unknown ? 32'h12 : 32'h13;
      end
      UOD_REG_OPEN0: begin
        v    = open_map();
        care = '1;
        for (int b = 0; b < 32; b++) if (in_slot(b, t)) care[b] = 1'b0;
      end
      // The specification gives no latency from a command to its flag, so
      // the flags are not compared for a few cycles after a violation.
      UOD_REG_VIOL: begin
        v    = {25'd0, viol};
        care = (t - last_violation < VIOL_SETTLE) ? '0 : {25'd0, viol_care};
      end
      UOD_REG_VIOL_FCLASS: begin
        v    = {24'd0, viol_fclass};
        care = (viol_care == 7'h7F && t - last_violation >= VIOL_SETTLE) ? '1 : '0;
      end
      UOD_REG_VIOL_FBANK: begin
        v    = {27'd0, viol_fbank};
        care = (viol_care == 7'h7F && t - last_violation >= VIOL_SETTLE) ? '1 : '0;
      end
      UOD_REG_RPR_STAT: begin
        v    = {29'd0, init_done, value[base][UOD_RPR_STAT_ERR], hard_busy};
        care = init_done ? 32'h7 : 32'h3;
        // The specification does not say whether bit 2 drops during a reload
        if (rtab_reload_w >= 0 && t >= rtab_reload_w + 1 && (rtab_reload_end < 0 || t <= rtab_reload_end))
          care[UOD_RPR_STAT_LOADED] = 1'b0;
        if (bist_running) care[UOD_RPR_STAT_BUSY] = 1'b0;
      end
      UOD_REG_RPR_SOFT: v = {28'd0, soft_map(5'(value[UOD_REG_RPR_BANK]))};
      // Entries in use of a bank with an uncorrectable entry are not given
      UOD_REG_RPR_HARD: begin
        bit known;
        v = {24'd0, hard_map(5'(value[UOD_REG_RPR_BANK]))};
        if (rtab_is_lost(value[UOD_REG_RPR_BANK][4:0], t, known) || !known) care = '0;
      end
      UOD_REG_RTAB_STAT: begin
        bit [7:0] sv;
        bit [7:0] sc;
        rtab_stat(t, sv, sc);
        v    = {24'd0, sv};
        care = {24'd0, sc};
      end
      UOD_REG_RTAB_CECNT: begin
        int lo;
        int hi;
        rtab_cecnt_range(t, lo, hi);
        v    = lo;
        care = (lo == hi && !rtab_clear_in_flight(t)) ? 32'hFF : 32'h00;
        if (lo == 255) cover_hit("rtab_cecnt_saturated");
      end
      UOD_REG_RTAB_FLOST: begin
        bit [7:0] fv;
        bit [7:0] fc;
        rtab_flost(t, fv, fc);
        v    = {24'd0, fv};
        care = {24'd0, fc};
      end
      UOD_REG_RTAB_LOST: rtab_lost_reg(t, v, care);
      UOD_REG_ECS_POS: begin
        v    = value[base];
        care = ecs_pos_known ? '1 : '0;
      end
      CHK_REG_FAULT: v = {16'd0, chk_fault_value(t)};
      UOD_REG_LOG_EVENTS: begin
        log_settle(t);
        v = log_event_total;
      end
      UOD_REG_LOG_LOST: begin
        log_settle(t);
        v = log_lost_total;
      end
      UOD_REG_LOG_MISSED: begin
        log_settle(t);
        v = log_missed_total;
      end
      default: care = '0;
    endcase
  endfunction

  // Expected read data of one register byte and its care mask
  function automatic void reg_read(input bit [7:0] addr, input longint t, output bit [7:0] data,
                                   output bit [7:0] care);
    int        base;
    int        index;
    bit [31:0] v;
    bit [31:0] c;

    base  = base_of[addr];
    index = addr - base;
    data  = '0;
    care  = '1;
    settle(t);

    // LOG_ENTRY is wider than the other registers and has its own latch
    if (base == UOD_REG_LOG_ENTRY) begin
      if (index == 0) begin
        log_settle(t);
        log_latch      = log_pack(log_slots[value[UOD_REG_LOG_IDX][UOD_LOG_IDX_W-1:0]]);
        log_latch_care = log_care(log_slots[value[UOD_REG_LOG_IDX][UOD_LOG_IDX_W-1:0]], t);
      end
      data = log_latch[8*index +: 8];
      care = log_latch_care[8*index +: 8];
      return;
    end

    // TEMP_STAT is 40 bits wide
    if (base == UOD_REG_TEMP_STAT) begin
      if (index == 0) begin
        if (t != tb_top.cycle) fail($sformatf("TEMP_STAT read for cycle %0d predicted in cycle %0d", t, tb_top.cycle));
        temp_stat(temp_latch, temp_latch_care);
      end
      data = temp_latch[8*index +: 8];
      care = temp_latch_care[8*index +: 8];
      return;
    end

    case (kind_of[addr])
      KIND_NONE, KIND_WO: ;
      KIND_RW: begin
        if (dynamic[base]) begin
          dynamic_value(base, t, v, c);
          data = v[8*index +: 8] & mask_of[base][8*index +: 8];
          care = c[8*index +: 8];
        end else begin
          data = reg_value(base) >> (8 * index);
        end
      end
      KIND_RO, KIND_W1C, KIND_MIXED: begin
        if (dynamic[base]) dynamic_value(base, t, v, c);
        else begin
          v = reg_value(base);
          c = '1;
        end
        if (base == UOD_REG_ECC_SYN || base == UOD_REG_ECC_LCHK || base == UOD_REG_ECC_LFLAGS)
          if (t - capture_cycle < 8) c = '0;
        // A write-1-to-clear reads clear from the third cycle after the write
        if ((kind_of[addr] == KIND_W1C || kind_of[addr] == KIND_MIXED) && t - w1c_cycle[base] <= 2) c = '0;
        if (bytes_of[addr] > 1 && kind_of[addr] == KIND_RO) begin
          if (index == 0) begin
            latch[base]      = v & mask_of[base];
            latch_care[base] = c;
          end
          data = latch[base][8*index +: 8];
          care = latch_care[base][8*index +: 8];
        end else begin
          data = v[8*index +: 8] & mask_of[base][8*index +: 8];
          care = c[8*index +: 8];
        end
      end
      default: ;
    endcase
  endfunction

  // One register byte written from the port
  function automatic void reg_write(input bit [7:0] addr, input bit [7:0] data, input longint t);
    int base;
    int index;
    base  = base_of[addr];
    index = addr - base;
    if (in_reset || t < accept_from) return;
    settle(t);
    if (base == UOD_REG_ECC_CTL) ecc_ctl_write_cycle = t;
    // A LOG_CTL write applies to events from the next cycle on
    if (base == UOD_REG_LOG_CTL) log_settle(t + 1);
    case (kind_of[addr])
      KIND_RW: begin
        staged[base][8*index +: 8] = data;
        if (index == bytes_of[addr] - 1) begin
          value[base] = staged[base] & mask_of[base];
          committed(base, t);
        end
      end
      KIND_W1C: begin
        w1c_cycle[base] = t;
        if (base == UOD_REG_VIOL) viol = viol & ~data[6:0];
        else value[base] = value[base] & ~32'(data);
      end
      KIND_MIXED: begin
        w1c_cycle[base] = t;
        if (base == UOD_REG_RPR_STAT && data[UOD_RPR_STAT_ERR]) value[base][UOD_RPR_STAT_ERR] = 1'b0;
      end
      KIND_WO: command(base, data, t);
      default: ;
    endcase
  endfunction

  // Side effects of a committed register
  function automatic void committed(int base, longint t);
    case (base)
      UOD_REG_SPPR_ROW: soft_repair(5'(value[UOD_REG_RPR_BANK]), 17'(value[base]), t);
      UOD_REG_HPPR_ROW: hard_repair(5'(value[UOD_REG_RPR_BANK]), 17'(value[base]), t);
      UOD_REG_RTAB_CTL: begin
        rtab_scrub_on = value[base][UOD_RTAB_CTL_SCRUB];
        rtab_background_changed(t);
      end
      UOD_REG_ECS_CTL:  rtab_background_changed(t);
      UOD_REG_ECS_POS:  ecs_pos_known = (value[UOD_REG_ECS_CTL][1:0] == UOD_ECS_OFF);
      CHK_REG_TEST:     chk_test_at[t] = value[base][1:0];
      CHK_REG_TPOS:     chk_tpos_at[t] = value[base][7:0];
      default: ;
    endcase
  endfunction

  function automatic void command(int base, bit [7:0] data, longint t);
    case (base)
      CHK_REG_CMD:
        if (data[0]) begin
          chk_advance(t);
          if (!chk_events.exists(t)) chk_events[t] = '0;
          chk_events[t][2] = 1'b1;
        end
      UOD_REG_RPR_CMD:
        if (data[UOD_RPR_CMD_SOFT_CLR]) begin
          if (bist_refuses_repair(t)) value[UOD_REG_RPR_STAT][UOD_RPR_STAT_ERR] = 1'b1;
          else release_soft(value[UOD_REG_RPR_BANK][4:0], t);
        end
      UOD_REG_BIST_CMD: bist_command(data, t);
      UOD_REG_RTAB_CMD: begin
        if (data[UOD_RTAB_CMD_CLEAR]) begin
          // No read in cycle t or later can need a count the clear removes
          for (int i = rtab_ce_events.size() - 1; i >= 0; i--) if (rtab_ce_events[i] <= t) rtab_ce_events.delete(i);
          rtab_clears.push_back(t);
          cover_hit("rtab_clear_cecnt");
        end
        if (data[UOD_RTAB_CMD_RELOAD]) rtab_start_reload(t);
      end
      // The clear empties the log at the end of the next cycle, ahead of
      // that cycle's event
      UOD_REG_LOG_CMD:
        if (data[UOD_LOG_CMD_CLEAR]) begin
          log_push(log_blank(t + 1, LOG_CLEAR));
        end
      default: ;
    endcase
  endfunction

  // A new repair takes the entry above the highest one in use, and a request
  // during the fuse load or a program is refused (interface section 13).
  function automatic void soft_repair(bit [4:0] bank, bit [16:0] row, longint t);
    int        entry;
    bit [17:0] old_prow;
    entry = 0;
    for (int j = 0; j < UOD_NUM_SOFT; j++) if (soft_valid[bank][j]) entry = j + 1;
    if (entry >= UOD_NUM_SOFT || hard_busy || !init_done || bist_refuses_repair(t)) begin
      value[UOD_REG_RPR_STAT][UOD_RPR_STAT_ERR] = 1'b1;
      return;
    end
    if (rtab_reload_running(t + 1)) begin
      value[UOD_REG_RPR_STAT][UOD_RPR_STAT_ERR] = 1'b1;
      cover_hit("rtab_repair_refused_reload");
      return;
    end
    old_prow                = map_row(bank, row);
    soft_valid[bank][entry] = 1;
    soft_row[bank][entry]   = row;
    soft_cycle[bank][entry] = t;
    log_repair(t + LOG_SOFT_OFS, bank, row, old_prow);
  endfunction

  function automatic void release_soft(bit [4:0] bank, longint t);
    for (int j = 0; j < UOD_NUM_SOFT; j++)
      if (soft_valid[bank][j]) log_release(t + LOG_SOFT_OFS, bank, soft_row[bank][j]);
    for (int j = 0; j < UOD_NUM_SOFT; j++) soft_valid[bank][j] = 0;
  endfunction

  // A hard repair becomes live when the fuse model acknowledges it
  function automatic void hard_repair(bit [4:0] bank, bit [16:0] row, longint t);
    int entry;
    bit known;
    entry = 0;
    for (int e = 0; e < UOD_NUM_HARD; e++) if (hard_valid[bank][e]) entry = e + 1;
    if (entry >= UOD_NUM_HARD || hard_busy || !init_done || bist_refuses_repair(t)) begin
      value[UOD_REG_RPR_STAT][UOD_RPR_STAT_ERR] = 1'b1;
      return;
    end
    if (rtab_reload_running(t + 1)) begin
      value[UOD_REG_RPR_STAT][UOD_RPR_STAT_ERR] = 1'b1;
      cover_hit("rtab_repair_refused_reload");
      return;
    end
    if (rtab_refuses(bank, t, known)) begin
      value[UOD_REG_RPR_STAT][UOD_RPR_STAT_ERR] = 1'b1;
      cover_hit("rtab_hard_refused_lost");
      return;
    end
    if (!known) fail($sformatf("hard repair of bank %0d while a background read may have marked it lost", bank));
    // The repair reads its word in the first free cycle after it is taken.
    // A word that turns out bad marks the bank lost, and the repair is then
    // refused as for a lost bank.
    if (rtab_read(bank, t + 2)) begin
      value[UOD_REG_RPR_STAT][UOD_RPR_STAT_ERR] = 1'b1;
      cover_hit("rtab_hard_refused_lost");
      return;
    end
    rtab_repair_word = rtab_word[bank];
    hard_busy  = 1;
    hard_bank  = bank;
    hard_entry = entry;
    hard_rrow  = row;
  endfunction

  function automatic void hard_acknowledged(bit [4:0] bank, bit [2:0] entry, bit [16:0] row);
    bit [17:0] old_prow;
    if (!hard_busy) bist_program_taken(bank, entry, row);
    if (!hard_busy) fail("fuse program acknowledged with no hard repair pending");
    else if (bank != hard_bank || entry != hard_entry || row != hard_rrow)
      fail($sformatf("fuse program of bank %0d entry %0d row %h, expected bank %0d entry %0d row %h",
                     bank, entry, row, hard_bank, hard_entry, hard_rrow));
    old_prow                = map_row(bank, row);
    hard_valid[bank][entry] = 1;
    hard_row[bank][entry]   = row;
    hard_busy               = 0;
    // The commit writes the word of its own read with the new entry, which
    // cancels any write-back of the word
    rtab_repair_word[RTAB_ENTRY_W*entry +: RTAB_ENTRY_W] = rtab_encode({1'b1, row});
    rtab_word[bank] = rtab_repair_word;
    rtab_close_items(bank, tb_top.cycle);
    log_repair(tb_top.cycle + LOG_HARD_OFS, bank, row, old_prow);
  endfunction

  function automatic bit [3:0] soft_map(bit [4:0] bank);
    for (int j = 0; j < UOD_NUM_SOFT; j++) soft_map[j] = soft_valid[bank][j];
  endfunction

  function automatic bit [7:0] hard_map(bit [4:0] bank);
    for (int e = 0; e < UOD_NUM_HARD; e++) hard_map[e] = hard_valid[bank][e];
  endfunction

endmodule
