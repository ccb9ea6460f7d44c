// ============================================================================
// pcpm_fs_sync.v : dibit map, sync correlator and frame state
// ============================================================================

`default_nettype none

module pcpm_fs_sync (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [ 7:0] reg_bit_map,
    input  wire [63:0] reg_sync_pattern,
    input  wire [ 6:0] reg_sync_len,
    input  wire [ 5:0] reg_sync_tol,
    input  wire [ 3:0] reg_check_count,
    input  wire [ 3:0] reg_flywheel,
    input  wire [15:0] reg_frame_len,
    input  wire        restart,
    input  wire        hold,
    input  wire        alias_mark,
    input  wire        vit_sym_valid,
    input  wire [ 1:0] vit_sym,
    output reg  [ 1:0] frame_state_s7,
    output reg         frame_ev_lock_s7,
    output reg         frame_ev_loss_s7,
    output reg         frame_ev_err_s7,
    output reg         frame_start_s7,
    output reg         frame_bit_valid_s7,
    output reg         frame_bit_s7,
    output wire        frame_held_s7,
    output wire        frame_alias_held_s7,
    output reg  [ 6:0] frame_len,
    output reg  [15:0] frame_last_bit
);

  `include "pcpm_defs.vh"

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam integer WINDOW_W = 64;
  localparam integer NIBBLES = WINDOW_W / 4;
  localparam integer QUARTERS = NIBBLES / 4;
  localparam [6:0] LEN_MIN = 7'd16;
  localparam [6:0] LEN_MAX = 7'd64;
  localparam [15:0] FRAME_MIN = 16'd64;
  localparam integer VARY_LAG = 4;
  localparam integer REPEAT_LAG = 16;
  // The repeat test starts 16 bits into the span, so that the bit it
  // compares with is a counted one too
  localparam [15:0] REPEAT_HEAD = 16'd36;
  // The span opens 20 bits after the pattern, so that the references of
  // its first bits, two symbols back, stay clear of the first 15 after it.
  localparam [15:0] SPAN_HEAD = 16'd20;
  localparam [15:0] SPAN_TAIL = 16'd12;
  localparam integer SPAN_W = 17;
  localparam integer JUDGE_MIN_LOG2 = 7;
  // A payload counts as varying over eight symbols only when a quarter of
  // its compared bits, and 16 at least, differ, so that bit errors and one
  // pattern inside the span leave a fill repeating
  localparam [SPAN_W-1:0] DIFFER_MIN = 17'd16;
  localparam [6:0] DISTANCE_NONE = 7'h7F;
  // A lock reads as aliased after two sync matches in a row with bit
  // errors, because at an alias every pattern carries them while a burst
  // or a rare bit error at the channel's frequency hits one
  localparam [1:0] INEXACT_RUN = 2'd2;

  integer                k;

  // ==========================================================================
  // Configuration, registered
  // ==========================================================================
  reg     [         6:0] cfg_len;
  reg     [         6:0] cfg_len_minus2;
  reg     [WINDOW_W-1:0] cfg_mask;
  reg     [WINDOW_W-1:0] cfg_pattern;
  // payload span, as the position of the bit before
  reg     [        15:0] cfg_span_first;
  reg     [        15:0] cfg_span_last;
  reg     [        15:0] cfg_repeat_first;

  wire    [         6:0] len_clamped;
  wire    [        15:0] frame_rounded;
  wire    [        15:0] frame_clamped;

  assign len_clamped = (reg_sync_len < LEN_MIN) ? LEN_MIN :
                       (reg_sync_len > LEN_MAX) ? LEN_MAX : reg_sync_len;
  assign frame_rounded = reg_frame_len & ~16'd7;
  assign frame_clamped = (frame_rounded < FRAME_MIN) ? FRAME_MIN : frame_rounded;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_len        <= LEN_MAX;
      cfg_len_minus2 <= LEN_MAX - 7'd2;
      cfg_mask       <= {WINDOW_W{1'b0}};
      cfg_pattern    <= {WINDOW_W{1'b0}};
      cfg_span_first <= {9'd0, LEN_MAX} + SPAN_HEAD - 16'd1;
      cfg_span_last  <= FRAME_MIN - 16'd2 - SPAN_TAIL;
      cfg_repeat_first <= {9'd0, LEN_MAX} + REPEAT_HEAD - 16'd1;
      frame_len      <= LEN_MAX;
      frame_last_bit <= FRAME_MIN - 16'd1;
    end else begin
      cfg_len    <= len_clamped;
      cfg_len_minus2 <= len_clamped - 7'd2;
      for (k = 0; k < WINDOW_W; k = k + 1) begin
        cfg_mask[k]    <= (k < len_clamped);
        cfg_pattern[k] <= (k < len_clamped) & reg_sync_pattern[k];
      end
      cfg_span_first <= {9'd0, len_clamped} + SPAN_HEAD - 16'd1;
      cfg_span_last  <= frame_clamped - 16'd2 - SPAN_TAIL;
      cfg_repeat_first <= {9'd0, len_clamped} + REPEAT_HEAD - 16'd1;
      frame_len      <= len_clamped;
      frame_last_bit <= frame_clamped - 16'd1;
    end
  end

  // ==========================================================================
  // Map and serialize
  // ==========================================================================
  // The upper bit of a dibit goes out in the clock after the symbol and
  // the lower bit in the clock after that.
  reg        frame_valid_s1;
  reg        frame_bit_s1;
  reg        frame_step_s1;
  reg        frame_low_pending;
  reg        frame_low_bit;
  reg        frame_low_step;
  reg  [1:0] frame_symbol_last;
  reg  [1:0] frame_symbol_older;

  wire [1:0] frame_dibit;
  wire [2:0] frame_symbol_diff;
  wire       frame_symbol_step;

  assign frame_dibit = reg_bit_map[2*vit_sym+:2];

  // Both bits of a symbol carry whether its index moved by two or more
  // from the symbol two earlier. Only such steps give the timing detector
  // a useful slope on a periodic payload.
  assign frame_symbol_diff = {1'b0, vit_sym} - {1'b0, frame_symbol_older};
  assign frame_symbol_step = (frame_symbol_diff != 3'd0) && (frame_symbol_diff != 3'd1) &&
      (frame_symbol_diff != 3'd7);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_symbol_last  <= 2'd0;
      frame_symbol_older <= 2'd0;
    end else if (vit_sym_valid) begin
      frame_symbol_last  <= vit_sym;
      frame_symbol_older <= frame_symbol_last;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_valid_s1 <= 1'b0;
      frame_bit_s1 <= 1'b0;
      frame_step_s1 <= 1'b0;
      frame_low_pending <= 1'b0;
      frame_low_bit <= 1'b0;
      frame_low_step <= 1'b0;
    end else if (vit_sym_valid) begin
      frame_valid_s1 <= 1'b1;
      frame_bit_s1 <= frame_dibit[1];
      frame_step_s1 <= frame_symbol_step;
      frame_low_pending <= 1'b1;
      frame_low_bit <= frame_dibit[0];
      frame_low_step <= frame_symbol_step;
    end else if (frame_low_pending && !restart) begin
      frame_valid_s1 <= 1'b1;
      frame_bit_s1 <= frame_low_bit;
      frame_step_s1 <= frame_low_step;
      frame_low_pending <= 1'b0;
    end else begin
      frame_valid_s1 <= 1'b0;
      frame_low_pending <= 1'b0;
    end
  end

  // ==========================================================================
  // Bit history
  // ==========================================================================
  // Bit 0 is the newest, and it also goes on to the packer.
  reg [WINDOW_W-1:0] frame_history_s2;
  reg [         6:0] frame_fill_s2;
  reg                frame_valid_s2;
  reg                frame_step_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_history_s2 <= {WINDOW_W{1'b0}};
      frame_fill_s2 <= 7'd0;
      frame_valid_s2 <= 1'b0;
      frame_step_s2 <= 1'b0;
    end else if (restart) begin
      frame_fill_s2  <= 7'd0;
      frame_valid_s2 <= 1'b0;
    end else begin
      frame_valid_s2 <= frame_valid_s1;
      if (frame_valid_s1) begin
        frame_history_s2 <= {frame_history_s2[WINDOW_W-2:0], frame_bit_s1};
        frame_step_s2 <= frame_step_s1;
        if (frame_fill_s2 != LEN_MAX) begin
          frame_fill_s2 <= frame_fill_s2 + 7'd1;
        end
      end
    end
  end

  // ==========================================================================
  // Hamming distance
  // ==========================================================================
  reg [  WINDOW_W-1:0] frame_diff_s3;
  reg                  frame_vary_s3;
  reg                  frame_new_s3;
  reg                  frame_vary_s4;
  reg                  frame_new_s4;
  reg                  frame_vary_s5;
  reg                  frame_new_s5;
  reg                  frame_vary_s6;
  reg                  frame_new_s6;
  reg                  frame_step_s3;
  reg                  frame_step_s4;
  reg                  frame_step_s5;
  reg                  frame_step_s6;
  reg                  frame_full_s3;
  reg                  frame_valid_s3;
  reg                  frame_bit_s3;
  reg [ 3*NIBBLES-1:0] frame_nibble_s4;
  reg                  frame_full_s4;
  reg                  frame_valid_s4;
  reg                  frame_bit_s4;
  reg [5*QUARTERS-1:0] frame_quarter_s5;
  reg                  frame_full_s5;
  reg                  frame_valid_s5;
  reg                  frame_bit_s5;
  reg [           6:0] frame_distance_s6;
  reg                  frame_full_s6;
  reg                  frame_valid_s6;
  reg                  frame_bit_s6;

  function [2:0] count_ones;
    input [3:0] value;
    begin
      count_ones = {2'b00, value[0]} + {2'b00, value[1]} + {2'b00, value[2]} + {2'b00, value[3]};
    end
  endfunction

  function [4:0] sum_nibbles;
    input [11:0] counts;
    begin
      sum_nibbles = {2'b00, counts[2:0]} + {2'b00, counts[5:3]} +
          {2'b00, counts[8:6]} + {2'b00, counts[11:9]};
    end
  endfunction

  function [6:0] sum_quarters;
    input [19:0] counts;
    begin
      sum_quarters = {2'b00, counts[4:0]} + {2'b00, counts[9:5]} +
          {2'b00, counts[14:10]} + {2'b00, counts[19:15]};
    end
  endfunction

  // mismatches inside the pattern length
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_diff_s3  <= {WINDOW_W{1'b0}};
      frame_vary_s3  <= 1'b0;
      frame_new_s3   <= 1'b0;
      frame_step_s3  <= 1'b0;
      frame_full_s3  <= 1'b0;
      frame_valid_s3 <= 1'b0;
      frame_bit_s3   <= 1'b0;
    end else begin
      frame_diff_s3  <= (frame_history_s2[WINDOW_W-1:0] ^ cfg_pattern) & cfg_mask;
      frame_vary_s3  <= frame_history_s2[0] ^ frame_history_s2[VARY_LAG];
      frame_new_s3   <= frame_history_s2[0] ^ frame_history_s2[REPEAT_LAG];
      frame_step_s3  <= frame_step_s2;
      frame_full_s3  <= (frame_fill_s2 >= cfg_len);
      frame_valid_s3 <= frame_valid_s2 & ~restart;
      frame_bit_s3   <= frame_history_s2[0];
    end
  end

  // nibble counts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_nibble_s4 <= {(3 * NIBBLES) {1'b0}};
      frame_vary_s4 <= 1'b0;
      frame_new_s4 <= 1'b0;
      frame_step_s4 <= 1'b0;
      frame_full_s4 <= 1'b0;
      frame_valid_s4 <= 1'b0;
      frame_bit_s4 <= 1'b0;
    end else begin
      for (k = 0; k < NIBBLES; k = k + 1) begin
        frame_nibble_s4[3*k+:3] <= count_ones(frame_diff_s3[4*k+:4]);
      end
      frame_vary_s4  <= frame_vary_s3;
      frame_new_s4   <= frame_new_s3;
      frame_step_s4  <= frame_step_s3;
      frame_full_s4  <= frame_full_s3;
      frame_valid_s4 <= frame_valid_s3 & ~restart;
      frame_bit_s4   <= frame_bit_s3;
    end
  end

  // sums of four nibbles
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_quarter_s5 <= {(5 * QUARTERS) {1'b0}};
      frame_vary_s5 <= 1'b0;
      frame_new_s5 <= 1'b0;
      frame_step_s5 <= 1'b0;
      frame_full_s5 <= 1'b0;
      frame_valid_s5 <= 1'b0;
      frame_bit_s5 <= 1'b0;
    end else begin
      for (k = 0; k < QUARTERS; k = k + 1) begin
        frame_quarter_s5[5*k+:5] <= sum_nibbles(frame_nibble_s4[12*k+:12]);
      end
      frame_vary_s5  <= frame_vary_s4;
      frame_new_s5   <= frame_new_s4;
      frame_step_s5  <= frame_step_s4;
      frame_full_s5  <= frame_full_s4;
      frame_valid_s5 <= frame_valid_s4 & ~restart;
      frame_bit_s5   <= frame_bit_s4;
    end
  end

  // total
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_distance_s6 <= 7'd0;
      frame_vary_s6 <= 1'b0;
      frame_new_s6 <= 1'b0;
      frame_step_s6 <= 1'b0;
      frame_full_s6 <= 1'b0;
      frame_valid_s6 <= 1'b0;
      frame_bit_s6 <= 1'b0;
    end else begin
      frame_distance_s6 <= sum_quarters(frame_quarter_s5);
      frame_vary_s6 <= frame_vary_s5;
      frame_new_s6 <= frame_new_s5;
      frame_step_s6 <= frame_step_s5;
      frame_full_s6 <= frame_full_s5;
      frame_valid_s6 <= frame_valid_s5 & ~restart;
      frame_bit_s6 <= frame_bit_s5;
    end
  end

  // ==========================================================================
  // Frame state
  // ==========================================================================
  // frame_position_s7 is the frame position of the last bit taken. A sync is
  // checked on the bit that lands at position length - 1.
  reg  [PCPM_FRM_W-1:0] frame_next_state;
  reg  [          15:0] frame_position_s7;
  reg  [          15:0] frame_next_position;
  reg  [           3:0] frame_count_s7;
  reg  [           3:0] frame_next_count;
  reg                   frame_next_lock;
  reg                   frame_next_loss;
  reg                   frame_next_err;
  reg                   frame_next_start;
  reg                   frame_confirmed_s7;
  reg                   frame_next_confirmed;

  wire                  frame_match;
  wire                  frame_exact;
  wire                  frame_at_end;
  wire                  frame_at_check;
  wire [          15:0] frame_position_inc;
  wire [           4:0] frame_count_inc;
  wire                  frame_tracking;

  reg  [    SPAN_W-1:0] frame_span_count_s7;
  reg  [    SPAN_W-1:0] frame_vary_count_s7;
  reg  [    SPAN_W-1:0] frame_step_count_s7;
  reg                   frame_timed_s7;
  reg                   frame_mark_now_s7;
  reg                   frame_mark_last_s7;
  reg                   frame_aliased_s7;
  reg     [        1:0] frame_inexact_s7;
  reg                   frame_exact_seen_s7;
  reg     [SPAN_W-1:0]  frame_compare_count_s7;
  reg     [SPAN_W-1:0]  frame_differ_count_s7;
  reg     [        6:0] frame_best_s7;
  reg                   frame_copied_s7;

  wire                  frame_blind;
  wire                  frame_in_span;
  wire                  frame_judge;
  wire                  frame_varied;
  wire                  frame_stepped;

  wire                  frame_other;
  wire                  frame_better;
  wire                  frame_rematch;
  wire                  frame_unrepeated;

  assign frame_match = frame_full_s6 && (frame_distance_s6 <= {1'b0, reg_sync_tol});
  assign frame_exact = frame_full_s6 && (frame_distance_s6 == 7'd0);
  assign frame_at_end = (frame_position_s7 == frame_last_bit);
  assign frame_at_check = (frame_position_s7 == {9'd0, cfg_len_minus2}) && !hold;
  assign frame_position_inc = frame_at_end ? 16'd0 : frame_position_s7 + 16'd1;
  assign frame_count_inc = {1'b0, frame_count_s7} + 5'd1;
  assign frame_tracking = (frame_state_s7 == PCPM_FRM_LOCK) ||
      (frame_state_s7 == PCPM_FRM_FLYWHEEL);

  // A window off the lock's own check position that matches better than
  // every match of the lock shows the lock wrongly framed, and the window
  // is taken as the new candidate
  assign frame_other = (frame_state_s7 != PCPM_FRM_SEARCH) && !hold &&
      (frame_position_s7 != {9'd0, cfg_len_minus2}) && frame_match;
  assign frame_better = frame_distance_s6 < frame_best_s7;
  assign frame_rematch = frame_other && frame_better;

  // A lock delivers frames once the payload has fixed the symbol timing. On
  // a payload of period two, or of period four without index steps, the
  // timing of a fresh lock can sit off, and the bytes around each sync come
  // out wrong while the sync check still passes. The release then holds
  // until SEARCH or a dropout.
  assign frame_blind = (frame_state_s7 == PCPM_FRM_SEARCH) || hold || frame_rematch;
  assign frame_in_span = (frame_position_s7 >= cfg_span_first) &&
      (frame_position_s7 <= cfg_span_last);
  assign frame_judge = frame_at_end &&
      (frame_span_count_s7[SPAN_W-1:JUDGE_MIN_LOG2] != {(SPAN_W - JUDGE_MIN_LOG2) {1'b0}});
  assign frame_varied = ({frame_vary_count_s7, 2'b00} >= {2'b00, frame_span_count_s7});
  assign frame_stepped = ({frame_step_count_s7, 3'b000} >= {3'b000, frame_span_count_s7});
  // Frames are accepted only from an alignment that a sync check has
  // confirmed since SEARCH, which a SEARCH match alone does not do when
  // no checks are set. A dropout (hold) withdraws the confirmation, as the
  // timing can move the alignment while it lasts.
  assign frame_held_s7 = frame_tracking && !(frame_timed_s7 && frame_confirmed_s7);

  // A payload that reads as a carrier alias is held back while marks come,
  // back to the judgement before the last, because a relock can judge
  // before the run behind the mark is full
  wire frame_marked = frame_mark_now_s7 | frame_mark_last_s7 | alias_mark;
  assign frame_alias_held_s7 = (frame_state_s7 != PCPM_FRM_SEARCH) && !frame_timed_s7 &&
      frame_aliased_s7 && (frame_inexact_s7 == INEXACT_RUN);
  // A payload that repeats every eight symbols is released only on an exact
  // sync match, because at a carrier alias its patterns decode with errors,
  // and only when no other window matches as well as the lock's own
  assign frame_unrepeated = (frame_differ_count_s7 >= DIFFER_MIN) &&
      ({frame_differ_count_s7, 2'b00} >= {2'b00, frame_compare_count_s7});
  wire frame_sync_ok = frame_unrepeated | (frame_exact_seen_s7 & !frame_copied_s7);

  always @(*) begin
    frame_next_state = frame_state_s7;
    frame_next_position = frame_position_inc;
    frame_next_count = frame_count_s7;
    frame_next_lock = 1'b0;
    frame_next_loss = 1'b0;
    frame_next_err = 1'b0;
    frame_next_start = 1'b0;
    frame_next_confirmed = frame_confirmed_s7 && !hold;

    if (frame_rematch) begin
      frame_next_position = {9'd0, cfg_len} - 16'd1;
      frame_next_count = 4'd0;
      frame_next_confirmed = 1'b0;
      frame_next_loss = frame_tracking;
      if (reg_check_count == 4'd0) begin
        frame_next_state = PCPM_FRM_LOCK;
        frame_next_lock  = 1'b1;
      end else begin
        frame_next_state = PCPM_FRM_CHECK;
      end
    end else begin
      case (frame_state_s7)
        PCPM_FRM_SEARCH: begin
          if (frame_match && !hold) begin
            frame_next_position = {9'd0, cfg_len} - 16'd1;
            frame_next_count = 4'd0;
            frame_next_confirmed = 1'b0;
            if (reg_check_count == 4'd0) begin
              frame_next_state = PCPM_FRM_LOCK;
              frame_next_lock  = 1'b1;
            end else begin
              frame_next_state = PCPM_FRM_CHECK;
            end
          end
        end

        PCPM_FRM_CHECK: begin
          if (frame_at_check) begin
            if (!frame_match) begin
              frame_next_state = PCPM_FRM_SEARCH;
            end else if (frame_count_inc >= {1'b0, reg_check_count}) begin
              frame_next_state = PCPM_FRM_LOCK;
              frame_next_count = 4'd0;
              frame_next_lock = 1'b1;
              frame_next_confirmed = 1'b1;
              frame_next_start = frame_timed_s7;
            end else begin
              frame_next_count = frame_count_inc[3:0];
              frame_next_confirmed = 1'b1;
            end
          end
        end

        default: begin
          if (frame_at_check) begin
            frame_next_err = !frame_exact;
            if (frame_match) begin
              frame_next_state = PCPM_FRM_LOCK;
              frame_next_count = 4'd0;
              frame_next_confirmed = 1'b1;
              frame_next_start = frame_timed_s7;
            end else if (!frame_confirmed_s7 || (frame_count_s7 >= reg_flywheel)) begin
              // An alignment that no check has confirmed gets no flywheel: its
              // first miss returns to SEARCH, as a miss in CHECK does.
              frame_next_state = PCPM_FRM_SEARCH;
              frame_next_loss  = 1'b1;
            end else begin
              frame_next_state = PCPM_FRM_FLYWHEEL;
              frame_next_count = frame_count_inc[3:0];
              frame_next_start = frame_timed_s7;
            end
          end
        end
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_state_s7     <= PCPM_FRM_SEARCH;
      frame_position_s7  <= 16'd0;
      frame_count_s7     <= 4'd0;
      frame_confirmed_s7 <= 1'b0;
      frame_ev_lock_s7   <= 1'b0;
      frame_ev_loss_s7   <= 1'b0;
      frame_ev_err_s7    <= 1'b0;
      frame_start_s7     <= 1'b0;
      frame_bit_valid_s7 <= 1'b0;
      frame_bit_s7       <= 1'b0;
    end else if (restart) begin
      frame_state_s7     <= PCPM_FRM_SEARCH;
      frame_position_s7  <= 16'd0;
      frame_count_s7     <= 4'd0;
      frame_confirmed_s7 <= 1'b0;
      frame_ev_lock_s7   <= 1'b0;
      frame_ev_loss_s7   <= frame_tracking;
      frame_ev_err_s7    <= 1'b0;
      frame_start_s7     <= 1'b0;
      frame_bit_valid_s7 <= 1'b0;
    end else begin
      frame_ev_lock_s7   <= 1'b0;
      frame_ev_loss_s7   <= 1'b0;
      frame_ev_err_s7    <= 1'b0;
      frame_start_s7     <= 1'b0;
      frame_bit_valid_s7 <= frame_valid_s6;
      frame_bit_s7       <= frame_bit_s6;
      if (frame_valid_s6) begin
        frame_state_s7    <= frame_next_state;
        frame_position_s7 <= frame_next_position;
        frame_count_s7    <= frame_next_count;
        frame_confirmed_s7 <= frame_next_confirmed;
        frame_ev_lock_s7  <= frame_next_lock;
        frame_ev_loss_s7  <= frame_next_loss;
        frame_ev_err_s7   <= frame_next_err;
        frame_start_s7    <= frame_next_start;
      end
    end
  end

  // payload span counts and the release
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_span_count_s7 <= {SPAN_W{1'b0}};
      frame_vary_count_s7 <= {SPAN_W{1'b0}};
      frame_step_count_s7 <= {SPAN_W{1'b0}};
      frame_timed_s7      <= 1'b0;
    end else if (restart) begin
      frame_span_count_s7 <= {SPAN_W{1'b0}};
      frame_vary_count_s7 <= {SPAN_W{1'b0}};
      frame_step_count_s7 <= {SPAN_W{1'b0}};
      frame_timed_s7      <= 1'b0;
    end else if (frame_valid_s6) begin
      if (frame_blind) begin
        frame_span_count_s7 <= {SPAN_W{1'b0}};
        frame_vary_count_s7 <= {SPAN_W{1'b0}};
        frame_step_count_s7 <= {SPAN_W{1'b0}};
        frame_timed_s7      <= 1'b0;
      end else if (frame_judge) begin
        frame_span_count_s7 <= {SPAN_W{1'b0}};
        frame_vary_count_s7 <= {SPAN_W{1'b0}};
        frame_step_count_s7 <= {SPAN_W{1'b0}};
        frame_timed_s7      <= frame_timed_s7 |
            (frame_varied & frame_stepped & !frame_marked & frame_sync_ok);
      end else if (frame_in_span) begin
        frame_span_count_s7 <= frame_span_count_s7 + {{(SPAN_W - 1) {1'b0}}, 1'b1};
        frame_vary_count_s7 <= frame_vary_count_s7 + {{(SPAN_W - 1) {1'b0}}, frame_vary_s6};
        frame_step_count_s7 <= frame_step_count_s7 + {{(SPAN_W - 1) {1'b0}}, frame_step_s6};
      end
    end
  end

  // alias marks, repeats and sync matches
  wire frame_searching = (frame_state_s7 == PCPM_FRM_SEARCH);
  wire frame_judged = frame_valid_s6 && !frame_blind && frame_judge;
  wire frame_synced = frame_valid_s6 && !hold &&
      (frame_searching ? frame_match : ((frame_at_check || frame_rematch) && frame_match));
  wire frame_repeat_bit = frame_in_span && (frame_position_s7 >= cfg_repeat_first);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_mark_now_s7   <= 1'b0;
      frame_mark_last_s7  <= 1'b0;
      frame_aliased_s7    <= 1'b0;
      frame_inexact_s7    <= 2'd0;
      frame_exact_seen_s7 <= 1'b0;
      frame_compare_count_s7 <= {SPAN_W{1'b0}};
      frame_differ_count_s7 <= {SPAN_W{1'b0}};
      frame_best_s7       <= DISTANCE_NONE;
      frame_copied_s7     <= 1'b0;
    end else if (restart) begin
      frame_mark_now_s7   <= 1'b0;
      frame_mark_last_s7  <= 1'b0;
      frame_aliased_s7    <= 1'b0;
      frame_inexact_s7    <= 2'd0;
      frame_exact_seen_s7 <= 1'b0;
      frame_compare_count_s7 <= {SPAN_W{1'b0}};
      frame_differ_count_s7 <= {SPAN_W{1'b0}};
      frame_best_s7       <= DISTANCE_NONE;
      frame_copied_s7     <= 1'b0;
    end else begin
      if (frame_judged) begin
        frame_mark_now_s7  <= 1'b0;
        frame_mark_last_s7 <= frame_mark_now_s7 | alias_mark;
      end else if (alias_mark) begin
        frame_mark_now_s7 <= 1'b1;
      end

      if (frame_valid_s6) begin
        if (frame_searching && !frame_match) frame_aliased_s7 <= 1'b0;
        else if (frame_judged) frame_aliased_s7 <= frame_marked;

        if (frame_synced && frame_exact) frame_inexact_s7 <= 2'd0;
        else if (frame_synced && frame_rematch) frame_inexact_s7 <= 2'd1;
        else if (frame_synced && (frame_inexact_s7 != INEXACT_RUN))
          frame_inexact_s7 <= frame_inexact_s7 + 2'd1;
        else if (!frame_synced && (frame_searching || hold)) frame_inexact_s7 <= 2'd0;

        if (frame_synced && frame_exact) frame_exact_seen_s7 <= 1'b1;
        else if (frame_judged || frame_blind) frame_exact_seen_s7 <= 1'b0;

        if (frame_judged || frame_blind) begin
          frame_compare_count_s7 <= {SPAN_W{1'b0}};
          frame_differ_count_s7  <= {SPAN_W{1'b0}};
        end else if (frame_repeat_bit) begin
          frame_compare_count_s7 <= frame_compare_count_s7 + {{(SPAN_W - 1) {1'b0}}, 1'b1};
          frame_differ_count_s7  <= frame_differ_count_s7 + {{(SPAN_W - 1) {1'b0}}, frame_new_s6};
        end

        if (frame_synced && (frame_searching || frame_rematch || frame_better))
          frame_best_s7 <= frame_distance_s6;

        if (frame_judged || frame_blind) frame_copied_s7 <= 1'b0;
        else if (frame_other && (frame_distance_s6 == frame_best_s7)) frame_copied_s7 <= 1'b1;
      end
    end
  end

endmodule

`default_nettype wire
