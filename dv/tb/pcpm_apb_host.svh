// ============================================================================
// pcpm_apb_host.svh : APB4 requester tasks
// ============================================================================

class pcpm_apb_host;

  virtual pcpm_apb_if vif;
  pcpm_reg_model      model;
  int unsigned        timeout    = 1000;
  int unsigned        passed;
  int unsigned        failed;
  int unsigned        max_reports = 20;
  int unsigned        last_waits;

  function new(virtual pcpm_apb_if vif, pcpm_reg_model model = null);
    this.vif   = vif;
    this.model = model;
  endfunction

  function void drive_idle();
    vif.psel    = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite  = 1'b0;
    vif.paddr   = '0;
    vif.pwdata  = '0;
    vif.pstrb   = '0;
    vif.pprot   = '0;
  endfunction

  function void check(bit condition, string text);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= max_reports) $display("[%0t] ERROR apb: %s", $time, text);
    end
  endfunction

  // One transfer. The setup phase is driven at the next clock edge, so a
  // call made right after an edge starts in that cycle.
  task transfer(bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb,
                output bit [31:0] rdata, output bit error);
    int unsigned waited = 0;
    vif.psel    <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite  <= write;
    vif.paddr   <= addr;
    vif.pwdata  <= write ? wdata : 32'h0;
    vif.pstrb   <= write ? strb : 4'h0;
    vif.pprot   <= 3'b000;
    @(posedge vif.clk);
    vif.penable <= 1'b1;
    do begin
      @(posedge vif.clk);
      waited++;
    end while (vif.pready !== 1'b1 && waited < timeout);
    rdata      = vif.prdata;
    error      = vif.pslverr;
    last_waits = waited - 1;
    if (waited >= timeout) begin
      check(0, $sformatf("no pready within %0d clocks at 0x%03x", timeout, addr));
      error = 1'bx;
    end
    vif.psel    <= 1'b0;
    vif.penable <= 1'b0;
  endtask

  task write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    bit [31:0] unused;
    bit        error;
    transfer(1, addr, data, strb, unused, error);
    check(error === 1'b0, $sformatf("write 0x%08x to 0x%03x answered pslverr=%b", data, addr, error));
    if (model != null) model.predict_write(addr, data, strb);
  endtask

  task read(bit [11:0] addr, output bit [31:0] data);
    bit error;
    transfer(0, addr, 32'h0, 4'h0, data, error);
    check(error === 1'b0, $sformatf("read of 0x%03x answered pslverr=%b", addr, error));
  endtask

  task read_check(bit [11:0] addr, bit [31:0] expected, bit [31:0] mask = 32'hFFFF_FFFF,
                  string what = "");
    bit [31:0] data;
    read(addr, data);
    check((data & mask) === (expected & mask),
          $sformatf("%s read 0x%03x: expected 0x%08x, seen 0x%08x (mask 0x%08x)",
                    what, addr, expected, data, mask));
  endtask

  // Read and compare with the register model's prediction
  task read_model(bit [11:0] addr, string what = "");
    bit [31:0] data;
    bit [31:0] mask;
    read(addr, data);
    mask = model.compare_mask(addr);
    check((data & mask) === (model.predict_read(addr) & mask),
          $sformatf("%s %s: expected 0x%08x, seen 0x%08x (mask 0x%08x)", what,
                    model.name_of(addr), model.predict_read(addr), data, mask));
  endtask

  // An access that must answer pslverr, and zero data for a read
  task expect_error(bit write, bit [11:0] addr, bit [31:0] wdata = 32'h0, string what = "");
    bit [31:0] data;
    bit        error;
    transfer(write, addr, wdata, write ? 4'hF : 4'h0, data, error);
    check(error === 1'b1, $sformatf("%s %s of 0x%03x answered pslverr=%b",
                                    what, write ? "write" : "read", addr, error));
    if (!write) check(data === 32'h0, $sformatf("%s erroneous read of 0x%03x returned 0x%08x",
                                                what, addr, data));
  endtask

endclass
