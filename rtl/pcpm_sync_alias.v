// ============================================================================
// pcpm_sync_alias.v : carrier alias of a period-eight decided stream
// ============================================================================

`default_nettype none

module pcpm_sync_alias (
    input  wire       clk,
    input  wire       rst_n,
    input  wire [1:0] reg_index_pair,
    input  wire       alias_run,
    input  wire       alias_track,
    input  wire       mf_dec_valid,
    input  wire [3:0] mf_dec_phase,
    output reg        alias_mark,
    output reg        alias_seen,
    output reg  [3:0] alias_error
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam integer RUN_W = 7;
  localparam [RUN_W-1:0] RUN_FULL = 7'd64;
  // A framed payload of period eight refills the run within L/2 + 72
  // strobes of each pattern, so a latch that no full run has refreshed for
  // 256 strobes belongs to a payload that has changed
  localparam integer AGE_W = 9;
  localparam [AGE_W-1:0] AGE_LIMIT = 9'd256;

  // Advance of the fill at the channel's frequency, 6 (k_a + k_b) mod 16
  localparam [3:0] FILL_ADVANCE_PAIR0 = 4'd6;
  localparam [3:0] FILL_ADVANCE_PAIR12 = 4'd2;

  reg [3:0] alias_fill_advance;

  always @* begin
    case (reg_index_pair)
      2'd1, 2'd2: alias_fill_advance = FILL_ADVANCE_PAIR12;
      default:    alias_fill_advance = FILL_ADVANCE_PAIR0;
    endcase
  end

  // ==========================================================================
  // Phase history and advance over eight strobes
  // ==========================================================================
  reg [31:0] alias_history;
  reg        alias_valid_s0;
  reg [ 3:0] alias_advance_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alias_history    <= 32'd0;
      alias_valid_s0   <= 1'b0;
      alias_advance_s0 <= 4'd0;
    end else begin
      alias_valid_s0 <= mf_dec_valid & alias_run;
      if (mf_dec_valid) begin
        alias_history    <= {alias_history[27:0], mf_dec_phase};
        alias_advance_s0 <= mf_dec_phase - alias_history[31:28];
      end
    end
  end

  // ==========================================================================
  // Run of an unchanged advance, mark and latched alias
  // ==========================================================================
  // The run counts from PLL on, so that the mark can hold back a frame
  // release in VERIFY. The latch keeps the error of the last full run of
  // the TRACK, because a sync pattern clears the run shortly before frame
  // search gives up.
  reg [RUN_W-1:0] alias_run_count;
  reg [      3:0] alias_advance_last;
  reg             alias_run_full_s1;
  reg [      3:0] alias_error_s1;
  reg [AGE_W-1:0] alias_age;

  // Errors beyond 6 Rs/128 are outside the traced aliases, and +8 cannot be
  // told from -8
  wire            alias_error_near = (alias_error_s1 != 4'd0) & (alias_error_s1 != 4'd7)
                                   & (alias_error_s1 != 4'd8) & (alias_error_s1 != 4'd9);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alias_run_count    <= {RUN_W{1'b0}};
      alias_advance_last <= 4'd0;
      alias_run_full_s1  <= 1'b0;
      alias_error_s1     <= 4'd0;
      alias_mark         <= 1'b0;
      alias_seen         <= 1'b0;
      alias_error        <= 4'd0;
      alias_age          <= {AGE_W{1'b0}};
    end else begin
      if (!alias_run) begin
        alias_run_count <= {RUN_W{1'b0}};
      end else if (alias_valid_s0) begin
        alias_advance_last <= alias_advance_s0;
        if (alias_advance_s0 != alias_advance_last) alias_run_count <= {RUN_W{1'b0}};
        else if (alias_run_count != RUN_FULL) alias_run_count <= alias_run_count + 1'b1;
      end

      alias_run_full_s1 <= alias_run & (alias_run_count == RUN_FULL);
      alias_error_s1    <= alias_fill_advance - alias_advance_last;

      // Every alias marks, also the errors of 7 and 8 that take no step
      alias_mark <= alias_run_full_s1 & (alias_error_s1 != 4'd0);

      if (alias_run_full_s1) alias_age <= {AGE_W{1'b0}};
      else if (alias_valid_s0 && (alias_age != AGE_LIMIT)) alias_age <= alias_age + 1'b1;

      if (!alias_track) begin
        alias_seen  <= 1'b0;
        alias_error <= 4'd0;
      end else if (alias_run_full_s1) begin
        alias_seen  <= alias_error_near;
        alias_error <= alias_error_s1;
      end else if (alias_age == AGE_LIMIT) begin
        alias_seen  <= 1'b0;
        alias_error <= 4'd0;
      end
    end
  end

endmodule

`default_nettype wire
