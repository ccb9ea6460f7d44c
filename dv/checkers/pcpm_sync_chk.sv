// ============================================================================
// pcpm_sync_chk.sv : acquisition controller and timing loop assertions
// ============================================================================

module pcpm_sync_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [ 2:0] sync_state,
    input logic        sync_out_en,
    input logic        sync_lost,
    input logic        sync_freq_hold,
    input logic        sync_freq_load,
    input logic        sync_pll_en,
    input logic        sync_slip,
    input logic        sync_srch_start,
    input logic        sync_loop_clear,
    input logic        sync_ev_lock,
    input logic        sync_ev_lost,
    input logic        sync_carrier_lock,
    input logic        sync_timing_lock,
    input logic        sync_trellis_lock,
    input logic [25:0] sync_timing_corr,
    input logic [31:0] sync_timing_int,
    input logic        reg_step_enable,
    input logic        fs_hunt_long,
    input logic        fs_alias_held
);

  localparam logic [2:0] IDLE = 3'd0;
  localparam logic [2:0] SEARCH = 3'd1;
  localparam logic [2:0] FINE = 3'd2;
  localparam logic [2:0] PLL = 3'd3;
  localparam logic [2:0] VERIFY = 3'd4;
  localparam logic [2:0] TRACK = 3'd5;
  localparam logic [2:0] LOST = 3'd6;
  localparam logic [2:0] STEP = 3'd7;

  // Decoded outputs

  a_out_en :
  assert property (@(posedge clk) disable iff (!rst_n) sync_out_en == (sync_state == TRACK))
  else $error("output enable outside TRACK");

  // PLL and VERIFY after a frequency step hold the frequency. A frequency step
  // loads the NCO in its first clock.
  logic       step_was_freq;
  logic       settle_after_freq;
  logic [2:0] state_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_was_freq  <= 1'b0;
      settle_after_freq <= 1'b0;
      state_last     <= IDLE;
    end else begin
      state_last <= sync_state;
      if (sync_state == STEP && state_last != STEP) step_was_freq <= sync_freq_load;
      if (sync_state == STEP) settle_after_freq <= step_was_freq;
      else if (sync_state != PLL && sync_state != VERIFY) settle_after_freq <= 1'b0;
    end
  end

  a_lost :
  assert property (
    @(posedge clk) disable iff (!rst_n)
      sync_lost == (sync_state == LOST)
      && sync_freq_hold == (sync_state == LOST || sync_state == STEP
                            || ((sync_state == PLL || sync_state == VERIFY) && settle_after_freq)))
  else $error("loss flag outside LOST, or frequency hold outside LOST, STEP and the PLL and VERIFY after a frequency step");

  // Timing step
  a_step_entry :
  assert property (
    @(posedge clk) disable iff (!rst_n)
      sync_state == STEP && $past(sync_state) != STEP
      |-> $past(sync_state) == TRACK && $past(reg_step_enable)
          && ($past(fs_hunt_long) || ($past(fs_alias_held) && sync_freq_load)))
  else $error("STEP entered other than from TRACK with the step enabled and no pattern found or an aliased lock");

  a_step_exit :
  assert property (
    @(posedge clk) disable iff (!rst_n)
      $past(sync_state) == STEP && sync_state != STEP
      |-> sync_state == PLL || sync_state == SEARCH || sync_state == IDLE)
  else $error("STEP left other than to PLL, SEARCH or IDLE");

  a_step_outputs :
  assert property (
    @(posedge clk) disable iff (!rst_n)
      sync_state == STEP |-> sync_pll_en && !sync_out_en && !sync_lost)
  else $error("controls of STEP");

  // A frequency step loads the NCO in the first clock of STEP only
  a_step_freq_load :
  assert property (
    @(posedge clk) disable iff (!rst_n)
      sync_state == STEP && sync_freq_load |-> $past(sync_state) == TRACK)
  else $error("frequency load in STEP after its first clock");

  a_verify_not_pll :
  assert property (@(posedge clk) disable iff (!rst_n) sync_state == VERIFY |=> sync_state != PLL)
  else $error("VERIFY left for PLL");

  a_pll_after_search :
  assert property (
    @(posedge clk) disable iff (!rst_n) sync_pll_en |-> sync_state != SEARCH && sync_state != FINE)
  else $error("PLL enabled during the search");

  a_freq_load :
  assert property (
    @(posedge clk) disable iff (!rst_n)
      sync_freq_load |-> sync_state == FINE || sync_state == PLL || sync_state == STEP
                         || sync_ev_lock || sync_ev_lost)
  else $error("frequency load outside the search, STEP and the entries to TRACK and LOST");

  a_slip_in_search :
  assert property (@(posedge clk) disable iff (!rst_n) sync_slip |-> sync_state == SEARCH)
  else $error("slip outside SEARCH");

  a_slip_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) sync_slip |=> !sync_slip)
  else $error("slip longer than one cycle");

  // Events mark entries only
  a_ev_lock :
  assert property (
    @(posedge clk) disable iff (!rst_n)
      sync_ev_lock == (sync_state == TRACK && $past(
      sync_state
  ) != TRACK))
  else $error("lock event without entry to TRACK");

  a_ev_lost :
  assert property (@(posedge clk) disable iff (!rst_n) sync_ev_lost == (sync_state == LOST && $past(
      sync_state
  ) != LOST))
  else $error("lost event without entry to LOST");

  // Detectors are cleared on the strobe and in every clock of IDLE
  a_clear_unlocked :
  assert property (
    @(posedge clk) disable iff (!rst_n) sync_loop_clear || sync_state == IDLE
      |=> !sync_carrier_lock && !sync_timing_lock && !sync_trellis_lock)
  else $error("lock flag set in the clock after a clear");

  // One hypothesis switch per VERIFY, each seen as a verify grid start
  logic chk_verify_switched;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_verify_switched <= 1'b0;
    else if (sync_state != VERIFY) chk_verify_switched <= 1'b0;
    else if (sync_srch_start) chk_verify_switched <= 1'b1;
  end

  a_one_switch_in_verify :
  assert property (
    @(posedge clk) disable iff (!rst_n) sync_state == VERIFY && sync_srch_start |-> !chk_verify_switched)
  else $error("second hypothesis switch in one VERIFY");

  // Timing integrator range
  a_int_range :
  assert property (@(posedge clk) disable iff (!rst_n) $signed(
      sync_timing_int
  ) <= 32'sd33554431 && $signed(
      sync_timing_int
  ) >= -32'sd33554432)
  else $error("timing integrator out of range");

