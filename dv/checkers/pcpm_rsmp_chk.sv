// ============================================================================
// pcpm_rsmp_chk.sv : resampler rate, spacing and control assertions
// ============================================================================

module pcpm_rsmp_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        reg_commit_acq,
    input logic        in_valid,
    input logic        rsmp_valid,
    input logic [ 1:0] rsmp_sym_phase,
    input logic        rsmp_sym_start,
    input logic [31:0] rsmp_step
);

  // Input spacing the resampler relies on
  a_in_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |=> !in_valid [* 3])
  else $error("input samples closer than 4 clocks");

  // Output spacing
  a_out_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) rsmp_valid |=> !rsmp_valid)
  else $error("output strobes without an idle clock");

  a_start :
  assert property (
    @(posedge clk) disable iff (!rst_n)
      rsmp_sym_start == (rsmp_valid && rsmp_sym_phase == 2'd0))
  else $error("symbol start does not match phase 0");

  // Effective step stays clamped
  a_step_range :
  assert property (@(posedge clk) disable iff (!rst_n) rsmp_step >= 32'h2000_0000)
  else $error("Farrow step below one half");

  a_flush :
  assert property (@(posedge clk) disable iff (!rst_n) reg_commit_acq |=> !rsmp_valid)
  else $error("output after a flush");

endmodule

module pcpm_rsmp_farrow_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        far_flush,
    input logic        far_in_valid,
    input logic        far_emit,
    input logic        far_out_valid,
    input logic [32:0] far_pos,
    input logic [ 1:0] far_ctl,
    input logic        far_in_blank,
    input logic        far_out_blank
);

  localparam logic [32:0] POS_ONE = 33'h0_4000_0000;
  localparam logic [32:0] POS_LIMIT = 33'h1_4000_0000;

  int unsigned emits_since_input;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) emits_since_input <= 0;
    else if (far_flush || far_in_valid) emits_since_input <= 0;
    else if (far_emit) emits_since_input <= emits_since_input + 1;
  end

  // At most two outputs per input sample
  a_two_per_input :
  assert property (@(posedge clk) disable iff (!rst_n) emits_since_input <= 2)
  else $error("more than two outputs for one input");

  // Inputs arrive only when the control is idle
  a_input_idle :
  assert property (
    @(posedge clk) disable iff (!rst_n || far_flush)
      far_in_valid |-> far_ctl == 2'd0)
  else $error("Farrow input before the control finished");

  // Interpolation position never wraps
  a_pos_floor :
  assert property (
    @(posedge clk) disable iff (!rst_n || far_flush)
      far_in_valid |-> far_pos >= POS_ONE)
  else $error("Farrow position below one at an input");

  a_pos_ceiling :
  assert property (@(posedge clk) disable iff (!rst_n) far_pos < POS_LIMIT)
  else $error("Farrow position past five");

  a_out_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) far_out_valid |=> !far_out_valid)
  else $error("Farrow outputs without an idle clock");

  // Blank flag of each output against the window it was emitted from
  logic [3:0] window_blank;
  logic       due_blank[$];

  always_ff @(posedge clk or negedge rst_n) begin
    logic want;
    if (!rst_n) begin
      window_blank <= '0;
      due_blank.delete();
    end else begin
      if (far_out_valid) begin
        if (due_blank.size() == 0) begin
          a_far_blank_order : assert (0) else $error("Farrow output with no window recorded");
        end else begin
          want = due_blank.pop_front();
          a_far_blank_align :
          assert (far_out_blank == want)
          else $error("Farrow blank flag %0b, its window gives %0b", far_out_blank, want);
        end
      end
      if (far_flush) begin
        window_blank <= '0;
        due_blank.delete();
      end else if (far_in_valid) begin
        window_blank <= {window_blank[2:0], far_in_blank};
      end else if (far_emit) begin
        due_blank.push_back(|window_blank);
      end
    end
  end

  a_far_blank_valid :
  assert property (@(posedge clk) disable iff (!rst_n) far_out_blank |-> far_out_valid)
  else $error("Farrow blank flag without its output");

  c_rsmp_two_out :
  cover property (@(posedge clk) disable iff (!rst_n || far_flush)
      far_emit && !far_in_valid && emits_since_input == 1);

endmodule

