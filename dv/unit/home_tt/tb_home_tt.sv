module tb_home_tt;
  import bk_home_pkg::*;

  localparam bk_home_cfg_t CFG = BKH_CFG_SMALL;
  localparam int AGENTS = CFG.agents;
  localparam int TXNS = CFG.txns;
  localparam int EVICTS = CFG.evicts;
  localparam int WBS = CFG.wbs;
  localparam int SLOTS = CFG.db_slots;
  localparam int READ_LATENCY = 12;
  localparam int WRITE_LATENCY = 9;
  localparam int TIMEOUT = 2000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   errors = 0;
  int   cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // design
  logic [BKH_LINE_W-1:0] match_line;
  bkh_match_t match;
  logic cmd_valid;
  bkh_dir_cmd_t cmd;
  logic [BKH_ENTRY_W-1:0] free_txns;
  logic [BKH_ENTRY_W-1:0] free_evicts;
  logic [BKH_ENTRY_W-1:0] free_wbs;
  logic [BKH_ENTRY_W-1:0] free_txn_entry;
  logic [BKH_ENTRY_W-1:0] free_evict_entry;
  logic [BKH_ENTRY_W-1:0] free_wb_entry;
  logic entry_waiting;
  logic wake_valid;
  logic wake_ready;
  bkh_op_t wake;
  logic snpres_valid;
  logic snpres_ready;
  bkh_op_t snpres;
  logic rec_read;
  logic [BKH_REC_W-1:0] rec_id;
  logic [BKH_SECTORS-1:0] rec_mask;
  bkh_req_t rec;
  logic srsp_valid;
  logic srsp_ready;
  bkh_srsp_t srsp;
  logic ack_valid;
  logic ack_ready;
  bkh_ack_t ack;
  logic [AGENTS-1:0] snoop_valid;
  logic [AGENTS-1:0] snoop_ready;
  bk_home_snp_t snoop[AGENTS];
  logic rd_valid;
  logic rd_ready;
  bkh_mem_rd_t rd;
  logic rdata_valid;
  bkh_mem_rdata_t rdata;
  logic wr_valid;
  logic wr_ready;
  bkh_mem_wr_t wr;
  logic wdone_valid;
  bkh_mem_wdone_t wdone;
  logic grant_valid;
  logic grant_ready;
  bkh_grant_t grant;
  logic grant_done_valid;
  bkh_grant_done_t grant_done;
  logic [AGENTS-1:0] data_freed;
  logic [AGENTS-1:0] short_freed;
  logic slot_free_valid;
  logic [BKH_SLOT_W-1:0] slot_free;
  bkh_evt_t evt;
  logic [1:0] err_valid;
  bkh_err_t err[2];

  bk_home_tt #(
      .CFG(CFG)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .match_line      (match_line),
      .match           (match),
      .cmd_valid       (cmd_valid),
      .cmd             (cmd),
      .free_txns       (free_txns),
      .free_evicts     (free_evicts),
      .free_wbs        (free_wbs),
      .free_txn_entry  (free_txn_entry),
      .free_evict_entry(free_evict_entry),
      .free_wb_entry   (free_wb_entry),
      .entry_waiting   (entry_waiting),
      .wake_valid      (wake_valid),
      .wake_ready      (wake_ready),
      .wake            (wake),
      .snpres_valid    (snpres_valid),
      .snpres_ready    (snpres_ready),
      .snpres          (snpres),
      .rec_read        (rec_read),
      .rec_id          (rec_id),
      .rec_mask        (rec_mask),
      .rec             (rec),
      .srsp_valid      (srsp_valid),
      .srsp_ready      (srsp_ready),
      .srsp            (srsp),
      .ack_valid       (ack_valid),
      .ack_ready       (ack_ready),
      .ack             (ack),
      .snoop_valid     (snoop_valid),
      .snoop_ready     (snoop_ready),
      .snoop           (snoop),
      .snoop_paid      (),
      .snoop_payer     (),
      .snoop_cancel    ('0),
      .rd_valid        (rd_valid),
      .rd_ready        (rd_ready),
      .rd              (rd),
      .rdata_valid     (rdata_valid),
      .rdata           (rdata),
      .wr_valid        (wr_valid),
      .wr_ready        (wr_ready),
      .wr              (wr),
      .wdone_valid     (wdone_valid),
      .wdone           (wdone),
      .grant_valid     (grant_valid),
      .grant_ready     (grant_ready),
      .grant           (grant),
      .grant_done_valid(grant_done_valid),
      .grant_done      (grant_done),
      .data_freed      (data_freed),
      .short_freed     (short_freed),
      .slot_free_valid (slot_free_valid),
      .slot_free       (slot_free),
      .read_room       ('1),
      .snoop_room      ('1),
      .settle_valid    (),
      .settle_mask     (),
      .settle_paid     (),
      .settle_payer    (),
      .settle_agent    (),
      .settle_data     (),
      .settle_slot     (),
      .claim_valid     (),
      .claim_slot      (),
      .claim_agent     (),
      .evt             (evt),
      .err_valid       (err_valid),
      .err             (err)
  );

  // request table of ingress
  bkh_req_t requests[AGENTS*256];

  always @(posedge clk) begin
    if (rec_read) rec <= requests[rec_id];
  end

  // data buffer slots, handed out by the bench's memory and agents
  logic [SLOTS-1:0] slot_used = '0;
  int slots_freed = 0;

  function automatic int take_slot();
    for (int i = 0; i < SLOTS; i++) begin
      if (!slot_used[i]) begin
        slot_used[i] = 1'b1;
        return i;
      end
    end
    $error("no free data buffer slot");
    errors++;
    return 0;
  endfunction

  always @(posedge clk) begin
    if (rst_n && slot_free_valid) begin
      if (!slot_used[slot_free]) begin
        $error("slot %0d given back but not in use", slot_free);
        errors++;
      end
      slot_used[slot_free] = 1'b0;
      slots_freed++;
    end
  end

  // memory: reads answered per sector after a latency, writes answered after theirs
  typedef struct {
    int due;
    bkh_mem_rdata_t beat;
  } beat_t;
  typedef struct {
    int due;
    bkh_mem_wdone_t done;
  } wdone_t;

  beat_t beats[$];
  wdone_t wdones[$];
  bkh_mem_rd_t reads[$];
  bkh_mem_wr_t writes[$];
  logic read_error = 1'b0;

  assign rd_ready = 1'b1;
  assign wr_ready = 1'b1;

  always @(posedge clk) begin
    rdata_valid <= 1'b0;
    wdone_valid <= 1'b0;
    if (rst_n && rd_valid) begin
      reads.push_back(rd);
      for (int s = 0; s < BKH_SECTORS; s++) begin
        if (rd.mask[s]) begin
          beat_t b;
          b.due = cycle + READ_LATENCY + s;
          b.beat.entry = rd.entry;
          b.beat.sector = 2'(s);
          b.beat.slot = BKH_SLOT_W'(take_slot());
          b.beat.status = read_error ? BKH_ERR : BKH_OK;
          beats.push_back(b);
        end
      end
    end
    if (rst_n && wr_valid) begin
      wdone_t w;
      writes.push_back(wr);
      w.due = cycle + WRITE_LATENCY;
      w.done.entry = wr.entry;
      w.done.mask = wr.mask;
      w.done.status = BKH_OK;
      wdones.push_back(w);
    end
    if (beats.size() != 0 && beats[0].due <= cycle) begin
      rdata_valid <= 1'b1;
      rdata <= beats[0].beat;
      void'(beats.pop_front());
    end
    if (wdones.size() != 0 && wdones[0].due <= cycle) begin
      wdone_valid <= 1'b1;
      wdone <= wdones[0].done;
      void'(wdones.pop_front());
    end
  end

  // responses: the data of a grant is read two cycles after it is taken
  bkh_grant_t grants[$];
  bkh_grant_done_t reads_done[$];
  int read_due[$];

  assign grant_ready = 1'b1;

  always @(posedge clk) begin
    grant_done_valid <= 1'b0;
    if (rst_n && grant_valid) begin
      grants.push_back(grant);
      if (grant.datamask != '0) begin
        bkh_grant_done_t d;
        d.entry = grant.entry;
        d.datamask = grant.datamask;
        reads_done.push_back(d);
        read_due.push_back(cycle + 2);
      end
    end
    if (read_due.size() != 0 && read_due[0] <= cycle) begin
      grant_done_valid <= 1'b1;
      grant_done <= reads_done.pop_front();
      void'(read_due.pop_front());
    end
  end

  // response channels: an agent takes one message a cycle unless its case holds the channel,
  // and every grant must find a place in its channel's queue
  logic [AGENTS-1:0] rsp_hold = '0;
  int data_queued[AGENTS];
  int short_queued[AGENTS];

  initial begin
    foreach (data_queued[a]) begin
      data_queued[a]  = 0;
      short_queued[a] = 0;
    end
  end

  always @(posedge clk) begin
    data_freed  <= '0;
    short_freed <= '0;
    if (!rst_n) begin
      foreach (data_queued[a]) begin
        data_queued[a]  = 0;
        short_queued[a] = 0;
      end
    end else begin
      for (int a = 0; a < AGENTS; a++) begin
        if (!rsp_hold[a] && data_queued[a] != 0) begin
          data_queued[a]--;
          data_freed[a] <= 1'b1;
        end else if (!rsp_hold[a] && short_queued[a] != 0) begin
          short_queued[a]--;
          short_freed[a] <= 1'b1;
        end
      end
      if (grant_valid) begin
        if (grant.op == BKH_RSP_GRANT && grant.datamask != '0) begin
          data_queued[grant.agent]++;
          check(data_queued[grant.agent] <= BKH_RSP_DATA_DEPTH, $sformatf(
                "data grant to agent %0d beyond its channel's queue", grant.agent));
        end else begin
          short_queued[grant.agent]++;
          check(short_queued[grant.agent] <= BKH_RSP_SHORT_DEPTH, $sformatf(
                "one-flit message to agent %0d beyond its channel's queue", grant.agent));
        end
      end
    end
  end

  // agents, pipe side and registers
  bk_home_snp_t snoops[$];
  bkh_op_t wakes[$];
  bkh_op_t outcomes[$];
  bkh_err_t errs[$];
  int snoop_count = 0;

  assign snoop_ready  = '1;
  assign wake_ready   = 1'b1;
  assign snpres_ready = 1'b1;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int a = 0; a < AGENTS; a++) begin
        if (snoop_valid[a]) begin
          if (32'(snoop[a].agent) != a) begin
            $error("snoop on channel %0d names agent %0d", a, snoop[a].agent);
            errors++;
          end
          snoops.push_back(snoop[a]);
        end
      end
      if (wake_valid) wakes.push_back(wake);
      if (snpres_valid) outcomes.push_back(snpres);
      for (int i = 0; i < 2; i++) begin
        if (err_valid[i]) errs.push_back(err[i]);
      end
      for (int a = 0; a < AGENTS; a++) snoop_count += int'(snoop_valid[a]);
    end
  end

  // snoop ids outstanding per agent, checked unique
  logic [AGENTS-1:0][255:0] ids_out = '0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int a = 0; a < AGENTS; a++) begin
        if (snoop_valid[a]) begin
          if (ids_out[a][snoop[a].id]) begin
            $error("snoop id %0d to agent %0d is already outstanding", snoop[a].id, a);
            errors++;
          end
          if (32'(snoop[a].id) >= CFG.snoops) begin
            $error("snoop id %0d beyond the pool", snoop[a].id);
            errors++;
          end
          ids_out[a][snoop[a].id] = 1'b1;
        end
      end
      if (srsp_valid && srsp_ready) ids_out[srsp.agent][srsp.id] = 1'b0;
    end
  end

  // stimulus helpers
  task automatic step(input int n = 1);
    repeat (n) @(posedge clk);
    #1;
  endtask

  task automatic check(input logic ok, input string what);
    if (!ok) begin
      $error("%s", what);
      errors++;
    end
  endtask

  task automatic send_cmd(input bkh_dir_cmd_t c);
    cmd = c;
    cmd_valid = 1'b1;
    step();
    cmd_valid = 1'b0;
    cmd = '0;
  endtask

  task automatic send_srsp(input bkh_srsp_t r);
    srsp = r;
    srsp_valid = 1'b1;
    while (!srsp_ready) step();
    step();
    srsp_valid = 1'b0;
  endtask

  task automatic send_ack(input int agent, input int txn, input logic [3:0] mask);
    ack.agent = BKH_AGENT_W'(agent);
    ack.txn   = BKH_TXN_W'(txn);
    ack.mask  = mask;
    ack_valid = 1'b1;
    step();
    ack_valid = 1'b0;
  endtask

  function automatic bkh_req_t make_req(input int agent, input int txn, input bkh_req_op_e op,
                                        input logic [BKH_LINE_W-1:0] line, input logic [3:0] mask);
    bkh_req_t r;
    r = '0;
    r.agent = BKH_AGENT_W'(agent);
    r.txn = BKH_TXN_W'(txn);
    r.op = op;
    r.line = line;
    r.mask = mask;
    requests[{r.agent, r.txn}] = r;
    return r;
  endfunction

  function automatic bkh_dir_cmd_t req_cmd(input bkh_req_t r);
    bkh_dir_cmd_t c;
    c = '0;
    c.action = BKH_DO_REQ;
    c.op.kind = BKH_OP_REQ;
    c.op.req = r;
    return c;
  endfunction

  // a grant for this record, waited for
  task automatic expect_grant(input int agent, input int txn, input logic [3:0] mask,
                              output bkh_grant_t got[$]);
    logic [3:0] seen;
    int start;
    seen  = '0;
    start = cycle;
    got.delete();
    while (seen != mask && cycle - start < TIMEOUT) begin
      for (int i = 0; i < grants.size(); i++) begin
        if (32'(grants[i].agent) == agent && 32'(grants[i].txn) == txn && grants[i].op == BKH_RSP_GRANT) begin
          check((grants[i].granted & seen) == '0, "grants of one request overlap");
          seen |= grants[i].granted;
          got.push_back(grants[i]);
          grants.delete(i);
          break;
        end
      end
      step();
    end
    check(seen == mask, $sformatf("agent %0d txn %0d granted %b, expected %b", agent, txn, seen, mask));
  endtask

  task automatic expect_wb_ack(input int agent, input int txn);
    int   start;
    logic found;
    start = cycle;
    found = 1'b0;
    while (!found && cycle - start < TIMEOUT) begin
      for (int i = 0; i < grants.size(); i++) begin
        if (32'(grants[i].agent) == agent && 32'(grants[i].txn) == txn &&
            grants[i].op == BKH_RSP_WB_ACK) begin
          found = 1'b1;
          grants.delete(i);
          break;
        end
      end
      if (!found) step();
    end
    check(found, $sformatf("no write-back acknowledge for agent %0d txn %0d", agent, txn));
  endtask

  task automatic expect_snoop(input int agent, input logic [BKH_LINE_W-1:0] line, input bkh_snp_op_e op,
                              input logic [3:0] mask, output bk_home_snp_t got);
    int   start;
    logic found;
    start = cycle;
    found = 1'b0;
    got   = '0;
    while (!found && cycle - start < TIMEOUT) begin
      for (int i = 0; i < snoops.size(); i++) begin
        if (32'(snoops[i].agent) == agent && snoops[i].line == line) begin
          got   = snoops[i];
          found = 1'b1;
          snoops.delete(i);
          break;
        end
      end
      if (!found) step();
    end
    check(found, $sformatf("no snoop to agent %0d for line %h", agent, line));
    check(got.op == op && got.mask == mask, $sformatf(
          "snoop to agent %0d: op %0d mask %b", agent, got.op, got.mask));
  endtask

  task automatic expect_wake(input int agent, input int txn, input logic [3:0] mask);
    int start;
    start = cycle;
    while (wakes.size() == 0 && cycle - start < TIMEOUT) step();
    if (wakes.size() == 0) begin
      check(1'b0, $sformatf("no wake for agent %0d txn %0d", agent, txn));
    end else begin
      bkh_op_t w;
      w = wakes.pop_front();
      check(w.woken && 32'(w.req.agent) == agent && 32'(w.req.txn) == txn && w.wake_mask == mask, $sformatf(
            "woke agent %0d txn %0d mask %b, expected agent %0d txn %0d mask %b",
            w.req.agent,
            w.req.txn,
            w.wake_mask,
            agent,
            txn,
            mask
            ));
    end
  endtask

  task automatic wait_idle();
    int start;
    start = cycle;
    while ((32'(free_txns) != TXNS || 32'(free_evicts) != EVICTS || 32'(free_wbs) != WBS - 1 ||
            slot_used != '0) && cycle - start < TIMEOUT) begin
      step();
    end
    check(32'(free_txns) == TXNS && 32'(free_evicts) == EVICTS && 32'(free_wbs) == WBS - 1, $sformatf(
          "entries not all free: %0d %0d %0d", free_txns, free_evicts, free_wbs));
    check(slot_used == '0, $sformatf("slots still in use: %b", slot_used));
  endtask

  task automatic look(input logic [BKH_LINE_W-1:0] line);
    match_line = line;
    step(2);
  endtask

  localparam logic [BKH_LINE_W-1:0] BASE = 40'h00_0010_0000;

  // read-shared of two sectors with no holder: read, grant E with data, acknowledge
  task automatic test_read_shared();
    bkh_req_t r;
    bkh_dir_cmd_t c;
    bkh_grant_t got[$];
    r = make_req(0, 5, BKH_REQ_RD_SHARED, BASE + 1, 4'b0011);
    c = req_cmd(r);
    c.serve = 4'b0011;
    c.mem_read = 4'b0011;
    c.excl = 4'b0011;
    c.need_data = 4'b0011;
    send_cmd(c);
    look(BASE + 1);
    check(match.busy == 4'b0011 && match.txn_hit, "read-shared sectors not busy in the match");
    expect_grant(0, 5, 4'b0011, got);
    check(reads.size() == 1 && reads[0].line == BASE + 1 && reads[0].mask == 4'b0011,
          "read-shared: one memory read of both sectors");
    reads.delete();
    foreach (got[i]) begin
      check(got[i].status == BKH_OK && got[i].excl == got[i].granted && got[i].datamask == got[i].granted,
            "read-shared grant not E with data");
    end
    send_ack(0, 5, 4'b0011);
    wait_idle();
    look(BASE + 1);
    check(match.busy == '0 && !match.txn_hit, "line still matched after its entry ended");
  endtask

  // read-own of a sector held dirty by agent 2: snoop-invalidate, outcome through the pipe,
  // data written to memory and forwarded in the grant
  task automatic test_read_own_dirty(input logic dirty);
    bkh_req_t r;
    bkh_dir_cmd_t c;
    bkh_grant_t got[$];
    bk_home_snp_t s;
    bkh_srsp_t answer;
    int slot;
    r = make_req(1, 9, BKH_REQ_RD_OWN, BASE + 2, 4'b0001);
    c = req_cmd(r);
    c.serve = 4'b0001;
    c.snoop_agents[0] = 16'b100;
    c.snoop_op = BKH_SNP_INV;
    c.mem_if_clean = 4'b0001;
    c.excl = 4'b0001;
    c.need_data = 4'b0001;
    send_cmd(c);
    expect_snoop(2, BASE + 2, BKH_SNP_INV, 4'b0001, s);
    look(BASE + 2);
    check(match.wb_from[0][2], "a snooped agent's write-back is not awaited");
    answer = '0;
    answer.agent = 2;
    answer.id = s.id;
    answer.mask = 4'b0001;
    slot = 0;
    if (dirty) begin
      slot = take_slot();
      answer.datamask = 4'b0001;
      answer.slot[0] = BKH_SLOT_W'(slot);
    end
    send_srsp(answer);
    while (outcomes.size() == 0) step();
    c = '0;
    c.action = BKH_DO_SNPRES;
    c.op = outcomes.pop_front();
    check(
        c.op.kind == BKH_OP_SNPRES && c.op.snp.agent == 2 && c.op.snp.mask == 4'b0001 &&
          c.op.snp.line == BASE + 2,
        "snoop outcome to the pipe");
    send_cmd(c);
    expect_grant(1, 9, 4'b0001, got);
    check(got.size() == 1 && got[0].excl == 4'b0001 && got[0].datamask == 4'b0001,
          "read-own grant not E with data");
    if (dirty) begin
      check(got[0].slot[0] == BKH_SLOT_W'(slot), "grant does not forward the snoop data");
      step(WRITE_LATENCY);
      check(
          writes.size() == 1 && writes[0].mask == 4'b0001 && writes[0].slot[0] == BKH_SLOT_W'(slot)
            && writes[0].line == BASE + 2,
          "dirty snoop data not written to memory");
      check(reads.size() == 0, "memory read although the holder gave data");
    end else begin
      check(reads.size() == 1 && reads[0].mask == 4'b0001, "no memory read after a clean answer");
      check(writes.size() == 0, "memory write without dirty data");
    end
    reads.delete();
    writes.delete();
    send_ack(1, 9, 4'b0001);
    wait_idle();
  endtask

  // two waiters of one sector are woken in arrival order, each when the sector before ends
  task automatic test_wait_order();
    bkh_req_t r0;
    bkh_req_t r1;
    bkh_req_t r2;
    bkh_dir_cmd_t c;
    bkh_grant_t got[$];
    logic [BKH_ENTRY_W-1:0] holder;
    r0 = make_req(0, 1, BKH_REQ_RD_SHARED, BASE + 3, 4'b0001);
    r1 = make_req(1, 2, BKH_REQ_RD_OWN, BASE + 3, 4'b0001);
    r2 = make_req(2, 3, BKH_REQ_RD_SHARED, BASE + 3, 4'b0011);
    c = req_cmd(r0);
    c.serve = 4'b0001;
    c.mem_read = 4'b0001;
    c.need_data = 4'b0001;
    send_cmd(c);
    look(BASE + 3);
    holder = match.holder[0];
    check(match.busy[0], "served sector not busy");
    c = req_cmd(r1);
    c.wait_sector = 4'b0001;
    c.wait_on[0] = holder;
    send_cmd(c);
    c = req_cmd(r2);
    c.serve = 4'b0010;
    c.mem_read = 4'b0010;
    c.need_data = 4'b0010;
    c.use_existing = 1'b1;
    c.entry = holder;
    c.wait_sector = 4'b0001;
    c.wait_on[0] = holder;
    send_cmd(c);
    expect_grant(0, 1, 4'b0001, got);
    expect_grant(2, 3, 4'b0010, got);
    step(20);
    check(wakes.size() == 0, "waiter woken before the sector ended");
    send_ack(0, 1, 4'b0001);
    expect_wake(1, 2, 4'b0001);
    look(BASE + 3);
    check(match.handed[0] && match.handed_rec[0] == {4'd1, 8'd2} && !match.busy[0],
          "sector not handed to the oldest waiter");
    c = req_cmd(r1);
    c.op.woken = 1'b1;
    c.op.wake_mask = 4'b0001;
    c.serve = 4'b0001;
    c.mem_read = 4'b0001;
    c.excl = 4'b0001;
    c.need_data = 4'b0001;
    c.use_existing = 1'b1;
    c.entry = holder;
    send_cmd(c);
    expect_grant(1, 2, 4'b0001, got);
    step(10);
    check(wakes.size() == 0, "second waiter woken before the first ended");
    send_ack(1, 2, 4'b0001);
    expect_wake(2, 3, 4'b0001);
    c = req_cmd(r2);
    c.op.woken = 1'b1;
    c.op.wake_mask = 4'b0001;
    c.serve = 4'b0001;
    c.mem_read = 4'b0001;
    c.need_data = 4'b0001;
    c.use_existing = 1'b1;
    c.entry = holder;
    send_cmd(c);
    expect_grant(2, 3, 4'b0001, got);
    send_ack(2, 3, 4'b0011);
    wait_idle();
    reads.delete();
  endtask

  // write-back with no transaction: held until B, then acknowledged; a read waits for the B
  task automatic test_write_back();
    bkh_dir_cmd_t c;
    bkh_req_t r;
    bkh_grant_t got[$];
    int slot0;
    int slot2;
    logic [BKH_ENTRY_W-1:0] holder;
    slot0 = take_slot();
    slot2 = take_slot();
    c = '0;
    c.action = BKH_DO_WB_ENTRY;
    c.op.kind = BKH_OP_WB;
    c.op.wb.agent = 0;
    c.op.wb.txn = 7;
    c.op.wb.line = BASE + 4;
    c.op.wb.mask = 4'b0101;
    c.op.wb.slot[0] = BKH_SLOT_W'(slot0);
    c.op.wb.slot[2] = BKH_SLOT_W'(slot2);
    c.serve = 4'b0101;
    check(free_wb_entry >= TXNS + EVICTS, "free write-back entry out of its table");
    send_cmd(c);
    look(BASE + 4);
    check(match.busy == 4'b0101 && !match.txn_hit, "write-back sectors not busy");
    holder = match.holder[0];
    r = make_req(1, 4, BKH_REQ_RD_SHARED, BASE + 4, 4'b0001);
    c = req_cmd(r);
    c.wait_sector = 4'b0001;
    c.wait_on[0] = holder;
    send_cmd(c);
    step(1);
    check(
        writes.size() == 1 && writes[0].mask == 4'b0101 && writes[0].slot[0] == BKH_SLOT_W'(slot0)
          && writes[0].slot[2] == BKH_SLOT_W'(slot2),
        "write-back data not written");
    check(wakes.size() == 0, "reader woken before the write's B");
    expect_wb_ack(0, 7);
    check(writes.size() == 1 && wdones.size() == 0, "acknowledge before the write's B");
    writes.delete();
    expect_wake(1, 4, 4'b0001);
    c = req_cmd(r);
    c.op.woken = 1'b1;
    c.op.wake_mask = 4'b0001;
    c.serve = 4'b0001;
    c.mem_read = 4'b0001;
    c.need_data = 4'b0001;
    send_cmd(c);
    expect_grant(1, 4, 4'b0001, got);
    send_ack(1, 4, 4'b0001);
    wait_idle();
    reads.delete();
  endtask

  // a filter victim held by two agents: snoop-invalidate both, write the dirty data, end after B
  task automatic test_eviction();
    bkh_req_t r;
    bkh_dir_cmd_t c;
    bkh_grant_t got[$];
    bk_home_snp_t s0;
    bk_home_snp_t s1;
    bkh_srsp_t answer;
    int slot;
    r = make_req(2, 11, BKH_REQ_RD_SHARED, BASE + 5, 4'b1000);
    c = req_cmd(r);
    c.serve = 4'b1000;
    c.mem_read = 4'b1000;
    c.need_data = 4'b1000;
    c.excl = 4'b1000;
    c.evict = 1'b1;
    c.evict_line = BASE + 6;
    c.evict_holders[1] = 16'b011;
    c.evict_holders[2] = 16'b001;
    send_cmd(c);
    check(free_evicts == EVICTS - 1, "no eviction entry taken");
    expect_snoop(0, BASE + 6, BKH_SNP_INV, 4'b0110, s0);
    expect_snoop(1, BASE + 6, BKH_SNP_INV, 4'b0010, s1);
    look(BASE + 6);
    check(match.busy == 4'b0110, "victim sectors not busy");
    slot = take_slot();
    answer = '0;
    answer.agent = 0;
    answer.id = s0.id;
    answer.mask = 4'b0110;
    answer.datamask = 4'b0100;
    answer.slot[2] = BKH_SLOT_W'(slot);
    send_srsp(answer);
    answer = '0;
    answer.agent = 1;
    answer.id = s1.id;
    answer.mask = 4'b0010;
    send_srsp(answer);
    step(3);
    check(outcomes.size() == 0, "eviction outcome sent to the pipe");
    expect_grant(2, 11, 4'b1000, got);
    send_ack(2, 11, 4'b1000);
    wait_idle();
    check(
        writes.size() == 1 && writes[0].line == BASE + 6 && writes[0].mask == 4'b0100 &&
          writes[0].slot[2] == BKH_SLOT_W'(slot),
        "victim's dirty data not written");
    writes.delete();
    reads.delete();
  endtask

  // snoops of two entries to one agent take different ids; a stray acknowledge is an error
  task automatic test_ids_and_errors();
    bkh_req_t r;
    bkh_dir_cmd_t c;
    bk_home_snp_t s[4];
    bkh_srsp_t answer;
    bkh_grant_t got[$];
    for (int i = 0; i < 4; i++) begin
      r = make_req(1, 20 + i, BKH_REQ_RD_OWN, BASE + 16 + i, 4'b0001);
      c = req_cmd(r);
      c.serve = 4'b0001;
      c.snoop_agents[0] = 16'b001;
      c.snoop_op = BKH_SNP_INV;
      c.mem_if_clean = 4'b0001;
      c.excl = 4'b0001;
      c.need_data = 4'b0001;
      send_cmd(c);
    end
    for (int i = 0; i < 4; i++) expect_snoop(0, BASE + 16 + i, BKH_SNP_INV, 4'b0001, s[i]);
    for (int i = 0; i < 4; i++) begin
      for (int j = 0; j < i; j++) check(s[i].id != s[j].id, "two outstanding snoops share an id");
    end
    for (int i = 0; i < 4; i++) begin
      answer = '0;
      answer.agent = 0;
      answer.id = s[i].id;
      answer.mask = 4'b0001;
      send_srsp(answer);
    end
    step(3);
    while (outcomes.size() != 0) begin
      c = '0;
      c.action = BKH_DO_SNPRES;
      c.op = outcomes.pop_front();
      send_cmd(c);
    end
    for (int i = 0; i < 4; i++) expect_grant(1, 20 + i, 4'b0001, got);
    for (int i = 0; i < 4; i++) send_ack(1, 20 + i, 4'b0001);
    wait_idle();
    reads.delete();
    errs.delete();
    send_ack(2, 99, 4'b0001);
    step(4);
    check(errs.size() == 1 && errs[0].code == BKH_ERR_ACK_MATCH, "stray acknowledge not recorded");
    errs.delete();
    answer = '0;
    answer.agent = 1;
    answer.id = 5;
    answer.mask = 4'b0001;
    send_srsp(answer);
    step(3);
    check(errs.size() == 1 && errs[0].code == BKH_ERR_SNP_MATCH, "stray snoop response not recorded");
    errs.delete();
  endtask

  // every transaction entry taken: the next request waits and takes the first one freed
  task automatic test_entry_wait();
    bkh_req_t r;
    bkh_dir_cmd_t c;
    bkh_grant_t got[$];
    for (int i = 0; i < TXNS; i++) begin
      r = make_req(i % AGENTS, 40 + i, BKH_REQ_RD_SHARED, BASE + 32 + i, 4'b0001);
      c = req_cmd(r);
      c.serve = 4'b0001;
      c.mem_read = 4'b0001;
      c.need_data = 4'b0001;
      send_cmd(c);
    end
    step(2);
    check(free_txns == 0, "transaction entries not all taken");
    r = make_req(0, 60, BKH_REQ_RD_SHARED, BASE + 48, 4'b0001);
    c = req_cmd(r);
    c.wait_entry = 1'b1;
    check(!entry_waiting, "entry waiting before any request waits");
    send_cmd(c);
    check(entry_waiting, "entry waiter not reported");
    for (int i = 0; i < TXNS; i++) expect_grant(i % AGENTS, 40 + i, 4'b0001, got);
    step(10);
    check(wakes.size() == 0 && free_txns == 0, "entry waiter woken with no entry free");
    send_ack(3 % AGENTS, 43, 4'b0001);
    expect_wake(0, 60, 4'b0001);
    check(entry_waiting, "woken entry waiter not reported until its command");
    check(free_txns == 1 && free_txn_entry == 3, "freed entry not offered");
    c = req_cmd(r);
    c.op.woken = 1'b1;
    c.op.wake_mask = 4'b0001;
    c.serve = 4'b0001;
    c.mem_read = 4'b0001;
    c.need_data = 4'b0001;
    send_cmd(c);
    check(!entry_waiting, "entry waiting after the waiter's command");
    expect_grant(0, 60, 4'b0001, got);
    send_ack(0, 60, 4'b0001);
    for (int i = 0; i < TXNS; i++) begin
      if (i != 3) send_ack(i % AGENTS, 40 + i, 4'b0001);
    end
    wait_idle();
    reads.delete();
  endtask


  // the holder's answer says its write-back is on the way; the write-back serves the reader,
  // is written to memory and acknowledged after the B, whichever of the two came first
  task automatic test_write_back_pending(input logic write_back_first);
    bkh_req_t r;
    bkh_dir_cmd_t c;
    bkh_dir_cmd_t w;
    bkh_grant_t got[$];
    bk_home_snp_t s;
    bkh_srsp_t answer;
    logic [BKH_ENTRY_W-1:0] holder;
    int slot;
    r = make_req(1, 12, BKH_REQ_RD_OWN, BASE + 7, 4'b0001);
    c = req_cmd(r);
    c.serve = 4'b0001;
    c.snoop_agents[0] = 16'b100;
    c.snoop_op = BKH_SNP_INV;
    c.mem_if_clean = 4'b0001;
    c.excl = 4'b0001;
    c.need_data = 4'b0001;
    send_cmd(c);
    expect_snoop(2, BASE + 7, BKH_SNP_INV, 4'b0001, s);
    look(BASE + 7);
    holder = match.holder[0];
    slot = take_slot();
    w = '0;
    w.action = BKH_DO_WB_TO;
    w.op.kind = BKH_OP_WB;
    w.op.wb.agent = 2;
    w.op.wb.txn = 30;
    w.op.wb.line = BASE + 7;
    w.op.wb.mask = 4'b0001;
    w.op.wb.slot[0] = BKH_SLOT_W'(slot);
    w.wait_sector = 4'b0001;
    w.wait_on[0] = holder;
    if (write_back_first) send_cmd(w);
    answer = '0;
    answer.agent = 2;
    answer.id = s.id;
    answer.mask = 4'b0001;
    answer.wbpend = 4'b0001;
    send_srsp(answer);
    while (outcomes.size() == 0) step();
    c = '0;
    c.action = BKH_DO_SNPRES;
    c.op = outcomes.pop_front();
    send_cmd(c);
    if (!write_back_first) begin
      look(BASE + 7);
      check(match.wb_from[0] == 16'b100, "write-back of the holder not awaited");
      step(20);
      check(grants.size() == 0 && reads.size() == 0, "served before the awaited write-back");
      send_cmd(w);
    end
    expect_grant(1, 12, 4'b0001, got);
    check(got.size() == 1 && got[0].datamask == 4'b0001 && got[0].slot[0] == BKH_SLOT_W'(slot),
          "grant does not carry the write-back data");
    expect_wb_ack(2, 30);
    check(writes.size() == 1 && writes[0].slot[0] == BKH_SLOT_W'(slot), "write-back data not written");
    check(reads.size() == 0, "memory read although the write-back had the data");
    writes.delete();
    send_ack(1, 12, 4'b0001);
    wait_idle();
  endtask

  // a no-data upgrade: the dirty copy of another agent is written, and the grant without
  // data follows the B
  task automatic test_flip();
    bkh_req_t r;
    bkh_dir_cmd_t c;
    bkh_grant_t got[$];
    bk_home_snp_t s;
    bkh_srsp_t answer;
    int slot;
    int done_cycle;
    r = make_req(0, 130, BKH_REQ_UPGRADE, BASE + 8, 4'b1111);
    r.nodata = 1'b1;
    requests[{r.agent, r.txn}] = r;
    c = req_cmd(r);
    c.serve = 4'b1111;
    c.flip = 1'b1;
    c.excl = 4'b1111;
    c.snoop_agents[2] = 16'b010;
    c.snoop_op = BKH_SNP_INV;
    send_cmd(c);
    expect_snoop(1, BASE + 8, BKH_SNP_INV, 4'b0100, s);
    slot = take_slot();
    answer = '0;
    answer.agent = 1;
    answer.id = s.id;
    answer.mask = 4'b0100;
    answer.datamask = 4'b0100;
    answer.slot[2] = BKH_SLOT_W'(slot);
    send_srsp(answer);
    while (outcomes.size() == 0) step();
    c = '0;
    c.action = BKH_DO_SNPRES;
    c.op = outcomes.pop_front();
    send_cmd(c);
    done_cycle = -1;
    forever begin
      logic seen;
      seen = 1'b0;
      foreach (grants[i]) seen |= grants[i].granted[2];
      if (seen) break;
      if (wdone_valid) done_cycle = cycle;
      step();
    end
    check(done_cycle >= 0, "no-data upgrade granted before the B of the newest data");
    expect_grant(0, 130, 4'b1111, got);
    foreach (got[i]) begin
      check(got[i].datamask == '0 && got[i].excl == got[i].granted, "no-data upgrade grant");
    end
    check(writes.size() == 1 && writes[0].mask == 4'b0100, "newest data not written");
    writes.delete();
    send_ack(0, 130, 4'b1111);
    wait_idle();
  endtask

  // a sector handed from a write-back entry to a reader served by a new transaction entry:
  // the rest of the wait list moves with it
  task automatic test_hand_over();
    bkh_dir_cmd_t c;
    bkh_req_t ra;
    bkh_req_t rb;
    bkh_grant_t got[$];
    logic [BKH_ENTRY_W-1:0] holder;
    int slot;
    slot = take_slot();
    c = '0;
    c.action = BKH_DO_WB_ENTRY;
    c.op.kind = BKH_OP_WB;
    c.op.wb.agent = 2;
    c.op.wb.txn = 8;
    c.op.wb.line = BASE + 9;
    c.op.wb.mask = 4'b0001;
    c.op.wb.slot[0] = BKH_SLOT_W'(slot);
    c.serve = 4'b0001;
    send_cmd(c);
    look(BASE + 9);
    holder = match.holder[0];
    ra = make_req(0, 70, BKH_REQ_RD_SHARED, BASE + 9, 4'b0001);
    rb = make_req(1, 71, BKH_REQ_RD_SHARED, BASE + 9, 4'b0001);
    c = req_cmd(ra);
    c.wait_sector = 4'b0001;
    c.wait_on[0] = holder;
    send_cmd(c);
    c = req_cmd(rb);
    c.wait_sector = 4'b0001;
    c.wait_on[0] = holder;
    send_cmd(c);
    expect_wb_ack(2, 8);
    expect_wake(0, 70, 4'b0001);
    c = req_cmd(ra);
    c.op.woken = 1'b1;
    c.op.wake_mask = 4'b0001;
    c.serve = 4'b0001;
    c.mem_read = 4'b0001;
    c.need_data = 4'b0001;
    send_cmd(c);
    look(BASE + 9);
    check(match.busy[0] && match.txn_hit && match.holder[0] == match.txn_entry,
          "sector not held by the new transaction entry");
    expect_grant(0, 70, 4'b0001, got);
    step(10);
    check(wakes.size() == 0, "second waiter woken before the first ended");
    check(free_wbs == WBS - 1, "write-back entry kept after its list moved");
    send_ack(0, 70, 4'b0001);
    expect_wake(1, 71, 4'b0001);
    c = req_cmd(rb);
    c.op.woken = 1'b1;
    c.op.wake_mask = 4'b0001;
    c.serve = 4'b0001;
    c.use_existing = 1'b1;
    c.entry = match.txn_entry;
    c.mem_read = 4'b0001;
    c.need_data = 4'b0001;
    send_cmd(c);
    expect_grant(1, 71, 4'b0001, got);
    send_ack(1, 71, 4'b0001);
    wait_idle();
    writes.delete();
    reads.delete();
  endtask

  // a request that finds every way of its set in an entry is woken when an entry of the set ends
  task automatic test_way_wait();
    bkh_req_t r;
    bkh_req_t rw;
    bkh_dir_cmd_t c;
    bkh_grant_t got[$];
    r = make_req(2, 80, BKH_REQ_RD_SHARED, BASE + 16 * 3 + 5, 4'b0001);
    c = req_cmd(r);
    c.serve = 4'b0001;
    c.mem_read = 4'b0001;
    c.need_data = 4'b0001;
    send_cmd(c);
    rw = make_req(0, 81, BKH_REQ_RD_SHARED, BASE + 16 * 7 + 5, 4'b0010);
    c = req_cmd(rw);
    c.wait_way = 1'b1;
    c.set = BKH_SET_W'(5);
    send_cmd(c);
    expect_grant(2, 80, 4'b0001, got);
    step(10);
    check(wakes.size() == 0, "way waiter woken before an entry of its set ended");
    send_ack(2, 80, 4'b0001);
    expect_wake(0, 81, 4'b0010);
    wait_idle();
    reads.delete();
  endtask

  // a write-back of two sectors, one awaited by a reader and one into a new write-back entry,
  // is acknowledged once, after both writes have their B
  task automatic test_split_write_back();
    bkh_req_t r;
    bkh_dir_cmd_t c;
    bkh_dir_cmd_t w;
    bkh_grant_t got[$];
    bk_home_snp_t s;
    bkh_srsp_t answer;
    logic [BKH_ENTRY_W-1:0] holder;
    int slot0;
    int slot1;
    int acks;
    r = make_req(0, 13, BKH_REQ_RD_SHARED, BASE + 10, 4'b0001);
    c = req_cmd(r);
    c.serve = 4'b0001;
    c.snoop_agents[0] = 16'b010;
    c.snoop_op = BKH_SNP_SHARED;
    c.mem_if_clean = 4'b0001;
    c.need_data = 4'b0001;
    send_cmd(c);
    expect_snoop(1, BASE + 10, BKH_SNP_SHARED, 4'b0001, s);
    look(BASE + 10);
    holder = match.holder[0];
    answer = '0;
    answer.agent = 1;
    answer.id = s.id;
    answer.mask = 4'b0001;
    answer.wbpend = 4'b0001;
    send_srsp(answer);
    while (outcomes.size() == 0) step();
    c = '0;
    c.action = BKH_DO_SNPRES;
    c.op = outcomes.pop_front();
    send_cmd(c);
    slot0 = take_slot();
    slot1 = take_slot();
    w = '0;
    w.action = BKH_DO_WB_ENTRY;
    w.op.kind = BKH_OP_WB;
    w.op.wb.agent = 1;
    w.op.wb.txn = 31;
    w.op.wb.line = BASE + 10;
    w.op.wb.mask = 4'b0011;
    w.op.wb.slot[0] = BKH_SLOT_W'(slot0);
    w.op.wb.slot[1] = BKH_SLOT_W'(slot1);
    w.serve = 4'b0010;
    w.wait_sector = 4'b0001;
    w.wait_on[0] = holder;
    send_cmd(w);
    expect_grant(0, 13, 4'b0001, got);
    check(got.size() == 1 && got[0].slot[0] == BKH_SLOT_W'(slot0), "reader not served the write-back data");
    step(WRITE_LATENCY + 10);
    acks = 0;
    foreach (grants[i]) acks += int'(grants[i].op == BKH_RSP_WB_ACK);
    check(acks == 1, $sformatf("%0d acknowledges for one write-back", acks));
    expect_wb_ack(1, 31);
    check(writes.size() == 2, "write-back not written in its two parts");
    writes.delete();
    send_ack(0, 13, 4'b0001);
    wait_idle();
  endtask

  // a read-shared names a transaction entry that ended before the command came, so it takes a
  // new one. The write-back decided against the old entry must still reach the read, whose
  // snoop is answered with wbpend.
  task automatic test_write_back_moved();
    localparam logic [BKH_LINE_W-1:0] LINE = BASE + 16 * 11 + 6;
    bkh_req_t filler;
    bkh_req_t own;
    bkh_req_t shared;
    bkh_dir_cmd_t c;
    bkh_dir_cmd_t w;
    bkh_grant_t got[$];
    bk_home_snp_t s;
    bkh_srsp_t answer;
    logic [BKH_ENTRY_W-1:0] old_entry;
    logic [BKH_ENTRY_W-1:0] filler_entry;
    int slot;
    int start;

    // a filler below the old entry is free again when the read comes, so the read's new
    // entry differs from the old one
    filler = make_req(2, 120, BKH_REQ_RD_SHARED, BASE + 16 * 12 + 6, 4'b0001);
    c = req_cmd(filler);
    c.serve = 4'b0001;
    c.mem_read = 4'b0001;
    c.need_data = 4'b0001;
    send_cmd(c);
    look(BASE + 16 * 12 + 6);
    filler_entry = match.txn_entry;

    // agent 0 takes the sector from agent 1, whose dirty data is written
    own = make_req(0, 121, BKH_REQ_RD_OWN, LINE, 4'b0001);
    c = req_cmd(own);
    c.serve = 4'b0001;
    c.snoop_agents[0] = 16'b010;
    c.snoop_op = BKH_SNP_INV;
    c.mem_if_clean = 4'b0001;
    c.excl = 4'b0001;
    c.need_data = 4'b0001;
    send_cmd(c);
    look(LINE);
    old_entry = match.holder[0];
    check(old_entry != filler_entry, "filler and owner share an entry");
    expect_snoop(1, LINE, BKH_SNP_INV, 4'b0001, s);
    answer = '0;
    answer.agent = 1;
    answer.id = s.id;
    answer.mask = 4'b0001;
    answer.datamask = 4'b0001;
    answer.slot[0] = BKH_SLOT_W'(take_slot());
    send_srsp(answer);
    while (outcomes.size() == 0) step();
    c = '0;
    c.action = BKH_DO_SNPRES;
    c.op = outcomes.pop_front();
    send_cmd(c);
    expect_grant(2, 120, 4'b0001, got);
    send_ack(2, 120, 4'b0001);
    expect_grant(0, 121, 4'b0001, got);
    send_ack(0, 121, 4'b0001);
    start = cycle;
    while (32'(free_txns) != TXNS && cycle - start < TIMEOUT) step();
    check(32'(free_txns) == TXNS, "old entry did not end after its B");
    writes.delete();
    reads.delete();

    // the read of agent 2 names the ended entry, and the write-back of agent 0 follows it
    shared = make_req(2, 122, BKH_REQ_RD_SHARED, LINE, 4'b0001);
    c = req_cmd(shared);
    c.serve = 4'b0001;
    c.use_existing = 1'b1;
    c.entry = old_entry;
    c.snoop_agents[0] = 16'b001;
    c.snoop_op = BKH_SNP_SHARED;
    c.mem_if_clean = 4'b0001;
    c.need_data = 4'b0001;
    send_cmd(c);
    slot = take_slot();
    w = '0;
    w.action = BKH_DO_WB_TO;
    w.op.kind = BKH_OP_WB;
    w.op.wb.agent = 0;
    w.op.wb.txn = 60;
    w.op.wb.line = LINE;
    w.op.wb.mask = 4'b0001;
    w.op.wb.slot[0] = BKH_SLOT_W'(slot);
    w.wait_sector = 4'b0001;
    w.wait_on[0] = old_entry;
    send_cmd(w);
    look(LINE);
    check(match.txn_hit && match.holder[0] == match.txn_entry && match.txn_entry != old_entry,
          "read not held by a new transaction entry");
    expect_snoop(0, LINE, BKH_SNP_SHARED, 4'b0001, s);
    answer = '0;
    answer.agent = 0;
    answer.id = s.id;
    answer.mask = 4'b0001;
    answer.wbpend = 4'b0001;
    send_srsp(answer);
    while (outcomes.size() == 0) step();
    c = '0;
    c.action = BKH_DO_SNPRES;
    c.op = outcomes.pop_front();
    send_cmd(c);
    expect_grant(2, 122, 4'b0001, got);
    check(got.size() == 1 && got[0].datamask == 4'b0001 && got[0].slot[0] == BKH_SLOT_W'(slot),
          "read not served the write-back data");
    expect_wb_ack(0, 60);
    check(writes.size() == 1 && writes[0].slot[0] == BKH_SLOT_W'(slot), "write-back data not written");
    check(reads.size() == 0, "memory read although the write-back had the data");
    writes.delete();
    send_ack(2, 122, 4'b0001);
    wait_idle();
  endtask

  // a request one command behind another of its line, decided before the first had an entry,
  // joins that entry
  task automatic test_line_join();
    bkh_req_t first;
    bkh_req_t other;
    bkh_req_t joined;
    bkh_dir_cmd_t c;
    bkh_grant_t got_first[$];
    bkh_grant_t got_other[$];
    bkh_grant_t got_joined[$];
    first = make_req(0, 90, BKH_REQ_RD_SHARED, BASE + 16 * 9 + 2, 4'b0001);
    other = make_req(2, 91, BKH_REQ_RD_SHARED, BASE + 16 * 10 + 3, 4'b0001);
    joined = make_req(1, 92, BKH_REQ_RD_SHARED, BASE + 16 * 9 + 2, 4'b0010);
    c = req_cmd(first);
    c.serve = 4'b0001;
    c.mem_read = 4'b0001;
    c.excl = 4'b0001;
    c.need_data = 4'b0001;
    send_cmd(c);
    c = req_cmd(other);
    c.serve = 4'b0001;
    c.mem_read = 4'b0001;
    c.excl = 4'b0001;
    c.need_data = 4'b0001;
    send_cmd(c);
    c = req_cmd(joined);
    c.serve = 4'b0010;
    c.mem_read = 4'b0010;
    c.excl = 4'b0010;
    c.need_data = 4'b0010;
    send_cmd(c);
    expect_grant(0, 90, 4'b0001, got_first);
    expect_grant(2, 91, 4'b0001, got_other);
    expect_grant(1, 92, 4'b0010, got_joined);
    if (got_first.size() != 0 && got_other.size() != 0 && got_joined.size() != 0) begin
      check(got_joined[0].entry == got_first[0].entry, $sformatf(
            "request two commands behind its line took entry %0d, the line has entry %0d",
            got_joined[0].entry, got_first[0].entry));
      check(got_other[0].entry != got_first[0].entry, "two lines share an entry");
    end
    send_ack(0, 90, 4'b0001);
    send_ack(2, 91, 4'b0001);
    send_ack(1, 92, 4'b0010);
    wait_idle();
    reads.delete();
  endtask

  // Three requests of a line are carried out two cycles apart and all name the line's entry,
  // which goes idle as the first one's line match is taken. The later two took the entry by
  // forwarding from the one ahead, and the last one comes after the three-cycle allocation
  // history of the first. Every request must be served by one entry of the line.
  task automatic test_chain_on_ended();
    localparam logic [BKH_LINE_W-1:0] LINE = BASE + 16 * 13 + 7;
    localparam logic [BKH_LINE_W-1:0] OTHER = BASE + 16 * 14 + 7;
    bkh_req_t filler;
    bkh_req_t opener;
    bkh_req_t chain[3];
    bkh_dir_cmd_t c;
    bkh_grant_t got[$];
    logic [BKH_ENTRY_W-1:0] entry;
    logic [BKH_ENTRY_W-1:0] served[3];

    // a filler entry below the line's entry is free again when the chain comes
    filler = make_req(2, 100, BKH_REQ_RD_SHARED, OTHER, 4'b0001);
    c = req_cmd(filler);
    c.serve = 4'b0001;
    c.mem_read = 4'b0001;
    c.need_data = 4'b0001;
    send_cmd(c);
    opener = make_req(0, 101, BKH_REQ_RD_SHARED, LINE, 4'b0001);
    c = req_cmd(opener);
    c.serve = 4'b0001;
    c.mem_read = 4'b0001;
    c.need_data = 4'b0001;
    send_cmd(c);
    expect_grant(2, 100, 4'b0001, got);
    expect_grant(0, 101, 4'b0001, got);
    send_ack(2, 100, 4'b0001);
    while (32'(free_txns) != TXNS - 1) step();
    look(LINE);
    check(match.txn_hit, "line has no entry before the chain");
    entry = match.txn_entry;
    check(free_txn_entry != entry, "line's entry is the lowest free entry");

    // the last acknowledge at 0, commands at 3, 5 and 7
    for (int i = 0; i < 3; i++) begin
      chain[i] = make_req(1 + i % 2, 102 + i, BKH_REQ_RD_SHARED, LINE, 4'b0010 << i);
    end
    ack.agent = BKH_AGENT_W'(0);
    ack.txn   = BKH_TXN_W'(101);
    ack.mask  = 4'b0001;
    ack_valid = 1'b1;
    for (int k = 0; k < 8; k++) begin
      match_line = LINE;
      if (k % 2 == 1 && k >= 3) begin
        c = req_cmd(chain[(k-3)/2]);
        c.serve = chain[(k-3)/2].mask;
        c.mem_read = chain[(k-3)/2].mask;
        c.need_data = chain[(k-3)/2].mask;
        c.use_existing = 1'b1;
        c.entry = entry;
        cmd = c;
        cmd_valid = 1'b1;
      end
      step();
      ack_valid = 1'b0;
      cmd_valid = 1'b0;
      cmd = '0;
      if (k == 0) begin
        check(match.txn_hit && match.txn_entry == entry,
              "first pick did not match the line's entry");
      end
    end

    for (int i = 0; i < 3; i++) begin
      expect_grant(1 + i % 2, 102 + i, 4'b0010 << i, got);
      served[i] = got.size() != 0 ? got[0].entry : '1;
    end
    check(served[0] == served[1] && served[1] == served[2], $sformatf(
          "one line served by entries %0d, %0d and %0d", served[0], served[1], served[2]));
    look(LINE);
    check(match.txn_hit && match.holder[1] == match.txn_entry && match.holder[3] == match.txn_entry,
          "chain's sectors not held by the line's entry");
    for (int i = 0; i < 3; i++) send_ack(1 + i % 2, 102 + i, 4'b0010 << i);
    wait_idle();
    reads.delete();
  endtask

  // a way waiter is woken by the end of an entry of its set while waiters of other sets arrive
  task automatic test_way_wait_others();
    bkh_req_t r;
    bkh_dir_cmd_t c;
    bkh_grant_t got[$];
    for (int set = 5; set < 12; set++) begin
      r = make_req(2, 95 + set, BKH_REQ_RD_SHARED, BASE + 16 * 4 + set, 4'b0001);
      c = req_cmd(r);
      c.serve = 4'b0001;
      c.mem_read = 4'b0001;
      c.need_data = 4'b0001;
      send_cmd(c);
    end
    for (int set = 5; set < 12; set++) expect_grant(2, 95 + set, 4'b0001, got);
    r = make_req(0, 110, BKH_REQ_RD_SHARED, BASE + 16 * 8 + 5, 4'b0010);
    c = req_cmd(r);
    c.wait_way = 1'b1;
    c.set = BKH_SET_W'(5);
    send_cmd(c);
    step(10);
    check(wakes.size() == 0, "way waiter woken before an entry of its set ended");

    // the end of set 5 falls inside a run of new waiters of other sets, one a cycle; they name
    // an unused entry, because a command naming an entry holds back its end
    send_ack(2, 100, 4'b0001);
    for (int set = 6; set < 12; set++) begin
      r = make_req(1, 105 + set, BKH_REQ_RD_SHARED, BASE + 16 * 8 + set, 4'b0010);
      c = req_cmd(r);
      c.entry = BKH_ENTRY_W'(TXNS - 1);
      c.wait_way = 1'b1;
      c.set = BKH_SET_W'(set);
      send_cmd(c);
    end
    expect_wake(0, 110, 4'b0010);

    for (int set = 6; set < 12; set++) begin
      send_ack(2, 95 + set, 4'b0001);
      expect_wake(1, 105 + set, 4'b0010);
    end
    wait_idle();
    reads.delete();
  endtask

  // an error grant holds its sector like a transaction until its acknowledge
  task automatic test_error_grant();
    bkh_req_t r;
    bkh_dir_cmd_t c;
    bkh_grant_t got[$];
    r = make_req(2, 90, BKH_REQ_RD_OWN, BASE + 11, 4'b0110);
    c = req_cmd(r);
    c.error_grant = 4'b0110;
    send_cmd(c);
    expect_grant(2, 90, 4'b0110, got);
    foreach (got[i]) begin
      check(got[i].status == BKH_ERR && got[i].excl == '0 && got[i].datamask == '0, "error grant fields");
    end
    look(BASE + 11);
    check(match.busy == 4'b0110, "error-granted sectors not held until the acknowledge");
    send_ack(2, 90, 4'b0110);
    wait_idle();
    check(errs.size() == 0, "acknowledge of an error grant recorded as an error");
  endtask

  // kept_s after a snoop-invalidate is a flit error and counts as I without data; a response with
  // another mask is a match error whose fields apply to the snoop's sectors
  task automatic test_snoop_misfit();
    bkh_req_t r;
    bkh_dir_cmd_t c;
    bkh_grant_t got[$];
    bk_home_snp_t s;
    bkh_srsp_t answer;
    bkh_snp_op_e op;
    logic [3:0] mask;

    for (int i = 0; i < 4; i++) begin
      op = (i >= 2) ? BKH_SNP_SHARED : BKH_SNP_INV;
      r = make_req(1, 30 + i, (op == BKH_SNP_SHARED) ? BKH_REQ_RD_SHARED : BKH_REQ_RD_OWN, BASE + 40 + i,
                   4'b0001);
      c = req_cmd(r);
      c.serve = 4'b0001;
      c.snoop_agents[0] = 16'b100;
      c.snoop_op = op;
      c.mem_if_clean = 4'b0001;
      c.excl = 4'b0001;
      c.need_data = 4'b0001;
      send_cmd(c);
      expect_snoop(2, BASE + 40 + i, op, 4'b0001, s);
      errs.delete();
      answer = '0;
      answer.agent = 2;
      answer.id = s.id;
      answer.mask = (i == 1 || i == 3) ? 4'b0011 : 4'b0001;
      answer.kept_s = (i == 1) ? 4'b0000 : answer.mask;
      // the dirty data of the first answer is dropped and its slot given back
      if (i == 0) begin
        answer.datamask = 4'b0001;
        answer.slot[0]  = BKH_SLOT_W'(take_slot());
      end
      send_srsp(answer);
      while (outcomes.size() == 0) step();
      step(2);
      c = '0;
      c.action = BKH_DO_SNPRES;
      c.op = outcomes.pop_front();
      mask = (i >= 2) ? 4'b0001 : 4'b0000;
      check(c.op.snp.mask == 4'b0001 && c.op.snp.kept_s == mask && c.op.snp.datamask == '0 &&
              c.op.snp.wbpend == '0, $sformatf(
            "misfit response %0d passed on with mask %b kept %b data %b", i, c.op.snp.mask,
            c.op.snp.kept_s, c.op.snp.datamask));
      if (i == 2) begin
        check(errs.size() == 0, "kept_s after a snoop-shared recorded as an error");
      end else begin
        check(errs.size() == 1 && errs[0].code == ((i == 0) ? BKH_ERR_FLIT : BKH_ERR_SNP_MATCH) &&
              errs[0].agent == 2 && errs[0].addr == '0,
              $sformatf("misfit response %0d not recorded as one error of agent 2", i));
      end
      errs.delete();
      send_cmd(c);
      expect_grant(1, 30 + i, 4'b0001, got);
      check(reads.size() == 1, "no memory read after a response taken as I without data");
      reads.delete();
      send_ack(1, 30 + i, 4'b0001);
      wait_idle();
    end
  endtask

  // a snoop response error and an acknowledge error of one cycle are both recorded
  task automatic test_two_errors();
    bkh_srsp_t answer;
    errs.delete();
    answer = '0;
    answer.agent = 0;
    answer.id = 6;
    answer.mask = 4'b0001;
    srsp = answer;
    srsp_valid = 1'b1;
    ack.agent = 2;
    ack.txn = 77;
    ack.mask = 4'b0100;
    ack_valid = 1'b1;
    step();
    srsp_valid = 1'b0;
    ack_valid = 1'b0;
    step(4);
    check(errs.size() == 2 && errs[0].code == BKH_ERR_SNP_MATCH && errs[1].code == BKH_ERR_ACK_MATCH,
          $sformatf("%0d errors recorded for a snoop response error and an acknowledge error", errs.size()));
    errs.delete();
  endtask

  // a response or acknowledge that ingress has recorded is not recorded again, and a response
  // that the snoop sender records is passed on marked as recorded
  task automatic test_recorded_once();
    bkh_req_t r;
    bkh_dir_cmd_t c;
    bkh_grant_t got[$];
    bk_home_snp_t s;
    bkh_srsp_t answer;

    errs.delete();
    answer = '0;
    answer.agent = 1;
    answer.id = 5;
    answer.mask = 4'b0001;
    answer.recorded = 1'b1;
    send_srsp(answer);
    ack.recorded = 1'b1;
    send_ack(2, 99, 4'b0001);
    ack.recorded = 1'b0;
    step(4);
    check(errs.size() == 0 && outcomes.size() == 0,
          $sformatf("%0d errors recorded again for a stray response and acknowledge", errs.size()));

    // answers with error set: recorded by ingress with another mask, another mask, kept_s
    // after an invalidate, and a clean one, each recorded once before the pipe
    for (int i = 0; i < 4; i++) begin
      r = make_req(1, 50 + i, BKH_REQ_RD_OWN, BASE + 16 * 15 + i, 4'b0001);
      c = req_cmd(r);
      c.serve = 4'b0001;
      c.snoop_agents[0] = 16'b100;
      c.snoop_op = BKH_SNP_INV;
      c.mem_if_clean = 4'b0001;
      c.excl = 4'b0001;
      c.need_data = 4'b0001;
      send_cmd(c);
      expect_snoop(2, BASE + 16 * 15 + i, BKH_SNP_INV, 4'b0001, s);
      errs.delete();
      answer = '0;
      answer.agent = 2;
      answer.id = s.id;
      answer.mask = (i < 2) ? 4'b0011 : 4'b0001;
      answer.kept_s = (i == 2) ? 4'b0001 : 4'b0000;
      answer.error = 1'b1;
      answer.recorded = i == 0;
      send_srsp(answer);
      while (outcomes.size() == 0) step();
      step(2);
      c = '0;
      c.action = BKH_DO_SNPRES;
      c.op = outcomes.pop_front();
      check(c.op.snp.mask == 4'b0001 && c.op.snp.kept_s == '0 && c.op.snp.error &&
              c.op.snp.recorded, $sformatf(
            "answer %0d passed on with mask %b kept %b error %b recorded %b", i, c.op.snp.mask,
            c.op.snp.kept_s, c.op.snp.error, c.op.snp.recorded));
      if (i != 0) begin
        check(errs.size() == 1 && errs[0].code == ((i == 1) ? BKH_ERR_SNP_MATCH :
                                                   (i == 2) ? BKH_ERR_FLIT : BKH_ERR_SNP_DEVICE),
              $sformatf("answer %0d recorded %0d times", i, errs.size()));
      end else begin
        check(errs.size() == 0, $sformatf("answer %0d recorded %0d times by the tables", i, errs.size()));
      end
      errs.delete();
      send_cmd(c);
      expect_grant(1, 50 + i, 4'b0001, got);
      reads.delete();
      send_ack(1, 50 + i, 4'b0001);
      wait_idle();
    end
  endtask

  // agent 0 holds its response channel: once its queue is full its next data grant waits,
  // and agent 2's grants pass it, also the one for another sector of the same entry
  task automatic serve_read(input bkh_req_t r);
    bkh_dir_cmd_t c;
    c = req_cmd(r);
    c.serve = r.mask;
    c.mem_read = r.mask;
    c.excl = r.mask;
    c.need_data = r.mask;
    send_cmd(c);
  endtask

  task automatic test_held_channel();
    bkh_grant_t got[$];
    int held;
    rsp_hold[0] = 1'b1;
    serve_read(make_req(0, 40, BKH_REQ_RD_SHARED, BASE + 16 * 13, 4'b0001));
    serve_read(make_req(0, 41, BKH_REQ_RD_SHARED, BASE + 16 * 13 + 1, 4'b0001));
    expect_grant(0, 40, 4'b0001, got);
    expect_grant(0, 41, 4'b0001, got);
    serve_read(make_req(0, 42, BKH_REQ_RD_SHARED, BASE + 16 * 13 + 2, 4'b0001));
    serve_read(make_req(2, 43, BKH_REQ_RD_SHARED, BASE + 16 * 13 + 2, 4'b0010));
    serve_read(make_req(2, 44, BKH_REQ_RD_SHARED, BASE + 16 * 14, 4'b0100));
    expect_grant(2, 43, 4'b0010, got);
    expect_grant(2, 44, 4'b0100, got);
    step(READ_LATENCY);
    held = 0;
    foreach (grants[i]) held += int'(grants[i].agent == 0);
    check(held == 0, "a data grant sent to an agent whose channel queue is full");
    rsp_hold[0] = 1'b0;
    expect_grant(0, 42, 4'b0001, got);
    for (int i = 0; i < 3; i++) send_ack(0, 40 + i, 4'b0001);
    send_ack(2, 43, 4'b0010);
    send_ack(2, 44, 4'b0100);
    wait_idle();
    reads.delete();
  endtask

  initial begin
    cmd_valid = 1'b0;
    cmd = '0;
    srsp_valid = 1'b0;
    srsp = '0;
    ack_valid = 1'b0;
    ack = '0;
    match_line = '0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    step(4);
    check(free_txns == TXNS && free_evicts == EVICTS && free_wbs == WBS - 1, "free counts after reset");

    test_read_shared();
    test_read_own_dirty(1'b1);
    test_read_own_dirty(1'b0);
    test_wait_order();
    test_write_back();
    test_eviction();
    test_ids_and_errors();
    test_entry_wait();
    test_write_back_pending(1'b0);
    test_write_back_pending(1'b1);
    test_split_write_back();
    test_flip();
    test_hand_over();
    test_way_wait();
    test_line_join();
    test_way_wait_others();
    test_error_grant();
    test_snoop_misfit();
    test_two_errors();
    test_recorded_once();
    test_held_channel();
    test_write_back_moved();
    test_chain_on_ended();

    check(grants.size() == 0, $sformatf("%0d unexpected grants", grants.size()));
    check(snoops.size() == 0, $sformatf("%0d unexpected snoops", snoops.size()));
    check(wakes.size() == 0, $sformatf("%0d unexpected wakes", wakes.size()));
    check(snoop_count == 22, $sformatf("snoops counted %0d, sent 22", snoop_count));
    check(errs.size() == 0, "unexpected errors recorded");
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS");
    $finish;
  end

  initial begin
    #2000000;
    $fatal(1, "time-out");
  end

endmodule
