// ============================================================================
// pcpm_test_resets.svh : chip and soft reset under traffic, input pacing
// ============================================================================

// Count clocks with tready high over a window
task automatic sample_ready(int unsigned clocks, output int unsigned high_count);
  high_count = 0;
  repeat (clocks) begin
    @(posedge clk);
    if (s_axis.tready !== 1'b0) high_count++;
  end
endtask

// Sample tready and tvalid in the cycles that end at the next edges
task automatic sample_cycles(int unsigned count, ref bit ready[], ref bit valid[]);
  ready = new[count + 1];
  valid = new[count + 1];
  for (int k = 1; k <= count; k++) begin
    @(posedge clk);
    ready[k] = s_axis.tready === 1'b1;
    valid[k] = s_axis.tvalid === 1'b1;
  end
endtask

// Release rst_n after an edge (E0). The internal reset ends at E2, the
// second edge after the rise, so tready stays low up to E2 and the waiting
// sample is taken in the cycle that ends at E3. The ID read is set up
// setup_delay clocks after E0. Set up in E1..E2, before the release edge,
// it takes one wait state, and in E2..E3 none. Set up in E0..E1 it may
// take two, because its first access cycle is still in reset, so only its
// data is checked.
task automatic release_chip_reset(string which, int unsigned setup_delay);
  bit [31:0] data;
  bit        ready[];
  bit        valid[];

  check(source.backlog_size() > 0 || s_axis.tvalid === 1'b1, {"a sample waits before ", which});
  @(posedge clk);
  rst_n <= 1'b1;
  fork
    begin
      repeat (setup_delay) @(posedge clk);
      host.read(PCPM_A_ID, data);
    end
    sample_cycles(4, ready, valid);
  join
  check(data == PCPM_ID_VALUE, $sformatf("ID read set up before the release of %s: 0x%08x", which, data));
  if (setup_delay == 0)
    note($sformatf("ID read set up in the cycle after rst_n rose: %0d wait states", host.last_waits));
  else
    check(host.last_waits == ((setup_delay == 1) ? 1 : 0), $sformatf("ID read set up in E%0d after %s: %0d wait states",
                                                            setup_delay, which, host.last_waits));
  check(!ready[1] && !ready[2], $sformatf("tready low up to the release edge of %s", which));
  check(ready[3] && valid[3], $sformatf("sample taken in the first cycle after %s (tready %b tvalid %b)",
                                        which, ready[3], valid[3]));
  host.read(PCPM_A_VERSION, data);
  check(data == PCPM_VERSION_VALUE && host.last_waits == 0,
        $sformatf("read after the release of %s: 0x%08x, %0d wait states", which, data, host.last_waits));
endtask

// Clear SOFT_RST in cycle A: the datapath leaves reset in A+3, where the
// waiting sample must be taken, and an APB read set up in A+1 is normal.
task automatic release_soft_reset();
  bit [31:0] data;
  bit        ready[];
  bit        valid[];

  host.write(PCPM_A_CTRL, 32'h0000_0001);
  fork
    host.read(PCPM_A_ID, data);
    sample_cycles(4, ready, valid);
  join
  check(data == PCPM_ID_VALUE && host.last_waits == 0,
        $sformatf("ID read in A+1 after the soft reset: 0x%08x, %0d wait states", data, host.last_waits));
  check(!ready[1] && !ready[2], "tready low in A+1 and A+2 after clearing SOFT_RST");
  check(ready[3] && valid[3], $sformatf("sample taken in A+3 after clearing SOFT_RST (tready %b tvalid %b)",
                                        ready[3], valid[3]));
endtask

task automatic test_resets();
  pcpm_link_t      link = default_link();
  int unsigned     high_count;
  longint unsigned sent;
  longint unsigned last_accept;
  int unsigned     bad_spacing;
  bit              ready[];
  bit              valid[];

  setup_link(link);
  channel.noise_on = 0;
  m_axis.tready    = 1'b1;

  // ==========================================================================
  // Power-up reset with the source waiting
  // ==========================================================================
  source.enabled = 1;
  repeat (4) @(posedge clk);
  sample_ready(12, high_count);
  check(high_count == 0, "tready low while rst_n is low");
  check(m_axis.tvalid === 1'b0, "m_axis_tvalid low while rst_n is low");
  check(irq === 1'b0, "irq low while rst_n is low");
  release_chip_reset("power-up reset", 0);

  program_link(link);
  host.write(PCPM_A_SYNC_PAT_HI, 32'h0000_00A5);
  host.write(PCPM_A_IRQ_ENABLE,  32'h0000_00FF);
  host.write(PCPM_A_CTRL,        32'h0000_0001);

  // ==========================================================================
  // Input pacing
  // ==========================================================================
  // tvalid stays high, so every transfer is paced by tready alone
  source.fifo_mode = 1;
  repeat (8) @(posedge clk);
  sent        = source.sent_count;
  last_accept = 0;
  bad_spacing = 0;
  for (longint unsigned clock = 1; clock <= 400; clock++) begin
    @(posedge clk);
    if (s_axis.tvalid === 1'b1 && s_axis.tready === 1'b1) begin
      if (last_accept != 0 && clock - last_accept != 4) bad_spacing++;
      last_accept = clock;
    end
  end
  check(bad_spacing == 0, $sformatf("%0d samples not 4 clocks after the previous one", bad_spacing));
  check(source.sent_count - sent >= 99, $sformatf("%0d samples in 400 clocks with tvalid held",
                                                  source.sent_count - sent));
  source.fifo_mode = 0;

  // ==========================================================================
  // Chip reset in mid-traffic
  // ==========================================================================
  repeat (3000) @(posedge clk);
  #(pcpm_clock_period * 0.4);
  rst_n = 1'b0;
  model.reset();
  scoreboard.reset_stream();
  #(pcpm_clock_period * 0.1);
  check(s_axis.tready === 1'b0 && m_axis.tvalid === 1'b0, "outputs drop as rst_n falls");
  sample_ready(20, high_count);
  check(high_count == 0, "tready low during a mid-traffic chip reset");
  check(m_axis.tvalid === 1'b0, "m_axis_tvalid low during the chip reset");
  release_chip_reset("chip reset", 1);
  host.read_model(PCPM_A_SYNC_PAT_HI, "chip reset clears configuration");
  host.read_model(PCPM_A_CTRL, "chip reset clears CTRL");
  host.read_model(PCPM_A_IRQ_ENABLE, "chip reset clears IRQ_ENABLE");

  // ==========================================================================
  // Soft reset in mid-traffic
  // ==========================================================================
  program_link(link);
  host.write(PCPM_A_SYNC_PAT_HI, 32'h0000_005A);
  host.write(PCPM_A_IRQ_ENABLE,  32'h0000_0011);
  host.write(PCPM_A_CTRL,        32'h0000_0001);
  repeat (3000) @(posedge clk);

  // Datapath in reset from A+2
  host.write(PCPM_A_CTRL, 32'h0000_0003);
  sample_cycles(40, ready, valid);
  high_count = 0;
  for (int k = 2; k <= 40; k++) if (ready[k]) high_count++;
  check(high_count == 0, $sformatf("tready low from A+2 of SOFT_RST (%0d clocks high)", high_count));
  host.read_check(PCPM_A_STATUS, 32'h1 << PCPM_ST_SOFT_RST, 32'h1 << PCPM_ST_SOFT_RST,
                  "STATUS.SOFT_RST during the soft reset");
  host.read_model(PCPM_A_SYNC_PAT_HI, "soft reset keeps configuration");
  host.read_model(PCPM_A_IRQ_ENABLE, "soft reset keeps IRQ_ENABLE");
  host.read_model(PCPM_A_CTRL, "CTRL during the soft reset");
  sample_ready(200, high_count);
  check(high_count == 0, "tready low through the soft reset");

  release_soft_reset();
  host.read_check(PCPM_A_STATUS, 32'h0, 32'h1 << PCPM_ST_SOFT_RST, "STATUS.SOFT_RST clear");
  host.read_model(PCPM_A_CTRL, "CTRL after the soft reset");

  // ==========================================================================
  // Chip reset during the soft reset
  // ==========================================================================
  repeat (500) @(posedge clk);
  host.write(PCPM_A_CTRL, 32'h0000_0003);
  repeat (20) @(posedge clk);
  #(pcpm_clock_period * 0.6);
  rst_n = 1'b0;
  model.reset();
  scoreboard.reset_stream();
  sample_ready(10, high_count);
  check(high_count == 0, "tready low with both resets");
  release_chip_reset("chip reset over soft reset", 2);
  host.read_model(PCPM_A_CTRL, "chip reset clears SOFT_RST");

  repeat (2000) @(posedge clk);
  source.enabled = 0;
  repeat (20) @(posedge clk);
endtask
