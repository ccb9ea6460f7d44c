// ============================================================================
// pcpm_regs.vh : register addresses, fields and reset values
// ============================================================================
// Byte addresses on the 12-bit APB4 bus. Every register is 32 bits wide and
// word aligned. sw/pcpm_regs.h must match this file.

// ----------------------------------------------------------------------------
// Control and status
// ----------------------------------------------------------------------------
localparam [11:0] PCPM_A_ID              = 12'h000;  // RO
localparam [11:0] PCPM_A_VERSION         = 12'h004;  // RO
localparam [11:0] PCPM_A_CTRL            = 12'h008;  // RW
localparam [11:0] PCPM_A_COMMIT          = 12'h00C;  // W1S, reads pending
localparam [11:0] PCPM_A_STATUS          = 12'h010;  // RO
localparam [11:0] PCPM_A_IRQ_STATUS      = 12'h014;  // W1C
localparam [11:0] PCPM_A_IRQ_ENABLE      = 12'h018;  // RW
localparam [11:0] PCPM_A_COMMIT_TIMEOUT  = 12'h01C;  // RW

// ----------------------------------------------------------------------------
// Shadowed configuration, loaded by COMMIT
// ----------------------------------------------------------------------------
localparam [11:0] PCPM_A_RATE            = 12'h040;
localparam [11:0] PCPM_A_FARROW_STEP     = 12'h044;
localparam [11:0] PCPM_A_INDEX           = 12'h048;
localparam [11:0] PCPM_A_BIT_MAP         = 12'h04C;
localparam [11:0] PCPM_A_SYNC_PAT_LO     = 12'h050;
localparam [11:0] PCPM_A_SYNC_PAT_HI     = 12'h054;
localparam [11:0] PCPM_A_SYNC_CFG        = 12'h058;
localparam [11:0] PCPM_A_FRAME_LEN       = 12'h05C;
localparam [11:0] PCPM_A_TRELLIS         = 12'h060;

// ----------------------------------------------------------------------------
// Direct configuration
// ----------------------------------------------------------------------------
localparam [11:0] PCPM_A_IN_DC           = 12'h080;
localparam [11:0] PCPM_A_IN_AGC          = 12'h084;
localparam [11:0] PCPM_A_IN_IMP          = 12'h088;
localparam [11:0] PCPM_A_IN_LOCKOUT      = 12'h08C;
localparam [11:0] PCPM_A_NCO_FLL         = 12'h090;
localparam [11:0] PCPM_A_PLL_ACQ         = 12'h094;
localparam [11:0] PCPM_A_PLL_TRK         = 12'h098;
localparam [11:0] PCPM_A_TIM_ACQ         = 12'h09C;
localparam [11:0] PCPM_A_TIM_TRK         = 12'h0A0;
localparam [11:0] PCPM_A_ACQ_DWELL1      = 12'h0A4;
localparam [11:0] PCPM_A_ACQ_DWELL2      = 12'h0A8;
localparam [11:0] PCPM_A_ACQ_LOST        = 12'h0AC;
localparam [11:0] PCPM_A_LOCK_WIN        = 12'h0B0;
localparam [11:0] PCPM_A_LOCK_CAR        = 12'h0B4;
localparam [11:0] PCPM_A_LOCK_TIM        = 12'h0B8;
localparam [11:0] PCPM_A_LOCK_TRL        = 12'h0BC;
localparam [11:0] PCPM_A_RESOLVER        = 12'h0C0;
localparam [11:0] PCPM_A_FLL_SETTLE      = 12'h0C4;
localparam [11:0] PCPM_A_ACQ_GRID        = 12'h0C8;
localparam [11:0] PCPM_A_ACQ_SIDE        = 12'h0CC;
localparam [11:0] PCPM_A_ACQ_VERIFY0     = 12'h0D0;  // pair {4/16, 5/16}
localparam [11:0] PCPM_A_ACQ_VERIFY1     = 12'h0D4;  // pair {5/16, 6/16}
localparam [11:0] PCPM_A_ACQ_VERIFY2     = 12'h0D8;  // pair {9/16, 10/16}
localparam [11:0] PCPM_A_ACQ_HOLD        = 12'h0DC;
localparam [11:0] PCPM_A_IN_CLIP         = 12'h0E0;
localparam [11:0] PCPM_A_TIM_INFO        = 12'h0F0;

