// ============================================================================
// pcpm_test_ber.svh : payload bit error rate of a locked link
// ============================================================================

// Cold start at the top rate with all loops closed, then the payload bits of
// the locked frames are compared with the transmitted ones until +BITS
// (200,000 by default) are counted. +PAIR picks the index pair, and +SETTLE
// holds the count off for that many symbols after frame LOCK (0 by default).
// +IN_CLIP writes that register before the start. +TRACE logs the loop
// registers at every status poll, +TRACE_BITS logs every payload bit error
// by frame and bit, +TRACE_FROM and +TRACE_TO log every symbol strobe
// between those transmitter symbols, and +IMPAIR adds the bad-input channel
// of the acceptance runs. +RATE=low runs the link of the low-rate trials, 40
// samples per symbol through CIC 5 and the half-band at 0.5 Msym/s, and
// +RATE=mid 16 samples per symbol through CIC 2 and the half-band at 64
// clocks per symbol, where a 50-sample burst spans about 3 symbols.
// The rate is judged by the BER script, or here against +MAX_BER when given,
// and +MAX_LOSSES bounds the losses of lock counted with the bits. +SPS and
// the other ratio plusargs set the input ratio, and +RATE_REG and the other
// register plusargs of the ratio cold starts check its registers.
// Per-symbol loop trace: sampling phase as in the acquisition trace, early
// and late difference, timing integrator, PLL error and frequency, the
// tentative pair and the resolver
task automatic ber_symbol_trace();
  longint unsigned from = 0;
  longint unsigned upto = 0;
  real             instants[$];
  real             instant;
  real             phase = 0.0;
  longint unsigned inputs = 0;
  longint unsigned sent = 0;
`ifndef PCPM_GATE
  void'($value$plusargs("TRACE_FROM=%d", from));
  void'($value$plusargs("TRACE_TO=%d", upto));
  forever begin
    @(posedge clk);
    if (u_dut.u_rsmp.u_farrow.far_in_valid) inputs++;
    if (u_dut.u_rsmp.u_farrow.far_emit)
      instants.push_back(real'(inputs) - 2.0 + real'(u_dut.u_rsmp.u_farrow.far_pos[29:0]) / 1073741824.0);
    if (u_dut.u_rsmp.u_farrow.far_v_s7 && instants.size() > 0) begin
      instant = instants.pop_front() * (1.0 + tx.clock_ppm * 1.0e-6) / tx.sps;
      if (u_dut.u_rsmp.u_farrow.far_next_phase == 2'd0) phase = instant - $floor(instant);
    end
    if (tx.symbol_count >= from && tx.symbol_count <= upto) begin
      if (tx.symbol_count != sent)
        $display("tx: %0d alpha %0d %0d %0d", tx.symbol_count, tx.alpha_history[0], tx.alpha_history[1],
                 tx.alpha_history[2]);
      if (u_dut.ssp_dec_valid)
        $display("sym: %0d st %0d ph %0.4f on %0d %0d el %0d %0d int %0d freq %0d hyp %0d im %0d %0d",
                 tx.symbol_count, u_dut.sync_state, phase, $signed(u_dut.ssp_yon_re),
                 $signed(u_dut.ssp_yon_im), $signed(u_dut.ssp_ye_re), $signed(u_dut.ssp_yl_re),
                 $signed(u_dut.sync_timing_int), $signed(u_dut.nco_freq), u_dut.sync_hyp_sel,
                 $signed(u_dut.ssp_ye_im), $signed(u_dut.ssp_yl_im));
      if (u_dut.vit_tent_valid)
        $display("tent: %0d id %0d pair %0d phase %0d", tx.symbol_count, u_dut.vit_tent_sym_id,
                 u_dut.vit_tent_pair, u_dut.vit_tent_phase);
      if (u_dut.vit_res_valid)
        $display("res: %0d winner %0d margin %0d", tx.symbol_count, u_dut.vit_res_winner,
                 $signed(u_dut.vit_res_margin));
    end
    sent = tx.symbol_count;
  end
`endif
endtask

