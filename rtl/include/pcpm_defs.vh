// ============================================================================
// pcpm_defs.vh : shared widths, encodings and index-pair constants
// ============================================================================
// Included inside module bodies, so everything here is a localparam.

// ----------------------------------------------------------------------------
// Sample and correlation widths
// ----------------------------------------------------------------------------
localparam integer PCPM_TDATA_W     = 32;  // s_axis_tdata
localparam integer PCPM_SMP_W       = 16;  // internal I or Q after the AGC
localparam integer PCPM_CORR_W      = 18;  // matched-filter correlation, per part
localparam integer PCPM_BM_W        = 18;  // branch metric
localparam integer PCPM_Y_W         = 18;  // decided rotated correlations
localparam integer PCPM_METRIC_W    = 20;  // best-metric growth per symbol
localparam integer PCPM_MARGIN_W    = 24;  // resolver margin, signed
localparam integer PCPM_SYMID_W     = 8;   // symbol tag, modulo 256
localparam integer PCPM_NCO_W       = 32;  // carrier phase accumulator
localparam integer PCPM_STEP_W      = 32;  // Farrow step, unsigned Q2.30
localparam integer PCPM_TCORR_W     = 26;  // timing correction, signed, step LSBs
localparam integer PCPM_GAIN_W      = 16;  // AGC gain, unsigned Q4.12
localparam integer PCPM_ROT_W       = 1152;  // rotation bank, 64 entries
localparam integer PCPM_SCORE_W     = 36;  // search score and contrast
localparam integer PCPM_BLANK_GAP_W = 8;   // inputs since the last blanked one
localparam integer PCPM_MARK_AW     = 4;   // symbol mark table of the trellis lock

// ----------------------------------------------------------------------------
// Trellis
// ----------------------------------------------------------------------------
localparam integer PCPM_NUM_STATES  = 16;  // {label[1:0], previous symbol[1:0]}
localparam integer PCPM_NUM_BRANCH  = 64;  // {state[3:0], symbol[1:0]}
localparam integer PCPM_PHASE_W     = 4;   // survivor phase, 2*pi/16 units
localparam integer PCPM_SYM_W       = 2;   // symbol index U, alpha = 2U-3
localparam integer PCPM_TB_MIN      = 32;
localparam integer PCPM_TB_MAX      = 96;
localparam integer PCPM_TB_DEFAULT  = 64;
localparam integer PCPM_TENT_MIN    = 1;
localparam integer PCPM_TENT_MAX    = 4;
localparam integer PCPM_TENT_DEFAULT = 2;
localparam integer PCPM_DECODE_BLK  = 32;

// ----------------------------------------------------------------------------
// Index pairs
// ----------------------------------------------------------------------------
localparam [1:0] PCPM_IDX_4_5       = 2'd0;  // {4/16, 5/16}
localparam [1:0] PCPM_IDX_5_6       = 2'd1;  // {5/16, 6/16}
localparam [1:0] PCPM_IDX_9_10      = 2'd2;  // {9/16, 10/16}
localparam [1:0] PCPM_IDX_RSVD      = 2'd3;  // treated as PCPM_IDX_4_5

// Index numerators k of h = k/16, bank 0 then bank 1
localparam [3:0] PCPM_K0_4_5        = 4'd4;
localparam [3:0] PCPM_K1_4_5        = 4'd5;
localparam [3:0] PCPM_K0_5_6        = 4'd5;
localparam [3:0] PCPM_K1_5_6        = 4'd6;
localparam [3:0] PCPM_K0_9_10       = 4'd9;
localparam [3:0] PCPM_K1_9_10       = 4'd10;

// Mean tilt ramp per 4-sps sample, in 1/256 cycle: -3(k0+k1)/256
localparam integer PCPM_RAMP_4_5    = -27;
localparam integer PCPM_RAMP_5_6    = -33;
localparam integer PCPM_RAMP_9_10   = -57;

// ----------------------------------------------------------------------------
// Acquisition controller states
// ----------------------------------------------------------------------------
localparam integer PCPM_ACQ_W       = 3;
localparam [2:0] PCPM_ACQ_IDLE      = 3'd0;
localparam [2:0] PCPM_ACQ_SEARCH    = 3'd1;
localparam [2:0] PCPM_ACQ_FINE      = 3'd2;
localparam [2:0] PCPM_ACQ_PLL       = 3'd3;
localparam [2:0] PCPM_ACQ_VERIFY    = 3'd4;
localparam [2:0] PCPM_ACQ_TRACK     = 3'd5;
localparam [2:0] PCPM_ACQ_LOST      = 3'd6;
localparam [2:0] PCPM_ACQ_STEP      = 3'd7;

// ----------------------------------------------------------------------------
// Frame synchronizer states
// ----------------------------------------------------------------------------
localparam integer PCPM_FRM_W       = 2;
localparam [1:0] PCPM_FRM_SEARCH    = 2'd0;
localparam [1:0] PCPM_FRM_CHECK     = 2'd1;
localparam [1:0] PCPM_FRM_LOCK      = 2'd2;
localparam [1:0] PCPM_FRM_FLYWHEEL  = 2'd3;

// ----------------------------------------------------------------------------
// Half-band modes
// ----------------------------------------------------------------------------
localparam [1:0] PCPM_HB_BYPASS     = 2'd0;
localparam [1:0] PCPM_HB_DECIM      = 2'd1;  // filter and decimate by 2
localparam [1:0] PCPM_HB_FILTER     = 2'd2;  // filter at the input rate
localparam [1:0] PCPM_HB_RSVD       = 2'd3;  // treated as PCPM_HB_BYPASS

// ----------------------------------------------------------------------------
// Output stream
// ----------------------------------------------------------------------------
localparam integer PCPM_FIFO_DEPTH  = 256;
localparam integer PCPM_FIFO_AW     = 8;
