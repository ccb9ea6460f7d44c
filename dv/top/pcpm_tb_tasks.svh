// ============================================================================
// pcpm_tb_tasks.svh : shared testbench tasks
// ============================================================================

// ============================================================================
// Environment
// ============================================================================
function automatic void build_env();
  rng        = new(seed);
  sink_rng   = new(seed + 7);
  frames     = new();
  tx         = new(frames);
  channel    = new(tx, rng);
  scoreboard = new(frames);
  source     = new(s_axis, channel);
  sink       = new(m_axis, scoreboard, sink_rng);
  model      = new();
  host       = new(apb, model);
  channel.sample_w = SAMPLE_W;
endfunction

// ============================================================================
// Resets
// ============================================================================
task automatic apply_reset(int unsigned clocks = 16);
  #(pcpm_clock_period * 0.3);
  rst_n = 1'b0;
  model.reset();
  scoreboard.reset_stream();
  repeat (clocks) @(posedge clk);
  rst_n <= 1'b1;
endtask

// ============================================================================
// Configuration
// ============================================================================
typedef struct {
  bit [1:0]    index_pair;
  real         clocks_per_symbol;
  real         samples_per_symbol;
  int unsigned cic_factor;
  bit [1:0]    hb_mode;
  real         ebn0_db;
  real         freq_offset;
  real         clock_ppm;
  int unsigned frame_len;
  int unsigned frames_wanted;
  int unsigned spare_frames;
  int unsigned tb_depth;
  int unsigned tent_depth;
  bit [7:0]    bit_map;
} pcpm_link_t;

function automatic pcpm_link_t default_link();
  pcpm_link_t link;
  link.index_pair         = 0;
  link.clocks_per_symbol  = 25.0;
  link.samples_per_symbol = 5.0;
  link.cic_factor         = 1;
  link.hb_mode            = PCPM_HB_BYPASS;
  link.ebn0_db            = 30.0;
  link.freq_offset        = 0.01;
  link.clock_ppm          = 100.0;
  link.frame_len          = 1024;
  link.frames_wanted      = 4;
  link.spare_frames       = 2;
  link.tb_depth           = 64;
  link.tent_depth         = 2;
  link.bit_map            = 8'hE4;
  return link;
endfunction

// Farrow step in Q2.30: Farrow input samples per output sample
function automatic bit [31:0] farrow_step(pcpm_link_t link);
  real rate = link.samples_per_symbol / link.cic_factor;
  if (link.hb_mode == PCPM_HB_DECIM) rate = rate / 2.0;
  return $rtoi(rate / 4.0 * 1073741824.0 + 0.5);
endfunction

// Plusargs override the channel of a link: +EBN0, +OFFSET (fraction of the
// symbol rate), +PPM and +DATA (pn, zero, one, alt, alt_symbols, fill or
// sync, with +FILL_BYTE, or +FILL_REPEAT for a 16-bit word, in hex for fill),
// the detector depths: +TB_DEPTH and +TENT_DEPTH, and the input ratio:
// +SPS sets the input samples per symbol at the same clocks per sample,
// +CPS then sets the clocks per symbol, +CIC the CIC factor, and
// +HB_FILTER runs the half-band at the input rate (RATE 0x201 with a CIC
// factor of 1) or +HB_DECIM decimates by 2 in it
function automatic pcpm_link_t link_overrides(pcpm_link_t link);
  string    data = "pn";
  bit [7:0] fill;
  bit [15:0] word;
  real      sps;
  if ($value$plusargs("SPS=%f", sps)) begin
    link.clocks_per_symbol  = link.clocks_per_symbol / link.samples_per_symbol * sps;
    link.samples_per_symbol = sps;
  end
  void'($value$plusargs("CPS=%f", link.clocks_per_symbol));
  void'($value$plusargs("CIC=%d", link.cic_factor));
  if ($test$plusargs("HB_FILTER")) link.hb_mode = PCPM_HB_FILTER;
  if ($test$plusargs("HB_DECIM")) link.hb_mode = PCPM_HB_DECIM;
  void'($value$plusargs("TB_DEPTH=%d", link.tb_depth));
  void'($value$plusargs("TENT_DEPTH=%d", link.tent_depth));
  void'($value$plusargs("EBN0=%f", link.ebn0_db));
  void'($value$plusargs("OFFSET=%f", link.freq_offset));
  void'($value$plusargs("PPM=%f", link.clock_ppm));
  void'($value$plusargs("DATA=%s", data));
  case (data)
    "zero":  frames.data_mode = PCPM_DATA_ZERO;
    "one":   frames.data_mode = PCPM_DATA_ONE;
    "alt":   frames.data_mode = PCPM_DATA_ALT;
    "fill": begin
      frames.data_mode = PCPM_DATA_FILL;
      if ($value$plusargs("FILL_BYTE=%h", fill)) frames.fill_byte = fill;
      if ($value$plusargs("FILL_WORD=%h", word)) begin
        frames.fill_word    = word;
        frames.fill_word_on = 1'b1;
      end
      if ($value$plusargs("FILL_REPEAT=%h", word)) begin
        frames.fill_word        = word;
        frames.fill_word_repeat = 1'b1;
      end
    end
    "alt_symbols": begin
      frames.data_mode = PCPM_DATA_FILL;
      frames.fill_byte = 8'h99;
    end
    "sync":  frames.data_mode = PCPM_DATA_SYNC;
    default: frames.data_mode = PCPM_DATA_PN;
  endcase
  return link;
