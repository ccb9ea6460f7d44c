// ============================================================================
// pcpm_test_acq.svh : acquisition, relock and noise trials
// ============================================================================

// A frame is frame-synced data when it matches a transmitted frame with a
// payload bit error rate under 1e-2, ten times the rate at the threshold
// Eb/N0 of the trials.
localparam real ACQ_GOOD_BER = 1.0e-2;

// Frame watch
int unsigned     acq_frames_seen;
int unsigned     acq_frames_good;
int unsigned     acq_frames_wrong;
int              acq_good_after = -1;
longint unsigned acq_first_good;
bit [2:0]        acq_state;
bit [1:0]        acq_frame_state;
longint unsigned acq_first_track;
longint unsigned acq_first_frame_lock;
longint unsigned acq_symbol_base;
longint          acq_fll_sum;
int unsigned     acq_fll_count;

function automatic longint unsigned acq_symbol();
  return tx.symbol_count - acq_symbol_base;
endfunction

// Trial link: +PAIR, +RATE=low, +FRAME_LEN (bits) and +SYNC_BITS=64, then
// the usual channel plusargs. The low rate is 0.5 Msym/s, 40 samples per
// symbol through CIC 5 and the half-band.
localparam bit [63:0] ACQ_SYNC_64 = 64'h95D4_83A6_086D_1EC5;

function automatic pcpm_link_t acq_link();
  pcpm_link_t  link = default_link();
  int unsigned pair = 0;
  int unsigned sync_bits = 32;
  string       rate = "default";
  void'($value$plusargs("PAIR=%d", pair));
  void'($value$plusargs("RATE=%s", rate));
  void'($value$plusargs("FRAME_LEN=%d", link.frame_len));
  void'($value$plusargs("SYNC_BITS=%d", sync_bits));
  if (sync_bits == 64) begin
    frames.sync_pattern = ACQ_SYNC_64;
    frames.sync_len     = 64;
  end
  link.index_pair  = 2'(pair);
  link.freq_offset = 0.02;
  if (rate == "low") begin
    link.clocks_per_symbol  = 1150.0;
    link.samples_per_symbol = 40.0;
    link.cic_factor         = 5;
    link.hb_mode            = PCPM_HB_DECIM;
  end
  return link_overrides(link);
endfunction

// +TRACE_ACQ logs every search dwell result, every controller state change
// and, each 64 symbols from FINE on, the loops beside the true carrier
// offset. The sampling phase is the transmitter's symbol position at the
// instant of each symbol strobe, in symbols. It carries the latency of the
// chain, so a good lock settles on a fixed value for a given rate (about
// 0.82 at the default rate of the trials), and the timing error is the
// distance from that value. +TRACE_HOLD adds, in TRACK, every change of
// the trellis detector's flag and the resolver flag and every strong report
// against the selection.
real acq_sample_phase;
real acq_sample_phase_base;
real acq_input_ratio = 1.0;

function automatic string acq_trace_loops();
  return $sformatf({"NCO %0.5f true %0.5f average %0.5f of Rs, timing integrator %0d, sampling phase %0.3f, ",
                    "DC %0d %0d, gain %0d"},
                   real'($signed(u_dut.nco_freq)) * 4.0 / 4294967296.0, channel.freq_offset,
                   real'($signed(u_dut.u_sync.u_ctrl.u_freq.freq_mean)) * 4.0 / 4294967296.0,
                   $signed(u_dut.sync_timing_int), acq_sample_phase, $signed(u_dut.in_dc_i),
                   $signed(u_dut.in_dc_q), u_dut.in_agc_gain);
endfunction

// Timing move of the last ticks of a verify window, in steps D
function automatic real acq_timing_move();
  return real'(u_dut.u_sync.u_ctrl.ctrl_move_sum) / real'(u_dut.u_sync.u_ctrl.reg_farrow_step_hi);
endfunction

