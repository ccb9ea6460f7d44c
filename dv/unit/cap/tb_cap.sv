// ============================================================================
// tb_cap.sv : pcpm_cap unit testbench
// ============================================================================

`timescale 1ns / 1ps

module tb_cap;

  localparam int WORDS = 4096;
  localparam int WATCHDOG_CYCLES = 4_000_000;

  localparam logic [1:0] IDLE = 2'd0;
  localparam logic [1:0] ARMED = 2'd1;
  localparam logic [1:0] TRIGGERED = 2'd2;
  localparam logic [1:0] DONE = 2'd3;

  // stream numbers, in the order of the tap table
  localparam int S_IN = 0;
  localparam int S_RSMP = 1;
  localparam int S_NCO = 2;
  localparam int S_DEC = 3;
  localparam int S_SYM = 4;
  localparam int STREAMS = 5;

  // ==========================================================================
  // Clock and DUT
  // ==========================================================================
  logic        clk = 1'b0;
  logic        rst_n;
  logic        in_valid = 1'b0;
  logic [15:0] in_i = '0;
  logic [15:0] in_q = '0;
  logic        rsmp_valid = 1'b0;
  logic [15:0] rsmp_i = '0;
  logic [15:0] rsmp_q = '0;
  logic        nco_valid = 1'b0;
  logic [15:0] nco_i = '0;
  logic [15:0] nco_q = '0;
  logic        ssp_dec_valid = 1'b0;
  logic [17:0] ssp_yon_re = '0;
  logic [17:0] ssp_yon_im = '0;
  logic [17:0] ssp_ye_re = '0;
  logic [17:0] ssp_yl_re = '0;
  logic [31:0] nco_freq = '0;
  logic        vit_sym_valid = 1'b0;
  logic [ 1:0] vit_sym = '0;
  logic [ 2:0] sync_state = '0;
  logic        sync_hyp_sel = 1'b0;
  logic [ 1:0] fs_state = '0;
  logic        sync_ev_lock = 1'b0;
  logic        sync_ev_lost = 1'b0;
  logic        fs_ev_frame_lock = 1'b0;
  logic        in_ev_impulse = 1'b0;
  logic [ 3:0] reg_cap_tap = 4'd1;
  logic [ 2:0] reg_cap_trig = 3'd0;
  logic [12:0] reg_cap_post = 13'd2048;
  logic        reg_cap_arm = 1'b0;
  logic        reg_cap_trigger = 1'b0;
  logic        reg_cap_stop = 1'b0;
  logic        reg_cap_rd_req = 1'b0;
  logic [11:0] reg_cap_rd_addr = '0;
  logic        cap_rd_valid;
  logic [31:0] cap_rd_data;
  logic [ 1:0] cap_state;
  logic        cap_wrapped;
  logic [11:0] cap_oldest;
  logic [11:0] cap_trig_addr;
  logic        cap_ev_done;

  always #1 clk = ~clk;

  pcpm_cap u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (in_valid),
      .in_i            (in_i),
      .in_q            (in_q),
      .rsmp_valid      (rsmp_valid),
      .rsmp_i          (rsmp_i),
      .rsmp_q          (rsmp_q),
      .nco_valid       (nco_valid),
      .nco_i           (nco_i),
      .nco_q           (nco_q),
      .ssp_dec_valid   (ssp_dec_valid),
      .ssp_yon_re      (ssp_yon_re),
      .ssp_yon_im      (ssp_yon_im),
      .ssp_ye_re       (ssp_ye_re),
      .ssp_yl_re       (ssp_yl_re),
      .nco_freq        (nco_freq),
      .vit_sym_valid   (vit_sym_valid),
      .vit_sym         (vit_sym),
      .sync_state      (sync_state),
      .sync_hyp_sel    (sync_hyp_sel),
      .fs_state        (fs_state),
      .sync_ev_lock    (sync_ev_lock),
      .sync_ev_lost    (sync_ev_lost),
      .fs_ev_frame_lock(fs_ev_frame_lock),
      .in_ev_impulse   (in_ev_impulse),
      .reg_cap_tap     (reg_cap_tap),
      .reg_cap_trig    (reg_cap_trig),
      .reg_cap_post    (reg_cap_post),
      .reg_cap_arm     (reg_cap_arm),
      .reg_cap_trigger (reg_cap_trigger),
      .reg_cap_stop    (reg_cap_stop),
      .reg_cap_rd_req  (reg_cap_rd_req),
      .reg_cap_rd_addr (reg_cap_rd_addr),
      .cap_rd_valid    (cap_rd_valid),
      .cap_rd_data     (cap_rd_data),
      .cap_state       (cap_state),
      .cap_wrapped     (cap_wrapped),
      .cap_oldest      (cap_oldest),
      .cap_trig_addr   (cap_trig_addr),
      .cap_ev_done     (cap_ev_done)
  );

  // ==========================================================================
  // Check counting
  // ==========================================================================
  int passed;
  int failed;
  int mismatches;
  int cycles;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL [%0t] %s", $time, what);
    end
  endfunction

  initial begin
    cycles = 0;
    forever begin
      @(posedge clk);
      cycles++;
      if (cycles >= WATCHDOG_CYCLES) $fatal(1, "tb_cap: cycle watchdog at %0d cycles", cycles);
    end
  end

  // ==========================================================================
  // Data generator
  // ==========================================================================
  // xorshift32 with its own seed, so the stimulus is the same in every
  // simulator
  int unsigned rng_state = seeded_state(32'h2545_F491);
  // Stimulus seed from +SEED, as the top-level testbench takes it
  function automatic int unsigned seeded_state(int unsigned base);
    int unsigned seed = 1;
    int unsigned mixed;
    void'($value$plusargs("SEED=%d", seed));
    mixed = base ^ ((seed - 1) * 32'h9E37_79B9);
    return (mixed == 0) ? base : mixed;
  endfunction


  function automatic int unsigned rng_next();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int rng_range(int limit);
    return int'(rng_next() % limit);
  endfunction

  // ==========================================================================
  // Reference model
  // ==========================================================================
  // A cycle model of the capture rules of the interface document and of the
  // unit chapter. Words are written at the strobe; the one-cycle write
  // register only shows where a reset can drop the last word.
  logic        [ 1:0] m_state;
  logic        [11:0] m_addr;
  bit                 m_wrapped;
  logic        [11:0] m_trig;
  int                 m_left;
  bit                 m_done_ev;
  logic        [31:0] m_mem            [WORDS];
  bit                 m_known          [WORDS];
  int unsigned        m_sym;
  bit                 m_rd_valid;
  logic        [31:0] m_rd_data;
  bit                 m_rd_known;
  bit                 m_pend;
  int                 m_pend_addr;
  logic        [31:0] m_pend_old;
  bit                 m_pend_old_known;
  logic        [31:0] m_stream         [    $];
  int                 m_triggers;
  int                 m_reads;
  int                 m_delayed;
  int                 m_resets;
  int                 m_done;

  function automatic void model_reset();
    m_state    = IDLE;
    m_addr     = '0;
    m_wrapped  = 1'b0;
    m_trig     = '0;
    m_left     = 0;
    m_done_ev  = 1'b0;
    m_sym      = 0;
    m_rd_valid = 1'b0;
    m_rd_data  = '0;
    m_rd_known = 1'b0;
  endfunction

  function automatic bit stream_valid(int stream);
    case (stream)
      S_IN:    return in_valid;
      S_RSMP:  return rsmp_valid;
      S_NCO:   return nco_valid;
      S_DEC:   return ssp_dec_valid;
      default: return vit_sym_valid;
    endcase
  endfunction

  function automatic int tap_stream(int tap);
    case (tap)
      0: return S_IN;
      1: return S_RSMP;
      2: return S_NCO;
      3, 4, 5: return S_DEC;
      6: return S_SYM;
      default: return -1;
    endcase
  endfunction

  // Tap words as the tap table of the interface document gives them
  function automatic logic [31:0] tap_word(int tap);
    logic [31:0] word;
    int difference;
    case (tap)
      0: word = {in_q, in_i};
      1: word = {rsmp_q, rsmp_i};
      2: word = {nco_q, nco_i};
      3: word = {ssp_yon_im[17:2], ssp_yon_re[17:2]};
      4: begin
        difference = int'($signed(ssp_yl_re)) - int'($signed(ssp_ye_re));
        word = {difference[18:3], ssp_yon_im[17:2]};
      end
      5: word = nco_freq;
      default: begin
        word[1:0] = vit_sym;
        word[4:2] = sync_state;
        word[5] = sync_hyp_sel;
        word[7:6] = fs_state;
        word[31:8] = m_sym[23:0];
      end
    endcase
    return word;
  endfunction

  function automatic bit model_trigger();
    bit hardware;
    case (reg_cap_trig)
      3'd1: hardware = sync_ev_lock;
      3'd2: hardware = sync_ev_lost;
      3'd3: hardware = fs_ev_frame_lock;
      3'd4: hardware = in_ev_impulse;
      default: hardware = 1'b0;
    endcase
    return hardware || reg_cap_trigger;
  endfunction

  function automatic void model_write(logic [31:0] word);
    m_pend           = 1'b1;
    m_pend_addr      = m_addr;
    m_pend_old       = m_mem[m_addr];
    m_pend_old_known = m_known[m_addr];
    m_mem[m_addr]    = word;
    m_known[m_addr]  = 1'b1;
    m_stream.push_back(word);
    m_addr = m_addr + 1'b1;
    if (m_addr == 12'd0) m_wrapped = 1'b1;
  endfunction

  always @(posedge clk) begin : model
    logic [1:0] previous;
    bit strobe;
    bit trigger;
    int post;
    int stream;
    logic [31:0] word;

    if (!rst_n) begin
      // a word taken in the cycle before the reset never reaches the macro
      if (m_pend) begin
        m_mem[m_pend_addr]   = m_pend_old;
        m_known[m_pend_addr] = m_pend_old_known;
        m_pend               = 1'b0;
      end
      if (m_state != IDLE) m_resets++;
      model_reset();
    end else begin
      // the read takes the port and the waiting word goes one cycle later
      if (m_pend && reg_cap_rd_req) m_delayed++;
      if (m_pend && !reg_cap_rd_req) m_pend = 1'b0;
      if (reg_cap_rd_req) m_reads++;

      m_rd_valid = reg_cap_rd_req;
      if (reg_cap_rd_req) begin
        m_rd_data  = m_mem[reg_cap_rd_addr];
        m_rd_known = m_known[reg_cap_rd_addr];
      end

      stream   = tap_stream(reg_cap_tap);
      strobe   = (stream >= 0) && stream_valid(stream);
      word     = tap_word(reg_cap_tap);
      trigger  = model_trigger();
      post     = (reg_cap_post > 4096) ? 4096 : int'(reg_cap_post);
      previous = m_state;

      case (m_state)
        ARMED: begin
          if (reg_cap_stop) begin
            if (strobe) model_write(word);
            m_state = DONE;
          end else if (trigger) begin
            m_triggers++;
            m_trig = m_addr;
            if (post == 0) begin
              m_state = DONE;
            end else begin
              m_left = post;
              if (strobe) begin
                model_write(word);
                m_left--;
              end
              m_state = (m_left == 0) ? DONE : TRIGGERED;
            end
          end else if (strobe) begin
            model_write(word);
          end
        end
        TRIGGERED: begin
          if (strobe) model_write(word);
          if (reg_cap_stop) begin
            m_state = DONE;
          end else if (strobe) begin
            m_left--;
            if (m_left == 0) m_state = DONE;
          end
        end
        default: begin
          if (reg_cap_arm) begin
            m_state   = ARMED;
            m_addr    = '0;
            m_wrapped = 1'b0;
            m_stream.delete();
          end
        end
      endcase

      m_done_ev = (m_state == DONE) && (previous != DONE);
      if (m_done_ev) m_done++;
      if (vit_sym_valid) m_sym = (m_sym + 1) % (1 << 24);
    end
  end

  // ==========================================================================
  // Output comparison, every cycle
  // ==========================================================================
  bit compare_on = 1'b0;
  logic [31:0] last_rd_data;

  task automatic mismatch(string what);
    mismatches++;
    if (mismatches <= 20) $display("MISMATCH [%0t] %s", $time, what);
  endtask

  task automatic compare();
    logic [ 1:0] state;
    logic [11:0] oldest;
    if (!compare_on) return;
    last_rd_data = cap_rd_data;
    if (!rst_n) begin
      if ({cap_state, cap_wrapped, cap_oldest, cap_trig_addr, cap_ev_done, cap_rd_valid} !== '0)
        mismatch("outputs not cleared in reset");
      return;
    end
    state  = m_state;
    oldest = m_wrapped ? m_addr : 12'd0;
    if (cap_state !== state) mismatch($sformatf("state %0d, model %0d", cap_state, state));
    if (cap_wrapped !== m_wrapped)
      mismatch($sformatf("wrapped %0b, model %0b", cap_wrapped, m_wrapped));
    if (cap_oldest !== oldest) mismatch($sformatf("oldest %0d, model %0d", cap_oldest, oldest));
    if (cap_trig_addr !== m_trig)
      mismatch($sformatf("trigger address %0d, model %0d", cap_trig_addr, m_trig));
    if (cap_ev_done !== m_done_ev)
      mismatch($sformatf("done strobe %0b, model %0b", cap_ev_done, m_done_ev));
    if (cap_rd_valid !== m_rd_valid)
      mismatch($sformatf("read valid %0b, model %0b", cap_rd_valid, m_rd_valid));
    if (!m_rd_valid && cap_rd_data !== 32'd0) mismatch("read data not zero outside a read");
    if (m_rd_valid && m_rd_known && cap_rd_data !== m_rd_data)
      mismatch($sformatf("read data %h, model %h", cap_rd_data, m_rd_data));
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // Each stream strobes at random with at least its own gap between strobes;
  // with dense set every stream strobes exactly at its gap
  bit streams_on = 1'b0;
  bit dense = 1'b0;
  int gap[STREAMS] = '{4, 2, 2, 16, 16};
  int since[STREAMS] = '{100, 100, 100, 100, 100};
  bit want_strobe[STREAMS];
  bit want_arm;
  bit want_trigger;
  bit want_stop;
  bit want_event[4];
  bit want_read;
  logic [11:0] want_read_addr;
  int want_tap = -1;
  bit want_extreme;
  logic [17:0] extreme_early;
  logic [17:0] extreme_late;

  task automatic drive_data();
    in_i         = rng_next();
    in_q         = rng_next();
    rsmp_i       = rng_next();
    rsmp_q       = rng_next();
    nco_i        = rng_next();
    nco_q        = rng_next();
    ssp_yon_re   = rng_next();
    ssp_yon_im   = rng_next();
    ssp_ye_re    = rng_next();
    ssp_yl_re    = rng_next();
    nco_freq     = rng_next();
    vit_sym      = rng_next();
    sync_state   = rng_next();
    sync_hyp_sel = rng_next();
    fs_state     = rng_next();
  endtask

  task automatic drive_streams();
    bit strobe[STREAMS];
    for (int s = 0; s < STREAMS; s++) begin
      strobe[s] = want_strobe[s];
      if (streams_on && since[s] >= gap[s] && (dense || rng_range(3) == 0)) strobe[s] = 1'b1;
      since[s] = strobe[s] ? 1 : since[s] + 1;
      want_strobe[s] = 1'b0;
    end
    in_valid      = strobe[S_IN];
    rsmp_valid    = strobe[S_RSMP];
    nco_valid     = strobe[S_NCO];
    ssp_dec_valid = strobe[S_DEC];
    vit_sym_valid = strobe[S_SYM];
  endtask

  // One cycle: compare what the last edge gave, then drive this cycle
  task automatic step();
    @(negedge clk);
    compare();
    drive_data();
    if (want_tap >= 0) reg_cap_tap = want_tap[3:0];
    if (want_extreme) begin
      ssp_ye_re = extreme_early;
      ssp_yl_re = extreme_late;
    end
    drive_streams();
    // the register block refuses a read outside IDLE and DONE
    if (!rst_n || !(cap_state == IDLE || cap_state == DONE)) want_read = 1'b0;
    reg_cap_arm      = want_arm;
    reg_cap_trigger  = want_trigger;
    reg_cap_stop     = want_stop;
    sync_ev_lock     = want_event[0];
    sync_ev_lost     = want_event[1];
    fs_ev_frame_lock = want_event[2];
    in_ev_impulse    = want_event[3];
    reg_cap_rd_req   = want_read;
    reg_cap_rd_addr  = want_read ? want_read_addr : 12'(rng_next());
    want_arm         = 1'b0;
    want_trigger     = 1'b0;
    want_stop        = 1'b0;
    want_event       = '{default: 1'b0};
    want_read        = 1'b0;
    want_tap         = -1;
    want_extreme     = 1'b0;
  endtask

  task automatic idle(int count);
    repeat (count) step();
  endtask

  task automatic arm();
    want_arm = 1'b1;
    step();
  endtask

  task automatic soft_trigger();
    want_trigger = 1'b1;
    step();
  endtask

  task automatic stop();
    want_stop = 1'b1;
    step();
  endtask

  task automatic pulse_event(int index);
    want_event[index] = 1'b1;
    step();
  endtask

  // Read with the spacing of a CAP_DATA access: request, data, two more
  task automatic read_word(logic [11:0] address, output logic [31:0] data);
    want_read = 1'b1;
    want_read_addr = address;
    step();
    step();
    data = last_rd_data;
    idle(2);
  endtask

  task automatic wait_state(logic [1:0] state, int limit);
    int count = 0;
    while (m_state != state && count < limit) begin
      step();
      count++;
    end
    check(m_state == state, $sformatf("state %0d reached within %0d cycles", state, limit));
  endtask

  task automatic wait_words(int count);
    int target = m_stream.size() + count;
    int limit = 40 * count + 100;
    while (m_stream.size() < target && limit > 0) begin
      step();
      limit--;
    end
  endtask

  task automatic chip_reset(int cycles_low);
    step();
    #0.3;
    rst_n = 1'b0;
    repeat (cycles_low) step();
    @(posedge clk);
    #0.1;
    rst_n = 1'b1;
  endtask

  // ==========================================================================
  // Case bookkeeping
  // ==========================================================================
  int case_start_mismatches;

  task automatic start_case();
    case_start_mismatches = mismatches;
  endtask

  task automatic finish_case(string name);
    check(mismatches == case_start_mismatches, $sformatf(
          "%s: every output matches the model in every cycle", name));
  endtask

  // Read every word the model knows and compare
  task automatic read_known(string name, int first, int count);
    logic [31:0] data;
    int bad = 0;
    int address;
    for (int k = 0; k < count; k++) begin
      address = (first + k) % WORDS;
      read_word(address[11:0], data);
      if (m_known[address] && data !== m_mem[address]) bad++;
    end
    check(bad == 0, $sformatf("%s: %0d words read back, %0d differ", name, count, bad));
  endtask

  // ==========================================================================
  // Cases
  // ==========================================================================
  task automatic case_reset_values();
    start_case();
    step();
    check(
        cap_state == IDLE && !cap_wrapped && cap_oldest == 0 && cap_trig_addr == 0 &&
          !cap_ev_done && !cap_rd_valid && cap_rd_data == 0,
        "outputs after reset");
    finish_case("reset values");
  endtask

  // Every tap: a short capture, then a readback checked against the formats
  task automatic case_taps();
    logic [31:0] data;
    for (int tap = 0; tap < 7; tap++) begin
      start_case();
      reg_cap_tap  = tap[3:0];
      reg_cap_trig = 3'd0;
      reg_cap_post = 13'd24;
      streams_on   = 1'b1;
      arm();
      wait_words(8);
      soft_trigger();
      wait_state(DONE, 2000);
      streams_on = 1'b0;
      idle(2);
      check(m_stream.size() >= 32 && m_addr == 12'(m_stream.size()), $sformatf(
            "tap %0d: %0d words written", tap, m_stream.size()));
      read_known($sformatf("tap %0d", tap), 0, m_stream.size());
      finish_case($sformatf("tap %0d", tap));
    end

    // extreme early and late values for the difference
    start_case();
    reg_cap_tap = 4'd4;
    arm();
    idle(2);
    for (int k = 0; k < 4; k++) begin
      want_extreme = 1'b1;
      extreme_early = (k[0]) ? 18'h1FFFF : 18'h20000;
      extreme_late = (k[1]) ? 18'h1FFFF : 18'h20000;
      want_strobe[S_DEC] = 1'b1;
      step();
      step();
    end
    stop();
    idle(2);
    read_known("loop error extremes", 0, 4);
    read_word(12'd1, data);
    check(data[31:16] == 16'h8000, $sformatf(
          "most negative difference gives 0x8000 (%h)", data[31:16]));
    read_word(12'd2, data);
    check(data[31:16] == 16'h7FFF, $sformatf(
          "most positive difference gives 0x7FFF (%h)", data[31:16]));
    finish_case("loop error extremes");

    // taps without a strobe write nothing
    start_case();
    for (int tap = 7; tap < 16; tap++) begin
      reg_cap_tap = tap[3:0];
      streams_on  = 1'b1;
      dense       = 1'b1;
      arm();
      idle(40);
      soft_trigger();
      idle(40);
      stop();
      streams_on = 1'b0;
      dense      = 1'b0;
      idle(2);
      check(m_stream.size() == 0 && cap_oldest == 0 && !cap_wrapped && m_addr == 0, $sformatf(
            "tap %0d writes nothing", tap));
    end
    finish_case("taps without strobe");
  endtask

  // Each trigger selection: the events it does not select are ignored
  task automatic case_triggers();
    int triggers;
    for (int select = 0; select < 8; select++) begin
      start_case();
      reg_cap_tap  = 4'd1;
      reg_cap_trig = select[2:0];
      reg_cap_post = 13'd16;
      streams_on   = 1'b1;
      arm();
      idle(6);
      for (int index = 0; index < 4; index++) begin
        if (index + 1 != select) begin
          pulse_event(index);
          idle(3);
        end
      end
      check(m_state == ARMED && cap_state == ARMED, $sformatf(
            "selection %0d: other events ignored", select));
      triggers = m_triggers;
      if (select >= 1 && select <= 4) pulse_event(select - 1);
      else soft_trigger();
      idle(1);
      check(m_triggers == triggers + 1, $sformatf("selection %0d: one trigger", select));
      check(cap_state == TRIGGERED, $sformatf("selection %0d: triggered", select));
      wait_state(DONE, 500);
      streams_on = 1'b0;
      idle(2);
      finish_case($sformatf("trigger selection %0d", select));
    end
  endtask

  // Every tap with every trigger source: software, then the four events
  task automatic case_tap_triggers();
    int triggers;
    for (int tap = 0; tap < 7; tap++) begin
      for (int source = 0; source < 5; source++) begin
        start_case();
        reg_cap_tap  = tap[3:0];
        reg_cap_trig = source[2:0];
        reg_cap_post = 13'd8;
        streams_on   = 1'b1;
        arm();
        wait_words(4);
        triggers = m_triggers;
        if (source == 0) soft_trigger();
        else pulse_event(source - 1);
        idle(1);
        check(m_triggers == triggers + 1, $sformatf("tap %0d, trigger %0d: one trigger", tap, source));
        wait_state(DONE, 2000);
        streams_on = 1'b0;
        idle(2);
        finish_case($sformatf("tap %0d with trigger %0d", tap, source));
      end
    end
  endtask

  // Post-trigger counts, each with a full readback in stream order
  task automatic case_post(int post, int pre);
    logic [31:0] data;
    logic [31:0] expected;
    int bad_order = 0;
    int bad_value = 0;
    int written;
    int oldest;
    start_case();
    reg_cap_tap  = 4'd1;
    reg_cap_trig = 3'd0;
    reg_cap_post = post[12:0];
    streams_on   = 1'b1;
    dense        = 1'b1;
    arm();
    wait_words(pre);
    soft_trigger();
    wait_state(DONE, 20000);
    streams_on = 1'b0;
    dense      = 1'b0;
    idle(2);
    written = m_stream.size();
    check(cap_ev_done == 1'b0 && cap_state == DONE, $sformatf("post %0d: done", post));
    check(int'(12'(m_addr - m_trig)) == ((post > 4096 ? 4096 : post) % WORDS), $sformatf(
          "post %0d: write address %0d after trigger address %0d", post, m_addr, m_trig));
    if (written >= WORDS) begin
      // DR-10: all 4,096 words in address order, then checked against the
      // tap stream from the oldest word on
      oldest = cap_oldest;
      check(cap_wrapped && oldest == m_addr, $sformatf("post %0d: wrapped, oldest %0d", post, oldest
            ));
      for (int address = 0; address < WORDS; address++) begin
        read_word(address[11:0], data);
        expected = m_stream[written-WORDS+((address-oldest+WORDS)%WORDS)];
        if (data !== expected) bad_order++;
        if (data !== m_mem[address]) bad_value++;
      end
      check(bad_order == 0, $sformatf(
            "post %0d: 4,096 words in stream order from the oldest (%0d differ)", post, bad_order));
      check(bad_value == 0, $sformatf(
            "post %0d: 4,096 words match the model (%0d differ)", post, bad_value));
    end else begin
      read_known($sformatf("post %0d", post), 0, written);
    end
    finish_case($sformatf("post-trigger count %0d", post));
  endtask

  // Software and hardware trigger together, and the ignored cases
  task automatic case_collisions();
    logic [11:0] trig;
    logic [11:0] address;
    logic [31:0] data;
    int triggers;

    start_case();
    reg_cap_tap = 4'd1;
    reg_cap_trig = 3'd1;
    reg_cap_post = 13'd10;
    streams_on = 1'b1;

    // trigger in IDLE and DONE is ignored
    trig = cap_trig_addr;
    soft_trigger();
    pulse_event(0);
    idle(2);
    check(cap_state == m_state && cap_trig_addr == trig, "trigger outside ARMED ignored");

    // TRIGGER and ARM in one write: armed, not triggered
    want_arm     = 1'b1;
    want_trigger = 1'b1;
    step();
    idle(1);
    check(cap_state == ARMED, "ARM with TRIGGER: armed only");
    idle(5);

    // software and hardware trigger in one cycle: one trigger
    triggers = m_triggers;
    want_trigger = 1'b1;
    want_event[0] = 1'b1;
    step();
    idle(1);
    check(cap_state == TRIGGERED && m_triggers == triggers + 1,
          "two triggers in one cycle count once");

    // trigger and ARM in TRIGGERED are ignored
    trig = cap_trig_addr;
    address = m_addr;
    soft_trigger();
    arm();
    idle(1);
    check(cap_trig_addr == trig && m_addr != 0, "trigger and ARM in TRIGGERED ignored");
    wait_state(DONE, 200);
    trig = cap_trig_addr;
    soft_trigger();
    pulse_event(0);
    idle(1);
    check(cap_trig_addr == trig && cap_state == DONE, "trigger in DONE ignored");
    finish_case("trigger collisions");

    // STOP and a trigger in one cycle, in ARMED
    start_case();
    arm();
    idle(8);
    trig = cap_trig_addr;
    want_stop    = 1'b1;
    want_trigger = 1'b1;
    step();
    idle(1);
    check(cap_state == DONE && cap_trig_addr == trig,
          "STOP with a trigger: DONE, trigger address kept");
    finish_case("STOP with trigger");

    // ARM in ARMED is ignored, ARM with STOP acts on the state
    start_case();
    arm();
    idle(12);
    address = m_addr;
    arm();
    idle(1);
    check(cap_state == ARMED && m_addr >= address, "ARM in ARMED ignored");
    want_arm  = 1'b1;
    want_stop = 1'b1;
    step();
    idle(1);
    check(cap_state == DONE, "ARM with STOP in ARMED: DONE");
    want_arm  = 1'b1;
    want_stop = 1'b1;
    step();
    idle(1);
    check(cap_state == ARMED, "ARM with STOP in DONE: armed");
    stop();
    streams_on = 1'b0;
    idle(2);
    finish_case("ARM collisions");

    // Tap strobe in the trigger cycle: first post-trigger word at the
    // trigger address; STOP with a strobe in ARMED and TRIGGERED
    start_case();
    reg_cap_tap  = 4'd0;
    reg_cap_post = 13'd3;
    arm();
    idle(3);
    want_strobe[S_IN] = 1'b1;
    step();
    idle(3);
    want_strobe[S_IN] = 1'b1;
    want_trigger = 1'b1;
    step();
    idle(1);
    check(cap_trig_addr == 12'd1 && m_addr == 12'd2,
          "strobe in the trigger cycle written at the trigger address");
    want_strobe[S_IN] = 1'b1;
    want_stop = 1'b1;
    step();
    idle(1);
    check(cap_state == DONE && m_addr == 12'd3, "STOP with a strobe in TRIGGERED: word written");
    arm();
    idle(2);
    want_strobe[S_IN] = 1'b1;
    want_stop = 1'b1;
    step();
    idle(1);
    check(cap_state == DONE && m_addr == 12'd1, "STOP with a strobe in ARMED: word written");
    read_known("strobe collisions", 0, 4);
    finish_case("strobe collisions");

    // Count 0 with a strobe in the trigger cycle: nothing at the trigger
    // address, DONE in the next cycle
    start_case();
    reg_cap_post = 13'd0;
    arm();
    idle(2);
    want_strobe[S_IN] = 1'b1;
    step();
    idle(3);
    address = m_addr;
    want_strobe[S_IN] = 1'b1;
    want_trigger = 1'b1;
    step();
    step();
    check(cap_state == DONE && cap_ev_done && m_addr == address && cap_trig_addr == address,
          "count 0: DONE in the next cycle, no word at the trigger address");
    finish_case("post-trigger count 0 with a strobe");

    // CAP_CFG written while armed and triggered
    start_case();
    reg_cap_tap  = 4'd0;
    reg_cap_trig = 3'd2;
    reg_cap_post = 13'd6;
    arm();
    idle(2);
    want_strobe[S_IN] = 1'b1;
    step();
    want_tap = 1;
    want_strobe[S_RSMP] = 1'b1;
    step();
    idle(1);
    check(m_addr == 12'd2, "adjacent strobes across a tap change both written");
    reg_cap_trig = 3'd3;
    pulse_event(1);
    idle(1);
    check(cap_state == ARMED, "trigger selection changed at once");
    pulse_event(2);
    idle(1);
    check(cap_state == TRIGGERED, "new trigger selection acts");
    reg_cap_post = 13'd4000;
    repeat (6) begin
      want_strobe[S_RSMP] = 1'b1;
      step();
      step();
    end
    idle(1);
    check(cap_state == DONE && m_addr == 12'd8, "post-trigger count kept after CAP_CFG write");
    read_known("configuration changes", 0, 8);
    finish_case("configuration changes");

    // Adjacent strobes across tap changes at the end of the post-trigger
    // count
    for (int post = 2; post <= 3; post++) begin
      start_case();
      reg_cap_tap  = 4'd0;
      reg_cap_trig = 3'd0;
      reg_cap_post = post[12:0];
      arm();
      idle(2);
      want_strobe[S_IN] = 1'b1;
      want_trigger = 1'b1;
      step();
      for (int k = 1; k < post; k++) begin
        want_tap = k[0] ? 1 : 0;
        want_strobe[k[0]?S_RSMP : S_IN] = 1'b1;
        step();
      end
      step();
      check(cap_state == DONE && cap_ev_done && m_addr == 12'(post), $sformatf(
            "post %0d: adjacent strobes end the capture", post));
      read_known("adjacent strobes", 0, post);
      finish_case($sformatf("adjacent strobes, post-trigger count %0d", post));
    end

    // Read in the first cycle of DONE, of the word still waiting and of
    // another word in its macro
    start_case();
    reg_cap_trig = 3'd0;
    reg_cap_post = 13'd2;
    for (int tap = 0; tap <= 4; tap += 4) begin
      reg_cap_tap = tap[3:0];
      arm();
      for (int k = 0; k < 5; k++) begin
        want_strobe[tap_stream(tap)] = 1'b1;
        step();
        step();
      end
      want_strobe[tap_stream(tap)] = 1'b1;
      want_stop = 1'b1;
      step();
      want_read = 1'b1;
      want_read_addr = 12'd5;
      step();
      check(cap_state == DONE, "read request in the first cycle of DONE");
      step();
      check(cap_rd_valid && cap_rd_data == m_mem[5], $sformatf("tap %0d: waiting word returned", tap
            ));
      idle(2);
      read_known("after the waiting word", 0, 6);
    end
    reg_cap_tap = 4'd0;
    arm();
    for (int k = 0; k < 3; k++) begin
      want_strobe[S_IN] = 1'b1;
      step();
      step();
    end
    want_strobe[S_IN] = 1'b1;
    want_trigger = 1'b1;
    step();
    step();
    want_strobe[S_IN] = 1'b1;
    step();
    want_read = 1'b1;
    want_read_addr = 12'd1;
    step();
    check(cap_state == DONE, "read request in the first cycle of DONE after the last word");
    step();
    check(cap_rd_valid && cap_rd_data == m_mem[1], "other word of the macro returned");
    idle(2);
    read_word(12'd4, data);
    check(data == m_mem[4], "delayed write reached the macro");
    finish_case("read in the first cycle of DONE");
  endtask

  // Strobes 2 clocks apart over a wrap
  task automatic case_dense();
    start_case();
    reg_cap_tap  = 4'd1;
    reg_cap_trig = 3'd0;
    reg_cap_post = 13'd100;
    streams_on   = 1'b1;
    dense        = 1'b1;
    arm();
    wait_words(4500);
    check(cap_wrapped && cap_oldest == m_addr, "wrapped, oldest at the write address");
    soft_trigger();
    wait_state(DONE, 400);
    streams_on = 1'b0;
    dense      = 1'b0;
    idle(2);
    read_known("strobes 2 clocks apart", int'(m_trig) + WORDS - 8, 120);
    finish_case("strobes 2 clocks apart");
  endtask

  // Every tap with its strobes 2 clocks apart
  task automatic case_dense_taps();
    int saved[STREAMS] = gap;
    for (int tap = 0; tap < 7; tap++) begin
      start_case();
      gap          = '{2, 2, 2, 2, 2};
      reg_cap_tap  = tap[3:0];
      reg_cap_trig = 3'd0;
      reg_cap_post = 13'd100;
      streams_on   = 1'b1;
      dense        = 1'b1;
      arm();
      wait_words(200);
      soft_trigger();
      wait_state(DONE, 400);
      streams_on = 1'b0;
      dense      = 1'b0;
      gap        = saved;
      idle(2);
      check(m_stream.size() >= 300, $sformatf(
            "tap %0d: %0d words 2 clocks apart", tap, m_stream.size()));
      read_known($sformatf("tap %0d, strobes 2 clocks apart", tap), 0, m_stream.size());
      finish_case($sformatf("tap %0d, strobes 2 clocks apart", tap));
    end
  endtask

  // Chip reset in mid-capture, then a read in the first cycle after it
  task automatic case_reset(logic [1:0] state);
    logic [31:0] data;
    start_case();
    reg_cap_tap  = 4'd1;
    reg_cap_trig = 3'd0;
    reg_cap_post = 13'd300;
    streams_on   = 1'b1;
    dense        = 1'b1;
    arm();
    wait_words(200);
    if (state == TRIGGERED) begin
      soft_trigger();
      wait_words(50);
    end
    check(cap_state == state, $sformatf("capture in state %0d at the reset", state));
    chip_reset(3);
    want_read = 1'b1;
    want_read_addr = 12'd7;
    step();
    step();
    check(cap_rd_valid && cap_rd_data == m_mem[7], "read in the first cycle after the reset");
    check(cap_state == IDLE && !cap_wrapped && cap_trig_addr == 0, "IDLE after the reset");
    idle(2);
    streams_on = 1'b0;
    dense      = 1'b0;
    read_known("after the reset", 0, 220);
    finish_case($sformatf("reset in state %0d", state));
  endtask

  // Random pulses, events, settings, reads and resets against the model
  task automatic case_random(int count);
    int posts[10] = '{0, 1, 2, 3, 7, 64, 4095, 4096, 5000, 8191};
    int read_wait = 0;
    int reads = m_reads;
    int delayed = m_delayed;
    int done = m_done;
    int resets = m_resets;
    start_case();
    streams_on = 1'b1;
    for (int n = 0; n < count; n++) begin
      if (rng_range(400) == 0) want_arm = 1'b1;
      if (rng_range(300) == 0) want_trigger = 1'b1;
      if (rng_range(1500) == 0) want_stop = 1'b1;
      for (int index = 0; index < 4; index++) if (rng_range(250) == 0) want_event[index] = 1'b1;
      if (rng_range(2000) == 0) reg_cap_tap = 4'(rng_range(9));
      if (rng_range(2000) == 0) reg_cap_trig = 3'(rng_range(8));
      if (rng_range(1000) == 0) reg_cap_post = 13'(posts[rng_range(10)]);
      if (rng_range(5000) == 0) dense = !dense;
      if (read_wait > 0) read_wait--;
      if (read_wait == 0 && rng_range(3) == 0) begin
        want_read = 1'b1;
        want_read_addr = 12'(rng_next());
        read_wait = 4;
      end
      if (rng_range(20000) == 0) begin
        chip_reset(1 + rng_range(3));
        read_wait = 0;
      end else begin
        step();
      end
    end
    streams_on = 1'b0;
    dense      = 1'b0;
    idle(4);
    $display(
        "random traffic: %0d reads, %0d writes delayed by a read, %0d captures done, %0d resets in a capture",
        m_reads - reads, m_delayed - delayed, m_done - done, m_resets - resets);
    finish_case("random traffic");
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  // the reset falls after time zero, so that a random start state is
  // cleared by a real reset edge
  initial begin
    rst_n = 1'b1;
    passed = 0;
    failed = 0;
    mismatches = 0;
    m_reads = 0;
    m_delayed = 0;
    m_resets = 0;
    m_done = 0;
    m_triggers = 0;
    m_pend = 1'b0;
    for (int k = 0; k < WORDS; k++) m_known[k] = 1'b0;
    model_reset();
    #0.2;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.1;
    rst_n = 1'b1;
    compare_on = 1'b1;

    case_reset_values();
    case_taps();
    case_triggers();
    case_tap_triggers();
    case_post(0, 10);
    case_post(1, 10);
    case_post(4095, 300);
    case_post(4096, 300);
    case_post(6000, 20);
    case_collisions();
    case_dense();
    case_dense_taps();
    case_reset(ARMED);
    case_reset(TRIGGERED);
    case_random(200000);

    check(mismatches == 0, $sformatf("%0d output mismatches in all", mismatches));
    check(u_dut.u_cap_chk.error_count == 0, "bound checker reported no error");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_cap: %0d checks failed", failed);
    $finish;
  end

endmodule
