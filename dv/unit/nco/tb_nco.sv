// ============================================================================
// tb_nco.sv : pcpm_nco unit testbench
// ============================================================================

module tb_nco;

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam real PI = 3.14159265358979323846;
  localparam int SAMPLE_GAP = 5;
  localparam int LATENCY = 6;
  localparam int AMP = 6400;
  localparam int LOOP_DELAY = 6;
  localparam longint FREQ_MAX = 64'sd2147483647;
  localparam longint FREQ_MIN = -64'sd2147483648;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // Cycle watchdog, well above the clocks of every case together
  localparam longint WATCHDOG_CYCLES = 64'd1_000_000;
  longint watchdog_cycles = 0;

  always @(posedge clk) begin
    watchdog_cycles <= watchdog_cycles + 1;
    if (watchdog_cycles >= WATCHDOG_CYCLES)
      $fatal(1, "tb_nco: cycle watchdog at %0d cycles", watchdog_cycles);
  end

  logic [ 1:0] reg_index_pair = 2'd0;
  logic [ 4:0] reg_pll_kp_acq = 5'd4;
  logic [ 4:0] reg_pll_ki_acq = 5'd12;
  logic [ 4:0] reg_pll_kp_trk = 5'd6;
  logic [ 4:0] reg_pll_ki_trk = 5'd16;
  logic [ 2:0] reg_tent_depth = 3'd2;
  logic        reg_commit_acq = 1'b0;
  logic        sync_pll_en = 1'b0;
  logic        sync_gear = 1'b0;
  logic        sync_freq_hold = 1'b0;
  logic        sync_loop_clear = 1'b0;
  logic        sync_freq_load = 1'b0;
  logic [31:0] sync_freq_word = '0;
  logic [ 4:0] reg_fll_shift = 5'd8;
  logic        reg_fll_enable = 1'b1;
  logic        sync_fll_en = 1'b0;
  logic [ 8:0] sync_scale_mant = 9'd256;
  logic [ 1:0] sync_scale_exp = 2'd0;
  logic        srch_inc_valid = 1'b0;
  logic [19:0] srch_fll_inc = '0;
  logic        rsmp_valid = 1'b0;
  logic [15:0] rsmp_i = '0;
  logic [15:0] rsmp_q = '0;
  logic [ 1:0] rsmp_sym_phase = '0;
  logic        rsmp_parity = 1'b0;
  logic        dec_valid = 1'b0;
  logic [17:0] dec_re = '0;
  logic [17:0] dec_im = '0;
  logic        loop_valid = 1'b0;
  logic [17:0] loop_re = '0;
  logic [17:0] loop_im = '0;
  bit          pll_closed = 1'b0;
  wire         ssp_dec_valid = pll_closed ? loop_valid : dec_valid;
  wire  [17:0] ssp_yon_re = pll_closed ? loop_re : dec_re;
  wire  [17:0] ssp_yon_im = pll_closed ? loop_im : dec_im;
  wire         nco_valid;
  wire  [15:0] nco_i;
  wire  [15:0] nco_q;
  wire  [ 1:0] nco_sym_phase;
  wire         nco_parity;
  wire  [31:0] nco_freq;

  pcpm_nco dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_index_pair (reg_index_pair),
      .reg_pll_kp_acq (reg_pll_kp_acq),
      .reg_pll_ki_acq (reg_pll_ki_acq),
      .reg_pll_kp_trk (reg_pll_kp_trk),
      .reg_pll_ki_trk (reg_pll_ki_trk),
      .reg_tent_depth (reg_tent_depth),
      .reg_commit_acq (reg_commit_acq),
      .sync_pll_en    (sync_pll_en),
      .sync_gear      (sync_gear),
      .sync_freq_hold (sync_freq_hold),
      .sync_loop_clear(sync_loop_clear),
      .sync_freq_load (sync_freq_load),
      .sync_freq_word (sync_freq_word),
      .reg_fll_shift  (reg_fll_shift),
      .reg_fll_enable (reg_fll_enable),
      .sync_fll_en    (sync_fll_en),
      .sync_scale_mant(sync_scale_mant),
      .sync_scale_exp (sync_scale_exp),
      .srch_inc_valid (srch_inc_valid),
      .srch_fll_inc   (srch_fll_inc),
      .rsmp_valid     (rsmp_valid),
      .rsmp_i         (rsmp_i),
      .rsmp_q         (rsmp_q),
      .rsmp_sym_phase (rsmp_sym_phase),
      .rsmp_parity    (rsmp_parity),
      .rsmp_blank     (1'b0),
      .ssp_dec_valid  (ssp_dec_valid),
      .ssp_yon_re     (ssp_yon_re),
      .ssp_yon_im     (ssp_yon_im),
      .nco_valid      (nco_valid),
      .nco_i          (nco_i),
      .nco_q          (nco_q),
      .nco_sym_phase  (nco_sym_phase),
      .nco_parity     (nco_parity),
      .nco_blank      (),
      .nco_freq       (nco_freq)
  );

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================
  int passed = 0;
  int failed = 0;
  int case_errors = 0;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  function automatic void note_error(string what);
    case_errors++;
    if (case_errors <= 5) $display("  error: %s", what);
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

  function automatic real fabs(real a);
    return (a < 0.0) ? -a : a;
  endfunction

  // Deterministic generator, same in every simulator
  logic [31:0] rng_state = seeded_state(32'h1234_5678);
  // Stimulus seed from +SEED, as the top-level testbench takes it
  function automatic int unsigned seeded_state(int unsigned base);
    int unsigned seed = 1;
    int unsigned mixed;
    void'($value$plusargs("SEED=%d", seed));
    mixed = base ^ ((seed - 1) * 32'h9E37_79B9);
    return (mixed == 0) ? base : mixed;
  endfunction

  function automatic logic [31:0] rng();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  // ==========================================================================
  // Reference model
  // ==========================================================================
  function automatic int ramp_of(logic [1:0] pair);
    case (pair)
      2'd1: return -33;
      2'd2: return -57;
      default: return -27;
    endcase
  endfunction

  function automatic int quarter_sine(int k);
    return int'(32767.0 * $sin((k + 0.5) * 2.0 * PI / 256.0));
  endfunction

  function automatic void model_sincos(logic [7:0] p, output int c, output int s);
    int q = p[7:6];
    int k = p[5:0];
    int fwd = quarter_sine(k);
    int rev = quarter_sine(63 - k);
    case (q)
      0: begin
        c = rev;
        s = fwd;
      end
      1: begin
        c = -fwd;
        s = rev;
      end
      2: begin
        c = -rev;
        s = -fwd;
      end
      default: begin
        c = fwd;
        s = -rev;
      end
    endcase
  endfunction

  function automatic int round_sat16(longint v);
    longint r = (v + 16384) >>> 15;
    if (r > 32767) return 32767;
    if (r < -32768) return -32768;
    return int'(r);
  endfunction

  function automatic void model_derotate(int xi, int xq, logic [31:0] theta, output int yi,
                                         output int yq);
    int c, s;
    model_sincos(theta[31:24], c, s);
    yi = round_sat16(longint'(xi) * c + longint'(xq) * s);
    yq = round_sat16(longint'(xq) * c - longint'(xi) * s);
  endfunction

  // ==========================================================================
  // Sample driver
  // ==========================================================================
  typedef struct {
    int         xi;
    int         xq;
    int         yi;
    int         yq;
    logic [1:0] phase;
    logic       parity;
    longint     at;
    bit         exact;
    real        ideal_i;
    real        ideal_q;
  } sample_t;

  sample_t        expect_q            [$];
  logic    [31:0] model_acc = '0;
  logic    [31:0] model_ofs = '0;
  bit             model_exact = 1'b0;
  logic    [ 1:0] drive_phase = '0;
  logic           drive_parity = 1'b0;

  task automatic send_sample(int xi, int xq);
    sample_t e;
    @(negedge clk);
    rsmp_valid     = 1'b1;
    rsmp_i         = xi[15:0];
    rsmp_q         = xq[15:0];
    rsmp_sym_phase = drive_phase;
    rsmp_parity    = drive_parity;
    e.xi           = xi;
    e.xq           = xq;
    e.phase        = drive_phase;
    e.parity       = drive_parity;
    e.at           = cycle;
    e.exact        = model_exact;
    if (model_exact) begin
      real a = 2.0 * PI * $itor(model_acc + model_ofs) / 4294967296.0;
      e.ideal_i = xi * $cos(a) + xq * $sin(a);
      e.ideal_q = xq * $cos(a) - xi * $sin(a);
      model_derotate(xi, xq, model_acc + model_ofs, e.yi, e.yq);
      model_acc = model_acc + dut_step_model();
    end
    expect_q.push_back(e);
    @(negedge clk);
    rsmp_valid = 1'b0;
    if (drive_phase == 2'd3) drive_parity = ~drive_parity;
    drive_phase = drive_phase + 2'd1;
    repeat (SAMPLE_GAP - 2) @(negedge clk);
  endtask

  function automatic logic [31:0] dut_step_model();
    return 32'(ramp_of(reg_index_pair) * 16777216);
  endfunction

  // Output monitor
  int  out_count = 0;
  real worst_ideal = 0.0;
  always @(posedge clk) begin
    if (rst_n && nco_valid) begin
      sample_t e;
      if (expect_q.size() == 0) begin
        note_error("output without input");
      end else begin
        e = expect_q.pop_front();
        out_count++;
        if (cycle - e.at != LATENCY) note_error($sformatf("latency %0d", cycle - e.at));
        if (nco_sym_phase != e.phase || nco_parity != e.parity) note_error("tags changed");
        if (e.exact && ($signed(nco_i) != e.yi || $signed(nco_q) != e.yq)) begin
          note_error($sformatf(
                     "sample %0d: got (%0d,%0d) expected (%0d,%0d)",
                     out_count,
                     $signed(
                         nco_i
                     ),
                     $signed(
                         nco_q
                     ),
                     e.yi,
                     e.yq
                     ));
        end
        if (e.exact && fabs(e.ideal_i) < 32000.0 && fabs(e.ideal_q) < 32000.0) begin
          if (fabs($signed(nco_i) - e.ideal_i) > worst_ideal) begin
            worst_ideal = fabs($signed(nco_i) - e.ideal_i);
          end
          if (fabs($signed(nco_q) - e.ideal_q) > worst_ideal) begin
            worst_ideal = fabs($signed(nco_q) - e.ideal_q);
          end
        end
      end
    end
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================
  task automatic clear_loops();
    @(negedge clk);
    sync_loop_clear = 1'b1;
    @(negedge clk);
    sync_loop_clear = 1'b0;
    model_acc = '0;
    model_ofs = '0;
    drive_phase = '0;
    repeat (4) @(negedge clk);
  endtask

  task automatic drain();
    repeat (LATENCY + 4) @(negedge clk);
    if (expect_q.size() != 0) note_error("samples lost in the pipeline");
    expect_q.delete();
  endtask

  // Tone at f cycles per sample, continuing from tone_phase
  real tone_phase = 0.0;
  task automatic send_tone(int n, real f, int amp);
    for (int k = 0; k < n; k++) begin
      send_sample(int'(amp * $cos(2.0 * PI * tone_phase)), int'(amp * $sin(2.0 * PI * tone_phase)));
      tone_phase = tone_phase + f;
      if (tone_phase > 1.0) tone_phase -= 1.0;
      if (tone_phase < 0.0) tone_phase += 1.0;
    end
  endtask

  // CPM-like signal: rectangular frequency pulse, h = 9/32, quaternary data
  task automatic send_cpm(int n_sym, real f);
    for (int k = 0; k < n_sym; k++) begin
      int a = 2 * int'(rng() % 4) - 3;
      for (int j = 0; j < 4; j++) begin
        send_sample(int'(AMP * $cos(2.0 * PI * tone_phase)), int'(AMP * $sin(2.0 * PI * tone_phase
                    )));
        tone_phase = tone_phase + f + (9.0 / 32.0) * a / 8.0;
        tone_phase = tone_phase - $floor(tone_phase);
      end
    end
  endtask

  function automatic real freq_of_reg();
    return $itor($signed(nco_freq)) / 4294967296.0;
  endfunction

  // ==========================================================================
  // PLL harness
  // ==========================================================================
  // Forms Y_on of each symbol from the derotated samples with the known ramp
  // removed, scaled so that |Y_on| is near 2^15, and returns it to the DUT
  // LOOP_DELAY symbols later.
  real y_re_acc = 0.0;
  real y_im_acc = 0.0;
  int pll_sample = 0;
  int y_re_q[$];
  int y_im_q[$];
  real last_y_phase = 0.0;

  always @(posedge clk) begin
    loop_valid <= 1'b0;
    if (rst_n && nco_valid && pll_closed) begin
      automatic real ramp = 2.0 * PI * ramp_of(reg_index_pair) / 256.0 * pll_sample;
      automatic real ui = $signed(nco_i) * $cos(ramp) - $signed(nco_q) * $sin(ramp);
      automatic real uq = $signed(nco_i) * $sin(ramp) + $signed(nco_q) * $cos(ramp);
      pll_sample++;
      y_re_acc += ui;
      y_im_acc += uq;
      if (nco_sym_phase == 2'd3) begin
        y_re_q.push_back(int'(y_re_acc * 32768.0 / (4.0 * AMP)));
        y_im_q.push_back(int'(y_im_acc * 32768.0 / (4.0 * AMP)));
        last_y_phase = $atan2(y_im_acc, y_re_acc);
        y_re_acc = 0.0;
        y_im_acc = 0.0;
        if (y_re_q.size() > LOOP_DELAY) begin
          automatic int yr = y_re_q.pop_front();
          automatic int yi = y_im_q.pop_front();
          loop_re    <= 18'(yr);
          loop_im    <= 18'(yi);
          loop_valid <= 1'b1;
        end
      end
    end
  end

  task automatic send_dec(int re, int im);
    @(negedge clk);
    dec_re    = 18'(re);
    dec_im    = 18'(im);
    dec_valid = 1'b1;
    @(negedge clk);
    dec_valid = 1'b0;
    repeat (18) @(negedge clk);
  endtask

  // Shifts of update u in TRACK, one step toward the tracking value every
  // 64 updates, the first taken with update 0. kp moves by one, and ki by
  // one on the first two steps and by two after.
  function automatic int gear_kp(int acq, int trk, int u);
    int steps = (u + 63) / 64;
    if (trk > acq) return (acq + steps > trk) ? trk : acq + steps;
    return (acq - steps < trk) ? trk : acq - steps;
  endfunction

  function automatic int gear_ki(int acq, int trk, int u);
    int ki = acq;
    for (int n = 0; n < (u + 63) / 64; n++) begin
      int stride = (n < 2) ? 1 : 2;
      if (ki < trk) ki = (ki + stride > trk) ? trk : ki + stride;
      else if (ki > trk) ki = (ki - stride < trk) ? trk : ki - stride;
    end
    return ki;
  endfunction

  // Bit-accurate loop filter step
  function automatic int pll_error(int re, int im);
    if (re < 0) return (im < 0) ? -32767 : 32767;
    if (im > 32767) return 32767;
    if (im < -32767) return -32767;
    return im;
  endfunction

  // ==========================================================================
  // Cases
  // ==========================================================================
  // Error bound against an ideal rotation: |x| sin(pi/256) plus one LSB
  function automatic real ideal_bound(real mag);
    return mag * $sin(PI / 256.0) + 1.0;
  endfunction

  task automatic case_derotate_tone();
    clear_loops();
    model_exact = 1'b1;
    worst_ideal = 0.0;
    tone_phase  = 0.1;
    send_tone(1500, 0.0123, AMP);
    drain();
    model_exact = 1'b0;
    $display("  worst error against ideal rotation %0.2f LSB", worst_ideal);
    if (worst_ideal > ideal_bound(AMP)) note_error("ideal error above the bound");
    finish_case("derotate_tone");
  endtask

  task automatic case_derotate_random();
    clear_loops();
    model_exact = 1'b1;
    worst_ideal = 0.0;
    for (int k = 0; k < 1500; k++) begin
      int xi = $signed(rng()) >>> 16;
      int xq = $signed(rng()) >>> 16;
      if (k < 8) begin
        xi = (k[0]) ? -32768 : 32767;
        xq = (k[1]) ? -32768 : 32767;
      end
      send_sample(xi, xq);
    end
    drain();
    model_exact = 1'b0;
    $display("  worst error against ideal rotation %0.2f LSB", worst_ideal);
    if (worst_ideal > ideal_bound(46341.0)) note_error("ideal error above the bound");
    finish_case("derotate_random");
  endtask

  task automatic case_ramp(logic [1:0] pair);
    reg_index_pair = pair;
    repeat (4) @(negedge clk);
    clear_loops();
    model_exact = 1'b1;
    for (int k = 0; k < 64; k++) send_sample(AMP, 0);
    drain();
    model_exact = 1'b0;
    finish_case($sformatf("tilt_ramp_pair%0d", pair));
    reg_index_pair = 2'd0;
    repeat (4) @(negedge clk);
  endtask

  task automatic load_word(logic [31:0] word);
    @(negedge clk);
    sync_freq_word = word;
    sync_freq_load = 1'b1;
    @(negedge clk);
    sync_freq_load = 1'b0;
  endtask

  // A loaded word sets the frequency at once and removes a matching tone
  task automatic case_freq_load(string name, real f);
    real got = 0.0;
    logic [31:0] word;
    clear_loops();
    word = 32'($rtoi(f * 4294967296.0));
    load_word(word);
    if (nco_freq != word) note_error($sformatf("freq %h after a load of %h", nco_freq, word));
    tone_phase = 0.3;
    send_tone(400, f, AMP);
    got = freq_of_reg();
    if (fabs(got - f) > 0.000001) note_error("loaded frequency not kept");
    load_word(32'h0);
    if (nco_freq != 0) note_error("second load ignored");
    drain();
    finish_case(name);
  endtask

  // A load wins over a PLL increment in the same clock
  task automatic case_load_over_pll();
    clear_loops();
    sync_pll_en = 1'b1;
    @(negedge clk);
    dec_re    = 18'(20000);
    dec_im    = 18'(4000);
    dec_valid = 1'b1;
    @(negedge clk);
    dec_valid = 1'b0;
    repeat (2) @(negedge clk);
    sync_freq_word = 32'h0123_4567;
    sync_freq_load = 1'b1;
    @(negedge clk);
    sync_freq_load = 1'b0;
    repeat (4) @(negedge clk);
    if (nco_freq != 32'h0123_4567) note_error($sformatf("freq %h after a load and an increment", nco_freq));
    sync_pll_en = 1'b0;
    drain();
    finish_case("load_over_pll");
  endtask

  task automatic case_pll_filter();
    longint f_model = 0;
    logic [31:0] ofs_model = '0;
    int re_list[8] = '{20000, 20000, 20000, -100, 20000, 20000, 20000, 20000};
    int im_list[8] = '{1000, -2500, 131071, 500, -131072, -3, 0, 32767};
    clear_loops();
    sync_pll_en = 1'b1;
    for (int g = 0; g < 2; g++) begin
      sync_gear = g[0];
      for (int n = 0; n < 8; n++) begin
        int e = pll_error(re_list[n], im_list[n]);
        int kp = g ? gear_kp(reg_pll_kp_acq, reg_pll_kp_trk, n) : reg_pll_kp_acq;
        int ki = g ? gear_ki(reg_pll_ki_acq, reg_pll_ki_trk, n) : reg_pll_ki_acq;
        longint wide = longint'(e) <<< 14;
        send_dec(re_list[n], im_list[n]);
        f_model += wide >>> ki;
        ofs_model = ofs_model + 32'(wide >>> kp);
        if ($signed(nco_freq) != f_model) begin
          note_error($sformatf("freq %0d expected %0d", $signed(nco_freq), f_model));
        end
        if (dut.nco_phase_ofs != ofs_model) note_error("phase offset mismatch");
      end
    end
    sync_pll_en = 1'b0;
    sync_gear   = 1'b0;
    finish_case("pll_filter_exact");
  endtask

  // In TRACK the shifts step from the acquisition values to the tracking
  // values every 64 updates, with the integrator kept. The proportional
  // shift here steps down and the integral shift up by one, one, two and a
  // last step of one.
  task automatic case_pll_gear_steps();
    longint f_model = 0;
    logic [31:0] ofs_model = '0;
    reg_pll_kp_acq = 5'd9;
    reg_pll_ki_acq = 5'd11;
    reg_pll_kp_trk = 5'd7;
    reg_pll_ki_trk = 5'd16;
    clear_loops();
    sync_pll_en = 1'b1;
    sync_gear   = 1'b1;
    for (int n = 0; n < 64 * 6; n++) begin
      int im = (n % 3 == 1) ? -7000 : 9000;
      int kp = gear_kp(9, 7, n);
      int ki = gear_ki(11, 16, n);
      longint wide = longint'(pll_error(20000, im)) <<< 14;
      send_dec(20000, im);
      f_model += wide >>> ki;
      ofs_model = ofs_model + 32'(wide >>> kp);
      if ($signed(nco_freq) != f_model || dut.nco_phase_ofs != ofs_model) begin
        note_error($sformatf("gear update %0d: freq %0d expected %0d", n, $signed(nco_freq), f_model));
        break;
      end
    end

    // Leaving TRACK returns to the acquisition shifts at once
    sync_gear = 1'b0;
    begin
      longint wide = longint'(pll_error(20000, 9000)) <<< 14;
      send_dec(20000, 9000);
      f_model += wide >>> 11;
      if ($signed(nco_freq) != f_model) note_error("acquisition shift not restored");
    end
    sync_pll_en    = 1'b0;
    reg_pll_kp_acq = 5'd4;
    reg_pll_ki_acq = 5'd12;
    reg_pll_kp_trk = 5'd6;
    reg_pll_ki_trk = 5'd16;
    finish_case("pll_gear_steps");
  endtask

  // At tentative depth 3 and 4 the acquisition shifts are applied one and two
  // larger, held at 31, and the gear steps start from them with the first
  // update in TRACK. The tracking shifts never change.
  task automatic case_pll_depth();
    int acq_shifts[3][2] = '{'{2, 9}, '{30, 30}, '{31, 29}};
    longint f_model;
    logic [31:0] ofs_model;
    for (int set = 0; set < 3; set++) begin
      reg_pll_kp_acq = 5'(acq_shifts[set][0]);
      reg_pll_ki_acq = 5'(acq_shifts[set][1]);
      for (int depth = 1; depth <= 4; depth++) begin
        reg_tent_depth = 3'(depth);
        clear_loops();
        f_model   = 0;
        ofs_model = '0;
        sync_pll_en = 1'b1;
        for (int g = 0; g < 2; g++) begin
          int kp = reg_pll_kp_acq;
          int ki = reg_pll_ki_acq;
          if (depth >= 3) begin
            kp = (kp + 1 > 31) ? 31 : kp + 1;
            ki = (ki + 2 > 31) ? 31 : ki + 2;
          end
          sync_gear = g[0];
          for (int n = 0; n < 3; n++) begin
            int im = (n == 1) ? -30000 : 30000;
            longint wide = longint'(pll_error(20000, im)) <<< 14;
            int kp_used = g ? gear_kp(kp, reg_pll_kp_trk, n) : kp;
            int ki_used = g ? gear_ki(ki, reg_pll_ki_trk, n) : ki;
            send_dec(20000, im);
            f_model += wide >>> ki_used;
            ofs_model = ofs_model + 32'(wide >>> kp_used);
            if ($signed(nco_freq) != f_model || dut.nco_phase_ofs != ofs_model) begin
              note_error($sformatf("shifts %0d/%0d depth %0d gear %0d: freq %0d expected %0d",
                                   acq_shifts[set][0], acq_shifts[set][1], depth, g,
                                   $signed(nco_freq), f_model));
            end
          end
        end
        sync_pll_en = 1'b0;
        sync_gear   = 1'b0;
      end
    end
    reg_pll_kp_acq = 5'd4;
    reg_pll_ki_acq = 5'd12;
    reg_tent_depth = 3'd2;
    finish_case("pll_shifts_by_depth");
  endtask

  // FLL increments land two clocks after srch_inc_valid, scaled by the gain
  // shift, only with both enables high, add to a PLL increment of the same
  // clock and pass sync_freq_hold
  task automatic send_fll(int value);
    srch_fll_inc   = 20'(value);
    srch_inc_valid = 1'b1;
    @(negedge clk);
    srch_inc_valid = 1'b0;
    repeat (4) @(negedge clk);
  endtask

  task automatic case_fll_filter();
    longint f_model = 0;
    int values[6] = '{1000, -2500, 131071, -131072, -3, 77};
    int shifts[3] = '{0, 8, 14};
    clear_loops();
    foreach (shifts[k]) begin
      reg_fll_shift = 5'(shifts[k]);
      foreach (values[n]) begin
        sync_fll_en = n[0];
        sync_freq_hold = (n == 3);
        send_fll(values[n]);
        if (sync_fll_en) begin
          f_model += (longint'(values[n]) <<< 14) >>> shifts[k];
          if (f_model > 64'sh7FFF_FFFF) f_model = 64'sh7FFF_FFFF;
          if (f_model < -64'sh8000_0000) f_model = -64'sh8000_0000;
        end
        if ($signed(nco_freq) != f_model) begin
          note_error($sformatf("shift %0d value %0d: freq %0d expected %0d", shifts[k], values[n],
                               $signed(nco_freq), f_model));
        end
      end
    end
    sync_fll_en    = 1'b1;
    sync_freq_hold = 1'b0;
    reg_fll_enable = 1'b0;
    send_fll(5000);
    if ($signed(nco_freq) != f_model) note_error("FLL moved with NCO_FLL disabled");
    reg_fll_enable = 1'b1;

    // Both loops in one update clock
    sync_pll_en = 1'b1;
    @(negedge clk);
    dec_re         = 18'(20000);
    dec_im         = 18'(4000);
    dec_valid      = 1'b1;
    srch_fll_inc   = 20'(3000);
    @(negedge clk);
    dec_valid      = 1'b0;
    srch_inc_valid = 1'b1;
    @(negedge clk);
    srch_inc_valid = 1'b0;
    repeat (4) @(negedge clk);
    f_model += ((longint'(4000) <<< 14) >>> reg_pll_ki_acq) + ((longint'(3000) <<< 14) >>> reg_fll_shift);
    if ($signed(nco_freq) != f_model) note_error($sformatf("PLL and FLL together: freq %0d expected %0d",
                                                           $signed(nco_freq), f_model));
    sync_pll_en   = 1'b0;
    sync_fll_en   = 1'b0;
    reg_fll_shift = 5'd8;
    drain();
    finish_case("fll_filter_exact");
  endtask

  task automatic case_pll_step(string name, real f, real phase0);
    real got_f;
    clear_loops();
    pll_sample  = 0;
    tone_phase  = phase0;
    pll_closed  = 1'b1;
    sync_pll_en = 1'b1;
    send_tone(8 * 600, f, AMP);
    got_f = freq_of_reg();
    $display("  PLL step: residual phase %0.2f degrees, frequency %0.6f of %0.6f",
             last_y_phase * 180.0 / PI, got_f, f);
    if (fabs(last_y_phase) > 5.0 * PI / 180.0) note_error("phase not pulled in");
    if (fabs(got_f - f) > 0.00002) note_error("frequency not tracked");
    sync_pll_en = 1'b0;
    pll_closed  = 1'b0;
    drain();
    finish_case(name);
  endtask

  task automatic case_hold();
    logic [31:0] held;
    logic [31:0] ofs_before;
    clear_loops();
    load_word(32'($rtoi(0.003 * 4294967296.0)));
    tone_phase = 0.0;
    send_tone(400, 0.003, AMP);
    sync_freq_hold = 1'b1;
    repeat (4) @(negedge clk);
    held = nco_freq;
    send_tone(800, 0.003, AMP);
    if (nco_freq != held) note_error("frequency moved while held");
    sync_pll_en = 1'b1;
    ofs_before  = dut.nco_phase_ofs;
    send_dec(20000, 4000);
    if (nco_freq != held) note_error("PLL integral moved while held");
    if (dut.nco_phase_ofs == ofs_before) note_error("proportional path stopped while held");
    sync_pll_en    = 1'b0;
    sync_freq_hold = 1'b0;
    drain();
    finish_case("freq_hold");
  endtask

  task automatic case_clear(bit by_commit);
    clear_loops();
    load_word(32'($rtoi(0.003 * 4294967296.0)));
    sync_pll_en = 1'b1;
    send_tone(400, 0.003, AMP);
    send_dec(20000, 4000);
    if (nco_freq == 0) note_error("nothing to clear");
    drain();
    @(negedge clk);
    if (by_commit) reg_commit_acq = 1'b1;
    else sync_loop_clear = 1'b1;
    @(negedge clk);
    reg_commit_acq  = 1'b0;
    sync_loop_clear = 1'b0;
    sync_pll_en     = 1'b0;
    repeat (8) @(negedge clk);
    if (nco_freq != 0) note_error("frequency not cleared");
    model_acc   = '0;
    model_ofs   = '0;
    drive_phase = '0;
    model_exact = 1'b1;
    for (int k = 0; k < 16; k++) send_sample(AMP, -AMP / 2);
    drain();
    model_exact = 1'b0;
    finish_case(by_commit ? "clear_by_commit" : "clear_by_loop_clear");
  endtask

  task automatic case_saturation();
    int hits_max = 0;
    int hits_min = 0;
    longint prev = 0;
    clear_loops();
    reg_pll_ki_acq = 5'd0;
    sync_pll_en    = 1'b1;
    for (int k = 0; k < 400; k++) begin
      send_dec(20000, (k < 200) ? 32767 : -32767);
      if ($signed(nco_freq) == FREQ_MAX) hits_max++;
      if ($signed(nco_freq) == FREQ_MIN) hits_min++;
      if (prev > 64'sd1073741824 && $signed(nco_freq) < -64'sd1073741824) note_error("wrapped");
      if (prev < -64'sd1073741824 && $signed(nco_freq) > 64'sd1073741824) note_error("wrapped");
      prev = $signed(nco_freq);
    end
    $display("  symbols at the upper limit %0d, lower limit %0d", hits_max, hits_min);
    if (hits_max == 0 || hits_min == 0) note_error("integrator did not reach both limits");
    sync_pll_en    = 1'b0;
    reg_pll_ki_acq = 5'd12;
    drain();
    finish_case("freq_saturation");
  endtask

  // The first sample is presented in the first clock after reset
  task automatic case_reset_mid();
    sample_t e;
    load_word(32'($rtoi(0.003 * 4294967296.0)));
    send_tone(200, 0.003, AMP);
    @(negedge clk);
    rst_n = 1'b0;
    expect_q.delete();
    repeat (3) @(negedge clk);
    if (nco_valid || nco_freq != 0) note_error("outputs not reset");
    model_acc   = '0;
    model_ofs   = '0;
    model_exact = 1'b1;
    drive_phase = '0;
    @(negedge clk);
    rst_n          = 1'b1;
    rsmp_valid     = 1'b1;
    rsmp_i         = 16'(AMP);
    rsmp_q         = 16'(-AMP);
    rsmp_sym_phase = 2'd0;
    rsmp_parity    = drive_parity;
    e.xi           = AMP;
    e.xq           = -AMP;
    e.phase        = 2'd0;
    e.parity       = drive_parity;
    e.at           = cycle;
    e.exact        = 1'b1;
    e.ideal_i      = AMP;
    e.ideal_q      = -AMP;
    model_derotate(AMP, -AMP, 32'd0, e.yi, e.yq);
    model_acc = dut_step_model();
    expect_q.push_back(e);
    @(negedge clk);
    rsmp_valid  = 1'b0;
    drive_phase = 2'd1;
    send_sample(AMP, AMP);
    send_sample(-AMP, AMP);
    drain();
    model_exact = 1'b0;
    finish_case("reset_mid_run");
  endtask

  // Every register clears in reset and only samples move the pipeline, so
  // the outputs hold zero until the first sample
  task automatic case_reset_quiet();
    @(negedge clk);
    rst_n = 1'b0;
    expect_q.delete();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (40) begin
      @(negedge clk);
      if (nco_valid || nco_i != 0 || nco_q != 0 || nco_sym_phase != 0 || nco_parity)
        note_error("output moved after reset with no sample");
    end
    model_acc   = '0;
    model_ofs   = '0;
    drive_phase = '0;
    finish_case("reset_quiet");
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    case_derotate_tone();
    case_derotate_random();
    for (int p = 0; p < 4; p++) case_ramp(p[1:0]);
    case_freq_load("freq_load_plus_2pct", 0.005);
    case_freq_load("freq_load_minus_2pct", -0.005);
    case_load_over_pll();
    case_pll_filter();
    case_pll_depth();
    case_pll_gear_steps();
    case_fll_filter();
    case_pll_step("pll_phase_step", 0.0, 0.11);
    case_pll_step("pll_phase_and_frequency_step", 0.0002, -0.2);
    case_pll_step("pll_pull_in_1pct", 0.0025, 0.1);
    case_hold();
    case_clear(1'b0);
    case_clear(1'b1);
    case_saturation();
    case_reset_mid();
    case_reset_quiet();

    $display("cycles: %0d", watchdog_cycles);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_nco failed");
    $finish;
  end

endmodule