endmodule

module pcpm_sync_tloop_chk (
    input logic               clk,
    input logic               rst_n,
    input logic               tloop_clear,
    input logic               tloop_load,
    input logic               tloop_run,
    input logic               tloop_valid_s3,
    input logic signed [32:0] tloop_sum_s3,
    input logic signed [25:0] tloop_int,
    input logic               sync_gear,
    input logic signed [31:0] tloop_prop,
    input logic               tloop_coast_s3,
    input logic signed [25:0] tloop_base,
    input logic signed [31:0] tloop_mean,
    input logic signed [32:0] tloop_mean_diff,
    input logic               tloop_mean_step,
    input logic signed [32:0] tloop_mean_inc,
    input logic               tloop_mean_add,
    input logic        [25:0] sync_timing_corr
);

  localparam logic signed [32:0] MEAN_MAX = 33'sd33554431 <<< 6;
  localparam logic signed [32:0] MEAN_MIN = -33'sd33554432 <<< 6;

  function automatic logic signed [25:0] clamp26(logic signed [32:0] value);
    if (value > 33'sd33554431) return 26'sd33554431;
    if (value < -33'sd33554432) return -26'sd33554432;
    return value[25:0];
  endfunction

  // Integrator saturates and never wraps
  a_int_sat :
  assert property (
    @(posedge clk) disable iff (!rst_n)
      tloop_valid_s3 && tloop_run && !tloop_clear && !tloop_load |=> tloop_int == clamp26(
      $past(tloop_sum_s3)
  ))
  else $error("timing integrator not saturated");

  a_int_up :
  assert property (
    @(posedge clk) disable iff (!rst_n)
      tloop_valid_s3 && tloop_run && !tloop_clear && !tloop_load && tloop_sum_s3 >= tloop_int
      |=> tloop_int >= $past(
      tloop_int
  ))
  else $error("timing integrator wrapped upward");

  a_int_down :
  assert property (
    @(posedge clk) disable iff (!rst_n)
      tloop_valid_s3 && tloop_run && !tloop_clear && !tloop_load && tloop_sum_s3 < tloop_int
      |=> tloop_int <= $past(
      tloop_int
  ))
  else $error("timing integrator wrapped downward");

  a_int_hold :
  assert property (
    @(posedge clk) disable iff (!rst_n)
      !tloop_run && !tloop_clear && !tloop_load |=> tloop_int == $past(
      tloop_int
  ))
  else $error("timing integrator moved while stopped");

  // Coasting mean of I: a copy of I while the gear is low, each step lands
  // between the old mean and 2^6 I of its take, and the mean never wraps
  a_mean_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      33'(tloop_mean) <= MEAN_MAX && 33'(tloop_mean) >= MEAN_MIN)
  else $error("coasting mean out of range");

  a_mean_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      !sync_gear |=> tloop_mean == $past(32'(tloop_int) <<< 6))
  else $error("coasting mean is no copy of I with the gear low");

  // The shifted difference has the sign of the difference and no more
  // than its size, and the add takes exactly it
  a_mean_shift :
  assert property (@(posedge clk) disable iff (!rst_n)
      sync_gear && tloop_mean_step |=>
      ($past(tloop_mean_diff) >= 0) ? (tloop_mean_inc >= 0 && tloop_mean_inc <= $past(tloop_mean_diff)) :
                                      (tloop_mean_inc < 0 && tloop_mean_inc >= $past(tloop_mean_diff)))
  else $error("coasting mean step past 2^6 I");

  a_mean_add :
  assert property (@(posedge clk) disable iff (!rst_n)
      sync_gear && tloop_mean_add |=> 34'(tloop_mean) == 34'($past(tloop_mean)) + 34'($past(tloop_mean_inc)))
  else $error("coasting mean did not take its step");

  // A coasting strobe leaves no proportional term and a base of the mean
  // of I, any other strobe a base of I, and the step is the saturated sum
  a_coast_base :
  assert property (@(posedge clk) disable iff (!rst_n)
      tloop_valid_s3 && tloop_run && !tloop_clear && !tloop_load && tloop_coast_s3 |=>
      tloop_prop == 0 && tloop_base == $past(tloop_mean[31:6]))
  else $error("coasting step is not the mean of I");

  a_open_base :
  assert property (@(posedge clk) disable iff (!rst_n)
      tloop_valid_s3 && tloop_run && !tloop_clear && !tloop_load && !tloop_coast_s3 |=> tloop_base == tloop_int)
  else $error("step base is not I after an open strobe");

  a_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> $signed(sync_timing_corr) == clamp26(33'($past(tloop_base)) + 33'($past(tloop_prop))))
  else $error("step is not the saturated sum of its base and p");

  a_base_prop :
  assert property (@(posedge clk) disable iff (!rst_n) tloop_base != tloop_int |-> tloop_prop == 0)
  else $error("proportional term on a base other than I");

endmodule

// ============================================================================
// Timing integrator from the ports, twin of the formal proof
// ============================================================================
module pcpm_sync_tloop_int_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        tloop_clear,
    input logic        tloop_load,
    input logic [25:0] tloop_load_value,
    input logic        tloop_run,
    input logic        sync_gear,
    input logic        sync_lost,
    input logic [ 1:0] reg_index_pair,
    input logic [ 4:0] reg_tim_ki_acq,
    input logic [ 4:0] reg_tim_ki_trk,
    input logic        reg_tim_info_en,
    input logic [ 2:0] reg_tim_info_run,
    input logic [ 2:0] reg_tim_info_shift,
    input logic [ 8:0] amp_scale_mant,
    input logic [ 1:0] amp_scale_exp,
    input logic        ssp_dec_valid,
    input logic        ssp_dec_blank,
    input logic [ 3:0] ssp_dec_pair,
    input logic [17:0] ssp_yon_re,
    input logic [17:0] ssp_yon_im,
    input logic [17:0] ssp_ye_re,
    input logic [17:0] ssp_ye_im,
    input logic [17:0] ssp_yl_re,
    input logic [17:0] ssp_yl_im,
    input logic [31:0] sync_timing_int
);

  localparam int GAP = 15;
  localparam int LATENCY = 9;
  localparam logic signed [32:0] INT_MAX = 33'sd33554431;
  localparam logic signed [32:0] INT_MIN = -33'sd33554432;

  function automatic logic signed [31:0] sat_int(logic signed [32:0] value);
    if (value > INT_MAX) return 32'(INT_MAX);
    if (value < INT_MIN) return 32'(INT_MIN);
    return 32'(value);
  endfunction

  // reference and gate state, as the detector keeps them, and the loop
  // scale two clocks back, which the scaled reference of a strobe takes
  logic signed [ 9:0] mant_q1;
  logic signed [ 9:0] mant_q2;
  logic        [ 1:0] exp_q1;
  logic        [ 1:0] exp_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mant_q1 <= 10'sd256;
      mant_q2 <= 10'sd256;
      exp_q1  <= 2'd0;
      exp_q2  <= 2'd0;
    end else begin
      mant_q1 <= $signed({1'b0, amp_scale_mant});
      mant_q2 <= mant_q1;
      exp_q1  <= amp_scale_exp;
      exp_q2  <= exp_q1;
    end
  end

  logic signed [17:0] ref_re;
  logic signed [17:0] ref_im;
  logic        [ 1:0] kept;
  logic        [ 2:0] run;

  // increment of a strobe
  logic signed [18:0] diff_re;
  logic signed [18:0] diff_im;
  logic signed [23:0] t_re;
  logic signed [23:0] t_im;
  logic signed [43:0] prod;
  logic signed [31:0] scaled;
  logic signed [15:0] err;
  logic        [ 2:0] run_next;
  logic signed [31:0] inc;
  logic signed [31:0] inc_last;
  logic        [ 4:0] since_strobe;
  wire                keep = tloop_run && !tloop_clear && !tloop_load;

  always_comb begin
    diff_re = $signed({ssp_yl_re[17], ssp_yl_re}) - $signed({ssp_ye_re[17], ssp_ye_re});
    diff_im = $signed({ssp_yl_im[17], ssp_yl_im}) - $signed({ssp_ye_im[17], ssp_ye_im});
    t_re = 24'(((32'(ref_re) * 32'(mant_q2)) >>> 8) * 32'(mant_q2) >>> 8) <<< (2 * exp_q2);
    t_im = 24'(((32'(ref_im) * 32'(mant_q2)) >>> 8) * 32'(mant_q2) >>> 8) <<< (2 * exp_q2);
    prod = 44'(diff_re) * 44'(t_re) + 44'(diff_im) * 44'(t_im);
    case (reg_index_pair)
      2'd1: scaled = 32'(prod >>> 15);
      2'd2: scaled = 32'(prod >>> 16);
      default: scaled = 32'(prod >>> 14);
    endcase
    if (ssp_dec_pair[1:0] != kept) run_next = 3'd0;
    else run_next = (run == 3'd7) ? 3'd7 : run + 3'd1;
    if (ssp_dec_blank || (reg_tim_info_en && run_next >= reg_tim_info_run)) err = 16'sd0;
    else if (scaled > 32'sd32767) err = 16'sd32767;
    else if (scaled < -32'sd32767) err = -16'sd32767;
    else err = scaled[15:0];
    inc = (32'(err) <<< 14) >>> ((sync_gear || sync_lost) ? reg_tim_ki_trk : reg_tim_ki_acq);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_re <= 18'sd0;
      ref_im <= 18'sd0;
      kept   <= 2'd0;
      run    <= 3'd0;
    end else if (ssp_dec_valid) begin
      ref_re <= 18'(19'(ref_re) + ((19'($signed(ssp_yon_re)) - 19'(ref_re)) >>> reg_tim_info_shift));
      ref_im <= 18'(19'(ref_im) + ((19'($signed(ssp_yon_im)) - 19'(ref_im)) >>> reg_tim_info_shift));
      kept   <= ssp_dec_pair[3:2];
      run    <= run_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inc_last     <= 32'sd0;
      since_strobe <= 5'd31;
    end else if (ssp_dec_valid) begin
      inc_last     <= inc;
      since_strobe <= 5'd1;
    end else if (since_strobe != 5'd31) begin
      since_strobe <= since_strobe + 5'd1;
    end
  end

  // Premise of the proof: strobes at least GAP clocks apart
  m_strobe_gap :
  assume property (@(posedge clk) disable iff (!rst_n) ssp_dec_valid |-> since_strobe >= GAP);

  a_tint_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      $signed(sync_timing_int) <= 32'(INT_MAX) && $signed(sync_timing_int) >= 32'(INT_MIN))
  else $error("timing integrator outside its 26-bit range");

  a_tint_clear :
  assert property (@(posedge clk) disable iff (!rst_n) tloop_clear |=> sync_timing_int == 0)
  else $error("timing integrator not cleared");

  a_tint_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      !tloop_clear && tloop_load |=> sync_timing_int == 32'($signed($past(tloop_load_value))))
  else $error("timing integrator not loaded");

  // every move is the saturated sum of the last increment
  a_tint_move :
  assert property (@(posedge clk) disable iff (!rst_n)
      !tloop_clear && !tloop_load ##1 sync_timing_int != $past(sync_timing_int)
      |-> sync_timing_int == sat_int(33'($signed($past(sync_timing_int))) + 33'(inc_last)))
  else $error("timing integrator moved other than by its saturated increment");

  a_tint_applied :
  assert property (@(posedge clk) disable iff (!rst_n)
      ssp_dec_valid && keep ##1 keep [* LATENCY - 1]
      |=> sync_timing_int == sat_int(33'($signed($past(sync_timing_int))) + 33'(inc_last)))
  else $error("timing increment not applied nine clocks after its strobe");

endmodule

module pcpm_sync_cov (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] sync_state,
    input logic       sync_hyp_sel,
    input logic       sync_carrier_lock,
    input logic       sync_timing_lock,
    input logic       sync_trellis_lock
);

  localparam logic [2:0] IDLE = 3'd0;
  localparam logic [2:0] SEARCH = 3'd1;
  localparam logic [2:0] FINE = 3'd2;
  localparam logic [2:0] PLL = 3'd3;
  localparam logic [2:0] VERIFY = 3'd4;
  localparam logic [2:0] TRACK = 3'd5;
  localparam logic [2:0] LOST = 3'd6;

  // Acquisition state transitions
  c_sync_idle_search :
  cover property (@(posedge clk) disable iff (!rst_n)
      $past(sync_state) == IDLE && sync_state == SEARCH);

  c_sync_search_fine :
  cover property (@(posedge clk) disable iff (!rst_n)
      $past(sync_state) == SEARCH && sync_state == FINE);

  c_sync_fine_pll :
  cover property (@(posedge clk) disable iff (!rst_n)
      $past(sync_state) == FINE && sync_state == PLL);

  c_sync_pll_verify :
  cover property (@(posedge clk) disable iff (!rst_n)
      $past(sync_state) == PLL && sync_state == VERIFY);

  // A switch in VERIFY starts the window again in VERIFY
  c_sync_verify_restart :
  cover property (@(posedge clk) disable iff (!rst_n)
      $past(sync_state) == VERIFY && sync_state == VERIFY && $changed(sync_hyp_sel));

  c_sync_verify_track :
  cover property (@(posedge clk) disable iff (!rst_n)
      $past(sync_state) == VERIFY && sync_state == TRACK);

  c_sync_verify_search :
  cover property (@(posedge clk) disable iff (!rst_n)
      $past(sync_state) == VERIFY && sync_state == SEARCH);

  c_sync_track_lost :
  cover property (@(posedge clk) disable iff (!rst_n)
      $past(sync_state) == TRACK && sync_state == LOST);

  c_sync_lost_track :
  cover property (@(posedge clk) disable iff (!rst_n)
      $past(sync_state) == LOST && sync_state == TRACK);

  c_sync_lost_search :
  cover property (@(posedge clk) disable iff (!rst_n)
      $past(sync_state) == LOST && sync_state == SEARCH);

  c_sync_fine_search :
  cover property (@(posedge clk) disable iff (!rst_n)
      $past(sync_state) == FINE && sync_state == SEARCH);

  c_sync_pll_search :
  cover property (@(posedge clk) disable iff (!rst_n)
      $past(sync_state) == PLL && sync_state == SEARCH);

  c_sync_track_search :
  cover property (@(posedge clk) disable iff (!rst_n)
      $past(sync_state) == TRACK && sync_state == SEARCH);

  c_sync_search_idle :
  cover property (@(posedge clk) disable iff (!rst_n)
      $past(sync_state) == SEARCH && sync_state == IDLE);

  c_sync_fine_idle :
  cover property (@(posedge clk) disable iff (!rst_n)
      $past(sync_state) == FINE && sync_state == IDLE);

  c_sync_pll_idle :
  cover property (@(posedge clk) disable iff (!rst_n)
      $past(sync_state) == PLL && sync_state == IDLE);

  c_sync_verify_idle :
  cover property (@(posedge clk) disable iff (!rst_n)
      $past(sync_state) == VERIFY && sync_state == IDLE);

  c_sync_track_idle :
  cover property (@(posedge clk) disable iff (!rst_n)
      $past(sync_state) == TRACK && sync_state == IDLE);

  c_sync_lost_idle :
  cover property (@(posedge clk) disable iff (!rst_n)
      $past(sync_state) == LOST && sync_state == IDLE);

  // Hypothesis switches
  c_sync_hyp_pll :
  cover property (@(posedge clk) disable iff (!rst_n)
      $past(sync_state) == PLL && $changed(sync_hyp_sel));

  c_sync_hyp_verify :
  cover property (@(posedge clk) disable iff (!rst_n)
      $past(sync_state) == VERIFY && $changed(sync_hyp_sel));

  // Lock flags
  c_sync_car_rise :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(sync_carrier_lock));

  c_sync_car_fall :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(sync_carrier_lock));

  c_sync_tim_rise :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(sync_timing_lock));

  c_sync_tim_fall :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(sync_timing_lock));

  c_sync_trl_rise :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(sync_trellis_lock));

  c_sync_trl_fall :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(sync_trellis_lock));

