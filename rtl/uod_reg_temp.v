// ============================================================================
// uod_reg_temp.v : temperature scaling registers
// ============================================================================

module uod_reg_temp (
    input wire clk,
    input wire rst_n,

    // Decoded register access
    input wire       reg_write,
    input wire       reg_read,
    input wire [7:0] reg_addr,
    input wire [7:0] reg_wdata,

    // Range select and scales
    output reg         reg_temp_force,
    output reg  [ 2:0] reg_temp_range,
    output wire [31:0] reg_temp_scale,

    // Temperature state
    input wire [ 2:0] temp_range_acc,
    input wire [ 2:0] temp_range_use,
    input wire        temp_rise_wait,
    input wire [10:0] temp_t_eff,
    input wire [10:0] temp_pro_thr,

    // Read byte of this group
    output reg [7:0] reg_temp_rdata
);

  // The include files hold more constants than this group uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "uod_geom.vh"
  `include "uod_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  `include "uod_reg_access.vh"

  localparam integer BYTE_W = 8;
  localparam [7:0] ZERO_BYTE = 8'h00;
  localparam [7:0] BYTE1 = 8'd1;
  localparam [7:0] BYTE2 = 8'd2;
  localparam [7:0] BYTE3 = 8'd3;
  localparam [7:0] BYTE4 = 8'd4;

  localparam integer RANGE_W = 3;
  localparam integer SCALE_W = 4;
  localparam integer SCALE_SEL_W = 3;
  localparam [SCALE_W-1:0] SCALE_RESET = UOD_TEMP_SCALE_RESET[SCALE_W-1:0];

  // TEMP_STAT bits up to the proactive threshold, the rest reserved
  localparam integer STAT_W = UOD_TEMP_STAT_BYTES * BYTE_W;
  localparam integer STAT_USED_W = UOD_TEMP_F_PTHR + UOD_CNT_W;
  localparam integer STAT_LATCH_W = STAT_USED_W - BYTE_W;

  // ==========================================================================
  // Range select
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_temp_force <= 1'b0;
      reg_temp_range <= {RANGE_W{1'b0}};
    end else if (write_at(UOD_REG_TEMP_CTL)) begin
      reg_temp_force <= reg_wdata[UOD_TEMP_CTL_FORCE];
      reg_temp_range <= reg_wdata[UOD_TEMP_CTL_RANGE+:RANGE_W];
    end
  end

  // ==========================================================================
  // Scales, one register a range
  // ==========================================================================

  wire reg_temp_scale_hit;
  wire [SCALE_SEL_W-1:0] reg_temp_scale_sel;

  assign reg_temp_scale_hit = (reg_addr[7:SCALE_SEL_W] == UOD_REG_TEMP_SCALE0[7:SCALE_SEL_W]);
  assign reg_temp_scale_sel = reg_addr[SCALE_SEL_W-1:0];

  genvar g;
  generate
    for (g = 0; g < UOD_TEMP_RANGES; g = g + 1) begin : g_scale
      reg [SCALE_W-1:0] reg_temp_scale_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          reg_temp_scale_q <= SCALE_RESET;
        end else if (reg_write && reg_temp_scale_hit && (reg_temp_scale_sel == g)) begin
          reg_temp_scale_q <= reg_wdata[SCALE_W-1:0];
        end
      end

      assign reg_temp_scale[g*SCALE_W+:SCALE_W] = reg_temp_scale_q;
    end
  endgenerate

  // ==========================================================================
  // Status and its read latch
  // ==========================================================================

  wire [STAT_USED_W-1:0] reg_temp_stat_live;
  reg [STAT_LATCH_W-1:0] reg_temp_stat_latch;
  wire [STAT_W-1:0] reg_temp_stat_view;

  assign reg_temp_stat_live = {
    temp_pro_thr,
    {(UOD_TEMP_F_PTHR - UOD_TEMP_F_TEFF - UOD_CNT_W) {1'b0}},
    temp_t_eff,
    1'b0,
    temp_range_use,
    temp_rise_wait,
    temp_range_acc
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_temp_stat_latch <= {STAT_LATCH_W{1'b0}};
    end else if (read_at(UOD_REG_TEMP_STAT)) begin
      reg_temp_stat_latch <= reg_temp_stat_live[STAT_USED_W-1:BYTE_W];
    end
  end

  assign reg_temp_stat_view = {
    {(STAT_W - STAT_USED_W) {1'b0}}, reg_temp_stat_latch, reg_temp_stat_live[BYTE_W-1:0]
  };

  // ==========================================================================
  // Read data
  // ==========================================================================

  always @(*) begin
    reg_temp_rdata = ZERO_BYTE;
    case (reg_addr)
      UOD_REG_TEMP_CTL: begin
        reg_temp_rdata[UOD_TEMP_CTL_FORCE]          = reg_temp_force;
        reg_temp_rdata[UOD_TEMP_CTL_RANGE+:RANGE_W] = reg_temp_range;
      end
      UOD_REG_TEMP_STAT:         reg_temp_rdata = reg_temp_stat_view[0+:BYTE_W];
      UOD_REG_TEMP_STAT + BYTE1: reg_temp_rdata = reg_temp_stat_view[BYTE_W+:BYTE_W];
      UOD_REG_TEMP_STAT + BYTE2: reg_temp_rdata = reg_temp_stat_view[2*BYTE_W+:BYTE_W];
      UOD_REG_TEMP_STAT + BYTE3: reg_temp_rdata = reg_temp_stat_view[3*BYTE_W+:BYTE_W];
      UOD_REG_TEMP_STAT + BYTE4: reg_temp_rdata = reg_temp_stat_view[4*BYTE_W+:BYTE_W];
      default: begin
        if (reg_temp_scale_hit) begin
          reg_temp_rdata[SCALE_W-1:0] = reg_temp_scale[reg_temp_scale_sel*SCALE_W+:SCALE_W];
        end
      end
    endcase
  end

endmodule
