// ============================================================================
// pcpm_tb_pkg.sv : testbench models, drivers and scoreboard
// ============================================================================

`timescale 1ns / 1ps

package pcpm_tb_pkg;

  `include "pcpm_defs.vh"
  `include "pcpm_regs.vh"

  localparam real pcpm_pi           = 3.14159265358979323846;
  localparam real pcpm_clock_period = 1.739;   // ns

  // ==========================================================================
  // Pass and fail count
  // ==========================================================================
  int unsigned checks_passed;
  int unsigned checks_failed;
  int unsigned max_reports = 50;

  function automatic void check(bit condition, string text);
    if (condition) begin
      checks_passed++;
    end else begin
      checks_failed++;
      if (checks_failed <= max_reports) $display("[%0t] ERROR: %s", $time, text);
    end
  endfunction

  function automatic void note(string text);
    $display("[%0t] %s", $time, text);
  endfunction

  `include "pcpm_rng.svh"
  `include "pcpm_frames.svh"
  `include "pcpm_pn_source.svh"
  `include "pcpm_cpm_tx.svh"
  `include "pcpm_channel.svh"
  `include "pcpm_reg_model.svh"
  `include "pcpm_apb_host.svh"
  `include "pcpm_axis_source.svh"
  `include "pcpm_axis_sink.svh"

endpackage
