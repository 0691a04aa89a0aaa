// ============================================================================
// uod_trn_sva.sv : transparency counter checker, bound into uod_trn
// ============================================================================

module uod_trn_sva #(
    parameter int COUNT_W = 24,
    parameter int PASS_W  = 16
) (
    input logic               clk,
    input logic               rst_n,
    input logic [        6:0] reg_ecs_rthr,
    input logic               reg_trn_clear,
    input logic               ecs_ev_cw_valid,
    input logic               ecs_ev_cw_corr,
    input logic               ecs_ev_cw_ue,
    input logic               ecs_ev_row_valid,
    input logic               ecs_ev_pass_end,
    input logic [COUNT_W-1:0] trn_live_ec,
    input logic [COUNT_W-1:0] trn_live_ue,
    input logic               trn_live_found,
    input logic [        6:0] trn_live_cnt,
    input logic [COUNT_W-1:0] trn_ec,
    input logic [COUNT_W-1:0] trn_ue,
    input logic [        6:0] trn_rowcnt,
    input logic [ PASS_W-1:0] trn_passcnt
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire restart = reg_trn_clear || ecs_ev_pass_end;

  // Live counts move by at most one and never wrap
  a_ec_step :
  assert property (!restart |=> trn_live_ec == $past(
      trn_live_ec
  ) + ($past(
      ecs_ev_cw_valid && ecs_ev_cw_corr
  ) && !$past(
      &trn_live_ec
  )))
  else $error("corrected count wrapped or skipped");

  a_ue_step :
  assert property (!restart |=> trn_live_ue == $past(
      trn_live_ue
  ) + ($past(
      ecs_ev_cw_valid && ecs_ev_cw_ue
  ) && !$past(
      &trn_live_ue
  )))
  else $error("uncorrectable count wrapped or skipped");

  a_restart_live :
  assert property (restart |=> trn_live_ec == '0 && trn_live_ue == '0 && !trn_live_found)
  else $error("live values not restarted");

  // Worst row
  a_worst_thr :
  assert property (trn_live_found |-> trn_live_cnt >= $past(reg_ecs_rthr) || $stable(trn_live_cnt))
  else $error("worst row below the threshold");

  a_worst_grows :
  assert property (!$past(restart) && $past(trn_live_found) |-> trn_live_cnt >= $past(trn_live_cnt))
  else $error("worst row tally fell without a restart");

  a_none_zero :
  assert property (!trn_live_found |-> trn_live_cnt == '0)
  else $error("worst row tally without a row");

  // Snapshot and pass counter
  a_snap_stable :
  assert property (!$past(
      restart
  ) |-> $stable(
      trn_ec
  ) && $stable(
      trn_ue
  ) && $stable(
      trn_rowcnt
  ) && $stable(
      trn_passcnt
  ))
  else $error("snapshot changed without a pass end or clear");

  a_clear_zero :
  assert property (reg_trn_clear |=>
      trn_ec == '0 && trn_ue == '0 && trn_rowcnt == '0 && trn_passcnt == '0)
  else $error("clear left a value");

  a_pass_count :
  assert property (ecs_ev_pass_end && !reg_trn_clear |=> trn_passcnt == $past(
      trn_passcnt
  ) + !$past(
      &trn_passcnt
  ))
  else $error("pass counter wrapped or skipped");

  c_clear_meets_end :
  cover property (reg_trn_clear && ecs_ev_pass_end);
  c_row_taken :
  cover property (ecs_ev_row_valid ##1 trn_live_found);

endmodule

bind uod_trn uod_trn_sva #(
    .COUNT_W(COUNT_W),
    .PASS_W (PASS_W)
) u_trn_sva (.*);
