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
    input  wire        sync_lost,
    input  wire [ 1:0] reg_index_pair,
    input  wire [ 4:0] reg_tim_kp_acq,
    input  wire [ 4:0] reg_tim_ki_acq,
    input  wire [ 4:0] reg_tim_kp_trk,
    input  wire [ 4:0] reg_tim_ki_trk,
    input  wire        reg_tim_info_en,
    input  wire [ 2:0] reg_tim_info_run,
    input  wire [ 2:0] reg_tim_info_shift,
    input  wire [ 8:0] amp_scale_mant,
    input  wire [ 1:0] amp_scale_exp,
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
    output wire [25:0] tloop_mean_int,
    output wire        tloop_mean_long,
    output wire        tloop_hold
);

  localparam integer LOOP_SHIFT = 14;
  localparam signed [31:0] CORR_MAX = 32'sd33554431;
  localparam signed [31:0] CORR_MIN = -32'sd33554432;
  localparam signed [32:0] SUM_MAX = 33'sd33554431;
  localparam signed [32:0] SUM_MIN = -33'sd33554432;
  localparam integer INT_W = 26;
  localparam integer MEAN_FRAC = 6;
  localparam integer MEAN_W = INT_W + MEAN_FRAC;
  localparam [3:0] MEAN_SHIFT_FIRST = 4'd6;
  localparam [3:0] MEAN_SHIFT_LONG = 4'd10;
  localparam [3:0] MEAN_SHIFT_LAST = 4'd12;
  localparam integer MEAN_COUNT_W = 11;
  localparam integer CLOSED_W = 6;
  localparam [CLOSED_W-1:0] CLOSED_MAX = 6'd63;
  localparam [CLOSED_W-1:0] CLOSED_STEP = 6'd4;
  localparam [CLOSED_W-1:0] CLOSED_LIMIT = 6'd8;

  wire        tloop_keep = tloop_run & ~tloop_clear & ~tloop_load;

  // ==========================================================================
  // Detector
  // ==========================================================================
  wire        ted_valid;
  wire [15:0] ted_err;
  wire        ted_gate;

  pcpm_sync_ted u_ted (
      .clk               (clk),
      .rst_n             (rst_n),
      .ted_keep          (tloop_keep),
      .reg_index_pair    (reg_index_pair),
      .reg_tim_info_en   (reg_tim_info_en),
      .reg_tim_info_run  (reg_tim_info_run),
      .reg_tim_info_shift(reg_tim_info_shift),
      .amp_scale_mant    (amp_scale_mant),
      .amp_scale_exp     (amp_scale_exp),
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
      .ted_gate          (ted_gate),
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
  reg                tloop_gear_s1;

  // The shifts are held from the strobe to its gain stage, which comes
  // before the next strobe. LOST takes the tracking pair, which walks the
  // sampling instant least when the carrier lock reads high on noise.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tloop_meas_s0 <= 1'b0;
      tloop_diff_s0 <= 19'sd0;
      tloop_kp_s1   <= 5'd0;
      tloop_ki_s1   <= 5'd0;
      tloop_gear_s1 <= 1'b0;
    end else begin
      tloop_meas_s0 <= ssp_dec_valid & ~tloop_meas_clear;
      if (ssp_dec_valid) begin
        tloop_diff_s0 <= {tloop_yl[17], tloop_yl} - {tloop_ye[17], tloop_ye};
        tloop_kp_s1   <= (sync_gear | sync_lost) ? reg_tim_kp_trk : reg_tim_kp_acq;
        tloop_ki_s1   <= (sync_gear | sync_lost) ? reg_tim_ki_trk : reg_tim_ki_acq;
        tloop_gear_s1 <= sync_gear;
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

  // A strobe of the tracking gear coasts when its gate is closed and feeds
  // the mean of I when it is open (section Coasting of the loops chapter)
  reg                tloop_valid_s2;
  reg signed  [31:0] tloop_prop_s2;
  reg signed  [31:0] tloop_inc_s2;
  reg                tloop_coast_s2;
  reg                tloop_take_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tloop_valid_s2 <= 1'b0;
      tloop_prop_s2  <= 32'sd0;
      tloop_inc_s2   <= 32'sd0;
      tloop_coast_s2 <= 1'b0;
      tloop_take_s2  <= 1'b0;
    end else begin
      tloop_valid_s2 <= ted_valid & tloop_keep;
      tloop_prop_s2  <= tloop_wide_s1 >>> tloop_kp_s1;
      tloop_inc_s2   <= tloop_wide_s1 >>> tloop_ki_s1;
      tloop_coast_s2 <= tloop_gear_s1 & ted_gate;
      tloop_take_s2  <= tloop_gear_s1 & ~ted_gate;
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
  reg                tloop_coast_s3;
  reg                tloop_take_s3;
  reg signed  [31:0] tloop_prop;
  reg                tloop_take;
  wire signed [31:0] tloop_int_ext = {{6{tloop_int[25]}}, tloop_int};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tloop_valid_s3 <= 1'b0;
      tloop_sum_s3   <= 33'sd0;
      tloop_prop_s3  <= 32'sd0;
      tloop_coast_s3 <= 1'b0;
      tloop_take_s3  <= 1'b0;
    end else begin
      tloop_valid_s3 <= tloop_valid_s2 & tloop_keep;
      tloop_sum_s3   <= {tloop_int_ext[31], tloop_int_ext} + {tloop_inc_s2[31], tloop_inc_s2};
      tloop_prop_s3  <= tloop_prop_s2;
      tloop_coast_s3 <= tloop_coast_s2;
      tloop_take_s3  <= tloop_take_s2;
    end
  end

  // Closed-strobe count of the tracking gear: up by CLOSED_STEP on a closed
  // strobe, down by one on an open one, within 0 and CLOSED_MAX, and at
  // CLOSED_MAX while the gear is low. Random data closes 1/16 of the strobes
  // and keeps it near zero. A constant payload whose frames open the gate
  // only on a sync pattern of up to 64 bits keeps it at 34 or more, so the
  // mean takes no strobe there and the loop on those strobes cannot pull it.
  reg  [CLOSED_W-1:0] tloop_closed;
  wire                tloop_data_open = tloop_closed < CLOSED_LIMIT;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tloop_closed <= CLOSED_MAX;
    end else if (!sync_gear) begin
      tloop_closed <= CLOSED_MAX;
    end else if (tloop_valid_s3 & tloop_keep) begin
      if (tloop_coast_s3) begin
        if (tloop_closed > CLOSED_MAX - CLOSED_STEP) tloop_closed <= CLOSED_MAX;
        else tloop_closed <= tloop_closed + CLOSED_STEP;
      end else if (tloop_take_s3 && tloop_closed != {CLOSED_W{1'b0}}) begin
        tloop_closed <= tloop_closed - {{(CLOSED_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  wire signed [INT_W-1:0] tloop_int_next = (tloop_sum_s3 > SUM_MAX) ? CORR_MAX[25:0] :
      (tloop_sum_s3 < SUM_MIN) ? CORR_MIN[25:0] : tloop_sum_s3[25:0];

  // The proportional term is kept between strobes because the correction is
  // a step rate. It is dropped while the loop is stopped, so a held step
  // carries the integrator alone. The mean's take pulse follows the same
  // rules.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tloop_int  <= 26'sd0;
      tloop_prop <= 32'sd0;
      tloop_take <= 1'b0;
    end else if (tloop_clear) begin
      tloop_int  <= 26'sd0;
      tloop_prop <= 32'sd0;
      tloop_take <= 1'b0;
    end else if (tloop_load) begin
      tloop_int  <= tloop_load_value;
      tloop_prop <= 32'sd0;
      tloop_take <= 1'b0;
    end else if (!tloop_run) begin
      tloop_prop <= 32'sd0;
      tloop_take <= 1'b0;
    end else if (tloop_valid_s3) begin
      tloop_prop <= tloop_prop_s3;
      tloop_take <= tloop_take_s3 & tloop_data_open;
      tloop_int  <= tloop_int_next;
    end else begin
      tloop_take <= 1'b0;
    end
  end

  // ==========================================================================
  // Integrator mean of the tracking gear
  // ==========================================================================
  // While the gear is low the mean copies I. In the tracking gear each taken
  // strobe moves it towards the new I, with a shift that starts at
  // MEAN_SHIFT_FIRST and grows by one after 2^shift strobes up to
  // MEAN_SHIFT_LAST, so the mean is about that of every taken strobe since
  // the gear rose. The difference, the shift and the sum take one clock
  // each, and the next strobe comes long after them.
  reg signed [MEAN_W-1:0] tloop_mean;
  reg signed [MEAN_W:0] tloop_mean_diff;
  reg tloop_mean_step;
  reg signed [MEAN_W:0] tloop_mean_inc;
  reg tloop_mean_add;
  reg [3:0] tloop_mean_shift;
  reg [MEAN_COUNT_W-1:0] tloop_mean_count;

  wire signed [MEAN_W:0] tloop_int_scaled = {tloop_int[INT_W-1], tloop_int, {MEAN_FRAC{1'b0}}};
  wire signed [MEAN_W:0] tloop_mean_ext = {tloop_mean[MEAN_W-1], tloop_mean};
  // The mean lies between its old value and 2^6 I, so the top bit of the
  // sum only repeats its sign
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [MEAN_W:0] tloop_mean_sum = tloop_mean_ext + tloop_mean_inc;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MEAN_COUNT_W-1:0] tloop_mean_top = (({{(MEAN_COUNT_W-1){1'b0}}, 1'b1}) << tloop_mean_shift) -
      {{(MEAN_COUNT_W-1){1'b0}}, 1'b1};
  wire tloop_mean_last = tloop_mean_shift == MEAN_SHIFT_LAST;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tloop_mean       <= {MEAN_W{1'b0}};
      tloop_mean_diff  <= {(MEAN_W + 1) {1'b0}};
      tloop_mean_step  <= 1'b0;
      tloop_mean_inc   <= {(MEAN_W + 1) {1'b0}};
      tloop_mean_add   <= 1'b0;
      tloop_mean_shift <= MEAN_SHIFT_FIRST;
      tloop_mean_count <= {MEAN_COUNT_W{1'b0}};
    end else if (!sync_gear) begin
      tloop_mean       <= tloop_int_scaled[MEAN_W-1:0];
      tloop_mean_step  <= 1'b0;
      tloop_mean_add   <= 1'b0;
      tloop_mean_shift <= MEAN_SHIFT_FIRST;
      tloop_mean_count <= {MEAN_COUNT_W{1'b0}};
    end else begin
      tloop_mean_step <= tloop_take;
      tloop_mean_add  <= tloop_mean_step;
      if (tloop_take) tloop_mean_diff <= tloop_int_scaled - tloop_mean_ext;
      if (tloop_mean_step) tloop_mean_inc <= tloop_mean_diff >>> tloop_mean_shift;
      if (tloop_mean_add) begin
        tloop_mean <= tloop_mean_sum[MEAN_W-1:0];
        if (!tloop_mean_last) begin
          if (tloop_mean_count == tloop_mean_top) begin
            tloop_mean_shift <= tloop_mean_shift + 4'd1;
            tloop_mean_count <= {MEAN_COUNT_W{1'b0}};
          end else begin
            tloop_mean_count <= tloop_mean_count + {{(MEAN_COUNT_W - 1) {1'b0}}, 1'b1};
          end
        end
      end
    end
  end

  wire signed [INT_W-1:0] tloop_mean_whole = tloop_mean[MEAN_W-1:MEAN_FRAC];

  // The loop history of the controller takes the mean once its window is
  // long (section Timing integrator mean of the loops chapter)
  assign tloop_mean_int  = tloop_mean_whole;
  assign tloop_mean_long = tloop_mean_shift >= MEAN_SHIFT_LONG;

  // ==========================================================================
  // Step correction
  // ==========================================================================
  // The base B of the step is I, or the mean of I after a coasting strobe
  // (whose p is 0). It is written in the clock that writes I, from the same
  // cases, so the step takes no clock more. The mean does not move while the
  // loop coasts.
  reg signed [INT_W-1:0] tloop_base;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tloop_base <= {INT_W{1'b0}};
    end else if (tloop_clear) begin
      tloop_base <= {INT_W{1'b0}};
    end else if (tloop_load) begin
      tloop_base <= tloop_load_value;
    end else if (!tloop_run) begin
      tloop_base <= tloop_int;
    end else if (tloop_valid_s3) begin
      tloop_base <= tloop_coast_s3 ? tloop_mean_whole : tloop_int_next;
    end
  end

  wire signed [32:0] tloop_corr_sum = {{7{tloop_base[INT_W-1]}}, tloop_base}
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
