// ============================================================================
// uod_array_model.sv : sparse cell array with counters and adjacency
// ============================================================================

`timescale 1ns / 1ps

module uod_array_model (
    input  logic         clk,
    input  logic         rst_n,

    input  logic         arr_a_valid,
    input  logic [  2:0] arr_a_op,
    input  logic [  4:0] arr_a_bank,
    input  logic [ 17:0] arr_a_prow,
    output logic [ 11:0] arr_a_cnt_rdata,
    input  logic         arr_a_cnt_wvalid,
    input  logic [  4:0] arr_a_cnt_wbank,
    input  logic [ 11:0] arr_a_cnt_wdata,

    input  logic         arr_b_valid,
    input  logic [  2:0] arr_b_op,
    input  logic [  4:0] arr_b_bank,
    input  logic [ 17:0] arr_b_prow,
    output logic [ 11:0] arr_b_cnt_rdata,
    input  logic         arr_b_cnt_wvalid,
    input  logic [  4:0] arr_b_cnt_wbank,
    input  logic [ 11:0] arr_b_cnt_wdata,

    input  logic         arr_rd_en,
    input  logic [  4:0] arr_rd_bank,
    input  logic [  5:0] arr_rd_col,
    output logic [135:0] arr_rd_data,
    input  logic         arr_wr_en,
    input  logic [  4:0] arr_wr_bank,
    input  logic [  5:0] arr_wr_col,
    input  logic [135:0] arr_wr_data
);

`include "uod_geom.vh"
`include "uod_ops.vh"
`include "uod_timing.vh"

  localparam int NUM_OFFSETS = 4;

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------
  bit [135:0] cells     [bit [28:0]];
  bit [ 11:0] fields    [bit [22:0]];
  int unsigned hammer   [bit [24:0]];
  int unsigned act_total [bit [22:0]];
  bit [ 17:0] remap     [bit [21:0]];

  // Stuck cells by codeword, and their number by row
  bit [135:0] stuck_mask  [bit [28:0]];
  bit [135:0] stuck_value [bit [28:0]];
  int         stuck_rows  [bit [22:0]];

  bit         bank_open   [32];
  bit [ 17:0] bank_row    [32];
  bit         bank_lane_b [32];
  longint     last_act    [32];
  longint     last_pre    [32];
  longint     last_ref    [32];
  bit         field_wr_v  [32];
  bit [ 11:0] field_wr    [32];

  longint     cycle;
  int         errors;

  // Lane A timing follows the host, so a test that breaks the host minima on
  // purpose turns its check off
  bit         lane_a_timing;

  // T+8 bookkeeping, set by the tests
  bit         hammer_check;
  int         hammer_threshold;
  int         hammer_radius;
  int         max_true_count;
  bit [ 22:0] max_true_row;

  // Sweep and lane B bookkeeping
  int         refclr_count [bit [18:0]];
  longint     first_refclr;
  longint     lane_b_cycle [$];
  bit [4:0]   lane_b_bank  [$];
  bit [17:0]  lane_b_row   [$];
  bit [2:0]   lane_b_op    [$];

  // Statistics
  longint     reads;
  longint     writes;
  longint     acts_a;
  longint     acts_b;
  longint     refs;

  initial begin
    cycle            = 0;
    errors           = 0;
    lane_a_timing    = 1;
    hammer_check     = 0;
    hammer_threshold = 2048;
    hammer_radius    = 1;
    max_true_count   = 0;
    max_true_row     = '0;
    reads            = 0;
    writes           = 0;
    acts_a           = 0;
    acts_b           = 0;
    refs             = 0;
    first_refclr     = -1;
    for (int b = 0; b < 32; b++) begin
      bank_open[b]   = 0;
      bank_row[b]    = '0;
      bank_lane_b[b] = 0;
      last_act[b]    = -1000;
      last_pre[b]    = -1000;
      last_ref[b]    = -1000;
      field_wr_v[b]  = 0;
      field_wr[b]    = '0;
    end
  end

  // --------------------------------------------------------------------------
  // Addressing and adjacency
  // --------------------------------------------------------------------------
  function automatic bit [28:0] cell_key(bit [4:0] bank, bit [17:0] prow, bit [5:0] col);
    return {bank, prow, col};
  endfunction

  function automatic bit [22:0] row_key(bit [4:0] bank, bit [17:0] prow);
    return {bank, prow};
  endfunction

  function automatic bit row_legal(bit [17:0] prow);
    if (prow[UOD_PROW_SPARE]) return prow[16:4] == 0 && prow[3:0] < UOD_NUM_SPARES;
    return 1'b1;
  endfunction

  function automatic int offset_of(int index);
    case (index)
      0:       return -2;
      1:       return -1;
      2:       return 1;
      default: return 2;
    endcase
  endfunction

  // Neighbour at distance d in the same region, no wrap past either end
  function automatic bit neighbour(bit [17:0] prow, int d, output bit [17:0] nrow);
    int index;
    int last;
    nrow  = '0;
    if (prow[UOD_PROW_SPARE]) begin
      index = prow[3:0];
      last  = UOD_NUM_SPARES - 1;
    end else begin
      index = prow[16:0];
      last  = UOD_NUM_ROWS - 1;
    end
    index = index + d;
    if (index < 0 || index > last) return 0;
    if (prow[UOD_PROW_SPARE]) nrow = {1'b1, 13'd0, 4'(index)};
    else                      nrow = {1'b0, 17'(index)};
    return 1;
  endfunction

  function automatic bit parity_ok(bit [11:0] field);
    return ^field == 1'b0;
  endfunction

  function automatic bit [11:0] make_field(int count);
    bit [10:0] c;
    c = 11'(count);
    return {^c, c};
  endfunction

  // --------------------------------------------------------------------------
  // Backdoor access for the tests
  // --------------------------------------------------------------------------
  // A stuck cell reads its own value whatever the codeword was written
  // with, and a write still stores every bit, so peek and the read lane see
  // the stuck value and a cleared fault shows the last write again.
  function automatic bit [135:0] stuck_apply(bit [4:0] bank, bit [17:0] prow, bit [5:0] col, bit [135:0] word);
    bit [28:0] key;
    key = cell_key(bank, prow, col);
    if (!stuck_mask.exists(key)) return word;
    return (word & ~stuck_mask[key]) | (stuck_value[key] & stuck_mask[key]);
  endfunction

  function automatic bit [135:0] peek(bit [4:0] bank, bit [17:0] prow, bit [5:0] col);
    bit [28:0] key;
    key = cell_key(bank, prow, col);
    return stuck_apply(bank, prow, col, cells.exists(key) ? cells[key] : '0);
  endfunction

  function automatic void stuck_add(bit [4:0] bank, bit [17:0] prow, bit [5:0] col, int position, bit value);
    bit [28:0] key;
    key = cell_key(bank, prow, col);
    if (!stuck_mask.exists(key)) begin
      stuck_mask[key]  = '0;
      stuck_value[key] = '0;
    end
    if (!stuck_mask[key][position]) begin
      if (!stuck_rows.exists(row_key(bank, prow))) stuck_rows[row_key(bank, prow)] = 0;
      stuck_rows[row_key(bank, prow)]++;
    end
    stuck_mask[key][position]  = 1'b1;
    stuck_value[key][position] = value;
  endfunction

  function automatic void stuck_clear();
    stuck_mask.delete();
    stuck_value.delete();
    stuck_rows.delete();
  endfunction

  function automatic bit row_has_stuck(bit [4:0] bank, bit [17:0] prow);
    return stuck_rows.exists(row_key(bank, prow));
  endfunction

  function automatic int stuck_count();
    int total;
    total = 0;
    foreach (stuck_rows[key]) total += stuck_rows[key];
    return total;
  endfunction

  function automatic void poke(bit [4:0] bank, bit [17:0] prow, bit [5:0] col, bit [135:0] value);
    cells[cell_key(bank, prow, col)] = value;
  endfunction

  function automatic void flip(bit [4:0] bank, bit [17:0] prow, bit [5:0] col, int position);
    bit [135:0] value;
    value = peek(bank, prow, col);
    value[position] = ~value[position];
    poke(bank, prow, col, value);
  endfunction

  function automatic bit [11:0] field_peek(bit [4:0] bank, bit [17:0] prow);
    bit [22:0] key;
    key = row_key(bank, prow);
    if (!fields.exists(key)) fields[key] = 12'($urandom);
    return fields[key];
  endfunction

  function automatic void field_poke(bit [4:0] bank, bit [17:0] prow, bit [11:0] value);
    fields[row_key(bank, prow)] = value;
  endfunction

  // Activations of a row on either lane since time zero
  function automatic int act_count(bit [4:0] bank, bit [17:0] prow);
    return act_total.exists(row_key(bank, prow)) ? act_total[row_key(bank, prow)] : 0;
  endfunction

  // Count in the row's counter field as the array holds it, with a write
  // still waiting for the row's PRE taken as done. Bad parity reads -1.
  function automatic int field_count(bit [4:0] bank, bit [17:0] prow);
    bit [11:0] field;
    field = field_peek(bank, prow);
    if (bank_open[bank] && bank_row[bank] == prow && field_wr_v[bank]) field = field_wr[bank];
    return parity_ok(field) ? int'(field[10:0]) : -1;
  endfunction

  function automatic void set_remap(bit [4:0] bank, bit [16:0] row, bit [17:0] prow);
    remap[{bank, row}] = prow;
  endfunction

  function automatic bit [17:0] mapped_row(bit [4:0] bank, bit [16:0] row);
    return remap.exists({bank, row}) ? remap[{bank, row}] : {1'b0, row};
  endfunction

  function automatic void forget_remaps();
    remap.delete();
  endfunction

  // True activation count of a row, the largest over its victims in reach
  function automatic int true_count(bit [4:0] bank, bit [17:0] prow, int radius);
    bit [17:0] nrow;
    bit [24:0] key;
    int        worst;
    worst = 0;
    for (int i = 0; i < NUM_OFFSETS; i++) begin
      if (offset_of(i) > radius || offset_of(i) < -radius) continue;
      if (!neighbour(prow, offset_of(i), nrow)) continue;
      key = {bank, prow, 2'(i)};
      if (hammer.exists(key) && hammer[key] > worst) worst = hammer[key];
    end
    return worst;
  endfunction

  // Start a row as if it had count activations since its victims were
  // refreshed, with a matching counter field
  function automatic void preset_count(bit [4:0] bank, bit [17:0] prow, int count);
    bit [17:0] nrow;
    field_poke(bank, prow, make_field(count));
    for (int i = 0; i < NUM_OFFSETS; i++)
      if (neighbour(prow, offset_of(i), nrow)) hammer[{bank, prow, 2'(i)}] = count;
  endfunction

  // The die's reset closes every open row, committing the pending fields
  function automatic void block_reset();
    for (int b = 0; b < 32; b++)
      if (bank_open[b]) begin
        if (field_wr_v[b]) fields[row_key(5'(b), bank_row[b])] = field_wr[b];
        field_wr_v[b]  = 0;
        bank_open[b]   = 0;
        last_pre[b]    = cycle;
      end
  endfunction

  function automatic void clear_hammer();
    hammer.delete();
    max_true_count = 0;
  endfunction

  // --------------------------------------------------------------------------
  // Row events
  // --------------------------------------------------------------------------
  function automatic void refresh_row(bit [4:0] bank, bit [17:0] victim);
    bit [17:0] aggressor;
    bit [24:0] key;
    for (int i = 0; i < NUM_OFFSETS; i++) begin
      if (!neighbour(victim, -offset_of(i), aggressor)) continue;
      key = {bank, aggressor, 2'(i)};
      if (hammer.exists(key)) hammer[key] = 0;
    end
  endfunction

  function automatic void hammer_row(bit [4:0] bank, bit [17:0] prow);
    bit [17:0] nrow;
    bit [24:0] key;
    int        count;
    refresh_row(bank, prow);
    for (int i = 0; i < NUM_OFFSETS; i++) begin
      if (!neighbour(prow, offset_of(i), nrow)) continue;
      key = {bank, prow, 2'(i)};
      if (!hammer.exists(key)) hammer[key] = 0;
      hammer[key] = hammer[key] + 1;
    end
    count = true_count(bank, prow, hammer_radius);
    if (count > max_true_count) begin
      max_true_count = count;
      max_true_row   = row_key(bank, prow);
    end
    if (hammer_check && count > hammer_threshold + 8) begin
      errors++;
      $error("array: bank %0d row %h has %0d activations since its victims were refreshed, over T+8 = %0d",
             bank, prow, count, hammer_threshold + 8);
    end
  endfunction

  function automatic void refresh_group(bit [4:0] bank, bit [13:0] group, bit clear);
    bit [17:0] prow;
    int        rows;
    rows = (group == UOD_SPARE_GROUP) ? UOD_NUM_SPARES : 16;
    for (int i = 0; i < rows; i++) begin
      if (group == UOD_SPARE_GROUP) prow = {1'b1, 13'd0, 4'(i)};
      else                          prow = {1'b0, group[12:0], 4'(i)};
      refresh_row(bank, prow);
      if (clear) fields[row_key(bank, prow)] = '0;
    end
  endfunction

  function automatic void fail(string text);
    errors++;
    $error("array: cycle %0d: %s", cycle, text);
  endfunction

  function automatic void close_bank(int bank, string lane);
    if (cycle - last_act[bank] < UOD_ARR_TRAS && (lane == "B" || lane_a_timing))
      fail($sformatf("lane %s PRE of bank %0d %0d cycles after ACT, tRAS is %0d", lane, bank,
                     cycle - last_act[bank], UOD_ARR_TRAS));
    if (field_wr_v[bank]) fields[row_key(5'(bank), bank_row[bank])] = field_wr[bank];
    field_wr_v[bank]  = 0;
    bank_open[bank]   = 0;
    bank_lane_b[bank] = 0;
    last_pre[bank]    = cycle;
  endfunction

  // One row-lane operation, returns the counter field for an ACT
  function automatic bit [11:0] row_op(bit lane_b, bit [2:0] op, bit [4:0] bank, bit [17:0] prow);
    string lane;
    lane = lane_b ? "B" : "A";
    row_op = 12'($urandom);
    case (op)
      UOD_AOP_ACT: begin
        if (bank_open[bank]) fail($sformatf("lane %s ACT to open bank %0d", lane, bank));
        if (!row_legal(prow)) fail($sformatf("lane %s ACT to illegal row %h", lane, prow));
        if (cycle - last_pre[bank] < UOD_ARR_TRP && (lane_b || lane_a_timing))
          fail($sformatf("lane %s ACT of bank %0d %0d cycles after PRE, tRP is %0d", lane, bank,
                         cycle - last_pre[bank], UOD_ARR_TRP));
        if (cycle - last_ref[bank] < UOD_ARR_TREF)
          fail($sformatf("lane %s ACT of bank %0d %0d cycles after REF, tREF is %0d", lane, bank,
                         cycle - last_ref[bank], UOD_ARR_TREF));
        bank_open[bank]   = 1;
        bank_row[bank]    = prow;
        bank_lane_b[bank] = lane_b;
        last_act[bank]    = cycle;
        field_wr_v[bank]  = 0;
        row_op            = field_peek(bank, prow);
        hammer_row(bank, prow);
        if (!act_total.exists(row_key(bank, prow))) act_total[row_key(bank, prow)] = 0;
        act_total[row_key(bank, prow)]++;
        if (lane_b) acts_b++;
        else        acts_a++;
      end
      UOD_AOP_PRE: begin
        if (!bank_open[bank]) fail($sformatf("lane %s PRE to closed bank %0d", lane, bank));
        else close_bank(bank, lane);
      end
      UOD_AOP_PREA: begin
        if (lane_b) fail("PREA on lane B");
        for (int b = 0; b < 32; b++) if (bank_open[b]) close_bank(b, lane);
      end
      UOD_AOP_REF, UOD_AOP_REFCLR: begin
        if (!lane_b) fail("REF on lane A");
        if (bank_open[bank]) fail($sformatf("REF to open bank %0d", bank));
        if (prow[13:0] > UOD_SPARE_GROUP) fail($sformatf("REF of group %0d", prow[13:0]));
        else refresh_group(bank, prow[13:0], op == UOD_AOP_REFCLR);
        if (op == UOD_AOP_REFCLR) begin
          if (first_refclr < 0) first_refclr = cycle;
          if (!refclr_count.exists({bank, prow[13:0]})) refclr_count[{bank, prow[13:0]}] = 0;
          refclr_count[{bank, prow[13:0]}]++;
        end
        last_ref[bank] = cycle;
        refs++;
      end
      default: fail($sformatf("lane %s op %0d", lane, op));
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Cycle behaviour
  // --------------------------------------------------------------------------
  // Column operations and counter writes see the banks as they were before
  // this cycle's row operations, so a write to a bank that a PRE of the same
  // cycle closes lands in the row being closed and is committed with it.
  // Nothing is taken while the block is in reset. Its outputs may hold any
  // value before the first edge, because rst_n is low from time zero and no
  // falling edge resets the flops before that edge.
  always @(posedge clk) begin
    bit [135:0] read_value;
    bit [11:0]  field_a;
    bit [11:0]  field_b;

    read_value = {$urandom, $urandom, $urandom, $urandom, 8'($urandom)};
    if (rst_n !== 1'b1) begin
      arr_rd_data     <= read_value;
      arr_a_cnt_rdata <= 12'($urandom);
      arr_b_cnt_rdata <= 12'($urandom);
      cycle           <= cycle + 1;
    end else begin
    if (arr_rd_en === 1'b1) begin
      reads++;
      if (!bank_open[arr_rd_bank]) fail($sformatf("read of closed bank %0d", arr_rd_bank));
      else begin
        read_value = peek(arr_rd_bank, bank_row[arr_rd_bank], arr_rd_col);
        tb_top.u_ref.array_read(tb_top.cycle, arr_rd_bank, bank_row[arr_rd_bank], arr_rd_col, read_value);
      end
    end else if (arr_rd_en !== 1'b0) fail("arr_rd_en unknown");

    if (arr_wr_en === 1'b1) begin
      writes++;
      if (!bank_open[arr_wr_bank]) fail($sformatf("write of closed bank %0d", arr_wr_bank));
      else if ($isunknown(arr_wr_data)) fail("write data unknown");
      else begin
        poke(arr_wr_bank, bank_row[arr_wr_bank], arr_wr_col, arr_wr_data);
        tb_top.u_ref.array_write(tb_top.cycle, arr_wr_bank, bank_row[arr_wr_bank], arr_wr_col);
      end
    end else if (arr_wr_en !== 1'b0) fail("arr_wr_en unknown");

    // Counter writes, like the codeword write, land before the row operations
    if (arr_a_cnt_wvalid === 1'b1) begin
      if (!bank_open[arr_a_cnt_wbank]) fail($sformatf("lane A counter write to closed bank %0d", arr_a_cnt_wbank));
      field_wr_v[arr_a_cnt_wbank] = 1;
      field_wr[arr_a_cnt_wbank]   = arr_a_cnt_wdata;
    end
    if (arr_b_cnt_wvalid === 1'b1) begin
      if (!bank_open[arr_b_cnt_wbank]) fail($sformatf("lane B counter write to closed bank %0d", arr_b_cnt_wbank));
      field_wr_v[arr_b_cnt_wbank] = 1;
      field_wr[arr_b_cnt_wbank]   = arr_b_cnt_wdata;
    end

    if (arr_a_valid === 1'b1 && arr_b_valid === 1'b1 && arr_a_bank == arr_b_bank &&
        arr_a_op != UOD_AOP_PREA)
      fail($sformatf("lanes A and B address bank %0d in one cycle", arr_a_bank));
    if (arr_a_valid !== 1'b0 && arr_a_valid !== 1'b1) fail("arr_a_valid unknown");
    if (arr_b_valid !== 1'b0 && arr_b_valid !== 1'b1) fail("arr_b_valid unknown");

    field_a = 12'($urandom);
    field_b = 12'($urandom);
    if (arr_a_valid === 1'b1) field_a = row_op(1'b0, arr_a_op, arr_a_bank, arr_a_prow);
    if (arr_b_valid === 1'b1) begin
      field_b = row_op(1'b1, arr_b_op, arr_b_bank, arr_b_prow);
      lane_b_cycle.push_back(cycle);
      lane_b_bank.push_back(arr_b_bank);
      lane_b_row.push_back(arr_b_prow);
      lane_b_op.push_back(arr_b_op);
      if (lane_b_cycle.size() > 4096) begin
        void'(lane_b_cycle.pop_front());
        void'(lane_b_bank.pop_front());
        void'(lane_b_row.pop_front());
        void'(lane_b_op.pop_front());
      end
    end

    arr_rd_data     <= read_value;
    arr_a_cnt_rdata <= field_a;
    arr_b_cnt_rdata <= field_b;
    cycle           <= cycle + 1;
    end
  end

endmodule
