// ============================================================================
// pcpm_sync_lock.v : windowed lock detector with hysteresis
// ============================================================================

`default_nettype none

module pcpm_sync_lock #(
    parameter integer HIGH_GOOD = 1
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        lock_clear,
    input  wire        lock_valid,
    input  wire [19:0] lock_value,
    input  wire [ 3:0] lock_win,
    input  wire [15:0] lock_on,
    input  wire [15:0] lock_off,
    output reg         lock_flag
);

  localparam integer ACC_W = 36;
  localparam integer COUNT_W = 16;

  // ==========================================================================
  // Input stage
  // ==========================================================================
  reg               lock_valid_q;
  reg [       19:0] lock_value_q;
  reg [        3:0] lock_win_q;
  reg [COUNT_W-1:0] lock_last_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_valid_q <= 1'b0;
      lock_value_q <= 20'd0;
      lock_win_q   <= 4'd0;
      lock_last_q  <= {COUNT_W{1'b0}};
    end else begin
      lock_valid_q <= lock_valid & ~lock_clear;
      lock_win_q   <= lock_win;
      lock_last_q  <= ({{(COUNT_W - 1) {1'b0}}, 1'b1} << lock_win) - 1'b1;
      if (lock_valid) lock_value_q <= lock_value;
    end
  end

  // ==========================================================================
  // Window sum
  // ==========================================================================
  reg signed  [  ACC_W-1:0] lock_acc;
  reg         [COUNT_W-1:0] lock_count;
  reg signed  [  ACC_W-1:0] lock_sum_s0;
  reg                       lock_done_s0;
  reg         [        3:0] lock_win_s0;

  wire signed [  ACC_W-1:0] lock_value_ext = {{(ACC_W - 20) {lock_value_q[19]}}, lock_value_q};
  wire signed [  ACC_W-1:0] lock_acc_next = lock_acc + lock_value_ext;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_acc     <= {ACC_W{1'b0}};
      lock_count   <= {COUNT_W{1'b0}};
      lock_sum_s0  <= {ACC_W{1'b0}};
      lock_done_s0 <= 1'b0;
      lock_win_s0  <= 4'd0;
    end else if (lock_clear) begin
      lock_acc     <= {ACC_W{1'b0}};
      lock_count   <= {COUNT_W{1'b0}};
      lock_sum_s0  <= {ACC_W{1'b0}};
      lock_done_s0 <= 1'b0;
      lock_win_s0  <= 4'd0;
    end else begin
      lock_done_s0 <= 1'b0;
      if (lock_valid_q) begin
        if (lock_count >= lock_last_q) begin
          lock_acc     <= {ACC_W{1'b0}};
          lock_count   <= {COUNT_W{1'b0}};
          lock_sum_s0  <= lock_acc_next;
          lock_done_s0 <= 1'b1;
          lock_win_s0  <= lock_win_q;
        end else begin
          lock_acc   <= lock_acc_next;
          lock_count <= lock_count + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Window mean
  // ==========================================================================
  reg signed [ACC_W-1:0] lock_mean_s1;
  reg                    lock_done_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_mean_s1 <= {ACC_W{1'b0}};
      lock_done_s1 <= 1'b0;
    end else if (lock_clear) begin
      lock_mean_s1 <= {ACC_W{1'b0}};
      lock_done_s1 <= 1'b0;
    end else begin
      lock_done_s1 <= lock_done_s0;
      if (lock_done_s0) begin
        lock_mean_s1 <= lock_sum_s0 >>> lock_win_s0;
      end
    end
  end

  // ==========================================================================
  // Hysteresis
  // ==========================================================================
  wire signed [ACC_W-1:0] lock_on_ext = {{(ACC_W - 16) {1'b0}}, lock_on};
  wire signed [ACC_W-1:0] lock_off_ext = {{(ACC_W - 16) {1'b0}}, lock_off};
  wire lock_gain;
  wire lock_lose;

  generate
    if (HIGH_GOOD != 0) begin : g_high
      assign lock_gain = lock_mean_s1 >= lock_on_ext;
      assign lock_lose = lock_mean_s1 < lock_off_ext;
    end else begin : g_low
      assign lock_gain = lock_mean_s1 <= lock_on_ext;
      assign lock_lose = lock_mean_s1 > lock_off_ext;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_flag <= 1'b0;
    end else if (lock_clear) begin
      lock_flag <= 1'b0;
    end else begin
      if (lock_done_s1) begin
        if (!lock_flag && lock_gain) lock_flag <= 1'b1;
        else if (lock_flag && lock_lose) lock_flag <= 1'b0;
      end
    end
  end

endmodule

`default_nettype wire
