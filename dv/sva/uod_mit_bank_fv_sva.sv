// ============================================================================
// uod_mit_bank_fv_sva.sv : proved NRR holder properties, bound into uod_mit_bank
// ============================================================================

module uod_mit_bank_fv_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        mit_go,
    input logic [ 2:0] mit_go_kind,
    input logic        mit_nrr_load,
    input logic [17:0] mit_nrr_load_prow,
    input logic        mit_nrr_close,
    input logic        mit_valid_s2,
    input logic        mit_held,
    input logic        mit_nrr_drop,
    input logic [17:0] mit_step_prow,
    input logic        mit_step_busy,
    input logic        mit_hot_any,
    input logic [17:0] mit_entry_hot,
    input logic [17:0] mit_entry_prow   [0:17]
);

  localparam int ENTRIES = 18;
  localparam int ROW_W = 18;

  // Step kinds of the go
  localparam [2:0] KIND_NRR = 3'd3;
  localparam [2:0] KIND_HELD = 3'd4;

  // ==========================================================================
  // Go pipeline
  // ==========================================================================

  // The step is chosen two cycles after its go and, if one starts, the unit
  // stays busy in the cycle after the choice.
  logic       go_d1;
  logic       go_d2;
  logic       choice_d1;
  logic [2:0] kind_d1;
  logic [2:0] kind_d2;
  logic [2:0] kind_d3;
  logic       go_nrr;
  logic       choice;
  logic       started;

  assign go_nrr  = mit_go && mit_go_kind == KIND_NRR;
  assign choice  = go_d2;
  assign started = choice_d1 && mit_step_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      go_d1     <= 1'b0;
      go_d2     <= 1'b0;
      choice_d1 <= 1'b0;
      kind_d1   <= 3'd0;
      kind_d2   <= 3'd0;
      kind_d3   <= 3'd0;
    end else begin
      go_d1     <= mit_go;
      go_d2     <= go_d1;
      choice_d1 <= choice;
      kind_d1   <= mit_go_kind;
      kind_d2   <= kind_d1;
      kind_d3   <= kind_d2;
    end
  end

  logic nrr_choice;
  logic held_choice_d1;
  logic request_choice_d1;

  assign nrr_choice        = choice && kind_d2 == KIND_NRR;
  assign held_choice_d1    = choice_d1 && kind_d3 == KIND_HELD;
  assign request_choice_d1 = choice_d1 && (kind_d3 == KIND_NRR || kind_d3 == KIND_HELD);

  // ==========================================================================
  // State of the bank at the choice
  // ==========================================================================

  // Pending work is a hot entry. The aggressor is compared with the rows of
  // the entries one cycle after the choice, so a choice in whose cycle a count
  // update was written is not checked.
  logic               pending_d1;
  logic               held_d1;
  logic               drop_d1;
  logic               update_d1;
  logic [ENTRIES-1:0] hot_d1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_d1 <= 1'b0;
      held_d1    <= 1'b0;
      drop_d1    <= 1'b0;
      update_d1  <= 1'b0;
      hot_d1     <= '0;
    end else begin
      pending_d1 <= mit_hot_any;
      held_d1    <= mit_held;
      drop_d1    <= mit_nrr_drop;
      update_d1  <= mit_valid_s2;
      hot_d1     <= mit_entry_hot;
    end
  end

  logic aggressor_hot;

  always_comb begin
    aggressor_hot = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (hot_d1[i] && mit_entry_prow[i] == mit_step_prow) aggressor_hot = 1'b1;
    end
  end

  logic held_rise;
  logic held_fall;

  assign held_rise = mit_held && !held_d1;
  assign held_fall = held_d1 && !mit_held;

  // ==========================================================================
  // NRR slot as the scheduler presents it
  // ==========================================================================

  // A load opens the slot, and its one NRR go or its close ends it
  logic slot_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) slot_open <= 1'b0;
    else if (mit_nrr_load && !go_nrr) slot_open <= 1'b1;
    else if (go_nrr || mit_nrr_close) slot_open <= 1'b0;
  end

  // ==========================================================================
  // Shadow of the NRR row and of the held row
  // ==========================================================================

  logic             nrr_out;
  logic [ROW_W-1:0] nrr_row;
  logic             nrr_end;
  logic             end_d1;
  logic             end_choice_d1;
  logic             end_full_d1;
  logic [ROW_W-1:0] end_row_d1;
  logic [ROW_W-1:0] held_row;
  logic [      1:0] nrr_steps;

  assign nrr_end = nrr_out && (mit_nrr_close || nrr_choice);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nrr_out       <= 1'b0;
      nrr_row       <= '0;
      end_d1        <= 1'b0;
      end_choice_d1 <= 1'b0;
      end_full_d1   <= 1'b0;
      end_row_d1    <= '0;
      held_row      <= '0;
      nrr_steps     <= 2'd0;
    end else begin
      if (mit_nrr_load) begin
        nrr_out <= 1'b1;
        nrr_row <= mit_nrr_load_prow;
      end else if (nrr_end) begin
        nrr_out <= 1'b0;
      end

      end_d1        <= nrr_end;
      end_choice_d1 <= nrr_end && !mit_nrr_close;
      end_full_d1   <= mit_held;
      end_row_d1    <= nrr_row;

      if (end_d1 && held_rise) held_row <= end_row_d1;

      if (mit_nrr_load) nrr_steps <= 2'd0;
      else if (started && kind_d3 == KIND_NRR && nrr_steps != 2'd2) nrr_steps <= nrr_steps + 2'd1;
    end
  end

  // Outcomes of an ended row, seen in the cycle after its end
  logic directed;
  logic held_step;
  logic one_outcome;

  assign directed = end_choice_d1 && !pending_d1 && started && mit_step_prow == end_row_d1;
  assign held_step = held_choice_d1 && held_d1 && !pending_d1 && started &&
                     mit_step_prow == held_row;
  assign one_outcome = directed ? !held_rise && !drop_d1 :
                       held_rise ? !drop_d1 && !end_full_d1 :
                       drop_d1 && end_full_d1;

  // ==========================================================================
  // Input contract
  // ==========================================================================

  // The scheduler starts a job in a bank only after its last job ended, and
  // an NRR slot runs one job of kind NRR, or is closed if none was admitted.
  // The NRR row arrives in the cycle of the earliest go, before which the
  // slot's bank is idle. The formal proof assumes these.
  mit_nrr_in_go_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !mit_go || !mit_step_busy)
  else $error("step go while a step runs");

  mit_nrr_in_go_kind :
  assert property (@(posedge clk) disable iff (!rst_n) !mit_go || mit_go_kind <= KIND_HELD)
  else $error("step go of unknown kind %0d", mit_go_kind);

  mit_nrr_in_load :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !mit_nrr_load || (!slot_open && !mit_step_busy && !go_d1))
  else $error("NRR row loaded into an open slot or a busy bank");

  mit_nrr_in_close :
  assert property (@(posedge clk) disable iff (!rst_n) !mit_nrr_close || (slot_open && !mit_go))
  else $error("NRR close without an open NRR slot");

  mit_nrr_in_go_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !mit_go || (go_nrr ? slot_open || mit_nrr_load : !slot_open && !mit_nrr_load))
  else $error("step go of kind %0d does not match the NRR slot", mit_go_kind);

  // ==========================================================================
  // Properties
  // ==========================================================================

  // An NRR row ends in a directed step, in the holder or by a drop, which
  // takes a full holder
  mit_nrr_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) !end_d1 || one_outcome)
  else $error("NRR row ended in no outcome or in two");

  mit_nrr_no_stray :
  assert property (@(posedge clk) disable iff (!rst_n) end_d1 || (!held_rise && !drop_d1))
  else $error("holder filled or drop reported without an ending NRR row");

  mit_nrr_cold_directed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !end_d1 || !end_choice_d1 || pending_d1 || directed)
  else $error("NRR choice without pending work started no directed step");

  mit_held_release_own :
  assert property (@(posedge clk) disable iff (!rst_n) held_fall == held_step)
  else $error("holder released other than by its own step");

  mit_held_cold_runs :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !held_choice_d1 || !held_d1 || pending_d1 || held_step)
  else $error("held choice without pending work started no held step");

  mit_nrr_kept_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !request_choice_d1 || !pending_d1 ||
                   (kind_d3 == KIND_NRR ? held_rise || drop_d1 : mit_held == held_d1))
  else $error("request of an NRR or held choice with pending work not kept");

  mit_nrr_pending_step :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !request_choice_d1 || !pending_d1 || !started || update_d1 ||
                   aggressor_hot)
  else $error("step of an NRR or held choice with pending work is not on a hot row");

  mit_nrr_one_step :
  assert property (@(posedge clk) disable iff (!rst_n) nrr_steps <= 2'd1)
  else $error("NRR slot started two steps");

  mit_nrr_step_starts :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(choice_d1 && kind_d3 == KIND_NRR) || mit_step_busy)
  else $error("NRR choice started no step");

endmodule

bind uod_mit_bank uod_mit_bank_fv_sva u_bank_fv_sva (.*);