task automatic test_ber();
  pcpm_link_t      link   = default_link();
  int unsigned     pair   = 0;
  longint unsigned wanted = 200_000;
  longint unsigned settle = 0;
  real             max_ber = -1.0;
  int              max_losses = -1;
  longint unsigned acquire_budget;
  longint unsigned count_budget;
  longint unsigned start;
  bit [31:0]       status;
  bit [31:0]       last_status = 32'hFFFF_FFFF;
  bit [31:0]       losses;
  longint unsigned burst_samples = 0;
  longint unsigned count_symbols = 0;
  bit              locked = 0;
  string           rate = "default";
  bit [31:0]       in_clip;

  link.clocks_per_symbol  = 20.0;
  link.samples_per_symbol = 5.0;
  void'($value$plusargs("PAIR=%d", pair));
  void'($value$plusargs("BITS=%d", wanted));
  void'($value$plusargs("SETTLE=%d", settle));
  void'($value$plusargs("MAX_BER=%f", max_ber));
  void'($value$plusargs("MAX_LOSSES=%d", max_losses));
  void'($value$plusargs("RATE=%s", rate));
  if (rate == "low") begin
    link.clocks_per_symbol  = 1150.0;
    link.samples_per_symbol = 40.0;
    link.cic_factor         = 5;
    link.hb_mode            = PCPM_HB_DECIM;
  end else if (rate == "mid") begin
    link.clocks_per_symbol  = 64.0;
    link.samples_per_symbol = 16.0;
    link.cic_factor         = 2;
    link.hb_mode            = PCPM_HB_DECIM;
  end
  link.index_pair         = 2'(pair);
  link = link_overrides(link);
  trace_loops = $test$plusargs("TRACE");
  scoreboard.trace_bits = $test$plusargs("TRACE_BITS");
  if ($test$plusargs("TRACE_FROM")) begin
    fork
      ber_symbol_trace();
    join_none
  end

  // Budgets
  // Half the frames may be lost to relocks before the count gives up.
  acquire_budget  = longint'(20_000 * link.clocks_per_symbol);
  count_budget    = longint'((wanted / (link.frame_len - frames.sync_len) + 4) * 2 *
                             (link.frame_len / 2.0) * link.clocks_per_symbol);
  watchdog_cycles = cycle + acquire_budget + count_budget + longint'(settle * link.clocks_per_symbol) + 100_000;
  note($sformatf("link: pair %0d, %.2f clocks and %.3f samples per symbol, Eb/N0 %.2f dB",
                 link.index_pair, link.clocks_per_symbol, link.samples_per_symbol, link.ebn0_db));
  note($sformatf("link: offset %.3f of symbol rate, %.0f ppm, %0d bits wanted, %0d symbols settling",
                 link.freq_offset, link.clock_ppm, wanted, settle));

  // Cold start
  seed_payload_start();
  setup_link(link);
  apply_impairments();
  apply_reset();
  @(posedge clk);
  program_link(link);
  if ($value$plusargs("IN_CLIP=%h", in_clip)) host.write(PCPM_A_IN_CLIP, in_clip);
  check_rate_plan();
`ifndef PCPM_GATE
  if ($test$plusargs("TRACE_ACQ")) start_acq_trace(link);
`endif
  host.write(PCPM_A_CTRL, 32'h0000_0001);
  source.enabled = 1;

  // Frame lock
  start = cycle;
  while (!locked && cycle - start < acquire_budget) begin
    repeat (2000) @(posedge clk);
    host.read(PCPM_A_STATUS, status);
    locked = (status[7:6] == PCPM_FRM_LOCK);
  end
  frame_lock_symbol = tx.symbol_count;
  note($sformatf("symbol %0d: %s", tx.symbol_count, status_text(status)));
  check(locked, $sformatf("frame LOCK within %0d symbols", tx.symbol_count));

  // Bit count
  if (locked) begin
    start = tx.symbol_count;
    while (tx.symbol_count < start + settle) @(posedge clk);
    host.write(PCPM_A_CNT_CTRL, 32'h3);
    burst_samples = channel.impulse_count;
    count_symbols = tx.symbol_count;
    scoreboard.tally_bits = 1;
    fork
      trace_frame_errors(frame_lock_symbol);
    join_none
    start = cycle;
    while (scoreboard.payload_bits < wanted && cycle - start < count_budget) begin
      repeat (2000) @(posedge clk);
      host.read(PCPM_A_STATUS, status);
      if (trace_loops) trace_loop_state(status);
      if (status[7:6] != last_status[7:6] || status[2:0] != last_status[2:0] ||
          status[PCPM_ST_HYP_SEL] != last_status[PCPM_ST_HYP_SEL])
        note($sformatf("symbol %0d: %s, %0d bits counted", tx.symbol_count, status_text(status),
                       scoreboard.payload_bits));
      last_status = status;
    end
    scoreboard.tally_bits = 0;
    burst_samples = channel.impulse_count - burst_samples;
    count_symbols = tx.symbol_count - count_symbols;
    host.write(PCPM_A_CNT_CTRL, 32'h1);
    host.read(PCPM_A_CNT_LOSS, losses);
    check(scoreboard.payload_bits >= wanted,
          $sformatf("%0d of %0d bits counted in %0d clocks", scoreboard.payload_bits, wanted, cycle - start));
  end

  // Result
  note(scoreboard.summary());
  $display("ber: pair %0d ebn0 %.2f bits %0d errors %0d missing %0d frames %0d losses %0d locked %0d",
           link.index_pair, link.ebn0_db, scoreboard.payload_bits, scoreboard.bit_errors,
           scoreboard.bits_missing, scoreboard.tally_frames, losses, locked);
  if ($test$plusargs("IMPAIR"))
    $display("impair: bursts %0d clipped %0d samples %0d symbols %0d",
             burst_samples / channel.impulse_length, channel.clipped_count, channel.sample_count,
             count_symbols);
  if (max_losses >= 0)
    check(locked && losses <= max_losses,
          $sformatf("%0d losses of lock while counting, at most %0d wanted", losses, max_losses));
  if (max_ber >= 0.0)
    check(real'(scoreboard.bit_errors) <= max_ber * real'(scoreboard.payload_bits),
          $sformatf("BER %0d errors in %0d bits, at most %g wanted", scoreboard.bit_errors,
                    scoreboard.payload_bits, max_ber));
endtask
