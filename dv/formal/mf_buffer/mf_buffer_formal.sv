// ============================================================================
// mf_buffer_formal.sv : input buffer bound and issue time, formal wrapper
// ============================================================================

module mf_buffer_formal (
    input logic        clk,
    input logic        rst_n,
    input logic [ 1:0] reg_index_pair,
    input logic        reg_commit_acq,
    input logic        sync_hyp_sel,
    input logic        nco_valid,
    input logic [15:0] nco_i,
    input logic [15:0] nco_q,
    input logic [ 1:0] nco_sym_phase,
    input logic        nco_parity,
    input logic        vit_tent_valid,
    input logic [ 7:0] vit_tent_sym_id,
    input logic [ 3:0] vit_tent_pair,
    input logic [ 3:0] vit_tent_phase,
    input logic        vit_tent_hyp,
    input logic        watch_pick
);

  // Input rate: a token every 5 clocks (4 samples per 20-clock symbol),
  // at most BURST tokens banked, and an idle clock between samples
  localparam int REFILL = 5;
  localparam int BURST = 4;
  localparam int ISSUE_BOUND = 14;
  localparam int FILL_BOUND = 4;

  logic        mf_valid;
  logic        mf_hyp;
  logic [ 1:0] mf_prev_sym;
  logic        mf_last;
  logic [ 7:0] mf_sym_id;
  logic [71:0] mf_corr_re;
  logic [71:0] mf_corr_im;
  logic        mf_dec_valid;
  logic [ 7:0] mf_dec_sym_id;
  logic [ 3:0] mf_dec_phase;
  logic [17:0] mf_dec_on_re;
  logic [17:0] mf_dec_on_im;
  logic [17:0] mf_dec_early_re;
  logic [17:0] mf_dec_early_im;
  logic [17:0] mf_dec_late_re;
  logic [17:0] mf_dec_late_im;
  logic        mf_ev_overrun;

  pcpm_mf dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_index_pair (reg_index_pair),
      .reg_commit_acq (reg_commit_acq),
      .sync_hyp_sel   (sync_hyp_sel),
      .nco_valid      (nco_valid),
      .nco_i          (nco_i),
      .nco_q          (nco_q),
      .nco_sym_phase  (nco_sym_phase),
      .nco_parity     (nco_parity),
      .nco_blank      (1'b0),
      .vit_tent_valid (vit_tent_valid),
      .vit_tent_sym_id(vit_tent_sym_id),
      .vit_tent_pair  (vit_tent_pair),
      .vit_tent_phase (vit_tent_phase),
      .vit_tent_hyp   (vit_tent_hyp),
      .mf_valid       (mf_valid),
      .mf_hyp         (mf_hyp),
      .mf_prev_sym    (mf_prev_sym),
      .mf_last        (mf_last),
      .mf_sym_id      (mf_sym_id),
      .mf_corr_re     (mf_corr_re),
      .mf_corr_im     (mf_corr_im),
      .mf_sym_blank   (),
      .mf_dec_valid   (mf_dec_valid),
      .mf_dec_sym_id  (mf_dec_sym_id),
      .mf_dec_phase   (mf_dec_phase),
      .mf_dec_on_re   (mf_dec_on_re),
      .mf_dec_on_im   (mf_dec_on_im),
      .mf_dec_early_re(mf_dec_early_re),
      .mf_dec_early_im(mf_dec_early_im),
      .mf_dec_late_re (mf_dec_late_re),
      .mf_dec_late_im (mf_dec_late_im),
      .mf_dec_blank   (),
      .mf_ev_overrun  (mf_ev_overrun)
  );

  // ==========================================================================
  // Reset and input rate
  // ==========================================================================
  logic       started = 1'b0;
  logic [2:0] tokens = 3'(BURST);
  logic [2:0] refill = 3'd0;
  logic       valid_past = 1'b0;
  wire        refill_now = (refill == 3'(REFILL - 1));

  always_ff @(posedge clk) begin
    started    <= 1'b1;
    valid_past <= nco_valid;
    refill     <= refill_now ? 3'd0 : refill + 3'd1;
    if (refill_now && !nco_valid && tokens != 3'(BURST)) tokens <= tokens + 3'd1;
    else if (!refill_now && nco_valid) tokens <= tokens - 3'd1;
  end

  always_comb begin
    assume (rst_n == started);
    if (nco_valid) assume (tokens != 3'd0 && !valid_past);
  end

  // ==========================================================================
  // One watched sample, from its push to its issue
  // ==========================================================================
  wire        push = dut.mf_fifo_push;
  wire        pop = dut.mf_fifo_pop;
  wire  [4:0] count = dut.mf_fifo_count;

  logic       watching = 1'b0;
  logic [4:0] ahead = 5'd0;
  logic [4:0] waited = 5'd0;

  always_ff @(posedge clk) begin
    if (!rst_n || reg_commit_acq) begin
      watching <= 1'b0;
    end else if (!watching) begin
      if (push && watch_pick) begin
        watching <= 1'b1;
        ahead    <= count - 5'(pop);
        waited   <= 5'd1;
      end
    end else begin
      if (pop) begin
        if (ahead == 5'd0) watching <= 1'b0;
        else ahead <= ahead - 5'd1;
      end
      if (waited != 5'd31) waited <= waited + 5'd1;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_comb begin
    if (started) begin
      assert (!mf_ev_overrun);
      assert (!(nco_valid && dut.mf_fifo_full));
      assert (count <= 5'(FILL_BOUND));
      // issued no later than ISSUE_BOUND clocks after it was presented
      if (watching)
        assert (waited < 5'(ISSUE_BOUND) || (pop && ahead == 5'd0 && waited == 5'(ISSUE_BOUND)));
    end
  end

endmodule
