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

// ============================================================================
// Chip and datapath reset
// ============================================================================
// The datapath reset is asserted with the chip reset and leaves it at the
// same edge (the simulation twin of the reg_apb_release proof). A failure
// ends the run.
module pcpm_rst_chk (
    input logic clk,
    input logic chip_rst_n,
    input logic dp_rst_n
);

  a_dp_in_chip_reset: assert property (@(posedge clk) !chip_rst_n |-> !dp_rst_n)
    else $fatal(1, "top: datapath out of reset while the chip reset holds");

  a_dp_release_with_chip: assert property (@(posedge clk) $rose(chip_rst_n) |-> dp_rst_n)
    else $fatal(1, "top: datapath reset released after the chip reset");

endmodule

// ============================================================================
// Symbols into the trellis
// ============================================================================
// The path-metric bound of the trellis is tightest while its symbols
// alternate in parity, so every symbol that the resampler frames must reach
// it. The matched filter numbers its symbols in order and skips a number
// only after a lost symbol. The slips of the acquisition controller break
// one symbol each on purpose. A commit of the acquisition settings flushes
// the resampler and restarts the trellis, and a symbol already on its way
// out of the matched filter is still sent after it, so the numbering may
// skip once there. A skip is therefore let through in the two symbols after
// a slip or a commit and counted apart.
module pcpm_top_symbol_chk #(
    parameter int SYMID_W = 8
) (
    input logic               clk,
    input logic               rst_n,
    input logic               mf_valid,
    input logic               mf_last,
    input logic [SYMID_W-1:0] mf_sym_id,
    input logic               mf_ev_overrun,
    input logic               reg_commit_acq,
    input logic               sync_slip
);

  int unsigned        error_count;
  int unsigned        slip_skips;
  logic               seen;
  logic [SYMID_W-1:0] last_id;
  logic [        1:0] since_slip;

  wire                symbol_end = mf_valid && mf_last;
  wire  [SYMID_W-1:0] next_id = last_id + SYMID_W'(1);
  wire                skipped = seen && mf_sym_id != next_id;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen       <= 1'b0;
      last_id    <= '0;
      since_slip <= 2'd3;
      slip_skips <= 0;
    end else begin
      if (reg_commit_acq) begin
        seen <= 1'b0;
      end else if (symbol_end) begin
        seen    <= 1'b1;
        last_id <= mf_sym_id;
      end
      if (sync_slip || reg_commit_acq) since_slip <= 2'd0;
      else if (symbol_end && since_slip != 2'd3) since_slip <= since_slip + 2'd1;
      if (symbol_end && skipped && since_slip < 2'd2) slip_skips <= slip_skips + 1;
    end
  end

  a_no_symbol_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      symbol_end && since_slip >= 2'd2 |-> !skipped)
  else begin
    error_count++;
    $error("top: symbol dropped before the trellis, number %0d after %0d", $sampled(mf_sym_id),
           $sampled(last_id));
  end

  a_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) !mf_ev_overrun)
  else begin
    error_count++;
    $error("top: matched-filter input buffer overrun, a symbol is lost");
  end

  c_slip_skip :
  cover property (@(posedge clk) disable iff (!rst_n) symbol_end && skipped && since_slip < 2'd2);

endmodule

`ifndef PCPM_GATE
bind pcpm_top pcpm_top_symbol_chk u_symbol_chk (
    .clk           (clk),
    .rst_n         (dp_rst_n),
    .mf_valid      (mf_valid),
    .mf_last       (mf_last),
    .mf_sym_id     (mf_sym_id),
    .mf_ev_overrun (mf_ev_overrun),
    .reg_commit_acq(reg_commit_acq),
    .sync_slip     (sync_slip)
);
`endif
