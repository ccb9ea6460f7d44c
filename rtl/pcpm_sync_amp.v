// ============================================================================
// pcpm_sync_amp.v : signal amplitude means and the scaled thresholds
// ============================================================================

`default_nettype none

module pcpm_sync_amp (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        amp_clear,
    input  wire        amp_track,
    input  wire        amp_acq_clear,
    input  wire [ 1:0] reg_index_pair,
    input  wire [ 6:0] reg_cic_factor,
    input  wire [ 1:0] reg_hb_mode,
    input  wire [23:0] reg_farrow_step_hi,
    input  wire [15:0] reg_verify_peak,
    input  wire [15:0] reg_verify_res,
    input  wire [ 3:0] reg_hold_level,
    input  wire [15:0] reg_car_on,
    input  wire [15:0] reg_car_off,
    input  wire [15:0] reg_trl_on,
    input  wire [15:0] reg_trl_off,
    input  wire [15:0] reg_res_switch,
    input  wire [15:0] reg_tim_on,
    input  wire [15:0] reg_tim_off,
    input  wire        ssp_dec_valid,
    input  wire        ssp_dec_blank,
    input  wire [17:0] ssp_yon_re,
    input  wire [17:0] ssp_yon_im,
    output reg  [17:0] amp_verify_peak,
    output reg  [17:0] amp_verify_res,
    output reg  [ 3:0] amp_hold_level,
    output reg  [15:0] amp_car_on,
    output reg  [15:0] amp_car_off,
    output reg  [15:0] amp_trl_on,
    output reg  [15:0] amp_trl_off,
    output reg  [15:0] amp_res_switch,
    output reg  [15:0] amp_tim_on,
    output reg  [15:0] amp_tim_off,
    output reg  [ 8:0] amp_scale_mant,
    output reg  [ 1:0] amp_scale_exp,
    output reg         amp_quiet
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam integer MAG_W = 16;
  localparam integer FRAC_W = 12;
  localparam integer MEAN_W = MAG_W + FRAC_W;
  localparam integer DIFF_W = MEAN_W + 1;
  localparam integer REF_W = 16;
  localparam integer REF_SHIFT = 15;
  localparam integer SCALE_W = MAG_W + REF_W - REF_SHIFT;
  localparam integer SCALE_FRAC = 15;
  localparam integer GEAR_W = 4;
  localparam [GEAR_W-1:0] GEAR_FIRST = 4'd6;
  localparam [GEAR_W-1:0] GEAR_LAST = 4'd12;
  localparam integer GEAR_COUNT_W = 11;
  localparam [MAG_W-1:0] MAG_MAX = {MAG_W{1'b1}};
  localparam integer ACQ_SHIFT = 6;
  localparam integer RATIO_W = 16;
  localparam integer QUOT_W = 30;
  localparam integer ROOT_W = 15;
  localparam integer FLOOR_W = 16;
  localparam [FLOOR_W-1:0] FLOOR_ONE = 16'h8000;
  localparam [RATIO_W-1:0] RATIO_REF = 16'd80;
  localparam integer STEP_W = 6;
  localparam [STEP_W-1:0] STEP_DIV_LAST = 6'd30;
  localparam [STEP_W-1:0] STEP_ROOT_LAST = 6'd45;
  localparam [STEP_W-1:0] STEP_WRITE = 6'd46;

  // Reference amplitude A_n of each index pair and its reciprocal
  // ceil(2^30 / A_n), so that a mean of A_n gives a scale of exactly 1.0.
  // A_n is the mean of the magnitude estimate in TRACK on the link of the
  // BER runs (5 input samples per symbol, no half-band) at the pair's float
  // BER 1e-3 point. The reserved pair value 3 takes pair 0.
  localparam [MAG_W-1:0] REF_PAIR0 = 16'd25378;
  localparam [MAG_W-1:0] REF_PAIR1 = 16'd25008;
  localparam [MAG_W-1:0] REF_PAIR2 = 16'd23826;
  localparam [REF_W-1:0] REF_RECIP_PAIR0 = 16'd42310;
  localparam [REF_W-1:0] REF_RECIP_PAIR1 = 16'd42936;
  localparam [REF_W-1:0] REF_RECIP_PAIR2 = 16'd45066;

  // Linear Es/N0 of each pair's float 1e-3 point in sixteenths
  localparam [RATIO_W-1:0] ESN0_PAIR0 = 16'd262;
  localparam [RATIO_W-1:0] ESN0_PAIR1 = 16'd202;
  localparam [RATIO_W-1:0] ESN0_PAIR2 = 16'd121;

  reg [  MAG_W-1:0] amp_ref;
  reg [  REF_W-1:0] amp_ref_recip;
  reg [RATIO_W-1:0] amp_esn0;
  reg [  MAG_W-1:0] acq_clamp;
  reg [  MAG_W-1:0] floor_amp;

  always @* begin
    case (reg_index_pair)
      2'd1: begin
        amp_ref       = REF_PAIR1;
        amp_ref_recip = REF_RECIP_PAIR1;
        amp_esn0      = ESN0_PAIR1;
      end
      2'd2: begin
        amp_ref       = REF_PAIR2;
        amp_ref_recip = REF_RECIP_PAIR2;
        amp_esn0      = ESN0_PAIR2;
      end
      default: begin
        amp_ref       = REF_PAIR0;
        amp_ref_recip = REF_RECIP_PAIR0;
        amp_esn0      = ESN0_PAIR0;
      end
    endcase
  end

  // ==========================================================================
  // Magnitude estimate
  // ==========================================================================
  // max(|re|, |im|) + min(|re|, |im|) / 2, within +12% of |Y_on|, limited to
  // the 16-bit range so that a symbol of an unblanked burst moves the mean by
  // a bounded step. Only unmarked symbols of TRACK are taken.
  reg              amp_valid_s0;
  reg              amp_valid_s1;
  reg              amp_valid_s2;
  reg              amp_valid_s3;
  reg              acq_valid_s0;
  reg              acq_valid_s1;
  reg              acq_valid_s2;
  reg              loop_valid_s0;
  reg              loop_valid_s1;
  reg              loop_valid_s2;
  reg  [     17:0] amp_abs_re_s0;
  reg  [     17:0] amp_abs_im_s0;
  reg  [     17:0] amp_big_s1;
  reg  [     16:0] amp_half_s1;
  reg  [MAG_W-1:0] amp_mag_s2;

  wire [     17:0] amp_re_abs = ssp_yon_re[17] ? 18'd0 - ssp_yon_re : ssp_yon_re;
  wire [     17:0] amp_im_abs = ssp_yon_im[17] ? 18'd0 - ssp_yon_im : ssp_yon_im;
  wire [     18:0] amp_sum_s1 = {1'b0, amp_big_s1} + {2'b00, amp_half_s1};
  wire             amp_over_s1 = |amp_sum_s1[18:MAG_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      amp_valid_s0  <= 1'b0;
      amp_valid_s1  <= 1'b0;
      amp_valid_s2  <= 1'b0;
      acq_valid_s0  <= 1'b0;
      acq_valid_s1  <= 1'b0;
      acq_valid_s2  <= 1'b0;
      loop_valid_s0 <= 1'b0;
      loop_valid_s1 <= 1'b0;
      loop_valid_s2 <= 1'b0;
      amp_abs_re_s0 <= 18'd0;
      amp_abs_im_s0 <= 18'd0;
      amp_big_s1    <= 18'd0;
      amp_half_s1   <= 17'd0;
      amp_mag_s2    <= {MAG_W{1'b0}};
    end else begin
      amp_valid_s0 <= ssp_dec_valid & ~ssp_dec_blank & amp_track & ~amp_clear;
      amp_valid_s1 <= amp_valid_s0 & ~amp_clear;
      amp_valid_s2 <= amp_valid_s1 & ~amp_clear;
      acq_valid_s0 <= ssp_dec_valid & ~ssp_dec_blank & ~amp_acq_clear;
      acq_valid_s1 <= acq_valid_s0 & ~amp_acq_clear;
      acq_valid_s2 <= acq_valid_s1 & ~amp_acq_clear;
      loop_valid_s0 <= ssp_dec_valid & ~ssp_dec_blank;
      loop_valid_s1 <= loop_valid_s0;
      loop_valid_s2 <= loop_valid_s1;
      if (ssp_dec_valid) begin
        amp_abs_re_s0 <= amp_re_abs;
        amp_abs_im_s0 <= amp_im_abs;
      end
      if (loop_valid_s0) begin
        amp_big_s1  <= (amp_abs_re_s0 > amp_abs_im_s0) ? amp_abs_re_s0 : amp_abs_im_s0;
        amp_half_s1 <= (amp_abs_re_s0 > amp_abs_im_s0) ? amp_abs_im_s0[17:1] : amp_abs_re_s0[17:1];
      end
      if (loop_valid_s1) amp_mag_s2 <= amp_over_s1 ? MAG_MAX : amp_sum_s1[MAG_W-1:0];
    end
  end

  // ==========================================================================
  // Running mean with a gear
  // ==========================================================================
  // The clear sets the mean to the clamped acquisition amplitude. Gear g then
  // takes 1/2^g of each difference for 2^g symbols and steps up, from a time
  // constant of 2^GEAR_FIRST symbols to 2^GEAR_LAST after 4,032 symbols
  reg [MEAN_W-1:0] amp_mean_q;
  reg signed [DIFF_W-1:0] amp_diff_s3;
  reg [MEAN_W-1:0] amp_step_s4;
  reg amp_valid_s4;
  reg [GEAR_W-1:0] amp_gear;
  reg [GEAR_COUNT_W-1:0] amp_gear_count;

  wire [GEAR_COUNT_W-1:0] amp_gear_last = (1 << amp_gear) - 1;
  wire amp_gear_step = (amp_gear != GEAR_LAST) & (amp_gear_count == amp_gear_last);
  // The step is below the difference in size, so its low bits added modulo
  // 2^MEAN_W give the exact new mean, which lies between the old mean and
  // the magnitude
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [DIFF_W-1:0] amp_step_full = amp_diff_s3 >>> amp_gear;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      amp_valid_s3   <= 1'b0;
      amp_valid_s4   <= 1'b0;
      amp_diff_s3    <= {DIFF_W{1'b0}};
      amp_step_s4    <= {MEAN_W{1'b0}};
      amp_mean_q     <= {MEAN_W{1'b0}};
      amp_gear       <= {GEAR_W{1'b0}};
      amp_gear_count <= {GEAR_COUNT_W{1'b0}};
    end else if (amp_clear) begin
      amp_valid_s3   <= 1'b0;
      amp_valid_s4   <= 1'b0;
      amp_mean_q     <= {acq_clamp, {FRAC_W{1'b0}}};
      amp_gear       <= GEAR_FIRST;
      amp_gear_count <= {GEAR_COUNT_W{1'b0}};
    end else begin
      amp_valid_s3 <= amp_valid_s2;
      amp_valid_s4 <= amp_valid_s3;
      if (amp_valid_s2)
        amp_diff_s3 <= $signed({1'b0, amp_mag_s2, {FRAC_W{1'b0}}}) - $signed({1'b0, amp_mean_q});
      if (amp_valid_s3) begin
        amp_step_s4 <= amp_step_full[MEAN_W-1:0];
        if (amp_gear_step) begin
          amp_gear       <= amp_gear + 1'b1;
          amp_gear_count <= {GEAR_COUNT_W{1'b0}};
        end else if (amp_gear != GEAR_LAST) begin
          amp_gear_count <= amp_gear_count + 1'b1;
        end
      end
      if (amp_valid_s4) amp_mean_q <= amp_mean_q + amp_step_s4;
    end
  end

  wire [MAG_W-1:0] amp_mean = amp_mean_q[MEAN_W-1:FRAC_W];

  // ==========================================================================
  // Acquisition mean and its clamp
  // ==========================================================================
  reg [MEAN_W-1:0] acq_mean_q;
  reg signed [DIFF_W-1:0] acq_diff_s3;
  reg [MEAN_W-1:0] acq_step_s4;
  reg acq_valid_s3;
  reg acq_valid_s4;

  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [DIFF_W-1:0] acq_step_full = acq_diff_s3 >>> ACQ_SHIFT;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MAG_W-1:0] acq_mean = acq_mean_q[MEAN_W-1:FRAC_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_valid_s3 <= 1'b0;
      acq_valid_s4 <= 1'b0;
      acq_diff_s3  <= {DIFF_W{1'b0}};
      acq_step_s4  <= {MEAN_W{1'b0}};
      acq_mean_q   <= {MEAN_W{1'b0}};
    end else if (amp_acq_clear) begin
      acq_valid_s3 <= 1'b0;
      acq_valid_s4 <= 1'b0;
      acq_mean_q   <= {(amp_track & ~amp_clear) ? acq_clamp : amp_ref, {FRAC_W{1'b0}}};
    end else begin
      acq_valid_s3 <= acq_valid_s2;
      acq_valid_s4 <= acq_valid_s3;
      if (acq_valid_s2)
        acq_diff_s3 <= $signed({1'b0, amp_mag_s2, {FRAC_W{1'b0}}}) - $signed({1'b0, acq_mean_q});
      if (acq_valid_s3) acq_step_s4 <= acq_step_full[MEAN_W-1:0];
      if (acq_valid_s4) acq_mean_q <= acq_mean_q + acq_step_s4;
    end
  end

  // In TRACK the clamp takes the TRACK mean, so that V leaves TRACK at the
  // learnt amplitude. At the reference ratio the floor equals the reference
  // and the clamp gives A_n whatever the means hold. The upper bound is
  // applied last because A_f lags a change of the pair by up to 12 clocks.
  wire [MAG_W-1:0] acq_source = amp_track ? amp_mean : acq_mean;
  wire [MAG_W-1:0] acq_raised = (acq_source < floor_amp) ? floor_amp : acq_source;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_clamp <= {MAG_W{1'b0}};
    end else begin
      acq_clamp <= (acq_raised > amp_ref) ? amp_ref : acq_raised;
    end
  end

  // ==========================================================================
  // Input ratio
  // ==========================================================================
  // r in sixteenths of an input sample per symbol, R h D / 2^16
  reg  [        6:0] ratio_cic;
  reg  [        7:0] ratio_decim;
  reg  [RATIO_W-1:0] ratio_q;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [       31:0] ratio_prod = ratio_decim * reg_farrow_step_hi;
  /* verilator lint_on UNUSEDSIGNAL */

  always @* begin
    if (reg_cic_factor == 7'd0) ratio_cic = 7'd1;
    else if (reg_cic_factor > 7'd64) ratio_cic = 7'd64;
    else ratio_cic = reg_cic_factor;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ratio_decim <= 8'd0;
      ratio_q     <= {RATIO_W{1'b0}};
    end else begin
      ratio_decim <= (reg_hb_mode == 2'd1) ? {ratio_cic, 1'b0} : {1'b0, ratio_cic};
      ratio_q     <= ratio_prod[31:16];
    end
  end

  // ==========================================================================
  // Floor
  // ==========================================================================
  // One pass: load on step 0, restoring division on steps 1 to 30, square
  // root digits on steps 31 to 45 and the write on step 46
  reg  [ STEP_W-1:0] floor_step;
  reg                floor_small;
  reg  [RATIO_W-1:0] floor_den;
  reg  [RATIO_W-1:0] floor_rem;
  reg  [ QUOT_W-1:0] floor_quot;
  reg  [ ROOT_W-1:0] floor_root;
  reg  [   ROOT_W:0] floor_root_rem;
  reg  [FLOOR_W-1:0] floor_scale;

  wire [  RATIO_W:0] floor_rem_up = {floor_rem, 1'b0};
  wire               floor_div_take = floor_rem_up >= {1'b0, floor_den};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  RATIO_W:0] floor_rem_sub = floor_rem_up - {1'b0, floor_den};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ ROOT_W+2:0] floor_root_up = {floor_root_rem, floor_quot[QUOT_W-1:QUOT_W-2]};
  wire [ ROOT_W+2:0] floor_trial = {1'b0, floor_root, 2'b01};
  wire               floor_root_take = floor_root_up >= floor_trial;
  // The remainder stays at or below twice the root, within 16 bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ ROOT_W+2:0] floor_root_sub = floor_root_up - floor_trial;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      floor_step     <= {STEP_W{1'b0}};
      floor_small    <= 1'b1;
      floor_den      <= {RATIO_W{1'b0}};
      floor_rem      <= {RATIO_W{1'b0}};
      floor_quot     <= {QUOT_W{1'b0}};
      floor_root     <= {ROOT_W{1'b0}};
      floor_root_rem <= {(ROOT_W + 1) {1'b0}};
      floor_scale    <= FLOOR_ONE;
    end else begin
      floor_step <= (floor_step == STEP_WRITE) ? {STEP_W{1'b0}} : floor_step + 1'b1;

      if (floor_step == {STEP_W{1'b0}}) begin
        floor_small    <= ratio_q <= RATIO_REF;
        floor_den      <= amp_esn0 + ratio_q;
        floor_rem      <= amp_esn0 + RATIO_REF;
        floor_quot     <= {QUOT_W{1'b0}};
        floor_root     <= {ROOT_W{1'b0}};
        floor_root_rem <= {(ROOT_W + 1) {1'b0}};
      end else if (floor_step <= STEP_DIV_LAST) begin
        floor_rem  <= floor_div_take ? floor_rem_sub[RATIO_W-1:0] : floor_rem_up[RATIO_W-1:0];
        floor_quot <= {floor_quot[QUOT_W-2:0], floor_div_take};
      end else if (floor_step <= STEP_ROOT_LAST) begin
        floor_root_rem <= floor_root_take ? floor_root_sub[ROOT_W:0] : floor_root_up[ROOT_W:0];
        floor_root     <= {floor_root[ROOT_W-2:0], floor_root_take};
        floor_quot     <= {floor_quot[QUOT_W-3:0], 2'b00};
      end else begin
        floor_scale <= floor_small ? FLOOR_ONE : {1'b0, floor_root};
      end
    end
  end

  // ==========================================================================
  // Loop amplitude
  // ==========================================================================
  // A short mean of every unmarked estimate in every state, so that the loop
  // scale falls back to one within a few symbols of a signal that returns
  // after a dropout or a fade. The slow means would hold the scale high for
  // hundreds of symbols and leave the loops unstable.
  localparam integer LOOP_SHIFT = 3;

  reg [MEAN_W-1:0] loop_mean_q;
  reg signed [DIFF_W-1:0] loop_diff_s3;
  reg [MEAN_W-1:0] loop_inc_s4;
  reg loop_valid_s3;
  reg loop_valid_s4;
  reg [MAG_W-1:0] loop_clamp;

  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [DIFF_W-1:0] loop_inc_full = loop_diff_s3 >>> LOOP_SHIFT;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MAG_W-1:0] loop_mean = loop_mean_q[MEAN_W-1:FRAC_W];
  wire [MAG_W-1:0] loop_raised = (loop_mean < floor_amp) ? floor_amp : loop_mean;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_valid_s3 <= 1'b0;
      loop_valid_s4 <= 1'b0;
      loop_diff_s3  <= {DIFF_W{1'b0}};
      loop_inc_s4   <= {MEAN_W{1'b0}};
      loop_mean_q   <= {MEAN_W{1'b0}};
      loop_clamp    <= {MAG_W{1'b0}};
    end else begin
      loop_valid_s3 <= loop_valid_s2;
      loop_valid_s4 <= loop_valid_s3;
      if (loop_valid_s2)
        loop_diff_s3 <= $signed({1'b0, amp_mag_s2, {FRAC_W{1'b0}}}) - $signed({1'b0, loop_mean_q});
      if (loop_valid_s3) loop_inc_s4 <= loop_inc_full[MEAN_W-1:0];
      if (loop_valid_s4) loop_mean_q <= loop_mean_q + loop_inc_s4;
      loop_clamp <= (loop_raised > amp_ref) ? amp_ref : loop_raised;
    end
  end

  // ==========================================================================
  // Quiet flag
  // ==========================================================================
  // A mean of the on-time magnitude with a time constant of 64 symbols, held
  // against 13/16 of the floor amplitude. A dropout takes the signal out of
  // this magnitude, while a stretch of poor decisions on a held lock leaves
  // it in place. A marked symbol counts as a magnitude of zero, because a
  // dropout filled with bursts would otherwise hold the mean at the signal.
  // The marks of a lone run are skipped instead, so that a single burst on a
  // held lock does not set the flag: a mark with the spacing count at zero
  // starts a run window, and marks within the next 32 strobes are skipped.
  localparam integer QUIET_SHIFT = 6;
  localparam [5:0] QUIET_RUN_LEN = 6'd32;
  localparam [9:0] QUIET_RUN_SPACE = 10'd512;

  reg [5:0] quiet_run_count;
  reg [9:0] quiet_run_space;

  wire quiet_run_start = ssp_dec_blank & (quiet_run_space == 10'd0);
  wire quiet_free = quiet_run_start | (ssp_dec_blank & (quiet_run_count != 6'd0));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_run_count <= 6'd0;
      quiet_run_space <= 10'd0;
    end else if (ssp_dec_valid) begin
      if (quiet_run_start) begin
        quiet_run_count <= QUIET_RUN_LEN;
        quiet_run_space <= QUIET_RUN_SPACE;
      end else begin
        if (quiet_run_count != 6'd0) quiet_run_count <= quiet_run_count - 1'b1;
        if (quiet_run_space != 10'd0) quiet_run_space <= quiet_run_space - 1'b1;
      end
    end
  end

  reg              quiet_valid_s0;
  reg              quiet_valid_s1;
  reg              quiet_valid_s2;
  reg              quiet_valid_s3;
  reg              quiet_valid_s4;
  reg              quiet_mark_s0;
  reg              quiet_mark_s1;
  reg              quiet_mark_s2;
  reg [MEAN_W-1:0] quiet_mean_q;
  reg signed [DIFF_W-1:0] quiet_diff_s3;
  reg [MEAN_W-1:0] quiet_inc_s4;
  reg [MAG_W-1:0] quiet_level;

  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [DIFF_W-1:0] quiet_inc_full = quiet_diff_s3 >>> QUIET_SHIFT;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MAG_W-1:0] quiet_mag_s2 = quiet_mark_s2 ? {MAG_W{1'b0}} : amp_mag_s2;
  wire [MAG_W-1:0] quiet_mean = quiet_mean_q[MEAN_W-1:FRAC_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_valid_s0 <= 1'b0;
      quiet_valid_s1 <= 1'b0;
      quiet_valid_s2 <= 1'b0;
      quiet_valid_s3 <= 1'b0;
      quiet_valid_s4 <= 1'b0;
      quiet_mark_s0  <= 1'b0;
      quiet_mark_s1  <= 1'b0;
      quiet_mark_s2  <= 1'b0;
      quiet_diff_s3  <= {DIFF_W{1'b0}};
      quiet_inc_s4   <= {MEAN_W{1'b0}};
      quiet_mean_q   <= {MEAN_W{1'b0}};
      quiet_level    <= {MAG_W{1'b0}};
      amp_quiet      <= 1'b0;
    end else begin
      quiet_valid_s0 <= ssp_dec_valid & ~quiet_free;
      quiet_valid_s1 <= quiet_valid_s0;
      quiet_valid_s2 <= quiet_valid_s1;
      quiet_valid_s3 <= quiet_valid_s2;
      quiet_valid_s4 <= quiet_valid_s3;
      if (ssp_dec_valid) quiet_mark_s0 <= ssp_dec_blank;
      if (quiet_valid_s0) quiet_mark_s1 <= quiet_mark_s0;
      if (quiet_valid_s1) quiet_mark_s2 <= quiet_mark_s1;
      if (quiet_valid_s2)
        quiet_diff_s3 <= $signed({1'b0, quiet_mag_s2, {FRAC_W{1'b0}}}) - $signed({1'b0, quiet_mean_q});
      if (quiet_valid_s3) quiet_inc_s4 <= quiet_inc_full[MEAN_W-1:0];
      if (quiet_valid_s4) quiet_mean_q <= quiet_mean_q + quiet_inc_s4;
      quiet_level <= floor_amp - {3'b000, floor_amp[MAG_W-1:3]} - {4'b0000, floor_amp[MAG_W-1:4]};
      amp_quiet   <= quiet_mean < quiet_level;
    end
  end

  // ==========================================================================
  // Loop scale
  // ==========================================================================
  // Q = 2^13 A_n / A_l by restoring division: load on step 0, quotient bits
  // on steps 1 to 16 and the write on step 17. A_l lies at or below A_n, but
  // a change of the pair can give one pass with A_l above it, which is taken
  // as a scale of one.
  localparam integer LOOP_Q_W = 16;
  localparam [LOOP_Q_W-1:0] LOOP_ONE = 16'h2000;
  localparam [LOOP_Q_W-1:0] LOOP_MAX = 16'hFFFF;
  localparam [4:0] LOOP_STEP_LAST = 5'd17;

  reg  [         4:0] loop_step;
  reg                 loop_over;
  reg                 loop_under;
  reg  [   MAG_W-1:0] loop_den;
  reg  [   MAG_W-1:0] loop_rem;
  reg  [LOOP_Q_W-1:0] loop_tail;
  reg  [LOOP_Q_W-1:0] loop_quot;
  // The five low quotient bits lie below every mantissa
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [LOOP_Q_W-1:0] loop_scale;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [     MAG_W:0] loop_rem_up = {loop_rem, loop_tail[LOOP_Q_W-1]};
  wire                loop_take = loop_rem_up >= {1'b0, loop_den};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     MAG_W:0] loop_rem_sub = loop_rem_up - {1'b0, loop_den};
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_step  <= 5'd0;
      loop_over  <= 1'b0;
      loop_under <= 1'b0;
      loop_den   <= {MAG_W{1'b0}};
      loop_rem   <= {MAG_W{1'b0}};
      loop_tail  <= {LOOP_Q_W{1'b0}};
      loop_quot  <= {LOOP_Q_W{1'b0}};
      loop_scale <= LOOP_ONE;
    end else begin
      loop_step <= (loop_step == LOOP_STEP_LAST) ? 5'd0 : loop_step + 5'd1;

      if (loop_step == 5'd0) begin
        loop_over  <= {loop_clamp, 3'b000} <= {3'b000, amp_ref};
        loop_under <= amp_ref < loop_clamp;
        loop_den   <= loop_clamp;
        loop_rem   <= {3'b000, amp_ref[MAG_W-1:3]};
        loop_tail  <= {amp_ref[2:0], 13'd0};
        loop_quot  <= {LOOP_Q_W{1'b0}};
      end else if (loop_step != LOOP_STEP_LAST) begin
        loop_rem  <= loop_take ? loop_rem_sub[MAG_W-1:0] : loop_rem_up[MAG_W-1:0];
        loop_tail <= {loop_tail[LOOP_Q_W-2:0], 1'b0};
        loop_quot <= {loop_quot[LOOP_Q_W-2:0], loop_take};
      end else begin
        loop_scale <= loop_over ? LOOP_MAX : loop_under ? LOOP_ONE : loop_quot;
      end
    end
  end

  // Mantissa q in [256, 511] and exponent m with Q = q 2^(m+5)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      amp_scale_mant <= 9'd256;
      amp_scale_exp  <= 2'd0;
    end else if (loop_scale[15]) begin
      amp_scale_mant <= loop_scale[15:7];
      amp_scale_exp  <= 2'd2;
    end else if (loop_scale[14]) begin
      amp_scale_mant <= loop_scale[14:6];
      amp_scale_exp  <= 2'd1;
    end else begin
      amp_scale_mant <= loop_scale[13:5];
      amp_scale_exp  <= 2'd0;
    end
  end

  // ==========================================================================
  // Floor-scaled values
  // ==========================================================================
  // One 16 by 16-bit product a clock serves, in turn, the carrier and
  // trellis thresholds, the resolver margin and A_f by the floor, the
  // acquisition scale A_c / A_n, and the timing thresholds by that scale as
  // it stood at the last clock outside TRACK
  reg [3:0] fix_index;
  reg [3:0] fix_index_s0;
  reg [3:0] fix_index_s1;
  reg [15:0] fix_value_s0;
  reg [15:0] fix_factor_s0;
  reg [15:0] acq_scale;
  reg [15:0] tim_scale;
  reg [23:0] fix_lo_s1;
  reg [23:0] fix_hi_s1;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] fix_prod = {fix_hi_s1, 8'd0} + {8'd0, fix_lo_s1};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [15:0] fix_scaled = fix_prod[30:15];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fix_index      <= 4'd0;
      fix_index_s0   <= 4'd0;
      fix_index_s1   <= 4'd0;
      fix_value_s0   <= 16'd0;
      fix_factor_s0  <= 16'd0;
      acq_scale      <= FLOOR_ONE;
      tim_scale      <= FLOOR_ONE;
      amp_tim_on     <= 16'd0;
      amp_tim_off    <= 16'd0;
      fix_lo_s1      <= 24'd0;
      fix_hi_s1      <= 24'd0;
      amp_car_on     <= 16'd0;
      amp_car_off    <= 16'd0;
      amp_trl_on     <= 16'd0;
      amp_trl_off    <= 16'd0;
      amp_res_switch <= 16'd0;
      floor_amp      <= {MAG_W{1'b0}};
    end else begin
      fix_index    <= (fix_index == 4'd8) ? 4'd0 : fix_index + 1'b1;
      fix_index_s0 <= fix_index;
      case (fix_index)
        4'd0:    fix_value_s0 <= reg_car_on;
        4'd1:    fix_value_s0 <= reg_car_off;
        4'd2:    fix_value_s0 <= reg_trl_on;
        4'd3:    fix_value_s0 <= reg_trl_off;
        4'd4:    fix_value_s0 <= reg_res_switch;
        4'd5:    fix_value_s0 <= amp_ref;
        4'd6:    fix_value_s0 <= acq_clamp;
        4'd7:    fix_value_s0 <= reg_tim_on;
        default: fix_value_s0 <= reg_tim_off;
      endcase
      case (fix_index)
        4'd6:          fix_factor_s0 <= amp_ref_recip;
        4'd7, 4'd8:    fix_factor_s0 <= tim_scale;
        default:       fix_factor_s0 <= floor_scale;
      endcase

      fix_index_s1 <= fix_index_s0;
      fix_lo_s1    <= fix_value_s0 * fix_factor_s0[7:0];
      fix_hi_s1    <= fix_value_s0 * fix_factor_s0[15:8];

      case (fix_index_s1)
        4'd0:    amp_car_on <= fix_scaled;
        4'd1:    amp_car_off <= fix_scaled;
        4'd2:    amp_trl_on <= fix_scaled;
        4'd3:    amp_trl_off <= fix_scaled;
        4'd4:    amp_res_switch <= fix_scaled;
        4'd5:    floor_amp <= fix_scaled;
        4'd6:    acq_scale <= fix_scaled;
        4'd7:    amp_tim_on <= fix_scaled;
        default: amp_tim_off <= fix_scaled;
      endcase

      if (!amp_track) tim_scale <= acq_scale;
    end
  end

  // ==========================================================================
  // Scale
  // ==========================================================================
  // s = mean / A_ref in Q2.15 from two 16 by 8-bit products. The mean is
  // below 2^16 and 2^30 / A_ref below 2^16, so s stays below 4
  reg [SCALE_W-1:0] amp_scale;
  reg [REF_W-1:0] amp_recip;
  reg [MAG_W-1:0] amp_mean_r;
  reg [MAG_W+7:0] amp_prod_lo;
  reg [MAG_W+7:0] amp_prod_hi;

  // The fraction bits below the scale are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MAG_W+REF_W-1:0] amp_prod = {amp_prod_hi, 8'd0} + {8'd0, amp_prod_lo};
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      amp_recip   <= {REF_W{1'b0}};
      amp_mean_r  <= {MAG_W{1'b0}};
      amp_prod_lo <= {(MAG_W + 8) {1'b0}};
      amp_prod_hi <= {(MAG_W + 8) {1'b0}};
      amp_scale   <= {SCALE_W{1'b0}};
    end else begin
      case (reg_index_pair)
        2'd1:    amp_recip <= REF_RECIP_PAIR1;
        2'd2:    amp_recip <= REF_RECIP_PAIR2;
        default: amp_recip <= REF_RECIP_PAIR0;
      endcase
      amp_mean_r  <= amp_mean;
      amp_prod_lo <= amp_mean_r * amp_recip[7:0];
      amp_prod_hi <= amp_mean_r * amp_recip[15:8];
      amp_scale   <= amp_prod[MAG_W+REF_W-1:REF_SHIFT];
    end
  end

  // ==========================================================================
  // Scaled thresholds
  // ==========================================================================
  // P' = floor(P s / 2^15) and Q' likewise, from 16 by 9 and 16 by 8-bit
  // products. k is delayed with them, so P', Q' and k' all come from P, Q,
  // k and s of the same clock, three clocks earlier.
  reg  [15:0] amp_peak_r;
  reg  [15:0] amp_res_r;
  reg  [ 3:0] amp_level_r;
  reg  [ 3:0] amp_level_p;
  reg  [16:0] amp_scale_r;
  reg  [24:0] amp_peak_lo;
  reg  [23:0] amp_peak_hi;
  reg  [24:0] amp_res_lo;
  reg  [23:0] amp_res_hi;

  // The fraction bits below the thresholds are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire [32:0] amp_peak_prod = {amp_peak_hi, 9'd0} + {8'd0, amp_peak_lo};
  wire [32:0] amp_res_prod = {amp_res_hi, 9'd0} + {8'd0, amp_res_lo};
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      amp_peak_r      <= 16'd0;
      amp_res_r       <= 16'd0;
      amp_level_r     <= 4'd0;
      amp_level_p     <= 4'd0;
      amp_scale_r     <= {SCALE_W{1'b0}};
      amp_peak_lo     <= 25'd0;
      amp_peak_hi     <= 24'd0;
      amp_res_lo      <= 25'd0;
      amp_res_hi      <= 24'd0;
      amp_verify_peak <= 18'd0;
      amp_verify_res  <= 18'd0;
      amp_hold_level  <= 4'd0;
    end else begin
      amp_peak_r      <= reg_verify_peak;
      amp_res_r       <= reg_verify_res;
      amp_level_r     <= reg_hold_level;
      amp_scale_r     <= amp_scale;
      amp_peak_lo     <= amp_peak_r * amp_scale_r[8:0];
      amp_peak_hi     <= amp_peak_r * amp_scale_r[16:9];
      amp_res_lo      <= amp_res_r * amp_scale_r[8:0];
      amp_res_hi      <= amp_res_r * amp_scale_r[16:9];
      amp_level_p     <= amp_level_r;
      amp_verify_peak <= amp_peak_prod[32:SCALE_FRAC];
      amp_verify_res  <= amp_res_prod[32:SCALE_FRAC];
      amp_hold_level  <= amp_level_p;
    end
  end

endmodule

`default_nettype wire
