// ============================================================================
// fakeram7_2048x39.v : simulation model of the ASAP7 2048 x 39 macro
// ============================================================================

`default_nettype none

module fakeram7_2048x39 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [10:0] addr_in,
    input  wire [38:0] wd_in,
    output reg  [38:0] rd_out
);

  reg [38:0] mem[0:2047];

  // Power-up contents are arbitrary in silicon, so the model starts from a
  // fixed pseudo-random fill instead of unknown values
  integer word;
  integer fill;
  initial begin
    fill = 32'h1357_9BDF;
    for (word = 0; word < 2048; word = word + 1) begin
      fill      = fill * 1103515245 + 12345;
      mem[word] = {fill[6:0], fill};
    end
  end

  // Read data is undefined after a write, as for the macro
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_out       <= {39{1'bx}};
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule

`default_nettype wire
