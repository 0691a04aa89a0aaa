// ============================================================================
// uod_ecs_fv.sv : ECS position and codeword order proof harness
// ============================================================================

module uod_ecs_fv (
    input logic         clk,
    input logic         rst_n,
    input logic [ 1:0]  reg_ecs_mode,
    input logic [ 5:0]  reg_ecs_hours,
    input logic         reg_ecs_tmode_en,
    input logic [ 4:0]  reg_ecs_tmode_k,
    input logic         reg_ecs_preset,
    input logic [27:0]  reg_ecs_preset_pos,
    input logic         reg_ecc_bypass,
    input logic         reg_trn_clear,
    input logic         ref_ecs_go,
    input logic         ref_ecs_go_manual,
    input logic [11:0]  ref_ecs_go_budget,
    input logic         ref_lb_ecs_gnt,
    input logic         row_ecs_map_valid,
    input logic         row_ecs_map_served,
    input logic [17:0]  row_ecs_map_prow,
    input logic         row_rtab_block_ecs,
    input logic         rmw_ecs_col_gnt,
    input logic         dec_res_valid,
    input logic [1:0]   dec_res_src,
    input logic         dec_res_corr,
    input logic         dec_res_ue
);

  `include "uod_ops.vh"

  wire         ecs_busy;
  wire         ecs_done;
  wire         ecs_want;
  wire [ 4:0]  ecs_bank;
  wire         ecs_lb_req;
  wire [ 2:0]  ecs_lb_op;
  wire [ 4:0]  ecs_lb_bank;
  wire [17:0]  ecs_lb_prow;
  wire         ecs_map_req;
  wire [ 4:0]  ecs_map_bank;
  wire [16:0]  ecs_map_row;
  wire         ecs_col_req;
  wire [ 4:0]  ecs_col_bank;
  wire [16:0]  ecs_col_row;
  wire [ 5:0]  ecs_col_col;
  wire         ecs_ev_cw_valid;
  wire         ecs_ev_cw_corr;
  wire         ecs_ev_cw_ue;
  wire         ecs_ev_row_valid;
  wire [ 4:0]  ecs_ev_row_bank;
  wire [16:0]  ecs_ev_row_row;
  wire [ 6:0]  ecs_ev_row_tally;
  wire         ecs_ev_pass_end;
  wire [27:0]  ecs_pos;
  wire         ecs_behind;
  wire         ecs_active;

  uod_ecs dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .reg_ecs_mode      (reg_ecs_mode),
      .reg_ecs_hours     (reg_ecs_hours),
      .reg_ecs_tmode_en  (reg_ecs_tmode_en),
      .reg_ecs_tmode_k   (reg_ecs_tmode_k),
      .reg_ecs_preset    (reg_ecs_preset),
      .reg_ecs_preset_pos(reg_ecs_preset_pos),
      .reg_ecc_bypass    (reg_ecc_bypass),
      .reg_trn_clear     (reg_trn_clear),
      .ref_ecs_go        (ref_ecs_go),
      .ref_ecs_go_manual (ref_ecs_go_manual),
      .ref_ecs_go_budget (ref_ecs_go_budget),
      .ecs_busy          (ecs_busy),
      .ecs_done          (ecs_done),
      .ecs_want          (ecs_want),
      .ecs_bank          (ecs_bank),
      .ecs_lb_req        (ecs_lb_req),
      .ecs_lb_op         (ecs_lb_op),
      .ecs_lb_bank       (ecs_lb_bank),
      .ecs_lb_prow       (ecs_lb_prow),
      .ref_lb_ecs_gnt    (ref_lb_ecs_gnt),
      .ecs_map_req       (ecs_map_req),
      .ecs_map_bank      (ecs_map_bank),
      .ecs_map_row       (ecs_map_row),
      .row_ecs_map_valid (row_ecs_map_valid),
      .row_ecs_map_served(row_ecs_map_served),
      .row_ecs_map_prow  (row_ecs_map_prow),
      .row_rtab_block_ecs(row_rtab_block_ecs),
      .ecs_col_req       (ecs_col_req),
      .ecs_col_bank      (ecs_col_bank),
      .ecs_col_row       (ecs_col_row),
      .ecs_col_col       (ecs_col_col),
      .rmw_ecs_col_gnt   (rmw_ecs_col_gnt),
      .dec_res_valid     (dec_res_valid),
      .dec_res_src       (dec_res_src),
      .dec_res_corr      (dec_res_corr),
      .dec_res_ue        (dec_res_ue),
      .ecs_ev_cw_valid   (ecs_ev_cw_valid),
      .ecs_ev_cw_corr    (ecs_ev_cw_corr),
      .ecs_ev_cw_ue      (ecs_ev_cw_ue),
      .ecs_ev_row_valid  (ecs_ev_row_valid),
      .ecs_ev_row_bank   (ecs_ev_row_bank),
      .ecs_ev_row_row    (ecs_ev_row_row),
      .ecs_ev_row_tally  (ecs_ev_row_tally),
      .ecs_ev_pass_end   (ecs_ev_pass_end),
      .ecs_pos           (ecs_pos),
      .ecs_behind        (ecs_behind),
      .ecs_active        (ecs_active)
  );

  // ==========================================================================
  // Inputs
  // ==========================================================================

  reg started;
  initial started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) assume (rst_n == started);

  // The read lane grants only a request, and lane B only a request
  always @(*) begin
    assume (!rmw_ecs_col_gnt || ecs_col_req);
    assume (!ref_lb_ecs_gnt || ecs_lb_req);
  end

  // Granted reads and their results three cycles later
  reg       gnt_p3;
  reg       gnt_p4;
  reg       gnt_p5;
  reg [27:0] addr_p3;
  reg [27:0] addr_p4;
  reg [27:0] addr_p5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gnt_p3  <= 1'b0;
      gnt_p4  <= 1'b0;
      gnt_p5  <= 1'b0;
      addr_p3 <= 28'd0;
      addr_p4 <= 28'd0;
      addr_p5 <= 28'd0;
    end else begin
      gnt_p3  <= rmw_ecs_col_gnt;
      gnt_p4  <= gnt_p3;
      gnt_p5  <= gnt_p4;
      addr_p3 <= {ecs_col_row, ecs_col_bank, ecs_col_col};
      addr_p4 <= addr_p3;
      addr_p5 <= addr_p4;
    end
  end

  always @(*) begin
    if (rst_n) assume ((dec_res_valid && dec_res_src == UOD_SRC_ECS) == gnt_p5);
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // A result moves the position only when it is a kept ECS result
  wire result_kept = dut.ecs_res_keep && !dut.ecs_preset_now;

  // Position before this cycle, and whether it was kept or preset
  reg        kept_prev;
  reg        preset_prev;
  reg [27:0] pos_prev;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_prev   <= 1'b0;
      preset_prev <= 1'b0;
      pos_prev    <= 28'd0;
    end else begin
      kept_prev   <= result_kept;
      preset_prev <= dut.ecs_preset_now;
      pos_prev    <= ecs_pos;
    end
  end

  wire pass_end_prev = (pos_prev[10:0] == 11'h7ff);
  wire pos_stepped = kept_prev ?
      (ecs_pos == pos_prev + 28'd1 || (pass_end_prev && ecs_pos == 28'd0)) :
      (ecs_pos == pos_prev);

  // Jobs started since reset
  reg [1:0] jobs;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) jobs <= 2'd0;
    else if (dut.ecs_start && jobs != 2'd3) jobs <= jobs + 2'd1;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      ecs_pos_step : assert property (preset_prev || pos_stepped);
      ecs_checked_at_position : assert property (!result_kept || (gnt_p5 && addr_p5 == ecs_pos));
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cover_row_end : cover property (result_kept && ecs_pos[10:0] == 11'h7ff);
      cover_second_job : cover property (result_kept && jobs == 2'd2);
    end
  end

endmodule
