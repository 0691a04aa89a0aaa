// ============================================================================
// uod_known_monitor.sv : control outputs known out of reset
// ============================================================================

`timescale 1ns / 1ps

module uod_known_monitor (
    input logic   clk,
    input logic   rst_n,
    input longint cycle,
    input logic   host_rvalid,
    input logic   arr_a_valid,
    input logic   arr_a_cnt_wvalid,
    input logic   arr_b_valid,
    input logic   arr_b_cnt_wvalid,
    input logic   arr_rd_en,
    input logic   arr_wr_en,
    input logic   alert,
    input logic   fuse_load_req,
    input logic   fuse_prog_req,
    input logic   reg_rvalid
);

  localparam int CONTROLS = 11;

  // Names in the order of the controls word, most significant first
  localparam string NAMES[CONTROLS] = '{
      "host_rvalid",
      "arr_a_valid",
      "arr_a_cnt_wvalid",
      "arr_b_valid",
      "arr_b_cnt_wvalid",
      "arr_rd_en",
      "arr_wr_en",
      "alert",
      "fuse_load_req",
      "fuse_prog_req",
      "reg_rvalid"
  };

  logic [CONTROLS-1:0] controls;
  bit                  reset_seen;
  longint              samples;
  int                  errors;

  assign controls = {
    host_rvalid,
    arr_a_valid,
    arr_a_cnt_wvalid,
    arr_b_valid,
    arr_b_cnt_wvalid,
    arr_rd_en,
    arr_wr_en,
    alert,
    fuse_load_req,
    fuse_prog_req,
    reg_rvalid
  };

  initial begin
    reset_seen = 0;
    samples    = 0;
    errors     = 0;
  end

  // Every edge from the first one after a reset is released
  always @(posedge clk) begin
    if (rst_n === 1'b0) begin
      reset_seen <= 1;
    end else if (reset_seen) begin
      samples <= samples + 1;
      for (int index = 0; index < CONTROLS; index++) begin
        if ($isunknown(controls[CONTROLS-1-index])) begin
          errors++;
          if (errors <= 10)
            $error("known: cycle %0d: %s is %b out of reset", cycle, NAMES[index], controls[CONTROLS-1-index]);
        end
      end
    end
  end

endmodule
