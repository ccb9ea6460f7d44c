// ============================================================================
// pcpm_ssp_dec.v : decided-branch rotations and tilt step correction
// ============================================================================

`default_nettype none

module pcpm_ssp_dec (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [ 1:0] reg_index_pair,
    input  wire        dec_in_valid,
    input  wire [ 3:0] dec_in_phase,
    input  wire [ 3:0] dec_in_pair,
    input  wire [17:0] dec_in_on_re,
    input  wire [17:0] dec_in_on_im,
    input  wire [17:0] dec_in_early_re,
    input  wire [17:0] dec_in_early_im,
    input  wire [17:0] dec_in_late_re,
    input  wire [17:0] dec_in_late_im,
    output reg         dec_out_valid,
    output reg  [ 3:0] dec_out_pair,
    output reg  [17:0] dec_out_on_re,
    output reg  [17:0] dec_out_on_im,
    output reg  [17:0] dec_out_early_re,
    output reg  [17:0] dec_out_early_im,
    output reg  [17:0] dec_out_late_re,
    output reg  [17:0] dec_out_late_im
);

  `include "pcpm_defs.vh"

  // ==========================================================================
  // Widths and constants
  // ==========================================================================
  localparam integer DATA_W = PCPM_Y_W;
  localparam integer COEF_W = 16;
  localparam integer PROD_W = DATA_W + COEF_W;
  localparam integer COEF_HALF_W = COEF_W / 2;
  localparam integer PART_W = DATA_W + COEF_HALF_W + 1;
  localparam integer SUM_W = PROD_W + 1;
  localparam integer FRAC_W = 15;
  localparam integer OUT_W = SUM_W - FRAC_W;
  localparam integer ROT_LAT = 6;
  localparam signed [OUT_W-1:0] SAT_HI = 20'sd131071;
  localparam signed [OUT_W-1:0] SAT_LO = -20'sd131071;

  // cos and sin of the tilt step, Q1.15
  localparam signed [COEF_W-1:0] COS_4_5 = 16'sd25833;
  localparam signed [COEF_W-1:0] SIN_4_5 = 16'sd20160;
  localparam signed [COEF_W-1:0] COS_5_6 = 16'sd22595;
  localparam signed [COEF_W-1:0] SIN_5_6 = 16'sd23732;
  localparam signed [COEF_W-1:0] COS_9_10 = 16'sd5602;
  localparam signed [COEF_W-1:0] SIN_9_10 = 16'sd32286;

  // verilator lint_off UNUSEDSIGNAL
  function [DATA_W-1:0] round_sat;
    input signed [SUM_W-1:0] value;
    reg signed [OUT_W-1:0] scaled;
    begin
      scaled = value[SUM_W-1:FRAC_W] + {{(OUT_W - 1) {1'b0}}, value[FRAC_W-1]};
      if (scaled > SAT_HI) begin
        round_sat = SAT_HI[DATA_W-1:0];
      end else if (scaled < SAT_LO) begin
        round_sat = SAT_LO[DATA_W-1:0];
      end else begin
        round_sat = scaled[DATA_W-1:0];
      end
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Multiply by exp(-j pi q / 2) on symmetric saturated values
  function [2*DATA_W-1:0] quadrant;
    input [1:0] quarter;
    input [DATA_W-1:0] re;
    input [DATA_W-1:0] im;
    begin
      case (quarter)
        2'd0:    quadrant = {re, im};
        2'd1:    quadrant = {im, -re};
        2'd2:    quadrant = {-re, -im};
        default: quadrant = {-im, re};
      endcase
    end
  endfunction

  // ==========================================================================
  // Tilt step constants
  // ==========================================================================
  reg signed [COEF_W-1:0] dec_cos;
  reg signed [COEF_W-1:0] dec_sin;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_cos <= COS_4_5;
      dec_sin <= SIN_4_5;
    end else begin
      case (reg_index_pair)
        PCPM_IDX_5_6: begin
          dec_cos <= COS_5_6;
          dec_sin <= SIN_5_6;
        end
        PCPM_IDX_9_10: begin
          dec_cos <= COS_9_10;
          dec_sin <= SIN_9_10;
        end
        default: begin
          dec_cos <= COS_4_5;
          dec_sin <= SIN_4_5;
        end
      endcase
    end
  end

  // ==========================================================================
  // Label rotations
  // ==========================================================================
  wire        dec_rot_valid;
  wire [71:0] dec_rot_on_re;
  wire [71:0] dec_rot_on_im;
  wire [71:0] dec_rot_early_re;
  wire [71:0] dec_rot_early_im;
  wire [71:0] dec_rot_late_re;
  wire [71:0] dec_rot_late_im;
  wire        dec_rot_early_valid;
  wire        dec_rot_late_valid;

  pcpm_ssp_rot u_rot_on (
      .clk          (clk),
      .rst_n        (rst_n),
      .rot_in_valid (dec_in_valid),
      .rot_in_re    (dec_in_on_re),
      .rot_in_im    (dec_in_on_im),
      .rot_out_valid(dec_rot_valid),
      .rot_out_re   (dec_rot_on_re),
      .rot_out_im   (dec_rot_on_im)
  );

  pcpm_ssp_rot u_rot_early (
      .clk          (clk),
      .rst_n        (rst_n),
      .rot_in_valid (dec_in_valid),
      .rot_in_re    (dec_in_early_re),
      .rot_in_im    (dec_in_early_im),
      .rot_out_valid(dec_rot_early_valid),
      .rot_out_re   (dec_rot_early_re),
      .rot_out_im   (dec_rot_early_im)
  );

  pcpm_ssp_rot u_rot_late (
      .clk          (clk),
      .rst_n        (rst_n),
      .rot_in_valid (dec_in_valid),
      .rot_in_re    (dec_in_late_re),
      .rot_in_im    (dec_in_late_im),
      .rot_out_valid(dec_rot_late_valid),
      .rot_out_re   (dec_rot_late_re),
      .rot_out_im   (dec_rot_late_im)
  );

  // phase delay to the rotator outputs
  reg [4*ROT_LAT-1:0] dec_phase_pipe;

  always @(posedge clk) begin
    dec_phase_pipe <= {dec_phase_pipe[4*ROT_LAT-5:0], dec_in_phase};
  end

  wire [       3:0] dec_rot_phase = dec_phase_pipe[4*ROT_LAT-1-:4];

  // pair delay to stage D
  reg  [4*ROT_LAT+11:0] dec_pair_pipe;

  always @(posedge clk) begin
    dec_pair_pipe <= {dec_pair_pipe[4*ROT_LAT+7:0], dec_in_pair};
  end
  wire [       1:0] dec_rot_label = dec_rot_phase[1:0];
  wire [       1:0] dec_rot_quarter = dec_rot_phase[3:2];

  // ==========================================================================
  // Stage A: label pick and quadrant
  // ==========================================================================
  reg               dec_valid_sa;
  reg  [DATA_W-1:0] dec_on_re_sa;
  reg  [DATA_W-1:0] dec_on_im_sa;
  reg  [DATA_W-1:0] dec_early_re_sa;
  reg  [DATA_W-1:0] dec_early_im_sa;
  reg  [DATA_W-1:0] dec_late_re_sa;
  reg  [DATA_W-1:0] dec_late_im_sa;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid_sa <= 1'b0;
    end else begin
      dec_valid_sa <= dec_rot_valid & dec_rot_early_valid & dec_rot_late_valid;
    end
  end

  always @(posedge clk) begin
    {dec_on_re_sa, dec_on_im_sa} <= quadrant(
        dec_rot_quarter,
        dec_rot_on_re[DATA_W*dec_rot_label+:DATA_W],
        dec_rot_on_im[DATA_W*dec_rot_label+:DATA_W]
    );
    {dec_early_re_sa, dec_early_im_sa} <= quadrant(
        dec_rot_quarter,
        dec_rot_early_re[DATA_W*dec_rot_label+:DATA_W],
        dec_rot_early_im[DATA_W*dec_rot_label+:DATA_W]
    );
    {dec_late_re_sa, dec_late_im_sa} <= quadrant(
        dec_rot_quarter,
        dec_rot_late_re[DATA_W*dec_rot_label+:DATA_W],
        dec_rot_late_im[DATA_W*dec_rot_label+:DATA_W]
    );
  end

  // ==========================================================================
  // Stage B: tilt step partial products
  // ==========================================================================
  // Each coefficient is split into a signed upper and an unsigned lower
  // byte, and stage C sums the four partial products of each output.
  wire signed [COEF_HALF_W-1:0] dec_cos_hi = dec_cos[COEF_W-1:COEF_HALF_W];
  wire signed [COEF_HALF_W:0] dec_cos_lo = {1'b0, dec_cos[COEF_HALF_W-1:0]};
  wire signed [COEF_HALF_W-1:0] dec_sin_hi = dec_sin[COEF_W-1:COEF_HALF_W];
  wire signed [COEF_HALF_W:0] dec_sin_lo = {1'b0, dec_sin[COEF_HALF_W-1:0]};

  reg dec_valid_sb;
  reg signed [PART_W-1:0] dec_early_rc_hi_sb;
  reg signed [PART_W-1:0] dec_early_rc_lo_sb;
  reg signed [PART_W-1:0] dec_early_rs_hi_sb;
  reg signed [PART_W-1:0] dec_early_rs_lo_sb;
  reg signed [PART_W-1:0] dec_early_ic_hi_sb;
  reg signed [PART_W-1:0] dec_early_ic_lo_sb;
  reg signed [PART_W-1:0] dec_early_is_hi_sb;
  reg signed [PART_W-1:0] dec_early_is_lo_sb;
  reg signed [PART_W-1:0] dec_late_rc_hi_sb;
  reg signed [PART_W-1:0] dec_late_rc_lo_sb;
  reg signed [PART_W-1:0] dec_late_rs_hi_sb;
  reg signed [PART_W-1:0] dec_late_rs_lo_sb;
  reg signed [PART_W-1:0] dec_late_ic_hi_sb;
  reg signed [PART_W-1:0] dec_late_ic_lo_sb;
  reg signed [PART_W-1:0] dec_late_is_hi_sb;
  reg signed [PART_W-1:0] dec_late_is_lo_sb;
  reg [DATA_W-1:0] dec_on_re_sb;
  reg [DATA_W-1:0] dec_on_im_sb;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid_sb <= 1'b0;
    end else begin
      dec_valid_sb <= dec_valid_sa;
    end
  end

  always @(posedge clk) begin
    dec_early_rc_hi_sb <= $signed(dec_early_re_sa) * dec_cos_hi;
    dec_early_rc_lo_sb <= $signed(dec_early_re_sa) * dec_cos_lo;
    dec_early_rs_hi_sb <= $signed(dec_early_re_sa) * dec_sin_hi;
    dec_early_rs_lo_sb <= $signed(dec_early_re_sa) * dec_sin_lo;
    dec_early_ic_hi_sb <= $signed(dec_early_im_sa) * dec_cos_hi;
    dec_early_ic_lo_sb <= $signed(dec_early_im_sa) * dec_cos_lo;
    dec_early_is_hi_sb <= $signed(dec_early_im_sa) * dec_sin_hi;
    dec_early_is_lo_sb <= $signed(dec_early_im_sa) * dec_sin_lo;
    dec_late_rc_hi_sb  <= $signed(dec_late_re_sa) * dec_cos_hi;
    dec_late_rc_lo_sb  <= $signed(dec_late_re_sa) * dec_cos_lo;
    dec_late_rs_hi_sb  <= $signed(dec_late_re_sa) * dec_sin_hi;
    dec_late_rs_lo_sb  <= $signed(dec_late_re_sa) * dec_sin_lo;
    dec_late_ic_hi_sb  <= $signed(dec_late_im_sa) * dec_cos_hi;
    dec_late_ic_lo_sb  <= $signed(dec_late_im_sa) * dec_cos_lo;
    dec_late_is_hi_sb  <= $signed(dec_late_im_sa) * dec_sin_hi;
    dec_late_is_lo_sb  <= $signed(dec_late_im_sa) * dec_sin_lo;
    dec_on_re_sb       <= dec_on_re_sa;
    dec_on_im_sb       <= dec_on_im_sa;
  end

  // ==========================================================================
  // Stage C: complex sums
  // ==========================================================================
  // early times (cos + j sin), late times (cos - j sin)
  function signed [SUM_W-1:0] product;
    input [PART_W-1:0] high;
    input [PART_W-1:0] low;
    begin
      product = $signed({{(SUM_W - PART_W - COEF_HALF_W) {high[PART_W-1]}}, high,
                         {COEF_HALF_W{1'b0}}}) + $signed({{(SUM_W - PART_W) {low[PART_W-1]}}, low});
    end
  endfunction

  reg dec_valid_sc;
  reg signed [SUM_W-1:0] dec_early_re_sc;
  reg signed [SUM_W-1:0] dec_early_im_sc;
  reg signed [SUM_W-1:0] dec_late_re_sc;
  reg signed [SUM_W-1:0] dec_late_im_sc;
  reg [DATA_W-1:0] dec_on_re_sc;
  reg [DATA_W-1:0] dec_on_im_sc;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid_sc <= 1'b0;
    end else begin
      dec_valid_sc <= dec_valid_sb;
    end
  end

  always @(posedge clk) begin
    dec_early_re_sc <= product(
        dec_early_rc_hi_sb, dec_early_rc_lo_sb
    ) - product(
        dec_early_is_hi_sb, dec_early_is_lo_sb
    );
    dec_early_im_sc <= product(
        dec_early_rs_hi_sb, dec_early_rs_lo_sb
    ) + product(
        dec_early_ic_hi_sb, dec_early_ic_lo_sb
    );
    dec_late_re_sc <= product(
        dec_late_rc_hi_sb, dec_late_rc_lo_sb
    ) + product(
        dec_late_is_hi_sb, dec_late_is_lo_sb
    );
    dec_late_im_sc <= product(
        dec_late_ic_hi_sb, dec_late_ic_lo_sb
    ) - product(
        dec_late_rs_hi_sb, dec_late_rs_lo_sb
    );
    dec_on_re_sc <= dec_on_re_sb;
    dec_on_im_sc <= dec_on_im_sb;
  end

  // ==========================================================================
  // Stage D: round, saturate and output
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_out_valid <= 1'b0;
    end else begin
      dec_out_valid <= dec_valid_sc;
    end
  end

  always @(posedge clk) begin
    dec_out_pair     <= dec_pair_pipe[4*ROT_LAT+11-:4];
    dec_out_on_re    <= dec_on_re_sc;
    dec_out_on_im    <= dec_on_im_sc;
    dec_out_early_re <= round_sat(dec_early_re_sc);
    dec_out_early_im <= round_sat(dec_early_im_sc);
    dec_out_late_re  <= round_sat(dec_late_re_sc);
    dec_out_late_im  <= round_sat(dec_late_im_sc);
  end

endmodule

`default_nettype wire