endmodule

module pcpm_sync_ctrl_cov (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] ctrl_state,
    input logic       ctrl_res_switch,
    input logic       ctrl_drift_restart
);

  // A strong report in FINE keeps the hypothesis
  c_sync_hyp_fine :
  cover property (@(posedge clk) disable iff (!rst_n) ctrl_state == 3'd2 && ctrl_res_switch);

  // The frequency check restarts a verify window
  c_sync_verify_drift :
  cover property (@(posedge clk) disable iff (!rst_n) ctrl_drift_restart);

endmodule

// ============================================================================
// Settling guard of the loss statistic
// ============================================================================
module pcpm_sync_stat_chk (
    input logic              clk,
    input logic              rst_n,
    input logic              srch_inc_valid,
    input logic              srch_inc_mark,
    input logic        [6:0] stat_guard_count,
    input logic        [9:0] stat_guard_space,
    input logic              stat_floor_s0,
    input logic              stat_inc_valid_s0,
    input logic signed [22:0] stat_hold_inc,
    input logic signed [22:0] stat_inc,
    input logic signed [22:0] stat_floor_value_s0
);

  // The counts start together and fall together, so a guard never outlasts
  // its spacing and at most 32 of every 512 increments are guarded
  a_stat_guard_space :
  assert property (@(posedge clk) disable iff (!rst_n)
      stat_guard_count <= 7'd32 && (stat_guard_count == 7'd0 || stat_guard_space >= 10'd480 + stat_guard_count))
  else $error("settling guard longer than its spacing");

  a_stat_mark_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(srch_inc_valid && srch_inc_mark))
  else $error("an increment both kept and marked");

  // A guarded increment only ever rises, and to -T at most
  a_stat_floor :
  assert property (@(posedge clk) disable iff (!rst_n)
      stat_inc_valid_s0 && stat_floor_s0 |-> stat_hold_inc == stat_floor_value_s0 && stat_inc <= stat_hold_inc)
  else $error("guarded increment below the unguarded one");

  c_stat_guard_floor :
  cover property (@(posedge clk) disable iff (!rst_n) stat_inc_valid_s0 && stat_floor_s0);

endmodule

bind pcpm_sync pcpm_sync_chk u_sync_chk (.*);
bind pcpm_sync_stat pcpm_sync_stat_chk u_stat_chk (.*);
bind pcpm_sync_ctrl pcpm_sync_ctrl_cov u_ctrl_cov (.*);
bind pcpm_sync pcpm_sync_cov u_sync_cov (.*);
bind pcpm_sync_tloop pcpm_sync_tloop_chk u_tloop_chk (.*);
bind pcpm_sync_tloop pcpm_sync_tloop_int_chk u_tloop_int_chk (.*);

// ============================================================================
// Symbol mark table of the trellis lock
// ============================================================================
module pcpm_sync_mark_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       ssp_rot_valid,
    input logic [7:0] ssp_rot_sym_id,
    input logic       vit_metric_valid,
    input logic [7:0] vit_metric_sym_id,
    input logic       sync_tim_mark_s1,
    input logic       tloop_err_valid
);

  logic [7:0] tag    [16];
  logic       written[16];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (written[k]) written[k] <= 1'b0;
    end else if (ssp_rot_valid) begin
      tag[ssp_rot_sym_id[3:0]]     <= ssp_rot_sym_id;
      written[ssp_rot_sym_id[3:0]] <= 1'b1;
    end
  end

  a_sync_mark_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      vit_metric_valid && written[vit_metric_sym_id[3:0]]
      |-> tag[vit_metric_sym_id[3:0]] == vit_metric_sym_id)
  else $error("pcpm_sync: mark entry of symbol %0d last written by another tag",
              vit_metric_sym_id);

  // The mark pipe of the timing lock value follows the timing loop's own
  // latency from the decided strobe to its error value
  a_sync_tim_mark_step :
  assert property (@(posedge clk) disable iff (!rst_n) sync_tim_mark_s1 |-> tloop_err_valid)
  else $error("pcpm_sync: timing lock mark out of step with the timing error");

