// ============================================================================
// pcpm_in.v : sample input, DC removal, AGC and impulse blanker
// ============================================================================

`default_nettype none

module pcpm_in #(
    parameter integer SAMPLE_W = 16
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        s_axis_tvalid,
    output wire        s_axis_tready,
    input  wire [31:0] s_axis_tdata,
    input  wire [ 4:0] reg_dc_shift,
    input  wire        reg_dc_enable,
    input  wire [15:0] reg_agc_ref,
    input  wire [ 3:0] reg_agc_attack,
    input  wire [ 3:0] reg_agc_decay,
    input  wire        reg_agc_enable,
    input  wire [ 7:0] reg_imp_mult,
    input  wire [ 7:0] reg_imp_hold,
    input  wire [ 7:0] reg_imp_max_run,
    input  wire        reg_imp_enable,
    input  wire [15:0] reg_imp_lockout,
    input  wire [ 7:0] reg_clip_run,
    input  wire        reg_clip_enable,
    input  wire        sync_dc_freeze,
    output reg         in_valid,
    output reg  [15:0] in_i,
    output reg  [15:0] in_q,
    output reg         in_blank,
    output wire [15:0] in_agc_gain,
    output wire [15:0] in_dc_i,
    output wire [15:0] in_dc_q,
    output wire        in_dc_sel,
    output reg         in_ev_impulse,
    output reg         in_ev_blanked,
    output reg         in_blanking
);

  `include "pcpm_defs.vh"

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam integer SW = PCPM_SMP_W;
  localparam integer DC_W = 35;
  localparam integer DC_FRAC_W = 19;
  localparam integer DC_STEP_W = 38;
  localparam integer DC_SUM_W = DC_STEP_W + 1;
  localparam integer AGC_W = 20;
  localparam integer AGC_EXTRA_W = AGC_W - PCPM_GAIN_W;
  localparam integer PROD_W = 33;
  localparam integer GAIN_HALF_W = PCPM_GAIN_W / 2;
  localparam integer PART_W = SW + GAIN_HALF_W + 1;
  localparam integer HALF_W = SW / 2;
  localparam integer GAIN_FRAC_W = 12;
  localparam integer ERR_W = 18;
  localparam integer THR_W = 24;
  localparam integer LEVEL_W = SW + 1;

  localparam [1:0] PACE_CLOCKS = 2'd3;
  localparam [PROD_W-1:0] GAIN_HALF = 33'd1 << (GAIN_FRAC_W - 1);
  localparam [15:0] IN_MASK = ~((16'd1 << (16 - SAMPLE_W)) - 16'd1);
  localparam [AGC_W-1:0] AGC_UNITY = 20'h1_0000;
  localparam [AGC_W-1:0] AGC_MAX = 20'hF_FFFF;
  localparam signed [SW-1:0] SMP_MAX = 16'sh7FFF;
  localparam signed [SW-1:0] SMP_MIN = -16'sh8000;
  localparam signed [SW-1:0] RAIL_POS = 16'sh7FF0;
  localparam signed [SW-1:0] RAIL_NEG = -16'sh7FF0;
  localparam [7:0] CLIP_CNT_MAX = 8'hFF;
  // The upper clamp is a multiple of 8, as with 16 fraction bits
  localparam signed [DC_W-1:0] DC_MAX = 35'sh3_FFFF_FFF8;
  localparam signed [DC_W-1:0] DC_MIN = -35'sh4_0000_0000;
  localparam [4:0] DC_SHIFT_MAX = 5'd19;
  localparam integer SQ_W = 2 * SW;
  localparam integer SQ_SUM_W = SQ_W + 1;
  localparam integer POW_W = 32;
  // M / 64: the selection fraction of 1/8 of the envelope, squared
  localparam integer SEL_SHIFT = 6;
  localparam integer SEL_SLOTS = 4;
  localparam integer SEL_SLOT_W = 2;
  localparam [SEL_SLOT_W-1:0] SEL_TAKE_RESET = 2'd1;

  // ==========================================================================
  // Input port and pacing
  // ==========================================================================
  reg  [1:0] in_pace_cnt;
  wire       in_accept;

  // A source that holds tvalid high is taken once every 4 clocks. tready
  // includes rst_n so that it is low for the whole reset, not just until
  // the first clock edge.
  assign s_axis_tready = rst_n & (in_pace_cnt == 2'd0);
  assign in_accept = s_axis_tvalid & s_axis_tready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_pace_cnt <= 2'd0;
    end else if (in_accept) begin
      in_pace_cnt <= PACE_CLOCKS;
    end else if (in_pace_cnt != 2'd0) begin
      in_pace_cnt <= in_pace_cnt - 2'd1;
    end
  end

  // ==========================================================================
  // Stage 0: sample and settings capture
  // ==========================================================================
  reg                 in_v_s0;
  reg signed [SW-1:0] in_x_i_s0;
  reg signed [SW-1:0] in_x_q_s0;
  reg        [   4:0] in_dc_shift_s0;
  reg        [   1:0] in_dc_clear_s0;
  reg                 in_dc_enable_s0;
  reg                 in_dc_freeze_s0;
  reg        [  15:0] in_agc_ref_s0;
  reg        [   3:0] in_agc_attack_s0;
  reg        [   3:0] in_agc_decay_s0;
  reg                 in_agc_enable_s0;
  reg        [   7:0] in_imp_mult_s0;
  reg        [   7:0] in_imp_hold_s0;
  reg        [   7:0] in_imp_max_run_s0;
  reg                 in_imp_enable_s0;
  reg        [  15:0] in_imp_lockout_s0;
  reg        [   7:0] in_clip_run_s0;
  reg                 in_clip_enable_s0;

  // Shift clamp and step grid. Up to a shift of 16 the input mean steps by
  // multiples of 8, which keeps it equal to a 16-bit fraction; 17 to 19
  // clear 2, 1 and 0 low bits.
  wire [4:0] in_dc_shift_held = (reg_dc_shift > DC_SHIFT_MAX) ? DC_SHIFT_MAX : reg_dc_shift;
  wire [1:0] in_dc_clear = (in_dc_shift_held <= 5'd16) ? 2'd3 : 2'd3 - in_dc_shift_held[1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_v_s0           <= 1'b0;
      in_x_i_s0         <= {SW{1'b0}};
      in_x_q_s0         <= {SW{1'b0}};
      in_dc_shift_s0    <= 5'd0;
      in_dc_clear_s0    <= 2'd3;
      in_dc_enable_s0   <= 1'b0;
      in_dc_freeze_s0   <= 1'b0;
      in_agc_ref_s0     <= 16'd0;
      in_agc_attack_s0  <= 4'd0;
      in_agc_decay_s0   <= 4'd0;
      in_agc_enable_s0  <= 1'b0;
      in_imp_mult_s0    <= 8'd0;
      in_imp_hold_s0    <= 8'd0;
      in_imp_max_run_s0 <= 8'd0;
      in_imp_enable_s0  <= 1'b0;
      in_imp_lockout_s0 <= 16'd0;
      in_clip_run_s0    <= 8'd0;
      in_clip_enable_s0 <= 1'b0;
    end else begin
      in_v_s0 <= in_accept;
      if (in_accept) begin
        in_x_i_s0         <= s_axis_tdata[15:0] & IN_MASK;
        in_x_q_s0         <= s_axis_tdata[31:16] & IN_MASK;
        in_dc_shift_s0    <= in_dc_shift_held;
        in_dc_clear_s0    <= in_dc_clear;
        in_dc_enable_s0   <= reg_dc_enable;
        in_dc_freeze_s0   <= sync_dc_freeze;
        in_agc_ref_s0     <= reg_agc_ref;
        in_agc_attack_s0  <= reg_agc_attack;
        in_agc_decay_s0   <= reg_agc_decay;
        in_agc_enable_s0  <= reg_agc_enable;
        in_imp_mult_s0    <= reg_imp_mult;
        in_imp_hold_s0    <= reg_imp_hold;
        in_imp_max_run_s0 <= reg_imp_max_run;
        in_imp_enable_s0  <= reg_imp_enable;
        in_imp_lockout_s0 <= reg_imp_lockout;
        in_clip_run_s0    <= reg_clip_run;
        in_clip_enable_s0 <= reg_clip_enable;
      end
    end
  end

  // ==========================================================================
  // Stage 1: DC correction by both estimates
  // ==========================================================================
  // y is corrected by the selected estimate and z by the other one. The
  // output path only ever sees y, as with the input mean alone.
  reg signed  [DC_W-1:0] in_dc_est_i;
  reg signed  [DC_W-1:0] in_dc_est_q;
  reg signed  [DC_W-1:0] in_cm_est_i;
  reg signed  [DC_W-1:0] in_cm_est_q;
  reg                    in_dc_use_cm;

  wire signed [  SW-1:0] in_use_i = in_dc_use_cm ? in_cm_est_i[DC_W-1:DC_FRAC_W] : in_dc_est_i[DC_W-1:DC_FRAC_W];
  wire signed [  SW-1:0] in_use_q = in_dc_use_cm ? in_cm_est_q[DC_W-1:DC_FRAC_W] : in_dc_est_q[DC_W-1:DC_FRAC_W];
  wire signed [  SW-1:0] in_alt_i = in_dc_use_cm ? in_dc_est_i[DC_W-1:DC_FRAC_W] : in_cm_est_i[DC_W-1:DC_FRAC_W];
  wire signed [  SW-1:0] in_alt_q = in_dc_use_cm ? in_dc_est_q[DC_W-1:DC_FRAC_W] : in_cm_est_q[DC_W-1:DC_FRAC_W];

  wire signed [    SW:0] in_dc_diff_i = in_x_i_s0 - in_use_i;
  wire signed [    SW:0] in_dc_diff_q = in_x_q_s0 - in_use_q;
  wire signed [    SW:0] in_alt_diff_i = in_x_i_s0 - in_alt_i;
  wire signed [    SW:0] in_alt_diff_q = in_x_q_s0 - in_alt_q;
  wire signed [  DC_W:0] in_dc_err_i = $signed({in_x_i_s0, {DC_FRAC_W{1'b0}}}) - in_dc_est_i;
  wire signed [  DC_W:0] in_dc_err_q = $signed({in_x_q_s0, {DC_FRAC_W{1'b0}}}) - in_dc_est_q;

  reg                    in_v_s1;
  reg signed  [  SW-1:0] in_y_i_s1;
  reg signed  [  SW-1:0] in_y_q_s1;
  reg signed  [  SW-1:0] in_z_i_s1;
  reg signed  [  SW-1:0] in_z_q_s1;
  reg                    in_sel_s1;
  reg signed  [  DC_W:0] in_dc_err_i_s1;
  reg signed  [  DC_W:0] in_dc_err_q_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_v_s1        <= 1'b0;
      in_y_i_s1      <= {SW{1'b0}};
      in_y_q_s1      <= {SW{1'b0}};
      in_z_i_s1      <= {SW{1'b0}};
      in_z_q_s1      <= {SW{1'b0}};
      in_sel_s1      <= 1'b0;
      in_dc_err_i_s1 <= {(DC_W + 1) {1'b0}};
      in_dc_err_q_s1 <= {(DC_W + 1) {1'b0}};
    end else begin
      in_v_s1 <= in_v_s0;
      if (in_v_s0) begin
        in_y_i_s1 <= in_dc_enable_s0 ? sat_sample(
            {{4{in_dc_diff_i[SW]}}, in_dc_diff_i}
        ) : in_x_i_s0;
        in_y_q_s1 <= in_dc_enable_s0 ? sat_sample(
            {{4{in_dc_diff_q[SW]}}, in_dc_diff_q}
        ) : in_x_q_s0;
        in_z_i_s1 <= in_dc_enable_s0 ? sat_sample(
            {{4{in_alt_diff_i[SW]}}, in_alt_diff_i}
        ) : in_x_i_s0;
        in_z_q_s1 <= in_dc_enable_s0 ? sat_sample(
            {{4{in_alt_diff_q[SW]}}, in_alt_diff_q}
        ) : in_x_q_s0;
        in_sel_s1      <= in_dc_use_cm;
        in_dc_err_i_s1 <= in_dc_err_i;
        in_dc_err_q_s1 <= in_dc_err_q;
      end
    end
  end

  // ==========================================================================
  // Stage 1: clipped-run count
  // ==========================================================================
  // The raw sample is compared, before DC removal, because the converter's
  // rail only sits on one code ahead of the correction. The threshold is the
  // 12-bit top code at every width, so a narrower converter's rail is seen.
  wire in_rail_i = (in_x_i_s0 >= RAIL_POS) | (in_x_i_s0 <= RAIL_NEG);
  wire in_rail_q = (in_x_q_s0 >= RAIL_POS) | (in_x_q_s0 <= RAIL_NEG);
  wire in_clip_both = in_rail_i & in_rail_q;
  wire in_clip_either = in_rail_i | in_rail_q;

  // A run starts only where the count first reaches N, so a saturated count
  // on a held rail cannot start another after the lockout.
  reg [7:0] in_clip_cnt;
  reg in_clip_either_s1;
  reg in_clip_start_s1;

  wire [8:0] in_clip_cnt_next = {1'b0, in_clip_cnt} + 9'd1;
  wire in_clip_first = in_clip_both & (in_clip_cnt_next == {1'b0, in_clip_run_s0});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_clip_cnt       <= 8'd0;
      in_clip_either_s1 <= 1'b0;
      in_clip_start_s1  <= 1'b0;
    end else if (in_v_s0) begin
      in_clip_either_s1 <= in_clip_either;
      in_clip_start_s1  <= in_clip_first;
      if (!in_clip_both) begin
        in_clip_cnt <= 8'd0;
      end else if (in_clip_cnt != CLIP_CNT_MAX) begin
        in_clip_cnt <= in_clip_cnt + 8'd1;
      end
    end
  end

  // ==========================================================================
  // Blanker state ahead of the level
  // ==========================================================================
  // The previous sample's blanker state is written by the time this sample
  // reaches stage 2, so the clipped-run trigger and the sure blank are formed
  // there, ahead of the input mean's update.
  reg  [ 7:0] in_hold_cnt;
  reg  [ 7:0] in_run_cnt;
  reg  [15:0] in_lockout_cnt;
  wire        in_locked;
  wire        in_held;
  wire        in_clip;
  wire        in_sure;

  assign in_locked = in_lockout_cnt != 16'd0;
  assign in_held   = in_blanking & (in_hold_cnt != 8'd0);
  assign in_clip   = in_clip_enable_s0 & (in_clip_start_s1 | (in_blanking & in_clip_either_s1));
  assign in_sure   = in_imp_enable_s0 & (in_run_cnt < in_imp_max_run_s0) & ((in_clip & ~in_locked) | in_held);

  // ==========================================================================
  // Stage 2: gain partial products
  // ==========================================================================
  // The gain is multiplied in two byte halves here and summed with the
  // rounding in stage 3, so the loop from the gain update back to the
  // multiply still closes in the 4 clocks between samples.
  reg        [      AGC_W-1:0] in_agc_acc;
  wire       [PCPM_GAIN_W-1:0] in_gain = in_agc_acc[AGC_W-1:AGC_EXTRA_W];
  wire       [  GAIN_HALF_W:0] in_gain_high = {1'b0, in_gain[PCPM_GAIN_W-1:GAIN_HALF_W]};
  wire       [  GAIN_HALF_W:0] in_gain_low = {1'b0, in_gain[GAIN_HALF_W-1:0]};

  reg                          in_v_s2;
  reg signed [     PART_W-1:0] in_part_hi_i_s2;
  reg signed [     PART_W-1:0] in_part_lo_i_s2;
  reg signed [     PART_W-1:0] in_part_hi_q_s2;
  reg signed [     PART_W-1:0] in_part_lo_q_s2;
  reg signed [     PART_W-1:0] in_alt_hi_i_s2;
  reg signed [     PART_W-1:0] in_alt_lo_i_s2;
  reg signed [     PART_W-1:0] in_alt_hi_q_s2;
  reg signed [     PART_W-1:0] in_alt_lo_q_s2;
  reg signed [         SW-1:0] in_y_i_s2;
  reg signed [         SW-1:0] in_y_q_s2;
  reg signed [         SW-1:0] in_z_i_s2;
  reg signed [         SW-1:0] in_z_q_s2;
  reg                          in_sel_s2;
  // Signed, so that the shift of the error stays arithmetic
  wire signed [         DC_W:0] in_dc_grid = {(DC_W + 1) {1'b1}} << in_dc_clear_s0;
  reg signed [         DC_W:0] in_dc_step_i_s2;
  reg signed [         DC_W:0] in_dc_step_q_s2;

  reg                          in_clip_s2;
  reg                          in_sure_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_v_s2         <= 1'b0;
      in_part_hi_i_s2 <= {PART_W{1'b0}};
      in_part_lo_i_s2 <= {PART_W{1'b0}};
      in_part_hi_q_s2 <= {PART_W{1'b0}};
      in_part_lo_q_s2 <= {PART_W{1'b0}};
      in_alt_hi_i_s2  <= {PART_W{1'b0}};
      in_alt_lo_i_s2  <= {PART_W{1'b0}};
      in_alt_hi_q_s2  <= {PART_W{1'b0}};
      in_alt_lo_q_s2  <= {PART_W{1'b0}};
      in_y_i_s2       <= {SW{1'b0}};
      in_y_q_s2       <= {SW{1'b0}};
      in_z_i_s2       <= {SW{1'b0}};
      in_z_q_s2       <= {SW{1'b0}};
      in_sel_s2       <= 1'b0;
      in_dc_step_i_s2 <= {(DC_W + 1) {1'b0}};
      in_dc_step_q_s2 <= {(DC_W + 1) {1'b0}};
      in_clip_s2      <= 1'b0;
      in_sure_s2      <= 1'b0;
    end else begin
      in_v_s2 <= in_v_s1;
      if (in_v_s1) begin
        in_clip_s2      <= in_clip;
        in_sure_s2      <= in_sure;
        in_part_hi_i_s2 <= in_y_i_s1 * $signed(in_gain_high);
        in_part_lo_i_s2 <= in_y_i_s1 * $signed(in_gain_low);
        in_part_hi_q_s2 <= in_y_q_s1 * $signed(in_gain_high);
        in_part_lo_q_s2 <= in_y_q_s1 * $signed(in_gain_low);
        in_alt_hi_i_s2  <= in_z_i_s1 * $signed(in_gain_high);
        in_alt_lo_i_s2  <= in_z_i_s1 * $signed(in_gain_low);
        in_alt_hi_q_s2  <= in_z_q_s1 * $signed(in_gain_high);
        in_alt_lo_q_s2  <= in_z_q_s1 * $signed(in_gain_low);
        in_y_i_s2       <= in_y_i_s1;
        in_y_q_s2       <= in_y_q_s1;
        in_z_i_s2       <= in_z_i_s1;
        in_z_q_s2       <= in_z_q_s1;
        in_sel_s2       <= in_sel_s1;
        in_dc_step_i_s2 <= (in_dc_err_i_s1 >>> in_dc_shift_s0) & in_dc_grid;
        in_dc_step_q_s2 <= (in_dc_err_q_s1 >>> in_dc_shift_s0) & in_dc_grid;
      end
    end
  end

  // ==========================================================================
  // Stage 3: DC estimate update, gain rounding
  // ==========================================================================
  // The top sum bit and the rounded-off product bits are dropped by design
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PROD_W-1:0] in_round_i = ($signed(
      {{(PROD_W - PART_W - GAIN_HALF_W) {in_part_hi_i_s2[PART_W-1]}}, in_part_hi_i_s2, {GAIN_HALF_W{1'b0}}}
  ) + {{(PROD_W - PART_W) {in_part_lo_i_s2[PART_W-1]}}, in_part_lo_i_s2}) + GAIN_HALF;
  wire signed [PROD_W-1:0] in_round_q = ($signed(
      {{(PROD_W - PART_W - GAIN_HALF_W) {in_part_hi_q_s2[PART_W-1]}}, in_part_hi_q_s2, {GAIN_HALF_W{1'b0}}}
  ) + {{(PROD_W - PART_W) {in_part_lo_q_s2[PART_W-1]}}, in_part_lo_q_s2}) + GAIN_HALF;
  wire signed [PROD_W-1:0] in_alt_round_i = ($signed(
      {{(PROD_W - PART_W - GAIN_HALF_W) {in_alt_hi_i_s2[PART_W-1]}}, in_alt_hi_i_s2, {GAIN_HALF_W{1'b0}}}
  ) + {{(PROD_W - PART_W) {in_alt_lo_i_s2[PART_W-1]}}, in_alt_lo_i_s2}) + GAIN_HALF;
  wire signed [PROD_W-1:0] in_alt_round_q = ($signed(
      {{(PROD_W - PART_W - GAIN_HALF_W) {in_alt_hi_q_s2[PART_W-1]}}, in_alt_hi_q_s2, {GAIN_HALF_W{1'b0}}}
  ) + {{(PROD_W - PART_W) {in_alt_lo_q_s2[PART_W-1]}}, in_alt_lo_q_s2}) + GAIN_HALF;
  wire signed [DC_W:0] in_dc_next_i = in_dc_est_i + in_dc_step_i_s2;
  wire signed [DC_W:0] in_dc_next_q = in_dc_est_q + in_dc_step_q_s2;
  wire signed [DC_SUM_W-1:0] in_dc_wide_i = {{(DC_SUM_W - DC_W - 1) {in_dc_next_i[DC_W]}}, in_dc_next_i};
  wire signed [DC_SUM_W-1:0] in_dc_wide_q = {{(DC_SUM_W - DC_W - 1) {in_dc_next_q[DC_W]}}, in_dc_next_q};
  /* verilator lint_on UNUSEDSIGNAL */

  // The input mean moves toward the sample by a fraction of the error. Fine
  // bits left by a shift above 16 can carry a coarser step up to 7 below
  // the sample, so the sum is clamped to avoid a wrap on the negative rail.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_dc_est_i <= {DC_W{1'b0}};
      in_dc_est_q <= {DC_W{1'b0}};
    end else if (in_v_s2) begin
      if (!in_dc_enable_s0) begin
        in_dc_est_i <= {DC_W{1'b0}};
        in_dc_est_q <= {DC_W{1'b0}};
      end else if (!in_dc_freeze_s0 && !in_sure_s2) begin
        in_dc_est_i <= sat_estimate(in_dc_wide_i);
        in_dc_est_q <= sat_estimate(in_dc_wide_q);
      end
    end
  end

  // Each sample takes the step of the third sample before it (pcpm_in_dc),
  // which is written by then at the highest input rate. The sum saturates.
  wire signed [DC_STEP_W-1:0] in_cm_step_i;
  wire signed [DC_STEP_W-1:0] in_cm_step_q;
  wire signed [DC_SUM_W-1:0] in_cm_sum_i = $signed(
      {{(DC_SUM_W - DC_W) {in_cm_est_i[DC_W-1]}}, in_cm_est_i}
  ) + in_cm_step_i;
  wire signed [DC_SUM_W-1:0] in_cm_sum_q = $signed(
      {{(DC_SUM_W - DC_W) {in_cm_est_q[DC_W-1]}}, in_cm_est_q}
  ) + in_cm_step_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_cm_est_i <= {DC_W{1'b0}};
      in_cm_est_q <= {DC_W{1'b0}};
    end else if (in_v_s2) begin
      if (!in_dc_enable_s0) begin
        in_cm_est_i <= {DC_W{1'b0}};
        in_cm_est_q <= {DC_W{1'b0}};
      end else if (!in_dc_freeze_s0) begin
        in_cm_est_i <= sat_estimate(in_cm_sum_i);
        in_cm_est_q <= sat_estimate(in_cm_sum_q);
      end
    end
  end

  // Selection: each sample takes the compare of the third sample before it,
  // in the same way as the constant-modulus step
  reg [SEL_SLOTS-1:0] in_sel_slot;
  reg [SEL_SLOT_W-1:0] in_sel_put;
  reg [SEL_SLOT_W-1:0] in_sel_get;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_dc_use_cm <= 1'b0;
      in_sel_get   <= SEL_TAKE_RESET;
    end else if (in_v_s2) begin
      in_sel_get <= in_sel_get + 1'b1;
      if (!in_dc_enable_s0) begin
        in_dc_use_cm <= 1'b0;
      end else if (!in_dc_freeze_s0) begin
        in_dc_use_cm <= in_sel_slot[in_sel_get];
      end
    end
  end

  assign in_dc_i = in_dc_use_cm ? in_cm_est_i[DC_W-1:DC_FRAC_W] : in_dc_est_i[DC_W-1:DC_FRAC_W];
  assign in_dc_q = in_dc_use_cm ? in_cm_est_q[DC_W-1:DC_FRAC_W] : in_dc_est_q[DC_W-1:DC_FRAC_W];
  assign in_dc_sel = in_dc_use_cm;

  reg                    in_v_s3;
  reg signed [   SW-1:0] in_g_i_s3;
  reg signed [   SW-1:0] in_g_q_s3;
  reg        [THR_W-1:0] in_imp_thr_s3;
  reg        [      3:0] in_agc_attack_s3;
  reg        [      3:0] in_agc_decay_s3;
  reg                    in_agc_enable_s3;
  reg        [      7:0] in_imp_hold_s3;
  reg        [      7:0] in_imp_max_run_s3;
  reg                    in_imp_enable_s3;
  reg        [     15:0] in_imp_lockout_s3;
  reg                    in_clip_s3;
  reg signed [   SW-1:0] in_y_i_s3;
  reg signed [   SW-1:0] in_y_q_s3;
  reg signed [   SW-1:0] in_h_i_s3;
  reg signed [   SW-1:0] in_h_q_s3;
  reg signed [   SW-1:0] in_z_i_s3;
  reg signed [   SW-1:0] in_z_q_s3;
  reg                    in_sel_s3;
  reg                    in_dc_enable_s3;
  reg                    in_dc_move_s3;
  reg        [      4:0] in_dc_shift_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_v_s3           <= 1'b0;
      in_g_i_s3         <= {SW{1'b0}};
      in_g_q_s3         <= {SW{1'b0}};
      in_imp_thr_s3     <= {THR_W{1'b0}};
      in_agc_attack_s3  <= 4'd0;
      in_agc_decay_s3   <= 4'd0;
      in_agc_enable_s3  <= 1'b0;
      in_imp_hold_s3    <= 8'd0;
      in_imp_max_run_s3 <= 8'd0;
      in_imp_enable_s3  <= 1'b0;
      in_imp_lockout_s3 <= 16'd0;
      in_clip_s3        <= 1'b0;
      in_y_i_s3         <= {SW{1'b0}};
      in_y_q_s3         <= {SW{1'b0}};
      in_h_i_s3         <= {SW{1'b0}};
      in_h_q_s3         <= {SW{1'b0}};
      in_z_i_s3         <= {SW{1'b0}};
      in_z_q_s3         <= {SW{1'b0}};
      in_sel_s3         <= 1'b0;
      in_dc_enable_s3   <= 1'b0;
      in_dc_move_s3     <= 1'b0;
      in_dc_shift_s3    <= 5'd0;
    end else begin
      in_v_s3 <= in_v_s2;
      if (in_v_s2) begin
        in_g_i_s3         <= sat_sample(in_round_i[PROD_W-1:GAIN_FRAC_W]);
        in_g_q_s3         <= sat_sample(in_round_q[PROD_W-1:GAIN_FRAC_W]);
        in_imp_thr_s3     <= in_imp_mult_s0 * in_agc_ref_s0;
        in_agc_attack_s3  <= in_agc_attack_s0;
        in_agc_decay_s3   <= in_agc_decay_s0;
        in_agc_enable_s3  <= in_agc_enable_s0;
        in_imp_hold_s3    <= in_imp_hold_s0;
        in_imp_max_run_s3 <= in_imp_max_run_s0;
        in_imp_enable_s3  <= in_imp_enable_s0;
        in_imp_lockout_s3 <= in_imp_lockout_s0;
        in_clip_s3        <= in_clip_s2;
        in_y_i_s3         <= in_y_i_s2;
        in_y_q_s3         <= in_y_q_s2;
        in_h_i_s3         <= sat_sample(in_alt_round_i[PROD_W-1:GAIN_FRAC_W]);
        in_h_q_s3         <= sat_sample(in_alt_round_q[PROD_W-1:GAIN_FRAC_W]);
        in_z_i_s3         <= in_z_i_s2;
        in_z_q_s3         <= in_z_q_s2;
        in_sel_s3         <= in_sel_s2;
        in_dc_enable_s3   <= in_dc_enable_s0;
        in_dc_move_s3     <= in_dc_enable_s0 & ~in_dc_freeze_s0;
        in_dc_shift_s3    <= in_dc_shift_s0;
      end
    end
  end

  // ==========================================================================
  // Stage 4: level error, gain step and impulse threshold
  // ==========================================================================
  // |I| + |Q| is formed as the ones' complement magnitudes plus the two sign
  // bits, so the level, the error and the comparison share one adder each.
  wire in_sign_i = in_g_i_s3[SW-1];
  wire in_sign_q = in_g_q_s3[SW-1];
  wire [SW-1:0] in_ones_i = in_g_i_s3 ^ {SW{in_sign_i}};
  wire [SW-1:0] in_ones_q = in_g_q_s3 ^ {SW{in_sign_q}};
  wire [LEVEL_W-1:0] in_level = {1'b0, in_ones_i} + {1'b0, in_ones_q} + in_sign_i + in_sign_q;
  wire signed [ERR_W-1:0] in_level_err = $signed(
      {2'b00, in_agc_ref_s0}
  ) - $signed(
      {1'b0, in_level}
  );
  wire in_over = {3'b000, in_level, 4'b0000} > in_imp_thr_s3;
  // Both shifts are formed and the sign of the error picks one, so the
  // sign does not wait in front of the shifter.
  wire signed [ERR_W-1:0] in_step_attack = in_level_err >>> in_agc_attack_s3;
  wire signed [ERR_W-1:0] in_step_decay = in_level_err >>> in_agc_decay_s3;

  reg in_v_s4;
  reg signed [SW-1:0] in_g_i_s4;
  reg signed [SW-1:0] in_g_q_s4;
  reg signed [ERR_W-1:0] in_agc_step_s4;
  reg in_over_s4;
  reg in_clip_s4;
  reg signed [SW-1:0] in_cm_g_i_s4;
  reg signed [SW-1:0] in_cm_g_q_s4;
  reg signed [SW-1:0] in_cm_y_i_s4;
  reg signed [SW-1:0] in_cm_y_q_s4;
  reg [SW-1:0] in_gap_i_s4;
  reg [SW-1:0] in_gap_q_s4;

  // |g - h| of each rail, the two estimates apart in gained LSBs
  wire signed [SW:0] in_gap_i = in_g_i_s3 - in_h_i_s3;
  wire signed [SW:0] in_gap_q = in_g_q_s3 - in_h_q_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_v_s4        <= 1'b0;
      in_g_i_s4      <= {SW{1'b0}};
      in_g_q_s4      <= {SW{1'b0}};
      in_agc_step_s4 <= {ERR_W{1'b0}};
      in_over_s4     <= 1'b0;
      in_clip_s4     <= 1'b0;
      in_cm_g_i_s4   <= {SW{1'b0}};
      in_cm_g_q_s4   <= {SW{1'b0}};
      in_cm_y_i_s4   <= {SW{1'b0}};
      in_cm_y_q_s4   <= {SW{1'b0}};
      in_gap_i_s4    <= {SW{1'b0}};
      in_gap_q_s4    <= {SW{1'b0}};
    end else begin
      in_v_s4 <= in_v_s3;
      if (in_v_s3) begin
        in_g_i_s4      <= in_g_i_s3;
        in_g_q_s4      <= in_g_q_s3;
        in_agc_step_s4 <= in_level_err[ERR_W-1] ? in_step_attack : in_step_decay;
        in_over_s4     <= in_over;
        in_clip_s4     <= in_clip_s3;
        in_cm_g_i_s4   <= in_sel_s3 ? in_g_i_s3 : in_h_i_s3;
        in_cm_g_q_s4   <= in_sel_s3 ? in_g_q_s3 : in_h_q_s3;
        in_cm_y_i_s4   <= in_sel_s3 ? in_y_i_s3 : in_z_i_s3;
        in_cm_y_q_s4   <= in_sel_s3 ? in_y_q_s3 : in_z_q_s3;
        in_gap_i_s4    <= magnitude(in_gap_i);
        in_gap_q_s4    <= magnitude(in_gap_q);
      end
    end
  end

  // ==========================================================================
  // Stage 5: blanker decision
  // ==========================================================================
  wire in_trigger = in_imp_enable_s3 & (in_over_s4 | in_clip_s4) & ~in_locked;
  wire in_want = in_imp_enable_s3 & (in_trigger | in_held);
  wire in_level_step = in_want & (in_run_cnt >= in_imp_max_run_s3);
  wire in_blank_now = in_want & ~in_level_step;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_hold_cnt    <= 8'd0;
      in_run_cnt     <= 8'd0;
      in_lockout_cnt <= 16'd0;
      in_blanking    <= 1'b0;
    end else if (in_v_s4) begin
      in_blanking <= in_blank_now;

      if (in_blank_now) begin
        in_run_cnt  <= in_run_cnt + 8'd1;
        in_hold_cnt <= in_trigger ? in_imp_hold_s3 : in_hold_cnt - 8'd1;
      end else begin
        in_run_cnt  <= 8'd0;
        in_hold_cnt <= 8'd0;
      end

      if (in_level_step) begin
        in_lockout_cnt <= in_imp_lockout_s3;
      end else if (in_locked) begin
        in_lockout_cnt <= in_lockout_cnt - 16'd1;
      end
    end
  end

  // ==========================================================================
  // Stage 5: gain integrator
  // ==========================================================================
  wire signed [AGC_W+1:0] in_agc_sum = $signed(
      {2'b00, in_agc_acc}
  ) + {{4{in_agc_step_s4[ERR_W-1]}}, in_agc_step_s4};
  wire in_agc_low = in_agc_sum[AGC_W+1];
  wire in_agc_high = ~in_agc_sum[AGC_W+1] & in_agc_sum[AGC_W];
  wire in_agc_update = in_v_s4 & in_agc_enable_s3 & ~in_blank_now;

  // The step is under 2^17 in magnitude, so two extra sum bits tell both
  // overflow directions apart and the integrator clamps instead of wrapping.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_agc_acc <= AGC_UNITY;
    end else if (in_agc_update) begin
      if (in_agc_low) begin
        in_agc_acc <= {AGC_W{1'b0}};
      end else if (in_agc_high) begin
        in_agc_acc <= AGC_MAX;
      end else begin
        in_agc_acc <= in_agc_sum[AGC_W-1:0];
      end
    end
  end

  assign in_agc_gain = in_gain;

  // ==========================================================================
  // Stage 5: constant-modulus step from its gained sample and the blank
  // ==========================================================================
  // The strobe is only compared with the compare's own by the checker, and
  // the low bits of M fall below the fraction
  /* verilator lint_off UNUSEDSIGNAL */
  wire                in_power_valid;
  wire [   POW_W-1:0] in_power;
  /* verilator lint_on UNUSEDSIGNAL */

  pcpm_in_dc #(
      .STEP_W(DC_STEP_W)
  ) u_dc (
      .clk      (clk),
      .rst_n    (rst_n),
      .dc_valid (in_v_s4),
      .dc_g_i   (in_cm_g_i_s4),
      .dc_g_q   (in_cm_g_q_s4),
      .dc_y_i   (in_cm_y_i_s4),
      .dc_y_q   (in_cm_y_q_s4),
      .dc_blank (in_blank_now),
      .dc_enable(in_dc_enable_s3),
      .dc_move  (in_dc_move_s3),
      .dc_shift (in_dc_shift_s3),
      .dc_take  (in_v_s2),
      .dc_step_i(in_cm_step_i),
      .dc_step_q(in_cm_step_q),
      .dc_power_valid(in_power_valid),
      .dc_power (in_power)
  );

  // ==========================================================================
  // Selection compare
  // ==========================================================================
  // One multiplier squares I in the clock after stage 4 and Q in the next,
  // by bytes of the magnitude. The sum meets M in the clock where the
  // constant-modulus pipeline of the same sample reads it (c4).

  reg                 in_sq_v_k1;
  reg                 in_sq_v_k2;
  reg                 in_sq_v_k3;
  reg                 in_sq_v_k4;
  reg  [      SW-1:0] in_gap_q_k1;
  reg  [SW+HALF_W-1:0] in_sq_hi;
  reg  [SW+HALF_W-1:0] in_sq_lo;
  reg  [    SQ_W-1:0] in_sq_i_k2;
  reg  [    SQ_W-1:0] in_sq_q_k3;
  reg  [    SQ_W-1:0] in_sq_i_k3;
  reg  [SQ_SUM_W-1:0] in_sq_sum_k4;

  wire [      SW-1:0] in_sq_in = in_sq_v_k1 ? in_gap_q_k1 : in_gap_i_s4;
  wire [    SQ_W-1:0] in_sq = {in_sq_hi, {HALF_W{1'b0}}} + {{HALF_W{1'b0}}, in_sq_lo};
  wire in_sel_far = in_sq_sum_k4 > {{(SQ_SUM_W - POW_W + SEL_SHIFT) {1'b0}}, in_power[POW_W-1:SEL_SHIFT]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_sq_v_k1   <= 1'b0;
      in_sq_v_k2   <= 1'b0;
      in_sq_v_k3   <= 1'b0;
      in_sq_v_k4   <= 1'b0;
      in_gap_q_k1  <= {SW{1'b0}};
      in_sq_hi     <= {(SW + HALF_W) {1'b0}};
      in_sq_lo     <= {(SW + HALF_W) {1'b0}};
      in_sq_i_k2   <= {SQ_W{1'b0}};
      in_sq_i_k3   <= {SQ_W{1'b0}};
      in_sq_q_k3   <= {SQ_W{1'b0}};
      in_sq_sum_k4 <= {SQ_SUM_W{1'b0}};
    end else begin
      in_sq_v_k1 <= in_v_s4;
      in_sq_v_k2 <= in_sq_v_k1;
      in_sq_v_k3 <= in_sq_v_k2;
      in_sq_v_k4 <= in_sq_v_k3;
      if (in_v_s4) begin
        in_gap_q_k1 <= in_gap_q_s4;
      end
      if (in_v_s4 || in_sq_v_k1) begin
        in_sq_hi <= in_sq_in * in_sq_in[SW-1:HALF_W];
        in_sq_lo <= in_sq_in * in_sq_in[HALF_W-1:0];
      end
      if (in_sq_v_k1) begin
        in_sq_i_k2 <= in_sq;
      end
      if (in_sq_v_k2) begin
        in_sq_i_k3 <= in_sq_i_k2;
        in_sq_q_k3 <= in_sq;
      end
      if (in_sq_v_k3) begin
        in_sq_sum_k4 <= {1'b0, in_sq_i_k3} + {1'b0, in_sq_q_k3};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_sel_slot <= {SEL_SLOTS{1'b0}};
      in_sel_put  <= {SEL_SLOT_W{1'b0}};
    end else if (in_sq_v_k4) begin
      in_sel_slot[in_sel_put] <= in_sel_far;
      in_sel_put              <= in_sel_put + 1'b1;
    end
  end

  // ==========================================================================
  // Output
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid      <= 1'b0;
      in_i          <= {SW{1'b0}};
      in_q          <= {SW{1'b0}};
      in_blank      <= 1'b0;
      in_ev_impulse <= 1'b0;
      in_ev_blanked <= 1'b0;
    end else begin
      in_valid      <= in_v_s4;
      in_ev_impulse <= in_v_s4 & in_blank_now & ~in_blanking;
      in_ev_blanked <= in_v_s4 & in_blank_now;
      if (in_v_s4) begin
        in_i     <= in_blank_now ? {SW{1'b0}} : in_g_i_s4;
        in_q     <= in_blank_now ? {SW{1'b0}} : in_g_q_s4;
        in_blank <= in_blank_now;
      end
    end
  end

  // ==========================================================================
  // Functions
  // ==========================================================================
  function automatic [DC_W-1:0] sat_estimate;
    input signed [DC_SUM_W-1:0] value;
    begin
      if (value > $signed({{(DC_SUM_W - DC_W) {1'b0}}, DC_MAX})) begin
        sat_estimate = DC_MAX;
      end else if (value < $signed({{(DC_SUM_W - DC_W) {1'b1}}, DC_MIN})) begin
        sat_estimate = DC_MIN;
      end else begin
        sat_estimate = value[DC_W-1:0];
      end
    end
  endfunction

  // |value| for a value of -65535 to 65535
  function automatic [SW-1:0] magnitude;
    input signed [SW:0] value;
    begin
      magnitude = value[SW] ? -value[SW-1:0] : value[SW-1:0];
    end
  endfunction

  function automatic [SW-1:0] sat_sample;
    input signed [20:0] value;
    begin
      if (value > $signed({{5{1'b0}}, SMP_MAX})) begin
        sat_sample = SMP_MAX;
      end else if (value < $signed({{5{1'b1}}, SMP_MIN})) begin
        sat_sample = SMP_MIN;
      end else begin
        sat_sample = value[SW-1:0];
      end
    end
  endfunction

endmodule

`default_nettype wire
