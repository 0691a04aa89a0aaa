// ============================================================================
// uod_formal_props_sva.sv : formally proved properties as bound checkers
// ============================================================================

// ============================================================================
// Masked-write forwarding, bound into uod_rmw
// ============================================================================

module uod_rmw_fwd_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         cmd_col_valid_p2,
    input logic [  1:0] cmd_col_op_p2,
    input logic [  4:0] cmd_col_bank_p2,
    input logic [ 16:0] cmd_col_row_p2,
    input logic [  5:0] cmd_col_col_p2,
    input logic         cmd_col_half_p2,
    input logic         cmd_org_x4,
    input logic [127:0] host_wdata,
    input logic [ 15:0] host_wmask,
    input logic         rmw_ecs_col_gnt,
    input logic [  4:0] ecs_col_bank,
    input logic [ 16:0] ecs_col_row,
    input logic [  5:0] ecs_col_col,
    input logic         rmw_wr_valid,
    input logic         rmw_wr_host,
    input logic [127:0] rmw_wr_data,
    input logic [  1:0] rmw_wr_mark
);

  /* verilator lint_off UNUSEDPARAM */
  `include "uod_ops.vh"
  `include "uod_hmatrix.vh"
  `include "uod_pipe.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int TAG_W = 28;
  localparam int AGE_N = UOD_HIST_DEPTH;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Host columns in cycles 3 to 5. Every x4 write and every x8 WRM reads
  // the old codeword and merges with it.
  logic             write_p3;
  logic             write_p4;
  logic             write_p5;
  logic             wrm_p3;
  logic             wrm_p4;
  logic             merge_p3;
  logic             merge_p4;
  logic             merge_p5;
  logic             half_p3;
  logic             half_p4;
  logic [TAG_W-1:0] tag_p3;
  logic [TAG_W-1:0] tag_p4;
  logic [TAG_W-1:0] tag_p5;
  logic [    127:0] wdata_p5;
  logic [     15:0] wmask_p5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_p3 <= 1'b0;
      write_p4 <= 1'b0;
      write_p5 <= 1'b0;
      wrm_p3   <= 1'b0;
      wrm_p4   <= 1'b0;
      merge_p3 <= 1'b0;
      merge_p4 <= 1'b0;
      merge_p5 <= 1'b0;
      half_p3  <= 1'b0;
      half_p4  <= 1'b0;
      tag_p3   <= '0;
      tag_p4   <= '0;
      tag_p5   <= '0;
      wdata_p5 <= '0;
      wmask_p5 <= '0;
    end else begin
      write_p3 <= cmd_col_valid_p2 && cmd_col_op_p2 != UOD_COP_RD;
      write_p4 <= write_p3;
      write_p5 <= write_p4;
      wrm_p3 <= cmd_col_valid_p2 && cmd_col_op_p2 == UOD_COP_WRM;
      wrm_p4 <= wrm_p3;
      merge_p3 <= cmd_col_valid_p2 && (cmd_col_op_p2 == UOD_COP_WRM ||
                                       (cmd_org_x4 && cmd_col_op_p2 == UOD_COP_WR));
      merge_p4 <= merge_p3;
      merge_p5 <= merge_p4;
      half_p3 <= cmd_col_half_p2;
      half_p4 <= half_p3;
      tag_p3 <= {cmd_col_bank_p2, cmd_col_row_p2, cmd_col_col_p2};
      tag_p4 <= tag_p3;
      tag_p5 <= tag_p4;
      if (!cmd_org_x4) begin
        wdata_p5 <= host_wdata;
        wmask_p5 <= wrm_p4 ? host_wmask : '0;
      end else begin
        // The burst goes to the addressed half, the other half is kept
        wdata_p5 <= half_p4 ? {host_wdata[63:0], 64'd0} : {64'd0, host_wdata[63:0]};
        wmask_p5 <= half_p4 ? {wrm_p4 ? host_wmask[7:0] : 8'h00, 8'hff}
                            : {8'hff, wrm_p4 ? host_wmask[7:0] : 8'h00};
      end
    end
  end

  // Host writes that left the merge stage 1 to 4 cycles ago, with their data
  // and marks
  logic             past_write[1:AGE_N];
  logic [TAG_W-1:0] past_tag  [1:AGE_N];
  logic [    127:0] past_data [1:AGE_N];
  logic [      1:0] past_mark [1:AGE_N];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int age = 1; age <= AGE_N; age++) begin
        past_write[age] <= 1'b0;
        past_tag[age]   <= '0;
        past_data[age]  <= '0;
        past_mark[age]  <= '0;
      end
    end else begin
      past_write[1] <= write_p5;
      past_tag[1]   <= tag_p5;
      past_data[1]  <= rmw_wr_data;
      past_mark[1]  <= rmw_wr_mark;
      for (int age = 2; age <= AGE_N; age++) begin
        past_write[age] <= past_write[age-1];
        past_tag[age]   <= past_tag[age-1];
        past_data[age]  <= past_data[age-1];
        past_mark[age]  <= past_mark[age-1];
      end
    end
  end

  // Youngest earlier write to the same codeword
  logic         checked;
  logic [127:0] last_merged;
  logic [  1:0] last_mark;
  logic [127:0] expected;
  logic [  1:0] expected_mark;
  logic [  1:0] unknown_kept;

  always_comb begin
    checked     = 1'b0;
    last_merged = '0;
    last_mark   = '0;
    for (int age = AGE_N; age >= 1; age--) begin
      if (merge_p5 && past_write[age] && past_tag[age] == tag_p5) begin
        checked     = 1'b1;
        last_merged = past_data[age];
        last_mark   = past_mark[age];
      end
    end
    for (int b = 0; b < 16; b++) begin
      expected[b*8+:8] = wmask_p5[b] ? last_merged[b*8+:8] : wdata_p5[b*8+:8];
    end
    // x8 poisons the whole codeword, x4 fills a half marked alone
    unknown_kept  = last_mark & {|wmask_p5[15:8], |wmask_p5[7:0]};
    expected_mark = cmd_org_x4 ? unknown_kept : {2{|unknown_kept}};
    if (expected_mark == 2'b01) expected[63:0] = UOD_HALF_FILL;
    if (expected_mark == 2'b10) expected[127:64] = UOD_HALF_FILL;
  end

  fwd_no_byte_lost :
  assert property (!checked || (rmw_wr_valid && rmw_wr_data == expected))
  else $error("masked write lost a byte of the previous write to its codeword");

  fwd_mark_kept :
  assert property (!checked || rmw_wr_mark == expected_mark)
  else $error("forwarded write did not keep the mark of its kept halves");

  // ECS reads in cycles 3 to 5
  logic             ecs_p3;
  logic             ecs_p4;
  logic             ecs_p5;
  logic [TAG_W-1:0] ecs_tag_p3;
  logic [TAG_W-1:0] ecs_tag_p4;
  logic [TAG_W-1:0] ecs_tag_p5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecs_p3     <= 1'b0;
      ecs_p4     <= 1'b0;
      ecs_p5     <= 1'b0;
      ecs_tag_p3 <= '0;
      ecs_tag_p4 <= '0;
      ecs_tag_p5 <= '0;
    end else begin
      ecs_p3     <= rmw_ecs_col_gnt;
      ecs_p4     <= ecs_p3;
      ecs_p5     <= ecs_p4;
      ecs_tag_p3 <= {ecs_col_bank, ecs_col_row, ecs_col_col};
      ecs_tag_p4 <= ecs_tag_p3;
      ecs_tag_p5 <= ecs_tag_p4;
    end
  end

  // Host writes to the ECS codeword that left the merge stage in the last
  // four cycles
  logic [AGE_N-1:0] recent_write;
  logic             ecs_writeback;

  always_comb begin
    for (int age = 1; age <= AGE_N; age++) begin
      recent_write[age-1] = past_write[age] && past_tag[age] == ecs_tag_p5;
    end
  end
  assign ecs_writeback = ecs_p5 && rmw_wr_valid && !rmw_wr_host;

  ecs_wb_not_stale :
  assert property (!ecs_writeback || recent_write == '0)
  else $error("ECS wrote back over a newer host write");

endmodule

// ============================================================================
// Lane B arbitration, bound into uod_ref_laneb
// ============================================================================

module uod_ref_laneb_fv_sva (
    input logic clk,
    input logic rst_n,
    input logic ref_engine_req,
    input logic ref_engine_gnt,
    input logic mit_lb_req,
    input logic ecs_lb_req,
    input logic bist_active,
    input logic bist_lb_req,
    input logic ref_lb_mit_gnt,
    input logic ref_lb_ecs_gnt,
    input logic ref_lb_bist_gnt
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Waits are counted outside the self-test period only, and the grants
  // that one of mitigation and the march loses to the other inside it
  logic [1:0] mit_wait;
  logic [1:0] ecs_wait;
  logic [1:0] mit_lost;
  logic [1:0] bist_lost;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mit_wait  <= 2'd0;
      ecs_wait  <= 2'd0;
      mit_lost  <= 2'd0;
      bist_lost <= 2'd0;
    end else begin
      mit_wait <= (mit_lb_req && !ref_lb_mit_gnt && !bist_active) ? mit_wait + 2'd1 : 2'd0;
      ecs_wait <= (ecs_lb_req && !ref_lb_ecs_gnt && !bist_active) ? ecs_wait + 2'd1 : 2'd0;
      if (!bist_active || !mit_lb_req || ref_lb_mit_gnt) mit_lost <= 2'd0;
      else if (ref_lb_bist_gnt && mit_lost != 2'd3) mit_lost <= mit_lost + 2'd1;
      if (!bist_active || !bist_lb_req || ref_lb_bist_gnt) bist_lost <= 2'd0;
      else if (ref_lb_mit_gnt && bist_lost != 2'd3) bist_lost <= bist_lost + 2'd1;
    end
  end

  logic [3:0] grants;
  assign grants = {ref_engine_gnt, ref_lb_mit_gnt, ref_lb_ecs_gnt, ref_lb_bist_gnt};

  laneb_one_grant :
  assert property ((grants & (grants - 4'd1)) == 4'd0)
  else $error("lane B granted two requesters in one cycle");

  laneb_mit_gnt_requested :
  assert property (!ref_lb_mit_gnt || mit_lb_req)
  else $error("lane B granted mitigation without a request");

  laneb_ecs_gnt_requested :
  assert property (!ref_lb_ecs_gnt || ecs_lb_req)
  else $error("lane B granted ECS without a request");

  laneb_bist_gnt_requested :
  assert property (!ref_lb_bist_gnt || (bist_lb_req && bist_active))
  else $error("lane B granted the march without a request or outside the period");

  laneb_mit_served :
  assert property (!(mit_lb_req && !ref_lb_mit_gnt && mit_wait == 2'd2 && !bist_active))
  else $error("mitigation request waited more than three cycles");

  laneb_ecs_served :
  assert property (!(ecs_lb_req && !ref_lb_ecs_gnt && ecs_wait == 2'd2 && !bist_active))
  else $error("ECS request waited more than three cycles");

  laneb_no_idle :
  assert property (!(mit_lb_req || ecs_lb_req || (bist_lb_req && bist_active)) || (grants != 4'd0))
  else $error("lane B idle with a request waiting");

  laneb_engine_first :
  assert property (!(bist_active && ref_engine_req && !ref_engine_gnt))
  else $error("refresh engine not served first in the self-test period");

  laneb_share :
  assert property (mit_lost <= 2'd1 && bist_lost <= 2'd1)
  else $error("mitigation or the march lost two grants in a row to the other");

endmodule

// ============================================================================
// Command dispatch, bound into uod_cmd
// ============================================================================

module uod_cmd_fv_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [31:0] ref_busy,
    input logic        cmd_row_valid_p2,
    input logic [ 2:0] cmd_row_op_p2,
    input logic [ 4:0] cmd_row_bank_p2,
    input logic        cmd_slot_valid_p2,
    input logic [ 2:0] cmd_slot_op_p2,
    input logic [ 4:0] cmd_slot_bank_p2,
    input logic        cmd_col_valid_p2,
    input logic [ 4:0] cmd_col_bank_p2
);

  /* verilator lint_off UNUSEDPARAM */
  `include "uod_ops.vh"
  /* verilator lint_on UNUSEDPARAM */

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Banks touched by each dispatch
  logic [31:0] row_hits;
  logic [31:0] slot_hits;
  logic [31:0] col_hits;

  always_comb begin
    for (int bank = 0; bank < 32; bank++) begin
      row_hits[bank] = cmd_row_valid_p2 &&
          (cmd_row_op_p2 == UOD_AOP_PREA || cmd_row_bank_p2 == 5'(bank));
      slot_hits[bank] = cmd_slot_valid_p2 &&
          (cmd_slot_op_p2 == UOD_SLOT_REFAB || cmd_slot_op_p2 == UOD_SLOT_ECSM ||
           (cmd_slot_op_p2 == UOD_SLOT_REFSB && cmd_slot_bank_p2[1:0] == 2'(bank)) ||
           ((cmd_slot_op_p2 == UOD_SLOT_RFM || cmd_slot_op_p2 == UOD_SLOT_NRR) &&
            cmd_slot_bank_p2 == 5'(bank)));
      col_hits[bank] = cmd_col_valid_p2 && cmd_col_bank_p2 == 5'(bank);
    end
  end

  // Bank state rebuilt from the row dispatches, and busy as seen by the check
  logic [31:0] bank_open;
  logic [31:0] bank_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_open <= '0;
      bank_busy <= '0;
    end else begin
      for (int bank = 0; bank < 32; bank++) begin
        if (row_hits[bank]) bank_open[bank] <= (cmd_row_op_p2 == UOD_AOP_ACT);
      end
      bank_busy <= ref_busy | slot_hits;
    end
  end

  cmd_no_busy_dispatch :
  assert property ((bank_busy & (row_hits | slot_hits | col_hits)) == '0)
  else $error("command dispatched to a bank inside a slot");

  cmd_no_col_closed :
  assert property ((col_hits & ~bank_open) == '0)
  else $error("column command dispatched to a closed bank");

  cmd_no_act_open :
  assert property (((cmd_row_op_p2 == UOD_AOP_ACT ? row_hits : '0) & bank_open) == '0)
  else $error("ACT dispatched to an open bank");

  cmd_slot_closed :
  assert property ((slot_hits & bank_open) == '0)
  else $error("slot dispatched with a covered bank open");

  cmd_one_row_dispatch :
  assert property (!(cmd_row_valid_p2 && cmd_slot_valid_p2))
  else $error("row and slot dispatch in one cycle");

endmodule

// ============================================================================
// Atomic ECS_EC read, bound into uod_reg
// ============================================================================

module uod_reg_fv_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        reg_req,
    input logic        reg_wr,
    input logic [ 7:0] reg_addr,
    input logic        reg_rvalid,
    input logic [ 7:0] reg_rdata,
    input logic [23:0] trn_ec
);

  /* verilator lint_off UNUSEDPARAM */
  `include "uod_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic        read_prev;
  logic [ 7:0] addr_prev;
  logic [ 7:0] ec_low_prev;
  logic        ec_snap_valid;
  logic [23:0] ec_snap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_prev     <= 1'b0;
      addr_prev     <= 8'd0;
      ec_low_prev   <= 8'd0;
      ec_snap_valid <= 1'b0;
      ec_snap       <= 24'd0;
    end else begin
      read_prev   <= reg_req && !reg_wr;
      addr_prev   <= reg_addr;
      ec_low_prev <= trn_ec[7:0];
      if (reg_req && !reg_wr && reg_addr == UOD_REG_ECS_EC) begin
        ec_snap_valid <= 1'b1;
        ec_snap       <= trn_ec;
      end
    end
  end

  logic ec_read_done;
  assign ec_read_done = reg_rvalid && read_prev;

  reg_ec_low_now :
  assert property (!(ec_read_done && addr_prev == UOD_REG_ECS_EC) || reg_rdata == ec_low_prev)
  else $error("ECS_EC low byte differs from the count");

  reg_ec_mid_latched :
  assert property (!(ec_read_done && ec_snap_valid && addr_prev == UOD_REG_ECS_EC + 8'd1) ||
                   reg_rdata == ec_snap[15:8])
  else $error("ECS_EC byte 1 not read from the latch");

  reg_ec_high_latched :
  assert property (!(ec_read_done && ec_snap_valid && addr_prev == UOD_REG_ECS_EC + 8'd2) ||
                   reg_rdata == ec_snap[23:16])
  else $error("ECS_EC byte 2 not read from the latch");

endmodule

// ============================================================================
// ECS codeword order, bound into uod_ecs
// ============================================================================

module uod_ecs_fv_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        rmw_ecs_col_gnt,
    input logic [ 4:0] ecs_col_bank,
    input logic [16:0] ecs_col_row,
    input logic [ 5:0] ecs_col_col,
    input logic        ecs_res_keep,
    input logic        ecs_preset_now,
    input logic [27:0] ecs_pos
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic        gnt_p3;
  logic        gnt_p4;
  logic        gnt_p5;
  logic [27:0] addr_p3;
  logic [27:0] addr_p4;
  logic [27:0] addr_p5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gnt_p3  <= 1'b0;
      gnt_p4  <= 1'b0;
      gnt_p5  <= 1'b0;
      addr_p3 <= '0;
      addr_p4 <= '0;
      addr_p5 <= '0;
    end else begin
      gnt_p3  <= rmw_ecs_col_gnt;
      gnt_p4  <= gnt_p3;
      gnt_p5  <= gnt_p4;
      addr_p3 <= {ecs_col_row, ecs_col_bank, ecs_col_col};
      addr_p4 <= addr_p3;
      addr_p5 <= addr_p4;
    end
  end

  logic result_kept;
  assign result_kept = ecs_res_keep && !ecs_preset_now;

  logic        kept_prev;
  logic        preset_prev;
  logic [27:0] pos_prev;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_prev   <= 1'b0;
      preset_prev <= 1'b0;
      pos_prev    <= '0;
    end else begin
      kept_prev   <= result_kept;
      preset_prev <= ecs_preset_now;
      pos_prev    <= ecs_pos;
    end
  end

  logic pass_end_prev;
  logic pos_stepped;
  assign pass_end_prev = (pos_prev[10:0] == 11'h7ff);
  assign pos_stepped = kept_prev ?
      (ecs_pos == pos_prev + 28'd1 || (pass_end_prev && ecs_pos == 28'd0)) :
      (ecs_pos == pos_prev);

  ecs_pos_step :
  assert property (preset_prev || pos_stepped)
  else $error("ECS position did not advance by exactly one codeword");

  ecs_checked_at_position :
  assert property (!result_kept || (gnt_p5 && addr_p5 == ecs_pos))
  else $error("ECS position moved on a codeword other than the one at the position");

endmodule

// ============================================================================
// Tree checks quiet, bound into uod_top
// ============================================================================

module uod_eccchk_fv_sva (
    input logic clk,
    input logic rst_sync_n,
    input logic reg_chk_ovr_en,
    input logic reg_inj_arm,
    input logic reg_chk_test_wr,
    input logic reg_chk_test_rd,
    input logic chk_wr_fail,
    input logic chk_rd_fail
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_sync_n);

  // Tests that force a fault into the datapath expect pulses
  bit forced_faults;
  initial forced_faults = $test$plusargs("UOD_CHK_FORCED");

  // A write leaves the merge stage two cycles before its pulse, and each
  // checker sees its test bit one cycle before the pulse
  logic modes_p1;
  logic modes_p2;
  logic test_wr_p1;
  logic test_rd_p1;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      modes_p1   <= 1'b0;
      modes_p2   <= 1'b0;
      test_wr_p1 <= 1'b0;
      test_rd_p1 <= 1'b0;
    end else begin
      modes_p1   <= reg_chk_ovr_en || reg_inj_arm;
      modes_p2   <= modes_p1;
      test_wr_p1 <= reg_chk_test_wr;
      test_rd_p1 <= reg_chk_test_rd;
    end
  end

  logic wr_tests_off;
  logic rd_tests_off;
  assign wr_tests_off = !forced_faults && !modes_p2 && !test_wr_p1;
  assign rd_tests_off = !forced_faults && !test_rd_p1;

  wr_check_quiet :
  assert property (!(wr_tests_off && chk_wr_fail))
  else $error("write check failed with the test modes and the checker test off");

  rd_check_quiet :
  assert property (!(rd_tests_off && chk_rd_fail))
  else $error("read check failed with the checker test off");

endmodule

bind uod_rmw uod_rmw_fwd_sva u_rmw_fwd_sva (.*);
bind uod_ref_laneb uod_ref_laneb_fv_sva u_laneb_fv_sva (.*);
bind uod_cmd uod_cmd_fv_sva u_cmd_fv_sva (.*);
bind uod_reg uod_reg_fv_sva u_reg_fv_sva (.*);
bind uod_ecs uod_ecs_fv_sva u_ecs_fv_sva (.*);
bind uod_top uod_eccchk_fv_sva u_eccchk_fv_sva (.*);

// ============================================================================
// Self-test start and period dispatch, bound into uod_cmd
// ============================================================================

module uod_cmd_bist_fv_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        cmd_bist_go,
    input logic        cmd_bist_refused,
    input logic        bist_end,
    input logic [31:0] cmd_open_banks,
    input logic        cmd_org_x4,
    input logic        cmd_row_valid_p2,
    input logic [ 2:0] cmd_row_op_p2,
    input logic [ 4:0] cmd_row_bank_p2,
    input logic        cmd_slot_valid_p2,
    input logic        cmd_col_valid_p2,
    input logic [ 1:0] cmd_col_op_p2,
    input logic [ 4:0] cmd_col_bank_p2
);

  /* verilator lint_off UNUSEDPARAM */
  `include "uod_ops.vh"
  /* verilator lint_on UNUSEDPARAM */

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Period as the check cycle of this cycle's dispatches saw it
  logic end_prev;
  logic end_prev2;
  logic period_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_prev    <= 1'b0;
      end_prev2   <= 1'b0;
      period_seen <= 1'b0;
    end else begin
      end_prev  <= bist_end;
      end_prev2 <= end_prev;
      if (cmd_bist_go) period_seen <= 1'b1;
      else if (end_prev2) period_seen <= 1'b0;
    end
  end

  // Cycles since the last ACT dispatch of each bank, up to 3
  logic [1:0] act_age[32];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int bank = 0; bank < 32; bank++) act_age[bank] <= 2'd3;
    end else begin
      for (int bank = 0; bank < 32; bank++) begin
        if (cmd_row_valid_p2 && cmd_row_op_p2 == UOD_AOP_ACT && cmd_row_bank_p2 == 5'(bank))
          act_age[bank] <= 2'd1;
        else if (act_age[bank] != 2'd3) act_age[bank] <= act_age[bank] + 2'd1;
      end
    end
  end

  logic col_reads;
  assign col_reads = cmd_col_op_p2 != UOD_COP_WR || cmd_org_x4;

  cmd_period_no_dispatch :
  assert property (!period_seen || !(cmd_row_valid_p2 || cmd_slot_valid_p2 || cmd_col_valid_p2))
  else $error("command dispatched inside the self-test period");

  cmd_bist_one_result :
  assert property (!(cmd_bist_go && cmd_bist_refused))
  else $error("self-test start both accepted and refused");

  cmd_bist_go_idle :
  assert property (!cmd_bist_go || (cmd_open_banks == 32'd0 && !cmd_slot_valid_p2 &&
                                    !period_seen))
  else $error("self-test started with a bank open, a slot or a period running");

  cmd_rcd_floor :
  assert property (!(cmd_col_valid_p2 && col_reads) || act_age[cmd_col_bank_p2] == 2'd3)
  else $error("column read to bank %0d under the tRCD floor", cmd_col_bank_p2);

endmodule

// ============================================================================
// Self-test command pulses and BIST_ENTRY latch, bound into uod_reg_bist
// ============================================================================

module uod_reg_bist_fv_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        reg_write,
    input logic        reg_read,
    input logic [ 7:0] reg_addr,
    input logic [ 7:0] reg_wdata,
    input logic        reg_bist_start,
    input logic        reg_bist_abort,
    input logic        reg_bist_clear,
    input logic [31:0] bist_entry,
    input logic [ 7:0] reg_bist_rdata
);

  /* verilator lint_off UNUSEDPARAM */
  `include "uod_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic       write_prev;
  logic [7:0] addr_prev;
  logic [7:0] wdata_prev;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_prev <= 1'b0;
      addr_prev  <= 8'd0;
      wdata_prev <= 8'd0;
    end else begin
      write_prev <= reg_write;
      addr_prev  <= reg_addr;
      wdata_prev <= reg_wdata;
    end
  end

  // BIST_ENTRY as it was when its low byte was last read, reserved bits 0
  logic        snap_valid;
  logic [31:0] snap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_valid <= 1'b0;
      snap       <= 32'd0;
    end else if (reg_read && reg_addr == UOD_REG_BIST_ENTRY) begin
      snap_valid <= 1'b1;
      snap       <= {4'd0, bist_entry[27:0]};
    end
  end

  // The group's byte is checked in the read cycle. The port registers it
  // unchanged into reg_rdata one cycle later.
  logic       cmd_prev;
  logic       byte_read;
  logic [1:0] byte_sel;

  assign cmd_prev  = write_prev && addr_prev == UOD_REG_BIST_CMD;
  assign byte_read = reg_read && snap_valid &&
      reg_addr > UOD_REG_BIST_ENTRY && reg_addr <= UOD_REG_BIST_ENTRY + 8'd3;
  assign byte_sel  = reg_addr[1:0];

  reg_bist_start_pulse :
  assert property (reg_bist_start == (cmd_prev && wdata_prev[UOD_BIST_CMD_START]))
  else $error("BIST_CMD start pulse wrong");

  reg_bist_abort_pulse :
  assert property (reg_bist_abort == (cmd_prev && wdata_prev[UOD_BIST_CMD_ABORT] &&
                                      !wdata_prev[UOD_BIST_CMD_START]))
  else $error("BIST_CMD abort pulse wrong");

  reg_bist_clear_pulse :
  assert property (reg_bist_clear == (cmd_prev && wdata_prev[UOD_BIST_CMD_CLEAR]))
  else $error("BIST_CMD clear pulse wrong");

  reg_bist_entry_latched :
  assert property (!byte_read || reg_bist_rdata == snap[8*byte_sel+:8])
  else $error("BIST_ENTRY byte %0d not read from the latch", byte_sel);

endmodule

bind uod_cmd uod_cmd_bist_fv_sva u_cmd_bist_fv_sva (.*);
bind uod_reg_bist uod_reg_bist_fv_sva u_reg_bist_fv_sva (.*);
