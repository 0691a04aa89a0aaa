// ============================================================================
// uod_bist_tb.sv : self-test unit testbench
// ============================================================================

module uod_bist_tb;

  `include "uod_geom.vh"
  `include "uod_ops.vh"
  `include "uod_timing.vh"
  `include "uod_regmap.vh"

  localparam longint WATCHDOG_CYCLES = 3_000_000;
  localparam int TEST_LIMIT = 400_000;
  localparam int ROW_OPS = 3 * UOD_NUM_COLS;
  localparam int WR_LAND = 4;
  localparam int LIST_SIZE = 16;
  localparam logic [UOD_PROW_W-1:0] SPARE_BASE = 18'h20000;

  typedef struct {
    bit                    test;
    int                    bank;
    logic [UOD_PROW_W-1:0] prow;
    int                    row;
    bit                    spare;
    int                    skipped;
  } item_t;

  typedef struct {
    int         bank;
    int         row;
    logic [2:0] state;
    logic [2:0] hard;
  } entry_t;

  // ==========================================================================
  // Clock, reset and DUT nets
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;

  always #5 clk = ~clk;

  logic                     cmd_bist_go = 1'b0;
  logic                     cmd_bist_refused = 1'b0;
  logic                     reg_bist_repair = 1'b0;
  logic                     reg_bist_checker = 1'b0;
  logic                     reg_bist_limit = 1'b1;
  logic [              4:0] reg_bist_k = 5'd2;
  logic                     reg_bist_abort = 1'b0;
  logic                     reg_bist_clear = 1'b0;
  logic [              3:0] reg_bist_idx = '0;

  logic                     bist_active;
  logic                     bist_end;
  logic                     bist_bank_req;
  logic [   UOD_BANK_W-1:0] bist_bank_sel;
  logic                     ref_bist_gnt;
  logic                     bist_bank_rel;
  logic                     bist_end_req;
  logic                     ref_bist_idle;
  logic                     bist_lb_req;
  logic [              2:0] bist_lb_op;
  logic [   UOD_BANK_W-1:0] bist_lb_bank;
  logic [   UOD_PROW_W-1:0] bist_lb_prow;
  logic                     ref_lb_bist_gnt;
  logic                     bist_map_req;
  logic [   UOD_BANK_W-1:0] bist_map_bank;
  logic [    UOD_ROW_W-1:0] bist_map_row;
  logic                     row_bist_map_valid = 1'b0;
  logic [   UOD_PROW_W-1:0] row_bist_map_prow = '0;
  logic                     row_bist_map_served = 1'b0;
  logic [   UOD_BANK_W-1:0] bist_free_bank;
  logic [ UOD_NUM_HARD-1:0] row_bist_free;
  logic [UOD_NUM_BANKS-1:0] row_rtab_lost;
  logic                     bist_col_req;
  logic [   UOD_BANK_W-1:0] bist_col_bank;
  logic [    UOD_COL_W-1:0] bist_col_col;
  logic                     bist_col_rd;
  logic                     bist_col_wr;
  logic [   UOD_BPAT_W-1:0] bist_col_pat;
  logic [     UOD_CW_W-1:0] arr_rd_data = '0;
  logic                     bist_rpr_req;
  logic [   UOD_BANK_W-1:0] bist_rpr_bank;
  logic [    UOD_ROW_W-1:0] bist_rpr_row;
  logic [ UOD_NUM_HARD-1:0] bist_rpr_good;
  logic                     row_bist_rpr_done = 1'b0;
  logic [              1:0] row_bist_rpr_result = '0;
  logic [              2:0] row_bist_rpr_entry = '0;
  logic [              7:0] bist_stat;
  logic [             31:0] bist_entry;
  logic [             15:0] bist_fail_cnt;
  logic [             23:0] bist_skip_cnt;
  logic [              4:0] bist_rpr_cnt;
  logic [              4:0] bist_unrpr_cnt;
  logic [              7:0] bist_spfail_cnt;

  uod_bist dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .cmd_bist_go        (cmd_bist_go),
      .cmd_bist_refused   (cmd_bist_refused),
      .reg_bist_repair    (reg_bist_repair),
      .reg_bist_checker   (reg_bist_checker),
      .reg_bist_limit     (reg_bist_limit),
      .reg_bist_k         (reg_bist_k),
      .reg_bist_abort     (reg_bist_abort),
      .reg_bist_clear     (reg_bist_clear),
      .reg_bist_idx       (reg_bist_idx),
      .bist_active        (bist_active),
      .bist_end           (bist_end),
      .bist_bank_req      (bist_bank_req),
      .bist_bank_sel      (bist_bank_sel),
      .ref_bist_gnt       (ref_bist_gnt),
      .bist_bank_rel      (bist_bank_rel),
      .bist_end_req       (bist_end_req),
      .ref_bist_idle      (ref_bist_idle),
      .bist_lb_req        (bist_lb_req),
      .bist_lb_op         (bist_lb_op),
      .bist_lb_bank       (bist_lb_bank),
      .bist_lb_prow       (bist_lb_prow),
      .ref_lb_bist_gnt    (ref_lb_bist_gnt),
      .bist_map_req       (bist_map_req),
      .bist_map_bank      (bist_map_bank),
      .bist_map_row       (bist_map_row),
      .row_bist_map_valid (row_bist_map_valid),
      .row_bist_map_prow  (row_bist_map_prow),
      .row_bist_map_served(row_bist_map_served),
      .bist_free_bank     (bist_free_bank),
      .row_bist_free      (row_bist_free),
      .row_rtab_lost      (row_rtab_lost),
      .bist_col_req       (bist_col_req),
      .bist_col_bank      (bist_col_bank),
      .bist_col_col       (bist_col_col),
      .bist_col_rd        (bist_col_rd),
      .bist_col_wr        (bist_col_wr),
      .bist_col_pat       (bist_col_pat),
      .arr_rd_data        (arr_rd_data),
      .bist_rpr_req       (bist_rpr_req),
      .bist_rpr_bank      (bist_rpr_bank),
      .bist_rpr_row       (bist_rpr_row),
      .bist_rpr_good      (bist_rpr_good),
      .row_bist_rpr_done  (row_bist_rpr_done),
      .row_bist_rpr_result(row_bist_rpr_result),
      .row_bist_rpr_entry (row_bist_rpr_entry),
      .bist_stat          (bist_stat),
      .bist_entry         (bist_entry),
      .bist_fail_cnt      (bist_fail_cnt),
      .bist_skip_cnt      (bist_skip_cnt),
      .bist_rpr_cnt       (bist_rpr_cnt),
      .bist_unrpr_cnt     (bist_unrpr_cnt),
      .bist_spfail_cnt    (bist_spfail_cnt)
  );

  task automatic fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  task automatic tick(input int n);
    repeat (n) @(negedge clk);
  endtask

  // ==========================================================================
  // Row unit model: mapping, free spares, lost banks and repairs
  // ==========================================================================

  bit lost[UOD_NUM_BANKS];
  bit hard_valid[UOD_NUM_BANKS][UOD_NUM_HARD];
  int hard_row[UOD_NUM_BANKS][UOD_NUM_HARD];
  bit soft_valid[UOD_NUM_BANKS][UOD_NUM_SOFT];
  int soft_row[UOD_NUM_BANKS][UOD_NUM_SOFT];
  bit unserved[int];
  int lost_trigger_bank = -1;
  int lost_trigger_row = -1;

  function automatic int row_key(input int bank, input int row);
    return bank * (1 << UOD_ROW_W) + row;
  endfunction

  function automatic logic [UOD_PROW_W-1:0] map_row(input int bank, input int row);
    for (int j = UOD_NUM_SOFT - 1; j >= 0; j--)
    if (soft_valid[bank][j] && soft_row[bank][j] == row) return SPARE_BASE | 18'(UOD_NUM_HARD + j);
    for (int i = UOD_NUM_HARD - 1; i >= 0; i--)
    if (hard_valid[bank][i] && hard_row[bank][i] == row) return SPARE_BASE | 18'(i);
    return 18'(row);
  endfunction

  // The row unit's outputs follow the model's tables through a version
  // number, because a continuous assignment sees only its arguments change
  int table_version = 0;

  function automatic logic [UOD_NUM_HARD-1:0] free_of(input logic [UOD_BANK_W-1:0] bank,
                                                      input int version);
    logic [UOD_NUM_HARD-1:0] m;
    for (int i = 0; i < UOD_NUM_HARD; i++) m[i] = !hard_valid[bank][i];
    return m;
  endfunction

  function automatic logic [UOD_NUM_BANKS-1:0] lost_of(input int version);
    logic [UOD_NUM_BANKS-1:0] v;
    for (int b = 0; b < UOD_NUM_BANKS; b++) v[b] = lost[b];
    return v;
  endfunction

  assign row_bist_free = free_of(bist_free_bank, table_version);
  assign row_rtab_lost = lost_of(table_version);

  // Lookups answered after a random wait
  int map_max = 4;
  int map_wait = 0;
  bit map_busy = 0;
  int m_lookups = 0;

  always @(posedge clk) begin
    row_bist_map_valid <= 1'b0;
    if (!rst_n) begin
      map_busy <= 0;
    end else if (bist_map_req && !map_busy && !row_bist_map_valid) begin
      map_busy <= 1;
      map_wait <= $urandom_range(1, map_max);
    end else if (map_busy) begin
      if (map_wait > 1) begin
        map_wait <= map_wait - 1;
      end else begin
        int key;
        key = row_key(bist_map_bank, bist_map_row);
        map_busy <= 0;
        m_lookups++;
        row_bist_map_valid  <= 1'b1;
        row_bist_map_prow   <= map_row(bist_map_bank, bist_map_row);
        row_bist_map_served <= !lost[bist_map_bank] && !unserved.exists(key);
        if (unserved.exists(key)) begin
          lost[bist_map_bank] = 1;
          table_version++;
        end
      end
    end
  end

  // Repairs by the rule of the specification, after a random wait
  typedef struct {
    int         bank;
    int         row;
    logic [7:0] good;
    logic [1:0] result;
    logic [2:0] entry;
  } repair_t;

  repair_t repairs[$];
  bit rpr_busy = 0;
  int rpr_wait = 0;
  int rpr_max = 12;
  longint rpr_req_cycle = -1;

  function automatic repair_t repair_rule(input int bank, input int row, input logic [7:0] good);
    repair_t r;
    int h;
    r.bank  = bank;
    r.row   = row;
    r.good  = good;
    r.entry = '0;
    if (lost[bank]) begin
      r.result = UOD_BRPR_LOST;
      return r;
    end
    for (int j = 0; j < UOD_NUM_SOFT; j++) begin
      if (soft_valid[bank][j] && soft_row[bank][j] == row) begin
        r.result = UOD_BRPR_SOFT;
        return r;
      end
    end
    h = -1;
    for (int i = 0; i < UOD_NUM_HARD; i++)
    if (hard_valid[bank][i] && hard_row[bank][i] == row) h = i;
    r.result = UOD_BRPR_NONE;
    for (int i = UOD_NUM_HARD - 1; i > h; i--) begin
      if (!hard_valid[bank][i] && good[i]) begin
        r.result = UOD_BRPR_DONE;
        r.entry  = 3'(i);
      end
    end
    return r;
  endfunction

  always @(posedge clk) begin
    row_bist_rpr_done <= 1'b0;
    if (!rst_n) begin
      rpr_busy <= 0;
    end else begin
      if (bist_rpr_req) begin
        repair_t r;
        if (rpr_busy) fail("repair request while one runs");
        r = repair_rule(bist_rpr_bank, bist_rpr_row, bist_rpr_good);
        repairs.push_back(r);
        rpr_busy <= 1;
        rpr_wait <= $urandom_range(1, rpr_max);
        rpr_req_cycle <= cycle;
      end else if (rpr_busy) begin
        if (rpr_wait > 1) begin
          rpr_wait <= rpr_wait - 1;
        end else begin
          repair_t r;
          r = repairs[$];
          rpr_busy <= 0;
          row_bist_rpr_done <= 1'b1;
          row_bist_rpr_result <= r.result;
          row_bist_rpr_entry <= r.entry;
          if (r.result == UOD_BRPR_DONE) begin
            hard_valid[r.bank][r.entry] = 1;
            hard_row[r.bank][r.entry]   = r.row;
            table_version++;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Slot scheduler and lane B model
  // ==========================================================================

  int bank_max = 0;
  int bank_wait = 0;
  bit owned = 0;
  int owned_bank = 0;
  longint owned_cycle = 0;
  longint bank_rel_cycle = 0;
  int lb_max = 0;
  int lb_wait = 0;
  int idle_max = 20;
  int idle_wait = 0;
  bit end_req_seen = 0;
  int refresh_odds = 0;
  bit gnt_hold = 0;

  assign ref_bist_gnt = bist_bank_req && !owned && bank_wait == 0 && !gnt_hold;
  assign ref_lb_bist_gnt = bist_lb_req && lb_wait == 0;
  assign ref_bist_idle = bist_end_req ? (idle_wait == 0 && end_req_seen) : cycle[0];

  always @(posedge clk) begin
    if (!rst_n) begin
      owned <= 0;
      bank_wait <= 0;
      lb_wait <= 0;
      end_req_seen <= 0;
    end else begin
      if (ref_bist_gnt) begin
        owned <= 1;
        owned_bank <= bist_bank_sel;
        owned_cycle <= cycle;
      end else if (bist_bank_req && bank_wait > 0) begin
        bank_wait <= bank_wait - 1;
      end
      if (bist_bank_rel) begin
        if (!owned) fail("bank release without a grant");
        owned <= 0;
        bank_rel_cycle <= cycle;
        // A refresh job in the bank now and then
        bank_wait <= ($urandom_range(
            0, 99
        ) < refresh_odds) ? UOD_ARR_TREF + 1 + $urandom_range(
            0, 4
        ) : $urandom_range(
            0, bank_max
        );
      end
      if (ref_lb_bist_gnt) lb_wait <= $urandom_range(0, lb_max);
      else if (bist_lb_req && lb_wait > 0) lb_wait <= lb_wait - 1;
      if (bist_end_req && !end_req_seen) begin
        end_req_seen <= 1;
        idle_wait <= $urandom_range(0, idle_max);
      end else if (bist_end_req && idle_wait > 0) begin
        idle_wait <= idle_wait - 1;
      end else if (!bist_end_req) begin
        end_req_seen <= 0;
      end
    end
  end

  // ==========================================================================
  // Array model with stuck cells
  // ==========================================================================

  logic [UOD_CW_W-1:0] mem[longint];
  logic [UOD_CW_W-1:0] stuck_mask[longint];
  logic [UOD_CW_W-1:0] stuck_value[longint];
  bit stuck_row[longint];

  function automatic longint cell_key(input int bank, input logic [UOD_PROW_W-1:0] prow,
                                      input int col);
    return (longint'(bank) << 30) | (longint'(prow) << 8) | longint'(col);
  endfunction

  function automatic longint prow_key(input int bank, input logic [UOD_PROW_W-1:0] prow);
    return (longint'(bank) << 20) | longint'(prow);
  endfunction

  function automatic logic [UOD_CW_W-1:0] random_word();
    return {$urandom, $urandom, $urandom, $urandom, 8'($urandom)};
  endfunction

  function automatic logic [UOD_CW_W-1:0] peek(input int bank, input logic [UOD_PROW_W-1:0] prow,
                                               input int col);
    longint key;
    logic [UOD_CW_W-1:0] v;
    key = cell_key(bank, prow, col);
    if (!mem.exists(key)) mem[key] = random_word();
    v = mem[key];
    if (stuck_mask.exists(key)) v = (v & ~stuck_mask[key]) | (stuck_value[key] & stuck_mask[key]);
    return v;
  endfunction

  function automatic void add_stuck(input int bank, input logic [UOD_PROW_W-1:0] prow);
    longint key;
    int col;
    int bit_index;
    col = $urandom_range(0, UOD_NUM_COLS - 1);
    bit_index = $urandom_range(0, UOD_CW_W - 1);
    key = cell_key(bank, prow, col);
    if (!stuck_mask.exists(key)) begin
      stuck_mask[key]  = '0;
      stuck_value[key] = '0;
    end
    stuck_mask[key][bit_index] = 1'b1;
    stuck_value[key][bit_index] = 1'($urandom);
    stuck_row[prow_key(bank, prow)] = 1;
  endfunction

  // Background of the specification: bit i is r[0] ^ c[0] ^ i[0] with the
  // checkerboard, else zero
  function automatic logic [UOD_CW_W-1:0] background(
      input bit board, input logic [UOD_PROW_W-1:0] prow, input int col);
    logic [UOD_CW_W-1:0] p;
    for (int i = 0; i < UOD_CW_W; i++) p[i] = board & (prow[0] ^ col[0] ^ i[0]);
    return p;
  endfunction

  function automatic logic [UOD_CW_W-1:0] pattern_word(input logic [1:0] pat);
    logic [UOD_CW_W-1:0] p;
    for (int i = 0; i < UOD_CW_W; i++) p[i] = pat[UOD_BPAT_PHASE] ^ (pat[UOD_BPAT_ALT] & i[0]);
    return p;
  endfunction

  // Row state per bank as the array sees it
  bit arr_open[UOD_NUM_BANKS];
  logic [UOD_PROW_W-1:0] arr_row[UOD_NUM_BANKS];
  longint arr_act_cycle[UOD_NUM_BANKS];
  longint arr_pre_cycle[UOD_NUM_BANKS];

  typedef struct {
    longint              land;
    int                  bank;
    int                  col;
    logic [UOD_CW_W-1:0] data;
  } write_t;
  write_t writes              [$];

  // Codeword stream of the current row
  bit     checker_now = 0;
  bit     checker_test = 0;
  int     row_ops = 0;
  longint row_first_op = 0;
  bit     row_closed = 1;
  longint first_lb_cycle = -1;
  longint go_cycle = -1;
  int     m_rows = 0;
  int     m_reads = 0;
  longint m_row_cycles = 0;

  always @(posedge clk) begin
    logic [UOD_CW_W-1:0] expect_word;
    if (rst_n) begin
      // Reads see the array before this cycle's writes land
      if (bist_col_req) begin
        if (!owned || bist_col_bank != owned_bank)
          fail("column operation outside the granted bank");
        if (!arr_open[bist_col_bank]) fail("column operation on a closed bank");
        if (row_ops == 0) begin
          row_first_op = cycle;
          if (cycle < arr_act_cycle[bist_col_bank] + UOD_ARR_TRCD)
            fail($sformatf(
                 "first operation %0d cycles after the ACT", cycle - arr_act_cycle[bist_col_bank]));
        end
        if (row_ops >= ROW_OPS) fail("more than three elements in a row");
        if (bist_col_col != 6'(row_ops % UOD_NUM_COLS))
          fail($sformatf("operation %0d on codeword %0d", row_ops, bist_col_col));
        if (bist_col_rd != (row_ops >= UOD_NUM_COLS))
          fail($sformatf("operation %0d read flag", row_ops));
        if (bist_col_wr != (row_ops < 2 * UOD_NUM_COLS))
          fail($sformatf("operation %0d write flag", row_ops));
        if (bist_col_rd) begin
          m_reads++;
          arr_rd_data <= peek(bist_col_bank, arr_row[bist_col_bank], bist_col_col);
        end else begin
          arr_rd_data <= random_word();
        end
        if (bist_col_wr) begin
          write_t w;
          expect_word = background(checker_now, arr_row[bist_col_bank], bist_col_col);
          if (row_ops >= UOD_NUM_COLS) expect_word = ~expect_word;
          if (pattern_word(bist_col_pat) !== expect_word)
            fail($sformatf("operation %0d writes pattern %b", row_ops, bist_col_pat));
          w.land = cycle + WR_LAND;
          w.bank = bist_col_bank;
          w.col  = bist_col_col;
          w.data = pattern_word(bist_col_pat);
          writes.push_back(w);
        end
        row_ops++;
      end else begin
        arr_rd_data <= random_word();
        if (row_ops > 0 && row_ops < ROW_OPS) fail($sformatf("gap after operation %0d", row_ops));
      end

      while (writes.size() > 0 && writes[0].land == cycle) begin
        write_t w;
        w = writes.pop_front();
        if (!arr_open[w.bank]) fail("raw write lands on a closed bank");
        else mem[cell_key(w.bank, arr_row[w.bank], w.col)] = w.data;
      end

      // Lane B operations reach the array the cycle after their grant
      if (ref_lb_bist_gnt) begin
        if (first_lb_cycle < 0) first_lb_cycle = cycle;
        if (!owned || bist_lb_bank != owned_bank) fail("lane B operation outside the granted bank");
        if (bist_lb_op == UOD_AOP_ACT) begin
          if (arr_open[bist_lb_bank]) fail("ACT to an open bank");
          arr_open[bist_lb_bank] = 1;
          arr_row[bist_lb_bank] = bist_lb_prow;
          arr_act_cycle[bist_lb_bank] = cycle + 1;
          checker_now = checker_test;
          row_ops = 0;
          row_closed = 0;
          check_act(bist_lb_bank, bist_lb_prow);
        end else if (bist_lb_op == UOD_AOP_PRE) begin
          if (!arr_open[bist_lb_bank]) fail("PRE to a closed bank");
          if (row_ops != ROW_OPS) fail($sformatf("PRE after %0d operations", row_ops));
          if (cycle + 1 < arr_act_cycle[bist_lb_bank] + UOD_ARR_TRAS) fail("PRE before tRAS");
          foreach (writes[i])
          if (writes[i].bank == bist_lb_bank) fail("PRE before the last write lands");
          arr_open[bist_lb_bank] = 0;
          arr_pre_cycle[bist_lb_bank] = cycle + 1;
          m_rows++;
          m_row_cycles += cycle + 1 - arr_act_cycle[bist_lb_bank];
          row_ops = 0;
          row_closed = 1;
        end else begin
          fail($sformatf("lane B operation %0d", bist_lb_op));
        end
      end

      if (bist_bank_rel && owned && !arr_open[owned_bank] && arr_pre_cycle[owned_bank] > owned_cycle) begin
        if (cycle + 1 < arr_pre_cycle[owned_bank] + UOD_ARR_TRP)
          fail($sformatf("bank released %0d cycles after its PRE", cycle - arr_pre_cycle[owned_bank]
               ));
      end
      if (bist_bank_rel && owned && arr_open[owned_bank]) fail("bank released with its row open");
      if ((bist_bank_req || bist_lb_req || bist_map_req) && cycle < go_cycle + UOD_BIST_DRAIN)
        fail("march request inside the drain");
    end
  end

  // ==========================================================================
  // Expected walk
  // ==========================================================================

  item_t expect_items[$];
  int    expect_pos = 0;
  int    expect_skip = 0;
  int    rows_per_bank = 4;
  bit    abort_seen = 0;
  longint abort_cycle = -1;

  function automatic int popcount8(input logic [7:0] v);
    int n = 0;
    for (int i = 0; i < 8; i++) n += v[i];
    return n;
  endfunction

  function automatic logic [7:0] free_mask(input int bank);
    logic [7:0] m;
    for (int i = 0; i < UOD_NUM_HARD; i++) m[i] = !hard_valid[bank][i];
    return m;
  endfunction

  // Rows in walk order, with the skips of lost banks, lookups not served and
  // the bank that becomes lost during one of its rows
  task automatic build_expected();
    item_t it;
    expect_items.delete();
    expect_pos  = 0;
    expect_skip = 0;
    for (int b = 0; b < UOD_NUM_BANKS; b++) begin
      logic [7:0] free;
      bit         stop;
      free = free_mask(b);
      stop = 0;
      if (lost[b]) begin
        it = '{
            test: 0,
            bank: b,
            prow: '0,
            row: 0,
            spare: 0,
            skipped: rows_per_bank + popcount8(free)
        };
        expect_items.push_back(it);
        continue;
      end
      for (int r = 0; r < rows_per_bank && !stop; r++) begin
        if (unserved.exists(row_key(b, r))) begin
          it = '{
              test: 0,
              bank: b,
              prow: '0,
              row: r,
              spare: 0,
              skipped: rows_per_bank - r + popcount8(free)
          };
          expect_items.push_back(it);
          stop = 1;
        end else begin
          it = '{test: 1, bank: b, prow: map_row(b, r), row: r, spare: 0, skipped: 0};
          expect_items.push_back(it);
          if (b == lost_trigger_bank && r == lost_trigger_row) begin
            it = '{
                test: 0,
                bank: b,
                prow: '0,
                row: r + 1,
                spare: 0,
                skipped: rows_per_bank - r - 1 + popcount8(free)
            };
            expect_items.push_back(it);
            stop = 1;
          end
        end
      end
      if (stop) continue;
      for (int i = 0; i < UOD_NUM_HARD; i++) begin
        if (free[i]) begin
          it = '{test: 1, bank: b, prow: SPARE_BASE | 18'(i), row: 0, spare: 1, skipped: 0};
          expect_items.push_back(it);
        end
      end
    end
  endtask

  // Tested rows in the order of their ACTs
  item_t tested[$];

  task automatic check_act(input int bank, input logic [UOD_PROW_W-1:0] prow);
    while (expect_pos < expect_items.size() && !expect_items[expect_pos].test) begin
      expect_skip += expect_items[expect_pos].skipped;
      expect_pos++;
    end
    if (expect_pos >= expect_items.size()) begin
      fail($sformatf("ACT of bank %0d row %h after the last expected row", bank, prow));
      return;
    end
    if (expect_items[expect_pos].bank != bank || expect_items[expect_pos].prow != prow)
      fail($sformatf(
           "ACT of bank %0d row %h, expected bank %0d row %h",
           bank,
           prow,
           expect_items[expect_pos].bank,
           expect_items[expect_pos].prow
           ));
    if (abort_seen && owned_cycle > abort_cycle) fail("row opened after an abort");
    tested.push_back(expect_items[expect_pos]);
    if (bank == lost_trigger_bank && expect_items[expect_pos].row == lost_trigger_row &&
        !expect_items[expect_pos].spare) begin
      lost[bank] = 1;
      table_version++;
    end
    expect_pos++;
  endtask

  // ==========================================================================
  // Status timing
  // ==========================================================================

  bit go_d1 = 0;
  bit abort_go_d1 = 0;
  bit end_d1 = 0;
  bit end_d2 = 0;
  bit refused_d1 = 0;
  bit idle_d1 = 0;
  bit end_req_d1 = 0;
  logic [7:0] stat_before = '0;
  longint end_cycle = -1;

  always @(posedge clk) begin
    if (!rst_n) begin
      go_d1 <= 0;
      end_d1 <= 0;
      end_d2 <= 0;
      refused_d1 <= 0;
    end else begin
      go_d1 <= cmd_bist_go;
      abort_go_d1 <= cmd_bist_go && reg_bist_abort;
      end_d1 <= bist_end;
      end_d2 <= end_d1;
      refused_d1 <= cmd_bist_refused;
      idle_d1 <= ref_bist_idle;
      end_req_d1 <= bist_end_req;
      if (cmd_bist_refused) stat_before <= bist_stat;
      if (go_d1) begin
        if (!bist_active) fail("not active the cycle after go");
        if (bist_stat != {3'b000, abort_go_d1, 4'b0001})
          fail($sformatf("status %h the cycle after go", bist_stat));
        if (bist_fail_cnt != 0 || bist_skip_cnt != 0 || bist_rpr_cnt != 0 || bist_unrpr_cnt != 0 ||
            bist_spfail_cnt != 0 || bist_entry != 0)
          fail("counts or entry not cleared by go");
      end
      if (refused_d1) begin
        if (bist_stat != (stat_before | 8'h20))
          fail($sformatf("status %h after a refusal", bist_stat));
      end
      if (bist_end) begin
        end_cycle <= cycle;
        if (!idle_d1 || !end_req_d1) fail("end without idle and end request");
      end
      if (end_d1) begin
        if (!bist_active || !bist_end_req)
          fail("period or end request dropped in the end's next cycle");
        if (bist_stat[UOD_BIST_STAT_RUN] || bist_stat[UOD_BIST_STAT_RPR] || !bist_stat[UOD_BIST_STAT_DONE])
          fail($sformatf("status %h the cycle after the end", bist_stat));
      end
      if (end_d2 && (bist_active || bist_end_req))
        fail("period still active two cycles after the end");
      if (reg_bist_abort && !abort_seen && (bist_active || cmd_bist_go)) begin
        abort_seen  <= 1;
        abort_cycle <= cycle;
      end
    end
  end

  // ==========================================================================
  // Test steps
  // ==========================================================================

  task automatic do_reset();
    rst_n = 1'b0;
    tick(3);
    rst_n = 1'b1;
    tick(2);
  endtask

  task automatic setup_banks(input int lost_banks, input int holes);
    for (int b = 0; b < UOD_NUM_BANKS; b++) begin
      lost[b] = 0;
      for (int i = 0; i < UOD_NUM_HARD; i++) begin
        hard_valid[b][i] = 0;
        hard_row[b][i]   = 0;
      end
      for (int j = 0; j < UOD_NUM_SOFT; j++) begin
        soft_valid[b][j] = 0;
        soft_row[b][j]   = 0;
      end
    end
    unserved.delete();
    stuck_mask.delete();
    stuck_value.delete();
    stuck_row.delete();
    lost_trigger_bank = -1;
    lost_trigger_row  = -1;
    // Repaired rows and spares in use
    repeat (holes) begin
      int b;
      int i;
      b = $urandom_range(0, UOD_NUM_BANKS - 1);
      i = $urandom_range(0, UOD_NUM_HARD - 1);
      hard_valid[b][i] = 1;
      hard_row[b][i] = $urandom_range(0, rows_per_bank - 1);
    end
    repeat (holes / 2) begin
      int b;
      int j;
      b = $urandom_range(0, UOD_NUM_BANKS - 1);
      j = $urandom_range(0, UOD_NUM_SOFT - 1);
      soft_valid[b][j] = 1;
      soft_row[b][j] = $urandom_range(0, rows_per_bank - 1);
    end
    repeat (lost_banks) lost[$urandom_range(1, UOD_NUM_BANKS-1)] = 1;
    table_version++;
  endtask

  // Stuck cells on a number of logical rows, through their mapping, and
  // on free spares
  task automatic add_faults(input int rows, input int spares);
    repeat (rows) begin
      int b;
      int r;
      b = $urandom_range(0, UOD_NUM_BANKS - 1);
      r = $urandom_range(0, rows_per_bank - 1);
      add_stuck(b, map_row(b, r));
    end
    repeat (spares) begin
      int b;
      int i;
      b = $urandom_range(0, UOD_NUM_BANKS - 1);
      i = $urandom_range(0, UOD_NUM_HARD - 1);
      if (!hard_valid[b][i]) add_stuck(b, SPARE_BASE | 18'(i));
    end
  endtask

  // Expected walk and bookkeeping of a test with the given BIST_CTL
  task automatic expect_test(input bit board, input int k);
    rows_per_bank  = 1 << k;
    checker_test   = board;
    abort_seen     = 0;
    abort_cycle    = -1;
    first_lb_cycle = -1;
    repairs.delete();
    tested.delete();
    build_expected();
  endtask

  task automatic set_ctl(input bit repair, input bit board, input int k);
    reg_bist_repair  = repair;
    reg_bist_checker = board;
    reg_bist_limit   = 1'b1;
    reg_bist_k       = 5'(k);
  endtask

  // BIST_CTL written in the cycle of the start write, which shows at the
  // unit in the cycle before the go
  task automatic start_test(input bit repair, input bit board, input int k);
    @(negedge clk);
    set_ctl(repair, board, k);
    expect_test(board, k);
    @(negedge clk);
    go_cycle = cycle;
    cmd_bist_go = 1'b1;
    @(negedge clk);
    cmd_bist_go      = 1'b0;
    // BIST_CTL changes after the go apply to the next test only
    reg_bist_checker = ~board;
    reg_bist_k       = 5'd1;
  endtask

  task automatic wait_end();
    int waited = 0;
    while (!bist_end) begin
      @(negedge clk);
      waited++;
      if (waited > TEST_LIMIT) $fatal(1, "test did not end at cycle %0d", cycle);
    end
    tick(3);
  endtask

  // Fail list, counts and good spares from the rows the march opened
  task automatic check_results(input bit repaired, input bit aborted);
    entry_t expect_list[$];
    int fails = 0;
    int spare_fails = 0;
    int skips = 0;
    int rpr = 0;
    int unrpr = 0;
    bit any_fail = 0;
    logic [7:0] good[UOD_NUM_BANKS];
    logic [7:0] expect_stat;

    for (int b = 0; b < UOD_NUM_BANKS; b++) good[b] = '0;
    foreach (tested[t]) begin
      bit f;
      f = stuck_row.exists(prow_key(tested[t].bank, tested[t].prow));
      any_fail |= f;
      if (tested[t].spare) begin
        if (f) spare_fails++;
        else good[tested[t].bank][tested[t].prow[2:0]] = 1'b1;
      end else if (f) begin
        fails++;
        if (expect_list.size() < LIST_SIZE)
          expect_list.push_back('{tested[t].bank, tested[t].row, UOD_BIST_E_FAILING, 3'd0});
      end
    end
    if (!aborted) begin
      while (expect_pos < expect_items.size()) begin
        if (expect_items[expect_pos].test)
          fail($sformatf(
               "row bank %0d prow %h never tested",
               expect_items[expect_pos].bank,
               expect_items[expect_pos].prow
               ));
        expect_skip += expect_items[expect_pos].skipped;
        expect_pos++;
      end
      skips = expect_skip;
    end else begin
      skips = expect_skip;
      if (first_lb_cycle >= 0 && owned) fail("bank still held after the end");
    end

    if (repaired) begin
      if (repairs.size() != expect_list.size())
        fail($sformatf("%0d repairs for %0d listed rows", repairs.size(), expect_list.size()));
    end else if (repairs.size() != 0) begin
      fail("repairs made without the repair bit or after an abort");
    end
    foreach (repairs[i]) begin
      if (i >= expect_list.size()) break;
      if (repairs[i].bank != expect_list[i].bank || repairs[i].row != expect_list[i].row)
        fail($sformatf(
             "repair %0d of bank %0d row %0d, expected bank %0d row %0d",
             i,
             repairs[i].bank,
             repairs[i].row,
             expect_list[i].bank,
             expect_list[i].row
             ));
      if (repairs[i].good != good[repairs[i].bank])
        fail($sformatf(
             "repair %0d good spares %b, expected %b", i, repairs[i].good, good[repairs[i].bank]));
      case (repairs[i].result)
        UOD_BRPR_DONE: begin
          expect_list[i].state = UOD_BIST_E_REPAIRED;
          expect_list[i].hard  = repairs[i].entry;
          rpr++;
        end
        UOD_BRPR_NONE: begin
          expect_list[i].state = UOD_BIST_E_NOSPARE;
          unrpr++;
        end
        UOD_BRPR_LOST: begin
          expect_list[i].state = UOD_BIST_E_LOST;
          unrpr++;
        end
        default: begin
          expect_list[i].state = UOD_BIST_E_SOFT;
          unrpr++;
        end
      endcase
    end

    for (int i = 0; i < LIST_SIZE; i++) begin
      logic [31:0] want;
      want = '0;
      if (i < expect_list.size()) begin
        want[UOD_BIST_F_ROW+:UOD_ROW_W]    = UOD_ROW_W'(expect_list[i].row);
        want[UOD_BIST_F_BANK+:UOD_BANK_W]  = UOD_BANK_W'(expect_list[i].bank);
        want[UOD_BIST_F_STATE+:3]          = expect_list[i].state;
        want[UOD_BIST_F_ENTRY+:UOD_HARD_W] = expect_list[i].hard;
      end
      reg_bist_idx = 4'(i);
      #1;
      if (bist_entry !== want)
        fail($sformatf("entry %0d reads %h, expected %h", i, bist_entry, want));
    end
    reg_bist_idx = '0;

    if (bist_fail_cnt != 16'(fails))
      fail($sformatf("BIST_FAIL %0d, expected %0d", bist_fail_cnt, fails));
    if (bist_spfail_cnt != 8'(spare_fails))
      fail($sformatf("BIST_SPFAIL %0d, expected %0d", bist_spfail_cnt, spare_fails));
    if (bist_skip_cnt != 24'(skips))
      fail($sformatf("BIST_SKIP %0d, expected %0d", bist_skip_cnt, skips));
    if (bist_rpr_cnt != 5'(rpr) || bist_unrpr_cnt != 5'(unrpr))
      fail($sformatf(
           "BIST_RPR %0d and BIST_UNRPR %0d, expected %0d and %0d",
           bist_rpr_cnt,
           bist_unrpr_cnt,
           rpr,
           unrpr
           ));
    expect_stat = '0;
    expect_stat[UOD_BIST_STAT_DONE] = 1'b1;
    expect_stat[UOD_BIST_STAT_FAIL] = any_fail;
    expect_stat[UOD_BIST_STAT_ABORT] = aborted;
    expect_stat[UOD_BIST_STAT_OVF] = (fails > LIST_SIZE);
    if (bist_stat != expect_stat) fail($sformatf("status %h, expected %h", bist_stat, expect_stat));
    $display(
        "test: %0d rows tested, %0d failing rows, %0d failing spares, %0d skipped, %0d repairs",
        tested.size(), fails, spare_fails, skips, repairs.size());
  endtask

  // Every tested row holds the inverse of its background, but for stuck cells
  task automatic check_array();
    int checked = 0;
    foreach (tested[t]) begin
      for (int c = 0; c < UOD_NUM_COLS; c++) begin
        longint key;
        logic [UOD_CW_W-1:0] want;
        key  = cell_key(tested[t].bank, tested[t].prow, c);
        want = ~background(checker_now, tested[t].prow, c);
        if (!mem.exists(key) || mem[key] !== want) begin
          fail($sformatf(
               "bank %0d row %h codeword %0d not left inverted", tested[t].bank, tested[t].prow, c
               ));
          return;
        end
        checked++;
      end
    end
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  // Plain background, grants at once, no repair: also measures the cycles
  // of a row from grant to grant
  task automatic test_plain();
    longint start;
    real per_row;
    bank_max = 0;
    lb_max = 0;
    map_max = 2;
    refresh_odds = 0;
    setup_banks(0, 6);
    add_faults(6, 3);
    start_test(0, 0, 2);
    start = cycle;
    wait_end();
    check_results(0, 0);
    check_array();
    per_row = real'(end_cycle - start) / real'(tested.size());
    $display("plain: %0d rows in %0d cycles, %0.1f cycles a row, %0.1f from ACT to PRE",
             tested.size(), end_cycle - start, per_row, real'(m_row_cycles) / real'(m_rows));
    if (per_row > 256.0) fail($sformatf("%0.1f cycles a row, above 256", per_row));
  endtask

  // Checkerboard, random waits, lost banks, a lookup not served, a bank lost
  // during a row, more failing rows than the list holds, and repairs
  task automatic test_repair();
    bank_max = 6;
    lb_max = 3;
    map_max = 5;
    refresh_odds = 20;
    setup_banks(2, 14);
    add_faults(24, 4);
    begin
      int b;
      b = $urandom_range(1, UOD_NUM_BANKS - 1);
      while (lost[b]) b = $urandom_range(1, UOD_NUM_BANKS - 1);
      unserved[row_key(b, $urandom_range(1, 7))] = 1;
      b = $urandom_range(1, UOD_NUM_BANKS - 1);
      while (lost[b] || b == 0) b = $urandom_range(1, UOD_NUM_BANKS - 1);
      lost_trigger_bank = b;
      lost_trigger_row  = $urandom_range(0, 6);
    end
    start_test(1, 1, 3);
    wait_end();
    check_results(1, 0);
    check_array();
  endtask

  // Abort during the march
  task automatic test_abort_march();
    int rows;
    bank_max = 3;
    lb_max = 2;
    map_max = 3;
    refresh_odds = 10;
    setup_banks(0, 8);
    add_faults(10, 2);
    start_test(1, 1, 2);
    rows = $urandom_range(3, 40);
    while (m_rows_now() < rows) @(negedge clk);
    tick($urandom_range(0, 250));
    reg_bist_abort = 1'b1;
    @(negedge clk);
    reg_bist_abort = 1'b0;
    wait_end();
    if (end_cycle - abort_cycle > 2 * 256 + 100) fail("end too long after the abort");
    check_results(0, 1);
    check_array();
  endtask

  function automatic int m_rows_now();
    return tested.size();
  endfunction

  // ==========================================================================
  // Abort or lost bank while a bank request waits for its grant
  // ==========================================================================

  // Position in expect_items of the tested row with the given rank
  function automatic int tested_item(input int rank);
    int seen = 0;
    foreach (expect_items[i]) begin
      if (expect_items[i].test) begin
        if (seen == rank) return i;
        seen++;
      end
    end
    return -1;
  endfunction

  // A rank above 0 whose row is a logical row or a free spare, as asked
  function automatic int pick_rank(input bit spare, input int most);
    for (int tries = 0; tries < 200; tries++) begin
      int rank;
      int i;
      rank = $urandom_range(1, most);
      i = tested_item(rank);
      if (i >= 0 && expect_items[i].spare == spare) return rank;
    end
    return -1;
  endfunction

  function automatic bit walker_at(input item_t it);
    if (dut.walk_bank != UOD_BANK_W'(it.bank) || dut.walk_spare != it.spare) return 0;
    return it.spare ? dut.walk_prow == it.prow : dut.walk_row == UOD_ROW_W'(it.row);
  endfunction

  // The rows of a bank lost at the grant of one of them become one skip
  // of the rest of the bank. The setup has no lost bank, so every later
  // item of the bank is a tested row.
  task automatic lose_from(input int first);
    item_t it;
    int n = 0;
    it = expect_items[first];
    while (first < expect_items.size() && expect_items[first].bank == it.bank) begin
      expect_items.delete(first);
      n++;
    end
    it.test    = 0;
    it.skipped = n;
    expect_items.insert(first, it);
  endtask

  // The grant of the row with the given rank is held off. event_delay
  // cycles after the request the abort is written, or the bank becomes lost,
  // and grant_delay cycles after that the grant is given. A grant in the
  // abort's own cycle still takes the bank for the row, so the row is tested,
  // and one in the next cycle is released untested. From the second cycle
  // after the abort the request must be gone, so a later grant is never
  // given. A negative rank picks a logical row or a spare, by spare_row, once
  // the walk of the new setup is known.
  task automatic test_held_grant(input int rank, input bit spare_row, input int event_delay,
                                 input int grant_delay, input bit lose);
    item_t held;
    int index;
    int waited;
    int released;
    longint request_cycle;
    longint grant_cycle;
    longint event_cycle;
    bit untested;
    bit withdrawn;
    bit busy_seen;

    bank_max = 0;
    lb_max = $urandom_range(0, 2);
    map_max = 3;
    refresh_odds = 0;
    setup_banks(0, 6);
    add_faults(4, 2);
    gnt_hold = (rank == 0);
    start_test(1, 1, 1);

    if (rank < 0) rank = pick_rank(spare_row, 24);
    index = tested_item(rank);
    if (index < 0) begin
      fail($sformatf("no tested row of rank %0d", rank));
      gnt_hold = 0;
      wait_end();
      return;
    end
    held = expect_items[index];
    add_stuck(held.bank, held.prow);
    untested = lose || grant_delay > 0;
    withdrawn = !lose && grant_delay > 1;

    // Request of the held row
    waited = 0;
    while (tested.size() < rank) begin
      @(negedge clk);
      waited++;
      if (waited > TEST_LIMIT) $fatal(1, "row %0d never opened", rank - 1);
    end
    gnt_hold = 1;
    while (!(bist_bank_req && !owned)) begin
      @(negedge clk);
      waited++;
      if (waited > TEST_LIMIT) $fatal(1, "no bank request for row %0d", rank);
    end
    request_cycle = cycle;
    if (bist_bank_sel != UOD_BANK_W'(held.bank) || !walker_at(held))
      fail($sformatf(
           "request for bank %0d at walker bank %0d, expected bank %0d prow %h",
           bist_bank_sel,
           dut.walk_bank,
           held.bank,
           held.prow
           ));

    tick(event_delay);
    event_cycle = cycle;
    if (lose) begin
      lost[held.bank] = 1;
      table_version++;
      lose_from(index);
    end else begin
      reg_bist_abort = 1'b1;
    end

    // Abort with the grant held to the end: the request goes within one
    // cycle, and nothing reaches the array
    if (withdrawn) begin
      @(negedge clk);
      reg_bist_abort = 1'b0;
      @(negedge clk);
      waited = 0;
      busy_seen = 0;
      while (!bist_end) begin
        if (!busy_seen && (bist_bank_req || bist_bank_rel || bist_lb_req || bist_col_req)) begin
          busy_seen = 1;
          fail($sformatf(
               "request %0b, release %0b, lane B %0b or column %0b %0d cycles after the abort",
               bist_bank_req,
               bist_bank_rel,
               bist_lb_req,
               bist_col_req,
               cycle - event_cycle
               ));
        end
        @(negedge clk);
        waited++;
        if (waited > TEST_LIMIT) $fatal(1, "no end after the withdrawn request");
      end
      gnt_hold = 0;
      wait_end();
      if (owned) fail("bank held after the end");
      if (tested.size() != rank)
        fail($sformatf("%0d rows tested, expected %0d", tested.size(), rank));
      if (dut.walk_valid) fail("walker still valid after the abort");
      if (!walker_at(held)) fail("walker moved past the withdrawn row");
      if (end_cycle - abort_cycle > 2 * 256 + 100) fail("end too long after the abort");
      check_results(0, 1);
      check_array();
      $display(
          "held grant: rank %0d bank %0d %s %h, abort %0d cycles on, withdrawn, %0d to the end",
          rank, held.bank, held.spare ? "spare" : "row", held.spare ? held.prow : 18'(held.row),
          event_delay, end_cycle - abort_cycle);
      return;
    end

    if (grant_delay > 0) begin
      @(negedge clk);
      reg_bist_abort = 1'b0;
      tick(grant_delay - 1);
    end
    gnt_hold = 0;
    #1;
    if (!ref_bist_gnt) fail("bank not granted once the hold ends");
    grant_cycle = cycle;

    // From the grant to the end or the next grant
    released = 0;
    waited = 0;
    busy_seen = 0;
    while (!bist_end && !(released > 0 && ref_bist_gnt)) begin
      if (untested && !busy_seen && (bist_lb_req || bist_col_req)) begin
        busy_seen = 1;
        fail($sformatf(
             "lane B or column operation %0d cycles after an untested grant", cycle - grant_cycle));
      end
      if (bist_bank_rel) released++;
      @(negedge clk);
      reg_bist_abort = 1'b0;
      waited++;
      if (waited > TEST_LIMIT) $fatal(1, "no end after the held grant");
    end
    if (released != 1) fail($sformatf("%0d bank releases after the held grant", released));
    if (lose && !bist_end && bist_bank_sel == UOD_BANK_W'(held.bank))
      fail($sformatf("lost bank %0d requested again", held.bank));
    wait_end();
    if (owned) fail("bank still held after the end");

    if (lose) begin
      if (tested.size() <= rank ||
          tested[rank].bank == held.bank && tested[rank].prow == held.prow &&
          tested[rank].spare == held.spare)
        fail("row of the lost bank tested, or the march stopped at it");
      check_results(1, 0);
    end else begin
      if (tested.size() != rank + !untested)
        fail($sformatf("%0d rows tested, expected %0d", tested.size(), rank + !untested));
      if (dut.walk_valid) fail("walker still valid after the abort");
      if (untested && !walker_at(held)) fail("walker moved past the untested row");
      if (end_cycle - abort_cycle > 2 * 256 + 100) fail("end too long after the abort");
      check_results(0, 1);
    end
    check_array();
    $display("held grant: rank %0d bank %0d %s %h, %s %0d and grant %0d cycles on, %0d to the end",
             rank, held.bank, held.spare ? "spare" : "row", held.spare ? held.prow : 18'(held.row),
             lose ? "lost" : "abort", event_delay, grant_delay, end_cycle - request_cycle);
  endtask

  task automatic test_abort_grant();
    for (int a = 0; a < 4; a++) begin
      for (int g = 0; g < 5; g++) begin
        test_held_grant((a == 0 && g == 1 || a == 1 && g == 3) ? 0 : $urandom_range(1, 24), 0, a, g,
                        0);
      end
    end
    test_held_grant(-1, 0, 0, 1, 1);
    test_held_grant(-1, 1, 2, 0, 1);
    test_held_grant(-1, 0, 1, 3, 1);
    test_held_grant(-1, 1, 3, 2, 1);
  endtask

  // Abort during the repairs
  task automatic test_abort_repair();
    bank_max = 2;
    lb_max = 1;
    map_max = 2;
    rpr_max = 40;
    refresh_odds = 0;
    setup_banks(0, 4);
    add_faults(20, 0);
    start_test(1, 0, 1);
    while (repairs.size() < 3) begin
      @(negedge clk);
      if (bist_end) break;
    end
    reg_bist_abort = 1'b1;
    @(negedge clk);
    reg_bist_abort = 1'b0;
    wait_end();
    rpr_max = 12;
    if (repairs.size() != 3)
      fail($sformatf("%0d repairs after an abort at the third", repairs.size()));
    check_abort_repair();
  endtask

  // The first three entries end by the model's result, the rest stay failing
  task automatic check_abort_repair();
    for (int i = 0; i < 5; i++) begin
      reg_bist_idx = 4'(i);
      #1;
      if (i < 3 && bist_entry[UOD_BIST_F_STATE+:3] == UOD_BIST_E_FAILING)
        fail($sformatf("entry %0d not repaired before the abort", i));
      if (i >= 3 && bist_entry[UOD_BIST_F_STATE+:3] != UOD_BIST_E_FAILING &&
          bist_entry[UOD_BIST_F_STATE+:3] != UOD_BIST_E_EMPTY)
        fail($sformatf("entry %0d changed after the abort", i));
    end
    reg_bist_idx = '0;
    if (!bist_stat[UOD_BIST_STAT_ABORT]) fail("aborted bit clear after an abort in the repairs");
    if (bist_rpr_cnt + bist_unrpr_cnt != 3) fail("repair counts after an abort");
  endtask

  // Refusal, clear during and after the period, abort outside the period
  task automatic test_clear();
    logic [15:0] fails;
    bank_max = 0;
    lb_max   = 0;
    setup_banks(1, 2);
    add_faults(5, 1);
    @(negedge clk);
    cmd_bist_refused = 1'b1;
    @(negedge clk);
    cmd_bist_refused = 1'b0;
    tick(2);
    start_test(0, 0, 1);
    for (int w = 0; w < 60000 && bist_fail_cnt == 0 && !bist_end; w++) @(negedge clk);
    fails = bist_fail_cnt;
    reg_bist_clear = 1'b1;
    @(negedge clk);
    reg_bist_clear = 1'b0;
    tick(1);
    if (bist_fail_cnt != fails || !bist_stat[UOD_BIST_STAT_RUN])
      fail("clear during the period applied");
    wait_end();
    check_results(0, 0);
    reg_bist_abort = 1'b1;
    @(negedge clk);
    reg_bist_abort = 1'b0;
    tick(2);
    if (bist_stat[UOD_BIST_STAT_ABORT]) fail("abort outside the period taken");
    reg_bist_clear = 1'b1;
    @(negedge clk);
    reg_bist_clear = 1'b0;
    tick(1);
    if (bist_stat != 8'h00 || bist_fail_cnt != 0 || bist_skip_cnt != 0 || bist_spfail_cnt != 0 ||
        bist_entry != 0)
      fail($sformatf("clear left status %h or counts", bist_stat));
  endtask

  // Reset in the middle of a row
  task automatic test_reset();
    bank_max = 0;
    lb_max   = 0;
    setup_banks(0, 0);
    add_faults(4, 0);
    start_test(1, 1, 2);
    tick($urandom_range(100, 3000));
    rst_n = 1'b0;
    #1;
    if (bist_active || bist_lb_req || bist_col_req || bist_bank_req || bist_map_req || bist_stat != 0 ||
        bist_fail_cnt != 0 || bist_end_req)
      fail("outputs not cleared by reset");
    foreach (arr_open[b]) arr_open[b] = 0;
    writes.delete();
    row_ops = 0;
    tick(2);
    rst_n = 1'b1;
    tick(2);
  endtask

  // ==========================================================================
  // Last tested row and the start of the repairs
  // ==========================================================================

  // Every hard entry in use on rows outside the test, except the last bank's
  // entries from first_free up, so the walk is short and ends in bank 31
  task automatic fill_spares(input int first_free);
    setup_banks(0, 0);
    for (int b = 0; b < UOD_NUM_BANKS; b++) begin
      for (int i = 0; i < UOD_NUM_HARD; i++) begin
        if (b != UOD_NUM_BANKS - 1 || i < first_free) begin
          hard_valid[b][i] = 1;
          hard_row[b][i]   = 100 + i;
        end
      end
    end
    table_version++;
  endtask

  task automatic check_entry(input int index, input int bank, input int row,
                             input logic [2:0] state, input logic [2:0] hard);
    logic [31:0] want;
    want                               = '0;
    want[UOD_BIST_F_ROW+:UOD_ROW_W]    = UOD_ROW_W'(row);
    want[UOD_BIST_F_BANK+:UOD_BANK_W]  = UOD_BANK_W'(bank);
    want[UOD_BIST_F_STATE+:3]          = state;
    want[UOD_BIST_F_ENTRY+:UOD_HARD_W] = hard;
    reg_bist_idx                       = 4'(index);
    #1;
    if (bist_entry !== want)
      fail($sformatf("entry %0d reads %h, expected %h", index, bist_entry, want));
    reg_bist_idx = '0;
  endtask

  task automatic check_repair_counts(input int rpr, input int unrpr, input int spare_fails);
    if (bist_rpr_cnt != 5'(rpr) || bist_unrpr_cnt != 5'(unrpr) || bist_spfail_cnt != 8'(spare_fails))
      fail($sformatf(
           "BIST_RPR %0d, BIST_UNRPR %0d and BIST_SPFAIL %0d, expected %0d, %0d and %0d",
           bist_rpr_cnt,
           bist_unrpr_cnt,
           bist_spfail_cnt,
           rpr,
           unrpr,
           spare_fails
           ));
  endtask

  // The result of the walk's last row must reach the list and the good
  // spares before the first repair reads them
  task automatic test_last_row();
    int last;
    last = UOD_NUM_BANKS - 1;
    bank_max = 0;
    lb_max = 0;
    map_max = 2;
    refresh_odds = 0;

    // Last logical row of a bank with no free spare, the only failing row
    fill_spares(UOD_NUM_HARD);
    add_stuck(last, map_row(last, 1));
    start_test(1, 0, 1);
    wait_end();
    check_results(1, 0);
    check_entry(0, last, 1, UOD_BIST_E_NOSPARE, 3'd0);
    check_repair_counts(0, 1, 0);

    // Passing free spare 7 last, needed by the repair of row 0
    fill_spares(UOD_NUM_HARD - 1);
    add_stuck(last, map_row(last, 0));
    start_test(1, 0, 1);
    wait_end();
    check_results(1, 0);
    check_entry(0, last, 0, UOD_BIST_E_REPAIRED, 3'(UOD_NUM_HARD - 1));
    check_repair_counts(1, 0, 0);

    // Failing free spare 7 last
    fill_spares(UOD_NUM_HARD - 1);
    add_stuck(last, map_row(last, 0));
    add_stuck(last, SPARE_BASE | 18'(UOD_NUM_HARD - 1));
    start_test(1, 0, 1);
    wait_end();
    check_results(1, 0);
    check_entry(0, last, 0, UOD_BIST_E_NOSPARE, 3'd0);
    check_repair_counts(0, 1, 1);
    check_array();
  endtask

  // ==========================================================================
  // Writes around the start
  // ==========================================================================

  // BIST_CMD start written in cycle t, which reaches the unit as the go in
  // t+2. A BIST_CTL write in cycle w shows at the unit in w+1, and so does an
  // abort written in w. The register block drops the abort of a write that
  // also starts (0x03), so an abort at offset 0 makes no pulse. An offset
  // below -1 means no such write.
  task automatic start_around(input bit repair, input bit board, input int k, input int ctl_at,
                              input int abort_at);
    for (int c = 0; c <= 4; c++) begin
      @(negedge clk);
      if (c == ctl_at + 1) set_ctl(repair, board, k);
      cmd_bist_go = (c == 2);
      if (c == 2) go_cycle = cycle;
      reg_bist_abort = (abort_at != 0) && (c == abort_at + 1);
    end
    @(negedge clk);
    cmd_bist_go = 1'b0;
    reg_bist_abort = 1'b0;
  endtask

  // Abort written 1 to 3 cycles after the start stops the test before its
  // first row. One written before the start, or with it, is ignored.
  task automatic test_abort_start();
    bank_max = 0;
    lb_max = 0;
    map_max = 2;
    refresh_odds = 0;
    for (int d = -1; d <= 3; d++) begin
      fill_spares(UOD_NUM_HARD);
      add_stuck(3, map_row(3, 0));
      add_stuck(20, map_row(20, 1));
      @(negedge clk);
      set_ctl(1, 0, 1);
      expect_test(0, 1);
      start_around(1, 0, 1, -9, d);
      wait_end();
      if (d <= 0) begin
        check_results(1, 0);
        check_array();
      end else begin
        if (tested.size() != 0)
          fail($sformatf(
               "%0d rows tested after an abort written %0d cycles after the start", tested.size(), d
               ));
        if (end_cycle - go_cycle > UOD_BIST_DRAIN + idle_max + 8)
          fail($sformatf("end %0d cycles after the go", end_cycle - go_cycle));
        check_results(0, 1);
      end
      $display("abort written at start offset %0d: %0d rows tested, status %h", d, tested.size(),
               bist_stat);
    end
  endtask

  // BIST_CTL written 1 cycle before the start to 2 cycles after it. Writes
  // up to the start's own cycle apply to this test, later ones to the next.
  task automatic test_ctl_start();
    bank_max = 0;
    lb_max = 0;
    map_max = 2;
    refresh_odds = 0;
    for (int w = -1; w <= 2; w++) begin
      bit late;
      late = (w > 0);
      fill_spares(UOD_NUM_HARD);
      add_stuck(5, map_row(5, 0));
      @(negedge clk);
      set_ctl(0, 0, 0);
      if (late) expect_test(0, 0);
      else expect_test(1, 1);
      start_around(1, 1, 1, w, -9);
      wait_end();
      check_results(!late, 0);
      check_array();
      $display("BIST_CTL written at start offset %0d: %0d rows tested, %0d repairs", w,
               tested.size(), repairs.size());
    end
  endtask

  initial begin
    string test_name;
    if (!$value$plusargs("UOD_TEST=%s", test_name)) test_name = "bist_unit";
    do_reset();
    if (bist_active || bist_stat != 0 || bist_end_req) fail("outputs not idle after reset");

    test_plain();
    test_repair();
    test_abort_march();
    test_abort_grant();
    test_abort_repair();
    test_last_row();
    test_abort_start();
    test_ctl_start();
    test_clear();
    test_reset();
    test_plain();

    tick(5);
    $display("%s: %0d lookups, %0d rows closed, %0d reads", test_name, m_lookups, m_rows, m_reads);
    if (errors != 0) $fatal(1, "TEST FAILED: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
