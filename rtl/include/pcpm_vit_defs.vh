// ============================================================================
// pcpm_vit_defs.vh : trellis widths and bounds
// ============================================================================

// ----------------------------------------------------------------------------
// Path metrics
// ----------------------------------------------------------------------------
localparam integer PCPM_VIT_PM_W      = 21;      // modulo path metric, search trellises
localparam integer PCPM_VIT_MAIN_PM_W = 22;      // modulo path metric, main trellis
localparam integer PCPM_VIT_SPREAD    = 786429;  // 3 * (2^18 - 1), alternating steps

// ----------------------------------------------------------------------------
// Survivor memory
// ----------------------------------------------------------------------------
localparam integer PCPM_VIT_DEC_W     = 32;      // 2 bits per state
localparam integer PCPM_VIT_RAM_DEPTH = 256;
localparam integer PCPM_VIT_RAM_AW    = 8;
localparam integer PCPM_VIT_TENT_COLS = 5;       // deepest tentative trace
