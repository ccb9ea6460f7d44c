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
    input  wire          mf_dec_valid,
    // verilator lint_off UNUSEDSIGNAL
    input  wire [   7:0] mf_dec_sym_id,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [   3:0] mf_dec_phase,
    input  wire [  17:0] mf_dec_on_re,
    input  wire [  17:0] mf_dec_on_im,
    input  wire [  17:0] mf_dec_early_re,
    input  wire [  17:0] mf_dec_early_im,
    input  wire [  17:0] mf_dec_late_re,
    input  wire [  17:0] mf_dec_late_im,
    input  wire [  63:0] vit_surv_phase_a,
    input  wire [  63:0] vit_surv_phase_b,
    input  wire          vit_acs_done,
    input  wire          vit_acs_hyp,
    input  wire          sync_hyp_sel,
    output reg           ssp_bm_valid,
    output reg           ssp_bm_hyp,
    output reg  [   7:0] ssp_bm_sym_id,
    output reg  [1151:0] ssp_bm,
    output wire          ssp_dec_valid,
    output wire [  17:0] ssp_yon_re,
    output wire [  17:0] ssp_yon_im,
    output wire [  17:0] ssp_ye_re,
    output wire [  17:0] ssp_ye_im,
    output wire [  17:0] ssp_yl_re,
    output wire [  17:0] ssp_yl_im,
    output reg           ssp_srch_valid,
    output reg  [  19:0] ssp_srch_a,
    output reg  [  19:0] ssp_srch_b
);

  `include "pcpm_defs.vh"

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam integer CW = PCPM_CORR_W;
  localparam integer BW = PCPM_BM_W;
  localparam integer SW = PCPM_SRCH_W;
  localparam integer ROT_LAT = 6;
  localparam integer BANK_W = 64 * CW;  // {a, u, label} per hypothesis
  localparam integer MAG_W = CW + 1;

  // ==========================================================================
  // Input register
  // ==========================================================================
  reg            ssp_beat_valid_s0;
  reg            ssp_beat_hyp_s0;
  reg [     1:0] ssp_beat_prev_s0;
  reg            ssp_beat_last_s0;
  reg [     7:0] ssp_beat_sym_s0;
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
    ssp_beat_hyp_s0  <= mf_hyp;
    ssp_beat_prev_s0 <= mf_prev_sym;
    ssp_beat_last_s0 <= mf_last;
    ssp_beat_sym_s0  <= mf_sym_id;
    ssp_beat_re_s0   <= mf_corr_re;
    ssp_beat_im_s0   <= mf_corr_im;
  end

  // ==========================================================================
  // Label rotations, one rotator per symbol U(n)
  // ==========================================================================
  wire [     3:0] ssp_rot_valid;
  wire [4*CW-1:0] ssp_rot_re    [0:3];
  wire [4*CW-1:0] ssp_rot_im    [0:3];

  genvar gu;
  generate
    for (gu = 0; gu < 4; gu = gu + 1) begin : g_rot
      pcpm_ssp_rot u_rot (
          .clk          (clk),
          .rst_n        (rst_n),
          .rot_in_valid (ssp_beat_valid_s0),
          .rot_in_re    (ssp_beat_re_s0[CW*gu+:CW]),
          .rot_in_im    (ssp_beat_im_s0[CW*gu+:CW]),
          .rot_out_valid(ssp_rot_valid[gu]),
          .rot_out_re   (ssp_rot_re[gu]),
          .rot_out_im   (ssp_rot_im[gu])
      );
    end
  endgenerate

  // tags beside the rotators
  reg [11*ROT_LAT-1:0] ssp_beat_tag_pipe;

  always @(posedge clk) begin
    ssp_beat_tag_pipe <= {
      ssp_beat_tag_pipe[11*ROT_LAT-12:0], ssp_beat_hyp_s0, ssp_beat_prev_s0, ssp_beat_sym_s0
    };
  end

  wire                 ssp_rot_hyp = ssp_beat_tag_pipe[11*ROT_LAT-1];
  wire    [       1:0] ssp_rot_prev = ssp_beat_tag_pipe[11*ROT_LAT-2-:2];
  wire    [       7:0] ssp_rot_sym = ssp_beat_tag_pipe[11*ROT_LAT-4-:8];
  wire                 ssp_rot_write = &ssp_rot_valid;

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
            ssp_bank_re_b[CW*(16*ssp_rot_prev+4*u+l)+:CW] <= ssp_rot_re[u][CW*l+:CW];
            ssp_bank_im_b[CW*(16*ssp_rot_prev+4*u+l)+:CW] <= ssp_rot_im[u][CW*l+:CW];
          end else begin
            ssp_bank_re_a[CW*(16*ssp_rot_prev+4*u+l)+:CW] <= ssp_rot_re[u][CW*l+:CW];
            ssp_bank_im_a[CW*(16*ssp_rot_prev+4*u+l)+:CW] <= ssp_rot_im[u][CW*l+:CW];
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
  // Noncoherent search metric
  // ==========================================================================
  reg               ssp_srch_valid_s1;
  reg               ssp_srch_valid_s2;
  reg               ssp_srch_valid_s3;
  reg               ssp_srch_valid_s4;
  reg [        3:0] ssp_srch_tag_s1;
  reg [        3:0] ssp_srch_tag_s2;
  reg [        3:0] ssp_srch_tag_s3;
  reg [        3:0] ssp_srch_tag_s4;
  reg [   8*CW-1:0] ssp_srch_abs_s1;
  reg [4*MAG_W-1:0] ssp_srch_mag_s2;
  reg [2*MAG_W-1:0] ssp_srch_max_s3;
  reg [  MAG_W-1:0] ssp_srch_max_s4;
  reg [  MAG_W-1:0] ssp_srch_acc_a;
  reg [  MAG_W-1:0] ssp_srch_acc_b;

  function [CW-1:0] magnitude;
    input [CW-1:0] value;
    begin
      magnitude = value[CW-1] ? -value : value;
    end
  endfunction

  function [MAG_W-1:0] larger;
    input [MAG_W-1:0] first;
    input [MAG_W-1:0] second;
    begin
      larger = (second > first) ? second : first;
    end
  endfunction

  integer c;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ssp_srch_valid_s1 <= 1'b0;
      ssp_srch_valid_s2 <= 1'b0;
      ssp_srch_valid_s3 <= 1'b0;
      ssp_srch_valid_s4 <= 1'b0;
    end else begin
      ssp_srch_valid_s1 <= ssp_beat_valid_s0;
      ssp_srch_valid_s2 <= ssp_srch_valid_s1;
      ssp_srch_valid_s3 <= ssp_srch_valid_s2;
      ssp_srch_valid_s4 <= ssp_srch_valid_s3;
    end
  end

  always @(posedge clk) begin
    ssp_srch_tag_s1 <= {ssp_beat_hyp_s0, ssp_beat_last_s0, ssp_beat_prev_s0};
    ssp_srch_tag_s2 <= ssp_srch_tag_s1;
    ssp_srch_tag_s3 <= ssp_srch_tag_s2;
    ssp_srch_tag_s4 <= ssp_srch_tag_s3;
    for (c = 0; c < 4; c = c + 1) begin
      ssp_srch_abs_s1[CW*(2*c)+:CW] <= magnitude(ssp_beat_re_s0[CW*c+:CW]);
      ssp_srch_abs_s1[CW*(2*c+1)+:CW] <= magnitude(ssp_beat_im_s0[CW*c+:CW]);
      ssp_srch_mag_s2[MAG_W*c+:MAG_W] <= {1'b0, ssp_srch_abs_s1[CW*(2*c)+:CW]}
          + {1'b0, ssp_srch_abs_s1[CW*(2*c+1)+:CW]};
    end
    ssp_srch_max_s3[0+:MAG_W] <= larger(ssp_srch_mag_s2[0+:MAG_W], ssp_srch_mag_s2[MAG_W+:MAG_W]);
    ssp_srch_max_s3[MAG_W+:MAG_W] <= larger(
        ssp_srch_mag_s2[2*MAG_W+:MAG_W], ssp_srch_mag_s2[3*MAG_W+:MAG_W]
    );
    ssp_srch_max_s4 <= larger(ssp_srch_max_s3[0+:MAG_W], ssp_srch_max_s3[MAG_W+:MAG_W]);
  end

  // the first beat of each hypothesis (U(n-1) = 0) restarts its maximum
  wire ssp_srch_hyp = ssp_srch_tag_s4[3];
  wire ssp_srch_last = ssp_srch_tag_s4[2];
  wire ssp_srch_first = (ssp_srch_tag_s4[1:0] == 2'd0);
  wire [MAG_W-1:0] ssp_srch_new_a = ssp_srch_first ? ssp_srch_max_s4 : larger(
      ssp_srch_acc_a, ssp_srch_max_s4
  );
  wire [MAG_W-1:0] ssp_srch_new_b = ssp_srch_first ? ssp_srch_max_s4 : larger(
      ssp_srch_acc_b, ssp_srch_max_s4
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ssp_srch_acc_a <= {MAG_W{1'b0}};
      ssp_srch_acc_b <= {MAG_W{1'b0}};
      ssp_srch_valid <= 1'b0;
      ssp_srch_a     <= {SW{1'b0}};
      ssp_srch_b     <= {SW{1'b0}};
    end else begin
      ssp_srch_valid <= ssp_srch_valid_s4 & ssp_srch_last;
      if (ssp_srch_valid_s4) begin
        if (ssp_srch_hyp) begin
          ssp_srch_acc_b <= ssp_srch_new_b;
        end else begin
          ssp_srch_acc_a <= ssp_srch_new_a;
        end
      end
      if (ssp_srch_valid_s4 & ssp_srch_last) begin
        ssp_srch_a <= {{(SW - MAG_W) {1'b0}}, ssp_srch_hyp ? ssp_srch_acc_a : ssp_srch_new_a};
        ssp_srch_b <= {{(SW - MAG_W) {1'b0}}, ssp_srch_hyp ? ssp_srch_new_b : ssp_srch_acc_b};
      end
    end
  end

  // ==========================================================================
  // Decided branch
  // ==========================================================================
  pcpm_ssp_dec u_dec (
      .clk             (clk),
      .rst_n           (rst_n),
      .reg_index_pair  (reg_index_pair),
      .dec_in_valid    (mf_dec_valid),
      .dec_in_phase    (mf_dec_phase),
      .dec_in_on_re    (mf_dec_on_re),
      .dec_in_on_im    (mf_dec_on_im),
      .dec_in_early_re (mf_dec_early_re),
      .dec_in_early_im (mf_dec_early_im),
      .dec_in_late_re  (mf_dec_late_re),
      .dec_in_late_im  (mf_dec_late_im),
      .dec_out_valid   (ssp_dec_valid),
      .dec_out_on_re   (ssp_yon_re),
      .dec_out_on_im   (ssp_yon_im),
      .dec_out_early_re(ssp_ye_re),
      .dec_out_early_im(ssp_ye_im),
      .dec_out_late_re (ssp_yl_re),
      .dec_out_late_im (ssp_yl_im)
  );

endmodule

`default_nettype wire
