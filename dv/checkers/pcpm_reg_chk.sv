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
    input logic        cap_rd_valid,
    input logic [11:0] reg_irq_status,
    input logic [11:0] reg_irq_event,
    input logic        reg_commit_load,
    input logic [31:0] reg_commit_timeout,
    input logic        rsmp_sym_start,
    input logic [ 2:0] sync_state,
    input logic [161:0] active_copies,
    input logic [161:0] shadow_copies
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

  // ==========================================================================
  // Response, W1C race and commit, twins of the register proofs
  // ==========================================================================
  wire        apb_done = psel && penable && pready;
  wire [31:0] strobe_mask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
  wire [11:0] irq_clear = (apb_done && pwrite && paddr[11:2] == PCPM_A_IRQ_STATUS[11:2])
      ? pwdata[11:0] & strobe_mask[11:0] : 12'd0;
  wire        commit_arm = apb_done && pwrite && paddr[11:2] == PCPM_A_COMMIT[11:2]
      && pstrb[0] && pwdata[0];

  // Checked from the second clock of a reset, because a random start state
  // with rst_n low from time zero sees no reset edge and the response flops
  // take their reset value only at the first clock.
  a_response_in_reset :
  assert property (disable iff (1'b0) !rst_n ##1 !rst_n |-> !pready && !pslverr && prdata == 32'd0)
  else $error("pcpm_reg_chk: APB response during the chip reset");

  a_response_low :
  assert property (!pready |-> !pslverr && prdata == 32'd0)
  else $error("pcpm_reg_chk: pslverr or prdata without pready");

  a_wait_bound :
  assert property ((rst_n && psel && penable && !pready) [* 3] |=> pready || !(psel && penable))
  else $error("pcpm_reg_chk: more than three wait states");

  // A transfer set up in the chip reset completes in the first clock after
  // the release, and a CAP_DATA read among them is refused. The sampled
  // rst_n keeps the release clock itself, which still samples the reset,
  // out of the count.
  logic set_up_in_reset;

  always_ff @(posedge clk) begin
    if (psel && !penable) set_up_in_reset <= !rst_n;
  end

  a_release_one_wait :
  assert property (rst_n && psel && penable && !pready && set_up_in_reset |=>
      pready || !(psel && penable))
  else $error("pcpm_reg_chk: transfer set up in the chip reset waits more than one clock");

  a_early_cap_read_refused :
  assert property (rst_n && psel && penable && pready && set_up_in_reset && cap_data_read
      |-> pslverr)
  else $error("pcpm_reg_chk: CAP_DATA read set up in the chip reset was served");

  a_irq_status_next :
  assert property (rst_n |=> reg_irq_status == (($past(reg_irq_status) & ~$past(irq_clear))
      | $past(reg_irq_event)))
  else $error("pcpm_reg_chk: IRQ_STATUS does not follow its events and W1C writes");

  a_w1c_event_wins :
  assert property ((irq_clear & reg_irq_event) != 12'd0 |=>
      (reg_irq_status & $past(irq_clear & reg_irq_event)) == $past(irq_clear & reg_irq_event))
  else $error("pcpm_reg_chk: a W1C write cleared a bit set by an event of the same cycle");

  localparam logic [2:0] ACQ_IDLE = 3'd0;

  // Commit model: armed in cycle A, the timeout N (0 acts as 1) expires in
  // cycle A+N, age counted from A+1
  logic        model_pend;
  logic [31:0] model_limit;
  logic [31:0] model_age;
  wire         model_boundary = rsmp_sym_start || !dp_rst_n || sync_state == ACQ_IDLE
      || model_age >= model_limit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_pend  <= 1'b0;
      model_limit <= 32'd1;
      model_age   <= 32'd0;
    end else if (model_pend && model_boundary) begin
      model_pend <= 1'b0;
    end else if (model_pend) begin
      model_age <= model_age + 32'd1;
    end else if (commit_arm) begin
      model_pend  <= 1'b1;
      model_limit <= (reg_commit_timeout == 32'd0) ? 32'd1 : reg_commit_timeout;
      model_age   <= 32'd1;
    end
  end

  a_commit_at_boundary :
  assert property (reg_commit_load == (model_pend && model_boundary))
  else $error("pcpm_reg_chk: commit load %0b where the first boundary gives %0b", reg_commit_load,
              model_pend && model_boundary);

  a_commit_pending :
  assert property (reg_commit_pend == model_pend)
  else $error("pcpm_reg_chk: commit pending flag %0b, expected %0b", reg_commit_pend, model_pend);

  a_active_held :
  assert property (!reg_commit && $past(rst_n) |-> $stable(active_copies))
  else $error("pcpm_reg_chk: an active copy changed without a commit");

  a_active_loaded :
  assert property (reg_commit && $past(rst_n) |-> active_copies == $past(shadow_copies))
  else $error("pcpm_reg_chk: the commit did not load every active copy from its shadow");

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
    .cap_rd_valid      (cap_rd_valid),
    .reg_irq_status    (reg_irq_status),
    .reg_irq_event     (reg_irq_event),
    .reg_commit_load   (reg_commit_load),
    .reg_commit_timeout(reg_commit_timeout),
    .rsmp_sym_start    (rsmp_sym_start),
    .sync_state        (sync_state),
    .active_copies     ({
      reg_cic_factor,
      reg_hb_mode,
      reg_farrow_step,
      reg_index_pair,
      reg_bit_map,
      reg_sync_pattern,
      reg_sync_len,
      reg_sync_tol,
      reg_check_count,
      reg_flywheel,
      reg_frame_len,
      reg_tb_depth,
      reg_tent_depth
    }),
    .shadow_copies     ({
      u_cfg.eff_cic_factor,
      u_cfg.eff_hb_mode,
      u_cfg.shadow_step,
      u_cfg.eff_index_pair,
      u_cfg.shadow_bit_map[7:0],
      u_cfg.shadow_pat_hi,
      u_cfg.shadow_pat_lo,
      u_cfg.eff_sync_len,
      u_cfg.shadow_sync_cfg[13:8],
      u_cfg.shadow_sync_cfg[19:16],
      u_cfg.shadow_sync_cfg[27:24],
      u_cfg.eff_frame_len,
      u_cfg.eff_tb_depth,
      u_cfg.eff_tent_depth
    })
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
