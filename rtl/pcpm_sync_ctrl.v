// ============================================================================
// pcpm_sync_ctrl.v : acquisition controller and search sequencing
// ============================================================================

`default_nettype none

module pcpm_sync_ctrl (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        reg_enable,
    input  wire        reg_acq_restart,
    input  wire        reg_commit_acq,
    input  wire [15:0] reg_coarse_step,
    input  wire [15:0] reg_fine_step,
    input  wire [15:0] reg_pll_dwell,
    input  wire [15:0] reg_verify_win,
    input  wire [15:0] reg_lost_timeout,
    input  wire [15:0] reg_lost_win,
    input  wire [15:0] reg_res_switch,
    input  wire [17:0] amp_verify_peak,
    input  wire [17:0] amp_verify_res,
    input  wire [15:0] reg_fll_settle,
    input  wire        reg_hold_enable,
    input  wire [ 3:0] amp_hold_level,
    input  wire        amp_quiet,
    input  wire        ssp_srch_valid,
    input  wire        srch_done,
    input  wire [ 3:0] srch_index,
    input  wire        srch_hyp,
    input  wire [35:0] srch_contrast,
    input  wire        srch_inc_valid,
    input  wire        srch_inc_mark,
    input  wire [19:0] srch_peak_inc,
    input  wire [19:0] srch_res_inc,
    input  wire [31:0] nco_freq,
    input  wire [25:0] ctrl_tim_int,
    input  wire        ctrl_tim_long,
    input  wire        reg_step_enable,
    input  wire [23:0] reg_farrow_step_hi,
    input  wire        fs_hunt_long,
    input  wire        fs_frame_locked,
    input  wire        fs_alias_held,
    input  wire        fs_frames_held,
    input  wire        qm_pn_sync,
    input  wire        alias_seen,
    input  wire [ 3:0] alias_error,
    input  wire [25:0] ctrl_tim_corr,
    input  wire        vit_res_valid,
    input  wire        vit_res_winner,
    input  wire [23:0] vit_res_margin,
    input  wire        ctrl_car_lock,
    input  wire        ctrl_tim_lock,
    input  wire        ctrl_trl_lock,
    output reg  [ 2:0] sync_state,
    output reg         sync_dc_freeze,
    output reg         sync_pll_en,
    output reg         sync_gear,
    output reg         sync_freq_hold,
    output reg         sync_loop_clear,
    output reg  [ 1:0] sync_srch_mode,
    output reg         sync_srch_start,
    output reg         sync_freq_load,
    output reg  [31:0] sync_freq_word,
    output reg         sync_fll_en,
    output reg         sync_slip,
    output reg         sync_hyp_sel,
    output reg         sync_out_en,
    output reg         sync_lost,
    output reg         sync_ev_lock,
    output reg         sync_ev_lost,
    output reg         ctrl_res_ok,
    output reg         ctrl_det_clear,
    output reg         ctrl_tim_clear,
    output reg         ctrl_tim_load,
    output reg  [25:0] ctrl_tim_load_value,
    output reg         ctrl_tim_run
);

  `include "pcpm_defs.vh"

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam [1:0] SRCH_DWELL = 2'd0;
  localparam [1:0] SRCH_PICK = 2'd1;
  localparam [1:0] SRCH_ALIGN = 2'd2;

  localparam [1:0] GRID_OFF = 2'd0;
  localparam [1:0] GRID_COARSE = 2'd1;
  localparam [1:0] GRID_FINE = 2'd2;
  localparam [1:0] GRID_VERIFY = 2'd3;

  localparam [1:0] LAST_DWELL = 2'd3;
  localparam integer SCORE_W = 36;

  // Timing step: the Farrow step is changed by D = 1/256 of its nominal
  // value, which moves the timing by 1/64 sample per symbol at 4 per symbol
  localparam integer TIM_W = 26;
  localparam integer MOVE_W = 48;
  localparam [1:0] STEP_MAX = 2'd2;
  localparam [15:0] STEP_LATE_TICKS = 16'd96;
  localparam [15:0] STEP_EARLY_LIMIT = 16'd320;
  localparam [15:0] STEP_FREQ_TICKS = 16'd16;

  // Timing check of VERIFY over the span of the tail sum
  localparam [15:0] MOVE_TICKS = 16'd64;

  // A young mean this far from the oldest copy still carries the
  // acquisition error, which the loop then pulls out in LOST
  localparam signed [TIM_W:0] PULL_MIN = 27'sd65536;

  // ==========================================================================
  // Resolver report
  // ==========================================================================
  reg                ctrl_res_valid_s0;
  reg                ctrl_res_against_s0;
  reg signed  [24:0] ctrl_res_lead_s0;
  reg                ctrl_res_valid_s1;
  reg                ctrl_res_strong_s1;

  wire signed [24:0] ctrl_margin_ext = {vit_res_margin[23], vit_res_margin};
  wire signed [24:0] ctrl_switch_ext = {9'd0, reg_res_switch};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_res_valid_s0   <= 1'b0;
      ctrl_res_against_s0 <= 1'b0;
      ctrl_res_lead_s0    <= 25'sd0;
      ctrl_res_valid_s1   <= 1'b0;
      ctrl_res_strong_s1  <= 1'b0;
    end else begin
      ctrl_res_valid_s0   <= vit_res_valid;
      ctrl_res_against_s0 <= vit_res_winner != sync_hyp_sel;
      ctrl_res_lead_s0    <= sync_hyp_sel ? 25'sd0 - ctrl_margin_ext : ctrl_margin_ext;
      ctrl_res_valid_s1   <= ctrl_res_valid_s0;
      ctrl_res_strong_s1  <= ctrl_res_against_s0 & (ctrl_res_lead_s0 >= ctrl_switch_ext);
    end
  end

  // The first report decided after STEP was summed partly before the step,
  // so it is dropped. Reports in STEP clear the flag as before.
  reg                      ctrl_res_stale;
  reg        [        2:0] ctrl_state;

  wire                     ctrl_res_drop = ctrl_res_stale & (ctrl_state != PCPM_ACQ_STEP);
  wire                     ctrl_res_switch = ctrl_res_valid_s1 & ctrl_res_strong_s1 & ~ctrl_res_drop;

  // ==========================================================================
  // Symbol tick and search result
  // ==========================================================================
  reg                      ctrl_tick;
  reg                      ctrl_done;
  reg        [        3:0] ctrl_done_index;
  reg                      ctrl_done_hyp;
  reg signed [SCORE_W-1:0] ctrl_done_contrast;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_tick <= 1'b0;
      ctrl_done <= 1'b0;
    end else begin
      ctrl_tick <= ssp_srch_valid;
      ctrl_done <= srch_done;
    end
  end

  always @(posedge clk) begin
    if (srch_done) begin
      ctrl_done_index    <= srch_index;
      ctrl_done_hyp      <= srch_hyp;
      ctrl_done_contrast <= srch_contrast;
    end
  end

  // ==========================================================================
  // Lock flags
  // ==========================================================================
  wire                     ctrl_flags_all = ctrl_trl_lock & ctrl_tim_lock & ctrl_car_lock;

  // ==========================================================================
  // Registers
  // ==========================================================================
  reg        [        2:0] ctrl_state_next;
  reg        [       15:0] ctrl_count;
  reg        [       15:0] ctrl_lost_count;
  reg                      ctrl_lost_verify;
  reg                      ctrl_verify_switched;
  reg                      ctrl_fll_on;
  reg        [        1:0] ctrl_srch_mode;
  reg        [        1:0] ctrl_srch_index;
  reg                      ctrl_pick_step;
  reg signed [SCORE_W-1:0] ctrl_best;
  reg        [        1:0] ctrl_best_phase;
  reg                      ctrl_best_hyp;
  reg        [        2:0] ctrl_best_offset;
  reg        [        1:0] ctrl_align_left;
  reg        [        1:0] ctrl_step_count;
  reg                      ctrl_step_late;
  reg                      ctrl_step_off;
  reg                      ctrl_step_near;
  reg                      ctrl_step_reached;
  reg                      ctrl_step_freq;
  reg                      ctrl_freq_stepped;
  reg                      ctrl_data_seen;

  wire                     ctrl_restart = reg_acq_restart | reg_commit_acq;

  // ==========================================================================
  // Dwell ends
  // ==========================================================================
  reg        [       15:0] ctrl_dwell;
  wire       [       15:0] ctrl_count_inc = ctrl_count + 1'b1;
  wire       [       15:0] ctrl_lost_inc = ctrl_lost_count + 1'b1;

  always @* begin
    case (ctrl_state)
      PCPM_ACQ_PLL: ctrl_dwell = reg_pll_dwell;
      PCPM_ACQ_VERIFY: ctrl_dwell = reg_verify_win;
      PCPM_ACQ_LOST: ctrl_dwell = reg_lost_win;
      PCPM_ACQ_STEP: begin
        if (ctrl_step_freq) ctrl_dwell = STEP_FREQ_TICKS;
        else if (ctrl_step_late) ctrl_dwell = STEP_LATE_TICKS;
        else ctrl_dwell = STEP_EARLY_LIMIT;
      end
      default: ctrl_dwell = 16'd0;
    endcase
  end

  wire ctrl_dwell_end = ctrl_tick & (ctrl_count_inc >= ctrl_dwell);
  wire ctrl_lost_end = ctrl_tick & (ctrl_lost_inc >= reg_lost_timeout);

  // Verify and loss statistics
  wire ctrl_window_ok;
  wire ctrl_hold_fail;
  wire ctrl_verify_pass = ctrl_window_ok & ctrl_flags_all;
  wire ctrl_drift_ok;
  wire ctrl_drift_near;
  reg  ctrl_move_ok;

  // Frame search has found no pattern in a frame of TRACK. A frame lock
  // that is held back ends no step, because it can sit at an alias.
  wire ctrl_data_locked = (fs_frame_locked & ~fs_frames_held) | qm_pn_sync;
  wire ctrl_step_due = reg_step_enable & fs_hunt_long & ~ctrl_data_locked & ~ctrl_step_off
                     & (ctrl_step_count != STEP_MAX);
  // A carrier alias takes a frequency step first, once per round. A skipped
  // second timing step does not end it, a lock that framed does, unless
  // frame sync holds it back on the alias with bit errors in its checks.
  wire ctrl_freq_hunt = fs_hunt_long & ~ctrl_data_locked & ~ctrl_data_seen;
  wire ctrl_freq_held = fs_alias_held & ~qm_pn_sync;
  wire ctrl_freq_due = reg_step_enable & (ctrl_freq_hunt | ctrl_freq_held) & ~ctrl_freq_stepped
                     & alias_seen;
  // An alias read again after the frequency step of the round starts a new
  // round, as the step was undone or taken under the wrong index phase
  // A held lock at an error of 7 or 8, which takes no step, also starts a
  // new round. A hunt there still takes the timing steps, so that a link
  // without patterns keeps its TRACK.
  wire ctrl_alias_far = (alias_error == 4'd7) | (alias_error == 4'd8) | (alias_error == 4'd9);
  wire ctrl_alias_again = reg_step_enable & (((ctrl_freq_hunt | ctrl_freq_held) & ctrl_freq_stepped
                        & alias_seen) | (ctrl_freq_held & ctrl_alias_far));
  // A lock that the first step left where it was is not at a false point
  wire ctrl_step_skip = ctrl_step_due & (ctrl_step_count == 2'd1) & ctrl_step_near & ~ctrl_freq_due;

  // Search pick, ties keep the earlier phase
  wire ctrl_pick_better = (ctrl_srch_index == 2'd0) | (ctrl_done_contrast > ctrl_best);
  wire ctrl_fine_end = (ctrl_srch_mode == SRCH_PICK) & ctrl_pick_step;
  wire [1:0] ctrl_pick_phase = ctrl_pick_better ? ctrl_srch_index : ctrl_best_phase;

  // ==========================================================================
  // Next state
  // ==========================================================================
  always @* begin
    ctrl_state_next = ctrl_state;
    if (!reg_enable) begin
      ctrl_state_next = PCPM_ACQ_IDLE;
    end else if (ctrl_restart) begin
      ctrl_state_next = PCPM_ACQ_SEARCH;
    end else begin
      case (ctrl_state)
        PCPM_ACQ_IDLE: ctrl_state_next = PCPM_ACQ_SEARCH;
        PCPM_ACQ_SEARCH: begin
          if (ctrl_srch_mode == SRCH_ALIGN && ctrl_tick && ctrl_align_left == 2'd0) begin
            ctrl_state_next = PCPM_ACQ_FINE;
          end
        end
        PCPM_ACQ_FINE: begin
          if (ctrl_fine_end) ctrl_state_next = PCPM_ACQ_PLL;
        end
        PCPM_ACQ_PLL: begin
          if (ctrl_dwell_end) ctrl_state_next = PCPM_ACQ_VERIFY;
        end
        PCPM_ACQ_VERIFY: begin
          if (ctrl_res_switch && ctrl_verify_switched) ctrl_state_next = PCPM_ACQ_SEARCH;
          else if (ctrl_res_switch) ctrl_state_next = PCPM_ACQ_VERIFY;
          else if (ctrl_dwell_end && ctrl_verify_pass
                   && ((ctrl_drift_ok && ctrl_move_ok) || (ctrl_verify_switched && ctrl_drift_near)))
            ctrl_state_next = PCPM_ACQ_TRACK;
          else if (ctrl_dwell_end && ctrl_verify_pass && !ctrl_verify_switched) begin
            ctrl_state_next = PCPM_ACQ_VERIFY;
          end else if (ctrl_dwell_end) ctrl_state_next = PCPM_ACQ_SEARCH;
        end
        PCPM_ACQ_TRACK: begin
          if (!ctrl_flags_all || ctrl_hold_fail) ctrl_state_next = PCPM_ACQ_LOST;
          else if (ctrl_alias_again) ctrl_state_next = PCPM_ACQ_SEARCH;
          else if (ctrl_freq_due || (ctrl_step_due && !ctrl_step_skip))
            ctrl_state_next = PCPM_ACQ_STEP;
        end
        PCPM_ACQ_STEP: begin
          if (ctrl_dwell_end || (ctrl_tick && !ctrl_step_freq && !ctrl_step_late && ctrl_step_reached))
            ctrl_state_next = PCPM_ACQ_PLL;
        end
        PCPM_ACQ_LOST: begin
          if (ctrl_dwell_end && ctrl_lost_verify && ctrl_verify_pass) begin
            ctrl_state_next = PCPM_ACQ_TRACK;
          end else if (ctrl_lost_end) begin
            ctrl_state_next = PCPM_ACQ_SEARCH;
          end
        end
        default: ctrl_state_next = PCPM_ACQ_IDLE;
      endcase
    end
  end

  wire ctrl_enter_search = (ctrl_state_next == PCPM_ACQ_SEARCH)
                         & ((ctrl_state != PCPM_ACQ_SEARCH) | ctrl_restart);
  wire ctrl_enter_idle = (ctrl_state_next == PCPM_ACQ_IDLE) & (ctrl_state != PCPM_ACQ_IDLE);
  wire ctrl_change = (ctrl_state_next != ctrl_state) | ctrl_enter_search;

  // A switch in PLL or VERIFY restarts the verify grid, and in VERIFY also
  // the window
  wire ctrl_hyp_switch = ctrl_res_switch & ~ctrl_change
                       & ((ctrl_state == PCPM_ACQ_PLL) | (ctrl_state == PCPM_ACQ_VERIFY));
  wire ctrl_drift_restart = ~ctrl_change & ~ctrl_res_switch & (ctrl_state == PCPM_ACQ_VERIFY)
                          & ctrl_dwell_end & ctrl_verify_pass & ~(ctrl_drift_ok & ctrl_move_ok);
  wire ctrl_window_restart = (ctrl_hyp_switch & (ctrl_state == PCPM_ACQ_VERIFY)) | ctrl_drift_restart;

  // ==========================================================================
  // Sequencing
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_state           <= PCPM_ACQ_IDLE;
      ctrl_count           <= 16'd0;
      ctrl_lost_count      <= 16'd0;
      ctrl_lost_verify     <= 1'b0;
      ctrl_verify_switched <= 1'b0;
      ctrl_fll_on          <= 1'b0;
      ctrl_srch_mode       <= SRCH_DWELL;
      ctrl_srch_index      <= 2'd0;
      ctrl_pick_step       <= 1'b0;
      ctrl_best_phase      <= 2'd0;
      ctrl_align_left      <= 2'd0;
    end else begin
      ctrl_state <= ctrl_state_next;
      if (ctrl_change) begin
        ctrl_fll_on          <= 1'b0;
        ctrl_count           <= 16'd0;
        ctrl_lost_count      <= 16'd0;
        ctrl_lost_verify     <= 1'b0;
        ctrl_verify_switched <= 1'b0;
        ctrl_srch_mode       <= SRCH_DWELL;
        ctrl_srch_index      <= 2'd0;
        ctrl_pick_step       <= 1'b0;
      end else if (ctrl_window_restart) begin
        ctrl_count <= 16'd0;
        ctrl_verify_switched <= 1'b1;
      end else begin
        case (ctrl_state)

          // Coarse search over the symbol phases
          PCPM_ACQ_SEARCH: begin
            case (ctrl_srch_mode)
              SRCH_DWELL: begin
                if (ctrl_done) begin
                  ctrl_srch_mode <= SRCH_PICK;
                  ctrl_pick_step <= 1'b0;
                end
              end
              SRCH_PICK: begin
                if (!ctrl_pick_step) begin
                  ctrl_pick_step <= 1'b1;
                end else begin
                  ctrl_best_phase <= ctrl_pick_phase;
                  if (ctrl_srch_index == LAST_DWELL) begin
                    ctrl_align_left <= ctrl_pick_phase + 2'd1;
                    ctrl_srch_mode  <= SRCH_ALIGN;
                  end else begin
                    ctrl_srch_index <= ctrl_srch_index + 2'd1;
                    ctrl_srch_mode  <= SRCH_DWELL;
                  end
                end
              end
              default: begin
                if (ctrl_tick && ctrl_align_left != 2'd0) begin
                  ctrl_align_left <= ctrl_align_left - 2'd1;
                end
              end
            endcase
          end

          // Fine search
          PCPM_ACQ_FINE: begin
            if (ctrl_srch_mode == SRCH_DWELL && ctrl_done) begin
              ctrl_srch_mode <= SRCH_PICK;
            end else if (ctrl_srch_mode == SRCH_PICK) begin
              ctrl_pick_step <= 1'b1;
            end
          end

          // Retry windows
          PCPM_ACQ_LOST: begin
            if (ctrl_tick) ctrl_lost_count <= ctrl_lost_inc;
            if (ctrl_dwell_end) begin
              ctrl_count       <= 16'd0;
              ctrl_lost_verify <= ~ctrl_lost_verify;
            end else if (ctrl_tick) begin
              ctrl_count <= ctrl_count_inc;
            end
          end

          // FLL settle time
          PCPM_ACQ_PLL: begin
            if (ctrl_tick) begin
              ctrl_count <= ctrl_count_inc;
              if (ctrl_count_inc >= reg_fll_settle) ctrl_fll_on <= 1'b1;
            end
          end

          default: begin
            if (ctrl_tick) ctrl_count <= ctrl_count_inc;
          end
        endcase
      end
    end
  end

  // ==========================================================================
  // Timing and frequency steps
  // ==========================================================================
  wire ctrl_enter_step = ctrl_change & (ctrl_state_next == PCPM_ACQ_STEP);
  wire ctrl_enter_freq = ctrl_enter_step & ctrl_freq_due;
  wire ctrl_enter_tstep = ctrl_enter_step & ~ctrl_freq_due;
  wire ctrl_leave_step = ctrl_change & (ctrl_state == PCPM_ACQ_STEP)
                       & (ctrl_state_next == PCPM_ACQ_PLL);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_res_stale <= 1'b0;
    end else if ((ctrl_state_next == PCPM_ACQ_IDLE) || ctrl_enter_search) begin
      ctrl_res_stale <= 1'b0;
    end else if (ctrl_enter_step) begin
      ctrl_res_stale <= 1'b1;
    end else if (ctrl_res_valid_s1 && ctrl_state != PCPM_ACQ_STEP) begin
      ctrl_res_stale <= 1'b0;
    end
  end

  // Steps of the round. A frame lock or PN sync ends both kinds, a skipped
  // second step ends the timing steps.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_step_count   <= 2'd0;
      ctrl_step_late    <= 1'b1;
      ctrl_step_off     <= 1'b0;
      ctrl_step_freq    <= 1'b0;
      ctrl_freq_stepped <= 1'b0;
      ctrl_data_seen    <= 1'b0;
    end else if ((ctrl_state_next == PCPM_ACQ_IDLE) || ctrl_enter_search) begin
      ctrl_step_count   <= 2'd0;
      ctrl_step_off     <= 1'b0;
      ctrl_step_freq    <= 1'b0;
      ctrl_freq_stepped <= 1'b0;
      ctrl_data_seen    <= 1'b0;
    end else begin
      if (ctrl_data_locked) ctrl_data_seen <= 1'b1;
      if (ctrl_enter_freq) begin
        ctrl_step_freq    <= 1'b1;
        ctrl_freq_stepped <= 1'b1;
      end else if (ctrl_enter_tstep) begin
        ctrl_step_freq  <= 1'b0;
        ctrl_step_count <= ctrl_step_count + 2'd1;
        ctrl_step_late  <= ctrl_step_count == 2'd0;
      end
      if (ctrl_data_locked || (ctrl_state == PCPM_ACQ_TRACK && ctrl_step_skip)) ctrl_step_off <= 1'b1;
    end
  end

  // Loads of B + D and B - D, ready two clocks after the mean B
  reg signed [TIM_W-1:0] ctrl_step_mean_s0;
  reg signed [TIM_W-1:0] ctrl_step_mean_s1;
  reg signed [TIM_W-1:0] ctrl_step_mean_s2;
  reg signed [  TIM_W:0] ctrl_step_delta_s0;
  reg signed [  TIM_W:0] ctrl_step_late_s1;
  reg signed [  TIM_W:0] ctrl_step_early_s1;
  reg signed [TIM_W-1:0] ctrl_step_late_s2;
  reg signed [TIM_W-1:0] ctrl_step_early_s2;
  reg signed [TIM_W-1:0] ctrl_step_base;

  wire signed [TIM_W:0] ctrl_step_mean_ext = {ctrl_step_mean_s0[TIM_W-1], ctrl_step_mean_s0};
  wire signed [TIM_W-1:0] ctrl_tim_top = {1'b0, {(TIM_W - 1) {1'b1}}};
  wire signed [TIM_W-1:0] ctrl_tim_bottom = {1'b1, {(TIM_W - 1) {1'b0}}};

  always @(posedge clk) begin
    ctrl_step_mean_s0  <= ctrl_tim_int;
    ctrl_step_delta_s0 <= {3'd0, reg_farrow_step_hi};

    ctrl_step_mean_s1  <= ctrl_step_mean_s0;
    ctrl_step_late_s1  <= ctrl_step_mean_ext + ctrl_step_delta_s0;
    ctrl_step_early_s1 <= ctrl_step_mean_ext - ctrl_step_delta_s0;

    ctrl_step_mean_s2  <= ctrl_step_mean_s1;
    if (ctrl_step_late_s1[TIM_W] != ctrl_step_late_s1[TIM_W-1]) begin
      ctrl_step_late_s2 <= ctrl_step_late_s1[TIM_W] ? ctrl_tim_bottom : ctrl_tim_top;
    end else begin
      ctrl_step_late_s2 <= ctrl_step_late_s1[TIM_W-1:0];
    end
    if (ctrl_step_early_s1[TIM_W] != ctrl_step_early_s1[TIM_W-1]) begin
      ctrl_step_early_s2 <= ctrl_step_early_s1[TIM_W] ? ctrl_tim_bottom : ctrl_tim_top;
    end else begin
      ctrl_step_early_s2 <= ctrl_step_early_s1[TIM_W-1:0];
    end

    if (ctrl_enter_step) ctrl_step_base <= ctrl_step_mean_s2;
  end

  // Move of the timing since the first step, the sum over ticks of the
  // correction less the first step's B, in correction LSBs: 64 D is one sample
  reg signed [ TIM_W-1:0] ctrl_step_ref;
  reg                     ctrl_step_hyp;
  reg signed [   TIM_W:0] ctrl_step_diff;
  reg signed [MOVE_W-1:0] ctrl_step_move;
  reg signed [MOVE_W-1:0] ctrl_step_near_top;
  reg signed [MOVE_W-1:0] ctrl_step_near_bottom;
  reg signed [MOVE_W-1:0] ctrl_step_target_hi;
  reg signed [MOVE_W-1:0] ctrl_step_target_lo;
  reg signed [MOVE_W-1:0] ctrl_step_target;
  reg signed [MOVE_W-1:0] ctrl_step_target_neg;

  wire signed [TIM_W-1:0] ctrl_tim_corr_s = ctrl_tim_corr;
  wire signed [MOVE_W-1:0] ctrl_step_d = {{(MOVE_W - 24) {1'b0}}, reg_farrow_step_hi};

  always @(posedge clk) begin
    // Limits of +-32 D and -85 D, a few clocks behind the register
    ctrl_step_near_top    <= ctrl_step_d <<< 5;
    ctrl_step_near_bottom <= {MOVE_W{1'b0}} - ctrl_step_near_top;
    ctrl_step_target_hi   <= (ctrl_step_d <<< 6) + (ctrl_step_d <<< 4);
    ctrl_step_target_lo   <= (ctrl_step_d <<< 2) + ctrl_step_d;
    ctrl_step_target      <= ctrl_step_target_hi + ctrl_step_target_lo;
    ctrl_step_target_neg  <= {MOVE_W{1'b0}} - ctrl_step_target;

    ctrl_step_diff       <= {ctrl_tim_corr_s[TIM_W-1], ctrl_tim_corr_s} - {ctrl_step_ref[TIM_W-1], ctrl_step_ref};
    // A frequency step between the timing steps inverts the hypothesis that
    // the second one restores
    if (ctrl_enter_tstep && ctrl_step_count == 2'd0) begin
      ctrl_step_ref <= ctrl_step_mean_s2;
      ctrl_step_hyp <= sync_hyp_sel;
    end else if (ctrl_enter_freq && ctrl_step_count == 2'd1) begin
      ctrl_step_hyp <= ~ctrl_step_hyp;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_step_move    <= {MOVE_W{1'b0}};
      ctrl_step_near    <= 1'b0;
      ctrl_step_reached <= 1'b0;
    end else begin
      if (ctrl_enter_tstep && ctrl_step_count == 2'd0) begin
        ctrl_step_move <= {MOVE_W{1'b0}};
      end else if (ctrl_tick) begin
        ctrl_step_move <= ctrl_step_move + {{(MOVE_W - TIM_W - 1) {ctrl_step_diff[TIM_W]}}, ctrl_step_diff};
      end
      ctrl_step_near    <= (ctrl_step_move < ctrl_step_near_top) & (ctrl_step_move > ctrl_step_near_bottom);
      ctrl_step_reached <= ctrl_step_move <= ctrl_step_target_neg;
    end
  end

  // ==========================================================================
  // Search pick and frequency words
  // ==========================================================================
  // The first dwell always replaces the best
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_best        <= {SCORE_W{1'b0}};
      ctrl_best_hyp    <= 1'b0;
      ctrl_best_offset <= 3'd0;
    end else if (ctrl_state == PCPM_ACQ_SEARCH && ctrl_srch_mode == SRCH_PICK
                 && ctrl_pick_step && ctrl_pick_better) begin
      ctrl_best        <= ctrl_done_contrast;
      ctrl_best_hyp    <= ctrl_done_hyp;
      ctrl_best_offset <= ctrl_done_index[2:0];
    end
  end

  // coarse word (2i - 7) * step * 2^13, fine word adds (i - 7) * step * 2^14
  reg signed  [20:0] ctrl_coarse_prod;
  reg signed  [20:0] ctrl_fine_prod;
  reg signed  [31:0] ctrl_coarse_word;
  reg signed  [31:0] ctrl_fine_word;

  wire signed [ 4:0] ctrl_coarse_factor = $signed({1'b0, ctrl_best_offset, 1'b1}) - 5'sd8;
  wire signed [ 4:0] ctrl_fine_factor = $signed({1'b0, ctrl_done_index}) - 5'sd7;

  always @(posedge clk) begin
    ctrl_coarse_prod <= ctrl_coarse_factor * $signed({1'b0, reg_coarse_step});
    ctrl_coarse_word <= {{11{ctrl_coarse_prod[20]}}, ctrl_coarse_prod} <<< 13;
    ctrl_fine_prod   <= ctrl_fine_factor * $signed({1'b0, reg_fine_step});
    ctrl_fine_word   <= ctrl_coarse_word + ({{11{ctrl_fine_prod[20]}}, ctrl_fine_prod} <<< 14);
  end

  // Frequency step word, the NCO less e Rs/128 (2^23 at 4 samples per symbol)
  reg signed [31:0] ctrl_freq_step_word;

  always @(posedge clk) begin
    ctrl_freq_step_word <= nco_freq - {{5{alias_error[3]}}, alias_error, 23'd0};
  end

  // ==========================================================================
  // Verify window sums and loss statistic
  // ==========================================================================
  wire ctrl_verify_start = (ctrl_change & (ctrl_state_next == PCPM_ACQ_VERIFY))
                         | ctrl_window_restart
                         | (~ctrl_change & (ctrl_state == PCPM_ACQ_LOST)
                            & ctrl_dwell_end & ~ctrl_lost_verify);

  // Move of the sampling instant over the last ticks of a verify window, the
  // sum of the correction less the mean taken where the span starts
  wire ctrl_move_start = ctrl_verify_start
                       | (~ctrl_change & ctrl_tick & (ctrl_state == PCPM_ACQ_VERIFY)
                          & (ctrl_dwell > MOVE_TICKS) & (ctrl_count_inc == ctrl_dwell - MOVE_TICKS));

  reg signed [ TIM_W-1:0] ctrl_move_ref;
  reg signed [   TIM_W:0] ctrl_move_diff;
  reg signed [MOVE_W-1:0] ctrl_move_sum;
  reg signed [MOVE_W-1:0] ctrl_move_top;
  reg signed [MOVE_W-1:0] ctrl_move_bottom;

  wire signed [TIM_W-1:0] ctrl_tim_mean_s = ctrl_tim_int;

  // Limits of +-24 D, 3/8 sample
  always @(posedge clk) begin
    ctrl_move_top    <= (ctrl_step_d <<< 4) + (ctrl_step_d <<< 3);
    ctrl_move_bottom <= {MOVE_W{1'b0}} - ctrl_move_top;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_move_ref  <= {TIM_W{1'b0}};
      ctrl_move_diff <= {(TIM_W + 1) {1'b0}};
      ctrl_move_sum <= {MOVE_W{1'b0}};
      ctrl_move_ok   <= 1'b1;
    end else begin
      if (ctrl_move_start) ctrl_move_ref <= ctrl_tim_mean_s;
      ctrl_move_diff <= {ctrl_tim_corr_s[TIM_W-1], ctrl_tim_corr_s} - {ctrl_move_ref[TIM_W-1], ctrl_move_ref};
      if (ctrl_move_start) ctrl_move_sum <= {MOVE_W{1'b0}};
      else if (ctrl_tick)
        ctrl_move_sum <= ctrl_move_sum + {{(MOVE_W - TIM_W - 1) {ctrl_move_diff[TIM_W]}}, ctrl_move_diff};
      ctrl_move_ok <= (ctrl_move_sum <= ctrl_move_top) & (ctrl_move_sum >= ctrl_move_bottom);
    end
  end

  pcpm_sync_stat u_stat (
      .clk              (clk),
      .rst_n            (rst_n),
      .amp_verify_peak  (amp_verify_peak),
      .amp_verify_res   (amp_verify_res),
      .reg_hold_enable  (reg_hold_enable),
      .amp_hold_level   (amp_hold_level),
      .amp_quiet        (amp_quiet),
      .srch_inc_valid   (srch_inc_valid),
      .srch_inc_mark    (srch_inc_mark),
      .srch_peak_inc    (srch_peak_inc),
      .srch_res_inc     (srch_res_inc),
      .ctrl_tick        (ctrl_tick),
      .ctrl_track       (ctrl_state == PCPM_ACQ_TRACK),
      .ctrl_verify_start(ctrl_verify_start),
      .ctrl_dwell       (ctrl_dwell),
      .ctrl_count       (ctrl_count),
      .stat_window_ok   (ctrl_window_ok),
      .stat_loss        (ctrl_hold_fail)
  );

  // ==========================================================================
  // Hypothesis and resolver flag
  // ==========================================================================
  // Firm report before, in TRACK only. A good lock at the threshold Eb/N0 can
  // lose one window to noise, so a strong report right after a firm one is
  // not taken as a loss.
  reg                ctrl_res_firm_s1;
  reg                ctrl_res_firm_last;

  wire signed [24:0] ctrl_switch_neg = 25'sd0 - ctrl_switch_ext;
  wire               ctrl_res_excused = (ctrl_state == PCPM_ACQ_TRACK) & ctrl_res_firm_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_res_firm_s1   <= 1'b0;
      ctrl_res_firm_last <= 1'b0;
    end else begin
      ctrl_res_firm_s1 <= ~ctrl_res_against_s0 & (ctrl_res_lead_s0 <= ctrl_switch_neg);
      if (ctrl_state != PCPM_ACQ_TRACK) ctrl_res_firm_last <= 1'b0;
      else if (ctrl_res_valid_s1) ctrl_res_firm_last <= ctrl_res_firm_s1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_res_ok  <= 1'b1;
      sync_hyp_sel <= 1'b0;
    end else begin
      // A dwell other than the last is followed by four more slips, one whole
      // symbol, which swaps the parity of every later symbol. The hypothesis
      // found in it is therefore inverted.
      if (ctrl_state == PCPM_ACQ_SEARCH && ctrl_state_next == PCPM_ACQ_FINE) begin
        sync_hyp_sel <= ctrl_best_hyp ^ (ctrl_best_phase != LAST_DWELL);
      end else if (ctrl_enter_freq) begin
        sync_hyp_sel <= ~sync_hyp_sel;
      end else if (ctrl_enter_tstep && ctrl_step_count == 2'd1) begin
        // The second step returns to the symbols of the first one
        sync_hyp_sel <= ctrl_step_hyp;
      end else if (ctrl_hyp_switch) begin
        sync_hyp_sel <= ~sync_hyp_sel;
      end

      if (ctrl_enter_search || ctrl_enter_idle || ctrl_state_next == PCPM_ACQ_IDLE) begin
        ctrl_res_ok <= 1'b1;
      end else if (ctrl_hyp_switch) begin
        ctrl_res_ok <= 1'b1;
      end else if (ctrl_res_valid_s1) begin
        ctrl_res_ok <= ~ctrl_res_switch | ctrl_res_excused;
      end
    end
  end

  // ==========================================================================
  // Frequency average, drift check and loop history
  // ==========================================================================
  wire        ctrl_enter_track = ctrl_change & (ctrl_state_next == PCPM_ACQ_TRACK);
  wire [31:0] ctrl_freq_mean;
  wire [25:0] ctrl_tim_hist4;
  wire [31:0] ctrl_freq_hist4;

  pcpm_sync_freq u_freq (
      .clk(clk),
      .rst_n(rst_n),
      .nco_freq(nco_freq),
      .ctrl_tim_int(ctrl_tim_int),
      .ctrl_tick(ctrl_tick),
      .ctrl_fine_load(((ctrl_state == PCPM_ACQ_FINE) & (ctrl_state_next == PCPM_ACQ_PLL))
                      | ctrl_enter_freq),
      .ctrl_fine_word(ctrl_enter_freq ? ctrl_freq_step_word : ctrl_fine_word),
      .ctrl_avg_run     ((ctrl_state == PCPM_ACQ_PLL) | (ctrl_state == PCPM_ACQ_VERIFY)
                         | (ctrl_state == PCPM_ACQ_LOST)),
      .ctrl_verify_start(ctrl_verify_start),
      .ctrl_enter_track(ctrl_enter_track),
      .ctrl_track_tick((ctrl_state == PCPM_ACQ_TRACK) & ctrl_tick),
      .ctrl_change(ctrl_change),
      .freq_mean(ctrl_freq_mean),
      .freq_drift_ok(ctrl_drift_ok),
      .freq_drift_near(ctrl_drift_near),
      .freq_tim_oldest(ctrl_tim_hist4),
      .freq_word_oldest(ctrl_freq_hist4)
  );

  // ==========================================================================
  // Outputs
  // ==========================================================================
  wire ctrl_next_idle = ctrl_state_next == PCPM_ACQ_IDLE;
  wire ctrl_enter_fine = (ctrl_state_next == PCPM_ACQ_FINE) & (ctrl_state != PCPM_ACQ_FINE);
  wire ctrl_leave_fine = (ctrl_state == PCPM_ACQ_FINE) & (ctrl_state_next == PCPM_ACQ_PLL);
  wire ctrl_next_dwell = ~ctrl_change & (ctrl_state == PCPM_ACQ_SEARCH)
                       & (ctrl_srch_mode == SRCH_PICK) & ctrl_pick_step
                       & (ctrl_srch_index != LAST_DWELL);
  wire ctrl_search_stop = ctrl_enter_idle;
  wire ctrl_enter_lost = ctrl_change & (ctrl_state_next == PCPM_ACQ_LOST)
                       & (ctrl_state == PCPM_ACQ_TRACK);
  // A young lock restores its current mean, because its oldest copy still
  // carries the acquisition error of the integrator
  wire [25:0] ctrl_tim_restore = ctrl_tim_long ? ctrl_tim_hist4 : ctrl_tim_int;
  wire ctrl_next_pll = ctrl_state_next == PCPM_ACQ_PLL;
  wire ctrl_next_pll_keep = ctrl_next_pll & (ctrl_state == PCPM_ACQ_PLL) & ~ctrl_change;
  wire ctrl_next_fine = ctrl_state_next == PCPM_ACQ_FINE;
  wire ctrl_fll_pll = ctrl_next_pll_keep & ~ctrl_step_freq
                    & (ctrl_fll_on | (ctrl_tick & (ctrl_count_inc >= reg_fll_settle)));
  wire ctrl_next_verify = ctrl_state_next == PCPM_ACQ_VERIFY;
  wire ctrl_next_settle = ctrl_next_pll | ctrl_next_verify;
  wire ctrl_next_track = ctrl_state_next == PCPM_ACQ_TRACK;
  wire ctrl_next_lost = ctrl_state_next == PCPM_ACQ_LOST;
  reg  ctrl_lost_armed;
  reg  ctrl_lost_pull;
  reg  ctrl_lost_far;
  reg  ctrl_lost_young;
  wire ctrl_next_step = ctrl_state_next == PCPM_ACQ_STEP;
  wire signed [TIM_W:0] ctrl_lost_gap = $signed({ctrl_tim_int[TIM_W-1], ctrl_tim_int})
                                      - $signed({ctrl_tim_hist4[TIM_W-1], ctrl_tim_hist4});
  wire ctrl_next_loops = ctrl_next_pll | ctrl_next_verify | ctrl_next_track | ctrl_next_lost
                       | ctrl_next_step;

  wire ctrl_move_gap = ~ctrl_change & (ctrl_state == PCPM_ACQ_SEARCH)
                     & (ctrl_srch_mode == SRCH_PICK) & ctrl_pick_step
                     & (ctrl_srch_index != LAST_DWELL);
  wire ctrl_move_align = ~ctrl_change & (ctrl_state == PCPM_ACQ_SEARCH)
                       & (ctrl_srch_mode == SRCH_ALIGN) & ctrl_tick
                       & (ctrl_align_left != 2'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_state          <= PCPM_ACQ_IDLE;
      sync_dc_freeze      <= 1'b0;
      sync_pll_en         <= 1'b0;
      sync_gear           <= 1'b0;
      sync_freq_hold      <= 1'b0;
      sync_loop_clear     <= 1'b0;
      sync_srch_mode      <= GRID_OFF;
      sync_srch_start     <= 1'b0;
      sync_freq_load      <= 1'b0;
      sync_freq_word      <= 32'd0;
      sync_fll_en         <= 1'b0;
      sync_slip           <= 1'b0;
      sync_out_en         <= 1'b0;
      sync_lost           <= 1'b0;
      sync_ev_lock        <= 1'b0;
      sync_ev_lost        <= 1'b0;
      ctrl_det_clear      <= 1'b1;
      ctrl_tim_clear      <= 1'b1;
      ctrl_tim_load       <= 1'b0;
      ctrl_tim_load_value <= 26'd0;
      ctrl_tim_run        <= 1'b0;
      ctrl_lost_armed     <= 1'b0;
      ctrl_lost_pull      <= 1'b0;
      ctrl_lost_far       <= 1'b0;
      ctrl_lost_young     <= 1'b0;
    end else begin
      sync_state <= ctrl_state_next;
      sync_dc_freeze <= ctrl_next_loops;
      sync_pll_en <= ctrl_next_loops;
      sync_gear <= ctrl_next_track;
      // PLL and VERIFY after a frequency step hold the stepped word, because
      // under the wrong index phase both loops walk back to the alias
      sync_freq_hold <= ctrl_next_lost | ctrl_next_step | (ctrl_next_settle & ctrl_step_freq);
      sync_loop_clear <= ctrl_enter_idle | ctrl_enter_search;
      sync_srch_start <= ctrl_enter_search | ctrl_next_dwell | ctrl_enter_fine | ctrl_search_stop
                       | ctrl_leave_fine | ctrl_hyp_switch | ctrl_leave_step;
      if (ctrl_enter_search || ctrl_next_dwell) sync_srch_mode <= GRID_COARSE;
      else if (ctrl_enter_fine) sync_srch_mode <= GRID_FINE;
      else if (ctrl_search_stop) sync_srch_mode <= GRID_OFF;
      else if (ctrl_leave_fine || ctrl_hyp_switch || ctrl_leave_step) sync_srch_mode <= GRID_VERIFY;
      sync_freq_load <= ctrl_enter_fine | ctrl_leave_fine | ctrl_enter_track | ctrl_enter_lost
                      | ctrl_enter_freq;
      if (ctrl_enter_fine) sync_freq_word <= ctrl_coarse_word;
      else if (ctrl_enter_freq) sync_freq_word <= ctrl_freq_step_word;
      else if (ctrl_leave_fine) sync_freq_word <= ctrl_fine_word;
      else if (ctrl_enter_track) sync_freq_word <= ctrl_freq_mean;
      else if (ctrl_enter_lost) sync_freq_word <= ctrl_freq_hist4;
      sync_fll_en <= ctrl_fll_pll | (ctrl_next_verify & ~ctrl_step_freq) | ctrl_next_lost;
      sync_slip <= ctrl_move_gap | ctrl_move_align;
      sync_out_en <= ctrl_next_track;
      sync_lost <= ctrl_next_lost;
      sync_ev_lock <= ctrl_next_track & (ctrl_state != PCPM_ACQ_TRACK);
      sync_ev_lost <= ctrl_next_lost & (ctrl_state != PCPM_ACQ_LOST);
      ctrl_det_clear <= ctrl_next_idle | ctrl_enter_search;
      // A failed verify may leave the timing integrator walked by a wrong
      // lock, and a young restore can still hold the acquisition error, so
      // only the timeout of a settled LOST keeps its copy for the search
      ctrl_tim_clear <= ctrl_next_idle
                      | (ctrl_enter_search & (ctrl_restart | (ctrl_state != PCPM_ACQ_LOST) | ctrl_lost_young));
      ctrl_tim_load <= ctrl_enter_lost | ctrl_enter_step | ctrl_leave_step;
      if (ctrl_enter_lost) ctrl_tim_load_value <= ctrl_tim_restore;
      else if (ctrl_enter_freq) ctrl_tim_load_value <= ctrl_step_mean_s2;
      else if (ctrl_enter_step && ctrl_step_count == 2'd0) ctrl_tim_load_value <= ctrl_step_late_s2;
      else if (ctrl_enter_step) ctrl_tim_load_value <= ctrl_step_early_s2;
      else if (ctrl_leave_step) ctrl_tim_load_value <= ctrl_step_base;
      // A loss flagged by the statistic leaves the carrier lock high on
      // noise, so LOST runs the loop only once the lock has fallen and risen.
      // Only a young lock whose mean is still far from its oldest copy runs
      // it, because a signal that returns at a high Eb/N0 meets the gain
      // that the AGC raised through the dropout.
      ctrl_tim_run <= ctrl_next_fine | ctrl_next_pll | ctrl_next_verify | ctrl_next_track
                    | (ctrl_next_lost & ctrl_lost_pull & ctrl_lost_armed & ctrl_car_lock);
      if (ctrl_enter_lost) ctrl_lost_armed <= 1'b0;
      else if (!ctrl_car_lock) ctrl_lost_armed <= 1'b1;
      ctrl_lost_far <= (ctrl_lost_gap >= PULL_MIN) | (ctrl_lost_gap <= -PULL_MIN);
      if (ctrl_enter_lost) ctrl_lost_pull <= ~ctrl_tim_long & ctrl_lost_far;
      if (ctrl_enter_lost) ctrl_lost_young <= ~ctrl_tim_long;
    end
  end

endmodule

`default_nettype wire
