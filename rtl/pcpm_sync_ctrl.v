// ============================================================================
// pcpm_sync_ctrl.v : acquisition controller and symbol phase search
// ============================================================================

`default_nettype none

module pcpm_sync_ctrl (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        reg_enable,
    input  wire        reg_acq_restart,
    input  wire        reg_commit_acq,
    input  wire [15:0] reg_search_dwell,
    input  wire [15:0] reg_fll_dwell,
    input  wire [15:0] reg_pll_dwell,
    input  wire [15:0] reg_verify_win,
    input  wire [15:0] reg_lost_timeout,
    input  wire [15:0] reg_lost_win,
    input  wire [15:0] reg_res_switch,
    input  wire [15:0] reg_fll_settle,
    input  wire        ssp_srch_valid,
    input  wire [19:0] ssp_srch_a,
    input  wire [19:0] ssp_srch_b,
    input  wire        vit_res_valid,
    input  wire        vit_res_winner,
    input  wire [23:0] vit_res_margin,
    input  wire [15:0] nco_fll_err,
    input  wire        ctrl_car_lock,
    input  wire        ctrl_tim_lock,
    input  wire        ctrl_trl_lock,
    output reg  [ 2:0] sync_state,
    output reg         sync_dc_freeze,
    output reg         sync_fll_en,
    output reg         sync_pll_en,
    output reg         sync_gear,
    output reg         sync_freq_hold,
    output reg         sync_loop_clear,
    output reg         sync_slip,
    output reg         sync_hyp_sel,
    output reg         sync_out_en,
    output reg         sync_lost,
    output reg         sync_ev_lock,
    output reg         sync_ev_lost,
    output reg         ctrl_res_ok,
    output reg         ctrl_det_clear,
    output reg         ctrl_tim_run
);

  `include "pcpm_defs.vh"

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam [1:0] SRCH_GUARD = 2'd0;
  localparam [1:0] SRCH_DWELL = 2'd1;
  localparam [1:0] SRCH_PICK = 2'd2;
  localparam [1:0] SRCH_ALIGN = 2'd3;

  localparam [15:0] GUARD_TICKS = 16'd4;
  localparam [4:0] SETTLE_TICKS = 5'd16;
  localparam [1:0] LAST_DWELL = 2'd3;
  localparam integer SUM_W = 36;

  // ==========================================================================
  // Resolver report
  // ==========================================================================
  reg                ctrl_res_valid_s0;
  reg                ctrl_res_against_s0;
  reg signed  [24:0] ctrl_res_lead_s0;
  reg signed  [24:0] ctrl_res_ahead_s0;
  reg                ctrl_res_valid_s1;
  reg                ctrl_res_strong_s1;
  reg                ctrl_res_firm_s1;

  wire signed [24:0] ctrl_margin_ext = {vit_res_margin[23], vit_res_margin};
  wire signed [24:0] ctrl_switch_ext = {9'd0, reg_res_switch};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_res_valid_s0   <= 1'b0;
      ctrl_res_against_s0 <= 1'b0;
      ctrl_res_lead_s0    <= 25'sd0;
      ctrl_res_ahead_s0   <= 25'sd0;
      ctrl_res_valid_s1   <= 1'b0;
      ctrl_res_strong_s1  <= 1'b0;
      ctrl_res_firm_s1    <= 1'b0;
    end else begin
      ctrl_res_valid_s0   <= vit_res_valid;
      ctrl_res_against_s0 <= vit_res_winner != sync_hyp_sel;
      ctrl_res_lead_s0    <= sync_hyp_sel ? 25'sd0 - ctrl_margin_ext : ctrl_margin_ext;
      ctrl_res_ahead_s0   <= sync_hyp_sel ? ctrl_margin_ext : 25'sd0 - ctrl_margin_ext;
      ctrl_res_valid_s1   <= ctrl_res_valid_s0;
      ctrl_res_strong_s1  <= ctrl_res_against_s0 & (ctrl_res_lead_s0 >= ctrl_switch_ext);
      ctrl_res_firm_s1    <= ~ctrl_res_against_s0 & (ctrl_res_ahead_s0 >= ctrl_switch_ext);
    end
  end

  wire        ctrl_res_bad = ctrl_res_valid_s1 & ~ctrl_res_firm_s1;
  wire        ctrl_res_switch = ctrl_res_valid_s1 & ctrl_res_strong_s1;
  wire        ctrl_res_confirm = ctrl_res_valid_s1 & ctrl_res_firm_s1;
  wire        ctrl_res_found = ctrl_res_switch | ctrl_res_confirm;

  // ==========================================================================
  // Symbol tick
  // ==========================================================================
  reg         ctrl_tick;
  reg  [19:0] ctrl_srch_a_q;
  reg  [19:0] ctrl_srch_b_q;
  reg         ctrl_fll_below;
  wire [16:0] ctrl_fll_mag = nco_fll_err[15] ? 17'd0 - {1'b1, nco_fll_err} : {1'b0, nco_fll_err};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_tick      <= 1'b0;
      ctrl_srch_a_q  <= 20'd0;
      ctrl_srch_b_q  <= 20'd0;
      ctrl_fll_below <= 1'b0;
    end else begin
      ctrl_tick      <= ssp_srch_valid;
      ctrl_fll_below <= ctrl_fll_mag < {1'b0, reg_fll_settle};
      if (ssp_srch_valid) begin
        ctrl_srch_a_q <= ssp_srch_a;
        ctrl_srch_b_q <= ssp_srch_b;
      end
    end
  end

  // ==========================================================================
  // Lock flags
  // ==========================================================================
  wire [      2:0] ctrl_flags = {ctrl_trl_lock, ctrl_tim_lock, ctrl_car_lock};
  reg  [      2:0] ctrl_flags_prev;
  wire             ctrl_flags_all = &ctrl_flags;
  wire             ctrl_flags_fall = |(ctrl_flags_prev & ~ctrl_flags);

  // ==========================================================================
  // Registers
  // ==========================================================================
  reg  [      2:0] ctrl_state;
  reg  [      2:0] ctrl_state_next;
  reg  [     15:0] ctrl_count;
  reg  [     15:0] ctrl_lost_count;
  reg              ctrl_lost_verify;
  reg              ctrl_verify_ok;
  reg  [      1:0] ctrl_srch_mode;
  reg  [      1:0] ctrl_srch_index;
  reg              ctrl_pick_step;
  reg  [SUM_W-1:0] ctrl_sum_a;
  reg  [SUM_W-1:0] ctrl_sum_b;
  reg  [SUM_W-1:0] ctrl_cand;
  reg              ctrl_cand_hyp;
  reg  [SUM_W-1:0] ctrl_best;
  reg  [      1:0] ctrl_best_phase;
  reg              ctrl_best_hyp;
  reg  [      1:0] ctrl_align_left;
  reg  [      4:0] ctrl_settle_run;

  wire             ctrl_restart = reg_acq_restart | reg_commit_acq;

  // ==========================================================================
  // Dwell ends
  // ==========================================================================
  reg  [     15:0] ctrl_dwell;
  wire [     15:0] ctrl_count_inc = ctrl_count + 1'b1;
  wire [     15:0] ctrl_lost_inc = ctrl_lost_count + 1'b1;

  always @* begin
    case (ctrl_state)
      PCPM_ACQ_SEARCH: ctrl_dwell = (ctrl_srch_mode == SRCH_GUARD) ? GUARD_TICKS : reg_search_dwell;
      PCPM_ACQ_FLL: ctrl_dwell = reg_fll_dwell;
      PCPM_ACQ_PLL: ctrl_dwell = reg_pll_dwell;
      PCPM_ACQ_VERIFY: ctrl_dwell = reg_verify_win;
      PCPM_ACQ_LOST: ctrl_dwell = reg_lost_win;
      default: ctrl_dwell = 16'd0;
    endcase
  end

  wire ctrl_dwell_end = ctrl_tick & (ctrl_count_inc >= ctrl_dwell);
  wire ctrl_lost_end = ctrl_tick & (ctrl_lost_inc >= reg_lost_timeout);

  // FLL settling
  wire ctrl_fll_settled = ctrl_tick & ctrl_fll_below & (ctrl_settle_run + 1'b1 >= SETTLE_TICKS);

  // Verify outcome
  wire ctrl_verify_keep = ctrl_verify_ok & ~ctrl_flags_fall & ~ctrl_res_bad;
  wire ctrl_verify_pass = ctrl_verify_keep & ctrl_flags_all;

  // Search pick
  wire ctrl_pick_better = (ctrl_srch_index == 2'd0) | (ctrl_cand > ctrl_best);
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
            ctrl_state_next = PCPM_ACQ_FLL;
          end
        end
        PCPM_ACQ_FLL: begin
          if (ctrl_dwell_end || ctrl_fll_settled || ctrl_res_found) ctrl_state_next = PCPM_ACQ_PLL;
        end
        PCPM_ACQ_PLL: begin
          if (ctrl_dwell_end) ctrl_state_next = PCPM_ACQ_VERIFY;
        end
        PCPM_ACQ_VERIFY: begin
          if (ctrl_res_switch) ctrl_state_next = PCPM_ACQ_PLL;
          else if (ctrl_dwell_end && ctrl_verify_pass) ctrl_state_next = PCPM_ACQ_TRACK;
          else if (ctrl_dwell_end) ctrl_state_next = PCPM_ACQ_SEARCH;
        end
        PCPM_ACQ_TRACK: begin
          if (!ctrl_flags_all) ctrl_state_next = PCPM_ACQ_LOST;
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

  // ==========================================================================
  // Sequencing
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_state       <= PCPM_ACQ_IDLE;
      ctrl_count       <= 16'd0;
      ctrl_lost_count  <= 16'd0;
      ctrl_lost_verify <= 1'b0;
      ctrl_srch_mode   <= SRCH_GUARD;
      ctrl_srch_index  <= 2'd0;
      ctrl_pick_step   <= 1'b0;
      ctrl_best_phase  <= 2'd0;
      ctrl_align_left  <= 2'd0;
      ctrl_settle_run  <= 5'd0;
    end else begin
      ctrl_state <= ctrl_state_next;
      if (ctrl_change) begin
        ctrl_count       <= 16'd0;
        ctrl_lost_count  <= 16'd0;
        ctrl_lost_verify <= 1'b0;
        ctrl_srch_mode   <= SRCH_GUARD;
        ctrl_srch_index  <= 2'd0;
        ctrl_pick_step   <= 1'b0;
        ctrl_settle_run  <= 5'd0;
      end else begin
        case (ctrl_state)

          // Phase search
          PCPM_ACQ_SEARCH: begin
            case (ctrl_srch_mode)
              SRCH_GUARD: begin
                if (ctrl_dwell_end) begin
                  ctrl_count     <= 16'd0;
                  ctrl_srch_mode <= SRCH_DWELL;
                end else if (ctrl_tick) begin
                  ctrl_count <= ctrl_count_inc;
                end
              end
              SRCH_DWELL: begin
                if (ctrl_tick) ctrl_count <= ctrl_count_inc;
                if (ctrl_dwell_end) begin
                  ctrl_srch_mode <= SRCH_PICK;
                  ctrl_pick_step <= 1'b0;
                end
              end
              SRCH_PICK: begin
                if (!ctrl_pick_step) begin
                  ctrl_pick_step <= 1'b1;
                end else begin
                  ctrl_best_phase <= ctrl_pick_phase;
                  ctrl_count      <= 16'd0;
                  if (ctrl_srch_index == LAST_DWELL) begin
                    ctrl_align_left <= ctrl_pick_phase + 2'd1;
                    ctrl_srch_mode  <= SRCH_ALIGN;
                  end else begin
                    ctrl_srch_index <= ctrl_srch_index + 2'd1;
                    ctrl_srch_mode  <= SRCH_GUARD;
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

          // Frequency settling
          PCPM_ACQ_FLL: begin
            if (ctrl_tick) begin
              ctrl_count <= ctrl_count_inc;
              if (!ctrl_fll_below) ctrl_settle_run <= 5'd0;
              else if (ctrl_settle_run != SETTLE_TICKS) ctrl_settle_run <= ctrl_settle_run + 1'b1;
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

          default: begin
            if (ctrl_tick) ctrl_count <= ctrl_count_inc;
          end
        endcase
      end
    end
  end

  // ==========================================================================
  // Search metrics
  // ==========================================================================
  // These registers leave out the state-change term to keep it off their
  // enables. Every entry to SEARCH starts with a guard that empties the sums
  // and a first dwell that always replaces the best, so an update in the
  // clock of a state change is never used.
  wire ctrl_in_search = ctrl_state == PCPM_ACQ_SEARCH;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_sum_a    <= {SUM_W{1'b0}};
      ctrl_sum_b    <= {SUM_W{1'b0}};
      ctrl_cand     <= {SUM_W{1'b0}};
      ctrl_cand_hyp <= 1'b0;
      ctrl_best     <= {SUM_W{1'b0}};
      ctrl_best_hyp <= 1'b0;
    end else if (ctrl_in_search) begin
      if (ctrl_srch_mode == SRCH_GUARD) begin
        ctrl_sum_a <= {SUM_W{1'b0}};
        ctrl_sum_b <= {SUM_W{1'b0}};
      end else if (ctrl_srch_mode == SRCH_DWELL && ctrl_tick) begin
        ctrl_sum_a <= ctrl_sum_a + {{(SUM_W - 20) {1'b0}}, ctrl_srch_a_q};
        ctrl_sum_b <= ctrl_sum_b + {{(SUM_W - 20) {1'b0}}, ctrl_srch_b_q};
      end
      if (ctrl_srch_mode == SRCH_PICK && !ctrl_pick_step) begin
        ctrl_cand     <= (ctrl_sum_b > ctrl_sum_a) ? ctrl_sum_b : ctrl_sum_a;
        ctrl_cand_hyp <= ctrl_sum_b > ctrl_sum_a;
      end
      if (ctrl_srch_mode == SRCH_PICK && ctrl_pick_step && ctrl_pick_better) begin
        ctrl_best     <= ctrl_cand;
        ctrl_best_hyp <= ctrl_cand_hyp;
      end
    end
  end

  // ==========================================================================
  // Verify bookkeeping
  // ==========================================================================
  wire ctrl_verify_start = (ctrl_change & (ctrl_state_next == PCPM_ACQ_VERIFY))
                         | (~ctrl_change & (ctrl_state == PCPM_ACQ_LOST)
                            & ctrl_dwell_end & ~ctrl_lost_verify);

  wire ctrl_hyp_switch = (ctrl_state == PCPM_ACQ_VERIFY && ctrl_state_next == PCPM_ACQ_PLL)
                       | (ctrl_state == PCPM_ACQ_FLL && ctrl_state_next == PCPM_ACQ_PLL
                          && ctrl_res_switch)
                       | (ctrl_state == PCPM_ACQ_PLL && ctrl_state_next == PCPM_ACQ_PLL
                          && ctrl_res_switch && !ctrl_restart);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_verify_ok  <= 1'b0;
      ctrl_flags_prev <= 3'd0;
      ctrl_res_ok     <= 1'b1;
      sync_hyp_sel    <= 1'b0;
    end else begin
      ctrl_flags_prev <= ctrl_flags;
      if (ctrl_verify_start) ctrl_verify_ok <= 1'b1;
      else ctrl_verify_ok <= ctrl_verify_keep;

      // A dwell other than the last is followed by four more slips, one whole
      // symbol, which swaps the parity of every later symbol. The hypothesis
      // found in it is therefore inverted.
      if (ctrl_state == PCPM_ACQ_SEARCH && ctrl_state_next == PCPM_ACQ_FLL) begin
        sync_hyp_sel <= ctrl_best_hyp ^ (ctrl_best_phase != LAST_DWELL);
      end else if (ctrl_hyp_switch) begin
        sync_hyp_sel <= ~sync_hyp_sel;
      end

      if (ctrl_enter_search || ctrl_enter_idle || ctrl_state_next == PCPM_ACQ_IDLE) begin
        ctrl_res_ok <= 1'b1;
      end else if (ctrl_hyp_switch) begin
        ctrl_res_ok <= 1'b1;
      end else if (ctrl_res_valid_s1) begin
        ctrl_res_ok <= ~ctrl_res_switch;
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  wire ctrl_next_idle = ctrl_state_next == PCPM_ACQ_IDLE;
  wire ctrl_next_search = ctrl_state_next == PCPM_ACQ_SEARCH;
  wire ctrl_next_fll = ctrl_state_next == PCPM_ACQ_FLL;
  wire ctrl_next_pll = ctrl_state_next == PCPM_ACQ_PLL;
  wire ctrl_next_verify = ctrl_state_next == PCPM_ACQ_VERIFY;
  wire ctrl_next_track = ctrl_state_next == PCPM_ACQ_TRACK;
  wire ctrl_next_lost = ctrl_state_next == PCPM_ACQ_LOST;
  wire ctrl_next_loops = ctrl_next_pll | ctrl_next_verify | ctrl_next_track | ctrl_next_lost;

  wire ctrl_slip_gap = ~ctrl_change & (ctrl_state == PCPM_ACQ_SEARCH)
                     & (ctrl_srch_mode == SRCH_PICK) & ctrl_pick_step
                     & (ctrl_srch_index != LAST_DWELL);
  wire ctrl_slip_align = ~ctrl_change & (ctrl_state == PCPM_ACQ_SEARCH)
                       & (ctrl_srch_mode == SRCH_ALIGN) & ctrl_tick
                       & (ctrl_align_left != 2'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_state      <= PCPM_ACQ_IDLE;
      sync_dc_freeze  <= 1'b0;
      sync_fll_en     <= 1'b0;
      sync_pll_en     <= 1'b0;
      sync_gear       <= 1'b0;
      sync_freq_hold  <= 1'b0;
      sync_loop_clear <= 1'b0;
      sync_slip       <= 1'b0;
      sync_out_en     <= 1'b0;
      sync_lost       <= 1'b0;
      sync_ev_lock    <= 1'b0;
      sync_ev_lost    <= 1'b0;
      ctrl_det_clear  <= 1'b1;
      ctrl_tim_run    <= 1'b0;
    end else begin
      sync_state      <= ctrl_state_next;
      sync_dc_freeze  <= ctrl_next_loops;
      sync_fll_en     <= ctrl_next_search | ctrl_next_fll;
      sync_pll_en     <= ctrl_next_loops;
      sync_gear       <= ctrl_next_track;
      sync_freq_hold  <= ctrl_next_lost;
      sync_loop_clear <= ctrl_enter_idle | ctrl_enter_search;
      sync_slip       <= ctrl_slip_gap | ctrl_slip_align;
      sync_out_en     <= ctrl_next_track;
      sync_lost       <= ctrl_next_lost;
      sync_ev_lock    <= ctrl_next_track & (ctrl_state != PCPM_ACQ_TRACK);
      sync_ev_lost    <= ctrl_next_lost & (ctrl_state != PCPM_ACQ_LOST);
      ctrl_det_clear  <= ctrl_next_idle | ctrl_enter_search;
      ctrl_tim_run    <= ctrl_next_pll | ctrl_next_verify | ctrl_next_track;
    end
  end

endmodule

`default_nettype wire
