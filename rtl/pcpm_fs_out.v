// ============================================================================
// pcpm_fs_out.v : AXI4-Stream byte output register
// ============================================================================

`default_nettype none

module pcpm_fs_out (
    input  wire       clk,
    input  wire       chip_rst_n,
    input  wire       fifo_ready,
    input  wire [9:0] fifo_head,
    output wire       out_pop,
    output wire       out_transfer,
    output reg        m_axis_tvalid,
    input  wire       m_axis_tready,
    output reg  [7:0] m_axis_tdata,
    output reg        m_axis_tuser,
    output reg        m_axis_tlast
);

  `include "pcpm_defs.vh"

  // ==========================================================================
  // Output register
  // ==========================================================================
  localparam integer BIT_LAST = 8;
  localparam integer BIT_FIRST = 9;

  assign out_transfer = m_axis_tvalid && m_axis_tready;
  assign out_pop = fifo_ready && (!m_axis_tvalid || m_axis_tready);

  always @(posedge clk or negedge chip_rst_n) begin
    if (!chip_rst_n) begin
      m_axis_tvalid <= 1'b0;
      m_axis_tdata  <= 8'd0;
      m_axis_tuser  <= 1'b0;
      m_axis_tlast  <= 1'b0;
    end else if (out_pop) begin
      m_axis_tvalid <= 1'b1;
      m_axis_tdata  <= fifo_head[7:0];
      m_axis_tuser  <= fifo_head[BIT_FIRST];
      m_axis_tlast  <= fifo_head[BIT_LAST];
    end else if (out_transfer) begin
      m_axis_tvalid <= 1'b0;
    end
  end

endmodule

`default_nettype wire
