// ============================================================================
// pcpm_rst_sync.v : chip reset synchronizer and datapath reset
// ============================================================================

`default_nettype none

module pcpm_rst_sync (
    input  wire clk,
    input  wire arst_n,
    input  wire srst,
    output wire chip_rst_n_o,
    output wire dp_rst_n_o
);

  // A synchronizer of two flops takes the asynchronous reset. Its first
  // stage is the only flop whose data input can change near a clock edge
  // (the release of arst_n), so such a release resolves once, and both
  // resets follow that one resolution.
  reg sync_meta;
  reg sync_chip;

  always @(posedge clk or negedge arst_n) begin
    if (!arst_n) begin
      sync_meta <= 1'b0;
      sync_chip <= 1'b0;
    end else begin
      sync_meta <= 1'b1;
      sync_chip <= sync_meta;
    end
  end

  assign chip_rst_n_o = sync_chip;

  // The datapath reset is a second flop behind the first stage, so it
  // leaves the chip reset at the same edge as chip_rst_n_o. srst is a flop
  // output in this clock domain: it asserts the datapath reset at the next
  // edge, and through srst_q the datapath leaves reset at the second edge
  // after srst falls.
  reg srst_q;
  reg sync_dp;

  always @(posedge clk or negedge arst_n) begin
    if (!arst_n) begin
      srst_q  <= 1'b0;
      sync_dp <= 1'b0;
    end else begin
      srst_q  <= srst;
      sync_dp <= sync_meta && !srst && !srst_q;
    end
  end

  assign dp_rst_n_o = sync_dp;

endmodule

`default_nettype wire
