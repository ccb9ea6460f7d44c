// ============================================================================
// reg_commit_formal.sv : shadow commit timing and atomic load proof
// ============================================================================

`default_nettype none

module reg_commit_formal (
    input wire         clk,
    input wire         rst_n,
    input wire         dp_rst_n,
    input wire         psel,
    input wire         penable,
    input wire         pwrite,
    input wire [ 11:0] paddr,
    input wire [ 31:0] pwdata,
    input wire [  3:0] pstrb,
    input wire         pready,
    input wire         rsmp_sym_start,
    input wire [  2:0] sync_state,
    input wire         reg_commit,
    input wire         reg_commit_load,
    input wire         reg_commit_pend,
    input wire [ 31:0] reg_commit_timeout,
    input wire [ 31:0] reg_commit_timer,
    input wire [161:0] active,
    input wire [161:0] shadow
);

  `include "pcpm_defs.vh"
  `include "pcpm_regs.vh"

  localparam integer ACTIVE_W = 162;

  // ==========================================================================
  // Reset and first clock
  // ==========================================================================
  reg f_first = 1'b1;
  reg f_run_d = 1'b0;

  always @(posedge clk) begin
    f_first <= 1'b0;
    f_run_d <= rst_n;
  end

  always @(*) begin
    if (f_first) assume (!rst_n);
    if (!rst_n) assume (!dp_rst_n);
  end

  // ==========================================================================
  // Requester
  // ==========================================================================
  reg        f_setup_d;
  reg        f_wait_d;
  reg [11:0] f_paddr_d;
  reg        f_pwrite_d;
  reg [31:0] f_pwdata_d;
  reg [ 3:0] f_pstrb_d;

  always @(posedge clk) begin
    f_setup_d  <= psel && !penable;
    f_wait_d   <= psel && penable && !pready;
    f_paddr_d  <= paddr;
    f_pwrite_d <= pwrite;
    f_pwdata_d <= pwdata;
    f_pstrb_d  <= pstrb;
  end

  always @(*) begin
    if (!f_first && (f_setup_d || f_wait_d)) begin
      assume (psel && penable);
      assume (paddr == f_paddr_d);
      assume (pwrite == f_pwrite_d);
      assume (pwdata == f_pwdata_d);
      assume (pstrb == f_pstrb_d);
    end
    if (!f_first && psel && penable) assume (f_setup_d || f_wait_d);
    if (f_first) assume (!(psel && penable));
  end

  // ==========================================================================
  // Pending commit and timeout
  // ==========================================================================
  // COMMIT written in cycle A arms a commit unless one is pending. Its
  // timeout N (0 acts as 1) expires in cycle A+N, and the age counts the
  // cycles from A+1 on.
  wire        f_arm;
  wire        f_boundary;
  reg         f_pend;
  reg  [31:0] f_limit;
  reg  [31:0] f_age;

  assign f_arm = psel && penable && pready && pwrite && paddr[11:2] == PCPM_A_COMMIT[11:2]
      && pstrb[0] && pwdata[0];
  assign f_boundary = rsmp_sym_start || !dp_rst_n || sync_state == PCPM_ACQ_IDLE
      || f_age >= f_limit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_pend  <= 1'b0;
      f_limit <= 32'd1;
      f_age   <= 32'd0;
    end else if (f_pend && f_boundary) begin
      f_pend <= 1'b0;
    end else if (f_pend) begin
      f_age <= f_age + 32'd1;
    end else if (f_arm) begin
      f_pend  <= 1'b1;
      f_limit <= (reg_commit_timeout == 32'd0) ? 32'd1 : reg_commit_timeout;
      f_age   <= 32'd1;
    end
  end

  always @(*) begin
    if (rst_n) begin
      assert (reg_commit_load == (f_pend && f_boundary));
      assert (reg_commit_pend == f_pend);
      if (f_pend) assert (f_age >= 32'd1 && f_age <= f_limit);
      if (f_pend) begin
        assert (reg_commit_timer == f_limit - f_age + 32'd1
                || (f_limit == 32'd1 && reg_commit_timer == 32'd0));
      end
    end
  end

  // ==========================================================================
  // Active copies
  // ==========================================================================
  // Every active copy changes only in the cycle of the commit strobe, all of
  // them to the shadow values of the load cycle.
  reg [ACTIVE_W-1:0] f_active_d;
  reg [ACTIVE_W-1:0] f_shadow_d;

  always @(posedge clk) begin
    f_active_d <= active;
    f_shadow_d <= shadow;
  end

  always @(*) begin
    if (!f_first && f_run_d && rst_n) begin
      if (!reg_commit) assert (active == f_active_d);
      if (reg_commit) assert (active == f_shadow_d);
    end
  end

endmodule

bind pcpm_reg reg_commit_formal u_reg_commit_formal (
    .clk               (clk),
    .rst_n             (rst_n),
    .dp_rst_n          (dp_rst_n),
    .psel              (psel),
    .penable           (penable),
    .pwrite            (pwrite),
    .paddr             (paddr),
    .pwdata            (pwdata),
    .pstrb             (pstrb),
    .pready            (pready),
    .rsmp_sym_start    (rsmp_sym_start),
    .sync_state        (sync_state),
    .reg_commit        (reg_commit),
    .reg_commit_load   (reg_commit_load),
    .reg_commit_pend   (reg_commit_pend),
    .reg_commit_timeout(reg_commit_timeout),
    .reg_commit_timer  (reg_commit_timer),
    .active            ({
      reg_cic_factor,
      reg_hb_mode,
      reg_farrow_step,
      reg_index_pair,
      reg_bit_map,
      reg_sync_pattern,
      reg_sync_len,
      reg_sync_tol,
      reg_check_count,
      reg_flywheel,
      reg_frame_len,
      reg_tb_depth,
      reg_tent_depth
    }),
    .shadow            ({
      u_cfg.eff_cic_factor,
      u_cfg.eff_hb_mode,
      u_cfg.shadow_step,
      u_cfg.eff_index_pair,
      u_cfg.shadow_bit_map[7:0],
      u_cfg.shadow_pat_hi,
      u_cfg.shadow_pat_lo,
      u_cfg.eff_sync_len,
      u_cfg.shadow_sync_cfg[13:8],
      u_cfg.shadow_sync_cfg[19:16],
      u_cfg.shadow_sync_cfg[27:24],
      u_cfg.eff_frame_len,
      u_cfg.eff_tb_depth,
      u_cfg.eff_tent_depth
    })
);

`default_nettype wire
