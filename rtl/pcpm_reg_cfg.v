// ============================================================================
// pcpm_reg_cfg.v : shadowed and direct configuration registers
// ============================================================================

`default_nettype none

module pcpm_reg_cfg (
    input wire clk,
    input wire rst_n,

    // Register access
    input  wire        reg_wr_en,
    input  wire [ 9:0] reg_wr_word,
    input  wire [31:0] reg_wr_data,
    input  wire [31:0] reg_wr_mask,
    input  wire [ 9:0] reg_rd_word,
    input  wire        reg_load,
    output wire        reg_cfg_wr_refused,
    output reg         reg_cfg_rd_hit,
    output reg  [31:0] reg_cfg_rd_data,

    // Commit
    input  wire reg_commit_load,
    output wire reg_acq_changed,
    output wire reg_frame_changed,
    output wire reg_trellis_changed,

    // Shadowed, active copies
    output reg [ 6:0] reg_cic_factor,
    output reg [ 1:0] reg_hb_mode,
    output reg [31:0] reg_farrow_step,
    output reg [ 1:0] reg_index_pair,
    output reg [ 7:0] reg_bit_map,
    output reg [63:0] reg_sync_pattern,
    output reg [ 6:0] reg_sync_len,
    output reg [ 5:0] reg_sync_tol,
    output reg [ 3:0] reg_check_count,
    output reg [ 3:0] reg_flywheel,
    output reg [15:0] reg_frame_len,
    output reg [ 6:0] reg_tb_depth,
    output reg [ 2:0] reg_tent_depth,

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
    output reg  [15:0] reg_verify_peak,
    output reg  [15:0] reg_verify_res,
    output wire        reg_hold_enable,
    output wire [ 3:0] reg_hold_level
);

  `include "pcpm_defs.vh"
  `include "pcpm_regs.vh"

  // ==========================================================================
  // Register table
  // ==========================================================================
  localparam integer IDX_RATE = 0;
  localparam integer IDX_FARROW_STEP = 1;
  localparam integer IDX_INDEX = 2;
  localparam integer IDX_BIT_MAP = 3;
  localparam integer IDX_SYNC_PAT_LO = 4;
  localparam integer IDX_SYNC_PAT_HI = 5;
  localparam integer IDX_SYNC_CFG = 6;
  localparam integer IDX_FRAME_LEN = 7;
  localparam integer IDX_TRELLIS = 8;
  localparam integer IDX_IN_DC = 9;
  localparam integer IDX_IN_AGC = 10;
  localparam integer IDX_IN_IMP = 11;
  localparam integer IDX_IN_LOCKOUT = 12;
  localparam integer IDX_NCO_FLL = 13;
  localparam integer IDX_PLL_ACQ = 14;
  localparam integer IDX_PLL_TRK = 15;
  localparam integer IDX_TIM_ACQ = 16;
  localparam integer IDX_TIM_TRK = 17;
  localparam integer IDX_ACQ_DWELL1 = 18;
  localparam integer IDX_ACQ_DWELL2 = 19;
  localparam integer IDX_ACQ_LOST = 20;
  localparam integer IDX_LOCK_WIN = 21;
  localparam integer IDX_LOCK_CAR = 22;
  localparam integer IDX_LOCK_TIM = 23;
  localparam integer IDX_LOCK_TRL = 24;
  localparam integer IDX_RESOLVER = 25;
  localparam integer IDX_FLL_SETTLE = 26;
  localparam integer IDX_ACQ_GRID = 27;
  localparam integer IDX_ACQ_SIDE = 28;
  localparam integer IDX_ACQ_VERIFY0 = 29;
  localparam integer IDX_ACQ_VERIFY1 = 30;
  localparam integer IDX_ACQ_VERIFY2 = 31;
  localparam integer IDX_ACQ_HOLD = 32;
  localparam integer IDX_IN_CLIP = 33;
  localparam integer IDX_TIM_INFO = 34;
  localparam integer CFG_NUM = 35;

  // Implemented bits of each register
  localparam [31:0] MASK_RATE = 32'h0000_037F;
  localparam [31:0] MASK_INDEX = 32'h0000_0003;
  localparam [31:0] MASK_BIT_MAP = 32'h0000_00FF;
  localparam [31:0] MASK_SYNC_CFG = 32'h0F0F_3F7F;
  localparam [31:0] MASK_HALF = 32'h0000_FFFF;
  localparam [31:0] MASK_TRELLIS = 32'h0000_077F;
  localparam [31:0] MASK_IN_DC = 32'h0000_011F;
  localparam [31:0] MASK_IN_AGC = 32'h01FF_FFFF;
  localparam [31:0] MASK_IN_IMP = 32'h01FF_FFFF;
  localparam [31:0] MASK_NCO_FLL = 32'h0000_011F;
  localparam [31:0] MASK_SHIFT_PAIR = 32'h0000_1F1F;
  localparam [31:0] MASK_LOCK_WIN = 32'h0000_0FFF;
  localparam [31:0] MASK_ACQ_HOLD = 32'h0000_010F;
  localparam [31:0] MASK_IN_CLIP = 32'h0000_01FF;
  localparam [31:0] MASK_TIM_INFO = 32'h0000_1771;
  localparam [31:0] MASK_WORD = 32'hFFFF_FFFF;

  // {word address, implemented bits, reset value}. Only evaluated at
  // elaboration, so it is kept out of line coverage.
  /* verilator coverage_off */
  function [73:0] cfg_entry;
    input integer index;
    begin
      case (index)
        IDX_RATE:        cfg_entry = {PCPM_A_RATE[11:2], MASK_RATE, PCPM_R_RATE};
        IDX_FARROW_STEP: cfg_entry = {PCPM_A_FARROW_STEP[11:2], MASK_WORD, PCPM_R_FARROW_STEP};
        IDX_INDEX:       cfg_entry = {PCPM_A_INDEX[11:2], MASK_INDEX, PCPM_R_INDEX};
        IDX_BIT_MAP:     cfg_entry = {PCPM_A_BIT_MAP[11:2], MASK_BIT_MAP, PCPM_R_BIT_MAP};
        IDX_SYNC_PAT_LO: cfg_entry = {PCPM_A_SYNC_PAT_LO[11:2], MASK_WORD, PCPM_R_SYNC_PAT_LO};
        IDX_SYNC_PAT_HI: cfg_entry = {PCPM_A_SYNC_PAT_HI[11:2], MASK_WORD, PCPM_R_SYNC_PAT_HI};
        IDX_SYNC_CFG:    cfg_entry = {PCPM_A_SYNC_CFG[11:2], MASK_SYNC_CFG, PCPM_R_SYNC_CFG};
        IDX_FRAME_LEN:   cfg_entry = {PCPM_A_FRAME_LEN[11:2], MASK_HALF, PCPM_R_FRAME_LEN};
        IDX_TRELLIS:     cfg_entry = {PCPM_A_TRELLIS[11:2], MASK_TRELLIS, PCPM_R_TRELLIS};
        IDX_IN_DC:       cfg_entry = {PCPM_A_IN_DC[11:2], MASK_IN_DC, PCPM_R_IN_DC};
        IDX_IN_AGC:      cfg_entry = {PCPM_A_IN_AGC[11:2], MASK_IN_AGC, PCPM_R_IN_AGC};
        IDX_IN_IMP:      cfg_entry = {PCPM_A_IN_IMP[11:2], MASK_IN_IMP, PCPM_R_IN_IMP};
        IDX_IN_LOCKOUT:  cfg_entry = {PCPM_A_IN_LOCKOUT[11:2], MASK_HALF, PCPM_R_IN_LOCKOUT};
        IDX_NCO_FLL:     cfg_entry = {PCPM_A_NCO_FLL[11:2], MASK_NCO_FLL, PCPM_R_NCO_FLL};
        IDX_PLL_ACQ:     cfg_entry = {PCPM_A_PLL_ACQ[11:2], MASK_SHIFT_PAIR, PCPM_R_PLL_ACQ};
        IDX_PLL_TRK:     cfg_entry = {PCPM_A_PLL_TRK[11:2], MASK_SHIFT_PAIR, PCPM_R_PLL_TRK};
        IDX_TIM_ACQ:     cfg_entry = {PCPM_A_TIM_ACQ[11:2], MASK_SHIFT_PAIR, PCPM_R_TIM_ACQ};
        IDX_TIM_TRK:     cfg_entry = {PCPM_A_TIM_TRK[11:2], MASK_SHIFT_PAIR, PCPM_R_TIM_TRK};
        IDX_ACQ_DWELL1:  cfg_entry = {PCPM_A_ACQ_DWELL1[11:2], MASK_WORD, PCPM_R_ACQ_DWELL1};
        IDX_ACQ_DWELL2:  cfg_entry = {PCPM_A_ACQ_DWELL2[11:2], MASK_WORD, PCPM_R_ACQ_DWELL2};
        IDX_ACQ_LOST:    cfg_entry = {PCPM_A_ACQ_LOST[11:2], MASK_WORD, PCPM_R_ACQ_LOST};
        IDX_LOCK_WIN:    cfg_entry = {PCPM_A_LOCK_WIN[11:2], MASK_LOCK_WIN, PCPM_R_LOCK_WIN};
        IDX_LOCK_CAR:    cfg_entry = {PCPM_A_LOCK_CAR[11:2], MASK_WORD, PCPM_R_LOCK_CAR};
        IDX_LOCK_TIM:    cfg_entry = {PCPM_A_LOCK_TIM[11:2], MASK_WORD, PCPM_R_LOCK_TIM};
        IDX_LOCK_TRL:    cfg_entry = {PCPM_A_LOCK_TRL[11:2], MASK_WORD, PCPM_R_LOCK_TRL};
        IDX_RESOLVER:    cfg_entry = {PCPM_A_RESOLVER[11:2], MASK_WORD, PCPM_R_RESOLVER};
        IDX_FLL_SETTLE:  cfg_entry = {PCPM_A_FLL_SETTLE[11:2], MASK_HALF, PCPM_R_FLL_SETTLE};
        IDX_ACQ_GRID:    cfg_entry = {PCPM_A_ACQ_GRID[11:2], MASK_WORD, PCPM_R_ACQ_GRID};
        IDX_ACQ_SIDE:    cfg_entry = {PCPM_A_ACQ_SIDE[11:2], MASK_HALF, PCPM_R_ACQ_SIDE};
        IDX_ACQ_VERIFY0: cfg_entry = {PCPM_A_ACQ_VERIFY0[11:2], MASK_WORD, PCPM_R_ACQ_VERIFY0};
        IDX_ACQ_VERIFY1: cfg_entry = {PCPM_A_ACQ_VERIFY1[11:2], MASK_WORD, PCPM_R_ACQ_VERIFY1};
        IDX_ACQ_VERIFY2: cfg_entry = {PCPM_A_ACQ_VERIFY2[11:2], MASK_WORD, PCPM_R_ACQ_VERIFY2};
        IDX_IN_CLIP:     cfg_entry = {PCPM_A_IN_CLIP[11:2], MASK_IN_CLIP, PCPM_R_IN_CLIP};
        IDX_TIM_INFO:    cfg_entry = {PCPM_A_TIM_INFO[11:2], MASK_TIM_INFO, PCPM_R_TIM_INFO};
        default:         cfg_entry = {PCPM_A_ACQ_HOLD[11:2], MASK_ACQ_HOLD, PCPM_R_ACQ_HOLD};
      endcase
    end
  endfunction
  /* verilator coverage_on */

  // Clamp limits
  localparam [6:0] CIC_MIN = 7'd1;
  localparam [6:0] CIC_MAX = 7'd64;
  localparam [6:0] SYNC_LEN_MIN = 7'd16;
  localparam [6:0] SYNC_LEN_MAX = 7'd64;
  localparam [15:0] FRAME_LEN_MIN = 16'd64;
  localparam [15:0] FRAME_MARGIN = PCPM_FRAME_MARGIN[15:0];
  localparam [6:0] TB_MIN = PCPM_TB_MIN[6:0];
  localparam [6:0] TB_MAX = PCPM_TB_MAX[6:0];
  localparam [2:0] TENT_MIN = PCPM_TENT_MIN[2:0];
  localparam [2:0] TENT_MAX = PCPM_TENT_MAX[2:0];

  // ==========================================================================
  // Written values
  // ==========================================================================
  wire [32*CFG_NUM-1:0] reg_cfg_flat;
  wire [   CFG_NUM-1:0] reg_cfg_hit;
  reg                   reg_wr_refused_s1;

  genvar gi;
  generate
    for (gi = 0; gi < CFG_NUM; gi = gi + 1) begin : g_cfg
      localparam [73:0] ENTRY = cfg_entry(gi);
      localparam [9:0] WORD = ENTRY[73:64];
      localparam [31:0] MASK = ENTRY[63:32];
      localparam [31:0] RESET = ENTRY[31:0];
      localparam RULED = (gi == IDX_SYNC_CFG) || (gi == IDX_FRAME_LEN);

      reg [31:0] value_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          value_q <= RESET;
        end else if (reg_wr_en && reg_wr_word == WORD && !(RULED && reg_wr_refused_s1)) begin
          value_q <= ((value_q & ~reg_wr_mask) | (reg_wr_data & reg_wr_mask)) & MASK;
        end
      end

      assign reg_cfg_flat[32*gi+:32] = value_q;
      assign reg_cfg_hit[gi] = reg_rd_word == WORD;
    end
  endgenerate

  // Readback
  integer i;
  always @(*) begin
    reg_cfg_rd_hit  = |reg_cfg_hit;
    reg_cfg_rd_data = 32'd0;
    for (i = 0; i < CFG_NUM; i = i + 1) begin
      reg_cfg_rd_data = reg_cfg_rd_data | ({32{reg_cfg_hit[i]}} & reg_cfg_flat[32*i+:32]);
    end
  end

  // ==========================================================================
  // Shadow values in effect
  // ==========================================================================
  wire [31:0] shadow_rate = reg_cfg_flat[32*IDX_RATE+:32];
  wire [31:0] shadow_step = reg_cfg_flat[32*IDX_FARROW_STEP+:32];
  wire [31:0] shadow_index = reg_cfg_flat[32*IDX_INDEX+:32];
  wire [31:0] shadow_bit_map = reg_cfg_flat[32*IDX_BIT_MAP+:32];
  wire [31:0] shadow_pat_lo = reg_cfg_flat[32*IDX_SYNC_PAT_LO+:32];
  wire [31:0] shadow_pat_hi = reg_cfg_flat[32*IDX_SYNC_PAT_HI+:32];
  wire [31:0] shadow_sync_cfg = reg_cfg_flat[32*IDX_SYNC_CFG+:32];
  wire [31:0] shadow_frame_len = reg_cfg_flat[32*IDX_FRAME_LEN+:32];
  wire [31:0] shadow_trellis = reg_cfg_flat[32*IDX_TRELLIS+:32];

  wire [ 6:0] shadow_cic_raw = shadow_rate[6:0];
  wire [ 1:0] shadow_hb_raw = shadow_rate[9:8];
  wire [ 1:0] shadow_index_raw = shadow_index[1:0];
  wire [ 6:0] shadow_sync_len_raw = shadow_sync_cfg[6:0];
  wire [15:0] shadow_frame_len_raw = {shadow_frame_len[15:3], 3'b000};
  wire [ 6:0] shadow_tb_raw = shadow_trellis[6:0];
  wire [ 2:0] shadow_tent_raw = shadow_trellis[10:8];

  reg  [ 6:0] eff_cic_factor;
  reg  [ 1:0] eff_hb_mode;
  reg  [ 1:0] eff_index_pair;
  reg  [ 6:0] eff_sync_len;
  reg  [15:0] eff_frame_len;
  reg  [ 6:0] eff_tb_depth;
  reg  [ 2:0] eff_tent_depth;

  always @(*) begin
    if (shadow_cic_raw < CIC_MIN) begin
      eff_cic_factor = CIC_MIN;
    end else if (shadow_cic_raw > CIC_MAX) begin
      eff_cic_factor = CIC_MAX;
    end else begin
      eff_cic_factor = shadow_cic_raw;
    end

    if (shadow_hb_raw == PCPM_HB_RSVD) begin
      eff_hb_mode = PCPM_HB_BYPASS;
    end else begin
      eff_hb_mode = shadow_hb_raw;
    end

    if (shadow_index_raw == PCPM_IDX_RSVD) begin
      eff_index_pair = PCPM_IDX_4_5;
    end else begin
      eff_index_pair = shadow_index_raw;
    end

    if (shadow_sync_len_raw < SYNC_LEN_MIN) begin
      eff_sync_len = SYNC_LEN_MIN;
    end else if (shadow_sync_len_raw > SYNC_LEN_MAX) begin
      eff_sync_len = SYNC_LEN_MAX;
    end else begin
      eff_sync_len = shadow_sync_len_raw;
    end

    if (shadow_frame_len_raw < FRAME_LEN_MIN) begin
      eff_frame_len = FRAME_LEN_MIN;
    end else begin
      eff_frame_len = shadow_frame_len_raw;
    end

    if (shadow_tb_raw < TB_MIN) begin
      eff_tb_depth = TB_MIN;
    end else if (shadow_tb_raw > TB_MAX) begin
      eff_tb_depth = TB_MAX;
    end else begin
      eff_tb_depth = shadow_tb_raw;
    end

    if (shadow_tent_raw < TENT_MIN) begin
      eff_tent_depth = TENT_MIN;
    end else if (shadow_tent_raw > TENT_MAX) begin
      eff_tent_depth = TENT_MAX;
    end else begin
      eff_tent_depth = shadow_tent_raw;
    end
  end

  // ==========================================================================
  // Frame length rule
  // ==========================================================================
  // The shadows always hold a frame of at least L + 40 bits, so a write to
  // SYNC_CFG or FRAME_LEN that would break that is refused. The decision is
  // made in the loading cycle for pslverr and stored with the word address,
  // which keeps pwdata off the write enables.
  function [6:0] sync_len_of;
    input [6:0] value;
    begin
      if (value < SYNC_LEN_MIN) begin
        sync_len_of = SYNC_LEN_MIN;
      end else if (value > SYNC_LEN_MAX) begin
        sync_len_of = SYNC_LEN_MAX;
      end else begin
        sync_len_of = value;
      end
    end
  endfunction

  function [15:0] frame_len_of;
    input [15:3] value;
    begin
      if ({value, 3'b000} < FRAME_LEN_MIN) begin
        frame_len_of = FRAME_LEN_MIN;
      end else begin
        frame_len_of = {value, 3'b000};
      end
    end
  endfunction

  wire [ 6:0] merged_sync_len = (shadow_sync_cfg[6:0] & ~reg_wr_mask[6:0])
      | (reg_wr_data[6:0] & reg_wr_mask[6:0]);
  wire [15:3] merged_frame_len = (shadow_frame_len[15:3] & ~reg_wr_mask[15:3])
      | (reg_wr_data[15:3] & reg_wr_mask[15:3]);
  wire [15:0] shadow_sync_floor = {9'd0, eff_sync_len} + FRAME_MARGIN;
  wire [15:0] merged_sync_floor = {9'd0, sync_len_of(merged_sync_len)} + FRAME_MARGIN;
  wire sync_cfg_short = eff_frame_len < merged_sync_floor;
  wire frame_len_short = frame_len_of(merged_frame_len) < shadow_sync_floor;

  assign reg_cfg_wr_refused = (reg_rd_word == PCPM_A_SYNC_CFG[11:2] && sync_cfg_short)
      || (reg_rd_word == PCPM_A_FRAME_LEN[11:2] && frame_len_short);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_wr_refused_s1 <= 1'b0;
    end else if (reg_load) begin
      reg_wr_refused_s1 <= reg_cfg_wr_refused;
    end
  end

  // ==========================================================================
  // Change detection
  // ==========================================================================
  assign reg_acq_changed = (eff_cic_factor != reg_cic_factor)
      || (eff_hb_mode != reg_hb_mode)
      || (shadow_step != reg_farrow_step)
      || (eff_index_pair != reg_index_pair);

  assign reg_frame_changed = (shadow_bit_map[7:0] != reg_bit_map)
      || ({shadow_pat_hi, shadow_pat_lo} != reg_sync_pattern)
      || (eff_sync_len != reg_sync_len)
      || (shadow_sync_cfg[13:8] != reg_sync_tol)
      || (shadow_sync_cfg[19:16] != reg_check_count)
      || (shadow_sync_cfg[27:24] != reg_flywheel)
      || (eff_frame_len != reg_frame_len);

  assign reg_trellis_changed = (eff_tb_depth != reg_tb_depth) || (eff_tent_depth != reg_tent_depth);

  // ==========================================================================
  // Active copies
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_cic_factor   <= PCPM_R_RATE[6:0];
      reg_hb_mode      <= PCPM_R_RATE[9:8];
      reg_farrow_step  <= PCPM_R_FARROW_STEP;
      reg_index_pair   <= PCPM_R_INDEX[1:0];
      reg_bit_map      <= PCPM_R_BIT_MAP[7:0];
      reg_sync_pattern <= {PCPM_R_SYNC_PAT_HI, PCPM_R_SYNC_PAT_LO};
      reg_sync_len     <= PCPM_R_SYNC_CFG[6:0];
      reg_sync_tol     <= PCPM_R_SYNC_CFG[13:8];
      reg_check_count  <= PCPM_R_SYNC_CFG[19:16];
      reg_flywheel     <= PCPM_R_SYNC_CFG[27:24];
      reg_frame_len    <= PCPM_R_FRAME_LEN[15:0];
      reg_tb_depth     <= PCPM_R_TRELLIS[6:0];
      reg_tent_depth   <= PCPM_R_TRELLIS[10:8];
    end else if (reg_commit_load) begin
      reg_cic_factor   <= eff_cic_factor;
      reg_hb_mode      <= eff_hb_mode;
      reg_farrow_step  <= shadow_step;
      reg_index_pair   <= eff_index_pair;
      reg_bit_map      <= shadow_bit_map[7:0];
      reg_sync_pattern <= {shadow_pat_hi, shadow_pat_lo};
      reg_sync_len     <= eff_sync_len;
      reg_sync_tol     <= shadow_sync_cfg[13:8];
      reg_check_count  <= shadow_sync_cfg[19:16];
      reg_flywheel     <= shadow_sync_cfg[27:24];
      reg_frame_len    <= eff_frame_len;
      reg_tb_depth     <= eff_tb_depth;
      reg_tent_depth   <= eff_tent_depth;
    end
  end

  // ==========================================================================
  // Direct fields
  // ==========================================================================
  wire [31:0] direct_in_dc = reg_cfg_flat[32*IDX_IN_DC+:32];
  wire [31:0] direct_in_agc = reg_cfg_flat[32*IDX_IN_AGC+:32];
  wire [31:0] direct_in_imp = reg_cfg_flat[32*IDX_IN_IMP+:32];
  wire [31:0] direct_in_lockout = reg_cfg_flat[32*IDX_IN_LOCKOUT+:32];
  wire [31:0] direct_in_clip = reg_cfg_flat[32*IDX_IN_CLIP+:32];
  wire [31:0] direct_nco_fll = reg_cfg_flat[32*IDX_NCO_FLL+:32];
  wire [31:0] direct_pll_acq = reg_cfg_flat[32*IDX_PLL_ACQ+:32];
  wire [31:0] direct_pll_trk = reg_cfg_flat[32*IDX_PLL_TRK+:32];
  wire [31:0] direct_tim_acq = reg_cfg_flat[32*IDX_TIM_ACQ+:32];
  wire [31:0] direct_tim_trk = reg_cfg_flat[32*IDX_TIM_TRK+:32];
  wire [31:0] direct_acq_dwell1 = reg_cfg_flat[32*IDX_ACQ_DWELL1+:32];
  wire [31:0] direct_acq_dwell2 = reg_cfg_flat[32*IDX_ACQ_DWELL2+:32];
  wire [31:0] direct_acq_lost = reg_cfg_flat[32*IDX_ACQ_LOST+:32];
  wire [31:0] direct_lock_win = reg_cfg_flat[32*IDX_LOCK_WIN+:32];
  wire [31:0] direct_lock_car = reg_cfg_flat[32*IDX_LOCK_CAR+:32];
  wire [31:0] direct_lock_tim = reg_cfg_flat[32*IDX_LOCK_TIM+:32];
  wire [31:0] direct_lock_trl = reg_cfg_flat[32*IDX_LOCK_TRL+:32];
  wire [31:0] direct_resolver = reg_cfg_flat[32*IDX_RESOLVER+:32];
  wire [31:0] direct_fll_settle = reg_cfg_flat[32*IDX_FLL_SETTLE+:32];
  wire [31:0] direct_acq_grid = reg_cfg_flat[32*IDX_ACQ_GRID+:32];
  wire [31:0] direct_acq_side = reg_cfg_flat[32*IDX_ACQ_SIDE+:32];
  wire [31:0] direct_acq_verify0 = reg_cfg_flat[32*IDX_ACQ_VERIFY0+:32];
  wire [31:0] direct_acq_verify1 = reg_cfg_flat[32*IDX_ACQ_VERIFY1+:32];
  wire [31:0] direct_acq_verify2 = reg_cfg_flat[32*IDX_ACQ_VERIFY2+:32];
  wire [31:0] direct_acq_hold = reg_cfg_flat[32*IDX_ACQ_HOLD+:32];
  wire [31:0] direct_tim_info = reg_cfg_flat[32*IDX_TIM_INFO+:32];

  assign reg_dc_shift     = direct_in_dc[4:0];
  assign reg_dc_enable    = direct_in_dc[8];
  assign reg_agc_ref      = direct_in_agc[15:0];
  assign reg_agc_attack   = direct_in_agc[19:16];
  assign reg_agc_decay    = direct_in_agc[23:20];
  assign reg_agc_enable   = direct_in_agc[24];
  assign reg_imp_mult     = direct_in_imp[7:0];
  assign reg_imp_hold     = direct_in_imp[15:8];
  assign reg_imp_max_run  = direct_in_imp[23:16];
  assign reg_imp_enable   = direct_in_imp[24];
  assign reg_imp_lockout  = direct_in_lockout[15:0];
  assign reg_clip_run     = direct_in_clip[7:0];
  assign reg_clip_enable  = direct_in_clip[8];
  assign reg_pll_kp_acq   = direct_pll_acq[4:0];
  assign reg_pll_ki_acq   = direct_pll_acq[12:8];
  assign reg_pll_kp_trk   = direct_pll_trk[4:0];
  assign reg_pll_ki_trk   = direct_pll_trk[12:8];
  assign reg_tim_kp_acq   = direct_tim_acq[4:0];
  assign reg_tim_ki_acq   = direct_tim_acq[12:8];
  assign reg_tim_kp_trk   = direct_tim_trk[4:0];
  assign reg_tim_ki_trk   = direct_tim_trk[12:8];
  assign reg_tim_info_en  = direct_tim_info[0];
  assign reg_tim_info_run = direct_tim_info[6:4];
  assign reg_tim_info_shift = direct_tim_info[10:8];
  assign reg_step_enable  = direct_tim_info[12];
  assign reg_search_dwell = direct_acq_dwell1[15:0];
  assign reg_fine_dwell   = direct_acq_dwell1[31:16];
  assign reg_pll_dwell    = direct_acq_dwell2[15:0];
  assign reg_verify_win   = direct_acq_dwell2[31:16];
  assign reg_lost_timeout = direct_acq_lost[15:0];
  assign reg_lost_win     = direct_acq_lost[31:16];
  assign reg_car_win      = direct_lock_win[3:0];
  assign reg_tim_win      = direct_lock_win[7:4];
  assign reg_trl_win      = direct_lock_win[11:8];
  assign reg_car_on       = direct_lock_car[15:0];
  assign reg_car_off      = direct_lock_car[31:16];
  assign reg_tim_on       = direct_lock_tim[15:0];
  assign reg_tim_off      = direct_lock_tim[31:16];
  assign reg_trl_on       = direct_lock_trl[15:0];
  assign reg_trl_off      = direct_lock_trl[31:16];
  assign reg_res_window   = direct_resolver[15:0];
  assign reg_res_switch   = direct_resolver[31:16];

  // Acquisition fields
  assign reg_fll_shift    = direct_nco_fll[4:0];
  assign reg_fll_enable   = direct_nco_fll[8];
  assign reg_fll_settle   = direct_fll_settle[15:0];
  assign reg_coarse_step  = direct_acq_grid[15:0];
  assign reg_fine_step    = direct_acq_grid[31:16];
  assign reg_side_step    = direct_acq_side[15:0];
  assign reg_hold_level   = direct_acq_hold[3:0];
  assign reg_hold_enable  = direct_acq_hold[8];

  // Verify thresholds of the active index pair
  always @(*) begin
    case (reg_index_pair)
      PCPM_IDX_5_6: begin
        reg_verify_peak = direct_acq_verify1[15:0];
        reg_verify_res  = direct_acq_verify1[31:16];
      end
      PCPM_IDX_9_10: begin
        reg_verify_peak = direct_acq_verify2[15:0];
        reg_verify_res  = direct_acq_verify2[31:16];
      end
      default: begin
        reg_verify_peak = direct_acq_verify0[15:0];
        reg_verify_res  = direct_acq_verify0[31:16];
      end
    endcase
  end

  // Bits outside the fields are constant zero
  wire reg_cfg_unused = &{1'b0, shadow_rate[31:10], shadow_rate[7], shadow_index[31:2],
                          shadow_bit_map[31:8], shadow_sync_cfg[31:28], shadow_sync_cfg[23:20],
                          shadow_sync_cfg[15:14], shadow_sync_cfg[7], shadow_frame_len[31:16],
                          shadow_frame_len[2:0], shadow_trellis[31:11], shadow_trellis[7],
                          direct_in_dc[31:9], direct_in_dc[7:5], direct_in_agc[31:25],
                          direct_in_imp[31:25], direct_in_lockout[31:16], direct_nco_fll[31:9],
                          direct_nco_fll[7:5],
                          direct_pll_acq[31:13], direct_pll_acq[7:5], direct_pll_trk[31:13],
                          direct_pll_trk[7:5], direct_tim_acq[31:13], direct_tim_acq[7:5],
                          direct_tim_trk[31:13], direct_tim_trk[7:5], direct_lock_win[31:12],
                          direct_fll_settle[31:16], direct_acq_side[31:16],
                          direct_acq_hold[31:9], direct_acq_hold[7:4], direct_in_clip[31:9],
                          direct_tim_info[31:13], direct_tim_info[11], direct_tim_info[7],
                          direct_tim_info[3:1]};

endmodule

`default_nettype wire
