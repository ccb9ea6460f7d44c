// ============================================================================
// pcpm_nco_fll.v : lag-product frequency discriminator
// ============================================================================

`default_nettype none

module pcpm_nco_fll (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        nco_clear,
    input  wire [ 1:0] reg_index_pair,
    input  wire        nco_valid,
    input  wire [15:0] nco_i,
    input  wire [15:0] nco_q,
    input  wire [ 1:0] nco_sym_phase,
    output reg         fll_sym_valid,
    output reg  [19:0] fll_sym_err,
    output reg  [15:0] fll_err_filt
);

  `include "pcpm_defs.vh"

  // ==========================================================================
  // Constants
  // ==========================================================================
  // cos and sin of one ramp step, Q1.15
  localparam signed [15:0] RAMP_COS_4_5 = 16'sd25832;
  localparam signed [15:0] RAMP_SIN_4_5 = -16'sd20159;
  localparam signed [15:0] RAMP_COS_5_6 = 16'sd22594;
  localparam signed [15:0] RAMP_SIN_5_6 = -16'sd23731;
  localparam signed [15:0] RAMP_COS_9_10 = 16'sd5602;
  localparam signed [15:0] RAMP_SIN_9_10 = -16'sd32285;

  localparam integer LAG_SHIFT = 14;
  localparam integer ROT_SHIFT = 15;
  localparam signed [32:0] LAG_ROUND = 33'sd8192;
  localparam signed [32:0] ROT_ROUND = 33'sd16384;
  localparam integer FILT_SHIFT = 6;
  localparam integer FILT_W = 28;
  localparam [1:0] LAST_PHASE = 2'd3;

  reg signed [15:0] fll_ramp_cos;
  reg signed [15:0] fll_ramp_sin;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fll_ramp_cos <= RAMP_COS_4_5;
      fll_ramp_sin <= RAMP_SIN_4_5;
    end else begin
      case (reg_index_pair)
        PCPM_IDX_5_6: begin
          fll_ramp_cos <= RAMP_COS_5_6;
          fll_ramp_sin <= RAMP_SIN_5_6;
        end
        PCPM_IDX_9_10: begin
          fll_ramp_cos <= RAMP_COS_9_10;
          fll_ramp_sin <= RAMP_SIN_9_10;
        end
        default: begin
          fll_ramp_cos <= RAMP_COS_4_5;
          fll_ramp_sin <= RAMP_SIN_4_5;
        end
      endcase
    end
  end

  // ==========================================================================
  // Lag products
  // ==========================================================================
  wire signed [15:0] fll_i_cur = nco_i;
  wire signed [15:0] fll_q_cur = nco_q;

  reg signed  [15:0] fll_i_prev;
  reg signed  [15:0] fll_q_prev;
  reg                fll_valid_s0;
  reg         [ 1:0] fll_phase_s0;
  reg signed  [31:0] fll_ii_s0;
  reg signed  [31:0] fll_qq_s0;
  reg signed  [31:0] fll_qi_s0;
  reg signed  [31:0] fll_iq_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fll_i_prev   <= 16'sd0;
      fll_q_prev   <= 16'sd0;
      fll_valid_s0 <= 1'b0;
      fll_phase_s0 <= 2'd0;
      fll_ii_s0    <= 32'sd0;
      fll_qq_s0    <= 32'sd0;
      fll_qi_s0    <= 32'sd0;
      fll_iq_s0    <= 32'sd0;
    end else begin
      fll_valid_s0 <= nco_valid & ~nco_clear;
      if (nco_valid) begin
        fll_i_prev   <= fll_i_cur;
        fll_q_prev   <= fll_q_cur;
        fll_phase_s0 <= nco_sym_phase;
        fll_ii_s0    <= fll_i_cur * fll_i_prev;
        fll_qq_s0    <= fll_q_cur * fll_q_prev;
        fll_qi_s0    <= fll_q_cur * fll_i_prev;
        fll_iq_s0    <= fll_i_cur * fll_q_prev;
      end
    end
  end

  // ==========================================================================
  // Complex sum
  // ==========================================================================
  reg               fll_valid_s1;
  reg        [ 1:0] fll_phase_s1;
  reg signed [32:0] fll_re_s1;
  reg signed [32:0] fll_im_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fll_valid_s1 <= 1'b0;
      fll_phase_s1 <= 2'd0;
      fll_re_s1    <= 33'sd0;
      fll_im_s1    <= 33'sd0;
    end else begin
      fll_valid_s1 <= fll_valid_s0 & ~nco_clear;
      fll_phase_s1 <= fll_phase_s0;
      fll_re_s1    <= {fll_ii_s0[31], fll_ii_s0} + {fll_qq_s0[31], fll_qq_s0};
      fll_im_s1    <= {fll_qi_s0[31], fll_qi_s0} - {fll_iq_s0[31], fll_iq_s0};
    end
  end

  // ==========================================================================
  // Scale to 16 bits
  // ==========================================================================
  function [15:0] sat16_from33;
    input signed [32:0] value;
    begin
      if (value > 33'sd32767) sat16_from33 = 16'h7FFF;
      else if (value < -33'sd32768) sat16_from33 = 16'h8000;
      else sat16_from33 = value[15:0];
    end
  endfunction

  reg               fll_valid_s2;
  reg        [ 1:0] fll_phase_s2;
  reg signed [15:0] fll_re_s2;
  reg signed [15:0] fll_im_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fll_valid_s2 <= 1'b0;
      fll_phase_s2 <= 2'd0;
      fll_re_s2    <= 16'sd0;
      fll_im_s2    <= 16'sd0;
    end else begin
      fll_valid_s2 <= fll_valid_s1 & ~nco_clear;
      fll_phase_s2 <= fll_phase_s1;
      fll_re_s2    <= sat16_from33((fll_re_s1 + LAG_ROUND) >>> LAG_SHIFT);
      fll_im_s2    <= sat16_from33((fll_im_s1 + LAG_ROUND) >>> LAG_SHIFT);
    end
  end

  // ==========================================================================
  // Ramp step removal
  // ==========================================================================
  // Only the imaginary part of the rotated lag product is formed.
  reg               fll_valid_s3;
  reg        [ 1:0] fll_phase_s3;
  reg signed [31:0] fll_im_cos_s3;
  reg signed [31:0] fll_re_sin_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fll_valid_s3  <= 1'b0;
      fll_phase_s3  <= 2'd0;
      fll_im_cos_s3 <= 32'sd0;
      fll_re_sin_s3 <= 32'sd0;
    end else begin
      fll_valid_s3  <= fll_valid_s2 & ~nco_clear;
      fll_phase_s3  <= fll_phase_s2;
      fll_im_cos_s3 <= fll_im_s2 * fll_ramp_cos;
      fll_re_sin_s3 <= fll_re_s2 * fll_ramp_sin;
    end
  end

  reg fll_valid_s4;
  reg [1:0] fll_phase_s4;
  reg signed [17:0] fll_err_s4;
  // The low bits are dropped by the Q1.15 rescale
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [32:0] fll_rot_sum_s3 = {fll_im_cos_s3[31], fll_im_cos_s3}
                                    + {fll_re_sin_s3[31], fll_re_sin_s3} + ROT_ROUND;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [17:0] fll_rot_shift_s3 = fll_rot_sum_s3[ROT_SHIFT+17:ROT_SHIFT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fll_valid_s4 <= 1'b0;
      fll_phase_s4 <= 2'd0;
      fll_err_s4   <= 18'sd0;
    end else begin
      fll_valid_s4 <= fll_valid_s3 & ~nco_clear;
      fll_phase_s4 <= fll_phase_s3;
      fll_err_s4   <= fll_rot_shift_s3;
    end
  end

  // ==========================================================================
  // Symbol sum
  // ==========================================================================
  reg signed  [19:0] fll_sum;
  wire signed [19:0] fll_sum_next = fll_sum + {{2{fll_err_s4[17]}}, fll_err_s4};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fll_sum       <= 20'sd0;
      fll_sym_valid <= 1'b0;
      fll_sym_err   <= 20'd0;
    end else if (nco_clear) begin
      fll_sum       <= 20'sd0;
      fll_sym_valid <= 1'b0;
      fll_sym_err   <= 20'd0;
    end else begin
      fll_sym_valid <= 1'b0;
      if (fll_valid_s4) begin
        if (fll_phase_s4 == LAST_PHASE) begin
          fll_sum       <= 20'sd0;
          fll_sym_valid <= 1'b1;
          fll_sym_err   <= fll_sum_next;
        end else begin
          fll_sum <= fll_sum_next;
        end
      end
    end
  end

  // ==========================================================================
  // Settling filter
  // ==========================================================================
  // Leaky average over 2^FILT_SHIFT symbols, kept with FILT_SHIFT fraction
  // bits. Its magnitude never exceeds 2^FILT_SHIFT times the largest symbol
  // error, so it cannot overflow.
  reg signed  [FILT_W-1:0] fll_filt_acc;
  reg signed  [FILT_W-1:0] fll_filt_diff;
  reg                      fll_filt_step;
  reg                      fll_filt_out;
  wire signed [FILT_W-1:0] fll_filt_mean = fll_filt_acc >>> FILT_SHIFT;
  wire signed [FILT_W-1:0] fll_sym_err_ext = {{(FILT_W - 20) {fll_sym_err[19]}}, fll_sym_err};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fll_filt_acc  <= {FILT_W{1'b0}};
      fll_filt_diff <= {FILT_W{1'b0}};
      fll_filt_step <= 1'b0;
      fll_filt_out  <= 1'b0;
      fll_err_filt  <= 16'd0;
    end else if (nco_clear) begin
      fll_filt_acc  <= {FILT_W{1'b0}};
      fll_filt_diff <= {FILT_W{1'b0}};
      fll_filt_step <= 1'b0;
      fll_filt_out  <= 1'b0;
      fll_err_filt  <= 16'd0;
    end else begin
      fll_filt_step <= fll_sym_valid;
      fll_filt_out  <= fll_filt_step;
      if (fll_sym_valid) begin
        fll_filt_diff <= fll_sym_err_ext - fll_filt_mean;
      end
      if (fll_filt_step) begin
        fll_filt_acc <= fll_filt_acc + fll_filt_diff;
      end
      if (fll_filt_out) begin
        if (fll_filt_mean > 28'sd32767) fll_err_filt <= 16'h7FFF;
        else if (fll_filt_mean < -28'sd32768) fll_err_filt <= 16'h8000;
        else fll_err_filt <= fll_filt_mean[15:0];
      end
    end
  end

endmodule

`default_nettype wire
