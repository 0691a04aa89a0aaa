// ============================================================================
// uod_scoreboard.sv : compares the block's outputs with the model
// ============================================================================

`timescale 1ns / 1ps

module uod_scoreboard (
    input  logic         clk,
    input  logic         rst_n,
    input  longint       cycle,

    input  logic         host_rvalid,
    input  logic [127:0] host_rdata,
    input  logic         host_rcorr,
    input  logic         host_rue,

    input  logic         reg_rvalid,
    input  logic [  7:0] reg_rdata,

    input  logic         arr_a_valid,
    input  logic [  2:0] arr_a_op,
    input  logic [  4:0] arr_a_bank,
    input  logic [ 17:0] arr_a_prow
);

`include "uod_ops.vh"
`include "uod_pipe.vh"

  typedef struct {
    bit [127:0] data;
    bit         corr;
    bit         ue;
    bit         check;
    bit         x4;
    string      where;
  } read_t;

  typedef struct {
    bit [7:0]  data;
    bit [7:0]  care;
    bit [7:0]  addr;
  } reg_t;

  typedef struct {
    bit [2:0]  op;
    bit [4:0]  bank;
    bit [17:0] prow;
    bit        optional;
  } lane_t;

  read_t  reads     [longint];
  reg_t   reg_reads [longint];
  lane_t  lane_a    [longint];

  // Results of the most recent host read and register read
  bit [127:0] last_rdata;
  bit         last_rcorr;
  bit         last_rue;
  longint     last_rcycle;
  bit [  7:0] last_reg;

  int     errors;
  longint reads_checked;
  longint reads_checked_x4;
  longint reads_seen;
  longint regs_checked;
  longint lane_checked;
  longint reads_corr;
  longint reads_ue;
  bit     lane_a_check;

  initial begin
    errors              = 0;
    reads_checked       = 0;
    reads_checked_x4    = 0;
    reads_seen          = 0;
    regs_checked        = 0;
    lane_checked        = 0;
    reads_corr          = 0;
    reads_ue            = 0;
    lane_a_check        = 1;
    last_rdata          = '0;
    last_rcorr          = 0;
    last_rue            = 0;
    last_rcycle         = -1;
    last_reg            = '0;
  end

  function automatic void fail(string text);
    errors++;
    $error("scoreboard: cycle %0d: %s", cycle, text);
  endfunction

  // --------------------------------------------------------------------------
  // Expectations, entered by the host driver at command time
  // --------------------------------------------------------------------------
  // An x4 read expects its half in data[63:0] and zero above
  function automatic void expect_read(longint t, bit [127:0] data, bit corr, bit ue, bit check, string where,
                                      bit x4 = 1'b0);
    read_t r;
    r.data  = data;
    r.corr  = corr;
    r.ue    = ue;
    r.check = check;
    r.x4    = x4;
    r.where = where;
    if (reads.exists(t + UOD_RL)) fail("two reads expected in one cycle");
    reads[t + UOD_RL] = r;
  endfunction

  function automatic void expect_reg(longint t, bit [7:0] addr, bit [7:0] data, bit [7:0] care);
    reg_t r;
    r.data = data;
    r.care = care;
    r.addr = addr;
    reg_reads[t + UOD_REG_RL] = r;
  endfunction

  function automatic void expect_lane_a(longint t, bit [2:0] op, bit [4:0] bank, bit [17:0] prow, bit optional);
    lane_t l;
    l.op       = op;
    l.bank     = bank;
    l.prow     = prow;
    l.optional = optional;
    if (lane_a.exists(t + UOD_ROWA_OFS)) fail("two lane A operations expected in one cycle");
    lane_a[t + UOD_ROWA_OFS] = l;
  endfunction

  // Forget what a reset cancels
  function automatic void flush();
    reads.delete();
    reg_reads.delete();
    lane_a.delete();
  endfunction

  function automatic int pending_reads();
    return reads.size();
  endfunction

  // --------------------------------------------------------------------------
  // Compare
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      // Host read port
      if (host_rvalid === 1'b1) begin
        reads_seen++;
        if (host_rcorr === 1'b1) reads_corr++;
        if (host_rue === 1'b1) reads_ue++;
        last_rdata  = host_rdata;
        last_rcorr  = host_rcorr;
        last_rue    = host_rue;
        last_rcycle = cycle;
        if (!reads.exists(cycle)) fail("host_rvalid with no read expected");
        else begin
          if (reads[cycle].check) begin
            reads_checked++;
            if (reads[cycle].x4) reads_checked_x4++;
            if (host_rdata !== reads[cycle].data || host_rcorr !== reads[cycle].corr || host_rue !== reads[cycle].ue)
              fail($sformatf("read %s: got data %h corr %b ue %b, expected data %h corr %b ue %b",
                             reads[cycle].where, host_rdata, host_rcorr, host_rue,
                             reads[cycle].data, reads[cycle].corr, reads[cycle].ue));
          end
          reads.delete(cycle);
        end
      end else begin
        if (host_rvalid !== 1'b0) fail("host_rvalid unknown");
        else if (host_rdata !== '0 || host_rcorr !== 1'b0 || host_rue !== 1'b0)
          fail("read outputs not zero while host_rvalid is low");
        if (reads.exists(cycle)) begin
          fail($sformatf("read %s: no host_rvalid", reads[cycle].where));
          reads.delete(cycle);
        end
      end

      // Register read port
      if (reg_rvalid === 1'b1) begin
        last_reg = reg_rdata;
        if (!reg_reads.exists(cycle)) fail("reg_rvalid with no register read expected");
        else begin
          regs_checked++;
          if (((reg_rdata ^ reg_reads[cycle].data) & reg_reads[cycle].care) != 0 || $isunknown(reg_rdata))
            fail($sformatf("register %h: got %h, expected %h (compared bits %h)", reg_reads[cycle].addr,
                           reg_rdata, reg_reads[cycle].data, reg_reads[cycle].care));
          reg_reads.delete(cycle);
        end
      end else begin
        if (reg_rvalid !== 1'b0) fail("reg_rvalid unknown");
        if (reg_reads.exists(cycle)) begin
          fail($sformatf("register %h: no reg_rvalid", reg_reads[cycle].addr));
          reg_reads.delete(cycle);
        end
      end

      // Array lane A carries exactly the executed host row commands
      if (lane_a_check) begin
        if (arr_a_valid === 1'b1) begin
          if (!lane_a.exists(cycle))
            fail($sformatf("lane A op %0d bank %0d row %h with no host command", arr_a_op, arr_a_bank, arr_a_prow));
          else begin
            lane_checked++;
            if (arr_a_op !== lane_a[cycle].op || (arr_a_op != UOD_AOP_PREA && arr_a_bank !== lane_a[cycle].bank) ||
                (arr_a_op == UOD_AOP_ACT && arr_a_prow !== lane_a[cycle].prow))
              fail($sformatf("lane A op %0d bank %0d row %h, expected op %0d bank %0d row %h", arr_a_op,
                             arr_a_bank, arr_a_prow, lane_a[cycle].op, lane_a[cycle].bank, lane_a[cycle].prow));
            lane_a.delete(cycle);
          end
        end else if (lane_a.exists(cycle)) begin
          if (!lane_a[cycle].optional)
            fail($sformatf("lane A: expected op %0d bank %0d row %h", lane_a[cycle].op, lane_a[cycle].bank,
                           lane_a[cycle].prow));
          lane_a.delete(cycle);
        end
      end
    end
  end

endmodule
