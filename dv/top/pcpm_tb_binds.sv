// ============================================================================
// pcpm_tb_binds.sv : checker binds of the top-level testbench
// ============================================================================

`timescale 1ns / 1ps

module pcpm_tb_binds;

  bind pcpm_top pcpm_axis_chk #(
      .NAME       ("s_axis"),
      .DATA_W     (32),
      .HAS_USER   (1'b0),
      .HAS_LAST   (1'b0),
      .RESET_IDLE (1'b0)
  ) u_s_axis_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .tvalid (s_axis_tvalid),
      .tready (s_axis_tready),
      .tdata  (s_axis_tdata),
      .tuser  (1'b0),
      .tlast  (1'b0)
  );

  bind pcpm_top pcpm_axis_chk #(
      .NAME       ("m_axis"),
      .DATA_W     (8),
      .HAS_USER   (1'b1),
      .HAS_LAST   (1'b1),
      .RESET_IDLE (1'b1)
  ) u_m_axis_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .tvalid (m_axis_tvalid),
      .tready (m_axis_tready),
      .tdata  (m_axis_tdata),
      .tuser  (m_axis_tuser),
      .tlast  (m_axis_tlast)
  );

  // CAP_DATA (0x254) reads answer in the third access cycle, and a setup
  // phase before the chip reset is released waits for it
  bind pcpm_top pcpm_apb_chk #(
      .ADDR_W      (12),
      .MAX_WAIT    (2),
      .QUIET_IDLE  (1'b1),
      .ZERO_WAIT   (1'b1),
      .RESET_WAITS (2),
      .WAIT_READ   (1'b1),
      .WAIT_ADDR   (12'h254),
      .WAIT_STATES (2)
  ) u_apb_chk (
      .clk     (clk),
      .rst_n   (rst_n),
      .psel    (psel),
      .penable (penable),
      .pwrite  (pwrite),
      .paddr   (paddr),
      .pwdata  (pwdata),
      .pstrb   (pstrb),
      .pprot   (pprot),
      .prdata  (prdata),
      .pready  (pready),
      .pslverr (pslverr)
  );

  bind pcpm_top pcpm_top_chk #(
      .READY_GAP (3)
  ) u_top_chk (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tuser  (m_axis_tuser),
      .m_axis_tlast  (m_axis_tlast),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .irq           (irq)
  );

  bind pcpm_top pcpm_rst_chk u_rst_chk (
      .clk       (clk),
      .chip_rst_n(chip_rst_n),
      .dp_rst_n  (dp_rst_n)
  );

  bind pcpm_reg_mon pcpm_cap_read_cov u_cap_read_cov (
      .clk               (clk),
      .rst_n             (rst_n),
      .dp_rst_n          (dp_rst_n),
      .reg_soft_rst      (reg_soft_rst),
      .reg_rd_en         (reg_rd_en),
      .reg_mon_rd_refused(reg_mon_rd_refused),
      .reg_cap_arm       (reg_cap_arm),
      .cap_state         (cap_state)
  );

endmodule
