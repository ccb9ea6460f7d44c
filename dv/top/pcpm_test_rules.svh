// ============================================================================
// pcpm_test_rules.svh : interface rules at state and frame edges
// ============================================================================

// ============================================================================
// Commit and soft reset in each acquisition state
// ============================================================================
localparam bit [2:0] RULE_STATES[7] = '{PCPM_ACQ_IDLE, PCPM_ACQ_SEARCH, PCPM_ACQ_FINE, PCPM_ACQ_PLL,
                                        PCPM_ACQ_VERIFY, PCPM_ACQ_TRACK, PCPM_ACQ_LOST};

// Back-to-back STATUS reads, one every two clocks, until the state is seen.
// LOST is reached through a dropout started once frame LOCK is held. The
// frames that the dropout spoils before the loss cuts them are counted in
// rule_dropout_bad and excused.
int unsigned rule_dropout_bad;
int unsigned rule_dropout_bytes;

task automatic reach_acq_state(bit [2:0] target, longint unsigned budget_symbols, output bit reached,
                               output bit [31:0] status);
  longint unsigned start   = tx.symbol_count;
  bit              dropped = 0;
  pcpm_fade_t      fade;
  int unsigned     bad_at_drop;
  int unsigned     bytes_at_drop;
  reached = 0;
  while (!reached && tx.symbol_count < start + budget_symbols) begin
    host.read(PCPM_A_STATUS, status);
    reached = status[2:0] == target;
    if (target == PCPM_ACQ_LOST && !dropped && status[2:0] == PCPM_ACQ_TRACK && status[7:6] == PCPM_FRM_LOCK) begin
      fade.start   = channel.sample_count + 1;
      fade.length  = 1500 * 5;
      fade.gain_db = -300.0;
      channel.fades.push_back(fade);
      dropped       = 1;
      bad_at_drop   = scoreboard.frames_bad;
      bytes_at_drop = scoreboard.byte_errors;
    end
  end

  // The frame open at the loss is cut within a few clocks
  if (reached && dropped) begin
    repeat (500) @(posedge clk);
    rule_dropout_bad   += scoreboard.frames_bad - bad_at_drop;
    rule_dropout_bytes += scoreboard.byte_errors - bytes_at_drop;
    host.read(PCPM_A_STATUS, status);
    reached = status[2:0] == target;
  end
endtask

