// ============================================================================
// tb_fs.sv : pcpm_fs unit testbench
// ============================================================================

`timescale 1ns / 1ps

module tb_fs;

  // ==========================================================================
  // Clock and DUT
  // ==========================================================================
  logic        clk = 1'b0;
  logic        chip_rst_n;
  logic        rst_n;
  logic [ 7:0] reg_bit_map = 8'hE4;
  logic [63:0] reg_sync_pattern = 64'hFE6B_2840;
  logic [ 6:0] reg_sync_len = 7'd32;
  logic [ 5:0] reg_sync_tol = 6'd2;
  logic [ 3:0] reg_check_count = 4'd2;
  logic [ 3:0] reg_flywheel = 4'd3;
  logic [15:0] reg_frame_len = 16'd1024;
  logic        reg_commit = 1'b0;
  logic        reg_commit_frame = 1'b0;
  logic        vit_sym_valid = 1'b0;
  logic [ 1:0] vit_sym = 2'd0;
  logic        vit_sym_restart = 1'b0;
  logic [ 2:0] sync_state = 3'd5;
  logic        sync_out_en = 1'b1;
  logic        sync_lost = 1'b0;
  logic        m_axis_tvalid;
  logic        m_axis_tready = 1'b0;
  logic [ 7:0] m_axis_tdata;
  logic        m_axis_tuser;
  logic        m_axis_tlast;
  logic [ 1:0] fs_state;
  logic        fs_ev_frame_lock;
  logic        fs_ev_frame_loss;
  logic        fs_ev_overflow;
  logic        fs_overflow;
  logic        fs_frames_held;
  logic        fs_alias_held;
  logic        fs_ev_drop_byte;
  logic        fs_ev_trunc_frame;
  logic        fs_ev_frame_done;
  logic        fs_ev_sync_err;
  logic        fs_hunt_long;

  always #1 clk = ~clk;

  // Cycle watchdog, well above the clocks of every case together
  localparam longint WATCHDOG_CYCLES = 64'd10_000_000;
  longint watchdog_cycles = 0;

  always @(posedge clk) begin
    watchdog_cycles <= watchdog_cycles + 1;
    if (watchdog_cycles >= WATCHDOG_CYCLES)
      $fatal(1, "tb_fs: cycle watchdog at %0d cycles", watchdog_cycles);
  end

  pcpm_fs u_dut (
      .clk              (clk),
      .chip_rst_n       (chip_rst_n),
      .rst_n            (rst_n),
      .reg_bit_map      (reg_bit_map),
      .reg_sync_pattern (reg_sync_pattern),
      .reg_sync_len     (reg_sync_len),
      .reg_sync_tol     (reg_sync_tol),
      .reg_check_count  (reg_check_count),
      .reg_flywheel     (reg_flywheel),
      .reg_frame_len    (reg_frame_len),
      .reg_commit       (reg_commit),
      .reg_commit_frame (reg_commit_frame),
      .vit_sym_valid    (vit_sym_valid),
      .vit_sym          (vit_sym),
      .vit_sym_restart  (vit_sym_restart),
      .sync_state       (sync_state),
      .sync_out_en      (sync_out_en),
      .sync_lost        (sync_lost),
      .sync_alias_mark  (1'b0),
      .m_axis_tvalid    (m_axis_tvalid),
      .m_axis_tready    (m_axis_tready),
      .m_axis_tdata     (m_axis_tdata),
      .m_axis_tuser     (m_axis_tuser),
      .m_axis_tlast     (m_axis_tlast),
      .fs_state         (fs_state),
      .fs_ev_frame_lock (fs_ev_frame_lock),
      .fs_ev_frame_loss (fs_ev_frame_loss),
      .fs_ev_overflow   (fs_ev_overflow),
      .fs_overflow      (fs_overflow),
      .fs_frames_held   (fs_frames_held),
      .fs_alias_held    (fs_alias_held),
      .fs_ev_drop_byte  (fs_ev_drop_byte),
      .fs_ev_trunc_frame(fs_ev_trunc_frame),
      .fs_ev_frame_done (fs_ev_frame_done),
      .fs_ev_sync_err   (fs_ev_sync_err),
      .fs_hunt_long     (fs_hunt_long)
  );

  // ==========================================================================
  // Check counting
  // ==========================================================================
  int passed;
  int failed;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL [%0t] %s", $time, what);
    end
  endfunction

  // ==========================================================================
  // Data generator
  // ==========================================================================
  // xorshift32 with its own seed, so the stimulus is the same in every
  // simulator
  int unsigned rng_state = seeded_state(32'h1234_5678);
  // Stimulus seed from +SEED, as the top-level testbench takes it
  function automatic int unsigned seeded_state(int unsigned base);
    int unsigned seed = 1;
    int unsigned mixed;
    void'($value$plusargs("SEED=%d", seed));
    mixed = base ^ ((seed - 1) * 32'h9E37_79B9);
    return (mixed == 0) ? base : mixed;
  endfunction


  function automatic int unsigned rng_next();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int rng_range(int limit);
    return int'(rng_next() % limit);
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  localparam int DATA_RANDOM = 0;
  localparam int DATA_ZERO = 1;
  localparam int DATA_ONE = 2;
  localparam int DATA_ALT = 3;
  localparam int DATA_EMULATE = 4;
  localparam int DATA_MIDPOINT = 5;
  localparam int DATA_ALT_SYMBOLS = 6;
  localparam int DATA_QUARTER = 7;
  localparam int DATA_QUARTER_LESS = 8;
  localparam int DATA_WORD = 9;
  localparam int DATA_FILL_FLAT = 10;
  localparam int DATA_FILL_STEP = 11;
  localparam int DATA_STEP_EIGHTH = 12;
  localparam int DATA_STEP_LESS = 13;
  localparam int DATA_FILL_B4 = 14;
  localparam int DATA_FILL_B4_ERROR = 15;

  bit stim_bits[$];

  // per-symbol controls, applied at the start of the symbol's slot
  int ctl_lost[int];
  int ctl_oen[int];
  int ctl_commit[int];
  int ctl_commit_frame[int];
  int ctl_restart[int];
  int ctl_soft_reset[int];
  int ctl_chip_reset[int];
  int ctl_consumer[int];
  int ctl_budget[int];
  int ctl_skip[int];
  int ctl_acq[int];

  int sym_gap = 16;

  function automatic void stim_clear();
    stim_bits.delete();
    ctl_lost.delete();
    ctl_oen.delete();
    ctl_commit.delete();
    ctl_commit_frame.delete();
    ctl_restart.delete();
    ctl_soft_reset.delete();
    ctl_chip_reset.delete();
    ctl_consumer.delete();
    ctl_budget.delete();
    ctl_skip.delete();
    ctl_acq.delete();
  endfunction

  function automatic int cfg_len();
    int length = reg_sync_len;
    if (length < 16) length = 16;
    if (length > 64) length = 64;
    return length;
  endfunction

  function automatic int cfg_frame();
    int length = reg_frame_len & 16'hFFF8;
    if (length < 64) length = 64;
    return length;
  endfunction

  function automatic void add_random(int count);
    for (int i = 0; i < count; i++) stim_bits.push_back(rng_next() >> 31);
  endfunction

  // sync pattern with errors bits flipped at spread positions
  function automatic void add_pattern(int errors);
    int length = cfg_len();
    bit value;
    for (int i = 0; i < length; i++) begin
      value = reg_sync_pattern[length-1-i];
      if (errors > 0 && (i % (length / errors)) == 0 && (i / (length / errors)) < errors) begin
        value = !value;
      end
      stim_bits.push_back(value);
    end
  endfunction

  function automatic void add_payload(int count, int mode);
    int length = cfg_len();
    int start = stim_bits.size();
    for (int i = 0; i < count; i++) begin
      case (mode)
        DATA_ZERO: stim_bits.push_back(1'b0);
        DATA_ONE:  stim_bits.push_back(1'b1);
        DATA_ALT:  stim_bits.push_back(i[0]);
        DATA_ALT_SYMBOLS, DATA_QUARTER, DATA_QUARTER_LESS, DATA_WORD: stim_bits.push_back(i[1] ^ i[0]);
        // fill bytes 0x40 and 0x1B, on the symbol grid of the stream
        DATA_FILL_FLAT, DATA_STEP_EIGHTH, DATA_STEP_LESS: stim_bits.push_back(8'h40 >> (7 - (start + i) % 8));
        DATA_FILL_STEP: stim_bits.push_back(8'h1B >> (7 - (start + i) % 8));
        DATA_FILL_B4, DATA_FILL_B4_ERROR: stim_bits.push_back(8'hB4 >> (7 - (start + i) % 8));
        default:   stim_bits.push_back(rng_next() >> 31);
      endcase
    end
    // one 0x6969 word mid-payload
    if (mode == DATA_WORD) begin
      for (int i = 0; i < 16; i++) stim_bits[start+count/2-8+i] = 16'h6969 >> (15 - i);
    end
    // Alternating symbols with the upper bit of a symbol flipped every 8
    // bits of the payload span. Each flip makes two bits vary and two
    // symbols step, so a quarter of the span varies and half of it steps.
    // The last flip moves to the last span bit, whose partner falls outside.
    if (mode == DATA_QUARTER || mode == DATA_QUARTER_LESS) begin
      for (int i = 20 + start % 2; i + 8 <= count - 12 + start % 2; i += 8) begin
        stim_bits[start+i] = !stim_bits[start+i];
      end
      if (mode == DATA_QUARTER_LESS) begin
        stim_bits[start+count-20+start%2] = !stim_bits[start+count-20+start%2];
        stim_bits[start+count-13] = !stim_bits[start+count-13];
      end
    end
    // Fill 0x40 with the last symbol of some bytes raised from index 0 to
    // 2. Each raise makes that symbol and the one two later step, four bits
    // inside the span, so ceil(s/32) raises make an eighth of the span s
    // step and one raise fewer holds the payload back.
    if (mode == DATA_STEP_EIGHTH || mode == DATA_STEP_LESS) begin
      int raises = (count - 32 + 31) / 32 - (mode == DATA_STEP_LESS);
      for (int i = 20; i + 20 <= count && raises > 0; i++) begin
        if ((start + i) % 8 == 6) begin
          stim_bits[start+i] = 1'b1;
          raises--;
        end
      end
    end
    // one bit error in the middle of the span
    if (mode == DATA_FILL_B4_ERROR) stim_bits[start+count/2] = !stim_bits[start+count/2];
    // a copy of the pattern inside the payload, at an odd offset
    if (mode == DATA_EMULATE && count > length + 101) begin
      for (int i = 0; i < length; i++) stim_bits[start+101+i] = reg_sync_pattern[length-1-i];
    end
    // a copy at the frame midpoint, so both alignments pass every check
    if (mode == DATA_MIDPOINT) begin
      for (int i = 0; i < length; i++) begin
        stim_bits[start+cfg_frame()/2-length+i] = reg_sync_pattern[length-1-i];
      end
    end
  endfunction

  // frames[f] gets errors[f] sync bit errors (-1 leaves the pattern out)
  function automatic void add_frames(int count, int mode, int errors[$]);
    int length = cfg_len();
    int frame = cfg_frame();
    int errs;
    for (int f = 0; f < count; f++) begin
      errs = (f < errors.size()) ? errors[f] : 0;
      if (errs < 0) add_random(length);
      else add_pattern(errs);
      add_payload(frame - length, mode);
    end
  endfunction

  function automatic int frame_symbol(int pad, int frame_index);
    return (pad + frame_index * cfg_frame()) / 2;
  endfunction

  // ==========================================================================
  // Consumer
  // ==========================================================================
  localparam int CONS_READY = 0;
  localparam int CONS_RANDOM = 1;
  localparam int CONS_BUDGET = 2;

  int cons_mode = CONS_READY;
  int cons_budget = 0;
  int cons_permille = 700;

  always @(negedge clk) begin
    case (cons_mode)
      CONS_RANDOM: m_axis_tready <= (rng_range(1000) < cons_permille);
      CONS_BUDGET: m_axis_tready <= (cons_budget > 0);
      default:     m_axis_tready <= 1'b1;
    endcase
  end

  // ==========================================================================
  // Output monitor and event counts
  // ==========================================================================
  bit [7:0] rx_data[$];
  int rx_len[$];
  int rx_open;
  int rx_count;
  int rx_stray;
  int rx_restarted;
  int cnt_lock, cnt_loss, cnt_err, cnt_ovf, cnt_drop, cnt_trunc, cnt_done;
  // frame states in the order entered
  bit [1:0] st_trace[$];
  bit [1:0] st_last;

  always @(posedge clk) begin
    if (!chip_rst_n) begin
      rx_open = 0;
    end else begin
      if (m_axis_tvalid && m_axis_tready) begin
        if (cons_mode == CONS_BUDGET && cons_budget > 0) cons_budget--;
        if (!m_axis_tuser && !rx_open) rx_stray++;
        if (m_axis_tuser && rx_open) rx_restarted++;
        if (m_axis_tuser) rx_count = 0;
        rx_data.push_back(m_axis_tdata);
        rx_count++;
        rx_open = 1;
        if (m_axis_tlast) begin
          rx_len.push_back(rx_count);
          rx_open  = 0;
          rx_count = 0;
        end
      end
      cnt_lock += fs_ev_frame_lock;
      cnt_loss += fs_ev_frame_loss;
      cnt_err += fs_ev_sync_err;
      cnt_ovf += fs_ev_overflow;
      cnt_drop += fs_ev_drop_byte;
      cnt_trunc += fs_ev_trunc_frame;
      cnt_done += fs_ev_frame_done;
      if (fs_state != st_last) st_trace.push_back(fs_state);
      st_last = fs_state;
    end
  end

  // a byte waiting in the FIFO must follow a transfer without a gap
  int bubbles;
  bit ovf_seen;
  bit prev_xfer;
  bit prev_fifo_ready;

  always @(posedge clk) begin
    if (!chip_rst_n) begin
      prev_xfer <= 1'b0;
      prev_fifo_ready <= 1'b0;
    end else begin
      if (prev_xfer && prev_fifo_ready && !m_axis_tvalid) bubbles++;
      if (fs_overflow) ovf_seen = 1'b1;
      prev_xfer <= m_axis_tvalid && m_axis_tready;
      prev_fifo_ready <= u_dut.u_fifo.fifo_ready;
    end
  end

  function automatic void rx_clear();
    rx_data.delete();
    rx_len.delete();
    rx_count     = 0;
    rx_stray     = 0;
    rx_restarted = 0;
    bubbles      = 0;
    ovf_seen     = 1'b0;
    cnt_lock     = 0;
    st_trace.delete();
    st_last      = fs_state;
    cnt_loss     = 0;
    cnt_err      = 0;
    cnt_ovf      = 0;
    cnt_drop     = 0;
    cnt_trunc    = 0;
    cnt_done     = 0;
  endfunction

  // ==========================================================================
  // Bit log for the model
  // ==========================================================================
  bit log_value[$];
  bit [1:0] log_symbol[$];
  bit log_hold[$];
  bit log_gate[$];
  bit log_cut[$];
  bit log_restart[$];
  bit log_reset[$];
  bit log_drop[$];

  function automatic void log_clear();
    log_value.delete();
    log_symbol.delete();
    log_hold.delete();
    log_gate.delete();
    log_cut.delete();
    log_restart.delete();
    log_reset.delete();
    log_drop.delete();
  endfunction

  // ==========================================================================
  // Drivers
  // ==========================================================================
  localparam int ACQ_SKIP = 192;
  // decoded symbols since FINE, full after a reset
  int acq_after = ACQ_SKIP;
  bit acq_drop;

  task automatic chip_reset(int cycles);
    @(negedge clk);
    chip_rst_n = 1'b0;
    rst_n = 1'b0;
    vit_sym_valid = 1'b0;
    repeat (cycles) @(negedge clk);
    check(!m_axis_tvalid, "tvalid low during the chip reset");
    rx_clear();
    log_clear();
    acq_after = ACQ_SKIP;
    chip_rst_n = 1'b1;
    rst_n = 1'b1;
  endtask

  task automatic soft_reset(int cycles);
    rst_n = 1'b0;
    vit_sym_valid = 1'b0;
    acq_after = ACQ_SKIP;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // One symbol slot of sym_gap clocks. Called at a falling edge; returns at
  // the falling edge that opens the next slot.
  int pending_reset_mark;
  int pending_cut_mark;
  int first_cycle_checks;

  // acquisition states that hold frame search restarted
  localparam bit [2:0] ACQ_SEARCH = 3'd1;
  localparam bit [2:0] ACQ_FINE = 3'd2;
  localparam bit [2:0] ACQ_PLL = 3'd3;
  localparam bit [2:0] ACQ_TRACK = 3'd5;
  localparam bit [2:0] ACQ_STEP = 3'd7;

  // First symbol played with fs_hunt_long already high
  int hunt_rise = -1;

  task automatic play_symbol(int index, bit [1:0] u, bit [1:0] upper_lower);
    bit cut_mark;
    bit restart_mark;
    cut_mark = 1'b0;
    restart_mark = 1'b0;
    if (fs_hunt_long && hunt_rise < 0) hunt_rise = index;

    if (ctl_consumer.exists(index)) begin
      cons_mode = ctl_consumer[index];
      if (ctl_budget.exists(index)) cons_budget = ctl_budget[index];
    end
    if (ctl_lost.exists(index)) sync_lost = ctl_lost[index][0];
    if (ctl_oen.exists(index)) sync_out_en = ctl_oen[index][0];
    if (ctl_acq.exists(index)) sync_state = ctl_acq[index][2:0];

    if (ctl_chip_reset.exists(index)) begin
      check(m_axis_tvalid, "a byte waits when the chip reset comes");
      chip_reset(ctl_chip_reset[index]);
    end
    if (ctl_soft_reset.exists(index)) begin
      soft_reset(ctl_soft_reset[index]);
      pending_reset_mark = 1;
    end

    reg_commit = 1'b0;
    reg_commit_frame = 1'b0;
    vit_sym_restart = 1'b0;
    if (ctl_commit.exists(index)) begin
      reg_commit = 1'b1;
      cut_mark   = 1'b1;
    end
    if (ctl_commit_frame.exists(index)) begin
      reg_commit = 1'b1;
      reg_commit_frame = 1'b1;
      cut_mark = 1'b1;
      restart_mark = 1'b1;
    end
    if (ctl_restart.exists(index)) begin
      vit_sym_restart = 1'b1;
      cut_mark = 1'b1;
      restart_mark = 1'b1;
    end

    // frame search is held restarted while the acquisition searches and
    // starts on the 192nd decoded symbol after FINE
    if (sync_state == ACQ_SEARCH || sync_state == ACQ_FINE || sync_state == ACQ_STEP) begin
      acq_after = 0;
      acq_drop  = 1'b1;
    end else begin
      if (acq_after < ACQ_SKIP) acq_after++;
      acq_drop = (acq_after < ACQ_SKIP);
    end

    vit_sym_valid = 1'b1;
    vit_sym = u;
    for (int b = 0; b < 2; b++) begin
      log_value.push_back(upper_lower[1-b]);
      log_symbol.push_back(u);
      log_hold.push_back(sync_lost);
      log_gate.push_back(sync_out_en && !sync_lost);
      log_cut.push_back(b == 0 && (cut_mark || pending_cut_mark != 0));
      log_restart.push_back(b == 0 && restart_mark);
      log_reset.push_back(b == 0 && pending_reset_mark != 0);
      log_drop.push_back(acq_drop);
    end
    pending_reset_mark = 0;
    pending_cut_mark   = 0;

    @(negedge clk);
    vit_sym_valid = 1'b0;
    reg_commit = 1'b0;
    reg_commit_frame = 1'b0;
    vit_sym_restart = 1'b0;
    repeat (sym_gap - 1) @(negedge clk);
  endtask

  task automatic play();
    bit [1:0] inverse[4];
    bit [1:0] dibit;
    int index;
    for (int u = 0; u < 4; u++) inverse[reg_bit_map[2*u+:2]] = u[1:0];
    if (stim_bits.size() % 2 != 0) stim_bits.push_back(1'b0);
    index = 0;
    for (int i = 0; i < stim_bits.size(); i += 2) begin
      if (ctl_skip.exists(index)) begin
        i += ctl_skip[index];
        if (i + 1 >= stim_bits.size()) break;
      end
      dibit = {stim_bits[i], stim_bits[i+1]};
      play_symbol(index, inverse[dibit], dibit);
      index++;
    end
  endtask

  // ==========================================================================
  // Framing model
  // ==========================================================================
  localparam int M_SEARCH = 0;
  localparam int M_CHECK = 1;
  localparam int M_LOCK = 2;
  localparam int M_FLYWHEEL = 3;

  bit [7:0] exp_data[$];
  int exp_len[$];
  bit exp_complete[$];
  int exp_lock, exp_loss, exp_err, exp_state;
  bit exp_held;

  int pk_open;
  int pk_pos;
  int pk_count;
  bit [7:0] pk_byte;

  function automatic void model_cut();
    if (pk_open && pk_count > 0) begin
      exp_len.push_back(pk_count);
      exp_complete.push_back(1'b0);
    end
    pk_open = 0;
  endfunction

  function automatic void model_pack(bit value, int frame);
    pk_byte = {pk_byte[6:0], value};
    pk_pos++;
    if (pk_pos % 8 == 0) begin
      exp_data.push_back(pk_byte);
      pk_count++;
    end
    if (pk_pos == frame) begin
      exp_len.push_back(pk_count);
      exp_complete.push_back(1'b1);
      pk_open = 0;
    end
  endfunction

  function automatic void run_model();
    int length = cfg_len();
    int frame = cfg_frame();
    int state = M_SEARCH;
    int pos = 0;
    int count = 0;
    int fill = 0;
    int distance;
    int span = 0;
    int vary = 0;
    int steps = 0;
    bit timed = 1'b0;
    bit confirmed = 1'b0;
    bit blind, in_span, varies, stepping, judge;
    bit match, exact, check, accept;
    int compared = 0;
    int differing = 0;
    int best = 127;
    bit exact_seen = 1'b0;
    bit copied = 1'b0;
    bit other, rematch, synced, searching, repeat_bit, judged, unrepeated;

    exp_data.delete();
    exp_len.delete();
    exp_complete.delete();
    exp_lock = 0;
    exp_loss = 0;
    exp_err  = 0;
    pk_open  = 0;

    for (int m = 0; m < log_value.size(); m++) begin
      // cuts and restarts ahead of this bit; a bit taken while the
      // acquisition searches restarts the search and is dropped
      if (log_reset[m] || log_restart[m] || log_drop[m]) begin
        model_cut();
        if ((log_restart[m] || log_drop[m]) && (state == M_LOCK || state == M_FLYWHEEL)) exp_loss++;
        state = M_SEARCH;
        count = 0;
        confirmed = 1'b0;
        fill  = 0;
        span  = 0;
        vary  = 0;
        steps = 0;
        timed = 1'b0;
        compared = 0;
        differing = 0;
        best = 127;
        exact_seen = 1'b0;
        copied = 1'b0;
      end else if (log_cut[m]) begin
        model_cut();
      end
      if (!log_gate[m]) model_cut();
      if (log_drop[m]) begin
        pos = 0;
        continue;
      end

      // distance of the window ending at bit m
      fill++;
      distance = 0;
      if (fill >= length) begin
        for (int i = 0; i < length; i++) distance += (log_value[m-i] != reg_sync_pattern[i]);
      end
      match  = (fill >= length) && (distance <= reg_sync_tol);
      exact  = (fill >= length) && (distance == 0);
      accept = 1'b0;
      pos    = (pos == frame - 1) ? 0 : pos + 1;
      check  = (pos == length - 1) && !log_hold[m];

      // a dropout withdraws the confirmation of the alignment
      if (log_hold[m]) confirmed = 1'b0;

      // payload timing, from the state before this bit
      blind   = (state == M_SEARCH) || log_hold[m];
      in_span = (pos >= length + 20) && (pos <= frame - 13);
      varies  = (m >= 4) && (log_value[m] != log_value[m-4]);
      stepping = (m >= 4) && ((log_symbol[m] > log_symbol[m-4]) ? (log_symbol[m] - log_symbol[m-4] >= 2) :
                                                                 (log_symbol[m-4] - log_symbol[m] >= 2));
      judge   = (pos == 0) && (span >= 128);
      repeat_bit = in_span && (pos >= length + 36);

      // a better match off the check position becomes the candidate
      searching = (state == M_SEARCH);
      other   = !searching && !log_hold[m] && (pos != length - 1) && match;
      rematch = other && (distance < best);
      synced  = !log_hold[m] && match && (searching || check || rematch);
      if (rematch) begin
        blind = 1'b1;
        if (state == M_LOCK || state == M_FLYWHEEL) exp_loss++;
        state = M_SEARCH;
      end
      judged = !blind && judge;

      case (state)
        M_SEARCH: begin
          if (match && !log_hold[m]) begin
            pos   = length - 1;
            count = 0;
            confirmed = 1'b0;
            if (reg_check_count == 0) begin
              state = M_LOCK;
              exp_lock++;
            end else begin
              state = M_CHECK;
            end
          end
        end
        M_CHECK: begin
          if (check) begin
            if (!match) begin
              state = M_SEARCH;
            end else if (count + 1 >= reg_check_count) begin
              state = M_LOCK;
              count = 0;
              exp_lock++;
              confirmed = 1'b1;
              accept = timed;
            end else begin
              count++;
              confirmed = 1'b1;
            end
          end
        end
        default: begin
          if (check) begin
            if (!exact) exp_err++;
            // frames only from an alignment that a check has confirmed,
            // and no flywheel for an alignment that none has confirmed
            if (match) begin
              state  = M_LOCK;
              count  = 0;
              confirmed = 1'b1;
              accept = timed;
            end else if (!confirmed || count >= reg_flywheel) begin
              state = M_SEARCH;
              exp_loss++;
            end else begin
              state = M_FLYWHEEL;
              count++;
              accept = timed;
            end
          end
        end
      endcase

      // a payload that repeats every eight symbols needs an exact match and
      // no other window as good as the lock's own
      unrepeated = (differing >= 16) && (4 * differing >= compared);
      if (blind) begin
        span  = 0;
        vary  = 0;
        steps = 0;
        timed = 1'b0;
      end else if (judge) begin
        timed = timed || (4 * vary >= span && 8 * steps >= span && (unrepeated || (exact_seen && !copied)));
        span  = 0;
        vary  = 0;
        steps = 0;
      end else if (in_span) begin
        span++;
        vary  += varies;
        steps += stepping;
      end

      if (synced && exact) exact_seen = 1'b1;
      else if (judged || blind) exact_seen = 1'b0;
      if (judged || blind) begin
        compared  = 0;
        differing = 0;
      end else if (repeat_bit) begin
        compared++;
        differing += (m >= 16) && (log_value[m] != log_value[m-16]);
      end
      if (synced && (searching || rematch || distance < best)) best = distance;
      if (judged || blind) copied = 1'b0;
      else if (other && distance == best) copied = 1'b1;

      // packer: an accepted frame takes its first L bits at once, and a
      // frame whose last bit is in is never cut
      if (accept && log_gate[m]) begin
        pk_open  = 1;
        pk_pos   = 0;
        pk_count = 0;
        for (int j = m - length + 1; j < m; j++) model_pack(log_value[j], frame);
      end
      if (pk_open && log_gate[m]) model_pack(log_value[m], frame);
    end
    model_cut();
    exp_state = state;
    exp_held  = ((state == M_LOCK) || (state == M_FLYWHEEL)) && !(timed && confirmed);
  endfunction

  // ==========================================================================
  // Scoreboard
  // ==========================================================================
  int match_len[$];

  // strict: every expected packet arrives whole; otherwise a received
  // packet may be a shortened copy of an expected one, and expected
  // packets may be missing
  task automatic compare(string name, bit strict);
    int frame_bytes = cfg_frame() / 8;
    int e, ebase, rbase, r;
    int drops, done, trunc;
    bit ok, all_ok;

    run_model();
    match_len.delete();
    drops  = 0;
    done   = 0;
    trunc  = 0;
    all_ok = 1'b1;
    e      = 0;
    ebase  = 0;
    rbase  = 0;
    for (int i = 0; i < exp_len.size(); i++) match_len.push_back(-1);

    for (r = 0; r < rx_len.size(); r++) begin
      ok = 1'b0;
      while (!ok && e < exp_len.size()) begin
        ok = (rx_len[r] <= exp_len[e]) && (!strict || rx_len[r] == exp_len[e]);
        for (int i = 0; ok && i < rx_len[r]; i++) ok = (rx_data[rbase+i] == exp_data[ebase+i]);
        if (!ok) begin
          if (strict) break;
          drops += exp_len[e];
          ebase += exp_len[e];
          e++;
        end
      end
      if (!ok) begin
        all_ok = 1'b0;
        $display("  %s: packet %0d (%0d bytes) matches no expected frame", name, r, rx_len[r]);
        break;
      end
      match_len[e] = rx_len[r];
      drops += exp_len[e] - rx_len[r];
      if (rx_len[r] == frame_bytes && exp_complete[e]) done++;
      else trunc++;
      ebase += exp_len[e];
      rbase += rx_len[r];
      e++;
    end
    for (; e < exp_len.size(); e++) drops += exp_len[e];

    check(all_ok, $sformatf("%s: received packets match the model", name));
    if (strict) begin
      check(rx_len.size() == exp_len.size(), $sformatf(
            "%s: %0d packets received, %0d expected", name, rx_len.size(), exp_len.size()));
      check(drops == 0, $sformatf("%s: no byte lost (%0d)", name, drops));
    end
    check(cnt_done == done, $sformatf("%s: frames done %0d, expected %0d", name, cnt_done, done));
    check(cnt_trunc == trunc, $sformatf("%s: truncated %0d, expected %0d", name, cnt_trunc, trunc));
    check(cnt_drop == drops, $sformatf("%s: dropped %0d, expected %0d", name, cnt_drop, drops));
    check((cnt_ovf > 0) == (drops > 0), $sformatf("%s: overflow events %0d", name, cnt_ovf));
    check(cnt_lock == exp_lock, $sformatf(
          "%s: frame locks %0d, expected %0d", name, cnt_lock, exp_lock));
    check(cnt_loss == exp_loss, $sformatf(
          "%s: frame losses %0d, expected %0d", name, cnt_loss, exp_loss));
    check(cnt_err == exp_err, $sformatf("%s: sync errors %0d, expected %0d", name, cnt_err, exp_err
          ));
    check(fs_state == exp_state[1:0], $sformatf(
          "%s: state %0d, expected %0d", name, fs_state, exp_state));
    check(fs_frames_held == exp_held, $sformatf(
          "%s: frames held %0b, expected %0b", name, fs_frames_held, exp_held));
    check(!fs_overflow, $sformatf("%s: overflow flag clear after release", name));
    check(!rx_open, $sformatf("%s: no packet left open", name));
    check(rx_stray == 0, $sformatf("%s: %0d bytes outside a frame", name, rx_stray));
    check(rx_restarted == 0, $sformatf("%s: %0d tuser bytes inside a frame", name, rx_restarted));
    check(bubbles == 0, $sformatf("%s: %0d gaps in the output stream", name, bubbles));
    check(ovf_seen == (drops > 0), $sformatf("%s: overflow flag seen %0b", name, ovf_seen));
    $display("  %s: %0d packets (%0d complete), %0d expected, %0d dropped", name, rx_len.size(),
             done, exp_len.size(), drops);
  endtask

  // ==========================================================================
  // Case frame
  // ==========================================================================
  task automatic start_case();
    stim_clear();
    sym_gap = 16;
    sync_out_en = 1'b1;
    sync_lost = 1'b0;
    cons_mode = CONS_RANDOM;
    cons_permille = 700;
    pending_reset_mark = 0;
    pending_cut_mark = 0;
    chip_reset(4);
    // output starts disabled, as after an acquisition
    ctl_oen[0] = 0;
    ctl_oen[2] = 1;
  endtask

  // close the last frame with a cut, drain the FIFO and compare
  task automatic finish_case(string name, bit strict);
    repeat (20) @(negedge clk);
    sync_out_en = 1'b0;
    repeat (4) @(negedge clk);
    cons_mode = CONS_READY;
    repeat (700) @(negedge clk);
    sync_out_en = 1'b1;
    compare(name, strict);
  endtask

  // ==========================================================================
  // Cases
  // ==========================================================================
  task automatic case_basic(int pad, int mode, string name);
    int errors[$];
    start_case();
    add_random(pad);
    add_frames(7, mode, errors);
    add_random(70);
    play();
    finish_case(name, 1'b1);
  endtask

  task automatic case_errors();
    int errors[$];
    int tol = reg_sync_tol;
    start_case();
    add_random(3);
    // in tolerance, then misses up to the flywheel limit, then one more
    errors = '{0, 0, 0, 1, tol, tol + 1, 0, tol + 2, tol + 1, 5, 0, -1, -1, -1, -1, 0, 0, 0, 0};
    add_frames(errors.size(), DATA_RANDOM, errors);
    add_random(70);
    play();
    finish_case("sync errors and flywheel", 1'b1);
  endtask

  task automatic case_bit_maps();
    int errors[$];
    bit [1:0] perm[4];
    int count;
    reg_frame_len = 16'd256;
    reg_sync_len = 7'd16;
    reg_sync_pattern = 64'h0000_0000_0000_EB90;
    reg_sync_tol = 6'd0;
    reg_check_count = 4'd1;
    count = 0;
    for (int a = 0; a < 4; a++) begin
      for (int b = 0; b < 4; b++) begin
        for (int c = 0; c < 4; c++) begin
          if (a != b && a != c && b != c) begin
            perm[0] = a[1:0];
            perm[1] = b[1:0];
            perm[2] = c[1:0];
            perm[3] = a[1:0] ^ b[1:0] ^ c[1:0];
            reg_bit_map = {perm[3], perm[2], perm[1], perm[0]};
            start_case();
            add_random(1 + count % 2);
            add_frames(4, DATA_RANDOM, errors);
            add_random(70);
            play();
            finish_case($sformatf("bit map %02h", reg_bit_map), 1'b1);
            count++;
          end
        end
      end
    end
    reg_bit_map = 8'hE4;
  endtask

  task automatic case_lengths();
    int errors [$] = '{0, 0, 0, 2, 3, 4, 1};
    int lengths[$] = '{16, 24, 33, 64, 8, 100};
    reg_frame_len = 16'd512;
    reg_sync_pattern = 64'hA5C3_1E0F_96D2_4B78;
    reg_sync_tol = 6'd3;
    foreach (lengths[i]) begin
      reg_sync_len = lengths[i][6:0];
      start_case();
      add_random(i);
      add_frames(errors.size(), DATA_EMULATE, errors);
      add_random(70);
      play();
      finish_case($sformatf("pattern length %0d", lengths[i]), 1'b1);
    end
  endtask

  // no checks and no flywheel: lock on the first sync, lose it on the first miss
  task automatic case_direct_lock();
    int errors[$] = '{0, 0, 3, 0, -1, 0, 0, 1};
    reg_check_count = 4'd0;
    reg_flywheel = 4'd0;
    start_case();
    add_random(7);
    add_frames(errors.size(), DATA_RANDOM, errors);
    add_random(70);
    play();
    finish_case("no checks, no flywheel", 1'b1);
    reg_check_count = 4'd2;
    reg_flywheel = 4'd3;
  endtask

  // Received packets that match no frame of the stream starting at bit
  // pad + f * F, for f up to frames (the last one on the random tail)
  function automatic int off_pattern_packets(int pad, int frames);
    int frame = cfg_frame();
    int base = 0;
    int off = 0;
    bit found;
    for (int k = 0; k < rx_len.size(); k++) begin
      found = 1'b0;
      for (int f = 0; f <= frames && !found; f++) begin
        bit same = 1'b1;
        for (int m = 0; m < rx_len[k] && same; m++) begin
          if (pad + f * frame + 8 * m + 7 >= stim_bits.size()) break;
          same = (rx_data[base+m] == stim_byte(pad + f * frame, m));
        end
        found = same;
      end
      if (!found) off++;
      base += rx_len[k];
    end
    return off;
  endfunction

  // The frame state entered after the n-th entry to LOCK (counted from 1),
  // or -1 when there is none
  function automatic int state_after_lock(int n);
    int locks = 0;
    for (int i = 0; i + 1 < st_trace.size(); i++) begin
      if (st_trace[i] == M_LOCK) begin
        locks++;
        if (locks == n) return st_trace[i+1];
      end
    end
    return -1;
  endfunction

  // A dropout in which the symbol timing drifts by two whole symbols keeps
  // the index phase and frame LOCK on an alignment four bits off. The
  // dropout withdraws the confirmation of the alignment, so the first check
  // after it misses and returns the state to SEARCH with no flywheel, and
  // frames resume at the relock on the true patterns once its checks pass.
  task automatic case_dropout_slip();
    int errors[$];
    int pad = 5;
    int frame = cfg_frame();
    int off;
    string name = "dropout with a two-symbol drift";
    start_timing_case();
    add_random(pad);
    add_frames(12, DATA_RANDOM, errors);
    add_random(70);
    ctl_lost[frame_symbol(pad, 3)+100] = 1;
    ctl_skip[frame_symbol(pad, 3)+110] = 4;
    ctl_lost[frame_symbol(pad, 3)+130] = 0;
    play();
    finish_case(name, 1'b1);
    off = off_pattern_packets(pad, 12);
    check(off == 0 && rx_len.size() > 0, $sformatf(
          "%s: %0d of %0d packets start off a true pattern", name, off, rx_len.size()));
    check(state_after_lock(1) == M_SEARCH && cnt_loss >= 1, $sformatf(
          "%s: state %0d after the first miss of the lock, SEARCH expected", name,
          state_after_lock(1)));
  endtask

  // With no checks, a SEARCH match enters LOCK at once, but no frame may be
  // delivered before a check at its position has matched. Frame 2 carries a
  // copy of the pattern in its payload, and a frame commit between its own
  // pattern and the copy restarts the search, which locks on the copy. The
  // check a frame after it misses, and with the alignment unconfirmed that
  // miss returns the state to SEARCH at once: the search finds the next true
  // pattern, locks again, and frames are delivered from the frame whose
  // check confirms it.
  task automatic case_unconfirmed_lock();
    int errors[$];
    int pad = 3;
    int frame = cfg_frame();
    int copy_at = 300;
    int copy_packets;
    reg_check_count = 4'd0;
    reg_flywheel = 4'd3;
    reg_sync_tol = 6'd1;
    start_timing_case();
    add_random(pad);
    add_frames(12, DATA_RANDOM, errors);
    add_random(70);
    for (int i = 0; i < cfg_len(); i++) begin
      stim_bits[pad+2*frame+copy_at+i] = reg_sync_pattern[cfg_len()-1-i];
    end
    ctl_commit_frame[(pad + 2 * frame + 100) / 2] = 1;
    play();
    finish_case("no checks, lock on a copy of the pattern", 1'b1);
    copy_packets = off_pattern_packets(pad, 12);
    check(copy_packets == 0 && rx_len.size() > 0, $sformatf(
          "no checks, lock on a copy of the pattern: %0d of %0d packets start off a true pattern",
          copy_packets, rx_len.size()));
    check(cnt_lock == 3, $sformatf("no checks, lock on a copy of the pattern: %0d locks, 3 expected",
                                   cnt_lock));
    check(state_after_lock(2) == M_SEARCH && cnt_loss >= 2, $sformatf(
          "no checks, lock on a copy of the pattern: state %0d after its miss, SEARCH expected",
          state_after_lock(2)));
    reg_check_count = 4'd2;
    reg_sync_tol = 6'd2;
  endtask

  // The coarse search of the acquisition slips the symbol timing by a whole
  // symbol after each dwell but the last. A sync found while it searches
  // must not be kept across such a slip. The pattern of frame 0 arrives in
  // SEARCH, one symbol is then lost to a slip, and the search ends before
  // frame 1. Frame search starts at PLL, finds the pattern of frame 1 and
  // locks after its two checks, so frame 3 is the first delivered.
  task automatic case_acq_slip();
    int errors[$];
    int pad = 4;
    int frame = cfg_frame();
    string name = "sync found in the acquisition search, then a slip";
    start_timing_case();
    add_random(pad);
    add_frames(8, DATA_RANDOM, errors);
    add_random(70);
    ctl_acq[0] = ACQ_SEARCH;
    ctl_oen[2] = 0;
    ctl_skip[60] = 2;
    ctl_acq[100] = ACQ_FINE;
    ctl_acq[200] = ACQ_PLL;
    ctl_acq[300] = ACQ_TRACK;
    ctl_oen[300] = 1;
    play();
    finish_case(name, 1'b1);
    // frames 3 to 7, and the flywheel frame on the random tail, cut short
    check(cnt_lock == 1 && rx_len.size() == 6, $sformatf(
          "%s: %0d locks and %0d packets, 1 and 6 expected", name, cnt_lock, rx_len.size()));
    check_packet(0, pad + 3 * frame, name);
    sync_state = ACQ_TRACK;
  endtask

  // The return slips at the end of SEARCH reach the decoded stream up to
  // the traceback latency later, which can lie in the first symbols of PLL.
  // The pattern of frame 1 arrives 114 symbols into PLL, and a slip of one
  // symbol follows it. Frame search starts on the 192nd decoded symbol
  // after FINE, past the slip, so the pattern of frame 1 is never a
  // candidate: frame 2 is found and locks after its two checks, and frame
  // 4 is the first delivered. A candidate taken on frame 1 would miss its
  // check and lock one frame later.
  task automatic case_pll_start_slip();
    int errors[$];
    int pad = 4;
    int frame = cfg_frame();
    string name = "sync early in PLL, then a slip";
    start_timing_case();
    add_random(pad);
    add_frames(8, DATA_RANDOM, errors);
    add_random(70);
    ctl_acq[0] = ACQ_SEARCH;
    ctl_oen[2] = 0;
    ctl_acq[100] = ACQ_FINE;
    ctl_acq[400] = ACQ_PLL;
    ctl_skip[frame_symbol(pad, 1)+50] = 2;
    ctl_acq[700] = ACQ_TRACK;
    ctl_oen[700] = 1;
    play();
    finish_case(name, 1'b1);
    check(cnt_lock == 1 && rx_len.size() > 0, $sformatf(
          "%s: %0d locks and %0d packets, 1 and some expected", name, cnt_lock, rx_len.size()));
    check_packet(0, pad + 4 * frame, name);
    sync_state = ACQ_TRACK;
  endtask

  localparam int CUT_SOFT_RESET = 0;
  localparam int CUT_COMMIT = 1;
  localparam int CUT_OUTPUT_OFF = 2;
  localparam int CUT_RESTART = 3;
  localparam int CUT_LOST = 4;

  // A cut in the symbol slot after a frame's last symbol, at the 64-bit
  // pattern length, must leave that frame whole
  task automatic case_cut_after_last(int kind, string name);
    int errors [$] = '{0, 0, 0, 0};
    int cut_at;
    reg_sync_len = 7'd64;
    reg_sync_pattern = 64'hA5C3_1E0F_96D2_4B78;
    reg_check_count = 4'd0;
    start_case();
    add_random(6);
    add_frames(errors.size(), DATA_RANDOM, errors);
    add_random(70);
    cut_at = frame_symbol(6, 2);
    case (kind)
      CUT_COMMIT:  ctl_commit[cut_at] = 1;
      CUT_RESTART: ctl_restart[cut_at] = 1;
      CUT_LOST: begin
        ctl_lost[cut_at]   = 1;
        ctl_lost[cut_at+4] = 0;
      end
      default: begin
        ctl_oen[cut_at]   = 0;
        ctl_oen[cut_at+4] = 1;
      end
    endcase
    play();
    finish_case(name, 1'b1);
    check(
        exp_len.size() > 1 && exp_complete[1] && match_len.size() > 1 && match_len[1] == cfg_frame() / 8,
        $sformatf("%s: the frame before the cut is whole", name));
    reg_sync_len = 7'd32;
    reg_sync_pattern = 64'hFE6B_2840;
    reg_check_count = 4'd2;
  endtask

  task automatic case_fast();
    int errors[$];
    start_case();
    sym_gap = 2;
    cons_permille = 500;
    add_random(5);
    add_frames(6, DATA_RANDOM, errors);
    add_random(70);
    play();
    finish_case("symbols every 2 clocks", 1'b1);
  endtask

  // DR-07 overflow: the consumer takes budget bytes and stalls, then is
  // released in the middle of the fourth output frame
  task automatic case_overflow(int budget, int third_len, string name);
    int errors  [$];
    int pad = 6;
    start_case();
    add_random(pad);
    add_frames(9, DATA_RANDOM, errors);
    add_random(70);
    ctl_consumer[0] = CONS_BUDGET;
    ctl_budget[0] = budget;
    ctl_consumer[frame_symbol(pad, 5)+100] = CONS_READY;
    play();
    check(!fs_overflow, $sformatf("%s: overflow flag clears when output resumes", name));
    finish_case(name, 1'b0);
    check(match_len.size() > 4 && match_len[2] == third_len, $sformatf(
          "%s: third frame gives %0d bytes, expected %0d",
          name,
          (match_len.size() > 2) ? match_len[2] : -2,
          third_len
          ));
    check(match_len.size() > 5 && match_len[4] == 128 && match_len[5] == 128, $sformatf(
          "%s: output resumes whole after release", name));
  endtask

  // the overflow flag must also clear when frames stop coming
  task automatic case_overflow_then_loss();
    int errors[$] = '{0, 0, 0, 0, 0, 0, -1, -1, -1, -1, -1};
    start_case();
    add_random(4);
    add_frames(errors.size(), DATA_RANDOM, errors);
    add_random(70);
    ctl_consumer[0] = CONS_BUDGET;
    ctl_budget[0]   = 10;
    play();
    check(ovf_seen && !fs_overflow, "overflow flag clears when frames stop");
    finish_case("overflow, then loss of frame lock", 1'b0);
  endtask

  task automatic case_random_stalls();
    int errors[$];
    start_case();
    cons_permille = 3;
    add_random(1);
    add_frames(8, DATA_RANDOM, errors);
    add_random(70);
    ctl_consumer[frame_symbol(1, 6)] = CONS_READY;
    play();
    finish_case("random stalls with overflow", 1'b0);
  endtask

  task automatic case_cuts();
    int errors  [$] = '{0, 0, 0, 0, 0, -1};
    int pad = 1;
    start_case();
    add_random(pad);
    add_frames(14, DATA_RANDOM, errors);
    add_random(70);
    // loss of lock mid-frame, away from a sync
    ctl_lost[frame_symbol(pad, 3)+200] = 1;
    ctl_lost[frame_symbol(pad, 3)+230] = 0;
    // loss of lock across a sync position
    ctl_lost[frame_symbol(pad, 5)-10] = 1;
    ctl_lost[frame_symbol(pad, 5)+40] = 0;
    // output disabled mid-frame
    ctl_oen[frame_symbol(pad, 7)+300] = 0;
    ctl_oen[frame_symbol(pad, 7)+301] = 1;
    // commit without frame settings
    ctl_commit[frame_symbol(pad, 9)+77] = 1;
    // commit of frame settings
    ctl_commit_frame[frame_symbol(pad, 10)+333] = 1;
    play();
    finish_case("loss of lock, output enable and commits", 1'b1);
  endtask

  // DR-08: a restart with a gap in the bit stream
  task automatic case_restart();
    int errors  [$];
    int pad = 0;
    start_case();
    add_frames(12, DATA_RANDOM, errors);
    add_random(70);
    ctl_restart[frame_symbol(pad, 4)+150] = 1;
    ctl_skip[frame_symbol(pad, 4)+150] = 37;
    ctl_restart[frame_symbol(pad, 8)+10] = 1;
    play();
    finish_case("symbol stream restart", 1'b1);
  endtask

  // soft reset mid-frame with bytes waiting in the FIFO
  bit soft_xfer_seen;

  task automatic case_soft_reset();
    int errors  [$];
    int pad = 3;
    int index;
    start_case();
    add_random(pad);
    add_frames(10, DATA_RANDOM, errors);
    add_random(70);
    index = frame_symbol(pad, 4) + 211;
    ctl_consumer[index-120] = CONS_BUDGET;
    ctl_budget[index-120] = 0;
    ctl_consumer[index] = CONS_READY;
    ctl_soft_reset[index] = 6;
    play();
    finish_case("soft reset mid-frame", 1'b1);
  endtask

  // the first clock after a soft reset must move a byte if one waits
  bit prev_rst_n;
  bit prev_chip_rst_n;

  always @(posedge clk) begin
    if (chip_rst_n && rst_n && !prev_rst_n && prev_chip_rst_n) begin
      first_cycle_checks++;
      check(m_axis_tvalid && m_axis_tready, "transfer in the first clock after the soft reset");
    end
    prev_rst_n <= rst_n;
    prev_chip_rst_n <= chip_rst_n;
  end

  task automatic case_chip_reset();
    int errors  [$];
    int pad = 2;
    int index;
    start_case();
    add_random(pad);
    add_frames(9, DATA_RANDOM, errors);
    add_random(70);
    index = frame_symbol(pad, 3) + 170;
    ctl_consumer[index-60] = CONS_BUDGET;
    ctl_budget[index-60] = 3;
    ctl_consumer[index] = CONS_RANDOM;
    ctl_chip_reset[index] = 5;
    play();
    finish_case("chip reset in traffic", 1'b1);
  endtask

  // Overflow ended by a cut, then a quiet output until frames return

  task automatic case_cut_idle(int kind, string name);
    int errors[$];
    int last_whole[$];
    int strobes;
    int tail_valid;
    logic [1:0] state_before;
    reg_frame_len = 16'd1024;
    reg_sync_len = 7'd32;
    reg_sync_pattern = 64'hFE6B_2840;
    reg_sync_tol = 6'd2;
    reg_check_count = 4'd2;
    start_case();
    sym_gap = 4;
    strobes = 0;
    for (int k = 0; k < 200; k++) begin
      @(negedge clk);
      strobes += fs_ev_frame_lock + fs_ev_frame_loss + fs_ev_overflow + fs_overflow +
          fs_ev_drop_byte + fs_ev_trunc_frame + fs_ev_frame_done + fs_ev_sync_err + m_axis_tvalid;
    end
    check(strobes == 0 && fs_state == M_SEARCH, $sformatf("%s: activity after the chip reset", name
          ));

    add_random(3);
    add_frames(7, DATA_RANDOM, errors);
    ctl_consumer[0] = CONS_BUDGET;
    ctl_budget[0]   = 0;
    play();
    // Wait until the last byte has left the packer, because the model does
    // not see a byte that the cut discards.
    repeat (16) @(negedge clk);
    check(fs_overflow, $sformatf("%s: no overflow before the cut", name));

    cons_mode = CONS_READY;
    state_before = fs_state;
    case (kind)
      CUT_SOFT_RESET: rst_n = 1'b0;
      CUT_COMMIT:     reg_commit = 1'b1;
      default:        sync_out_en = 1'b0;
    endcase
    @(negedge clk);
    reg_commit = 1'b0;
    @(negedge clk);
    check(!fs_overflow, $sformatf("%s: overflow flag not cleared by the cut", name));
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    sync_out_en = 1'b1;
    if (kind == CUT_SOFT_RESET) pending_reset_mark = 1;
    else pending_cut_mark = 1;

    strobes = 0;
    tail_valid = 0;
    repeat (4) @(negedge clk);
    for (int k = 0; k < 600; k++) begin
      @(negedge clk);
      strobes += fs_ev_frame_lock + fs_ev_frame_loss + fs_ev_overflow + fs_overflow +
          fs_ev_drop_byte + fs_ev_trunc_frame + fs_ev_frame_done + fs_ev_sync_err;
      if (fs_state != ((kind == CUT_SOFT_RESET) ? M_SEARCH : state_before)) strobes++;
      if (k >= 400) tail_valid += m_axis_tvalid;
    end
    check(strobes == 0, $sformatf("%s: %0d events without symbols", name, strobes));
    check(tail_valid == 0, $sformatf("%s: output still valid after the FIFO drained", name));

    stim_clear();
    add_random(5);
    add_frames(10, DATA_RANDOM, errors);
    add_random(70);
    play();
    finish_case(name, 1'b0);
    // The flywheel frame after the last one is cut by the finish, so the
    // last three complete frames of the model are looked up.
    last_whole.delete();
    for (int e = exp_len.size() - 1; e >= 0 && last_whole.size() < 3; e--) begin
      if (exp_complete[e]) last_whole.push_back(e);
    end
    check(
        last_whole.size() == 3 && last_whole[0] < match_len.size() &&
          match_len[last_whole[0]] == 128 && match_len[last_whole[1]] == 128 &&
          match_len[last_whole[2]] == 128,
        $sformatf("%s: frames after the cut come out whole", name));
  endtask

  // ==========================================================================
  // Emulated candidates
  // ==========================================================================
  // byte m of the frame that starts at stream bit first, first bit in bit 7
  function automatic bit [7:0] stim_byte(int first, int m);
    bit [7:0] value;
    for (int i = 0; i < 8; i++) value = {value[6:0], stim_bits[first+8*m+i]};
    return value;
  endfunction

  // Received packet k must be the whole frame that starts at stream bit first
  function automatic void check_packet(int k, int first, string name);
    int frame_bytes = cfg_frame() / 8;
    int base = 0;
    int wrong = 0;
    for (int j = 0; j < k && j < rx_len.size(); j++) base += rx_len[j];
    check(rx_len.size() > k && rx_len[k] == frame_bytes, $sformatf(
          "%s: packet %0d holds %0d bytes, expected %0d",
          name,
          k,
          (rx_len.size() > k) ? rx_len[k] : -1,
          frame_bytes
          ));
    if (rx_len.size() <= k) return;
    for (int m = 0; m < rx_len[k] && m < frame_bytes; m++) begin
      if (rx_data[base+m] != stim_byte(first, m)) wrong++;
    end
    check(wrong == 0, $sformatf(
          "%s: packet %0d has %0d bytes unlike stream bits %0d on", name, k, wrong, first));
  endfunction

  // clocks from each lock strobe to the next tuser transfer
  int lock_clock;
  int first_byte_delay[$];
  int clock_count;

  always @(posedge clk) begin
    clock_count++;
    if (fs_ev_frame_lock) lock_clock = clock_count;
    if (m_axis_tvalid && m_axis_tready && m_axis_tuser && lock_clock > 0) begin
      first_byte_delay.push_back(clock_count - lock_clock);
      lock_clock = 0;
    end
  end

  // The stream opens with the midpoint copy of a frame, and every frame
  // carries one, so the first candidate is the emulated alignment and it
  // passes CHECK. Frames must start at that copy. With two checks the first
  // accepted frame is the third frame from the candidate.
  task automatic case_midpoint_lock();
    int errors[$];
    int pad = 7;
    int frame = cfg_frame();
    int half = frame / 2;
    start_case();
    cons_mode = CONS_READY;
    first_byte_delay.delete();
    lock_clock = 0;
    add_random(pad);
    add_pattern(0);
    add_payload(half - cfg_len(), DATA_RANDOM);
    add_frames(6, DATA_MIDPOINT, errors);
    add_random(70);
    play();
    finish_case("lock on a midpoint copy", 1'b1);
    check(cnt_lock == 1, $sformatf("lock on a midpoint copy: %0d locks", cnt_lock));
    for (int k = 0; k < 4; k++) check_packet(k, pad + (k + 2) * frame, "lock on a midpoint copy");
    // byte 0 is held in cycle 8, written with byte 1 in cycle 9 and shown in
    // cycle 12, five clocks after the lock strobe of cycle 7
    check(first_byte_delay.size() == 1 && first_byte_delay[0] == 5, $sformatf(
          "lock on a midpoint copy: first byte %p clocks after the lock", first_byte_delay));
  endtask

  // A single copy ahead of the true sync fails its first check. The search
  // then finds the true sync, which is checked twice before its frames are
  // sent.
  task automatic case_failed_candidate();
    int errors[$];
    int pad = 4;
    int frame = cfg_frame();
    int half = frame / 2;
    start_case();
    add_random(pad);
    add_pattern(0);
    add_payload(half - cfg_len(), DATA_RANDOM);
    add_frames(7, DATA_RANDOM, errors);
    add_random(70);
    play();
    finish_case("failed candidate ahead of the sync", 1'b1);
    check(cnt_lock == 1, $sformatf("failed candidate ahead of the sync: %0d locks", cnt_lock));
    for (int k = 0; k < 3; k++) begin
      check_packet(k, pad + half + (k + 3) * frame, "failed candidate ahead of the sync");
    end
  endtask

  // ==========================================================================
  // Payload timing
  // ==========================================================================
  bit held_seen;
  bit held_released;
  bit held_last;

  always @(posedge clk) begin
    if (!chip_rst_n) begin
      held_last = 1'b0;
    end else begin
      if (fs_frames_held) held_seen = 1'b1;
      if (held_last && !fs_frames_held && fs_state == M_LOCK) held_released = 1'b1;
      held_last = fs_frames_held;
    end
  end

  task automatic start_timing_case();
    start_case();
    held_seen = 1'b0;
    held_released = 1'b0;
  endtask

  // Search length W = F/2 + ceil(L/2) + 32 symbols: data without a pattern
  // raises fs_hunt_long after W symbols tested in SEARCH with the output
  // enabled (TRACK), a STEP of the acquisition holds the search restarted
  // like FINE, and frames keep the flag low
  function automatic int hunt_length();
    return cfg_frame() / 2 + (cfg_len() + 1) / 2 + 32;
  endfunction

  task automatic case_hunt_length();
    int errors[$];
    int length = hunt_length();
    start_timing_case();
    hunt_rise = -1;
    add_random(2 * length + 200);
    play();
    // the output is enabled from symbol 2 on
    check(fs_hunt_long, "no pattern: flag held at the search length");
    finish_case("no pattern, search length", 1'b1);
    check(hunt_rise == 2 + length, $sformatf("no pattern: flag after %0d symbols, %0d expected", hunt_rise,
                                             2 + length));
    check(!fs_hunt_long, "no pattern: flag kept with the output disabled");

    start_timing_case();
    hunt_rise = -1;
    add_random(2 * (600 + length));
    ctl_acq[100] = ACQ_STEP;
    ctl_acq[185] = ACQ_PLL;
    ctl_acq[300] = ACQ_TRACK;
    play();
    finish_case("no pattern, timing step", 1'b1);
    check(hunt_rise == 185 + 191 + length, $sformatf("timing step: flag after %0d symbols, %0d expected",
                                                    hunt_rise, 185 + 191 + length));
    sync_state = ACQ_TRACK;

    start_timing_case();
    hunt_rise = -1;
    add_random(4);
    add_frames(6, DATA_RANDOM, errors);
    play();
    finish_case("frames, search length", 1'b1);
    check(hunt_rise < 0 && !fs_hunt_long, "frames: flag raised");
  endtask

  // A payload with exactly a quarter of its span varying passes, and one
  // varying bit less holds every frame back.
  task automatic case_vary_fraction();
    int errors[$];
    start_timing_case();
    add_random(3);
    add_frames(7, DATA_QUARTER, errors);
    add_random(70);
    play();
    finish_case("payload a quarter varying", 1'b1);
    check(rx_len.size() == 6 && !held_seen, $sformatf(
          "payload a quarter varying: %0d packets, 6 expected, held seen %0b", rx_len.size(), held_seen));

    start_timing_case();
    add_random(3);
    add_frames(7, DATA_QUARTER_LESS, errors);
    add_random(70);
    play();
    finish_case("payload one bit under a quarter varying", 1'b1);
    check(rx_len.size() == 0 && fs_frames_held, $sformatf(
          "payload one bit under a quarter: %0d packets, frames held %0b", rx_len.size(), fs_frames_held));

    start_timing_case();
    add_random(3);
    add_frames(7, DATA_WORD, errors);
    add_random(70);
    play();
    finish_case("alternating symbols with one varying word", 1'b1);
    check(rx_len.size() == 0 && fs_frames_held, $sformatf(
          "one varying word per frame: %0d packets, frames held %0b", rx_len.size(), fs_frames_held));

    // Period four: 0x40 varies in a quarter of its bits but never steps by
    // two indices, 0x1B steps in half of its symbols
    start_timing_case();
    add_random(3);
    add_frames(7, DATA_FILL_FLAT, errors);
    add_random(70);
    play();
    finish_case("fill 0x40 without steps", 1'b1);
    check(rx_len.size() == 0 && fs_frames_held, $sformatf(
          "fill 0x40: %0d packets, frames held %0b", rx_len.size(), fs_frames_held));

    start_timing_case();
    add_random(3);
    add_frames(7, DATA_FILL_STEP, errors);
    add_random(70);
    play();
    finish_case("fill 0x1B with steps", 1'b1);
    check(rx_len.size() == 6 && !held_seen, $sformatf(
          "fill 0x1B: %0d packets, 6 expected, held seen %0b", rx_len.size(), held_seen));

    start_timing_case();
    add_random(3);
    add_frames(7, DATA_STEP_EIGHTH, errors);
    add_random(70);
    play();
    finish_case("payload an eighth stepping", 1'b1);
    check(rx_len.size() == 6 && !held_seen, $sformatf(
          "payload an eighth stepping: %0d packets, 6 expected, held seen %0b", rx_len.size(), held_seen));

    start_timing_case();
    add_random(3);
    add_frames(7, DATA_STEP_LESS, errors);
    add_random(70);
    play();
    finish_case("payload four bits under an eighth stepping", 1'b1);
    check(rx_len.size() == 0 && fs_frames_held, $sformatf(
          "payload four bits under an eighth stepping: %0d packets, frames held %0b", rx_len.size(),
          fs_frames_held));
  endtask

  // Random frames 0 to 3, alternating symbols in frames 4 to 6, random
  // again from frame 7. The lock is released before frame 2, so frames 2 to
  // 10 all go out, the periodic ones included, and frame 11 is cut.
  task automatic case_turns_periodic();
    int errors[$];
    int pad = 5;
    int frame = cfg_frame();
    start_timing_case();
    add_random(pad);
    add_frames(4, DATA_RANDOM, errors);
    add_frames(3, DATA_ALT_SYMBOLS, errors);
    add_frames(4, DATA_RANDOM, errors);
    add_random(70);
    play();
    finish_case("payload turning periodic in LOCK", 1'b1);
    check(rx_len.size() == 10 && !held_seen, $sformatf(
          "payload turning periodic in LOCK: %0d packets, 10 expected, held seen %0b", rx_len.size(),
          held_seen));
    for (int k = 2; k < 6; k++) begin
      check_packet(k, pad + (k + 2) * frame, "periodic payload in LOCK");
    end
  endtask

  // Alternating symbols in frames 0 to 4 hold the lock back. Frame 5 varies
  // and its judgement releases frame 6, and frames 7 to 11 go out although
  // they are periodic again. Frame 12 is cut.
  task automatic case_cold_periodic();
    int errors[$];
    int pad = 3;
    int frame = cfg_frame();
    start_timing_case();
    add_random(pad);
    add_frames(5, DATA_ALT_SYMBOLS, errors);
    add_frames(1, DATA_RANDOM, errors);
    add_frames(6, DATA_ALT_SYMBOLS, errors);
    add_random(70);
    play();
    finish_case("cold start on a periodic payload", 1'b1);
    check(rx_len.size() == 7 && held_seen && held_released, $sformatf(
          "cold start on a periodic payload: %0d packets, 7 expected, held %0b, released %0b",
          rx_len.size(), held_seen, held_released));
    check_packet(0, pad + 6 * frame, "first frame after the release");
    check_packet(1, pad + 7 * frame, "periodic frame after the release");
  endtask

  // A dropout in LOCK withdraws the release while the frame state holds.
  // Frame 4 is cut by it, frames 5 to 8 are held back, and the judgement
  // of frame 8 releases frames 9 and 10. Frame 11 is cut.
  task automatic case_dropout_release();
    int errors[$];
    int pad = 2;
    int frame = cfg_frame();
    start_timing_case();
    add_random(pad);
    add_frames(4, DATA_RANDOM, errors);
    add_frames(4, DATA_ALT_SYMBOLS, errors);
    add_frames(1, DATA_RANDOM, errors);
    add_frames(2, DATA_ALT_SYMBOLS, errors);
    add_random(70);
    ctl_lost[frame_symbol(pad, 4)+100] = 1;
    ctl_lost[frame_symbol(pad, 4)+130] = 0;
    play();
    finish_case("dropout withdraws the release", 1'b1);
    check(held_seen && held_released && cnt_loss == 0, $sformatf(
          "dropout withdraws the release: held %0b, released %0b, %0d losses of frame lock",
          held_seen, held_released, cnt_loss));
    check(rx_len.size() == 6, $sformatf("dropout withdraws the release: %0d packets, 6 expected",
                                        rx_len.size()));
    check_packet(3, pad + 9 * frame, "first frame after the new release");
    check_packet(4, pad + 10 * frame, "periodic frame after the new release");
  endtask

  // The fill 0xB4 with every pattern 2 bits off, as at a carrier alias, is
  // held back although one bit error per frame makes a span bit differ
  // from the bit 16 earlier. With exact patterns it is released.
  task automatic case_fill_repeat();
    int errors[$];
    int pad = 3;
    for (int f = 0; f < 9; f++) errors.push_back(2);
    start_timing_case();
    add_random(pad);
    add_frames(9, DATA_FILL_B4_ERROR, errors);
    add_random(70);
    play();
    finish_case("fill with inexact patterns and a bit error", 1'b1);
    check(rx_len.size() == 0 && fs_frames_held, $sformatf(
          "fill with inexact patterns and a bit error: %0d packets, frames held %0b", rx_len.size(),
          fs_frames_held));

    errors.delete();
    start_timing_case();
    add_random(pad);
    add_frames(7, DATA_FILL_B4, errors);
    add_random(70);
    play();
    finish_case("fill with exact patterns", 1'b1);
    check(rx_len.size() == 6 && !held_seen, $sformatf(
          "fill with exact patterns: %0d packets, 6 expected, held seen %0b", rx_len.size(), held_seen));
    check_packet(0, pad + cfg_frame(), "fill with exact patterns");
  endtask

  // The 16-bit pattern 0x2D2C lies 1 bit from the fill window 0x2D2D, so
  // the search takes a copy in the fill ahead of the first pattern. The
  // exact pattern inside the candidate's frame replaces it, and every
  // delivered frame starts at a pattern.
  task automatic case_fill_copy();
    int errors[$];
    int pad = 200;
    int frame;
    reg_sync_len = 7'd16;
    reg_sync_pattern = 64'h2D2C;
    frame = cfg_frame();
    start_timing_case();
    add_payload(pad, DATA_FILL_B4);
    add_frames(8, DATA_FILL_B4, errors);
    add_random(70);
    play();
    finish_case("pattern copied by the fill", 1'b1);
    check(rx_len.size() >= 5, $sformatf("pattern copied by the fill: %0d packets, 5 or more expected",
                                        rx_len.size()));
    for (int k = 0; k < rx_len.size() && k < 5; k++)
      check_packet(k, pad + (8 - rx_len.size() + k) * frame, "pattern copied by the fill");
    reg_sync_len = 7'd32;
    reg_sync_pattern = 64'hFE6B_2840;
  endtask

  // At F = L + 40, the shortest frame the registers accept, the span holds
  // 8 bits and 16 frames make the first judgement. The unit itself takes
  // F = L + 32, which has no span and delivers nothing.
  task automatic case_short_frames();
    int errors[$];
    int pad = 6;
    reg_sync_len = 7'd64;
    reg_sync_pattern = 64'hA5C3_1E0F_96D2_4B78;
    reg_frame_len = 16'd104;
    start_timing_case();
    add_random(pad);
    add_frames(20, DATA_RANDOM, errors);
    add_random(70);
    play();
    finish_case("shortest frame that delivers", 1'b1);
    check(rx_len.size() == 5 && held_seen && held_released, $sformatf(
          "shortest frame that delivers: %0d packets, 5 expected, held %0b, released %0b",
          rx_len.size(), held_seen, held_released));
    check_packet(0, pad + 16 * 104, "shortest frame that delivers");

    reg_frame_len = 16'd96;
    start_timing_case();
    add_random(pad);
    add_frames(12, DATA_RANDOM, errors);
    add_random(70);
    play();
    finish_case("frame without a payload span", 1'b1);
    check(rx_len.size() == 0 && fs_frames_held, $sformatf(
          "frame without a payload span: %0d packets, frames held %0b", rx_len.size(), fs_frames_held));

    reg_sync_len = 7'd16;
    reg_frame_len = 16'd64;
    start_timing_case();
    add_random(pad);
    add_frames(12, DATA_RANDOM, errors);
    add_random(70);
    play();
    finish_case("16-bit pattern in 64-bit frames", 1'b1);
    check(rx_len.size() == 5, $sformatf("16-bit pattern in 64-bit frames: %0d packets, 5 expected",
                                        rx_len.size()));

    reg_sync_len = 7'd32;
    reg_sync_pattern = 64'hFE6B_2840;
    reg_frame_len = 16'd1024;
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  // the resets fall after time zero, so that a random start state is
  // cleared by a real reset edge
  initial begin
    chip_rst_n = 1'b1;
    rst_n = 1'b1;
    #0.2;
    chip_rst_n = 1'b0;
    rst_n = 1'b0;
    passed = 0;
    failed = 0;
    first_cycle_checks = 0;
    rx_clear();

    case_basic(0, DATA_RANDOM, "frames at the upper bit");
    case_basic(1, DATA_EMULATE, "frames at the lower bit, pattern in the data");
    case_basic(5, DATA_ZERO, "constant zero data");
    case_basic(2, DATA_ONE, "constant one data");
    case_basic(3, DATA_ALT, "alternating data");
    case_midpoint_lock();
    case_failed_candidate();
    case_vary_fraction();
    case_turns_periodic();
    case_cold_periodic();
    case_dropout_release();
    case_dropout_slip();
    case_short_frames();
    case_fill_repeat();
    case_fill_copy();
    case_errors();
    case_direct_lock();
    case_unconfirmed_lock();
    case_acq_slip();
    case_pll_start_slip();
    case_hunt_length();
    case_fast();
    case_cuts();
    case_restart();
    case_soft_reset();
    case_chip_reset();
    case_overflow(0, -1, "overflow at frame start");
    case_overflow(56, 56, "overflow mid-frame");
    case_overflow(127, 127, "overflow at the last byte");
    case_overflow(2, 2, "overflow after two bytes");
    case_overflow_then_loss();
    case_random_stalls();
    case_lengths();
    case_bit_maps();
    case_cut_after_last(CUT_COMMIT, "commit after a frame's last bit");
    case_cut_after_last(CUT_RESTART, "restart after a frame's last bit");
    case_cut_after_last(CUT_LOST, "loss of lock after a frame's last bit");
    case_cut_after_last(CUT_OUTPUT_OFF, "output disable after a frame's last bit");
    case_cut_idle(CUT_SOFT_RESET, "overflow ended by the soft reset");
    case_cut_idle(CUT_COMMIT, "overflow ended by a commit");
    case_cut_idle(CUT_OUTPUT_OFF, "overflow ended by output disable");

    check(first_cycle_checks == 2, "first-clock check ran after the soft reset");
    check(u_dut.u_fs_chk.error_count == 0, "bound checker reported no error");
    check(u_dut.u_sync.u_sync_chk.error_count == 0, "release checker reported no error");
    $display("cycles: %0d", watchdog_cycles);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_fs: %0d checks failed", failed);
    $finish;
  end

endmodule
