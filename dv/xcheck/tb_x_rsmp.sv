// ============================================================================
// tb_x_rsmp.sv : resampler against the reference model streams
// ============================================================================

`timescale 1ns / 1ps

module tb_x_rsmp;

  // ==========================================================================
  // Random numbers
  // ==========================================================================
  // xorshift32 seeded from +SEED, as the top-level testbench takes it, so
  // that every simulator draws the same stimulus
  int unsigned rng_state = seeded_state(32'h1F83_D9AB);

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

  localparam int MAX_OUTPUTS = 8192;
  localparam int DRAIN_CLOCKS = 64;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic        clk = 1'b0;
  logic        rst_n;
  logic [ 6:0] reg_cic_factor = 7'd1;
  logic [ 1:0] reg_hb_mode = '0;
  logic [31:0] reg_farrow_step = 32'h4000_0000;
  logic        reg_commit_acq = 1'b0;
  logic [25:0] sync_timing_corr = '0;
  logic        sync_slip = 1'b0;
  logic        in_valid = 1'b0;
  logic [15:0] in_i = '0;
  logic [15:0] in_q = '0;

  logic        rsmp_valid;
  logic [15:0] rsmp_i;
  logic [15:0] rsmp_q;
  logic [ 1:0] rsmp_sym_phase;
  logic        rsmp_parity;
  logic        rsmp_sym_start;

  always #0.87 clk = ~clk;

  // Cycle watchdog, well above the clocks of the longest vector set
  localparam longint WATCHDOG_CYCLES = 64'd2_000_000;
  longint watchdog_cycles = 0;

  always @(posedge clk) begin
    watchdog_cycles <= watchdog_cycles + 1;
    if (watchdog_cycles >= WATCHDOG_CYCLES)
      $fatal(1, "tb_x_rsmp: cycle watchdog at %0d cycles", watchdog_cycles);
  end

  // blank marks, not part of the model streams
  logic        in_blank = 1'b0;
  logic        rsmp_blank;

  pcpm_rsmp dut (.*);

  // ==========================================================================
  // Expected stream
  // ==========================================================================
  int expected [MAX_OUTPUTS][6];
  int output_count = 0;

  string cases = "dv/tests/cases/rsmp/";
  int passed = 0;
  int failed = 0;
  int seen = 0;

  function automatic int open_case(string name);
    int fd = $fopen({cases, name}, "r");
    if (fd == 0) $fatal(1, "cannot open %s%s", cases, name);
    return fd;
  endfunction

  task automatic load_expected();
    string line;
    int fd, v[6];
    fd = open_case("rsmp_out.txt");
    while ($fgets(line, fd)) begin
      if (line.len() < 2 || line[0] == "#") continue;
      void'($sscanf(line, "%d %d %d %d %d %d", v[0], v[1], v[2], v[3], v[4], v[5]));
      expected[output_count] = v;
      output_count++;
    end
    $fclose(fd);
  endtask

  always @(posedge clk) begin
    if (rst_n && rsmp_valid) begin
      if (seen >= output_count) begin
        failed++;
        $display("MISMATCH unexpected output %0d", seen);
      end else begin
        automatic int e[6] = expected[seen];
        if ($signed(rsmp_i) == e[1] && $signed(rsmp_q) == e[2] && rsmp_sym_phase == e[3] && rsmp_parity == e[4] &&
            rsmp_sym_start == e[5])
          passed++;
        else begin
          failed++;
          if (failed <= 20)
            $display("MISMATCH output %0d (input line %0d): expected %0d %0d phase %0d parity %0d start %0d, seen %0d %0d phase %0d parity %0d start %0d",
                     seen, e[0], e[1], e[2], e[3], e[4], e[5], $signed(rsmp_i), $signed(rsmp_q), rsmp_sym_phase,
                     rsmp_parity, rsmp_sym_start);
        end
      end
      seen++;
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  task automatic idle(int clocks);
    repeat (clocks) @(posedge clk);
  endtask

  // Commits and slips wait for the pipeline to drain, because the model
  // applies them between two input samples.
  task automatic drive_inputs();
    string line, code;
    int fd, a, b, c;
    fd = open_case("rsmp_in.txt");
    while ($fgets(line, fd)) begin
      if (line.len() < 2 || line[0] == "#") continue;
      void'($sscanf(line, "%s %d %d %d", code, a, b, c));
      case (code)
        "C": begin
          idle(DRAIN_CLOCKS);
          reg_cic_factor <= a[6:0];
          reg_hb_mode <= b[1:0];
          reg_farrow_step <= c;
          reg_commit_acq <= 1'b1;
          @(posedge clk);
          reg_commit_acq <= 1'b0;
          idle(4);
        end
        "L": begin
          idle(DRAIN_CLOCKS);
          sync_slip <= 1'b1;
          @(posedge clk);
          sync_slip <= 1'b0;
          idle(1);
        end
        "S": begin
          in_valid <= 1'b1;
          in_i <= a[15:0];
          in_q <= b[15:0];
          @(posedge clk);
          in_valid <= 1'b0;
          idle(3 + rng_range(0, 2));
        end
        default: $fatal(1, "unknown input line %s", line);
      endcase
    end
    $fclose(fd);
  endtask

  initial begin
    rst_n = 1'b0;
    void'($value$plusargs("cases=%s", cases));
    load_expected();
    idle(5);
    rst_n <= 1'b1;
    idle(5);
    drive_inputs();
    idle(DRAIN_CLOCKS);

    if (seen < output_count) begin
      failed += output_count - seen;
      $display("MISMATCH %0d of %0d outputs never came", output_count - seen, output_count);
    end
    $display("cycles: %0d", watchdog_cycles);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("tb_x_rsmp: %0d mismatches", failed);
    $finish;
  end

endmodule
