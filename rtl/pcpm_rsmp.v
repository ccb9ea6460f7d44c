// ============================================================================
// pcpm_rsmp.v : resampler to 4 samples per symbol
// ============================================================================

`default_nettype none

module pcpm_rsmp (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [ 6:0] reg_cic_factor,
    input  wire [ 1:0] reg_hb_mode,
    input  wire [31:0] reg_farrow_step,
    input  wire        reg_commit_acq,
    input  wire [25:0] sync_timing_corr,
    input  wire        sync_slip,
    input  wire        in_valid,
    input  wire [15:0] in_i,
    input  wire [15:0] in_q,
    input  wire        in_blank,
    output wire        rsmp_valid,
    output wire [15:0] rsmp_i,
    output wire [15:0] rsmp_q,
    output wire [ 1:0] rsmp_sym_phase,
    output wire        rsmp_parity,
    output wire        rsmp_sym_start,
    output wire        rsmp_blank
);

  `include "pcpm_defs.vh"

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam integer SW = PCPM_SMP_W;
  localparam integer SUM_W = PCPM_STEP_W + 2;
  localparam [6:0] RATIO_MIN = 7'd1;
  localparam [6:0] RATIO_MAX = 7'd64;
  localparam [PCPM_STEP_W-1:0] STEP_MIN = 32'h2000_0000;
  localparam [PCPM_STEP_W-1:0] STEP_MAX = 32'hFFFF_FFFF;
  localparam integer GAP_W = PCPM_BLANK_GAP_W;
  localparam [GAP_W-1:0] GAP_MAX = {GAP_W{1'b1}};
  localparam integer CIC_LAT = 12;

  wire rsmp_flush = reg_commit_acq;

  // ==========================================================================
  // CIC ratio and gain normalization
  // ==========================================================================
  reg [6:0] rsmp_ratio;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsmp_ratio <= RATIO_MIN;
    end else if (reg_cic_factor == 7'd0) begin
      rsmp_ratio <= RATIO_MIN;
    end else if (reg_cic_factor > RATIO_MAX) begin
      rsmp_ratio <= RATIO_MAX;
    end else begin
      rsmp_ratio <= reg_cic_factor;
    end
  end

  // R = 2^a * b with b odd. The gain R^4 is removed as a right shift by
  // 4a + k followed by a multiply by mant / 2^15, where 2^k is the smallest
  // power of two not below b^4 and mant = round(2^(k+15) / b^4).
  reg [2:0] rsmp_twos;
  reg [5:0] rsmp_odd;

  always @(*) begin
    if (rsmp_ratio[5:0] == 6'd0) begin
      rsmp_twos = 3'd6;
      rsmp_odd  = 6'd1;
    end else if (rsmp_ratio[4:0] == 5'd0) begin
      rsmp_twos = 3'd5;
      rsmp_odd  = 6'd1;
    end else if (rsmp_ratio[3:0] == 4'd0) begin
      rsmp_twos = 3'd4;
      rsmp_odd  = {4'd0, rsmp_ratio[5:4]};
    end else if (rsmp_ratio[2:0] == 3'd0) begin
      rsmp_twos = 3'd3;
      rsmp_odd  = {3'd0, rsmp_ratio[5:3]};
    end else if (rsmp_ratio[1:0] == 2'd0) begin
      rsmp_twos = 3'd2;
      rsmp_odd  = {2'd0, rsmp_ratio[5:2]};
    end else if (rsmp_ratio[0] == 1'b0) begin
      rsmp_twos = 3'd1;
      rsmp_odd  = {1'b0, rsmp_ratio[5:1]};
    end else begin
      rsmp_twos = 3'd0;
      rsmp_odd  = rsmp_ratio[5:0];
    end
  end

  reg [20:0] rsmp_norm_lookup;

  always @(*) begin
    case (rsmp_odd)
      6'd3:    rsmp_norm_lookup = {5'd7, 16'd51782};
      6'd5:    rsmp_norm_lookup = {5'd10, 16'd53687};
      6'd7:    rsmp_norm_lookup = {5'd12, 16'd55901};
      6'd9:    rsmp_norm_lookup = {5'd13, 16'd40914};
      6'd11:   rsmp_norm_lookup = {5'd14, 16'd36669};
      6'd13:   rsmp_norm_lookup = {5'd15, 16'd37595};
      6'd15:   rsmp_norm_lookup = {5'd16, 16'd42419};
      6'd17:   rsmp_norm_lookup = {5'd17, 16'd51424};
      6'd19:   rsmp_norm_lookup = {5'd17, 16'd32957};
      6'd21:   rsmp_norm_lookup = {5'd18, 16'd44169};
      6'd23:   rsmp_norm_lookup = {5'd19, 16'd61392};
      6'd25:   rsmp_norm_lookup = {5'd19, 16'd43980};
      6'd27:   rsmp_norm_lookup = {5'd20, 16'd64654};
      6'd29:   rsmp_norm_lookup = {5'd20, 16'd48580};
      6'd31:   rsmp_norm_lookup = {5'd20, 16'd37205};
      6'd33:   rsmp_norm_lookup = {5'd21, 16'd57946};
      6'd35:   rsmp_norm_lookup = {5'd21, 16'd45794};
      6'd37:   rsmp_norm_lookup = {5'd21, 16'd36667};
      6'd39:   rsmp_norm_lookup = {5'd22, 16'd59409};
      6'd41:   rsmp_norm_lookup = {5'd22, 16'd48638};
      6'd43:   rsmp_norm_lookup = {5'd22, 16'd40201};
      6'd45:   rsmp_norm_lookup = {5'd22, 16'd33517};
      6'd47:   rsmp_norm_lookup = {5'd23, 16'd56331};
      6'd49:   rsmp_norm_lookup = {5'd23, 16'd47682};
      6'd51:   rsmp_norm_lookup = {5'd23, 16'd40631};
      6'd53:   rsmp_norm_lookup = {5'd23, 16'd34837};
      6'd55:   rsmp_norm_lookup = {5'd24, 16'd60078};
      6'd57:   rsmp_norm_lookup = {5'd24, 16'd52080};
      6'd59:   rsmp_norm_lookup = {5'd24, 16'd45369};
      6'd61:   rsmp_norm_lookup = {5'd24, 16'd39705};
      6'd63:   rsmp_norm_lookup = {5'd24, 16'd34899};
      default: rsmp_norm_lookup = {5'd0, 16'd32768};
    endcase
  end

  reg [ 4:0] rsmp_norm_shift;
  reg [15:0] rsmp_norm_mant;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsmp_norm_shift <= 5'd0;
      rsmp_norm_mant  <= 16'd32768;
    end else begin
      rsmp_norm_shift <= {rsmp_twos, 2'b00} + rsmp_norm_lookup[20:16];
      rsmp_norm_mant  <= rsmp_norm_lookup[15:0];
    end
  end

  // ==========================================================================
  // Decimation count
  // ==========================================================================
  reg  [5:0] rsmp_decim_cnt;
  wire       rsmp_dump = ({1'b0, rsmp_decim_cnt} == rsmp_ratio - 7'd1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsmp_decim_cnt <= 6'd0;
    end else if (rsmp_flush) begin
      rsmp_decim_cnt <= 6'd0;
    end else if (in_valid) begin
      rsmp_decim_cnt <= rsmp_dump ? 6'd0 : rsmp_decim_cnt + 6'd1;
    end
  end

  // ==========================================================================
  // CIC blank span
  // ==========================================================================
  // A CIC output reads the last 4R - 3 inputs, so it is flagged while the
  // count of inputs since the last flagged one is at most 4R - 4
  reg  [GAP_W-1:0] rsmp_blank_gap;
  wire [  GAP_W:0] rsmp_span_last = {rsmp_ratio, 2'b00} - 9'd4;
  wire             rsmp_span_blank = in_blank | ({1'b0, rsmp_blank_gap} < rsmp_span_last);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsmp_blank_gap <= GAP_MAX;
    end else if (rsmp_flush) begin
      rsmp_blank_gap <= GAP_MAX;
    end else if (in_valid) begin
      if (in_blank) begin
        rsmp_blank_gap <= {GAP_W{1'b0}};
      end else if (rsmp_blank_gap != GAP_MAX) begin
        rsmp_blank_gap <= rsmp_blank_gap + 1'b1;
      end
    end
  end

  // Flag pipe beside the CIC dump pipe, bit k in step with its stage k
  reg [CIC_LAT:0] rsmp_cic_blank_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsmp_cic_blank_pipe <= {(CIC_LAT + 1) {1'b0}};
    end else if (rsmp_flush) begin
      rsmp_cic_blank_pipe <= {(CIC_LAT + 1) {1'b0}};
    end else begin
      rsmp_cic_blank_pipe <= {
        rsmp_cic_blank_pipe[CIC_LAT-1:0], in_valid & rsmp_dump & rsmp_span_blank
      };
    end
  end

  wire cic_blank = rsmp_cic_blank_pipe[CIC_LAT];

  // ==========================================================================
  // CIC decimator
  // ==========================================================================
  wire cic_in_valid = in_valid & ~rsmp_flush;
  wire cic_valid_i;
  wire cic_valid_q;
  wire [SW-1:0] cic_i;
  wire [SW-1:0] cic_q;

  pcpm_rsmp_cic u_cic_i (
      .clk           (clk),
      .rst_n         (rst_n),
      .cic_flush     (rsmp_flush),
      .cic_norm_shift(rsmp_norm_shift),
      .cic_norm_mant (rsmp_norm_mant),
      .cic_in_valid  (cic_in_valid),
      .cic_in_dump   (rsmp_dump),
      .cic_in_data   (in_i),
      .cic_out_valid (cic_valid_i),
      .cic_out_data  (cic_i)
  );

  pcpm_rsmp_cic u_cic_q (
      .clk           (clk),
      .rst_n         (rst_n),
      .cic_flush     (rsmp_flush),
      .cic_norm_shift(rsmp_norm_shift),
      .cic_norm_mant (rsmp_norm_mant),
      .cic_in_valid  (cic_in_valid),
      .cic_in_dump   (rsmp_dump),
      .cic_in_data   (in_q),
      .cic_out_valid (cic_valid_q),
      .cic_out_data  (cic_q)
  );

  // ==========================================================================
  // Half-band
  // ==========================================================================
  reg  [   1:0] rsmp_hb_mode;
  wire          hb_valid;
  wire [SW-1:0] hb_i;
  wire [SW-1:0] hb_q;
  wire          hb_blank;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsmp_hb_mode <= PCPM_HB_BYPASS;
    end else begin
      rsmp_hb_mode <= reg_hb_mode;
    end
  end

  pcpm_rsmp_hb u_hb (
      .clk         (clk),
      .rst_n       (rst_n),
      .hb_flush    (rsmp_flush),
      .hb_mode     (rsmp_hb_mode),
      .hb_in_valid (cic_valid_i & cic_valid_q),
      .hb_in_i     (cic_i),
      .hb_in_q     (cic_q),
      .hb_in_blank (cic_blank),
      .hb_out_valid(hb_valid),
      .hb_out_i    (hb_i),
      .hb_out_q    (hb_q),
      .hb_out_blank(hb_blank)
  );

  // ==========================================================================
  // Farrow step
  // ==========================================================================
  reg        [ PCPM_STEP_W-1:0] rsmp_step_nom;
  reg        [PCPM_TCORR_W-1:0] rsmp_step_corr;
  reg signed [       SUM_W-1:0] rsmp_step_sum;
  reg        [ PCPM_STEP_W-1:0] rsmp_step;

  // The two ports are registered before the 34-bit sum, so that the add
  // does not share a clock with the wires from the other units
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsmp_step_nom  <= {PCPM_STEP_W{1'b0}};
      rsmp_step_corr <= {PCPM_TCORR_W{1'b0}};
      rsmp_step_sum  <= {SUM_W{1'b0}};
      rsmp_step      <= STEP_MIN;
    end else begin
      rsmp_step_nom <= reg_farrow_step;
      rsmp_step_corr <= sync_timing_corr;
      rsmp_step_sum <= $signed(
          {2'b00, rsmp_step_nom}
      ) + $signed(
          {{(SUM_W - PCPM_TCORR_W) {rsmp_step_corr[PCPM_TCORR_W-1]}}, rsmp_step_corr}
      );
      if (rsmp_step_sum[SUM_W-1]) begin
        rsmp_step <= STEP_MIN;
      end else if (rsmp_step_sum[SUM_W-2]) begin
        rsmp_step <= STEP_MAX;
      end else if (rsmp_step_sum[PCPM_STEP_W-1:0] < STEP_MIN) begin
        rsmp_step <= STEP_MIN;
      end else begin
        rsmp_step <= rsmp_step_sum[PCPM_STEP_W-1:0];
      end
    end
  end

  // ==========================================================================
  // Farrow interpolator
  // ==========================================================================
  pcpm_rsmp_farrow u_farrow (
      .clk           (clk),
      .rst_n         (rst_n),
      .far_flush     (rsmp_flush),
      .far_step      (rsmp_step),
      .far_slip      (sync_slip),
      .far_in_valid  (hb_valid),
      .far_in_i      (hb_i),
      .far_in_q      (hb_q),
      .far_in_blank  (hb_blank),
      .far_out_valid (rsmp_valid),
      .far_out_i     (rsmp_i),
      .far_out_q     (rsmp_q),
      .far_out_phase (rsmp_sym_phase),
      .far_out_parity(rsmp_parity),
      .far_out_start (rsmp_sym_start),
      .far_out_blank (rsmp_blank)
  );

endmodule

`default_nettype wire
