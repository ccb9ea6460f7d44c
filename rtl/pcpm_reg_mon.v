// ============================================================================
// pcpm_reg_mon.v : quality monitor and capture registers
// ============================================================================

`default_nettype none

module pcpm_reg_mon (
    input wire clk,
    input wire rst_n,
    input wire dp_rst_n,
    input wire reg_soft_rst,

    // Register access
    input  wire        reg_wr_en,
    input  wire [ 9:0] reg_wr_word,
    input  wire [31:0] reg_wr_data,
    input  wire [31:0] reg_wr_mask,
    input  wire        reg_rd_en,
    input  wire        reg_rd_late,
    input  wire [ 9:0] reg_rd_word,
    output reg         reg_mon_rd_hit,
    output reg         reg_mon_rd_only,
    output reg         reg_mon_rd_refused,
    output reg  [31:0] reg_mon_rd_data,
    output wire        reg_mon_cap_start,
    input  wire        reg_cap_advance,

    // Quality monitor
    output reg  [ 4:0] reg_qm_window,
    output reg         reg_qm_cfg_wr,
    output reg  [ 4:0] reg_pn_len,
    output wire        reg_pn_invert,
    output wire        reg_pn_enable,
    output reg  [ 7:0] reg_pn_acq_count,
    output wire [30:0] reg_pn_taps,
    output wire [15:0] reg_pn_window,
    output wire [15:0] reg_pn_threshold,
    output reg         reg_pn_cfg_wr,
    output reg         reg_pn_clear,
    output reg         reg_pn_resync,
    output wire        reg_pn_snapshot,
    input  wire [15:0] qm_ebn0,
    input  wire        qm_ebn0_valid,
    input  wire        qm_pn_sync,
    input  wire [31:0] qm_pn_bits_live,
    input  wire [47:0] qm_pn_bits_snap,
    input  wire [47:0] qm_pn_errs_snap,
    input  wire [31:0] qm_pn_loss_snap,

    // Capture
    output wire [ 3:0] reg_cap_tap,
    output wire [ 2:0] reg_cap_trig,
    output reg  [12:0] reg_cap_post,
    output reg         reg_cap_arm,
    output reg         reg_cap_trigger,
    output reg         reg_cap_stop,
    output wire [11:0] reg_cap_rd_addr,
    input  wire [ 1:0] cap_state,
    input  wire        cap_wrapped,
    input  wire [11:0] cap_oldest,
    input  wire [11:0] cap_trig_addr
);

  `include "pcpm_defs.vh"
  `include "pcpm_regs.vh"

  // ==========================================================================
  // Field widths and limits
  // ==========================================================================
  localparam integer WINDOW_W = 5;
  localparam integer PN_LEN_W = 5;
  localparam integer PN_ACQ_W = 8;
  localparam integer PN_TAPS_W = 31;
  localparam integer HALF_W = 16;
  localparam integer TAP_W = 4;
  localparam integer TRIG_W = 3;
  localparam integer POST_W = 13;
  localparam integer CAP_ADDR_W = 12;
  localparam integer CAP_STATE_W = 2;
  localparam integer EBN0_W = 16;
  localparam integer EBN0_VALID = 31;
  localparam integer CAP_WRAPPED = 4;
  localparam integer CAP_OLDEST_LSB = 16;
  localparam integer PN_LOSS_THR_LSB = 16;
  localparam integer PN_HIGH_W = 16;

  localparam [WINDOW_W-1:0] WINDOW_MIN = 5'd8;
  localparam [WINDOW_W-1:0] WINDOW_MAX = 5'd16;
  localparam [PN_LEN_W-1:0] PN_LEN_MIN = 5'd2;
  localparam [PN_ACQ_W-1:0] PN_ACQ_MIN = 8'd1;
  localparam [POST_W-1:0] POST_MAX = 13'd4096;

  // ==========================================================================
  // Write decode
  // ==========================================================================
  wire [          31:0] wr_bits = reg_wr_data & reg_wr_mask;
  wire                  wr_any_lane = |reg_wr_mask;

  wire                  wr_qm_cfg = reg_wr_en && reg_wr_word == PCPM_A_QM_CFG[11:2];
  wire                  wr_pn_cfg = reg_wr_en && reg_wr_word == PCPM_A_PN_CFG[11:2];
  wire                  wr_pn_taps = reg_wr_en && reg_wr_word == PCPM_A_PN_TAPS[11:2];
  wire                  wr_pn_loss = reg_wr_en && reg_wr_word == PCPM_A_PN_LOSS[11:2];
  wire                  wr_pn_ctrl = reg_wr_en && reg_wr_word == PCPM_A_PN_CTRL[11:2];
  wire                  wr_cap_cfg = reg_wr_en && reg_wr_word == PCPM_A_CAP_CFG[11:2];
  wire                  wr_cap_ctrl = reg_wr_en && reg_wr_word == PCPM_A_CAP_CTRL[11:2];
  wire                  wr_cap_addr = reg_wr_en && reg_wr_word == PCPM_A_CAP_ADDR[11:2];

  // ==========================================================================
  // Written values
  // ==========================================================================
  reg  [  WINDOW_W-1:0] mon_qm_window;
  reg  [  PN_LEN_W-1:0] mon_pn_len;
  reg                   mon_pn_invert;
  reg                   mon_pn_enable;
  reg  [  PN_ACQ_W-1:0] mon_pn_acq;
  reg  [ PN_TAPS_W-1:0] mon_pn_taps;
  reg  [          31:0] mon_pn_loss;
  reg  [     TAP_W-1:0] mon_cap_tap;
  reg  [    TRIG_W-1:0] mon_cap_trig;
  reg  [    POST_W-1:0] mon_cap_post;
  reg  [CAP_ADDR_W-1:0] mon_cap_addr;

  wire [          31:0] mon_qm_cfg_word = {{(32 - WINDOW_W) {1'b0}}, mon_qm_window};
  wire [          31:0] mon_pn_cfg_word;
  wire [          31:0] mon_pn_taps_word = {1'b0, mon_pn_taps};
  wire [          31:0] mon_cap_cfg_word;
  wire [          31:0] mon_cap_addr_word = {{(32 - CAP_ADDR_W) {1'b0}}, mon_cap_addr};

  assign mon_pn_cfg_word[PCPM_PN_LEN_LSB+:PN_LEN_W] = mon_pn_len;
  assign mon_pn_cfg_word[PCPM_PN_INVERT-1:PN_LEN_W] = {(PCPM_PN_INVERT - PN_LEN_W) {1'b0}};
  assign mon_pn_cfg_word[PCPM_PN_INVERT] = mon_pn_invert;
  assign mon_pn_cfg_word[PCPM_PN_ENABLE] = mon_pn_enable;
  assign mon_pn_cfg_word[PCPM_PN_ACQ_LSB-1:PCPM_PN_ENABLE+1] =
      {(PCPM_PN_ACQ_LSB - PCPM_PN_ENABLE - 1) {1'b0}};
  assign mon_pn_cfg_word[PCPM_PN_ACQ_LSB+:PN_ACQ_W] = mon_pn_acq;
  assign mon_pn_cfg_word[31:PCPM_PN_ACQ_LSB+PN_ACQ_W] = {(32 - PCPM_PN_ACQ_LSB - PN_ACQ_W) {1'b0}};

  assign mon_cap_cfg_word[PCPM_CAP_TAP_LSB+:TAP_W] = mon_cap_tap;
  assign mon_cap_cfg_word[PCPM_CAP_TRIG_LSB-1:TAP_W] = {(PCPM_CAP_TRIG_LSB - TAP_W) {1'b0}};
  assign mon_cap_cfg_word[PCPM_CAP_TRIG_LSB+:TRIG_W] = mon_cap_trig;
  assign mon_cap_cfg_word[PCPM_CAP_POST_LSB-1:PCPM_CAP_TRIG_LSB+TRIG_W] =
      {(PCPM_CAP_POST_LSB - PCPM_CAP_TRIG_LSB - TRIG_W) {1'b0}};
  assign mon_cap_cfg_word[PCPM_CAP_POST_LSB+:POST_W] = mon_cap_post;
  assign mon_cap_cfg_word[31:PCPM_CAP_POST_LSB+POST_W] = {(32 - PCPM_CAP_POST_LSB - POST_W) {1'b0}};

  // Written words after the byte strobes
  wire [31:0] next_qm_cfg = (mon_qm_cfg_word & ~reg_wr_mask) | wr_bits;
  wire [31:0] next_pn_cfg = (mon_pn_cfg_word & ~reg_wr_mask) | wr_bits;
  wire [31:0] next_pn_taps = (mon_pn_taps_word & ~reg_wr_mask) | wr_bits;
  wire [31:0] next_pn_loss = (mon_pn_loss & ~reg_wr_mask) | wr_bits;
  wire [31:0] next_cap_cfg = (mon_cap_cfg_word & ~reg_wr_mask) | wr_bits;
  wire [31:0] next_cap_addr = (mon_cap_addr_word & ~reg_wr_mask) | wr_bits;

  wire [WINDOW_W-1:0] next_window = next_qm_cfg[WINDOW_W-1:0];
  wire [PN_LEN_W-1:0] next_pn_len = next_pn_cfg[PCPM_PN_LEN_LSB+:PN_LEN_W];
  wire [PN_ACQ_W-1:0] next_pn_acq = next_pn_cfg[PCPM_PN_ACQ_LSB+:PN_ACQ_W];
  wire [POST_W-1:0] next_post = next_cap_cfg[PCPM_CAP_POST_LSB+:POST_W];

  // Values in use, clamped on the way in
  reg [WINDOW_W-1:0] clamp_window;
  reg [PN_LEN_W-1:0] clamp_pn_len;
  reg [PN_ACQ_W-1:0] clamp_pn_acq;
  reg [POST_W-1:0] clamp_post;

  always @(*) begin
    if (next_window < WINDOW_MIN) begin
      clamp_window = WINDOW_MIN;
    end else if (next_window > WINDOW_MAX) begin
      clamp_window = WINDOW_MAX;
    end else begin
      clamp_window = next_window;
    end

    if (next_pn_len < PN_LEN_MIN) begin
      clamp_pn_len = PN_LEN_MIN;
    end else begin
      clamp_pn_len = next_pn_len;
    end

    if (next_pn_acq < PN_ACQ_MIN) begin
      clamp_pn_acq = PN_ACQ_MIN;
    end else begin
      clamp_pn_acq = next_pn_acq;
    end

    if (next_post > POST_MAX) begin
      clamp_post = POST_MAX;
    end else begin
      clamp_post = next_post;
    end
  end

  // Quality monitor configuration
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_qm_window <= PCPM_R_QM_CFG[WINDOW_W-1:0];
      reg_qm_window <= PCPM_R_QM_CFG[WINDOW_W-1:0];
    end else if (wr_qm_cfg) begin
      mon_qm_window <= next_window;
      reg_qm_window <= clamp_window;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_pn_len       <= PCPM_R_PN_CFG[PCPM_PN_LEN_LSB+:PN_LEN_W];
      mon_pn_invert    <= PCPM_R_PN_CFG[PCPM_PN_INVERT];
      mon_pn_enable    <= PCPM_R_PN_CFG[PCPM_PN_ENABLE];
      mon_pn_acq       <= PCPM_R_PN_CFG[PCPM_PN_ACQ_LSB+:PN_ACQ_W];
      reg_pn_len       <= PCPM_R_PN_CFG[PCPM_PN_LEN_LSB+:PN_LEN_W];
      reg_pn_acq_count <= PCPM_R_PN_CFG[PCPM_PN_ACQ_LSB+:PN_ACQ_W];
    end else if (wr_pn_cfg) begin
      mon_pn_len       <= next_pn_len;
      mon_pn_invert    <= next_pn_cfg[PCPM_PN_INVERT];
      mon_pn_enable    <= next_pn_cfg[PCPM_PN_ENABLE];
      mon_pn_acq       <= next_pn_acq;
      reg_pn_len       <= clamp_pn_len;
      reg_pn_acq_count <= clamp_pn_acq;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_pn_taps <= PCPM_R_PN_TAPS[PN_TAPS_W-1:0];
    end else if (wr_pn_taps) begin
      mon_pn_taps <= next_pn_taps[PN_TAPS_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_pn_loss <= PCPM_R_PN_LOSS;
    end else if (wr_pn_loss) begin
      mon_pn_loss <= next_pn_loss;
    end
  end

  // Capture configuration and read address
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_cap_tap  <= PCPM_R_CAP_CFG[PCPM_CAP_TAP_LSB+:TAP_W];
      mon_cap_trig <= PCPM_R_CAP_CFG[PCPM_CAP_TRIG_LSB+:TRIG_W];
      mon_cap_post <= PCPM_R_CAP_CFG[PCPM_CAP_POST_LSB+:POST_W];
      reg_cap_post <= PCPM_R_CAP_CFG[PCPM_CAP_POST_LSB+:POST_W];
    end else if (wr_cap_cfg) begin
      mon_cap_tap  <= next_cap_cfg[PCPM_CAP_TAP_LSB+:TAP_W];
      mon_cap_trig <= next_cap_cfg[PCPM_CAP_TRIG_LSB+:TRIG_W];
      mon_cap_post <= next_post;
      reg_cap_post <= clamp_post;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_cap_addr <= {CAP_ADDR_W{1'b0}};
    end else if (wr_cap_addr) begin
      mon_cap_addr <= next_cap_addr[CAP_ADDR_W-1:0];
    end else if (reg_cap_advance) begin
      mon_cap_addr <= mon_cap_addr + 1'b1;
    end
  end

  assign reg_pn_invert    = mon_pn_invert;
  assign reg_pn_enable    = mon_pn_enable;
  assign reg_pn_taps      = mon_pn_taps;
  assign reg_pn_window    = mon_pn_loss[HALF_W-1:0];
  assign reg_pn_threshold = mon_pn_loss[PN_LOSS_THR_LSB+:HALF_W];
  assign reg_cap_tap      = mon_cap_tap;
  assign reg_cap_trig     = mon_cap_trig;
  assign reg_cap_rd_addr  = mon_cap_addr;

  // ==========================================================================
  // Pulses in cycle A+1
  // ==========================================================================
  // A configuration write with every strobe low changes nothing, so it sends
  // no pulse either.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_qm_cfg_wr   <= 1'b0;
      reg_pn_cfg_wr   <= 1'b0;
      reg_pn_clear    <= 1'b0;
      reg_pn_resync   <= 1'b0;
      reg_cap_arm     <= 1'b0;
      reg_cap_trigger <= 1'b0;
      reg_cap_stop    <= 1'b0;
    end else begin
      reg_qm_cfg_wr   <= wr_qm_cfg && wr_any_lane;
      reg_pn_cfg_wr   <= (wr_pn_cfg || wr_pn_taps || wr_pn_loss) && wr_any_lane;
      reg_pn_clear    <= wr_pn_ctrl && wr_bits[PCPM_PN_CLEAR];
      reg_pn_resync   <= wr_pn_ctrl && wr_bits[PCPM_PN_RESYNC];
      reg_cap_arm     <= wr_cap_ctrl && wr_bits[PCPM_CAP_ARM];
      reg_cap_trigger <= wr_cap_ctrl && wr_bits[PCPM_CAP_TRIGGER];
      reg_cap_stop    <= wr_cap_ctrl && wr_bits[PCPM_CAP_STOP];
    end
  end

  // ==========================================================================
  // Capture memory reads and PN snapshot
  // ==========================================================================
  // An ARM pulse in the setup cycle makes the capture ARMED at its end, and
  // a set SOFT_RST puts the datapath in reset one clock later, so either
  // refuses the read before the memory would see it.
  wire mon_cap_stopped = cap_state == PCPM_CAP_IDLE || cap_state == PCPM_CAP_DONE;
  // A read loaded in its access phase was set up in the chip reset, when the
  // datapath was in reset too, so it is refused like any read in reset.
  wire mon_cap_readable = mon_cap_stopped && dp_rst_n && !reg_soft_rst && !reg_cap_arm
                          && !reg_rd_late;

  assign reg_mon_cap_start = reg_rd_en && reg_rd_word == PCPM_A_CAP_DATA[11:2] && mon_cap_readable;
  assign reg_pn_snapshot   = reg_rd_en && reg_rd_word == PCPM_A_PN_BITS_LO[11:2];

  // ==========================================================================
  // Read decode
  // ==========================================================================
  always @(*) begin
    reg_mon_rd_hit     = 1'b1;
    reg_mon_rd_only    = 1'b0;
    reg_mon_rd_refused = 1'b0;
    reg_mon_rd_data    = 32'd0;
    case (reg_rd_word)
      PCPM_A_QM_CFG[11:2]: begin
        reg_mon_rd_data = mon_qm_cfg_word;
      end
      PCPM_A_QM_EBN0[11:2]: begin
        reg_mon_rd_only = 1'b1;
        reg_mon_rd_data[EBN0_W-1:0] = qm_ebn0;
        reg_mon_rd_data[EBN0_VALID] = qm_ebn0_valid;
      end
      PCPM_A_PN_CFG[11:2]: begin
        reg_mon_rd_data = mon_pn_cfg_word;
      end
      PCPM_A_PN_TAPS[11:2]: begin
        reg_mon_rd_data = mon_pn_taps_word;
      end
      PCPM_A_PN_LOSS[11:2]: begin
        reg_mon_rd_data = mon_pn_loss;
      end
      PCPM_A_PN_CTRL[11:2]: begin
        reg_mon_rd_data = 32'd0;
      end
      PCPM_A_PN_STATUS[11:2]: begin
        reg_mon_rd_only    = 1'b1;
        reg_mon_rd_data[0] = qm_pn_sync;
      end
      PCPM_A_PN_BITS_LO[11:2]: begin
        reg_mon_rd_only = 1'b1;
        reg_mon_rd_data = qm_pn_bits_live;
      end
      PCPM_A_PN_BITS_HI[11:2]: begin
        reg_mon_rd_only = 1'b1;
        reg_mon_rd_data[PN_HIGH_W-1:0] = qm_pn_bits_snap[47:32];
      end
      PCPM_A_PN_ERRS_LO[11:2]: begin
        reg_mon_rd_only = 1'b1;
        reg_mon_rd_data = qm_pn_errs_snap[31:0];
      end
      PCPM_A_PN_ERRS_HI[11:2]: begin
        reg_mon_rd_only = 1'b1;
        reg_mon_rd_data[PN_HIGH_W-1:0] = qm_pn_errs_snap[47:32];
      end
      PCPM_A_PN_SYNC_LOSS[11:2]: begin
        reg_mon_rd_only = 1'b1;
        reg_mon_rd_data = qm_pn_loss_snap;
      end
      PCPM_A_CAP_CFG[11:2]: begin
        reg_mon_rd_data = mon_cap_cfg_word;
      end
      PCPM_A_CAP_CTRL[11:2]: begin
        reg_mon_rd_data = 32'd0;
      end
      PCPM_A_CAP_STATUS[11:2]: begin
        reg_mon_rd_only = 1'b1;
        reg_mon_rd_data[CAP_STATE_W-1:0] = cap_state;
        reg_mon_rd_data[CAP_WRAPPED] = cap_wrapped;
        reg_mon_rd_data[CAP_OLDEST_LSB+:CAP_ADDR_W] = cap_oldest;
      end
      PCPM_A_CAP_TRIG_ADDR[11:2]: begin
        reg_mon_rd_only = 1'b1;
        reg_mon_rd_data[CAP_ADDR_W-1:0] = cap_trig_addr;
      end
      PCPM_A_CAP_ADDR[11:2]: begin
        reg_mon_rd_data = mon_cap_addr_word;
      end
      PCPM_A_CAP_DATA[11:2]: begin
        reg_mon_rd_only    = 1'b1;
        reg_mon_rd_refused = !mon_cap_readable;
      end
      default: begin
        reg_mon_rd_hit = 1'b0;
      end
    endcase
  end

  // PN_BITS_LO returns the live word that the snapshot copies, so the low
  // word of the bit snapshot is never read.
  wire reg_mon_unused = &{1'b0, qm_pn_bits_snap[31:0]};

  // Bits outside the fields are constant zero
  wire reg_mon_pad_unused = &{1'b0, next_qm_cfg[31:WINDOW_W], next_pn_taps[31],
                              next_cap_cfg[31:PCPM_CAP_POST_LSB+POST_W],
                              next_cap_cfg[PCPM_CAP_POST_LSB-1:PCPM_CAP_TRIG_LSB+TRIG_W],
                              next_cap_cfg[PCPM_CAP_TRIG_LSB-1:TAP_W],
                              next_cap_addr[31:CAP_ADDR_W]};

endmodule

`default_nettype wire
