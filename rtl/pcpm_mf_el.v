// ============================================================================
// pcpm_mf_el.v : on-time, early and late correlations of the decided pair
// ============================================================================

`default_nettype none

module pcpm_mf_el #(
    parameter integer CTX_W = 12
) (
    input wire clk,
    input wire rst_n,

    input wire [1:0] el_set,
    input wire       el_flush,

    input wire        el_smp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The upper index bits are read only by the bound history checker.
    input wire [ 7:0] el_smp_index,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [15:0] el_smp_i,
    input wire [15:0] el_smp_q,
    input wire        el_smp_blank,

    input  wire             el_start,
    input  wire [      7:0] el_base,
    input  wire             el_bank,
    input  wire [      3:0] el_pair,
    input  wire [CTX_W-1:0] el_ctx,
    output reg              el_busy,

    output reg             el_valid,
    output reg [CTX_W-1:0] el_ctx_out,
    output reg [     17:0] el_on_re,
    output reg [     17:0] el_on_im,
    output reg [     17:0] el_early_re,
    output reg [     17:0] el_early_im,
    output reg [     17:0] el_late_re,
    output reg [     17:0] el_late_im,
    output reg             el_blank
);

  `include "pcpm_defs.vh"

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam integer COEF_W = 12;
  localparam integer CPROD_W = PCPM_SMP_W + COEF_W + 1;
  localparam integer ACC_W = CPROD_W + 2;
  localparam integer ROUND_SHIFT = 11;
  localparam integer SHIFT_W = ACC_W - ROUND_SHIFT;
  localparam integer SIDX_W = 8;
  localparam integer HIST_AW = 6;
  localparam integer HIST_DEPTH = 1 << HIST_AW;
  localparam integer STEP_W = 4;

  localparam [STEP_W-1:0] LAST_STEP = 4'd11;
  localparam [1:0] GROUP_EARLY = 2'd0;
  localparam [1:0] GROUP_ON = 2'd1;
  localparam [1:0] GROUP_LATE = 2'd2;
  localparam [1:0] LAST_TAP = 2'd3;
  localparam signed [ACC_W-1:0] ROUND_BIAS = 1 <<< (ROUND_SHIFT - 1);
  localparam signed [SHIFT_W-1:0] SAT_POS = (1 <<< (PCPM_CORR_W - 1)) - 1;
  localparam signed [SHIFT_W-1:0] SAT_NEG = -((1 <<< (PCPM_CORR_W - 1)) - 1);

  // ==========================================================================
  // Sample history
  // ==========================================================================
  reg [PCPM_SMP_W-1:0] el_hist_i[0:HIST_DEPTH-1];
  reg [PCPM_SMP_W-1:0] el_hist_q[0:HIST_DEPTH-1];
  reg [HIST_DEPTH-1:0] el_hist_ok;
  reg [HIST_DEPTH-1:0] el_hist_blank;

  always @(posedge clk) begin
    if (el_smp_valid && !el_flush) begin
      el_hist_i[el_smp_index[HIST_AW-1:0]] <= el_smp_i;
      el_hist_q[el_smp_index[HIST_AW-1:0]] <= el_smp_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      el_hist_ok    <= {HIST_DEPTH{1'b0}};
      el_hist_blank <= {HIST_DEPTH{1'b0}};
    end else if (el_flush) begin
      el_hist_ok    <= {HIST_DEPTH{1'b0}};
      el_hist_blank <= {HIST_DEPTH{1'b0}};
    end else if (el_smp_valid) begin
      el_hist_ok[el_smp_index[HIST_AW-1:0]]    <= 1'b1;
      el_hist_blank[el_smp_index[HIST_AW-1:0]] <= el_smp_blank;
    end
  end

  // ==========================================================================
  // Product issue
  // ==========================================================================
  // Step {group, k} pairs reference sample k with received sample
  // base + k - 1 (early), base + k (on-time) or base + k + 1 (late), so the
  // oldest sample is read first.
  reg  [ STEP_W-1:0] el_step_s0;
  reg  [ SIDX_W-1:0] el_base_s0;
  reg                el_bank_s0;
  reg  [        3:0] el_pair_s0;
  reg  [  CTX_W-1:0] el_ctx_s0;
  reg  [  CTX_W-1:0] el_ctx_tail;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ SIDX_W-1:0] el_rd_index_s0;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [HIST_AW-1:0] el_rd_addr_s0;

  assign el_rd_index_s0 = el_base_s0 + {6'd0, el_step_s0[1:0]} + {6'd0, el_step_s0[3:2]} - 8'd1;
  assign el_rd_addr_s0  = el_rd_index_s0[HIST_AW-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      el_busy    <= 1'b0;
      el_step_s0 <= {STEP_W{1'b0}};
    end else if (el_flush) begin
      el_busy    <= 1'b0;
      el_step_s0 <= {STEP_W{1'b0}};
    end else if (el_start) begin
      el_busy    <= 1'b1;
      el_step_s0 <= {STEP_W{1'b0}};
    end else if (el_busy) begin
      el_busy    <= (el_step_s0 != LAST_STEP);
      el_step_s0 <= el_step_s0 + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (el_start) begin
      el_base_s0 <= el_base;
      el_bank_s0 <= el_bank;
      el_pair_s0 <= el_pair;
      el_ctx_s0  <= el_ctx;
    end
    if (el_busy && (el_step_s0 == LAST_STEP)) begin
      el_ctx_tail <= el_ctx_s0;
    end
  end

  // ==========================================================================
  // Control pipeline
  // ==========================================================================
  reg              el_valid_s1;
  reg              el_valid_s2;
  reg              el_valid_s3;
  reg              el_valid_s4;
  reg              el_valid_s5;
  reg [STEP_W-1:0] el_step_s1;
  reg [STEP_W-1:0] el_step_s2;
  reg [STEP_W-1:0] el_step_s3;
  reg [STEP_W-1:0] el_step_s4;
  reg [STEP_W-1:0] el_step_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      el_valid_s1 <= 1'b0;
      el_valid_s2 <= 1'b0;
      el_valid_s3 <= 1'b0;
      el_valid_s4 <= 1'b0;
      el_valid_s5 <= 1'b0;
      el_step_s1  <= {STEP_W{1'b0}};
      el_step_s2  <= {STEP_W{1'b0}};
      el_step_s3  <= {STEP_W{1'b0}};
      el_step_s4  <= {STEP_W{1'b0}};
      el_step_s5  <= {STEP_W{1'b0}};
    end else begin
      el_valid_s1 <= el_busy && !el_flush;
      el_valid_s2 <= el_valid_s1 && !el_flush;
      el_valid_s3 <= el_valid_s2 && !el_flush;
      el_valid_s4 <= el_valid_s3 && !el_flush;
      el_valid_s5 <= el_valid_s4 && !el_flush;
      el_step_s1  <= el_step_s0;
      el_step_s2  <= el_step_s1;
      el_step_s3  <= el_step_s2;
      el_step_s4  <= el_step_s3;
      el_step_s5  <= el_step_s4;
    end
  end

  // ==========================================================================
  // Datapath
  // ==========================================================================
  wire        [     COEF_W-1:0] el_rom_re;
  wire        [     COEF_W-1:0] el_rom_im;
  reg         [ PCPM_SMP_W-1:0] el_i_s1;
  reg         [ PCPM_SMP_W-1:0] el_q_s1;
  reg         [     COEF_W-1:0] el_coef_re_s1;
  reg         [     COEF_W-1:0] el_coef_im_s1;
  wire signed [    CPROD_W-1:0] el_prod_re_s4;
  wire signed [    CPROD_W-1:0] el_prod_im_s4;
  reg signed  [      ACC_W-1:0] el_acc_re;
  reg signed  [      ACC_W-1:0] el_acc_im;
  wire signed [      ACC_W-1:0] el_sum_re_s4;
  wire signed [      ACC_W-1:0] el_sum_im_s4;
  wire signed [    SHIFT_W-1:0] el_round_re_s5;
  wire signed [    SHIFT_W-1:0] el_round_im_s5;
  wire        [PCPM_CORR_W-1:0] el_sat_re_s5;
  wire        [PCPM_CORR_W-1:0] el_sat_im_s5;

  // Reference and sample read
  pcpm_mf_rom u_rom (
      .rom_set  (el_set),
      .rom_bank (el_bank_s0),
      .rom_pair (el_pair_s0),
      .rom_phase(el_step_s0[1:0]),
      .rom_re   (el_rom_re),
      .rom_im   (el_rom_im)
  );

  // Samples from before the last flush read as zero.
  always @(posedge clk) begin
    el_coef_re_s1 <= el_rom_re;
    el_coef_im_s1 <= el_rom_im;
    el_i_s1       <= el_hist_ok[el_rd_addr_s0] ? el_hist_i[el_rd_addr_s0] : {PCPM_SMP_W{1'b0}};
    el_q_s1       <= el_hist_ok[el_rd_addr_s0] ? el_hist_q[el_rd_addr_s0] : {PCPM_SMP_W{1'b0}};
  end

  // Products
  pcpm_mf_cmul u_cmul (
      .clk            (clk),
      .cmul_i_s1      (el_i_s1),
      .cmul_q_s1      (el_q_s1),
      .cmul_coef_re_s1(el_coef_re_s1),
      .cmul_coef_im_s1(el_coef_im_s1),
      .cmul_re_s4     (el_prod_re_s4),
      .cmul_im_s4     (el_prod_im_s4)
  );

  // Integrate and dump, starting from the rounding bias
  assign el_sum_re_s4 = ((el_step_s4[1:0] == 2'd0) ? ROUND_BIAS : el_acc_re)
                        + {{(ACC_W - CPROD_W) {el_prod_re_s4[CPROD_W-1]}}, el_prod_re_s4};
  assign el_sum_im_s4 = ((el_step_s4[1:0] == 2'd0) ? ROUND_BIAS : el_acc_im)
                        + {{(ACC_W - CPROD_W) {el_prod_im_s4[CPROD_W-1]}}, el_prod_im_s4};

  always @(posedge clk) begin
    if (el_valid_s4) begin
      el_acc_re <= el_sum_re_s4;
      el_acc_im <= el_sum_im_s4;
    end
  end

  // Saturate
  assign el_round_re_s5 = el_acc_re[ACC_W-1:ROUND_SHIFT];
  assign el_round_im_s5 = el_acc_im[ACC_W-1:ROUND_SHIFT];
  assign el_sat_re_s5   = (el_round_re_s5 > SAT_POS) ? SAT_POS[PCPM_CORR_W-1:0] :
                          (el_round_re_s5 < SAT_NEG) ? SAT_NEG[PCPM_CORR_W-1:0] :
                          el_round_re_s5[PCPM_CORR_W-1:0];
  assign el_sat_im_s5   = (el_round_im_s5 > SAT_POS) ? SAT_POS[PCPM_CORR_W-1:0] :
                          (el_round_im_s5 < SAT_NEG) ? SAT_NEG[PCPM_CORR_W-1:0] :
                          el_round_im_s5[PCPM_CORR_W-1:0];

  // ==========================================================================
  // Blank mark
  // ==========================================================================
  // OR of the flags of the twelve reads, samples base - 1 to base + 4. A
  // request lasts 12 clocks, so the tail register is not overwritten
  // before its result leaves four clocks later.
  reg  el_mark_s1;
  reg  el_mark_acc;
  reg  el_mark_tail;

  wire el_mark_next = ((el_step_s1 == {STEP_W{1'b0}}) ? 1'b0 : el_mark_acc) | el_mark_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      el_mark_s1   <= 1'b0;
      el_mark_acc  <= 1'b0;
      el_mark_tail <= 1'b0;
    end else begin
      el_mark_s1 <= el_busy & el_hist_ok[el_rd_addr_s0] & el_hist_blank[el_rd_addr_s0];
      if (el_valid_s1) begin
        el_mark_acc <= el_mark_next;
      end
      if (el_valid_s1 && (el_step_s1 == LAST_STEP)) begin
        el_mark_tail <= el_mark_next;
      end
    end
  end

  // ==========================================================================
  // Results
  // ==========================================================================
  wire el_tap_done_s5 = el_valid_s5 && (el_step_s5[1:0] == LAST_TAP);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      el_valid    <= 1'b0;
      el_ctx_out  <= {CTX_W{1'b0}};
      el_on_re    <= {PCPM_CORR_W{1'b0}};
      el_on_im    <= {PCPM_CORR_W{1'b0}};
      el_early_re <= {PCPM_CORR_W{1'b0}};
      el_early_im <= {PCPM_CORR_W{1'b0}};
      el_late_re  <= {PCPM_CORR_W{1'b0}};
      el_late_im  <= {PCPM_CORR_W{1'b0}};
      el_blank    <= 1'b0;
    end else begin
      el_valid <= el_valid_s5 && (el_step_s5 == LAST_STEP) && !el_flush;
      el_blank <= el_valid_s5 && (el_step_s5 == LAST_STEP) && !el_flush && el_mark_tail;
      if (el_tap_done_s5 && (el_step_s5[3:2] == GROUP_EARLY)) begin
        el_early_re <= el_sat_re_s5;
        el_early_im <= el_sat_im_s5;
      end
      if (el_tap_done_s5 && (el_step_s5[3:2] == GROUP_ON)) begin
        el_on_re <= el_sat_re_s5;
        el_on_im <= el_sat_im_s5;
      end
      if (el_tap_done_s5 && (el_step_s5[3:2] == GROUP_LATE)) begin
        el_late_re <= el_sat_re_s5;
        el_late_im <= el_sat_im_s5;
        el_ctx_out <= el_ctx_tail;
      end
    end
  end

endmodule

`default_nettype wire
