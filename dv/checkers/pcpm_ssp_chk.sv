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

// ============================================================================
// Blank marks of the decided branch and the search bank port
// ============================================================================
module pcpm_ssp_blank_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       mf_valid,
    input logic       mf_last,
    input logic [7:0] mf_sym_id,
    input logic       mf_sym_blank,
    input logic       mf_dec_valid,
    input logic       mf_dec_blank,
    input logic       ssp_dec_valid,
    input logic       ssp_dec_blank,
    input logic       ssp_rot_valid,
    input logic [7:0] ssp_rot_sym_id,
    input logic       ssp_rot_blank
);

  logic due[$];
  logic sym_mark[256];

  always_ff @(posedge clk or negedge rst_n) begin
    logic want;
    if (!rst_n) begin
      due.delete();
    end else begin
      if (ssp_dec_valid) begin
        if (due.size() == 0) begin
          a_ssp_dec_blank_order : assert (0) else $error("pcpm_ssp: decided output with no input");
        end else begin
          want = due.pop_front();
          a_ssp_dec_blank_align :
          assert (ssp_dec_blank == want)
          else $error("pcpm_ssp: decided mark %0b, its input had %0b", ssp_dec_blank, want);
        end
      end
      if (mf_dec_valid) due.push_back(mf_dec_blank);
      if (mf_valid && mf_last) sym_mark[mf_sym_id] = mf_sym_blank;
    end
  end

  a_ssp_rot_blank_align :
  assert property (@(posedge clk) disable iff (!rst_n)
      ssp_rot_valid |-> ssp_rot_blank == sym_mark[ssp_rot_sym_id])
  else $error("pcpm_ssp: search port mark %0b for symbol %0d", ssp_rot_blank, ssp_rot_sym_id);

  a_ssp_dec_blank_valid :
  assert property (@(posedge clk) disable iff (!rst_n) ssp_dec_blank |-> ssp_dec_valid)
  else $error("pcpm_ssp: decided mark without ssp_dec_valid");

  a_ssp_beat_mark_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
      mf_valid && !mf_last |=> mf_valid && mf_sym_blank == $past(mf_sym_blank))
  else $error("pcpm_ssp: blank mark changes within the beats of a symbol");

endmodule

bind pcpm_ssp pcpm_ssp_blank_chk u_ssp_blank_chk (.*);
