// ============================================================================
// pcpm_channel.svh : channel impairments and sample quantization
// ============================================================================

typedef struct {
  longint unsigned start;
  longint unsigned length;
  real             gain_db;
} pcpm_fade_t;

class pcpm_channel;

  // Noise and carrier
  real             ebn0_db        = 100.0;
  bit              noise_on       = 0;
  real             freq_offset    = 0.0;     // cycles per symbol
  real             freq_ramp      = 0.0;     // cycles per symbol, per symbol
  real             phase_noise    = 0.0;     // radians rms per sample step
  real             carrier_phase  = 0.0;

  // Level effects
  pcpm_fade_t      fades[$];
  longint unsigned impulse_period = 0;       // samples, 0 disables
  longint unsigned impulse_start  = 0;
  longint unsigned impulse_length = 50;
  real             impulse_db     = 20.0;
  real             clip_fraction  = 0.0;
  real             dc_i           = 0.0;
  real             dc_q           = 0.0;
  pcpm_rng         impulse_rng;              // null: bursts share the noise generator

  // Quantization
  int unsigned     sample_w       = 16;

  pcpm_cpm_tx      tx;
  pcpm_rng         rng;
  longint unsigned sample_count;
  longint unsigned clipped_count;
  longint unsigned impulse_count;
  real             output_sum_i;
  real             output_sum_q;

  function new(pcpm_cpm_tx tx, pcpm_rng rng);
    this.tx  = tx;
    this.rng = rng;
  endfunction

  function real noise_sigma();
    real esn0 = 2.0 * $pow(10.0, ebn0_db / 10.0);
    return $sqrt(tx.amplitude * tx.amplitude * tx.sps / (2.0 * esn0));
  endfunction

  // The clip level starts at A cos(pi f / 4), which cuts a fraction f of
  // noiseless constant-envelope samples, and then tracks the (1 - f)
  // quantile of max(|I|, |Q|) so that noise does not raise the fraction.
  protected real clip;
  protected bit  clip_started;

  function void track_clip(bit clipped);
    real step = 1.0e-3 * tx.amplitude;
    if (!clip_started) begin
      clip         = tx.amplitude * $cos(pcpm_pi * clip_fraction / 4.0);
      clip_started = 1;
    end
    if (clipped) clip += step * (1.0 - clip_fraction);
    else         clip -= step * clip_fraction;
  endfunction

  function real clip_level();
    if (clip_fraction <= 0.0) return 2.0;
    if (!clip_started) track_clip(0);
    return clip;
  endfunction

  function real fade_gain();
    real gain = 1.0;
    foreach (fades[f])
      if (sample_count >= fades[f].start && sample_count < fades[f].start + fades[f].length)
        gain *= (fades[f].gain_db <= -200.0) ? 0.0 : $pow(10.0, fades[f].gain_db / 20.0);
    return gain;
  endfunction

  function int quantize(real value);
    real full_scale = $pow(2.0, sample_w - 1);
    int  code       = $rtoi($floor(value * full_scale + 0.5));
    if (code > full_scale - 1) code = $rtoi(full_scale) - 1;
    if (code < -full_scale)    code = -$rtoi(full_scale);
    return code;
  endfunction

  // I in the low half, Q in the high half, each left-justified
  function bit [31:0] pack(int i_code, int q_code);
    bit [15:0] i_half = 16'(i_code << (16 - sample_w));
    bit [15:0] q_half = 16'(q_code << (16 - sample_w));
    return {q_half, i_half};
  endfunction

  function void next_sample(output real i_value, output real q_value);
    real tx_i;
    real tx_q;
    real gain;
    real rot_i;
    real rot_q;
    real sigma;
    real level;
    bit  clipped;
    real step = (1.0 + tx.clock_ppm * 1.0e-6) / tx.sps;

    tx.next_sample(tx_i, tx_q);

    // Carrier
    gain  = fade_gain();
    rot_i = gain * (tx_i * $cos(carrier_phase) - tx_q * $sin(carrier_phase));
    rot_q = gain * (tx_i * $sin(carrier_phase) + tx_q * $cos(carrier_phase));
    carrier_phase += 2.0 * pcpm_pi * freq_offset * step;
    freq_offset   += freq_ramp * step;
    if (phase_noise > 0.0) carrier_phase += phase_noise * rng.gauss();
    if (carrier_phase > pcpm_pi)   carrier_phase -= 2.0 * pcpm_pi;
    if (carrier_phase < -pcpm_pi)  carrier_phase += 2.0 * pcpm_pi;

    // Noise
    if (noise_on) begin
      sigma = noise_sigma();
      rot_i += sigma * rng.gauss();
      rot_q += sigma * rng.gauss();
    end

    // Impulse bursts
    if (impulse_period > 0 && sample_count >= impulse_start &&
        (sample_count - impulse_start) % impulse_period < impulse_length) begin
      real     level  = tx.amplitude * $pow(10.0, impulse_db / 20.0) / $sqrt(2.0);
      pcpm_rng source = (impulse_rng != null) ? impulse_rng : rng;
      rot_i += level * source.gauss();
      rot_q += level * source.gauss();
      impulse_count++;
    end

    // DC and clipping
    // With clipping on, the DC offset is added ahead of the clip and the
    // clip level is scaled onto the converter's top code, as a converter
    // clips. Without it, the DC offset is added to the quantizer input.
    if (clip_fraction > 0.0) begin
      real rail = 1.0 - $pow(2.0, 1 - int'(sample_w));
      rot_i += dc_i;
      rot_q += dc_q;
      level = clip_level();
      clipped = rot_i > level || rot_i < -level || rot_q > level || rot_q < -level;
      if (clipped) clipped_count++;
      track_clip(clipped);
      if (rot_i > level)  rot_i = level;
      if (rot_i < -level) rot_i = -level;
      if (rot_q > level)  rot_q = level;
      if (rot_q < -level) rot_q = -level;
      i_value = rot_i * rail / level;
      q_value = rot_q * rail / level;
    end else begin
      i_value = rot_i + dc_i;
      q_value = rot_q + dc_q;
    end
    output_sum_i += i_value;
    output_sum_q += q_value;
    sample_count++;
  endfunction

  function bit [31:0] next_word();
    real i_value;
    real q_value;
    next_sample(i_value, q_value);
    return pack(quantize(i_value), quantize(q_value));
  endfunction

endclass
