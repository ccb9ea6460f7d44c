// ============================================================================
// pcpm_sync_amp.v : signal amplitude mean and the scaled verify thresholds
// ============================================================================

`default_nettype none

module pcpm_sync_amp (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        amp_clear,
    input  wire        amp_track,
    input  wire [ 1:0] reg_index_pair,
    input  wire [15:0] reg_verify_peak,
    input  wire [15:0] reg_verify_res,
    input  wire [ 3:0] reg_hold_level,
    input  wire        ssp_dec_valid,
    input  wire        ssp_dec_blank,
    input  wire [17:0] ssp_yon_re,
    input  wire [17:0] ssp_yon_im,
    output reg  [17:0] amp_verify_peak,
    output reg  [17:0] amp_verify_res,
    output reg  [ 3:0] amp_hold_level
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

  reg [MAG_W-1:0] amp_ref;

  always @* begin
    case (reg_index_pair)
      2'd1:    amp_ref = REF_PAIR1;
      2'd2:    amp_ref = REF_PAIR2;
      default: amp_ref = REF_PAIR0;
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
      amp_abs_re_s0 <= 18'd0;
      amp_abs_im_s0 <= 18'd0;
      amp_big_s1    <= 18'd0;
      amp_half_s1   <= 17'd0;
      amp_mag_s2    <= {MAG_W{1'b0}};
    end else begin
      amp_valid_s0 <= ssp_dec_valid & ~ssp_dec_blank & amp_track & ~amp_clear;
      amp_valid_s1 <= amp_valid_s0 & ~amp_clear;
      amp_valid_s2 <= amp_valid_s1 & ~amp_clear;
      if (ssp_dec_valid) begin
        amp_abs_re_s0 <= amp_re_abs;
        amp_abs_im_s0 <= amp_im_abs;
      end
      if (amp_valid_s0) begin
        amp_big_s1  <= (amp_abs_re_s0 > amp_abs_im_s0) ? amp_abs_re_s0 : amp_abs_im_s0;
        amp_half_s1 <= (amp_abs_re_s0 > amp_abs_im_s0) ? amp_abs_im_s0[17:1] : amp_abs_re_s0[17:1];
      end
      if (amp_valid_s1) amp_mag_s2 <= amp_over_s1 ? MAG_MAX : amp_sum_s1[MAG_W-1:0];
    end
  end

  // ==========================================================================
  // Running mean with a gear
  // ==========================================================================
  // The clear sets the mean to the reference of the active pair. Gear g then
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
      amp_mean_q     <= {amp_ref, {FRAC_W{1'b0}}};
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
