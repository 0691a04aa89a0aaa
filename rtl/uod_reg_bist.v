// ============================================================================
// uod_reg_bist.v : self-test and self-repair registers
// ============================================================================

module uod_reg_bist (
    input wire clk,
    input wire rst_n,

    // Decoded register access
    input wire       reg_write,
    input wire       reg_read,
    input wire [7:0] reg_addr,
    input wire [7:0] reg_wdata,

    // Test control
    output reg       reg_bist_repair,
    output reg       reg_bist_checker,
    output reg       reg_bist_limit,
    output reg [4:0] reg_bist_k,
    output reg       reg_bist_start,
    output reg       reg_bist_abort,
    output reg       reg_bist_clear,
    output reg [3:0] reg_bist_idx,

    // Test state. BIST_STAT bit 7 and BIST_ENTRY bits 31:28 are reserved and
    // read as 0 here whatever the test unit drives.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [ 7:0] bist_stat,
    input wire [31:0] bist_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [15:0] bist_fail_cnt,
    input wire [23:0] bist_skip_cnt,
    input wire [ 4:0] bist_rpr_cnt,
    input wire [ 4:0] bist_unrpr_cnt,
    input wire [ 7:0] bist_spfail_cnt,

    // Read byte of this group
    output reg [7:0] reg_bist_rdata
);

  // The include files hold more constants than this group uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "uod_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BYTE_W = 8;
  localparam [7:0] ZERO_BYTE = 8'h00;

  // Byte offsets inside multi-byte registers
  localparam [7:0] BYTE1 = 8'd1;
  localparam [7:0] BYTE2 = 8'd2;
  localparam [7:0] BYTE3 = 8'd3;

  localparam integer K_W = 5;
  localparam integer IDX_W = 4;
  localparam integer COUNT_W = 5;
  localparam integer STAT_USED_W = UOD_BIST_STAT_OVF + 1;

  // Entry bits up to the hard entry index, the rest reserved
  localparam integer ENTRY_USED_W = UOD_BIST_F_ENTRY + 3;
  localparam integer ENTRY_W = UOD_BIST_ENTRY_BYTES * BYTE_W;
  localparam integer ENTRY_LATCH_W = ENTRY_USED_W - BYTE_W;
  localparam integer FAIL_LATCH_W = (UOD_BIST_FAIL_BYTES - 1) * BYTE_W;
  localparam integer SKIP_LATCH_W = (UOD_BIST_SKIP_BYTES - 1) * BYTE_W;

  `include "uod_reg_access.vh"

  // ==========================================================================
  // Control, entry select and command pulses
  // ==========================================================================

  wire reg_bist_cmd_write;

  assign reg_bist_cmd_write = write_at(UOD_REG_BIST_CMD);

  // A start and an abort in one write start the test and drop the abort.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_bist_repair  <= 1'b0;
      reg_bist_checker <= 1'b0;
      reg_bist_limit   <= 1'b0;
      reg_bist_k       <= {K_W{1'b0}};
      reg_bist_idx     <= {IDX_W{1'b0}};
      reg_bist_start   <= 1'b0;
      reg_bist_abort   <= 1'b0;
      reg_bist_clear   <= 1'b0;
    end else begin
      if (write_at(UOD_REG_BIST_CTL)) begin
        reg_bist_repair  <= reg_wdata[UOD_BIST_CTL_REPAIR];
        reg_bist_checker <= reg_wdata[UOD_BIST_CTL_CHECKER];
        reg_bist_limit   <= reg_wdata[UOD_BIST_CTL_LIMIT];
        reg_bist_k       <= reg_wdata[UOD_BIST_CTL_K+:K_W];
      end
      if (write_at(UOD_REG_BIST_IDX)) reg_bist_idx <= reg_wdata[IDX_W-1:0];
      reg_bist_start <= reg_bist_cmd_write & reg_wdata[UOD_BIST_CMD_START];
      reg_bist_abort <= reg_bist_cmd_write & reg_wdata[UOD_BIST_CMD_ABORT] &
          ~reg_wdata[UOD_BIST_CMD_START];
      reg_bist_clear <= reg_bist_cmd_write & reg_wdata[UOD_BIST_CMD_CLEAR];
    end
  end

  // ==========================================================================
  // Read latches
  // ==========================================================================

  reg [ENTRY_LATCH_W-1:0] reg_bist_entry_latch;
  reg [ FAIL_LATCH_W-1:0] reg_bist_fail_latch;
  reg [ SKIP_LATCH_W-1:0] reg_bist_skip_latch;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_bist_entry_latch <= {ENTRY_LATCH_W{1'b0}};
      reg_bist_fail_latch  <= {FAIL_LATCH_W{1'b0}};
      reg_bist_skip_latch  <= {SKIP_LATCH_W{1'b0}};
    end else begin
      if (read_at(UOD_REG_BIST_ENTRY)) begin
        reg_bist_entry_latch <= bist_entry[ENTRY_USED_W-1:BYTE_W];
      end
      if (read_at(UOD_REG_BIST_FAIL)) begin
        reg_bist_fail_latch <= bist_fail_cnt[UOD_BIST_FAIL_BYTES*BYTE_W-1:BYTE_W];
      end
      if (read_at(UOD_REG_BIST_SKIP)) begin
        reg_bist_skip_latch <= bist_skip_cnt[UOD_BIST_SKIP_BYTES*BYTE_W-1:BYTE_W];
      end
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================

  wire [ENTRY_W-1:0] reg_bist_entry_view;

  assign reg_bist_entry_view = {
    {(ENTRY_W - ENTRY_USED_W) {1'b0}}, reg_bist_entry_latch, bist_entry[BYTE_W-1:0]
  };

  always @(*) begin
    reg_bist_rdata = ZERO_BYTE;
    case (reg_addr)
      UOD_REG_BIST_CTL: begin
        reg_bist_rdata[UOD_BIST_CTL_REPAIR]  = reg_bist_repair;
        reg_bist_rdata[UOD_BIST_CTL_CHECKER] = reg_bist_checker;
        reg_bist_rdata[UOD_BIST_CTL_LIMIT]   = reg_bist_limit;
        reg_bist_rdata[UOD_BIST_CTL_K+:K_W]  = reg_bist_k;
      end
      UOD_REG_BIST_STAT:          reg_bist_rdata[STAT_USED_W-1:0] = bist_stat[STAT_USED_W-1:0];
      UOD_REG_BIST_IDX:           reg_bist_rdata[IDX_W-1:0] = reg_bist_idx;
      UOD_REG_BIST_ENTRY:         reg_bist_rdata = reg_bist_entry_view[0+:BYTE_W];
      UOD_REG_BIST_ENTRY + BYTE1: reg_bist_rdata = reg_bist_entry_view[BYTE_W+:BYTE_W];
      UOD_REG_BIST_ENTRY + BYTE2: reg_bist_rdata = reg_bist_entry_view[2*BYTE_W+:BYTE_W];
      UOD_REG_BIST_ENTRY + BYTE3: reg_bist_rdata = reg_bist_entry_view[3*BYTE_W+:BYTE_W];
      UOD_REG_BIST_FAIL:          reg_bist_rdata = bist_fail_cnt[0+:BYTE_W];
      UOD_REG_BIST_FAIL + BYTE1:  reg_bist_rdata = reg_bist_fail_latch;
      UOD_REG_BIST_SKIP:          reg_bist_rdata = bist_skip_cnt[0+:BYTE_W];
      UOD_REG_BIST_SKIP + BYTE1:  reg_bist_rdata = reg_bist_skip_latch[0+:BYTE_W];
      UOD_REG_BIST_SKIP + BYTE2:  reg_bist_rdata = reg_bist_skip_latch[BYTE_W+:BYTE_W];
      UOD_REG_BIST_RPR:           reg_bist_rdata[COUNT_W-1:0] = bist_rpr_cnt;
      UOD_REG_BIST_UNRPR:         reg_bist_rdata[COUNT_W-1:0] = bist_unrpr_cnt;
      UOD_REG_BIST_SPFAIL:        reg_bist_rdata = bist_spfail_cnt;
      default:                    reg_bist_rdata = ZERO_BYTE;
    endcase
  end

endmodule
