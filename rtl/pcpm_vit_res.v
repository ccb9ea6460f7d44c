// ============================================================================
// pcpm_vit_res.v : best state, metric growth and hypothesis resolver
// ============================================================================

`default_nettype none

module pcpm_vit_res (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         res_restart,
    input  wire [ 15:0] reg_res_window,
    input  wire [  1:0] reg_index_pair,
    input  wire         sync_hyp_sel,
    input  wire         col_valid,
    input  wire         col_hyp,
    input  wire [  7:0] col_sym_id,
    input  wire [351:0] col_metric,
    output reg          best_valid,
    output reg          best_hyp,
    output reg  [  3:0] best_state,
    output reg          vit_metric_valid,
    output reg  [ 19:0] vit_metric_inc,
    output wire [  7:0] vit_metric_sym_id,
    output reg          vit_res_valid,
    output reg          vit_res_winner,
    output reg  [ 23:0] vit_res_margin
);

  `include "pcpm_defs.vh"
  `include "pcpm_vit_defs.vh"

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam integer PW = PCPM_VIT_MAIN_PM_W;
  localparam integer IW = PCPM_METRIC_W;
  localparam integer MW = PCPM_MARGIN_W;
  localparam [MW:0] MARGIN_HI = 25'h07F_FFFF;
  localparam [MW:0] MARGIN_LO = 25'h180_0000;

  function ahead;
    input [PW-1:0] first;
    input [PW-1:0] second;
    reg [PW-1:0] diff;
    begin
      diff  = first - second;
      ahead = ~diff[PW-1] & (|diff);
    end
  endfunction

  // ==========================================================================
  // Best-state tree, ties to the lower state
  // ==========================================================================
  reg  [     3:0] res_valid_r;
  reg  [     3:0] res_live_r;
  reg  [     3:0] res_hyp_r;
  reg  [    31:0] res_sym_r;
  reg  [8*PW-1:0] res_val_r1;
  reg  [     7:0] res_idx_r1;
  reg  [4*PW-1:0] res_val_r2;
  reg  [     7:0] res_idx_r2;
  reg  [2*PW-1:0] res_val_r3;
  reg  [     5:0] res_idx_r3;
  reg  [  PW-1:0] res_val_r4;
  reg  [     3:0] res_idx_r4;
  wire [     7:0] res_take_r1;
  wire [     3:0] res_take_r2;
  wire [     1:0] res_take_r3;
  wire            res_take_r4;

  genvar gi;
  generate
    for (gi = 0; gi < 8; gi = gi + 1) begin : g_r1
      assign res_take_r1[gi] = ahead(col_metric[PW*(2*gi+1)+:PW], col_metric[PW*(2*gi)+:PW]);
    end
    for (gi = 0; gi < 4; gi = gi + 1) begin : g_r2
      assign res_take_r2[gi] = ahead(res_val_r1[PW*(2*gi+1)+:PW], res_val_r1[PW*(2*gi)+:PW]);
    end
    for (gi = 0; gi < 2; gi = gi + 1) begin : g_r3
      assign res_take_r3[gi] = ahead(res_val_r2[PW*(2*gi+1)+:PW], res_val_r2[PW*(2*gi)+:PW]);
    end
  endgenerate

  assign res_take_r4 = ahead(res_val_r3[PW+:PW], res_val_r3[0+:PW]);

  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_valid_r <= 4'd0;
      res_live_r  <= 4'd0;
    end else begin
      res_valid_r <= {res_valid_r[2:0], col_valid};
      res_live_r  <= {res_live_r[2:0], col_valid} & {4{~res_restart}};
    end
  end

  always @(posedge clk) begin
    res_hyp_r <= {res_hyp_r[2:0], col_hyp};
    res_sym_r <= {res_sym_r[23:0], col_sym_id};
    for (i = 0; i < 8; i = i + 1) begin
      res_val_r1[PW*i+:PW] <= res_take_r1[i] ? col_metric[PW*(2*i+1)+:PW] : col_metric[PW*(2*i)+:PW];
      res_idx_r1[i] <= res_take_r1[i];
    end
    for (i = 0; i < 4; i = i + 1) begin
      res_val_r2[PW*i+:PW] <= res_take_r2[i] ? res_val_r1[PW*(2*i+1)+:PW] : res_val_r1[PW*(2*i)+:PW];
      res_idx_r2[2*i+:2] <= res_take_r2[i] ? {1'b1, res_idx_r1[2*i+1]} : {1'b0, res_idx_r1[2*i]};
    end
    for (i = 0; i < 2; i = i + 1) begin
      res_val_r3[PW*i+:PW] <= res_take_r3[i] ? res_val_r2[PW*(2*i+1)+:PW] : res_val_r2[PW*(2*i)+:PW];
      res_idx_r3[3*i+:3]   <= res_take_r3[i] ? {1'b1, res_idx_r2[4*i+2+:2]} : {1'b0, res_idx_r2[4*i+:2]};
    end
    res_val_r4 <= res_take_r4 ? res_val_r3[PW+:PW] : res_val_r3[0+:PW];
    res_idx_r4 <= res_take_r4 ? {1'b1, res_idx_r3[5:3]} : {1'b0, res_idx_r3[2:0]};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_valid <= 1'b0;
      best_hyp   <= 1'b0;
      best_state <= 4'd0;
    end else begin
      best_valid <= res_valid_r[3] & res_live_r[3] & ~res_restart;
      best_hyp   <= res_hyp_r[3];
      best_state <= res_idx_r4;
    end
  end

  // ==========================================================================
  // Metric growth
  // ==========================================================================
  reg [PW-1:0] res_last_best_a;
  reg [PW-1:0] res_last_best_b;
  reg          res_inc_valid;
  reg          res_inc_hyp;
  reg [   7:0] res_inc_sym;

  assign vit_metric_sym_id = res_inc_sym;
  reg  [IW-1:0] res_inc_value;

  // the growth stays within +-2^17, so its top bit only repeats the sign
  // verilator lint_off UNUSEDSIGNAL
  wire [PW-1:0] res_growth = res_val_r4 - (res_hyp_r[3] ? res_last_best_b : res_last_best_a);
  // verilator lint_on UNUSEDSIGNAL
  wire          res_grow = res_valid_r[3] & res_live_r[3] & ~res_restart;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_last_best_a  <= {PW{1'b0}};
      res_last_best_b  <= {PW{1'b0}};
      res_inc_valid    <= 1'b0;
      res_inc_hyp      <= 1'b0;
      res_inc_sym      <= 8'd0;
      res_inc_value    <= {IW{1'b0}};
      vit_metric_valid <= 1'b0;
      vit_metric_inc   <= {IW{1'b0}};
    end else begin
      res_inc_valid    <= res_grow;
      vit_metric_valid <= res_grow & (res_hyp_r[3] == sync_hyp_sel);
      if (res_restart) begin
        res_last_best_a <= {PW{1'b0}};
        res_last_best_b <= {PW{1'b0}};
      end else if (res_grow) begin
        if (res_hyp_r[3]) begin
          res_last_best_b <= res_val_r4;
        end else begin
          res_last_best_a <= res_val_r4;
        end
      end
      if (res_grow) begin
        res_inc_hyp    <= res_hyp_r[3];
        res_inc_sym    <= res_sym_r[31:24];
        res_inc_value  <= res_growth[IW-1:0];
        vit_metric_inc <= res_growth[IW-1:0];
      end
    end
  end

  // ==========================================================================
  // Resolver: pair the two hypotheses of one symbol
  // ==========================================================================
  reg res_hold_valid;
  reg res_hold_hyp;
  reg [7:0] res_hold_sym;
  reg [IW-1:0] res_hold_value;
  reg res_pair_valid;
  reg [IW:0] res_pair_diff;
  reg [MW-1:0] res_acc;
  reg [15:0] res_count;

  wire          res_pair_match = res_inc_valid & res_hold_valid & (res_hold_hyp != res_inc_hyp) & (res_hold_sym == res_inc_sym);
  wire [  IW:0] res_value_b = res_inc_hyp ? {res_inc_value[IW-1], res_inc_value} : {res_hold_value[IW-1], res_hold_value};
  wire [  IW:0] res_value_a = res_inc_hyp ? {res_hold_value[IW-1], res_hold_value} : {res_inc_value[IW-1], res_inc_value};

  // The wrong hypothesis of {9/16,10/16} falls behind about four times as
  // fast as that of the other pairs, so its differences are scaled down and
  // one switch margin serves every pair.
  wire [IW:0] res_value_diff = res_value_b - res_value_a;
  wire [  IW:0] res_pair_scaled = (reg_index_pair == 2'd2) ? {{2{res_value_diff[IW]}}, res_value_diff[IW:2]} : res_value_diff;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_hold_valid <= 1'b0;
      res_hold_hyp   <= 1'b0;
      res_hold_sym   <= 8'd0;
      res_hold_value <= {IW{1'b0}};
      res_pair_valid <= 1'b0;
      res_pair_diff  <= {(IW + 1) {1'b0}};
    end else begin
      res_pair_valid <= res_pair_match & ~res_restart;
      if (res_restart) begin
        res_hold_valid <= 1'b0;
      end else if (res_pair_match) begin
        res_hold_valid <= 1'b0;
        res_pair_diff  <= res_pair_scaled;
      end else if (res_inc_valid) begin
        res_hold_valid <= 1'b1;
        res_hold_hyp   <= res_inc_hyp;
        res_hold_sym   <= res_inc_sym;
        res_hold_value <= res_inc_value;
      end
    end
  end

  // ==========================================================================
  // Resolver: window accumulation
  // ==========================================================================
  // The sum is registered and saturated in the next clock. Pairs come
  // at least a symbol apart, so the accumulator is settled before the next.
  reg res_sum_valid;
  reg [MW:0] res_sum_q;
  reg res_window_end_q;

  wire [MW:0] res_acc_sum = {res_acc[MW-1], res_acc} + {{(MW - IW) {res_pair_diff[IW]}}, res_pair_diff};
  wire res_sum_high = ~res_sum_q[MW] & res_sum_q[MW-1];
  wire res_sum_low = res_sum_q[MW] & ~res_sum_q[MW-1];
  wire [MW-1:0] res_sum_sat = res_sum_high ? MARGIN_HI[MW-1:0] : res_sum_low ? MARGIN_LO[MW-1:0] : res_sum_q[MW-1:0];
  wire res_window_end = ({16'd0, res_count} + 32'd1) >= {16'd0, reg_res_window};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_sum_valid    <= 1'b0;
      res_sum_q        <= {(MW + 1) {1'b0}};
      res_window_end_q <= 1'b0;
      res_acc          <= {MW{1'b0}};
      res_count        <= 16'd0;
      vit_res_valid    <= 1'b0;
      vit_res_winner   <= 1'b0;
      vit_res_margin   <= {MW{1'b0}};
    end else begin
      res_sum_valid    <= res_pair_valid & ~res_restart;
      res_window_end_q <= res_window_end;
      vit_res_valid    <= res_sum_valid & res_window_end_q & ~res_restart;
      if (res_pair_valid) begin
        res_sum_q <= res_acc_sum;
      end
      if (res_restart) begin
        res_acc   <= {MW{1'b0}};
        res_count <= 16'd0;
      end else if (res_sum_valid) begin
        if (res_window_end_q) begin
          res_acc        <= {MW{1'b0}};
          res_count      <= 16'd0;
          vit_res_winner <= ~res_sum_sat[MW-1] & (|res_sum_sat);
          vit_res_margin <= res_sum_sat;
        end else begin
          res_acc   <= res_sum_sat;
          res_count <= res_count + 16'd1;
        end
      end
    end
  end

endmodule

`default_nettype wire