task automatic expect_quiet_datapath(string what);
  bit [31:0]   status;
  int unsigned ready_high = 0;
  host.read(PCPM_A_STATUS, status);
  check(status[2:0] == PCPM_ACQ_IDLE && status[7:6] == PCPM_FRM_SEARCH,
        $sformatf("%s: state in soft reset: %s", what, status_text(status)));
  host.read_check(PCPM_A_NCO_FREQ, 32'h0, 32'hFFFF_FFFF, {what, ": NCO_FREQ in soft reset"});
  host.read_check(PCPM_A_AGC_GAIN, 32'h0000_1000, 32'h0000_FFFF, {what, ": AGC_GAIN in soft reset"});
  host.read_check(PCPM_A_TIMING_INT, 32'h0, 32'hFFFF_FFFF, {what, ": TIMING_INT in soft reset"});
  host.read_check(PCPM_A_RES_MARGIN, 32'h0, 32'hFFFF_FFFF, {what, ": RES_MARGIN in soft reset"});
  host.read_check(PCPM_A_DC_EST, 32'h0, 32'hFFFF_FFFF, {what, ": DC_EST in soft reset"});
  host.read_check(PCPM_A_QM_EBN0, 32'h0, 32'hFFFF_FFFF, {what, ": QM_EBN0 in soft reset"});
  repeat (200) begin
    @(posedge clk);
    if (s_axis.tready === 1'b1) ready_high++;
  end
  check(ready_high == 0, $sformatf("%s: s_axis_tready high in %0d clocks of the soft reset", what, ready_high));
endtask

// Good frames after an action, within the cold-start bound from the later
// of the action and the end of the dropout
task automatic expect_relock(string what, longint unsigned from_symbol);
  int unsigned     good  = scoreboard.frames_ok;
  longint unsigned start = from_symbol;
  foreach (channel.fades[f])
    if (channel.fades[f].start + channel.fades[f].length > channel.sample_count)
      start = tx.symbol_count + (channel.fades[f].start + channel.fades[f].length - channel.sample_count) / 5;
  while (scoreboard.frames_ok < good + 2 && tx.symbol_count < start + 6000 + 1100) @(posedge clk);
  check(scoreboard.frames_ok >= good + 2,
        $sformatf("%s: %0d good frames within 6,000 symbols and the release after the action",
                  what, scoreboard.frames_ok - good));
  note($sformatf("%s: second good frame %0d symbols after symbol %0d", what, tx.symbol_count - start, start));
endtask

// +ACTION=commit: an acquisition and a frame commit (FARROW_STEP one LSB up,
// SYNC_CFG tolerance 3) in each state. +ACTION=soft: the soft reset in each
// state. +ACTION=commit_soft: a commit held pending by a stopped source,
// then the soft reset, in each state after IDLE. +ACTION=restart:
// CTRL.ACQ_RESTART in each state, in TRACK once an Eb/N0 estimate is valid.
task automatic test_state_actions();
  pcpm_link_t      link   = default_link();
  string           action = "commit";
  bit              reached;
  bit [31:0]       status;
  bit [31:0]       value;
  bit [31:0]       first_read;
  bit [31:0]       frames_before;
  bit [31:0]       frames_during;
  longint unsigned acted_symbol;
  string           what;

  void'($value$plusargs("ACTION=%s", action));
  link.clocks_per_symbol = 20.0;
  link = link_overrides(link);
  watchdog_cycles = cycle + longint'(7 * 24_000 * link.clocks_per_symbol) + 200_000;
  setup_link(link);

  foreach (RULE_STATES[s]) begin
    bit [2:0] target = RULE_STATES[s];
    if (action == "commit_soft" && target == PCPM_ACQ_IDLE) continue;
    what = $sformatf("%s in state %0d", action, target);

    // Cold start, the shadow change written ahead
    channel.fades.delete();
    source.enabled = 0;
    apply_reset();
    @(posedge clk);
    program_link(link);
    if (action == "commit" || action == "commit_soft") begin
      host.write(PCPM_A_FARROW_STEP, farrow_step(link) + 32'd1);
      host.write(PCPM_A_SYNC_CFG, {PCPM_R_SYNC_CFG[31:14], 6'd3, PCPM_R_SYNC_CFG[7:0]});
    end
    host.write(PCPM_A_IRQ_ENABLE, 32'h0000_00FF);
    if (target != PCPM_ACQ_IDLE) host.write(PCPM_A_CTRL, 32'h0000_0001);
    source.enabled = 1;
    reach_acq_state(target, 16_000, reached, status);
    check(reached, $sformatf("%s: state reached by symbol %0d, %s", what, tx.symbol_count, status_text(status)));
    if (!reached) continue;
    note($sformatf("symbol %0d: %s: %s", tx.symbol_count, what, status_text(status)));
    host.write(PCPM_A_IRQ_STATUS, 32'hFFF);

    case (action)
      "commit": begin
        int unsigned reads = 1;
        host.write(PCPM_A_COMMIT, 32'h1);
        host.read(PCPM_A_COMMIT, first_read);
        check(first_read[0], $sformatf("%s: COMMIT reads 1 in cycle A+1", what));
        do begin
          host.read(PCPM_A_COMMIT, value);
          reads++;
        end while (value[0] && reads < 100);
        note($sformatf("%s: COMMIT reads 0 first at the read set up in cycle A+%0d", what, 2 * reads - 1));
        if (target == PCPM_ACQ_IDLE)
          check(reads == 2, $sformatf("%s: COMMIT reads 0 from cycle A+3 in IDLE, first at A+%0d", what,
                                      2 * reads - 1));
        else
          check(2 * reads - 1 <= 3 * 20, $sformatf("%s: commit at a symbol boundary, first read 0 at A+%0d", what,
                                                  2 * reads - 1));
        host.read(PCPM_A_STATUS, status);
        check(status[2:0] == ((target == PCPM_ACQ_IDLE) ? PCPM_ACQ_IDLE : PCPM_ACQ_SEARCH),
              $sformatf("%s: acquisition restarts, %s", what, status_text(status)));
        check(status[7:6] == PCPM_FRM_SEARCH, $sformatf("%s: frame search restarts, %s", what, status_text(status)));
        host.read_check(PCPM_A_IRQ_STATUS, 32'h1 << PCPM_IRQ_COMMIT_DONE, 32'h1 << PCPM_IRQ_COMMIT_DONE,
                        {what, ": COMMIT_DONE"});
        model.commit();
        if (target == PCPM_ACQ_IDLE) host.write(PCPM_A_CTRL, 32'h0000_0001);
      end

      "soft": begin
        host.write(PCPM_A_CNT_CTRL, 32'h1);
        host.read(PCPM_A_CNT_FRAMES, frames_before);
        host.write(PCPM_A_CTRL, 32'h0000_0003);
        host.read(PCPM_A_STATUS, first_read);
        host.read(PCPM_A_STATUS, status);
        check(!first_read[PCPM_ST_SOFT_RST] && status[PCPM_ST_SOFT_RST],
              $sformatf("%s: STATUS.SOFT_RST reads %b in cycle A+1 and %b in A+3, 0 and 1 wanted", what,
                        first_read[PCPM_ST_SOFT_RST], status[PCPM_ST_SOFT_RST]));
        expect_quiet_datapath(what);
        host.write(PCPM_A_CNT_CTRL, 32'h1);
        host.read(PCPM_A_CNT_FRAMES, frames_during);
        check(frames_during >= frames_before,
              $sformatf("%s: CNT_FRAMES %0d before and %0d in the soft reset", what, frames_before, frames_during));
        host.read_check(PCPM_A_CTRL, 32'h3, 32'h7, {what, ": CTRL in soft reset"});
        repeat (2000) @(posedge clk);
        check(m_axis.tvalid === 1'b0 && !scoreboard.open_frame(),
              $sformatf("%s: output drained and the open frame closed", what));
        host.write(PCPM_A_CTRL, 32'h0000_0001);
        host.read(PCPM_A_STATUS, first_read);
        host.read(PCPM_A_STATUS, status);
        check(first_read[PCPM_ST_SOFT_RST] && !status[PCPM_ST_SOFT_RST],
              $sformatf("%s: STATUS.SOFT_RST reads %b in cycle A+1 and %b in A+3 of the release, 1 and 0 wanted",
                        what, first_read[PCPM_ST_SOFT_RST], status[PCPM_ST_SOFT_RST]));
      end

      "restart": begin
        bit [31:0] estimate = 0;
        if (target == PCPM_ACQ_TRACK) begin
          longint unsigned limit = tx.symbol_count + 8000;
          do begin
            repeat (500) @(posedge clk);
            host.read(PCPM_A_STATUS, status);
          end while (!status[PCPM_ST_EBN0_VALID] && status[2:0] == PCPM_ACQ_TRACK && tx.symbol_count < limit);
          host.read(PCPM_A_QM_EBN0, estimate);
          check(status[2:0] == PCPM_ACQ_TRACK && estimate[31],
                $sformatf("%s: a valid Eb/N0 estimate in TRACK ahead of the restart, %s, QM_EBN0 0x%08x", what,
                          status_text(status), estimate));
        end
        host.write(PCPM_A_CTRL, (target == PCPM_ACQ_IDLE) ? 32'h4 : 32'h5);
        host.read(PCPM_A_STATUS, first_read);
        host.read(PCPM_A_STATUS, status);
        check(status[2:0] == ((target == PCPM_ACQ_IDLE) ? PCPM_ACQ_IDLE : PCPM_ACQ_SEARCH),
              $sformatf("%s: state at A+3 of the restart, %s", what, status_text(status)));
        host.read_check(PCPM_A_CTRL, (target == PCPM_ACQ_IDLE) ? 32'h0 : 32'h1, 32'h7, {what, ": ACQ_RESTART not stored"});
        if (target == PCPM_ACQ_TRACK) begin
          host.read(PCPM_A_QM_EBN0, value);
          check(!status[PCPM_ST_EBN0_VALID] && !value[31] && value[15:0] == estimate[15:0],
                $sformatf("%s: EBN0_VALID %b, QM_EBN0 0x%08x after leaving TRACK, value 0x%04x kept wanted", what,
                          status[PCPM_ST_EBN0_VALID], value, estimate[15:0]));
        end
        if (target == PCPM_ACQ_IDLE) host.write(PCPM_A_CTRL, 32'h0000_0001);
      end

      default: begin
        source.enabled = 0;
        repeat (400) @(posedge clk);
        host.write(PCPM_A_COMMIT, 32'h1);
        repeat (500) @(posedge clk);
        host.read(PCPM_A_COMMIT, value);
        check(value[0], $sformatf("%s: commit still pending with the source stopped", what));
        host.write(PCPM_A_CTRL, 32'h0000_0003);
        host.read(PCPM_A_COMMIT, first_read);
        host.read(PCPM_A_COMMIT, value);
        note($sformatf("%s: COMMIT reads %b in cycle A+1 and %b in A+3 of the soft reset", what, first_read[0],
                       value[0]));
        check(!value[0], $sformatf("%s: the pending commit taken by cycle A+3 of the soft reset", what));
        host.read_check(PCPM_A_IRQ_STATUS, 32'h1 << PCPM_IRQ_COMMIT_DONE, 32'h1 << PCPM_IRQ_COMMIT_DONE,
                        {what, ": COMMIT_DONE"});
        model.commit();
        expect_quiet_datapath(what);
        host.write(PCPM_A_CTRL, 32'h0000_0001);
        source.enabled = 1;
      end
    endcase

    acted_symbol = tx.symbol_count;
    expect_relock(what, acted_symbol);
  end
  note($sformatf("%0d bad frames with %0d byte errors spoilt by the dropouts ahead of their loss flag",
                 rule_dropout_bad, rule_dropout_bytes));
  check(scoreboard.frames_bad == rule_dropout_bad && scoreboard.byte_errors == rule_dropout_bytes &&
        scoreboard.framing_errors == 0,
        $sformatf("%0d bad frames, %0d byte errors, %0d framing errors outside the dropouts",
                  scoreboard.frames_bad - rule_dropout_bad, scoreboard.byte_errors - rule_dropout_bytes,
                  scoreboard.framing_errors));
endtask

// ============================================================================
// Output FIFO at frame boundaries
// ============================================================================
int unsigned fifo_single_byte_frames;

task automatic watch_single_byte_frames();
  forever begin
    @(posedge clk);
    if (m_axis.tvalid === 1'b1 && m_axis.tready === 1'b1 && m_axis.tuser === 1'b1 && m_axis.tlast === 1'b1)
      fifo_single_byte_frames++;
  end
endtask

typedef struct {
  bit [31:0]   dropped;
  bit [31:0]   truncated;
  bit [31:0]   complete;
  int unsigned received;
  int unsigned ok;
  int unsigned cut;
  int unsigned skipped;
  int unsigned bad;
  int unsigned framing;
} fifo_count_t;

// Counters and scoreboard at the end of a delivered frame, read within one
// byte time so that no byte moves between them
task automatic fifo_counts(output fifo_count_t counts);
  while (!scoreboard.open_frame()) @(posedge clk);
  while (scoreboard.open_frame()) @(posedge clk);
  counts.received  = scoreboard.bytes_received;
  counts.ok        = scoreboard.frames_ok;
  counts.cut       = scoreboard.frames_truncated;
  counts.skipped   = scoreboard.frames_skipped;
  counts.bad       = scoreboard.frames_bad;
  counts.framing   = scoreboard.framing_errors;
  host.write(PCPM_A_CNT_CTRL, 32'h1);
  host.read(PCPM_A_CNT_DROP_BYTES, counts.dropped);
  host.read(PCPM_A_CNT_TRUNC, counts.truncated);
  host.read(PCPM_A_CNT_FRAMES, counts.complete);
endtask

// Stalls of the byte sink that start as byte P of a frame waits, for P two
// to three bytes either side of a frame start. Long stalls fill the FIFO so
// that a later frame start finds it full or one to three entries short of
// it, short ones hold a frame's last byte or first byte across the boundary.
// Every byte of a locked frame that does not come out must be counted as
// dropped, and every frame out must be framed and right.
task automatic test_fifo_edges();
  pcpm_link_t  link        = default_link();
  int unsigned positions[] = '{125, 126, 127, 0, 1, 2, 3};
  int unsigned frame_bytes;
  int unsigned byte_clocks;
  fifo_count_t opening;
  fifo_count_t closing;
  bit [31:0]   irq_status;
  bit [31:0]   status;
  int unsigned expected;
  int unsigned events = 0;

  link.clocks_per_symbol = 20.0;
  link.frames_wanted     = 2;
  frame_bytes            = link.frame_len / 8;
  byte_clocks            = int'(4 * link.clocks_per_symbol);
  watchdog_cycles        = cycle + longint'(120_000 * link.clocks_per_symbol);
  run_link(link);
  fork
    watch_single_byte_frames();
  join_none

  for (int round = 0; round < 2; round++) begin
    foreach (positions[p]) begin
      bit long_stall = (round == 0);
      int unsigned length;
      if (long_stall) length = 3 * frame_bytes * byte_clocks + rng.next32() % byte_clocks;
      else            length = 1 + rng.next32() % (3 * byte_clocks);
      host.write(PCPM_A_IRQ_STATUS, 32'hFFF);
      fifo_counts(opening);

      // One stall
      sink.event_every    = 1;
      sink.event_position = positions[p];
      sink.event_length   = length;
      sink.mode           = PCPM_STALL_POSITION;
      while (sink.stall_left == 0) @(posedge clk);
      sink.mode = PCPM_STALL_NONE;
      while (sink.stall_left > 0) @(posedge clk);
      while (scoreboard.frames_ok < opening.ok + 4) @(posedge clk);
      fifo_counts(closing);
      host.read(PCPM_A_IRQ_STATUS, irq_status);
      host.read(PCPM_A_STATUS, status);
      events++;

      // Byte account
      expected = frame_bytes * ((closing.ok - opening.ok) + (closing.cut - opening.cut) + (closing.skipped - opening.skipped) +
                                (closing.bad - opening.bad)) - (closing.received - opening.received);
      note($sformatf("stall at byte %0d for %0d clocks: %0d whole, %0d cut and %0d missing frames, %0d bytes short, CNT_DROP_BYTES +%0d, CNT_TRUNC +%0d, OVERFLOW irq %b status %b",
                     positions[p], length, closing.ok - opening.ok, closing.cut - opening.cut,
                     closing.skipped - opening.skipped, expected, closing.dropped - opening.dropped,
                     closing.truncated - opening.truncated, irq_status[PCPM_IRQ_OVERFLOW], status[PCPM_ST_OVERFLOW]));
      check(closing.bad == opening.bad && closing.framing == opening.framing,
            $sformatf("stall at byte %0d: %0d bad frames, %0d framing errors", positions[p], closing.bad - opening.bad,
                      closing.framing - opening.framing));
      check(closing.dropped - opening.dropped == expected,
            $sformatf("stall at byte %0d for %0d clocks: CNT_DROP_BYTES +%0d for %0d bytes not delivered",
                      positions[p], length, closing.dropped - opening.dropped, expected));
      check(closing.truncated - opening.truncated == closing.cut - opening.cut,
            $sformatf("stall at byte %0d: CNT_TRUNC +%0d for %0d cut and %0d missing frames", positions[p],
                      closing.truncated - opening.truncated, closing.cut - opening.cut, closing.skipped - opening.skipped));
      check(closing.complete - opening.complete == closing.ok - opening.ok,
            $sformatf("stall at byte %0d: CNT_FRAMES +%0d for %0d whole frames out", positions[p],
                      closing.complete - opening.complete, closing.ok - opening.ok));
      if (expected > 0)
        check(irq_status[PCPM_IRQ_OVERFLOW], $sformatf("stall at byte %0d: OVERFLOW interrupt", positions[p]));
      if (!long_stall)
        check(expected == 0 && closing.cut == opening.cut,
              $sformatf("short stall of %0d clocks at byte %0d lost %0d bytes", length, positions[p], expected));
      else
        check(expected > 0, $sformatf("stall of %0d clocks at byte %0d filled the FIFO", length, positions[p]));
    end
  end
  check(fifo_single_byte_frames == 0,
        $sformatf("%0d frames of one byte, with tuser and tlast together", fifo_single_byte_frames));
  host.read(PCPM_A_STATUS, status);
  check(status[2:0] == PCPM_ACQ_TRACK && status[7:6] == PCPM_FRM_LOCK,
        $sformatf("lock held through the stalls: %s", status_text(status)));
endtask

// ============================================================================
// Frame length rule at its boundary
// ============================================================================
function automatic bit frame_rule_met(bit [31:0] sync_cfg, bit [31:0] frame_len);
  int unsigned sync_bits = sync_cfg[6:0];
  int unsigned frame_bits = {frame_len[15:3], 3'b000};
  if (sync_bits < 16) sync_bits = 16;
  if (sync_bits > 64) sync_bits = 64;
  if (frame_bits < 64) frame_bits = 64;
  return frame_bits >= sync_bits + 40;
endfunction

function automatic bit [31:0] strobed(bit [31:0] old_value, bit [31:0] new_value, bit [3:0] strb);
  bit [31:0] mask = pcpm_reg_model::strobe_mask(strb);
  return (old_value & ~mask) | (new_value & mask);
endfunction

// Seeded writes of SYNC_CFG and FRAME_LEN next to the rule's edge, with
// random strobes, each judged against the rule on the shadow it would
// leave, then a link on each of the two shortest frames
localparam bit [31:0] SYNC_CFG_FIELDS  = 32'h0F0F_3F7F;
localparam bit [31:0] FRAME_LEN_FIELDS = 32'h0000_FFFF;

task automatic frame_rule_writes(int unsigned count);
  bit [31:0]   sync_cfg  = PCPM_R_SYNC_CFG;
  bit [31:0]   frame_len = PCPM_R_FRAME_LEN;
  bit [31:0]   value;
  bit [31:0]   candidate;
  bit [31:0]   data;
  bit [3:0]    strb;
  bit          error;
  bit          to_sync;
  int unsigned lengths[] = '{0, 15, 16, 17, 23, 24, 25, 63, 64, 65, 127};
  int unsigned refused = 0;
  int unsigned sync_bits;

  for (int n = 0; n < count; n++) begin
    to_sync   = rng.next32() % 2;
    strb      = (rng.next32() % 4 == 0) ? 4'(rng.next32()) : 4'hF;
    sync_bits = sync_cfg[6:0] < 16 ? 16 : (sync_cfg[6:0] > 64 ? 64 : sync_cfg[6:0]);
    if (to_sync) begin
      int frame_bits = int'({frame_len[15:3], 3'b000});
      value = rng.next32();
      if (frame_bits < 64) frame_bits = 64;
      if (rng.next32() % 2) value[6:0] = 7'(lengths[rng.next32() % lengths.size()]);
      else                  value[6:0] = 7'(frame_bits - 40 + int'(rng.next32() % 3) - 1);
    end else begin
      int unsigned limit = sync_bits + 40;
      case (rng.next32() % 6)
        0: value = limit - 1 - rng.next32() % 8;
        1: value = limit + rng.next32() % 8;
        2: value = rng.next32() % 72;
        3: value = 104 + rng.next32() % 8 - 4;
        4: value = {16'(rng.next32()), 16'(limit + rng.next32() % 16)};
        default: value = rng.next32();
      endcase
    end

    // Expected outcome on the shadow left by the strobes
    if (to_sync) candidate = strobed(sync_cfg, value, strb) & SYNC_CFG_FIELDS;
    else         candidate = strobed(frame_len, value, strb) & FRAME_LEN_FIELDS;
    host.transfer(1, to_sync ? PCPM_A_SYNC_CFG : PCPM_A_FRAME_LEN, value, strb, data, error);
    if (to_sync ? frame_rule_met(candidate, frame_len) : frame_rule_met(sync_cfg, candidate)) begin
      check(error === 1'b0, $sformatf("write %0d: 0x%08x strobes %b to %s refused with shadows 0x%08x 0x%08x",
                                      n, value, strb, to_sync ? "SYNC_CFG" : "FRAME_LEN", sync_cfg, frame_len));
      if (to_sync) sync_cfg = candidate;
      else         frame_len = candidate;
    end else begin
      check(error === 1'b1, $sformatf("write %0d: 0x%08x strobes %b to %s accepted with shadows 0x%08x 0x%08x",
                                      n, value, strb, to_sync ? "SYNC_CFG" : "FRAME_LEN", sync_cfg, frame_len));
      refused++;
    end
    host.read_check(PCPM_A_SYNC_CFG, sync_cfg, 32'hFFFF_FFFF, $sformatf("write %0d: SYNC_CFG", n));
    host.read_check(PCPM_A_FRAME_LEN, frame_len, 32'hFFFF_FFFF, $sformatf("write %0d: FRAME_LEN", n));
  end
  note($sformatf("%0d writes next to the frame length rule, %0d refused", count, refused));
  check(refused > count / 8, $sformatf("only %0d of %0d writes refused", refused, count));

  // Back to the reset pair, in the order that is never refused
  host.write(PCPM_A_FRAME_LEN, PCPM_R_FRAME_LEN);
  host.write(PCPM_A_SYNC_CFG, PCPM_R_SYNC_CFG);
  host.read_check(PCPM_A_SYNC_CFG, PCPM_R_SYNC_CFG, 32'hFFFF_FFFF, "SYNC_CFG back at reset");
  host.read_check(PCPM_A_FRAME_LEN, PCPM_R_FRAME_LEN, 32'hFFFF_FFFF, "FRAME_LEN back at reset");
endtask

// +SHORT=24: a 24-bit pattern in frames written as 0x41 (64 bits taken).
// +SHORT=64: a 64-bit pattern in frames written as 0x6F (104 bits taken).
task automatic test_frame_rule();
  pcpm_link_t      link       = default_link();
  int unsigned     short_sync = 24;
  bit [31:0]       frame_word;
  bit [31:0]       status;
  bit              locked;
  longint unsigned first_good = 0;
  longint unsigned started;
  int unsigned     wanted     = 40;

  void'($value$plusargs("SHORT=%d", short_sync));
  link.clocks_per_symbol = 20.0;
  watchdog_cycles        = cycle + longint'(30_000 * link.clocks_per_symbol) + 400_000;
  apply_reset();
  repeat (4) @(posedge clk);
  frame_rule_writes(300);

  // Shortest frame at this pattern length
  if (short_sync == 64) begin
    frames.sync_pattern = 64'h95D4_83A6_086D_1EC5;
    frames.sync_len     = 64;
    link.frame_len      = 104;
    frame_word          = 32'h0000_006F;
  end else begin
    frames.sync_pattern = 64'h00FE_6B28;
    frames.sync_len     = 24;
    link.frame_len      = 64;
    frame_word          = 32'h0000_0041;
  end
  link = link_overrides(link);
  seed_payload_start();
  setup_link(link);
  apply_reset();
  @(posedge clk);
  host.write(PCPM_A_RATE,        {22'h0, link.hb_mode, 8'(link.cic_factor)});
  host.write(PCPM_A_FARROW_STEP, farrow_step(link));
  host.write(PCPM_A_INDEX,       {30'h0, link.index_pair});
  host.write(PCPM_A_SYNC_PAT_LO, frames.sync_pattern[31:0]);
  host.write(PCPM_A_SYNC_PAT_HI, frames.sync_pattern[63:32]);
  if (short_sync == 64) begin
    host.write(PCPM_A_FRAME_LEN, frame_word);
    host.write(PCPM_A_SYNC_CFG, {PCPM_R_SYNC_CFG[31:7], 7'd64});
  end else begin
    host.write(PCPM_A_SYNC_CFG, {PCPM_R_SYNC_CFG[31:7], 7'd24});
    host.write(PCPM_A_FRAME_LEN, frame_word);
  end
  host.write(PCPM_A_COMMIT, 32'h1);
  model.commit();
  host.write(PCPM_A_CTRL, 32'h0000_0001);
  started        = tx.symbol_count;
  source.enabled = 1;
  note($sformatf("frame of %0d bits (written 0x%02x), %0d-bit pattern", link.frame_len, frame_word, frames.sync_len));

  while (scoreboard.frames_ok < wanted && tx.symbol_count < started + 12_000) begin
    repeat (200) @(posedge clk);
    if (first_good == 0 && scoreboard.frames_ok > 0) first_good = tx.symbol_count - started;
  end
  host.read(PCPM_A_STATUS, status);
  note($sformatf("symbol %0d: %s, %s", tx.symbol_count, status_text(status), scoreboard.summary()));
  check(first_good > 0 && first_good <= 6000,
        $sformatf("first good frame of %0d bits at symbol %0d of the cold start, 6,000 allowed", link.frame_len,
                  first_good));
  check(scoreboard.frames_ok >= wanted, $sformatf("%0d good frames of %0d bits", scoreboard.frames_ok, link.frame_len));
  check(scoreboard.frames_bad == 0 && scoreboard.byte_errors == 0 && scoreboard.framing_errors == 0 &&
        scoreboard.frames_truncated == 0,
        $sformatf("%0d bad and %0d cut frames, %0d byte errors, %0d framing errors", scoreboard.frames_bad,
                  scoreboard.frames_truncated, scoreboard.byte_errors, scoreboard.framing_errors));
endtask

// ============================================================================
// Commit timeout to the cycle
// ============================================================================
// Read COMMIT with its setup phase in cycle A + offset
task automatic commit_read_at(int offset, bit expected, string what);
  bit [31:0] value;
  while (cycle_offset() < offset - 1) @(posedge clk);
  host.read(PCPM_A_COMMIT, value);
  check(setup_offset() == offset, $sformatf("%s: read set up in A+%0d, A+%0d wanted", what, setup_offset(), offset));
  check(value[0] == expected, $sformatf("%s: COMMIT reads %b in A+%0d, %b wanted", what, value[0], offset, expected));
endtask

// Write COMMIT with its access phase in cycle A + offset
task automatic commit_write_at(int offset, string what);
  while (cycle_offset() < offset - 2) @(posedge clk);
  host.write(PCPM_A_COMMIT, 32'h1);
  check(cycle_offset() == offset, $sformatf("%s: COMMIT written in A+%0d, A+%0d wanted", what, cycle_offset(),
                                            offset));
endtask

task automatic commit_start(int unsigned timeout);
  host.write(PCPM_A_COMMIT_TIMEOUT, timeout);
  host.write(PCPM_A_COMMIT, 32'h1);
  mark_access();
endtask

// With the source stopped in SEARCH no symbol boundary comes, so a commit
// is taken at the end of cycle A + N, N the timeout (0 acts as 1): COMMIT
// reads 1 in A + N and 0 in A + N + 1. A second COMMIT up to cycle L is
// absorbed without restarting the timeout, and a COMMIT_TIMEOUT write while
// a commit is pending applies to the next one.
task automatic test_commit_timeout();
  pcpm_link_t  link       = default_link();
  int unsigned timeouts[] = '{0, 1, 2, 3, 37, 300};
  bit [31:0]   status;
  int unsigned good;
  int          late;

  link.clocks_per_symbol = 20.0;
  setup_link(link);
  apply_reset();
  @(posedge clk);
  program_link(link);
  host.write(PCPM_A_CTRL, 32'h1);
  source.enabled = 1;
  repeat (300 * 20) @(posedge clk);
  source.enabled = 0;
  repeat (400) @(posedge clk);
  host.read(PCPM_A_STATUS, status);
  check(status[2:0] != PCPM_ACQ_IDLE && !status[PCPM_ST_SOFT_RST],
        $sformatf("datapath running outside IDLE: %s", status_text(status)));

  // Expiry cycle of each timeout
  foreach (timeouts[t]) begin
    int unsigned last = (timeouts[t] == 0) ? 1 : timeouts[t];
    string       what = $sformatf("timeout %0d", timeouts[t]);
    commit_start(timeouts[t]);
    commit_read_at(last, 1'b1, what);
    commit_start(timeouts[t]);
    commit_read_at(last + 1, 1'b0, what);
  end

  // Second COMMIT before and in cycle L
  late = 10 + int'(rng.next32() % 20);
  commit_start(40);
  commit_write_at(late, "second COMMIT");
  commit_read_at(41, 1'b0, $sformatf("second COMMIT in A+%0d", late));
  commit_start(40);
  commit_write_at(40, "COMMIT in cycle L");
  commit_read_at(41, 1'b0, "COMMIT in cycle L");
  commit_read_at(43, 1'b0, "COMMIT in cycle L, no second load armed");
  commit_read_at(200, 1'b0, "COMMIT in cycle L, no second load armed");

  // COMMIT_TIMEOUT written while pending
  commit_start(300);
  host.write(PCPM_A_COMMIT_TIMEOUT, 20);
  commit_read_at(30, 1'b1, "timeout written while pending");
  commit_read_at(300, 1'b1, "timeout written while pending");
  commit_start(300);
  host.write(PCPM_A_COMMIT_TIMEOUT, 20);
  commit_read_at(301, 1'b0, "timeout written while pending");
  host.write(PCPM_A_COMMIT, 32'h1);
  mark_access();
  commit_read_at(20, 1'b1, "next commit with the new timeout");
  host.write(PCPM_A_COMMIT, 32'h1);
  mark_access();
  commit_read_at(21, 1'b0, "next commit with the new timeout");

  // The link still locks
  host.write(PCPM_A_COMMIT_TIMEOUT, PCPM_R_COMMIT_TIMEOUT);
  source.enabled = 1;
  good = scoreboard.frames_ok;
  while (scoreboard.frames_ok < good + 2 && tx.symbol_count < 12_000) @(posedge clk);
  check(scoreboard.frames_ok >= good + 2, "good frames after the commits");
endtask

// ============================================================================
// Soft reset behind a stalled sink
// ============================================================================
// The sink stalls as byte P of a frame waits, and the soft reset is set a
// seeded number of clocks into the stall, before the FIFO holds a frame,
// with about a frame in it, and with it full. The stall then runs on for
// 3,000 clocks. The held byte must stay on the port, every frame must end
// with tlast and carry right bytes, and the output must drain and fall.
task automatic test_soft_stall();
  pcpm_link_t  link        = default_link();
  int unsigned positions[] = '{0, 1, 64, 127};
  int unsigned delays[]    = '{20, 9_000, 26_000};
  int unsigned framing;
  int unsigned bad;
  int unsigned cut;
  int unsigned good;
  bit [31:0]   status;

  link.clocks_per_symbol = 20.0;
  link.frames_wanted     = 2;
  watchdog_cycles        = cycle + longint'(200_000 * link.clocks_per_symbol);
  run_link(link);

  foreach (positions[p]) begin
    foreach (delays[d]) begin
      int unsigned delay = delays[d] + rng.next32() % 80;
      string       what  = $sformatf("soft reset %0d clocks into a stall at byte %0d", delay, positions[p]);
      while (!scoreboard.open_frame()) @(posedge clk);
      while (scoreboard.open_frame()) @(posedge clk);
      framing = scoreboard.framing_errors;
      bad     = scoreboard.frames_bad;
      cut     = scoreboard.frames_truncated;

      // Stall, then the soft reset inside it
      sink.event_every    = 1;
      sink.event_position = positions[p];
      sink.event_length   = delay + 3000;
      sink.mode           = PCPM_STALL_POSITION;
      while (sink.stall_left == 0) @(posedge clk);
      sink.mode = PCPM_STALL_NONE;
      repeat (delay) @(posedge clk);
      host.write(PCPM_A_CTRL, 32'h0000_0003);
      while (sink.stall_left > 0) @(posedge clk);
      repeat (2000) @(posedge clk);

      // Drained and closed
      host.read(PCPM_A_STATUS, status);
      check(status[PCPM_ST_SOFT_RST], $sformatf("%s: datapath in reset", what));
      check(m_axis.tvalid === 1'b0 && !scoreboard.open_frame(),
            $sformatf("%s: output drained (tvalid %b) and the open frame closed (%b)", what, m_axis.tvalid,
                      scoreboard.open_frame()));
      check(scoreboard.framing_errors == framing && scoreboard.frames_bad == bad,
            $sformatf("%s: %0d framing errors, %0d bad frames", what, scoreboard.framing_errors - framing,
                      scoreboard.frames_bad - bad));
      note($sformatf("%s: %0d frames cut", what, scoreboard.frames_truncated - cut));

      // Out of reset and locked again
      host.write(PCPM_A_CTRL, 32'h0000_0001);
      good = scoreboard.frames_ok;
      while (scoreboard.frames_ok < good + 2 && cycle < watchdog_cycles - 50_000) @(posedge clk);
      check(scoreboard.frames_ok >= good + 2, $sformatf("%s: good frames after the soft reset", what));
    end
  end
  check(scoreboard.byte_errors == 0, $sformatf("%0d byte errors", scoreboard.byte_errors));
endtask

// ============================================================================
// Sync errors in LOCK and FLYWHEEL
// ============================================================================
// Sync patterns sent with K bit errors at seeded positions, at 30 dB where
// the link itself makes none. With the reset SYNC_CFG (2 errors tolerated,
// 2 checks, 3 misses in FLYWHEEL) a sync with 1 or 2 errors is found, one
// with 3 is missed, three misses in a row are carried by FLYWHEEL and the
// fourth returns to SEARCH with FRAME_LOSS. The syncs after the loss carry
// one error each, through SEARCH, both checks of CHECK and LOCK. CNT_SYNC_ERR
// must count the syncs found with errors in CHECK, LOCK and FLYWHEEL, and
// every frame up to the loss must come out right.
localparam int SYNC_ERROR_PLAN[26] = '{0, 1, 0, 2, 0, 3, 0, 0, 3, 3, 3, 0, 0, 1, 2, 0, 3, 3, 3, 3, 1, 1, 1, 1, 0, 0};
localparam int SYNC_LOSS_INDEX   = 19;

function automatic bit [63:0] sync_flips(int unsigned count, int unsigned sync_bits);
  bit [63:0] mask = 0;
  while ($countones(mask) < count) mask[rng.next32() % sync_bits] = 1'b1;
  return mask;
endfunction

task automatic test_sync_errors();
  pcpm_link_t  link = default_link();
  bit [31:0]   status;
  bit [31:0]   last_status;
  bit [31:0]   irq_status;
  bit [31:0]   errors_before;
  bit [31:0]   errors_after;
  int          first_planned;
  int          loss_frame;
  int unsigned found_with_errors = 0;
  int unsigned misses = 0;
  int unsigned flywheel_entries = 0;
  int unsigned lock_returns = 0;
  int unsigned losses = 0;
  int unsigned skipped;
  int unsigned good;
  string       states = "";

  link.clocks_per_symbol = 20.0;
  link.frames_wanted     = 2;
  watchdog_cycles        = cycle + longint'(60_000 * link.clocks_per_symbol);
  run_link(link);

  // Plan from the next frame built
  while (scoreboard.open_frame() || m_axis.tvalid === 1'b1) @(posedge clk);
  first_planned = frames.frame_count;
  foreach (SYNC_ERROR_PLAN[k]) begin
    frames.sync_flip_plan.push_back(sync_flips(SYNC_ERROR_PLAN[k], frames.sync_len));
    if (SYNC_ERROR_PLAN[k] > 2) misses++;
    // The first sync after the loss is found in SEARCH, not counted
    if (SYNC_ERROR_PLAN[k] > 0 && SYNC_ERROR_PLAN[k] <= 2 && k != SYNC_LOSS_INDEX + 1) found_with_errors++;
  end
  loss_frame = first_planned + SYNC_LOSS_INDEX;
  host.write(PCPM_A_CNT_CTRL, 32'h1);
  host.read(PCPM_A_CNT_SYNC_ERR, errors_before);
  host.write(PCPM_A_IRQ_STATUS, 32'hFFF);
  skipped = scoreboard.frames_skipped;
  note($sformatf("symbol %0d: sync errors planned for frames %0d to %0d", tx.symbol_count, first_planned, loss_frame));

  // Frame states until the transmitter is past the plan
  last_status = 32'h0000_0080;
  while (frames.frame_count < first_planned + $size(SYNC_ERROR_PLAN) + 1) begin
    repeat (500) @(posedge clk);
    host.read(PCPM_A_STATUS, status);
    if (status[7:6] != last_status[7:6]) begin
      states = {states, $sformatf(" %0d", status[7:6])};
      note($sformatf("symbol %0d: frame state %0d, last frame out %0d", tx.symbol_count, status[7:6],
                     scoreboard.last_match));
      if (status[7:6] == PCPM_FRM_FLYWHEEL) flywheel_entries++;
      if (status[7:6] == PCPM_FRM_LOCK && last_status[7:6] == PCPM_FRM_FLYWHEEL) lock_returns++;
      if (status[7:6] == PCPM_FRM_SEARCH) losses++;
      if (status[7:6] == PCPM_FRM_SEARCH) begin
        check(scoreboard.last_match >= loss_frame - 1,
              $sformatf("frame SEARCH with frame %0d out, before the fourth miss in frame %0d",
                        scoreboard.last_match, loss_frame));
        check(scoreboard.frames_skipped == skipped,
              $sformatf("%0d frames missing before the loss", scoreboard.frames_skipped - skipped));
      end
    end
    last_status = status;
  end
  host.write(PCPM_A_CNT_CTRL, 32'h1);
  host.read(PCPM_A_CNT_SYNC_ERR, errors_after);
  host.read(PCPM_A_IRQ_STATUS, irq_status);
  note($sformatf("frame states after the plan start:%s", states));
  note($sformatf("CNT_SYNC_ERR +%0d for %0d syncs found with errors in CHECK, LOCK or FLYWHEEL and %0d missed",
                 errors_after - errors_before, found_with_errors, misses));
  check(flywheel_entries == 3 && lock_returns == 2 && losses == 1,
        $sformatf("%0d FLYWHEEL entries, %0d returns to LOCK and %0d losses, 3, 2 and 1 wanted", flywheel_entries,
                  lock_returns, losses));
  check(last_status[7:6] == PCPM_FRM_LOCK, $sformatf("LOCK again through syncs with one error, state %0d",
                                                     last_status[7:6]));
  check(irq_status[PCPM_IRQ_FRAME_LOSS], "FRAME_LOSS after the fourth miss");
  check(errors_after - errors_before == found_with_errors,
        $sformatf("CNT_SYNC_ERR +%0d, %0d syncs found with bit errors", errors_after - errors_before,
                  found_with_errors));
  check(scoreboard.frames_bad == 0 && scoreboard.byte_errors == 0,
        $sformatf("%0d bad frames, %0d byte errors", scoreboard.frames_bad, scoreboard.byte_errors));

  // Lock again
  good = scoreboard.frames_ok;
  while (scoreboard.frames_ok < good + 2 && cycle < watchdog_cycles - 50_000) @(posedge clk);
  check(scoreboard.frames_ok >= good + 2, "good frames after the frame loss");
endtask

// ============================================================================
// Capture ARM next to the soft reset
// ============================================================================
// INPUT tap, software trigger only. An ARM followed at once by SOFT_RST must
// leave the capture IDLE, and so must an ARM written while the datapath is
// held in reset, whose pulse meets a unit in reset. An ARM written in the
// first write after SOFT_RST is cleared pulses in cycle A+3 of the clearing
// write, the first cycle out of reset, and must arm the capture.
task automatic cap_state_is(bit [1:0] wanted, string what);
  bit [31:0] data;
  host.read(PCPM_A_CAP_STATUS, data);
  check(data[1:0] == wanted, $sformatf("%s: capture state %0d, %0d wanted", what, data[1:0], wanted));
endtask

task automatic test_cap_soft();
  pcpm_link_t link = default_link();
  bit [31:0]  data;
  int         offset;

  link.clocks_per_symbol = 20.0;
  setup_link(link);
  apply_reset();
  @(posedge clk);
  program_link(link);
  host.write(PCPM_A_CAP_CFG, 32'h0010_0000);
  host.write(PCPM_A_CTRL, 32'h1);
  source.enabled = 1;
  repeat (2000 + rng.next32() % 200) @(posedge clk);

  // ARM, then SOFT_RST in the next write
  host.write(PCPM_A_CAP_CTRL, 32'h1);
  host.write(PCPM_A_CTRL, 32'h3);
  repeat (20) @(posedge clk);
  cap_state_is(2'd0, "ARM followed by SOFT_RST, in reset");
  host.write(PCPM_A_CTRL, 32'h1);
  repeat (20) @(posedge clk);
  cap_state_is(2'd0, "ARM followed by SOFT_RST, after the release");

  // ARM while held in reset
  host.write(PCPM_A_CTRL, 32'h3);
  repeat (20 + rng.next32() % 20) @(posedge clk);
  host.write(PCPM_A_CAP_CTRL, 32'h1);
  repeat (20) @(posedge clk);
  cap_state_is(2'd0, "ARM in soft reset, in reset");

  // ARM in the first write after the release
  host.write(PCPM_A_CTRL, 32'h1);
  mark_access();
  host.write(PCPM_A_CAP_CTRL, 32'h1);
  check(cycle_offset() == 2, $sformatf("ARM written in A+%0d of the release, A+2 wanted", cycle_offset()));
  cap_state_is(2'd0, "ARM in soft reset, after the release");
  cap_state_is(2'd1, "ARM pulsed in the first cycle out of reset");

  // A capture still runs
  host.write(PCPM_A_CAP_CTRL, 32'h2);
  repeat (4000) @(posedge clk);
  cap_state_is(2'd3, "software trigger after the release");
  read_at(PCPM_A_CAP_DATA, data, offset);
  check(host.last_waits == 2, $sformatf("CAP_DATA read in DONE with %0d wait states", host.last_waits));
endtask

// ============================================================================
// Framing of delivered random frames
// ============================================================================
// At 30 dB, where a locked link makes no bit errors, every delivered frame
// must start with tuser, end with tlast, hold at most FRAME_LEN / 8 bytes
// and equal the start of a sent frame byte for byte (interface
// specification, sections Byte output and Data patterns). A frame that
// does not is placed at its best bit alignment in the last eight frames
// sent and reported with its distance from the nearest frame start.
int unsigned framing_frames;
int unsigned framing_misframed;
int unsigned framing_wrong;
int unsigned framing_long;
int unsigned framing_unstarted;

function automatic bit sent_stream_bit(int frame, int position);
  return frames.frames[frame][position / 8][7 - position % 8];
endfunction

function automatic void place_in_stream(byte unsigned got[$], output int frame, output int offset,
                                        output int errors);
  int last   = frames.frames.size() - 1;
  int first  = (last > 7) ? last - 7 : 0;
  int length = frames.frame_len;
  int total  = (last - first + 1) * length;
  int bits   = 8 * got.size();
  errors = bits + 1;
  frame  = first;
  offset = 0;
  for (int s = 0; s + bits <= total; s++) begin
    int count = 0;
    for (int i = 0; i < bits && count < errors; i++) begin
      int j = s + i;
      count += got[i / 8][7 - i % 8] != sent_stream_bit(first + j / length, j % length);
    end
    if (count < errors) begin
      errors = count;
      frame  = first + s / length;
      offset = s % length;
    end
  end
endfunction

function automatic void judge_framing(byte unsigned got[$], bit started);
  int length = frames.frame_len / 8;
  int last   = frames.frames.size() - 1;
  int frame;
  int offset;
  int errors;
  bit exact  = 0;
  framing_frames++;
  if (!started) begin
    framing_unstarted++;
    note($sformatf("delivered frame %0d at symbol %0d: %0d bytes without tuser on the first", framing_frames,
                   tx.symbol_count, got.size()));
  end
  if (got.size() > length) begin
    framing_long++;
    note($sformatf("delivered frame %0d at symbol %0d: %0d bytes, %0d at most", framing_frames, tx.symbol_count,
                   got.size(), length));
  end
  for (int k = last; k >= 0 && k >= last - 7 && !exact; k--) begin
    bit same = got.size() <= frames.frames[k].size();
    for (int b = 0; b < got.size() && same; b++) same = got[b] == frames.frames[k][b];
    exact = same;
  end
  if (exact || got.size() == 0) return;
  place_in_stream(got, frame, offset, errors);
  if (offset != 0) begin
    framing_misframed++;
    note($sformatf("delivered frame %0d at symbol %0d: %0d bytes starting %0d bits into sent frame %0d (%0d bits from the nearest frame start) with %0d bit errors there",
                   framing_frames, tx.symbol_count, got.size(), offset, frame,
                   (offset < frames.frame_len - offset) ? offset : frames.frame_len - offset, errors));
  end else begin
    framing_wrong++;
    note($sformatf("delivered frame %0d at symbol %0d: %0d bytes framed on sent frame %0d with %0d bit errors",
                   framing_frames, tx.symbol_count, got.size(), frame, errors));
  end
endfunction

task automatic watch_framing();
  byte unsigned got[$];
  bit           open    = 0;
  bit           started = 0;
  forever begin
    @(posedge clk);
    if (m_axis.tvalid === 1'b1 && m_axis.tready === 1'b1) begin
      if (m_axis.tuser) begin
        if (open) judge_framing(got, started);
        got.delete();
        open    = 1;
        started = 1;
      end else if (!open) begin
        open    = 1;
        started = 0;
      end
      got.push_back(m_axis.tdata);
      if (m_axis.tlast) begin
        judge_framing(got, started);
        got.delete();
        open = 0;
      end
    end
  end
endtask

// ============================================================================
// Lock without checks on a copy of the sync pattern
// ============================================================================
// Random frames at 30 dB under SYNC_CFG tolerance 1, no checks and 3
// flywheel misses, the symbol timing, carrier phase, index phase and
// payload start drawn from the seed. Once two right frames are out, one frame carries a copy of
// the sync pattern at a seeded payload bit from 256 to 960, and a frame
// commit (flywheel 3 to 2) restarts frame search once that frame's pattern
// has passed the frame synchronizer, as its eighth byte leaves the port,
// and before its copy has. SEARCH then meets the copy before the next
// pattern. No delivered frame may be misframed against the sent frames, nor
// carry a wrong byte, and two right frames sent after the copy must come
// out within 6,000 symbols of the commit (a commit in TRACK, use case 4).
task automatic test_nocheck_copy();
  pcpm_link_t      link          = default_link();
  pcpm_rng         copy_rng      = new(seed + 23);
  bit [31:0]       cfg_nocheck   = 32'h0300_0120;
  bit [31:0]       cfg_committed = 32'h0200_0120;
  bit [31:0]       status;
  bit [31:0]       last_status;
  int unsigned     ok;
  int unsigned     good          = 0;
  int              copy_frame;
  int              copy_bit;
  int unsigned     bytes_out;
  int unsigned     clocks;
  longint unsigned commit_symbol;

  link.clocks_per_symbol = 20.0;
  link.frames_wanted     = 2;
  link                   = link_overrides(link);
  watchdog_cycles        = longint'(30_000 * link.clocks_per_symbol) + 200_000;
  setup_link(link);
  seed_trial_start();
  apply_reset();
  @(posedge clk);
  program_link(link);
  host.write(PCPM_A_SYNC_CFG, cfg_nocheck);
  host.write(PCPM_A_COMMIT, 32'h1);
  model.commit();
  host.write(PCPM_A_IRQ_ENABLE, 32'h0000_00FF);
  host.write(PCPM_A_CTRL, 32'h0000_0001);
  source.enabled = 1;
  fork
    watch_framing();
  join_none

  wait_frames(link.frames_wanted, longint'(12_000 * link.clocks_per_symbol), status);
  check(scoreboard.frames_ok >= link.frames_wanted,
        $sformatf("%0d right frames before the copy, %0d wanted: %s", scoreboard.frames_ok, link.frames_wanted,
                  status_text(status)));
  if (scoreboard.frames_ok < link.frames_wanted) return;

  // The copy goes into the frame after the next one built
  copy_bit   = 256 + int'(copy_rng.next32() % 705);
  copy_frame = frames.frame_count + 1;
  frames.copy_plan.push_back(-1);
  frames.copy_plan.push_back(copy_bit);
  note($sformatf("symbol %0d: frame %0d carries a copy of the pattern at payload bit %0d", tx.symbol_count,
                 copy_frame, copy_bit));

  // Its eighth byte out, then the frame commit
  clocks = 0;
  while (!(scoreboard.last_match == copy_frame - 1 && scoreboard.open_frame() && sink.byte_in_frame >= 8) &&
         clocks < 2_000 * link.clocks_per_symbol) begin
    @(posedge clk);
    clocks++;
  end
  check(scoreboard.last_match == copy_frame - 1 && scoreboard.open_frame(),
        $sformatf("frame %0d coming out ahead of the commit, last frame out %0d", copy_frame,
                  scoreboard.last_match));
  bytes_out = sink.byte_in_frame;
  host.write(PCPM_A_SYNC_CFG, cfg_committed);
  host.write(PCPM_A_COMMIT, 32'h1);
  do begin
    host.read(PCPM_A_STATUS, status);
  end while (status[PCPM_ST_COMMIT_PEND]);
  model.commit();
  commit_symbol = tx.symbol_count;
  note($sformatf("symbol %0d: frame commit taken with %0d bytes of frame %0d out, the copy at bit %0d",
                 commit_symbol, bytes_out, copy_frame, copy_bit));
  check(8 * (bytes_out + 2) + 32 <= copy_bit,
        $sformatf("testbench: commit with %0d bytes out, too close to the copy at bit %0d", bytes_out, copy_bit));

  // Right frames sent after the copy, with the frame states on the way
  last_status = status;
  ok          = scoreboard.frames_ok;
  while (good < 2 && tx.symbol_count < commit_symbol + 6000) begin
    repeat (40) @(posedge clk);
    host.read(PCPM_A_STATUS, status);
    if (status[7:6] != last_status[7:6] || status[2:0] != last_status[2:0] ||
        status[PCPM_ST_FRM_HELD] != last_status[PCPM_ST_FRM_HELD])
      note($sformatf("symbol %0d: %s held %b, last frame out %0d", tx.symbol_count, status_text(status),
                     status[PCPM_ST_FRM_HELD], scoreboard.last_match));
    last_status = status;
    if (scoreboard.frames_ok != ok) begin
      if (scoreboard.last_match > copy_frame) good++;
      ok = scoreboard.frames_ok;
    end
  end
  check(good >= 2, $sformatf("%0d right frames sent after the copy out within 6,000 symbols of the commit, 2 wanted",
                             good));
  note($sformatf("symbol %0d: %0d frames delivered, %0d misframed, %0d with wrong bits, %0d without tuser, %0d too long, %s",
                 tx.symbol_count, framing_frames, framing_misframed, framing_wrong, framing_unstarted, framing_long,
                 scoreboard.summary()));
  check(framing_misframed == 0 && framing_unstarted == 0 && framing_long == 0,
        $sformatf("%0d of %0d delivered frames misframed against the sent frames, %0d without tuser, %0d too long",
                  framing_misframed, framing_frames, framing_unstarted, framing_long));
  check(framing_wrong == 0, $sformatf("%0d of %0d delivered frames with wrong bits at 30 dB", framing_wrong,
                                      framing_frames));
  check(scoreboard.framing_errors == 0, $sformatf("%0d framing errors", scoreboard.framing_errors));
endtask
