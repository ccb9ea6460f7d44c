// ============================================================================
// tb_x_ssp.sv : state-space partition against the reference model streams
// ============================================================================

`timescale 1ns / 1ps

module tb_x_ssp;

  localparam int SYMBOL_CLOCKS = 24;
  localparam int ACS_CLOCKS = 4;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic          clk = 1'b0;
  logic          rst_n;
  logic [   1:0] reg_index_pair = '0;
  logic          mf_valid = 1'b0;
  logic          mf_hyp = 1'b0;
  logic [   1:0] mf_prev_sym = '0;
  logic          mf_last = 1'b0;
  logic [   7:0] mf_sym_id = '0;
  logic [  71:0] mf_corr_re = '0;
  logic [  71:0] mf_corr_im = '0;
  logic          mf_dec_valid = 1'b0;
  logic [   7:0] mf_dec_sym_id = '0;
  logic [   3:0] mf_dec_phase = '0;
  logic [   3:0] mf_dec_pair = '0;
  logic [  17:0] mf_dec_on_re = '0;
  logic [  17:0] mf_dec_on_im = '0;
  logic [  17:0] mf_dec_early_re = '0;
  logic [  17:0] mf_dec_early_im = '0;
  logic [  17:0] mf_dec_late_re = '0;
  logic [  17:0] mf_dec_late_im = '0;
  logic [  63:0] vit_surv_phase_a = '0;
  logic [  63:0] vit_surv_phase_b = '0;
  logic          vit_acs_done = 1'b0;
  logic          vit_acs_hyp = 1'b0;
  logic          sync_hyp_sel = 1'b0;
  logic          srch_rot_bank = 1'b0;

  logic          ssp_bm_valid;
  logic          ssp_bm_hyp;
  logic [   7:0] ssp_bm_sym_id;
  logic [1151:0] ssp_bm;
  logic          ssp_dec_valid;
  logic [   3:0] ssp_dec_pair;
  logic [  17:0] ssp_yon_re;
  logic [  17:0] ssp_yon_im;
  logic [  17:0] ssp_ye_re;
  logic [  17:0] ssp_ye_im;
  logic [  17:0] ssp_yl_re;
  logic [  17:0] ssp_yl_im;
  logic          ssp_srch_valid;
  logic          ssp_rot_valid;
  logic [   7:0] ssp_rot_sym_id;
  logic [1151:0] ssp_rot_re;
  logic [1151:0] ssp_rot_im;

  always #0.87 clk = ~clk;

  // Cycle watchdog, well above the clocks of the longest vector set
  localparam longint WATCHDOG_CYCLES = 64'd2_000_000;
  longint watchdog_cycles = 0;

  always @(posedge clk) begin
    watchdog_cycles <= watchdog_cycles + 1;
    if (watchdog_cycles >= WATCHDOG_CYCLES)
      $fatal(1, "tb_x_ssp: cycle watchdog at %0d cycles", watchdog_cycles);
  end

  // blank marks, not part of the model streams
  logic        mf_sym_blank = 1'b0;
  logic        mf_dec_blank = 1'b0;
  logic        ssp_dec_blank;
  logic        ssp_rot_blank;

  pcpm_ssp dut (.*);

  // ==========================================================================
  // Case files
  // ==========================================================================
  typedef int values_t[$];
  typedef struct {
    string  code;
    values_t values;
  } row_t;

  row_t     inputs [$];
  values_t  bm_rows [$];
  values_t  rot_rows [$];
  values_t  dec_rows [$];
  values_t  phase_list [2][$];

  string cases = "dv/tests/cases/ssp/";
  int passed = 0;
  int failed = 0;

  function automatic values_t parse_ints(string line, int from);
    values_t result;
    int value = 0, sign = 1;
    bit in_number = 1'b0;
    for (int k = from; k <= line.len(); k++) begin
      byte ch = k < line.len() ? line[k] : " ";
      if (ch == "-") sign = -1;
      else if (ch >= "0" && ch <= "9") begin
        value = value * 10 + (ch - "0");
        in_number = 1'b1;
      end else begin
        if (in_number) result.push_back(sign * value);
        value = 0;
        sign = 1;
        in_number = 1'b0;
      end
    end
    return result;
  endfunction

  task automatic load_rows(string name, ref values_t rows [$]);
    string line;
    int fd = $fopen({cases, name}, "r");
    if (fd == 0) $fatal(1, "cannot open %s%s", cases, name);
    while ($fgets(line, fd)) begin
      if (line.len() < 2 || line[0] == "#") continue;
      rows.push_back(parse_ints(line, 0));
    end
    $fclose(fd);
  endtask

  task automatic load_case();
    string line;
    row_t row;
    int fd = $fopen({cases, "ssp_in.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %sssp_in.txt", cases);
    while ($fgets(line, fd)) begin
      if (line.len() < 2 || line[0] == "#") continue;
      row.code = line.substr(0, 0);
      row.values = parse_ints(line, 1);
      inputs.push_back(row);
      // issue rows give the survivor phases in effect, per hypothesis
      if (row.code == "I") phase_list[row.values[2]].push_back(row.values);
    end
    $fclose(fd);
    load_rows("ssp_bm.txt", bm_rows);
    load_rows("ssp_rot.txt", rot_rows);
    load_rows("ssp_dec.txt", dec_rows);
  endtask

  // ==========================================================================
  // Trellis stand-in
  // ==========================================================================
  // Each hypothesis shows the phases of its next issue row. An issue is
  // answered ACS_CLOCKS later with vit_acs_done and the phases of the one
  // after, as the trellis would return them.
  int issued [2] = '{0, 0};

  function automatic logic [63:0] phases_of(int hyp, int index);
    logic [63:0] packed_phases = '0;
    if (index < phase_list[hyp].size())
      for (int s = 0; s < 16; s++) packed_phases[4*s+:4] = phase_list[hyp][index][3+s][3:0];
    return packed_phases;
  endfunction

  always @(posedge clk) begin
    if (rst_n && ssp_bm_valid) begin
      automatic int hyp = ssp_bm_hyp;
      fork
        begin
          repeat (ACS_CLOCKS - 1) @(posedge clk);
          issued[hyp]++;
          vit_acs_done <= 1'b1;
          vit_acs_hyp <= hyp[0];
          if (hyp == 0) vit_surv_phase_a <= phases_of(0, issued[0]);
          else vit_surv_phase_b <= phases_of(1, issued[1]);
          @(posedge clk);
          vit_acs_done <= 1'b0;
        end
      join_none
    end
  end

  // ==========================================================================
  // Output checks
  // ==========================================================================
  localparam int SRCH_LATENCY = 6;
  localparam int ROT_LATENCY = 8;

  int bm_seen = 0;
  int tick_seen = 0;
  int rot_seen = 0;
  int dec_seen = 0;
  int cycle = 0;
  int last_beat_clock [$];
  bit rot_second = 1'b0;
  bit rot_rest = 1'b0;

  always @(posedge clk) if (rst_n) cycle <= cycle + 1;

  function automatic void mismatch(string text);
    failed++;
    if (failed <= 20) $display("MISMATCH %s", text);
  endfunction

  always @(posedge clk) begin
    if (rst_n && ssp_bm_valid) begin
      if (bm_seen >= bm_rows.size()) mismatch("unexpected metric set");
      else begin
        automatic values_t e = bm_rows[bm_seen];
        automatic int first_wrong = -1;
        for (int b = 0; b < 64; b++)
          if (first_wrong < 0 && $signed(ssp_bm[18*b+:18]) != e[3+b]) first_wrong = b;
        if (ssp_bm_hyp == e[2] && ssp_bm_sym_id == e[1] && first_wrong < 0) passed++;
        else
          mismatch($sformatf("metric set %0d (set %0d tag %0d hyp %0d): seen tag %0d hyp %0d, first wrong branch %0d",
                             bm_seen, e[0], e[1], e[2], ssp_bm_sym_id, ssp_bm_hyp, first_wrong));
        if (first_wrong >= 0)
          $display("         branch %0d expected %0d, seen %0d", first_wrong, e[3+first_wrong],
                   $signed(ssp_bm[18*first_wrong+:18]));
      end
      bm_seen++;
    end

    if (rst_n && mf_valid && mf_last) last_beat_clock.push_back(cycle);

    if (rst_n && ssp_srch_valid) begin
      if (tick_seen >= last_beat_clock.size() || last_beat_clock[tick_seen] + SRCH_LATENCY != cycle)
        mismatch($sformatf("symbol tick %0d at clock %0d, expected %0d", tick_seen, cycle,
                           tick_seen < last_beat_clock.size() ? last_beat_clock[tick_seen] + SRCH_LATENCY : -1));
      else passed++;
      tick_seen++;
    end

    // The port rests on the bank of the selected hypothesis, shows the other
    // bank in the clock after ssp_rot_valid, and is read as the search unit
    // reads it.
    if (rst_n && (ssp_rot_valid || rot_second)) begin
      automatic int index = rot_second ? rot_seen - 1 : rot_seen;
      automatic bit bank = srch_rot_bank;
      if (ssp_rot_valid && rot_second) mismatch($sformatf("ssp_rot_valid in two clocks at clock %0d", cycle));
      if (!rot_second && (index >= last_beat_clock.size() || last_beat_clock[index] + ROT_LATENCY != cycle))
        mismatch($sformatf("ssp_rot_valid %0d at clock %0d, expected %0d", index, cycle,
                           index < last_beat_clock.size() ? last_beat_clock[index] + ROT_LATENCY : -1));
      if (2 * index + 1 >= rot_rows.size()) mismatch("unexpected rotation bank");
      else begin
        automatic values_t e = rot_rows[2*index][2] == bank ? rot_rows[2*index] : rot_rows[2*index+1];
        automatic int first_wrong = -1;
        for (int k = 0; k < 64; k++)
          if (first_wrong < 0 && ($signed(ssp_rot_re[18*k+:18]) != e[3+k] || $signed(ssp_rot_im[18*k+:18]) != e[67+k]))
            first_wrong = k;
        if (e[2] != bank) mismatch($sformatf("rotation bank %0d: no row for bank %0d", index, bank));
        else if (first_wrong >= 0 || (!rot_second && ssp_rot_sym_id != e[1][7:0]))
          mismatch($sformatf({"rotation bank %0d (set %0d tag %0d hyp %0d): seen tag %0d, ",
                              "entry %0d %0d %0d, expected %0d %0d"}, index, e[0], e[1], e[2], ssp_rot_sym_id, first_wrong,
                             first_wrong < 0 ? 0 : $signed(ssp_rot_re[18*first_wrong+:18]),
                             first_wrong < 0 ? 0 : $signed(ssp_rot_im[18*first_wrong+:18]),
                             first_wrong < 0 ? 0 : e[3+first_wrong], first_wrong < 0 ? 0 : e[67+first_wrong]));
        else passed++;
      end
      if (!rot_second) begin
        rot_seen++;
        srch_rot_bank <= ~bank;
      end else srch_rot_bank <= sync_hyp_sel;
      rot_second <= !rot_second;
    end else if (rst_n) srch_rot_bank <= sync_hyp_sel;

    if (rst_n && ssp_dec_valid) begin
      if (dec_seen >= dec_rows.size()) mismatch("unexpected decided branch");
      else begin
        automatic values_t e = dec_rows[dec_seen];
        automatic int seen[6] = '{$signed(ssp_yon_re), $signed(ssp_yon_im), $signed(ssp_ye_re), $signed(ssp_ye_im),
                                  $signed(ssp_yl_re), $signed(ssp_yl_im)};
        automatic bit ok = 1'b1;
        for (int k = 0; k < 6; k++) if (seen[k] != e[k]) ok = 1'b0;
        if (ok) passed++;
        else
          mismatch($sformatf("decided %0d: expected %0d %0d %0d %0d %0d %0d, seen %0d %0d %0d %0d %0d %0d", dec_seen,
                             e[0], e[1], e[2], e[3], e[4], e[5], seen[0], seen[1], seen[2], seen[3], seen[4],
                             seen[5]));
      end
      dec_seen++;
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  task automatic idle(int clocks);
    repeat (clocks) @(posedge clk);
  endtask

  // Each strobe is written at most once per time step, because Verilator
  // 5.052 commits two nonblocking writes of one variable from one process
  // in the order of their text. A drop at the end of a loop body followed
  // by a raise at its top then leaves the strobe low.
  task automatic drive_beats();
    int beat = 0;
    foreach (inputs[r]) begin
      automatic values_t v = inputs[r].values;
      if (inputs[r].code != "B") continue;
      // the hypothesis of a symbol's first beats is the selected one
      if (beat == 0) sync_hyp_sel <= v[2][0];
      mf_valid <= 1'b1;
      mf_hyp <= v[2][0];
      mf_sym_id <= v[1][7:0];
      mf_prev_sym <= v[3][1:0];
      mf_last <= beat == 7;
      for (int u = 0; u < 4; u++) begin
        mf_corr_re[18*u+:18] <= v[4+2*u][17:0];
        mf_corr_im[18*u+:18] <= v[5+2*u][17:0];
      end
      @(posedge clk);
      beat = (beat + 1) % 8;
      if (beat == 0) begin
        mf_valid <= 1'b0;
        mf_last <= 1'b0;
        idle(SYMBOL_CLOCKS - 8);
      end
    end
    mf_valid <= 1'b0;
    mf_last <= 1'b0;
  endtask

  // The tilt constants follow reg_index_pair, so it changes only while the
  // decided-branch pipeline is empty.
  task automatic drive_decided();
    int current_set = -1;
    foreach (inputs[r]) begin
      automatic values_t v = inputs[r].values;
      if (inputs[r].code != "D") continue;
      if (v[0] != current_set) begin
        mf_dec_valid <= 1'b0;
        idle(16);
        reg_index_pair <= v[0][1:0];
        idle(4);
        current_set = v[0];
      end
      mf_dec_valid <= 1'b1;
      mf_dec_phase <= v[1][3:0];
      mf_dec_on_re <= v[2][17:0];
      mf_dec_on_im <= v[3][17:0];
      mf_dec_early_re <= v[4][17:0];
      mf_dec_early_im <= v[5][17:0];
      mf_dec_late_re <= v[6][17:0];
      mf_dec_late_im <= v[7][17:0];
      @(posedge clk);
    end
    mf_dec_valid <= 1'b0;
  endtask

  initial begin
    rst_n = 1'b0;
    void'($value$plusargs("cases=%s", cases));
    load_case();
    vit_surv_phase_a = phases_of(0, 0);
    vit_surv_phase_b = phases_of(1, 0);
    idle(5);
    rst_n <= 1'b1;
    idle(5);
    drive_beats();
    idle(40);
    drive_decided();
    idle(40);

    if (bm_seen != bm_rows.size()) mismatch($sformatf("%0d metric sets, %0d expected", bm_seen, bm_rows.size()));
    if (tick_seen != last_beat_clock.size())
      mismatch($sformatf("%0d symbol ticks, %0d expected", tick_seen, last_beat_clock.size()));
    if (2 * rot_seen != rot_rows.size())
      mismatch($sformatf("%0d rotation banks, %0d expected", 2 * rot_seen, rot_rows.size()));
    if (dec_seen != dec_rows.size()) mismatch($sformatf("%0d decided branches, %0d expected", dec_seen, dec_rows.size()));
    $display("cycles: %0d", watchdog_cycles);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("tb_x_ssp: %0d mismatches", failed);
    $finish;
  end

endmodule
