// ============================================================================
// cap_port_formal.sv : capture memory port collision proof
// ============================================================================

`default_nettype none

module cap_port_formal (
    input wire        clk,
    input wire        rst_n,
    input wire        reg_cap_rd_req,
    input wire [11:0] reg_cap_rd_addr,
    input wire        cap_rd_valid,
    input wire [31:0] cap_rd_data,
    input wire [ 1:0] cap_state,
    input wire        cap_take,
    input wire [11:0] cap_wr_addr,
    input wire        cap_wr_pend,
    input wire [11:0] cap_wr_pend_addr,
    input wire [31:0] cap_wr_word,
    input wire        cap_rd_hit,
    input wire [31:0] cap_rd_bypass,
    input wire        cap_rd_bank,
    input wire [38:0] stored_lo,
    input wire [38:0] stored_hi,
    input wire [38:0] ram_rdata_lo,
    input wire [38:0] ram_rdata_hi
);

  `include "pcpm_defs.vh"
  `include "pcpm_regs.vh"

  localparam integer READ_GAP = 4;

  // ==========================================================================
  // Reset and first clock
  // ==========================================================================
  reg f_first = 1'b1;

  always @(posedge clk) f_first <= 1'b0;

  always @(*) begin
    if (f_first) assume (!rst_n);
  end

  // ==========================================================================
  // Register block
  // ==========================================================================
  // Reads come only in IDLE or DONE and at least four cycles apart.
  reg [2:0] f_since_read;

  always @(posedge clk) begin
    if (f_first) f_since_read <= READ_GAP;
    else if (reg_cap_rd_req) f_since_read <= 3'd1;
    else if (f_since_read < READ_GAP) f_since_read <= f_since_read + 3'd1;
  end

  always @(*) begin
    if (reg_cap_rd_req) begin
      assume (cap_state == PCPM_CAP_IDLE || cap_state == PCPM_CAP_DONE);
      assume (f_since_read >= READ_GAP);
    end
  end

  // ==========================================================================
  // Tracked address
  // ==========================================================================
  // The address keeps its free initial value. The word last taken for it
  // is followed from the strobe to every later read.
  reg  [11:0] f_addr;
  reg         f_taken_d;
  reg         f_known;
  reg  [31:0] f_word;
  wire [31:0] f_expect;
  wire [38:0] f_stored;

  assign f_expect = f_taken_d ? cap_wr_word : f_word;
  assign f_stored = f_addr[11] ? stored_hi : stored_lo;

  always @(posedge clk) f_addr <= f_addr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_taken_d <= 1'b0;
      f_known   <= 1'b0;
      f_word    <= 32'd0;
    end else begin
      f_taken_d <= cap_take && cap_wr_addr == f_addr;
      if (f_taken_d) begin
        f_known <= 1'b1;
        f_word  <= cap_wr_word;
      end
    end
  end

  // ==========================================================================
  // Reads
  // ==========================================================================
  reg        f_check;
  reg [31:0] f_check_word;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_check      <= 1'b0;
      f_check_word <= 32'd0;
    end else begin
      f_check      <= reg_cap_rd_req && reg_cap_rd_addr == f_addr && (f_known || f_taken_d);
      f_check_word <= f_expect;
    end
  end

  // Cycles a pending write has waited behind reads
  reg [1:0] f_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) f_wait <= 2'd0;
    else if (cap_take) f_wait <= 2'd0;
    else if (cap_wr_pend && reg_cap_rd_req && f_wait != 2'd3) f_wait <= f_wait + 2'd1;
    else f_wait <= 2'd0;
  end

  always @(*) begin
    if (rst_n) begin
      // read returns the last word taken, never an older one
      if (f_check) assert (cap_rd_valid && cap_rd_data == f_check_word);

      // no taken word is dropped from the write register
      if (cap_take && cap_wr_pend) assert (!reg_cap_rd_req);
      if (cap_wr_pend) assert (f_wait <= 2'd1);

      // where the tracked word is held, for the induction
      if (f_taken_d) assert (cap_wr_pend && cap_wr_pend_addr == f_addr);
      if (f_known && !f_taken_d && cap_wr_pend && cap_wr_pend_addr == f_addr) begin
        assert (cap_wr_word == f_word);
      end
      if (f_known && !(cap_wr_pend && cap_wr_pend_addr == f_addr)) begin
        assert (f_stored[31:0] == f_word);
      end
      if (f_check && cap_rd_hit) assert (cap_rd_bypass == f_check_word);
      if (f_check && !cap_rd_hit) begin
        assert (cap_rd_bank == f_addr[11]);
        assert ((f_addr[11] ? ram_rdata_hi[31:0] : ram_rdata_lo[31:0]) == f_check_word);
      end
    end
  end

endmodule

bind pcpm_cap cap_port_formal u_cap_port_formal (
    .clk             (clk),
    .rst_n           (rst_n),
    .reg_cap_rd_req  (reg_cap_rd_req),
    .reg_cap_rd_addr (reg_cap_rd_addr),
    .cap_rd_valid    (cap_rd_valid),
    .cap_rd_data     (cap_rd_data),
    .cap_state       (cap_state),
    .cap_take        (cap_take),
    .cap_wr_addr     (cap_wr_addr),
    .cap_wr_pend     (cap_wr_pend),
    .cap_wr_pend_addr(cap_wr_pend_addr),
    .cap_wr_word     (cap_wr_word),
    .cap_rd_hit      (cap_rd_hit),
    .cap_rd_bypass   (cap_rd_bypass),
    .cap_rd_bank     (cap_rd_bank),
    .stored_lo       (u_ram_lo.g_macro_2048x39.u_macro.mem[u_cap_port_formal.f_addr[10:0]]),
    .stored_hi       (u_ram_hi.g_macro_2048x39.u_macro.mem[u_cap_port_formal.f_addr[10:0]]),
    .ram_rdata_lo    (ram_rdata_lo),
    .ram_rdata_hi    (ram_rdata_hi)
);

// ============================================================================
// Macro model with free contents
// ============================================================================
// Stands in for the simulation model, whose fixed fill pattern would hide a
// stale read. The read register takes a free value in a write cycle.
module fakeram7_2048x39 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [10:0] addr_in,
    input  wire [38:0] wd_in,
    output reg  [38:0] rd_out
);

  reg  [38:0] mem     [0:2047];
  wire [38:0] unknown;

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_out       <= unknown;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule

`default_nettype wire
