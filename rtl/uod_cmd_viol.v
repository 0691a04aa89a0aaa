// ============================================================================
// uod_cmd_viol.v : violation classes, sticky flags and first latch
// ============================================================================

module uod_cmd_viol (
    input wire clk,
    input wire rst_n,

    // Row lane results of the check cycle
    input wire [31:0] cmd_row_cover_p1,
    input wire [31:0] cmd_row_busy_mask_p1,
    input wire [31:0] cmd_row_state_mask_p1,
    input wire [31:0] cmd_row_space_mask_p1,
    input wire        cmd_row_init_viol_p1,
    input wire        cmd_row_slot_viol_p1,
    input wire        cmd_row_state_viol_p1,
    input wire        cmd_row_table_viol_p1,
    input wire        cmd_row_space_viol_p1,
    input wire        cmd_row_accept_p1,

    // Column lane results of the check cycle
    input wire [4:0] cmd_col_bank_p1,
    input wire       cmd_col_slot_viol_p1,
    input wire       cmd_col_state_viol_p1,
    input wire       cmd_col_table_viol_p1,
    input wire       cmd_col_space_viol_p1,
    input wire       cmd_col_accept_p1,

    // Violation events of other units
    input wire       mit_bo_viol_valid,
    input wire [4:0] mit_bo_viol_bank,
    input wire       ref_ref_viol_valid,
    input wire [4:0] ref_ref_viol_bank,
    input wire [6:0] reg_viol_clr,

    // Flags and first violation
    output reg [6:0] cmd_viol_flags,
    output reg       cmd_viol_first_valid,
    output reg [2:0] cmd_viol_first_class,
    output reg [4:0] cmd_viol_first_bank
);

  // The include files hold more constants than this unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "uod_geom.vh"
  `include "uod_ops.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CLASS_W = 3;

  function automatic [UOD_BANK_W-1:0] lowest_bank;
    input [UOD_NUM_BANKS-1:0] mask;
    integer bit_index;
    begin
      lowest_bank = {UOD_BANK_W{1'b0}};
      for (bit_index = UOD_NUM_BANKS - 1; bit_index >= 0; bit_index = bit_index - 1) begin
        if (mask[bit_index]) begin
          lowest_bank = bit_index[UOD_BANK_W-1:0];
        end
      end
    end
  endfunction

  // ==========================================================================
  // Violation classes of this cycle
  // ==========================================================================

  reg                  cmd_row_viol_p1;
  reg [   CLASS_W-1:0] cmd_row_class_p1;
  reg [UOD_BANK_W-1:0] cmd_row_viol_bank_p1;
  reg                  cmd_col_viol_p1;
  reg [   CLASS_W-1:0] cmd_col_class_p1;

  // Each command raises at most one class: init, then slot, then state, then
  // table, and spacing only for a command that is executed.
  always @(*) begin
    cmd_row_viol_p1      = 1'b1;
    cmd_row_class_p1     = UOD_VIOL_SPACING;
    cmd_row_viol_bank_p1 = lowest_bank(cmd_row_cover_p1);
    if (cmd_row_init_viol_p1) begin
      cmd_row_class_p1 = UOD_VIOL_INIT;
    end else if (cmd_row_slot_viol_p1) begin
      cmd_row_class_p1     = UOD_VIOL_SLOT;
      cmd_row_viol_bank_p1 = lowest_bank(cmd_row_busy_mask_p1);
    end else if (cmd_row_state_viol_p1) begin
      cmd_row_class_p1     = UOD_VIOL_STATE;
      cmd_row_viol_bank_p1 = lowest_bank(cmd_row_state_mask_p1);
    end else if (cmd_row_table_viol_p1) begin
      cmd_row_class_p1 = UOD_VIOL_TABLE;
    end else if (cmd_row_accept_p1 & cmd_row_space_viol_p1) begin
      if (|cmd_row_space_mask_p1) begin
        cmd_row_viol_bank_p1 = lowest_bank(cmd_row_space_mask_p1);
      end
    end else begin
      cmd_row_viol_p1 = 1'b0;
    end
  end

  always @(*) begin
    cmd_col_viol_p1  = 1'b1;
    cmd_col_class_p1 = UOD_VIOL_SPACING;
    if (cmd_col_slot_viol_p1) begin
      cmd_col_class_p1 = UOD_VIOL_SLOT;
    end else if (cmd_col_state_viol_p1) begin
      cmd_col_class_p1 = UOD_VIOL_STATE;
    end else if (cmd_col_table_viol_p1) begin
      cmd_col_class_p1 = UOD_VIOL_TABLE;
    end else if (!(cmd_col_accept_p1 & cmd_col_space_viol_p1)) begin
      cmd_col_viol_p1 = 1'b0;
    end
  end

  // ==========================================================================
  // Sticky flags and first-violation latch
  // ==========================================================================

  reg  [UOD_NUM_VIOL-1:0] cmd_viol_set;
  reg                     cmd_lane_viol;
  reg  [     CLASS_W-1:0] cmd_lane_class;
  reg  [  UOD_BANK_W-1:0] cmd_lane_bank;
  reg                     cmd_lane_first;
  reg                     cmd_first_take;
  reg  [     CLASS_W-1:0] cmd_first_class;
  reg  [  UOD_BANK_W-1:0] cmd_first_bank;
  wire [UOD_NUM_VIOL-1:0] cmd_viol_kept;
  wire [UOD_NUM_VIOL-1:0] cmd_viol_next;

  // Lowest class wins, and the row lane wins a tie with the column lane. The
  // table class of a lane ranks after the back-off and refresh events.
  always @(*) begin
    cmd_viol_set = {UOD_NUM_VIOL{1'b0}};
    if (cmd_row_viol_p1) begin
      cmd_viol_set[cmd_row_class_p1] = 1'b1;
    end
    if (cmd_col_viol_p1) begin
      cmd_viol_set[cmd_col_class_p1] = 1'b1;
    end
    cmd_viol_set[UOD_VIOL_BACKOFF] = mit_bo_viol_valid;
    cmd_viol_set[UOD_VIOL_REFRESH] = ref_ref_viol_valid;

    cmd_lane_viol = cmd_row_viol_p1 | cmd_col_viol_p1;
    cmd_lane_class = cmd_col_class_p1;
    cmd_lane_bank = cmd_col_bank_p1;
    if (cmd_row_viol_p1 & (!cmd_col_viol_p1 | (cmd_row_class_p1 <= cmd_col_class_p1))) begin
      cmd_lane_class = cmd_row_class_p1;
      cmd_lane_bank  = cmd_row_viol_bank_p1;
    end
    cmd_lane_first = cmd_lane_viol &
        (!mit_bo_viol_valid | (cmd_lane_class < UOD_VIOL_BACKOFF)) &
        (!ref_ref_viol_valid | (cmd_lane_class < UOD_VIOL_REFRESH));

    cmd_first_take = 1'b1;
    cmd_first_class = UOD_VIOL_SPACING;
    cmd_first_bank = {UOD_BANK_W{1'b0}};
    if (cmd_lane_first) begin
      cmd_first_class = cmd_lane_class;
      cmd_first_bank  = cmd_lane_bank;
    end else if (mit_bo_viol_valid) begin
      cmd_first_class = UOD_VIOL_BACKOFF;
      cmd_first_bank  = mit_bo_viol_bank;
    end else if (ref_ref_viol_valid) begin
      cmd_first_class = UOD_VIOL_REFRESH;
      cmd_first_bank  = ref_ref_viol_bank;
    end else if (cmd_lane_viol) begin
      cmd_first_class = cmd_lane_class;
      cmd_first_bank  = cmd_lane_bank;
    end else begin
      cmd_first_take = 1'b0;
    end
  end

  // A flag being set wins over its clear in the same cycle.
  assign cmd_viol_kept = cmd_viol_flags & ~reg_viol_clr;
  assign cmd_viol_next = cmd_viol_kept | cmd_viol_set;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_viol_flags       <= {UOD_NUM_VIOL{1'b0}};
      cmd_viol_first_valid <= 1'b0;
      cmd_viol_first_class <= {CLASS_W{1'b0}};
      cmd_viol_first_bank  <= {UOD_BANK_W{1'b0}};
    end else begin
      cmd_viol_flags       <= cmd_viol_next;
      cmd_viol_first_valid <= |cmd_viol_next;
      if (~(|cmd_viol_next)) begin
        cmd_viol_first_class <= {CLASS_W{1'b0}};
        cmd_viol_first_bank  <= {UOD_BANK_W{1'b0}};
      end else if (~(|cmd_viol_kept) & cmd_first_take) begin
        cmd_viol_first_class <= cmd_first_class;
        cmd_viol_first_bank  <= cmd_first_bank;
      end
    end
  end

endmodule
