// ============================================================================
// pcpm_qm_chk.sv : quality monitor counters, snapshot and outputs checker
// ============================================================================

`timescale 1ns / 1ps

module pcpm_qm_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        vit_sym_valid,
    input logic        reg_pn_clear,
    input logic        reg_pn_snapshot,
    input logic [47:0] pn_bits,
    input logic [47:0] pn_errs,
    input logic [31:0] pn_losses,
    input logic [15:0] ebn0_count,
    input logic [15:0] ebn0_last_count,
    input logic [15:0] qm_ebn0,
    input logic        qm_ebn0_valid,
    input logic        qm_ev_ebn0,
    input logic        qm_pn_sync,
    input logic        qm_ev_pn_sync,
    input logic        qm_ev_pn_loss,
    input logic [31:0] qm_pn_bits_live,
    input logic [47:0] qm_pn_bits_snap,
    input logic [47:0] qm_pn_errs_snap,
    input logic [31:0] qm_pn_loss_snap,
    input logic [ 2:0] sync_state,
    input logic        reg_commit,
    input logic        reg_qm_cfg_wr,
    input logic [ 4:0] reg_pn_len,
    input logic        reg_pn_invert,
    input logic        reg_pn_enable,
    input logic        reg_pn_resync,
    input logic        pn_step,
    input logic        pn_lose,
    input logic [15:0] pn_win_errs_next,
    input logic [15:0] pn_threshold
);

  localparam logic [2:0] TRACK = 3'd5;

  int unsigned error_count;

  // Set by a testbench while it forces a counter to a value near the top
  bit          counter_forced = 1'b0;

  // ==========================================================================
  // Counters
  // ==========================================================================
  a_bits_step :
  assert property (@(posedge clk) disable iff (!rst_n || counter_forced) !reg_pn_clear |=>
      pn_bits >= $past(
      pn_bits
  ) && pn_bits - $past(
      pn_bits
  ) <= 48'd1)
  else begin
    error_count++;
    $error("pcpm_qm_chk: bit counter fell, wrapped or jumped");
  end

  a_errs_step :
  assert property (@(posedge clk) disable iff (!rst_n || counter_forced) !reg_pn_clear |=>
      pn_errs >= $past(
      pn_errs
  ) && pn_errs - $past(
      pn_errs
  ) <= 48'd1)
  else begin
    error_count++;
    $error("pcpm_qm_chk: error counter fell, wrapped or jumped");
  end

  a_losses_step :
  assert property (@(posedge clk) disable iff (!rst_n || counter_forced) !reg_pn_clear |=>
      pn_losses >= $past(
      pn_losses
  ) && pn_losses - $past(
      pn_losses
  ) <= 32'd1)
  else begin
    error_count++;
    $error("pcpm_qm_chk: sync-loss counter fell, wrapped or jumped");
  end

  a_saturate :
  assert property (@(posedge clk) disable iff (!rst_n) !reg_pn_clear && (&pn_bits) |=> (&pn_bits))
  else begin
    error_count++;
    $error("pcpm_qm_chk: bit counter left all ones");
  end

  a_clear :
  assert property (@(posedge clk) disable iff (!rst_n) reg_pn_clear |=>
      pn_bits <= 48'd1 && pn_errs <= 48'd1 && pn_losses <= 32'd1)
  else begin
    error_count++;
    $error("pcpm_qm_chk: counters not cleared");
  end

  a_errs_within_bits :
  assert property (@(posedge clk) disable iff (!rst_n) pn_errs <= pn_bits)
  else begin
    error_count++;
    $error("pcpm_qm_chk: more errors than bits");
  end

  a_live_word :
  assert property (@(posedge clk) disable iff (!rst_n) qm_pn_bits_live == pn_bits[31:0])
  else begin
    error_count++;
    $error("pcpm_qm_chk: live word is not the live counter");
  end

  // ==========================================================================
  // Snapshot
  // ==========================================================================
  a_snapshot_copy :
  assert property (@(posedge clk) disable iff (!rst_n) reg_pn_snapshot |=> qm_pn_bits_snap == $past(
      pn_bits
  ) && qm_pn_errs_snap == $past(
      pn_errs
  ) && qm_pn_loss_snap == $past(
      pn_losses
  ))
  else begin
    error_count++;
    $error("pcpm_qm_chk: snapshot differs from the live counters of its cycle");
  end

  a_snapshot_held :
  assert property (@(posedge clk) disable iff (!rst_n) !reg_pn_snapshot |=> $stable(
      qm_pn_bits_snap
  ) && $stable(
      qm_pn_errs_snap
  ) && $stable(
      qm_pn_loss_snap
  ))
  else begin
    error_count++;
    $error("pcpm_qm_chk: snapshot changed without a read");
  end

  // ==========================================================================
  // Status and events
  // ==========================================================================
  a_ev_sync :
  assert property (@(posedge clk) disable iff (!rst_n) qm_ev_pn_sync |-> qm_pn_sync)
  else begin
    error_count++;
    $error("pcpm_qm_chk: sync event without sync");
  end

  a_ev_loss :
  assert property (@(posedge clk) disable iff (!rst_n) qm_ev_pn_loss |-> !qm_pn_sync)
  else begin
    error_count++;
    $error("pcpm_qm_chk: loss event while in sync");
  end

  a_ev_ebn0 :
  assert property (@(posedge clk) disable iff (!rst_n) qm_ev_ebn0 |-> qm_ebn0_valid)
  else begin
    error_count++;
    $error("pcpm_qm_chk: estimate strobe without VALID");
  end

  a_window_count :
  assert property (@(posedge clk) disable iff (!rst_n) ebn0_count <= ebn0_last_count ||
      ebn0_count == 16'd0)
  else begin
    error_count++;
    $error("pcpm_qm_chk: window count past the window");
  end

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        qm_ebn0,
        qm_ebn0_valid,
        qm_ev_ebn0,
        qm_pn_sync,
        qm_ev_pn_sync,
        qm_ev_pn_loss,
        qm_pn_bits_live,
        qm_pn_bits_snap,
        qm_pn_errs_snap,
        qm_pn_loss_snap
      }
  ))
  else begin
    error_count++;
    $error("pcpm_qm_chk: output unknown out of reset");
  end

  // ==========================================================================
  // Input rules
  // ==========================================================================
  a_symbol_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) vit_sym_valid |=> !vit_sym_valid)
  else begin
    error_count++;
    $error("pcpm_qm_chk: decoded symbols on adjacent clocks");
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================
  // Lengths that reached sync, kept through resets for the whole run
  logic [31:0] lengths_synced = '0;
  logic [ 4:0] length_used;

  assign length_used = (reg_pn_len < 5'd2) ? 5'd2 : reg_pn_len;

  always @(posedge clk) begin
    if (rst_n && qm_ev_pn_sync) lengths_synced[length_used] <= 1'b1;
  end

  c_qm_pn_lengths :
  cover property (@(posedge clk) disable iff (!rst_n) &lengths_synced[31:2]);

  c_qm_pn_invert :
  cover property (@(posedge clk) disable iff (!rst_n) qm_ev_pn_sync && reg_pn_invert);

  c_qm_pn_loss_threshold :
  cover property (@(posedge clk) disable iff (!rst_n)
      pn_step && qm_pn_sync && pn_lose && {1'b0, pn_win_errs_next} == {1'b0, pn_threshold} + 17'd1);

  c_qm_pn_resync :
  cover property (@(posedge clk) disable iff (!rst_n) reg_pn_resync && reg_pn_enable && qm_pn_sync);

  // Eb/N0 window cut with part of it counted
  c_qm_cut_commit :
  cover property (@(posedge clk) disable iff (!rst_n)
      reg_commit && sync_state == TRACK && ebn0_count != 16'd0);

  c_qm_cut_state :
  cover property (@(posedge clk) disable iff (!rst_n)
      !reg_commit && !reg_qm_cfg_wr && sync_state != TRACK && ebn0_count != 16'd0);

  c_qm_cut_cfg :
  cover property (@(posedge clk) disable iff (!rst_n)
      reg_qm_cfg_wr && !reg_commit && sync_state == TRACK && ebn0_count != 16'd0);

  // Estimates published at the window limits
  c_qm_k8 :
  cover property (@(posedge clk) disable iff (!rst_n) qm_ev_ebn0 && ebn0_last_count == 16'd255);

  c_qm_k16 :
  cover property (@(posedge clk) disable iff (!rst_n) qm_ev_ebn0 && ebn0_last_count == 16'hFFFF);

endmodule

bind pcpm_qm pcpm_qm_chk u_qm_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .vit_sym_valid  (vit_sym_valid),
    .reg_pn_clear   (reg_pn_clear),
    .reg_pn_snapshot(reg_pn_snapshot),
    .pn_bits        (u_pn.pn_bits),
    .pn_errs        (u_pn.pn_errs),
    .pn_losses      (u_pn.pn_losses),
    .ebn0_count     (u_ebn0.ebn0_count),
    .ebn0_last_count(u_ebn0.ebn0_last_count),
    .qm_ebn0        (qm_ebn0),
    .qm_ebn0_valid  (qm_ebn0_valid),
    .qm_ev_ebn0     (qm_ev_ebn0),
    .qm_pn_sync     (qm_pn_sync),
    .qm_ev_pn_sync  (qm_ev_pn_sync),
    .qm_ev_pn_loss  (qm_ev_pn_loss),
    .qm_pn_bits_live(qm_pn_bits_live),
    .qm_pn_bits_snap(qm_pn_bits_snap),
    .qm_pn_errs_snap(qm_pn_errs_snap),
    .qm_pn_loss_snap(qm_pn_loss_snap),
    .sync_state     (sync_state),
    .reg_commit     (reg_commit),
    .reg_qm_cfg_wr  (reg_qm_cfg_wr),
    .reg_pn_len     (reg_pn_len),
    .reg_pn_invert  (reg_pn_invert),
    .reg_pn_enable  (reg_pn_enable),
    .reg_pn_resync  (reg_pn_resync),
    .pn_step        (u_pn.pn_step),
    .pn_lose        (u_pn.pn_lose),
    .pn_win_errs_next(u_pn.pn_win_errs_next),
    .pn_threshold   (u_pn.pn_threshold)
);
