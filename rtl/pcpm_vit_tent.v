// ============================================================================
// pcpm_vit_tent.v : tentative decision at depth D
// ============================================================================

`default_nettype none

module pcpm_vit_tent (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        tent_restart,
    input  wire        tent_hyp,
    input  wire [ 2:0] reg_tent_depth,
    input  wire        col_valid,
    input  wire        col_hyp,
    input  wire [ 7:0] col_sym_id,
    input  wire [ 1:0] col_kmod,
    input  wire [31:0] col_dec,
    input  wire [63:0] col_phase,
    input  wire        best_valid,
    input  wire        best_hyp,
    input  wire [ 3:0] best_state,
    output reg         vit_tent_valid,
    output reg  [ 7:0] vit_tent_sym_id,
    output reg  [ 3:0] vit_tent_pair,
    output reg  [ 3:0] vit_tent_phase,
    output reg         vit_tent_hyp
);

  `include "pcpm_defs.vh"
  `include "pcpm_vit_defs.vh"

  localparam integer COLS = PCPM_VIT_TENT_COLS;

  // ==========================================================================
  // Decision columns of the selected hypothesis, newest first
  // ==========================================================================
  reg  [32*COLS-1:0] tent_hist_dec;
  reg  [64*COLS-1:0] tent_hist_phase;
  reg  [ 8*COLS-1:0] tent_hist_sym;
  reg  [ 2*COLS-1:0] tent_hist_kmod;
  reg  [        2:0] tent_hist_fill;
  reg                tent_hist_new;

  wire               tent_col_take = col_valid & (col_hyp == tent_hyp);

  always @(posedge clk) begin
    if (tent_col_take) begin
      tent_hist_dec   <= {tent_hist_dec[32*(COLS-1)-1:0], col_dec};
      tent_hist_phase <= {tent_hist_phase[64*(COLS-1)-1:0], col_phase};
      tent_hist_sym   <= {tent_hist_sym[8*(COLS-1)-1:0], col_sym_id};
      tent_hist_kmod  <= {tent_hist_kmod[2*(COLS-1)-1:0], col_kmod};
    end
  end

  // ==========================================================================
  // Depth
  // ==========================================================================
  reg [2:0] tent_depth;

  always @(*) begin
    if (reg_tent_depth < PCPM_TENT_MIN[2:0]) begin
      tent_depth = PCPM_TENT_MIN[2:0];
    end else if (reg_tent_depth > PCPM_TENT_MAX[2:0]) begin
      tent_depth = PCPM_TENT_MAX[2:0];
    end else begin
      tent_depth = reg_tent_depth;
    end
  end

  // ==========================================================================
  // Trace, one column per clock
  // ==========================================================================
  reg tent_trace_busy;
  reg [2:0] tent_trace_step;
  reg [3:0] tent_trace_state;

  // the step never passes the depth, the default only bounds the index
  reg [31:0] tent_step_dec;
  reg [1:0] tent_step_kmod;
  reg [7:0] tent_step_sym;
  reg [63:0] tent_step_phase;

  always @(*) begin
    case (tent_trace_step)
      3'd0: begin
        tent_step_dec   = tent_hist_dec[0+:32];
        tent_step_kmod  = tent_hist_kmod[0+:2];
        tent_step_sym   = tent_hist_sym[0+:8];
        tent_step_phase = tent_hist_phase[0+:64];
      end
      3'd1: begin
        tent_step_dec   = tent_hist_dec[32+:32];
        tent_step_kmod  = tent_hist_kmod[2+:2];
        tent_step_sym   = tent_hist_sym[8+:8];
        tent_step_phase = tent_hist_phase[64+:64];
      end
      3'd2: begin
        tent_step_dec   = tent_hist_dec[64+:32];
        tent_step_kmod  = tent_hist_kmod[4+:2];
        tent_step_sym   = tent_hist_sym[16+:8];
        tent_step_phase = tent_hist_phase[128+:64];
      end
      3'd3: begin
        tent_step_dec   = tent_hist_dec[96+:32];
        tent_step_kmod  = tent_hist_kmod[6+:2];
        tent_step_sym   = tent_hist_sym[24+:8];
        tent_step_phase = tent_hist_phase[192+:64];
      end
      default: begin
        tent_step_dec   = tent_hist_dec[128+:32];
        tent_step_kmod  = tent_hist_kmod[8+:2];
        tent_step_sym   = tent_hist_sym[32+:8];
        tent_step_phase = tent_hist_phase[256+:64];
      end
    endcase
  end

  wire [1:0] tent_step_prev = tent_step_dec[2*tent_trace_state+:2];
  wire [1:0] tent_step_shift = tent_step_kmod * tent_step_prev;
  wire [3:0] tent_step_pred = {tent_trace_state[3:2] - tent_step_shift, tent_step_prev};
  wire tent_step_last = (tent_trace_step == tent_depth);
  wire        tent_trace_start = best_valid & (best_hyp == tent_hyp) & tent_hist_new
                           & ({1'b0, tent_hist_fill} > {1'b0, tent_depth});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tent_hist_fill   <= 3'd0;
      tent_hist_new    <= 1'b0;
      tent_trace_busy  <= 1'b0;
      tent_trace_step  <= 3'd0;
      tent_trace_state <= 4'd0;
      vit_tent_valid   <= 1'b0;
      vit_tent_sym_id  <= 8'd0;
      vit_tent_pair    <= 4'd0;
      vit_tent_phase   <= 4'd0;
      vit_tent_hyp     <= 1'b0;
    end else begin
      vit_tent_valid <= 1'b0;
      if (tent_restart) begin
        tent_hist_fill  <= 3'd0;
        tent_hist_new   <= 1'b0;
        tent_trace_busy <= 1'b0;
      end else begin
        if (tent_col_take) begin
          tent_hist_new <= 1'b1;
          if (tent_hist_fill != COLS[2:0]) begin
            tent_hist_fill <= tent_hist_fill + 3'd1;
          end
        end else if (tent_trace_start) begin
          tent_hist_new <= 1'b0;
        end
        if (tent_trace_start) begin
          tent_trace_busy  <= 1'b1;
          tent_trace_step  <= 3'd0;
          tent_trace_state <= best_state;
        end else if (tent_trace_busy) begin
          tent_trace_state <= tent_step_pred;
          tent_trace_step  <= tent_trace_step + 3'd1;
          if (tent_step_last) begin
            tent_trace_busy <= 1'b0;
            vit_tent_valid  <= 1'b1;
            vit_tent_sym_id <= tent_step_sym;
            vit_tent_pair   <= {tent_step_prev, tent_trace_state[1:0]};
            vit_tent_phase  <= tent_step_phase[4*tent_step_pred+:4];
            vit_tent_hyp    <= tent_hyp;
          end
        end
      end
    end
  end

endmodule

`default_nettype wire
