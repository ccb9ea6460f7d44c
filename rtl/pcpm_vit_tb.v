// ============================================================================
// pcpm_vit_tb.v : block traceback, survivor memory and reorder buffer
// ============================================================================

`default_nettype none

module pcpm_vit_tb (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        tb_restart,
    input  wire        tb_hyp,
    input  wire [ 6:0] reg_tb_depth,
    input  wire        col_valid,
    input  wire        col_hyp,
    input  wire [ 1:0] col_kmod,
    input  wire [31:0] col_dec,
    input  wire        best_valid,
    input  wire        best_hyp,
    input  wire [ 3:0] best_state,
    output reg         vit_sym_valid,
    output reg  [ 1:0] vit_sym,
    output reg         vit_sym_restart
);

  `include "pcpm_defs.vh"
  `include "pcpm_vit_defs.vh"

  localparam integer AW = PCPM_VIT_RAM_AW;
  localparam integer BLK = PCPM_DECODE_BLK;

  // ==========================================================================
  // Depth, latched at every restart
  // ==========================================================================
  reg [6:0] tb_depth_in;
  reg [6:0] tb_len;
  reg       tb_run_hyp;

  always @(*) begin
    if (reg_tb_depth < PCPM_TB_MIN[6:0]) begin
      tb_depth_in = PCPM_TB_MIN[6:0];
    end else if (reg_tb_depth > PCPM_TB_MAX[6:0]) begin
      tb_depth_in = PCPM_TB_MAX[6:0];
    end else begin
      tb_depth_in = reg_tb_depth;
    end
  end

  // ==========================================================================
  // Column write
  // ==========================================================================
  wire                            tb_col_take = col_valid & (col_hyp == tb_run_hyp);
  reg                             tb_wr_pend;
  reg  [                  AW-1:0] tb_wr_addr;
  reg  [                    31:0] tb_wr_data;
  reg  [                     7:0] tb_blk_left;
  reg                             tb_trig_wait;
  reg  [                  AW-1:0] tb_trig_addr;

  wire [                  AW-1:0] tb_col_addr = tb_wr_addr + 8'd1;

  // label step of every stored column, beside the RAM
  reg  [2*PCPM_VIT_RAM_DEPTH-1:0] tb_kmod_mem;

  always @(posedge clk) begin
    if (tb_col_take) begin
      tb_kmod_mem[2*tb_col_addr+:2] <= col_kmod;
    end
  end

  // ==========================================================================
  // Traceback engine
  // ==========================================================================
  reg           tb_eng_busy;
  reg  [AW-1:0] tb_rd_addr;
  reg  [   7:0] tb_rd_left;
  reg           tb_rd_q;
  reg  [   1:0] tb_rd_kmod_q;
  reg  [   7:0] tb_proc_count;
  reg  [   3:0] tb_eng_state;
  reg           tb_fill_bank;
  reg  [   1:0] tb_bank_full;
  reg  [ 127:0] tb_reorder;
  reg           tb_emit_bank;
  reg  [   4:0] tb_emit_pos;

  wire          tb_ram_we = tb_wr_pend;
  wire          tb_ram_rd = tb_eng_busy & (tb_rd_left != 8'd0) & ~tb_wr_pend;
  wire [  31:0] tb_ram_rdata;

  pcpm_ram_sp #(
      .DEPTH(PCPM_VIT_RAM_DEPTH),
      .WIDTH(PCPM_VIT_DEC_W)
  ) u_ram (
      .clk  (clk),
      .ce   (tb_ram_we | tb_ram_rd),
      .we   (tb_ram_we),
      .addr (tb_ram_we ? tb_wr_addr : tb_rd_addr),
      .wdata(tb_wr_data),
      .rdata(tb_ram_rdata)
  );

  wire [1:0] tb_rd_prev = tb_ram_rdata[2*tb_eng_state+:2];
  wire [1:0] tb_rd_shift = tb_rd_kmod_q * tb_rd_prev;
  wire [3:0] tb_rd_pred = {tb_eng_state[3:2] - tb_rd_shift, tb_rd_prev};
  wire [7:0] tb_proc_next = tb_proc_count + 8'd1;
  wire [4:0] tb_out_pos = tb_len[4:0] + 5'd31 - tb_proc_next[4:0];
  wire       tb_proc_out = (tb_proc_next >= {1'b0, tb_len});
  wire       tb_proc_done = (tb_proc_next == {1'b0, tb_len} + 8'd31);
  wire       tb_eng_start = tb_trig_wait & best_valid & (best_hyp == tb_run_hyp);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_len          <= PCPM_TB_DEFAULT[6:0];
      tb_run_hyp      <= 1'b0;
      tb_wr_pend      <= 1'b0;
      tb_wr_addr      <= {AW{1'b0}};
      tb_wr_data      <= 32'd0;
      tb_blk_left     <= 8'd0;
      tb_trig_wait    <= 1'b0;
      tb_trig_addr    <= {AW{1'b0}};
      tb_eng_busy     <= 1'b0;
      tb_rd_addr      <= {AW{1'b0}};
      tb_rd_left      <= 8'd0;
      tb_rd_q         <= 1'b0;
      tb_rd_kmod_q    <= 2'd0;
      tb_proc_count   <= 8'd0;
      tb_eng_state    <= 4'd0;
      tb_fill_bank    <= 1'b0;
      tb_bank_full    <= 2'b00;
      tb_reorder      <= 128'd0;
      tb_emit_bank    <= 1'b0;
      tb_emit_pos     <= 5'd0;
      vit_sym_valid   <= 1'b0;
      vit_sym         <= 2'd0;
      vit_sym_restart <= 1'b0;
    end else begin
      vit_sym_restart <= tb_restart;
      vit_sym_valid   <= 1'b0;
      tb_rd_q         <= tb_ram_rd & ~tb_restart;
      tb_rd_kmod_q    <= tb_kmod_mem[2*tb_rd_addr+:2];

      if (tb_restart) begin
        tb_len    <= tb_depth_in;
        tb_run_hyp   <= tb_hyp;
        tb_wr_pend   <= 1'b0;
        tb_blk_left  <= {1'b0, tb_depth_in} + 8'd32;
        tb_trig_wait <= 1'b0;
        tb_eng_busy  <= 1'b0;
        tb_bank_full <= 2'b00;
        tb_fill_bank <= 1'b0;
        tb_emit_bank <= 1'b0;
        tb_emit_pos  <= 5'd0;
      end else begin

        // column write and block trigger
        if (tb_wr_pend) begin
          tb_wr_pend <= 1'b0;
        end
        if (tb_col_take) begin
          tb_wr_pend <= 1'b1;
          tb_wr_addr <= tb_col_addr;
          tb_wr_data <= col_dec;
          if (tb_blk_left == 8'd1) begin
            tb_blk_left  <= BLK[7:0];
            tb_trig_wait <= 1'b1;
            tb_trig_addr <= tb_col_addr;
          end else begin
            tb_blk_left <= tb_blk_left - 8'd1;
          end
        end

        // decoded symbol out, one per column
        if (tb_col_take & tb_bank_full[tb_emit_bank]) begin
          vit_sym_valid <= 1'b1;
          vit_sym       <= tb_reorder[64*tb_emit_bank+2*tb_emit_pos+:2];
          tb_emit_pos   <= tb_emit_pos + 5'd1;
          if (tb_emit_pos == 5'd31) begin
            tb_bank_full[tb_emit_bank] <= 1'b0;
            tb_emit_bank               <= ~tb_emit_bank;
          end
        end

        // engine
        if (tb_eng_start) begin
          tb_trig_wait  <= 1'b0;
          tb_eng_busy   <= 1'b1;
          tb_rd_addr    <= tb_trig_addr;
          tb_rd_left    <= {1'b0, tb_len} + 8'd31;
          tb_proc_count <= 8'd0;
          tb_eng_state  <= best_state;
        end else begin
          if (tb_ram_rd) begin
            tb_rd_addr <= tb_rd_addr - 8'd1;
            tb_rd_left <= tb_rd_left - 8'd1;
          end
          if (tb_rd_q) begin
            tb_eng_state  <= tb_rd_pred;
            tb_proc_count <= tb_proc_next;
            if (tb_proc_out) begin
              tb_reorder[64*tb_fill_bank+2*tb_out_pos+:2] <= tb_rd_pred[1:0];
            end
            if (tb_proc_done) begin
              tb_eng_busy                <= 1'b0;
              tb_bank_full[tb_fill_bank] <= 1'b1;
              tb_fill_bank               <= ~tb_fill_bank;
            end
          end
        end
      end
    end
  end

endmodule

`default_nettype wire
