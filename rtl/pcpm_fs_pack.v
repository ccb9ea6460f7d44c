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
    input  wire [ 5:0] frame_lead,
    input  wire [15:0] frame_last_bit,
    output reg         pack_valid_s8,
    output reg  [ 7:0] pack_data_s8,
    output reg         pack_first_s8,
    output reg         pack_last_s8,
    output reg         pack_busy_s8
);

  `include "pcpm_defs.vh"

  // ==========================================================================
  // Frame start countdown
  // ==========================================================================
  // A start is announced while the packer is still lead bits short of
  // the frame's first bit. Zero means no start is pending.
  reg  [ 5:0] pack_lead;
  reg         pack_in_frame;
  reg  [15:0] pack_position;
  reg  [ 6:0] pack_shift;

  wire        pack_opens;
  wire        pack_takes;
  wire        pack_closes;
  wire [ 7:0] pack_byte;
  wire [15:0] pack_bit_position;
  wire [ 5:0] pack_lead_next;
  wire        pack_in_frame_next;

  assign pack_opens = frame_bit_valid_s7 && (pack_lead == 6'd1);
  assign pack_takes = frame_bit_valid_s7 && (pack_opens || pack_in_frame);
  assign pack_bit_position = pack_opens ? 16'd0 : pack_position;
  assign pack_closes = pack_takes && (pack_bit_position == frame_last_bit);
  assign pack_byte = {pack_shift, frame_bit_s7};

  assign pack_lead_next = frame_start_s7 ? frame_lead :
                          (frame_bit_valid_s7 && (pack_lead != 6'd0)) ? pack_lead - 6'd1 :
                          pack_lead;
  assign pack_in_frame_next = pack_opens ? !pack_closes : pack_in_frame && !pack_closes;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_lead     <= 6'd0;
      pack_in_frame <= 1'b0;
      pack_position <= 16'd0;
      pack_shift    <= 7'd0;
      pack_valid_s8 <= 1'b0;
      pack_data_s8  <= 8'd0;
      pack_first_s8 <= 1'b0;
      pack_last_s8  <= 1'b0;
      pack_busy_s8  <= 1'b0;
    end else if (cut) begin
      pack_lead     <= 6'd0;
      pack_in_frame <= 1'b0;
      pack_valid_s8 <= 1'b0;
      pack_busy_s8  <= 1'b0;
    end else begin
      pack_lead     <= pack_lead_next;
      pack_in_frame <= pack_in_frame_next;
      pack_busy_s8  <= pack_in_frame_next || (pack_lead_next != 6'd0);
      pack_valid_s8 <= 1'b0;

      // bit collection
      if (pack_takes) begin
        pack_shift <= pack_byte[6:0];
        pack_position <= pack_bit_position + 16'd1;
        if (pack_bit_position[2:0] == 3'd7) begin
          pack_valid_s8 <= 1'b1;
          pack_data_s8  <= pack_byte;
          pack_first_s8 <= (pack_bit_position[15:3] == 13'd0);
          pack_last_s8  <= pack_closes;
        end
      end
    end
  end

endmodule

`default_nettype wire
