// ============================================================================
// pcpm_vit_defs.vh : trellis widths and bounds
// ============================================================================

// ----------------------------------------------------------------------------
// Path metrics
// ----------------------------------------------------------------------------
localparam integer PCPM_VIT_PM_W      = 21;      // modulo path metric
localparam integer PCPM_VIT_SPREAD    = 786429;  // 3 * (2^18 - 1)

// ----------------------------------------------------------------------------
// Survivor memory
// ----------------------------------------------------------------------------
localparam integer PCPM_VIT_DEC_W     = 32;      // 2 bits per state
localparam integer PCPM_VIT_RAM_DEPTH = 256;
localparam integer PCPM_VIT_RAM_AW    = 8;
localparam integer PCPM_VIT_TENT_COLS = 5;       // deepest tentative trace
