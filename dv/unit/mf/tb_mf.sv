// ============================================================================
// tb_mf.sv : unit testbench for the matched filter
// ============================================================================

`timescale 1ns / 1ps

module tb_mf;

  // ==========================================================================
  // Random numbers
  // ==========================================================================
  // xorshift32 seeded from +SEED, as the top-level testbench takes it, so
  // that every simulator draws the same stimulus
  int unsigned rng_state = seeded_state(32'h3C6E_F372);

  function automatic int unsigned seeded_state(int unsigned base);
    int unsigned seed = 1;
    int unsigned mixed;
    void'($value$plusargs("SEED=%d", seed));
    mixed = base ^ ((seed - 1) * 32'h9E37_79B9);
    return (mixed == 0) ? base : mixed;
  endfunction

  function automatic int unsigned rng_next();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  // from low to high, either order, as $urandom_range
  function automatic int unsigned rng_range(int unsigned first, int unsigned second = 0);
    int unsigned low = (first < second) ? first : second;
    int unsigned high = (first < second) ? second : first;
    return low + rng_next() % (high - low + 1);
  endfunction

  // ==========================================================================
  // Model constants
  // ==========================================================================
  localparam real PI = 3.14159265358979323846;
  localparam int COEF_SCALE = 2047;
  localparam int SHIFT = 11;
  localparam int SAT = 131071;
  localparam int AMPLITUDE = 12000;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic [ 1:0] reg_index_pair = 2'd0;
  logic        reg_commit_acq = 1'b0;
  logic        sync_hyp_sel = 1'b0;
  logic        nco_valid = 1'b0;
  logic [15:0] nco_i = '0;
  logic [15:0] nco_q = '0;
  logic [ 1:0] nco_sym_phase = '0;
  logic        nco_parity = 1'b0;
  logic        nco_blank = 1'b0;
  logic        vit_tent_valid = 1'b0;
  logic [ 7:0] vit_tent_sym_id = '0;
  logic [ 3:0] vit_tent_pair = '0;
  logic [ 3:0] vit_tent_phase = '0;
  logic        vit_tent_hyp = 1'b0;

  logic        mf_valid;
  logic        mf_hyp;
  logic [ 1:0] mf_prev_sym;
  logic        mf_last;
  logic [ 7:0] mf_sym_id;
  logic [71:0] mf_corr_re;
  logic [71:0] mf_corr_im;
  logic        mf_sym_blank;
  logic        mf_dec_valid;
  logic [ 7:0] mf_dec_sym_id;
  logic [ 3:0] mf_dec_phase;
  logic [ 3:0] mf_dec_pair;
  logic [17:0] mf_dec_on_re;
  logic [17:0] mf_dec_on_im;
  logic [17:0] mf_dec_early_re;
  logic [17:0] mf_dec_early_im;
  logic [17:0] mf_dec_late_re;
  logic [17:0] mf_dec_late_im;
  logic        mf_dec_blank;
  logic        mf_ev_overrun;

  always #0.87 clk = ~clk;

  // Cycle watchdog, well above the clocks of every case together
  localparam longint WATCHDOG_CYCLES = 64'd1_000_000;
  longint watchdog_cycles = 0;

  always @(posedge clk) begin
    watchdog_cycles <= watchdog_cycles + 1;
    if (watchdog_cycles >= WATCHDOG_CYCLES)
      $fatal(1, "tb_mf: cycle watchdog at %0d cycles", watchdog_cycles);
  end

  pcpm_mf dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_index_pair (reg_index_pair),
      .reg_commit_acq (reg_commit_acq),
      .sync_hyp_sel   (sync_hyp_sel),
      .nco_valid      (nco_valid),
      .nco_i          (nco_i),
      .nco_q          (nco_q),
      .nco_sym_phase  (nco_sym_phase),
      .nco_parity     (nco_parity),
      .nco_blank      (nco_blank),
      .vit_tent_valid (vit_tent_valid),
      .vit_tent_sym_id(vit_tent_sym_id),
      .vit_tent_pair  (vit_tent_pair),
      .vit_tent_phase (vit_tent_phase),
      .vit_tent_hyp   (vit_tent_hyp),
      .mf_valid       (mf_valid),
      .mf_hyp         (mf_hyp),
      .mf_prev_sym    (mf_prev_sym),
      .mf_last        (mf_last),
      .mf_sym_id      (mf_sym_id),
      .mf_corr_re     (mf_corr_re),
      .mf_corr_im     (mf_corr_im),
      .mf_sym_blank   (mf_sym_blank),
      .mf_dec_valid   (mf_dec_valid),
      .mf_dec_sym_id  (mf_dec_sym_id),
      .mf_dec_phase   (mf_dec_phase),
      .mf_dec_pair    (mf_dec_pair),
      .mf_dec_on_re   (mf_dec_on_re),
      .mf_dec_on_im   (mf_dec_on_im),
      .mf_dec_early_re(mf_dec_early_re),
      .mf_dec_early_im(mf_dec_early_im),
      .mf_dec_late_re (mf_dec_late_re),
      .mf_dec_late_im (mf_dec_late_im),
      .mf_dec_blank   (mf_dec_blank),
      .mf_ev_overrun  (mf_ev_overrun)
  );

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================
  int passed = 0;
  int failed = 0;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL %0t: %s", $time, what);
    end
  endfunction

  // ==========================================================================
  // Reference waveforms
  // ==========================================================================
  int coef_re[3][2][16][4];
  int coef_im[3][2][16][4];
  int index_k[3][2] = '{'{4, 5}, '{5, 6}, '{9, 10}};

  function automatic real phase_pulse(real t);
    if (t <= 0.0) return 0.0;
    if (t >= 3.0) return 0.5;
    return t / 6.0 - $sin(2.0 * PI * t / 3.0) / (4.0 * PI);
  endfunction

  function automatic real truncated_pulse(real t);
    if (t < 0.0) return 0.0;
    if (t >= 2.0) return 0.5;
    return phase_pulse(t + 0.5);
  endfunction

  function automatic int round_away(real x);
    if (x >= 0.0) return int'($floor(x + 0.5));
    return -int'($floor(-x + 0.5));
  endfunction

  function automatic void build_coefs();
    for (int s = 0; s < 3; s++) begin
      real h0 = index_k[s][0] / 16.0;
      real h1 = index_k[s][1] / 16.0;
      for (int b = 0; b < 2; b++) begin
        real hc = (b == 0) ? h0 : h1;
        real hp = (b == 0) ? h1 : h0;
        for (int p = 0; p < 16; p++) begin
          int ap = 2 * (p / 4) - 3;
          int ac = 2 * (p % 4) - 3;
          for (int k = 0; k < 4; k++) begin
            real tau = (k + 0.5) / 4.0;
            real phi = 2.0 * PI * (hp * ap * truncated_pulse(
                1.0 + tau
            ) + hc * ac * truncated_pulse(
                tau
            )) + 1.5 * PI * (h0 + h1) * tau + ((b == 1) ? 1.5 * PI * (h0 - h1) : 0.0);
            coef_re[s][b][p][k] = round_away(COEF_SCALE * $cos(phi));
            coef_im[s][b][p][k] = round_away(-COEF_SCALE * $sin(phi));
          end
        end
      end
    end
  endfunction

  // ==========================================================================
  // Behavioral model
  // ==========================================================================
  typedef struct {
    int id;
    bit parity;
    int base;
    int re[2][16];
    int im[2][16];
    bit blank;
  } sym_t;

  typedef struct {
    int id;
    int phase;
    int pair;
    int on_re, on_im, early_re, early_im, late_re, late_im;
    bit blank;
  } dec_t;

  int    m_smp_i[$];
  bit    m_smp_blank[$];
  int    m_smp_q[$];
  bit    m_ok;
  int    m_next;
  int    m_base;
  bit    m_parity;
  int    m_count;
  bit    m_count_after_commit;
  int    last_sent_tag;
  int    m_set;
  sym_t  m_expect[$];
  sym_t  m_done[int];
  dec_t  m_dec_expect[$];
  longint dec_sent_cycle[$];
  int    sent_ids[$];
  int    dec_latency_bad = 0;
  int    m_beat;
  longint m_ignore_until = 0;
  bit    m_head_optional = 0;
  longint m_optional_until = 0;

  function automatic int round_sat(longint acc);
    longint v = (acc + (64'sd1 <<< (SHIFT - 1))) >>> SHIFT;
    if (v > SAT) v = SAT;
    if (v < -SAT) v = -SAT;
    return int'(v);
  endfunction

  function automatic longint smp_i(int idx);
    if (idx < 0 || idx >= m_smp_i.size()) return 0;
    return m_smp_i[idx];
  endfunction

  function automatic bit smp_blank(int idx);
    if (idx < 0 || idx >= m_smp_blank.size()) return 0;
    return m_smp_blank[idx];
  endfunction

  function automatic longint smp_q(int idx);
    if (idx < 0 || idx >= m_smp_q.size()) return 0;
    return m_smp_q[idx];
  endfunction

  function automatic void correlate(int set, int bank, int pair, int start, output int re,
                                    output int im);
    longint acc_re = 0;
    longint acc_im = 0;
    for (int k = 0; k < 4; k++) begin
      longint cr = coef_re[set][bank][pair][k];
      longint ci = coef_im[set][bank][pair][k];
      acc_re += smp_i(start + k) * cr - smp_q(start + k) * ci;
      acc_im += smp_i(start + k) * ci + smp_q(start + k) * cr;
    end
    re = round_sat(acc_re);
    im = round_sat(acc_im);
  endfunction

  function automatic void model_flush();
    m_smp_i.delete();
    m_smp_q.delete();
    m_smp_blank.delete();
    m_ok = 0;
    m_count_after_commit = 1;
    m_done.delete();
    m_dec_expect.delete();
    dec_sent_cycle.delete();
    sent_ids.delete();
  endfunction

  function automatic void model_reset();
    model_flush();
    m_expect.delete();
    m_beat = 0;
    m_count = 0;
    m_count_after_commit = 0;
    last_sent_tag = -1;
  endfunction

  function automatic void model_sample(int i, int q, int phase, bit parity, bit blank);
    int idx = m_smp_i.size();
    m_smp_i.push_back(i);
    m_smp_q.push_back(q);
    m_smp_blank.push_back(blank);
    if (phase == 0) begin
      m_ok = 1;
      m_base = idx;
      m_parity = parity;
    end else if (!(m_ok && phase == m_next)) begin
      m_ok = 0;
    end
    m_next = (phase + 1) % 4;
    if (m_ok && phase == 3) begin
      sym_t s;
      // numbering goes on after the last tag sent, the head included once
      // its optional window has closed
      if (m_count_after_commit) m_count = last_sent_tag + 1;
      m_count_after_commit = 0;
      if (m_count % 2 != m_parity) m_count++;
      s.id = m_count % 256;
      s.parity = m_parity;
      s.base = m_base;
      s.blank = 0;
      for (int k = 0; k < 4; k++) s.blank |= smp_blank(m_base + k);
      for (int b = 0; b < 2; b++) begin
        for (int p = 0; p < 16; p++) begin
          correlate(m_set, b, p, m_base, s.re[b][p], s.im[b][p]);
        end
      end
      m_expect.push_back(s);
      m_done[s.id] = s;
      m_count++;
      m_ok = 0;
    end
  endfunction

  function automatic dec_t model_decision(int id, int pair, int phase, bit hyp);
    dec_t d;
    sym_t s = m_done[id];
    int   bank = s.parity ^ hyp;
    d.id = id;
    d.phase = phase;
    d.pair = pair;
    correlate(m_set, bank, pair, s.base, d.on_re, d.on_im);
    correlate(m_set, bank, pair, s.base - 1, d.early_re, d.early_im);
    correlate(m_set, bank, pair, s.base + 1, d.late_re, d.late_im);
    d.blank = 0;
    for (int k = -1; k < 5; k++) d.blank |= smp_blank(s.base + k);
    return d;
  endfunction

  // ==========================================================================
  // Output scoreboard
  // ==========================================================================
  int beat_re[2][16];
  int beat_im[2][16];
  bit check_largest = 0;
  int true_pair[int];
  real true_theta[int];
  int symbols_seen = 0;
  int overruns = 0;
  int decisions_seen = 0;
  int beats_b_first = 0;
  bit check_dec_latency = 0;

  // The hypothesis sent first is sync_hyp_sel two clocks before the burst
  bit sel_d1 = 0;
  bit sel_d2 = 0;
  bit m_first = 0;

  always @(posedge clk) begin
    sel_d1 <= sync_hyp_sel;
    sel_d2 <= sel_d1;
  end

  function automatic int part(logic [71:0] v, int u);
    return int'($signed(v[18*u+:18]));
  endfunction

  function automatic void check_beat();
    sym_t s;
    int   bank;
    bit   ok;
    if (m_head_optional && m_beat == 0 && cycle > m_optional_until) begin
      void'(m_expect.pop_front());
    end
    m_head_optional = 0;
    if (m_expect.size() == 0) begin
      check(0, "unexpected beat");
      return;
    end
    s = m_expect[0];
    if (m_beat == 0) begin
      last_sent_tag = s.id;
      m_first = sel_d2;
      if (m_first) beats_b_first++;
      schedule_decision(s.id);
    end
    bank = s.parity ^ mf_hyp;
    ok = (mf_sym_id == s.id[7:0]) && (mf_hyp == (m_first ^ m_beat[2])) && (mf_prev_sym == m_beat[1:0]);
    ok &= (mf_last == (m_beat == 7));
    ok &= (mf_sym_blank == s.blank);
    for (int u = 0; u < 4; u++) begin
      beat_re[mf_hyp][mf_prev_sym*4+u] = part(mf_corr_re, u);
      beat_im[mf_hyp][mf_prev_sym*4+u] = part(mf_corr_im, u);
      ok &= beat_re[mf_hyp][mf_prev_sym*4+u] == s.re[bank][mf_prev_sym*4+u];
      ok &= beat_im[mf_hyp][mf_prev_sym*4+u] == s.im[bank][mf_prev_sym*4+u];
    end
    check(ok, $sformatf("symbol %0d beat %0d differs from the model", s.id, m_beat));
    m_beat++;
    if (m_beat == 8) begin
      m_beat = 0;
      void'(m_expect.pop_front());
      symbols_seen++;
      if (check_largest && true_pair.exists(s.id)) check_true_pair(s.id);
    end
  endfunction

  // The true pair must win Re(Z exp(-j theta)) in hypothesis A.
  function automatic void check_true_pair(int id);
    real best = -1.0e30;
    int  best_pair = -1;
    for (int p = 0; p < 16; p++) begin
      real metric = beat_re[0][p] * $cos(true_theta[id]) + beat_im[0][p] * $sin(true_theta[id]);
      if (metric > best) begin
        best = metric;
        best_pair = p;
      end
    end
    check(best_pair == true_pair[id], $sformatf(
          "symbol %0d: pair %0d wins, true pair %0d", id, best_pair, true_pair[id]));
  endfunction

  longint dec_out_cycles[$];

  function automatic void check_decision();
    dec_t d;
    int   got [6];
    int   want[6];
    decisions_seen++;
    dec_out_cycles.push_back(cycle);
    if (m_dec_expect.size() == 0) begin
      check(0, "unexpected decision output");
      return;
    end
    d = m_dec_expect.pop_front();
    if (dec_sent_cycle.size() > 0) begin
      automatic longint latency = cycle - dec_sent_cycle.pop_front();
      if (check_dec_latency && latency != 18) dec_latency_bad++;
    end
    got = '{
        $signed(mf_dec_on_re),
        $signed(mf_dec_on_im),
        $signed(mf_dec_early_re),
        $signed(mf_dec_early_im),
        $signed(mf_dec_late_re),
        $signed(mf_dec_late_im)
    };
    want = '{d.on_re, d.on_im, d.early_re, d.early_im, d.late_re, d.late_im};
    check(mf_dec_sym_id == d.id[7:0] && mf_dec_phase == d.phase[3:0] && mf_dec_pair == d.pair[3:0]
          && got == want, $sformatf(
          "decision for symbol %0d: %p, model %p", d.id, got, want));
    check(mf_dec_blank == d.blank, $sformatf(
          "decision for symbol %0d: blank mark %0b, model %0b", d.id, mf_dec_blank, d.blank));
    if (d.blank) dec_marked++;
  endfunction

  // A burst already started at a commit is sent whole; every other symbol
  // the model completed before the commit is dropped. The head symbol may
  // have started without a beat yet, so it stays, optional, for 2 clocks.
  function automatic void commit_expectations();
    sym_t head;
    if (m_expect.size() == 0) return;
    head = m_expect[0];
    m_expect.delete();
    m_expect.push_back(head);
    if (m_beat == 0) begin
      m_head_optional  = 1;
      m_optional_until = cycle + 2;
    end
  endfunction

  // Outputs are checked before the model takes this edge's inputs, so a
  // commit in the same clock cannot clear an expectation being checked.
  always @(posedge clk or negedge rst_n) begin
    if (rst_n) begin
      if (mf_ev_overrun) overruns++;
      if (mf_valid && cycle >= m_ignore_until) check_beat();
      if (mf_dec_valid) check_decision();
    end
    if (!rst_n) begin
      model_reset();
    end else if (reg_commit_acq) begin
      commit_expectations();
      model_flush();
    end else if (nco_valid) begin
      model_sample($signed(nco_i), $signed(nco_q), nco_sym_phase, nco_parity, nco_blank);
    end
  end

  // ==========================================================================
  // Tentative decision source
  // ==========================================================================
  typedef struct {
    longint due;
    int id;
  } sched_t;

  sched_t dec_sched     [$];
  int     dec_depth = 0;
  int     dec_extra = 0;
  int     dec_hyp = -1;

  // The first beat of symbol j has just come; as in the trellis, the
  // decision for j-D follows the last beat of the first hypothesis by
  // 9 + 11 + D clocks, less a little jitter.
  function automatic void schedule_decision(int id);
    sched_t e;
    sent_ids.push_back(id);
    if (dec_depth == 0 || sent_ids.size() <= dec_depth) return;
    e.id  = sent_ids[sent_ids.size()-1-dec_depth];
    e.due = cycle + 23 + dec_depth + dec_extra - rng_range(0, 3);
    dec_sched.push_back(e);
  endfunction

  always @(negedge clk) begin
    vit_tent_valid <= 1'b0;
    if (!rst_n || reg_commit_acq) begin
      dec_sched.delete();
    end else if (dec_sched.size() > 0 && dec_sched[0].due <= cycle) begin
      automatic sched_t e = dec_sched.pop_front();
      automatic int pair = rng_range(0, 15);
      automatic int phase = rng_range(0, 15);
      automatic bit hyp = (dec_hyp < 0) ? rng_range(0, 1) : dec_hyp[0];
      if (m_done.exists(e.id)) begin
        dec_sent_cycle.push_back(cycle);
        vit_tent_valid  <= 1'b1;
        vit_tent_sym_id <= e.id[7:0];
        vit_tent_pair   <= pair[3:0];
        vit_tent_phase  <= phase[3:0];
        vit_tent_hyp    <= hyp;
        m_dec_expect.push_back(model_decision(e.id, pair, phase, hyp));
      end
    end
  end

  // ==========================================================================
  // Sample drivers
  // ==========================================================================
  // gap counts clocks from the previous strobe to this one (at least 2)
  // Blanked runs of 1 to 12 samples start with blank_permille per sample
  int blank_permille = 0;
  int blank_left = 0;
  int dec_marked = 0;

  task automatic send_at(int gap, int i, int q, int phase, bit parity);
    if (gap > 2) repeat (gap - 2) @(negedge clk);
    if (blank_left == 0 && blank_permille > 0 && $urandom_range(0, 999) < blank_permille)
      blank_left = $urandom_range(1, 12);
    nco_blank     <= (blank_left > 0);
    if (blank_left > 0) blank_left--;
    nco_valid     <= 1'b1;
    nco_i         <= i[15:0];
    nco_q         <= q[15:0];
    nco_sym_phase <= phase[1:0];
    nco_parity    <= parity;
    @(negedge clk);
    nco_valid <= 1'b0;
    nco_blank <= 1'b0;
    @(negedge clk);
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n <= 1'b0;
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;
    repeat (2) @(negedge clk);
  endtask

  task automatic drain(int clocks);
    repeat (clocks) @(negedge clk);
  endtask

  // Random samples in whole symbols, with a gap pattern per sample.
  task automatic random_symbols(int count, int gap_mode, int first_parity);
    for (int n = 0; n < count; n++) begin
      for (int k = 0; k < 4; k++) begin
        int gap;
        case (gap_mode)
          0: gap = 5;
          1: gap = rng_range(2, 8);
          default: begin
            // top rate: 4 clocks, a 3-clock step every 50th symbol and a
            // pair 2 clocks apart every 125th
            gap = 4;
            if (k == 2 && n % 50 == 17) gap = 3;
            if (k == 1 && n % 125 == 60) gap = 2;
          end
        endcase
        send_at(gap, rng_range(0, 65535) - 32768, rng_range(0, 65535) - 32768, k,
                (n + first_parity) % 2);
      end
    end
  endtask

  // Noise-free 3RC CPM at 4 samples per symbol, derotated by the tilt ramp.
  task automatic cpm_symbols(int set, int count);
    int u[];
    real h[2];
    real ramp;
    u = new[count];
    h[0] = index_k[set][0] / 16.0;
    h[1] = index_k[set][1] / 16.0;
    ramp = -1.5 * PI * (h[0] + h[1]);
    for (int n = 0; n < count; n++) u[n] = rng_range(0, 3);
    for (int n = 0; n < count; n++) begin
      real theta = 0.0;
      for (int i = 0; i <= n - 2; i++) theta += 2.0 * PI * h[i%2] * u[i];
      true_theta[n%256] = theta + 3.0 * PI * h[1];
      if (n >= 2) true_pair[n%256] = u[n-1] * 4 + u[n];
      for (int k = 0; k < 4; k++) begin
        real t_rx = n + (k + 0.5) / 4.0;
        real t_tx = t_rx + 0.5;
        real phi = 0.0;
        for (int i = 0; i < count; i++) begin
          if (t_tx - i > 0.0) phi += 2.0 * PI * h[i%2] * (2 * u[i] - 3) * phase_pulse(t_tx - i);
        end
        phi -= ramp * t_rx;
        send_at(5, round_away(AMPLITUDE * $cos(phi)), round_away(AMPLITUDE * $sin(phi)), k, n % 2);
      end
    end
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  task automatic test_cpm();
    for (int s = 0; s < 3; s++) begin
      reg_index_pair = s[1:0];
      m_set = s;
      true_pair.delete();
      true_theta.delete();
      do_reset();
      check_largest = 1;
      cpm_symbols(s, 40);
      drain(40);
      check_largest = 0;
      check(m_expect.size() == 0, $sformatf("cpm set %0d: %0d symbols missing", s, m_expect.size()
            ));
    end
  endtask

  task automatic test_random();
    reg_index_pair = 2'd3;
    m_set = 0;
    do_reset();
    random_symbols(40, 1, 1);
    reg_index_pair = 2'd2;
    m_set = 2;
    do_reset();
    random_symbols(40, 0, 0);
    drain(40);
    check(m_expect.size() == 0, "random: symbols missing");
  endtask

  task automatic test_rate();
    int before_syms;
    int before_ovr;
    reg_index_pair = 2'd1;
    m_set = 1;
    do_reset();
    before_syms = symbols_seen;
    before_ovr  = overruns;
    random_symbols(1000, 2, 0);
    drain(80);
    check(symbols_seen - before_syms == 1000, $sformatf(
          "DR-04: %0d of 1000 symbols out", symbols_seen - before_syms));
    check(overruns == before_ovr, "DR-04: overrun at the legal rate");
  endtask

  task automatic test_overload();
    int before_ovr;
    reg_index_pair = 2'd0;
    m_set = 0;
    do_reset();
    before_ovr = overruns;
    m_ignore_until = 64'h7fff_ffff_ffff_ffff;
    for (int n = 0; n < 200; n++) send_at(2, n, -n, n % 4, (n / 4) % 2);
    drain(80);
    check(overruns > before_ovr, "overload: no overrun event");
    m_ignore_until = 0;
    do_reset();
  endtask

  task automatic test_decisions(int depth);
    int decisions_before;
    reg_index_pair = (depth == 1) ? 2'd2 : 2'd0;
    m_set = (depth == 1) ? 2 : 0;
    do_reset();
    dec_depth = depth;
    decisions_before = decisions_seen;
    random_symbols(300, 2, 1);
    drain(200);
    dec_depth = 0;
    check(decisions_seen - decisions_before >= 295, $sformatf(
          "DR-05 D=%0d: %0d decisions out", depth, decisions_seen - decisions_before));
    check(m_dec_expect.size() == 0, $sformatf("DR-05 D=%0d: decisions missing", depth));
  endtask

  // B selected at the top rate with D = 4: beats of B first, and each result
  // 18 clocks after its request
  task automatic test_selected_b();
    int decisions_before;
    int b_before;
    reg_index_pair = 2'd1;
    m_set = 1;
    do_reset();
    sync_hyp_sel = 1'b1;
    dec_depth = 4;
    dec_hyp = 1;
    check_dec_latency = 1;
    dec_latency_bad = 0;
    decisions_before = decisions_seen;
    b_before = beats_b_first;
    random_symbols(300, 2, 0);
    drain(200);
    check(beats_b_first - b_before == 300, $sformatf(
          "B selected: %0d of 300 symbols sent B first", beats_b_first - b_before));
    check(decisions_seen - decisions_before >= 295, $sformatf(
          "B selected D=4: %0d decisions out", decisions_seen - decisions_before));
    check(dec_latency_bad == 0, $sformatf(
          "B selected D=4: %0d results not 18 clocks after the request", dec_latency_bad));
    check(m_dec_expect.size() == 0, "B selected D=4: decisions missing");
    dec_depth = 0;
    dec_hyp = -1;
    check_dec_latency = 0;
    sync_hyp_sel = 1'b0;
  endtask

  // The selection changes at random clocks, also inside bursts
  task automatic test_selection_changes();
    int b_before;
    reg_index_pair = 2'd2;
    m_set = 2;
    do_reset();
    b_before  = beats_b_first;
    dec_depth = 2;
    fork
      random_symbols(200, 1, 1);
      repeat (150) begin
        drain(rng_range(1, 30));
        sync_hyp_sel <= ~sync_hyp_sel;
      end
    join
    drain(200);
    dec_depth = 0;
    sync_hyp_sel = 1'b0;
    check(m_expect.size() == 0, "selection changes: symbols missing");
    check(m_dec_expect.size() == 0, "selection changes: decisions missing");
    check(beats_b_first - b_before > 20 && beats_b_first - b_before < 180, $sformatf(
          "selection changes: %0d of 200 symbols sent B first", beats_b_first - b_before));
  endtask

  // Age of the oldest sample read for each request, against the bound of
  // the matched-filter chapter for D = 4 with every sample in a symbol
  int max_first_age = 0;

  always @(posedge clk) begin
    if (rst_n && dut.u_el.el_busy && dut.u_el.el_step_s0 == 4'd0) begin
      automatic int age = 8'(dut.mf_sidx_in - dut.u_el.el_rd_index_s0);
      if (age > max_first_age) max_first_age = age;
    end
  end

  // Bursts 2 clocks apart fill the input buffer to 14 samples, so the
  // symbols and their decisions wait in it, at D = 4
  task automatic test_backlog();
    int decisions_before;
    int before_ovr;
    reg_index_pair = 2'd0;
    m_set = 0;
    do_reset();
    dec_depth = 4;
    max_first_age = 0;
    decisions_before = decisions_seen;
    before_ovr = overruns;
    for (int n = 0; n < 240; n++) begin
      for (int k = 0; k < 4; k++) begin
        automatic int i = rng_range(0, 65535) - 32768;
        automatic int q = rng_range(0, 65535) - 32768;
        send_at((n % 14 < 7) ? 2 : 6, i, q, k, n % 2);
      end
    end
    drain(200);
    dec_depth = 0;
    check(overruns == before_ovr, "backlog: overrun below the buffer bound");
    check(decisions_seen - decisions_before >= 230, $sformatf(
          "backlog: %0d decisions out", decisions_seen - decisions_before));
    check(m_dec_expect.size() == 0, "backlog: decisions missing");
    check(m_expect.size() == 0, "backlog: symbols missing");
    $display("backlog: oldest first read at age %0d of 64", max_first_age);
    check(max_first_age > 40 && max_first_age <= 48, $sformatf(
          "backlog: oldest first read at age %0d, bound 48", max_first_age));
  endtask

  // Three requests on consecutive clocks: one runs, one waits and the third
  // is dropped without an overrun event, which belongs to the input buffer
  task automatic test_request_queue();
    int ids[3] = '{3, 5, 7};
    int before_dec;
    int before_ovr;
    reg_index_pair = 2'd1;
    m_set = 1;
    do_reset();
    random_symbols(10, 0, 0);
    drain(60);
    before_dec = decisions_seen;
    before_ovr = overruns;
    dec_out_cycles.delete();
    foreach (ids[r]) begin
      #0.1;
      vit_tent_valid  = 1'b1;
      vit_tent_sym_id = ids[r][7:0];
      vit_tent_pair   = 4'(4 * r + 1);
      vit_tent_phase  = 4'(r);
      vit_tent_hyp    = r[0];
      if (r < 2) m_dec_expect.push_back(model_decision(ids[r], 4 * r + 1, r, r[0]));
      @(negedge clk);
    end
    drain(60);
    check(decisions_seen - before_dec == 2, $sformatf(
          "queue: %0d results for two accepted requests", decisions_seen - before_dec));
    check(overruns == before_ovr, $sformatf(
          "queue: %0d overrun events for a dropped request", overruns - before_ovr));
    check(dec_out_cycles.size() == 2 && dec_out_cycles[1] - dec_out_cycles[0] == 13,
          "queue: waiting request not served 13 clocks after the first");
    check(m_dec_expect.size() == 0, "queue: results missing");
  endtask

  task automatic test_reset_mid_traffic();
    reg_index_pair = 2'd1;
    m_set = 1;
    do_reset();
    dec_depth = 2;
    fork
      random_symbols(120, 2, 0);
      begin
        drain(700);
        rst_n <= 1'b0;
        drain(3);
        rst_n <= 1'b1;
      end
    join
    drain(200);
    dec_depth = 0;
    check(m_expect.size() == 0, "reset: symbols missing after reset");
    check(m_dec_expect.size() == 0, "reset: decisions missing after reset");
  endtask

  task automatic test_commit();
    // quiet commit in the middle of a symbol
    reg_index_pair = 2'd0;
    m_set = 0;
    do_reset();
    dec_depth = 1;
    random_symbols(20, 0, 0);
    send_at(5, 100, 200, 0, 0);
    send_at(5, 300, 400, 1, 0);
    drain(150);
    reg_commit_acq <= 1'b1;
    @(negedge clk);
    reg_commit_acq <= 1'b0;
    random_symbols(20, 0, 1);
    drain(200);
    check(m_expect.size() == 0, "commit: symbols missing");
    // commit under full traffic
    fork
      random_symbols(200, 2, 0);
      // four commits at random points of the symbol and burst timing
      for (int c = 0; c < 4; c++) begin
        drain(500 + rng_range(0, 31));
        reg_commit_acq <= 1'b1;
        @(negedge clk);
        reg_commit_acq <= 1'b0;
      end
    join
    drain(200);
    dec_depth = 0;
    check(m_expect.size() == 0, "commit under traffic: symbols missing");
    check(m_dec_expect.size() == 0, "commit under traffic: decisions missing");
  endtask

  // A request in clock T + offset with the commit in clock T. A result
  // leaves 18 clocks after its request and a waiting one 13 clocks after
  // that, and only a result out by the commit clock is kept. Then a new
  // symbol is served and the old tag finds nothing.
  task automatic commit_request_case(int offset, bit two);
    int target = 9;
    int before_dec;
    int fresh;
    reg_index_pair = 2'd1;
    m_set = 1;
    do_reset();
    random_symbols(12, 0, 0);
    drain(60);
    before_dec = decisions_seen;
    for (int c = -20; c <= 3; c++) begin
      #0.1;
      if (c == offset || (two && c == offset + 1)) begin
        automatic int r = c - offset;
        vit_tent_valid  = 1'b1;
        vit_tent_sym_id = 8'(target - 2 * r);
        vit_tent_pair   = 4'(6 + r);
        vit_tent_phase  = 4'(offset + 4);
        vit_tent_hyp    = r[0];
        if (offset + 18 + 13 * r <= 0)
          m_dec_expect.push_back(model_decision(target - 2 * r, 6 + r, offset + 4, r[0]));
      end
      reg_commit_acq = (c == 0);
      @(negedge clk);
      reg_commit_acq = 1'b0;
    end
    drain(60);
    check(m_dec_expect.size() == 0, $sformatf("commit request %0d: result missing", offset));
    check(decisions_seen - before_dec == ((offset <= -18) ? 1 : 0), $sformatf(
          "commit request %0d: %0d results", offset, decisions_seen - before_dec));

    random_symbols(8, 0, 1);
    drain(60);
    before_dec = decisions_seen;
    fresh = sent_ids[sent_ids.size()-2];
    foreach (sent_ids[n]) check(sent_ids[n] != target, "commit request: old tag sent again");
    #0.1;
    vit_tent_valid  = 1'b1;
    vit_tent_sym_id = 8'(fresh);
    vit_tent_pair   = 4'd11;
    vit_tent_phase  = 4'd2;
    vit_tent_hyp    = 1'b1;
    m_dec_expect.push_back(model_decision(fresh, 11, 2, 1'b1));
    @(negedge clk);
    #0.1;
    vit_tent_valid  = 1'b1;
    vit_tent_sym_id = 8'(target);
    @(negedge clk);
    drain(60);
    check(decisions_seen - before_dec == 1 && m_dec_expect.size() == 0, $sformatf(
          "commit request %0d: new symbol not served alone", offset));
  endtask

  task automatic test_commit_requests();
    for (int offset = -20; offset <= 3; offset++) commit_request_case(offset, 1'b0);
    for (int offset = -20; offset <= 0; offset++) commit_request_case(offset, 1'b1);
  endtask

  // Commits while a burst is being sent, at the top rate with D = 2. The
  // burst keeps its tag and the tags sent afterwards continue from it.
  int burst_tags[$];
  int tag_beat = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_beat <= 0;
    end else if (mf_valid) begin
      if (tag_beat == 0) burst_tags.push_back(mf_sym_id);
      tag_beat <= (tag_beat + 1) % 8;
    end
  end

  task automatic test_commit_tags();
    int prev;
    reg_index_pair = 2'd0;
    m_set = 0;
    do_reset();
    dec_depth = 2;
    burst_tags.delete();
    fork
      random_symbols(400, 2, 0);
      for (int c = 0; c < 6; c++) begin
        drain(600 + rng_range(0, 200));
        prev = rng_range(0, 3);
        while (!(mf_valid && mf_prev_sym == prev[1:0])) @(negedge clk);
        reg_commit_acq <= 1'b1;
        @(negedge clk);
        reg_commit_acq <= 1'b0;
      end
    join
    drain(200);
    dec_depth = 0;
    check(m_expect.size() == 0, "commit tags: symbols missing");
    check(m_dec_expect.size() == 0, "commit tags: decisions missing");
    for (int n = 1; n < burst_tags.size(); n++) begin
      automatic int step = 8'(burst_tags[n] - burst_tags[n-1]);
      check(step >= 1 && step <= 2, $sformatf(
            "commit tags: tag %0d follows tag %0d", burst_tags[n], burst_tags[n-1]));
    end
  endtask

  // Reset quiet, then one symbol from the first clock after release
  longint phase3_cycle = -1;
  longint first_beat_cycle = -1;

  always @(posedge clk) begin
    if (rst_n && nco_valid && nco_sym_phase == 2'd3) phase3_cycle <= cycle;
    if (rst_n && mf_valid && first_beat_cycle < 0) first_beat_cycle <= cycle;
  end

  function automatic bit outputs_zero();
    return !mf_valid && !mf_hyp && mf_prev_sym == 0 && !mf_last && mf_sym_id == 0 &&
        mf_corr_re == 0 && mf_corr_im == 0 && !mf_dec_valid && mf_dec_sym_id == 0 &&
        mf_dec_phase == 0 && mf_dec_on_re == 0 && mf_dec_on_im == 0 && mf_dec_early_re == 0 &&
        mf_dec_early_im == 0 && mf_dec_late_re == 0 && mf_dec_late_im == 0 && !mf_ev_overrun;
  endfunction

  task automatic test_reset_quiet();
    int strobes;
    int decisions_before;
    int symbols_before;
    reg_index_pair = 2'd2;
    m_set = 2;
    do_reset();
    dec_depth = 2;
    random_symbols(30, 2, 0);
    dec_depth = 0;

    // reset in the middle of a burst
    while (!(mf_valid && mf_prev_sym == 2'd2)) @(negedge clk);
    rst_n <= 1'b0;
    for (int k = 0; k < 4; k++) begin
      @(negedge clk);
      check(outputs_zero(), $sformatf("reset: outputs not zero in reset clock %0d", k));
    end

    // nothing comes out without input
    strobes = 0;
    rst_n <= 1'b1;
    for (int k = 0; k < 200; k++) begin
      @(negedge clk);
      strobes += mf_valid + mf_dec_valid + mf_ev_overrun;
    end
    check(strobes == 0, $sformatf("reset: %0d output strobes without input", strobes));

    // A request for a symbol the reset removed gets no result. The decision
    // source drops vit_tent_valid on every falling edge, so the request is
    // driven just after one.
    decisions_before = decisions_seen;
    #0.1;
    vit_tent_valid  = 1'b1;
    vit_tent_sym_id = 8'd29;
    vit_tent_pair   = 4'd5;
    vit_tent_phase  = 4'd3;
    vit_tent_hyp    = 1'b0;
    @(negedge clk);
    drain(40);
    check(decisions_seen == decisions_before && !mf_ev_overrun,
          "reset: result for a symbol from before the reset");

    // one symbol, its first sample in the first clock out of reset
    rst_n <= 1'b0;
    drain(3);
    symbols_before   = symbols_seen;
    phase3_cycle     = -1;
    first_beat_cycle = -1;
    rst_n <= 1'b1;
    send_at(2, 1000, -2000, 0, 1);
    send_at(5, -3000, 4000, 1, 1);
    send_at(5, 5000, 6000, 2, 1);
    send_at(5, -7000, -8000, 3, 1);
    drain(40);
    check(symbols_seen - symbols_before == 1, "reset: first symbol not sent once");
    check(first_beat_cycle - phase3_cycle >= 12 && first_beat_cycle - phase3_cycle <= 15,
          $sformatf("reset: first beat %0d clocks after phase 3", first_beat_cycle - phase3_cycle));
    check(m_expect.size() == 0, "reset: first symbol missing");
  endtask

  initial begin
    string only;
    build_coefs();
    if (!$value$plusargs("test=%s", only)) only = "all";
    // Extra decision latency in clocks, to show the history bound firing.
    if (!$value$plusargs("dec_extra=%d", dec_extra)) dec_extra = 0;
    drain(2);
    if (only == "all" || only == "cpm") test_cpm();
    if (only == "all" || only == "random") test_random();
    if (only == "all" || only == "rate") test_rate();
    if (only == "all" || only == "overload") test_overload();
    if (only == "all" || only == "decisions") begin
      test_decisions(1);
      test_decisions(4);
    end
    if (only == "all" || only == "blank") begin
      blank_permille = 20;
      test_decisions(2);
      test_random();
      test_overload();
      blank_permille = 0;
      check(dec_marked > 20, $sformatf("blank marks: only %0d marked decisions", dec_marked));
    end
    if (only == "all" || only == "backlog") test_backlog();
    if (only == "all" || only == "queue") test_request_queue();
    if (only == "all" || only == "selected") begin
      test_selected_b();
      test_selection_changes();
    end
    if (only == "all" || only == "reset") test_reset_mid_traffic();
    if (only == "all" || only == "commit") test_commit();
    if (only == "all" || only == "commit_requests") test_commit_requests();
    if (only == "all" || only == "commit_tags") test_commit_tags();
    if (only == "all" || only == "reset_quiet") test_reset_quiet();
    $display("cycles: %0d", watchdog_cycles);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_mf: %0d checks failed", failed);
    $finish;
  end

endmodule
