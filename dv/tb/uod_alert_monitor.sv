// ============================================================================
// uod_alert_monitor.sv : alert timing, hold and back-off counts
// ============================================================================

`timescale 1ns / 1ps

module uod_alert_monitor (
    input  logic        clk,
    input  logic        rst_n,
    input  longint      cycle,
    input  logic        alert,
    input  logic        arr_a_valid,
    input  logic [ 2:0] arr_a_op,
    input  logic [ 4:0] arr_a_bank,
    input  logic [17:0] arr_a_prow,
    input  logic [11:0] arr_a_cnt_rdata
);

`include "uod_ops.vh"
`include "uod_pipe.vh"

  // Settings mirrored by the tests
  int     threshold;
  int     hold;
  int     backoff_limit;
  bit     enabled;

  // State
  longint rise_cycle;
  longint due_cycle;
  bit     act_seen;
  longint act_cycle;
  bit [4:0] act_bank;
  int     backoff_acts [32];
  longint count_episode [32];
  longint last_low;
  int     rises;
  int     max_latency;
  int     max_backoff;
  int     errors;
  bit     alert_q;

  initial begin
    threshold     = 1024;
    hold          = 64;
    backoff_limit = 8;
    enabled       = 1;
    rise_cycle    = -1;
    due_cycle     = -1;
    act_seen      = 0;
    act_cycle     = 0;
    act_bank      = '0;
    rises         = 0;
    max_latency   = 0;
    max_backoff   = 0;
    errors        = 0;
    alert_q       = 0;
    last_low      = 0;
    for (int b = 0; b < 32; b++) begin
      backoff_acts[b]  = 0;
      count_episode[b] = -1;
    end
  end

  function automatic void fail(string text);
    errors++;
    $error("alert: cycle %0d: %s", cycle, text);
  endfunction

  // Back-off counts belong to the episode that started in the cycle after
  // the alert was last seen low. The host driver reads the same counts, so
  // that it and this monitor agree on the window to the cycle.
  function automatic int backoff_count(bit [4:0] bank);
    if (alert !== 1'b1) return 0;
    if (count_episode[bank] != last_low + 1) return 0;
    return backoff_acts[bank];
  endfunction

  // A host ACT in cycle t, called at issue. Returns 1 when the ACT is beyond
  // the back-off limit of its bank.
  function automatic bit host_act(longint t, bit [4:0] bank, bit [17:0] prow);
    if (alert !== 1'b1) return 0;
    backoff_acts[bank]  = backoff_count(bank) + 1;
    count_episode[bank] = last_low + 1;
    if (backoff_acts[bank] > max_backoff) max_backoff = backoff_acts[bank];
    if (backoff_acts[bank] == backoff_limit) tb_top.u_ref.cover_hit("backoff_limit_reached");
    return backoff_acts[bank] > backoff_limit;
  endfunction

  // A MIT_PEND read returned nonzero, so the alert must be high
  function automatic void pending_seen(bit [31:0] banks);
    if ($countones(banks) >= 2) tb_top.u_ref.cover_hit("alert_two_banks_pending");
    if (banks != 0 && alert !== 1'b1) fail($sformatf("MIT_PEND reads %h while alert is low", banks));
  endfunction

  function automatic void reset_state();
    rise_cycle = -1;
    due_cycle  = -1;
    act_seen   = 0;
    alert_q    = 0;
    for (int b = 0; b < 32; b++) backoff_acts[b] = 0;
  endfunction

  always @(posedge clk) begin
    bit [10:0] count;
    int        next_count;

    if (rst_n !== 1'b1) begin
      last_low = cycle;
      if (alert !== 1'b0 && cycle >= 1) fail("alert high in reset");
      reset_state();
    end else begin
      // Alert due after a host ACT that takes its row to T
      if (act_seen) begin
        count = arr_a_cnt_rdata[10:0];
        if (^arr_a_cnt_rdata == 1'b0) next_count = (count == 11'h7FF) ? 2047 : count + 1;
        else next_count = threshold;
        if (enabled && next_count >= threshold && due_cycle < 0)
          due_cycle = act_cycle - UOD_ROWA_OFS + UOD_ALERT_LAT;
      end
      act_seen = 0;
      if (arr_a_valid === 1'b1 && arr_a_op == UOD_AOP_ACT) begin
        act_seen  = 1;
        act_cycle = cycle;
        act_bank  = arr_a_bank;
      end

      if (alert === 1'b1) begin
        if (!alert_q) begin
          rise_cycle = cycle;
          rises++;
          tb_top.u_ref.cover_hit("alert_rise");
          if (due_cycle >= 0 && cycle - (due_cycle - UOD_ALERT_LAT) > max_latency)
            max_latency = cycle - (due_cycle - UOD_ALERT_LAT);
        end
        due_cycle = -1;
      end else begin
        last_low = cycle;
        if (alert !== 1'b0) fail("alert unknown");
        if (alert_q) tb_top.u_ref.cover_hit("alert_fall");
        if (alert_q && cycle - rise_cycle < hold)
          fail($sformatf("alert held %0d cycles, MIT_HOLD is %0d", cycle - rise_cycle, hold));
        if (due_cycle >= 0 && cycle >= due_cycle)
          fail($sformatf("alert not high %0d cycles after the host ACT that reached T", UOD_ALERT_LAT));
      end
      alert_q = (alert === 1'b1);
    end
  end

endmodule
