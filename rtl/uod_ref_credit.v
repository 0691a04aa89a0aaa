// ============================================================================
// uod_ref_credit.v : refresh interval timer, credits and group pointers
// ============================================================================

module uod_ref_credit (
    input wire clk,
    input wire rst_n,

    // Interval timer
    input wire        timer_en,
    input wire [15:0] reg_t_refi,

    // Executed refresh job
    input wire       ref_exec_valid,
    input wire [4:0] ref_exec_bank,

    // Per-bank state
    output wire [ 31:0] credit_at_min,
    output wire [447:0] group_ptr,

    // Overflow event
    output reg       ref_ref_viol_valid,
    output reg [4:0] ref_ref_viol_bank,

    // Readback
    input  wire [ 4:0] reg_ref_sel,
    output reg  [ 3:0] ref_sel_credit,
    output reg  [13:0] ref_sel_ptr
);

  /* verilator lint_off UNUSEDPARAM */
  `include "uod_geom.vh"
  `include "uod_timing.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CREDIT_W = 4;
  localparam [CREDIT_W-1:0] CREDIT_TOP = UOD_CREDIT_MAX[CREDIT_W-1:0];
  localparam [CREDIT_W-1:0] CREDIT_BOTTOM = UOD_CREDIT_MIN[CREDIT_W-1:0];
  localparam [UOD_GROUP_W-1:0] LAST_GROUP = UOD_SPARE_GROUP[UOD_GROUP_W-1:0];

  function [UOD_BANK_W-1:0] lowest_bank;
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

  reg  [15:0] refi_count;
  wire        refi_tick;

  assign refi_tick = timer_en & (refi_count >= (reg_t_refi - 16'd1));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refi_count <= 16'd0;
    end else if (!timer_en || refi_tick) begin
      refi_count <= 16'd0;
    end else begin
      refi_count <= refi_count + 16'd1;
    end
  end

  // ==========================================================================
  // Per-bank credit and pointer
  // ==========================================================================

  wire [UOD_NUM_BANKS-1:0] credit_over;
  wire [UOD_NUM_BANKS*CREDIT_W-1:0] credit_flat;

  genvar b;
  generate
    for (b = 0; b < UOD_NUM_BANKS; b = b + 1) begin : g_bank
      reg  [   CREDIT_W-1:0] credit;
      reg  [UOD_GROUP_W-1:0] pointer;
      wire                   executed;

      assign executed = ref_exec_valid & (ref_exec_bank == b);
      assign credit_over[b] = refi_tick & ~executed & (credit == CREDIT_TOP);
      assign credit_at_min[b] = (credit == CREDIT_BOTTOM);
      assign credit_flat[b*CREDIT_W+:CREDIT_W] = credit;
      assign group_ptr[b*UOD_GROUP_W+:UOD_GROUP_W] = pointer;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          credit <= {CREDIT_W{1'b0}};
        end else if (refi_tick && !executed) begin
          if (credit != CREDIT_TOP) begin
            credit <= credit + 4'd1;
          end
        end else if (executed && !refi_tick) begin
          credit <= credit - 4'd1;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pointer <= {UOD_GROUP_W{1'b0}};
        end else if (executed) begin
          pointer <= (pointer == LAST_GROUP) ? {UOD_GROUP_W{1'b0}} : pointer + 14'd1;
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Overflow events, lowest bank first
  // ==========================================================================

  // All banks usually overflow on the same tick, so the events queue here and
  // leave one per cycle. Ticks are at least 200 cycles apart, so the queue
  // drains long before the next one.
  reg  [UOD_NUM_BANKS-1:0] viol_pending;
  wire [   UOD_BANK_W-1:0] viol_next_bank;

  assign viol_next_bank = lowest_bank(viol_pending);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      viol_pending       <= {UOD_NUM_BANKS{1'b0}};
      ref_ref_viol_valid <= 1'b0;
      ref_ref_viol_bank  <= {UOD_BANK_W{1'b0}};
    end else begin
      viol_pending       <= (viol_pending & ~({{(UOD_NUM_BANKS-1){1'b0}}, 1'b1} << viol_next_bank))
          | credit_over;
      ref_ref_viol_valid <= |viol_pending;
      ref_ref_viol_bank <= viol_next_bank;
    end
  end

  // ==========================================================================
  // Readback
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_sel_credit <= {CREDIT_W{1'b0}};
      ref_sel_ptr    <= {UOD_GROUP_W{1'b0}};
    end else begin
      ref_sel_credit <= credit_flat[reg_ref_sel*CREDIT_W+:CREDIT_W];
      ref_sel_ptr    <= group_ptr[reg_ref_sel*UOD_GROUP_W+:UOD_GROUP_W];
    end
  end

endmodule
