// ============================================================================
// uod_row.v : row mapping, fuse load, repair and array lane A
// ============================================================================

module uod_row (
    input wire clk,
    input wire rst_n,

    // Host row commands
    input wire        cmd_row_valid_p2,
    input wire [ 2:0] cmd_row_op_p2,
    input wire [ 4:0] cmd_row_bank_p2,
    input wire [16:0] cmd_row_row_p2,
    input wire        cmd_nrr_valid_p2,

    // Array row lane A
    output reg        arr_a_valid,
    output reg [ 2:0] arr_a_op,
    output reg [ 4:0] arr_a_bank,
    output reg [17:0] arr_a_prow,

    // Neighbor refresh row, mapped
    output reg        row_nrr_valid_p4,
    output reg [ 4:0] row_nrr_bank_p4,
    output reg [17:0] row_nrr_prow_p4,
    output reg        row_nrr_lost_p4,

    // Status
    output wire row_init_done,

    // Fuse load and program
    output wire        fuse_load_req,
    input  wire        fuse_load_valid,
    input  wire        fuse_load_bit,
    output reg         fuse_prog_req,
    output wire [ 4:0] fuse_prog_bank,
    output wire [ 2:0] fuse_prog_entry,
    output wire [16:0] fuse_prog_row,
    input  wire        fuse_prog_ack,

    // ECS mapping
    input  wire        ecs_map_req,
    input  wire [ 4:0] ecs_map_bank,
    input  wire [16:0] ecs_map_row,
    output reg         row_ecs_map_valid,
    output reg  [17:0] row_ecs_map_prow,
    output reg         row_ecs_map_served,

    // Neighbours
    input  wire [17:0] mit_nbr_prow,
    output wire [17:0] row_nbr_prow_m2,
    output wire [17:0] row_nbr_prow_m1,
    output wire [17:0] row_nbr_prow_p1,
    output wire [17:0] row_nbr_prow_p2,
    output wire [ 3:0] row_nbr_valid,

    // Repair
    input  wire [ 4:0] reg_rpr_bank,
    input  wire        reg_sppr_req,
    input  wire [16:0] reg_sppr_row,
    input  wire        reg_hppr_req,
    input  wire [16:0] reg_hppr_row,
    input  wire        reg_sppr_clr,
    input  wire        reg_rpr_err_clr,
    output wire        row_rpr_busy,
    output reg         row_rpr_err,
    output wire [ 3:0] row_soft_used,
    output wire [ 7:0] row_hard_used,

    // Hard table RAM
    output wire         row_ram_rd_en,
    output wire [  4:0] row_ram_rd_addr,
    input  wire [191:0] row_ram_rd_data,
    output wire         row_ram_wr_en,
    output wire [  4:0] row_ram_wr_addr,
    output wire [191:0] row_ram_wr_data,

    // Table protection
    input  wire        reg_rtab_scrub_en,
    input  wire        reg_rtab_reload,
    input  wire        reg_rtab_clear,
    output wire [31:0] row_rtab_refuse,
    output reg         row_rtab_untrust_valid,
    output reg  [ 4:0] row_rtab_untrust_bank,
    output wire        row_rtab_block_ecs,
    output wire [ 7:0] row_rtab_ce_cnt,
    output wire        row_rtab_ce_seen,
    output wire        row_rtab_reloading,
    output wire [31:0] row_rtab_lost,
    output wire        row_rtab_first_valid,
    output wire [ 4:0] row_rtab_first_bank,
    output wire        row_rtab_wb_pend,

    // Repair retire to the errant-address log
    output reg        row_log_ret_valid,
    output reg [ 4:0] row_log_ret_bank,
    output reg [16:0] row_log_ret_row,
    output reg [ 4:0] row_log_ret_tag,
    output reg        row_log_rel_valid,
    output reg [ 4:0] row_log_rel_bank,
    output reg [ 3:0] row_log_rel_mask,
    output reg [67:0] row_log_rel_rows
);

  // The include files hold more constants than this unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "uod_geom.vh"
  `include "uod_ops.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ENT_W = UOD_FUSE_ENT_W;
  localparam integer WORD_W = UOD_FUSE_BANK_W;
  localparam integer SOFT_BASE = UOD_NUM_HARD;
  localparam integer SPARE_PAD_W = UOD_PROW_W - 1 - UOD_SPARE_W;
  localparam integer LOAD_BIT_W = 5;
  localparam integer LOAD_LAST_BIT = ENT_W - 1;
  localparam integer LOAD_LAST_ENTRY = UOD_NUM_HARD - 1;
  localparam integer LOAD_LAST_BANK = UOD_NUM_BANKS - 1;
  localparam integer NORMAL_LAST = UOD_NUM_ROWS - 1;
  localparam integer SPARE_LAST = UOD_NUM_SPARES - 1;

  // Fuse load states
  localparam [1:0] LOAD_START = 2'd0;
  localparam [1:0] LOAD_SHIFT = 2'd1;
  localparam [1:0] LOAD_FLUSH = 2'd2;
  localparam [1:0] LOAD_DONE = 2'd3;

  // Hard repair states
  localparam [2:0] RPR_IDLE = 3'd0;
  localparam [2:0] RPR_READ = 3'd1;
  localparam [2:0] RPR_WAIT = 3'd2;
  localparam [2:0] RPR_PROG = 3'd3;
  localparam [2:0] RPR_COMMIT = 3'd4;

  function automatic [UOD_SPARE_W-1:0] top_hard;
    input [UOD_NUM_HARD-1:0] hit;
    integer i;
    begin
      top_hard = {UOD_SPARE_W{1'b0}};
      for (i = 0; i < UOD_NUM_HARD; i = i + 1) begin
        if (hit[i]) top_hard = i[UOD_SPARE_W-1:0];
      end
    end
  endfunction

  function automatic [UOD_SPARE_W-1:0] top_soft;
    input [UOD_NUM_SOFT-1:0] hit;
    integer i;
    begin
      top_soft = SOFT_BASE[UOD_SPARE_W-1:0];
      for (i = 0; i < UOD_NUM_SOFT; i = i + 1) begin
        if (hit[i]) top_soft = SOFT_BASE[UOD_SPARE_W-1:0] + i[UOD_SPARE_W-1:0];
      end
    end
  endfunction

  function automatic [UOD_HARD_W-1:0] next_hard;
    input [UOD_NUM_HARD-1:0] used;
    integer i;
    begin
      next_hard = {UOD_HARD_W{1'b0}};
      for (i = 0; i < UOD_NUM_HARD - 1; i = i + 1) begin
        if (used[i]) next_hard = i[UOD_HARD_W-1:0] + 1'b1;
      end
    end
  endfunction

  function automatic [UOD_SOFT_W-1:0] next_soft;
    input [UOD_NUM_SOFT-1:0] used;
    integer i;
    begin
      next_soft = {UOD_SOFT_W{1'b0}};
      for (i = 0; i < UOD_NUM_SOFT - 1; i = i + 1) begin
        if (used[i]) next_soft = i[UOD_SOFT_W-1:0] + 1'b1;
      end
    end
  endfunction

  // ==========================================================================
  // Repair tables
  // ==========================================================================

  // Table check results and state
  wire [      WORD_W-1:0] tab_rd_word;
  wire                    tab_rd_ue;
  wire                    tab_reload_refused;

  reg  [UOD_NUM_SOFT-1:0] row_soft_valid_q   [             0:UOD_NUM_BANKS-1];
  reg  [   UOD_ROW_W-1:0] row_soft_row_q     [0:UOD_NUM_BANKS*UOD_NUM_SOFT-1];
  reg  [UOD_NUM_HARD-1:0] row_hard_valid_q   [             0:UOD_NUM_BANKS-1];

  // ==========================================================================
  // Fuse load
  // ==========================================================================

  reg  [             1:0] row_load_state_q;
  reg  [  LOAD_BIT_W-1:0] row_load_bit_q;
  reg  [  UOD_HARD_W-1:0] row_load_entry_q;
  reg  [  UOD_BANK_W-1:0] row_load_bank_q;
  reg  [       ENT_W-2:0] row_load_shift_q;
  reg  [      WORD_W-1:0] row_load_word_q;
  reg                     row_load_wr_q;
  reg  [  UOD_BANK_W-1:0] row_load_wr_bank_q;
  reg                     row_init_q;
  wire                    row_load_run;
  wire                    row_load_end;
  wire                    tab_reload_go;

  wire                    row_load_take;
  wire [       ENT_W-1:0] row_load_entry_val;
  wire                    row_load_entry_end;
  wire                    row_load_bank_end;
  wire                    row_load_last;

  // The load after reset sets init done, which a reload leaves set.
  assign fuse_load_req = (row_load_state_q == LOAD_SHIFT);
  assign row_init_done = row_init_q;
  assign row_load_run = (row_load_state_q != LOAD_DONE);
  assign row_load_end = (row_load_state_q == LOAD_FLUSH);

  assign row_load_take = fuse_load_req & fuse_load_valid;
  assign row_load_entry_val = {row_load_shift_q[ENT_W-2:0], fuse_load_bit};
  assign row_load_entry_end = row_load_take & (row_load_bit_q == LOAD_LAST_BIT[LOAD_BIT_W-1:0]);
  assign row_load_bank_end  = row_load_entry_end & (row_load_entry_q == LOAD_LAST_ENTRY[UOD_HARD_W-1:0]);
  assign row_load_last = row_load_bank_end & (row_load_bank_q == LOAD_LAST_BANK[UOD_BANK_W-1:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_load_state_q   <= LOAD_START;
      row_load_bit_q     <= {LOAD_BIT_W{1'b0}};
      row_load_entry_q   <= {UOD_HARD_W{1'b0}};
      row_load_bank_q    <= {UOD_BANK_W{1'b0}};
      row_load_wr_q      <= 1'b0;
      row_load_wr_bank_q <= {UOD_BANK_W{1'b0}};
      row_init_q         <= 1'b0;
    end else begin
      case (row_load_state_q)
        LOAD_START: row_load_state_q <= LOAD_SHIFT;
        LOAD_SHIFT: if (row_load_last) row_load_state_q <= LOAD_FLUSH;
        LOAD_FLUSH: row_load_state_q <= LOAD_DONE;
        default:    if (tab_reload_go) row_load_state_q <= LOAD_START;
      endcase

      if (row_load_end) begin
        row_init_q <= 1'b1;
      end

      // A complete load leaves the bit, entry and bank counts at zero, where
      // a reload starts.
      if (row_load_take) begin
        row_load_bit_q <= row_load_entry_end ? {LOAD_BIT_W{1'b0}} : row_load_bit_q + 1'b1;
      end
      if (row_load_entry_end) begin
        row_load_entry_q <= row_load_entry_q + 1'b1;
      end
      if (row_load_bank_end) begin
        row_load_bank_q <= row_load_bank_q + 1'b1;
      end

      row_load_wr_q <= row_load_bank_end;
      if (row_load_bank_end) begin
        row_load_wr_bank_q <= row_load_bank_q;
      end
    end
  end

  // Entry assembly, written to the RAM in the cycle after a bank completes
  always @(posedge clk) begin
    if (row_load_take) begin
      row_load_shift_q <= row_load_entry_val[ENT_W-2:0];
    end
    if (row_load_entry_end) begin
      row_load_word_q[row_load_entry_q*ENT_W+:ENT_W] <= row_load_entry_val;
    end
  end

  // ==========================================================================
  // Repair requests
  // ==========================================================================

  // Every request is registered once and acted on in the following cycle. The
  // soft table therefore changes two cycles after the pulse, which places the
  // mapping boundary exactly at the port cycle of the register write.
  reg                     rpr_soft_req_r1;
  reg                     rpr_hard_req_r1;
  reg                     rpr_clr_r1;
  reg                     rpr_err_clr_r1;
  reg  [  UOD_BANK_W-1:0] rpr_bank_r1;
  reg  [   UOD_ROW_W-1:0] rpr_soft_row_r1;
  reg  [   UOD_ROW_W-1:0] rpr_hard_row_r1;

  reg  [             2:0] rpr_state_q;
  reg  [  UOD_BANK_W-1:0] rpr_bank_q;
  reg  [  UOD_HARD_W-1:0] rpr_entry_q;
  reg  [   UOD_ROW_W-1:0] rpr_row_q;
  reg  [      WORD_W-1:0] rpr_word_q;

  wire [UOD_NUM_SOFT-1:0] rpr_soft_cur;
  wire [UOD_NUM_HARD-1:0] rpr_hard_cur;
  wire [  UOD_SOFT_W-1:0] rpr_soft_next;
  wire [  UOD_HARD_W-1:0] rpr_hard_next;
  wire                    rpr_blocked;
  wire                    rpr_soft_err;
  wire                    rpr_hard_err;
  wire                    rpr_soft_take;
  wire                    rpr_hard_take;
  wire                    rpr_rd_gnt_p2;
  wire                    rpr_abandon;
  wire                    rpr_lost;
  wire [      WORD_W-1:0] rpr_word_ins;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rpr_soft_req_r1 <= 1'b0;
      rpr_hard_req_r1 <= 1'b0;
      rpr_clr_r1      <= 1'b0;
      rpr_err_clr_r1  <= 1'b0;
      rpr_bank_r1     <= {UOD_BANK_W{1'b0}};
      rpr_soft_row_r1 <= {UOD_ROW_W{1'b0}};
      rpr_hard_row_r1 <= {UOD_ROW_W{1'b0}};
    end else begin
      rpr_soft_req_r1 <= reg_sppr_req;
      rpr_hard_req_r1 <= reg_hppr_req;
      rpr_clr_r1      <= reg_sppr_clr;
      rpr_err_clr_r1  <= reg_rpr_err_clr;
      rpr_bank_r1     <= reg_rpr_bank;
      rpr_soft_row_r1 <= reg_sppr_row;
      rpr_hard_row_r1 <= reg_hppr_row;
    end
  end

  // A clear in the same cycle as a soft request is applied first, so the
  // request takes soft entry 0.
  assign rpr_soft_cur  = rpr_clr_r1 ? {UOD_NUM_SOFT{1'b0}} : row_soft_valid_q[rpr_bank_r1];
  assign rpr_hard_cur  = row_hard_valid_q[rpr_bank_r1];

  // Next entry is one above the highest used one, so a later repair of the
  // same row always has the higher index and wins.
  assign rpr_soft_next = next_soft(rpr_soft_cur);
  assign rpr_hard_next = next_hard(rpr_hard_cur);

  assign rpr_lost      = row_rtab_lost[rpr_bank_r1];
  assign rpr_blocked   = ~row_init_done | row_rpr_busy | row_rtab_reloading;
  assign rpr_soft_err  = rpr_soft_req_r1 & (rpr_blocked | rpr_soft_cur[UOD_NUM_SOFT-1]);
  assign rpr_hard_err  = rpr_hard_req_r1 & (rpr_blocked | rpr_hard_cur[UOD_NUM_HARD-1] | rpr_lost);
  assign rpr_soft_take = rpr_soft_req_r1 & ~rpr_soft_err;
  assign rpr_hard_take = rpr_hard_req_r1 & ~rpr_hard_err;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_rpr_err <= 1'b0;
    end else begin
      row_rpr_err <= rpr_soft_err | rpr_hard_err | tab_reload_refused | rpr_abandon |
                     (row_rpr_err & ~rpr_err_clr_r1);
    end
  end

  // ==========================================================================
  // Soft and hard valid bits
  // ==========================================================================

  integer bank;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (bank = 0; bank < UOD_NUM_BANKS; bank = bank + 1) begin
        row_soft_valid_q[bank] <= {UOD_NUM_SOFT{1'b0}};
        row_hard_valid_q[bank] <= {UOD_NUM_HARD{1'b0}};
      end
    end else begin
      if (rpr_clr_r1 | rpr_soft_take) begin
        row_soft_valid_q[rpr_bank_r1] <= rpr_soft_cur | ({UOD_NUM_SOFT{rpr_soft_take}} &
                                                         ({{(UOD_NUM_SOFT - 1) {1'b0}}, 1'b1} << rpr_soft_next));
      end
      if (row_load_entry_end) begin
        row_hard_valid_q[row_load_bank_q][row_load_entry_q] <= row_load_entry_val[ENT_W-1];
      end
      if (rpr_state_q == RPR_COMMIT) begin
        row_hard_valid_q[rpr_bank_q][rpr_entry_q] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rpr_soft_take) begin
      row_soft_row_q[{rpr_bank_r1, rpr_soft_next}] <= rpr_soft_row_r1;
    end
  end

  // Entry valid bits of the selected bank, read straight from the flops so a
  // read of RPR_SOFT or RPR_HARD sees an RPR_BANK written one cycle earlier
  assign row_soft_used = row_soft_valid_q[reg_rpr_bank];
  assign row_hard_used = row_hard_valid_q[reg_rpr_bank];

  // ==========================================================================
  // Hard repair and fuse program
  // ==========================================================================

  assign row_rpr_busy    = (rpr_state_q != RPR_IDLE);
  assign fuse_prog_bank  = rpr_bank_q;
  assign fuse_prog_entry = rpr_entry_q;
  assign fuse_prog_row   = rpr_row_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rpr_state_q   <= RPR_IDLE;
      rpr_bank_q    <= {UOD_BANK_W{1'b0}};
      rpr_entry_q   <= {UOD_HARD_W{1'b0}};
      rpr_row_q     <= {UOD_ROW_W{1'b0}};
      fuse_prog_req <= 1'b0;
    end else begin
      case (rpr_state_q)
        RPR_IDLE: begin
          if (rpr_hard_take) begin
            rpr_state_q <= RPR_READ;
            rpr_bank_q  <= rpr_bank_r1;
            rpr_entry_q <= rpr_hard_next;
            rpr_row_q   <= rpr_hard_row_r1;
          end
        end
        RPR_READ: begin
          if (rpr_rd_gnt_p2) rpr_state_q <= RPR_WAIT;
        end
        RPR_WAIT: begin
          if (rpr_abandon) begin
            rpr_state_q <= RPR_IDLE;
          end else begin
            rpr_state_q   <= RPR_PROG;
            fuse_prog_req <= 1'b1;
          end
        end
        RPR_PROG: begin
          if (fuse_prog_ack) begin
            rpr_state_q   <= RPR_COMMIT;
            fuse_prog_req <= 1'b0;
          end
        end
        default: rpr_state_q <= RPR_IDLE;
      endcase
    end
  end

  // A word read with an uncorrectable entry would write a wrong entry back,
  // so the repair ends before the fuse is programmed.
  assign rpr_abandon = (rpr_state_q == RPR_WAIT) & tab_rd_ue;

  // Read-modify-write of the bank word, since the RAM has no write mask
  genvar entry;
  generate
    for (entry = 0; entry < UOD_NUM_HARD; entry = entry + 1) begin : g_ins
      assign rpr_word_ins[entry*ENT_W+:ENT_W] = (rpr_entry_q == entry) ? {1'b1, rpr_row_q}
                                                : tab_rd_word[entry*ENT_W+:ENT_W];
    end
  endgenerate

  always @(posedge clk) begin
    if (rpr_state_q == RPR_WAIT) begin
      rpr_word_q <= rpr_word_ins;
    end
  end

  // ==========================================================================
  // Lookup, cycle 2
  // ==========================================================================

  wire                    row_host_act_p2;
  wire                    row_host_look_p2;
  wire                    row_ecs_gnt_p2;
  wire                    row_ecs_skip_p2;
  wire                    row_ecs_wait_p2;
  wire                    tab_scrub_rd;
  wire [  UOD_BANK_W-1:0] tab_scrub_bank;
  wire                    tab_port_busy;
  wire                    tab_block_next;
  wire [  UOD_BANK_W-1:0] row_look_bank_p2;
  wire [   UOD_ROW_W-1:0] row_look_row_p2;
  wire [UOD_NUM_SOFT-1:0] row_soft_hit_p2;

  reg                     row_lane_valid_p3;
  reg  [             2:0] row_lane_op_p3;
  reg  [  UOD_BANK_W-1:0] row_lane_bank_p3;
  reg                     row_look_host_p3;
  reg                     row_look_nrr_p3;
  reg                     row_look_ecs_p3;
  reg                     row_look_ecs_read_p3;
  reg  [   UOD_ROW_W-1:0] row_look_row_p3;
  reg  [UOD_NUM_SOFT-1:0] row_soft_hit_p3;

  // Host ACTs and NRRs own the RAM read port, then ECS, then the repair read,
  // then the table scrub. ECS is not granted again until its answer has been
  // seen. An NRR is looked up exactly as an ACT, so a repair meets it with the
  // ACT's timing. While ECS is blocked its lookup is granted without a read and
  // answered as not served.
  assign row_host_act_p2 = cmd_row_valid_p2 & (cmd_row_op_p2 == UOD_AOP_ACT);
  assign row_host_look_p2 = row_host_act_p2 | cmd_nrr_valid_p2;
  assign row_ecs_wait_p2 = ecs_map_req & row_init_done & ~row_look_ecs_p3 & ~row_ecs_map_valid;
  assign row_ecs_gnt_p2 = row_ecs_wait_p2 & ~row_rtab_block_ecs & ~row_host_look_p2;
  assign row_ecs_skip_p2 = row_ecs_wait_p2 & row_rtab_block_ecs;
  assign rpr_rd_gnt_p2 = (rpr_state_q == RPR_READ) & ~row_host_look_p2 & ~row_ecs_gnt_p2;
  assign tab_port_busy = row_host_look_p2 | row_ecs_gnt_p2 | (rpr_state_q == RPR_READ);

  assign row_look_bank_p2 = row_host_look_p2 ? cmd_row_bank_p2 : ecs_map_bank;
  assign row_look_row_p2 = row_host_look_p2 ? cmd_row_row_p2 : ecs_map_row;

  genvar slot;
  generate
    for (slot = 0; slot < UOD_NUM_SOFT; slot = slot + 1) begin : g_soft_hit
      assign row_soft_hit_p2[slot] = row_soft_valid_q[row_look_bank_p2][slot] &
          (row_soft_row_q[{row_look_bank_p2, slot[UOD_SOFT_W-1:0]}] == row_look_row_p2);
    end
  endgenerate

  assign row_ram_rd_en = row_host_look_p2 | row_ecs_gnt_p2 | rpr_rd_gnt_p2 | tab_scrub_rd;
  assign row_ram_rd_addr = row_host_look_p2 ? cmd_row_bank_p2 :
                           row_ecs_gnt_p2   ? ecs_map_bank    :
                           rpr_rd_gnt_p2    ? rpr_bank_q      : tab_scrub_bank;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_lane_valid_p3 <= 1'b0;
      row_lane_op_p3    <= UOD_AOP_ACT;
      row_lane_bank_p3  <= {UOD_BANK_W{1'b0}};
      row_look_host_p3  <= 1'b0;
      row_look_nrr_p3   <= 1'b0;
      row_look_ecs_p3   <= 1'b0;
      row_look_row_p3   <= {UOD_ROW_W{1'b0}};
      row_soft_hit_p3   <= {UOD_NUM_SOFT{1'b0}};
    end else begin
      row_lane_valid_p3 <= cmd_row_valid_p2;
      row_lane_op_p3    <= cmd_row_op_p2;
      row_lane_bank_p3  <= cmd_row_bank_p2;
      row_look_host_p3  <= row_host_act_p2;
      row_look_nrr_p3   <= cmd_nrr_valid_p2;
      row_look_ecs_p3   <= row_ecs_gnt_p2 | row_ecs_skip_p2;
      row_look_row_p3   <= row_look_row_p2;
      row_soft_hit_p3   <= row_soft_hit_p2;
    end
  end

  // ECS lookup that read the table, as opposed to one granted while blocked
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_look_ecs_read_p3 <= 1'b0;
    end else begin
      row_look_ecs_read_p3 <= row_ecs_gnt_p2;
    end
  end

  // ==========================================================================
  // Hard match and physical row, cycle 3
  // ==========================================================================

  wire [UOD_NUM_HARD-1:0] row_hard_hit_p3;
  wire [ UOD_SPARE_W-1:0] row_spare_p3;
  wire [  UOD_PROW_W-1:0] row_prow_p3;

  generate
    for (entry = 0; entry < UOD_NUM_HARD; entry = entry + 1) begin : g_hard_hit
      assign row_hard_hit_p3[entry] = tab_rd_word[entry*ENT_W+ENT_W-1] &
          (tab_rd_word[entry*ENT_W+:UOD_ROW_W] == row_look_row_p3);
    end
  endgenerate

  assign row_spare_p3 = (|row_soft_hit_p3) ? top_soft(row_soft_hit_p3) : top_hard(row_hard_hit_p3);
  assign row_prow_p3  = (|{row_soft_hit_p3, row_hard_hit_p3}) ?
                        {1'b1, {SPARE_PAD_W{1'b0}}, row_spare_p3} : {1'b0, row_look_row_p3};

  // ==========================================================================
  // Lane A, NRR row and ECS answer, cycle 4
  // ==========================================================================

  // The NRR never reaches lane A, because cmd_row_valid_p2 stays low for it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arr_a_valid       <= 1'b0;
      arr_a_op          <= UOD_AOP_ACT;
      arr_a_bank        <= {UOD_BANK_W{1'b0}};
      arr_a_prow        <= {UOD_PROW_W{1'b0}};
      row_nrr_valid_p4  <= 1'b0;
      row_nrr_bank_p4   <= {UOD_BANK_W{1'b0}};
      row_nrr_prow_p4   <= {UOD_PROW_W{1'b0}};
      row_ecs_map_valid <= 1'b0;
      row_ecs_map_prow  <= {UOD_PROW_W{1'b0}};
    end else begin
      arr_a_valid       <= row_lane_valid_p3;
      arr_a_op          <= row_lane_op_p3;
      arr_a_bank        <= row_lane_bank_p3;
      arr_a_prow        <= row_look_host_p3 ? row_prow_p3 : {UOD_PROW_W{1'b0}};
      row_nrr_valid_p4  <= row_look_nrr_p3;
      row_ecs_map_valid <= row_look_ecs_p3;
      if (row_look_nrr_p3) begin
        row_nrr_bank_p4 <= row_lane_bank_p3;
        row_nrr_prow_p4 <= row_prow_p3;
      end
      if (row_look_ecs_p3) begin
        row_ecs_map_prow <= row_look_ecs_read_p3 ? row_prow_p3 : {UOD_PROW_W{1'b0}};
      end
    end
  end

  // Table results of the lookup
  wire row_untrust_p3;

  assign row_untrust_p3 = row_look_host_p3 & tab_rd_ue;

  // An ECS answer is not served when ECS is blocked in any cycle up to the
  // answer. The next block state takes in a bank marked lost by this read.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_nrr_lost_p4        <= 1'b0;
      row_ecs_map_served     <= 1'b0;
      row_rtab_untrust_valid <= 1'b0;
      row_rtab_untrust_bank  <= {UOD_BANK_W{1'b0}};
    end else begin
      row_nrr_lost_p4 <= row_look_nrr_p3 & tab_rd_ue;
      row_ecs_map_served     <= row_look_ecs_read_p3 & ~row_rtab_block_ecs & ~tab_block_next &
                                ~tab_rd_ue;
      row_rtab_untrust_valid <= row_untrust_p3;
      row_rtab_untrust_bank <= row_untrust_p3 ? row_lane_bank_p3 : {UOD_BANK_W{1'b0}};
    end
  end

  // ==========================================================================
  // Repair retire
  // ==========================================================================

  localparam integer TAG_W = UOD_LOG_TAG_W;
  localparam integer RET_ROWS_W = UOD_NUM_SOFT * UOD_ROW_W;
  localparam [UOD_SPARE_W-1:0] SOFT_FIRST = SOFT_BASE[UOD_SPARE_W-1:0];

  // Soft repair, in force from the cycle after rpr_soft_take
  wire [TAG_W-1:0] ret_soft_tag;

  assign ret_soft_tag = {1'b1, SOFT_FIRST + {{(UOD_SPARE_W - UOD_SOFT_W) {1'b0}}, rpr_soft_next}};

  // Hard repair at its commit. A soft entry of the row wins, and a release of
  // the bank applied in this same cycle has already removed it.
  wire [UOD_NUM_SOFT-1:0] ret_hard_soft_valid;
  wire [UOD_NUM_SOFT-1:0] ret_hard_soft_hit;
  wire                    ret_hard_take;
  wire [ UOD_SPARE_W-1:0] ret_hard_soft_top;
  wire [       TAG_W-1:0] ret_hard_tag;

  assign ret_hard_take = (rpr_state_q == RPR_COMMIT);
  assign ret_hard_soft_valid = (rpr_clr_r1 & (rpr_bank_r1 == rpr_bank_q)) ? {UOD_NUM_SOFT{1'b0}}
                             : row_soft_valid_q[rpr_bank_q];

  generate
    for (slot = 0; slot < UOD_NUM_SOFT; slot = slot + 1) begin : g_ret_hard
      assign ret_hard_soft_hit[slot] = ret_hard_soft_valid[slot] &
          (row_soft_row_q[{rpr_bank_q, slot[UOD_SOFT_W-1:0]}] == rpr_row_q);
    end
  endgenerate

  assign ret_hard_soft_top = top_soft(ret_hard_soft_hit);
  assign ret_hard_tag = (|ret_hard_soft_hit) ? {1'b1, ret_hard_soft_top} : {1'b1, 1'b0, rpr_entry_q};

  // Release. The rows of the released entries go out in the cycle after the
  // clear on a record of their own, and the log marks their entries on any
  // physical row outside the soft spares, so no hard-table read is needed. A
  // soft repair taken with the clear reuses soft entry 0, so the rows are
  // copied out here before it is overwritten.
  wire ret_rel_new;

  assign ret_rel_new = rpr_clr_r1 & (|row_soft_valid_q[rpr_bank_r1]);

  wire [RET_ROWS_W-1:0] ret_rel_rows;

  generate
    for (slot = 0; slot < UOD_NUM_SOFT; slot = slot + 1) begin : g_rel_rows
      assign ret_rel_rows[slot*UOD_ROW_W+:UOD_ROW_W] = row_soft_valid_q[rpr_bank_r1][slot] ?
          row_soft_row_q[{rpr_bank_r1, slot[UOD_SOFT_W-1:0]}] : {UOD_ROW_W{1'b0}};
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_log_rel_valid <= 1'b0;
      row_log_rel_bank  <= {UOD_BANK_W{1'b0}};
      row_log_rel_mask  <= {UOD_NUM_SOFT{1'b0}};
      row_log_rel_rows  <= {RET_ROWS_W{1'b0}};
    end else if (ret_rel_new) begin
      row_log_rel_valid <= 1'b1;
      row_log_rel_bank  <= rpr_bank_r1;
      row_log_rel_mask  <= row_soft_valid_q[rpr_bank_r1];
      row_log_rel_rows  <= ret_rel_rows;
    end else begin
      row_log_rel_valid <= 1'b0;
      row_log_rel_bank  <= {UOD_BANK_W{1'b0}};
      row_log_rel_mask  <= {UOD_NUM_SOFT{1'b0}};
      row_log_rel_rows  <= {RET_ROWS_W{1'b0}};
    end
  end

  // Soft and hard retires go out in the cycle after their change and never
  // meet, because soft repairs are refused while a hard repair is busy.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_log_ret_valid <= 1'b0;
      row_log_ret_bank  <= {UOD_BANK_W{1'b0}};
      row_log_ret_row   <= {UOD_ROW_W{1'b0}};
      row_log_ret_tag   <= {TAG_W{1'b0}};
    end else if (rpr_soft_take) begin
      row_log_ret_valid <= 1'b1;
      row_log_ret_bank  <= rpr_bank_r1;
      row_log_ret_row   <= rpr_soft_row_r1;
      row_log_ret_tag   <= ret_soft_tag;
    end else if (ret_hard_take) begin
      row_log_ret_valid <= 1'b1;
      row_log_ret_bank  <= rpr_bank_q;
      row_log_ret_row   <= rpr_row_q;
      row_log_ret_tag   <= ret_hard_tag;
    end else begin
      row_log_ret_valid <= 1'b0;
      row_log_ret_bank  <= {UOD_BANK_W{1'b0}};
      row_log_ret_row   <= {UOD_ROW_W{1'b0}};
      row_log_ret_tag   <= {TAG_W{1'b0}};
    end
  end

  // ==========================================================================
  // Table check, scrub, write port and reload
  // ==========================================================================

  // The load and a program never overlap, because repair is refused until the
  // load has ended and during a reload, and a reload is refused while a
  // repair is busy.
  uod_row_tab u_tab (
      .clk                 (clk),
      .rst_n               (rst_n),
      .tab_init_done       (row_init_q),
      .tab_load_run        (row_load_run),
      .tab_load_end        (row_load_end),
      .tab_rpr_busy        (row_rpr_busy),
      .tab_rpr_take        (rpr_hard_take),
      .reg_rtab_scrub_en   (reg_rtab_scrub_en),
      .reg_rtab_reload     (reg_rtab_reload),
      .reg_rtab_clear      (reg_rtab_clear),
      .tab_rd_en           (row_ram_rd_en),
      .tab_rd_addr         (row_ram_rd_addr),
      .tab_port_busy       (tab_port_busy),
      .tab_scrub_rd        (tab_scrub_rd),
      .tab_scrub_bank      (tab_scrub_bank),
      .row_ram_rd_data     (row_ram_rd_data),
      .tab_rd_word         (tab_rd_word),
      .tab_rd_ue           (tab_rd_ue),
      .tab_load_wr         (row_load_wr_q),
      .tab_load_bank       (row_load_wr_bank_q),
      .tab_load_word       (row_load_word_q),
      .tab_commit_wr       (ret_hard_take),
      .tab_commit_bank     (rpr_bank_q),
      .tab_commit_word     (rpr_word_q),
      .row_ram_wr_en       (row_ram_wr_en),
      .row_ram_wr_addr     (row_ram_wr_addr),
      .row_ram_wr_data     (row_ram_wr_data),
      .tab_reload_go       (tab_reload_go),
      .tab_reload_refused  (tab_reload_refused),
      .tab_block_next      (tab_block_next),
      .row_rtab_refuse     (row_rtab_refuse),
      .row_rtab_block_ecs  (row_rtab_block_ecs),
      .row_rtab_ce_cnt     (row_rtab_ce_cnt),
      .row_rtab_ce_seen    (row_rtab_ce_seen),
      .row_rtab_reloading  (row_rtab_reloading),
      .row_rtab_lost       (row_rtab_lost),
      .row_rtab_first_valid(row_rtab_first_valid),
      .row_rtab_first_bank (row_rtab_first_bank),
      .row_rtab_wb_pend    (row_rtab_wb_pend)
  );

  // ==========================================================================
  // Neighbours
  // ==========================================================================

  wire                 row_nbr_spare;
  wire [  UOD_ROW_W:0] row_nbr_index;
  wire [  UOD_ROW_W:0] row_nbr_last;
  wire [UOD_ROW_W-1:0] row_nbr_index_m2;
  wire [UOD_ROW_W-1:0] row_nbr_index_m1;
  wire [UOD_ROW_W-1:0] row_nbr_index_p1;
  wire [UOD_ROW_W-1:0] row_nbr_index_p2;

  assign row_nbr_spare = mit_nbr_prow[UOD_PROW_SPARE];
  assign row_nbr_index = row_nbr_spare ? {{(UOD_ROW_W + 1 - UOD_SPARE_W) {1'b0}},
                                          mit_nbr_prow[UOD_SPARE_W-1:0]}
                                       : {1'b0, mit_nbr_prow[UOD_ROW_W-1:0]};
  assign row_nbr_last = row_nbr_spare ? SPARE_LAST[UOD_ROW_W:0] : NORMAL_LAST[UOD_ROW_W:0];

  assign row_nbr_index_m2 = row_nbr_index[UOD_ROW_W-1:0] - 17'd2;
  assign row_nbr_index_m1 = row_nbr_index[UOD_ROW_W-1:0] - 17'd1;
  assign row_nbr_index_p1 = row_nbr_index[UOD_ROW_W-1:0] + 17'd1;
  assign row_nbr_index_p2 = row_nbr_index[UOD_ROW_W-1:0] + 17'd2;

  assign row_nbr_prow_m2 = {row_nbr_spare, row_nbr_index_m2};
  assign row_nbr_prow_m1 = {row_nbr_spare, row_nbr_index_m1};
  assign row_nbr_prow_p1 = {row_nbr_spare, row_nbr_index_p1};
  assign row_nbr_prow_p2 = {row_nbr_spare, row_nbr_index_p2};

  assign row_nbr_valid[0] = (row_nbr_index >= 2);
  assign row_nbr_valid[1] = (row_nbr_index >= 1);
  assign row_nbr_valid[2] = (row_nbr_index + 1 <= row_nbr_last);
  assign row_nbr_valid[3] = (row_nbr_index + 2 <= row_nbr_last);

endmodule