endmodule

bind pcpm_sync pcpm_sync_mark_chk u_sync_mark_chk (.*);

// ============================================================================
// Amplitude mean of the threshold scale
// ============================================================================
module pcpm_sync_amp_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        amp_clear,
    input logic        amp_track,
    input logic        amp_valid_s0,
    input logic        amp_valid_s1,
    input logic        amp_valid_s2,
    input logic        amp_valid_s3,
    input logic        amp_valid_s4,
    input logic [ 3:0] amp_gear,
    input logic [27:0] amp_mean_q
);

  localparam logic [3:0] GEAR_FIRST = 4'd6;
  localparam logic [3:0] GEAR_LAST = 4'd12;

  // One estimate in flight at a time, so each difference is taken from the
  // mean that its update adds to
  a_amp_one_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0({amp_valid_s0, amp_valid_s1, amp_valid_s2, amp_valid_s3, amp_valid_s4}))
  else $error("pcpm_sync_amp: two estimates in flight");

  // Estimates of TRACK only
  a_amp_track_only :
  assert property (@(posedge clk) disable iff (!rst_n) amp_valid_s0 |-> $past(amp_track))
  else $error("pcpm_sync_amp: estimate taken outside TRACK");

  // The mean moves only with an update or a clear
  a_amp_mean_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      $changed(amp_mean_q) |-> $past(amp_valid_s4 || amp_clear))
  else $error("pcpm_sync_amp: mean moved without an update");

  // The gear stays within its range once cleared and steps by one
  a_amp_gear_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(amp_clear && rst_n) |-> amp_gear == GEAR_FIRST)
  else $error("pcpm_sync_amp: gear %0d after a clear", amp_gear);

  a_amp_gear_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$past(amp_clear) && $changed(amp_gear) |-> amp_gear == $past(amp_gear) + 4'd1 && amp_gear <= GEAR_LAST)
  else $error("pcpm_sync_amp: gear stepped from %0d to %0d", $past(amp_gear), amp_gear);

