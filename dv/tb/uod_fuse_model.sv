// ============================================================================
// uod_fuse_model.sv : serial fuse load and program handshake
// ============================================================================

`timescale 1ns / 1ps

module uod_fuse_model (
    input  logic        clk,
    input  logic        fuse_load_req,
    output logic        fuse_load_valid,
    output logic        fuse_load_bit,
    input  logic        fuse_prog_req,
    input  logic [ 4:0] fuse_prog_bank,
    input  logic [ 2:0] fuse_prog_entry,
    input  logic [16:0] fuse_prog_row,
    output logic        fuse_prog_ack
);

`include "uod_geom.vh"

  // --------------------------------------------------------------------------
  // Fuse contents, kept across block resets
  // --------------------------------------------------------------------------
  bit        entry_valid [32][8];
  bit [16:0] entry_row   [32][8];

  // Settings. With bit_period above 0 the load sends exactly one bit every
  // bit_period cycles (a slow fuse block), else it pauses at random.
  int        pause_percent;
  int        prog_delay;
  int        bit_period;
  int        period_count;

  // Progress
  int        load_index;
  int        loads_started;
  int        loads_done;
  longint    load_done_time;
  int        programs;
  int        errors;
  bit        prog_busy;
  int        prog_wait;
  bit [ 4:0] prog_bank;
  bit [ 2:0] prog_entry;
  bit [16:0] prog_row;

  initial begin
    pause_percent   = 20;
    prog_delay      = 40;
    if (!$value$plusargs("fuse_period=%d", bit_period)) bit_period = 0;
    period_count    = 0;
    load_index      = 0;
    loads_started   = 0;
    loads_done      = 0;
    load_done_time  = 0;
    programs        = 0;
    errors          = 0;
    prog_busy       = 0;
    prog_wait       = 0;
    fuse_load_valid = 0;
    fuse_load_bit   = 0;
    fuse_prog_ack   = 0;
    for (int b = 0; b < 32; b++)
      for (int e = 0; e < 8; e++) begin
        entry_valid[b][e] = 0;
        entry_row[b][e]   = '0;
      end
  end

  // Serial image: bank 0 entry 0 first, valid bit then row bits 16 down to 0
  function automatic bit image_bit(int index);
    int bank;
    int entry;
    int offset;
    bank   = index / UOD_FUSE_BANK_W;
    entry  = (index % UOD_FUSE_BANK_W) / UOD_FUSE_ENT_W;
    offset = index % UOD_FUSE_ENT_W;
    if (offset == 0) return entry_valid[bank][entry];
    return entry_row[bank][entry][UOD_ROW_W - offset];
  endfunction

  function automatic void preset(int bank, int entry, bit valid, bit [16:0] row);
    entry_valid[bank][entry] = valid;
    entry_row[bank][entry]   = row;
  endfunction

  function automatic void set_period(int cycles);
    bit_period   = cycles;
    period_count = 0;
  endfunction

  function automatic void fail(string text);
    errors++;
    $error("fuse: %s", text);
  endfunction

  // --------------------------------------------------------------------------
  // Load
  // --------------------------------------------------------------------------
  bit load_req_q;
  initial load_req_q = 0;

  // From a random start the block's flops take their reset value only at the
  // first edge, so requests seen at that edge are ignored.
  always @(posedge clk) begin
    bit send;
    send = 0;
    if (fuse_load_req === 1'b1 && tb_top.cycle >= 1) begin
      if (!load_req_q) begin
        load_index   = 0;
        period_count = 0;
        loads_started++;
      end
      if (fuse_prog_req === 1'b1) fail("load requested while a program is pending");
      if (bit_period > 0) begin
        if (load_index < UOD_FUSE_BITS && period_count == 0) send = 1;
        period_count = (period_count + 1) % bit_period;
      end else if (load_index < UOD_FUSE_BITS && ($urandom % 100) >= pause_percent) send = 1;
    end
    load_req_q = (fuse_load_req === 1'b1 && tb_top.cycle >= 1);
    if (send) begin
      fuse_load_valid <= 1'b1;
      fuse_load_bit   <= image_bit(load_index);
      load_index++;
      if (load_index == UOD_FUSE_BITS) begin
        loads_done++;
        load_done_time = tb_top.cycle;
      end
    end else begin
      fuse_load_valid <= 1'b0;
      fuse_load_bit   <= 1'($urandom);
    end
  end

  // --------------------------------------------------------------------------
  // Program
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    fuse_prog_ack <= 1'b0;
    if (fuse_prog_req === 1'b1 && tb_top.cycle >= 1) begin
      if (!prog_busy) begin
        prog_busy  = 1;
        prog_wait  = prog_delay;
        prog_bank  = fuse_prog_bank;
        prog_entry = fuse_prog_entry;
        prog_row   = fuse_prog_row;
      end else begin
        if (fuse_prog_bank != prog_bank || fuse_prog_entry != prog_entry || fuse_prog_row != prog_row)
          fail("program request changed before its acknowledge");
        if (prog_wait > 0) prog_wait--;
        else if (prog_wait == 0) begin
          entry_valid[prog_bank][prog_entry] = 1;
          entry_row[prog_bank][prog_entry]   = prog_row;
          programs++;
          fuse_prog_ack <= 1'b1;
          prog_wait = -1;
        end
      end
    end else begin
      // A reset may withdraw a request, and the entry is then left unprogrammed
      if (prog_busy && prog_wait >= 0) $display("fuse: program request withdrawn before its acknowledge");
      prog_busy = 0;
    end
  end

endmodule
