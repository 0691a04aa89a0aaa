// ============================================================================
// uod_ref_sva.sv : slot window and lane B checker, bound into uod_ref
// ============================================================================

module uod_ref_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        cmd_slot_valid_p2,
    input logic [ 2:0] cmd_slot_op_p2,
    input logic [ 4:0] cmd_slot_bank_p2,
    input logic [11:0] reg_t_rfcab,
    input logic [11:0] reg_t_rfcsb,
    input logic [11:0] reg_t_rfm,
    input logic [11:0] reg_t_ecsm,
    input logic [11:0] reg_t_nrr,
    input logic [31:0] mit_pending,
    input logic [31:0] mit_step_busy,
    input logic [31:0] mit_held,
    input logic        reg_mit_radius2,
    input logic        ref_mit_go,
    input logic [ 4:0] ref_mit_go_bank,
    input logic [ 2:0] ref_mit_go_kind,
    input logic        ref_mit_go_radius2,
    input logic [31:0] ref_nrr_close,
    input logic        mit_lb_req,
    input logic [ 2:0] mit_lb_op,
    input logic [ 4:0] mit_lb_bank,
    input logic [17:0] mit_lb_prow,
    input logic        mit_lb_reset,
    input logic        ref_lb_mit_gnt,
    input logic [ 4:0] ecs_bank,
    input logic        ecs_busy,
    input logic        ecs_done,
    input logic        ref_ecs_go,
    input logic        ecs_lb_req,
    input logic [ 2:0] ecs_lb_op,
    input logic [ 4:0] ecs_lb_bank,
    input logic [17:0] ecs_lb_prow,
    input logic        ref_lb_ecs_gnt,
    input logic        bist_active,
    input logic        bist_bank_req,
    input logic [ 4:0] bist_bank_sel,
    input logic        bist_bank_rel,
    input logic        bist_end_req,
    input logic        ref_bist_gnt,
    input logic        ref_bist_idle,
    input logic        bist_lb_req,
    input logic [ 2:0] bist_lb_op,
    input logic [ 4:0] bist_lb_bank,
    input logic [17:0] bist_lb_prow,
    input logic        ref_lb_bist_gnt,
    input logic [31:0] ref_credit_above_zero,
    input logic        arr_b_valid,
    input logic [ 2:0] arr_b_op,
    input logic [ 4:0] arr_b_bank,
    input logic [17:0] arr_b_prow,
    input logic        ref_lb_reset,
    input logic [31:0] ref_busy,
    input logic        ref_init_done
);

  /* verilator lint_off UNUSEDPARAM */
  `include "uod_geom.vh"
  `include "uod_ops.vh"
  `include "uod_timing.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam longint NEVER = -1000;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ==========================================================================
  // Shadow windows and lane B row state
  // ==========================================================================

  // For a slot on the dispatch bus in cycle t (host cycle s = t - 2) of
  // length L, busy covers t+1 .. t+L-2 and lane B may touch the bank in
  // t+2 .. t+L+1. Row timing must be over by t+L+2.
  longint                     now;
  longint                     busy_lo            [UOD_NUM_BANKS];
  longint                     busy_hi            [UOD_NUM_BANKS];
  longint                     win_lo             [UOD_NUM_BANKS];
  longint                     win_hi             [UOD_NUM_BANKS];
  longint                     last_act           [UOD_NUM_BANKS];
  longint                     last_pre           [UOD_NUM_BANKS];
  longint                     last_ref           [UOD_NUM_BANKS];
  logic   [UOD_NUM_BANKS-1:0] row_open;
  logic   [UOD_NUM_BANKS-1:0] slot_cover;
  logic   [UOD_NUM_BANKS-1:0] busy_model;
  logic   [UOD_NUM_BANKS-1:0] end_bad;
  logic   [UOD_NUM_BANKS-1:0] end_cycle;
  logic   [             11:0] slot_len;
  logic                       in_window;
  logic                       go_in_window;
  logic                       timing_ok;
  logic                       ecs_job;
  logic   [   UOD_BANK_W-1:0] ecs_job_bank;
  logic                       ecs_bank_pending_q;
  logic   [   UOD_BANK_W-1:0] ecs_bank_q;
  logic                       test_q;

  always_comb begin
    slot_cover = '0;
    if (cmd_slot_valid_p2) begin
      case (cmd_slot_op_p2)
        UOD_SLOT_RFM, UOD_SLOT_NRR: slot_cover[cmd_slot_bank_p2] = 1'b1;
        UOD_SLOT_REFSB: begin
          for (int group = 0; group < UOD_NUM_BG; group++) begin
            slot_cover[group*UOD_NUM_BA+int'(cmd_slot_bank_p2[UOD_BA_W-1:0])] = 1'b1;
          end
        end
        default: slot_cover = '1;
      endcase
    end

    case (cmd_slot_op_p2)
      UOD_SLOT_REFAB: slot_len = reg_t_rfcab;
      UOD_SLOT_REFSB: slot_len = reg_t_rfcsb;
      UOD_SLOT_RFM:   slot_len = reg_t_rfm;
      UOD_SLOT_NRR:   slot_len = reg_t_nrr;
      default:        slot_len = reg_t_ecsm;
    endcase

    for (int bank = 0; bank < UOD_NUM_BANKS; bank++) begin
      busy_model[bank] = (now >= busy_lo[bank]) && (now <= busy_hi[bank]);
      end_cycle[bank] = (now == win_hi[bank] + 1);
      end_bad[bank]    = row_open[bank] || (now - last_pre[bank] < UOD_ARR_TRP)
          || (now - last_ref[bank] < UOD_ARR_TREF);
    end

    in_window = (now >= win_lo[arr_b_bank]) && (now <= win_hi[arr_b_bank]) || test_q;
    go_in_window = (now + 2 >= win_lo[ref_mit_go_bank]) && (now <= win_hi[ref_mit_go_bank])
        || test_q;

    case (arr_b_op)
      UOD_AOP_ACT:
      timing_ok = !row_open[arr_b_bank] && (now - last_pre[arr_b_bank] >= UOD_ARR_TRP)
          && (now - last_ref[arr_b_bank] >= UOD_ARR_TREF);
      UOD_AOP_PRE: timing_ok = row_open[arr_b_bank] && (now - last_act[arr_b_bank] >= UOD_ARR_TRAS);
      UOD_AOP_REF, UOD_AOP_REFCLR:
      timing_ok = !row_open[arr_b_bank] && (now - last_pre[arr_b_bank] >= UOD_ARR_TRP)
          && (now - last_ref[arr_b_bank] >= UOD_ARR_TREF);
      default: timing_ok = 1'b0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now                <= 0;
      row_open           <= '0;
      ecs_job            <= 1'b0;
      ecs_job_bank       <= '0;
      ecs_bank_pending_q <= 1'b0;
      ecs_bank_q         <= '0;
      test_q             <= 1'b0;
      for (int bank = 0; bank < UOD_NUM_BANKS; bank++) begin
        busy_lo[bank]  <= NEVER;
        busy_hi[bank]  <= NEVER - 1;
        win_lo[bank]   <= NEVER;
        win_hi[bank]   <= NEVER - 1;
        last_act[bank] <= NEVER;
        last_pre[bank] <= NEVER;
        last_ref[bank] <= NEVER;
      end
    end else begin
      now <= now + 1;
      for (int bank = 0; bank < UOD_NUM_BANKS; bank++) begin
        if (slot_cover[bank]) begin
          busy_lo[bank] <= now + 1;
          busy_hi[bank] <= now + longint'(slot_len) - 2;
          win_lo[bank]  <= now + 2;
          win_hi[bank]  <= now + longint'(slot_len) + 1;
        end
      end
      if (arr_b_valid) begin
        case (arr_b_op)
          UOD_AOP_ACT: begin
            row_open[arr_b_bank] <= 1'b1;
            last_act[arr_b_bank] <= now;
          end
          UOD_AOP_PRE: begin
            row_open[arr_b_bank] <= 1'b0;
            last_pre[arr_b_bank] <= now;
          end
          default: last_ref[arr_b_bank] <= now;
        endcase
      end
      if (ref_ecs_go) begin
        ecs_job      <= 1'b1;
        ecs_job_bank <= ecs_bank_q;
      end else if (ecs_done) begin
        ecs_job <= 1'b0;
      end
      ecs_bank_pending_q <= mit_pending[ecs_bank];
      ecs_bank_q         <= ecs_bank;
      test_q             <= bist_active;
    end
  end

  // ==========================================================================
  // Slot windows
  // ==========================================================================

  a_busy_window :
  assert property (ref_busy == busy_model)
  else $error("busy vector differs from the slot windows");

  a_op_in_window :
  assert property (arr_b_valid && arr_b_op != UOD_AOP_REFCLR |-> in_window)
  else $error("lane B op to bank %0d outside its slot window", arr_b_bank);

  a_slot_end_closed :
  assert property ((end_cycle & end_bad) == '0)
  else $error("slot ended with a bank open or inside its row timing");

  a_row_timing :
  assert property (arr_b_valid |-> timing_ok)
  else $error("lane B op to bank %0d breaks the array row timing", arr_b_bank);

  a_ref_group :
  assert property (arr_b_valid && (arr_b_op == UOD_AOP_REF || arr_b_op == UOD_AOP_REFCLR) |->
      arr_b_prow[UOD_PROW_W-1:UOD_GROUP_W] == '0 && arr_b_prow[UOD_GROUP_W-1:0] <= UOD_SPARE_GROUP)
  else $error("refresh op with a group outside the bank");

  // ==========================================================================
  // Jobs
  // ==========================================================================

  a_mit_go_window :
  assert property (ref_mit_go |-> go_in_window)
  else $error("mitigation go for bank %0d outside its slot", ref_mit_go_bank);

  a_mit_go_idle :
  assert property (ref_mit_go |-> !mit_step_busy[ref_mit_go_bank])
  else $error("mitigation go for a bank with a running step");

  // The admission is sized for the radius of the cycle before the decision
  a_mit_go_radius :
  assert property (ref_mit_go |-> ref_mit_go_radius2 == $past(reg_mit_radius2, 2))
  else $error("mitigation go with a radius other than the one admitted");

  a_mit_go_not_ecs :
  assert property (ref_mit_go && ecs_job |-> ref_mit_go_bank != ecs_job_bank)
  else $error("mitigation go for the bank of the running ECS job");

  a_ecs_go_idle :
  assert property (ref_ecs_go |-> !ecs_busy && !ecs_job)
  else $error("ECS go while a chunk runs");

  a_ecs_go_no_pending :
  assert property (ref_ecs_go |-> !ecs_bank_pending_q)
  else $error("ECS go for a bank with pending mitigation work");

  a_ecs_go_no_step :
  assert property (ref_ecs_go |-> !mit_step_busy[ecs_bank_q])
  else $error("ECS go for a bank with a running step");

  a_mit_req_in_step :
  assert property (mit_lb_req |-> mit_step_busy[mit_lb_bank])
  else $error("mitigation request outside a step");

  a_ecs_req_in_job :
  assert property (ecs_lb_req |-> ecs_busy)
  else $error("ECS request outside a chunk");

  // ==========================================================================
  // Neighbor refresh slots and held requests
  // ==========================================================================

  // Each bank's slot kind and the jobs started in it. The last cycle of a
  // slot on the dispatch bus in cycle t is t+L, where an NRR slot without a
  // job is closed.
  logic   [              2:0] kind_m         [UOD_NUM_BANKS];
  longint                     close_at       [UOD_NUM_BANKS];
  int                         jobs_m         [UOD_NUM_BANKS];
  logic   [UOD_NUM_BANKS-1:0] close_due;
  logic   [UOD_NUM_BANKS-1:0] nrr_second_job;
  logic                       held_wait;
  logic   [   UOD_BANK_W-1:0] held_bank;
  logic   [              2:0] held_slot;
  logic   [              2:0] held_age;
  logic                       held_run;

  always_comb begin
    for (int bank = 0; bank < UOD_NUM_BANKS; bank++) begin
      close_due[bank] = kind_m[bank] == UOD_SLOT_NRR && now == close_at[bank] && jobs_m[bank] == 0;
      nrr_second_job[bank] = kind_m[bank] == UOD_SLOT_NRR && jobs_m[bank] != 0 &&
          ((ref_mit_go && ref_mit_go_bank == bank) || (ref_ecs_go && ecs_bank_q == bank));
    end
    held_run = held_wait && !mit_held[held_bank];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_wait <= 1'b0;
      held_bank <= '0;
      held_slot <= '0;
      held_age  <= '0;
      for (int bank = 0; bank < UOD_NUM_BANKS; bank++) begin
        kind_m[bank]   <= UOD_SLOT_REFAB;
        close_at[bank] <= NEVER;
        jobs_m[bank]   <= 0;
      end
    end else begin
      for (int bank = 0; bank < UOD_NUM_BANKS; bank++) begin
        if (bist_active) begin
          kind_m[bank] <= UOD_SLOT_TEST;
        end else if (slot_cover[bank]) begin
          kind_m[bank]   <= cmd_slot_op_p2;
          close_at[bank] <= now + longint'(slot_len);
          jobs_m[bank]   <= 0;
        end else if ((ref_mit_go && ref_mit_go_bank == bank) ||
                     (ref_ecs_go && ecs_bank_q == bank)) begin
          jobs_m[bank] <= jobs_m[bank] + 1;
        end
      end

      // A held step releases the holder two cycles after its go, unless
      // pending work came first
      if (ref_mit_go && ref_mit_go_kind == UOD_MJOB_HELD) begin
        held_wait <= 1'b1;
        held_bank <= ref_mit_go_bank;
        held_slot <= kind_m[ref_mit_go_bank];
        held_age  <= '0;
      end else if (held_run || held_age == 3'd4) begin
        held_wait <= 1'b0;
      end else if (held_wait) begin
        held_age <= held_age + 3'd1;
      end
    end
  end

  a_nrr_close_due :
  assert property (ref_nrr_close == close_due)
  else
    $error(
        "NRR close %08h differs from the NRR slots ending without a job %08h",
        $sampled(
            ref_nrr_close
        ),
        $sampled(
            close_due
        )
    );

  a_nrr_one_job :
  assert property (nrr_second_job == '0)
  else $error("second job started in an NRR slot");

  a_nrr_no_ecs :
  assert property (ref_ecs_go |-> kind_m[ecs_bank_q] != UOD_SLOT_NRR)
  else $error("ECS chunk started in an NRR slot");

  a_go_kind :
  assert property (ref_mit_go |-> (kind_m[ref_mit_go_bank] == UOD_SLOT_NRR) == (
      ref_mit_go_kind == UOD_MJOB_NRR) && (kind_m[ref_mit_go_bank] == UOD_SLOT_RFM) == (
      ref_mit_go_kind == UOD_MJOB_RFM))
  else
    $error(
        "step kind %0d in a slot of kind %0d",
        $sampled(
            ref_mit_go_kind
        ),
        $sampled(
            kind_m[ref_mit_go_bank]
        )
    );

  a_held_in_refresh :
  assert property (ref_mit_go && ref_mit_go_kind == UOD_MJOB_HELD |->
      (kind_m[ref_mit_go_bank] == UOD_SLOT_REFAB || kind_m[ref_mit_go_bank] == UOD_SLOT_REFSB) &&
      mit_held[ref_mit_go_bank])
  else $error("held step outside a REFAB or REFSB slot or without a held request");

  a_ecs_not_held :
  assert property (ref_ecs_go && mit_held[ecs_bank_q] && !ecs_bank_pending_q |->
      kind_m[ecs_bank_q] == UOD_SLOT_ECSM)
  else $error("ECS chunk chosen ahead of a held request");

  c_nrr_closed :
  cover property (ref_nrr_close != '0);
  c_held_refab :
  cover property (held_run && held_slot == UOD_SLOT_REFAB);
  c_held_refsb :
  cover property (held_run && held_slot == UOD_SLOT_REFSB);

  // ==========================================================================
  // Arbiter and requesters
  // ==========================================================================

  a_one_gnt :
  assert property (!(ref_lb_mit_gnt && ref_lb_ecs_gnt))
  else $error("two lane B grants in one cycle");

  a_mit_gnt_req :
  assert property (ref_lb_mit_gnt |-> mit_lb_req)
  else $error("mitigation grant without a request");

  a_ecs_gnt_req :
  assert property (ref_lb_ecs_gnt |-> ecs_lb_req)
  else $error("ECS grant without a request");

  a_mit_hold :
  assert property (mit_lb_req && !ref_lb_mit_gnt |=> mit_lb_req && $stable(
      mit_lb_op
  ) && $stable(
      mit_lb_bank
  ) && $stable(
      mit_lb_prow
  ) && $stable(
      mit_lb_reset
  ))
  else $error("mitigation request changed before its grant");

  a_ecs_hold :
  assert property (ecs_lb_req && !ref_lb_ecs_gnt |=> ecs_lb_req && $stable(
      ecs_lb_op
  ) && $stable(
      ecs_lb_bank
  ) && $stable(
      ecs_lb_prow
  ))
  else $error("ECS request changed before its grant");

  // Three requesters under round robin: a held request waits at most two.
  // The refresh engine goes first during a self-test period.
  a_mit_served :
  assert property (mit_lb_req && !bist_active |-> ##[0:2] ref_lb_mit_gnt)
  else $error("mitigation request not served within three cycles");

  a_ecs_served :
  assert property (ecs_lb_req && !bist_active |-> ##[0:2] ref_lb_ecs_gnt)
  else $error("ECS request not served within three cycles");

  a_mit_drive :
  assert property (ref_lb_mit_gnt |=> arr_b_valid && arr_b_op == $past(
      mit_lb_op
  ) && arr_b_bank == $past(
      mit_lb_bank
  ) && arr_b_prow == $past(
      mit_lb_prow
  ) && ref_lb_reset == ($past(
      mit_lb_reset
  ) && $past(
      mit_lb_op
  ) == UOD_AOP_ACT))
  else $error("granted mitigation op not on lane B in the next cycle");

  a_ecs_drive :
  assert property (ref_lb_ecs_gnt |=> arr_b_valid && arr_b_op == $past(
      ecs_lb_op
  ) && arr_b_bank == $past(
      ecs_lb_bank
  ) && arr_b_prow == $past(
      ecs_lb_prow
  ) && !ref_lb_reset)
  else $error("granted ECS op not on lane B in the next cycle");

  // ==========================================================================
  // Self-test period
  // ==========================================================================

  // The march holds one bank at a time, from its grant to its release
  logic                     march_on;
  logic [   UOD_BANK_W-1:0] march_bank;
  logic [UOD_NUM_BANKS-1:0] credit_q;
  logic                     idle_hold_ok;

  always_comb begin
    idle_hold_ok = 1'b1;
    for (int bank = 0; bank < UOD_NUM_BANKS; bank++) begin
      if (now - last_ref[bank] < UOD_ARR_TREF - 3) idle_hold_ok = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      march_on   <= 1'b0;
      march_bank <= '0;
      credit_q   <= '0;
    end else begin
      if (ref_bist_gnt) begin
        march_on   <= 1'b1;
        march_bank <= bist_bank_sel;
      end else if (bist_bank_rel || !bist_active) begin
        march_on <= 1'b0;
      end
      credit_q <= ref_credit_above_zero;
    end
  end

  a_bist_gnt_ok :
  assert property (ref_bist_gnt |-> bist_active && bist_bank_req && !bist_end_req && !march_on &&
      !ref_credit_above_zero[bist_bank_sel] && !mit_pending[bist_bank_sel] &&
      !mit_step_busy[bist_bank_sel])
  else $error("march granted bank %0d against the period's rules", bist_bank_sel);

  a_bist_rel_held :
  assert property (bist_bank_rel |-> march_on)
  else $error("march released a bank it did not hold");

  a_bist_req_held_bank :
  assert property (bist_lb_req |-> march_on && bist_lb_bank == march_bank)
  else $error("march lane B request outside the bank it holds");

  a_step_not_march :
  assert property (ref_mit_go && march_on |-> ref_mit_go_bank != march_bank)
  else $error("mitigation go for the bank that the march holds");

  a_test_step_kind :
  assert property (ref_mit_go && test_q |-> ref_mit_go_kind == UOD_MJOB_PENDING &&
      !credit_q[ref_mit_go_bank])
  else $error("step in the period of a kind other than pending, or ahead of a due refresh");

  a_test_no_ecs :
  assert property (bist_active |-> !ref_ecs_go && !ref_lb_ecs_gnt)
  else $error("ECS work in the self-test period");

  a_bist_gnt_req :
  assert property (ref_lb_bist_gnt |-> bist_lb_req && bist_active)
  else $error("march lane B grant without a request");

  a_bist_hold :
  assert property (bist_lb_req && !ref_lb_bist_gnt |=> bist_lb_req && $stable(
      bist_lb_op
  ) && $stable(
      bist_lb_bank
  ) && $stable(
      bist_lb_prow
  ))
  else $error("march request changed before its grant");

  a_bist_drive :
  assert property (ref_lb_bist_gnt |=> arr_b_valid && arr_b_op == $past(
      bist_lb_op
  ) && arr_b_bank == $past(
      bist_lb_bank
  ) && arr_b_prow == $past(
      bist_lb_prow
  ) && !ref_lb_reset)
  else $error("granted march op not on lane B in the next cycle");

  a_end_no_start :
  assert property (bist_end_req && $past(bist_end_req) |-> !ref_bist_gnt && !ref_mit_go)
  else $error("job started after the end request");

  // A host ACT reaches lane A at least four cycles after the idle level
  a_idle_quiet :
  assert property (ref_bist_idle |-> row_open == '0 && mit_step_busy == '0 && !march_on &&
      idle_hold_ok)
  else $error("period idle with a row open, a step running or a REF hold not over");

  a_idle_lane_b :
  assert property (ref_bist_idle |=> !arr_b_valid)
  else $error("lane B op after the period went idle");

  a_test_busy_low :
  assert property (bist_active |-> ref_busy == '0)
  else $error("busy vector set in the self-test period");

  c_bist_idle :
  cover property (ref_bist_idle);
  c_test_step :
  cover property (ref_mit_go && test_q);

  // ==========================================================================
  // Initialization and reset
  // ==========================================================================

  a_init_level :
  assert property ($past(ref_init_done) |-> ref_init_done)
  else $error("counter initialization done fell");

  a_refclr_before_done :
  assert property (arr_b_valid && arr_b_op == UOD_AOP_REFCLR |-> !ref_init_done)
  else $error("REFCLR after the initialization sweep");

  a_slot_after_init :
  assert property (cmd_slot_valid_p2 |-> ref_init_done)
  else $error("slot command before the initialization sweep ended");

  // Quiet from the second edge in reset, because from a random start the
  // synchronized reset can be low from time zero, so that no falling edge
  // resets the flops and they take their reset value only at the first edge.
  // The guard is a checker variable with an initial value, so that it is low
  // at the first edge whatever the start state of the flops around it.
  bit reset_seen = 1'b0;

  always @(posedge clk) reset_seen <= !rst_n;

  always @(posedge clk) begin
    if (!rst_n && reset_seen) begin
      a_reset_quiet :
      assert (!arr_b_valid && !ref_mit_go && !ref_ecs_go && ref_busy == '0 && !ref_init_done)
      else $error("lane B, go or busy active during reset");
    end
  end

endmodule

bind uod_ref uod_ref_sva u_ref_sva (.*);