endmodule

bind pcpm_sync_amp pcpm_sync_amp_chk u_sync_amp_chk (.*);

// ============================================================================
// Acquisition mean and the input-ratio floor
// ============================================================================
module pcpm_sync_floor_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        amp_valid_s0,
    input logic        amp_valid_s1,
    input logic        amp_valid_s2,
    input logic        acq_valid_s0,
    input logic        acq_valid_s1,
    input logic        acq_valid_s2,
    input logic        acq_valid_s3,
    input logic        acq_valid_s4,
    input logic [ 1:0] reg_index_pair,
    input logic [15:0] reg_car_on,
    input logic [15:0] reg_car_off,
    input logic [15:0] reg_trl_on,
    input logic [15:0] reg_trl_off,
    input logic [15:0] reg_res_switch,
    input logic [15:0] reg_tim_on,
    input logic [15:0] reg_tim_off,
    input logic [15:0] amp_car_on,
    input logic [15:0] amp_car_off,
    input logic [15:0] amp_trl_on,
    input logic [15:0] amp_trl_off,
    input logic [15:0] amp_res_switch,
    input logic [15:0] amp_tim_on,
    input logic [15:0] amp_tim_off,
    input logic [15:0] amp_ref,
    input logic [15:0] floor_amp,
    input logic [15:0] acq_clamp,
    input logic [ 5:0] floor_step,
    input logic        floor_small,
    input logic [15:0] floor_den,
    input logic [15:0] floor_rem,
    input logic [14:0] floor_root,
    input logic [15:0] floor_root_rem,
    input logic [15:0] floor_scale
);

  localparam logic [15:0] ONE = 16'h8000;
  // Register, floor, A_f, clamp, acquisition scale and timing thresholds
  // each take up to 12 clocks in turn
  localparam int SETTLE = 40;

  // The two means share the magnitude stages, so at most one estimate is in
  // them, and one acquisition estimate is in flight at a time
  a_acq_shared_stages :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0({amp_valid_s0, acq_valid_s0}) && $onehot0({amp_valid_s1, acq_valid_s1})
      && $onehot0({amp_valid_s2, acq_valid_s2}))
  else $error("pcpm_sync_amp: estimates of both means in the magnitude stages");

  a_acq_one_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0({acq_valid_s0, acq_valid_s1, acq_valid_s2, acq_valid_s3, acq_valid_s4}))
  else $error("pcpm_sync_amp: two acquisition estimates in flight");

  // Floor iteration
  a_floor_range :
  assert property (@(posedge clk) disable iff (!rst_n) floor_scale <= ONE)
  else $error("pcpm_sync_amp: floor 0x%04x above 1.0", floor_scale);

  a_floor_div_rem :
  assert property (@(posedge clk) disable iff (!rst_n)
      !floor_small && floor_step >= 6'd1 && floor_step <= 6'd31 |-> floor_rem < floor_den)
  else $error("pcpm_sync_amp: division remainder %0d not below %0d", floor_rem, floor_den);

  a_floor_root_rem :
  assert property (@(posedge clk) disable iff (!rst_n)
      floor_step >= 6'd31 && floor_step <= 6'd46 |-> {1'b0, floor_root_rem} <= {floor_root, 2'b00})
  else $error("pcpm_sync_amp: root remainder %0d above twice the root %0d", floor_root_rem, floor_root);

  a_floor_small_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      floor_step == 6'd46 && floor_small |=> floor_scale == ONE)
  else $error("pcpm_sync_amp: floor 0x%04x at or below the reference ratio", floor_scale);

  // The clamp never exceeds the reference of the pair one clock before
  a_acq_clamp_ref :
  assert property (@(posedge clk) disable iff (!rst_n) acq_clamp <= $past(amp_ref))
  else $error("pcpm_sync_amp: clamped amplitude %0d above the reference %0d", acq_clamp, $past(amp_ref));

  // At a floor of 1.0 every scaled value equals its register once settled
  a_floor_one_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      (floor_scale == ONE && $stable(reg_car_on) && $stable(reg_car_off) && $stable(reg_trl_on)
       && $stable(reg_trl_off) && $stable(reg_res_switch) && $stable(reg_tim_on) && $stable(reg_tim_off)
       && $stable(reg_index_pair)) [* SETTLE]
      |-> amp_car_on == reg_car_on && amp_car_off == reg_car_off && amp_trl_on == reg_trl_on
          && amp_trl_off == reg_trl_off && amp_res_switch == reg_res_switch && floor_amp == amp_ref
          && acq_clamp == amp_ref && amp_tim_on == reg_tim_on && amp_tim_off == reg_tim_off)
  else $error("pcpm_sync_amp: a scaled value differs from its register at a floor of 1.0");

