// ============================================================================
// pcpm_top_stub.sv : behavioral stand-in for testbench self-test
// ============================================================================
// Registers, resets and input pacing as the testbench expects them, and an
// output that replays the testbench frames (sync then PN23) through a
// 256-entry FIFO with one byte held back, one byte per 20 input samples.

`timescale 1ns / 1ps

module pcpm_top #(
    parameter integer SAMPLE_W = 16
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        s_axis_tvalid,
    output wire        s_axis_tready,
    input  wire [31:0] s_axis_tdata,
    output wire        m_axis_tvalid,
    input  wire        m_axis_tready,
    output wire [7:0]  m_axis_tdata,
    output wire        m_axis_tuser,
    output wire        m_axis_tlast,
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [11:0] paddr,
    input  wire [31:0] pwdata,
    input  wire [3:0]  pstrb,
    input  wire [2:0]  pprot,
    output reg  [31:0] prdata,
    output wire        pready,
    output reg         pslverr,
    output wire        irq
);

`include "pcpm_defs.vh"
`include "pcpm_regs.vh"

  // ==========================================================================
  // Resets
  // ==========================================================================
  reg [1:0] chip_sync;
  reg [1:0] dp_sync;
  reg [31:0] regs [0:1023];
  wire chip_rst_n = chip_sync[1];
  wire soft_rst   = regs[PCPM_A_CTRL >> 2][PCPM_CTRL_SOFT_RST];
  wire dp_rst_n   = dp_sync[1];

  always @(posedge clk or negedge rst_n)
    if (!rst_n) chip_sync <= 2'b00;
    else        chip_sync <= {chip_sync[0], 1'b1};

  always @(posedge clk or negedge rst_n)
    if (!rst_n)        dp_sync <= 2'b00;
    else if (soft_rst) dp_sync <= 2'b00;
    else               dp_sync <= {dp_sync[0], 1'b1};

  // ==========================================================================
  // Input pacing
  // ==========================================================================
  reg [1:0]  ready_wait;
  reg [31:0] sample_count;
  wire       accept = s_axis_tvalid && s_axis_tready;

  assign s_axis_tready = dp_rst_n && ready_wait == 0;

  always @(posedge clk or negedge rst_n)
    if (!rst_n) begin
      ready_wait   <= 0;
      sample_count <= 0;
    end else if (!dp_rst_n) begin
      ready_wait   <= 0;
      sample_count <= 0;
    end else begin
      if (accept)              ready_wait <= 3;
      else if (ready_wait > 0) ready_wait <= ready_wait - 1;
      if (accept) sample_count <= sample_count + 1;
    end

  wire sym_start = accept && (sample_count % 5 == 4);
  wire byte_due  = accept && (sample_count % 20 == 19);

  // ==========================================================================
  // Registers
  // ==========================================================================
  function automatic bit mapped(input [11:0] addr);
    return addr <= 12'h01C || (addr >= 12'h040 && addr <= 12'h060) ||
           (addr >= 12'h080 && addr <= 12'h0C4) || (addr >= 12'h100 && addr <= 12'h110) ||
           (addr >= 12'h140 && addr <= 12'h160);
  endfunction

  function automatic bit read_only(input [11:0] addr);
    return addr == PCPM_A_ID || addr == PCPM_A_VERSION || addr == PCPM_A_STATUS ||
           (addr >= 12'h100 && addr <= 12'h110) || (addr >= 12'h144 && addr <= 12'h160);
  endfunction

  function automatic [31:0] write_mask(input [11:0] addr);
    case (addr)
      PCPM_A_CTRL:        return 32'h3;
      PCPM_A_IRQ_ENABLE:  return 32'hFF;
      PCPM_A_COMMIT_TIMEOUT, PCPM_A_FARROW_STEP, PCPM_A_SYNC_PAT_LO, PCPM_A_SYNC_PAT_HI,
      PCPM_A_ACQ_DWELL1, PCPM_A_ACQ_DWELL2, PCPM_A_ACQ_LOST, PCPM_A_LOCK_CAR, PCPM_A_LOCK_TIM,
      PCPM_A_LOCK_TRL, PCPM_A_RESOLVER: return 32'hFFFF_FFFF;
      PCPM_A_RATE:        return 32'h37F;
      PCPM_A_INDEX:       return 32'h3;
      PCPM_A_BIT_MAP:     return 32'hFF;
      PCPM_A_SYNC_CFG:    return 32'h0F0F_3F7F;
      PCPM_A_FRAME_LEN, PCPM_A_IN_LOCKOUT, PCPM_A_FLL_SETTLE: return 32'hFFFF;
      PCPM_A_TRELLIS:     return 32'h77F;
      PCPM_A_IN_DC:       return 32'h10F;
      PCPM_A_IN_AGC, PCPM_A_IN_IMP: return 32'h01FF_FFFF;
      PCPM_A_NCO_FLL:     return 32'h1F;
      PCPM_A_PLL_ACQ, PCPM_A_PLL_TRK, PCPM_A_TIM_ACQ, PCPM_A_TIM_TRK: return 32'h1F1F;
      PCPM_A_LOCK_WIN:    return 32'hFFF;
      default:            return 32'h0;
    endcase
  endfunction

  reg         pready_q;
  reg         commit_pend;
  reg  [31:0] commit_count;
  reg         commit_done;
  reg  [7:0]  irq_status;
  reg         irq_q;
  reg         locked;
  wire [11:0] word_addr = {paddr[11:2], 2'b00};
  wire [31:0] lanes     = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
  wire        enable    = regs[PCPM_A_CTRL >> 2][PCPM_CTRL_ENABLE];
  wire        acq_idle  = !enable || !dp_rst_n;
  wire [31:0] status    = {19'h0, 1'b0, 1'b0, !dp_rst_n, commit_pend, 1'b0,
                           acq_idle ? PCPM_FRM_SEARCH : PCPM_FRM_LOCK, 3'b000,
                           acq_idle ? PCPM_ACQ_IDLE : PCPM_ACQ_TRACK};
  wire        answer    = psel && (!penable || !pready_q);
  wire        do_write  = psel && penable && pready_q && pwrite && !pslverr;
  wire        commit_go = commit_pend && (sym_start || acq_idle || commit_count == 1);

  assign pready = pready_q;
  assign irq    = irq_q;

  always @(posedge clk or negedge chip_rst_n) begin
    if (!chip_rst_n) begin
      for (int r = 0; r < 1024; r++) regs[r] <= 0;
      regs[PCPM_A_COMMIT_TIMEOUT >> 2] <= PCPM_R_COMMIT_TIMEOUT;
      regs[PCPM_A_RATE >> 2]           <= PCPM_R_RATE;
      regs[PCPM_A_FARROW_STEP >> 2]    <= PCPM_R_FARROW_STEP;
      regs[PCPM_A_BIT_MAP >> 2]        <= PCPM_R_BIT_MAP;
      regs[PCPM_A_SYNC_PAT_LO >> 2]    <= PCPM_R_SYNC_PAT_LO;
      regs[PCPM_A_SYNC_CFG >> 2]       <= PCPM_R_SYNC_CFG;
      regs[PCPM_A_FRAME_LEN >> 2]      <= PCPM_R_FRAME_LEN;
      regs[PCPM_A_TRELLIS >> 2]        <= PCPM_R_TRELLIS;
      regs[PCPM_A_IN_DC >> 2]          <= PCPM_R_IN_DC;
      regs[PCPM_A_IN_AGC >> 2]         <= PCPM_R_IN_AGC;
      regs[PCPM_A_IN_IMP >> 2]         <= PCPM_R_IN_IMP;
      regs[PCPM_A_IN_LOCKOUT >> 2]     <= PCPM_R_IN_LOCKOUT;
      regs[PCPM_A_NCO_FLL >> 2]        <= PCPM_R_NCO_FLL;
      regs[PCPM_A_PLL_ACQ >> 2]        <= PCPM_R_PLL_ACQ;
      regs[PCPM_A_PLL_TRK >> 2]        <= PCPM_R_PLL_TRK;
      regs[PCPM_A_TIM_ACQ >> 2]        <= PCPM_R_TIM_ACQ;
      regs[PCPM_A_TIM_TRK >> 2]        <= PCPM_R_TIM_TRK;
      regs[PCPM_A_ACQ_DWELL1 >> 2]     <= PCPM_R_ACQ_DWELL1;
      regs[PCPM_A_ACQ_DWELL2 >> 2]     <= PCPM_R_ACQ_DWELL2;
      regs[PCPM_A_ACQ_LOST >> 2]       <= PCPM_R_ACQ_LOST;
      regs[PCPM_A_LOCK_WIN >> 2]       <= PCPM_R_LOCK_WIN;
      regs[PCPM_A_RESOLVER >> 2]       <= PCPM_R_RESOLVER;
      regs[PCPM_A_LOCK_CAR >> 2]       <= PCPM_R_LOCK_CAR;
      regs[PCPM_A_LOCK_TIM >> 2]       <= PCPM_R_LOCK_TIM;
      regs[PCPM_A_LOCK_TRL >> 2]       <= PCPM_R_LOCK_TRL;
      regs[PCPM_A_FLL_SETTLE >> 2]     <= PCPM_R_FLL_SETTLE;
      prdata       <= 0;
      pslverr      <= 0;
      pready_q     <= 0;
      commit_pend  <= 0;
      commit_count <= 0;
      commit_done  <= 0;
      irq_status   <= 0;
      irq_q        <= 0;
      locked       <= 0;
    end else begin
      // Response, loaded at the end of the setup phase
      pready_q <= answer;
      pslverr  <= answer && (!mapped(word_addr) || (pwrite && read_only(word_addr)));
      prdata   <= 0;
      if (answer && !pwrite && mapped(word_addr)) begin
        case (word_addr)
          PCPM_A_ID:         prdata <= PCPM_ID_VALUE;
          PCPM_A_VERSION:    prdata <= PCPM_VERSION_VALUE;
          PCPM_A_COMMIT:     prdata <= commit_pend;
          PCPM_A_STATUS:     prdata <= status;
          PCPM_A_IRQ_STATUS: prdata <= irq_status;
          default:           prdata <= regs[word_addr >> 2];
        endcase
      end

      // Commit
      if (commit_pend) commit_count <= commit_count - 1;
      if (commit_go) commit_pend <= 0;
      commit_done <= commit_go;

      // Writes at the end of the access phase
      if (do_write) begin
        regs[word_addr >> 2] <= (regs[word_addr >> 2] & ~(lanes & write_mask(word_addr))) |
                                (pwdata & lanes & write_mask(word_addr));
        if (word_addr == PCPM_A_COMMIT && pwdata[0] && pstrb[0] && !commit_pend) begin
          commit_pend  <= 1'b1;
          commit_count <= (regs[PCPM_A_COMMIT_TIMEOUT >> 2] == 0) ? 1 : regs[PCPM_A_COMMIT_TIMEOUT >> 2];
        end
      end
      locked     <= !acq_idle;
      irq_status <= (irq_status & ~((do_write && word_addr == PCPM_A_IRQ_STATUS) ? pwdata[7:0] & lanes[7:0] : 8'h0)) |
                    {commit_done, 4'h0, !acq_idle && !locked, 1'b0, !acq_idle && !locked};
      irq_q      <= |(irq_status & regs[PCPM_A_IRQ_ENABLE >> 2][7:0]);
    end
  end

  // ==========================================================================
  // Frame replay
  // ==========================================================================
  reg [22:0] pn;
  int        bit_in_frame;
  reg [7:0]  next_byte;
  reg        held_valid;
  reg [7:0]  held_data;
  reg        held_user;
  reg        dropping;
  reg [9:0]  fifo [0:255];
  int        fifo_count;
  int        write_ptr;
  int        read_ptr;
  wire       fifo_read = m_axis_tvalid && m_axis_tready;
  wire [15:0] frame_bits = regs[PCPM_A_FRAME_LEN >> 2][15:0];

  function automatic [7:0] frame_byte(input int position, inout reg [22:0] state);
    reg [7:0] value;
    for (int i = 0; i < 8; i++) begin
      if (position + i < 32) begin
        value = {value[6:0], regs[PCPM_A_SYNC_PAT_LO >> 2][31 - position - i]};
      end else begin
        value = {value[6:0], state[22] ^ state[17]};
        state = {state[21:0], state[22] ^ state[17]};
      end
    end
    return value;
  endfunction

  assign m_axis_tvalid = fifo_count > 0;
  assign m_axis_tdata  = fifo[read_ptr][7:0];
  assign m_axis_tuser  = fifo[read_ptr][8];
  assign m_axis_tlast  = fifo[read_ptr][9];

  always @(posedge clk or negedge rst_n) begin
    int        count;
    reg [22:0] state;
    reg [7:0]  value;
    reg        first;
    reg        last;
    if (!rst_n) begin
      pn           <= 23'h7F_FFFF;
      bit_in_frame <= 0;
      held_valid   <= 0;
      dropping     <= 0;
      fifo_count   <= 0;
      write_ptr    <= 0;
      read_ptr     <= 0;
    end else begin
      count = fifo_count;
      if (fifo_read) begin
        read_ptr <= (read_ptr + 1) % 256;
        count--;
      end
      if (byte_due && enable && dp_rst_n) begin
        state = pn;
        value = frame_byte(bit_in_frame, state);
        first = bit_in_frame == 0;
        last  = bit_in_frame + 8 >= frame_bits;
        pn           <= state;
        bit_in_frame <= last ? 0 : bit_in_frame + 8;
        if (first) begin
          dropping   <= count > 254;
          held_valid <= count <= 254;
          held_data  <= value;
          held_user  <= 1;
        end else if (held_valid) begin
          if (count == 255) begin
            fifo[write_ptr] <= {1'b1, held_user, held_data};
            write_ptr  <= (write_ptr + 1) % 256;
            count++;
            held_valid <= 0;
          end else if (last) begin
            fifo[write_ptr]             <= {1'b0, held_user, held_data};
            fifo[(write_ptr + 1) % 256] <= {1'b1, 1'b0, value};
            write_ptr  <= (write_ptr + 2) % 256;
            count += 2;
            held_valid <= 0;
          end else begin
            fifo[write_ptr] <= {1'b0, held_user, held_data};
            write_ptr  <= (write_ptr + 1) % 256;
            count++;
            held_data  <= value;
            held_user  <= 0;
          end
        end
      end
      fifo_count <= count;
    end
  end

endmodule
