// ============================================================================
// pcpm_frames.svh : frame generator and received-frame scoreboard
// ============================================================================

typedef byte unsigned pcpm_bytes_t[];

// ============================================================================
// Frame generator
// ============================================================================
// Frames are built one at a time as the transmitter pulls bits. Every frame
// starts with the sync pattern, first bit most significant, and the payload
// continues one PN23 sequence (x^23 + x^18 + 1) across frames. FILL repeats
// fill_byte, by default 0xB4, which under the default bit map is the symbol
// sequence (+1, +3, -1, -3). Note that ALT alternates bits, which under the
// default bit map is a constant symbol, and 0x99 as fill_byte gives
// alternating symbols (+1, -1). With fill_word_on, FILL carries fill_word once
// per frame, at the frame midpoint, and with fill_word_repeat it repeats
// fill_word instead of fill_byte. SYNC is PN with a copy of the sync pattern in the middle
// of every frame. SYNC_RANDOM is PN with a copy at a random payload position
// in a share of the frames (emulate_chance), never in two frames in a row.

typedef enum {
  PCPM_DATA_PN,
  PCPM_DATA_ZERO,
  PCPM_DATA_ONE,
  PCPM_DATA_ALT,
  PCPM_DATA_FILL,
  PCPM_DATA_SYNC,
  PCPM_DATA_SYNC_RANDOM
} pcpm_data_e;

