// ============================================================================
// pcpm_qm.v : quality monitor, Eb/N0 estimate and PN tester
// ============================================================================

`default_nettype none

module pcpm_qm (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        ssp_dec_valid,
    input  wire        ssp_dec_blank,
    input  wire [17:0] ssp_yon_re,
    input  wire [17:0] ssp_yon_im,
    input  wire [ 2:0] sync_state,
    input  wire        reg_commit,
    input  wire [ 1:0] reg_index_pair,
    input  wire [ 4:0] reg_qm_window,
    input  wire        reg_qm_cfg_wr,
    input  wire        vit_sym_valid,
    input  wire [ 1:0] vit_sym,
    input  wire [ 7:0] reg_bit_map,
    input  wire [ 4:0] reg_pn_len,
    input  wire        reg_pn_invert,
    input  wire        reg_pn_enable,
    input  wire [ 7:0] reg_pn_acq,
    input  wire [30:0] reg_pn_taps,
    input  wire [15:0] reg_pn_window,
    input  wire [15:0] reg_pn_threshold,
    input  wire        reg_pn_cfg_wr,
    input  wire        reg_pn_clear,
    input  wire        reg_pn_resync,
    input  wire        reg_pn_snapshot,
    output wire [15:0] qm_ebn0,
    output wire        qm_ebn0_valid,
    output wire        qm_ev_ebn0,
    output wire        qm_pn_sync,
    output wire        qm_ev_pn_sync,
    output wire        qm_ev_pn_loss,
    output wire [31:0] qm_pn_bits_live,
    output wire [47:0] qm_pn_bits_snap,
    output wire [47:0] qm_pn_errs_snap,
    output wire [31:0] qm_pn_loss_snap
);

  pcpm_qm_ebn0 u_ebn0 (
      .clk           (clk),
      .rst_n         (rst_n),
      .ssp_dec_valid (ssp_dec_valid),
      .ssp_dec_blank (ssp_dec_blank),
      .ssp_yon_re    (ssp_yon_re),
      .ssp_yon_im    (ssp_yon_im),
      .sync_state    (sync_state),
      .reg_commit    (reg_commit),
      .reg_index_pair(reg_index_pair),
      .reg_qm_window (reg_qm_window),
      .reg_qm_cfg_wr (reg_qm_cfg_wr),
      .qm_ebn0       (qm_ebn0),
      .qm_ebn0_valid (qm_ebn0_valid),
      .qm_ev_ebn0    (qm_ev_ebn0)
  );

  pcpm_qm_pn u_pn (
      .clk             (clk),
      .rst_n           (rst_n),
      .vit_sym_valid   (vit_sym_valid),
      .vit_sym         (vit_sym),
      .reg_bit_map     (reg_bit_map),
      .reg_pn_len      (reg_pn_len),
      .reg_pn_invert   (reg_pn_invert),
      .reg_pn_enable   (reg_pn_enable),
      .reg_pn_acq      (reg_pn_acq),
      .reg_pn_taps     (reg_pn_taps),
      .reg_pn_window   (reg_pn_window),
      .reg_pn_threshold(reg_pn_threshold),
      .reg_pn_cfg_wr   (reg_pn_cfg_wr),
      .reg_pn_clear    (reg_pn_clear),
      .reg_pn_resync   (reg_pn_resync),
      .reg_pn_snapshot (reg_pn_snapshot),
      .qm_pn_sync      (qm_pn_sync),
      .qm_ev_pn_sync   (qm_ev_pn_sync),
      .qm_ev_pn_loss   (qm_ev_pn_loss),
      .qm_pn_bits_live (qm_pn_bits_live),
      .qm_pn_bits_snap (qm_pn_bits_snap),
      .qm_pn_errs_snap (qm_pn_errs_snap),
      .qm_pn_loss_snap (qm_pn_loss_snap)
  );

endmodule

`default_nettype wire
