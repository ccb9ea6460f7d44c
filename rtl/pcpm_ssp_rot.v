// ============================================================================
// pcpm_ssp_rot.v : label rotations by 0, pi/8, pi/4, 3*pi/8
// ============================================================================

`default_nettype none

module pcpm_ssp_rot (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        rot_in_valid,
    input  wire [17:0] rot_in_re,
    input  wire [17:0] rot_in_im,
    output reg         rot_out_valid,
    output wire [71:0] rot_out_re,
    output wire [71:0] rot_out_im
);

  `include "pcpm_defs.vh"

  // ==========================================================================
  // Widths and constants
  // ==========================================================================
  localparam integer DATA_W = PCPM_CORR_W;
  localparam integer ACC_W = 36;
  localparam integer FRAC_W = 14;
  localparam integer OUT_W = ACC_W - FRAC_W;
  localparam signed [OUT_W-1:0] SAT_HI = 22'sd131071;
  localparam signed [OUT_W-1:0] SAT_LO = -22'sd131071;
  localparam signed [DATA_W-1:0] DATA_MIN = -18'sd131072;
  localparam signed [DATA_W-1:0] DATA_LO = -18'sd131071;

  // Round half up by adding the first dropped bit
  function [DATA_W-1:0] round_sat;
    input signed [ACC_W-1:0] value;
    reg signed [OUT_W-1:0] scaled;
    begin
      scaled = value[ACC_W-1:FRAC_W] + {{(OUT_W - 1) {1'b0}}, value[FRAC_W-1]};
      if (scaled > SAT_HI) begin
        round_sat = SAT_HI[DATA_W-1:0];
      end else if (scaled < SAT_LO) begin
        round_sat = SAT_LO[DATA_W-1:0];
      end else begin
        round_sat = scaled[DATA_W-1:0];
      end
    end
  endfunction

  function [DATA_W-1:0] clip_min;
    input signed [DATA_W-1:0] value;
    begin
      clip_min = (value == DATA_MIN) ? DATA_LO : value;
    end
  endfunction

  // ==========================================================================
  // Valid pipeline
  // ==========================================================================
  reg rot_valid_s1;
  reg rot_valid_s2;
  reg rot_valid_s3;
  reg rot_valid_s4;
  reg rot_valid_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_valid_s1  <= 1'b0;
      rot_valid_s2  <= 1'b0;
      rot_valid_s3  <= 1'b0;
      rot_valid_s4  <= 1'b0;
      rot_valid_s5  <= 1'b0;
      rot_out_valid <= 1'b0;
    end else begin
      rot_valid_s1  <= rot_in_valid;
      rot_valid_s2  <= rot_valid_s1;
      rot_valid_s3  <= rot_valid_s2;
      rot_valid_s4  <= rot_valid_s3;
      rot_valid_s5  <= rot_valid_s4;
      rot_out_valid <= rot_valid_s5;
    end
  end

  // ==========================================================================
  // Stage 1: sum and difference
  // ==========================================================================
  reg signed  [ACC_W-1:0] rot_x_s1;
  reg signed  [ACC_W-1:0] rot_y_s1;
  reg signed  [ACC_W-1:0] rot_sum_s1;
  reg signed  [ACC_W-1:0] rot_diff_s1;

  wire signed [ACC_W-1:0] rot_x_in = {{(ACC_W - DATA_W) {rot_in_re[DATA_W-1]}}, rot_in_re};
  wire signed [ACC_W-1:0] rot_y_in = {{(ACC_W - DATA_W) {rot_in_im[DATA_W-1]}}, rot_in_im};

  always @(posedge clk) begin
    rot_x_s1    <= rot_x_in;
    rot_y_s1    <= rot_y_in;
    rot_sum_s1  <= rot_x_in + rot_y_in;
    rot_diff_s1 <= rot_y_in - rot_x_in;
  end

  // ==========================================================================
  // Stage 2: partial products
  // ==========================================================================
  // cos(pi/8) = 15137 = 2^14 - 2^10 - 2^8 + 2^5 + 1
  // sin(pi/8) =  6270 = 2^12 + 2^11 + 2^7 - 2^1
  // cos(pi/4) = 11585 = 2^13 + 2^11 + 2^10 + 2^8 + 2^6 + 1
  reg signed [ ACC_W-1:0] rot_xc_a_s2;
  reg signed [ ACC_W-1:0] rot_xc_b_s2;
  reg signed [ ACC_W-1:0] rot_xc_c_s2;
  reg signed [ ACC_W-1:0] rot_yc_a_s2;
  reg signed [ ACC_W-1:0] rot_yc_b_s2;
  reg signed [ ACC_W-1:0] rot_yc_c_s2;
  reg signed [ ACC_W-1:0] rot_xs_a_s2;
  reg signed [ ACC_W-1:0] rot_xs_b_s2;
  reg signed [ ACC_W-1:0] rot_ys_a_s2;
  reg signed [ ACC_W-1:0] rot_ys_b_s2;
  reg signed [ ACC_W-1:0] rot_pc_a_s2;
  reg signed [ ACC_W-1:0] rot_pc_b_s2;
  reg signed [ ACC_W-1:0] rot_pc_c_s2;
  reg signed [ ACC_W-1:0] rot_mc_a_s2;
  reg signed [ ACC_W-1:0] rot_mc_b_s2;
  reg signed [ ACC_W-1:0] rot_mc_c_s2;
  reg signed [DATA_W-1:0] rot_x_s2;
  reg signed [DATA_W-1:0] rot_y_s2;

  always @(posedge clk) begin
    rot_xc_a_s2 <= (rot_x_s1 <<< 14) - (rot_x_s1 <<< 10);
    rot_xc_b_s2 <= (rot_x_s1 <<< 5) - (rot_x_s1 <<< 8);
    rot_xc_c_s2 <= rot_x_s1;
    rot_yc_a_s2 <= (rot_y_s1 <<< 14) - (rot_y_s1 <<< 10);
    rot_yc_b_s2 <= (rot_y_s1 <<< 5) - (rot_y_s1 <<< 8);
    rot_yc_c_s2 <= rot_y_s1;
    rot_xs_a_s2 <= (rot_x_s1 <<< 12) + (rot_x_s1 <<< 11);
    rot_xs_b_s2 <= (rot_x_s1 <<< 7) - (rot_x_s1 <<< 1);
    rot_ys_a_s2 <= (rot_y_s1 <<< 12) + (rot_y_s1 <<< 11);
    rot_ys_b_s2 <= (rot_y_s1 <<< 7) - (rot_y_s1 <<< 1);
    rot_pc_a_s2 <= (rot_sum_s1 <<< 13) + (rot_sum_s1 <<< 11);
    rot_pc_b_s2 <= (rot_sum_s1 <<< 10) + (rot_sum_s1 <<< 8);
    rot_pc_c_s2 <= (rot_sum_s1 <<< 6) + rot_sum_s1;
    rot_mc_a_s2 <= (rot_diff_s1 <<< 13) + (rot_diff_s1 <<< 11);
    rot_mc_b_s2 <= (rot_diff_s1 <<< 10) + (rot_diff_s1 <<< 8);
    rot_mc_c_s2 <= (rot_diff_s1 <<< 6) + rot_diff_s1;
    rot_x_s2    <= rot_x_s1[DATA_W-1:0];
    rot_y_s2    <= rot_y_s1[DATA_W-1:0];
  end

  // ==========================================================================
  // Stage 3: product trees, first level
  // ==========================================================================
  reg signed [ ACC_W-1:0] rot_xc_ab_s3;
  reg signed [ ACC_W-1:0] rot_xc_c_s3;
  reg signed [ ACC_W-1:0] rot_yc_ab_s3;
  reg signed [ ACC_W-1:0] rot_yc_c_s3;
  reg signed [ ACC_W-1:0] rot_xs_s3;
  reg signed [ ACC_W-1:0] rot_ys_s3;
  reg signed [ ACC_W-1:0] rot_pc_ab_s3;
  reg signed [ ACC_W-1:0] rot_pc_c_s3;
  reg signed [ ACC_W-1:0] rot_mc_ab_s3;
  reg signed [ ACC_W-1:0] rot_mc_c_s3;
  reg signed [DATA_W-1:0] rot_x_s3;
  reg signed [DATA_W-1:0] rot_y_s3;

  always @(posedge clk) begin
    rot_xc_ab_s3 <= rot_xc_a_s2 + rot_xc_b_s2;
    rot_xc_c_s3  <= rot_xc_c_s2;
    rot_yc_ab_s3 <= rot_yc_a_s2 + rot_yc_b_s2;
    rot_yc_c_s3  <= rot_yc_c_s2;
    rot_xs_s3    <= rot_xs_a_s2 + rot_xs_b_s2;
    rot_ys_s3    <= rot_ys_a_s2 + rot_ys_b_s2;
    rot_pc_ab_s3 <= rot_pc_a_s2 + rot_pc_b_s2;
    rot_pc_c_s3  <= rot_pc_c_s2;
    rot_mc_ab_s3 <= rot_mc_a_s2 + rot_mc_b_s2;
    rot_mc_c_s3  <= rot_mc_c_s2;
    rot_x_s3     <= rot_x_s2;
    rot_y_s3     <= rot_y_s2;
  end

  // ==========================================================================
  // Stage 4: products
  // ==========================================================================
  reg signed [ ACC_W-1:0] rot_xc_s4;
  reg signed [ ACC_W-1:0] rot_yc_s4;
  reg signed [ ACC_W-1:0] rot_xs_s4;
  reg signed [ ACC_W-1:0] rot_ys_s4;
  reg signed [ ACC_W-1:0] rot_pc_s4;
  reg signed [ ACC_W-1:0] rot_mc_s4;
  reg signed [DATA_W-1:0] rot_x_s4;
  reg signed [DATA_W-1:0] rot_y_s4;

  always @(posedge clk) begin
    rot_xc_s4 <= rot_xc_ab_s3 + rot_xc_c_s3;
    rot_yc_s4 <= rot_yc_ab_s3 + rot_yc_c_s3;
    rot_xs_s4 <= rot_xs_s3;
    rot_ys_s4 <= rot_ys_s3;
    rot_pc_s4 <= rot_pc_ab_s3 + rot_pc_c_s3;
    rot_mc_s4 <= rot_mc_ab_s3 + rot_mc_c_s3;
    rot_x_s4  <= rot_x_s3;
    rot_y_s4  <= rot_y_s3;
  end

  // ==========================================================================
  // Stage 5: rotated sums
  // ==========================================================================
  reg signed [ ACC_W-1:0] rot_re1_s5;
  reg signed [ ACC_W-1:0] rot_im1_s5;
  reg signed [ ACC_W-1:0] rot_re2_s5;
  reg signed [ ACC_W-1:0] rot_im2_s5;
  reg signed [ ACC_W-1:0] rot_re3_s5;
  reg signed [ ACC_W-1:0] rot_im3_s5;
  reg signed [DATA_W-1:0] rot_x_s5;
  reg signed [DATA_W-1:0] rot_y_s5;

  always @(posedge clk) begin
    rot_re1_s5 <= rot_xc_s4 + rot_ys_s4;
    rot_im1_s5 <= rot_yc_s4 - rot_xs_s4;
    rot_re2_s5 <= rot_pc_s4;
    rot_im2_s5 <= rot_mc_s4;
    rot_re3_s5 <= rot_xs_s4 + rot_yc_s4;
    rot_im3_s5 <= rot_ys_s4 - rot_xc_s4;
    rot_x_s5   <= rot_x_s4;
    rot_y_s5   <= rot_y_s4;
  end

  // ==========================================================================
  // Stage 6: round and saturate
  // ==========================================================================
  reg [DATA_W-1:0] rot_re0_s6;
  reg [DATA_W-1:0] rot_im0_s6;
  reg [DATA_W-1:0] rot_re1_s6;
  reg [DATA_W-1:0] rot_im1_s6;
  reg [DATA_W-1:0] rot_re2_s6;
  reg [DATA_W-1:0] rot_im2_s6;
  reg [DATA_W-1:0] rot_re3_s6;
  reg [DATA_W-1:0] rot_im3_s6;

  always @(posedge clk) begin
    rot_re0_s6 <= clip_min(rot_x_s5);
    rot_im0_s6 <= clip_min(rot_y_s5);
    rot_re1_s6 <= round_sat(rot_re1_s5);
    rot_im1_s6 <= round_sat(rot_im1_s5);
    rot_re2_s6 <= round_sat(rot_re2_s5);
    rot_im2_s6 <= round_sat(rot_im2_s5);
    rot_re3_s6 <= round_sat(rot_re3_s5);
    rot_im3_s6 <= round_sat(rot_im3_s5);
  end

  assign rot_out_re = {rot_re3_s6, rot_re2_s6, rot_re1_s6, rot_re0_s6};
  assign rot_out_im = {rot_im3_s6, rot_im2_s6, rot_im1_s6, rot_im0_s6};

endmodule

`default_nettype wire
