// ============================================================================
// pcpm_mf_cmul.v : two-stage complex multiplier of sample and reference
// ============================================================================

`default_nettype none

module pcpm_mf_cmul (
    input wire clk,

    input wire [15:0] cmul_i_s1,
    input wire [15:0] cmul_q_s1,
    input wire [11:0] cmul_coef_re_s1,
    input wire [11:0] cmul_coef_im_s1,

    output reg [28:0] cmul_re_s4,
    output reg [28:0] cmul_im_s4
);

  `include "pcpm_defs.vh"

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam integer COEF_W = 12;
  localparam integer HALF_W = PCPM_SMP_W / 2;
  localparam integer PART_W = HALF_W + COEF_W;
  localparam integer PROD_W = PCPM_SMP_W + COEF_W;
  localparam integer EXT_W = PROD_W - PART_W;

  // ==========================================================================
  // Partial products
  // ==========================================================================
  // A full 16 x 12 product leaves no time for wires in one clock at the
  // slow corner, so the signed high byte and the unsigned low byte of the
  // sample are multiplied in one stage and added in the next.
  wire signed [HALF_W-1:0] cmul_i_hi = cmul_i_s1[PCPM_SMP_W-1:HALF_W];
  wire signed [  HALF_W:0] cmul_i_lo = {1'b0, cmul_i_s1[HALF_W-1:0]};
  wire signed [HALF_W-1:0] cmul_q_hi = cmul_q_s1[PCPM_SMP_W-1:HALF_W];
  wire signed [  HALF_W:0] cmul_q_lo = {1'b0, cmul_q_s1[HALF_W-1:0]};
  wire signed [COEF_W-1:0] cmul_c_re = cmul_coef_re_s1;
  wire signed [COEF_W-1:0] cmul_c_im = cmul_coef_im_s1;

  reg signed  [PART_W-1:0] cmul_rr_hi_s2;
  reg signed  [PART_W-1:0] cmul_rr_lo_s2;
  reg signed  [PART_W-1:0] cmul_qi_hi_s2;
  reg signed  [PART_W-1:0] cmul_qi_lo_s2;
  reg signed  [PART_W-1:0] cmul_ri_hi_s2;
  reg signed  [PART_W-1:0] cmul_ri_lo_s2;
  reg signed  [PART_W-1:0] cmul_qr_hi_s2;
  reg signed  [PART_W-1:0] cmul_qr_lo_s2;

  always @(posedge clk) begin
    cmul_rr_hi_s2 <= cmul_i_hi * cmul_c_re;
    cmul_rr_lo_s2 <= cmul_i_lo * cmul_c_re;
    cmul_qi_hi_s2 <= cmul_q_hi * cmul_c_im;
    cmul_qi_lo_s2 <= cmul_q_lo * cmul_c_im;
    cmul_ri_hi_s2 <= cmul_i_hi * cmul_c_im;
    cmul_ri_lo_s2 <= cmul_i_lo * cmul_c_im;
    cmul_qr_hi_s2 <= cmul_q_hi * cmul_c_re;
    cmul_qr_lo_s2 <= cmul_q_lo * cmul_c_re;
  end

  // ==========================================================================
  // Real products
  // ==========================================================================
  reg signed [PROD_W-1:0] cmul_rr_s3;
  reg signed [PROD_W-1:0] cmul_qi_s3;
  reg signed [PROD_W-1:0] cmul_ri_s3;
  reg signed [PROD_W-1:0] cmul_qr_s3;

  always @(posedge clk) begin
    cmul_rr_s3 <= {cmul_rr_hi_s2, {HALF_W{1'b0}}} + {{EXT_W{cmul_rr_lo_s2[PART_W-1]}}, cmul_rr_lo_s2};
    cmul_qi_s3 <= {cmul_qi_hi_s2, {HALF_W{1'b0}}} + {{EXT_W{cmul_qi_lo_s2[PART_W-1]}}, cmul_qi_lo_s2};
    cmul_ri_s3 <= {cmul_ri_hi_s2, {HALF_W{1'b0}}} + {{EXT_W{cmul_ri_lo_s2[PART_W-1]}}, cmul_ri_lo_s2};
    cmul_qr_s3 <= {cmul_qr_hi_s2, {HALF_W{1'b0}}} + {{EXT_W{cmul_qr_lo_s2[PART_W-1]}}, cmul_qr_lo_s2};
  end

  // ==========================================================================
  // Complex sum
  // ==========================================================================
  always @(posedge clk) begin
    cmul_re_s4 <= {cmul_rr_s3[PROD_W-1], cmul_rr_s3} - {cmul_qi_s3[PROD_W-1], cmul_qi_s3};
    cmul_im_s4 <= {cmul_ri_s3[PROD_W-1], cmul_ri_s3} + {cmul_qr_s3[PROD_W-1], cmul_qr_s3};
  end

endmodule

`default_nettype wire
