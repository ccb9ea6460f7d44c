// ============================================================================
// in_axis_formal.sv : sample input handshake proof
// ============================================================================

`default_nettype none

module in_axis_formal (
    input wire        clk,
    input wire        rst_n,
    input wire        s_axis_tvalid,
    input wire [31:0] s_axis_tdata,
    input wire [ 4:0] reg_dc_shift,
    input wire        reg_dc_enable,
    input wire [15:0] reg_agc_ref,
    input wire [ 3:0] reg_agc_attack,
    input wire [ 3:0] reg_agc_decay,
    input wire        reg_agc_enable,
    input wire [ 7:0] reg_imp_mult,
    input wire [ 7:0] reg_imp_hold,
    input wire [ 7:0] reg_imp_max_run,
    input wire        reg_imp_enable,
    input wire [15:0] reg_imp_lockout,
    input wire        sync_dc_freeze
);

  localparam [1:0] PACE_CLOCKS = 2'd3;

  // ==========================================================================
  // Design
  // ==========================================================================
  wire        s_axis_tready;
  wire        in_valid;
  wire [15:0] in_i;
  wire [15:0] in_q;
  wire        in_blank;
  wire [15:0] in_agc_gain;
  wire [15:0] in_dc_i;
  wire [15:0] in_dc_q;
  wire        in_dc_sel;
  wire        in_ev_impulse;
  wire        in_ev_blanked;
  wire        in_blanking;

  pcpm_in u_in (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axis_tvalid  (s_axis_tvalid),
      .s_axis_tready  (s_axis_tready),
      .s_axis_tdata   (s_axis_tdata),
      .reg_dc_shift   (reg_dc_shift),
      .reg_dc_enable  (reg_dc_enable),
      .reg_agc_ref    (reg_agc_ref),
      .reg_agc_attack (reg_agc_attack),
      .reg_agc_decay  (reg_agc_decay),
      .reg_agc_enable (reg_agc_enable),
      .reg_imp_mult   (reg_imp_mult),
      .reg_imp_hold   (reg_imp_hold),
      .reg_imp_max_run(reg_imp_max_run),
      .reg_imp_enable (reg_imp_enable),
      .reg_imp_lockout(reg_imp_lockout),
      .sync_dc_freeze (sync_dc_freeze),
      .in_valid       (in_valid),
      .in_i           (in_i),
      .in_q           (in_q),
      .in_blank       (in_blank),
      .in_agc_gain    (in_agc_gain),
      .in_dc_i        (in_dc_i),
      .in_dc_q        (in_dc_q),
      .in_dc_sel      (in_dc_sel),
      .in_ev_impulse  (in_ev_impulse),
      .in_ev_blanked  (in_ev_blanked),
      .in_blanking    (in_blanking)
  );

  // ==========================================================================
  // Reset and first clock
  // ==========================================================================
  reg f_first = 1'b1;

  always @(posedge clk) f_first <= 1'b0;

  always @(*) begin
    if (f_first) assume (!rst_n);
  end

  // ==========================================================================
  // Pacing
  // ==========================================================================
  // tready is low in reset, low for exactly three clocks after each
  // transfer and high otherwise, whatever tvalid does.
  reg [1:0] f_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) f_wait <= 2'd0;
    else if (s_axis_tvalid && s_axis_tready) f_wait <= PACE_CLOCKS;
    else if (f_wait != 2'd0) f_wait <= f_wait - 2'd1;
  end

  always @(*) begin
    if (!rst_n) assert (!s_axis_tready);
    assert (s_axis_tready == (rst_n && f_wait == 2'd0));
  end

endmodule

`default_nettype wire
