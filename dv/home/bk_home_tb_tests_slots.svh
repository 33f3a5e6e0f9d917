  // data-buffer room of agents whose response channel is held

  // One agent holds agt_rsp_ready low with more four-sector read-shareds open than the data
  // buffer has slots, all of lines nobody holds. Another agent's read-own, its write-back and a
  // third agent's read must then complete, and so must random traffic of every other agent,
  // while the holder stays held.
  task automatic test_slots_held();
    int holder = 0;
    int owner = 1;
    int reader = 2;
    int reads = 64;
    logic [BKH_LINE_W-1:0] own_line = window_line(53248);
    logic [BKH_LINE_W-1:0] read_line = window_line(53249);
    bit done;

    knobs[holder].rsp_stall = 100;
    for (int n = 0; n < reads; n++)
      order(holder, CMD_REQUEST, window_line(49152 + n), 4'b1111, BKH_REQ_RD_SHARED);
    repeat (3000) @(posedge clk);
    expect_that(sectors_granted[holder] == 0,
                $sformatf("agent %0d took %0d granted sectors with agt_rsp_ready held low", holder,
                          sectors_granted[holder]));

    // a memory read, a write-back and another memory read of agents that are not held
    order(owner, CMD_REQUEST, own_line, 4'b1111, BKH_REQ_RD_OWN);
    wait_idle(owner, 5000, done);
    expect_that(done, $sformatf("agent %0d's read-own not done in 5000 cycles while agent %0d holds agt_rsp_ready low, busy agents%s",
                                owner, holder, busy_agents()));
    if (!done) finish_stuck();
    order(owner, CMD_WRITEBACK, own_line, 4'b1111);
    order(reader, CMD_REQUEST, read_line, 4'b1111, BKH_REQ_RD_SHARED);
    wait_idle(owner, 5000, done);
    expect_that(done, $sformatf("agent %0d's write-back not done in 5000 cycles while agent %0d holds agt_rsp_ready low, busy agents%s",
                                owner, holder, busy_agents()));
    if (!done) finish_stuck();
    wait_idle(reader, 5000, done);
    expect_that(done, $sformatf("agent %0d's read-shared not done in 5000 cycles while agent %0d holds agt_rsp_ready low, busy agents%s",
                                reader, holder, busy_agents()));
    if (!done) finish_stuck();

    hold_with_traffic(holder, "agt_rsp_ready");
    expect_that(sectors_granted[holder] >= 4 * reads,
                $sformatf("agent %0d got %0d granted sectors of %0d", holder, sectors_granted[holder], 4 * reads));
  endtask
