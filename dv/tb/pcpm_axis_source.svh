// ============================================================================
// pcpm_axis_source.svh : sample source on the AXI4-Stream input
// ============================================================================
// In ADC mode a sample is produced every clocks_per_sample clocks into a
// backlog, and tvalid is raised whenever the backlog holds one. A gap holds
// tvalid low while the backlog grows, so the source then catches up as fast
// as tready allows. In FIFO mode tvalid stays high and tready alone paces.

typedef struct {
  longint unsigned after_sample;
  int unsigned     clocks;
} pcpm_gap_t;

class pcpm_axis_source;

  virtual pcpm_axis_if #(32) vif;
  pcpm_channel     channel;

  real             clocks_per_sample = 5.0;
  bit              fifo_mode;
  bit              enabled;
  pcpm_gap_t       gaps[$];

  longint unsigned clock_count;
  longint unsigned sent_count;
  longint unsigned produced_count;
  int unsigned     max_backlog;

  protected bit [31:0]   backlog[$];
  protected real         next_due;
  protected bit          holding;
  protected bit [31:0]   word;
  protected int unsigned gap_left;

  function new(virtual pcpm_axis_if #(32) vif, pcpm_channel channel);
    this.vif     = vif;
    this.channel = channel;
  endfunction

  function void add_gap(longint unsigned after_sample, int unsigned clocks);
    pcpm_gap_t gap;
    gap.after_sample = after_sample;
    gap.clocks       = clocks;
    gaps.push_back(gap);
  endfunction

  function int unsigned backlog_size();
    return backlog.size();
  endfunction

  function void drive_idle();
    vif.tvalid = 1'b0;
    vif.tdata  = '0;
    vif.tuser  = 1'b0;
    vif.tlast  = 1'b0;
  endfunction

  task run();
    next_due = 0.0;
    forever begin
      @(posedge vif.clk);
      clock_count++;

      // Transfer at this edge
      if (vif.tvalid === 1'b1 && vif.tready === 1'b1) begin
        holding = 0;
        sent_count++;
        foreach (gaps[g])
          if (gaps[g].after_sample == sent_count) gap_left = gaps[g].clocks;
      end

      // Sampling clock
      if (enabled && !fifo_mode) begin
        if (clocks_per_sample < 4.0)
          $fatal(1, "source: %.2f clocks per sample, below the input limit of 4", clocks_per_sample);
        while (real'(clock_count) >= next_due) begin
          backlog.push_back(channel.next_word());
          produced_count++;
          next_due += clocks_per_sample;
        end
        if (backlog.size() > max_backlog) max_backlog = backlog.size();
      end else if (!enabled) begin
        next_due = real'(clock_count) + 1.0;
      end

      // Present the next sample
      if (gap_left > 0) begin
        gap_left--;
      end else if (!holding && enabled) begin
        if (fifo_mode) begin
          word    = channel.next_word();
          holding = 1;
          produced_count++;
        end else if (backlog.size() > 0) begin
          word    = backlog.pop_front();
          holding = 1;
        end
      end
      vif.tvalid <= holding;
      vif.tdata  <= word;
    end
  endtask

endclass
