// ============================================================================
// pcpm_test_accept.svh : acceptance runs of bad input, commits and patterns
// ============================================================================

// ============================================================================
// BER run helpers
// ============================================================================
bit trace_loops;

// Bad-input channel: 10% clipping, DC offset, 20 dB 50-sample impulse bursts
// every 5,000 symbols. +IMPAIR alone sets all three, and +IMPAIR=clip, dc or
// bursts sets one of them. +BURST_SEED gives the bursts a generator of their
// own, so the channel noise stays that of the clean run on the same seed.
// +BURST_FROM moves the first burst from symbol 3,000, and +DC_I and +DC_Q
// given with the channel replace its offset.
function automatic void apply_impairments();
  string       which = "all";
  int unsigned burst_seed;
  int unsigned burst_from = 3000;
  if (!$test$plusargs("IMPAIR")) return;
  void'($value$plusargs("IMPAIR=%s", which));
  if (which == "all" || which == "clip") channel.clip_fraction = 0.10;
  if ((which == "all" || which == "dc") && !$test$plusargs("DC_I") && !$test$plusargs("DC_Q")) begin
    channel.dc_i = 0.02;
    channel.dc_q = -0.015;
  end
  if (which == "all" || which == "bursts") begin
    channel.impulse_period = longint'(5000 * tx.sps);
    void'($value$plusargs("BURST_FROM=%d", burst_from));
    channel.impulse_start  = longint'(burst_from * tx.sps);
    channel.impulse_length = 50;
    channel.impulse_db     = 20.0;
    if ($value$plusargs("BURST_SEED=%d", burst_seed)) channel.impulse_rng = new(burst_seed);
  end
  note($sformatf("channel impairments: %s (clip %.2f, DC %.3f %.3f, burst period %0d samples)", which,
                 channel.clip_fraction, channel.dc_i, channel.dc_q, channel.impulse_period));
endfunction

