// ============================================================================
// pcpm_rsmp_farrow.v : cubic Farrow interpolator and symbol tags
// ============================================================================

`default_nettype none

module pcpm_rsmp_farrow (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        far_flush,
    input  wire [31:0] far_step,
    input  wire        far_slip,
    input  wire        far_in_valid,
    input  wire [15:0] far_in_i,
    input  wire [15:0] far_in_q,
    input  wire        far_in_blank,
    output reg         far_out_valid,
    output reg  [15:0] far_out_i,
    output reg  [15:0] far_out_q,
    output reg  [ 1:0] far_out_phase,
    output reg         far_out_parity,
    output reg         far_out_start,
    output reg         far_out_blank
);

  `include "pcpm_defs.vh"

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam integer SW = PCPM_SMP_W;
  localparam integer TAPS = 4;
  localparam integer WIN_W = TAPS * SW;
  localparam integer POS_W = 33;
  localparam integer FRAC_W = 30;
  localparam integer MU_W = 16;
  localparam integer E_W = 20;
  localparam integer W_W = 16;
  localparam integer W_HALF_W = W_W / 2;
  localparam integer PART_W = SW + W_HALF_W + 1;
  localparam integer SUM_W = 34;
  localparam integer OUT_FRAC_W = 14;

  localparam [POS_W-1:0] POS_ONE = 33'h0_4000_0000;
  localparam [POS_W-1:0] POS_START = 33'h0_C000_0000;
  localparam signed [E_W-1:0] E_TWO = 20'sh2_0000;
  localparam signed [E_W-1:0] E_ROUND = 20'sd4;
  localparam [SUM_W-1:0] SUM_HALF = 34'd1 << (OUT_FRAC_W - 1);
  localparam signed [SW-1:0] SMP_MAX = 16'sh7FFF;
  localparam signed [SW-1:0] SMP_MIN = -16'sh8000;

  localparam [1:0] CTL_IDLE = 2'd0;
  localparam [1:0] CTL_FIRST = 2'd1;
  localparam [1:0] CTL_GAP = 2'd2;
  localparam [1:0] CTL_SECOND = 2'd3;

  // ==========================================================================
  // Window and interpolation control
  // ==========================================================================
  // Window slot 0 holds the newest sample. Outputs fall between slots 2
  // and 1, so the position counts from slot 2 in input samples.
  reg  [WIN_W-1:0] far_win_i;
  reg  [WIN_W-1:0] far_win_q;
  reg  [ TAPS-1:0] far_win_blank;
  reg  [POS_W-1:0] far_pos;
  reg  [     31:0] far_step_lat;
  reg  [      1:0] far_ctl;

  wire             far_due = (far_pos[POS_W-1:FRAC_W] == 3'd0);
  wire             far_check = (far_ctl == CTL_FIRST) | (far_ctl == CTL_SECOND);
  wire             far_emit = far_check & far_due & ~far_in_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far_win_i     <= {WIN_W{1'b0}};
      far_win_q     <= {WIN_W{1'b0}};
      far_win_blank <= {TAPS{1'b0}};
      far_pos       <= POS_START;
      far_step_lat  <= 32'd0;
      far_ctl       <= CTL_IDLE;
    end else if (far_flush) begin
      far_win_i     <= {WIN_W{1'b0}};
      far_win_q     <= {WIN_W{1'b0}};
      far_win_blank <= {TAPS{1'b0}};
      far_pos       <= POS_START;
      far_step_lat  <= 32'd0;
      far_ctl       <= CTL_IDLE;
    end else if (far_in_valid) begin
      far_win_i     <= {far_win_i[WIN_W-SW-1:0], far_in_i};
      far_win_q     <= {far_win_q[WIN_W-SW-1:0], far_in_q};
      far_win_blank <= {far_win_blank[TAPS-2:0], far_in_blank};
      far_pos       <= far_pos - POS_ONE;
      far_step_lat  <= far_step;
      far_ctl       <= CTL_FIRST;
    end else begin
      case (far_ctl)
        CTL_FIRST: far_ctl <= CTL_GAP;
        CTL_GAP:   far_ctl <= CTL_SECOND;
        default:   far_ctl <= CTL_IDLE;
      endcase
      if (far_emit) begin
        far_pos <= far_pos + {1'b0, far_step_lat};
      end
    end
  end

  // ==========================================================================
  // Blank flag pipe
  // ==========================================================================
  // Bit k is in step with far_v_sk. Any flagged window sample flags the
  // output, whatever mu weights it with.
  localparam integer FAR_LAT = 8;

  reg [FAR_LAT-1:0] far_blank_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far_blank_pipe <= {FAR_LAT{1'b0}};
    end else if (far_flush) begin
      far_blank_pipe <= {FAR_LAT{1'b0}};
    end else begin
      far_blank_pipe <= {far_blank_pipe[FAR_LAT-2:0], far_emit & (|far_win_blank)};
    end
  end

  // ==========================================================================
  // Stage 0: emitted point
  // ==========================================================================
  reg             far_v_s0;
  reg [WIN_W-1:0] far_tap_i_s0;
  reg [WIN_W-1:0] far_tap_q_s0;
  reg [ MU_W-1:0] far_mu_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far_v_s0     <= 1'b0;
      far_tap_i_s0 <= {WIN_W{1'b0}};
      far_tap_q_s0 <= {WIN_W{1'b0}};
      far_mu_s0    <= {MU_W{1'b0}};
    end else if (far_flush) begin
      far_v_s0 <= 1'b0;
    end else begin
      far_v_s0 <= far_emit;
      if (far_emit) begin
        far_tap_i_s0 <= far_win_i;
        far_tap_q_s0 <= far_win_q;
        far_mu_s0    <= far_pos[FRAC_W-1:FRAC_W-MU_W];
      end
    end
  end

  // ==========================================================================
  // Stages 1 and 2: powers of mu
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*MU_W-1:0] far_mu_sq = far_mu_s0 * far_mu_s0;
  /* verilator lint_on UNUSEDSIGNAL */

  reg               far_v_s1;
  reg  [ WIN_W-1:0] far_tap_i_s1;
  reg  [ WIN_W-1:0] far_tap_q_s1;
  reg  [  MU_W-1:0] far_mu_s1;
  reg  [  MU_W-1:0] far_mu2_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far_v_s1     <= 1'b0;
      far_tap_i_s1 <= {WIN_W{1'b0}};
      far_tap_q_s1 <= {WIN_W{1'b0}};
      far_mu_s1    <= {MU_W{1'b0}};
      far_mu2_s1   <= {MU_W{1'b0}};
    end else if (far_flush) begin
      far_v_s1 <= 1'b0;
    end else begin
      far_v_s1 <= far_v_s0;
      if (far_v_s0) begin
        far_tap_i_s1 <= far_tap_i_s0;
        far_tap_q_s1 <= far_tap_q_s0;
        far_mu_s1    <= far_mu_s0;
        far_mu2_s1   <= far_mu_sq[2*MU_W-1:MU_W];
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*MU_W-1:0] far_mu_cube = far_mu2_s1 * far_mu_s1;
  /* verilator lint_on UNUSEDSIGNAL */

  reg               far_v_s2;
  reg  [ WIN_W-1:0] far_tap_i_s2;
  reg  [ WIN_W-1:0] far_tap_q_s2;
  reg  [  MU_W-1:0] far_mu_s2;
  reg  [  MU_W-1:0] far_mu2_s2;
  reg  [  MU_W-1:0] far_mu3_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far_v_s2     <= 1'b0;
      far_tap_i_s2 <= {WIN_W{1'b0}};
      far_tap_q_s2 <= {WIN_W{1'b0}};
      far_mu_s2    <= {MU_W{1'b0}};
      far_mu2_s2   <= {MU_W{1'b0}};
      far_mu3_s2   <= {MU_W{1'b0}};
    end else if (far_flush) begin
      far_v_s2 <= 1'b0;
    end else begin
      far_v_s2 <= far_v_s1;
      if (far_v_s1) begin
        far_tap_i_s2 <= far_tap_i_s1;
        far_tap_q_s2 <= far_tap_q_s1;
        far_mu_s2    <= far_mu_s1;
        far_mu2_s2   <= far_mu2_s1;
        far_mu3_s2   <= far_mu_cube[2*MU_W-1:MU_W];
      end
    end
  end

  // ==========================================================================
  // Stage 3: weight polynomials
  // ==========================================================================
  // Twice the cubic-convolution weights (a = -1/2) in units of 2^-16
  wire signed [  E_W-1:0] far_m1 = $signed({{(E_W - MU_W) {1'b0}}, far_mu_s2});
  wire signed [  E_W-1:0] far_m2 = $signed({{(E_W - MU_W) {1'b0}}, far_mu2_s2});
  wire signed [  E_W-1:0] far_m3 = $signed({{(E_W - MU_W) {1'b0}}, far_mu3_s2});

  reg                     far_v_s3;
  reg         [WIN_W-1:0] far_tap_i_s3;
  reg         [WIN_W-1:0] far_tap_q_s3;
  reg         [4*E_W-1:0] far_e_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far_v_s3     <= 1'b0;
      far_tap_i_s3 <= {WIN_W{1'b0}};
      far_tap_q_s3 <= {WIN_W{1'b0}};
      far_e_s3     <= {(4 * E_W) {1'b0}};
    end else if (far_flush) begin
      far_v_s3 <= 1'b0;
    end else begin
      far_v_s3 <= far_v_s2;
      if (far_v_s2) begin
        far_tap_i_s3 <= far_tap_i_s2;
        far_tap_q_s3 <= far_tap_q_s2;
        // slot 0 is x[n+2], slot 3 is x[n-1]
        far_e_s3[0*E_W+:E_W] <= far_m3 - far_m2;
        far_e_s3[1*E_W+:E_W] <= (far_m2 <<< 2) - far_m3 - (far_m3 <<< 1) + far_m1;
        far_e_s3[2*E_W+:E_W] <= far_m3 + (far_m3 <<< 1) - far_m2 - (far_m2 <<< 2) + E_TWO;
        far_e_s3[3*E_W+:E_W] <= (far_m2 <<< 1) - far_m3 - far_m1;
      end
    end
  end

  // ==========================================================================
  // Stage 4: rounded weights, Q1.14
  // ==========================================================================
  reg                    far_v_s4;
  reg     [   WIN_W-1:0] far_tap_i_s4;
  reg     [   WIN_W-1:0] far_tap_q_s4;
  reg     [TAPS*W_W-1:0] far_w_s4;

  integer                t;

  // Only bits 18:3 of the rounded sum are kept, the weights fit 16 bits
  /* verilator lint_off UNUSEDSIGNAL */
  always @(posedge clk or negedge rst_n) begin : weights
    reg signed [E_W-1:0] rounded;
    if (!rst_n) begin
      far_v_s4     <= 1'b0;
      far_tap_i_s4 <= {WIN_W{1'b0}};
      far_tap_q_s4 <= {WIN_W{1'b0}};
      far_w_s4     <= {(TAPS * W_W) {1'b0}};
    end else if (far_flush) begin
      far_v_s4 <= 1'b0;
    end else begin
      far_v_s4 <= far_v_s3;
      if (far_v_s3) begin
        far_tap_i_s4 <= far_tap_i_s3;
        far_tap_q_s4 <= far_tap_q_s3;
        for (t = 0; t < TAPS; t = t + 1) begin
          rounded = $signed(far_e_s3[t*E_W+:E_W]) + E_ROUND;
          far_w_s4[t*W_W+:W_W] <= rounded[W_W+2:3];
        end
      end
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Stage 5: tap partial products
  // ==========================================================================
  // Each weight is split into a signed upper and an unsigned lower byte,
  // and stage 6 sums the partial products of two taps.
  reg                   far_v_s5;
  reg [TAPS*PART_W-1:0] far_part_hi_i_s5;
  reg [TAPS*PART_W-1:0] far_part_lo_i_s5;
  reg [TAPS*PART_W-1:0] far_part_hi_q_s5;
  reg [TAPS*PART_W-1:0] far_part_lo_q_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far_v_s5         <= 1'b0;
      far_part_hi_i_s5 <= {(TAPS * PART_W) {1'b0}};
      far_part_lo_i_s5 <= {(TAPS * PART_W) {1'b0}};
      far_part_hi_q_s5 <= {(TAPS * PART_W) {1'b0}};
      far_part_lo_q_s5 <= {(TAPS * PART_W) {1'b0}};
    end else if (far_flush) begin
      far_v_s5 <= 1'b0;
    end else begin
      far_v_s5 <= far_v_s4;
      if (far_v_s4) begin
        for (t = 0; t < TAPS; t = t + 1) begin
          far_part_hi_i_s5[t*PART_W+:PART_W] <= $signed(
              far_tap_i_s4[t*SW+:SW]
          ) * $signed(
              far_w_s4[t*W_W+W_HALF_W+:W_HALF_W]
          );
          far_part_lo_i_s5[t*PART_W+:PART_W] <= $signed(
              far_tap_i_s4[t*SW+:SW]
          ) * $signed(
              {1'b0, far_w_s4[t*W_W+:W_HALF_W]}
          );
          far_part_hi_q_s5[t*PART_W+:PART_W] <= $signed(
              far_tap_q_s4[t*SW+:SW]
          ) * $signed(
              far_w_s4[t*W_W+W_HALF_W+:W_HALF_W]
          );
          far_part_lo_q_s5[t*PART_W+:PART_W] <= $signed(
              far_tap_q_s4[t*SW+:SW]
          ) * $signed(
              {1'b0, far_w_s4[t*W_W+:W_HALF_W]}
          );
        end
      end
    end
  end

  // ==========================================================================
  // Stages 6 and 7: adder tree
  // ==========================================================================
  function signed [SUM_W-1:0] tap_product;
    input [PART_W-1:0] high;
    input [PART_W-1:0] low;
    begin
      tap_product = $signed({{(SUM_W - PART_W - W_HALF_W) {high[PART_W-1]}}, high, {W_HALF_W{1'b0}}}
          ) + $signed({{(SUM_W - PART_W) {low[PART_W-1]}}, low});
    end
  endfunction

  wire signed [SUM_W-1:0] far_p0_i = tap_product(
      far_part_hi_i_s5[0*PART_W+:PART_W], far_part_lo_i_s5[0*PART_W+:PART_W]
  );
  wire signed [SUM_W-1:0] far_p1_i = tap_product(
      far_part_hi_i_s5[1*PART_W+:PART_W], far_part_lo_i_s5[1*PART_W+:PART_W]
  );
  wire signed [SUM_W-1:0] far_p2_i = tap_product(
      far_part_hi_i_s5[2*PART_W+:PART_W], far_part_lo_i_s5[2*PART_W+:PART_W]
  );
  wire signed [SUM_W-1:0] far_p3_i = tap_product(
      far_part_hi_i_s5[3*PART_W+:PART_W], far_part_lo_i_s5[3*PART_W+:PART_W]
  );
  wire signed [SUM_W-1:0] far_p0_q = tap_product(
      far_part_hi_q_s5[0*PART_W+:PART_W], far_part_lo_q_s5[0*PART_W+:PART_W]
  );
  wire signed [SUM_W-1:0] far_p1_q = tap_product(
      far_part_hi_q_s5[1*PART_W+:PART_W], far_part_lo_q_s5[1*PART_W+:PART_W]
  );
  wire signed [SUM_W-1:0] far_p2_q = tap_product(
      far_part_hi_q_s5[2*PART_W+:PART_W], far_part_lo_q_s5[2*PART_W+:PART_W]
  );
  wire signed [SUM_W-1:0] far_p3_q = tap_product(
      far_part_hi_q_s5[3*PART_W+:PART_W], far_part_lo_q_s5[3*PART_W+:PART_W]
  );

  reg far_v_s6;
  reg signed [SUM_W-1:0] far_sa_i_s6;
  reg signed [SUM_W-1:0] far_sb_i_s6;
  reg signed [SUM_W-1:0] far_sa_q_s6;
  reg signed [SUM_W-1:0] far_sb_q_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far_v_s6    <= 1'b0;
      far_sa_i_s6 <= {SUM_W{1'b0}};
      far_sb_i_s6 <= {SUM_W{1'b0}};
      far_sa_q_s6 <= {SUM_W{1'b0}};
      far_sb_q_s6 <= {SUM_W{1'b0}};
    end else if (far_flush) begin
      far_v_s6 <= 1'b0;
    end else begin
      far_v_s6 <= far_v_s5;
      if (far_v_s5) begin
        far_sa_i_s6 <= far_p0_i + far_p1_i;
        far_sb_i_s6 <= far_p2_i + far_p3_i;
        far_sa_q_s6 <= far_p0_q + far_p1_q;
        far_sb_q_s6 <= far_p2_q + far_p3_q;
      end
    end
  end

  reg                    far_v_s7;
  reg signed [SUM_W-1:0] far_sum_i_s7;
  reg signed [SUM_W-1:0] far_sum_q_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far_v_s7     <= 1'b0;
      far_sum_i_s7 <= {SUM_W{1'b0}};
      far_sum_q_s7 <= {SUM_W{1'b0}};
    end else if (far_flush) begin
      far_v_s7 <= 1'b0;
    end else begin
      far_v_s7 <= far_v_s6;
      if (far_v_s6) begin
        far_sum_i_s7 <= far_sa_i_s6 + far_sb_i_s6;
        far_sum_q_s7 <= far_sa_q_s6 + far_sb_q_s6;
      end
    end
  end

  // ==========================================================================
  // Stage 8: output and symbol tags
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SUM_W-1:0] far_round_i = far_sum_i_s7 + SUM_HALF;
  wire signed [SUM_W-1:0] far_round_q = far_sum_q_s7 + SUM_HALF;
  /* verilator lint_on UNUSEDSIGNAL */

  // A slip makes the next output repeat the tag of the one before it
  reg                     far_slip_pend;
  wire                    far_repeat = far_slip_pend | far_slip;
  wire        [      1:0] far_next_phase = far_repeat ? far_out_phase : far_out_phase + 2'd1;
  wire                    far_wrap = ~far_repeat & (far_out_phase == 2'd3);
  wire                    far_next_parity = far_out_parity ^ far_wrap;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far_out_valid  <= 1'b0;
      far_out_i      <= {SW{1'b0}};
      far_out_q      <= {SW{1'b0}};
      far_out_phase  <= 2'd3;
      far_out_parity <= 1'b1;
      far_out_start  <= 1'b0;
      far_out_blank  <= 1'b0;
      far_slip_pend  <= 1'b0;
    end else if (far_flush) begin
      far_out_valid  <= 1'b0;
      far_out_blank  <= 1'b0;
      far_out_phase  <= 2'd3;
      far_out_parity <= 1'b1;
      far_out_start  <= 1'b0;
      far_slip_pend  <= 1'b0;
    end else begin
      far_out_valid <= far_v_s7;
      far_out_blank <= far_v_s7 & far_blank_pipe[FAR_LAT-1];
      far_out_start <= far_v_s7 & (far_next_phase == 2'd0);
      if (far_v_s7) begin
        far_out_i      <= sat_sample(far_round_i[SUM_W-1:OUT_FRAC_W]);
        far_out_q      <= sat_sample(far_round_q[SUM_W-1:OUT_FRAC_W]);
        far_out_phase  <= far_next_phase;
        far_out_parity <= far_next_parity;
        far_slip_pend  <= 1'b0;
      end else if (far_slip) begin
        far_slip_pend <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Functions
  // ==========================================================================
  function automatic [SW-1:0] sat_sample;
    input signed [SUM_W-OUT_FRAC_W-1:0] value;
    begin
      if (value > $signed({{(SUM_W - OUT_FRAC_W - SW) {1'b0}}, SMP_MAX})) begin
        sat_sample = SMP_MAX;
      end else if (value < $signed({{(SUM_W - OUT_FRAC_W - SW) {1'b1}}, SMP_MIN})) begin
        sat_sample = SMP_MIN;
      end else begin
        sat_sample = value[SW-1:0];
      end
    end
  endfunction

endmodule

`default_nettype wire
