// ============================================================================
// pcpm_top_chk.sv : top-level output and reset checks
// ============================================================================

`timescale 1ns / 1ps

module pcpm_top_chk #(
    parameter int READY_GAP = 3   // clocks of low tready after each sample
) (
    input logic        clk,
    input logic        rst_n,
    input logic        s_axis_tvalid,
    input logic        s_axis_tready,
    input logic        m_axis_tvalid,
    input logic        m_axis_tready,
    input logic [7:0]  m_axis_tdata,
    input logic        m_axis_tuser,
    input logic        m_axis_tlast,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr,
    input logic        irq
);

  int unsigned error_count;

  // ==========================================================================
  // Unknown outputs
  // ==========================================================================
  a_outputs_known: assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({s_axis_tready, m_axis_tvalid, pready, irq}))
    else begin
      error_count++;
      $error("top: control output unknown out of reset (tready %b tvalid %b pready %b irq %b)",
             s_axis_tready, m_axis_tvalid, pready, irq);
    end

  a_stream_known: assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid |-> !$isunknown({m_axis_tdata, m_axis_tuser, m_axis_tlast}))
    else begin
      error_count++;
      $error("top: byte output unknown while m_axis_tvalid is high");
    end

  // Every output port is known in every clock out of reset, whatever the
  // handshake, so no unknown value can leave the block unseen.
  a_every_output_known: assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({s_axis_tready, m_axis_tvalid, m_axis_tdata, m_axis_tuser, m_axis_tlast,
                   prdata, pready, pslverr, irq}))
    else begin
      error_count++;
      $error("top: output unknown (tready %b tvalid %b tdata %h tuser %b tlast %b prdata %h pready %b pslverr %b irq %b)",
             s_axis_tready, m_axis_tvalid, m_axis_tdata, m_axis_tuser, m_axis_tlast,
             prdata, pready, pslverr, irq);
    end

  a_read_known: assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && pready && !pwrite |-> !$isunknown({prdata, pslverr}))
    else begin
      error_count++;
      $error("top: read response unknown");
    end

  // ==========================================================================
  // Reset
  // ==========================================================================
  a_ready_low_in_reset: assert property (@(posedge clk) !rst_n |-> s_axis_tready === 1'b0)
    else begin
      error_count++;
      $error("top: s_axis_tready not low while rst_n is low");
    end

  // ==========================================================================
  // Input pacing
  // ==========================================================================
  a_ready_pacing: assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_tvalid && s_axis_tready |=> !s_axis_tready [*READY_GAP])
    else begin
      error_count++;
      $error("top: s_axis_tready high within %0d clocks of an accepted sample", READY_GAP);
    end

endmodule
