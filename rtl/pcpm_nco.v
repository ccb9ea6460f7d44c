// ============================================================================
// pcpm_nco.v : carrier NCO, derotator and carrier loop filters
// ============================================================================

`default_nettype none

module pcpm_nco (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [ 1:0] reg_index_pair,
    input  wire [ 4:0] reg_pll_kp_acq,
    input  wire [ 4:0] reg_pll_ki_acq,
    input  wire [ 4:0] reg_pll_kp_trk,
    input  wire [ 4:0] reg_pll_ki_trk,
    input  wire [ 2:0] reg_tent_depth,
    input  wire        reg_commit_acq,
    input  wire        sync_pll_en,
    input  wire        sync_gear,
    input  wire        sync_freq_hold,
    input  wire        sync_loop_clear,
    input  wire        sync_freq_load,
    input  wire [31:0] sync_freq_word,
    input  wire [ 4:0] reg_fll_shift,
    input  wire        reg_fll_enable,
    input  wire        sync_fll_en,
    input  wire        srch_inc_valid,
    input  wire [19:0] srch_fll_inc,
    input  wire        rsmp_valid,
    input  wire [15:0] rsmp_i,
    input  wire [15:0] rsmp_q,
    input  wire [ 1:0] rsmp_sym_phase,
    input  wire        rsmp_parity,
    input  wire        rsmp_blank,
    input  wire [ 8:0] sync_scale_mant,
    input  wire [ 1:0] sync_scale_exp,
    input  wire        ssp_dec_valid,
    input  wire [17:0] ssp_yon_re,
    input  wire [17:0] ssp_yon_im,
    output reg         nco_valid,
    output reg  [15:0] nco_i,
    output reg  [15:0] nco_q,
    output reg  [ 1:0] nco_sym_phase,
    output reg         nco_parity,
    output reg         nco_blank,
    output wire [31:0] nco_freq
);

  `include "pcpm_defs.vh"

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam signed [31:0] RAMP_4_5 = PCPM_RAMP_4_5 * 16777216;
  localparam signed [31:0] RAMP_5_6 = PCPM_RAMP_5_6 * 16777216;
  localparam signed [31:0] RAMP_9_10 = PCPM_RAMP_9_10 * 16777216;

  localparam integer ROUND_SHIFT = 15;
  localparam integer LOOP_SHIFT = 14;
  localparam signed [15:0] ERR_MAX = 16'sd32767;
  localparam signed [15:0] ERR_MIN = -16'sd32767;
  localparam signed [34:0] FREQ_MAX = 35'sh0_7FFF_FFFF;
  localparam signed [34:0] FREQ_MIN = -35'sh0_8000_0000;
  localparam [2:0] DEEP_TENT = 3'd3;
  localparam [4:0] SHIFT_MAX = 5'd31;
  localparam integer GEAR_STEP = 6;
  localparam [1:0] GEAR_SLOW_STEPS = 2'd2;

  wire              nco_clear = sync_loop_clear | reg_commit_acq;

  // ==========================================================================
  // Frequency word
  // ==========================================================================
  reg signed [31:0] nco_freq_int;
  reg signed [31:0] nco_ramp;
  reg        [31:0] nco_step;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_ramp <= RAMP_4_5;
      nco_step <= RAMP_4_5;
    end else begin
      case (reg_index_pair)
        PCPM_IDX_5_6:  nco_ramp <= RAMP_5_6;
        PCPM_IDX_9_10: nco_ramp <= RAMP_9_10;
        default:       nco_ramp <= RAMP_4_5;
      endcase
      nco_step <= nco_freq_int + nco_ramp;
    end
  end

  // ==========================================================================
  // Phase accumulator
  // ==========================================================================
  // The phase and the proportional offset wrap modulo one cycle on purpose.
  reg  [31:0] nco_phase_acc;
  reg  [31:0] nco_phase_ofs;
  reg  [ 7:0] nco_theta_s0;
  // Only the top byte addresses the table, the rest just carries into it
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] nco_theta = nco_phase_acc + nco_phase_ofs;
  /* verilator lint_on UNUSEDSIGNAL */
  reg         nco_valid_s0;
  reg  [15:0] nco_i_s0;
  reg  [15:0] nco_q_s0;
  reg  [ 1:0] nco_tag_phase_s0;
  reg         nco_tag_parity_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_phase_acc     <= 32'd0;
      nco_theta_s0      <= 8'd0;
      nco_valid_s0      <= 1'b0;
      nco_i_s0          <= 16'd0;
      nco_q_s0          <= 16'd0;
      nco_tag_phase_s0  <= 2'd0;
      nco_tag_parity_s0 <= 1'b0;
    end else begin
      nco_valid_s0 <= rsmp_valid;
      if (nco_clear) begin
        nco_phase_acc <= 32'd0;
      end else if (rsmp_valid) begin
        nco_phase_acc <= nco_phase_acc + nco_step;
      end
      if (rsmp_valid) begin
        nco_theta_s0      <= nco_theta[31:24];
        nco_i_s0          <= rsmp_i;
        nco_q_s0          <= rsmp_q;
        nco_tag_phase_s0  <= rsmp_sym_phase;
        nco_tag_parity_s0 <= rsmp_parity;
      end
    end
  end

  // ==========================================================================
  // Sine and cosine
  // ==========================================================================
  wire [15:0] nco_cos_s2;
  wire [15:0] nco_sin_s2;

  pcpm_nco_sincos u_sincos (
      .clk         (clk),
      .rst_n       (rst_n),
      .nco_phase_s0(nco_theta_s0),
      .nco_cos_s2  (nco_cos_s2),
      .nco_sin_s2  (nco_sin_s2)
  );

  reg        nco_valid_s1;
  reg [15:0] nco_i_s1;
  reg [15:0] nco_q_s1;
  reg [ 1:0] nco_tag_phase_s1;
  reg        nco_tag_parity_s1;
  reg        nco_valid_s2;
  reg [15:0] nco_i_s2;
  reg [15:0] nco_q_s2;
  reg [ 1:0] nco_tag_phase_s2;
  reg        nco_tag_parity_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_valid_s1      <= 1'b0;
      nco_i_s1          <= 16'd0;
      nco_q_s1          <= 16'd0;
      nco_tag_phase_s1  <= 2'd0;
      nco_tag_parity_s1 <= 1'b0;
      nco_valid_s2      <= 1'b0;
      nco_i_s2          <= 16'd0;
      nco_q_s2          <= 16'd0;
      nco_tag_phase_s2  <= 2'd0;
      nco_tag_parity_s2 <= 1'b0;
    end else begin
      nco_valid_s1      <= nco_valid_s0;
      nco_i_s1          <= nco_i_s0;
      nco_q_s1          <= nco_q_s0;
      nco_tag_phase_s1  <= nco_tag_phase_s0;
      nco_tag_parity_s1 <= nco_tag_parity_s0;
      nco_valid_s2      <= nco_valid_s1;
      nco_i_s2          <= nco_i_s1;
      nco_q_s2          <= nco_q_s1;
      nco_tag_phase_s2  <= nco_tag_phase_s1;
      nco_tag_parity_s2 <= nco_tag_parity_s1;
    end
  end

  // ==========================================================================
  // Derotation products
  // ==========================================================================
  wire signed [15:0] nco_i_sgn_s2 = nco_i_s2;
  wire signed [15:0] nco_q_sgn_s2 = nco_q_s2;
  wire signed [15:0] nco_cos_sgn_s2 = nco_cos_s2;
  wire signed [15:0] nco_sin_sgn_s2 = nco_sin_s2;

  reg                nco_valid_s3;
  reg         [ 1:0] nco_tag_phase_s3;
  reg                nco_tag_parity_s3;
  reg signed  [31:0] nco_ic_s3;
  reg signed  [31:0] nco_qs_s3;
  reg signed  [31:0] nco_qc_s3;
  reg signed  [31:0] nco_is_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_valid_s3      <= 1'b0;
      nco_tag_phase_s3  <= 2'd0;
      nco_tag_parity_s3 <= 1'b0;
      nco_ic_s3         <= 32'sd0;
      nco_qs_s3         <= 32'sd0;
      nco_qc_s3         <= 32'sd0;
      nco_is_s3         <= 32'sd0;
    end else begin
      nco_valid_s3      <= nco_valid_s2;
      nco_tag_phase_s3  <= nco_tag_phase_s2;
      nco_tag_parity_s3 <= nco_tag_parity_s2;
      nco_ic_s3         <= nco_i_sgn_s2 * nco_cos_sgn_s2;
      nco_qs_s3         <= nco_q_sgn_s2 * nco_sin_sgn_s2;
      nco_qc_s3         <= nco_q_sgn_s2 * nco_cos_sgn_s2;
      nco_is_s3         <= nco_i_sgn_s2 * nco_sin_sgn_s2;
    end
  end

  // ==========================================================================
  // Derotation sums
  // ==========================================================================
  reg               nco_valid_s4;
  reg        [ 1:0] nco_tag_phase_s4;
  reg               nco_tag_parity_s4;
  reg signed [32:0] nco_re_s4;
  reg signed [32:0] nco_im_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_valid_s4      <= 1'b0;
      nco_tag_phase_s4  <= 2'd0;
      nco_tag_parity_s4 <= 1'b0;
      nco_re_s4         <= 33'sd0;
      nco_im_s4         <= 33'sd0;
    end else begin
      nco_valid_s4      <= nco_valid_s3;
      nco_tag_phase_s4  <= nco_tag_phase_s3;
      nco_tag_parity_s4 <= nco_tag_parity_s3;
      nco_re_s4         <= {nco_ic_s3[31], nco_ic_s3} + {nco_qs_s3[31], nco_qs_s3};
      nco_im_s4         <= {nco_qc_s3[31], nco_qc_s3} - {nco_is_s3[31], nco_is_s3};
    end
  end

  // ==========================================================================
  // Blank flag
  // ==========================================================================
  // Same depth as the tag registers s0 to s4 and the output register
  localparam integer BLANK_LAT = 5;

  reg [BLANK_LAT-1:0] nco_tag_blank_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_tag_blank_pipe <= {BLANK_LAT{1'b0}};
      nco_blank          <= 1'b0;
    end else begin
      nco_tag_blank_pipe <= {nco_tag_blank_pipe[BLANK_LAT-2:0], rsmp_valid & rsmp_blank};
      nco_blank          <= nco_tag_blank_pipe[BLANK_LAT-1];
    end
  end

  // ==========================================================================
  // Round and saturate
  // ==========================================================================
  function [15:0] round_sat16;
    input signed [32:0] value;
    reg signed [32:0] rounded;
    begin
      rounded = (value + 33'sd16384) >>> ROUND_SHIFT;
      if (rounded > 33'sd32767) round_sat16 = 16'h7FFF;
      else if (rounded < -33'sd32768) round_sat16 = 16'h8000;
      else round_sat16 = rounded[15:0];
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_valid     <= 1'b0;
      nco_i         <= 16'd0;
      nco_q         <= 16'd0;
      nco_sym_phase <= 2'd0;
      nco_parity    <= 1'b0;
    end else begin
      nco_valid     <= nco_valid_s4;
      nco_i         <= round_sat16(nco_re_s4);
      nco_q         <= round_sat16(nco_im_s4);
      nco_sym_phase <= nco_tag_phase_s4;
      nco_parity    <= nco_tag_parity_s4;
    end
  end

  // ==========================================================================
  // PLL phase detector
  // ==========================================================================
  // Beyond 90 degrees of error the imaginary part folds back, so the error
  // is pinned to full scale with the sign of the imaginary part instead.
  wire signed [17:0] nco_yon_re = ssp_yon_re;
  wire signed [17:0] nco_yon_im = ssp_yon_im;

  // A deep tentative decision adds loop delay, so the acquisition shifts are
  // raised there to keep the phase margin
  wire               nco_deep = reg_tent_depth >= DEEP_TENT;
  wire        [ 5:0] nco_kp_deep = {1'b0, reg_pll_kp_acq} + 6'd1;
  wire        [ 5:0] nco_ki_deep = {1'b0, reg_pll_ki_acq} + 6'd2;
  reg         [ 4:0] nco_kp_acq;
  reg         [ 4:0] nco_ki_acq;

  always @* begin
    nco_kp_acq = reg_pll_kp_acq;
    nco_ki_acq = reg_pll_ki_acq;
    if (nco_deep) begin
      nco_kp_acq = nco_kp_deep[5] ? SHIFT_MAX : nco_kp_deep[4:0];
      nco_ki_acq = nco_ki_deep[5] ? SHIFT_MAX : nco_ki_deep[4:0];
    end
  end

  // ==========================================================================
  // Gear steps in TRACK
  // ==========================================================================
  // Every 2^GEAR_STEP loop updates kp moves one toward its tracking value,
  // and ki one on the first GEAR_SLOW_STEPS steps and two after. The slow
  // first steps keep the integral gain up while the frequency left by the
  // wide loop is pulled in, and the damping never falls below about 0.55.
  // The update count waits at its last value outside TRACK, so the first
  // update in TRACK takes the first step. The acquisition shifts would
  // otherwise walk the averaged frequency loaded at the entry away again.
  reg  [GEAR_STEP-1:0] nco_gear_count;
  reg  [          1:0] nco_gear_index;
  reg  [          4:0] nco_gear_kp;
  reg  [          4:0] nco_gear_ki;

  wire                 nco_gear_step = (&nco_gear_count) & ssp_dec_valid & sync_pll_en;
  wire [          5:0] nco_ki_stride = (nco_gear_index < GEAR_SLOW_STEPS) ? 6'd1 : 6'd2;
  wire [          5:0] nco_ki_up = {1'b0, nco_gear_ki} + nco_ki_stride;
  wire [          5:0] nco_ki_trk_up = {1'b0, reg_pll_ki_trk} + nco_ki_stride;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_gear_count <= {GEAR_STEP{1'b0}};
      nco_gear_index <= 2'd0;
      nco_gear_kp    <= 5'd0;
      nco_gear_ki    <= 5'd0;
    end else if (!sync_gear) begin
      nco_gear_count <= {GEAR_STEP{1'b1}};
      nco_gear_index <= 2'd0;
      nco_gear_kp    <= nco_kp_acq;
      nco_gear_ki    <= nco_ki_acq;
    end else begin
      if (ssp_dec_valid && sync_pll_en) nco_gear_count <= nco_gear_count + 1'b1;
      if (nco_gear_step) begin
        if (nco_gear_index < GEAR_SLOW_STEPS) nco_gear_index <= nco_gear_index + 1'b1;

        if (nco_gear_kp < reg_pll_kp_trk) nco_gear_kp <= nco_gear_kp + 1'b1;
        else if (nco_gear_kp > reg_pll_kp_trk) nco_gear_kp <= nco_gear_kp - 1'b1;

        if (nco_ki_up <= {1'b0, reg_pll_ki_trk}) nco_gear_ki <= nco_ki_up[4:0];
        else if (nco_gear_ki < reg_pll_ki_trk) nco_gear_ki <= reg_pll_ki_trk;
        else if ({1'b0, nco_gear_ki} >= nco_ki_trk_up)
          nco_gear_ki <= nco_gear_ki - nco_ki_stride[4:0];
        else if (nco_gear_ki > reg_pll_ki_trk) nco_gear_ki <= reg_pll_ki_trk;
      end
    end
  end

  // The error is Im(Y_on) times the loop scale q 2^(m-8), limited to 16
  // bits. The product is registered and the shift and limit are done in
  // the gain stage, so the phase offset keeps its timing.
  localparam integer PLL_PROD_W = 28;

  reg                         nco_pll_valid_s0;
  reg                         nco_pll_pin_s0;
  reg                         nco_pll_neg_s0;
  reg  signed [PLL_PROD_W-1:0] nco_pll_prod_s0;
  reg         [          1:0] nco_pll_exp_s0;
  reg         [          4:0] nco_pll_kp_s0;
  reg         [          4:0] nco_pll_ki_s0;

  wire signed [PLL_PROD_W-1:0] nco_pll_prod = nco_yon_im * $signed({1'b0, sync_scale_mant});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_pll_valid_s0 <= 1'b0;
      nco_pll_pin_s0   <= 1'b0;
      nco_pll_neg_s0   <= 1'b0;
      nco_pll_prod_s0  <= {PLL_PROD_W{1'b0}};
      nco_pll_exp_s0   <= 2'd0;
      nco_pll_kp_s0    <= 5'd0;
      nco_pll_ki_s0    <= 5'd0;
    end else if (nco_clear) begin
      nco_pll_valid_s0 <= 1'b0;
      nco_pll_pin_s0   <= 1'b0;
      nco_pll_neg_s0   <= 1'b0;
      nco_pll_prod_s0  <= {PLL_PROD_W{1'b0}};
      nco_pll_exp_s0   <= 2'd0;
      nco_pll_kp_s0    <= 5'd0;
      nco_pll_ki_s0    <= 5'd0;
    end else begin
      nco_pll_valid_s0 <= ssp_dec_valid & sync_pll_en;
      nco_pll_kp_s0    <= sync_gear ? nco_gear_kp : nco_kp_acq;
      nco_pll_ki_s0    <= sync_gear ? nco_gear_ki : nco_ki_acq;
      nco_pll_pin_s0   <= nco_yon_re < 18'sd0;
      nco_pll_neg_s0   <= nco_yon_im[17];
      nco_pll_prod_s0  <= nco_pll_prod;
      nco_pll_exp_s0   <= sync_scale_exp;
    end
  end

  // Scale and limit. The product is below 2^26 in size and the shift at
  // least 5, so the scaled value fits 22 bits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PLL_PROD_W-1:0] nco_pll_shifted = nco_pll_prod_s0 >>> (4'd8 - {2'b00, nco_pll_exp_s0});
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [21:0] nco_pll_scaled = nco_pll_shifted[21:0];
  reg signed  [15:0] nco_pll_err_s0;

  always @* begin
    if (nco_pll_pin_s0) nco_pll_err_s0 = nco_pll_neg_s0 ? ERR_MIN : ERR_MAX;
    else if (nco_pll_scaled > 22'sd32767) nco_pll_err_s0 = ERR_MAX;
    else if (nco_pll_scaled < -22'sd32767) nco_pll_err_s0 = ERR_MIN;
    else nco_pll_err_s0 = nco_pll_scaled[15:0];
  end

  // ==========================================================================
  // PLL loop filter
  // ==========================================================================
  wire signed [31:0] nco_pll_wide_s0 = {{16{nco_pll_err_s0[15]}}, nco_pll_err_s0} <<< LOOP_SHIFT;

  reg                nco_pll_valid_s1;
  reg signed  [31:0] nco_pll_prop_s1;
  reg signed  [31:0] nco_pll_inc_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_pll_valid_s1 <= 1'b0;
      nco_pll_prop_s1  <= 32'sd0;
      nco_pll_inc_s1   <= 32'sd0;
      nco_phase_ofs    <= 32'd0;
    end else if (nco_clear) begin
      nco_pll_valid_s1 <= 1'b0;
      nco_pll_prop_s1  <= 32'sd0;
      nco_pll_inc_s1   <= 32'sd0;
      nco_phase_ofs    <= 32'd0;
    end else begin
      nco_pll_valid_s1 <= nco_pll_valid_s0;
      nco_pll_prop_s1  <= nco_pll_wide_s0 >>> nco_pll_kp_s0;
      nco_pll_inc_s1   <= nco_pll_wide_s0 >>> nco_pll_ki_s0;
      if (nco_pll_valid_s1) begin
        nco_phase_ofs <= nco_phase_ofs + nco_pll_prop_s1;
      end
    end
  end

  // ==========================================================================
  // FLL gain
  // ==========================================================================
  reg                nco_fll_valid_s0;
  reg signed  [19:0] nco_fll_err_s0;
  reg                nco_fll_valid_s1;
  reg signed  [33:0] nco_fll_inc_s1;

  wire signed [33:0] nco_fll_wide_s0 = {{14{nco_fll_err_s0[19]}}, nco_fll_err_s0} <<< LOOP_SHIFT;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_fll_valid_s0 <= 1'b0;
      nco_fll_err_s0   <= 20'sd0;
      nco_fll_valid_s1 <= 1'b0;
      nco_fll_inc_s1   <= 34'sd0;
    end else if (nco_clear) begin
      nco_fll_valid_s0 <= 1'b0;
      nco_fll_err_s0   <= 20'sd0;
      nco_fll_valid_s1 <= 1'b0;
      nco_fll_inc_s1   <= 34'sd0;
    end else begin
      nco_fll_valid_s0 <= srch_inc_valid;
      if (srch_inc_valid) nco_fll_err_s0 <= srch_fll_inc;
      nco_fll_valid_s1 <= nco_fll_valid_s0;
      nco_fll_inc_s1   <= nco_fll_wide_s0 >>> reg_fll_shift;
    end
  end

  // ==========================================================================
  // Frequency integrator
  // ==========================================================================
  // A load from the controller replaces the word and drops the increments
  // of the same clock. The FLL is not held by sync_freq_hold, so it follows
  // the carrier in the windows of LOST.
  reg nco_inc_valid_s2;
  reg signed [32:0] nco_inc_s2;

  wire nco_pll_add = nco_inc_valid_s2 & ~sync_freq_hold;
  wire nco_fll_add = nco_fll_valid_s1 & sync_fll_en & reg_fll_enable;
  wire signed [34:0] nco_pll_term = nco_pll_add ? {{2{nco_inc_s2[32]}}, nco_inc_s2} : 35'sd0;
  wire signed [34:0] nco_fll_term = nco_fll_add ? {nco_fll_inc_s1[33], nco_fll_inc_s1} : 35'sd0;
  wire signed [34:0] nco_freq_sum_s2 = {{3{nco_freq_int[31]}}, nco_freq_int} + nco_pll_term
                                     + nco_fll_term;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_inc_valid_s2 <= 1'b0;
      nco_inc_s2       <= 33'sd0;
      nco_freq_int     <= 32'sd0;
    end else if (nco_clear) begin
      nco_inc_valid_s2 <= 1'b0;
      nco_inc_s2       <= 33'sd0;
      nco_freq_int     <= 32'sd0;
    end else begin
      nco_inc_valid_s2 <= nco_pll_valid_s1;
      nco_inc_s2       <= {nco_pll_inc_s1[31], nco_pll_inc_s1};
      if (sync_freq_load) begin
        nco_freq_int <= sync_freq_word;
      end else if (nco_pll_add || nco_fll_add) begin
        if (nco_freq_sum_s2 > FREQ_MAX) nco_freq_int <= 32'h7FFF_FFFF;
        else if (nco_freq_sum_s2 < FREQ_MIN) nco_freq_int <= 32'h8000_0000;
        else nco_freq_int <= nco_freq_sum_s2[31:0];
      end
    end
  end

  assign nco_freq = nco_freq_int;

endmodule

`default_nettype wire
