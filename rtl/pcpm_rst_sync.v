// ============================================================================
// pcpm_rst_sync.v : reset synchronizer, asynchronous assert
// ============================================================================

`default_nettype none

module pcpm_rst_sync #(
    parameter integer STAGES = 2
) (
    input  wire clk,
    input  wire arst_n,
    input  wire srst,
    output wire rst_n_o
);

  reg [STAGES-1:0] sync_chain;

  // srst is a flop output in this clock domain, so it may assert the
  // chain synchronously without its own synchronizer
  always @(posedge clk or negedge arst_n) begin
    if (!arst_n) begin
      sync_chain <= {STAGES{1'b0}};
    end else if (srst) begin
      sync_chain <= {STAGES{1'b0}};
    end else begin
      sync_chain <= {sync_chain[STAGES-2:0], 1'b1};
    end
  end

  assign rst_n_o = sync_chain[STAGES-1];

endmodule

`default_nettype wire
