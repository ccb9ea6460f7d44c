// ============================================================================
// pcpm_srch.v : trellis-scored frequency search and verify growth
// ============================================================================

`default_nettype none

module pcpm_srch (
    input  wire          clk,
    input  wire          rst_n,
    input  wire [   1:0] reg_index_pair,
    input  wire [  15:0] reg_search_dwell,
    input  wire [  15:0] reg_fine_dwell,
    input  wire [  15:0] reg_coarse_step,
    input  wire [  15:0] reg_fine_step,
    input  wire [  15:0] reg_side_step,
    input  wire [   1:0] sync_srch_mode,
    input  wire          sync_srch_start,
    input  wire          sync_hyp_sel,
    input  wire          ssp_rot_valid,
    input  wire [   7:0] ssp_rot_sym_id,
    input  wire          ssp_rot_blank,
    input  wire [1151:0] ssp_rot_re,
    input  wire [1151:0] ssp_rot_im,
    output reg           srch_rot_bank,
    output reg           srch_done,
    output reg  [   3:0] srch_index,
    output reg           srch_hyp,
    output reg  [  35:0] srch_contrast,
    output reg           srch_inc_valid,
    output reg  [  19:0] srch_peak_inc,
    output reg  [  19:0] srch_res_inc,
    output reg  [  19:0] srch_fll_inc,
    output reg           srch_inc_blank
);

  `include "pcpm_defs.vh"

  // ==========================================================================
  // Modes and widths
  // ==========================================================================
  localparam [1:0] MODE_OFF = 2'd0;
  localparam [1:0] MODE_COARSE = 2'd1;
  localparam [1:0] MODE_FINE = 2'd2;
  localparam [1:0] MODE_VERIFY = 2'd3;

  localparam integer NT = 16;
  localparam integer AW = 17;  // phase accumulator, 2^-17 cycle
  localparam integer GW = PCPM_METRIC_W;
  localparam integer SW = 36;  // score

  // offset of a slot in grid steps, doubled for the 2^-17 cycle accumulator
  function signed [5:0] coef;
    input [1:0] mode;
    input [3:0] slot;
    begin
      case (mode)
        MODE_COARSE: coef = {2'b00, slot[2:0], 1'b0} - 6'sd7;
        MODE_FINE:   coef = {1'b0, slot, 1'b0} - 6'sd14;
        MODE_VERIFY: coef = (slot == 4'd0) ? -6'sd2 : (slot == 4'd2) ? 6'sd2 : 6'sd0;
        default:     coef = 6'sd0;
      endcase
    end
  endfunction

  function [3:0] final_slot;
    input [1:0] mode;
    begin
      case (mode)
        MODE_COARSE: final_slot = 4'd15;
        MODE_FINE:   final_slot = 4'd14;
        default:     final_slot = 4'd3;
      endcase
    end
  endfunction

  // bank copied first, read by the first slots of a symbol
  function first_bank;
    input [1:0] mode;
    input hyp;
    begin
      first_bank = (mode == MODE_COARSE) ? 1'b0 : hyp;
    end
  endfunction

  function slot_hyp;
    input [1:0] mode;
    input hyp;
    input [3:0] slot;
    begin
      case (mode)
        MODE_COARSE: slot_hyp = slot[3];
        MODE_VERIFY: slot_hyp = hyp ^ (slot == 4'd3);
        default:     slot_hyp = hyp;
      endcase
    end
  endfunction

  // ==========================================================================
  // Dwell settings, taken at the start
  // ==========================================================================
  reg [ 1:0] srch_mode_r;
  reg        srch_hyp_r;
  reg [ 3:0] srch_k0_r;
  reg [ 3:0] srch_k1_r;
  reg [15:0] srch_step_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srch_mode_r <= MODE_OFF;
      srch_hyp_r  <= 1'b0;
      srch_k0_r   <= PCPM_K0_4_5;
      srch_k1_r   <= PCPM_K1_4_5;
      srch_step_r <= 16'd0;
    end else if (sync_srch_start) begin
      srch_mode_r <= sync_srch_mode;
      srch_hyp_r  <= sync_hyp_sel;
      case (reg_index_pair)
        PCPM_IDX_5_6: begin
          srch_k0_r <= PCPM_K0_5_6;
          srch_k1_r <= PCPM_K1_5_6;
        end
        PCPM_IDX_9_10: begin
          srch_k0_r <= PCPM_K0_9_10;
          srch_k1_r <= PCPM_K1_9_10;
        end
        default: begin
          srch_k0_r <= PCPM_K0_4_5;
          srch_k1_r <= PCPM_K1_4_5;
        end
      endcase
      case (sync_srch_mode)
        MODE_COARSE: srch_step_r <= reg_coarse_step;
        MODE_FINE:   srch_step_r <= reg_fine_step;
        default:     srch_step_r <= reg_side_step;
      endcase
    end
  end

  // ==========================================================================
  // Trellis offsets
  // ==========================================================================
  // The offsets are registered from the settings. They are ready two clocks
  // after the start, which is also the earliest slot.
  reg     [   AW-1:0] srch_offset_r[0:NT-1];
  reg     [NT*AW-1:0] offset;
  reg     [      5:0] factor;
  integer             j;
  integer             i;

  always @(*) begin
    for (j = 0; j < NT; j = j + 1) begin
      factor = coef(srch_mode_r, j[3:0]);
      offset[AW*j+:AW] = {{(AW - 6) {factor[5]}}, factor} * {1'b0, srch_step_r};
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < NT; i = i + 1) begin
      srch_offset_r[i] <= offset[AW*i+:AW];
    end
  end

  // ==========================================================================
  // Symbol intake
  // ==========================================================================
  reg         srch_full_r;
  reg  [ 3:0] srch_guard_r;
  reg  [15:0] srch_left_r;

  wire [15:0] dwell = (sync_srch_mode == MODE_FINE) ? reg_fine_dwell : reg_search_dwell;
  wire        running = (srch_mode_r != MODE_OFF) & ~srch_full_r;
  wire        accept = ssp_rot_valid & running & ~sync_srch_start;
  wire        verify = (srch_mode_r == MODE_VERIFY);
  wire        take_count = ~verify & srch_guard_r[3];
  wire        take_last = take_count & (srch_left_r == 16'd1);

  // a dwell of 0 acts as 1
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srch_full_r  <= 1'b0;
      srch_guard_r <= 4'd0;
      srch_left_r  <= 16'd1;
    end else if (sync_srch_start) begin
      srch_full_r  <= 1'b0;
      srch_guard_r <= 4'd0;
      srch_left_r  <= (dwell == 16'd0) ? 16'd1 : dwell;
    end else if (accept && !verify) begin
      srch_full_r <= take_last;
      if (take_count) begin
        srch_left_r <= srch_left_r - 16'd1;
      end else begin
        srch_guard_r <= srch_guard_r + 4'd1;
      end
    end
  end

  // ==========================================================================
  // Bank copy
  // ==========================================================================
  // The first bank is copied in the clock of ssp_rot_valid and the other one
  // in the next clock, while srch_rot_bank points at it.
  reg srch_second_r;
  reg [1151:0] srch_bank0_re;
  reg [1151:0] srch_bank0_im;
  reg [1151:0] srch_bank1_re;
  reg [1151:0] srch_bank1_im;

  wire next_first = sync_srch_start ? first_bank(
      sync_srch_mode, sync_hyp_sel
  ) : first_bank(
      srch_mode_r, srch_hyp_r
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srch_second_r <= 1'b0;
      srch_rot_bank <= 1'b0;
    end else begin
      srch_second_r <= accept;
      srch_rot_bank <= next_first ^ accept;
    end
  end

  wire copy_en = accept | srch_second_r;

  always @(posedge clk) begin
    if (copy_en && !srch_rot_bank) begin
      srch_bank0_re <= ssp_rot_re;
      srch_bank0_im <= ssp_rot_im;
    end
    if (copy_en && srch_rot_bank) begin
      srch_bank1_re <= ssp_rot_re;
      srch_bank1_im <= ssp_rot_im;
    end
  end

  // ==========================================================================
  // Slot sequencer
  // ==========================================================================
  // A symbol that arrives while the slots of the previous one still run
  // waits one symbol in the pending register.
  reg srch_pend_r;
  reg [7:0] srch_pend_sym_r;
  reg [2:0] srch_pend_meta_r;
  reg srch_slot_valid_r;
  reg [3:0] srch_slot_r;
  reg [7:0] srch_slot_sym_r;
  reg [2:0] srch_slot_meta_r;

  wire [3:0] last_slot = final_slot(srch_mode_r);
  wire slot_last = srch_slot_valid_r & (srch_slot_r == last_slot);
  wire slot_free = ~srch_slot_valid_r | slot_last;
  wire take_pend = srch_pend_r & slot_free;
  wire take_new = accept & slot_free & ~srch_pend_r;
  wire issue = (take_pend | take_new) & ~sync_srch_start;
  wire next_valid = issue | (srch_slot_valid_r & ~slot_last & ~sync_srch_start);
  wire [3:0] next_slot = issue ? 4'd0 : srch_slot_r + 4'd1;
  wire [7:0] next_sym = take_pend ? srch_pend_sym_r : issue ? ssp_rot_sym_id : srch_slot_sym_r;
  // {blank mark, counted, last of the dwell}
  wire [2:0] new_meta = {ssp_rot_blank, take_count, take_last};
  wire [2:0] next_meta = take_pend ? srch_pend_meta_r : issue ? new_meta : srch_slot_meta_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srch_pend_r       <= 1'b0;
      srch_pend_sym_r   <= 8'd0;
      srch_pend_meta_r  <= 3'd0;
      srch_slot_valid_r <= 1'b0;
      srch_slot_r       <= 4'd0;
      srch_slot_sym_r   <= 8'd0;
      srch_slot_meta_r  <= 3'd0;
    end else begin
      if (sync_srch_start) begin
        srch_pend_r <= 1'b0;
      end else if (accept && !take_new) begin
        srch_pend_r      <= 1'b1;
        srch_pend_sym_r  <= ssp_rot_sym_id;
        srch_pend_meta_r <= new_meta;
      end else if (take_pend) begin
        srch_pend_r <= 1'b0;
      end
      srch_slot_valid_r <= next_valid;
      srch_slot_r       <= next_slot;
      srch_slot_sym_r   <= next_sym;
      srch_slot_meta_r  <= next_meta;
    end
  end

  // ==========================================================================
  // Phase accumulators and issue
  // ==========================================================================
  reg  [AW-1:0] srch_acc_r                                                 [0:NT-1];

  wire [AW-1:0] next_acc = srch_acc_r[next_slot];
  wire [   3:0] next_turn = next_acc[AW-1:AW-4] + {3'b000, next_acc[AW-5]};
  wire          next_hyp = slot_hyp(srch_mode_r, srch_hyp_r, next_slot);
  wire          prev_bank = ~(next_sym[0] ^ next_hyp);
  wire [   3:0] next_k = prev_bank ? srch_k1_r : srch_k0_r;

  always @(posedge clk) begin
    for (i = 0; i < NT; i = i + 1) begin
      if (sync_srch_start) begin
        srch_acc_r[i] <= {AW{1'b0}};
      end else if (srch_slot_valid_r && srch_slot_r == i[3:0]) begin
        srch_acc_r[i] <= srch_acc_r[i] + srch_offset_r[i];
      end
    end
  end

  wire [   3:0] grow_ahead;
  wire          grow_valid;
  wire [   3:0] grow_trellis;
  wire [   2:0] grow_meta;
  wire [GW-1:0] grow;

  pcpm_srch_acs #(
      .META_W(3)
  ) u_acs (
      .clk         (clk),
      .rst_n       (rst_n),
      .acs_clear   (sync_srch_start),
      .iss_valid   (next_valid),
      .iss_trellis (next_slot),
      .iss_hyp     (next_hyp),
      .iss_turn    (next_turn),
      .iss_k       (next_k),
      .iss_meta    (next_meta),
      .bank0_re    (srch_bank0_re),
      .bank0_im    (srch_bank0_im),
      .bank1_re    (srch_bank1_re),
      .bank1_im    (srch_bank1_im),
      .grow_ahead  (grow_ahead),
      .grow_valid  (grow_valid),
      .grow_trellis(grow_trellis),
      .grow_meta   (grow_meta),
      .grow        (grow)
  );

  // ==========================================================================
  // Scores
  // ==========================================================================
  reg [SW-1:0] srch_score_r         [0:NT-1];
  reg          srch_final_valid_r;
  reg [   3:0] srch_final_trellis_r;
  reg [SW-1:0] srch_final_score_r;

  reg [SW-1:0] srch_score_ahead_r;
  reg [NT-1:0] srch_score_pick_r;

  // The score is read and its write decoded one clock ahead of its growth
  always @(posedge clk) begin
    srch_score_ahead_r <= srch_score_r[grow_ahead];
    srch_score_pick_r  <= 16'd1 << grow_ahead;
  end

  wire [SW-1:0] score_sum = srch_score_ahead_r + {{(SW - GW) {grow[GW-1]}}, grow};

  always @(posedge clk) begin
    for (i = 0; i < NT; i = i + 1) begin
      if (sync_srch_start) begin
        srch_score_r[i] <= {SW{1'b0}};
      end else if (grow_valid && grow_meta[1] && srch_score_pick_r[i]) begin
        srch_score_r[i] <= score_sum;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srch_final_valid_r <= 1'b0;
    end else begin
      srch_final_valid_r <= grow_valid & grow_meta[0] & ~sync_srch_start;
    end
  end

  always @(posedge clk) begin
    srch_final_trellis_r <= grow_trellis;
    srch_final_score_r   <= score_sum;
  end

  // ==========================================================================
  // Dwell result
  // ==========================================================================
  reg srch_fold_done_r;
  reg [3:0] srch_best_r;
  reg [SW-1:0] srch_max_r;
  reg [3:0] srch_total_lo_r;
  reg [SW-1:0] srch_total_hi_r;

  // The sum keeps its four low bits apart, so its high part is the mean
  wire first_final = (srch_final_trellis_r == 4'd0);
  wire new_max = $signed(srch_final_score_r) > $signed(srch_max_r);
  wire [   4:0] total_lo = {1'b0, first_final ? 4'd0 : srch_total_lo_r} +
                           {1'b0, srch_final_score_r[3:0]};
  wire [SW-1:0] total_hi = (first_final ? {SW{1'b0}} : srch_total_hi_r) +
                           {{4{srch_final_score_r[SW-1]}}, srch_final_score_r[SW-1:4]} +
                           {{(SW - 1) {1'b0}}, total_lo[4]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srch_fold_done_r <= 1'b0;
    end else begin
      srch_fold_done_r <= srch_final_valid_r & (srch_final_trellis_r == last_slot) &
                          ~sync_srch_start;
    end
  end

  always @(posedge clk) begin
    if (srch_final_valid_r) begin
      if (first_final || new_max) begin
        srch_best_r <= srch_final_trellis_r;
        srch_max_r  <= srch_final_score_r;
      end
      srch_total_lo_r <= total_lo[3:0];
      srch_total_hi_r <= total_hi;
    end
  end

  // The contrast is subtracted in two halves of 18 bits on two clocks
  localparam integer HW = SW / 2;

  reg          srch_diff_valid_r;
  reg [  HW:0] srch_diff_lo_r;
  reg [HW-1:0] srch_max_hi_r;
  reg [HW-1:0] srch_total_top_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srch_diff_valid_r <= 1'b0;
    end else begin
      srch_diff_valid_r <= srch_fold_done_r & ~sync_srch_start;
    end
  end

  always @(posedge clk) begin
    if (srch_fold_done_r) begin
      srch_diff_lo_r   <= {1'b0, srch_max_r[HW-1:0]} - {1'b0, srch_total_hi_r[HW-1:0]};
      srch_max_hi_r    <= srch_max_r[SW-1:HW];
      srch_total_top_r <= srch_total_hi_r[SW-1:HW];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srch_done     <= 1'b0;
      srch_index    <= 4'd0;
      srch_hyp      <= 1'b0;
      srch_contrast <= {SW{1'b0}};
    end else begin
      srch_done <= srch_diff_valid_r & ~sync_srch_start;
      if (srch_diff_valid_r) begin
        srch_contrast <= {
          srch_max_hi_r - srch_total_top_r - {{(HW - 1) {1'b0}}, srch_diff_lo_r[HW]},
          srch_diff_lo_r[HW-1:0]
        };
        if (srch_mode_r == MODE_COARSE) begin
          srch_index <= {1'b0, srch_best_r[2:0]};
          srch_hyp   <= srch_best_r[3];
        end else begin
          srch_index <= srch_best_r;
          srch_hyp   <= srch_hyp_r;
        end
      end
    end
  end

  // ==========================================================================
  // Verify increments
  // ==========================================================================
  reg [GW-1:0] srch_g_low_r;
  reg [GW-1:0] srch_g_mid_r;
  reg [GW-1:0] srch_part_r;
  reg [GW-1:0] srch_side_r;

  always @(posedge clk) begin
    if (grow_valid) begin
      case (grow_trellis[1:0])
        2'd0: srch_g_low_r <= grow;
        2'd1: begin
          srch_g_mid_r <= grow;
          srch_part_r  <= {grow[GW-2:0], 1'b0} - srch_g_low_r;
        end
        2'd2: begin
          srch_part_r <= srch_part_r - grow;
          srch_side_r <= grow - srch_g_low_r;
        end
        default: ;
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srch_inc_valid <= 1'b0;
      srch_peak_inc  <= {GW{1'b0}};
      srch_res_inc   <= {GW{1'b0}};
      srch_fll_inc   <= {GW{1'b0}};
      srch_inc_blank <= 1'b0;
    end else begin
      srch_inc_valid <= grow_valid & verify & (grow_trellis == 4'd3) & ~sync_srch_start;
      srch_inc_blank <= grow_valid & verify & (grow_trellis == 4'd3) & ~sync_srch_start
                      & grow_meta[2];
      if (grow_valid && verify && grow_trellis == 4'd3) begin
        srch_peak_inc <= srch_part_r;
        srch_res_inc  <= srch_g_mid_r - grow;
        srch_fll_inc  <= srch_side_r;
      end
    end
  end

endmodule

`default_nettype wire
