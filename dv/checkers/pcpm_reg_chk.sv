// ============================================================================
// pcpm_reg_chk.sv : APB4 protocol and commit checks on pcpm_reg
// ============================================================================

module pcpm_reg_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        dp_rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr,
    input logic        irq,
    input logic        reg_commit,
    input logic        reg_commit_acq,
    input logic        reg_commit_frame,
    input logic        reg_commit_trellis,
    input logic        reg_acq_restart,
    input logic        reg_commit_pend
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Requester rules
  // ==========================================================================
  a_setup_then_access :
  assert property ((psel && !penable) |=> (psel && penable))
  else $error("pcpm_reg_chk: setup phase not followed by an access phase");

  a_access_after_setup :
  assert property ((psel && penable) |-> $past(psel && (!penable || !pready)))
  else $error("pcpm_reg_chk: access phase without a setup phase");

  a_request_stable :
  assert property ((psel && !(penable && pready)) |=> ($stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  )))
  else $error("pcpm_reg_chk: request changed before the transfer completed");

  a_enable_drops :
  assert property ((psel && penable && pready) |=> !penable)
  else $error("pcpm_reg_chk: penable held after the transfer completed");

  // ==========================================================================
  // Completer rules
  // ==========================================================================
  a_ready_known :
  assert property (!$isunknown({pready, pslverr, irq}))
  else $error("pcpm_reg_chk: pready, pslverr or irq unknown");

  a_ready_in_access :
  assert property (pready |-> (psel && penable))
  else $error("pcpm_reg_chk: pready outside an access phase");

  a_wait_only_at_release :
  assert property ((psel && penable && !pready) |-> !$past(rst_n))
  else $error("pcpm_reg_chk: wait state outside the first clock after reset");

  a_error_on_completion :
  assert property (pslverr |-> (psel && penable && pready))
  else $error("pcpm_reg_chk: pslverr outside a completing transfer");

  a_read_data_known :
  assert property ((psel && penable && pready && !pwrite) |-> !$isunknown(prdata))
  else $error("pcpm_reg_chk: unknown prdata on a completing read");

  a_error_reads_zero :
  assert property ((pready && pslverr && !pwrite) |-> (prdata == 32'd0))
  else $error("pcpm_reg_chk: erroneous read returned data");

  // ==========================================================================
  // Commit and control strobes
  // ==========================================================================
  a_commit_groups :
  assert property ((reg_commit_acq || reg_commit_frame || reg_commit_trellis) |-> reg_commit)
  else $error("pcpm_reg_chk: group commit strobe without reg_commit");

  a_commit_single :
  assert property (reg_commit |=> !reg_commit)
  else $error("pcpm_reg_chk: commit strobe longer than one clock");

  a_restart_single :
  assert property (reg_acq_restart |=> !reg_acq_restart)
  else $error("pcpm_reg_chk: restart pulse longer than one clock");

  a_commit_in_reset :
  assert property ((reg_commit_pend && !dp_rst_n) |=> !reg_commit_pend)
  else $error("pcpm_reg_chk: commit held pending in datapath reset");

endmodule

bind pcpm_reg pcpm_reg_chk u_pcpm_reg_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .dp_rst_n          (dp_rst_n),
    .psel              (psel),
    .penable           (penable),
    .pwrite            (pwrite),
    .paddr             (paddr),
    .pwdata            (pwdata),
    .pstrb             (pstrb),
    .prdata            (prdata),
    .pready            (pready),
    .pslverr           (pslverr),
    .irq               (irq),
    .reg_commit        (reg_commit),
    .reg_commit_acq    (reg_commit_acq),
    .reg_commit_frame  (reg_commit_frame),
    .reg_commit_trellis(reg_commit_trellis),
    .reg_acq_restart   (reg_acq_restart),
    .reg_commit_pend   (reg_commit_pend)
);
