// ============================================================================
// pcpm_vit.v : 16-state trellis with two index-phase hypotheses
// ============================================================================

`default_nettype none

module pcpm_vit (
    input  wire          clk,
    input  wire          rst_n,
    input  wire [   1:0] reg_index_pair,
    input  wire [   6:0] reg_tb_depth,
    input  wire [   2:0] reg_tent_depth,
    input  wire [  15:0] reg_res_window,
    input  wire          reg_commit_acq,
    input  wire          reg_commit_trellis,
    input  wire          sync_hyp_sel,
    input  wire          ssp_bm_valid,
    input  wire          ssp_bm_hyp,
    input  wire [   7:0] ssp_bm_sym_id,
    input  wire [1151:0] ssp_bm,
    output wire [  63:0] vit_surv_phase_a,
    output wire [  63:0] vit_surv_phase_b,
    output wire          vit_acs_done,
    output wire          vit_acs_hyp,
    output wire          vit_tent_valid,
    output wire [   7:0] vit_tent_sym_id,
    output wire [   3:0] vit_tent_pair,
    output wire [   3:0] vit_tent_phase,
    output wire          vit_tent_hyp,
    output wire          vit_res_valid,
    output wire          vit_res_winner,
    output wire [  23:0] vit_res_margin,
    output wire          vit_metric_valid,
    output wire [  19:0] vit_metric_inc,
    output wire [   7:0] vit_metric_sym_id,
    output wire          vit_sym_valid,
    output wire [   1:0] vit_sym,
    output wire          vit_sym_restart
);

  `include "pcpm_defs.vh"

  // ==========================================================================
  // Index numerators
  // ==========================================================================
  reg [3:0] vit_k0;
  reg [3:0] vit_k1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vit_k0 <= PCPM_K0_4_5;
      vit_k1 <= PCPM_K1_4_5;
    end else begin
      case (reg_index_pair)
        PCPM_IDX_5_6: begin
          vit_k0 <= PCPM_K0_5_6;
          vit_k1 <= PCPM_K1_5_6;
        end
        PCPM_IDX_9_10: begin
          vit_k0 <= PCPM_K0_9_10;
          vit_k1 <= PCPM_K1_9_10;
        end
        default: begin
          vit_k0 <= PCPM_K0_4_5;
          vit_k1 <= PCPM_K1_4_5;
        end
      endcase
    end
  end

  // ==========================================================================
  // Restarts
  // ==========================================================================
  // The traceback also restarts once after reset to latch its depth.
  reg  vit_start_q;
  reg  vit_sel_q;

  wire vit_hyp_change = vit_sel_q ^ sync_hyp_sel;
  wire vit_tb_restart = vit_start_q | reg_commit_acq | reg_commit_trellis | vit_hyp_change;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vit_start_q <= 1'b1;
      vit_sel_q   <= 1'b0;
    end else begin
      vit_start_q <= 1'b0;
      vit_sel_q   <= sync_hyp_sel;
    end
  end

  // ==========================================================================
  // Add-compare-select
  // ==========================================================================
  wire         vit_col_valid;
  wire         vit_col_hyp;
  wire [  7:0] vit_col_sym_id;
  wire [  1:0] vit_col_kmod;
  wire [ 31:0] vit_col_dec;
  wire [ 63:0] vit_col_phase;
  wire [351:0] vit_col_metric;

  pcpm_vit_acs u_acs (
      .clk         (clk),
      .rst_n       (rst_n),
      .acs_restart (reg_commit_acq),
      .acs_k0      (vit_k0),
      .acs_k1      (vit_k1),
      .bm_valid    (ssp_bm_valid),
      .bm_hyp      (ssp_bm_hyp),
      .bm_sym_id   (ssp_bm_sym_id),
      .bm          (ssp_bm),
      .surv_phase_a(vit_surv_phase_a),
      .surv_phase_b(vit_surv_phase_b),
      .acs_done    (vit_acs_done),
      .acs_hyp     (vit_acs_hyp),
      .col_valid   (vit_col_valid),
      .col_hyp     (vit_col_hyp),
      .col_sym_id  (vit_col_sym_id),
      .col_kmod    (vit_col_kmod),
      .col_dec     (vit_col_dec),
      .col_phase   (vit_col_phase),
      .col_metric  (vit_col_metric)
  );

  // ==========================================================================
  // Best state and resolver
  // ==========================================================================
  wire       vit_best_valid;
  wire       vit_best_hyp;
  wire [3:0] vit_best_state;

  pcpm_vit_res u_res (
      .clk              (clk),
      .rst_n            (rst_n),
      .res_restart      (reg_commit_acq),
      .reg_res_window   (reg_res_window),
      .reg_index_pair   (reg_index_pair),
      .sync_hyp_sel     (sync_hyp_sel),
      .col_valid        (vit_col_valid),
      .col_hyp          (vit_col_hyp),
      .col_sym_id       (vit_col_sym_id),
      .col_metric       (vit_col_metric),
      .best_valid       (vit_best_valid),
      .best_hyp         (vit_best_hyp),
      .best_state       (vit_best_state),
      .vit_metric_valid (vit_metric_valid),
      .vit_metric_inc   (vit_metric_inc),
      .vit_metric_sym_id(vit_metric_sym_id),
      .vit_res_valid    (vit_res_valid),
      .vit_res_winner   (vit_res_winner),
      .vit_res_margin   (vit_res_margin)
  );

  // ==========================================================================
  // Tentative decision
  // ==========================================================================
  pcpm_vit_tent u_tent (
      .clk            (clk),
      .rst_n          (rst_n),
      .tent_restart   (vit_tb_restart),
      .tent_hyp       (sync_hyp_sel),
      .reg_tent_depth (reg_tent_depth),
      .col_valid      (vit_col_valid),
      .col_hyp        (vit_col_hyp),
      .col_sym_id     (vit_col_sym_id),
      .col_kmod       (vit_col_kmod),
      .col_dec        (vit_col_dec),
      .col_phase      (vit_col_phase),
      .best_valid     (vit_best_valid),
      .best_hyp       (vit_best_hyp),
      .best_state     (vit_best_state),
      .vit_tent_valid (vit_tent_valid),
      .vit_tent_sym_id(vit_tent_sym_id),
      .vit_tent_pair  (vit_tent_pair),
      .vit_tent_phase (vit_tent_phase),
      .vit_tent_hyp   (vit_tent_hyp)
  );

  // ==========================================================================
  // Block traceback
  // ==========================================================================
  pcpm_vit_tb u_tb (
      .clk            (clk),
      .rst_n          (rst_n),
      .tb_restart     (vit_tb_restart),
      .tb_hyp         (sync_hyp_sel),
      .reg_tb_depth   (reg_tb_depth),
      .col_valid      (vit_col_valid),
      .col_hyp        (vit_col_hyp),
      .col_kmod       (vit_col_kmod),
      .col_dec        (vit_col_dec),
      .best_valid     (vit_best_valid),
      .best_hyp       (vit_best_hyp),
      .best_state     (vit_best_state),
      .vit_sym_valid  (vit_sym_valid),
      .vit_sym        (vit_sym),
      .vit_sym_restart(vit_sym_restart)
  );

endmodule

`default_nettype wire
