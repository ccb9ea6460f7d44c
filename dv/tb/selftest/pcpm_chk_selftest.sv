// ============================================================================
// pcpm_chk_selftest.sv : planted protocol faults against the checkers
// ============================================================================
// Every fault must raise its checker's error count. The simulator exits
// non-zero here because the checkers report with $error, so read the
// summary line instead.

`timescale 1ns / 1ps

module pcpm_chk_selftest;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        tvalid = 1'b0;
  logic        tready = 1'b0;
  logic [7:0]  tdata = 8'h0;
  logic        tuser = 1'b0;
  logic        tlast = 1'b0;
  logic        psel = 1'b0;
  logic        penable = 1'b0;
  logic        pwrite = 1'b0;
  logic [11:0] paddr = 12'h0;
  logic [31:0] pwdata = 32'h0;
  logic [3:0]  pstrb = 4'h0;
  logic [31:0] prdata = 32'h0;
  logic        pready = 1'b0;
  logic        pslverr = 1'b0;
  int unsigned passed;
  int unsigned failed;

  always #1 clk = ~clk;

  pcpm_axis_chk #(.NAME("planted"), .DATA_W(8), .HAS_USER(1'b1), .HAS_LAST(1'b1), .RESET_IDLE(1'b1))
      u_axis (.clk(clk), .rst_n(rst_n), .tvalid(tvalid), .tready(tready), .tdata(tdata),
              .tuser(tuser), .tlast(tlast));

  pcpm_apb_chk #(.ADDR_W(12), .MAX_WAIT(2), .QUIET_IDLE(1'b1))
      u_apb (.clk(clk), .rst_n(rst_n), .psel(psel), .penable(penable), .pwrite(pwrite),
             .paddr(paddr), .pwdata(pwdata), .pstrb(pstrb), .pprot(3'b000), .prdata(prdata),
             .pready(pready), .pslverr(pslverr));

  logic        s_tvalid = 1'b0;
  logic        s_tready = 1'b0;

  pcpm_top_chk #(.READY_GAP(3))
      u_top (.clk(clk), .rst_n(rst_n), .s_axis_tvalid(s_tvalid), .s_axis_tready(s_tready),
             .m_axis_tvalid(tvalid), .m_axis_tready(tready), .m_axis_tdata(tdata),
             .m_axis_tuser(tuser), .m_axis_tlast(tlast), .psel(psel), .penable(penable),
             .pwrite(pwrite), .prdata(prdata), .pready(pready), .pslverr(pslverr), .irq(1'b0));

  task automatic expect_errors(string what, int unsigned first, int unsigned last);
    if (last > first) passed++;
    else begin
      failed++;
      $display("MISSED: %s", what);
    end
  endtask

  initial begin
    int unsigned count;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // tvalid withdrawn
    count = u_axis.error_count;
    tvalid <= 1'b1;
    @(posedge clk);
    tvalid <= 1'b0;
    repeat (3) @(posedge clk);
    expect_errors("tvalid withdrawn", count, u_axis.error_count);

    // data changed while waiting
    count = u_axis.error_count;
    tvalid <= 1'b1;
    @(posedge clk);
    tdata <= 8'h5A;
    @(posedge clk);
    tready <= 1'b1;
    @(posedge clk);
    tvalid <= 1'b0;
    tready <= 1'b0;
    repeat (3) @(posedge clk);
    expect_errors("tdata changed while waiting", count, u_axis.error_count);

    // unknown payload
    count = u_axis.error_count;
    tvalid <= 1'b1;
    tready <= 1'b1;
    tdata  <= 8'hxx;
    @(posedge clk);
    tvalid <= 1'b0;
    tdata  <= 8'h00;
    repeat (3) @(posedge clk);
    expect_errors("unknown tdata", count, u_axis.error_count);

    // access phase skipped
    count = u_apb.error_count;
    psel <= 1'b1;
    @(posedge clk);
    psel <= 1'b0;
    repeat (3) @(posedge clk);
    expect_errors("setup without access", count, u_apb.error_count);

    // address changed in a wait state, then too many waits
    count = u_apb.error_count;
    psel <= 1'b1;
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    paddr <= 12'h004;
    repeat (4) @(posedge clk);
    pready <= 1'b1;
    @(posedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
    pready  <= 1'b0;
    repeat (3) @(posedge clk);
    expect_errors("paddr changed in a wait state", count, u_apb.error_count);

    // response outside an access phase
    count = u_apb.error_count;
    pready <= 1'b1;
    @(posedge clk);
    pready <= 1'b0;
    repeat (3) @(posedge clk);
    expect_errors("pready outside an access phase", count, u_apb.error_count);

    // unknown read data
    count = u_apb.error_count;
    psel <= 1'b1;
    @(posedge clk);
    penable <= 1'b1;
    pready  <= 1'b1;
    prdata  <= 32'hxxxx_xxxx;
    @(posedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
    pready  <= 1'b0;
    prdata  <= 32'h0;
    repeat (3) @(posedge clk);
    expect_errors("unknown prdata", count, u_apb.error_count);

    // tready back too early after a sample
    count = u_top.error_count;
    s_tvalid <= 1'b1;
    s_tready <= 1'b1;
    @(posedge clk);
    s_tready <= 1'b0;
    @(posedge clk);
    s_tready <= 1'b1;
    @(posedge clk);
    s_tvalid <= 1'b0;
    s_tready <= 1'b0;
    repeat (4) @(posedge clk);
    expect_errors("tready high one clock after a sample", count, u_top.error_count);

    // tready in reset
    count = u_top.error_count;
    rst_n    <= 1'b0;
    s_tready <= 1'b1;
    repeat (2) @(posedge clk);
    s_tready <= 1'b0;
    rst_n    <= 1'b1;
    repeat (2) @(posedge clk);
    expect_errors("tready high during reset", count, u_top.error_count);

    // tvalid in reset
    count = u_axis.error_count;
    rst_n  <= 1'b0;
    tvalid <= 1'b1;
    repeat (2) @(posedge clk);
    tvalid <= 1'b0;
    repeat (2) @(posedge clk);
    expect_errors("tvalid during reset", count, u_axis.error_count);

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