endmodule

bind pcpm_sync_amp pcpm_sync_floor_chk u_sync_floor_chk (.*);

// ============================================================================
// Loop scale
// ============================================================================
module pcpm_sync_loop_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] amp_ref,
    input logic [15:0] loop_clamp,
    input logic [ 8:0] amp_scale_mant,
    input logic [ 1:0] amp_scale_exp
);

  localparam int SETTLE = 40;

  // A pass of 18 clocks and the normalization follow A_l within 38 clocks
  int unsigned equal_run;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) equal_run <= 0;
    else if (loop_clamp != amp_ref) equal_run <= 0;
    else if (equal_run < SETTLE) equal_run <= equal_run + 1;
  end

  // At the reference amplitude the scale is exactly one
  a_loop_unity :
  assert property (@(posedge clk) disable iff (!rst_n)
      equal_run == SETTLE |-> amp_scale_mant == 9'd256 && amp_scale_exp == 2'd0)
  else $error("pcpm_sync_amp: loop scale %0d * 2^%0d with A_l = A_n", amp_scale_mant, amp_scale_exp);

  a_loop_mant_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      amp_scale_mant[8] && amp_scale_exp != 2'd3)
  else $error("pcpm_sync_amp: loop scale mantissa %0d exponent %0d", amp_scale_mant, amp_scale_exp);

  c_loop_scaled :
  cover property (@(posedge clk) disable iff (!rst_n) amp_scale_exp != 2'd0);

endmodule

bind pcpm_sync_amp pcpm_sync_loop_chk u_sync_loop_chk (.*);

// ============================================================================
// Scaled timing reference
// ============================================================================
module pcpm_sync_tref_chk (
    input logic               clk,
    input logic               rst_n,
    input logic        [ 8:0] amp_scale_mant,
    input logic        [ 1:0] amp_scale_exp,
    input logic signed [17:0] ted_ref_re,
    input logic signed [17:0] ted_ref_im,
    input logic signed [23:0] ted_t_re,
    input logic signed [23:0] ted_t_im
);

  wire unity = amp_scale_mant == 9'd256 && amp_scale_exp == 2'd0;

  // A scale of one leaves the reference exactly as it is
  a_tref_unity :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n, 2) && $past(rst_n) && $past(unity, 2) && $past(unity, 1) && $stable(ted_ref_re) && $stable(ted_ref_im)
      && $past(ted_ref_re, 1) == $past(ted_ref_re, 2) && $past(ted_ref_im, 1) == $past(ted_ref_im, 2)
      |-> ted_t_re == 24'(ted_ref_re) && ted_t_im == 24'(ted_ref_im))
  else $error("pcpm_sync_ted: scaled reference %0d, %0d against R %0d, %0d at a scale of one",
              ted_t_re, ted_t_im, ted_ref_re, ted_ref_im);

