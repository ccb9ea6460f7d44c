// ============================================================================
// tb_qm.sv : pcpm_qm unit testbench
// ============================================================================

`timescale 1ns / 1ps

module tb_qm;

  `include "pcpm_qm_tables.vh"

  localparam logic [2:0] ACQ_SEARCH = 3'd1;
  localparam logic [2:0] ACQ_TRACK = 3'd5;
  localparam logic [2:0] ACQ_LOST = 3'd6;
  localparam longint BITS_MAX = 48'hFFFF_FFFF_FFFF;
  localparam longint LOSS_MAX = 32'hFFFF_FFFF;

  // ==========================================================================
  // Clock and DUT
  // ==========================================================================
  logic        clk = 1'b0;
  logic        rst_n;
  logic        ssp_dec_valid = 1'b0;
  logic        ssp_dec_blank = 1'b0;
  logic [17:0] ssp_yon_re = '0;
  logic [17:0] ssp_yon_im = '0;
  logic [ 2:0] sync_state = ACQ_SEARCH;
  logic        reg_commit = 1'b0;
  logic [ 1:0] reg_index_pair = 2'd0;
  logic [ 4:0] reg_qm_window = 5'd12;
  logic        reg_qm_cfg_wr = 1'b0;
  logic        vit_sym_valid = 1'b0;
  logic [ 1:0] vit_sym = 2'd0;
  logic [ 7:0] reg_bit_map = 8'hE4;
  logic [ 4:0] reg_pn_len = 5'd15;
  logic        reg_pn_invert = 1'b0;
  logic        reg_pn_enable = 1'b0;
  logic [ 7:0] reg_pn_acq = 8'd32;
  logic [30:0] reg_pn_taps = 31'h6000;
  logic [15:0] reg_pn_window = 16'd1024;
  logic [15:0] reg_pn_threshold = 16'd64;
  logic        reg_pn_cfg_wr = 1'b0;
  logic        reg_pn_clear = 1'b0;
  logic        reg_pn_resync = 1'b0;
  logic        reg_pn_snapshot = 1'b0;
  logic [15:0] qm_ebn0;
  logic        qm_ebn0_valid;
  logic        qm_ev_ebn0;
  logic        qm_pn_sync;
  logic        qm_ev_pn_sync;
  logic        qm_ev_pn_loss;
  logic [31:0] qm_pn_bits_live;
  logic [47:0] qm_pn_bits_snap;
  logic [47:0] qm_pn_errs_snap;
  logic [31:0] qm_pn_loss_snap;

  always #1 clk = ~clk;

  pcpm_qm u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .ssp_dec_valid   (ssp_dec_valid),
      .ssp_dec_blank   (ssp_dec_blank),
      .ssp_yon_re      (ssp_yon_re),
      .ssp_yon_im      (ssp_yon_im),
      .sync_state      (sync_state),
      .reg_commit      (reg_commit),
      .reg_index_pair  (reg_index_pair),
      .reg_qm_window   (reg_qm_window),
      .reg_qm_cfg_wr   (reg_qm_cfg_wr),
      .vit_sym_valid   (vit_sym_valid),
      .vit_sym         (vit_sym),
      .reg_bit_map     (reg_bit_map),
      .reg_pn_len      (reg_pn_len),
      .reg_pn_invert   (reg_pn_invert),
      .reg_pn_enable   (reg_pn_enable),
      .reg_pn_acq      (reg_pn_acq),
      .reg_pn_taps     (reg_pn_taps),
      .reg_pn_window   (reg_pn_window),
      .reg_pn_threshold(reg_pn_threshold),
      .reg_pn_cfg_wr   (reg_pn_cfg_wr),
      .reg_pn_clear    (reg_pn_clear),
      .reg_pn_resync   (reg_pn_resync),
      .reg_pn_snapshot (reg_pn_snapshot),
      .qm_ebn0         (qm_ebn0),
      .qm_ebn0_valid   (qm_ebn0_valid),
      .qm_ev_ebn0      (qm_ev_ebn0),
      .qm_pn_sync      (qm_pn_sync),
      .qm_ev_pn_sync   (qm_ev_pn_sync),
      .qm_ev_pn_loss   (qm_ev_pn_loss),
      .qm_pn_bits_live (qm_pn_bits_live),
      .qm_pn_bits_snap (qm_pn_bits_snap),
      .qm_pn_errs_snap (qm_pn_errs_snap),
      .qm_pn_loss_snap (qm_pn_loss_snap)
  );

  // ==========================================================================
  // Check counting
  // ==========================================================================
  int passed;
  int failed;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL [%0t] %s", $time, what);
    end
  endfunction

  // ==========================================================================
  // Random source
  // ==========================================================================
  // xorshift32 with its own seed, so the stimulus is the same in every
  // simulator
  int unsigned rng_state = seeded_state(32'h2468_ACE1);
  // Stimulus seed from +SEED, as the top-level testbench takes it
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

  function automatic int rng_range(int low, int high);
    return low + int'(rng_next() % (high - low + 1));
  endfunction

  // Box-Muller on the xorshift source, rounded to an integer
  function automatic int gauss(real sigma);
    real u1, u2;
    u1 = (real'(rng_next() % 1000000) + 0.5) / 1000000.0;
    u2 = real'(rng_next() % 1000000) / 1000000.0;
    return int'($sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2) * sigma);
  endfunction

  // ==========================================================================
  // Eb/N0 reference
  // ==========================================================================
  // Written from the quality monitor chapter, section 3: the window rules,
  // the log2 table and the fixed-point steps.
  int            log2_table     [64];
  longint        ref_sum_re;
  longint        ref_sum_sq;
  int            ref_count;
  int            ref_due        [ $];
  int            ref_value      [ $];
  int            ref_cycle;
  logic   [15:0] ref_ebn0;
  logic          ref_ebn0_valid;
  logic          ref_ev_ebn0;

  function automatic void build_log2_table();
    for (int m = 0; m < 64; m++) begin
      log2_table[m] = int'($floor(256.0 * $ln(1.0 + (m + 0.5) / 64.0) / $ln(2.0) + 0.5));
    end
  endfunction

  function automatic int log2_fixed(longint unsigned x);
    int e;
    int m;
    e = 0;
    for (int i = 0; i < 64; i++) if (x[i]) e = i;
    m = (x == 0) ? 0 : int'(((x << (63 - e)) >> 57) & 63);
    return 256 * e + log2_table[m];
  endfunction

  function automatic int clamp_k(int k);
    return (k < 8) ? 8 : (k > 16) ? 16 : k;
  endfunction

  function automatic int correction(int pair);
    case (pair)
      1: return int'(PCPM_QM_CORR_5_6);
      2: return int'(PCPM_QM_CORR_9_10);
      default: return int'(PCPM_QM_CORR_4_5);
    endcase
  endfunction

  function automatic int expected_ebn0(longint sum_re, longint sum_sq, int k, int pair);
    longint raw;
    longint product;
    longint db;
    raw = 2 * log2_fixed(sum_re < 0 ? -sum_re : sum_re) - log2_fixed(sum_sq) - 256 * k;
    product = raw * 12330;
    db = (product + 2048) >>> 12;
    db = db + correction(pair);
    if (db > 32767) db = 32767;
    if (db < -32768) db = -32768;
    return int'(db);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_sum_re = 0;
      ref_sum_sq = 0;
      ref_count  = 0;
      ref_due.delete();
      ref_value.delete();
      ref_cycle = 0;
      ref_ebn0 <= '0;
      ref_ebn0_valid <= 1'b0;
      ref_ev_ebn0 <= 1'b0;
    end else begin
      bit track;
      bit cut;
      bit publish;
      int value;
      track = (sync_state == ACQ_TRACK);
      cut = !track || reg_commit || reg_qm_cfg_wr;
      publish = 1'b0;
      if (cut) begin
        ref_sum_re = 0;
        ref_sum_sq = 0;
        ref_count  = 0;
        ref_due.delete();
        ref_value.delete();
      end else begin
        if (ssp_dec_valid && !ssp_dec_blank) begin
          longint a;
          longint b;
          a = longint'($signed(ssp_yon_re)) >>> 2;
          b = longint'($signed(ssp_yon_im)) >>> 2;
          ref_sum_re += a;
          ref_sum_sq += b * b;
          ref_count++;
          if (ref_count == (1 << clamp_k(reg_qm_window))) begin
            ref_due.push_back(ref_cycle + 11);
            ref_value.push_back(expected_ebn0(
                                ref_sum_re, ref_sum_sq, clamp_k(reg_qm_window), reg_index_pair));
            ref_sum_re = 0;
            ref_sum_sq = 0;
            ref_count  = 0;
          end
        end
        if (ref_due.size() != 0 && ref_due[0] == ref_cycle) begin
          publish = 1'b1;
          value   = ref_value[0];
          void'(ref_due.pop_front());
          void'(ref_value.pop_front());
        end
      end
      ref_ev_ebn0 <= publish;
      if (publish) begin
        ref_ebn0 <= value[15:0];
      end
      if (!track) ref_ebn0_valid <= 1'b0;
      else if (publish) ref_ebn0_valid <= 1'b1;
      ref_cycle++;
    end
  end

  // ==========================================================================
  // PN reference
  // ==========================================================================
  // Written from the quality monitor chapter, section 4: serializer,
  // compare stage, counters one cycle later, snapshot and clear.
  logic          pr_bit_valid;
  logic          pr_bit;
  logic          pr_low_pending;
  logic          pr_low_bit;
  logic   [30:0] pr_taps;
  logic          pr_invert;
  int            pr_acq;
  int            pr_win_last;
  int            pr_threshold;
  logic   [30:0] pr_hist;
  logic          pr_sync;
  int            pr_run;
  int            pr_fill;
  int            pr_len;
  int            pr_win_bits;
  int            pr_win_errs;
  logic          pr_count_bit;
  logic          pr_count_err;
  logic          pr_count_loss;
  logic          pr_ev_sync;
  logic          pr_ev_loss;
  longint        pr_bits;
  longint        pr_errs;
  longint        pr_losses;
  longint        pr_bits_snap;
  longint        pr_errs_snap;
  longint        pr_loss_snap;
  int            pr_dropped;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pr_bit_valid = 0;
      pr_bit = 0;
      pr_low_pending = 0;
      pr_low_bit = 0;
      pr_taps = '0;
      pr_invert = 0;
      pr_acq = 1;
      pr_win_last = 0;
      pr_threshold = 0;
      pr_hist = '0;
      pr_sync = 0;
      pr_run = 0;
      pr_fill = 0;
      pr_len = 2;
      pr_win_bits = 0;
      pr_win_errs = 0;
      pr_count_bit = 0;
      pr_count_err = 0;
      pr_count_loss = 0;
      pr_ev_sync = 0;
      pr_ev_loss = 0;
      pr_bits = 0;
      pr_errs = 0;
      pr_losses = 0;
      pr_bits_snap = 0;
      pr_errs_snap = 0;
      pr_loss_snap = 0;
    end else begin
      bit restart;
      bit expected;
      bit received;
      bit mismatch;
      int len;
      logic [1:0] dibit;

      // counters, from the flags of the previous compare
      if (reg_pn_snapshot) begin
        pr_bits_snap = pr_bits;
        pr_errs_snap = pr_errs;
        pr_loss_snap = pr_losses;
      end
      if (reg_pn_clear) begin
        pr_bits   = pr_count_bit;
        pr_errs   = pr_count_err;
        pr_losses = pr_count_loss;
      end else begin
        if (pr_count_bit && pr_bits != BITS_MAX) pr_bits++;
        if (pr_count_err && pr_errs != BITS_MAX) pr_errs++;
        if (pr_count_loss && pr_losses != LOSS_MAX) pr_losses++;
      end

      // compare stage
      restart = reg_pn_cfg_wr || reg_pn_resync || !reg_pn_enable;
      expected = ^(pr_taps & pr_hist);
      received = pr_bit ^ pr_invert;
      mismatch = received ^ expected;
      pr_ev_sync = 0;
      pr_ev_loss = 0;
      pr_count_bit = pr_bit_valid && !restart && pr_sync;
      pr_count_err = pr_count_bit && mismatch;
      pr_count_loss = 0;
      if (restart) begin
        if (pr_bit_valid) pr_dropped++;
        pr_sync = 0;
        pr_run  = 0;
        pr_fill = 0;
      end else if (pr_bit_valid && !pr_sync) begin
        pr_hist = {pr_hist[29:0], received};
        // matches count once a full LFSR length of received bits is in
        if (pr_fill < pr_len) begin
          pr_fill++;
          pr_run = 0;
        end else if (mismatch) begin
          pr_run = 0;
        end else if (pr_run + 1 == pr_acq) begin
          pr_run = 0;
          pr_sync = 1;
          pr_ev_sync = 1;
          pr_win_bits = 0;
          pr_win_errs = 0;
        end else begin
          pr_run++;
        end
      end else if (pr_bit_valid) begin
        pr_hist = {pr_hist[29:0], expected};
        if (pr_win_bits == pr_win_last) begin
          if (pr_win_errs + mismatch > pr_threshold) begin
            pr_sync = 0;
            pr_ev_loss = 1;
            pr_count_loss = 1;
            pr_fill = 0;
          end
          pr_win_bits = 0;
          pr_win_errs = 0;
        end else begin
          pr_win_bits++;
          pr_win_errs += mismatch;
        end
      end

      // configuration, used from the next cycle
      len = (reg_pn_len < 2) ? 2 : reg_pn_len;
      for (int i = 0; i < 31; i++) pr_taps[i] = reg_pn_taps[i] && (i < len);
      pr_len = len;
      pr_invert = reg_pn_invert;
      pr_acq = (reg_pn_acq == 0) ? 1 : reg_pn_acq;
      pr_win_last = (reg_pn_window == 0) ? 0 : reg_pn_window - 1;
      pr_threshold = reg_pn_threshold;

      // map and serialize
      dibit = reg_bit_map[2*vit_sym+:2];
      if (vit_sym_valid) begin
        pr_bit_valid = 1;
        pr_bit = dibit[1];
        pr_low_pending = 1;
        pr_low_bit = dibit[0];
      end else if (pr_low_pending) begin
        pr_bit_valid = 1;
        pr_bit = pr_low_bit;
        pr_low_pending = 0;
      end else begin
        pr_bit_valid = 0;
      end
    end
  end

  // ==========================================================================
  // Clock-by-clock comparison
  // ==========================================================================
  int mismatches;
  int first_report;
  int loss_events;

  int ebn0_events;

  always @(negedge clk) if (rst_n && qm_ev_pn_loss) loss_events++;
  always @(negedge clk) if (rst_n && qm_ev_ebn0) ebn0_events++;

  always @(negedge clk) begin
    if (rst_n) begin
      bit ok;
      ok = (qm_ebn0 === ref_ebn0) && (qm_ebn0_valid === ref_ebn0_valid) &&
          (qm_ev_ebn0 === ref_ev_ebn0) && (qm_pn_sync === pr_sync) &&
          (qm_ev_pn_sync === pr_ev_sync) && (qm_ev_pn_loss === pr_ev_loss) &&
          (qm_pn_bits_live === pr_bits[31:0]) && (qm_pn_bits_snap === pr_bits_snap[47:0]) &&
          (qm_pn_errs_snap === pr_errs_snap[47:0]) && (qm_pn_loss_snap === pr_loss_snap[31:0]) &&
          (u_dut.u_pn.pn_bits === pr_bits[47:0]) && (u_dut.u_pn.pn_errs === pr_errs[47:0]) &&
          (u_dut.u_pn.pn_losses === pr_losses[31:0]);
      if (!ok) begin
        mismatches++;
        if (first_report < 10) begin
          first_report++;
          $display("MISMATCH [%0t] ebn0 %h/%h valid %b/%b ev %b/%b sync %b/%b evs %b/%b evl %b/%b",
                   $time, qm_ebn0, ref_ebn0, qm_ebn0_valid, ref_ebn0_valid, qm_ev_ebn0, ref_ev_ebn0,
                   qm_pn_sync, pr_sync, qm_ev_pn_sync, pr_ev_sync, qm_ev_pn_loss, pr_ev_loss);
          $display("         bits %0d/%0d errs %0d/%0d loss %0d/%0d snap %0d/%0d %0d/%0d %0d/%0d",
                   u_dut.u_pn.pn_bits, pr_bits, u_dut.u_pn.pn_errs, pr_errs, u_dut.u_pn.pn_losses,
                   pr_losses, qm_pn_bits_snap, pr_bits_snap, qm_pn_errs_snap, pr_errs_snap,
                   qm_pn_loss_snap, pr_loss_snap);
        end
      end
    end
  end

  // ==========================================================================
  // PN stimulus
  // ==========================================================================
  // The bit source follows g(n) = XOR of g(n - i - 1) over the taps, from a
  // nonzero seed. Planted errors are listed by bit number.
  logic [30:0] src_state;
  logic [30:0] src_taps;
  int          src_len;
  bit          src_invert;
  int          src_bit_number;
  int          src_error_at     [$];
  int          src_burst_start;
  int          src_burst_len;
  int          sym_gap_min = 2;
  int          sym_gap_max = 20;

  function automatic void src_start(logic [30:0] taps, int len, bit invert);
    src_taps = taps;
    src_len = len;
    src_invert = invert;
    src_state = 31'h5A5A_1234 | 31'd1;
    src_bit_number = 0;
    src_error_at.delete();
    src_burst_start = -1;
    src_burst_len   = 0;
  endfunction

  function automatic bit src_next_bit();
    bit g;
    bit flip;
    logic [30:0] mask;
    mask = '0;
    for (int i = 0; i < 31; i++) mask[i] = src_taps[i] && (i < src_len);
    g = ^(mask & src_state);
    src_state = {src_state[29:0], g};
    flip = 0;
    foreach (src_error_at[i]) if (src_error_at[i] == src_bit_number) flip = 1;
    if (src_burst_start >= 0 && src_bit_number >= src_burst_start &&
        src_bit_number < src_burst_start + src_burst_len && src_bit_number % 2 == 0)
      flip = 1;
    src_bit_number++;
    return g ^ src_invert ^ flip;
  endfunction

  function automatic logic [1:0] symbol_of(logic [1:0] dibit, logic [7:0] map);
    for (int u = 0; u < 4; u++) if (map[2*u+:2] == dibit) return u[1:0];
    return 2'd0;
  endfunction

  task automatic send_symbols(int count);
    for (int s = 0; s < count; s++) begin
      logic [1:0] dibit;
      dibit[1] = src_next_bit();
      dibit[0] = src_next_bit();
      vit_sym_valid = 1'b1;
      vit_sym = symbol_of(dibit, reg_bit_map);
      @(negedge clk);
      vit_sym_valid = 1'b0;
      repeat (rng_range(sym_gap_min, sym_gap_max) - 1) @(negedge clk);
    end
  endtask

  task automatic pulse(ref logic signal);
    signal = 1'b1;
    @(negedge clk);
    signal = 1'b0;
  endtask

  task automatic pn_configure(logic [30:0] taps, int len, bit invert, int acq, int window,
                              int threshold);
    reg_pn_taps = taps;
    reg_pn_len = len[4:0];
    reg_pn_invert = invert;
    reg_pn_acq = acq[7:0];
    reg_pn_window = window[15:0];
    reg_pn_threshold = threshold[15:0];
    reg_pn_enable = 1'b1;
    pulse(reg_pn_cfg_wr);
  endtask

  task automatic snapshot();
    pulse(reg_pn_snapshot);
  endtask

  task automatic start_case();
    mismatches   = 0;
    first_report = 0;
  endtask

  task automatic finish_case(string name);
    repeat (30) @(negedge clk);
    check(mismatches == 0, $sformatf("%s: %0d clocks differ from the reference", name, mismatches));
  endtask

  // ==========================================================================
  // PN cases
  // ==========================================================================
  task automatic case_pn_clean(logic [30:0] taps, int len, bit invert, logic [7:0] map,
                               string name);
    longint bits_before;
    longint errs_before;
    start_case();
    reg_bit_map = map;
    pn_configure(taps, len, invert, 32, 1024, 64);
    src_start(taps, len, invert);
    send_symbols(40);
    check(qm_pn_sync, $sformatf("%s: in sync after 80 bits", name));
    repeat (4) @(negedge clk);
    snapshot();
    bits_before = qm_pn_bits_snap;
    errs_before = qm_pn_errs_snap;
    send_symbols(500);
    repeat (4) @(negedge clk);
    snapshot();
    check(qm_pn_bits_snap - bits_before == 1000, $sformatf(
          "%s: 1000 bits counted in 500 symbols (%0d)", name, qm_pn_bits_snap - bits_before));
    check(qm_pn_errs_snap == errs_before, $sformatf("%s: no errors on clean data", name));
    finish_case(name);
  endtask

  task automatic case_pn_errors();
    longint errs_before;
    longint bits_before;
    string  name = "planted errors counted once";
    start_case();
    reg_bit_map = 8'hE4;
    pn_configure(31'h6000, 15, 1'b0, 32, 1024, 64);
    src_start(31'h6000, 15, 1'b0);
    pulse(reg_pn_clear);
    send_symbols(40);
    check(qm_pn_sync, "errors: in sync");
    repeat (4) @(negedge clk);
    snapshot();
    errs_before = qm_pn_errs_snap;
    bits_before = qm_pn_bits_snap;
    for (int e = 0; e < 17; e++) src_error_at.push_back(src_bit_number + 20 + 37 * e);
    src_error_at.push_back(src_bit_number + 1001);  // lower bit of a symbol
    src_error_at.push_back(src_bit_number + 1002);  // adjacent to it
    send_symbols(600);
    repeat (4) @(negedge clk);
    snapshot();
    check(qm_pn_errs_snap - errs_before == 19, $sformatf(
          "%s: 19 errors counted (%0d)", name, qm_pn_errs_snap - errs_before));
    check(qm_pn_bits_snap - bits_before == 1200, $sformatf("%s: 1200 bits", name));
    check(qm_pn_sync && qm_pn_loss_snap == 0, $sformatf("%s: sync held", name));
    finish_case(name);
  endtask

  task automatic case_pn_loss();
    int losses_seen;
    string name = "loss of sync and self resync";
    start_case();
    reg_bit_map = 8'hE4;
    pn_configure(31'h110, 9, 1'b0, 24, 100, 10);
    src_start(31'h110, 9, 1'b0);
    send_symbols(30);
    check(qm_pn_sync, "loss: in sync");
    pulse(reg_pn_clear);
    // every other bit flipped for 60 bits: 30 errors, at least one window over 10
    src_burst_start = src_bit_number + 10;
    src_burst_len = 60;
    losses_seen = loss_events;
    send_symbols(200);
    losses_seen = loss_events - losses_seen;
    repeat (4) @(negedge clk);
    snapshot();
    check(losses_seen >= 1 && qm_pn_loss_snap == losses_seen, $sformatf(
          "%s: %0d losses counted, %0d seen", name, qm_pn_loss_snap, losses_seen));
    check(qm_pn_sync, $sformatf("%s: back in sync on clean data", name));
    finish_case(name);
  endtask

  // A false sync on bits that are not the sequence leaves the free-running
  // generator's bits in the history. A RESYNC on the clean sequence must not
  // sync again on those bits: with a sync count of 0 (acting as 1) the
  // search counts matches only after a full LFSR length of received bits.
  // Eight trials, each from a false sync on random bits.
  task automatic case_pn_resync_history();
    longint bits_before;
    longint errs_before;
    int trials_with_errors = 0;
    int losses_before;
    string name = "resync after a false sync, sync count 0";
    start_case();
    reg_bit_map = 8'hE4;
    for (int trial = 0; trial < 8; trial++) begin
      pn_configure(31'h6000, 15, 1'b0, 0, 1024, 64);
      // random bits sync the tester falsely, and its generator runs free
      src_start(31'h7FFF_FFFF, 31, 1'b0);
      src_state = 31'h1357_9BDF ^ (31'h0246_8ACE * (trial + 1));
      send_symbols(64);
      check(qm_pn_sync, $sformatf("%s: trial %0d falsely in sync on random bits", name, trial));
      // the clean sequence, then CLEAR and RESYNC together
      src_start(31'h6000, 15, 1'b0);
      send_symbols(20);
      reg_pn_clear  = 1'b1;
      reg_pn_resync = 1'b1;
      @(negedge clk);
      reg_pn_clear  = 1'b0;
      reg_pn_resync = 1'b0;
      losses_before = loss_events;
      send_symbols(500);
      repeat (4) @(negedge clk);
      snapshot();
      if (qm_pn_errs_snap != 0 || loss_events != losses_before) trials_with_errors++;
      check(qm_pn_errs_snap == 0 && loss_events == losses_before && qm_pn_sync, $sformatf(
            "%s: trial %0d, %0d errors and %0d losses in %0d bits of the clean sequence",
            name, trial, qm_pn_errs_snap, loss_events - losses_before, qm_pn_bits_snap));
    end
    $display("  %s: %0d of 8 trials with errors", name, trials_with_errors);
    finish_case(name);
  endtask

  task automatic case_pn_controls();
    longint bits_snap;
    longint losses;
    string  name = "RESYNC, CLEAR, snapshot and configuration writes";
    start_case();
    reg_bit_map = 8'h1B;
    pn_configure(31'h6000, 15, 1'b1, 32, 1024, 64);
    src_start(31'h6000, 15, 1'b1);
    send_symbols(40);
    check(qm_pn_sync, "controls: in sync");
    losses = u_dut.u_pn.pn_losses;

    // RESYNC returns to search without a loss, then resyncs by itself
    pulse(reg_pn_resync);
    check(!qm_pn_sync, "controls: RESYNC drops sync");
    send_symbols(40);
    check(qm_pn_sync && u_dut.u_pn.pn_losses == losses, "controls: resync without a loss");

    // CLEAR and snapshot in one cycle: the snapshot keeps the old counts
    bits_snap = u_dut.u_pn.pn_bits;
    reg_pn_clear = 1'b1;
    reg_pn_snapshot = 1'b1;
    @(negedge clk);
    reg_pn_clear = 1'b0;
    reg_pn_snapshot = 1'b0;
    check(qm_pn_bits_snap == bits_snap && u_dut.u_pn.pn_bits <= 1,
          "controls: snapshot before clear in one cycle");

    // collisions with bits in every cycle offset of a symbol
    for (int offset = 0; offset < 4; offset++) begin
      fork
        send_symbols(6);
        begin
          repeat (offset + 1) @(negedge clk);
          reg_pn_clear = 1'b1;
          reg_pn_snapshot = (offset % 2 == 0);
          @(negedge clk);
          reg_pn_clear = 1'b0;
          reg_pn_snapshot = 1'b0;
          repeat (2) @(negedge clk);
          reg_pn_snapshot = 1'b1;
          reg_pn_resync   = (offset == 3);
          @(negedge clk);
          reg_pn_snapshot = 1'b0;
          reg_pn_resync   = 1'b0;
        end
      join
    end
    send_symbols(40);

    // configuration write in sync: search again, no loss
    check(qm_pn_sync, "controls: in sync before the configuration write");
    losses = u_dut.u_pn.pn_losses;
    reg_pn_acq = 8'd0;
    pulse(reg_pn_cfg_wr);
    check(!qm_pn_sync && u_dut.u_pn.pn_losses == losses,
          "controls: PN_CFG write returns to search");
    send_symbols(20);
    check(qm_pn_sync, "controls: sync count 0 acts as 1");

    // ENABLE low holds the counters
    reg_pn_enable = 1'b0;
    bits_snap = u_dut.u_pn.pn_bits;
    send_symbols(30);
    check(!qm_pn_sync && u_dut.u_pn.pn_bits == bits_snap, "controls: disabled tester holds");
    reg_pn_enable = 1'b1;
    pulse(reg_pn_cfg_wr);
    send_symbols(30);
    check(qm_pn_sync, "controls: enabled again");
    finish_case(name);
  endtask

  // An error on the bit in the compare stage when a return to search is
  // forced: the bit is dropped and its error is not counted.
  task automatic case_pn_drop();
    longint errs;
    longint bits;
    string  name = "bit dropped by a forced return to search";
    start_case();
    reg_bit_map = 8'hE4;
    pn_configure(31'h6000, 15, 1'b0, 32, 1024, 64);
    src_start(31'h6000, 15, 1'b0);
    send_symbols(40);
    for (int kind = 0; kind < 3; kind++) begin
      for (int position = 0; position < 2; position++) begin
        logic [1:0] dibit;
        check(qm_pn_sync, $sformatf("%s: in sync before case %0d.%0d", name, kind, position));
        repeat (4) @(negedge clk);
        errs = u_dut.u_pn.pn_errs;
        bits = u_dut.u_pn.pn_bits;
        src_error_at.push_back(src_bit_number + position);
        dibit[1] = src_next_bit();
        dibit[0] = src_next_bit();
        vit_sym_valid = 1'b1;
        vit_sym = symbol_of(dibit, reg_bit_map);
        @(negedge clk);
        vit_sym_valid = 1'b0;
        if (position == 1) @(negedge clk);
        case (kind)
          0: reg_pn_resync = 1'b1;
          1: reg_pn_cfg_wr = 1'b1;
          default: reg_pn_enable = 1'b0;
        endcase
        @(negedge clk);
        reg_pn_resync = 1'b0;
        reg_pn_cfg_wr = 1'b0;
        reg_pn_enable = 1'b1;
        repeat (3) @(negedge clk);
        check(u_dut.u_pn.pn_errs == errs && u_dut.u_pn.pn_bits == bits + position, $sformatf(
              "%s: case %0d.%0d counts %0d bits and %0d errors",
              name,
              kind,
              position,
              u_dut.u_pn.pn_bits - bits,
              u_dut.u_pn.pn_errs - errs
              ));
        send_symbols(40);
      end
    end
    finish_case(name);
  endtask

  // Every length from 2 to 31 on a maximal-length tap set, in sync and
  // counting without error
  localparam logic [30:0] LENGTH_TAPS[2:31] = '{
      31'h0000_0003, 31'h0000_0006, 31'h0000_000C, 31'h0000_0014, 31'h0000_0030,
      31'h0000_0060, 31'h0000_00B8, 31'h0000_0110, 31'h0000_0240, 31'h0000_0500,
      31'h0000_0829, 31'h0000_100D, 31'h0000_2015, 31'h0000_6000, 31'h0000_D008,
      31'h0001_2000, 31'h0002_0400, 31'h0004_0023, 31'h0009_0000, 31'h0014_0000,
      31'h0030_0000, 31'h0042_0000, 31'h00E1_0000, 31'h0120_0000, 31'h0200_0023,
      31'h0400_0013, 31'h0900_0000, 31'h1400_0000, 31'h2000_0029, 31'h4800_0000
  };

  task automatic case_pn_lengths();
    longint bits_before;
    longint errs_before;
    string  name = "every length from 2 to 31";
    start_case();
    reg_bit_map = 8'hE4;
    for (int len = 2; len <= 31; len++) begin
      pn_configure(LENGTH_TAPS[len], len, 1'b0, 32, 1024, 64);
      src_start(LENGTH_TAPS[len], len, 1'b0);
      send_symbols(40);
      check(qm_pn_sync, $sformatf("%s: length %0d in sync after 80 bits", name, len));
      repeat (4) @(negedge clk);
      snapshot();
      bits_before = qm_pn_bits_snap;
      errs_before = qm_pn_errs_snap;
      send_symbols(100);
      repeat (4) @(negedge clk);
      snapshot();
      check(qm_pn_bits_snap - bits_before == 200 && qm_pn_errs_snap == errs_before, $sformatf(
            "%s: length %0d counts 200 bits and no error", name, len));
    end
    finish_case(name);
  endtask

  // Length below 2 acts as 2, and a window of 0 acts as 1
  task automatic case_pn_short();
    longint losses;
    string  name = "length and window clamps";
    start_case();
    reg_bit_map = 8'hE4;
    for (int len = 0; len < 2; len++) begin
      pn_configure(31'h0000_0003, len, 1'b0, 16, 0, 0);
      src_start(31'h0000_0003, 2, 1'b0);
      send_symbols(20);
      check(qm_pn_sync, $sformatf("%s: length %0d acts as 2", name, len));
      repeat (4) @(negedge clk);
      losses = u_dut.u_pn.pn_losses;
      for (int e = 0; e < 3; e++) src_error_at.push_back(src_bit_number + 5 + 40 * e);
      send_symbols(70);
      check(qm_pn_sync && u_dut.u_pn.pn_losses == losses + 3, $sformatf(
            "%s: window 0 loses sync on each error (%0d)", name, u_dut.u_pn.pn_losses - losses));
    end
    finish_case(name);
  endtask

  task automatic case_pn_fast();
    string name = "symbols every second clock";
    start_case();
    reg_bit_map = 8'hE4;
    sym_gap_min = 2;
    sym_gap_max = 2;
    pn_configure(31'h0042_0000, 23, 1'b0, 48, 16, 0);
    src_start(31'h0042_0000, 23, 1'b0);
    src_error_at.push_back(300);
    src_error_at.push_back(301);
    send_symbols(400);
    sym_gap_max = 20;
    check(qm_pn_sync, $sformatf("%s: in sync", name));
    finish_case(name);
  endtask

  task automatic case_pn_saturation();
    string name = "counter saturation from forced values";
    start_case();
    reg_bit_map = 8'hE4;
    pn_configure(31'h6000, 15, 1'b0, 32, 4, 0);
    src_start(31'h6000, 15, 1'b0);
    send_symbols(40);
    check(qm_pn_sync, "saturation: in sync");

    // Forced start values near the top, stated as such: a real run would
    // need 2^48 bits to get there.
    u_dut.u_qm_chk.counter_forced = 1'b1;
    @(posedge clk);
    #0.1;
    force u_dut.u_pn.pn_bits = 48'hFFFF_FFFF_FFFA;
    force u_dut.u_pn.pn_errs = 48'hFFFF_FFFF_FFF9;
    force u_dut.u_pn.pn_losses = 32'hFFFF_FFFE;
    pr_bits   = 48'hFFFF_FFFF_FFFA;
    pr_errs   = 48'hFFFF_FFFF_FFF9;
    pr_losses = 32'hFFFF_FFFE;
    @(negedge clk);
    release u_dut.u_pn.pn_bits;
    release u_dut.u_pn.pn_errs;
    release u_dut.u_pn.pn_losses;
    @(negedge clk);
    u_dut.u_qm_chk.counter_forced = 1'b0;
    // one error every 50 bits with threshold 0: a loss, then sync again
    for (int e = 0; e < 8; e++) src_error_at.push_back(src_bit_number + 3 + 50 * e);
    send_symbols(210);
    repeat (4) @(negedge clk);
    snapshot();
    check(qm_pn_bits_snap == 48'hFFFF_FFFF_FFFF, "saturation: bit counter holds at all ones");
    check(qm_pn_errs_snap == 48'hFFFF_FFFF_FFFF, "saturation: error counter holds at all ones");
    check(qm_pn_loss_snap == 32'hFFFF_FFFF, "saturation: loss counter holds at all ones");
    pulse(reg_pn_clear);
    snapshot();
    check(qm_pn_bits_snap <= 1 && qm_pn_loss_snap == 0, "saturation: CLEAR after saturation");
    finish_case(name);
  endtask

  // ==========================================================================
  // Eb/N0 stimulus
  // ==========================================================================
  int  yon_gap_min = 1;
  int  yon_gap_max = 20;
  real yon_level;
  real yon_sigma;
  real yon_blank_rate = 0.0;

  function automatic logic [17:0] sat18(int value);
    if (value > 131071) return 18'h1FFFF;
    if (value < -131072) return 18'h20000;
    return value[17:0];
  endfunction

  // A marked symbol carries a value far off the statistic and does not
  // count toward the symbols sent
  task automatic send_yon(int count);
    for (int s = 0; s < count; s++) begin
      while (yon_blank_rate > 0.0 && rng_range(0, 999) < int'(1000.0 * yon_blank_rate)) begin
        ssp_dec_valid = 1'b1;
        ssp_dec_blank = 1'b1;
        ssp_yon_re = sat18(gauss(3.0 * yon_level));
        ssp_yon_im = sat18(gauss(3.0 * yon_level));
        @(negedge clk);
        ssp_dec_valid = 1'b0;
        ssp_dec_blank = 1'b0;
        repeat (rng_range(yon_gap_min, yon_gap_max) - 1) @(negedge clk);
      end
      ssp_dec_valid = 1'b1;
      ssp_yon_re = sat18(int'(yon_level) + gauss(yon_sigma));
      ssp_yon_im = sat18(gauss(yon_sigma));
      @(negedge clk);
      ssp_dec_valid = 1'b0;
      repeat (rng_range(yon_gap_min, yon_gap_max) - 1) @(negedge clk);
    end
  endtask

  task automatic qm_write(int k);
    reg_qm_window = k[4:0];
    pulse(reg_qm_cfg_wr);
  endtask

  // synthetic Gaussian Y_on at a known ratio: the raw estimate is
  // 10 log10(level^2 / sigma^2) and the output adds the correction
  task automatic case_ebn0_ratio(int k, int pair, real ratio_db, real level, string name);
    int  updates;
    real expect_db;
    real got_db;
    start_case();
    reg_index_pair = pair[1:0];
    pulse(reg_commit);
    qm_write(k);
    yon_level = level;
    yon_sigma = level / $pow(10.0, ratio_db / 20.0);
    sync_state = ACQ_TRACK;
    updates = ebn0_events;
    yon_gap_max = 3;
    send_yon(2 * (1 << clamp_k(k)) + 3);
    yon_gap_max = 20;
    repeat (20) @(negedge clk);
    check(ebn0_events - updates == 2, $sformatf(
          "%s: two windows published (%0d)", name, ebn0_events - updates));
    check(qm_ebn0_valid, $sformatf("%s: valid in TRACK", name));
    expect_db = ratio_db + correction(pair) / 256.0;
    got_db = $signed(qm_ebn0) / 256.0;
    check(got_db > expect_db - 0.5 && got_db < expect_db + 0.5, $sformatf(
          "%s: %0.3f dB against %0.3f dB", name, got_db, expect_db));
    finish_case(name);
  endtask

  // Two fixed windows whose estimates were computed by the reference
  // model's pcpm_model.qm.estimate with the committed corrections
  task automatic case_ebn0_model();
    string name = "fixed windows against the reference model";
    start_case();
    qm_write(8);
    sync_state = ACQ_TRACK;
    for (int pair = 0; pair < 3; pair += 2) begin
      reg_index_pair = pair[1:0];
      pulse(reg_commit);
      for (int n = 0; n < 256; n++) begin
        int re;
        re = 20000 + ((n * 7919) % 4001) - 2000;
        ssp_dec_valid = 1'b1;
        ssp_yon_re = sat18((pair == 2) ? -re : re);
        ssp_yon_im = sat18(((n * 104729) % 6001) - 3000);
        @(negedge clk);
        ssp_dec_valid = 1'b0;
        repeat (rng_range(0, 3)) @(negedge clk);
      end
      repeat (14) @(negedge clk);
      check(qm_ebn0 == ((pair == 2) ? 16'h0F8F : 16'h0F40), $sformatf(
            "%s: pair %0d reads %h", name, pair, qm_ebn0));
    end
    finish_case(name);
  endtask

  task automatic case_ebn0_level();
    int first;
    int second;
    int saved;
    string name = "estimate independent of level";
    start_case();
    reg_index_pair = 2'd1;
    pulse(reg_commit);
    qm_write(8);
    sync_state = ACQ_TRACK;
    saved = rng_state;
    yon_level = 20000.0;
    yon_sigma = 2000.0;
    send_yon(256);
    repeat (20) @(negedge clk);
    first = $signed(qm_ebn0);
    rng_state = saved;
    yon_level = 5000.0;
    yon_sigma = 500.0;
    send_yon(256);
    repeat (20) @(negedge clk);
    second = $signed(qm_ebn0);
    check(first - second < 26 && second - first < 26, $sformatf(
          "%s: %0d and %0d at a quarter of the level", name, first, second));
    finish_case(name);
  endtask

  task automatic case_ebn0_rules();
    int updates;
    string name = "window cuts and VALID";
    start_case();
    reg_index_pair = 2'd0;
    pulse(reg_commit);
    qm_write(3);  // acts as 8
    yon_level = 25000.0;
    yon_sigma = 3000.0;

    // symbols outside TRACK are not used
    sync_state = ACQ_SEARCH;
    updates = ebn0_events;
    send_yon(300);
    check(ebn0_events == updates && !qm_ebn0_valid, "rules: nothing outside TRACK");

    // TRACK entry starts a window; its end is published
    sync_state = ACQ_TRACK;
    send_yon(256);
    repeat (14) @(negedge clk);
    check(ebn0_events == updates + 1 && qm_ebn0_valid, "rules: first window in TRACK");

    // a commit in the middle drops the window
    send_yon(100);
    pulse(reg_commit);
    send_yon(200);
    repeat (14) @(negedge clk);
    check(ebn0_events == updates + 1 && qm_ebn0_valid,
          "rules: commit drops the window, VALID kept");
    send_yon(56);
    repeat (14) @(negedge clk);
    check(ebn0_events == updates + 2, "rules: window restarted after the commit");

    // a cut in the cycle of a symbol drops that symbol too
    for (int kind = 0; kind < 3; kind++) begin
      send_yon(200);
      ssp_dec_valid = 1'b1;
      case (kind)
        0: reg_commit = 1'b1;
        1: reg_qm_cfg_wr = 1'b1;
        default: sync_state = ACQ_LOST;
      endcase
      @(negedge clk);
      ssp_dec_valid = 1'b0;
      reg_commit = 1'b0;
      reg_qm_cfg_wr = 1'b0;
      sync_state = ACQ_TRACK;
      updates = ebn0_events;
      send_yon(255);
      repeat (14) @(negedge clk);
      check(ebn0_events == updates, $sformatf("rules: symbol in the cut cycle %0d not used", kind));
      send_yon(1);
      repeat (14) @(negedge clk);
      check(ebn0_events == updates + 1, $sformatf("rules: window after cut %0d", kind));
    end

    // a QM_CFG write in the last clocks of the computation drops it
    for (int delay = 0; delay < 14; delay++) begin
      send_yon(255);
      ssp_dec_valid = 1'b1;
      @(negedge clk);
      ssp_dec_valid = 1'b0;
      repeat (delay) @(negedge clk);
      qm_write(20);  // acts as 16
      qm_write(8);
      repeat (16) @(negedge clk);
    end

    // leaving TRACK clears VALID in the next cycle and keeps the value
    send_yon(256);
    repeat (14) @(negedge clk);
    check(qm_ebn0_valid, "rules: valid before the exit");
    sync_state = ACQ_LOST;
    @(negedge clk);
    check(!qm_ebn0_valid && qm_ebn0 == ref_ebn0, "rules: VALID cleared after the exit");
    sync_state = ACQ_TRACK;

    // exit in every clock of the pipeline
    for (int delay = 0; delay < 14; delay++) begin
      send_yon(255);
      ssp_dec_valid = 1'b1;
      @(negedge clk);
      ssp_dec_valid = 1'b0;
      repeat (delay) @(negedge clk);
      sync_state = ACQ_LOST;
      @(negedge clk);
      sync_state = ACQ_TRACK;
      repeat (16) @(negedge clk);
    end

    // back-to-back symbols and a K = 16 window
    yon_gap_max = 1;
    qm_write(16);
    send_yon(65536 + 40);
    yon_gap_max = 20;
    repeat (20) @(negedge clk);
    check(qm_ebn0_valid, "rules: K = 16 window at one symbol per clock");
    finish_case(name);
  endtask

  task automatic case_ebn0_extremes();
    string name = "estimate extremes and saturation";
    start_case();
    reg_index_pair = 2'd2;
    pulse(reg_commit);
    qm_write(16);
    sync_state = ACQ_TRACK;

    // full-scale real part, zero imaginary part: top saturation
    for (int s = 0; s < 65536; s++) begin
      ssp_dec_valid = 1'b1;
      ssp_yon_re = 18'h1FFFF;
      ssp_yon_im = 18'h0;
      @(negedge clk);
    end
    ssp_dec_valid = 1'b0;
    repeat (16) @(negedge clk);
    check(qm_ebn0 == 16'h7FFF, "extremes: top saturation");
    qm_write(8);

    // negative full scale and full-scale noise
    for (int s = 0; s < 256; s++) begin
      ssp_dec_valid = 1'b1;
      ssp_yon_re = 18'h20000;
      ssp_yon_im = (s % 2) ? 18'h20000 : 18'h1FFFF;
      @(negedge clk);
      ssp_dec_valid = 1'b0;
    end
    repeat (16) @(negedge clk);

    // zero mean: bottom saturation
    for (int s = 0; s < 256; s++) begin
      ssp_dec_valid = 1'b1;
      ssp_yon_re = (s % 2) ? 18'h00100 : 18'h3FF00;
      ssp_yon_im = 18'h1FFFF;
      @(negedge clk);
      ssp_dec_valid = 1'b0;
    end
    repeat (16) @(negedge clk);
    check(qm_ebn0 == 16'h8000, "extremes: bottom saturation");

    // small values, low bits dropped
    for (int s = 0; s < 256; s++) begin
      ssp_dec_valid = 1'b1;
      ssp_yon_re = sat18(rng_range(-7, 9));
      ssp_yon_im = sat18(rng_range(-9, 9));
      @(negedge clk);
      ssp_dec_valid = 1'b0;
    end
    repeat (16) @(negedge clk);
    finish_case(name);
  endtask

  // ==========================================================================
  // Resets
  // ==========================================================================
  task automatic apply_reset(int clocks);
    rst_n = 1'b0;
    repeat (clocks) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic case_reset_traffic();
    string name = "reset in traffic, access in the first clock after";
    start_case();
    reg_bit_map = 8'hE4;
    reg_index_pair = 2'd0;
    pn_configure(31'h6000, 15, 1'b0, 32, 1024, 64);
    src_start(31'h6000, 15, 1'b0);
    sync_state = ACQ_TRACK;
    qm_write(8);
    yon_level = 25000.0;
    yon_sigma = 2500.0;
    fork
      send_symbols(300);
      send_yon(400);
      begin
        repeat (2000) @(negedge clk);
        #0.3 rst_n = 1'b0;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        // first clock after the reset: snapshot, clear and a symbol
        reg_pn_snapshot = 1'b1;
        reg_pn_clear = 1'b1;
        @(negedge clk);
        reg_pn_snapshot = 1'b0;
        reg_pn_clear = 1'b0;
        check(qm_pn_bits_snap == 0 && !qm_ebn0_valid && qm_ebn0 == 0 && !qm_pn_sync,
              "reset: state cleared");
      end
    join
    send_symbols(40);
    check(qm_pn_sync, "reset: sync again after the reset");
    send_yon(300);
    repeat (14) @(negedge clk);
    check(qm_ebn0_valid, "reset: estimate again after the reset");
    finish_case(name);
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  // the reset falls after time zero, so that a random start state is
  // cleared by a real reset edge
  initial begin
    rst_n = 1'b1;
    #0.2;
    rst_n = 1'b0;
    passed = 0;
    failed = 0;
    ebn0_events = 0;
    pr_dropped = 0;
    build_log2_table();
    for (int m = 0; m < 64; m++) begin
      check(log2_table[m] == int'(PCPM_QM_LOG2_TABLE[8*m+:8]), $sformatf(
            "log2 table entry %0d matches the chapter formula", m));
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    case_pn_clean(31'h6000, 15, 1'b0, 8'hE4, "PN15");
    case_pn_clean(31'h110, 9, 1'b0, 8'hE4, "PN9");
    case_pn_clean(31'h0042_0000, 23, 1'b1, 8'h4E, "PN23 inverted, swapped map");
    case_pn_clean(31'h4800_0000, 31, 1'b0, 8'h1B, "PN31, reversed map");
    case_pn_clean(31'h4800_0000 | 31'h110, 9, 1'b1, 8'hE4, "PN9 with taps above the length");
    case_pn_errors();
    case_pn_loss();
    case_pn_controls();
    case_pn_resync_history();
    case_pn_drop();
    case_pn_lengths();
    case_pn_short();
    case_pn_fast();
    case_pn_saturation();
    case_ebn0_ratio(8, 0, 12.0, 25000.0, "ratio 12 dB, K = 8, pair 0");
    case_ebn0_ratio(12, 1, 18.0, 12000.0, "ratio 18 dB, K = 12, pair 1");
    case_ebn0_ratio(10, 2, 9.0, 30000.0, "ratio 9 dB, K = 10, pair 2");
    case_ebn0_ratio(31, 3, 15.0, 25000.0, "ratio 15 dB, K = 31 acts as 16, pair 3");
    case_ebn0_model();
    yon_blank_rate = 0.2;
    case_ebn0_ratio(8, 0, 12.0, 25000.0, "ratio 12 dB, K = 8, pair 0, marked symbols among them");
    case_ebn0_ratio(10, 2, 9.0, 30000.0, "ratio 9 dB, K = 10, pair 2, marked symbols among them");
    yon_blank_rate = 0.0;
    case_ebn0_level();
    case_ebn0_rules();
    case_ebn0_extremes();
    case_reset_traffic();

    check(pr_dropped > 0, "a bit was dropped by a forced return to search");
    check(u_dut.u_qm_chk.error_count == 0, "bound checker reported no error");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_qm: %0d checks failed", failed);
    $finish;
  end

  // cycle watchdog
  initial begin
    repeat (3_000_000) @(posedge clk);
    $display("FAIL watchdog: simulation did not finish");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_qm: watchdog");
  end

endmodule