// ----------------------------------------------------------------------------
// Measurements, read only
// ----------------------------------------------------------------------------
localparam [11:0] PCPM_A_NCO_FREQ        = 12'h100;
localparam [11:0] PCPM_A_AGC_GAIN        = 12'h104;
localparam [11:0] PCPM_A_TIMING_INT      = 12'h108;
localparam [11:0] PCPM_A_RES_MARGIN      = 12'h10C;
localparam [11:0] PCPM_A_DC_EST          = 12'h110;

// ----------------------------------------------------------------------------
// Event counters, read through snapshots
// ----------------------------------------------------------------------------
localparam [11:0] PCPM_A_CNT_CTRL        = 12'h140;  // W, reads 0
localparam [11:0] PCPM_A_CNT_IMPULSE     = 12'h144;
localparam [11:0] PCPM_A_CNT_BLANKED     = 12'h148;
localparam [11:0] PCPM_A_CNT_DROP_BYTES  = 12'h14C;
localparam [11:0] PCPM_A_CNT_TRUNC       = 12'h150;
localparam [11:0] PCPM_A_CNT_FRAMES      = 12'h154;
localparam [11:0] PCPM_A_CNT_LOSS        = 12'h158;
localparam [11:0] PCPM_A_CNT_MF_OVERRUN  = 12'h15C;
localparam [11:0] PCPM_A_CNT_SYNC_ERR    = 12'h160;
localparam integer PCPM_NUM_COUNTERS     = 8;

// ----------------------------------------------------------------------------
// Quality monitor
// ----------------------------------------------------------------------------
localparam [11:0] PCPM_A_QM_CFG          = 12'h200;  // RW
localparam [11:0] PCPM_A_QM_EBN0         = 12'h204;  // RO
localparam [11:0] PCPM_A_PN_CFG          = 12'h210;  // RW
localparam [11:0] PCPM_A_PN_TAPS         = 12'h214;  // RW
localparam [11:0] PCPM_A_PN_LOSS         = 12'h218;  // RW
localparam [11:0] PCPM_A_PN_CTRL         = 12'h21C;  // WO
localparam [11:0] PCPM_A_PN_STATUS       = 12'h220;  // RO
localparam [11:0] PCPM_A_PN_BITS_LO      = 12'h224;  // RO, read takes snapshot
localparam [11:0] PCPM_A_PN_BITS_HI      = 12'h228;  // RO, snapshot
localparam [11:0] PCPM_A_PN_ERRS_LO      = 12'h22C;  // RO, snapshot
localparam [11:0] PCPM_A_PN_ERRS_HI      = 12'h230;  // RO, snapshot
localparam [11:0] PCPM_A_PN_SYNC_LOSS    = 12'h234;  // RO, snapshot

// ----------------------------------------------------------------------------
// Capture memory
// ----------------------------------------------------------------------------
localparam [11:0] PCPM_A_CAP_CFG         = 12'h240;  // RW
localparam [11:0] PCPM_A_CAP_CTRL        = 12'h244;  // WO
localparam [11:0] PCPM_A_CAP_STATUS      = 12'h248;  // RO
localparam [11:0] PCPM_A_CAP_TRIG_ADDR   = 12'h24C;  // RO
localparam [11:0] PCPM_A_CAP_ADDR        = 12'h250;  // RW
localparam [11:0] PCPM_A_CAP_DATA        = 12'h254;  // RO, wait states

// ----------------------------------------------------------------------------
// Fields
// ----------------------------------------------------------------------------
// CTRL
localparam integer PCPM_CTRL_ENABLE      = 0;
localparam integer PCPM_CTRL_SOFT_RST    = 1;
localparam integer PCPM_CTRL_ACQ_RESTART = 2;  // write 1 pulses, reads 0

