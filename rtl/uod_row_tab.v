// ============================================================================
// uod_row_tab.v : hard table check, scrub, write-back and reload
// ============================================================================

module uod_row_tab (
    input wire clk,
    input wire rst_n,

    // Load, repair and self-test state
    input wire tab_init_done,
    input wire tab_load_run,
    input wire tab_load_end,
    input wire tab_reload_block,
    input wire tab_rpr_take,

    // Register controls
    input wire reg_rtab_scrub_en,
    input wire reg_rtab_reload,
    input wire reg_rtab_clear,

    // Read port, cycle r
    input  wire       tab_rd_en,
    input  wire [4:0] tab_rd_addr,
    input  wire       tab_port_busy,
    output wire       tab_scrub_rd,
    output wire [4:0] tab_scrub_bank,

    // Read data, cycle r+1
    input  wire [191:0] row_ram_rd_data,
    output wire [143:0] tab_rd_word,
    output wire         tab_rd_ue,

    // Write port
    input  wire         tab_load_wr,
    input  wire [  4:0] tab_load_bank,
    input  wire [143:0] tab_load_word,
    input  wire         tab_commit_wr,
    input  wire [  4:0] tab_commit_bank,
    input  wire [143:0] tab_commit_word,
    output wire         row_ram_wr_en,
    output wire [  4:0] row_ram_wr_addr,
    output wire [191:0] row_ram_wr_data,

    // Reload and service
    output wire        tab_reload_go,
    output wire        tab_reload_refused,
    output wire        tab_block_next,
    output reg  [31:0] row_rtab_refuse,
    output reg         row_rtab_block_ecs,

    // Status
    output reg  [ 7:0] row_rtab_ce_cnt,
    output reg         row_rtab_ce_seen,
    output wire        row_rtab_reloading,
    output reg  [31:0] row_rtab_lost,
    output reg         row_rtab_first_valid,
    output reg  [ 4:0] row_rtab_first_bank,
    output wire        row_rtab_wb_pend
);

  // The include files hold more constants than this unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "uod_geom.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ENT_W = UOD_FUSE_ENT_W;
  localparam integer WORD_W = UOD_FUSE_BANK_W;
  localparam integer CODE_W = UOD_RTAB_ENT_W;
  localparam integer CNT_W = 8;
  localparam integer TIMER_W = 8;
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};
  localparam [TIMER_W-1:0] TIMER_LAST = {TIMER_W{1'b1}};

  // ==========================================================================
  // Read tracking, cycle r
  // ==========================================================================

  reg                  tab_rd_valid_dec;
  reg [UOD_BANK_W-1:0] tab_rd_bank_dec;
  reg                  tab_rd_wrhit_dec;

  // A write in the read's own cycle already cancels its write-back, because
  // the read returns the word from before that write.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tab_rd_valid_dec <= 1'b0;
      tab_rd_bank_dec  <= {UOD_BANK_W{1'b0}};
      tab_rd_wrhit_dec <= 1'b0;
    end else begin
      tab_rd_valid_dec <= tab_rd_en;
      tab_rd_wrhit_dec <= tab_rd_en & row_ram_wr_en & (row_ram_wr_addr == tab_rd_addr);
      if (tab_rd_en) begin
        tab_rd_bank_dec <= tab_rd_addr;
      end
    end
  end

  // ==========================================================================
  // Entry decode, cycle r+1
  // ==========================================================================

  wire [      WORD_W-1:0] tab_dec_data;
  wire [UOD_NUM_HARD-1:0] tab_dec_corr;
  wire [UOD_NUM_HARD-1:0] tab_dec_ue;

  genvar entry;
  generate
    for (entry = 0; entry < UOD_NUM_HARD; entry = entry + 1) begin : g_dec
      uod_rtab_dec u_dec (
          .rtab_dec_entry(row_ram_rd_data[entry*CODE_W+:CODE_W]),
          .rtab_dec_data (tab_dec_data[entry*ENT_W+:ENT_W]),
          .rtab_dec_corr (tab_dec_corr[entry]),
          .rtab_dec_ue   (tab_dec_ue[entry])
      );

      // An uncorrectable entry takes part in no compare
      assign tab_rd_word[entry*ENT_W+:ENT_W] = {
        tab_dec_data[entry*ENT_W+ENT_W-1] & ~tab_dec_ue[entry], tab_dec_data[entry*ENT_W+:ENT_W-1]
      };
    end
  endgenerate

  assign tab_rd_ue = |tab_dec_ue;

  // Read results, none before the load after reset has ended
  wire tab_ue_dec;
  wire tab_ce_dec;

  assign tab_ue_dec = tab_rd_valid_dec & tab_init_done & tab_rd_ue;
  assign tab_ce_dec = tab_rd_valid_dec & tab_init_done & ~tab_rd_ue & (|tab_dec_corr);

  // ==========================================================================
  // Reload
  // ==========================================================================

  reg tab_reloading_q;

  // A hard repair taken in the cycle of the command counts as busy, so the
  // fuse port never carries a program during a load.
  assign tab_reload_go = reg_rtab_reload & ~tab_load_run & ~tab_reload_block & ~tab_rpr_take;
  assign tab_reload_refused = reg_rtab_reload & ~tab_reload_go;

  wire tab_reloading_next;

  assign tab_reloading_next = tab_reload_go | (tab_reloading_q & ~tab_load_end);
  assign row_rtab_reloading = tab_reloading_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tab_reloading_q <= 1'b0;
    end else begin
      tab_reloading_q <= tab_reloading_next;
    end
  end

  // ==========================================================================
  // Lost banks
  // ==========================================================================

  wire [UOD_NUM_BANKS-1:0] tab_lost_mark;
  wire [UOD_NUM_BANKS-1:0] tab_lost_next;

  assign tab_lost_mark  = {{(UOD_NUM_BANKS - 1) {1'b0}}, tab_ue_dec} << tab_rd_bank_dec;
  assign tab_lost_next  = tab_load_end ? {UOD_NUM_BANKS{1'b0}} : (row_rtab_lost | tab_lost_mark);
  assign tab_block_next = (|tab_lost_next) | tab_reloading_next;

  // The refuse vector is registered from the next state, so a row command
  // sees a bank lost from cycle r+2 of the read that found it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_rtab_lost        <= {UOD_NUM_BANKS{1'b0}};
      row_rtab_refuse      <= {UOD_NUM_BANKS{1'b0}};
      row_rtab_block_ecs   <= 1'b0;
      row_rtab_first_valid <= 1'b0;
      row_rtab_first_bank  <= {UOD_BANK_W{1'b0}};
    end else begin
      row_rtab_lost      <= tab_lost_next;
      row_rtab_refuse    <= tab_lost_next | {UOD_NUM_BANKS{tab_reloading_next}};
      row_rtab_block_ecs <= tab_block_next;
      if (tab_load_end) begin
        row_rtab_first_valid <= 1'b0;
        row_rtab_first_bank  <= {UOD_BANK_W{1'b0}};
      end else if (tab_ue_dec & ~(|row_rtab_lost)) begin
        row_rtab_first_valid <= 1'b1;
        row_rtab_first_bank  <= tab_rd_bank_dec;
      end
    end
  end

  // ==========================================================================
  // Corrected reads
  // ==========================================================================

  wire [CNT_W-1:0] tab_cnt_base;

  // A clear applies before a corrected read of its own cycle
  assign tab_cnt_base = reg_rtab_clear ? {CNT_W{1'b0}} : row_rtab_ce_cnt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_rtab_ce_cnt  <= {CNT_W{1'b0}};
      row_rtab_ce_seen <= 1'b0;
    end else begin
      row_rtab_ce_cnt  <= tab_cnt_base + {{(CNT_W - 1) {1'b0}}, tab_ce_dec & (tab_cnt_base != CNT_MAX)};
      row_rtab_ce_seen <= tab_ce_dec | (row_rtab_ce_seen & ~reg_rtab_clear);
    end
  end

  // ==========================================================================
  // Scrub timer and word pointer
  // ==========================================================================

  reg  [   TIMER_W-1:0] tab_timer_q;
  reg                   tab_scrub_wait_q;
  reg  [UOD_BANK_W-1:0] tab_scrub_ptr_q;
  wire                  tab_scrub_on;
  wire                  tab_timer_tick;

  // The cycle of the read counts as the first of the next period, so reads
  // are 256 cycles apart while the port is free.
  assign tab_scrub_on   = reg_rtab_scrub_en & tab_init_done & ~tab_load_run;
  assign tab_scrub_rd   = tab_scrub_wait_q & tab_scrub_on & ~tab_port_busy;
  assign tab_timer_tick = tab_scrub_on & (~tab_scrub_wait_q | tab_scrub_rd);
  assign tab_scrub_bank = tab_scrub_ptr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tab_timer_q      <= {TIMER_W{1'b0}};
      tab_scrub_wait_q <= 1'b0;
      tab_scrub_ptr_q  <= {UOD_BANK_W{1'b0}};
    end else begin
      if (tab_timer_tick) begin
        tab_timer_q <= tab_timer_q + 1'b1;
      end

      if (~tab_scrub_on | tab_scrub_rd) begin
        tab_scrub_wait_q <= 1'b0;
      end else if (tab_timer_tick & (tab_timer_q == TIMER_LAST)) begin
        tab_scrub_wait_q <= 1'b1;
      end

      if (tab_scrub_rd) begin
        tab_scrub_ptr_q <= tab_scrub_ptr_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Write-back slot
  // ==========================================================================

  reg                   tab_slot_valid_q;
  reg  [UOD_BANK_W-1:0] tab_slot_bank_q;
  reg  [    WORD_W-1:0] tab_slot_word_q;
  wire                  tab_wb_go;
  wire                  tab_wr_hit_dec;
  wire                  tab_slot_enter;
  wire                  tab_slot_hit;

  assign tab_wb_go = tab_slot_valid_q & ~tab_load_wr & ~tab_commit_wr;
  assign row_rtab_wb_pend = tab_slot_valid_q;

  // A full slot is full for the whole cycle of its own write-back.
  assign tab_wr_hit_dec = row_ram_wr_en & (row_ram_wr_addr == tab_rd_bank_dec);
  assign tab_slot_enter = tab_ce_dec & ~tab_rd_wrhit_dec & ~tab_wr_hit_dec &
                          (~tab_slot_valid_q | (tab_slot_bank_q == tab_rd_bank_dec));
  assign tab_slot_hit = row_ram_wr_en & (row_ram_wr_addr == tab_slot_bank_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tab_slot_valid_q <= 1'b0;
      tab_slot_bank_q  <= {UOD_BANK_W{1'b0}};
    end else if (tab_reload_go) begin
      tab_slot_valid_q <= 1'b0;
    end else if (tab_slot_enter) begin
      tab_slot_valid_q <= 1'b1;
      tab_slot_bank_q  <= tab_rd_bank_dec;
    end else if (tab_slot_hit) begin
      tab_slot_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (tab_slot_enter) begin
      tab_slot_word_q <= tab_rd_word;
    end
  end

  // ==========================================================================
  // Write port and entry encode
  // ==========================================================================

  wire [WORD_W-1:0] tab_wr_plain;

  assign row_ram_wr_en = tab_load_wr | tab_commit_wr | tab_wb_go;
  assign row_ram_wr_addr = tab_load_wr   ? tab_load_bank   :
                           tab_commit_wr ? tab_commit_bank : tab_slot_bank_q;
  assign tab_wr_plain    = tab_load_wr   ? tab_load_word   :
                           tab_commit_wr ? tab_commit_word : tab_slot_word_q;

  generate
    for (entry = 0; entry < UOD_NUM_HARD; entry = entry + 1) begin : g_enc
      uod_rtab_enc u_enc (
          .rtab_enc_data (tab_wr_plain[entry*ENT_W+:ENT_W]),
          .rtab_enc_entry(row_ram_wr_data[entry*CODE_W+:CODE_W])
      );
    end
  endgenerate

endmodule
