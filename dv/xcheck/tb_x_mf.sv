// ============================================================================
// tb_x_mf.sv : matched filter against the reference model streams
// ============================================================================

`timescale 1ns / 1ps

module tb_x_mf;

  // ==========================================================================
  // Random numbers
  // ==========================================================================
  // xorshift32 seeded from +SEED, as the top-level testbench takes it, so
  // that every simulator draws the same stimulus
  int unsigned rng_state = seeded_state(32'h9B05_688C);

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

  localparam int MAX_BEATS = 8192;
  localparam int MAX_RESULTS = 2048;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic        clk = 1'b0;
  logic        rst_n;
  logic [ 1:0] reg_index_pair = '0;
  logic        reg_commit_acq = 1'b0;
  logic        sync_hyp_sel = 1'b0;
  logic        nco_valid = 1'b0;
  logic [15:0] nco_i = '0;
  logic [15:0] nco_q = '0;
  logic [ 1:0] nco_sym_phase = '0;
  logic        nco_parity = 1'b0;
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
  logic        mf_ev_overrun;

  always #0.87 clk = ~clk;

  // Cycle watchdog, well above the clocks of the longest vector set
  localparam longint WATCHDOG_CYCLES = 64'd2_000_000;
  longint watchdog_cycles = 0;

  always @(posedge clk) begin
    watchdog_cycles <= watchdog_cycles + 1;
    if (watchdog_cycles >= WATCHDOG_CYCLES)
      $fatal(1, "tb_x_mf: cycle watchdog at %0d cycles", watchdog_cycles);
  end

  // blank marks, not part of the model streams
  logic        nco_blank = 1'b0;
  logic        mf_sym_blank;
  logic        mf_dec_blank;

  pcpm_mf dut (.*);

  // ==========================================================================
  // Expected streams
  // ==========================================================================
  int beat_row [MAX_BEATS][12];
  int beat_tag [MAX_BEATS];
  int beat_count = 0;
  int result_row [MAX_RESULTS][9];
  int result_count = 0;
  int tag_of [3][256];
  int sent_tag [3][256];
  bit check_tags = 1'b1;

  string cases = "dv/tests/cases/mf/";
  int passed = 0;
  int failed = 0;
  int beat_seen = 0;
  int result_seen = 0;
  int current_set = 0;

  function automatic int open_case(string name);
    int fd = $fopen({cases, name}, "r");
    if (fd == 0) $fatal(1, "cannot open %s%s", cases, name);
    return fd;
  endfunction

  task automatic load_expected();
    string line;
    int fd, v[12], set, model_id, parity, tag;

    fd = open_case("mf_tags.txt");
    while ($fgets(line, fd)) begin
      if (line.len() < 2 || line[0] == "#") continue;
      void'($sscanf(line, "%d %d %d %d", set, model_id, parity, tag));
      tag_of[set][model_id] = tag;
    end
    $fclose(fd);

    fd = open_case("mf_beats.txt");
    while ($fgets(line, fd)) begin
      if (line.len() < 2 || line[0] == "#") continue;
      void'($sscanf(line, "%d %d %d %d %d %d %d %d %d %d %d %d", v[0], v[1], v[2], v[3], v[4], v[5],
                    v[6], v[7], v[8], v[9], v[10], v[11]));
      beat_row[beat_count] = v;
      beat_tag[beat_count] = tag_of[v[0]][v[1]];
      beat_count++;
    end
    $fclose(fd);

    fd = open_case("mf_dec.txt");
    while ($fgets(line, fd)) begin
      if (line.len() < 2 || line[0] == "#") continue;
      void'($sscanf(line, "%d %d %d %d %d %d %d %d %d", v[0], v[1], v[2], v[3], v[4], v[5], v[6], v[7], v[8]));
      for (int k = 0; k < 9; k++) result_row[result_count][k] = v[k];
      result_count++;
    end
    $fclose(fd);
  endtask

  // ==========================================================================
  // Beat and result checks
  // ==========================================================================
  function automatic int part(logic [71:0] bus, int u);
    return $signed(bus[18*u+:18]);
  endfunction

  always @(posedge clk) begin
    if (rst_n && mf_valid) begin
      if (beat_seen >= beat_count) begin
        failed++;
        $display("MISMATCH beat %0d: unexpected beat hyp %0d prev %0d tag %0d", beat_seen, mf_hyp, mf_prev_sym,
                 mf_sym_id);
      end else begin
        automatic bit ok = 1'b1;
        automatic int e[12] = beat_row[beat_seen];
        // eight rows per symbol, in sending order
        if (mf_hyp !== e[2][0] || mf_prev_sym !== e[3][1:0] || mf_last !== (beat_seen % 8 == 7)) ok = 1'b0;
        if (check_tags && mf_sym_id !== beat_tag[beat_seen][7:0]) ok = 1'b0;
        sent_tag[e[0]][e[1]] = mf_sym_id;
        for (int u = 0; u < 4; u++)
          if (part(mf_corr_re, u) != e[4+2*u] || part(mf_corr_im, u) != e[5+2*u]) ok = 1'b0;
        if (ok) passed++;
        else begin
          failed++;
          $display("MISMATCH beat %0d (set %0d model id %0d hyp %0d prev %0d): expected tag %0d (%0d %0d %0d %0d %0d %0d %0d %0d)",
                   beat_seen, e[0], e[1], e[2], e[3], beat_tag[beat_seen], e[4], e[5], e[6], e[7], e[8], e[9],
                   e[10], e[11]);
          $display("         seen hyp %0d prev %0d last %0d tag %0d (%0d %0d %0d %0d %0d %0d %0d %0d)", mf_hyp,
                   mf_prev_sym, mf_last, mf_sym_id, part(mf_corr_re, 0), part(mf_corr_im, 0), part(mf_corr_re, 1),
                   part(mf_corr_im, 1), part(mf_corr_re, 2), part(mf_corr_im, 2), part(mf_corr_re, 3),
                   part(mf_corr_im, 3));
        end
      end
      beat_seen++;
    end

    if (rst_n && mf_dec_valid) begin
      if (result_seen >= result_count) begin
        failed++;
        $display("MISMATCH result %0d: unexpected result tag %0d", result_seen, mf_dec_sym_id);
      end else begin
        automatic int e[9] = result_row[result_seen];
        automatic int seen[6] = '{$signed(mf_dec_on_re), $signed(mf_dec_on_im), $signed(mf_dec_early_re),
                                  $signed(mf_dec_early_im), $signed(mf_dec_late_re), $signed(mf_dec_late_im)};
        automatic bit ok = mf_dec_sym_id === sent_tag[e[0]][e[1]][7:0] && mf_dec_phase === e[2][3:0];
        for (int k = 0; k < 6; k++) if (seen[k] != e[3+k]) ok = 1'b0;
        if (ok) passed++;
        else begin
          failed++;
          $display("MISMATCH result %0d (set %0d model id %0d): expected tag %0d phase %0d on %0d %0d early %0d %0d late %0d %0d",
                   result_seen, e[0], e[1], sent_tag[e[0]][e[1]], e[2], e[3], e[4], e[5], e[6], e[7], e[8]);
          $display("         seen tag %0d phase %0d on %0d %0d early %0d %0d late %0d %0d", mf_dec_sym_id, mf_dec_phase,
                   seen[0], seen[1], seen[2], seen[3], seen[4], seen[5]);
        end
      end
      result_seen++;
    end

    if (rst_n && mf_ev_overrun) begin
      failed++;
      $display("MISMATCH mf_ev_overrun at %0t, no overrun is expected", $time);
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  task automatic idle(int clocks);
    repeat (clocks) @(posedge clk);
  endtask

  task automatic drive_inputs();
    string line, code;
    int fd, a, b, c, d;

    fd = open_case("mf_in.txt");
    while ($fgets(line, fd)) begin
      if (line.len() < 2 || line[0] == "#") continue;
      void'($sscanf(line, "%s %d %d %d %d", code, a, b, c, d));
      case (code)
        "P", "C": begin
          idle(40);
          if (code == "P") begin
            reg_index_pair <= a[1:0];
            current_set = a;
          end
          reg_commit_acq <= 1'b1;
          @(posedge clk);
          reg_commit_acq <= 1'b0;
          idle(4);
        end
        // after the beats of the symbol before have started
        "H": begin
          idle(24);
          sync_hyp_sel <= a[0];
        end
        "S": begin
          nco_valid <= 1'b1;
          nco_i <= a[15:0];
          nco_q <= b[15:0];
          nco_sym_phase <= c[1:0];
          nco_parity <= d[0];
          @(posedge clk);
          nco_valid <= 1'b0;
          idle(3 + rng_range(0, 2));
        end
        "R": begin
          if (sent_tag[current_set][a] < 0) begin
            failed++;
            $display("MISMATCH request for set %0d model id %0d before its beats", current_set, a);
          end
          vit_tent_valid <= 1'b1;
          vit_tent_sym_id <= sent_tag[current_set][a][7:0];
          vit_tent_pair <= b[3:0];
          vit_tent_phase <= c[3:0];
          vit_tent_hyp <= d[0];
          @(posedge clk);
          vit_tent_valid <= 1'b0;
        end
        default: $fatal(1, "unknown input line %s", line);
      endcase
    end
    $fclose(fd);
  endtask

  // Requests carry the tag that the unit itself sent with the symbol, as the
  // trellis would, so results stay comparable when the tags are not.
  initial begin
    if ($test$plusargs("no_tags")) check_tags = 1'b0;
    foreach (sent_tag[s, n]) sent_tag[s][n] = -1;
    rst_n = 1'b0;
    void'($value$plusargs("cases=%s", cases));
    load_expected();
    idle(5);
    rst_n <= 1'b1;
    idle(5);
    drive_inputs();
    idle(200);

    if (beat_seen < beat_count) begin
      failed += beat_count - beat_seen;
      $display("MISMATCH %0d of %0d beats never came", beat_count - beat_seen, beat_count);
    end
    if (result_seen < result_count) begin
      failed += result_count - result_seen;
      $display("MISMATCH %0d of %0d results never came", result_count - result_seen, result_count);
    end
    $display("cycles: %0d", watchdog_cycles);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("tb_x_mf: %0d mismatches", failed);
    $finish;
  end

endmodule
