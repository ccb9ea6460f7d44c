// ============================================================================
// pcpm_test_commit.svh : commit groups and shadow write collisions
// ============================================================================
// A commit that changes INDEX restarts acquisition, which shows as a return
// to SEARCH once the controller has moved past it. With the source stopped
// no symbol boundary comes, so the commit cycle L is set by the timeout
// alone (L = A + COMMIT_TIMEOUT).

task automatic wait_past_search(output bit [2:0] state);
  bit [31:0]   status;
  int unsigned waited = 0;
  source.enabled = 1;
  do begin
    repeat (500) @(posedge clk);
    waited += 500;
    host.read(PCPM_A_STATUS, status);
  end while ((status[2:0] == PCPM_ACQ_IDLE || status[2:0] == PCPM_ACQ_SEARCH) && waited < 100_000);
  state = status[2:0];
  check(state > PCPM_ACQ_SEARCH, $sformatf("acquisition left SEARCH (state %0d after %0d clocks)", state, waited));
  source.enabled = 0;
  repeat (50) @(posedge clk);
endtask

// Commit with the timeout, optionally writing INDEX in cycle A + at
task automatic commit_with_write(int unsigned timeout, int at, bit [1:0] index);
  host.write(PCPM_A_COMMIT_TIMEOUT, timeout);
  host.write(PCPM_A_COMMIT, 32'h1);
  mark_access();
  if (at >= 2) begin
    repeat (at - 2) @(posedge clk);
    host.write(PCPM_A_INDEX, {30'h0, index});
    check(cycle_offset() == at, $sformatf("INDEX write placed in A+%0d", cycle_offset()));
  end
  repeat (timeout + 4) @(posedge clk);
  host.read_check(PCPM_A_COMMIT, 32'h0, 32'h1, "commit done after its timeout");
endtask

task automatic expect_state(bit restarted, string what);
  bit [31:0] status;
  host.read(PCPM_A_STATUS, status);
  if (restarted)
    check(status[2:0] <= PCPM_ACQ_SEARCH, $sformatf("%s: acquisition restarted (state %0d)", what, status[2:0]));
  else
    check(status[2:0] > PCPM_ACQ_SEARCH, $sformatf("%s: acquisition kept its state (state %0d)", what, status[2:0]));
endtask

task automatic test_commit();
  pcpm_link_t link = default_link();
  bit [2:0]   state;

  setup_link(link);
  apply_reset();
  @(posedge clk);
  program_link(link);
  host.write(PCPM_A_CTRL, 32'h1);

  // Commit with nothing changed
  wait_past_search(state);
  commit_with_write(10, 0, 0);
  expect_state(0, "unchanged commit");

  // INDEX 3 acts as 0, so nothing changes
  host.write(PCPM_A_INDEX, 32'h3);
  commit_with_write(10, 0, 0);
  expect_state(0, "INDEX 3 over INDEX 0");

  // Write in cycle L is left for the next commit
  commit_with_write(10, 10, PCPM_IDX_5_6);
  expect_state(0, "INDEX written in cycle L");
  host.read_check(PCPM_A_INDEX, 32'h1, 32'hFFFF_FFFF, "shadow keeps the late INDEX");
  commit_with_write(10, 0, 0);
  expect_state(1, "next commit loads the late INDEX");

  // Write before cycle L is loaded by the pending commit
  wait_past_search(state);
  commit_with_write(10, 6, PCPM_IDX_4_5);
  expect_state(1, "INDEX written while pending");

  // RATE with CIC 0 acts as CIC 1
  wait_past_search(state);
  host.write(PCPM_A_RATE, 32'h0000_0000);
  commit_with_write(10, 0, 0);
  expect_state(0, "RATE CIC 0 over CIC 1");
  host.write(PCPM_A_RATE, PCPM_R_RATE);

  // ACQ_RESTART pulse, and no restart when SOFT_RST comes with it
  wait_past_search(state);
  host.write(PCPM_A_CTRL, 32'h5);
  repeat (4) @(posedge clk);
  expect_state(1, "ACQ_RESTART");
  host.read_check(PCPM_A_CTRL, 32'h1, 32'hFFFF_FFFF, "ACQ_RESTART not stored");
  wait_past_search(state);
  host.write(PCPM_A_CTRL, 32'h7);
  repeat (4) @(posedge clk);
  host.read_check(PCPM_A_STATUS, {29'h0, PCPM_ACQ_IDLE}, 32'h7, "IDLE in soft reset with ACQ_RESTART");

  host.write(PCPM_A_CTRL, 32'h0);
endtask
