// ============================================================================
// pcpm_ssp_chk.sv : beat banking and issue order
// ============================================================================

`timescale 1ns / 1ps

module pcpm_ssp_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       mf_valid,
    input logic       mf_last,
    input logic       rot_write,
    input logic       rot_hyp,
    input logic [3:0] write_bit,
    input logic [3:0] bank_mask_a,
    input logic [3:0] bank_mask_b,
    input logic       ready_a,
    input logic       ready_b,
    input logic       issue_a,
    input logic       issue_b,
    input logic       phase_pend_a,
    input logic       phase_pend_b,
    input logic       sync_hyp_sel,
    input logic       vit_acs_done,
    input logic       vit_acs_hyp
);

  int unsigned       error_count;

  wire         [3:0] mask_of_write = rot_hyp ? bank_mask_b : bank_mask_a;
  wire               issue_of_write = rot_hyp ? issue_b : issue_a;

  a_last_valid :
  assert property (@(posedge clk) disable iff (!rst_n) mf_last |-> mf_valid)
  else begin
    error_count++;
    $error("ssp: mf_last without mf_valid");
  end

  // a beat must not land on a bank that still waits for the trellis
  a_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n)
      rot_write |-> (issue_of_write || (mask_of_write & write_bit) == 4'd0))
  else begin
    error_count++;
    $error("ssp: beat of hypothesis %0d overwrote a bank before it was issued", rot_hyp);
  end

  a_one_issue :
  assert property (@(posedge clk) disable iff (!rst_n) !(issue_a && issue_b))
  else begin
    error_count++;
    $error("ssp: both hypotheses issued in one clock");
  end

  a_selected_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ready_a && ready_b) |-> (sync_hyp_sel ? issue_b : issue_a))
  else begin
    error_count++;
    $error("ssp: selected hypothesis not issued first");
  end

  a_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      vit_acs_done |-> (vit_acs_hyp ? phase_pend_b : phase_pend_a))
  else begin
    error_count++;
    $error("ssp: survivor phases returned for a hypothesis that was not issued");
  end

endmodule

bind pcpm_ssp pcpm_ssp_chk u_ssp_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .mf_valid    (mf_valid),
    .mf_last     (mf_last),
    .rot_write   (ssp_rot_write),
    .rot_hyp     (ssp_rot_hyp),
    .write_bit   (ssp_write_bit),
    .bank_mask_a (ssp_bank_mask_a),
    .bank_mask_b (ssp_bank_mask_b),
    .ready_a     (ssp_ready_a),
    .ready_b     (ssp_ready_b),
    .issue_a     (ssp_issue_a),
    .issue_b     (ssp_issue_b),
    .phase_pend_a(ssp_phase_pend_a),
    .phase_pend_b(ssp_phase_pend_b),
    .sync_hyp_sel(sync_hyp_sel),
    .vit_acs_done(vit_acs_done),
    .vit_acs_hyp (vit_acs_hyp)
);
