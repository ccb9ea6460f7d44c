// ============================================================================
// pcpm_apb_chk.sv : APB4 protocol checker
// ============================================================================

`timescale 1ns / 1ps

module pcpm_apb_chk #(
    parameter int              ADDR_W      = 12,
    parameter int              MAX_WAIT    = 64,
    parameter bit              QUIET_IDLE  = 1'b0,  // response low outside access phases
    parameter bit              ZERO_WAIT   = 1'b0,  // wait states only where listed below
    parameter int              RESET_WAITS = 0,     // setups this many clocks after reset may wait
    parameter bit              WAIT_READ   = 1'b0,  // one read address has its own wait states
    parameter bit [ADDR_W-1:0] WAIT_ADDR   = '0,
    parameter int              WAIT_STATES = 0      // served reads there, refused ones none
) (
    input logic              clk,
    input logic              rst_n,
    input logic              psel,
    input logic              penable,
    input logic              pwrite,
    input logic [ADDR_W-1:0] paddr,
    input logic [31:0]       pwdata,
    input logic [3:0]        pstrb,
    input logic [2:0]        pprot,
    input logic [31:0]       prdata,
    input logic              pready,
    input logic              pslverr
);

  int unsigned error_count;
  int unsigned wait_count;
  int unsigned since_reset;
  bit          setup_early;
  longint unsigned reads;
  longint unsigned writes;
  longint unsigned errors_answered;

  wire              setup    = psel && !penable;
  wire              access   = psel && penable;
  wire              complete = access && pready;
  wire [ADDR_W+39:0] request = {pwrite, paddr, pwdata, pstrb, pprot};

  // ==========================================================================
  // Phases
  // ==========================================================================
  a_setup_to_access: assert property (@(posedge clk) disable iff (!rst_n)
      setup |=> access)
    else begin
      error_count++;
      $error("apb: setup phase not followed by an access phase");
    end

  a_enable_needs_select: assert property (@(posedge clk) disable iff (!rst_n)
      penable |-> psel)
    else begin
      error_count++;
      $error("apb: penable without psel");
    end

  a_enable_drops: assert property (@(posedge clk) disable iff (!rst_n)
      complete |=> !penable)
    else begin
      error_count++;
      $error("apb: penable held after a completed transfer");
    end

  // ==========================================================================
  // Stable request
  // ==========================================================================
  a_stable_into_access: assert property (@(posedge clk) disable iff (!rst_n)
      setup |=> $stable(request))
    else begin
      error_count++;
      $error("apb: request changed between setup and access");
    end

  a_stable_in_wait: assert property (@(posedge clk) disable iff (!rst_n)
      access && !pready |=> access && $stable(request))
    else begin
      error_count++;
      $error("apb: request changed or withdrawn during a wait state");
    end

  a_read_strobe: assert property (@(posedge clk) disable iff (!rst_n)
      psel && !pwrite |-> pstrb == 4'h0)
    else begin
      error_count++;
      $error("apb: pstrb not zero on a read");
    end

  // ==========================================================================
  // Response
  // ==========================================================================
  a_request_known: assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown(psel) && (!psel || !$isunknown({penable, pwrite, paddr})))
    else begin
      error_count++;
      $error("apb: request unknown");
    end

  a_ready_known: assert property (@(posedge clk) disable iff (!rst_n)
      access |-> !$isunknown(pready))
    else begin
      error_count++;
      $error("apb: pready unknown in an access phase");
    end

  a_error_known: assert property (@(posedge clk) disable iff (!rst_n)
      complete |-> !$isunknown(pslverr))
    else begin
      error_count++;
      $error("apb: pslverr unknown at a completed transfer");
    end

  a_rdata_known: assert property (@(posedge clk) disable iff (!rst_n)
      complete && !pwrite && !pslverr |-> !$isunknown(prdata))
    else begin
      error_count++;
      $error("apb: prdata unknown at a completed read of 0x%0h", paddr);
    end

  if (QUIET_IDLE) begin : g_quiet_idle
    a_quiet_idle: assert property (@(posedge clk) disable iff (!rst_n)
        !access |-> pready === 1'b0 && pslverr === 1'b0 && prdata === '0)
      else begin
        error_count++;
        $error("apb: response not low outside an access phase");
      end
  end

  // Wait-state bound
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_count <= 0;
    end else if (access && !pready) begin
      wait_count <= wait_count + 1;
      if (wait_count == MAX_WAIT) begin
        error_count++;
        $error("apb: more than %0d wait states at 0x%0h", MAX_WAIT, paddr);
      end
    end else begin
      wait_count <= 0;
    end
  end

  // Exact wait states: zero, but for a setup phase close to reset and for
  // the listed read address
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset <= 0;
      setup_early <= 1'b0;
    end else begin
      if (since_reset < RESET_WAITS) since_reset <= since_reset + 1;
      if (setup) setup_early <= since_reset < RESET_WAITS;
      if (ZERO_WAIT && complete) begin
        if (WAIT_READ && !pwrite && paddr[ADDR_W-1:2] == WAIT_ADDR[ADDR_W-1:2]
            && !(setup_early && pslverr === 1'b1)) begin
          if (pslverr === 1'b1 ? wait_count != 0 : wait_count != WAIT_STATES) begin
            error_count++;
            $error("apb: read of 0x%0h answered after %0d wait states, pslverr %b", paddr,
                   wait_count, pslverr);
          end
        end else if (wait_count != 0 && !(setup_early && wait_count <= RESET_WAITS)) begin
          error_count++;
          $error("apb: %0d wait states at 0x%0h", wait_count, paddr);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && complete) begin
      if (pwrite) writes++;
      else        reads++;
      if (pslverr === 1'b1) errors_answered++;
    end
  end

endmodule
