// ============================================================================
// pcpm_cpm_tx.svh : multi-h 3RC CPM transmitter, lookup-table method
// ============================================================================
// The phase in symbol n is the accumulated phase of every symbol older than
// n-2, kept as an integer count of pi/16 so that it never drifts, plus the
// three partial pulses of symbols n-2 to n taken from a table of q(t). The
// table is interpolated linearly, so any fractional samples per symbol work.

class pcpm_cpm_tx;

  localparam int PULSE_L   = 3;
  localparam int TABLE_RES = 1024;

  // Configuration
  int unsigned     k0         = 4;
  int unsigned     k1         = 5;
  bit [7:0]        bit_map    = 8'hE4;
  real             sps        = 5.0;
  real             clock_ppm  = 0.0;
  real             amplitude  = 0.25;
  pcpm_frame_gen   bits;

  // State
  real             q_table[];
  int              alpha_history[PULSE_L];
  int              k_history[PULSE_L];
  int              phase_count;
  longint unsigned symbol_count;
  longint unsigned sample_count;
  real             position;
  int              symbol_log[$];
  bit              keep_symbols;
  bit              started;

  function new(pcpm_frame_gen bits);
    this.bits = bits;
    q_table = new[PULSE_L * TABLE_RES + 2];
    foreach (q_table[i]) q_table[i] = q_exact(real'(i) / TABLE_RES);
    restart();
  endfunction

  static function real q_exact(real t);
    if (t <= 0.0) return 0.0;
    if (t >= PULSE_L) return 0.5;
    return t / (2.0 * PULSE_L) - $sin(2.0 * pcpm_pi * t / PULSE_L) / (4.0 * pcpm_pi);
  endfunction

  function void set_index_pair(bit [1:0] pair);
    case (pair)
      1:       begin k0 = 5; k1 = 6;  end
      2:       begin k0 = 9; k1 = 10; end
      default: begin k0 = 4; k1 = 5;  end
    endcase
  endfunction

  function void restart();
    foreach (alpha_history[j]) begin
      alpha_history[j] = 0;
      k_history[j]     = 0;
    end
    phase_count  = 0;
    symbol_count = 0;
    sample_count = 0;
    position     = 0.0;
    symbol_log.delete();
    started = 0;
  endfunction

  function real q_lookup(real t);
    real scaled = t * TABLE_RES;
    int  index  = $rtoi(scaled);
    real frac   = scaled - index;
    if (index < 0) return 0.0;
    if (index >= PULSE_L * TABLE_RES) return 0.5;
    return q_table[index] + frac * (q_table[index+1] - q_table[index]);
  endfunction

  function int dibit_to_index(bit [1:0] dibit);
    for (int u = 0; u < 4; u++)
      if (bit_map[2*u +: 2] == dibit) return u;
    return int'(dibit);
  endfunction

  function void start_symbol();
    bit [1:0] dibit;
    int       index;

    phase_count = (phase_count + k_history[PULSE_L-1] * alpha_history[PULSE_L-1]) & 31;
    for (int j = PULSE_L - 1; j > 0; j--) begin
      alpha_history[j] = alpha_history[j-1];
      k_history[j]     = k_history[j-1];
    end

    dibit[1] = bits.next_bit();
    dibit[0] = bits.next_bit();
    index    = dibit_to_index(dibit);
    alpha_history[0] = 2 * index - 3;
    k_history[0]     = (symbol_count % 2 == 0) ? k0 : k1;
    if (keep_symbols) symbol_log.push_back(index);
    symbol_count++;
  endfunction

  // Phase of the current sample, radians
  function real phase();
    real value = pcpm_pi / 16.0 * phase_count;
    for (int j = 0; j < PULSE_L; j++)
      value += 2.0 * pcpm_pi * k_history[j] / 16.0 * alpha_history[j] * q_lookup(position + j);
    return value;
  endfunction

  function void advance();
    position += (1.0 + clock_ppm * 1.0e-6) / sps;
    while (position >= 1.0) begin
      position -= 1.0;
      start_symbol();
    end
    sample_count++;
  endfunction

  function void next_sample(output real i_value, output real q_value);
    real angle;
    if (!started) begin
      start_symbol();
      started = 1;
    end
    angle   = phase();
    i_value = amplitude * $cos(angle);
    q_value = amplitude * $sin(angle);
    advance();
  endfunction

endclass
