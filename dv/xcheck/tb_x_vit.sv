// ============================================================================
// tb_x_vit.sv : trellis unit against the reference model streams
// ============================================================================

`timescale 1ns / 1ps

module tb_x_vit;

  localparam int MAX_SEGMENTS = 16;
  localparam int SYMBOL_CLOCKS = 16;
  localparam int TB_DEPTH = 64;
  localparam int BLOCK = 32;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic          clk = 1'b0;
  logic          rst_n;
  logic [   1:0] reg_index_pair = '0;
  logic [   6:0] reg_tb_depth = 7'(TB_DEPTH);
  logic [   2:0] reg_tent_depth = 3'd2;
  logic [  15:0] reg_res_window = 16'd32;
  logic          reg_commit_acq = 1'b0;
  logic          reg_commit_trellis = 1'b0;
  logic          sync_hyp_sel = 1'b0;
  logic          ssp_bm_valid = 1'b0;
  logic          ssp_bm_hyp = 1'b0;
  logic [   7:0] ssp_bm_sym_id = '0;
  logic [1151:0] ssp_bm = '0;

  logic [  63:0] vit_surv_phase_a;
  logic [  63:0] vit_surv_phase_b;
  logic          vit_acs_done;
  logic          vit_acs_hyp;
  logic          vit_tent_valid;
  logic [   7:0] vit_tent_sym_id;
  logic [   3:0] vit_tent_pair;
  logic [   3:0] vit_tent_phase;
  logic          vit_tent_hyp;
  logic          vit_res_valid;
  logic          vit_res_winner;
  logic [  23:0] vit_res_margin;
  logic          vit_metric_valid;
  logic [  19:0] vit_metric_inc;
  logic          vit_sym_valid;
  logic [   1:0] vit_sym;
  logic          vit_sym_restart;

  always #0.87 clk = ~clk;

  // Cycle watchdog, well above the clocks of the longest vector set
  localparam longint WATCHDOG_CYCLES = 64'd2_000_000;
  longint watchdog_cycles = 0;

  always @(posedge clk) begin
    watchdog_cycles <= watchdog_cycles + 1;
    if (watchdog_cycles >= WATCHDOG_CYCLES)
      $fatal(1, "tb_x_vit: cycle watchdog at %0d cycles", watchdog_cycles);
  end

  // blank marks, not part of the model streams
  logic [ 7:0] vit_metric_sym_id;

  pcpm_vit dut (.*);

  // ==========================================================================
  // Expected streams
  // ==========================================================================
  typedef struct {
    int values [20];
    int count;
  } row_t;

  row_t phase_rows [$];
  row_t tent_rows [$];
  row_t res_rows [$];
  row_t metric_rows [$];
  row_t sym_rows [$];

  // Decoded symbols the model gives for each stretch between restarts
  int segment_symbols [MAX_SEGMENTS];
  int segments = 0;

  string cases = "dv/tests/cases/vit/";
  int passed = 0;
  int failed = 0;

  function automatic int open_case(string name);
    int fd = $fopen({cases, name}, "r");
    if (fd == 0) $fatal(1, "cannot open %s%s", cases, name);
    return fd;
  endfunction

  task automatic load_rows(string name, ref row_t rows [$]);
    string line;
    int fd, value, offset;
    row_t row;
    fd = open_case(name);
    while ($fgets(line, fd)) begin
      if (line.len() < 2 || line[0] == "#") continue;
      row.count = 0;
      offset = 0;
      while (row.count < 20 && $sscanf(line.substr(offset, line.len() - 1), "%d", value) == 1) begin
        row.values[row.count] = value;
        row.count++;
        while (offset < line.len() && line[offset] == " ") offset++;
        while (offset < line.len() && line[offset] != " " && line[offset] != "\n") offset++;
      end
      rows.push_back(row);
    end
    $fclose(fd);
  endtask

  // ==========================================================================
  // Output checks
  // ==========================================================================
  int phase_seen = 0;
  int tent_seen = 0;
  int res_seen = 0;
  int metric_seen = 0;
  int sym_seen = 0;
  int sym_in_segment = 0;
  int segment = -1;
  int dropped = 0;

  function automatic void mismatch(string text);
    failed++;
    if (failed <= 20) $display("MISMATCH %s", text);
  endfunction

  function automatic void check_phase(logic hyp, logic [63:0] phases);
    string expected = "", seen = "";
    bit ok;
    if (phase_seen >= phase_rows.size()) begin
      mismatch("unexpected vit_acs_done");
      return;
    end
    ok = phase_rows[phase_seen].values[2] == hyp;
    for (int s = 0; s < 16; s++) begin
      expected = {expected, $sformatf(" %0d", phase_rows[phase_seen].values[3+s])};
      seen = {seen, $sformatf(" %0d", phases[4*s+:4])};
      if (phases[4*s+:4] != phase_rows[phase_seen].values[3+s]) ok = 1'b0;
    end
    if (ok) passed++;
    else
      mismatch($sformatf("phases %0d (set %0d tag %0d hyp %0d):%s, seen hyp %0d:%s", phase_seen,
                         phase_rows[phase_seen].values[0], phase_rows[phase_seen].values[1],
                         phase_rows[phase_seen].values[2], expected, hyp, seen));
    phase_seen++;
  endfunction

  // A restart drops the symbols not yet sent, which the model does not
  // predict, so each stretch must match a leading part of the model's.
  int last_restart = -100;
  int cycle = 0;

  function automatic void close_segment();
    if (cycle - last_restart <= 4) begin
      last_restart = cycle;
      return;
    end
    last_restart = cycle;
    if (segment >= 0 && segment < segments) begin
      for (int k = sym_in_segment; k < segment_symbols[segment]; k++) begin
        sym_seen++;
        dropped++;
      end
    end
    segment++;
    sym_in_segment = 0;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (vit_sym_restart) close_segment();

      if (vit_acs_done) check_phase(vit_acs_hyp, vit_acs_hyp ? vit_surv_phase_b : vit_surv_phase_a);

      if (vit_tent_valid) begin
        if (tent_seen >= tent_rows.size()) mismatch("unexpected tentative decision");
        else begin
          automatic int e[20] = tent_rows[tent_seen].values;
          if (vit_tent_sym_id == e[1] && vit_tent_pair == e[2] && vit_tent_phase == e[3] && vit_tent_hyp == e[4])
            passed++;
          else
            mismatch($sformatf("tentative %0d (set %0d): expected tag %0d pair %0d phase %0d hyp %0d, seen %0d %0d %0d %0d",
                               tent_seen, e[0], e[1], e[2], e[3], e[4], vit_tent_sym_id, vit_tent_pair,
                               vit_tent_phase, vit_tent_hyp));
        end
        tent_seen++;
      end

      if (vit_res_valid) begin
        if (res_seen >= res_rows.size()) mismatch("unexpected resolver report");
        else begin
          automatic int e[20] = res_rows[res_seen].values;
          if (vit_res_winner == e[1] && $signed(vit_res_margin) == e[2]) passed++;
          else
            mismatch($sformatf("report %0d (set %0d): expected winner %0d margin %0d, seen %0d %0d", res_seen, e[0],
                               e[1], e[2], vit_res_winner, $signed(vit_res_margin)));
        end
        res_seen++;
      end

      if (vit_metric_valid) begin
        if (metric_seen >= metric_rows.size()) mismatch("unexpected metric growth");
        else begin
          automatic int e[20] = metric_rows[metric_seen].values;
          if ($signed(vit_metric_inc) == e[1]) passed++;
          else
            mismatch($sformatf("growth %0d (set %0d): expected %0d, seen %0d", metric_seen, e[0], e[1],
                               $signed(vit_metric_inc)));
        end
        metric_seen++;
      end

      if (vit_sym_valid) begin
        if (segment < 0 || segment >= segments || sym_in_segment >= segment_symbols[segment])
          mismatch($sformatf("symbol %0d beyond the model's stretch %0d", sym_seen, segment));
        else if (vit_sym == sym_rows[sym_seen].values[1]) passed++;
        else
          mismatch($sformatf("decoded symbol %0d (set %0d, stretch %0d, place %0d): expected %0d, seen %0d",
                             sym_seen, sym_rows[sym_seen].values[0], segment, sym_in_segment,
                             sym_rows[sym_seen].values[1], vit_sym));
        sym_seen++;
        sym_in_segment++;
      end
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  task automatic idle(int clocks);
    repeat (clocks) @(posedge clk);
  endtask

  function automatic void count_segment(int columns);
    segment_symbols[segments] = columns >= TB_DEPTH + 32 ? BLOCK * ((columns - TB_DEPTH - 32) / BLOCK + 1) : 0;
    segments++;
  endfunction

  task automatic count_segments();
    string line;
    int fd, set, tag, hyp, select;
    int current_set = -1, current_select = 0, columns = 0;

    fd = open_case("vit_in.txt");
    while ($fgets(line, fd)) begin
      if (line.len() < 2 || line[0] == "#") continue;
      void'($sscanf(line, "%d %d %d %d", set, tag, hyp, select));
      if (current_set >= 0 && (set != current_set || select != current_select)) begin
        count_segment(columns);
        columns = 0;
      end
      current_set = set;
      current_select = select;
      if (hyp == select) columns++;
    end
    count_segment(columns);
    $fclose(fd);
  endtask

  task automatic drive_inputs();
    string line;
    int fd, set, tag, hyp, select, value, offset;
    int current_set = -1, current_select = 0;

    fd = open_case("vit_in.txt");
    while ($fgets(line, fd)) begin
      if (line.len() < 2 || line[0] == "#") continue;
      void'($sscanf(line, "%d %d %d %d", set, tag, hyp, select));
      offset = 0;
      for (int k = 0; k < 4; k++) begin
        while (line[offset] == " ") offset++;
        while (line[offset] != " ") offset++;
      end
      for (int b = 0; b < 64; b++) begin
        void'($sscanf(line.substr(offset, line.len() - 1), "%d", value));
        ssp_bm[18*b+:18] <= value[17:0];
        while (line[offset] == " ") offset++;
        while (offset < line.len() && line[offset] != " ") offset++;
      end

      if (set != current_set) begin
        idle(SYMBOL_CLOCKS);
        reg_index_pair <= set[1:0];
        sync_hyp_sel <= select[0];
        if (current_set >= 0) begin
          reg_commit_acq <= 1'b1;
          @(posedge clk);
          reg_commit_acq <= 1'b0;
        end
        idle(SYMBOL_CLOCKS);
      end else if (select != current_select) begin
        sync_hyp_sel <= select[0];
        idle(4);
      end
      current_set = set;
      current_select = select;

      ssp_bm_valid <= 1'b1;
      ssp_bm_hyp <= hyp[0];
      ssp_bm_sym_id <= tag[7:0];
      @(posedge clk);
      ssp_bm_valid <= 1'b0;
      idle(hyp == select ? 2 : SYMBOL_CLOCKS - 3);
    end
    $fclose(fd);
  endtask

  initial begin
    rst_n = 1'b0;
    void'($value$plusargs("cases=%s", cases));
    load_rows("vit_phase.txt", phase_rows);
    load_rows("vit_tent.txt", tent_rows);
    load_rows("vit_res.txt", res_rows);
    load_rows("vit_metric.txt", metric_rows);
    load_rows("vit_sym.txt", sym_rows);
    count_segments();
    idle(5);
    rst_n <= 1'b1;
    drive_inputs();
    idle(400);
    close_segment();

    if (phase_seen != phase_rows.size()) mismatch($sformatf("%0d phase sets, %0d expected", phase_seen, phase_rows.size()));
    if (tent_seen != tent_rows.size()) mismatch($sformatf("%0d decisions, %0d expected", tent_seen, tent_rows.size()));
    if (res_seen != res_rows.size()) mismatch($sformatf("%0d reports, %0d expected", res_seen, res_rows.size()));
    if (metric_seen != metric_rows.size()) mismatch($sformatf("%0d growths, %0d expected", metric_seen, metric_rows.size()));
    if (sym_seen != sym_rows.size()) mismatch($sformatf("%0d decoded symbols accounted, %0d expected", sym_seen, sym_rows.size()));
    $display("%0d decoded symbols dropped at restarts, as the unit document allows", dropped);
    $display("cycles: %0d", watchdog_cycles);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("tb_x_vit: %0d mismatches", failed);
    $finish;
  end

endmodule
