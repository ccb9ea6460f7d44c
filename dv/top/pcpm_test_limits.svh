// ============================================================================
// pcpm_test_limits.svh : symbol rate and clock limits of the input
// ============================================================================

// Top rate at exactly 4 samples per symbol, with s_axis_tvalid gaps of 200
// and 1,000 clocks from the first sample on, through the acquisition and
// tracking. +PPM, +OFFSET and +PAIR set the clock error, the carrier offset
// and the index pair of the row. The symbol checker of the top fails the run on a symbol lost
// before the trellis, and the counters must show no overrun.
task automatic test_limits();
  pcpm_link_t link = default_link();
  int unsigned pair = 0;
  void'($value$plusargs("PAIR=%d", pair));
  link.index_pair         = 2'(pair);
  link.clocks_per_symbol  = 20.0;
  link.samples_per_symbol = 4.0;
  link.frames_wanted      = 10;
  link.spare_frames       = 4;
  seed_payload_start();

  // gaps every 9,000 samples over the whole run
  for (int g = 0; g < 8; g++) begin
    source.add_gap(3000 + g * 9000, 200);
    source.add_gap(7000 + g * 9000, 1000);
  end

  run_link(link);
  check(source.max_backlog >= 150, $sformatf("gaps built a backlog of %0d samples", source.max_backlog));
endtask
