// ============================================================================
// pcpm_sync_stat.v : verify window sums and loss statistic
// ============================================================================

`default_nettype none

module pcpm_sync_stat (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [17:0] amp_verify_peak,
    input  wire [17:0] amp_verify_res,
    input  wire        reg_hold_enable,
    input  wire [ 3:0] amp_hold_level,
    input  wire        amp_quiet,
    input  wire        srch_inc_valid,
    input  wire        srch_inc_mark,
    input  wire [19:0] srch_peak_inc,
    input  wire [19:0] srch_res_inc,
    input  wire        ctrl_tick,
    input  wire        ctrl_track,
    input  wire        ctrl_verify_start,
    input  wire [15:0] ctrl_dwell,
    input  wire [15:0] ctrl_count,
    output wire        stat_window_ok,
    output wire        stat_loss
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam integer SUM_W = 38;
  localparam integer INC_W = 23;
  localparam integer PART_W = 32;
  localparam integer SPAN_W = 35;
  localparam integer TAIL_W = 31;
  localparam [4:0] PART_LAST_TICK = 5'd31;
  localparam integer LONG_W = 37;
  localparam integer LATE_PARTS = 10;
  localparam [4:0] SPAN_PARTS = 5'd6;
  localparam [4:0] LONG_PARTS = 5'd16;
  localparam [6:0] GUARD_LEN = 7'd32;
  localparam [9:0] GUARD_SPACE = 10'd512;

  // ==========================================================================
  // Window increments
  // ==========================================================================
  reg                     stat_inc_valid_s0;
  reg signed  [     20:0] stat_peak_inc_s0;
  reg signed  [     20:0] stat_res_inc_s0;
  reg signed  [SUM_W-1:0] stat_peak_sum;
  reg signed  [SUM_W-1:0] stat_res_sum;

  wire signed [     20:0] stat_peak_ext = {srch_peak_inc[19], srch_peak_inc};
  wire signed [     20:0] stat_res_ext = {srch_res_inc[19], srch_res_inc};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_inc_valid_s0 <= 1'b0;
      stat_peak_inc_s0  <= 21'sd0;
      stat_res_inc_s0   <= 21'sd0;
    end else begin
      stat_inc_valid_s0 <= srch_inc_valid;
      if (srch_inc_valid) begin
        stat_peak_inc_s0 <= stat_peak_ext - $signed({3'd0, amp_verify_peak});
        stat_res_inc_s0  <= stat_res_ext - $signed({3'd0, amp_verify_res});
      end
    end
  end

  // Each increment less its threshold is summed, so a sum of zero or more is
  // a window mean at or above the threshold
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_peak_sum <= {SUM_W{1'b0}};
      stat_res_sum  <= {SUM_W{1'b0}};
    end else if (ctrl_verify_start) begin
      stat_peak_sum <= {SUM_W{1'b0}};
      stat_res_sum  <= {SUM_W{1'b0}};
    end else if (stat_inc_valid_s0) begin
      stat_peak_sum <= stat_peak_sum + {{(SUM_W - 21) {stat_peak_inc_s0[20]}}, stat_peak_inc_s0};
      stat_res_sum  <= stat_res_sum + {{(SUM_W - 21) {stat_res_inc_s0[20]}}, stat_res_inc_s0};
    end
  end

  // ==========================================================================
  // Level and clip
  // ==========================================================================
  // P', Q' and k' are all taken two clocks ahead of the increment
  reg [18:0] stat_both;
  reg [3:0] stat_level_k;
  reg [18:0] stat_level;
  reg [20:0] stat_clip;
  reg signed [INC_W-1:0] stat_clip_high;
  reg signed [INC_W-1:0] stat_clip_low;

  // The four fraction bits of the level are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire [22:0] stat_level_scaled = {4'd0, stat_both} * {19'd0, stat_level_k};
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [INC_W-1:0] stat_level_ext = $signed({4'd0, stat_level});
  wire signed [INC_W-1:0] stat_clip_ext = $signed({2'd0, stat_clip});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_both      <= 19'd0;
      stat_level_k   <= 4'd0;
      stat_level     <= 19'd0;
      stat_clip      <= 21'd0;
      stat_clip_high <= {INC_W{1'b0}};
      stat_clip_low  <= {INC_W{1'b0}};
    end else begin
      stat_both      <= {1'b0, amp_verify_peak} + {1'b0, amp_verify_res};
      stat_level_k   <= amp_hold_level;
      stat_level     <= stat_level_scaled[22:4];
      stat_clip      <= {stat_both, 2'b00};
      stat_clip_high <= stat_clip_ext - stat_level_ext;
      stat_clip_low  <= {INC_W{1'b0}} - stat_clip_ext - stat_level_ext;
    end
  end

  // ==========================================================================
  // Loss increment
  // ==========================================================================
  // The sum of both increments is clipped to four times P + Q before the
  // level is taken off. Both compares and the difference run side by side
  // from the raw increments, and the choice is made with the sum it feeds.
  reg signed [INC_W-1:0] stat_inc_s0;
  reg stat_over_s0;
  reg stat_under_s0;

  wire signed [INC_W-1:0] stat_both_inc = {{2{stat_peak_ext[20]}}, stat_peak_ext}
                                        + {{2{stat_res_ext[20]}}, stat_res_ext};
  wire signed [INC_W-1:0] stat_above = stat_both_inc - stat_clip_ext;
  wire signed [INC_W-1:0] stat_below = stat_both_inc + stat_clip_ext;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_inc_s0   <= {INC_W{1'b0}};
      stat_over_s0  <= 1'b0;
      stat_under_s0 <= 1'b0;
    end else if (srch_inc_valid) begin
      stat_inc_s0   <= stat_both_inc - stat_level_ext;
      stat_over_s0  <= ~stat_above[INC_W-1];
      stat_under_s0 <= stat_below[INC_W-1];
    end
  end

  wire signed [INC_W-1:0] stat_inc = stat_over_s0 ? stat_clip_high
                                   : stat_under_s0 ? stat_clip_low : stat_inc_s0;
  wire signed [INC_W-1:0] stat_first = stat_inc_valid_s0 ? stat_inc : {INC_W{1'b0}};

  // ==========================================================================
  // Settling guard after a blank run
  // ==========================================================================
  // The verify trellises lose their phase over blanked symbols, so for a
  // while after a run their increments say little about the lock. A guarded
  // increment of the hold parts is floored at -T. A guard starts at most
  // once per GUARD_SPACE + 1 increments, so repeated bursts in a dropout
  // cannot hold a span up. The counts run in every state, so a run that
  // ends just before TRACK still guards the first span.
  reg        [6:0] stat_guard_count;
  reg        [9:0] stat_guard_space;
  reg              stat_floor_s0;
  reg signed [INC_W-1:0] stat_floor_value_s0;

  wire stat_guard_start = srch_inc_mark & (stat_guard_space == 10'd0);
  wire stat_inc_any = srch_inc_valid | srch_inc_mark;
  wire stat_both_neg = stat_both_inc[INC_W-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_guard_count    <= 7'd0;
      stat_guard_space    <= 10'd0;
      stat_floor_s0       <= 1'b0;
      stat_floor_value_s0 <= {INC_W{1'b0}};
    end else begin
      if (stat_guard_start) begin
        stat_guard_count <= GUARD_LEN;
        stat_guard_space <= GUARD_SPACE;
      end else if (stat_inc_any) begin
        if (stat_guard_count != 7'd0) stat_guard_count <= stat_guard_count - 1'b1;
        if (stat_guard_space != 10'd0) stat_guard_space <= stat_guard_space - 1'b1;
      end
      if (srch_inc_valid) begin
        stat_floor_s0       <= (stat_guard_count != 7'd0) & stat_both_neg;
        stat_floor_value_s0 <= {INC_W{1'b0}} - stat_level_ext;
      end
    end
  end

  wire signed [INC_W-1:0] stat_hold_inc = stat_floor_s0 ? stat_floor_value_s0 : stat_inc;
  wire signed [INC_W-1:0] stat_hold_first = stat_inc_valid_s0 ? stat_hold_inc : {INC_W{1'b0}};

  // ==========================================================================
  // Verify tail
  // ==========================================================================
  // The restart count and its match are registered, so both lag the tick
  // count by up to two clocks. A stale match can only restart the tail early
  // in a window, and the restart on tick N - 64 then overrides it.
  reg signed [TAIL_W-1:0] stat_tail_sum;
  reg [15:0] stat_tail_at;
  reg stat_tail_due;

  wire stat_tail_restart = ctrl_tick & stat_tail_due;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_tail_at  <= 16'hFFFF;
      stat_tail_due <= 1'b0;
      stat_tail_sum <= {TAIL_W{1'b0}};
    end else begin
      stat_tail_at  <= (ctrl_dwell > 16'd64) ? ctrl_dwell - 16'd65 : 16'hFFFF;
      stat_tail_due <= ctrl_count == stat_tail_at;
      if (ctrl_verify_start) begin
        stat_tail_sum <= {TAIL_W{1'b0}};
      end else if (stat_tail_restart) begin
        stat_tail_sum <= {{(TAIL_W - INC_W) {stat_first[INC_W-1]}}, stat_first};
      end else if (stat_inc_valid_s0) begin
        stat_tail_sum <= stat_tail_sum + {{(TAIL_W - INC_W) {stat_inc[INC_W-1]}}, stat_inc};
      end
    end
  end

  wire stat_tail_ok = ~reg_hold_enable | ~stat_tail_sum[TAIL_W-1];

  assign stat_window_ok = ~stat_peak_sum[SUM_W-1] & ~stat_res_sum[SUM_W-1] & stat_tail_ok;

  // ==========================================================================
  // Loss span in TRACK
  // ==========================================================================
  reg        [       4:0] stat_ticks;
  reg signed [PART_W-1:0] stat_part;
  reg signed [PART_W-1:0] stat_part0;
  reg signed [PART_W-1:0] stat_part1;
  reg signed [PART_W-1:0] stat_part2;
  reg signed [PART_W-1:0] stat_part3;
  reg signed [PART_W-1:0] stat_part4;
  reg signed [PART_W-1:0] stat_part5;
  reg signed [  PART_W:0] stat_delta;
  reg                     stat_step;
  reg signed [SPAN_W-1:0] stat_span;
  reg signed [PART_W-1:0] stat_late     [0:LATE_PARTS-1];
  reg signed [  PART_W:0] stat_long_delta;
  reg signed [LONG_W-1:0] stat_long;
  reg        [       4:0] stat_parts;
  integer                 stat_index;

  wire                    stat_part_end = ctrl_track & ctrl_tick & (stat_ticks == PART_LAST_TICK);

  // Parts of 32 ticks, then the spans of the last six and the last sixteen
  // two clocks later
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_ticks <= 5'd0;
      stat_part  <= {PART_W{1'b0}};
      stat_part0 <= {PART_W{1'b0}};
      stat_part1 <= {PART_W{1'b0}};
      stat_part2 <= {PART_W{1'b0}};
      stat_part3 <= {PART_W{1'b0}};
      stat_part4 <= {PART_W{1'b0}};
      stat_part5 <= {PART_W{1'b0}};
      stat_delta <= {(PART_W + 1) {1'b0}};
      stat_step  <= 1'b0;
      stat_span  <= {SPAN_W{1'b0}};
      for (stat_index = 0; stat_index < LATE_PARTS; stat_index = stat_index + 1)
        stat_late[stat_index] <= {PART_W{1'b0}};
      stat_long_delta <= {(PART_W + 1) {1'b0}};
      stat_long  <= {LONG_W{1'b0}};
      stat_parts <= 5'd0;
    end else if (!ctrl_track) begin
      stat_ticks <= 5'd0;
      stat_part  <= {PART_W{1'b0}};
      stat_part0 <= {PART_W{1'b0}};
      stat_part1 <= {PART_W{1'b0}};
      stat_part2 <= {PART_W{1'b0}};
      stat_part3 <= {PART_W{1'b0}};
      stat_part4 <= {PART_W{1'b0}};
      stat_part5 <= {PART_W{1'b0}};
      stat_delta <= {(PART_W + 1) {1'b0}};
      stat_step  <= 1'b0;
      stat_span  <= {SPAN_W{1'b0}};
      for (stat_index = 0; stat_index < LATE_PARTS; stat_index = stat_index + 1)
        stat_late[stat_index] <= {PART_W{1'b0}};
      stat_long_delta <= {(PART_W + 1) {1'b0}};
      stat_long  <= {LONG_W{1'b0}};
      stat_parts <= 5'd0;
    end else begin
      if (ctrl_tick) stat_ticks <= stat_ticks + 1'b1;

      if (stat_part_end) begin
        stat_part  <= {{(PART_W - INC_W) {stat_hold_first[INC_W-1]}}, stat_hold_first};
        stat_part0 <= stat_part;
        stat_part1 <= stat_part0;
        stat_part2 <= stat_part1;
        stat_part3 <= stat_part2;
        stat_part4 <= stat_part3;
        stat_part5 <= stat_part4;
        stat_delta <= {stat_part[PART_W-1], stat_part} - {stat_part5[PART_W-1], stat_part5};
        stat_late[0] <= stat_part5;
        for (stat_index = 1; stat_index < LATE_PARTS; stat_index = stat_index + 1)
          stat_late[stat_index] <= stat_late[stat_index-1];
        stat_long_delta <= {stat_part[PART_W-1], stat_part}
                         - {stat_late[LATE_PARTS-1][PART_W-1], stat_late[LATE_PARTS-1]};
      end else if (stat_inc_valid_s0) begin
        stat_part <= stat_part + {{(PART_W - INC_W) {stat_hold_inc[INC_W-1]}}, stat_hold_inc};
      end
      stat_step <= stat_part_end;

      if (stat_step) begin
        stat_span <= stat_span + {{(SPAN_W - PART_W - 1) {stat_delta[PART_W]}}, stat_delta};
        stat_long <= stat_long + {{(LONG_W - PART_W - 1) {stat_long_delta[PART_W]}}, stat_long_delta};
        if (stat_parts != LONG_PARTS) stat_parts <= stat_parts + 1'b1;
      end
    end
  end

  // The short span flags a loss only while the signal has left the on-time
  // magnitude. The long span flags any loss that leaves the magnitude up.
  wire stat_short_loss = (stat_parts >= SPAN_PARTS) & stat_span[SPAN_W-1] & amp_quiet;
  wire stat_long_loss = (stat_parts == LONG_PARTS) & stat_long[LONG_W-1];

  assign stat_loss = reg_hold_enable & (stat_short_loss | stat_long_loss);

endmodule

`default_nettype wire
