// ============================================================================
// pcpm_in_chk.sv : input pacing, AGC, DC step and selection assertions
// ============================================================================

module pcpm_in_chk (
    input logic               clk,
    input logic               rst_n,
    input logic               s_axis_tready,
    input logic               in_accept,
    input logic               in_valid,
    input logic               in_blank,
    input logic               in_agc_update,
    input logic               in_agc_low,
    input logic               in_agc_high,
    input logic        [19:0] in_agc_acc,
    input logic signed [17:0] in_agc_step_s4,
    input logic        [ 7:0] in_run_cnt,
    input logic        [ 7:0] in_imp_max_run_s3,
    input logic               in_v_s4,
    input logic               in_blank_now,
    input logic               in_v_s2,
    input logic               in_dc_freeze_s0,
    input logic signed [34:0] in_dc_est_i,
    input logic signed [34:0] in_dc_est_q,
    input logic signed [34:0] in_cm_est_i,
    input logic signed [34:0] in_cm_est_q,
    input logic        [ 4:0] in_dc_shift_s0,
    input logic        [ 1:0] in_dc_clear_s0,
    input logic signed [35:0] in_dc_step_i_s2,
    input logic signed [35:0] in_dc_step_q_s2,
    input logic               in_dc_use_cm,
    input logic               in_dc_enable_s0,
    input logic        [15:0] in_dc_i,
    input logic        [15:0] in_dc_q,
    input logic               in_sq_v_k4,
    input logic               in_power_valid,
    input logic        [ 1:0] in_sel_put,
    input logic        [ 1:0] in_sel_get,
    input logic               in_clip_s4,
    input logic               in_imp_enable_s3,
    input logic               in_locked,
    input logic               in_v_s0,
    input logic signed [15:0] in_x_i_s0,
    input logic signed [15:0] in_x_q_s0,
    input logic        [ 7:0] in_clip_run_s0,
    input logic        [ 7:0] in_clip_cnt,
    input logic               in_clip_first
);

  localparam logic signed [15:0] FULL_SCALE = 16'sh7FF0;

  localparam logic [19:0] AGC_MAX = 20'hF_FFFF;

  // Port pacing
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready)
  else $error("tready high during reset");

  a_pace_hold :
  assert property (
    @(posedge clk) disable iff (!rst_n)
      in_accept |=> !s_axis_tready [*3] ##1 s_axis_tready)
  else $error("tready not held low for exactly 3 clocks after a transfer");

  a_ready_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !in_accept [* 4] |-> s_axis_tready)
  else $error("tready low with no transfer in the last 4 clocks");

  // Output spacing
  a_out_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |=> !in_valid [* 3])
  else $error("output samples closer than 4 clocks");

  // Gain integrator saturates, never wraps
  a_agc_floor :
  assert property (
    @(posedge clk) disable iff (!rst_n)
      in_agc_update && in_agc_low |=> in_agc_acc == 20'd0)
  else $error("gain integrator did not stop at zero");

  a_agc_ceiling :
  assert property (
    @(posedge clk) disable iff (!rst_n)
      in_agc_update && in_agc_high |=> in_agc_acc == AGC_MAX)
  else $error("gain integrator did not stop at its maximum");

  a_agc_fall :
  assert property (
    @(posedge clk) disable iff (!rst_n)
      in_agc_update && in_agc_step_s4 < 0 |=> in_agc_acc <= $past(
      in_agc_acc
  ))
  else $error("gain rose on a level above the reference");

  a_agc_rise :
  assert property (
    @(posedge clk) disable iff (!rst_n)
      in_agc_update && in_agc_step_s4 >= 0 |=> in_agc_acc >= $past(
      in_agc_acc
  ))
  else $error("gain fell on a level below the reference");

  a_agc_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !in_agc_update |=> in_agc_acc == $past(
      in_agc_acc
  ))
  else $error("gain moved without an update");

  // Blanking run bound
  a_run_bound :
  assert property (
    @(posedge clk) disable iff (!rst_n)
      in_v_s4 && in_blank_now |=> in_run_cnt <= $past(
      in_imp_max_run_s3
  ))
  else $error("blanking run past its maximum");

  // Shift clamp and step grid of the input mean. Up to a shift of 16 the
  // step is a multiple of 8, which keeps the estimate on a 16-bit fraction.
  a_dc_shift_held :
  assert property (@(posedge clk) disable iff (!rst_n) in_dc_shift_s0 <= 5'd19)
  else $error("DC shift above 19 in the input mean");

  a_dc_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_dc_clear_s0 == ((in_dc_shift_s0 <= 5'd16) ? 2'd3 : 2'(5'd19 - in_dc_shift_s0)))
  else $error("step grid of the input mean does not match its shift");

  a_dc_step_grid :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_v_s2 && in_dc_shift_s0 <= 5'd16 |->
      in_dc_step_i_s2[2:0] == 3'd0 && in_dc_step_q_s2[2:0] == 3'd0)
  else $error("step of the input mean off the 16-bit fraction at a shift of 16 or less");

  c_dc_fine_shift :
  cover property (@(posedge clk) disable iff (!rst_n) in_v_s2 && in_dc_shift_s0 == 5'd19 && in_dc_step_i_s2[0]);

  // The freeze holds the DC estimate exactly, and it moves only at updates.
  // DC removal off clears it whether frozen or not.
  a_freeze_dc_hold :
  assert property (
    @(posedge clk) disable iff (!rst_n)
      in_v_s2 && in_dc_enable_s0 && in_dc_freeze_s0 |=> in_dc_est_i == $past(
      in_dc_est_i
  ) && in_dc_est_q == $past(
      in_dc_est_q
  ))
  else $error("DC estimate moved while frozen");

  a_dc_only_at_update :
  assert property (@(posedge clk) disable iff (!rst_n) !in_v_s2 |=> in_dc_est_i == $past(
      in_dc_est_i
  ) && in_dc_est_q == $past(
      in_dc_est_q
  ))
  else $error("DC estimate moved outside its update");

  // Both estimates and the selection hold while frozen and between updates
  a_freeze_cm_hold :
  assert property (
    @(posedge clk) disable iff (!rst_n)
      in_v_s2 && in_dc_enable_s0 && in_dc_freeze_s0 |=> in_cm_est_i == $past(in_cm_est_i) &&
      in_cm_est_q == $past(in_cm_est_q) && in_dc_use_cm == $past(in_dc_use_cm))
  else $error("constant-modulus estimate or DC selection moved while frozen");

  a_sel_only_at_update :
  assert property (
    @(posedge clk) disable iff (!rst_n)
      !in_v_s2 |=> in_cm_est_i == $past(in_cm_est_i) && in_cm_est_q == $past(in_cm_est_q) &&
      in_dc_use_cm == $past(in_dc_use_cm))
  else $error("constant-modulus estimate or DC selection moved outside its update");

  a_sel_cleared :
  assert property (
    @(posedge clk) disable iff (!rst_n) in_v_s2 && !in_dc_enable_s0 |=> !in_dc_use_cm)
  else $error("DC selection not cleared with DC removal off");

  a_dc_reported :
  assert property (
    @(posedge clk) disable iff (!rst_n)
      {in_dc_q, in_dc_i} == (in_dc_use_cm ? {in_cm_est_q[34:19], in_cm_est_i[34:19]}
                                          : {in_dc_est_q[34:19], in_dc_est_i[34:19]}))
  else $error("reported DC estimate is not the selected one");

  // The compare meets M in the clock where the same sample's error reads it
  a_sel_power_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) in_sq_v_k4 == in_power_valid)
  else $error("selection compare not aligned with M");

  // The compare slot taken by a sample was written by the third one before
  a_sel_slot_written :
  assert property (
    @(posedge clk) disable iff (!rst_n) in_v_s2 |-> in_sel_get != in_sel_put)
  else $error("DC selection taken from a slot not yet written");

  c_dc_use_cm :
  cover property (@(posedge clk) disable iff (!rst_n) in_v_s2 ##1 in_dc_use_cm && !$past(
      in_dc_use_cm
  ));

  a_clip_blank :
  assert property (
    @(posedge clk) disable iff (!rst_n)
      in_v_s4 && in_clip_s4 && in_imp_enable_s3 && !in_locked && in_run_cnt < in_imp_max_run_s3
      |-> in_blank_now)
  else $error("clipped-run trigger not blanked");

  // Clipped-run start
  a_clip_start_both :
  assert property (
    @(posedge clk) disable iff (!rst_n)
      in_v_s0 && in_clip_first |->
      (in_x_i_s0 >= FULL_SCALE || in_x_i_s0 <= -FULL_SCALE) &&
      (in_x_q_s0 >= FULL_SCALE || in_x_q_s0 <= -FULL_SCALE))
  else $error("clipped run started without both rails at full scale");

  a_clip_start_first :
  assert property (
    @(posedge clk) disable iff (!rst_n)
      in_v_s0 && in_clip_first |-> in_clip_cnt != in_clip_run_s0 ##1 in_clip_cnt == $past(
      in_clip_run_s0
  ))
  else $error("clipped run started other than where the count first reaches N");

  // Blanked samples are zero
  c_blanked :
  cover property (@(posedge clk) in_valid && in_blank);

