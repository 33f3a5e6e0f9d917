  // stray R and B beats that repeat, in the next cycle, the id of a burst just completed
  task automatic test_axi_id_repeat(input int cycles, input int strays);
    logic [31:0] count_before;
    logic [31:0] status;
    logic [31:0] count;
    logic [BKH_ADDR_W-1:0] address;
    int waited;
    clear_errors(count_before);
    expect_that(count_before == 0, $sformatf("ERR_COUNT %0d before the traffic", count_before));
    mem_knobs.read_min = 10;
    mem_knobs.read_max = 40;
    mem_knobs.write_min = 10;
    mem_knobs.write_max = 40;
    for (int a = 0; a < AGENTS; a++) begin
      random_agent(a, 0, 256, 30);
      knobs[a].weight_drop = 2;
      knobs[a].weight_rd_own = 3;
      knobs[a].weight_writeback = 4;
    end
    mem_knobs.r_repeat = 4;
    mem_knobs.b_repeat = 10;
    bkh_ref_release(cycle);
    for (int i = 0; i < cycles; i++) begin
      @(posedge clk);
      if (memory.r_strays >= strays) mem_knobs.r_repeat = 0;
      if (memory.b_strays >= strays) mem_knobs.b_repeat = 0;
    end
    mem_knobs.r_repeat = 0;
    mem_knobs.b_repeat = 0;
    for (int a = 0; a < AGENTS; a++) knobs[a].enable = 0;
    wait_quiet();
    for (waited = 0; waited < 200 && (memory.r_stray || memory.b_stray); waited++) @(posedge clk);
    expect_that(!memory.r_stray && !memory.b_stray, "a stray R or B beat never taken");
    figure("axi_id_repeat_r_strays", real'(memory.r_strays));
    figure("axi_id_repeat_b_strays", real'(memory.b_strays));
    expect_that(memory.r_strays >= 5 && memory.b_strays >= 5,
                $sformatf("only %0d stray R and %0d stray B beats in the traffic", memory.r_strays, memory.b_strays));

    // every stray is error 9 once, and the first one is captured with address 0
    repeat (20) @(posedge clk);
    read_first_error(status, count, address);
    expect_that(status[12:0] == 13'(1 << BKH_ERR_AXI_ID),
                $sformatf("ERR_STATUS %h after stray R and B beats, expected code 9 alone", status));
    expect_that(count == 32'(memory.r_strays + memory.b_strays),
                $sformatf("ERR_COUNT %0d for %0d stray R and %0d stray B beats", count, memory.r_strays,
                          memory.b_strays));
    expect_that(int'(status[19:16]) == BKH_ERR_AXI_ID && address == '0,
                $sformatf("first error code %0d address %h, expected 9 and 0", status[19:16], address));
    expected_errors = int'(count);
  endtask

  // snoops answered from a port whose own flits the test drives
  bk_home_snp_t err_snoops[AGENTS][$];

  function automatic int err_snoops_of(input int agent, input logic [BKH_LINE_W-1:0] line);
    int found = 0;
    foreach (err_snoops[agent][i]) if (err_snoops[agent][i].line == line) found++;
    return found;
  endfunction

  function automatic void err_answer_snoops();
    for (int a = 0; a < AGENTS; a++)
      while (manual_snp[a].size() != 0) begin
        bk_home_snp_t snoop = manual_snp[a].pop_front();
        err_snoops[a].push_back(snoop);
        manual_srsp[a].push_back(manual_answer(a, snoop, 4'b0000));
      end
  endfunction

  // grants of one request, acknowledged as they come unless told otherwise; excl is checked when
  // want_excl is 0 or 1
  task automatic err_serve(input int agent, input int txn, input logic [BKH_LINE_W-1:0] line,
                           input logic [3:0] mask, input int want_excl, input bit acknowledge,
                           input string name, output bit ok);
    logic [3:0] got = '0;
    bk_home_rsp_flit_t head;
    int flits;
    bit data_ok;
    for (int waited = 0; waited < 3000 && got != mask; waited++) begin
      @(negedge clk);
      err_answer_snoops();
      while (take_message(agent, line, head, flits, data_ok)) begin
        if (head.op != BKH_RSP_GRANT || int'(head.txn) != txn) begin
          expect_that(0, $sformatf("%s: agent %0d got op %0d txn %0d while it waits for grants of txn %0d", name,
                                   agent, head.op, head.txn, txn));
          continue;
        end
        expect_that(head.status == BKH_OK && head.granted != 0 && (head.granted & ~(mask & ~got)) == 0 &&
                    head.datamask == head.granted && flits == 2 * $countones(head.granted) &&
                    (want_excl < 0 || head.excl == (want_excl != 0 ? head.granted : 4'b0000)),
                    $sformatf("%s: agent %0d grant of txn %0d status %0d granted %b excl %b datamask %b in %0d flits, %b asked and %b granted before",
                              name, agent, txn, head.status, head.granted, head.excl, head.datamask, flits, mask, got));
        expect_that(data_ok, $sformatf("%s: agent %0d grant of %b carries other data than memory holds", name, agent,
                                       head.granted));
        got |= head.granted;
        if (acknowledge) manual_srsp[agent].push_back(manual_ack(agent, txn, head.granted));
      end
    end
    ok = got == mask;
    expect_that(ok, $sformatf("%s: agent %0d granted %b of %b", name, agent, got, mask));
  endtask

  // agent 0's answer, with two flits of a version no memory write made for each sector of datamask
  function automatic void err_push_answer(input logic [BKH_LINE_W-1:0] line, input bk_home_srsp_flit_t head);
    bk_home_srsp_flit_t flit = head;
    int last_sector = 0;
    if (head.datamask == 0) begin
      manual_srsp[0].push_back(head);
      return;
    end
    for (int s = 0; s < 4; s++) if (head.datamask[s]) last_sector = s;
    for (int s = 0; s < 4; s++) begin
      bit [511:0] data;
      if (!head.datamask[s]) continue;
      bkh_ref_pattern(int'(line[BKH_WLINE_W-1:0]), s, 3, data);
      for (int h = 0; h < 2; h++) begin
        flit.sector = 2'(s);
        flit.half = 1'(h);
        flit.last = s == last_sector && h == 1;
        flit.data = data[256*h+:256];
        manual_srsp[0].push_back(flit);
      end
    end
  endfunction

  task automatic err_wait_snoop(input int agent, input string name, output bk_home_snp_t snoop, output bit ok);
    int waited;
    for (waited = 0; waited < 1000 && manual_snp[agent].size() == 0; waited++) @(negedge clk);
    ok = manual_snp[agent].size() != 0;
    expect_that(ok, $sformatf("%s: agent %0d never snooped", name, agent));
    if (ok) snoop = manual_snp[agent].pop_front();
  endtask

  // one error of code, port and address since count_before, and no other code
  task automatic err_expect_one(input int code, input int agent, input logic [BKH_ADDR_W-1:0] where,
                                input logic [31:0] count_before, input string name);
    logic [31:0] status;
    logic [31:0] count;
    logic [BKH_ADDR_W-1:0] address;
    repeat (40) @(posedge clk);
    read_first_error(status, count, address);
    expect_that(status[12:0] == 13'(1 << code) && count == count_before + 1,
                $sformatf("ERR_STATUS %h and ERR_COUNT +%0d, expected code %0d alone and +1, after %s", status,
                          count - count_before, code, name));
    expect_that(first_error_is(status, address, code, agent, where),
                $sformatf("first error code %0d agent %0d address %h, expected %0d, %0d and %h, after %s",
                          status[19:16], status[23:20], address, code, agent, where, name));
  endtask

  // write bursts of a line, watched while a case runs
  int err_line_writes;
  logic [BKH_LINE_W-1:0] err_watched_line;

  always @(posedge clk)
    if (rst_n && axi_aw_valid && axi_aw_ready && axi_aw.addr[BKH_ADDR_W-1:8] == err_watched_line)
      err_line_writes++;

  // snoop responses with error set (code 11), each answering a snoop of agent 0 on an otherwise
  // correct bench; kind 0 kept_s, 1 data, 2 wbpend, 3, 7 and 8 a back-invalidation, 4 and 6 another
  // mask than the snoop's (error 3) and 5 kept_s after a snoop-invalidate (error 6), all taken as I
  // without data
  task automatic err_snoop_case(input int kind, input int round, input int delay);
    string kind_names[9] = '{"kept_s 1111 to a snoop-shared", "data of every sector to a snoop-invalidate",
                             "wbpend 1111 to a snoop-invalidate", "error to a back-invalidation",
                             "mask 0011 and wbpend 0011 to a snoop-invalidate of 1111",
                             "kept_s 0001 and wbpend 0010 to a snoop-invalidate",
                             "mask 0110 and data 0110 to a snoop-invalidate of 1111",
                             "wbpend to a back-invalidation", "data to a back-invalidation"};
    string name = $sformatf("%s after %0d cycles", kind_names[kind], delay);
    logic [BKH_LINE_W-1:0] line = window_line(20480 + 128 * round + 16 * kind + 5);
    logic [BKH_LINE_W-1:0] victim;
    logic [31:0] count_before;
    logic [31:0] count;
    logic [31:0] status;
    bk_home_snp_t snoop;
    bk_home_srsp_flit_t flit;
    int txn = 40 * round + 4 * kind;
    bit ok;

    for (int a = 0; a < AGENTS; a++) err_snoops[a].delete();
    if (kind == 3 || kind >= 7) begin
      // eight lines of one filter set with agent 0 on sector 0, then a ninth line evicts one of them
      for (int way = 0; way < CFG.sf_ways; way++) begin
        logic [BKH_LINE_W-1:0] member = window_line(CFG.sf_sets * (way + 1) + 3 * round + 16 * kind + 2001);
        @(negedge clk) manual_req[0].push_back(manual_request(0, BKH_REQ_RD_SHARED, 100 + way, member, 4'b0001));
        err_serve(0, 100 + way, member, 4'b0001, 1, 1, name, ok);
        if (!ok) return;
      end
      line = window_line(CFG.sf_sets * (CFG.sf_ways + 1) + 3 * round + 16 * kind + 2001);
      repeat (20) @(posedge clk);
      clear_errors(count_before);
      @(negedge clk) manual_req[3].push_back(manual_request(3, BKH_REQ_RD_SHARED, txn, line, 4'b0001));
      err_wait_snoop(0, name, snoop, ok);
      if (!ok) return;
      victim = snoop.line;
      expect_that(snoop.op == BKH_SNP_INV && snoop.mask == 4'b0001 && victim[11:0] == line[11:0] && victim != line,
                  $sformatf("%s: snoop op %0d line %h mask %b, expected a snoop-invalidate of sector 0 of a line of set %h",
                            name, snoop.op, victim, snoop.mask, line[11:0]));
      err_watched_line = victim;
      err_line_writes = 0;
      repeat (delay) @(negedge clk);
      flit = manual_answer(0, snoop, 4'b0000);
      flit.error = 1'b1;
      if (kind == 7) flit.wbpend = snoop.mask;
      if (kind == 8) flit.datamask = snoop.mask;
      err_push_answer(victim, flit);
      err_serve(3, txn, line, 4'b0001, -1, 1, name, ok);
      if (!ok) return;
      err_expect_one(BKH_ERR_SNP_DEVICE, 0, {victim, 8'h00}, count_before, name);

      // the eviction has ended, so the victim is a miss that snoops agent 0 no more
      @(negedge clk) manual_req[5].push_back(manual_request(5, BKH_REQ_RD_OWN, txn + 1, victim, 4'b0001));
      err_serve(5, txn + 1, victim, 4'b0001, 1, 1, name, ok);
      if (!ok) return;
      expect_that(err_snoops_of(0, victim) == 0, $sformatf("%s: agent 0 snooped %0d times for line %h after its answer",
                                                          name, err_snoops_of(0, victim), victim));
      expect_that(err_line_writes == 0, $sformatf("%s: %0d memory writes of line %h", name, err_line_writes, victim));
      repeat (40) @(posedge clk);
      read_errors(status, count);
      expect_that(count == count_before + 1, $sformatf("%s: %0d errors recorded, expected 1", name,
                                                       count - count_before));
      return;
    end

    // agent 0 holds every sector of the line alone, in E
    @(negedge clk) manual_req[0].push_back(manual_request(0, kind == 1 || kind == 6 ? BKH_REQ_RD_OWN : BKH_REQ_RD_SHARED, txn,
                                                          line, 4'hf));
    err_serve(0, txn, line, 4'hf, 1, 1, name, ok);
    if (!ok) return;
    repeat (20) @(posedge clk);
    clear_errors(count_before);
    err_watched_line = line;
    err_line_writes = 0;

    // agent 1's request snoops agent 0, which answers with error set
    @(negedge clk) manual_req[1].push_back(manual_request(1, kind == 0 ? BKH_REQ_RD_SHARED : BKH_REQ_RD_OWN, txn + 1,
                                                          line, 4'hf));
    err_wait_snoop(0, name, snoop, ok);
    if (!ok) return;
    expect_that(snoop.op == (kind == 0 ? BKH_SNP_SHARED : BKH_SNP_INV) && snoop.line == line && snoop.mask == 4'hf,
                $sformatf("%s: snoop op %0d line %h mask %b, expected op %0d of 1111", name, snoop.op, snoop.line,
                          snoop.mask, kind == 0 ? BKH_SNP_SHARED : BKH_SNP_INV));
    repeat (delay) @(negedge clk);
    flit = manual_answer(0, snoop, kind == 0 ? snoop.mask : 4'b0000);
    flit.error = 1'b1;
    case (kind)
      1: flit.datamask = snoop.mask;
      2: flit.wbpend = snoop.mask;
      4: begin
        flit.mask = 4'b0011;
        flit.wbpend = 4'b0011;
      end
      5: begin
        flit.kept_s = 4'b0001;
        flit.wbpend = 4'b0010;
      end
      6: begin
        flit.mask = 4'b0110;
        flit.datamask = 4'b0110;
      end
      default: ;
    endcase
    err_push_answer(line, flit);

    // granted from memory, without a write-back, and nothing of the answer is written
    err_serve(1, txn + 1, line, 4'hf, kind == 0 ? -1 : 1, 1, name, ok);
    if (!ok) return;
    if (kind == 4 || kind == 6) err_expect_one(BKH_ERR_SNP_MATCH, 0, '0, count_before, name);
    else if (kind == 5) err_expect_one(BKH_ERR_FLIT, 0, '0, count_before, name);
    else err_expect_one(BKH_ERR_SNP_DEVICE, 0, {line, 8'h00}, count_before, name);
    expect_that(err_line_writes == 0, $sformatf("%s: %0d memory writes of line %h", name, err_line_writes, line));

    // agent 0 is listed no more, so agent 2's read-own snoops agent 1 alone
    @(negedge clk) manual_req[2].push_back(manual_request(2, BKH_REQ_RD_OWN, txn + 2, line, 4'hf));
    err_serve(2, txn + 2, line, 4'hf, 1, 1, name, ok);
    if (!ok) return;
    expect_that(err_snoops_of(0, line) == 0, $sformatf("%s: agent 2's read-own snooped agent 0 %0d times", name,
                                                      err_snoops_of(0, line)));
    expect_that(err_snoops_of(1, line) == 1, $sformatf("%s: agent 2's read-own snooped agent 1 %0d times", name,
                                                      err_snoops_of(1, line)));
    repeat (40) @(posedge clk);
    read_errors(status, count);
    expect_that(count == count_before + 1, $sformatf("%s: %0d errors recorded, expected 1", name, count - count_before));
  endtask

  task automatic test_snp_err();
    int delays[2] = '{0, 12};
    take_over();
    for (int round = 0; round < 2; round++)
      for (int kind = 0; kind < 9; kind++) err_snoop_case(kind, round, delays[round]);
    err_finish();
  endtask

  // acknowledges with sectors not granted under their txn (code 4), and their recorded address
  task automatic err_ack_case(input int agent, input int txn, input logic [BKH_LINE_W-1:0] line,
                              input logic [3:0] mask, input logic [3:0] ack_mask);
    string name = $sformatf("agent %0d acknowledge of txn %0d mask %b after a grant of %b", agent, txn, ack_mask, mask);
    logic [31:0] count_before;
    logic [31:0] status;
    logic [31:0] count;
    logic [3:0] rest = mask & ~ack_mask;
    int other = (agent + 1) % AGENTS;
    bit ok;

    @(negedge clk) manual_req[agent].push_back(manual_request(agent, BKH_REQ_RD_SHARED, txn, line, mask));
    err_serve(agent, txn, line, mask, -1, 0, name, ok);
    if (!ok) return;
    repeat (20) @(posedge clk);
    clear_errors(count_before);
    @(negedge clk) manual_srsp[agent].push_back(manual_ack(agent, txn, ack_mask));
    err_expect_one(BKH_ERR_ACK_MATCH, agent, {line, 8'h00}, count_before, name);

    // the matching sectors were acknowledged, so the rest ends the txn and another agent is served
    if (rest != 0) @(negedge clk) manual_srsp[agent].push_back(manual_ack(agent, txn, rest));
    repeat (20) @(posedge clk);
    @(negedge clk) manual_req[other].push_back(manual_request(other, BKH_REQ_RD_OWN, txn, line, mask));
    err_serve(other, txn, line, mask, 1, 1, name, ok);
    repeat (20) @(posedge clk);
    read_errors(status, count);
    expect_that(count == count_before + 1, $sformatf("%s: %0d errors recorded, expected 1", name, count - count_before));

    // the txn names no open record now
    name = $sformatf("agent %0d acknowledge of txn %0d after it ended", agent, txn);
    clear_errors(count_before);
    @(negedge clk) manual_srsp[agent].push_back(manual_ack(agent, txn, 4'b0001));
    err_expect_one(BKH_ERR_ACK_MATCH, agent, '0, count_before, name);
  endtask

  task automatic test_ack_err_addr();
    logic [31:0] count_before;
    take_over();
    err_ack_case(2, 30, window_line(24576 + 7), 4'b0011, 4'b0110);
    err_ack_case(5, 101, window_line(24576 + 37), 4'b0100, 4'b1000);
    err_ack_case(8, 0, window_line(24576 + 81), 4'b1001, 4'b1111);
    err_ack_case(0, 127, window_line(24576 + 4095), 4'b1110, 4'b0111);

    // a txn that was never used
    clear_errors(count_before);
    @(negedge clk) manual_srsp[4].push_back(manual_ack(4, 77, 4'b0010));
    err_expect_one(BKH_ERR_ACK_MATCH, 4, '0, count_before, "acknowledge of a txn never used");
    err_finish();
  endtask

  // an acknowledge from a txn whose request still waits for its held sectors, which has an open
  // record of its line
  task automatic test_ack_err_waiting();
    take_over();
    for (int round = 0; round < 2; round++) begin
      logic [BKH_LINE_W-1:0] line = window_line(28672 + 16 * round + 9);
      logic [3:0] mask = round == 0 ? 4'b0001 : 4'b0011;
      int txn = 50 + round;
      string name = $sformatf("acknowledge of txn %0d mask %b while its read-shared waits for the sectors", txn,
                              mask);
      logic [31:0] count_before;
      logic [31:0] status;
      logic [31:0] count;
      bit ok;

      // agent 1 holds the sectors until its acknowledge, so agent 2's request waits
      @(negedge clk) manual_req[1].push_back(manual_request(1, BKH_REQ_RD_OWN, 60 + round, line, 4'b0011));
      err_serve(1, 60 + round, line, 4'b0011, 1, 0, name, ok);
      if (!ok) break;
      @(negedge clk) manual_req[2].push_back(manual_request(2, BKH_REQ_RD_SHARED, txn, line, mask));
      repeat (40) @(posedge clk);
      expect_that(manual_req[2].size() == 0 && manual_rsp[2].size() == 0 && manual_snp[1].size() == 0,
                  $sformatf("%s: the request was not taken or went on before the acknowledge of agent 1", name));
      clear_errors(count_before);
      @(negedge clk) manual_srsp[2].push_back(manual_ack(2, txn, mask));
      err_expect_one(BKH_ERR_ACK_MATCH, 2, {line, 8'h00}, count_before, name);

      // the waiting request is served once agent 1 acknowledges
      @(negedge clk) manual_srsp[1].push_back(manual_ack(1, 60 + round, 4'b0011));
      err_serve(2, txn, line, mask, -1, 1, name, ok);
      if (!ok) break;
      repeat (40) @(posedge clk);
      read_errors(status, count);
      expect_that(count == count_before + 1, $sformatf("%s: %0d errors recorded, expected 1", name, count - count_before));
    end
    err_finish();
  endtask

  task automatic err_finish();
    repeat (40) @(posedge clk);
    err_answer_snoops();
    repeat (40) @(posedge clk);
    for (int a = 0; a < AGENTS; a++) begin
      expect_that(manual_req[a].size() == 0 && manual_srsp[a].size() == 0 && manual_rsp[a].size() == 0 &&
                  manual_snp[a].size() == 0,
                  $sformatf("agent %0d ends with %0d request, %0d snoop-response, %0d response and %0d snoop flits",
                            a, manual_req[a].size(), manual_srsp[a].size(), manual_rsp[a].size(),
                            manual_snp[a].size()));
    end
    flow_finish();
  endtask
