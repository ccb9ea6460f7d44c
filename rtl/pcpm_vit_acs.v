// ============================================================================
// pcpm_vit_acs.v : radix-4 add-compare-select for both hypotheses
// ============================================================================

`default_nettype none

module pcpm_vit_acs (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          acs_restart,
    input  wire [   3:0] acs_k0,
    input  wire [   3:0] acs_k1,
    input  wire          bm_valid,
    input  wire          bm_hyp,
    input  wire [   7:0] bm_sym_id,
    input  wire [1151:0] bm,
    output reg  [  63:0] surv_phase_a,
    output reg  [  63:0] surv_phase_b,
    output reg           acs_done,
    output reg           acs_hyp,
    output reg           col_valid,
    output reg           col_hyp,
    output reg  [   7:0] col_sym_id,
    output reg  [   1:0] col_kmod,
    output reg  [  31:0] col_dec,
    output reg  [  63:0] col_phase,
    output reg  [ 351:0] col_metric
);

  `include "pcpm_defs.vh"
  `include "pcpm_vit_defs.vh"

  // ==========================================================================
  // Widths
  // ==========================================================================
  parameter integer PW = PCPM_VIT_MAIN_PM_W;
  parameter integer BW = PCPM_BM_W;
  localparam [63:0] PHASE_INIT = 64'h3333_2222_1111_0000;

  // first strictly ahead of second, modulo 2^PW
  function automatic ahead;
    input [PW-1:0] first;
    input [PW-1:0] second;
    reg [PW-1:0] diff;
    begin
      diff  = first - second;
      ahead = ~diff[PW-1] & (|diff);
    end
  endfunction

  // predecessor of destination {label, u} through previous symbol a
  function automatic [3:0] pred_state;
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
  // State
  // ==========================================================================
  reg  [16*PW-1:0] acs_pm_a;
  reg  [16*PW-1:0] acs_pm_b;

  // ==========================================================================
  // Input register and hypothesis select
  // ==========================================================================
  // The hypothesis picks its path metrics, survivor phases and previous
  // index here, a stage ahead of the adders. The selected values are those
  // after the hypothesis's last update, because a hypothesis enters again
  // no earlier than the clock of its acs_done.
  reg              acs_valid_s0;
  reg              acs_live_s0;
  reg              acs_hyp_s0;
  reg  [      7:0] acs_sym_s0;
  reg  [      3:0] acs_k_s0;
  reg  [   1151:0] acs_bm_s0;
  reg  [16*PW-1:0] acs_pm_s0;
  reg  [     63:0] acs_phase_s0;

  wire             acs_bank_prev = ~(bm_sym_id[0] ^ bm_hyp);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acs_valid_s0 <= 1'b0;
      acs_live_s0  <= 1'b0;
    end else begin
      acs_valid_s0 <= bm_valid;
      acs_live_s0  <= bm_valid & ~acs_restart;
    end
  end

  always @(posedge clk) begin
    acs_hyp_s0   <= bm_hyp;
    acs_sym_s0   <= bm_sym_id;
    acs_k_s0     <= acs_bank_prev ? acs_k1 : acs_k0;
    acs_bm_s0    <= bm;
    acs_pm_s0    <= bm_hyp ? acs_pm_b : acs_pm_a;
    acs_phase_s0 <= bm_hyp ? surv_phase_b : surv_phase_a;
  end

  // ==========================================================================
  // Stage 1: add and route
  // ==========================================================================
  // Candidates are added in branch order and routed to destination order
  // after the adders, candidate a of destination r at 4r + a, so the
  // select of the route is not in series with the add.
  reg                 acs_valid_s1;
  reg                 acs_live_s1;
  reg                 acs_hyp_s1;
  reg     [      7:0] acs_sym_s1;
  reg     [      1:0] acs_kmod_s1;
  reg     [64*PW-1:0] acs_cand_s1;
  reg     [     63:0] acs_phase_next_s1;
  reg     [     63:0] acs_phase_old_s1;

  reg     [64*PW-1:0] acs_sum;
  reg     [64*PW-1:0] acs_route;
  reg     [      3:0] acs_pred;
  integer             s;
  integer             u;
  integer             d;
  integer             a;

  always @(*) begin
    for (s = 0; s < 16; s = s + 1) begin
      for (u = 0; u < 4; u = u + 1) begin
        acs_sum[PW*(4*s+u)+:PW] = acs_pm_s0[PW*s+:PW]
            + {{(PW - BW) {acs_bm_s0[BW*(4*s+u)+BW-1]}}, acs_bm_s0[BW*(4*s+u)+:BW]};
      end
    end
    for (d = 0; d < 16; d = d + 1) begin
      for (a = 0; a < 4; a = a + 1) begin
        acs_pred = pred_state(d[3:2], acs_k_s0[1:0], a[1:0]);
        acs_route[PW*(4*d+a)+:PW] = acs_sum[PW*{acs_pred, d[1:0]}+:PW];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acs_valid_s1 <= 1'b0;
      acs_live_s1  <= 1'b0;
    end else begin
      acs_valid_s1 <= acs_valid_s0;
      acs_live_s1  <= acs_live_s0 & ~acs_restart;
    end
  end

  always @(posedge clk) begin
    acs_hyp_s1       <= acs_hyp_s0;
    acs_sym_s1       <= acs_sym_s0;
    acs_kmod_s1      <= acs_k_s0[1:0];
    acs_phase_old_s1 <= acs_phase_s0;
    acs_cand_s1      <= acs_route;
    for (s = 0; s < 16; s = s + 1) begin
      acs_phase_next_s1[4*s+:4] <= acs_phase_s0[4*s+:4] + acs_k_s0 * s[1:0];
    end
  end

  // ==========================================================================
  // Stage 2: first compare
  // ==========================================================================
  reg                 acs_valid_s2;
  reg                 acs_live_s2;
  reg                 acs_hyp_s2;
  reg     [      7:0] acs_sym_s2;
  reg     [      1:0] acs_kmod_s2;
  reg     [     63:0] acs_phase_old_s2;
  reg     [16*PW-1:0] acs_low_s2;
  reg     [16*PW-1:0] acs_high_s2;
  reg     [     15:0] acs_low_dec_s2;
  reg     [     15:0] acs_high_dec_s2;
  reg     [     63:0] acs_low_phase_s2;
  reg     [     63:0] acs_high_phase_s2;

  reg     [16*PW-1:0] acs_low_next;
  reg     [16*PW-1:0] acs_high_next;
  reg     [     15:0] acs_low_dec_next;
  reg     [     15:0] acs_high_dec_next;
  reg     [     63:0] acs_low_phase_next;
  reg     [     63:0] acs_high_phase_next;
  reg     [      3:0] acs_pred0;
  reg     [      3:0] acs_pred1;
  reg     [      3:0] acs_pred2;
  reg     [      3:0] acs_pred3;
  reg     [   PW-1:0] acs_cand0;
  reg     [   PW-1:0] acs_cand1;
  reg     [   PW-1:0] acs_cand2;
  reg     [   PW-1:0] acs_cand3;
  reg                 acs_take1;
  reg                 acs_take3;
  integer             r;

  always @(*) begin
    for (r = 0; r < 16; r = r + 1) begin
      acs_pred0 = pred_state(r[3:2], acs_kmod_s1, 2'd0);
      acs_pred1 = pred_state(r[3:2], acs_kmod_s1, 2'd1);
      acs_pred2 = pred_state(r[3:2], acs_kmod_s1, 2'd2);
      acs_pred3 = pred_state(r[3:2], acs_kmod_s1, 2'd3);
      acs_cand0 = acs_cand_s1[PW*(4*r)+:PW];
      acs_cand1 = acs_cand_s1[PW*(4*r+1)+:PW];
      acs_cand2 = acs_cand_s1[PW*(4*r+2)+:PW];
      acs_cand3 = acs_cand_s1[PW*(4*r+3)+:PW];
      acs_take1 = ahead(acs_cand1, acs_cand0);
      acs_take3 = ahead(acs_cand3, acs_cand2);
      acs_low_next[PW*r+:PW] = acs_take1 ? acs_cand1 : acs_cand0;
      acs_high_next[PW*r+:PW] = acs_take3 ? acs_cand3 : acs_cand2;
      acs_low_dec_next[r] = acs_take1;
      acs_high_dec_next[r] = acs_take3;
      acs_low_phase_next[4*r+:4] = acs_take1 ? acs_phase_next_s1[4*acs_pred1+:4] : acs_phase_next_s1[4*acs_pred0+:4];
      acs_high_phase_next[4*r+:4] = acs_take3 ? acs_phase_next_s1[4*acs_pred3+:4] : acs_phase_next_s1[4*acs_pred2+:4];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acs_valid_s2 <= 1'b0;
      acs_live_s2  <= 1'b0;
    end else begin
      acs_valid_s2 <= acs_valid_s1;
      acs_live_s2  <= acs_live_s1 & ~acs_restart;
    end
  end

  always @(posedge clk) begin
    acs_hyp_s2        <= acs_hyp_s1;
    acs_sym_s2        <= acs_sym_s1;
    acs_kmod_s2       <= acs_kmod_s1;
    acs_phase_old_s2  <= acs_phase_old_s1;
    acs_low_s2        <= acs_low_next;
    acs_high_s2       <= acs_high_next;
    acs_low_dec_s2    <= acs_low_dec_next;
    acs_high_dec_s2   <= acs_high_dec_next;
    acs_low_phase_s2  <= acs_low_phase_next;
    acs_high_phase_s2 <= acs_high_phase_next;
  end

  // ==========================================================================
  // Stage 3: final compare and state update
  // ==========================================================================
  reg     [16*PW-1:0] acs_pm_new;
  reg     [     31:0] acs_dec_new;
  reg     [     63:0] acs_phase_new;
  reg                 acs_take_high;

  integer             t;

  always @(*) begin
    for (t = 0; t < 16; t = t + 1) begin
      acs_take_high = ahead(acs_high_s2[PW*t+:PW], acs_low_s2[PW*t+:PW]);
      acs_pm_new[PW*t+:PW] = acs_take_high ? acs_high_s2[PW*t+:PW] : acs_low_s2[PW*t+:PW];
      acs_dec_new[2*t+:2] = acs_take_high ? {1'b1, acs_high_dec_s2[t]} : {1'b0, acs_low_dec_s2[t]};
      acs_phase_new[4*t+:4] = acs_take_high ? acs_high_phase_s2[4*t+:4] : acs_low_phase_s2[4*t+:4];
    end
  end

  wire acs_write_back = acs_valid_s2 & acs_live_s2 & ~acs_restart;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acs_pm_a     <= {16 * PW{1'b0}};
      acs_pm_b     <= {16 * PW{1'b0}};
      surv_phase_a <= PHASE_INIT;
      surv_phase_b <= PHASE_INIT;
      acs_done     <= 1'b0;
      acs_hyp      <= 1'b0;
      col_valid    <= 1'b0;
      col_hyp      <= 1'b0;
    end else begin
      acs_done  <= acs_valid_s2;
      col_valid <= acs_write_back;
      if (acs_valid_s2) begin
        acs_hyp <= acs_hyp_s2;
        col_hyp <= acs_hyp_s2;
      end
      if (acs_restart) begin
        acs_pm_a     <= {16 * PW{1'b0}};
        acs_pm_b     <= {16 * PW{1'b0}};
        surv_phase_a <= PHASE_INIT;
        surv_phase_b <= PHASE_INIT;
      end else if (acs_write_back) begin
        if (acs_hyp_s2) begin
          acs_pm_b     <= acs_pm_new;
          surv_phase_b <= acs_phase_new;
        end else begin
          acs_pm_a     <= acs_pm_new;
          surv_phase_a <= acs_phase_new;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (acs_valid_s2) begin
      col_sym_id <= acs_sym_s2;
      col_kmod   <= acs_kmod_s2;
      col_dec    <= acs_dec_new;
      col_phase  <= acs_phase_old_s2;
      col_metric <= acs_pm_new;
    end
  end

endmodule

`default_nettype wire
