// ============================================================================
// pcpm_fs_pack.v : byte packer for admitted frames
// ============================================================================

`default_nettype none

module pcpm_fs_pack (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        cut,
    input  wire        frame_start_s7,
    input  wire        frame_bit_valid_s7,
    input  wire        frame_bit_s7,
    input  wire [ 6:0] frame_len,
    input  wire [15:0] frame_last_bit,
    output reg         pack_valid_s8,
    output reg  [ 7:0] pack_data_s8,
    output reg         pack_first_s8,
    output reg         pack_last_s8,
    output reg         pack_busy_s8,
    output reg         pack_whole_s8
);

  `include "pcpm_defs.vh"

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam integer RECENT_W = 64;
  localparam integer PEND_W = 72;
  localparam integer COUNT_W = 7;
  localparam [COUNT_W-1:0] BYTE_BITS = 7'd8;

  // ==========================================================================
  // Recent bits
  // ==========================================================================
  // A frame is accepted on its bit L-1, so its first L bits are taken
  // from here. Bit 0 is the newest.
  reg  [RECENT_W-1:0] pack_recent;
  wire [RECENT_W-1:0] pack_recent_next;

  assign pack_recent_next = frame_bit_valid_s7 ? {pack_recent[RECENT_W-2:0], frame_bit_s7} : pack_recent;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_recent <= {RECENT_W{1'b0}};
    end else begin
      pack_recent <= pack_recent_next;
    end
  end

  // ==========================================================================
  // Pending bits and byte output
  // ==========================================================================
  // pack_pend holds the frame bits not yet sent as bytes, the oldest at
  // pack_count - 1. A byte leaves whenever eight are pending, the bit of
  // this clock included, so the first L bits of a frame drain in L/8
  // clocks, well before more bits arrive. A frame whose last bit is in
  // (pack_open without pack_receiving) is not cut, so a cut after its last
  // bit never shortens it.
  reg  [ PEND_W-1:0] pack_pend;
  reg  [COUNT_W-1:0] pack_count;
  reg  [       15:0] pack_taken;
  reg                pack_open;
  reg                pack_receiving;
  reg                pack_first_due;

  wire               pack_whole = pack_open & ~pack_receiving;
  wire               pack_drop = cut & ~pack_whole;
  wire               pack_starts = frame_start_s7 & frame_bit_valid_s7 & ~cut;
  wire               pack_appends = pack_receiving & frame_bit_valid_s7;
  wire               pack_complete = pack_appends && (pack_taken == frame_last_bit);
  wire               pack_start_complete = ({9'd0, frame_len} == frame_last_bit + 16'd1);

  reg  [ PEND_W-1:0] pack_pend_base;
  reg  [COUNT_W-1:0] pack_count_base;
  reg  [       15:0] pack_taken_next;
  reg                pack_receiving_next;
  reg                pack_first_base;
  reg                pack_emits;
  reg  [        5:0] pack_byte_low;
  reg  [        7:0] pack_byte;
  reg  [COUNT_W-1:0] pack_count_next;
  reg                pack_open_next;

  always @(*) begin
    pack_pend_base      = pack_pend;
    pack_count_base     = pack_count;
    pack_taken_next     = pack_taken;
    pack_receiving_next = pack_receiving;
    pack_first_base     = pack_first_due;

    // new frame or next bit
    if (pack_starts) begin
      pack_pend_base      = {{(PEND_W - RECENT_W) {1'b0}}, pack_recent_next};
      pack_count_base     = frame_len;
      pack_taken_next     = {9'd0, frame_len};
      pack_receiving_next = !pack_start_complete;
      pack_first_base     = 1'b1;
    end else if (pack_appends) begin
      pack_pend_base  = {pack_pend[PEND_W-2:0], frame_bit_s7};
      pack_count_base = pack_count + 7'd1;
      pack_taken_next = pack_taken + 16'd1;
      if (pack_complete) begin
        pack_receiving_next = 1'b0;
      end
    end

    // oldest byte
    pack_emits = pack_count_base >= BYTE_BITS;
    pack_byte_low = pack_emits ? pack_count_base[5:0] - 6'd8 : 6'd0;
    pack_byte = pack_pend_base[{1'b0, pack_byte_low}+:8];
    pack_count_next = pack_emits ? pack_count_base - BYTE_BITS : pack_count_base;
    pack_open_next  = pack_starts || (pack_open && (pack_receiving_next || (pack_count_next != 7'd0)));
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_pend      <= {PEND_W{1'b0}};
      pack_count     <= {COUNT_W{1'b0}};
      pack_taken     <= 16'd0;
      pack_open      <= 1'b0;
      pack_receiving <= 1'b0;
      pack_first_due <= 1'b0;
      pack_valid_s8  <= 1'b0;
      pack_data_s8   <= 8'd0;
      pack_first_s8  <= 1'b0;
      pack_last_s8   <= 1'b0;
      pack_busy_s8   <= 1'b0;
      pack_whole_s8  <= 1'b0;
    end else if (pack_drop) begin
      pack_count     <= {COUNT_W{1'b0}};
      pack_open      <= 1'b0;
      pack_receiving <= 1'b0;
      pack_first_due <= 1'b0;
      pack_valid_s8  <= 1'b0;
      pack_busy_s8   <= 1'b0;
      pack_whole_s8  <= 1'b0;
    end else begin
      pack_pend      <= pack_pend_base;
      pack_count     <= pack_count_next;
      pack_taken     <= pack_taken_next;
      pack_open      <= pack_open_next;
      pack_receiving <= pack_receiving_next;
      pack_first_due <= pack_first_base && !pack_emits;
      pack_valid_s8  <= pack_emits;
      pack_busy_s8   <= pack_open_next;
      pack_whole_s8  <= (pack_open_next || pack_emits) && !pack_receiving_next;
      if (pack_emits) begin
        pack_data_s8  <= pack_byte;
        pack_first_s8 <= pack_first_base;
        pack_last_s8  <= !pack_open_next;
      end
    end
  end

endmodule

`default_nettype wire
