// ============================================================================
// fs_fifo_formal.sv : held byte, FIFO and output register proof
// ============================================================================

`default_nettype none

module fs_fifo_formal (
    input wire       clk,
    input wire       chip_rst_n,
    input wire       cut,
    input wire       pack_valid_s8,
    input wire [7:0] pack_data_s8,
    input wire       pack_first_s8,
    input wire       pack_last_s8,
    input wire       pack_busy_s8,
    input wire       m_axis_tready
);

  `include "pcpm_defs.vh"

  localparam integer DEPTH = PCPM_FIFO_DEPTH;
  localparam integer COUNT_W = PCPM_FIFO_AW + 1;
  localparam integer WORD_W = 10;

  // ==========================================================================
  // Design
  // ==========================================================================
  wire       fifo_ready;
  wire [9:0] fifo_head;
  wire       out_pop;
  wire       out_transfer;
  wire       m_axis_tvalid;
  wire [7:0] m_axis_tdata;
  wire       m_axis_tuser;
  wire       m_axis_tlast;
  wire       fifo_ev_overflow;
  wire       fifo_overflow;
  wire       fifo_ev_drop_byte;
  wire       fifo_ev_trunc_frame;
  wire       fifo_ev_frame_done;

  pcpm_fs_fifo u_fifo (
      .clk                (clk),
      .chip_rst_n         (chip_rst_n),
      .cut                (cut),
      .pack_valid_s8      (pack_valid_s8),
      .pack_data_s8       (pack_data_s8),
      .pack_first_s8      (pack_first_s8),
      .pack_last_s8       (pack_last_s8),
      .pack_busy_s8       (pack_busy_s8),
      .out_pop            (out_pop),
      .out_transfer       (out_transfer),
      .fifo_ready         (fifo_ready),
      .fifo_head          (fifo_head),
      .fifo_ev_overflow   (fifo_ev_overflow),
      .fifo_overflow      (fifo_overflow),
      .fifo_ev_drop_byte  (fifo_ev_drop_byte),
      .fifo_ev_trunc_frame(fifo_ev_trunc_frame),
      .fifo_ev_frame_done (fifo_ev_frame_done)
  );

  pcpm_fs_out u_out (
      .clk          (clk),
      .chip_rst_n   (chip_rst_n),
      .fifo_ready   (fifo_ready),
      .fifo_head    (fifo_head),
      .out_pop      (out_pop),
      .out_transfer (out_transfer),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast)
  );

  // ==========================================================================
  // Reset and first clock
  // ==========================================================================
  reg f_first = 1'b1;
  reg f_past_run = 1'b0;

  always @(posedge clk) begin
    f_first    <= 1'b0;
    f_past_run <= chip_rst_n;
  end

  always @(*) begin
    if (f_first) assume (!chip_rst_n);
  end

  // ==========================================================================
  // Packer behavior
  // ==========================================================================
  // The packer sends a frame as a first byte, later bytes and a last byte,
  // stays busy until the last byte and forgets its frame at a cut. The next
  // frame may start in any clock after the last byte, the next one included.
  reg f_pack_open;

  always @(posedge clk or negedge chip_rst_n) begin
    if (!chip_rst_n) begin
      f_pack_open <= 1'b0;
    end else begin
      if (cut) f_pack_open <= 1'b0;
      else if (pack_valid_s8) f_pack_open <= !pack_last_s8;
    end
  end

  always @(*) begin
    assume (!(pack_valid_s8 && pack_first_s8 && f_pack_open));
    assume (!(pack_valid_s8 && !pack_first_s8 && !f_pack_open));
    if (pack_valid_s8 ? !pack_last_s8 : f_pack_open) assume (pack_busy_s8);
  end

  // ==========================================================================
  // Word counts and tracked words
  // ==========================================================================
  // Word numbers count FIFO writes and output transfers. Two symbolic word
  // numbers are followed through the FIFO: word T and the word before it.
  wire [WORD_W-1:0] f_write_word;
  wire [WORD_W-1:0] f_out_word;

  assign f_write_word = {u_fifo.fifo_hold_first, u_fifo.fifo_write_last, u_fifo.fifo_hold_data};
  assign f_out_word   = {m_axis_tuser, m_axis_tlast, m_axis_tdata};

  reg [COUNT_W-1:0] f_written;
  reg [COUNT_W-1:0] f_sent;
  reg               f_write_closed;
  reg               f_out_closed;

  always @(posedge clk or negedge chip_rst_n) begin
    if (!chip_rst_n) begin
      f_written      <= {COUNT_W{1'b0}};
      f_sent         <= {COUNT_W{1'b0}};
      f_write_closed <= 1'b1;
      f_out_closed   <= 1'b1;
    end else begin
      if (u_fifo.fifo_write) begin
        f_written      <= f_written + 1'b1;
        f_write_closed <= u_fifo.fifo_write_last;
      end
      if (out_transfer) begin
        f_sent       <= f_sent + 1'b1;
        f_out_closed <= m_axis_tlast;
      end
    end
  end

  // The target keeps its free initial value
  reg [COUNT_W-1:0] f_target;

  always @(posedge clk) f_target <= f_target;

  wire [COUNT_W-1:0] f_target_prev;

  assign f_target_prev = f_target - 1'b1;

  wire [COUNT_W-1:0] f_fill;
  wire [COUNT_W-1:0] f_stored;

  assign f_fill   = f_written - f_sent;
  assign f_stored = u_fifo.fifo_write_ptr - u_fifo.fifo_read_ptr;

  wire              f_busy_0;
  wire              f_busy_1;
  wire [WORD_W-1:0] f_word_0;
  wire [WORD_W-1:0] f_word_1;

  fs_fifo_track #(
      .COUNT_W(COUNT_W),
      .WORD_W (WORD_W)
  ) u_track_0 (
      .clk         (clk),
      .chip_rst_n  (chip_rst_n),
      .index       (f_target_prev),
      .written     (f_written),
      .sent        (f_sent),
      .write       (u_fifo.fifo_write),
      .write_word  (f_write_word),
      .stage       (u_fifo.fifo_write_s9),
      .stage_word  (u_fifo.fifo_write_data_s9),
      .stored_word (u_fifo.fifo_memory[f_target_prev[PCPM_FIFO_AW-1:0]]),
      .out_valid   (m_axis_tvalid),
      .out_transfer(out_transfer),
      .out_word    (f_out_word),
      .busy        (f_busy_0),
      .word        (f_word_0)
  );

  fs_fifo_track #(
      .COUNT_W(COUNT_W),
      .WORD_W (WORD_W)
  ) u_track_1 (
      .clk         (clk),
      .chip_rst_n  (chip_rst_n),
      .index       (f_target),
      .written     (f_written),
      .sent        (f_sent),
      .write       (u_fifo.fifo_write),
      .write_word  (f_write_word),
      .stage       (u_fifo.fifo_write_s9),
      .stage_word  (u_fifo.fifo_write_data_s9),
      .stored_word (u_fifo.fifo_memory[f_target[PCPM_FIFO_AW-1:0]]),
      .out_valid   (m_axis_tvalid),
      .out_transfer(out_transfer),
      .out_word    (f_out_word),
      .busy        (f_busy_1),
      .word        (f_word_1)
  );

  // ==========================================================================
  // Count and storage
  // ==========================================================================
  always @(*) begin
    if (chip_rst_n) begin
      assert (u_fifo.fifo_count == f_fill);
      assert (u_fifo.fifo_count <= DEPTH);
      assert (u_fifo.fifo_write_ptr == f_written - u_fifo.fifo_write_s9);
      assert (u_fifo.fifo_read_ptr == f_sent + m_axis_tvalid);
      assert (f_stored <= DEPTH);
      assert (!(u_fifo.fifo_write_s9 && f_stored == DEPTH));
      assert (!(u_fifo.fifo_open && u_fifo.fifo_count >= DEPTH));
    end
  end

  // ==========================================================================
  // Frames
  // ==========================================================================
  // Every byte the packer delivers outside a cut is held or dropped with a
  // strobe, every FIFO frame opens with tuser after a tlast, and a held
  // frame always has its close pending.
  always @(*) begin
    if (chip_rst_n) begin
      if (pack_valid_s8 && !cut) assert (u_fifo.fifo_take || u_fifo.fifo_drop_byte);
      if (u_fifo.fifo_write) assert (u_fifo.fifo_hold_first == f_write_closed);
      if (u_fifo.fifo_open) assert (u_fifo.fifo_hold_first == f_write_closed);
      if (!u_fifo.fifo_open) assert (f_write_closed);
      if (u_fifo.fifo_open) assert (f_pack_open || u_fifo.fifo_hold_last);
      if (f_pack_open) assert ((u_fifo.fifo_open && !u_fifo.fifo_hold_last) || u_fifo.fifo_drop);
      if (cut && u_fifo.fifo_open) assert (u_fifo.fifo_write && u_fifo.fifo_write_last);
      if (u_fifo.fifo_open && u_fifo.fifo_hold_last) begin
        assert (u_fifo.fifo_write && u_fifo.fifo_write_last);
      end
      if (out_transfer && f_sent == f_target) assert (m_axis_tuser == f_out_closed);
    end
  end

  // Frame marks of the tracked pair, for the induction
  always @(*) begin
    if (chip_rst_n) begin
      if (f_busy_0 && f_busy_1) assert (f_word_1[9] == f_word_0[8]);
      if (!f_busy_0 && f_busy_1) assert (f_word_1[9] == f_out_closed);
      if (!f_busy_0 && f_target == f_written) assert (f_write_closed == f_out_closed);
      if (f_busy_0 && f_target == f_written) assert (f_write_closed == f_word_0[8]);
      if (f_busy_1 && f_target == f_written - 1'b1) assert (f_write_closed == f_word_1[8]);
    end
  end

  // ==========================================================================
  // AXI4-Stream output
  // ==========================================================================
  reg              f_stall;
  reg [WORD_W-1:0] f_stall_word;

  always @(posedge clk) begin
    f_stall      <= m_axis_tvalid && !m_axis_tready;
    f_stall_word <= f_out_word;
  end

  always @(*) begin
    if (!chip_rst_n) assert (!m_axis_tvalid);
    if (f_past_run && chip_rst_n && f_stall) begin
      assert (m_axis_tvalid);
      assert (f_out_word == f_stall_word);
    end
  end

endmodule

// ============================================================================
// One tracked word
// ============================================================================
module fs_fifo_track #(
    parameter integer COUNT_W = 9,
    parameter integer WORD_W  = 10
) (
    input  wire               clk,
    input  wire               chip_rst_n,
    input  wire [COUNT_W-1:0] index,
    input  wire [COUNT_W-1:0] written,
    input  wire [COUNT_W-1:0] sent,
    input  wire               write,
    input  wire [ WORD_W-1:0] write_word,
    input  wire               stage,
    input  wire [ WORD_W-1:0] stage_word,
    input  wire [ WORD_W-1:0] stored_word,
    input  wire               out_valid,
    input  wire               out_transfer,
    input  wire [ WORD_W-1:0] out_word,
    output reg                busy,
    output reg  [ WORD_W-1:0] word
);

  wire [COUNT_W-1:0] ahead;
  wire [COUNT_W-1:0] fill;
  wire               in_flight;
  wire               in_stage;
  wire               in_output;

  assign ahead     = index - sent;
  assign fill      = written - sent;
  assign in_flight = ahead < fill;
  assign in_stage  = stage && (index == written - 1'b1);
  assign in_output = out_valid && (ahead == {COUNT_W{1'b0}});

  always @(posedge clk or negedge chip_rst_n) begin
    if (!chip_rst_n) begin
      busy <= 1'b0;
      word <= {WORD_W{1'b0}};
    end else if (write && written == index) begin
      busy <= 1'b1;
      word <= write_word;
    end else if (out_transfer && sent == index) begin
      busy <= 1'b0;
    end
  end

  // Order kept, nothing lost or duplicated
  always @(*) begin
    if (chip_rst_n && out_transfer && sent == index) begin
      assert (busy);
      assert (out_word == word);
    end
  end

  // Where the word is held
  always @(*) begin
    if (chip_rst_n) begin
      assert (busy == in_flight);
      if (busy && in_stage) assert (stage_word == word);
      if (busy && in_output) assert (out_word == word);
      if (busy && !in_stage && !in_output) assert (stored_word == word);
    end
  end

endmodule

`default_nettype wire
