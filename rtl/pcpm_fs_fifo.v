// ============================================================================
// pcpm_fs_fifo.v : held byte, overflow control and output FIFO
// ============================================================================

`default_nettype none

module pcpm_fs_fifo (
    input  wire       clk,
    input  wire       chip_rst_n,
    input  wire       cut,
    input  wire       pack_valid_s8,
    input  wire [7:0] pack_data_s8,
    input  wire       pack_first_s8,
    input  wire       pack_last_s8,
    input  wire       pack_busy_s8,
    input  wire       out_pop,
    input  wire       out_transfer,
    output wire       fifo_ready,
    output wire [9:0] fifo_head,
    output reg        fifo_ev_overflow,
    output reg        fifo_overflow,
    output reg        fifo_ev_drop_byte,
    output reg        fifo_ev_trunc_frame,
    output reg        fifo_ev_frame_done
);

  `include "pcpm_defs.vh"

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam integer FIFO_W = 10;
  localparam integer DATA_W = 8;
  localparam [PCPM_FIFO_AW:0] ROOM_LIMIT = PCPM_FIFO_DEPTH[PCPM_FIFO_AW:0] - 9'd2;
  localparam [PCPM_FIFO_AW:0] FLUSH_ROOM_LIMIT = PCPM_FIFO_DEPTH[PCPM_FIFO_AW:0] - 9'd3;

  reg  [PCPM_FIFO_AW:0] fifo_count;

  // ==========================================================================
  // Held byte and write decision
  // ==========================================================================
  reg  [    DATA_W-1:0] fifo_hold_data;
  reg                   fifo_hold_first;
  reg                   fifo_hold_last;
  reg                   fifo_open;
  reg                   fifo_drop;

  reg                   fifo_write;
  reg                   fifo_write_last;
  reg                   fifo_take;
  reg                   fifo_next_open;
  reg                   fifo_next_drop;
  reg                   fifo_next_overflow;
  reg                   fifo_drop_byte;
  reg                   fifo_trunc;
  reg                   fifo_done;

  wire                  fifo_room;
  wire                  fifo_flush_room;

  assign fifo_room = (fifo_count <= ROOM_LIMIT);
  assign fifo_flush_room = (fifo_count <= FLUSH_ROOM_LIMIT);

  always @(*) begin
    fifo_write         = 1'b0;
    fifo_write_last    = 1'b0;
    fifo_take          = 1'b0;
    fifo_next_open     = fifo_open;
    fifo_next_drop     = fifo_drop;
    fifo_next_overflow = fifo_overflow;
    fifo_drop_byte     = 1'b0;
    fifo_trunc         = 1'b0;
    fifo_done          = 1'b0;

    if (cut) begin
      fifo_write         = fifo_open;
      fifo_write_last    = 1'b1;
      fifo_done          = fifo_open && fifo_hold_last;
      fifo_trunc         = fifo_open && !fifo_hold_last;
      fifo_next_open     = 1'b0;
      fifo_next_drop     = 1'b0;
      fifo_next_overflow = 1'b0;
    end else if (fifo_open && fifo_hold_last) begin
      // Last byte of a frame, flushed in the clock after it was held. A
      // first byte in this clock needs room for the flushed byte as well.
      fifo_write      = 1'b1;
      fifo_write_last = 1'b1;
      fifo_done       = 1'b1;
      fifo_next_open  = 1'b0;
      if (pack_valid_s8) begin
        if (fifo_flush_room) begin
          fifo_take          = 1'b1;
          fifo_next_open     = 1'b1;
          fifo_next_drop     = 1'b0;
          fifo_next_overflow = 1'b0;
        end else begin
          fifo_drop_byte     = 1'b1;
          fifo_next_drop     = !pack_last_s8;
          fifo_next_overflow = 1'b1;
        end
      end
    end else if (pack_valid_s8 && pack_first_s8) begin
      if (fifo_room) begin
        fifo_take          = 1'b1;
        fifo_next_open     = 1'b1;
        fifo_next_drop     = 1'b0;
        fifo_next_overflow = 1'b0;
      end else begin
        fifo_drop_byte     = 1'b1;
        fifo_next_drop     = !pack_last_s8;
        fifo_next_overflow = 1'b1;
      end
    end else if (pack_valid_s8 && fifo_open) begin
      fifo_write = 1'b1;
      if (fifo_room) begin
        fifo_take = 1'b1;
      end else begin
        // the held byte closes the frame and the rest of it is dropped
        fifo_write_last    = 1'b1;
        fifo_trunc         = 1'b1;
        fifo_drop_byte     = 1'b1;
        fifo_next_open     = 1'b0;
        fifo_next_drop     = !pack_last_s8;
        fifo_next_overflow = 1'b1;
      end
    end else if (pack_valid_s8 && fifo_drop) begin
      fifo_drop_byte = 1'b1;
      fifo_next_drop = !pack_last_s8;
    end else if (!pack_valid_s8 && !pack_busy_s8 && !fifo_open) begin
      fifo_next_drop     = 1'b0;
      fifo_next_overflow = 1'b0;
    end
  end

  always @(posedge clk or negedge chip_rst_n) begin
    if (!chip_rst_n) begin
      fifo_hold_data      <= {DATA_W{1'b0}};
      fifo_hold_first     <= 1'b0;
      fifo_hold_last      <= 1'b0;
      fifo_open           <= 1'b0;
      fifo_drop           <= 1'b0;
      fifo_overflow       <= 1'b0;
      fifo_ev_overflow    <= 1'b0;
      fifo_ev_drop_byte   <= 1'b0;
      fifo_ev_trunc_frame <= 1'b0;
      fifo_ev_frame_done  <= 1'b0;
    end else begin
      fifo_open           <= fifo_next_open;
      fifo_drop           <= fifo_next_drop;
      fifo_overflow       <= fifo_next_overflow;
      fifo_ev_overflow    <= fifo_next_overflow && !fifo_overflow;
      fifo_ev_drop_byte   <= fifo_drop_byte;
      fifo_ev_trunc_frame <= fifo_trunc;
      fifo_ev_frame_done  <= fifo_done;
      if (fifo_take) begin
        fifo_hold_data  <= pack_data_s8;
        fifo_hold_first <= pack_first_s8;
        fifo_hold_last  <= pack_last_s8;
      end
    end
  end

  // ==========================================================================
  // Occupancy
  // ==========================================================================
  // fifo_count includes the entry being written and the entry in the
  // output register, so it is exact for the room check.
  always @(posedge clk or negedge chip_rst_n) begin
    if (!chip_rst_n) begin
      fifo_count <= {(PCPM_FIFO_AW + 1) {1'b0}};
    end else if (fifo_write && !out_transfer) begin
      fifo_count <= fifo_count + 1'b1;
    end else if (!fifo_write && out_transfer) begin
      fifo_count <= fifo_count - 1'b1;
    end
  end

  // ==========================================================================
  // Storage
  // ==========================================================================
  // Flop array: the FIFO reads and writes in the same clock, which the
  // one-port RAM wrapper cannot do, and 2,560 bits is under the macro size.
  reg                  fifo_write_s9;
  reg [    FIFO_W-1:0] fifo_write_data_s9;
  reg [PCPM_FIFO_AW:0] fifo_write_ptr;
  reg [PCPM_FIFO_AW:0] fifo_read_ptr;
  reg [    FIFO_W-1:0] fifo_memory        [0:PCPM_FIFO_DEPTH-1];

  always @(posedge clk or negedge chip_rst_n) begin
    if (!chip_rst_n) begin
      fifo_write_s9      <= 1'b0;
      fifo_write_data_s9 <= {FIFO_W{1'b0}};
    end else begin
      fifo_write_s9 <= fifo_write;
      if (fifo_write) begin
        fifo_write_data_s9 <= {fifo_hold_first, fifo_write_last, fifo_hold_data};
      end
    end
  end

  always @(posedge clk) begin
    if (fifo_write_s9) begin
      fifo_memory[fifo_write_ptr[PCPM_FIFO_AW-1:0]] <= fifo_write_data_s9;
    end
  end

  always @(posedge clk or negedge chip_rst_n) begin
    if (!chip_rst_n) begin
      fifo_write_ptr <= {(PCPM_FIFO_AW + 1) {1'b0}};
      fifo_read_ptr  <= {(PCPM_FIFO_AW + 1) {1'b0}};
    end else begin
      if (fifo_write_s9) begin
        fifo_write_ptr <= fifo_write_ptr + 1'b1;
      end
      if (out_pop) begin
        fifo_read_ptr <= fifo_read_ptr + 1'b1;
      end
    end
  end

  assign fifo_ready = (fifo_write_ptr != fifo_read_ptr);
  assign fifo_head  = fifo_memory[fifo_read_ptr[PCPM_FIFO_AW-1:0]];

endmodule

`default_nettype wire
