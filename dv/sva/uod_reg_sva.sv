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
    input logic [15:0] reg_t_refi,
    input logic [ 5:0] reg_ecs_hours,
    input logic [ 5:0] reg_viol_clr,
    input logic        reg_trn_clear,
    input logic        reg_ecs_preset,
    input logic        reg_sppr_req,
    input logic        reg_hppr_req,
    input logic        cmd_org_x4
);

  /* verilator lint_off UNUSEDPARAM */
  `include "uod_timing.vh"
  `include "uod_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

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
      wdata_prev[5:0] : 6'd0))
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

  // ==========================================================================
  // Effective values never below their floors
  // ==========================================================================

  a_floors :
  assert property (reg_t_rcd >= UOD_TRCD_MIN && reg_t_rp >= UOD_TRP_MIN &&
      reg_t_ras >= UOD_TRAS_MIN && reg_t_rc >= UOD_TRC_MIN && reg_t_wtr_l >= UOD_TWTRL_MIN &&
      reg_t_wr >= UOD_TWR_MIN && reg_t_rfcab >= UOD_TRFCAB_MIN &&
      reg_t_rfcsb >= UOD_TRFCSB_MIN && reg_t_rfm >= UOD_TRFM_MIN &&
      reg_t_ecsm >= UOD_TECSM_MIN && reg_t_refi >= UOD_TREFI_MIN)
  else $error("an effective minimum is below its floor");

  a_ecs_hours :
  assert property (reg_ecs_hours >= UOD_ECS_HOURS_MIN && reg_ecs_hours <= UOD_ECS_HOURS_MAX)
  else $error("effective ECS hours outside 12 to 48");

endmodule

bind uod_reg uod_reg_sva u_reg_sva (.*);
