// ============================================================================
// sync_tloop_formal.sv : timing integrator limits, formal wrapper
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
    input logic [ 4:0] reg_tim_kp_acq,
    input logic [ 4:0] reg_tim_ki_acq,
    input logic [ 4:0] reg_tim_kp_trk,
    input logic [ 4:0] reg_tim_ki_trk,
    input logic        ssp_dec_valid,
    input logic [17:0] ssp_ye_re,
    input logic [17:0] ssp_yl_re
);

  localparam int GAP = 15;
  localparam int LATENCY = 5;
  localparam logic signed [32:0] INT_MAX = 33'sd33554431;
  localparam logic signed [32:0] INT_MIN = -33'sd33554432;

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
      .reg_tim_kp_acq  (reg_tim_kp_acq),
      .reg_tim_ki_acq  (reg_tim_ki_acq),
      .reg_tim_kp_trk  (reg_tim_kp_trk),
      .reg_tim_ki_trk  (reg_tim_ki_trk),
      .ssp_dec_valid   (ssp_dec_valid),
      .ssp_ye_re       (ssp_ye_re),
      .ssp_yl_re       (ssp_yl_re),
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
  end

  // ==========================================================================
  // Increment of the last strobe, from the ports
  // ==========================================================================
  logic signed [18:0] diff;
  logic signed [15:0] err;
  logic signed [31:0] wide;
  logic        [ 4:0] ki;
  logic signed [31:0] inc;
  logic signed [31:0] inc_last = 32'sd0;
  logic               live = 1'b0;

  always_comb begin
    diff = $signed({ssp_yl_re[17], ssp_yl_re}) - $signed({ssp_ye_re[17], ssp_ye_re});
    if (diff > 19'sd32767) err = 16'sd32767;
    else if (diff < -19'sd32767) err = -16'sd32767;
    else err = diff[15:0];
    wide = 32'(err) <<< 14;
    ki   = sync_gear ? reg_tim_ki_trk : reg_tim_ki_acq;
    inc  = wide >>> ki;
  end

  // live: the strobe is still in flight, with the loop running throughout
  always_ff @(posedge clk) begin
    if (ssp_dec_valid) begin
      inc_last <= inc;
      live     <= rst_n && tloop_run && !tloop_clear && !tloop_load;
    end else if (!tloop_run || tloop_clear || tloop_load) begin
      live <= 1'b0;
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

  always_ff @(posedge clk) begin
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
      if (live && since_strobe == 5'(LATENCY) && !clear_past && !load_past)
        assert (int_now == sat_past);
    end
  end

endmodule