endfunction

// Payload start at a seeded point of the PN23 sequence, on a generator of its
// own so that the channel draws of a seed stay the same. From the all-ones
// state the first few hundred bits hold long runs of equal bits, which the
// first search dwell of every trial would see. +PN_FIXED keeps that start.
function automatic void seed_payload_start();
  pcpm_rng pn_rng;
  if (!$test$plusargs("PN_FIXED")) begin
    pn_rng          = new(seed + 13);
    frames.pn_state = 23'(pn_rng.next32() % 32'h7F_FFFF) + 23'd1;
  end
  note($sformatf("payload PN23 start 0x%06h", frames.pn_state));
endfunction

// Symbol timing, carrier phase and index phase of a trial on a generator of
// their own, so that the channel draws of a seed stay the same, and the
// payload start. Index phase 1 sends the first symbol with the second index
// of the pair; +INDEX_PHASE overrides the draw. Called after setup_link.
function automatic void seed_trial_start();
  pcpm_rng     start_rng = new(seed + 17);
  int unsigned index_phase;
  int unsigned k;
  tx.position           = start_rng.uniform() - 1.0e-9;
  channel.carrier_phase = pcpm_pi * (2.0 * start_rng.uniform() - 1.0);
  index_phase           = start_rng.next32() % 2;
  void'($value$plusargs("INDEX_PHASE=%d", index_phase));
  if (index_phase % 2) begin
    k     = tx.k0;
    tx.k0 = tx.k1;
    tx.k1 = k;
  end
  seed_payload_start();
  note($sformatf("trial start: timing %.3f symbol, carrier phase %.3f rad, index phase %0d", tx.position,
                 channel.carrier_phase, index_phase % 2));
endfunction

task automatic setup_link(pcpm_link_t link);
  int dc_code;
  tx.set_index_pair(link.index_pair);
  tx.sps                   = link.samples_per_symbol;
  tx.clock_ppm             = link.clock_ppm;
  tx.bit_map               = link.bit_map;
  // +NO_NOISE: the signal alone, as at an infinite Eb/N0
  channel.noise_on         = !$test$plusargs("NO_NOISE");
  channel.ebn0_db          = link.ebn0_db;
  channel.freq_offset      = link.freq_offset;
  // +RAMP: Doppler ramp in cycles per symbol, per symbol
  void'($value$plusargs("RAMP=%f", channel.freq_ramp));
  // +DC_I, +DC_Q: converter offset in LSB of the 16-bit left-justified input
  if ($value$plusargs("DC_I=%d", dc_code)) channel.dc_i = dc_code / 32768.0;
  if ($value$plusargs("DC_Q=%d", dc_code)) channel.dc_q = dc_code / 32768.0;
  if (channel.dc_i != 0.0 || channel.dc_q != 0.0)
    note($sformatf("converter offset %.0f %.0f LSB", channel.dc_i * 32768.0, channel.dc_q * 32768.0));
  frames.frame_len         = link.frame_len;
  sink.frame_bytes         = link.frame_len / 8;
  source.clocks_per_sample = link.clocks_per_symbol / link.samples_per_symbol;
endtask

// DC estimator shift of the rate plan: the reset 12 at 5 input samples per
// symbol, one more per doubling of the ratio up to 19, so that the time
// constant stays near 820 symbols
function automatic int unsigned dc_shift(pcpm_link_t link);
  int shift = 12 + $rtoi($floor($ln(link.samples_per_symbol / 5.0) / $ln(2.0) + 0.5));
  if (shift < 12) shift = 12;
  if (shift > 19) shift = 19;
  return shift;
