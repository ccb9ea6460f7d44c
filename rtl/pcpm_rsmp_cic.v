// ============================================================================
// pcpm_rsmp_cic.v : fourth-order CIC decimator, one rail
// ============================================================================

`default_nettype none

module pcpm_rsmp_cic (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        cic_flush,
    input  wire [ 4:0] cic_norm_shift,
    input  wire [15:0] cic_norm_mant,
    input  wire        cic_in_valid,
    input  wire        cic_in_dump,
    input  wire [15:0] cic_in_data,
    output reg         cic_out_valid,
    output reg  [15:0] cic_out_data
);

  `include "pcpm_defs.vh"

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam integer SW = PCPM_SMP_W;
  localparam integer ORDER = 4;
  localparam integer HALF_W = 20;
  localparam integer ACC_W = 2 * HALF_W;
  localparam integer PROD_W = 33;
  localparam integer MANT_FRAC_W = 15;
  localparam integer MANT_HALF_W = 8;
  localparam integer PART_W = SW + MANT_HALF_W + 1;
  localparam integer PIPE_LEN = 2 * ORDER + 3;

  localparam [PROD_W-1:0] MANT_HALF = 33'd1 << (MANT_FRAC_W - 1);
  localparam signed [SW-1:0] SMP_MAX = 16'sh7FFF;
  localparam signed [SW-1:0] SMP_MIN = -16'sh8000;

  // ==========================================================================
  // Input register and stage strobes
  // ==========================================================================
  // cic_v[k] marks the clock in which integrator k adds its low half and
  // integrator k-1 its high half. cic_dump carries the decimation flag to
  // the combs, so its first bits are only a delay line.
  reg signed [    SW-1:0] cic_x;
  reg        [   ORDER:0] cic_v;
  /* verilator lint_off UNUSEDSIGNAL */
  reg        [PIPE_LEN:0] cic_dump;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cic_x    <= {SW{1'b0}};
      cic_v    <= {(ORDER + 1) {1'b0}};
      cic_dump <= {(PIPE_LEN + 1) {1'b0}};
    end else if (cic_flush) begin
      cic_x    <= {SW{1'b0}};
      cic_v    <= {(ORDER + 1) {1'b0}};
      cic_dump <= {(PIPE_LEN + 1) {1'b0}};
    end else begin
      if (cic_in_valid) begin
        cic_x <= cic_in_data;
      end
      cic_v    <= {cic_v[ORDER-1:0], cic_in_valid};
      cic_dump <= {cic_dump[PIPE_LEN-1:0], cic_in_valid & cic_in_dump};
    end
  end

  wire    [       ACC_W-1:0] cic_x_ext = {{(ACC_W - SW) {cic_x[SW-1]}}, cic_x};

  // ==========================================================================
  // Integrators
  // ==========================================================================
  // Each 40-bit add is split into two 20-bit halves one clock apart, with
  // the carry registered between them. Samples are at least 4 clocks apart,
  // so every half is written once per sample in its own clock.
  reg     [ORDER*HALF_W-1:0] cic_int_lo;
  reg     [ORDER*HALF_W-1:0] cic_int_hi;
  reg     [       ORDER-1:0] cic_int_cy;

  integer                    k;

  always @(posedge clk or negedge rst_n) begin : integrate
    reg [  HALF_W:0] lo_sum;
    reg [HALF_W-1:0] lo_src;
    reg [HALF_W-1:0] hi_src;
    if (!rst_n) begin
      cic_int_lo <= {(ORDER * HALF_W) {1'b0}};
      cic_int_hi <= {(ORDER * HALF_W) {1'b0}};
      cic_int_cy <= {ORDER{1'b0}};
    end else if (cic_flush) begin
      cic_int_lo <= {(ORDER * HALF_W) {1'b0}};
      cic_int_hi <= {(ORDER * HALF_W) {1'b0}};
      cic_int_cy <= {ORDER{1'b0}};
    end else begin
      for (k = 0; k < ORDER; k = k + 1) begin
        if (k == 0) begin
          lo_src = cic_x_ext[HALF_W-1:0];
          hi_src = cic_x_ext[ACC_W-1:HALF_W];
        end else begin
          lo_src = cic_int_lo[(k-1)*HALF_W+:HALF_W];
          hi_src = cic_int_hi[(k-1)*HALF_W+:HALF_W];
        end
        if (cic_v[k]) begin
          lo_sum = {1'b0, cic_int_lo[k*HALF_W+:HALF_W]} + {1'b0, lo_src};
          cic_int_lo[k*HALF_W+:HALF_W] <= lo_sum[HALF_W-1:0];
          cic_int_cy[k] <= lo_sum[HALF_W];
        end
        if (cic_v[k+1]) begin
          cic_int_hi[k*HALF_W+:HALF_W] <= cic_int_hi[k*HALF_W+:HALF_W] + hi_src
              + {{(HALF_W - 1) {1'b0}}, cic_int_cy[k]};
        end
      end
    end
  end

  // ==========================================================================
  // Combs
  // ==========================================================================
  // Same split as the integrators, with a registered borrow. They run only
  // on the dumped samples, R input samples apart.
  localparam integer COMB_BASE = ORDER + 1;

  reg     [ORDER*HALF_W-1:0] cic_cmb_lo;
  reg     [ORDER*HALF_W-1:0] cic_cmb_hi;
  reg     [ORDER*HALF_W-1:0] cic_dly_lo;
  reg     [ORDER*HALF_W-1:0] cic_dly_hi;
  reg     [       ORDER-1:0] cic_cmb_bw;

  integer                    j;

  always @(posedge clk or negedge rst_n) begin : differentiate
    reg [  HALF_W:0] lo_diff;
    reg [HALF_W-1:0] lo_src;
    reg [HALF_W-1:0] hi_src;
    if (!rst_n) begin
      cic_cmb_lo <= {(ORDER * HALF_W) {1'b0}};
      cic_cmb_hi <= {(ORDER * HALF_W) {1'b0}};
      cic_dly_lo <= {(ORDER * HALF_W) {1'b0}};
      cic_dly_hi <= {(ORDER * HALF_W) {1'b0}};
      cic_cmb_bw <= {ORDER{1'b0}};
    end else if (cic_flush) begin
      cic_cmb_lo <= {(ORDER * HALF_W) {1'b0}};
      cic_cmb_hi <= {(ORDER * HALF_W) {1'b0}};
      cic_dly_lo <= {(ORDER * HALF_W) {1'b0}};
      cic_dly_hi <= {(ORDER * HALF_W) {1'b0}};
      cic_cmb_bw <= {ORDER{1'b0}};
    end else begin
      for (j = 0; j < ORDER; j = j + 1) begin
        if (j == 0) begin
          lo_src = cic_int_lo[(ORDER-1)*HALF_W+:HALF_W];
          hi_src = cic_int_hi[(ORDER-1)*HALF_W+:HALF_W];
        end else begin
          lo_src = cic_cmb_lo[(j-1)*HALF_W+:HALF_W];
          hi_src = cic_cmb_hi[(j-1)*HALF_W+:HALF_W];
        end
        if (cic_dump[COMB_BASE+j-1]) begin
          lo_diff = {1'b0, lo_src} - {1'b0, cic_dly_lo[j*HALF_W+:HALF_W]};
          cic_cmb_lo[j*HALF_W+:HALF_W] <= lo_diff[HALF_W-1:0];
          cic_cmb_bw[j] <= lo_diff[HALF_W];
          cic_dly_lo[j*HALF_W+:HALF_W] <= lo_src;
        end
        if (cic_dump[COMB_BASE+j]) begin
          cic_cmb_hi[j*HALF_W+:HALF_W] <= hi_src - cic_dly_hi[j*HALF_W+:HALF_W]
              - {{(HALF_W - 1) {1'b0}}, cic_cmb_bw[j]};
          cic_dly_hi[j*HALF_W+:HALF_W] <= hi_src;
        end
      end
    end
  end

  // ==========================================================================
  // Gain normalization
  // ==========================================================================
  localparam integer NORM_STAGE = COMB_BASE + ORDER;

  wire [ACC_W-1:0] cic_comb_out = {
    cic_cmb_hi[(ORDER-1)*HALF_W+:HALF_W], cic_cmb_lo[(ORDER-1)*HALF_W+:HALF_W]
  };

  // The shifted value always fits 16 bits because 2^shift >= R^4, so only
  // the low 16 bits of the shifter are kept.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ACC_W-1:0] cic_shifted = cic_comb_out >> cic_norm_shift;
  /* verilator lint_on UNUSEDSIGNAL */

  // The mantissa multiply is split into byte halves, summed with the
  // rounding in the output stage.
  reg signed [SW-1:0] cic_norm_s0;
  reg signed [PART_W-1:0] cic_part_hi_s1;
  reg signed [PART_W-1:0] cic_part_lo_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cic_norm_s0    <= {SW{1'b0}};
      cic_part_hi_s1 <= {PART_W{1'b0}};
      cic_part_lo_s1 <= {PART_W{1'b0}};
    end else begin
      if (cic_dump[NORM_STAGE]) begin
        cic_norm_s0 <= cic_shifted[SW-1:0];
      end
      if (cic_dump[NORM_STAGE+1]) begin
        cic_part_hi_s1 <= cic_norm_s0 * $signed({1'b0, cic_norm_mant[15:MANT_HALF_W]});
        cic_part_lo_s1 <= cic_norm_s0 * $signed({1'b0, cic_norm_mant[MANT_HALF_W-1:0]});
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PROD_W-1:0] cic_round = $signed(
      {{(PROD_W - PART_W - MANT_HALF_W) {cic_part_hi_s1[PART_W-1]}}, cic_part_hi_s1, {MANT_HALF_W{1'b0}}}
  ) + {{(PROD_W - PART_W) {cic_part_lo_s1[PART_W-1]}}, cic_part_lo_s1} + MANT_HALF;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [PROD_W-MANT_FRAC_W-1:0] cic_scaled = cic_round[PROD_W-1:MANT_FRAC_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cic_out_valid <= 1'b0;
      cic_out_data  <= {SW{1'b0}};
    end else if (cic_flush) begin
      cic_out_valid <= 1'b0;
    end else begin
      cic_out_valid <= cic_dump[NORM_STAGE+2];
      if (cic_dump[NORM_STAGE+2]) begin
        if (cic_scaled > $signed({2'b00, SMP_MAX})) begin
          cic_out_data <= SMP_MAX;
        end else if (cic_scaled < $signed({2'b11, SMP_MIN})) begin
          cic_out_data <= SMP_MIN;
        end else begin
          cic_out_data <= cic_scaled[SW-1:0];
        end
      end
    end
  end

endmodule

`default_nettype wire
