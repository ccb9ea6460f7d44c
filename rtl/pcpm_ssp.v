// ============================================================================
// pcpm_ssp.v : state-space partition and branch metrics
// ============================================================================

`default_nettype none

module pcpm_ssp (
    input  wire          clk,
    input  wire          rst_n,
    input  wire [   1:0] reg_index_pair,
    input  wire          mf_valid,
    input  wire          mf_hyp,
    input  wire [   1:0] mf_prev_sym,
    input  wire          mf_last,
    input  wire [   7:0] mf_sym_id,
    input  wire [  71:0] mf_corr_re,
    input  wire [  71:0] mf_corr_im,
    input  wire          mf_sym_blank,
    input  wire          mf_dec_valid,
    // verilator lint_off UNUSEDSIGNAL
    input  wire [   7:0] mf_dec_sym_id,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [   3:0] mf_dec_phase,
    input  wire [   3:0] mf_dec_pair,
    input  wire [  17:0] mf_dec_on_re,
    input  wire [  17:0] mf_dec_on_im,
    input  wire [  17:0] mf_dec_early_re,
    input  wire [  17:0] mf_dec_early_im,
    input  wire [  17:0] mf_dec_late_re,
    input  wire [  17:0] mf_dec_late_im,
    input  wire          mf_dec_blank,
    input  wire [  63:0] vit_surv_phase_a,
    input  wire [  63:0] vit_surv_phase_b,
    input  wire          vit_acs_done,
    input  wire          vit_acs_hyp,
    input  wire          sync_hyp_sel,
    input  wire          srch_rot_bank,
    output reg           ssp_bm_valid,
    output reg           ssp_bm_hyp,
    output reg  [   7:0] ssp_bm_sym_id,
    output reg  [1151:0] ssp_bm,
    output wire          ssp_dec_valid,
    output wire [   3:0] ssp_dec_pair,
    output wire [  17:0] ssp_yon_re,
    output wire [  17:0] ssp_yon_im,
    output wire [  17:0] ssp_ye_re,
    output wire [  17:0] ssp_ye_im,
    output wire [  17:0] ssp_yl_re,
    output wire [  17:0] ssp_yl_im,
    output wire          ssp_dec_blank,
    output reg           ssp_srch_valid,
    output reg           ssp_rot_valid,
    output reg  [   7:0] ssp_rot_sym_id,
    output reg           ssp_rot_blank,
    output wire [1151:0] ssp_rot_re,
    output wire [1151:0] ssp_rot_im
);

  `include "pcpm_defs.vh"

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam integer CW = PCPM_CORR_W;
  localparam integer BW = PCPM_BM_W;
  localparam integer ROT_LAT = 6;
  localparam integer DEC_LAT = 10;
  localparam integer BANK_W = 64 * CW;  // {a, u, label} per hypothesis

  // ==========================================================================
  // Input register
  // ==========================================================================
  reg            ssp_beat_valid_s0;
  reg            ssp_beat_hyp_s0;
  reg [     1:0] ssp_beat_prev_s0;
  reg            ssp_beat_last_s0;
  reg [     7:0] ssp_beat_sym_s0;
  reg            ssp_beat_blank_s0;
  reg [4*CW-1:0] ssp_beat_re_s0;
  reg [4*CW-1:0] ssp_beat_im_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ssp_beat_valid_s0 <= 1'b0;
    end else begin
      ssp_beat_valid_s0 <= mf_valid;
    end
  end

  always @(posedge clk) begin
    ssp_beat_hyp_s0 <= mf_hyp;
    ssp_beat_prev_s0 <= mf_prev_sym;
    ssp_beat_last_s0 <= mf_last;
    ssp_beat_sym_s0 <= mf_sym_id;
    ssp_beat_blank_s0 <= mf_sym_blank;
    ssp_beat_re_s0 <= mf_corr_re;
    ssp_beat_im_s0 <= mf_corr_im;
  end

  // ==========================================================================
  // Label rotations, one rotator per symbol U(n)
  // ==========================================================================
  wire [     3:0] ssp_lane_valid;
  wire [4*CW-1:0] ssp_lane_re    [0:3];
  wire [4*CW-1:0] ssp_lane_im    [0:3];

  genvar gu;
  generate
    for (gu = 0; gu < 4; gu = gu + 1) begin : g_rot
      pcpm_ssp_rot u_rot (
          .clk          (clk),
          .rst_n        (rst_n),
          .rot_in_valid (ssp_beat_valid_s0),
          .rot_in_re    (ssp_beat_re_s0[CW*gu+:CW]),
          .rot_in_im    (ssp_beat_im_s0[CW*gu+:CW]),
          .rot_out_valid(ssp_lane_valid[gu]),
          .rot_out_re   (ssp_lane_re[gu]),
          .rot_out_im   (ssp_lane_im[gu])
      );
    end
  endgenerate

  // tags beside the rotators
  localparam integer TAG_W = 13;

  reg [TAG_W*ROT_LAT-1:0] ssp_beat_tag_pipe;

  always @(posedge clk) begin
    ssp_beat_tag_pipe <= {
      ssp_beat_tag_pipe[TAG_W*(ROT_LAT-1)-1:0],
      ssp_beat_last_s0,
      ssp_beat_hyp_s0,
      ssp_beat_prev_s0,
      ssp_beat_sym_s0,
      ssp_beat_blank_s0
    };
  end

  wire                 ssp_rot_last = ssp_beat_tag_pipe[TAG_W*ROT_LAT-1];
  wire                 ssp_rot_hyp = ssp_beat_tag_pipe[TAG_W*ROT_LAT-2];
  wire    [       1:0] ssp_rot_prev = ssp_beat_tag_pipe[TAG_W*ROT_LAT-3-:2];
  wire    [       7:0] ssp_rot_sym = ssp_beat_tag_pipe[TAG_W*ROT_LAT-5-:8];
  wire                 ssp_rot_mark = ssp_beat_tag_pipe[TAG_W*ROT_LAT-13];
  wire                 ssp_rot_write = &ssp_lane_valid;

  // ==========================================================================
  // Rotated correlation banks
  // ==========================================================================
  reg     [BANK_W-1:0] ssp_bank_re_a;
  reg     [BANK_W-1:0] ssp_bank_im_a;
  reg     [BANK_W-1:0] ssp_bank_re_b;
  reg     [BANK_W-1:0] ssp_bank_im_b;
  reg     [       7:0] ssp_bank_sym_a;
  reg     [       7:0] ssp_bank_sym_b;

  integer              u;
  integer              l;

  always @(posedge clk) begin
    if (ssp_rot_write) begin
      for (u = 0; u < 4; u = u + 1) begin
        for (l = 0; l < 4; l = l + 1) begin
          if (ssp_rot_hyp) begin
            ssp_bank_re_b[CW*(16*ssp_rot_prev+4*u+l)+:CW] <= ssp_lane_re[u][CW*l+:CW];
            ssp_bank_im_b[CW*(16*ssp_rot_prev+4*u+l)+:CW] <= ssp_lane_im[u][CW*l+:CW];
          end else begin
            ssp_bank_re_a[CW*(16*ssp_rot_prev+4*u+l)+:CW] <= ssp_lane_re[u][CW*l+:CW];
            ssp_bank_im_a[CW*(16*ssp_rot_prev+4*u+l)+:CW] <= ssp_lane_im[u][CW*l+:CW];
          end
        end
      end
      if (ssp_rot_hyp) begin
        ssp_bank_sym_b <= ssp_rot_sym;
      end else begin
        ssp_bank_sym_a <= ssp_rot_sym;
      end
    end
  end

  // ==========================================================================
  // Issue control
  // ==========================================================================
  // A hypothesis is issued once its four beats are banked and the trellis
  // has returned the survivor phases of its previous symbol.
  reg  [3:0] ssp_bank_mask_a;
  reg  [3:0] ssp_bank_mask_b;
  reg        ssp_phase_pend_a;
  reg        ssp_phase_pend_b;

  wire       ssp_ready_a = (&ssp_bank_mask_a) & ~ssp_phase_pend_a;
  wire       ssp_ready_b = (&ssp_bank_mask_b) & ~ssp_phase_pend_b;
  wire       ssp_issue_b = sync_hyp_sel ? ssp_ready_b : (ssp_ready_b & ~ssp_ready_a);
  wire       ssp_issue_a = sync_hyp_sel ? (ssp_ready_a & ~ssp_ready_b) : ssp_ready_a;
  wire       ssp_issue = ssp_issue_a | ssp_issue_b;
  wire [3:0] ssp_write_bit = 4'b0001 << ssp_rot_prev;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ssp_bank_mask_a  <= 4'd0;
      ssp_bank_mask_b  <= 4'd0;
      ssp_phase_pend_a <= 1'b0;
      ssp_phase_pend_b <= 1'b0;
    end else begin
      ssp_bank_mask_a <= (ssp_issue_a ? 4'd0 : ssp_bank_mask_a) | ((ssp_rot_write & ~ssp_rot_hyp) ? ssp_write_bit : 4'd0);
      ssp_bank_mask_b <= (ssp_issue_b ? 4'd0 : ssp_bank_mask_b) | ((ssp_rot_write & ssp_rot_hyp) ? ssp_write_bit : 4'd0);
      if (ssp_issue_a) begin
        ssp_phase_pend_a <= 1'b1;
      end else if (vit_acs_done & ~vit_acs_hyp) begin
        ssp_phase_pend_a <= 1'b0;
      end
      if (ssp_issue_b) begin
        ssp_phase_pend_b <= 1'b1;
      end else if (vit_acs_done & vit_acs_hyp) begin
        ssp_phase_pend_b <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Label multiplexers
  // ==========================================================================
  wire    [BANK_W-1:0] ssp_pick_re = ssp_issue_b ? ssp_bank_re_b : ssp_bank_re_a;
  wire    [BANK_W-1:0] ssp_pick_im = ssp_issue_b ? ssp_bank_im_b : ssp_bank_im_a;
  wire    [      63:0] ssp_pick_phase = ssp_issue_b ? vit_surv_phase_b : vit_surv_phase_a;

  reg     [ 64*BW-1:0] ssp_bm_next;
  reg     [       1:0] ssp_quarter;
  reg     [    CW-1:0] ssp_sel_re;
  reg     [    CW-1:0] ssp_sel_im;
  integer              s;
  integer              b;

  always @(*) begin
    ssp_bm_next = {64 * BW{1'b0}};
    for (s = 0; s < 16; s = s + 1) begin
      ssp_quarter = ssp_pick_phase[4*s+2+:2];
      for (b = 0; b < 4; b = b + 1) begin
        // state {label, a}, branch U(n) = b, bank entry {a, b, label}
        ssp_sel_re = ssp_pick_re[CW*(16*(s%4)+4*b+s/4)+:CW];
        ssp_sel_im = ssp_pick_im[CW*(16*(s%4)+4*b+s/4)+:CW];
        case (ssp_quarter)
          2'd0:    ssp_bm_next[BW*(4*s+b)+:BW] = ssp_sel_re;
          2'd1:    ssp_bm_next[BW*(4*s+b)+:BW] = ssp_sel_im;
          2'd2:    ssp_bm_next[BW*(4*s+b)+:BW] = -ssp_sel_re;
          default: ssp_bm_next[BW*(4*s+b)+:BW] = -ssp_sel_im;
        endcase
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ssp_bm_valid <= 1'b0;
      ssp_bm_hyp   <= 1'b0;
    end else begin
      ssp_bm_valid <= ssp_issue;
      if (ssp_issue) begin
        ssp_bm_hyp <= ssp_issue_b;
      end
    end
  end

  always @(posedge clk) begin
    if (ssp_issue) begin
      ssp_bm_sym_id <= ssp_issue_b ? ssp_bank_sym_b : ssp_bank_sym_a;
      ssp_bm        <= ssp_bm_next;
    end
  end

  // ==========================================================================
  // Search bank port
  // ==========================================================================
  // Both banks of a symbol are complete in the clock after its last beat is
  // written, and the next symbol's beats come at least 8 clocks later.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ssp_rot_valid <= 1'b0;
    end else begin
      ssp_rot_valid <= ssp_rot_write & ssp_rot_last;
    end
  end

  always @(posedge clk) begin
    if (ssp_rot_write && ssp_rot_last) begin
      ssp_rot_sym_id <= ssp_rot_sym;
      ssp_rot_blank  <= ssp_rot_mark;
    end
  end

  // Exception to the flop-output rule: the selected bank leaves through a
  // plain multiplexer so that pcpm_srch can copy both banks in two clocks.
  wire [BANK_W-1:0] ssp_show_re = srch_rot_bank ? ssp_bank_re_b : ssp_bank_re_a;
  wire [BANK_W-1:0] ssp_show_im = srch_rot_bank ? ssp_bank_im_b : ssp_bank_im_a;

  // bank entry {a, u, label} leaves as entry {label, a, u}
  genvar gl;
  genvar ga;
  genvar gb;
  generate
    for (gl = 0; gl < 4; gl = gl + 1) begin : g_show_l
      for (ga = 0; ga < 4; ga = ga + 1) begin : g_show_a
        for (gb = 0; gb < 4; gb = gb + 1) begin : g_show_u
          assign ssp_rot_re[CW*(16*gl+4*ga+gb)+:CW] = ssp_show_re[CW*(16*ga+4*gb+gl)+:CW];
          assign ssp_rot_im[CW*(16*gl+4*ga+gb)+:CW] = ssp_show_im[CW*(16*ga+4*gb+gl)+:CW];
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Symbol tick
  // ==========================================================================
  reg [3:0] ssp_tick_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ssp_tick_pipe  <= 4'd0;
      ssp_srch_valid <= 1'b0;
    end else begin
      ssp_tick_pipe  <= {ssp_tick_pipe[2:0], ssp_beat_valid_s0 & ssp_beat_last_s0};
      ssp_srch_valid <= ssp_tick_pipe[3];
    end
  end

  // ==========================================================================
  // Decided branch
  // ==========================================================================
  // The blank mark follows the fixed latency of the decided-branch path
  reg [DEC_LAT-1:0] ssp_dec_blank_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ssp_dec_blank_pipe <= {DEC_LAT{1'b0}};
    end else begin
      ssp_dec_blank_pipe <= {ssp_dec_blank_pipe[DEC_LAT-2:0], mf_dec_valid & mf_dec_blank};
    end
  end

  assign ssp_dec_blank = ssp_dec_blank_pipe[DEC_LAT-1];

  pcpm_ssp_dec u_dec (
      .clk             (clk),
      .rst_n           (rst_n),
      .reg_index_pair  (reg_index_pair),
      .dec_in_valid    (mf_dec_valid),
      .dec_in_phase    (mf_dec_phase),
      .dec_in_pair     (mf_dec_pair),
      .dec_in_on_re    (mf_dec_on_re),
      .dec_in_on_im    (mf_dec_on_im),
      .dec_in_early_re (mf_dec_early_re),
      .dec_in_early_im (mf_dec_early_im),
      .dec_in_late_re  (mf_dec_late_re),
      .dec_in_late_im  (mf_dec_late_im),
      .dec_out_valid   (ssp_dec_valid),
      .dec_out_pair    (ssp_dec_pair),
      .dec_out_on_re   (ssp_yon_re),
      .dec_out_on_im   (ssp_yon_im),
      .dec_out_early_re(ssp_ye_re),
      .dec_out_early_im(ssp_ye_im),
      .dec_out_late_re (ssp_yl_re),
      .dec_out_late_im (ssp_yl_im)
  );

endmodule

`default_nettype wire
