// ============================================================================
// pcpm_test_qm.svh : PN tester and Eb/N0 estimate through the chain
// ============================================================================

pcpm_pn_source pn;

// Taps of the standard polynomials x^n + x^m + 1, bit i for stage i+1
function automatic bit [30:0] pn_taps_of(int unsigned length);
  case (length)
    7:       return 31'h0000_0060;
    9:       return 31'h0000_0110;
    11:      return 31'h0000_0500;
    15:      return 31'h0000_6000;
    23:      return 31'h0042_0000;
    31:      return 31'h4800_0000;
    default: return 31'h0;
  endcase
endfunction

function automatic bit [31:0] pn_cfg_word(int unsigned length, bit invert, bit enable = 1,
                                          int unsigned sync_count = 32);
  return (32'(sync_count) << PCPM_PN_ACQ_LSB) | (32'(enable) << PCPM_PN_ENABLE) |
         (32'(invert) << PCPM_PN_INVERT) | 32'(length);
endfunction

function automatic pcpm_link_t qm_link();
  pcpm_link_t link = default_link();
  int unsigned pair = 0;
  void'($value$plusargs("PAIR=%d", pair));
  link.index_pair        = 2'(pair);
  link.clocks_per_symbol = 20.0;
  return link_overrides(link);
endfunction

// ============================================================================
// Link with a PN bit stream
// ============================================================================
// The PN source replaces the frame generator, so the transmitter sends the
// PN sequence alone. With framed set, the frame synchronizer is given the
// first 32 bits of the sequence as its pattern, and a frame length that
// is a multiple of the period, so every frame carries the same bits.
task automatic start_pn_link(pcpm_link_t link, int unsigned length, bit invert, int unsigned frame_len = 0);
  bit pn_bits[];

  pn        = new(length, pn_taps_of(length));
  pn.invert = invert;
  tx.bits   = pn;
  sink.scoreboard = null;
  if (frame_len > 0) begin
    pn.peek(32, pn_bits);
    frames.sync_pattern = '0;
    foreach (pn_bits[n]) frames.sync_pattern[31-n] = pn_bits[n] ^ invert;
    link.frame_len = frame_len;
  end

  note($sformatf("link: pair %0d, Eb/N0 %.2f dB, offset %.3f of symbol rate, %.0f ppm, PN%0d taps 0x%08x%s",
                 link.index_pair, link.ebn0_db, link.freq_offset, link.clock_ppm, length,
                 pn_taps_of(length), invert ? ", inverted" : ""));
  setup_link(link);
  apply_reset();
  @(posedge clk);
  program_link(link);
  host.write(PCPM_A_PN_TAPS,    {1'b0, pn_taps_of(length)});
  host.write(PCPM_A_PN_CFG,     pn_cfg_word(length, invert));
  host.write(PCPM_A_IRQ_ENABLE, (32'h1 << PCPM_IRQ_PN_SYNC) | (32'h1 << PCPM_IRQ_PN_LOSS));
  host.write(PCPM_A_CTRL,       32'h0000_0001);
  source.enabled = 1;
endtask

// Poll STATUS until the PN tester is in sync, symbols counted from the call
task automatic wait_pn_sync(longint unsigned budget_symbols, output bit synced);
  bit [31:0]       status;
  longint unsigned start = tx.symbol_count;
  synced = 0;
  while (!synced && tx.symbol_count < start + budget_symbols) begin
    repeat (500) @(posedge clk);
    host.read(PCPM_A_STATUS, status);
    synced = status[PCPM_ST_PN_SYNC];
  end
  note($sformatf("symbol %0d: %s, PN sync %b", tx.symbol_count, status_text(status), synced));
endtask

task automatic wait_symbols(longint unsigned symbols);
  longint unsigned start = tx.symbol_count;
  while (tx.symbol_count < start + symbols) @(posedge clk);
endtask

// Read the live bit count and take the snapshot, then the snapshot words
task automatic read_pn(output longint unsigned bits, output longint unsigned errors,
                       output bit [31:0] losses);
  bit [31:0] low;
  bit [31:0] high;
  bit [31:0] error_low;
  bit [31:0] error_high;
  host.read(PCPM_A_PN_BITS_LO, low);
  host.read(PCPM_A_PN_BITS_HI, high);
  host.read(PCPM_A_PN_ERRS_LO, error_low);
  host.read(PCPM_A_PN_ERRS_HI, error_high);
  host.read(PCPM_A_PN_SYNC_LOSS, losses);
  check(high[31:16] == 0 && error_high[31:16] == 0,
        $sformatf("PN high words use 16 bits: 0x%08x 0x%08x", high, error_high));
  bits   = {high[15:0], low};
  errors = {error_high[15:0], error_low};
endtask

// Clear the counters, run, and read them back. The bits counted must match
// the symbols sent in between, two bits a symbol.
task automatic count_pn(longint unsigned symbols, output longint unsigned bits,
                        output longint unsigned errors, output bit [31:0] losses);
  longint unsigned start;
  longint unsigned expected;
  host.write(PCPM_A_PN_CTRL, 32'h1 << PCPM_PN_CLEAR);
  start = tx.symbol_count;
  wait_symbols(symbols);
  expected = 2 * (tx.symbol_count - start);
  read_pn(bits, errors, losses);
  check(bits + 64 >= expected && bits <= expected + 64,
        $sformatf("PN bits counted %0d over %0d symbols, %0d expected", bits, tx.symbol_count - start, expected));
  note($sformatf("PN count: %0d bits, %0d errors, %0d losses over %0d symbols",
                 bits, errors, losses, tx.symbol_count - start));
endtask

// ============================================================================
// Error-free PN at high Eb/N0
// ============================================================================
// +PN picks the length (9, 15, 23 or 31) and +SYMBOLS the symbols counted.
task automatic test_qm_pn();
  pcpm_link_t      link = qm_link();
  int unsigned     length = 15;
  longint unsigned symbols = 20_000;
  longint unsigned bits;
  longint unsigned errors;
  bit [31:0]       losses;
  bit [31:0]       data;
  bit              synced;

  void'($value$plusargs("PN=%d", length));
  void'($value$plusargs("SYMBOLS=%d", symbols));
  check(pn_taps_of(length) != 0, $sformatf("PN%0d has a polynomial in the testbench", length));
  watchdog_cycles = longint'((10_000 + 2 * symbols) * link.clocks_per_symbol);
  start_pn_link(link, length, 0);

  // Sync on a cold start, then again from RESYNC once the link has settled,
  // because a sync taken during acquisition may be lost there
  wait_pn_sync(8000, synced);
  check(synced, "PN tester in sync within 8,000 symbols of a cold start");
  wait_symbols(500);
  host.write(PCPM_A_IRQ_STATUS, 32'hFFF);
  host.write(PCPM_A_PN_CTRL, 32'h1 << PCPM_PN_RESYNC);
  @(posedge clk);
  check(irq === 1'b0, "irq low after the W1C clear");
  wait_pn_sync(2000, synced);
  check(synced, "PN tester in sync after RESYNC");
  host.read_check(PCPM_A_PN_STATUS, 32'h1, 32'hFFFF_FFFF, "PN_STATUS");
  host.read_check(PCPM_A_IRQ_STATUS, 32'h1 << PCPM_IRQ_PN_SYNC, 32'h3 << PCPM_IRQ_PN_SYNC, "PN_SYNC without PN_LOSS");
  @(posedge clk);
  check(irq === 1'b1, "irq high with PN_SYNC enabled");

  // Error-free count
  count_pn(symbols, bits, errors, losses);
  check(bits > 0 && errors == 0 && losses == 0,
        $sformatf("PN%0d at %.1f dB: %0d bits, %0d errors, %0d losses", length, link.ebn0_db, bits, errors, losses));
  host.read(PCPM_A_STATUS, data);
  check(data[PCPM_ST_PN_SYNC] && data[2:0] == PCPM_ACQ_TRACK, $sformatf("at the end: %s, PN sync %b",
                                                                      status_text(data), data[PCPM_ST_PN_SYNC]));
  check(scoreboard.bytes_received == 0, "no frame on an unframed PN stream");
endtask

// ============================================================================
// Inverted data, reconfiguration and RESYNC
// ============================================================================
task automatic test_qm_pn_invert();
  pcpm_link_t      link = qm_link();
  longint unsigned bits;
  longint unsigned errors;
  longint unsigned held_bits;
  longint unsigned held_errors;
  bit [31:0]       losses;
  bit [31:0]       data;
  bit              synced;

  watchdog_cycles = longint'(40_000 * link.clocks_per_symbol);
  start_pn_link(link, 15, 1);

  // Inverted stream, INVERT set
  wait_pn_sync(8000, synced);
  check(synced, "inverted PN15 with INVERT set: in sync");
  wait_symbols(500);
  count_pn(5000, bits, errors, losses);
  check(bits > 0 && errors == 0 && losses == 0,
        $sformatf("inverted PN15: %0d bits, %0d errors, %0d losses", bits, errors, losses));

  // INVERT cleared: back to search, no loss counted, and no sync on the
  // inverted stream, so nothing more is counted
  host.write(PCPM_A_IRQ_STATUS, 32'hFFF);
  host.write(PCPM_A_PN_CFG, pn_cfg_word(15, 0));
  repeat (2) @(posedge clk);
  host.read(PCPM_A_STATUS, data);
  check(!data[PCPM_ST_PN_SYNC], "PN_CFG write returns the tester to search");
  read_pn(held_bits, held_errors, losses);
  wait_symbols(4000);
  read_pn(bits, errors, losses);
  host.read(PCPM_A_STATUS, data);
  check(!data[PCPM_ST_PN_SYNC], "inverted stream with INVERT clear: no sync");
  check(bits == held_bits && errors == held_errors,
        $sformatf("no bit counted in search: %0d then %0d bits, %0d then %0d errors",
                  held_bits, bits, held_errors, errors));
  check(losses == 0, $sformatf("%0d losses counted for a PN_CFG write", losses));
  host.read_check(PCPM_A_IRQ_STATUS, 32'h0, 32'h3 << PCPM_IRQ_PN_SYNC, "no PN interrupt in search");

  // INVERT set again, then RESYNC
  host.write(PCPM_A_PN_CFG, pn_cfg_word(15, 1));
  wait_pn_sync(2000, synced);
  check(synced, "in sync again with INVERT set");
  host.write(PCPM_A_IRQ_STATUS, 32'hFFF);
  host.write(PCPM_A_PN_CTRL, 32'h1 << PCPM_PN_RESYNC);
  host.read(PCPM_A_PN_STATUS, data);
  check(data[0] == 1'b1, "PN_STATUS in cycle A+1 of RESYNC, before its pulse acts");
  host.read(PCPM_A_PN_STATUS, data);
  check(data[0] == 1'b0, "RESYNC returns the tester to search at the end of cycle A+1");
  wait_pn_sync(2000, synced);
  check(synced, "in sync after RESYNC");
  host.read_check(PCPM_A_IRQ_STATUS, 32'h1 << PCPM_IRQ_PN_SYNC, 32'h3 << PCPM_IRQ_PN_SYNC,
                  "PN_SYNC and no PN_LOSS after RESYNC");
  count_pn(3000, bits, errors, losses);
  check(errors == 0 && losses == 0, $sformatf("after RESYNC: %0d errors, %0d losses", errors, losses));

  // ENABLE cleared: search, counters held
  host.write(PCPM_A_PN_CFG, pn_cfg_word(15, 1, 0));
  read_pn(held_bits, held_errors, losses);
  wait_symbols(1000);
  read_pn(bits, errors, losses);
  host.read(PCPM_A_STATUS, data);
  check(!data[PCPM_ST_PN_SYNC] && bits == held_bits,
        $sformatf("ENABLE clear: sync %b, bits %0d then %0d", data[PCPM_ST_PN_SYNC], held_bits, bits));

  // Soft reset clears the counters and snapshots, the configuration stays
  host.write(PCPM_A_PN_CFG, pn_cfg_word(15, 1));
  wait_pn_sync(2000, synced);
  wait_symbols(200);
  host.write(PCPM_A_CTRL, 32'h0000_0003);
  repeat (2) @(posedge clk);
  host.read_check(PCPM_A_PN_ERRS_LO, 32'h0, 32'hFFFF_FFFF, "PN error snapshot cleared by the soft reset");
  host.read_check(PCPM_A_PN_STATUS, 32'h0, 32'hFFFF_FFFF, "PN_STATUS in the soft reset");
  read_pn(bits, errors, losses);
  check(bits == 0 && errors == 0 && losses == 0,
        $sformatf("PN counters in the soft reset: %0d bits, %0d errors, %0d losses", bits, errors, losses));
  host.read_check(PCPM_A_PN_CFG, pn_cfg_word(15, 1), 32'hFFFF_FFFF, "PN_CFG kept through the soft reset");
  host.read_check(PCPM_A_PN_TAPS, 32'h6000, 32'hFFFF_FFFF, "PN_TAPS kept through the soft reset");
  host.write(PCPM_A_CTRL, 32'h0000_0001);
  wait_pn_sync(8000, synced);
  check(synced, "in sync again after the soft reset");
endtask

// ============================================================================
// Slip and dropout
// ============================================================================
// One bit taken out of the stream shifts it against the free-running
// generator, so half the bits fail and the window threshold is passed. The
// demodulator keeps lock, so exactly one loss is counted. A 500-symbol
// dropout then costs the demodulator its lock, and the tester must resync
// once the link is back.
task automatic test_qm_pn_loss();
  pcpm_link_t      link = qm_link();
  pcpm_fade_t      fade;
  longint unsigned start;
  longint unsigned bits;
  longint unsigned errors;
  bit [31:0]       losses;
  bit [31:0]       data;
  bit              synced;

  watchdog_cycles = longint'(40_000 * link.clocks_per_symbol);
  start_pn_link(link, 15, 0);
  wait_pn_sync(8000, synced);
  check(synced, "PN15 in sync");
  wait_symbols(500);

  // Slip
  host.write(PCPM_A_PN_CTRL, 32'h1 << PCPM_PN_CLEAR);
  host.write(PCPM_A_IRQ_STATUS, 32'hFFF);
  pn.skip = 1;
  wait_symbols(3000);
  read_pn(bits, errors, losses);
  host.read(PCPM_A_STATUS, data);
  note($sformatf("after the slip: %0d bits, %0d errors, %0d losses, %s", bits, errors, losses, status_text(data)));
  check(losses == 1, $sformatf("one sync loss after a slip, %0d counted", losses));
  check(errors > 64, $sformatf("%0d errors counted before the loss", errors));
  check(data[PCPM_ST_PN_SYNC], "in sync again after the slip");
  check(data[2:0] == PCPM_ACQ_TRACK, "demodulator still in TRACK after a slip of the data");
  host.read_check(PCPM_A_IRQ_STATUS, 32'h3 << PCPM_IRQ_PN_SYNC, 32'h3 << PCPM_IRQ_PN_SYNC,
                  "PN_LOSS and PN_SYNC after the slip");
  count_pn(2000, bits, errors, losses);
  check(errors == 0 && losses == 0, $sformatf("after the resync: %0d errors, %0d losses", errors, losses));

  // Dropout
  host.write(PCPM_A_PN_CTRL, 32'h1 << PCPM_PN_CLEAR);
  host.write(PCPM_A_IRQ_STATUS, 32'hFFF);
  fade.start   = channel.sample_count + 100;
  fade.length  = longint'(500 * link.samples_per_symbol);
  fade.gain_db = -300.0;
  channel.fades.push_back(fade);
  while (channel.sample_count < fade.start + fade.length) @(posedge clk);

  // The window that holds most of the dropout may end after it, so the
  // loss and the resync are awaited together
  synced = 0;
  start = tx.symbol_count;
  while (!synced && tx.symbol_count < start + 6000) begin
    repeat (500) @(posedge clk);
    host.read(PCPM_A_IRQ_STATUS, data);
    synced = data[PCPM_IRQ_PN_LOSS] && data[PCPM_IRQ_PN_SYNC];
  end
  host.read(PCPM_A_STATUS, data);
  check(synced && data[PCPM_ST_PN_SYNC], $sformatf("PN_LOSS, then PN_SYNC again, within 6,000 symbols of the dropout's end: %s",
                                                   status_text(data)));
  read_pn(bits, errors, losses);
  note($sformatf("from the dropout: %0d bits, %0d errors, %0d losses, %s", bits, errors, losses, status_text(data)));
  check(losses >= 1, $sformatf("%0d sync losses after a 500-symbol dropout", losses));
  wait_symbols(500);
  count_pn(2000, bits, errors, losses);
  check(errors == 0 && losses == 0, $sformatf("after the dropout: %0d errors, %0d losses", errors, losses));
endtask

// ============================================================================
// PN errors against the testbench's own count
// ============================================================================
// PN9 is sent in frames of 4,088 bits (eight periods), so the whole decided
// stream reaches the output and every frame should equal the same known
// bits. The testbench marks every output bit that differs. Snapshots are
// taken often, each with the number of output bits seen in its setup cycle.
// The tester's bit of a snapshot lies within the packer and FIFO delay of
// that output position, so two snapshots whose neighbourhoods hold no
// output error bound a span whose error count must be the same for both.
typedef struct {
  longint unsigned bits;
  longint unsigned errors;
  bit [31:0]       losses;
  longint unsigned out_bits;
} pcpm_pn_snap_t;

localparam int PN_GUARD_BEFORE = 64;
localparam int PN_GUARD_AFTER  = 320;

task automatic test_qm_pn_ber();
  pcpm_link_t      link = qm_link();
  int unsigned     frame_len = 4088;
  longint unsigned wanted = 100_000;
  bit              pn_bits[];
  bit              out_error[$];
  int unsigned     out_frames;
  int unsigned     short_frames;
  int unsigned     framing;
  int unsigned     byte_in_frame;
  bit              in_frame;
  bit              recording;
  pcpm_pn_snap_t   snaps[$];
  pcpm_pn_snap_t   snap;
  longint unsigned cumulative[];
  longint unsigned start_bits;
  bit [31:0]       data;
  bit              synced;
  bit              locked;
  int              first;
  int              last;
  longint unsigned tester_errors;
  longint unsigned own_errors;
  longint signed   spread_low;
  longint signed   spread_high;

  void'($value$plusargs("BITS=%d", wanted));
  watchdog_cycles = longint'((12_000 + wanted) * link.clocks_per_symbol);
  start_pn_link(link, 9, 0, frame_len);
  pn.peek(frame_len, pn_bits);
  host.write(PCPM_A_IRQ_ENABLE, 32'h0);

  // Output bits against the frame content
  fork
    forever begin
      @(posedge clk);
      if (m_axis.tvalid === 1'b1 && m_axis.tready === 1'b1) begin
        if (m_axis.tuser) begin
          if (in_frame) framing++;
          in_frame      = 1;
          byte_in_frame = 0;
        end
        if (in_frame && recording)
          for (int i = 0; i < 8; i++)
            out_error.push_back(m_axis.tdata[7-i] != pn_bits[(8 * byte_in_frame + i) % frame_len]);
        byte_in_frame++;
        if (m_axis.tlast) begin
          if (recording) begin
            out_frames++;
            if (byte_in_frame != frame_len / 8) short_frames++;
          end
          in_frame = 0;
        end
      end
    end
  join_none

  // Frame lock and PN sync, then 3,000 symbols to settle
  locked = 0;
  while (!locked && tx.symbol_count < 10_000) begin
    repeat (2000) @(posedge clk);
    host.read(PCPM_A_STATUS, data);
    locked = data[7:6] == PCPM_FRM_LOCK && data[PCPM_ST_PN_SYNC];
  end
  note($sformatf("symbol %0d: %s, PN sync %b", tx.symbol_count, status_text(data), data[PCPM_ST_PN_SYNC]));
  check(locked, "frame LOCK and PN sync");
  if (!locked) return;
  wait_symbols(3000);
  host.write(PCPM_A_IRQ_STATUS, 32'hFFF);
  host.write(PCPM_A_CNT_CTRL, 32'h3);

  // Recording starts at a frame start
  while (!(m_axis.tvalid === 1'b1 && m_axis.tready === 1'b1 && m_axis.tuser === 1'b1)) @(posedge clk);
  recording = 1;
  repeat (20) @(posedge clk);

  // Snapshots every 1,500 clocks
  start_bits = 0;
  do begin
    repeat (1500) @(posedge clk);
    snap.out_bits = out_error.size();
    read_pn(snap.bits, snap.errors, snap.losses);
    snaps.push_back(snap);
    if (snaps.size() == 1) start_bits = snap.bits;
  end while (snap.bits - start_bits < wanted);
  while (out_error.size() < snap.out_bits + PN_GUARD_AFTER + 64) @(posedge clk);
  recording = 0;
  note($sformatf("%0d frames and %0d bits recorded", out_frames, out_error.size()));

  host.read(PCPM_A_IRQ_STATUS, data);
  check(!data[PCPM_IRQ_FRAME_LOSS] && !data[PCPM_IRQ_LOST] && !data[PCPM_IRQ_PN_LOSS],
        $sformatf("no frame loss, loss of lock or PN loss while counting (IRQ_STATUS 0x%03x)", data[11:0]));
  host.write(PCPM_A_CNT_CTRL, 32'h1);
  host.read(PCPM_A_CNT_TRUNC, data);
  check(data == 0, $sformatf("%0d frames truncated while counting", data));
  check(short_frames == 0 && framing == 0,
        $sformatf("%0d of %0d frames short, %0d framing errors", short_frames, out_frames, framing));

  // Error count at every output position
  cumulative = new[out_error.size() + 1];
  cumulative[0] = 0;
  foreach (out_error[n]) cumulative[n+1] = cumulative[n] + out_error[n];

  // First and last snapshot with clean neighbourhoods
  first = -1;
  last  = -1;
  spread_low  = 64'sh7FFF_FFFF_FFFF_FFFF;
  spread_high = -64'sh7FFF_FFFF_FFFF_FFFF;
  foreach (snaps[k]) begin
    longint signed low  = longint'(snaps[k].out_bits) - PN_GUARD_BEFORE;
    longint signed high = longint'(snaps[k].out_bits) + PN_GUARD_AFTER;
    longint signed lag  = longint'(snaps[k].bits) - longint'(snaps[k].out_bits);
    if (lag < spread_low) spread_low = lag;
    if (lag > spread_high) spread_high = lag;
    if (low < 0 || high > out_error.size()) continue;
    if (cumulative[high] != cumulative[low]) continue;
    if (first < 0) first = k;
    last = k;
  end
  note($sformatf("%0d snapshots, tester bits minus output bits from %0d to %0d",
                 snaps.size(), spread_low, spread_high));
  check(spread_high - spread_low <= 64,
        $sformatf("tester and output counts drift apart by %0d bits", spread_high - spread_low));
  check(first >= 0 && last > first && snaps[last].bits - snaps[first].bits >= wanted / 2,
        $sformatf("two clean snapshots at least %0d bits apart", wanted / 2));

  if (first >= 0 && last > first) begin
    tester_errors = snaps[last].errors - snaps[first].errors;
    own_errors    = cumulative[snaps[last].out_bits] - cumulative[snaps[first].out_bits];
    check(snaps[last].losses == snaps[first].losses, "no PN loss between the two snapshots");
    check(tester_errors == own_errors,
          $sformatf("PN errors: tester %0d, testbench %0d over %0d tester bits and %0d output bits",
                    tester_errors, own_errors, snaps[last].bits - snaps[first].bits,
                    snaps[last].out_bits - snaps[first].out_bits));
    $display("pn_ber: pair %0d ebn0 %.2f bits %0d tester_errors %0d testbench_errors %0d ber %.3e",
             link.index_pair, link.ebn0_db, snaps[last].bits - snaps[first].bits, tester_errors,
             own_errors, real'(own_errors) / real'(snaps[last].out_bits - snaps[first].out_bits));
  end
endtask

// ============================================================================
// Eb/N0 estimate
// ============================================================================
// Acquisition runs at +ACQ_EBN0 (15 dB by default, or the point if higher),
// then the channel steps to the point. The window running at the step is
// discarded, and the next +WINDOWS estimates are read and compared with the
// channel's own Eb/N0. +QM_K sets the window, +AMPLITUDE the input level,
// and +RULES adds the VALID rules of a restart and a soft reset.
function automatic real ebn0_value(bit [31:0] word);
  return real'($signed(word[15:0])) / 256.0;
endfunction

// Symbols from the call to the next EBN0 event, which must be valid
task automatic wait_ebn0_event(int unsigned low, int unsigned high, string after);
  bit [31:0]       data;
  longint unsigned start = tx.symbol_count;
  bit              seen = 0;
  host.write(PCPM_A_IRQ_STATUS, 32'h1 << PCPM_IRQ_EBN0);
  while (!seen && tx.symbol_count < start + 2 * high) begin
    repeat (100) @(posedge clk);
    host.read(PCPM_A_IRQ_STATUS, data);
    seen = data[PCPM_IRQ_EBN0];
  end
  note($sformatf("EBN0 event %0d symbols after %s", tx.symbol_count - start, after));
  check(seen && tx.symbol_count >= start + low && tx.symbol_count <= start + high,
        $sformatf("next estimate %0d symbols after %s, %0d to %0d expected", tx.symbol_count - start, after, low, high));
  host.read(PCPM_A_QM_EBN0, data);
  check(data[31], $sformatf("estimate after %s valid: 0x%08x", after, data));
endtask

// One-window bounds, 2^10 symbols and more, and 2^8 or 2^9 symbols
localparam real EBN0_LIMIT_DB = 1.0;
localparam real EBN0_SHORT_LIMIT_DB = 2.5;

task automatic test_qm_ebn0();
  pcpm_link_t      link = qm_link();
  real             acquire_db = 15.0;
  real             amplitude = 0.25;
  real             estimate;
  real             error;
  real             worst = 0.0;
  real             total = 0.0;
  int unsigned     windows = 3;
  int unsigned     window_log2 = 12;
  int unsigned     events = 0;
  int unsigned     read_count = 0;
  bit              rules = 0;
  bit              locked = 0;
  bit [31:0]       status;
  bit [31:0]       data;
  bit [31:0]       last_word;
  longint unsigned start;
  longint unsigned budget;
  real             budget_clocks;
  real             target_db;
  real             limit_db;

  void'($value$plusargs("ACQ_EBN0=%f", acquire_db));
  void'($value$plusargs("WINDOWS=%d", windows));
  void'($value$plusargs("QM_K=%d", window_log2));
  void'($value$plusargs("AMPLITUDE=%f", amplitude));
  rules = $test$plusargs("RULES");
  limit_db = (window_log2 >= 10) ? EBN0_LIMIT_DB : EBN0_SHORT_LIMIT_DB;
  target_db = link.ebn0_db;
  if (acquire_db < target_db) acquire_db = target_db;
  budget_clocks = real'(8000 + (windows + 2) * (longint'(1) << window_log2)) * link.clocks_per_symbol;
  budget = longint'(budget_clocks);
  watchdog_cycles = budget + 200_000;

  // Cold start at the acquisition level
  link.ebn0_db = acquire_db;
  setup_link(link);
  tx.amplitude = amplitude;
  note($sformatf("link: pair %0d, offset %.3f of symbol rate, %.0f ppm, amplitude %.4f, acquisition at %.2f dB",
                 link.index_pair, link.freq_offset, link.clock_ppm, amplitude, acquire_db));
  apply_reset();
  @(posedge clk);
  program_link(link);
  if ($test$plusargs("QM_K")) host.write(PCPM_A_QM_CFG, 32'(window_log2));
  host.write(PCPM_A_IRQ_ENABLE, 32'h1 << PCPM_IRQ_EBN0);
  host.write(PCPM_A_CTRL, 32'h0000_0001);
  source.enabled = 1;

  while (!locked && tx.symbol_count < 8000) begin
    repeat (1000) @(posedge clk);
    host.read(PCPM_A_STATUS, status);
    locked = status[2:0] == PCPM_ACQ_TRACK;
  end
  note($sformatf("symbol %0d: %s", tx.symbol_count, status_text(status)));
  check(locked, "TRACK within 8,000 symbols");

  // Step to the point, discard the window running across the step
  channel.ebn0_db = target_db;
  host.write(PCPM_A_IRQ_STATUS, 32'h1 << PCPM_IRQ_EBN0);
  start = cycle;
  while (locked && read_count < windows && cycle - start < budget) begin
    repeat (1000) @(posedge clk);
    host.read(PCPM_A_IRQ_STATUS, data);
    if (!data[PCPM_IRQ_EBN0]) continue;
    host.write(PCPM_A_IRQ_STATUS, 32'h1 << PCPM_IRQ_EBN0);
    host.read(PCPM_A_QM_EBN0, last_word);
    host.read(PCPM_A_STATUS, status);
    events++;
    if (events == 1) continue;
    check(last_word[31] && status[PCPM_ST_EBN0_VALID],
          $sformatf("QM_EBN0 0x%08x valid after an EBN0 event, STATUS.EBN0_VALID %b", last_word,
                    status[PCPM_ST_EBN0_VALID]));
    check(last_word[30:16] == 0, $sformatf("QM_EBN0 bits 30 to 16 zero: 0x%08x", last_word));
    locked = status[2:0] == PCPM_ACQ_TRACK;
    estimate = ebn0_value(last_word);
    error    = estimate - target_db;
    total   += error;
    if ((error < 0 ? -error : error) > (worst < 0 ? -worst : worst)) worst = error;
    read_count++;
    $display("ebn0: pair %0d truth %.2f estimate %.3f error %.3f window %0d", link.index_pair, target_db,
             estimate, error, read_count);
    check(error <= limit_db && error >= -limit_db,
          $sformatf("Eb/N0 estimate %.3f dB against %.2f dB, %.1f dB allowed", estimate, target_db,
                    limit_db));
  end
  check(locked, $sformatf("TRACK held at %.2f dB", target_db));
  check(read_count == windows, $sformatf("%0d of %0d estimates read", read_count, windows));
  @(posedge clk);
  check(irq === 1'b0, "irq low once EBN0 is cleared");
  $display("ebn0 point: pair %0d truth %.2f estimates %0d mean_error %.3f worst_error %.3f locked %0d",
           link.index_pair, target_db, read_count, read_count > 0 ? total / read_count : 0.0, worst, locked);

  if (rules && read_count > 0) begin
    // A QM_CFG write and a commit each cut the running window, so the next
    // estimate comes a whole window of 2^8 symbols after them
    host.write(PCPM_A_QM_CFG, 32'd8);
    wait_ebn0_event(248, 320, "a QM_CFG write");
    wait_symbols(100);
    host.write(PCPM_A_COMMIT, 32'h1);
    wait_ebn0_event(248, 320, "a commit");
    wait_symbols(100);
    host.write(PCPM_A_QM_CFG, 32'd8, 4'h0);
    wait_ebn0_event(100, 200, "a QM_CFG write with no strobe");

    // Leaving TRACK clears VALID and keeps the value
    host.read(PCPM_A_QM_EBN0, last_word);
    host.write(PCPM_A_CTRL, 32'h0000_0005);
    repeat (4) @(posedge clk);
    host.read(PCPM_A_QM_EBN0, data);
    host.read(PCPM_A_STATUS, status);
    check(!data[31] && !status[PCPM_ST_EBN0_VALID],
          $sformatf("VALID clear after leaving TRACK: QM_EBN0 0x%08x, %s", data, status_text(status)));
    check(data[15:0] == last_word[15:0],
          $sformatf("value after leaving TRACK 0x%04x, last estimate 0x%04x", data[15:0], last_word[15:0]));

    // Soft reset
    locked = 0;
    while (!locked && cycle - start < budget + 400_000) begin
      repeat (1000) @(posedge clk);
      host.read(PCPM_A_QM_EBN0, data);
      locked = data[31];
    end
    check(locked, "valid estimate again after the restart");
    host.write(PCPM_A_CTRL, 32'h0000_0003);
    repeat (2) @(posedge clk);
    host.read(PCPM_A_QM_EBN0, data);
    host.read(PCPM_A_STATUS, status);
    check(!data[31] && !status[PCPM_ST_EBN0_VALID] && status[PCPM_ST_SOFT_RST],
          $sformatf("VALID clear in the soft reset: QM_EBN0 0x%08x, %s", data, status_text(status)));
    host.write(PCPM_A_CTRL, 32'h0000_0001);
  end
endtask

// ============================================================================
// Loss threshold
// ============================================================================
// Errors are made by sending chosen bits inverted on an error-free link.
// CLEAR and RESYNC together start the bit count at the entry into sync, so
// windows begin at multiples of the window length in that count. The offset
// from sent bits to counted bits is read from the live count. A window with
// exactly the threshold of errors keeps sync, and one more loses it.
task automatic inject_pn_errors(longint signed lag, longint unsigned window_start, int unsigned count);
  for (int unsigned i = 0; i < count; i++)
    pn.flips[longint'(window_start) + 200 + 4 * i + lag] = 1'b1;
endtask

task automatic test_qm_pn_threshold();
  pcpm_link_t      link = qm_link();
  int unsigned     window = 1024;
  int unsigned     threshold = 10;
  longint unsigned bits;
  longint unsigned errors;
  longint unsigned first_window;
  longint signed   lag[2];
  bit [31:0]       losses;
  bit [31:0]       live;
  bit [31:0]       data;
  bit              synced;

  watchdog_cycles = longint'(30_000 * link.clocks_per_symbol);
  start_pn_link(link, 15, 0);
  wait_pn_sync(8000, synced);
  check(synced, "PN15 in sync");
  data = 0;
  while (data[2:0] != PCPM_ACQ_TRACK && tx.symbol_count < 8000) begin
    repeat (500) @(posedge clk);
    host.read(PCPM_A_STATUS, data);
  end
  check(data[2:0] == PCPM_ACQ_TRACK, "TRACK before the errors are sent");
  wait_symbols(500);

  host.write(PCPM_A_PN_LOSS, (32'(threshold) << 16) | 32'(window));
  host.write(PCPM_A_PN_CTRL, (32'h1 << PCPM_PN_CLEAR) | (32'h1 << PCPM_PN_RESYNC));
  wait_pn_sync(2000, synced);
  check(synced, "in sync after CLEAR and RESYNC");
  host.write(PCPM_A_IRQ_STATUS, 32'hFFF);

  // Offset from sent to counted bits, twice
  foreach (lag[k]) begin
    longint unsigned sent = pn.bits_sent;
    host.read(PCPM_A_PN_BITS_LO, live);
    lag[k] = longint'(sent) - longint'(live);
    wait_symbols(50);
  end
  note($sformatf("sent minus counted bits: %0d, %0d", lag[0], lag[1]));
  check(lag[1] - lag[0] <= 4 && lag[0] - lag[1] <= 4, "steady offset from sent to counted bits");

  // Threshold errors in one window, then one more in a later window
  first_window = (longint'(live) / window + 3) * window;
  inject_pn_errors(lag[1], first_window, threshold);
  inject_pn_errors(lag[1], first_window + 3 * window, threshold + 1);

  while (1) begin
    repeat (500) @(posedge clk);
    host.read(PCPM_A_PN_BITS_LO, live);
    if (live > first_window + window + 100) break;
  end
  read_pn(bits, errors, losses);
  note($sformatf("after %0d errors: %0d bits, %0d errors, %0d losses", threshold, bits, errors, losses));
  check(errors == threshold && losses == 0,
        $sformatf("%0d errors in one window of %0d bits with a threshold of %0d: %0d counted, %0d losses",
                  threshold, window, threshold, errors, losses));
  host.read(PCPM_A_STATUS, data);
  check(data[PCPM_ST_PN_SYNC], "sync kept at the threshold");

  while (1) begin
    repeat (500) @(posedge clk);
    host.read(PCPM_A_PN_BITS_LO, live);
    host.read(PCPM_A_IRQ_STATUS, data);
    if (live > first_window + 4 * window + 100 || data[PCPM_IRQ_PN_LOSS]) break;
  end
  repeat (1000) @(posedge clk);
  read_pn(bits, errors, losses);
  note($sformatf("after %0d more errors: %0d bits, %0d errors, %0d losses", threshold + 1, bits, errors, losses));
  check(errors == 2 * threshold + 1 && losses == 1,
        $sformatf("%0d errors in one window: %0d counted in all, %0d losses", threshold + 1, errors, losses));
  host.read_check(PCPM_A_IRQ_STATUS, 32'h1 << PCPM_IRQ_PN_LOSS, 32'h1 << PCPM_IRQ_PN_LOSS,
                  "PN_LOSS above the threshold");
  wait_pn_sync(2000, synced);
  check(synced, "in sync again after the loss");
endtask

// ============================================================================
// RESYNC in TRACK at short sync counts
// ============================================================================
// PN15 on the reset taps at 30 dB, the symbol timing, the carrier phase and
// the PN start drawn from the seed, the tester enabled before ENABLE with
// the sync count of +SYNC_COUNT (0 acts as 1). Once the link has been in
// TRACK for 500 symbols, CLEAR and RESYNC are written together. The link
// makes no bit error, and the tester synchronizes on the received bits
// alone (interface specification, section PN tester), so in the next 1,000
// symbols it must count no error and no sync loss, count every bit once it
// is in sync, and be in sync at the end.
task automatic test_qm_pn_resync();
  pcpm_link_t      link       = qm_link();
  pcpm_rng         pn_rng     = new(seed + 13);
  int unsigned     length     = 15;
  int unsigned     sync_count = 0;
  longint unsigned start;
  longint unsigned expected;
  longint unsigned bits;
  longint unsigned errors;
  bit [31:0]       losses;
  bit [31:0]       status;
  bit [31:0]       irq_status;
  bit              tracked    = 0;

  void'($value$plusargs("SYNC_COUNT=%d", sync_count));
  watchdog_cycles = longint'(12_000 * link.clocks_per_symbol) + 200_000;

  // Unframed PN15 from a seeded state
  pn         = new(length, pn_taps_of(length));
  pn.history = 31'(pn_rng.next32()) & ((31'h1 << length) - 31'h1);
  if (pn.history == 0) pn.history = 31'h1;
  tx.bits         = pn;
  sink.scoreboard = null;
  note($sformatf("link: pair %0d, Eb/N0 %.2f dB, offset %.3f of symbol rate, %.0f ppm, PN%0d taps 0x%08x from state 0x%04x, sync count %0d",
                 link.index_pair, link.ebn0_db, link.freq_offset, link.clock_ppm, length, pn_taps_of(length),
                 pn.history, sync_count));
  setup_link(link);
  seed_trial_start();
  apply_reset();
  @(posedge clk);
  program_link(link);
  host.write(PCPM_A_PN_TAPS, {1'b0, pn_taps_of(length)});
  host.write(PCPM_A_PN_CFG, pn_cfg_word(length, 0, 1, sync_count));
  host.write(PCPM_A_CTRL, 32'h0000_0001);
  source.enabled = 1;

  // TRACK, then 500 symbols
  start = tx.symbol_count;
  while (!tracked && tx.symbol_count < start + 8000) begin
    repeat (200) @(posedge clk);
    host.read(PCPM_A_STATUS, status);
    tracked = status[2:0] == PCPM_ACQ_TRACK;
  end
  note($sformatf("symbol %0d: %s, PN sync %b", tx.symbol_count, status_text(status), status[PCPM_ST_PN_SYNC]));
  check(tracked, "TRACK within 8,000 symbols of the enable");
  if (!tracked) return;
  wait_symbols(500);

  // CLEAR and RESYNC together, then 1,000 symbols
  host.write(PCPM_A_IRQ_STATUS, 32'hFFF);
  host.write(PCPM_A_PN_CTRL, (32'h1 << PCPM_PN_CLEAR) | (32'h1 << PCPM_PN_RESYNC));
  start = tx.symbol_count;
  wait_symbols(1000);
  expected = 2 * (tx.symbol_count - start);
  read_pn(bits, errors, losses);
  host.read(PCPM_A_STATUS, status);
  host.read(PCPM_A_IRQ_STATUS, irq_status);
  note($sformatf("symbol %0d: %0d bits, %0d errors, %0d sync losses in %0d symbols after CLEAR and RESYNC, %s, PN sync %b",
                 tx.symbol_count, bits, errors, losses, tx.symbol_count - start, status_text(status),
                 status[PCPM_ST_PN_SYNC]));
  check(errors == 0 && losses == 0 && !irq_status[PCPM_IRQ_PN_LOSS],
        $sformatf("sync count %0d: %0d errors and %0d sync losses in the 1,000 symbols after CLEAR and RESYNC on an error-free link",
                  sync_count, errors, losses));
  check(bits + 64 >= expected && bits <= expected + 64,
        $sformatf("%0d bits counted in %0d symbols after CLEAR and RESYNC, %0d sent", bits,
                  tx.symbol_count - start, expected));
  check(status[PCPM_ST_PN_SYNC] && status[2:0] == PCPM_ACQ_TRACK,
        $sformatf("at the end: %s, PN sync %b", status_text(status), status[PCPM_ST_PN_SYNC]));
endtask

// ============================================================================
// Unframed link held with the timing step off
// ============================================================================
// PN23 from a seeded point of the sequence, with the symbol timing, carrier
// phase and index phase drawn from the seed, and TIM_INFO [12] cleared
// before the enable, as a link whose data carries no sync pattern does to
// keep its lock (interface specification, section Timing step). Once the
// PN tester has synchronized again after the link settled, +SYMBOLS
// (30,000 by default) follow in which every poll of STATUS, each 40 clocks,
// must read TRACK. IRQ_STATUS.LOCK and LOST must stay clear over the
// stretch, CNT_LOSS must not move, and the PN tester must count every bit
// without an error or a loss of sync.
task automatic test_pn_hold();
  pcpm_link_t      link    = qm_link();
  pcpm_rng         pn_rng  = new(seed + 29);
  longint unsigned symbols = 30_000;
  longint unsigned start;
  longint unsigned bits;
  longint unsigned errors;
  bit [31:0]       losses;
  bit [31:0]       status;
  bit [31:0]       info;
  bit [31:0]       events;
  bit [31:0]       loss_count;
  int unsigned     off_track = 0;
  bit              synced;

  void'($value$plusargs("SYMBOLS=%d", symbols));
  watchdog_cycles = longint'((12_000 + symbols) * link.clocks_per_symbol) + 400_000;

  // Link without sync patterns
  pn      = new(23, pn_taps_of(23));
  pn.skip = pn_rng.next32() % 32'h1_0000;
  tx.bits = pn;
  sink.scoreboard = null;
  note($sformatf("link: pair %0d, Eb/N0 %.2f dB, offset %.4f of symbol rate, %.0f ppm, PN23 after %0d bits",
                 link.index_pair, link.ebn0_db, link.freq_offset, link.clock_ppm, pn.skip));
  setup_link(link);
  seed_trial_start();
  apply_reset();
  @(posedge clk);
  program_link(link);
  host.read(PCPM_A_TIM_INFO, info);
  host.write(PCPM_A_TIM_INFO, info & ~(32'h1 << 12));
  note($sformatf("TIM_INFO 0x%08x read, 0x%08x written", info, info & ~(32'h1 << 12)));
  host.write(PCPM_A_PN_TAPS, {1'b0, pn_taps_of(23)});
  host.write(PCPM_A_PN_CFG,  pn_cfg_word(23, 0));
  host.write(PCPM_A_CTRL,    32'h0000_0001);
  source.enabled = 1;

  // Settled lock
  wait_pn_sync(8000, synced);
  check(synced, "PN tester in sync within 8,000 symbols of a cold start");
  wait_symbols(2000);
  host.write(PCPM_A_PN_CTRL, 32'h1 << PCPM_PN_RESYNC);
  wait_pn_sync(2000, synced);
  host.read(PCPM_A_STATUS, status);
  check(synced && status[2:0] == PCPM_ACQ_TRACK, $sformatf("after RESYNC: %s, PN sync %b", status_text(status),
                                                           synced));

  // Held stretch
  host.write(PCPM_A_IRQ_STATUS, 32'hFFF);
  host.write(PCPM_A_CNT_CTRL, 32'h2);
  host.write(PCPM_A_PN_CTRL, 32'h1 << PCPM_PN_CLEAR);
  start = tx.symbol_count;
  while (tx.symbol_count < start + symbols) begin
    repeat (40) @(posedge clk);
    host.read(PCPM_A_STATUS, status);
    if (status[2:0] != PCPM_ACQ_TRACK) begin
      if (off_track == 0) note($sformatf("symbol %0d of the stretch: %s", tx.symbol_count - start,
                                         status_text(status)));
      off_track++;
    end
  end
  read_pn(bits, errors, losses);
  host.read(PCPM_A_IRQ_STATUS, events);
  host.write(PCPM_A_CNT_CTRL, 32'h1);
  host.read(PCPM_A_CNT_LOSS, loss_count);
  note($sformatf("stretch of %0d symbols: %0d polls out of TRACK, IRQ_STATUS 0x%03x, CNT_LOSS %0d, PN %0d bits %0d errors %0d losses",
                 tx.symbol_count - start, off_track, events, loss_count, bits, errors, losses));
  check(off_track == 0, $sformatf("%0d polls out of TRACK in the stretch", off_track));
  check(events[PCPM_IRQ_LOCK] == 0 && events[PCPM_IRQ_LOST] == 0,
        $sformatf("IRQ_STATUS 0x%03x: LOCK or LOST set in the stretch", events));
  check(loss_count == 0, $sformatf("CNT_LOSS %0d in the stretch", loss_count));
  check(bits + 64 >= 2 * symbols && errors == 0 && losses == 0,
        $sformatf("PN: %0d bits of %0d, %0d errors, %0d losses of sync", bits, 2 * symbols, errors, losses));
endtask