endmodule

module pcpm_in_cov (
    input logic        clk,
    input logic        rst_n,
    input logic        s_axis_tvalid,
    input logic        s_axis_tready,
    input logic        in_v_s0,
    input logic        in_v_s4,
    input logic        in_dc_enable_s0,
    input logic        in_dc_freeze_s0,
    input logic        in_imp_enable_s3,
    input logic        in_over_s4,
    input logic        in_locked,
    input logic        in_level_step,
    input logic        in_clip_s4,
    input logic        in_blank_now,
    input logic        in_blanking,
    input logic        in_agc_update,
    input logic        in_agc_high,
    input logic [15:0] in_agc_gain
);

  // Test plan cover points
  c_in_pace_held :
  cover property (@(posedge clk) disable iff (!rst_n) s_axis_tvalid && !s_axis_tready);

  c_in_run_max :
  cover property (@(posedge clk) disable iff (!rst_n) in_v_s4 && in_level_step);

  c_in_lockout :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_v_s4 && in_imp_enable_s3 && in_over_s4 && in_locked);

  c_in_clip_start :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_v_s4 && in_clip_s4 && !in_over_s4 && in_blank_now && !in_blanking);

  // The step never passes the floor, so the gain reaches zero without the clamp
  c_in_agc_floor :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_agc_update && in_agc_gain != 16'd0 ##1 in_agc_gain == 16'd0);

  c_in_agc_ceiling :
  cover property (@(posedge clk) disable iff (!rst_n) in_agc_update && in_agc_high);

  c_in_dc_freeze :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_v_s0 && in_dc_enable_s0 && in_dc_freeze_s0);

