// ============================================================================
// pcpm_test_cap.svh : capture memory taps, triggers, read port, resets
// ============================================================================

localparam int CAP_WORDS = 4096;

typedef bit [31:0] pcpm_words_t[];

// Samples taken at the input port, with the clock of each transfer
bit [31:0]       sent_words[$];
longint unsigned sent_cycles[$];
bit              record_input;

task automatic input_recorder();
  forever begin
    @(posedge clk);
    if (record_input && s_axis.tvalid === 1'b1 && s_axis.tready === 1'b1) begin
      sent_words.push_back(s_axis.tdata);
      sent_cycles.push_back(cycle);
    end
  end
endtask

// Clock of the latest rise of irq, with one interrupt enabled at a time
longint unsigned irq_rise_cycle;
longint unsigned irq_rise_symbol;

task automatic irq_watcher();
  bit last = 0;
  forever begin
    @(posedge clk);
    if (irq === 1'b1 && !last) begin
      irq_rise_cycle  = cycle;
      irq_rise_symbol = tx.symbol_count;
    end
    last = irq === 1'b1;
  end
endtask

// ============================================================================
// Register access
// ============================================================================
function automatic bit [31:0] cap_cfg_word(bit [3:0] tap, bit [2:0] trigger, int unsigned post);
  return (32'(post) << PCPM_CAP_POST_LSB) | (32'(trigger) << PCPM_CAP_TRIG_LSB) | 32'(tap);
endfunction

task automatic cap_status(output bit [1:0] state, output bit wrapped, output bit [11:0] oldest);
  bit [31:0] data;
  host.read(PCPM_A_CAP_STATUS, data);
  check(data[31:28] == 0 && data[15:5] == 0 && data[3:2] == 0, $sformatf("CAP_STATUS unused bits 0x%08x", data));
  state   = data[1:0];
  wrapped = data[4];
  oldest  = data[27:16];
endtask

task automatic cap_wait_state(bit [1:0] wanted, longint unsigned budget, output bit reached);
  bit [1:0]        state;
  bit              wrapped;
  bit [11:0]       oldest;
  longint unsigned start = cycle;
  reached = 0;
  while (!reached && cycle - start < budget) begin
    repeat (200) @(posedge clk);
    cap_status(state, wrapped, oldest);
    reached = state == wanted;
  end
endtask

// CAP_DATA read that must complete with two wait states and no error
task automatic cap_read_data(output bit [31:0] data, input string what = "");
  bit error;
  host.transfer(0, PCPM_A_CAP_DATA, 32'h0, 4'h0, data, error);
  check(error === 1'b0 && host.last_waits == 2,
        $sformatf("%s CAP_DATA read when stopped: pslverr %b, %0d wait states", what, error, host.last_waits));
endtask

// CAP_DATA read that must be refused at once, leaving CAP_ADDR alone
task automatic cap_read_refused(string what);
  bit [31:0] data;
  bit [31:0] address;
  bit [31:0] after;
  bit        error;
  host.read(PCPM_A_CAP_ADDR, address);
  host.transfer(0, PCPM_A_CAP_DATA, 32'h0, 4'h0, data, error);
  check(error === 1'b1 && data == 0 && host.last_waits == 0,
        $sformatf("CAP_DATA read %s: pslverr %b, data 0x%08x, %0d wait states", what, error, data, host.last_waits));
  host.read(PCPM_A_CAP_ADDR, after);
  check(after == address, $sformatf("CAP_ADDR 0x%03x before and 0x%03x after a refused read %s", address, after, what));
endtask

// Read count words from address first, in order
task automatic cap_read_block(bit [11:0] first, int unsigned count, output pcpm_words_t words);
  bit [31:0] address;
  words = new[count];
  host.write(PCPM_A_CAP_ADDR, 32'(first));
  foreach (words[n]) cap_read_data(words[n]);
  host.read(PCPM_A_CAP_ADDR, address);
  check(address == 32'((first + count) % CAP_WORDS),
        $sformatf("CAP_ADDR 0x%03x after %0d reads from 0x%03x", address, count, first));
endtask

// ============================================================================
// Word checks
// ============================================================================
// SYMBOLS words: consecutive counts and decoded symbols equal to the sent
// ones, at a symbol offset that is found once and must then hold
function automatic int unsigned symbol_count_of(bit [31:0] word);
  return word[31:8];
endfunction

int symbol_offset;   // sent symbol index minus count, from the last check

function automatic void check_symbol_words(pcpm_words_t words, int unsigned first, int unsigned count,
                                           string what, bit in_track = 1);
  int          offset = -1;
  int unsigned gaps = 0;
  int unsigned wrong = 0;
  int unsigned states = 0;
  if (count == 0) return;
  for (int n = first + 1; n < first + count; n++)
    if (symbol_count_of(words[n % CAP_WORDS]) != ((symbol_count_of(words[(n-1) % CAP_WORDS]) + 1) & 24'hFF_FFFF))
      gaps++;
  check(gaps == 0, $sformatf("%s: %0d breaks in the symbol count over %0d words", what, gaps, count));

  // Offset from the sent symbols: the first candidate that matches 64 words
  for (int d = -int'(symbol_count_of(words[first % CAP_WORDS])); d < tx.symbol_log.size() && offset < 0; d++) begin
    bit good = 1;
    for (int n = 0; n < 64 && n < count && good; n++) begin
      int index = int'(symbol_count_of(words[(first + n) % CAP_WORDS])) + d;
      good = index >= 0 && index < tx.symbol_log.size() && tx.symbol_log[index] == words[(first + n) % CAP_WORDS][1:0];
    end
    if (good) offset = d;
  end
  check(offset >= 0, $sformatf("%s: decoded symbols found in the sent ones", what));
  symbol_offset = offset;
  if (offset < 0) return;
  for (int n = 0; n < count; n++) begin
    bit [31:0] word  = words[(first + n) % CAP_WORDS];
    int        index = int'(symbol_count_of(word)) + offset;
    if (index >= tx.symbol_log.size() || tx.symbol_log[index] != word[1:0]) wrong++;
    if (in_track && (word[4:2] != PCPM_ACQ_TRACK || word[7:6] != PCPM_FRM_LOCK)) states++;
  end
  note($sformatf("%s: %0d symbol words from count %0d, sent symbol offset %0d", what, count,
                 symbol_count_of(words[first % CAP_WORDS]), offset));
  check(wrong == 0, $sformatf("%s: %0d of %0d decoded symbols differ from the sent ones", what, wrong, count));
  check(states == 0, $sformatf("%s: %0d of %0d words not in TRACK and frame LOCK", what, states, count));
endfunction

// INPUT words equal a run of sent samples, with AGC and DC removal off.
// Blanked samples read zero. Returns the index of the first word's sample.
function automatic int check_input_words(pcpm_words_t words, int unsigned first, int unsigned count,
                                         string what, bit blank_allowed, output int unsigned blanked);
  int start = -1;
  int unsigned wrong = 0;
  blanked = 0;
  if (count == 0) return -1;
  for (int j = sent_words.size() - 1; j >= 0 && start < 0; j--) begin
    bit good = 1;
    for (int n = 0; n < 16 && good; n++)
      good = j + n < sent_words.size() && sent_words[j + n] == words[(first + n) % CAP_WORDS];
    if (good) start = j;
  end
  check(start >= 0, $sformatf("%s: captured input found in the sent samples", what));
  if (start < 0) return -1;
  for (int n = 0; n < count; n++) begin
    bit [31:0] word = words[(first + n) % CAP_WORDS];
    if (start + n >= sent_words.size()) wrong++;
    else if (word == 0 && blank_allowed) blanked++;
    else if (word != sent_words[start + n]) wrong++;
  end
  check(wrong == 0, $sformatf("%s: %0d of %0d input words differ from the sent samples", what, wrong, count));
  return start;
endfunction

// Magnitude of a packed complex word
function automatic real magnitude_of(bit [31:0] word);
  real i_value = real'($signed(word[15:0]));
  real q_value = real'($signed(word[31:16]));
  return $sqrt(i_value * i_value + q_value * q_value);
endfunction

function automatic real phase_of(bit [31:0] word);
  return $atan2(real'($signed(word[31:16])), real'($signed(word[15:0])));
endfunction

// Resampled and derotated samples of a constant-envelope signal at high
// Eb/N0: a steady magnitude and a phase that moves by less than the
// largest CPM step of a quarter symbol plus the carrier offset
function automatic void check_sample_words(pcpm_words_t words, int unsigned first, int unsigned count,
                                           string what, real step_limit);
  real         mean = 0.0;
  int unsigned off_level = 0;
  int unsigned jumps = 0;
  for (int n = 0; n < count; n++) mean += magnitude_of(words[(first + n) % CAP_WORDS]);
  mean = mean / count;
  for (int n = 0; n < count; n++) begin
    real level = magnitude_of(words[(first + n) % CAP_WORDS]);
    if (level < 0.7 * mean || level > 1.3 * mean) off_level++;
    if (n > 0) begin
      real step = phase_of(words[(first + n) % CAP_WORDS]) - phase_of(words[(first + n - 1) % CAP_WORDS]);
      while (step > pcpm_pi) step -= 2.0 * pcpm_pi;
      while (step < -pcpm_pi) step += 2.0 * pcpm_pi;
      if (step > step_limit || step < -step_limit) jumps++;
    end
  end
  check(mean > 1000.0, $sformatf("%s: mean magnitude %.0f", what, mean));
  check(off_level <= count / 100, $sformatf("%s: %0d of %0d words off the mean magnitude %.0f",
                                            what, off_level, count, mean));
  check(jumps <= count / 100, $sformatf("%s: %0d of %0d phase steps above %.2f rad", what, jumps, count, step_limit));
endfunction

// Y_on of the decided symbol: real part positive and ahead of the
// imaginary part once the carrier is locked
function automatic void check_yon_words(pcpm_words_t words, int unsigned first, int unsigned count, string what);
  int unsigned bad = 0;
  for (int n = 0; n < count; n++) begin
    real re = real'($signed(words[(first + n) % CAP_WORDS][15:0]));
    real im = real'($signed(words[(first + n) % CAP_WORDS][31:16]));
    if (re <= 0.0 || im > 0.5 * re || im < -0.5 * re) bad++;
  end
  check(bad <= count / 100, $sformatf("%s: %0d of %0d Y_on words off the real axis", what, bad, count));
endfunction

// Loop errors of a locked link scatter around zero
function automatic void check_loop_words(pcpm_words_t words, int unsigned first, int unsigned count, string what);
  real sum[2] = '{0.0, 0.0};
  real square[2] = '{0.0, 0.0};
  for (int n = 0; n < count; n++) begin
    bit [31:0] word = words[(first + n) % CAP_WORDS];
    real values[2];
    values[0] = real'($signed(word[15:0]));
    values[1] = real'($signed(word[31:16]));
    foreach (values[f]) begin
      sum[f]    += values[f];
      square[f] += values[f] * values[f];
    end
  end
  foreach (sum[f]) begin
    real mean = sum[f] / count;
    real rms  = $sqrt(square[f] / count);
    check(rms > 0.0 && (mean < 0.5 * rms && mean > -0.5 * rms),
          $sformatf("%s: %s error mean %.1f, rms %.1f", what, f == 0 ? "carrier" : "timing", mean, rms));
  end
endfunction

// NCO words against the channel's carrier offset, in cycles per resampler
// sample times 2^32 at 4 samples per symbol
function automatic void check_nco_words(pcpm_words_t words, int unsigned first, int unsigned count, string what);
  real         expected = channel.freq_offset / 4.0 * 4294967296.0;
  int unsigned off = 0;
  for (int n = 0; n < count; n++) begin
    real value = real'($signed(words[(first + n) % CAP_WORDS]));
    if (value < expected - 0.05 * (expected < 0 ? -expected : expected) - 20000.0 ||
        value > expected + 0.05 * (expected < 0 ? -expected : expected) + 20000.0) off++;
  end
  check(off == 0, $sformatf("%s: %0d of %0d NCO words off %.0f by more than 5%%", what, off, count, expected));
endfunction

// ============================================================================
// Capture link
// ============================================================================
// AGC and DC removal are off, so the INPUT tap carries the sent samples
// unchanged (a gain of 1.0 from reset). The sent symbols are kept.
task automatic start_cap_link(pcpm_link_t link);
  bit [31:0] status;
  link.clocks_per_symbol = 20.0;
  link.frames_wanted     = 1;
  link = link_overrides(link);
  tx.keep_symbols = 1;
  setup_link(link);
  apply_reset();
  @(posedge clk);
  program_link(link);
  host.write(PCPM_A_IN_AGC, PCPM_R_IN_AGC & ~(32'h1 << 24));
  host.write(PCPM_A_IN_DC,  PCPM_R_IN_DC & ~(32'h1 << 8));
  host.write(PCPM_A_CTRL,   32'h0000_0001);
  record_input   = 1;
  source.enabled = 1;
  fork
    input_recorder();
    irq_watcher();
  join_none
  wait_frames(1, link_budget(link), status);
  check(scoreboard.frames_ok >= 1, $sformatf("link framed: %s", status_text(status)));
endtask

// Check the valid words of a finished capture by tap
task automatic check_tap_words(bit [3:0] tap, pcpm_words_t words, int unsigned first, int unsigned count,
                               string what, bit blank_allowed = 0);
  int unsigned blanked;
  real         step_limit = 2.0 * pcpm_pi * (tx.k1 / 16.0) * 3.0 * 0.25 + 0.6;
  case (tap)
    PCPM_TAP_INPUT:    void'(check_input_words(words, first, count, what, blank_allowed, blanked));
    PCPM_TAP_RSMP:     check_sample_words(words, first, count, what, step_limit);
    PCPM_TAP_DEROT:    check_sample_words(words, first, count, what, step_limit);
    PCPM_TAP_YON:      check_yon_words(words, first, count, what);
    PCPM_TAP_LOOP_ERR: check_loop_words(words, first, count, what);
    PCPM_TAP_NCO_FREQ: check_nco_words(words, first, count, what);
    PCPM_TAP_SYMBOLS:  check_symbol_words(words, first, count, what);
    default:           ;
  endcase
endtask

// ============================================================================
// Post-trigger counts, wrap, oldest address and full readback
// ============================================================================
// SYMBOLS tap with a software trigger. Counts 4,096, 0, 1 and 4,095 in that
// order, so the word left at the trigger address of the count-0 capture
// is one of the earlier capture's.
task automatic test_cap_post();
  pcpm_link_t      link = default_link();
  int unsigned     posts[4] = '{4096, 0, 1, 4095};
  int unsigned     armed_symbols[4] = '{1000, 300, 5000, 200};
  pcpm_words_t     words;
  bit [1:0]        state;
  bit              wrapped;
  bit [11:0]       oldest;
  bit [31:0]       data;
  bit [11:0]       trigger_address;
  longint unsigned arm_symbol;
  longint unsigned trigger_symbol;
  bit              reached;

  watchdog_cycles = 3_000_000;
  start_cap_link(link);

  foreach (posts[p]) begin
    int unsigned post = posts[p];
    int unsigned end_address;
    bit          expect_wrap;
    int unsigned valid;
    string       what = $sformatf("post-trigger count %0d", post);

    host.write(PCPM_A_IRQ_STATUS, 32'hFFF);
    host.write(PCPM_A_IRQ_ENABLE, 32'h1 << PCPM_IRQ_CAP_DONE);
    host.write(PCPM_A_CAP_CFG, cap_cfg_word(PCPM_TAP_SYMBOLS, PCPM_TRIG_SOFTWARE, post));
    host.write(PCPM_A_CAP_CTRL, 32'h1 << PCPM_CAP_ARM);
    arm_symbol = tx.symbol_count;
    @(posedge clk);
    cap_status(state, wrapped, oldest);
    check(state == PCPM_CAP_ARMED && !wrapped && oldest == 0,
          $sformatf("%s: ARM gives state %0d, wrapped %b, oldest 0x%03x", what, state, wrapped, oldest));
    wait_symbols(armed_symbols[p]);

    // Trigger in cycle A: the state reads ARMED in A+1 and moves at its end
    host.write(PCPM_A_CAP_CTRL, 32'h1 << PCPM_CAP_TRIGGER);
    trigger_symbol = tx.symbol_count;
    cap_status(state, wrapped, oldest);
    check(state == PCPM_CAP_ARMED, $sformatf("%s: state %0d in the cycle after the TRIGGER write", what, state));
    cap_status(state, wrapped, oldest);
    check(state == ((post == 0) ? PCPM_CAP_DONE : PCPM_CAP_TRIGGERED) || (post == 1 && state == PCPM_CAP_DONE),
          $sformatf("%s: state %0d two cycles after the TRIGGER write", what, state));
    cap_wait_state(PCPM_CAP_DONE, longint'((post + 100) * link.clocks_per_symbol) + 10_000, reached);
    check(reached, $sformatf("%s: DONE", what));
    host.read_check(PCPM_A_IRQ_STATUS, 32'h1 << PCPM_IRQ_CAP_DONE, 32'h1 << PCPM_IRQ_CAP_DONE, {what, ": CAP_DONE"});
    check(irq === 1'b1, $sformatf("%s: irq with CAP_DONE enabled", what));

    // Addresses
    host.read(PCPM_A_CAP_TRIG_ADDR, data);
    check(data[31:12] == 0, $sformatf("%s: CAP_TRIG_ADDR unused bits 0x%08x", what, data));
    trigger_address = data[11:0];
    cap_status(state, wrapped, oldest);
    end_address = (trigger_address + post) % CAP_WORDS;
    expect_wrap = (trigger_symbol - arm_symbol) + post >= CAP_WORDS;
    check(wrapped == expect_wrap, $sformatf("%s: WRAPPED %b after about %0d words", what, wrapped,
                                            trigger_symbol - arm_symbol + post));
    check(oldest == (wrapped ? end_address : 0),
          $sformatf("%s: oldest 0x%03x, trigger address 0x%03x, wrapped %b", what, oldest, trigger_address, wrapped));
    if (trigger_symbol - arm_symbol < 4000)
      check(trigger_address + 8 >= (trigger_symbol - arm_symbol) && trigger_address <= (trigger_symbol - arm_symbol) + 8,
            $sformatf("%s: trigger address 0x%03x after %0d symbols armed", what, trigger_address,
                      trigger_symbol - arm_symbol));

    // Whole memory from the oldest word
    cap_read_block(oldest, CAP_WORDS, words);
    valid = wrapped ? CAP_WORDS : end_address;
    check_symbol_words(words, 0, valid, what);
    if (valid > 0) begin
      int unsigned last_index = valid - 1;
      check(((oldest + last_index) % CAP_WORDS) == ((end_address + CAP_WORDS - 1) % CAP_WORDS),
            $sformatf("%s: last word at 0x%03x", what, (oldest + last_index) % CAP_WORDS));
    end
    if (post == 0 && !wrapped)
      check(symbol_count_of(words[trigger_address]) != ((symbol_count_of(words[trigger_address - 1]) + 1) & 24'hFF_FFFF),
            $sformatf("%s: no word written at the trigger address", what));
    if (post == 4096)
      check(oldest == trigger_address, $sformatf("%s: the trigger word is the oldest", what));
  end
endtask

// ============================================================================
// Every tap with one trigger
// ============================================================================
// +TRIG picks the trigger: soft, lock, loss, frame or impulse. Each tap is
// captured with 2,048 post-trigger words, and the trigger is caused by the
// testbench: a software write, an acquisition restart, a 500-symbol
// dropout, a frame commit, or an impulse burst.
task automatic cause_trigger(bit [2:0] trigger, int unsigned round);
  pcpm_fade_t fade;
  case (trigger)
    PCPM_TRIG_LOCK:       host.write(PCPM_A_CTRL, 32'h0000_0005);
    PCPM_TRIG_LOSS: begin
      fade.start   = channel.sample_count + 10;
      fade.length  = 500 * 5;
      fade.gain_db = -300.0;
      channel.fades.push_back(fade);
    end
    PCPM_TRIG_FRAME_LOCK: begin
      host.write(PCPM_A_SYNC_CFG, PCPM_R_SYNC_CFG + ((round % 2 == 0) ? 32'h100 : 32'h0));
      host.write(PCPM_A_COMMIT, 32'h1);
    end
    PCPM_TRIG_IMPULSE: begin
      channel.impulse_start  = channel.sample_count + 20;
      channel.impulse_period = 64'hFFFF_FFFF;
      channel.impulse_length = 50;
      channel.impulse_db     = 20.0;
    end
    default:              host.write(PCPM_A_CAP_CTRL, 32'h1 << PCPM_CAP_TRIGGER);
  endcase
endtask

function automatic int unsigned irq_bit_of(bit [2:0] trigger);
  case (trigger)
    PCPM_TRIG_LOCK:       return PCPM_IRQ_LOCK;
    PCPM_TRIG_LOSS:       return PCPM_IRQ_LOST;
    PCPM_TRIG_FRAME_LOCK: return PCPM_IRQ_FRAME_LOCK;
    PCPM_TRIG_IMPULSE:    return PCPM_IRQ_IMPULSE;
    default:              return PCPM_IRQ_CAP_DONE;
  endcase
endfunction

task automatic test_cap_trigger();
  pcpm_link_t      link = default_link();
  string           name = "soft";
  bit [2:0]        trigger;
  int unsigned     post = 2048;
  pcpm_words_t     words;
  bit [1:0]        state;
  bit              wrapped;
  bit [11:0]       oldest;
  bit [31:0]       data;
  bit              reached;
  longint unsigned event_cycle;
  longint unsigned impulse_sample;

  void'($value$plusargs("TRIG=%s", name));
  case (name)
    "lock":    trigger = PCPM_TRIG_LOCK;
    "loss":    trigger = PCPM_TRIG_LOSS;
    "frame":   trigger = PCPM_TRIG_FRAME_LOCK;
    "impulse": trigger = PCPM_TRIG_IMPULSE;
    default:   trigger = PCPM_TRIG_SOFTWARE;
  endcase
  watchdog_cycles = 12_000_000;
  start_cap_link(link);

  for (int tap = 0; tap <= 6; tap++) begin
    string       what = $sformatf("trigger %s, tap %0d", name, tap);
    bit [11:0]   trigger_address;
    int unsigned valid;
    int unsigned first;

    // Link settled and framed before each capture
    wait_symbols(1500);
    host.write(PCPM_A_IRQ_STATUS, 32'hFFF);
    host.write(PCPM_A_IRQ_ENABLE, 32'h1 << irq_bit_of(trigger));
    host.write(PCPM_A_CAP_CFG, cap_cfg_word(4'(tap), trigger, post));
    host.write(PCPM_A_CAP_CTRL, 32'h1 << PCPM_CAP_ARM);
    wait_symbols(2000);
    cap_status(state, wrapped, oldest);
    check(state == PCPM_CAP_ARMED, $sformatf("%s: ARMED before the event, state %0d", what, state));
    if (state != PCPM_CAP_ARMED) return;

    irq_rise_cycle = 0;
    symbol_offset  = -1;
    impulse_sample = channel.sample_count + 20;
    cause_trigger(trigger, tap);
    cap_wait_state(PCPM_CAP_DONE, 8000 * 20, reached);
    check(reached, $sformatf("%s: DONE", what));
    event_cycle = irq_rise_cycle;
    if (trigger != PCPM_TRIG_SOFTWARE)
      check(event_cycle > 0, $sformatf("%s: the event was seen on irq", what));
    host.write(PCPM_A_IRQ_ENABLE, 32'h0);
    if (trigger == PCPM_TRIG_LOCK) host.write(PCPM_A_CTRL, 32'h0000_0001);

    host.read(PCPM_A_CAP_TRIG_ADDR, data);
    trigger_address = data[11:0];
    cap_status(state, wrapped, oldest);
    check(oldest == (wrapped ? (trigger_address + post) % CAP_WORDS : 0),
          $sformatf("%s: oldest 0x%03x, trigger address 0x%03x", what, oldest, trigger_address));
    cap_read_block(oldest, CAP_WORDS, words);
    valid = wrapped ? CAP_WORDS : (trigger_address + post) % CAP_WORDS;
    first = (trigger_address + CAP_WORDS - oldest) % CAP_WORDS;   // trigger word in read order
    note($sformatf("%s: trigger address 0x%03x, wrapped %b, oldest 0x%03x, event at clock %0d, trigger word 0x%08x",
                   what, trigger_address, wrapped, oldest, event_cycle, words[first]));

    // Tap contents: SYMBOLS and the loop taps from a locked link only,
    // around the event where the link is lost or restarts
    if (trigger == PCPM_TRIG_SOFTWARE || trigger == PCPM_TRIG_IMPULSE) begin
      if (tap == PCPM_TAP_INPUT) check_tap_words(4'(tap), words, 0, valid, what, trigger == PCPM_TRIG_IMPULSE);
      else if (first >= 64) check_tap_words(4'(tap), words, 0, first - 16, what);
    end else if (tap == PCPM_TAP_INPUT) begin
      check_tap_words(4'(tap), words, 0, valid, what);
    end else if (tap == PCPM_TAP_NCO_FREQ || tap == PCPM_TAP_YON || tap == PCPM_TAP_LOOP_ERR) begin
      if (trigger == PCPM_TRIG_FRAME_LOCK)
        check_tap_words(4'(tap), words, first - 1024, 1000, what);
      else if (trigger == PCPM_TRIG_LOSS)
        check_tap_words(4'(tap), words, first - 1600, 1000, what);
      else
        check_tap_words(4'(tap), words, first + 1024, 1000, what);
    end else if (tap == PCPM_TAP_SYMBOLS) begin
      bit [31:0] at  = words[first];
      bit [31:0] pre = words[(first + CAP_WORDS - 1) % CAP_WORDS];
      case (trigger)
        PCPM_TRIG_LOCK:       check_symbol_words(words, first + 256, valid - first - 256, what, 0);
        PCPM_TRIG_LOSS:       check_symbol_words(words, 0, first - 600, what);
        PCPM_TRIG_FRAME_LOCK: check_symbol_words(words, 0, valid, what, 0);
        default:              check_symbol_words(words, 0, valid, what);
      endcase

      // The trigger word is the symbol being decided at the event, one
      // decision delay behind the transmitter
      if (trigger != PCPM_TRIG_SOFTWARE && symbol_offset >= 0) begin
        longint signed delay = longint'(irq_rise_symbol) - (longint'(symbol_count_of(words[first])) + symbol_offset);
        note($sformatf("%s: trigger word sent %0d symbols before the event", what, delay));
        check(delay >= 0 && delay <= 200, $sformatf("%s: trigger word sent %0d symbols before the event", what, delay));
      end
      case (trigger)
        PCPM_TRIG_LOCK:
          check(at[4:2] == PCPM_ACQ_TRACK && pre[4:2] != PCPM_ACQ_TRACK,
                $sformatf("%s: state %0d before and %0d at the trigger word", what, pre[4:2], at[4:2]));
        PCPM_TRIG_LOSS:
          check(at[4:2] == PCPM_ACQ_LOST && pre[4:2] != PCPM_ACQ_LOST,
                $sformatf("%s: state %0d before and %0d at the trigger word", what, pre[4:2], at[4:2]));
        PCPM_TRIG_FRAME_LOCK:
          check(at[7:6] == PCPM_FRM_LOCK && pre[7:6] != PCPM_FRM_LOCK,
                $sformatf("%s: frame state %0d before and %0d at the trigger word", what, pre[7:6], at[7:6]));
        default: ;
      endcase
    end

    // The trigger word of the INPUT tap is a sample taken near the event
    if (tap == PCPM_TAP_INPUT && trigger != PCPM_TRIG_SOFTWARE) begin
      int unsigned blanked;
      int          start = check_input_words(words, 0, valid, {what, ", trigger word"},
                                               trigger == PCPM_TRIG_IMPULSE, blanked);
      if (start >= 0 && start + first < sent_cycles.size()) begin
        longint unsigned taken = sent_cycles[start + first];
        note($sformatf("%s: trigger word is sample %0d, taken at clock %0d", what, start + first, taken));
        check(taken + 64 >= event_cycle && taken <= event_cycle + 16,
              $sformatf("%s: trigger sample taken at clock %0d, event on irq at %0d", what, taken, event_cycle));
        if (trigger == PCPM_TRIG_IMPULSE) begin
          check(words[first] == 0 && blanked > 0 && blanked <= 200,
                $sformatf("%s: trigger word 0x%08x, %0d words blanked", what, words[first], blanked));
          check(start + first >= impulse_sample - 1 && start + first < impulse_sample + 50,
                $sformatf("%s: trigger at sample %0d, burst from %0d", what, start + first, impulse_sample));
        end
      end
    end

    // Back to a framed link for the next tap
    if (trigger == PCPM_TRIG_LOSS || trigger == PCPM_TRIG_LOCK || trigger == PCPM_TRIG_FRAME_LOCK) begin
      int unsigned good = scoreboard.frames_ok;
      wait_frames(good + 1, 8000 * 20, data);
      check(scoreboard.frames_ok > good, $sformatf("%s: framed again", what));
    end
    channel.impulse_period = 0;
  end
endtask

// ============================================================================
// Read port rules and resets in mid-capture
// ============================================================================
task automatic test_cap_reads();
  pcpm_link_t  link = default_link();
  pcpm_words_t words;
  pcpm_words_t again;
  bit [1:0]    state;
  bit          wrapped;
  bit [11:0]   oldest;
  bit [31:0]   data;
  bit          reached;
  bit          error;

  watchdog_cycles = 3_000_000;

  // Idle after the chip reset
  apply_reset();
  repeat (4) @(posedge clk);
  host.read_check(PCPM_A_CAP_CFG, PCPM_R_CAP_CFG, 32'hFFFF_FFFF, "CAP_CFG reset value");
  host.read_check(PCPM_A_CAP_STATUS, 32'h0, 32'hFFFF_FFFF, "CAP_STATUS reset value");
  host.read_check(PCPM_A_CAP_ADDR, 32'h0, 32'hFFFF_FFFF, "CAP_ADDR reset value");
  cap_read_data(data, "IDLE after reset");
  host.read_check(PCPM_A_CAP_ADDR, 32'h1, 32'hFFFF_FFFF, "CAP_ADDR after one read");
  host.write(PCPM_A_CAP_ADDR, 32'hFFF);
  cap_read_data(data, "at 0xFFF");
  host.read_check(PCPM_A_CAP_ADDR, 32'h0, 32'hFFFF_FFFF, "CAP_ADDR wraps");
  host.write(PCPM_A_CAP_CTRL, 32'h1 << PCPM_CAP_ARM);
  @(posedge clk);
  host.read_check(PCPM_A_CAP_STATUS, 32'h1, 32'h3, "ARM accepted with the datapath idle");
  host.write(PCPM_A_CAP_CTRL, 32'h1 << PCPM_CAP_STOP);
  host.read(PCPM_A_CAP_STATUS, data);
  host.read_check(PCPM_A_CAP_STATUS, 32'h3, 32'h3, "STOP in ARMED enters DONE");

  start_cap_link(link);

  // Reads refused while ARMED and TRIGGERED
  host.write(PCPM_A_CAP_CFG, cap_cfg_word(PCPM_TAP_SYMBOLS, PCPM_TRIG_SOFTWARE, 4096));
  host.write(PCPM_A_CAP_ADDR, 32'h123);
  host.write(PCPM_A_CAP_CTRL, 32'h1 << PCPM_CAP_ARM);
  wait_symbols(100);
  cap_read_refused("in ARMED");
  host.write(PCPM_A_CAP_CTRL, 32'h1 << PCPM_CAP_TRIGGER);
  wait_symbols(100);
  cap_status(state, wrapped, oldest);
  check(state == PCPM_CAP_TRIGGERED, $sformatf("TRIGGERED, state %0d", state));
  cap_read_refused("in TRIGGERED");
  host.read_check(PCPM_A_CAP_ADDR, 32'h123, 32'hFFF, "CAP_ADDR kept through refused reads");

  // Stop, then reads with two wait states in order
  host.write(PCPM_A_CAP_CTRL, 32'h1 << PCPM_CAP_STOP);
  host.read(PCPM_A_CAP_STATUS, data);
  host.read_check(PCPM_A_CAP_STATUS, 32'h3, 32'h3, "STOP in TRIGGERED enters DONE");
  cap_read_block(0, 256, words);
  check_symbol_words(words, 0, 200, "words before STOP");

  // Collisions of section 10.4, each state read two cycles after the write
  host.write(PCPM_A_CAP_CTRL, (32'h1 << PCPM_CAP_ARM) | (32'h1 << PCPM_CAP_TRIGGER));
  @(posedge clk);
  host.read_check(PCPM_A_CAP_STATUS, 32'h1, 32'h3, "TRIGGER and ARM in one write from DONE: armed");
  wait_symbols(50);
  host.read_check(PCPM_A_CAP_STATUS, 32'h1, 32'h3, "TRIGGER and ARM in one write: the trigger ignored");
  host.read(PCPM_A_CAP_TRIG_ADDR, data);
  host.write(PCPM_A_CAP_CTRL, (32'h1 << PCPM_CAP_STOP) | (32'h1 << PCPM_CAP_TRIGGER));
  @(posedge clk);
  host.read_check(PCPM_A_CAP_STATUS, 32'h3, 32'h3, "STOP and TRIGGER in ARMED: DONE");
  host.read_check(PCPM_A_CAP_TRIG_ADDR, data, 32'hFFF, "STOP and TRIGGER in ARMED: CAP_TRIG_ADDR unchanged");
  host.write(PCPM_A_CAP_CTRL, 32'h1 << PCPM_CAP_TRIGGER);
  @(posedge clk);
  host.read_check(PCPM_A_CAP_STATUS, 32'h3, 32'h3, "TRIGGER in DONE ignored");

  // ARM write, then a CAP_DATA read set up in A+1
  host.write(PCPM_A_CAP_CTRL, 32'h1 << PCPM_CAP_ARM);
  host.transfer(0, PCPM_A_CAP_DATA, 32'h0, 4'h0, data, error);
  check(error === 1'b1 && data == 0 && host.last_waits == 0,
        $sformatf("CAP_DATA read set up in A+1 of an ARM write: pslverr %b, data 0x%08x, %0d wait states",
                  error, data, host.last_waits));
  host.write(PCPM_A_CAP_CTRL, (32'h1 << PCPM_CAP_ARM) | (32'h1 << PCPM_CAP_STOP));
  @(posedge clk);
  host.read_check(PCPM_A_CAP_STATUS, 32'h3, 32'h3, "ARM and STOP in ARMED: DONE");

  // Post-trigger count latched at the trigger, ARM ignored in TRIGGERED
  host.write(PCPM_A_CAP_CFG, cap_cfg_word(PCPM_TAP_SYMBOLS, PCPM_TRIG_SOFTWARE, 100));
  host.write(PCPM_A_CAP_CTRL, 32'h1 << PCPM_CAP_ARM);
  wait_symbols(50);
  host.write(PCPM_A_CAP_CTRL, 32'h1 << PCPM_CAP_TRIGGER);
  host.write(PCPM_A_CAP_CFG, cap_cfg_word(PCPM_TAP_SYMBOLS, PCPM_TRIG_SOFTWARE, 4000));
  host.write(PCPM_A_CAP_CTRL, 32'h1 << PCPM_CAP_ARM);
  @(posedge clk);
  host.read_check(PCPM_A_CAP_STATUS, 32'h2, 32'h3, "ARM in TRIGGERED ignored");
  host.read(PCPM_A_CAP_TRIG_ADDR, data);
  wait_symbols(150);
  host.read_check(PCPM_A_CAP_STATUS, 32'h3, 32'h3, "DONE after the 100 words latched at the trigger");
  begin
    bit [11:0] trigger_address = data[11:0];
    cap_read_block(0, 512, words);
    check_symbol_words(words, 0, trigger_address + 100, "capture with the count latched");
    check(symbol_count_of(words[trigger_address + 100]) !=
          ((symbol_count_of(words[trigger_address + 99]) + 1) & 24'hFF_FFFF),
          "no word past the 100 post-trigger words");
  end

  // Soft reset in mid-capture
  host.write(PCPM_A_CAP_CFG, cap_cfg_word(PCPM_TAP_SYMBOLS, PCPM_TRIG_SOFTWARE, 100));
  host.write(PCPM_A_CAP_CTRL, 32'h1 << PCPM_CAP_ARM);
  wait_symbols(300);
  host.write(PCPM_A_CAP_ADDR, 32'h10);
  host.write(PCPM_A_CTRL, 32'h0000_0003);
  repeat (2) @(posedge clk);
  cap_status(state, wrapped, oldest);
  check(state == PCPM_CAP_IDLE, $sformatf("soft reset returns the capture to IDLE, state %0d", state));
  host.read_check(PCPM_A_STATUS, 32'h0 << PCPM_ST_CAP_LSB, 32'h3 << PCPM_ST_CAP_LSB, "STATUS.CAP_STATE in soft reset");
  cap_read_refused("in the soft reset");
  host.read_check(PCPM_A_CAP_CFG, cap_cfg_word(PCPM_TAP_SYMBOLS, PCPM_TRIG_SOFTWARE, 100), 32'hFFFF_FFFF,
                  "CAP_CFG kept in the soft reset");

  // SOFT_RST cleared in cycle A: a read set up in A+1 is still refused
  host.write(PCPM_A_CTRL, 32'h0000_0001);
  host.transfer(0, PCPM_A_CAP_DATA, 32'h0, 4'h0, data, error);
  check(error === 1'b1 && host.last_waits == 0, $sformatf("CAP_DATA read set up in A+1 after the soft reset: pslverr %b, %0d wait states",
                                                         error, host.last_waits));

  // Again, with the read set up in A+3, the first cycle out of reset
  host.write(PCPM_A_CTRL, 32'h0000_0003);
  repeat (4) @(posedge clk);
  host.write(PCPM_A_CTRL, 32'h0000_0001);
  repeat (2) @(posedge clk);
  cap_read_data(data, "set up in the first cycle after the soft reset");
  host.read_check(PCPM_A_CAP_ADDR, 32'h11, 32'hFFF, "CAP_ADDR after the first read");
  cap_read_block(0, 256, again);
  check(again[16] == data, $sformatf("first read after the soft reset 0x%08x, word 0x10 0x%08x", data, again[16]));
  check_symbol_words(again, 0, 200, "words written before the soft reset", 0);

  // Chip reset in mid-capture, CAP_STATUS read in the first cycle after it
  wait_symbols(3000);
  host.write(PCPM_A_CAP_CFG, cap_cfg_word(PCPM_TAP_SYMBOLS, PCPM_TRIG_SOFTWARE, 2000));
  host.write(PCPM_A_CAP_CTRL, 32'h1 << PCPM_CAP_ARM);
  wait_symbols(300);
  host.write(PCPM_A_CAP_CTRL, 32'h1 << PCPM_CAP_TRIGGER);
  wait_symbols(100);
  #(pcpm_clock_period * 0.3);
  rst_n = 1'b0;
  model.reset();
  repeat (8) @(posedge clk);
  rst_n <= 1'b1;
  repeat (2) @(posedge clk);
  host.read(PCPM_A_CAP_STATUS, data);
  check(data == 0 && host.last_waits == 0,
        $sformatf("CAP_STATUS 0x%08x with %0d wait states in the first cycle after the chip reset", data, host.last_waits));
  host.read_check(PCPM_A_CAP_CFG, PCPM_R_CAP_CFG, 32'hFFFF_FFFF, "CAP_CFG after the chip reset");
  host.read_check(PCPM_A_CAP_ADDR, 32'h0, 32'hFFFF_FFFF, "CAP_ADDR after the chip reset");
  cap_read_block(0, 512, words);
  check_symbol_words(words, 0, 350, "words kept through the chip reset", 0);

  // CAP_DATA as the first access after a chip reset
  #(pcpm_clock_period * 0.3);
  rst_n = 1'b0;
  model.reset();
  repeat (8) @(posedge clk);
  rst_n <= 1'b1;
  repeat (2) @(posedge clk);
  cap_read_data(data, "first access after the chip reset");
  check(data == words[0], $sformatf("word 0 after a second chip reset 0x%08x, before 0x%08x", data, words[0]));
endtask

// ============================================================================
// RSMP words against an independent resampler
// ============================================================================
// With acquisition off the timing loop is cleared in every clock, so the
// Farrow step is FARROW_STEP alone. With the CIC at 1, the half-band in
// bypass and AGC and DC removal off, the resampler output follows from the
// sent samples through the Farrow control and Catmull-Rom kernel of the
// resampler chapter, which are written out here.
function automatic int sat16(longint signed value);
  if (value > 32767) return 32767;
  if (value < -32768) return -32768;
  return int'(value);
endfunction

function automatic void farrow_outputs(bit [31:0] step, ref bit [31:0] outputs[$]);
  int              window[2][4];   // rail, tap: p0 the newest
  longint signed   position = longint'(3) << 30;
  longint signed   one = longint'(1) << 30;
  outputs.delete();
  foreach (window[r, t]) window[r][t] = 0;
  foreach (sent_words[n]) begin
    for (int r = 0; r < 2; r++) begin
      for (int t = 3; t > 0; t--) window[r][t] = window[r][t-1];
      window[r][0] = $signed(sent_words[n][16*r +: 16]);
    end
    position -= one;
    repeat (2) begin
      if (position < one) begin
        longint signed u  = position >>> 14;
        longint signed u2 = (u * u) >>> 16;
        longint signed u3 = (u2 * u) >>> 16;
        longint signed weight[4];
        bit [31:0]     word;
        weight[0] = (u3 - u2 + 4) >>> 3;
        weight[1] = (4 * u2 - 3 * u3 + u + 4) >>> 3;
        weight[2] = (3 * u3 - 5 * u2 + 131072 + 4) >>> 3;
        weight[3] = (2 * u2 - u3 - u + 4) >>> 3;
        for (int r = 0; r < 2; r++) begin
          longint signed sum = 0;
          for (int t = 0; t < 4; t++) sum += weight[t] * window[r][t];
          word[16*r +: 16] = 16'(sat16((sum + 8192) >>> 14));
        end
        outputs.push_back(word);
        position += longint'(step);
      end
    end
  end
endfunction

// Derotation of resampler output n by the tilt ramp alone, as the NCO
// chapter gives it for a frequency word and PLL phase of zero
function automatic bit [31:0] derotate(bit [31:0] sample, longint unsigned n, int ramp);
  bit [7:0]      angle = 8'((longint'(n) * ramp) % 256);
  int            table_value[2];   // cos, sin
  int            k = angle[5:0];
  longint signed i_value = $signed(sample[15:0]);
  longint signed q_value = $signed(sample[31:16]);
  bit [31:0]     word;
  case (angle[7:6])
    2'd0: begin table_value[0] =  sine_entry(63 - k); table_value[1] =  sine_entry(k);      end
    2'd1: begin table_value[0] = -sine_entry(k);      table_value[1] =  sine_entry(63 - k); end
    2'd2: begin table_value[0] = -sine_entry(63 - k); table_value[1] = -sine_entry(k);      end
    default: begin table_value[0] = sine_entry(k);    table_value[1] = -sine_entry(63 - k); end
  endcase
  word[15:0]  = 16'(sat16((i_value * table_value[0] + q_value * table_value[1] + 16384) >>> 15));
  word[31:16] = 16'(sat16((q_value * table_value[0] - i_value * table_value[1] + 16384) >>> 15));
  return word;
endfunction

function automatic int sine_entry(int k);
  return int'($floor(32767.0 * $sin((k + 0.5) * 2.0 * pcpm_pi / 256.0) + 0.5));
endfunction

function automatic int tilt_ramp(bit [1:0] pair);
  case (pair)
    2'd1:    return PCPM_RAMP_5_6;
    2'd2:    return PCPM_RAMP_9_10;
    default: return PCPM_RAMP_4_5;
  endcase
endfunction

// First index at which words appear in expected, or -1
function automatic int find_run(pcpm_words_t words, ref bit [31:0] expected[$]);
  for (int j = expected.size() - CAP_WORDS; j >= 0; j--) begin
    bit good = 1;
    for (int n = 0; n < 16 && good; n++) good = expected[j + n] == words[n];
    if (good) return j;
  end
  return -1;
endfunction

task automatic test_cap_rsmp();
  pcpm_link_t  link = default_link();
  pcpm_words_t words;
  bit [31:0]   expected[$];
  bit [1:0]    state;
  bit          wrapped;
  bit [11:0]   oldest;
  bit          reached;
  int          start = -1;
  int unsigned wrong = 0;
  int unsigned pair = 0;

  watchdog_cycles = 1_000_000;
  void'($value$plusargs("PAIR=%d", pair));
  void'($value$plusargs("SPS=%f", link.samples_per_symbol));
  link.index_pair        = 2'(pair);
  link.clocks_per_symbol = (link.samples_per_symbol * 4.0 > 20.0) ? link.samples_per_symbol * 4.0 : 20.0;
  link = link_overrides(link);
  note($sformatf("pair %0d, %.3f samples per symbol, step 0x%08x", link.index_pair, link.samples_per_symbol,
                 farrow_step(link)));
  setup_link(link);
  apply_reset();
  @(posedge clk);
  program_link(link);
  host.write(PCPM_A_IN_AGC, PCPM_R_IN_AGC & ~(32'h1 << 24));
  host.write(PCPM_A_IN_DC,  PCPM_R_IN_DC & ~(32'h1 << 8));
  record_input = 1;
  fork
    input_recorder();
  join_none
  source.enabled = 1;

  wait_symbols(500);
  host.write(PCPM_A_CAP_CFG, cap_cfg_word(PCPM_TAP_RSMP, PCPM_TRIG_SOFTWARE, 2048));
  host.write(PCPM_A_CAP_CTRL, 32'h1 << PCPM_CAP_ARM);
  wait_symbols(1500);
  host.write(PCPM_A_CAP_CTRL, 32'h1 << PCPM_CAP_TRIGGER);
  cap_wait_state(PCPM_CAP_DONE, 400_000, reached);
  check(reached, "RSMP capture DONE");
  cap_status(state, wrapped, oldest);
  check(wrapped, "RSMP capture wrapped");
  cap_read_block(oldest, CAP_WORDS, words);

  farrow_outputs(farrow_step(link), expected);
  note($sformatf("%0d samples sent, %0d resampler outputs expected", sent_words.size(), expected.size()));
  start = find_run(words, expected);
  check(start >= 0, "captured RSMP words found in the expected resampler output");
  if (start >= 0) begin
    for (int n = 0; n < CAP_WORDS; n++) if (words[n] != expected[start + n]) wrong++;
    note($sformatf("RSMP words from output %0d, %0d of %0d differ", start, wrong, CAP_WORDS));
    check(wrong == 0, $sformatf("%0d of %0d RSMP words differ from the resampler chapter", wrong, CAP_WORDS));
  end

  // DEROT: the same outputs turned by the tilt ramp of the index pair
  host.write(PCPM_A_CAP_CFG, cap_cfg_word(PCPM_TAP_DEROT, PCPM_TRIG_SOFTWARE, 2048));
  host.write(PCPM_A_CAP_CTRL, 32'h1 << PCPM_CAP_ARM);
  wait_symbols(1500);
  host.write(PCPM_A_CAP_CTRL, 32'h1 << PCPM_CAP_TRIGGER);
  cap_wait_state(PCPM_CAP_DONE, 400_000, reached);
  check(reached, "DEROT capture DONE");
  cap_status(state, wrapped, oldest);
  cap_read_block(oldest, CAP_WORDS, words);
  farrow_outputs(farrow_step(link), expected);
  foreach (expected[n]) expected[n] = derotate(expected[n], n, tilt_ramp(link.index_pair));
  start = find_run(words, expected);
  check(start >= 0, "captured DEROT words found in the expected derotated output");
  if (start >= 0) begin
    wrong = 0;
    for (int n = 0; n < CAP_WORDS; n++) if (words[n] != expected[start + n]) wrong++;
    note($sformatf("DEROT words from output %0d, %0d of %0d differ", start, wrong, CAP_WORDS));
    check(wrong == 0, $sformatf("%0d of %0d DEROT words differ from the NCO chapter", wrong, CAP_WORDS));
  end
endtask
