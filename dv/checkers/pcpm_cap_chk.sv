// ============================================================================
// pcpm_cap_chk.sv : capture state, memory port and read latency checker
// ============================================================================

`timescale 1ns / 1ps

module pcpm_cap_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [ 3:0] reg_cap_tap,
    input logic [ 2:0] reg_cap_trig,
    input logic [12:0] reg_cap_post,
    input logic        reg_cap_trigger,
    input logic        reg_cap_stop,
    input logic        sync_ev_lock,
    input logic        sync_ev_lost,
    input logic        fs_ev_frame_lock,
    input logic        in_ev_impulse,
    input logic        reg_cap_rd_req,
    input logic [11:0] reg_cap_rd_addr,
    input logic        cap_rd_valid,
    input logic [31:0] cap_rd_data,
    input logic [ 1:0] cap_state,
    input logic        cap_wrapped,
    input logic [11:0] cap_oldest,
    input logic [11:0] cap_trig_addr,
    input logic        cap_ev_done,
    input logic        cap_take,
    input logic [11:0] cap_wr_addr,
    input logic        cap_wr_pend,
    input logic        cap_wr_issue,
    input logic [11:0] cap_wr_pend_addr,
    input logic        ram_ce_lo,
    input logic        ram_ce_hi,
    input logic        ram_we,
    input logic [31:0] cap_wr_word
);

  localparam logic [1:0] IDLE = 2'd0;
  localparam logic [1:0] ARMED = 2'd1;
  localparam logic [1:0] TRIGGERED = 2'd2;
  localparam logic [1:0] DONE = 2'd3;

  int unsigned error_count;

  wire         ram_write = (ram_ce_lo || ram_ce_hi) && ram_we;
  wire         ram_read = (ram_ce_lo || ram_ce_hi) && !ram_we;

  // ==========================================================================
  // Writes
  // ==========================================================================
  a_take_state :
  assert property (@(posedge clk) disable iff (!rst_n) cap_take |-> cap_state inside {ARMED, TRIGGERED})
  else begin
    error_count++;
    $error("pcpm_cap_chk: word taken in state %0d", cap_state);
  end

  a_write_follows_take :
  assert property (@(posedge clk) disable iff (!rst_n) ram_write |-> $past(
      cap_take
  ) || $past(
      cap_take, 2
  ))
  else begin
    error_count++;
    $error("pcpm_cap_chk: macro written with no word taken one or two cycles before");
  end

  a_take_reaches_ram :
  assert property (@(posedge clk) disable iff (!rst_n) cap_take ##1 !ram_write |-> reg_cap_rd_req ##1 ram_write)
  else begin
    error_count++;
    $error("pcpm_cap_chk: word taken but not written within two cycles");
  end

  a_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n) cap_take |-> !cap_wr_pend || cap_wr_issue)
  else begin
    error_count++;
    $error("pcpm_cap_chk: word taken while the write register still waits");
  end

  a_one_macro :
  assert property (@(posedge clk) disable iff (!rst_n) !(ram_ce_lo && ram_ce_hi))
  else begin
    error_count++;
    $error("pcpm_cap_chk: both macros enabled");
  end

  // ==========================================================================
  // Reads
  // ==========================================================================
  a_no_read_while_writing :
  assert property (@(posedge clk) disable iff (!rst_n) reg_cap_rd_req |-> ram_read && !ram_write)
  else begin
    error_count++;
    $error("pcpm_cap_chk: read request did not get the port alone");
  end

  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n) cap_rd_valid == $past(reg_cap_rd_req))
  else begin
    error_count++;
    $error("pcpm_cap_chk: read data not exactly one cycle after the request");
  end

  a_read_state :
  assert property (@(posedge clk) disable iff (!rst_n) reg_cap_rd_req |-> cap_state inside {IDLE, DONE})
  else begin
    error_count++;
    $error("pcpm_cap_chk: read request in state %0d", cap_state);
  end

  a_read_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) reg_cap_rd_req |=> !reg_cap_rd_req)
  else begin
    error_count++;
    $error("pcpm_cap_chk: read requests in adjacent cycles");
  end

  // ==========================================================================
  // Post-trigger count
  // ==========================================================================
  // The trigger is decoded here from the ports, apart from the unit's own
  logic        chk_event;
  logic        chk_trigger;
  logic [12:0] chk_post;
  logic [12:0] chk_target;
  logic [12:0] chk_count;

  always_comb begin
    case (reg_cap_trig)
      3'd1: chk_event = sync_ev_lock;
      3'd2: chk_event = sync_ev_lost;
      3'd3: chk_event = fs_ev_frame_lock;
      3'd4: chk_event = in_ev_impulse;
      default: chk_event = 1'b0;
    endcase
    chk_trigger = (reg_cap_trigger || chk_event) && cap_state == ARMED && !reg_cap_stop;
    chk_post = (reg_cap_post > 13'd4096) ? 13'd4096 : reg_cap_post;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_target <= '0;
      chk_count  <= '0;
    end else if (chk_trigger) begin
      chk_target <= chk_post;
      chk_count  <= 13'(cap_take);
    end else if (cap_state == TRIGGERED && cap_take) begin
      chk_count <= chk_count + 1'b1;
    end
  end

  a_post_bound :
  assert property (@(posedge clk) disable iff (!rst_n) cap_state == TRIGGERED |-> chk_count < chk_target)
  else begin
    error_count++;
    $error("pcpm_cap_chk: %0d post-trigger words of %0d and still triggered", chk_count,
           chk_target);
  end

  a_post_done :
  assert property (@(posedge clk) disable iff (!rst_n) cap_state == DONE && $past(
      cap_state
  ) == TRIGGERED && !$past(
      reg_cap_stop
  ) |-> chk_count == chk_target)
  else begin
    error_count++;
    $error("pcpm_cap_chk: DONE after %0d post-trigger words of %0d", chk_count, chk_target);
  end

  a_trigger_zero_taken :
  assert property (@(posedge clk) disable iff (!rst_n) chk_trigger && chk_post == 13'd0 |-> !cap_take)
  else begin
    error_count++;
    $error("pcpm_cap_chk: word written at a trigger with a count of 0");
  end

  // ==========================================================================
  // Status
  // ==========================================================================
  a_wrap_at_zero :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(cap_wrapped) |-> cap_wr_addr == 12'd0)
  else begin
    error_count++;
    $error("pcpm_cap_chk: WRAPPED set at write address %0d", cap_wr_addr);
  end

  a_address_step :
  assert property (@(posedge clk) disable iff (!rst_n) cap_take |=> cap_wr_addr == $past(
      cap_wr_addr
  ) + 12'd1)
  else begin
    error_count++;
    $error("pcpm_cap_chk: write address did not step after a word");
  end

  a_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) cap_oldest == (cap_wrapped ? cap_wr_addr : 12'd0))
  else begin
    error_count++;
    $error("pcpm_cap_chk: oldest address %0d, write address %0d", cap_oldest, cap_wr_addr);
  end

  a_done_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) cap_ev_done == (cap_state == DONE && $past(
      cap_state
  ) != DONE))
  else begin
    error_count++;
    $error("pcpm_cap_chk: done strobe not on the entry to DONE");
  end

  // ==========================================================================
  // Known outputs
  // ==========================================================================
  // The macros keep their contents through reset, so the record of written
  // words is kept by the checker from time zero
  bit          written      [4096];
  logic [11:0] chk_rd_addr;
  logic        chk_rd_known;

  always_ff @(posedge clk) begin
    if (rst_n && ram_write) written[cap_wr_pend_addr] <= 1'b1;
    chk_rd_addr  <= reg_cap_rd_addr;
    chk_rd_known <= written[reg_cap_rd_addr];
  end

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {cap_rd_valid, cap_state, cap_wrapped, cap_oldest, cap_trig_addr, cap_ev_done}
  ))
  else begin
    error_count++;
    $error("pcpm_cap_chk: unknown output out of reset");
  end

  a_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) !cap_rd_valid || chk_rd_known |-> !$isunknown(
      cap_rd_data
  ))
  else begin
    error_count++;
    $error("pcpm_cap_chk: unknown read data from written word %0d", chk_rd_addr);
  end

  // ==========================================================================
  // Last word taken, twin of the capture port proof
  // ==========================================================================
  // Every word taken is recorded when it sits in the write register, and a
  // read must return the last word taken for its address. A reset starts a
  // new record, because a word still waiting at the reset is not written.
  logic [31:0] taken_word   [4096];
  int unsigned taken_epoch  [4096];
  int unsigned epoch = 1;
  logic        take_d;
  logic        expect_check;
  logic [31:0] expect_word;

  always @(negedge rst_n) epoch <= epoch + 1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_d       <= 1'b0;
      expect_check <= 1'b0;
    end else begin
      take_d <= cap_take;
      if (take_d) begin
        taken_word[cap_wr_pend_addr]  <= cap_wr_word;
        taken_epoch[cap_wr_pend_addr] <= epoch;
      end
      if (take_d && reg_cap_rd_addr == cap_wr_pend_addr) begin
        expect_check <= reg_cap_rd_req;
        expect_word  <= cap_wr_word;
      end else begin
        expect_check <= reg_cap_rd_req && taken_epoch[reg_cap_rd_addr] == epoch;
        expect_word  <= taken_word[reg_cap_rd_addr];
      end
    end
  end

  a_read_last_taken :
  assert property (@(posedge clk) disable iff (!rst_n) expect_check |-> cap_rd_data == expect_word)
  else begin
    error_count++;
    $error("pcpm_cap_chk: read %08x where the last word taken was %08x", cap_rd_data, expect_word);
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================
  // Tap and trigger source of every trigger, kept through resets for the
  // whole run. Source 0 is the software trigger and 1 to 4 the events.
  logic [4:0] triggers_seen[7] = '{default: '0};
  logic [2:0] trigger_source;
  logic       all_tap_triggers;

  always_comb begin
    trigger_source = reg_cap_trigger ? 3'd0 : reg_cap_trig;
    all_tap_triggers = 1'b1;
    for (int tap = 0; tap < 7; tap++) all_tap_triggers &= &triggers_seen[tap];
  end

  always @(posedge clk) begin
    if (rst_n && chk_trigger && reg_cap_tap < 4'd7) triggers_seen[reg_cap_tap][trigger_source] <= 1'b1;
  end

  c_cap_tap_trigger :
  cover property (@(posedge clk) disable iff (!rst_n) all_tap_triggers);

  // A capture ended by its count, not by STOP
  c_cap_post_0 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cap_ev_done && !$past(reg_cap_stop) && chk_target == 13'd0);

  c_cap_post_1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cap_ev_done && !$past(reg_cap_stop) && chk_target == 13'd1);

  c_cap_post_4095 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cap_ev_done && !$past(reg_cap_stop) && chk_target == 13'd4095);

  c_cap_post_4096 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cap_ev_done && !$past(reg_cap_stop) && chk_target == 13'd4096);

  // Last address written
  c_cap_wrap_before :
  cover property (@(posedge clk) disable iff (!rst_n)
      cap_take && cap_wr_addr == 12'hFFF && cap_state == ARMED && !chk_trigger);

  c_cap_wrap_after :
  cover property (@(posedge clk) disable iff (!rst_n)
      cap_take && cap_wr_addr == 12'hFFF && cap_state == TRIGGERED);

  c_cap_strobe_trigger :
  cover property (@(posedge clk) disable iff (!rst_n) chk_trigger && cap_take);

  c_cap_strobe_stop :
  cover property (@(posedge clk) disable iff (!rst_n)
      reg_cap_stop && cap_take && cap_state inside {ARMED, TRIGGERED});

endmodule

// CAP_DATA reads refused by the register block, bound at the top level
module pcpm_cap_read_cov (
    input logic       clk,
    input logic       rst_n,
    input logic       dp_rst_n,
    input logic       reg_soft_rst,
    input logic       reg_rd_en,
    input logic       reg_mon_rd_refused,
    input logic       reg_cap_arm,
    input logic [1:0] cap_state
);

  localparam logic [1:0] ARMED = 2'd1;
  localparam logic [1:0] TRIGGERED = 2'd2;

  // Kinds seen: ARMED, TRIGGERED, soft reset, ARM pulse in the setup cycle
  logic [3:0] refusals_seen = '0;
  logic       in_reset;

  assign in_reset = !dp_rst_n || reg_soft_rst;

  always @(posedge clk) begin
    if (rst_n && reg_rd_en && reg_mon_rd_refused) begin
      if (in_reset) refusals_seen[2] <= 1'b1;
      else if (cap_state == ARMED) refusals_seen[0] <= 1'b1;
      else if (cap_state == TRIGGERED) refusals_seen[1] <= 1'b1;
      else if (reg_cap_arm) refusals_seen[3] <= 1'b1;
    end
  end

  c_cap_refusals :
  cover property (@(posedge clk) disable iff (!rst_n) &refusals_seen);

endmodule

bind pcpm_cap pcpm_cap_chk u_cap_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .reg_cap_tap     (reg_cap_tap),
    .reg_cap_trig    (reg_cap_trig),
    .reg_cap_post    (reg_cap_post),
    .reg_cap_trigger (reg_cap_trigger),
    .reg_cap_stop    (reg_cap_stop),
    .sync_ev_lock    (sync_ev_lock),
    .sync_ev_lost    (sync_ev_lost),
    .fs_ev_frame_lock(fs_ev_frame_lock),
    .in_ev_impulse   (in_ev_impulse),
    .reg_cap_rd_req  (reg_cap_rd_req),
    .reg_cap_rd_addr (reg_cap_rd_addr),
    .cap_rd_valid    (cap_rd_valid),
    .cap_rd_data     (cap_rd_data),
    .cap_state       (cap_state),
    .cap_wrapped     (cap_wrapped),
    .cap_oldest      (cap_oldest),
    .cap_trig_addr   (cap_trig_addr),
    .cap_ev_done     (cap_ev_done),
    .cap_take        (cap_take),
    .cap_wr_addr     (cap_wr_addr),
    .cap_wr_pend     (cap_wr_pend),
    .cap_wr_issue    (cap_wr_issue),
    .cap_wr_pend_addr(cap_wr_pend_addr),
    .ram_ce_lo       (ram_ce_lo),
    .ram_ce_hi       (ram_ce_hi),
    .ram_we          (ram_we),
    .cap_wr_word     (cap_wr_word)
);
