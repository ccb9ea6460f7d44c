// ============================================================================
// tb_srch.sv : unit test of the trellis-scored frequency search
// ============================================================================

`timescale 1ns / 1ps

module tb_srch;

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int PM_W = 21;
  localparam int AW = 17;
  localparam int GUARD = 8;
  localparam int AMP = 25600;
  localparam int LIMIT = 131071;
  localparam real PI = 3.14159265358979;

  localparam logic [1:0] MODE_OFF = 2'd0;
  localparam logic [1:0] MODE_COARSE = 2'd1;
  localparam logic [1:0] MODE_FINE = 2'd2;
  localparam logic [1:0] MODE_VERIFY = 2'd3;

  localparam int COARSE_STEP = 393;
  localparam int FINE_STEP = 66;
  localparam int SIDE_STEP = 262;

  // ==========================================================================
  // Device
  // ==========================================================================
  logic          clk = 1'b0;
  logic          rst_n = 1'b0;
  logic [   1:0] reg_index_pair = 2'd0;
  logic [  15:0] reg_search_dwell = 16'd384;
  logic [  15:0] reg_fine_dwell = 16'd256;
  logic [  15:0] reg_coarse_step = 16'(COARSE_STEP);
  logic [  15:0] reg_fine_step = 16'(FINE_STEP);
  logic [  15:0] reg_side_step = 16'(SIDE_STEP);
  logic [   1:0] sync_srch_mode = MODE_OFF;
  logic          sync_srch_start = 1'b0;
  logic          sync_hyp_sel = 1'b0;
  logic          ssp_rot_valid = 1'b0;
  logic [   7:0] ssp_rot_sym_id = 8'd0;
  logic [1151:0] ssp_rot_re;
  logic [1151:0] ssp_rot_im;
  logic          srch_rot_bank;
  logic          srch_done;
  logic [   3:0] srch_index;
  logic          srch_hyp;
  logic [  35:0] srch_contrast;
  logic          srch_inc_valid;
  logic [  19:0] srch_peak_inc;
  logic [  19:0] srch_res_inc;
  logic [  19:0] srch_fll_inc;

  always #0.8695 clk = ~clk;

  // Cycle watchdog, well above the clocks of every case together
  localparam longint WATCHDOG_CYCLES = 64'd1_000_000;
  longint watchdog_cycles = 0;

  always @(posedge clk) begin
    watchdog_cycles <= watchdog_cycles + 1;
    if (watchdog_cycles >= WATCHDOG_CYCLES)
      $fatal(1, "tb_srch: cycle watchdog at %0d cycles", watchdog_cycles);
  end

  pcpm_srch dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .reg_index_pair  (reg_index_pair),
      .reg_search_dwell(reg_search_dwell),
      .reg_fine_dwell  (reg_fine_dwell),
      .reg_coarse_step (reg_coarse_step),
      .reg_fine_step   (reg_fine_step),
      .reg_side_step   (reg_side_step),
      .sync_srch_mode  (sync_srch_mode),
      .sync_srch_start (sync_srch_start),
      .sync_hyp_sel    (sync_hyp_sel),
      .ssp_rot_valid   (ssp_rot_valid),
      .ssp_rot_sym_id  (ssp_rot_sym_id),
      .ssp_rot_blank   (1'b0),
      .ssp_rot_re      (ssp_rot_re),
      .ssp_rot_im      (ssp_rot_im),
      .srch_rot_bank   (srch_rot_bank),
      .srch_done       (srch_done),
      .srch_index      (srch_index),
      .srch_hyp        (srch_hyp),
      .srch_contrast   (srch_contrast),
      .srch_inc_valid  (srch_inc_valid),
      .srch_peak_inc   (srch_peak_inc),
      .srch_res_inc    (srch_res_inc),
      .srch_fll_inc    (srch_fll_inc),
      .srch_inc_blank  ()
  );

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================
  int passed = 0;
  int failed = 0;
  int case_errors = 0;

  function automatic void note_error(string what);
    case_errors++;
    if (case_errors <= 6) $display("  error at %0t: %s", $time, what);
  endfunction

  task automatic finish_case(string name);
    if (case_errors == 0) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, case_errors);
    end
    case_errors = 0;
  endtask

  // ==========================================================================
  // Random numbers
  // ==========================================================================
  int unsigned rng_state = seeded_state(32'h1234_5678);
  // Stimulus seed from +SEED, as the top-level testbench takes it
  function automatic int unsigned seeded_state(int unsigned base);
    int unsigned seed = 1;
    int unsigned mixed;
    void'($value$plusargs("SEED=%d", seed));
    mixed = base ^ ((seed - 1) * 32'h9E37_79B9);
    return (mixed == 0) ? base : mixed;
  endfunction


  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic real uniform();
    return (real'(rnd()) + 1.0) / 4294967297.0;
  endfunction

  function automatic real gauss();
    return $sqrt(-2.0 * $ln(uniform())) * $cos(2.0 * PI * uniform());
  endfunction

  // ==========================================================================
  // Index pairs
  // ==========================================================================
  function automatic int k_of(input int pair, input int bank);
    case (pair)
      1: return bank ? 6 : 5;
      2: return bank ? 10 : 9;
      default: return bank ? 5 : 4;
    endcase
  endfunction

  // ==========================================================================
  // Correlation source
  // ==========================================================================
  // The true bank holds A exp(j 2 pi (theta/16 + nu n + psi)) at the sent
  // pair and weak pairs of random phase elsewhere. The other bank is weak
  // everywhere. theta follows the trellis rule of the true hypothesis.
  int  src_pair;
  int  src_hyp;
  real src_nu;
  real src_psi;
  real src_sigma;
  int  src_theta;
  int  src_prev;
  int  src_n;
  int  src_tag;
  bit  src_zero;

  int  bank_re [2][64];
  int  bank_im [2][64];

  task automatic source_init(input int pair, input int hyp, input real nu, input real sigma);
    src_pair  = pair;
    src_hyp   = hyp;
    src_nu    = nu;
    src_sigma = sigma;
    src_psi   = uniform();
    src_theta = rnd() % 16;
    src_prev  = rnd() % 4;
    src_n     = 0;
  endtask

  function automatic int sat(input real value);
    int v;
    v = int'(value);
    if (v > LIMIT) return LIMIT;
    if (v < -LIMIT) return -LIMIT;
    return v;
  endfunction

  task automatic source_next();
    int  sym;
    real z_re [2][16];
    real z_im [2][16];
    real angle;
    real mag;
    int  k;
    sym = rnd() % 4;
    for (int h = 0; h < 2; h++) begin
      for (int pr = 0; pr < 16; pr++) begin
        if (h == src_hyp && pr == 4 * src_prev + sym) begin
          mag   = AMP;
          angle = 2.0 * PI * (real'(src_theta) / 16.0 + src_nu * real'(src_n) + src_psi);
        end else begin
          mag   = (h == src_hyp) ? 0.25 * AMP : 0.4 * AMP;
          angle = 2.0 * PI * uniform();
        end
        z_re[h][pr] = src_zero ? 0.0 : mag * $cos(angle) + src_sigma * AMP * gauss();
        z_im[h][pr] = src_zero ? 0.0 : mag * $sin(angle) + src_sigma * AMP * gauss();
      end
    end
    for (int h = 0; h < 2; h++) begin
      for (int l = 0; l < 4; l++) begin
        for (int pr = 0; pr < 16; pr++) begin
          real c;
          real s;
          c = $cos(PI * l / 8.0);
          s = $sin(PI * l / 8.0);
          bank_re[h][16*l+pr] = sat(z_re[h][pr] * c + z_im[h][pr] * s);
          bank_im[h][16*l+pr] = sat(z_im[h][pr] * c - z_re[h][pr] * s);
        end
      end
    end
    // bank of the previous symbol under the true hypothesis
    k = k_of(src_pair, (~(src_tag ^ src_hyp)) & 1);
    src_theta = (src_theta + k * src_prev) % 16;
    src_prev = sym;
    src_n++;
  endtask

  // ==========================================================================
  // Rotation bank port
  // ==========================================================================
  // The banks are shown only in the two clocks the unit copies them in, and
  // carry random values otherwise.
  int show_re[2][64];
  int show_im[2][64];

  always_comb begin
    for (int e = 0; e < 64; e++) begin
      ssp_rot_re[18*e+:18] = 18'(show_re[srch_rot_bank][e]);
      ssp_rot_im[18*e+:18] = 18'(show_im[srch_rot_bank][e]);
    end
  end

  task automatic scramble();
    for (int h = 0; h < 2; h++) begin
      for (int e = 0; e < 64; e++) begin
        show_re[h][e] = int'(rnd() % 200001) - 100000;
        show_im[h][e] = int'(rnd() % 200001) - 100000;
      end
    end
  endtask

  // ==========================================================================
  // Reference model
  // ==========================================================================
  logic [1:0] ref_mode;
  int         ref_hyp;
  int         ref_pair;
  int         ref_step;
  int         ref_last;
  int         ref_count;
  bit         ref_full;
  int         ref_slots;
  bit [20:0]  ref_pm   [16][16];
  bit [3:0]   ref_ph   [16][16];
  bit [16:0]  ref_acc  [16];
  bit [16:0]  ref_off  [16];
  bit [20:0]  ref_prev [16];
  longint     ref_score[16];
  longint     ref_true [16];
  bit         ref_wrapped;
  int         ref_g    [16];

  typedef struct {
    int     index;
    int     hyp;
    longint contrast;
  } result_t;

  result_t exp_done[$];
  int      exp_peak[$];
  int      exp_res [$];
  int      exp_fll [$];

  function automatic bit ahead(input bit [20:0] first, input bit [20:0] second);
    bit [20:0] diff;
    diff = first - second;
    return !diff[20] && diff != 0;
  endfunction

  function automatic int coef(input logic [1:0] mode, input int slot);
    case (mode)
      MODE_COARSE: return 2 * (slot % 8) - 7;
      MODE_FINE:   return 2 * (slot - 7);
      MODE_VERIFY: return slot == 0 ? -2 : slot == 2 ? 2 : 0;
      default:     return 0;
    endcase
  endfunction

  function automatic int slot_hyp(input int slot);
    case (ref_mode)
      MODE_COARSE: return slot / 8;
      MODE_VERIFY: return slot == 3 ? 1 - ref_hyp : ref_hyp;
      default:     return ref_hyp;
    endcase
  endfunction

  task automatic ref_start(input logic [1:0] mode, input int hyp, input int pair);
    int dwell;
    ref_mode = mode;
    ref_hyp  = hyp;
    ref_pair = pair;
    case (mode)
      MODE_COARSE: ref_step = reg_coarse_step;
      MODE_FINE:   ref_step = reg_fine_step;
      default:     ref_step = reg_side_step;
    endcase
    dwell = (mode == MODE_FINE) ? reg_fine_dwell : reg_search_dwell;
    if (dwell == 0) dwell = 1;
    ref_last  = GUARD + dwell - 1;
    ref_count = 0;
    ref_full  = 0;
    ref_slots = (mode == MODE_COARSE) ? 16 : (mode == MODE_FINE) ? 15 : 4;
    for (int t = 0; t < 16; t++) begin
      for (int s = 0; s < 16; s++) begin
        ref_pm[t][s] = 0;
        ref_ph[t][s] = 4'(s / 4);
      end
      ref_acc[t]   = 0;
      ref_off[t]   = 17'(coef(mode, t) * ref_step);
      ref_prev[t]  = 0;
      ref_score[t] = 0;
      ref_true[t]  = 0;
    end
    exp_peak.delete();
    exp_res.delete();
    exp_fll.delete();
  endtask

  // one symbol of every trellis, then scores and results
  task automatic ref_symbol(input int tag);
    bit count;
    bit last;
    if (ref_mode == MODE_OFF || ref_full) return;
    count = (ref_mode != MODE_VERIFY) && ref_count >= GUARD;
    last  = (ref_mode != MODE_VERIFY) && ref_count == ref_last;
    for (int t = 0; t < ref_slots; t++) begin
      int        h;
      int        k;
      bit [3:0]  m;
      int        bm   [16][4];
      bit [20:0] nm   [16];
      bit [3:0]  np   [16];
      bit [20:0] best;
      bit [20:0] level[16];
      bit [20:0] grow;
      h = slot_hyp(t);
      k = k_of(ref_pair, (~(tag ^ h)) & 1);
      m = 4'(ref_acc[t][16:13] + ref_acc[t][12]);
      for (int s = 0; s < 16; s++) begin
        bit [3:0] u;
        u = ref_ph[t][s] + m;
        for (int su = 0; su < 4; su++) begin
          int e;
          int v;
          e = 16 * u[1:0] + 4 * (s % 4) + su;
          v = u[2] ? bank_im[h][e] : bank_re[h][e];
          bm[s][su] = u[3] ? -v : v;
        end
      end
      for (int d = 0; d < 16; d++) begin
        bit [20:0] c [4];
        int        p [4];
        bit [20:0] w01;
        bit [20:0] w23;
        int        a01;
        int        a23;
        int        a;
        for (int aa = 0; aa < 4; aa++) begin
          p[aa] = (((d / 4) - (k % 4) * aa) & 3) * 4 + aa;
          c[aa] = ref_pm[t][p[aa]] + 21'(bm[p[aa]][d%4]);
        end
        a01 = ahead(c[1], c[0]) ? 1 : 0;
        a23 = ahead(c[3], c[2]) ? 3 : 2;
        a   = ahead(c[a23], c[a01]) ? a23 : a01;
        nm[d] = c[a];
        np[d] = 4'(ref_ph[t][p[a]] + k * a);
      end
      for (int s = 0; s < 16; s++) begin
        ref_pm[t][s] = nm[s];
        ref_ph[t][s] = np[s];
        level[s] = nm[s];
      end
      for (int width = 8; width >= 1; width /= 2) begin
        for (int j = 0; j < width; j++) begin
          level[j] = ahead(level[2*j+1], level[2*j]) ? level[2*j+1] : level[2*j];
        end
      end
      best = level[0];
      grow = best - ref_prev[t];
      ref_prev[t] = best;
      ref_g[t] = int'($signed(grow));
      if (ref_g[t] < -131072 || ref_g[t] > 131071) note_error("reference growth out of range");
      ref_true[t] += ref_g[t];
      if (ref_true[t] >= 64'sd2097152) ref_wrapped = 1;
      if (count) ref_score[t] += ref_g[t];
      ref_acc[t] = ref_acc[t] + ref_off[t];
    end
    if (ref_mode == MODE_VERIFY) begin
      exp_peak.push_back(2 * ref_g[1] - ref_g[0] - ref_g[2]);
      exp_res.push_back(ref_g[1] - ref_g[3]);
      exp_fll.push_back(ref_g[2] - ref_g[0]);
    end
    if (last) begin
      result_t r;
      longint  top;
      longint  sum;
      int      best_t;
      top    = ref_score[0];
      best_t = 0;
      sum    = 0;
      for (int t = 0; t < ref_slots; t++) begin
        if (ref_score[t] > top) begin
          top    = ref_score[t];
          best_t = t;
        end
        sum += ref_score[t];
      end
      r.contrast = top - (sum >>> 4);
      if (ref_mode == MODE_COARSE) begin
        r.index = best_t % 8;
        r.hyp   = best_t / 8;
      end else begin
        r.index = best_t;
        r.hyp   = ref_hyp;
      end
      exp_done.push_back(r);
      ref_full = 1;
    end
    ref_count++;
  endtask

  // ==========================================================================
  // Monitors
  // ==========================================================================
  result_t got_done[$];
  int      inc_count;
  longint  peak_sum;
  longint  res_sum;

  always @(posedge clk) begin
    if (rst_n && srch_done) begin
      result_t r;
      r.index    = srch_index;
      r.hyp      = srch_hyp;
      r.contrast = longint'($signed(srch_contrast));
      got_done.push_back(r);
    end
    if (rst_n && srch_inc_valid) begin
      if (exp_peak.size() == 0) begin
        note_error("verify increment with none expected");
      end else begin
        int p;
        int r;
        p = exp_peak.pop_front();
        r = exp_res.pop_front();
        if (int'($signed(srch_fll_inc)) != exp_fll.pop_front()) note_error("frequency increment");
        if (int'($signed(srch_peak_inc)) != p || int'($signed(srch_res_inc)) != r)
          note_error($sformatf(
              "verify increments %0d %0d, expected %0d %0d",
              $signed(srch_peak_inc),
              $signed(srch_res_inc),
              p,
              r
          ));
        inc_count++;
        peak_sum += p;
        res_sum += r;
      end
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  int tag = 0;

  task automatic start(input logic [1:0] mode, input int hyp);
    @(negedge clk);
    sync_srch_mode  = mode;
    sync_hyp_sel    = hyp[0];
    sync_srch_start = 1'b1;
    ref_start(mode, hyp, reg_index_pair);
    @(negedge clk);
    sync_srch_start = 1'b0;
  endtask

  // one symbol, then the rest of its interval
  task automatic send(input int interval);
    source_next();
    @(negedge clk);
    show_re = bank_re;
    show_im = bank_im;
    ssp_rot_valid  = 1'b1;
    ssp_rot_sym_id = 8'(tag);
    ref_symbol(tag);
    @(negedge clk);
    ssp_rot_valid = 1'b0;
    @(negedge clk);
    scramble();
    repeat (interval - 3) @(negedge clk);
    tag = (tag + 1) % 256;
    src_tag = tag;
  endtask

  // symbols every 16 clocks, one interval of 15 at symbol short_at
  task automatic send_many(input int count, input int short_at);
    for (int n = 0; n < count; n++) send(n == short_at ? 15 : 16);
  endtask

  task automatic drain();
    repeat (40) @(negedge clk);
  endtask

  task automatic check_done(input string what, input int want_index, input int want_hyp);
    if (got_done.size() != 1 || exp_done.size() != 1) begin
      note_error($sformatf("%s: %0d results, %0d expected", what, got_done.size(), exp_done.size()));
    end else begin
      result_t g;
      result_t e;
      g = got_done.pop_front();
      e = exp_done.pop_front();
      if (g.index != e.index || g.hyp != e.hyp || g.contrast != e.contrast)
        note_error($sformatf(
            "%s: got %0d/%0d/%0d, reference %0d/%0d/%0d",
            what,
            g.index,
            g.hyp,
            g.contrast,
            e.index,
            e.hyp,
            e.contrast
        ));
      if (want_index >= 0 && (e.index != want_index || e.hyp != want_hyp))
        note_error($sformatf(
            "%s: offset %0d hypothesis %0d won, sent %0d %0d", what, e.index, e.hyp, want_index,
            want_hyp));
    end
    got_done.delete();
    exp_done.delete();
  endtask

  // ==========================================================================
  // Cases
  // ==========================================================================
  task automatic run_coarse(input int pair, input real sigma, input int short_at);
    int  j;
    int  h;
    real nu;
    reg_index_pair = 2'(pair);
    j  = rnd() % 8;
    h  = rnd() % 2;
    nu = real'((2 * j - 7) * COARSE_STEP) / 131072.0 + 0.0004 * (uniform() - 0.5);
    source_init(pair, h, nu, sigma);
    start(MODE_COARSE, 0);
    send_many(GUARD + reg_search_dwell, short_at);
    drain();
    check_done($sformatf("coarse pair %0d", pair), j, h);
  endtask

  task automatic run_fine(input int pair, input real sigma);
    int  i;
    int  h;
    real nu;
    reg_index_pair = 2'(pair);
    i  = rnd() % 15;
    h  = rnd() % 2;
    nu = real'((i - 7) * FINE_STEP) / 65536.0;
    source_init(pair, h, nu, sigma);
    start(MODE_FINE, h);
    send_many(GUARD + reg_fine_dwell, 5);
    drain();
    check_done($sformatf("fine pair %0d", pair), i, h);
  endtask

  task automatic run_verify(input int pair, input real sigma, input int sel, input int symbols);
    int h;
    reg_index_pair = 2'(pair);
    h = rnd() % 2;
    source_init(pair, h, 0.0001 * (uniform() - 0.5), sigma);
    inc_count = 0;
    peak_sum  = 0;
    res_sum   = 0;
    start(MODE_VERIFY, sel ? h : 1 - h);
    send_many(symbols, 9);
    drain();
    if (inc_count != symbols) note_error($sformatf("%0d increments for %0d symbols", inc_count, symbols));
    if (exp_peak.size() != 0) note_error("verify increments missing");
    if (sel && peak_sum <= 0) note_error($sformatf("peak sum %0d not positive", peak_sum));
    if (sel && res_sum <= 0) note_error($sformatf("resolver sum %0d on the right hypothesis", res_sum));
    if (!sel && res_sum >= 0) note_error($sformatf("resolver sum %0d on the wrong hypothesis", res_sum));
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    scramble();
    src_tag  = 0;
    src_zero = 0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    // coarse grid at the full dwell, then shorter dwells
    for (int pair = 0; pair < 3; pair++) begin
      reg_search_dwell = (pair == 0) ? 16'd384 : 16'd128;
      run_coarse(pair, 0.0, 100);
      finish_case($sformatf("coarse noise-free pair %0d", pair));
      run_coarse(pair, 0.35, 40);
      finish_case($sformatf("coarse noisy pair %0d", pair));
    end

    reg_fine_dwell = 16'd256;
    for (int pair = 0; pair < 3; pair++) begin
      run_fine(pair, 0.0);
      finish_case($sformatf("fine noise-free pair %0d", pair));
      run_fine(pair, 0.25);
      finish_case($sformatf("fine noisy pair %0d", pair));
    end

    for (int pair = 0; pair < 3; pair++) begin
      run_verify(pair, 0.0, 1, 96);
      finish_case($sformatf("verify noise-free pair %0d", pair));
      run_verify(pair, 0.35, 1, 128);
      finish_case($sformatf("verify noisy pair %0d", pair));
      run_verify(pair, 0.35, 0, 128);
      finish_case($sformatf("verify wrong hypothesis pair %0d", pair));
    end

    // wrap of the modulo metrics
    if (!ref_wrapped) note_error("no path metric passed 2^21");
    if (dut.u_acs.u_acs_chk.max_spread == 0) note_error("spread never measured");
    $display("  largest metric spread %0d of %0d", dut.u_acs.u_acs_chk.max_spread,
             dut.u_acs.u_acs_chk.SPREAD);
    finish_case("metric wrap within the spread bound");

    // restart in mid-dwell, the second dwell alone reports
    reg_search_dwell = 16'd64;
    reg_index_pair   = 2'd1;
    source_init(1, 1, real'(-3 * COARSE_STEP) / 131072.0, 0.2);
    start(MODE_COARSE, 0);
    send_many(40, -1);
    start(MODE_COARSE, 0);
    send_many(GUARD + 64, 20);
    drain();
    check_done("restart", 2, 1);
    finish_case("restart in mid-dwell");

    // a dwell start between symbols of a verify run
    source_init(2, 0, 0.0, 0.2);
    start(MODE_VERIFY, 0);
    send_many(20, -1);
    reg_fine_dwell = 16'd96;
    start(MODE_FINE, 0);
    send_many(GUARD + 96, 10);
    drain();
    check_done("verify to fine", 7, 0);
    finish_case("dwell start after verify");

    // reset in mid-dwell
    source_init(0, 0, real'(5 * COARSE_STEP) / 131072.0, 0.2);
    reg_index_pair = 2'd0;
    start(MODE_COARSE, 0);
    send_many(30, -1);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    if (srch_done || srch_inc_valid || srch_rot_bank) note_error("outputs active in reset");
    rst_n = 1'b1;
    got_done.delete();
    exp_done.delete();
    repeat (3) @(negedge clk);
    start(MODE_COARSE, 0);
    send_many(GUARD + 64, 3);
    drain();
    check_done("after reset", 6, 0);
    finish_case("reset in mid-dwell");

    // equal scores everywhere
    source_init(0, 0, 0.0, 0.0);
    src_zero = 1;
    start(MODE_COARSE, 0);
    send_many(GUARD + 64, -1);
    drain();
    check_done("coarse ties", 0, 0);
    start(MODE_FINE, 1);
    send_many(GUARD + 96, -1);
    drain();
    check_done("fine ties", 0, 1);
    src_zero = 0;
    finish_case("ties keep the lower index");

    // a dwell of zero acts as one
    reg_index_pair   = 2'd1;
    reg_search_dwell = 16'd0;
    source_init(1, 0, real'(3 * COARSE_STEP) / 131072.0, 0.0);
    start(MODE_COARSE, 0);
    send_many(GUARD + 1, -1);
    drain();
    check_done("zero dwell", -1, 0);
    reg_search_dwell = 16'd64;
    finish_case("zero dwell acts as one");

    // no result after the dwell and none in the off mode
    start(MODE_OFF, 0);
    send_many(20, -1);
    drain();
    if (got_done.size() != 0 || srch_inc_valid) note_error("output in the off mode");
    finish_case("off mode");

    if (dut.u_acs.u_acs_chk.error_count != 0 || dut.u_ctl_chk.error_count != 0) begin
      failed++;
      $display("FAIL bound checkers (%0d, %0d)", dut.u_acs.u_acs_chk.error_count,
               dut.u_ctl_chk.error_count);
    end else begin
      passed++;
      $display("PASS bound checkers");
    end

    $display("cycles: %0d", watchdog_cycles);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_srch failed");
    $finish;
  end

endmodule
