// ============================================================================
// uod_row.v : row mapping, lookups and array lane A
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
    output wire        fuse_prog_req,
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
    output wire        row_rpr_err,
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
    output wire        row_log_ret_valid,
    output wire [ 4:0] row_log_ret_bank,
    output wire [16:0] row_log_ret_row,
    output wire [ 4:0] row_log_ret_tag,
    output wire        row_log_rel_valid,
    output wire [ 4:0] row_log_rel_bank,
    output wire [ 3:0] row_log_rel_mask,
    output wire [67:0] row_log_rel_rows,

    // Self-test period and repair take
    input  wire cmd_bist_go,
    input  wire bist_active,
    output wire row_rpr_take,

    // Self-test mapping
    input  wire        bist_map_req,
    input  wire [ 4:0] bist_map_bank,
    input  wire [16:0] bist_map_row,
    output reg         row_bist_map_valid,
    output reg  [17:0] row_bist_map_prow,
    output reg         row_bist_map_served,

    // Self-test free spares and repair
    input  wire [ 4:0] bist_free_bank,
    output wire [ 7:0] row_bist_free,
    input  wire        bist_rpr_req,
    input  wire [ 4:0] bist_rpr_bank,
    input  wire [16:0] bist_rpr_row,
    input  wire [ 7:0] bist_rpr_good,
    output wire        row_bist_rpr_done,
    output wire [ 1:0] row_bist_rpr_result,
    output wire [ 2:0] row_bist_rpr_entry
);

  // The include files hold more constants than this unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "uod_geom.vh"
  `include "uod_ops.vh"
  /* verilator lint_on UNUSEDPARAM */

  `include "uod_row_spare.vh"

  localparam integer ENT_W = UOD_FUSE_ENT_W;
  localparam integer WORD_W = UOD_FUSE_BANK_W;
  localparam integer SPARE_PAD_W = UOD_PROW_W - 1 - UOD_SPARE_W;
  localparam integer NORMAL_LAST = UOD_NUM_ROWS - 1;
  localparam integer SPARE_LAST = UOD_NUM_SPARES - 1;

  // ==========================================================================
  // Fuse load and repair
  // ==========================================================================

  wire [      WORD_W-1:0] tab_rd_word;
  wire                    tab_rd_ue;
  wire                    tab_reload_go;
  wire                    tab_reload_refused;
  wire                    tab_reload_block;
  wire                    rpr_load_run;
  wire                    rpr_load_end;
  wire                    rpr_load_wr;
  wire [  UOD_BANK_W-1:0] rpr_load_bank;
  wire [      WORD_W-1:0] rpr_load_word;
  wire                    rpr_hard_take;
  wire                    rpr_rd_req;
  wire [  UOD_BANK_W-1:0] rpr_rd_bank;
  wire                    rpr_rd_gnt_p2;
  wire                    rpr_commit_wr;
  wire [  UOD_BANK_W-1:0] rpr_commit_bank;
  wire [      WORD_W-1:0] rpr_commit_word;
  wire [  UOD_BANK_W-1:0] row_look_bank_p2;
  wire [   UOD_ROW_W-1:0] row_look_row_p2;
  wire [UOD_NUM_SOFT-1:0] row_soft_hit_p2;

  uod_row_rpr u_rpr (
      .clk                (clk),
      .rst_n              (rst_n),
      .fuse_load_req      (fuse_load_req),
      .fuse_load_valid    (fuse_load_valid),
      .fuse_load_bit      (fuse_load_bit),
      .row_init_done      (row_init_done),
      .rpr_load_run       (rpr_load_run),
      .rpr_load_end       (rpr_load_end),
      .rpr_load_wr        (rpr_load_wr),
      .rpr_load_bank      (rpr_load_bank),
      .rpr_load_word      (rpr_load_word),
      .fuse_prog_req      (fuse_prog_req),
      .fuse_prog_bank     (fuse_prog_bank),
      .fuse_prog_entry    (fuse_prog_entry),
      .fuse_prog_row      (fuse_prog_row),
      .fuse_prog_ack      (fuse_prog_ack),
      .reg_rpr_bank       (reg_rpr_bank),
      .reg_sppr_req       (reg_sppr_req),
      .reg_sppr_row       (reg_sppr_row),
      .reg_hppr_req       (reg_hppr_req),
      .reg_hppr_row       (reg_hppr_row),
      .reg_sppr_clr       (reg_sppr_clr),
      .reg_rpr_err_clr    (reg_rpr_err_clr),
      .row_rpr_busy       (row_rpr_busy),
      .row_rpr_err        (row_rpr_err),
      .row_soft_used      (row_soft_used),
      .row_hard_used      (row_hard_used),
      .row_rpr_take       (row_rpr_take),
      .rpr_hard_take      (rpr_hard_take),
      .cmd_bist_go        (cmd_bist_go),
      .bist_active        (bist_active),
      .bist_free_bank     (bist_free_bank),
      .row_bist_free      (row_bist_free),
      .bist_rpr_req       (bist_rpr_req),
      .bist_rpr_bank      (bist_rpr_bank),
      .bist_rpr_row       (bist_rpr_row),
      .bist_rpr_good      (bist_rpr_good),
      .row_bist_rpr_done  (row_bist_rpr_done),
      .row_bist_rpr_result(row_bist_rpr_result),
      .row_bist_rpr_entry (row_bist_rpr_entry),
      .row_rtab_lost      (row_rtab_lost),
      .row_rtab_refuse    (row_rtab_refuse),
      .row_rtab_reloading (row_rtab_reloading),
      .tab_reload_go      (tab_reload_go),
      .tab_reload_refused (tab_reload_refused),
      .rpr_rd_req         (rpr_rd_req),
      .rpr_rd_bank        (rpr_rd_bank),
      .rpr_rd_gnt_p2      (rpr_rd_gnt_p2),
      .tab_rd_word        (tab_rd_word),
      .tab_rd_ue          (tab_rd_ue),
      .rpr_commit_wr      (rpr_commit_wr),
      .rpr_commit_bank    (rpr_commit_bank),
      .rpr_commit_word    (rpr_commit_word),
      .rpr_look_bank      (row_look_bank_p2),
      .rpr_look_row       (row_look_row_p2),
      .rpr_look_soft_hit  (row_soft_hit_p2),
      .row_log_ret_valid  (row_log_ret_valid),
      .row_log_ret_bank   (row_log_ret_bank),
      .row_log_ret_row    (row_log_ret_row),
      .row_log_ret_tag    (row_log_ret_tag),
      .row_log_rel_valid  (row_log_rel_valid),
      .row_log_rel_bank   (row_log_rel_bank),
      .row_log_rel_mask   (row_log_rel_mask),
      .row_log_rel_rows   (row_log_rel_rows)
  );

  // ==========================================================================
  // Lookup, cycle 2
  // ==========================================================================

  wire                    row_host_act_p2;
  wire                    row_host_look_p2;
  wire                    row_ecs_gnt_p2;
  wire                    row_ecs_skip_p2;
  wire                    row_ecs_wait_p2;
  wire                    row_bist_gnt_p2;
  wire                    row_bist_skip_p2;
  wire                    row_bist_wait_p2;
  wire                    row_bist_block_p2;
  wire                    tab_scrub_rd;
  wire [  UOD_BANK_W-1:0] tab_scrub_bank;
  wire                    tab_port_busy;
  wire                    tab_block_next;

  reg                     row_lane_valid_p3;
  reg  [             2:0] row_lane_op_p3;
  reg  [  UOD_BANK_W-1:0] row_lane_bank_p3;
  reg                     row_look_host_p3;
  reg                     row_look_nrr_p3;
  reg                     row_look_ecs_p3;
  reg                     row_look_ecs_read_p3;
  reg                     row_look_bist_p3;
  reg                     row_look_bist_read_p3;
  reg  [  UOD_BANK_W-1:0] row_look_bist_bank_p3;
  reg  [   UOD_ROW_W-1:0] row_look_row_p3;
  reg  [UOD_NUM_SOFT-1:0] row_soft_hit_p3;

  // Host ACTs and NRRs own the RAM read port, then ECS, then the self-test
  // lookup, then the repair read, then the table scrub. Neither map user is
  // granted again until its answer has been seen. An NRR is looked up exactly
  // as an ACT, so a repair meets it with the ACT's timing. A blocked lookup is
  // granted without a read and answered as not served. ECS is blocked by any
  // lost bank, the self-test lookup only by its own bank.
  assign row_host_act_p2 = cmd_row_valid_p2 & (cmd_row_op_p2 == UOD_AOP_ACT);
  assign row_host_look_p2 = row_host_act_p2 | cmd_nrr_valid_p2;
  assign row_ecs_wait_p2 = ecs_map_req & row_init_done & ~row_look_ecs_p3 & ~row_ecs_map_valid;
  assign row_ecs_gnt_p2 = row_ecs_wait_p2 & ~row_rtab_block_ecs & ~row_host_look_p2;
  assign row_ecs_skip_p2 = row_ecs_wait_p2 & row_rtab_block_ecs;

  assign row_bist_wait_p2 = bist_map_req & row_init_done & ~row_look_bist_p3 & ~row_bist_map_valid;
  assign row_bist_block_p2 = row_rtab_refuse[bist_map_bank];
  assign row_bist_gnt_p2 = row_bist_wait_p2 & ~row_bist_block_p2 & ~row_host_look_p2 & ~row_ecs_gnt_p2;
  assign row_bist_skip_p2 = row_bist_wait_p2 & row_bist_block_p2;

  assign rpr_rd_gnt_p2 = rpr_rd_req & ~row_host_look_p2 & ~row_ecs_gnt_p2 & ~row_bist_gnt_p2;
  assign tab_port_busy = row_host_look_p2 | row_ecs_gnt_p2 | row_bist_gnt_p2 | rpr_rd_req;

  assign row_look_bank_p2 = row_host_look_p2 ? cmd_row_bank_p2 :
                            row_ecs_gnt_p2   ? ecs_map_bank    : bist_map_bank;
  assign row_look_row_p2  = row_host_look_p2 ? cmd_row_row_p2 :
                            row_ecs_gnt_p2   ? ecs_map_row    : bist_map_row;

  assign row_ram_rd_en = row_host_look_p2 | row_ecs_gnt_p2 | row_bist_gnt_p2 | rpr_rd_gnt_p2 |
                         tab_scrub_rd;
  assign row_ram_rd_addr = row_host_look_p2 ? cmd_row_bank_p2 :
                           row_ecs_gnt_p2   ? ecs_map_bank    :
                           row_bist_gnt_p2  ? bist_map_bank   :
                           rpr_rd_gnt_p2    ? rpr_rd_bank     : tab_scrub_bank;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_lane_valid_p3 <= 1'b0;
      row_lane_op_p3    <= UOD_AOP_ACT;
      row_lane_bank_p3  <= {UOD_BANK_W{1'b0}};
      row_look_host_p3  <= 1'b0;
      row_look_nrr_p3   <= 1'b0;
      row_look_ecs_p3   <= 1'b0;
      row_look_bist_p3  <= 1'b0;
      row_look_row_p3   <= {UOD_ROW_W{1'b0}};
      row_soft_hit_p3   <= {UOD_NUM_SOFT{1'b0}};
    end else begin
      row_lane_valid_p3 <= cmd_row_valid_p2;
      row_lane_op_p3    <= cmd_row_op_p2;
      row_lane_bank_p3  <= cmd_row_bank_p2;
      row_look_host_p3  <= row_host_act_p2;
      row_look_nrr_p3   <= cmd_nrr_valid_p2;
      row_look_ecs_p3   <= row_ecs_gnt_p2 | row_ecs_skip_p2;
      row_look_bist_p3  <= row_bist_gnt_p2 | row_bist_skip_p2;
      row_look_row_p3   <= row_look_row_p2;
      row_soft_hit_p3   <= row_soft_hit_p2;
    end
  end

  // Map lookups that read the table, as opposed to ones granted while blocked
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_look_ecs_read_p3  <= 1'b0;
      row_look_bist_read_p3 <= 1'b0;
      row_look_bist_bank_p3 <= {UOD_BANK_W{1'b0}};
    end else begin
      row_look_ecs_read_p3  <= row_ecs_gnt_p2;
      row_look_bist_read_p3 <= row_bist_gnt_p2;
      if (row_bist_gnt_p2 | row_bist_skip_p2) begin
        row_look_bist_bank_p3 <= bist_map_bank;
      end
    end
  end

  // ==========================================================================
  // Hard match and physical row, cycle 3
  // ==========================================================================

  wire [UOD_NUM_HARD-1:0] row_hard_hit_p3;
  wire [ UOD_SPARE_W-1:0] row_spare_p3;
  wire [  UOD_PROW_W-1:0] row_prow_p3;

  genvar entry;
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
  // Lane A, NRR row and map answers, cycle 4
  // ==========================================================================

  // The NRR never reaches lane A, because cmd_row_valid_p2 stays low for it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arr_a_valid        <= 1'b0;
      arr_a_op           <= UOD_AOP_ACT;
      arr_a_bank         <= {UOD_BANK_W{1'b0}};
      arr_a_prow         <= {UOD_PROW_W{1'b0}};
      row_nrr_valid_p4   <= 1'b0;
      row_nrr_bank_p4    <= {UOD_BANK_W{1'b0}};
      row_nrr_prow_p4    <= {UOD_PROW_W{1'b0}};
      row_ecs_map_valid  <= 1'b0;
      row_ecs_map_prow   <= {UOD_PROW_W{1'b0}};
      row_bist_map_valid <= 1'b0;
      row_bist_map_prow  <= {UOD_PROW_W{1'b0}};
    end else begin
      arr_a_valid        <= row_lane_valid_p3;
      arr_a_op           <= row_lane_op_p3;
      arr_a_bank         <= row_lane_bank_p3;
      arr_a_prow         <= row_look_host_p3 ? row_prow_p3 : {UOD_PROW_W{1'b0}};
      row_nrr_valid_p4   <= row_look_nrr_p3;
      row_ecs_map_valid  <= row_look_ecs_p3;
      row_bist_map_valid <= row_look_bist_p3;
      if (row_look_nrr_p3) begin
        row_nrr_bank_p4 <= row_lane_bank_p3;
        row_nrr_prow_p4 <= row_prow_p3;
      end
      if (row_look_ecs_p3) begin
        row_ecs_map_prow <= row_look_ecs_read_p3 ? row_prow_p3 : {UOD_PROW_W{1'b0}};
      end
      if (row_look_bist_p3) begin
        row_bist_map_prow <= row_look_bist_read_p3 ? row_prow_p3 : {UOD_PROW_W{1'b0}};
      end
    end
  end

  // Table results of the lookup
  wire row_untrust_p3;

  assign row_untrust_p3 = row_look_host_p3 & tab_rd_ue;

  // An ECS answer is not served when ECS is blocked in any cycle up to the
  // answer. The next block state takes in a bank marked lost by this read.
  // A self-test answer is served unless its own bank is refused, its read
  // finds an uncorrectable entry or a reload starts.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_nrr_lost_p4        <= 1'b0;
      row_ecs_map_served     <= 1'b0;
      row_bist_map_served    <= 1'b0;
      row_rtab_untrust_valid <= 1'b0;
      row_rtab_untrust_bank  <= {UOD_BANK_W{1'b0}};
    end else begin
      row_nrr_lost_p4 <= row_look_nrr_p3 & tab_rd_ue;
      row_ecs_map_served     <= row_look_ecs_read_p3 & ~row_rtab_block_ecs & ~tab_block_next &
                                ~tab_rd_ue;
      row_bist_map_served    <= row_look_bist_read_p3 & ~row_rtab_refuse[row_look_bist_bank_p3] &
                                ~tab_rd_ue & ~tab_reload_go;
      row_rtab_untrust_valid <= row_untrust_p3;
      row_rtab_untrust_bank <= row_untrust_p3 ? row_lane_bank_p3 : {UOD_BANK_W{1'b0}};
    end
  end

  // ==========================================================================
  // Table check, scrub, write port and reload
  // ==========================================================================

  // The load and a program never overlap, because repair is refused until the
  // load has ended and during a reload, and a reload is refused while a
  // repair is busy. A reload is also refused from the self-test start on.
  assign tab_reload_block = row_rpr_busy | cmd_bist_go | bist_active;

  uod_row_tab u_tab (
      .clk                 (clk),
      .rst_n               (rst_n),
      .tab_init_done       (row_init_done),
      .tab_load_run        (rpr_load_run),
      .tab_load_end        (rpr_load_end),
      .tab_reload_block    (tab_reload_block),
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
      .tab_load_wr         (rpr_load_wr),
      .tab_load_bank       (rpr_load_bank),
      .tab_load_word       (rpr_load_word),
      .tab_commit_wr       (rpr_commit_wr),
      .tab_commit_bank     (rpr_commit_bank),
      .tab_commit_word     (rpr_commit_word),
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
