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

// ============================================================================
// Frequency integrator from the ports, twin of the formal proof
// ============================================================================
module pcpm_nco_freq_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [ 4:0] reg_pll_ki_acq,
    input logic [ 4:0] reg_pll_ki_trk,
    input logic [ 2:0] reg_tent_depth,
    input logic        reg_commit_acq,
    input logic        sync_pll_en,
    input logic        sync_gear,
    input logic        sync_freq_hold,
    input logic        sync_loop_clear,
    input logic        sync_freq_load,
    input logic [31:0] sync_freq_word,
    input logic [ 4:0] reg_fll_shift,
    input logic        reg_fll_enable,
    input logic        sync_fll_en,
    input logic        srch_inc_valid,
    input logic [19:0] srch_fll_inc,
    input logic [ 8:0] sync_scale_mant,
    input logic [ 1:0] sync_scale_exp,
    input logic        ssp_dec_valid,
    input logic [17:0] ssp_yon_re,
    input logic [17:0] ssp_yon_im,
    input logic [31:0] nco_freq
);

  localparam logic signed [34:0] FREQ_MAX = 35'sh0_7FFF_FFFF;
  localparam logic signed [34:0] FREQ_MIN = -35'sh0_8000_0000;

  // increments of a strobe
  wire                clear = sync_loop_clear || reg_commit_acq;
  logic signed [15:0] pll_err;
  logic signed [31:0] pll_scaled;
  logic        [ 5:0] ki_deep;
  logic        [ 4:0] ki;
  logic signed [31:0] pll_inc;
  logic signed [33:0] fll_inc;

  // integral shift of the gear steps, every 64 updates in TRACK: one on
  // the first two steps, two after
  logic [5:0] gear_count;
  logic [1:0] gear_taken;
  logic [4:0] gear_ki;
  logic [4:0] ki_acq;
  logic [5:0] stride;

  always_comb begin
    ki_deep = 6'(reg_pll_ki_acq) + 6'd2;
    if (reg_tent_depth >= 3'd3) ki_acq = ki_deep[5] ? 5'd31 : ki_deep[4:0];
    else ki_acq = reg_pll_ki_acq;
    stride = (gear_taken < 2'd2) ? 6'd1 : 6'd2;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gear_count <= 6'd0;
      gear_taken <= 2'd0;
      gear_ki    <= 5'd0;
    end else if (!sync_gear) begin
      gear_count <= 6'd63;
      gear_taken <= 2'd0;
      gear_ki    <= ki_acq;
    end else if (ssp_dec_valid && sync_pll_en) begin
      gear_count <= gear_count + 6'd1;
      if (gear_count == 6'd63 && gear_taken != 2'd2) gear_taken <= gear_taken + 2'd1;
      if (gear_count == 6'd63 && gear_ki < reg_pll_ki_trk)
        gear_ki <= (6'(gear_ki) + stride > 6'(reg_pll_ki_trk)) ? reg_pll_ki_trk : 5'(6'(gear_ki) + stride);
      else if (gear_count == 6'd63 && gear_ki > reg_pll_ki_trk)
        gear_ki <= (6'(gear_ki) < 6'(reg_pll_ki_trk) + stride) ? reg_pll_ki_trk : 5'(6'(gear_ki) - stride);
    end
  end

  always_comb begin
    pll_scaled = (32'($signed(ssp_yon_im)) * 32'($signed({1'b0, sync_scale_mant}))) >>> (4'd8 - 4'(sync_scale_exp));
    if ($signed(ssp_yon_re) < 0) pll_err = ssp_yon_im[17] ? -16'sd32767 : 16'sd32767;
    else if (pll_scaled > 32'sd32767) pll_err = 16'sd32767;
    else if (pll_scaled < -32'sd32767) pll_err = -16'sd32767;
    else pll_err = pll_scaled[15:0];
    ki = sync_gear ? gear_ki : ki_acq;
    pll_inc = (32'(pll_err) <<< 14) >>> ki;
    fll_inc = (34'($signed(srch_fll_inc)) <<< 14) >>> reg_fll_shift;
  end

  // PLL increments reach F three clocks after the strobe, FLL ones two
  logic        [ 2:0] pll_due;
  logic signed [31:0] pll_val [3];
  logic        [ 1:0] fll_due;
  logic signed [33:0] fll_val [2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pll_due <= 3'd0;
      fll_due <= 2'd0;
    end else if (clear) begin
      pll_due <= 3'd0;
      fll_due <= 2'd0;
    end else begin
      pll_due <= {pll_due[1:0], ssp_dec_valid && sync_pll_en};
      fll_due <= {fll_due[0], srch_inc_valid};
    end
  end

  always_ff @(posedge clk) begin
    pll_val[0] <= pll_inc;
    pll_val[1] <= pll_val[0];
    pll_val[2] <= pll_val[1];
    fll_val[0] <= fll_inc;
    fll_val[1] <= fll_val[0];
  end

  // next value of F
  logic               pll_add;
  logic               fll_add;
  logic signed [34:0] sum;
  logic signed [31:0] expect_next;

  always_comb begin
    pll_add = pll_due[2] && !sync_freq_hold;
    fll_add = fll_due[1] && sync_fll_en && reg_fll_enable;
    sum = 35'($signed(nco_freq)) + (pll_add ? 35'(pll_val[2]) : 35'sd0) +
        (fll_add ? 35'(fll_val[1]) : 35'sd0);
    if (clear) expect_next = 32'sd0;
    else if (sync_freq_load) expect_next = sync_freq_word;
    else if (!pll_add && !fll_add) expect_next = nco_freq;
    else if (sum > FREQ_MAX) expect_next = 32'(FREQ_MAX);
    else if (sum < FREQ_MIN) expect_next = 32'(FREQ_MIN);
    else expect_next = 32'(sum);
  end

  // The chapter does not name the clock in which the FLL shift is taken,
  // so an FLL update is not checked while the shift has just moved.
  logic [4:0] shift_q1;
  logic [4:0] shift_q2;
  wire        shift_moved = (reg_fll_shift != shift_q1) || (shift_q1 != shift_q2);

  always_ff @(posedge clk) begin
    shift_q1 <= reg_fll_shift;
    shift_q2 <= shift_q1;
  end

  a_freq_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(fll_add && shift_moved) |=> nco_freq == $past(
      expect_next
  ))
  else $error("frequency integrator differs from its saturated sum of increments");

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
bind pcpm_nco pcpm_nco_freq_chk u_nco_freq_chk (.*);

// ============================================================================
// Blank flag beside the tags
// ============================================================================
module pcpm_nco_blank_chk (
    input logic clk,
    input logic rst_n,
    input logic rsmp_valid,
    input logic rsmp_blank,
    input logic nco_valid,
    input logic nco_blank
);

  logic due[$];

  always_ff @(posedge clk or negedge rst_n) begin
    logic want;
    if (!rst_n) begin
      due.delete();
    end else begin
      if (nco_valid) begin
        if (due.size() == 0) begin
          a_nco_blank_order : assert (0) else $error("pcpm_nco: output with no input recorded");
        end else begin
          want = due.pop_front();
          a_nco_blank_align :
          assert (nco_blank == want)
          else $error("pcpm_nco: blank flag %0b, its input had %0b", nco_blank, want);
        end
      end
      if (rsmp_valid) due.push_back(rsmp_blank);
    end
  end

  a_nco_blank_valid :
  assert property (@(posedge clk) disable iff (!rst_n) nco_blank |-> nco_valid)
  else $error("pcpm_nco: blank flag without nco_valid");

endmodule

bind pcpm_nco pcpm_nco_blank_chk u_nco_blank_chk (.*);

// ============================================================================
// Loop scale of the PLL error
// ============================================================================
module pcpm_nco_scale_chk (
    input logic               clk,
    input logic               rst_n,
    input logic               nco_clear,
    input logic        [ 8:0] sync_scale_mant,
    input logic        [ 1:0] sync_scale_exp,
    input logic        [17:0] ssp_yon_re,
    input logic        [17:0] ssp_yon_im,
    input logic signed [15:0] nco_pll_err_s0
);

  function automatic logic signed [15:0] unscaled(logic signed [17:0] re, logic signed [17:0] im);
    if (re < 0) return im < 0 ? -16'sd32767 : 16'sd32767;
    if (im > 18'sd32767) return 16'sd32767;
    if (im < -18'sd32767) return -16'sd32767;
    return im[15:0];
  endfunction

  // A scale of one gives the error of Y_on as it is
  a_pll_unity :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && !$past(nco_clear) && $past(sync_scale_mant) == 9'd256 && $past(sync_scale_exp) == 2'd0
      |-> nco_pll_err_s0 == unscaled($past(ssp_yon_re), $past(ssp_yon_im)))
  else $error("pcpm_nco: PLL error %0d at a scale of one", nco_pll_err_s0);

endmodule

bind pcpm_nco pcpm_nco_scale_chk u_nco_scale_chk (.*);
