// ============================================================================
// tb_x_sync.sv : acquisition controller against the reference model streams
// ============================================================================

`timescale 1ns / 1ps

module tb_x_sync;

  localparam int MAX_CLOCKS = 65536;
  localparam int MAX_CHANGES = 8192;
  localparam int OUTPUTS = 22;
  localparam int REGS = 30;
  localparam int FREQ_WORD = 4;
  localparam int MAX_PRINTS = 20;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic        clk = 1'b0;
  logic        rst_n;
  logic        reg_enable = 1'b0;
  logic        reg_acq_restart = 1'b0;
  logic        reg_commit_acq = 1'b0;
  logic [ 4:0] reg_tim_kp_acq = '0;
  logic [ 4:0] reg_tim_ki_acq = '0;
  logic [ 4:0] reg_tim_kp_trk = '0;
  logic [ 4:0] reg_tim_ki_trk = '0;
  logic        reg_tim_info_en = 1'b1;
  logic [ 1:0] reg_index_pair = 2'd0;
  logic [ 2:0] reg_tim_info_run = 3'd2;
  logic [ 2:0] reg_tim_info_shift = 3'd3;
  // The vectors carry no frame search, so the timing step never starts
  logic        reg_step_enable = 1'b1;
  logic [ 6:0] reg_cic_factor = 7'd1;
  logic [ 1:0] reg_hb_mode = 2'd0;
  logic [23:0] reg_farrow_step_hi = 24'h50_0000;
  logic        fs_hunt_long = 1'b0;
  logic        fs_frame_locked = 1'b0;
  logic        fs_alias_held = 1'b0;
  logic        fs_frames_held = 1'b0;
  logic        qm_pn_sync = 1'b0;
  logic [15:0] reg_coarse_step = '0;
  logic [15:0] reg_fine_step = '0;
  logic [15:0] reg_pll_dwell = '0;
  logic [15:0] reg_verify_win = '0;
  logic [15:0] reg_lost_timeout = '0;
  logic [15:0] reg_lost_win = '0;
  logic [ 3:0] reg_car_win = '0;
  logic [ 3:0] reg_tim_win = '0;
  logic [ 3:0] reg_trl_win = '0;
  logic [15:0] reg_car_on = '0;
  logic [15:0] reg_car_off = '0;
  logic [15:0] reg_tim_on = '0;
  logic [15:0] reg_tim_off = '0;
  logic [15:0] reg_trl_on = '0;
  logic [15:0] reg_trl_off = '0;
  logic [15:0] reg_res_switch = '0;
  logic [15:0] reg_verify_peak = '0;
  logic [15:0] reg_verify_res = '0;
  logic [15:0] reg_fll_settle = '0;
  logic        reg_hold_enable = 1'b0;
  logic [ 3:0] reg_hold_level = '0;
  logic        ssp_dec_valid = 1'b0;
  logic [ 3:0] ssp_dec_pair = '0;
  logic [17:0] ssp_yon_re = '0;
  logic [17:0] ssp_yon_im = '0;
  logic [17:0] ssp_ye_re = '0;
  logic [17:0] ssp_ye_im = '0;
  logic [17:0] ssp_yl_re = '0;
  logic [17:0] ssp_yl_im = '0;
  logic        ssp_srch_valid = 1'b0;
  logic        srch_done = 1'b0;
  logic [ 3:0] srch_index = '0;
  logic        srch_hyp = 1'b0;
  logic [35:0] srch_contrast = '0;
  logic        srch_inc_valid = 1'b0;
  logic [19:0] srch_peak_inc = '0;
  logic [19:0] srch_res_inc = '0;
  logic [31:0] nco_freq = '0;
  logic        vit_res_valid = 1'b0;
  logic        vit_res_winner = 1'b0;
  logic [23:0] vit_res_margin = '0;
  logic        vit_metric_valid = 1'b0;
  logic [19:0] vit_metric_inc = '0;

  logic [ 2:0] sync_state;
  logic        sync_dc_freeze;
  logic [ 1:0] sync_srch_mode;
  logic        sync_srch_start;
  logic        sync_freq_load;
  logic [31:0] sync_freq_word;
  logic        sync_fll_en;
  logic        sync_alias_mark;
  logic [ 8:0] sync_scale_mant;
  logic [ 1:0] sync_scale_exp;
  logic        sync_pll_en;
  logic        sync_gear;
  logic        sync_freq_hold;
  logic        sync_out_en;
  logic        sync_lost;
  logic        sync_loop_clear;
  logic        sync_slip;
  logic        sync_hyp_sel;
  logic [25:0] sync_timing_corr;
  logic [31:0] sync_timing_int;
  logic        sync_carrier_lock;
  logic        sync_timing_lock;
  logic        sync_trellis_lock;
  logic        sync_ev_lock;
  logic        sync_ev_lost;

  always #0.87 clk = ~clk;

  // Cycle watchdog, well above the clocks of the longest vector set
  localparam longint WATCHDOG_CYCLES = 64'd2_000_000;
  longint watchdog_cycles = 0;

  always @(posedge clk) begin
    watchdog_cycles <= watchdog_cycles + 1;
    if (watchdog_cycles >= WATCHDOG_CYCLES)
      $fatal(1, "tb_x_sync: cycle watchdog at %0d cycles", watchdog_cycles);
  end

  // blank marks
  logic        ssp_dec_blank = 1'b0;
  logic        mf_dec_valid = 1'b0;
  logic [ 3:0] mf_dec_phase = 4'd0;
  logic        ssp_rot_valid = 1'b0;
  logic [ 7:0] ssp_rot_sym_id = '0;
  logic        ssp_rot_blank = 1'b0;
  logic        srch_inc_blank = 1'b0;
  logic [ 7:0] vit_metric_sym_id = '0;

  pcpm_sync dut (.*);

  // ==========================================================================
  // Input events and expected changes
  // ==========================================================================
  // Output order of the model's change file
  localparam string OUTPUT_NAME [OUTPUTS] = '{
      "state", "srch_mode", "srch_start", "freq_load", "freq_word", "pll_en", "dc_freeze", "gear", "freq_hold", "lost",
      "out_en", "loop_clear", "slip", "hyp_sel", "timing_corr", "timing_int", "car_lock", "tim_lock", "trl_lock",
      "ev_lock", "ev_lost", "fll_en"};

  typedef struct {
    int clock;
    string code;
    int value [REGS];
    int fields;
  } event_t;

  event_t events [$];
  int     end_clock = 0;

  int change_clock [MAX_CHANGES];
  int change_output [MAX_CHANGES];
  int change_value [MAX_CHANGES];
  int change_count = 0;
  int change_total [OUTPUTS];

  string cases = "dv/tests/cases/sync/";
  int passed = 0;
  int failed = 0;
  int prints = 0;
  int wrong_clocks [OUTPUTS];

  function automatic int open_case(string name);
    int fd = $fopen({cases, name}, "r");
    if (fd == 0) $fatal(1, "cannot open %s%s", cases, name);
    return fd;
  endfunction

  function automatic int output_index(string name);
    foreach (OUTPUT_NAME[k]) if (OUTPUT_NAME[k] == name) return k;
    $fatal(1, "unknown output %s", name);
    return -1;
  endfunction

  task automatic load_case();
    string line, code;
    int fd, clock, value;
    event_t item;

    fd = open_case("sync_in.txt");
    while ($fgets(line, fd)) begin
      if (line.len() < 2 || line[0] == "#") continue;
      item.value = '{default: 0};
      item.fields = $sscanf(line, "%d %s %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
                    item.clock, item.code, item.value[0], item.value[1], item.value[2], item.value[3],
                    item.value[4], item.value[5], item.value[6], item.value[7], item.value[8], item.value[9],
                    item.value[10], item.value[11], item.value[12], item.value[13], item.value[14],
                    item.value[15], item.value[16], item.value[17], item.value[18], item.value[19],
                    item.value[20], item.value[21], item.value[22], item.value[23], item.value[24],
                    item.value[25], item.value[26], item.value[27], item.value[28],
                    item.value[29]);
      if (item.code == "E") end_clock = item.clock;
      else events.push_back(item);
    end
    $fclose(fd);
    if (end_clock >= MAX_CLOCKS) $fatal(1, "stream of %0d clocks beyond the testbench limit", end_clock);

    fd = open_case("sync_out.txt");
    while ($fgets(line, fd)) begin
      if (line.len() < 2 || line[0] == "#") continue;
      void'($sscanf(line, "%d %s %d", clock, code, value));
      change_clock[change_count] = clock;
      change_output[change_count] = output_index(code);
      change_value[change_count] = value;
      change_total[output_index(code)]++;
      change_count++;
    end
    $fclose(fd);
  endtask

  // ==========================================================================
  // Clock-by-clock drive and check
  // ==========================================================================
  // Clock 0 is the first edge with rst_n high. Outputs are compared as seen
  // at each edge, and the inputs of the next clock are set after it.
  int cycle = 0;
  int next_event = 0;
  int next_change = 0;
  int expected [OUTPUTS];

  task automatic set_inputs(int c);
    ssp_dec_valid <= 1'b0;
    ssp_srch_valid <= 1'b0;
    srch_done <= 1'b0;
    srch_inc_valid <= 1'b0;
    vit_res_valid <= 1'b0;
    vit_metric_valid <= 1'b0;
    ssp_rot_valid <= 1'b0;
    ssp_dec_blank <= 1'b0;
    srch_inc_blank <= 1'b0;
    reg_acq_restart <= 1'b0;
    reg_commit_acq <= 1'b0;
    while (next_event < events.size() && events[next_event].clock == c) begin
      automatic event_t e = events[next_event];
      case (e.code)
        "R": begin
          reg_enable <= e.value[0][0];
          reg_tim_kp_acq <= e.value[1][4:0];
          reg_tim_ki_acq <= e.value[2][4:0];
          reg_tim_kp_trk <= e.value[3][4:0];
          reg_tim_ki_trk <= e.value[4][4:0];
          reg_coarse_step <= e.value[5][15:0];
          reg_fine_step <= e.value[6][15:0];
          reg_pll_dwell <= e.value[7][15:0];
          reg_verify_win <= e.value[8][15:0];
          reg_lost_timeout <= e.value[9][15:0];
          reg_lost_win <= e.value[10][15:0];
          reg_car_win <= e.value[11][3:0];
          reg_tim_win <= e.value[12][3:0];
          reg_trl_win <= e.value[13][3:0];
          reg_car_on <= e.value[14][15:0];
          reg_car_off <= e.value[15][15:0];
          reg_tim_on <= e.value[16][15:0];
          reg_tim_off <= e.value[17][15:0];
          reg_trl_on <= e.value[18][15:0];
          reg_trl_off <= e.value[19][15:0];
          reg_res_switch <= e.value[20][15:0];
          reg_verify_peak <= e.value[21][15:0];
          reg_verify_res <= e.value[22][15:0];
          reg_fll_settle <= e.value[23][15:0];
          reg_hold_enable <= e.value[24][0];
          reg_hold_level <= e.value[25][3:0];
          // Every field is taken whatever $sscanf counts, because one
          // simulator returns a shorter count for these lines
          reg_tim_info_en <= e.value[26][0];
          reg_tim_info_run <= e.value[27][2:0];
          reg_tim_info_shift <= e.value[28][2:0];
          reg_index_pair <= e.value[29][1:0];
        end
        "S": ssp_srch_valid <= 1'b1;
        "N": begin
          srch_done <= 1'b1;
          srch_index <= e.value[0][3:0];
          srch_hyp <= e.value[1][0];
          srch_contrast <= 36'(signed'(e.value[2]));
        end
        "D": begin
          ssp_dec_valid <= 1'b1;
          ssp_yon_re <= e.value[0][17:0];
          ssp_yon_im <= e.value[1][17:0];
          ssp_ye_re <= e.value[2][17:0];
          ssp_yl_re <= e.value[3][17:0];
          ssp_ye_im <= e.value[4][17:0];
          ssp_yl_im <= e.value[5][17:0];
          ssp_dec_pair <= e.value[6][3:0];
        end
        "V": begin
          vit_res_valid <= 1'b1;
          vit_res_winner <= e.value[0][0];
          vit_res_margin <= e.value[1][23:0];
        end
        "M": begin
          vit_metric_valid <= 1'b1;
          vit_metric_inc <= e.value[0][19:0];
          vit_metric_sym_id <= e.value[1][7:0];
        end
        "G": begin
          ssp_rot_valid <= 1'b1;
          ssp_rot_sym_id <= e.value[0][7:0];
          ssp_rot_blank <= e.value[1][0];
        end
        "B": ssp_dec_blank <= 1'b1;
        "J": srch_inc_blank <= 1'b1;
        "I": begin
          srch_inc_valid <= 1'b1;
          srch_peak_inc <= e.value[0][19:0];
          srch_res_inc <= e.value[1][19:0];
        end
        "F": nco_freq <= e.value[0];
        "X": reg_acq_restart <= 1'b1;
        "K": reg_commit_acq <= 1'b1;
        default: $fatal(1, "unknown input code %s", e.code);
      endcase
      next_event++;
    end
  endtask

  function automatic void check_outputs(int c);
    int seen [OUTPUTS];
    seen = '{sync_state, sync_srch_mode, sync_srch_start, sync_freq_load, $signed(sync_freq_word), sync_pll_en,
             sync_dc_freeze, sync_gear, sync_freq_hold, sync_lost, sync_out_en, sync_loop_clear, sync_slip, sync_hyp_sel,
             $signed(sync_timing_corr), $signed(sync_timing_int), sync_carrier_lock, sync_timing_lock,
             sync_trellis_lock, sync_ev_lock, sync_ev_lost, sync_fll_en};
    while (next_change < change_count && change_clock[next_change] == c) begin
      expected[change_output[next_change]] = change_value[next_change];
      next_change++;
    end
    // The word is defined only with its load strobe
    if (expected[FREQ_WORD - 1] == 0) seen[FREQ_WORD] = expected[FREQ_WORD];
    for (int k = 0; k < OUTPUTS; k++) begin
      if (seen[k] != expected[k]) begin
        failed++;
        wrong_clocks[k]++;
        if (prints < MAX_PRINTS)
          $display("MISMATCH clock %0d: %s expected %0d, seen %0d", c, OUTPUT_NAME[k], expected[k], seen[k]);
        prints++;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      check_outputs(cycle);
      set_inputs(cycle + 1);
    end
  end

  initial begin
    rst_n = 1'b0;
    void'($value$plusargs("cases=%s", cases));
    load_case();
    set_inputs(0);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    wait (cycle == end_clock);
    @(posedge clk);

    if (prints > MAX_PRINTS) $display("(%0d more mismatching clocks not shown)", prints - MAX_PRINTS);
    for (int k = 0; k < OUTPUTS; k++) begin
      if (wrong_clocks[k] == 0) passed += change_total[k];
      else $display("%s: %0d clocks differ", OUTPUT_NAME[k], wrong_clocks[k]);
    end
    $display("cycles: %0d", watchdog_cycles);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("tb_x_sync: %0d mismatches", failed);
    $finish;
  end

endmodule
