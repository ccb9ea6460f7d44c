// ============================================================================
// pcpm_sync_freq.v : frequency average, drift check and loop history
// ============================================================================

`default_nettype none

module pcpm_sync_freq (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [31:0] nco_freq,
    input  wire [25:0] ctrl_tim_int,
    input  wire        ctrl_tick,
    input  wire        ctrl_fine_load,
    input  wire [31:0] ctrl_fine_word,
    input  wire        ctrl_avg_run,
    input  wire        ctrl_verify_start,
    input  wire        ctrl_enter_track,
    input  wire        ctrl_track_tick,
    input  wire        ctrl_change,
    output wire [31:0] freq_mean,
    output reg         freq_drift_ok,
    output reg         freq_drift_near,
    output reg  [25:0] freq_tim_oldest,
    output reg  [31:0] freq_word_oldest
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam integer HISTORY_W = 6;
  localparam integer AVG_SHIFT = 6;
  localparam integer AVG_W = 32 + AVG_SHIFT;
  localparam signed [32:0] DRIFT_LIMIT = 33'sd524288;
  localparam signed [32:0] DRIFT_GROSS = 33'sd2097152;

  // ==========================================================================
  // Frequency average for TRACK
  // ==========================================================================
  reg signed [AVG_W-1:0] freq_avg;
  wire signed [AVG_W-1:0] freq_scaled = {nco_freq, {AVG_SHIFT{1'b0}}};
  wire signed [  AVG_W:0] freq_diff = {freq_scaled[AVG_W-1], freq_scaled}
                                    - {freq_avg[AVG_W-1], freq_avg};
  wire signed [AVG_W-1:0] freq_step = {
    {(AVG_SHIFT - 1) {freq_diff[AVG_W]}}, freq_diff[AVG_W:AVG_SHIFT]
  };

  assign freq_mean = freq_avg[AVG_W-1:AVG_SHIFT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_avg <= {AVG_W{1'b0}};
    end else if (ctrl_fine_load) begin
      freq_avg <= {ctrl_fine_word, {AVG_SHIFT{1'b0}}};
    end else if (ctrl_avg_run && ctrl_tick) begin
      freq_avg <= freq_avg + freq_step;
    end
  end

  // ==========================================================================
  // Drift over a verify window
  // ==========================================================================
  // Both stages are registered, so the check sees the average two clocks
  // before the decision, which is that of the tick before the last
  reg         [31:0] freq_mark;
  reg signed  [32:0] freq_drift;

  wire signed [32:0] freq_limit = DRIFT_LIMIT;
  wire signed [32:0] freq_gross = DRIFT_GROSS;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_mark       <= 32'd0;
      freq_drift      <= 33'sd0;
      freq_drift_ok   <= 1'b1;
      freq_drift_near <= 1'b1;
    end else begin
      if (ctrl_verify_start) freq_mark <= freq_mean;
      freq_drift      <= $signed({freq_mean[31], freq_mean}) - $signed({freq_mark[31], freq_mark});
      freq_drift_ok   <= (freq_drift <= freq_limit) & (freq_drift >= -freq_limit);
      freq_drift_near <= (freq_drift <= freq_gross) & (freq_drift >= -freq_gross);
    end
  end

  // ==========================================================================
  // Loop history for LOST
  // ==========================================================================
  // Five copies 64 ticks apart, so the oldest predates a loss that the loss
  // statistic flags up to 256 symbols into a dropout. A copy taken in the
  // dropout would carry a timing integrator walked on noise.
  reg  [HISTORY_W-1:0] freq_hist_count;
  reg  [         25:0] freq_tim_hist0;
  reg  [         25:0] freq_tim_hist1;
  reg  [         25:0] freq_tim_hist2;
  reg  [         25:0] freq_tim_hist3;
  reg  [         31:0] freq_word_hist0;
  reg  [         31:0] freq_word_hist1;
  reg  [         31:0] freq_word_hist2;
  reg  [         31:0] freq_word_hist3;

  wire                 freq_hist_shift = ~ctrl_change & ctrl_track_tick & (&freq_hist_count);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_hist_count  <= {HISTORY_W{1'b0}};
      freq_tim_hist0   <= 26'd0;
      freq_tim_hist1   <= 26'd0;
      freq_tim_hist2   <= 26'd0;
      freq_tim_hist3   <= 26'd0;
      freq_tim_oldest  <= 26'd0;
      freq_word_hist0  <= 32'd0;
      freq_word_hist1  <= 32'd0;
      freq_word_hist2  <= 32'd0;
      freq_word_hist3  <= 32'd0;
      freq_word_oldest <= 32'd0;
    end else if (ctrl_enter_track) begin
      freq_hist_count  <= {HISTORY_W{1'b0}};
      freq_tim_hist0   <= ctrl_tim_int;
      freq_tim_hist1   <= ctrl_tim_int;
      freq_tim_hist2   <= ctrl_tim_int;
      freq_tim_hist3   <= ctrl_tim_int;
      freq_tim_oldest  <= ctrl_tim_int;
      freq_word_hist0  <= freq_mean;
      freq_word_hist1  <= freq_mean;
      freq_word_hist2  <= freq_mean;
      freq_word_hist3  <= freq_mean;
      freq_word_oldest <= freq_mean;
    end else if (ctrl_track_tick) begin
      freq_hist_count <= freq_hist_count + 1'b1;
      if (freq_hist_shift) begin
        freq_tim_hist0   <= ctrl_tim_int;
        freq_tim_hist1   <= freq_tim_hist0;
        freq_tim_hist2   <= freq_tim_hist1;
        freq_tim_hist3   <= freq_tim_hist2;
        freq_tim_oldest  <= freq_tim_hist3;
        freq_word_hist0  <= nco_freq;
        freq_word_hist1  <= freq_word_hist0;
        freq_word_hist2  <= freq_word_hist1;
        freq_word_hist3  <= freq_word_hist2;
        freq_word_oldest <= freq_word_hist3;
      end
    end
  end

endmodule

`default_nettype wire
