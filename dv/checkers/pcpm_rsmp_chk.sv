// ============================================================================
// pcpm_rsmp_chk.sv : resampler rate, spacing and control assertions
// ============================================================================

module pcpm_rsmp_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        reg_commit_acq,
    input logic        in_valid,
    input logic        rsmp_valid,
    input logic [ 1:0] rsmp_sym_phase,
    input logic        rsmp_sym_start,
    input logic [31:0] rsmp_step
);

  // Input spacing the resampler relies on
  a_in_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |=> !in_valid [* 3])
  else $error("input samples closer than 4 clocks");

  // Output spacing
  a_out_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) rsmp_valid |=> !rsmp_valid)
  else $error("output strobes without an idle clock");

  a_start :
  assert property (
    @(posedge clk) disable iff (!rst_n)
      rsmp_sym_start == (rsmp_valid && rsmp_sym_phase == 2'd0))
  else $error("symbol start does not match phase 0");

  // Effective step stays clamped
  a_step_range :
  assert property (@(posedge clk) disable iff (!rst_n) rsmp_step >= 32'h2000_0000)
  else $error("Farrow step below one half");

  a_flush :
  assert property (@(posedge clk) disable iff (!rst_n) reg_commit_acq |=> !rsmp_valid)
  else $error("output after a flush");

endmodule

module pcpm_rsmp_farrow_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        far_flush,
    input logic        far_in_valid,
    input logic        far_emit,
    input logic        far_out_valid,
    input logic [32:0] far_pos,
    input logic [ 1:0] far_ctl
);

  localparam logic [32:0] POS_ONE = 33'h0_4000_0000;
  localparam logic [32:0] POS_LIMIT = 33'h1_4000_0000;

  int unsigned emits_since_input;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) emits_since_input <= 0;
    else if (far_flush || far_in_valid) emits_since_input <= 0;
    else if (far_emit) emits_since_input <= emits_since_input + 1;
  end

  // At most two outputs per input sample
  a_two_per_input :
  assert property (@(posedge clk) disable iff (!rst_n) emits_since_input <= 2)
  else $error("more than two outputs for one input");

  // Inputs arrive only when the control is idle
  a_input_idle :
  assert property (
    @(posedge clk) disable iff (!rst_n || far_flush)
      far_in_valid |-> far_ctl == 2'd0)
  else $error("Farrow input before the control finished");

  // Interpolation position never wraps
  a_pos_floor :
  assert property (
    @(posedge clk) disable iff (!rst_n || far_flush)
      far_in_valid |-> far_pos >= POS_ONE)
  else $error("Farrow position below one at an input");

  a_pos_ceiling :
  assert property (@(posedge clk) disable iff (!rst_n) far_pos < POS_LIMIT)
  else $error("Farrow position past five");

  a_out_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) far_out_valid |=> !far_out_valid)
  else $error("Farrow outputs without an idle clock");

  c_rsmp_two_out :
  cover property (@(posedge clk) disable iff (!rst_n || far_flush)
      far_emit && !far_in_valid && emits_since_input == 1);

endmodule

module pcpm_rsmp_cov (
    input logic       clk,
    input logic       rst_n,
    input logic       in_valid,
    input logic [6:0] rsmp_ratio,
    input logic [1:0] rsmp_hb_mode,
    input logic       sync_slip,
    input logic       reg_commit_acq,
    input logic       rsmp_valid
);

  logic seen_output;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) seen_output <= 1'b0;
    else if (reg_commit_acq) seen_output <= 1'b0;
    else if (rsmp_valid) seen_output <= 1'b1;
  end

  // Test plan cover points
  c_rsmp_cic_1 :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && rsmp_ratio == 7'd1);

  c_rsmp_cic_2 :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && rsmp_ratio == 7'd2);

  c_rsmp_cic_37 :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && rsmp_ratio == 7'd37);

  c_rsmp_cic_64 :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && rsmp_ratio == 7'd64);

  // Half-band modes: bypass, decimate by 2, filter at the input rate
  c_rsmp_hb_bypass :
  cover property (@(posedge clk) disable iff (!rst_n) rsmp_valid && rsmp_hb_mode == 2'd0);

  c_rsmp_hb_decim :
  cover property (@(posedge clk) disable iff (!rst_n) rsmp_valid && rsmp_hb_mode == 2'd1);

  c_rsmp_hb_filter :
  cover property (@(posedge clk) disable iff (!rst_n) rsmp_valid && rsmp_hb_mode == 2'd2);

  c_rsmp_slip :
  cover property (@(posedge clk) disable iff (!rst_n) sync_slip);

  c_rsmp_flush :
  cover property (@(posedge clk) disable iff (!rst_n) reg_commit_acq && seen_output);

endmodule

bind pcpm_rsmp pcpm_rsmp_chk u_rsmp_chk (.*);
bind pcpm_rsmp pcpm_rsmp_cov u_rsmp_cov (.*);
bind pcpm_rsmp_farrow pcpm_rsmp_farrow_chk u_farrow_chk (.*);
