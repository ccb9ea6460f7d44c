// ============================================================================
// fs_pack_formal.sv : byte packer frame marks proof
// ============================================================================

`default_nettype none

module fs_pack_formal (
    input wire        clk,
    input wire        rst_n,
    input wire        cut,
    input wire        frame_start_s7,
    input wire        frame_bit_valid_s7,
    input wire        frame_bit_s7,
    input wire [ 6:0] frame_len,
    input wire [15:0] frame_last_bit
);

  localparam [6:0] LEN_MIN = 7'd16;
  localparam [6:0] LEN_MAX = 7'd64;
  localparam [15:0] FRAME_MIN = 16'd64;

  // ==========================================================================
  // Design
  // ==========================================================================
  wire       pack_valid_s8;
  wire [7:0] pack_data_s8;
  wire       pack_first_s8;
  wire       pack_last_s8;
  wire       pack_busy_s8;
  wire       pack_whole_s8;

  pcpm_fs_pack u_pack (
      .clk               (clk),
      .rst_n             (rst_n),
      .cut               (cut),
      .frame_start_s7    (frame_start_s7),
      .frame_bit_valid_s7(frame_bit_valid_s7),
      .frame_bit_s7      (frame_bit_s7),
      .frame_len         (frame_len),
      .frame_last_bit    (frame_last_bit),
      .pack_valid_s8     (pack_valid_s8),
      .pack_data_s8      (pack_data_s8),
      .pack_first_s8     (pack_first_s8),
      .pack_last_s8      (pack_last_s8),
      .pack_busy_s8      (pack_busy_s8),
      .pack_whole_s8     (pack_whole_s8)
  );

  // ==========================================================================
  // Reset and first clock
  // ==========================================================================
  reg f_first = 1'b1;

  always @(posedge clk) f_first <= 1'b0;

  always @(*) begin
    if (f_first) assume (!rst_n);
  end

  // ==========================================================================
  // Frame state machine
  // ==========================================================================
  // A frame starts on a bit while the packer holds no frame. L and F keep
  // their clamped ranges and change only in the clock after a cut, as the
  // registers behind them change only with a commit.
  reg        f_cut_d;
  reg [ 6:0] f_len_d;
  reg [15:0] f_last_bit_d;

  always @(posedge clk) begin
    f_cut_d      <= cut || !rst_n;
    f_len_d      <= frame_len;
    f_last_bit_d <= frame_last_bit;
  end

  always @(*) begin
    assume (frame_len >= LEN_MIN && frame_len <= LEN_MAX);
    assume (frame_last_bit >= FRAME_MIN - 16'd1 && frame_last_bit[2:0] == 3'd7);
    if (!f_first && !f_cut_d) begin
      assume (frame_len == f_len_d);
      assume (frame_last_bit == f_last_bit_d);
    end
    if (frame_start_s7) assume (frame_bit_valid_s7 && !u_pack.pack_open);
  end

  // ==========================================================================
  // Frames seen by the FIFO
  // ==========================================================================
  // The FIFO takes a cut only when the frame's last bit was not yet packed
  // in the clock before, as the frame synchronizer wires it.
  wire        f_fifo_cut;
  reg         f_open;
  reg  [12:0] f_bytes;
  reg  [15:0] f_frame_last;

  // F of the frame in the packer, kept from its start
  always @(posedge clk) begin
    if (frame_start_s7 && frame_bit_valid_s7 && !cut) f_frame_last <= frame_last_bit;
  end

  assign f_fifo_cut = (cut && !pack_whole_s8) || !rst_n;

  always @(posedge clk) begin
    if (f_fifo_cut) begin
      f_open  <= 1'b0;
      f_bytes <= 13'd0;
    end else if (pack_valid_s8) begin
      f_open  <= !pack_last_s8;
      f_bytes <= pack_last_s8 ? 13'd0 : f_bytes + 13'd1;
    end
  end

  always @(*) begin
    if (rst_n && !f_first) begin
      if (pack_valid_s8 && pack_first_s8) assert (!f_open);
      if (pack_valid_s8 && !pack_first_s8) assert (f_open);
      if (pack_valid_s8 ? !pack_last_s8 : f_open) assert (pack_busy_s8);
      if (pack_valid_s8 && pack_last_s8) assert (f_bytes == f_frame_last[15:3]);
    end
  end

  // Bits of the open frame: sent as bytes, in the byte register or pending
  wire [15:0] f_bits_out;

  assign f_bits_out = {f_bytes, 3'd0} + (pack_valid_s8 ? 16'd8 : 16'd0)
      + {9'd0, u_pack.pack_count};

  always @(*) begin
    if (rst_n && !f_first) begin
      if (pack_valid_s8 && pack_first_s8) assert (f_bytes == 13'd0);
      if (!f_open) assert (f_bytes == 13'd0);
      if (f_open || pack_valid_s8) assert (f_bits_out == u_pack.pack_taken);
      if (f_open && !pack_valid_s8) assert (u_pack.pack_open);
      if (!f_open && !pack_valid_s8) assert (!u_pack.pack_open);
      if (u_pack.pack_receiving) begin
        assert (u_pack.pack_open && u_pack.pack_taken <= f_frame_last);
        assert (frame_last_bit == f_frame_last);
      end
      if (u_pack.pack_open && !u_pack.pack_receiving) begin
        assert (u_pack.pack_taken == f_frame_last + 16'd1);
      end
      if (u_pack.pack_open) assert (f_frame_last[2:0] == 3'd7);
      assert (!u_pack.pack_first_due);
    end
  end

endmodule

`default_nettype wire
