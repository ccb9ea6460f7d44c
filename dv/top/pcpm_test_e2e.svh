// ============================================================================
// pcpm_test_e2e.svh : cold start to frame lock, bytes against frames
// ============================================================================

// Budget: 6,000 symbols of acquisition, then the wanted and spare frames
function automatic longint unsigned link_budget(pcpm_link_t link);
  real symbols = 6000.0 + (link.frames_wanted + link.spare_frames) * link.frame_len / 2.0;
  return longint'(symbols * link.clocks_per_symbol);
endfunction

// Snapshot and print the event counters
task automatic report_counters();
  bit [31:0] value;
  string     text = "counters:";
  host.write(PCPM_A_CNT_CTRL, 32'h1);
  for (bit [11:0] addr = PCPM_A_CNT_IMPULSE; addr <= PCPM_A_CNT_SYNC_ERR; addr += 4) begin
    host.read(addr, value);
    text = {text, $sformatf(" %s %0d", model.name_of(addr), value)};
    if (addr == PCPM_A_CNT_MF_OVERRUN) check(value == 0, $sformatf("%0d matched-filter overruns", value));
  end
  note(text);
endtask

task automatic run_link(pcpm_link_t link, bit overflow_allowed = 0, bit errors_allowed = 0);
  bit [31:0]       status;
  longint unsigned budget;
  int              want_hyp;

  link   = link_overrides(link);
  budget = link_budget(link);
  note($sformatf("link: pair %0d, %.2f clocks and %.3f samples per symbol, CIC %0d, half-band %0d, step 0x%08x",
                 link.index_pair, link.clocks_per_symbol, link.samples_per_symbol,
                 link.cic_factor, link.hb_mode, farrow_step(link)));
  note($sformatf("link: Eb/N0 %.1f dB, offset %.3f of symbol rate, %.0f ppm, budget %0d clocks",
                 link.ebn0_db, link.freq_offset, link.clock_ppm, budget));
  note($sformatf("link: traceback depth %0d, tentative depth %0d", link.tb_depth, link.tent_depth));
  if (watchdog_cycles < cycle + budget + 20_000) watchdog_cycles = cycle + budget + 20_000;

  setup_link(link);
  apply_reset();
  @(posedge clk);
  program_link(link);
  host.write(PCPM_A_IRQ_ENABLE, 32'h0000_00FF);
  host.write(PCPM_A_CTRL, 32'h0000_0001);
  source.enabled = 1;

`ifndef PCPM_GATE
  if ($test$plusargs("TRACE_ACQ")) start_acq_trace(link);
`endif

  wait_frames(link.frames_wanted, budget, status);
  report_counters();
  note($sformatf("first frame LOCK seen at symbol %0d", frame_lock_symbol));

  check(scoreboard.frames_ok >= link.frames_wanted,
        $sformatf("%0d good frames received, %0d wanted", scoreboard.frames_ok, link.frames_wanted));
  check(frame_lock_symbol > 0 && frame_lock_symbol <= 6000,
        $sformatf("frame LOCK at symbol %0d of a cold start, 6,000 allowed", frame_lock_symbol));
  check(status[7:6] == PCPM_FRM_LOCK, $sformatf("frame state %0d at the end", status[7:6]));
  check(status[2:0] == PCPM_ACQ_TRACK, $sformatf("acquisition state %0d at the end", status[2:0]));
  // +HYP: the hypothesis that must be selected at the end (0 for A, 1 for B)
  if ($value$plusargs("HYP=%d", want_hyp))
    check(status[PCPM_ST_HYP_SEL] == want_hyp[0],
          $sformatf("hypothesis %0d selected at the end, %0d wanted", status[PCPM_ST_HYP_SEL], want_hyp));
  host.read_check(PCPM_A_IRQ_STATUS, 32'h5, 32'h5, "LOCK and FRAME_LOCK interrupts");
  check(irq === 1'b1, "irq high with enabled events pending");
  if (!errors_allowed)
    check(scoreboard.frames_bad == 0 && scoreboard.byte_errors == 0,
          $sformatf("%0d bad frames, %0d byte errors", scoreboard.frames_bad, scoreboard.byte_errors));
  check(scoreboard.framing_errors == 0, $sformatf("%0d framing errors", scoreboard.framing_errors));
  if (!overflow_allowed) begin
    check(scoreboard.frames_truncated == 0 && scoreboard.frames_skipped == 0,
          $sformatf("%0d truncated and %0d skipped frames without stalls",
                    scoreboard.frames_truncated, scoreboard.frames_skipped));
  end
  if (source.gaps.size() == 0)
    check(source.max_backlog < 64, $sformatf("source backlog reached %0d samples", source.max_backlog));
endtask

task automatic test_e2e_index(int unsigned pair);
  pcpm_link_t link = default_link();
  link.index_pair = 2'(pair);
  seed_payload_start();
  run_link(link);
endtask

// 28.75 Msym/s: 20 clocks per symbol, 5 input samples per symbol
task automatic test_e2e_top_rate();
  pcpm_link_t link = default_link();
  link.clocks_per_symbol  = 20.0;
  link.samples_per_symbol = 5.0;
  run_link(link);
endtask

// 1.15 Msym/s: 100 samples per symbol, CIC by 10, half-band by 2
task automatic test_e2e_low_rate();
  pcpm_link_t link = default_link();
  link.clocks_per_symbol  = 500.0;
  link.samples_per_symbol = 100.0;
  link.cic_factor         = 10;
  link.hb_mode            = PCPM_HB_DECIM;
  link.frames_wanted      = 2;
  run_link(link);
endtask

// Top rate at exactly 4 samples per symbol. Once the first good frame is
// out, valid gaps of 200 and 1,000 clocks are placed 1,000 symbols apart.
task automatic test_e2e_gaps();
  pcpm_link_t link = default_link();
  link.clocks_per_symbol  = 20.0;
  link.samples_per_symbol = 4.0;
  link.frames_wanted      = 10;
  fork
    begin
      while (scoreboard.frames_ok < 1) @(posedge clk);
      for (int g = 0; g < 3; g++) begin
        source.add_gap(source.sent_count + 2000 + g * 8000, 200);
        source.add_gap(source.sent_count + 6000 + g * 8000, 1000);
      end
    end
  join_none
  run_link(link);
  check(source.max_backlog >= 150, $sformatf("gaps built a backlog of %0d samples", source.max_backlog));
endtask

// Consumer stalls that overflow the output FIFO. +STALL picks the pattern:
// start (default), mid, last, long or random.
task automatic test_e2e_stall();
  pcpm_link_t link = default_link();
  bit [31:0]  dropped;
  string      pattern = "start";
  link.clocks_per_symbol = 20.0;
  link.frames_wanted     = 6;
  link.spare_frames      = 8;
  void'($value$plusargs("STALL=%s", pattern));
  case (pattern)
    "mid":    sink.mode = PCPM_STALL_MID_FRAME;
    "last":   sink.mode = PCPM_STALL_LAST_BYTE;
    "long":   sink.mode = PCPM_STALL_LONG;
    "random": sink.mode = PCPM_STALL_RANDOM;
    default:  sink.mode = PCPM_STALL_FRAME_START;
  endcase
  sink.event_length = 30_000;
  sink.event_every  = 3;
  sink.long_period  = 120_000;
  sink.long_length  = 40_000;
  sink.ready_chance = 0.3;
  note($sformatf("stall pattern %s", pattern));
  run_link(link, 1);
  host.write(PCPM_A_CNT_CTRL, 32'h1);
  host.read(PCPM_A_CNT_DROP_BYTES, dropped);
  if (sink.mode != PCPM_STALL_RANDOM) check(dropped > 0, "the stalls overflowed the output FIFO");
  if (dropped > 0)
    host.read_check(PCPM_A_IRQ_STATUS, 32'h1 << PCPM_IRQ_OVERFLOW, 32'h1 << PCPM_IRQ_OVERFLOW,
                    "OVERFLOW interrupt after the stalls");
  cut_after_last_bit();
endtask

// A commit right after the frame synchronizer has taken the last bit of a
// locked frame cuts the stream, and that frame must still come out whole.
// The frame end is read from the synchronizer's position inside the design.
task automatic cut_after_last_bit();
  int unsigned ok;
  int unsigned truncated;
  int unsigned clocks = 0;
  sink.mode = PCPM_STALL_NONE;
  while (scoreboard.open_frame() || m_axis.tvalid === 1'b1) @(posedge clk);
  while (!scoreboard.open_frame() && clocks < 200_000) begin
    @(posedge clk);
    clocks++;
  end
`ifdef PCPM_GATE
  check(0, "the frame synchronizer's position is not visible in the netlist");
`else
  while (!(u_dut.u_fs.u_sync.frame_bit_valid_s7 && u_dut.u_fs.fs_state == PCPM_FRM_LOCK &&
           u_dut.u_fs.u_sync.frame_position_s7 == u_dut.u_fs.u_sync.frame_last_bit) && clocks < 200_000) begin
    @(posedge clk);
    clocks++;
  end
`endif
  check(clocks < 200_000, "a locked frame's last bit reached the frame synchronizer");
  ok        = scoreboard.frames_ok;
  truncated = scoreboard.frames_truncated;
  host.write(PCPM_A_COMMIT, 32'h1);
  repeat (2000) @(posedge clk);
  check(scoreboard.frames_ok == ok + 1 && scoreboard.frames_truncated == truncated,
        $sformatf("commit after a frame's last bit: %0d whole and %0d truncated frames out",
                  scoreboard.frames_ok - ok, scoreboard.frames_truncated - truncated));
endtask

// Wait for the sink to be in the middle of a frame
task automatic wait_mid_frame(int unsigned limit = 200_000);
  int unsigned clocks = 0;
  while ((sink.byte_in_frame != sink.frame_bytes / 2 || !scoreboard.open_frame()) && clocks < limit) begin
    @(posedge clk);
    clocks++;
  end
  check(clocks < limit, "output reached the middle of a frame");
endtask

// Soft reset and then chip reset in mid-frame on a locked link. The open
// frame must close with tlast during the soft reset, and output must come
// back with good frames after each reset.
task automatic test_e2e_resets();
  pcpm_link_t      link = default_link();
  bit [31:0]       status;
  int unsigned     truncated;
  int unsigned     framing;
  int unsigned     good;
  int unsigned     high_count;
  longint unsigned budget;

  link.clocks_per_symbol = 20.0;
  link.frames_wanted     = 2;
  budget                 = link_budget(link);
  watchdog_cycles        = 3 * budget + 100_000;
  run_link(link);

  // Soft reset in mid-frame
  wait_mid_frame();
  truncated = scoreboard.frames_truncated;
  framing   = scoreboard.framing_errors;
  host.write(PCPM_A_CTRL, 32'h0000_0003);
  repeat (2) @(posedge clk);
  sample_ready(3000, high_count);
  check(high_count == 0, "tready low through the soft reset");
  check(m_axis.tvalid === 1'b0, "output drained during the soft reset");
  check(!scoreboard.open_frame(), "open frame closed with tlast during the soft reset");
  check(scoreboard.frames_truncated == truncated + 1 && scoreboard.framing_errors == framing,
        $sformatf("soft reset: %0d frames cut, %0d framing errors",
                  scoreboard.frames_truncated - truncated, scoreboard.framing_errors - framing));
  host.write(PCPM_A_CTRL, 32'h0000_0001);
  good = scoreboard.frames_ok;
  wait_frames(good + 2, budget, status);
  check(scoreboard.frames_ok >= good + 2, "good frames again after the soft reset");

  // Chip reset in mid-frame
  wait_mid_frame();
  #(pcpm_clock_period * 0.3);
  rst_n = 1'b0;
  model.reset();
  scoreboard.reset_stream();
  #(pcpm_clock_period * 0.1);
  check(m_axis.tvalid === 1'b0, "m_axis_tvalid drops with rst_n");
  repeat (16) @(posedge clk);
  rst_n <= 1'b1;
  repeat (4) @(posedge clk);
  program_link(link);
  host.write(PCPM_A_CTRL, 32'h0000_0001);
  good = scoreboard.frames_ok;
  wait_frames(good + 2, budget, status);
  check(scoreboard.frames_ok >= good + 2, "good frames again after the chip reset");
  check(scoreboard.frames_bad == 0 && scoreboard.byte_errors == 0,
        $sformatf("%0d bad frames, %0d byte errors", scoreboard.frames_bad, scoreboard.byte_errors));
endtask

// Clipping, DC offset and impulse bursts on a top-rate link. Only frames
// hit by a burst may carry errors.
task automatic test_e2e_impair();
  pcpm_link_t link = default_link();
  link.clocks_per_symbol = 20.0;
  link.frames_wanted     = 6;
  link.spare_frames      = 4;
  channel.clip_fraction  = 0.10;
  channel.dc_i           = 0.02;
  channel.dc_q           = -0.015;
  channel.impulse_period = 5000 * 5;
  channel.impulse_start  = 3000 * 5;
  channel.impulse_length = 50;
  channel.impulse_db     = 20.0;
  run_link(link, 0, 1);
  note($sformatf("%0d of %0d samples clipped, %0d impulse samples", channel.clipped_count,
                 channel.sample_count, channel.impulse_count));
  check(longint'(scoreboard.frames_bad) <= channel.impulse_count / 50,
        $sformatf("%0d bad frames with %0d bursts", scoreboard.frames_bad, channel.impulse_count / 50));
endtask

// A 500-symbol dropout once frames flow: loss of lock is flagged within 256
// symbols and good frames return within 3,000 symbols of the signal.
task automatic test_e2e_dropout();
  pcpm_link_t      link = default_link();
  pcpm_fade_t      fade;
  bit [31:0]       data;
  bit [31:0]       status;
  longint unsigned start;
  longint unsigned flagged = 0;
  int unsigned     good;

  link.clocks_per_symbol = 20.0;
  link.frames_wanted     = 2;
  run_link(link);
  watchdog_cycles = cycle + 6000 * 20 + 100_000;

  host.write(PCPM_A_IRQ_STATUS, 32'hFF);
  fade.start   = channel.sample_count + 100;
  fade.length  = 500 * 5;
  fade.gain_db = -300.0;
  channel.fades.push_back(fade);
  while (channel.sample_count < fade.start) @(posedge clk);
  start = tx.symbol_count;

  // Loss of lock
  while (tx.symbol_count < start + 500 && flagged == 0) begin
    repeat (100) @(posedge clk);
    host.read(PCPM_A_IRQ_STATUS, data);
    if (data[PCPM_IRQ_LOST]) flagged = tx.symbol_count - start;
  end
  check(flagged > 0 && flagged <= 256, $sformatf("loss of lock flagged %0d symbols into the dropout", flagged));

  // Relock
  while (channel.sample_count < fade.start + fade.length) @(posedge clk);
  start = tx.symbol_count;
  good  = scoreboard.frames_ok;
  while (scoreboard.frames_ok < good + 1 && tx.symbol_count < start + 3000) @(posedge clk);
  check(scoreboard.frames_ok > good, $sformatf("good frame %0d symbols after the signal returned",
                                               tx.symbol_count - start));
  host.read(PCPM_A_STATUS, status);
  note(status_text(status));
  check(scoreboard.frames_bad == 0 && scoreboard.byte_errors == 0,
        $sformatf("%0d bad frames, %0d byte errors", scoreboard.frames_bad, scoreboard.byte_errors));
endtask

// Noise alone for 200,000 symbols at the top rate: no lock, no bytes
task automatic test_e2e_noise();
  pcpm_link_t link = default_link();
  bit [31:0]  data;
  bit [31:0]  status;
  link.clocks_per_symbol = 20.0;
  link.ebn0_db           = 6.0;
  watchdog_cycles        = 200_000 * 20 + 100_000;

  setup_link(link);
  channel.noise_on = 1;
  apply_reset();
  @(posedge clk);
  program_link(link);
  host.write(PCPM_A_CTRL, 32'h0000_0001);
  source.enabled = 1;

  // The signal is switched off after the noise level is set from it
  channel.fades.push_back('{0, 64'hFFFF_FFFF_FFFF, -300.0});
  while (tx.symbol_count < 200_000) begin
    repeat (20_000) @(posedge clk);
    host.read(PCPM_A_STATUS, status);
    check(status[2:0] != PCPM_ACQ_TRACK, $sformatf("TRACK on noise at symbol %0d", tx.symbol_count));
    if (status[2:0] == PCPM_ACQ_TRACK) break;
  end
  host.read_check(PCPM_A_IRQ_STATUS, 32'h0, (32'h1 << PCPM_IRQ_LOCK) | (32'h1 << PCPM_IRQ_FRAME_LOCK),
                  "no LOCK or FRAME_LOCK on noise");
  check(scoreboard.bytes_received == 0, $sformatf("%0d bytes out on noise", scoreboard.bytes_received));
endtask

// Index pair change in service: the transmitter moves from {4/16,5/16} to
// {9/16,10/16} and the new INDEX is committed at once. Good frames must
// return within the acquisition budget.
task automatic test_e2e_reconfig();
  pcpm_link_t      link = default_link();
  bit [31:0]       status;
  int unsigned     good;
  longint unsigned budget;

  link.clocks_per_symbol = 20.0;
  link.frames_wanted     = 2;
  budget                 = link_budget(link);
  watchdog_cycles        = 2 * budget + 100_000;
  run_link(link);

  tx.set_index_pair(PCPM_IDX_9_10);
  host.write(PCPM_A_INDEX, {30'h0, PCPM_IDX_9_10});
  host.write(PCPM_A_COMMIT, 32'h1);
  good = scoreboard.frames_ok;
  wait_frames(good + 2, budget, status);
  check(scoreboard.frames_ok >= good + 2, "good frames after the index pair change");
  check(scoreboard.frames_bad == 0 && scoreboard.byte_errors == 0,
        $sformatf("%0d bad frames, %0d byte errors", scoreboard.frames_bad, scoreboard.byte_errors));
endtask

// Traceback depth commits in TRACK, 96 to 32 and back. Output stops until
// frame sync is found again, and no bit may be lost or repeated, so every
// frame after each change must match.
task automatic test_e2e_trellis();
  pcpm_link_t      link = default_link();
  bit [31:0]       status;
  int unsigned     good;
  int unsigned     depths[] = '{32, 96};
  longint unsigned budget;

  link.clocks_per_symbol = 20.0;
  link.frames_wanted     = 2;
  link.tb_depth          = 96;
  budget                 = link_budget(link);
  watchdog_cycles        = 3 * budget + 100_000;
  run_link(link);

  foreach (depths[d]) begin
    host.write(PCPM_A_TRELLIS, {21'h0, 3'(link.tent_depth), 1'b0, 7'(depths[d])});
    host.write(PCPM_A_COMMIT, 32'h1);
    good = scoreboard.frames_ok;
    wait_frames(good + 2, budget, status);
    check(scoreboard.frames_ok >= good + 2, $sformatf("good frames after the change to depth %0d", depths[d]));
  end
  check(scoreboard.frames_bad == 0 && scoreboard.byte_errors == 0,
        $sformatf("%0d bad frames, %0d byte errors", scoreboard.frames_bad, scoreboard.byte_errors));
endtask

// Level steps: the link starts 20 dB down, steps up 20 dB once frames flow,
// then down 20 dB again. Good frames must return within 3,000 symbols of
// each step. Only a frame sent from 16 symbols before a step to 64 after it
// may arrive with errors, because a rise is blanked for up to the maximum
// run before it is taken as a level step.
task automatic test_e2e_level();
  pcpm_link_t      link = default_link();
  pcpm_fade_t      fade;
  longint unsigned start;
  int unsigned     good;
  int unsigned     bad;
  int unsigned     excused = 0;
  int              first_hit;
  int              last_hit;
  string           names[2] = '{"+20 dB", "-20 dB"};

  link.clocks_per_symbol = 20.0;
  link.ebn0_db           = 40.0;
  link.frames_wanted     = 2;
  fade.start   = 0;
  fade.length  = 64'hFFFF_FFFF_FFFF;
  fade.gain_db = -20.0;
  channel.fades.push_back(fade);
  run_link(link);
  watchdog_cycles = cycle + 2 * 4100 * 20 + 100_000;

  foreach (names[step]) begin
    start = tx.symbol_count;
    while (tx.symbol_count < start + 16) @(posedge clk);
    first_hit = frames.frame_count - 1;

    // Step
    if (step == 0) begin
      channel.fades[0].length = channel.sample_count;
    end else begin
      fade.start = channel.sample_count;
      channel.fades.push_back(fade);
    end
    start    = tx.symbol_count;
    good     = scoreboard.frames_ok;
    bad      = scoreboard.frames_bad;
    last_hit = -1;

    // Relock, with bad frames only among those hit
    while (scoreboard.frames_ok < good + 2 && tx.symbol_count < start + 3000) begin
      @(posedge clk);
      if (last_hit < 0 && tx.symbol_count >= start + 64) last_hit = frames.frame_count - 1;
      if (scoreboard.frames_bad != bad) begin
        int hit_end = (last_hit < 0) ? frames.frame_count - 1 : last_hit;
        bad = scoreboard.frames_bad;
        if (scoreboard.last_match >= first_hit && scoreboard.last_match <= hit_end) excused++;
        else check(0, $sformatf("bad frame %0d outside frames %0d to %0d of the %s step",
                                scoreboard.last_match, first_hit, hit_end, names[step]));
      end
    end
    check(scoreboard.frames_ok >= good + 2, $sformatf("two good frames within %0d symbols of a %s step",
                                                      tx.symbol_count - start, names[step]));

    // AGC settling with its reset settings after the -20 dB step. The gain
    // that brings the mean |I|+|Q| of the constant-envelope input, 4/pi
    // times its amplitude, to the reference must be reached within 10%.
    if (step == 1) begin
      real         amplitude = tx.amplitude * $pow(10.0, fade.gain_db / 20.0) * 32768.0;
      real         expected  = real'(PCPM_R_IN_AGC[15:0]) / (4.0 / pcpm_pi * amplitude) * 4096.0;
      bit   [31:0] gain;
      int          settled   = -1;
      while (settled < 0 && tx.symbol_count < start + 3000) begin
        repeat (1000) @(posedge clk);
        host.read(PCPM_A_AGC_GAIN, gain);
        if (real'(gain[15:0]) > 0.9 * expected && real'(gain[15:0]) < 1.1 * expected)
          settled = int'(tx.symbol_count - start);
      end
      check(settled >= 0, $sformatf("AGC gain %0d, expected %0.0f within 10%%, 3,000 symbols after the %s step",
                                    gain[15:0], expected, names[step]));
      if (settled >= 0) note($sformatf("AGC gain within 10%% of %0.0f %0d symbols after the %s step",
                                       expected, settled, names[step]));
    end
  end

  note(scoreboard.summary());
  check(scoreboard.frames_bad == excused, $sformatf("%0d bad frames, %0d of them hit by a step",
                                                    scoreboard.frames_bad, excused));
endtask

// Lock held for 20,000 symbols at exactly 4 samples per symbol: no frame
// lost, no loss of lock. +PPM=-100 gives the slow transmitter.
task automatic test_e2e_hold();
  pcpm_link_t      link = default_link();
  bit [31:0]       value;
  longint unsigned start;
  int unsigned     good;

  link.clocks_per_symbol  = 20.0;
  link.samples_per_symbol = 4.0;
  link.frames_wanted      = 2;
  run_link(link);
  watchdog_cycles = cycle + 21_000 * 20 + 100_000;

  host.write(PCPM_A_CNT_CTRL, 32'h3);
  start = tx.symbol_count;
  good  = scoreboard.frames_ok;
  while (tx.symbol_count < start + 20_000) @(posedge clk);
  host.write(PCPM_A_CNT_CTRL, 32'h1);
  host.read(PCPM_A_CNT_LOSS, value);
  check(value == 0, $sformatf("%0d losses of lock while holding", value));
  check(scoreboard.frames_ok >= good + 38, $sformatf("%0d good frames in 20,000 symbols",
                                                     scoreboard.frames_ok - good));
  check(scoreboard.frames_bad == 0 && scoreboard.frames_skipped == 0 && scoreboard.byte_errors == 0,
        $sformatf("%0d bad and %0d skipped frames, %0d byte errors", scoreboard.frames_bad,
                  scoreboard.frames_skipped, scoreboard.byte_errors));
endtask

// ============================================================================
// Frame lock within the bound of the interface specification
// ============================================================================
// Cold start at 30 dB with the symbol timing, carrier phase and payload
// start drawn from the seed, and the first sync pattern sent at the
// enable. Frame LOCK with the acquisition state in TRACK must come within
// the bound of the interface specification (section Data patterns),
// 2,402 + max(768, 512 + 2T + ceil((3F + L - 1) / 2)) symbols of the enable
// for a traceback depth T, a frame of F bits and a pattern of L bits, and
// the frame accepted then must come out right within F/2 + 1,000 symbols
// of the LOCK seen. Every delivered frame must be framed on a frame start
// of the sent stream and right. +FRAME_LEN_REG writes FRAME_LEN (hex) as
// given, +PAIR picks the index pair, +SYNC_BITS and +SYNC_TOL the sync
// pattern, and +DATA and the other channel plusargs apply. +HOLD_FRAMES=N then watches N more frame periods, in
// which every poll must read frame LOCK with TRACK and N - 1 more right
// frames must come out.
function automatic longint unsigned frame_lock_bound(int unsigned frame_bits, int unsigned sync_bits,
                                                     int unsigned depth);
  longint unsigned check_span = 512 + 2 * depth + (3 * frame_bits + sync_bits - 1 + 1) / 2;
  return 2402 + ((check_span > 768) ? check_span : 768);
endfunction

task automatic test_frame_bound();
  pcpm_link_t      link      = default_link();
  int unsigned     pair      = 0;
  bit [31:0]       frame_reg = 32'h400;
  bit [31:0]       status;
  bit [31:0]       last_status = 32'hFFFF_FFFF;
  longint unsigned bound;
  longint unsigned locked_at = 0;
  longint unsigned start;
  longint unsigned limit;
  int unsigned     hold_symbols = 0;
  int unsigned     steps_seen = 0;
  bit              hold_broken = 1'b0;
  int unsigned     hold_frames = 0;

  link.clocks_per_symbol = 20.0;
  void'($value$plusargs("PAIR=%d", pair));
  void'($value$plusargs("HOLD_SYMBOLS=%d", hold_symbols));
  void'($value$plusargs("FRAME_LEN_REG=%h", frame_reg));
  void'($value$plusargs("HOLD_FRAMES=%d", hold_frames));
  link.index_pair = 2'(pair);
  link.frame_len  = (frame_reg[15:0] < 64) ? 64 : {frame_reg[15:3], 3'b000};
  link            = link_overrides(link);
  sync_overrides();
  bound           = frame_lock_bound(link.frame_len, frames.sync_len, link.tb_depth);
  limit           = bound + bound / 2 + link.frame_len / 2 + 2000;
  watchdog_cycles = longint'((limit + hold_frames * link.frame_len / 2) * link.clocks_per_symbol) + 400_000;
  note($sformatf("bound link: pair %0d, Eb/N0 %.1f dB, offset %.4f of symbol rate, %.0f ppm, FRAME_LEN 0x%04h (%0d bits), sync %0d bits, traceback %0d",
                 link.index_pair, link.ebn0_db, link.freq_offset, link.clock_ppm, frame_reg[15:0], link.frame_len,
                 frames.sync_len, link.tb_depth));
  note($sformatf("frame LOCK with TRACK allowed by symbol %0d of the enable", bound));

  setup_link(link);
  seed_trial_start();
  apply_reset();
  @(posedge clk);
  program_link(link);
  program_sync();
  if (frame_reg != link.frame_len) begin
    host.write(PCPM_A_FRAME_LEN, frame_reg);
    host.write(PCPM_A_COMMIT, 32'h1);
    model.commit();
  end
  // DC removal off, to judge the acquisition apart from the DC estimate
  if ($test$plusargs("DC_OFF")) host.write(PCPM_A_IN_DC, PCPM_R_IN_DC & ~(32'h1 << 8));
  host.write(PCPM_A_IRQ_ENABLE, 32'h0000_00FF);
  host.write(PCPM_A_CTRL, 32'h0000_0001);
  start          = tx.symbol_count;
  source.enabled = 1;
`ifndef PCPM_GATE
  if ($test$plusargs("TRACE_ACQ")) start_acq_trace(link);
`endif
  fork
    watch_framing();
  join_none

  // Frame LOCK with TRACK, polled every 40 clocks
  while (locked_at == 0 && tx.symbol_count < start + limit) begin
    repeat (40) @(posedge clk);
    host.read(PCPM_A_STATUS, status);
    if (status[7:6] != last_status[7:6] || status[2:0] != last_status[2:0])
      note($sformatf("symbol %0d: %s held %b", tx.symbol_count - start, status_text(status),
                     status[PCPM_ST_FRM_HELD]));
    if (status[2:0] == PCPM_ACQ_STEP && last_status[2:0] != PCPM_ACQ_STEP) steps_seen++;
    last_status = status;
    if (status[7:6] == PCPM_FRM_LOCK && status[2:0] == PCPM_ACQ_TRACK) locked_at = tx.symbol_count - start;
  end
  note($sformatf("frame LOCK with TRACK %s%0d symbols after the enable, %0d allowed",
                 (locked_at == 0) ? "not seen in " : "", (locked_at == 0) ? limit : locked_at, bound));
  if (locked_at == 0) note_cold_state("no frame LOCK");
  check(locked_at > 0 && locked_at <= bound,
        $sformatf("frame LOCK with TRACK %s%0d symbols after the enable, %0d allowed (interface specification, section Data patterns)",
                  (locked_at == 0) ? "not seen in " : "at ", (locked_at == 0) ? limit : locked_at, bound));

  // The frame accepted at LOCK comes out
  if (locked_at > 0) begin
    while (scoreboard.frames_ok == 0 && tx.symbol_count < start + locked_at + link.frame_len / 2 + 1000)
      @(posedge clk);
    check(scoreboard.frames_ok > 0, $sformatf("no right frame out by %0d symbols after the LOCK seen",
                                              link.frame_len / 2 + 1000));
  end
  // The lock is kept, TRACK and frame LOCK or FLYWHEEL, for the stretch asked
  if (locked_at > 0 && hold_symbols > 0) begin
    longint unsigned hold_end = tx.symbol_count + hold_symbols;
    while (tx.symbol_count < hold_end) begin
      repeat (40) @(posedge clk);
      host.read(PCPM_A_STATUS, status);
      if (status[2:0] == PCPM_ACQ_STEP && last_status[2:0] != PCPM_ACQ_STEP) steps_seen++;
      if (status[2:0] != PCPM_ACQ_TRACK || status[7:6] == PCPM_FRM_SEARCH || status[7:6] == PCPM_FRM_CHECK) begin
        if (!hold_broken) note($sformatf("symbol %0d: lock left, %s", tx.symbol_count - start, status_text(status)));
        hold_broken = 1'b1;
      end
      last_status = status;
    end
    check(!hold_broken, $sformatf("lock left within %0d symbols after frame LOCK", hold_symbols));
  end
  note($sformatf("%0d timing steps seen", steps_seen));
  if ($test$plusargs("NO_STEP")) check(steps_seen == 0, $sformatf("%0d timing steps on this link", steps_seen));

  // Lock held over the next frames, each one delivered
  if (locked_at > 0 && hold_frames > 0) begin
    longint unsigned from    = tx.symbol_count;
    int unsigned     first   = scoreboard.frames_ok;
    int unsigned     dropped = 0;
    while (tx.symbol_count < from + hold_frames * link.frame_len / 2) begin
      repeat (2000) @(posedge clk);
      host.read(PCPM_A_STATUS, status);
      if (status[7:6] != PCPM_FRM_LOCK || status[2:0] != PCPM_ACQ_TRACK) begin
        if (dropped == 0) note($sformatf("symbol %0d: %s", tx.symbol_count - start, status_text(status)));
        dropped++;
      end
    end
    note($sformatf("%0d right frames in the %0d frame periods after the first, %0d polls out of LOCK or TRACK",
                   scoreboard.frames_ok - first, hold_frames, dropped));
    check(dropped == 0, $sformatf("%0d polls out of frame LOCK with TRACK after the first frame", dropped));
    check(scoreboard.frames_ok - first + 1 >= hold_frames,
          $sformatf("%0d right frames in %0d frame periods after the first", scoreboard.frames_ok - first,
                    hold_frames));
  end
  repeat (4) @(posedge clk);
  note($sformatf("%0d frames delivered, %0d misframed, %0d with wrong bits, %0d without tuser, %0d too long, %s",
                 framing_frames, framing_misframed, framing_wrong, framing_unstarted, framing_long,
                 scoreboard.summary()));
  $display("bound: pair %0d lock %0d bound %0d frames %0d wrong %0d byte_errors %0d misframed %0d",
           link.index_pair, locked_at, bound, framing_frames, framing_wrong, scoreboard.byte_errors,
           framing_misframed + framing_unstarted + framing_long);
  check(framing_misframed == 0 && framing_unstarted == 0 && framing_long == 0,
        $sformatf("%0d of %0d delivered frames misframed against the sent frames, %0d without tuser, %0d too long",
                  framing_misframed, framing_frames, framing_unstarted, framing_long));
  // At the threshold Eb/N0 a locked link makes bit errors by design
  if (!$test$plusargs("BIT_ERRORS_OK"))
    check(framing_wrong == 0 && scoreboard.byte_errors == 0,
          $sformatf("%0d of %0d delivered frames with wrong bits, %0d byte errors", framing_wrong, framing_frames,
                    scoreboard.byte_errors));
endtask

// Random frames under a sync pattern that the receiver is not given, a
// link without sync patterns. With the step on, the first round steps once,
// skips the second step and keeps TRACK. With +STEP_OFF (TIM_INFO [12]
// cleared) it never steps.
task automatic test_unframed_step();
  pcpm_link_t      link        = default_link();
  int unsigned     pair        = 0;
  bit [31:0]       status;
  bit [31:0]       last_status = 32'hFFFF_FFFF;
  longint unsigned start;
  longint unsigned track_at    = 0;
  longint unsigned left_at     = 0;
  longint unsigned run_symbols = 6000;
  longint unsigned hold_from   = 3500;
  int unsigned     steps_seen  = 0;
  bit              step_off    = $test$plusargs("STEP_OFF");

  link.clocks_per_symbol = 20.0;
  void'($value$plusargs("PAIR=%d", pair));
  link.index_pair = 2'(pair);
  link            = link_overrides(link);
  watchdog_cycles = longint'(run_symbols * link.clocks_per_symbol) + 400_000;

  setup_link(link);
  seed_trial_start();
  apply_reset();
  @(posedge clk);
  program_link(link);
  host.write(PCPM_A_SYNC_PAT_LO, ~frames.sync_pattern[31:0]);
  if (step_off) host.write(PCPM_A_TIM_INFO, PCPM_R_TIM_INFO & ~(32'h1 << 12));
  host.write(PCPM_A_COMMIT, 32'h1);
  model.commit();
  host.write(PCPM_A_CTRL, 32'h0000_0001);
  start          = tx.symbol_count;
  source.enabled = 1;

  while (tx.symbol_count < start + run_symbols) begin
    repeat (40) @(posedge clk);
    host.read(PCPM_A_STATUS, status);
    if (status[2:0] != last_status[2:0])
      note($sformatf("symbol %0d: %s", tx.symbol_count - start, status_text(status)));
    if (status[2:0] == PCPM_ACQ_STEP && last_status[2:0] != PCPM_ACQ_STEP) steps_seen++;
    if (status[2:0] == PCPM_ACQ_TRACK && track_at == 0) track_at = tx.symbol_count - start;
    if (tx.symbol_count >= start + hold_from && status[2:0] != PCPM_ACQ_TRACK && left_at == 0)
      left_at = tx.symbol_count - start;
    last_status = status;
  end
  note($sformatf("TRACK first at symbol %0d, %0d timing steps", track_at, steps_seen));
  check(track_at > 0, "TRACK not reached");
  check(steps_seen == (step_off ? 0 : 1),
        $sformatf("%0d timing steps, %0d expected (interface specification, section Timing step)", steps_seen,
                  step_off ? 0 : 1));
  check(left_at == 0, $sformatf("TRACK left at symbol %0d", left_at));
endtask