// STATUS
localparam integer PCPM_ST_ACQ_LSB       = 0;  // [2:0]
localparam integer PCPM_ST_CAR_LOCK      = 3;
localparam integer PCPM_ST_TIM_LOCK      = 4;
localparam integer PCPM_ST_TRL_LOCK      = 5;
localparam integer PCPM_ST_FRM_LSB       = 6;  // [7:6]
localparam integer PCPM_ST_HYP_SEL       = 8;
localparam integer PCPM_ST_COMMIT_PEND   = 9;
localparam integer PCPM_ST_SOFT_RST      = 10;
localparam integer PCPM_ST_OVERFLOW      = 11;
localparam integer PCPM_ST_BLANKING      = 12;
localparam integer PCPM_ST_PN_SYNC       = 13;
localparam integer PCPM_ST_CAP_LSB       = 14;  // [15:14]
localparam integer PCPM_ST_EBN0_VALID    = 16;
localparam integer PCPM_ST_DC_SEL        = 17;
localparam integer PCPM_ST_FRM_HELD      = 19;

// IRQ_STATUS and IRQ_ENABLE
localparam integer PCPM_IRQ_LOCK         = 0;
localparam integer PCPM_IRQ_LOST         = 1;
localparam integer PCPM_IRQ_FRAME_LOCK   = 2;
localparam integer PCPM_IRQ_FRAME_LOSS   = 3;
localparam integer PCPM_IRQ_OVERFLOW     = 4;
localparam integer PCPM_IRQ_IMPULSE      = 5;
localparam integer PCPM_IRQ_MF_OVERRUN   = 6;
localparam integer PCPM_IRQ_COMMIT_DONE  = 7;
localparam integer PCPM_IRQ_PN_SYNC      = 8;
localparam integer PCPM_IRQ_PN_LOSS      = 9;
localparam integer PCPM_IRQ_CAP_DONE     = 10;
localparam integer PCPM_IRQ_EBN0         = 11;
localparam integer PCPM_NUM_IRQ          = 12;

// CNT_CTRL
localparam integer PCPM_CNT_SNAPSHOT     = 0;
localparam integer PCPM_CNT_CLEAR        = 1;

// NCO_FLL
localparam integer PCPM_FLL_SHIFT_LSB    = 0;  // [4:0]
localparam integer PCPM_FLL_ENABLE       = 8;

// PN_CFG
localparam integer PCPM_PN_LEN_LSB       = 0;  // [4:0] LFSR length 2..31
localparam integer PCPM_PN_INVERT        = 8;
localparam integer PCPM_PN_ENABLE        = 9;
localparam integer PCPM_PN_ACQ_LSB       = 16; // [23:16] matching bits to sync

// PN_CTRL
localparam integer PCPM_PN_CLEAR         = 0;
localparam integer PCPM_PN_RESYNC        = 1;

// CAP_CFG
localparam integer PCPM_CAP_TAP_LSB      = 0;  // [3:0]
localparam integer PCPM_CAP_TRIG_LSB     = 8;  // [10:8]
localparam integer PCPM_CAP_POST_LSB     = 16; // [28:16] 0..4096

// CAP_CTRL
localparam integer PCPM_CAP_ARM          = 0;
localparam integer PCPM_CAP_TRIGGER      = 1;
localparam integer PCPM_CAP_STOP         = 2;

// Capture taps
localparam [3:0] PCPM_TAP_INPUT          = 4'd0;
localparam [3:0] PCPM_TAP_RSMP           = 4'd1;
localparam [3:0] PCPM_TAP_DEROT          = 4'd2;
localparam [3:0] PCPM_TAP_YON            = 4'd3;
localparam [3:0] PCPM_TAP_LOOP_ERR       = 4'd4;
localparam [3:0] PCPM_TAP_NCO_FREQ       = 4'd5;
localparam [3:0] PCPM_TAP_SYMBOLS        = 4'd6;

