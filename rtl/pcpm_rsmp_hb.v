// ============================================================================
// pcpm_rsmp_hb.v : 15-tap compensating half-band FIR
// ============================================================================

`default_nettype none

module pcpm_rsmp_hb (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        hb_flush,
    input  wire [ 1:0] hb_mode,
    input  wire        hb_in_valid,
    input  wire [15:0] hb_in_i,
    input  wire [15:0] hb_in_q,
    input  wire        hb_in_blank,
    output reg         hb_out_valid,
    output reg  [15:0] hb_out_i,
    output reg  [15:0] hb_out_q,
    output reg         hb_out_blank
);

  `include "pcpm_defs.vh"

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam integer SW = PCPM_SMP_W;
  localparam integer TAPS = 15;
  localparam integer CENTER = 7;
  localparam integer PAIRS = 4;
  localparam integer COEF_W = 16;
  localparam integer PRE_W = SW + 1;
  localparam integer COEF_HALF_W = COEF_W / 2;
  localparam integer PART_W = PRE_W + COEF_HALF_W + 1;
  localparam integer ACC_W = 34;
  localparam integer FRAC_W = 16;
  localparam integer RES_W = ACC_W - FRAC_W;

  // Odd taps h[7-k] = h[7+k] in units of 2^-16 with the center at one half.
  // A least-squares fit over 0..0.08 and 0.42..0.5 of the input rate, with
  // the passband aimed at half the droop of a fourth-order CIC, then rounded
  // so that the taps sum to exactly 65536.
  localparam signed [COEF_W-1:0] HB_H1 = 16'sd20373;
  localparam signed [COEF_W-1:0] HB_H3 = -16'sd5006;
  localparam signed [COEF_W-1:0] HB_H5 = 16'sd1164;
  localparam signed [COEF_W-1:0] HB_H7 = -16'sd147;

  localparam [ACC_W-1:0] ROUND_HALF = 34'd1 << (FRAC_W - 1);
  localparam signed [SW-1:0] SMP_MAX = 16'sh7FFF;
  localparam signed [SW-1:0] SMP_MIN = -16'sh8000;

  // ==========================================================================
  // Mode and delay line
  // ==========================================================================
  wire               hb_decim = (hb_mode == PCPM_HB_DECIM);
  wire               hb_filter = (hb_mode == PCPM_HB_FILTER);
  wire               hb_bypass = ~hb_decim & ~hb_filter;

  reg  [TAPS*SW-1:0] hb_line_i;
  reg  [TAPS*SW-1:0] hb_line_q;
  reg  [   TAPS-1:0] hb_line_blank;
  reg                hb_phase;
  reg  [  PAIRS-1:0] hb_seq;

  // In decimating mode every second sample after a flush starts a sum
  wire               hb_start = hb_in_valid & (hb_filter | (hb_decim & hb_phase));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hb_line_i <= {(TAPS * SW) {1'b0}};
      hb_line_q <= {(TAPS * SW) {1'b0}};
      hb_line_blank <= {TAPS{1'b0}};
      hb_phase  <= 1'b0;
      hb_seq    <= {PAIRS{1'b0}};
    end else if (hb_flush) begin
      hb_line_i <= {(TAPS * SW) {1'b0}};
      hb_line_q <= {(TAPS * SW) {1'b0}};
      hb_line_blank <= {TAPS{1'b0}};
      hb_phase  <= 1'b0;
      hb_seq    <= {PAIRS{1'b0}};
    end else begin
      if (hb_in_valid) begin
        hb_line_i <= {hb_line_i[(TAPS-1)*SW-1:0], hb_in_i};
        hb_line_q <= {hb_line_q[(TAPS-1)*SW-1:0], hb_in_q};
        hb_line_blank <= {hb_line_blank[TAPS-2:0], hb_in_blank};
        hb_phase <= ~hb_phase;
      end
      hb_seq <= {hb_seq[PAIRS-2:0], hb_start};
    end
  end

  // ==========================================================================
  // Pre-add, one tap pair per clock
  // ==========================================================================
  // The four pairs are read in the four clocks after a sample is shifted in.
  // The next sample cannot shift before the last read, because samples are
  // at least 4 clocks apart.
  reg [1:0] hb_pair;
  reg       hb_pair_valid;

  always @(*) begin
    hb_pair_valid = 1'b1;
    case (hb_seq)
      4'b0001: hb_pair = 2'd0;
      4'b0010: hb_pair = 2'd1;
      4'b0100: hb_pair = 2'd2;
      4'b1000: hb_pair = 2'd3;
      default: begin
        hb_pair = 2'd0;
        hb_pair_valid = 1'b0;
      end
    endcase
  end

  reg signed [SW-1:0] hb_near_i;
  reg signed [SW-1:0] hb_far_i;
  reg signed [SW-1:0] hb_near_q;
  reg signed [SW-1:0] hb_far_q;

  // Pair j holds taps 7 - (2j + 1) and 7 + (2j + 1)
  always @(*) begin
    case (hb_pair)
      2'd0: begin
        hb_near_i = hb_line_i[6*SW+:SW];
        hb_far_i  = hb_line_i[8*SW+:SW];
        hb_near_q = hb_line_q[6*SW+:SW];
        hb_far_q  = hb_line_q[8*SW+:SW];
      end
      2'd1: begin
        hb_near_i = hb_line_i[4*SW+:SW];
        hb_far_i  = hb_line_i[10*SW+:SW];
        hb_near_q = hb_line_q[4*SW+:SW];
        hb_far_q  = hb_line_q[10*SW+:SW];
      end
      2'd2: begin
        hb_near_i = hb_line_i[2*SW+:SW];
        hb_far_i  = hb_line_i[12*SW+:SW];
        hb_near_q = hb_line_q[2*SW+:SW];
        hb_far_q  = hb_line_q[12*SW+:SW];
      end
      default: begin
        hb_near_i = hb_line_i[0*SW+:SW];
        hb_far_i  = hb_line_i[14*SW+:SW];
        hb_near_q = hb_line_q[0*SW+:SW];
        hb_far_q  = hb_line_q[14*SW+:SW];
      end
    endcase
  end

  reg                     hb_v_s1;
  reg                     hb_first_s1;
  reg                     hb_last_s1;
  reg                     hb_blank_s1;
  reg signed [ PRE_W-1:0] hb_pre_i_s1;
  reg signed [ PRE_W-1:0] hb_pre_q_s1;
  reg signed [    SW-1:0] hb_center_i_s1;
  reg signed [    SW-1:0] hb_center_q_s1;
  reg signed [COEF_W-1:0] hb_coef_s1;
  reg signed [COEF_W-1:0] hb_coef;

  always @(*) begin
    case (hb_pair)
      2'd0:    hb_coef = HB_H1;
      2'd1:    hb_coef = HB_H3;
      2'd2:    hb_coef = HB_H5;
      default: hb_coef = HB_H7;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hb_v_s1        <= 1'b0;
      hb_first_s1    <= 1'b0;
      hb_last_s1     <= 1'b0;
      hb_blank_s1    <= 1'b0;
      hb_coef_s1     <= {COEF_W{1'b0}};
      hb_pre_i_s1    <= {PRE_W{1'b0}};
      hb_pre_q_s1    <= {PRE_W{1'b0}};
      hb_center_i_s1 <= {SW{1'b0}};
      hb_center_q_s1 <= {SW{1'b0}};
    end else if (hb_flush) begin
      hb_v_s1 <= 1'b0;
    end else begin
      hb_v_s1 <= hb_pair_valid;
      if (hb_pair_valid) begin
        hb_first_s1 <= (hb_pair == 2'd0);
        hb_last_s1  <= (hb_pair == 2'd3);
        hb_blank_s1 <= |hb_line_blank;
        hb_coef_s1  <= hb_coef;
        hb_pre_i_s1 <= hb_near_i + hb_far_i;
        hb_pre_q_s1 <= hb_near_q + hb_far_q;
      end
      if (hb_pair_valid && hb_pair == 2'd0) begin
        hb_center_i_s1 <= hb_line_i[CENTER*SW+:SW];
        hb_center_q_s1 <= hb_line_q[CENTER*SW+:SW];
      end
    end
  end

  // ==========================================================================
  // Multiply
  // ==========================================================================
  // The coefficient is split into a signed upper and an unsigned lower
  // byte, and the two partial products are summed in the accumulator.
  wire signed [COEF_HALF_W-1:0] hb_coef_hi = hb_coef_s1[COEF_W-1:COEF_HALF_W];
  wire        [COEF_HALF_W-1:0] hb_coef_lo = hb_coef_s1[COEF_HALF_W-1:0];

  reg                           hb_v_s2;
  reg                           hb_first_s2;
  reg                           hb_last_s2;
  reg                           hb_blank_s2;
  reg signed  [     PART_W-1:0] hb_part_hi_i_s2;
  reg signed  [     PART_W-1:0] hb_part_lo_i_s2;
  reg signed  [     PART_W-1:0] hb_part_hi_q_s2;
  reg signed  [     PART_W-1:0] hb_part_lo_q_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hb_v_s2         <= 1'b0;
      hb_first_s2     <= 1'b0;
      hb_last_s2      <= 1'b0;
      hb_blank_s2     <= 1'b0;
      hb_part_hi_i_s2 <= {PART_W{1'b0}};
      hb_part_lo_i_s2 <= {PART_W{1'b0}};
      hb_part_hi_q_s2 <= {PART_W{1'b0}};
      hb_part_lo_q_s2 <= {PART_W{1'b0}};
    end else if (hb_flush) begin
      hb_v_s2 <= 1'b0;
    end else begin
      hb_v_s2 <= hb_v_s1;
      if (hb_v_s1) begin
        hb_first_s2     <= hb_first_s1;
        hb_last_s2      <= hb_last_s1;
        hb_blank_s2     <= hb_blank_s1;
        hb_part_hi_i_s2 <= hb_pre_i_s1 * hb_coef_hi;
        hb_part_lo_i_s2 <= hb_pre_i_s1 * $signed({1'b0, hb_coef_lo});
        hb_part_hi_q_s2 <= hb_pre_q_s1 * hb_coef_hi;
        hb_part_lo_q_s2 <= hb_pre_q_s1 * $signed({1'b0, hb_coef_lo});
      end
    end
  end

  wire signed [ACC_W-1:0] hb_prod_i = $signed(
      {{(ACC_W - PART_W - COEF_HALF_W) {hb_part_hi_i_s2[PART_W-1]}}, hb_part_hi_i_s2, {COEF_HALF_W{1'b0}}}
  ) + {{(ACC_W - PART_W) {hb_part_lo_i_s2[PART_W-1]}}, hb_part_lo_i_s2};
  wire signed [ACC_W-1:0] hb_prod_q = $signed(
      {{(ACC_W - PART_W - COEF_HALF_W) {hb_part_hi_q_s2[PART_W-1]}}, hb_part_hi_q_s2, {COEF_HALF_W{1'b0}}}
  ) + {{(ACC_W - PART_W) {hb_part_lo_q_s2[PART_W-1]}}, hb_part_lo_q_s2};

  // ==========================================================================
  // Accumulate
  // ==========================================================================
  // The first product is added to the center tap, which is a shift
  wire signed [ACC_W-1:0] hb_center_term_i = {
    {(ACC_W - SW - FRAC_W + 1) {hb_center_i_s1[SW-1]}}, hb_center_i_s1, {(FRAC_W - 1) {1'b0}}
  };
  wire signed [ACC_W-1:0] hb_center_term_q = {
    {(ACC_W - SW - FRAC_W + 1) {hb_center_q_s1[SW-1]}}, hb_center_q_s1, {(FRAC_W - 1) {1'b0}}
  };

  reg signed [ACC_W-1:0] hb_acc_i;
  reg signed [ACC_W-1:0] hb_acc_q;
  reg hb_done;
  reg hb_done_blank;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hb_acc_i      <= {ACC_W{1'b0}};
      hb_acc_q      <= {ACC_W{1'b0}};
      hb_done       <= 1'b0;
      hb_done_blank <= 1'b0;
    end else if (hb_flush) begin
      hb_done       <= 1'b0;
      hb_done_blank <= 1'b0;
    end else begin
      hb_done       <= hb_v_s2 & hb_last_s2;
      hb_done_blank <= hb_v_s2 & hb_last_s2 & hb_blank_s2;
      if (hb_v_s2) begin
        hb_acc_i <= (hb_first_s2 ? hb_center_term_i : hb_acc_i) + hb_prod_i;
        hb_acc_q <= (hb_first_s2 ? hb_center_term_q : hb_acc_q) + hb_prod_q;
      end
    end
  end

  // ==========================================================================
  // Round, saturate and select
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [ACC_W-1:0] hb_round_i = hb_acc_i + ROUND_HALF;
  wire signed [ACC_W-1:0] hb_round_q = hb_acc_q + ROUND_HALF;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hb_out_valid <= 1'b0;
      hb_out_i     <= {SW{1'b0}};
      hb_out_q     <= {SW{1'b0}};
      hb_out_blank <= 1'b0;
    end else if (hb_flush) begin
      hb_out_valid <= 1'b0;
      hb_out_blank <= 1'b0;
    end else if (hb_bypass) begin
      hb_out_valid <= hb_in_valid;
      hb_out_blank <= hb_in_valid & hb_in_blank;
      if (hb_in_valid) begin
        hb_out_i <= hb_in_i;
        hb_out_q <= hb_in_q;
      end
    end else begin
      hb_out_valid <= hb_done;
      hb_out_blank <= hb_done_blank;
      if (hb_done) begin
        hb_out_i <= sat_sample(hb_round_i[ACC_W-1:FRAC_W]);
        hb_out_q <= sat_sample(hb_round_q[ACC_W-1:FRAC_W]);
      end
    end
  end

  // ==========================================================================
  // Functions
  // ==========================================================================
  function automatic [SW-1:0] sat_sample;
    input signed [RES_W-1:0] value;
    begin
      if (value > $signed({{(RES_W - SW) {1'b0}}, SMP_MAX})) begin
        sat_sample = SMP_MAX;
      end else if (value < $signed({{(RES_W - SW) {1'b1}}, SMP_MIN})) begin
        sat_sample = SMP_MIN;
      end else begin
        sat_sample = value[SW-1:0];
      end
    end
  endfunction

endmodule

`default_nettype wire
