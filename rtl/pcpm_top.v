// ============================================================================
// pcpm_top.v : Phecda-CPM demodulator top level
// ============================================================================

`default_nettype none

module pcpm_top #(
    parameter integer SAMPLE_W = 16
) (
    input  wire        clk,
    input  wire        rst_n,

    // Sample input
    input  wire        s_axis_tvalid,
    output wire        s_axis_tready,
    input  wire [31:0] s_axis_tdata,

    // Byte output
    output wire        m_axis_tvalid,
    input  wire        m_axis_tready,
    output wire [7:0]  m_axis_tdata,
    output wire        m_axis_tuser,
    output wire        m_axis_tlast,

    // APB4
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [11:0] paddr,
    input  wire [31:0] pwdata,
    input  wire [3:0]  pstrb,
    input  wire [2:0]  pprot,
    output wire [31:0] prdata,
    output wire        pready,
    output wire        pslverr,

    output wire        irq
);

`include "pcpm_defs.vh"

  // ==========================================================================
  // Resets
  // ==========================================================================
  wire chip_rst_n;
  wire dp_rst_n;
  wire reg_soft_rst;

  // One synchronizer releases the chip reset, and the datapath reset is
  // derived from it and the soft reset.
  pcpm_rst_sync u_rst (
      .clk         (clk),
      .arst_n      (rst_n),
      .srst        (reg_soft_rst),
      .chip_rst_n_o(chip_rst_n),
      .dp_rst_n_o  (dp_rst_n)
  );

  // ==========================================================================
  // Register outputs
  // ==========================================================================
  wire                       reg_enable;
  wire                       reg_acq_restart;
  wire                       reg_commit;
  wire                       reg_commit_acq;
  wire                       reg_commit_frame;
  wire                       reg_commit_trellis;

  // shadowed
  wire [6:0]                 reg_cic_factor;
  wire [1:0]                 reg_hb_mode;
  wire [PCPM_STEP_W-1:0]     reg_farrow_step;
  wire [1:0]                 reg_index_pair;
  wire [7:0]                 reg_bit_map;
  wire [63:0]                reg_sync_pattern;
  wire [6:0]                 reg_sync_len;
  wire [5:0]                 reg_sync_tol;
  wire [3:0]                 reg_check_count;
  wire [3:0]                 reg_flywheel;
  wire [15:0]                reg_frame_len;
  wire [6:0]                 reg_tb_depth;
  wire [2:0]                 reg_tent_depth;

  // direct
  wire [4:0]                 reg_dc_shift;
  wire                       reg_dc_enable;
  wire [15:0]                reg_agc_ref;
  wire [3:0]                 reg_agc_attack;
  wire [3:0]                 reg_agc_decay;
  wire                       reg_agc_enable;
  wire [7:0]                 reg_imp_mult;
  wire [7:0]                 reg_imp_hold;
  wire [7:0]                 reg_imp_max_run;
  wire                       reg_imp_enable;
  wire [15:0]                reg_imp_lockout;
  wire [7:0]                 reg_clip_run;
  wire                       reg_clip_enable;
  wire [4:0]                 reg_pll_kp_acq;
  wire [4:0]                 reg_pll_ki_acq;
  wire [4:0]                 reg_pll_kp_trk;
  wire [4:0]                 reg_pll_ki_trk;
  wire [4:0]                 reg_tim_kp_acq;
  wire [4:0]                 reg_tim_ki_acq;
  wire [4:0]                 reg_tim_kp_trk;
  wire [4:0]                 reg_tim_ki_trk;
  wire                       reg_tim_info_en;
  wire [2:0]                 reg_tim_info_run;
  wire [2:0]                 reg_tim_info_shift;
  wire                       reg_step_enable;
  wire [15:0]                reg_search_dwell;
  wire [15:0]                reg_fine_dwell;
  wire [15:0]                reg_pll_dwell;
  wire [15:0]                reg_verify_win;
  wire [15:0]                reg_lost_timeout;
  wire [15:0]                reg_lost_win;
  wire [3:0]                 reg_car_win;
  wire [3:0]                 reg_tim_win;
  wire [3:0]                 reg_trl_win;
  wire [15:0]                reg_car_on;
  wire [15:0]                reg_car_off;
  wire [15:0]                reg_tim_on;
  wire [15:0]                reg_tim_off;
  wire [15:0]                reg_trl_on;
  wire [15:0]                reg_trl_off;
  wire [15:0]                reg_res_window;
  wire [15:0]                reg_res_switch;

  // Acquisition registers
  wire [4:0]                 reg_fll_shift;
  wire                       reg_fll_enable;
  wire [15:0]                reg_fll_settle;
  wire [15:0]                reg_coarse_step;
  wire [15:0]                reg_fine_step;
  wire [15:0]                reg_side_step;
  wire [15:0]                reg_verify_peak;
  wire [15:0]                reg_verify_res;
  wire                       reg_hold_enable;
  wire [3:0]                 reg_hold_level;

  // ==========================================================================
  // Unit outputs
  // ==========================================================================
  // pcpm_in
  wire                       in_valid;
  wire [PCPM_SMP_W-1:0]      in_i;
  wire [PCPM_SMP_W-1:0]      in_q;
  wire                       in_blank;
  wire [PCPM_GAIN_W-1:0]     in_agc_gain;
  wire [PCPM_SMP_W-1:0]      in_dc_i;
  wire [PCPM_SMP_W-1:0]      in_dc_q;
  wire                       in_dc_sel;
  wire                       in_ev_impulse;
  wire                       in_ev_blanked;
  wire                       in_blanking;

  // pcpm_rsmp
  wire                       rsmp_valid;
  wire [PCPM_SMP_W-1:0]      rsmp_i;
  wire [PCPM_SMP_W-1:0]      rsmp_q;
  wire [1:0]                 rsmp_sym_phase;
  wire                       rsmp_parity;
  wire                       rsmp_sym_start;
  wire                       rsmp_blank;

  // pcpm_nco
  wire                       nco_valid;
  wire [PCPM_SMP_W-1:0]      nco_i;
  wire [PCPM_SMP_W-1:0]      nco_q;
  wire [1:0]                 nco_sym_phase;
  wire                       nco_parity;
  wire                       nco_blank;
  wire [PCPM_NCO_W-1:0]      nco_freq;

  // pcpm_mf
  wire                       mf_valid;
  wire                       mf_hyp;
  wire [1:0]                 mf_prev_sym;
  wire                       mf_last;
  wire [PCPM_SYMID_W-1:0]    mf_sym_id;
  wire [4*PCPM_CORR_W-1:0]   mf_corr_re;
  wire [4*PCPM_CORR_W-1:0]   mf_corr_im;
  wire                       mf_sym_blank;
  wire                       mf_dec_valid;
  wire [PCPM_SYMID_W-1:0]    mf_dec_sym_id;
  wire [PCPM_PHASE_W-1:0]    mf_dec_phase;
  wire [3:0]                 mf_dec_pair;
  wire [PCPM_CORR_W-1:0]     mf_dec_on_re;
  wire [PCPM_CORR_W-1:0]     mf_dec_on_im;
  wire [PCPM_CORR_W-1:0]     mf_dec_early_re;
  wire [PCPM_CORR_W-1:0]     mf_dec_early_im;
  wire [PCPM_CORR_W-1:0]     mf_dec_late_re;
  wire [PCPM_CORR_W-1:0]     mf_dec_late_im;
  wire                       mf_dec_blank;
  wire                       mf_ev_overrun;

  // pcpm_ssp
  wire                       ssp_bm_valid;
  wire                       ssp_bm_hyp;
  wire [PCPM_SYMID_W-1:0]    ssp_bm_sym_id;
  wire [PCPM_NUM_BRANCH*PCPM_BM_W-1:0] ssp_bm;
  wire                       ssp_dec_valid;
  wire [3:0]                 ssp_dec_pair;
  wire [PCPM_Y_W-1:0]        ssp_yon_re;
  wire [PCPM_Y_W-1:0]        ssp_yon_im;
  wire [PCPM_Y_W-1:0]        ssp_ye_re;
  wire [PCPM_Y_W-1:0]        ssp_ye_im;
  wire [PCPM_Y_W-1:0]        ssp_yl_re;
  wire [PCPM_Y_W-1:0]        ssp_yl_im;
  wire                       ssp_dec_blank;
  wire                       ssp_srch_valid;
  wire                       ssp_rot_valid;
  wire [PCPM_SYMID_W-1:0]    ssp_rot_sym_id;
  wire                       ssp_rot_blank;
  wire [PCPM_ROT_W-1:0]      ssp_rot_re;
  wire [PCPM_ROT_W-1:0]      ssp_rot_im;

  // pcpm_srch
  wire                       srch_rot_bank;
  wire                       srch_done;
  wire [3:0]                 srch_index;
  wire                       srch_hyp;
  wire [PCPM_SCORE_W-1:0]    srch_contrast;
  wire                       srch_inc_valid;
  wire [PCPM_METRIC_W-1:0]   srch_peak_inc;
  wire [PCPM_METRIC_W-1:0]   srch_res_inc;
  wire [PCPM_METRIC_W-1:0]   srch_fll_inc;
  wire                       srch_inc_blank;

  // pcpm_vit
  wire [PCPM_NUM_STATES*PCPM_PHASE_W-1:0] vit_surv_phase_a;
  wire [PCPM_NUM_STATES*PCPM_PHASE_W-1:0] vit_surv_phase_b;
  wire                       vit_acs_done;
  wire                       vit_acs_hyp;
  wire                       vit_tent_valid;
  wire [PCPM_SYMID_W-1:0]    vit_tent_sym_id;
  wire [3:0]                 vit_tent_pair;
  wire [PCPM_PHASE_W-1:0]    vit_tent_phase;
  wire                       vit_tent_hyp;
  wire                       vit_res_valid;
  wire                       vit_res_winner;
  wire [PCPM_MARGIN_W-1:0]   vit_res_margin;
  wire                       vit_metric_valid;
  wire [PCPM_METRIC_W-1:0]   vit_metric_inc;
  wire [PCPM_SYMID_W-1:0]    vit_metric_sym_id;
  wire                       vit_sym_valid;
  wire [PCPM_SYM_W-1:0]      vit_sym;
  wire                       vit_sym_restart;

  // pcpm_sync
  wire [PCPM_ACQ_W-1:0]      sync_state;
  wire                       sync_dc_freeze;
  wire                       sync_pll_en;
  wire                       sync_gear;
  wire                       sync_freq_hold;
  wire                       sync_loop_clear;
  wire [1:0]                 sync_srch_mode;
  wire                       sync_srch_start;
  wire                       sync_freq_load;
  wire [PCPM_NCO_W-1:0]      sync_freq_word;
  wire                       sync_fll_en;
  wire [8:0]                 sync_scale_mant;
  wire [1:0]                 sync_scale_exp;
  wire [PCPM_TCORR_W-1:0]    sync_timing_corr;
  wire [31:0]                sync_timing_int;
  wire                       sync_slip;
  wire                       sync_hyp_sel;
  wire                       sync_out_en;
  wire                       sync_lost;
  wire                       sync_carrier_lock;
  wire                       sync_timing_lock;
  wire                       sync_trellis_lock;
  wire                       sync_ev_lock;
  wire                       sync_ev_lost;

  // pcpm_fs
  wire [PCPM_FRM_W-1:0]      fs_state;
  wire                       fs_hunt_long;
  wire                       fs_alias_held;
  wire                       sync_alias_mark;
  wire                       fs_ev_frame_lock;
  wire                       fs_ev_frame_loss;
  wire                       fs_ev_overflow;
  wire                       fs_overflow;
  wire                       fs_frames_held;
  wire                       fs_ev_drop_byte;
  wire                       fs_ev_trunc_frame;
  wire                       fs_ev_frame_done;
  wire                       fs_ev_sync_err;

  // pcpm_reg, quality monitor and capture fields
  wire [4:0]                 reg_qm_window;
  wire                       reg_qm_cfg_wr;
  wire [4:0]                 reg_pn_len;
  wire                       reg_pn_invert;
  wire                       reg_pn_enable;
  wire [7:0]                 reg_pn_acq_count;
  wire [30:0]                reg_pn_taps;
  wire [15:0]                reg_pn_window;
  wire [15:0]                reg_pn_threshold;
  wire                       reg_pn_cfg_wr;
  wire                       reg_pn_clear;
  wire                       reg_pn_resync;
  wire                       reg_pn_snapshot;
  wire [3:0]                 reg_cap_tap;
  wire [2:0]                 reg_cap_trig;
  wire [12:0]                reg_cap_post;
  wire                       reg_cap_arm;
  wire                       reg_cap_trigger;
  wire                       reg_cap_stop;
  wire                       reg_cap_rd_req;
  wire [11:0]                reg_cap_rd_addr;

  // pcpm_qm
  wire [15:0]                qm_ebn0;
  wire                       qm_ebn0_valid;
  wire                       qm_ev_ebn0;
  wire                       qm_pn_sync;
  wire                       qm_ev_pn_sync;
  wire                       qm_ev_pn_loss;
  wire [31:0]                qm_pn_bits_live;
  wire [47:0]                qm_pn_bits_snap;
  wire [47:0]                qm_pn_errs_snap;
  wire [31:0]                qm_pn_loss_snap;

  // pcpm_cap
  wire                       cap_rd_valid;
  wire [31:0]                cap_rd_data;
  wire [1:0]                 cap_state;
  wire                       cap_wrapped;
  wire [11:0]                cap_oldest;
  wire [11:0]                cap_trig_addr;
  wire                       cap_ev_done;

  // ==========================================================================
  // Input conditioning
  // ==========================================================================
  pcpm_in #(
      .SAMPLE_W (SAMPLE_W)
  ) u_in (
      .clk             (clk),
      .rst_n           (dp_rst_n),
      .s_axis_tvalid   (s_axis_tvalid),
      .s_axis_tready   (s_axis_tready),
      .s_axis_tdata    (s_axis_tdata),
      .reg_dc_shift    (reg_dc_shift),
      .reg_dc_enable   (reg_dc_enable),
      .reg_agc_ref     (reg_agc_ref),
      .reg_agc_attack  (reg_agc_attack),
      .reg_agc_decay   (reg_agc_decay),
      .reg_agc_enable  (reg_agc_enable),
      .reg_imp_mult    (reg_imp_mult),
      .reg_imp_hold    (reg_imp_hold),
      .reg_imp_max_run (reg_imp_max_run),
      .reg_imp_enable  (reg_imp_enable),
      .reg_imp_lockout (reg_imp_lockout),
      .reg_clip_run    (reg_clip_run),
      .reg_clip_enable (reg_clip_enable),
      .sync_dc_freeze  (sync_dc_freeze),
      .in_valid        (in_valid),
      .in_i            (in_i),
      .in_q            (in_q),
      .in_blank        (in_blank),
      .in_agc_gain     (in_agc_gain),
      .in_dc_i         (in_dc_i),
      .in_dc_q         (in_dc_q),
      .in_dc_sel       (in_dc_sel),
      .in_ev_impulse   (in_ev_impulse),
      .in_ev_blanked   (in_ev_blanked),
      .in_blanking     (in_blanking)
  );

  // ==========================================================================
  // Resampler
  // ==========================================================================
  pcpm_rsmp u_rsmp (
      .clk              (clk),
      .rst_n            (dp_rst_n),
      .reg_cic_factor   (reg_cic_factor),
      .reg_hb_mode      (reg_hb_mode),
      .reg_farrow_step  (reg_farrow_step),
      .reg_commit_acq   (reg_commit_acq),
      .sync_timing_corr (sync_timing_corr),
      .sync_slip        (sync_slip),
      .in_valid         (in_valid),
      .in_i             (in_i),
      .in_q             (in_q),
      .in_blank         (in_blank),
      .rsmp_valid       (rsmp_valid),
      .rsmp_i           (rsmp_i),
      .rsmp_q           (rsmp_q),
      .rsmp_sym_phase   (rsmp_sym_phase),
      .rsmp_parity      (rsmp_parity),
      .rsmp_sym_start   (rsmp_sym_start),
      .rsmp_blank       (rsmp_blank)
  );

  // ==========================================================================
  // Carrier NCO and derotator
  // ==========================================================================
  // The carrier loops take no update from a symbol with a blank mark
  wire ssp_dec_kept = ssp_dec_valid & ~ssp_dec_blank;
  wire srch_inc_kept = srch_inc_valid & ~srch_inc_blank;

  pcpm_nco u_nco (
      .clk             (clk),
      .rst_n           (dp_rst_n),
      .reg_index_pair  (reg_index_pair),
      .reg_pll_kp_acq  (reg_pll_kp_acq),
      .reg_pll_ki_acq  (reg_pll_ki_acq),
      .reg_pll_kp_trk  (reg_pll_kp_trk),
      .reg_pll_ki_trk  (reg_pll_ki_trk),
      .reg_tent_depth  (reg_tent_depth),
      .reg_commit_acq  (reg_commit_acq),
      .sync_pll_en     (sync_pll_en),
      .sync_gear       (sync_gear),
      .sync_freq_hold  (sync_freq_hold),
      .sync_loop_clear (sync_loop_clear),
      .sync_freq_load  (sync_freq_load),
      .sync_freq_word  (sync_freq_word),
      .reg_fll_shift   (reg_fll_shift),
      .reg_fll_enable  (reg_fll_enable),
      .sync_fll_en     (sync_fll_en),
      .sync_scale_mant (sync_scale_mant),
      .sync_scale_exp  (sync_scale_exp),
      .srch_inc_valid  (srch_inc_kept),
      .srch_fll_inc    (srch_fll_inc),
      .rsmp_valid      (rsmp_valid),
      .rsmp_i          (rsmp_i),
      .rsmp_q          (rsmp_q),
      .rsmp_sym_phase  (rsmp_sym_phase),
      .rsmp_parity     (rsmp_parity),
      .rsmp_blank      (rsmp_blank),
      .ssp_dec_valid   (ssp_dec_kept),
      .ssp_yon_re      (ssp_yon_re),
      .ssp_yon_im      (ssp_yon_im),
      .nco_valid       (nco_valid),
      .nco_i           (nco_i),
      .nco_q           (nco_q),
      .nco_sym_phase   (nco_sym_phase),
      .nco_parity      (nco_parity),
      .nco_blank       (nco_blank),
      .nco_freq        (nco_freq)
  );

  // ==========================================================================
  // Matched filters
  // ==========================================================================
  pcpm_mf u_mf (
      .clk              (clk),
      .rst_n            (dp_rst_n),
      .reg_index_pair   (reg_index_pair),
      .reg_commit_acq   (reg_commit_acq),
      .sync_hyp_sel     (sync_hyp_sel),
      .nco_valid        (nco_valid),
      .nco_i            (nco_i),
      .nco_q            (nco_q),
      .nco_sym_phase    (nco_sym_phase),
      .nco_parity       (nco_parity),
      .nco_blank        (nco_blank),
      .vit_tent_valid   (vit_tent_valid),
      .vit_tent_sym_id  (vit_tent_sym_id),
      .vit_tent_pair    (vit_tent_pair),
      .vit_tent_phase   (vit_tent_phase),
      .vit_tent_hyp     (vit_tent_hyp),
      .mf_valid         (mf_valid),
      .mf_hyp           (mf_hyp),
      .mf_prev_sym      (mf_prev_sym),
      .mf_last          (mf_last),
      .mf_sym_id        (mf_sym_id),
      .mf_corr_re       (mf_corr_re),
      .mf_corr_im       (mf_corr_im),
      .mf_sym_blank     (mf_sym_blank),
      .mf_dec_valid     (mf_dec_valid),
      .mf_dec_sym_id    (mf_dec_sym_id),
      .mf_dec_phase     (mf_dec_phase),
      .mf_dec_pair      (mf_dec_pair),
      .mf_dec_on_re     (mf_dec_on_re),
      .mf_dec_on_im     (mf_dec_on_im),
      .mf_dec_early_re  (mf_dec_early_re),
      .mf_dec_early_im  (mf_dec_early_im),
      .mf_dec_late_re   (mf_dec_late_re),
      .mf_dec_late_im   (mf_dec_late_im),
      .mf_dec_blank     (mf_dec_blank),
      .mf_ev_overrun    (mf_ev_overrun)
  );

  // ==========================================================================
  // State-space partition and branch metrics
  // ==========================================================================
  pcpm_ssp u_ssp (
      .clk              (clk),
      .rst_n            (dp_rst_n),
      .reg_index_pair   (reg_index_pair),
      .mf_valid         (mf_valid),
      .mf_hyp           (mf_hyp),
      .mf_prev_sym      (mf_prev_sym),
      .mf_last          (mf_last),
      .mf_sym_id        (mf_sym_id),
      .mf_corr_re       (mf_corr_re),
      .mf_corr_im       (mf_corr_im),
      .mf_sym_blank     (mf_sym_blank),
      .mf_dec_valid     (mf_dec_valid),
      .mf_dec_sym_id    (mf_dec_sym_id),
      .mf_dec_phase     (mf_dec_phase),
      .mf_dec_pair      (mf_dec_pair),
      .mf_dec_on_re     (mf_dec_on_re),
      .mf_dec_on_im     (mf_dec_on_im),
      .mf_dec_early_re  (mf_dec_early_re),
      .mf_dec_early_im  (mf_dec_early_im),
      .mf_dec_late_re   (mf_dec_late_re),
      .mf_dec_late_im   (mf_dec_late_im),
      .mf_dec_blank     (mf_dec_blank),
      .vit_surv_phase_a (vit_surv_phase_a),
      .vit_surv_phase_b (vit_surv_phase_b),
      .vit_acs_done     (vit_acs_done),
      .vit_acs_hyp      (vit_acs_hyp),
      .sync_hyp_sel     (sync_hyp_sel),
      .srch_rot_bank    (srch_rot_bank),
      .ssp_bm_valid     (ssp_bm_valid),
      .ssp_bm_hyp       (ssp_bm_hyp),
      .ssp_bm_sym_id    (ssp_bm_sym_id),
      .ssp_bm           (ssp_bm),
      .ssp_dec_valid    (ssp_dec_valid),
      .ssp_dec_pair     (ssp_dec_pair),
      .ssp_yon_re       (ssp_yon_re),
      .ssp_yon_im       (ssp_yon_im),
      .ssp_ye_re        (ssp_ye_re),
      .ssp_ye_im        (ssp_ye_im),
      .ssp_yl_re        (ssp_yl_re),
      .ssp_yl_im        (ssp_yl_im),
      .ssp_dec_blank    (ssp_dec_blank),
      .ssp_srch_valid   (ssp_srch_valid),
      .ssp_rot_valid    (ssp_rot_valid),
      .ssp_rot_sym_id   (ssp_rot_sym_id),
      .ssp_rot_blank    (ssp_rot_blank),
      .ssp_rot_re       (ssp_rot_re),
      .ssp_rot_im       (ssp_rot_im)
  );

  // ==========================================================================
  // Frequency search
  // ==========================================================================
  pcpm_srch u_srch (
      .clk              (clk),
      .rst_n            (dp_rst_n),
      .reg_index_pair   (reg_index_pair),
      .reg_search_dwell (reg_search_dwell),
      .reg_fine_dwell   (reg_fine_dwell),
      .reg_coarse_step  (reg_coarse_step),
      .reg_fine_step    (reg_fine_step),
      .reg_side_step    (reg_side_step),
      .sync_srch_mode   (sync_srch_mode),
      .sync_srch_start  (sync_srch_start),
      .sync_hyp_sel     (sync_hyp_sel),
      .ssp_rot_valid    (ssp_rot_valid),
      .ssp_rot_sym_id   (ssp_rot_sym_id),
      .ssp_rot_blank    (ssp_rot_blank),
      .ssp_rot_re       (ssp_rot_re),
      .ssp_rot_im       (ssp_rot_im),
      .srch_rot_bank    (srch_rot_bank),
      .srch_done        (srch_done),
      .srch_index       (srch_index),
      .srch_hyp         (srch_hyp),
      .srch_contrast    (srch_contrast),
      .srch_inc_valid   (srch_inc_valid),
      .srch_peak_inc    (srch_peak_inc),
      .srch_res_inc     (srch_res_inc),
      .srch_fll_inc     (srch_fll_inc),
      .srch_inc_blank   (srch_inc_blank)
  );

  // ==========================================================================
  // Trellis
  // ==========================================================================
  pcpm_vit u_vit (
      .clk                (clk),
      .rst_n              (dp_rst_n),
      .reg_index_pair     (reg_index_pair),
      .reg_tb_depth       (reg_tb_depth),
      .reg_tent_depth     (reg_tent_depth),
      .reg_res_window     (reg_res_window),
      .reg_commit_acq     (reg_commit_acq),
      .reg_commit_trellis (reg_commit_trellis),
      .sync_hyp_sel       (sync_hyp_sel),
      .ssp_bm_valid       (ssp_bm_valid),
      .ssp_bm_hyp         (ssp_bm_hyp),
      .ssp_bm_sym_id      (ssp_bm_sym_id),
      .ssp_bm             (ssp_bm),
      .vit_surv_phase_a   (vit_surv_phase_a),
      .vit_surv_phase_b   (vit_surv_phase_b),
      .vit_acs_done       (vit_acs_done),
      .vit_acs_hyp        (vit_acs_hyp),
      .vit_tent_valid     (vit_tent_valid),
      .vit_tent_sym_id    (vit_tent_sym_id),
      .vit_tent_pair      (vit_tent_pair),
      .vit_tent_phase     (vit_tent_phase),
      .vit_tent_hyp       (vit_tent_hyp),
      .vit_res_valid      (vit_res_valid),
      .vit_res_winner     (vit_res_winner),
      .vit_res_margin     (vit_res_margin),
      .vit_metric_valid   (vit_metric_valid),
      .vit_metric_inc     (vit_metric_inc),
      .vit_metric_sym_id  (vit_metric_sym_id),
      .vit_sym_valid      (vit_sym_valid),
      .vit_sym            (vit_sym),
      .vit_sym_restart    (vit_sym_restart)
  );

  // ==========================================================================
  // Loops and acquisition
  // ==========================================================================
  pcpm_sync u_sync (
      .clk               (clk),
      .rst_n             (dp_rst_n),
      .reg_enable        (reg_enable),
      .reg_acq_restart   (reg_acq_restart),
      .reg_commit_acq    (reg_commit_acq),
      .reg_index_pair    (reg_index_pair),
      .reg_tim_kp_acq    (reg_tim_kp_acq),
      .reg_tim_ki_acq    (reg_tim_ki_acq),
      .reg_tim_kp_trk    (reg_tim_kp_trk),
      .reg_tim_ki_trk    (reg_tim_ki_trk),
      .reg_tim_info_en   (reg_tim_info_en),
      .reg_tim_info_run  (reg_tim_info_run),
      .reg_tim_info_shift(reg_tim_info_shift),
      .reg_step_enable   (reg_step_enable & ~reg_pn_enable),
      .reg_cic_factor    (reg_cic_factor),
      .reg_hb_mode       (reg_hb_mode),
      .reg_farrow_step_hi(reg_farrow_step[31:8]),
      .fs_hunt_long      (fs_hunt_long),
      .fs_frame_locked   (fs_state[1]),
      .fs_alias_held     (fs_alias_held),
      .fs_frames_held    (fs_frames_held),
      .qm_pn_sync        (qm_pn_sync),
      .reg_coarse_step   (reg_coarse_step),
      .reg_fine_step     (reg_fine_step),
      .reg_pll_dwell     (reg_pll_dwell),
      .reg_verify_win    (reg_verify_win),
      .reg_lost_timeout  (reg_lost_timeout),
      .reg_lost_win      (reg_lost_win),
      .reg_car_win       (reg_car_win),
      .reg_tim_win       (reg_tim_win),
      .reg_trl_win       (reg_trl_win),
      .reg_car_on        (reg_car_on),
      .reg_car_off       (reg_car_off),
      .reg_tim_on        (reg_tim_on),
      .reg_tim_off       (reg_tim_off),
      .reg_trl_on        (reg_trl_on),
      .reg_trl_off       (reg_trl_off),
      .reg_res_switch    (reg_res_switch),
      .reg_verify_peak   (reg_verify_peak),
      .reg_verify_res    (reg_verify_res),
      .reg_fll_settle    (reg_fll_settle),
      .reg_hold_enable   (reg_hold_enable),
      .reg_hold_level    (reg_hold_level),
      .ssp_dec_valid     (ssp_dec_valid),
      .ssp_dec_pair      (ssp_dec_pair),
      .ssp_yon_re        (ssp_yon_re),
      .ssp_yon_im        (ssp_yon_im),
      .ssp_ye_re         (ssp_ye_re),
      .ssp_ye_im         (ssp_ye_im),
      .ssp_yl_re         (ssp_yl_re),
      .ssp_yl_im         (ssp_yl_im),
      .ssp_dec_blank     (ssp_dec_blank),
      .mf_dec_valid      (mf_dec_valid),
      .mf_dec_phase      (mf_dec_phase),
      .ssp_srch_valid    (ssp_srch_valid),
      .ssp_rot_valid     (ssp_rot_valid),
      .ssp_rot_sym_id    (ssp_rot_sym_id),
      .ssp_rot_blank     (ssp_rot_blank),
      .srch_done         (srch_done),
      .srch_index        (srch_index),
      .srch_hyp          (srch_hyp),
      .srch_contrast     (srch_contrast),
      .srch_inc_valid    (srch_inc_valid),
      .srch_peak_inc     (srch_peak_inc),
      .srch_res_inc      (srch_res_inc),
      .srch_inc_blank    (srch_inc_blank),
      .nco_freq          (nco_freq),
      .vit_res_valid     (vit_res_valid),
      .vit_res_winner    (vit_res_winner),
      .vit_res_margin    (vit_res_margin),
      .vit_metric_valid  (vit_metric_valid),
      .vit_metric_inc    (vit_metric_inc),
      .vit_metric_sym_id (vit_metric_sym_id),
      .sync_state        (sync_state),
      .sync_dc_freeze    (sync_dc_freeze),
      .sync_pll_en       (sync_pll_en),
      .sync_gear         (sync_gear),
      .sync_freq_hold    (sync_freq_hold),
      .sync_loop_clear   (sync_loop_clear),
      .sync_srch_mode    (sync_srch_mode),
      .sync_srch_start   (sync_srch_start),
      .sync_freq_load    (sync_freq_load),
      .sync_freq_word    (sync_freq_word),
      .sync_fll_en       (sync_fll_en),
      .sync_alias_mark   (sync_alias_mark),
      .sync_scale_mant   (sync_scale_mant),
      .sync_scale_exp    (sync_scale_exp),
      .sync_timing_corr  (sync_timing_corr),
      .sync_timing_int   (sync_timing_int),
      .sync_slip         (sync_slip),
      .sync_hyp_sel      (sync_hyp_sel),
      .sync_out_en       (sync_out_en),
      .sync_lost         (sync_lost),
      .sync_carrier_lock (sync_carrier_lock),
      .sync_timing_lock  (sync_timing_lock),
      .sync_trellis_lock (sync_trellis_lock),
      .sync_ev_lock      (sync_ev_lock),
      .sync_ev_lost      (sync_ev_lost)
  );

  // ==========================================================================
  // Frame synchronizer and byte output
  // ==========================================================================
  pcpm_fs u_fs (
      .clk               (clk),
      .chip_rst_n        (chip_rst_n),
      .rst_n             (dp_rst_n),
      .reg_bit_map       (reg_bit_map),
      .reg_sync_pattern  (reg_sync_pattern),
      .reg_sync_len      (reg_sync_len),
      .reg_sync_tol      (reg_sync_tol),
      .reg_check_count   (reg_check_count),
      .reg_flywheel      (reg_flywheel),
      .reg_frame_len     (reg_frame_len),
      .reg_commit        (reg_commit),
      .reg_commit_frame  (reg_commit_frame),
      .vit_sym_valid     (vit_sym_valid),
      .vit_sym           (vit_sym),
      .vit_sym_restart   (vit_sym_restart),
      .sync_state        (sync_state),
      .sync_out_en       (sync_out_en),
      .sync_lost         (sync_lost),
      .sync_alias_mark   (sync_alias_mark),
      .m_axis_tvalid     (m_axis_tvalid),
      .m_axis_tready     (m_axis_tready),
      .m_axis_tdata      (m_axis_tdata),
      .m_axis_tuser      (m_axis_tuser),
      .m_axis_tlast      (m_axis_tlast),
      .fs_state          (fs_state),
      .fs_ev_frame_lock  (fs_ev_frame_lock),
      .fs_ev_frame_loss  (fs_ev_frame_loss),
      .fs_ev_overflow    (fs_ev_overflow),
      .fs_overflow       (fs_overflow),
      .fs_frames_held    (fs_frames_held),
      .fs_alias_held     (fs_alias_held),
      .fs_ev_drop_byte   (fs_ev_drop_byte),
      .fs_ev_trunc_frame (fs_ev_trunc_frame),
      .fs_ev_frame_done  (fs_ev_frame_done),
      .fs_ev_sync_err    (fs_ev_sync_err),
      .fs_hunt_long      (fs_hunt_long)
  );

  // ==========================================================================
  // Registers
  // ==========================================================================
  pcpm_reg u_reg (
      .clk                (clk),
      .rst_n              (chip_rst_n),
      .dp_rst_n           (dp_rst_n),
      .psel               (psel),
      .penable            (penable),
      .pwrite             (pwrite),
      .paddr              (paddr),
      .pwdata             (pwdata),
      .pstrb              (pstrb),
      .pprot              (pprot),
      .prdata             (prdata),
      .pready             (pready),
      .pslverr            (pslverr),
      .irq                (irq),
      .reg_soft_rst       (reg_soft_rst),
      .reg_enable         (reg_enable),
      .reg_acq_restart    (reg_acq_restart),
      .reg_commit         (reg_commit),
      .reg_commit_acq     (reg_commit_acq),
      .reg_commit_frame   (reg_commit_frame),
      .reg_commit_trellis (reg_commit_trellis),
      .reg_cic_factor     (reg_cic_factor),
      .reg_hb_mode        (reg_hb_mode),
      .reg_farrow_step    (reg_farrow_step),
      .reg_index_pair     (reg_index_pair),
      .reg_bit_map        (reg_bit_map),
      .reg_sync_pattern   (reg_sync_pattern),
      .reg_sync_len       (reg_sync_len),
      .reg_sync_tol       (reg_sync_tol),
      .reg_check_count    (reg_check_count),
      .reg_flywheel       (reg_flywheel),
      .reg_frame_len      (reg_frame_len),
      .reg_tb_depth       (reg_tb_depth),
      .reg_tent_depth     (reg_tent_depth),
      .reg_dc_shift       (reg_dc_shift),
      .reg_dc_enable      (reg_dc_enable),
      .reg_agc_ref        (reg_agc_ref),
      .reg_agc_attack     (reg_agc_attack),
      .reg_agc_decay      (reg_agc_decay),
      .reg_agc_enable     (reg_agc_enable),
      .reg_imp_mult       (reg_imp_mult),
      .reg_imp_hold       (reg_imp_hold),
      .reg_imp_max_run    (reg_imp_max_run),
      .reg_imp_enable     (reg_imp_enable),
      .reg_imp_lockout    (reg_imp_lockout),
      .reg_clip_run       (reg_clip_run),
      .reg_clip_enable    (reg_clip_enable),
      .reg_pll_kp_acq     (reg_pll_kp_acq),
      .reg_pll_ki_acq     (reg_pll_ki_acq),
      .reg_pll_kp_trk     (reg_pll_kp_trk),
      .reg_pll_ki_trk     (reg_pll_ki_trk),
      .reg_tim_kp_acq     (reg_tim_kp_acq),
      .reg_tim_ki_acq     (reg_tim_ki_acq),
      .reg_tim_kp_trk     (reg_tim_kp_trk),
      .reg_tim_ki_trk     (reg_tim_ki_trk),
      .reg_tim_info_en    (reg_tim_info_en),
      .reg_tim_info_run   (reg_tim_info_run),
      .reg_tim_info_shift (reg_tim_info_shift),
      .reg_step_enable    (reg_step_enable),
      .reg_search_dwell   (reg_search_dwell),
      .reg_fine_dwell     (reg_fine_dwell),
      .reg_pll_dwell      (reg_pll_dwell),
      .reg_verify_win     (reg_verify_win),
      .reg_lost_timeout   (reg_lost_timeout),
      .reg_lost_win       (reg_lost_win),
      .reg_car_win        (reg_car_win),
      .reg_tim_win        (reg_tim_win),
      .reg_trl_win        (reg_trl_win),
      .reg_car_on         (reg_car_on),
      .reg_car_off        (reg_car_off),
      .reg_tim_on         (reg_tim_on),
      .reg_tim_off        (reg_tim_off),
      .reg_trl_on         (reg_trl_on),
      .reg_trl_off        (reg_trl_off),
      .reg_res_window     (reg_res_window),
      .reg_res_switch     (reg_res_switch),

      // Acquisition
      .reg_fll_shift      (reg_fll_shift),
      .reg_fll_enable     (reg_fll_enable),
      .reg_fll_settle     (reg_fll_settle),
      .reg_coarse_step    (reg_coarse_step),
      .reg_fine_step      (reg_fine_step),
      .reg_side_step      (reg_side_step),
      .reg_verify_peak    (reg_verify_peak),
      .reg_verify_res     (reg_verify_res),
      .reg_hold_enable    (reg_hold_enable),
      .reg_hold_level     (reg_hold_level),

      .rsmp_sym_start     (rsmp_sym_start),
      .sync_state         (sync_state),
      .sync_carrier_lock  (sync_carrier_lock),
      .sync_timing_lock   (sync_timing_lock),
      .sync_trellis_lock  (sync_trellis_lock),
      .sync_hyp_sel       (sync_hyp_sel),
      .sync_ev_lock       (sync_ev_lock),
      .sync_ev_lost       (sync_ev_lost),
      .sync_timing_int    (sync_timing_int),
      .fs_state           (fs_state),
      .fs_ev_frame_lock   (fs_ev_frame_lock),
      .fs_ev_frame_loss   (fs_ev_frame_loss),
      .fs_ev_overflow     (fs_ev_overflow),
      .fs_overflow        (fs_overflow),
      .fs_frames_held     (fs_frames_held),
      .fs_ev_drop_byte    (fs_ev_drop_byte),
      .fs_ev_trunc_frame  (fs_ev_trunc_frame),
      .fs_ev_frame_done   (fs_ev_frame_done),
      .fs_ev_sync_err     (fs_ev_sync_err),
      .in_agc_gain        (in_agc_gain),
      .in_dc_i            (in_dc_i),
      .in_dc_q            (in_dc_q),
      .in_dc_sel          (in_dc_sel),
      .in_ev_impulse      (in_ev_impulse),
      .in_ev_blanked      (in_ev_blanked),
      .in_blanking        (in_blanking),
      .nco_freq           (nco_freq),
      .vit_res_winner     (vit_res_winner),
      .vit_res_margin     (vit_res_margin),
      .mf_ev_overrun      (mf_ev_overrun),
      .reg_qm_window      (reg_qm_window),
      .reg_qm_cfg_wr      (reg_qm_cfg_wr),
      .reg_pn_len         (reg_pn_len),
      .reg_pn_invert      (reg_pn_invert),
      .reg_pn_enable      (reg_pn_enable),
      .reg_pn_acq_count   (reg_pn_acq_count),
      .reg_pn_taps        (reg_pn_taps),
      .reg_pn_window      (reg_pn_window),
      .reg_pn_threshold   (reg_pn_threshold),
      .reg_pn_cfg_wr      (reg_pn_cfg_wr),
      .reg_pn_clear       (reg_pn_clear),
      .reg_pn_resync      (reg_pn_resync),
      .reg_pn_snapshot    (reg_pn_snapshot),
      .reg_cap_tap        (reg_cap_tap),
      .reg_cap_trig       (reg_cap_trig),
      .reg_cap_post       (reg_cap_post),
      .reg_cap_arm        (reg_cap_arm),
      .reg_cap_trigger    (reg_cap_trigger),
      .reg_cap_stop       (reg_cap_stop),
      .reg_cap_rd_req     (reg_cap_rd_req),
      .reg_cap_rd_addr    (reg_cap_rd_addr),
      .qm_ebn0            (qm_ebn0),
      .qm_ebn0_valid      (qm_ebn0_valid),
      .qm_ev_ebn0         (qm_ev_ebn0),
      .qm_pn_sync         (qm_pn_sync),
      .qm_ev_pn_sync      (qm_ev_pn_sync),
      .qm_ev_pn_loss      (qm_ev_pn_loss),
      .qm_pn_bits_live    (qm_pn_bits_live),
      .qm_pn_bits_snap    (qm_pn_bits_snap),
      .qm_pn_errs_snap    (qm_pn_errs_snap),
      .qm_pn_loss_snap    (qm_pn_loss_snap),
      .cap_rd_valid       (cap_rd_valid),
      .cap_rd_data        (cap_rd_data),
      .cap_state          (cap_state),
      .cap_wrapped        (cap_wrapped),
      .cap_oldest         (cap_oldest),
      .cap_trig_addr      (cap_trig_addr),
      .cap_ev_done        (cap_ev_done)
  );

  // ==========================================================================
  // Capture memory
  // ==========================================================================
  pcpm_cap u_cap (
      .clk              (clk),
      .rst_n            (dp_rst_n),
      .in_valid         (in_valid),
      .in_i             (in_i),
      .in_q             (in_q),
      .rsmp_valid       (rsmp_valid),
      .rsmp_i           (rsmp_i),
      .rsmp_q           (rsmp_q),
      .nco_valid        (nco_valid),
      .nco_i            (nco_i),
      .nco_q            (nco_q),
      .ssp_dec_valid    (ssp_dec_valid),
      .ssp_yon_re       (ssp_yon_re),
      .ssp_yon_im       (ssp_yon_im),
      .ssp_ye_re        (ssp_ye_re),
      .ssp_yl_re        (ssp_yl_re),
      .nco_freq         (nco_freq),
      .vit_sym_valid    (vit_sym_valid),
      .vit_sym          (vit_sym),
      .sync_state       (sync_state),
      .sync_hyp_sel     (sync_hyp_sel),
      .fs_state         (fs_state),
      .sync_ev_lock     (sync_ev_lock),
      .sync_ev_lost     (sync_ev_lost),
      .fs_ev_frame_lock (fs_ev_frame_lock),
      .in_ev_impulse    (in_ev_impulse),
      .reg_cap_tap      (reg_cap_tap),
      .reg_cap_trig     (reg_cap_trig),
      .reg_cap_post     (reg_cap_post),
      .reg_cap_arm      (reg_cap_arm),
      .reg_cap_trigger  (reg_cap_trigger),
      .reg_cap_stop     (reg_cap_stop),
      .reg_cap_rd_req   (reg_cap_rd_req),
      .reg_cap_rd_addr  (reg_cap_rd_addr),
      .cap_rd_valid     (cap_rd_valid),
      .cap_rd_data      (cap_rd_data),
      .cap_state        (cap_state),
      .cap_wrapped      (cap_wrapped),
      .cap_oldest       (cap_oldest),
      .cap_trig_addr    (cap_trig_addr),
      .cap_ev_done      (cap_ev_done)
  );

  // ==========================================================================
  // Quality monitor
  // ==========================================================================
  pcpm_qm u_qm (
      .clk              (clk),
      .rst_n            (dp_rst_n),
      .ssp_dec_valid    (ssp_dec_valid),
      .ssp_dec_blank    (ssp_dec_blank),
      .ssp_yon_re       (ssp_yon_re),
      .ssp_yon_im       (ssp_yon_im),
      .sync_state       (sync_state),
      .reg_commit       (reg_commit),
      .reg_index_pair   (reg_index_pair),
      .reg_qm_window    (reg_qm_window),
      .reg_qm_cfg_wr    (reg_qm_cfg_wr),
      .vit_sym_valid    (vit_sym_valid),
      .vit_sym          (vit_sym),
      .reg_bit_map      (reg_bit_map),
      .reg_pn_len       (reg_pn_len),
      .reg_pn_invert    (reg_pn_invert),
      .reg_pn_enable    (reg_pn_enable),
      .reg_pn_acq       (reg_pn_acq_count),
      .reg_pn_taps      (reg_pn_taps),
      .reg_pn_window    (reg_pn_window),
      .reg_pn_threshold (reg_pn_threshold),
      .reg_pn_cfg_wr    (reg_pn_cfg_wr),
      .reg_pn_clear     (reg_pn_clear),
      .reg_pn_resync    (reg_pn_resync),
      .reg_pn_snapshot  (reg_pn_snapshot),
      .qm_ebn0          (qm_ebn0),
      .qm_ebn0_valid    (qm_ebn0_valid),
      .qm_ev_ebn0       (qm_ev_ebn0),
      .qm_pn_sync       (qm_pn_sync),
      .qm_ev_pn_sync    (qm_ev_pn_sync),
      .qm_ev_pn_loss    (qm_ev_pn_loss),
      .qm_pn_bits_live  (qm_pn_bits_live),
      .qm_pn_bits_snap  (qm_pn_bits_snap),
      .qm_pn_errs_snap  (qm_pn_errs_snap),
      .qm_pn_loss_snap  (qm_pn_loss_snap)
  );

endmodule

`default_nettype wire
