// ============================================================================
// pcpm_fs_chk.sv : frame output handshake and FIFO checker
// ============================================================================

`timescale 1ns / 1ps

module pcpm_fs_chk (
    input logic        clk,
    input logic        chip_rst_n,
    input logic        rst_n,
    input logic        vit_sym_valid,
    input logic        m_axis_tvalid,
    input logic        m_axis_tready,
    input logic [ 7:0] m_axis_tdata,
    input logic        m_axis_tuser,
    input logic        m_axis_tlast,
    input logic [ 8:0] fifo_count,
    input logic        fifo_open,
    input logic        fifo_hold_last,
    input logic        fifo_write,
    input logic        pack_valid_s8,
    input logic        frame_start_s7,
    input logic        pack_open,
    input logic        fs_ev_frame_done,
    input logic        fs_ev_trunc_frame,
    input logic        fifo_cut,
    input logic        fifo_take,
    input logic        fifo_drop_byte,
    input logic        fifo_write_last,
    input logic        fifo_hold_first,
    input logic [ 7:0] fifo_hold_data,
    input logic        pack_first_s8,
    input logic        pack_last_s8,
    input logic        pack_busy_s8,
    input logic        frame_bit_valid_s7,
    input logic [15:0] frame_last_bit,
    input logic        fs_cut
);

  localparam int DEPTH = 256;

  int unsigned       error_count;

  wire         [9:0] payload = {m_axis_tuser, m_axis_tlast, m_axis_tdata};
  wire               xfer = m_axis_tvalid && m_axis_tready;

  // ==========================================================================
  // AXI4-Stream output
  // ==========================================================================
  a_valid_held :
  assert property (@(posedge clk) disable iff (!chip_rst_n) m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid)
  else begin
    error_count++;
    $error("pcpm_fs_chk: tvalid fell without a transfer");
  end

  a_payload_held :
  assert property (@(posedge clk) disable iff (!chip_rst_n) m_axis_tvalid && !m_axis_tready |=> $stable(
      payload
  ))
  else begin
    error_count++;
    $error("pcpm_fs_chk: tdata, tuser or tlast changed while stalled");
  end

  a_valid_known :
  assert property (@(posedge clk) disable iff (!chip_rst_n) !$isunknown(m_axis_tvalid))
  else begin
    error_count++;
    $error("pcpm_fs_chk: tvalid unknown");
  end

  a_payload_known :
  assert property (@(posedge clk) disable iff (!chip_rst_n) m_axis_tvalid |-> !$isunknown(payload))
  else begin
    error_count++;
    $error("pcpm_fs_chk: payload unknown while tvalid is high");
  end

  a_idle_in_reset :
  assert property (@(posedge clk) !chip_rst_n |-> m_axis_tvalid === 1'b0)
  else begin
    error_count++;
    $error("pcpm_fs_chk: tvalid high during the chip reset");
  end

  // ==========================================================================
  // Packet structure
  // ==========================================================================
  // tuser may only open a packet and every other byte must continue one
  logic in_packet;

  always_ff @(posedge clk or negedge chip_rst_n) begin
    if (!chip_rst_n) begin
      in_packet <= 1'b0;
    end else if (xfer) begin
      in_packet <= !m_axis_tlast;
    end
  end

  a_user_opens :
  assert property (@(posedge clk) disable iff (!chip_rst_n) xfer |-> (m_axis_tuser == !in_packet))
  else begin
    error_count++;
    $error("pcpm_fs_chk: tuser %0b with a packet %s", m_axis_tuser, in_packet ? "open" : "closed");
  end

  // ==========================================================================
  // FIFO
  // ==========================================================================
  a_count_bound :
  assert property (@(posedge clk) disable iff (!chip_rst_n) fifo_count <= DEPTH)
  else begin
    error_count++;
    $error("pcpm_fs_chk: FIFO count %0d above its depth", fifo_count);
  end

  a_held_has_room :
  assert property (@(posedge clk) disable iff (!chip_rst_n) fifo_open |-> fifo_count < DEPTH)
  else begin
    error_count++;
    $error("pcpm_fs_chk: a byte is held with no room left for it");
  end

  a_write_has_room :
  assert property (@(posedge clk) disable iff (!chip_rst_n) fifo_write |-> fifo_count < DEPTH)
  else begin
    error_count++;
    $error("pcpm_fs_chk: write to a full FIFO");
  end

  // Twin of the output FIFO proof for a frame that starts in the flush clock
  a_flush_takes_next :
  assert property (@(posedge clk) disable iff (!chip_rst_n)
      fifo_open && fifo_hold_last && pack_valid_s8 && !fifo_cut |->
      fifo_write && fifo_write_last && (fifo_take || fifo_drop_byte))
  else begin
    error_count++;
    $error("pcpm_fs_chk: a byte in the flush clock was neither held nor counted");
  end

  a_one_outcome :
  assert property (@(posedge clk) disable iff (!chip_rst_n) !(fs_ev_frame_done && fs_ev_trunc_frame))
  else begin
    error_count++;
    $error("pcpm_fs_chk: a frame was both completed and truncated");
  end

  // ==========================================================================
  // Word order and frames through the held byte and FIFO
  // ==========================================================================
  // Twins of the output FIFO proof. Every written word is queued here and
  // must leave next, whole, and the count must match the queue.
  logic [9:0] written_queue  [$];
  logic [9:0] expected_word;
  logic       expected_any;
  int         expected_count;
  logic       write_closed;
  logic       packer_open;

  always_comb begin
    expected_any   = written_queue.size() > 0;
    expected_word  = expected_any ? written_queue[0] : 10'd0;
    expected_count = written_queue.size();
  end

  always_ff @(posedge clk or negedge chip_rst_n) begin
    if (!chip_rst_n) begin
      written_queue.delete();
      write_closed <= 1'b1;
      packer_open  <= 1'b0;
    end else begin
      if (xfer && expected_any) written_queue.pop_front();
      if (fifo_write) begin
        written_queue.push_back({fifo_hold_first, fifo_write_last, fifo_hold_data});
        write_closed <= fifo_write_last;
      end
      if (fifo_cut) packer_open <= 1'b0;
      else if (pack_valid_s8) packer_open <= !pack_last_s8;
    end
  end

  // Packer frame marks and frame length, twins of the packer proof
  logic [12:0] frame_bytes;
  logic [15:0] frame_last_kept;

  always_ff @(posedge clk or negedge chip_rst_n) begin
    if (!chip_rst_n) begin
      frame_bytes     <= 13'd0;
      frame_last_kept <= 16'd0;
    end else begin
      if (fifo_cut) frame_bytes <= 13'd0;
      else if (pack_valid_s8) frame_bytes <= pack_last_s8 ? 13'd0 : frame_bytes + 13'd1;
      if (frame_start_s7 && frame_bit_valid_s7 && !fs_cut) frame_last_kept <= frame_last_bit;
    end
  end

  a_pack_first_opens :
  assert property (@(posedge clk) disable iff (!chip_rst_n || !rst_n)
      pack_valid_s8 |-> pack_first_s8 == !packer_open)
  else begin
    error_count++;
    $error("pcpm_fs_chk: packer byte with tuser %0b and a frame %s", pack_first_s8,
           packer_open ? "open" : "closed");
  end

  a_pack_busy :
  assert property (@(posedge clk) disable iff (!chip_rst_n || !rst_n)
      (pack_valid_s8 ? !pack_last_s8 : packer_open) |-> pack_busy_s8)
  else begin
    error_count++;
    $error("pcpm_fs_chk: packer idle before the last byte of its frame");
  end

  a_pack_frame_bytes :
  assert property (@(posedge clk) disable iff (!chip_rst_n || !rst_n)
      pack_valid_s8 && pack_last_s8 |-> frame_bytes == frame_last_kept[15:3])
  else begin
    error_count++;
    $error("pcpm_fs_chk: frame closed after %0d bytes, %0d expected", frame_bytes + 1,
           frame_last_kept[15:3] + 1);
  end

  a_word_order :
  assert property (@(posedge clk) disable iff (!chip_rst_n)
      xfer |-> expected_any && payload == expected_word)
  else begin
    error_count++;
    $error("pcpm_fs_chk: word %03x sent where %03x was written next", payload, expected_word);
  end

  a_count_match :
  assert property (@(posedge clk) disable iff (!chip_rst_n) fifo_count == expected_count)
  else begin
    error_count++;
    $error("pcpm_fs_chk: FIFO count %0d with %0d words in flight", fifo_count, expected_count);
  end

  a_byte_kept_or_counted :
  assert property (@(posedge clk) disable iff (!chip_rst_n)
      pack_valid_s8 && !fifo_cut |-> fifo_take || fifo_drop_byte)
  else begin
    error_count++;
    $error("pcpm_fs_chk: a packer byte was neither held nor counted as dropped");
  end

  a_frame_opens_closed :
  assert property (@(posedge clk) disable iff (!chip_rst_n)
      fifo_write |-> fifo_hold_first == write_closed)
  else begin
    error_count++;
    $error("pcpm_fs_chk: FIFO frame mark tuser %0b after tlast %0b", fifo_hold_first, write_closed);
  end

  a_cut_closes :
  assert property (@(posedge clk) disable iff (!chip_rst_n)
      fifo_cut && fifo_open |-> fifo_write && fifo_write_last)
  else begin
    error_count++;
    $error("pcpm_fs_chk: a cut left the held frame without tlast");
  end

  a_last_flushed :
  assert property (@(posedge clk) disable iff (!chip_rst_n)
      fifo_open && fifo_hold_last |-> fifo_write && fifo_write_last)
  else begin
    error_count++;
    $error("pcpm_fs_chk: the held last byte of a frame was not written at once");
  end

  a_close_pending :
  assert property (@(posedge clk) disable iff (!chip_rst_n)
      fifo_open |-> packer_open || fifo_hold_last)
  else begin
    error_count++;
    $error("pcpm_fs_chk: a frame is held with no byte left to close it");
  end

  // ==========================================================================
  // Input rules and frame spacing
  // ==========================================================================
  a_symbol_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) vit_sym_valid |=> !vit_sym_valid)
  else begin
    error_count++;
    $error("pcpm_fs_chk: symbols on adjacent clocks");
  end

  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) frame_start_s7 |-> !pack_open)
  else begin
    error_count++;
    $error("pcpm_fs_chk: frame start while the packer holds a frame");
  end

endmodule

bind pcpm_fs pcpm_fs_chk u_fs_chk (
    .clk               (clk),
    .chip_rst_n        (chip_rst_n),
    .rst_n             (rst_n),
    .vit_sym_valid     (vit_sym_valid),
    .m_axis_tvalid     (m_axis_tvalid),
    .m_axis_tready     (m_axis_tready),
    .m_axis_tdata      (m_axis_tdata),
    .m_axis_tuser      (m_axis_tuser),
    .m_axis_tlast      (m_axis_tlast),
    .fifo_count        (u_fifo.fifo_count),
    .fifo_open         (u_fifo.fifo_open),
    .fifo_hold_last    (u_fifo.fifo_hold_last),
    .fifo_write        (u_fifo.fifo_write),
    .pack_valid_s8     (pack_valid_s8),
    .frame_start_s7    (frame_start_s7),
    .pack_open         (u_pack.pack_open),
    .fs_ev_frame_done  (fs_ev_frame_done),
    .fs_ev_trunc_frame (fs_ev_trunc_frame),
    .fifo_cut          (fs_chip_cut),
    .fifo_take         (u_fifo.fifo_take),
    .fifo_drop_byte    (u_fifo.fifo_drop_byte),
    .fifo_write_last   (u_fifo.fifo_write_last),
    .fifo_hold_first   (u_fifo.fifo_hold_first),
    .fifo_hold_data    (u_fifo.fifo_hold_data),
    .pack_first_s8     (pack_first_s8),
    .pack_last_s8      (pack_last_s8),
    .pack_busy_s8      (pack_busy_s8),
    .frame_bit_valid_s7(frame_bit_valid_s7),
    .frame_last_bit    (frame_last_bit),
    .fs_cut            (fs_cut)
);

// ============================================================================
// Cover points
// ============================================================================
module pcpm_fs_cov (
    input logic clk,
    input logic chip_rst_n,
    input logic rst_n,
    input logic fifo_open,
    input logic fs_restart,
    input logic reg_commit,
    input logic sync_out_en,
    input logic sync_lost
);

  // Cuts of an open frame, by cause
  c_fs_cut_restart :
  cover property (@(posedge clk) disable iff (!chip_rst_n) fifo_open && rst_n && fs_restart);

  c_fs_cut_commit :
  cover property (@(posedge clk) disable iff (!chip_rst_n) fifo_open && rst_n && reg_commit);

  c_fs_cut_unlock :
  cover property (@(posedge clk) disable iff (!chip_rst_n)
      fifo_open && rst_n && !sync_out_en && !sync_lost);

  c_fs_cut_lost :
  cover property (@(posedge clk) disable iff (!chip_rst_n) fifo_open && rst_n && sync_lost);

  c_fs_cut_reset :
  cover property (@(posedge clk) disable iff (!chip_rst_n) fifo_open && !rst_n);

endmodule

module pcpm_fs_sync_cov (
    input logic       clk,
    input logic       rst_n,
    input logic       restart,
    input logic [1:0] frame_state_s7,
    input logic       frame_bit_valid_s7,
    input logic       frame_start_s7,
    input logic       frame_held_s7,
    input logic       frame_confirmed_s7,
    input logic       hold
);

  localparam logic [1:0] SEARCH = 2'd0;
  localparam logic [1:0] CHECK = 2'd1;
  localparam logic [1:0] LOCK = 2'd2;
  localparam logic [1:0] FLYWHEEL = 2'd3;

  // Bit position inside the dibit, counted from the restart
  logic second_bit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) second_bit <= 1'b0;
    else if (restart) second_bit <= 1'b0;
    else if (frame_bit_valid_s7) second_bit <= !second_bit;
  end

  // Frame state transitions
  c_fs_search_check :
  cover property (@(posedge clk) disable iff (!rst_n)
      $past(frame_state_s7) == SEARCH && frame_state_s7 == CHECK);

  c_fs_search_lock :
  cover property (@(posedge clk) disable iff (!rst_n)
      $past(frame_state_s7) == SEARCH && frame_state_s7 == LOCK);

  c_fs_check_search :
  cover property (@(posedge clk) disable iff (!rst_n)
      $past(frame_state_s7) == CHECK && frame_state_s7 == SEARCH);

  c_fs_check_lock :
  cover property (@(posedge clk) disable iff (!rst_n)
      $past(frame_state_s7) == CHECK && frame_state_s7 == LOCK);

  c_fs_lock_flywheel :
  cover property (@(posedge clk) disable iff (!rst_n)
      $past(frame_state_s7) == LOCK && frame_state_s7 == FLYWHEEL);

  c_fs_flywheel_lock :
  cover property (@(posedge clk) disable iff (!rst_n)
      $past(frame_state_s7) == FLYWHEEL && frame_state_s7 == LOCK);

  c_fs_flywheel_search :
  cover property (@(posedge clk) disable iff (!rst_n)
      $past(frame_state_s7) == FLYWHEEL && frame_state_s7 == SEARCH);

  c_fs_lock_search :
  cover property (@(posedge clk) disable iff (!rst_n)
      $past(frame_state_s7) == LOCK && frame_state_s7 == SEARCH);

  // Frames held back in LOCK, from entry and after delivery, and released
  c_fs_held_entry :
  cover property (@(posedge clk) disable iff (!rst_n)
      $past(frame_state_s7) == CHECK && frame_state_s7 == LOCK && frame_held_s7);

  c_fs_held_dropout :
  cover property (@(posedge clk) disable iff (!rst_n)
      $past(frame_state_s7) == LOCK && !$past(frame_held_s7) && frame_held_s7 && hold);

  c_fs_held_released :
  cover property (@(posedge clk) disable iff (!rst_n)
      $past(frame_held_s7) && !frame_held_s7 && frame_state_s7 == LOCK);

  // A missed check of a lock that no check has confirmed returns to SEARCH
  c_fs_unconfirmed_miss :
  cover property (@(posedge clk) disable iff (!rst_n)
      $past(frame_state_s7) == LOCK && frame_state_s7 == SEARCH && !$past(frame_confirmed_s7) &&
      !$past(restart));

  // Frame start on the first and on the second bit of a dibit
  c_fs_align_first :
  cover property (@(posedge clk) disable iff (!rst_n) frame_start_s7 && !second_bit);

  c_fs_align_second :
  cover property (@(posedge clk) disable iff (!rst_n) frame_start_s7 && second_bit);

endmodule

// ============================================================================
// Delivery release
// ============================================================================
module pcpm_fs_sync_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       restart,
    input logic       hold,
    input logic [1:0] frame_state_s7,
    input logic       frame_timed_s7,
    input logic       frame_start_s7,
    input logic       frame_confirmed_s7
);

  localparam logic [1:0] SEARCH = 2'd0;
  localparam logic [1:0] FLYWHEEL = 2'd3;

  int unsigned error_count;

  // Only SEARCH, a dropout or a restart withdraws the release
  a_release_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_timed_s7 && !restart && !hold && frame_state_s7 != SEARCH |=> frame_timed_s7)
  else begin
    error_count++;
    $error("pcpm_fs_sync_chk: the delivery release fell in frame lock");
  end

  // FLYWHEEL is entered only from an alignment that a sync check has
  // confirmed; an unconfirmed one returns to SEARCH on its first miss
  a_flywheel_confirmed :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(frame_state_s7) != FLYWHEEL && frame_state_s7 == FLYWHEEL |-> frame_confirmed_s7)
  else begin
    error_count++;
    $error("pcpm_fs_sync_chk: FLYWHEEL entered on an alignment no check has confirmed");
  end

  // A frame starts only from an alignment that a sync check has confirmed
  a_start_confirmed :
  assert property (@(posedge clk) disable iff (!rst_n) frame_start_s7 |-> frame_confirmed_s7)
  else begin
    error_count++;
    $error("pcpm_fs_sync_chk: a frame started on an alignment no check has confirmed");
  end

endmodule

module pcpm_fs_fifo_cov (
    input logic clk,
    input logic chip_rst_n,
    input logic cut,
    input logic fifo_open,
    input logic fifo_hold_last,
    input logic fifo_room,
    input logic pack_valid_s8,
    input logic pack_first_s8,
    input logic pack_last_s8
);

  logic offered;

  assign offered = !cut && !(fifo_open && fifo_hold_last) && pack_valid_s8 && !fifo_room;

  // Overflow at frame start, in mid-frame and on the last byte
  c_fs_overflow_start :
  cover property (@(posedge clk) disable iff (!chip_rst_n) offered && pack_first_s8);

  c_fs_overflow_mid :
  cover property (@(posedge clk) disable iff (!chip_rst_n)
      offered && !pack_first_s8 && fifo_open && !pack_last_s8);

  c_fs_overflow_last :
  cover property (@(posedge clk) disable iff (!chip_rst_n)
      offered && !pack_first_s8 && fifo_open && pack_last_s8);

endmodule

bind pcpm_fs pcpm_fs_cov u_fs_cov (
    .clk        (clk),
    .chip_rst_n (chip_rst_n),
    .rst_n      (rst_n),
    .fifo_open  (u_fifo.fifo_open),
    .fs_restart (fs_restart),
    .reg_commit (reg_commit),
    .sync_out_en(sync_out_en),
    .sync_lost  (sync_lost)
);

bind pcpm_fs_sync pcpm_fs_sync_cov u_sync_cov (.*);
bind pcpm_fs_sync pcpm_fs_sync_chk u_sync_chk (.*);
bind pcpm_fs_fifo pcpm_fs_fifo_cov u_fifo_cov (.*);
