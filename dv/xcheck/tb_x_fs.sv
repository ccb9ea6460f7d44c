// ============================================================================
// tb_x_fs.sv : frame synchronizer against the reference model streams
// ============================================================================

`timescale 1ns / 1ps

module tb_x_fs;

`include "pcpm_defs.vh"

  localparam int MAX_BYTES = 8192;
  localparam int MAX_STATES = 4096;
  localparam int SYMBOL_CLOCKS = 16;
  localparam int EVENTS = 7;

  // ==========================================================================
  // Clock, resets and DUT
  // ==========================================================================
  logic        clk = 1'b0;
  logic        chip_rst_n;
  logic        rst_n;
  logic [ 7:0] reg_bit_map = 8'hE4;
  logic [63:0] reg_sync_pattern = '0;
  logic [ 6:0] reg_sync_len = '0;
  logic [ 5:0] reg_sync_tol = '0;
  logic [ 3:0] reg_check_count = '0;
  logic [ 3:0] reg_flywheel = '0;
  logic [15:0] reg_frame_len = '0;
  logic        reg_commit = 1'b0;
  logic        reg_commit_frame = 1'b0;
  logic        vit_sym_valid = 1'b0;
  logic [ 1:0] vit_sym = '0;
  logic        vit_sym_restart = 1'b0;
  logic [ 2:0] sync_state = 3'd5;  // TRACK: the acquisition does not search
  logic        sync_out_en = 1'b0;
  logic        sync_lost = 1'b0;
  logic        sync_alias_mark = 1'b0;
  logic        m_axis_tready = 1'b0;

  logic        m_axis_tvalid;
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
  // Read only by the acquisition controller
  logic        fs_hunt_long;

  always #0.87 clk = ~clk;

  // Cycle watchdog, well above the clocks of the longest vector set
  localparam longint WATCHDOG_CYCLES = 64'd2_000_000;
  longint watchdog_cycles = 0;

  always @(posedge clk) begin
    watchdog_cycles <= watchdog_cycles + 1;
    if (watchdog_cycles >= WATCHDOG_CYCLES)
      $fatal(1, "tb_x_fs: cycle watchdog at %0d cycles", watchdog_cycles);
  end

  pcpm_fs dut (.*);

  // ==========================================================================
  // Expected streams
  // ==========================================================================
  int    byte_row [MAX_BYTES][3];
  int    byte_count = 0;
  int    state_row [MAX_STATES];
  int    state_count = 0;
  string event_name [EVENTS];
  int    event_expected [EVENTS];
  int    event_seen [EVENTS];

  string cases = "dv/tests/cases/fs/";
  int passed = 0;
  int failed = 0;
  int byte_seen = 0;
  int state_seen = 0;
  int symbol_index = 0;

  function automatic int open_case(string name);
    int fd = $fopen({cases, name}, "r");
    if (fd == 0) $fatal(1, "cannot open %s%s", cases, name);
    return fd;
  endfunction

  // Only the order of frame states is compared, because the model steps per
  // bit and follows no clock timing.
  task automatic load_expected();
    string line, name;
    int fd, a, b, c, d, last_state = 0, count;

    fd = open_case("fs_bytes.txt");
    while ($fgets(line, fd)) begin
      if (line.len() < 2 || line[0] == "#") continue;
      void'($sscanf(line, "%h %d %d", a, b, c));
      byte_row[byte_count] = '{a, b, c};
      byte_count++;
    end
    $fclose(fd);

    fd = open_case("fs_state.txt");
    while ($fgets(line, fd)) begin
      if (line.len() < 2 || line[0] == "#") continue;
      void'($sscanf(line, "%d %d %d %d", a, b, c, d));
      if (b != last_state) begin
        state_row[state_count] = b;
        state_count++;
        last_state = b;
      end
    end
    $fclose(fd);

    fd = open_case("fs_counters.txt");
    for (int k = 0; k < EVENTS && $fgets(line, fd); ) begin
      if (line.len() < 2 || line[0] == "#") continue;
      void'($sscanf(line, "%s %d", name, count));
      event_name[k] = name;
      event_expected[k] = count;
      k++;
    end
    $fclose(fd);
  endtask

  // ==========================================================================
  // Output checks
  // ==========================================================================
  logic [1:0] state_last = PCPM_FRM_SEARCH;

  always @(posedge clk) begin
    if (chip_rst_n && m_axis_tvalid && m_axis_tready) begin
      if (byte_seen >= byte_count) begin
        failed++;
        $display("MISMATCH byte %0d: unexpected %02h tuser %0d tlast %0d (symbol %0d)", byte_seen, m_axis_tdata,
                 m_axis_tuser, m_axis_tlast, symbol_index);
      end else if (m_axis_tdata == byte_row[byte_seen][0] && m_axis_tuser == byte_row[byte_seen][1] &&
                   m_axis_tlast == byte_row[byte_seen][2]) begin
        passed++;
      end else begin
        failed++;
        $display("MISMATCH byte %0d (symbol %0d): expected %02h tuser %0d tlast %0d, seen %02h tuser %0d tlast %0d",
                 byte_seen, symbol_index, byte_row[byte_seen][0], byte_row[byte_seen][1], byte_row[byte_seen][2],
                 m_axis_tdata, m_axis_tuser, m_axis_tlast);
      end
      byte_seen++;
    end

    if (chip_rst_n && fs_state !== state_last) begin
      if (state_seen < state_count && fs_state == state_row[state_seen]) passed++;
      else begin
        failed++;
        $display("MISMATCH state change %0d (symbol %0d): expected %0d, seen %0d", state_seen, symbol_index,
                 state_seen < state_count ? state_row[state_seen] : -1, fs_state);
      end
      state_seen++;
    end
    state_last = fs_state;

    if (chip_rst_n) begin
      event_seen[0] += fs_ev_frame_lock;
      event_seen[1] += fs_ev_frame_loss;
      event_seen[2] += fs_ev_overflow;
      event_seen[3] += fs_ev_drop_byte;
      event_seen[4] += fs_ev_trunc_frame;
      event_seen[5] += fs_ev_frame_done;
      event_seen[6] += fs_ev_sync_err;
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  task automatic idle(int clocks);
    repeat (clocks) @(posedge clk);
  endtask

  task automatic pulse(int restart, int commit_frame, int commit);
    vit_sym_restart <= restart[0];
    reg_commit_frame <= commit_frame[0];
    reg_commit <= commit[0];
    @(posedge clk);
    {vit_sym_restart, reg_commit_frame, reg_commit} <= '0;
  endtask

  // A ready symbol waits for the FIFO to empty, which is what the model
  // assumes of a consumer that is ready for the whole symbol.
  task automatic drain();
    int quiet = 0;
    while (quiet < 4) begin
      @(posedge clk);
      quiet = m_axis_tvalid ? 0 : quiet + 1;
    end
  endtask

  task automatic drive_inputs();
    string line;
    int fd, u, out_en, lost, commit, commit_frame, restart, ready, soft_reset;
    logic [31:0] bit_map, pattern_lo, pattern_hi, sync_cfg, frame_len;

    fd = open_case("fs_in.txt");
    while ($fgets(line, fd)) begin
      if (line.len() < 2 || line[0] == "#") continue;
      if (line[0] == "R") begin
        void'($sscanf(line, "R %h %h %h %h %h", bit_map, pattern_lo, pattern_hi, sync_cfg, frame_len));
        reg_bit_map <= bit_map[7:0];
        reg_sync_pattern <= {pattern_hi, pattern_lo};
        reg_sync_len <= sync_cfg[6:0];
        reg_sync_tol <= sync_cfg[13:8];
        reg_check_count <= sync_cfg[19:16];
        reg_flywheel <= sync_cfg[27:24];
        reg_frame_len <= frame_len[15:0];
        idle(1);
        pulse(0, 1, 0);
        idle(4);
        continue;
      end

      void'($sscanf(line, "%d %d %d %d %d %d %d %d", u, out_en, lost, commit, commit_frame, restart, ready,
                    soft_reset));
      sync_out_en <= out_en[0];
      sync_lost <= lost[0];
      m_axis_tready <= ready[0];
      if (ready) drain();
      if (soft_reset) begin
        rst_n <= 1'b0;
        idle(2);
        rst_n <= 1'b1;
        idle(1);
      end
      if (restart || commit_frame || commit) pulse(restart, commit_frame, commit);
      idle(1);
      vit_sym <= u[1:0];
      vit_sym_valid <= 1'b1;
      @(posedge clk);
      vit_sym_valid <= 1'b0;
      idle(SYMBOL_CLOCKS);
      symbol_index++;
    end
    $fclose(fd);
  endtask

  initial begin
    chip_rst_n = 1'b0;
    rst_n = 1'b0;
    void'($value$plusargs("cases=%s", cases));
    load_expected();
    idle(5);
    chip_rst_n <= 1'b1;
    rst_n <= 1'b1;
    idle(5);
    drive_inputs();
    m_axis_tready <= 1'b1;
    drain();
    idle(20);

    if (byte_seen < byte_count) begin
      failed += byte_count - byte_seen;
      $display("MISMATCH %0d of %0d bytes never came", byte_count - byte_seen, byte_count);
    end
    if (state_seen < state_count) begin
      failed += state_count - state_seen;
      $display("MISMATCH %0d of %0d state changes never came", state_count - state_seen, state_count);
    end
    for (int k = 0; k < EVENTS; k++) begin
      if (event_seen[k] == event_expected[k]) passed++;
      else begin
        failed++;
        $display("MISMATCH event %s: expected %0d strobes, seen %0d", event_name[k], event_expected[k],
                 event_seen[k]);
      end
    end
    $display("cycles: %0d", watchdog_cycles);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("tb_x_fs: %0d mismatches", failed);
    $finish;
  end

endmodule
