// ============================================================================
// tb_det.sv : branch metrics and trellis against a reference model
// ============================================================================

`timescale 1ns / 1ps

module tb_det;

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam real PI = 3.14159265358979323846;
  localparam integer BM_MAX = 131071;
  localparam real AMPLITUDE = 16000.0;
  localparam integer MAX_SYMS = 4096;
  localparam integer MAX_PRINT = 8;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // Cycle watchdog, well above the clocks of every case together
  localparam longint WATCHDOG_CYCLES = 64'd2_000_000;
  longint watchdog_cycles = 0;

  always @(posedge clk) begin
    watchdog_cycles <= watchdog_cycles + 1;
    if (watchdog_cycles >= WATCHDOG_CYCLES)
      $fatal(1, "tb_det: cycle watchdog at %0d cycles", watchdog_cycles);
  end

  logic [1:0] reg_index_pair = 2'd0;
  logic [6:0] reg_tb_depth = 7'd64;
  logic [2:0] reg_tent_depth = 3'd2;
  logic [15:0] reg_res_window = 16'd64;
  logic reg_commit_acq = 1'b0;
  logic reg_commit_trellis = 1'b0;
  logic sync_hyp_sel = 1'b0;

  logic mf_valid = 1'b0;
  logic mf_hyp = 1'b0;
  logic [1:0] mf_prev_sym = 2'd0;
  logic mf_last = 1'b0;
  logic [7:0] mf_sym_id = 8'd0;
  logic [71:0] mf_corr_re = '0;
  logic [71:0] mf_corr_im = '0;
  logic mf_dec_valid = 1'b0;
  logic [7:0] mf_dec_sym_id = 8'd0;
  logic [3:0] mf_dec_phase = 4'd0;
  logic [3:0] mf_dec_pair = 4'd0;
  logic [17:0] mf_dec_on_re = '0;
  logic [17:0] mf_dec_on_im = '0;
  logic [17:0] mf_dec_early_re = '0;
  logic [17:0] mf_dec_early_im = '0;
  logic [17:0] mf_dec_late_re = '0;
  logic [17:0] mf_dec_late_im = '0;

  wire ssp_bm_valid;
  wire ssp_bm_hyp;
  wire [7:0] ssp_bm_sym_id;
  wire [1151:0] ssp_bm;
  wire ssp_dec_valid;
  wire [3:0] ssp_dec_pair;
  wire [17:0] ssp_yon_re;
  wire [17:0] ssp_yon_im;
  wire [17:0] ssp_ye_re;
  wire [17:0] ssp_ye_im;
  wire [17:0] ssp_yl_re;
  wire [17:0] ssp_yl_im;
  wire ssp_srch_valid;
  wire ssp_rot_valid;
  wire [7:0] ssp_rot_sym_id;
  wire [1151:0] ssp_rot_re;
  wire [1151:0] ssp_rot_im;
  logic srch_rot_bank = 1'b0;
  logic rot_first = 1'b0;
  logic rot_second = 1'b0;
  wire [63:0] vit_surv_phase_a;
  wire [63:0] vit_surv_phase_b;
  wire vit_acs_done;
  wire vit_acs_hyp;
  wire vit_tent_valid;
  wire [7:0] vit_tent_sym_id;
  wire [3:0] vit_tent_pair;
  wire [3:0] vit_tent_phase;
  wire vit_tent_hyp;
  wire vit_res_valid;
  wire vit_res_winner;
  wire [23:0] vit_res_margin;
  wire vit_metric_valid;
  wire [19:0] vit_metric_inc;
  wire vit_sym_valid;
  wire [1:0] vit_sym;
  wire vit_sym_restart;

  pcpm_ssp u_ssp (
      .clk             (clk),
      .rst_n           (rst_n),
      .reg_index_pair  (reg_index_pair),
      .mf_valid        (mf_valid),
      .mf_hyp          (mf_hyp),
      .mf_prev_sym     (mf_prev_sym),
      .mf_last         (mf_last),
      .mf_sym_id       (mf_sym_id),
      .mf_corr_re      (mf_corr_re),
      .mf_corr_im      (mf_corr_im),
      .mf_sym_blank    (1'b0),
      .mf_dec_valid    (mf_dec_valid),
      .mf_dec_sym_id   (mf_dec_sym_id),
      .mf_dec_phase    (mf_dec_phase),
      .mf_dec_pair     (mf_dec_pair),
      .mf_dec_on_re    (mf_dec_on_re),
      .mf_dec_on_im    (mf_dec_on_im),
      .mf_dec_early_re (mf_dec_early_re),
      .mf_dec_early_im (mf_dec_early_im),
      .mf_dec_late_re  (mf_dec_late_re),
      .mf_dec_late_im  (mf_dec_late_im),
      .mf_dec_blank    (1'b0),
      .vit_surv_phase_a(vit_surv_phase_a),
      .vit_surv_phase_b(vit_surv_phase_b),
      .vit_acs_done    (vit_acs_done),
      .vit_acs_hyp     (vit_acs_hyp),
      .sync_hyp_sel    (sync_hyp_sel),
      .srch_rot_bank   (srch_rot_bank),
      .ssp_bm_valid    (ssp_bm_valid),
      .ssp_bm_hyp      (ssp_bm_hyp),
      .ssp_bm_sym_id   (ssp_bm_sym_id),
      .ssp_bm          (ssp_bm),
      .ssp_dec_valid   (ssp_dec_valid),
      .ssp_dec_pair    (ssp_dec_pair),
      .ssp_yon_re      (ssp_yon_re),
      .ssp_yon_im      (ssp_yon_im),
      .ssp_ye_re       (ssp_ye_re),
      .ssp_ye_im       (ssp_ye_im),
      .ssp_yl_re       (ssp_yl_re),
      .ssp_yl_im       (ssp_yl_im),
      .ssp_dec_blank   (),
      .ssp_srch_valid  (ssp_srch_valid),
      .ssp_rot_valid   (ssp_rot_valid),
      .ssp_rot_sym_id  (ssp_rot_sym_id),
      .ssp_rot_blank   (),
      .ssp_rot_re      (ssp_rot_re),
      .ssp_rot_im      (ssp_rot_im)
  );

  pcpm_vit u_vit (
      .clk               (clk),
      .rst_n             (rst_n),
      .reg_index_pair    (reg_index_pair),
      .reg_tb_depth      (reg_tb_depth),
      .reg_tent_depth    (reg_tent_depth),
      .reg_res_window    (reg_res_window),
      .reg_commit_acq    (reg_commit_acq),
      .reg_commit_trellis(reg_commit_trellis),
      .sync_hyp_sel      (sync_hyp_sel),
      .ssp_bm_valid      (ssp_bm_valid),
      .ssp_bm_hyp        (ssp_bm_hyp),
      .ssp_bm_sym_id     (ssp_bm_sym_id),
      .ssp_bm            (ssp_bm),
      .vit_surv_phase_a  (vit_surv_phase_a),
      .vit_surv_phase_b  (vit_surv_phase_b),
      .vit_acs_done      (vit_acs_done),
      .vit_acs_hyp       (vit_acs_hyp),
      .vit_tent_valid    (vit_tent_valid),
      .vit_tent_sym_id   (vit_tent_sym_id),
      .vit_tent_pair     (vit_tent_pair),
      .vit_tent_phase    (vit_tent_phase),
      .vit_tent_hyp      (vit_tent_hyp),
      .vit_res_valid     (vit_res_valid),
      .vit_res_winner    (vit_res_winner),
      .vit_res_margin    (vit_res_margin),
      .vit_metric_valid  (vit_metric_valid),
      .vit_metric_inc    (vit_metric_inc),
      .vit_metric_sym_id (),
      .vit_sym_valid     (vit_sym_valid),
      .vit_sym           (vit_sym),
      .vit_sym_restart   (vit_sym_restart)
  );

  // ==========================================================================
  // Random numbers (xorshift64*, same in every simulator)
  // ==========================================================================
  longint unsigned rng_state = 64'h1234_5678_9ABC_DEF1;
  bit have_spare = 1'b0;
  real spare = 0.0;

  function automatic void rng_seed(input longint unsigned seed);
    rng_state  = seed ^ 64'h9E37_79B9_7F4A_7C15;
    have_spare = 1'b0;
    if (rng_state == 0) rng_state = 64'h2545_F491_4F6C_DD1D;
  endfunction

  function automatic longint unsigned rng_next();
    rng_state ^= rng_state >> 12;
    rng_state ^= rng_state << 25;
    rng_state ^= rng_state >> 27;
    return rng_state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  function automatic int rng_below(input int limit);
    longint unsigned value = rng_next();
    return int'(value[62:32] % limit);
  endfunction

  function automatic real rng_uniform();
    longint unsigned value = rng_next() >> 11;
    return (real'(value) + 1.0) / 9007199254740992.0;
  endfunction

  function automatic real rng_gauss();
    real radius;
    real angle;
    if (have_spare) begin
      have_spare = 1'b0;
      return spare;
    end
    radius     = $sqrt(-2.0 * $ln(rng_uniform()));
    angle      = 2.0 * PI * rng_uniform();
    spare      = radius * $sin(angle);
    have_spare = 1'b1;
    return radius * $cos(angle);
  endfunction

  // ==========================================================================
  // Fixed-point helpers of the reference model
  // ==========================================================================
  function automatic longint sat_bm(input longint value);
    if (value > BM_MAX) return BM_MAX;
    if (value < -BM_MAX) return -BM_MAX;
    return value;
  endfunction

  function automatic longint round_shift(input longint value, input int shift);
    return sat_bm((value + (longint'(1) <<< (shift - 1))) >>> shift);
  endfunction

  // Z times exp(-j pi label / 8), 14 fractional bits
  function automatic void label_rotate(input longint x, input longint y, input int label,
                                       output longint re, output longint im);
    case (label)
      0: begin
        re = sat_bm(x);
        im = sat_bm(y);
      end
      1: begin
        re = round_shift(x * 15137 + y * 6270, 14);
        im = round_shift(y * 15137 - x * 6270, 14);
      end
      2: begin
        re = round_shift((x + y) * 11585, 14);
        im = round_shift((y - x) * 11585, 14);
      end
      default: begin
        re = round_shift(x * 6270 + y * 15137, 14);
        im = round_shift(y * 6270 - x * 15137, 14);
      end
    endcase
  endfunction

  // Z times exp(-j 2 pi phase / 16)
  function automatic void phase_rotate(input longint x, input longint y, input int phase,
                                       output longint re, output longint im);
    longint wr;
    longint wi;
    label_rotate(x, y, phase % 4, wr, wi);
    case (phase / 4)
      0: begin
        re = wr;
        im = wi;
      end
      1: begin
        re = wi;
        im = -wr;
      end
      2: begin
        re = -wr;
        im = -wi;
      end
      default: begin
        re = -wi;
        im = wr;
      end
    endcase
  endfunction

  function automatic int k_of(input int pair, input int bank);
    case (pair)
      1: return bank ? 6 : 5;
      2: return bank ? 10 : 9;
      default: return bank ? 5 : 4;
    endcase
  endfunction

  function automatic int ramp_of(input int pair);
    case (pair)
      1: return -33;
      2: return -57;
      default: return -27;
    endcase
  endfunction

  function automatic longint sext18(input logic [17:0] value);
    return longint'($signed(value));
  endfunction

  // ==========================================================================
  // Scoreboard
  // ==========================================================================
  int case_pass = 0;
  int case_fail = 0;
  int errors = 0;
  int checks = 0;

  task automatic fail(input string what);
    errors++;
    if (errors <= MAX_PRINT) $display("%t ERROR %s", $time, what);
  endtask

  typedef struct {
    int sym;
    longint bm[64];
  } bm_item_t;

  typedef struct {
    int sym;
    int pair;
    int phase;
    int hyp;
  } tent_item_t;

  typedef struct {
    int winner;
    longint margin;
  } res_item_t;

  bm_item_t exp_bm[2][$];
  typedef struct {
    int sym;
    longint re[2][4][4][4];
    longint im[2][4][4][4];
  } rot_item_t;

  rot_item_t exp_rot[$];
  int exp_tick[$];
  longint exp_inc[$];
  res_item_t exp_res[$];
  tent_item_t exp_tent[$];
  longint exp_y[$];
  int     exp_pair[$];

  // decoded stream per segment
  int exp_seg[$][$];
  int got_seg[$][$];
  int no_symbols[$];

  // ==========================================================================
  // Reference model of the trellis
  // ==========================================================================
  int m_pair;
  int m_sel;
  int m_tb;
  int m_depth;
  int m_window;
  longint m_pm[2][16];
  int m_phase[2][16];
  longint m_last_best[2];
  longint m_inc_pending[2];
  longint m_res_acc;
  int m_res_count;
  // selected-hypothesis columns since the last restart
  int m_cols;
  int m_col_dec[MAX_SYMS][16];
  int m_col_kmod[MAX_SYMS];
  int m_col_phase[MAX_SYMS][16];
  int m_col_sym[MAX_SYMS];
  int m_col_best[MAX_SYMS];

  function automatic void model_reset_metrics();
    for (int h = 0; h < 2; h++) begin
      for (int s = 0; s < 16; s++) begin
        m_pm[h][s]    = 0;
        m_phase[h][s] = s / 4;
      end
      m_last_best[h] = 0;
    end
    m_res_acc   = 0;
    m_res_count = 0;
  endfunction

  function automatic void model_restart();
    m_cols = 0;
    exp_seg.push_back(no_symbols);
  endfunction

  // one hypothesis of one symbol; z indexed [a][u]
  function automatic longint model_acs(input int hyp, input int sym, input longint z_re[4][4],
                                       input longint z_im[4][4]);
    bm_item_t item;
    longint bm[64];
    longint pm_new[16];
    int phase_new[16];
    int dec[16];
    int bank_prev;
    int k;
    int kmod;
    int best;
    longint inc;

    // branch metrics
    for (int s = 0; s < 16; s++) begin
      for (int u = 0; u < 4; u++) begin
        longint wr;
        longint wi;
        label_rotate(z_re[s%4][u], z_im[s%4][u], s / 4, wr, wi);
        case (m_phase[hyp][s] / 4)
          0: bm[4*s+u] = wr;
          1: bm[4*s+u] = wi;
          2: bm[4*s+u] = -wr;
          default: bm[4*s+u] = -wi;
        endcase
      end
    end
    item.sym = sym;
    item.bm  = bm;
    exp_bm[hyp].push_back(item);

    // add-compare-select
    bank_prev = (hyp == 0) ? 1 - (sym % 2) : (sym % 2);
    k         = k_of(m_pair, bank_prev);
    kmod      = k % 4;
    for (int d = 0; d < 16; d++) begin
      longint top;
      int choice;
      choice = -1;
      top    = 0;
      for (int a = 0; a < 4; a++) begin
        int p;
        longint cand;
        p    = 4 * ((d / 4 - kmod * a + 16) % 4) + a;
        cand = m_pm[hyp][p] + bm[4*p+(d%4)];
        if (choice < 0 || cand > top) begin
          top    = cand;
          choice = a;
        end
      end
      dec[d]       = choice;
      pm_new[d]    = top;
      phase_new[d] = (m_phase[hyp][4*((d/4-kmod*choice+16)%4)+choice] + k * choice) % 16;
    end

    best = 0;
    for (int s = 1; s < 16; s++) if (pm_new[s] > pm_new[best]) best = s;
    inc = pm_new[best] - m_last_best[hyp];
    m_last_best[hyp] = pm_new[best];

    // keep the selected hypothesis's column
    if (hyp == m_sel) begin
      for (int s = 0; s < 16; s++) begin
        m_col_dec[m_cols][s]   = dec[s];
        m_col_phase[m_cols][s] = m_phase[hyp][s];
      end
      m_col_kmod[m_cols] = kmod;
      m_col_sym[m_cols]  = sym;
      m_col_best[m_cols] = best;
      exp_inc.push_back(inc);
    end

    for (int s = 0; s < 16; s++) begin
      m_pm[hyp][s]    = pm_new[s];
      m_phase[hyp][s] = phase_new[s];
    end
    return inc;
  endfunction

  function automatic int trace_pred(input int col, input int state);
    int d;
    d = m_col_dec[col][state];
    return 4 * ((state / 4 - m_col_kmod[col] * d + 16) % 4) + d;
  endfunction

  // after the selected column m_cols has been stored
  function automatic void model_outputs();
    int col;
    int state;
    int states[MAX_SYMS];
    tent_item_t tent;

    col = m_cols;

    // tentative decision for symbol col - D
    if (col >= m_depth) begin
      state = m_col_best[col];
      for (int j = 0; j <= m_depth; j++) begin
        int prev;
        prev = trace_pred(col - j, state);
        if (j == m_depth) begin
          tent.sym   = m_col_sym[col-j];
          tent.pair  = 4 * (prev % 4) + (state % 4);
          tent.phase = m_col_phase[col-j][prev];
          tent.hyp   = m_sel;
          exp_tent.push_back(tent);
        end
        state = prev;
      end
    end

    // block traceback
    if (col >= m_tb + 31 && ((col - m_tb - 31) % 32) == 0) begin
      int first;
      state = m_col_best[col];
      states[col+1] = state;
      for (int c = col; c >= col - m_tb - 30; c--) begin
        state = trace_pred(c, state);
        states[c] = state;
      end
      first = col - m_tb - 31;
      for (int c = first; c < first + 32; c++) exp_seg[$].push_back(states[c+1] % 4);
    end
    m_cols++;
  endfunction

  function automatic void model_resolve(input longint inc_a, input longint inc_b);
    res_item_t item;
    longint sum;
    int window;
    longint diff = inc_b - inc_a;
    if (reg_index_pair == 2'd2) diff = diff >>> 2;
    sum = m_res_acc + diff;
    if (sum > 8388607) sum = 8388607;
    if (sum < -8388608) sum = -8388608;
    window = (m_window == 0) ? 1 : m_window;
    if (m_res_count + 1 >= window) begin
      item.winner = (sum > 0);
      item.margin = sum;
      exp_res.push_back(item);
      m_res_acc   = 0;
      m_res_count = 0;
    end else begin
      m_res_acc = sum;
      m_res_count++;
    end
  endfunction

  // ==========================================================================
  // Transmitter and correlator model (L' = 2 truncated 3RC, tilted phase)
  // ==========================================================================
  int tx_hyp;
  int tx_sym;
  int tx_prev;
  int tx_theta;  // phase through symbol n-2, 2 pi / 16 units
  int tx_theta_next;
  int tx_data[$];
  real noise_sigma;
  real carrier_deg;

  function automatic real q_full(input real t);
    if (t <= 0.0) return 0.0;
    if (t >= 3.0) return 0.5;
    return t / 6.0 - $sin(2.0 * PI * t / 3.0) / (4.0 * PI);
  endfunction

  function automatic real q_trunc(input real t);
    if (t < 0.0) return 0.0;
    if (t >= 2.0) return 0.5;
    return q_full(t + 0.5);
  endfunction

  function automatic int bank_of(input int hyp, input int sym);
    return (hyp == 0) ? (sym % 2) : 1 - (sym % 2);
  endfunction

  function automatic longint quantize(input real value);
    longint v;
    v = (value >= 0.0) ? longint'($rtoi(value + 0.5)) : -longint'($rtoi(-value + 0.5));
    if (v > BM_MAX) v = BM_MAX;
    if (v < -BM_MAX - 1) v = -BM_MAX - 1;
    return v;
  endfunction

  // correlations of symbol tx_sym for both hypotheses
  function automatic void tx_correlate(input int u_now, output longint z_re[2][4][4],
                                       output longint z_im[2][4][4]);
    real r_re[4];
    real r_im[4];
    real h_prev;
    real h_now;
    real phase;
    for (int m = 0; m < 4; m++) begin
      real tau;
      tau = (m + 0.5) / 4.0;
      h_prev = k_of(m_pair, bank_of(tx_hyp, tx_sym + 255)) / 16.0;
      h_now = k_of(m_pair, bank_of(tx_hyp, tx_sym)) / 16.0;
      phase = 2.0 * PI * tx_theta / 16.0 +
          4.0 * PI * (h_prev * tx_prev * q_trunc(tau + 1.0) + h_now * u_now * q_trunc(tau)) +
          carrier_deg * PI / 180.0;
      r_re[m] = AMPLITUDE * $cos(phase) + noise_sigma * rng_gauss();
      r_im[m] = AMPLITUDE * $sin(phase) + noise_sigma * rng_gauss();
    end
    for (int h = 0; h < 2; h++) begin
      for (int a = 0; a < 4; a++) begin
        for (int u = 0; u < 4; u++) begin
          real acc_re;
          real acc_im;
          acc_re = 0.0;
          acc_im = 0.0;
          for (int m = 0; m < 4; m++) begin
            real tau;
            real ref_phase;
            tau       = (m + 0.5) / 4.0;
            h_prev    = k_of(m_pair, bank_of(h, tx_sym + 255)) / 16.0;
            h_now     = k_of(m_pair, bank_of(h, tx_sym)) / 16.0;
            ref_phase = 4.0 * PI * (h_prev * a * q_trunc(tau + 1.0) + h_now * u * q_trunc(tau));
            acc_re += r_re[m] * $cos(ref_phase) + r_im[m] * $sin(ref_phase);
            acc_im += r_im[m] * $cos(ref_phase) - r_re[m] * $sin(ref_phase);
          end
          z_re[h][a][u] = quantize(acc_re);
          z_im[h][a][u] = quantize(acc_im);
        end
      end
    end
  endfunction

  // ==========================================================================
  // Symbol driver
  // ==========================================================================
  int drive_order;  // 0: A first, 1: B first, 2: selected first

  task automatic send_symbol(input int u_now, input int interval);
    longint z_re[2][4][4];
    longint z_im[2][4][4];
    longint inc[2];
    rot_item_t rot;
    int first;
    int sym_id;

    sym_id = tx_sym % 256;
    tx_correlate(u_now, z_re, z_im);
    tx_data.push_back(u_now);

    // expected rotation banks and symbol tick
    rot.sym = sym_id;
    for (int h = 0; h < 2; h++) begin
      for (int l = 0; l < 4; l++) begin
        for (int a = 0; a < 4; a++) begin
          for (int u = 0; u < 4; u++) begin
            label_rotate(z_re[h][a][u], z_im[h][a][u], l, rot.re[h][l][a][u], rot.im[h][l][a][u]);
          end
        end
      end
    end
    exp_rot.push_back(rot);
    exp_tick.push_back(sym_id);

    // reference model, selected hypothesis first
    inc[m_sel] = model_acs(m_sel, sym_id, z_re[m_sel], z_im[m_sel]);
    model_outputs();
    inc[1-m_sel] = model_acs(1 - m_sel, sym_id, z_re[1-m_sel], z_im[1-m_sel]);
    model_resolve(inc[0], inc[1]);

    // eight beats
    first = (drive_order == 2) ? sync_hyp_sel : drive_order;
    for (int beat = 0; beat < 8; beat++) begin
      int h;
      int a;
      h = (beat < 4) ? first : 1 - first;
      a = beat % 4;
      mf_valid    <= 1'b1;
      mf_hyp      <= h[0];
      mf_prev_sym <= a[1:0];
      mf_last     <= (beat == 7);
      mf_sym_id   <= sym_id[7:0];
      for (int u = 0; u < 4; u++) begin
        mf_corr_re[18*u+:18] <= z_re[h][a][u][17:0];
        mf_corr_im[18*u+:18] <= z_im[h][a][u][17:0];
      end
      @(posedge clk);
    end
    mf_valid <= 1'b0;
    mf_last  <= 1'b0;
    repeat (interval - 8) @(posedge clk);

    // transmitter state
    tx_theta      = tx_theta_next;
    tx_theta_next = (tx_theta_next + k_of(m_pair, bank_of(tx_hyp, tx_sym)) * u_now) % 16;
    tx_prev       = u_now;
    tx_sym++;
  endtask

  // ==========================================================================
  // Rotation bank reader
  // ==========================================================================
  // The first bank alternates from symbol to symbol
  always @(posedge clk) begin
    rot_second <= ssp_rot_valid;
    if (rot_second) begin
      rot_first     <= ~rot_first;
      srch_rot_bank <= ~rot_first;
    end else begin
      srch_rot_bank <= rot_first ^ ssp_rot_valid;
    end
  end

  // ==========================================================================
  // Output monitors
  // ==========================================================================
  int seg_index = -1;
  int res_seen = 0;
  int res_wins_b = 0;
  longint res_margin_top = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (ssp_bm_valid) begin
        bm_item_t item;
        int h;
        h = ssp_bm_hyp;
        checks++;
        if (exp_bm[h].size() == 0) begin
          fail($sformatf("unexpected branch metrics hyp %0d sym %0d", h, ssp_bm_sym_id));
        end else begin
          item = exp_bm[h].pop_front();
          if (item.sym != ssp_bm_sym_id) begin
            fail($sformatf("bm sym id %0d, expected %0d", ssp_bm_sym_id, item.sym));
          end
          for (int b = 0; b < 64; b++) begin
            if (sext18(ssp_bm[18*b+:18]) != item.bm[b]) begin
              fail($sformatf(
                   "bm hyp %0d sym %0d branch %0d: %0d, expected %0d",
                   h,
                   item.sym,
                   b,
                   sext18(
                       ssp_bm[18*b+:18]
                   ),
                   item.bm[b]
                   ));
              break;
            end
          end
        end
      end

      if (ssp_srch_valid) begin
        checks++;
        if (exp_tick.size() == 0) begin
          fail("unexpected symbol tick");
        end else begin
          void'(exp_tick.pop_front());
        end
      end

      // Both banks are read, the first in the valid clock and the other one
      // in the next, as the search unit copies them.
      if (ssp_rot_valid || rot_second) begin
        checks++;
        if (exp_rot.size() == 0) begin
          fail("unexpected rotation bank");
        end else begin
          if (ssp_rot_valid && ssp_rot_sym_id != 8'(exp_rot[0].sym)) begin
            fail($sformatf("rotation bank tag %0d, expected %0d", ssp_rot_sym_id, exp_rot[0].sym));
          end
          for (int e = 0; e < 64; e++) begin
            if (sext18(ssp_rot_re[18*e+:18]) != exp_rot[0].re[srch_rot_bank][e/16][(e/4)%4][e%4]
                || sext18(ssp_rot_im[18*e+:18])
                   != exp_rot[0].im[srch_rot_bank][e/16][(e/4)%4][e%4]) begin
              fail($sformatf("rotation bank %0d entry %0d", srch_rot_bank, e));
              break;
            end
          end
          if (rot_second) void'(exp_rot.pop_front());
        end
      end

      if (vit_metric_valid) begin
        checks++;
        if (exp_inc.size() == 0) begin
          fail("unexpected metric increment");
        end else begin
          longint e;
          e = exp_inc.pop_front();
          if (longint'($signed(vit_metric_inc)) != e) begin
            fail($sformatf("metric inc %0d, expected %0d", $signed(vit_metric_inc), e));
          end
        end
      end

      if (vit_res_valid) begin
        res_seen++;
        res_wins_b += vit_res_winner;
        if ($signed(vit_res_margin) > res_margin_top) res_margin_top = $signed(vit_res_margin);
        checks++;
        if (exp_res.size() == 0) begin
          fail("unexpected resolver output");
        end else begin
          res_item_t e;
          e = exp_res.pop_front();
          if (vit_res_winner != e.winner || longint'($signed(vit_res_margin)) != e.margin) begin
            fail($sformatf(
                 "resolver %0d %0d, expected %0d %0d",
                 vit_res_winner,
                 $signed(
                     vit_res_margin
                 ),
                 e.winner,
                 e.margin
                 ));
          end
        end
      end

      if (vit_tent_valid) begin
        checks++;
        if (exp_tent.size() == 0) begin
          fail("unexpected tentative decision");
        end else begin
          tent_item_t e;
          e = exp_tent.pop_front();
          if (vit_tent_sym_id != e.sym || vit_tent_pair != e.pair || vit_tent_phase != e.phase
              || vit_tent_hyp != e.hyp) begin
            fail($sformatf(
                 "tent sym %0d pair %0d phase %0d hyp %0d, expected %0d %0d %0d %0d",
                 vit_tent_sym_id,
                 vit_tent_pair,
                 vit_tent_phase,
                 vit_tent_hyp,
                 e.sym,
                 e.pair,
                 e.phase,
                 e.hyp
                 ));
          end
        end
      end

      if (vit_sym_restart) begin
        seg_index++;
        got_seg.push_back(no_symbols);
      end
      if (vit_sym_valid) begin
        if (seg_index < 0) fail("decoded symbol before the first restart");
        else got_seg[seg_index].push_back(vit_sym);
      end

      if (ssp_dec_valid) begin
        checks++;
        if (exp_y.size() < 6) begin
          fail("unexpected decided-branch output");
        end else begin
          longint e[6];
          longint g[6];
          bit same;
          for (int i = 0; i < 6; i++) e[i] = exp_y.pop_front();
          if (exp_pair.size() == 0 || int'(ssp_dec_pair) != exp_pair.pop_front()) begin
            fail("decided pair not carried with its correlations");
          end
          g[0] = sext18(ssp_yon_re);
          g[1] = sext18(ssp_yon_im);
          g[2] = sext18(ssp_ye_re);
          g[3] = sext18(ssp_ye_im);
          g[4] = sext18(ssp_yl_re);
          g[5] = sext18(ssp_yl_im);
          same = 1'b1;
          for (int i = 0; i < 6; i++) if (g[i] != e[i]) same = 1'b0;
          if (!same) begin
            fail($sformatf(
                 "Y %0d %0d %0d %0d %0d %0d, expected %0d %0d %0d %0d %0d %0d",
                 g[0],
                 g[1],
                 g[2],
                 g[3],
                 g[4],
                 g[5],
                 e[0],
                 e[1],
                 e[2],
                 e[3],
                 e[4],
                 e[5]
                 ));
          end
        end
      end
    end
  end

  // ==========================================================================
  // Strobe log, in clocks since the end of reset
  // ==========================================================================
  localparam int STROBES = 9;
  localparam int ST_BM = 0;
  localparam int ST_DEC = 1;
  localparam int ST_SRCH = 2;
  localparam int ST_ACS = 3;
  localparam int ST_TENT = 4;
  localparam int ST_RES = 5;
  localparam int ST_METRIC = 6;
  localparam int ST_SYM = 7;
  localparam int ST_RESTART = 8;

  string strobe_name[STROBES] = '{
      "ssp_bm_valid",
      "ssp_dec_valid",
      "ssp_srch_valid",
      "vit_acs_done",
      "vit_tent_valid",
      "vit_res_valid",
      "vit_metric_valid",
      "vit_sym_valid",
      "vit_sym_restart"
  };

  wire [STROBES-1:0] strobe_now = {
    vit_sym_restart,
    vit_sym_valid,
    vit_metric_valid,
    vit_res_valid,
    vit_tent_valid,
    vit_acs_done,
    ssp_srch_valid,
    ssp_dec_valid,
    ssp_bm_valid
  };

  int since_reset = 0;
  int first_beat = 0;
  int first_dec = 0;
  int strobe_at[STROBES][$];
  int acs_hyp_seen[$];

  // an unknown strobe is logged like a high one
  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      since_reset = 0;
      first_beat  = 0;
      first_dec   = 0;
      for (int i = 0; i < STROBES; i++) strobe_at[i].delete();
      acs_hyp_seen.delete();
    end else begin
      since_reset++;
      if (mf_valid && first_beat == 0) first_beat = since_reset;
      if (mf_dec_valid && first_dec == 0) first_dec = since_reset;
      for (int i = 0; i < STROBES; i++) begin
        if (strobe_now[i] !== 1'b0) strobe_at[i].push_back(since_reset);
      end
      if (vit_acs_done === 1'b1) acs_hyp_seen.push_back(int'(vit_acs_hyp));
    end
  end

  // ==========================================================================
  // Case control
  // ==========================================================================
  task automatic clear_queues();
    exp_bm[0].delete();
    exp_bm[1].delete();
    exp_rot.delete();
    exp_tick.delete();
    exp_inc.delete();
    exp_res.delete();
    exp_tent.delete();
    exp_y.delete();
    exp_pair.delete();
    exp_seg.delete();
    got_seg.delete();
    seg_index = -1;
  endtask

  // reset both the DUT and the model, with the current settings
  task automatic reset_all(input int pair, input int tb, input int depth, input int window,
                           input int sel, input int hyp, input int hold = 3);
    rst_n          <= 1'b0;
    mf_valid       <= 1'b0;
    mf_last        <= 1'b0;
    mf_dec_valid   <= 1'b0;
    reg_index_pair <= pair[1:0];
    reg_tb_depth   <= tb[6:0];
    reg_tent_depth <= depth[2:0];
    reg_res_window <= window[15:0];
    sync_hyp_sel   <= sel[0];
    repeat (hold) @(posedge clk);
    clear_queues();
    m_pair   = pair;
    m_sel    = sel;
    m_tb     = (tb < 32) ? 32 : (tb > 96) ? 96 : tb;
    m_depth  = (depth < 1) ? 1 : (depth > 4) ? 4 : depth;
    m_window = window;
    model_reset_metrics();
    model_restart();
    tx_hyp        = hyp;
    tx_sym        = 0;
    tx_prev       = 0;
    tx_theta      = 0;
    tx_theta_next = 0;
    tx_data.delete();
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
  endtask

  // quiet the pipeline, then restart the traceback with new settings
  task automatic commit_trellis(input int tb, input int depth);
    repeat (60) @(posedge clk);
    reg_tb_depth       <= tb[6:0];
    reg_tent_depth     <= depth[2:0];
    reg_commit_trellis <= 1'b1;
    @(posedge clk);
    reg_commit_trellis <= 1'b0;
    m_tb    = (tb < 32) ? 32 : (tb > 96) ? 96 : tb;
    m_depth = (depth < 1) ? 1 : (depth > 4) ? 4 : depth;
    model_restart();
    @(posedge clk);
  endtask

  task automatic commit_acq();
    repeat (60) @(posedge clk);
    reg_commit_acq <= 1'b1;
    @(posedge clk);
    reg_commit_acq <= 1'b0;
    model_reset_metrics();
    model_restart();
    // acquisition restarts the carrier loop, which settles on the trellis
    // reference up to the label, so the quarter-turns are removed here
    tx_theta_next = (tx_theta_next - (tx_theta & 12) + 16) % 16;
    tx_theta      = tx_theta & 3;
    @(posedge clk);
  endtask

  task automatic select_hyp(input int sel);
    repeat (60) @(posedge clk);
    sync_hyp_sel <= sel[0];
    @(posedge clk);
    m_sel = sel;
    model_restart();
    @(posedge clk);
  endtask

  function automatic int next_data(input int mode, input int index);
    case (mode)
      0: return 2;
      1: return (index % 2) ? 0 : 3;
      default: return rng_below(4);
    endcase
  endfunction

  // data mode 0 constant, 1 alternating, 2 random; spacing 0: 20 clocks,
  // 1: 16 with isolated 15
  task automatic send_run(input int count, input int mode, input int spacing);
    int last15;
    last15 = 0;
    for (int i = 0; i < count; i++) begin
      int interval;
      if (spacing == 0) begin
        interval = 20;
      end else if (!last15 && rng_below(4) == 0) begin
        interval = 15;
      end else begin
        interval = 16;
      end
      last15 = (interval == 15);
      send_symbol(next_data(mode, tx_sym), interval);
    end
    repeat (80) @(posedge clk);
  endtask

  // ==========================================================================
  // Result checks
  // ==========================================================================
  // every decoded segment must be a prefix of the model's stream
  task automatic check_segments(input string name, input int lag_allowed);
    if (got_seg.size() != exp_seg.size()) begin
      fail($sformatf("%s: %0d decoded segments, expected %0d", name, got_seg.size(), exp_seg.size()
           ));
    end
    for (int k = 0; k < got_seg.size() && k < exp_seg.size(); k++) begin
      checks++;
      if (got_seg[k].size() > exp_seg[k].size()) begin
        fail($sformatf(
             "%s: segment %0d has %0d symbols, model %0d",
             name,
             k,
             got_seg[k].size(),
             exp_seg[k].size()
             ));
      end
      if (got_seg[k].size() + lag_allowed < exp_seg[k].size()) begin
        fail($sformatf(
             "%s: segment %0d stops at %0d of %0d symbols",
             name,
             k,
             got_seg[k].size(),
             exp_seg[k].size()
             ));
      end
      for (int i = 0; i < got_seg[k].size() && i < exp_seg[k].size(); i++) begin
        if (got_seg[k][i] != exp_seg[k][i]) begin
          fail($sformatf(
               "%s: segment %0d symbol %0d is %0d, model %0d",
               name,
               k,
               i,
               got_seg[k][i],
               exp_seg[k][i]
               ));
          break;
        end
      end
    end
  endtask

  // decoded symbols of one segment against the transmitted ones
  task automatic check_sent(input string name, input int seg, input int first_sym);
    checks++;
    if (seg >= got_seg.size()) begin
      fail($sformatf("%s: no segment %0d", name, seg));
      return;
    end
    if (got_seg[seg].size() < 32)
      fail($sformatf("%s: only %0d symbols", name, got_seg[seg].size()));
    for (int i = 0; i < got_seg[seg].size(); i++) begin
      if (got_seg[seg][i] != tx_data[first_sym+i]) begin
        fail($sformatf(
             "%s: symbol %0d decoded %0d, sent %0d",
             name,
             first_sym + i,
             got_seg[seg][i],
             tx_data[first_sym+i]
             ));
        break;
      end
    end
  endtask

  task automatic check_drained(input string name);
    checks++;
    if (exp_bm[0].size() || exp_bm[1].size() || exp_tick.size() || exp_rot.size() || exp_inc.size()
        || exp_tent.size() || exp_y.size()) begin
      fail($sformatf(
           "%s: outputs missing (bm %0d %0d, search %0d, inc %0d, tent %0d, y %0d)",
           name,
           exp_bm[0].size(),
           exp_bm[1].size(),
           exp_tick.size(),
           exp_inc.size(),
           exp_tent.size(),
           exp_y.size()
           ));
    end
  endtask

  task automatic end_case(input string name, input int errors_before);
    check_drained(name);
    if (errors == errors_before) begin
      case_pass++;
      $display("PASS %s", name);
    end else begin
      case_fail++;
      $display("FAIL %s", name);
    end
  endtask

  // ==========================================================================
  // Cases
  // ==========================================================================
  task automatic case_decode(input string name, input int pair, input int tb, input int depth,
                             input int mode, input real sigma, input int count, input bit check_tx);
    int errors_start;
    errors_start = errors;
    noise_sigma  = sigma;
    carrier_deg  = 0.0;
    reset_all(pair, tb, depth, 32, 0, 0);
    send_run(count, mode, 0);
    check_segments(name, 64 + 32);
    if (check_tx) check_sent(name, 0, 0);
    end_case(name, errors_start);
  endtask

  task automatic case_wrong_phase(input int pair);
    int errors_start;
    string name;
    name         = $sformatf("wrong index phase, pair %0d", pair);
    errors_start = errors;
    noise_sigma  = 1000.0;
    carrier_deg  = 0.0;
    reset_all(pair, 64, 2, 32, 0, 1);
    res_seen   = 0;
    res_wins_b = 0;
    send_run(128, 2, 0);
    checks++;
    if (res_seen < 3 || res_wins_b != res_seen) begin
      fail($sformatf("%s: resolver chose B in %0d of %0d windows", name, res_wins_b, res_seen));
    end
    select_hyp(1);
    send_run(300, 2, 0);
    check_segments(name, 96);
    check_sent(name, 1, 128);
    end_case(name, errors_start);
  endtask

  task automatic case_resolver_saturation();
    int errors_start;
    string name;
    name           = "resolver margin saturation";
    errors_start   = errors;
    noise_sigma    = 0.0;
    carrier_deg    = 0.0;
    res_margin_top = 0;
    reset_all(2, 64, 2, 4000, 0, 1);
    send_run(4010, 2, 0);
    checks++;
    if (res_margin_top != 8388607) begin
      fail($sformatf("%s: largest margin %0d", name, res_margin_top));
    end
    end_case(name, errors_start);
  endtask

  task automatic case_spacing();
    int errors_start;
    string name;
    name         = "DR-04 16 and 15 clock symbols";
    errors_start = errors;
    noise_sigma  = 2000.0;
    carrier_deg  = 0.0;
    reset_all(0, 64, 4, 100, 0, 0);
    drive_order = 2;
    send_run(1000, 2, 1);
    drive_order = 0;
    check_segments(name, 96);
    checks++;
    if (got_seg.size() != 1 || got_seg[0].size() < 1000 - 64 - 32 - 32) begin
      fail($sformatf("%s: %0d symbols decoded", name, got_seg.size() ? got_seg[0].size() : 0));
    end
    end_case(name, errors_start);
  endtask

  // The matched filter sends the selected hypothesis first, also when it is B
  task automatic case_spacing_b();
    int errors_start;
    string name;
    name         = "DR-05 B selected first, D 4, 16 and 15 clock symbols";
    errors_start = errors;
    noise_sigma  = 2000.0;
    carrier_deg  = 0.0;
    reset_all(1, 64, 4, 100, 1, 1);
    drive_order = 2;
    send_run(1000, 2, 1);
    drive_order = 0;
    check_segments(name, 96);
    checks++;
    if (got_seg.size() != 1 || got_seg[0].size() < 1000 - 64 - 32 - 32) begin
      fail($sformatf("%s: %0d symbols decoded", name, got_seg.size() ? got_seg[0].size() : 0));
    end
    end_case(name, errors_start);
  endtask

  task automatic case_tb_commit();
    int errors_start;
    int start1;
    int start2;
    string name;
    name         = "DR-08 traceback depth commits";
    errors_start = errors;
    noise_sigma  = 0.0;
    carrier_deg  = 0.0;
    reset_all(1, 32, 2, 64, 0, 0);
    send_run(300, 2, 0);
    commit_trellis(96, 3);
    start1 = tx_sym;
    send_run(300, 2, 0);
    commit_trellis(32, 1);
    start2 = tx_sym;
    send_run(300, 2, 0);
    check_segments(name, 96);
    check_sent(name, 0, 0);
    check_sent(name, 1, start1);
    check_sent(name, 2, start2);
    end_case(name, errors_start);
  endtask

  task automatic case_acq_commit();
    int errors_start;
    int start1;
    string name;
    name         = "acquisition commit restart";
    errors_start = errors;
    noise_sigma  = 500.0;
    carrier_deg  = 0.0;
    reset_all(2, 48, 3, 16, 0, 0);
    send_run(200, 2, 0);
    commit_acq();
    start1 = tx_sym;
    send_run(200, 1, 0);
    check_segments(name, 96);
    check_sent(name, 1, start1);
    end_case(name, errors_start);
  endtask

  task automatic case_reset_mid_traffic();
    int errors_start;
    string name;
    name         = "reset in mid-traffic";
    errors_start = errors;
    noise_sigma  = 500.0;
    carrier_deg  = 0.0;
    reset_all(0, 64, 2, 32, 0, 0);
    fork
      send_run(150, 2, 0);
      begin
        repeat (150 * 20 - 37) @(posedge clk);
        rst_n <= 1'b0;
      end
    join
    reset_all(0, 64, 2, 32, 0, 0);
    send_run(200, 2, 0);
    check_segments(name, 96);
    check_sent(name, 0, 0);
    end_case(name, errors_start);
  endtask

  // ==========================================================================
  // Quiet after reset, then one symbol
  // ==========================================================================
  localparam int QUIET = 240;

  function automatic string clock_list(input int clocks[$]);
    string text;
    if (clocks.size() == 0) return "none";
    text = $sformatf("%0d", clocks[0]);
    for (int i = 1; i < clocks.size(); i++) text = {text, $sformatf(" %0d", clocks[i])};
    return text;
  endfunction

  // clocks counted from the end of reset, with the first beat and decided
  // pair as the monitor saw them
  task automatic check_after_reset(input string name);
    int expect_at[STROBES][$];
    int expect_hyp[$];
    checks++;
    if (first_beat <= 200 || first_dec <= 200) begin
      fail($sformatf("%s: first beat %0d and decided pair %0d clocks after reset", name,
                     first_beat, first_dec));
    end
    expect_at[ST_RESTART] = '{2};
    expect_at[ST_DEC]     = '{first_dec + 10};
    expect_at[ST_BM]      = '{first_beat + 12, first_beat + 16};
    expect_at[ST_SRCH]    = '{first_beat + 13};
    expect_at[ST_ACS]     = '{first_beat + 16, first_beat + 20};
    expect_at[ST_METRIC]  = '{first_beat + 21};
    expect_at[ST_RES]     = '{first_beat + 28};
    expect_hyp            = '{m_sel, 1 - m_sel};
    for (int i = 0; i < STROBES; i++) begin
      if (strobe_at[i] != expect_at[i]) begin
        fail($sformatf(
             "%s: %s in clocks %s, expected %s",
             name,
             strobe_name[i],
             clock_list(
                 strobe_at[i]
             ),
             clock_list(
                 expect_at[i]
             )
             ));
      end
    end
    if (acs_hyp_seen != expect_hyp) begin
      fail($sformatf(
           "%s: vit_acs_hyp %s, expected %s",
           name,
           clock_list(
               acs_hyp_seen
           ),
           clock_list(
               expect_hyp
           )
           ));
    end
  endtask

  // decided pair at phase 0 with no early or late part, so Y_on is the input
  task automatic quiet_then_symbol(input string name);
    longint on_re;
    longint on_im;
    repeat (QUIET) @(posedge clk);
    on_re = rng_below(262143) - 131071;
    on_im = rng_below(262143) - 131071;
    exp_y.push_back(on_re);
    exp_y.push_back(on_im);
    repeat (4) exp_y.push_back(0);
    exp_pair.push_back(int'(on_re[3:0]));
    mf_dec_valid    <= 1'b1;
    mf_dec_sym_id   <= 8'd0;
    mf_dec_phase    <= 4'd0;
    mf_dec_pair     <= on_re[3:0];
    mf_dec_on_re    <= on_re[17:0];
    mf_dec_on_im    <= on_im[17:0];
    mf_dec_early_re <= '0;
    mf_dec_early_im <= '0;
    mf_dec_late_re  <= '0;
    mf_dec_late_im  <= '0;
    @(posedge clk);
    mf_dec_valid <= 1'b0;
    send_symbol(next_data(2, tx_sym), 60);
    check_after_reset(name);
    check_drained(name);
  endtask

  // A short reset can end while the cut symbol's beats would still be in
  // flight, so every clock of a symbol is tried as the cut point.
  task automatic case_post_reset();
    int errors_start;
    int holds[4] = '{1, 2, 3, 16};
    string name;
    name         = "quiet after reset and first symbol";
    errors_start = errors;
    noise_sigma  = 2000.0;
    carrier_deg  = 0.0;
    drive_order  = 2;
    for (int sel = 0; sel < 2; sel++) begin
      // window 0 acts as 1
      reset_all(0, 32, 1, 1 - sel, sel, 0);
      quiet_then_symbol($sformatf("%s, %s reset, selected %0d", name, sel ? "idle" : "power-up",
                                  sel));
      foreach (holds[h]) begin
        for (int cut = 0; cut < 20; cut++) begin
          repeat (2) send_symbol(next_data(2, tx_sym), 20);
          fork
            begin
              fork
                send_symbol(next_data(2, tx_sym), 20);
                repeat (cut) @(posedge clk);
              join_any
              disable fork;
            end
          join
          reset_all(0, 32, 1, 1 - sel, sel, 0, holds[h]);
          quiet_then_symbol($sformatf(
                            "%s, selected %0d, %0d-clock reset %0d clocks into a symbol",
                            name,
                            sel,
                            holds[h],
                            cut
                            ));
        end
      end
    end
    drive_order = 0;
    end_case(name, errors_start);
  endtask

  // DR-01: symmetric early and late with a static carrier offset
  task automatic case_tilt(input int pair);
    int errors_start;
    real ramp;
    real offset;
    string name;
    name = $sformatf("DR-01 tilt step, pair %0d", pair);
    errors_start = errors;
    reset_all(pair, 64, 2, 32, 0, 0);
    ramp   = 2.0 * PI * ramp_of(pair) / 256.0;
    offset = 5.0 * PI / 180.0;
    for (int n = 0; n < 48; n++) begin
      int phase;
      real base;
      longint in_v[6];
      longint y[6];
      phase = n % 16;
      base  = 2.0 * PI * phase / 16.0 + offset;
      if (n < 32) begin
        in_v[0] = quantize(60000.0 * $cos(base));
        in_v[1] = quantize(60000.0 * $sin(base));
        in_v[2] = quantize(50000.0 * $cos(base + ramp));
        in_v[3] = quantize(50000.0 * $sin(base + ramp));
        in_v[4] = quantize(50000.0 * $cos(base - ramp));
        in_v[5] = quantize(50000.0 * $sin(base - ramp));
      end else begin
        for (int i = 0; i < 6; i++) in_v[i] = rng_below(262144) - 131072;
      end
      phase_rotate(in_v[0], in_v[1], phase, y[0], y[1]);
      phase_rotate(in_v[2], in_v[3], phase, y[2], y[3]);
      phase_rotate(in_v[4], in_v[5], phase, y[4], y[5]);
      begin
        longint c;
        longint s;
        longint er;
        longint ei;
        longint lr;
        longint li;
        c = (pair == 1) ? 22595 : (pair == 2) ? 5602 : 25833;
        s = (pair == 1) ? 23732 : (pair == 2) ? 32286 : 20160;
        er = round_shift(y[2] * c - y[3] * s, 15);
        ei = round_shift(y[2] * s + y[3] * c, 15);
        lr = round_shift(y[4] * c + y[5] * s, 15);
        li = round_shift(y[5] * c - y[4] * s, 15);
        y[2] = er;
        y[3] = ei;
        y[4] = lr;
        y[5] = li;
      end
      for (int i = 0; i < 6; i++) exp_y.push_back(y[i]);
      if (n < 32) begin
        checks++;
        if ((y[4] - y[2]) > 8 || (y[2] - y[4]) > 8) begin
          fail($sformatf("%s: timing response %0d at phase %0d", name, y[4] - y[2], phase));
        end
      end
      exp_pair.push_back(int'(n[3:0] ^ phase[3:0]));
      mf_dec_valid    <= 1'b1;
      mf_dec_phase    <= phase[3:0];
      mf_dec_sym_id   <= n[7:0];
      mf_dec_pair     <= n[3:0] ^ phase[3:0];
      mf_dec_on_re    <= in_v[0][17:0];
      mf_dec_on_im    <= in_v[1][17:0];
      mf_dec_early_re <= in_v[2][17:0];
      mf_dec_early_im <= in_v[3][17:0];
      mf_dec_late_re  <= in_v[4][17:0];
      mf_dec_late_im  <= in_v[5][17:0];
      @(posedge clk);
      // back-to-back requests keep the strobe high
      if (n % 3 != 0 || n == 47) begin
        mf_dec_valid <= 1'b0;
        repeat (n % 3) @(posedge clk);
      end
    end
    repeat (20) @(posedge clk);
    end_case(name, errors_start);
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    rng_seed(longint'(seed));
    drive_order = 0;

    // first, so that its first reset is the one at power-up
    case_post_reset();
    for (int pair = 0; pair < 3; pair++) case_tilt(pair);

    // settings sweep, noise free, every index pair
    case_decode("pair 0 TB 32 D 1 constant", 0, 32, 1, 0, 0.0, 200, 1);
    case_decode("pair 0 TB 64 D 2 alternating", 0, 64, 2, 1, 0.0, 240, 1);
    case_decode("pair 0 TB 96 D 3 random", 0, 96, 3, 2, 0.0, 300, 1);
    case_decode("pair 1 TB 32 D 4 random", 1, 32, 4, 2, 0.0, 200, 1);
    case_decode("pair 1 TB 64 D 1 constant", 1, 64, 1, 0, 0.0, 240, 1);
    case_decode("pair 1 TB 96 D 2 alternating", 1, 96, 2, 1, 0.0, 300, 1);
    case_decode("pair 2 TB 32 D 3 alternating", 2, 32, 3, 1, 0.0, 200, 1);
    case_decode("pair 2 TB 64 D 4 random", 2, 64, 4, 2, 0.0, 240, 1);
    case_decode("pair 2 TB 96 D 1 constant", 2, 96, 1, 0, 0.0, 300, 1);
    case_decode("pair 3 (reserved) TB 50 D 2 random", 3, 50, 2, 2, 0.0, 240, 1);
    case_decode("out-of-range TB 20 D 0", 0, 20, 0, 2, 0.0, 200, 1);
    case_decode("out-of-range TB 120 D 7", 1, 120, 7, 2, 0.0, 300, 1);

    // noise levels, model match only
    case_decode("pair 0 random noise 3000", 0, 64, 2, 2, 3000.0, 300, 1);
    case_decode("pair 0 random noise 10000", 0, 64, 2, 2, 10000.0, 300, 0);
    case_decode("pair 1 random noise 20000", 1, 64, 2, 2, 20000.0, 300, 0);
    case_decode("pair 2 random noise 40000", 2, 96, 4, 2, 40000.0, 300, 0);

    for (int pair = 0; pair < 3; pair++) case_wrong_phase(pair);
    case_resolver_saturation();
    case_spacing();
    case_spacing_b();
    case_tb_commit();
    case_acq_commit();
    case_reset_mid_traffic();

    begin
      int unsigned checker_errors;
      checker_errors = u_ssp.u_ssp_chk.error_count + u_vit.u_acs.u_acs_chk.error_count
          + u_vit.u_tb.u_tb_chk.error_count + u_vit.u_tent.u_tent_chk.error_count;
      if (checker_errors == 0) begin
        case_pass++;
        $display("PASS bound checkers");
      end else begin
        case_fail++;
        $display("FAIL bound checkers, %0d assertion failures", checker_errors);
      end
    end
    $display("largest metric spread %0d of %0d", u_vit.u_acs.u_acs_chk.max_spread,
             u_vit.u_acs.u_acs_chk.SPREAD);
    $display("%0d checks, %0d errors", checks, errors);
    $display("cycles: %0d", watchdog_cycles);
    $display("%0d passed, %0d failed", case_pass, case_fail);
    if (case_fail != 0) $error("tb_det failed");
    $finish;
  end

endmodule
