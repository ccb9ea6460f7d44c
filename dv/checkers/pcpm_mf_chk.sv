// ============================================================================
// pcpm_mf_chk.sv : bound assertions for the matched filter
// ============================================================================

module pcpm_mf_chk #(
    parameter int FIFO_DEPTH = 16,
    parameter int NUM_SLOTS  = 16
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 reg_commit_acq,
    input logic                 nco_valid,
    input logic [          4:0] mf_fifo_count,
    input logic                 mf_fifo_full,
    input logic                 mf_fifo_pop,
    input logic                 mf_fifo_empty,
    input logic                 mf_ev_overrun,
    input logic                 mf_dec_valid,
    input logic                 mf_tent_take,
    input logic                 mf_wait_valid,
    input logic                 mf_wait_start,
    input logic                 mf_valid,
    input logic                 mf_last,
    input logic [          1:0] mf_prev_sym,
    input logic                 mf_hyp,
    input logic [          7:0] mf_sym_id,
    input logic                 sync_hyp_sel,
    input logic                 mf_buf_write,
    input logic                 mf_out_busy,
    input logic                 vit_tent_valid,
    input logic [          7:0] vit_tent_sym_id,
    input logic [NUM_SLOTS-1:0] mf_slot_valid,
    input logic [          7:0] mf_tent_slot_id,
    input logic [          3:0] mf_tent_slot
);

  // --------------------------------------------------------------------------
  // Elastic buffer
  // --------------------------------------------------------------------------
  a_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n) mf_fifo_count <= 5'(FIFO_DEPTH))
  else $error("pcpm_mf: input buffer holds %0d samples", mf_fifo_count);

  a_fifo_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) mf_fifo_pop |-> !mf_fifo_empty)
  else $error("pcpm_mf: pop from an empty input buffer");

  a_overrun_flagged :
  assert property (@(posedge clk) disable iff (!rst_n)
      (nco_valid && mf_fifo_full && !reg_commit_acq) |=> mf_ev_overrun)
  else $error("pcpm_mf: sample lost without an overrun event");

  a_overrun_only_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) mf_ev_overrun |-> $past(
      nco_valid && mf_fifo_full && !reg_commit_acq
  ))
  else $error("pcpm_mf: overrun event without a sample lost at the input buffer");

  // --------------------------------------------------------------------------
  // Output framing
  // --------------------------------------------------------------------------
  logic [2:0] beat;
  logic [7:0] burst_id;
  logic       burst_first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat        <= 3'd0;
      burst_id    <= 8'd0;
      burst_first <= 1'b0;
    end else if (mf_valid) begin
      beat <= beat + 3'd1;
      if (beat == 3'd0) begin
        burst_id    <= mf_sym_id;
        burst_first <= mf_hyp;
      end
    end
  end

  a_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mf_valid && beat != 3'd0) |->
      (mf_hyp == (burst_first ^ beat[2])) && (mf_prev_sym == beat[1:0]) && (mf_last == (beat == 3'd7)))
  else $error("pcpm_mf: beat %0d out of order", beat);

  a_beat_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mf_valid && beat == 3'd0) |-> (mf_prev_sym == 2'd0) && !mf_last)
  else $error("pcpm_mf: first beat out of order");

  a_selected_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mf_valid && beat == 3'd0) |-> (mf_hyp == $past(
      sync_hyp_sel, 2
  )))
  else $error("pcpm_mf: hypothesis %0d sent first against the selection", mf_hyp);

  a_burst_whole :
  assert property (@(posedge clk) disable iff (!rst_n) (mf_valid && !mf_last) |=> mf_valid)
  else $error("pcpm_mf: symbol burst broken");

  a_burst_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mf_valid && beat != 3'd0) |-> (mf_sym_id == burst_id))
  else $error("pcpm_mf: symbol tag changed inside a burst");

  a_buffer_held :
  assert property (@(posedge clk) disable iff (!rst_n) mf_buf_write |-> !mf_out_busy)
  else $error("pcpm_mf: output buffer written while a symbol is sent");

  // --------------------------------------------------------------------------
  // Symbol table
  // --------------------------------------------------------------------------
  a_slot_not_overwritten :
  assert property (@(posedge clk) disable iff (!rst_n)
      (vit_tent_valid && !reg_commit_acq && mf_slot_valid[mf_tent_slot])
      |-> (mf_tent_slot_id == vit_tent_sym_id))
  else
    $error(
        "pcpm_mf: decision for symbol %0d found slot overwritten by %0d",
        vit_tent_sym_id,
        mf_tent_slot_id
    );

  // --------------------------------------------------------------------------
  // Decision requests
  // --------------------------------------------------------------------------
  // No request taken in or before a commit clock may give a result after
  // it, and one taken later needs a symbol, which takes longer than this.
  a_commit_drops_requests :
  assert property (@(posedge clk) disable iff (!rst_n) reg_commit_acq |=> !mf_dec_valid [* 18])
  else $error("pcpm_mf: decided-pair result within 18 clocks after a commit");

  c_request_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) mf_tent_take && mf_wait_valid && !mf_wait_start);

