// ============================================================================
// pcpm_in_dc.v : constant-modulus step of the input DC estimate
// ============================================================================
//
// For each output sample of pcpm_in, the squared modulus of the gained
// sample is compared with its running mean, and the error times the
// DC-corrected sample is the step of the DC estimate. A converter offset
// breaks the constant envelope and is found this way, while a spectral line
// of the signal itself is not. The step is scaled by a power of two from the
// leading one of the running mean, so that the loop gain does not depend on
// the signal level, and the DC shift is taken as at least SHIFT_MIN, which
// keeps the loop stable with margin. After reset, and after DC removal was
// off, the shift is lowered by one for 2^shift moving samples, once M has
// had 256 samples to settle, so that more of an offset is removed by the
// start of PLL. The step of sample n is taken by sample
// n + 3 at its estimate update, so the result does not depend on the spacing
// of the samples. The step has 19 fraction bits, and up to a geared shift of
// 16 it is a multiple of 8. Above 16 the working shift stops and the step
// is placed U = shift - 16 bits finer, which keeps the loop gain.

`default_nettype none

module pcpm_in_dc #(
    // Step width: the scaled step saturates to STEP_W - 3 bits before it is
    // placed on the 19-bit fraction
    parameter integer STEP_W = 38
) (
    input  wire                     clk,
    input  wire                     rst_n,
    // One strobe per sample, in the clock of its blanker decision
    input  wire                     dc_valid,
    input  wire signed [      15:0] dc_g_i,
    input  wire signed [      15:0] dc_g_q,
    input  wire signed [      15:0] dc_y_i,
    input  wire signed [      15:0] dc_y_q,
    input  wire                     dc_blank,
    input  wire                     dc_enable,
    input  wire                     dc_move,
    input  wire        [       4:0] dc_shift,
    // One strobe per sample at its estimate update, taking a step
    input  wire                     dc_take,
    output wire signed [STEP_W-1:0] dc_step_i,
    output wire signed [STEP_W-1:0] dc_step_q,
    // M as the earlier samples left it, in the clock before a sample's update
    output wire                     dc_power_valid,
    output wire        [      31:0] dc_power
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam integer SW = 16;
  localparam integer HALF_W = SW / 2;
  localparam integer PART_W = SW + HALF_W + 1;
  localparam integer PSUM_W = PART_W + HALF_W;
  localparam integer SQ_W = 2 * SW;
  localparam integer POW_W = 32;
  localparam integer ERR_W = POW_W + 1;
  localparam integer PROD_W = 2 * SW;
  localparam integer STEP_LEFT = 9;
  localparam integer WIDE_W = PROD_W + STEP_LEFT;
  localparam integer LEAD_W = 5;
  localparam integer SHIFT_W = 5;
  localparam integer FINE_W = 2;
  localparam integer COARSE_W = STEP_W - 3;
  localparam integer WSH_W = 5;
  // Smallest leading one of M the step is scaled for
  localparam [LEAD_W-1:0] LEAD_MIN = 5'd16;
  // Working shift = coarse DC shift + lead - WSH_OFFSET, with WSH_OFFSET = 25 -
  // (STEP_LEFT - 3): at a lead of 25 the step is scaled as 2^3 / 2^shift
  localparam [WSH_W:0] WSH_OFFSET = 6'd19;
  localparam [SHIFT_W-1:0] SHIFT_MIN = 5'd5;
  localparam [SHIFT_W-1:0] SHIFT_COARSE_MAX = 5'd16;
  localparam signed [COARSE_W-1:0] STEP_MAX = {1'b0, {(COARSE_W - 1) {1'b1}}};
  localparam signed [COARSE_W-1:0] STEP_MIN = {1'b1, {(COARSE_W - 1) {1'b0}}};
  localparam integer P_SHIFT = 6;
  localparam integer E_SHIFT = 12;
  localparam [POW_W-1:0] P_RESET = 32'h0200_0000;
  localparam integer SLOTS = 4;
  localparam integer SLOT_W = 2;
  localparam [SLOT_W-1:0] TAKE_RESET = 2'd1;
  // The error is clamped to twice the power of two of M's leading one, at
  // least 2^17 and at most 2^27, the most a 16-bit error after E_SHIFT holds
  localparam [POW_W-1:0] LIM_FLOOR = 32'h0001_FFFF;
  localparam [POW_W-1:0] LIM_CEIL = 32'h07FF_FFFF;
  localparam [1:0] GEAR_START = 2'd2;
  localparam integer GEAR_CNT_W = 18;
  // Samples of the first gear, four time constants of M from its reset value
  localparam [GEAR_CNT_W-1:0] GEAR_WAIT_LAST = 18'd255;

  // ==========================================================================
  // Gear of the DC shift
  // ==========================================================================
  // Gear 2 keeps the shift while M settles, gear 1 lowers it by one for
  // 2^shift moving samples, and gear 0 keeps it from then on. The count ends
  // at or past its last value, so a shift lowered in gear 1 ends it at once.
  reg  [           1:0] dc_gear;
  reg  [GEAR_CNT_W-1:0] dc_gear_cnt;
  wire [   SHIFT_W-1:0] dc_shift_floor = (dc_shift < SHIFT_MIN) ? SHIFT_MIN : dc_shift;
  wire                  dc_gear_fast = (dc_gear == 2'd1) && (dc_shift_floor != SHIFT_MIN);
  wire [   SHIFT_W-1:0] dc_shift_geared = dc_gear_fast ? dc_shift_floor - 1'b1 : dc_shift_floor;
  // Last count of gear 1: 2^shift - 1, the shift at most 18
  wire [GEAR_CNT_W-1:0] dc_gear_last = (dc_gear == 2'd2) ? GEAR_WAIT_LAST :
      ({{(GEAR_CNT_W - 1) {1'b0}}, 1'b1} << dc_shift_geared) - 1'b1;
  wire                  dc_gear_moves = dc_valid & dc_move & ~dc_blank;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_gear     <= GEAR_START;
      dc_gear_cnt <= {GEAR_CNT_W{1'b0}};
    end else if (dc_valid && !dc_enable) begin
      dc_gear     <= GEAR_START;
      dc_gear_cnt <= {GEAR_CNT_W{1'b0}};
    end else if (dc_gear_moves && dc_gear != 2'd0) begin
      if (dc_gear_cnt >= dc_gear_last) begin
        dc_gear     <= dc_gear - 2'd1;
        dc_gear_cnt <= {GEAR_CNT_W{1'b0}};
      end else begin
        dc_gear_cnt <= dc_gear_cnt + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Stage 1: partial products of the squares by the bytes of each half
  // ==========================================================================
  reg                     dc_v_c1;
  reg signed [PART_W-1:0] dc_sq_hi_i_c1;
  reg signed [PART_W-1:0] dc_sq_lo_i_c1;
  reg signed [PART_W-1:0] dc_sq_hi_q_c1;
  reg signed [PART_W-1:0] dc_sq_lo_q_c1;
  reg signed [    SW-1:0] dc_y_i_c1;
  reg signed [    SW-1:0] dc_y_q_c1;
  reg                     dc_blank_c1;
  reg                     dc_move_c1;
  reg        [ SHIFT_W-1:0] dc_shift_c1;
  reg        [  FINE_W-1:0] dc_fine_c1;
  wire       [ SHIFT_W-1:0] dc_shift_coarse = (dc_shift_geared > SHIFT_COARSE_MAX) ? SHIFT_COARSE_MAX :
      dc_shift_geared;
  /* verilator lint_off UNUSEDSIGNAL */
  wire       [ SHIFT_W-1:0] dc_shift_fine = dc_shift_geared - dc_shift_coarse;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_v_c1       <= 1'b0;
      dc_sq_hi_i_c1 <= {PART_W{1'b0}};
      dc_sq_lo_i_c1 <= {PART_W{1'b0}};
      dc_sq_hi_q_c1 <= {PART_W{1'b0}};
      dc_sq_lo_q_c1 <= {PART_W{1'b0}};
      dc_y_i_c1     <= {SW{1'b0}};
      dc_y_q_c1     <= {SW{1'b0}};
      dc_blank_c1   <= 1'b0;
      dc_move_c1    <= 1'b0;
      dc_shift_c1   <= {SHIFT_W{1'b0}};
      dc_fine_c1    <= {FINE_W{1'b0}};
    end else begin
      dc_v_c1 <= dc_valid;
      if (dc_valid) begin
        dc_sq_hi_i_c1 <= dc_g_i * $signed(dc_g_i[SW-1:HALF_W]);
        dc_sq_lo_i_c1 <= dc_g_i * $signed({1'b0, dc_g_i[HALF_W-1:0]});
        dc_sq_hi_q_c1 <= dc_g_q * $signed(dc_g_q[SW-1:HALF_W]);
        dc_sq_lo_q_c1 <= dc_g_q * $signed({1'b0, dc_g_q[HALF_W-1:0]});
        dc_y_i_c1     <= dc_y_i;
        dc_y_q_c1     <= dc_y_q;
        dc_blank_c1   <= dc_blank;
        dc_move_c1    <= dc_move & ~dc_blank;
        dc_shift_c1   <= dc_shift_coarse;
        dc_fine_c1    <= dc_shift_fine[FINE_W-1:0];
      end
    end
  end

  // ==========================================================================
  // Stage 2: the two squares
  // ==========================================================================
  // The partial sums are one bit wider than the products they give; the
  // product of two 16-bit values fits 32 bits, so the top bit is dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PSUM_W-1:0] dc_sqs_i = $signed(
      {dc_sq_hi_i_c1, {HALF_W{1'b0}}}
  ) + $signed(
      {{HALF_W{dc_sq_lo_i_c1[PART_W-1]}}, dc_sq_lo_i_c1}
  );
  wire signed [PSUM_W-1:0] dc_sqs_q = $signed(
      {dc_sq_hi_q_c1, {HALF_W{1'b0}}}
  ) + $signed(
      {{HALF_W{dc_sq_lo_q_c1[PART_W-1]}}, dc_sq_lo_q_c1}
  );
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SQ_W-1:0] dc_sq_i = dc_sqs_i[SQ_W-1:0];
  wire [SQ_W-1:0] dc_sq_q = dc_sqs_q[SQ_W-1:0];

  reg dc_v_c2;
  reg [SQ_W-1:0] dc_sq_i_c2;
  reg [SQ_W-1:0] dc_sq_q_c2;
  reg signed [SW-1:0] dc_y_i_c2;
  reg signed [SW-1:0] dc_y_q_c2;
  reg dc_blank_c2;
  reg dc_move_c2;
  reg [SHIFT_W-1:0] dc_shift_c2;
  reg [FINE_W-1:0] dc_fine_c2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_v_c2     <= 1'b0;
      dc_sq_i_c2  <= {SQ_W{1'b0}};
      dc_sq_q_c2  <= {SQ_W{1'b0}};
      dc_y_i_c2   <= {SW{1'b0}};
      dc_y_q_c2   <= {SW{1'b0}};
      dc_blank_c2 <= 1'b0;
      dc_move_c2  <= 1'b0;
      dc_shift_c2 <= {SHIFT_W{1'b0}};
      dc_fine_c2  <= {FINE_W{1'b0}};
    end else begin
      dc_v_c2 <= dc_v_c1;
      if (dc_v_c1) begin
        dc_sq_i_c2  <= dc_sq_i;
        dc_sq_q_c2  <= dc_sq_q;
        dc_y_i_c2   <= dc_y_i_c1;
        dc_y_q_c2   <= dc_y_q_c1;
        dc_blank_c2 <= dc_blank_c1;
        dc_move_c2  <= dc_move_c1;
        dc_shift_c2 <= dc_shift_c1;
        dc_fine_c2  <= dc_fine_c1;
      end
    end
  end

  // ==========================================================================
  // Stage 3: squared modulus; stage 4: its error against the running mean
  // ==========================================================================
  // Each square is at most 2^30, so the sum fits 32 unsigned bits.
  reg                    dc_v_c3;
  reg        [POW_W-1:0] dc_pow_c3;
  reg signed [   SW-1:0] dc_y_i_c3;
  reg signed [   SW-1:0] dc_y_q_c3;
  reg                    dc_blank_c3;
  reg                    dc_move_c3;
  reg        [SHIFT_W-1:0] dc_shift_c3;
  reg        [ FINE_W-1:0] dc_fine_c3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_v_c3     <= 1'b0;
      dc_pow_c3   <= {POW_W{1'b0}};
      dc_y_i_c3   <= {SW{1'b0}};
      dc_y_q_c3   <= {SW{1'b0}};
      dc_blank_c3 <= 1'b0;
      dc_move_c3  <= 1'b0;
      dc_shift_c3 <= {SHIFT_W{1'b0}};
      dc_fine_c3  <= {FINE_W{1'b0}};
    end else begin
      dc_v_c3 <= dc_v_c2;
      if (dc_v_c2) begin
        dc_pow_c3   <= dc_sq_i_c2 + dc_sq_q_c2;
        dc_y_i_c3   <= dc_y_i_c2;
        dc_y_q_c3   <= dc_y_q_c2;
        dc_blank_c3 <= dc_blank_c2;
        dc_move_c3  <= dc_move_c2;
        dc_shift_c3 <= dc_shift_c2;
        dc_fine_c3  <= dc_fine_c2;
      end
    end
  end

  // The mean is updated in stage 5, one clock after the error of this sample
  // and at least three before the error of the next.
  reg        [ POW_W-1:0] dc_pow_mean;
  reg                     dc_v_c4;
  reg signed [ ERR_W-1:0] dc_err_c4;
  reg signed [    SW-1:0] dc_y_i_c4;
  reg signed [    SW-1:0] dc_y_q_c4;
  reg                     dc_blank_c4;
  reg                     dc_move_c4;
  reg        [ SHIFT_W-1:0] dc_shift_c4;
  reg        [  FINE_W-1:0] dc_fine_c4;
  reg        [LEAD_W-1:0] dc_lead_c4;
  wire       [LEAD_W-1:0] dc_lead = lead_one(dc_pow_mean);
  reg        [ POW_W-1:0] dc_lim_c4;
  wire       [ POW_W-1:0] dc_lim = (smear(dc_pow_mean) | LIM_FLOOR) & LIM_CEIL;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_v_c4     <= 1'b0;
      dc_err_c4   <= {ERR_W{1'b0}};
      dc_y_i_c4   <= {SW{1'b0}};
      dc_y_q_c4   <= {SW{1'b0}};
      dc_blank_c4 <= 1'b0;
      dc_move_c4  <= 1'b0;
      dc_shift_c4 <= {SHIFT_W{1'b0}};
      dc_fine_c4  <= {FINE_W{1'b0}};
      dc_lead_c4  <= LEAD_MIN;
      dc_lim_c4   <= LIM_FLOOR;
    end else begin
      dc_v_c4 <= dc_v_c3;
      if (dc_v_c3) begin
        dc_err_c4   <= $signed({1'b0, dc_pow_c3}) - $signed({1'b0, dc_pow_mean});
        dc_y_i_c4   <= dc_y_i_c3;
        dc_y_q_c4   <= dc_y_q_c3;
        dc_blank_c4 <= dc_blank_c3;
        dc_move_c4  <= dc_move_c3;
        dc_shift_c4 <= dc_shift_c3;
        dc_fine_c4  <= dc_fine_c3;
        dc_lead_c4  <= (dc_lead < LEAD_MIN) ? LEAD_MIN : dc_lead;
        dc_lim_c4   <= dc_lim;
      end
    end
  end

  // ==========================================================================
  // Stage 5: running mean, error to 16 bits
  // ==========================================================================
  // The mean moves toward the squared modulus by a fraction of the error, so
  // it stays between its old value and the modulus and needs no saturation.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [ERR_W-1:0] dc_mean_step = dc_err_c4 >>> P_SHIFT;
  wire signed [ERR_W:0] dc_mean_next = $signed({2'b00, dc_pow_mean}) + dc_mean_step;
  /* verilator lint_on UNUSEDSIGNAL */
  // The error is over its limit where its magnitude (its complement when
  // negative) has a bit above the limit's mask; then it takes the mask, or
  // its complement, the limit 2^(lead + 1) - 1 or -2^(lead + 1). Within the
  // limit it fits the 16 bits taken after E_SHIFT.
  wire dc_err_neg = dc_err_c4[ERR_W-1];
  wire [POW_W-1:0] dc_err_mag = dc_err_neg ? ~dc_err_c4[POW_W-1:0] : dc_err_c4[POW_W-1:0];
  wire dc_err_over = |(dc_err_mag & ~dc_lim_c4);
  wire [POW_W-1:0] dc_err_lim = dc_err_neg ? ~dc_lim_c4 : dc_lim_c4;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [POW_W-1:0] dc_err_sel = dc_err_over ? dc_err_lim : dc_err_c4[POW_W-1:0];
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [SW-1:0] dc_err16 = dc_err_sel[E_SHIFT+SW-1:E_SHIFT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_pow_mean <= P_RESET;
    end else if (dc_v_c4 && !dc_blank_c4) begin
      dc_pow_mean <= dc_mean_next[POW_W-1:0];
    end
  end

  reg                    dc_v_c5;
  reg signed [   SW-1:0] dc_err_c5;
  reg signed [   SW-1:0] dc_y_i_c5;
  reg signed [   SW-1:0] dc_y_q_c5;
  reg                    dc_move_c5;
  reg        [WSH_W-1:0] dc_shift_c5;
  reg        [FINE_W-1:0] dc_fine_c5;
  // Coarse shift 5 to 16 plus lead 16 to 31 less 19: 2 to 28
  /* verilator lint_off UNUSEDSIGNAL */
  wire       [  WSH_W:0] dc_wsh = {1'b0, dc_shift_c4} + {1'b0, dc_lead_c4} - WSH_OFFSET;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_v_c5     <= 1'b0;
      dc_err_c5   <= {SW{1'b0}};
      dc_y_i_c5   <= {SW{1'b0}};
      dc_y_q_c5   <= {SW{1'b0}};
      dc_move_c5  <= 1'b0;
      dc_shift_c5 <= {WSH_W{1'b0}};
      dc_fine_c5  <= {FINE_W{1'b0}};
    end else begin
      dc_v_c5 <= dc_v_c4;
      if (dc_v_c4) begin
        dc_err_c5   <= dc_err16;
        dc_y_i_c5   <= dc_y_i_c4;
        dc_y_q_c5   <= dc_y_q_c4;
        dc_move_c5  <= dc_move_c4;
        dc_shift_c5 <= dc_wsh[WSH_W-1:0];
        dc_fine_c5  <= dc_fine_c4;
      end
    end
  end

  // ==========================================================================
  // Stage 6: partial products of the error by the bytes of the sample
  // ==========================================================================
  reg                     dc_v_c6;
  reg signed [PART_W-1:0] dc_pr_hi_i_c6;
  reg signed [PART_W-1:0] dc_pr_lo_i_c6;
  reg signed [PART_W-1:0] dc_pr_hi_q_c6;
  reg signed [PART_W-1:0] dc_pr_lo_q_c6;
  reg                     dc_move_c6;
  reg        [ WSH_W-1:0] dc_shift_c6;
  reg        [FINE_W-1:0] dc_fine_c6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_v_c6       <= 1'b0;
      dc_pr_hi_i_c6 <= {PART_W{1'b0}};
      dc_pr_lo_i_c6 <= {PART_W{1'b0}};
      dc_pr_hi_q_c6 <= {PART_W{1'b0}};
      dc_pr_lo_q_c6 <= {PART_W{1'b0}};
      dc_move_c6    <= 1'b0;
      dc_shift_c6   <= {WSH_W{1'b0}};
      dc_fine_c6    <= {FINE_W{1'b0}};
    end else begin
      dc_v_c6 <= dc_v_c5;
      if (dc_v_c5) begin
        dc_pr_hi_i_c6 <= dc_err_c5 * $signed(dc_y_i_c5[SW-1:HALF_W]);
        dc_pr_lo_i_c6 <= dc_err_c5 * $signed({1'b0, dc_y_i_c5[HALF_W-1:0]});
        dc_pr_hi_q_c6 <= dc_err_c5 * $signed(dc_y_q_c5[SW-1:HALF_W]);
        dc_pr_lo_q_c6 <= dc_err_c5 * $signed({1'b0, dc_y_q_c5[HALF_W-1:0]});
        dc_move_c6    <= dc_move_c5;
        dc_shift_c6   <= dc_shift_c5;
        dc_fine_c6    <= dc_fine_c5;
      end
    end
  end

  // ==========================================================================
  // Stage 7: products; stage 8: scaled step into its slot
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PSUM_W-1:0] dc_prods_i = $signed(
      {dc_pr_hi_i_c6, {HALF_W{1'b0}}}
  ) + $signed(
      {{HALF_W{dc_pr_lo_i_c6[PART_W-1]}}, dc_pr_lo_i_c6}
  );
  wire signed [PSUM_W-1:0] dc_prods_q = $signed(
      {dc_pr_hi_q_c6, {HALF_W{1'b0}}}
  ) + $signed(
      {{HALF_W{dc_pr_lo_q_c6[PART_W-1]}}, dc_pr_lo_q_c6}
  );
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [PROD_W-1:0] dc_prod_i = dc_prods_i[PROD_W-1:0];
  wire signed [PROD_W-1:0] dc_prod_q = dc_prods_q[PROD_W-1:0];

  reg dc_v_c7;
  reg signed [PROD_W-1:0] dc_prod_i_c7;
  reg signed [PROD_W-1:0] dc_prod_q_c7;
  reg dc_move_c7;
  reg [WSH_W-1:0] dc_shift_c7;
  reg [FINE_W-1:0] dc_fine_c7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_v_c7      <= 1'b0;
      dc_prod_i_c7 <= {PROD_W{1'b0}};
      dc_prod_q_c7 <= {PROD_W{1'b0}};
      dc_move_c7   <= 1'b0;
      dc_shift_c7  <= {WSH_W{1'b0}};
      dc_fine_c7   <= {FINE_W{1'b0}};
    end else begin
      dc_v_c7 <= dc_v_c6;
      if (dc_v_c6) begin
        dc_prod_i_c7 <= dc_prod_i;
        dc_prod_q_c7 <= dc_prod_q;
        dc_move_c7   <= dc_move_c6;
        dc_shift_c7  <= dc_shift_c6;
        dc_fine_c7   <= dc_fine_c6;
      end
    end
  end

  wire signed [WIDE_W-1:0] dc_wide_i = $signed({dc_prod_i_c7, {STEP_LEFT{1'b0}}}) >>> dc_shift_c7;
  wire signed [WIDE_W-1:0] dc_wide_q = $signed({dc_prod_q_c7, {STEP_LEFT{1'b0}}}) >>> dc_shift_c7;
  wire signed [COARSE_W-1:0] dc_sat_i = sat_step(dc_wide_i);
  wire signed [COARSE_W-1:0] dc_sat_q = sat_step(dc_wide_q);
  wire [1:0] dc_place = 2'd3 - dc_fine_c7;
  wire signed [STEP_W-1:0] dc_new_i = $signed({{3{dc_sat_i[COARSE_W-1]}}, dc_sat_i}) <<< dc_place;
  wire signed [STEP_W-1:0] dc_new_q = $signed({{3{dc_sat_q[COARSE_W-1]}}, dc_sat_q}) <<< dc_place;

  // Four slots hold the steps of the last samples, written in sample order
  // and taken three samples later. A blanked, frozen or disabled sample
  // writes a zero step, so every sample fills its slot.
  reg signed [STEP_W-1:0] dc_slot_i[0:SLOTS-1];
  reg signed [STEP_W-1:0] dc_slot_q[0:SLOTS-1];
  reg [SLOT_W-1:0] dc_put;
  reg [SLOT_W-1:0] dc_get;

  integer n;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (n = 0; n < SLOTS; n = n + 1) begin
        dc_slot_i[n] <= {STEP_W{1'b0}};
        dc_slot_q[n] <= {STEP_W{1'b0}};
      end
      dc_put <= {SLOT_W{1'b0}};
    end else if (dc_v_c7) begin
      dc_slot_i[dc_put] <= dc_move_c7 ? dc_new_i : {STEP_W{1'b0}};
      dc_slot_q[dc_put] <= dc_move_c7 ? dc_new_q : {STEP_W{1'b0}};
      dc_put            <= dc_put + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_get <= TAKE_RESET;
    end else if (dc_take) begin
      dc_get <= dc_get + 1'b1;
    end
  end

  assign dc_power_valid = dc_v_c4;
  assign dc_power = dc_pow_mean;

  assign dc_step_i = dc_slot_i[dc_get];
  assign dc_step_q = dc_slot_q[dc_get];

  // ==========================================================================
  // Functions
  // ==========================================================================
  // Position of the leading one (0 for a value of 0 or 1)
  function automatic [LEAD_W-1:0] lead_one;
    input [POW_W-1:0] value;
    integer b;
    begin
      lead_one = {LEAD_W{1'b0}};
      for (b = 1; b < POW_W; b = b + 1) begin
        if (value[b]) begin
          lead_one = b[LEAD_W-1:0];
        end
      end
    end
  endfunction

  // Every bit at and below the leading one set
  function automatic [POW_W-1:0] smear;
    input [POW_W-1:0] value;
    reg [POW_W-1:0] v;
    begin
      v = value | (value >> 1);
      v = v | (v >> 2);
      v = v | (v >> 4);
      v = v | (v >> 8);
      smear = v | (v >> 16);
    end
  endfunction

  // Scaled step saturated to COARSE_W bits
  function automatic [COARSE_W-1:0] sat_step;
    input signed [WIDE_W-1:0] value;
    begin
      if (value > $signed({{(WIDE_W - COARSE_W) {1'b0}}, STEP_MAX})) begin
        sat_step = STEP_MAX;
      end else if (value < $signed({{(WIDE_W - COARSE_W) {1'b1}}, STEP_MIN})) begin
        sat_step = STEP_MIN;
      end else begin
        sat_step = value[COARSE_W-1:0];
      end
    end
  endfunction

endmodule

`default_nettype wire
