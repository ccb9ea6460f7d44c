// ============================================================================
// pcpm_axis_sink.svh : byte sink with stall patterns
// ============================================================================
// Event stalls start on the clock after the byte before the chosen position
// is accepted, so the byte at that position waits with tvalid high.

typedef enum {
  PCPM_STALL_NONE,
  PCPM_STALL_RANDOM,
  PCPM_STALL_LONG,
  PCPM_STALL_FRAME_START,
  PCPM_STALL_MID_FRAME,
  PCPM_STALL_LAST_BYTE,
  PCPM_STALL_POSITION
} pcpm_stall_e;

class pcpm_axis_sink;

  virtual pcpm_axis_if #(8) vif;
  pcpm_frame_scoreboard scoreboard;
  pcpm_rng              rng;

  pcpm_stall_e     mode          = PCPM_STALL_NONE;
  real             ready_chance  = 0.5;
  longint unsigned long_period   = 100_000;
  longint unsigned long_length   = 60_000;
  int unsigned     event_length  = 40_000;
  int unsigned     event_every   = 4;        // stall on one frame in N
  int unsigned     frame_bytes   = 128;
  int unsigned     event_position;           // byte of PCPM_STALL_POSITION

  longint unsigned clock_count;
  longint unsigned accepted;
  int unsigned     byte_in_frame;
  int unsigned     frame_number;
  int unsigned     stall_left;

  function new(virtual pcpm_axis_if #(8) vif, pcpm_frame_scoreboard scoreboard, pcpm_rng rng);
    this.vif        = vif;
    this.scoreboard = scoreboard;
    this.rng        = rng;
  endfunction

  protected function bit event_due();
    int unsigned position;
    if (frame_number % event_every != 0) return 0;
    case (mode)
      PCPM_STALL_FRAME_START: position = 0;
      PCPM_STALL_MID_FRAME:   position = frame_bytes / 2;
      PCPM_STALL_LAST_BYTE:   position = frame_bytes - 1;
      PCPM_STALL_POSITION:    position = event_position;
      default:                return 0;
    endcase
    return byte_in_frame == position;
  endfunction

  task run();
    bit ready;
    forever begin
      @(posedge vif.clk);
      clock_count++;

      // Transfer at this edge
      if (vif.tvalid === 1'b1 && vif.tready === 1'b1) begin
        accepted++;
        if (scoreboard != null) scoreboard.put(vif.tdata, vif.tuser, vif.tlast);
        if (vif.tlast) begin
          byte_in_frame = 0;
          frame_number++;
        end else begin
          byte_in_frame++;
        end
        if (event_due()) stall_left = event_length;
      end

      // Next tready
      case (mode)
        PCPM_STALL_RANDOM: ready = rng.chance(ready_chance);
        PCPM_STALL_LONG:   ready = (clock_count % long_period) >= long_length;
        default:           ready = 1'b1;
      endcase
      if (stall_left > 0) begin
        stall_left--;
        ready = 1'b0;
      end
      vif.tready <= ready;
    end
  endtask

endclass
