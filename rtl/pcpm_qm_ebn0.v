// ============================================================================
// pcpm_qm_ebn0.v : windowed Eb/N0 estimate from Y_on moments
// ============================================================================

`default_nettype none

module pcpm_qm_ebn0 (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        ssp_dec_valid,
    input  wire        ssp_dec_blank,
    input  wire [17:0] ssp_yon_re,
    input  wire [17:0] ssp_yon_im,
    input  wire [ 2:0] sync_state,
    input  wire        reg_commit,
    input  wire [ 1:0] reg_index_pair,
    input  wire [ 4:0] reg_qm_window,
    input  wire        reg_qm_cfg_wr,
    output reg  [15:0] qm_ebn0,
    output reg         qm_ebn0_valid,
    output reg         qm_ev_ebn0
);

  `include "pcpm_defs.vh"
  `include "pcpm_qm_defs.vh"
  `include "pcpm_qm_tables.vh"

  localparam integer PW = PCPM_QM_PART_W;
  localparam integer SQW = PCPM_QM_SQ_W;
  localparam integer S1W = PCPM_QM_S1_W;
  localparam integer QLW = PCPM_QM_QLO_W;
  localparam integer QHW = PCPM_QM_QHI_W;
  localparam integer QW = PCPM_QM_Q_W;
  localparam integer CW = PCPM_QM_COUNT_W;
  localparam integer MW = PCPM_QM_MANT_W;
  localparam integer LW = PCPM_QM_LOG_W;
  localparam integer EW = PCPM_QM_EBN0_W;
  localparam integer PRODW = 32;
  localparam integer DW = 20;
  localparam signed [PRODW-1:0] DB_ROUND = 32'sd2048;

  // ==========================================================================
  // Window control
  // ==========================================================================
  wire          ebn0_track = (sync_state == PCPM_ACQ_TRACK);
  wire          ebn0_cut = !ebn0_track || reg_commit || reg_qm_cfg_wr;

  reg  [   4:0] ebn0_k;
  reg  [CW-1:0] ebn0_last_count;
  wire [   4:0] ebn0_k_clamped;
  wire [CW : 0] ebn0_window_len;

  assign ebn0_k_clamped = (reg_qm_window < PCPM_QM_K_MIN) ? PCPM_QM_K_MIN :
                          (reg_qm_window > PCPM_QM_K_MAX) ? PCPM_QM_K_MAX : reg_qm_window;
  assign ebn0_window_len = {{CW{1'b0}}, 1'b1} << ebn0_k_clamped;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ebn0_k          <= PCPM_QM_K_MIN;
      ebn0_last_count <= {CW{1'b0}};
    end else begin
      ebn0_k          <= ebn0_k_clamped;
      ebn0_last_count <= ebn0_window_len[CW-1:0] - 1'b1;
    end
  end

  // ==========================================================================
  // Input and square
  // ==========================================================================
  reg                    ebn0_take_s0;
  reg signed  [  PW-1:0] ebn0_re_s0;
  reg signed  [  PW-1:0] ebn0_im_s0;
  reg                    ebn0_take_s1;
  reg signed  [  PW-1:0] ebn0_re_s1;
  reg         [ SQW-1:0] ebn0_sq_s1;

  // The sign bit of the square is always zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [2*PW-1:0] ebn0_sq_full = ebn0_im_s0 * ebn0_im_s0;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ebn0_take_s0 <= 1'b0;
      ebn0_re_s0   <= {PW{1'b0}};
      ebn0_im_s0   <= {PW{1'b0}};
      ebn0_take_s1 <= 1'b0;
      ebn0_re_s1   <= {PW{1'b0}};
      ebn0_sq_s1   <= {SQW{1'b0}};
    end else begin
      ebn0_take_s0 <= ssp_dec_valid && !ssp_dec_blank && !ebn0_cut;
      ebn0_take_s1 <= ebn0_take_s0 && !ebn0_cut;
      if (ssp_dec_valid) begin
        ebn0_re_s0 <= ssp_yon_re[17:2];
        ebn0_im_s0 <= ssp_yon_im[17:2];
      end
      if (ebn0_take_s0) begin
        ebn0_re_s1 <= ebn0_re_s0;
        ebn0_sq_s1 <= ebn0_sq_full[SQW-1:0];
      end
    end
  end

  // ==========================================================================
  // Window sums
  // ==========================================================================
  // The sum of squares is split at bit 24 and its upper part adds the
  // carry one clock later, so no add is wider than 32 bits.
  reg signed [S1W-1:0] ebn0_sum_re;
  reg [QLW-1:0] ebn0_sum_qlo;
  reg [QHW-1:0] ebn0_sum_qhi;
  reg [CW-1:0] ebn0_count;
  reg ebn0_take_s2;
  reg ebn0_last_s2;
  reg ebn0_carry_s2;
  reg [SQW-QLW-1:0] ebn0_sqhi_s2;
  reg signed [S1W-1:0] ebn0_fin_re;
  reg [QLW-1:0] ebn0_fin_qlo;
  reg [QHW-1:0] ebn0_fin_qhi;
  reg ebn0_done_s3;

  wire signed [S1W-1:0] ebn0_re_ext = {{(S1W - PW) {ebn0_re_s1[PW-1]}}, ebn0_re_s1};
  wire signed [S1W-1:0] ebn0_sum_re_next = ebn0_sum_re + ebn0_re_ext;
  wire [QLW:0] ebn0_sum_qlo_next = {1'b0, ebn0_sum_qlo} + {1'b0, ebn0_sq_s1[QLW-1:0]};
  wire        [QHW-1:0] ebn0_sum_qhi_next =
      ebn0_sum_qhi + {{(QHW - SQW + QLW) {1'b0}}, ebn0_sqhi_s2} + {{(QHW - 1) {1'b0}}, ebn0_carry_s2};
  wire ebn0_last = (ebn0_count == ebn0_last_count);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ebn0_sum_re   <= {S1W{1'b0}};
      ebn0_sum_qlo  <= {QLW{1'b0}};
      ebn0_count    <= {CW{1'b0}};
      ebn0_take_s2  <= 1'b0;
      ebn0_last_s2  <= 1'b0;
      ebn0_carry_s2 <= 1'b0;
      ebn0_sqhi_s2  <= {(SQW - QLW) {1'b0}};
      ebn0_fin_re   <= {S1W{1'b0}};
      ebn0_fin_qlo  <= {QLW{1'b0}};
    end else if (ebn0_cut) begin
      ebn0_sum_re   <= {S1W{1'b0}};
      ebn0_sum_qlo  <= {QLW{1'b0}};
      ebn0_count    <= {CW{1'b0}};
      ebn0_take_s2  <= 1'b0;
      ebn0_last_s2  <= 1'b0;
      ebn0_carry_s2 <= 1'b0;
    end else begin
      ebn0_take_s2 <= ebn0_take_s1;
      ebn0_last_s2 <= ebn0_take_s1 && ebn0_last;
      if (ebn0_take_s1) begin
        ebn0_carry_s2 <= ebn0_sum_qlo_next[QLW];
        ebn0_sqhi_s2  <= ebn0_sq_s1[SQW-1:QLW];
        if (ebn0_last) begin
          ebn0_fin_re  <= ebn0_sum_re_next;
          ebn0_fin_qlo <= ebn0_sum_qlo_next[QLW-1:0];
          ebn0_sum_re  <= {S1W{1'b0}};
          ebn0_sum_qlo <= {QLW{1'b0}};
          ebn0_count   <= {CW{1'b0}};
        end else begin
          ebn0_sum_re  <= ebn0_sum_re_next;
          ebn0_sum_qlo <= ebn0_sum_qlo_next[QLW-1:0];
          ebn0_count   <= ebn0_count + 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ebn0_sum_qhi <= {QHW{1'b0}};
      ebn0_fin_qhi <= {QHW{1'b0}};
      ebn0_done_s3 <= 1'b0;
    end else if (ebn0_cut) begin
      ebn0_sum_qhi <= {QHW{1'b0}};
      ebn0_done_s3 <= 1'b0;
    end else begin
      ebn0_done_s3 <= ebn0_last_s2;
      if (ebn0_take_s2) begin
        if (ebn0_last_s2) begin
          ebn0_fin_qhi <= ebn0_sum_qhi_next;
          ebn0_sum_qhi <= {QHW{1'b0}};
        end else begin
          ebn0_sum_qhi <= ebn0_sum_qhi_next;
        end
      end
    end
  end

  // ==========================================================================
  // Magnitude and leading ones
  // ==========================================================================
  reg     [S1W-1:0] ebn0_abs_f1;
  reg     [ QW-1:0] ebn0_q_f1;
  reg               ebn0_done_f1;
  reg     [S1W-1:0] ebn0_abs_f2;
  reg     [ QW-1:0] ebn0_q_f2;
  reg     [    4:0] ebn0_exp_a_f2;
  reg     [    5:0] ebn0_exp_q_f2;
  reg               ebn0_done_f2;
  reg     [    4:0] ebn0_lead_a;
  reg     [    5:0] ebn0_lead_q;
  integer           bit_index;

  always @* begin
    ebn0_lead_a = 5'd0;
    for (bit_index = 0; bit_index < S1W; bit_index = bit_index + 1) begin
      if (ebn0_abs_f1[bit_index]) ebn0_lead_a = bit_index[4:0];
    end
    ebn0_lead_q = 6'd0;
    for (bit_index = 0; bit_index < QW; bit_index = bit_index + 1) begin
      if (ebn0_q_f1[bit_index]) ebn0_lead_q = bit_index[5:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ebn0_abs_f1   <= {S1W{1'b0}};
      ebn0_q_f1     <= {QW{1'b0}};
      ebn0_done_f1  <= 1'b0;
      ebn0_abs_f2   <= {S1W{1'b0}};
      ebn0_q_f2     <= {QW{1'b0}};
      ebn0_exp_a_f2 <= 5'd0;
      ebn0_exp_q_f2 <= 6'd0;
      ebn0_done_f2  <= 1'b0;
    end else if (ebn0_cut) begin
      ebn0_done_f1 <= 1'b0;
      ebn0_done_f2 <= 1'b0;
    end else begin
      ebn0_done_f1 <= ebn0_done_s3;
      ebn0_done_f2 <= ebn0_done_f1;
      if (ebn0_done_s3) begin
        ebn0_abs_f1 <= ebn0_fin_re[S1W-1] ? (~ebn0_fin_re + 1'b1) : ebn0_fin_re;
        ebn0_q_f1   <= {ebn0_fin_qhi, ebn0_fin_qlo};
      end
      if (ebn0_done_f1) begin
        ebn0_abs_f2   <= ebn0_abs_f1;
        ebn0_q_f2     <= ebn0_q_f1;
        ebn0_exp_a_f2 <= ebn0_lead_a;
        ebn0_exp_q_f2 <= ebn0_lead_q;
      end
    end
  end

  // ==========================================================================
  // Mantissas and log2
  // ==========================================================================
  reg  [ MW-1:0] ebn0_mant_a_f3;
  reg  [ MW-1:0] ebn0_mant_q_f3;
  reg  [    4:0] ebn0_exp_a_f3;
  reg  [    5:0] ebn0_exp_q_f3;
  reg            ebn0_done_f3;
  reg  [ LW-1:0] ebn0_log_a_f4;
  reg  [ LW-1:0] ebn0_log_q_f4;
  reg            ebn0_done_f4;

  // Only the bits below the leading one are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [S1W-1:0] ebn0_norm_a = ebn0_abs_f2 << (5'd31 - ebn0_exp_a_f2);
  wire [ QW-1:0] ebn0_norm_q = ebn0_q_f2 << (6'd46 - ebn0_exp_q_f2);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [    7:0] ebn0_frac_a = PCPM_QM_LOG2_TABLE[8*ebn0_mant_a_f3+:8];
  wire [    7:0] ebn0_frac_q = PCPM_QM_LOG2_TABLE[8*ebn0_mant_q_f3+:8];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ebn0_mant_a_f3 <= {MW{1'b0}};
      ebn0_mant_q_f3 <= {MW{1'b0}};
      ebn0_exp_a_f3  <= 5'd0;
      ebn0_exp_q_f3  <= 6'd0;
      ebn0_done_f3   <= 1'b0;
      ebn0_log_a_f4  <= {LW{1'b0}};
      ebn0_log_q_f4  <= {LW{1'b0}};
      ebn0_done_f4   <= 1'b0;
    end else if (ebn0_cut) begin
      ebn0_done_f3 <= 1'b0;
      ebn0_done_f4 <= 1'b0;
    end else begin
      ebn0_done_f3 <= ebn0_done_f2;
      ebn0_done_f4 <= ebn0_done_f3;
      if (ebn0_done_f2) begin
        ebn0_mant_a_f3 <= ebn0_norm_a[S1W-2-:MW];
        ebn0_mant_q_f3 <= ebn0_norm_q[QW-2-:MW];
        ebn0_exp_a_f3  <= ebn0_exp_a_f2;
        ebn0_exp_q_f3  <= ebn0_exp_q_f2;
      end
      if (ebn0_done_f3) begin
        ebn0_log_a_f4 <= {3'd0, ebn0_exp_a_f3, ebn0_frac_a};
        ebn0_log_q_f4 <= {2'd0, ebn0_exp_q_f3, ebn0_frac_q};
      end
    end
  end

  // ==========================================================================
  // Ratio in dB
  // ==========================================================================
  reg signed [LW-1:0] ebn0_raw_f5;
  reg ebn0_done_f5;
  reg signed [PRODW-1:0] ebn0_prod_f6;
  reg ebn0_done_f6;
  reg signed [DW-1:0] ebn0_db_f7;
  reg ebn0_done_f7;
  reg signed [15:0] ebn0_corr;

  wire signed [     LW-1:0] ebn0_raw = {ebn0_log_a_f4[LW-2:0], 1'b0} - ebn0_log_q_f4 -
                                       {3'd0, ebn0_k, 8'd0};
  wire signed [PRODW-1:0] ebn0_prod = ebn0_raw_f5 * $signed({1'b0, PCPM_QM_DB_PER_LOG2[14:0]});
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PRODW-1:0] ebn0_prod_round = ebn0_prod_f6 + DB_ROUND;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [DW-1:0] ebn0_db = ebn0_prod_round[PCPM_QM_DB_SHIFT+DW-1:PCPM_QM_DB_SHIFT];
  wire signed [       DW:0] ebn0_sum = {ebn0_db_f7[DW-1], ebn0_db_f7} +
                                       {{(DW + 1 - 16) {ebn0_corr[15]}}, ebn0_corr};
  wire ebn0_over = (ebn0_sum > $signed(21'sd32767));
  wire ebn0_under = (ebn0_sum < $signed(-21'sd32768));

  always @* begin
    case (reg_index_pair)
      PCPM_IDX_5_6:  ebn0_corr = PCPM_QM_CORR_5_6;
      PCPM_IDX_9_10: ebn0_corr = PCPM_QM_CORR_9_10;
      default:       ebn0_corr = PCPM_QM_CORR_4_5;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ebn0_raw_f5  <= {LW{1'b0}};
      ebn0_done_f5 <= 1'b0;
      ebn0_prod_f6 <= {PRODW{1'b0}};
      ebn0_done_f6 <= 1'b0;
      ebn0_db_f7   <= {DW{1'b0}};
      ebn0_done_f7 <= 1'b0;
    end else if (ebn0_cut) begin
      ebn0_done_f5 <= 1'b0;
      ebn0_done_f6 <= 1'b0;
      ebn0_done_f7 <= 1'b0;
    end else begin
      ebn0_done_f5 <= ebn0_done_f4;
      ebn0_done_f6 <= ebn0_done_f5;
      ebn0_done_f7 <= ebn0_done_f6;
      if (ebn0_done_f4) ebn0_raw_f5 <= ebn0_raw;
      if (ebn0_done_f5) ebn0_prod_f6 <= ebn0_prod;
      if (ebn0_done_f6) ebn0_db_f7 <= ebn0_db;
    end
  end

  // ==========================================================================
  // Output
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qm_ebn0       <= {EW{1'b0}};
      qm_ebn0_valid <= 1'b0;
      qm_ev_ebn0    <= 1'b0;
    end else begin
      qm_ev_ebn0 <= ebn0_done_f7 && !ebn0_cut;
      if (!ebn0_track) begin
        qm_ebn0_valid <= 1'b0;
      end else if (ebn0_done_f7 && !ebn0_cut) begin
        qm_ebn0_valid <= 1'b1;
      end
      if (ebn0_done_f7 && !ebn0_cut) begin
        if (ebn0_over) qm_ebn0 <= 16'h7FFF;
        else if (ebn0_under) qm_ebn0 <= 16'h8000;
        else qm_ebn0 <= ebn0_sum[EW-1:0];
      end
    end
  end

  wire ebn0_unused = &{1'b0, ssp_yon_re[1:0], ssp_yon_im[1:0], ebn0_window_len[CW], ebn0_log_a_f4[LW-1]};

endmodule

`default_nettype wire
