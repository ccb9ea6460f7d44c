// ============================================================================
// pcpm_axis_chk.sv : AXI4-Stream handshake checker
// ============================================================================

`timescale 1ns / 1ps

module pcpm_axis_chk #(
    parameter string NAME       = "axis",
    parameter int    DATA_W     = 8,
    parameter bit    HAS_USER   = 1'b0,
    parameter bit    HAS_LAST   = 1'b0,
    parameter bit    RESET_IDLE = 1'b0   // tvalid must be low during reset
) (
    input logic              clk,
    input logic              rst_n,
    input logic              tvalid,
    input logic              tready,
    input logic [DATA_W-1:0] tdata,
    input logic              tuser,
    input logic              tlast
);

  int unsigned error_count;
  longint unsigned transfers;

  wire [DATA_W+1:0] payload = {HAS_USER ? tuser : 1'b0, HAS_LAST ? tlast : 1'b0, tdata};

  always @(posedge clk) if (rst_n && tvalid && tready) transfers++;

  // ==========================================================================
  // Handshake
  // ==========================================================================
  property p_valid_held;
    @(posedge clk) disable iff (!rst_n)
      tvalid && !tready |=> tvalid;
  endproperty

  property p_payload_held;
    @(posedge clk) disable iff (!rst_n)
      tvalid && !tready |=> $stable(payload);
  endproperty

  a_valid_held: assert property (p_valid_held)
    else begin
      error_count++;
      $error("%s: tvalid fell without a transfer", NAME);
    end

  a_payload_held: assert property (p_payload_held)
    else begin
      error_count++;
      $error("%s: payload changed while tvalid waited for tready", NAME);
    end

  // ==========================================================================
  // Unknown values
  // ==========================================================================
  a_control_known: assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({tvalid, tready}))
    else begin
      error_count++;
      $error("%s: tvalid or tready unknown", NAME);
    end

  a_payload_known: assert property (@(posedge clk) disable iff (!rst_n)
      tvalid |-> !$isunknown(payload))
    else begin
      error_count++;
      $error("%s: payload unknown while tvalid is high", NAME);
    end

  // ==========================================================================
  // Reset
  // ==========================================================================
  if (RESET_IDLE) begin : g_reset_idle
    a_idle_in_reset: assert property (@(posedge clk) !rst_n |-> tvalid === 1'b0)
      else begin
        error_count++;
        $error("%s: tvalid not low during reset", NAME);
      end
  end

endmodule
