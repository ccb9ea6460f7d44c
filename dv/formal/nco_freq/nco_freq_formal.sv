// ============================================================================
// nco_freq_formal.sv : frequency integrator limits, formal wrapper
// ============================================================================

module nco_freq_formal (
    input logic        clk,
    input logic        rst_n,
    input logic [ 1:0] reg_index_pair,
    input logic [ 4:0] reg_pll_kp_acq,
    input logic [ 4:0] reg_pll_ki_acq,
    input logic [ 4:0] reg_pll_kp_trk,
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
    input logic [ 8:0] sync_scale_mant,
    input logic [ 1:0] sync_scale_exp,
    input logic        srch_inc_valid,
    input logic [19:0] srch_fll_inc,
    input logic        rsmp_valid,
    input logic [15:0] rsmp_i,
    input logic [15:0] rsmp_q,
    input logic [ 1:0] rsmp_sym_phase,
    input logic        rsmp_parity,
    input logic        ssp_dec_valid,
    input logic [17:0] ssp_yon_re,
    input logic [17:0] ssp_yon_im
);

  localparam logic signed [34:0] FREQ_MAX = 35'sh0_7FFF_FFFF;
  localparam logic signed [34:0] FREQ_MIN = -35'sh0_8000_0000;

  logic        nco_valid;
  logic [15:0] nco_i;
  logic [15:0] nco_q;
  logic [ 1:0] nco_sym_phase;
  logic        nco_parity;
  logic [31:0] nco_freq;

  pcpm_nco dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_index_pair (reg_index_pair),
      .reg_pll_kp_acq (reg_pll_kp_acq),
      .reg_pll_ki_acq (reg_pll_ki_acq),
      .reg_pll_kp_trk (reg_pll_kp_trk),
      .reg_pll_ki_trk (reg_pll_ki_trk),
      .reg_tent_depth (reg_tent_depth),
      .reg_commit_acq (reg_commit_acq),
      .sync_pll_en    (sync_pll_en),
      .sync_gear      (sync_gear),
      .sync_freq_hold (sync_freq_hold),
      .sync_loop_clear(sync_loop_clear),
      .sync_freq_load (sync_freq_load),
      .sync_freq_word (sync_freq_word),
      .reg_fll_shift  (reg_fll_shift),
      .reg_fll_enable (reg_fll_enable),
      .sync_fll_en    (sync_fll_en),
      .sync_scale_mant(sync_scale_mant),
      .sync_scale_exp (sync_scale_exp),
      .srch_inc_valid (srch_inc_valid),
      .srch_fll_inc   (srch_fll_inc),
      .rsmp_valid     (rsmp_valid),
      .rsmp_i         (rsmp_i),
      .rsmp_q         (rsmp_q),
      .rsmp_sym_phase (rsmp_sym_phase),
      .rsmp_parity    (rsmp_parity),
      .rsmp_blank     (1'b0),
      .ssp_dec_valid  (ssp_dec_valid),
      .ssp_yon_re     (ssp_yon_re),
      .ssp_yon_im     (ssp_yon_im),
      .nco_valid      (nco_valid),
      .nco_i          (nco_i),
      .nco_q          (nco_q),
      .nco_sym_phase  (nco_sym_phase),
      .nco_parity     (nco_parity),
      .nco_blank      (),
      .nco_freq       (nco_freq)
  );

  // ==========================================================================
  // Reset and register settings
  // ==========================================================================
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb assume (rst_n == started);

  // ==========================================================================
  // Increments from the ports
  // ==========================================================================
  wire                clear = sync_loop_clear || reg_commit_acq;
  logic signed [15:0] pll_err;
  logic signed [31:0] pll_scaled;
  logic        [ 5:0] ki_deep;
  logic        [ 4:0] ki;
  logic signed [31:0] pll_inc;
  logic signed [33:0] fll_inc;

  // integral shift of the gear steps, one step every 64 updates in TRACK:
  // one on the first two steps, two after
  logic [5:0] gear_count = 6'd0;
  logic [1:0] gear_taken = 2'd0;
  logic [4:0] gear_ki = 5'd0;
  logic [4:0] ki_acq;
  logic [5:0] stride;

  always_comb begin
    ki_deep = 6'(reg_pll_ki_acq) + 6'd2;
    if (reg_tent_depth >= 3'd3) ki_acq = ki_deep[5] ? 5'd31 : ki_deep[4:0];
    else ki_acq = reg_pll_ki_acq;
    stride = (gear_taken < 2'd2) ? 6'd1 : 6'd2;
  end

  always_ff @(posedge clk) begin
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
  logic        [ 2:0] pll_due = 3'd0;
  logic signed [31:0] pll_val        [3];
  logic        [ 1:0] fll_due = 2'd0;
  logic signed [33:0] fll_val        [2];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      pll_due <= 3'd0;
      fll_due <= 2'd0;
    end else begin
      pll_due <= {pll_due[1:0], ssp_dec_valid && sync_pll_en};
      fll_due <= {fll_due[0], srch_inc_valid};
    end
    pll_val[0] <= pll_inc;
    pll_val[1] <= pll_val[0];
    pll_val[2] <= pll_val[1];
    fll_val[0] <= fll_inc;
    fll_val[1] <= fll_val[0];
  end

  // ==========================================================================
  // Expected integrator
  // ==========================================================================
  logic               pll_add;
  logic               fll_add;
  logic signed [34:0] sum;
  logic signed [31:0] expect_next;
  logic signed [31:0] expect_freq = 32'sd0;
  logic               expect_ok = 1'b0;

  // The chapter does not name the clock in which the FLL shift is taken,
  // so an FLL update is not checked while the shift has just moved.
  logic        [ 4:0] shift_q1 = 5'd0;
  logic        [ 4:0] shift_q2 = 5'd0;
  wire                shift_moved = (reg_fll_shift != shift_q1) || (shift_q1 != shift_q2);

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

  always_ff @(posedge clk) begin
    expect_freq <= expect_next;
    expect_ok   <= started && !(fll_add && shift_moved);
    shift_q1    <= reg_fll_shift;
    shift_q2    <= shift_q1;
  end

  // ==========================================================================
  // Property
  // ==========================================================================
  always_comb begin
    if (started && expect_ok) assert (nco_freq == expect_freq);
  end

  // The gear model agrees with the unit, which the induction needs
  always_comb begin
    if (started) begin
      assert (gear_ki == dut.nco_gear_ki && gear_count == dut.nco_gear_count);
      assert (gear_taken == dut.nco_gear_index && gear_taken != 2'd3);
    end
  end

endmodule
