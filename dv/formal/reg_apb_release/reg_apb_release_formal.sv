// ============================================================================
// reg_apb_release_formal.sv : APB4 transfer across the chip reset release
// ============================================================================

`default_nettype none

module reg_apb_release_formal (
    input wire        clk,
    input wire        rst_n,
    input wire        dp_rst_n,
    input wire        psel,
    input wire        penable,
    input wire        pwrite,
    input wire [11:0] paddr,
    input wire [31:0] pwdata,
    input wire [ 3:0] pstrb,
    input wire        pready,
    input wire        pslverr
);

  `include "pcpm_defs.vh"
  `include "pcpm_regs.vh"

  localparam integer RELEASE_WAITS = 1;

  // ==========================================================================
  // Reset and first clock
  // ==========================================================================
  // The datapath leaves reset with the chip, as both synchronizers of the
  // top take the same reset pin.
  reg f_first = 1'b1;
  reg f_run_d = 1'b0;

  always @(posedge clk) begin
    f_first <= 1'b0;
    f_run_d <= rst_n;
  end

  always @(*) begin
    if (f_first) assume (!rst_n);
    if (!rst_n) assume (!dp_rst_n);
    if (rst_n && !f_run_d) assume (dp_rst_n);
  end

  // ==========================================================================
  // Requester
  // ==========================================================================
  reg        f_setup_d;
  reg        f_wait_d;
  reg [11:0] f_paddr_d;
  reg        f_pwrite_d;
  reg [31:0] f_pwdata_d;
  reg [ 3:0] f_pstrb_d;

  always @(posedge clk) begin
    f_setup_d  <= psel && !penable;
    f_wait_d   <= psel && penable && !pready;
    f_paddr_d  <= paddr;
    f_pwrite_d <= pwrite;
    f_pwdata_d <= pwdata;
    f_pstrb_d  <= pstrb;
  end

  always @(*) begin
    if (!f_first && (f_setup_d || f_wait_d)) begin
      assume (psel && penable);
      assume (paddr == f_paddr_d);
      assume (pwrite == f_pwrite_d);
      assume (pwdata == f_pwdata_d);
      assume (pstrb == f_pstrb_d);
    end
    if (!f_first && psel && penable) assume (f_setup_d || f_wait_d);
    if (f_first) assume (!(psel && penable));
  end

  // ==========================================================================
  // Transfer set up before the release
  // ==========================================================================
  // Such a transfer completes in the first clock after the release, and a
  // CAP_DATA read among them finds the datapath in reset in its setup phase
  // and is refused.
  reg       f_early;
  reg [2:0] f_waits;

  always @(posedge clk) begin
    if (psel && !penable) f_early <= !rst_n;
    if (!rst_n) f_waits <= 3'd0;
    else if (psel && penable && !pready) f_waits <= f_waits + 3'd1;
    else f_waits <= 3'd0;
  end

  wire f_cap_read;

  assign f_cap_read = !pwrite && paddr[11:2] == PCPM_A_CAP_DATA[11:2];

  always @(*) begin
    if (rst_n && psel && penable && f_early) begin
      assert (f_waits <= RELEASE_WAITS);
      if (pready && f_cap_read) assert (pslverr);
    end
  end

endmodule

bind pcpm_reg reg_apb_release_formal u_reg_apb_release_formal (.*);

`default_nettype wire
