// ============================================================================
// pcpm_reg_cnt.v : saturating event counters with snapshots
// ============================================================================

`default_nettype none

module pcpm_reg_cnt (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [ 7:0] reg_cnt_event,
    input  wire        reg_cnt_snapshot,
    input  wire        reg_cnt_clear,
    input  wire [ 9:0] reg_rd_word,
    output reg         reg_cnt_rd_hit,
    output reg  [31:0] reg_cnt_rd_data
);

  `include "pcpm_defs.vh"
  `include "pcpm_regs.vh"

  localparam integer CNT_W = 32;
  localparam [9:0] FIRST_WORD = PCPM_A_CNT_IMPULSE[11:2];

  wire [PCPM_NUM_COUNTERS*CNT_W-1:0] reg_cnt_snap_flat;
  wire [      PCPM_NUM_COUNTERS-1:0] reg_cnt_hit;

  genvar gi;
  generate
    for (gi = 0; gi < PCPM_NUM_COUNTERS; gi = gi + 1) begin : g_cnt
      localparam [9:0] WORD = FIRST_WORD + gi[9:0];

      reg  [CNT_W-1:0] live_q;
      reg  [CNT_W-1:0] snap_q;
      wire             live_full = &live_q;

      // Live count, clear keeps the event of its own cycle
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          live_q <= {CNT_W{1'b0}};
        end else if (reg_cnt_clear) begin
          live_q <= {{(CNT_W - 1) {1'b0}}, reg_cnt_event[gi]};
        end else if (reg_cnt_event[gi] && !live_full) begin
          live_q <= live_q + 1'b1;
        end
      end

      // Snapshot
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          snap_q <= {CNT_W{1'b0}};
        end else if (reg_cnt_snapshot) begin
          snap_q <= live_q;
        end
      end

      assign reg_cnt_snap_flat[CNT_W*gi+:CNT_W] = snap_q;
      assign reg_cnt_hit[gi] = reg_rd_word == WORD;
    end
  endgenerate

  // Readback
  integer i;
  always @(*) begin
    reg_cnt_rd_hit  = |reg_cnt_hit;
    reg_cnt_rd_data = 32'd0;
    for (i = 0; i < PCPM_NUM_COUNTERS; i = i + 1) begin
      reg_cnt_rd_data = reg_cnt_rd_data | ({32{reg_cnt_hit[i]}} & reg_cnt_snap_flat[CNT_W*i+:CNT_W]);
    end
  end

endmodule

`default_nettype wire
