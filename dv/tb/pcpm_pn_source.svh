// ============================================================================
// pcpm_pn_source.svh : unframed PN bit stream for the PN tester
// ============================================================================
// The sequence obeys g(n) = XOR of g(n-i-1) over the tap bits i, which is the
// recurrence of the PN tester, so the same length and taps program both.

class pcpm_pn_source extends pcpm_frame_gen;

  int unsigned     length = 15;
  bit [30:0]       taps   = 31'h6000;
  bit              invert;
  int unsigned     skip;            // bits dropped from the stream, once
  bit              flips[longint unsigned];   // bits sent inverted, by index
  bit [30:0]       history;         // bit i is g(n-1-i)
  longint unsigned bits_sent;

  function new(int unsigned length = 15, bit [30:0] taps = 31'h6000);
    super.new();
    configure(length, taps);
  endfunction

  function void configure(int unsigned length, bit [30:0] taps);
    this.length = length;
    this.taps   = taps;
    history     = '0;
    for (int i = 0; i < length; i++) history[i] = 1'b1;
  endfunction

  function bit [30:0] tap_mask();
    bit [30:0] mask = '0;
    for (int i = 0; i < length; i++) mask[i] = taps[i];
    return mask;
  endfunction

  function bit step();
    bit value = ^(history & tap_mask());
    history = {history[29:0], value};
    return value;
  endfunction

  // Sequence from the present state, without advancing it
  function void peek(int unsigned count, ref bit bits_out[]);
    bit [30:0] saved = history;
    bits_out = new[count];
    foreach (bits_out[n]) bits_out[n] = step();
    history = saved;
  endfunction

  virtual function bit next_bit();
    bit flip;
    while (skip > 0) begin
      void'(step());
      skip--;
    end
    flip = flips.exists(bits_sent);
    bits_sent++;
    return step() ^ invert ^ flip;
  endfunction

endclass