// Capture triggers
localparam [2:0] PCPM_TRIG_SOFTWARE      = 3'd0;
localparam [2:0] PCPM_TRIG_LOCK          = 3'd1;
localparam [2:0] PCPM_TRIG_LOSS          = 3'd2;
localparam [2:0] PCPM_TRIG_FRAME_LOCK    = 3'd3;
localparam [2:0] PCPM_TRIG_IMPULSE       = 3'd4;

// Capture states
localparam [1:0] PCPM_CAP_IDLE           = 2'd0;
localparam [1:0] PCPM_CAP_ARMED          = 2'd1;
localparam [1:0] PCPM_CAP_TRIGGERED      = 2'd2;
localparam [1:0] PCPM_CAP_DONE           = 2'd3;

// ----------------------------------------------------------------------------
// Reset values
// ----------------------------------------------------------------------------
localparam [31:0] PCPM_ID_VALUE          = 32'h5043_4D31;  // "PCM1"
localparam [31:0] PCPM_VERSION_VALUE     = 32'h0001_0000;
localparam [31:0] PCPM_R_CTRL            = 32'h0000_0000;
localparam [31:0] PCPM_R_IRQ_ENABLE      = 32'h0000_0000;
localparam [31:0] PCPM_R_COMMIT_TIMEOUT  = 32'h0001_0000;  // clocks
// RATE: [6:0] CIC factor 1..64, [9:8] half-band mode
localparam [31:0] PCPM_R_RATE            = 32'h0000_0001;
// FARROW_STEP: Q2.30 input samples per output sample, 1.25 = 5 to 4 sps
localparam [31:0] PCPM_R_FARROW_STEP     = 32'h5000_0000;
// INDEX: [1:0] index pair
localparam [31:0] PCPM_R_INDEX           = 32'h0000_0000;
// BIT_MAP: [2U+1:2U] dibit of symbol U, first bit in the upper position
localparam [31:0] PCPM_R_BIT_MAP         = 32'h0000_00E4;
// SYNC_PAT: pattern in the low SYNC_LEN bits, first bit most significant
localparam [31:0] PCPM_R_SYNC_PAT_LO     = 32'hFE6B_2840;
localparam [31:0] PCPM_R_SYNC_PAT_HI     = 32'h0000_0000;
// SYNC_CFG: [6:0] length 16..64, [13:8] tolerance, [19:16] checks,
// [27:24] flywheel misses
localparam [31:0] PCPM_R_SYNC_CFG        = 32'h0302_0220;
// FRAME_LEN: [15:0] bits from one sync start to the next, multiple of 8
localparam [31:0] PCPM_R_FRAME_LEN       = 32'h0000_0400;
// Shortest frame: the sync length plus this many bits
localparam integer PCPM_FRAME_MARGIN     = 40;
// TRELLIS: [6:0] traceback depth 32..96, [10:8] tentative depth 1..4
localparam [31:0] PCPM_R_TRELLIS         = 32'h0000_0240;
// IN_DC: [4:0] shift, 20 to 31 acting as 19, [8] enable
localparam [31:0] PCPM_R_IN_DC           = 32'h0000_010C;
// IN_AGC: [15:0] reference, [19:16] attack shift, [23:20] decay shift,
// [24] enable
localparam [31:0] PCPM_R_IN_AGC          = 32'h0166_2000;
// IN_IMP: [7:0] threshold multiple Q4.4, [15:8] hold, [23:16] maximum run,
// [24] enable
localparam [31:0] PCPM_R_IN_IMP          = 32'h0140_0430;
// IN_LOCKOUT: [15:0] detection lockout after a level step, samples
localparam [31:0] PCPM_R_IN_LOCKOUT      = 32'h0000_0400;
// NCO_FLL: [4:0] FLL gain shift, [8] FLL enable
localparam [31:0] PCPM_R_NCO_FLL         = 32'h0000_000C;
// PLL_ACQ, PLL_TRK, TIM_ACQ, TIM_TRK: [4:0] proportional shift,
// [12:8] integral shift
localparam [31:0] PCPM_R_PLL_ACQ         = 32'h0000_0902;
localparam [31:0] PCPM_R_PLL_TRK         = 32'h0000_1006;
localparam [31:0] PCPM_R_TIM_ACQ         = 32'h0000_0B03;
localparam [31:0] PCPM_R_TIM_TRK         = 32'h0000_0D05;
// ACQ_DWELL1: [15:0] coarse dwell per phase, [31:16] fine dwell (symbols)
localparam [31:0] PCPM_R_ACQ_DWELL1      = 32'h0080_00A0;
// ACQ_DWELL2: [15:0] PLL dwell, [31:16] verify window (symbols)
localparam [31:0] PCPM_R_ACQ_DWELL2      = 32'h0100_0100;
// ACQ_LOST: [15:0] lost timeout, [31:16] lost retry window (symbols)
localparam [31:0] PCPM_R_ACQ_LOST        = 32'h0040_05DC;
// LOCK_WIN: [3:0] carrier, [7:4] timing, [11:8] trellis window, log2 symbols
localparam [31:0] PCPM_R_LOCK_WIN        = 32'h0000_0666;
// LOCK_CAR, LOCK_TIM, LOCK_TRL: [15:0] lock threshold, [31:16] unlock threshold
localparam [31:0] PCPM_R_LOCK_CAR        = 32'h1000_2000;
localparam [31:0] PCPM_R_LOCK_TIM        = 32'h4000_3000;
localparam [31:0] PCPM_R_LOCK_TRL        = 32'h1000_2000;
// RESOLVER: [15:0] window (symbols), [31:16] switch margin
localparam [31:0] PCPM_R_RESOLVER        = 32'h4000_0040;
// FLL_SETTLE: [15:0] FLL settle time, symbols
localparam [31:0] PCPM_R_FLL_SETTLE      = 32'h0000_0020;
// ACQ_GRID: [15:0] coarse step, [31:16] fine step, 2^-16 cycle per symbol
localparam [31:0] PCPM_R_ACQ_GRID        = 32'h0042_0189;
// ACQ_SIDE: [15:0] verify side offset, 2^-16 cycle per symbol
localparam [31:0] PCPM_R_ACQ_SIDE        = 32'h0000_0106;
// ACQ_VERIFYn: [15:0] peak threshold, [31:16] resolver threshold, per pair
localparam [31:0] PCPM_R_ACQ_VERIFY0     = 32'h0140_0140;
localparam [31:0] PCPM_R_ACQ_VERIFY1     = 32'h0180_0200;
localparam [31:0] PCPM_R_ACQ_VERIFY2     = 32'h0300_0300;
// ACQ_HOLD: [3:0] loss level, sixteenths of the verify thresholds, [8] enable
localparam [31:0] PCPM_R_ACQ_HOLD        = 32'h0000_010A;
// IN_CLIP: [7:0] clipped-run length, samples on both rails, [8] enable
localparam [31:0] PCPM_R_IN_CLIP         = 32'h0000_0103;
// TIM_INFO: [0] information gate enable, [6:4] run setting, [10:8] reference shift,
// [12] timing step enable
localparam [31:0] PCPM_R_TIM_INFO        = 32'h0000_1321;
// QM_CFG: [4:0] Eb/N0 window, log2 symbols 8..16
localparam [31:0] PCPM_R_QM_CFG          = 32'h0000_000C;
// PN_CFG: [4:0] length, [8] invert, [9] enable, [23:16] bits to sync
localparam [31:0] PCPM_R_PN_CFG          = 32'h0020_000F;
// PN_TAPS: [30:0] feedback taps, bit i for stage i+1 (PN15: x^15 + x^14 + 1)
localparam [31:0] PCPM_R_PN_TAPS         = 32'h0000_6000;
// PN_LOSS: [15:0] window bits, [31:16] error threshold
localparam [31:0] PCPM_R_PN_LOSS         = 32'h0040_0400;
// CAP_CFG: [3:0] tap, [10:8] trigger, [28:16] post-trigger words
localparam [31:0] PCPM_R_CAP_CFG         = 32'h0800_0000;
