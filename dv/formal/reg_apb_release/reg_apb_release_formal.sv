// ============================================================================
// reg_apb_release_formal.sv : reset synchronizer and APB4 transfer across the release
// ============================================================================

`default_nettype none

module reg_apb_release_formal (
    input wire        clk,
    input wire        rst_n,
    input wire        dp_rst_n,
    input wire        reg_soft_rst,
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
  // Reset pin, synchronizer and first clock
  // ==========================================================================
  // The registers take their resets from the synchronizer of the top, wired
  // as there, from a reset pin that the proof drives freely. The first
  // stage of the synchronizer is cut, so that the edge after a release of
  // the pin may capture it either way: it reads 0 while the pin is low and
  // at the edge that ends the cycle of the release, may read 0 or 1 after
  // that edge, and reads 1 from the next edge on. Both resets must
  // still leave reset at the same edge.
  wire f_pin;
  wire f_chip_rst_n;
  wire f_dp_rst_n;

  pcpm_rst_sync u_rst (
      .clk         (clk),
      .arst_n      (f_pin),
      .srst        (reg_soft_rst),
      .chip_rst_n_o(f_chip_rst_n),
      .dp_rst_n_o  (f_dp_rst_n)
  );

  reg f_first = 1'b1;
  reg f_run_d = 1'b0;
  reg f_pin_d = 1'b0;
  reg f_pin_dd = 1'b0;

  always @(posedge clk) begin
    f_first  <= 1'b0;
    f_run_d  <= rst_n;
    f_pin_d  <= f_pin;
    f_pin_dd <= f_pin_d;
  end

  always @(*) begin
    if (f_first) assume (!f_pin);
    assume (rst_n == f_chip_rst_n);
    assume (dp_rst_n == f_dp_rst_n);
    if (!f_pin || !f_pin_d) assume (!u_rst.sync_meta);
    if (f_pin && f_pin_d && f_pin_dd) assume (u_rst.sync_meta);
  end

  // The datapath leaves the chip reset at the same edge as the registers
  always @(*) begin
    if (!rst_n) assert (!dp_rst_n);
    if (rst_n && !f_run_d) assert (dp_rst_n);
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
