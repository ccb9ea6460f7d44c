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
    input logic        reg_commit_pend,
    input logic        reg_qm_cfg_wr,
    input logic        reg_pn_cfg_wr,
    input logic        reg_pn_clear,
    input logic        reg_pn_resync,
    input logic        reg_pn_snapshot,
    input logic        reg_cap_arm,
    input logic        reg_cap_trigger,
    input logic        reg_cap_stop,
    input logic        reg_cap_rd_req,
    input logic        reg_cap_rd_wait,
    input logic        cap_rd_valid
);

  `include "pcpm_regs.vh"

  wire cap_data_read = psel && !pwrite && paddr[11:2] == PCPM_A_CAP_DATA[11:2];
  wire mon_pulse = reg_qm_cfg_wr || reg_pn_cfg_wr || reg_pn_clear || reg_pn_resync || reg_cap_arm
      || reg_cap_trigger || reg_cap_stop;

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
  assert property ((psel && penable && !pready) |-> (!$past(
      rst_n
  ) || reg_cap_rd_req || reg_cap_rd_wait))
  else $error("pcpm_reg_chk: wait state outside the first clock after reset or a CAP_DATA read");

  // A served CAP_DATA read has exactly two wait states, a refused one none
  a_cap_read_on_cap_data :
  assert property (reg_cap_rd_req |-> (cap_data_read && penable && !pready))
  else $error("pcpm_reg_chk: capture read request outside a CAP_DATA access phase");

  a_cap_read_two_waits :
  assert property (reg_cap_rd_req |=> (!pready ##1 (pready && !pslverr)))
  else $error("pcpm_reg_chk: CAP_DATA read not answered in its third access cycle");

  a_cap_read_refused_at_once :
  assert property ((cap_data_read && !penable) |=> (reg_cap_rd_req || (pready && pslverr)))
  else $error("pcpm_reg_chk: CAP_DATA read neither served nor refused at once");

  a_cap_data_valid :
  assert property (reg_cap_rd_req |=> cap_rd_valid)
  else $error("pcpm_reg_chk: capture memory data not one cycle after the request");

  a_cap_data_requested :
  assert property (cap_rd_valid |-> $past(reg_cap_rd_req))
  else $error("pcpm_reg_chk: capture memory data without a request");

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

  a_snapshot_on_read :
  assert property (reg_pn_snapshot |-> (psel && !pwrite && !(penable && pready)))
  else $error("pcpm_reg_chk: PN snapshot outside the setup of a read");

  a_pulses_single :
  assert property (mon_pulse |=> !mon_pulse)
  else $error("pcpm_reg_chk: quality monitor or capture pulse longer than one clock");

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
    .reg_commit_pend   (reg_commit_pend),
    .reg_qm_cfg_wr     (reg_qm_cfg_wr),
    .reg_pn_cfg_wr     (reg_pn_cfg_wr),
    .reg_pn_clear      (reg_pn_clear),
    .reg_pn_resync     (reg_pn_resync),
    .reg_pn_snapshot   (reg_pn_snapshot),
    .reg_cap_arm       (reg_cap_arm),
    .reg_cap_trigger   (reg_cap_trigger),
    .reg_cap_stop      (reg_cap_stop),
    .reg_cap_rd_req    (reg_cap_rd_req),
    .reg_cap_rd_wait   (reg_cap_rd_wait),
    .cap_rd_valid      (cap_rd_valid)
);

// ============================================================================
// Cover points
// ============================================================================
module pcpm_reg_cov (
    input logic        clk,
    input logic        rst_n,
    input logic        dp_rst_n,
    input logic        reg_commit_pend,
    input logic        rsmp_sym_start,
    input logic        reg_acq_idle,
    input logic        reg_timer_expired,
    input logic [11:0] reg_irq_clear,
    input logic [11:0] reg_irq_event
);

  // Commit causes, each alone
  c_reg_commit_boundary :
  cover property (@(posedge clk) disable iff (!rst_n)
      reg_commit_pend && rsmp_sym_start && dp_rst_n && !reg_acq_idle && !reg_timer_expired);

  c_reg_commit_idle :
  cover property (@(posedge clk) disable iff (!rst_n)
      reg_commit_pend && reg_acq_idle && dp_rst_n && !rsmp_sym_start && !reg_timer_expired);

  c_reg_commit_reset :
  cover property (@(posedge clk) disable iff (!rst_n) reg_commit_pend && !dp_rst_n);

  c_reg_commit_timeout :
  cover property (@(posedge clk) disable iff (!rst_n)
      reg_commit_pend && reg_timer_expired && dp_rst_n && !reg_acq_idle && !rsmp_sym_start);

  c_reg_w1c_race :
  cover property (@(posedge clk) disable iff (!rst_n) |(reg_irq_clear & reg_irq_event));

endmodule

module pcpm_reg_cnt_cov (
    input logic       clk,
    input logic       rst_n,
    input logic [7:0] reg_cnt_event,
    input logic       reg_cnt_snapshot,
    input logic       reg_cnt_clear,
    input logic [7:0] live_full
);

  c_reg_cnt_saturated :
  cover property (@(posedge clk) disable iff (!rst_n)
      |(reg_cnt_event & live_full) && !reg_cnt_clear);

  c_reg_snapshot_race :
  cover property (@(posedge clk) disable iff (!rst_n) reg_cnt_snapshot && |reg_cnt_event);

endmodule

bind pcpm_reg pcpm_reg_cov u_pcpm_reg_cov (.*);

bind pcpm_reg_cnt pcpm_reg_cnt_cov u_cnt_cov (
    .clk             (clk),
    .rst_n           (rst_n),
    .reg_cnt_event   (reg_cnt_event),
    .reg_cnt_snapshot(reg_cnt_snapshot),
    .reg_cnt_clear   (reg_cnt_clear),
    .live_full       ({
      g_cnt[7].live_full,
      g_cnt[6].live_full,
      g_cnt[5].live_full,
      g_cnt[4].live_full,
      g_cnt[3].live_full,
      g_cnt[2].live_full,
      g_cnt[1].live_full,
      g_cnt[0].live_full
    })
);
