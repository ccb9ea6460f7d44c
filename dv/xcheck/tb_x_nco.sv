// ============================================================================
// tb_x_nco.sv : carrier NCO against the reference model streams
// ============================================================================

`timescale 1ns / 1ps

module tb_x_nco;

  localparam int MAX_CLOCKS = 16384;
  localparam int MAX_PRINTS = 20;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic        clk = 1'b0;
  logic        rst_n;
  logic [ 1:0] reg_index_pair = '0;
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
  // The model streams carry no FLL increments, whose path unit_nco checks
  logic [ 4:0] reg_fll_shift = 5'd12;
  logic        reg_fll_enable = 1'b0;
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
  logic        ssp_dec_valid = 1'b0;
  logic [17:0] ssp_yon_re = '0;
  logic [17:0] ssp_yon_im = '0;

  logic        nco_valid;
  logic [15:0] nco_i;
  logic [15:0] nco_q;
  logic [ 1:0] nco_sym_phase;
  logic        nco_parity;
  logic [31:0] nco_freq;

  always #0.87 clk = ~clk;

  // Cycle watchdog, well above the clocks of the longest vector set
  localparam longint WATCHDOG_CYCLES = 64'd2_000_000;
  longint watchdog_cycles = 0;

  always @(posedge clk) begin
    watchdog_cycles <= watchdog_cycles + 1;
    if (watchdog_cycles >= WATCHDOG_CYCLES)
      $fatal(1, "tb_x_nco: cycle watchdog at %0d cycles", watchdog_cycles);
  end

  // blank marks, not part of the model streams
  logic        rsmp_blank = 1'b0;
  logic        nco_blank;

  pcpm_nco dut (.*);

  // ==========================================================================
  // Input events and expected streams, indexed by clock
  // ==========================================================================
  bit has_controls [MAX_CLOCKS];
  int controls [MAX_CLOCKS][8];
  bit has_sample [MAX_CLOCKS];
  int sample [MAX_CLOCKS][4];
  bit has_yon [MAX_CLOCKS];
  int yon [MAX_CLOCKS][2];
  bit has_load [MAX_CLOCKS];
  int load_word [MAX_CLOCKS];
  bit has_clear [MAX_CLOCKS];
  int last_clock = 0;

  int out_row [MAX_CLOCKS][5];
  int out_count = 0;
  int freq_at [MAX_CLOCKS];
  int freq_changes = 0;

  string cases = "dv/tests/cases/nco/";
  int passed = 0;
  int failed = 0;
  int prints = 0;
  int out_seen = 0;

  function automatic int open_case(string name);
    int fd = $fopen({cases, name}, "r");
    if (fd == 0) $fatal(1, "cannot open %s%s", cases, name);
    return fd;
  endfunction

  // The value files list changes only, so each is expanded to one value per
  // clock before the run.
  task automatic load_levels(string name, ref int level [MAX_CLOCKS], output int changes);
    string line;
    int fd, clock, value, from = 0, current = 0;
    changes = 0;
    fd = open_case(name);
    while ($fgets(line, fd)) begin
      if (line.len() < 2 || line[0] == "#") continue;
      void'($sscanf(line, "%d %d", clock, value));
      for (int c = from; c < clock; c++) level[c] = current;
      current = value;
      from = clock;
      changes++;
    end
    for (int c = from; c < MAX_CLOCKS; c++) level[c] = current;
    $fclose(fd);
  endtask

  task automatic load_case();
    string line, code;
    int fd, clock, v[8];

    fd = open_case("nco_in.txt");
    while ($fgets(line, fd)) begin
      if (line.len() < 2 || line[0] == "#") continue;
      void'($sscanf(line, "%d %s %d %d %d %d %d %d %d %d", clock, code, v[0], v[1], v[2], v[3], v[4], v[5],
                    v[6], v[7]));
      if (clock >= MAX_CLOCKS - 64) $fatal(1, "clock %0d beyond the testbench arrays", clock);
      case (code)
        "K": begin has_controls[clock] = 1'b1; controls[clock] = v; end
        "S": begin has_sample[clock] = 1'b1; sample[clock] = '{v[0], v[1], v[2], v[3]}; end
        "Y": begin has_yon[clock] = 1'b1; yon[clock] = '{v[0], v[1]}; end
        "L": begin has_load[clock] = 1'b1; load_word[clock] = v[0]; end
        "C": has_clear[clock] = 1'b1;
        default: $fatal(1, "unknown input line %s", line);
      endcase
      if (clock > last_clock) last_clock = clock;
    end
    $fclose(fd);

    fd = open_case("nco_out.txt");
    while ($fgets(line, fd)) begin
      if (line.len() < 2 || line[0] == "#") continue;
      void'($sscanf(line, "%d %d %d %d %d", v[0], v[1], v[2], v[3], v[4]));
      out_row[out_count] = '{v[0], v[1], v[2], v[3], v[4]};
      out_count++;
    end
    $fclose(fd);

    load_levels("nco_freq.txt", freq_at, freq_changes);
  endtask

  function automatic void report(string text);
    failed++;
    if (prints < MAX_PRINTS) $display("MISMATCH %s", text);
    prints++;
  endfunction

  // ==========================================================================
  // Clock-by-clock drive and check
  // ==========================================================================
  // Clock 0 is the first edge with rst_n high. Outputs are compared as seen
  // at each edge, and the inputs of the next clock are set after it.
  int cycle = 0;

  task automatic set_inputs(int c);
    if (has_controls[c]) begin
      reg_index_pair <= controls[c][0][1:0];
      reg_pll_kp_acq <= controls[c][1][4:0];
      reg_pll_ki_acq <= controls[c][2][4:0];
      reg_pll_kp_trk <= controls[c][3][4:0];
      reg_pll_ki_trk <= controls[c][4][4:0];
      sync_pll_en <= controls[c][5][0];
      sync_gear <= controls[c][6][0];
      sync_freq_hold <= controls[c][7][0];
    end
    rsmp_valid <= has_sample[c];
    rsmp_i <= sample[c][0][15:0];
    rsmp_q <= sample[c][1][15:0];
    rsmp_sym_phase <= sample[c][2][1:0];
    rsmp_parity <= sample[c][3][0];
    ssp_dec_valid <= has_yon[c];
    ssp_yon_re <= yon[c][0][17:0];
    ssp_yon_im <= yon[c][1][17:0];
    sync_loop_clear <= has_clear[c];
    sync_freq_load <= has_load[c];
    sync_freq_word <= load_word[c];
  endtask

  function automatic void check_outputs(int c);
    if (nco_valid) begin
      if (out_seen >= out_count) report($sformatf("clock %0d: unexpected sample", c));
      else begin
        automatic int e[5] = out_row[out_seen];
        if (e[0] == c && $signed(nco_i) == e[1] && $signed(nco_q) == e[2] && nco_sym_phase == e[3] &&
            nco_parity == e[4])
          passed++;
        else
          report($sformatf("output %0d: expected clock %0d (%0d %0d %0d %0d), seen clock %0d (%0d %0d %0d %0d)",
                           out_seen, e[0], e[1], e[2], e[3], e[4], c, $signed(nco_i), $signed(nco_q),
                           nco_sym_phase, nco_parity));
      end
      out_seen++;
    end
    if ($signed(nco_freq) != freq_at[c])
      report($sformatf("clock %0d: nco_freq expected %0d, seen %0d", c, freq_at[c], $signed(nco_freq)));
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      check_outputs(cycle);
      if (cycle + 1 < MAX_CLOCKS) set_inputs(cycle + 1);
    end
  end

  initial begin
    rst_n = 1'b0;
    void'($value$plusargs("cases=%s", cases));
    load_case();
    set_inputs(0);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    wait (cycle == last_clock + 40);
    @(posedge clk);

    if (out_seen < out_count) begin
      failed += out_count - out_seen;
      $display("MISMATCH %0d of %0d samples never came", out_count - out_seen, out_count);
    end
    if (prints > MAX_PRINTS) $display("(%0d more mismatches not shown)", prints - MAX_PRINTS);
    // Each value change that matched throughout counts once
    if (failed == 0) passed += freq_changes;
    $display("cycles: %0d", watchdog_cycles);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("tb_x_nco: %0d mismatches", failed);
    $finish;
  end

endmodule
