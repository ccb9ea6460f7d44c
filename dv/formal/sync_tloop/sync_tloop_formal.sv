// ============================================================================
// sync_tloop_formal.sv : timing integrator and its coasting mean, formal wrapper
// ============================================================================

module sync_tloop_formal (
    input logic        clk,
    input logic        rst_n,
    input logic        tloop_clear,
    input logic        tloop_meas_clear,
    input logic        tloop_load,
    input logic [25:0] tloop_load_value,
    input logic        tloop_run,
    input logic        sync_gear,
    input logic        sync_lost,
    input logic [ 1:0] reg_index_pair,
    input logic [ 4:0] reg_tim_kp_acq,
    input logic [ 4:0] reg_tim_ki_acq,
    input logic [ 4:0] reg_tim_kp_trk,
    input logic [ 4:0] reg_tim_ki_trk,
    input logic        reg_tim_info_en,
    input logic [ 2:0] reg_tim_info_run,
    input logic [ 2:0] reg_tim_info_shift,
    input logic [ 8:0] amp_scale_mant,
    input logic [ 1:0] amp_scale_exp,
    input logic        ssp_dec_valid,
    input logic        ssp_dec_blank,
    input logic [ 3:0] ssp_dec_pair,
    input logic [17:0] ssp_yon_re,
    input logic [17:0] ssp_yon_im,
    input logic [17:0] ssp_ye_re,
    input logic [17:0] ssp_ye_im,
    input logic [17:0] ssp_yl_re,
    input logic [17:0] ssp_yl_im
);

  localparam int GAP = 15;
  localparam int TED_LATENCY = 6;
  localparam int LATENCY = 3;
  localparam logic signed [32:0] INT_MAX = 33'sd33554431;
  localparam logic signed [32:0] INT_MIN = -33'sd33554432;
  localparam logic signed [32:0] MEAN_MAX = 33'sd33554431 <<< 6;
  localparam logic signed [32:0] MEAN_MIN = -33'sd33554432 <<< 6;

  logic        tloop_err_valid;
  logic [19:0] tloop_err_abs;
  logic [25:0] sync_timing_corr;
  logic [31:0] sync_timing_int;

  pcpm_sync_tloop dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .tloop_clear     (tloop_clear),
      .tloop_meas_clear(tloop_meas_clear),
      .tloop_load      (tloop_load),
      .tloop_load_value(tloop_load_value),
      .tloop_run       (tloop_run),
      .sync_gear       (sync_gear),
      .sync_lost       (sync_lost),
      .reg_index_pair  (reg_index_pair),
      .reg_tim_kp_acq  (reg_tim_kp_acq),
      .reg_tim_ki_acq  (reg_tim_ki_acq),
      .reg_tim_kp_trk  (reg_tim_kp_trk),
      .reg_tim_ki_trk  (reg_tim_ki_trk),
      .reg_tim_info_en (reg_tim_info_en),
      .reg_tim_info_run(reg_tim_info_run),
      .reg_tim_info_shift(reg_tim_info_shift),
      .amp_scale_mant    (amp_scale_mant),
      .amp_scale_exp     (amp_scale_exp),
      .ssp_dec_valid   (ssp_dec_valid),
      .ssp_dec_blank   (ssp_dec_blank),
      .ssp_dec_pair    (ssp_dec_pair),
      .ssp_yon_re      (ssp_yon_re),
      .ssp_yon_im      (ssp_yon_im),
      .ssp_ye_re       (ssp_ye_re),
      .ssp_ye_im       (ssp_ye_im),
      .ssp_yl_re       (ssp_yl_re),
      .ssp_yl_im       (ssp_yl_im),
      .tloop_err_valid (tloop_err_valid),
      .tloop_err_abs   (tloop_err_abs),
      .sync_timing_corr(sync_timing_corr),
      .sync_timing_int (sync_timing_int)
  );

  // ==========================================================================
  // Reset and strobe spacing
  // ==========================================================================
  logic       started = 1'b0;
  logic [4:0] since_strobe = 5'd31;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (ssp_dec_valid) since_strobe <= 5'd1;
    else if (since_strobe != 5'd31) since_strobe <= since_strobe + 5'd1;
  end

  always_comb begin
    assume (rst_n == started);
    if (ssp_dec_valid) assume (since_strobe >= GAP);
    if (!rst_n) assume (!ssp_dec_valid);
  end

  // ==========================================================================
  // Gate and reference from the ports
  // ==========================================================================
  // The products of the detector are left to simulation. The proof ties the
  // gate and the reference to the ports, and the integrator to the error
  // that the detector hands on.
  logic signed [17:0] ref_re = 18'sd0;
  logic signed [17:0] ref_im = 18'sd0;
  logic        [ 1:0] kept = 2'd0;
  logic        [ 2:0] run = 3'd0;
  logic        [ 2:0] run_next;
  logic               gate;
  logic               gate_last = 1'b0;

  always_comb begin
    if (ssp_dec_pair[1:0] != kept) run_next = 3'd0;
    else run_next = (run == 3'd7) ? 3'd7 : run + 3'd1;
    gate = reg_tim_info_en && run_next >= reg_tim_info_run;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_re <= 18'sd0;
      ref_im <= 18'sd0;
      kept   <= 2'd0;
      run    <= 3'd0;
    end else if (ssp_dec_valid) begin
      ref_re <= 18'(19'(ref_re) + ((19'($signed(ssp_yon_re)) - 19'(ref_re)) >>> reg_tim_info_shift));
      ref_im <= 18'(19'(ref_im) + ((19'($signed(ssp_yon_im)) - 19'(ref_im)) >>> reg_tim_info_shift));
      kept   <= ssp_dec_pair[3:2];
      run    <= run_next;
    end
    if (ssp_dec_valid) gate_last <= gate;
  end

  // ==========================================================================
  // Increment of the last error handed on
  // ==========================================================================
  logic signed [15:0] err;
  logic signed [31:0] wide;
  logic        [ 4:0] ki;
  logic        [ 4:0] ki_last = 5'd0;
  logic signed [31:0] inc;
  logic signed [31:0] inc_last = 32'sd0;
  logic               live = 1'b0;
  logic        [ 4:0] since_err = 5'd31;

  always_comb begin
    err  = dut.ted_err;
    wide = 32'(err) <<< 14;
    inc  = wide >>> ki_last;
    ki   = (sync_gear || sync_lost) ? reg_tim_ki_trk : reg_tim_ki_acq;
  end

  // live: the error is still in flight, with the loop running throughout
  always_ff @(posedge clk) begin
    if (!rst_n) ki_last <= 5'd0;
    else if (ssp_dec_valid) ki_last <= ki;
    if (dut.ted_valid) begin
      inc_last  <= inc;
      since_err <= 5'd1;
      live      <= rst_n && tloop_run && !tloop_clear && !tloop_load;
    end else begin
      if (since_err != 5'd31) since_err <= since_err + 5'd1;
      if (!tloop_run || tloop_clear || tloop_load) live <= 1'b0;
    end
  end

  // ==========================================================================
  // Integrator, previous clock
  // ==========================================================================
  logic signed [31:0] int_now;
  logic signed [31:0] int_past = 32'sd0;
  logic               clear_past = 1'b0;
  logic               load_past = 1'b0;
  logic        [25:0] load_value_past = 26'd0;
  logic               past_ok = 1'b0;
  logic signed [32:0] sum_past;
  logic signed [31:0] sat_past;

  assign int_now = sync_timing_int;

  logic gear_past = 1'b0;

  always_ff @(posedge clk) begin
    gear_past       <= sync_gear;
    int_past        <= int_now;
    clear_past      <= tloop_clear;
    load_past       <= tloop_load;
    load_value_past <= tloop_load_value;
    past_ok         <= started;
  end

  always_comb begin
    sum_past = 33'(int_past) + 33'(inc_last);
    if (sum_past > INT_MAX) sat_past = 32'(INT_MAX);
    else if (sum_past < INT_MIN) sat_past = 32'(INT_MIN);
    else sat_past = 32'(sum_past);
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_comb begin
    if (started) begin
      // within the 26-bit limits
      assert ($signed(int_now) <= 32'(INT_MAX) && $signed(int_now) >= 32'(INT_MIN));
    end
    if (started && past_ok) begin
      // clear and load
      if (clear_past) assert (int_now == 32'sd0);
      if (!clear_past && load_past) assert (int_now == 32'($signed(load_value_past)));
      // every other move is the saturated sum of the last increment
      if (!clear_past && !load_past && int_now != int_past) assert (int_now == sat_past);
      // the move is not skipped
      if (live && since_err == 5'(LATENCY) && !clear_past && !load_past)
        assert (int_now == sat_past);
    end
    if (started) begin
      // reference and gate state as the ports give them
      // the reference takes one clock more than the copy here
      assert (dut.u_ted.ted_ref_move == (since_strobe == 5'd1));
      if (since_strobe != 5'd1) assert (dut.u_ted.ted_ref_re == ref_re && dut.u_ted.ted_ref_im == ref_im);
      assert (dut.u_ted.ted_kept_sym == kept && dut.u_ted.ted_run == run);
      assert (dut.tloop_ki_s1 == ki_last);
      // a closed gate hands on a zero error
      if (dut.ted_valid && since_strobe == 5'(TED_LATENCY) && gate_last) assert (err == 16'sd0);
      // an error is handed on only for a strobe of the running loop
      if (dut.ted_valid) assert (since_strobe == 5'(TED_LATENCY));
      // the coasting mean stays within 2^6 times the limits of I, and a
      // pending step lands on 2^6 I of its take, inside them as well
      assert (33'($signed(dut.tloop_mean)) <= MEAN_MAX && 33'($signed(dut.tloop_mean)) >= MEAN_MIN);
      if (dut.tloop_mean_step) begin
        assert (34'($signed(dut.tloop_mean)) + 34'($signed(dut.tloop_mean_diff)) <= 34'(MEAN_MAX));
        assert (34'($signed(dut.tloop_mean)) + 34'($signed(dut.tloop_mean_diff)) >= 34'(MEAN_MIN));
      end
      if (dut.tloop_mean_add) begin
        assert (34'($signed(dut.tloop_mean)) + 34'($signed(dut.tloop_mean_inc)) <= 34'(MEAN_MAX));
        assert (34'($signed(dut.tloop_mean)) + 34'($signed(dut.tloop_mean_inc)) >= 34'(MEAN_MIN));
      end
      assert (!(dut.tloop_take && dut.tloop_mean_step));
      assert (!(dut.tloop_take && dut.tloop_mean_add));
      assert (!(dut.tloop_mean_step && dut.tloop_mean_add));
      assert (dut.tloop_mean_shift >= 4'd6 && dut.tloop_mean_shift <= 4'd12);
      // the loop history takes the mean only once its shift is 10 or more
      assert (dut.tloop_mean_long == (dut.tloop_mean_shift >= 4'd10));
      // a closed gate gives a zero error, so a coasting step carries no
      // proportional term
      if (dut.ted_gate) assert (err == 16'sd0);
      if (dut.tloop_coast_s2) assert (dut.tloop_prop_s2 == 32'sd0);
      if (dut.tloop_coast_s3) assert (dut.tloop_prop_s3 == 32'sd0);
      if (dut.tloop_base != dut.tloop_int) assert (dut.tloop_prop == 32'sd0);
      // coasting and taking exclude each other
      assert (!(dut.tloop_coast_s2 && dut.tloop_take_s2));
      assert (!(dut.tloop_coast_s3 && dut.tloop_take_s3));
    end
    if (started && past_ok) begin
      // with the gear low the mean is a copy of I
      if (!gear_past) assert ($signed(dut.tloop_mean) == (int_past <<< 6));
    end
  end

endmodule
