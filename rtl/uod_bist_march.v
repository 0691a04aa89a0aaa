// ============================================================================
// uod_bist_march.v : self-test row sequence and raw compare
// ============================================================================

module uod_bist_march (
    input wire clk,
    input wire rst_n,

    // Row from the sequencer
    input  wire        march_start,
    input  wire [ 4:0] march_start_bank,
    input  wire [17:0] march_start_prow,
    input  wire [16:0] march_start_row,
    input  wire        march_start_spare,
    input  wire        march_checker,
    output wire        march_busy,
    output reg         march_rel,
    output reg         march_fail,
    output reg  [ 4:0] march_bank,
    output reg  [17:0] march_prow,
    output reg  [16:0] march_row,
    output reg         march_spare,

    // Lane B
    output reg         bist_lb_req,
    output reg  [ 2:0] bist_lb_op,
    output wire [ 4:0] bist_lb_bank,
    output wire [17:0] bist_lb_prow,
    input  wire        ref_lb_bist_gnt,

    // Column operations
    output reg        bist_col_req,
    output wire [4:0] bist_col_bank,
    output reg  [5:0] bist_col_col,
    output reg        bist_col_rd,
    output reg        bist_col_wr,
    output reg  [1:0] bist_col_pat,

    // Array read data, one cycle after the read
    input wire [135:0] arr_rd_data
);

  /* verilator lint_off UNUSEDPARAM */
  `include "uod_geom.vh"
  `include "uod_ops.vh"
  `include "uod_timing.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // States, elements and limits
  // ==========================================================================

  localparam integer STATE_W = 3;
  localparam [STATE_W-1:0] STATE_IDLE = 3'd0;
  localparam [STATE_W-1:0] STATE_ACT = 3'd1;
  localparam [STATE_W-1:0] STATE_TRCD = 3'd2;
  localparam [STATE_W-1:0] STATE_STREAM = 3'd3;
  localparam [STATE_W-1:0] STATE_PRE = 3'd4;
  localparam [STATE_W-1:0] STATE_TRP = 3'd5;

  localparam integer ELEMENT_W = 2;
  localparam [ELEMENT_W-1:0] ELEMENT_WRITE = 2'd0;
  localparam [ELEMENT_W-1:0] ELEMENT_FLIP = 2'd1;
  localparam [ELEMENT_W-1:0] ELEMENT_READ = 2'd2;

  localparam integer TIMER_W = 4;
  localparam integer BYTES = UOD_CW_W / 8;
  localparam [UOD_COL_W-1:0] LAST_COL = {UOD_COL_W{1'b1}};

  // The PRE is requested in the cycle of the last read, so tRAS and the land
  // of the last write (four cycles after its operation) are met by the length
  // of the stream alone. Elaboration fails if the timing ever makes that
  // untrue.
  localparam integer STREAM_OPS = 3 * UOD_NUM_COLS;
  localparam integer WR_LAND = 4;
  localparam integer LAST_WR_OP = 2 * UOD_NUM_COLS - 1;

  generate
    if ((UOD_ARR_TRCD + STREAM_OPS <= UOD_ARR_TRAS) ||
        (LAST_WR_OP + WR_LAND + 1 >= STREAM_OPS)) begin : g_stream_too_short
      uod_bist_stream_shorter_than_row_timing u_error ();
    end
  endgenerate

  // ==========================================================================
  // Row sequence
  // ==========================================================================

  reg  [  STATE_W-1:0] march_state;
  reg  [  TIMER_W-1:0] march_timer;
  reg  [ELEMENT_W-1:0] march_element;
  reg                  march_checker_q;
  wire                 march_last_op;
  wire [UOD_COL_W-1:0] march_col_next;
  wire [ELEMENT_W-1:0] march_element_next;
  wire                 march_base_next;

  assign march_busy = (march_state != STATE_IDLE);
  assign bist_lb_bank = march_bank;
  assign bist_lb_prow = march_prow;
  assign bist_col_bank = march_bank;

  assign march_last_op = (march_element == ELEMENT_READ) & (bist_col_col == LAST_COL);
  assign march_col_next = (march_state == STATE_STREAM) ? bist_col_col + 1'b1 : {UOD_COL_W{1'b0}};
  assign march_element_next = (march_state != STATE_STREAM) ? ELEMENT_WRITE :
      (bist_col_col == LAST_COL) ? march_element + 1'b1 : march_element;

  // Bit 0 of the background of the next codeword
  assign march_base_next = march_checker_q & (march_prow[0] ^ march_col_next[0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      march_state     <= STATE_IDLE;
      march_timer     <= {TIMER_W{1'b0}};
      march_element   <= ELEMENT_WRITE;
      march_checker_q <= 1'b0;
      march_bank      <= {UOD_BANK_W{1'b0}};
      march_prow      <= {UOD_PROW_W{1'b0}};
      march_row       <= {UOD_ROW_W{1'b0}};
      march_spare     <= 1'b0;
      march_rel       <= 1'b0;
      bist_lb_req     <= 1'b0;
      bist_lb_op      <= UOD_AOP_ACT;
      bist_col_req    <= 1'b0;
      bist_col_col    <= {UOD_COL_W{1'b0}};
      bist_col_rd     <= 1'b0;
      bist_col_wr     <= 1'b0;
      bist_col_pat    <= {UOD_BPAT_W{1'b0}};
    end else begin
      march_rel <= 1'b0;

      case (march_state)
        STATE_IDLE: begin
          if (march_start) begin
            march_state     <= STATE_ACT;
            march_bank      <= march_start_bank;
            march_prow      <= march_start_prow;
            march_row       <= march_start_row;
            march_spare     <= march_start_spare;
            march_checker_q <= march_checker;
            bist_lb_req     <= 1'b1;
            bist_lb_op      <= UOD_AOP_ACT;
          end
        end

        STATE_ACT: begin
          if (ref_lb_bist_gnt) begin
            march_state <= STATE_TRCD;
            march_timer <= UOD_ARR_TRCD[TIMER_W-1:0];
            bist_lb_req <= 1'b0;
          end
        end

        // The first operation lands UOD_ARR_TRCD cycles after the ACT, which
        // reaches the array the cycle after its grant.
        STATE_TRCD: begin
          march_timer <= march_timer - 1'b1;
          if (march_timer == {{(TIMER_W - 1) {1'b0}}, 1'b1}) begin
            march_state   <= STATE_STREAM;
            march_element <= ELEMENT_WRITE;
            bist_col_req  <= 1'b1;
            bist_col_col  <= {UOD_COL_W{1'b0}};
            bist_col_rd   <= 1'b0;
            bist_col_wr   <= 1'b1;
            bist_col_pat  <= {march_checker_q, march_base_next};
          end
        end

        // One codeword per cycle: write P, read P and write its inverse,
        // read the inverse
        STATE_STREAM: begin
          march_element <= march_element_next;
          bist_col_col <= march_col_next;
          bist_col_rd <= (march_element_next != ELEMENT_WRITE);
          bist_col_wr <= (march_element_next != ELEMENT_READ);
          bist_col_pat <= {march_checker_q, march_base_next ^ (march_element_next == ELEMENT_FLIP)};
          if ((march_element == ELEMENT_READ) & (bist_col_col == LAST_COL - 1'b1)) begin
            bist_lb_req <= 1'b1;
            bist_lb_op  <= UOD_AOP_PRE;
          end
          if (march_last_op) begin
            march_state  <= STATE_PRE;
            bist_col_req <= 1'b0;
            bist_col_rd  <= 1'b0;
            bist_col_wr  <= 1'b0;
            if (bist_lb_req & ref_lb_bist_gnt) begin
              march_state <= STATE_TRP;
              march_timer <= UOD_ARR_TRP[TIMER_W-1:0] - 1'b1;
              bist_lb_req <= 1'b0;
            end
          end
        end

        STATE_PRE: begin
          if (bist_lb_req & ref_lb_bist_gnt) begin
            march_state <= STATE_TRP;
            march_timer <= UOD_ARR_TRP[TIMER_W-1:0] - 1'b1;
            bist_lb_req <= 1'b0;
          end
        end

        // The release lands so that a lane B ACT granted in its own cycle
        // reaches the array UOD_ARR_TRP cycles after the PRE.
        STATE_TRP: begin
          march_timer <= march_timer - 1'b1;
          if (march_timer == {{(TIMER_W - 1) {1'b0}}, 1'b1}) begin
            march_state <= STATE_IDLE;
            march_rel   <= 1'b1;
          end
        end

        default: begin
          march_state <= STATE_IDLE;
        end
      endcase
    end
  end

  // ==========================================================================
  // Raw compare
  // ==========================================================================

  // Stage 1 registers the expected background of a read. Stage 2 compares
  // the array data, which arrives the next cycle, byte by byte into flops.
  // Stage 3 folds the bytes into the row result.
  reg                 compare_valid_q;
  reg                 compare_base_q;
  reg                 compare_alt_q;
  reg                 mismatch_valid_q;
  reg  [   BYTES-1:0] mismatch_q;
  wire [UOD_CW_W-1:0] compare_expect;
  wire [UOD_CW_W-1:0] compare_diff;
  wire [   BYTES-1:0] compare_bytes;

  assign compare_expect = {UOD_CW_W{compare_base_q}} ^
      ({(UOD_CW_W / 2) {2'b10}} & {UOD_CW_W{compare_alt_q}});
  assign compare_diff = arr_rd_data ^ compare_expect;

  genvar b;
  generate
    for (b = 0; b < BYTES; b = b + 1) begin : g_byte
      assign compare_bytes[b] = |compare_diff[8*b+:8];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compare_valid_q  <= 1'b0;
      compare_base_q   <= 1'b0;
      compare_alt_q    <= 1'b0;
      mismatch_valid_q <= 1'b0;
      mismatch_q       <= {BYTES{1'b0}};
      march_fail       <= 1'b0;
    end else begin
      compare_valid_q <= bist_col_req & bist_col_rd;
      if (bist_col_req & bist_col_rd) begin
        compare_alt_q <= bist_col_pat[UOD_BPAT_ALT];
        compare_base_q <= (march_checker_q & (march_prow[0] ^ bist_col_col[0])) ^
            (march_element == ELEMENT_READ);
      end

      mismatch_valid_q <= compare_valid_q;
      if (compare_valid_q) begin
        mismatch_q <= compare_bytes;
      end

      if (march_start & (march_state == STATE_IDLE)) begin
        march_fail <= 1'b0;
      end else if (mismatch_valid_q & (|mismatch_q)) begin
        march_fail <= 1'b1;
      end
    end
  end

endmodule
