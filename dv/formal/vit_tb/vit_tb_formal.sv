// ============================================================================
// vit_tb_formal.sv : survivor memory schedule, formal wrapper
// ============================================================================

module vit_tb_formal (
    input logic        clk,
    input logic        rst_n,
    input logic        tb_restart,
    input logic        tb_hyp,
    input logic [ 6:0] reg_tb_depth,
    input logic        col_valid,
    input logic        col_hyp,
    input logic [ 1:0] col_kmod,
    input logic [31:0] col_dec,
    input logic [ 3:0] best_state,
    input logic        best_keep,
    input logic [ 7:0] watch_addr
);

  // Columns of one hypothesis come at least GAP clocks apart. Each column's
  // best state follows it by BEST_DELAY clocks, unless a restart in those
  // clocks cancels it (trellis chapter, sections 4.2, 8 and 11).
  localparam int GAP = 12;
  localparam int BEST_DELAY = 5;
  localparam int TB_MIN = 32;
  localparam int TB_MAX = 96;
  localparam int BLOCK = 32;

  logic       best_valid;
  logic       best_hyp;
  logic       vit_sym_valid;
  logic [1:0] vit_sym;
  logic       vit_sym_restart;

  pcpm_vit_tb dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .tb_restart     (tb_restart),
      .tb_hyp         (tb_hyp),
      .reg_tb_depth   (reg_tb_depth),
      .col_valid      (col_valid),
      .col_hyp        (col_hyp),
      .col_kmod       (col_kmod),
      .col_dec        (col_dec),
      .best_valid     (best_valid),
      .best_hyp       (best_hyp),
      .best_state     (best_state),
      .vit_sym_valid  (vit_sym_valid),
      .vit_sym        (vit_sym),
      .vit_sym_restart(vit_sym_restart)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================
  logic                  started = 1'b0;
  logic                  first = 1'b0;
  logic [           3:0] since_a = 4'd15;
  logic [           3:0] since_b = 4'd15;
  logic [BEST_DELAY-1:0] best_line = '0;
  logic [BEST_DELAY-1:0] best_hyp_line = '0;
  logic [BEST_DELAY-1:0] restart_line = '0;

  assign best_valid = best_line[BEST_DELAY-1] && (best_keep || restart_line == '0);
  assign best_hyp   = best_hyp_line[BEST_DELAY-1];

  always_ff @(posedge clk) begin
    started       <= 1'b1;
    first         <= !started;
    best_line     <= {best_line[BEST_DELAY-2:0], col_valid && rst_n};
    best_hyp_line <= {best_hyp_line[BEST_DELAY-2:0], col_hyp};
    restart_line  <= {restart_line[BEST_DELAY-2:0], tb_restart};
    if (col_valid && !col_hyp) since_a <= 4'd1;
    else if (since_a != 4'd15) since_a <= since_a + 4'd1;
    if (col_valid && col_hyp) since_b <= 4'd1;
    else if (since_b != 4'd15) since_b <= since_b + 4'd1;
  end

  // pcpm_vit restarts the traceback in the first clock after reset
  always_comb begin
    assume (rst_n == started);
    if (first) assume (tb_restart);
    if (col_valid) assume ((col_hyp ? since_b : since_a) >= 4'(GAP));
  end

  // ==========================================================================
  // Spec model: columns, blocks and reads
  // ==========================================================================
  // Columns are numbered modulo 512 across restarts. The memory of 256
  // columns thus never holds two columns of one number.
  logic [6:0] tb_len = 7'd64;
  logic run_hyp = 1'b0;
  logic [8:0] col_next = 9'd0;
  logic [7:0] to_end = 8'd95;
  logic take_past = 1'b0;
  logic [31:0] dec_past = 32'd0;
  logic blk_open = 1'b0;
  logic [8:0] blk_end = 9'd0;
  logic [7:0] reads = 8'd0;
  logic [8:0] wr_num = 9'd0;
  logic [8:0] age = 9'd0;
  logic [8:0] total = 9'd0;
  logic [8:0] fresh = 9'd0;

  wire  [6:0] depth_in = (reg_tb_depth < 7'(TB_MIN)) ? 7'(TB_MIN) :
                         (reg_tb_depth > 7'(TB_MAX)) ? 7'(TB_MAX) : reg_tb_depth;
  wire take = rst_n && col_valid && (col_hyp == run_hyp) && !tb_restart;
  wire ram_we = dut.tb_ram_we;
  wire ram_ce = dut.u_ram.ce;
  wire [7:0] ram_addr = dut.u_ram.addr;
  wire [31:0] ram_wdata = dut.u_ram.wdata;
  wire ram_rd = ram_ce && !ram_we && !tb_restart;
  wire blk_due = take && (to_end == 8'd0);

  always_ff @(posedge clk) begin
    take_past <= take;
    dec_past  <= col_dec;
    if (ram_we) wr_num <= wr_num + 9'd1;
    if (ram_we && total != 9'd256) total <= total + 9'd1;
    if (take) col_next <= col_next + 9'd1;
    if (age != 9'd511) age <= age + 9'd1;
    if (tb_restart) fresh <= 9'd0;
    else if (take && fresh != 9'd256) fresh <= fresh + 9'd1;
    if (tb_restart) begin
      tb_len   <= depth_in;
      run_hyp  <= tb_hyp;
      to_end   <= 8'({1'b0, depth_in} + 8'd31);
      blk_open <= 1'b0;
    end else begin
      if (take) to_end <= (to_end == 8'd0) ? 8'(BLOCK - 1) : to_end - 8'd1;
      if (blk_due) begin
        blk_open <= 1'b1;
        blk_end  <= col_next;
        reads    <= 8'd0;
        age      <= 9'd0;
      end else if (ram_rd) begin
        reads <= reads + 8'd1;
      end
    end
  end

  // ==========================================================================
  // Shadow of one watched address
  // ==========================================================================
  logic [7:0] watch_addr_past = 8'd0;
  logic       watch_set = 1'b0;
  logic [8:0] watch_num = 9'd0;

  always_comb begin
    if (started) assume (watch_addr == watch_addr_past);
  end

  always_ff @(posedge clk) begin
    watch_addr_past <= watch_addr;
    if (ram_we && ram_addr == watch_addr) begin
      watch_set <= 1'b1;
      watch_num <= wr_num;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  wire [8:0] read_num = blk_end - 9'(reads);

  always_comb begin
    if (started && !first) begin
      // every column taken is written in the next clock, in order
      assert (ram_we == take_past);
      if (ram_we) assert (ram_wdata == dec_past);
      assert (wr_num == col_next - 9'(take_past));
      // reads only for an open block, at most TB + 31 of them
      if (ram_rd) assert (blk_open && reads < 8'({1'b0, tb_len} + 8'd31));
      // the watched address holds the column the read is for
      if (ram_rd && ram_addr == watch_addr) assert (watch_set && watch_num == read_num);
      // a block's reads end before the next block is due
      if (blk_due && blk_open) assert (reads == 8'({1'b0, tb_len} + 8'd31));
    end
  end

  // ==========================================================================
  // Lemmas for the induction
  // ==========================================================================
  wire [8:0] cols = col_next - 9'd1 - blk_end;
  wire [7:0] watch_dist = wr_num[7:0] - watch_addr;
  wire [7:0] tb_reads = 8'({1'b0, tb_len} + 8'd31);

  always_comb begin
    if (started && !first) begin
      assert (dut.tb_len == tb_len && dut.tb_run_hyp == run_hyp);
      assert (tb_len >= 7'(TB_MIN) && tb_len <= 7'(TB_MAX));
      assert (dut.tb_blk_left == to_end + 8'd1 && to_end < 8'(TB_MAX + 32));
      assert (dut.tb_wr_pend == take_past && dut.tb_wr_addr == col_next[7:0]);
      assert (watch_set == (9'(watch_dist) < total));
      if (watch_set) assert (watch_num == wr_num - 9'd1 - 9'(watch_dist));
      assert (total <= 9'd256 && fresh <= 9'd256 && fresh <= total + 9'(take_past));
      if (!blk_open) begin
        assert (!dut.tb_trig_wait && !dut.tb_eng_busy);
        assert (9'(to_end) + fresh == 9'({1'b0, tb_len} + 8'd31));
      end else begin
        assert (to_end == 8'(9'd31 - cols) && cols <= 9'd31);
        assert (fresh >= 9'({1'b0, tb_len} + 8'd32) + cols);
        assert (reads <= tb_reads);
        assert (age + 9'd1 >= 9'(GAP) * cols + 9'(run_hyp ? since_b : since_a) || age == 9'd511);
        if (reads < tb_reads) assert (dut.tb_trig_wait || dut.tb_eng_busy);
        if (age > 9'd6 + cols && age - 9'd6 - cols >= 9'(tb_reads)) assert (reads == tb_reads);
        if (age > 9'd6 + cols && age - 9'd6 - cols < 9'(tb_reads))
          assert (9'(reads) >= age - 9'd6 - cols);
        if (age > 9'd8 + cols && age - 9'd8 - cols >= 9'(tb_reads)) assert (!dut.tb_eng_busy);
      end
      if (dut.tb_trig_wait) begin
        assert (blk_open && reads == 8'd0 && !dut.tb_eng_busy && age <= 9'd4);
        assert (dut.tb_trig_addr == 8'(blk_end + 9'd1));
        assert (best_line[age] && best_hyp_line[age] == run_hyp);
        assert ((restart_line & ((BEST_DELAY'(2) << age) - BEST_DELAY'(1))) == '0);
      end
      if (dut.tb_eng_busy) begin
        assert (dut.tb_rd_left == tb_reads - reads);
        assert (dut.tb_rd_addr == 8'(blk_end - 9'(reads) + 9'd1));
        assert (dut.tb_proc_count == reads - 8'(dut.tb_rd_q) && dut.tb_proc_count < tb_reads);
        assert (dut.tb_len == tb_len);
      end
    end
  end

endmodule
