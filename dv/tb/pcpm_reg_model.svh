// ============================================================================
// pcpm_reg_model.svh : register model with reset values and access types
// ============================================================================

typedef enum {
  PCPM_RO,      // read only, a write answers pslverr
  PCPM_RW,      // read and write
  PCPM_W1C,     // write one to clear
  PCPM_W1S,     // write one to start, reads the pending state
  PCPM_WO       // write only, reads zero
} pcpm_access_e;

class pcpm_reg;

  string        name;
  bit [11:0]    addr;
  pcpm_access_e access;
  bit [31:0]    reset_value;
  bit [31:0]    mask;           // implemented bits
  bit [31:0]    pulse_mask;     // written ones act once and read zero
  bit           shadowed;
  bit           live;           // set by hardware, read value not predicted
  bit           read_acts;      // a read has an effect of its own
  bit [31:0]    value;          // written value, the shadow copy if shadowed
  bit [31:0]    active;         // value in use after a commit

  function new(string name, bit [11:0] addr, pcpm_access_e access, bit [31:0] reset_value,
               bit [31:0] mask, bit shadowed, bit live, bit [31:0] pulse_mask);
    this.name        = name;
    this.addr        = addr;
    this.access      = access;
    this.reset_value = reset_value;
    this.mask        = mask;
    this.shadowed    = shadowed;
    this.live        = live;
    this.pulse_mask  = pulse_mask;
    reset();
  endfunction

  function void reset();
    value  = reset_value;
    active = reset_value;
  endfunction

endclass

