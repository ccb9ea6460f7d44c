// ============================================================================
// tb_x_in.sv : input conditioner against the reference model streams
// ============================================================================

`timescale 1ns / 1ps

`ifndef SAMPLE_W
`define SAMPLE_W 16
`endif

module tb_x_in;

  // ==========================================================================
  // Random numbers
  // ==========================================================================
  // xorshift32 seeded from +SEED, as the top-level testbench takes it, so
  // that every simulator draws the same stimulus
  int unsigned rng_state = seeded_state(32'h510E_527F);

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

`include "pcpm_regs.vh"

  localparam int SAMPLE_W = `SAMPLE_W;
  localparam int MAX_SAMPLES = 32768;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic        clk = 1'b0;
  logic        rst_n;
  logic        s_axis_tvalid = 1'b0;
  logic        s_axis_tready;
  logic [31:0] s_axis_tdata = '0;
  logic [ 4:0] reg_dc_shift = PCPM_R_IN_DC[4:0];
  logic        reg_dc_enable = PCPM_R_IN_DC[8];
  logic [15:0] reg_agc_ref = PCPM_R_IN_AGC[15:0];
  logic [ 3:0] reg_agc_attack = PCPM_R_IN_AGC[19:16];
  logic [ 3:0] reg_agc_decay = PCPM_R_IN_AGC[23:20];
  logic        reg_agc_enable = PCPM_R_IN_AGC[24];
  logic [ 7:0] reg_imp_mult = PCPM_R_IN_IMP[7:0];
  logic [ 7:0] reg_imp_hold = PCPM_R_IN_IMP[15:8];
  logic [ 7:0] reg_imp_max_run = PCPM_R_IN_IMP[23:16];
  logic        reg_imp_enable = PCPM_R_IN_IMP[24];
  logic [15:0] reg_imp_lockout = PCPM_R_IN_LOCKOUT[15:0];
  logic [ 7:0] reg_clip_run = '0;
  logic        reg_clip_enable = 1'b0;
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

  // Cycle watchdog, well above the clocks of the longest vector set
  localparam longint WATCHDOG_CYCLES = 64'd2_000_000;
  longint watchdog_cycles = 0;

  always @(posedge clk) begin
    watchdog_cycles <= watchdog_cycles + 1;
    if (watchdog_cycles >= WATCHDOG_CYCLES)
      $fatal(1, "tb_x_in: cycle watchdog at %0d cycles", watchdog_cycles);
  end

  pcpm_in #(.SAMPLE_W(SAMPLE_W)) dut (.*);

  // ==========================================================================
  // Case files
  // ==========================================================================
  logic [31:0] word [MAX_SAMPLES];
  logic [ 3:0] flags [MAX_SAMPLES];
  logic        clip_enable [MAX_SAMPLES];
  logic [ 7:0] clip_run [MAX_SAMPLES];
  int          expected [MAX_SAMPLES][8];
  int          input_count = 0;
  int          output_count = 0;

  string cases = "dv/tests/cases/in/";
  int passed = 0;
  int failed = 0;
  int seen = 0;

  function automatic int open_case(string name);
    int fd = $fopen({cases, name}, "r");
    if (fd == 0) $fatal(1, "cannot open %s%s", cases, name);
    return fd;
  endfunction

  task automatic load_case();
    string line, prefix;
    int fd, width, v[8], fields;
    logic [31:0] tdata;
    prefix = $sformatf("in_w%0d", SAMPLE_W);

    fd = open_case({prefix, "_in.txt"});
    while ($fgets(line, fd)) begin
      if (line.len() < 2 || line[0] == "#") continue;
      if (line[0] == "W") begin
        void'($sscanf(line, "W %d", width));
        if (width != SAMPLE_W) $fatal(1, "case is for width %0d, testbench built for %0d", width, SAMPLE_W);
        continue;
      end
      fields = $sscanf(line, "%h %d %d %d %d %d %d", tdata, v[0], v[1], v[2], v[3], v[4], v[5]);
      if (fields != 7) $fatal(1, "%s_in.txt: 7 fields expected: %s", prefix, line);
      word[input_count] = tdata;
      flags[input_count] = {v[0][0], v[1][0], v[2][0], v[3][0]};
      clip_enable[input_count] = v[4][0];
      clip_run[input_count] = v[5][7:0];
      input_count++;
    end
    $fclose(fd);

    fd = open_case({prefix, "_out.txt"});
    while ($fgets(line, fd)) begin
      if (line.len() < 2 || line[0] == "#") continue;
      void'($sscanf(line, "%d %d %d %d %d %d %d %d", v[0], v[1], v[2], v[3], v[4], v[5], v[6], v[7]));
      expected[output_count] = v;
      output_count++;
    end
    $fclose(fd);
  endtask

  // ==========================================================================
  // Output check
  // ==========================================================================
  always @(posedge clk) begin
    if (rst_n && in_valid) begin
      automatic int got[8] = '{$signed(in_i), $signed(in_q), in_blank, in_ev_impulse, in_agc_gain, $signed(in_dc_i),
                               $signed(in_dc_q), in_blanking};
      if (seen >= output_count) begin
        failed++;
        $display("MISMATCH unexpected output %0d", seen);
      end else if (got == expected[seen] && in_ev_blanked == in_blank) passed++;
      else begin
        failed++;
        if (failed <= 20) begin
          automatic int e[8] = expected[seen];
          $display("MISMATCH sample %0d: expected i %0d q %0d blank %0d impulse %0d gain %0d dc %0d %0d blanking %0d",
                   seen, e[0], e[1], e[2], e[3], e[4], e[5], e[6], e[7]);
          $display("         seen i %0d q %0d blank %0d impulse %0d gain %0d dc %0d %0d blanking %0d, blanked %0d",
                   got[0], got[1], got[2], got[3], got[4], got[5], got[6], got[7], in_ev_blanked);
        end
      end
      seen++;
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // The source idles at random, so transfers come from every spacing the
  // port allows, the tightest included.
  //
  // tvalid is written at most once per time step. Verilator 5.052 commits
  // two nonblocking writes of one variable from one process in the order of
  // their text, not of their execution, so a drop at the end of the loop
  // body followed by a raise at its top leaves tvalid low.
  initial begin
    rst_n = 1'b0;
    void'($value$plusargs("cases=%s", cases));
    load_case();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    for (int n = 0; n < input_count; n++) begin
      if (rng_range(0, 3) == 0) begin
        s_axis_tvalid <= 1'b0;
        repeat (rng_range(1, 6)) @(posedge clk);
      end
      s_axis_tvalid <= 1'b1;
      s_axis_tdata <= word[n];
      {sync_dc_freeze, reg_dc_enable, reg_imp_enable, reg_agc_enable} <= flags[n];
      reg_clip_enable <= clip_enable[n];
      reg_clip_run <= clip_run[n];
      @(negedge clk);
      while (!s_axis_tready) @(negedge clk);
      @(posedge clk);
    end
    s_axis_tvalid <= 1'b0;
    repeat (20) @(posedge clk);

    if (seen < output_count) begin
      failed += output_count - seen;
      $display("MISMATCH %0d of %0d outputs never came", output_count - seen, output_count);
    end
    $display("cycles: %0d", watchdog_cycles);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("tb_x_in: %0d mismatches", failed);
    $finish;
  end

endmodule
