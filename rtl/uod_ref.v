// ============================================================================
// uod_ref.v : refresh scheduler, maintenance slots and lane B
// ============================================================================

module uod_ref (
    input wire clk,
    input wire rst_n,

    // Slot commands (cycle 2)
    input wire       cmd_slot_valid_p2,
    input wire [2:0] cmd_slot_op_p2,
    input wire [4:0] cmd_slot_bank_p2,

    // Configuration
    input wire [11:0] reg_t_rfcab,
    input wire [11:0] reg_t_rfcsb,
    input wire [11:0] reg_t_rfm,
    input wire [11:0] reg_t_ecsm,
    input wire [11:0] reg_t_nrr,
    input wire [15:0] reg_t_refi,
    input wire [ 4:0] reg_ref_sel,
    input wire        reg_ref_init_short,
    input wire [ 3:0] reg_ref_init_k,
    input wire        row_init_done,

    // Mitigation
    input  wire [31:0] mit_pending,
    input  wire [31:0] mit_proact,
    input  wire [31:0] mit_any,
    input  wire [31:0] mit_step_busy,
    input  wire [31:0] mit_held,
    input  wire        reg_mit_radius2,
    output wire        ref_mit_go,
    output wire [ 4:0] ref_mit_go_bank,
    output wire [ 2:0] ref_mit_go_kind,
    output wire        ref_mit_go_radius2,
    output wire [31:0] ref_nrr_close,
    input  wire        mit_lb_req,
    input  wire [ 2:0] mit_lb_op,
    input  wire [ 4:0] mit_lb_bank,
    input  wire [17:0] mit_lb_prow,
    input  wire        mit_lb_reset,
    output wire        ref_lb_mit_gnt,

    // ECS
    input  wire        ecs_want,
    input  wire [ 4:0] ecs_bank,
    input  wire        ecs_busy,
    input  wire        ecs_done,
    output wire        ref_ecs_go,
    output wire        ref_ecs_go_manual,
    output wire [11:0] ref_ecs_go_budget,
    input  wire        ecs_lb_req,
    input  wire [ 2:0] ecs_lb_op,
    input  wire [ 4:0] ecs_lb_bank,
    input  wire [17:0] ecs_lb_prow,
    output wire        ref_lb_ecs_gnt,

    // Self-test period
    input  wire        bist_active,
    input  wire        bist_bank_req,
    input  wire [ 4:0] bist_bank_sel,
    input  wire        bist_bank_rel,
    input  wire        bist_end_req,
    output wire        ref_bist_gnt,
    output wire        ref_bist_idle,
    input  wire        bist_lb_req,
    input  wire [ 2:0] bist_lb_op,
    input  wire [ 4:0] bist_lb_bank,
    input  wire [17:0] bist_lb_prow,
    output wire        ref_lb_bist_gnt,

    // Array lane B
    output wire        arr_b_valid,
    output wire [ 2:0] arr_b_op,
    output wire [ 4:0] arr_b_bank,
    output wire [17:0] arr_b_prow,
    output wire        ref_lb_reset,

    // Status
    output wire [31:0] ref_busy,
    output wire        ref_init_done,
    output wire        ref_ref_viol_valid,
    output wire [ 4:0] ref_ref_viol_bank,
    output wire [ 3:0] ref_sel_credit,
    output wire [13:0] ref_sel_ptr
);

  wire [ 31:0] ref_credit_at_min;
  wire [ 31:0] ref_credit_above_zero;
  wire [447:0] ref_group_pointer_flat;
  wire [ 31:0] ref_refresh_need;
  wire         ref_lb_refresh_gnt;
  wire [  4:0] ref_lb_refresh_gnt_bank;

  // ==========================================================================
  // Slots and admission
  // ==========================================================================

  uod_ref_slot u_slot (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cmd_slot_valid_p2      (cmd_slot_valid_p2),
      .cmd_slot_op_p2         (cmd_slot_op_p2),
      .cmd_slot_bank_p2       (cmd_slot_bank_p2),
      .reg_t_rfcab            (reg_t_rfcab),
      .reg_t_rfcsb            (reg_t_rfcsb),
      .reg_t_rfm              (reg_t_rfm),
      .reg_t_ecsm             (reg_t_ecsm),
      .reg_t_nrr              (reg_t_nrr),
      .ref_credit_at_min      (ref_credit_at_min),
      .ref_credit_above_zero  (ref_credit_above_zero),
      .ref_refresh_need       (ref_refresh_need),
      .ref_lb_refresh_gnt     (ref_lb_refresh_gnt),
      .ref_lb_refresh_gnt_bank(ref_lb_refresh_gnt_bank),
      .mit_pending            (mit_pending),
      .mit_proact             (mit_proact),
      .mit_any                (mit_any),
      .mit_step_busy          (mit_step_busy),
      .mit_held               (mit_held),
      .reg_mit_radius2        (reg_mit_radius2),
      .ref_mit_go             (ref_mit_go),
      .ref_mit_go_bank        (ref_mit_go_bank),
      .ref_mit_go_kind        (ref_mit_go_kind),
      .ref_mit_go_radius2     (ref_mit_go_radius2),
      .ref_nrr_close          (ref_nrr_close),
      .ecs_want               (ecs_want),
      .ecs_bank               (ecs_bank),
      .ecs_busy               (ecs_busy),
      .ecs_done               (ecs_done),
      .ref_ecs_go             (ref_ecs_go),
      .ref_ecs_go_manual      (ref_ecs_go_manual),
      .ref_ecs_go_budget      (ref_ecs_go_budget),
      .bist_active            (bist_active),
      .bist_bank_req          (bist_bank_req),
      .bist_bank_sel          (bist_bank_sel),
      .bist_bank_rel          (bist_bank_rel),
      .bist_end_req           (bist_end_req),
      .ref_bist_gnt           (ref_bist_gnt),
      .ref_bist_idle          (ref_bist_idle),
      .ref_busy               (ref_busy)
  );

  // ==========================================================================
  // Credit and pointers
  // ==========================================================================

  uod_ref_credit u_credit (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ref_timer_en           (ref_init_done),
      .reg_t_refi             (reg_t_refi),
      .ref_lb_refresh_gnt     (ref_lb_refresh_gnt),
      .ref_lb_refresh_gnt_bank(ref_lb_refresh_gnt_bank),
      .ref_credit_at_min      (ref_credit_at_min),
      .ref_credit_above_zero  (ref_credit_above_zero),
      .ref_group_pointer_flat (ref_group_pointer_flat),
      .ref_ref_viol_valid     (ref_ref_viol_valid),
      .ref_ref_viol_bank      (ref_ref_viol_bank),
      .reg_ref_sel            (reg_ref_sel),
      .ref_sel_credit         (ref_sel_credit),
      .ref_sel_ptr            (ref_sel_ptr)
  );

  // ==========================================================================
  // Lane B
  // ==========================================================================

  uod_ref_laneb u_laneb (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .row_init_done          (row_init_done),
      .reg_ref_init_short     (reg_ref_init_short),
      .reg_ref_init_k         (reg_ref_init_k),
      .ref_init_done          (ref_init_done),
      .ref_refresh_need       (ref_refresh_need),
      .mit_pending            (mit_pending),
      .mit_held               (mit_held),
      .mit_proact             (mit_proact),
      .ref_group_pointer_flat (ref_group_pointer_flat),
      .ref_lb_refresh_gnt     (ref_lb_refresh_gnt),
      .ref_lb_refresh_gnt_bank(ref_lb_refresh_gnt_bank),
      .mit_lb_req             (mit_lb_req),
      .mit_lb_op              (mit_lb_op),
      .mit_lb_bank            (mit_lb_bank),
      .mit_lb_prow            (mit_lb_prow),
      .mit_lb_reset           (mit_lb_reset),
      .ref_lb_mit_gnt         (ref_lb_mit_gnt),
      .ecs_lb_req             (ecs_lb_req),
      .ecs_lb_op              (ecs_lb_op),
      .ecs_lb_bank            (ecs_lb_bank),
      .ecs_lb_prow            (ecs_lb_prow),
      .ref_lb_ecs_gnt         (ref_lb_ecs_gnt),
      .bist_active            (bist_active),
      .bist_lb_req            (bist_lb_req),
      .bist_lb_op             (bist_lb_op),
      .bist_lb_bank           (bist_lb_bank),
      .bist_lb_prow           (bist_lb_prow),
      .ref_lb_bist_gnt        (ref_lb_bist_gnt),
      .arr_b_valid            (arr_b_valid),
      .arr_b_op               (arr_b_op),
      .arr_b_bank             (arr_b_bank),
      .arr_b_prow             (arr_b_prow),
      .ref_lb_reset           (ref_lb_reset)
  );

endmodule
