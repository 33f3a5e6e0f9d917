  // the small configuration at its limits: full tables, a full data buffer and held channels

  // latencies of the bench that the completion bound is derived with, checked as the tests run
  localparam int LIMIT_SNOOP_LATENCY = 256;
  localparam int LIMIT_ACK_LATENCY = 256;
  localparam int LIMIT_MEMORY_LATENCY = 160;
  localparam int LIMIT_OPEN = 8;

  // readies under a valid flit may be low for 4 x agents cycles at a time, and one cycle more under
  // the second flit of a write-back or of a snoop response with data, while the first takes its
  // slots. A wait for data-buffer room also shows under a write-back's second flit, so that flit
  // is only reported while limit_room_short says that the test may have used up the room.
  localparam int LIMIT_REQ = 0;
  localparam int LIMIT_SRSP = 1;

  bit     limit_watch;
  int     limit_run[AGENTS][2];
  longint limit_from[AGENTS][2];
  bit     limit_header[AGENTS][2];
  int     limit_allowed[AGENTS][2];
  bit     limit_room_short;
  longint limit_room_until;
  longint limit_second_checked;
  bit     limit_mid_writeback[AGENTS];
  int     limit_req_flit[AGENTS];
  int     limit_srsp_flit[AGENTS];
  int     limit_worst[2];
  string  limit_worst_what[2];
  int     limit_worst_header;
  string  limit_worst_header_what;
  longint limit_header_cycles;
  int     limit_violations;
  longint limit_srsp_stalls[AGENTS];
  longint limit_since_reset;

  function automatic string limit_flit_name(input int agent, input int channel);
    if (channel == LIMIT_REQ)
      return $sformatf("flit %0d (sector %0d half %0d) of %s", limit_req_flit[agent] + 1, agt_req[agent].sector,
                       agt_req[agent].half, flow_req_name(agt_req[agent]));
    return flow_srsp_name(agt_srsp[agent], limit_srsp_flit[agent]);
  endfunction

  function automatic void limit_ready(input int agent, input int channel, input bit stalled);
    string what;
    if (!stalled) begin
      limit_run[agent][channel] = 0;
      return;
    end
    if (limit_run[agent][channel] == 0) begin
      automatic bit second = channel == LIMIT_REQ ?
          agt_req[agent].op == BKH_REQ_WRITEBACK && limit_req_flit[agent] == 1 :
          agt_srsp[agent].op == BKH_SRSP_SNOOP && agt_srsp[agent].datamask != 0 && limit_srsp_flit[agent] == 1;
      limit_from[agent][channel] = cycle;
      limit_header[agent][channel] = second && channel == LIMIT_REQ && (limit_room_short || cycle < limit_room_until);
      limit_allowed[agent][channel] = second ? 4 * AGENTS + 1 : 4 * AGENTS;
      if (second && !limit_header[agent][channel] && channel == LIMIT_REQ) limit_second_checked++;
    end
    limit_run[agent][channel]++;
    what = $sformatf("agent %0d %s low %0d cycles from cycle %0d under %s", agent,
                     channel == LIMIT_REQ ? "agt_req_ready" : "agt_srsp_ready", limit_run[agent][channel],
                     limit_from[agent][channel], limit_flit_name(agent, channel));
    if (limit_header[agent][channel]) begin
      limit_header_cycles++;
      if (limit_run[agent][channel] > limit_worst_header) begin
        limit_worst_header = limit_run[agent][channel];
        limit_worst_header_what = what;
      end
      return;
    end
    if (limit_run[agent][channel] > limit_worst[channel]) begin
      limit_worst[channel] = limit_run[agent][channel];
      limit_worst_what[channel] = what;
    end
    if (limit_run[agent][channel] == limit_allowed[agent][channel] + 1) begin
      limit_violations++;
      if (limit_violations <= 10)
        expect_that(0, $sformatf("%s, more than %0d (Flow control)", what, limit_allowed[agent][channel]));
      else test_failures++;
    end
  endfunction

  // records with a granted sector not yet acknowledged, each of which holds a transaction entry,
  // and records with any sector requested and not yet acknowledged
  bit [3:0] limit_unacked[AGENTS][MSHRS];
  int     limit_records;
  int     limit_records_worst;
  bit [3:0] limit_open[AGENTS][MSHRS];
  int     limit_open_records;
  longint limit_open_sum;
  longint limit_held_grant;
  longint limit_watched;

  // AXI ids in flight
  bit     limit_read_live[1 << BKH_AXI_ID_W];
  bit     limit_write_live[1 << BKH_AXI_ID_W];
  longint limit_read_at[1 << BKH_AXI_ID_W];
  longint limit_write_at[1 << BKH_AXI_ID_W];

  // handshake times for the bound and the bench's latencies
  longint limit_released;
  longint limit_bound;
  longint limit_req_at[AGENTS][MSHRS];
  longint limit_ack_at[AGENTS][MSHRS];
  longint limit_wb_open[AGENTS][WB_IDS];
  longint limit_snoop_at[AGENTS][256];
  longint limit_snoop_stalls[AGENTS][256];
  longint limit_grant_at[AGENTS][MSHRS][4];
  longint limit_grant_stalls[AGENTS][MSHRS][4];
  longint limit_worst_snoop;
  longint limit_worst_ack;
  longint limit_worst_memory;
  longint limit_worst_writeback;
  int     limit_late;
  int     limit_id_faults;

  function automatic void limit_fault(input string text);
    limit_id_faults++;
    if (limit_id_faults <= 10) expect_that(0, text);
    else test_failures++;
  endfunction

  function automatic void limit_sample(input int a);
    bk_home_req_flit_t req = agt_req[a];
    bk_home_rsp_flit_t rsp = agt_rsp[a];
    bk_home_srsp_flit_t srsp = agt_srsp[a];
    bk_home_snp_t snoop = agt_snp[a];
    longint latency;
    longint start;

    // readies
    limit_ready(a, LIMIT_REQ, agt_req_valid[a] && !agt_req_ready[a]);
    limit_ready(a, LIMIT_SRSP, agt_srsp_valid[a] && !agt_srsp_ready[a]);
    if (agt_srsp_valid[a] && !agt_srsp_ready[a]) limit_srsp_stalls[a]++;

    // a write-back counts from its first flit on the channel
    if (agt_req_valid[a] && !limit_mid_writeback[a] && req.op == BKH_REQ_WRITEBACK && limit_wb_open[a][req.txn] == 0)
      limit_wb_open[a][req.txn] = cycle;
    if (agt_req_valid[a] && agt_req_ready[a]) begin
      limit_mid_writeback[a] = req.op == BKH_REQ_WRITEBACK && !req.last;
      limit_req_flit[a] = req.last ? 0 : limit_req_flit[a] + 1;
      if (req.last && req.op != BKH_REQ_WRITEBACK && int'(req.txn) < MSHRS) begin
        limit_req_at[a][req.txn] = cycle;
        if (limit_open[a][req.txn] == 0) limit_open_records++;
        limit_open[a][req.txn] |= req.mask;
      end
    end
    if (agt_srsp_valid[a] && agt_srsp_ready[a]) limit_srsp_flit[a] = srsp.last ? 0 : limit_srsp_flit[a] + 1;

    // grants open records, acknowledges close them
    if (agt_rsp_valid[a] && agt_rsp_ready[a] && rsp.last) begin
      if (rsp.op == BKH_RSP_GRANT && int'(rsp.txn) < MSHRS) begin
        if (limit_unacked[a][rsp.txn] == 0 && rsp.granted != 0) limit_records++;
        limit_unacked[a][rsp.txn] |= rsp.granted;
        for (int s = 0; s < 4; s++)
          if (rsp.granted[s]) begin
            limit_grant_at[a][rsp.txn][s] = cycle;
            limit_grant_stalls[a][rsp.txn][s] = limit_srsp_stalls[a];
          end
      end else if (rsp.op == BKH_RSP_WB_ACK && int'(rsp.txn) < WB_IDS && limit_wb_open[a][rsp.txn] != 0) begin
        start = limit_wb_open[a][rsp.txn] > limit_released ? limit_wb_open[a][rsp.txn] : limit_released;
        latency = cycle - start;
        if (latency > limit_worst_writeback) limit_worst_writeback = latency;
        if (latency > limit_bound) begin
          limit_late++;
          expect_that(0, $sformatf("agent %0d write-back id %0d acknowledged %0d cycles after its first flit, bound %0d",
                                   a, rsp.txn, latency, limit_bound));
        end
        limit_wb_open[a][rsp.txn] = 0;
      end
    end

    // the bench's own snoop and acknowledge latencies, without the cycles bk_home holds agt_srsp_ready low
    if (agt_snp_valid[a] && agt_snp_ready[a]) begin
      limit_snoop_at[a][snoop.id] = cycle;
      limit_snoop_stalls[a][snoop.id] = limit_srsp_stalls[a];
    end
    if (agt_srsp_valid[a] && agt_srsp_ready[a] && srsp.last) begin
      if (srsp.op == BKH_SRSP_SNOOP && limit_snoop_at[a][srsp.id] != 0) begin
        latency = cycle - limit_snoop_at[a][srsp.id] - (limit_srsp_stalls[a] - limit_snoop_stalls[a][srsp.id]);
        if (latency > limit_worst_snoop) limit_worst_snoop = latency;
        limit_snoop_at[a][srsp.id] = 0;
      end
      if (srsp.op == BKH_SRSP_COMPACK && int'(srsp.id) < MSHRS) begin
        for (int s = 0; s < 4; s++)
          if (srsp.mask[s] && limit_grant_at[a][srsp.id][s] != 0) begin
            latency = cycle - limit_grant_at[a][srsp.id][s] - (limit_srsp_stalls[a] - limit_grant_stalls[a][srsp.id][s]);
            if (latency > limit_worst_ack) limit_worst_ack = latency;
            limit_grant_at[a][srsp.id][s] = 0;
          end
        limit_ack_at[a][srsp.id] = cycle;
      end
    end
  endfunction

  // an acknowledge still holds its entry in its own cycle, so it is taken off after the count
  function automatic void limit_acks(input int a);
    bk_home_srsp_flit_t srsp = agt_srsp[a];
    if (agt_srsp_valid[a] && agt_srsp_ready[a] && srsp.last && srsp.op == BKH_SRSP_COMPACK &&
        int'(srsp.id) < MSHRS && limit_unacked[a][srsp.id] != 0) begin
      limit_unacked[a][srsp.id] &= ~srsp.mask;
      if (limit_unacked[a][srsp.id] == 0) limit_records--;
    end
    if (agt_srsp_valid[a] && agt_srsp_ready[a] && srsp.last && srsp.op == BKH_SRSP_COMPACK &&
        int'(srsp.id) < MSHRS && limit_open[a][srsp.id] != 0) begin
      limit_open[a][srsp.id] &= ~srsp.mask;
      if (limit_open[a][srsp.id] == 0) limit_open_records--;
    end
  endfunction

  // AXI ids come from pools of axi_reads and axi_writes, freed by the last R beat and by the B
  function automatic void limit_memory();
    if (axi_r_valid && axi_r_ready && axi_r.last) begin
      if (limit_read_live[axi_r.id] && cycle - limit_read_at[axi_r.id] > limit_worst_memory)
        limit_worst_memory = cycle - limit_read_at[axi_r.id];
      limit_read_live[axi_r.id] = 0;
    end
    if (axi_b_valid && axi_b_ready) begin
      if (limit_write_live[axi_b.id] && cycle - limit_write_at[axi_b.id] > limit_worst_memory)
        limit_worst_memory = cycle - limit_write_at[axi_b.id];
      limit_write_live[axi_b.id] = 0;
    end
    if (axi_ar_valid && axi_ar_ready) begin
      if (int'(axi_ar.id) >= CFG.axi_reads || limit_read_live[axi_ar.id])
        limit_fault($sformatf("AR of line %h with id %0d, %s (Device memory)", axi_ar.addr[BKH_ADDR_W-1:8], axi_ar.id,
                              limit_read_live[axi_ar.id] ? "whose last R beat has not come" :
                              $sformatf("outside the pool of %0d", CFG.axi_reads)));
      limit_read_live[axi_ar.id] = 1;
      limit_read_at[axi_ar.id] = cycle;
    end
    if (axi_aw_valid && axi_aw_ready) begin
      if (int'(axi_aw.id) >= CFG.axi_writes || limit_write_live[axi_aw.id])
        limit_fault($sformatf("AW of line %h with id %0d, %s (Device memory)", axi_aw.addr[BKH_ADDR_W-1:8], axi_aw.id,
                              limit_write_live[axi_aw.id] ? "whose B has not come" :
                              $sformatf("outside the pool of %0d", CFG.axi_writes)));
      limit_write_live[axi_aw.id] = 1;
      limit_write_at[axi_aw.id] = cycle;
    end
  endfunction

  always @(posedge clk) begin
    limit_since_reset = rst_n ? limit_since_reset + 1 : 0;
    if (limit_watch && rst_n && limit_since_reset > CFG.init_cycles + 4) begin
      for (int a = 0; a < AGENTS; a++) limit_sample(a);
      limit_watched++;
      limit_open_sum += limit_open_records;
      if (limit_records > limit_records_worst) limit_records_worst = limit_records;
      for (int a = 0; a < AGENTS; a++)
        if (agt_rsp_valid[a] && !agt_rsp_ready[a] && knobs[a].rsp_stall == 100) begin
          limit_held_grant++;
          break;
        end
      if (limit_records > CFG.txns) limit_fault($sformatf("%0d records granted and not acknowledged, each holding one of the %0d transaction entries (Parameters)",
                                                          limit_records, CFG.txns));
      for (int a = 0; a < AGENTS; a++) limit_acks(a);
      limit_memory();
    end
  end

  // the completion bound of the specification with the bench's latencies and open requests
  function automatic longint limit_bound_for(input longint open_per_agent, input longint snoop_latency,
                                             input longint memory_latency, input longint ack_latency);
    longint requests = longint'(AGENTS) * open_per_agent;
    longint snoop_rounds = (4 * longint'(CFG.txns + CFG.evicts) + CFG.snoops - 1) / CFG.snoops;
    longint read_rounds = (4 * longint'(CFG.txns) + CFG.axi_reads - 1) / CFG.axi_reads;
    longint write_rounds = (4 * longint'(CFG.txns + CFG.evicts + CFG.wbs) + CFG.axi_writes - 1) / CFG.axi_writes;
    longint memory_rounds = read_rounds > write_rounds ? read_rounds : write_rounds;
    longint flit_wait = 4 * longint'(AGENTS);
    longint unit = 64 + snoop_rounds * (snoop_latency + 16 * flit_wait) + 2 * memory_rounds * memory_latency +
        ack_latency + flit_wait;
    longint waits = (4 * requests + CFG.txns - 1) / CFG.txns + (requests + CFG.evicts - 1) / CFG.evicts +
        (4 * requests + CFG.sf_ways - 1) / CFG.sf_ways + AGENTS + 2;
    return waits * unit + 1000;
  endfunction

  function automatic void limit_release();
    limit_released = cycle;
    bkh_ref_release(cycle);
  endfunction

  function automatic bit limit_setup();
    longint table_bound = limit_bound_for(8, 64, 160, 32);
    expect_that(CFG == BKH_CFG_SMALL, "the test needs BKH_CFG_SMALL");
    if (CFG != BKH_CFG_SMALL) return 0;
    // the derivation gives the table's figure of the Completion bound for O = 8
    expect_that(table_bound == 481244, $sformatf("completion bound %0d for O = 8, the specification gives 481,244",
                                                 table_bound));
    limit_bound = limit_bound_for(LIMIT_OPEN, LIMIT_SNOOP_LATENCY, LIMIT_MEMORY_LATENCY, LIMIT_ACK_LATENCY);
    bkh_ref_set_bound(limit_bound);
    limit_release();
    limit_watch = 1;
    return 1;
  endfunction

  function automatic void limit_report(input bit check_latencies);
    figure({test_name, "_bound"}, real'(limit_bound));
    figure({test_name, "_worst_latency"}, real'(bkh_ref_stat("worst_latency")));
    figure({test_name, "_worst_writeback"}, real'(limit_worst_writeback));
    figure({test_name, "_worst_req_wait"}, real'(limit_worst[LIMIT_REQ]));
    figure({test_name, "_worst_srsp_wait"}, real'(limit_worst[LIMIT_SRSP]));
    figure({test_name, "_worst_writeback_header_wait"}, real'(limit_worst_header));
    figure({test_name, "_writeback_header_wait_cycles"}, real'(limit_header_cycles));
    figure({test_name, "_most_open_records"}, real'(limit_records_worst));
    figure({test_name, "_mean_requests_open"}, real'(limit_open_sum) / real'(limit_watched));
    figure({test_name, "_cycles_with_held_grant"}, real'(limit_held_grant) / real'(limit_watched));
    for (int channel = 0; channel < 2; channel++)
      if (limit_worst[channel] > 0) $display("%s: longest: %s", test_name, limit_worst_what[channel]);
    figure({test_name, "_writeback_second_flits_checked"}, real'(limit_second_checked));
    if (limit_worst_header > 0) $display("%s: longest under a write-back's second flit while room may lack: %s", test_name,
                                         limit_worst_header_what);
    figure({test_name, "_bench_snoop_latency"}, real'(limit_worst_snoop));
    figure({test_name, "_bench_ack_latency"}, real'(limit_worst_ack));
    figure({test_name, "_bench_memory_latency"}, real'(limit_worst_memory));
    if (check_latencies) expect_that(limit_worst_snoop <= LIMIT_SNOOP_LATENCY && limit_worst_ack <= LIMIT_ACK_LATENCY &&
                limit_worst_memory <= LIMIT_MEMORY_LATENCY,
                $sformatf("the bench's latencies (snoop %0d, acknowledge %0d, memory %0d) exceed what the bound assumes (%0d, %0d, %0d)",
                          limit_worst_snoop, limit_worst_ack, limit_worst_memory, LIMIT_SNOOP_LATENCY,
                          LIMIT_ACK_LATENCY, LIMIT_MEMORY_LATENCY));
  endfunction

  // random holds of an agent's response and snoop channels; the bound counts from the end of the last
  int limit_holds;
  longint full_evictions;
  int limit_hold_count[3];

  task automatic full_hold(input int agent, input longint stop_at);
    while (cycle + 1500 < stop_at) begin
      int mode;
      int length;
      repeat ($urandom_range(1200, 200)) @(posedge clk);
      mode = $urandom_range(2);
      length = $urandom_range(500, 100);
      @(negedge clk);
      knobs[agent].rsp_stall = mode != 1 ? 100 : 0;
      knobs[agent].snp_stall = mode != 0 ? 100 : 0;
      limit_holds++;
      limit_room_short = 1;
      limit_hold_count[mode]++;
      repeat (length) @(posedge clk);
      @(negedge clk);
      knobs[agent].rsp_stall = 0;
      knobs[agent].snp_stall = 0;
      limit_holds--;
      if (limit_holds == 0) begin
        // the grants that waited drain well within 500 cycles, after which room is back
        limit_release();
        limit_room_short = 0;
        limit_room_until = cycle + 500;
      end
    end
  endtask

  // Every agent runs random traffic over 48 lines, three to a filter set of two ways, so that
  // most misses evict a line and most read-owns and upgrades snoop a dirty owner. Each
  // agent keeps up to eight requests and write-backs open, which keeps the eight transaction
  // entries taken, and holds its response channel, its snoop channel or both for 100 to 500
  // cycles at random, so that snoop and read data wait in the data buffer for its grants.
  task automatic test_small_full(input int cycles);
    longint stop_at;
    bit done;
    if (!limit_setup()) return;
    mem_knobs.read_min = 20;
    mem_knobs.read_max = 60;
    mem_knobs.write_min = 40;
    mem_knobs.write_max = 120;
    for (int a = 0; a < AGENTS; a++) begin
      random_agent(a, 8192, 48, 100);
      knobs[a].weight_rd_shared = 2;
      knobs[a].weight_rd_own = 4;
      knobs[a].weight_upgrade = 1;
      knobs[a].weight_writeback = 6;
      knobs[a].weight_drop = 1;
      knobs[a].max_outstanding = LIMIT_OPEN;
      knobs[a].ack_delay = 30;
      knobs[a].snoop_delay = 30;
      knobs[a].victim_delay = 30;
    end
    stop_at = cycle + cycles;
    for (int a = 0; a < AGENTS; a++) begin
      automatic int holder = a;
      fork
        full_hold(holder, stop_at);
      join_none
    end
    while (cycle < stop_at || limit_holds != 0) @(posedge clk);
    for (int a = 0; a < AGENTS; a++) knobs[a].enable = 0;
    wait_all_quiet(40000, done);
    expect_that(done, $sformatf("requests still open 40000 cycles after the traffic stopped, busy agents%s",
                                busy_agents()));
    if (!done) finish_stuck();
    limit_report(1);
    $display("%s: %0d holds of agt_rsp_ready, %0d of agt_snp_ready, %0d of both", test_name, limit_hold_count[0],
             limit_hold_count[1], limit_hold_count[2]);
    figure({test_name, "_requests"}, real'(bkh_ref_stat("requests")));
    figure({test_name, "_snoops"}, real'(bkh_ref_stat("snoops")));
    figure({test_name, "_writebacks"}, real'(bkh_ref_stat("writebacks")));
    read_counter(5, full_evictions);
    figure({test_name, "_back_invalidations"}, real'(full_evictions));
    expect_that(bkh_ref_stat("requests") > 1000 && bkh_ref_stat("snoops") > 500 && bkh_ref_stat("writebacks") > 150 &&
                full_evictions > 150,
                $sformatf("only %0d requests, %0d snoops, %0d write-backs and %0d back-invalidations",
                          bkh_ref_stat("requests"), bkh_ref_stat("snoops"), bkh_ref_stat("writebacks"),
                          full_evictions));
    // more requests open than twice the transaction entries, and a held grant with its data in the buffer
    // for a tenth of the run
    expect_that(limit_open_sum >= 2 * longint'(CFG.txns) * limit_watched && limit_held_grant * 10 >= limit_watched,
                $sformatf("%0.1f requests open on average against %0d transaction entries, and a grant waited on a held channel in %0d of %0d cycles",
                          real'(limit_open_sum) / real'(limit_watched), CFG.txns, limit_held_grant, limit_watched));
  endtask

  // directed rounds

  function automatic logic [BKH_LINE_W-1:0] edge_line(input int index);
    return window_line(20480 + index);
  endfunction

  // the two events of a round, the second offset cycles after the first, or before it when negative
  task automatic edge_pair(input int offset, input int first_kind, input int first_agent, input int first_value,
                           input int second_kind, input int second_agent, input int second_value);
    fork
      begin
        repeat (offset < 0 ? -offset : 0) @(negedge clk);
        edge_event(first_kind, first_agent, first_value);
      end
      begin
        repeat (offset > 0 ? offset : 0) @(negedge clk);
        edge_event(second_kind, second_agent, second_value);
      end
    join
  endtask

  localparam int EDGE_ACK = 0;
  localparam int EDGE_REQUEST = 1;
  localparam int EDGE_ONE_B = 2;
  localparam int EDGE_RSP_READY = 3;
  localparam int EDGE_SNP_READY = 4;

  task automatic edge_event(input int kind, input int agent, input int value);
    case (kind)
      EDGE_ACK: begin
        knobs[agent].ack_pass_txn = value;
        knobs[agent].ack_pass_count = 1;
      end
      EDGE_REQUEST: knobs[agent].req_hold = 0;
      EDGE_ONE_B: begin
        mem_knobs.b_stall = 0;
        @(negedge clk) mem_knobs.b_stall = 100;
      end
      EDGE_RSP_READY: knobs[agent].rsp_stall = 0;
      default: knobs[agent].snp_stall = 0;
    endcase
  endtask

  longint edge_worst_grant;

  // one sector transaction that waits for no id: the pipe and response time, one snoop with its
  // flit waits, two memory accesses and one flit wait of the Completion bound's U
  function automatic int edge_budget();
    return 64 + (2 * knobs[0].snoop_delay + 16) + 16 * 4 * AGENTS + 2 * mem_knobs.read_max + 4 * AGENTS;
  endfunction

  task automatic edge_wait_grant(input string what, input int agent, input int txn, input logic [3:0] mask,
                                 input int ack_agent, input int ack_txn, output bit ok);
    logic [3:0] granted;
    longint start;
    wait_granted(agent, txn, mask, edge_budget() + 5000, granted);
    ok = granted == mask;
    expect_that(ok, $sformatf("%s: agent %0d txn %0d granted %b of %b, busy agents%s", what, agent, txn, granted,
                              mask, busy_agents()));
    if (!ok) return;
    start = limit_req_at[agent][txn] > limit_ack_at[ack_agent][ack_txn] ? limit_req_at[agent][txn] :
        limit_ack_at[ack_agent][ack_txn];
    if (cycle - start > edge_worst_grant) edge_worst_grant = cycle - start;
    expect_that(cycle - start <= edge_budget(),
                $sformatf("%s: agent %0d txn %0d granted %0d cycles after the later of its request and the acknowledge, budget %0d",
                          what, agent, txn, cycle - start, edge_budget()));
  endtask

  typedef struct {
    int agent;
    int txn;
    int line;
  } edge_record_t;

  // The eight transaction entries are held by granted reads whose acknowledges wait. Each round
  // lets the oldest acknowledge go and puts a new request on another agent's channel, offset
  // -6 to 6 cycles from it: a read of a new line, which needs the freed entry, a read of the
  // acknowledged sector itself, which also waits on the sector, and a read under the same
  // agent's txn, reused the cycle after its acknowledge or later.
  task automatic edge_entries(output bit ok);
    edge_record_t open_records[$];
    int next_txn[AGENTS_MAX];
    int next_line = 0;
    logic [3:0] granted;
    ok = 1;
    for (int a = 0; a < AGENTS; a++) begin
      knobs[a].ack_hold = 1;
      knobs[a].ack_pass_count = 0;
      knobs[a].ack_delay = 0;
      knobs[a].snoop_delay = 8;
      next_txn[a] = 0;
    end
    for (int i = 0; i < CFG.txns; i++) begin
      order_txn(0, edge_line(next_line), 4'b0001, BKH_REQ_RD_SHARED, next_txn[0]);
      wait_granted(0, next_txn[0], 4'b0001, 2000, granted);
      expect_that(granted == 4'b0001, $sformatf("entries: read %0d of %0d not granted while %0d entries are open", i + 1,
                                                CFG.txns, i));
      if (granted != 4'b0001) begin
        ok = 0;
        return;
      end
      open_records.push_back('{agent: 0, txn: next_txn[0], line: next_line});
      next_txn[0]++;
      next_line++;
    end
    order_txn(1, edge_line(next_line), 4'b0001, BKH_REQ_RD_SHARED, next_txn[1]);
    wait_granted(1, next_txn[1], 4'b0001, 400, granted);
    expect_that(granted == 0, $sformatf("entries: a ninth read granted while the %0d transaction entries wait for acknowledges",
                                        CFG.txns));
    edge_pair(0, EDGE_ACK, open_records[0].agent, open_records[0].txn, EDGE_REQUEST, 1, 0);
    edge_wait_grant("entries: the read that waited for an entry", 1, next_txn[1], 4'b0001, open_records[0].agent,
                    open_records[0].txn, ok);
    if (!ok) return;
    void'(open_records.pop_front());
    open_records.push_back('{agent: 1, txn: next_txn[1], line: next_line});
    next_txn[1]++;
    next_line++;

    for (int variant = 0; variant < 3; variant++)
      for (int offset = variant == 2 ? 0 : -6; offset <= 6; offset++) begin
        edge_record_t oldest = open_records.pop_front();
        int agent = (oldest.agent + 1 + (offset & 1)) % AGENTS;
        int line = variant == 1 ? oldest.line : next_line;
        int txn;
        string what;
        if (variant == 2) agent = oldest.agent;
        txn = variant == 2 ? oldest.txn : next_txn[agent];
        what = $sformatf("entries: %s by agent %0d, %0d cycles after agent %0d's acknowledge of txn %0d",
                         variant == 0 ? "read of a new line" : variant == 1 ? "read of the acknowledged sector" :
                         "read under the acknowledged txn", agent, offset, oldest.agent, oldest.txn);
        if (variant == 2 && offset == 0) begin
          // the agent sends it as soon as its acknowledge is taken
          edge_event(EDGE_ACK, oldest.agent, oldest.txn);
          order_txn(agent, edge_line(line), 4'b0001, BKH_REQ_RD_SHARED, txn);
        end else begin
          @(negedge clk) knobs[agent].req_hold = 1;
          if (variant == 2) begin
            edge_event(EDGE_ACK, oldest.agent, oldest.txn);
            order_txn(agent, edge_line(line), 4'b0001, BKH_REQ_RD_SHARED, txn);
            while (commands[agent].size() != 0) @(negedge clk);
            repeat (offset - 1) @(negedge clk);
            edge_event(EDGE_REQUEST, agent, 0);
          end else begin
            order_txn(agent, edge_line(line), 4'b0001, BKH_REQ_RD_SHARED, txn);
            repeat (4) @(negedge clk);
            expect_that(commands[agent].size() == 0 && !agt_req_valid[agent], {what, ": the request was not held back"});
            edge_pair(offset, EDGE_ACK, oldest.agent, oldest.txn, EDGE_REQUEST, agent, 0);
          end
        end
        edge_wait_grant(what, agent, txn, 4'b0001, oldest.agent, oldest.txn, ok);
        if (!ok) return;
        open_records.push_back('{agent: agent, txn: txn, line: line});
        if (variant != 2) next_txn[agent]++;
        if (variant != 1) next_line++;
      end

    @(negedge clk);
    for (int a = 0; a < AGENTS; a++) knobs[a].ack_hold = 0;
    wait_all_quiet(20000, ok);
    expect_that(ok, $sformatf("entries: work open after the acknowledges went, busy agents%s", busy_agents()));
    figure({test_name, "_entries_worst_grant"}, real'(edge_worst_grant));
  endtask

  // Both ways of a set are held by reads whose acknowledges wait, and three reads of other lines
  // of the set from the three agents wait for a way, 20 cycles apart. Each round lets the oldest
  // acknowledge go -4 to 4 cycles from a fourth waiter joining, so that the way waiters gain one
  // and lose one in the same cycle. A freed way goes to the oldest waiter, so the waiters must be
  // granted in their order, one for each acknowledge.
  task automatic edge_ways(output bit ok);
    ok = 1;
    for (int a = 0; a < AGENTS; a++) begin
      knobs[a].ack_hold = 1;
      knobs[a].ack_pass_count = 0;
      knobs[a].ack_delay = 0;
      knobs[a].snoop_delay = 8;
    end
    for (int offset = -4; offset <= 4 && ok; offset++) begin
      int set = offset + 4;
      int agents[6] = '{0, 1, 2, 0, 1, 2};
      int txns[6];
      logic [3:0] granted;
      string what = $sformatf("ways: set %0d, a fourth way waiter %0d cycles after the first acknowledge", set, offset);
      for (int k = 0; k < 6; k++) txns[k] = 8 * set + k;

      // both ways taken, then three waiters
      for (int k = 0; k < 2; k++) begin
        order_txn(agents[k], edge_line(4096 + 256 * set + 16 * k + set), 4'b0001, BKH_REQ_RD_SHARED, txns[k]);
        wait_granted(agents[k], txns[k], 4'b0001, 2000, granted);
        expect_that(granted == 4'b0001, $sformatf("%s: the read of line %0d not granted", what, k));
        if (granted != 4'b0001) begin
          ok = 0;
          return;
        end
      end
      for (int k = 2; k < 5; k++) begin
        order_txn(agents[k], edge_line(4096 + 256 * set + 16 * k + set), 4'b0001, BKH_REQ_RD_SHARED, txns[k]);
        repeat (20) @(posedge clk);
      end
      @(negedge clk) knobs[agents[5]].req_hold = 1;
      order_txn(agents[5], edge_line(4096 + 256 * set + 80 + set), 4'b0001, BKH_REQ_RD_SHARED, txns[5]);
      repeat (200) @(posedge clk);
      for (int k = 2; k < 5; k++)
        expect_that(limit_unacked[agents[k]][txns[k]] == 0,
                    $sformatf("%s: waiter %0d granted while both ways of its set hold open reads", what, k - 1));

      // each acknowledge frees a way for the oldest waiter alone
      for (int k = 2; k < 6; k++) begin
        if (k == 2) edge_pair(offset, EDGE_ACK, agents[0], txns[0], EDGE_REQUEST, agents[5], 0);
        else edge_event(EDGE_ACK, agents[k - 2], txns[k - 2]);
        edge_wait_grant($sformatf("%s: waiter %0d", what, k - 1), agents[k], txns[k], 4'b0001, agents[k - 2],
                        txns[k - 2], ok);
        if (!ok) return;
        repeat (100) @(posedge clk);
        for (int later = k + 1; later < 6; later++)
          expect_that(limit_unacked[agents[later]][txns[later]] == 0,
                      $sformatf("%s: waiter %0d granted with waiter %0d's way, before its turn", what, later - 1, k - 1));
      end
      @(negedge clk);
      for (int k = 4; k < 6; k++) edge_event(EDGE_ACK, agents[k], txns[k]);
      repeat (100) @(posedge clk);
    end
    @(negedge clk);
    for (int a = 0; a < AGENTS; a++) knobs[a].ack_hold = 0;
    wait_all_quiet(20000, ok);
    expect_that(ok, $sformatf("ways: work open after the acknowledges went, busy agents%s", busy_agents()));
  endtask

  // Agent 0 holds sector 0 of a line, granted and unacknowledged, and agent 1's read of it waits
  // on the sector. Agent 0's acknowledge goes, and agent 2's read of the sector arrives -2 to 12
  // cycles after it, first in its queue. Agent 1 must be granted first and agent 2 only after
  // agent 1's acknowledge, each once.
  task automatic edge_sector(output bit ok);
    ok = 1;
    for (int a = 0; a < AGENTS; a++) begin
      knobs[a].ack_hold = 1;
      knobs[a].ack_pass_count = 0;
      knobs[a].ack_delay = 0;
      knobs[a].snoop_delay = 8;
    end
    for (int offset = -2; offset <= 12 && ok; offset++) begin
      logic [BKH_LINE_W-1:0] line = edge_line(8192 + 17 * (offset + 2));
      int txn = 80 + offset + 2;
      logic [3:0] granted;
      string what = $sformatf("sector: agent 2's read %0d cycles after agent 0's acknowledge", offset);

      order_txn(0, line, 4'b0001, BKH_REQ_RD_SHARED, txn);
      wait_granted(0, txn, 4'b0001, 2000, granted);
      expect_that(granted == 4'b0001, $sformatf("%s: agent 0's read not granted", what));
      if (granted != 4'b0001) begin
        ok = 0;
        return;
      end
      order_txn(1, line, 4'b0001, BKH_REQ_RD_SHARED, txn);
      @(negedge clk) knobs[2].req_hold = 1;
      order_txn(2, line, 4'b0001, BKH_REQ_RD_SHARED, txn);
      repeat (100) @(posedge clk);
      expect_that(limit_unacked[1][txn] == 0, $sformatf("%s: agent 1 granted while agent 0 holds the sector", what));

      edge_pair(offset, EDGE_ACK, 0, txn, EDGE_REQUEST, 2, 0);
      edge_wait_grant({what, ": agent 1's read"}, 1, txn, 4'b0001, 0, txn, ok);
      if (!ok) return;
      repeat (150) @(posedge clk);
      expect_that(limit_unacked[2][txn] == 0, $sformatf("%s: agent 2 granted before agent 1's acknowledge", what));
      @(negedge clk) edge_event(EDGE_ACK, 1, txn);
      edge_wait_grant({what, ": agent 2's read"}, 2, txn, 4'b0001, 1, txn, ok);
      if (!ok) return;
      @(negedge clk) edge_event(EDGE_ACK, 2, txn);
      repeat (50) @(posedge clk);
    end
    @(negedge clk);
    for (int a = 0; a < AGENTS; a++) knobs[a].ack_hold = 0;
    wait_all_quiet(20000, ok);
    expect_that(ok, $sformatf("sector: work open after the acknowledges went, busy agents%s", busy_agents()));
  endtask

  // Every B is held, and write-backs of whole lines go one at a time until one waits for
  // data-buffer room. Then each round lets one B through and puts another write-back on its
  // channel -4 to 8 cycles from it, so that the room of the written line is freed in the cycle
  // that a waiting write-back takes it. Afterwards other agents read every line written back.
  task automatic edge_writebacks(output bit ok);
    logic [BKH_LINE_W-1:0] owned[AGENTS_MAX][$];
    logic [BKH_LINE_W-1:0] written[$];
    int turn = 0;
    int sent = 0;
    bit refused = 0;
    int per_agent = 8;
    ok = 1;
    for (int a = 0; a < AGENTS; a++) begin
      knobs[a].victim_delay = 0;
      for (int i = 0; i < per_agent; i++) begin
        logic [BKH_LINE_W-1:0] line = edge_line(256 + per_agent * a + i);
        order(a, CMD_REQUEST, line, 4'hf, BKH_REQ_RD_OWN);
        owned[a].push_back(line);
      end
    end
    wait_all_quiet(20000, ok);
    expect_that(ok, $sformatf("write-backs: read-owns not done, busy agents%s", busy_agents()));
    if (!ok) return;

    mem_knobs.b_stall = 100;
    while (!refused && sent < AGENTS * per_agent) begin
      int agent = turn % AGENTS;
      int waited = 0;
      logic [BKH_LINE_W-1:0] line = owned[agent].pop_front();
      turn++;
      order(agent, CMD_WRITEBACK, line, 4'hf);
      written.push_back(line);
      sent++;
      while (!(agt_req_valid[agent] && agt_req[agent].op == BKH_REQ_WRITEBACK && agt_req[agent].line == line) &&
             waited < 100) begin
        @(posedge clk);
        waited++;
      end
      waited = 0;
      while (!(agt_req_valid[agent] && agt_req_ready[agent] && agt_req[agent].line == line) && waited < 200) begin
        @(posedge clk);
        waited++;
      end
      refused = waited >= 200;
      repeat (20) @(posedge clk);
    end
    figure({test_name, "_writebacks_to_fill"}, real'(sent));
    expect_that(refused, $sformatf("write-backs: %0d whole-line write-backs with no B and none waited for data-buffer room",
                                   sent));

    for (int offset = -4; offset <= 8 && refused; offset++) begin
      int agent = turn % AGENTS;
      logic [BKH_LINE_W-1:0] line;
      turn++;
      if (owned[agent].size() == 0) break;
      line = owned[agent].pop_front();
      @(negedge clk) knobs[agent].req_hold = 1;
      order(agent, CMD_WRITEBACK, line, 4'hf);
      written.push_back(line);
      repeat (4) @(negedge clk);
      edge_pair(offset, EDGE_ONE_B, 0, 0, EDGE_REQUEST, agent, 0);
      repeat (300) @(posedge clk);
    end

    @(negedge clk);
    mem_knobs.b_stall = 0;
    for (int a = 0; a < AGENTS; a++) knobs[a].req_hold = 0;
    wait_all_quiet(20000, ok);
    expect_that(ok, $sformatf("write-backs: work open after the B went, busy agents%s", busy_agents()));
    if (!ok) return;
    limit_release();
    foreach (written[i]) order((i + 1) % AGENTS, CMD_REQUEST, written[i], 4'hf, BKH_REQ_RD_SHARED);
    for (int a = 0; a < AGENTS; a++)
      foreach (owned[a][i]) order((a + 2) % AGENTS, CMD_REQUEST, owned[a][i], 4'hf, BKH_REQ_RD_OWN);
    wait_all_quiet(20000, ok);
    expect_that(ok, $sformatf("write-backs: reads of the written lines not done, busy agents%s", busy_agents()));
  endtask

  int edge_rounds_full;

  // write-backs of agent's lines, one at a time, until one waits for data-buffer room
  task automatic edge_fill(input string what, input int agent, inout logic [BKH_LINE_W-1:0] lines[$],
                           output bit refused);
    refused = 0;
    while (!refused && lines.size() != 0) begin
      logic [BKH_LINE_W-1:0] line = lines.pop_front();
      int waited = 0;
      order(agent, CMD_WRITEBACK, line, 4'hf);
      while (!(agt_req_valid[agent] && agt_req[agent].op == BKH_REQ_WRITEBACK && agt_req[agent].line == line) &&
             waited < 100) begin
        @(posedge clk);
        waited++;
      end
      waited = 0;
      while (!(agt_req_valid[agent] && agt_req_ready[agent] && agt_req[agent].line == line) && waited < 200) begin
        @(posedge clk);
        waited++;
      end
      refused = waited >= 200;
      repeat (20) @(posedge clk);
    end
    expect_that(refused, $sformatf("%s: no write-back waited for data-buffer room", what));
  endtask

  // Agents 0 and 2 hold agt_rsp_ready with the snoop data of two whole lines each owed, and
  // agent 2 also holds agt_snp_ready with two snoops of whole lines owed for agent 1, whose room
  // is reserved. With every B held, agent 1's write-backs then fill the rest of the buffer until
  // one waits. Agent 2 takes the snoops and answers with data into the full buffer, and agent 0
  // raises agt_rsp_ready -6 to 6 cycles from it, so that its grants free the room that the
  // write-back waits for.
  task automatic edge_snoop_data(output bit ok);
    ok = 1;
    for (int a = 0; a < AGENTS; a++) begin
      knobs[a].snoop_delay = 0;
      knobs[a].victim_delay = 0;
    end
    for (int offset = -6; offset <= 6; offset++) begin
      int base = 1024 + 16 * (offset + 6);
      logic [BKH_LINE_W-1:0] held_by_one[4];
      logic [BKH_LINE_W-1:0] held_by_two[2];
      logic [BKH_LINE_W-1:0] spare[$];
      logic [BKH_LINE_W-1:0] written[$];
      bit refused;
      string what = $sformatf("snoop data: agent 2's answers %0d cycles before agent 0 raises agt_rsp_ready", offset);
      for (int i = 0; i < 4; i++) held_by_one[i] = edge_line(base + i);
      for (int i = 0; i < 2; i++) held_by_two[i] = edge_line(base + 4 + i);
      for (int i = 0; i < 8; i++) spare.push_back(edge_line(base + 6 + i));

      foreach (held_by_one[i]) order(1, CMD_REQUEST, held_by_one[i], 4'hf, BKH_REQ_RD_OWN);
      foreach (spare[i]) order(1, CMD_REQUEST, spare[i], 4'hf, BKH_REQ_RD_OWN);
      foreach (held_by_two[i]) order(2, CMD_REQUEST, held_by_two[i], 4'hf, BKH_REQ_RD_OWN);
      wait_all_quiet(20000, ok);
      expect_that(ok, $sformatf("%s: read-owns not done, busy agents%s", what, busy_agents()));
      if (!ok) return;
      written = spare;

      @(negedge clk);
      knobs[0].rsp_stall = 100;
      knobs[2].rsp_stall = 100;
      knobs[2].snp_stall = 100;
      for (int i = 0; i < 2; i++) order(0, CMD_REQUEST, held_by_one[i], 4'hf, BKH_REQ_RD_OWN);
      for (int i = 2; i < 4; i++) order(2, CMD_REQUEST, held_by_one[i], 4'hf, BKH_REQ_RD_OWN);
      repeat (300) @(posedge clk);
      foreach (held_by_two[i]) order(1, CMD_REQUEST, held_by_two[i], 4'hf, BKH_REQ_RD_OWN);
      repeat (300) @(posedge clk);
      mem_knobs.b_stall = 100;
      edge_fill(what, 1, spare, refused);
      expect_that(agt_snp_valid[2] && agt_rsp_valid[0],
                  $sformatf("%s: agent 2 had %s snoop and agent 0 %s grant waiting before the release", what,
                            agt_snp_valid[2] ? "a" : "no", agt_rsp_valid[0] ? "a" : "no"));
      if (refused) edge_rounds_full++;

      @(negedge clk);
      edge_pair(offset, EDGE_SNP_READY, 2, 0, EDGE_RSP_READY, 0, 0);
      repeat (200) @(posedge clk);
      @(negedge clk);
      knobs[2].rsp_stall = 0;
      mem_knobs.b_stall = 0;
      wait_all_quiet(20000, ok);
      expect_that(ok, $sformatf("%s: work open after every ready went high, busy agents%s", what, busy_agents()));
      if (!ok) return;
      limit_release();

      // the lines go back, so the next round starts with an empty filter; the ones written back
      // are read by agent 0 first, against the data the write-backs carried
      written = written[0:written.size()-spare.size()-1];
      foreach (written[i]) order(0, CMD_REQUEST, written[i], 4'hf, BKH_REQ_RD_SHARED);
      foreach (spare[i]) order(1, CMD_WRITEBACK, spare[i], 4'hf);
      for (int i = 0; i < 2; i++) order(0, CMD_WRITEBACK, held_by_one[i], 4'hf);
      for (int i = 2; i < 4; i++) order(2, CMD_WRITEBACK, held_by_one[i], 4'hf);
      foreach (held_by_two[i]) order(1, CMD_WRITEBACK, held_by_two[i], 4'hf);
      wait_all_quiet(20000, ok);
      expect_that(ok, $sformatf("%s: write-backs not done, busy agents%s", what, busy_agents()));
      if (!ok) return;
      foreach (written[i]) order(0, CMD_DROP, written[i], 4'hf);
    end
    figure({test_name, "_rounds_full"}, real'(edge_rounds_full));
  endtask


  task automatic test_small_edges();
    bit ok;
    if (!limit_setup()) return;
    mem_knobs.read_min = 20;
    mem_knobs.read_max = 40;
    mem_knobs.write_min = 20;
    mem_knobs.write_max = 60;
    edge_entries(ok);
    if (!ok) finish_stuck();
    limit_release();
    edge_ways(ok);
    if (!ok) finish_stuck();
    limit_release();
    edge_sector(ok);
    if (!ok) finish_stuck();
    limit_release();
    limit_room_short = 1;
    edge_writebacks(ok);
    if (!ok) finish_stuck();
    limit_release();
    edge_snoop_data(ok);
    if (!ok) finish_stuck();
    limit_room_short = 0;
    // the rounds hold acknowledges and B on purpose, so the bench's latencies are only reported
    limit_report(0);
  endtask
