// ============================================================================
// pcpm_vit_chk.sv : trellis invariants and pipeline hazards
// ============================================================================

`timescale 1ns / 1ps

// ============================================================================
// Path metrics and survivor phases
// ============================================================================
module pcpm_vit_acs_chk #(
    parameter int PM_W     = 22,
    parameter int RANGE    = 262143,
    parameter int SPREAD   = 786429,
    parameter int EVEN_MAX = 5
) (
    input logic               clk,
    input logic               rst_n,
    input logic [16*PM_W-1:0] pm_a,
    input logic [16*PM_W-1:0] pm_b,
    input logic [       63:0] surv_phase_a,
    input logic [       63:0] surv_phase_b,
    input logic [        3:0] acs_k0,
    input logic [        3:0] acs_k1,
    input logic               col_valid,
    input logic               col_hyp,
    input logic [        7:0] col_sym_id,
    input logic [       31:0] col_dec,
    input logic [        1:0] col_kmod,
    input logic [       63:0] col_phase,
    input logic               acs_restart,
    input logic               bm_valid,
    input logic               bm_hyp,
    input logic               acs_done,
    input logic               acs_hyp
);

  int unsigned       error_count;
  int                max_spread;
  logic        [1:0] in_flight;
  int                even_a;
  int                even_b;

  // spread taken against state 0, valid while the true spread is below 2^(PM_W-1)
  function automatic int spread_of(input logic [16*PM_W-1:0] pm);
    int top;
    int bottom;
    top    = 0;
    bottom = 0;
    for (int s = 1; s < 16; s++) begin
      logic [PM_W-1:0] diff;
      int value;
      diff  = pm[PM_W*s+:PM_W] - pm[0+:PM_W];
      value = int'($signed(diff));
      if (value > top) top = value;
      if (value < bottom) bottom = value;
    end
    return top - bottom;
  endfunction

  function automatic bit labels_ok(input logic [63:0] phase);
    for (int s = 0; s < 16; s++) begin
      if (phase[4*s+:2] != s[3:2]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // survivor phase of every state is its chosen predecessor's plus k U
  function automatic bit branch_ok(input logic [63:0] old_phase, input logic [63:0] new_phase,
                                   input logic [31:0] dec, input logic [3:0] k);
    for (int d = 0; d < 16; d++) begin
      logic [1:0] prev;
      logic [1:0] label;
      logic [3:0] pred;
      logic [3:0] expect_phase;
      prev         = dec[2*d+:2];
      label        = d[3:2] - k[1:0] * prev;
      pred         = {label, prev};
      expect_phase = old_phase[4*pred+:4] + k * prev;
      if (new_phase[4*d+:4] != expect_phase) return 1'b0;
    end
    return 1'b1;
  endfunction

  wire [3:0] col_k = (col_sym_id[0] ^ ~col_hyp) ? acs_k1 : acs_k0;

  // Even label steps in a row up to the metrics on show, from the count
  // before this clock's column and the column itself
  wire       col_even = !col_kmod[0];
  wire       col_a = col_valid && !col_hyp;
  wire       col_b = col_valid && col_hyp;
  int        run_a;
  int        run_b;

  always_comb begin
    run_a = col_a ? (col_even ? even_a + 1 : 0) : even_a;
    run_b = col_b ? (col_even ? even_b + 1 : 0) : even_b;
  end

  a_spread_a :
  assert property (@(posedge clk) disable iff (!rst_n) spread_of(pm_a) <= (run_a + 2) * RANGE)
  else begin
    error_count++;
    $error("vit: metric spread %0d of hypothesis A above %0d after %0d even steps", spread_of(pm_a),
           (run_a + 2) * RANGE, run_a);
  end

  a_spread_b :
  assert property (@(posedge clk) disable iff (!rst_n) spread_of(pm_b) <= (run_b + 2) * RANGE)
  else begin
    error_count++;
    $error("vit: metric spread %0d of hypothesis B above %0d after %0d even steps", spread_of(pm_b),
           (run_b + 2) * RANGE, run_b);
  end

  // The modulo compare is exact up to five even steps in a row
  a_even_run :
  assert property (@(posedge clk) disable iff (!rst_n) run_a <= EVEN_MAX && run_b <= EVEN_MAX)
  else begin
    error_count++;
    $error("vit: %0d and %0d even label steps in a row, %0d allowed", run_a, run_b, EVEN_MAX);
  end

  // A lost symbol repeated an even step
  c_vit_even_repeat :
  cover property (@(posedge clk) disable iff (!rst_n) run_a >= 2 || run_b >= 2);

  a_labels :
  assert property (@(posedge clk) disable iff (!rst_n) labels_ok(
      surv_phase_a
  ) && labels_ok(
      surv_phase_b
  ))
  else begin
    error_count++;
    $error("vit: survivor phase low bits differ from the label");
  end

  a_branch_phase :
  assert property (@(posedge clk) disable iff (!rst_n) col_valid |-> branch_ok(
      col_phase, col_hyp ? surv_phase_b : surv_phase_a, col_dec, col_k
  ))
  else begin
    error_count++;
    $error("vit: survivor phase does not follow the chosen branch");
  end

  a_acs_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      bm_valid |-> ##4 (acs_done && acs_hyp == $past(
      bm_hyp, 4
  )))
  else begin
    error_count++;
    $error("vit: ACS result not four clocks after its branch metrics");
  end

  // one symbol of a hypothesis in the ACS at a time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight  <= 2'b00;
      max_spread <= 0;
      even_a     <= 0;
      even_b     <= 0;
    end else begin
      if (acs_restart) begin
        even_a <= 0;
        even_b <= 0;
      end else begin
        even_a <= run_a;
        even_b <= run_b;
      end
      for (int h = 0; h < 2; h++) begin
        if (bm_valid && bm_hyp == h) begin
          in_flight[h] <= 1'b1;
        end else if (acs_done && acs_hyp == h) begin
          in_flight[h] <= 1'b0;
        end
      end
      if (spread_of(pm_a) > max_spread) max_spread <= spread_of(pm_a);
      if (spread_of(pm_b) > max_spread) max_spread <= spread_of(pm_b);
    end
  end

  a_one_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) bm_valid |-> !in_flight[bm_hyp])
  else begin
    error_count++;
    $error("vit: branch metrics of hypothesis %0d before its previous ACS ended", bm_hyp);
  end

  // The metric of state 0 crosses the modulo boundary
  c_vit_metric_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
      (pm_a[PM_W-1-:2] == 2'b00 && $past(pm_a[PM_W-1-:2]) == 2'b11) ||
      (pm_a[PM_W-1-:2] == 2'b11 && $past(pm_a[PM_W-1-:2]) == 2'b00));

endmodule

// ============================================================================
// Traceback and reorder buffer
// ============================================================================
module pcpm_vit_tb_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       tb_restart,
    input logic       eng_start,
    input logic       eng_busy,
    input logic       trig_wait,
    input logic       col_take,
    input logic       rd_q,
    input logic       proc_out,
    input logic       fill_bank,
    input logic [1:0] bank_full,
    input logic       wr_pend
);

  int unsigned error_count;

  a_engine_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      (col_take && !tb_restart && trig_wait) |-> !eng_busy)
  else begin
    error_count++;
    $error("vit: traceback block still waiting when the next column came");
  end

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) eng_start |-> !eng_busy)
  else begin
    error_count++;
    $error("vit: traceback started while busy");
  end

  a_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rd_q && proc_out && !tb_restart) |-> !bank_full[fill_bank])
  else begin
    error_count++;
    $error("vit: reorder bank %0d written before it was emptied", fill_bank);
  end

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) col_take |-> !wr_pend)
  else begin
    error_count++;
    $error("vit: decision column arrived before the previous one was written");
  end

endmodule

// ============================================================================
// Survivor memory schedule, twin of the formal proof
// ============================================================================
module pcpm_vit_tb_sched_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        tb_restart,
    input logic        tb_hyp,
    input logic [ 6:0] reg_tb_depth,
    input logic        col_valid,
    input logic        col_hyp,
    input logic [31:0] col_dec,
    input logic        best_valid,
    input logic        best_hyp,
    input logic        ram_we,
    input logic        ram_rd,
    input logic [ 7:0] ram_addr,
    input logic [31:0] ram_wdata
);

  localparam int GAP = 12;
  localparam int BEST_DELAY = 5;
  localparam int TB_MIN = 32;
  localparam int TB_MAX = 96;
  localparam int BLOCK = 32;

  // spec model: columns numbered modulo 512, blocks and reads
  logic [6:0] tb_len;
  logic       run_hyp;
  logic [8:0] col_next;
  logic [7:0] to_end;
  logic       blk_open;
  logic [8:0] blk_end;
  logic [7:0] reads;
  logic [8:0] wr_num;
  logic [8:0] column_at [256];
  logic [3:0] since_a;
  logic [3:0] since_b;
  logic       first;
  logic [BEST_DELAY-1:0] col_line;
  logic [BEST_DELAY-1:0] hyp_line;
  logic [BEST_DELAY-1:0] restart_line;

  wire  [6:0] depth_in = (reg_tb_depth < 7'(TB_MIN)) ? 7'(TB_MIN) :
                         (reg_tb_depth > 7'(TB_MAX)) ? 7'(TB_MAX) : reg_tb_depth;
  wire        take = col_valid && (col_hyp == run_hyp) && !tb_restart;
  wire        read = ram_rd && !tb_restart;
  wire        blk_due = take && (to_end == 8'd0);
  wire  [7:0] tb_reads = 8'({1'b0, tb_len} + 8'd31);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_len   <= 7'd64;
      run_hyp  <= 1'b0;
      col_next <= 9'd0;
      to_end   <= 8'd95;
      blk_open <= 1'b0;
      blk_end  <= 9'd0;
      reads    <= 8'd0;
      wr_num   <= 9'd0;
      since_a  <= 4'd15;
      since_b  <= 4'd15;
      first    <= 1'b1;
      col_line <= '0;
      hyp_line <= '0;
      restart_line <= '0;
    end else begin
      first <= 1'b0;
      col_line <= {col_line[BEST_DELAY-2:0], col_valid};
      hyp_line <= {hyp_line[BEST_DELAY-2:0], col_hyp};
      restart_line <= {restart_line[BEST_DELAY-2:0], tb_restart};
      if (col_valid && !col_hyp) since_a <= 4'd1;
      else if (since_a != 4'd15) since_a <= since_a + 4'd1;
      if (col_valid && col_hyp) since_b <= 4'd1;
      else if (since_b != 4'd15) since_b <= since_b + 4'd1;
      if (ram_we) wr_num <= wr_num + 9'd1;
      if (take) col_next <= col_next + 9'd1;
      if (tb_restart) begin
        tb_len   <= depth_in;
        run_hyp  <= tb_hyp;
        to_end   <= 8'({1'b0, depth_in} + 8'd31);
        blk_open <= 1'b0;
      end else begin
        if (take) to_end <= (to_end == 8'd0) ? 8'(BLOCK - 1) : to_end - 8'd1;
        if (blk_due) begin
          blk_open <= 1'b1;
          blk_end  <= col_next;
          reads    <= 8'd0;
        end else if (read) begin
          reads <= reads + 8'd1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ram_we) column_at[ram_addr] <= wr_num;
  end

  // Premises of the proof, as pcpm_vit drives the traceback
  a_premise_restart_first :
  assert property (@(posedge clk) disable iff (!rst_n) first |-> tb_restart)
  else $error("vit: no traceback restart in the first clock after reset");

  a_premise_column_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      col_valid |-> (col_hyp ? since_b : since_a) >= 4'(GAP))
  else $error("vit: column of hypothesis %0d under %0d clocks after the previous one", col_hyp, GAP);

  // a restart may cancel the best state of a column in its five clocks
  a_premise_best_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      best_valid |-> col_line[BEST_DELAY-1] && best_hyp == hyp_line[BEST_DELAY-1])
  else $error("vit: best state of hypothesis %0d without its column five clocks before", best_hyp);

  a_premise_best_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
      col_line[BEST_DELAY-1] && restart_line == '0 |-> best_valid)
  else $error("vit: no best state five clocks after a column of hypothesis %0d",
              hyp_line[BEST_DELAY-1]);

  a_tb_write_next :
  assert property (@(posedge clk) disable iff (!rst_n) !first ##1 1'b1 |-> ram_we == $past(take))
  else $error("vit: decision column not written in the clock after it was taken");

  a_tb_write_data :
  assert property (@(posedge clk) disable iff (!rst_n) ram_we |-> ram_wdata == $past(col_dec))
  else $error("vit: survivor memory written with other data than its column");

  a_tb_read_open :
  assert property (@(posedge clk) disable iff (!rst_n) read |-> blk_open && reads < tb_reads)
  else $error("vit: traceback read outside a block or beyond TB + 31 reads");

  a_tb_read_column :
  assert property (@(posedge clk) disable iff (!rst_n)
      read |-> column_at[ram_addr] == blk_end - 9'(reads))
  else $error("vit: traceback read of address %0d finds column %0d, not %0d", ram_addr,
              column_at[ram_addr], blk_end - 9'(reads));

  a_tb_block_done :
  assert property (@(posedge clk) disable iff (!rst_n) blk_due && blk_open |-> reads == tb_reads)
  else $error("vit: traceback block unfinished when the next one was due");

endmodule

// ============================================================================
// Tentative decision
// ============================================================================
module pcpm_vit_tent_chk (
    input logic clk,
    input logic rst_n,
    input logic tent_restart,
    input logic col_take,
    input logic trace_busy
);

  int unsigned error_count;

  a_trace_done :
  assert property (@(posedge clk) disable iff (!rst_n) (col_take && !tent_restart) |-> !trace_busy)
  else begin
    error_count++;
    $error("vit: tentative trace still running when a new column came");
  end

endmodule

// ============================================================================
// Cover points
// ============================================================================
module pcpm_vit_cov (
    input logic clk,
    input logic rst_n,
    input logic reg_commit_trellis,
    input logic vit_hyp_change
);

  c_vit_depth_commit :
  cover property (@(posedge clk) disable iff (!rst_n) reg_commit_trellis);

  c_vit_hyp_switch :
  cover property (@(posedge clk) disable iff (!rst_n) vit_hyp_change);

endmodule

module pcpm_vit_tb_cov (
    input logic       clk,
    input logic       rst_n,
    input logic       tb_restart,
    input logic [6:0] tb_depth_in,
    input logic       tb_col_take,
    input logic       vit_sym_valid
);

  logic taken;
  logic emitted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken   <= 1'b0;
      emitted <= 1'b0;
    end else if (tb_restart) begin
      taken   <= 1'b0;
      emitted <= 1'b0;
    end else begin
      if (tb_col_take) taken <= 1'b1;
      if (vit_sym_valid) emitted <= 1'b1;
    end
  end

  // Depth classes: the minimum, inside the range, the maximum
  c_vit_depth_min :
  cover property (@(posedge clk) disable iff (!rst_n) tb_restart && tb_depth_in == 7'd32);

  c_vit_depth_mid :
  cover property (@(posedge clk) disable iff (!rst_n)
      tb_restart && tb_depth_in > 7'd32 && tb_depth_in < 7'd96);

  c_vit_depth_max :
  cover property (@(posedge clk) disable iff (!rst_n) tb_restart && tb_depth_in == 7'd96);

  // A restart after columns were taken and before any symbol came out
  c_vit_restart_quiet :
  cover property (@(posedge clk) disable iff (!rst_n) tb_restart && taken && !emitted);

endmodule

module pcpm_vit_tent_cov (
    input logic       clk,
    input logic       rst_n,
    input logic       vit_tent_valid,
    input logic [2:0] reg_tent_depth
);

  c_vit_tent_d1 :
  cover property (@(posedge clk) disable iff (!rst_n) vit_tent_valid && reg_tent_depth == 3'd1);

  c_vit_tent_d4 :
  cover property (@(posedge clk) disable iff (!rst_n) vit_tent_valid && reg_tent_depth == 3'd4);

endmodule

bind pcpm_vit pcpm_vit_cov u_vit_cov (.*);
bind pcpm_vit_tb pcpm_vit_tb_cov u_tb_cov (.*);
bind pcpm_vit_tent pcpm_vit_tent_cov u_tent_cov (.*);

bind pcpm_vit_acs pcpm_vit_acs_chk u_acs_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .pm_a        (acs_pm_a),
    .pm_b        (acs_pm_b),
    .surv_phase_a(surv_phase_a),
    .surv_phase_b(surv_phase_b),
    .acs_k0      (acs_k0),
    .acs_k1      (acs_k1),
    .col_valid   (col_valid),
    .col_hyp     (col_hyp),
    .col_sym_id  (col_sym_id),
    .col_dec     (col_dec),
    .col_kmod    (col_kmod),
    .col_phase   (col_phase),
    .acs_restart (acs_restart),
    .bm_valid    (bm_valid),
    .bm_hyp      (bm_hyp),
    .acs_done    (acs_done),
    .acs_hyp     (acs_hyp)
);

bind pcpm_vit_tb pcpm_vit_tb_chk u_tb_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .tb_restart(tb_restart),
    .eng_start (tb_eng_start),
    .eng_busy  (tb_eng_busy),
    .trig_wait (tb_trig_wait),
    .col_take  (tb_col_take),
    .rd_q      (tb_rd_q),
    .proc_out  (tb_proc_out),
    .fill_bank (tb_fill_bank),
    .bank_full (tb_bank_full),
    .wr_pend   (tb_wr_pend)
);

bind pcpm_vit_tb pcpm_vit_tb_sched_chk u_tb_sched_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .tb_restart  (tb_restart),
    .tb_hyp      (tb_hyp),
    .reg_tb_depth(reg_tb_depth),
    .col_valid   (col_valid),
    .col_hyp     (col_hyp),
    .col_dec     (col_dec),
    .best_valid  (best_valid),
    .best_hyp    (best_hyp),
    .ram_we      (tb_ram_we),
    .ram_rd      (tb_ram_rd),
    .ram_addr    (tb_ram_we ? tb_wr_addr : tb_rd_addr),
    .ram_wdata   (tb_wr_data)
);

bind pcpm_vit_tent pcpm_vit_tent_chk u_tent_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .tent_restart(tent_restart),
    .col_take    (tent_col_take),
    .trace_busy  (tent_trace_busy)
);
