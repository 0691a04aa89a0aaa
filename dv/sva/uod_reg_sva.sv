// ============================================================================
// uod_reg_sva.sv : register port checker, bound into uod_reg
// ============================================================================

module uod_reg_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        reg_req,
    input logic        reg_wr,
    input logic [ 7:0] reg_addr,
    input logic [ 7:0] reg_wdata,
    input logic        reg_rvalid,
    input logic [ 7:0] reg_rdata,
    input logic [ 7:0] reg_t_rcd,
    input logic [ 7:0] reg_t_rp,
    input logic [ 7:0] reg_t_ras,
    input logic [ 7:0] reg_t_rc,
    input logic [ 7:0] reg_t_wtr_l,
    input logic [ 7:0] reg_t_wr,
    input logic [11:0] reg_t_rfcab,
    input logic [11:0] reg_t_rfcsb,
    input logic [11:0] reg_t_rfm,
    input logic [11:0] reg_t_ecsm,
    input logic [11:0] reg_t_nrr,
    input logic [15:0] reg_t_refi,
    input logic [ 5:0] reg_ecs_hours,
    input logic [ 6:0] reg_viol_clr,
    input logic        reg_trn_clear,
    input logic        reg_ecs_preset,
    input logic        reg_sppr_req,
    input logic        reg_hppr_req,
    input logic        reg_mit_nrr_clr,
    input logic        reg_inj_arm,
    input logic        enc_inj_done,
    input logic        cmd_org_x4,
    input logic [31:0] mit_held,
    input logic        mit_nrr_drop_flag,
    input logic [ 4:0] mit_nrr_drop_bank,
    input logic [ 7:0] reg_read_data,
    input logic        reg_log_en,
    input logic        reg_log_clr,
    input logic [ 3:0] reg_log_idx,
    input logic [63:0] log_entry,
    input logic [15:0] log_events,
    input logic [15:0] log_lost,
    input logic [15:0] log_missed,
    input logic        reg_temp_force,
    input logic [ 2:0] reg_temp_range,
    input logic [31:0] reg_temp_scale,
    input logic [ 2:0] temp_range_acc,
    input logic [ 2:0] temp_range_use,
    input logic        temp_rise_wait,
    input logic [10:0] temp_t_eff,
    input logic [10:0] temp_pro_thr,
    input logic        reg_rtab_scrub_en,
    input logic        reg_rtab_reload,
    input logic        reg_rtab_clear,
    input logic [ 7:0] row_rtab_ce_cnt,
    input logic        row_rtab_ce_seen,
    input logic        row_rtab_reloading,
    input logic [31:0] row_rtab_lost,
    input logic        row_rtab_first_valid,
    input logic [ 4:0] row_rtab_first_bank,
    input logic        row_rtab_wb_pend,
    input logic        reg_bist_repair,
    input logic        reg_bist_checker,
    input logic        reg_bist_limit,
    input logic [ 4:0] reg_bist_k,
    input logic        reg_bist_start,
    input logic        reg_bist_abort,
    input logic        reg_bist_clear,
    input logic [ 3:0] reg_bist_idx,
    input logic [ 7:0] bist_stat,
    input logic [31:0] bist_entry,
    input logic [15:0] bist_fail_cnt,
    input logic [23:0] bist_skip_cnt,
    input logic [ 4:0] bist_rpr_cnt,
    input logic [ 4:0] bist_unrpr_cnt,
    input logic [ 7:0] bist_spfail_cnt
);

  /* verilator lint_off UNUSEDPARAM */
  `include "uod_geom.vh"
  `include "uod_ops.vh"
  `include "uod_timing.vh"
  `include "uod_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int ENTRY_USED_W = UOD_LOG_F_TAG + UOD_LOG_TAG_W;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Requests made while out of reset
  logic read_prev;
  logic write_prev;
  logic [7:0] addr_prev;
  logic [7:0] wdata_prev;
  logic org_prev;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_prev  <= 1'b0;
      write_prev <= 1'b0;
      addr_prev  <= '0;
      wdata_prev <= '0;
      org_prev   <= 1'b0;
    end else begin
      read_prev  <= reg_req && !reg_wr;
      write_prev <= reg_req && reg_wr;
      addr_prev  <= reg_addr;
      wdata_prev <= reg_wdata;
      org_prev   <= cmd_org_x4;
    end
  end

  // ==========================================================================
  // Read latency
  // ==========================================================================

  a_rvalid_latency :
  assert property (reg_rvalid == read_prev)
  else $error("reg_rvalid not exactly one cycle after a read");

  a_rdata_idle :
  assert property (!reg_rvalid |-> reg_rdata == '0)
  else $error("reg_rdata not zero without reg_rvalid");

  a_read_stage :
  assert property (reg_rvalid |-> reg_rdata == $past(reg_read_data))
  else $error("reg_rdata differs from the read byte of the read's cycle");

  a_fixed_id :
  assert property (reg_rvalid && addr_prev == UOD_REG_ID |-> reg_rdata == UOD_ID_VALUE)
  else $error("ID register read a wrong value");

  a_status_org :
  assert property (reg_rvalid && addr_prev == UOD_REG_STATUS |->
      reg_rdata[UOD_STATUS_ORG_X4] == org_prev)
  else $error("STATUS organization bit differs from the captured organization");

  // ==========================================================================
  // Command pulses, one cycle after their write
  // ==========================================================================

  a_viol_clr :
  assert property (reg_viol_clr == ((write_prev && addr_prev == UOD_REG_VIOL) ?
      wdata_prev[UOD_NUM_VIOL-1:0] : {UOD_NUM_VIOL{1'b0}}))
  else $error("violation clear differs from the VIOL write");

  a_trn_clear :
  assert property (reg_trn_clear == (write_prev && addr_prev == UOD_REG_ECS_CMD &&
      wdata_prev[UOD_ECS_CMD_CLEAR]))
  else $error("transparency clear differs from the ECS_CMD write");

  a_ecs_preset :
  assert property (reg_ecs_preset == (write_prev && addr_prev == UOD_REG_ECS_POS + 8'd3))
  else $error("ECS preset differs from the ECS_POS top-byte write");

  a_sppr_req :
  assert property (reg_sppr_req == (write_prev && addr_prev == UOD_REG_SPPR_ROW + 8'd2))
  else $error("soft repair request differs from the SPPR_ROW top-byte write");

  a_hppr_req :
  assert property (reg_hppr_req == (write_prev && addr_prev == UOD_REG_HPPR_ROW + 8'd2))
  else $error("hard repair request differs from the HPPR_ROW top-byte write");

  a_nrr_clr :
  assert property (reg_mit_nrr_clr == (write_prev && addr_prev == UOD_REG_MIT_STAT &&
      wdata_prev[UOD_MIT_STAT_NRR_DROP]))
  else $error("neighbor refresh drop clear differs from the MIT_STAT write");

  // ==========================================================================
  // Neighbor refresh status
  // ==========================================================================

  logic [31:0] held_snap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held_snap <= '0;
    else if (reg_req && !reg_wr && reg_addr == UOD_REG_NRR_PEND) held_snap <= mit_held;
  end

  a_nrr_pend_low :
  assert property (reg_rvalid && addr_prev == UOD_REG_NRR_PEND |->
      reg_rdata == $past(mit_held[7:0]))
  else $error("NRR_PEND byte 0 differs from the holders of the read's cycle");

  a_nrr_pend_latched :
  assert property (reg_rvalid && addr_prev > UOD_REG_NRR_PEND &&
      addr_prev <= UOD_REG_NRR_PEND + 8'd3 |->
      reg_rdata == held_snap[8*(addr_prev-UOD_REG_NRR_PEND)+:8])
  else $error("NRR_PEND byte %0d not read from the latch",
              $sampled(addr_prev) - UOD_REG_NRR_PEND);

  a_nrr_drop_read :
  assert property (reg_rvalid && addr_prev == UOD_REG_NRR_DROP |->
      reg_rdata == {3'd0, $past(mit_nrr_drop_bank)})
  else $error("NRR_DROP read %02x", $sampled(reg_rdata));

  a_nrr_stat_read :
  assert property (reg_rvalid && addr_prev == UOD_REG_MIT_STAT |->
      reg_rdata[UOD_MIT_STAT_NRR_DROP] == $past(mit_nrr_drop_flag))
  else $error("MIT_STAT bit 1 differs from the drop flag");

  // ==========================================================================
  // Injection arm bit
  // ==========================================================================

  a_inj_arm_write :
  assert property (write_prev && addr_prev == UOD_REG_ECC_CTL |->
      reg_inj_arm == wdata_prev[UOD_ECC_CTL_INJ_ARM])
  else $error("arm bit differs from the ECC_CTL write of the previous cycle");

  a_inj_arm_clear :
  assert property (enc_inj_done && !(reg_req && reg_wr && reg_addr == UOD_REG_ECC_CTL) |=>
      !reg_inj_arm)
  else $error("arm bit still set in the cycle after its injection");

  a_inj_arm_held :
  assert property (!enc_inj_done && !(reg_req && reg_wr && reg_addr == UOD_REG_ECC_CTL) |=>
      reg_inj_arm == $past(reg_inj_arm))
  else $error("arm bit changed without a write or an injection");

  // ==========================================================================
  // Log control and read latches
  // ==========================================================================

  // Values as the low-byte reads latched them, reset to 0 like the registers
  logic [63:0] entry_snap;
  logic [15:0] events_snap;
  logic [15:0] lost_snap;
  logic [15:0] missed_snap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_snap  <= '0;
      events_snap <= '0;
      lost_snap   <= '0;
      missed_snap <= '0;
    end else if (reg_req && !reg_wr) begin
      if (reg_addr == UOD_REG_LOG_ENTRY) entry_snap <= log_entry;
      if (reg_addr == UOD_REG_LOG_EVENTS) events_snap <= log_events;
      if (reg_addr == UOD_REG_LOG_LOST) lost_snap <= log_lost;
      if (reg_addr == UOD_REG_LOG_MISSED) missed_snap <= log_missed;
    end
  end

  logic [63:0] entry_snap_used;
  assign entry_snap_used = entry_snap & {{(64 - ENTRY_USED_W) {1'b0}}, {ENTRY_USED_W{1'b1}}};

  a_log_clr :
  assert property (reg_log_clr == (write_prev && addr_prev == UOD_REG_LOG_CMD &&
      wdata_prev[UOD_LOG_CMD_CLEAR]))
  else $error("log clear differs from the LOG_CMD write");

  a_log_en :
  assert property (reg_log_en == ((write_prev && addr_prev == UOD_REG_LOG_CTL) ?
      wdata_prev[UOD_LOG_CTL_EN] : $past(reg_log_en)))
  else $error("log enable differs from the last LOG_CTL write");

  a_log_idx :
  assert property (reg_log_idx == ((write_prev && addr_prev == UOD_REG_LOG_IDX) ?
      wdata_prev[3:0] : $past(reg_log_idx)))
  else $error("log slot select differs from the last LOG_IDX write");

  a_log_ctl_read :
  assert property (reg_rvalid && addr_prev == UOD_REG_LOG_CTL |->
      reg_rdata == {7'd0, $past(reg_log_en)})
  else $error("LOG_CTL read %02x", $sampled(reg_rdata));

  a_log_idx_read :
  assert property (reg_rvalid && addr_prev == UOD_REG_LOG_IDX |->
      reg_rdata == {4'd0, $past(reg_log_idx)})
  else $error("LOG_IDX read %02x", $sampled(reg_rdata));

  a_log_entry_low :
  assert property (reg_rvalid && addr_prev == UOD_REG_LOG_ENTRY |->
      reg_rdata == $past(log_entry[7:0]))
  else $error("LOG_ENTRY byte 0 differs from the entry of the read's cycle");

  a_log_entry_latched :
  assert property (reg_rvalid && addr_prev > UOD_REG_LOG_ENTRY &&
      addr_prev <= UOD_REG_LOG_ENTRY + 8'd7 |->
      reg_rdata == entry_snap_used[8*(addr_prev-UOD_REG_LOG_ENTRY)+:8])
  else $error("LOG_ENTRY byte %0d not read from the latch",
              $sampled(addr_prev) - UOD_REG_LOG_ENTRY);

  a_log_counters :
  assert property (reg_rvalid |->
      (addr_prev != UOD_REG_LOG_EVENTS || reg_rdata == $past(log_events[7:0])) &&
      (addr_prev != UOD_REG_LOG_EVENTS + 8'd1 || reg_rdata == events_snap[15:8]) &&
      (addr_prev != UOD_REG_LOG_LOST || reg_rdata == $past(log_lost[7:0])) &&
      (addr_prev != UOD_REG_LOG_LOST + 8'd1 || reg_rdata == lost_snap[15:8]) &&
      (addr_prev != UOD_REG_LOG_MISSED || reg_rdata == $past(log_missed[7:0])) &&
      (addr_prev != UOD_REG_LOG_MISSED + 8'd1 || reg_rdata == missed_snap[15:8]))
  else $error("log counter byte at 0x%02x read %02x", $sampled(addr_prev), $sampled(reg_rdata));

  a_log_zero :
  assert property (reg_rvalid && (addr_prev == UOD_REG_LOG_CMD ||
      addr_prev == UOD_REG_LOG_IDX + 8'd1 ||
      (addr_prev > UOD_REG_LOG_MISSED + 8'd1 && addr_prev < UOD_REG_LOG_ENTRY) ||
      (addr_prev > UOD_REG_LOG_ENTRY + 8'd7 && addr_prev < UOD_REG_TEMP_CTL)) |->
      reg_rdata == '0)
  else $error("write-only or undefined address 0x%02x read %02x", $sampled(addr_prev),
              $sampled(reg_rdata));

  c_log_entry_changed :
  cover property (reg_rvalid && addr_prev == UOD_REG_LOG_ENTRY + 8'd7 &&
      log_entry != entry_snap);

  // ==========================================================================
  // Temperature registers and the TEMP_STAT latch
  // ==========================================================================

  localparam logic [7:0] TEMP_STAT_LAST = UOD_REG_TEMP_STAT + UOD_TEMP_STAT_BYTES - 1;
  localparam logic [7:0] TEMP_SCALE_LAST = UOD_REG_TEMP_SCALE0 + UOD_TEMP_RANGES - 1;

  logic [39:0] temp_stat_live;
  logic [39:0] temp_stat_snap;
  logic [ 2:0] scale_index_prev;
  logic [31:0] scale_prev;

  assign temp_stat_live = {
    5'd0, temp_pro_thr, 5'd0, temp_t_eff, 1'b0, temp_range_use, temp_rise_wait, temp_range_acc
  };
  assign scale_index_prev = addr_prev[2:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) temp_stat_snap <= '0;
    else if (reg_req && !reg_wr && reg_addr == UOD_REG_TEMP_STAT) temp_stat_snap <= temp_stat_live;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) scale_prev <= {UOD_TEMP_RANGES{4'(UOD_TEMP_SCALE_RESET)}};
    else scale_prev <= reg_temp_scale;
  end

  a_temp_ctl :
  assert property ({reg_temp_force, reg_temp_range} == ((write_prev &&
      addr_prev == UOD_REG_TEMP_CTL) ? {wdata_prev[UOD_TEMP_CTL_FORCE],
      wdata_prev[UOD_TEMP_CTL_RANGE+:3]} : $past({reg_temp_force, reg_temp_range})))
  else $error("TEMP_CTL outputs differ from the last TEMP_CTL write");

  a_temp_scale :
  assert property (write_prev && addr_prev >= UOD_REG_TEMP_SCALE0 &&
      addr_prev <= TEMP_SCALE_LAST |->
      reg_temp_scale[4*scale_index_prev+:4] == wdata_prev[3:0])
  else $error("TEMP_SCALE%0d differs from its write", $sampled(scale_index_prev));

  a_temp_scale_kept :
  assert property (!(write_prev && addr_prev >= UOD_REG_TEMP_SCALE0 &&
      addr_prev <= TEMP_SCALE_LAST) |-> $stable(reg_temp_scale))
  else $error("a TEMP_SCALE register changed without a write");

  a_temp_ctl_read :
  assert property (reg_rvalid && addr_prev == UOD_REG_TEMP_CTL |->
      reg_rdata == {$past(reg_temp_force), 4'd0, $past(reg_temp_range)})
  else $error("TEMP_CTL read %02x", $sampled(reg_rdata));

  a_temp_scale_read :
  assert property (reg_rvalid && addr_prev >= UOD_REG_TEMP_SCALE0 &&
      addr_prev <= TEMP_SCALE_LAST |->
      reg_rdata == {4'd0, scale_prev[4*scale_index_prev+:4]})
  else $error("TEMP_SCALE%0d read %02x", $sampled(scale_index_prev), $sampled(reg_rdata));

  a_temp_stat_low :
  assert property (reg_rvalid && addr_prev == UOD_REG_TEMP_STAT |->
      reg_rdata == $past(temp_stat_live[7:0]))
  else $error("TEMP_STAT byte 0 differs from the state of the read's cycle");

  a_temp_stat_latched :
  assert property (reg_rvalid && addr_prev > UOD_REG_TEMP_STAT &&
      addr_prev <= TEMP_STAT_LAST |->
      reg_rdata == temp_stat_snap[8*(addr_prev-UOD_REG_TEMP_STAT)+:8])
  else $error("TEMP_STAT byte %0d not read from the latch",
              $sampled(addr_prev) - UOD_REG_TEMP_STAT);

  a_temp_zero :
  assert property (reg_rvalid && (addr_prev == UOD_REG_TEMP_CTL + 8'd1 ||
      (addr_prev > TEMP_STAT_LAST && addr_prev < UOD_REG_TEMP_SCALE0) ||
      (addr_prev > TEMP_SCALE_LAST && addr_prev < UOD_REG_RTAB_CTL)) |-> reg_rdata == '0)
  else $error("undefined address 0x%02x read %02x", $sampled(addr_prev), $sampled(reg_rdata));

  // ==========================================================================
  // Hard-table registers and the RTAB_LOST latch
  // ==========================================================================

  localparam logic [7:0] RTAB_LOST_LAST = UOD_REG_RTAB_LOST + UOD_RTAB_LOST_BYTES - 1;

  logic [31:0] rtab_lost_snap;
  logic [ 7:0] rtab_stat_live;

  assign rtab_stat_live = {4'd0, row_rtab_wb_pend, |row_rtab_lost, row_rtab_reloading,
                           row_rtab_ce_seen};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rtab_lost_snap <= '0;
    else if (reg_req && !reg_wr && reg_addr == UOD_REG_RTAB_LOST) rtab_lost_snap <= row_rtab_lost;
  end

  a_rtab_reload :
  assert property (reg_rtab_reload == (write_prev && addr_prev == UOD_REG_RTAB_CMD &&
      wdata_prev[UOD_RTAB_CMD_RELOAD]))
  else $error("table reload differs from the RTAB_CMD write");

  a_rtab_clear :
  assert property (reg_rtab_clear == (write_prev && addr_prev == UOD_REG_RTAB_CMD &&
      wdata_prev[UOD_RTAB_CMD_CLEAR]))
  else $error("table count clear differs from the RTAB_CMD write");

  a_rtab_scrub_en :
  assert property (reg_rtab_scrub_en == ((write_prev && addr_prev == UOD_REG_RTAB_CTL) ?
      wdata_prev[UOD_RTAB_CTL_SCRUB] : $past(reg_rtab_scrub_en)))
  else $error("table scrub enable differs from the last RTAB_CTL write");

  a_rtab_ctl_read :
  assert property (reg_rvalid && addr_prev == UOD_REG_RTAB_CTL |->
      reg_rdata == {7'd0, $past(reg_rtab_scrub_en)})
  else $error("RTAB_CTL read %02x", $sampled(reg_rdata));

  a_rtab_stat_read :
  assert property (reg_rvalid && addr_prev == UOD_REG_RTAB_STAT |->
      reg_rdata == $past(rtab_stat_live))
  else $error("RTAB_STAT read %02x", $sampled(reg_rdata));

  a_rtab_cecnt_read :
  assert property (reg_rvalid && addr_prev == UOD_REG_RTAB_CECNT |->
      reg_rdata == $past(row_rtab_ce_cnt))
  else $error("RTAB_CECNT read %02x", $sampled(reg_rdata));

  a_rtab_flost_read :
  assert property (reg_rvalid && addr_prev == UOD_REG_RTAB_FLOST |->
      reg_rdata == {$past(row_rtab_first_valid), 2'd0, $past(row_rtab_first_bank)})
  else $error("RTAB_FLOST read %02x", $sampled(reg_rdata));

  a_rtab_lost_low :
  assert property (reg_rvalid && addr_prev == UOD_REG_RTAB_LOST |->
      reg_rdata == $past(row_rtab_lost[7:0]))
  else $error("RTAB_LOST byte 0 differs from the lost vector of the read's cycle");

  a_rtab_lost_latched :
  assert property (reg_rvalid && addr_prev > UOD_REG_RTAB_LOST && addr_prev <= RTAB_LOST_LAST |->
      reg_rdata == rtab_lost_snap[8*(addr_prev-UOD_REG_RTAB_LOST)+:8])
  else $error("RTAB_LOST byte %0d not read from the latch",
              $sampled(addr_prev) - UOD_REG_RTAB_LOST);

  a_rtab_zero :
  assert property (reg_rvalid && (addr_prev == UOD_REG_RTAB_CMD ||
      (addr_prev > UOD_REG_RTAB_FLOST && addr_prev < UOD_REG_RTAB_LOST) ||
      (addr_prev > RTAB_LOST_LAST && addr_prev < UOD_REG_BIST_CTL)) |-> reg_rdata == '0)
  else $error("write-only or undefined address 0x%02x read %02x", $sampled(addr_prev),
              $sampled(reg_rdata));

  c_rtab_lost_changed :
  cover property (reg_rvalid && addr_prev == RTAB_LOST_LAST && row_rtab_lost != rtab_lost_snap);

  // ==========================================================================
  // Self-test registers and their read latches
  // ==========================================================================

  localparam logic [7:0] BIST_ENTRY_LAST = UOD_REG_BIST_ENTRY + UOD_BIST_ENTRY_BYTES - 1;
  localparam logic [7:0] BIST_FAIL_LAST = UOD_REG_BIST_FAIL + UOD_BIST_FAIL_BYTES - 1;
  localparam logic [7:0] BIST_SKIP_LAST = UOD_REG_BIST_SKIP + UOD_BIST_SKIP_BYTES - 1;

  logic [31:0] bist_entry_snap;
  logic [15:0] bist_fail_snap;
  logic [23:0] bist_skip_snap;
  logic        bist_cmd_prev;

  assign bist_cmd_prev = write_prev && addr_prev == UOD_REG_BIST_CMD;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bist_entry_snap <= '0;
      bist_fail_snap  <= '0;
      bist_skip_snap  <= '0;
    end else if (reg_req && !reg_wr) begin
      if (reg_addr == UOD_REG_BIST_ENTRY) bist_entry_snap <= {4'd0, bist_entry[27:0]};
      if (reg_addr == UOD_REG_BIST_FAIL) bist_fail_snap <= bist_fail_cnt;
      if (reg_addr == UOD_REG_BIST_SKIP) bist_skip_snap <= bist_skip_cnt;
    end
  end

  a_bist_start :
  assert property (reg_bist_start == (bist_cmd_prev && wdata_prev[UOD_BIST_CMD_START]))
  else $error("self-test start differs from the BIST_CMD write");

  a_bist_abort :
  assert property (reg_bist_abort == (bist_cmd_prev && wdata_prev[UOD_BIST_CMD_ABORT] &&
      !wdata_prev[UOD_BIST_CMD_START]))
  else $error("self-test abort differs from the BIST_CMD write");

  a_bist_clear :
  assert property (reg_bist_clear == (bist_cmd_prev && wdata_prev[UOD_BIST_CMD_CLEAR]))
  else $error("self-test clear differs from the BIST_CMD write");

  a_bist_ctl :
  assert property ({reg_bist_k, reg_bist_limit, reg_bist_checker, reg_bist_repair} ==
      ((write_prev && addr_prev == UOD_REG_BIST_CTL) ? wdata_prev :
       $past({reg_bist_k, reg_bist_limit, reg_bist_checker, reg_bist_repair})))
  else $error("BIST_CTL fields differ from the last BIST_CTL write");

  a_bist_idx :
  assert property (reg_bist_idx == ((write_prev && addr_prev == UOD_REG_BIST_IDX) ?
      wdata_prev[3:0] : $past(reg_bist_idx)))
  else $error("BIST_IDX differs from the last BIST_IDX write");

  a_bist_ctl_read :
  assert property (reg_rvalid && addr_prev == UOD_REG_BIST_CTL |->
      reg_rdata == $past({reg_bist_k, reg_bist_limit, reg_bist_checker, reg_bist_repair}))
  else $error("BIST_CTL read %02x", $sampled(reg_rdata));

  a_bist_stat_read :
  assert property (reg_rvalid && addr_prev == UOD_REG_BIST_STAT |->
      reg_rdata == {1'b0, $past(bist_stat[6:0])})
  else $error("BIST_STAT read %02x", $sampled(reg_rdata));

  a_bist_idx_read :
  assert property (reg_rvalid && addr_prev == UOD_REG_BIST_IDX |->
      reg_rdata == {4'd0, $past(reg_bist_idx)})
  else $error("BIST_IDX read %02x", $sampled(reg_rdata));

  a_bist_entry_low :
  assert property (reg_rvalid && addr_prev == UOD_REG_BIST_ENTRY |->
      reg_rdata == $past(bist_entry[7:0]))
  else $error("BIST_ENTRY byte 0 differs from the entry of the read's cycle");

  a_bist_entry_latched :
  assert property (reg_rvalid && addr_prev > UOD_REG_BIST_ENTRY &&
      addr_prev <= BIST_ENTRY_LAST |->
      reg_rdata == bist_entry_snap[8*(addr_prev-UOD_REG_BIST_ENTRY)+:8])
  else $error("BIST_ENTRY byte %0d not read from the latch",
              $sampled(addr_prev) - UOD_REG_BIST_ENTRY);

  a_bist_fail_low :
  assert property (reg_rvalid && addr_prev == UOD_REG_BIST_FAIL |->
      reg_rdata == $past(bist_fail_cnt[7:0]))
  else $error("BIST_FAIL byte 0 differs from the count of the read's cycle");

  a_bist_fail_latched :
  assert property (reg_rvalid && addr_prev == BIST_FAIL_LAST |-> reg_rdata == bist_fail_snap[15:8])
  else $error("BIST_FAIL byte 1 not read from the latch");

  a_bist_skip_low :
  assert property (reg_rvalid && addr_prev == UOD_REG_BIST_SKIP |->
      reg_rdata == $past(bist_skip_cnt[7:0]))
  else $error("BIST_SKIP byte 0 differs from the count of the read's cycle");

  a_bist_skip_latched :
  assert property (reg_rvalid && addr_prev > UOD_REG_BIST_SKIP && addr_prev <= BIST_SKIP_LAST |->
      reg_rdata == bist_skip_snap[8*(addr_prev-UOD_REG_BIST_SKIP)+:8])
  else $error("BIST_SKIP byte %0d not read from the latch",
              $sampled(addr_prev) - UOD_REG_BIST_SKIP);

  a_bist_counts_read :
  assert property (reg_rvalid && addr_prev inside {UOD_REG_BIST_RPR, UOD_REG_BIST_UNRPR,
      UOD_REG_BIST_SPFAIL} |-> reg_rdata == ((addr_prev == UOD_REG_BIST_RPR) ?
      {3'd0, $past(bist_rpr_cnt)} : (addr_prev == UOD_REG_BIST_UNRPR) ?
      {3'd0, $past(bist_unrpr_cnt)} : $past(bist_spfail_cnt)))
  else $error("self-test count at 0x%02x read %02x", $sampled(addr_prev), $sampled(reg_rdata));

  a_bist_zero :
  assert property (reg_rvalid && (addr_prev == UOD_REG_BIST_CMD ||
      addr_prev > UOD_REG_BIST_SPFAIL) |-> reg_rdata == '0)
  else $error("write-only or undefined address 0x%02x read %02x", $sampled(addr_prev),
              $sampled(reg_rdata));

  c_bist_start_abort :
  cover property (bist_cmd_prev && wdata_prev[UOD_BIST_CMD_START] &&
      wdata_prev[UOD_BIST_CMD_ABORT]);

  c_bist_idx_then_entry :
  cover property (write_prev && addr_prev == UOD_REG_BIST_IDX && reg_req && !reg_wr &&
      reg_addr == UOD_REG_BIST_ENTRY);

  // ==========================================================================
  // Effective values never below their floors
  // ==========================================================================

  a_floors :
  assert property (reg_t_rcd >= UOD_TRCD_MIN && reg_t_rp >= UOD_TRP_MIN &&
      reg_t_ras >= UOD_TRAS_MIN && reg_t_rc >= UOD_TRC_MIN && reg_t_wtr_l >= UOD_TWTRL_MIN &&
      reg_t_wr >= UOD_TWR_MIN && reg_t_rfcab >= UOD_TRFCAB_MIN &&
      reg_t_rfcsb >= UOD_TRFCSB_MIN && reg_t_rfm >= UOD_TRFM_MIN &&
      reg_t_ecsm >= UOD_TECSM_MIN && reg_t_nrr >= UOD_TNRR_MIN && reg_t_refi >= UOD_TREFI_MIN)
  else $error("an effective minimum is below its floor");

  a_ecs_hours :
  assert property (reg_ecs_hours >= UOD_ECS_HOURS_MIN && reg_ecs_hours <= UOD_ECS_HOURS_MAX)
  else $error("effective ECS hours outside 12 to 48");

endmodule

bind uod_reg uod_reg_sva u_reg_sva (.*);
