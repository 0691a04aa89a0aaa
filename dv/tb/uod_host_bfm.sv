// ============================================================================
// uod_host_bfm.sv : host command, data and register driver
// ============================================================================

`timescale 1ns / 1ps

module uod_host_bfm (
    input  logic         clk,
    input  logic         rst_n,
    input  longint       cycle,
    input  logic         alert,

    output logic         host_row_valid,
    output logic [  2:0] host_row_op,
    output logic [  2:0] host_row_bg,
    output logic [  1:0] host_row_ba,
    output logic [ 16:0] host_row_row,

    output logic         host_col_valid,
    output logic [  1:0] host_col_op,
    output logic [  2:0] host_col_bg,
    output logic [  1:0] host_col_ba,
    output logic [  6:0] host_col_col,

    output logic [127:0] host_wdata,
    output logic [ 15:0] host_wmask,

    output logic         reg_req,
    output logic         reg_wr,
    output logic [  7:0] reg_addr,
    output logic [  7:0] reg_wdata,
    input  logic         reg_rvalid,
    input  logic [  7:0] reg_rdata,

    output logic [  2:0] temp_code
);

`include "uod_ops.vh"
`include "uod_pipe.vh"
`include "uod_regmap.vh"
`include "uod_timing.vh"

  localparam realtime RELEASE_DELAY = 0.2ns;
  localparam realtime COLUMN_FIRST  = 1ps;
  localparam int      CLK_PS        = 2500;

  // Settings
  bit         inject;
  bit         drive_in_reset;
  bit         skip_closed;
  bit         backoff_enable;
  bit         quiet;
  int         poll_gap;

  // Lane bookkeeping
  longint     row_cycle;
  longint     col_cycle;
  longint     reg_cycle;
  bit [143:0] write_data [longint];
  longint     temp_cycle;

  // Outcome of the last command
  bit         last_executed;
  string      last_note;
  longint     last_cycle;

  // Back-off state
  bit         servicing;
  int         rfm_sent;

  // Statistics
  longint     row_cmds;
  longint     col_cmds;
  longint     col_busy_cycles;

  initial begin
    inject          = 0;
    drive_in_reset  = 0;
    skip_closed     = 0;
    backoff_enable  = 1;
    quiet           = 1;
    poll_gap        = 8;
    row_cycle       = -1;
    col_cycle       = -1;
    reg_cycle       = -1;
    last_executed   = 0;
    last_note       = "";
    last_cycle      = 0;
    servicing       = 0;
    rfm_sent        = 0;
    row_cmds        = 0;
    col_cmds        = 0;
    col_busy_cycles = 0;
    host_row_valid  = 0;
    host_row_op     = '0;
    host_row_bg     = '0;
    host_row_ba     = '0;
    host_row_row    = '0;
    host_col_valid  = 0;
    host_col_op     = '0;
    host_col_bg     = '0;
    host_col_ba     = '0;
    host_col_col    = '0;
    host_wdata      = '0;
    host_wmask      = '0;
    reg_req         = 0;
    reg_wr          = 0;
    reg_addr        = '0;
    reg_wdata       = '0;
    temp_code       = '0;
    temp_cycle      = 0;
  end

  // --------------------------------------------------------------------------
  // Write data, WL cycles after the command, noise otherwise
  // --------------------------------------------------------------------------
  always @(negedge clk) begin
    if (write_data.exists(cycle)) begin
      {host_wmask, host_wdata} = write_data[cycle];
      write_data.delete(cycle);
    end else begin
      host_wdata = {$urandom, $urandom, $urandom, $urandom};
      host_wmask = 16'($urandom);
    end
  end

  // --------------------------------------------------------------------------
  // Legality, from the reference model's rules
  // --------------------------------------------------------------------------
  function automatic bit row_legal(bit [2:0] op, bit [2:0] bg, bit [1:0] ba);
    int        bank;
    bit [31:0] covered;
    bank = {bg, ba};
    case (op)
      UOD_ROP_ACT, UOD_ROP_PRE:
        return !tb_top.u_ref.in_slot(bank, cycle) && tb_top.u_ref.row_spacing(cycle, op, bank) == "";
      UOD_ROP_PREA: begin
        for (int b = 0; b < 32; b++) begin
          if (tb_top.u_ref.in_slot(b, cycle)) return 0;
          if (tb_top.u_ref.bank_open[b] && tb_top.u_ref.row_spacing(cycle, UOD_ROP_PRE, b) != "") return 0;
        end
        return 1;
      end
      default: begin
        covered = tb_top.u_ref.slot_banks(op, bg, ba);
        for (int b = 0; b < 32; b++) begin
          if ((covered[b] || op == UOD_ROP_REFAB || op == UOD_ROP_ECSM) && tb_top.u_ref.in_slot(b, cycle)) return 0;
          if (covered[b] && tb_top.u_ref.check_gap(cycle, tb_top.u_ref.last_pre[b], UOD_REG_T_RP, UOD_TRP_MIN, "tRP") != "")
            return 0;
        end
        return 1;
      end
    endcase
  endfunction

  function automatic bit col_legal(bit [1:0] op, bit [2:0] bg, bit [1:0] ba);
    int bank;
    bank = {bg, ba};
    // A bank that an ACT opens in this same cycle is still closed here
    return !tb_top.u_ref.in_slot(bank, cycle) && tb_top.u_ref.open_before(bank, cycle) && tb_top.u_ref.bank_open[bank] &&
           tb_top.u_ref.col_spacing(cycle, op, bank) == "";
  endfunction

  // --------------------------------------------------------------------------
  // Lane drivers
  // --------------------------------------------------------------------------
  // Each lane has one driver process that takes queued requests in order.
  // The tasks that tests call only queue a request and wait for it, which
  // keeps every call site small for simulators that inline tasks.
  typedef struct {
    bit [2:0]   op;
    bit [2:0]   bg;
    bit [1:0]   ba;
    bit [16:0]  row;
  } row_req_t;

  typedef struct {
    bit [1:0]   op;
    bit [2:0]   bg;
    bit [1:0]   ba;
    bit [6:0]   col;
    bit [127:0] data;
    bit [15:0]  mask;
    bit         check;
  } col_req_t;

  // A request with burst set stands for that many accesses of burst_ops in
  // consecutive cycles, where an idle one leaves the port idle for a cycle
  typedef struct {
    bit         write;
    bit         idle;
    bit [7:0]   addr;
    bit [7:0]   data;
    int         burst;
  } reg_req_t;

  row_req_t   row_queue [$];
  col_req_t   col_queue [$];
  reg_req_t   reg_queue [$];
  longint     row_asked;
  longint     row_done;
  longint     col_asked;
  longint     col_done;
  longint     reg_asked;
  longint     reg_done;
  bit [7:0]   reg_result [longint];
  int         flushes;

  // Accesses of bursts, and the read data and first cycle of the last one
  reg_req_t   burst_ops [$];
  bit [7:0]   burst_data [$];
  longint     burst_first;

  initial begin
    row_asked = 0;
    row_done  = 0;
    col_asked = 0;
    col_done  = 0;
    reg_asked = 0;
    reg_done  = 0;
    flushes   = 0;
  end

  task automatic row_issue(bit [2:0] op, bit [2:0] bg, bit [1:0] ba, bit [16:0] row);
    row_req_t request;
    longint   ticket;
    request.op  = op;
    request.bg  = bg;
    request.ba  = ba;
    request.row = row;
    row_queue.push_back(request);
    row_asked++;
    ticket = row_asked;
    wait (row_done >= ticket);
  endtask

  task automatic col_issue(bit [1:0] op, bit [2:0] bg, bit [1:0] ba, bit [6:0] col, bit [127:0] data,
                           bit [15:0] mask, bit check);
    col_req_t request;
    longint   ticket;
    request.op    = op;
    request.bg    = bg;
    request.ba    = ba;
    request.col   = col;
    request.data  = data;
    request.mask  = mask;
    request.check = check;
    col_queue.push_back(request);
    col_asked++;
    ticket = col_asked;
    wait (col_done >= ticket);
  endtask

  task automatic reg_issue(bit write, bit [7:0] addr, bit [7:0] data, output bit [7:0] rdata);
    reg_req_t request;
    longint   ticket;
    request.write = write;
    request.idle  = 1'b0;
    request.addr  = addr;
    request.data  = data;
    request.burst = 0;
    reg_queue.push_back(request);
    reg_asked++;
    ticket = reg_asked;
    wait (reg_done >= ticket);
    rdata = reg_result.exists(ticket) ? reg_result[ticket] : '0;
    reg_result.delete(ticket);
  endtask

  // --------------------------------------------------------------------------
  // Row lane
  // --------------------------------------------------------------------------
  initial begin : row_driver
    row_req_t  r;
    bit [2:0]  lane_op;
    bit [4:0]  lane_bank;
    bit [17:0] lane_prow;
    string     note;
    bit        executed;
    int        epoch;

    forever begin
      wait (row_queue.size() != 0);
      r     = row_queue.pop_front();
      epoch = flushes;
      // A PRE or PREA is decided after the column command of its cycle, which
      // the block executes first: a RD counts for its tRTP and a write drops
      // it (interface specification, section 9.3)
      @(negedge clk);
      if (r.op == UOD_ROP_PRE || r.op == UOD_ROP_PREA) #COLUMN_FIRST;
      while (row_cycle == cycle || (rst_n !== 1'b1 && !drive_in_reset) || (!inject && !row_legal(r.op, r.bg, r.ba))) begin
        if (flushes != epoch) break;
        @(negedge clk);
        if (r.op == UOD_ROP_PRE || r.op == UOD_ROP_PREA) #COLUMN_FIRST;
      end
      if (flushes != epoch) begin
        row_done++;
        continue;
      end
      row_cycle      = cycle;
      host_row_valid = 1'b1;
      host_row_op    = r.op;
      host_row_bg    = r.bg;
      host_row_ba    = r.ba;
      host_row_row   = r.row;
      row_cmds++;

      executed = tb_top.u_ref.row_cmd(cycle, r.op, r.bg, r.ba, r.row, lane_op, lane_bank, lane_prow, note);
      if (lane_op <= 3'd2) tb_top.u_sb.expect_lane_a(cycle, lane_op, lane_bank, lane_prow, 0);
      if (lane_op == 3'd6) tb_top.u_sb.expect_lane_a(cycle, UOD_AOP_PREA, lane_bank, lane_prow, 1);
      last_executed = executed;
      last_note     = note;
      last_cycle    = cycle;
      if (!quiet || note != "")
        $display("host: cycle %0d row op %0d bank %0d row %h%s %s", cycle, r.op, {r.bg, r.ba}, r.row,
                 executed ? "" : " dropped", note);

      @(posedge clk);
      #RELEASE_DELAY;
      host_row_valid = 1'b0;
      host_row_op    = 3'($urandom);
      host_row_row   = 17'($urandom);
      row_done++;
    end
  end

  // --------------------------------------------------------------------------
  // Column lane
  // --------------------------------------------------------------------------
  initial begin : col_driver
    col_req_t c;
    string    note;
    bit       executed;
    bit       skipped;
    int       epoch;

    forever begin
      wait (col_queue.size() != 0);
      c       = col_queue.pop_front();
      epoch   = flushes;
      skipped = 0;
      @(negedge clk);
      while (col_cycle == cycle || (rst_n !== 1'b1 && !drive_in_reset) || (!inject && !col_legal(c.op, c.bg, c.ba))) begin
        if (flushes != epoch) begin
          skipped = 1;
          break;
        end
        if (!quiet && !inject)
          $display("host: cycle %0d col op %0d bank %0d waits: %s", cycle, c.op, {c.bg, c.ba},
                   tb_top.u_ref.col_spacing(cycle, c.op, {c.bg, c.ba}));
        if (skip_closed && !inject && !tb_top.u_ref.bank_open[{c.bg, c.ba}]) begin
          skipped = 1;
          break;
        end
        @(negedge clk);
      end

      if (skipped) last_executed = 0;
      else begin
        col_cycle      = cycle;
        host_col_valid = 1'b1;
        host_col_op    = c.op;
        host_col_bg    = c.bg;
        host_col_ba    = c.ba;
        host_col_col   = c.col;
        col_cmds++;
        if (c.op != UOD_COP_RD) write_data[cycle + UOD_WL] = {c.mask, c.data};

        executed = tb_top.u_ref.col_cmd(cycle, c.op, c.bg, c.ba, c.col, c.data, c.mask, note);
        if (executed && c.op == UOD_COP_RD)
          tb_top.u_sb.expect_read(cycle, tb_top.u_ref.exp_data, tb_top.u_ref.exp_corr, tb_top.u_ref.exp_ue, c.check,
                                  $sformatf("cycle %0d bank %0d col %0d%s", cycle, {c.bg, c.ba}, c.col,
                                            tb_top.u_ref.org_x4 ? " x4" : ""), tb_top.u_ref.org_x4);
        last_executed = executed;
        last_note     = note;
        last_cycle    = cycle;
        if (!quiet || note != "")
          $display("host: cycle %0d col op %0d bank %0d col %0d%s %s", cycle, c.op, {c.bg, c.ba}, c.col,
                   executed ? "" : " dropped", note);

        @(posedge clk);
        #RELEASE_DELAY;
        host_col_valid = 1'b0;
        host_col_op    = 2'($urandom);
        host_col_col   = 7'($urandom);
      end
      col_done++;
    end
  end

  // --------------------------------------------------------------------------
  // Register port
  // --------------------------------------------------------------------------
  initial begin : reg_driver
    reg_req_t q;
    longint   ticket;
    int       epoch;

    forever begin
      wait (reg_queue.size() != 0);
      q      = reg_queue.pop_front();
      ticket = reg_done + 1;
      epoch  = flushes;
      @(negedge clk);
      while ((reg_cycle == cycle || (rst_n !== 1'b1 && !drive_in_reset)) && flushes == epoch) @(negedge clk);
      if (flushes != epoch) begin
        reg_result[ticket] = '0;
        reg_done++;
        continue;
      end
      if (q.burst > 0) begin
        run_burst(q.burst);
        reg_done++;
        continue;
      end
      present_access(q);

      @(posedge clk);
      #RELEASE_DELAY;
      reg_req   = 1'b0;
      reg_wr    = 1'($urandom);
      reg_addr  = 8'($urandom);
      reg_wdata = 8'($urandom);
      reg_result[ticket] = '0;
      if (!q.write) begin
        @(posedge clk);
        reg_result[ticket] = reg_rdata;
        #RELEASE_DELAY;
      end
      reg_done++;
    end
  end

  // One access on the port, told to the model and, for a read, to the
  // scoreboard. An idle access leaves the port idle.
  task automatic present_access(reg_req_t op);
    bit [7:0] expected;
    bit [7:0] care;
    reg_cycle = cycle;
    reg_req   = !op.idle;
    reg_wr    = op.write;
    reg_addr  = op.addr;
    reg_wdata = op.data;
    if (op.idle) return;
    if (op.write) tb_top.u_ref.reg_write(op.addr, op.data, cycle);
    else if (!tb_top.u_ref.in_reset && cycle >= tb_top.u_ref.accept_from) begin
      tb_top.u_ref.reg_read(op.addr, cycle, expected, care);
      tb_top.u_sb.expect_reg(cycle, op.addr, expected, care);
    end
  endtask

  // --------------------------------------------------------------------------
  // Register bursts
  // --------------------------------------------------------------------------
  // Called by the register driver at the falling edge of the first cycle.
  // The data of a read is taken at the end of the next cycle, while the
  // next access is already on the port.
  task automatic run_burst(int count);
    reg_req_t op;
    bit       was_read;

    burst_data.delete();
    burst_first = cycle;
    was_read    = 0;
    for (int i = 0; i < count; i++) begin
      op = burst_ops.pop_front();
      present_access(op);

      @(posedge clk);
      if (i > 0) burst_data.push_back(was_read ? reg_rdata : 8'd0);
      was_read = !op.idle && !op.write;
      #RELEASE_DELAY;
      reg_req = 1'b0;
      if (i < count - 1) @(negedge clk);
    end
    reg_wr    = 1'($urandom);
    reg_addr  = 8'($urandom);
    reg_wdata = 8'($urandom);
    @(posedge clk);
    burst_data.push_back(was_read ? reg_rdata : 8'd0);
    #RELEASE_DELAY;
  endtask

  task automatic reg_burst(reg_req_t ops [$]);
    reg_req_t request;
    longint   ticket;
    foreach (ops[i]) burst_ops.push_back(ops[i]);
    request       = ops[0];
    request.burst = ops.size();
    reg_queue.push_back(request);
    reg_asked++;
    ticket = reg_asked;
    wait (reg_done >= ticket);
  endtask

  function automatic reg_req_t read_op(bit [7:0] addr);
    return '{write: 1'b0, idle: 1'b0, addr: addr, data: 8'd0, burst: 0};
  endfunction

  function automatic reg_req_t write_op(bit [7:0] addr, bit [7:0] data);
    return '{write: 1'b1, idle: 1'b0, addr: addr, data: data, burst: 0};
  endfunction

  function automatic reg_req_t idle_op();
    return '{write: 1'b0, idle: 1'b1, addr: 8'd0, data: 8'd0, burst: 0};
  endfunction

  // A burst that a test builds access by access, then runs
  reg_req_t   plan [$];

  function automatic void plan_read(bit [7:0] addr);
    plan.push_back(read_op(addr));
  endfunction

  function automatic void plan_write(bit [7:0] addr, bit [7:0] data);
    plan.push_back(write_op(addr, data));
  endfunction

  function automatic void plan_idle(int cycles);
    for (int i = 0; i < cycles; i++) plan.push_back(idle_op());
  endfunction

  task automatic plan_run();
    reg_burst(plan);
    plan.delete();
  endtask

  task automatic regw(bit [7:0] addr, bit [7:0] data);
    bit [7:0] unused;
    reg_issue(1'b1, addr, data, unused);
  endtask

  task automatic regr(bit [7:0] addr, output bit [7:0] data);
    reg_issue(1'b0, addr, 8'd0, data);
  endtask

  // Multi-byte helpers, low byte first
  task automatic regw_n(bit [7:0] addr, int bytes, bit [31:0] data);
    for (int i = 0; i < bytes; i++) regw(addr + 8'(i), data[8*i +: 8]);
  endtask

  task automatic regr_n(bit [7:0] addr, int bytes, output bit [31:0] data);
    bit [7:0] b;
    data = '0;
    for (int i = 0; i < bytes; i++) begin
      regr(addr + 8'(i), b);
      data[8*i +: 8] = b;
    end
  endtask

  // --------------------------------------------------------------------------
  // Temperature sensor and TEMP_STAT
  // --------------------------------------------------------------------------
  // The pin changes at a time after a rising edge of clk and never on one.
  // temp_cycle is the cycle in which the last bit changed.

  function automatic bit [2:0] range_to_gray(bit [2:0] range);
    return range ^ (range >> 1);
  endfunction

  // Every bit at once, phase_ps (1 to 2499) after the next rising edge
  task automatic temp_set(bit [2:0] range, int phase_ps);
    int skew [3];
    skew = '{phase_ps, phase_ps, phase_ps};
    temp_set_skewed(range_to_gray(range), skew);
  endtask

  // Each bit of a code at its own time after the next rising edge. A time
  // past one period lands in a later cycle, so the bits can straddle an edge.
  // A code equal to the pin leaves temp_cycle as it was.
  task automatic temp_set_skewed(bit [2:0] code, int bit_ps [3]);
    int     order [3];
    int     elapsed;
    int     swap;
    order = '{0, 1, 2};
    for (int i = 0; i < 3; i++) begin
      if (bit_ps[i] <= 0 || bit_ps[i] % CLK_PS == 0)
        $fatal(1, "host: sensor bit %0d changes %0d ps after an edge, on an edge", i, bit_ps[i]);
      for (int j = 0; j < 2 - i; j++)
        if (bit_ps[order[j]] > bit_ps[order[j + 1]]) begin
          swap         = order[j];
          order[j]     = order[j + 1];
          order[j + 1] = swap;
        end
    end
    elapsed = 0;
    @(posedge clk);
    foreach (order[k]) begin
      #((bit_ps[order[k]] - elapsed) * 1ps);
      elapsed = bit_ps[order[k]];
      if (temp_code[order[k]] != code[order[k]]) begin
        temp_code[order[k]] = code[order[k]];
        temp_cycle          = cycle;
      end
    end
  endtask

  // A pulse of another range inside one cycle, which no edge samples
  task automatic temp_pulse(bit [2:0] range, int start_ps, int width_ps);
    bit [2:0] held;
    if (start_ps <= 0 || start_ps + width_ps >= CLK_PS) $fatal(1, "host: sensor pulse crosses an edge");
    held = temp_code;
    @(posedge clk);
    #(start_ps * 1ps);
    temp_code = range_to_gray(range);
    #(width_ps * 1ps);
    temp_code  = held;
    temp_cycle = cycle;
  endtask

  // TEMP_STAT latched by its low byte in cycle at and read in the four cycles
  // after it
  task automatic temp_stat_read(output bit [39:0] value, output longint at);
    reg_req_t ops [$];
    for (int i = 0; i < UOD_TEMP_STAT_BYTES; i++) ops.push_back(read_op(UOD_REG_TEMP_STAT + 8'(i)));
    reg_burst(ops);
    at = burst_first;
    for (int i = 0; i < UOD_TEMP_STAT_BYTES; i++) value[8*i +: 8] = burst_data[i];
  endtask

  // TEMP_STAT's low byte in count consecutive cycles from cycle first
  task automatic temp_stat_poll(int count, output bit [7:0] lows [$], output longint first);
    reg_req_t ops [$];
    for (int i = 0; i < count; i++) ops.push_back(read_op(UOD_REG_TEMP_STAT));
    reg_burst(ops);
    first = burst_first;
    lows  = burst_data;
  endtask

  // --------------------------------------------------------------------------
  // Host tasks of the requirements
  // --------------------------------------------------------------------------
  task automatic act(bit [2:0] bg, bit [1:0] ba, bit [16:0] row);
    if (backoff_enable && !inject) obey_backoff({bg, ba});
    row_issue(UOD_ROP_ACT, bg, ba, row);
  endtask

  task automatic pre(bit [2:0] bg, bit [1:0] ba);
    row_issue(UOD_ROP_PRE, bg, ba, 17'd0);
  endtask

  task automatic prea();
    row_issue(UOD_ROP_PREA, 3'd0, 2'd0, 17'd0);
  endtask

  task automatic ref_ab();
    row_issue(UOD_ROP_REFAB, 3'd0, 2'd0, 17'd0);
  endtask

  task automatic ref_sb(bit [1:0] ba);
    row_issue(UOD_ROP_REFSB, 3'd0, ba, 17'd0);
  endtask

  task automatic rfm(bit [2:0] bg, bit [1:0] ba);
    row_issue(UOD_ROP_RFM, bg, ba, 17'd0);
  endtask

  task automatic ecs_manual();
    row_issue(UOD_ROP_ECSM, 3'd0, 2'd0, 17'd0);
  endtask

  task automatic nrr(bit [2:0] bg, bit [1:0] ba, bit [16:0] row);
    row_issue(UOD_ROP_NRR, bg, ba, row);
  endtask

  // --------------------------------------------------------------------------
  // Column tasks of both organizations
  // --------------------------------------------------------------------------
  // col is the 7-bit host column field. In x8 col[5:0] is the codeword and
  // col[6] is ignored. In x4 col[6:1] is the codeword and col[0] the half.
  // The x4 burst is data[63:0] and its byte mask mask[7:0]. The upper bits
  // are driven on the port as given, so a 64-bit argument leaves them zero
  // and a test can still put noise there on purpose. An x4 read returns its
  // half in data[63:0].
  task automatic rd(bit [2:0] bg, bit [1:0] ba, bit [6:0] col);
    col_issue(UOD_COP_RD, bg, ba, col, '0, '0, 1'b1);
  endtask

  task automatic wr(bit [2:0] bg, bit [1:0] ba, bit [6:0] col, bit [127:0] data);
    col_issue(UOD_COP_WR, bg, ba, col, data, 16'($urandom), 1'b1);
  endtask

  task automatic wrm(bit [2:0] bg, bit [1:0] ba, bit [6:0] col, bit [127:0] data, bit [15:0] mask);
    col_issue(UOD_COP_WRM, bg, ba, col, data, mask, 1'b1);
  endtask

  // Read and wait for its data
  task automatic rd_wait(bit [2:0] bg, bit [1:0] ba, bit [6:0] col, output bit [127:0] data, output bit corr,
                         output bit ue);
    longint issued;
    rd(bg, ba, col);
    issued = last_cycle;
    while (cycle < issued + UOD_RL + 1) @(posedge clk);
    #RELEASE_DELAY;
    data = tb_top.u_sb.last_rdata;
    corr = tb_top.u_sb.last_rcorr;
    ue   = tb_top.u_sb.last_rue;
  endtask

  // Drop the requests still queued on every lane, and any that a driver is
  // holding back for spacing or reset, for a reset in mid-traffic. Each
  // dropped request counts as done, so that a caller left waiting on it
  // returns and later tickets stay in step.
  function automatic void flush();
    flushes++;
    row_done += row_queue.size();
    col_done += col_queue.size();
    reg_done += reg_queue.size();
    row_queue.delete();
    col_queue.delete();
    reg_queue.delete();
    burst_ops.delete();
    write_data.delete();
  endfunction

  // Wait until every row and column command so far has completed
  task automatic drain();
    repeat (12) @(posedge clk);
    #RELEASE_DELAY;
  endtask

  // --------------------------------------------------------------------------
  // Back-off: at most MIT_BOLIM ACTs per bank after the alert rises, then RFM
  // to the banks in MIT_PEND until the alert falls
  // --------------------------------------------------------------------------
  task automatic obey_backoff(int bank);
    if (alert === 1'b1 && tb_top.u_alert.backoff_count(5'(bank)) >= tb_top.u_ref.reg_value(UOD_REG_MIT_BOLIM))
      service_alert();
  endtask

  // The service runs in a process of its own and callers only wait for it,
  // so that every ACT call site stays small
  longint service_asked;
  longint service_done;

  initial begin
    service_asked = 0;
    service_done  = 0;
  end

  task automatic service_alert();
    longint ticket;
    if (service_asked == service_done) service_asked++;
    ticket = service_asked;
    wait (service_done >= ticket);
  endtask

  initial begin : alert_service
    bit [31:0] pending;
    int        rounds;
    forever begin
      wait (service_asked > service_done);
      servicing = 1;
      rounds    = 0;
      while (alert === 1'b1) begin
        regr_n(UOD_REG_MIT_PEND, 4, pending);
        tb_top.u_alert.pending_seen(pending);
        for (int b = 0; b < 32; b++) begin
          if (!pending[b]) continue;
          if (tb_top.u_ref.bank_open[b]) pre(3'(b / 4), 2'(b % 4));
          rfm(3'(b / 4), 2'(b % 4));
          rfm_sent++;
        end
        if (pending == 0) repeat (poll_gap) @(posedge clk);
        rounds++;
        if (rounds > 100000) $fatal(1, "host: alert never fell");
      end
      servicing    = 0;
      service_done = service_asked;
    end
  end

endmodule