endmodule

// DC step pipeline: a blanked, frozen or disabled sample writes a zero
// step, and the slot taken by a sample was written by the third one before
module pcpm_in_dc_chk (
    input logic               clk,
    input logic               rst_n,
    input logic               dc_v_c7,
    input logic               dc_move_c7,
    input logic        [ 1:0] dc_put,
    input logic        [ 1:0] dc_get,
    input logic               dc_take,
    input logic signed [37:0] dc_step_i,
    input logic signed [37:0] dc_step_q,
    input logic               dc_v_c1,
    input logic               dc_valid,
    input logic               dc_blank,
    input logic               dc_move_c1,
    input logic        [ 4:0] dc_shift_c1,
    input logic        [ 1:0] dc_fine_c1,
    input logic               dc_v_c4,
    input logic        [31:0] dc_lim_c4,
    input logic               dc_err_over,
    input logic               dc_v_c5,
    input logic        [ 4:0] dc_shift_c5
);

  a_blank_no_step :
  assert property (@(posedge clk) disable iff (!rst_n) dc_valid && dc_blank |=> !dc_move_c1)
  else $error("blanked sample would move the DC estimate");

  // Between the step write of sample n and the take of sample n + 3 the
  // write slot runs one to three ahead of the taken slot
  a_slot_written :
  assert property (@(posedge clk) disable iff (!rst_n) dc_take |-> dc_put != dc_get)
  else $error("DC step taken from a slot not yet written");

  // The DC shift acts as at least 5. Its coarse part stops at 16 and the
  // fine part (at most 3) is nonzero only there, so the working shift from
  // it and M's leading one (16 to 31) is 2 to 28
  a_shift_min :
  assert property (@(posedge clk) disable iff (!rst_n)
      dc_v_c1 |-> dc_shift_c1 >= 5'd5 && dc_shift_c1 <= 5'd16)
  else $error("coarse DC shift outside 5 to 16 in the step pipeline");

  a_shift_fine :
  assert property (@(posedge clk) disable iff (!rst_n)
      dc_v_c1 && dc_fine_c1 != 2'd0 |-> dc_shift_c1 == 5'd16)
  else $error("fine DC shift below a coarse shift of 16");

  c_shift_fine :
  cover property (@(posedge clk) disable iff (!rst_n) dc_v_c1 && dc_fine_c1 == 2'd3);

  a_working_shift :
  assert property (@(posedge clk) disable iff (!rst_n)
      dc_v_c5 |-> dc_shift_c5 >= 5'd2 && dc_shift_c5 <= 5'd28)
  else $error("working shift of the DC step out of range");

  // The clamp of the modulus error is 2^(lead + 1) - 1: ones from bit 0 up,
  // 17 to 27 of them
  a_err_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      dc_v_c4 |-> ((dc_lim_c4 + 32'd1) & dc_lim_c4) == 32'd0 &&
      dc_lim_c4 >= 32'h0001_FFFF && dc_lim_c4 <= 32'h07FF_FFFF)
  else $error("modulus error limit not a mask of 17 to 27 ones");

  c_err_clamped :
  cover property (@(posedge clk) disable iff (!rst_n) dc_v_c4 && dc_err_over);

  c_dc_step :
  cover property (@(posedge clk) disable iff (!rst_n) dc_take && dc_step_i != 0 && dc_step_q != 0);

  c_dc_zero_write :
  cover property (@(posedge clk) disable iff (!rst_n) dc_v_c7 && !dc_move_c7);

endmodule

bind pcpm_in pcpm_in_chk u_in_chk (.*);
bind pcpm_in_dc pcpm_in_dc_chk u_in_dc_chk (.*);
bind pcpm_in pcpm_in_cov u_in_cov (.*);