endfunction

// The loop errors follow the learnt amplitude, so the tracking shifts keep
// their reset values at every rate. +TIM_STEPS and +PLL_STEPS lower them for
// trials.
function automatic int unsigned timing_steps();
  int steps = 0;
  void'($value$plusargs("TIM_STEPS=%d", steps));
  return (steps < 0) ? 0 : steps;
endfunction

function automatic int unsigned pll_steps();
  int steps = 0;
  void'($value$plusargs("PLL_STEPS=%d", steps));
  return (steps < 0) ? 0 : steps;
endfunction

// Both shifts of a pair lowered by steps, each held at zero
function automatic bit [31:0] lower_shifts(bit [31:0] value, int unsigned steps);
  int unsigned kp = value[4:0];
  int unsigned ki = value[12:8];
  kp = (kp > steps) ? kp - steps : 0;
  ki = (ki > steps) ? ki - steps : 0;
  return {19'h0, 5'(ki), 3'h0, 5'(kp)};
endfunction

task automatic program_link(pcpm_link_t link);
  bit [31:0] in_dc;

  host.write(PCPM_A_RATE,        {22'h0, link.hb_mode, 8'(link.cic_factor)});
  if (dc_shift(link) != (PCPM_R_IN_DC & 32'h1F))
    host.write(PCPM_A_IN_DC,     (PCPM_R_IN_DC & ~32'h1F) | dc_shift(link));
  if (timing_steps() > 0)
    host.write(PCPM_A_TIM_TRK,   lower_shifts(PCPM_R_TIM_TRK, timing_steps()));
  if (pll_steps() > 0)
    host.write(PCPM_A_PLL_TRK,   lower_shifts(PCPM_R_PLL_TRK, pll_steps()));
  host.write(PCPM_A_FARROW_STEP, farrow_step(link));
  if ($value$plusargs("IN_DC=%h", in_dc)) host.write(PCPM_A_IN_DC, in_dc);
  host.write(PCPM_A_INDEX,       {30'h0, link.index_pair});
  host.write(PCPM_A_BIT_MAP,     {24'h0, link.bit_map});
  host.write(PCPM_A_SYNC_PAT_LO, frames.sync_pattern[31:0]);
  host.write(PCPM_A_SYNC_PAT_HI, frames.sync_pattern[63:32]);
  host.write(PCPM_A_FRAME_LEN,   link.frame_len);
  host.write(PCPM_A_TRELLIS,     {21'h0, 3'(link.tent_depth), 1'b0, 7'(link.tb_depth)});
  host.write(PCPM_A_COMMIT,      32'h1);
  model.commit();
endtask

// ============================================================================
// Sync pattern
// ============================================================================
// +SYNC_BITS picks the pattern of that length (16, 24, 32, 48 or 64) and
// +SYNC_TOL the tolerated errors, both written with a commit. Every pattern
// lies 6 or more bits from every other window of a frame of the fill 0xB4.
// +SYNC_PAT (hex) replaces the pattern of the length.
function automatic void sync_overrides();
  int unsigned bits = 32;
  void'($value$plusargs("SYNC_BITS=%d", bits));
  case (bits)
    16:      frames.sync_pattern = 64'hEB90;
    24:      frames.sync_pattern = 64'hFA_F320;
    48:      frames.sync_pattern = 64'hFE6B_2840_3C5A;
    64:      frames.sync_pattern = 64'h95D4_83A6_086D_1EC5;
    default: begin
      frames.sync_pattern = 64'hFE6B_2840;
      bits                = 32;
    end
  endcase
  void'($value$plusargs("SYNC_PAT=%h", frames.sync_pattern));
  frames.sync_len = bits;
endfunction

task automatic program_sync();
  bit [31:0]   sync_cfg  = {PCPM_R_SYNC_CFG[31:7], 7'(frames.sync_len)};
  int unsigned tolerance = PCPM_R_SYNC_CFG[13:8];
  void'($value$plusargs("SYNC_TOL=%d", tolerance));
  sync_cfg[13:8] = 6'(tolerance);
  if (sync_cfg == PCPM_R_SYNC_CFG && frames.sync_pattern == {PCPM_R_SYNC_PAT_HI, PCPM_R_SYNC_PAT_LO}) return;
  host.write(PCPM_A_SYNC_PAT_LO, frames.sync_pattern[31:0]);
  host.write(PCPM_A_SYNC_PAT_HI, frames.sync_pattern[63:32]);
  host.write(PCPM_A_SYNC_CFG,    sync_cfg);
  host.write(PCPM_A_COMMIT,      32'h1);
  model.commit();
  note($sformatf("sync pattern 0x%016h, %0d bits, %0d errors tolerated", frames.sync_pattern, frames.sync_len,
                 tolerance));
endtask

// ============================================================================
// Rate plan
// ============================================================================
// +RATE_REG, +FARROW_REG, +IN_DC_REG and +TIM_ACQ_REG to +PLL_TRK_REG (hex)
// are the register values that the interface specification gives for the
// input ratio, read back and compared
task automatic check_rate_plan();
  bit [31:0] value;
  bit [31:0] expected;
  if ($value$plusargs("RATE_REG=%h", expected)) begin
    host.read(PCPM_A_RATE, value);
    check(value == expected, $sformatf("RATE 0x%08x, rate plan 0x%08x", value, expected));
  end
  if ($value$plusargs("FARROW_REG=%h", expected)) begin
    host.read(PCPM_A_FARROW_STEP, value);
    check(value == expected, $sformatf("FARROW_STEP 0x%08x, rate plan 0x%08x", value, expected));
  end
  if ($value$plusargs("IN_DC_REG=%h", expected)) begin
    host.read(PCPM_A_IN_DC, value);
    check(value == expected, $sformatf("IN_DC 0x%08x, rate plan 0x%08x", value, expected));
  end
  if ($value$plusargs("TIM_ACQ_REG=%h", expected)) begin
    host.read(PCPM_A_TIM_ACQ, value);
    check(value == expected, $sformatf("TIM_ACQ 0x%08x, rate plan 0x%08x", value, expected));
  end
  if ($value$plusargs("TIM_TRK_REG=%h", expected)) begin
    host.read(PCPM_A_TIM_TRK, value);
    check(value == expected, $sformatf("TIM_TRK 0x%08x, rate plan 0x%08x", value, expected));
  end
  if ($value$plusargs("PLL_ACQ_REG=%h", expected)) begin
    host.read(PCPM_A_PLL_ACQ, value);
    check(value == expected, $sformatf("PLL_ACQ 0x%08x, rate plan 0x%08x", value, expected));
  end
  if ($value$plusargs("PLL_TRK_REG=%h", expected)) begin
    host.read(PCPM_A_PLL_TRK, value);
    check(value == expected, $sformatf("PLL_TRK 0x%08x, rate plan 0x%08x", value, expected));
  end
endtask

// ============================================================================
// Status
// ============================================================================
function automatic string status_text(bit [31:0] status);
  return $sformatf("acq %0d car %b tim %b trl %b frame %0d hyp %b pend %b soft %b ovf %b blank %b",
                   status[2:0], status[PCPM_ST_CAR_LOCK], status[PCPM_ST_TIM_LOCK],
                   status[PCPM_ST_TRL_LOCK], status[7:6], status[PCPM_ST_HYP_SEL],
                   status[PCPM_ST_COMMIT_PEND], status[PCPM_ST_SOFT_RST],
                   status[PCPM_ST_OVERFLOW], status[PCPM_ST_BLANKING]);
endfunction

// Poll STATUS until enough good frames arrive or the budget runs out.
// Every change of STATUS is logged, and the first frame LOCK is kept.
longint unsigned frame_lock_symbol;

task automatic wait_frames(int unsigned wanted, longint unsigned budget, output bit [31:0] status);
  bit [31:0]       last_status = 32'hFFFF_FFFF;
  longint unsigned start       = cycle;
  frame_lock_symbol = 0;
  while (scoreboard.frames_ok < wanted && cycle - start < budget) begin
    repeat (2000) @(posedge clk);
    host.read(PCPM_A_STATUS, status);
    if (status[7:6] == PCPM_FRM_LOCK && frame_lock_symbol == 0) frame_lock_symbol = tx.symbol_count;
    if (status != last_status) begin
      note($sformatf("symbol %0d: %s, %s", tx.symbol_count, status_text(status), scoreboard.summary()));
      last_status = status;
    end
  end
endtask

// ============================================================================
// End of test
// ============================================================================
// +TRACE_SYMBOLS: loop state at every decided symbol, for comparing runs
task automatic trace_symbols();
  longint unsigned count = 0;
`ifndef PCPM_GATE
  forever begin
    @(posedge clk);
    if (u_dut.vit_sym_valid) begin
      count++;
      $display("sym %0d cycle %0d acq %0d hyp %0d freq %0d tint %0d u %0d frame %0d", count, cycle,
               u_dut.sync_state, u_dut.sync_hyp_sel, $signed(u_dut.nco_freq), $signed(u_dut.sync_timing_int),
               u_dut.vit_sym, u_dut.fs_state);
    end
  end
`endif
endtask

// +TRACE_HOLD: every loss increment of the controller with the channel's
// dropout state and the quiet mean, and both spans of the statistic after
// each part in TRACK
task automatic trace_hold();
  bit faded;
  bit step_seen = 0;
`ifndef PCPM_GATE
  forever begin
    @(posedge clk);
    faded = 0;
    foreach (channel.fades[f])
      if (channel.sample_count >= channel.fades[f].start &&
          channel.sample_count < channel.fades[f].start + channel.fades[f].length &&
          channel.fades[f].gain_db <= -200.0)
        faded = 1;
    if (u_dut.u_sync.u_ctrl.u_stat.stat_inc_valid_s0)
      $display("hold: sym %0d st %0d fade %0d inc %0d both %0d level %0d amp %0d scale %0d peak %0d res %0d guarded %0d held %0d loop_amp %0d quiet_amp %0d quiet %0d quiet_level %0d",
               tx.symbol_count, u_dut.sync_state, faded, $signed(u_dut.u_sync.u_ctrl.u_stat.stat_inc),
               u_dut.u_sync.u_ctrl.u_stat.stat_both, u_dut.u_sync.u_ctrl.u_stat.stat_level,
               u_dut.u_sync.u_amp.amp_mean, u_dut.u_sync.u_amp.amp_scale,
               u_dut.u_sync.u_ctrl.u_stat.stat_peak_inc_s0, u_dut.u_sync.u_ctrl.u_stat.stat_res_inc_s0,
               u_dut.u_sync.u_ctrl.u_stat.stat_floor_s0, $signed(u_dut.u_sync.u_ctrl.u_stat.stat_hold_inc),
               u_dut.u_sync.u_amp.loop_mean, u_dut.u_sync.u_amp.quiet_mean, u_dut.u_sync.u_amp.amp_quiet,
               u_dut.u_sync.u_amp.quiet_level);
    if (step_seen)
      $display("hold_span: sym %0d parts %0d span %0d long %0d", tx.symbol_count,
               u_dut.u_sync.u_ctrl.u_stat.stat_parts, $signed(u_dut.u_sync.u_ctrl.u_stat.stat_span),
               $signed(u_dut.u_sync.u_ctrl.u_stat.stat_long));
    step_seen = u_dut.u_sync.u_ctrl.u_stat.stat_step;
  end
`endif
endtask

task automatic watchdog();
  while (cycle < watchdog_cycles) @(posedge clk);
  check(0, $sformatf("watchdog: test %s still running after %0d clocks", test_name, watchdog_cycles));
  finish_test();
endtask

function automatic int unsigned checker_errors();
  return u_dut.u_s_axis_chk.error_count + u_dut.u_m_axis_chk.error_count +
         u_dut.u_apb_chk.error_count + u_dut.u_top_chk.error_count;
endfunction

// Entries to STEP, the timing step of the acquisition
int unsigned acq_steps = 0;
`ifndef PCPM_GATE
logic [2:0] acq_step_last = 3'd0;

always @(posedge clk) begin
  if (u_dut.sync_state == PCPM_ACQ_STEP && acq_step_last != PCPM_ACQ_STEP) acq_steps++;
  acq_step_last <= u_dut.sync_state;
end
`endif

task automatic finish_test();
  int unsigned assertion_errors = checker_errors();
  int unsigned passed = checks_passed + host.passed;
  int unsigned failed = checks_failed + host.failed + assertion_errors;
  if (assertion_errors > 0) note($sformatf("%0d assertion failures", assertion_errors));
  if (acq_steps > 0) note($sformatf("%0d timing steps of the acquisition", acq_steps));
  note($sformatf("test %s done at cycle %0d: %s", test_name, cycle, scoreboard.summary()));
  $display("%0d passed, %0d failed", passed, failed);
  if (failed > 0) $fatal(1, "test %s failed", test_name);
  $finish;
endtask
