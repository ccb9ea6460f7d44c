// ============================================================================
// pcpm_cap.v : capture memory with tap selection and trigger
// ============================================================================

`default_nettype none

module pcpm_cap (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        in_valid,
    input  wire [15:0] in_i,
    input  wire [15:0] in_q,
    input  wire        rsmp_valid,
    input  wire [15:0] rsmp_i,
    input  wire [15:0] rsmp_q,
    input  wire        nco_valid,
    input  wire [15:0] nco_i,
    input  wire [15:0] nco_q,
    input  wire        ssp_dec_valid,
    input  wire [17:0] ssp_yon_re,
    input  wire [17:0] ssp_yon_im,
    input  wire [17:0] ssp_ye_re,
    input  wire [17:0] ssp_yl_re,
    input  wire [31:0] nco_freq,
    input  wire        vit_sym_valid,
    input  wire [ 1:0] vit_sym,
    input  wire [ 2:0] sync_state,
    input  wire        sync_hyp_sel,
    input  wire [ 1:0] fs_state,
    input  wire        sync_ev_lock,
    input  wire        sync_ev_lost,
    input  wire        fs_ev_frame_lock,
    input  wire        in_ev_impulse,
    input  wire [ 3:0] reg_cap_tap,
    input  wire [ 2:0] reg_cap_trig,
    input  wire [12:0] reg_cap_post,
    input  wire        reg_cap_arm,
    input  wire        reg_cap_trigger,
    input  wire        reg_cap_stop,
    input  wire        reg_cap_rd_req,
    input  wire [11:0] reg_cap_rd_addr,
    output reg         cap_rd_valid,
    output wire [31:0] cap_rd_data,
    output reg  [ 1:0] cap_state,
    output wire        cap_wrapped,
    output wire [11:0] cap_oldest,
    output reg  [11:0] cap_trig_addr,
    output reg         cap_ev_done
);

  `include "pcpm_defs.vh"
  `include "pcpm_regs.vh"

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam integer WORD_W = 32;
  localparam integer ADDR_W = 12;
  localparam integer POST_W = 13;
  localparam integer COUNT_W = 24;
  localparam integer ROW_W = 11;
  localparam integer MACRO_W = 39;
  localparam integer HALF_W = 16;
  localparam integer PART_W = PCPM_Y_W - 3;
  localparam [POST_W-1:0] POST_MAX = 13'd4096;

  // ==========================================================================
  // Symbol number
  // ==========================================================================
  // Counted one cycle late, like the write address below
  reg  [COUNT_W-1:0] cap_sym_base;
  reg                cap_sym_step;
  wire [COUNT_W-1:0] cap_sym_count;

  assign cap_sym_count = cap_sym_base + {{(COUNT_W - 1) {1'b0}}, cap_sym_step};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_sym_base <= {COUNT_W{1'b0}};
      cap_sym_step <= 1'b0;
    end else begin
      cap_sym_base <= cap_sym_count;
      cap_sym_step <= vit_sym_valid;
    end
  end

  // ==========================================================================
  // Tap multiplexer
  // ==========================================================================
  reg               cap_strobe;
  reg  [WORD_W-1:0] cap_word;
  wire              cap_loop_sel;
  wire              cap_loop_borrow;

  // The timing error is finished after the write register, from the upper
  // bits of each operand and the borrow of the three bits dropped
  assign cap_loop_sel    = (reg_cap_tap == PCPM_TAP_LOOP_ERR);
  assign cap_loop_borrow = (ssp_yl_re[2:0] < ssp_ye_re[2:0]);

  always @(*) begin
    case (reg_cap_tap)
      PCPM_TAP_INPUT: begin
        cap_strobe = in_valid;
        cap_word   = {in_q, in_i};
      end
      PCPM_TAP_RSMP: begin
        cap_strobe = rsmp_valid;
        cap_word   = {rsmp_q, rsmp_i};
      end
      PCPM_TAP_DEROT: begin
        cap_strobe = nco_valid;
        cap_word   = {nco_q, nco_i};
      end
      PCPM_TAP_YON: begin
        cap_strobe = ssp_dec_valid;
        cap_word   = {ssp_yon_im[17:2], ssp_yon_re[17:2]};
      end
      PCPM_TAP_LOOP_ERR: begin
        cap_strobe = ssp_dec_valid;
        cap_word   = {{HALF_W{1'b0}}, ssp_yon_im[17:2]};
      end
      PCPM_TAP_NCO_FREQ: begin
        cap_strobe = ssp_dec_valid;
        cap_word   = nco_freq;
      end
      PCPM_TAP_SYMBOLS: begin
        cap_strobe = vit_sym_valid;
        cap_word   = {cap_sym_count, fs_state, sync_hyp_sel, sync_state, vit_sym};
      end
      default: begin
        cap_strobe = 1'b0;
        cap_word   = {WORD_W{1'b0}};
      end
    endcase
  end

  // ==========================================================================
  // Trigger selection
  // ==========================================================================
  reg               cap_event;
  wire              cap_trigger;
  wire [POST_W-1:0] cap_post;

  always @(*) begin
    case (reg_cap_trig)
      PCPM_TRIG_LOCK:       cap_event = sync_ev_lock;
      PCPM_TRIG_LOSS:       cap_event = sync_ev_lost;
      PCPM_TRIG_FRAME_LOCK: cap_event = fs_ev_frame_lock;
      PCPM_TRIG_IMPULSE:    cap_event = in_ev_impulse;
      default:              cap_event = 1'b0;
    endcase
  end

  assign cap_trigger = reg_cap_trigger | cap_event;
  assign cap_post    = (reg_cap_post > POST_MAX) ? POST_MAX : reg_cap_post;

  // ==========================================================================
  // Write address and post-trigger count
  // ==========================================================================
  // Each counter adds its step flop one cycle late, so that no carry chain
  // follows the strobe and trigger inputs. The value of the current cycle is
  // the register plus its step.
  reg  [ADDR_W-1:0] cap_addr_base;
  reg               cap_addr_step;
  reg               cap_wrapped_base;
  reg  [POST_W-1:0] cap_left_base;
  reg               cap_left_step;
  wire [ADDR_W-1:0] cap_addr_inc;
  wire [ADDR_W-1:0] cap_wr_addr;
  wire [POST_W-1:0] cap_left;
  wire              cap_left_one;

  assign cap_addr_inc = cap_addr_base + 1'b1;
  assign cap_wr_addr  = cap_addr_step ? cap_addr_inc : cap_addr_base;
  assign cap_wrapped  = cap_wrapped_base | (cap_addr_step & (&cap_addr_base));
  assign cap_left     = cap_left_base - {{(POST_W - 1) {1'b0}}, cap_left_step};
  assign cap_left_one = cap_left_step ? (cap_left_base == 13'd2) : (cap_left_base == 13'd1);

  // ==========================================================================
  // Capture state
  // ==========================================================================
  reg  [1:0] cap_state_next;
  reg        cap_take;
  reg        cap_post_take;
  reg        cap_trig_take;
  reg        cap_arm_take;
  wire       cap_post_zero;
  wire       cap_post_one;

  assign cap_post_zero = (reg_cap_post == {POST_W{1'b0}});
  assign cap_post_one  = (reg_cap_post == {{(POST_W - 1) {1'b0}}, 1'b1});

  always @(*) begin
    cap_state_next = cap_state;
    cap_take       = 1'b0;
    cap_post_take  = 1'b0;
    cap_trig_take  = 1'b0;
    cap_arm_take   = 1'b0;

    case (cap_state)
      PCPM_CAP_ARMED: begin
        if (reg_cap_stop) begin
          cap_state_next = PCPM_CAP_DONE;
          cap_take       = cap_strobe;
        end else if (cap_trigger) begin
          cap_trig_take = 1'b1;
          cap_take      = cap_strobe && !cap_post_zero;
          cap_post_take = cap_take;
          if (cap_post_zero || (cap_post_one && cap_strobe)) begin
            cap_state_next = PCPM_CAP_DONE;
          end else begin
            cap_state_next = PCPM_CAP_TRIGGERED;
          end
        end else begin
          cap_take = cap_strobe;
        end
      end

      PCPM_CAP_TRIGGERED: begin
        cap_take      = cap_strobe;
        cap_post_take = cap_strobe;
        if (reg_cap_stop) begin
          cap_state_next = PCPM_CAP_DONE;
        end else if (cap_strobe && cap_left_one) begin
          cap_state_next = PCPM_CAP_DONE;
        end
      end

      default: begin
        if (reg_cap_arm) begin
          cap_state_next = PCPM_CAP_ARMED;
          cap_arm_take   = 1'b1;
        end
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_state        <= PCPM_CAP_IDLE;
      cap_addr_base    <= {ADDR_W{1'b0}};
      cap_addr_step    <= 1'b0;
      cap_wrapped_base <= 1'b0;
      cap_left_base    <= {POST_W{1'b0}};
      cap_left_step    <= 1'b0;
      cap_trig_addr    <= {ADDR_W{1'b0}};
      cap_ev_done      <= 1'b0;
    end else begin
      cap_state     <= cap_state_next;
      cap_addr_step <= cap_take;
      cap_left_step <= cap_post_take;
      cap_ev_done   <= (cap_state_next == PCPM_CAP_DONE) && (cap_state != PCPM_CAP_DONE);

      if (cap_arm_take) begin
        cap_addr_base    <= {ADDR_W{1'b0}};
        cap_wrapped_base <= 1'b0;
      end else begin
        cap_addr_base    <= cap_wr_addr;
        cap_wrapped_base <= cap_wrapped;
      end

      if (cap_trig_take) begin
        cap_left_base <= cap_post;
        cap_trig_addr <= cap_wr_addr;
      end else begin
        cap_left_base <= cap_left;
      end
    end
  end

  assign cap_oldest = cap_wr_addr & {ADDR_W{cap_wrapped}};

  // ==========================================================================
  // Write register
  // ==========================================================================
  reg               cap_wr_pend;
  reg  [ADDR_W-1:0] cap_wr_pend_addr;
  reg  [WORD_W-1:0] cap_wr_pend_data;
  reg               cap_wr_pend_loop;
  reg  [PART_W-1:0] cap_wr_pend_late;
  reg  [PART_W-1:0] cap_wr_pend_early;
  reg               cap_wr_pend_borrow;
  wire [HALF_W-1:0] cap_wr_timing;
  wire [WORD_W-1:0] cap_wr_word;
  wire              cap_wr_issue;
  wire              cap_wr_free;

  // A read takes the port first, and the word waits one cycle
  assign cap_wr_issue = cap_wr_pend && !reg_cap_rd_req;
  assign cap_wr_free  = !cap_wr_pend || !reg_cap_rd_req;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_wr_pend        <= 1'b0;
      cap_wr_pend_addr   <= {ADDR_W{1'b0}};
      cap_wr_pend_data   <= {WORD_W{1'b0}};
      cap_wr_pend_loop   <= 1'b0;
      cap_wr_pend_late   <= {PART_W{1'b0}};
      cap_wr_pend_early  <= {PART_W{1'b0}};
      cap_wr_pend_borrow <= 1'b0;
    end else begin
      if (cap_take) begin
        cap_wr_pend <= 1'b1;
      end else if (cap_wr_issue) begin
        cap_wr_pend <= 1'b0;
      end

      // The register loads in every cycle in which it is free, and only a
      // taken word is marked for writing, so that neither the strobe nor the
      // state decision reaches these flops
      if (cap_wr_free) begin
        cap_wr_pend_addr   <= cap_wr_addr;
        cap_wr_pend_data   <= cap_word;
        cap_wr_pend_loop   <= cap_loop_sel;
        cap_wr_pend_late   <= ssp_yl_re[PCPM_Y_W-1:3];
        cap_wr_pend_early  <= ssp_ye_re[PCPM_Y_W-1:3];
        cap_wr_pend_borrow <= cap_loop_borrow;
      end
    end
  end

  assign cap_wr_timing = {cap_wr_pend_late[PART_W-1], cap_wr_pend_late} -
                         {cap_wr_pend_early[PART_W-1], cap_wr_pend_early} -
                         {{(HALF_W - 1) {1'b0}}, cap_wr_pend_borrow};
  assign cap_wr_word = cap_wr_pend_loop ? {cap_wr_timing, cap_wr_pend_data[HALF_W-1:0]} :
                       cap_wr_pend_data;

  // ==========================================================================
  // Memory macros
  // ==========================================================================
  wire [  ROW_W-1:0] ram_addr;
  wire               ram_we;
  wire               ram_ce_lo;
  wire               ram_ce_hi;
  wire [MACRO_W-1:0] ram_wdata;
  wire [MACRO_W-1:0] ram_rdata_lo;
  wire [MACRO_W-1:0] ram_rdata_hi;

  assign ram_addr = reg_cap_rd_req ? reg_cap_rd_addr[ROW_W-1:0] : cap_wr_pend_addr[ROW_W-1:0];
  assign ram_we = !reg_cap_rd_req;
  assign ram_ce_lo = reg_cap_rd_req ? !reg_cap_rd_addr[ROW_W] : (cap_wr_pend && !cap_wr_pend_addr[ROW_W]);
  assign ram_ce_hi = reg_cap_rd_req ? reg_cap_rd_addr[ROW_W] : (cap_wr_pend && cap_wr_pend_addr[ROW_W]);
  assign ram_wdata = {{(MACRO_W - WORD_W) {1'b0}}, cap_wr_word};

  pcpm_ram_sp #(
      .DEPTH(2048),
      .WIDTH(MACRO_W)
  ) u_ram_lo (
      .clk  (clk),
      .ce   (ram_ce_lo),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata_lo)
  );

  pcpm_ram_sp #(
      .DEPTH(2048),
      .WIDTH(MACRO_W)
  ) u_ram_hi (
      .clk  (clk),
      .ce   (ram_ce_hi),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata_hi)
  );

  // ==========================================================================
  // Read data
  // ==========================================================================
  reg               cap_rd_bank;
  reg               cap_rd_hit;
  reg  [WORD_W-1:0] cap_rd_bypass;
  wire [WORD_W-1:0] cap_rd_word;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_rd_valid  <= 1'b0;
      cap_rd_bank   <= 1'b0;
      cap_rd_hit    <= 1'b0;
      cap_rd_bypass <= {WORD_W{1'b0}};
    end else begin
      cap_rd_valid <= reg_cap_rd_req;
      cap_rd_bank <= reg_cap_rd_addr[ROW_W];
      cap_rd_hit <= reg_cap_rd_req && cap_wr_pend && (reg_cap_rd_addr == cap_wr_pend_addr);
      cap_rd_bypass <= cap_wr_word;
    end
  end

  // The word still in the write register is newer than the macro's copy
  assign cap_rd_word = cap_rd_hit ? cap_rd_bypass :
                       cap_rd_bank ? ram_rdata_hi[WORD_W-1:0] : ram_rdata_lo[WORD_W-1:0];
  assign cap_rd_data = cap_rd_word & {WORD_W{cap_rd_valid}};

endmodule

`default_nettype wire
