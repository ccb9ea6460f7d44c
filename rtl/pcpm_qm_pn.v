// ============================================================================
// pcpm_qm_pn.v : PN bit-error tester with counters and snapshot
// ============================================================================

`default_nettype none

module pcpm_qm_pn (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        vit_sym_valid,
    input  wire [ 1:0] vit_sym,
    input  wire [ 7:0] reg_bit_map,
    input  wire [ 4:0] reg_pn_len,
    input  wire        reg_pn_invert,
    input  wire        reg_pn_enable,
    input  wire [ 7:0] reg_pn_acq,
    input  wire [30:0] reg_pn_taps,
    input  wire [15:0] reg_pn_window,
    input  wire [15:0] reg_pn_threshold,
    input  wire        reg_pn_cfg_wr,
    input  wire        reg_pn_clear,
    input  wire        reg_pn_resync,
    input  wire        reg_pn_snapshot,
    output reg         qm_pn_sync,
    output reg         qm_ev_pn_sync,
    output reg         qm_ev_pn_loss,
    output wire [31:0] qm_pn_bits_live,
    output reg  [47:0] qm_pn_bits_snap,
    output reg  [47:0] qm_pn_errs_snap,
    output reg  [31:0] qm_pn_loss_snap
);

  `include "pcpm_qm_defs.vh"

  localparam integer HW = PCPM_PN_LFSR_W;
  localparam integer BW = PCPM_PN_BITS_W;
  localparam integer LSW = PCPM_PN_LOSS_W;
  localparam integer RW = PCPM_PN_RUN_W;
  localparam integer WW = PCPM_PN_WIN_W;
  localparam integer LW = 5;

  integer          stage;

  // ==========================================================================
  // Configuration, registered
  // ==========================================================================
  reg     [HW-1:0] pn_taps;
  reg              pn_invert;
  reg     [RW-1:0] pn_acq;
  reg     [WW-1:0] pn_win_last;
  reg     [WW-1:0] pn_threshold;
  reg     [LW-1:0] pn_len;
  wire    [LW-1:0] pn_len_clamped;

  assign pn_len_clamped = (reg_pn_len < PCPM_PN_LEN_MIN) ? PCPM_PN_LEN_MIN : reg_pn_len;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_taps      <= {HW{1'b0}};
      pn_invert    <= 1'b0;
      pn_acq       <= {{(RW - 1) {1'b0}}, 1'b1};
      pn_win_last  <= {WW{1'b0}};
      pn_threshold <= {WW{1'b0}};
      pn_len       <= PCPM_PN_LEN_MIN;
    end else begin
      for (stage = 0; stage < HW; stage = stage + 1) begin
        pn_taps[stage] <= reg_pn_taps[stage] && (stage < pn_len_clamped);
      end
      pn_invert    <= reg_pn_invert;
      pn_acq       <= (reg_pn_acq == {RW{1'b0}}) ? {{(RW - 1) {1'b0}}, 1'b1} : reg_pn_acq;
      pn_win_last  <= (reg_pn_window == {WW{1'b0}}) ? {WW{1'b0}} : reg_pn_window - 1'b1;
      pn_threshold <= reg_pn_threshold;
      pn_len       <= pn_len_clamped;
    end
  end

  // ==========================================================================
  // Map and serialize
  // ==========================================================================
  // The upper bit of a dibit is compared in the clock after the symbol and
  // the lower bit in the clock after that.
  reg        pn_bit_valid_s1;
  reg        pn_bit_s1;
  reg        pn_low_pending;
  reg        pn_low_bit;
  wire [1:0] pn_dibit = reg_bit_map[2*vit_sym+:2];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_bit_valid_s1 <= 1'b0;
      pn_bit_s1       <= 1'b0;
      pn_low_pending  <= 1'b0;
      pn_low_bit      <= 1'b0;
    end else if (vit_sym_valid) begin
      pn_bit_valid_s1 <= 1'b1;
      pn_bit_s1       <= pn_dibit[1];
      pn_low_pending  <= 1'b1;
      pn_low_bit      <= pn_dibit[0];
    end else if (pn_low_pending) begin
      pn_bit_valid_s1 <= 1'b1;
      pn_bit_s1       <= pn_low_bit;
      pn_low_pending  <= 1'b0;
    end else begin
      pn_bit_valid_s1 <= 1'b0;
    end
  end

  // ==========================================================================
  // Compare and sync state
  // ==========================================================================
  reg  [HW-1:0] pn_hist;
  reg  [RW-1:0] pn_run;
  reg  [LW-1:0] pn_fill;
  reg  [WW-1:0] pn_win_bits;
  reg  [WW-1:0] pn_win_errs;
  reg           pn_count_bit_s2;
  reg           pn_count_err_s2;
  reg           pn_count_loss_s2;

  wire          pn_restart = reg_pn_cfg_wr || reg_pn_resync || !reg_pn_enable;
  wire          pn_expected = ^(pn_taps & pn_hist);
  wire          pn_received = pn_bit_s1 ^ pn_invert;
  wire          pn_mismatch = pn_received ^ pn_expected;
  wire [RW-1:0] pn_run_next = pn_run + 1'b1;
  wire [WW-1:0] pn_win_errs_next = pn_win_errs + {{(WW - 1) {1'b0}}, pn_mismatch};
  wire          pn_win_end = (pn_win_bits == pn_win_last);
  wire          pn_lose = pn_win_end && (pn_win_errs_next > pn_threshold);
  wire          pn_step = pn_bit_valid_s1 && !pn_restart;
  // A search counts matches only once it has shifted in a full LFSR length
  // of received bits, so that no expected bit is formed from the bits the
  // free-running generator left in the history.
  wire          pn_filled = (pn_fill >= pn_len);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_hist          <= {HW{1'b0}};
      pn_run           <= {RW{1'b0}};
      pn_fill          <= {LW{1'b0}};
      pn_win_bits      <= {WW{1'b0}};
      pn_win_errs      <= {WW{1'b0}};
      qm_pn_sync       <= 1'b0;
      qm_ev_pn_sync    <= 1'b0;
      qm_ev_pn_loss    <= 1'b0;
      pn_count_bit_s2  <= 1'b0;
      pn_count_err_s2  <= 1'b0;
      pn_count_loss_s2 <= 1'b0;
    end else begin
      qm_ev_pn_sync    <= 1'b0;
      qm_ev_pn_loss    <= 1'b0;
      pn_count_bit_s2  <= pn_step && qm_pn_sync;
      pn_count_err_s2  <= pn_step && qm_pn_sync && pn_mismatch;
      pn_count_loss_s2 <= pn_step && qm_pn_sync && pn_lose;

      if (pn_restart) begin
        qm_pn_sync <= 1'b0;
        pn_run     <= {RW{1'b0}};
        pn_fill    <= {LW{1'b0}};
      end else if (pn_step && !qm_pn_sync) begin
        pn_hist <= {pn_hist[HW-2:0], pn_received};
        if (!pn_filled) begin
          pn_fill <= pn_fill + 1'b1;
          pn_run  <= {RW{1'b0}};
        end else if (pn_mismatch) begin
          pn_run <= {RW{1'b0}};
        end else if (pn_run_next == pn_acq) begin
          pn_run        <= {RW{1'b0}};
          qm_pn_sync    <= 1'b1;
          qm_ev_pn_sync <= 1'b1;
          pn_win_bits   <= {WW{1'b0}};
          pn_win_errs   <= {WW{1'b0}};
        end else begin
          pn_run <= pn_run_next;
        end
      end else if (pn_step) begin
        pn_hist <= {pn_hist[HW-2:0], pn_expected};
        if (pn_win_end) begin
          pn_win_bits <= {WW{1'b0}};
          pn_win_errs <= {WW{1'b0}};
          if (pn_lose) begin
            qm_pn_sync    <= 1'b0;
            qm_ev_pn_loss <= 1'b1;
            pn_fill       <= {LW{1'b0}};
          end
        end else begin
          pn_win_bits <= pn_win_bits + 1'b1;
          pn_win_errs <= pn_win_errs_next;
        end
      end
    end
  end

  // ==========================================================================
  // Counters and snapshot
  // ==========================================================================
  reg [BW-1:0] pn_bits;
  reg [BW-1:0] pn_errs;
  reg [LSW-1:0] pn_losses;

  wire pn_bits_full = &pn_bits;
  wire pn_errs_full = &pn_errs;
  wire pn_losses_full = &pn_losses;

  assign qm_pn_bits_live = pn_bits[31:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_bits   <= {BW{1'b0}};
      pn_errs   <= {BW{1'b0}};
      pn_losses <= {LSW{1'b0}};
    end else if (reg_pn_clear) begin
      pn_bits   <= {{(BW - 1) {1'b0}}, pn_count_bit_s2};
      pn_errs   <= {{(BW - 1) {1'b0}}, pn_count_err_s2};
      pn_losses <= {{(LSW - 1) {1'b0}}, pn_count_loss_s2};
    end else begin
      if (pn_count_bit_s2 && !pn_bits_full) pn_bits <= pn_bits + 1'b1;
      if (pn_count_err_s2 && !pn_errs_full) pn_errs <= pn_errs + 1'b1;
      if (pn_count_loss_s2 && !pn_losses_full) pn_losses <= pn_losses + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qm_pn_bits_snap <= {BW{1'b0}};
      qm_pn_errs_snap <= {BW{1'b0}};
      qm_pn_loss_snap <= {LSW{1'b0}};
    end else if (reg_pn_snapshot) begin
      qm_pn_bits_snap <= pn_bits;
      qm_pn_errs_snap <= pn_errs;
      qm_pn_loss_snap <= pn_losses;
    end
  end

endmodule

`default_nettype wire
