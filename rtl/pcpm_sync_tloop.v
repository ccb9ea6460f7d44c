// ============================================================================
// pcpm_sync_tloop.v : timing error and loop filter
// ============================================================================

`default_nettype none

module pcpm_sync_tloop (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        tloop_clear,
    input  wire        tloop_meas_clear,
    input  wire        tloop_load,
    input  wire [25:0] tloop_load_value,
    input  wire        tloop_run,
    input  wire        sync_gear,
    input  wire [ 1:0] reg_index_pair,
    input  wire [ 4:0] reg_tim_kp_acq,
    input  wire [ 4:0] reg_tim_ki_acq,
    input  wire [ 4:0] reg_tim_kp_trk,
    input  wire [ 4:0] reg_tim_ki_trk,
    input  wire        reg_tim_info_en,
    input  wire [ 2:0] reg_tim_info_run,
    input  wire [ 2:0] reg_tim_info_shift,
    input  wire        ssp_dec_valid,
    input  wire        ssp_dec_blank,
    input  wire [ 3:0] ssp_dec_pair,
    input  wire [17:0] ssp_yon_re,
    input  wire [17:0] ssp_yon_im,
    input  wire [17:0] ssp_ye_re,
    input  wire [17:0] ssp_ye_im,
    input  wire [17:0] ssp_yl_re,
    input  wire [17:0] ssp_yl_im,
    output reg         tloop_err_valid,
    output reg  [19:0] tloop_err_abs,
    output reg  [25:0] sync_timing_corr,
    output wire [31:0] sync_timing_int,
    output wire        tloop_hold
);

  localparam integer LOOP_SHIFT = 14;
  localparam signed [31:0] CORR_MAX = 32'sd33554431;
  localparam signed [31:0] CORR_MIN = -32'sd33554432;
  localparam signed [32:0] SUM_MAX = 33'sd33554431;
  localparam signed [32:0] SUM_MIN = -33'sd33554432;

  wire        tloop_keep = tloop_run & ~tloop_clear & ~tloop_load;

  // ==========================================================================
  // Detector
  // ==========================================================================
  wire        ted_valid;
  wire [15:0] ted_err;

  pcpm_sync_ted u_ted (
      .clk               (clk),
      .rst_n             (rst_n),
      .ted_keep          (tloop_keep),
      .reg_index_pair    (reg_index_pair),
      .reg_tim_info_en   (reg_tim_info_en),
      .reg_tim_info_run  (reg_tim_info_run),
      .reg_tim_info_shift(reg_tim_info_shift),
      .ssp_dec_valid     (ssp_dec_valid),
      .ssp_dec_blank     (ssp_dec_blank),
      .ssp_dec_pair      (ssp_dec_pair),
      .ssp_yon_re        (ssp_yon_re),
      .ssp_yon_im        (ssp_yon_im),
      .ssp_ye_re         (ssp_ye_re),
      .ssp_ye_im         (ssp_ye_im),
      .ssp_yl_re         (ssp_yl_re),
      .ssp_yl_im         (ssp_yl_im),
      .ted_valid         (ted_valid),
      .ted_err           (ted_err),
      .ted_hold          (tloop_hold)
  );

  // ==========================================================================
  // Lock value and shifts
  // ==========================================================================
  wire signed [17:0] tloop_ye = ssp_ye_re;
  wire signed [17:0] tloop_yl = ssp_yl_re;

  reg                tloop_meas_s0;
  reg signed  [18:0] tloop_diff_s0;
  reg         [ 4:0] tloop_kp_s1;
  reg         [ 4:0] tloop_ki_s1;

  // The shifts are held from the strobe to its gain stage, which comes
  // before the next strobe.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tloop_meas_s0 <= 1'b0;
      tloop_diff_s0 <= 19'sd0;
      tloop_kp_s1   <= 5'd0;
      tloop_ki_s1   <= 5'd0;
    end else begin
      tloop_meas_s0 <= ssp_dec_valid & ~tloop_meas_clear;
      if (ssp_dec_valid) begin
        tloop_diff_s0 <= {tloop_yl[17], tloop_yl} - {tloop_ye[17], tloop_ye};
        tloop_kp_s1   <= sync_gear ? reg_tim_kp_trk : reg_tim_kp_acq;
        tloop_ki_s1   <= sync_gear ? reg_tim_ki_trk : reg_tim_ki_acq;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tloop_err_valid <= 1'b0;
      tloop_err_abs   <= 20'd0;
    end else begin
      tloop_err_valid <= tloop_meas_s0 & ~tloop_meas_clear;
      if (tloop_diff_s0[18]) tloop_err_abs <= 20'd0 - {tloop_diff_s0[18], tloop_diff_s0};
      else tloop_err_abs <= {1'b0, tloop_diff_s0};
    end
  end

  // ==========================================================================
  // Gain shifts
  // ==========================================================================
  wire signed [15:0] tloop_err = ted_err;
  wire signed [31:0] tloop_wide_s1 = {{16{tloop_err[15]}}, tloop_err} <<< LOOP_SHIFT;

  reg                tloop_valid_s2;
  reg signed  [31:0] tloop_prop_s2;
  reg signed  [31:0] tloop_inc_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tloop_valid_s2 <= 1'b0;
      tloop_prop_s2  <= 32'sd0;
      tloop_inc_s2   <= 32'sd0;
    end else begin
      tloop_valid_s2 <= ted_valid & tloop_keep;
      tloop_prop_s2  <= tloop_wide_s1 >>> tloop_kp_s1;
      tloop_inc_s2   <= tloop_wide_s1 >>> tloop_ki_s1;
    end
  end

  // ==========================================================================
  // Integrator
  // ==========================================================================
  // The sum and its saturation take one clock each. Strobes are at least 15
  // clocks apart, so the integrator never moves between the two.
  reg signed  [25:0] tloop_int;
  reg                tloop_valid_s3;
  reg signed  [32:0] tloop_sum_s3;
  reg signed  [31:0] tloop_prop_s3;
  reg signed  [31:0] tloop_prop;
  wire signed [31:0] tloop_int_ext = {{6{tloop_int[25]}}, tloop_int};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tloop_valid_s3 <= 1'b0;
      tloop_sum_s3   <= 33'sd0;
      tloop_prop_s3  <= 32'sd0;
    end else begin
      tloop_valid_s3 <= tloop_valid_s2 & tloop_keep;
      tloop_sum_s3   <= {tloop_int_ext[31], tloop_int_ext} + {tloop_inc_s2[31], tloop_inc_s2};
      tloop_prop_s3  <= tloop_prop_s2;
    end
  end

  // The proportional term is kept between strobes because the correction is
  // a step rate. It is dropped while the loop is stopped, so a held step
  // carries the integrator alone.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tloop_int  <= 26'sd0;
      tloop_prop <= 32'sd0;
    end else if (tloop_clear) begin
      tloop_int  <= 26'sd0;
      tloop_prop <= 32'sd0;
    end else if (tloop_load) begin
      tloop_int  <= tloop_load_value;
      tloop_prop <= 32'sd0;
    end else if (!tloop_run) begin
      tloop_prop <= 32'sd0;
    end else if (tloop_valid_s3) begin
      tloop_prop <= tloop_prop_s3;
      if (tloop_sum_s3 > SUM_MAX) tloop_int <= CORR_MAX[25:0];
      else if (tloop_sum_s3 < SUM_MIN) tloop_int <= CORR_MIN[25:0];
      else tloop_int <= tloop_sum_s3[25:0];
    end
  end

  // ==========================================================================
  // Step correction
  // ==========================================================================
  wire signed [32:0] tloop_corr_sum = {tloop_int_ext[31], tloop_int_ext}
                                    + {tloop_prop[31], tloop_prop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_timing_corr <= 26'd0;
    end else begin
      if (tloop_corr_sum > SUM_MAX) sync_timing_corr <= CORR_MAX[25:0];
      else if (tloop_corr_sum < SUM_MIN) sync_timing_corr <= CORR_MIN[25:0];
      else sync_timing_corr <= tloop_corr_sum[25:0];
    end
  end

  assign sync_timing_int = tloop_int_ext;

endmodule

`default_nettype wire