module pcpm_rsmp_cov (
    input logic       clk,
    input logic       rst_n,
    input logic       in_valid,
    input logic [6:0] rsmp_ratio,
    input logic [1:0] rsmp_hb_mode,
    input logic       sync_slip,
    input logic       reg_commit_acq,
    input logic       rsmp_valid
);

  logic seen_output;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) seen_output <= 1'b0;
    else if (reg_commit_acq) seen_output <= 1'b0;
    else if (rsmp_valid) seen_output <= 1'b1;
  end

  // Test plan cover points
  c_rsmp_cic_1 :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && rsmp_ratio == 7'd1);

  c_rsmp_cic_2 :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && rsmp_ratio == 7'd2);

  c_rsmp_cic_37 :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && rsmp_ratio == 7'd37);

  c_rsmp_cic_64 :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && rsmp_ratio == 7'd64);

  // Half-band modes: bypass, decimate by 2, filter at the input rate
  c_rsmp_hb_bypass :
  cover property (@(posedge clk) disable iff (!rst_n) rsmp_valid && rsmp_hb_mode == 2'd0);

  c_rsmp_hb_decim :
  cover property (@(posedge clk) disable iff (!rst_n) rsmp_valid && rsmp_hb_mode == 2'd1);

  c_rsmp_hb_filter :
  cover property (@(posedge clk) disable iff (!rst_n) rsmp_valid && rsmp_hb_mode == 2'd2);

  c_rsmp_slip :
  cover property (@(posedge clk) disable iff (!rst_n) sync_slip);

  c_rsmp_flush :
  cover property (@(posedge clk) disable iff (!rst_n) reg_commit_acq && seen_output);

endmodule

module pcpm_rsmp_blank_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        rsmp_flush,
    input logic [ 6:0] rsmp_ratio,
    input logic [ 1:0] rsmp_hb_mode,
    input logic        in_valid,
    input logic        in_blank,
    input logic        rsmp_dump,
    input logic        cic_valid_i,
    input logic [15:0] cic_i,
    input logic [15:0] cic_q,
    input logic        cic_blank,
    input logic        hb_valid,
    input logic [15:0] hb_i,
    input logic [15:0] hb_q,
    input logic        hb_blank,
    input logic        rsmp_valid,
    input logic        rsmp_blank
);

  typedef struct packed {
    logic any;
    logic all;
  } mark_t;

  // Own spans, from the input flags
  int    gap;
  int    run;
  mark_t cic_due [$];
  mark_t hb_due  [$];
  mark_t line    [15];
  logic  hb_phase;

  wire   hb_in = cic_valid_i;
  wire   hb_sums = (rsmp_hb_mode == 2'd1) || (rsmp_hb_mode == 2'd2);

  always_ff @(posedge clk or negedge rst_n) begin
    mark_t m;
    mark_t h;
    mark_t cic_now;
    if (!rst_n) begin
      gap = 255;
      run = 0;
      cic_due.delete();
      hb_due.delete();
      foreach (line[k]) line[k] = '0;
      hb_phase <= 1'b0;
    end else begin
      // outputs of this clock first, a flush drops only what follows
      cic_now = '0;
      if (cic_valid_i) begin
        if (cic_due.size() == 0) begin
          a_cic_blank_order : assert (0) else $error("CIC output with no input span recorded");
        end else begin
          m = cic_due.pop_front();
          cic_now = m;
          a_cic_blank_align :
          assert (cic_blank == m.any)
          else $error("CIC blank flag %0b, its span gives %0b", cic_blank, m.any);
          a_cic_blank_zero :
          assert (!m.all || (cic_i == 16'd0 && cic_q == 16'd0))
          else $error("CIC output %0d,%0d from a wholly blanked span", $signed(cic_i), $signed(cic_q));
        end
      end
      if (hb_valid) begin
        if (hb_due.size() == 0) begin
          a_hb_blank_order : assert (0) else $error("half-band output with no span recorded");
        end else begin
          h = hb_due.pop_front();
          a_hb_blank_align :
          assert (hb_blank == h.any)
          else $error("half-band blank flag %0b, its span gives %0b", hb_blank, h.any);
          a_hb_blank_zero :
          assert (!h.all || (hb_i == 16'd0 && hb_q == 16'd0))
          else $error("half-band output %0d,%0d from a wholly blanked span", $signed(hb_i),
                      $signed(hb_q));
        end
      end
      if (rsmp_flush) begin
        gap = 255;
        run = 0;
        cic_due.delete();
        hb_due.delete();
        foreach (line[k]) line[k] = '0;
        hb_phase <= 1'b0;
      end else begin
        if (in_valid) begin
          gap = in_blank ? 0 : ((gap < 255) ? gap + 1 : 255);
          run = in_blank ? run + 1 : 0;
          if (rsmp_dump) begin
            m.any = (gap <= 4 * rsmp_ratio - 4);
            m.all = (run >= 4 * rsmp_ratio - 3);
            cic_due.push_back(m);
          end
        end
        if (hb_in) begin
          for (int k = 14; k > 0; k--) line[k] = line[k-1];
          line[0] = cic_now;
          hb_phase <= ~hb_phase;
          if (!hb_sums) begin
            hb_due.push_back(line[0]);
          end else if (rsmp_hb_mode == 2'd2 || hb_phase) begin
            h = '0;
            h.all = 1'b1;
            foreach (line[k]) begin
              h.any |= line[k].any;
              h.all &= line[k].all;
            end
            hb_due.push_back(h);
          end
        end
      end
    end
  end

  a_rsmp_blank_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rsmp_blank |-> rsmp_valid)
  else $error("rsmp_blank without rsmp_valid");

  a_hb_blank_valid :
  assert property (@(posedge clk) disable iff (!rst_n) hb_blank |-> hb_valid)
  else $error("half-band blank flag without its output");

  a_cic_blank_valid :
  assert property (@(posedge clk) disable iff (!rst_n) cic_blank |-> cic_valid_i)
  else $error("CIC blank flag without its output");

  c_rsmp_blank_out :
  cover property (@(posedge clk) disable iff (!rst_n) rsmp_valid && rsmp_blank);

endmodule

bind pcpm_rsmp pcpm_rsmp_chk u_rsmp_chk (.*);
bind pcpm_rsmp pcpm_rsmp_cov u_rsmp_cov (.*);
bind pcpm_rsmp_farrow pcpm_rsmp_farrow_chk u_farrow_chk (.*);
bind pcpm_rsmp pcpm_rsmp_blank_chk u_rsmp_blank_chk (.*);
