  // flow control monitor
  localparam int FLOW_REQ = 0;
  localparam int FLOW_SRSP = 1;
  localparam int FLOW_INIT = 0;
  localparam int FLOW_WRITEBACK = 1;
  localparam int FLOW_REQUEST = 2;
  localparam int FLOW_SNOOP_RESPONSE = 3;
  localparam int FLOW_BUCKETS = 8;

  // a ready may be low for at most flow_limit cycles at a time outside reset, initialization, a page-table
  // clear and a write-back without data-buffer room
  int     flow_limit;
  bit     flow_watch;
  int     flow_run[AGENTS][2];
  int     flow_kind[AGENTS][2];
  string  flow_what[AGENTS][2];
  longint flow_start[AGENTS][2];
  longint flow_low[4];
  int     flow_worst[2];
  string  flow_worst_what[2];
  int     flow_worst_writeback;
  int     flow_violations;
  int     flow_histogram[FLOW_BUCKETS];

  function automatic string flow_kind_name(input int kind);
    case (kind)
      FLOW_INIT: return "reset or initialization";
      FLOW_WRITEBACK: return "write-back";
      FLOW_REQUEST: return "request without data";
      default: return "snoop-response channel";
    endcase
  endfunction

  function automatic string flow_req_name(input bk_home_req_flit_t flit);
    string names[5] = '{"read-shared", "read-own", "upgrade", "write-back", "release"};
    string name = int'(flit.op) < 5 ? names[flit.op] : $sformatf("op %0d", flit.op);
    if (flit.op == BKH_REQ_UPGRADE && flit.nodata) name = "no-data upgrade";
    return $sformatf("%s txn %0d line %h mask %b", name, flit.txn, flit.line, flit.mask);
  endfunction

  function automatic string flow_srsp_name(input bk_home_srsp_flit_t flit, input int index);
    if (flit.op == BKH_SRSP_COMPACK) return $sformatf("acknowledge txn %0d mask %b", flit.id, flit.mask);
    return $sformatf("flit %0d of a snoop response id %0d %s", index + 1, flit.id,
                     flit.datamask != 0 ? $sformatf("with data %b", flit.datamask) : "without data");
  endfunction

  function automatic void flow_end(input int agent, input int channel);
    int length = flow_run[agent][channel];
    int kind = flow_kind[agent][channel];
    int bucket = 0;
    string text;
    flow_run[agent][channel] = 0;
    if (length == 0 || kind == FLOW_INIT) return;
    if (kind == FLOW_WRITEBACK) begin
      if (length > flow_worst_writeback) flow_worst_writeback = length;
      return;
    end
    while (bucket < FLOW_BUCKETS - 1 && length >= (2 << bucket)) bucket++;
    flow_histogram[bucket]++;
    text = $sformatf("agent %0d %s low %0d cycles from cycle %0d under %s", agent,
                     channel == FLOW_REQ ? "agt_req_ready" : "agt_srsp_ready", length, flow_start[agent][channel],
                     flow_what[agent][channel]);
    if (length > flow_worst[channel]) begin
      flow_worst[channel] = length;
      flow_worst_what[channel] = text;
    end
    if (length > flow_limit) begin
      flow_violations++;
      if (flow_violations <= 20) $display("%s: %s, not allowed", test_name, text);
    end
  endfunction

  function automatic void flow_step(input int agent, input int channel, input bit stalled, input int kind,
                                    input string what);
    if (flow_run[agent][channel] != 0 && (!stalled || kind != flow_kind[agent][channel])) flow_end(agent, channel);
    if (!stalled) return;
    if (flow_run[agent][channel] == 0) begin
      flow_kind[agent][channel] = kind;
      flow_what[agent][channel] = what;
      flow_start[agent][channel] = cycle;
    end
    flow_run[agent][channel]++;
    flow_low[kind]++;
  endfunction

  for (genvar a = 0; a < AGENTS; a++) begin : flow_monitor
    int since_reset;
    int srsp_flit;

    always @(posedge clk) begin
      if (!rst_n) begin
        since_reset <= 0;
        srsp_flit <= 0;
      end else begin
        since_reset <= since_reset + 1;
        if (agt_srsp_valid[a] && agt_srsp_ready[a]) srsp_flit <= agt_srsp[a].last ? 0 : srsp_flit + 1;
      end
    end

    always @(posedge clk) if (flow_watch) begin
      automatic bit init = !rst_n || since_reset <= CFG.init_cycles + 4;
      automatic bit req_stalled = agt_req_valid[a] && !agt_req_ready[a];
      automatic bit srsp_stalled = agt_srsp_valid[a] && !agt_srsp_ready[a];
      flow_step(a, FLOW_REQ, req_stalled,
                init ? FLOW_INIT : agt_req[a].op == BKH_REQ_WRITEBACK ? FLOW_WRITEBACK : FLOW_REQUEST,
                req_stalled ? flow_req_name(agt_req[a]) : "");
      flow_step(a, FLOW_SRSP, srsp_stalled, init ? FLOW_INIT : FLOW_SNOOP_RESPONSE,
                srsp_stalled ? flow_srsp_name(agt_srsp[a], srsp_flit) : "");
    end
  end

  // the memory side: R and B are refused only in initialization and while errors are recorded
  int     memory_since_reset;
  int     memory_run[2];
  int     memory_worst[2];
  longint memory_low[2];

  always @(posedge clk) begin
    automatic bit stalled[2] = '{axi_r_valid && !axi_r_ready, axi_b_valid && !axi_b_ready};
    memory_since_reset <= rst_n ? memory_since_reset + 1 : 0;
    if (flow_watch && rst_n && memory_since_reset > CFG.init_cycles + 4)
      for (int channel = 0; channel < 2; channel++) begin
        if (stalled[channel]) begin
          memory_run[channel]++;
          memory_low[channel]++;
          if (memory_run[channel] > memory_worst[channel]) memory_worst[channel] = memory_run[channel];
        end else memory_run[channel] = 0;
      end
  end

  function automatic void flow_report();
    int worst;
    for (int a = 0; a < AGENTS; a++) begin
      flow_end(a, FLOW_REQ);
      flow_end(a, FLOW_SRSP);
    end
    for (int kind = 0; kind < 4; kind++)
      $display("%s: %0d cycles of a low ready with a flit valid, %s", test_name, flow_low[kind],
               flow_kind_name(kind));
    for (int bucket = 0; bucket < FLOW_BUCKETS; bucket++)
      $display("%s: %0d waits under a request without data or a snoop-response flit of %0d%s cycles", test_name,
               flow_histogram[bucket], 1 << bucket,
               bucket == FLOW_BUCKETS - 1 ? " or more" : $sformatf(" to %0d", (2 << bucket) - 1));
    for (int channel = 0; channel < 2; channel++)
      if (flow_worst[channel] > 0) $display("%s: longest: %s", test_name, flow_worst_what[channel]);
    figure("flow_worst_req_wait", real'(flow_worst[FLOW_REQ]));
    figure("flow_worst_srsp_wait", real'(flow_worst[FLOW_SRSP]));
    figure("flow_worst_writeback_wait", real'(flow_worst_writeback));
    $display("%s: axi_r_ready low %0d cycles with a beat valid, longest %0d; axi_b_ready low %0d cycles, longest %0d",
             test_name, memory_low[0], memory_worst[0], memory_low[1], memory_worst[1]);
    worst = flow_worst[FLOW_SRSP] > flow_worst[FLOW_REQ] ? FLOW_SRSP : FLOW_REQ;
    expect_that(flow_violations == 0,
                $sformatf("ready low up to %0d cycles with a flit valid where the flow control rules allow %0d, %0d such waits, longest %s",
                          flow_worst[worst], flow_limit, flow_violations, flow_worst_what[worst]));
    expect_that(memory_low[0] == 0 && memory_low[1] == 0,
                $sformatf("axi_r_ready low %0d cycles (longest %0d) and axi_b_ready %0d (longest %0d) with a beat valid and no error recorded",
                          memory_low[0], memory_worst[0], memory_low[1], memory_worst[1]));
  endfunction

  // completion bound with the bench's open requests and memory latency
  function automatic longint flow_bound(input longint open_per_agent, input longint memory_latency);
    longint requests = longint'(AGENTS) * open_per_agent;
    longint snoop_rounds = (4 * longint'(CFG.txns + CFG.evicts) + CFG.snoops - 1) / CFG.snoops;
    longint read_rounds = (4 * longint'(CFG.txns) + CFG.axi_reads - 1) / CFG.axi_reads;
    longint write_rounds = (4 * longint'(CFG.txns + CFG.evicts + CFG.wbs) + CFG.axi_writes - 1) / CFG.axi_writes;
    longint memory_rounds = read_rounds > write_rounds ? read_rounds : write_rounds;
    longint unit = 64 + snoop_rounds * 64 + 2 * memory_rounds * memory_latency + 32;
    longint waits = (4 * requests + CFG.txns - 1) / CFG.txns + (requests + CFG.evicts - 1) / CFG.evicts +
        (4 * requests + CFG.sf_ways - 1) / CFG.sf_ways + AGENTS + 2;
    return waits * unit + 1000;
  endfunction

  // every agent busy over a few hundred lines with slow memory, so the transaction entries stay full
  task automatic test_ready_under_load(input int cycles);
    if (!$value$plusargs("flow_limit=%d", flow_limit)) flow_limit = 4 * AGENTS;
    mem_knobs.read_min = 250;
    mem_knobs.read_max = 400;
    mem_knobs.write_min = 250;
    mem_knobs.write_max = 400;
    for (int a = 0; a < AGENTS; a++) begin
      random_agent(a, 0, 600, 60);
      knobs[a].max_outstanding = 40;
      knobs[a].weight_writeback = 3;
    end
    bkh_ref_set_bound(flow_bound(40, 400));
    bkh_ref_release(cycle);
    flow_watch = 1;
    repeat (cycles) @(posedge clk);
    expect_that(bkh_ref_stat("requests") > 1000, $sformatf("only %0d requests", bkh_ref_stat("requests")));
    expect_that(bkh_ref_stat("snoops") > 100, $sformatf("only %0d snoops", bkh_ref_stat("snoops")));
    for (int a = 0; a < AGENTS; a++) knobs[a].enable = 0;
    wait_quiet();
    flow_report();
  endtask

  // directed tests drive the agent ports themselves
  task automatic take_over();
    @(negedge clk);
    for (int a = 0; a < AGENTS; a++) begin
      manual[a] = 1;
      manual_req[a].delete();
      manual_srsp[a].delete();
      manual_rsp[a].delete();
      manual_snp[a].delete();
    end
    bkh_ref_release(cycle);
  endtask

  function automatic bk_home_req_flit_t manual_request(input int agent, input bkh_req_op_e op, input int txn,
                                                       input logic [BKH_LINE_W-1:0] line, input logic [3:0] mask);
    bk_home_req_flit_t flit = '0;
    flit.agent = BKH_AGENT_W'(agent);
    flit.op = op;
    flit.txn = BKH_TXN_W'(txn);
    flit.line = line;
    flit.mask = mask;
    flit.last = 1'b1;
    return flit;
  endfunction

  function automatic bk_home_srsp_flit_t manual_ack(input int agent, input int txn, input logic [3:0] mask);
    bk_home_srsp_flit_t flit = '0;
    flit.agent = BKH_AGENT_W'(agent);
    flit.op = BKH_SRSP_COMPACK;
    flit.id = BKH_SNP_ID_W'(txn);
    flit.mask = mask;
    flit.last = 1'b1;
    return flit;
  endfunction

  function automatic bk_home_srsp_flit_t manual_answer(input int agent, input bk_home_snp_t snoop,
                                                       input logic [3:0] kept);
    bk_home_srsp_flit_t flit = '0;
    flit.agent = BKH_AGENT_W'(agent);
    flit.op = BKH_SRSP_SNOOP;
    flit.id = snoop.id;
    flit.mask = snoop.mask;
    flit.kept_s = kept;
    flit.last = 1'b1;
    return flit;
  endfunction

  // one whole response message off the agent's log; its data must be what memory holds untouched
  function automatic bit take_message(input int agent, input logic [BKH_LINE_W-1:0] line,
                                      output bk_home_rsp_flit_t head, output int flits, output bit data_ok);
    int count = 0;
    data_ok = 1;
    for (int i = 0; i < manual_rsp[agent].size(); i++) begin
      count++;
      if (manual_rsp[agent][i].last) break;
    end
    if (count == 0 || !manual_rsp[agent][count-1].last) return 0;
    head = manual_rsp[agent][0];
    flits = count;
    for (int i = 0; i < count; i++) begin
      bk_home_rsp_flit_t flit = manual_rsp[agent].pop_front();
      if (head.datamask != 0 && bkh_ref_decode_half(int'(line[BKH_WLINE_W-1:0]), int'(flit.sector),
                                                    int'(flit.half), flit.data) != 0)
        data_ok = 0;
    end
    return 1;
  endfunction

  task automatic wait_rsp(input int agent, input int flits, input int limit);
    for (int waited = 0; waited < limit && manual_rsp[agent].size() < flits; waited++) @(posedge clk);
  endtask

  task automatic read_first_error(output logic [31:0] status, output logic [31:0] count,
                                  output logic [BKH_ADDR_W-1:0] address);
    logic [31:0] low;
    logic [31:0] high;
    read_errors(status, count);
    apb.read(BKH_REG_ERR_ADDR_LO, low);
    apb.read(BKH_REG_ERR_ADDR_HI, high);
    address = {high[15:0], low};
  endtask

  task automatic clear_errors(output logic [31:0] count);
    logic [31:0] status;
    read_errors(status, count);
    if (status[12:1] != 0) apb.write(BKH_REG_ERR_STATUS, status);
    read_errors(status, count);
    expect_that(status[12:1] == 0, $sformatf("ERR_STATUS %h after its codes were cleared", status));
  endtask

  task automatic flow_finish();
    int errors = agent_errors + test_failures;
    if (test_checks == 0) $error("%s: nothing was checked", test_name);
    else if (errors != 0) $error("%s: %0d errors in %0d checks", test_name, errors, test_checks);
    else $display("PASS");
    $finish;
  endtask

  // grants of one request on a manual port, acknowledged as they come; other ports' snoops are answered I
  int manual_snoops[AGENTS];

  task automatic manual_serve(input int agent, input int txn, input logic [BKH_LINE_W-1:0] line,
                              input logic [3:0] mask, input string name, output bit ok);
    logic [3:0] got = '0;
    bk_home_rsp_flit_t head;
    int flits;
    bit data_ok;
    for (int waited = 0; waited < 3000 && got != mask; waited++) begin
      @(negedge clk);
      for (int a = 0; a < AGENTS; a++)
        while (manual_snp[a].size() != 0) begin
          bk_home_snp_t snoop = manual_snp[a].pop_front();
          manual_snoops[a]++;
          manual_srsp[a].push_back(manual_answer(a, snoop, 4'b0000));
        end
      while (take_message(agent, line, head, flits, data_ok)) begin
        if (head.op != BKH_RSP_GRANT || int'(head.txn) != txn) begin
          expect_that(0, $sformatf("%s: agent %0d got op %0d txn %0d while it waits for grants of txn %0d", name,
                                   agent, head.op, head.txn, txn));
          continue;
        end
        expect_that(head.status == BKH_OK && head.granted != 0 && (head.granted & ~(mask & ~got)) == 0 &&
                    head.excl == head.granted && head.datamask == head.granted && flits == 2 * $countones(head.granted),
                    $sformatf("%s: agent %0d grant of txn %0d status %0d granted %b excl %b datamask %b in %0d flits, %b asked and %b granted before",
                              name, agent, txn, head.status, head.granted, head.excl, head.datamask, flits, mask, got));
        expect_that(data_ok, $sformatf("%s: agent %0d grant of %b carries other data than memory holds", name, agent,
                                       head.granted));
        got |= head.granted;
        manual_srsp[agent].push_back(manual_ack(agent, txn, head.granted));
      end
    end
    ok = got == mask;
    expect_that(ok, $sformatf("%s: agent %0d granted %b of %b", name, agent, got, mask));
  endtask

  function automatic bit first_error_is(input logic [31:0] status, input logic [BKH_ADDR_W-1:0] address,
                                        input int code, input int agent, input logic [BKH_ADDR_W-1:0] where);
    return int'(status[19:16]) == code && int'(status[23:20]) == agent && address == where;
  endfunction

  // releases in error get their write-back acknowledge, and a no-data upgrade with a mask not 1111 its
  // error grant
  localparam int ANSWER_NONE = 0;
  localparam int ANSWER_WB_ACK = 1;
  localparam int ANSWER_ERROR_GRANT = 2;

  typedef struct {
    string                 name;
    bk_home_req_flit_t     flit;
    int                    code;
    int                    answer;
    logic [BKH_ADDR_W-1:0] address;
  } bad_request_t;

  function automatic bad_request_t bad_request(input int agent, input int index, input bit nodata,
                                               input logic [3:0] mask, input int code);
    bad_request_t item;
    logic [BKH_LINE_W-1:0] line = window_line(8192 + 16 * index + index % 16);
    int txn = BKH_FLIP_TXN_BASE + int'(line[3:0]);
    if (code == BKH_ERR_WINDOW) line = {window_base + BKH_BASE_W'(1), line[BKH_WLINE_W-1:0]};
    item.flit = manual_request(agent, nodata ? BKH_REQ_UPGRADE : BKH_REQ_RELEASE, txn, line, mask);
    item.flit.nodata = nodata;
    if (code == BKH_ERR_AGENT) item.flit.agent = BKH_AGENT_W'((agent + 1) % AGENTS);
    item.code = code;
    item.address = {line, 8'h00};
    item.answer = !nodata ? ANSWER_WB_ACK : mask != 0 ? ANSWER_ERROR_GRANT : ANSWER_NONE;
    item.name = $sformatf("%s of txn %0d mask %b%s", nodata ? "no-data upgrade" : "release", txn, mask,
                          code == BKH_ERR_AGENT ? " with another agent field" :
                          code == BKH_ERR_WINDOW ? " outside the window" : "");
    return item;
  endfunction

  task automatic check_bad_request(input int agent, input bad_request_t item);
    int txn = int'(item.flit.txn);
    int answers = 0;
    bk_home_rsp_flit_t head;
    int flits;
    bit data_ok;
    logic [31:0] count_before;
    logic [31:0] status;
    logic [31:0] count;
    logic [BKH_ADDR_W-1:0] address;
    clear_errors(count_before);
    @(negedge clk) manual_req[agent].push_back(item.flit);
    repeat (100) @(posedge clk);
    expect_that(manual_req[agent].size() == 0, $sformatf("%s never taken", item.name));

    while (take_message(agent, '0, head, flits, data_ok)) begin
      string seen = head.op == BKH_RSP_WB_ACK ? $sformatf("a write-back acknowledge of txn %0d", head.txn) :
          $sformatf("a grant of txn %0d status %s granted %b excl %b datamask %b", head.txn,
                    head.status == BKH_ERR ? "ERR" : "OK", head.granted, head.excl, head.datamask);
      answers++;
      if (item.answer == ANSWER_WB_ACK)
        expect_that(head.op == BKH_RSP_WB_ACK && int'(head.txn) == txn && flits == 1,
                    $sformatf("%s (error %0d) needs a write-back acknowledge, seen %s in %0d flits", item.name,
                              item.code, seen, flits));
      else
        expect_that(head.op == BKH_RSP_GRANT && int'(head.txn) == txn && head.status == BKH_ERR &&
                    head.granted == item.flit.mask && head.excl == 0 && head.datamask == 0 && flits == 1,
                    $sformatf("%s (error %0d) needs an error grant of %b, seen %s in %0d flits", item.name,
                              item.code, item.flit.mask, seen, flits));
      // every grant is acknowledged, so a wrong one leaves nothing open
      if (head.op == BKH_RSP_GRANT && head.granted != 0) begin
        @(negedge clk) manual_srsp[agent].push_back(manual_ack(agent, int'(head.txn), head.granted));
        repeat (40) @(posedge clk);
      end
    end
    expect_that(answers == (item.answer == ANSWER_NONE ? 0 : 1), $sformatf("%s answered %0d times, expected %0d",
                                                                         item.name, answers, item.answer != 0));
    for (int a = 0; a < AGENTS; a++)
      expect_that(manual_rsp[a].size() == 0 && manual_snp[a].size() == 0,
                  $sformatf("%s: agent %0d sent %0d response and %0d snoop flits", item.name, a,
                            manual_rsp[a].size(), manual_snp[a].size()));

    read_first_error(status, count, address);
    expect_that(status[item.code] && count == count_before + 1,
                $sformatf("%s: ERR_STATUS %h and ERR_COUNT %0d more, expected error %0d once", item.name, status,
                          count - count_before, item.code));
    expect_that(first_error_is(status, address, item.code, agent, item.address),
                $sformatf("%s: first error code %0d agent %0d address %h, expected %0d, %0d and %h", item.name,
                          status[19:16], status[23:20], address, item.code, agent, item.address));
  endtask

  task automatic test_release_answers();
    int agent = AGENTS > 6 ? 6 : AGENTS - 1;
    int other = agent == 0 ? 1 : 0;
    logic [BKH_LINE_W-1:0] page = window_line(9216);
    bad_request_t items[$];
    bad_request_t item;
    logic [15:0] granted[BKH_PAGE_LINES];
    logic [31:0] count_before;
    logic [31:0] count;
    logic [31:0] status;
    bit ok;
    take_over();

    items.push_back(bad_request(agent, 0, 0, 4'b1010, BKH_ERR_FLIT));
    for (int mask = 1; mask < 15; mask++)
      if (mask != 10) items.push_back(bad_request(agent, items.size(), 0, 4'(mask), BKH_ERR_FLIT));
    items.push_back(bad_request(agent, items.size(), 0, 4'hf, BKH_ERR_AGENT));
    items.push_back(bad_request(agent, items.size(), 0, 4'hf, BKH_ERR_WINDOW));
    for (int mask = 1; mask < 15; mask++) items.push_back(bad_request(agent, items.size(), 1, 4'(mask), BKH_ERR_FLIT));
    foreach (items[n]) check_bad_request(agent, items[n]);

    // the agent owns a page in device bias, and a release in error leaves its line owned
    for (int i = 0; i < BKH_PAGE_LINES; i++) begin
      bk_home_req_flit_t flit = manual_request(agent, BKH_REQ_UPGRADE, BKH_FLIP_TXN_BASE + i, page + BKH_LINE_W'(i), 4'hf);
      flit.nodata = 1'b1;
      @(negedge clk) manual_req[agent].push_back(flit);
      granted[i] = '0;
    end
    for (int waited = 0; waited < 4000; waited++) begin
      bk_home_rsp_flit_t head;
      int flits;
      bit data_ok;
      @(negedge clk);
      while (take_message(agent, '0, head, flits, data_ok)) begin
        int index = int'(head.txn) - BKH_FLIP_TXN_BASE;
        expect_that(head.op == BKH_RSP_GRANT && index >= 0 && index < BKH_PAGE_LINES && head.status == BKH_OK &&
                    head.excl == head.granted && head.datamask == 0,
                    $sformatf("flip of an idle page: op %0d txn %0d status %0d granted %b excl %b datamask %b", head.op,
                              head.txn, head.status, head.granted, head.excl, head.datamask));
        if (head.op == BKH_RSP_GRANT && index >= 0 && index < BKH_PAGE_LINES) begin
          granted[index] |= 16'(head.granted);
          manual_srsp[agent].push_back(manual_ack(agent, int'(head.txn), head.granted));
        end
      end
      ok = 1;
      for (int i = 0; i < BKH_PAGE_LINES; i++) ok &= granted[i] == 16'hf;
      if (ok && manual_srsp[agent].size() == 0) break;
    end
    expect_that(ok, "flip of an idle page never granted on every line");
    repeat (40) @(posedge clk);

    item.flit = manual_request(agent, BKH_REQ_RELEASE, BKH_FLIP_TXN_BASE + 5, page + BKH_LINE_W'(5), 4'b1010);
    item.code = BKH_ERR_FLIT;
    item.answer = ANSWER_WB_ACK;
    item.address = {page + BKH_LINE_W'(5), 8'h00};
    item.name = $sformatf("release of an owned line, txn %0d mask 1010", BKH_FLIP_TXN_BASE + 5);
    check_bad_request(agent, item);

    clear_errors(count_before);
    @(negedge clk) manual_req[other].push_back(manual_request(other, BKH_REQ_RD_SHARED, 3, page + BKH_LINE_W'(5), 4'b0001));
    wait_rsp(other, 1, 400);
    if (manual_rsp[other].size() != 0) begin
      bk_home_rsp_flit_t head = manual_rsp[other].pop_front();
      expect_that(head.op == BKH_RSP_GRANT && head.status == BKH_ERR && head.granted == 4'b0001 && head.last,
                  $sformatf("read-shared of a line still owned after a release in error: op %0d status %0d granted %b, expected an error grant",
                            head.op, head.status, head.granted));
      while (manual_rsp[other].size() != 0) void'(manual_rsp[other].pop_front());
      @(negedge clk) manual_srsp[other].push_back(manual_ack(other, 3, head.granted));
    end else expect_that(0, "read-shared of a line still owned after a release in error not answered");
    repeat (40) @(posedge clk);
    read_errors(status, count);
    expect_that(count == count_before, $sformatf("%0d errors for a request of an owned line", count - count_before));

    // the proper releases end the ownership
    for (int i = 0; i < BKH_PAGE_LINES; i++)
      @(negedge clk) manual_req[agent].push_back(manual_request(agent, BKH_REQ_RELEASE, BKH_FLIP_TXN_BASE + i,
                                                                page + BKH_LINE_W'(i), 4'hf));
    wait_rsp(agent, BKH_PAGE_LINES, 2000);
    expect_that(manual_rsp[agent].size() == BKH_PAGE_LINES, $sformatf("%0d of 16 releases answered",
                                                                      manual_rsp[agent].size()));
    for (int i = 0; i < manual_rsp[agent].size(); i++)
      expect_that(manual_rsp[agent][i].op == BKH_RSP_WB_ACK, $sformatf("release of line %0d answered by op %0d", i,
                                                                       manual_rsp[agent][i].op));
    manual_rsp[agent].delete();
    @(negedge clk) manual_req[other].push_back(manual_request(other, BKH_REQ_RD_SHARED, 4, page + BKH_LINE_W'(5), 4'b0001));
    manual_serve(other, 4, page + BKH_LINE_W'(5), 4'b0001, "read-shared after the releases", ok);
    repeat (40) @(posedge clk);
    read_errors(status, count);
    expect_that(count == count_before, $sformatf("%0d errors from the releases and the read", count - count_before));

    // the zero masks go last, because a zero mask trips more than the answer
    check_bad_request(agent, bad_request(agent, 40, 0, 4'b0000, BKH_ERR_FLIT));
    check_bad_request(agent, bad_request(agent, 41, 1, 4'b0000, BKH_ERR_FLIT));
  endtask

  // kept_s in the answer to a snoop-invalidate is a flit error, and the answer counts as I without data
  task automatic test_inv_kept();
    logic [3:0] kept_list[6] = '{4'b0010, 4'b0001, 4'b1000, 4'b0110, 4'b1111, 4'b0010};
    logic [3:0] mask_list[6] = '{4'b1111, 4'b1111, 4'b1111, 4'b1111, 4'b1111, 4'b0110};
    int delays[3] = '{0, 4, 30};
    take_over();
    for (int round = 0; round < 18; round++) begin
      logic [BKH_LINE_W-1:0] line = window_line(12288 + 37 * round);
      logic [3:0] mask = mask_list[round % 6];
      logic [3:0] kept = kept_list[round % 6];
      int delay = delays[round / 6];
      string name = $sformatf("kept_s %b answering a snoop-invalidate of %b after %0d cycles", kept, mask, delay);
      bk_home_snp_t snoop;
      bit ok;
      int waited;
      logic [31:0] count_before;
      logic [31:0] status;
      logic [31:0] count;
      logic [BKH_ADDR_W-1:0] address;

      // agent 0 holds the line in E
      @(negedge clk) manual_req[0].push_back(manual_request(0, BKH_REQ_RD_OWN, 5, line, 4'hf));
      manual_serve(0, 5, line, 4'hf, name, ok);
      if (!ok) break;
      repeat (20) @(posedge clk);
      clear_errors(count_before);
      for (int a = 0; a < AGENTS; a++) manual_snoops[a] = 0;

      // agent 1's read-own snoops it, and agent 0 answers with kept_s
      @(negedge clk) manual_req[1].push_back(manual_request(1, BKH_REQ_RD_OWN, 9, line, mask));
      for (waited = 0; waited < 1000 && manual_snp[0].size() == 0; waited++) @(negedge clk);
      expect_that(manual_snp[0].size() == 1, $sformatf("%s: agent 0 got %0d snoops for agent 1's read-own", name,
                                                       manual_snp[0].size()));
      if (manual_snp[0].size() == 0) break;
      snoop = manual_snp[0].pop_front();
      expect_that(snoop.op == BKH_SNP_INV && snoop.line == line && snoop.mask == mask,
                  $sformatf("%s: snoop op %0d line %h mask %b, expected a snoop-invalidate of %b", name, snoop.op,
                            snoop.line, snoop.mask, mask));
      repeat (delay) @(negedge clk);
      manual_srsp[0].push_back(manual_answer(0, snoop, kept & snoop.mask));
      manual_serve(1, 9, line, mask, name, ok);
      if (!ok) break;
      repeat (30) @(posedge clk);
      read_first_error(status, count, address);
      expect_that(status[BKH_ERR_FLIT] && count == count_before + 1,
                  $sformatf("ERR_STATUS %h and ERR_COUNT +%0d, expected error 6 once, after %s", status,
                            count - count_before, name));
      expect_that(first_error_is(status, address, BKH_ERR_FLIT, 0, '0),
                  $sformatf("%s: first error code %0d agent %0d address %h, expected 6, 0 and 0", name, status[19:16],
                            status[23:20], address));

      // agent 0 has left the filter, so agent 2's read-own snoops agent 1 alone
      @(negedge clk) manual_req[2].push_back(manual_request(2, BKH_REQ_RD_OWN, 11, line, mask));
      manual_serve(2, 11, line, mask, name, ok);
      if (!ok) break;
      expect_that(manual_snoops[0] == 0, $sformatf("%s: agent 2's read-own snooped agent 0 %0d times after its answer",
                                                   name, manual_snoops[0]));
      expect_that(manual_snoops[1] == 1, $sformatf("%s: agent 2's read-own snooped agent 1 %0d times", name,
                                                   manual_snoops[1]));
      repeat (30) @(posedge clk);
      read_errors(status, count);
      expect_that(count == count_before + 1, $sformatf("%s: %0d errors recorded, expected 1", name, count - count_before));
    end
  endtask

  // two errors from different sources, the second offset cycles after the first
  typedef struct {
    string                 name;
    int                    port;
    int                    code;
    bit                    on_srsp;
    bit                    on_memory;
    bk_home_req_flit_t     req;
    bk_home_srsp_flit_t    srsp;
    logic [BKH_ADDR_W-1:0] address;
    int                    answer;
  } fault_t;

  function automatic fault_t make_fault(input string kind, input int port, input logic [BKH_LINE_W-1:0] line);
    fault_t fault;
    int txn = BKH_FLIP_TXN_BASE + int'(line[3:0]);
    fault.name = kind == "write response of no write" ? kind : $sformatf("%s on port %0d", kind, port);
    fault.port = port;
    fault.on_srsp = 0;
    fault.on_memory = 0;
    fault.req = '0;
    fault.srsp = '0;
    fault.address = {line, 8'h00};
    fault.answer = ANSWER_NONE;
    case (kind)
      "stray snoop response": begin
        fault.code = BKH_ERR_SNP_MATCH;
        fault.on_srsp = 1;
        fault.address = '0;
        fault.srsp.agent = BKH_AGENT_W'(port);
        fault.srsp.op = BKH_SRSP_SNOOP;
        fault.srsp.id = 8'd3;
        fault.srsp.mask = 4'b0001;
        fault.srsp.last = 1'b1;
      end
      "unmatched acknowledge": begin
        fault.code = BKH_ERR_ACK_MATCH;
        fault.on_srsp = 1;
        fault.address = '0;
        fault.srsp = manual_ack(port, 40 + port, 4'b0100);
      end
      "zero mask": begin
        fault.code = BKH_ERR_FLIT;
        fault.req = manual_request(port, BKH_REQ_RD_SHARED, 20 + port, line, 4'b0000);
      end
      "txn above 143": begin
        fault.code = BKH_ERR_REQ_ID;
        fault.req = manual_request(port, BKH_REQ_RD_OWN, 200, line, 4'b0001);
      end
      "read-shared with another agent field": begin
        fault.code = BKH_ERR_AGENT;
        fault.req = manual_request(port, BKH_REQ_RD_SHARED, 30 + port, line, 4'b0011);
        fault.req.agent = BKH_AGENT_W'((port + 1) % AGENTS);
        fault.answer = ANSWER_ERROR_GRANT;
      end
      "read-own outside the window": begin
        logic [BKH_LINE_W-1:0] outside = {window_base + BKH_BASE_W'(1), line[BKH_WLINE_W-1:0]};
        fault.code = BKH_ERR_WINDOW;
        fault.address = {outside, 8'h00};
        fault.req = manual_request(port, BKH_REQ_RD_OWN, 30 + port, outside, 4'b1000);
        fault.answer = ANSWER_ERROR_GRANT;
      end
      "write response of no write": begin
        fault.code = BKH_ERR_AXI_ID;
        fault.on_memory = 1;
        fault.address = '0;
      end
      default: begin
        fault.code = BKH_ERR_RELEASE;
        fault.req = manual_request(port, BKH_REQ_RELEASE, txn, line, 4'hf);
        fault.answer = ANSWER_WB_ACK;
      end
    endcase
    return fault;
  endfunction

  // a B whose id has no write outstanding, as nothing is written while the pairs run
  function automatic void present_fault(input fault_t fault);
    if (fault.on_memory) memory.b_q.push_back('{id: 50, failed: 0, order: 0});
    else if (fault.on_srsp) manual_srsp[fault.port].push_back(fault.srsp);
    else manual_req[fault.port].push_back(fault.req);
  endfunction

  task automatic test_error_pairs();
    string first_kind[9] = '{"stray snoop response", "unmatched acknowledge", "zero mask", "txn above 143",
                             "read-shared with another agent field", "txn above 143", "release of a line not owned",
                             "write response of no write", "write response of no write"};
    int first_port[9] = '{0, 2, 4, 1, 3, 2, 0, 0, 0};
    string second_kind[9] = '{"unmatched acknowledge", "unmatched acknowledge", "unmatched acknowledge", "zero mask",
                              "read-own outside the window", "stray snoop response", "unmatched acknowledge",
                              "unmatched acknowledge", "stray snoop response"};
    int second_port[9] = '{5, 3, 7, 8, 6, 2, 1, 4, 7};
    int run = 0;
    take_over();
    for (int pair = 0; pair < 9; pair++)
      for (int offset = -3; offset <= 3; offset++) begin
        fault_t faults[2];
        int lead = offset >= 0 ? 0 : 1;
        logic [12:0] codes;
        string name;
        logic [31:0] count_before;
        logic [31:0] status;
        logic [31:0] count;
        logic [BKH_ADDR_W-1:0] address;
        bit captured = 0;
        faults[0] = make_fault(first_kind[pair], first_port[pair] % AGENTS, window_line(16384 + 64 * run + 17));
        faults[1] = make_fault(second_kind[pair], second_port[pair] % AGENTS, window_line(16384 + 64 * run + 34));
        codes = 13'(1 << faults[0].code) | 13'(1 << faults[1].code);
        name = $sformatf("%s and %s %0d cycles later", faults[0].name, faults[1].name, offset);
        run++;
        clear_errors(count_before);

        @(negedge clk) present_fault(faults[lead]);
        repeat (offset < 0 ? -offset : offset) @(negedge clk);
        present_fault(faults[1-lead]);
        repeat (80) @(posedge clk);

        // a release gets its acknowledge and a request its error grant, which is acknowledged
        for (int f = 0; f < 2; f++) begin
          bk_home_rsp_flit_t head;
          int flits;
          bit data_ok;
          int port = faults[f].port;
          int txn = int'(faults[f].req.txn);
          expect_that(manual_req[port].size() == 0 && manual_srsp[port].size() == 0 && memory.b_q.size() == 0,
                      $sformatf("%s: the %s was not taken", name, faults[f].name));
          if (faults[f].answer == ANSWER_NONE) continue;
          if (!take_message(port, '0, head, flits, data_ok)) begin
            expect_that(0, $sformatf("%s: the %s not answered", name, faults[f].name));
            continue;
          end
          if (faults[f].answer == ANSWER_WB_ACK)
            expect_that(head.op == BKH_RSP_WB_ACK && int'(head.txn) == txn && int'(head.agent) == port,
                        $sformatf("%s: the %s answered by op %0d agent %0d txn %0d status %0d granted %b", name,
                                  faults[f].name, head.op, head.agent, head.txn, head.status, head.granted));
          else
            expect_that(head.op == BKH_RSP_GRANT && int'(head.txn) == txn && int'(head.agent) == port &&
                        head.status == BKH_ERR && head.granted == faults[f].req.mask && flits == 1,
                        $sformatf("%s: the %s answered by op %0d agent %0d txn %0d status %0d granted %b", name,
                                  faults[f].name, head.op, head.agent, head.txn, head.status, head.granted));
          if (head.op == BKH_RSP_GRANT && head.granted != 0)
            @(negedge clk) manual_srsp[port].push_back(manual_ack(port, int'(head.txn), head.granted));
        end
        repeat (40) @(posedge clk);
        for (int a = 0; a < AGENTS; a++) begin
          expect_that(manual_rsp[a].size() == 0 && manual_snp[a].size() == 0,
                      $sformatf("%s: agent %0d sent %0d response and %0d snoop flits", name, a,
                                manual_rsp[a].size(), manual_snp[a].size()));
          manual_rsp[a].delete();
          manual_snp[a].delete();
        end

        read_first_error(status, count, address);
        expect_that(status[12:0] == codes && count == count_before + 2,
                    $sformatf("ERR_STATUS codes %h and ERR_COUNT +%0d, expected %h and +2, for %s", {status[12:1], 1'b0},
                              count - count_before, codes, name));
        for (int f = 0; f < 2; f++)
          captured |= first_error_is(status, address, faults[f].code, faults[f].on_memory ? int'(status[23:20]) :
                                     faults[f].port, faults[f].address);
        expect_that(captured, $sformatf("%s: first error code %0d agent %0d address %h is neither's", name,
                                        status[19:16], status[23:20], address));
      end
  endtask