endmodule

bind pcpm_sync_ted pcpm_sync_tref_chk u_sync_tref_chk (.*);

// ============================================================================
// LOST load
// ============================================================================
module pcpm_sync_lost_load_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        ctrl_enter_lost,
    input logic        ctrl_tim_long,
    input logic [25:0] ctrl_tim_int,
    input logic [25:0] ctrl_tim_hist4,
    input logic        ctrl_tim_load,
    input logic [25:0] ctrl_tim_load_value,
    input logic        ctrl_enter_search,
    input logic        ctrl_restart,
    input logic        ctrl_lost_pull,
    input logic        ctrl_lost_young,
    input logic        ctrl_tim_clear,
    input logic        ctrl_tim_run,
    input logic [ 2:0] ctrl_state
);

  localparam logic [2:0] LOST = 3'd6;

  // Settled lock takes the oldest copy
  a_lost_load_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_enter_lost && ctrl_tim_long |=> ctrl_tim_load && ctrl_tim_load_value == $past(ctrl_tim_hist4))
  else $error("pcpm_sync_ctrl: LOST of a settled lock did not load the oldest copy");

  // Young lock takes the current mean
  a_lost_load_young :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_enter_lost && !ctrl_tim_long |=> ctrl_tim_load && ctrl_tim_load_value == $past(ctrl_tim_int))
  else $error("pcpm_sync_ctrl: LOST of a young lock did not load the current mean");

  // Timeout clears the loop of a young lock
  a_lost_timeout_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_enter_search && ctrl_state == LOST && !ctrl_restart |=> ctrl_tim_clear == $past(ctrl_lost_young))
  else $error("pcpm_sync_ctrl: LOST timeout clear does not follow the class of the lock");

  // Loop stopped in LOST unless it pulls
  a_lost_loop_stopped :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_state == LOST && ctrl_tim_run && !ctrl_tim_load |-> ctrl_lost_pull)
  else $error("pcpm_sync_ctrl: timing loop runs in a LOST that does not pull");

endmodule

bind pcpm_sync_ctrl pcpm_sync_lost_load_chk u_lost_load_chk (.*);
