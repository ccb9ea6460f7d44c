// ============================================================================
// pcpm_ram_sp.v : one-port RAM wrapper, flops or macro
// ============================================================================

`default_nettype none

module pcpm_ram_sp #(
    parameter integer DEPTH = 256,
    parameter integer WIDTH = 32,
    parameter integer AW    = $clog2(DEPTH)
) (
    input  wire             clk,
    input  wire             ce,
    input  wire             we,
    input  wire [   AW-1:0] addr,
    input  wire [WIDTH-1:0] wdata,
    output wire [WIDTH-1:0] rdata
);

  localparam integer BITS = DEPTH * WIDTH;
  localparam integer FLOP_LIMIT = 4096;

  generate
    if (BITS <= FLOP_LIMIT) begin : g_flops

      // ----------------------------------------------------------------------
      // Flop array
      // ----------------------------------------------------------------------
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (ce) begin
          if (we) begin
            mem[addr] <= wdata;
          end else begin
            rdata_q <= mem[addr];
          end
        end
      end

      assign rdata = rdata_q;

    end else if (DEPTH == 256 && WIDTH == 32) begin : g_macro_256x32

      // ----------------------------------------------------------------------
      // ASAP7 macro
      // ----------------------------------------------------------------------
      fakeram7_256x32 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr[7:0]),
          .wd_in  (wdata),
          .rd_out (rdata)
      );

    end else if (DEPTH == 2048 && WIDTH == 39) begin : g_macro_2048x39

      fakeram7_2048x39 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr[10:0]),
          .wd_in  (wdata),
          .rd_out (rdata)
      );

    end else begin : g_unsupported

      // An array above the flop limit needs a macro mapping of its own
      initial begin
        $error("pcpm_ram_sp: no macro for %0d x %0d", DEPTH, WIDTH);
      end

      assign rdata = {WIDTH{1'b0}};

    end
  endgenerate

endmodule

`default_nettype wire