task automatic acq_trace();
  real             instants[$];
  real             instant;
  longint unsigned inputs = 0;
  bit [2:0]        state = PCPM_ACQ_IDLE;
  int unsigned     ticks = 0;
  string           scores;
  bit              trace_hold = $test$plusargs("TRACE_HOLD");
  bit              trl_flag = 0;
  bit              res_ok = 1;
  forever begin
    @(posedge clk);

    // Sampling phase
    if (u_dut.u_rsmp.u_farrow.far_in_valid) inputs++;
    if (u_dut.u_rsmp.u_farrow.far_emit)
      instants.push_back(real'(inputs) - 2.0 + real'(u_dut.u_rsmp.u_farrow.far_pos[29:0]) / 1073741824.0);
    if (u_dut.u_rsmp.u_farrow.far_v_s7 && instants.size() > 0) begin
      instant = instants.pop_front() * acq_input_ratio * (1.0 + tx.clock_ppm * 1.0e-6) / tx.sps
              + acq_sample_phase_base;
      if (u_dut.u_rsmp.u_farrow.far_next_phase == 2'd0) acq_sample_phase = instant - $floor(instant);
    end

    // Dwell results
    if (u_dut.srch_done) begin
      scores = "";
      for (int t = 0; t < 16; t++) scores = {scores, $sformatf(" %0d", $signed(u_dut.u_srch.srch_score_r[t]))};
      note($sformatf("symbol %0d: dwell of grid %0d, trellis %0d, contrast %0d, %s, scores%s", acq_symbol(),
                     u_dut.u_srch.srch_mode_r, u_dut.u_srch.srch_best_r, $signed(u_dut.srch_contrast),
                     acq_trace_loops(), scores));
    end

    // State changes and loops
    if (u_dut.u_sync.u_ctrl.ctrl_state != state) begin
      state = u_dut.u_sync.u_ctrl.ctrl_state;
      note($sformatf("symbol %0d: state %0d, hypothesis %0d, %s", acq_symbol(), state, u_dut.sync_hyp_sel,
                     acq_trace_loops()));
      if (state == PCPM_ACQ_LOST)
        note($sformatf("symbol %0d: LOST restores %0d, oldest copy %0d, pulls %b", acq_symbol(),
                       $signed(u_dut.u_sync.u_ctrl.ctrl_tim_load_value), $signed(u_dut.u_sync.u_ctrl.ctrl_tim_hist4),
                       u_dut.u_sync.u_ctrl.ctrl_lost_pull));
    end
    // Trellis flag, resolver flag and strong reports
    if (trace_hold && state == PCPM_ACQ_TRACK) begin
      if (u_dut.u_sync.sync_trl_flag != trl_flag || u_dut.u_sync.u_ctrl.ctrl_res_ok != res_ok)
        note($sformatf("symbol %0d: trellis flag %b, resolver flag %b", acq_symbol(), u_dut.u_sync.sync_trl_flag,
                       u_dut.u_sync.u_ctrl.ctrl_res_ok));
      if (u_dut.u_sync.u_ctrl.ctrl_res_valid_s1 && u_dut.u_sync.u_ctrl.ctrl_res_strong_s1)
        note($sformatf("symbol %0d: strong report against, lead %0d", acq_symbol(),
                       $signed(u_dut.u_sync.u_ctrl.ctrl_res_lead_s0)));
    end
    trl_flag = u_dut.u_sync.sync_trl_flag;
    res_ok   = u_dut.u_sync.u_ctrl.ctrl_res_ok;
    if (u_dut.ssp_srch_valid && state >= PCPM_ACQ_FINE) ticks++;
    if (u_dut.ssp_srch_valid && state >= PCPM_ACQ_FINE && ticks % 64 == 0)
      note($sformatf("symbol %0d: state %0d, %s, verify sums %0d %0d, flags %b%b%b", acq_symbol(), state,
                     acq_trace_loops(), u_dut.u_sync.u_ctrl.u_stat.stat_peak_sum, u_dut.u_sync.u_ctrl.u_stat.stat_res_sum,
                     u_dut.sync_carrier_lock, u_dut.sync_timing_lock, u_dut.sync_trellis_lock));
  end
endtask

// +TRACE_ACQ in the end-to-end and cold-start tests, which set up their own
// link
task automatic start_acq_trace(pcpm_link_t link);
  acq_sample_phase_base = tx.position;
  acq_input_ratio       = real'(link.cic_factor) * ((link.hb_mode == PCPM_HB_DECIM) ? 2.0 : 1.0);
  fork
    acq_trace();
  join_none
endtask

// Judge each completed frame and follow STATUS
task automatic acq_watch();
  bit [31:0] status;
  bit [31:0] last_status = 32'hFFFF_FFFF;
  fork
    forever begin
      @(posedge clk);
      if (scoreboard.tally_frames != acq_frames_seen) begin
        acq_frames_seen = scoreboard.tally_frames;
        if (scoreboard.frame_bits > 0 &&
            real'(scoreboard.frame_errors) < ACQ_GOOD_BER * real'(scoreboard.frame_bits)) begin
          acq_frames_good++;
          if (acq_first_good == 0 && scoreboard.last_match > acq_good_after)
            acq_first_good = acq_symbol();
        end else begin
          acq_frames_wrong++;
        end
      end
    end
    forever begin
      @(posedge clk);
      if (u_dut.srch_inc_valid && u_dut.sync_state >= PCPM_ACQ_PLL) begin
        acq_fll_sum += $signed(u_dut.srch_fll_inc);
        acq_fll_count++;
        if (acq_fll_count == 256) begin
          note($sformatf("symbol %0d: mean frequency increment %0.1f over 256 symbols, state %0d", acq_symbol(),
                         real'(acq_fll_sum) / 256.0, u_dut.sync_state));
          acq_fll_sum   = 0;
          acq_fll_count = 0;
        end
      end
      if (u_dut.u_sync.u_ctrl.ctrl_state == PCPM_ACQ_VERIFY
          && u_dut.u_sync.u_ctrl.ctrl_state_next != PCPM_ACQ_VERIFY)
        note($sformatf("symbol %0d: verify window ends, peak sum %0d, resolver sum %0d, flags %b%b%b, timing move %0.2f D",
                       acq_symbol(), u_dut.u_sync.u_ctrl.u_stat.stat_peak_sum, u_dut.u_sync.u_ctrl.u_stat.stat_res_sum,
                       u_dut.sync_carrier_lock, u_dut.sync_timing_lock, u_dut.sync_trellis_lock, acq_timing_move()));
      if (u_dut.u_sync.u_ctrl.ctrl_drift_restart)
        note($sformatf("symbol %0d: verify window restarts on the %s check, timing move %0.2f D", acq_symbol(),
                       u_dut.u_sync.u_ctrl.ctrl_drift_ok ? "timing" : "frequency", acq_timing_move()));
    end
    forever begin
      repeat (200) @(posedge clk);
      host.read(PCPM_A_STATUS, status);
      if (status[8:0] != last_status[8:0])
        note($sformatf("symbol %0d: %s, NCO %0.5f of Rs, timing integrator %0d", acq_symbol(),
                       status_text(status), real'($signed(u_dut.nco_freq)) * 4.0 / 4294967296.0,
                       $signed(u_dut.sync_timing_int)));
      last_status = status;
      acq_state       = status[2:0];
      acq_frame_state = status[7:6];
      if (acq_state == PCPM_ACQ_TRACK && acq_first_track == 0) acq_first_track = acq_symbol();
      if (acq_frame_state == PCPM_FRM_LOCK && acq_state == PCPM_ACQ_TRACK && acq_first_frame_lock == 0)
        acq_first_frame_lock = acq_symbol();
    end
    if ($test$plusargs("TRACE_ACQ")) acq_trace();
  join_none
endtask

// Cold start with a random symbol timing and carrier phase
// +NCO_FLL overrides the FLL register (0 turns the FLL off), +DWELL1 the
// search dwells, +TIM_ACQ the timing loop shifts at acquisition
task automatic acq_start(pcpm_link_t link, longint unsigned fade_symbols);
  bit [31:0] fll;
  bit [31:0] dwell;
  bit [31:0] timing;
  setup_link(link);
  tx.position           = rng.uniform() - 1.0e-9;
  acq_sample_phase_base = tx.position;
  acq_input_ratio       = real'(link.cic_factor) * ((link.hb_mode == PCPM_HB_DECIM) ? 2.0 : 1.0);
  channel.carrier_phase = pcpm_pi * (2.0 * rng.uniform() - 1.0);

  seed_payload_start();
  if (fade_symbols > 0)
    channel.fades.push_back('{0, longint'(fade_symbols * link.samples_per_symbol), -300.0});
  note($sformatf("acq link: pair %0d, %.0f clocks and %.0f samples per symbol, CIC %0d, half-band %0d",
                 link.index_pair, link.clocks_per_symbol, link.samples_per_symbol, link.cic_factor,
                 link.hb_mode));
  note($sformatf("acq link: Eb/N0 %.2f dB, offset %.5f and ramp %.2e of symbol rate, %.0f ppm, timing %.3f, phase %.3f",
                 link.ebn0_db, link.freq_offset, channel.freq_ramp, link.clock_ppm, tx.position,
                 channel.carrier_phase));
  note($sformatf("acq link: tentative depth %0d, traceback %0d, frame %0d bits, sync %0d bits",
                 link.tent_depth, link.tb_depth, link.frame_len, frames.sync_len));
  note($sformatf("acq link: signal off for the first %0d symbols", fade_symbols));
  apply_reset();
  @(posedge clk);
  program_link(link);
  if (frames.sync_len != 32) begin
    host.write(PCPM_A_SYNC_CFG, {PCPM_R_SYNC_CFG[31:7], 7'(frames.sync_len)});
    host.write(PCPM_A_COMMIT, 32'h1);
    model.commit();
  end
  if ($value$plusargs("NCO_FLL=%h", fll)) host.write(PCPM_A_NCO_FLL, fll);
  if ($value$plusargs("DWELL1=%h", dwell)) host.write(PCPM_A_ACQ_DWELL1, dwell);
  if ($value$plusargs("TIM_ACQ=%h", timing)) host.write(PCPM_A_TIM_ACQ, timing);
  host.write(PCPM_A_IRQ_ENABLE, 32'h0000_00FF);
  host.write(PCPM_A_CTRL, 32'h0000_0001);
  scoreboard.tally_bits = 1;
  acq_symbol_base       = tx.symbol_count;
  source.enabled        = 1;
  acq_watch();
endtask

// Make the coarse search pick the wrong hypothesis: the hypothesis of every
// dwell result of the first SEARCH is inverted in the controller's copy of
// the result, which the pick reads a few clocks later
task automatic acq_force_wrong_hypothesis();
  fork
    begin
      bit inverted;
      wait (u_dut.sync_state == PCPM_ACQ_SEARCH);
      while (u_dut.sync_state != PCPM_ACQ_FINE) begin
        @(posedge clk);
        if (u_dut.srch_done) begin
          inverted = ~u_dut.srch_hyp;
          @(negedge clk);
          force u_dut.u_sync.u_ctrl.ctrl_done_hyp = inverted;
          repeat (8) @(posedge clk);
          release u_dut.u_sync.u_ctrl.ctrl_done_hyp;
        end
      end
      note($sformatf("symbol %0d: FINE entered on hypothesis %0d", acq_symbol(), u_dut.sync_hyp_sel));
    end
  join_none
endtask

// Cold start. +FADE_FIRST keeps the signal off for that many symbols, so
// the first round runs on noise alone and fails. +WRONG_HYP starts on the
// wrong hypothesis. +EDGE passes when no wrong data comes out, found or not.
// +NO_WRONG_FRAMES also fails on any delivered frame that is not the sent one.
task automatic test_acq();
  pcpm_link_t      link  = acq_link();
  longint unsigned fade  = 0;
  longint unsigned limit = 6000;
  bit              at_edge = $test$plusargs("EDGE");
  bit              found;

  void'($value$plusargs("FADE_FIRST=%d", fade));
  watchdog_cycles = cycle + longint'((limit + 1600) * link.clocks_per_symbol) + 200_000;
  if ($test$plusargs("WRONG_HYP")) acq_force_wrong_hypothesis();
  acq_start(link, fade);

  while (acq_symbol() < limit + 1200 && acq_first_good == 0 && !(acq_first_frame_lock == 0 && acq_symbol() > limit))
    @(posedge clk);
  found = acq_first_frame_lock > 0 && acq_first_frame_lock <= limit && acq_first_good > 0;
  $display("acq: pair %0d track %0d frame_lock %0d good_frame %0d frames_good %0d frames_wrong %0d result %s",
           link.index_pair, acq_first_track, acq_first_frame_lock, acq_first_good, acq_frames_good,
           acq_frames_wrong, found ? "framed" : "missed");
  if (at_edge) begin
    check(acq_frames_wrong == 0 || acq_frames_good > 0,
          $sformatf("wrong lock at the edge of pull-in: %0d wrong frames, %0d good", acq_frames_wrong,
                    acq_frames_good));
  end else begin
    check(found, $sformatf("frame-synced data within %0d symbols: TRACK at %0d, frame LOCK at %0d, good frame at %0d",
                           limit, acq_first_track, acq_first_frame_lock, acq_first_good));
  end
  if ($test$plusargs("NO_WRONG_FRAMES"))
    check(acq_frames_wrong == 0, $sformatf("%0d delivered frames not frame-synced data", acq_frames_wrong));
endtask

// A 500-symbol dropout once frame-synced data flows. Loss must be flagged
// within 256 symbols of the dropout and frame-synced data must return
// within 3,000 symbols of the signal.
task automatic test_relock();
  pcpm_link_t      link = acq_link();
  pcpm_fade_t      fade;
  longint unsigned fade_start;
  longint unsigned returned;
  longint unsigned flagged = 0;
  longint unsigned relocked;
  longint unsigned wait_symbols;
  longint unsigned after_track;

  watchdog_cycles = cycle + longint'(24_000 * link.clocks_per_symbol) + 200_000;
  acq_start(link, 0);

  // +DROP_AFTER_TRACK=N starts the dropout N symbols after TRACK is first
  // read at the ports, whether or not frames have arrived by then.
  if ($value$plusargs("DROP_AFTER_TRACK=%d", after_track)) begin
    while (acq_symbol() < 16_000 && acq_first_track == 0) @(posedge clk);
    if (acq_first_track == 0) begin
      $display("relock: pair %0d no lock before the dropout", link.index_pair);
      check(0, "TRACK within 16,000 symbols before the dropout");
      return;
    end
    while (acq_symbol() < acq_first_track + after_track) @(posedge clk);
  end else begin
    while (acq_symbol() < 16_000 && acq_first_good == 0) @(posedge clk);
    if (acq_first_good == 0) begin
      $display("relock: pair %0d no lock before the dropout", link.index_pair);
      check(0, "frame-synced data within 16,000 symbols before the dropout");
      return;
    end

    // Dropout at a random point of the frame
    wait_symbols = 64 + rng.next32() % 512;
    while (acq_symbol() < acq_first_good + wait_symbols) @(posedge clk);
  end
  fade.start   = channel.sample_count + 1;
  fade.length  = longint'(500 * link.samples_per_symbol);
  fade.gain_db = -300.0;
  channel.fades.push_back(fade);
  while (channel.sample_count <= fade.start) @(posedge clk);
  fade_start     = acq_symbol();
  acq_good_after = frames.frame_count - 1;
  acq_first_good = 0;

  while (channel.sample_count < fade.start + fade.length) begin
    @(posedge clk);
    if (flagged == 0 && acq_state != PCPM_ACQ_TRACK) flagged = acq_symbol() - fade_start;
  end
  returned = acq_symbol();
  while (acq_first_good == 0 && acq_symbol() < returned + 3200) begin
    @(posedge clk);
    if (flagged == 0 && acq_state != PCPM_ACQ_TRACK) flagged = acq_symbol() - fade_start;
  end
  relocked = (acq_first_good == 0) ? acq_symbol() - returned : acq_first_good - returned;
  $display("relock: pair %0d flagged %0d relocked %0d", link.index_pair, flagged, relocked);
  check(flagged > 0 && flagged <= 256, $sformatf("loss of lock flagged %0d symbols into the dropout", flagged));
  check(acq_first_good > 0 && relocked <= 3000,
        $sformatf("frame-synced data %s%0d symbols after the signal returned",
                  (acq_first_good == 0) ? "none in " : "", relocked));
endtask

// Noise alone for 200,000 symbols, AGC running: no TRACK, no frame lock,
// no byte out. 20 clocks per symbol unless +CPS sets them
task automatic test_acq_noise();
  pcpm_link_t link = acq_link();
  bit [31:0]  irq_status;
  bit         tracked = 0;
  bit         framed  = 0;

  if (!$value$plusargs("CPS=%f", link.clocks_per_symbol)) link.clocks_per_symbol = 20.0;
  watchdog_cycles = cycle + longint'(200_000 * link.clocks_per_symbol) + 200_000;
  channel.fades.push_back('{0, 64'hFFFF_FFFF_FFFF, -300.0});
  acq_start(link, 0);
  while (acq_symbol() < 200_000) begin
    @(posedge clk);
    tracked |= acq_state == PCPM_ACQ_TRACK;
    framed  |= acq_frame_state == PCPM_FRM_LOCK;
  end
  host.read(PCPM_A_IRQ_STATUS, irq_status);
  $display("noise: pair %0d track %0d frame_lock %0d bytes %0d", link.index_pair,
           tracked | irq_status[PCPM_IRQ_LOCK], framed | irq_status[PCPM_IRQ_FRAME_LOCK],
           scoreboard.bytes_received);
  check(!tracked && !irq_status[PCPM_IRQ_LOCK], "no TRACK on noise");
  check(!framed && !irq_status[PCPM_IRQ_FRAME_LOCK], "no frame LOCK on noise");
  check(scoreboard.bytes_received == 0, $sformatf("%0d bytes out on noise", scoreboard.bytes_received));
endtask
