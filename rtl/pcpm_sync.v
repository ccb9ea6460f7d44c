// ============================================================================
// pcpm_sync.v : timing loop, lock detectors and acquisition
// ============================================================================

`default_nettype none

module pcpm_sync (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        reg_enable,
    input  wire        reg_acq_restart,
    input  wire        reg_commit_acq,
    input  wire [ 1:0] reg_index_pair,
    input  wire [ 4:0] reg_tim_kp_acq,
    input  wire [ 4:0] reg_tim_ki_acq,
    input  wire [ 4:0] reg_tim_kp_trk,
    input  wire [ 4:0] reg_tim_ki_trk,
    input  wire        reg_tim_info_en,
    input  wire [ 2:0] reg_tim_info_run,
    input  wire [ 2:0] reg_tim_info_shift,
    input  wire [ 6:0] reg_cic_factor,
    input  wire [ 1:0] reg_hb_mode,
    input  wire        reg_step_enable,
    input  wire [23:0] reg_farrow_step_hi,
    input  wire        fs_hunt_long,
    input  wire        fs_frame_locked,
    input  wire        fs_alias_held,
    input  wire        fs_frames_held,
    input  wire        qm_pn_sync,
    input  wire [15:0] reg_coarse_step,
    input  wire [15:0] reg_fine_step,
    input  wire [15:0] reg_pll_dwell,
    input  wire [15:0] reg_verify_win,
    input  wire [15:0] reg_lost_timeout,
    input  wire [15:0] reg_lost_win,
    input  wire [ 3:0] reg_car_win,
    input  wire [ 3:0] reg_tim_win,
    input  wire [ 3:0] reg_trl_win,
    input  wire [15:0] reg_car_on,
    input  wire [15:0] reg_car_off,
    input  wire [15:0] reg_tim_on,
    input  wire [15:0] reg_tim_off,
    input  wire [15:0] reg_trl_on,
    input  wire [15:0] reg_trl_off,
    input  wire [15:0] reg_res_switch,
    input  wire [15:0] reg_verify_peak,
    input  wire [15:0] reg_verify_res,
    input  wire [15:0] reg_fll_settle,
    input  wire        reg_hold_enable,
    input  wire [ 3:0] reg_hold_level,
    input  wire        ssp_dec_valid,
    input  wire [ 3:0] ssp_dec_pair,
    input  wire [17:0] ssp_yon_re,
    input  wire [17:0] ssp_yon_im,
    input  wire [17:0] ssp_ye_re,
    input  wire [17:0] ssp_ye_im,
    input  wire [17:0] ssp_yl_re,
    input  wire [17:0] ssp_yl_im,
    input  wire        ssp_dec_blank,
    input  wire        mf_dec_valid,
    input  wire [ 3:0] mf_dec_phase,
    input  wire        ssp_srch_valid,
    input  wire        ssp_rot_valid,
    // The upper tag bits are read only by the bound checker
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ 7:0] ssp_rot_sym_id,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire        ssp_rot_blank,
    input  wire        srch_done,
    input  wire [ 3:0] srch_index,
    input  wire        srch_hyp,
    input  wire [35:0] srch_contrast,
    input  wire        srch_inc_valid,
    input  wire [19:0] srch_peak_inc,
    input  wire [19:0] srch_res_inc,
    input  wire        srch_inc_blank,
    input  wire [31:0] nco_freq,
    input  wire        vit_res_valid,
    input  wire        vit_res_winner,
    input  wire [23:0] vit_res_margin,
    input  wire        vit_metric_valid,
    input  wire [19:0] vit_metric_inc,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ 7:0] vit_metric_sym_id,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [ 2:0] sync_state,
    output wire        sync_dc_freeze,
    output wire        sync_pll_en,
    output wire        sync_gear,
    output wire        sync_freq_hold,
    output wire        sync_loop_clear,
    output wire [ 1:0] sync_srch_mode,
    output wire        sync_srch_start,
    output wire        sync_freq_load,
    output wire [31:0] sync_freq_word,
    output wire        sync_fll_en,
    output wire        sync_alias_mark,
    output wire [ 8:0] sync_scale_mant,
    output wire [ 1:0] sync_scale_exp,
    output wire [25:0] sync_timing_corr,
    output wire [31:0] sync_timing_int,
    output wire        sync_slip,
    output wire        sync_hyp_sel,
    output wire        sync_out_en,
    output wire        sync_lost,
    output wire        sync_carrier_lock,
    output wire        sync_timing_lock,
    output reg         sync_trellis_lock,
    output wire        sync_ev_lock,
    output wire        sync_ev_lost
);

  wire        ctrl_res_ok;
  wire        ctrl_det_clear;
  wire        ctrl_tim_clear;
  wire        ctrl_tim_load;
  wire [25:0] ctrl_tim_load_value;
  wire        ctrl_tim_run;
  wire [15:0] amp_car_on;
  wire [15:0] amp_car_off;
  wire [15:0] amp_trl_on;
  wire [15:0] amp_trl_off;
  wire [15:0] amp_res_switch;
  wire [15:0] amp_tim_on;
  wire [15:0] amp_tim_off;

  `include "pcpm_defs.vh"

  // ==========================================================================
  // Blank marks
  // ==========================================================================
  // A symbol with a blank mark updates no loop, lock detector or verify and
  // hold statistic
  wire sync_dec_kept = ssp_dec_valid & ~ssp_dec_blank;
  wire sync_inc_kept = srch_inc_valid & ~srch_inc_blank;

  // Mark of the timing lock value, in step with the two clocks from
  // ssp_dec_valid to tloop_err_valid
  reg  sync_tim_mark_s0;
  reg  sync_tim_mark_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_tim_mark_s0 <= 1'b0;
      sync_tim_mark_s1 <= 1'b0;
    end else begin
      sync_tim_mark_s0 <= ssp_dec_valid & ssp_dec_blank & ~ctrl_det_clear;
      sync_tim_mark_s1 <= sync_tim_mark_s0 & ~ctrl_det_clear;
    end
  end

  // Marks of the last 16 symbols for the trellis lock, by tag
  localparam integer MARKS = 1 << PCPM_MARK_AW;

  reg [MARKS-1:0] sync_mark;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_mark <= {MARKS{1'b0}};
    end else if (ssp_rot_valid) begin
      sync_mark[ssp_rot_sym_id[PCPM_MARK_AW-1:0]] <= ssp_rot_blank;
    end
  end

  wire        sync_metric_kept = vit_metric_valid & ~sync_mark[vit_metric_sym_id[PCPM_MARK_AW-1:0]];

  // ==========================================================================
  // Timing loop
  // ==========================================================================
  wire        tloop_err_valid;
  wire [19:0] tloop_err_abs;
  wire        tloop_hold;
  wire [25:0] tloop_mean_int;
  wire        tloop_mean_long;

  pcpm_sync_tloop u_tloop (
      .clk               (clk),
      .rst_n             (rst_n),
      .tloop_clear       (ctrl_tim_clear),
      .tloop_meas_clear  (ctrl_det_clear),
      .tloop_load        (ctrl_tim_load),
      .tloop_load_value  (ctrl_tim_load_value),
      .tloop_run         (ctrl_tim_run),
      .sync_gear         (sync_gear),
      .sync_lost         (sync_lost),
      .reg_index_pair    (reg_index_pair),
      .reg_tim_kp_acq    (reg_tim_kp_acq),
      .reg_tim_ki_acq    (reg_tim_ki_acq),
      .reg_tim_kp_trk    (reg_tim_kp_trk),
      .reg_tim_ki_trk    (reg_tim_ki_trk),
      .reg_tim_info_en   (reg_tim_info_en),
      .reg_tim_info_run  (reg_tim_info_run),
      .reg_tim_info_shift(reg_tim_info_shift),
      .amp_scale_mant    (sync_scale_mant),
      .amp_scale_exp     (sync_scale_exp),
      .ssp_dec_valid     (ssp_dec_valid),
      .ssp_dec_blank     (ssp_dec_blank),
      .ssp_dec_pair      (ssp_dec_pair),
      .ssp_yon_re        (ssp_yon_re),
      .ssp_yon_im        (ssp_yon_im),
      .ssp_ye_re         (ssp_ye_re),
      .ssp_ye_im         (ssp_ye_im),
      .ssp_yl_re         (ssp_yl_re),
      .ssp_yl_im         (ssp_yl_im),
      .tloop_err_valid   (tloop_err_valid),
      .tloop_err_abs     (tloop_err_abs),
      .sync_timing_corr  (sync_timing_corr),
      .sync_timing_int   (sync_timing_int),
      .tloop_mean_int    (tloop_mean_int),
      .tloop_mean_long   (tloop_mean_long),
      .tloop_hold        (tloop_hold)
  );

  // ==========================================================================
  // Hold on gated stretches
  // ==========================================================================
  // tloop_hold follows each strobe by one clock. The delayed copy lines up
  // with tloop_err_valid and stays with the last strobe for the trellis
  // detector.
  localparam integer RES_COUNT_W = 17;

  reg sync_dec_valid_s0;
  reg sync_hold_s1;
  reg signed [RES_COUNT_W-1:0] sync_res_count;

  wire signed [RES_COUNT_W:0] sync_res_base = vit_res_valid ? {(RES_COUNT_W + 1) {1'b0}} :
      {sync_res_count[RES_COUNT_W-1], sync_res_count};
  wire signed [RES_COUNT_W:0] sync_res_step = !sync_dec_valid_s0 ? {(RES_COUNT_W + 1) {1'b0}} :
      tloop_hold ? {{RES_COUNT_W{1'b0}}, 1'b1} : {(RES_COUNT_W + 1) {1'b1}};
  wire signed [RES_COUNT_W:0] sync_res_next = sync_res_base + sync_res_step;
  wire signed [RES_COUNT_W:0] sync_res_top = (1 <<< (RES_COUNT_W - 1)) - 1;

  // A report is passed on only when most strobes since the last one were
  // open
  wire sync_res_kept = vit_res_valid & sync_res_count[RES_COUNT_W-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_dec_valid_s0 <= 1'b0;
      sync_hold_s1      <= 1'b0;
      sync_res_count    <= {RES_COUNT_W{1'b0}};
    end else begin
      sync_dec_valid_s0 <= ssp_dec_valid;
      sync_hold_s1      <= tloop_hold;
      if (sync_res_next > sync_res_top) sync_res_count <= sync_res_top[RES_COUNT_W-1:0];
      else if (sync_res_next < -sync_res_top) sync_res_count <= -sync_res_top[RES_COUNT_W-1:0];
      else sync_res_count <= sync_res_next[RES_COUNT_W-1:0];
    end
  end

  // ==========================================================================
  // Timing integrator mean
  // ==========================================================================
  // History mean H. The controller's loop history takes it instead of I,
  // because I wanders widely at the threshold Eb/N0 and a single copy loaded
  // on entry to LOST can leave the sampling instant drifting through LOST.
  // One update per symbol tick, in two clocks: the difference, then the sum.
  localparam integer TIM_AVG_SHIFT = 6;
  localparam integer TIM_AVG_W = PCPM_TCORR_W + TIM_AVG_SHIFT;

  reg signed [TIM_AVG_W-1:0] sync_tim_avg;
  reg signed [TIM_AVG_W:0] sync_tim_diff;
  reg sync_tim_step;

  wire signed [TIM_AVG_W:0] sync_tim_scaled = {
    sync_timing_int[PCPM_TCORR_W-1], sync_timing_int[PCPM_TCORR_W-1:0], {TIM_AVG_SHIFT{1'b0}}
  };
  wire signed [TIM_AVG_W:0] sync_tim_avg_ext = {sync_tim_avg[TIM_AVG_W-1], sync_tim_avg};
  // The mean stays within the range of I, so the top bit of the sum only
  // repeats its sign
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [TIM_AVG_W:0] sync_tim_sum = sync_tim_avg_ext + (sync_tim_diff >>> TIM_AVG_SHIFT);
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_tim_avg  <= {TIM_AVG_W{1'b0}};
      sync_tim_diff <= {(TIM_AVG_W + 1) {1'b0}};
      sync_tim_step <= 1'b0;
    end else if (ctrl_tim_clear) begin
      sync_tim_avg  <= {TIM_AVG_W{1'b0}};
      sync_tim_step <= 1'b0;
    end else if (ctrl_tim_load) begin
      sync_tim_avg  <= {ctrl_tim_load_value, {TIM_AVG_SHIFT{1'b0}}};
      sync_tim_step <= 1'b0;
    end else begin
      sync_tim_step <= ssp_srch_valid;
      if (ssp_srch_valid) begin
        sync_tim_diff <= sync_tim_scaled - sync_tim_avg_ext;
      end
      if (sync_tim_step) begin
        sync_tim_avg <= sync_tim_sum[TIM_AVG_W-1:0];
      end
    end
  end

  // Once the coasting mean of the loop has a long window, the history takes
  // it instead: through a constant payload in frames the sync strobes steer
  // I alone, and I then carries the coasting mean's error many times over.
  wire [PCPM_TCORR_W-1:0] sync_tim_mean = tloop_mean_long ? tloop_mean_int :
      sync_tim_avg[TIM_AVG_W-1:TIM_AVG_SHIFT];

  // ==========================================================================
  // Carrier lock
  // ==========================================================================
  wire signed [17:0] sync_yon_re = ssp_yon_re;
  wire signed [17:0] sync_yon_im = ssp_yon_im;
  wire signed [19:0] sync_yon_re_ext = {{2{sync_yon_re[17]}}, sync_yon_re};
  wire signed [19:0] sync_yon_im_ext = {{2{sync_yon_im[17]}}, sync_yon_im};
  wire signed [19:0] sync_yon_im_abs = sync_yon_im[17] ? 20'sd0 - sync_yon_im_ext : sync_yon_im_ext;

  reg sync_car_valid_s0;
  reg [19:0] sync_car_value_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_car_valid_s0 <= 1'b0;
      sync_car_value_s0 <= 20'd0;
    end else begin
      sync_car_valid_s0 <= sync_dec_kept & ~ctrl_det_clear;
      if (ssp_dec_valid) sync_car_value_s0 <= sync_yon_re_ext - sync_yon_im_abs;
    end
  end

  pcpm_sync_lock #(
      .HIGH_GOOD(1)
  ) u_car_lock (
      .clk       (clk),
      .rst_n     (rst_n),
      .lock_clear(ctrl_det_clear),
      .lock_valid(sync_car_valid_s0 & ~tloop_hold),
      .lock_value(sync_car_value_s0),
      .lock_win  (reg_car_win),
      .lock_on   (amp_car_on),
      .lock_off  (amp_car_off),
      .lock_flag (sync_carrier_lock)
  );

  // ==========================================================================
  // Timing lock
  // ==========================================================================

  pcpm_sync_lock #(
      .HIGH_GOOD(0)
  ) u_tim_lock (
      .clk       (clk),
      .rst_n     (rst_n),
      .lock_clear(ctrl_det_clear),
      .lock_valid(tloop_err_valid & ~sync_tim_mark_s1 & ~sync_hold_s1),
      .lock_value(tloop_err_abs),
      .lock_win  (reg_tim_win),
      .lock_on   (amp_tim_on),
      .lock_off  (amp_tim_off),
      .lock_flag (sync_timing_lock)
  );

  // ==========================================================================
  // Trellis lock
  // ==========================================================================
  wire sync_trl_flag;

  pcpm_sync_lock #(
      .HIGH_GOOD(1)
  ) u_trl_lock (
      .clk       (clk),
      .rst_n     (rst_n),
      .lock_clear(ctrl_det_clear),
      .lock_valid(sync_metric_kept & ~sync_hold_s1),
      .lock_value(vit_metric_inc),
      .lock_win  (reg_trl_win),
      .lock_on   (amp_trl_on),
      .lock_off  (amp_trl_off),
      .lock_flag (sync_trl_flag)
  );

  // The resolver gate adds a flop behind the detector. The clear also drops
  // this flop to keep the output in step with the carrier and timing flags.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_trellis_lock <= 1'b0;
    end else begin
      sync_trellis_lock <= sync_trl_flag & ctrl_res_ok & ~ctrl_det_clear;
    end
  end

  // ==========================================================================
  // Signal amplitude and the scaled thresholds
  // ==========================================================================
  wire [17:0] amp_verify_peak;
  wire [17:0] amp_verify_res;
  wire [ 3:0] amp_hold_level;

  pcpm_sync_amp u_amp (
      .clk            (clk),
      .rst_n          (rst_n),
      .amp_clear      ((sync_state != PCPM_ACQ_TRACK) | reg_acq_restart | reg_commit_acq),
      .amp_track      (sync_state == PCPM_ACQ_TRACK),
      .amp_acq_clear  ((sync_state == PCPM_ACQ_IDLE) | (sync_state == PCPM_ACQ_TRACK)
          | (sync_state == PCPM_ACQ_STEP)
          | reg_acq_restart | reg_commit_acq),
      .reg_index_pair (reg_index_pair),
      .reg_cic_factor (reg_cic_factor),
      .reg_hb_mode    (reg_hb_mode),
      .reg_farrow_step_hi(reg_farrow_step_hi),
      .reg_verify_peak(reg_verify_peak),
      .reg_verify_res (reg_verify_res),
      .reg_hold_level (reg_hold_level),
      .reg_car_on     (reg_car_on),
      .reg_car_off    (reg_car_off),
      .reg_trl_on     (reg_trl_on),
      .reg_trl_off    (reg_trl_off),
      .reg_res_switch (reg_res_switch),
      .reg_tim_on     (reg_tim_on),
      .reg_tim_off    (reg_tim_off),
      .ssp_dec_valid  (ssp_dec_valid),
      .ssp_dec_blank  (ssp_dec_blank),
      .ssp_yon_re     (ssp_yon_re),
      .ssp_yon_im     (ssp_yon_im),
      .amp_verify_peak(amp_verify_peak),
      .amp_verify_res (amp_verify_res),
      .amp_hold_level (amp_hold_level),
      .amp_car_on     (amp_car_on),
      .amp_car_off    (amp_car_off),
      .amp_trl_on     (amp_trl_on),
      .amp_trl_off    (amp_trl_off),
      .amp_res_switch (amp_res_switch),
      .amp_tim_on     (amp_tim_on),
      .amp_tim_off    (amp_tim_off),
      .amp_scale_mant (sync_scale_mant),
      .amp_scale_exp  (sync_scale_exp)
  );

  // ==========================================================================
  // Carrier alias of the decided stream
  // ==========================================================================
  wire       sync_alias_seen;
  wire [3:0] sync_alias_error;
  wire       sync_alias_run = (sync_state == PCPM_ACQ_PLL) | (sync_state == PCPM_ACQ_VERIFY)
                            | (sync_state == PCPM_ACQ_TRACK);

  pcpm_sync_alias u_alias (
      .clk           (clk),
      .rst_n         (rst_n),
      .reg_index_pair(reg_index_pair),
      .alias_run     (sync_alias_run),
      .alias_track   (sync_state == PCPM_ACQ_TRACK),
      .mf_dec_valid  (mf_dec_valid),
      .mf_dec_phase  (mf_dec_phase),
      .alias_mark    (sync_alias_mark),
      .alias_seen    (sync_alias_seen),
      .alias_error   (sync_alias_error)
  );

  // ==========================================================================
  // Acquisition controller
  // ==========================================================================
  pcpm_sync_ctrl u_ctrl (
      .clk                (clk),
      .rst_n              (rst_n),
      .reg_enable         (reg_enable),
      .reg_acq_restart    (reg_acq_restart),
      .reg_commit_acq     (reg_commit_acq),
      .reg_coarse_step    (reg_coarse_step),
      .reg_fine_step      (reg_fine_step),
      .reg_pll_dwell      (reg_pll_dwell),
      .reg_verify_win     (reg_verify_win),
      .reg_lost_timeout   (reg_lost_timeout),
      .reg_lost_win       (reg_lost_win),
      .reg_res_switch     (amp_res_switch),
      .amp_verify_peak    (amp_verify_peak),
      .amp_verify_res     (amp_verify_res),
      .reg_fll_settle     (reg_fll_settle),
      .reg_hold_enable    (reg_hold_enable),
      .amp_hold_level     (amp_hold_level),
      .ssp_srch_valid     (ssp_srch_valid),
      .srch_done          (srch_done),
      .srch_index         (srch_index),
      .srch_hyp           (srch_hyp),
      .srch_contrast      (srch_contrast),
      .srch_inc_valid     (sync_inc_kept),
      .srch_inc_mark      (srch_inc_valid & srch_inc_blank),
      .srch_peak_inc      (srch_peak_inc),
      .srch_res_inc       (srch_res_inc),
      .nco_freq           (nco_freq),
      .ctrl_tim_int       (sync_tim_mean),
      .ctrl_tim_long      (tloop_mean_long),
      .reg_step_enable    (reg_step_enable),
      .reg_farrow_step_hi (reg_farrow_step_hi),
      .fs_hunt_long       (fs_hunt_long),
      .fs_frame_locked    (fs_frame_locked),
      .fs_alias_held      (fs_alias_held),
      .fs_frames_held     (fs_frames_held),
      .qm_pn_sync         (qm_pn_sync),
      .alias_seen         (sync_alias_seen),
      .alias_error        (sync_alias_error),
      .ctrl_tim_corr      (sync_timing_corr),
      .vit_res_valid      (sync_res_kept),
      .vit_res_winner     (vit_res_winner),
      .vit_res_margin     (vit_res_margin),
      .ctrl_car_lock      (sync_carrier_lock),
      .ctrl_tim_lock      (sync_timing_lock),
      .ctrl_trl_lock      (sync_trellis_lock),
      .sync_state         (sync_state),
      .sync_dc_freeze     (sync_dc_freeze),
      .sync_pll_en        (sync_pll_en),
      .sync_gear          (sync_gear),
      .sync_freq_hold     (sync_freq_hold),
      .sync_loop_clear    (sync_loop_clear),
      .sync_srch_mode     (sync_srch_mode),
      .sync_srch_start    (sync_srch_start),
      .sync_freq_load     (sync_freq_load),
      .sync_freq_word     (sync_freq_word),
      .sync_fll_en        (sync_fll_en),
      .sync_slip          (sync_slip),
      .sync_hyp_sel       (sync_hyp_sel),
      .sync_out_en        (sync_out_en),
      .sync_lost          (sync_lost),
      .sync_ev_lock       (sync_ev_lock),
      .sync_ev_lost       (sync_ev_lost),
      .ctrl_res_ok        (ctrl_res_ok),
      .ctrl_det_clear     (ctrl_det_clear),
      .ctrl_tim_clear     (ctrl_tim_clear),
      .ctrl_tim_load      (ctrl_tim_load),
      .ctrl_tim_load_value(ctrl_tim_load_value),
      .ctrl_tim_run       (ctrl_tim_run)
  );

endmodule

`default_nettype wire
