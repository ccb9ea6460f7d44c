// ============================================================================
// pcpm_test_defects.svh : input ratio, IN_DC writes and bad-input lock
// ============================================================================

// Host transfers while acq_watch runs are made just after one of its STATUS
// reads, which leaves 200 clocks of idle bus. Keep each burst well under it.
task automatic between_polls();
  @(posedge clk iff apb.psel === 1'b1);
  @(posedge clk iff apb.psel === 1'b0);
endtask

function automatic bit [2:0] state_by_name(string name);
  case (name)
    "pll":    return PCPM_ACQ_PLL;
    "verify": return PCPM_ACQ_VERIFY;
    "track":  return PCPM_ACQ_TRACK;
    default:  return PCPM_ACQ_IDLE;
  endcase
endfunction

// ============================================================================
// Input ratio
// ============================================================================
// Cold start at the rate plan given by +SPS, +CPS, +CIC and +HB_DECIM, with
// the channel plusargs of the trials. +RATE_REG, +FARROW_REG, +IN_DC_REG and
// +TIM_ACQ_REG to +PLL_TRK_REG (hex) are the register values that the
// interface specification gives for the ratio, read back after the start.
// Frame LOCK with TRACK must come within 6,000 symbols with frame-synced
// data, and every delivered frame must be frame-synced data. At 20 dB and
// above every byte must be right.
task automatic test_ratio();
  pcpm_link_t      link  = acq_link();
  longint unsigned limit = 6000;
  int unsigned     wanted = 4;
  bit              found;

  watchdog_cycles = cycle + longint'((limit + 4000) * link.clocks_per_symbol) + 200_000;
  acq_start(link, 0);

  between_polls();
  check_rate_plan();

  while (acq_frames_good < wanted && acq_symbol() < limit + 3000 &&
         !(acq_first_frame_lock == 0 && acq_symbol() > limit))
    @(posedge clk);
  found = acq_first_frame_lock > 0 && acq_first_frame_lock <= limit && acq_first_good > 0;
  $display("ratio: pair %0d sps %.1f track %0d frame_lock %0d good_frame %0d frames_good %0d frames_wrong %0d result %s",
           link.index_pair, link.samples_per_symbol, acq_first_track, acq_first_frame_lock, acq_first_good,
           acq_frames_good, acq_frames_wrong, found ? "framed" : "missed");
  check(found, $sformatf("frame-synced data within %0d symbols: TRACK at %0d, frame LOCK at %0d, good frame at %0d",
                         limit, acq_first_track, acq_first_frame_lock, acq_first_good));
  check(acq_frames_wrong == 0, $sformatf("%0d delivered frames not frame-synced data", acq_frames_wrong));
  check(scoreboard.framing_errors == 0, $sformatf("%0d framing errors", scoreboard.framing_errors));
  if (link.ebn0_db >= 20.0)
    check(scoreboard.frames_bad == 0 && scoreboard.byte_errors == 0,
          $sformatf("%0d bad frames, %0d byte errors", scoreboard.frames_bad, scoreboard.byte_errors));
endtask

// ============================================================================
// IN_DC writes during acquisition and lock
// ============================================================================
// Cold start with the channel plusargs of the trials (30 dB by default). At
// the first read of the state named by +DC_OFF_AT (pll, verify or track),
// IN_DC is written with DC removal off and the shift kept. +DC_ON_AT names
// the state, read at least +DC_ON_AFTER symbols after that write, at which
// DC removal is turned back on. The channel has no DC offset, so removal off
// leaves the link as it is. Frame LOCK with TRACK must come within 6,000
// symbols of the cold start and hold, with every byte right, for +HOLD
// symbols (2,000) after the last write, and a write in TRACK must not take
// the link out of TRACK or frame LOCK.
task automatic test_in_dc_write();
  pcpm_link_t      link = acq_link();
  string           off_name = "track";
  string           on_name  = "none";
  bit [2:0]        off_state;
  bit [2:0]        on_state;
  longint unsigned on_after = 0;
  longint unsigned hold = 2000;
  longint unsigned limit = 6000;
  bit [31:0]       dc_off;
  bit [31:0]       dc_on;
  bit [31:0]       value;
  longint unsigned off_symbol = 0;
  longint unsigned on_symbol = 0;
  longint unsigned last_write;
  longint unsigned end_symbol;
  int unsigned     frames_at_write;
  bit              left_track = 0;
  bit              left_lock  = 0;
  bit              watching   = 1;

  void'($value$plusargs("DC_OFF_AT=%s", off_name));
  void'($value$plusargs("DC_ON_AT=%s", on_name));
  void'($value$plusargs("DC_ON_AFTER=%d", on_after));
  void'($value$plusargs("HOLD=%d", hold));
  off_state = state_by_name(off_name);
  on_state  = state_by_name(on_name);
  check(off_state != PCPM_ACQ_IDLE, $sformatf("+DC_OFF_AT=%s names no state", off_name));
  watchdog_cycles = cycle + longint'((limit + on_after + hold + 3000) * link.clocks_per_symbol) + 200_000;
  acq_start(link, 0);
  dc_on  = {23'h0, 1'b1, 3'h0, 5'(dc_shift(link))};
  dc_off = {23'h0, 1'b0, 3'h0, 5'(dc_shift(link))};

  // Removal off
  while (acq_state != off_state && acq_symbol() < limit) @(posedge clk);
  if (acq_state != off_state) begin
    check(0, $sformatf("state %s never read within %0d symbols", off_name, limit));
    return;
  end
  between_polls();
  host.read(PCPM_A_DC_EST, value);
  host.write(PCPM_A_IN_DC, dc_off);
  off_symbol = acq_symbol();
  last_write = off_symbol;
  note($sformatf("symbol %0d: IN_DC 0x%08x written in state %0d, DC_EST before 0x%08x", off_symbol, dc_off,
                 acq_state, value));

  // TRACK watched from a write in TRACK, frame LOCK from its first read
  fork
    while (watching) begin
      @(posedge clk);
      if (off_state == PCPM_ACQ_TRACK || (acq_first_frame_lock > 0 && acq_symbol() > acq_first_frame_lock + 16))
        left_track |= acq_state != PCPM_ACQ_TRACK;
      if (acq_first_frame_lock > 0 && acq_symbol() > acq_first_frame_lock + 16)
        left_lock |= acq_frame_state != PCPM_FRM_LOCK;
    end
  join_none

  // Removal on again
  if (on_state != PCPM_ACQ_IDLE) begin
    while (acq_symbol() < off_symbol + on_after) @(posedge clk);
    while (acq_state != on_state && acq_symbol() < limit + on_after) @(posedge clk);
    if (acq_state != on_state) begin
      check(0, $sformatf("state %s never read after the write that turned DC removal off", on_name));
    end else begin
      between_polls();
      host.read(PCPM_A_DC_EST, value);
      host.write(PCPM_A_IN_DC, dc_on);
      on_symbol  = acq_symbol();
      last_write = on_symbol;
      note($sformatf("symbol %0d: IN_DC 0x%08x written in state %0d, DC_EST before 0x%08x", on_symbol, dc_on,
                     acq_state, value));
    end
  end

  // Lock held after the writes
  frames_at_write = acq_frames_good;
  while (acq_first_frame_lock == 0 && acq_symbol() < limit) @(posedge clk);
  end_symbol = ((acq_first_frame_lock > last_write) ? acq_first_frame_lock : last_write) + hold;
  while (acq_first_frame_lock > 0 && acq_symbol() < end_symbol) @(posedge clk);
  watching = 0;
  between_polls();
  host.read(PCPM_A_DC_EST, value);
  $display("in_dc: off at %0d, on at %0d, track %0d, frame_lock %0d, frames_good %0d (%0d after the writes), frames_wrong %0d, left TRACK %b, left LOCK %b, DC_EST 0x%08x",
           off_symbol, on_symbol, acq_first_track, acq_first_frame_lock, acq_frames_good,
           acq_frames_good - frames_at_write, acq_frames_wrong, left_track, left_lock, value);
  check(acq_first_frame_lock > 0 && acq_first_frame_lock <= limit,
        $sformatf("frame LOCK with TRACK within %0d symbols of the cold start, seen at %0d", limit,
                  acq_first_frame_lock));
  check(!left_track && !left_lock,
        $sformatf("TRACK held from the write in TRACK or frame LOCK, and frame LOCK held, to symbol %0d: left TRACK %b, left LOCK %b",
                  end_symbol, left_track, left_lock));
  check(acq_frames_good - frames_at_write >= 3,
        $sformatf("%0d good frames after the writes", acq_frames_good - frames_at_write));
  check(scoreboard.frames_bad == 0 && scoreboard.byte_errors == 0 && scoreboard.framing_errors == 0,
        $sformatf("%0d bad frames, %0d byte errors, %0d framing errors", scoreboard.frames_bad,
                  scoreboard.byte_errors, scoreboard.framing_errors));
endtask

// ============================================================================
// Bad input on a good lock
// ============================================================================
// Cold start at the top rate (20 clocks and 5 samples per symbol) on the
// pair given by +PAIR at +EBN0, offset 1% of Rs and +100 ppm, with symbol
// timing, carrier phase, index phase and payload start drawn from the seed.
// The bad-input channel: a gain that puts 10% of samples at the rail, a DC
// offset of (+800, -800) LSB added before that gain, and bursts of 50
// samples at ten times the signal amplitude every 5,000 symbols from symbol
// 2,500, on a generator of their own so that the noise is that of the clean
// run of the seed. +BADIN=clip, dc or bursts keeps one of the three, and
// +CLEAN drops them all. The run lasts +SYMBOLS (12,000).
// TRACK must be reached, and no loss of lock may follow it.
task automatic test_badin_filed();
  pcpm_link_t      link = default_link();
  int unsigned     pair = 0;
  longint unsigned symbols = 12_000;
  real             step;
  string           which = "all";
  longint unsigned base;
  longint unsigned now;
  longint unsigned first_track = 0;
  longint unsigned first_lock = 0;
  longint unsigned burst;
  bit [31:0]       status;
  bit [31:0]       last_status = 32'hFFFF_FFFF;
  bit [31:0]       irq_status;
  bit [31:0]       cnt_loss;
  int unsigned     losses = 0;
  int unsigned     track_exits = 0;
  int unsigned     polls = 0;
  bit              irq_was = 0;
  bit              rose;

  link.clocks_per_symbol = 20.0;
  void'($value$plusargs("PAIR=%d", pair));
  void'($value$plusargs("SYMBOLS=%d", symbols));
  link.index_pair = 2'(pair);
  link = link_overrides(link);
  watchdog_cycles = cycle + longint'((symbols + 200) * link.clocks_per_symbol) + 100_000;

  // Channel
  setup_link(link);
  seed_trial_start();
  step = (1.0 + link.clock_ppm * 1.0e-6) / link.samples_per_symbol;
  void'($value$plusargs("BADIN=%s", which));
  if ($test$plusargs("CLEAN")) which = "none";
  if (which == "all" || which == "clip") channel.clip_fraction = 0.10;
  if (which == "all" || which == "dc") begin
    channel.dc_i = 800.0 / 32768.0;
    channel.dc_q = -800.0 / 32768.0;
  end
  if (which == "all" || which == "bursts") begin
    channel.impulse_start  = longint'(2500.0 / step + 0.5);
    channel.impulse_period = longint'(5000.0 / step + 0.5);
    channel.impulse_length = 50;
    channel.impulse_db     = 20.0;
    channel.impulse_rng    = new(seed + 1000);
  end
  note($sformatf("badin: pair %0d, Eb/N0 %.2f dB, offset %.3f of Rs, %.0f ppm, impairments %s", link.index_pair,
                 link.ebn0_db, link.freq_offset, link.clock_ppm, which));
  note($sformatf("badin: clip %.2f, DC %.0f %.0f LSB, bursts from sample %0d every %0d", channel.clip_fraction,
                 channel.dc_i * 32768.0, channel.dc_q * 32768.0, channel.impulse_start, channel.impulse_period));

  // Cold start
  apply_reset();
  @(posedge clk);
  program_link(link);
`ifndef PCPM_GATE
  if ($test$plusargs("TRACE_ACQ")) start_acq_trace(link);
`endif
  host.write(PCPM_A_IRQ_ENABLE, 32'h1 << PCPM_IRQ_LOST);
  host.write(PCPM_A_CTRL, 32'h0000_0001);
  base = tx.symbol_count;
  source.enabled = 1;

  // Every change of STATUS is logged. A loss raises irq, and STATUS is read
  // at once, because LOST can be left again before the next poll. Each rise
  // of irq is one loss, since it falls only a clock after the clear.
  while (tx.symbol_count - base < symbols) begin
    @(posedge clk);
    now = tx.symbol_count - base;
    rose    = irq === 1'b1 && !irq_was;
    irq_was = irq === 1'b1;
    if (rose) begin
      host.read(PCPM_A_STATUS, status);
      host.read(PCPM_A_IRQ_STATUS, irq_status);
      host.write(PCPM_A_IRQ_STATUS, 32'h1 << PCPM_IRQ_LOST);
      losses++;
      burst = 0;
      if (channel.impulse_period > 0 && channel.sample_count > channel.impulse_start)
        burst = 2500 + 5000 * ((channel.sample_count - channel.impulse_start) / channel.impulse_period);
      if (burst > 0)
        note($sformatf("badin: LOST at symbol %0d, %0d symbols after the burst at %0d, STATUS 0x%08x (%s)", now,
                       now - burst, burst, status, status_text(status)));
      else
        note($sformatf("badin: LOST at symbol %0d, no burst before it, STATUS 0x%08x (%s)", now, status,
                       status_text(status)));
      last_status = status;
      continue;
    end
    if (++polls % 200 != 0) continue;
    host.read(PCPM_A_STATUS, status);
    if (status[2:0] == PCPM_ACQ_TRACK && first_track == 0) first_track = now;
    if (status[7:6] == PCPM_FRM_LOCK && first_lock == 0) first_lock = now;
    if (first_track > 0 && last_status[2:0] == PCPM_ACQ_TRACK && status[2:0] != PCPM_ACQ_TRACK) track_exits++;
    if (status[8:0] != last_status[8:0])
      note($sformatf("badin: symbol %0d: STATUS 0x%08x (%s), %s", now, status, status_text(status),
                     scoreboard.summary()));
    last_status = status;
  end

  // Verdict
  host.write(PCPM_A_CNT_CTRL, 32'h1);
  host.read(PCPM_A_CNT_LOSS, cnt_loss);
  note(scoreboard.summary());
  $display("badin: pair %0d ebn0 %.2f track %0d frame_lock %0d losses %0d cnt_loss %0d track_exits %0d clipped %0d of %0d bursts %0d",
           link.index_pair, link.ebn0_db, first_track, first_lock, losses, cnt_loss, track_exits,
           channel.clipped_count, channel.sample_count, channel.impulse_count / 50);
  check(first_track > 0, $sformatf("no TRACK within %0d symbols", symbols));
  check(losses == 0, $sformatf("%0d losses of lock after TRACK at symbol %0d", losses, first_track));
  check(cnt_loss == losses, $sformatf("CNT_LOSS %0d, %0d losses signalled on irq", cnt_loss, losses));
endtask
