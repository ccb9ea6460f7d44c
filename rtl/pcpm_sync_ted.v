// ============================================================================
// pcpm_sync_ted.v : referenced early-late timing detector
// ============================================================================

`default_nettype none

module pcpm_sync_ted (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        ted_keep,
    input  wire [ 1:0] reg_index_pair,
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
    output reg         ted_valid,
    output reg  [15:0] ted_err,
    output reg         ted_gate,
    output reg         ted_hold
);

  `include "pcpm_defs.vh"

  localparam integer Y_W = 18;
  localparam integer D_W = Y_W + 1;
  localparam integer T_W = 24;
  localparam integer PROD_W = D_W + T_W;
  localparam integer SUM_W = PROD_W + 1;
  localparam integer SPLIT = 8;
  localparam integer MANT_SHIFT = 8;
  localparam integer ERR_SHIFT = 14;
  localparam [2:0] RUN_MAX = 3'd7;
  localparam integer SCALED_W = SUM_W - ERR_SHIFT;
  localparam signed [SCALED_W-1:0] ERR_MAX = 32767;
  localparam signed [SCALED_W-1:0] ERR_MIN = -32767;

  // ==========================================================================
  // Reference
  // ==========================================================================
  // The reference moves after the strobe has taken its value, so a strobe
  // is measured against the earlier on-time correlations only. The
  // difference and the shifted add take one clock each, and the next strobe
  // comes long after both.
  reg signed [Y_W-1:0] ted_ref_re;
  reg signed [Y_W-1:0] ted_ref_im;
  reg ted_ref_move;
  reg signed [Y_W:0] ted_ref_diff_re;
  reg signed [Y_W:0] ted_ref_diff_im;
  reg [2:0] ted_ref_shift;

  wire signed [Y_W:0] ted_ref_next_re = $signed(
      {ted_ref_re[Y_W-1], ted_ref_re}
  ) + (ted_ref_diff_re >>> ted_ref_shift);
  wire signed [Y_W:0] ted_ref_next_im = $signed(
      {ted_ref_im[Y_W-1], ted_ref_im}
  ) + (ted_ref_diff_im >>> ted_ref_shift);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ted_ref_move    <= 1'b0;
      ted_ref_diff_re <= {(Y_W + 1) {1'b0}};
      ted_ref_diff_im <= {(Y_W + 1) {1'b0}};
      ted_ref_shift   <= 3'd0;
    end else begin
      ted_ref_move <= ssp_dec_valid;
      if (ssp_dec_valid) begin
        ted_ref_diff_re <= $signed(
            {ssp_yon_re[Y_W-1], ssp_yon_re}
        ) - $signed(
            {ted_ref_re[Y_W-1], ted_ref_re}
        );
        ted_ref_diff_im <= $signed(
            {ssp_yon_im[Y_W-1], ssp_yon_im}
        ) - $signed(
            {ted_ref_im[Y_W-1], ted_ref_im}
        );
        ted_ref_shift <= reg_tim_info_shift;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ted_ref_re <= {Y_W{1'b0}};
      ted_ref_im <= {Y_W{1'b0}};
    end else if (ted_ref_move) begin
      ted_ref_re <= ted_ref_next_re[Y_W-1:0];
      ted_ref_im <= ted_ref_next_im[Y_W-1:0];
    end
  end

  // ==========================================================================
  // Scaled reference
  // ==========================================================================
  // T = R q^2 2^(2m - 16), formed in every clock from R two clocks earlier.
  // R settles two clocks after a strobe, so T is ready long before the next.
  localparam integer T1_W = Y_W + 1;
  localparam integer T2_W = T1_W + 1;

  reg signed [T1_W-1:0] ted_t1_re;
  reg signed [T1_W-1:0] ted_t1_im;
  reg        [     8:0] ted_t1_mant;
  reg        [     1:0] ted_t1_exp;
  reg signed [ T_W-1:0] ted_t_re;
  reg signed [ T_W-1:0] ted_t_im;

  // Each product drops its low byte. The mantissa is below 2^9, so R q / 2^8
  // fits 19 bits and its product with q 20 bits.
  wire signed [Y_W+9:0] ted_p1_re = ted_ref_re * $signed({1'b0, amp_scale_mant});
  wire signed [Y_W+9:0] ted_p1_im = ted_ref_im * $signed({1'b0, amp_scale_mant});
  wire signed [T1_W+9:0] ted_p2_re = ted_t1_re * $signed({1'b0, ted_t1_mant});
  wire signed [T1_W+9:0] ted_p2_im = ted_t1_im * $signed({1'b0, ted_t1_mant});
  wire signed [T2_W-1:0] ted_t2_re = ted_p2_re[T2_W+MANT_SHIFT-1:MANT_SHIFT];
  wire signed [T2_W-1:0] ted_t2_im = ted_p2_im[T2_W+MANT_SHIFT-1:MANT_SHIFT];
  wire signed [T_W-1:0] ted_t2_re_ext = {{(T_W - T2_W) {ted_t2_re[T2_W-1]}}, ted_t2_re};
  wire signed [T_W-1:0] ted_t2_im_ext = {{(T_W - T2_W) {ted_t2_im[T2_W-1]}}, ted_t2_im};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ted_t1_re   <= {T1_W{1'b0}};
      ted_t1_im   <= {T1_W{1'b0}};
      ted_t1_mant <= 9'd256;
      ted_t1_exp  <= 2'd0;
      ted_t_re    <= {T_W{1'b0}};
      ted_t_im    <= {T_W{1'b0}};
    end else begin
      ted_t1_re   <= ted_p1_re[Y_W+MANT_SHIFT:MANT_SHIFT];
      ted_t1_im   <= ted_p1_im[Y_W+MANT_SHIFT:MANT_SHIFT];
      ted_t1_mant <= amp_scale_mant;
      ted_t1_exp  <= amp_scale_exp;
      ted_t_re    <= ted_t2_re_ext <<< {ted_t1_exp, 1'b0};
      ted_t_im    <= ted_t2_im_ext <<< {ted_t1_exp, 1'b0};
    end
  end

  // ==========================================================================
  // Information gate
  // ==========================================================================
  reg  [1:0] ted_kept_sym;
  reg  [2:0] ted_run;

  wire       ted_repeat = ssp_dec_pair[1:0] == ted_kept_sym;
  wire [2:0] ted_run_next = !ted_repeat ? 3'd0 : (ted_run == RUN_MAX) ? RUN_MAX : ted_run + 3'd1;
  wire       ted_hold_next = reg_tim_info_en & (ted_run_next >= reg_tim_info_run);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ted_kept_sym <= 2'd0;
      ted_run      <= 3'd0;
      ted_hold     <= 1'b0;
    end else if (ssp_dec_valid) begin
      ted_kept_sym <= ssp_dec_pair[3:2];
      ted_run      <= ted_run_next;
      ted_hold     <= ted_hold_next;
    end
  end

  // ==========================================================================
  // Early-late difference
  // ==========================================================================
  // A marked strobe closes the gate like a periodic run, so it gives a zero
  // error but still moves the reference and the run count.
  wire signed [Y_W-1:0] ted_ye_re = ssp_ye_re;
  wire signed [Y_W-1:0] ted_ye_im = ssp_ye_im;
  wire signed [Y_W-1:0] ted_yl_re = ssp_yl_re;
  wire signed [Y_W-1:0] ted_yl_im = ssp_yl_im;

  reg                   ted_valid_s0;
  reg                   ted_first_s0;
  reg                   ted_gate_s0;
  reg         [    1:0] ted_pair_s0;
  reg signed  [D_W-1:0] ted_diff_re_s0;
  reg signed  [D_W-1:0] ted_diff_im_s0;
  reg signed  [T_W-1:0] ted_ref_re_s0;
  reg signed  [T_W-1:0] ted_ref_im_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ted_valid_s0   <= 1'b0;
      ted_first_s0   <= 1'b0;
      ted_gate_s0    <= 1'b0;
      ted_pair_s0    <= 2'd0;
      ted_diff_re_s0 <= {D_W{1'b0}};
      ted_diff_im_s0 <= {D_W{1'b0}};
      ted_ref_re_s0  <= {T_W{1'b0}};
      ted_ref_im_s0  <= {T_W{1'b0}};
    end else begin
      ted_valid_s0 <= ssp_dec_valid & ted_keep;
      ted_first_s0 <= ssp_dec_valid;
      if (ssp_dec_valid) begin
        ted_gate_s0    <= ssp_dec_blank | ted_hold_next;
        ted_pair_s0    <= reg_index_pair;
        ted_diff_re_s0 <= {ted_yl_re[Y_W-1], ted_yl_re} - {ted_ye_re[Y_W-1], ted_ye_re};
        ted_diff_im_s0 <= {ted_yl_im[Y_W-1], ted_yl_im} - {ted_ye_im[Y_W-1], ted_ye_im};
        ted_ref_re_s0  <= ted_t_re;
        ted_ref_im_s0  <= ted_t_im;
      end
    end
  end

  // ==========================================================================
  // Multiplier, real products first
  // ==========================================================================
  // Both products go through one multiplier on consecutive clocks. The
  // reference is split into three bytes, one partial product each.
  wire signed [        D_W-1:0] ted_mul_a = ted_first_s0 ? ted_diff_re_s0 : ted_diff_im_s0;
  wire signed [        T_W-1:0] ted_mul_b = ted_first_s0 ? ted_ref_re_s0 : ted_ref_im_s0;
  wire signed [        SPLIT:0] ted_mul_b_lo = {1'b0, ted_mul_b[SPLIT-1:0]};
  wire signed [        SPLIT:0] ted_mul_b_mid = {1'b0, ted_mul_b[2*SPLIT-1:SPLIT]};
  wire signed [T_W-2*SPLIT-1:0] ted_mul_b_hi = ted_mul_b[T_W-1:2*SPLIT];

  reg                           ted_valid_s1;
  reg                           ted_gate_s1;
  reg signed  [     PROD_W-1:0] ted_part_lo_s1;
  reg signed  [     PROD_W-1:0] ted_part_mid_s1;
  reg signed  [     PROD_W-1:0] ted_part_hi_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ted_valid_s1   <= 1'b0;
      ted_gate_s1    <= 1'b0;
      ted_part_lo_s1  <= {PROD_W{1'b0}};
      ted_part_mid_s1 <= {PROD_W{1'b0}};
      ted_part_hi_s1  <= {PROD_W{1'b0}};
    end else begin
      ted_valid_s1   <= ted_valid_s0 & ted_keep;
      ted_gate_s1    <= ted_gate_s0;
      ted_part_lo_s1  <= ted_mul_a * ted_mul_b_lo;
      ted_part_mid_s1 <= ted_mul_a * ted_mul_b_mid;
      ted_part_hi_s1  <= ted_mul_a * ted_mul_b_hi;
    end
  end

  reg                     ted_valid_s2;
  reg                     ted_gate_s2;
  reg signed [PROD_W-1:0] ted_prod_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ted_valid_s2 <= 1'b0;
      ted_gate_s2  <= 1'b0;
      ted_prod_s2  <= {PROD_W{1'b0}};
    end else begin
      ted_valid_s2 <= ted_valid_s1 & ted_keep;
      ted_gate_s2  <= ted_gate_s1;
      ted_prod_s2  <= (ted_part_hi_s1 <<< (2 * SPLIT)) + (ted_part_mid_s1 <<< SPLIT) + ted_part_lo_s1;
    end
  end

  // ==========================================================================
  // Sum of the products
  // ==========================================================================
  reg                     ted_valid_s3;
  reg                     ted_gate_s3;
  reg signed [PROD_W-1:0] ted_prod_re_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ted_valid_s3   <= 1'b0;
      ted_gate_s3    <= 1'b0;
      ted_prod_re_s3 <= {PROD_W{1'b0}};
    end else begin
      ted_valid_s3   <= ted_valid_s2 & ted_keep;
      ted_gate_s3    <= ted_gate_s2;
      ted_prod_re_s3 <= ted_prod_s2;
    end
  end

  reg                    ted_valid_s4;
  reg                    ted_gate_s4;
  reg signed [SUM_W-1:0] ted_sum_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ted_valid_s4 <= 1'b0;
      ted_gate_s4  <= 1'b0;
      ted_sum_s4   <= {SUM_W{1'b0}};
    end else begin
      ted_valid_s4 <= ted_valid_s3 & ted_keep;
      ted_gate_s4 <= ted_gate_s3;
      ted_sum_s4   <= {ted_prod_re_s3[PROD_W-1], ted_prod_re_s3} + {ted_prod_s2[PROD_W-1], ted_prod_s2};
    end
  end

  // ==========================================================================
  // Scale, saturation and gate
  // ==========================================================================
  // The scale halves from pair to pair, against the detector slope that
  // grows with the modulation index
  reg signed [SCALED_W-1:0] ted_scaled;

  always @(*) begin
    case (ted_pair_s0)
      PCPM_IDX_5_6:  ted_scaled = {ted_sum_s4[SUM_W-1], ted_sum_s4[SUM_W-1:ERR_SHIFT+1]};
      PCPM_IDX_9_10: ted_scaled = {{2{ted_sum_s4[SUM_W-1]}}, ted_sum_s4[SUM_W-1:ERR_SHIFT+2]};
      default:       ted_scaled = ted_sum_s4[SUM_W-1:ERR_SHIFT];
    endcase
  end

  // The floor of the scale and the top bits of the reference update, which
  // stay within the range of Y_on, are dropped
  wire ted_unused = &{1'b0, ted_sum_s4[ERR_SHIFT-1:0], ted_ref_next_re[Y_W], ted_ref_next_im[Y_W],
      ted_p1_re[Y_W+9], ted_p1_im[Y_W+9], ted_p1_re[MANT_SHIFT-1:0], ted_p1_im[MANT_SHIFT-1:0],
      ted_p2_re[T1_W+9:T2_W+MANT_SHIFT], ted_p2_im[T1_W+9:T2_W+MANT_SHIFT],
      ted_p2_re[MANT_SHIFT-1:0], ted_p2_im[MANT_SHIFT-1:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ted_valid <= 1'b0;
      ted_err   <= 16'd0;
      ted_gate  <= 1'b0;
    end else begin
      ted_valid <= ted_valid_s4 & ted_keep;
      ted_gate  <= ted_gate_s4;
      if (ted_gate_s4) ted_err <= 16'd0;
      else if (ted_scaled > ERR_MAX) ted_err <= ERR_MAX[15:0];
      else if (ted_scaled < ERR_MIN) ted_err <= ERR_MIN[15:0];
      else ted_err <= ted_scaled[15:0];
    end
  end

endmodule

`default_nettype wire
