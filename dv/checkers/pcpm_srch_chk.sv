// ============================================================================
// pcpm_srch_chk.sv : search trellis bounds and symbol intake
// ============================================================================

`timescale 1ns / 1ps

// ============================================================================
// Path metrics and survivor phases
// ============================================================================
module pcpm_srch_acs_chk #(
    parameter int PM_W   = 21,
    parameter int SPREAD = 786429
) (
    input logic               clk,
    input logic               rst_n,
    input logic               acs_clear,
    input logic               write_valid,
    input logic [16*PM_W-1:0] new_pm,
    input logic [       63:0] new_phase
);

  int unsigned error_count;
  int          max_spread;

  // spread taken against state 0, valid while the true spread is below 2^20
  function automatic int spread_of(input logic [16*PM_W-1:0] pm);
    int top;
    int bottom;
    top    = 0;
    bottom = 0;
    for (int s = 1; s < 16; s++) begin
      logic [PM_W-1:0] diff;
      int value;
      diff  = pm[PM_W*s+:PM_W] - pm[0+:PM_W];
      value = int'($signed(diff));
      if (value > top) top = value;
      if (value < bottom) bottom = value;
    end
    return top - bottom;
  endfunction

  function automatic bit labels_ok(input logic [63:0] phase);
    for (int s = 0; s < 16; s++) begin
      if (phase[4*s+:2] != s[3:2]) return 1'b0;
    end
    return 1'b1;
  endfunction

  initial begin
    error_count = 0;
    max_spread  = 0;
  end

  always @(posedge clk) begin
    if (rst_n && write_valid && !acs_clear && spread_of(new_pm) > max_spread) begin
      max_spread <= spread_of(new_pm);
    end
  end

  a_spread :
  assert property (@(posedge clk) disable iff (!rst_n)
      (write_valid && !acs_clear) |-> spread_of(new_pm) <= SPREAD)
  else begin
    error_count++;
    $error("srch: metric spread %0d above %0d", spread_of(new_pm), SPREAD);
  end

  a_labels :
  assert property (@(posedge clk) disable iff (!rst_n)
      (write_valid && !acs_clear) |-> labels_ok(new_phase))
  else begin
    error_count++;
    $error("srch: survivor phase low bits differ from the label");
  end

endmodule

// ============================================================================
// Intake, bank copies and outputs
// ============================================================================
module pcpm_srch_ctl_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       sync_srch_start,
    input logic       accept,
    input logic       pend,
    input logic       slot_free,
    input logic       slot_valid,
    input logic [3:0] slot,
    input logic [7:0] slot_sym,
    input logic [1:0] mode,
    input logic       hyp,
    input logic       copy_en,
    input logic       rot_bank,
    input logic       second,
    input logic [7:0] rot_sym_id,
    input logic       srch_done,
    input logic       srch_inc_valid
);

  int unsigned error_count;
  logic  [7:0] copy_tag     [2];
  logic  [7:0] last_tag;

  initial error_count = 0;

  function automatic logic slot_bank(input logic [1:0] mode, input logic hyp,
                                     input logic [3:0] slot);
    case (mode)
      2'd1:    return slot[3];
      2'd3:    return hyp ^ (slot == 4'd3);
      default: return hyp;
    endcase
  endfunction

  // tag of the symbol held in each bank copy
  always @(posedge clk) begin
    if (accept) last_tag <= rot_sym_id;
    if (copy_en) copy_tag[rot_bank] <= accept ? rot_sym_id : last_tag;
  end

  a_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !(pend && !slot_free))
  else begin
    error_count++;
    $error("srch: symbol arrived with another still waiting");
  end

  a_copy_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      (slot_valid && !sync_srch_start) |-> copy_tag[slot_bank(
      mode, hyp, slot
  )] == slot_sym)
  else begin
    error_count++;
    $error("srch: slot %0d read a bank copy of another symbol", slot);
  end

  a_second_copy :
  assert property (@(posedge clk) disable iff (!rst_n) accept |=> (second && !accept))
  else begin
    error_count++;
    $error("srch: second bank copy missing or overlapped");
  end

  a_done_mode :
  assert property (@(posedge clk) disable iff (!rst_n) srch_done |-> (mode == 2'd1 || mode == 2'd2))
  else begin
    error_count++;
    $error("srch: dwell result outside the coarse and fine grids");
  end

  a_inc_mode :
  assert property (@(posedge clk) disable iff (!rst_n) srch_inc_valid |-> mode == 2'd3)
  else begin
    error_count++;
    $error("srch: verify increment outside the verify grid");
  end

endmodule

// ============================================================================
// Cover points
// ============================================================================
module pcpm_srch_cov (
    input logic        clk,
    input logic        rst_n,
    input logic        sync_srch_start,
    input logic [ 1:0] sync_srch_mode,
    input logic        running,
    input logic [ 3:0] srch_guard_r,
    input logic        srch_final_valid_r,
    input logic        first_final,
    input logic [35:0] srch_final_score_r,
    input logic [35:0] srch_max_r
);

  // Grid modes: coarse, fine, verify
  c_srch_coarse :
  cover property (@(posedge clk) disable iff (!rst_n) sync_srch_start && sync_srch_mode == 2'd1);

  c_srch_fine :
  cover property (@(posedge clk) disable iff (!rst_n) sync_srch_start && sync_srch_mode == 2'd2);

  c_srch_verify :
  cover property (@(posedge clk) disable iff (!rst_n) sync_srch_start && sync_srch_mode == 2'd3);

  c_srch_restart :
  cover property (@(posedge clk) disable iff (!rst_n)
      sync_srch_start && running && srch_guard_r != 4'd0);

  c_srch_tie :
  cover property (@(posedge clk) disable iff (!rst_n)
      srch_final_valid_r && !first_final && srch_final_score_r == srch_max_r);

endmodule

bind pcpm_srch pcpm_srch_cov u_srch_cov (.*);

bind pcpm_srch_acs pcpm_srch_acs_chk u_acs_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .acs_clear  (acs_clear),
    .write_valid(acs_valid_s3),
    .new_pm     (new_pm),
    .new_phase  (new_phase)
);

bind pcpm_srch pcpm_srch_ctl_chk u_ctl_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .sync_srch_start(sync_srch_start),
    .accept         (accept),
    .pend           (srch_pend_r),
    .slot_free      (slot_free),
    .slot_valid     (srch_slot_valid_r),
    .slot           (srch_slot_r),
    .slot_sym       (srch_slot_sym_r),
    .mode           (srch_mode_r),
    .hyp            (srch_hyp_r),
    .copy_en        (copy_en),
    .rot_bank       (srch_rot_bank),
    .second         (srch_second_r),
    .rot_sym_id     (ssp_rot_sym_id),
    .srch_done      (srch_done),
    .srch_inc_valid (srch_inc_valid)
);

// ============================================================================
// Blank mark of the verify increments
// ============================================================================
module pcpm_srch_blank_chk (
    input logic clk,
    input logic rst_n,
    input logic sync_srch_start,
    input logic accept,
    input logic verify,
    input logic ssp_rot_blank,
    input logic srch_inc_valid,
    input logic srch_inc_blank
);

  logic due[$];

  always_ff @(posedge clk or negedge rst_n) begin
    logic want;
    if (!rst_n) begin
      due.delete();
    end else begin
      if (srch_inc_valid) begin
        if (due.size() == 0) begin
          a_srch_blank_order : assert (0) else $error("pcpm_srch: increment with no symbol taken");
        end else begin
          want = due.pop_front();
          a_srch_blank_align :
          assert (srch_inc_blank == want)
          else $error("pcpm_srch: increment mark %0b, its symbol had %0b", srch_inc_blank, want);
        end
      end
      if (sync_srch_start) due.delete();
      else if (accept && verify) due.push_back(ssp_rot_blank);
    end
  end

  a_srch_blank_valid :
  assert property (@(posedge clk) disable iff (!rst_n) srch_inc_blank |-> srch_inc_valid)
  else $error("pcpm_srch: increment mark without srch_inc_valid");

endmodule

bind pcpm_srch pcpm_srch_blank_chk u_srch_blank_chk (.*);
