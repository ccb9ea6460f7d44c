// ============================================================================
// pcpm_test_regs.svh : register map, access types, commit and collisions
// ============================================================================
// Cycle A is the access phase of the write that starts an action, and
// offsets count from it. The cycle counter moves on the falling edge, so
// its value at a rising edge is stable.

longint unsigned mark_cycle;

// Call right after a write returns: its access phase becomes cycle A
function automatic void mark_access();
  mark_cycle = cycle;
endfunction

// Offset from A of the setup phase of the read that just returned
function automatic int setup_offset();
  return int'(cycle - mark_cycle) - 1;
endfunction

// Offset from A of the cycle that ended at the current edge
function automatic int cycle_offset();
  return int'(cycle - mark_cycle);
endfunction

task automatic read_at(bit [11:0] addr, output bit [31:0] data, output int offset);
  host.read(addr, data);
  offset = setup_offset();
endtask

// ============================================================================
// Map and access types
// ============================================================================
task automatic regs_map();
  pcpm_reg   entry;
  bit [31:0] value;
  bit [11:0] unmapped[] = '{12'h020, 12'h03C, 12'h064, 12'h07C, 12'h0E4, 12'h0FC, 12'h114,
                            12'h13C, 12'h164, 12'h1FC, 12'h208, 12'h23C, 12'h258, 12'h7FC,
                            12'hFFC};

  // Reset values
  foreach (model.regs[r])
    if (!model.regs[r].read_acts) host.read_model(model.regs[r].addr, "reset value");
  host.read_check(PCPM_A_STATUS, 32'h0, 32'hFFFF_FFFF, "STATUS after reset");
  host.read_check(PCPM_A_COMMIT, 32'h0, 32'hFFFF_FFFF, "COMMIT after reset");
  host.read_check(PCPM_A_IRQ_STATUS, 32'h0, 32'hFFFF_FFFF, "IRQ_STATUS after reset");
  check(irq === 1'b0, "irq low after reset");

  // Read and write, two patterns each
  foreach (model.regs[r]) begin
    entry = model.regs[r];
    if (entry.access != PCPM_RW || entry.addr == PCPM_A_CTRL) continue;
    value = rng.next32();
    host.write(entry.addr, value);
    host.read_model(entry.addr, "pattern");
    host.write(entry.addr, ~value);
    host.read_model(entry.addr, "inverse pattern");
    host.write(entry.addr, entry.reset_value);
  end

  // Read-only registers refuse writes
  foreach (model.regs[r]) begin
    entry = model.regs[r];
    if (entry.access != PCPM_RO) continue;
    host.expect_error(1, entry.addr, ~entry.reset_value, entry.name);
    if (!entry.read_acts) host.read_model(entry.addr, "after a refused write");
  end

  // Byte strobes
  host.write(PCPM_A_SYNC_PAT_HI, 32'h1122_3344);
  host.write(PCPM_A_SYNC_PAT_HI, 32'hAABB_CCDD, 4'b0101);
  host.read_check(PCPM_A_SYNC_PAT_HI, 32'h11BB_33DD, 32'hFFFF_FFFF, "pstrb 0101");
  host.write(PCPM_A_SYNC_PAT_HI, 32'h5566_7788, 4'b0000);
  host.read_check(PCPM_A_SYNC_PAT_HI, 32'h11BB_33DD, 32'hFFFF_FFFF, "pstrb 0000");
  host.write(PCPM_A_IN_AGC, 32'h00FF_FFFF, 4'b1000);
  host.read_model(PCPM_A_IN_AGC, "pstrb 1000");

  // paddr[1:0] ignored
  host.read_check(PCPM_A_ID + 12'h3, PCPM_ID_VALUE, 32'hFFFF_FFFF, "ID at byte offset 3");
  host.write(PCPM_A_FRAME_LEN + 12'h2, 32'h0000_0800);
  host.read_model(PCPM_A_FRAME_LEN, "write at byte offset 2");
  host.read_model(PCPM_A_FRAME_LEN + 12'h1, "read at byte offset 1");

  // Unmapped addresses
  foreach (unmapped[a]) begin
    host.expect_error(0, unmapped[a], 32'h0, "unmapped");
    host.expect_error(1, unmapped[a], 32'hFFFF_FFFF, "unmapped");
  end
  foreach (model.regs[r])
    if (!model.regs[r].read_acts) host.read_model(model.regs[r].addr, "after unmapped writes");

  // Pulse and write-only bits
  host.write(PCPM_A_CTRL, 32'h0000_0004);
  host.read_check(PCPM_A_CTRL, 32'h0, 32'hFFFF_FFFF, "ACQ_RESTART reads zero");
  host.write(PCPM_A_CNT_CTRL, 32'h0000_0003);
  host.read_check(PCPM_A_CNT_CTRL, 32'h0, 32'hFFFF_FFFF, "CNT_CTRL reads zero");
  host.write(PCPM_A_PN_CTRL, 32'h0000_0003);
  host.read_check(PCPM_A_PN_CTRL, 32'h0, 32'hFFFF_FFFF, "PN_CTRL reads zero");
  host.write(PCPM_A_CAP_CTRL, 32'h0000_0004);
  host.read_check(PCPM_A_CAP_CTRL, 32'h0, 32'hFFFF_FFFF, "CAP_CTRL reads zero");
  for (bit [11:0] addr = PCPM_A_CNT_IMPULSE; addr <= PCPM_A_CNT_SYNC_ERR; addr += 4)
    host.read_check(addr, 32'h0, 32'hFFFF_FFFF, {model.name_of(addr), " with no events"});
endtask

// ============================================================================
// Commit
// ============================================================================
task automatic regs_commit();
  bit [31:0] data;
  int        offset;
  int        timeout;
  bit        seen_late;
  int        timeouts[] = '{12, 1, 0};

  // In IDLE: pending in A+1, done in A+2
  host.write(PCPM_A_IRQ_STATUS, 32'hFF);
  host.write(PCPM_A_INDEX, {30'h0, PCPM_IDX_9_10});
  host.write(PCPM_A_COMMIT, 32'h1);
  mark_access();
  read_at(PCPM_A_COMMIT, data, offset);
  check(offset == 1 && data == 32'h1, $sformatf("IDLE commit: COMMIT at A+%0d reads %0h, expected 1 at A+1", offset, data));
  read_at(PCPM_A_COMMIT, data, offset);
  check(data == 32'h0, $sformatf("IDLE commit: COMMIT at A+%0d reads %0h, expected 0", offset, data));
  host.read_check(PCPM_A_STATUS, 32'h0, 32'h1 << PCPM_ST_COMMIT_PEND, "IDLE commit: COMMIT_PEND clear");
  host.read_check(PCPM_A_IRQ_STATUS, 32'h80, 32'hFF, "IDLE commit: COMMIT_DONE set");
  model.commit();

  // W1C leaves other bits and lanes alone
  host.write(PCPM_A_IRQ_STATUS, 32'h0000_007F);
  host.read_check(PCPM_A_IRQ_STATUS, 32'h80, 32'hFF, "W1C of other bits");
  host.write(PCPM_A_IRQ_STATUS, 32'h0000_0080, 4'b1110);
  host.read_check(PCPM_A_IRQ_STATUS, 32'h80, 32'hFF, "W1C with its byte strobe low");

  // Enable after the status bit: irq rises in A+2
  host.write(PCPM_A_IRQ_ENABLE, 32'h0000_0080);
  mark_access();
  @(posedge clk);
  check(irq === 1'b0, "irq still low in A+1 after IRQ_ENABLE");
  @(posedge clk);
  check(irq === 1'b1, "irq high in A+2 after IRQ_ENABLE");

  // W1C clear drops irq the cycle after
  host.write(PCPM_A_IRQ_STATUS, 32'h0000_0080);
  mark_access();
  @(posedge clk);
  @(posedge clk);
  check(irq === 1'b0, "irq low in A+2 after the W1C clear");
  host.read_check(PCPM_A_IRQ_STATUS, 32'h00, 32'hFF, "W1C clears COMMIT_DONE");

  host.write(PCPM_A_IRQ_ENABLE, 32'h0);

  // In soft reset: pending in A+1, done in A+2
  host.write(PCPM_A_CTRL, 32'h0000_0003);
  repeat (4) @(posedge clk);
  host.write(PCPM_A_INDEX, {30'h0, PCPM_IDX_5_6});
  host.write(PCPM_A_COMMIT, 32'h1);
  mark_access();
  read_at(PCPM_A_COMMIT, data, offset);
  check(data == 32'h1, $sformatf("soft reset commit: COMMIT at A+%0d reads %0h, expected 1", offset, data));
  read_at(PCPM_A_COMMIT, data, offset);
  check(data == 32'h0, $sformatf("soft reset commit: COMMIT at A+%0d reads %0h, expected 0", offset, data));
  host.read_check(PCPM_A_IRQ_STATUS, 32'h80, 32'h80, "soft reset commit: COMMIT_DONE set");
  host.write(PCPM_A_IRQ_STATUS, 32'hFF);
  model.commit();
  host.write(PCPM_A_CTRL, 32'h0);

  // Timeout with no samples: COMMIT reads 1 up to setup A+N, then 0
  foreach (timeouts[t]) begin
    timeout = timeouts[t];
    host.write(PCPM_A_COMMIT_TIMEOUT, timeout);
    host.write(PCPM_A_CTRL, 32'h0000_0001);
    repeat (8) @(posedge clk);
    host.write(PCPM_A_COMMIT, 32'h1);
    mark_access();
    do begin
      int expire = (timeout == 0) ? 1 : timeout;
      read_at(PCPM_A_COMMIT, data, offset);
      check(data[0] == (offset <= expire),
            $sformatf("timeout %0d: COMMIT at A+%0d reads %0d", timeout, offset, data[0]));
    end while (data[0] && offset < 100);
    host.write(PCPM_A_CTRL, 32'h0);
    model.commit();
  end

  // Second COMMIT while pending is absorbed and keeps the timeout
  host.write(PCPM_A_COMMIT_TIMEOUT, 32'd20);
  host.write(PCPM_A_CTRL, 32'h0000_0001);
  repeat (8) @(posedge clk);
  host.write(PCPM_A_COMMIT, 32'h1);
  mark_access();
  host.write(PCPM_A_COMMIT, 32'h1);
  seen_late = 0;
  do begin
    read_at(PCPM_A_COMMIT, data, offset);
    if (data[0] && offset > 20) seen_late = 1;
  end while (data[0] && offset < 100);
  check(!seen_late, "second COMMIT restarted the timeout");
  check(offset == 21 || offset == 22, $sformatf("absorbed commit done with COMMIT 0 at A+%0d", offset));

  // Pending commit, then SOFT_RST: done by the cycle after reset entry
  host.write(PCPM_A_COMMIT_TIMEOUT, 32'h00FF_FFFF);
  host.write(PCPM_A_COMMIT, 32'h1);
  host.read_check(PCPM_A_COMMIT, 32'h1, 32'h1, "commit pending with ENABLE and no samples");
  repeat (200) @(posedge clk);
  host.read_check(PCPM_A_COMMIT, 32'h1, 32'h1, "commit still pending after 200 clocks");
  host.read_check(PCPM_A_STATUS, 32'h1 << PCPM_ST_COMMIT_PEND, 32'h1 << PCPM_ST_COMMIT_PEND,
                  "STATUS.COMMIT_PEND while pending");
  host.write(PCPM_A_CTRL, 32'h0000_0003);
  mark_access();
  repeat (3) @(posedge clk);
  read_at(PCPM_A_COMMIT, data, offset);
  check(data == 32'h0, $sformatf("pending commit done by A+%0d after SOFT_RST", offset));
  host.write(PCPM_A_CTRL, 32'h0);
  model.commit();

  // At a symbol boundary once samples flow
  host.write(PCPM_A_CTRL, 32'h0000_0001);
  host.write(PCPM_A_IRQ_STATUS, 32'hFF);
  host.write(PCPM_A_INDEX, {30'h0, PCPM_IDX_4_5});
  host.write(PCPM_A_COMMIT, 32'h1);
  repeat (100) @(posedge clk);
  host.read_check(PCPM_A_COMMIT, 32'h1, 32'h1, "commit waits for a symbol boundary");
  host.read_check(PCPM_A_IRQ_STATUS, 32'h00, 32'h80, "no COMMIT_DONE while pending");
  source.clocks_per_sample = 5.0;
  source.enabled = 1;
  timeout = 0;
  do begin
    host.read(PCPM_A_COMMIT, data);
    timeout += 2;
  end while (data[0] && timeout < 2000);
  check(data[0] == 1'b0, "commit completes once samples flow");
  note($sformatf("boundary commit completed within %0d clocks of the first sample", timeout));
  host.read_check(PCPM_A_IRQ_STATUS, 32'h80, 32'h80, "COMMIT_DONE after a boundary commit");
  model.commit();

  // Chip reset drops a pending commit
  source.enabled = 0;
  repeat (50) @(posedge clk);
  host.write(PCPM_A_TRELLIS, 32'h0000_0360);
  host.write(PCPM_A_COMMIT, 32'h1);
  apply_reset();
  @(posedge clk);
  repeat (4) @(posedge clk);
  host.read_check(PCPM_A_COMMIT, 32'h0, 32'hFFFF_FFFF, "chip reset drops the pending commit");
  host.read_model(PCPM_A_TRELLIS, "chip reset restores TRELLIS");
  host.read_model(PCPM_A_COMMIT_TIMEOUT, "chip reset restores COMMIT_TIMEOUT");
endtask

// ============================================================================
// CTRL and soft reset timing
// ============================================================================
task automatic regs_ctrl();
  bit [31:0] data;
  int        offset;

  // ENABLE, SOFT_RST and ACQ_RESTART in one write
  host.write(PCPM_A_CTRL, 32'h0000_0007);
  mark_access();
  read_at(PCPM_A_STATUS, data, offset);
  check(data[PCPM_ST_SOFT_RST] == 1'b0, $sformatf("STATUS.SOFT_RST at A+%0d before reset entry", offset));
  read_at(PCPM_A_STATUS, data, offset);
  check(data[PCPM_ST_SOFT_RST] == 1'b1, $sformatf("STATUS.SOFT_RST at A+%0d after reset entry", offset));
  check(data[2:0] == PCPM_ACQ_IDLE, $sformatf("acquisition state %0d in soft reset", data[2:0]));
  host.read_check(PCPM_A_CTRL, 32'h3, 32'hFFFF_FFFF, "CTRL keeps ENABLE and SOFT_RST");
  foreach (model.regs[r])
    if (model.regs[r].addr >= PCPM_A_NCO_FREQ && model.regs[r].addr <= PCPM_A_DC_EST)
      host.read_check(model.regs[r].addr, model.regs[r].reset_value, 32'hFFFF_FFFF,
                      {model.regs[r].name, " in soft reset"});
  host.write(PCPM_A_CTRL, 32'h0);
  repeat (4) @(posedge clk);
  host.read_check(PCPM_A_STATUS, 32'h0, 32'h7 | (32'h1 << PCPM_ST_SOFT_RST), "IDLE after clearing CTRL");
endtask

// ============================================================================
// Event against W1C
// ============================================================================
// The cycle in which a commit sets COMMIT_DONE is found from the rise of
// irq, then a second commit meets a W1C of that bit in exactly that cycle.
// The event must win.
task automatic regs_event_clear();
  bit [31:0] data;
  int        rise = -1;
  int        event_cycle;

  host.write(PCPM_A_IRQ_STATUS, 32'hFF);
  host.write(PCPM_A_IRQ_ENABLE, 32'h80);
  host.write(PCPM_A_COMMIT_TIMEOUT, 32'd10);
  host.write(PCPM_A_CTRL, 32'h1);
  repeat (8) @(posedge clk);

  host.write(PCPM_A_COMMIT, 32'h1);
  mark_access();
  for (int k = 1; k <= 30 && rise < 0; k++) begin
    @(posedge clk);
    if (irq === 1'b1) rise = k;
  end
  event_cycle = rise - 2;
  check(rise == 12 || rise == 13, $sformatf("timeout 10: irq rises in A+%0d, expected A+13 (COMMIT_DONE set in L+1 = A+11)", rise));
  note($sformatf("timeout 10: COMMIT_DONE set at the end of A+%0d", event_cycle));
  host.write(PCPM_A_IRQ_STATUS, 32'hFF);
  host.write(PCPM_A_IRQ_ENABLE, 32'h0);

  if (event_cycle >= 2) begin
    host.write(PCPM_A_COMMIT, 32'h1);
    mark_access();
    repeat (event_cycle - 2) @(posedge clk);
    host.write(PCPM_A_IRQ_STATUS, 32'h80);
    check(cycle_offset() == event_cycle, $sformatf("W1C access placed in A+%0d", cycle_offset()));
    host.read_check(PCPM_A_IRQ_STATUS, 32'h80, 32'h80, "COMMIT_DONE and its W1C in one cycle");
  end
  host.write(PCPM_A_IRQ_STATUS, 32'hFF);
  host.write(PCPM_A_CTRL, 32'h0);
  host.write(PCPM_A_COMMIT_TIMEOUT, PCPM_R_COMMIT_TIMEOUT);
endtask

// ============================================================================
// Counters
// ============================================================================
// Impulse bursts make the input unit count. A snapshot holds still while
// the live counters move, and SNAPSHOT with CLEAR keeps the old counts.
task automatic regs_counters();
  bit [31:0] impulses;
  bit [31:0] blanked;
  bit [31:0] data;
  bit [31:0] status;

  setup_link(default_link());
  channel.impulse_period = 3000;
  channel.impulse_start  = 2000;
  channel.impulse_length = 50;
  channel.impulse_db     = 20.0;
  host.write(PCPM_A_IRQ_STATUS, 32'hFF);
  source.enabled = 1;
  repeat (60_000) @(posedge clk);

  host.write(PCPM_A_CNT_CTRL, 32'h1);
  host.read(PCPM_A_CNT_IMPULSE, impulses);
  host.read(PCPM_A_CNT_BLANKED, blanked);
  note($sformatf("after %0d bursts: %0d impulse runs, %0d samples blanked",
                 channel.impulse_count / 50, impulses, blanked));
  check(impulses > 0 && impulses <= 32'(channel.impulse_count / 50 * 10),
        $sformatf("CNT_IMPULSE %0d after %0d bursts", impulses, channel.impulse_count / 50));
  check(blanked >= impulses, $sformatf("CNT_BLANKED %0d below CNT_IMPULSE %0d", blanked, impulses));
  host.read_check(PCPM_A_IRQ_STATUS, 32'h1 << PCPM_IRQ_IMPULSE, 32'h1 << PCPM_IRQ_IMPULSE, "IMPULSE interrupt");

  repeat (20_000) @(posedge clk);
  host.read_check(PCPM_A_CNT_IMPULSE, impulses, 32'hFFFF_FFFF, "snapshot holds while events go on");
  host.write(PCPM_A_CNT_CTRL, 32'h3);
  host.read(PCPM_A_CNT_IMPULSE, data);
  check(data > impulses, $sformatf("SNAPSHOT with CLEAR: %0d impulse runs, more than %0d", data, impulses));
  host.write(PCPM_A_CNT_CTRL, 32'h1);
  host.read(PCPM_A_CNT_IMPULSE, data);
  check(data <= 1, $sformatf("%0d impulse runs just after CLEAR", data));

  // Counters survive the soft reset
  repeat (20_000) @(posedge clk);
  host.write(PCPM_A_CNT_CTRL, 32'h1);
  host.read(PCPM_A_CNT_IMPULSE, impulses);
  host.write(PCPM_A_CTRL, 32'h2);
  repeat (100) @(posedge clk);
  host.write(PCPM_A_CNT_CTRL, 32'h1);
  host.read_check(PCPM_A_CNT_IMPULSE, impulses, 32'hFFFF_FFFF, "CNT_IMPULSE through the soft reset");
  host.write(PCPM_A_CTRL, 32'h0);

  source.enabled = 0;
  channel.impulse_period = 0;
  repeat (50) @(posedge clk);
endtask

// ============================================================================
// Capture memory and quality monitor
// ============================================================================
// The capture runs on input samples with a software trigger. Sample values
// are not predicted, so the words read back are checked for their count,
// their wait states and the read address, and PN data is not sent, so the
// PN tester must stay in search without counting.
task automatic regs_monitor();
  localparam int POST = 16;
  bit [31:0] data;
  bit [31:0] status;
  bit [31:0] trigger;
  bit        error;
  bit        nonzero;
  int        polls;

  // CAP_DATA in IDLE: two wait states, CAP_ADDR wraps at 4,096
  host.write(PCPM_A_CAP_ADDR, 32'h0000_0FFF);
  host.read(PCPM_A_CAP_DATA, data);
  check(host.last_waits == 2, $sformatf("CAP_DATA in IDLE after %0d wait states", host.last_waits));
  host.read_check(PCPM_A_CAP_ADDR, 32'h0, 32'hFFFF_FFFF, "CAP_ADDR wraps after a CAP_DATA read");
  host.write(PCPM_A_CAP_ADDR, 32'h0);

  // Arm, fill some pre-trigger words, trigger by software
  setup_link(default_link());
  source.enabled = 1;
  host.write(PCPM_A_IRQ_STATUS, 32'hFFF);
  host.write(PCPM_A_CAP_CFG, (32'(POST) << PCPM_CAP_POST_LSB) |
             (32'(PCPM_TRIG_SOFTWARE) << PCPM_CAP_TRIG_LSB) |
             (32'(PCPM_TAP_INPUT) << PCPM_CAP_TAP_LSB));
  host.write(PCPM_A_CAP_CTRL, 32'h1 << PCPM_CAP_ARM);
  repeat (2) @(posedge clk);
  host.read_check(PCPM_A_CAP_STATUS, PCPM_CAP_ARMED, 32'h3, "ARM enters ARMED");
  host.expect_error(0, PCPM_A_CAP_DATA, 32'h0, "CAP_DATA in ARMED");
  check(host.last_waits == 0, "refused CAP_DATA read without wait states");
  host.read_check(PCPM_A_CAP_ADDR, 32'h0, 32'hFFFF_FFFF, "refused read leaves CAP_ADDR");
  repeat (400) @(posedge clk);
  host.write(PCPM_A_CAP_CTRL, 32'h1 << PCPM_CAP_TRIGGER);
  polls = 0;
  do begin
    host.read(PCPM_A_CAP_STATUS, status);
    polls++;
  end while (status[1:0] != PCPM_CAP_DONE && polls < 500);
  check(status[1:0] == PCPM_CAP_DONE, $sformatf("capture DONE after %0d polls", polls));
  check(status[4] == 1'b0 && status[27:16] == 12'h0, "not wrapped, oldest word at 0");
  host.read_check(PCPM_A_IRQ_STATUS, 32'h1 << PCPM_IRQ_CAP_DONE, 32'h1 << PCPM_IRQ_CAP_DONE,
                  "CAP_DONE interrupt");
  host.read_check(PCPM_A_STATUS, 32'(PCPM_CAP_DONE) << PCPM_ST_CAP_LSB, 32'h3 << PCPM_ST_CAP_LSB,
                  "STATUS.CAP_STATE");
  host.read(PCPM_A_CAP_TRIG_ADDR, trigger);
  check(trigger > 0 && trigger < 4096 - POST, $sformatf("trigger at word %0d", trigger));

  // The post-trigger words, each with two wait states
  host.write(PCPM_A_CAP_ADDR, trigger);
  nonzero = 0;
  for (int n = 0; n < POST; n++) begin
    host.read(PCPM_A_CAP_DATA, data);
    check(host.last_waits == 2, $sformatf("CAP_DATA word %0d after %0d wait states", n,
                                          host.last_waits));
    if (data != 0) nonzero = 1;
  end
  check(nonzero, "post-trigger input words are not all zero");
  host.read_check(PCPM_A_CAP_ADDR, trigger + POST, 32'hFFFF_FFFF, "CAP_ADDR after the words");

  // Soft reset: capture back to IDLE, its registers persist
  host.write(PCPM_A_CTRL, 32'h1 << PCPM_CTRL_SOFT_RST);
  host.expect_error(0, PCPM_A_CAP_DATA, 32'h0, "CAP_DATA once SOFT_RST is set");
  repeat (4) @(posedge clk);
  host.expect_error(0, PCPM_A_CAP_DATA, 32'h0, "CAP_DATA in soft reset");
  host.read_check(PCPM_A_CAP_STATUS, PCPM_CAP_IDLE, 32'h3, "soft reset returns the capture to IDLE");
  host.read_model(PCPM_A_CAP_CFG, "CAP_CFG through the soft reset");
  host.read_check(PCPM_A_CAP_ADDR, trigger + POST, 32'hFFFF_FFFF, "CAP_ADDR through the soft reset");
  host.write(PCPM_A_CTRL, 32'h0);
  repeat (4) @(posedge clk);

  // PN tester on data that is not PN: no sync, nothing counted
  host.write(PCPM_A_PN_CFG, PCPM_R_PN_CFG | (32'h1 << PCPM_PN_ENABLE));
  source.enabled = 1;
  repeat (40_000) @(posedge clk);
  host.read_check(PCPM_A_PN_STATUS, 32'h0, 32'hFFFF_FFFF, "PN tester stays in search");
  host.read_check(PCPM_A_PN_BITS_LO, 32'h0, 32'hFFFF_FFFF, "no bits counted in search");
  host.read_check(PCPM_A_PN_ERRS_LO, 32'h0, 32'hFFFF_FFFF, "no errors counted in search");
  host.read_check(PCPM_A_PN_SYNC_LOSS, 32'h0, 32'hFFFF_FFFF, "no sync losses");
  host.read_check(PCPM_A_QM_EBN0, 32'h0, 32'h8000_0000, "no Eb/N0 estimate out of TRACK");

  source.enabled = 0;
  host.write(PCPM_A_PN_CFG, PCPM_R_PN_CFG);
  host.write(PCPM_A_CAP_CFG, PCPM_R_CAP_CFG);
  host.write(PCPM_A_CAP_ADDR, 32'h0);
  host.write(PCPM_A_IRQ_STATUS, 32'hFFF);
  repeat (50) @(posedge clk);
endtask

task automatic test_regs();
  apply_reset();
  @(posedge clk);
  repeat (4) @(posedge clk);
  regs_map();
  regs_ctrl();
  regs_event_clear();
  regs_counters();
  regs_monitor();
  regs_commit();
endtask