class pcpm_reg_model;

  pcpm_reg regs[$];
  pcpm_reg by_addr[bit [11:0]];

  function new();
    build();
  endfunction

  function void add(string name, bit [11:0] addr, pcpm_access_e access, bit [31:0] reset_value,
                    bit [31:0] mask, bit shadowed = 0, bit live = 0, bit [31:0] pulse_mask = 0);
    pcpm_reg entry = new(name, addr, access, reset_value, mask, shadowed, live, pulse_mask);
    regs.push_back(entry);
    by_addr[addr] = entry;
  endfunction

  // ==========================================================================
  // Register map
  // ==========================================================================
  //                                                     reset                  mask           shd live pulse
  function void build();
    // Control and status
    add("ID",             PCPM_A_ID,             PCPM_RO,  PCPM_ID_VALUE,         32'hFFFF_FFFF);
    add("VERSION",        PCPM_A_VERSION,        PCPM_RO,  PCPM_VERSION_VALUE,    32'hFFFF_FFFF);
    add("CTRL",           PCPM_A_CTRL,           PCPM_RW,  32'h0,                 32'h0000_0007, 0, 0, 32'h4);
    add("COMMIT",         PCPM_A_COMMIT,         PCPM_W1S, 32'h0,                 32'h0000_0001, 0, 1);
    add("STATUS",         PCPM_A_STATUS,         PCPM_RO,  32'h0,                 32'h0001_FFFF, 0, 1);
    add("IRQ_STATUS",     PCPM_A_IRQ_STATUS,     PCPM_W1C, 32'h0,                 32'h0000_0FFF, 0, 1);
    add("IRQ_ENABLE",     PCPM_A_IRQ_ENABLE,     PCPM_RW,  32'h0,                 32'h0000_0FFF);
    add("COMMIT_TIMEOUT", PCPM_A_COMMIT_TIMEOUT, PCPM_RW,  PCPM_R_COMMIT_TIMEOUT, 32'hFFFF_FFFF);

    // Shadowed configuration
    add("RATE",           PCPM_A_RATE,           PCPM_RW,  PCPM_R_RATE,           32'h0000_037F, 1);
    add("FARROW_STEP",    PCPM_A_FARROW_STEP,    PCPM_RW,  PCPM_R_FARROW_STEP,    32'hFFFF_FFFF, 1);
    add("INDEX",          PCPM_A_INDEX,          PCPM_RW,  PCPM_R_INDEX,          32'h0000_0003, 1);
    add("BIT_MAP",        PCPM_A_BIT_MAP,        PCPM_RW,  PCPM_R_BIT_MAP,        32'h0000_00FF, 1);
    add("SYNC_PAT_LO",    PCPM_A_SYNC_PAT_LO,    PCPM_RW,  PCPM_R_SYNC_PAT_LO,    32'hFFFF_FFFF, 1);
    add("SYNC_PAT_HI",    PCPM_A_SYNC_PAT_HI,    PCPM_RW,  PCPM_R_SYNC_PAT_HI,    32'hFFFF_FFFF, 1);
    add("SYNC_CFG",       PCPM_A_SYNC_CFG,       PCPM_RW,  PCPM_R_SYNC_CFG,       32'h0F0F_3F7F, 1);
    add("FRAME_LEN",      PCPM_A_FRAME_LEN,      PCPM_RW,  PCPM_R_FRAME_LEN,      32'h0000_FFFF, 1);
    add("TRELLIS",        PCPM_A_TRELLIS,        PCPM_RW,  PCPM_R_TRELLIS,        32'h0000_077F, 1);

    // Direct configuration
    add("IN_DC",          PCPM_A_IN_DC,          PCPM_RW,  PCPM_R_IN_DC,          32'h0000_011F);
    add("IN_AGC",         PCPM_A_IN_AGC,         PCPM_RW,  PCPM_R_IN_AGC,         32'h01FF_FFFF);
    add("IN_IMP",         PCPM_A_IN_IMP,         PCPM_RW,  PCPM_R_IN_IMP,         32'h01FF_FFFF);
    add("IN_LOCKOUT",     PCPM_A_IN_LOCKOUT,     PCPM_RW,  PCPM_R_IN_LOCKOUT,     32'h0000_FFFF);
    add("NCO_FLL",        PCPM_A_NCO_FLL,        PCPM_RW,  PCPM_R_NCO_FLL,        32'h0000_011F);
    add("PLL_ACQ",        PCPM_A_PLL_ACQ,        PCPM_RW,  PCPM_R_PLL_ACQ,        32'h0000_1F1F);
    add("PLL_TRK",        PCPM_A_PLL_TRK,        PCPM_RW,  PCPM_R_PLL_TRK,        32'h0000_1F1F);
    add("TIM_ACQ",        PCPM_A_TIM_ACQ,        PCPM_RW,  PCPM_R_TIM_ACQ,        32'h0000_1F1F);
    add("TIM_TRK",        PCPM_A_TIM_TRK,        PCPM_RW,  PCPM_R_TIM_TRK,        32'h0000_1F1F);
    add("ACQ_DWELL1",     PCPM_A_ACQ_DWELL1,     PCPM_RW,  PCPM_R_ACQ_DWELL1,     32'hFFFF_FFFF);
    add("ACQ_DWELL2",     PCPM_A_ACQ_DWELL2,     PCPM_RW,  PCPM_R_ACQ_DWELL2,     32'hFFFF_FFFF);
    add("ACQ_LOST",       PCPM_A_ACQ_LOST,       PCPM_RW,  PCPM_R_ACQ_LOST,       32'hFFFF_FFFF);
    add("LOCK_WIN",       PCPM_A_LOCK_WIN,       PCPM_RW,  PCPM_R_LOCK_WIN,       32'h0000_0FFF);
    add("LOCK_CAR",       PCPM_A_LOCK_CAR,       PCPM_RW,  PCPM_R_LOCK_CAR,       32'hFFFF_FFFF);
    add("LOCK_TIM",       PCPM_A_LOCK_TIM,       PCPM_RW,  PCPM_R_LOCK_TIM,       32'hFFFF_FFFF);
    add("LOCK_TRL",       PCPM_A_LOCK_TRL,       PCPM_RW,  PCPM_R_LOCK_TRL,       32'hFFFF_FFFF);
    add("RESOLVER",       PCPM_A_RESOLVER,       PCPM_RW,  PCPM_R_RESOLVER,       32'hFFFF_FFFF);
    add("FLL_SETTLE",     PCPM_A_FLL_SETTLE,     PCPM_RW,  PCPM_R_FLL_SETTLE,     32'h0000_FFFF);

    // Acquisition settings
    add("ACQ_GRID",       PCPM_A_ACQ_GRID,       PCPM_RW,  PCPM_R_ACQ_GRID,       32'hFFFF_FFFF);
    add("ACQ_SIDE",       PCPM_A_ACQ_SIDE,       PCPM_RW,  PCPM_R_ACQ_SIDE,       32'h0000_FFFF);
    add("ACQ_VERIFY0",    PCPM_A_ACQ_VERIFY0,    PCPM_RW,  PCPM_R_ACQ_VERIFY0,    32'hFFFF_FFFF);
    add("ACQ_VERIFY1",    PCPM_A_ACQ_VERIFY1,    PCPM_RW,  PCPM_R_ACQ_VERIFY1,    32'hFFFF_FFFF);
    add("ACQ_VERIFY2",    PCPM_A_ACQ_VERIFY2,    PCPM_RW,  PCPM_R_ACQ_VERIFY2,    32'hFFFF_FFFF);
    add("ACQ_HOLD",       PCPM_A_ACQ_HOLD,       PCPM_RW,  PCPM_R_ACQ_HOLD,       32'h0000_010F);
    add("IN_CLIP",        PCPM_A_IN_CLIP,        PCPM_RW,  PCPM_R_IN_CLIP,        32'h0000_01FF);

    // Measurements
    add("NCO_FREQ",       PCPM_A_NCO_FREQ,       PCPM_RO,  32'h0,                 32'hFFFF_FFFF, 0, 1);
    add("AGC_GAIN",       PCPM_A_AGC_GAIN,       PCPM_RO,  32'h0000_1000,         32'h0000_FFFF, 0, 1);
    add("TIMING_INT",     PCPM_A_TIMING_INT,     PCPM_RO,  32'h0,                 32'hFFFF_FFFF, 0, 1);
    add("RES_MARGIN",     PCPM_A_RES_MARGIN,     PCPM_RO,  32'h0,                 32'h80FF_FFFF, 0, 1);
    add("DC_EST",         PCPM_A_DC_EST,         PCPM_RO,  32'h0,                 32'hFFFF_FFFF, 0, 1);

    // Counter snapshots, zero until the first SNAPSHOT
    add("CNT_CTRL",       PCPM_A_CNT_CTRL,       PCPM_WO,  32'h0,                 32'h0000_0003, 0, 0, 32'h3);
    add("CNT_IMPULSE",    PCPM_A_CNT_IMPULSE,    PCPM_RO,  32'h0,                 32'hFFFF_FFFF);
    add("CNT_BLANKED",    PCPM_A_CNT_BLANKED,    PCPM_RO,  32'h0,                 32'hFFFF_FFFF);
    add("CNT_DROP_BYTES", PCPM_A_CNT_DROP_BYTES, PCPM_RO,  32'h0,                 32'hFFFF_FFFF);
    add("CNT_TRUNC",      PCPM_A_CNT_TRUNC,      PCPM_RO,  32'h0,                 32'hFFFF_FFFF);
    add("CNT_FRAMES",     PCPM_A_CNT_FRAMES,     PCPM_RO,  32'h0,                 32'hFFFF_FFFF);
    add("CNT_LOSS",       PCPM_A_CNT_LOSS,       PCPM_RO,  32'h0,                 32'hFFFF_FFFF);
    add("CNT_MF_OVERRUN", PCPM_A_CNT_MF_OVERRUN, PCPM_RO,  32'h0,                 32'hFFFF_FFFF);
    add("CNT_SYNC_ERR",   PCPM_A_CNT_SYNC_ERR,   PCPM_RO,  32'h0,                 32'hFFFF_FFFF);

    // Quality monitor, idle without PN data and out of TRACK
    add("QM_CFG",         PCPM_A_QM_CFG,         PCPM_RW,  PCPM_R_QM_CFG,         32'h0000_001F);
    add("QM_EBN0",        PCPM_A_QM_EBN0,        PCPM_RO,  32'h0,                 32'h8000_FFFF);
    add("PN_CFG",         PCPM_A_PN_CFG,         PCPM_RW,  PCPM_R_PN_CFG,         32'h00FF_031F);
    add("PN_TAPS",        PCPM_A_PN_TAPS,        PCPM_RW,  PCPM_R_PN_TAPS,        32'h7FFF_FFFF);
    add("PN_LOSS",        PCPM_A_PN_LOSS,        PCPM_RW,  PCPM_R_PN_LOSS,        32'hFFFF_FFFF);
    add("PN_CTRL",        PCPM_A_PN_CTRL,        PCPM_WO,  32'h0,                 32'h0000_0003, 0, 0, 32'h3);
    add("PN_STATUS",      PCPM_A_PN_STATUS,      PCPM_RO,  32'h0,                 32'h0000_0001);
    add("PN_BITS_LO",     PCPM_A_PN_BITS_LO,     PCPM_RO,  32'h0,                 32'hFFFF_FFFF);
    add("PN_BITS_HI",     PCPM_A_PN_BITS_HI,     PCPM_RO,  32'h0,                 32'h0000_FFFF);
    add("PN_ERRS_LO",     PCPM_A_PN_ERRS_LO,     PCPM_RO,  32'h0,                 32'hFFFF_FFFF);
    add("PN_ERRS_HI",     PCPM_A_PN_ERRS_HI,     PCPM_RO,  32'h0,                 32'h0000_FFFF);
    add("PN_SYNC_LOSS",   PCPM_A_PN_SYNC_LOSS,   PCPM_RO,  32'h0,                 32'hFFFF_FFFF);

    // Capture memory, IDLE until armed
    add("CAP_CFG",        PCPM_A_CAP_CFG,        PCPM_RW,  PCPM_R_CAP_CFG,        32'h1FFF_070F);
    add("CAP_CTRL",       PCPM_A_CAP_CTRL,       PCPM_WO,  32'h0,                 32'h0000_0007, 0, 0, 32'h7);
    add("CAP_STATUS",     PCPM_A_CAP_STATUS,     PCPM_RO,  32'h0,                 32'h0FFF_0013);
    add("CAP_TRIG_ADDR",  PCPM_A_CAP_TRIG_ADDR,  PCPM_RO,  32'h0,                 32'h0000_0FFF);
    add("CAP_ADDR",       PCPM_A_CAP_ADDR,       PCPM_RW,  32'h0,                 32'h0000_0FFF);
    add("CAP_DATA",       PCPM_A_CAP_DATA,       PCPM_RO,  32'h0,                 32'hFFFF_FFFF, 0, 1);
    by_addr[PCPM_A_CAP_DATA].read_acts = 1;
  endfunction

  // ==========================================================================
  // Queries
  // ==========================================================================
  function void reset();
    foreach (regs[r]) regs[r].reset();
  endfunction

  // paddr[1:0] select nothing
  function pcpm_reg get(bit [11:0] addr);
    bit [11:0] word = {addr[11:2], 2'b00};
    return by_addr.exists(word) ? by_addr[word] : null;
  endfunction

  function bit is_mapped(bit [11:0] addr);
    return get(addr) != null;
  endfunction

  // Reads that the generic map tests leave out: a CAP_DATA read moves
  // CAP_ADDR on
  function bit read_acts(bit [11:0] addr);
    pcpm_reg entry = get(addr);
    return entry != null && entry.read_acts;
  endfunction

  function bit writable(bit [11:0] addr);
    pcpm_reg entry = get(addr);
    return entry != null && entry.access != PCPM_RO;
  endfunction

  function string name_of(bit [11:0] addr);
    pcpm_reg entry = get(addr);
    return (entry != null) ? entry.name : $sformatf("0x%03x", addr);
  endfunction

  static function bit [31:0] strobe_mask(bit [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // Bits whose read value the model knows
  function bit [31:0] compare_mask(bit [11:0] addr);
    pcpm_reg entry = get(addr);
    if (entry == null || entry.live) return 32'h0;
    return 32'hFFFF_FFFF;
  endfunction

  function bit [31:0] predict_read(bit [11:0] addr);
    pcpm_reg entry = get(addr);
    if (entry == null || entry.access == PCPM_WO) return 32'h0;
    return entry.value & entry.mask & ~entry.pulse_mask;
  endfunction

  function void predict_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    pcpm_reg   entry = get(addr);
    bit [31:0] lanes = strobe_mask(strb);
    if (entry == null) return;
    case (entry.access)
      PCPM_RW:  entry.value = (entry.value & ~lanes) | (data & lanes & entry.mask);
      PCPM_W1C: entry.value = entry.value & ~(data & lanes & entry.mask);
      default:  ;
    endcase
    if (!entry.shadowed) entry.active = entry.value;
  endfunction

  function void commit();
    foreach (regs[r]) regs[r].active = regs[r].value;
  endfunction

endclass
