// ============================================================================
// tb_reg.sv : pcpm_reg unit test against a cycle model
// ============================================================================

module tb_reg;

  // ==========================================================================
  // Random numbers
  // ==========================================================================
  // xorshift32 seeded from +SEED, as the top-level testbench takes it, so
  // that every simulator draws the same stimulus
  int unsigned rng_state = seeded_state(32'hA54F_F53A);

  function automatic int unsigned seeded_state(int unsigned base);
    int unsigned seed = 1;
    int unsigned mixed;
    void'($value$plusargs("SEED=%d", seed));
    mixed = base ^ ((seed - 1) * 32'h9E37_79B9);
    return (mixed == 0) ? base : mixed;
  endfunction

  function automatic int unsigned rng_next();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  // from low to high, either order, as $urandom_range
  function automatic int unsigned rng_range(int unsigned first, int unsigned second = 0);
    int unsigned low = (first < second) ? first : second;
    int unsigned high = (first < second) ? second : first;
    return low + rng_next() % (high - low + 1);
  endfunction

  // ==========================================================================
  // Register map as documented
  // ==========================================================================
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_VERSION = 12'h004;
  localparam logic [11:0] A_CTRL = 12'h008;
  localparam logic [11:0] A_COMMIT = 12'h00C;
  localparam logic [11:0] A_STATUS = 12'h010;
  localparam logic [11:0] A_IRQ_STATUS = 12'h014;
  localparam logic [11:0] A_IRQ_ENABLE = 12'h018;
  localparam logic [11:0] A_COMMIT_TIMEOUT = 12'h01C;
  localparam logic [11:0] A_RATE = 12'h040;
  localparam logic [11:0] A_FARROW_STEP = 12'h044;
  localparam logic [11:0] A_INDEX = 12'h048;
  localparam logic [11:0] A_BIT_MAP = 12'h04C;
  localparam logic [11:0] A_SYNC_PAT_LO = 12'h050;
  localparam logic [11:0] A_SYNC_PAT_HI = 12'h054;
  localparam logic [11:0] A_SYNC_CFG = 12'h058;
  localparam logic [11:0] A_FRAME_LEN = 12'h05C;
  localparam logic [11:0] A_TRELLIS = 12'h060;
  localparam logic [11:0] A_IN_DC = 12'h080;
  localparam logic [11:0] A_IN_AGC = 12'h084;
  localparam logic [11:0] A_NCO_FREQ = 12'h100;
  localparam logic [11:0] A_AGC_GAIN = 12'h104;
  localparam logic [11:0] A_TIMING_INT = 12'h108;
  localparam logic [11:0] A_RES_MARGIN = 12'h10C;
  localparam logic [11:0] A_DC_EST = 12'h110;
  localparam logic [11:0] A_CNT_CTRL = 12'h140;
  localparam logic [11:0] A_CNT_FIRST = 12'h144;
  localparam logic [11:0] A_QM_CFG = 12'h200;
  localparam logic [11:0] A_QM_EBN0 = 12'h204;
  localparam logic [11:0] A_PN_CFG = 12'h210;
  localparam logic [11:0] A_PN_TAPS = 12'h214;
  localparam logic [11:0] A_PN_LOSS = 12'h218;
  localparam logic [11:0] A_PN_CTRL = 12'h21C;
  localparam logic [11:0] A_PN_STATUS = 12'h220;
  localparam logic [11:0] A_PN_BITS_LO = 12'h224;
  localparam logic [11:0] A_PN_BITS_HI = 12'h228;
  localparam logic [11:0] A_PN_ERRS_LO = 12'h22C;
  localparam logic [11:0] A_PN_ERRS_HI = 12'h230;
  localparam logic [11:0] A_PN_SYNC_LOSS = 12'h234;
  localparam logic [11:0] A_CAP_CFG = 12'h240;
  localparam logic [11:0] A_CAP_CTRL = 12'h244;
  localparam logic [11:0] A_CAP_STATUS = 12'h248;
  localparam logic [11:0] A_CAP_TRIG_ADDR = 12'h24C;
  localparam logic [11:0] A_CAP_ADDR = 12'h250;
  localparam logic [11:0] A_CAP_DATA = 12'h254;

  localparam int NUM_CFG = 34;
  localparam int NUM_SHADOW = 9;
  localparam int NUM_CNT = 8;
  localparam int NUM_IRQ = 12;
  localparam int IRQ_COMMIT_DONE = 7;

  // Quality monitor and capture registers that hold written bits
  localparam int NUM_MON = 6;
  localparam logic [11:0] MON_ADDR[NUM_MON] = '{
      12'h200,
      12'h210,
      12'h214,
      12'h218,
      12'h240,
      12'h250
  };
  localparam logic [31:0] MON_MASK[NUM_MON] = '{
      32'h0000_001F,
      32'h00FF_031F,
      32'h7FFF_FFFF,
      32'hFFFF_FFFF,
      32'h1FFF_070F,
      32'h0000_0FFF
  };
  localparam logic [31:0] MON_RESET[NUM_MON] = '{
      32'h0000_000C,
      32'h0020_000F,
      32'h0000_6000,
      32'h0040_0400,
      32'h0800_0000,
      32'h0000_0000
  };

  // Capture states
  localparam logic [1:0] CAP_IDLE = 2'd0;
  localparam logic [1:0] CAP_ARMED = 2'd1;
  localparam logic [1:0] CAP_TRIGGERED = 2'd2;
  localparam logic [1:0] CAP_DONE = 2'd3;

  // Configuration registers: address, implemented bits, reset value
  localparam logic [11:0] CFG_ADDR[NUM_CFG] = '{
      12'h040,
      12'h044,
      12'h048,
      12'h04C,
      12'h050,
      12'h054,
      12'h058,
      12'h05C,
      12'h060,
      12'h080,
      12'h084,
      12'h088,
      12'h08C,
      12'h090,
      12'h094,
      12'h098,
      12'h09C,
      12'h0A0,
      12'h0A4,
      12'h0A8,
      12'h0AC,
      12'h0B0,
      12'h0B4,
      12'h0B8,
      12'h0BC,
      12'h0C0,
      12'h0C4,
      12'h0C8,
      12'h0CC,
      12'h0D0,
      12'h0D4,
      12'h0D8,
      12'h0DC,
      12'h0E0
  };
  localparam logic [31:0] CFG_MASK[NUM_CFG] = '{
      32'h0000_037F,
      32'hFFFF_FFFF,
      32'h0000_0003,
      32'h0000_00FF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h0F0F_3F7F,
      32'h0000_FFFF,
      32'h0000_077F,
      32'h0000_011F,
      32'h01FF_FFFF,
      32'h01FF_FFFF,
      32'h0000_FFFF,
      32'h0000_011F,
      32'h0000_1F1F,
      32'h0000_1F1F,
      32'h0000_1F1F,
      32'h0000_1F1F,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h0000_0FFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h0000_FFFF,
      32'hFFFF_FFFF,
      32'h0000_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h0000_010F,
      32'h0000_01FF
  };
  localparam logic [31:0] CFG_RESET[NUM_CFG] = '{
      32'h0000_0001,
      32'h5000_0000,
      32'h0000_0000,
      32'h0000_00E4,
      32'hFE6B_2840,
      32'h0000_0000,
      32'h0302_0220,
      32'h0000_0400,
      32'h0000_0240,
      32'h0000_010C,
      32'h0166_2000,
      32'h0140_0430,
      32'h0000_0400,
      32'h0000_000C,
      32'h0000_0902,
      32'h0000_1006,
      32'h0000_0B03,
      32'h0000_0D05,
      32'h0080_00A0,
      32'h0100_0100,
      32'h0040_05DC,
      32'h0000_0666,
      32'h1000_2000,
      32'h4000_3000,
      32'h1000_2000,
      32'h4000_0040,
      32'h0000_0020,
      32'h0042_0189,
      32'h0000_0106,
      32'h0140_0140,
      32'h0180_0200,
      32'h0300_0300,
      32'h0000_010A,
      32'h0000_0103
  };

  // ==========================================================================
  // Clock, resets and stimulus
  // ==========================================================================
  logic clk = 1'b0;
  always #5 clk = ~clk;

  // Cycle watchdog, well above the clocks of every case together
  localparam longint WATCHDOG_CYCLES = 64'd200_000;
  longint watchdog_cycles = 0;

  always @(posedge clk) begin
    watchdog_cycles <= watchdog_cycles + 1;
    if (watchdog_cycles >= WATCHDOG_CYCLES)
      $fatal(1, "tb_reg: cycle watchdog at %0d cycles", watchdog_cycles);
  end

  logic        rst_n;
  logic        dp_rst_n;
  logic [ 1:0] dp_sync;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  wire  [31:0] prdata;
  wire         pready;
  wire         pslverr;
  wire         irq;

  logic        rsmp_sym_start;
  logic [ 2:0] sync_state;
  logic        sync_carrier_lock;
  logic        sync_timing_lock;
  logic        sync_trellis_lock;
  logic        sync_hyp_sel;
  logic        sync_ev_lock;
  logic        sync_ev_lost;
  logic [31:0] sync_timing_int;
  logic [ 1:0] fs_state;
  logic        fs_ev_frame_lock;
  logic        fs_ev_frame_loss;
  logic        fs_ev_overflow;
  logic        fs_overflow;
  logic        fs_frames_held;
  logic        fs_ev_drop_byte;
  logic        fs_ev_trunc_frame;
  logic        fs_ev_frame_done;
  logic        fs_ev_sync_err;
  logic [15:0] in_agc_gain;
  logic [15:0] in_dc_i;
  logic [15:0] in_dc_q;
  logic        in_dc_sel;
  logic        in_ev_impulse;
  logic        in_ev_blanked;
  logic        in_blanking;
  logic [31:0] nco_freq;
  logic        vit_res_winner;
  logic [23:0] vit_res_margin;
  logic        mf_ev_overrun;
  logic [15:0] qm_ebn0;
  logic        qm_ebn0_valid;
  logic        qm_ev_ebn0;
  logic        qm_pn_sync;
  logic        qm_ev_pn_sync;
  logic        qm_ev_pn_loss;
  logic [31:0] qm_pn_bits_live;
  logic [47:0] qm_pn_bits_snap;
  logic [47:0] qm_pn_errs_snap;
  logic [31:0] qm_pn_loss_snap;
  logic        cap_rd_valid;
  logic [31:0] cap_rd_data;
  logic [ 1:0] cap_state;
  logic        cap_wrapped;
  logic [11:0] cap_oldest;
  logic [11:0] cap_trig_addr;
  logic        cap_ev_done;

  wire         reg_soft_rst;
  wire         reg_enable;
  wire         reg_acq_restart;
  wire         reg_commit;
  wire         reg_commit_acq;
  wire         reg_commit_frame;
  wire         reg_commit_trellis;
  wire  [ 6:0] reg_cic_factor;
  wire  [ 1:0] reg_hb_mode;
  wire  [31:0] reg_farrow_step;
  wire  [ 1:0] reg_index_pair;
  wire  [ 7:0] reg_bit_map;
  wire  [63:0] reg_sync_pattern;
  wire  [ 6:0] reg_sync_len;
  wire  [ 5:0] reg_sync_tol;
  wire  [ 3:0] reg_check_count;
  wire  [ 3:0] reg_flywheel;
  wire  [15:0] reg_frame_len;
  wire  [ 6:0] reg_tb_depth;
  wire  [ 2:0] reg_tent_depth;
  wire  [ 4:0] reg_dc_shift;
  wire         reg_dc_enable;
  wire  [15:0] reg_agc_ref;
  wire  [ 3:0] reg_agc_attack;
  wire  [ 3:0] reg_agc_decay;
  wire         reg_agc_enable;
  wire  [ 7:0] reg_imp_mult;
  wire  [ 7:0] reg_imp_hold;
  wire  [ 7:0] reg_imp_max_run;
  wire         reg_imp_enable;
  wire  [15:0] reg_imp_lockout;
  wire  [ 7:0] reg_clip_run;
  wire         reg_clip_enable;
  wire  [ 4:0] reg_pll_kp_acq;
  wire  [ 4:0] reg_pll_ki_acq;
  wire  [ 4:0] reg_pll_kp_trk;
  wire  [ 4:0] reg_pll_ki_trk;
  wire  [ 4:0] reg_tim_kp_acq;
  wire  [ 4:0] reg_tim_ki_acq;
  wire  [ 4:0] reg_tim_kp_trk;
  wire  [ 4:0] reg_tim_ki_trk;
  wire  [15:0] reg_search_dwell;
  wire  [15:0] reg_fine_dwell;
  wire  [15:0] reg_pll_dwell;
  wire  [15:0] reg_verify_win;
  wire  [15:0] reg_lost_timeout;
  wire  [15:0] reg_lost_win;
  wire  [ 3:0] reg_car_win;
  wire  [ 3:0] reg_tim_win;
  wire  [ 3:0] reg_trl_win;
  wire  [15:0] reg_car_on;
  wire  [15:0] reg_car_off;
  wire  [15:0] reg_tim_on;
  wire  [15:0] reg_tim_off;
  wire  [15:0] reg_trl_on;
  wire  [15:0] reg_trl_off;
  wire  [15:0] reg_res_window;
  wire  [15:0] reg_res_switch;
  wire  [ 4:0] reg_qm_window;
  wire         reg_qm_cfg_wr;
  wire  [ 4:0] reg_pn_len;
  wire         reg_pn_invert;
  wire         reg_pn_enable;
  wire  [ 7:0] reg_pn_acq_count;
  wire  [30:0] reg_pn_taps;
  wire  [15:0] reg_pn_window;
  wire  [15:0] reg_pn_threshold;
  wire         reg_pn_cfg_wr;
  wire         reg_pn_clear;
  wire         reg_pn_resync;
  wire         reg_pn_snapshot;
  wire  [ 3:0] reg_cap_tap;
  wire  [ 2:0] reg_cap_trig;
  wire  [12:0] reg_cap_post;
  wire         reg_cap_arm;
  wire         reg_cap_trigger;
  wire         reg_cap_stop;
  wire         reg_cap_rd_req;
  wire  [11:0] reg_cap_rd_addr;

  // Datapath reset as the top builds it. The top synchronizes the pin reset
  // twice, for the registers and for the datapath, so both leave the chip
  // reset at the same edge. Here rst_n stands for the registers' reset, and
  // the datapath flops are already set when it rises. SOFT_RST clears them.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dp_sync <= 2'b11;
    end else if (reg_soft_rst) begin
      dp_sync <= 2'b00;
    end else begin
      dp_sync <= {dp_sync[0], 1'b1};
    end
  end
  assign dp_rst_n = rst_n && dp_sync[1];

  // ==========================================================================
  // Design under test
  // ==========================================================================
  pcpm_reg dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .dp_rst_n          (dp_rst_n),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .paddr             (paddr),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (pprot),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .irq               (irq),
      .reg_soft_rst      (reg_soft_rst),
      .reg_enable        (reg_enable),
      .reg_acq_restart   (reg_acq_restart),
      .reg_commit        (reg_commit),
      .reg_commit_acq    (reg_commit_acq),
      .reg_commit_frame  (reg_commit_frame),
      .reg_commit_trellis(reg_commit_trellis),
      .reg_cic_factor    (reg_cic_factor),
      .reg_hb_mode       (reg_hb_mode),
      .reg_farrow_step   (reg_farrow_step),
      .reg_index_pair    (reg_index_pair),
      .reg_bit_map       (reg_bit_map),
      .reg_sync_pattern  (reg_sync_pattern),
      .reg_sync_len      (reg_sync_len),
      .reg_sync_tol      (reg_sync_tol),
      .reg_check_count   (reg_check_count),
      .reg_flywheel      (reg_flywheel),
      .reg_frame_len     (reg_frame_len),
      .reg_tb_depth      (reg_tb_depth),
      .reg_tent_depth    (reg_tent_depth),
      .reg_dc_shift      (reg_dc_shift),
      .reg_dc_enable     (reg_dc_enable),
      .reg_agc_ref       (reg_agc_ref),
      .reg_agc_attack    (reg_agc_attack),
      .reg_agc_decay     (reg_agc_decay),
      .reg_agc_enable    (reg_agc_enable),
      .reg_imp_mult      (reg_imp_mult),
      .reg_imp_hold      (reg_imp_hold),
      .reg_imp_max_run   (reg_imp_max_run),
      .reg_imp_enable    (reg_imp_enable),
      .reg_imp_lockout   (reg_imp_lockout),
      .reg_clip_run      (reg_clip_run),
      .reg_clip_enable   (reg_clip_enable),
      .reg_pll_kp_acq    (reg_pll_kp_acq),
      .reg_pll_ki_acq    (reg_pll_ki_acq),
      .reg_pll_kp_trk    (reg_pll_kp_trk),
      .reg_pll_ki_trk    (reg_pll_ki_trk),
      .reg_tim_kp_acq    (reg_tim_kp_acq),
      .reg_tim_ki_acq    (reg_tim_ki_acq),
      .reg_tim_kp_trk    (reg_tim_kp_trk),
      .reg_tim_ki_trk    (reg_tim_ki_trk),
      .reg_search_dwell  (reg_search_dwell),
      .reg_fine_dwell    (reg_fine_dwell),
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
      .reg_res_window    (reg_res_window),
      .reg_res_switch    (reg_res_switch),
      .rsmp_sym_start    (rsmp_sym_start),
      .sync_state        (sync_state),
      .sync_carrier_lock (sync_carrier_lock),
      .sync_timing_lock  (sync_timing_lock),
      .sync_trellis_lock (sync_trellis_lock),
      .sync_hyp_sel      (sync_hyp_sel),
      .sync_ev_lock      (sync_ev_lock),
      .sync_ev_lost      (sync_ev_lost),
      .sync_timing_int   (sync_timing_int),
      .fs_state          (fs_state),
      .fs_ev_frame_lock  (fs_ev_frame_lock),
      .fs_ev_frame_loss  (fs_ev_frame_loss),
      .fs_ev_overflow    (fs_ev_overflow),
      .fs_overflow       (fs_overflow),
      .fs_frames_held    (fs_frames_held),
      .fs_ev_drop_byte   (fs_ev_drop_byte),
      .fs_ev_trunc_frame (fs_ev_trunc_frame),
      .fs_ev_frame_done  (fs_ev_frame_done),
      .fs_ev_sync_err    (fs_ev_sync_err),
      .in_agc_gain       (in_agc_gain),
      .in_dc_i           (in_dc_i),
      .in_dc_q           (in_dc_q),
      .in_dc_sel         (in_dc_sel),
      .in_ev_impulse     (in_ev_impulse),
      .in_ev_blanked     (in_ev_blanked),
      .in_blanking       (in_blanking),
      .nco_freq          (nco_freq),
      .vit_res_winner    (vit_res_winner),
      .vit_res_margin    (vit_res_margin),
      .mf_ev_overrun     (mf_ev_overrun),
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
      .qm_ev_ebn0        (qm_ev_ebn0),
      .qm_pn_sync        (qm_pn_sync),
      .qm_ev_pn_sync     (qm_ev_pn_sync),
      .qm_ev_pn_loss     (qm_ev_pn_loss),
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
      .reg_cap_rd_req    (reg_cap_rd_req),
      .reg_cap_rd_addr   (reg_cap_rd_addr),
      .cap_rd_valid      (cap_rd_valid),
      .cap_rd_data       (cap_rd_data),
      .cap_state         (cap_state),
      .cap_wrapped       (cap_wrapped),
      .cap_oldest        (cap_oldest),
      .cap_trig_addr     (cap_trig_addr),
      .cap_ev_done       (cap_ev_done)
  );

  // ==========================================================================
  // Capture memory read port
  // ==========================================================================
  // The word of an address is a fixed scramble of it. Between reads the
  // data lines carry noise that the unit must not take.
  function automatic logic [31:0] cap_word(input logic [11:0] address);
    return {address, 8'hA5, ~address} ^ {address[3:0], 28'h0};
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_rd_valid <= 1'b0;
      cap_rd_data  <= '0;
    end else begin
      cap_rd_valid <= reg_cap_rd_req;
      cap_rd_data  <= reg_cap_rd_req ? cap_word(reg_cap_rd_addr) : rng_next();
    end
  end

  // ==========================================================================
  // Cycle model
  // ==========================================================================
  int unsigned cyc;

  logic m_enable;
  logic m_soft_rst;
  logic m_restart;
  logic m_pend;
  int unsigned m_age;
  logic [31:0] m_limit;
  logic [31:0] m_timeout;
  logic [NUM_IRQ-1:0] m_irq_status;
  logic [NUM_IRQ-1:0] m_irq_enable;
  logic m_irq;
  logic [31:0] m_cfg[NUM_CFG];
  logic [31:0] m_live[NUM_CNT];
  logic [31:0] m_snap[NUM_CNT];
  logic m_commit;
  logic m_commit_acq;
  logic m_commit_frame;
  logic m_commit_trellis;
  logic m_ready;

  // Quality monitor and capture registers
  logic [31:0] m_mon[NUM_MON];
  logic m_qm_cfg_wr;
  logic m_pn_cfg_wr;
  logic m_pn_clear;
  logic m_pn_resync;
  logic m_cap_arm;
  logic m_cap_trigger;
  logic m_cap_stop;
  logic m_rd_req;
  int m_cap_step;

  // Active copies
  logic [6:0] m_cic;
  logic [1:0] m_hb;
  logic [31:0] m_step;
  logic [1:0] m_pair;
  logic [7:0] m_map;
  logic [63:0] m_pattern;
  logic [6:0] m_sync_len;
  logic [5:0] m_tol;
  logic [3:0] m_checks;
  logic [3:0] m_flywheel;
  logic [15:0] m_frame_len;
  logic [6:0] m_tb;
  logic [2:0] m_tent;

  // Expected response, loaded in the setup phase
  logic [31:0] exp_rdata;
  logic exp_err;

  // Events in the order of the counter addresses and of the IRQ bits
  wire [NUM_CNT-1:0] cnt_events = {
    fs_ev_sync_err,
    mf_ev_overrun,
    sync_ev_lost,
    fs_ev_frame_done,
    fs_ev_trunc_frame,
    fs_ev_drop_byte,
    in_ev_blanked,
    in_ev_impulse
  };
  wire [3:0] mon_events = {qm_ev_ebn0, cap_ev_done, qm_ev_pn_loss, qm_ev_pn_sync};
  wire [6:0] irq_events = {
    mf_ev_overrun,
    in_ev_impulse,
    fs_ev_overflow,
    fs_ev_frame_loss,
    fs_ev_frame_lock,
    sync_ev_lost,
    sync_ev_lock
  };

  function automatic int cfg_index(input logic [11:0] address);
    for (int i = 0; i < NUM_CFG; i++) begin
      if (CFG_ADDR[i] == {address[11:2], 2'b00}) return i;
    end
    return -1;
  endfunction

  function automatic int mon_index(input logic [11:0] address);
    for (int i = 0; i < NUM_MON; i++) begin
      if (MON_ADDR[i] == {address[11:2], 2'b00}) return i;
    end
    return -1;
  endfunction

  // Values in use by the quality monitor and capture
  function automatic logic [4:0] eff_window();
    logic [4:0] value = m_mon[0][4:0];
    if (value < 5'd8) return 5'd8;
    if (value > 5'd16) return 5'd16;
    return value;
  endfunction
  function automatic logic [4:0] eff_pn_len();
    return (m_mon[1][4:0] < 5'd2) ? 5'd2 : m_mon[1][4:0];
  endfunction
  function automatic logic [7:0] eff_pn_acq();
    return (m_mon[1][23:16] == 8'd0) ? 8'd1 : m_mon[1][23:16];
  endfunction
  function automatic logic [12:0] eff_post();
    return (m_mon[4][28:16] > 13'd4096) ? 13'd4096 : m_mon[4][28:16];
  endfunction

  // A capture read is served in IDLE or DONE, out of reset, and not in the
  // cycle of an ARM pulse. A read still taken in its access phase was set up
  // in the chip reset and is refused.
  function automatic logic cap_readable();
    return (cap_state == CAP_IDLE || cap_state == CAP_DONE) && dp_rst_n && !m_soft_rst &&
        !m_cap_arm && !penable;
  endfunction

  function automatic logic [6:0] clamp7(input logic [6:0] value, input logic [6:0] low,
                                        input logic [6:0] high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  // Values that take effect from the shadow copies
  function automatic logic [6:0] eff_cic();
    return clamp7(m_cfg[0][6:0], 7'd1, 7'd64);
  endfunction
  function automatic logic [1:0] eff_hb();
    return (m_cfg[0][9:8] == 2'd3) ? 2'd0 : m_cfg[0][9:8];
  endfunction
  function automatic logic [1:0] eff_pair();
    return (m_cfg[2][1:0] == 2'd3) ? 2'd0 : m_cfg[2][1:0];
  endfunction
  function automatic logic [6:0] eff_sync_len();
    return clamp7(m_cfg[6][6:0], 7'd16, 7'd64);
  endfunction
  function automatic logic [15:0] eff_frame_len();
    logic [15:0] value = {m_cfg[7][15:3], 3'b000};
    return (value < 16'd64) ? 16'd64 : value;
  endfunction
  function automatic logic [6:0] eff_tb();
    return clamp7(m_cfg[8][6:0], 7'd32, 7'd96);
  endfunction
  function automatic logic [2:0] eff_tent();
    logic [6:0] value = clamp7({4'd0, m_cfg[8][10:8]}, 7'd1, 7'd4);
    return value[2:0];
  endfunction

  // A write that would leave the shadow frame under L + 40 bits is refused
  function automatic logic frame_rule_refused(input logic [11:0] word, input logic [31:0] data,
                                              input logic [31:0] mask);
    logic [31:0] merged;
    logic [15:0] frame;
    if (word == A_SYNC_CFG) begin
      merged = (m_cfg[6] & ~mask) | (data & mask);
      return eff_frame_len() < 16'(clamp7(merged[6:0], 7'd16, 7'd64)) + 16'd40;
    end
    if (word == A_FRAME_LEN) begin
      merged = (m_cfg[7] & ~mask) | (data & mask);
      frame  = {merged[15:3], 3'b000};
      if (frame < 16'd64) frame = 16'd64;
      return frame < 16'(eff_sync_len()) + 16'd40;
    end
    return 1'b0;
  endfunction

  function automatic logic [31:0] status_word();
    logic [31:0] value = '0;
    value[2:0] = sync_state;
    value[3] = sync_carrier_lock;
    value[4] = sync_timing_lock;
    value[5] = sync_trellis_lock;
    value[7:6] = fs_state;
    value[8] = sync_hyp_sel;
    value[9] = m_pend;
    value[10] = !dp_rst_n;
    value[11] = fs_overflow;
    value[12] = in_blanking;
    value[13] = qm_pn_sync;
    value[15:14] = cap_state;
    value[16] = qm_ebn0_valid;
    value[17] = in_dc_sel;
    value[19] = fs_frames_held;
    return value;
  endfunction

  // Read value and error of an address, from the model state
  function automatic void model_read(input logic [11:0] address, input logic write,
                                     output logic [31:0] data, output logic err);
    logic [11:0] word = {address[11:2], 2'b00};
    int index = cfg_index(address);
    int mon = mon_index(address);
    logic read_only = 1'b0;
    logic mapped = 1'b1;
    logic refused = 1'b0;
    data = '0;
    if (index >= 0) begin
      data = m_cfg[index];
    end else if (mon >= 0) begin
      data = m_mon[mon];
    end else if (word >= A_CNT_FIRST && word < A_CNT_FIRST + 4 * NUM_CNT) begin
      data = m_snap[(word-A_CNT_FIRST)>>2];
      read_only = 1'b1;
    end else begin
      case (word)
        A_ID: begin
          data = 32'h5043_4D31;
          read_only = 1'b1;
        end
        A_VERSION: begin
          data = 32'h0001_0000;
          read_only = 1'b1;
        end
        A_CTRL: data = {30'd0, m_soft_rst, m_enable};
        A_COMMIT: data = {31'd0, m_pend};
        A_STATUS: begin
          data = status_word();
          read_only = 1'b1;
        end
        A_IRQ_STATUS: data = {24'd0, m_irq_status};
        A_IRQ_ENABLE: data = {24'd0, m_irq_enable};
        A_COMMIT_TIMEOUT: data = m_timeout;
        A_NCO_FREQ: begin
          data = nco_freq;
          read_only = 1'b1;
        end
        A_AGC_GAIN: begin
          data = {16'd0, in_agc_gain};
          read_only = 1'b1;
        end
        A_TIMING_INT: begin
          data = sync_timing_int;
          read_only = 1'b1;
        end
        A_RES_MARGIN: begin
          data = {vit_res_winner, 7'd0, vit_res_margin};
          read_only = 1'b1;
        end
        A_DC_EST: begin
          data = {in_dc_q, in_dc_i};
          read_only = 1'b1;
        end
        A_CNT_CTRL: data = '0;
        A_QM_EBN0: begin
          data = {qm_ebn0_valid, 15'd0, qm_ebn0};
          read_only = 1'b1;
        end
        A_PN_CTRL: data = '0;
        A_PN_STATUS: begin
          data = {31'd0, qm_pn_sync};
          read_only = 1'b1;
        end
        A_PN_BITS_LO: begin
          data = qm_pn_bits_live;
          read_only = 1'b1;
        end
        A_PN_BITS_HI: begin
          data = {16'd0, qm_pn_bits_snap[47:32]};
          read_only = 1'b1;
        end
        A_PN_ERRS_LO: begin
          data = qm_pn_errs_snap[31:0];
          read_only = 1'b1;
        end
        A_PN_ERRS_HI: begin
          data = {16'd0, qm_pn_errs_snap[47:32]};
          read_only = 1'b1;
        end
        A_PN_SYNC_LOSS: begin
          data = qm_pn_loss_snap;
          read_only = 1'b1;
        end
        A_CAP_CTRL: data = '0;
        A_CAP_STATUS: begin
          data = {4'd0, cap_oldest, 11'd0, cap_wrapped, 2'd0, cap_state};
          read_only = 1'b1;
        end
        A_CAP_TRIG_ADDR: begin
          data = {20'd0, cap_trig_addr};
          read_only = 1'b1;
        end
        A_CAP_DATA: begin
          read_only = 1'b1;
          refused   = !cap_readable();
        end
        default: mapped = 1'b0;
      endcase
    end
    err = !mapped || (write && read_only) || (!write && refused);
    if (err || write) data = '0;
  endfunction

  task automatic model_reset();
    m_enable = 1'b0;
    m_soft_rst = 1'b0;
    m_restart = 1'b0;
    m_pend = 1'b0;
    m_age = 0;
    m_limit = 0;
    m_timeout = 32'h0001_0000;
    m_irq_status = '0;
    m_irq_enable = '0;
    m_irq = 1'b0;
    for (int i = 0; i < NUM_CFG; i++) m_cfg[i] = CFG_RESET[i];
    for (int i = 0; i < NUM_MON; i++) m_mon[i] = MON_RESET[i];
    m_qm_cfg_wr = 1'b0;
    m_pn_cfg_wr = 1'b0;
    m_pn_clear = 1'b0;
    m_pn_resync = 1'b0;
    m_cap_arm = 1'b0;
    m_cap_trigger = 1'b0;
    m_cap_stop = 1'b0;
    m_rd_req = 1'b0;
    m_cap_step = 0;
    for (int i = 0; i < NUM_CNT; i++) begin
      m_live[i] = '0;
      m_snap[i] = '0;
    end
    m_commit = 1'b0;
    m_commit_acq = 1'b0;
    m_commit_frame = 1'b0;
    m_commit_trellis = 1'b0;
    m_ready = 1'b0;
    m_cic = 7'd1;
    m_hb = 2'd0;
    m_step = 32'h5000_0000;
    m_pair = 2'd0;
    m_map = 8'hE4;
    m_pattern = 64'h0000_0000_FE6B_2840;
    m_sync_len = 7'd32;
    m_tol = 6'd2;
    m_checks = 4'd2;
    m_flywheel = 4'd3;
    m_frame_len = 16'd1024;
    m_tb = 7'd64;
    m_tent = 3'd2;
    exp_rdata = '0;
    exp_err = 1'b0;
  endtask

  // One clock of the model, from the values before the edge
  task automatic model_step();
    logic [       31:0] mask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
    logic [       31:0] bits = pwdata & mask;
    logic               done = psel && penable && m_ready;
    logic               busy = m_cap_step == 1 || m_cap_step == 2;
    logic               setup = psel && !(penable && m_ready) && !busy;
    logic               wr = done && pwrite && !exp_err;
    logic [       11:0] word = {paddr[11:2], 2'b00};
    int                 index = cfg_index(paddr);
    int                 mon = mon_index(paddr);
    logic               accept = setup && !pwrite && word == A_CAP_DATA && cap_readable();
    logic               advance = done && m_cap_step == 3;
    logic               load;
    logic               acq_changed;
    logic               frame_changed;
    logic               trellis_changed;
    logic [NUM_IRQ-1:0] clear = '0;
    logic               snapshot = 1'b0;
    logic               zero = 1'b0;
    logic [       31:0] rdata;
    logic               err;

    // Commit decision, on the shadows of this cycle
    load = m_pend && (rsmp_sym_start || !dp_rst_n || sync_state == 3'd0 ||
                      m_age >= ((m_limit == 0) ? 1 : m_limit));
    acq_changed = eff_cic() != m_cic || eff_hb() != m_hb || m_cfg[1] != m_step ||
        eff_pair() != m_pair;
    frame_changed = m_cfg[3][7:0] != m_map || {m_cfg[5], m_cfg[4]} != m_pattern ||
        eff_sync_len() != m_sync_len || m_cfg[6][13:8] != m_tol ||
        m_cfg[6][19:16] != m_checks || m_cfg[6][27:24] != m_flywheel ||
        eff_frame_len() != m_frame_len;
    trellis_changed = eff_tb() != m_tb || eff_tent() != m_tent;

    // Response for the access phase
    model_read(paddr, pwrite, rdata, err);
    if (pwrite && frame_rule_refused(word, pwdata, mask)) err = 1'b1;

    m_irq = |(m_irq_status & m_irq_enable);
    m_commit = load;
    m_commit_acq = load && acq_changed;
    m_commit_frame = load && frame_changed;
    m_commit_trellis = load && trellis_changed;
    m_restart = wr && word == A_CTRL && bits[2];
    m_qm_cfg_wr = wr && word == A_QM_CFG && pstrb != 4'h0;
    m_pn_cfg_wr = wr && (word == A_PN_CFG || word == A_PN_TAPS || word == A_PN_LOSS) &&
        pstrb != 4'h0;
    m_pn_clear = wr && word == A_PN_CTRL && bits[0];
    m_pn_resync = wr && word == A_PN_CTRL && bits[1];
    m_cap_arm = wr && word == A_CAP_CTRL && bits[0];
    m_cap_trigger = wr && word == A_CAP_CTRL && bits[1];
    m_cap_stop = wr && word == A_CAP_CTRL && bits[2];

    if (load) begin
      m_cic = eff_cic();
      m_hb = eff_hb();
      m_step = m_cfg[1];
      m_pair = eff_pair();
      m_map = m_cfg[3][7:0];
      m_pattern = {m_cfg[5], m_cfg[4]};
      m_sync_len = eff_sync_len();
      m_tol = m_cfg[6][13:8];
      m_checks = m_cfg[6][19:16];
      m_flywheel = m_cfg[6][27:24];
      m_frame_len = eff_frame_len();
      m_tb = eff_tb();
      m_tent = eff_tent();
      m_pend = 1'b0;
    end else if (m_pend) begin
      m_age++;
    end

    // Register writes at the end of the access phase
    if (wr) begin
      if (index >= 0) begin
        m_cfg[index] = ((m_cfg[index] & ~mask) | bits) & CFG_MASK[index];
      end
      if (mon >= 0) begin
        m_mon[mon] = ((m_mon[mon] & ~mask) | bits) & MON_MASK[mon];
      end
      case (word)
        A_CTRL: begin
          if (pstrb[0]) begin
            m_enable   = pwdata[0];
            m_soft_rst = pwdata[1];
          end
        end
        A_COMMIT: begin
          if (bits[0] && !m_pend && !load) begin
            m_pend  = 1'b1;
            m_age   = 1;
            m_limit = m_timeout;
          end
        end
        A_IRQ_STATUS: clear = bits[NUM_IRQ-1:0];
        A_IRQ_ENABLE: m_irq_enable = (m_irq_enable & ~mask[NUM_IRQ-1:0]) | bits[NUM_IRQ-1:0];
        A_COMMIT_TIMEOUT: m_timeout = (m_timeout & ~mask) | bits;
        A_CNT_CTRL: begin
          snapshot = bits[0];
          zero = bits[1];
        end
        default: ;
      endcase
    end

    m_irq_status = (m_irq_status & ~clear) | {mon_events, load, irq_events};

    // Capture read steps, the address moving on at completion
    if (advance) m_mon[5] = (m_mon[5] + 1) & 32'h0000_0FFF;

    for (int i = 0; i < NUM_CNT; i++) begin
      if (snapshot) m_snap[i] = m_live[i];
      if (zero) m_live[i] = {31'd0, cnt_events[i]};
      else if (cnt_events[i] && m_live[i] != 32'hFFFF_FFFF) m_live[i]++;
    end

    m_rd_req = accept;
    if (setup) begin
      exp_rdata = rdata;
      exp_err = err;
      m_ready = !accept;
      m_cap_step = accept ? 1 : 0;
    end else if (m_cap_step == 2) begin
      exp_rdata = cap_word(m_mon[5][11:0]);
      exp_err = 1'b0;
      m_ready = 1'b1;
      m_cap_step = 3;
    end else begin
      m_ready = 1'b0;
      m_cap_step = (m_cap_step == 1) ? 2 : 0;
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      model_step();
    end
  end

  always @(posedge clk) cyc <= cyc + 1;

  // Capture reads and snapshots seen, to show that random traffic met them
  int unsigned seen_served = 0;
  int unsigned seen_refused = 0;
  int unsigned seen_snapshots = 0;

  always @(posedge clk) begin
    if (rst_n && reg_cap_rd_req) seen_served++;
    if (rst_n && reg_pn_snapshot) seen_snapshots++;
    if (rst_n && psel && penable && pready && pslverr && !pwrite && paddr[11:2] == A_CAP_DATA[11:2])
      seen_refused++;
  end

  // ==========================================================================
  // Comparison
  // ==========================================================================
  int passed = 0;
  int failed = 0;
  int case_errors = 0;
  int compare_count = 0;
  string case_name = "reset";

  task automatic mismatch(input string what, input logic [63:0] got, input logic [63:0] want);
    case_errors++;
    if (case_errors < 10) begin
      $display("MISMATCH %s cycle %0d: %s got %h want %h", case_name, cyc, what, got, want);
    end
  endtask

  task automatic compare_outputs();
    logic [31:0] d[NUM_CFG];
    for (int i = 0; i < NUM_CFG; i++) d[i] = m_cfg[i];
    compare_count++;
    if (reg_enable !== m_enable) mismatch("reg_enable", 64'(reg_enable), 64'(m_enable));
    if (reg_soft_rst !== m_soft_rst) mismatch("reg_soft_rst", 64'(reg_soft_rst), 64'(m_soft_rst));
    if (reg_acq_restart !== m_restart)
      mismatch("reg_acq_restart", 64'(reg_acq_restart), 64'(m_restart));
    if ({reg_commit, reg_commit_acq, reg_commit_frame, reg_commit_trellis} !==
        {m_commit, m_commit_acq, m_commit_frame, m_commit_trellis}) begin
      mismatch("commit strobes", 64'({
               reg_commit, reg_commit_acq, reg_commit_frame, reg_commit_trellis}), 64'({
               m_commit, m_commit_acq, m_commit_frame, m_commit_trellis}));
    end
    if (irq !== m_irq) mismatch("irq", 64'(irq), 64'(m_irq));
    if ({reg_cic_factor, reg_hb_mode, reg_farrow_step, reg_index_pair} !==
        {m_cic, m_hb, m_step, m_pair}) begin
      mismatch("active rate and index", {
               reg_cic_factor, reg_hb_mode, reg_farrow_step, reg_index_pair}, {
               m_cic, m_hb, m_step, m_pair});
    end
    if (reg_sync_pattern !== m_pattern)
      mismatch("active sync pattern", reg_sync_pattern, m_pattern);
    if ({reg_bit_map, reg_sync_len, reg_sync_tol, reg_check_count, reg_flywheel, reg_frame_len} !==
        {m_map, m_sync_len, m_tol, m_checks, m_flywheel, m_frame_len}) begin
      mismatch("active frame settings", 64'({
               reg_bit_map, reg_sync_len, reg_sync_tol, reg_check_count, reg_flywheel, reg_frame_len
               }), 64'({m_map, m_sync_len, m_tol, m_checks, m_flywheel, m_frame_len}));
    end
    if ({reg_tb_depth, reg_tent_depth} !== {m_tb, m_tent}) begin
      mismatch("active trellis", 64'({reg_tb_depth, reg_tent_depth}), 64'({m_tb, m_tent}));
    end
    if ({reg_dc_shift, reg_dc_enable, reg_agc_ref, reg_agc_attack, reg_agc_decay,
         reg_agc_enable} !== {d[9][4:0], d[9][8], d[10][15:0], d[10][19:16], d[10][23:20],
                              d[10][24]}) begin
      mismatch("IN_DC or IN_AGC outputs", 64'(d[9]), 64'(d[10]));
    end
    if ({reg_imp_mult, reg_imp_hold, reg_imp_max_run, reg_imp_enable, reg_imp_lockout} !==
        {d[11][7:0], d[11][15:8], d[11][23:16], d[11][24], d[12][15:0]}) begin
      mismatch("IN_IMP or IN_LOCKOUT outputs", 64'(d[11]), 64'(d[12]));
    end
    if ({reg_clip_run, reg_clip_enable} !== {d[33][7:0], d[33][8]}) begin
      mismatch("IN_CLIP outputs", 64'(d[33]), 64'(0));
    end
    if ({reg_pll_kp_acq, reg_pll_ki_acq, reg_pll_kp_trk, reg_pll_ki_trk,
         reg_tim_kp_acq, reg_tim_ki_acq, reg_tim_kp_trk, reg_tim_ki_trk} !==
        {d[14][4:0], d[14][12:8], d[15][4:0], d[15][12:8], d[16][4:0],
         d[16][12:8], d[17][4:0], d[17][12:8]}) begin
      mismatch("loop gain outputs", 64'(d[14]), 64'(d[16]));
    end
    if ({reg_search_dwell, reg_fine_dwell, reg_pll_dwell, reg_verify_win, reg_lost_timeout,
         reg_lost_win} !== {d[18][15:0], d[18][31:16], d[19][15:0], d[19][31:16], d[20][15:0],
                            d[20][31:16]}) begin
      mismatch("dwell outputs", {d[18], d[19]}, 64'(d[20]));
    end
    if ({reg_car_win, reg_tim_win, reg_trl_win, reg_car_on, reg_car_off, reg_tim_on,
         reg_tim_off, reg_trl_on, reg_trl_off} !== {d[21][3:0], d[21][7:4], d[21][11:8],
         d[22][15:0], d[22][31:16], d[23][15:0], d[23][31:16], d[24][15:0], d[24][31:16]}) begin
      mismatch("lock detector outputs", {d[22], d[23]}, 64'(d[24]));
    end
    if ({reg_res_window, reg_res_switch} !== {d[25][15:0], d[25][31:16]}) begin
      mismatch("resolver outputs", 64'(d[25]), 64'(d[26]));
    end
    if ({reg_qm_window, reg_pn_len, reg_pn_invert, reg_pn_enable, reg_pn_acq_count} !==
        {eff_window(), eff_pn_len(), m_mon[1][8], m_mon[1][9], eff_pn_acq()}) begin
      mismatch("QM_CFG or PN_CFG outputs", 64'(m_mon[0]), 64'(m_mon[1]));
    end
    if ({reg_pn_taps, reg_pn_window, reg_pn_threshold} !==
        {m_mon[2][30:0], m_mon[3][15:0], m_mon[3][31:16]}) begin
      mismatch("PN_TAPS or PN_LOSS outputs", 64'(m_mon[2]), 64'(m_mon[3]));
    end
    if ({reg_cap_tap, reg_cap_trig, reg_cap_post, reg_cap_rd_addr} !==
        {m_mon[4][3:0], m_mon[4][10:8], eff_post(), m_mon[5][11:0]}) begin
      mismatch("CAP_CFG or CAP_ADDR outputs", 64'(m_mon[4]), 64'(m_mon[5]));
    end
    if ({reg_qm_cfg_wr, reg_pn_cfg_wr, reg_pn_clear, reg_pn_resync, reg_cap_arm, reg_cap_trigger,
         reg_cap_stop, reg_cap_rd_req} !== {m_qm_cfg_wr, m_pn_cfg_wr, m_pn_clear, m_pn_resync,
                                            m_cap_arm, m_cap_trigger, m_cap_stop, m_rd_req}) begin
      mismatch("pulses", 64'({
               reg_qm_cfg_wr,
               reg_pn_cfg_wr,
               reg_pn_clear,
               reg_pn_resync,
               reg_cap_arm,
               reg_cap_trigger,
               reg_cap_stop,
               reg_cap_rd_req
               }), 64'({
               m_qm_cfg_wr,
               m_pn_cfg_wr,
               m_pn_clear,
               m_pn_resync,
               m_cap_arm,
               m_cap_trigger,
               m_cap_stop,
               m_rd_req
               }));
    end
    if (reg_pn_snapshot !== (psel && !pwrite && !(penable && m_ready) && m_cap_step != 1 &&
                             m_cap_step != 2 && {paddr[11:2], 2'b00} == A_PN_BITS_LO)) begin
      mismatch("reg_pn_snapshot", 64'(reg_pn_snapshot), 64'(!reg_pn_snapshot));
    end
    if (psel && penable && m_ready) begin
      if (pready !== 1'b1) mismatch("pready", 64'(pready), 64'd1);
      if (pslverr !== exp_err) mismatch("pslverr", 64'(pslverr), 64'(exp_err));
      if (!pwrite && prdata !== exp_rdata) mismatch("prdata", 64'(prdata), 64'(exp_rdata));
    end else if (pready !== 1'b0) begin
      mismatch("pready outside a completing access", 64'(pready), 64'd0);
    end
  endtask

  always @(negedge clk) begin
    if (rst_n) compare_outputs();
  end

  // A directed check, counted on its own
  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("FAIL %s: %s (cycle %0d)", case_name, what, cyc);
    end
  endtask

  // Each case also passes only if every cycle matched the model
  task automatic begin_case(input string name);
    case_name   = name;
    case_errors = 0;
    if ($test$plusargs("verbose")) $display("case %s at cycle %0d", name, cyc);
  endtask

  task automatic end_case();
    if (case_errors == 0) begin
      passed++;
    end else begin
      failed++;
      $error("FAIL %s: %0d cycle mismatches against the model", case_name, case_errors);
    end
  endtask

  // ==========================================================================
  // APB requester
  // ==========================================================================
  localparam int MAX_WAITS = 16;

  int unsigned last_access;

  // Inputs change one time unit after the clock edge
  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  task automatic apb(input logic write, input logic [11:0] address, input logic [31:0] data,
                     input logic [3:0] strobe, output logic [31:0] rdata, output logic err,
                     output int waits);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = data;
    pstrb = write ? strobe : 4'h0;
    pprot = 3'(rng_next());
    tick();
    penable = 1'b1;
    waits   = 0;

    // Sample mid-cycle so the response does not race the clock edge
    @(negedge clk);
    while (!pready && waits < MAX_WAITS) begin
      waits++;
      @(negedge clk);
    end
    if (!pready) begin
      failed++;
      $error("FAIL %s: no pready after %0d wait states", case_name, waits);
    end
    last_access = cyc;
    rdata = prdata;
    err = pslverr;
    tick();
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write(input logic [11:0] address, input logic [31:0] data,
                       input logic [3:0] strobe = 4'hF);
    logic [31:0] rdata;
    logic err;
    int waits;
    apb(1'b1, address, data, strobe, rdata, err, waits);
  endtask

  task automatic read(input logic [11:0] address, output logic [31:0] rdata);
    logic err;
    int   waits;
    apb(1'b0, address, 32'd0, 4'h0, rdata, err, waits);
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) tick();
  endtask

  // Drive one input for exactly one clock, starting now
  task automatic pulse_sym_start();
    rsmp_sym_start = 1'b1;
    tick();
    rsmp_sym_start = 1'b0;
  endtask

  task automatic clear_inputs();
    rsmp_sym_start = 1'b0;
    sync_state = 3'd1;
    sync_carrier_lock = 1'b0;
    sync_timing_lock = 1'b0;
    sync_trellis_lock = 1'b0;
    sync_hyp_sel = 1'b0;
    sync_ev_lock = 1'b0;
    sync_ev_lost = 1'b0;
    sync_timing_int = '0;
    fs_state = '0;
    fs_ev_frame_lock = 1'b0;
    fs_ev_frame_loss = 1'b0;
    fs_ev_overflow = 1'b0;
    fs_overflow = 1'b0;
    fs_frames_held = 1'b0;
    fs_ev_drop_byte = 1'b0;
    fs_ev_trunc_frame = 1'b0;
    fs_ev_frame_done = 1'b0;
    fs_ev_sync_err = 1'b0;
    in_agc_gain = '0;
    in_dc_i = '0;
    in_dc_q = '0;
    in_dc_sel = 1'b0;
    in_ev_impulse = 1'b0;
    in_ev_blanked = 1'b0;
    in_blanking = 1'b0;
    nco_freq = '0;
    vit_res_winner = 1'b0;
    vit_res_margin = '0;
    mf_ev_overrun = 1'b0;
    qm_ebn0 = '0;
    qm_ebn0_valid = 1'b0;
    qm_ev_ebn0 = 1'b0;
    qm_pn_sync = 1'b0;
    qm_ev_pn_sync = 1'b0;
    qm_ev_pn_loss = 1'b0;
    qm_pn_bits_live = '0;
    qm_pn_bits_snap = '0;
    qm_pn_errs_snap = '0;
    qm_pn_loss_snap = '0;
    cap_state = CAP_IDLE;
    cap_wrapped = 1'b0;
    cap_oldest = '0;
    cap_trig_addr = '0;
    cap_ev_done = 1'b0;
  endtask

  // Quality monitor and capture events in IRQ bit order
  task automatic drive_mon_events(input logic [3:0] events);
    {qm_ev_ebn0, cap_ev_done, qm_ev_pn_loss, qm_ev_pn_sync} = events;
  endtask

  // Event sources, the IRQ sources in IRQ bit order first
  task automatic drive_events(input logic [11:0] events);
    {fs_ev_sync_err, fs_ev_frame_done, fs_ev_trunc_frame, fs_ev_drop_byte, in_ev_blanked,
     mf_ev_overrun, in_ev_impulse, fs_ev_overflow, fs_ev_frame_loss, fs_ev_frame_lock,
     sync_ev_lost, sync_ev_lock} = events;
  endtask

  function automatic logic [11:0] counter_events(input logic [7:0] counters);
    logic [11:0] events = '0;
    events[5]  = counters[0];
    events[7]  = counters[1];
    events[8]  = counters[2];
    events[9]  = counters[3];
    events[10] = counters[4];
    events[1]  = counters[5];
    events[6]  = counters[6];
    events[11] = counters[7];
    return events;
  endfunction

  task automatic chip_reset();
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    clear_inputs();
    idle(3);
    rst_n = 1'b1;
    tick();
  endtask

  // ==========================================================================
  // Cases
  // ==========================================================================
  task automatic case_reset_values();
    logic [31:0] value;
    logic err;
    int waits;
    begin_case("reset values");
    for (int i = 0; i < NUM_CFG; i++) begin
      read(CFG_ADDR[i], value);
      check(value == CFG_RESET[i], $sformatf("reset value of 0x%03h", CFG_ADDR[i]));
    end
    read(A_ID, value);
    check(value == 32'h5043_4D31, "ID");
    read(A_VERSION, value);
    check(value == 32'h0001_0000, "VERSION");
    read(A_CTRL, value);
    check(value == 32'd0, "CTRL reset");
    read(A_COMMIT_TIMEOUT, value);
    check(value == 32'h0001_0000, "COMMIT_TIMEOUT reset");
    read(A_IRQ_ENABLE, value);
    check(value == 32'd0, "IRQ_ENABLE reset");
    apb(1'b0, A_CNT_CTRL, 32'd0, 4'h0, value, err, waits);
    check(value == 32'd0 && !err, "CNT_CTRL reads zero without error");
    check(
        reg_cic_factor == 7'd1 && reg_farrow_step == 32'h5000_0000 && reg_tb_depth == 7'd64
          && reg_sync_len == 7'd32 && reg_frame_len == 16'd1024,
        "active reset values");
    end_case();
  endtask

  task automatic case_field_access();
    logic [31:0] value;
    begin_case("field access");
    for (int i = 0; i < NUM_CFG; i++) begin
      // a zero frame length (acting as 64) needs a pattern of 24 bits or less
      if (CFG_ADDR[i] == A_FRAME_LEN) write(A_SYNC_CFG, 32'h0000_0010);
      write(CFG_ADDR[i], 32'hFFFF_FFFF);
      read(CFG_ADDR[i], value);
      check(value == CFG_MASK[i], $sformatf("ones read back at 0x%03h", CFG_ADDR[i]));
      write(CFG_ADDR[i], 32'h0000_0000);
      read(CFG_ADDR[i], value);
      check(value == 32'd0, $sformatf("zeros read back at 0x%03h", CFG_ADDR[i]));
      write(CFG_ADDR[i], CFG_RESET[i]);
      if (CFG_ADDR[i] == A_FRAME_LEN) write(A_SYNC_CFG, CFG_RESET[cfg_index(A_SYNC_CFG)]);
    end
    write(A_IRQ_ENABLE, 32'hFFFF_FFFF);
    read(A_IRQ_ENABLE, value);
    check(value == 32'h0000_0FFF, "IRQ_ENABLE bits");
    write(A_IRQ_ENABLE, 32'd0);
    write(A_COMMIT_TIMEOUT, 32'hDEAD_BEEF);
    read(A_COMMIT_TIMEOUT, value);
    check(value == 32'hDEAD_BEEF, "COMMIT_TIMEOUT bits");
    write(A_COMMIT_TIMEOUT, 32'h0001_0000);
    write(A_CTRL, 32'hFFFF_FFF8);
    read(A_CTRL, value);
    check(value == 32'd0, "CTRL undefined bits");
    end_case();
  endtask

  task automatic case_strobes();
    logic [31:0] value;
    begin_case("byte strobes");
    write(A_FARROW_STEP, 32'h1122_3344);
    for (int s = 0; s < 16; s++) begin
      logic [31:0] mask = {{8{s[3]}}, {8{s[2]}}, {8{s[1]}}, {8{s[0]}}};
      logic [31:0] data = rng_next();
      logic [31:0] previous;
      read(A_FARROW_STEP, previous);
      write(A_FARROW_STEP, data, 4'(s));
      read(A_FARROW_STEP, value);
      check(value == ((previous & ~mask) | (data & mask)), $sformatf("pstrb %h on a RW register", s
            ));
    end
    write(A_IRQ_ENABLE, 32'hFF, 4'h0);
    read(A_IRQ_ENABLE, value);
    check(value == 32'd0, "IRQ_ENABLE with no strobe");
    write(A_CTRL, 32'h1, 4'hE);
    @(negedge clk);
    check(reg_enable == 1'b0, "CTRL lane 0 not strobed");
    write(A_COMMIT, 32'h1, 4'hE);
    read(A_COMMIT, value);
    check(value == 32'd0, "COMMIT lane 0 not strobed");
    write(A_FARROW_STEP, 32'h5000_0000);
    end_case();
  endtask

  task automatic case_slave_errors();
    logic [31:0] value;
    logic [31:0] previous;
    logic err;
    int waits;
    logic [11:0] ro[] = '{
        A_ID,
        A_VERSION,
        A_STATUS,
        A_NCO_FREQ,
        A_AGC_GAIN,
        A_TIMING_INT,
        A_RES_MARGIN,
        A_DC_EST,
        12'h144,
        12'h160,
        A_QM_EBN0,
        A_PN_STATUS,
        A_PN_BITS_LO,
        A_PN_BITS_HI,
        A_PN_ERRS_LO,
        A_PN_ERRS_HI,
        A_PN_SYNC_LOSS,
        A_CAP_STATUS,
        A_CAP_TRIG_ADDR
    };
    logic [11:0] unmapped[] = '{
        12'h020,
        12'h03C,
        12'h064,
        12'h07C,
        12'h0E4,
        12'h0FC,
        12'h114,
        12'h13C,
        12'h164,
        12'h1FC,
        12'h208,
        12'h20C,
        12'h238,
        12'h23C,
        12'h258,
        12'h800,
        12'hFFC
    };
    begin_case("pslverr");
    nco_freq = 32'h1357_9BDF;
    foreach (ro[i]) begin
      apb(1'b0, ro[i], 32'd0, 4'h0, previous, err, waits);
      check(!err, $sformatf("read of RO 0x%03h has no error", ro[i]));
      apb(1'b1, ro[i], 32'hFFFF_FFFF, 4'hF, value, err, waits);
      check(err && waits == 0, $sformatf("write to RO 0x%03h errors", ro[i]));
      apb(1'b1, ro[i], 32'hFFFF_FFFF, 4'h0, value, err, waits);
      check(err, $sformatf("write to RO 0x%03h without strobes errors", ro[i]));
      apb(1'b0, ro[i], 32'd0, 4'h0, value, err, waits);
      check(value == previous, $sformatf("write to RO 0x%03h has no effect", ro[i]));
    end
    foreach (unmapped[i]) begin
      apb(1'b0, unmapped[i], 32'd0, 4'h0, value, err, waits);
      check(err && value == 32'd0 && waits == 0, $sformatf("read of 0x%03h errors", unmapped[i]));
      apb(1'b1, unmapped[i], 32'hFFFF_FFFF, 4'hF, value, err, waits);
      check(err, $sformatf("write to 0x%03h errors", unmapped[i]));
    end
    apb(1'b0, A_RATE + 12'd3, 32'd0, 4'h0, value, err, waits);
    check(!err && value == 32'h1, "unaligned address reads its word");
    end_case();
  endtask

  task automatic case_w1c();
    logic [31:0] value;
    begin_case("W1C");
    write(A_IRQ_STATUS, 32'hFF);
    drive_events(12'h07F);
    tick();
    drive_events(12'h000);
    read(A_IRQ_STATUS, value);
    check(value == 32'h7F, "events set IRQ_STATUS");
    write(A_IRQ_STATUS, 32'h05);
    read(A_IRQ_STATUS, value);
    check(value == 32'h7A, "W1C clears the bits written with 1");
    write(A_IRQ_STATUS, 32'hFF, 4'h0);
    read(A_IRQ_STATUS, value);
    check(value == 32'h7A, "W1C without strobes");

    // Event in the cycle of the clear
    fork
      write(A_IRQ_STATUS, 32'h7A);
      begin
        tick();
        sync_ev_lost = 1'b1;
        tick();
        sync_ev_lost = 1'b0;
      end
    join
    read(A_IRQ_STATUS, value);
    check(value == 32'h02, "event wins over its W1C clear");
    write(A_IRQ_STATUS, 32'hFF);
    read(A_IRQ_STATUS, value);
    check(value == 32'h00, "all cleared");
    end_case();
  endtask

  task automatic case_irq();
    logic [31:0] value;
    int unsigned t0;
    begin_case("irq");
    write(A_IRQ_ENABLE, 32'h10);
    fs_ev_frame_lock = 1'b1;
    tick();
    fs_ev_frame_lock = 1'b0;
    idle(3);
    check(irq == 1'b0, "disabled source keeps irq low");
    write(A_IRQ_ENABLE, 32'h14);
    t0 = last_access;
    @(negedge clk);
    check(irq == 1'b0 && cyc == t0 + 1, "irq low in cycle A+1");
    @(negedge clk);
    check(irq == 1'b1, "irq high in cycle A+2 after the enable");
    write(A_IRQ_STATUS, 32'h04);
    @(negedge clk);
    check(irq == 1'b1, "irq still high in cycle A+1 of the clear");
    @(negedge clk);
    check(irq == 1'b0, "irq falls in cycle A+2 of the clear");
    write(A_IRQ_ENABLE, 32'h00);
    end_case();
  endtask

  task automatic case_ctrl();
    logic [31:0] value;
    int unsigned t0;
    begin_case("control");
    write(A_CTRL, 32'h5);
    t0 = last_access;
    @(negedge clk);
    check(reg_enable == 1'b1 && reg_acq_restart == 1'b1 && cyc == t0 + 1,
          "ENABLE set and restart pulse in cycle A+1");
    @(negedge clk);
    check(reg_acq_restart == 1'b0, "restart pulse lasts one clock");
    read(A_CTRL, value);
    check(value == 32'h1, "ACQ_RESTART reads zero");
    write(A_CTRL, 32'h0);
    end_case();
  endtask

  task automatic case_soft_reset();
    logic [31:0] value;
    int unsigned t0;
    begin_case("soft reset");
    write(A_IN_DC, 32'h0000_0105);
    write(A_CTRL, 32'h3);
    t0 = last_access;
    @(negedge clk);
    check(dp_rst_n == 1'b1, "datapath still out of reset in cycle A+1");
    @(negedge clk);
    check(dp_rst_n == 1'b0, "datapath in reset in cycle A+2");
    read(A_STATUS, value);
    check(value[10] == 1'b1, "STATUS.SOFT_RST");
    read(A_IN_DC, value);
    check(value == 32'h0000_0105, "registers persist in soft reset");
    write(A_IN_DC, 32'h0000_0103);
    @(negedge clk);
    check(reg_dc_shift == 5'd3, "direct write during soft reset");
    write(A_CTRL, 32'h1);
    t0 = last_access;
    @(negedge clk);
    @(negedge clk);
    check(dp_rst_n == 1'b0, "setup in cycle A+1 sees the datapath in reset");
    @(negedge clk);
    check(dp_rst_n == 1'b1, "datapath out of reset in cycle A+3");
    write(A_IN_DC, 32'h0000_010C);
    write(A_CTRL, 32'h0);
    end_case();
  endtask

  // Commit takes effect at a symbol boundary
  task automatic case_commit_boundary();
    logic [31:0] value;
    int unsigned t0;
    int unsigned seen;
    begin_case("commit at a symbol boundary");
    sync_state = 3'd5;
    write(A_RATE, 32'h0000_0108);
    write(A_FARROW_STEP, 32'h4800_0000);
    idle(5);
    check(reg_cic_factor == 7'd1 && reg_farrow_step == 32'h5000_0000,
          "shadow write does not reach the datapath");
    write(A_COMMIT, 32'h1);
    t0 = last_access;
    read(A_COMMIT, value);
    check(value == 32'h1, "COMMIT reads 1 while pending");
    read(A_STATUS, value);
    check(value[9] == 1'b1, "STATUS.COMMIT_PEND");
    idle(20);
    check(reg_cic_factor == 7'd1, "no commit before the boundary");
    pulse_sym_start();
    seen = cyc;
    @(negedge clk);
    check(reg_commit && reg_commit_acq && !reg_commit_frame && !reg_commit_trellis,
          "commit and acquisition strobes in cycle L+1");
    check(reg_cic_factor == 7'd8 && reg_hb_mode == 2'd1 && reg_farrow_step == 32'h4800_0000,
          "active copies loaded at the boundary");
    @(negedge clk);
    check(!reg_commit, "commit strobe lasts one clock");
    read(A_COMMIT, value);
    check(value == 32'h0, "COMMIT reads 0 after the commit");
    read(A_IRQ_STATUS, value);
    check(value[IRQ_COMMIT_DONE], "COMMIT_DONE set");
    write(A_IRQ_STATUS, 32'h80);

    // Boundary in the access cycle of the COMMIT write does not count
    write(A_SYNC_PAT_HI, 32'h0000_00AB);
    fork
      write(A_COMMIT, 32'h1);
      begin
        tick();
        pulse_sym_start();
      end
    join
    @(negedge clk);
    check(!reg_commit && reg_sync_pattern[39:32] == 8'h00, "boundary in cycle A ignored");
    idle(3);
    pulse_sym_start();
    @(negedge clk);
    check(reg_commit && reg_commit_frame && !reg_commit_acq && reg_sync_pattern[39:32] == 8'hAB,
          "frame strobe on a pattern change");

    // No change gives the commit strobe alone
    write(A_COMMIT, 32'h1);
    idle(2);
    pulse_sym_start();
    @(negedge clk);
    check(reg_commit && !reg_commit_acq && !reg_commit_frame && !reg_commit_trellis,
          "commit strobe alone when nothing changed");
    end_case();
  endtask

  task automatic case_commit_clamp();
    begin_case("commit clamping");
    sync_state = 3'd0;
    write(A_RATE, 32'h0000_0300);
    write(A_INDEX, 32'h3);
    write(A_SYNC_CFG, 32'h0000_0005);
    write(A_FRAME_LEN, 32'h0000_0027);
    write(A_TRELLIS, 32'h0000_0714);
    write(A_COMMIT, 32'h1);
    idle(2);
    check(reg_cic_factor == 7'd1 && reg_hb_mode == 2'd0 && reg_index_pair == 2'd0,
          "CIC 0 acts as 1, reserved modes act as 0");
    check(reg_sync_len == 7'd16 && reg_frame_len == 16'd64, "sync and frame length minimums");
    check(reg_tb_depth == 7'd32 && reg_tent_depth == 3'd4, "trellis clamps");
    write(A_RATE, 32'h0000_007F);
    write(A_FRAME_LEN, 32'h0000_FFFF);
    write(A_SYNC_CFG, 32'h0000_007F);
    write(A_TRELLIS, 32'h0000_007F);
    write(A_COMMIT, 32'h1);
    idle(2);
    check(
        reg_cic_factor == 7'd64 && reg_sync_len == 7'd64 && reg_frame_len == 16'hFFF8 &&
          reg_tb_depth == 7'd96 && reg_tent_depth == 3'd1,
        "maximums and low frame bits");
    write(A_TRELLIS, 32'h0000_0060);
    write(A_COMMIT, 32'h1);
    idle(2);
    write(A_TRELLIS, 32'h0000_0061);
    write(A_COMMIT, 32'h1);
    idle(1);
    @(negedge clk);
    check(!reg_commit_trellis, "clamped value equal to the active one is no change");
    for (int i = 0; i < NUM_SHADOW; i++) write(CFG_ADDR[i], CFG_RESET[i]);
    write(A_COMMIT, 32'h1);
    idle(3);
    end_case();
  endtask

  // Frames of at least L + 40 bits, in every order of writes
  task automatic case_frame_rule();
    logic [31:0] value;
    logic err;
    int waits;
    begin_case("frame length rule");
    sync_state = 3'd0;

    // L = 32 by default, so 71 (acting as 64) is refused and 72 is taken
    apb(1'b1, A_FRAME_LEN, 32'h0000_0047, 4'hF, value, err, waits);
    check(err && waits == 0, "FRAME_LEN under L + 40 refused");
    read(A_FRAME_LEN, value);
    check(value == 32'h0000_0400, "refused FRAME_LEN write leaves the shadow");
    apb(1'b1, A_FRAME_LEN, 32'h0000_0048, 4'hF, value, err, waits);
    check(!err, "FRAME_LEN of L + 40 taken");

    // A longer pattern is refused whole, other fields included
    apb(1'b1, A_SYNC_CFG, 32'h0105_0321, 4'hF, value, err, waits);
    check(err, "SYNC_CFG over FRAME_LEN - 40 refused");
    read(A_SYNC_CFG, value);
    check(value == 32'h0302_0220, "refused SYNC_CFG write leaves every field");
    apb(1'b1, A_SYNC_CFG, 32'h0000_0300, 4'b0010, value, err, waits);
    check(!err, "tolerance written alone is taken");
    read(A_SYNC_CFG, value);
    check(value == 32'h0302_0320, "tolerance written alone");

    // Byte strobes: the merged value is judged
    apb(1'b1, A_FRAME_LEN, 32'h0000_0000, 4'b0001, value, err, waits);
    check(err, "low byte cleared under L + 40 refused");
    apb(1'b1, A_FRAME_LEN, 32'h0000_0500, 4'b0010, value, err, waits);
    check(!err, "high byte written, low byte kept, taken");
    read(A_FRAME_LEN, value);
    check(value == 32'h0000_0548, "merged FRAME_LEN");
    apb(1'b1, A_FRAME_LEN, 32'h0000_0048, 4'hF, value, err, waits);
    check(!err, "back to 72 bits");

    // Shorter frame: pattern first is taken, frame first is refused
    apb(1'b1, A_FRAME_LEN, 32'h0000_0040, 4'hF, value, err, waits);
    check(err, "64-bit frame ahead of a 16-bit pattern refused");
    apb(1'b1, A_SYNC_CFG, 32'h0302_0010, 4'hF, value, err, waits);
    check(!err, "16-bit pattern taken");
    apb(1'b1, A_FRAME_LEN, 32'h0000_0000, 4'hF, value, err, waits);
    check(!err, "zero, acting as 64, taken with a 16-bit pattern");
    apb(1'b1, A_SYNC_CFG, 32'h0302_0005, 4'hF, value, err, waits);
    check(!err, "length under 16 acts as 16 and is taken");
    apb(1'b1, A_SYNC_CFG, 32'h0302_0019, 4'hF, value, err, waits);
    check(err, "25-bit pattern in a 64-bit frame refused");
    apb(1'b1, A_SYNC_CFG, 32'h0302_0018, 4'hF, value, err, waits);
    check(!err, "24-bit pattern in a 64-bit frame taken");

    // Longer pattern: frame first is taken, pattern first is refused
    apb(1'b1, A_SYNC_CFG, 32'h0302_0040, 4'hF, value, err, waits);
    check(err, "64-bit pattern ahead of a 104-bit frame refused");
    apb(1'b1, A_FRAME_LEN, 32'h0000_0068, 4'hF, value, err, waits);
    check(!err, "104-bit frame taken");
    apb(1'b1, A_SYNC_CFG, 32'h0302_007F, 4'hF, value, err, waits);
    check(!err, "length above 64 acts as 64 and is taken");
    apb(1'b1, A_FRAME_LEN, 32'h0000_0067, 4'hF, value, err, waits);
    check(err, "103 acting as 96 refused with a 64-bit pattern");

    // The commit loads the pair
    write(A_COMMIT, 32'h1);
    idle(3);
    check(reg_sync_len == 7'd64 && reg_frame_len == 16'd104, "commit loads 64 and 104");

    // Back to the defaults, frame first
    write(A_FRAME_LEN, 32'h0000_0400);
    write(A_SYNC_CFG, 32'h0302_0220);
    write(A_COMMIT, 32'h1);
    idle(3);
    check(reg_sync_len == 7'd32 && reg_frame_len == 16'd1024, "defaults restored");
    sync_state = 3'd5;
    end_case();
  endtask

  task automatic case_commit_immediate();
    int unsigned t0;
    begin_case("commit in IDLE and in soft reset");
    sync_state = 3'd0;
    write(A_INDEX, 32'h2);
    write(A_COMMIT, 32'h1);
    t0 = last_access;
    @(negedge clk);
    check(!reg_commit && cyc == t0 + 1, "nothing in cycle A+1");
    @(negedge clk);
    check(reg_commit && reg_commit_acq && reg_index_pair == 2'd2, "IDLE commit in cycle A+2");

    sync_state = 3'd5;
    write(A_CTRL, 32'h2);
    write(A_INDEX, 32'h1);
    write(A_COMMIT, 32'h1);
    idle(1);
    @(negedge clk);
    check(reg_commit && reg_index_pair == 2'd1, "soft reset commit in cycle A+2");
    write(A_INDEX, 32'h0);
    write(A_COMMIT, 32'h1);
    idle(2);
    write(A_CTRL, 32'h0);
    idle(4);

    // A commit pending when SOFT_RST is set
    write(A_INDEX, 32'h2);
    write(A_COMMIT, 32'h1);
    idle(5);
    check(reg_index_pair == 2'd0, "pending in TRACK");
    write(A_CTRL, 32'h2);
    t0 = last_access;
    @(negedge clk);
    @(negedge clk);
    check(dp_rst_n == 1'b0 && !reg_commit, "datapath enters reset in cycle A+2");
    @(negedge clk);
    check(reg_commit && reg_index_pair == 2'd2, "pending commit done the cycle after");
    write(A_CTRL, 32'h0);
    write(A_INDEX, 32'h0);
    write(A_COMMIT, 32'h1);
    idle(4);
    pulse_sym_start();
    idle(2);
    end_case();
  endtask

  task automatic case_commit_timeout();
    int unsigned t0;
    int unsigned fired;
    logic [31:0] limits[] = '{32'd0, 32'd1, 32'd2, 32'd7, 32'd40};
    begin_case("commit timeout");
    sync_state = 3'd5;
    foreach (limits[k]) begin
      write(A_COMMIT_TIMEOUT, limits[k]);
      write(A_FARROW_STEP, 32'h5000_0000 + k + 1);
      write(A_COMMIT, 32'h1);
      t0 = last_access;
      fired = 0;
      while (fired == 0) begin
        @(negedge clk);
        if (reg_commit) fired = cyc;
        if (cyc > t0 + 100) fired = 1;
      end
      check(fired == t0 + ((limits[k] == 0) ? 1 : limits[k]) + 1, $sformatf(
            "timeout %0d takes effect in cycle A+N+1", limits[k]));
    end

    // The timeout is taken when the commit is armed
    write(A_COMMIT_TIMEOUT, 32'd30);
    write(A_FARROW_STEP, 32'h5000_0000);
    write(A_COMMIT, 32'h1);
    t0 = last_access;
    write(A_COMMIT_TIMEOUT, 32'd3);
    write(A_COMMIT, 32'h1);
    fired = 0;
    while (fired == 0) begin
      @(negedge clk);
      if (reg_commit) fired = cyc;
    end
    check(fired == t0 + 31, "timeout change and second COMMIT do not restart the count");
    write(A_COMMIT_TIMEOUT, 32'h0001_0000);
    end_case();
  endtask

  task automatic case_commit_collisions();
    logic [31:0] value;
    begin_case("commit collisions");
    sync_state = 3'd5;

    // Shadow write completed before L is loaded, one in L is not
    write(A_BIT_MAP, 32'h1B);
    write(A_COMMIT, 32'h1);
    write(A_FRAME_LEN, 32'h0000_0800);
    fork
      write(A_TRELLIS, 32'h0000_0360);
      begin
        tick();
        pulse_sym_start();
      end
    join
    @(negedge clk);
    check(reg_bit_map == 8'h1B && reg_frame_len == 16'h0800, "writes before L are loaded");
    check(reg_tb_depth == 7'd64 && !reg_commit_trellis, "write in cycle L stays in the shadow");
    read(A_TRELLIS, value);
    check(value == 32'h0000_0360, "shadow holds the write of cycle L");
    write(A_COMMIT, 32'h1);
    idle(2);
    pulse_sym_start();
    @(negedge clk);
    check(reg_commit_trellis && reg_tb_depth == 7'd96 && reg_tent_depth == 3'd3,
          "next commit loads it");

    // Two commits in a row, and a COMMIT write in cycle L
    write(A_BIT_MAP, 32'hE4);
    write(A_COMMIT, 32'h1);
    write(A_COMMIT, 32'h1);
    fork
      write(A_COMMIT, 32'h1);
      begin
        tick();
        pulse_sym_start();
      end
    join
    idle(2);
    pulse_sym_start();
    @(negedge clk);
    check(!reg_commit, "second and third COMMIT absorbed, one load");
    read(A_COMMIT, value);
    check(value == 32'h0, "nothing pending");
    write(A_FRAME_LEN, 32'h0000_0400);
    write(A_TRELLIS, 32'h0000_0240);
    write(A_COMMIT, 32'h1);
    pulse_sym_start();
    idle(2);
    end_case();
  endtask

  task automatic case_counters();
    logic [31:0] value;
    begin_case("counters");
    write(A_CNT_CTRL, 32'h2);
    write(A_CNT_CTRL, 32'h1);
    for (int n = 0; n < 5; n++) begin
      drive_events(counter_events(8'hFF));
      tick();
    end
    drive_events(12'h000);
    read(12'h144, value);
    check(value == 32'd0, "counters read snapshots, not live values");
    write(A_CNT_CTRL, 32'h1);
    for (int i = 0; i < NUM_CNT; i++) begin
      read(A_CNT_FIRST + 12'(4 * i), value);
      check(value == 32'd5, $sformatf("counter %0d after five events", i));
    end

    // Event in the cycle of the snapshot and clear
    fork
      write(A_CNT_CTRL, 32'h3);
      begin
        tick();
        drive_events(counter_events(8'hFF));
        tick();
        drive_events(12'h000);
      end
    join
    read(12'h148, value);
    check(value == 32'd5, "snapshot excludes the event of its cycle");
    write(A_CNT_CTRL, 32'h1);
    read(12'h148, value);
    check(value == 32'd1, "clear keeps the event of its cycle");

    // Snapshot alone during events
    fork
      write(A_CNT_CTRL, 32'h1);
      begin
        tick();
        drive_events(counter_events(8'h02));
        tick();
        drive_events(12'h000);
      end
    join
    read(12'h148, value);
    check(value == 32'd1, "snapshot previous the event");
    write(A_CNT_CTRL, 32'h1);
    read(12'h148, value);
    check(value == 32'd2, "event counted after the snapshot");

    // Saturation, from a preloaded live count
    force dut.u_cnt.g_cnt[1].live_q = 32'hFFFF_FFFE;
    @(negedge clk);
    release dut.u_cnt.g_cnt[1].live_q;
    m_live[1] = 32'hFFFF_FFFE;
    for (int n = 0; n < 3; n++) begin
      drive_events(counter_events(8'h02));
      tick();
    end
    drive_events(12'h000);
    write(A_CNT_CTRL, 32'h1);
    read(12'h148, value);
    check(value == 32'hFFFF_FFFF, "counter saturates at all ones");
    write(A_CNT_CTRL, 32'h2);
    write(A_CNT_CTRL, 32'h1);
    read(12'h148, value);
    check(value == 32'd0, "CLEAR zeroes the live count");

    // Soft reset keeps the counts
    drive_events(counter_events(8'h01));
    tick();
    drive_events(12'h000);
    write(A_CTRL, 32'h2);
    idle(4);
    write(A_CTRL, 32'h0);
    write(A_CNT_CTRL, 32'h1);
    read(12'h144, value);
    check(value == 32'd1, "counters persist through the soft reset");
    end_case();
  endtask

  task automatic case_measurements();
    logic [31:0] value;
    begin_case("measurements and status");
    nco_freq = 32'h8765_4321;
    in_agc_gain = 16'hBEEF;
    sync_timing_int = 32'hF00D_CAFE;
    vit_res_winner = 1'b1;
    vit_res_margin = 24'hABCDEF;
    in_dc_i = 16'h1234;
    in_dc_q = 16'h5678;
    sync_state = 3'd6;
    sync_carrier_lock = 1'b1;
    sync_timing_lock = 1'b1;
    sync_trellis_lock = 1'b1;
    fs_state = 2'd3;
    sync_hyp_sel = 1'b1;
    fs_overflow = 1'b1;
    in_blanking = 1'b1;
    in_dc_sel = 1'b1;
    read(A_NCO_FREQ, value);
    check(value == 32'h8765_4321, "NCO_FREQ");
    read(A_AGC_GAIN, value);
    check(value == 32'h0000_BEEF, "AGC_GAIN");
    read(A_TIMING_INT, value);
    check(value == 32'hF00D_CAFE, "TIMING_INT");
    read(A_RES_MARGIN, value);
    check(value == 32'h80AB_CDEF, "RES_MARGIN");
    read(A_DC_EST, value);
    check(value == 32'h5678_1234, "DC_EST");
    read(A_STATUS, value);
    check(value == 32'h0002_19FE, "STATUS fields");
    clear_inputs();
    sync_state = 3'd5;
    end_case();
  endtask

  // Reset under traffic, and an access right after each reset
  task automatic case_resets();
    logic [31:0] value;
    logic err;
    int waits;
    begin_case("resets");
    write(A_IN_AGC, 32'h0000_1111);
    write(A_IRQ_ENABLE, 32'hFF);
    drive_events(12'hFFF);
    tick();
    fork
      begin
        idle(1);
        #3 rst_n = 1'b0;
      end
      write(A_RATE, 32'h0000_0005);
    join_any
    disable fork;
    clear_inputs();
    psel = 1'b0;
    penable = 1'b0;
    idle(2);
    check(irq == 1'b0 && pready == 1'b0, "outputs low in reset");
    tick();
    #2 rst_n = 1'b1;
    apb(1'b0, A_IN_AGC, 32'd0, 4'h0, value, err, waits);
    check(value == 32'h0166_2000 && waits == 0 && !err, "first access after reset, no wait");

    // Setup phase in the last reset cycle gets one wait state
    rst_n = 1'b0;
    idle(2);
    psel = 1'b1;
    pwrite = 1'b0;
    paddr = A_ID;
    penable = 1'b0;
    tick();
    #2 rst_n = 1'b1;
    penable = 1'b1;
    waits   = 0;
    @(negedge clk);
    while (!pready && waits < MAX_WAITS) begin
      waits++;
      @(negedge clk);
    end
    value = prdata;
    tick();
    psel = 1'b0;
    penable = 1'b0;
    check(waits == 1 && value == 32'h5043_4D31, "setup during reset, one wait state");

    // CAP_DATA first after the chip reset finds the datapath out of reset
    rst_n = 1'b0;
    idle(2);
    tick();
    #2 rst_n = 1'b1;
    apb(1'b0, A_CAP_DATA, 32'd0, 4'h0, value, err, waits);
    check(!err && waits == 2 && value == cap_word(12'd0), "CAP_DATA served in the first cycle after reset");

    // Access right after the soft reset ends
    sync_state = 3'd5;
    write(A_CTRL, 32'h2);
    idle(3);
    write(A_CTRL, 32'h0);
    apb(1'b0, A_STATUS, 32'd0, 4'h0, value, err, waits);
    check(value[10] == 1'b1 && waits == 0, "datapath still in reset in cycle A+2");
    apb(1'b0, A_STATUS, 32'd0, 4'h0, value, err, waits);
    check(value[10] == 1'b0, "setup in cycle A+3 sees it out of reset");
    end_case();
  endtask

  // CAP_DATA read whose setup phase is in the chip reset, with the datapath
  // released at the same edge as the chip, as both synchronizers of the top
  // do. The read must complete in the first clock after the release and,
  // finding the datapath in reset in its setup phase, be refused.
  task automatic case_cap_setup_in_reset();
    int waits;
    logic err;
    logic [31:0] value;
    begin_case("CAP_DATA set up in the chip reset");
    cap_state = CAP_IDLE;
    rst_n = 1'b0;
    idle(2);
    psel = 1'b1;
    pwrite = 1'b0;
    paddr = A_CAP_DATA;
    penable = 1'b0;
    tick();
    #2 rst_n = 1'b1;
    penable = 1'b1;
    waits = 0;
    @(negedge clk);
    while (!pready && waits < MAX_WAITS) begin
      waits++;
      @(negedge clk);
    end
    err = pslverr;
    value = prdata;
    tick();
    psel = 1'b0;
    penable = 1'b0;
    check(waits == 1, $sformatf("%0d wait states out of reset, one expected", waits));
    check(err && value == 32'd0, "refused, because the datapath was in reset in the setup phase");
    read(A_CAP_ADDR, value);
    check(value == 32'd0, $sformatf("CAP_ADDR 0x%08x after the refused read, 0 expected", value));
    end_case();
  endtask

  // ==========================================================================
  // Quality monitor and capture registers
  // ==========================================================================
  task automatic case_mon_access();
    logic [31:0] value;
    logic err;
    int waits;
    logic [11:0] write_only[] = '{A_PN_CTRL, A_CAP_CTRL};
    begin_case("quality monitor and capture access");
    for (int i = 0; i < NUM_MON; i++) begin
      read(MON_ADDR[i], value);
      check(value == MON_RESET[i], $sformatf("reset value of 0x%03h", MON_ADDR[i]));
      write(MON_ADDR[i], 32'hFFFF_FFFF);
      read(MON_ADDR[i], value);
      check(value == MON_MASK[i], $sformatf("ones read back at 0x%03h", MON_ADDR[i]));
      write(MON_ADDR[i], 32'h0000_0000);
      read(MON_ADDR[i], value);
      check(value == 32'd0, $sformatf("zeros read back at 0x%03h", MON_ADDR[i]));
      write(MON_ADDR[i], 32'hA5C3_5A3C, 4'b0101);
      read(MON_ADDR[i], value);
      check(value == (32'h00C3_003C & MON_MASK[i]), $sformatf("pstrb 0101 at 0x%03h", MON_ADDR[i]));
      write(MON_ADDR[i], MON_RESET[i]);
    end
    check(
        reg_qm_window == 5'd12 && reg_pn_len == 5'd15 && reg_pn_acq_count == 8'd32 &&
          !reg_pn_enable && !reg_pn_invert && reg_pn_taps == 31'h6000,
        "quality monitor outputs at their reset values");
    check(
        reg_pn_window == 16'h0400 && reg_pn_threshold == 16'h0040 && reg_cap_post == 13'd2048
            && reg_cap_tap == 4'd0 && reg_cap_trig == 3'd0 && reg_cap_rd_addr == 12'd0,
        "PN_LOSS, CAP_CFG and CAP_ADDR outputs at their reset values");
    foreach (write_only[i]) begin
      apb(1'b0, write_only[i], 32'd0, 4'h0, value, err, waits);
      check(value == 32'd0 && !err && waits == 0, $sformatf(
            "WO 0x%03h reads zero without error", write_only[i]));
    end
    apb(1'b1, A_CAP_DATA, 32'hFFFF_FFFF, 4'hF, value, err, waits);
    check(err && waits == 0, "write to CAP_DATA errors at once");
    read(A_CAP_ADDR, value);
    check(value == 32'd0, "write to CAP_DATA leaves CAP_ADDR");
    end_case();
  endtask

  task automatic case_mon_clamps();
    logic [ 4:0] windows[] = '{5'd0, 5'd7, 5'd8, 5'd12, 5'd16, 5'd17, 5'd31};
    logic [ 4:0] lengths[] = '{5'd0, 5'd1, 5'd2, 5'd23, 5'd31};
    logic [ 7:0] counts [] = '{8'd0, 8'd1, 8'd2, 8'd255};
    logic [12:0] posts  [] = '{13'd0, 13'd1, 13'd4095, 13'd4096, 13'd4097, 13'd8191};
    logic [31:0] value;
    begin_case("quality monitor and capture clamps");
    foreach (windows[i]) begin
      write(A_QM_CFG, {27'd0, windows[i]});
      @(negedge clk);
      check(reg_qm_window == ((windows[i] < 8) ? 5'd8 : (windows[i] > 16) ? 5'd16 : windows[i]),
            $sformatf("QM_CFG %0d", windows[i]));
      read(A_QM_CFG, value);
      check(value == {27'd0, windows[i]}, "QM_CFG reads as written");
    end
    foreach (lengths[i]) begin
      write(A_PN_CFG, {8'd0, counts[i%4], 6'd0, 2'b11, 3'd0, lengths[i]});
      @(negedge clk);
      check(reg_pn_len == ((lengths[i] < 2) ? 5'd2 : lengths[i]), $sformatf(
            "PN length %0d", lengths[i]));
      check(reg_pn_acq_count == ((counts[i%4] == 0) ? 8'd1 : counts[i%4]), $sformatf(
            "PN sync count %0d", counts[i%4]));
      check(reg_pn_invert && reg_pn_enable, "PN invert and enable");
    end
    foreach (posts[i]) begin
      write(A_CAP_CFG, {3'd0, posts[i], 5'd0, 3'd5, 4'd0, 4'd9});
      @(negedge clk);
      check(reg_cap_post == ((posts[i] > 4096) ? 13'd4096 : posts[i]), $sformatf(
            "post-trigger count %0d", posts[i]));
      check(reg_cap_trig == 3'd5 && reg_cap_tap == 4'd9, "capture tap and trigger");
      read(A_CAP_CFG, value);
      check(value[28:16] == posts[i], "CAP_CFG reads as written");
    end
    for (int i = 0; i < NUM_MON; i++) write(MON_ADDR[i], MON_RESET[i]);
    end_case();
  endtask

  // Each pulse lasts exactly cycle A+1, with the new value in place
  task automatic case_mon_pulses();
    logic [11:0] addresses[] = '{A_QM_CFG, A_PN_CFG, A_PN_TAPS, A_PN_LOSS};
    int unsigned t0;
    begin_case("quality monitor and capture pulses");
    foreach (addresses[i]) begin
      write(addresses[i], (i == 0) ? 32'h0000_0009 : 32'h0000_0101, 4'h3);
      t0 = last_access;
      @(negedge clk);
      check(cyc == t0 + 1 && (reg_qm_cfg_wr == (i == 0)) && (reg_pn_cfg_wr == (i != 0)), $sformatf(
            "write pulse of 0x%03h in cycle A+1", addresses[i]));
      if (i == 0) check(reg_qm_window == 5'd9, "QM window with its pulse");
      if (i == 1) check(reg_pn_len == 5'd2 && reg_pn_invert, "PN_CFG with its pulse");
      if (i == 2) check(reg_pn_taps == 31'h101, "PN_TAPS with its pulse");
      if (i == 3) check(reg_pn_window == 16'h0101, "PN_LOSS with its pulse");
      @(negedge clk);
      check(!reg_qm_cfg_wr && !reg_pn_cfg_wr, "write pulse lasts one clock");
      write(addresses[i], 32'hFFFF_FFFF, 4'h0);
      @(negedge clk);
      check(!reg_qm_cfg_wr && !reg_pn_cfg_wr, "no pulse with every strobe low");
    end

    write(A_PN_CTRL, 32'h3);
    @(negedge clk);
    check(reg_pn_clear && reg_pn_resync, "CLEAR and RESYNC together in cycle A+1");
    @(negedge clk);
    check(!reg_pn_clear && !reg_pn_resync, "PN_CTRL pulses last one clock");
    write(A_PN_CTRL, 32'h2);
    @(negedge clk);
    check(!reg_pn_clear && reg_pn_resync, "RESYNC alone");
    write(A_PN_CTRL, 32'h3, 4'hE);
    @(negedge clk);
    check(!reg_pn_clear && !reg_pn_resync, "PN_CTRL lane 0 not strobed");

    for (int b = 0; b < 8; b++) begin
      write(A_CAP_CTRL, 32'(b));
      @(negedge clk);
      check({reg_cap_stop, reg_cap_trigger, reg_cap_arm} == 3'(b), $sformatf(
            "CAP_CTRL %0d pulses", b));
      @(negedge clk);
      check({reg_cap_stop, reg_cap_trigger, reg_cap_arm} == 3'd0, "CAP_CTRL pulses last one clock");
    end
    write(A_CAP_CTRL, 32'h7, 4'hE);
    @(negedge clk);
    check({reg_cap_stop, reg_cap_trigger, reg_cap_arm} == 3'd0, "CAP_CTRL lane 0 not strobed");
    for (int i = 0; i < NUM_MON; i++) write(MON_ADDR[i], MON_RESET[i]);
    end_case();
  endtask

  // PN_BITS_LO returns the live word of its setup cycle and takes the
  // snapshot there, the other counter words read the snapshot inputs
  task automatic case_pn_counters();
    logic [31:0] value;
    int unsigned setup_cycle;
    int unsigned pulse_cycle;
    int pulses;
    begin_case("PN counters and snapshot");
    qm_pn_bits_snap = 48'h1234_5678_9ABC;
    qm_pn_errs_snap = 48'hFEDC_BA98_7654;
    qm_pn_loss_snap = 32'h0BAD_F00D;
    pulses = 0;
    fork
      read(A_PN_BITS_LO, value);
      begin
        // Live count moves every clock, the snapshot strobe is watched
        for (int n = 0; n < 4; n++) begin
          qm_pn_bits_live = 32'h1000_0000 + cyc;
          @(negedge clk);
          if (reg_pn_snapshot) begin
            pulses++;
            pulse_cycle = cyc;
            setup_cycle = qm_pn_bits_live;
          end
          @(posedge clk);
          #1;
        end
      end
    join
    check(pulses == 1, "one snapshot strobe per PN_BITS_LO read");
    check(value == setup_cycle, "PN_BITS_LO returns the live word of its setup cycle");
    check(pulse_cycle + 1 == last_access, "snapshot strobe in the setup cycle");
    read(A_PN_BITS_HI, value);
    check(value == 32'h0000_1234, "PN_BITS_HI from the snapshot");
    read(A_PN_ERRS_LO, value);
    check(value == 32'hBA98_7654, "PN_ERRS_LO from the snapshot");
    read(A_PN_ERRS_HI, value);
    check(value == 32'h0000_FEDC, "PN_ERRS_HI from the snapshot");
    read(A_PN_SYNC_LOSS, value);
    check(value == 32'h0BAD_F00D, "PN_SYNC_LOSS from the snapshot");

    // A write to PN_BITS_LO is refused and takes no snapshot
    write(A_PN_BITS_LO, 32'h0);
    check(!reg_pn_snapshot, "no snapshot on a refused write");

    // Read in cycle A+1 of CLEAR sees the counts from before it
    qm_pn_bits_live = 32'h0000_0077;
    write(A_PN_CTRL, 32'h1);
    setup_cycle = last_access;
    read(A_PN_BITS_LO, value);
    check(value == 32'h0000_0077 && last_access == setup_cycle + 2, "setup in the CLEAR cycle");
    clear_inputs();
    end_case();
  endtask

  task automatic case_mon_status();
    logic [31:0] value;
    begin_case("quality monitor and capture status");
    qm_ebn0 = 16'hF380;
    qm_ebn0_valid = 1'b1;
    qm_pn_sync = 1'b1;
    cap_state = CAP_TRIGGERED;
    cap_wrapped = 1'b1;
    cap_oldest = 12'hABC;
    cap_trig_addr = 12'h123;
    read(A_QM_EBN0, value);
    check(value == 32'h8000_F380, "QM_EBN0 value and VALID");
    read(A_PN_STATUS, value);
    check(value == 32'h1, "PN_STATUS.SYNC");
    read(A_CAP_STATUS, value);
    check(value == 32'h0ABC_0012, "CAP_STATUS fields");
    read(A_CAP_TRIG_ADDR, value);
    check(value == 32'h0000_0123, "CAP_TRIG_ADDR");
    read(A_STATUS, value);
    check(value[16:13] == 4'b1101, "STATUS.PN_SYNC, CAP_STATE and EBN0_VALID");
    cap_state = CAP_DONE;
    qm_pn_sync = 1'b0;
    qm_ebn0_valid = 1'b0;
    read(A_STATUS, value);
    check(value[16:13] == 4'b0110, "STATUS follows its inputs");
    fs_frames_held = 1'b1;
    read(A_STATUS, value);
    check(value[19] && value[18:17] == 2'b00 && value[31:20] == '0, "STATUS.FRM_HELD alone");
    fs_frames_held = 1'b0;
    read(A_STATUS, value);
    check(!value[19], "STATUS.FRM_HELD follows its input");
    clear_inputs();
    sync_state = 3'd5;
    end_case();
  endtask

  task automatic case_mon_irq();
    logic [31:0] value;
    int unsigned t0;
    begin_case("quality monitor and capture interrupts");
    write(A_IRQ_STATUS, 32'hFFF);
    for (int b = 0; b < 4; b++) begin
      drive_mon_events(4'(1 << b));
      tick();
      drive_mon_events(4'h0);
      read(A_IRQ_STATUS, value);
      check(value == (32'h100 << b), $sformatf("event sets IRQ_STATUS bit %0d", 8 + b));
      write(A_IRQ_ENABLE, 32'h100 << b);
      t0 = last_access;
      @(negedge clk);
      check(!irq, "irq low in cycle A+1 of the enable");
      @(negedge clk);
      check(irq, $sformatf("irq from bit %0d in cycle A+2", 8 + b));
      write(A_IRQ_STATUS, 32'h100 << b);
      idle(1);
      check(!irq, "irq falls after the W1C");
      write(A_IRQ_ENABLE, 32'h0);
    end

    // Event in the cycle of its clear
    drive_mon_events(4'hF);
    tick();
    drive_mon_events(4'h0);
    fork
      write(A_IRQ_STATUS, 32'hF00);
      begin
        tick();
        cap_ev_done = 1'b1;
        tick();
        cap_ev_done = 1'b0;
      end
    join
    read(A_IRQ_STATUS, value);
    check(value == 32'h400, "CAP_DONE event wins over its W1C clear");
    write(A_IRQ_STATUS, 32'hFFF);
    end_case();
  endtask

  // CAP_DATA: two wait states in IDLE or DONE, refused otherwise
  task automatic case_cap_read();
    logic [31:0] value;
    logic err;
    int waits;
    int unsigned t0;
    logic [1:0] refusing[] = '{CAP_ARMED, CAP_TRIGGERED};
    begin_case("capture memory reads");
    cap_state = CAP_IDLE;
    write(A_CAP_ADDR, 32'h0000_0FFE);
    for (int n = 0; n < 3; n++) begin
      logic [11:0] address = 12'(12'hFFE + n);
      fork
        apb(1'b0, A_CAP_DATA, 32'd0, 4'h0, value, err, waits);
        begin
          // First access cycle: request with the address
          tick();
          @(negedge clk);
          check(reg_cap_rd_req && reg_cap_rd_addr == address && !pready,
                "request in the first access cycle");
          @(negedge clk);
          check(!reg_cap_rd_req && !pready, "second access cycle waits");
        end
      join
      check(!err && waits == 2 && value == cap_word(address), $sformatf(
            "word 0x%03h with two wait states", address));
      cap_state = CAP_DONE;
    end
    read(A_CAP_ADDR, value);
    check(value == 32'h0000_0001, "CAP_ADDR moves on modulo 4,096");

    // Read right after a CAP_ADDR write uses the new address
    write(A_CAP_ADDR, 32'h0000_0ABC, 4'h1);
    read(A_CAP_ADDR, value);
    check(value == 32'h0000_00BC, "CAP_ADDR lane 0 only");
    apb(1'b0, A_CAP_DATA, 32'd0, 4'h0, value, err, waits);
    check(value == cap_word(12'h0BC), "read follows the CAP_ADDR write");

    // ARMED and TRIGGERED refuse at once
    foreach (refusing[i]) begin
      cap_state = refusing[i];
      apb(1'b0, A_CAP_DATA, 32'd0, 4'h0, value, err, waits);
      check(err && waits == 0 && value == 32'd0, $sformatf("refused in state %0d", refusing[i]));
      read(A_CAP_ADDR, value);
      check(value == 32'h0000_00BD, "refused read leaves CAP_ADDR");
    end

    // Setup phase in the cycle of an ARM pulse
    cap_state = CAP_DONE;
    write(A_CAP_CTRL, 32'h1);
    t0 = last_access;
    apb(1'b0, A_CAP_DATA, 32'd0, 4'h0, value, err, waits);
    check(err && waits == 0 && last_access == t0 + 2, "read in the ARM cycle is refused");
    apb(1'b0, A_CAP_DATA, 32'd0, 4'h0, value, err, waits);
    check(!err && waits == 2, "the next read is served while the state reads DONE");

    // Soft reset: refused from the cycle after SOFT_RST is written until
    // the datapath is out of reset
    write(A_CTRL, 32'h2);
    t0 = last_access;
    apb(1'b0, A_CAP_DATA, 32'd0, 4'h0, value, err, waits);
    check(err && waits == 0 && last_access == t0 + 2, "refused once SOFT_RST is set");
    apb(1'b0, A_CAP_DATA, 32'd0, 4'h0, value, err, waits);
    check(err && waits == 0, "refused in soft reset");
    write(A_CTRL, 32'h0);
    t0 = last_access;
    apb(1'b0, A_CAP_DATA, 32'd0, 4'h0, value, err, waits);
    check(err && last_access == t0 + 2, "refused while the datapath leaves reset");
    apb(1'b0, A_CAP_DATA, 32'd0, 4'h0, value, err, waits);
    check(!err && waits == 2 && last_access == t0 + 6, "served from the first cycle out of reset");
    read(A_CAP_ADDR, value);
    check(value == 32'h0000_00BF, "only served reads move CAP_ADDR");

    // Back to back reads
    apb(1'b0, A_CAP_DATA, 32'd0, 4'h0, value, err, waits);
    apb(1'b0, A_CAP_DATA, 32'd0, 4'h0, value, err, waits);
    check(value == cap_word(12'h0C0), "back to back reads");
    write(A_CAP_ADDR, 32'h0);
    clear_inputs();
    sync_state = 3'd5;
    end_case();
  endtask

  // Random traffic against the model
  task automatic case_random(input int transfers);
    logic [31:0] value;
    logic err;
    int waits;
    logic [11:0] pool[] = '{
        A_CTRL,
        A_COMMIT,
        A_STATUS,
        A_IRQ_STATUS,
        A_IRQ_ENABLE,
        A_COMMIT_TIMEOUT,
        A_RATE,
        A_FARROW_STEP,
        A_INDEX,
        A_BIT_MAP,
        A_SYNC_PAT_LO,
        A_SYNC_PAT_HI,
        A_SYNC_CFG,
        A_FRAME_LEN,
        A_TRELLIS,
        A_IN_DC,
        12'h084,
        12'h0A4,
        12'h0C4,
        A_NCO_FREQ,
        A_RES_MARGIN,
        A_CNT_CTRL,
        12'h144,
        12'h15C,
        12'h160,
        12'h020,
        12'h3F0,
        A_ID,
        A_QM_CFG,
        A_QM_EBN0,
        A_PN_CFG,
        A_PN_TAPS,
        A_PN_LOSS,
        A_PN_CTRL,
        A_PN_STATUS,
        A_PN_BITS_LO,
        A_PN_BITS_HI,
        A_PN_SYNC_LOSS,
        A_CAP_CFG,
        A_CAP_CTRL,
        A_CAP_STATUS,
        A_CAP_TRIG_ADDR,
        A_CAP_ADDR,
        A_CAP_DATA,
        A_CAP_DATA,
        12'h208
    };
    begin_case("random traffic");
    seen_served = 0;
    seen_refused = 0;
    seen_snapshots = 0;
    fork
      begin
        for (int n = 0; n < transfers; n++) begin
          logic [11:0] address = pool[rng_range(pool.size()-1)];
          logic [31:0] data = rng_next();
          if (address == A_CTRL) data = data & 32'h0000_0005 | ((rng_range(3) == 0) ? 2 : 0);
          if (address == A_COMMIT_TIMEOUT) data = rng_range(40);
          apb(rng_range(1), address, data, 4'(rng_next()), value, err, waits);
          if (rng_range(3) == 0) idle(rng_range(4));
        end
      end
      begin
        for (int n = 0; n < 60 * transfers; n++) begin
          // Capture state as the capture unit moves it, from the pulses of
          // the cycle that ends at this edge
          logic arm = reg_cap_arm;
          logic stop = reg_cap_stop;
          tick();
          if (!dp_rst_n) begin
            drive_events(12'h000);
            drive_mon_events(4'h0);
            rsmp_sym_start = 1'b0;
            sync_state = 3'd0;
            cap_state = CAP_IDLE;
            qm_pn_sync = 1'b0;
            qm_ebn0_valid = 1'b0;
            qm_pn_bits_live = '0;
          end else begin
            drive_events(12'(rng_next()) & 12'(rng_next()) & 12'(rng_next()));
            drive_mon_events(4'(rng_next()) & 4'(rng_next()) & 4'(rng_next()));
            rsmp_sym_start = rng_range(15) == 0;
            if (rng_range(31) == 0) sync_state = 3'(rng_range(6));
            nco_freq = rng_next();
            fs_state = 2'(rng_next());
            qm_ebn0 = 16'(rng_next());
            qm_ebn0_valid = rng_range(1);
            qm_pn_sync = rng_range(1);
            qm_pn_bits_live = rng_next();
            qm_pn_bits_snap = {16'(rng_next()), 32'(rng_next())};
            qm_pn_errs_snap = {16'(rng_next()), 32'(rng_next())};
            qm_pn_loss_snap = rng_next();
            cap_wrapped = rng_range(1);
            cap_oldest = 12'(rng_next());
            cap_trig_addr = 12'(rng_next());
            if (arm && (cap_state == CAP_IDLE || cap_state == CAP_DONE)) begin
              cap_state = CAP_ARMED;
            end else if (stop && (cap_state == CAP_ARMED || cap_state == CAP_TRIGGERED)) begin
              cap_state = CAP_DONE;
            end else if (cap_state == CAP_ARMED && rng_range(63) == 0) begin
              cap_state = CAP_TRIGGERED;
            end else if (cap_state == CAP_TRIGGERED && rng_range(63) == 0) begin
              cap_state = CAP_DONE;
            end
          end
        end
      end
    join_any
    disable fork;
    clear_inputs();
    write(A_CTRL, 32'h0);
    idle(4);
    check(seen_served > 0 && seen_refused > 0 && seen_snapshots > 0, $sformatf(
          "random traffic met %0d served and %0d refused CAP_DATA reads, %0d snapshots",
          seen_served,
          seen_refused,
          seen_snapshots
          ));
    if ($test$plusargs("verbose")) begin
      $display("CAP_DATA served %0d refused %0d, snapshots %0d", seen_served, seen_refused,
               seen_snapshots);
    end
    end_case();
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================
  initial begin
    int transfers;
        if (!$value$plusargs("transfers=%d", transfers)) transfers = 3000;
    cyc   = 0;
    rst_n = 1'b0;
    chip_reset();
    sync_state = 3'd5;

    if ($test$plusargs("cap_setup_in_reset")) begin
      case_cap_setup_in_reset();
      $display("%0d passed, %0d failed", passed, failed);
      if (failed != 0) $fatal(1, "tb_reg: %0d checks failed", failed);
      $finish;
    end

    case_reset_values();
    case_field_access();
    case_strobes();
    case_slave_errors();
    case_w1c();
    case_irq();
    case_ctrl();
    case_soft_reset();
    case_commit_boundary();
    case_commit_clamp();
    case_frame_rule();
    case_commit_immediate();
    case_commit_timeout();
    case_commit_collisions();
    case_counters();
    case_measurements();
    case_mon_access();
    case_mon_clamps();
    case_mon_pulses();
    case_pn_counters();
    case_mon_status();
    case_mon_irq();
    case_cap_read();
    case_resets();
    case_random(transfers);

    $display("cycles: %0d", watchdog_cycles);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_reg: %0d checks failed", failed);
    $finish;
  end

  initial begin
    #5000000;
    $fatal(1, "tb_reg: time limit reached");
  end

endmodule
