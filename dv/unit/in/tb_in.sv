// ============================================================================
// tb_in.sv : pcpm_in unit testbench with reference model
// ============================================================================

`timescale 1ns / 1ps

`ifndef SAMPLE_W
`define SAMPLE_W 16
`endif

module tb_in;

  `include "pcpm_regs.vh"

  localparam int SAMPLE_W = `SAMPLE_W;
  localparam int LATENCY = 6;
  localparam real PI = 3.14159265358979;

  // AGC settings at their reset values
  localparam logic [15:0] AGC_REF = PCPM_R_IN_AGC[15:0];
  localparam logic [3:0] AGC_ATTACK = PCPM_R_IN_AGC[19:16];
  localparam logic [3:0] AGC_DECAY = PCPM_R_IN_AGC[23:20];
  localparam int RELOCK_SAMPLES = 3000 * 4;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic        clk = 1'b0;
  logic        rst_n = 1'b1;
  logic        s_axis_tvalid = 1'b0;
  logic        s_axis_tready;
  logic [31:0] s_axis_tdata = '0;
  logic [ 4:0] reg_dc_shift = 5'd6;
  logic        reg_dc_enable = 1'b1;
  logic [15:0] reg_agc_ref = AGC_REF;
  logic [ 3:0] reg_agc_attack = AGC_ATTACK;
  logic [ 3:0] reg_agc_decay = AGC_DECAY;
  logic        reg_agc_enable = 1'b1;
  logic [ 7:0] reg_imp_mult = 8'h30;
  logic [ 7:0] reg_imp_hold = 8'd4;
  logic [ 7:0] reg_imp_max_run = 8'd64;
  logic        reg_imp_enable = 1'b1;
  logic [15:0] reg_imp_lockout = 16'd1024;
  logic [ 7:0] reg_clip_run = PCPM_R_IN_CLIP[7:0];
  logic        reg_clip_enable = PCPM_R_IN_CLIP[8];
  logic        sync_dc_freeze = 1'b0;
  logic        in_valid;
  logic [15:0] in_i;
  logic [15:0] in_q;
  logic        in_blank;
  logic [15:0] in_agc_gain;
  logic [15:0] in_dc_i;
  logic [15:0] in_dc_q;
  logic        in_dc_sel;
  logic        in_ev_impulse;
  logic        in_ev_blanked;
  logic        in_blanking;

  always #0.87 clk = ~clk;

  // Cycle watchdog, well above the clocks of every case together
  localparam longint WATCHDOG_CYCLES = 64'd8_000_000;
  longint watchdog_cycles = 0;

  always @(posedge clk) begin
    watchdog_cycles <= watchdog_cycles + 1;
    if (watchdog_cycles >= WATCHDOG_CYCLES)
      $fatal(1, "tb_in: cycle watchdog at %0d cycles", watchdog_cycles);
  end

  pcpm_in #(
      .SAMPLE_W(SAMPLE_W)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axis_tvalid  (s_axis_tvalid),
      .s_axis_tready  (s_axis_tready),
      .s_axis_tdata   (s_axis_tdata),
      .reg_dc_shift   (reg_dc_shift),
      .reg_dc_enable  (reg_dc_enable),
      .reg_agc_ref    (reg_agc_ref),
      .reg_agc_attack (reg_agc_attack),
      .reg_agc_decay  (reg_agc_decay),
      .reg_agc_enable (reg_agc_enable),
      .reg_imp_mult   (reg_imp_mult),
      .reg_imp_hold   (reg_imp_hold),
      .reg_imp_max_run(reg_imp_max_run),
      .reg_imp_enable (reg_imp_enable),
      .reg_imp_lockout(reg_imp_lockout),
      .reg_clip_run   (reg_clip_run),
      .reg_clip_enable(reg_clip_enable),
      .sync_dc_freeze (sync_dc_freeze),
      .in_valid       (in_valid),
      .in_i           (in_i),
      .in_q           (in_q),
      .in_blank       (in_blank),
      .in_agc_gain    (in_agc_gain),
      .in_dc_i        (in_dc_i),
      .in_dc_q        (in_dc_q),
      .in_dc_sel      (in_dc_sel),
      .in_ev_impulse  (in_ev_impulse),
      .in_ev_blanked  (in_ev_blanked),
      .in_blanking    (in_blanking)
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
  longint unsigned rng_state = seeded_state(64'h0123_4567_89AB_CDEF);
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
  typedef struct {
    int     out_i;
    int     out_q;
    bit     blank;
    bit     ev_impulse;
    bit     blanking;
    int     gain;
    int     dc_i;
    int     dc_q;
    bit     dc_sel;
    longint due;
  } expect_t;

  expect_t expected   [$];

  longint  m_dc_i;
  longint  m_dc_q;
  longint  m_mean_i;
  longint  m_mean_q;
  bit      m_use_cm;
  bit      m_far      [$];
  longint  m_pow;
  int      m_gear;
  int      m_gear_cnt;
  longint  m_step_i   [$];
  longint  m_step_q   [$];
  int      m_acc;
  int      m_hold;
  int      m_run;
  int      m_lockout;
  bit      m_blanking;
  int      m_clip_run;

  // Top code of the sample width in the 16-bit scale, and full scale
  localparam int RAIL = ((1 << (SAMPLE_W - 1)) - 1) << (16 - SAMPLE_W);
  localparam int FULL_SCALE = 16'h7FF0;
  localparam int CODE_STEP = 1 << (16 - SAMPLE_W);
  // DC step: power mean reset and shift, error to 16 bits, step scale, and
  // the samples from a step to the sample that takes it
  localparam longint P_RESET = 64'h200_0000;
  localparam int P_SHIFT = 6;
  localparam int E_SHIFT = 12;
  localparam int STEP_LEFT = 9;
  localparam int LEAD_REF = 25;
  localparam int LEAD_MIN = 16;
  localparam int SHIFT_MIN = 5;
  localparam longint STEP_MAX = (64'sd1 <<< 34) - 1;
  // Both estimates carry 19 fraction bits; shifts above 19 act as 19, and
  // the working shift stops at a DC shift of 16
  localparam int DC_FRAC = 19;
  localparam int DC_SHIFT_MAX = 19;
  localparam int COARSE_MAX = 16;
  localparam int STEP_DELAY = 3;
  localparam int GEAR_START = 2;
  localparam int GEAR_WAIT = 256;
  localparam int SEL_SHIFT = 6;

  function automatic void model_reset();
    m_dc_i = 0;
    m_dc_q = 0;
    m_mean_i = 0;
    m_mean_q = 0;
    m_use_cm = 0;
    m_far.delete();
    repeat (STEP_DELAY) m_far.push_back(0);
    m_pow  = P_RESET;
    m_gear = GEAR_START;
    m_gear_cnt = 0;
    m_step_i.delete();
    m_step_q.delete();
    repeat (STEP_DELAY) begin
      m_step_i.push_back(0);
      m_step_q.push_back(0);
    end
    m_acc = 32'h1_0000;
    m_hold = 0;
    m_run = 0;
    m_lockout = 0;
    m_blanking = 0;
    m_clip_run = 0;
    expected.delete();
  endfunction

  function automatic int sat16(longint value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return int'(value);
  endfunction

  function automatic longint sat_estimate(longint value);
    if (value > 64'sh3_FFFF_FFF8) return 64'sh3_FFFF_FFF8;
    if (value < -64'sh4_0000_0000) return -64'sh4_0000_0000;
    return value;
  endfunction

  // Step of the input mean on the grid of its shift: 8 up to 16, then finer
  function automatic longint mean_step(longint error, int shift);
    int clear = (DC_FRAC - shift < 3) ? DC_FRAC - shift : 3;
    return (error >>> (shift + clear)) <<< clear;
  endfunction

  function automatic int held_shift();
    return (int'(reg_dc_shift) > DC_SHIFT_MAX) ? DC_SHIFT_MAX : int'(reg_dc_shift);
  endfunction

  function automatic longint sat_step(longint value);
    if (value > STEP_MAX) return STEP_MAX;
    if (value < -STEP_MAX - 1) return -STEP_MAX - 1;
    return value;
  endfunction

  function automatic int iabs(int value);
    return value < 0 ? -value : value;
  endfunction

  function automatic int field16(logic [15:0] half);
    logic [15:0] masked;
    masked = half & ~((16'd1 << (16 - SAMPLE_W)) - 16'd1);
    return int'($signed(masked));
  endfunction

  longint cycle = 0;

  function automatic void model_sample(logic [31:0] data);
    expect_t e;
    int x_i, x_q, y_i, y_q, gain, g_i, g_q, level, err, shift;
    int a_i, a_q, c_i, c_q, ga_i, ga_q, gc_i, gc_q;
    longint gap;
    bit sure, cm_now, far;
    longint sum, old_i, old_q, power, merr;
    int err16;
    int lead;
    int wsh;
    int dsh;
    int fine;
    bit over, locked, trigger, want, level_step, blank;
    bit rail_i, rail_q, start, clip, moves;

    x_i = field16(data[15:0]);
    x_q = field16(data[31:16]);

    // Clipped run, from the state before this sample
    rail_i = x_i >= FULL_SCALE || x_i <= -FULL_SCALE;
    rail_q = x_q >= FULL_SCALE || x_q <= -FULL_SCALE;
    start = rail_i && rail_q && (m_clip_run + 1 == int'(reg_clip_run));
    m_clip_run = (rail_i && rail_q) ? ((m_clip_run < 255) ? m_clip_run + 1 : 255) : 0;
    clip = reg_clip_enable && (start || (m_blanking && (rail_i || rail_q)));
    locked = (m_lockout != 0);
    sure = reg_imp_enable && (m_run < reg_imp_max_run) &&
        ((clip && !locked) || (m_blanking && m_hold != 0));

    // DC removal by the input mean (a) and the constant-modulus estimate
    // (c) left by the earlier samples; the output takes the selected one
    if (reg_dc_enable) begin
      a_i = sat16(longint'(x_i) - (m_mean_i >>> DC_FRAC));
      a_q = sat16(longint'(x_q) - (m_mean_q >>> DC_FRAC));
      c_i = sat16(longint'(x_i) - (m_dc_i >>> DC_FRAC));
      c_q = sat16(longint'(x_q) - (m_dc_q >>> DC_FRAC));
    end else begin
      a_i = x_i;
      a_q = x_q;
      c_i = x_i;
      c_q = x_q;
    end
    cm_now = m_use_cm;

    // Input mean, held on a sure blank
    if (!reg_dc_enable) begin
      m_mean_i = 0;
      m_mean_q = 0;
    end else if (!sync_dc_freeze && !sure) begin
      m_mean_i = sat_estimate(m_mean_i + mean_step((longint'(x_i) <<< DC_FRAC) - m_mean_i, held_shift()));
      m_mean_q = sat_estimate(m_mean_q + mean_step((longint'(x_q) <<< DC_FRAC) - m_mean_q, held_shift()));
    end

    // Constant-modulus step and compare of the third sample back
    old_i = m_step_i.pop_front();
    old_q = m_step_q.pop_front();
    far = m_far.pop_front();
    if (!reg_dc_enable) begin
      m_dc_i = 0;
      m_dc_q = 0;
      m_use_cm = 0;
    end else if (!sync_dc_freeze) begin
      m_dc_i = sat_estimate(m_dc_i + old_i);
      m_dc_q = sat_estimate(m_dc_q + old_q);
      m_use_cm = far;
    end

    // Gain
    gain = m_acc >> 4;
    ga_i = sat16(((longint'(a_i) * gain) + 2048) >>> 12);
    ga_q = sat16(((longint'(a_q) * gain) + 2048) >>> 12);
    gc_i = sat16(((longint'(c_i) * gain) + 2048) >>> 12);
    gc_q = sat16(((longint'(c_q) * gain) + 2048) >>> 12);
    g_i = cm_now ? gc_i : ga_i;
    g_q = cm_now ? gc_q : ga_q;
    y_i = c_i;
    y_q = c_q;
    level = iabs(g_i) + iabs(g_q);
    err = int'(reg_agc_ref) - level;
    over = (longint'(level) * 16) > (longint'(reg_imp_mult) * reg_agc_ref);

    // Blanker
    trigger = reg_imp_enable && (over || clip) && !locked;
    want = reg_imp_enable && (trigger || (m_blanking && m_hold != 0));
    level_step = want && (m_run >= reg_imp_max_run);
    blank = want && !level_step;
    e.ev_impulse = blank && !m_blanking;
    if (blank) begin
      m_run++;
      m_hold = trigger ? int'(reg_imp_hold) : m_hold - 1;
    end else begin
      m_run  = 0;
      m_hold = 0;
    end
    if (level_step) m_lockout = reg_imp_lockout;
    else if (locked) m_lockout--;
    m_blanking = blank;

    // DC step: modulus error of the gained sample times the corrected one,
    // both of the constant-modulus estimate; compare against M before its
    // update
    power = longint'(gc_i) * gc_i + longint'(gc_q) * gc_q;
    gap = longint'(ga_i - gc_i) * (ga_i - gc_i) + longint'(ga_q - gc_q) * (ga_q - gc_q);
    m_far.push_back((gap <<< SEL_SHIFT) > m_pow);
    merr = power - m_pow;
    // working shift: DC shift of at least SHIFT_MIN, one lower in gear 1
    // but still at least SHIFT_MIN, plus the leading one of M of at least
    // LEAD_MIN
    lead = LEAD_MIN;
    for (int b = LEAD_MIN + 1; b < 32; b++) if (m_pow[b]) lead = b;
    dsh = (held_shift() < SHIFT_MIN) ? SHIFT_MIN : held_shift();
    if (m_gear == 1 && dsh > SHIFT_MIN) dsh--;
    fine = (dsh > COARSE_MAX) ? dsh - COARSE_MAX : 0;
    wsh = dsh - fine + lead - LEAD_REF + STEP_LEFT - 3;
    if (!blank) m_pow = m_pow + (merr >>> P_SHIFT);
    // error clamped to twice the power of two of M's leading one
    if (merr > (64'sd1 <<< (lead + 1)) - 1) merr = (64'sd1 <<< (lead + 1)) - 1;
    if (merr < -(64'sd1 <<< (lead + 1))) merr = -(64'sd1 <<< (lead + 1));
    err16 = sat16(merr >>> E_SHIFT);
    moves = reg_dc_enable && !sync_dc_freeze && !blank;
    if (!reg_dc_enable) begin
      m_gear     = GEAR_START;
      m_gear_cnt = 0;
    end else if (moves && m_gear != 0) begin
      if (m_gear_cnt >= ((m_gear == 2) ? GEAR_WAIT : 1 << dsh) - 1) begin
        m_gear--;
        m_gear_cnt = 0;
      end else begin
        m_gear_cnt++;
      end
    end
    m_step_i.push_back(moves ? sat_step(((longint'(err16) * y_i) <<< STEP_LEFT) >>> wsh) <<< (3 - fine) : 0);
    m_step_q.push_back(moves ? sat_step(((longint'(err16) * y_q) <<< STEP_LEFT) >>> wsh) <<< (3 - fine) : 0);

    // Gain integrator
    if (reg_agc_enable && !blank) begin
      shift = (err < 0) ? reg_agc_attack : reg_agc_decay;
      sum   = longint'(m_acc) + (err >>> shift);
      if (sum < 0) sum = 0;
      if (sum > 32'hF_FFFF) sum = 32'hF_FFFF;
      m_acc = int'(sum);
    end

    e.out_i = blank ? 0 : g_i;
    e.out_q = blank ? 0 : g_q;
    e.blank = blank;
    e.blanking = blank;
    e.gain = m_acc >> 4;
    e.dc_i = int'((m_use_cm ? m_dc_i : m_mean_i) >>> DC_FRAC);
    e.dc_q = int'((m_use_cm ? m_dc_q : m_mean_q) >>> DC_FRAC);
    e.dc_sel = m_use_cm;
    e.due = cycle + LATENCY;
    expected.push_back(e);
  endfunction

  // ==========================================================================
  // Monitor
  // ==========================================================================
  int     n_out = 0;
  int     run_now = 0;
  int     run_longest = 0;
  int     n_impulse = 0;
  int     n_blanked = 0;
  longint last_accept = -100;
  longint last_valid = -100;
  longint level_sum = 0;
  int     level_count = 0;
  bit     pace_check = 0;
  int     pace_errors = 0;
  bit     fifo_source = 0;
  int     gain_low = 0;
  int     n_sel = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      if (s_axis_tready) check(0, "tready high in reset");
      if (in_valid) check(0, "in_valid high in reset");
    end else begin
      if (s_axis_tvalid && s_axis_tready) begin
        if (fifo_source && last_accept >= 0 && cycle - last_accept != 4) pace_errors++;
        if (cycle - last_accept < 4) check(0, "transfers closer than 4 clocks");
        last_accept = cycle;
        model_sample(s_axis_tdata);
      end
      if (fifo_source && s_axis_tvalid && !s_axis_tready && cycle - last_accept >= 4) pace_errors++;

      if (in_valid) begin
        expect_t e;
        if (cycle - last_valid < 4) check(0, "in_valid closer than 4 clocks");
        last_valid = cycle;
        if (expected.size() == 0) begin
          check(0, "unexpected output sample");
        end else begin
          e = expected.pop_front();
          check(e.due == cycle, $sformatf("latency: due %0d at %0d", e.due, cycle));
          check($signed(in_i) == e.out_i && $signed(in_q
                ) == e.out_q && in_blank == e.blank && in_ev_impulse == e.ev_impulse &&
                    in_ev_blanked == e.blank,
                $sformatf(
                "sample %0d: got %0d,%0d b%0b want %0d,%0d b%0b",
                n_out,
                $signed(
                    in_i
                ),
                $signed(
                    in_q
                ),
                in_blank,
                e.out_i,
                e.out_q,
                e.blank
                ));
          check(in_dc_sel == e.dc_sel, $sformatf("sample %0d: DC selection %0b want %0b",
                n_out, in_dc_sel, e.dc_sel));
          check(in_agc_gain == e.gain[15:0] && $signed(in_dc_i) == e.dc_i && $signed(in_dc_q
                ) == e.dc_q, $sformatf(
                "sample %0d: gain %0d dc %0d,%0d want %0d dc %0d,%0d",
                n_out,
                in_agc_gain,
                $signed(
                    in_dc_i
                ),
                $signed(
                    in_dc_q
                ),
                e.gain,
                e.dc_i,
                e.dc_q
                ));
        end
        n_out++;
        run_now = in_blank ? run_now + 1 : 0;
        if (run_now > run_longest) run_longest = run_now;
        if (in_ev_impulse) n_impulse++;
        if (in_dc_sel) n_sel++;
        if (in_blank) n_blanked++;
        if (in_agc_gain < gain_low) gain_low = in_agc_gain;
        if (!in_blank) begin
          level_sum += iabs($signed(in_i)) + iabs($signed(in_q));
          level_count++;
        end
      end else begin
        if (in_ev_impulse || in_ev_blanked) check(0, "event without a sample");
      end
      if (expected.size() != 0 && expected[0].due < cycle) begin
        check(0, "output sample missing");
        void'(expected.pop_front());
      end
    end
  end

  // The blanking flag follows the last output sample
  always @(posedge clk) begin
    if (rst_n && in_valid) begin
      check(in_blanking == in_blank, "in_blanking does not follow in_blank");
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  function automatic logic [31:0] pack(real value_i, real value_q);
    int a, b;
    a = (value_i > 32767.0) ? 32767 : (value_i < -32768.0) ? -32768 : $rtoi(value_i);
    b = (value_q > 32767.0) ? 32767 : (value_q < -32768.0) ? -32768 : $rtoi(value_q);
    return {b[15:0], a[15:0]};
  endfunction

  // Drive one sample, waiting for tready; gap_chance adds idle clocks
  task automatic send(logic [31:0] data, real gap_chance = 0.0);
    while (uniform() < gap_chance) begin
      s_axis_tvalid = 1'b0;
      @(negedge clk);
    end
    s_axis_tvalid = 1'b1;
    s_axis_tdata  = data;
    wait_accept();
    s_axis_tvalid = 1'b0;
  endtask

  // Called on a falling edge with tvalid set. tready is stable until the
  // next rising edge, so reading it here tells whether that edge takes the
  // transfer without racing the DUT.
  task automatic wait_accept();
    bit ready;
    ready = 1'b0;
    while (!ready) begin
      ready = s_axis_tready;
      @(negedge clk);
    end
  endtask

  task automatic idle(int clocks);
    s_axis_tvalid = 1'b0;
    repeat (clocks) @(negedge clk);
  endtask

  task automatic drain();
    idle(LATENCY + 4);
  endtask

  task automatic do_reset(int clocks);
    rst_n = 1'b0;
    model_reset();
    repeat (clocks) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Input mean after a run of samples with an offset of (2000, -1500)
  task automatic span_case(logic [4:0] shift, int samples, real share);
    int mean_i;
    int mean_q;
    do_reset(2);
    reg_dc_shift   = shift;
    reg_imp_enable = 1'b0;
    for (int n = 0; n < samples; n++) send(tone(3000.0, 300.0, 2000.0, -1500.0));
    drain();
    mean_i = $signed(dut.in_dc_est_i[34:19]);
    mean_q = $signed(dut.in_dc_est_q[34:19]);
    $display("input mean at shift %0d after %0d samples: %0d,%0d, expected %.0f,%.0f", shift, samples,
             mean_i, mean_q, 2000.0 * share, -1500.0 * share);
    check(iabs(mean_i - $rtoi(2000.0 * share)) < 30 && iabs(mean_q + $rtoi(1500.0 * share)) < 30,
          $sformatf("input mean %0d,%0d at shift %0d after %0d samples", mean_i, mean_q, shift, samples));
    reg_imp_enable = 1'b1;
  endtask

  // Constant-envelope tone with noise, amplitude in LSBs
  real tone_phase = 0.0;

  function automatic logic [31:0] tone(real amplitude, real noise, real dc_i = 0.0,
                                       real dc_q = 0.0);
    tone_phase += 2.0 * PI * 0.0173;
    return pack(
        amplitude * $cos(
            tone_phase
        ) + noise * gauss() + dc_i,
        amplitude * $sin(
            tone_phase) + noise * gauss() + dc_q
    );
  endfunction

  // Impulse of fixed magnitude and random phase
  // Constant envelope whose phase swings by +-60 degrees about zero, so its
  // mean is a line of J0(pi/3) = 0.75 of the amplitude at zero frequency
  function automatic logic [31:0] line_tone(real amplitude, real noise, real dc_i = 0.0,
                                            real dc_q = 0.0);
    real angle;
    tone_phase += 2.0 * PI * 0.0173;
    angle = PI / 3.0 * $sin(tone_phase);
    return pack(
        amplitude * $cos(
            angle
        ) + noise * gauss() + dc_i,
        amplitude * $sin(
            angle) + noise * gauss() + dc_q
    );
  endfunction

  // Constant envelope with the phase of random full-response CPM, index
  // 5/16 and 5 samples per symbol, whose mean wanders only a little
  int cpm_left = 0;
  real cpm_turn = 0.0;

  function automatic logic [31:0] cpm_tone(real amplitude, real noise, real dc_i = 0.0,
                                           real dc_q = 0.0);
    if (cpm_left == 0) begin
      cpm_turn = PI * 0.3125 * real'(2 * int'(rnd32() % 4) - 3) / 5.0;
      cpm_left = 5;
    end
    cpm_left--;
    tone_phase += cpm_turn;
    return pack(amplitude * $cos(tone_phase) + noise * gauss() + dc_i,
                amplitude * $sin(tone_phase) + noise * gauss() + dc_q);
  endfunction

  function automatic logic [31:0] impulse(real amplitude);
    real angle;
    angle = 2.0 * PI * uniform();
    return pack(amplitude * $cos(angle), amplitude * $sin(angle));
  endfunction

  // A sample with I, Q or both on a rail: +1 top code, -1 its negative,
  // 2 the most negative code, 3 full scale, -3 its negative, 4 the top code
  // of a 14-bit converter, 0 the tone. 'backed' backs off one code.
  function automatic logic [31:0] rail_word(int rail_i, int rail_q, bit backed = 0);
    logic [31:0] base;
    int          value_i;
    int          value_q;
    base = tone(12000.0, 200.0);
    value_i = int'($signed(base[15:0]));
    value_q = int'($signed(base[31:16]));
    if (rail_i != 0) value_i = rail_value(rail_i, backed);
    if (rail_q != 0) value_q = rail_value(rail_q, backed);
    return {value_q[15:0], value_i[15:0]};
  endfunction

  function automatic int rail_value(int which, bit backed);
    int value;
    case (which)
      2:       value = -32768;
      3, -3:   value = (which / 3) * FULL_SCALE;
      4:       value = 16'h7FFC;
      default: value = which * RAIL;
    endcase
    if (backed) value -= (which > 0) ? CODE_STEP : -CODE_STEP;
    return value;
  endfunction

  // Sends a clipped run and returns the impulse events it raised
  task automatic clip_run(int length, int rail_i, int rail_q, int tail, output int events,
                          input bit backed = 0);
    int events_start;
    events_start = n_impulse;
    for (int n = 0; n < length; n++) send(rail_word(rail_i, rail_q, backed));
    for (int n = 0; n < tail; n++) send(tone(12000.0, 200.0), 0.0);
    drain();
    events = n_impulse - events_start;
  endtask

  function automatic real mean_level();
    return (level_count == 0) ? 0.0 : real'(level_sum) / level_count;
  endfunction

  task automatic level_reset();
    level_sum   = 0;
    level_count = 0;
  endtask

  // One level-step case: a quiet or zero lead-in, then a step to amplitude
  // 'step_amp', optionally with impulse bursts, and the AGC must settle.
  task automatic step_case(string name, real lead_amp, real lead_noise, real step_amp, bit bursts);
    real level;
    int  gain_mark;
    do_reset(3);
    @(negedge clk);
    run_longest = 0;
    for (int n = 0; n < 4000; n++) send(tone(lead_amp, lead_noise), 0.0);
    for (int n = 0; n < 30000; n++) begin
      if (bursts && n % 6000 == 1500 && n < 27000) begin
        for (int k = 0; k < 50; k++) send(impulse(10.0 * step_amp));
      end
      if (n == 28000) begin
        level_reset();
        gain_mark = in_agc_gain;
      end
      send(tone(step_amp, step_amp * 0.05), 0.0);
    end
    drain();
    level = mean_level();
    check(run_longest <= reg_imp_max_run, $sformatf("%s: blanking run %0d", name, run_longest));
    check(level > 0.75 * reg_agc_ref && level < 1.15 * reg_agc_ref, $sformatf(
          "%s: settled level %0.1f", name, level));
    check(in_agc_gain > 0.97 * gain_mark && in_agc_gain < 1.03 * gain_mark, $sformatf(
          "%s: gain still moving, %0d to %0d", name, gain_mark, in_agc_gain));
    $display("%s: longest blanking run %0d, settled level %0.1f, gain %0d", name, run_longest,
             level, in_agc_gain);
  endtask

  initial begin
    int  bursts_seen;
    real level;
    int  held_i;
    int  held_q;
    int  dc_i_now;
    int  dc_q_now;

    // a falling edge at time 0 resets the DUT whatever its start state
    rst_n = 1'b0;

    // ------------------------------------------------------------------------
    // tready low in reset
    // ------------------------------------------------------------------------
    s_axis_tvalid = 1'b1;
    model_reset();
    repeat (5) begin
      @(negedge clk);
      check(!s_axis_tready, "tready high in reset");
    end
    s_axis_tvalid = 1'b0;
    rst_n = 1'b1;

    // ------------------------------------------------------------------------
    // Random data with gaps
    // ------------------------------------------------------------------------
    @(negedge clk);
    reg_imp_enable = 1'b1;
    for (int n = 0; n < 3000; n++) begin
      send({rnd32()}, 0.6);
    end
    for (int n = 0; n < 2000; n++) begin
      send(tone(3000.0, 400.0, 900.0, -700.0), 0.3);
    end
    drain();

    // ------------------------------------------------------------------------
    // FIFO source holding tvalid high: one transfer every 4 clocks
    // ------------------------------------------------------------------------
    fifo_source   = 1'b1;
    pace_errors   = 0;
    last_accept   = -100;
    s_axis_tvalid = 1'b1;
    for (int n = 0; n < 400; n++) begin
      s_axis_tdata = tone(4000.0, 200.0);
      wait_accept();
    end
    s_axis_tvalid = 1'b0;
    fifo_source   = 1'b0;
    check(pace_errors == 0, $sformatf("FIFO source pacing errors %0d", pace_errors));
    drain();

    // ------------------------------------------------------------------------
    // Reset in mid-traffic, transfer in the first cycle after reset
    // ------------------------------------------------------------------------
    s_axis_tvalid = 1'b1;
    for (int n = 0; n < 50; n++) begin
      s_axis_tdata = tone(4000.0, 200.0);
      wait_accept();
    end
    #0.3 rst_n = 1'b0;
    model_reset();
    repeat (4) begin
      @(negedge clk);
      check(!s_axis_tready && !in_valid, "tready or in_valid high in reset");
    end
    s_axis_tdata = tone(4000.0, 200.0);
    rst_n = 1'b1;
    #0.1 check(s_axis_tready, "tready low in the first cycle after reset");
    @(posedge clk);
    #0.1;
    check(!s_axis_tready, "first transfer after reset not taken");
    @(negedge clk);
    s_axis_tvalid = 1'b0;
    drain();
    check(n_out > 0 && expected.size() == 0, "first sample after reset not delivered");

    // ------------------------------------------------------------------------
    // DC estimate converges while free and holds while frozen
    // ------------------------------------------------------------------------
    do_reset(2);
    reg_dc_shift   = 5'd10;
    reg_imp_enable = 1'b0;
    for (int n = 0; n < 8000; n++) send(tone(3000.0, 300.0, 2000.0, -1500.0), 0.2);
    drain();
    check(iabs($signed(in_dc_i) - 2000) < 60 && iabs($signed(in_dc_q) + 1500) < 60, $sformatf(
          "DC estimate %0d,%0d after convergence", $signed(in_dc_i), $signed(in_dc_q)));
    sync_dc_freeze = 1'b1;
    held_i = $signed(in_dc_i);
    held_q = $signed(in_dc_q);
    for (int n = 0; n < 2000; n++) send(tone(3000.0, 300.0, -3000.0, 2500.0), 0.2);
    drain();
    check($signed(in_dc_i) == held_i && $signed(in_dc_q) == held_q,
          "DC estimate moved while frozen");
    sync_dc_freeze = 1'b0;
    for (int n = 0; n < 8000; n++) send(tone(3000.0, 300.0, -3000.0, 2500.0), 0.2);
    drain();
    check(iabs($signed(in_dc_i) + 3000) < 60 && iabs($signed(in_dc_q) - 2500) < 60, $sformatf(
          "DC estimate %0d,%0d after release", $signed(in_dc_i), $signed(in_dc_q)));

    reg_dc_enable = 1'b0;
    send(tone(3000.0, 300.0), 0.0);
    drain();
    check(in_dc_i == 0 && in_dc_q == 0, "DC estimate not cleared when disabled");
    reg_dc_enable = 1'b1;

    // ------------------------------------------------------------------------
    // A line of the signal is not taken for a DC offset: from the cleared
    // estimate, on the swinging phase the estimate stays near zero where
    // the input mean is 2,250 LSB, and an offset added to it is found
    // ------------------------------------------------------------------------
    for (int n = 0; n < 16000; n++) send(line_tone(3000.0, 100.0), 0.2);
    drain();
    dc_i_now = $signed(in_dc_i);
    dc_q_now = $signed(in_dc_q);
    $display("DC estimate on a line of 2,250 LSB: %0d,%0d", dc_i_now, dc_q_now);
    check(iabs(dc_i_now) < 100 && iabs(dc_q_now) < 100, $sformatf(
          "DC estimate %0d,%0d on a line of the signal", dc_i_now, dc_q_now));
    // Along the line the restoring force of a 120-degree arc is about a
    // sixteenth of a full circle's, so this takes longer
    for (int n = 0; n < 48000; n++) send(line_tone(3000.0, 100.0, 500.0, -400.0), 0.2);
    drain();
    dc_i_now = $signed(in_dc_i);
    dc_q_now = $signed(in_dc_q);
    $display("DC estimate on a line with an offset of 500,-400: %0d,%0d", dc_i_now, dc_q_now);
    check(iabs(dc_i_now - 500) < 60 && iabs(dc_q_now + 400) < 60, $sformatf(
          "DC estimate %0d,%0d on a line with an offset", dc_i_now, dc_q_now));
    check(in_dc_sel, "constant-modulus estimate not selected on a line");

    // ------------------------------------------------------------------------
    // DC selection: held while frozen, back to the input mean once the line
    // has gone, cleared when disabled
    // ------------------------------------------------------------------------
    reg_dc_shift = 5'd12;
    sync_dc_freeze = 1'b1;
    for (int n = 0; n < 4000; n++) send(cpm_tone(3000.0, 100.0, 500.0, -400.0), 0.2);
    drain();
    check(in_dc_sel && $signed(in_dc_i) == dc_i_now && $signed(in_dc_q) == dc_q_now,
          "DC selection or estimate moved while frozen");
    sync_dc_freeze = 1'b0;
    for (int n = 0; n < 16000; n++) send(cpm_tone(3000.0, 100.0, 500.0, -400.0), 0.2);
    drain();
    check(!in_dc_sel, "input mean not selected again after the line");
    for (int n = 0; n < 4000; n++) send(line_tone(3000.0, 100.0), 0.2);
    drain();
    check(in_dc_sel, "constant-modulus estimate not selected on a second line");

    // Disabled while frozen, as a write of IN_DC in TRACK does: both
    // estimates and the selection clear, and stay clear when enabled again
    sync_dc_freeze = 1'b1;
    reg_dc_enable = 1'b0;
    send(tone(3000.0, 300.0), 0.0);
    drain();
    check(!in_dc_sel && in_dc_i == 0 && in_dc_q == 0, "DC selection not cleared when disabled");
    reg_dc_enable = 1'b1;
    for (int n = 0; n < 400; n++) send(line_tone(3000.0, 100.0, 500.0, -400.0), 0.2);
    drain();
    check(!in_dc_sel && in_dc_i == 0 && in_dc_q == 0, "DC estimate moved while frozen after enable");
    sync_dc_freeze = 1'b0;

    // ------------------------------------------------------------------------
    // No selection on random CPM data at the reset shift, with no offset and
    // with an offset of (600, -400), at an envelope of 8,000 LSB
    // ------------------------------------------------------------------------
    reg_dc_shift = 5'd12;
    for (int pass = 0; pass < 2; pass++) begin
      do_reset(2);
      n_sel = 0;
      for (int n = 0; n < 24000; n++)
        send(cpm_tone(8000.0, 250.0, pass * 600.0, pass * -400.0), 0.2);
      drain();
      $display("DC selection on random CPM data, offset %0d: %0d samples", pass, n_sel);
      check(n_sel == 0, $sformatf("DC selection on random CPM data (offset %0d): %0d samples",
                                  pass, n_sel));
    end
    reg_dc_shift   = 5'd12;

    // ------------------------------------------------------------------------
    // Constant-modulus loop, read inside the DUT because the input mean may
    // be the estimate removed in these cases
    // DC loop gain at a weak input: with the gain held at 1.0, a tone of
    // 1,000 LSB (squared modulus 2^20, a thirty-third of the reference's)
    // finds an offset within four time constants of the reset reference
    // level at a shift of 8 (1,024 samples); with a step not scaled by the
    // modulus mean its time constant would be 8,600 samples
    // ------------------------------------------------------------------------
    do_reset(2);
    reg_agc_enable = 1'b0;
    reg_dc_shift   = 5'd8;
    for (int n = 0; n < 1024; n++) send(tone(1000.0, 30.0, 100.0, -80.0), 0.2);
    drain();
    dc_i_now = $signed(dut.in_cm_est_i[34:19]);
    dc_q_now = $signed(dut.in_cm_est_q[34:19]);
    $display("DC estimate at 1,000 LSB after 1,024 samples, offset 100,-80: %0d,%0d", dc_i_now,
             dc_q_now);
    check(iabs(dc_i_now - 100) < 15 && iabs(dc_q_now + 80) < 15, $sformatf(
          "DC estimate %0d,%0d at a weak input", dc_i_now, dc_q_now));
    reg_agc_enable = 1'b1;

    // ------------------------------------------------------------------------
    // Shifts below 5 act as 5: at the level the AGC sets, shifts of 0 and 2
    // (loop gains of 1.2 and 0.3 unscaled, where the loop, which takes its
    // step three samples late, does not settle) settle on an offset
    // ------------------------------------------------------------------------
    for (int shift = 0; shift < 4; shift += 2) begin
      do_reset(2);
      reg_dc_shift = 5'(shift);
      for (int n = 0; n < 2000; n++) send(tone(6400.0, 100.0, 600.0, -400.0), 0.2);
      drain();
      dc_i_now = $signed(dut.in_cm_est_i[34:19]);
      dc_q_now = $signed(dut.in_cm_est_q[34:19]);
      $display("DC estimate at shift %0d, offset 600,-400: %0d,%0d", shift, dc_i_now, dc_q_now);
      check(iabs(dc_i_now - 600) < 60 && iabs(dc_q_now + 400) < 60, $sformatf(
            "DC estimate %0d,%0d at shift %0d", dc_i_now, dc_q_now, shift));
    end
    reg_dc_shift = 5'd12;

    // ------------------------------------------------------------------------
    // A level rise of 30 dB while the AGC still rises from a weak tone: the
    // modulus error is clamped at twice M's power of two, so the estimate
    // is not pushed off by the steps before M follows (without the clamp it
    // ends 600 LSB off, 0.06 of the envelope)
    // ------------------------------------------------------------------------
    do_reset(2);
    for (int n = 0; n < 600; n++) send(tone(300.0, 3.0), 0.2);
    for (int n = 0; n < 3000; n++) send(tone(10000.0, 100.0), 0.2);
    drain();
    dc_i_now = $signed(dut.in_cm_est_i[34:19]);
    dc_q_now = $signed(dut.in_cm_est_q[34:19]);
    $display("DC estimate after a 30 dB rise in the AGC transient: %0d,%0d", dc_i_now, dc_q_now);
    check(iabs(dc_i_now) < 150 && iabs(dc_q_now) < 150, $sformatf(
          "DC estimate %0d,%0d after a level rise", dc_i_now, dc_q_now));

    // ------------------------------------------------------------------------
    // AGC settling from a weak and a strong tone
    // ------------------------------------------------------------------------
    reg_imp_enable = 1'b1;
    do_reset(2);
    for (int n = 0; n < 20000; n++) begin
      if (n == 18000) level_reset();
      send(tone(1500.0, 30.0), 0.0);
    end
    drain();
    level = mean_level();
    check(level > 0.85 * reg_agc_ref && level < 1.15 * reg_agc_ref, $sformatf(
          "AGC settled level %0.1f from a weak tone", level));
    do_reset(2);
    for (int n = 0; n < 3000; n++) begin
      if (n == 2000) level_reset();
      send(tone(20000.0, 300.0), 0.0);
    end
    drain();
    level = mean_level();
    check(level > 0.85 * reg_agc_ref && level < 1.15 * reg_agc_ref, $sformatf(
          "AGC settled level %0.1f from a strong tone", level));

    // ------------------------------------------------------------------------
    // Gain limits: zero input drives the gain to its ceiling, and full scale
    // with a zero reference and no attack shift takes it down to zero
    // ------------------------------------------------------------------------
    do_reset(2);
    reg_agc_decay = 4'd1;
    for (int n = 0; n < 400; n++) send(32'd0, 0.0);
    drain();
    check(in_agc_gain == 16'hFFFF, $sformatf("gain ceiling %0d", in_agc_gain));
    reg_agc_attack = 4'd0;
    reg_agc_ref = 16'd0;
    reg_imp_enable = 1'b0;
    gain_low = 16'hFFFF;
    for (int n = 0; n < 400; n++) send(pack(-32768.0, -32768.0), 0.0);
    drain();
    check(gain_low == 0 && in_agc_gain == 0, $sformatf("gain floor, lowest gain %0d", gain_low));
    reg_agc_ref = AGC_REF;
    reg_agc_attack = AGC_ATTACK;
    reg_agc_decay = AGC_DECAY;
    reg_imp_enable = 1'b1;

    // ------------------------------------------------------------------------
    // Impulse bursts, 20 dB and 50 samples, are blanked
    // ------------------------------------------------------------------------
    do_reset(2);
    for (int n = 0; n < 8000; n++) send(tone(2000.0, 100.0), 0.0);
    drain();
    bursts_seen = n_impulse;
    run_longest = 0;
    for (int burst = 0; burst < 4; burst++) begin
      for (int k = 0; k < 50; k++) send(impulse(20000.0));
      for (int n = 0; n < 1000; n++) send(tone(2000.0, 100.0), 0.0);
    end
    drain();
    check(n_impulse - bursts_seen == 4, $sformatf(
          "impulse events %0d for 4 bursts", n_impulse - bursts_seen));
    check(run_longest == 50 + reg_imp_hold, $sformatf("burst blanking run %0d", run_longest));

    // ------------------------------------------------------------------------
    // Level steps (DR-03)
    // ------------------------------------------------------------------------
    // After noise the step is measured from the noise power. After zero
    // input it is measured from the nominal tone amplitude of 2000.
    step_case("+20 dB after noise", 0.0, 141.0, 2000.0, 0);
    step_case("+30 dB after noise", 0.0, 45.0, 2000.0, 0);
    step_case("+20 dB after zero", 0.0, 0.0, 20000.0, 0);
    step_case("+30 dB after zero", 0.0, 0.0, 63000.0, 0);
    step_case("-20 dB", 20000.0, 300.0, 2000.0, 0);
    step_case("+20 dB after noise, bursts", 0.0, 141.0, 2000.0, 1);
    step_case("+30 dB after noise, bursts", 0.0, 45.0, 2000.0, 1);
    step_case("+20 dB after zero, bursts", 0.0, 0.0, 20000.0, 1);
    step_case("+30 dB after zero, bursts", 0.0, 0.0, 63000.0, 1);
    step_case("-20 dB, bursts", 20000.0, 300.0, 2000.0, 1);

    // ------------------------------------------------------------------------
    // Settling after a -20 dB step with the reset AGC settings: the level is
    // within 10% of the reference by 3,000 symbols at 4 samples per symbol
    // ------------------------------------------------------------------------
    do_reset(2);
    for (int n = 0; n < 8000; n++) send(tone(20000.0, 300.0), 0.0);
    for (int n = 0; n < RELOCK_SAMPLES; n++) begin
      if (n == RELOCK_SAMPLES - 1000) level_reset();
      send(tone(2000.0, 30.0), 0.0);
    end
    drain();
    level = mean_level();
    check(level > 0.9 * AGC_REF && level < 1.1 * AGC_REF, $sformatf(
          "level %0.1f %0d samples after a -20 dB step", level, RELOCK_SAMPLES));

    // ------------------------------------------------------------------------
    // Clipped runs at the rail of the sample width. The level threshold is
    // set out of reach, so only the clipped-run detector blanks.
    // ------------------------------------------------------------------------
    begin
      int events;
      int events_before;
      int blanked_before;
      int dc_before_i;
      int dc_before_q;
      int gain_before;

      do_reset(2);
      reg_dc_shift = 5'd6;
      reg_imp_mult = 8'hFF;
      reg_clip_run = 8'd6;
      for (int n = 0; n < 6000; n++) send(tone(12000.0, 200.0), 0.1);
      drain();

      // Run length N - 1 and N with both rails, at each rail code
      clip_run(5, 1, 1, 40, events);
      check(events == 0, $sformatf("both rails for N - 1: %0d events", events));
      clip_run(6, 1, 1, 40, events);
      check(events == 1, $sformatf("both rails for N, top code: %0d events", events));
      clip_run(6, -1, 2, 40, events);
      check(events == 1, $sformatf("both rails for N, negative codes: %0d events", events));
      clip_run(6, 3, -3, 40, events);
      check(events == 1, $sformatf("both rails for N at full scale: %0d events", events));
      if (SAMPLE_W >= 14) begin
        clip_run(6, 4, -3, 40, events);
        check(events == 1, $sformatf("both rails for N, 14-bit top code: %0d events", events));
      end

      // One rail alone never starts a run
      clip_run(40, 1, 0, 40, events);
      check(events == 0, $sformatf("I alone on the rail: %0d events", events));
      clip_run(40, 0, -1, 40, events);
      check(events == 0, $sformatf("Q alone on the rail: %0d events", events));
      clip_run(40, 2, 0, 40, events);
      check(events == 0, $sformatf("I alone at the most negative code: %0d events", events));

      // One code short of full scale is not clipped
      clip_run(40, 3, -3, 40, events, 1);
      check(events == 0, $sformatf("both rails one code short of full scale: %0d events", events));

      // Run of N blanks from its N-th sample for the run and the hold
      blanked_before = n_blanked;
      clip_run(20, -1, -1, 40, events);
      check(events == 1 && n_blanked - blanked_before == 20 - 5 + reg_imp_hold, $sformatf(
            "run of 20: %0d events, %0d blanked", events, n_blanked - blanked_before));

      // Either rail continues a run that is blanking
      events_before  = n_impulse;
      blanked_before = n_blanked;
      for (int n = 0; n < 6; n++) send(rail_word(1, 1));
      clip_run(20, 0, 1, 40, events);
      check(n_impulse - events_before == 1 && n_blanked - blanked_before == 1 + 20 + reg_imp_hold,
            $sformatf(
            "one rail after a start: %0d events, %0d blanked",
            n_impulse - events_before,
            n_blanked - blanked_before
            ));

      // DC estimate and gain held across the blanked part of a run. The
      // run starts at the sixth sample, and the steps of the three samples
      // before it are taken by its first three, so the estimate left by the
      // eighth sample is held from the ninth, the run's fourth, on.
      for (int n = 0; n < 8; n++) send(rail_word(1, 1));
      drain();
      dc_before_i = $signed(in_dc_i);
      dc_before_q = $signed(in_dc_q);
      gain_before = in_agc_gain;
      for (int n = 0; n < 28; n++) send(rail_word(1, 1));
      drain();
      check($signed(in_dc_i) == dc_before_i && $signed(in_dc_q
            ) == dc_before_q && in_agc_gain == gain_before,
            "DC estimate or gain moved inside a clipped run");
      for (int n = 0; n < 40; n++) send(tone(12000.0, 200.0), 0.0);
      drain();

      // Gaps inside a burst: up to the hold keeps one run, longer needs a
      // new start on both rails
      blanked_before = n_blanked;
      clip_run(20, 1, 1, 0, events);
      for (int n = 0; n < reg_imp_hold; n++) send(tone(12000.0, 200.0), 0.0);
      clip_run(20, 1, 0, 40, events);
      check(events == 0 && n_blanked - blanked_before == 20 - 5 + 2 * reg_imp_hold + 20, $sformatf(
            "gap of H inside a clipped burst: %0d new events, %0d blanked",
            events,
            n_blanked - blanked_before
            ));
      clip_run(20, 1, 1, 0, events);
      for (int n = 0; n < reg_imp_hold + 1; n++) send(tone(12000.0, 200.0), 0.0);
      clip_run(20, 1, 0, 40, events);
      check(events == 0, $sformatf("gap of H + 1, then one rail: %0d new events", events));
      clip_run(20, 1, 1, 0, events);
      for (int n = 0; n < reg_imp_hold + 1; n++) send(tone(12000.0, 200.0), 0.0);
      clip_run(20, 1, 1, 40, events);
      check(events == 1, $sformatf("gap of H + 1, then both rails: %0d new events", events));

      // N of 0 starts nothing, N of 1 starts on one sample, N of 255 needs 255
      reg_clip_run = 8'd0;
      clip_run(300, 1, 1, 40, events);
      check(events == 0, $sformatf("N of 0, both rails held: %0d events", events));
      reg_clip_run = 8'd1;
      clip_run(1, 1, -1, 40, events);
      check(events == 1, $sformatf("N of 1, single sample on both rails: %0d events", events));
      reg_clip_run = 8'd255;
      clip_run(254, 1, 1, 40, events);
      check(events == 0, $sformatf("N of 255, run of 254: %0d events", events));
      clip_run(255, 1, 1, 40, events);
      check(events == 1, $sformatf("N of 255, run of 255: %0d events", events));

      // Detection disabled, by its own enable and by the blanker's
      reg_clip_run = 8'd6;
      reg_clip_enable = 1'b0;
      clip_run(40, 1, 1, 40, events);
      check(events == 0, $sformatf("clipped-run detection disabled: %0d events", events));
      reg_clip_enable = 1'b1;
      reg_imp_enable  = 1'b0;
      clip_run(40, 1, 1, 40, events);
      check(events == 0, $sformatf("blanking disabled: %0d events", events));
      reg_imp_enable = 1'b1;

      // A held rail at the reset N: one run of RMAX, a level step, and no
      // new run after the lockout while both rails stay at full scale
      reg_clip_run   = PCPM_R_IN_CLIP[7:0];
      run_longest    = 0;
      blanked_before = n_blanked;
      clip_run(3 * (64 + 1024 + 1), -1, 2, 40, events);
      check(run_longest == 64 && events == 1 && n_blanked - blanked_before == 64, $sformatf(
            "both rails held: %0d events, longest run %0d, %0d blanked",
            events,
            run_longest,
            n_blanked - blanked_before
            ));

      // One rail held after a start: the run continues to RMAX, then none
      run_longest    = 0;
      events_before  = n_impulse;
      blanked_before = n_blanked;
      for (int n = 0; n < 3; n++) send(rail_word(1, 1));
      clip_run(3 * (64 + 1024 + 1), 1, 0, 40, events);
      check(run_longest == 64 && n_impulse - events_before == 1 && n_blanked - blanked_before == 64,
            $sformatf(
            "one rail held after a start: %0d events, longest run %0d, %0d blanked",
            n_impulse - events_before,
            run_longest,
            n_blanked - blanked_before
            ));

      reg_imp_mult = 8'h30;
      reg_dc_shift = 5'd12;
    end

    // ------------------------------------------------------------------------
    // A shift lowered during gear 1 ends it at the next moving sample
    // ------------------------------------------------------------------------
    do_reset(2);
    reg_dc_shift   = 5'd14;
    reg_imp_enable = 1'b0;
    for (int n = 0; n < 256 + 3000; n++) send(tone(3000.0, 300.0));
    drain();
    check(dut.u_dc.dc_gear == 2'd1, $sformatf("gear %0d after 3,000 samples of gear 1", dut.u_dc.dc_gear));
    reg_dc_shift = 5'd12;
    send(tone(3000.0, 300.0));
    drain();
    check(dut.u_dc.dc_gear == 2'd0, $sformatf("gear %0d after a lower shift in gear 1", dut.u_dc.dc_gear));
    reg_imp_enable = 1'b1;
    reg_dc_shift   = 5'd12;

    // ------------------------------------------------------------------------
    // Span of the input mean at high input ratios (+SPAN): 2^S samples of an
    // offset take the input mean to 1 - 1/e of it at the shift of 18, and a
    // shift of 31 acts as 19. At a 4-bit shift both settle at once.
    // ------------------------------------------------------------------------
    if ($test$plusargs("SPAN")) begin
      span_case(5'd18, 1 << 18, 1.0 - $exp(-1.0));
      span_case(5'd31, 1 << 17, 1.0 - $exp(-0.25));
      reg_dc_shift = 5'd12;
    end

    // ------------------------------------------------------------------------
    // Done
    // ------------------------------------------------------------------------
    drain();
    check(expected.size() == 0, "samples left in the model queue");
    $display("cycles: %0d", watchdog_cycles);
    $display("%0d passed, %0d failed", n_pass, n_fail);
    if (n_fail != 0) $fatal(1, "pcpm_in unit test failed");
    $finish;
  end

endmodule
