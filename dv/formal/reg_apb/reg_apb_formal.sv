// ============================================================================
// reg_apb_formal.sv : APB4 response and W1C race proof
// ============================================================================

`default_nettype none

module reg_apb_formal (
    input wire        clk,
    input wire        rst_n,
    input wire        dp_rst_n,
    input wire        psel,
    input wire        penable,
    input wire        pwrite,
    input wire [11:0] paddr,
    input wire [31:0] pwdata,
    input wire [ 3:0] pstrb,
    input wire [31:0] prdata,
    input wire        pready,
    input wire        pslverr,
    input wire        sync_ev_lock,
    input wire        sync_ev_lost,
    input wire        fs_ev_frame_lock,
    input wire        fs_ev_frame_loss,
    input wire        fs_ev_overflow,
    input wire        in_ev_impulse,
    input wire        mf_ev_overrun,
    input wire        qm_ev_pn_sync,
    input wire        qm_ev_pn_loss,
    input wire        cap_ev_done,
    input wire        qm_ev_ebn0,
    input wire        reg_commit_load,
    input wire [11:0] reg_irq_status
);

  `include "pcpm_defs.vh"
  `include "pcpm_regs.vh"

  localparam integer CAP_WAITS = 2;
  localparam integer RELEASE_WAITS = 1;

  // ==========================================================================
  // Reset and first clock
  // ==========================================================================
  reg f_first = 1'b1;

  always @(posedge clk) f_first <= 1'b0;

  always @(*) begin
    if (f_first) assume (!rst_n);
    if (!rst_n) assume (!dp_rst_n);
  end

  // ==========================================================================
  // Requester
  // ==========================================================================
  // A setup phase is followed by an access phase that holds the request
  // until pready, and penable drops after the completion.
  wire f_setup;
  wire f_access;
  wire f_done;

  assign f_setup  = psel && !penable;
  assign f_access = psel && penable;
  assign f_done   = f_access && pready;

  reg        f_setup_d;
  reg        f_wait_d;
  reg        f_done_d;
  reg        f_run_d;
  reg [11:0] f_paddr_d;
  reg        f_pwrite_d;
  reg [31:0] f_pwdata_d;
  reg [ 3:0] f_pstrb_d;

  always @(posedge clk) begin
    f_setup_d  <= f_setup;
    f_wait_d   <= f_access && !pready;
    f_done_d   <= f_done;
    f_run_d    <= rst_n;
    f_paddr_d  <= paddr;
    f_pwrite_d <= pwrite;
    f_pwdata_d <= pwdata;
    f_pstrb_d  <= pstrb;
  end

  always @(*) begin
    if (!f_first && (f_setup_d || f_wait_d)) begin
      assume (f_access);
      assume (paddr == f_paddr_d);
      assume (pwrite == f_pwrite_d);
      assume (pwdata == f_pwdata_d);
      assume (pstrb == f_pstrb_d);
    end
    if (!f_first && f_access) assume (f_setup_d || f_wait_d);
    if (f_first) assume (!f_access);
  end

  // ==========================================================================
  // Response
  // ==========================================================================
  // A transfer whose setup phase and the cycles since were all out of
  // reset has no wait state, but for a served CAP_DATA read, which has
  // exactly two.
  reg       f_setup_run;
  reg [2:0] f_waits;

  always @(posedge clk) begin
    if (f_setup) f_setup_run <= rst_n;
    else if (!rst_n) f_setup_run <= 1'b0;
    if (!rst_n) f_waits <= 3'd0;
    else if (f_access && !pready) f_waits <= f_waits + 3'd1;
    else f_waits <= 3'd0;
  end

  wire f_cap_read;

  assign f_cap_read = !pwrite && paddr[11:2] == PCPM_A_CAP_DATA[11:2];

  always @(*) begin
    if (!rst_n) assert (!pready && !pslverr && prdata == 32'd0);
    if (pready) assert (f_access);
    if (pslverr) assert (pready);
    if (!pready) assert (!pslverr && prdata == 32'd0);
    if (pready && pslverr && !pwrite) assert (prdata == 32'd0);
    if (rst_n && f_setup_run && !f_cap_read) assert (!(f_access && !pready));
    if (rst_n && f_setup_run) assert (f_waits <= CAP_WAITS);
    if (rst_n && f_setup_run && pready && f_cap_read) begin
      assert (pslverr ? f_waits == 3'd0 : f_waits == CAP_WAITS);
    end
    if (rst_n) assert (f_waits <= CAP_WAITS + RELEASE_WAITS);
  end

  // ==========================================================================
  // IRQ_STATUS
  // ==========================================================================
  // A W1C write completes in cycle A and takes effect at its end. An event
  // of the same cycle wins.
  wire [PCPM_NUM_IRQ-1:0] f_event;
  wire [PCPM_NUM_IRQ-1:0] f_clear;
  wire [            31:0] f_mask;
  reg  [PCPM_NUM_IRQ-1:0] f_event_d;
  reg  [PCPM_NUM_IRQ-1:0] f_clear_d;
  reg  [PCPM_NUM_IRQ-1:0] f_status_d;

  assign f_event[PCPM_IRQ_LOCK] = sync_ev_lock;
  assign f_event[PCPM_IRQ_LOST] = sync_ev_lost;
  assign f_event[PCPM_IRQ_FRAME_LOCK] = fs_ev_frame_lock;
  assign f_event[PCPM_IRQ_FRAME_LOSS] = fs_ev_frame_loss;
  assign f_event[PCPM_IRQ_OVERFLOW] = fs_ev_overflow;
  assign f_event[PCPM_IRQ_IMPULSE] = in_ev_impulse;
  assign f_event[PCPM_IRQ_MF_OVERRUN] = mf_ev_overrun;
  assign f_event[PCPM_IRQ_COMMIT_DONE] = reg_commit_load;
  assign f_event[PCPM_IRQ_PN_SYNC] = qm_ev_pn_sync;
  assign f_event[PCPM_IRQ_PN_LOSS] = qm_ev_pn_loss;
  assign f_event[PCPM_IRQ_CAP_DONE] = cap_ev_done;
  assign f_event[PCPM_IRQ_EBN0] = qm_ev_ebn0;

  assign f_mask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
  assign f_clear = (f_done && pwrite && paddr[11:2] == PCPM_A_IRQ_STATUS[11:2])
      ? pwdata[PCPM_NUM_IRQ-1:0] & f_mask[PCPM_NUM_IRQ-1:0] : {PCPM_NUM_IRQ{1'b0}};

  always @(posedge clk) begin
    f_event_d  <= f_event;
    f_clear_d  <= f_clear;
    f_status_d <= reg_irq_status;
  end

  always @(*) begin
    if (!f_first && f_run_d && rst_n) begin
      assert ((f_event_d & ~reg_irq_status) == {PCPM_NUM_IRQ{1'b0}});
      assert (reg_irq_status == ((f_status_d & ~f_clear_d) | f_event_d));
    end
  end

endmodule

bind pcpm_reg reg_apb_formal u_reg_apb_formal (.*);

`default_nettype wire
