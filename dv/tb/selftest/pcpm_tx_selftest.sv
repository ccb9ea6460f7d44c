// ============================================================================
// pcpm_tx_selftest.sv : transmitter phase against direct pulse integration
// ============================================================================
// The reference sums 2 pi h_i alpha_i q(t - iT) over every symbol sent,
// with q(t) integrated numerically from the 3RC frequency pulse.

`timescale 1ns / 1ps

module pcpm_tx_selftest;

  import pcpm_tb_pkg::*;

  localparam int STEPS = 2000;

  real q_grid[3*STEPS+1];

  function automatic real g_pulse(real t);
    if (t < 0.0 || t > 3.0) return 0.0;
    return (1.0 - $cos(2.0 * pcpm_pi * t / 3.0)) / 6.0;
  endfunction

  // Trapezoid integral of g on a fine grid
  function automatic void build_q();
    real dt = 1.0 / STEPS;
    q_grid[0] = 0.0;
    for (int i = 1; i <= 3 * STEPS; i++)
      q_grid[i] = q_grid[i-1] + 0.5 * dt * (g_pulse((i - 1) * dt) + g_pulse(i * dt));
  endfunction

  function automatic real q_reference(real t);
    real scaled;
    int  index;
    if (t <= 0.0) return 0.0;
    if (t >= 3.0) return q_grid[3*STEPS];
    scaled = t * STEPS;
    index  = $rtoi(scaled);
    return q_grid[index] + (scaled - index) * (q_grid[index+1] - q_grid[index]);
  endfunction

  function automatic real wrap(real angle);
    while (angle > pcpm_pi)   angle -= 2.0 * pcpm_pi;
    while (angle <= -pcpm_pi) angle += 2.0 * pcpm_pi;
    return angle;
  endfunction

  task automatic run_case(int pair, real sps, bit [7:0] bit_map, real ppm);
    pcpm_frame_gen frames = new();
    pcpm_cpm_tx    tx     = new(frames);
    real           i_value;
    real           q_value;
    real           worst = 0.0;
    real           step  = (1.0 + ppm * 1.0e-6) / sps;
    int            k[$];
    int            alpha[$];
    int            samples = $rtoi(400 * sps);

    frames.frame_len = 256;
    tx.set_index_pair(2'(pair));
    tx.sps          = sps;
    tx.bit_map      = bit_map;
    tx.clock_ppm    = ppm;
    tx.keep_symbols = 1;
    tx.restart();

    for (int n = 0; n < samples; n++) begin
      real t = n * step;
      real reference = 0.0;
      real error;
      tx.next_sample(i_value, q_value);
      while (alpha.size() < tx.symbol_log.size()) begin
        int s = alpha.size();
        alpha.push_back(2 * tx.symbol_log[s] - 3);
        k.push_back((s % 2 == 0) ? tx.k0 : tx.k1);
      end
      for (int s = 0; s < alpha.size(); s++)
        reference += 2.0 * pcpm_pi * k[s] / 16.0 * alpha[s] * q_reference(t - s);
      error = wrap($atan2(q_value, i_value) - reference);
      if (error < 0) error = -error;
      if (error > worst) worst = error;
    end

    check(worst < 1.0e-4, $sformatf("pair %0d, %.3f sps, map %02x, %.0f ppm: worst phase error %.2e rad",
                                    pair, sps, bit_map, ppm, worst));
    note($sformatf("pair %0d, %.3f sps, map %02x, %.0f ppm: worst phase error %.2e rad over %0d samples",
                   pair, sps, bit_map, ppm, worst, samples));
  endtask

  task automatic check_bits();
    pcpm_frame_gen frames = new();
    pcpm_cpm_tx    tx     = new(frames);
    pcpm_frame_gen copy   = new();
    bit            sent[$];
    real           i_value;
    real           q_value;
    int            errors = 0;

    frames.frame_len = 512;
    copy.frame_len   = 512;
    tx.bit_map       = 8'h1B;
    tx.keep_symbols  = 1;
    tx.restart();
    repeat (4000) tx.next_sample(i_value, q_value);

    // Symbol U carries the dibit held in BIT_MAP[2U+1:2U]
    foreach (tx.symbol_log[s]) begin
      bit [1:0] dibit = tx.bit_map[2*tx.symbol_log[s] +: 2];
      bit [1:0] wanted;
      wanted[1] = copy.next_bit();
      wanted[0] = copy.next_bit();
      if (dibit != wanted) errors++;
    end
    check(errors == 0, $sformatf("%0d symbols carry the wrong dibit", errors));
    check(frames.frames[0][0] == 8'hFE && frames.frames[0][1] == 8'h6B &&
          frames.frames[0][2] == 8'h28 && frames.frames[0][3] == 8'h40, "frame starts with the sync word");
  endtask

  task automatic check_channel();
    pcpm_frame_gen frames  = new();
    pcpm_cpm_tx    tx      = new(frames);
    pcpm_rng       rng     = new(3);
    pcpm_channel   channel = new(tx, rng);
    real           i_value;
    real           q_value;
    real           power   = 0.0;
    real           sigma;
    bit [31:0]     word;
    int            count   = 20000;

    // Noise power against Eb/N0
    tx.sps           = 5.0;
    channel.noise_on = 1;
    channel.ebn0_db  = 6.0;
    tx.amplitude     = 0.0;
    sigma            = $sqrt(0.25 * 5.0 / (2.0 * 2.0 * $pow(10.0, 0.6)));
    tx.amplitude     = 0.5;
    for (int n = 0; n < count; n++) begin
      channel.next_sample(i_value, q_value);
      power += (i_value - 0.0) * (i_value - 0.0);
    end
    // Signal I has mean square A^2/2, so the noise share is the rest
    power = power / count - 0.125;
    check(power > 0.9 * sigma * sigma && power < 1.1 * sigma * sigma,
          $sformatf("noise variance %.5f, expected %.5f", power, sigma * sigma));

    // Clipping fraction, with noise
    channel.noise_on      = 1;
    channel.ebn0_db       = 10.0;
    channel.clip_fraction = 0.10;
    channel.clipped_count = 0;
    for (int n = 0; n < count; n++) channel.next_sample(i_value, q_value);
    check(channel.clipped_count > 0.08 * count && channel.clipped_count < 0.12 * count,
          $sformatf("%0d of %0d samples clipped", channel.clipped_count, count));

    // Quantization and packing
    channel.sample_w = 12;
    word = channel.pack(channel.quantize(0.5), channel.quantize(-1.0));
    check(word == {16'h8000, 16'h4000}, $sformatf("12-bit pack of (0.5, -1.0) gave %08x", word));
    channel.sample_w = 16;
    word = channel.pack(channel.quantize(1.5), channel.quantize(-0.25));
    check(word == {16'hE000, 16'h7FFF}, $sformatf("16-bit pack of (1.5, -0.25) gave %08x", word));
  endtask

  initial begin
    build_q();
    run_case(0, 5.0,   8'hE4, 0.0);
    run_case(1, 4.0,   8'hE4, 100.0);
    run_case(2, 4.37,  8'h1B, -100.0);
    run_case(0, 7.123, 8'h4E, 0.0);
    run_case(2, 100.0, 8'hE4, 0.0);
    check_bits();
    check_channel();
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    if (checks_failed > 0) $fatal(1, "transmitter self-test failed");
    $finish;
  end

endmodule
