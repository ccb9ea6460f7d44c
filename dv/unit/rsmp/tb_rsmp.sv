// ============================================================================
// tb_rsmp.sv : pcpm_rsmp unit testbench with reference model
// ============================================================================

`timescale 1ns / 1ps

module tb_rsmp;

  localparam real PI = 3.14159265358979;
  localparam longint ONE = 64'd1 << 30;
  localparam longint ACC_MOD = 64'd1 << 40;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic        clk = 1'b0;
  logic        rst_n = 1'b1;
  logic [ 6:0] reg_cic_factor = 7'd1;
  logic [ 1:0] reg_hb_mode = 2'd0;
  logic [31:0] reg_farrow_step = 32'h4000_0000;
  logic        reg_commit_acq = 1'b0;
  logic [25:0] sync_timing_corr = '0;
  logic        sync_slip = 1'b0;
  logic        in_valid = 1'b0;
  logic [15:0] in_i = '0;
  logic [15:0] in_q = '0;
  logic        in_blank = 1'b0;
  logic        rsmp_valid;
  logic [15:0] rsmp_i;
  logic [15:0] rsmp_q;
  logic [ 1:0] rsmp_sym_phase;
  logic        rsmp_parity;
  logic        rsmp_sym_start;
  logic        rsmp_blank;

  always #1 clk = ~clk;

  // Cycle watchdog, well above the clocks of every case together
  localparam longint WATCHDOG_CYCLES = 64'd8_000_000;
  longint watchdog_cycles = 0;

  always @(posedge clk) begin
    watchdog_cycles <= watchdog_cycles + 1;
    if (watchdog_cycles >= WATCHDOG_CYCLES)
      $fatal(1, "tb_rsmp: cycle watchdog at %0d cycles", watchdog_cycles);
  end

  pcpm_rsmp dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .reg_cic_factor  (reg_cic_factor),
      .reg_hb_mode     (reg_hb_mode),
      .reg_farrow_step (reg_farrow_step),
      .reg_commit_acq  (reg_commit_acq),
      .sync_timing_corr(sync_timing_corr),
      .sync_slip       (sync_slip),
      .in_valid        (in_valid),
      .in_i            (in_i),
      .in_q            (in_q),
      .in_blank        (in_blank),
      .rsmp_valid      (rsmp_valid),
      .rsmp_i          (rsmp_i),
      .rsmp_q          (rsmp_q),
      .rsmp_sym_phase  (rsmp_sym_phase),
      .rsmp_parity     (rsmp_parity),
      .rsmp_sym_start  (rsmp_sym_start),
      .rsmp_blank      (rsmp_blank)
  );

  // ==========================================================================
  // Check counters
  // ==========================================================================
  int n_pass = 0;
  int n_fail = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      n_pass++;
    end else begin
      n_fail++;
      if (n_fail <= 20) $display("FAIL @%0t: %s", $time, what);
    end
  endfunction

  // ==========================================================================
  // Random source
  // ==========================================================================
  longint unsigned rng_state = seeded_state(64'h0FED_CBA9_8765_4321);
  // Stimulus seed from +SEED, as the top-level testbench takes it
  function automatic longint unsigned seeded_state(longint unsigned base);
    longint unsigned seed = 1;
    longint unsigned mixed;
    void'($value$plusargs("SEED=%d", seed));
    mixed = base ^ ((seed - 1) * 64'h9E37_79B9_7F4A_7C15);
    return (mixed == 0) ? base : mixed;
  endfunction


  function automatic int unsigned rnd32();
    rng_state ^= rng_state >> 12;
    rng_state ^= rng_state << 25;
    rng_state ^= rng_state >> 27;
    return 32'((rng_state * 64'h2545_F491_4F6C_DD1D) >> 32);
  endfunction

  function automatic real uniform();
    return (real'(rnd32()) + 1.0) / 4294967297.0;
  endfunction

  function automatic real gauss();
    return $sqrt(-2.0 * $ln(uniform())) * $cos(2.0 * PI * uniform());
  endfunction

  // ==========================================================================
  // Reference model
  // ==========================================================================
  function automatic int sat16(longint value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return int'(value);
  endfunction

  function automatic longint wrap40(longint value);
    longint low;
    low = value & (ACC_MOD - 1);
    return (low >= ACC_MOD / 2) ? low - ACC_MOD : low;
  endfunction

  // Settings, read at the flush
  int     m_ratio;
  int     m_shift;
  longint m_mant;
  int     m_hb_mode;

  // CIC
  longint m_int      [2][ 4];
  longint m_dly      [2][ 4];
  int     m_count;
  int     m_gap;

  // Half-band
  int     m_line     [2][15];
  bit     m_line_blank[15];
  bit     m_hb_phase;
  localparam int HB_COEF[4] = '{20373, -5006, 1164, -147};

  // Farrow
  longint m_pos;
  int     m_win    [2][4];
  bit     m_win_blank[4];
  int     m_phase;
  bit     m_parity;
  bit     m_slip;

  typedef struct {
    int i;
    int q;
    bit blank;
  } point_t;

  point_t expected      [$];
  int     n_far_in;
  int     n_far_out;
  int     max_per_input;

  function automatic longint step_now();
    longint sum;
    sum = longint'(reg_farrow_step) + longint'($signed(sync_timing_corr));
    if (sum < 64'sh2000_0000) sum = 64'sh2000_0000;
    if (sum > 64'shFFFF_FFFF) sum = 64'shFFFF_FFFF;
    return sum;
  endfunction

  // Gain normalization from R, computed here rather than from a table
  function automatic void norm_from_ratio(int ratio);
    int     twos;
    longint odd4;
    int     k;
    twos = 0;
    while (ratio % 2 == 0) begin
      ratio /= 2;
      twos++;
    end
    odd4 = longint'(ratio) ** 4;
    k = 0;
    while ((64'd1 << k) < odd4) k++;
    m_shift = 4 * twos + k;
    m_mant  = ((64'd1 << (k + 16)) / odd4 + 1) / 2;
  endfunction

  function automatic void model_flush();
    int r;
    r = reg_cic_factor;
    if (r == 0) r = 1;
    if (r > 64) r = 64;
    m_ratio = r;
    norm_from_ratio(r);
    m_hb_mode = reg_hb_mode;
    for (int c = 0; c < 2; c++) begin
      for (int s = 0; s < 4; s++) begin
        m_int[c][s] = 0;
        m_dly[c][s] = 0;
        m_win[c][s] = 0;
      end
      for (int s = 0; s < 15; s++) m_line[c][s] = 0;
    end
    for (int s = 0; s < 4; s++) m_win_blank[s] = 0;
    for (int s = 0; s < 15; s++) m_line_blank[s] = 0;
    m_gap = 255;
    m_count = 0;
    m_hb_phase = 0;
    m_pos = 3 * ONE;
    m_phase = 3;
    m_parity = 1;
    m_slip = 0;
    expected.delete();
  endfunction

  function automatic void farrow_emit();
    longint mu, mu2, mu3;
    longint e[4];
    longint w[4];
    point_t p;
    longint sum;
    mu   = (m_pos >> 14) & 16'hFFFF;
    mu2  = (mu * mu) >> 16;
    mu3  = (mu2 * mu) >> 16;
    // slot 0 newest
    e[0] = mu3 - mu2;
    e[1] = 4 * mu2 - 3 * mu3 + mu;
    e[2] = 3 * mu3 - 5 * mu2 + 131072;
    e[3] = 2 * mu2 - mu3 - mu;
    for (int t = 0; t < 4; t++) w[t] = (e[t] + 4) >>> 3;
    for (int c = 0; c < 2; c++) begin
      sum = 0;
      for (int t = 0; t < 4; t++) sum += longint'(m_win[c][t]) * w[t];
      if (c == 0) p.i = sat16((sum + 8192) >>> 14);
      else p.q = sat16((sum + 8192) >>> 14);
    end
    p.blank = m_win_blank[0] | m_win_blank[1] | m_win_blank[2] | m_win_blank[3];
    expected.push_back(p);
    n_far_out++;
  endfunction

  function automatic void farrow_input(int x_i, int x_q, bit blank, longint step);
    int emitted;
    for (int t = 3; t > 0; t--) begin
      m_win[0][t] = m_win[0][t-1];
      m_win[1][t] = m_win[1][t-1];
      m_win_blank[t] = m_win_blank[t-1];
    end
    m_win[0][0] = x_i;
    m_win[1][0] = x_q;
    m_win_blank[0] = blank;
    n_far_in++;
    m_pos -= ONE;
    emitted = 0;
    for (int k = 0; k < 2; k++) begin
      if (m_pos < ONE) begin
        farrow_emit();
        m_pos += step;
        emitted++;
      end
    end
    if (emitted > max_per_input) max_per_input = emitted;
  endfunction

  function automatic void hb_input(int x_i, int x_q, bit blank, longint step);
    longint acc;
    int y[2];
    bit any;
    for (int s = 14; s > 0; s--) begin
      m_line[0][s] = m_line[0][s-1];
      m_line[1][s] = m_line[1][s-1];
      m_line_blank[s] = m_line_blank[s-1];
    end
    m_line[0][0] = x_i;
    m_line[1][0] = x_q;
    m_line_blank[0] = blank;
    any = 0;
    for (int s = 0; s < 15; s++) any |= m_line_blank[s];
    m_hb_phase   = !m_hb_phase;
    if (m_hb_mode == 1 || m_hb_mode == 2) begin
      if (m_hb_mode == 2 || !m_hb_phase) begin
        for (int c = 0; c < 2; c++) begin
          acc = longint'(m_line[c][7]) <<< 15;
          for (int k = 0; k < 4; k++) begin
            acc += longint'(HB_COEF[k]) * (m_line[c][6-2*k] + m_line[c][8+2*k]);
          end
          y[c] = sat16((acc + 32768) >>> 16);
        end
        farrow_input(y[0], y[1], any, step);
      end
    end else begin
      farrow_input(x_i, x_q, blank, step);
    end
  endfunction

  function automatic void model_input(int x_i, int x_q, bit blank, longint step);
    longint comb;
    longint v;
    int y[2];
    bit dump;
    int x[2];
    x[0] = x_i;
    x[1] = x_q;
    // blank span of the CIC: 4R - 3 inputs
    m_gap = blank ? 0 : ((m_gap < 255) ? m_gap + 1 : 255);
    dump = (m_count == m_ratio - 1);
    m_count = dump ? 0 : m_count + 1;
    for (int c = 0; c < 2; c++) begin
      m_int[c][0] = wrap40(m_int[c][0] + x[c]);
      for (int s = 1; s < 4; s++) m_int[c][s] = wrap40(m_int[c][s] + m_int[c][s-1]);
      if (dump) begin
        comb = m_int[c][3];
        for (int s = 0; s < 4; s++) begin
          v = wrap40(comb - m_dly[c][s]);
          m_dly[c][s] = comb;
          comb = v;
        end
        v = comb >>> m_shift;
        y[c] = sat16((v * m_mant + 16384) >>> 15);
      end
    end
    if (dump) hb_input(y[0], y[1], m_gap <= 4 * m_ratio - 4, step);
  endfunction

  // Tag of the next output
  function automatic void next_tag(output int phase, output bit parity);
    if (m_slip) begin
      m_slip = 0;
    end else begin
      m_phase = (m_phase + 1) % 4;
      if (m_phase == 0) m_parity = !m_parity;
    end
    phase  = m_phase;
    parity = m_parity;
  endfunction

  // ==========================================================================
  // Monitor
  // ==========================================================================
  int     n_out = 0;
  int     n_in = 0;
  longint cycle = 0;
  longint last_out = -10;
  longint last_in = -10;
  int     out_since_in = 0;
  int     most_since_in = 0;
  longint step_latched;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      if (rsmp_valid) check(0, "rsmp_valid in reset");
    end else begin
      if (rsmp_blank && !rsmp_valid) check(0, "rsmp_blank without rsmp_valid");
      if (rsmp_valid) begin
        point_t p;
        int phase;
        bit parity;
        check(cycle - last_out >= 2, "output strobes without an idle clock");
        last_out = cycle;
        out_since_in++;
        if (expected.size() == 0) begin
          check(0, $sformatf("unexpected output %0d", n_out));
        end else begin
          p = expected.pop_front();
          next_tag(phase, parity);
          check($signed(rsmp_i) == p.i && $signed(rsmp_q) == p.q, $sformatf(
                "output %0d: got %0d,%0d want %0d,%0d",
                n_out,
                $signed(
                    rsmp_i
                ),
                $signed(
                    rsmp_q
                ),
                p.i,
                p.q
                ));
          check(rsmp_blank == p.blank, $sformatf(
                "output %0d: blank flag %0b want %0b", n_out, rsmp_blank, p.blank));
          check(rsmp_sym_phase == phase && rsmp_parity == parity && rsmp_sym_start == (phase == 0),
                $sformatf(
                "output %0d: tag %0d/%0b want %0d/%0b",
                n_out,
                rsmp_sym_phase,
                rsmp_parity,
                phase,
                parity
                ));
        end
        n_out++;
      end
      if (sync_slip) m_slip = 1;
      if (in_valid && !reg_commit_acq) begin
        if (out_since_in > most_since_in) most_since_in = out_since_in;
        out_since_in = 0;
        check(cycle - last_in >= 4, "input samples closer than 4 clocks");
        last_in = cycle;
        n_in++;
        model_input($signed(in_i), $signed(in_q), in_blank, step_now());
      end
      if (reg_commit_acq) model_flush();
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  real tone_phase = 0.0;
  real tone_freq = 0.011;

  task automatic send(int x_i, int x_q, int gap, bit blank = 0);
    in_valid = 1'b1;
    in_i = blank ? 16'd0 : x_i[15:0];
    in_q = blank ? 16'd0 : x_q[15:0];
    in_blank = blank;
    @(negedge clk);
    in_valid = 1'b0;
    in_blank = 1'b0;
    repeat (3 + gap) @(negedge clk);
  endtask

  // Tone plus noise, or full-scale random values when wild is set
  task automatic traffic(int count, real amplitude, bit gaps, bit wild = 0);
    int a, b;
    for (int n = 0; n < count; n++) begin
      tone_phase += 2.0 * PI * tone_freq;
      if (wild) begin
        a = int'($signed(rnd32()) >>> 16);
        b = int'($signed(rnd32()) >>> 16);
      end else begin
        a = sat16(longint'($rtoi(amplitude * $cos(tone_phase) + 200.0 * gauss())));
        b = sat16(longint'($rtoi(amplitude * $sin(tone_phase) + 200.0 * gauss())));
      end
      send(a, b, gaps ? ((uniform() < 0.3) ? int'(rnd32() % 9) : 0) : 0);
    end
  endtask

  // Tone with blanked runs of 1 to 64 samples, single blanks among them
  task automatic blank_traffic(int count, bit gaps);
    int left;
    int run;
    left = 0;
    for (int n = 0; n < count; n++) begin
      tone_phase += 2.0 * PI * tone_freq;
      if (left == 0 && uniform() < 0.01) begin
        run  = (uniform() < 0.3) ? 1 : 1 + int'(rnd32() % 64);
        left = run;
      end
      send(sat16(longint'($rtoi(9000.0 * $cos(tone_phase) + 200.0 * gauss()))),
           sat16(longint'($rtoi(9000.0 * $sin(tone_phase) + 200.0 * gauss()))),
           gaps ? ((uniform() < 0.3) ? int'(rnd32() % 9) : 0) : 0, left > 0);
      if (left > 0) left--;
    end
  endtask

  task automatic drain();
    repeat (200) @(negedge clk);
  endtask

  // With with_input set, an input sample shares the commit clock
  task automatic commit(int ratio, int mode, longint step, int corr = 0, bit with_input = 0);
    reg_cic_factor = ratio[6:0];
    reg_hb_mode = mode[1:0];
    reg_farrow_step = step[31:0];
    sync_timing_corr = corr[25:0];
    reg_commit_acq = 1'b1;
    in_valid = with_input;
    @(negedge clk);
    reg_commit_acq = 1'b0;
    in_valid = 1'b0;
    repeat (3) @(negedge clk);
  endtask

  // Run one setting and compare the whole stream
  task automatic run_case(string name, int ratio, int mode, longint step, int count, real amplitude,
                          bit gaps, bit wild = 0);
    int out_start;
    commit(ratio, mode, step);
    out_start = n_out;
    traffic(count, amplitude, gaps, wild);
    drain();
    check(expected.size() == 0, $sformatf("%s: %0d outputs missing", name, expected.size()));
    check(n_out > out_start, $sformatf("%s: no output", name));
    $display("%s: %0d inputs, %0d outputs", name, count, n_out - out_start);
  endtask

  // DR-02: exactly 4 samples per symbol in, transmitter clock off by ppm
  task automatic ppm_case(string name, real ppm, bit by_correction);
    longint step;
    int     corr;
    int     outs;
    real    expect_outs;
    int     symbols;
    longint out_before;
    step = longint'($rtoi(real'(ONE) / (1.0 + ppm * 1.0e-6) + 0.5));
    corr = 0;
    if (by_correction) begin
      corr = int'(step - ONE);
      step = ONE;
    end
    commit(1, 0, step, corr);
    out_before = n_out;
    out_since_in = 0;
    n_far_in = 0;
    n_far_out = 0;
    max_per_input = 0;
    most_since_in = 0;
    symbols = 20000;
    for (int n = 0; n < 4 * symbols; n++) begin
      tone_phase += 2.0 * PI * 0.03;
      send(sat16(longint'($rtoi(6000.0 * $cos(tone_phase)))), sat16(
           longint'($rtoi(6000.0 * $sin(tone_phase)))), 0);
    end
    drain();
    outs = n_out - int'(out_before);
    expect_outs = real'(4 * symbols) * (1.0 + ppm * 1.0e-6);
    check(expected.size() == 0, $sformatf("%s: outputs missing", name));
    check(real'(outs) - expect_outs <= 3.0 && expect_outs - real'(outs) <= 3.0, $sformatf(
          "%s: %0d outputs for %0.1f expected", name, outs, expect_outs));
    check(max_per_input <= 2 && most_since_in <= 2, $sformatf(
          "%s: %0d outputs for one input", name, most_since_in));
    check(ppm <= 0.0 || max_per_input == 2, $sformatf("%s: never two outputs", name));
    $display("%s: %0d inputs, %0d outputs (%0.1f expected), %0.3f per symbol", name, 4 * symbols,
             outs, expect_outs, real'(outs) / symbols);
  endtask

  int blank_ratios[6] = '{1, 2, 3, 5, 37, 64};
  int n_flagged = 0;

  always @(posedge clk) if (rst_n && rsmp_valid && rsmp_blank) n_flagged++;

  initial begin
    int out_start;

    // a falling edge at time 0 resets the DUT whatever its start state
    rst_n = 1'b0;
    model_flush();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // ------------------------------------------------------------------------
    // CIC factors and half-band modes
    // ------------------------------------------------------------------------
    run_case("R=1, bypass, step 1.0", 1, 0, ONE, 2000, 8000.0, 1);
    run_case("R=1, bypass, step 1.0, full scale", 1, 0, ONE, 1000, 0.0, 1, 1);
    run_case("R=2, decimate, step 1.25", 2, 1, ONE + ONE / 4, 4000, 8000.0, 1);
    run_case("R=2, filter, step 1.6", 2, 2, ONE * 8 / 5, 4000, 8000.0, 1);
    run_case("R=37, decimate, step 1.5", 37, 1, ONE * 3 / 2, 6000, 8000.0, 0, 1);
    run_case("R=37, filter, step 1.3", 37, 2, ONE * 13 / 10, 6000, 8000.0, 0);
    run_case("R=64, bypass, step 1.0", 64, 0, ONE, 8000, 8000.0, 0, 1);
    run_case("R=64, filter, step 2.0", 64, 2, 2 * ONE, 8000, 8000.0, 0);
    run_case("R=5, reserved mode, step 1.1", 5, 3, ONE * 11 / 10, 3000, 8000.0, 1);
    run_case("R=0 read as 1, filter, step 1.975", 0, 2, ONE * 79 / 40, 3000, 8000.0, 1);
    run_case("R=100 read as 64, bypass, step 1.0", 100, 0, ONE, 3000, 8000.0, 0, 1);
    run_case("R=3, filter, full scale", 3, 2, ONE * 7 / 4, 3000, 0.0, 0, 1);
    run_case("R=1, filter, full scale", 1, 2, ONE * 11 / 8, 3000, 0.0, 1, 1);
    run_case("R=1, bypass, step 1.37, full scale", 1, 0, ONE * 137 / 100, 3000, 0.0, 1, 1);

    // ------------------------------------------------------------------------
    // Every CIC factor, with full-scale DC to reach the output clamps
    // ------------------------------------------------------------------------
    for (int ratio = 1; ratio <= 64; ratio++) begin
      commit(ratio, 0, ONE);
      out_start = n_out;
      for (int n = 0; n < 6 * ratio; n++) send(32767, -32768, 0);
      traffic(8 * ratio, 0.0, 0, 1);
      for (int n = 0; n < 6 * ratio; n++) send(-32768, 32767, 0);
      drain();
      check(expected.size() == 0 && n_out > out_start, $sformatf("R=%0d sweep", ratio));
    end

    // ------------------------------------------------------------------------
    // Step clamps
    // ------------------------------------------------------------------------
    commit(1, 0, 64'h0100_0000, -(1 << 25));
    out_start = n_out;
    traffic(500, 9000.0, 1);
    drain();
    check(expected.size() == 0 && n_out - out_start >= 990, "step clamped to 0.5");
    commit(1, 0, 64'h1_0000_0000 - 64'h1000, 1 << 24);
    out_start = n_out;
    traffic(2000, 9000.0, 1);
    drain();
    check(expected.size() == 0 && n_out - out_start >= 490 && n_out - out_start <= 510,
          "step clamped below 4.0");

    // ------------------------------------------------------------------------
    // Farrow steps at both ends of the range
    // ------------------------------------------------------------------------
    run_case("step 1.0 exactly", 1, 0, ONE, 3000, 12000.0, 1);
    run_case("step 2.0 exactly", 1, 0, 2 * ONE, 3000, 12000.0, 1);
    run_case("step 1.0 plus one LSB", 1, 2, ONE + 1, 3000, 12000.0, 0);
    run_case("step 2.0 minus one LSB", 1, 1, 2 * ONE - 1, 3000, 12000.0, 0);

    // ------------------------------------------------------------------------
    // DR-02: 4 samples per symbol with a +-100 ppm transmitter clock
    // ------------------------------------------------------------------------
    ppm_case("+100 ppm, step", 100.0, 0);
    ppm_case("-100 ppm, step", -100.0, 0);
    ppm_case("+100 ppm, timing correction", 100.0, 1);

    // ------------------------------------------------------------------------
    // Slip
    // ------------------------------------------------------------------------
    commit(2, 1, ONE * 5 / 4);
    out_start = n_out;
    for (int k = 0; k < 40; k++) begin
      traffic(50, 9000.0, 1);
      sync_slip = 1'b1;
      @(negedge clk);
      sync_slip = 1'b0;
      if (k % 3 == 0) begin
        // a second slip out_start the next output counts once
        sync_slip = 1'b1;
        @(negedge clk);
        sync_slip = 1'b0;
      end
    end
    drain();
    check(expected.size() == 0 && n_out > out_start, "slip: output stream");

    // ------------------------------------------------------------------------
    // Flush on commit in mid-traffic
    // ------------------------------------------------------------------------
    commit(7, 1, ONE * 3 / 2);
    for (int k = 0; k < 20; k++) begin
      traffic(200 + int'(rnd32() % 100), 9000.0, 1);
      // commit in the same clock as an input sample, which is dropped
      in_i = 16'h1234;
      in_q = 16'h4321;
      commit(1 + int'(rnd32() % 64), int'(rnd32() % 3), ONE + longint'(rnd32() % ONE), 0, 1);
      if (k % 4 == 0) begin
        sync_slip = 1'b1;
        @(negedge clk);
        sync_slip = 1'b0;
      end
    end
    traffic(500, 9000.0, 1);
    drain();
    check(expected.size() == 0, "flush: output stream");

    // ------------------------------------------------------------------------
    // Reset in mid-traffic
    // ------------------------------------------------------------------------
    commit(4, 2, ONE * 6 / 5);
    traffic(300, 9000.0, 1);
    in_valid = 1'b1;
    #0.5 rst_n = 1'b0;
    model_flush();
    in_valid = 1'b0;
    repeat (3) @(negedge clk);
    check(!rsmp_valid, "rsmp_valid during reset");
    // reset values: R = 1, bypass, nominal step until the next commit
    reg_cic_factor = 7'd1;
    reg_hb_mode = 2'd0;
    reg_farrow_step = 32'h4000_0000;
    sync_timing_corr = '0;
    rst_n = 1'b1;
    model_flush();
    // an input in the first cycle after reset
    out_start = n_out;
    traffic(400, 9000.0, 1);
    drain();
    check(expected.size() == 0 && n_out > out_start, "reset: output stream");

    // ------------------------------------------------------------------------
    // Blank flag at every stage
    // ------------------------------------------------------------------------
    foreach (blank_ratios[r]) begin
      for (int mode = 0; mode < 3; mode++) begin
        commit(blank_ratios[r], mode, (mode == 1) ? ONE * 5 / 4 : ONE * 11 / 10);
        out_start = n_out;
        blank_traffic(3000 * blank_ratios[r] / ((blank_ratios[r] > 8) ? 8 : 1), r % 2);
        drain();
        check(expected.size() == 0 && n_out > out_start, $sformatf(
              "blank flag R=%0d mode %0d: output stream", blank_ratios[r], mode));
        $display("blank flag R=%0d mode %0d: %0d outputs, %0d flagged", blank_ratios[r], mode,
                 n_out - out_start, n_flagged);
        n_flagged = 0;
      end
    end

    // ------------------------------------------------------------------------
    // Done
    // ------------------------------------------------------------------------
    $display("cycles: %0d", watchdog_cycles);
    $display("%0d passed, %0d failed", n_pass, n_fail);
    if (n_fail != 0) $fatal(1, "pcpm_rsmp unit test failed");
    $finish;
  end

endmodule