endmodule

module pcpm_mf_el_chk #(
    parameter int HIST_DEPTH = 64
) (
    input logic       clk,
    input logic       rst_n,
    input logic       el_flush,
    input logic       el_start,
    input logic       el_busy,
    input logic [7:0] el_smp_index,
    input logic [7:0] el_rd_index_s0
);

  logic [7:0] age;

  assign age = el_smp_index - el_rd_index_s0;

  a_history_read_inside :
  assert property (@(posedge clk) disable iff (!rst_n || el_flush)
      el_busy |-> (age >= 8'd1) && (age <= 8'(HIST_DEPTH)))
  else
    $error(
        "pcpm_mf_el: sample %0d read with age %0d outside the %0d-sample history",
        el_rd_index_s0,
        age,
        HIST_DEPTH
    );

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) el_start |-> !el_busy)
  else $error("pcpm_mf_el: start while busy");

endmodule

module pcpm_mf_cov #(
    parameter int FIFO_DEPTH = 16
) (
    input logic       clk,
    input logic       rst_n,
    input logic       nco_valid,
    input logic [1:0] nco_sym_phase,
    input logic [4:0] mf_fifo_count
);

  logic [7:0] symbol_clocks;
  logic       symbol_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      symbol_clocks <= 8'd0;
      symbol_seen   <= 1'b0;
    end else if (nco_valid && nco_sym_phase == 2'd0) begin
      symbol_clocks <= 8'd1;
      symbol_seen   <= 1'b1;
    end else if (symbol_clocks != 8'hFF) begin
      symbol_clocks <= symbol_clocks + 8'd1;
    end
  end

  // Test plan cover points
  c_mf_symbol_15 :
  cover property (@(posedge clk) disable iff (!rst_n)
      nco_valid && nco_sym_phase == 2'd0 && symbol_seen && symbol_clocks == 8'd15);

  c_mf_samples_2 :
  cover property (@(posedge clk) disable iff (!rst_n) nco_valid ##1 !nco_valid ##1 nco_valid);

  c_mf_buffer_full :
  cover property (@(posedge clk) disable iff (!rst_n) mf_fifo_count == 5'(FIFO_DEPTH));

endmodule

// ============================================================================
// Input buffer at the specified rates, twin of the formal proof
// ============================================================================
module pcpm_mf_buf_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       reg_commit_acq,
    input logic       nco_valid,
    input logic       mf_fifo_push,
    input logic       mf_fifo_pop,
    input logic       mf_fifo_full,
    input logic [4:0] mf_fifo_count,
    input logic [4:0] mf_fifo_wr,
    input logic [4:0] mf_fifo_rd,
    input logic       mf_ev_overrun
);

  localparam int REFILL = 5;
  localparam int BURST = 4;
  localparam int ISSUE_BOUND = 14;
  localparam int FILL_BOUND = 4;

  // Rate premise: a token every REFILL clocks, at most BURST banked, and an
  // idle clock between samples. It is taken afresh at every reset and
  // commit, and the checks below stop once the input has broken it.
  logic [ 2:0] tokens;
  logic [ 2:0] refill;
  logic        valid_past;
  logic        premise;
  logic [31:0] now;
  logic [31:0] stamp                                                   [16];
  wire         refill_now = (refill == 3'(REFILL - 1));
  wire         in_rate = !nco_valid || (tokens != 3'd0 && !valid_past);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tokens     <= 3'(BURST);
      refill     <= 3'd0;
      valid_past <= 1'b0;
      premise    <= 1'b1;
      now        <= 32'd0;
    end else begin
      now        <= now + 32'd1;
      valid_past <= nco_valid;
      refill     <= refill_now ? 3'd0 : refill + 3'd1;
      if (reg_commit_acq) begin
        tokens  <= 3'(BURST);
        premise <= 1'b1;
      end else begin
        if (refill_now && !nco_valid && tokens != 3'(BURST)) tokens <= tokens + 3'd1;
        else if (!refill_now && nco_valid && tokens != 3'd0) tokens <= tokens - 3'd1;
        if (!in_rate) premise <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (mf_fifo_push) stamp[mf_fifo_wr[3:0]] <= now;
  end

  a_buf_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n)
      premise && in_rate |-> !(nco_valid && mf_fifo_full))
  else $error("pcpm_mf: input buffer full at the specified input rate");

  a_buf_no_overrun_event :
  assert property (@(posedge clk) disable iff (!rst_n) premise |-> !mf_ev_overrun)
  else $error("pcpm_mf: overrun event at the specified input rate");

  a_buf_fill :
  assert property (@(posedge clk) disable iff (!rst_n) premise |-> mf_fifo_count <= 5'(FILL_BOUND))
  else $error("pcpm_mf: input buffer holds %0d samples at the specified rate", mf_fifo_count);

  a_buf_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      premise && mf_fifo_pop |-> now - stamp[mf_fifo_rd[3:0]] <= 32'(ISSUE_BOUND))
  else
    $error(
        "pcpm_mf: sample issued %0d clocks after it was presented", now - stamp[mf_fifo_rd[3:0]]
    );

endmodule

module pcpm_mf_blank_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       reg_commit_acq,
    input logic       nco_valid,
    input logic       nco_blank,
    input logic [7:0] mf_sidx_in,
    input logic       mf_valid,
    input logic [7:0] mf_sym_id,
    input logic       mf_sym_blank,
    input logic       mf_el_start,
    input logic [7:0] mf_el_base,
    input logic       mf_dec_valid,
    input logic       mf_dec_blank,
    input logic       mf_sym_done,
    input logic [7:0] mf_fin_id,
    input logic [7:0] mf_fin_base
);

  // Flags by sample index since the last reset or commit
  logic       seen   [256];
  logic       flag   [256];
  logic [7:0] base_of[256];
  logic       base_ok[256];
  logic [7:0] due    [$];

  function automatic logic flagged(logic [7:0] index);
    return seen[index] && flag[index];
  endfunction

  function automatic logic span(logic [7:0] base, int first, int last);
    logic any = 1'b0;
    for (int k = first; k <= last; k++) any |= flagged(8'(base + k));
    return any;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    logic [7:0] base;
    if (!rst_n) begin
      foreach (seen[k]) begin
        seen[k] = 1'b0;
        base_ok[k] = 1'b0;
      end
      due.delete();
    end else begin
      if (mf_dec_valid) begin
        if (due.size() == 0) begin
          a_dec_blank_order : assert (0) else $error("pcpm_mf: result with no request recorded");
        end else begin
          base = due.pop_front();
          a_dec_blank_mark :
          assert (mf_dec_blank == span(base, -1, 4))
          else $error("pcpm_mf: decided-pair mark %0b, samples %0d-1..+4 give %0b", mf_dec_blank,
                      base, span(base, -1, 4));
        end
      end
      if (reg_commit_acq) begin
        foreach (seen[k]) begin
          seen[k] = 1'b0;
          base_ok[k] = 1'b0;
        end
        due.delete();
      end else begin
        if (mf_sym_done) begin
          base_of[mf_fin_id] = mf_fin_base;
          base_ok[mf_fin_id] = 1'b1;
        end
        if (nco_valid) begin
          seen[mf_sidx_in] = 1'b1;
          flag[mf_sidx_in] = nco_blank;
        end
        if (mf_el_start) due.push_back(mf_el_base);
      end
    end
  end

  // The sample flags of a symbol are read when its first beat leaves, from
  // the base the symbol table holds for its tag
  a_sym_blank_mark :
  assert property (@(posedge clk) disable iff (!rst_n || reg_commit_acq)
      mf_valid && mf_sym_base_ok |-> mf_sym_blank == span(mf_sym_base, 0, 3))
  else $error("pcpm_mf: symbol %0d mark %0b, its samples give %0b", mf_sym_id, mf_sym_blank,
              span(mf_sym_base, 0, 3));

  a_blank_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mf_sym_blank |-> mf_valid) and (mf_dec_blank |-> mf_dec_valid))
  else $error("pcpm_mf: blank mark outside its valid strobe");

  c_mf_dec_marked :
  cover property (@(posedge clk) disable iff (!rst_n) mf_dec_valid && mf_dec_blank);

  // base of the beats' symbol, from a checker copy of the symbol table
  logic [7:0] mf_sym_base;
  logic       mf_sym_base_ok;

  assign mf_sym_base    = base_of[mf_sym_id];
  assign mf_sym_base_ok = base_ok[mf_sym_id];

endmodule

bind pcpm_mf pcpm_mf_cov u_mf_cov (.*);
bind pcpm_mf pcpm_mf_blank_chk u_mf_blank_chk (.*);
bind pcpm_mf pcpm_mf_buf_chk u_mf_buf_chk (.*);

bind pcpm_mf pcpm_mf_chk u_mf_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .reg_commit_acq (reg_commit_acq),
    .nco_valid      (nco_valid),
    .mf_fifo_count  (mf_fifo_count),
    .mf_fifo_full   (mf_fifo_full),
    .mf_fifo_pop    (mf_fifo_pop),
    .mf_fifo_empty  (mf_fifo_empty),
    .mf_ev_overrun  (mf_ev_overrun),
    .mf_dec_valid   (mf_dec_valid),
    .mf_tent_take   (mf_tent_take),
    .mf_wait_valid  (mf_wait_valid),
    .mf_wait_start  (mf_wait_start),
    .mf_valid       (mf_valid),
    .mf_last        (mf_last),
    .mf_prev_sym    (mf_prev_sym),
    .mf_hyp         (mf_hyp),
    .mf_sym_id      (mf_sym_id),
    .sync_hyp_sel   (sync_hyp_sel),
    .mf_buf_write   (mf_buf_write),
    .mf_out_busy    (mf_out_busy),
    .vit_tent_valid (vit_tent_valid),
    .vit_tent_sym_id(vit_tent_sym_id),
    .mf_slot_valid  (mf_slot_valid),
    .mf_tent_slot_id(mf_slot_id[mf_tent_slot]),
    .mf_tent_slot   (mf_tent_slot)
);

bind pcpm_mf_el pcpm_mf_el_chk u_el_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .el_flush      (el_flush),
    .el_start      (el_start),
    .el_busy       (el_busy),
    .el_smp_index  (el_smp_index),
    .el_rd_index_s0(el_rd_index_s0)
);
