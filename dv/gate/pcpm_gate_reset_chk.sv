// ============================================================================
// pcpm_gate_reset_chk.sv : control outputs known through and out of reset
// ============================================================================

`timescale 1ns / 1ps

module pcpm_gate_reset_chk (
    input logic clk,
    input logic rst_n,
    input logic s_axis_tready,
    input logic m_axis_tvalid,
    input logic m_axis_tuser,
    input logic m_axis_tlast,
    input logic pready,
    input logic pslverr,
    input logic irq
);

  int unsigned reset_clocks;
  int unsigned releases;

  wire [6:0] control = {s_axis_tready, m_axis_tvalid, m_axis_tuser, m_axis_tlast, pready, pslverr,
                        irq};

  // ==========================================================================
  // Reset values
  // ==========================================================================
  // The clear reaches the output flops through the reset synchronizers, so
  // the ports of the interface's reset table are checked from the second
  // clock of a reset on.
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_clocks <= reset_clocks + 1;
      if (reset_clocks >= 2 && {s_axis_tready, m_axis_tvalid, pready, irq} !== 4'b0) begin
        $error("gate: tready %b tvalid %b pready %b irq %b in reset, all low expected",
               s_axis_tready, m_axis_tvalid, pready, irq);
      end
    end else begin
      reset_clocks <= 0;
    end
  end

  // ==========================================================================
  // Release
  // ==========================================================================
  always @(posedge rst_n) begin
    releases++;
    if ($isunknown(control)) begin
      $error("gate: control outputs %b unknown as reset is released", control);
    end else begin
      $display("gate: reset release %0d, control outputs %b", releases, control);
    end
  end

endmodule
