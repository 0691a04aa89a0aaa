// ============================================================================
// uod_act.v : activation counter check, increment and write-back
// ============================================================================

module uod_act (
    input wire clk,
    input wire rst_n,

    // Array row lane A
    input wire        arr_a_valid,
    input wire [ 2:0] arr_a_op,
    input wire [ 4:0] arr_a_bank,
    input wire [17:0] arr_a_prow,
    input wire [11:0] arr_a_cnt_rdata,

    // Array row lane B
    input wire        arr_b_valid,
    input wire [ 2:0] arr_b_op,
    input wire [ 4:0] arr_b_bank,
    input wire [17:0] arr_b_prow,
    input wire        ref_lb_reset,
    input wire [11:0] arr_b_cnt_rdata,

    // Tracked counts
    input wire        mit_a_track_hit,
    input wire [10:0] mit_a_track_cnt,
    input wire        mit_b_track_hit,
    input wire [10:0] mit_b_track_cnt,

    // Effective threshold and counter clear
    input wire [10:0] temp_t_eff,
    input wire        reg_mit_cnt_clr,

    // Counter write-back
    output reg        arr_a_cnt_wvalid,
    output reg [ 4:0] arr_a_cnt_wbank,
    output reg [11:0] arr_a_cnt_wdata,
    output reg        arr_b_cnt_wvalid,
    output reg [ 4:0] arr_b_cnt_wbank,
    output reg [11:0] arr_b_cnt_wdata,

    // Count updates
    output reg        act_a_upd_valid,
    output reg [ 4:0] act_a_upd_bank,
    output reg [17:0] act_a_upd_prow,
    output reg [10:0] act_a_upd_cnt,
    output reg        act_b_upd_valid,
    output reg [ 4:0] act_b_upd_bank,
    output reg [17:0] act_b_upd_prow,
    output reg [10:0] act_b_upd_cnt,
    output reg        act_b_upd_reset,
    output reg [15:0] act_perr_cnt
);

  // The include files hold more constants than this unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "uod_geom.vh"
  `include "uod_ops.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PERR_W = 16;

  function automatic [UOD_CNT_W-1:0] sat_inc;
    input [UOD_CNT_W-1:0] value;
    begin
      sat_inc = (value == UOD_CNT_MAX[UOD_CNT_W-1:0]) ? value : value + 1'b1;
    end
  endfunction

  // ==========================================================================
  // ACT capture
  // ==========================================================================

  reg                  act_a_valid_s1;
  reg [UOD_BANK_W-1:0] act_a_bank_s1;
  reg [UOD_PROW_W-1:0] act_a_prow_s1;
  reg                  act_b_valid_s1;
  reg [UOD_BANK_W-1:0] act_b_bank_s1;
  reg [UOD_PROW_W-1:0] act_b_prow_s1;
  reg                  act_b_reset_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_a_valid_s1 <= 1'b0;
      act_a_bank_s1  <= {UOD_BANK_W{1'b0}};
      act_a_prow_s1  <= {UOD_PROW_W{1'b0}};
      act_b_valid_s1 <= 1'b0;
      act_b_bank_s1  <= {UOD_BANK_W{1'b0}};
      act_b_prow_s1  <= {UOD_PROW_W{1'b0}};
      act_b_reset_s1 <= 1'b0;
    end else begin
      act_a_valid_s1 <= arr_a_valid & (arr_a_op == UOD_AOP_ACT);
      act_a_bank_s1  <= arr_a_bank;
      act_a_prow_s1  <= arr_a_prow;
      act_b_valid_s1 <= arr_b_valid & (arr_b_op == UOD_AOP_ACT);
      act_b_bank_s1  <= arr_b_bank;
      act_b_prow_s1  <= arr_b_prow;
      act_b_reset_s1 <= arr_b_valid & (arr_b_op == UOD_AOP_ACT) & ref_lb_reset;
    end
  end

  // ==========================================================================
  // New counts
  // ==========================================================================

  wire                 act_a_perr_s1;
  wire [UOD_CNT_W-1:0] act_a_floor_s1;
  wire [UOD_CNT_W-1:0] act_a_base_s1;
  wire [UOD_CNT_W-1:0] act_a_next_s1;
  wire                 act_b_perr_s1;
  wire [UOD_CNT_W-1:0] act_b_floor_s1;
  wire [UOD_CNT_W-1:0] act_b_base_s1;
  wire [UOD_CNT_W-1:0] act_b_next_s1;

  assign act_a_perr_s1 = ^arr_a_cnt_rdata;
  assign act_a_floor_s1 = (mit_a_track_hit && (mit_a_track_cnt > temp_t_eff)) ? mit_a_track_cnt
                                                                              : temp_t_eff;
  assign act_a_base_s1 = act_a_perr_s1 ? act_a_floor_s1 : arr_a_cnt_rdata[UOD_CNT_W-1:0];
  assign act_a_next_s1 = sat_inc(act_a_base_s1);

  // A counter-reset ACT discards the field, so its parity is not checked.
  assign act_b_perr_s1 = ^arr_b_cnt_rdata & ~act_b_reset_s1;
  assign act_b_floor_s1 = (mit_b_track_hit && (mit_b_track_cnt > temp_t_eff)) ? mit_b_track_cnt
                                                                              : temp_t_eff;
  assign act_b_base_s1 = act_b_perr_s1 ? act_b_floor_s1 : arr_b_cnt_rdata[UOD_CNT_W-1:0];
  assign act_b_next_s1 = act_b_reset_s1 ? {{(UOD_CNT_W - 1) {1'b0}}, 1'b1} : sat_inc(act_b_base_s1);

  // ==========================================================================
  // Write-back and updates
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arr_a_cnt_wvalid <= 1'b0;
      arr_a_cnt_wbank  <= {UOD_BANK_W{1'b0}};
      arr_a_cnt_wdata  <= {UOD_CNTF_W{1'b0}};
      act_a_upd_valid  <= 1'b0;
      act_a_upd_bank   <= {UOD_BANK_W{1'b0}};
      act_a_upd_prow   <= {UOD_PROW_W{1'b0}};
      act_a_upd_cnt    <= {UOD_CNT_W{1'b0}};
      arr_b_cnt_wvalid <= 1'b0;
      arr_b_cnt_wbank  <= {UOD_BANK_W{1'b0}};
      arr_b_cnt_wdata  <= {UOD_CNTF_W{1'b0}};
      act_b_upd_valid  <= 1'b0;
      act_b_upd_bank   <= {UOD_BANK_W{1'b0}};
      act_b_upd_prow   <= {UOD_PROW_W{1'b0}};
      act_b_upd_cnt    <= {UOD_CNT_W{1'b0}};
      act_b_upd_reset  <= 1'b0;
    end else begin
      arr_a_cnt_wvalid <= act_a_valid_s1;
      arr_a_cnt_wbank  <= act_a_bank_s1;
      arr_a_cnt_wdata  <= {^act_a_next_s1, act_a_next_s1};
      act_a_upd_valid  <= act_a_valid_s1;
      act_a_upd_bank   <= act_a_bank_s1;
      act_a_upd_prow   <= act_a_prow_s1;
      act_a_upd_cnt    <= act_a_next_s1;
      arr_b_cnt_wvalid <= act_b_valid_s1;
      arr_b_cnt_wbank  <= act_b_bank_s1;
      arr_b_cnt_wdata  <= {^act_b_next_s1, act_b_next_s1};
      act_b_upd_valid  <= act_b_valid_s1;
      act_b_upd_bank   <= act_b_bank_s1;
      act_b_upd_prow   <= act_b_prow_s1;
      act_b_upd_cnt    <= act_b_next_s1;
      act_b_upd_reset  <= act_b_reset_s1;
    end
  end

  // ==========================================================================
  // Parity error counter
  // ==========================================================================

  // Errors seen in the cycle of a clear pulse are counted after the clear, so
  // none is lost.
  wire [       1:0] act_perr_inc_s1;
  wire [PERR_W-1:0] act_perr_base;
  wire [  PERR_W:0] act_perr_sum;

  assign act_perr_inc_s1 = {1'b0, act_a_valid_s1 & act_a_perr_s1} +
                           {1'b0, act_b_valid_s1 & act_b_perr_s1};
  assign act_perr_base = reg_mit_cnt_clr ? {PERR_W{1'b0}} : act_perr_cnt;
  assign act_perr_sum = {1'b0, act_perr_base} + {{(PERR_W - 1) {1'b0}}, act_perr_inc_s1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_perr_cnt <= {PERR_W{1'b0}};
    end else begin
      act_perr_cnt <= act_perr_sum[PERR_W] ? {PERR_W{1'b1}} : act_perr_sum[PERR_W-1:0];
    end
  end

endmodule
