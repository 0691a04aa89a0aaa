// ============================================================================
// uod_ref_credit.v : refresh interval timer, credits and group pointers
// ============================================================================

module uod_ref_credit (
    input wire clk,
    input wire rst_n,

    // Interval timer
    input wire        ref_timer_en,
    input wire [15:0] reg_t_refi,

    // Executed refresh job
    input wire       ref_lb_refresh_gnt,
    input wire [4:0] ref_lb_refresh_gnt_bank,

    // Per-bank state
    output wire [ 31:0] ref_credit_at_min,
    output wire [ 31:0] ref_credit_above_zero,
    output wire [447:0] ref_group_pointer_flat,

    // Overflow event
    output reg       ref_ref_viol_valid,
    output reg [4:0] ref_ref_viol_bank,

    // Readback
    input  wire [ 4:0] reg_ref_sel,
    output wire [ 3:0] ref_sel_credit,
    output wire [13:0] ref_sel_ptr
);

  /* verilator lint_off UNUSEDPARAM */
  `include "uod_geom.vh"
  `include "uod_timing.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CREDIT_W = 4;
  localparam [CREDIT_W-1:0] CREDIT_TOP = UOD_CREDIT_MAX[CREDIT_W-1:0];
  localparam [CREDIT_W-1:0] CREDIT_BOTTOM = UOD_CREDIT_MIN[CREDIT_W-1:0];
  localparam [UOD_GROUP_W-1:0] LAST_GROUP = UOD_SPARE_GROUP[UOD_GROUP_W-1:0];

  function automatic [UOD_BANK_W-1:0] lowest_bank;
    input [UOD_NUM_BANKS-1:0] vec;
    integer k;
    begin
      lowest_bank = {UOD_BANK_W{1'b0}};
      for (k = UOD_NUM_BANKS - 1; k >= 0; k = k - 1) begin
        if (vec[k]) lowest_bank = k[UOD_BANK_W-1:0];
      end
    end
  endfunction

  // ==========================================================================
  // Interval timer
  // ==========================================================================

  reg  [15:0] ref_refi_count;
  wire        ref_refi_tick;

  assign ref_refi_tick = ref_timer_en & (ref_refi_count >= (reg_t_refi - 16'd1));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_refi_count <= 16'd0;
    end else if (!ref_timer_en || ref_refi_tick) begin
      ref_refi_count <= 16'd0;
    end else begin
      ref_refi_count <= ref_refi_count + 16'd1;
    end
  end

  // ==========================================================================
  // Per-bank credit and pointer
  // ==========================================================================

  wire [UOD_NUM_BANKS-1:0] ref_credit_over;
  wire [UOD_NUM_BANKS*CREDIT_W-1:0] ref_credit_count_flat;

  genvar b;
  generate
    for (b = 0; b < UOD_NUM_BANKS; b = b + 1) begin : g_bank
      reg  [   CREDIT_W-1:0] ref_credit_count;
      reg  [UOD_GROUP_W-1:0] ref_group_pointer;
      wire                   ref_refresh_executed;

      assign ref_refresh_executed = ref_lb_refresh_gnt & (ref_lb_refresh_gnt_bank == b);
      assign ref_credit_over[b] = ref_refi_tick & ~ref_refresh_executed
          & (ref_credit_count == CREDIT_TOP);
      assign ref_credit_at_min[b] = (ref_credit_count == CREDIT_BOTTOM);
      assign ref_credit_above_zero[b] = ~ref_credit_count[CREDIT_W-1]
          & (ref_credit_count != {CREDIT_W{1'b0}});
      assign ref_credit_count_flat[b*CREDIT_W+:CREDIT_W] = ref_credit_count;
      assign ref_group_pointer_flat[b*UOD_GROUP_W+:UOD_GROUP_W] = ref_group_pointer;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ref_credit_count <= {CREDIT_W{1'b0}};
        end else if (ref_refi_tick && !ref_refresh_executed) begin
          if (ref_credit_count != CREDIT_TOP) begin
            ref_credit_count <= ref_credit_count + 4'd1;
          end
        end else if (ref_refresh_executed && !ref_refi_tick) begin
          ref_credit_count <= ref_credit_count - 4'd1;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ref_group_pointer <= {UOD_GROUP_W{1'b0}};
        end else if (ref_refresh_executed) begin
          ref_group_pointer <= (ref_group_pointer == LAST_GROUP) ? {UOD_GROUP_W{1'b0}}
              : ref_group_pointer + 14'd1;
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Overflow event, one per tick
  // ==========================================================================

  // A tick that overflows several banks gives a single event, which names
  // the lowest of them.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_ref_viol_valid <= 1'b0;
      ref_ref_viol_bank  <= {UOD_BANK_W{1'b0}};
    end else begin
      ref_ref_viol_valid <= |ref_credit_over;
      ref_ref_viol_bank  <= lowest_bank(ref_credit_over);
    end
  end

  // ==========================================================================
  // Readback
  // ==========================================================================

  // Read straight from the flops, so that a read in the cycle after a REF_SEL
  // write shows the new bank as of the start of that cycle
  assign ref_sel_credit = ref_credit_count_flat[reg_ref_sel*CREDIT_W+:CREDIT_W];
  assign ref_sel_ptr    = ref_group_pointer_flat[reg_ref_sel*UOD_GROUP_W+:UOD_GROUP_W];

endmodule
