// ============================================================================
// pcpm_fs_chk.sv : frame output handshake and FIFO checker
// ============================================================================

`timescale 1ns / 1ps

module pcpm_fs_chk (
    input logic       clk,
    input logic       chip_rst_n,
    input logic       rst_n,
    input logic       vit_sym_valid,
    input logic       m_axis_tvalid,
    input logic       m_axis_tready,
    input logic [7:0] m_axis_tdata,
    input logic       m_axis_tuser,
    input logic       m_axis_tlast,
    input logic [8:0] fifo_count,
    input logic       fifo_open,
    input logic       fifo_hold_last,
    input logic       fifo_write,
    input logic       pack_valid_s8,
    input logic       frame_start_s7,
    input logic       pack_open,
    input logic       fs_ev_frame_done,
    input logic       fs_ev_trunc_frame
);

  localparam int DEPTH = 256;

  int unsigned       error_count;

  wire         [9:0] payload = {m_axis_tuser, m_axis_tlast, m_axis_tdata};
  wire               xfer = m_axis_tvalid && m_axis_tready;

  // ==========================================================================
  // AXI4-Stream output
  // ==========================================================================
  a_valid_held :
  assert property (@(posedge clk) disable iff (!chip_rst_n) m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid)
  else begin
    error_count++;
    $error("pcpm_fs_chk: tvalid fell without a transfer");
  end

  a_payload_held :
  assert property (@(posedge clk) disable iff (!chip_rst_n) m_axis_tvalid && !m_axis_tready |=> $stable(
      payload
  ))
  else begin
    error_count++;
    $error("pcpm_fs_chk: tdata, tuser or tlast changed while stalled");
  end

  a_valid_known :
  assert property (@(posedge clk) disable iff (!chip_rst_n) !$isunknown(m_axis_tvalid))
  else begin
    error_count++;
    $error("pcpm_fs_chk: tvalid unknown");
  end

  a_payload_known :
  assert property (@(posedge clk) disable iff (!chip_rst_n) m_axis_tvalid |-> !$isunknown(payload))
  else begin
    error_count++;
    $error("pcpm_fs_chk: payload unknown while tvalid is high");
  end

  a_idle_in_reset :
  assert property (@(posedge clk) !chip_rst_n |-> m_axis_tvalid === 1'b0)
  else begin
    error_count++;
    $error("pcpm_fs_chk: tvalid high during the chip reset");
  end

  // ==========================================================================
  // Packet structure
  // ==========================================================================
  // tuser may only open a packet and every other byte must continue one
  logic in_packet;

  always_ff @(posedge clk or negedge chip_rst_n) begin
    if (!chip_rst_n) begin
      in_packet <= 1'b0;
    end else if (xfer) begin
      in_packet <= !m_axis_tlast;
    end
  end

  a_user_opens :
  assert property (@(posedge clk) disable iff (!chip_rst_n) xfer |-> (m_axis_tuser == !in_packet))
  else begin
    error_count++;
    $error("pcpm_fs_chk: tuser %0b with a packet %s", m_axis_tuser, in_packet ? "open" : "closed");
  end

  // ==========================================================================
  // FIFO
  // ==========================================================================
  a_count_bound :
  assert property (@(posedge clk) disable iff (!chip_rst_n) fifo_count <= DEPTH)
  else begin
    error_count++;
    $error("pcpm_fs_chk: FIFO count %0d above its depth", fifo_count);
  end

  a_held_has_room :
  assert property (@(posedge clk) disable iff (!chip_rst_n) fifo_open |-> fifo_count < DEPTH)
  else begin
    error_count++;
    $error("pcpm_fs_chk: a byte is held with no room left for it");
  end

  a_write_has_room :
  assert property (@(posedge clk) disable iff (!chip_rst_n) fifo_write |-> fifo_count < DEPTH)
  else begin
    error_count++;
    $error("pcpm_fs_chk: write to a full FIFO");
  end

  a_flush_alone :
  assert property (@(posedge clk) disable iff (!chip_rst_n) fifo_open && fifo_hold_last |-> !pack_valid_s8)
  else begin
    error_count++;
    $error("pcpm_fs_chk: a byte arrived while the last byte was flushed");
  end

  a_one_outcome :
  assert property (@(posedge clk) disable iff (!chip_rst_n) !(fs_ev_frame_done && fs_ev_trunc_frame))
  else begin
    error_count++;
    $error("pcpm_fs_chk: a frame was both completed and truncated");
  end

  // ==========================================================================
  // Input rules and frame spacing
  // ==========================================================================
  a_symbol_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) vit_sym_valid |=> !vit_sym_valid)
  else begin
    error_count++;
    $error("pcpm_fs_chk: symbols on adjacent clocks");
  end

  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) frame_start_s7 |-> !pack_open)
  else begin
    error_count++;
    $error("pcpm_fs_chk: frame start while the packer holds a frame");
  end

endmodule

bind pcpm_fs pcpm_fs_chk u_fs_chk (
    .clk              (clk),
    .chip_rst_n       (chip_rst_n),
    .rst_n            (rst_n),
    .vit_sym_valid    (vit_sym_valid),
    .m_axis_tvalid    (m_axis_tvalid),
    .m_axis_tready    (m_axis_tready),
    .m_axis_tdata     (m_axis_tdata),
    .m_axis_tuser     (m_axis_tuser),
    .m_axis_tlast     (m_axis_tlast),
    .fifo_count       (u_fifo.fifo_count),
    .fifo_open        (u_fifo.fifo_open),
    .fifo_hold_last   (u_fifo.fifo_hold_last),
    .fifo_write       (u_fifo.fifo_write),
    .pack_valid_s8    (pack_valid_s8),
    .frame_start_s7   (frame_start_s7),
    .pack_open        (u_pack.pack_open),
    .fs_ev_frame_done (fs_ev_frame_done),
    .fs_ev_trunc_frame(fs_ev_trunc_frame)
);
