// ============================================================================
// pcpm_tb.sv : top-level testbench, test chosen by +TEST
// ============================================================================

`timescale 1ns / 1ps

`ifndef SAMPLE_W
`define SAMPLE_W 16
`endif

module pcpm_tb;

  import pcpm_tb_pkg::*;

  parameter int SAMPLE_W = `SAMPLE_W;

  // ==========================================================================
  // Clock, reset and interfaces
  // ==========================================================================
  logic clk = 1'b0;
  // Starts high so that the assertion at time zero is a falling edge in
  // every simulator, also when the model starts from a random state
  logic rst_n = 1'b1;
  longint unsigned cycle;

  always #(pcpm_clock_period / 2.0) clk = ~clk;
  always @(negedge clk) cycle++;

  pcpm_axis_if #(.DATA_W(32)) s_axis (.clk(clk));
  pcpm_axis_if #(.DATA_W(8))  m_axis (.clk(clk));
  pcpm_apb_if                 apb    (.clk(clk));
  wire                        irq;

  // ==========================================================================
  // Design under test
  // ==========================================================================
`ifdef PCPM_GATE
  // The netlist is built at the default sample width and has no parameters
  pcpm_top u_dut (
`else
  pcpm_top #(
      .SAMPLE_W (SAMPLE_W)
  ) u_dut (
`endif
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axis_tvalid (s_axis.tvalid),
      .s_axis_tready (s_axis.tready),
      .s_axis_tdata  (s_axis.tdata),
      .m_axis_tvalid (m_axis.tvalid),
      .m_axis_tready (m_axis.tready),
      .m_axis_tdata  (m_axis.tdata),
      .m_axis_tuser  (m_axis.tuser),
      .m_axis_tlast  (m_axis.tlast),
      .psel          (apb.psel),
      .penable       (apb.penable),
      .pwrite        (apb.pwrite),
      .paddr         (apb.paddr),
      .pwdata        (apb.pwdata),
      .pstrb         (apb.pstrb),
      .pprot         (apb.pprot),
      .prdata        (apb.prdata),
      .pready        (apb.pready),
      .pslverr       (apb.pslverr),
      .irq           (irq)
  );

  pcpm_tb_binds u_binds ();

  // ==========================================================================
  // Environment
  // ==========================================================================
  pcpm_rng              rng;
  pcpm_rng              sink_rng;
  pcpm_frame_gen        frames;
  pcpm_cpm_tx           tx;
  pcpm_channel          channel;
  pcpm_frame_scoreboard scoreboard;
  pcpm_axis_source      source;
  pcpm_axis_sink        sink;
  pcpm_reg_model        model;
  pcpm_apb_host         host;

  string                test_name;
  longint unsigned      seed;
  longint unsigned      watchdog_cycles = 2_000_000;

  `include "pcpm_tb_tasks.svh"
  `include "pcpm_test_regs.svh"
  `include "pcpm_test_commit.svh"
  `include "pcpm_test_resets.svh"
  `include "pcpm_test_e2e.svh"
  `include "pcpm_test_accept.svh"
  `include "pcpm_test_ber.svh"
  `include "pcpm_test_qm.svh"
  `include "pcpm_test_cap.svh"
  `include "pcpm_test_limits.svh"
  `include "pcpm_test_coast.svh"
  `include "pcpm_test_rules.svh"
  `include "pcpm_test_collide.svh"
`ifndef PCPM_GATE
  `include "pcpm_test_acq.svh"
  `include "pcpm_test_defects.svh"
`endif

  // ==========================================================================
  // Test selection
  // ==========================================================================
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "regs";
    // The seed is never drawn from the simulator, whose generator differs
    // from one simulator to the next
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($value$plusargs("WATCHDOG=%d", watchdog_cycles));
    note($sformatf("test %s, seed %0d, SAMPLE_W %0d", test_name, seed, SAMPLE_W));

    build_env();
    rst_n = 1'b0;
    host.drive_idle();
    source.drive_idle();
    m_axis.tready = 1'b0;
    fork
      source.run();
      sink.run();
      watchdog();
    join_none
    if ($test$plusargs("TRACE_SYMBOLS")) begin
      fork
        trace_symbols();
      join_none
    end
    if ($test$plusargs("TRACE_HOLD")) begin
      fork
        trace_hold();
      join_none
    end

    case (test_name)
      "regs":         test_regs();
      "commit":       test_commit();
      "resets":       test_resets();
      "e2e_idx0":     test_e2e_index(0);
      "e2e_idx1":     test_e2e_index(1);
      "e2e_idx2":     test_e2e_index(2);
      "e2e_top_rate": test_e2e_top_rate();
      "e2e_low_rate": test_e2e_low_rate();
      "e2e_gaps":     test_e2e_gaps();
      "limits":       test_limits();
      "e2e_stall":    test_e2e_stall();
      "e2e_resets":   test_e2e_resets();
      "e2e_impair":   test_e2e_impair();
      "e2e_dropout":  test_e2e_dropout();
      "e2e_noise":    test_e2e_noise();
      "e2e_reconfig": test_e2e_reconfig();
      "e2e_trellis":  test_e2e_trellis();
      "e2e_level":    test_e2e_level();
      "e2e_hold":     test_e2e_hold();
      "frame_bound":  test_frame_bound();
      "unframed_step": test_unframed_step();
      "ber":          test_ber();
      "qm_pn":        test_qm_pn();
      "qm_pn_ber":    test_qm_pn_ber();
      "qm_pn_loss":   test_qm_pn_loss();
      "qm_pn_invert": test_qm_pn_invert();
      "qm_pn_threshold": test_qm_pn_threshold();
      "qm_pn_resync": test_qm_pn_resync();
      "pn_hold":      test_pn_hold();
      "qm_ebn0":      test_qm_ebn0();
      "cap_post":     test_cap_post();
      "cap_trigger":  test_cap_trigger();
      "cap_reads":    test_cap_reads();
      "cap_rsmp":     test_cap_rsmp();
      "accept_commit":    test_accept_commit();
      "accept_patterns":  test_accept_patterns();
      "accept_emulate":   test_accept_emulate_periodic();
      "accept_emulate_random": test_accept_emulate_random();
      "accept_cold":      test_accept_cold();
      "coast":            test_coast();
      "coast_fill_hold":  test_coast_fill_hold();
      "blank_dropout":    test_blank_dropout();
      "state_actions":    test_state_actions();
      "fifo_edges":       test_fifo_edges();
      "frame_rule":       test_frame_rule();
      "commit_timeout":   test_commit_timeout();
      "soft_stall":       test_soft_stall();
      "sync_errors":      test_sync_errors();
      "nocheck_copy":     test_nocheck_copy();
      "cap_soft":         test_cap_soft();
      "collide":          test_collide();
`ifndef PCPM_GATE
      "acq":          test_acq();
      "relock":       test_relock();
      "acq_noise":    test_acq_noise();
      "ratio":        test_ratio();
      "in_dc_write":  test_in_dc_write();
      "badin_filed":  test_badin_filed();
`endif
      default:        check(0, $sformatf("unknown test %s", test_name));
    endcase
    finish_test();
  end

endmodule
