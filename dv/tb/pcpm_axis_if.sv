// ============================================================================
// pcpm_axis_if.sv : AXI4-Stream testbench interface
// ============================================================================

`timescale 1ns / 1ps

interface pcpm_axis_if #(
    parameter int DATA_W = 32
) (
    input logic clk
);

  logic              tvalid;
  logic              tready;
  logic [DATA_W-1:0] tdata;
  logic              tuser;
  logic              tlast;

endinterface
