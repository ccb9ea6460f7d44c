// ============================================================================
// tb_sync.sv : pcpm_sync unit testbench
// ============================================================================

module tb_sync;

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int SYMBOL_CLOCKS = 20;
  localparam int DEC_OFFSET = 7;
  localparam int METRIC_OFFSET = 9;
  localparam int RES_OFFSET = 11;
  localparam int RES_PERIOD = 64;
  localparam int INC_OFFSET = 16;
  localparam int HISTORY_TICKS = 64;
  localparam int GUARD_TICKS = 8;
  localparam int TRUE_COARSE = 5;
  localparam int TRUE_FINE = 9;

  localparam logic [2:0] IDLE = 3'd0;
  localparam logic [2:0] SEARCH = 3'd1;
  localparam logic [2:0] FINE = 3'd2;
  localparam logic [2:0] PLL = 3'd3;
  localparam logic [2:0] VERIFY = 3'd4;
  localparam logic [2:0] TRACK = 3'd5;
  localparam logic [2:0] LOST = 3'd6;
  localparam logic [2:0] STEP = 3'd7;

  localparam int STEP_LATE_TICKS = 96;
  localparam int STEP_TARGET = 85;

  localparam longint CORR_MAX = 33554431;
  localparam longint CORR_MIN = -33554432;

  // ==========================================================================
  // Clock, reset and registers
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // Cycle watchdog, well above the clocks of every case together
  localparam longint WATCHDOG_CYCLES = 64'd4_000_000;
  longint watchdog_cycles = 0;

  always @(posedge clk) begin
    watchdog_cycles <= watchdog_cycles + 1;
    if (watchdog_cycles >= WATCHDOG_CYCLES)
      $fatal(1, "tb_sync: cycle watchdog at %0d cycles", watchdog_cycles);
  end

  logic        reg_enable = 1'b0;
  logic        reg_acq_restart = 1'b0;
  logic        reg_commit_acq = 1'b0;
  logic [ 1:0] reg_index_pair = 2'd0;
  logic [ 4:0] reg_tim_kp_acq = 5'd5;
  logic [ 4:0] reg_tim_ki_acq = 5'd12;
  logic [ 4:0] reg_tim_kp_trk = 5'd7;
  logic [ 4:0] reg_tim_ki_trk = 5'd16;
  logic        reg_tim_info_en = 1'b1;
  logic [ 2:0] reg_tim_info_run = 3'd2;
  logic [ 2:0] reg_tim_info_shift = 3'd3;
  logic [15:0] reg_search_dwell = 16'd16;
  logic [15:0] reg_fine_dwell = 16'd40;
  logic [15:0] reg_coarse_step = 16'd393;
  logic [15:0] reg_fine_step = 16'd66;
  logic [15:0] reg_pll_dwell = 16'd40;
  logic [15:0] reg_verify_win = 16'd64;
  logic [15:0] reg_lost_timeout = 16'd300;
  logic [15:0] reg_lost_win = 16'd32;
  logic [ 3:0] reg_car_win = 4'd4;
  logic [ 3:0] reg_tim_win = 4'd4;
  logic [ 3:0] reg_trl_win = 4'd4;
  logic [15:0] reg_car_on = 16'h2000;
  logic [15:0] reg_car_off = 16'h1000;
  logic [15:0] reg_tim_on = 16'h3000;
  logic [15:0] reg_tim_off = 16'h4000;
  logic [15:0] reg_trl_on = 16'h2000;
  logic [15:0] reg_trl_off = 16'h1000;
  logic [15:0] reg_res_switch = 16'h4000;
  logic [15:0] reg_verify_peak = 16'd320;
  logic [15:0] reg_verify_res = 16'd384;
  logic        reg_hold_enable = 1'b1;
  logic [ 3:0] reg_hold_level = 4'd7;
  logic [15:0] reg_fll_settle = 16'd8;
  logic        reg_step_enable = 1'b1;
  logic [31:0] reg_farrow_step = 32'h5000_0000;
  logic        fs_hunt_long = 1'b0;
  logic        fs_frame_locked = 1'b0;
  logic        fs_alias_held = 1'b0;
  logic        fs_frames_held = 1'b0;

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic        ssp_dec_valid = 1'b0;
  logic [ 3:0] ssp_dec_pair = '0;
  logic        mf_dec_valid = 1'b0;
  logic [ 3:0] mf_dec_phase = '0;
  logic [17:0] ssp_yon_re = '0;
  logic [17:0] ssp_yon_im = '0;
  logic [17:0] ssp_ye_re = '0;
  logic [17:0] ssp_ye_im = '0;
  logic [17:0] ssp_yl_re = '0;
  logic [17:0] ssp_yl_im = '0;
  logic        ssp_srch_valid = 1'b0;
  logic        srch_done = 1'b0;
  logic [ 3:0] srch_index = '0;
  logic        srch_hyp = 1'b0;
  logic [35:0] srch_contrast = '0;
  logic        srch_inc_valid = 1'b0;
  logic [19:0] srch_peak_inc = '0;
  logic [19:0] srch_res_inc = '0;
  logic [31:0] nco_freq = '0;
  logic        vit_res_valid = 1'b0;
  logic        vit_res_winner = 1'b0;
  logic [23:0] vit_res_margin = '0;
  logic        vit_metric_valid = 1'b0;
  logic [19:0] vit_metric_inc = '0;
  logic        ssp_dec_blank = 1'b0;
  logic        ssp_rot_valid = 1'b0;
  logic [ 7:0] ssp_rot_sym_id = '0;
  logic        ssp_rot_blank = 1'b0;
  logic        srch_inc_blank = 1'b0;
  logic [ 7:0] vit_metric_sym_id = '0;

  wire  [ 2:0] sync_state;
  wire         sync_dc_freeze;
  wire         sync_pll_en;
  wire         sync_gear;
  wire         sync_freq_hold;
  wire         sync_loop_clear;
  wire  [ 1:0] sync_srch_mode;
  wire         sync_srch_start;
  wire         sync_freq_load;
  wire  [31:0] sync_freq_word;
  wire         sync_fll_en;
  wire         sync_alias_mark;
  wire [ 8:0]  sync_scale_mant;
  wire [ 1:0]  sync_scale_exp;
  wire  [25:0] sync_timing_corr;
  wire  [31:0] sync_timing_int;
  wire         sync_slip;
  wire         sync_hyp_sel;
  wire         sync_out_en;
  wire         sync_lost;
  wire         sync_carrier_lock;
  wire         sync_timing_lock;
  wire         sync_trellis_lock;
  wire         sync_ev_lock;
  wire         sync_ev_lost;

  pcpm_sync dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .reg_enable       (reg_enable),
      .reg_acq_restart  (reg_acq_restart),
      .reg_commit_acq   (reg_commit_acq),
      .reg_index_pair   (reg_index_pair),
      .reg_tim_kp_acq   (reg_tim_kp_acq),
      .reg_tim_ki_acq   (reg_tim_ki_acq),
      .reg_tim_kp_trk   (reg_tim_kp_trk),
      .reg_tim_ki_trk   (reg_tim_ki_trk),
      .reg_coarse_step  (reg_coarse_step),
      .reg_fine_step    (reg_fine_step),
      .reg_pll_dwell    (reg_pll_dwell),
      .reg_verify_win   (reg_verify_win),
      .reg_lost_timeout (reg_lost_timeout),
      .reg_lost_win     (reg_lost_win),
      .reg_car_win      (reg_car_win),
      .reg_tim_win      (reg_tim_win),
      .reg_trl_win      (reg_trl_win),
      .reg_car_on       (reg_car_on),
      .reg_car_off      (reg_car_off),
      .reg_tim_on       (reg_tim_on),
      .reg_tim_off      (reg_tim_off),
      .reg_trl_on       (reg_trl_on),
      .reg_trl_off      (reg_trl_off),
      .reg_res_switch   (reg_res_switch),
      .reg_verify_peak  (reg_verify_peak),
      .reg_verify_res   (reg_verify_res),
      .reg_hold_enable  (reg_hold_enable),
      .reg_hold_level   (reg_hold_level),
      .reg_fll_settle   (reg_fll_settle),
      .reg_tim_info_en  (reg_tim_info_en),
      .reg_tim_info_run (reg_tim_info_run),
      .reg_tim_info_shift(reg_tim_info_shift),
      .reg_step_enable  (reg_step_enable),
      .reg_cic_factor    (7'd1),
      .reg_hb_mode       (2'd0),
      .reg_farrow_step_hi(reg_farrow_step[31:8]),
      .fs_hunt_long     (fs_hunt_long),
      .fs_frame_locked  (fs_frame_locked),
      .fs_alias_held    (fs_alias_held),
      .fs_frames_held   (fs_frames_held),
      .qm_pn_sync       (1'b0),
      .ssp_dec_valid    (ssp_dec_valid),
      .ssp_dec_pair     (ssp_dec_pair),
      .ssp_yon_re       (ssp_yon_re),
      .ssp_yon_im       (ssp_yon_im),
      .ssp_ye_re        (ssp_ye_re),
      .ssp_ye_im        (ssp_ye_im),
      .ssp_yl_re        (ssp_yl_re),
      .ssp_yl_im        (ssp_yl_im),
      .ssp_dec_blank    (ssp_dec_blank),
      .mf_dec_valid     (mf_dec_valid),
      .mf_dec_phase     (mf_dec_phase),
      .ssp_srch_valid   (ssp_srch_valid),
      .ssp_rot_valid    (ssp_rot_valid),
      .ssp_rot_sym_id   (ssp_rot_sym_id),
      .ssp_rot_blank    (ssp_rot_blank),
      .srch_done        (srch_done),
      .srch_index       (srch_index),
      .srch_hyp         (srch_hyp),
      .srch_contrast    (srch_contrast),
      .srch_inc_valid   (srch_inc_valid),
      .srch_peak_inc    (srch_peak_inc),
      .srch_res_inc     (srch_res_inc),
      .srch_inc_blank   (srch_inc_blank),
      .nco_freq         (nco_freq),
      .vit_res_valid    (vit_res_valid),
      .vit_res_winner   (vit_res_winner),
      .vit_res_margin   (vit_res_margin),
      .vit_metric_valid (vit_metric_valid),
      .vit_metric_inc   (vit_metric_inc),
      .vit_metric_sym_id(vit_metric_sym_id),
      .sync_state       (sync_state),
      .sync_dc_freeze   (sync_dc_freeze),
      .sync_pll_en      (sync_pll_en),
      .sync_gear        (sync_gear),
      .sync_freq_hold   (sync_freq_hold),
      .sync_loop_clear  (sync_loop_clear),
      .sync_srch_mode   (sync_srch_mode),
      .sync_srch_start  (sync_srch_start),
      .sync_freq_load   (sync_freq_load),
      .sync_freq_word   (sync_freq_word),
      .sync_fll_en      (sync_fll_en),
      .sync_alias_mark  (sync_alias_mark),
      .sync_scale_mant  (sync_scale_mant),
      .sync_scale_exp   (sync_scale_exp),
      .sync_timing_corr (sync_timing_corr),
      .sync_timing_int  (sync_timing_int),
      .sync_slip        (sync_slip),
      .sync_hyp_sel     (sync_hyp_sel),
      .sync_out_en      (sync_out_en),
      .sync_lost        (sync_lost),
      .sync_carrier_lock(sync_carrier_lock),
      .sync_timing_lock (sync_timing_lock),
      .sync_trellis_lock(sync_trellis_lock),
      .sync_ev_lock     (sync_ev_lock),
      .sync_ev_lost     (sync_ev_lost)
  );

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================
  int passed = 0;
  int failed = 0;
  int case_errors = 0;

  function automatic void note_error(string what);
    case_errors++;
    if (case_errors <= 6) $display("  error at %0t: %s", $time, what);
  endfunction

  task automatic finish_case(string name);
    if (case_errors == 0) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, case_errors);
    end
    case_errors = 0;
  endtask

  logic [31:0] rng_state = seeded_state(32'h0BAD_5EED);
  // Stimulus seed from +SEED, as the top-level testbench takes it
  function automatic int unsigned seeded_state(int unsigned base);
    int unsigned seed = 1;
    int unsigned mixed;
    void'($value$plusargs("SEED=%d", seed));
    mixed = base ^ ((seed - 1) * 32'h9E37_79B9);
    return (mixed == 0) ? base : mixed;
  endfunction

  function automatic int rnd(int span);
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return int'(rng_state % 32'(2 * span + 1)) - span;
  endfunction

  // ==========================================================================
  // Synthetic channel
  // ==========================================================================
  // The signal is good when the tb says so and the symbol phase reached by
  // the slips equals the true phase. The trellis also wants the right
  // hypothesis. The search stub favours search_hyp at the true phase.
  bit signal_on = 1'b1;
  int true_phase = 2;
  bit true_hyp = 1'b1;
  bit search_hyp = 1'b1;
  int slips = 0;
  int tick_count = 0;
  int symbol_clock = 0;
  int res_count = 0;
  int timing_bias = 0;
  bit timing_bias_on = 1'b0;
  int carrier_level = 0;
  bit carrier_level_on = 1'b0;

  // Amplitude mean and threshold scale. The other cases take the verify
  // thresholds as written, with the scale held at 1.0; case_amp_scale
  // releases it and drives on-time values around amp_level in TRACK, with
  // one in 97 at full scale, and the model below follows the mean.
  localparam logic [16:0] SCALE_ONE = 17'd32768;
  localparam int AMP_MAG_MAX = 65535;
  localparam int AMP_GEAR_FIRST = 6;
  localparam int AMP_GEAR_LAST = 12;
  localparam int AMP_FRAC = 12;
  bit amp_pattern_on = 1'b0;
  int amp_level = 30000;
  int amp_span = 3000;
  longint amp_mean_model = 0;
  int amp_gear_model = 0;
  int amp_gear_count_model = 0;

  function automatic longint amp_ref_model(logic [1:0] pair);
    case (pair)
      2'd1: return 25008;
      2'd2: return 23826;
      default: return 25378;
    endcase
  endfunction

  function automatic longint amp_recip_model(logic [1:0] pair);
    case (pair)
      2'd1: return 42936;
      2'd2: return 45066;
      default: return 42310;
    endcase
  endfunction

  always @(posedge clk) begin
    if (sync_state != TRACK || reg_acq_restart || reg_commit_acq) begin
      amp_mean_model       = amp_ref_model(reg_index_pair) <<< AMP_FRAC;
      amp_gear_model       = AMP_GEAR_FIRST;
      amp_gear_count_model = 0;
    end else if (ssp_dec_valid && !ssp_dec_blank && sync_state == TRACK) begin
      automatic longint re = $signed(ssp_yon_re);
      automatic longint im = $signed(ssp_yon_im);
      automatic longint larger, smaller, mag, diff;
      re      = (re < 0) ? -re : re;
      im      = (im < 0) ? -im : im;
      larger  = (re > im) ? re : im;
      smaller = (re > im) ? im : re;
      mag     = larger + (smaller >>> 1);
      if (mag > AMP_MAG_MAX) mag = AMP_MAG_MAX;
      diff = (mag <<< AMP_FRAC) - amp_mean_model;
      amp_mean_model = amp_mean_model + (diff >>> amp_gear_model);
      if (amp_gear_model != AMP_GEAR_LAST) begin
        if (amp_gear_count_model == (1 << amp_gear_model) - 1) begin
          amp_gear_model       = amp_gear_model + 1;
          amp_gear_count_model = 0;
        end else begin
          amp_gear_count_model = amp_gear_count_model + 1;
        end
      end
    end
  end
  int metric_level = 0;
  bit metric_level_on = 1'b0;

  // Decided symbols: 0 random, 1 constant, 2 alternating
  int pair_mode = 0;
  logic [1:0] pair_last = 2'd0;
  logic [1:0] pair_first = 2'd0;

  function automatic bit phase_ok();
    return signal_on && ((slips % 4) == true_phase);
  endfunction

  // Four slips move the symbols by one, which swaps their parity and so the
  // hypothesis that fits them
  function automatic bit want_hyp();
    return true_hyp ^ ((slips / 4) % 2 == 1);
  endfunction

  // Weak reports from the resolver only, whatever the signal
  bit res_quiet = 1'b0;

  // Scripted reports, each the lead L of the other hypothesis
  int res_script[$];
  // Strong reports against the current selection, whatever the signal
  bit res_alternate = 1'b0;

  always @(posedge clk) begin
    if (rst_n && sync_slip) slips <= slips + 1;
  end

  logic [1:0] stub_mode = 2'd0;
  bit         stub_hyp_sel = 1'b0;

  // Verify increments: the margins over the thresholds on a good lock of the
  // latched hypothesis, a poor statistic otherwise
  int peak_margin = 200;
  int res_margin = 200;

  function automatic int hold_level();
    return ((int'(reg_verify_peak) + int'(reg_verify_res)) * int'(reg_hold_level)) >>> 4;
  endfunction

  // Increments of a set sum in TRACK, for the hold test. The pattern leads
  // the level by hold_part_lead on TRACK ticks hold_lead_phase mod 32, by
  // hold_first on the first tick and by -1 elsewhere.
  bit hold_values_on = 1'b0;
  int hold_sum = 0;
  int hold_peak = 0;
  bit hold_pattern_on = 1'b0;
  int hold_first = 0;
  int hold_part_lead = 31;
  int hold_lead_phase = 0;
  int hold_mark_tick = 192;
  int hold_mark_clock = -1;
  int track_ticks = 0;
  int inc_offset = INC_OFFSET;

  // Clip of the loss increment. One increment per part is clip_big, and
  // the others lead the level by clip_rest.
  bit clip_pattern_on = 1'b0;
  int clip_big = 0;
  int clip_rest = 0;

  function automatic int clip_limit();
    return 4 * (int'(reg_verify_peak) + int'(reg_verify_res));
  endfunction

  // Verify tail. Increments well above the thresholds in the first 64
  // ticks of a 128-tick window, then at the hold level, each leading it by
  // tail_lead on VERIFY tick tail_lead_tick.
  bit tail_pattern_on = 1'b0;
  int verify_ticks = 0;
  int tail_lead_tick = 64;
  int tail_lead = 0;
  int clock_count = 0;

  always @(posedge clk) clock_count <= clock_count + 1;

  // Survivor phases of a decided stream of period eight that advances by
  // alias_advance every eight symbols
  bit alias_on = 1'b0;
  int alias_index = 0;
  int alias_advance = 0;

  // Blank marks on every symbol while mark_all is set
  bit mark_all = 1'b0;
  logic [7:0] mark_tag = '0;

  always @(negedge clk) begin
    srch_inc_valid   = 1'b0;
    ssp_srch_valid   = 1'b0;
    ssp_dec_valid    = 1'b0;
    vit_metric_valid = 1'b0;
    vit_res_valid    = 1'b0;
    ssp_rot_valid    = 1'b0;
    ssp_dec_blank    = 1'b0;
    srch_inc_blank   = 1'b0;
    symbol_clock     = (symbol_clock + 1) % SYMBOL_CLOCKS;
    if (symbol_clock == 0) begin
      mark_tag       = mark_tag + 8'd1;
      ssp_rot_valid  = 1'b1;
      ssp_rot_sym_id = mark_tag;
      ssp_rot_blank  = mark_all;
      ssp_srch_valid = 1'b1;
      track_ticks = (sync_state == TRACK) ? track_ticks + 1 : 0;
      verify_ticks = (sync_state == VERIFY) ? verify_ticks + 1 : 0;
      if (track_ticks == hold_mark_tick) hold_mark_clock = clock_count;
    end
    mf_dec_valid = 1'b0;
    if (symbol_clock == DEC_OFFSET && alias_on) begin
      alias_index  = (alias_index + 1) % 8;
      mf_dec_valid = 1'b1;
      mf_dec_phase = mf_dec_phase + ((alias_index == 0) ? 4'(alias_advance) : 4'd0);
    end
    if (symbol_clock == DEC_OFFSET) begin
      ssp_dec_valid = 1'b1;
      ssp_dec_blank = mark_all;
      if (phase_ok()) begin
        ssp_yon_re = 18'(20000 + rnd(500));
        ssp_yon_im = 18'(rnd(1000));
        ssp_ye_re  = 18'(10000 + rnd(500));
        ssp_yl_re  = 18'(10000 + rnd(500));
      end else begin
        ssp_yon_re = 18'(rnd(20000));
        ssp_yon_im = 18'(rnd(20000));
        ssp_ye_re  = 18'((tick_count % 2) ? 20000 : -20000);
        ssp_yl_re  = 18'((tick_count % 2) ? -20000 : 20000);
      end
      if (amp_pattern_on) begin
        ssp_yon_re = 18'((tick_count % 97 == 0) ? 131071 : amp_level + rnd(amp_span));
        ssp_yon_im = 18'(rnd(amp_span));
      end
      if (carrier_level_on) begin
        ssp_yon_re = 18'(carrier_level + 100);
        ssp_yon_im = 18'((tick_count % 2) ? 100 : -100);
      end
      if (timing_bias_on) begin
        ssp_ye_re = 18'(-timing_bias / 2);
        ssp_yl_re = 18'(timing_bias - timing_bias / 2);
      end
      ssp_ye_im = 18'(rnd(3000));
      ssp_yl_im = 18'(rnd(3000));
      begin
        logic [1:0] next;
        case (pair_mode)
          1: next = pair_first;
          2: next = (pair_last == pair_first) ? ~pair_first : pair_first;
          3: next = (pair_last == 2'd2) ? 2'd0 : pair_last + 2'd1;
          default: next = 2'(rnd(2) + 2);
        endcase
        ssp_dec_pair = {pair_last, next};
        pair_last = next;
      end
    end
    if (symbol_clock == inc_offset && stub_mode == 2'd3) begin
      srch_inc_valid = 1'b1;
      srch_inc_blank = mark_all;
      if (phase_ok() && stub_hyp_sel == want_hyp()) begin
        srch_peak_inc = 20'(int'(reg_verify_peak) + peak_margin);
        srch_res_inc  = 20'(int'(reg_verify_res) + res_margin);
      end else begin
        srch_peak_inc = 20'(rnd(300));
        srch_res_inc  = 20'(-2000 + rnd(300));
      end
      if (hold_values_on && sync_state == TRACK) begin
        srch_peak_inc = 20'(hold_peak);
        srch_res_inc  = 20'(hold_sum - hold_peak);
      end
      if (tail_pattern_on && sync_state == VERIFY) begin
        automatic int lead = (verify_ticks == tail_lead_tick) ? tail_lead : 0;
        if (verify_ticks < 64 && verify_ticks != tail_lead_tick) begin
          srch_peak_inc = 20'(int'(reg_verify_peak) + 2000);
          srch_res_inc  = 20'(int'(reg_verify_res) + 2000);
        end else begin
          srch_peak_inc = 20'(int'(reg_verify_peak) + 200);
          srch_res_inc  = 20'(hold_level() + lead - int'(reg_verify_peak) - 200);
        end
      end
      if (clip_pattern_on && sync_state == TRACK) begin
        automatic int x = (track_ticks % 32 == 5) ? clip_big : hold_level() + clip_rest;
        srch_peak_inc = 20'(int'(reg_verify_peak) + 200);
        srch_res_inc  = 20'(x - int'(reg_verify_peak) - 200);
      end
      if (hold_pattern_on && sync_state == TRACK) begin
        automatic int lead = (track_ticks % 32 == hold_lead_phase) ? hold_part_lead :
            ((track_ticks == 1) ? hold_first : -1);
        srch_peak_inc = 20'(hold_peak);
        srch_res_inc  = 20'(hold_level() + lead - hold_peak);
      end
    end
    if (symbol_clock == METRIC_OFFSET) begin
      vit_metric_valid = 1'b1;
      vit_metric_sym_id = mark_tag;
      vit_metric_inc = (phase_ok() && sync_hyp_sel == want_hyp()) ? 20'(20000 + rnd(500)) :
          20'(2000 + rnd(500));
      if (metric_level_on) vit_metric_inc = 20'(metric_level + rnd(500));
    end
    if (symbol_clock == RES_OFFSET) begin
      res_count++;
      if (res_count % RES_PERIOD == 0) begin
        vit_res_valid = 1'b1;
        if (res_script.size() > 0) begin
          automatic int lead = res_script.pop_front();
          vit_res_winner = (lead > 0) ? ~sync_hyp_sel : sync_hyp_sel;
          vit_res_margin = sync_hyp_sel ? 24'(-lead) : 24'(lead);
        end else if (res_alternate) begin
          vit_res_winner = !sync_hyp_sel;
          vit_res_margin = sync_hyp_sel ? 24'(-40000) : 24'(40000);
        end else if (phase_ok() && !res_quiet) begin
          vit_res_winner = want_hyp();
          vit_res_margin = want_hyp() ? 24'(40000) : 24'(-40000);
        end else begin
          vit_res_margin = 24'(rnd(5000));
          vit_res_winner = $signed(vit_res_margin) > 0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (ssp_srch_valid) tick_count <= tick_count + 1;
  end

  // The NCO frequency follows each load and moves on every symbol, so each
  // copy is distinct
  int freq_step = 1031;

  always @(posedge clk) begin
    if (sync_freq_load) nco_freq <= sync_freq_word;
    else if (ssp_srch_valid) nco_freq <= nco_freq + 32'(freq_step);
  end

  // ==========================================================================
  // Search stub
  // ==========================================================================
  // A dwell lasts the guard and the dwell register in symbol ticks, and ends
  // with a result one clock after its last tick.
  int         stub_left = 0;
  logic [31:0] load_log[$];
  int          verify_starts = 0;

  always @(posedge clk) begin
    srch_done <= 1'b0;
    if (!rst_n) begin
      stub_left <= 0;
    end else if (sync_srch_start) begin
      stub_mode    <= sync_srch_mode;
      stub_hyp_sel <= sync_hyp_sel;
      case (sync_srch_mode)
        2'd1: stub_left <= GUARD_TICKS + reg_search_dwell;
        2'd2: stub_left <= GUARD_TICKS + reg_fine_dwell;
        default: stub_left <= 0;
      endcase
      if (sync_srch_mode == 2'd3) verify_starts++;
    end else if (ssp_srch_valid && stub_left > 0) begin
      stub_left <= stub_left - 1;
      if (stub_left == 1) begin
        srch_done <= 1'b1;
        if (stub_mode == 2'd1) begin
          if (signal_on && (slips % 4) == true_phase) begin
            srch_index    <= 4'(TRUE_COARSE);
            srch_hyp      <= search_hyp ^ ((slips / 4) % 2 == 1);
            srch_contrast <= 36'(50000 + rnd(1000));
          end else begin
            srch_index    <= 4'(rnd(3) + 3);
            srch_hyp      <= rnd(1) > 0;
            srch_contrast <= 36'(5000 + rnd(1000));
          end
        end else begin
          srch_index    <= 4'(TRUE_FINE);
          srch_hyp      <= stub_hyp_sel;
          srch_contrast <= 36'(20000 + rnd(1000));
        end
      end
    end
    if (rst_n && sync_freq_load) load_log.push_back(sync_freq_word);
  end

  // Coarse load, then the fine word on the way to PLL
  task automatic expect_loads();
    longint coarse = longint'(2 * TRUE_COARSE - 7) * reg_coarse_step * 8192;
    longint fine = coarse + longint'(TRUE_FINE - 7) * reg_fine_step * 16384;
    if (load_log.size() < 2 || verify_starts < 1) begin
      note_error($sformatf("%0d frequency loads, %0d verify starts", load_log.size(), verify_starts));
    end else begin
      if ($signed(load_log[0]) != coarse) begin
        note_error($sformatf("coarse load %0d, expected %0d", $signed(load_log[0]), coarse));
      end
      if ($signed(load_log[1]) != fine) begin
        note_error($sformatf("fine load %0d, expected %0d", $signed(load_log[1]), fine));
      end
    end
  endtask


  // ==========================================================================
  // Detector and timing loop reference
  // ==========================================================================
  typedef struct {
    longint sum;
    int     count;
    bit     flag;
  } detector_t;

  detector_t car_model;
  detector_t tim_model;
  detector_t trl_model;
  bit        res_ok_model = 1'b1;
  bit        res_firm_model = 1'b0;
  longint    tim_int_model = 0;
  longint    tim_prop_model = 0;
  // Coasting mean of I in the tracking gear (loops chapter, section 3.5):
  // a copy of I while the gear is low, then one step per open strobe with a
  // shift from 6 that grows after 2^shift steps up to 12. A closed strobe of
  // the tracking gear makes the step take the mean in place of I. The mean
  // takes an open strobe only while a count of closed strobes (up 4, down 1,
  // 0 to 63, 63 with the gear low) is below 8.
  int        coast_closed_model = 63;
  longint    coast_mean_model = 0;
  int        coast_shift_model = 6;
  int        coast_count_model = 0;
  bit        coast_model = 1'b0;
  longint    ted_ref_re = 0;
  longint    ted_ref_im = 0;
  int        ted_kept = 0;
  int        ted_run = 0;
  longint    ted_err_model = 0;
  int        ted_gated = 0;
  bit        ted_hold_model = 1'b0;
  int        res_count_model = 0;

  // Referenced error and information gate of one strobe, then the
  // reference and gate state move on
  function automatic void ted_step();
    longint d_re = longint'($signed(ssp_yl_re)) - $signed(ssp_ye_re);
    longint d_im = longint'($signed(ssp_yl_im)) - $signed(ssp_ye_im);
    longint p = d_re * ted_ref_re + d_im * ted_ref_im;
    bit gate;
    ted_run  = (int'(ssp_dec_pair[1:0]) == ted_kept) ? ((ted_run == 7) ? 7 : ted_run + 1) : 0;
    ted_kept = int'(ssp_dec_pair[3:2]);
    gate = reg_tim_info_en && ted_run >= int'(reg_tim_info_run);
    ted_err_model = (gate || ssp_dec_blank) ? 0 : sat(p >>> ((reg_index_pair == 2'd3) ? 14 : 14 + reg_index_pair),
                                   -32767, 32767);
    if (gate) ted_gated++;
    ted_hold_model  = gate;
    res_count_model = gate ? ((res_count_model < 65535) ? res_count_model + 1 : 65535) :
        ((res_count_model > -65535) ? res_count_model - 1 : -65535);
    ted_ref_re = ted_ref_re + ((longint'($signed(ssp_yon_re)) - ted_ref_re) >>> reg_tim_info_shift);
    ted_ref_im = ted_ref_im + ((longint'($signed(ssp_yon_im)) - ted_ref_im) >>> reg_tim_info_shift);
  endfunction

  function automatic void detector_step(ref detector_t d, input longint value, input int win,
                                        input int on, input int off, input bit high_good);
    d.sum   = d.sum + value;
    d.count = d.count + 1;
    if (d.count == (1 << win)) begin
      longint mean = d.sum >>> win;
      if (high_good) begin
        if (!d.flag && mean >= on) d.flag = 1'b1;
        else if (d.flag && mean < off) d.flag = 1'b0;
      end else begin
        if (!d.flag && mean <= on) d.flag = 1'b1;
        else if (d.flag && mean > off) d.flag = 1'b0;
      end
      d.sum   = 0;
      d.count = 0;
    end
  endfunction

  function automatic void detector_clear(ref detector_t d);
    d.sum   = 0;
    d.count = 0;
    d.flag  = 1'b0;
  endfunction

  function automatic longint sat(longint v, longint lo, longint hi);
    return (v > hi) ? hi : ((v < lo) ? lo : v);
  endfunction

  function automatic bit loop_runs(logic [2:0] s);
    return s == FINE || s == PLL || s == VERIFY || s == TRACK;
  endfunction

  // In a LOST that pulls (a young lock whose mean lies 2^16 or more from the
  // oldest copy) the loop runs on the carrier lock of the clock before, at
  // the tracking shifts, once the lock has been low in this LOST
  logic car_lock_last = 1'b0;
  logic lost_armed_last = 1'b0;
  logic lost_pull_model = 1'b0;
  logic lost_young_model = 1'b0;
  bit   lost_far_last = 1'b0;

  function automatic bit loop_on();
    return loop_runs(sync_state)
        || (sync_state == LOST && lost_pull_model && lost_armed_last && car_lock_last);
  endfunction

  logic [2:0] model_last_state = IDLE;
  longint     step_base_model = 0;
  int         step_count_model = 0;
  // Timing move since the first step, the correction less its B summed
  // per tick, and the tick at which the second step reaches its target
  longint     step_ref_model = 0;
  longint     step_move_model = 0;
  int         step_reach_tick = -1;

  always @(posedge clk) begin
    if (ssp_srch_valid && step_count_model > 0) begin
      step_move_model += longint'($signed(sync_timing_corr)) - step_ref_model;
      if (sync_state == STEP && step_count_model == 2 && step_reach_tick < 0
          && step_move_model <= -STEP_TARGET * longint'(reg_farrow_step[31:8]))
        step_reach_tick = tick_count;
    end
  end

  // The controller forms B + D from the mean two clocks before its
  // decision, and the new state shows one clock after it
  localparam int STEP_BASE_AGE = 4;
  longint     hist_delay[STEP_BASE_AGE];

  // IDLE, a restart, a commit and a failed verify clear the timing loop,
  // and a LOST timeout keeps it. TRACK keeps
  // five copies of it and of the NCO frequency, 64 ticks apart and taken
  // one clock after the tick like the controller's decisions, and entry to
  // LOST loads the oldest.
  bit     restart_pending = 1'b0;
  longint tim_history     [5];
  longint freq_history    [5];
  int     history_ticks = 0;
  longint lost_freq_model = 0;
  longint freq_avg_model = 0;
  longint freq_avg_before = 0;
  bit     tick_seen = 1'b0;
  bit     fine_seen = 1'b0;
  longint fine_word_seen = 0;

  // Frequency average of PLL, VERIFY and LOST, updated one clock after each
  // tick like the controller's decisions. Entry to TRACK is decided on a
  // tick and loads the average from before that tick's update.
  always @(posedge clk) begin
    tick_seen <= ssp_srch_valid;
    if (tick_seen && (sync_state == PLL || sync_state == VERIFY || sync_state == LOST)) begin
      freq_avg_before = freq_avg_model;
      freq_avg_model = freq_avg_model + ((($signed(nco_freq) <<< 6) - freq_avg_model) >>> 6);
    end
  end

  function automatic longint freq_mean();
    return freq_avg_before >>> 6;
  endfunction

  // Mean of I with a time constant of 64 ticks (loops chapter, section
  // 4.8), the value the history copies take. A tick forms the difference
  // and the next clock adds it, after that clock's copy.
  longint tim_avg_model = 0;
  longint tim_avg_before = 0;
  longint tim_avg_diff = 0;
  bit     tim_avg_due = 1'b0;

  function automatic longint tim_mean();
    return tim_avg_model >>> 6;
  endfunction

  // The history copies the coasting mean instead once its shift is 10 or
  // more (loops chapter, section 5.7). Strobes come 7 clocks into a symbol
  // and the mean moves 11 clocks later, before the copy after the next tick.
  bit     hist_long_seen = 1'b0;
  longint tim_history_h   [5];

  // A young lock, whose coasting mean is still short in the clock of the
  // loss decision, loads the current mean instead of the oldest copy. The
  // shift is taken from the clock before, because the gear falls with the
  // entry to LOST and resets the shift model in the same clock.
  bit     coast_long_last = 1'b0;
  longint lost_tim_model = 0;

  function automatic longint hist_copy();
    if (coast_shift_model >= 10) return coast_mean_model >>> 6;
    return tim_mean();
  endfunction

  // TRACK is entered on the decision one clock after a tick, which reads
  // the mean before that tick's update, and sync_ev_lock follows a clock
  // later
  function automatic longint tim_mean_before();
    return tim_avg_before >>> 6;
  endfunction

  always @(posedge clk) begin
    if (!sync_gear) begin
      coast_mean_model   = longint'($signed(sync_timing_int)) <<< 6;
      coast_shift_model  = 6;
      coast_count_model  = 0;
      coast_closed_model = 63;
    end
  end

  function automatic longint corr_model();
    return sat((coast_model ? (coast_mean_model >>> 6) : tim_int_model) + tim_prop_model, CORR_MIN, CORR_MAX);
  endfunction

  // Marks by symbol tag, as the loops chapter gives them
  bit model_marks[256];

  always @(posedge clk) begin
    if (ssp_rot_valid) model_marks[ssp_rot_sym_id] = ssp_rot_blank;
  end

  always @(posedge clk) begin
    model_last_state <= sync_state;
    if (!rst_n) begin
      ted_ref_re = 0;
      ted_ref_im = 0;
      ted_kept   = 0;
      ted_run    = 0;
      ted_hold_model  = 1'b0;
      res_count_model = 0;
    end else if (ssp_dec_valid) begin
      ted_step();
    end
    if (reg_acq_restart || reg_commit_acq) restart_pending = 1'b1;
    if (!rst_n || sync_state == IDLE
        || (sync_loop_clear && (restart_pending || model_last_state != LOST || lost_young_model))) begin
      tim_int_model   = 0;
      tim_prop_model  = 0;
      coast_model     = 1'b0;
      restart_pending = 1'b0;
      tim_avg_model   = 0;
      tim_avg_due     = 1'b0;
    end
    if (sync_freq_load && (sync_state == PLL || sync_state == STEP)) begin
      freq_avg_model = longint'($signed(sync_freq_word)) <<< 6;
    end
    if (sync_ev_lock) begin
      history_ticks = 0;
      if ($signed(sync_freq_word) != freq_mean() || !sync_freq_load) begin
        note_error($sformatf("TRACK frequency load %0d, model %0d", $signed(sync_freq_word), freq_mean()));
      end
      foreach (tim_history[k]) begin
        tim_history[k]   = tim_mean_before();
        tim_history_h[k] = tim_mean_before();
        freq_history[k]  = freq_mean();
      end
    end else if (sync_state == TRACK && tick_seen) begin
      history_ticks++;
      if (history_ticks % HISTORY_TICKS == 0) begin
        for (int k = 4; k > 0; k--) begin
          tim_history[k]  = tim_history[k-1];
          freq_history[k] = freq_history[k-1];
        end
        tim_history[0]  = hist_copy();
        freq_history[0] = $signed(nco_freq);
        for (int k = 4; k > 0; k--) tim_history_h[k] = tim_history_h[k-1];
        tim_history_h[0] = tim_mean();
        if (coast_shift_model >= 10) hist_long_seen = 1'b1;
      end
    end
    tim_avg_before = tim_avg_model;
    if (tim_avg_due) tim_avg_model = tim_avg_model + (tim_avg_diff >>> 6);
    tim_avg_due = 1'b0;
    if (ssp_srch_valid) begin
      tim_avg_diff = ($signed(sync_timing_int) <<< 6) - tim_avg_model;
      tim_avg_due  = 1'b1;
    end
    // A timing step loads B + D or B - D on entry and B on the way to PLL,
    // a frequency step (the NCO load in its first clock) B on both
    if (sync_state == STEP && model_last_state == TRACK && sync_freq_load) begin
      step_base_model = hist_delay[STEP_BASE_AGE-1];
      tim_int_model   = step_base_model;
      tim_prop_model  = 0;
      coast_model     = 1'b0;
      tim_avg_model   = tim_int_model <<< 6;
      tim_avg_due     = 1'b0;
    end else if (sync_state == STEP && model_last_state == TRACK) begin
      step_base_model = hist_delay[STEP_BASE_AGE-1];
      step_count_model++;
      if (step_count_model == 1) begin
        step_ref_model  = step_base_model;
        step_move_model = 0;
      end
      step_reach_tick = -1;
      tim_int_model   = sat(step_base_model + ((step_count_model == 1) ? 1 : -1)
                            * longint'(reg_farrow_step[31:8]), CORR_MIN, CORR_MAX);
      tim_prop_model  = 0;
      coast_model     = 1'b0;
      tim_avg_model   = tim_int_model <<< 6;
      tim_avg_due     = 1'b0;
    end
    if (sync_state == PLL && model_last_state == STEP) begin
      tim_int_model   = step_base_model;
      tim_prop_model  = 0;
      tim_avg_model   = step_base_model <<< 6;
      tim_avg_due     = 1'b0;
    end
    if (sync_state == SEARCH && model_last_state != SEARCH) step_count_model = 0;
    if (sync_ev_lost) begin
      lost_pull_model  = !coast_long_last && lost_far_last;
      lost_young_model = !coast_long_last;
      lost_tim_model  = coast_long_last ? tim_history[4] : tim_mean_before();
      tim_int_model   = lost_tim_model;
      tim_prop_model  = 0;
      coast_model     = 1'b0;
      lost_freq_model = freq_history[4];
      tim_avg_model   = lost_tim_model <<< 6;
      tim_avg_due     = 1'b0;
    end
    coast_long_last = coast_shift_model >= 10;
    begin
      automatic longint gap = hist_copy() - tim_history[4];
      lost_far_last = (gap >= 65536) || (gap <= -65536);
    end
    if (!rst_n || sync_state == IDLE || sync_loop_clear) begin
      detector_clear(car_model);
      detector_clear(tim_model);
      detector_clear(trl_model);
      res_ok_model   = 1'b1;
      res_firm_model = 1'b0;
    end else begin
      if (!loop_on()) begin
        tim_prop_model = 0;
        coast_model    = 1'b0;
      end
      // A marked symbol reaches the timing loop with a zero error
      if (ssp_dec_valid) begin
        automatic longint re = $signed(ssp_yon_re);
        automatic longint im = $signed(ssp_yon_im);
        automatic longint e = ssp_dec_blank ? 0 : longint'($signed(ssp_yl_re)) - $signed(ssp_ye_re);
        if (!ssp_dec_blank && !ted_hold_model) begin
          detector_step(car_model, re - ((im < 0) ? -im : im), reg_car_win, reg_car_on,
                        reg_car_off, 1'b1);
          detector_step(tim_model, (e < 0) ? -e : e, reg_tim_win, reg_tim_on, reg_tim_off, 1'b0);
        end
        if (loop_on() && !sync_ev_lost) begin
          automatic longint es = ted_err_model <<< 14;
          automatic bit narrow = sync_gear || sync_state == LOST;
          automatic int kp = narrow ? reg_tim_kp_trk : reg_tim_kp_acq;
          automatic int ki = narrow ? reg_tim_ki_trk : reg_tim_ki_acq;
          tim_prop_model = es >>> kp;
          tim_int_model  = sat(tim_int_model + (es >>> ki), CORR_MIN, CORR_MAX);
          coast_model    = sync_gear && (ted_hold_model || ssp_dec_blank);
          if (sync_gear && !coast_model && coast_closed_model < 8) begin
            coast_mean_model = coast_mean_model +
                (((tim_int_model <<< 6) - coast_mean_model) >>> coast_shift_model);
            if (coast_shift_model < 12) begin
              if (coast_count_model == (1 << coast_shift_model) - 1) begin
                coast_shift_model++;
                coast_count_model = 0;
              end else begin
                coast_count_model++;
              end
            end
          end
          if (coast_model) coast_closed_model = (coast_closed_model > 59) ? 63 : coast_closed_model + 4;
          else if (sync_gear && coast_closed_model > 0) coast_closed_model--;
        end
      end
      if (vit_metric_valid && !model_marks[vit_metric_sym_id] && !ted_hold_model) begin
        detector_step(trl_model, $signed(vit_metric_inc), reg_trl_win, reg_trl_on, reg_trl_off,
                      1'b1);
      end
      // A strong report against the selection clears the resolver flag,
      // unless it switches the hypothesis (PLL, VERIFY), which sets it. In
      // TRACK it keeps the flag when the report before it in TRACK was firm.
      if (sync_state != TRACK) res_firm_model = 1'b0;
      // A report after mostly gated strobes is dropped
      if (vit_res_valid && res_count_model < 0) begin
        automatic longint lead = sync_hyp_sel ? -$signed(vit_res_margin) : $signed(vit_res_margin);
        automatic bit against_strong = vit_res_winner != sync_hyp_sel && lead >= longint'(reg_res_switch);
        automatic bit firm = vit_res_winner == sync_hyp_sel && -lead >= longint'(reg_res_switch);
        if (sync_state == TRACK) begin
          res_ok_model   = !against_strong || res_firm_model;
          res_firm_model = firm;
        end else begin
          res_ok_model = !against_strong || sync_state == PLL || sync_state == VERIFY;
        end
      end
    end
    if (rst_n && vit_res_valid) res_count_model = 0;
    for (int k = STEP_BASE_AGE - 1; k > 0; k--) hist_delay[k] = hist_delay[k-1];
    hist_delay[0] = hist_copy();
    lost_armed_last = rst_n && !sync_ev_lost && (lost_armed_last || !car_lock_last);
    car_lock_last   = rst_n && sync_carrier_lock;
  end

  // Compare once per symbol, well after every update has landed
  always @(posedge clk) begin
    if (rst_n && ssp_srch_valid) begin
      if (sync_carrier_lock != car_model.flag) note_error("carrier lock differs from model");
      if (sync_timing_lock != tim_model.flag) note_error("timing lock differs from model");
      if (res_ok_model && sync_trellis_lock != trl_model.flag) begin
        note_error("trellis lock differs from model");
      end
      if (!res_ok_model && sync_trellis_lock) note_error("trellis lock despite the resolver");
      if ($signed(sync_timing_int) != tim_int_model) begin
        note_error($sformatf(
                   "timing integrator %0d, model %0d", $signed(sync_timing_int), tim_int_model));
      end
      if ($signed(sync_timing_corr) != corr_model()) begin
        note_error($sformatf("timing correction %0d, model %0d", $signed(sync_timing_corr),
                             corr_model()));
      end
    end
  end

  // ==========================================================================
  // State log
  // ==========================================================================
  logic [2:0] state_log         [$];
  int         tick_log          [$];
  int         ev_lock_count = 0;
  int         ev_lost_count = 0;
  int         clear_count = 0;
  logic [2:0] last_state = IDLE;
  logic       step_was_freq = 1'b0;
  logic       settle_after_freq = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      last_state     <= IDLE;
      step_was_freq  <= 1'b0;
      settle_after_freq <= 1'b0;
    end else begin
      last_state <= sync_state;
      if (sync_state == STEP && last_state != STEP) step_was_freq <= sync_freq_load;
      if (sync_state == STEP) settle_after_freq <= step_was_freq;
      else if (sync_state != PLL && sync_state != VERIFY) settle_after_freq <= 1'b0;
      if (sync_state != last_state) begin
        state_log.push_back(sync_state);
        tick_log.push_back(tick_count);
      end
      if (sync_ev_lock) ev_lock_count++;
      if (sync_ev_lost) ev_lost_count++;
      if (sync_loop_clear) clear_count++;
      // Controls decoded from the state
      if (sync_freq_load && sync_state != FINE && sync_state != PLL && sync_state != LOST
          && sync_state != TRACK && !(sync_state == STEP && last_state == TRACK)) begin
        note_error("freq_load");
      end
      if (sync_freq_load && sync_state == LOST && $signed(sync_freq_word) != lost_freq_model) begin
        note_error($sformatf("LOST frequency load %0d, model %0d", $signed(sync_freq_word),
                             lost_freq_model));
      end
      if (sync_fll_en && !(sync_state >= PLL && sync_state <= LOST && sync_state != TRACK)) begin
        note_error("fll_en outside PLL, VERIFY and LOST");
      end
      if (!sync_fll_en && ((sync_state == VERIFY && !settle_after_freq) || sync_state == LOST)) note_error("fll_en low");
      if (sync_pll_en != (sync_state >= PLL)) note_error("pll_en");
      if (sync_dc_freeze != (sync_state >= PLL)) note_error("dc_freeze");
      if (sync_freq_hold != (sync_state == LOST || sync_state == STEP
                             || ((sync_state == PLL || sync_state == VERIFY) && settle_after_freq)))
        note_error("freq_hold");
      if (sync_fll_en && (sync_state == PLL || sync_state == VERIFY) && settle_after_freq)
        note_error("fll_en in PLL or VERIFY after a frequency step");
      if (sync_out_en != (sync_state == TRACK)) note_error("out_en");
      if (sync_gear != (sync_state == TRACK)) note_error("gear");
    end
  end

  task automatic clear_log();
    state_log.delete();
    tick_log.delete();
    ev_lock_count = 0;
    ev_lost_count = 0;
    clear_count   = 0;
    verify_starts = 0;
    load_log.delete();
  endtask

  function automatic string state_name(logic [2:0] s);
    case (s)
      IDLE: return "IDLE";
      SEARCH: return "SEARCH";
      FINE: return "FINE";
      PLL: return "PLL";
      VERIFY: return "VERIFY";
      TRACK: return "TRACK";
      LOST: return "LOST";
      STEP: return "STEP";
      default: return "?";
    endcase
  endfunction

  // Checks the logged walk against the expected one, and the symbols spent in
  // each state against the dwell lengths where a length is given (-1 skips).
  task automatic expect_walk(logic [2:0] states[], int dwells[]);
    string got = "";
    foreach (state_log[i]) got = {got, " ", state_name(state_log[i])};
    if (state_log.size() < states.size()) begin
      note_error($sformatf("walk too short:%s", got));
      return;
    end
    foreach (states[i]) begin
      if (state_log[i] != states[i]) begin
        note_error($sformatf("walk:%s", got));
        return;
      end
      if (i + 1 < state_log.size() && dwells[i] >= 0) begin
        if (tick_log[i+1] - tick_log[i] != dwells[i]) begin
          note_error($sformatf(
                     "%s lasted %0d symbols, expected %0d",
                     state_name(
                         states[i]
                     ),
                     tick_log[i+1] - tick_log[i],
                     dwells[i]
                     ));
        end
      end
    end
  endtask

  task automatic wait_symbols(int n);
    repeat (n * SYMBOL_CLOCKS) @(negedge clk);
  endtask

  task automatic wait_state(logic [2:0] s, int max_symbols);
    for (int k = 0; k < max_symbols * SYMBOL_CLOCKS; k++) begin
      if (sync_state == s) begin
        repeat (2) @(negedge clk);
        return;
      end
      @(negedge clk);
    end
    note_error($sformatf("state %s not reached", state_name(s)));
  endtask

  // Enable at a symbol boundary, away from the strobes
  task automatic start(bit by_restart);
    while (symbol_clock != 15) @(negedge clk);
    if (by_restart) reg_acq_restart = 1'b1;
    else reg_enable = 1'b1;
    @(negedge clk);
    reg_acq_restart = 1'b0;
  endtask

  task automatic stop();
    while (symbol_clock != 15) @(negedge clk);
    reg_enable = 1'b0;
    repeat (4) @(negedge clk);
  endtask

  function automatic int search_symbols(int phase);
    return 4 * (GUARD_TICKS + reg_search_dwell) + ((phase + 1) % 4) + 1;
  endfunction

  function automatic int fine_symbols();
    return GUARD_TICKS + reg_fine_dwell;
  endfunction

  // ==========================================================================
  // Cases
  // ==========================================================================
  task automatic case_walk(int phase, bit hyp);
    true_phase = phase;
    true_hyp   = hyp;
    search_hyp = hyp;
    signal_on  = 1'b1;
    slips      = 0;
    clear_log();
    start(1'b0);
    wait_state(TRACK, 2000);
    wait_symbols(2);
    expect_walk('{SEARCH, FINE, PLL, VERIFY, TRACK},
                '{search_symbols(phase), fine_symbols(), reg_pll_dwell, reg_verify_win, -1});
    expect_loads();
    if (slips != 3 + (phase + 1) % 4) note_error($sformatf("%0d slips", slips));
    if (sync_hyp_sel != (hyp ^ (phase != 3))) note_error("wrong hypothesis");
    if (!sync_out_en) note_error("output not enabled");
    if (ev_lock_count != 1) note_error("lock event count");
    if (clear_count != 1) note_error("loop clear count");
    stop();
    if (sync_state != IDLE || sync_out_en) note_error("not idle after disable");
    if (clear_count != 2) note_error("no loop clear on disable");
    finish_case($sformatf("walk_phase%0d_hyp%0d", phase, hyp));
  endtask

  // The search picks the wrong hypothesis. A strong report in FINE only
  // clears the resolver flag. The next one falls in VERIFY and switches it.
  task automatic case_hyp_switch_fine();
    true_phase = 0;
    true_hyp   = 1'b1;
    search_hyp = 1'b0;
    slips      = 0;
    clear_log();
    start(1'b0);
    wait_state(FINE, 2000);
    if (sync_hyp_sel != 1'b1) note_error("search did not pick hypothesis B");
    wait_state(TRACK, 4000);
    wait_symbols(2);
    expect_walk('{SEARCH, FINE, PLL, VERIFY, TRACK},
                '{search_symbols(0), fine_symbols(), reg_pll_dwell, -1, -1});
    expect_loads();
    if (verify_starts != 2) note_error($sformatf("%0d verify grid starts", verify_starts));
    if (sync_hyp_sel != 1'b0) note_error("hypothesis not switched");
    stop();
    finish_case("hypothesis_switch_fine");
  endtask

  // As above, with weak reports until PLL, where the switch keeps the dwell
  task automatic case_hyp_switch_pll();
    true_phase = 0;
    true_hyp   = 1'b1;
    search_hyp = 1'b0;
    slips      = 0;
    res_quiet  = 1'b1;
    reg_pll_dwell = 16'(RES_PERIOD + 16);
    clear_log();
    start(1'b0);
    wait_state(PLL, 2000);
    res_quiet = 1'b0;
    wait_state(VERIFY, 2000);
    if (sync_hyp_sel != 1'b0) note_error("hypothesis not switched in PLL");
    wait_state(TRACK, 4000);
    wait_symbols(2);
    expect_walk('{SEARCH, FINE, PLL, VERIFY, TRACK},
                '{search_symbols(0), fine_symbols(), reg_pll_dwell, reg_verify_win, -1});
    if (verify_starts != 2) note_error($sformatf("%0d verify grid starts", verify_starts));
    reg_pll_dwell = 16'd40;
    stop();
    finish_case("hypothesis_switch_pll");
  endtask

  // As above, with weak reports until VERIFY, where the switch restarts the
  // verify grid and the window
  task automatic case_hyp_switch_verify();
    true_phase = 0;
    true_hyp   = 1'b1;
    search_hyp = 1'b0;
    slips      = 0;
    res_quiet  = 1'b1;
    clear_log();
    start(1'b0);
    wait_state(VERIFY, 2000);
    res_quiet = 1'b0;
    wait_state(TRACK, 4000);
    wait_symbols(2);
    expect_walk('{SEARCH, FINE, PLL, VERIFY, TRACK},
                '{search_symbols(0), fine_symbols(), reg_pll_dwell, -1, -1});
    if (tick_log[4] - tick_log[3] <= reg_verify_win) note_error("verify window not restarted");
    if (verify_starts != 2) note_error($sformatf("%0d verify grid starts", verify_starts));
    if (sync_hyp_sel != 1'b0) note_error("hypothesis not switched");
    stop();
    finish_case("hypothesis_switch_verify");
  endtask

  // Every report from VERIFY on is strong against the selection. The first
  // switches and restarts the window, the second fails the round, and the
  // next round locks on the search's hypothesis.
  task automatic case_hyp_alternating();
    int verify_ticks;
    true_phase     = 0;
    true_hyp       = 1'b1;
    search_hyp     = 1'b1;
    slips          = 0;
    res_quiet      = 1'b1;
    reg_verify_win = 16'(2 * RES_PERIOD + 32);
    clear_log();
    start(1'b0);
    wait_state(VERIFY, 2000);
    res_quiet     = 1'b0;
    res_alternate = 1'b1;
    wait_state(SEARCH, 2 * reg_verify_win + 8);
    res_alternate = 1'b0;
    if (verify_starts != 2) note_error($sformatf("%0d verify grid starts", verify_starts));
    wait_state(TRACK, 4000);
    wait_symbols(2);
    expect_walk('{SEARCH, FINE, PLL, VERIFY, SEARCH, FINE, PLL, VERIFY, TRACK},
                '{search_symbols(0), fine_symbols(), reg_pll_dwell, -1, -1, fine_symbols(),
                  reg_pll_dwell, reg_verify_win, -1});
    if (state_log.size() >= 5) begin
      verify_ticks = tick_log[4] - tick_log[3];
      if (verify_ticks > 2 * reg_verify_win) note_error($sformatf("VERIFY lasted %0d", verify_ticks));
    end
    if (sync_hyp_sel != want_hyp()) note_error("hypothesis of the second round");
    if (ev_lock_count != 1) note_error("lock event count");
    reg_verify_win = 16'd64;
    stop();
    finish_case("hypothesis_alternating");
  endtask

  task automatic case_lost_and_back();
    int lost_ticks;
    true_phase = 3;
    true_hyp   = 1'b0;
    search_hyp = 1'b0;
    slips      = 0;
    signal_on  = 1'b1;
    clear_log();
    start(1'b0);
    wait_state(TRACK, 2000);
    wait_symbols(50);
    clear_log();
    signal_on = 1'b0;
    wait_state(LOST, 100);
    if (ev_lost_count != 1) note_error("lost event count");
    if (!sync_freq_hold || !sync_lost || sync_out_en) note_error("LOST controls");
    if (load_log.size() != 1) note_error($sformatf("%0d frequency loads on entry to LOST", load_log.size()));
    wait_symbols(20);
    signal_on = 1'b1;
    wait_state(TRACK, 200);
    wait_symbols(2);
    expect_walk('{LOST, TRACK}, '{-1, -1});
    lost_ticks = tick_log[1] - tick_log[0];
    // Passes at the end of a verify window, an even number of retry windows
    if (lost_ticks % (2 * reg_lost_win) != 0) note_error($sformatf("LOST lasted %0d", lost_ticks));
    if (ev_lock_count != 1) note_error("lock event on return");
    stop();
    finish_case("track_lost_track");
  endtask

  // Frame search finds no pattern in TRACK: a late step of 96 ticks, a
  // settling round, an early step that ends once the move since the first
  // step reaches 85/64 sample early, and no third step in the round. A
  // restart allows two more, a frame lock ends them, and the enable keeps
  // them out.
  task automatic case_timing_step();
    int loads_before;
    int starts_before;
    bit hyp_before;
    true_phase = 3;
    true_hyp   = 1'b0;
    search_hyp = 1'b0;
    slips      = 0;
    signal_on  = 1'b1;
    reg_step_enable = 1'b1;
    fs_hunt_long    = 1'b0;
    step_count_model = 0;
    clear_log();
    start(1'b0);
    wait_state(TRACK, 2000);
    wait_symbols(100);
    if (sync_state != TRACK) note_error("TRACK left without a step");

    clear_log();
    loads_before  = load_log.size();
    starts_before = verify_starts;
    hyp_before    = sync_hyp_sel;
    while (symbol_clock != 12) @(negedge clk);
    fs_hunt_long = 1'b1;
    @(negedge clk);
    @(negedge clk);
    if (sync_state != STEP) note_error("STEP not entered one clock after the decision");
    wait_state(PLL, STEP_LATE_TICKS + 4);
    if (verify_starts != starts_before + 1) note_error("no verify grid start on the way to PLL");
    if (load_log.size() != loads_before) note_error("frequency load around STEP");
    if (sync_hyp_sel != hyp_before) note_error("hypothesis moved by STEP");

    // Kept high, the flag takes the second step at the next TRACK. The
    // registered sum ends it one or two ticks after the target.
    wait_state(STEP, 2 * reg_pll_dwell + 2 * reg_verify_win + 40);
    wait_state(PLL, 400);
    if (sync_hyp_sel != hyp_before) note_error("hypothesis not that of the first step");
    wait_state(TRACK, reg_pll_dwell + 2 * reg_verify_win + 40);
    wait_symbols(300);
    expect_walk('{STEP, PLL, VERIFY, TRACK, STEP, PLL, VERIFY, TRACK},
                '{STEP_LATE_TICKS, reg_pll_dwell, -1, -1, -1, reg_pll_dwell, -1, -1});
    if (state_log.size() != 8) note_error($sformatf("%0d state changes, a third step taken", state_log.size()));
    else if (step_reach_tick < 0 || tick_log[5] - step_reach_tick < 1 || tick_log[5] - step_reach_tick > 2)
      note_error($sformatf("second step ended at tick %0d, target reached at %0d", tick_log[5], step_reach_tick));
    if (ev_lock_count != 2) note_error($sformatf("%0d lock events", ev_lock_count));
    if (ev_lost_count != 0) note_error("loss event");

    // A new round allows two steps again
    clear_log();
    fs_hunt_long = 1'b0;
    start(1'b1);
    wait_state(TRACK, 2000);
    wait_symbols(20);
    while (symbol_clock != 12) @(negedge clk);
    fs_hunt_long = 1'b1;
    wait_state(STEP, 4);
    fs_hunt_long = 1'b0;
    wait_state(PLL, STEP_LATE_TICKS + 4);
    expect_walk('{SEARCH, FINE, PLL, VERIFY, TRACK, STEP, PLL}, '{-1, -1, -1, -1, -1, STEP_LATE_TICKS, -1});

    // A frame lock ends the steps of the round
    wait_state(TRACK, reg_pll_dwell + 2 * reg_verify_win + 40);
    fs_hunt_long = 1'b0;
    fs_frame_locked = 1'b1;
    wait_symbols(4);
    fs_frame_locked = 1'b0;
    clear_log();
    while (symbol_clock != 12) @(negedge clk);
    fs_hunt_long = 1'b1;
    wait_symbols(200);
    if (state_log.size() != 0) note_error($sformatf("step taken after a frame lock: %s first",
                                                    state_name(state_log[0])));

    // No step with the enable low
    wait_state(TRACK, reg_pll_dwell + 2 * reg_verify_win + 40);
    fs_hunt_long = 1'b0;
    reg_step_enable = 1'b0;
    clear_log();
    start(1'b1);
    wait_state(TRACK, 2000);
    fs_hunt_long = 1'b1;
    wait_symbols(200);
    expect_walk('{SEARCH, FINE, PLL, VERIFY, TRACK}, '{-1, -1, -1, -1, -1});
    if (state_log.size() != 5) note_error("step taken with the enable low");
    fs_hunt_long = 1'b0;
    reg_step_enable = 1'b1;
    stop();
    finish_case("timing_step");
  endtask


  // A steady advance of c - e on pair {4/16,5/16} (c = 6) takes one
  // frequency step of e Rs/128 with the hypothesis inverted, and the next
  // step of the round is a timing step. An error of 7 takes a timing step.
  task automatic case_freq_step();
    longint word;
    bit hyp_before;
    true_phase = 3;
    true_hyp   = 1'b0;
    search_hyp = 1'b0;
    slips      = 0;
    signal_on  = 1'b1;
    reg_index_pair  = 2'd0;
    reg_step_enable = 1'b1;
    fs_hunt_long    = 1'b0;
    step_count_model = 0;
    alias_advance = 3;
    alias_on      = 1'b1;
    clear_log();
    start(1'b0);
    wait_state(TRACK, 2000);
    wait_symbols(100);
    if (sync_state != TRACK) note_error("TRACK left without a step");

    clear_log();
    hyp_before = sync_hyp_sel;
    while (symbol_clock != 12) @(negedge clk);
    word = longint'($signed(nco_freq)) - 3 * (longint'(1) << 23);
    fs_hunt_long = 1'b1;
    @(negedge clk);
    @(negedge clk);
    if (sync_state != STEP) note_error("STEP not entered one clock after the decision");
    if (load_log.size() != 1) note_error($sformatf("%0d frequency loads at the frequency step", load_log.size()));
    else if ($signed(load_log[0]) != word)
      note_error($sformatf("frequency step word %0d, expected %0d", $signed(load_log[0]), word));
    if (sync_hyp_sel == hyp_before) note_error("hypothesis not inverted by the frequency step");
    // Off the alias the other index phase fits, as on the fill, and the
    // decided stream advances as the fill does at the channel's frequency
    true_hyp      = ~true_hyp;
    search_hyp    = true_hyp;
    fs_hunt_long  = 1'b0;
    alias_advance = 6;
    wait_state(PLL, 20);

    // The second due step of the round moves the timing
    wait_state(TRACK, reg_pll_dwell + 2 * reg_verify_win + 40);
    wait_symbols(100);
    while (symbol_clock != 12) @(negedge clk);
    fs_hunt_long = 1'b1;
    wait_state(STEP, 4);
    fs_hunt_long = 1'b0;
    wait_state(PLL, STEP_LATE_TICKS + 4);
    expect_walk('{STEP, PLL, VERIFY, TRACK, STEP, PLL}, '{16, -1, -1, -1, STEP_LATE_TICKS, -1});
    if (load_log.size() != 2) note_error($sformatf("%0d frequency loads, a second frequency step", load_log.size()));

    // An error of 7 Rs/128 takes no frequency step
    wait_state(TRACK, reg_pll_dwell + 2 * reg_verify_win + 40);
    alias_advance = 6 - 7;
    clear_log();
    start(1'b1);
    wait_state(TRACK, 2000);
    wait_symbols(100);
    clear_log();
    while (symbol_clock != 12) @(negedge clk);
    fs_hunt_long = 1'b1;
    wait_state(STEP, 4);
    fs_hunt_long = 1'b0;
    wait_state(PLL, STEP_LATE_TICKS + 4);
    expect_walk('{STEP, PLL}, '{STEP_LATE_TICKS, -1});
    if (load_log.size() != 0) note_error("frequency load at an error of 7");
    alias_on   = 1'b0;
    true_hyp   = 1'b0;
    search_hyp = 1'b0;
    stop();
    finish_case("freq_step");
  endtask

  // A frame lock held back on the alias takes the frequency step without a
  // failed frame search, PLL and VERIFY after it hold the word, and the
  // alias read again starts a new round
  task automatic case_freq_step_held();
    longint word;
    true_phase = 3;
    true_hyp   = 1'b0;
    search_hyp = 1'b0;
    slips      = 0;
    signal_on  = 1'b1;
    reg_index_pair  = 2'd0;
    reg_step_enable = 1'b1;
    fs_hunt_long    = 1'b0;
    step_count_model = 0;
    alias_advance = 4;
    alias_on      = 1'b1;
    clear_log();
    start(1'b0);
    wait_state(TRACK, 2000);
    wait_symbols(100);

    // A frame lock that is not held back ends nothing and steps nothing
    fs_frame_locked = 1'b1;
    wait_symbols(20);
    if (sync_state != TRACK) note_error("TRACK left on a frame lock");

    clear_log();
    while (symbol_clock != 12) @(negedge clk);
    word = longint'($signed(nco_freq)) - 2 * (longint'(1) << 23);
    fs_frames_held = 1'b1;
    fs_alias_held  = 1'b1;
    @(negedge clk);
    @(negedge clk);
    if (sync_state != STEP) note_error("STEP not entered one clock after the held lock");
    if (load_log.size() != 1) note_error($sformatf("%0d frequency loads at the held-lock step", load_log.size()));
    else if ($signed(load_log[0]) != word)
      note_error($sformatf("held-lock step word %0d, expected %0d", $signed(load_log[0]), word));
    fs_alias_held   = 1'b0;
    fs_frames_held  = 1'b0;
    fs_frame_locked = 1'b0;
    true_hyp   = ~true_hyp;
    search_hyp = true_hyp;
    wait_state(PLL, 20);
    wait_state(VERIFY, reg_pll_dwell + 20);
    expect_walk('{STEP, PLL, VERIFY}, '{16, -1, -1});

    // The alias read again after the step of the round starts a new round
    wait_state(TRACK, 2 * reg_verify_win + 40);
    wait_symbols(100);
    clear_log();
    fs_frame_locked = 1'b1;
    fs_frames_held  = 1'b1;
    fs_alias_held   = 1'b1;
    wait_state(SEARCH, 20);
    if (load_log.size() != 0) note_error("a second frequency step in the round");
    fs_alias_held   = 1'b0;
    fs_frames_held  = 1'b0;
    fs_frame_locked = 1'b0;

    // A lock held at an error of 7 Rs/128 takes no step and starts a new
    // round
    true_hyp      = 1'b0;
    search_hyp    = 1'b0;
    alias_advance = 6 - 7;
    wait_state(TRACK, reg_pll_dwell + 4 * reg_verify_win + 4000);
    wait_symbols(100);
    clear_log();
    fs_frame_locked = 1'b1;
    fs_frames_held  = 1'b1;
    fs_alias_held   = 1'b1;
    wait_state(SEARCH, 20);
    if (load_log.size() != 0) note_error("frequency load on a held lock at an error of 7");
    fs_alias_held   = 1'b0;
    fs_frames_held  = 1'b0;
    fs_frame_locked = 1'b0;
    alias_on   = 1'b0;
    true_hyp   = 1'b0;
    search_hyp = 1'b0;
    stop();
    finish_case("freq_step_held");
  endtask

  // A dropout whose every symbol carries a blank mark moves no loop and
  // loses no lock, and an unmarked one after it is still flagged
  task automatic case_blank_hold();
    logic [31:0] timing_before;
    true_phase = 1;
    true_hyp   = 1'b1;
    search_hyp = 1'b1;
    slips      = 0;
    signal_on  = 1'b1;
    clear_log();
    start(1'b0);
    wait_state(TRACK, 2000);
    wait_symbols(50);
    if (!sync_carrier_lock || !sync_timing_lock || !sync_trellis_lock)
      note_error("blank hold: lock flags before the marks");
    clear_log();
    mark_all = 1'b1;
    wait_symbols(2);
    signal_on = 1'b0;
    timing_before = sync_timing_int;
    wait_symbols(300);
    if (sync_state != TRACK) note_error("blank hold: TRACK left on marked symbols");
    if (sync_timing_int != timing_before) note_error("blank hold: timing integrator moved");
    // In TRACK the marked symbols coast: no proportional term, and the step
    // is the mean of I
    if (!coast_model || $signed(sync_timing_corr) != (coast_mean_model >>> 6))
      note_error("blank hold: the step is not the coasting mean over the marked symbols");
    if (!sync_carrier_lock || !sync_timing_lock || !sync_trellis_lock)
      note_error("blank hold: a lock flag fell on marked symbols");
    if (ev_lost_count != 0) note_error("blank hold: lost event");
    signal_on = 1'b1;
    wait_symbols(2);
    mark_all = 1'b0;
    wait_symbols(100);
    if (sync_state != TRACK) note_error("blank hold: TRACK left after the marks");
    signal_on = 1'b0;
    wait_state(LOST, 400);
    if (ev_lost_count != 1) note_error("blank hold: unmarked dropout not flagged");
    signal_on = 1'b1;
    stop();
    finish_case("blank_hold");
  endtask

  // In TRACK a strong report after a firm one keeps the lock, also at the
  // firm limit. After a report one LSB short of firm, or after another
  // strong report, it drops the trellis lock.
  task automatic case_track_resolver_firm();
    int switch_lead;
    int first_tick;
    true_phase  = 1;
    true_hyp    = 1'b1;
    search_hyp  = 1'b1;
    slips       = 0;
    signal_on   = 1'b1;
    switch_lead = int'(reg_res_switch);
    clear_log();
    start(1'b0);
    wait_state(TRACK, 2000);
    wait_symbols(2 * RES_PERIOD);
    clear_log();

    res_script = '{switch_lead};
    wait_symbols(3 * RES_PERIOD);
    res_script = '{-switch_lead, switch_lead};
    wait_symbols(4 * RES_PERIOD);
    if (sync_state != TRACK || ev_lost_count != 0 || !sync_trellis_lock) begin
      note_error("strong report after a firm one left TRACK");
    end

    first_tick = tick_count;
    res_script = '{-(switch_lead - 1), switch_lead};
    wait_state(LOST, 3 * RES_PERIOD);
    if (ev_lost_count != 1) note_error("strong report after a weak one kept TRACK");
    if (tick_count - first_tick > 2 * RES_PERIOD + 2) begin
      note_error($sformatf("LOST %0d symbols after the reports began", tick_count - first_tick));
    end
    wait_state(TRACK, 1000);
    wait_symbols(2 * RES_PERIOD);

    first_tick = tick_count;
    res_script = '{switch_lead, switch_lead};
    wait_state(LOST, 3 * RES_PERIOD);
    if (ev_lost_count != 2) note_error("two strong reports in a row kept TRACK");
    if (tick_count - first_tick > 2 * RES_PERIOD + 2) begin
      note_error($sformatf("LOST %0d symbols after the reports began", tick_count - first_tick));
    end
    wait_state(TRACK, 1000);
    stop();
    finish_case("track_resolver_firm");
  endtask

  // Hold test. A span at the hold level stays in TRACK. One LSB below, from
  // the middle of a part, goes to LOST at the end of that part, and from
  // the entry to TRACK at the end of the sixth part. Disabled, it holds.
  task automatic wait_lost_after(int ticks, output int lost_tick);
    lost_tick = -1;
    for (int k = 0; k < ticks * SYMBOL_CLOCKS; k++) begin
      @(negedge clk);
      if (sync_state == LOST) begin
        lost_tick = track_ticks;
        return;
      end
    end
  endtask

  task automatic case_track_hold();
    int entry;
    int switch_tick;
    int expected;
    int part_clock;
    int lost_tick;
    int level7;
    true_phase = 2;
    true_hyp   = 1'b1;
    search_hyp = 1'b1;
    slips      = 0;
    signal_on  = 1'b1;
    hold_peak  = int'(reg_verify_peak) + 200;
    hold_sum   = hold_level();
    hold_values_on = 1'b1;
    clear_log();
    start(1'b0);
    wait_state(TRACK, 2000);
    entry = tick_log[tick_log.size() - 1];
    wait_symbols(400);
    if (sync_state != TRACK || ev_lost_count != 0) note_error("span at the hold level left TRACK");

    // One LSB below from the middle of a part
    while (symbol_clock != 15 || (tick_count - entry) % 32 == 0) @(negedge clk);
    switch_tick = tick_count;
    hold_sum = hold_level() - 1;
    clear_log();
    wait_state(LOST, 40);
    expected = entry + 32 * ((switch_tick - entry) / 32 + 1);
    if (ev_lost_count != 1 || tick_log.size() < 1 || tick_log[0] != expected) begin
      note_error($sformatf("LOST at tick %0d, expected %0d", tick_log.size() ? tick_log[0] : -1,
                           expected));
    end

    // From the entry to TRACK, six parts first
    clear_log();
    wait_state(TRACK, 400);
    wait_state(LOST, 300);
    expect_walk('{TRACK, LOST}, '{192, -1});

    // Disabled, then enabled on a full span below the level, LOST in the
    // next clock
    reg_hold_enable = 1'b0;
    clear_log();
    wait_state(TRACK, 400);
    wait_symbols(400);
    if (sync_state != TRACK || ev_lost_count != 0) note_error("disabled hold test left TRACK");
    while (symbol_clock != 15) @(negedge clk);
    reg_hold_enable = 1'b1;
    @(negedge clk);
    if (sync_state != LOST || !sync_ev_lost || ev_lost_count != 0) begin
      note_error("enable on a failing span did not reach LOST in the next clock");
    end
    hold_values_on = 1'b0;

    // Part boundary. Increments come in the clock of each tick, and the one
    // of every 32nd TRACK tick leads the level by 31, so only the next part
    // may count it. The first part then holds 31 increments.
    inc_offset      = 0;
    hold_pattern_on = 1'b1;
    hold_first      = 0;
    clear_log();
    wait_state(TRACK, 400);
    hold_mark_clock = -1;
    for (int k = 0; k < 200 * SYMBOL_CLOCKS && sync_state != LOST; k++) @(negedge clk);
    part_clock = hold_mark_clock;
    if (sync_state != LOST || part_clock < 0) begin
      note_error("span of -30 on the part boundary kept TRACK");
    end else begin
      if (!sync_ev_lost || clock_count - part_clock != 4) begin
        note_error($sformatf("LOST %0d clocks after the part-ending tick, expected 4",
                             clock_count - part_clock));
      end
      if (!sync_freq_load || $signed(sync_freq_word) != freq_history[4]) begin
        note_error("hold loss did not load the oldest frequency copy");
      end
      @(negedge clk);
      if ($signed(sync_timing_int) != lost_tim_model) begin
        note_error($sformatf("hold loss loaded %0d, expected %0d", $signed(sync_timing_int), lost_tim_model));
      end
    end

    // With the first part at the level every span is zero and holds
    hold_first = 30;
    clear_log();
    wait_state(TRACK, 400);
    wait_symbols(400);
    if (sync_state != TRACK || ev_lost_count != 0) begin
      note_error("zero span on the part boundary left TRACK");
    end

    // An increment one clock before the tick counts in the part it ends
    stop();
    inc_offset      = SYMBOL_CLOCKS - 1;
    hold_pattern_on = 1'b0;
    slips           = 0;
    clear_log();
    start(1'b0);
    wait_state(TRACK, 2000);
    hold_first      = -1;
    hold_lead_phase = 31;
    hold_pattern_on = 1'b1;
    wait_symbols(400);
    if (sync_state != TRACK || ev_lost_count != 0) begin
      note_error("increment before the part-ending tick counted in the next part");
    end
    hold_pattern_on = 1'b0;
    hold_lead_phase = 0;
    inc_offset      = INC_OFFSET;
    stop();

    // A level raised in a part applies to the increments after the write,
    // and those before keep the lower level
    level7          = hold_level();
    reg_hold_level  = 4'd8;
    hold_sum        = level7 + 1;
    hold_values_on  = 1'b1;
    slips           = 0;
    clear_log();
    start(1'b0);
    wait_state(TRACK, 2000);
    entry = tick_log[tick_log.size() - 1];
    while (symbol_clock != 5 || tick_count - entry < 10) @(negedge clk);
    reg_hold_level = 4'd7;
    wait_lost_after(300, lost_tick);
    if (lost_tick != 192) begin
      note_error($sformatf("ACQ_HOLD write in the first part: LOST at TRACK tick %0d, expected 192",
                           lost_tick));
    end

    // A verify threshold raised in a part lifts the level from the write on
    hold_sum = level7;
    wait_state(TRACK, 400);
    wait_symbols(260);
    while (symbol_clock != 5 || track_ticks % 32 < 8 || track_ticks % 32 > 24) @(negedge clk);
    expected = 32 * (track_ticks / 32 + 1);
    reg_verify_res = reg_verify_res + 16'd16;
    wait_lost_after(40, lost_tick);
    if (lost_tick != expected) begin
      note_error($sformatf("ACQ_VERIFY write in TRACK: LOST at TRACK tick %0d, expected %0d",
                           lost_tick, expected));
    end
    reg_verify_res = reg_verify_res - 16'd16;
    hold_values_on = 1'b0;

    stop();
    finish_case("track_hold_loss");
  endtask

  // A 128-tick window whose sums pass also needs the hold statistic of its
  // last 64 ticks at the level. Tick 63 lies outside them and tick 64
  // inside, and with the hold test disabled the tail is not needed.
  task automatic verify_tail_round(int lead_tick, int lead, logic [2:0] next, string what);
    stop();
    tail_lead_tick  = lead_tick;
    tail_lead       = lead;
    tail_pattern_on = 1'b1;
    slips           = 0;
    start(1'b0);
    wait_state(VERIFY, 2000);
    for (int k = 0; k < 200 * SYMBOL_CLOCKS && sync_state == VERIFY; k++) @(negedge clk);
    if (sync_state != next) note_error($sformatf("%s: %s after VERIFY", what, state_name(sync_state)));
    tail_pattern_on = 1'b0;
  endtask

  task automatic case_verify_tail();
    true_phase     = 1;
    true_hyp       = 1'b0;
    search_hyp     = 1'b0;
    signal_on      = 1'b1;
    reg_verify_win = 16'd128;
    verify_tail_round(63, -1000, TRACK, "increment before the tail");
    verify_tail_round(64, -1, SEARCH, "tail one LSB below the level");
    verify_tail_round(64, 0, TRACK, "tail at the level");
    reg_hold_enable = 1'b0;
    verify_tail_round(64, -1, TRACK, "tail with the hold test disabled");
    reg_hold_enable = 1'b1;
    reg_verify_win  = 16'd64;
    stop();
    finish_case("verify_hold_tail");
  endtask

  // Switch on the third report of a 192-tick window, which falls inside the
  // tail of the wrong hypothesis. The restarted window must run its own 192
  // ticks and pass.
  task automatic case_verify_tail_switch();
    int switch_tick;
    bit entry_hyp;
    true_phase     = 0;
    true_hyp       = 1'b1;
    search_hyp     = 1'b0;
    slips          = 0;
    res_quiet      = 1'b1;
    reg_verify_win = 16'd192;
    clear_log();
    start(1'b0);
    wait_state(VERIFY, 2000);
    res_script = '{-40000, -40000, 40000};
    entry_hyp  = sync_hyp_sel;
    for (int k = 0; k < 200 * SYMBOL_CLOCKS && sync_hyp_sel == entry_hyp; k++) @(negedge clk);
    switch_tick = verify_ticks;
    if (sync_hyp_sel == entry_hyp) note_error("hypothesis not switched");
    if (switch_tick <= 128) note_error($sformatf("switch at VERIFY tick %0d, not in the tail", switch_tick));
    wait_state(TRACK, 1000);
    wait_symbols(2);
    expect_walk('{SEARCH, FINE, PLL, VERIFY, TRACK},
                '{search_symbols(0), fine_symbols(), reg_pll_dwell, -1, -1});
    if (state_log.size() >= 5 && tick_log[4] - tick_log[3] != switch_tick + 192) begin
      note_error($sformatf("VERIFY lasted %0d symbols, switch at tick %0d",
                           tick_log[4] - tick_log[3], switch_tick));
    end
    if (verify_starts != 2) note_error($sformatf("%0d verify grid starts", verify_starts));
    res_script.delete();
    reg_verify_win = 16'd64;
    stop();
    finish_case("verify_tail_switch");
  endtask

  // Window means exactly at the thresholds pass, one LSB below fails
  task automatic case_verify_statistics();
    int margins[3][2] = '{'{0, 0}, '{-1, 0}, '{0, -1}};
    true_phase = 1;
    true_hyp   = 1'b0;
    search_hyp = 1'b0;
    signal_on  = 1'b1;
    foreach (margins[m]) begin
      peak_margin = margins[m][0];
      res_margin  = margins[m][1];
      slips = 0;
      clear_log();
      start(1'b0);
      wait_state(VERIFY, 2000);
      while (sync_state == VERIFY) @(negedge clk);
      if ((sync_state == TRACK) != (m == 0)) begin
        note_error($sformatf("peak margin %0d, resolver margin %0d: %s after VERIFY", peak_margin,
                             res_margin, state_name(sync_state)));
      end
      stop();
    end
    peak_margin = 200;
    res_margin  = 200;
    finish_case("verify_statistics");
  endtask

  // A frequency that keeps moving through VERIFY restarts the 64-tick
  // window once and enters TRACK after the second window, while a slow one
  // passes the first window
  // A part whose one large increment would lift it above the level without
  // the clip leaves TRACK, and a part whose one large negative increment
  // would sink it stays
  task automatic case_track_loss_clip();
    int entry;
    true_phase = 2;
    true_hyp   = 1'b1;
    search_hyp = 1'b1;
    slips      = 0;
    signal_on  = 1'b1;
    hold_peak  = int'(reg_verify_peak) + 200;
    hold_sum   = hold_level() + 200;
    hold_values_on = 1'b1;
    clear_log();
    start(1'b0);
    wait_state(TRACK, 2000);
    entry = tick_count;
    hold_values_on  = 1'b0;
    clip_big        = clip_limit() + 5000;
    clip_rest       = -100;
    clip_pattern_on = 1'b1;
    wait_symbols(192 + 40);
    if (sync_state == TRACK || ev_lost_count != 1) begin
      note_error($sformatf("clipped high increment: %s at tick %0d of TRACK, %0d losses",
                           state_name(sync_state), tick_count - entry, ev_lost_count));
    end

    clip_pattern_on = 1'b0;
    hold_values_on  = 1'b1;
    wait_state(TRACK, 600);
    hold_values_on  = 1'b0;
    clip_big        = -clip_limit() - 5000;
    clip_rest       = 110;
    clip_pattern_on = 1'b1;
    clear_log();
    wait_symbols(400);
    if (sync_state != TRACK || tick_log.size() != 0) note_error("clipped low increment left TRACK");

    // Clip value from above: a wider clip would keep this part up
    clip_pattern_on = 1'b0;
    hold_values_on  = 1'b1;
    wait_symbols(64);
    hold_values_on  = 1'b0;
    clip_big        = clip_limit() + 184;
    clip_rest       = -85;
    clip_pattern_on = 1'b1;
    entry           = tick_count;
    wait_symbols(192 + 40);
    if (sync_state == TRACK || ev_lost_count != 1) begin
      note_error($sformatf("increment above the clip: %s at tick %0d, %0d losses", state_name(sync_state),
                           tick_count - entry, ev_lost_count));
    end

    // Clip value from below: a narrower clip would sink this part
    clip_pattern_on = 1'b0;
    hold_values_on  = 1'b1;
    wait_state(TRACK, 600);
    hold_values_on  = 1'b0;
    clip_big        = clip_limit() - 16;
    clip_rest       = -77;
    clip_pattern_on = 1'b1;
    clear_log();
    wait_symbols(400);
    if (sync_state != TRACK || tick_log.size() != 0) note_error("increment below the clip left TRACK");
    clip_pattern_on = 1'b0;
    stop();
    finish_case("track_loss_clip");
  endtask

  task automatic case_verify_drift();
    true_phase = 1;
    true_hyp   = 1'b0;
    search_hyp = 1'b0;
    slips      = 0;
    signal_on  = 1'b1;
    freq_step  = 20000;
    clear_log();
    start(1'b0);
    wait_state(TRACK, 2000);
    wait_symbols(1);
    expect_walk('{SEARCH, FINE, PLL, VERIFY, TRACK}, '{-1, -1, -1, 2 * reg_verify_win, -1});
    stop();
    freq_step = 4000;
    clear_log();
    start(1'b0);
    wait_state(TRACK, 2000);
    wait_symbols(1);
    expect_walk('{SEARCH, FINE, PLL, VERIFY, TRACK}, '{-1, -1, -1, reg_verify_win, -1});
    stop();

    // Gross move in the window after the restart
    freq_step = 48000;
    clear_log();
    start(1'b0);
    wait_state(VERIFY, 2000);
    wait_symbols(2 * reg_verify_win + 8);
    expect_walk('{SEARCH, FINE, PLL, VERIFY, SEARCH}, '{-1, -1, -1, 2 * reg_verify_win, -1});
    stop();
    freq_step = 1031;
    finish_case("verify_drift");
  endtask

  task automatic case_lost_timeout();
    true_phase = 2;
    true_hyp   = 1'b1;
    search_hyp = 1'b1;
    slips      = 0;
    signal_on  = 1'b1;
    start(1'b0);
    wait_state(TRACK, 2000);
    clear_log();
    signal_on = 1'b0;
    wait_state(LOST, 100);
    wait_state(SEARCH, 400);
    wait_symbols(1);
    expect_walk('{LOST, SEARCH}, '{reg_lost_timeout, -1});
    if (clear_count != 1) note_error("no loop clear on timeout");
    signal_on = 1'b1;
    stop();
    finish_case("lost_timeout_search");
  endtask

  task automatic case_verify_timeout();
    true_phase = 1;
    true_hyp   = 1'b0;
    search_hyp = 1'b0;
    slips      = 0;
    signal_on  = 1'b1;
    clear_log();
    start(1'b0);
    wait_state(VERIFY, 2000);
    signal_on = 1'b0;
    wait_state(SEARCH, 200);
    wait_symbols(1);
    expect_walk('{SEARCH, FINE, PLL, VERIFY, SEARCH}, '{-1, -1, -1, reg_verify_win, -1});
    signal_on = 1'b1;
    stop();
    finish_case("verify_timeout_search");
  endtask

  task automatic case_restart(bit by_commit);
    true_phase = 0;
    true_hyp   = 1'b0;
    search_hyp = 1'b0;
    slips      = 0;
    start(1'b0);
    wait_state(TRACK, 2000);
    clear_log();
    while (symbol_clock != 15) @(negedge clk);
    if (by_commit) reg_commit_acq = 1'b1;
    else reg_acq_restart = 1'b1;
    @(negedge clk);
    reg_commit_acq  = 1'b0;
    reg_acq_restart = 1'b0;
    repeat (3) @(negedge clk);
    if (sync_state != SEARCH || clear_count != 1) note_error("no restart at SEARCH");
    if (sync_carrier_lock || sync_timing_lock || sync_trellis_lock) note_error("locks kept");
    if (sync_timing_int != 0) note_error("timing integrator kept");
    slips = 0;
    wait_state(TRACK, 2000);
    if (slips != 3 + 1) note_error($sformatf("%0d slips after restart", slips));
    stop();
    finish_case(by_commit ? "restart_by_commit" : "restart_by_register");
  endtask

  // Restart in PLL
  task automatic case_restart_pll(bit by_commit);
    true_phase = 2;
    true_hyp   = 1'b0;
    search_hyp = 1'b0;
    slips      = 0;
    signal_on  = 1'b1;
    start(1'b0);
    wait_state(PLL, 2000);
    clear_log();
    while (symbol_clock != 15) @(negedge clk);
    if (sync_state != PLL) note_error("PLL left before the restart");
    if (by_commit) reg_commit_acq = 1'b1;
    else reg_acq_restart = 1'b1;
    @(negedge clk);
    reg_commit_acq  = 1'b0;
    reg_acq_restart = 1'b0;
    repeat (3) @(negedge clk);
    if (sync_state != SEARCH || clear_count != 1) note_error("no restart at SEARCH");
    if (sync_timing_int != 0) note_error("timing integrator kept");
    slips = 0;
    load_log.delete();
    verify_starts = 0;
    wait_state(TRACK, 2000);
    wait_symbols(2);
    expect_walk('{SEARCH, FINE, PLL, VERIFY, TRACK},
                '{-1, fine_symbols(), reg_pll_dwell, reg_verify_win, -1});
    expect_loads();
    if (slips != 3 + (true_phase + 1) % 4) note_error($sformatf("%0d slips after restart", slips));
    stop();
    finish_case(by_commit ? "restart_in_pll_by_commit" : "restart_in_pll_by_register");
  endtask

  // Disable in each state: the next state is IDLE from any state
  task automatic case_disable_each_state();
    logic [2:0] targets[6] = '{SEARCH, FINE, PLL, VERIFY, TRACK, LOST};
    foreach (targets[i]) begin
      true_phase = 1;
      true_hyp   = 1'b0;
      search_hyp = 1'b0;
      slips      = 0;
      signal_on  = 1'b1;
      start(1'b0);
      if (targets[i] == LOST) begin
        wait_state(TRACK, 2000);
        signal_on = 1'b0;
      end
      wait_state(targets[i], 2000);
      while (symbol_clock != 15) @(negedge clk);
      if (sync_state != targets[i]) note_error($sformatf("left %s before the disable",
                                                         state_name(targets[i])));
      reg_enable = 1'b0;
      repeat (2) @(negedge clk);
      if (sync_state != IDLE) note_error($sformatf("%s not left for IDLE on disable",
                                                   state_name(targets[i])));
      if (sync_out_en || sync_lost || sync_pll_en) note_error("IDLE controls after disable");
      repeat (2) @(negedge clk);
      signal_on = 1'b1;
    end
    finish_case("disable_each_state");
  endtask

  task automatic case_timing_loop();
    true_phase     = 2;
    true_hyp       = 1'b1;
    search_hyp     = 1'b1;
    slips          = 0;
    reg_verify_win = 16'd2000;
    start(1'b0);
    wait_state(PLL, 2000);
    // Early samples give a positive error and a larger step
    reg_index_pair = 2'd1;
    timing_bias_on = 1'b1;
    timing_bias = 8000;
    wait_symbols(20);
    if ($signed(sync_timing_corr) <= 0) note_error("correction sign");
    // Integrator limits with the integral shift at zero
    reg_tim_ki_acq = 5'd0;
    timing_bias = 30000;
    wait_symbols(4);
    if ($signed(sync_timing_int) != CORR_MAX) note_error("upper limit not held");
    timing_bias = -30000;
    wait_symbols(6);
    if ($signed(sync_timing_int) != CORR_MIN) note_error("lower limit not held");
    timing_bias_on = 1'b0;
    reg_tim_ki_acq = 5'd12;
    reg_verify_win = 16'd64;
    reg_index_pair = 2'd0;
    stop();
    finish_case("timing_loop_sign_and_limits");
  endtask

  // Constant D with Y_on fixed, so every open strobe moves I by the same
  // step. Returns whether I stayed put over the symbols.
  task automatic hold_check(int symbols, output bit flat, output bit zero_prop);
    longint held;
    flat = 1'b1;
    zero_prop = 1'b1;
    held = $signed(sync_timing_int);
    for (int k = 0; k < symbols; k++) begin
      wait_symbols(1);
      if ($signed(sync_timing_int) != held) flat = 1'b0;
      if (sync_timing_corr != sync_timing_int[25:0]) zero_prop = 1'b0;
    end
  endtask

  task automatic case_info_gate();
    bit flat;
    bit zero_prop;
    true_phase     = 2;
    true_hyp       = 1'b1;
    search_hyp     = 1'b1;
    slips          = 0;
    reg_verify_win = 16'd4000;
    start(1'b0);
    wait_state(PLL, 2000);
    timing_bias_on = 1'b1;
    timing_bias    = 6000;
    reg_index_pair = 2'd2;
    // a periodic stretch closes the gate from its fourth symbol on
    for (int period = 1; period <= 2; period++) begin
      pair_first = 2'(period + 1);
      pair_mode  = period;
      wait_symbols(4);
      hold_check(12, flat, zero_prop);
      if (!flat || !zero_prop) note_error($sformatf("period %0d stretch moved the loop", period));
      pair_mode = 0;
      hold_check(8, flat, zero_prop);
      if (flat) note_error($sformatf("random data after period %0d left the loop still", period));
    end
    // run setting 0 closes every strobe, 7 lets a short stretch through
    reg_tim_info_run = 3'd0;
    hold_check(8, flat, zero_prop);
    if (!flat || !zero_prop) note_error("run setting 0 left a strobe open");
    reg_tim_info_run = 3'd7;
    pair_mode = 1;
    hold_check(6, flat, zero_prop);
    if (flat) note_error("run setting 7 closed a short stretch");
    reg_tim_info_run = 3'd1;
    wait_symbols(4);
    hold_check(8, flat, zero_prop);
    if (!flat) note_error("run setting 1 left a constant stretch open");
    // disabled, the constant stretch moves the loop again
    reg_tim_info_en = 1'b0;
    hold_check(6, flat, zero_prop);
    if (flat) note_error("disabled gate closed a strobe");
    reg_tim_info_en  = 1'b1;
    reg_tim_info_run = 3'd2;
    reg_index_pair   = 2'd0;
    pair_mode        = 0;
    timing_bias_on   = 1'b0;
    reg_verify_win   = 16'd64;
    stop();
    finish_case("timing_info_gate");
  endtask

  // In TRACK a closed gate makes the step coast on the mean of I, which
  // lags an I that has been pushed around; random data brings I + p back
  task automatic case_coast_mean();
    longint held;
    bit     moved;
    true_phase = 1;
    true_hyp   = 1'b1;
    search_hyp = 1'b1;
    slips      = 0;
    signal_on  = 1'b1;
    start(1'b0);
    wait_state(TRACK, 2000);
    timing_bias_on = 1'b1;
    timing_bias    = 6000;
    wait_symbols(60);
    timing_bias = -3000;
    wait_symbols(20);
    pair_first = 2'd2;
    pair_mode  = 1;
    wait_symbols(4);
    held  = $signed(sync_timing_corr);
    moved = 1'b0;
    for (int k = 0; k < 40; k++) begin
      wait_symbols(1);
      if ($signed(sync_timing_corr) != held) moved = 1'b1;
    end
    if (moved) note_error("coast: the step moved on a closed gate");
    if (!coast_model || held != (coast_mean_model >>> 6))
      note_error($sformatf("coast: step %0d, mean of I %0d", held, coast_mean_model >>> 6));
    if (held == $signed(sync_timing_int)) note_error("coast: the mean equals I, the case proves nothing");
    pair_mode = 0;
    wait_symbols(8);
    if (coast_model) note_error("coast: random data left the loop coasting");
    timing_bias_on = 1'b0;
    stop();
    finish_case("coast_mean");
  endtask

  // About 1,000 symbols into TRACK the coasting mean reaches a shift of 10,
  // and the history copies it instead of the history mean from then on.
  // A bias that turns midway makes the two differ, and a dropout loads the
  // oldest copy.
  task automatic case_history_long();
    true_phase = 1;
    true_hyp   = 1'b1;
    search_hyp = 1'b1;
    slips      = 0;
    signal_on  = 1'b1;
    clear_log();
    start(1'b0);
    wait_state(TRACK, 2000);
    hist_long_seen = 1'b0;
    timing_bias_on = 1'b1;
    timing_bias    = 400;
    wait_symbols(800);
    timing_bias = -400;
    wait_symbols(1300);
    timing_bias_on = 1'b0;
    if (sync_state != TRACK) note_error("history long: TRACK left before the dropout");
    if (coast_shift_model < 10) begin
      note_error($sformatf("history long: mean shift %0d after 2,100 symbols", coast_shift_model));
    end
    if (tim_history[4] == tim_history_h[4]) begin
      note_error($sformatf("history long: oldest copy %0d equals the history mean, shift %0d, I %0d",
                           tim_history[4], coast_shift_model, $signed(sync_timing_int)));
    end
    signal_on = 1'b0;
    wait_state(LOST, 400);
    if (!hist_long_seen) note_error("history long: no copy of the coasting mean taken");
    // the clock after entry holds the loaded I; the step compare checks
    // every clock as well
    if ($signed(sync_timing_int) != tim_history[4]) begin
      note_error($sformatf("history long: LOST loaded %0d, coasting mean copy %0d",
                           $signed(sync_timing_int), tim_history[4]));
    end
    signal_on = 1'b1;
    stop();
    finish_case("history_long");
  endtask

  task automatic case_hysteresis();
    // Stay in SEARCH, where the detectors run uncleared, and hold each
    // carrier metric level for three windows
    int levels[8] = '{0, 9000, 5000, 3000, 5000, 9000, 3000, 12000};
    bit expect_flag[8] = '{0, 1, 1, 0, 0, 1, 0, 1};
    reg_search_dwell = 16'd5000;
    signal_on = 1'b0;
    start(1'b0);
    carrier_level_on = 1'b1;
    for (int n = 0; n < 8; n++) begin
      carrier_level = levels[n];
      wait_symbols(3 << reg_car_win);
      if (sync_carrier_lock != expect_flag[n]) begin
        note_error($sformatf("level %0d: flag %0d", levels[n], sync_carrier_lock));
      end
    end
    carrier_level_on = 1'b0;
    reg_search_dwell = 16'd16;
    signal_on = 1'b1;
    stop();
    finish_case("carrier_lock_hysteresis");
  endtask

  task automatic case_reset_mid();
    true_phase = 1;
    true_hyp   = 1'b1;
    search_hyp = 1'b1;
    slips      = 0;
    start(1'b0);
    wait_state(TRACK, 2000);
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    if (sync_state != IDLE || sync_out_en || sync_timing_corr != 0 || sync_carrier_lock ||
        sync_slip || sync_pll_en) begin
      note_error("outputs not reset");
    end
    @(negedge clk);
    rst_n = 1'b1;
    slips = 0;
    clear_log();
    wait_state(TRACK, 2000);
    expect_walk('{SEARCH, FINE, PLL, VERIFY, TRACK},
                '{search_symbols(1) + 0, fine_symbols(), reg_pll_dwell, reg_verify_win, -1});
    expect_loads();
    stop();
    finish_case("reset_mid_track");
  endtask

  // ==========================================================================
  // First windows after a reset
  // ==========================================================================
  // Counts the values each detector keeps after the clears that follow a
  // release, and the clock of the value that fills the first window.
  longint cycle = 0;
  bit     window_watch = 1'b0;
  longint release_cycle = -1;
  bit     was_reset = 1'b0;
  int     dec_kept = 0;
  int     metric_kept = 0;
  longint dec_close = -1;
  longint metric_close = -1;
  longint car_rise = -1;
  longint tim_rise = -1;
  longint trl_rise = -1;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    was_reset <= !rst_n;
    if (rst_n && was_reset) release_cycle = cycle;
    if (window_watch && rst_n) begin
      if (sync_state != IDLE && !sync_loop_clear) begin
        if (ssp_dec_valid) begin
          dec_kept++;
          if (dec_kept == (1 << reg_car_win)) dec_close = cycle;
        end
        if (vit_metric_valid) begin
          metric_kept++;
          if (metric_kept == (1 << reg_trl_win)) metric_close = cycle;
        end
      end
      if (sync_carrier_lock && car_rise < 0) car_rise = cycle;
      if (sync_timing_lock && tim_rise < 0) tim_rise = cycle;
      if (sync_trellis_lock && trl_rise < 0) trl_rise = cycle;
      if (cycle == release_cycle && (sync_state != IDLE || sync_loop_clear || sync_slip)) begin
        note_error("first clock after reset not a quiet IDLE");
      end
      if (cycle == release_cycle + 1 && (sync_state != SEARCH || !sync_loop_clear)) begin
        note_error("no entry to SEARCH with a clear after reset");
      end
    end
  end

  // Enable stays high through the reset. Good values on every strobe set
  // each flag on its first window, so the flag rises a fixed delay after
  // the value that fills that window.
  task automatic case_reset_first_window();
    reg_car_win = 4'd2;
    reg_tim_win = 4'd2;
    reg_trl_win = 4'd2;
    reg_search_dwell = 16'd5000;
    signal_on = 1'b0;
    carrier_level = 12000;
    carrier_level_on = 1'b1;
    timing_bias = 0;
    timing_bias_on = 1'b1;
    metric_level = 12000;
    metric_level_on = 1'b1;
    // Decided symbols of period three keep the information gate open, so
    // every strobe counts toward the windows
    pair_mode = 3;
    start(1'b0);
    wait_symbols(12);
    if (!sync_carrier_lock || !sync_timing_lock || !sync_trellis_lock) begin
      note_error("no lock to reset");
    end

    for (int offset = 0; offset < 4; offset++) begin
      @(negedge clk);
      rst_n = 1'b0;
      repeat (3) @(negedge clk);
      if (sync_state != IDLE || sync_carrier_lock || sync_timing_lock || sync_trellis_lock ||
          sync_loop_clear || sync_timing_int != 0 || sync_timing_corr != 0) begin
        note_error("outputs not reset");
      end
      while (symbol_clock != (DEC_OFFSET + SYMBOL_CLOCKS - 1 - offset) % SYMBOL_CLOCKS) begin
        @(negedge clk);
      end
      dec_kept     = 0;
      metric_kept  = 0;
      dec_close    = -1;
      metric_close = -1;
      car_rise     = -1;
      tim_rise     = -1;
      trl_rise     = -1;
      window_watch = 1'b1;
      rst_n = 1'b1;
      wait_symbols(8);
      window_watch = 1'b0;
      if (dec_close < 0 || metric_close < 0) note_error("first windows not filled");
      if (car_rise != dec_close + 5) begin
        note_error($sformatf("offset %0d: carrier lock %0d clocks after the window", offset,
                             car_rise - dec_close));
      end
      if (tim_rise != dec_close + 6) begin
        note_error($sformatf("offset %0d: timing lock %0d clocks after the window", offset,
                             tim_rise - dec_close));
      end
      if (trl_rise != metric_close + 5) begin
        note_error($sformatf("offset %0d: trellis lock %0d clocks after the window", offset,
                             trl_rise - metric_close));
      end
    end

    carrier_level_on = 1'b0;
    timing_bias_on = 1'b0;
    metric_level_on = 1'b0;
    signal_on = 1'b1;
    reg_car_win = 4'd4;
    reg_tim_win = 4'd4;
    reg_trl_win = 4'd4;
    reg_search_dwell = 16'd16;
    pair_mode = 0;
    stop();
    finish_case("reset_first_window");
  endtask

  // Strobe raised on the edge that brings a tick, with the update of M that
  // the tick would make
  task automatic tick_with(ref logic strobe, output longint update);
    while (1) begin
      @(posedge clk);
      if (symbol_clock == SYMBOL_CLOCKS - 1) break;
    end
    @(negedge clk);
    strobe = 1'b1;
    update = ((longint'($signed(sync_timing_int)) <<< 6) - longint'(dut.sync_tim_avg)) >>> 6;
    @(negedge clk);
    strobe = 1'b0;
  endtask

  // A timing clear or a LOST load in the clock after a tick drops that
  // tick's update of the integrator mean, so M holds exactly the cleared or
  // loaded value
  task automatic case_mean_tick_load();
    longint update;
    longint expected;
    true_phase = 1;
    true_hyp   = 1'b0;
    search_hyp = 1'b0;
    slips      = 0;
    signal_on  = 1'b1;

    // Clear
    start(1'b0);
    wait_state(TRACK, 2000);
    wait_symbols(100);
    tick_with(reg_acq_restart, update);
    if (!dut.ctrl_tim_clear) note_error("clear not in the clock after the tick");
    if (update == 0) note_error("tick with no update of the mean");
    @(negedge clk);
    if (dut.sync_tim_avg != 0) note_error($sformatf("mean %0d after a clear, expected 0", dut.sync_tim_avg));
    wait_symbols(3);
    if (dut.sync_tim_avg != 0) note_error($sformatf("mean %0d in SEARCH, expected 0", dut.sync_tim_avg));
    stop();

    // Load, by enabling the hold test on a failing span
    slips           = 0;
    hold_peak       = int'(reg_verify_peak) + 200;
    hold_sum        = hold_level() - 1;
    hold_values_on  = 1'b1;
    reg_hold_enable = 1'b0;
    start(1'b0);
    wait_state(TRACK, 2000);
    wait_symbols(400);
    tick_with(reg_hold_enable, update);
    reg_hold_enable = 1'b1;
    if (!dut.ctrl_tim_load) note_error("load not in the clock after the tick");
    if (update == 0) note_error("tick with no update of the mean");
    @(negedge clk);
    expected = lost_tim_model <<< 6;
    if (longint'(dut.sync_tim_avg) != expected) begin
      note_error($sformatf("mean %0d after a LOST load, expected %0d", dut.sync_tim_avg, expected));
    end
    hold_values_on = 1'b0;
    stop();
    finish_case("mean_tick_clear_and_load");
  endtask

  // Amplitude mean, scale and scaled thresholds against the model, checked
  // on every symbol one clock ahead of its decision strobe, over the gear
  // steps, each index pair, a threshold and level write, the 16-bit limit of
  // the magnitude and the clear in IDLE
  task automatic amp_check(int symbols, output int mismatches);
    mismatches = 0;
    repeat (symbols) begin
      automatic longint mean, scale, peak, res;
      while (symbol_clock != DEC_OFFSET - 1) @(negedge clk);
      mean  = amp_mean_model >>> AMP_FRAC;
      scale = (mean * amp_recip_model(reg_index_pair)) >>> 15;
      peak  = (longint'(reg_verify_peak) * scale) >>> 15;
      res   = (longint'(reg_verify_res) * scale) >>> 15;
      if (longint'(dut.u_amp.amp_mean) != mean || longint'(dut.u_amp.amp_scale) != scale ||
          longint'(dut.u_amp.amp_verify_peak) != peak || longint'(dut.u_amp.amp_verify_res) != res ||
          dut.u_amp.amp_hold_level != reg_hold_level) begin
        if (mismatches < 5) begin
          note_error($sformatf("amplitude: mean %0d scale %0d P' %0d Q' %0d k' %0d, expected %0d %0d %0d %0d %0d",
                               dut.u_amp.amp_mean, dut.u_amp.amp_scale, dut.u_amp.amp_verify_peak,
                               dut.u_amp.amp_verify_res, dut.u_amp.amp_hold_level, mean, scale, peak, res,
                               reg_hold_level));
        end
        mismatches++;
      end
      @(negedge clk);
    end
  endtask

  task automatic case_amp_scale();
    int mismatches;
    int total = 0;
    logic [15:0] peak_saved = reg_verify_peak;
    logic [3:0] level_saved = reg_hold_level;
    release dut.u_amp.amp_scale;
    // The reference of each pair in IDLE, a scale of exactly 1.0
    for (int pair = 3; pair >= 0; pair--) begin
      reg_index_pair = 2'(pair);
      amp_check(2, mismatches);
      total += mismatches;
      if (dut.u_amp.amp_scale != SCALE_ONE) note_error($sformatf("scale %0d in IDLE, pair %0d", dut.u_amp.amp_scale, pair));
    end
    // Held through the acquisition, then learnt in TRACK over the gear steps,
    // marked symbols left out
    true_phase = 1;
    true_hyp   = 1'b1;
    search_hyp = 1'b1;
    slips      = 0;
    signal_on  = 1'b1;
    start(1'b0);
    for (int k = 0; k < 3000 && sync_state != TRACK; k++) begin
      amp_check(1, mismatches);
      total += mismatches;
    end
    amp_pattern_on = 1'b1;
    amp_check(600, mismatches);
    total += mismatches;
    mark_all = 1'b1;
    amp_check(8, mismatches);
    total += mismatches;
    mark_all = 1'b0;
    amp_level = 22000;
    amp_check(600, mismatches);
    total += mismatches;
    if (sync_state != TRACK) note_error("amplitude: TRACK left");
    // Largest peak threshold and level, which the stub's increments follow
    reg_verify_peak = 16'hFFFF;
    reg_hold_level  = 4'd15;
    amp_check(100, mismatches);
    total += mismatches;
    // Held outside TRACK
    signal_on = 1'b0;
    amp_check(300, mismatches);
    total += mismatches;
    if (sync_state == TRACK) note_error("amplitude: TRACK kept without signal");
    signal_on = 1'b1;
    reg_verify_peak = peak_saved;
    reg_hold_level  = level_saved;
    amp_check(20, mismatches);
    total += mismatches;
    // A restart sets the reference again
    reg_acq_restart = 1'b1;
    @(negedge clk);
    reg_acq_restart = 1'b0;
    amp_check(20, mismatches);
    total += mismatches;
    stop();
    if (total != 0) note_error($sformatf("amplitude: %0d symbols off the model", total));
    amp_pattern_on = 1'b0;
    amp_level      = 30000;
    force dut.u_amp.amp_scale = SCALE_ONE;
    finish_case("amplitude_scale");
  endtask

  // The other cases hold the quiet flag set. Here a span below the level
  // from the entry to TRACK is flagged by the short span at tick 192 while
  // the on-time magnitude sits below 3/4 of the reference, and only by the
  // long span at tick 512 while it sits above.
  task automatic case_track_hold_quiet();
    int lost_tick;
    release dut.u_amp.amp_quiet;
    true_phase = 2;
    true_hyp   = 1'b1;
    search_hyp = 1'b1;
    slips      = 0;
    signal_on  = 1'b1;
    hold_peak  = int'(reg_verify_peak) + 200;
    hold_sum   = hold_level() - 1;
    amp_span   = 500;

    // Low magnitude
    amp_level      = 12000;
    amp_pattern_on = 1'b1;
    hold_values_on = 1'b1;
    clear_log();
    start(1'b0);
    wait_state(TRACK, 2000);
    wait_lost_after(600, lost_tick);
    if (lost_tick != 192) begin
      note_error($sformatf("quiet magnitude: LOST at TRACK tick %0d, expected 192", lost_tick));
    end

    // Signal magnitude
    amp_level = 30000;
    wait_state(TRACK, 600);
    wait_lost_after(700, lost_tick);
    if (lost_tick != 512) begin
      note_error($sformatf("signal magnitude: LOST at TRACK tick %0d, expected 512", lost_tick));
    end

    hold_values_on = 1'b0;
    amp_pattern_on = 1'b0;
    amp_span       = 3000;
    stop();
    force dut.u_amp.amp_quiet = 1'b1;
    finish_case("track_hold_quiet");
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    force dut.u_amp.amp_scale = SCALE_ONE;
    force dut.u_amp.amp_quiet = 1'b1;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    case_walk(2, 1'b1);
    case_walk(3, 1'b0);
    case_walk(0, 1'b1);
    case_hyp_switch_fine();
    case_hyp_switch_pll();
    case_hyp_switch_verify();
    case_hyp_alternating();
    case_lost_and_back();
    case_timing_step();
    case_freq_step();
    case_freq_step_held();
    case_blank_hold();
    case_track_resolver_firm();
    case_verify_statistics();
    case_verify_tail();
    case_verify_tail_switch();
    case_track_hold();
    case_verify_drift();
    case_track_loss_clip();
    case_lost_timeout();
    case_verify_timeout();
    case_restart(1'b0);
    case_restart(1'b1);
    case_restart_pll(1'b0);
    case_restart_pll(1'b1);
    case_disable_each_state();
    case_timing_loop();
    case_info_gate();
    case_coast_mean();
    case_history_long();
    case_hysteresis();
    case_reset_mid();
    case_reset_first_window();
    case_mean_tick_load();
    case_amp_scale();
    case_track_hold_quiet();

    $display("cycles: %0d", watchdog_cycles);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_sync failed");
    $finish;
  end

endmodule