class pcpm_frame_gen;

  int unsigned     frame_len    = 1024;
  bit [63:0]       sync_pattern = 64'hFE6B_2840;
  int unsigned     sync_len     = 32;
  pcpm_data_e      data_mode    = PCPM_DATA_PN;
  bit [22:0]       pn_state     = 23'h7F_FFFF;
  bit [7:0]        fill_byte      = 8'hB4;
  bit [15:0]       fill_word      = 16'h6969;
  bit              fill_word_on   = 1'b0;
  bit              fill_word_repeat = 1'b0;
  pcpm_rng         rng;
  real             emulate_chance = 0.5;
  int              emulate_at     = -1;
  int              emulated[$];

  // Payload plan: each frame built takes the next entry, -1 for PN data and
  // a fill byte otherwise. frame_payload keeps the entry of every frame.
  int              payload_plan[$];
  int              frame_payload[$];

  // Sync errors: each frame built takes the next mask, whose set bits flip
  // the matching bits of its sync pattern
  bit [63:0]       sync_flip_plan[$];

  // Pattern copies: each frame built takes the next entry, -1 for none and
  // otherwise the payload bit at which a copy of the sync pattern starts
  int              copy_plan[$];

  int unsigned     frame_count;
  pcpm_bytes_t     frames[$];

  protected bit    frame_bits[];
  protected int    bit_index;
  protected bit    alt_bit;

  function new();
    bit_index = -1;
  endfunction

  function bit pn_bit();
    bit feedback = pn_state[22] ^ pn_state[17];
    pn_state = {pn_state[21:0], feedback};
    return feedback;
  endfunction

  function bit payload_bit(int position);
    case (data_mode)
      PCPM_DATA_FILL: begin
        int offset = position - frame_len / 2;
        if (fill_word_on && offset >= 0 && offset < 16) return fill_word[15-offset];
        if (fill_word_repeat) return fill_word[15 - position % 16];
        return fill_byte[7 - position % 8];
      end
      PCPM_DATA_SYNC: begin
        int offset = position - frame_len / 2;
        if (offset >= 0 && offset < sync_len) return sync_pattern[sync_len-1-offset];
        return pn_bit();
      end
      PCPM_DATA_SYNC_RANDOM: begin
        int offset = position - emulate_at;
        if (emulate_at >= 0 && offset >= 0 && offset < sync_len) return sync_pattern[sync_len-1-offset];
        return pn_bit();
      end
      PCPM_DATA_ZERO: return 1'b0;
      PCPM_DATA_ONE:  return 1'b1;
      PCPM_DATA_ALT: begin
        alt_bit = ~alt_bit;
        return alt_bit;
      end
      default:        return pn_bit();
    endcase
  endfunction

  function void build_frame();
    pcpm_bytes_t packed_bytes;
    bit [63:0]   flip;
    int          copy;

    // Planned payload
    if (payload_plan.size() > 0) begin
      int entry = payload_plan.pop_front();
      if (entry < 0) begin
        data_mode = PCPM_DATA_PN;
      end else begin
        data_mode = PCPM_DATA_FILL;
        fill_byte = 8'(entry);
      end
    end
    frame_payload.push_back((data_mode == PCPM_DATA_FILL) ? int'(fill_byte) : -1);

    // Emulated sync position
    if (data_mode == PCPM_DATA_SYNC_RANDOM && emulate_at < 0 && rng != null &&
        rng.chance(emulate_chance))
      emulate_at = sync_len + int'(rng.next32() % (frame_len - 2 * sync_len + 1));
    else
      emulate_at = -1;
    emulated.push_back(emulate_at);

    flip = (sync_flip_plan.size() > 0) ? sync_flip_plan.pop_front() : 64'h0;
    copy = (copy_plan.size() > 0) ? copy_plan.pop_front() : -1;
    frame_bits = new[frame_len];
    for (int i = 0; i < frame_len; i++) begin
      if (i < sync_len) frame_bits[i] = sync_pattern[sync_len-1-i] ^ flip[sync_len-1-i];
      else              frame_bits[i] = payload_bit(i);
    end
    if (copy >= int'(sync_len) && copy + sync_len <= frame_len)
      for (int i = 0; i < sync_len; i++) frame_bits[copy+i] = sync_pattern[sync_len-1-i];

    packed_bytes = new[frame_len / 8];
    foreach (packed_bytes[b]) begin
      for (int i = 0; i < 8; i++) packed_bytes[b] = {packed_bytes[b][6:0], frame_bits[8*b+i]};
    end
    frames.push_back(packed_bytes);
    frame_count++;
    bit_index = 0;
  endfunction

  virtual function bit next_bit();
    bit value;
    if (bit_index < 0 || bit_index >= frame_len) build_frame();
    value = frame_bits[bit_index];
    bit_index++;
    return value;
  endfunction

endclass

// ============================================================================
// Scoreboard
// ============================================================================
// A received frame is matched against the transmitted frames after the last
// matched one. Frames skipped between two received frames are counted, and
// a frame that ends early with tlast counts as truncated when every byte it
// carries is correct.
//
// With tally_bits set, every frame closed is also compared bit by bit after
// the sync pattern. Bits of skipped frames and bits missing from a short
// frame are tallied as errors, because the link never delivered them.

class pcpm_frame_scoreboard;

  string           name = "frames";
  pcpm_frame_gen   source;
  int unsigned     search_window = 64;
  int unsigned     max_reports   = 8;

  int unsigned     bytes_received;
  int unsigned     frames_ok;
  int unsigned     frames_truncated;
  int unsigned     frames_bad;
  int unsigned     frames_skipped;
  int unsigned     byte_errors;
  int unsigned     framing_errors;
  int              last_match = -1;

  bit              tally_bits;
  bit              trace_bits;
  longint unsigned payload_bits;
  longint unsigned bit_errors;
  longint unsigned bits_missing;
  int unsigned     tally_frames;
  int unsigned     frame_bits;
  int unsigned     frame_errors;

  protected byte unsigned current[$];
  protected bit           in_frame;
  protected int unsigned  reports;

  function new(pcpm_frame_gen source);
    this.source = source;
  endfunction

  function bit open_frame();
    return in_frame;
  endfunction

  function void reset_stream();
    current.delete();
    in_frame = 0;
  endfunction

  function void report(string text);
    if (reports < max_reports) $display("[%0t] %s: %s", $time, name, text);
    reports++;
  endfunction

  function void put(byte unsigned data, bit user, bit last);
    bytes_received++;
    if (user) begin
      if (in_frame) begin
        framing_errors++;
        report($sformatf("tuser inside a frame after %0d bytes", current.size()));
      end
      current.delete();
      in_frame = 1;
    end else if (!in_frame) begin
      framing_errors++;
      report($sformatf("byte 0x%02x outside a frame", data));
      if (last) return;
      in_frame = 1;
    end

    current.push_back(data);
    if (last) begin
      check_frame();
      current.delete();
      in_frame = 0;
    end
  endfunction

  protected function int count_matches(int index);
    int matched = 0;
    int length  = source.frames[index].size();
    for (int i = 0; i < current.size() && i < length; i++)
      if (current[i] == source.frames[index][i]) matched++;
    return matched;
  endfunction

  protected function void tally_frame(int index);
    int unsigned length = source.frames[index].size();
    longint unsigned bits_before   = payload_bits;
    longint unsigned errors_before = bit_errors;
    for (int b = 0; b < length; b++) begin
      for (int i = 0; i < 8; i++) begin
        if (8 * b + i < source.sync_len) continue;
        payload_bits++;
        if (b >= current.size()) begin
          bit_errors++;
          bits_missing++;
        end else if (current[b][7-i] != source.frames[index][b][7-i]) begin
          bit_errors++;
          if (trace_bits) $display("bit error: frame %0d bit %0d", index, 8 * b + i);
        end
      end
    end
    tally_frames++;
    frame_bits   = payload_bits - bits_before;
    frame_errors = bit_errors - errors_before;
  endfunction

  protected function void tally_skipped(int count);
    longint unsigned bits = longint'(count) * (source.frame_len - source.sync_len);
    payload_bits += bits;
    bit_errors   += bits;
    bits_missing += bits;
  endfunction

  protected function void check_frame();
    int first;
    int last;
    int best       = -1;
    int best_count = -1;
    int length;

    first = (last_match < 0) ? 0 : last_match + 1;
    last  = (last_match < 0) ? source.frames.size() - 1 : last_match + search_window;
    if (last > source.frames.size() - 1) last = source.frames.size() - 1;
    for (int index = first; index <= last; index++) begin
      int count = count_matches(index);
      if (count > best_count) begin
        best       = index;
        best_count = count;
      end
    end

    if (best < 0) begin
      frames_bad++;
      byte_errors += current.size();
      report($sformatf("frame of %0d bytes with no transmitted frame to match", current.size()));
      return;
    end

    length = source.frames[best].size();
    if (best_count == current.size() && current.size() == length) begin
      frames_ok++;
    end else if (best_count == current.size() && current.size() < length) begin
      frames_truncated++;
    end else begin
      int errors = current.size() - best_count;
      if (current.size() > length) errors = length - best_count + current.size() - length;
      frames_bad++;
      byte_errors += errors;
      report($sformatf("frame %0d: %0d of %0d bytes wrong (expected %0d bytes)",
                       best, errors, current.size(), length));
    end

    if (last_match >= 0 && best > last_match + 1) begin
      frames_skipped += best - last_match - 1;
      if (tally_bits) tally_skipped(best - last_match - 1);
    end
    if (tally_bits) tally_frame(best);
    last_match = best;
  endfunction

  function string summary();
    return $sformatf("%0d bytes, frames ok %0d truncated %0d bad %0d skipped %0d, byte errors %0d, framing errors %0d",
                     bytes_received, frames_ok, frames_truncated, frames_bad, frames_skipped,
                     byte_errors, framing_errors);
  endfunction

endclass
