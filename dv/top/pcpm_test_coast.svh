// ============================================================================
// pcpm_test_coast.svh : periodic payloads and bursted dropouts at threshold
// ============================================================================

// ============================================================================
// Shared threshold link
// ============================================================================
// The link of the BER runs: top rate, 1% offset, 100 ppm, +PAIR and the
// usual channel plusargs
function automatic pcpm_link_t threshold_link();
  pcpm_link_t  link = default_link();
  int unsigned pair = 0;
  void'($value$plusargs("PAIR=%d", pair));
  link.index_pair        = 2'(pair);
  link.clocks_per_symbol = 20.0;
  return link_overrides(link);
endfunction

// +ACQ_HOLD overrides that register, to tell the loss statistic from the
// lock detectors in a trace
task automatic start_threshold_link(pcpm_link_t link);
  bit [31:0] hold;
  seed_payload_start();
  setup_link(link);
  apply_reset();
  @(posedge clk);
  program_link(link);
  if ($value$plusargs("ACQ_HOLD=%h", hold)) host.write(PCPM_A_ACQ_HOLD, hold);
  host.write(PCPM_A_IRQ_ENABLE, 32'h0000_00FF);
  host.write(PCPM_A_CTRL, 32'h0000_0001);
  source.enabled = 1;
endtask

// Poll STATUS until frame LOCK, logging each change
task automatic wait_link_lock(longint unsigned budget_symbols, output bit locked);
  bit [31:0]       status;
  bit [31:0]       last_status = 32'hFFFF_FFFF;
  longint unsigned start       = tx.symbol_count;
  locked = 0;
  while (!locked && tx.symbol_count < start + budget_symbols) begin
    repeat (500) @(posedge clk);
    host.read(PCPM_A_STATUS, status);
    if (status[8:0] != last_status[8:0])
      note($sformatf("symbol %0d: %s", tx.symbol_count, status_text(status)));
    last_status = status;
    locked      = status[7:6] == PCPM_FRM_LOCK && status[2:0] == PCPM_ACQ_TRACK;
  end
endtask

// ============================================================================
// Coasting through periodic payloads
// ============================================================================
// Payload classes: random data and the four fill bytes
localparam int COAST_CLASSES = 5;
localparam int COAST_FILLS[4] = '{8'h00, 8'hFF, 8'h55, 8'h33};

longint unsigned coast_bits[COAST_CLASSES];
longint unsigned coast_errors[COAST_CLASSES];
longint unsigned coast_missing[COAST_CLASSES];
int unsigned     coast_frames[COAST_CLASSES];

function automatic int coast_class(int frame);
  int entry;
  if (frame < 0 || frame >= frames.frame_payload.size()) return 0;
  entry = frames.frame_payload[frame];
  foreach (COAST_FILLS[f]) if (entry == COAST_FILLS[f]) return f + 1;
  return 0;
endfunction

function automatic string coast_name(int class_index);
  if (class_index == 0) return "random";
  return $sformatf("fill_%02x", COAST_FILLS[class_index-1]);
endfunction

// Each tallied frame goes to the class of its payload. Frames skipped
// before it are whole-frame errors of their own classes.
task automatic coast_tally();
  int unsigned     seen     = scoreboard.tally_frames;
  int              previous = scoreboard.last_match;
  longint unsigned missing  = scoreboard.bits_missing;
  int unsigned     span     = frames.frame_len - frames.sync_len;
  forever begin
    @(posedge clk);
    if (scoreboard.tally_frames != seen) begin
      int current = scoreboard.last_match;
      int kind    = coast_class(current);
      int skipped = 0;
      if (previous >= 0)
        for (int frame = previous + 1; frame < current; frame++) begin
          int skipped_kind = coast_class(frame);
          coast_bits[skipped_kind]    += span;
          coast_errors[skipped_kind]  += span;
          coast_missing[skipped_kind] += span;
          coast_frames[skipped_kind]++;
          skipped++;
        end
      coast_bits[kind]    += scoreboard.frame_bits;
      coast_errors[kind]  += scoreboard.frame_errors;
      coast_missing[kind] += scoreboard.bits_missing - missing - longint'(skipped) * span;
      coast_frames[kind]++;
      seen     = scoreboard.tally_frames;
      previous = current;
      missing  = scoreboard.bits_missing;
    end
  end
endtask

// Acquire on random data at +EBN0, then repeat +CYCLES times a plan of
// +RANDOM_FRAMES random frames ahead of +FILL_FRAMES frames of each fill
// byte, the fill order shuffled per cycle from the seed. The bit errors of
// each payload class are printed for the BER script, which judges them.
task automatic test_coast();
  pcpm_link_t      link          = threshold_link();
  int unsigned     cycles        = 4;
  int unsigned     random_frames = 4;
  int unsigned     fill_frames   = 8;
  int unsigned     planned;
  int              last_planned;
  int              order[4]      = '{0, 1, 2, 3};
  pcpm_rng         plan_rng      = new(seed + 29);
  bit              locked;
  bit [31:0]       status;
  bit [31:0]       last_status   = 32'hFFFF_FFFF;
  bit [31:0]       losses;
  bit [31:0]       irq_status;
  longint unsigned budget;
  longint unsigned start;
  int unsigned     relocks       = 0;

  void'($value$plusargs("CYCLES=%d", cycles));
  void'($value$plusargs("RANDOM_FRAMES=%d", random_frames));
  void'($value$plusargs("FILL_FRAMES=%d", fill_frames));
  planned         = cycles * 4 * (random_frames + fill_frames);
  budget          = longint'((planned + 8) * link.frame_len / 2.0 * link.clocks_per_symbol * 1.5);
  watchdog_cycles = cycle + longint'(20_000 * link.clocks_per_symbol) + budget + 100_000;
  note($sformatf("coast link: pair %0d, Eb/N0 %.2f dB, offset %.3f, %.0f ppm, %0d cycles of %0d random and 4 x %0d fill frames",
                 link.index_pair, link.ebn0_db, link.freq_offset, link.clock_ppm, cycles, random_frames,
                 fill_frames));

  // Cold start on random data
  start_threshold_link(link);
  if ($test$plusargs("TRACE_ACQ")) start_acq_trace(link);
  wait_link_lock(20_000, locked);
  check(locked, $sformatf("frame LOCK on random data by symbol %0d", tx.symbol_count));
  if (!locked) begin
    $display("coast: pair %0d ebn0 %.2f locked 0", link.index_pair, link.ebn0_db);
    return;
  end

  // Payload plan from the next frame built
  for (int c = 0; c < cycles; c++) begin
    for (int i = 3; i > 0; i--) begin
      int j    = int'(plan_rng.next32() % (i + 1));
      int swap = order[i];
      order[i] = order[j];
      order[j] = swap;
    end
    for (int f = 0; f < 4; f++) begin
      repeat (random_frames) frames.payload_plan.push_back(-1);
      repeat (fill_frames) frames.payload_plan.push_back(COAST_FILLS[order[f]]);
    end
  end
  repeat (2) frames.payload_plan.push_back(-1);
  last_planned = frames.frame_count + planned - 1;
  note($sformatf("symbol %0d: plan starts at frame %0d, ends at frame %0d", tx.symbol_count, frames.frame_count,
                 last_planned));

  // Count every frame from the plan on
  while (scoreboard.open_frame() || m_axis.tvalid === 1'b1) @(posedge clk);
  host.write(PCPM_A_CNT_CTRL, 32'h3);
  host.write(PCPM_A_IRQ_STATUS, 32'hFFF);
  scoreboard.tally_bits = 1;
  fork
    coast_tally();
  join_none
  start = cycle;
  while (scoreboard.last_match < last_planned && cycle - start < budget) begin
    repeat (2000) @(posedge clk);
    host.read(PCPM_A_STATUS, status);
    if (status[7:6] != last_status[7:6] || status[2:0] != last_status[2:0])
      note($sformatf("symbol %0d: %s, frame %0d of payload %s", tx.symbol_count, status_text(status),
                     scoreboard.last_match, coast_name(coast_class(scoreboard.last_match))));
    if (status[2:0] != PCPM_ACQ_TRACK && last_status[2:0] == PCPM_ACQ_TRACK) relocks++;
    last_status = status;
  end
  scoreboard.tally_bits = 0;
  host.write(PCPM_A_CNT_CTRL, 32'h1);
  host.read(PCPM_A_CNT_LOSS, losses);
  host.read(PCPM_A_IRQ_STATUS, irq_status);

  // Result
  note(scoreboard.summary());
  for (int k = 0; k < COAST_CLASSES; k++)
    $display("coast: pair %0d ebn0 %.2f class %s frames %0d bits %0d errors %0d missing %0d",
             link.index_pair, link.ebn0_db, coast_name(k), coast_frames[k], coast_bits[k], coast_errors[k],
             coast_missing[k]);
  $display("coast: pair %0d ebn0 %.2f locked 1 losses %0d frame_losses %0d", link.index_pair, link.ebn0_db,
           losses, irq_status[PCPM_IRQ_FRAME_LOSS]);
  check(scoreboard.last_match >= last_planned,
        $sformatf("every planned frame matched: last %0d of %0d", scoreboard.last_match, last_planned));
  check(losses == 0, $sformatf("%0d losses of lock through the periodic stretches", losses));
  check(!irq_status[PCPM_IRQ_FRAME_LOSS], "no loss of frame lock through the periodic stretches");
  check(scoreboard.framing_errors == 0, $sformatf("%0d framing errors", scoreboard.framing_errors));
endtask

// ============================================================================
// Bursts through a dropout
// ============================================================================
// A 500-symbol dropout in TRACK at the threshold Eb/N0 with impulse bursts
// of +BURST_LEN samples every +BURST_PERIOD symbols through it, the first
// at the dropout start. The loss must be flagged within 256 symbols of the
// dropout start, and TRACK must not return while the signal is off, as on
// noise alone. Every state change in the dropout is logged.
task automatic test_blank_dropout();
  pcpm_link_t      link         = threshold_link();
  int unsigned     burst_period = 24;
  int unsigned     burst_length = 40;
  pcpm_fade_t      fade;
  bit              locked;
  bit [31:0]       status;
  bit [31:0]       last_status;
  bit [31:0]       impulses;
  bit [31:0]       blanked;
  longint unsigned fade_symbol;
  longint unsigned flagged      = 0;
  longint unsigned returned;
  longint unsigned relocked     = 0;
  int unsigned     false_tracks = 0;
  int unsigned     good;

  void'($value$plusargs("BURST_PERIOD=%d", burst_period));
  void'($value$plusargs("BURST_LEN=%d", burst_length));
  watchdog_cycles = cycle + longint'(30_000 * link.clocks_per_symbol) + 200_000;
  note($sformatf("dropout link: pair %0d, Eb/N0 %.2f dB, bursts of %0d samples every %0d symbols",
                 link.index_pair, link.ebn0_db, burst_length, burst_period));

  // Lock on random data
  start_threshold_link(link);
  wait_link_lock(16_000, locked);
  check(locked, $sformatf("frame LOCK before the dropout, by symbol %0d", tx.symbol_count));
  if (!locked) return;
  good = scoreboard.frames_ok;
  while (scoreboard.frames_ok < good + 2 && tx.symbol_count < 20_000) @(posedge clk);

  // Dropout and bursts from a seeded point
  repeat (int'(rng.next32() % 400)) @(posedge clk);
  host.write(PCPM_A_CNT_CTRL, 32'h3);
  host.write(PCPM_A_IRQ_STATUS, 32'hFFF);
  host.read(PCPM_A_STATUS, last_status);
  check(last_status[2:0] == PCPM_ACQ_TRACK, $sformatf("TRACK at the dropout start: %s", status_text(last_status)));
  channel.impulse_rng    = new(seed + 1000);
  channel.impulse_length = burst_length;
  channel.impulse_period = longint'(burst_period * link.samples_per_symbol);
  channel.impulse_start  = channel.sample_count + 2;
  fade.start   = channel.impulse_start;
  fade.length  = longint'(500 * link.samples_per_symbol);
  fade.gain_db = -300.0;
  channel.fades.push_back(fade);
  while (channel.sample_count < fade.start) @(posedge clk);
  fade_symbol = tx.symbol_count;
  note($sformatf("symbol %0d: dropout and bursts start", fade_symbol));

  // States through the dropout, every 5 symbols
  while (channel.sample_count < fade.start + fade.length) begin
    repeat (100) @(posedge clk);
    host.read(PCPM_A_STATUS, status);
    if (status[2:0] != last_status[2:0]) begin
      note($sformatf("symbol %0d, %0d into the dropout: %s", tx.symbol_count, tx.symbol_count - fade_symbol,
                     status_text(status)));
      if (flagged == 0 && status[2:0] != PCPM_ACQ_TRACK) flagged = tx.symbol_count - fade_symbol;
      if (flagged > 0 && status[2:0] == PCPM_ACQ_TRACK) false_tracks++;
    end
    last_status = status;
  end
  channel.impulse_period = 0;
  returned = tx.symbol_count;
  host.write(PCPM_A_CNT_CTRL, 32'h1);
  host.read(PCPM_A_CNT_IMPULSE, impulses);
  host.read(PCPM_A_CNT_BLANKED, blanked);
  note($sformatf("symbol %0d: signal back, %s, %0d impulse runs, %0d samples blanked", returned,
                 status_text(last_status), impulses, blanked));

  // Relock, reported only
  good = scoreboard.frames_ok;
  while (scoreboard.frames_ok == good && tx.symbol_count < returned + 3000) @(posedge clk);
  if (scoreboard.frames_ok > good) relocked = tx.symbol_count - returned;
  $display("blank_dropout: pair %0d period %0d length %0d flagged %0d false_tracks %0d impulses %0d blanked %0d relocked %0d",
           link.index_pair, burst_period, burst_length, flagged, false_tracks, impulses, blanked, relocked);
  check(impulses > 0, "bursts detected as impulse runs");
  check(flagged > 0 && flagged <= 256,
        (flagged == 0) ? "loss of lock not flagged in the 500-symbol dropout"
                       : $sformatf("loss of lock flagged %0d symbols into the dropout", flagged));
  check(false_tracks == 0, $sformatf("%0d entries to TRACK with the signal off", false_tracks));
endtask

// ============================================================================
// Frame lock through a fill stretch at the threshold
// ============================================================================
// The threshold link (+PAIR at +EBN0, 1% offset, 100 ppm) with the symbol
// timing, carrier phase and payload start drawn from the seed. Random
// frames until frame LOCK in TRACK is released for delivery (STATUS.FRM_HELD
// clear and a frame out), then +FILL_SYMBOLS symbols (8,000 by default,
// whole frames) of the fill byte +FILL_BYTE (hex, 0x00 by default), then
// random frames again. A periodic payload that follows a released lock
// holds frame lock (interface specification, section Data patterns), and
// lock is to be held through a flight, so no poll may see the acquisition
// state leave TRACK or the frame state leave LOCK and FLYWHEEL, LOST and
// FRAME_LOSS must stay clear, and every frame of the stretch must come out.
task automatic test_coast_fill_hold();
  pcpm_link_t      link         = threshold_link();
  int unsigned     fill_symbols = 8000;
  bit [7:0]        fill         = 8'h00;
  int unsigned     fill_frames;
  int              first_fill;
  int              last_fill;
  int unsigned     skipped;
  bit              locked;
  bit              released     = 0;
  bit [31:0]       status;
  bit [31:0]       last_status;
  bit [31:0]       losses;
  bit [31:0]       irq_status;
  longint unsigned start;
  longint unsigned fill_start   = 0;
  longint unsigned left_track   = 0;
  longint unsigned left_lock    = 0;
  int unsigned     flywheels    = 0;

  void'($value$plusargs("FILL_SYMBOLS=%d", fill_symbols));
  void'($value$plusargs("FILL_BYTE=%h", fill));
  fill_frames     = (2 * fill_symbols + link.frame_len - 1) / link.frame_len;
  watchdog_cycles = longint'((20_000 + (fill_frames + 8) * link.frame_len / 2) * link.clocks_per_symbol) + 200_000;
  note($sformatf("hold link: pair %0d, Eb/N0 %.2f dB, offset %.3f, %.0f ppm, %0d frames of fill 0x%02x after the release",
                 link.index_pair, link.ebn0_db, link.freq_offset, link.clock_ppm, fill_frames, fill));

  // Cold start on random data, to the release
  setup_link(link);
  seed_trial_start();
  apply_reset();
  @(posedge clk);
  program_link(link);
  host.write(PCPM_A_IRQ_ENABLE, 32'h0000_00FF);
  host.write(PCPM_A_CTRL, 32'h0000_0001);
  source.enabled = 1;
  wait_link_lock(16_000, locked);
  check(locked, $sformatf("frame LOCK in TRACK on random data by symbol %0d", tx.symbol_count));
  if (!locked) return;
  start = tx.symbol_count;
  while (!released && tx.symbol_count < start + 4000) begin
    repeat (500) @(posedge clk);
    host.read(PCPM_A_STATUS, status);
    released = status[7:6] == PCPM_FRM_LOCK && status[2:0] == PCPM_ACQ_TRACK && !status[PCPM_ST_FRM_HELD] &&
               scoreboard.frames_ok + scoreboard.frames_bad > 0;
  end
  check(released, $sformatf("lock released and a frame out by symbol %0d: %s", tx.symbol_count,
                            status_text(status)));
  if (!released) return;

  // Fill from the next frame built
  while (scoreboard.open_frame() || m_axis.tvalid === 1'b1) @(posedge clk);
  first_fill = frames.frame_count;
  last_fill  = first_fill + fill_frames - 1;
  repeat (fill_frames) frames.payload_plan.push_back(fill);
  repeat (2) frames.payload_plan.push_back(-1);
  host.write(PCPM_A_CNT_CTRL, 32'h3);
  host.write(PCPM_A_IRQ_STATUS, 32'hFFF);
  skipped     = scoreboard.frames_skipped;
  last_status = status;
  note($sformatf("symbol %0d: lock released, fill in frames %0d to %0d", tx.symbol_count, first_fill, last_fill));

  // Every 40 clocks until the first random frame after the stretch is out
  start = tx.symbol_count;
  while (scoreboard.last_match <= last_fill &&
         tx.symbol_count < start + (fill_frames + 6) * link.frame_len / 2) begin
    repeat (40) @(posedge clk);
    host.read(PCPM_A_STATUS, status);
    if (fill_start == 0 && frames.frame_count > first_fill) fill_start = tx.symbol_count;
    if (status[7:6] != last_status[7:6] || status[2:0] != last_status[2:0])
      note($sformatf("symbol %0d (%0d into the fill): %s, last frame out %0d", tx.symbol_count,
                     (fill_start == 0) ? 0 : tx.symbol_count - fill_start, status_text(status),
                     scoreboard.last_match));
    if (status[7:6] == PCPM_FRM_FLYWHEEL && last_status[7:6] != PCPM_FRM_FLYWHEEL) flywheels++;
    if (status[2:0] != PCPM_ACQ_TRACK && left_track == 0) left_track = tx.symbol_count;
    if ((status[7:6] == PCPM_FRM_SEARCH || status[7:6] == PCPM_FRM_CHECK) && left_lock == 0)
      left_lock = tx.symbol_count;
    last_status = status;
  end
  host.write(PCPM_A_CNT_CTRL, 32'h1);
  host.read(PCPM_A_CNT_LOSS, losses);
  host.read(PCPM_A_IRQ_STATUS, irq_status);
  note($sformatf("symbol %0d: %0d FLYWHEEL entries, %0d losses of lock, %s", tx.symbol_count, flywheels, losses,
                 scoreboard.summary()));

  check(left_track == 0 && losses == 0 && !irq_status[PCPM_IRQ_LOST],
        $sformatf("acquisition left TRACK %0d symbols into the fill, %0d losses of lock, LOST %b",
                  (left_track == 0) ? 0 : left_track - fill_start, losses, irq_status[PCPM_IRQ_LOST]));
  check(left_lock == 0 && !irq_status[PCPM_IRQ_FRAME_LOSS],
        $sformatf("frame lock left %0d symbols into the fill (FRAME_LOSS %b)",
                  (left_lock == 0) ? 0 : left_lock - fill_start, irq_status[PCPM_IRQ_FRAME_LOSS]));
  check(scoreboard.last_match > last_fill && scoreboard.frames_skipped == skipped,
        $sformatf("frames of the stretch out up to frame %0d, the stretch ends with frame %0d, %0d frames skipped",
                  scoreboard.last_match, last_fill, scoreboard.frames_skipped - skipped));
endtask
