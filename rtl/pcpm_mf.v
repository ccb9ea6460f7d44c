// ============================================================================
// pcpm_mf.v : matched filter banks and decided-pair correlations
// ============================================================================

`default_nettype none

module pcpm_mf (
    input wire clk,
    input wire rst_n,

    input wire [1:0] reg_index_pair,
    input wire       reg_commit_acq,

    input wire sync_hyp_sel,

    input wire        nco_valid,
    input wire [15:0] nco_i,
    input wire [15:0] nco_q,
    input wire [ 1:0] nco_sym_phase,
    input wire        nco_parity,
    input wire        nco_blank,

    input wire       vit_tent_valid,
    input wire [7:0] vit_tent_sym_id,
    input wire [3:0] vit_tent_pair,
    input wire [3:0] vit_tent_phase,
    input wire       vit_tent_hyp,

    output reg        mf_valid,
    output reg        mf_hyp,
    output reg [ 1:0] mf_prev_sym,
    output reg        mf_last,
    output reg [ 7:0] mf_sym_id,
    output reg [71:0] mf_corr_re,
    output reg [71:0] mf_corr_im,
    output reg        mf_sym_blank,

    output wire        mf_dec_valid,
    output wire [ 7:0] mf_dec_sym_id,
    output wire [ 3:0] mf_dec_phase,
    output wire [ 3:0] mf_dec_pair,
    output wire [17:0] mf_dec_on_re,
    output wire [17:0] mf_dec_on_im,
    output wire [17:0] mf_dec_early_re,
    output wire [17:0] mf_dec_early_im,
    output wire [17:0] mf_dec_late_re,
    output wire [17:0] mf_dec_late_im,
    output wire        mf_dec_blank,

    output reg mf_ev_overrun
);

  `include "pcpm_defs.vh"

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam integer NUM_LANES = 8;
  localparam integer COEF_W = 12;
  localparam integer CPROD_W = PCPM_SMP_W + COEF_W + 1;
  localparam integer ACC_W = CPROD_W + 2;
  localparam integer ROUND_SHIFT = 11;
  localparam integer SHIFT_W = ACC_W - ROUND_SHIFT;
  localparam integer SIDX_W = 8;
  localparam integer FIFO_AW = 4;
  localparam integer FIFO_DEPTH = 1 << FIFO_AW;
  localparam integer FIFO_W = SIDX_W + 4 + 2 * PCPM_SMP_W;
  localparam integer SLOT_AW = 4;
  localparam integer NUM_SLOTS = 1 << SLOT_AW;
  localparam integer GROUP_W = 4 * PCPM_CORR_W;
  localparam integer LANES_W = NUM_LANES * PCPM_CORR_W;
  localparam integer CTX_W = PCPM_SYMID_W + PCPM_PHASE_W + 2 * PCPM_SYM_W;

  localparam [1:0] LAST_PHASE = 2'd3;
  localparam [1:0] LAST_CLOCK = 2'd3;
  localparam [2:0] LAST_BEAT = 3'd7;
  localparam signed [ACC_W-1:0] ROUND_BIAS = 1 <<< (ROUND_SHIFT - 1);
  localparam signed [SHIFT_W-1:0] SAT_POS = (1 <<< (PCPM_CORR_W - 1)) - 1;
  localparam signed [SHIFT_W-1:0] SAT_NEG = -((1 <<< (PCPM_CORR_W - 1)) - 1);

  // ==========================================================================
  // Input sample index
  // ==========================================================================
  reg [SIDX_W-1:0] mf_sidx_in;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_sidx_in <= {SIDX_W{1'b0}};
    end else if (reg_commit_acq) begin
      mf_sidx_in <= {SIDX_W{1'b0}};
    end else if (nco_valid) begin
      mf_sidx_in <= mf_sidx_in + 1'b1;
    end
  end

  // ==========================================================================
  // Elastic input buffer
  // ==========================================================================
  reg  [FIFO_W-1:0] mf_fifo_mem   [0:FIFO_DEPTH-1];
  reg  [ FIFO_AW:0] mf_fifo_wr;
  reg  [ FIFO_AW:0] mf_fifo_rd;
  wire [ FIFO_AW:0] mf_fifo_count;
  wire              mf_fifo_full;
  wire              mf_fifo_empty;
  wire              mf_fifo_push;
  wire              mf_fifo_pop;
  wire [FIFO_W-1:0] mf_fifo_head;

  assign mf_fifo_count = mf_fifo_wr - mf_fifo_rd;
  assign mf_fifo_full  = (mf_fifo_count == FIFO_DEPTH[FIFO_AW:0]);
  assign mf_fifo_empty = (mf_fifo_count == {(FIFO_AW + 1) {1'b0}});
  assign mf_fifo_push  = nco_valid && !mf_fifo_full && !reg_commit_acq;
  assign mf_fifo_head  = mf_fifo_mem[mf_fifo_rd[FIFO_AW-1:0]];

  always @(posedge clk) begin
    if (mf_fifo_push) begin
      mf_fifo_mem[mf_fifo_wr[FIFO_AW-1:0]] <= {
        mf_sidx_in, nco_blank, nco_parity, nco_sym_phase, nco_i, nco_q
      };
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_fifo_wr <= {(FIFO_AW + 1) {1'b0}};
      mf_fifo_rd <= {(FIFO_AW + 1) {1'b0}};
    end else if (reg_commit_acq) begin
      mf_fifo_wr <= {(FIFO_AW + 1) {1'b0}};
      mf_fifo_rd <= {(FIFO_AW + 1) {1'b0}};
    end else begin
      if (mf_fifo_push) mf_fifo_wr <= mf_fifo_wr + 1'b1;
      if (mf_fifo_pop) mf_fifo_rd <= mf_fifo_rd + 1'b1;
    end
  end

  // ==========================================================================
  // Sample issue and symbol framing
  // ==========================================================================
  wire [      SIDX_W-1:0] mf_head_sidx;
  wire                    mf_head_blank;
  wire                    mf_head_parity;
  wire [             1:0] mf_head_phase;
  wire [  PCPM_SMP_W-1:0] mf_head_i;
  wire [  PCPM_SMP_W-1:0] mf_head_q;
  wire                    mf_head_in_seq;
  wire                    mf_head_complete;

  reg                     mf_busy_s0;
  reg  [             1:0] mf_clock_s0;
  reg                     mf_first_s0;
  reg                     mf_final_s0;
  reg  [             1:0] mf_phase_s0;
  reg  [  PCPM_SMP_W-1:0] mf_i_s0;
  reg  [  PCPM_SMP_W-1:0] mf_q_s0;

  reg                     mf_sym_ok;
  reg  [             1:0] mf_sym_next;
  reg                     mf_sym_parity;
  reg  [      SIDX_W-1:0] mf_sym_base;
  reg  [PCPM_SYMID_W-1:0] mf_sym_count;
  reg  [PCPM_SYMID_W-1:0] mf_fin_id;
  reg                     mf_fin_parity;
  reg  [      SIDX_W-1:0] mf_fin_base;
  reg  [PCPM_SYMID_W-1:0] mf_out_id;
  reg                     mf_sym_mark;
  reg                     mf_fin_blank;
  reg                     mf_out_blank;

  assign {mf_head_sidx, mf_head_blank, mf_head_parity, mf_head_phase, mf_head_i, mf_head_q} =
      mf_fifo_head;

  assign mf_fifo_pop      = !mf_fifo_empty && (!mf_busy_s0 || (mf_clock_s0 == LAST_CLOCK))
                            && !reg_commit_acq;
  // The trellis takes a symbol's parity from bit 0 of its tag, so a number
  // is skipped when a dropped symbol has put the count out of step
  wire [PCPM_SYMID_W-1:0] mf_id_aligned;

  assign mf_id_aligned = (mf_sym_count[0] == mf_sym_parity) ? mf_sym_count : mf_sym_count + 1'b1;

  assign mf_head_in_seq = (mf_head_phase == 2'd0) || (mf_sym_ok && (mf_head_phase == mf_sym_next));
  assign mf_head_complete = mf_head_in_seq && (mf_head_phase == LAST_PHASE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_busy_s0    <= 1'b0;
      mf_clock_s0   <= 2'd0;
      mf_first_s0   <= 1'b0;
      mf_final_s0   <= 1'b0;
      mf_sym_ok     <= 1'b0;
      mf_sym_next   <= 2'd0;
      mf_sym_parity <= 1'b0;
      mf_sym_base   <= {SIDX_W{1'b0}};
      mf_sym_count  <= {PCPM_SYMID_W{1'b0}};
      mf_fin_id     <= {PCPM_SYMID_W{1'b0}};
      mf_fin_parity <= 1'b0;
      mf_fin_base   <= {SIDX_W{1'b0}};
      mf_sym_mark   <= 1'b0;
      mf_fin_blank  <= 1'b0;
    end else if (reg_commit_acq) begin
      mf_busy_s0   <= 1'b0;
      mf_clock_s0  <= 2'd0;
      mf_first_s0  <= 1'b0;
      mf_final_s0  <= 1'b0;
      mf_sym_ok    <= 1'b0;
      mf_sym_count <= mf_out_id + 1'b1;
    end else if (mf_fifo_pop) begin
      mf_busy_s0  <= 1'b1;
      mf_clock_s0 <= 2'd0;
      mf_first_s0 <= (mf_head_phase == 2'd0);
      mf_final_s0 <= mf_head_complete;
      mf_sym_ok   <= mf_head_in_seq;
      mf_sym_next <= mf_head_phase + 1'b1;
      mf_sym_mark <= ((mf_head_phase == 2'd0) ? 1'b0 : mf_sym_mark) | mf_head_blank;
      if (mf_head_phase == 2'd0) begin
        mf_sym_parity <= mf_head_parity;
        mf_sym_base   <= mf_head_sidx;
      end
      if (mf_head_complete) begin
        mf_sym_count  <= mf_id_aligned + 1'b1;
        mf_fin_id     <= mf_id_aligned;
        mf_fin_parity <= mf_sym_parity;
        mf_fin_base   <= mf_sym_base;
        mf_fin_blank  <= mf_sym_mark | mf_head_blank;
      end
    end else if (mf_busy_s0) begin
      mf_busy_s0  <= (mf_clock_s0 != LAST_CLOCK);
      mf_clock_s0 <= mf_clock_s0 + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (mf_fifo_pop) begin
      mf_phase_s0 <= mf_head_phase;
      mf_i_s0     <= mf_head_i;
      mf_q_s0     <= mf_head_q;
    end
  end

  // ==========================================================================
  // Control pipeline
  // ==========================================================================
  reg       mf_valid_s1;
  reg       mf_valid_s2;
  reg       mf_valid_s3;
  reg       mf_valid_s4;
  reg       mf_valid_s5;
  reg [1:0] mf_clock_s1;
  reg [1:0] mf_clock_s2;
  reg [1:0] mf_clock_s3;
  reg [1:0] mf_clock_s4;
  reg [1:0] mf_clock_s5;
  reg       mf_first_s1;
  reg       mf_first_s2;
  reg       mf_first_s3;
  reg       mf_final_s1;
  reg       mf_final_s2;
  reg       mf_final_s3;
  reg       mf_final_s4;
  reg       mf_final_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_valid_s1 <= 1'b0;
      mf_valid_s2 <= 1'b0;
      mf_valid_s3 <= 1'b0;
      mf_valid_s4 <= 1'b0;
      mf_valid_s5 <= 1'b0;
      mf_clock_s1 <= 2'd0;
      mf_clock_s2 <= 2'd0;
      mf_clock_s3 <= 2'd0;
      mf_clock_s4 <= 2'd0;
      mf_clock_s5 <= 2'd0;
      mf_first_s1 <= 1'b0;
      mf_first_s2 <= 1'b0;
      mf_first_s3 <= 1'b0;
      mf_final_s1 <= 1'b0;
      mf_final_s2 <= 1'b0;
      mf_final_s3 <= 1'b0;
      mf_final_s4 <= 1'b0;
      mf_final_s5 <= 1'b0;
    end else begin
      mf_valid_s1 <= mf_busy_s0 && !reg_commit_acq;
      mf_valid_s2 <= mf_valid_s1 && !reg_commit_acq;
      mf_valid_s3 <= mf_valid_s2 && !reg_commit_acq;
      mf_valid_s4 <= mf_valid_s3 && !reg_commit_acq;
      mf_valid_s5 <= mf_valid_s4 && !reg_commit_acq;
      mf_clock_s1 <= mf_clock_s0;
      mf_clock_s2 <= mf_clock_s1;
      mf_clock_s3 <= mf_clock_s2;
      mf_clock_s4 <= mf_clock_s3;
      mf_clock_s5 <= mf_clock_s4;
      mf_first_s1 <= mf_first_s0;
      mf_first_s2 <= mf_first_s1;
      mf_first_s3 <= mf_first_s2;
      mf_final_s1 <= mf_final_s0 && mf_busy_s0;
      mf_final_s2 <= mf_final_s1;
      mf_final_s3 <= mf_final_s2;
      mf_final_s4 <= mf_final_s3 && mf_valid_s3;
      mf_final_s5 <= mf_final_s4 && mf_valid_s4;
    end
  end

  // ==========================================================================
  // Correlator lanes
  // ==========================================================================
  // Lane j at issue clock c serves correlator {bank, prev, cur} = {c, j}, so
  // one issue clock finishes two whole (bank, prev) groups.
  reg  [PCPM_SMP_W-1:0] mf_i_s1;
  reg  [PCPM_SMP_W-1:0] mf_q_s1;
  wire [   LANES_W-1:0] mf_sat_re_s5;
  wire [   LANES_W-1:0] mf_sat_im_s5;

  always @(posedge clk) begin
    mf_i_s1 <= mf_i_s0;
    mf_q_s1 <= mf_q_s0;
  end

  genvar lane;
  generate
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_lane
      localparam [2:0] LANE_ID = lane;

      wire        [ COEF_W-1:0] rom_re;
      wire        [ COEF_W-1:0] rom_im;
      reg         [ COEF_W-1:0] coef_re_s1;
      reg         [ COEF_W-1:0] coef_im_s1;
      wire signed [CPROD_W-1:0] prod_re_s4;
      wire signed [CPROD_W-1:0] prod_im_s4;
      reg signed  [  ACC_W-1:0] acc_re      [0:3];
      reg signed  [  ACC_W-1:0] acc_im      [0:3];
      reg signed  [  ACC_W-1:0] base_re_s4;
      reg signed  [  ACC_W-1:0] base_im_s4;
      wire signed [  ACC_W-1:0] sum_re_s4;
      wire signed [  ACC_W-1:0] sum_im_s4;
      reg signed  [SHIFT_W-1:0] round_re_s5;
      reg signed  [SHIFT_W-1:0] round_im_s5;

      // Reference lookup
      pcpm_mf_rom u_rom (
          .rom_set  (reg_index_pair),
          .rom_bank (mf_clock_s0[1]),
          .rom_pair ({mf_clock_s0[0], LANE_ID}),
          .rom_phase(mf_phase_s0),
          .rom_re   (rom_re),
          .rom_im   (rom_im)
      );

      always @(posedge clk) begin
        coef_re_s1 <= rom_re;
        coef_im_s1 <= rom_im;
      end

      // Products
      pcpm_mf_cmul u_cmul (
          .clk            (clk),
          .cmul_i_s1      (mf_i_s1),
          .cmul_q_s1      (mf_q_s1),
          .cmul_coef_re_s1(coef_re_s1),
          .cmul_coef_im_s1(coef_im_s1),
          .cmul_re_s4     (prod_re_s4),
          .cmul_im_s4     (prod_im_s4)
      );

      // Integrate and dump. Every sample takes four issue clocks in order,
      // so the line of four holds issue clock c of the last sample at its
      // end when clock c of the next sample arrives. The rounding bias is
      // the starting value, so the rounded sum is a bit field. The base is
      // picked one clock ahead, from the line as it will be, so that the
      // add stage holds no multiplexer.
      assign sum_re_s4 = base_re_s4 + {{(ACC_W - CPROD_W) {prod_re_s4[CPROD_W-1]}}, prod_re_s4};
      assign sum_im_s4 = base_im_s4 + {{(ACC_W - CPROD_W) {prod_im_s4[CPROD_W-1]}}, prod_im_s4};

      always @(posedge clk) begin
        base_re_s4 <= mf_first_s3 ? ROUND_BIAS : (mf_valid_s4 ? acc_re[2] : acc_re[3]);
        base_im_s4 <= mf_first_s3 ? ROUND_BIAS : (mf_valid_s4 ? acc_im[2] : acc_im[3]);
        if (mf_valid_s4) begin
          acc_re[0] <= sum_re_s4;
          acc_re[1] <= acc_re[0];
          acc_re[2] <= acc_re[1];
          acc_re[3] <= acc_re[2];
          acc_im[0] <= sum_im_s4;
          acc_im[1] <= acc_im[0];
          acc_im[2] <= acc_im[1];
          acc_im[3] <= acc_im[2];
        end
        round_re_s5 <= sum_re_s4[ACC_W-1:ROUND_SHIFT];
        round_im_s5 <= sum_im_s4[ACC_W-1:ROUND_SHIFT];
      end

      // Saturate
      assign mf_sat_re_s5[lane*PCPM_CORR_W+:PCPM_CORR_W] =
          (round_re_s5 > SAT_POS) ? SAT_POS[PCPM_CORR_W-1:0] :
          (round_re_s5 < SAT_NEG) ? SAT_NEG[PCPM_CORR_W-1:0] : round_re_s5[PCPM_CORR_W-1:0];
      assign mf_sat_im_s5[lane*PCPM_CORR_W+:PCPM_CORR_W] =
          (round_im_s5 > SAT_POS) ? SAT_POS[PCPM_CORR_W-1:0] :
          (round_im_s5 < SAT_NEG) ? SAT_NEG[PCPM_CORR_W-1:0] : round_im_s5[PCPM_CORR_W-1:0];
    end
  endgenerate

  // ==========================================================================
  // Output buffer and symbol table
  // ==========================================================================
  // Entry c of the buffer holds the two (bank, prev) groups of issue clock c
  // of the last symbol. The next symbol writes it 5 clocks or more after
  // the last beat has read it.
  reg  [     LANES_W-1:0] mf_buf_re      [          0:3];
  reg  [     LANES_W-1:0] mf_buf_im      [          0:3];
  reg  [   NUM_SLOTS-1:0] mf_slot_valid;
  reg  [PCPM_SYMID_W-1:0] mf_slot_id     [0:NUM_SLOTS-1];
  reg  [   NUM_SLOTS-1:0] mf_slot_parity;
  reg  [      SIDX_W-1:0] mf_slot_base   [0:NUM_SLOTS-1];
  wire [     SLOT_AW-1:0] mf_fin_slot;
  wire                    mf_buf_write;
  wire                    mf_sym_done;

  assign mf_fin_slot  = mf_fin_id[SLOT_AW-1:0];
  assign mf_buf_write = mf_valid_s5 && mf_final_s5;
  assign mf_sym_done  = mf_buf_write && (mf_clock_s5 == LAST_CLOCK);

  always @(posedge clk) begin
    if (mf_buf_write) begin
      mf_buf_re[mf_clock_s5] <= mf_sat_re_s5;
      mf_buf_im[mf_clock_s5] <= mf_sat_im_s5;
    end
    if (mf_sym_done) begin
      mf_slot_id[mf_fin_slot]   <= mf_fin_id;
      mf_slot_base[mf_fin_slot] <= mf_fin_base;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_slot_valid  <= {NUM_SLOTS{1'b0}};
      mf_slot_parity <= {NUM_SLOTS{1'b0}};
    end else if (reg_commit_acq) begin
      mf_slot_valid <= {NUM_SLOTS{1'b0}};
    end else if (mf_sym_done) begin
      mf_slot_valid[mf_fin_slot]  <= 1'b1;
      mf_slot_parity[mf_fin_slot] <= mf_fin_parity;
    end
  end

  // ==========================================================================
  // Symbol output
  // ==========================================================================
  reg                mf_out_busy;
  reg  [        2:0] mf_out_beat;
  reg                mf_out_first;
  reg                mf_out_parity;
  wire               mf_out_hyp;
  wire [        1:0] mf_out_entry;
  wire [LANES_W-1:0] mf_out_re;
  wire [LANES_W-1:0] mf_out_im;

  assign mf_out_hyp   = mf_out_first ^ mf_out_beat[2];
  assign mf_out_entry = {mf_out_parity ^ mf_out_hyp, mf_out_beat[1]};
  assign mf_out_re    = mf_buf_re[mf_out_entry];
  assign mf_out_im    = mf_buf_im[mf_out_entry];

  // A symbol already handed to the output is sent whole even across a
  // commit, because the branch-metric unit frames its input on mf_last.
  // Numbering goes on after its tag so that no later symbol repeats it.
  // mf_out_id resets to all ones, so a commit before any symbol gives 0.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_out_busy   <= 1'b0;
      mf_out_beat   <= 3'd0;
      mf_out_first  <= 1'b0;
      mf_out_parity <= 1'b0;
      mf_out_id     <= {PCPM_SYMID_W{1'b1}};
      mf_out_blank  <= 1'b0;
    end else if (mf_sym_done && !reg_commit_acq) begin
      mf_out_busy   <= 1'b1;
      mf_out_beat   <= 3'd0;
      mf_out_first  <= sync_hyp_sel;
      mf_out_parity <= mf_fin_parity;
      mf_out_id     <= mf_fin_id;
      mf_out_blank  <= mf_fin_blank;
    end else if (mf_out_busy) begin
      mf_out_busy <= (mf_out_beat != LAST_BEAT);
      mf_out_beat <= mf_out_beat + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_valid     <= 1'b0;
      mf_hyp       <= 1'b0;
      mf_prev_sym  <= 2'd0;
      mf_last      <= 1'b0;
      mf_sym_id    <= {PCPM_SYMID_W{1'b0}};
      mf_corr_re   <= {GROUP_W{1'b0}};
      mf_corr_im   <= {GROUP_W{1'b0}};
      mf_sym_blank <= 1'b0;
    end else begin
      mf_valid <= mf_out_busy;
      mf_sym_blank <= mf_out_busy && mf_out_blank;
      mf_last <= mf_out_busy && (mf_out_beat == LAST_BEAT);
      if (mf_out_busy) begin
        mf_hyp      <= mf_out_hyp;
        mf_prev_sym <= mf_out_beat[1:0];
        mf_sym_id   <= mf_out_id;
        mf_corr_re  <= mf_out_beat[0] ? mf_out_re[GROUP_W+:GROUP_W] : mf_out_re[0+:GROUP_W];
        mf_corr_im  <= mf_out_beat[0] ? mf_out_im[GROUP_W+:GROUP_W] : mf_out_im[0+:GROUP_W];
      end
    end
  end

  // ==========================================================================
  // Tentative decision requests
  // ==========================================================================
  // A request is looked up in the clock it arrives. It starts the
  // early-late path at once when that is idle and nothing waits, and waits
  // otherwise. A request whose symbol has left the table (or was flushed)
  // is dropped here, and the checker flags the overwritten case. A request
  // in a commit clock is dropped too, because its lookup still sees the
  // table and the history that the commit clears at the end of the clock.
  wire [SLOT_AW-1:0] mf_tent_slot;
  wire               mf_tent_hit;
  wire [  CTX_W-1:0] mf_tent_ctx;
  wire               mf_tent_take;

  reg                mf_wait_valid;
  reg  [ SIDX_W-1:0] mf_wait_base;
  reg                mf_wait_bank;
  reg  [        3:0] mf_wait_pair;
  reg  [  CTX_W-1:0] mf_wait_ctx;
  wire               mf_wait_start;
  wire               mf_wait_load;

  wire               mf_el_busy;
  wire               mf_el_start;
  wire [ SIDX_W-1:0] mf_el_base;
  wire               mf_el_bank;
  wire [        3:0] mf_el_pair;
  wire [  CTX_W-1:0] mf_el_ctx;

  assign mf_tent_slot = vit_tent_sym_id[SLOT_AW-1:0];
  assign mf_tent_hit = mf_slot_valid[mf_tent_slot] && (mf_slot_id[mf_tent_slot] == vit_tent_sym_id);
  assign mf_tent_ctx = {vit_tent_sym_id, vit_tent_phase, vit_tent_pair};
  assign mf_tent_take = vit_tent_valid && mf_tent_hit && !reg_commit_acq;
  assign mf_wait_start = mf_wait_valid && !mf_el_busy;

  // A request waits while the path is busy, or takes the place of a waiting
  // one that starts in the same clock
  assign mf_wait_load = mf_tent_take && (mf_wait_valid ? mf_wait_start : mf_el_busy);

  assign mf_el_start = mf_wait_start || (mf_tent_take && !mf_wait_valid && !mf_el_busy);
  assign mf_el_base = mf_wait_valid ? mf_wait_base : mf_slot_base[mf_tent_slot];
  assign mf_el_bank = mf_wait_valid ? mf_wait_bank : mf_slot_parity[mf_tent_slot] ^ vit_tent_hyp;
  assign mf_el_pair = mf_wait_valid ? mf_wait_pair : vit_tent_pair;
  assign mf_el_ctx = mf_wait_valid ? mf_wait_ctx : mf_tent_ctx;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_wait_valid <= 1'b0;
    end else if (reg_commit_acq) begin
      mf_wait_valid <= 1'b0;
    end else if (mf_wait_load) begin
      mf_wait_valid <= 1'b1;
    end else if (mf_wait_start) begin
      mf_wait_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (mf_wait_load) begin
      mf_wait_base <= mf_slot_base[mf_tent_slot];
      mf_wait_bank <= mf_slot_parity[mf_tent_slot] ^ vit_tent_hyp;
      mf_wait_pair <= vit_tent_pair;
      mf_wait_ctx  <= mf_tent_ctx;
    end
  end

  // ==========================================================================
  // Ninth multiplier
  // ==========================================================================
  wire [CTX_W-1:0] mf_el_ctx_out;

  pcpm_mf_el #(
      .CTX_W(CTX_W)
  ) u_el (
      .clk         (clk),
      .rst_n       (rst_n),
      .el_set      (reg_index_pair),
      .el_flush    (reg_commit_acq),
      .el_smp_valid(nco_valid),
      .el_smp_index(mf_sidx_in),
      .el_smp_i    (nco_i),
      .el_smp_q    (nco_q),
      .el_smp_blank(nco_blank),
      .el_start    (mf_el_start),
      .el_base     (mf_el_base),
      .el_bank     (mf_el_bank),
      .el_pair     (mf_el_pair),
      .el_ctx      (mf_el_ctx),
      .el_busy     (mf_el_busy),
      .el_valid    (mf_dec_valid),
      .el_ctx_out  (mf_el_ctx_out),
      .el_on_re    (mf_dec_on_re),
      .el_on_im    (mf_dec_on_im),
      .el_early_re (mf_dec_early_re),
      .el_early_im (mf_dec_early_im),
      .el_late_re  (mf_dec_late_re),
      .el_late_im  (mf_dec_late_im),
      .el_blank    (mf_dec_blank)
  );

  assign {mf_dec_sym_id, mf_dec_phase, mf_dec_pair} = mf_el_ctx_out;

  // ==========================================================================
  // Overrun event
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_ev_overrun <= 1'b0;
    end else begin
      mf_ev_overrun <= nco_valid && mf_fifo_full && !reg_commit_acq;
    end
  end

endmodule

`default_nettype wire
