// ============================================================================
// pcpm_srch_acs.v : time-shared ACS and growth of the search trellises
// ============================================================================

`default_nettype none

module pcpm_srch_acs #(
    parameter integer META_W = 2
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              acs_clear,
    input  wire              iss_valid,
    input  wire [       3:0] iss_trellis,
    input  wire              iss_hyp,
    input  wire [       3:0] iss_turn,
    input  wire [       3:0] iss_k,
    input  wire [META_W-1:0] iss_meta,
    input  wire [    1151:0] bank0_re,
    input  wire [    1151:0] bank0_im,
    input  wire [    1151:0] bank1_re,
    input  wire [    1151:0] bank1_im,
    output wire [       3:0] grow_ahead,
    output reg               grow_valid,
    output reg  [       3:0] grow_trellis,
    output reg  [META_W-1:0] grow_meta,
    output reg  [      19:0] grow
);

  `include "pcpm_defs.vh"
  `include "pcpm_vit_defs.vh"

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam integer PW = PCPM_VIT_PM_W;
  localparam integer BW = PCPM_BM_W;
  localparam integer GW = PCPM_METRIC_W;
  localparam integer NT = 16;
  localparam [63:0] PHASE_INIT = 64'h3333_2222_1111_0000;

  // first strictly ahead of second, modulo 2^21
  function ahead;
    input [PW-1:0] first;
    input [PW-1:0] second;
    reg [PW-1:0] diff;
    begin
      diff  = first - second;
      ahead = ~diff[PW-1] & (|diff);
    end
  endfunction

  function [PW-1:0] better;
    input [PW-1:0] low;
    input [PW-1:0] high;
    begin
      better = ahead(high, low) ? high : low;
    end
  endfunction

  // The growth lies within -2^17 to 2^17 - 1, so 20 bits of the best
  // metric are enough to form it
  function [GW-1:0] best_low;
    input [PW-1:0] low;
    input [PW-1:0] high;
    begin
      best_low = ahead(high, low) ? high[GW-1:0] : low[GW-1:0];
    end
  endfunction

  // predecessor of destination {label, u} through previous symbol a
  function [3:0] pred_state;
    input [1:0] label;
    input [1:0] kmod;
    input [1:0] prev;
    reg [1:0] step;
    begin
      step       = kmod * prev;
      pred_state = {label - step, prev};
    end
  endfunction

  // ==========================================================================
  // Trellis file
  // ==========================================================================
  reg [ 16*PW-1:0] file_pm        [0:NT-1];
  reg [      63:0] file_phase     [0:NT-1];

  // ==========================================================================
  // Stage 0: state read one clock ahead of the slot
  // ==========================================================================
  reg              acs_valid_s0;
  reg [       3:0] acs_trellis_s0;
  reg              acs_hyp_s0;
  reg [       3:0] acs_turn_s0;
  reg [       3:0] acs_k_s0;
  reg [META_W-1:0] acs_meta_s0;
  reg [ 16*PW-1:0] acs_pm_s0;
  reg [      63:0] acs_phase_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acs_valid_s0 <= 1'b0;
    end else begin
      acs_valid_s0 <= iss_valid & ~acs_clear;
    end
  end

  always @(posedge clk) begin
    acs_trellis_s0 <= iss_trellis;
    acs_hyp_s0     <= iss_hyp;
    acs_turn_s0    <= iss_turn;
    acs_k_s0       <= iss_k;
    acs_meta_s0    <= iss_meta;
    acs_pm_s0      <= file_pm[iss_trellis];
    acs_phase_s0   <= file_phase[iss_trellis];
  end

  // ==========================================================================
  // Stage 1: branch metrics and predecessors per candidate
  // ==========================================================================
  // Candidate a of destination d = {label, u} sits at index 4d + a and comes
  // from state {label - k a, a} by branch metric W(a, u). The bank copy is
  // read in the slot clock itself, because the copy of the next symbol may
  // land in the clock after the last slot.
  wire    [   1151:0] bank_re = acs_hyp_s0 ? bank1_re : bank0_re;
  wire    [   1151:0] bank_im = acs_hyp_s0 ? bank1_im : bank0_im;

  reg     [64*BW-1:0] sel_mag;
  reg     [     63:0] sel_neg;
  reg     [64*PW-1:0] sel_pm;
  reg     [      3:0] pred1;
  reg     [      3:0] turned;
  reg     [      5:0] entry;
  integer             d1;
  integer             a1;

  always @(*) begin
    for (d1 = 0; d1 < 16; d1 = d1 + 1) begin
      for (a1 = 0; a1 < 4; a1 = a1 + 1) begin
        pred1 = pred_state(d1[3:2], acs_k_s0[1:0], a1[1:0]);
        turned = acs_phase_s0[4*pred1+:4] + acs_turn_s0;
        entry = {turned[1:0], a1[1:0], d1[1:0]};
        sel_mag[BW*(4*d1+a1)+:BW] = turned[2] ? bank_im[BW*entry+:BW] : bank_re[BW*entry+:BW];
        sel_neg[4*d1+a1] = turned[3];
        sel_pm[PW*(4*d1+a1)+:PW] = acs_pm_s0[PW*pred1+:PW];
      end
    end
  end

  reg              acs_valid_s1;
  reg [       3:0] acs_trellis_s1;
  reg [       3:0] acs_k_s1;
  reg [META_W-1:0] acs_meta_s1;
  reg [ 64*PW-1:0] acs_pm_s1;
  reg [      63:0] acs_phase_s1;
  reg [ 64*BW-1:0] acs_mag_s1;
  reg [      63:0] acs_neg_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acs_valid_s1 <= 1'b0;
    end else begin
      acs_valid_s1 <= acs_valid_s0 & ~acs_clear;
    end
  end

  always @(posedge clk) begin
    acs_trellis_s1 <= acs_trellis_s0;
    acs_k_s1       <= acs_k_s0;
    acs_meta_s1    <= acs_meta_s0;
    acs_pm_s1      <= sel_pm;
    acs_phase_s1   <= acs_phase_s0;
    acs_mag_s1     <= sel_mag;
    acs_neg_s1     <= sel_neg;
  end

  // ==========================================================================
  // Stage 2: candidates
  // ==========================================================================
  // A negated metric is added as its complement plus a carry, so the
  // negation needs no adder of its own.
  reg     [64*PW-1:0] cand;
  reg     [   PW-1:0] term;
  integer             c2;

  always @(*) begin
    for (c2 = 0; c2 < 64; c2 = c2 + 1) begin
      term = {{(PW - BW) {acs_mag_s1[BW*c2+BW-1]}}, acs_mag_s1[BW*c2+:BW]} ^ {PW{acs_neg_s1[c2]}};
      cand[PW*c2+:PW] = acs_pm_s1[PW*c2+:PW] + term + {{(PW - 1) {1'b0}}, acs_neg_s1[c2]};
    end
  end

  reg              acs_valid_s2;
  reg [       3:0] acs_trellis_s2;
  reg [       3:0] acs_k_s2;
  reg [META_W-1:0] acs_meta_s2;
  reg [      63:0] acs_phase_s2;
  reg [ 64*PW-1:0] acs_cand_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acs_valid_s2 <= 1'b0;
    end else begin
      acs_valid_s2 <= acs_valid_s1 & ~acs_clear;
    end
  end

  always @(posedge clk) begin
    acs_trellis_s2 <= acs_trellis_s1;
    acs_k_s2       <= acs_k_s1;
    acs_meta_s2    <= acs_meta_s1;
    acs_phase_s2   <= acs_phase_s1;
    acs_cand_s2    <= cand;
  end

  // ==========================================================================
  // Stage 3: first compare, a = 1 against 0 and a = 3 against 2
  // ==========================================================================
  reg     [32*PW-1:0] win;
  reg     [     31:0] pick;
  integer             p3;

  always @(*) begin
    for (p3 = 0; p3 < 32; p3 = p3 + 1) begin
      pick[p3] = ahead(acs_cand_s2[PW*(2*p3+1)+:PW], acs_cand_s2[PW*(2*p3)+:PW]);
      win[PW*p3+:PW] = pick[p3] ? acs_cand_s2[PW*(2*p3+1)+:PW] : acs_cand_s2[PW*(2*p3)+:PW];
    end
  end

  reg              acs_valid_s3;
  reg [       3:0] acs_trellis_s3;
  reg [       3:0] acs_k_s3;
  reg [META_W-1:0] acs_meta_s3;
  reg [      63:0] acs_phase_s3;
  reg [ 32*PW-1:0] acs_win_s3;
  reg [      31:0] acs_pick_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acs_valid_s3 <= 1'b0;
    end else begin
      acs_valid_s3 <= acs_valid_s2 & ~acs_clear;
    end
  end

  always @(posedge clk) begin
    acs_trellis_s3 <= acs_trellis_s2;
    acs_k_s3       <= acs_k_s2;
    acs_meta_s3    <= acs_meta_s2;
    acs_phase_s3   <= acs_phase_s2;
    acs_win_s3     <= win;
    acs_pick_s3    <= pick;
  end

  // ==========================================================================
  // Stage 4: second compare and write-back
  // ==========================================================================
  reg     [16*PW-1:0] new_pm;
  reg     [     63:0] new_phase;
  reg     [      1:0] dec;
  reg     [      3:0] pred4;
  reg     [      3:0] jump;
  integer             d4;

  always @(*) begin
    for (d4 = 0; d4 < 16; d4 = d4 + 1) begin
      if (ahead(acs_win_s3[PW*(2*d4+1)+:PW], acs_win_s3[PW*(2*d4)+:PW])) begin
        new_pm[PW*d4+:PW] = acs_win_s3[PW*(2*d4+1)+:PW];
        dec               = {1'b1, acs_pick_s3[2*d4+1]};
      end else begin
        new_pm[PW*d4+:PW] = acs_win_s3[PW*(2*d4)+:PW];
        dec               = {1'b0, acs_pick_s3[2*d4]};
      end
      pred4              = pred_state(d4[3:2], acs_k_s3[1:0], dec);
      jump               = acs_k_s3 * {2'b00, dec};
      new_phase[4*d4+:4] = acs_phase_s3[4*pred4+:4] + jump;
    end
  end

  reg              acs_valid_s4;
  reg [       3:0] acs_trellis_s4;
  reg [META_W-1:0] acs_meta_s4;
  reg [ 16*PW-1:0] acs_pm_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acs_valid_s4 <= 1'b0;
    end else begin
      acs_valid_s4 <= acs_valid_s3 & ~acs_clear;
    end
  end

  always @(posedge clk) begin
    acs_trellis_s4 <= acs_trellis_s3;
    acs_meta_s4    <= acs_meta_s3;
    acs_pm_s4      <= new_pm;
  end

  // A clear wins over a write-back in the same clock
  integer t;

  always @(posedge clk) begin
    for (t = 0; t < NT; t = t + 1) begin
      if (acs_clear) begin
        file_pm[t]    <= {(16 * PW) {1'b0}};
        file_phase[t] <= PHASE_INIT;
      end else if (acs_valid_s3 && acs_trellis_s3 == t[3:0]) begin
        file_pm[t]    <= new_pm;
        file_phase[t] <= new_phase;
      end
    end
  end

  // ==========================================================================
  // Best-metric tree, ties to the lower state
  // ==========================================================================
  reg     [         3:0] tree_valid;
  reg     [        15:0] tree_trellis;
  reg     [4*META_W-1:0] tree_meta;
  reg     [    8*PW-1:0] tree_l1;
  reg     [    4*PW-1:0] tree_l2;
  reg     [    2*PW-1:0] tree_l3;
  reg     [      GW-1:0] tree_best;
  integer                n;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_valid <= 4'b0;
    end else if (acs_clear) begin
      tree_valid <= 4'b0;
    end else begin
      tree_valid <= {tree_valid[2:0], acs_valid_s4};
    end
  end

  always @(posedge clk) begin
    tree_trellis <= {tree_trellis[11:0], acs_trellis_s4};
    tree_meta    <= {tree_meta[3*META_W-1:0], acs_meta_s4};
    for (n = 0; n < 8; n = n + 1) begin
      tree_l1[PW*n+:PW] <= better(acs_pm_s4[PW*(2*n)+:PW], acs_pm_s4[PW*(2*n+1)+:PW]);
    end
    for (n = 0; n < 4; n = n + 1) begin
      tree_l2[PW*n+:PW] <= better(tree_l1[PW*(2*n)+:PW], tree_l1[PW*(2*n+1)+:PW]);
    end
    for (n = 0; n < 2; n = n + 1) begin
      tree_l3[PW*n+:PW] <= better(tree_l2[PW*(2*n)+:PW], tree_l2[PW*(2*n+1)+:PW]);
    end
    tree_best <= best_low(tree_l3[0+:PW], tree_l3[PW+:PW]);
  end

  // ==========================================================================
  // Growth against the previous best metric
  // ==========================================================================
  // The previous best metric is read one clock ahead, at the last tree level
  wire [3:0] best_trellis = tree_trellis[15:12];
  assign grow_ahead = best_trellis;
  reg  [GW-1:0] prev_best                       [0:NT-1];
  reg  [GW-1:0] prev_ahead;
  wire [GW-1:0] growth = tree_best - prev_ahead;

  always @(posedge clk) begin
    prev_ahead <= prev_best[tree_trellis[11:8]];
  end

  always @(posedge clk) begin
    for (t = 0; t < NT; t = t + 1) begin
      if (acs_clear) begin
        prev_best[t] <= {GW{1'b0}};
      end else if (tree_valid[3] && best_trellis == t[3:0]) begin
        prev_best[t] <= tree_best;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grow_valid <= 1'b0;
    end else begin
      grow_valid <= tree_valid[3] & ~acs_clear;
    end
  end

  always @(posedge clk) begin
    grow_trellis <= best_trellis;
    grow_meta    <= tree_meta[4*META_W-1-:META_W];
    grow         <= growth;
  end

endmodule

`default_nettype wire
