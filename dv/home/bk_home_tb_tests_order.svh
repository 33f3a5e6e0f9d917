  // ordering of write-backs, acknowledges and held response channels

  // helpers take the agent as a variable, so that the small bench elaborates them too
  task automatic wait_compack(input int agent, input int txn, input int limit, output bit seen);
    int waited = 0;
    seen = 0;
    while (!seen && waited < limit) begin
      @(posedge clk);
      waited++;
      seen = agt_srsp_valid[agent] && agt_srsp_ready[agent] && agt_srsp[agent].op == BKH_SRSP_COMPACK &&
          agt_srsp[agent].last && (txn < 0 || int'(agt_srsp[agent].id) == txn);
    end
  endtask

  task automatic wait_granted(input int agent, input int txn, input logic [3:0] mask, input int limit,
                              output logic [3:0] granted);
    int waited = 0;
    granted = '0;
    while ((granted & mask) != mask && waited < limit) begin
      @(posedge clk);
      waited++;
      if (agt_rsp_valid[agent] && agt_rsp_ready[agent] && agt_rsp[agent].op == BKH_RSP_GRANT &&
          agt_rsp[agent].last && int'(agt_rsp[agent].txn) == txn)
        granted |= agt_rsp[agent].granted;
    end
  endtask

  int sectors_granted[AGENTS_MAX];

  always @(posedge clk)
    if (rst_n)
      for (int a = 0; a < AGENTS; a++)
        if (agt_rsp_valid[a] && agt_rsp_ready[a] && agt_rsp[a].op == BKH_RSP_GRANT && agt_rsp[a].last)
          sectors_granted[a] += $countones(agt_rsp[a].granted);

  // handshake times for the write-back time line
  logic [BKH_LINE_W-1:0] write_watched;
  int write_id = -1;
  longint b_seen_at;
  longint flit_seen_at[$];
  int flit_watched = -1;

  always @(posedge clk)
    if (rst_n) begin
      if (axi_aw_valid && axi_aw_ready && axi_aw.addr[BKH_ADDR_W-1:8] == write_watched && write_id < 0)
        write_id = int'(axi_aw.id);
      if (axi_b_valid && axi_b_ready && int'(axi_b.id) == write_id && b_seen_at < 0) b_seen_at = cycle;
      if (flit_watched >= 0 && agt_req_valid[flit_watched] && agt_req_ready[flit_watched] &&
          agt_req[flit_watched].op == BKH_REQ_WRITEBACK)
        flit_seen_at.push_back(cycle);
    end

  function automatic void order_txn(input int agent, input logic [BKH_LINE_W-1:0] line, input logic [3:0] mask,
                                    input bkh_req_op_e op, input int txn);
    order(agent, CMD_REQUEST, line, mask, op);
    commands[agent][$].txn = txn;
  endfunction

  function automatic bit agent_idle(input int agent);
    return open_work[agent] == 0 && commands[agent].size() == 0;
  endfunction

  task automatic wait_idle(input int agent, input int limit, output bit idle);
    int waited = 0;
    repeat (2) @(posedge clk);
    while (!agent_idle(agent) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    idle = agent_idle(agent);
  endtask

  task automatic wait_all_quiet(input int limit, output bit quiet);
    int waited = 0;
    repeat (2) @(posedge clk);
    while (!(agents_quiet() && memory_quiet()) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    quiet = agents_quiet() && memory_quiet();
  endtask

  // a stuck sector stays stuck, so the test ends at once with what the reference model still
  // finds open rather than after the long wait of the normal end
  task automatic finish_stuck();
    void'(bkh_ref_final());
    $error("%s: stopped with requests open, %0d errors", test_name, test_failures);
    $finish;
  endtask

  function automatic string busy_agents();
    string text = "";
    for (int a = 0; a < AGENTS; a++) if (!agent_idle(a)) text = {text, $sformatf(" %0d", a)};
    return text == "" ? " none" : text;
  endfunction

  // A write-back of the new owner around the B that ends the owner's transaction, while a
  // read-shared of a third agent waits on the sector. Whether the write-back's data goes to the
  // owner's transaction or, after wbpend, to the reader's, the reader must get it. The B and the
  // two flits are placed on one time line and swept around each other.
  task automatic test_wb_owner_end();
    int offset_first;
    int offset_last;
    int offset_step;
    int gap_first;
    int gap_last;
    int gap_step;
    int owner = 6;
    int previous = 1;
    int reader = 3;
    int filler = 2;
    int background[5] = '{0, 4, 5, 7, 8};
    int load;
    int round = 0;
    bit done;
    bit stuck = 0;
    logic [BKH_LINE_W-1:0] line;
    longint at;
    string where;

    if (!$value$plusargs("offset_first=%d", offset_first)) offset_first = -10;
    if (!$value$plusargs("offset_last=%d", offset_last)) offset_last = 10;
    if (!$value$plusargs("offset_step=%d", offset_step)) offset_step = 1;
    if (!$value$plusargs("gap_first=%d", gap_first)) gap_first = 0;
    if (!$value$plusargs("gap_last=%d", gap_last)) gap_last = 20;
    if (!$value$plusargs("gap_step=%d", gap_step)) gap_step = 1;
    mem_knobs.read_min = 10;
    mem_knobs.read_max = 30;
    mem_knobs.write_min = 10;
    mem_knobs.write_max = 30;
    if ($value$plusargs("snoop_delay=%d", at)) knobs[owner].snoop_delay = int'(at);
    if (!$value$plusargs("load=%d", load)) load = 1;
    bkh_ref_release(cycle);
    knobs[owner].victim_delay = 0;

    // the other agents keep the pipe busy on lines of their own
    if (load)
      foreach (background[i]) begin
        random_agent(background[i], 65536 + 512 * background[i], 64, 40);
        knobs[background[i]].weight_drop = 2;
      end
    for (int offset = offset_first; offset <= offset_last && !stuck; offset += offset_step) begin
      for (int gap = gap_first; gap <= gap_last && !stuck; gap += gap_step) begin
        line = window_line(8192 + 37 * round);
        where = $sformatf("round %0d, first flit %0d cycles from the B, %0d idle cycles between the flits, line %h",
                          round, offset, gap, line);
        round++;

        // the previous owner holds sector 0 dirty
        order(previous, CMD_REQUEST, line, 4'b0001, BKH_REQ_RD_OWN);
        wait_idle(previous, 5000, done);
        expect_that(done, {where, ": the first read-own never completed"});
        if (!done) begin
          stuck = 1;
          break;
        end

        // the owner takes it; the write of the snoop data waits for its B. A read of another
        // line opened just before and ended meanwhile leaves a free transaction entry below the
        // owner's, so that the reader's new entry need not be the one the owner frees.
        mem_knobs.b_hold = 1;
        mem_knobs.b_hold_line = line;
        write_watched = line;
        write_id = -1;
        b_seen_at = 0;
        order(filler, CMD_REQUEST, window_line(8192 + 37 * round + 1), 4'b0001, BKH_REQ_RD_SHARED);
        wait_request(filler, BKH_REQ_RD_SHARED, at);
        order(owner, CMD_REQUEST, line, 4'b0001, BKH_REQ_RD_OWN);
        wait_compack(owner, -1, 5000, done);
        expect_that(done, {where, ": the owner's read-own was never granted"});
        if (!done) begin
          stuck = 1;
          break;
        end
        at = 0;
        while (write_id < 0 && at < 1000) begin
          @(posedge clk);
          at++;
        end
        expect_that(write_id >= 0, {where, ": the snoop data was never written to memory"});
        repeat (mem_knobs.write_max + 4) @(posedge clk);

        wait_idle(filler, 5000, done);
        expect_that(done, {where, ": the read of the other line never completed"});

        // the reader waits behind the owner's transaction
        order(reader, CMD_REQUEST, line, 4'b0001, BKH_REQ_RD_SHARED);
        wait_request(reader, BKH_REQ_RD_SHARED, at);
        repeat (8) @(posedge clk);

        // the owner evicts the line, its flits held for the time line below
        @(negedge clk);
        knobs[owner].req_hold = 1;
        order(owner, CMD_WRITEBACK, line, 4'b0001);
        repeat (6) @(negedge clk);
        flit_watched = owner;
        flit_seen_at = {};
        b_seen_at = -1;
        fork
          begin
            repeat (10) @(negedge clk);
            mem_knobs.b_hold = 0;
          end
          begin
            repeat (10 + offset) @(negedge clk);
            knobs[owner].req_hold = 0;
            if (gap > 0) begin
              @(negedge clk);
              knobs[owner].req_hold = 1;
              repeat (gap) @(negedge clk);
              knobs[owner].req_hold = 0;
            end
          end
        join
        at = 0;
        while ((flit_seen_at.size() < 2 || b_seen_at < 0) && at < 2000) begin
          @(posedge clk);
          at++;
        end
        flit_watched = -1;
        expect_that(flit_seen_at.size() == 2 && b_seen_at >= 0,
                    $sformatf("%s: %0d flits and %0d B seen in 2000 cycles", where, flit_seen_at.size(),
                              b_seen_at >= 0));
        if (flit_seen_at.size() != 2 || b_seen_at < 0) begin
          stuck = 1;
          break;
        end

        // the other agents' B responses and the home's own ready can move the plan by a cycle or
        // two, so the times seen are reported
        where = $sformatf("%s (seen: flits at %0d and %0d from the B)", where, flit_seen_at[0] - b_seen_at,
                          flit_seen_at[1] - b_seen_at);

        // the read, then a later request, must be served
        wait_idle(reader, 5000, done);
        expect_that(done, $sformatf("%s: agent %0d's read-shared of sector 0 not granted in 5000 cycles, busy agents%s",
                                    where, reader, busy_agents()));
        if (!done) begin
          stuck = 1;
          break;
        end
        order(previous, CMD_REQUEST, line, 4'b0001, BKH_REQ_RD_OWN);
        wait_idle(previous, 5000, done);
        expect_that(done, $sformatf("%s: a later read-own of the sector not completed in 5000 cycles, busy agents%s",
                                    where, busy_agents()));
        if (!done) stuck = 1;
        wait_idle(owner, 5000, done);
        expect_that(done, $sformatf("%s: the owner's write-back not acknowledged in 5000 cycles", where));
        if (!done) stuck = 1;
      end
    end
    foreach (background[i]) knobs[background[i]].enable = 0;
    figure("wb_owner_end_rounds", real'(round));
    if (stuck) finish_stuck();
  endtask

  // The same meeting left to the bench's random delays: the B comes 50 to 90 cycles after its
  // write, and the owner's acknowledge, eviction and snoop answer and the reader's request each
  // wait a random time.
  task automatic test_wb_race();
    int rounds;
    int owner = 6;
    int previous = 1;
    int reader = 3;
    bit done;
    logic [BKH_LINE_W-1:0] line;
    longint at;
    string where;

    if (!$value$plusargs("rounds=%d", rounds)) rounds = 100;
    mem_knobs.read_min = 10;
    mem_knobs.read_max = 30;
    mem_knobs.write_min = 50;
    mem_knobs.write_max = 160;
    bkh_ref_release(cycle);
    for (int round = 0; round < rounds; round++) begin
      int reader_wait = $urandom_range(80);
      line = window_line(12288 + 37 * round);
      knobs[owner].ack_delay = $urandom_range(20);
      knobs[owner].victim_delay = $urandom_range(120);
      knobs[owner].snoop_delay = $urandom_range(20);
      knobs[owner].req_gap = $urandom_range(60);
      where = $sformatf("round %0d, line %h, reader after %0d cycles", round, line, reader_wait);

      order(previous, CMD_REQUEST, line, 4'b0001, BKH_REQ_RD_OWN);
      wait_idle(previous, 5000, done);
      expect_that(done, {where, ": the first read-own never completed"});
      if (!done) finish_stuck();

      order(owner, CMD_REQUEST, line, 4'b0001, BKH_REQ_RD_OWN);
      order(owner, CMD_WRITEBACK, line, 4'b0001);
      wait_request(owner, BKH_REQ_RD_OWN, at);
      repeat (reader_wait) @(posedge clk);
      order(reader, CMD_REQUEST, line, 4'b0001, BKH_REQ_RD_SHARED);
      wait_idle(reader, 5000, done);
      expect_that(done, $sformatf("%s: agent %0d's read-shared of sector 0 not granted in 5000 cycles, busy agents%s",
                                  where, reader, busy_agents()));
      if (!done) finish_stuck();
      wait_all_quiet(20000, done);
      expect_that(done, $sformatf("%s: requests of the sector still open after 20000 cycles, busy agents%s", where,
                                  busy_agents()));
      if (!done) finish_stuck();
    end
    figure("wb_race_rounds", real'(rounds));
    figure("wb_race_owner_snoops", real'(got_snoops[owner]));
  endtask

  // Every agent on a few lines with write-backs, snoops and a pool of four txns, so that
  // write-backs meet snoops and txns are reused as soon as their acknowledges leave. Every
  // request must complete with no error.
  task automatic test_race_random(input int cycles);
    bit done;
    for (int a = 0; a < AGENTS; a++) begin
      random_agent(a, 49152, 24, 100);
      knobs[a].weight_rd_shared = 3;
      knobs[a].weight_rd_own = 3;
      knobs[a].weight_upgrade = 1;
      knobs[a].weight_writeback = 4;
      knobs[a].weight_drop = 1;
      knobs[a].txn_limit = 4;
      knobs[a].ack_split = 1;
      knobs[a].ack_delay = 30;
      knobs[a].snoop_delay = 20;
      knobs[a].victim_delay = 30;
    end
    mem_knobs.write_min = 20;
    mem_knobs.write_max = 150;
    bkh_ref_release(cycle);
    repeat (cycles) @(posedge clk);
    for (int a = 0; a < AGENTS; a++) knobs[a].enable = 0;
    wait_all_quiet(20000, done);
    expect_that(done, $sformatf("requests still open 20000 cycles after the traffic stopped, busy agents%s",
                                busy_agents()));
    if (!done) finish_stuck();
    expect_that(bkh_ref_stat("writebacks") > 100, $sformatf("only %0d write-backs", bkh_ref_stat("writebacks")));
    figure({test_name, "_requests"}, real'(bkh_ref_stat("requests")));
    figure({test_name, "_snoops"}, real'(bkh_ref_stat("snoops")));
    figure({test_name, "_writebacks"}, real'(bkh_ref_stat("writebacks")));
  endtask

  // An acknowledge that waits in the home behind acknowledges of other txns of its agent, while
  // the agent reuses the txn for another line. The new request must be held until the
  // acknowledge has ended the old sector, which the next requester of the line then gets.
  // The other agents keep the acknowledge path loaded by releasing many acknowledges at once.
  task automatic test_ack_reuse();
    int distance_step;
    int reuser = 8;
    int waiter = 5;
    int txn = 45;
    int loads[$] = {7, 3, 0};
    int load;
    int round = 0;
    bit done;
    bit stuck = 0;
    logic [3:0] granted;
    logic [31:0] status;
    logic [31:0] count;
    longint at;
    int loaders[$];
    int loader_target[AGENTS_MAX];

    if (!$value$plusargs("distance_step=%d", distance_step)) distance_step = 1;
    if ($value$plusargs("load=%d", load)) loads = {load};
    bkh_ref_release(cycle);
    for (int a = 0; a < AGENTS; a++) begin
      knobs[a].ack_split = 1;
      knobs[a].ack_delay = 0;
    end
    foreach (loads[l]) begin
      loaders = {};
      for (int a = 0; a < AGENTS && loaders.size() < loads[l]; a++)
        if (a != reuser && a != waiter) loaders.push_back(a);
      for (int distance = 1; distance <= 21 && !stuck; distance += distance_step) begin
        logic [BKH_LINE_W-1:0] line = window_line(16384 + 64 * round);
        logic [BKH_LINE_W-1:0] other = window_line(16384 + 64 * round + 1);
        string where = $sformatf("round %0d, %0d loading agents, request %0d cycles after the acknowledge, line %h",
                                 round, loaders.size(), distance, line);
        round++;

        // the loaders gather acknowledges to release together
        foreach (loaders[i]) begin
          knobs[loaders[i]].ack_hold = 1;
          loader_target[loaders[i]] = sectors_granted[loaders[i]] + 64;
          for (int n = 0; n < 16; n++)
            order(loaders[i], CMD_REQUEST, window_line(32768 + 1024 * loaders[i] + 16 * round + n), 4'b1111,
                  BKH_REQ_RD_SHARED);
        end

        // two grants of other txns on the reuser, held unacknowledged
        knobs[reuser].ack_hold = 1;
        knobs[reuser].ack_pass_count = 0;
        order_txn(reuser, window_line(16384 + 64 * round + 2), 4'b0001, BKH_REQ_RD_SHARED, txn + 1);
        order_txn(reuser, window_line(16384 + 64 * round + 3), 4'b0001, BKH_REQ_RD_SHARED, txn + 2);
        wait_sectors(reuser, sectors_granted[reuser] + 2, 5000, done);
        expect_that(done, {where, ": the two other reads were never granted"});

        // the txn takes the four sectors and the waiter queues behind them
        order_txn(reuser, line, 4'b1111, BKH_REQ_RD_OWN, txn);
        wait_granted(reuser, txn, 4'b1111, 5000, granted);
        expect_that(granted == 4'b1111, $sformatf("%s: txn %0d granted %b of 1111", where, txn, granted));
        order(waiter, CMD_REQUEST, line, 4'b1111, BKH_REQ_RD_OWN);
        wait_request(waiter, BKH_REQ_RD_OWN, at);
        foreach (loaders[i]) begin
          wait_sectors(loaders[i], loader_target[loaders[i]], 5000, done);
          expect_that(done, $sformatf("%s: loading agent %0d never got its grants", where, loaders[i]));
        end

        // three sectors acknowledged and ended, the last held back
        @(negedge clk);
        knobs[reuser].ack_pass_txn = txn;
        knobs[reuser].ack_pass_count = 3;
        repeat (60) @(posedge clk);

        // the reuse waits in the agent, then every held acknowledge goes at once
        @(negedge clk);
        if (distance > 1) knobs[reuser].req_hold = 1;
        order_txn(reuser, other, 4'b1111, BKH_REQ_RD_OWN, txn);
        @(negedge clk);
        foreach (loaders[i]) knobs[loaders[i]].ack_hold = 0;
        knobs[reuser].ack_hold = 0;
        wait_compack(reuser, txn, 2000, done);
        expect_that(done, {where, ": the last acknowledge of the txn was never sent"});
        if (distance > 1) begin
          repeat (distance - 1) @(negedge clk);
          knobs[reuser].req_hold = 0;
        end

        wait_idle(waiter, 5000, done);
        read_errors(status, count);
        expect_that(count == 0, $sformatf("%s: ERR_COUNT %0d, ERR_STATUS %h (bit 4 is ACK_MATCH)", where, count,
                                          status));
        expect_that(done, $sformatf("%s: agent %0d's read-own of the line not completed in 5000 cycles, busy agents%s",
                                    where, waiter, busy_agents()));
        if (done) begin
          wait_all_quiet(20000, done);
          expect_that(done, $sformatf("%s: requests still open after 20000 cycles, busy agents%s", where,
                                      busy_agents()));
        end
        if (!done || count != 0) stuck = 1;
      end
    end
    figure("ack_reuse_rounds", real'(round));
    if (stuck) finish_stuck();
  endtask

  task automatic wait_sectors(input int agent, input int target, input int limit, output bit reached);
    int waited = 0;
    while (sectors_granted[agent] < target && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    reached = sectors_granted[agent] >= target;
  endtask

  // One agent holds agt_rsp_ready low with grants owed to it, and another agent's read of an
  // unrelated line must be served as on an idle home. Then the same with write-back
  // acknowledges owed as well and random traffic of every other agent.
  task automatic test_rsp_hold();
    int holder = 0;
    int reader = 2;
    int memory_latency = 40;
    logic [BKH_LINE_W-1:0] line = window_line(20480);
    logic [BKH_AXI_ID_W-1:0] id;
    longint at;
    longint ar_at;
    longint r_at;
    longint waited;
    bit found;
    bit done;

    mem_knobs.read_min = memory_latency;
    mem_knobs.read_max = memory_latency;
    knobs[holder].rsp_stall = 100;
    order(holder, CMD_REQUEST, window_line(20000), 4'b1111, BKH_REQ_RD_SHARED);
    repeat (300) @(posedge clk);

    // the reader's request to AR, R beat to grant
    order(reader, CMD_REQUEST, line, 4'b0001, BKH_REQ_RD_SHARED);
    wait_request(reader, BKH_REQ_RD_SHARED, at);
    found = 0;
    waited = 0;
    while (!found && waited < 2000) begin
      @(posedge clk);
      waited++;
      found = axi_ar_valid && axi_ar.addr[BKH_ADDR_W-1:8] == line;
    end
    ar_at = cycle;
    id = axi_ar.id;
    expect_that(found, $sformatf("no AR for agent %0d's read in 2000 cycles while agent %0d holds agt_rsp_ready low",
                                 reader, holder));
    expect_that(!found || ar_at - at <= 8, $sformatf("request to AR took %0d cycles, budget 8", ar_at - at));
    found = 0;
    while (!found && waited < 2000) begin
      @(posedge clk);
      waited++;
      found = axi_r_valid && axi_r_ready && axi_r.id == id;
    end
    r_at = cycle;
    found = 0;
    while (!found && waited < 2000) begin
      @(posedge clk);
      waited++;
      found = agt_rsp_valid[reader];
    end
    expect_that(found, $sformatf("no grant to agent %0d in %0d cycles of its request while agent %0d holds agt_rsp_ready low",
                                 reader, waited, holder));
    expect_that(!found || cycle - r_at <= 4, $sformatf("R beat to grant took %0d cycles, budget 4", cycle - r_at));
    expect_that(!found || cycle - at <= 8 + memory_latency + 2 + 4,
                $sformatf("request to grant took %0d cycles, budget %0d with a memory latency of %0d", cycle - at,
                          8 + memory_latency + 2 + 4, memory_latency));
    if (found) figure("rsp_hold_grant_latency", real'(cycle - at));
    mem_knobs = plain_memory();
    wait_idle(reader, 5000, done);
    expect_that(done, $sformatf("agent %0d not done in 5000 cycles while agent %0d holds agt_rsp_ready low", reader,
                                holder));
    if (!done) finish_stuck();
    knobs[holder].rsp_stall = 0;
    wait_idle(holder, 5000, done);
    expect_that(done, $sformatf("agent %0d not done in 5000 cycles after it raised agt_rsp_ready", holder));

    // grants and write-back acknowledges owed to the holder, the others busy elsewhere
    for (int n = 0; n < 8; n++) order(holder, CMD_REQUEST, window_line(20032 + n), 4'b1111, BKH_REQ_RD_OWN);
    wait_idle(holder, 5000, done);
    expect_that(done, $sformatf("agent %0d's read-own requests never completed", holder));
    @(negedge clk);
    knobs[holder].rsp_stall = 100;
    for (int n = 0; n < 8; n++) order(holder, CMD_WRITEBACK, window_line(20032 + n), 4'b1111);
    for (int n = 0; n < 24; n++) order(holder, CMD_REQUEST, window_line(20048 + n), n % 3 == 0 ? 4'b1111 : 4'b0101,
                                       n % 2 == 0 ? BKH_REQ_RD_SHARED : BKH_REQ_RD_OWN);
    hold_with_traffic(holder, "agt_rsp_ready");
  endtask

  // the other agents run random traffic on lines of their own and must finish while the holder
  // keeps its channel closed; then the holder opens it and must finish too
  task automatic hold_with_traffic(input int holder, input string channel);
    bit done;
    for (int a = 0; a < AGENTS; a++)
      if (a != holder) begin
        random_agent(a, 24576 + 256 * a, 128, 30);
        knobs[a].weight_drop = 2;
      end
    repeat (6000) @(posedge clk);
    for (int a = 0; a < AGENTS; a++) if (a != holder) knobs[a].enable = 0;
    for (int a = 0; a < AGENTS; a++)
      if (a != holder) begin
        wait_idle(a, 5000, done);
        expect_that(done, $sformatf("agent %0d not done 5000 cycles after its traffic stopped while agent %0d holds %s low, busy agents%s",
                                    a, holder, channel, busy_agents()));
        if (!done) finish_stuck();
      end
    expect_that(agt_rsp_valid[holder] || agt_snp_valid[holder],
                $sformatf("nothing waits for agent %0d's %s, so the hold tested nothing", holder, channel));
    @(negedge clk);
    knobs[holder].rsp_stall = 0;
    knobs[holder].snp_stall = 0;
    wait_idle(holder, 20000, done);
    expect_that(done, $sformatf("agent %0d not done 20000 cycles after it raised %s", holder, channel));
    if (!done) finish_stuck();
    figure({test_name, "_requests"}, real'(bkh_ref_stat("requests")));
  endtask

  // One agent holds agt_snp_ready low while back-invalidations of its own lines wait for it. No
  // other agent requests those lines, so every other agent must be served.
  task automatic test_snp_hold();
    int holder = 0;
    int sets = CFG.sf_sets;
    int ways = CFG.sf_ways;
    bit done;
    bit found;
    int waited;

    for (int n = 0; n < 4; n++) order(holder, CMD_REQUEST, window_line(40960 + n), 4'b1111, BKH_REQ_RD_OWN);
    wait_idle(holder, 5000, done);
    expect_that(done, "the holder's read-own requests never completed");
    @(negedge clk);
    knobs[holder].snp_stall = 100;

    // lines of the holder's sets push its lines out of the filter
    for (int n = 0; n < 4; n++)
      for (int w = 1; w <= 2 * ways; w++)
        order(1 + (n * 2 * ways + w) % (AGENTS - 1), CMD_REQUEST, window_line(40960 + n + longint'(w) * sets),
              4'b0001, BKH_REQ_RD_SHARED);
    found = 0;
    waited = 0;
    while (!found && waited < 5000) begin
      @(posedge clk);
      waited++;
      found = agt_snp_valid[holder];
    end
    expect_that(found, $sformatf("no back-invalidation of agent %0d's lines in 5000 cycles", holder));
    hold_with_traffic(holder, "agt_snp_ready");
  endtask
