// ============================================================================
// uod_cmd_fv.sv : command front end dispatch proof harness
// ============================================================================

module uod_cmd_fv (
    input logic        clk,
    input logic        rst_n,
    input logic        org_x4,
    input logic        host_row_valid,
    input logic [ 2:0] host_row_op,
    input logic [ 2:0] host_row_bg,
    input logic [ 1:0] host_row_ba,
    input logic [16:0] host_row_row,
    input logic        host_col_valid,
    input logic [ 1:0] host_col_op,
    input logic [ 2:0] host_col_bg,
    input logic [ 1:0] host_col_ba,
    input logic [ 6:0] host_col_col,
    input logic [ 7:0] reg_t_rcd,
    input logic [ 7:0] reg_t_rp,
    input logic [ 7:0] reg_t_ras,
    input logic [ 7:0] reg_t_rc,
    input logic [ 7:0] reg_t_rrd_s,
    input logic [ 7:0] reg_t_rrd_l,
    input logic [ 7:0] reg_t_faw,
    input logic [ 7:0] reg_t_ccd_s,
    input logic [ 7:0] reg_t_ccd_l,
    input logic [ 7:0] reg_t_ccd_l_wr,
    input logic [ 7:0] reg_t_ccd_m,
    input logic [ 7:0] reg_t_wtr_s,
    input logic [ 7:0] reg_t_wtr_l,
    input logic [ 7:0] reg_t_rtw,
    input logic [ 7:0] reg_t_wr,
    input logic [ 7:0] reg_t_rtp,
    input logic [ 6:0] reg_viol_clr,
    input logic [31:0] ref_busy,
    input logic        ref_init_done,
    input logic        row_init_done,
    input logic [31:0] row_rtab_refuse,
    input logic        row_rtab_untrust_valid,
    input logic [ 4:0] row_rtab_untrust_bank,
    input logic        reg_bist_start,
    input logic        bist_end,
    input logic        row_rpr_busy,
    input logic        row_rpr_take,
    input logic        row_rtab_reloading,
    input logic        mit_bo_viol_valid,
    input logic [ 4:0] mit_bo_viol_bank,
    input logic        ref_ref_viol_valid,
    input logic [ 4:0] ref_ref_viol_bank,
    input logic [ 4:0] tag_bank
);

  `include "uod_ops.vh"

  wire        cmd_row_valid_p2;
  wire [ 2:0] cmd_row_op_p2;
  wire [ 4:0] cmd_row_bank_p2;
  wire [16:0] cmd_row_row_p2;
  wire        cmd_slot_valid_p2;
  wire [ 2:0] cmd_slot_op_p2;
  wire [ 4:0] cmd_slot_bank_p2;
  wire        cmd_nrr_valid_p2;
  wire        cmd_col_valid_p2;
  wire [ 1:0] cmd_col_op_p2;
  wire [ 4:0] cmd_col_bank_p2;
  wire [16:0] cmd_col_row_p2;
  wire [ 5:0] cmd_col_col_p2;
  wire        cmd_col_half_p2;
  wire        cmd_org_x4;
  wire [ 6:0] cmd_viol_flags;
  wire        cmd_viol_first_valid;
  wire [ 2:0] cmd_viol_first_class;
  wire [ 4:0] cmd_viol_first_bank;
  wire [31:0] cmd_open_banks;
  wire        cmd_bist_go;
  wire        cmd_bist_refused;

  uod_cmd dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .org_x4              (org_x4),
      .host_row_valid      (host_row_valid),
      .host_row_op         (host_row_op),
      .host_row_bg         (host_row_bg),
      .host_row_ba         (host_row_ba),
      .host_row_row        (host_row_row),
      .host_col_valid      (host_col_valid),
      .host_col_op         (host_col_op),
      .host_col_bg         (host_col_bg),
      .host_col_ba         (host_col_ba),
      .host_col_col        (host_col_col),
      .reg_t_rcd           (reg_t_rcd),
      .reg_t_rp            (reg_t_rp),
      .reg_t_ras           (reg_t_ras),
      .reg_t_rc            (reg_t_rc),
      .reg_t_rrd_s         (reg_t_rrd_s),
      .reg_t_rrd_l         (reg_t_rrd_l),
      .reg_t_faw           (reg_t_faw),
      .reg_t_ccd_s         (reg_t_ccd_s),
      .reg_t_ccd_l         (reg_t_ccd_l),
      .reg_t_ccd_l_wr      (reg_t_ccd_l_wr),
      .reg_t_ccd_m         (reg_t_ccd_m),
      .reg_t_wtr_s         (reg_t_wtr_s),
      .reg_t_wtr_l         (reg_t_wtr_l),
      .reg_t_rtw           (reg_t_rtw),
      .reg_t_wr            (reg_t_wr),
      .reg_t_rtp           (reg_t_rtp),
      .reg_viol_clr        (reg_viol_clr),
      .ref_busy            (ref_busy),
      .ref_init_done       (ref_init_done),
      .row_init_done       (row_init_done),
      .row_rtab_refuse       (row_rtab_refuse),
      .row_rtab_untrust_valid(row_rtab_untrust_valid),
      .row_rtab_untrust_bank (row_rtab_untrust_bank),
      .reg_bist_start        (reg_bist_start),
      .bist_end              (bist_end),
      .row_rpr_busy          (row_rpr_busy),
      .row_rpr_take          (row_rpr_take),
      .row_rtab_reloading    (row_rtab_reloading),
      .mit_bo_viol_valid   (mit_bo_viol_valid),
      .mit_bo_viol_bank    (mit_bo_viol_bank),
      .ref_ref_viol_valid  (ref_ref_viol_valid),
      .ref_ref_viol_bank   (ref_ref_viol_bank),
      .cmd_row_valid_p2    (cmd_row_valid_p2),
      .cmd_row_op_p2       (cmd_row_op_p2),
      .cmd_row_bank_p2     (cmd_row_bank_p2),
      .cmd_row_row_p2      (cmd_row_row_p2),
      .cmd_slot_valid_p2   (cmd_slot_valid_p2),
      .cmd_slot_op_p2      (cmd_slot_op_p2),
      .cmd_slot_bank_p2    (cmd_slot_bank_p2),
      .cmd_nrr_valid_p2    (cmd_nrr_valid_p2),
      .cmd_col_valid_p2    (cmd_col_valid_p2),
      .cmd_col_op_p2       (cmd_col_op_p2),
      .cmd_col_bank_p2     (cmd_col_bank_p2),
      .cmd_col_row_p2      (cmd_col_row_p2),
      .cmd_col_col_p2      (cmd_col_col_p2),
      .cmd_col_half_p2     (cmd_col_half_p2),
      .cmd_org_x4          (cmd_org_x4),
      .cmd_viol_flags      (cmd_viol_flags),
      .cmd_viol_first_valid(cmd_viol_first_valid),
      .cmd_viol_first_class(cmd_viol_first_class),
      .cmd_viol_first_bank (cmd_viol_first_bank),
      .cmd_open_banks      (cmd_open_banks),
      .cmd_bist_go         (cmd_bist_go),
      .cmd_bist_refused    (cmd_bist_refused)
  );

  // ==========================================================================
  // Inputs
  // ==========================================================================

  reg started;
  initial started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) assume (rst_n == started);

  always @(posedge clk) begin
    if (started) assume (tag_bank == $past(tag_bank));
  end

  // ==========================================================================
  // Dispatches that touch the tagged bank
  // ==========================================================================

  wire row_hits = cmd_row_valid_p2 &&
      (cmd_row_op_p2 == UOD_AOP_PREA || cmd_row_bank_p2 == tag_bank);
  wire slot_hits = cmd_slot_valid_p2 &&
      (cmd_slot_op_p2 == UOD_SLOT_REFAB || cmd_slot_op_p2 == UOD_SLOT_ECSM ||
       (cmd_slot_op_p2 == UOD_SLOT_REFSB && cmd_slot_bank_p2[1:0] == tag_bank[1:0]) ||
       ((cmd_slot_op_p2 == UOD_SLOT_RFM || cmd_slot_op_p2 == UOD_SLOT_NRR) &&
        cmd_slot_bank_p2 == tag_bank));
  wire col_hits = cmd_col_valid_p2 && cmd_col_bank_p2 == tag_bank;

  // Bank state rebuilt from the row dispatches
  reg bank_open;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) bank_open <= 1'b0;
    else if (row_hits) bank_open <= (cmd_row_op_p2 == UOD_AOP_ACT);
  end

  // Busy as seen by a command checked in the previous cycle
  reg bank_busy;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) bank_busy <= 1'b0;
    else bank_busy <= ref_busy[tag_bank] || slot_hits;
  end

  // A slot seen on the tagged bank since reset
  reg slot_seen;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) slot_seen <= 1'b0;
    else if (slot_hits) slot_seen <= 1'b1;
  end

  // Table state of the tagged bank. The untrusted mark is rebuilt from the
  // pulses and the open-bank output: a pulse marks the bank, and the mark
  // lasts while the bank stays open.
  reg untrust_held;
  reg untrust_prev;
  reg untrust_seen;
  reg refuse_prev;

  wire tag_pulse = row_rtab_untrust_valid && row_rtab_untrust_bank == tag_bank;
  wire tag_untrust = untrust_held && cmd_open_banks[tag_bank];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      untrust_held <= 1'b0;
      untrust_prev <= 1'b0;
      untrust_seen <= 1'b0;
      refuse_prev  <= 1'b0;
    end else begin
      untrust_held <= tag_untrust || tag_pulse;
      untrust_prev <= tag_untrust || tag_pulse;
      untrust_seen <= untrust_seen || tag_untrust;
      refuse_prev  <= row_rtab_refuse[tag_bank];
    end
  end

  // Strap level of the first cycle after reset
  reg org_seen;
  reg org_first;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      org_seen  <= 1'b0;
      org_first <= 1'b0;
    end else if (!org_seen) begin
      org_seen  <= 1'b1;
      org_first <= org_x4;
    end
  end

  // Self-test period as the check cycle of this cycle's dispatches saw it,
  // rebuilt from the start result and the end pulse
  reg end_prev;
  reg end_prev2;
  reg period_seen;
  always @(posedge clk or negedge rst_n) begin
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

  // Cycles since the last ACT dispatch to the tagged bank, up to 3
  reg [1:0] act_age;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) act_age <= 2'd3;
    else if (row_hits && cmd_row_op_p2 == UOD_AOP_ACT && cmd_row_bank_p2 == tag_bank)
      act_age <= 2'd1;
    else if (act_age != 2'd3) act_age <= act_age + 2'd1;
  end

  wire col_reads = cmd_col_op_p2 != UOD_COP_WR || cmd_org_x4;

  // ==========================================================================
  // Properties
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      cmd_no_busy_dispatch : assert property (!bank_busy || !(row_hits || slot_hits || col_hits));
      cmd_no_col_closed : assert property (!col_hits || bank_open);
      cmd_no_act_open : assert property (!(row_hits && cmd_row_op_p2 == UOD_AOP_ACT) || !bank_open);
      cmd_slot_closed : assert property (!slot_hits || !bank_open);
      cmd_one_row_dispatch : assert property (!(cmd_row_valid_p2 && cmd_slot_valid_p2));
      cmd_org_captured : assert property (cmd_org_x4 == org_first);
      cmd_half_x8 : assert property (cmd_org_x4 || !cmd_col_half_p2);
      cmd_nrr_no_row : assert property (!cmd_nrr_valid_p2 || !cmd_row_valid_p2);
      cmd_nrr_slot : assert property (!cmd_nrr_valid_p2 || (cmd_slot_valid_p2 &&
                                      cmd_slot_op_p2 == UOD_SLOT_NRR &&
                                      cmd_slot_bank_p2 == cmd_row_bank_p2));
      cmd_nrr_slot_lookup : assert property (!(cmd_slot_valid_p2 &&
                                               cmd_slot_op_p2 == UOD_SLOT_NRR) ||
                                             cmd_nrr_valid_p2);
      cmd_no_col_untrusted : assert property (!col_hits || !untrust_prev);
      cmd_no_act_refused : assert property (!(row_hits && cmd_row_op_p2 == UOD_AOP_ACT &&
                                              cmd_row_bank_p2 == tag_bank) || !refuse_prev);
      cmd_no_nrr_refused : assert property (!(cmd_nrr_valid_p2 && cmd_row_bank_p2 == tag_bank) ||
                                            !refuse_prev);
      cmd_period_no_dispatch : assert property (!period_seen || !(cmd_row_valid_p2 ||
                                                cmd_slot_valid_p2 || cmd_col_valid_p2));
      cmd_bist_one_result : assert property (!(cmd_bist_go && cmd_bist_refused));
      cmd_bist_go_idle : assert property (!cmd_bist_go || (cmd_open_banks == 32'd0 &&
                                          !cmd_slot_valid_p2 && !period_seen));
      cmd_rcd_floor : assert property (!(col_hits && col_reads) || act_age == 2'd3);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cover_col_after_act : cover property (col_hits && bank_open);
      cover_slot_then_act : cover property (row_hits && cmd_row_op_p2 == UOD_AOP_ACT && slot_seen);
      cover_nrr_on_bank : cover property (cmd_nrr_valid_p2 && cmd_row_bank_p2 == tag_bank);
      cover_col_after_untrust : cover property (col_hits && untrust_seen);
      cover_bist_go : cover property (cmd_bist_go);
      cover_bist_refused : cover property (cmd_bist_refused);
      cover_wr_under_floor : cover property (col_hits && !col_reads && act_age == 2'd1);
    end
  end

endmodule
