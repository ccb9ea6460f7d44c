// ============================================================================
// pcpm_nco_chk.sv : NCO integrator and latency assertions
// ============================================================================

module pcpm_nco_chk (
    input logic               clk,
    input logic               rst_n,
    input logic               nco_clear,
    input logic               sync_freq_hold,
    input logic               sync_freq_load,
    input logic               rsmp_valid,
    input logic               nco_valid,
    input logic               nco_pll_add,
    input logic               nco_fll_add,
    input logic signed [34:0] nco_pll_term,
    input logic signed [34:0] nco_fll_term,
    input logic signed [31:0] nco_freq_int,
    input logic        [31:0] nco_phase_acc,
    input logic        [31:0] nco_phase_ofs
);

  localparam int LATENCY = 6;

  // Frequency integrator saturates
  wire signed [35:0] chk_step = nco_pll_term + nco_fll_term;
  wire               chk_add = nco_pll_add || nco_fll_add;

  property p_freq_up;
    @(posedge clk) disable iff (!rst_n)
      chk_add && !sync_freq_load && !nco_clear && chk_step >= 0
      |=> nco_freq_int >= $past(
        nco_freq_int
    );
  endproperty
  a_freq_up :
  assert property (p_freq_up)
  else $error("frequency integrator wrapped upward");

  property p_freq_down;
    @(posedge clk) disable iff (!rst_n)
      chk_add && !sync_freq_load && !nco_clear && chk_step < 0
      |=> nco_freq_int <= $past(
        nco_freq_int
    );
  endproperty
  a_freq_down :
  assert property (p_freq_down)
  else $error("frequency integrator wrapped downward");

  // Hold and clear. The FLL is not held.
  a_freq_hold :
  assert property (
    @(posedge clk) disable iff (!rst_n)
      sync_freq_hold && !nco_fll_add && !nco_clear && !sync_freq_load |=> nco_freq_int == $past(
      nco_freq_int
  ))
  else $error("frequency integrator moved while held");

  a_clear :
  assert property (
    @(posedge clk) disable iff (!rst_n)
      nco_clear |=> nco_freq_int == 0 && nco_phase_acc == 0 && nco_phase_ofs == 0)
  else $error("loop clear left state behind");

  // Fixed latency
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) rsmp_valid |-> ##LATENCY nco_valid)
  else $error("derotated sample missing after the fixed latency");

  a_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) nco_valid |-> $past(rsmp_valid, LATENCY))
  else $error("derotated sample without an input sample");

endmodule

module pcpm_nco_cov (
    input logic               clk,
    input logic               rst_n,
    input logic               nco_clear,
    input logic               sync_freq_hold,
    input logic               sync_freq_load,
    input logic               nco_pll_add,
    input logic               nco_fll_add,
    input logic signed [34:0] nco_freq_sum_s2,
    input logic               rsmp_valid,
    input logic        [ 1:0] reg_index_pair
);

  localparam logic signed [34:0] FREQ_MAX = 35'sh0_7FFF_FFFF;
  localparam logic signed [34:0] FREQ_MIN = -35'sh0_8000_0000;

  logic integrate;

  assign integrate = (nco_pll_add || nco_fll_add) && !sync_freq_load && !nco_clear;

  // Test plan cover points
  c_nco_load :
  cover property (@(posedge clk) disable iff (!rst_n) sync_freq_load && !sync_freq_hold);

  c_nco_load_hold :
  cover property (@(posedge clk) disable iff (!rst_n) sync_freq_load && sync_freq_hold);

  c_nco_int_max :
  cover property (@(posedge clk) disable iff (!rst_n) integrate && nco_freq_sum_s2 > FREQ_MAX);

  c_nco_int_min :
  cover property (@(posedge clk) disable iff (!rst_n) integrate && nco_freq_sum_s2 < FREQ_MIN);

  // Index pairs {4/16,5/16}, {5/16,6/16} and {9/16,10/16}
  c_nco_ramp_4_5 :
  cover property (@(posedge clk) disable iff (!rst_n) rsmp_valid && reg_index_pair == 2'd0);

  c_nco_ramp_5_6 :
  cover property (@(posedge clk) disable iff (!rst_n) rsmp_valid && reg_index_pair == 2'd1);

  c_nco_ramp_9_10 :
  cover property (@(posedge clk) disable iff (!rst_n) rsmp_valid && reg_index_pair == 2'd2);

endmodule

bind pcpm_nco pcpm_nco_chk u_nco_chk (.*);
bind pcpm_nco pcpm_nco_cov u_nco_cov (.*);
