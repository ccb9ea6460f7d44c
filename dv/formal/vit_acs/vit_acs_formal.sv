// ============================================================================
// vit_acs_formal.sv : path metric spread at reduced width, formal wrapper
// ============================================================================

module vit_acs_formal (
    input logic          clk,
    input logic          rst_n,
    input logic          acs_restart,
    input logic [   3:0] acs_k0,
    input logic [   3:0] acs_k1,
    input logic [   7:0] bm_sym_id,
    input logic [1151:0] bm
);

  // Widths cut to 5 and 2 bits, so that the candidate difference 4R lies 4
  // below half the metric range.
  localparam integer PW = 5;
  localparam integer BW = 2;
  localparam integer RANGE = (1 << BW) - 1;
  localparam integer SPREAD = 3 * RANGE;

  logic         bm_valid;
  logic         bm_hyp;
  logic [ 63:0] surv_phase_a;
  logic [ 63:0] surv_phase_b;
  logic         acs_done;
  logic         acs_hyp;
  logic         col_valid;
  logic         col_hyp;
  logic [  7:0] col_sym_id;
  logic [  1:0] col_kmod;
  logic [ 31:0] col_dec;
  logic [ 63:0] col_phase;
  logic [351:0] col_metric;

  pcpm_vit_acs #(
      .PW(PW),
      .BW(BW)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .acs_restart (acs_restart),
      .acs_k0      (acs_k0),
      .acs_k1      (acs_k1),
      .bm_valid    (bm_valid),
      .bm_hyp      (bm_hyp),
      .bm_sym_id   (bm_sym_id),
      .bm          (bm),
      .surv_phase_a(surv_phase_a),
      .surv_phase_b(surv_phase_b),
      .acs_done    (acs_done),
      .acs_hyp     (acs_hyp),
      .col_valid   (col_valid),
      .col_hyp     (col_hyp),
      .col_sym_id  (col_sym_id),
      .col_kmod    (col_kmod),
      .col_dec     (col_dec),
      .col_phase   (col_phase),
      .col_metric  (col_metric)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================
  // Each hypothesis enters again in the clock of its acs_done, the densest
  // schedule section 4.2 allows. Gaps only hold the metrics, so they add
  // no metric values.
  logic       started = 1'b0;
  logic [1:0] slot = 2'd0;
  logic [1:0] par_set = 2'b00;
  logic [1:0] par_last = 2'b00;
  logic [3:0] k0_past = 4'd0;
  logic [3:0] k1_past = 4'd0;

  assign bm_valid = rst_n && (slot == 2'd0 || slot == 2'd1);
  assign bm_hyp   = (slot == 2'd1);

  always @(posedge clk) begin
    started <= 1'b1;
    slot    <= slot + 2'd1;
    k0_past <= acs_k0;
    k1_past <= acs_k1;
    if (!rst_n || acs_restart) begin
      par_set <= 2'b00;
    end else if (bm_valid) begin
      par_set[bm_hyp]  <= 1'b1;
      par_last[bm_hyp] <= bm_sym_id[0];
    end
  end

  // index pair fixed, and symbols of one hypothesis alternate in parity
  always @(*) begin
    assume (rst_n == started);
    assume ((acs_k0 == 4'd4 && acs_k1 == 4'd5) || (acs_k0 == 4'd5 && acs_k1 == 4'd6) ||
            (acs_k0 == 4'd9 && acs_k1 == 4'd10));
    if (started) assume (acs_k0 == k0_past && acs_k1 == k1_past);
    if (bm_valid && par_set[bm_hyp]) assume (bm_sym_id[0] != par_last[bm_hyp]);
  end

  // ==========================================================================
  // Spread, taken modulo 2^PW against state 0
  // ==========================================================================
  // Every stored metric set leaves on col_metric, and a restart stores
  // zeros, so the check of col_metric covers the metric registers.
  function automatic [PW+1:0] spread_of;
    input [16*PW-1:0] pm;
    reg signed [PW-1:0] diff;
    reg signed [PW-1:0] top;
    reg signed [PW-1:0] bottom;
    integer s;
    begin
      top    = 0;
      bottom = 0;
      for (s = 1; s < 16; s = s + 1) begin
        diff = pm[PW*s+:PW] - pm[0+:PW];
        if (diff > top) top = diff;
        if (diff < bottom) bottom = diff;
      end
      spread_of = {{2{top[PW-1]}}, top} - {{2{bottom[PW-1]}}, bottom};
    end
  endfunction

  wire [PW+1:0] spread = spread_of(col_metric[16*PW-1:0]);

  always @(*) begin
    if (started && col_valid) assert (spread <= SPREAD);
  end

endmodule
