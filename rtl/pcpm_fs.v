// ============================================================================
// pcpm_fs.v : frame synchronizer and byte stream output
// ============================================================================

`default_nettype none

module pcpm_fs (
    input  wire        clk,
    input  wire        chip_rst_n,
    input  wire        rst_n,
    input  wire [ 7:0] reg_bit_map,
    input  wire [63:0] reg_sync_pattern,
    input  wire [ 6:0] reg_sync_len,
    input  wire [ 5:0] reg_sync_tol,
    input  wire [ 3:0] reg_check_count,
    input  wire [ 3:0] reg_flywheel,
    input  wire [15:0] reg_frame_len,
    input  wire        reg_commit,
    input  wire        reg_commit_frame,
    input  wire        vit_sym_valid,
    input  wire [ 1:0] vit_sym,
    input  wire        vit_sym_restart,
    input  wire [ 2:0] sync_state,
    input  wire        sync_out_en,
    input  wire        sync_lost,
    input  wire        sync_alias_mark,
    output wire        m_axis_tvalid,
    input  wire        m_axis_tready,
    output wire [ 7:0] m_axis_tdata,
    output wire        m_axis_tuser,
    output wire        m_axis_tlast,
    output wire [ 1:0] fs_state,
    output wire        fs_ev_frame_lock,
    output wire        fs_ev_frame_loss,
    output wire        fs_ev_overflow,
    output wire        fs_overflow,
    output wire        fs_frames_held,
    output wire        fs_alias_held,
    output wire        fs_ev_drop_byte,
    output wire        fs_ev_trunc_frame,
    output wire        fs_ev_frame_done,
    output wire        fs_ev_sync_err,
    output reg         fs_hunt_long
);

  `include "pcpm_defs.vh"

  // ==========================================================================
  // Restart and cut
  // ==========================================================================
  // The output side takes the datapath reset as a cut, so a soft reset
  // closes the open frame instead of clearing it. A frame whose last bit
  // has reached the packer is not cut.
  // Decoded symbols after FINE up to the one that frame search starts on.
  // The traceback latency is at most twice the largest traceback depth.
  localparam integer ACQ_SKIP_W = 8;
  localparam [ACQ_SKIP_W-1:0] ACQ_SKIP_SYMS = 8'd192;

  wire                  fs_restart;
  wire                  fs_acq_state;
  wire                  fs_acq_skip;
  wire                  fs_acq_search;
  wire                  fs_cut;
  wire                  fs_chip_cut;
  wire                  pack_whole_s8;
  reg  [ACQ_SKIP_W-1:0] fs_acq_count;

  // The coarse search of the acquisition slips the symbol timing after
  // each dwell but the last, and the return slips end it, which moves every
  // later bit of the decoded stream. Frame search is therefore held
  // restarted while the acquisition searches (SEARCH and FINE) and until
  // 192 decoded symbols have come after FINE. The timing step (STEP) moves
  // the timing as well and is held the same way. It starts on the 192nd, which
  // comes at least 191 symbols into PLL and 136 more after the last slip,
  // beyond the traceback latency, so no bit it takes was decoded from
  // trellis columns before that slip. The count starts full, so a datapath
  // reset holds nothing back.
  assign fs_acq_state  = (sync_state == PCPM_ACQ_SEARCH) || (sync_state == PCPM_ACQ_FINE)
                      || (sync_state == PCPM_ACQ_STEP);
  assign fs_acq_skip   = (fs_acq_count != ACQ_SKIP_SYMS);
  assign fs_acq_search = fs_acq_state || fs_acq_skip;
  assign fs_restart    = vit_sym_restart || reg_commit_frame || fs_acq_search;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fs_acq_count <= ACQ_SKIP_SYMS;
    end else if (fs_acq_state) begin
      fs_acq_count <= {ACQ_SKIP_W{1'b0}};
    end else if (vit_sym_valid && fs_acq_skip) begin
      fs_acq_count <= fs_acq_count + {{(ACQ_SKIP_W - 1) {1'b0}}, 1'b1};
    end
  end
  assign fs_cut      = fs_restart || reg_commit || !sync_out_en || sync_lost;
  assign fs_chip_cut = (fs_cut && !pack_whole_s8) || !rst_n;

  // ==========================================================================
  // Datapath reset domain
  // ==========================================================================
  wire        frame_start_s7;
  wire        frame_bit_valid_s7;
  wire        frame_bit_s7;
  wire [ 6:0] frame_len;
  wire [15:0] frame_last_bit;
  wire        pack_valid_s8;
  wire [ 7:0] pack_data_s8;
  wire        pack_first_s8;
  wire        pack_last_s8;
  wire        pack_busy_s8;

  pcpm_fs_sync u_sync (
      .clk               (clk),
      .rst_n             (rst_n),
      .reg_bit_map       (reg_bit_map),
      .reg_sync_pattern  (reg_sync_pattern),
      .reg_sync_len      (reg_sync_len),
      .reg_sync_tol      (reg_sync_tol),
      .reg_check_count   (reg_check_count),
      .reg_flywheel      (reg_flywheel),
      .reg_frame_len     (reg_frame_len),
      .restart           (fs_restart),
      .hold              (sync_lost),
      .alias_mark        (sync_alias_mark),
      .vit_sym_valid     (vit_sym_valid),
      .vit_sym           (vit_sym),
      .frame_state_s7    (fs_state),
      .frame_ev_lock_s7  (fs_ev_frame_lock),
      .frame_ev_loss_s7  (fs_ev_frame_loss),
      .frame_ev_err_s7   (fs_ev_sync_err),
      .frame_start_s7    (frame_start_s7),
      .frame_bit_valid_s7(frame_bit_valid_s7),
      .frame_bit_s7      (frame_bit_s7),
      .frame_held_s7     (fs_frames_held),
      .frame_alias_held_s7(fs_alias_held),
      .frame_len         (frame_len),
      .frame_last_bit    (frame_last_bit)
  );

  pcpm_fs_pack u_pack (
      .clk               (clk),
      .rst_n             (rst_n),
      .cut               (fs_cut),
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
  // Search length
  // ==========================================================================
  // W = F/2 + ceil(L/2) + 32 decoded symbols of TRACK, a whole pattern of
  // random framed data from any start
  localparam integer HUNT_W = 17;
  localparam [HUNT_W-1:0] HUNT_MARGIN = 17'd33;

  reg  [HUNT_W-1:0] fs_hunt_limit;
  reg  [HUNT_W-1:0] fs_hunt_count;

  wire [HUNT_W-1:0] fs_hunt_half = {11'd0, frame_len[6:1]} + {16'd0, frame_len[0]};
  wire [HUNT_W-1:0] fs_hunt_next = fs_hunt_count + {{(HUNT_W - 1) {1'b0}}, 1'b1};
  wire              fs_hunt_search = (fs_state == PCPM_FRM_SEARCH) && sync_out_en && !sync_lost;
  wire              fs_hunt_take = vit_sym_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fs_hunt_limit <= {HUNT_W{1'b1}};
    end else begin
      fs_hunt_limit <= {2'b00, frame_last_bit[15:1]} + HUNT_MARGIN + fs_hunt_half;
    end
  end

  // The symbol in the clock of a restart is the first one after it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fs_hunt_count <= {HUNT_W{1'b0}};
      fs_hunt_long  <= 1'b0;
    end else if (!fs_hunt_search) begin
      fs_hunt_count <= {HUNT_W{1'b0}};
      fs_hunt_long  <= 1'b0;
    end else if (fs_restart) begin
      fs_hunt_count <= {{(HUNT_W - 1) {1'b0}}, fs_hunt_take};
      fs_hunt_long  <= 1'b0;
    end else if (fs_hunt_take && fs_hunt_count < fs_hunt_limit) begin
      fs_hunt_count <= fs_hunt_next;
      fs_hunt_long  <= fs_hunt_next >= fs_hunt_limit;
    end
  end

  // ==========================================================================
  // Chip reset domain
  // ==========================================================================
  // In LOCK and FLYWHEEL the next frame start is due, so the overflow flag
  // is held between frames as well as inside them.
  wire       fs_frames_due;
  wire       fs_pack_busy;
  wire       fifo_ready;
  wire [9:0] fifo_head;
  wire       out_pop;
  wire       out_transfer;

  assign fs_frames_due = (fs_state == PCPM_FRM_LOCK) || (fs_state == PCPM_FRM_FLYWHEEL);
  assign fs_pack_busy  = pack_busy_s8 || fs_frames_due;

  pcpm_fs_fifo u_fifo (
      .clk                (clk),
      .chip_rst_n         (chip_rst_n),
      .cut                (fs_chip_cut),
      .pack_valid_s8      (pack_valid_s8),
      .pack_data_s8       (pack_data_s8),
      .pack_first_s8      (pack_first_s8),
      .pack_last_s8       (pack_last_s8),
      .pack_busy_s8       (fs_pack_busy),
      .out_pop            (out_pop),
      .out_transfer       (out_transfer),
      .fifo_ready         (fifo_ready),
      .fifo_head          (fifo_head),
      .fifo_ev_overflow   (fs_ev_overflow),
      .fifo_overflow      (fs_overflow),
      .fifo_ev_drop_byte  (fs_ev_drop_byte),
      .fifo_ev_trunc_frame(fs_ev_trunc_frame),
      .fifo_ev_frame_done (fs_ev_frame_done)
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

endmodule

`default_nettype wire
