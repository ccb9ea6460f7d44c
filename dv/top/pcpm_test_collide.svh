// ============================================================================
// pcpm_test_collide.svh : collisions, counters, interrupts and commit timing
// ============================================================================

// ============================================================================
// Cycle placement
// ============================================================================
// Write with its access phase in cycle A + offset
task automatic write_at(bit [11:0] addr, bit [31:0] data, int offset, string what);
  while (cycle_offset() < offset - 2) @(posedge clk);
  host.write(addr, data);
  check(cycle_offset() == offset, $sformatf("%s: write placed in A+%0d, A+%0d wanted", what, cycle_offset(),
                                            offset));
endtask

// Read with its setup phase in cycle A + offset
task automatic read_setup_at(bit [11:0] addr, int offset, output bit [31:0] data, input string what);
  while (cycle_offset() < offset - 1) @(posedge clk);
  host.read(addr, data);
  check(setup_offset() == offset, $sformatf("%s: read set up in A+%0d, A+%0d wanted", what, setup_offset(),
                                            offset));
endtask

// First cycle, as an offset from A, in which irq is seen high
int  irq_rise = -1;
bit  irq_watch;

task automatic irq_monitor();
  forever begin
    @(posedge clk);
    if (irq_watch && irq_rise < 0 && irq === 1'b1) irq_rise = cycle_offset();
  end
endtask

function automatic void irq_arm();
  irq_rise  = -1;
  irq_watch = 1;
endfunction

// Poll a status register back to back from A+3 until a field reads set,
// then judge the rise of irq against the first poll that saw it. With the
// IRQ_STATUS bit set lag cycles after the field, irq rises lag cycles
// after the setup cycle of that poll or of the next one. The specification
// sets OVERFLOW with its field (lag 0), and CAP_DONE, PN_SYNC, LOCK and
// FRAME_LOCK one cycle after theirs (lag 1).
localparam int IRQ_LAG_WITH  = 0;
localparam int IRQ_LAG_STATE = 1;

task automatic status_against_irq(bit [11:0] addr, bit [31:0] mask, string what, output int late,
                                  input int lag, input int limit = 4000);
  bit [31:0] data;
  int        first = -1;
  int        polls = 0;
  late = 0;
  while (cycle_offset() < 2) @(posedge clk);
  do begin
    host.read(addr, data);
    polls++;
    if ((data & mask) == mask) first = setup_offset();
  end while (first < 0 && polls < limit);
  repeat (4) @(posedge clk);
  irq_watch = 0;
  check(first > 0, $sformatf("%s: field not set after %0d polls", what, polls));
  if (first > 0 && irq_rise != first + lag && irq_rise != first + lag + 1) late = 1;
  check(irq_rise == first + lag || irq_rise == first + lag + 1,
        $sformatf("%s: field first read set up in A+%0d, irq high from A+%0d, A+%0d or A+%0d wanted", what,
                  first, irq_rise, first + lag, first + lag + 1));
endtask

// ============================================================================
// Shadow writes around cycle L
// ============================================================================
// The CIC factor that is active is measured on the RSMP tap: a capture of
// POST words takes about 1.25 R POST input samples at the reset Farrow
// step, so factors of 1 and 8 are told apart with a wide margin.
localparam int COLLIDE_POST = 64;

task automatic active_cic(output int unsigned factor, input string what);
  longint unsigned start;
  bit [31:0]       status;
  int unsigned     polls = 0;
  int unsigned     samples;

  host.write(PCPM_A_CAP_CFG, cap_cfg_word(PCPM_TAP_RSMP, PCPM_TRIG_SOFTWARE, COLLIDE_POST));
  host.write(PCPM_A_CAP_CTRL, 32'h1 << PCPM_CAP_ARM);
  @(negedge clk);
  source.enabled = 1;
  repeat (200) @(posedge clk);
  start = source.sent_count;
  host.write(PCPM_A_CAP_CTRL, 32'h1 << PCPM_CAP_TRIGGER);
  do begin
    repeat (16) @(posedge clk);
    host.read(PCPM_A_CAP_STATUS, status);
    polls++;
  end while (status[1:0] != PCPM_CAP_DONE && polls < 2000);
  samples = int'(source.sent_count - start);
  @(negedge clk);
  source.enabled = 0;
  repeat (300) @(posedge clk);
  check(status[1:0] == PCPM_CAP_DONE, $sformatf("%s: RSMP capture not done after %0d samples", what, samples));
  factor = (samples < 3 * COLLIDE_POST) ? 1 : (samples > 6 * COLLIDE_POST) ? 8 : 0;
  note($sformatf("%s: %0d RSMP words after %0d input samples, CIC factor %0d", what, COLLIDE_POST, samples,
                 factor));
endtask

task automatic collide_commit();
  bit [31:0]   data;
  int unsigned factor;
  int          timeout;

  setup_link(default_link());
  seed_payload_start();
  source.fifo_mode = 1;
  apply_reset();
  @(posedge clk);
  repeat (4) @(posedge clk);
  host.write(PCPM_A_IRQ_STATUS, 32'hFFF);
  active_cic(factor, "reset RATE");
  check(factor == 1, $sformatf("reset RATE: CIC factor %0d, 1 wanted", factor));

  // Write completed in L-1: loaded by the commit
  host.write(PCPM_A_CTRL, 32'h1 << PCPM_CTRL_ENABLE);
  repeat (50) @(posedge clk);
  timeout = 12 + int'(rng.next32() % 30);
  commit_start(timeout);
  write_at(PCPM_A_RATE, 32'd8, timeout - 1, "RATE in L-1");
  commit_read_at(timeout + 1, 1'b0, "RATE in L-1");
  host.write(PCPM_A_CTRL, 32'h0);
  repeat (20) @(posedge clk);
  active_cic(factor, "RATE written in L-1");
  check(factor == 8, $sformatf("RATE written in A+%0d = L-1: CIC factor %0d, 8 wanted", timeout - 1, factor));

  // Write in cycle L: the commit loads the shadow from before it
  host.write(PCPM_A_CTRL, 32'h1 << PCPM_CTRL_ENABLE);
  repeat (50) @(posedge clk);
  timeout = 12 + int'(rng.next32() % 30);
  commit_start(timeout);
  write_at(PCPM_A_RATE, 32'd1, timeout, "RATE in L");
  commit_read_at(timeout + 1, 1'b0, "RATE in L");
  host.read_check(PCPM_A_RATE, 32'd1, 32'hFFFF_FFFF, "RATE in L: shadow");
  host.write(PCPM_A_CTRL, 32'h0);
  repeat (20) @(posedge clk);
  active_cic(factor, "RATE written in L");
  check(factor == 8, $sformatf("RATE written in A+%0d = L: CIC factor %0d, the old 8 wanted", timeout, factor));

  // The next commit takes the value written in L
  host.write(PCPM_A_COMMIT, 32'h1);
  repeat (4) @(posedge clk);
  active_cic(factor, "next commit");
  check(factor == 1, $sformatf("next commit after a write in L: CIC factor %0d, 1 wanted", factor));

  // Committed in the soft reset: in force after the release
  host.write(PCPM_A_CTRL, 32'h1 << PCPM_CTRL_SOFT_RST);
  repeat (6) @(posedge clk);
  host.write(PCPM_A_RATE, 32'd8);
  host.write(PCPM_A_COMMIT, 32'h1);
  repeat (4) @(posedge clk);
  host.write(PCPM_A_CTRL, 32'h0);
  repeat (10) @(posedge clk);
  active_cic(factor, "RATE committed in the soft reset");
  check(factor == 8, $sformatf("RATE committed in the soft reset: CIC factor %0d, 8 wanted", factor));
  host.write(PCPM_A_RATE, 32'd1);
  host.write(PCPM_A_COMMIT, 32'h1);
  repeat (4) @(posedge clk);

  // COMMIT with its byte strobe low arms nothing
  host.write(PCPM_A_IRQ_STATUS, 32'hFFF);
  host.write(PCPM_A_COMMIT, 32'h1, 4'hE);
  mark_access();
  commit_read_at(1, 1'b0, "COMMIT with its strobe low");
  repeat (4) @(posedge clk);
  host.read_check(PCPM_A_IRQ_STATUS, 32'h0, 32'h1 << PCPM_IRQ_COMMIT_DONE, "COMMIT with its strobe low");

  // IDLE and soft reset: COMMIT and STATUS.COMMIT_PEND read 1 in A+1, 0 in A+2
  for (int in_reset = 0; in_reset < 2; in_reset++) begin
    string what = in_reset ? "commit in soft reset" : "commit in IDLE";
    for (int probe = 1; probe <= 2; probe++) begin
      host.write(PCPM_A_CTRL, in_reset ? (32'h1 << PCPM_CTRL_SOFT_RST) : 32'h0);
      repeat (6) @(posedge clk);
      host.write(PCPM_A_COMMIT, 32'h1);
      mark_access();
      commit_read_at(probe, probe == 1, what);
      repeat (4) @(posedge clk);
      host.write(PCPM_A_COMMIT, 32'h1);
      mark_access();
      read_setup_at(PCPM_A_STATUS, probe, data, what);
      check(data[PCPM_ST_COMMIT_PEND] == (probe == 1),
            $sformatf("%s: STATUS.COMMIT_PEND %b in A+%0d", what, data[PCPM_ST_COMMIT_PEND], probe));
    end
  end
  host.write(PCPM_A_CTRL, 32'h0);
  repeat (6) @(posedge clk);

  // Timeout: STATUS.COMMIT_PEND 1 in A+N, 0 in A+N+1
  host.write(PCPM_A_CTRL, 32'h1 << PCPM_CTRL_ENABLE);
  repeat (20) @(posedge clk);
  timeout = 5 + int'(rng.next32() % 30);
  for (int probe = timeout; probe <= timeout + 1; probe++) begin
    commit_start(timeout);
    read_setup_at(PCPM_A_STATUS, probe, data, "COMMIT_PEND by timeout");
    check(data[PCPM_ST_COMMIT_PEND] == (probe == timeout),
          $sformatf("timeout %0d: STATUS.COMMIT_PEND %b in A+%0d", timeout, data[PCPM_ST_COMMIT_PEND], probe));
    repeat (timeout + 4) @(posedge clk);
  end
  host.write(PCPM_A_CTRL, 32'h0);
  repeat (6) @(posedge clk);

  // COMMIT set up just after SOFT_RST: datapath in reset from A, done in A+2
  for (int probe = 1; probe <= 2; probe++) begin
    host.write(PCPM_A_COMMIT_TIMEOUT, 32'h00FF_FFFF);
    host.write(PCPM_A_CTRL, 32'h1 << PCPM_CTRL_ENABLE);
    repeat (20) @(posedge clk);
    host.write(PCPM_A_CTRL, (32'h1 << PCPM_CTRL_ENABLE) | (32'h1 << PCPM_CTRL_SOFT_RST));
    host.write(PCPM_A_COMMIT, 32'h1);
    mark_access();
    commit_read_at(probe, probe == 1, "COMMIT written two cycles after SOFT_RST");
    host.write(PCPM_A_CTRL, 32'h0);
    repeat (8) @(posedge clk);
  end

  // Pending commit, then SOFT_RST in A: reset from A+2, so L = A+2
  for (int probe = 2; probe <= 3; probe++) begin
    host.write(PCPM_A_CTRL, 32'h1 << PCPM_CTRL_ENABLE);
    repeat (20) @(posedge clk);
    host.write(PCPM_A_COMMIT, 32'h1);
    repeat (10) @(posedge clk);
    host.write(PCPM_A_CTRL, (32'h1 << PCPM_CTRL_ENABLE) | (32'h1 << PCPM_CTRL_SOFT_RST));
    mark_access();
    commit_read_at(probe, probe == 2, "commit pending when SOFT_RST is set");
    host.write(PCPM_A_CTRL, 32'h0);
    repeat (8) @(posedge clk);
  end
  host.write(PCPM_A_COMMIT_TIMEOUT, PCPM_R_COMMIT_TIMEOUT);
  enable_probe();
endtask

// The cycle in which STATUS.ACQ_STATE follows CTRL.ENABLE is not specified,
// so it is printed. The state must follow within 4 cycles.
task automatic enable_probe();
  bit [31:0] data;
  int        seen;
  for (int enable = 1; enable >= 0; enable--) begin
    seen = -1;
    for (int probe = 1; probe <= 4 && seen < 0; probe++) begin
      host.write(PCPM_A_CTRL, enable ? 32'h0 : 32'h1);
      repeat (20) @(posedge clk);
      host.write(PCPM_A_CTRL, 32'(enable));
      mark_access();
      read_setup_at(PCPM_A_STATUS, probe, data, "ACQ_STATE after ENABLE");
      if (data[2:0] == (enable ? PCPM_ACQ_SEARCH : PCPM_ACQ_IDLE)) seen = probe;
    end
    note($sformatf("CTRL.ENABLE written %0d in A: ACQ_STATE first read as %s in A+%0d", enable,
                   enable ? "SEARCH" : "IDLE", seen));
    check(seen > 0, $sformatf("ENABLE %0d: ACQ_STATE not changed by A+4", enable));
  end
  host.write(PCPM_A_CTRL, 32'h0);
  repeat (6) @(posedge clk);
endtask

// ============================================================================
// Interrupt timing
// ============================================================================
task automatic cap_done_event();
  host.write(PCPM_A_CAP_CTRL, 32'h1 << PCPM_CAP_ARM);
  host.write(PCPM_A_CAP_CTRL, 32'h1 << PCPM_CAP_STOP);
  repeat (3) @(posedge clk);
endtask

// irq must be high at A+1 and low from A+2 after the write that clears
// the last pair, and high throughout after one that leaves a pair
task automatic irq_fall_at(bit [11:0] addr, bit [31:0] data, bit [3:0] strb, bit falls, string what);
  host.write(addr, data, strb);
  mark_access();
  @(posedge clk);
  check(irq === 1'b1, $sformatf("%s: irq %b in A+1, 1 wanted", what, irq));
  for (int k = 2; k <= 6; k++) begin
    @(posedge clk);
    check(irq === !falls, $sformatf("%s: irq %b in A+%0d, %b wanted", what, irq, k, !falls));
  end
endtask

task automatic collide_irq();
  bit [31:0] data;
  int        seen_set;
  int        rise_offset;

  apply_reset();
  @(posedge clk);
  repeat (4) @(posedge clk);
  fork
    irq_monitor();
  join_none

  // COMMIT_DONE of an IDLE commit: irq rises one cycle after the bit reads 1
  host.write(PCPM_A_IRQ_ENABLE, 32'h1 << PCPM_IRQ_COMMIT_DONE);
  seen_set = -1;
  for (int probe = 1; probe <= 4 && seen_set < 0; probe++) begin
    host.write(PCPM_A_IRQ_STATUS, 32'hFFF);
    repeat (3) @(posedge clk);
    host.write(PCPM_A_COMMIT, 32'h1);
    mark_access();
    irq_arm();
    read_setup_at(PCPM_A_IRQ_STATUS, probe, data, "COMMIT_DONE probe");
    if (data[PCPM_IRQ_COMMIT_DONE]) seen_set = probe;
    repeat (8) @(posedge clk);
    rise_offset = irq_rise;
  end
  irq_watch = 0;
  note($sformatf("IDLE commit in A: COMMIT_DONE first read set up in A+%0d, irq high from A+%0d", seen_set,
                 rise_offset));
  check(seen_set == 2 || seen_set == 3, $sformatf("IDLE commit: COMMIT_DONE first read in A+%0d", seen_set));
  check(rise_offset == seen_set + 1,
        $sformatf("IDLE commit: irq high from A+%0d, COMMIT_DONE read from A+%0d", rise_offset, seen_set));

  // By timeout the bit reads 1 from the same offset after L
  host.write(PCPM_A_CTRL, 32'h1 << PCPM_CTRL_ENABLE);
  repeat (20) @(posedge clk);
  begin
    int timeout = 4 + int'(rng.next32() % 40);
    for (int probe = timeout + seen_set - 2; probe <= timeout + seen_set - 1; probe++) begin
      host.write(PCPM_A_IRQ_STATUS, 32'hFFF);
      commit_start(timeout);
      read_setup_at(PCPM_A_IRQ_STATUS, probe, data, "COMMIT_DONE by timeout");
      check(data[PCPM_IRQ_COMMIT_DONE] == (probe == timeout + seen_set - 1),
            $sformatf("timeout %0d: COMMIT_DONE %b in A+%0d, first expected in A+%0d as in IDLE", timeout,
                      data[PCPM_IRQ_COMMIT_DONE], probe, timeout + seen_set - 1));
      repeat (timeout + 6) @(posedge clk);
    end
  end
  host.write(PCPM_A_CTRL, 32'h0);
  repeat (6) @(posedge clk);

  // IRQ_ENABLE cleared: irq falls in A+2
  irq_fall_at(PCPM_A_IRQ_ENABLE, 32'h0, 4'hF, 1'b1, "IRQ_ENABLE cleared");

  // Two pairs: clearing one keeps irq, clearing the last drops it
  host.write(PCPM_A_IRQ_ENABLE, (32'h1 << PCPM_IRQ_COMMIT_DONE) | (32'h1 << PCPM_IRQ_CAP_DONE));
  cap_done_event();
  host.read_check(PCPM_A_IRQ_STATUS, (32'h1 << PCPM_IRQ_COMMIT_DONE) | (32'h1 << PCPM_IRQ_CAP_DONE), 32'hFFF,
                  "COMMIT_DONE and CAP_DONE set");
  irq_fall_at(PCPM_A_IRQ_STATUS, 32'h1 << PCPM_IRQ_COMMIT_DONE, 4'hF, 1'b0, "W1C of one of two pairs");
  irq_fall_at(PCPM_A_IRQ_STATUS, 32'h1 << PCPM_IRQ_CAP_DONE, 4'hD, 1'b0, "W1C with its strobe low");
  irq_fall_at(PCPM_A_IRQ_ENABLE, 32'h1 << PCPM_IRQ_COMMIT_DONE, 4'hF, 1'b1, "enable of the last pair cleared");

  // Status and irq persist through the soft reset
  host.write(PCPM_A_IRQ_ENABLE, 32'h1 << PCPM_IRQ_CAP_DONE);
  repeat (3) @(posedge clk);
  irq_fall_at(PCPM_A_CTRL, 32'h1 << PCPM_CTRL_SOFT_RST, 4'hF, 1'b0, "soft reset set");
  host.read_check(PCPM_A_IRQ_STATUS, 32'h1 << PCPM_IRQ_CAP_DONE, 32'hFFF, "IRQ_STATUS in the soft reset");
  irq_fall_at(PCPM_A_CTRL, 32'h0, 4'hF, 1'b0, "soft reset cleared");

  // Enable after the status bit: irq from A+2
  irq_fall_at(PCPM_A_IRQ_STATUS, 32'hFFF, 4'hF, 1'b1, "W1C of the last pair");
  host.write(PCPM_A_IRQ_ENABLE, 32'h0);
  host.write(PCPM_A_CAP_CTRL, 32'h1 << PCPM_CAP_ARM);
  host.write(PCPM_A_CAP_CTRL, 32'h1 << PCPM_CAP_STOP);
  host.write(PCPM_A_IRQ_ENABLE, 32'h1 << PCPM_IRQ_CAP_DONE);
  mark_access();
  irq_arm();
  repeat (6) @(posedge clk);
  irq_watch = 0;
  check(irq_rise == 2, $sformatf("enable after CAP_DONE: irq high from A+%0d, A+2 wanted", irq_rise));

  // Chip reset holds irq low
  #(pcpm_clock_period * 0.3);
  rst_n = 1'b0;
  model.reset();
  repeat (3) @(posedge clk);
  check(irq === 1'b0, "irq low in the chip reset");
  rst_n <= 1'b1;
  repeat (6) @(posedge clk);
  check(irq === 1'b0, "irq low after the chip reset");
  host.read_check(PCPM_A_IRQ_STATUS, 32'h0, 32'hFFF, "IRQ_STATUS after the chip reset");
endtask

// ============================================================================
// Counter snapshot and clear
// ============================================================================
// The same seeded input is sent twice from the chip reset, once with
// SNAPSHOT and CLEAR written together every few cycles through the impulse
// bursts and once with no counter write until the input has stopped. The
// snapshots of the first run must add up to the count of the second, so
// that no event is lost or counted twice whatever cycle it meets.
localparam int COLLIDE_BURSTS = 20;

task automatic counter_run(bit busy, int unsigned burst_length, output longint unsigned impulses,
                           output longint unsigned blanked, output int unsigned writes);
  pcpm_link_t      link = default_link();
  pcpm_rng         noise_rng;
  longint unsigned first;
  bit [31:0]       data;
  int unsigned     gap;
  pcpm_rng         gap_rng = new(seed + 41);

  apply_reset();
  @(posedge clk);
  repeat (4) @(posedge clk);
  frames                 = new();
  tx                     = new(frames);
  noise_rng              = new(seed + 31);
  channel                = new(tx, noise_rng);
  channel.sample_w       = SAMPLE_W;
  channel.impulse_rng    = new(seed + 37);
  source.channel         = channel;
  setup_link(link);
  seed_payload_start();
  channel.impulse_period = 800;
  channel.impulse_start  = 400;
  channel.impulse_length = burst_length;
  channel.impulse_db     = 20.0;
  source.fifo_mode       = 1;
  impulses               = 0;
  blanked                = 0;
  writes                 = 0;

  @(negedge clk);
  source.enabled = 1;
  first = source.sent_count;
  while (source.sent_count - first < 800 * COLLIDE_BURSTS) begin
    if (busy) begin
      host.write(PCPM_A_CNT_CTRL, 32'h3);
      host.read(PCPM_A_CNT_IMPULSE, data);
      impulses += data;
      host.read(PCPM_A_CNT_BLANKED, data);
      blanked += data;
      writes++;
    end else begin
      host.read(PCPM_A_CNT_BLANKED, data);
      check(data == 0, $sformatf("CNT_BLANKED reads %0d with no snapshot taken", data));
    end
    gap = gap_rng.next32() % 6;
    repeat (gap) @(posedge clk);
  end
  @(negedge clk);
  source.enabled = 0;
  repeat (2000) @(posedge clk);

  host.write(PCPM_A_CNT_CTRL, busy ? 32'h3 : 32'h1);
  host.read(PCPM_A_CNT_IMPULSE, data);
  impulses += data;
  host.read(PCPM_A_CNT_BLANKED, data);
  blanked += data;
endtask

task automatic collide_counters();
  longint unsigned impulses[2];
  longint unsigned blanked[2];
  int unsigned     writes[2];
  int unsigned     burst_length = 30 + rng.next32() % 40;
  bit [31:0]       data;

  watchdog_cycles = 3_000_000;
  counter_run(1'b1, burst_length, impulses[0], blanked[0], writes[0]);
  counter_run(1'b0, burst_length, impulses[1], blanked[1], writes[1]);
  note($sformatf("bursts of %0d samples: %0d SNAPSHOT and CLEAR writes sum to %0d impulse runs and %0d blanked samples, one final snapshot reads %0d and %0d",
                 burst_length, writes[0], impulses[0], blanked[0], impulses[1], blanked[1]));
  check(impulses[1] >= COLLIDE_BURSTS && blanked[1] >= COLLIDE_BURSTS * burst_length / 2,
        $sformatf("%0d impulse runs and %0d blanked samples from %0d bursts", impulses[1], blanked[1],
                  COLLIDE_BURSTS));
  check(writes[0] > 1000, $sformatf("%0d SNAPSHOT and CLEAR writes", writes[0]));
  check(impulses[0] == impulses[1], $sformatf("CNT_IMPULSE: %0d over the snapshots, %0d in one", impulses[0],
                                              impulses[1]));
  check(blanked[0] == blanked[1], $sformatf("CNT_BLANKED: %0d over the snapshots, %0d in one", blanked[0],
                                            blanked[1]));

  // CLEAR with its byte strobe low clears nothing
  host.write(PCPM_A_CNT_CTRL, 32'h3, 4'hE);
  host.write(PCPM_A_CNT_CTRL, 32'h1);
  host.read_check(PCPM_A_CNT_BLANKED, 32'(blanked[1]), 32'hFFFF_FFFF, "CLEAR with its strobe low");

  // CLEAR leaves the snapshots, the next SNAPSHOT reads the cleared counters
  host.write(PCPM_A_CNT_CTRL, 32'h2);
  host.read_check(PCPM_A_CNT_BLANKED, 32'(blanked[1]), 32'hFFFF_FFFF, "snapshot after CLEAR alone");
  host.read_check(PCPM_A_CNT_IMPULSE, 32'(impulses[1]), 32'hFFFF_FFFF, "snapshot after CLEAR alone");
  host.write(PCPM_A_CNT_CTRL, 32'h1, 4'hE);
  host.read_check(PCPM_A_CNT_BLANKED, 32'(blanked[1]), 32'hFFFF_FFFF, "SNAPSHOT with its strobe low");
  host.write(PCPM_A_CNT_CTRL, 32'h1);
  host.read_check(PCPM_A_CNT_BLANKED, 32'h0, 32'hFFFF_FFFF, "SNAPSHOT after CLEAR");
  host.read_check(PCPM_A_CNT_IMPULSE, 32'h0, 32'hFFFF_FFFF, "SNAPSHOT after CLEAR");

  // The chip reset clears the live counters and the snapshots
  counter_run(1'b0, burst_length, impulses[1], blanked[1], writes[1]);
  host.read_check(PCPM_A_CNT_BLANKED, 32'(blanked[1]), 32'hFFFF_FFFF, "snapshot before the chip reset");
  apply_reset();
  @(posedge clk);
  repeat (4) @(posedge clk);
  host.read_check(PCPM_A_CNT_BLANKED, 32'h0, 32'hFFFF_FFFF, "snapshot after the chip reset");
  host.write(PCPM_A_CNT_CTRL, 32'h1);
  host.read_check(PCPM_A_CNT_BLANKED, 32'h0, 32'hFFFF_FFFF, "live CNT_BLANKED after the chip reset");
  host.read_check(PCPM_A_CNT_IMPULSE, 32'h0, 32'hFFFF_FFFF, "live CNT_IMPULSE after the chip reset");

  // A read set up in A+1 of SNAPSHOT returns the new snapshot
  host.write(PCPM_A_CNT_CTRL, 32'h1);
  mark_access();
  read_setup_at(PCPM_A_CNT_BLANKED, 1, data, "snapshot read");
  check(data == 0, $sformatf("CNT_BLANKED %0d in A+1 of SNAPSHOT", data));
endtask

// ============================================================================
// Capture actions to the cycle
// ============================================================================
// Tap 7 has no strobe, so a capture stays where the actions put it. Each
// action is written from a known state, and CAP_STATUS is read with its
// setup in A+1, where the old state must show, and in A+2.
localparam bit [3:0] COLLIDE_NO_TAP = 4'd7;

task automatic cap_bring(bit [1:0] state);
  host.write(PCPM_A_CTRL, 32'h1 << PCPM_CTRL_SOFT_RST);
  host.write(PCPM_A_CTRL, 32'h0);
  repeat (6) @(posedge clk);
  if (state != PCPM_CAP_IDLE) host.write(PCPM_A_CAP_CTRL, 32'h1 << PCPM_CAP_ARM);
  if (state == PCPM_CAP_TRIGGERED) host.write(PCPM_A_CAP_CTRL, 32'h1 << PCPM_CAP_TRIGGER);
  if (state == PCPM_CAP_DONE) host.write(PCPM_A_CAP_CTRL, 32'h1 << PCPM_CAP_STOP);
  repeat (3) @(posedge clk);
  host.read_check(PCPM_A_CAP_STATUS, 32'(state), 32'h3, "capture state before the action");
endtask

function automatic string cap_action_name(bit [2:0] action);
  string text = "";
  if (action[PCPM_CAP_ARM]) text = {text, "ARM "};
  if (action[PCPM_CAP_TRIGGER]) text = {text, "TRIGGER "};
  if (action[PCPM_CAP_STOP]) text = {text, "STOP "};
  return text;
endfunction

task automatic cap_action(bit [1:0] from, bit [2:0] action, bit [1:0] to);
  bit [31:0] data;
  string     what = $sformatf("%sin state %0d", cap_action_name(action), from);
  for (int probe = 1; probe <= 2; probe++) begin
    cap_bring(from);
    host.write(PCPM_A_CAP_CTRL, 32'(action));
    mark_access();
    read_setup_at(PCPM_A_CAP_STATUS, probe, data, what);
    check(data[1:0] == ((probe == 1) ? from : to),
          $sformatf("%s: state %0d in A+%0d, %0d wanted", what, data[1:0], probe, (probe == 1) ? from : to));
  end
endtask

task automatic collide_cap();
  bit [2:0]    ARM     = 3'b001;
  bit [2:0]    TRIGGER = 3'b010;
  bit [2:0]    STOP    = 3'b100;
  bit [31:0]   data;
  bit [31:0]   trigger;
  bit [1:0]    state;
  bit          wrapped;
  bit [11:0]   oldest;
  bit [11:0]   held;

  setup_link(default_link());
  seed_payload_start();
  source.fifo_mode = 1;
  apply_reset();
  @(posedge clk);
  repeat (4) @(posedge clk);
  host.write(PCPM_A_CAP_CFG, cap_cfg_word(COLLIDE_NO_TAP, PCPM_TRIG_SOFTWARE, 4096));

  // Actions of section 10.2 and the collisions of section 10.4
  cap_action(PCPM_CAP_IDLE, ARM, PCPM_CAP_ARMED);
  cap_action(PCPM_CAP_DONE, ARM, PCPM_CAP_ARMED);
  cap_action(PCPM_CAP_ARMED, TRIGGER, PCPM_CAP_TRIGGERED);
  cap_action(PCPM_CAP_ARMED, STOP, PCPM_CAP_DONE);
  cap_action(PCPM_CAP_TRIGGERED, STOP, PCPM_CAP_DONE);
  cap_action(PCPM_CAP_IDLE, TRIGGER, PCPM_CAP_IDLE);
  cap_action(PCPM_CAP_DONE, TRIGGER, PCPM_CAP_DONE);
  cap_action(PCPM_CAP_TRIGGERED, TRIGGER, PCPM_CAP_TRIGGERED);
  cap_action(PCPM_CAP_IDLE, ARM | TRIGGER, PCPM_CAP_ARMED);
  cap_action(PCPM_CAP_DONE, ARM | TRIGGER, PCPM_CAP_ARMED);
  cap_action(PCPM_CAP_ARMED, ARM, PCPM_CAP_ARMED);
  cap_action(PCPM_CAP_TRIGGERED, ARM, PCPM_CAP_TRIGGERED);
  cap_action(PCPM_CAP_ARMED, STOP | TRIGGER, PCPM_CAP_DONE);
  cap_action(PCPM_CAP_IDLE, ARM | STOP, PCPM_CAP_ARMED);
  cap_action(PCPM_CAP_DONE, ARM | STOP, PCPM_CAP_ARMED);
  cap_action(PCPM_CAP_ARMED, ARM | STOP, PCPM_CAP_DONE);
  cap_action(PCPM_CAP_TRIGGERED, ARM | STOP, PCPM_CAP_DONE);

  // CAP_DONE reads 1 one cycle after DONE does: DONE from A+2, CAP_DONE from A+3
  for (int probe = 1; probe <= 4; probe++) begin
    cap_bring(PCPM_CAP_ARMED);
    host.write(PCPM_A_IRQ_STATUS, 32'hFFF);
    host.write(PCPM_A_CAP_CTRL, 32'(STOP));
    mark_access();
    read_setup_at(PCPM_A_IRQ_STATUS, probe, data, "CAP_DONE by STOP");
    check(data[PCPM_IRQ_CAP_DONE] == (probe >= 3),
          $sformatf("STOP in ARMED: CAP_DONE %b in A+%0d, 1 wanted from A+3", data[PCPM_IRQ_CAP_DONE], probe));
  end

  // A W1C of CAP_DONE in A+2 of STOP meets the event, which wins; one in A+3
  // comes after it and clears the bit
  for (int offset = 2; offset <= 3; offset++) begin
    string what = $sformatf("W1C of CAP_DONE in A+%0d of STOP", offset);
    cap_bring(PCPM_CAP_ARMED);
    host.write(PCPM_A_IRQ_STATUS, 32'hFFF);
    host.write(PCPM_A_CAP_CTRL, 32'(STOP));
    mark_access();
    write_at(PCPM_A_IRQ_STATUS, 32'h1 << PCPM_IRQ_CAP_DONE, offset, what);
    repeat (3) @(posedge clk);
    host.read_check(PCPM_A_IRQ_STATUS, (offset == 2) ? (32'h1 << PCPM_IRQ_CAP_DONE) : 32'h0,
                    32'h1 << PCPM_IRQ_CAP_DONE, what);
  end

  // STOP in IDLE and DONE is not specified: printed only
  for (int s = 0; s < 2; s++) begin
    bit [1:0] from = (s == 0) ? PCPM_CAP_IDLE : PCPM_CAP_DONE;
    cap_bring(from);
    host.write(PCPM_A_CAP_CTRL, 32'(STOP));
    repeat (3) @(posedge clk);
    host.read(PCPM_A_CAP_STATUS, data);
    note($sformatf("STOP in state %0d leaves state %0d", from, data[1:0]));
  end

  // Post-trigger count 0: DONE in the cycle after the trigger
  host.write(PCPM_A_CAP_CFG, cap_cfg_word(COLLIDE_NO_TAP, PCPM_TRIG_SOFTWARE, 0));
  for (int probe = 2; probe <= 3; probe++) begin
    cap_bring(PCPM_CAP_ARMED);
    host.write(PCPM_A_IRQ_STATUS, 32'hFFF);
    host.write(PCPM_A_CAP_CTRL, 32'(TRIGGER));
    mark_access();
    read_setup_at(PCPM_A_CAP_STATUS, probe, data, "count 0");
    note($sformatf("post-trigger count 0, TRIGGER in A: state %0d in A+%0d", data[1:0], probe));
    if (probe == 3)
      check(data[1:0] == PCPM_CAP_DONE, $sformatf("count 0: state %0d in A+3, DONE wanted", data[1:0]));
    host.read_check(PCPM_A_IRQ_STATUS, 32'h1 << PCPM_IRQ_CAP_DONE, 32'h1 << PCPM_IRQ_CAP_DONE,
                    "count 0: CAP_DONE");
  end

  // STOP and TRIGGER together keep CAP_TRIG_ADDR
  host.write(PCPM_A_CAP_CFG, cap_cfg_word(PCPM_TAP_INPUT, PCPM_TRIG_SOFTWARE, 4096));
  cap_bring(PCPM_CAP_ARMED);
  @(negedge clk);
  source.enabled = 1;
  repeat (4 * 300) @(posedge clk);
  host.write(PCPM_A_CAP_CTRL, 32'(TRIGGER));
  repeat (4 * 100) @(posedge clk);
  host.write(PCPM_A_CAP_CTRL, 32'(STOP));
  host.read(PCPM_A_CAP_TRIG_ADDR, trigger);
  host.write(PCPM_A_CAP_CTRL, 32'(ARM));
  repeat (4 * 100) @(posedge clk);
  host.write(PCPM_A_CAP_CTRL, 32'(STOP | TRIGGER));
  repeat (3) @(posedge clk);
  host.read_check(PCPM_A_CAP_TRIG_ADDR, trigger, 32'hFFF, "STOP and TRIGGER in ARMED: CAP_TRIG_ADDR");
  host.read_check(PCPM_A_CAP_STATUS, 32'(PCPM_CAP_DONE), 32'h3, "STOP and TRIGGER in ARMED: DONE");

  // CAP_DONE after the post-trigger words, against CAP_STATUS
  host.write(PCPM_A_CAP_CFG, cap_cfg_word(PCPM_TAP_INPUT, PCPM_TRIG_SOFTWARE, 8));
  host.write(PCPM_A_IRQ_ENABLE, 32'h1 << PCPM_IRQ_CAP_DONE);
  fork
    irq_monitor();
  join_none
  for (int t = 0; t < 12; t++) begin
    int late;
    host.write(PCPM_A_IRQ_STATUS, 32'hFFF);
    host.write(PCPM_A_CAP_CTRL, 32'(ARM));
    repeat (40 + rng.next32() % 8) @(posedge clk);
    host.write(PCPM_A_CAP_CTRL, 32'(TRIGGER));
    mark_access();
    irq_arm();
    status_against_irq(PCPM_A_CAP_STATUS, 32'(PCPM_CAP_DONE), "CAP_DONE after 8 words", late, IRQ_LAG_STATE);
  end
  host.write(PCPM_A_IRQ_ENABLE, 32'h0);
  host.write(PCPM_A_IRQ_STATUS, 32'hFFF);
  host.write(PCPM_A_CAP_CFG, cap_cfg_word(PCPM_TAP_INPUT, PCPM_TRIG_SOFTWARE, 4096));

  // Wrapped capture: ARM in ARMED keeps WRAPPED, ARM in DONE clears it in A+2
  host.write(PCPM_A_CAP_CTRL, 32'(ARM));
  repeat (4 * 4400) @(posedge clk);
  cap_status(state, wrapped, oldest);
  check(state == PCPM_CAP_ARMED && wrapped, $sformatf("4,400 samples: state %0d, WRAPPED %b", state, wrapped));
  host.write(PCPM_A_CAP_CTRL, 32'(ARM));
  repeat (3) @(posedge clk);
  cap_status(state, wrapped, oldest);
  check(state == PCPM_CAP_ARMED && wrapped, $sformatf("ARM in ARMED: state %0d, WRAPPED %b", state, wrapped));

  // Tap changed in ARMED: writes stop at once and resume
  host.write(PCPM_A_CAP_CFG, cap_cfg_word(COLLIDE_NO_TAP, PCPM_TRIG_SOFTWARE, 4096));
  repeat (3) @(posedge clk);
  cap_status(state, wrapped, held);
  repeat (4 * 200) @(posedge clk);
  cap_status(state, wrapped, oldest);
  check(oldest == held, $sformatf("tap 7 in ARMED: write address moved from %0d to %0d", held, oldest));
  host.write(PCPM_A_CAP_CFG, cap_cfg_word(PCPM_TAP_INPUT, PCPM_TRIG_SOFTWARE, 4096));
  repeat (4 * 200) @(posedge clk);
  cap_status(state, wrapped, oldest);
  check(oldest != held, "INPUT tap again in ARMED: write address moves");

  @(negedge clk);
  source.enabled = 0;
  repeat (50) @(posedge clk);
  host.write(PCPM_A_CAP_CTRL, 32'(STOP));
  repeat (3) @(posedge clk);
  host.write(PCPM_A_CAP_CTRL, 32'(ARM));
  mark_access();
  read_setup_at(PCPM_A_CAP_STATUS, 1, data, "ARM in DONE after a wrap");
  check(data[1:0] == PCPM_CAP_DONE && data[4], $sformatf("ARM in DONE: CAP_STATUS 0x%08x in A+1", data));
  cap_status(state, wrapped, oldest);
  check(state == PCPM_CAP_ARMED && !wrapped && oldest == 0,
        $sformatf("ARM in DONE: state %0d, WRAPPED %b, oldest %0d", state, wrapped, oldest));
endtask

// ============================================================================
// PN tester collisions
// ============================================================================
// PN_CTRL acts through pulses in cycle A+1, so a read set up in A+1 sees
// the tester and its counters from before the action and one set up in
// A+2 sees them after it.
task automatic pn_losses(output bit [31:0] losses);
  bit [31:0] data;
  host.read(PCPM_A_PN_BITS_LO, data);
  host.read(PCPM_A_PN_SYNC_LOSS, losses);
endtask

task automatic collide_pn();
  pcpm_link_t  link = qm_link();
  bit [31:0]   status;
  bit [31:0]   bits;
  bit [31:0]   previous;
  bit [31:0]   later;
  bit [31:0]   losses;
  bit [31:0]   data;
  bit          synced;
  bit [11:0]   addresses[] = '{PCPM_A_QM_CFG, PCPM_A_PN_CFG, PCPM_A_PN_TAPS, PCPM_A_PN_LOSS};
  int          seen;

  watchdog_cycles = longint'(60_000 * link.clocks_per_symbol);
  start_pn_link(link, 15, 0);

  // Sequence start and carrier phase from the seed, before the first symbol
  begin
    pcpm_rng start_rng = new(seed + 43);
    pn.history            = 31'(start_rng.next32() % 32'h7FFF) + 31'd1;
    channel.carrier_phase = 2.0 * pcpm_pi * real'(start_rng.next32() % 1000) / 1000.0;
    note($sformatf("PN15 start 0x%04h, carrier phase %.3f rad", pn.history[14:0], channel.carrier_phase));
  end

  // LOCK against STATUS.ACQ_STATE through the cold start
  host.write(PCPM_A_IRQ_ENABLE, 32'h1 << PCPM_IRQ_LOCK);
  fork
    irq_monitor();
  join_none
  mark_access();
  irq_arm();
  begin
    int late;
    status_against_irq(PCPM_A_STATUS, 32'(PCPM_ACQ_TRACK), "LOCK at the entry into TRACK", late, IRQ_LAG_STATE,
                       100_000);
  end
  host.write(PCPM_A_IRQ_ENABLE, 32'h0);
  wait_pn_sync(8000, synced);
  check(synced, "PN15 in sync");
  wait_symbols(300);

  // PN_BITS_LO set up in A+1 of CLEAR reads the count from before it
  host.read(PCPM_A_PN_BITS_LO, previous);
  host.write(PCPM_A_PN_CTRL, 32'h1 << PCPM_PN_CLEAR);
  mark_access();
  read_setup_at(PCPM_A_PN_BITS_LO, 1, bits, "PN_BITS_LO after CLEAR");
  check(bits >= previous && previous > 200, $sformatf("PN_BITS_LO in A+1 of CLEAR: %0d, %0d before", bits, previous));
  host.read(PCPM_A_PN_BITS_LO, later);
  check(later <= 4, $sformatf("PN_BITS_LO in A+3 of CLEAR: %0d", later));
  wait_symbols(200);
  host.write(PCPM_A_PN_CTRL, 32'h1 << PCPM_PN_CLEAR);
  mark_access();
  repeat (1) @(posedge clk);
  read_setup_at(PCPM_A_PN_BITS_LO, 2, bits, "PN_BITS_LO after CLEAR");
  check(bits <= 2, $sformatf("PN_BITS_LO in A+2 of CLEAR: %0d", bits));

  // CLEAR and RESYNC in one write: both in A+1, no loss, nothing counted in search
  for (int probe = 1; probe <= 2; probe++) begin
    wait_pn_sync(3000, synced);
    wait_symbols(200);
    host.write(PCPM_A_PN_CTRL, (32'h1 << PCPM_PN_CLEAR) | (32'h1 << PCPM_PN_RESYNC));
    mark_access();
    if (probe == 1) begin
      read_setup_at(PCPM_A_PN_STATUS, 1, status, "CLEAR and RESYNC");
      check(status[0] == 1'b1, "CLEAR and RESYNC: PN_STATUS.SYNC 1 in A+1");
      read_setup_at(PCPM_A_PN_STATUS, 3, status, "CLEAR and RESYNC");
      check(status[0] == 1'b0, "CLEAR and RESYNC: PN_STATUS.SYNC 0 in A+3");
    end else begin
      read_setup_at(PCPM_A_PN_BITS_LO, 1, bits, "CLEAR and RESYNC");
      check(bits > 200, $sformatf("CLEAR and RESYNC: PN_BITS_LO %0d in A+1, the count before the clear", bits));
      read_setup_at(PCPM_A_PN_BITS_LO, 3, bits, "CLEAR and RESYNC");
      check(bits == 0, $sformatf("CLEAR and RESYNC: PN_BITS_LO %0d in A+3, 0 in search", bits));
    end
    pn_losses(losses);
    check(losses == 0, $sformatf("CLEAR and RESYNC: %0d sync losses", losses));
  end
  wait_pn_sync(3000, synced);
  check(synced, "PN15 in sync after RESYNC");
  wait_symbols(200);

  // Writes with every strobe low change nothing
  host.write(PCPM_A_IRQ_STATUS, 32'hFFF);
  foreach (addresses[a]) begin
    host.read(addresses[a], previous);
    host.write(addresses[a], ~previous, 4'h0);
    host.read_check(addresses[a], previous, 32'hFFFF_FFFF, "write with no strobe");
    for (int k = 0; k < 4; k++) begin
      repeat (100) @(posedge clk);
      host.read_check(PCPM_A_PN_STATUS, 32'h1, 32'hFFFF_FFFF, "PN sync after a write with no strobe");
    end
  end
  pn_losses(losses);
  check(losses == 0, $sformatf("%0d sync losses after writes with no strobe", losses));
  host.read_check(PCPM_A_IRQ_STATUS, 32'h0, 32'h3 << PCPM_IRQ_PN_SYNC, "no PN interrupt for writes with no strobe");

  // A write with strobes returns the tester to search, not counted as a loss
  foreach (addresses[a]) begin
    if (addresses[a] == PCPM_A_QM_CFG) continue;
    seen = -1;
    for (int probe = 1; probe <= 3 && seen < 0; probe++) begin
      wait_pn_sync(3000, synced);
      wait_symbols(100);
      host.read(addresses[a], previous);
      host.write(addresses[a], previous);
      mark_access();
      read_setup_at(PCPM_A_PN_STATUS, probe, status, "PN_STATUS after a configuration write");
      if (status[0] == 1'b0) seen = probe;
    end
    check(seen == 2, $sformatf("write to 0x%03x in A: PN_STATUS.SYNC first reads 0 in A+%0d, A+2 wanted",
                               addresses[a], seen));
    pn_losses(losses);
    check(losses == 0, $sformatf("write to 0x%03x: %0d sync losses", addresses[a], losses));
  end
  // PN_SYNC after RESYNC, against PN_STATUS
  host.write(PCPM_A_IRQ_ENABLE, 32'h1 << PCPM_IRQ_PN_SYNC);
  for (int t = 0; t < 12; t++) begin
    int late;
    wait_pn_sync(3000, synced);
    host.write(PCPM_A_IRQ_STATUS, 32'hFFF);
    repeat (rng.next32() % 8) @(posedge clk);
    host.write(PCPM_A_PN_CTRL, 32'h1 << PCPM_PN_RESYNC);
    mark_access();
    irq_arm();
    status_against_irq(PCPM_A_PN_STATUS, 32'h1, "PN_SYNC after RESYNC", late, IRQ_LAG_STATE);
  end
  host.write(PCPM_A_IRQ_ENABLE, 32'h0);

  wait_pn_sync(3000, synced);
  check(synced, "PN15 in sync at the end");
endtask

// ============================================================================
// Frame interrupts against STATUS
// ============================================================================
// After lock, a frame commit (SYNC_CFG tolerance 3) restarts frame search,
// and FRAME_LOCK is judged against FRM_STATE. Then the byte sink stops
// until the output FIFO overflows, and OVERFLOW is judged against
// STATUS.OVERFLOW, which the specification sets with it.
task automatic collide_link();
  pcpm_link_t link = default_link();
  int         late;

  link.clocks_per_symbol = 20.0;
  link.frames_wanted     = 2;
  watchdog_cycles        = cycle + longint'(60_000 * link.clocks_per_symbol);
  seed_payload_start();
  run_link(link);
  fork
    irq_monitor();
  join_none

  host.write(PCPM_A_IRQ_ENABLE, 32'h1 << PCPM_IRQ_FRAME_LOCK);
  host.write(PCPM_A_IRQ_STATUS, 32'hFFF);
  host.write(PCPM_A_SYNC_CFG, PCPM_R_SYNC_CFG + 32'h0000_0100);
  host.write(PCPM_A_COMMIT, 32'h1);
  repeat (200) @(posedge clk);
  host.write(PCPM_A_IRQ_STATUS, 32'hFFF);
  mark_access();
  irq_arm();
  status_against_irq(PCPM_A_STATUS, 32'(PCPM_FRM_LOCK) << 6, "FRAME_LOCK after a frame commit", late,
                     IRQ_LAG_STATE, 100_000);

  host.write(PCPM_A_IRQ_ENABLE, 32'h1 << PCPM_IRQ_OVERFLOW);
  host.write(PCPM_A_IRQ_STATUS, 32'hFFF);
  sink.stall_left = 1_000_000;
  mark_access();
  irq_arm();
  status_against_irq(PCPM_A_STATUS, 32'h1 << PCPM_ST_OVERFLOW, "OVERFLOW at the full FIFO", late, IRQ_LAG_WITH,
                     100_000);
  sink.stall_left = 0;
  host.write(PCPM_A_IRQ_ENABLE, 32'h0);
  repeat (20_000) @(posedge clk);
endtask

task automatic test_collide();
  string part = "commit";
  void'($value$plusargs("PART=%s", part));
  case (part)
    "commit":   collide_commit();
    "irq":      collide_irq();
    "counters": collide_counters();
    "cap":      collide_cap();
    "pn":       collide_pn();
    "link":     collide_link();
    default:    check(0, $sformatf("unknown part %s", part));
  endcase
endtask