task automatic trace_loop_state(bit [31:0] status);
  bit [31:0] timing;
  bit [31:0] frequency;
  bit [31:0] margin;
  bit [31:0] dc;
  bit [31:0] gain;
  host.read(PCPM_A_TIMING_INT, timing);
  host.read(PCPM_A_NCO_FREQ, frequency);
  host.read(PCPM_A_RES_MARGIN, margin);
  host.read(PCPM_A_DC_EST, dc);
  host.read(PCPM_A_AGC_GAIN, gain);
  $display("loops: symbol %0d acq %0d frame %0d hyp %0d timing %0d freq %0d margin %0d dc %0d %0d gain %0d mean %0.0f %0.0f",
           tx.symbol_count, status[2:0], status[7:6], status[PCPM_ST_HYP_SEL],
           $signed(timing), $signed(frequency), $signed(margin[23:0]),
           $signed(dc[15:0]), $signed(dc[31:16]), gain[15:0],
           channel.output_sum_i * 32768.0 / real'(channel.sample_count),
           channel.output_sum_q * 32768.0 / real'(channel.sample_count));
endtask

// One line per counted frame that carries errors, with its age from frame
// LOCK, so bursts can be placed against the loops and the frame state
task automatic trace_frame_errors(longint unsigned lock_symbol);
  int unsigned     frames_seen = scoreboard.tally_frames;
  longint unsigned errors_seen = scoreboard.bit_errors;
  forever begin
    @(posedge clk);
    if (scoreboard.tally_frames != frames_seen) begin
      if (scoreboard.bit_errors != errors_seen)
        $display("frame errors: frame %0d bits %0d age %0d symbols",
                 scoreboard.last_match, scoreboard.bit_errors - errors_seen,
                 tx.symbol_count - lock_symbol);
      frames_seen = scoreboard.tally_frames;
      errors_seen = scoreboard.bit_errors;
    end
  end
endtask

// ============================================================================
// Frame state polling
// ============================================================================
// Poll STATUS every 40 clocks until frame LOCK or the budget. The symbol of
// the last entry into CHECK (or straight into LOCK) is kept, with the count
// of CHECK failures on the way. A missed check returns to SEARCH a whole
// number of frames after the CHECK entry. A return at any other time is a
// restart of the decoded stream, which empties the frame search whatever the
// data, so it starts the count again.
longint unsigned check_entry_symbol;
longint unsigned first_check_symbol;
int unsigned     check_failures;

task automatic wait_frame_lock(longint unsigned budget_symbols, output bit locked);
  bit [31:0]       status;
  bit [1:0]        state      = PCPM_FRM_SEARCH;
  longint unsigned frame      = frames.frame_len / 2;
  longint unsigned start      = tx.symbol_count;
  longint unsigned since;
  check_entry_symbol = 0;
  first_check_symbol = 0;
  check_failures     = 0;
  locked             = 0;
  while (!locked && tx.symbol_count < start + budget_symbols) begin
    repeat (40) @(posedge clk);
    host.read(PCPM_A_STATUS, status);
    if (state == PCPM_FRM_SEARCH && status[7:6] != PCPM_FRM_SEARCH) begin
      check_entry_symbol = tx.symbol_count;
      if (first_check_symbol == 0) first_check_symbol = tx.symbol_count;
    end
    if (state == PCPM_FRM_CHECK && status[7:6] == PCPM_FRM_SEARCH) begin
      since = (tx.symbol_count - check_entry_symbol + 8) % frame;
      if (since <= 16) begin
        check_failures++;
      end else begin
        first_check_symbol = 0;
        check_failures     = 0;
      end
    end
    if (status[7:6] != state) note($sformatf("symbol %0d: %s", tx.symbol_count, status_text(status)));
    state  = status[7:6];
    locked = (state == PCPM_FRM_LOCK);
  end
  frame_lock_symbol = tx.symbol_count;
endtask

// Cold start of a link without waiting for frames, on the given payload
task automatic start_link(pcpm_link_t link, pcpm_data_e data_mode);
  link = link_overrides(link);
  frames.data_mode = data_mode;
  setup_link(link);
  apply_reset();
  @(posedge clk);
  program_link(link);
  host.write(PCPM_A_CTRL, 32'h0000_0001);
  source.enabled = 1;
endtask

// Good frames counted on a board, with every bad frame among those sent
// from index `first` on reported as a failure
task automatic wait_good_frames(pcpm_frame_scoreboard board, int unsigned wanted, int first,
                                longint unsigned budget_symbols, string what);
  longint unsigned start = tx.symbol_count;
  int unsigned     good  = 0;
  int unsigned     ok    = board.frames_ok;
  int unsigned     bad   = board.frames_bad;
  while (good < wanted && tx.symbol_count < start + budget_symbols) begin
    @(posedge clk);
    if (board.frames_ok != ok) begin
      if (board.last_match >= first) good++;
      ok = board.frames_ok;
    end
    if (board.frames_bad != bad) begin
      check(board.last_match < first, $sformatf("%s: frame %0d sent after the change arrived bad",
                                                what, board.last_match));
      bad = board.frames_bad;
    end
  end
  check(good >= wanted, $sformatf("%s: %0d good frames sent after the change, %0d wanted", what, good, wanted));
endtask

// ============================================================================
// Use case 4: commits in TRACK
// ============================================================================
typedef struct {
  string       name;
  real         samples_per_symbol;
  int unsigned cic_factor;
  bit [1:0]    hb_mode;
} pcpm_rate_t;

// One change committed in TRACK, timed from the COMMIT write to frame LOCK
// and to the first good frame sent after the change
task automatic commit_and_time(string what, int first_frame);
  bit              locked;
  bit [31:0]       status;
  longint unsigned start = tx.symbol_count;
  host.write(PCPM_A_COMMIT, 32'h1);
  do begin
    host.read(PCPM_A_STATUS, status);
  end while (status[PCPM_ST_COMMIT_PEND]);

  // The frame state leaves LOCK within a few symbols of the commit
  repeat (200) @(posedge clk);
  wait_frame_lock(8000, locked);
  note($sformatf("%s: frame LOCK %0d symbols after the commit", what, frame_lock_symbol - start));
  check(locked && frame_lock_symbol - start <= 6000,
        $sformatf("%s: frame LOCK %0d symbols after the commit, 6,000 allowed", what,
                  frame_lock_symbol - start));
  wait_good_frames(scoreboard, 2, first_frame, 4000, what);
  host.read(PCPM_A_STATUS, status);
  check(status[2:0] == PCPM_ACQ_TRACK && status[7:6] == PCPM_FRM_LOCK,
        $sformatf("%s: %s after the change", what, status_text(status)));
endtask

// +COMMIT picks the change: rate (CIC factor, half-band mode, Farrow step,
// and a rate change in mid-frame), index, bit_map or sync
task automatic test_accept_commit();
  pcpm_link_t  link = default_link();
  string       kind = "rate";
  int unsigned framing;
  pcpm_rate_t  rates[] = '{
      '{"CIC factor 3", 12.0, 3, PCPM_HB_BYPASS},
      '{"half-band by 2", 16.0, 2, PCPM_HB_DECIM},
      '{"Farrow step 1.5", 6.0, 1, PCPM_HB_BYPASS},
      '{"rate in mid-frame", 5.0, 1, PCPM_HB_BYPASS}};

  void'($value$plusargs("COMMIT=%s", kind));
  link.clocks_per_symbol = 20.0;
  link.frames_wanted     = 2;
  watchdog_cycles        = 40_000_000;
  run_link(link);
  framing = scoreboard.framing_errors;

  case (kind)
    "rate": begin
      foreach (rates[r]) begin
        pcpm_link_t next = link;
        next.samples_per_symbol = rates[r].samples_per_symbol;
        next.cic_factor         = rates[r].cic_factor;
        next.hb_mode            = rates[r].hb_mode;
        if (r == rates.size() - 1) wait_mid_frame();
        host.write(PCPM_A_RATE, {22'h0, next.hb_mode, 8'(next.cic_factor)});
        host.write(PCPM_A_FARROW_STEP, farrow_step(next));
        note($sformatf("%s: %.1f samples per symbol, CIC %0d, half-band %0d, step 0x%08x",
                       rates[r].name, next.samples_per_symbol, next.cic_factor, next.hb_mode,
                       farrow_step(next)));
        tx.sps = next.samples_per_symbol;
        commit_and_time(rates[r].name, frames.frame_count);
      end
    end
    "index": begin
      bit [1:0] pairs[] = '{PCPM_IDX_9_10, PCPM_IDX_5_6};
      foreach (pairs[p]) begin
        host.write(PCPM_A_INDEX, {30'h0, pairs[p]});
        tx.set_index_pair(pairs[p]);
        commit_and_time($sformatf("index pair %0d", pairs[p]), frames.frame_count);
      end
    end
    "bit_map": begin
      bit [7:0] maps[] = '{8'h1B, 8'h4E};
      foreach (maps[m]) begin
        host.write(PCPM_A_BIT_MAP, {24'h0, maps[m]});
        tx.bit_map = maps[m];
        commit_and_time($sformatf("bit map 0x%02x", maps[m]), frames.frame_count);
      end
    end
    "sync": begin
      // The 24-bit pattern of IRIG 106 and then a 48-bit one
      bit [63:0]   patterns[] = '{64'hFA_F320, 64'hFE6B_2840_3C5A};
      int unsigned lengths[]  = '{24, 48};
      foreach (patterns[k]) begin
        host.write(PCPM_A_SYNC_PAT_LO, patterns[k][31:0]);
        host.write(PCPM_A_SYNC_PAT_HI, patterns[k][63:32]);
        host.write(PCPM_A_SYNC_CFG, 32'h0302_0200 | lengths[k]);
        frames.sync_pattern = patterns[k];
        frames.sync_len     = lengths[k];
        commit_and_time($sformatf("%0d-bit sync pattern", lengths[k]), frames.frame_count);
      end
    end
    default: check(0, $sformatf("unknown commit kind %s", kind));
  endcase

  check(scoreboard.framing_errors == framing,
        $sformatf("%0d framing errors after the commits", scoreboard.framing_errors - framing));
endtask

// ============================================================================
// Data patterns held in lock
// ============================================================================
// Frames sent and not yet seen at the port. A delivered frame's last byte
// leaves the port well inside the next frame, so sampled at each new frame
// built the count is the same for every frame while no frame is lost, and a
// frame held back or dropped raises it for good.
int unsigned pattern_outstanding;
int unsigned pattern_outstanding_first;
int unsigned pattern_outstanding_worst;
bit          pattern_outstanding_seen;
longint      pattern_outstanding_symbol;

task automatic watch_outstanding();
  int unsigned built = frames.frame_count;
  forever begin
    @(posedge clk);
    if (frames.frame_count != built) begin
      built               = frames.frame_count;
      pattern_outstanding = built - scoreboard.frames_ok - scoreboard.frames_bad - scoreboard.frames_truncated;
      if (!pattern_outstanding_seen) begin
        pattern_outstanding_seen  = 1;
        pattern_outstanding_first = pattern_outstanding;
        pattern_outstanding_worst = pattern_outstanding;
      end else if (pattern_outstanding > pattern_outstanding_worst) begin
        if (pattern_outstanding_worst == pattern_outstanding_first) pattern_outstanding_symbol = tx.symbol_count;
        pattern_outstanding_worst = pattern_outstanding;
      end
    end
  end
endtask

// Lock on PN, then 20,000 symbols each of constant, alternating bit,
// alternating symbol and fill payload. A pattern starts with the next frame
// built. The lock is released on PN, and from then on every frame in LOCK
// is delivered whatever its payload, so each window of 39 frame periods must
// deliver at least 38 right frames, no frame may go missing on the way and
// STATUS.FRM_HELD stays clear.
task automatic test_accept_patterns();
  pcpm_link_t      link = default_link();
  pcpm_data_e      modes[] = '{PCPM_DATA_ZERO, PCPM_DATA_ALT, PCPM_DATA_FILL, PCPM_DATA_FILL};
  bit [7:0]        fills[] = '{8'h00, 8'h00, 8'h99, 8'hB4};
  string           names[] = '{"constant", "alternating bit", "alternating symbol", "fill"};
  int unsigned     delivered[4];
  int unsigned     sent;
  bit [31:0]       status;
  bit [31:0]       losses;
  longint unsigned start;
  int unsigned     good;

  link.clocks_per_symbol = 20.0;
  link.frames_wanted     = 2;
  run_link(link);
  watchdog_cycles = cycle + 4 * 21_000 * 20 + 200_000;
  host.write(PCPM_A_CNT_CTRL, 32'h3);
  fork
    watch_outstanding();
  join_none

  foreach (modes[m]) begin
    frames.data_mode = modes[m];
    frames.fill_byte = fills[m];
    start = tx.symbol_count;
    good  = scoreboard.frames_ok;
    sent  = frames.frame_count;
    // A frame held back by the design leaves the scoreboard's window behind,
    // so after a stage with frames missing the next delivered frame is looked
    // up among every frame sent.
    if (m > 0 && delivered[m-1] < 38) scoreboard.last_match = -1;
    while (tx.symbol_count < start + 20_000) begin
      repeat (2000) @(posedge clk);
      host.read(PCPM_A_STATUS, status);
      check(status[2:0] == PCPM_ACQ_TRACK && status[7:6] == PCPM_FRM_LOCK,
            $sformatf("%s payload, symbol %0d: %s", names[m], tx.symbol_count - start, status_text(status)));
      check(!status[PCPM_ST_FRM_HELD], $sformatf("%s payload, symbol %0d: frames held in a released lock",
                                                 names[m], tx.symbol_count - start));
      if (status[7:6] != PCPM_FRM_LOCK) break;
    end
    delivered[m] = scoreboard.frames_ok - good;
    note($sformatf("%s payload: %0d right frames of %0d built in 20,000 symbols, %0d outstanding (%0d at the start), %s",
                   names[m], delivered[m], frames.frame_count - sent, pattern_outstanding,
                   pattern_outstanding_first, scoreboard.summary()));
    check(delivered[m] >= 38, $sformatf("%s payload: %0d right frames in 20,000 symbols, 38 wanted", names[m],
                                        delivered[m]));
  end

  check(pattern_outstanding_worst == pattern_outstanding_first,
        $sformatf("frames missing: %0d outstanding from symbol %0d, %0d at the first pattern frame",
                  pattern_outstanding_worst, pattern_outstanding_symbol, pattern_outstanding_first));
  host.write(PCPM_A_CNT_CTRL, 32'h1);
  host.read(PCPM_A_CNT_LOSS, losses);
  check(losses == 0, $sformatf("%0d losses of lock on the patterns", losses));
  check(scoreboard.frames_bad == 0 && scoreboard.frames_skipped == 0 && scoreboard.byte_errors == 0,
        $sformatf("%0d bad and %0d skipped frames, %0d byte errors", scoreboard.frames_bad,
                  scoreboard.frames_skipped, scoreboard.byte_errors));
endtask

// ============================================================================
// Sync emulation
// ============================================================================
// Frames realigned by half a frame: the second half of frame k and the first
// half of frame k+1, kept up to date as frames are built
pcpm_frame_gen shifted_frames;

task automatic follow_shifted_frames();
  int unsigned half = frames.frame_len / 16;
  forever begin
    @(posedge clk);
    while (frames.frames.size() >= shifted_frames.frames.size() + 2) begin
      int          k = shifted_frames.frames.size();
      pcpm_bytes_t shifted = new[2 * half];
      for (int b = 0; b < half; b++) begin
        shifted[b]        = frames.frames[k][half + b];
        shifted[half + b] = frames.frames[k + 1][b];
      end
      shifted_frames.frames.push_back(shifted);
    end
  end
endtask

// Periodic emulation: every frame carries the pattern at its midpoint, so
// both positions pass CHECK. The rule is that the synchronizer takes the
// first candidate found in SEARCH that passes CHECK. Candidates end on
// stream bits 31 + 512 m, even m true and odd m emulated, and bit b is sent
// in symbol b / 2. A candidate reaches the frame synchronizer between TB and
// TB + 255 symbols after it is sent (the traceback blocks add at most 63),
// so the candidate taken is the last one sent at least TB symbols before
// the CHECK entry seen by the poll. +CLOCKS_PER_SYMBOL sets the rate.
task automatic test_accept_emulate_periodic();
  pcpm_link_t           link = default_link();
  pcpm_frame_scoreboard shifted_board;
  pcpm_frame_scoreboard board;
  bit                   locked;
  longint unsigned      candidate = 0;
  longint unsigned      end_symbol;
  bit                   emulated;
  bit                   choosing;

  link.clocks_per_symbol = 20.0;
  link.index_pair        = 1;
  void'($value$plusargs("CLOCKS_PER_SYMBOL=%f", link.clocks_per_symbol));
  watchdog_cycles        = longint'(60_000 * link.clocks_per_symbol);
  shifted_frames         = new();
  shifted_frames.frame_len = frames.frame_len;
  shifted_board          = new(shifted_frames);
  shifted_board.name     = "shifted frames";
  fork
    follow_shifted_frames();
  join_none

  start_link(link, PCPM_DATA_SYNC);

  // The first byte of the frame accepted at LOCK can reach the port before
  // a poll of STATUS shows LOCK, so the scoreboard is chosen at CHECK entry
  choosing = 1;
  fork
    begin
      longint unsigned seen = 0;
      while (choosing) begin
        @(posedge clk);
        if (check_entry_symbol != 0 && check_entry_symbol != seen) begin
          seen = check_entry_symbol;
          for (longint unsigned m = 0; (31 + 512 * m) / 2 + link.tb_depth <= seen; m++) candidate = m;
          emulated        = candidate % 2;
          sink.scoreboard = emulated ? shifted_board : scoreboard;
        end
      end
    end
  join_none

  wait_frame_lock(20_000, locked);
  choosing = 0;
  check(locked, $sformatf("frame LOCK by symbol %0d", tx.symbol_count));
  check(check_failures == 0, $sformatf("%0d CHECK failures with periodic candidates", check_failures));

  // Candidate taken
  end_symbol = (31 + 512 * candidate) / 2;
  note($sformatf("CHECK entered by symbol %0d, candidate %0d sent at symbol %0d (%s position)",
                 check_entry_symbol, candidate, end_symbol, emulated ? "emulated" : "true"));
  board = emulated ? shifted_board : scoreboard;
  check(sink.scoreboard == board, "scoreboard chosen at CHECK entry matches the candidate taken");

  wait_good_frames(board, 6, 0, 6 * 600, emulated ? "emulated position" : "true position");
  note($sformatf("%s: %s", board.name, board.summary()));
  check(board.frames_bad == 0 && board.framing_errors == 0,
        $sformatf("%0d bad frames and %0d framing errors at the %s position", board.frames_bad,
                  board.framing_errors, emulated ? "emulated" : "true"));
endtask

// Emulations at random positions in every other frame: lock takes at most
// one failed candidate, and a locked synchronizer is never moved
task automatic test_accept_emulate_random();
  pcpm_link_t      link = default_link();
  bit              locked;
  bit [31:0]       value;
  longint unsigned limit;
  int              emulations = 0;

  link.clocks_per_symbol = 20.0;
  link.index_pair        = 1;
  frames.rng             = new(seed + 11);
  frames.emulate_chance  = 1.0;
  watchdog_cycles        = 60_000 * 20;

  // Every other frame carries a copy, from frame 1 on odd seeds and from
  // frame 0 on even ones
  if (seed % 2) frames.emulate_at = 0;

  start_link(link, PCPM_DATA_SYNC_RANDOM);
  wait_frame_lock(20_000, locked);
  check(locked, $sformatf("frame LOCK by symbol %0d", tx.symbol_count));

  // Two checks after the true candidate, one failed candidate before it,
  // and the frame in which the search resumes
  limit = (2 + 2) * link.frame_len / 2 + 20;
  note($sformatf("first CHECK at symbol %0d, LOCK by symbol %0d, %0d CHECK failures",
                 first_check_symbol, frame_lock_symbol, check_failures));
  check(check_failures <= 1, $sformatf("%0d CHECK failures before LOCK, 1 allowed", check_failures));
  check(frame_lock_symbol - first_check_symbol <= limit,
        $sformatf("LOCK %0d symbols after the first CHECK, %0d allowed",
                  frame_lock_symbol - first_check_symbol, limit));

  // Held through 30 frames
  host.write(PCPM_A_CNT_CTRL, 32'h3);
  wait_good_frames(scoreboard, 30, 0, 30 * 600, "random emulation");
  host.write(PCPM_A_CNT_CTRL, 32'h1);
  host.read(PCPM_A_CNT_LOSS, value);
  check(value == 0, $sformatf("%0d losses of lock", value));
  foreach (frames.emulated[k]) emulations += frames.emulated[k] >= 0;
  note($sformatf("emulation positions by frame: %p", frames.emulated));
  note($sformatf("%0d of %0d frames carried an emulation, %s", emulations, frames.emulated.size(),
                 scoreboard.summary()));
  check(emulations >= 5, $sformatf("%0d frames with an emulation", emulations));
  check(scoreboard.frames_bad == 0 && scoreboard.frames_skipped == 0 && scoreboard.framing_errors == 0,
        $sformatf("%0d bad and %0d skipped frames, %0d framing errors", scoreboard.frames_bad,
                  scoreboard.frames_skipped, scoreboard.framing_errors));
endtask

// ============================================================================
// Cold start on a periodic payload
// ============================================================================
// Where the payload leaves the offset or the index phase open, only the sync
// patterns can settle it, and acquisition within 6,000 symbols is not
// specified. The block must still never deliver a wrongly framed frame or a
// wrong byte. Every delivered frame is checked on its own: tuser on the first
// byte, tlast on the last, the full length unless a loss or overflow cut it,
// its bits best aligned with a frame start of the sent stream, and every
// byte right. The run lasts 20,000 symbols (+SYMBOLS), the payload comes
// from +DATA, the index pair from +PAIR and the sync pattern from
// +SYNC_BITS and +SYNC_TOL. +SEEDED_START draws the symbol timing, carrier
// phase, index phase and payload start from the seed, and +LINE_AT_DC then
// turns the index phase where needed so that a spectral line of the fill
// falls at zero frequency at the offset in use.
int unsigned cold_frames;
int unsigned cold_misframed;
int unsigned cold_wrong;
int unsigned cold_short;
int unsigned cold_cuts;

// Best bit alignment of a received frame against the periodic sent stream,
// in bits after a frame start, and the bit errors there
function automatic void align_frame(byte unsigned got[$], pcpm_bytes_t sent, output int shift,
                                    output int errors);
  int length = sent.size() * 8;
  errors = 8 * got.size() + 1;
  shift  = 0;
  for (int s = 0; s < length; s++) begin
    int count = 0;
    for (int i = 0; i < 8 * got.size() && count < errors; i++) begin
      int j = (s + i) % length;
      count += got[i / 8][7 - i % 8] != sent[j / 8][7 - j % 8];
    end
    if (count < errors) begin
      errors = count;
      shift  = s;
    end
  end
endfunction

// Sent frame with the most bytes in common with a received one
function automatic pcpm_bytes_t closest_frame(byte unsigned got[$]);
  int best  = -1;
  int first = frames.frames.size() > 64 ? frames.frames.size() - 64 : 0;
  pcpm_bytes_t closest;
  for (int k = first; k < frames.frames.size(); k++) begin
    int count = 0;
    for (int b = 0; b < got.size() && b < frames.frames[k].size(); b++)
      count += got[b] == frames.frames[k][b];
    if (count > best) begin
      best    = count;
      closest = frames.frames[k];
    end
  end
  return closest;
endfunction

task automatic judge_cold_frame(byte unsigned got[$], bit started);
  pcpm_bytes_t sent   = closest_frame(got);
  int          length = frames.frame_len / 8;
  int          shift;
  int          errors;
  string       wrong = "";
  int          count = 0;

  cold_frames++;
  align_frame(got, sent, shift, errors);
  if (!started || shift != 0 || got.size() > length) begin
    cold_misframed++;
    note($sformatf("cold frame %0d at symbol %0d: %0d bytes, tuser %b, best alignment %0d bits after a frame start with %0d bit errors",
                   cold_frames, tx.symbol_count, got.size(), started, shift, errors));
  end
  if (got.size() < length) cold_short++;

  foreach (got[b]) begin
    if (b < sent.size() && got[b] != sent[b]) begin
      count++;
      if (count <= 8) wrong = {wrong, $sformatf(" %0d (0x%02x for 0x%02x, bits %0d to %0d)", b, got[b], sent[b],
                                8 * b - int'(frames.sync_len), 8 * b + 7 - int'(frames.sync_len))};
    end
  end
  if (count > 0) begin
    cold_wrong++;
    note($sformatf("cold frame %0d at symbol %0d: %0d wrong bytes, the first at byte (payload bits):%s",
                   cold_frames, tx.symbol_count, count, wrong));
  end
endtask

task automatic watch_cold_frames();
  byte unsigned got[$];
  bit           open    = 0;
  bit           started = 0;
  forever begin
    @(posedge clk);
    if (m_axis.tvalid === 1'b1 && m_axis.tready === 1'b1) begin
      if (m_axis.tuser) begin
        if (open) judge_cold_frame(got, started);
        got.delete();
        open    = 1;
        started = 1;
      end else if (!open) begin
        open    = 1;
        started = 0;
      end
      got.push_back(m_axis.tdata);
      if (m_axis.tlast) begin
        judge_cold_frame(got, started);
        got.delete();
        open = 0;
      end
    end
  end
endtask

// Loop state as seen through the registers, carrier offset as a fraction of
// the symbol rate (four resampler samples per symbol)
task automatic note_cold_state(string when);
  bit [31:0] status;
  bit [31:0] frequency;
  bit [31:0] margin;
  bit [31:0] timing;
  bit [31:0] sync_errors;
  int        lead;
  host.read(PCPM_A_STATUS, status);
  host.read(PCPM_A_NCO_FREQ, frequency);
  host.read(PCPM_A_RES_MARGIN, margin);
  host.read(PCPM_A_TIMING_INT, timing);
  host.write(PCPM_A_CNT_CTRL, 32'h1);
  host.read(PCPM_A_CNT_SYNC_ERR, sync_errors);
  lead = {{8{margin[23]}}, margin[23:0]};
  note($sformatf("%s, symbol %0d: %s, NCO_FREQ %0d (%.5f Rs, channel %.5f), margin %0d winner %0d, TIMING_INT %0d, sync errors %0d",
                 when, tx.symbol_count, status_text(status), $signed(frequency),
                 4.0 * $itor($signed(frequency)) / 4294967296.0, channel.freq_offset,
                 lead, margin[31], $signed(timing), sync_errors));
endtask

// A fill byte on four whole symbols repeats every four symbols, so its
// spectrum holds lines at (k0 (a0 + a2) + k1 (a1 + a3)) / 128 Rs + m Rs/4,
// with indices k0 and k1 in sixteenths on the byte's first and second
// symbols. True when one of them falls at zero frequency after a carrier
// offset of the given fraction of Rs.
function automatic bit fill_line_at_dc(real offset);
  int alpha[4];
  int sum;
  for (int n = 0; n < 4; n++)
    alpha[n] = 2 * tx.dibit_to_index(frames.fill_byte[7 - 2 * n -: 2]) - 3;
  sum = tx.k0 * (alpha[0] + alpha[2]) + tx.k1 * (alpha[1] + alpha[3]);
  for (int m = -8; m <= 8; m++) begin
    real error = real'(sum + 32 * m) / 128.0 + offset;
    if (error < 1.0e-6 && error > -1.0e-6) return 1;
  end
  return 0;
endfunction

task automatic test_accept_cold();
  pcpm_link_t      link = default_link();
  bit [31:0]       status;
  bit [31:0]       events;
  bit [31:0]       cuts = (32'h1 << PCPM_IRQ_LOST) | (32'h1 << PCPM_IRQ_FRAME_LOSS) |
                          (32'h1 << PCPM_IRQ_OVERFLOW);
  bit [1:0]        state = PCPM_FRM_SEARCH;
  int              pair  = 0;
  bit [31:0]       frame_reg = 32'h400;
  longint unsigned start;
  longint unsigned first_lock  = 0;
  int unsigned     run_symbols = 20_000;

  // The alignment check must place a frame that starts one byte late
  begin
    pcpm_bytes_t  sent = new[128];
    byte unsigned late[$];
    int           shift;
    int           errors;
    foreach (sent[b]) sent[b] = 8'(37 * b + 11);
    foreach (sent[b]) late.push_back(sent[(b + 1) % 128]);
    align_frame(late, sent, shift, errors);
    check(shift == 8 && errors == 0, $sformatf("alignment check: shift %0d with %0d errors, 8 and 0 expected",
                                               shift, errors));
  end

  link.clocks_per_symbol = 20.0;
  void'($value$plusargs("PAIR=%d", pair));
  void'($value$plusargs("FRAME_LEN_REG=%h", frame_reg));
  link.index_pair        = pair;
  link.frame_len         = (frame_reg[15:0] < 64) ? 64 : {frame_reg[15:3], 3'b000};
  void'($value$plusargs("SYMBOLS=%d", run_symbols));
  watchdog_cycles        = (run_symbols + 1_000) * 20 + 200_000;
  link = link_overrides(link);
  sync_overrides();
  setup_link(link);
  if ($test$plusargs("SEEDED_START")) seed_trial_start();

  // Index phase turned when the drawn one leaves the fill's line off zero
  if ($test$plusargs("LINE_AT_DC")) begin
    int unsigned k = tx.k0;
    if (!fill_line_at_dc(link.freq_offset)) begin
      tx.k0 = tx.k1;
      tx.k1 = k;
      note("index phase turned to put the fill's line at zero frequency");
    end
    check(fill_line_at_dc(link.freq_offset),
          $sformatf("fill 0x%02x has no line at zero frequency at an offset of %.6f Rs under either index phase",
                    frames.fill_byte, link.freq_offset));
  end

  apply_reset();
  @(posedge clk);
  program_link(link);
  program_sync();
  if (frame_reg != link.frame_len) begin
    host.write(PCPM_A_FRAME_LEN, frame_reg);
    host.write(PCPM_A_COMMIT, 32'h1);
    model.commit();
  end

  host.write(PCPM_A_CTRL, 32'h0000_0001);
  source.enabled = 1;
`ifndef PCPM_GATE
  if ($test$plusargs("TRACE_ACQ")) start_acq_trace(link);
`endif
  fork
    watch_cold_frames();
  join_none

  start = tx.symbol_count;
  while (tx.symbol_count < start + run_symbols) begin
    repeat (2000) @(posedge clk);
    host.read(PCPM_A_STATUS, status);
    host.read(PCPM_A_IRQ_STATUS, events);
    host.write(PCPM_A_IRQ_STATUS, events);
    if (events & cuts) cold_cuts++;
    if (status[7:6] != state) begin
      if (status[7:6] == PCPM_FRM_LOCK && first_lock == 0) first_lock = tx.symbol_count - start;
      if (status[7:6] == PCPM_FRM_LOCK) note_cold_state("frame LOCK");
      else note($sformatf("symbol %0d: %s", tx.symbol_count, status_text(status)));
      state = status[7:6];
    end
  end
  note_cold_state("end of run");
  note($sformatf("after %0d symbols: %0d frames delivered, %0d misframed, %0d with wrong bytes, %0d short, %s",
                 run_symbols, cold_frames, cold_misframed, cold_wrong, cold_short, scoreboard.summary()));
  $display("cold: pair %0d lock %0d frames %0d wrong %0d misframed %0d", pair, first_lock, cold_frames,
           cold_wrong, cold_misframed);

  check(cold_misframed == 0, $sformatf("%0d of %0d frames wrongly framed", cold_misframed, cold_frames));
  check(cold_short <= cold_cuts,
        $sformatf("%0d short frames against %0d polls that saw a loss or an overflow", cold_short, cold_cuts));
  check(cold_wrong == 0, $sformatf("%0d of %0d frames with wrong bytes", cold_wrong, cold_frames));
  check(scoreboard.frames_bad == 0 && scoreboard.byte_errors == 0 && scoreboard.framing_errors == 0,
        $sformatf("%0d bad frames, %0d byte errors, %0d framing errors", scoreboard.frames_bad,
                  scoreboard.byte_errors, scoreboard.framing_errors));
endtask
