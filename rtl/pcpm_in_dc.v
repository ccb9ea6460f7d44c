// ============================================================================
// pcpm_in_dc.v : constant-modulus step of the input DC estimate
// ============================================================================
//
// For each output sample of pcpm_in, the squared modulus of the gained
// sample is compared with its running mean, and the error times the
// DC-corrected sample is the step of the DC estimate. A converter offset
// breaks the constant envelope and is found this way, while a spectral line
// of the signal itself is not. The step of sample n is taken by sample n + 3
// at its estimate update, so the result does not depend on the spacing of
// the samples.

`default_nettype none

module pcpm_in_dc #(
    // Step width: a 32-bit product and STEP_LEFT = 3 bits of scale
    parameter integer STEP_W = 35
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
    input  wire                     dc_move,
    input  wire        [       3:0] dc_shift,
    // One strobe per sample at its estimate update, taking a step
    input  wire                     dc_take,
    output wire signed [STEP_W-1:0] dc_step_i,
    output wire signed [STEP_W-1:0] dc_step_q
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
  localparam integer STEP_LEFT = STEP_W - PROD_W;
  localparam integer P_SHIFT = 6;
  localparam integer E_SHIFT = 12;
  localparam [POW_W-1:0] P_RESET = 32'h0200_0000;
  localparam integer SLOTS = 4;
  localparam integer SLOT_W = 2;
  localparam [SLOT_W-1:0] TAKE_RESET = 2'd1;
  localparam signed [SW-1:0] ERR_MAX = 16'sh7FFF;
  localparam signed [SW-1:0] ERR_MIN = -16'sh8000;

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
  reg        [       3:0] dc_shift_c1;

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
      dc_shift_c1   <= 4'd0;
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
        dc_shift_c1   <= dc_shift;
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
  reg [3:0] dc_shift_c2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_v_c2     <= 1'b0;
      dc_sq_i_c2  <= {SQ_W{1'b0}};
      dc_sq_q_c2  <= {SQ_W{1'b0}};
      dc_y_i_c2   <= {SW{1'b0}};
      dc_y_q_c2   <= {SW{1'b0}};
      dc_blank_c2 <= 1'b0;
      dc_move_c2  <= 1'b0;
      dc_shift_c2 <= 4'd0;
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
  reg        [      3:0] dc_shift_c3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_v_c3     <= 1'b0;
      dc_pow_c3   <= {POW_W{1'b0}};
      dc_y_i_c3   <= {SW{1'b0}};
      dc_y_q_c3   <= {SW{1'b0}};
      dc_blank_c3 <= 1'b0;
      dc_move_c3  <= 1'b0;
      dc_shift_c3 <= 4'd0;
    end else begin
      dc_v_c3 <= dc_v_c2;
      if (dc_v_c2) begin
        dc_pow_c3   <= dc_sq_i_c2 + dc_sq_q_c2;
        dc_y_i_c3   <= dc_y_i_c2;
        dc_y_q_c3   <= dc_y_q_c2;
        dc_blank_c3 <= dc_blank_c2;
        dc_move_c3  <= dc_move_c2;
        dc_shift_c3 <= dc_shift_c2;
      end
    end
  end

  // The mean is updated in stage 5, one clock after the error of this sample
  // and at least three before the error of the next.
  reg        [POW_W-1:0] dc_pow_mean;
  reg                    dc_v_c4;
  reg signed [ERR_W-1:0] dc_err_c4;
  reg signed [   SW-1:0] dc_y_i_c4;
  reg signed [   SW-1:0] dc_y_q_c4;
  reg                    dc_blank_c4;
  reg                    dc_move_c4;
  reg        [      3:0] dc_shift_c4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_v_c4     <= 1'b0;
      dc_err_c4   <= {ERR_W{1'b0}};
      dc_y_i_c4   <= {SW{1'b0}};
      dc_y_q_c4   <= {SW{1'b0}};
      dc_blank_c4 <= 1'b0;
      dc_move_c4  <= 1'b0;
      dc_shift_c4 <= 4'd0;
    end else begin
      dc_v_c4 <= dc_v_c3;
      if (dc_v_c3) begin
        dc_err_c4   <= $signed({1'b0, dc_pow_c3}) - $signed({1'b0, dc_pow_mean});
        dc_y_i_c4   <= dc_y_i_c3;
        dc_y_q_c4   <= dc_y_q_c3;
        dc_blank_c4 <= dc_blank_c3;
        dc_move_c4  <= dc_move_c3;
        dc_shift_c4 <= dc_shift_c3;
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
  wire signed [ERR_W-1:0] dc_err_high = dc_err_c4 >>> E_SHIFT;
  wire signed [ERR_W:0] dc_mean_next = $signed({2'b00, dc_pow_mean}) + dc_mean_step;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [SW-1:0] dc_err16 = dc_err_high > $signed(
      {{(ERR_W - SW) {1'b0}}, ERR_MAX}
  ) ? ERR_MAX : dc_err_high < $signed(
      {{(ERR_W - SW) {1'b1}}, ERR_MIN}
  ) ? ERR_MIN : dc_err_high[SW-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_pow_mean <= P_RESET;
    end else if (dc_v_c4 && !dc_blank_c4) begin
      dc_pow_mean <= dc_mean_next[POW_W-1:0];
    end
  end

  reg                 dc_v_c5;
  reg signed [SW-1:0] dc_err_c5;
  reg signed [SW-1:0] dc_y_i_c5;
  reg signed [SW-1:0] dc_y_q_c5;
  reg                 dc_move_c5;
  reg        [   3:0] dc_shift_c5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_v_c5     <= 1'b0;
      dc_err_c5   <= {SW{1'b0}};
      dc_y_i_c5   <= {SW{1'b0}};
      dc_y_q_c5   <= {SW{1'b0}};
      dc_move_c5  <= 1'b0;
      dc_shift_c5 <= 4'd0;
    end else begin
      dc_v_c5 <= dc_v_c4;
      if (dc_v_c4) begin
        dc_err_c5   <= dc_err16;
        dc_y_i_c5   <= dc_y_i_c4;
        dc_y_q_c5   <= dc_y_q_c4;
        dc_move_c5  <= dc_move_c4;
        dc_shift_c5 <= dc_shift_c4;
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
  reg        [       3:0] dc_shift_c6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_v_c6       <= 1'b0;
      dc_pr_hi_i_c6 <= {PART_W{1'b0}};
      dc_pr_lo_i_c6 <= {PART_W{1'b0}};
      dc_pr_hi_q_c6 <= {PART_W{1'b0}};
      dc_pr_lo_q_c6 <= {PART_W{1'b0}};
      dc_move_c6    <= 1'b0;
      dc_shift_c6   <= 4'd0;
    end else begin
      dc_v_c6 <= dc_v_c5;
      if (dc_v_c5) begin
        dc_pr_hi_i_c6 <= dc_err_c5 * $signed(dc_y_i_c5[SW-1:HALF_W]);
        dc_pr_lo_i_c6 <= dc_err_c5 * $signed({1'b0, dc_y_i_c5[HALF_W-1:0]});
        dc_pr_hi_q_c6 <= dc_err_c5 * $signed(dc_y_q_c5[SW-1:HALF_W]);
        dc_pr_lo_q_c6 <= dc_err_c5 * $signed({1'b0, dc_y_q_c5[HALF_W-1:0]});
        dc_move_c6    <= dc_move_c5;
        dc_shift_c6   <= dc_shift_c5;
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
  reg [3:0] dc_shift_c7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_v_c7      <= 1'b0;
      dc_prod_i_c7 <= {PROD_W{1'b0}};
      dc_prod_q_c7 <= {PROD_W{1'b0}};
      dc_move_c7   <= 1'b0;
      dc_shift_c7  <= 4'd0;
    end else begin
      dc_v_c7 <= dc_v_c6;
      if (dc_v_c6) begin
        dc_prod_i_c7 <= dc_prod_i;
        dc_prod_q_c7 <= dc_prod_q;
        dc_move_c7   <= dc_move_c6;
        dc_shift_c7  <= dc_shift_c6;
      end
    end
  end

  wire signed [STEP_W-1:0] dc_new_i = $signed({dc_prod_i_c7, {STEP_LEFT{1'b0}}}) >>> dc_shift_c7;
  wire signed [STEP_W-1:0] dc_new_q = $signed({dc_prod_q_c7, {STEP_LEFT{1'b0}}}) >>> dc_shift_c7;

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

  assign dc_step_i = dc_slot_i[dc_get];
  assign dc_step_q = dc_slot_q[dc_get];

endmodule

`default_nettype wire
