// ============================================================================
// uod_cmd_sva.sv : dispatch and violation checker, bound into uod_cmd
// ============================================================================

module uod_cmd_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        org_x4,
    input logic        host_row_valid,
    input logic [ 2:0] host_row_op,
    input logic [ 2:0] host_row_bg,
    input logic [ 1:0] host_row_ba,
    input logic [16:0] host_row_row,
    input logic        host_col_valid,
    input logic [ 6:0] host_col_col,
    input logic [ 6:0] reg_viol_clr,
    input logic [31:0] ref_busy,
    input logic [31:0] row_rtab_refuse,
    input logic        row_rtab_untrust_valid,
    input logic [ 4:0] row_rtab_untrust_bank,
    input logic        mit_bo_viol_valid,
    input logic        ref_ref_viol_valid,
    input logic        cmd_row_valid_p2,
    input logic [ 2:0] cmd_row_op_p2,
    input logic [ 4:0] cmd_row_bank_p2,
    input logic [16:0] cmd_row_row_p2,
    input logic        cmd_slot_valid_p2,
    input logic [ 2:0] cmd_slot_op_p2,
    input logic [ 4:0] cmd_slot_bank_p2,
    input logic        cmd_nrr_valid_p2,
    input logic        cmd_col_valid_p2,
    input logic [ 1:0] cmd_col_op_p2,
    input logic [ 4:0] cmd_col_bank_p2,
    input logic [16:0] cmd_col_row_p2,
    input logic [ 5:0] cmd_col_col_p2,
    input logic        cmd_col_half_p2,
    input logic        cmd_org_x4,
    input logic [ 6:0] cmd_viol_flags,
    input logic        cmd_viol_first_valid,
    input logic [31:0] cmd_open_banks,
    input logic        cmd_row_nrr_p1,
    input logic        cmd_row_init_viol_p1,
    input logic        cmd_row_slot_viol_p1,
    input logic        cmd_row_state_viol_p1,
    input logic        cmd_row_table_viol_p1,
    input logic        cmd_col_table_viol_p1,
    input logic [31:0] cmd_untrust_q
);

  /* verilator lint_off UNUSEDPARAM */
  `include "uod_geom.vh"
  `include "uod_ops.vh"
  /* verilator lint_on UNUSEDPARAM */

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ==========================================================================
  // Shadow state from the dispatch buses
  // ==========================================================================

  logic [UOD_NUM_BANKS-1:0] row_cover;
  logic [UOD_NUM_BANKS-1:0] slot_cover;
  logic [UOD_NUM_BANKS-1:0] busy_prev;
  logic [UOD_NUM_BANKS-1:0] open_prev;
  logic [UOD_NUM_BANKS-1:0] open_shadow;
  logic [UOD_NUM_BANKS-1:0] open_shadow_next;
  logic [    UOD_ROW_W-1:0] row_shadow       [UOD_NUM_BANKS];
  logic                     lane_prev;
  logic                     lane_prev2;

  always_comb begin
    row_cover = '0;
    if (cmd_row_valid_p2) begin
      if (cmd_row_op_p2 == UOD_AOP_PREA) row_cover = '1;
      else row_cover[cmd_row_bank_p2] = 1'b1;
    end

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

    open_shadow_next = open_shadow;
    if (cmd_row_valid_p2) begin
      case (cmd_row_op_p2)
        UOD_AOP_ACT:  open_shadow_next[cmd_row_bank_p2] = 1'b1;
        UOD_AOP_PRE:  open_shadow_next[cmd_row_bank_p2] = 1'b0;
        UOD_AOP_PREA: open_shadow_next = '0;
        default:      ;
      endcase
    end
  end

  // Busy as the check cycle saw it: ref_busy plus the slot on the bus
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_prev   <= '0;
      open_prev   <= '0;
      open_shadow <= '0;
      lane_prev   <= 1'b0;
      lane_prev2  <= 1'b0;
      for (int bank = 0; bank < UOD_NUM_BANKS; bank++) row_shadow[bank] <= '0;
    end else begin
      busy_prev   <= ref_busy | slot_cover;
      open_prev   <= cmd_open_banks;
      open_shadow <= open_shadow_next;
      lane_prev   <= host_row_valid | host_col_valid;
      lane_prev2  <= lane_prev;
      if (cmd_row_valid_p2 && cmd_row_op_p2 == UOD_AOP_ACT) begin
        row_shadow[cmd_row_bank_p2] <= cmd_row_row_p2;
      end
    end
  end

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  a_row_not_busy :
  assert property ((row_cover & busy_prev) == '0)
  else $error("row command dispatched to a bank inside a slot");

  a_col_not_busy :
  assert property (cmd_col_valid_p2 |-> !busy_prev[cmd_col_bank_p2])
  else $error("column command dispatched to a bank inside a slot");

  a_slot_not_busy :
  assert property ((slot_cover & busy_prev) == '0)
  else $error("slot command dispatched over a busy bank");

  a_col_open :
  assert property (cmd_col_valid_p2 |-> open_prev[cmd_col_bank_p2])
  else $error("column command dispatched to a closed bank");

  a_col_row_tag :
  assert property (cmd_col_valid_p2 |-> cmd_col_row_p2 == row_shadow[cmd_col_bank_p2])
  else $error("column command tagged with a row other than the open one");

  a_one_row_lane :
  assert property (!(cmd_row_valid_p2 && cmd_slot_valid_p2))
  else $error("row and slot buses both carry a command");

  a_open_map :
  assert property (cmd_open_banks == open_shadow_next)
  else $error("open-bank map differs from the dispatched row commands");

  a_act_closed :
  assert property (cmd_row_valid_p2 && cmd_row_op_p2 == UOD_AOP_ACT |->
      !open_shadow[cmd_row_bank_p2])
  else $error("ACT dispatched to an open bank");

  a_slot_closed :
  assert property ((slot_cover & open_shadow) == '0)
  else $error("slot command dispatched over an open bank");

  // ==========================================================================
  // Array floors of PRE and slot commands
  // ==========================================================================

  // Lane A and the write lanes keep the dispatch order, so the buses of cycle
  // 2 stand for the array. A bank owes a write for one cycle after its ACT or
  // write is dispatched, and in the cycle of the write itself.
  logic [UOD_NUM_BANKS-1:0] act_cover;
  logic [UOD_NUM_BANKS-1:0] close_cover;
  logic [UOD_NUM_BANKS-1:0] write_cover;
  logic [UOD_NUM_BANKS-1:0] owed_prev;
  logic [UOD_NUM_BANKS-1:0] closed_prev;
  logic [UOD_NUM_BANKS-1:0] written_prev;
  logic [UOD_NUM_BANKS-1:0] written_prev2;
  logic [UOD_NUM_BANKS-1:0] closed_prev2;

  always_comb begin
    act_cover   = '0;
    close_cover = '0;
    write_cover = '0;
    if (cmd_row_valid_p2 && cmd_row_op_p2 == UOD_AOP_ACT) act_cover[cmd_row_bank_p2] = 1'b1;
    if (cmd_row_valid_p2 && cmd_row_op_p2 != UOD_AOP_ACT) close_cover = row_cover;
    if (cmd_col_valid_p2 && cmd_col_op_p2 != UOD_COP_RD) write_cover[cmd_col_bank_p2] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_prev     <= '0;
      closed_prev   <= '0;
      written_prev  <= '0;
      written_prev2 <= '0;
      closed_prev2  <= '0;
    end else begin
      owed_prev     <= act_cover | write_cover;
      closed_prev   <= close_cover;
      written_prev  <= write_cover;
      written_prev2 <= written_prev;
      closed_prev2  <= closed_prev;
    end
  end

  a_pre_owed_write :
  assert property ((close_cover & (owed_prev | write_cover)) == '0)
  else $error("PRE or PREA dispatched before a write its bank owes the array");

  a_slot_after_pre :
  assert property ((slot_cover & closed_prev) == '0)
  else $error("slot command dispatched one cycle after a PRE or PREA of a covered bank");

  c_pre_write_gap2 :
  cover property ((close_cover & written_prev2) != '0);

  c_slot_pre_gap2 :
  cover property ((slot_cover & closed_prev2) != '0);

  // ==========================================================================
  // Hard-table refusal and untrusted rows
  // ==========================================================================

  // The untrusted map is rebuilt from the row unit's pulses and the open map:
  // a pulse marks its bank, and the mark lasts while the bank stays open.
  logic [UOD_NUM_BANKS-1:0] untrust_pulse;
  logic [UOD_NUM_BANKS-1:0] untrust_held;
  logic [UOD_NUM_BANKS-1:0] untrust_shadow;
  logic [UOD_NUM_BANKS-1:0] untrust_seen_prev;
  logic [UOD_NUM_BANKS-1:0] refuse_prev;

  always_comb begin
    untrust_pulse = '0;
    if (row_rtab_untrust_valid) untrust_pulse[row_rtab_untrust_bank] = 1'b1;
  end

  assign untrust_shadow = untrust_held & cmd_open_banks;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      untrust_held      <= '0;
      untrust_seen_prev <= '0;
      refuse_prev       <= '0;
    end else begin
      untrust_held      <= untrust_shadow | untrust_pulse;
      untrust_seen_prev <= untrust_shadow | untrust_pulse;
      refuse_prev       <= row_rtab_refuse;
    end
  end

  a_untrust_map :
  assert property (cmd_untrust_q == untrust_shadow)
  else $error("untrusted map differs from the pulses and the open banks");

  a_untrust_open :
  assert property ((cmd_untrust_q & ~cmd_open_banks) == '0)
  else $error("untrusted mark on a closed bank");

  a_col_trusted :
  assert property (cmd_col_valid_p2 |-> !untrust_seen_prev[cmd_col_bank_p2])
  else $error("column command dispatched to an untrusted row");

  a_act_not_refused :
  assert property (cmd_row_valid_p2 && cmd_row_op_p2 == UOD_AOP_ACT |->
      !refuse_prev[cmd_row_bank_p2])
  else $error("ACT dispatched to a bank that refuses it");

  a_nrr_not_refused :
  assert property (cmd_nrr_valid_p2 |-> !refuse_prev[cmd_row_bank_p2])
  else $error("NRR dispatched to a bank that refuses it");

  c_act_refused :
  cover property (cmd_row_table_viol_p1 && !cmd_row_nrr_p1);

  c_nrr_refused :
  cover property (cmd_row_table_viol_p1 && cmd_row_nrr_p1);

  c_col_untrusted_pulse :
  cover property (cmd_col_table_viol_p1 && row_rtab_untrust_valid);

  c_col_untrusted_mark :
  cover property (cmd_col_table_viol_p1 && !row_rtab_untrust_valid);

  // ==========================================================================
  // Neighbor refresh
  // ==========================================================================

  logic host_nrr;
  assign host_nrr = host_row_valid && host_row_op == UOD_ROP_NRR;

  a_nrr_no_row :
  assert property (host_nrr |-> ##2 !cmd_row_valid_p2)
  else $error("NRR raised the row dispatch");

  a_nrr_with_slot :
  assert property (cmd_nrr_valid_p2 |-> cmd_slot_valid_p2 && cmd_slot_op_p2 == UOD_SLOT_NRR &&
      cmd_slot_bank_p2 == cmd_row_bank_p2)
  else $error("NRR row lookup without its slot on the same bank");

  a_nrr_slot_has_lookup :
  assert property (cmd_slot_valid_p2 && cmd_slot_op_p2 == UOD_SLOT_NRR |-> cmd_nrr_valid_p2)
  else $error("NRR slot dispatched without its row lookup");

  a_nrr_from_host :
  assert property (cmd_nrr_valid_p2 |-> $past(host_nrr, 2) &&
      cmd_row_bank_p2 == $past({host_row_bg, host_row_ba}, 2) &&
      cmd_row_row_p2 == $past(host_row_row, 2))
  else $error("NRR row lookup differs from the host command two cycles before");

  c_nrr_accepted :
  cover property (cmd_nrr_valid_p2);

  c_nrr_drop_init :
  cover property (cmd_row_nrr_p1 && cmd_row_init_viol_p1);

  c_nrr_drop_slot :
  cover property (cmd_row_nrr_p1 && cmd_row_slot_viol_p1);

  c_nrr_drop_state :
  cover property (cmd_row_nrr_p1 && cmd_row_state_viol_p1);

  // ==========================================================================
  // Organization strap and column decode
  // ==========================================================================

  logic                      started;
  logic                      org_first;
  logic                      org_prev;
  logic [UOD_HOST_COL_W-1:0] col_prev;
  logic [UOD_HOST_COL_W-1:0] col_prev2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started   <= 1'b0;
      org_first <= 1'b0;
      org_prev  <= 1'b0;
      col_prev  <= '0;
      col_prev2 <= '0;
    end else begin
      started   <= 1'b1;
      if (!started) org_first <= org_x4;
      org_prev  <= cmd_org_x4;
      col_prev  <= host_col_col;
      col_prev2 <= col_prev;
    end
  end

  a_org_reset_value :
  assert property (!started |-> !cmd_org_x4)
  else $error("captured organization not x8 in the first cycle after reset");

  // The strap of the first cycle is kept here, because an attempt that
  // starts on the edge that ends reset is disabled in one simulator and not
  // in the other.
  a_org_capture :
  assert property (started |-> cmd_org_x4 == org_first)
  else $error("captured organization differs from the strap of the first cycle after reset");

  a_org_hold :
  assert property (started |=> $stable(cmd_org_x4))
  else $error("captured organization changed without a reset");

  a_half_x8 :
  assert property (!cmd_org_x4 |-> !cmd_col_half_p2)
  else $error("half bit set in the x8 organization");

  a_col_codeword :
  assert property (cmd_col_valid_p2 |-> cmd_col_col_p2 == (org_prev ?
      col_prev2[UOD_HOST_COL_W-1:1] : col_prev2[UOD_COL_W-1:0]))
  else $error("codeword index taken from the wrong column bits");

  a_col_half :
  assert property (cmd_col_valid_p2 |-> cmd_col_half_p2 == (org_prev && col_prev2[0]))
  else $error("half bit differs from the host column");

  c_org_pin_moved :
  cover property (started && org_x4 != cmd_org_x4);

  // ==========================================================================
  // Violation flags
  // ==========================================================================

  for (genvar index = 0; index < UOD_NUM_VIOL; index++) begin : g_flag
    a_sticky :
    assert property ($past(
        cmd_viol_flags[index]
    ) && !$past(
        reg_viol_clr[index]
    ) |-> cmd_viol_flags[index])
    else $error("violation flag %0d fell without a clear", index);
  end

  for (genvar index = 0; index < UOD_NUM_VIOL; index++) begin : g_lane_flag
    if (index != UOD_VIOL_BACKOFF && index != UOD_VIOL_REFRESH) begin : g_lane
      a_lane_cause :
      assert property ($rose(cmd_viol_flags[index]) |-> lane_prev2)
      else $error("lane violation flag %0d set without a host command", index);
    end
  end

  a_backoff_cause :
  assert property ($rose(cmd_viol_flags[UOD_VIOL_BACKOFF]) |-> $past(mit_bo_viol_valid))
  else $error("back-off flag set without an event");

  a_refresh_cause :
  assert property ($rose(cmd_viol_flags[UOD_VIOL_REFRESH]) |-> $past(ref_ref_viol_valid))
  else $error("refresh flag set without an event");

  a_first_valid :
  assert property (cmd_viol_first_valid == (|cmd_viol_flags))
  else $error("first-violation valid differs from the flags");

endmodule

bind uod_cmd uod_cmd_sva u_cmd_sva (.*);
