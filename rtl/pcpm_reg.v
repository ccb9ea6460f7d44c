// ============================================================================
// pcpm_reg.v : APB4 registers, shadow commit and interrupts
// ============================================================================

`default_nettype none

module pcpm_reg (
    input wire clk,
    input wire rst_n,
    input wire dp_rst_n,

    // APB4
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [11:0] paddr,
    input  wire [31:0] pwdata,
    input  wire [ 3:0] pstrb,
    input  wire [ 2:0] pprot,
    output reg  [31:0] prdata,
    output reg         pready,
    output reg         pslverr,
    output reg         irq,

    // Control
    output reg reg_soft_rst,
    output reg reg_enable,
    output reg reg_acq_restart,
    output reg reg_commit,
    output reg reg_commit_acq,
    output reg reg_commit_frame,
    output reg reg_commit_trellis,

    // Shadowed
    output wire [ 6:0] reg_cic_factor,
    output wire [ 1:0] reg_hb_mode,
    output wire [31:0] reg_farrow_step,
    output wire [ 1:0] reg_index_pair,
    output wire [ 7:0] reg_bit_map,
    output wire [63:0] reg_sync_pattern,
    output wire [ 6:0] reg_sync_len,
    output wire [ 5:0] reg_sync_tol,
    output wire [ 3:0] reg_check_count,
    output wire [ 3:0] reg_flywheel,
    output wire [15:0] reg_frame_len,
    output wire [ 6:0] reg_tb_depth,
    output wire [ 2:0] reg_tent_depth,

    // Direct
    output wire [ 4:0] reg_dc_shift,
    output wire        reg_dc_enable,
    output wire [15:0] reg_agc_ref,
    output wire [ 3:0] reg_agc_attack,
    output wire [ 3:0] reg_agc_decay,
    output wire        reg_agc_enable,
    output wire [ 7:0] reg_imp_mult,
    output wire [ 7:0] reg_imp_hold,
    output wire [ 7:0] reg_imp_max_run,
    output wire        reg_imp_enable,
    output wire [15:0] reg_imp_lockout,
    output wire [ 7:0] reg_clip_run,
    output wire        reg_clip_enable,
    output wire [ 4:0] reg_pll_kp_acq,
    output wire [ 4:0] reg_pll_ki_acq,
    output wire [ 4:0] reg_pll_kp_trk,
    output wire [ 4:0] reg_pll_ki_trk,
    output wire [ 4:0] reg_tim_kp_acq,
    output wire [ 4:0] reg_tim_ki_acq,
    output wire [ 4:0] reg_tim_kp_trk,
    output wire [ 4:0] reg_tim_ki_trk,
    output wire        reg_tim_info_en,
    output wire [ 2:0] reg_tim_info_run,
    output wire [ 2:0] reg_tim_info_shift,
    output wire        reg_step_enable,
    output wire [15:0] reg_search_dwell,
    output wire [15:0] reg_fine_dwell,
    output wire [15:0] reg_pll_dwell,
    output wire [15:0] reg_verify_win,
    output wire [15:0] reg_lost_timeout,
    output wire [15:0] reg_lost_win,
    output wire [ 3:0] reg_car_win,
    output wire [ 3:0] reg_tim_win,
    output wire [ 3:0] reg_trl_win,
    output wire [15:0] reg_car_on,
    output wire [15:0] reg_car_off,
    output wire [15:0] reg_tim_on,
    output wire [15:0] reg_tim_off,
    output wire [15:0] reg_trl_on,
    output wire [15:0] reg_trl_off,
    output wire [15:0] reg_res_window,
    output wire [15:0] reg_res_switch,

    // Acquisition
    output wire [ 4:0] reg_fll_shift,
    output wire        reg_fll_enable,
    output wire [15:0] reg_fll_settle,
    output wire [15:0] reg_coarse_step,
    output wire [15:0] reg_fine_step,
    output wire [15:0] reg_side_step,
    output wire [15:0] reg_verify_peak,
    output wire [15:0] reg_verify_res,
    output wire        reg_hold_enable,
    output wire [ 3:0] reg_hold_level,

    // Status and events
    input wire        rsmp_sym_start,
    input wire [ 2:0] sync_state,
    input wire        sync_carrier_lock,
    input wire        sync_timing_lock,
    input wire        sync_trellis_lock,
    input wire        sync_hyp_sel,
    input wire        sync_ev_lock,
    input wire        sync_ev_lost,
    input wire [31:0] sync_timing_int,
    input wire [ 1:0] fs_state,
    input wire        fs_ev_frame_lock,
    input wire        fs_ev_frame_loss,
    input wire        fs_ev_overflow,
    input wire        fs_overflow,
    input wire        fs_frames_held,
    input wire        fs_ev_drop_byte,
    input wire        fs_ev_trunc_frame,
    input wire        fs_ev_frame_done,
    input wire        fs_ev_sync_err,
    input wire [15:0] in_agc_gain,
    input wire [15:0] in_dc_i,
    input wire [15:0] in_dc_q,
    input wire        in_dc_sel,
    input wire        in_ev_impulse,
    input wire        in_ev_blanked,
    input wire        in_blanking,
    input wire [31:0] nco_freq,
    input wire        vit_res_winner,
    input wire [23:0] vit_res_margin,
    input wire        mf_ev_overrun,

    // Quality monitor
    output wire [ 4:0] reg_qm_window,
    output wire        reg_qm_cfg_wr,
    output wire [ 4:0] reg_pn_len,
    output wire        reg_pn_invert,
    output wire        reg_pn_enable,
    output wire [ 7:0] reg_pn_acq_count,
    output wire [30:0] reg_pn_taps,
    output wire [15:0] reg_pn_window,
    output wire [15:0] reg_pn_threshold,
    output wire        reg_pn_cfg_wr,
    output wire        reg_pn_clear,
    output wire        reg_pn_resync,
    output wire        reg_pn_snapshot,
    input  wire [15:0] qm_ebn0,
    input  wire        qm_ebn0_valid,
    input  wire        qm_ev_ebn0,
    input  wire        qm_pn_sync,
    input  wire        qm_ev_pn_sync,
    input  wire        qm_ev_pn_loss,
    input  wire [31:0] qm_pn_bits_live,
    input  wire [47:0] qm_pn_bits_snap,
    input  wire [47:0] qm_pn_errs_snap,
    input  wire [31:0] qm_pn_loss_snap,

    // Capture
    output wire [ 3:0] reg_cap_tap,
    output wire [ 2:0] reg_cap_trig,
    output wire [12:0] reg_cap_post,
    output wire        reg_cap_arm,
    output wire        reg_cap_trigger,
    output wire        reg_cap_stop,
    output reg         reg_cap_rd_req,
    output wire [11:0] reg_cap_rd_addr,
    input  wire        cap_rd_valid,
    input  wire [31:0] cap_rd_data,
    input  wire [ 1:0] cap_state,
    input  wire        cap_wrapped,
    input  wire [11:0] cap_oldest,
    input  wire [11:0] cap_trig_addr,
    input  wire        cap_ev_done
);

  `include "pcpm_defs.vh"
  `include "pcpm_regs.vh"

  localparam integer CAP_STATE_W = 2;

  // ==========================================================================
  // APB4 phases
  // ==========================================================================
  // The response flops load in the setup phase, so an access phase normally
  // finds pready already high. An access phase that finds it low (setup
  // during reset) loads it too and gets one wait state instead of hanging.
  // A capture memory read holds its own two wait states and loads nothing.
  reg reg_cap_rd_wait;
  reg reg_cap_rd_last;
  wire reg_cap_busy = reg_cap_rd_req || reg_cap_rd_wait;
  wire reg_load_s0 = psel && !(penable && pready) && !reg_cap_busy;
  wire reg_done_s0 = psel && penable && pready;
  wire reg_wr_s0 = reg_done_s0 && pwrite;
  wire [9:0] reg_word_s0 = paddr[11:2];
  wire [31:0] reg_mask_s0 = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
  wire [31:0] reg_bits_s0 = pwdata & reg_mask_s0;

  // The address is held from the setup phase, so writes decode the copy
  // taken in the loading cycle and keep paddr off the register enables.
  reg [9:0] reg_word_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_word_s1 <= 10'd0;
    end else if (reg_load_s0) begin
      reg_word_s1 <= reg_word_s0;
    end
  end

  wire reg_wr_ctrl_s0 = reg_wr_s0 && reg_word_s1 == PCPM_A_CTRL[11:2];
  wire reg_wr_commit_s0 = reg_wr_s0 && reg_word_s1 == PCPM_A_COMMIT[11:2];
  wire reg_wr_irq_status_s0 = reg_wr_s0 && reg_word_s1 == PCPM_A_IRQ_STATUS[11:2];
  wire reg_wr_irq_enable_s0 = reg_wr_s0 && reg_word_s1 == PCPM_A_IRQ_ENABLE[11:2];
  wire reg_wr_timeout_s0 = reg_wr_s0 && reg_word_s1 == PCPM_A_COMMIT_TIMEOUT[11:2];
  wire reg_wr_cnt_ctrl_s0 = reg_wr_s0 && reg_word_s1 == PCPM_A_CNT_CTRL[11:2];

  // ==========================================================================
  // Control
  // ==========================================================================
  reg [31:0] reg_commit_timeout;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_enable   <= PCPM_R_CTRL[PCPM_CTRL_ENABLE];
      reg_soft_rst <= PCPM_R_CTRL[PCPM_CTRL_SOFT_RST];
    end else if (reg_wr_ctrl_s0) begin
      if (pstrb[0]) begin
        reg_enable   <= pwdata[PCPM_CTRL_ENABLE];
        reg_soft_rst <= pwdata[PCPM_CTRL_SOFT_RST];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_acq_restart <= 1'b0;
    end else begin
      reg_acq_restart <= reg_wr_ctrl_s0 && reg_bits_s0[PCPM_CTRL_ACQ_RESTART];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_commit_timeout <= PCPM_R_COMMIT_TIMEOUT;
    end else if (reg_wr_timeout_s0) begin
      reg_commit_timeout <= (reg_commit_timeout & ~reg_mask_s0) | reg_bits_s0;
    end
  end

  // ==========================================================================
  // Commit
  // ==========================================================================
  reg reg_commit_pend;
  reg [31:0] reg_commit_timer;
  wire reg_commit_arm = reg_wr_commit_s0 && reg_bits_s0[0];
  wire reg_timer_expired = reg_commit_timer[31:1] == 31'd0;
  wire reg_acq_idle = sync_state == PCPM_ACQ_IDLE;
  wire        reg_commit_load = reg_commit_pend
      && (rsmp_sym_start || !dp_rst_n || reg_acq_idle || reg_timer_expired);
  wire reg_acq_changed;
  wire reg_frame_changed;
  wire reg_trellis_changed;

  // A COMMIT write in the load cycle is absorbed, since every shadow write
  // before it is already part of that load.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_commit_pend <= 1'b0;
    end else if (reg_commit_load) begin
      reg_commit_pend <= 1'b0;
    end else if (reg_commit_arm) begin
      reg_commit_pend <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_commit_timer <= 32'd0;
    end else if (reg_commit_arm && !reg_commit_pend) begin
      reg_commit_timer <= reg_commit_timeout;
    end else if (reg_commit_pend && !reg_timer_expired) begin
      reg_commit_timer <= reg_commit_timer - 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_commit         <= 1'b0;
      reg_commit_acq     <= 1'b0;
      reg_commit_frame   <= 1'b0;
      reg_commit_trellis <= 1'b0;
    end else begin
      reg_commit         <= reg_commit_load;
      reg_commit_acq     <= reg_commit_load && reg_acq_changed;
      reg_commit_frame   <= reg_commit_load && reg_frame_changed;
      reg_commit_trellis <= reg_commit_load && reg_trellis_changed;
    end
  end

  // ==========================================================================
  // Interrupts
  // ==========================================================================
  reg [PCPM_NUM_IRQ-1:0] reg_irq_status;
  reg [PCPM_NUM_IRQ-1:0] reg_irq_enable;
  wire [PCPM_NUM_IRQ-1:0] reg_irq_event;
  wire [PCPM_NUM_IRQ-1:0] reg_irq_clear = reg_wr_irq_status_s0 ? reg_bits_s0[PCPM_NUM_IRQ-1:0] :
      {PCPM_NUM_IRQ{1'b0}};

  assign reg_irq_event[PCPM_IRQ_LOCK]        = sync_ev_lock;
  assign reg_irq_event[PCPM_IRQ_LOST]        = sync_ev_lost;
  assign reg_irq_event[PCPM_IRQ_FRAME_LOCK]  = fs_ev_frame_lock;
  assign reg_irq_event[PCPM_IRQ_FRAME_LOSS]  = fs_ev_frame_loss;
  assign reg_irq_event[PCPM_IRQ_OVERFLOW]    = fs_ev_overflow;
  assign reg_irq_event[PCPM_IRQ_IMPULSE]     = in_ev_impulse;
  assign reg_irq_event[PCPM_IRQ_MF_OVERRUN]  = mf_ev_overrun;
  assign reg_irq_event[PCPM_IRQ_COMMIT_DONE] = reg_commit_load;
  assign reg_irq_event[PCPM_IRQ_PN_SYNC]     = qm_ev_pn_sync;
  assign reg_irq_event[PCPM_IRQ_PN_LOSS]     = qm_ev_pn_loss;
  assign reg_irq_event[PCPM_IRQ_CAP_DONE]    = cap_ev_done;
  assign reg_irq_event[PCPM_IRQ_EBN0]        = qm_ev_ebn0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_irq_status <= {PCPM_NUM_IRQ{1'b0}};
    end else begin
      reg_irq_status <= (reg_irq_status & ~reg_irq_clear) | reg_irq_event;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_irq_enable <= PCPM_R_IRQ_ENABLE[PCPM_NUM_IRQ-1:0];
    end else if (reg_wr_irq_enable_s0) begin
      reg_irq_enable <= (reg_irq_enable & ~reg_mask_s0[PCPM_NUM_IRQ-1:0])
          | reg_bits_s0[PCPM_NUM_IRQ-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq <= 1'b0;
    end else begin
      irq <= |(reg_irq_status & reg_irq_enable);
    end
  end

  // ==========================================================================
  // Configuration and counters
  // ==========================================================================
  wire        reg_cfg_rd_hit;
  wire        reg_cfg_wr_refused;
  wire [31:0] reg_cfg_rd_data;
  wire        reg_cnt_rd_hit;
  wire [31:0] reg_cnt_rd_data;
  wire [ 7:0] reg_cnt_event;

  pcpm_reg_cfg u_cfg (
      .clk                (clk),
      .rst_n              (rst_n),
      .reg_wr_en          (reg_wr_s0),
      .reg_wr_word        (reg_word_s1),
      .reg_wr_data        (pwdata),
      .reg_wr_mask        (reg_mask_s0),
      .reg_rd_word        (reg_word_s0),
      .reg_load           (reg_load_s0),
      .reg_cfg_wr_refused (reg_cfg_wr_refused),
      .reg_cfg_rd_hit     (reg_cfg_rd_hit),
      .reg_cfg_rd_data    (reg_cfg_rd_data),
      .reg_commit_load    (reg_commit_load),
      .reg_acq_changed    (reg_acq_changed),
      .reg_frame_changed  (reg_frame_changed),
      .reg_trellis_changed(reg_trellis_changed),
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
      .reg_fll_shift  (reg_fll_shift),
      .reg_fll_enable (reg_fll_enable),
      .reg_fll_settle (reg_fll_settle),
      .reg_coarse_step(reg_coarse_step),
      .reg_fine_step  (reg_fine_step),
      .reg_side_step  (reg_side_step),
      .reg_verify_peak(reg_verify_peak),
      .reg_verify_res (reg_verify_res),
      .reg_hold_enable(reg_hold_enable),
      .reg_hold_level (reg_hold_level)
  );

  // Counter order follows the register addresses
  assign reg_cnt_event = {
    fs_ev_sync_err,
    mf_ev_overrun,
    sync_ev_lost,
    fs_ev_frame_done,
    fs_ev_trunc_frame,
    fs_ev_drop_byte,
    in_ev_blanked,
    in_ev_impulse
  };

  pcpm_reg_cnt u_cnt (
      .clk             (clk),
      .rst_n           (rst_n),
      .reg_cnt_event   (reg_cnt_event),
      .reg_cnt_snapshot(reg_wr_cnt_ctrl_s0 && reg_bits_s0[PCPM_CNT_SNAPSHOT]),
      .reg_cnt_clear   (reg_wr_cnt_ctrl_s0 && reg_bits_s0[PCPM_CNT_CLEAR]),
      .reg_rd_word     (reg_word_s0),
      .reg_cnt_rd_hit  (reg_cnt_rd_hit),
      .reg_cnt_rd_data (reg_cnt_rd_data)
  );

  // ==========================================================================
  // Quality monitor and capture
  // ==========================================================================
  wire        reg_mon_rd_hit;
  wire        reg_mon_rd_only;
  wire        reg_mon_rd_refused;
  wire [31:0] reg_mon_rd_data;
  wire        reg_cap_start_s0;

  pcpm_reg_mon u_mon (
      .clk               (clk),
      .rst_n             (rst_n),
      .dp_rst_n          (dp_rst_n),
      .reg_soft_rst      (reg_soft_rst),
      .reg_wr_en         (reg_wr_s0),
      .reg_wr_word       (reg_word_s1),
      .reg_wr_data       (pwdata),
      .reg_wr_mask       (reg_mask_s0),
      .reg_rd_en         (reg_load_s0 && !pwrite),
      .reg_rd_late       (penable),
      .reg_rd_word       (reg_word_s0),
      .reg_mon_rd_hit    (reg_mon_rd_hit),
      .reg_mon_rd_only   (reg_mon_rd_only),
      .reg_mon_rd_refused(reg_mon_rd_refused),
      .reg_mon_rd_data   (reg_mon_rd_data),
      .reg_mon_cap_start (reg_cap_start_s0),
      .reg_cap_advance   (reg_cap_rd_last && reg_done_s0),
      .reg_qm_window     (reg_qm_window),
      .reg_qm_cfg_wr     (reg_qm_cfg_wr),
      .reg_pn_len        (reg_pn_len),
      .reg_pn_invert     (reg_pn_invert),
      .reg_pn_enable     (reg_pn_enable),
      .reg_pn_acq_count  (reg_pn_acq_count),
      .reg_pn_taps       (reg_pn_taps),
      .reg_pn_window     (reg_pn_window),
      .reg_pn_threshold  (reg_pn_threshold),
      .reg_pn_cfg_wr     (reg_pn_cfg_wr),
      .reg_pn_clear      (reg_pn_clear),
      .reg_pn_resync     (reg_pn_resync),
      .reg_pn_snapshot   (reg_pn_snapshot),
      .qm_ebn0           (qm_ebn0),
      .qm_ebn0_valid     (qm_ebn0_valid),
      .qm_pn_sync        (qm_pn_sync),
      .qm_pn_bits_live   (qm_pn_bits_live),
      .qm_pn_bits_snap   (qm_pn_bits_snap),
      .qm_pn_errs_snap   (qm_pn_errs_snap),
      .qm_pn_loss_snap   (qm_pn_loss_snap),
      .reg_cap_tap       (reg_cap_tap),
      .reg_cap_trig      (reg_cap_trig),
      .reg_cap_post      (reg_cap_post),
      .reg_cap_arm       (reg_cap_arm),
      .reg_cap_trigger   (reg_cap_trigger),
      .reg_cap_stop      (reg_cap_stop),
      .reg_cap_rd_addr   (reg_cap_rd_addr),
      .cap_state         (cap_state),
      .cap_wrapped       (cap_wrapped),
      .cap_oldest        (cap_oldest),
      .cap_trig_addr     (cap_trig_addr)
  );

  // Capture read steps: request in the first access cycle, data in the
  // second, completion in the third
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_cap_rd_req  <= 1'b0;
      reg_cap_rd_wait <= 1'b0;
      reg_cap_rd_last <= 1'b0;
    end else begin
      reg_cap_rd_req  <= reg_cap_start_s0;
      reg_cap_rd_wait <= reg_cap_rd_req;
      reg_cap_rd_last <= reg_cap_rd_wait;
    end
  end

  // ==========================================================================
  // Read decode
  // ==========================================================================
  reg  [31:0] reg_rd_data_s0;
  reg         reg_rd_hit_s0;
  reg         reg_read_only_s0;
  wire [31:0] reg_status_s0;

  assign reg_status_s0[PCPM_ST_ACQ_LSB+:PCPM_ACQ_W] = sync_state;
  assign reg_status_s0[PCPM_ST_CAR_LOCK] = sync_carrier_lock;
  assign reg_status_s0[PCPM_ST_TIM_LOCK] = sync_timing_lock;
  assign reg_status_s0[PCPM_ST_TRL_LOCK] = sync_trellis_lock;
  assign reg_status_s0[PCPM_ST_FRM_LSB+:PCPM_FRM_W] = fs_state;
  assign reg_status_s0[PCPM_ST_HYP_SEL] = sync_hyp_sel;
  assign reg_status_s0[PCPM_ST_COMMIT_PEND] = reg_commit_pend;
  assign reg_status_s0[PCPM_ST_SOFT_RST] = !dp_rst_n;
  assign reg_status_s0[PCPM_ST_OVERFLOW] = fs_overflow;
  assign reg_status_s0[PCPM_ST_BLANKING] = in_blanking;
  assign reg_status_s0[PCPM_ST_PN_SYNC] = qm_pn_sync;
  assign reg_status_s0[PCPM_ST_CAP_LSB+:CAP_STATE_W] = cap_state;
  assign reg_status_s0[PCPM_ST_EBN0_VALID] = qm_ebn0_valid;
  assign reg_status_s0[PCPM_ST_DC_SEL] = in_dc_sel;
  assign reg_status_s0[PCPM_ST_FRM_HELD] = fs_frames_held;
  assign reg_status_s0[31:PCPM_ST_FRM_HELD+1] = {(31 - PCPM_ST_FRM_HELD) {1'b0}};

  // unused status bits
  assign reg_status_s0[PCPM_ST_FRM_HELD-1:PCPM_ST_DC_SEL+1] =
      {(PCPM_ST_FRM_HELD - PCPM_ST_DC_SEL - 1) {1'b0}};

  always @(*) begin
    reg_rd_hit_s0    = 1'b1;
    reg_read_only_s0 = 1'b0;
    reg_rd_data_s0   = 32'd0;
    case (reg_word_s0)
      PCPM_A_ID[11:2]: begin
        reg_read_only_s0 = 1'b1;
        reg_rd_data_s0   = PCPM_ID_VALUE;
      end
      PCPM_A_VERSION[11:2]: begin
        reg_read_only_s0 = 1'b1;
        reg_rd_data_s0   = PCPM_VERSION_VALUE;
      end
      PCPM_A_CTRL[11:2]: begin
        reg_rd_data_s0[PCPM_CTRL_ENABLE]   = reg_enable;
        reg_rd_data_s0[PCPM_CTRL_SOFT_RST] = reg_soft_rst;
      end
      PCPM_A_COMMIT[11:2]: begin
        reg_rd_data_s0[0] = reg_commit_pend;
      end
      PCPM_A_STATUS[11:2]: begin
        reg_read_only_s0 = 1'b1;
        reg_rd_data_s0   = reg_status_s0;
      end
      PCPM_A_IRQ_STATUS[11:2]: begin
        reg_rd_data_s0[PCPM_NUM_IRQ-1:0] = reg_irq_status;
      end
      PCPM_A_IRQ_ENABLE[11:2]: begin
        reg_rd_data_s0[PCPM_NUM_IRQ-1:0] = reg_irq_enable;
      end
      PCPM_A_COMMIT_TIMEOUT[11:2]: begin
        reg_rd_data_s0 = reg_commit_timeout;
      end
      PCPM_A_NCO_FREQ[11:2]: begin
        reg_read_only_s0 = 1'b1;
        reg_rd_data_s0   = nco_freq;
      end
      PCPM_A_AGC_GAIN[11:2]: begin
        reg_read_only_s0 = 1'b1;
        reg_rd_data_s0[PCPM_GAIN_W-1:0] = in_agc_gain;
      end
      PCPM_A_TIMING_INT[11:2]: begin
        reg_read_only_s0 = 1'b1;
        reg_rd_data_s0   = sync_timing_int;
      end
      PCPM_A_RES_MARGIN[11:2]: begin
        reg_read_only_s0 = 1'b1;
        reg_rd_data_s0[PCPM_MARGIN_W-1:0] = vit_res_margin;
        reg_rd_data_s0[31] = vit_res_winner;
      end
      PCPM_A_DC_EST[11:2]: begin
        reg_read_only_s0 = 1'b1;
        reg_rd_data_s0   = {in_dc_q, in_dc_i};
      end
      PCPM_A_CNT_CTRL[11:2]: begin
        reg_rd_data_s0 = 32'd0;
      end
      default: begin
        reg_rd_hit_s0    = reg_cfg_rd_hit || reg_cnt_rd_hit || reg_mon_rd_hit;
        reg_read_only_s0 = reg_cnt_rd_hit || reg_mon_rd_only;
        reg_rd_data_s0   = reg_cfg_rd_data | reg_cnt_rd_data | reg_mon_rd_data;
      end
    endcase
  end

  // ==========================================================================
  // APB4 response
  // ==========================================================================
  // Every read that errors already decodes to zero data, so the error flag
  // stays off the prdata path
  wire reg_error_s0 = !reg_rd_hit_s0 || (pwrite && reg_read_only_s0)
      || (pwrite && reg_cfg_wr_refused) || (!pwrite && reg_mon_rd_refused);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready  <= 1'b0;
      pslverr <= 1'b0;
      prdata  <= 32'd0;
    end else if (reg_load_s0) begin
      pready  <= !reg_cap_start_s0;
      pslverr <= reg_error_s0;
      prdata  <= pwrite ? 32'd0 : reg_rd_data_s0;
    end else if (reg_cap_rd_wait) begin
      pready  <= 1'b1;
      pslverr <= 1'b0;
      prdata  <= cap_rd_valid ? cap_rd_data : 32'd0;
    end else begin
      pready  <= 1'b0;
      pslverr <= 1'b0;
      prdata  <= 32'd0;
    end
  end

  wire reg_unused = &{1'b0, pprot, paddr[1:0]};

endmodule

`default_nettype wire
