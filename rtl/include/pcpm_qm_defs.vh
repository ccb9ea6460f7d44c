// ============================================================================
// pcpm_qm_defs.vh : quality monitor widths and limits
// ============================================================================

// ----------------------------------------------------------------------------
// Eb/N0 estimator
// ----------------------------------------------------------------------------
localparam integer PCPM_QM_PART_W    = 16;     // Y_on part after the shift by 2
localparam integer PCPM_QM_SQ_W      = 31;     // square of one part
localparam integer PCPM_QM_S1_W      = 32;     // sum of Re, signed
localparam integer PCPM_QM_QLO_W     = 24;     // low part of the sum of Im^2
localparam integer PCPM_QM_QHI_W     = 23;     // high part of the sum of Im^2
localparam integer PCPM_QM_Q_W       = 47;
localparam integer PCPM_QM_COUNT_W   = 16;     // symbols in a window, less one
localparam integer PCPM_QM_K_W       = 5;
localparam [4:0] PCPM_QM_K_MIN       = 5'd8;
localparam [4:0] PCPM_QM_K_MAX       = 5'd16;
localparam integer PCPM_QM_MANT_W    = 6;      // log2 table address
localparam integer PCPM_QM_LOG_W     = 16;     // log2 values, 1/256 units
localparam integer PCPM_QM_EBN0_W    = 16;     // signed Q8.8 dB
localparam [15:0] PCPM_QM_DB_PER_LOG2 = 16'd12330;  // 10 log10(2), Q2.12
localparam integer PCPM_QM_DB_SHIFT  = 12;

// ----------------------------------------------------------------------------
// PN tester
// ----------------------------------------------------------------------------
localparam integer PCPM_PN_LFSR_W    = 31;
localparam integer PCPM_PN_BITS_W    = 48;     // bit and error counters
localparam integer PCPM_PN_LOSS_W    = 32;     // sync-loss counter
localparam integer PCPM_PN_RUN_W     = 8;
localparam integer PCPM_PN_WIN_W     = 16;
localparam [4:0] PCPM_PN_LEN_MIN     = 5'd2;
