// bench records carry whole messages and requests, of which each check reads only some fields
/* verilator lint_off UNUSEDSIGNAL */
module bk_tb_host
  import bk_pkg::*;
  import bk_tb_pkg::*;
#(
    parameter int MSHRS = 128,
    parameter int TRACKERS = 128
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic          [AGENTS-1:0] req_valid,
    input  bk_hreq_flit_t              req       [AGENTS],
    output logic          [AGENTS-1:0] req_ready,
    output logic          [AGENTS-1:0] rsp_valid,
    output bk_hrsp_flit_t              rsp       [AGENTS],
    input  logic          [AGENTS-1:0] rsp_ready,
    output logic          [AGENTS-1:0] snp_valid,
    output bk_snp_t                    snp       [AGENTS],
    input  logic          [AGENTS-1:0] snp_ready,
    input  logic          [AGENTS-1:0] srsp_valid,
    input  bk_srsp_flit_t              srsp      [AGENTS],
    output logic          [AGENTS-1:0] srsp_ready
);

  localparam int HOLDERS = AGENTS + 1;
  localparam logic [1:0] HOLD_I = 2'd0;
  localparam logic [1:0] HOLD_S = 2'd1;
  localparam logic [1:0] HOLD_X = 2'd2;

  localparam int PHASE_SNOOP = 1;
  localparam int PHASE_GRANT = 2;
  localparam int PHASE_ACK = 3;

  // directory entry of one sector; hold is I, S or exclusive (E or M, the host cannot tell them apart)
  typedef struct packed {
    logic [HOLDERS-1:0][1:0] hold;
    logic [HOLDERS-1:0]      wb_wait;
    logic [HOLDERS-1:0]      wb_track;
    logic [HOLDERS-1:0]      device;
    logic [31:0]             lock;
  } dir_t;

  typedef struct {
    int                   agent;
    bk_hreq_op_e          op;
    third_op_e            third_op;
    logic [BK_TXN_W-1:0]  txn;
    logic [BK_LINE_W-1:0] line;
    logic [3:0]           mask;
    bit                   nodata;
    bit                   broadcast;
    bit                   third_write;
    int                   phase;
    longint               rx_cycle;
    int                   snoops_out;
    logic [3:0]           ack_wait;
    longint               start_after;
  } tx_t;

  typedef struct {
    bit                   busy;
    int                   tx;
    bk_snp_op_e           op;
    logic [BK_LINE_W-1:0] line;
    logic [3:0]           mask;
    longint               sent_cycle;
    longint               valid_cycle;
    logic [3:0]           wb_arrived;
    logic [3:0]           wb_tracked;
    bit                   answered;
  } snoop_rec_t;

  typedef struct {
    bk_hrsp_op_e         op;
    logic [BK_TXN_W-1:0] txn;
    logic [3:0]          granted;
    logic [3:0]          excl;
    logic [3:0]          datamask;
    bk_status_e          status;
    longint              not_before;
    bit                  bad_half;
    logic [3:0][511:0]   data;
  } msg_t;

  // set by a test: share of third-agent writes that are adds instead
  int third_add_pct;

  // snoop responses, acknowledges and the earliest cycle of each grant, for tests that sort their rounds
  int srsp_log_agent[$];
  logic [BK_LINE_W-1:0] srsp_log_line[$];
  logic [3:0] srsp_log_kept[$];
  logic [3:0] srsp_log_data[$];
  logic [3:0] srsp_log_wbpend[$];
  logic [BK_LINE_W-1:0] compack_log_line[$];
  longint compack_log_cycle[$];
  logic [BK_LINE_W-1:0] grant_log_line[$];
  longint grant_log_cycle[$];

  dir_t directory[longint];
  tx_t tx[int];
  int tx_next;
  int waiting[$];
  bit schedule_dirty;

  snoop_rec_t snoop_out[AGENTS][256];
  int snoop_next[AGENTS];
  bk_snp_t snoop_fifo[AGENTS][$];
  int snoop_fifo_index[AGENTS][$];

  msg_t rsp_q[AGENTS][$];
  int rsp_current[AGENTS];
  int rsp_flit[AGENTS];

  bk_hreq_flit_t req_flits[AGENTS][$];
  bk_srsp_flit_t srsp_flits[AGENTS][$];
  bit wb_busy[AGENTS][256];
  logic [BK_LINE_W-1:0] wb_line[AGENTS][256];

  // directory helpers

  function automatic longint key_of(input logic [BK_LINE_W-1:0] line, input int sector);
    return longint'({line, 2'(sector)});
  endfunction

  function automatic longint addr_of(input longint key);
    return key << 6;
  endfunction

  function automatic dir_t dir_get(input longint key);
    if (directory.exists(key)) return directory[key];
    return '0;
  endfunction

  function automatic bit locked(input longint key);
    dir_t d;
    d = dir_get(key);
    return d.lock != 0;
  endfunction

  function automatic bit device_owned(input longint key);
    dir_t d;
    d = dir_get(key);
    return d.device != 0;
  endfunction

  function automatic bit wb_waiting(input longint key);
    dir_t d;
    d = dir_get(key);
    return d.wb_wait != 0;
  endfunction

  function automatic bit tracked(input longint key, input int agent);
    dir_t d;
    d = dir_get(key);
    return d.wb_track[agent];
  endfunction

  function automatic bit write_back_open(input longint key, input int agent);
    dir_t d;
    d = dir_get(key);
    return d.wb_wait[agent] || d.wb_track[agent];
  endfunction

  function automatic void check_single_writer(input longint key);
    dir_t d;
    int   writers;
    int   holders;
    d = dir_get(key);
    writers = 0;
    holders = 0;
    for (int h = 0; h < HOLDERS; h++) begin
      if (d.hold[h] == HOLD_X) writers++;
      if (d.hold[h] != HOLD_I) holders++;
    end
    if (writers > 1 || (writers == 1 && holders > 1))
      tb_error($sformatf(
               "host: sector 0x%012h has %0d exclusive and %0d holders", addr_of(key), writers, holders));
  endfunction

  function automatic void observe(input longint key, input logic [511:0] data, input string what);
    int result;
    result = bk_dpi_observe(addr_of(key), data);
    if (result == REF_MISMATCH) begin
      tb_error($sformatf("host: %s of sector 0x%012h holds a value no legal order gives", what, addr_of(key)
               ));
      bk_dpi_explain(addr_of(key), data);
    end
  endfunction

  // output messages

  function automatic void send_msg(input int agent, input msg_t message);
    rsp_q[agent].push_back(message);
  endfunction

  function automatic void send_snoop(input int agent, input int tx_id, input bk_snp_op_e op,
                                     input logic [BK_LINE_W-1:0] line, input logic [3:0] mask);
    bk_snp_t message;
    int id;
    id = -1;
    for (int i = 0; i < 256 && id < 0; i++) begin
      int candidate;
      candidate = (snoop_next[agent] + i) % 256;
      if (!snoop_out[agent][candidate].busy) id = candidate;
    end
    if (id < 0) begin
      tb_error("host: out of snoop ids");
      return;
    end
    snoop_next[agent] = (id + 1) % 256;
    snoop_out[agent][id] = '{
        busy: 1,
        tx: tx_id,
        op: op,
        line: line,
        mask: mask,
        sent_cycle: -1,
        valid_cycle: -1,
        wb_arrived: 4'b0,
        wb_tracked: 4'b0,
        answered: 0
    };
    message.agent = BK_AGENT_W'(agent);
    message.op = op;
    message.id = BK_SNP_ID_W'(id);
    message.line = line;
    message.mask = mask;
    snoop_fifo[agent].push_back(message);
    snoop_fifo_index[agent].push_back(id);
    host_snoops[agent]++;
    if (tx_id >= 0) tx[tx_id].snoops_out++;
  endfunction

  // transactions

  function automatic bit invalidating(input tx_t t);
    if (t.agent == THIRD_AGENT) return t.third_op == THIRD_OWN || t.third_op == THIRD_SNOOP_INV;
    return t.op == BK_HREQ_RD_OWN || t.op == BK_HREQ_UPGRADE;
  endfunction

  function automatic int new_tx(input tx_t t);
    tx_next++;
    tx[tx_next] = t;
    schedule_dirty = 1;
    return tx_next;
  endfunction

  function automatic void start(input int id);
    tx_t t;
    dir_t d;
    logic [3:0] targets;
    t = tx[id];
    t.phase = PHASE_SNOOP;
    // sectors kept for a device-bias owner are neither snooped nor taken by the third agent
    if (t.agent == THIRD_AGENT)
      for (int s = 0; s < 4; s++) if (t.mask[s] && device_owned(key_of(t.line, s))) t.mask[s] = 0;
    tx[id] = t;
    for (int s = 0; s < 4; s++) begin
      if (!t.mask[s]) continue;
      d = dir_get(key_of(t.line, s));
      d.lock = 32'(id);
      // the third agent writes through to the store, so its copy is dropped or shared at once
      if (t.agent != THIRD_AGENT) begin
        if (invalidating(t)) d.hold[THIRD_AGENT] = HOLD_I;
        else if (d.hold[THIRD_AGENT] == HOLD_X) d.hold[THIRD_AGENT] = HOLD_S;
      end
      directory[key_of(t.line, s)] = d;
    end
    for (int g = 0; g < AGENTS; g++) begin
      if (g == t.agent) continue;
      targets = 4'b0;
      for (int s = 0; s < 4; s++) begin
        if (!t.mask[s]) continue;
        d = dir_get(key_of(t.line, s));
        if (d.device[g]) continue;
        if (t.broadcast || (invalidating(t) ? d.hold[g] != HOLD_I : d.hold[g] == HOLD_X)) targets[s] = 1;
      end
      if (targets != 0) send_snoop(g, id, invalidating(t) ? BK_SNP_INV : BK_SNP_SHARED, t.line, targets);
    end
  endfunction

  function automatic void finish_tx(input int id);
    dir_t d;
    for (int s = 0; s < 4; s++) begin
      if (!tx[id].mask[s]) continue;
      d = dir_get(key_of(tx[id].line, s));
      d.lock = '0;
      directory[key_of(tx[id].line, s)] = d;
    end
    tx.delete(id);
    schedule_dirty = 1;
  endfunction

  // the third agent adds like an engine, floating point on lines whose bit 1 is clear
  function automatic void third_add(input longint key, input bit integer_lanes);
    logic [511:0] addend;
    logic [511:0] value;
    logic [63:0] strobe;
    int handle;
    bk_dpi_store_read(addr_of(key), value);
    for (int lane = 0; lane < 16; lane++) begin
      strobe[lane*4+:4] = rand_pct(90) ? 4'hf : 4'h0;
      addend[lane*32+:32] = integer_lanes ? $signed($urandom_range(2000)) - 1000 :
          bk_dpi_fp32_of_int($signed($urandom_range(200)) - 100);
      if (strobe[lane*4])
        value[lane*32+:32] = integer_lanes ? value[lane*32+:32] + addend[lane*32+:32] : bk_dpi_fp32_add(
            value[lane*32+:32], addend[lane*32+:32]
        );
    end
    bk_dpi_store_write(addr_of(key), value, '1);
    handle = bk_dpi_write_begin(THIRD_SOURCE, addr_of(key), integer_lanes ? KIND_INT32 : KIND_FP32, addend,
                                strobe);
    void'(bk_dpi_write_end(handle));
  endfunction

  function automatic void third_complete(input int id);
    tx_t t;
    dir_t d;
    logic [511:0] data;
    logic [63:0] strobe;
    int handle;
    t = tx[id];
    for (int s = 0; s < 4; s++) begin
      if (!t.mask[s]) continue;
      d = dir_get(key_of(t.line, s));
      case (t.third_op)
        THIRD_READ: d.hold[THIRD_AGENT] = HOLD_S;
        THIRD_OWN: d.hold[THIRD_AGENT] = HOLD_X;
        default: ;
      endcase
      directory[key_of(t.line, s)] = d;
      check_single_writer(key_of(t.line, s));
      if (t.third_op == THIRD_OWN && t.third_write && third_add_pct > 0 && rand_pct(third_add_pct)) begin
        third_add(key_of(t.line, s), t.line[1]);
      end else if (t.third_op == THIRD_OWN && t.third_write) begin
        for (int lane = 0; lane < 16; lane++)
        data[lane*32+:32] = bk_dpi_fp32_of_int($signed($urandom_range(2000)) - 1000);
        strobe = {$urandom, $urandom};
        bk_dpi_store_write(addr_of(key_of(t.line, s)), data, strobe);
        handle = bk_dpi_write_begin(THIRD_SOURCE, addr_of(key_of(t.line, s)), KIND_WRITE, data, strobe);
        void'(bk_dpi_write_end(handle));
      end
    end
    finish_tx(id);
  endfunction

  function automatic void grant(input int id);
    tx_t  t;
    dir_t d;
    msg_t message;
    bit   failed;
    t = tx[id];
    message = '{op: BK_HRSP_GRANT, status: BK_STATUS_OK, default: '0};
    message.txn = t.txn;
    message.not_before = t.rx_cycle + longint'(host_rt);
    failed = rand_pct(host_grant_err_pct);
    for (int s = 0; s < 4; s++) begin
      if (!t.mask[s]) continue;
      d = dir_get(key_of(t.line, s));
      for (int h = 0; h < HOLDERS; h++) if (h != t.agent && d.device[h]) failed = 1;
    end

    // an error grant is acknowledged like any other
    if (failed) begin
      message.status  = BK_STATUS_ERR;
      message.granted = t.mask;
      for (int s = 0; s < 4; s++) begin
        if (!t.mask[s]) continue;
        d = dir_get(key_of(t.line, s));
        d.hold[t.agent] = HOLD_I;
        directory[key_of(t.line, s)] = d;
      end
      send_msg(t.agent, message);
      t.phase = PHASE_ACK;
      t.ack_wait = t.mask;
      tx[id] = t;
      return;
    end

    message.granted = t.mask;
    for (int s = 0; s < 4; s++) begin
      bit others;
      if (!t.mask[s]) continue;
      d = dir_get(key_of(t.line, s));
      others = 0;
      for (int h = 0; h < HOLDERS; h++) if (h != t.agent && d.hold[h] != HOLD_I) others = 1;
      case (t.op)
        BK_HREQ_RD_SHARED: begin
          message.excl[s] = host_grant_e && !others;
          message.datamask[s] = 1;
        end
        BK_HREQ_RD_OWN: begin
          message.excl[s] = 1;
          message.datamask[s] = 1;
        end
        default: begin
          message.excl[s] = 1;
          // an upgrade carries data for every sector the agent lost, and may carry it for the others
          message.datamask[s] = !t.nodata && (d.hold[t.agent] == HOLD_I || rand_pct(host_upgrade_data_pct));
        end
      endcase
      if (message.datamask[s]) bk_dpi_store_read(addr_of(key_of(t.line, s)), message.data[s]);
      d.hold[t.agent] = message.excl[s] ? HOLD_X : HOLD_S;
      if (t.nodata) d.device[t.agent] = 1;
      directory[key_of(t.line, s)] = d;
      check_single_writer(key_of(t.line, s));
    end
    // sectors the agent did not ask for, with the home data, which the block must drop
    if (grant_extra[t.agent] != 0 && t.op != BK_HREQ_UPGRADE) begin
      for (int s = 0; s < 4; s++) begin
        if (!grant_extra[t.agent][s] || t.mask[s]) continue;
        message.granted[s] = 1'b1;
        dropped_grant_sectors[t.agent]++;
        message.excl[s] = t.op == BK_HREQ_RD_OWN;
        message.datamask[s] = 1'b1;
        bk_dpi_store_read(addr_of(key_of(t.line, s)), message.data[s]);
      end
      grant_extra[t.agent] = '0;
    end
    host_grants[t.agent]++;
    grant_log_line.push_back(t.line);
    grant_log_cycle.push_back(message.not_before);
    if (!t.nodata) host_granted[t.agent] += longint'(bk_popcount4(t.mask));
    host_bytes_in[t.agent] += 64 * longint'(bk_popcount4(message.datamask));
    if (bk_popcount4(t.mask) > 1 && message.granted == t.mask && rand_pct(host_split_pct)) begin
      for (int s = 0; s < 4; s++) begin
        msg_t part;
        if (!t.mask[s]) continue;
        part = message;
        part.granted = 4'(1 << s);
        part.excl = message.excl & part.granted;
        part.datamask = message.datamask & part.granted;
        send_msg(t.agent, part);
      end
    end else begin
      send_msg(t.agent, message);
    end
    t.phase = PHASE_ACK;
    t.ack_wait = t.mask;
    tx[id] = t;
  endfunction

  function automatic void advance();
    int ids[$];
    foreach (tx[id]) ids.push_back(id);
    foreach (ids[i]) begin
      int id;
      bit blocked;
      id = ids[i];
      if (!tx.exists(id)) continue;
      if (tx[id].phase == PHASE_SNOOP && tx[id].snoops_out == 0) begin
        blocked = 0;
        for (int s = 0; s < 4; s++) if (tx[id].mask[s] && wb_waiting(key_of(tx[id].line, s))) blocked = 1;
        if (!blocked) tx[id].phase = PHASE_GRANT;
      end
      if (tx[id].phase == PHASE_GRANT) begin
        if (tx[id].agent == THIRD_AGENT) third_complete(id);
        else grant(id);
      end
    end
  endfunction

  // at most one snoop per agent per transaction, so capping the active ones keeps snoop ids free
  function automatic void schedule();
    bit claimed[longint];
    int keep[$];
    int active;
    active = tx.size() - waiting.size();
    foreach (waiting[i]) begin
      int id;
      bit free;
      id   = waiting[i];
      free = active < 200;
      if (cycle < tx[id].start_after) begin
        keep.push_back(id);
        continue;
      end
      for (int s = 0; s < 4; s++) begin
        if (!tx[id].mask[s]) continue;
        if (locked(key_of(tx[id].line, s)) || claimed.exists(key_of(tx[id].line, s))) free = 0;
      end
      if (free) begin
        start(id);
        active++;
      end else begin
        keep.push_back(id);
        for (int s = 0; s < 4; s++) if (tx[id].mask[s]) claimed[key_of(tx[id].line, s)] = 1;
      end
    end
    waiting = keep;
  endfunction

  function automatic void add_third(input third_req_t request, input bit front);
    tx_t t;
    int  id;
    t = '{op: BK_HREQ_RD_SHARED, third_op: THIRD_READ, default: 0};
    t.agent = THIRD_AGENT;
    t.third_op = request.op;
    t.line = request.line;
    t.mask = request.mask;
    t.broadcast = request.broadcast;
    t.third_write = request.write;
    t.rx_cycle = cycle;
    id = new_tx(t);
    if (front) waiting.push_front(id);
    else waiting.push_back(id);
  endfunction

  // incoming requests and write-backs

  function automatic void process_writeback(input int agent, input bk_hreq_flit_t flits[$]);
    bk_hreq_flit_t head;
    dir_t d;
    msg_t message;
    int k;
    head = flits[0];
    if (int'(head.txn) >= TRACKERS)
      tb_error($sformatf("host: agent %0d write-back with tracker id %0d", agent, head.txn));
    if (wb_busy[agent][head.txn])
      tb_error($sformatf("host: agent %0d reuses write-back id %0d before its acknowledge", agent, head.txn));
    wb_busy[agent][head.txn] = 1;
    wb_line[agent][head.txn] = head.line;
    if (head.nodata) tb_error($sformatf("host: agent %0d write-back with the no-data flag", agent));
    k = 0;
    for (int s = 0; s < 4; s++) begin
      longint key;
      logic [511:0] data;
      if (!head.mask[s]) continue;
      key  = key_of(head.line, s);
      data = {flits[2*k+1].data, flits[2*k].data};
      k++;
      d = dir_get(key);
      if (d.hold[agent] != HOLD_X && !d.wb_wait[agent])
        tb_error($sformatf(
                 "host: agent %0d writes back sector 0x%012h that it does not own", agent, addr_of(key)));
      bk_dpi_store_write(addr_of(key), data, '1);
      observe(key, data, "write-back");
      d.hold[agent] = HOLD_I;
      d.wb_wait[agent] = 0;
      d.wb_track[agent] = 1;
      directory[key] = d;
      for (int id = 0; id < 256; id++)
      if (snoop_out[agent][id].busy && snoop_out[agent][id].line == head.line && snoop_out[agent][id].mask[s])
        snoop_out[agent][id].wb_arrived[s] = 1;
      host_bytes_out[agent] += 64;
      host_wb_sectors[agent]++;
    end
    host_writebacks[agent]++;
    message = '{op: BK_HRSP_GRANT, status: BK_STATUS_OK, default: '0};
    message.op = BK_HRSP_WB_ACK;
    message.txn = head.txn;
    message.granted = head.mask;
    message.status = BK_STATUS_OK;
    message.not_before = cycle + longint'(host_rt);
    send_msg(agent, message);
    schedule_dirty = 1;
  endfunction

  function automatic void process_request(input int agent, input bk_hreq_flit_t flits[$]);
    bk_hreq_flit_t head;
    tx_t t;
    int id;
    head = flits[0];
    host_req_log_line.push_back(longint'(head.line));
    host_req_log_mask.push_back(head.mask);
    host_req_log_op.push_back(head.op);
    host_req_log_agent.push_back(agent);
    host_req_trace.push_back('{cycle: cycle, agent: agent, op: head.op, txn: head.txn, line: head.line,
                             mask: head.mask, nodata: head.nodata});
    case (head.op)
      BK_HREQ_WRITEBACK: begin
        process_writeback(agent, flits);
        return;
      end
      BK_HREQ_RELEASE: begin
        for (int s = 0; s < 4; s++) begin
          dir_t d;
          if (!head.mask[s]) continue;
          d = dir_get(key_of(head.line, s));
          if (!d.device[agent])
            tb_error($sformatf(
                     "host: agent %0d releases sector 0x%012h it does not own",
                     agent,
                     addr_of(
                         key_of(head.line, s)
                     )
                     ));
          d.device[agent] = 0;
          d.hold[agent] = HOLD_I;
          directory[key_of(head.line, s)] = d;
        end
        // a release is answered with a write-back acknowledge of its own id
        begin
          msg_t message;
          message = '{op: BK_HRSP_WB_ACK, status: BK_STATUS_OK, default: '0};
          message.txn = head.txn;
          message.not_before = cycle + longint'(host_rt);
          if (head.txn < BK_TXN_FLIP_BASE)
            tb_error($sformatf("host: agent %0d release with transaction id %0d", agent, head.txn));
          send_msg(agent, message);
        end
        return;
      end
      BK_HREQ_RD_SHARED, BK_HREQ_RD_OWN, BK_HREQ_UPGRADE: ;
      default: begin
        tb_error($sformatf("host: agent %0d sends request opcode %0d", agent, head.op));
        return;
      end
    endcase

    if (head.mask == 0) tb_error($sformatf("host: agent %0d request with an empty mask", agent));
    if (head.nodata && head.op != BK_HREQ_UPGRADE)
      tb_error($sformatf("host: agent %0d no-data flag on opcode %0d", agent, head.op));
    if (head.nodata ? (head.txn < BK_TXN_FLIP_BASE) : (int'(head.txn) >= MSHRS))
      tb_error($sformatf("host: agent %0d request with transaction id %0d", agent, head.txn));
    // a new request may overtake the acknowledge of the previous grant on the other channel
    foreach (tx[other]) begin
      if (tx[other].agent != agent || tx[other].line != head.line || (tx[other].mask & head.mask) == 0)
        continue;
      if (tx[other].phase == PHASE_ACK) continue;
      tb_error($sformatf(
               "host: agent %0d requests line 0x%010h mask %b while its request %0d is open",
               agent,
               head.line,
               head.mask,
               tx[other].txn
               ));
    end
    for (int s = 0; s < 4; s++)
    if (head.mask[s] && write_back_open(key_of(head.line, s), agent))
      tb_error($sformatf(
               "host: agent %0d requests sector 0x%012h before its write-back is acknowledged",
               agent,
               addr_of(
                   key_of(head.line, s)
               )
               ));

    for (int i = 0; i < race_q.size(); i++) begin
      if (race_q[i].line == head.line) begin
        add_third(race_q[i], 0);
        race_q.delete(i);
        break;
      end
    end

    if (inject_wrong_sector[agent] && head.mask != 4'hf) begin
      msg_t wrong;
      wrong = '{op: BK_HRSP_GRANT, status: BK_STATUS_OK, default: '0};
      wrong.txn = head.txn;
      for (int s = 3; s >= 0; s--) if (!head.mask[s]) wrong.granted = 4'(1 << s);
      dropped_grant_sectors[agent]++;
      wrong.not_before = cycle;
      send_msg(agent, wrong);
      inject_wrong_sector[agent] = 0;
    end

    t = '{op: BK_HREQ_RD_SHARED, third_op: THIRD_READ, default: 0};
    t.agent = agent;
    t.op = head.op;
    t.txn = head.txn;
    t.line = head.line;
    t.mask = head.mask;
    t.nodata = head.nodata;
    t.rx_cycle = cycle;
    for (int i = 0; i < defer_q.size(); i++) begin
      if (defer_q[i].agent == agent && defer_q[i].line == head.line) begin
        t.start_after = cycle + longint'(defer_q[i].cycles);
        defer_q.delete(i);
        break;
      end
    end
    id = new_tx(t);
    waiting.push_back(id);
  endfunction

  function automatic void receive_request(input int agent, input bk_hreq_flit_t flit);
    bk_hreq_flit_t head;
    int index;
    int total;
    if ($isunknown(flit[BK_FLIT_BITS+:$bits(flit)-BK_FLIT_BITS])) begin
      tb_error($sformatf("host: agent %0d request flit with unknown header bits", agent));
      return;
    end
    if ($isunknown(flit.data)) tb_error($sformatf("host: agent %0d request flit with unknown data", agent));
    if (tb_trace)
      $display(
          "[%0d] host <- agent %0d request op %0d txn %0d line %h mask %b sector %0d half %0d last %0d",
          cycle,
          agent,
          flit.op,
          flit.txn,
          flit.line,
          flit.mask,
          flit.sector,
          flit.half,
          flit.last
      );
    if (flit.agent != BK_AGENT_W'(agent))
      tb_error($sformatf("host: agent %0d request carries agent id %0d", agent, flit.agent));
    req_flits[agent].push_back(flit);
    head  = req_flits[agent][0];
    index = req_flits[agent].size() - 1;
    total = (head.op == BK_HREQ_WRITEBACK && head.mask != 0) ? 2 * int'(bk_popcount4(head.mask)) : 1;
    if (flit.op != head.op || flit.txn != head.txn || flit.line != head.line || flit.mask != head.mask ||
        flit.nodata != head.nodata)
      tb_error($sformatf("host: agent %0d request flit %0d header differs from the first", agent, index));
    if (head.op == BK_HREQ_WRITEBACK && head.mask != 0 && (flit.sector != bk_nth_sector(
            head.mask, 2'(index / 2)
        ) || flit.half != 1'(index % 2)))
      tb_error($sformatf(
               "host: agent %0d write-back flit %0d carries sector %0d half %0d",
               agent,
               index,
               flit.sector,
               flit.half
               ));
    if (head.op != BK_HREQ_WRITEBACK && (flit.sector != 0 || flit.half != 0 || flit.data != '0))
      tb_error($sformatf("host: agent %0d request without data has sector, half or data set", agent));
    if (flit.last != (index == total - 1)) begin
      tb_error($sformatf(
               "host: agent %0d request flit %0d of %0d has last %0d", agent, index, total, flit.last));
      if (flit.last) req_flits[agent].delete();
      return;
    end
    if (index == total - 1) begin
      process_request(agent, req_flits[agent]);
      req_flits[agent].delete();
    end
  endfunction

  // snoop responses and completion acknowledges

  // one acknowledge may cover sectors of several requests that share the transaction id
  function automatic void process_compack(input int agent, input bk_srsp_flit_t flit);
    logic [3:0] covered;
    int done[$];
    covered = '0;
    foreach (tx[id]) begin
      if (tx[id].agent != agent || tx[id].phase != PHASE_ACK || tx[id].txn != BK_TXN_W'(flit.id)) continue;
      if ((tx[id].ack_wait & flit.mask) == 0) continue;
      compack_log_line.push_back(tx[id].line);
      compack_log_cycle.push_back(cycle);
      covered |= tx[id].ack_wait & flit.mask;
      tx[id].ack_wait &= ~flit.mask;
      if (tx[id].ack_wait == 0) done.push_back(id);
    end
    foreach (done[i]) finish_tx(done[i]);
    if (flit.kept_s != 0 || flit.datamask != 0 || flit.wbpend != 0 || flit.error || flit.sector != 0 ||
        flit.half != 0 || flit.data != '0)
      tb_error($sformatf("host: agent %0d completion acknowledge with unused fields set", agent));
    if (flit.mask == 0 || covered != flit.mask)
      tb_error($sformatf(
               "host: agent %0d acknowledges transaction %0d mask %b, of which only %b was granted",
               agent,
               flit.id,
               flit.mask,
               covered
               ));
  endfunction

  function automatic void process_snoop_response(input int agent, input bk_srsp_flit_t flits[$]);
    bk_srsp_flit_t head;
    snoop_rec_t record;
    dir_t d;
    int k;
    head   = flits[0];
    record = snoop_out[agent][head.id];
    if (!record.busy || record.sent_cycle < 0) begin
      tb_error($sformatf("host: agent %0d answers snoop %0d that is not open", agent, head.id));
      return;
    end
    // a snoop outside every transaction goes back to the test that asked for it
    if (record.tx < 0) begin
      raw_snoop_rsp[agent].push_back(head);
      snoop_out[agent][head.id].busy = 0;
      return;
    end
    if (head.mask != record.mask)
      tb_error(
          $sformatf(
          "host: agent %0d snoop %0d answered for mask %b, sent %b", agent, head.id, head.mask, record.mask));
    if (head.error)
      tb_error($sformatf("host: agent %0d snoop %0d answered with the error bit", agent, head.id));
    k = 0;
    for (int s = 0; s < 4; s++) begin
      longint key;
      if (!record.mask[s]) continue;
      key = key_of(record.line, s);
      d   = dir_get(key);
      if (head.kept_s[s] && record.op == BK_SNP_INV)
        tb_error($sformatf("host: agent %0d keeps sector 0x%012h after snoop-invalidate", agent, addr_of(key)
                 ));
      if (head.kept_s[s] && d.hold[agent] == HOLD_I)
        tb_error($sformatf(
                 "host: agent %0d reports S for sector 0x%012h it was never granted", agent, addr_of(key)));
      if (head.datamask[s] && d.hold[agent] != HOLD_X)
        tb_error($sformatf(
                 "host: agent %0d returns data for sector 0x%012h it does not own", agent, addr_of(key)));
      if (head.wbpend[s] && (head.datamask[s] || head.kept_s[s]))
        tb_error($sformatf(
                 "host: agent %0d write-back-pending with data or S for sector 0x%012h", agent, addr_of(key)
                 ));
      if (head.wbpend[s] && d.hold[agent] != HOLD_X && !record.wb_arrived[s] && !record.wb_tracked[s] &&
          !d.wb_track[agent])
        tb_error($sformatf(
                 "host: agent %0d write-back-pending for sector 0x%012h it does not own", agent, addr_of(key)
                 ));
      if (head.datamask[s]) begin
        logic [511:0] data;
        data = {flits[2*k+1].data, flits[2*k].data};
        k++;
        bk_dpi_store_write(addr_of(key), data, '1);
        observe(key, data, "snoop data");
        host_bytes_out[agent] += 64;
      end
      if (head.wbpend[s] && d.hold[agent] == HOLD_X) d.wb_wait[agent] = 1;
      if (head.wbpend[s]) host_wbpend_seen[agent]++;
      d.hold[agent]  = head.kept_s[s] ? HOLD_S : HOLD_I;
      directory[key] = d;
      check_single_writer(key);
    end
    srsp_log_agent.push_back(agent);
    srsp_log_line.push_back(record.line);
    srsp_log_kept.push_back(head.kept_s);
    srsp_log_data.push_back(head.datamask);
    srsp_log_wbpend.push_back(head.wbpend);
    snoop_out[agent][head.id].busy = 0;
    if (tx.exists(record.tx)) tx[record.tx].snoops_out--;
    schedule_dirty = 1;
  endfunction

  function automatic void receive_snoop_response(input int agent, input bk_srsp_flit_t flit);
    bk_srsp_flit_t head;
    int index;
    int total;
    if ($isunknown(flit[BK_FLIT_BITS+:$bits(flit)-BK_FLIT_BITS])) begin
      tb_error($sformatf("host: agent %0d snoop-response flit with unknown header bits", agent));
      return;
    end
    if ($isunknown(flit.data))
      tb_error($sformatf("host: agent %0d snoop-response flit with unknown data", agent));
    if (tb_trace)
      $display(
          "[%0d] host <- agent %0d %s id %0d mask %b kept %b data %b wbpend %b last %0d",
          cycle,
          agent,
          flit.op == BK_SRSP_COMPACK ? "compack" : "snoop response",
          flit.id,
          flit.mask,
          flit.kept_s,
          flit.datamask,
          flit.wbpend,
          flit.last
      );
    if (flit.agent != BK_AGENT_W'(agent))
      tb_error($sformatf("host: agent %0d snoop response carries agent id %0d", agent, flit.agent));
    if (flit.op == BK_SRSP_COMPACK && srsp_flits[agent].size() == 0) begin
      if (!flit.last) tb_error($sformatf("host: agent %0d completion acknowledge without last", agent));
      process_compack(agent, flit);
      return;
    end
    if (srsp_flits[agent].size() == 0 && snoop_out[agent][flit.id].busy) begin
      longint latency;
      latency = cycle - snoop_out[agent][flit.id].valid_cycle;
      if (latency > snoop_lat_max[agent]) snoop_lat_max[agent] = latency;
      snoop_lat_sum[agent] += latency;
      snoop_lat_count[agent]++;
    end
    srsp_flits[agent].push_back(flit);
    head  = srsp_flits[agent][0];
    index = srsp_flits[agent].size() - 1;
    total = head.datamask != 0 ? 2 * int'(bk_popcount4(head.datamask)) : 1;
    if (flit.op != head.op || flit.id != head.id || flit.mask != head.mask || flit.kept_s != head.kept_s ||
        flit.datamask != head.datamask || flit.wbpend != head.wbpend || flit.error != head.error)
      tb_error($sformatf("host: agent %0d snoop response flit %0d header differs from the first", agent, index
               ));
    if (head.datamask == 0 && (flit.sector != 0 || flit.half != 0 || flit.data != '0))
      tb_error($sformatf("host: agent %0d snoop response without data has sector, half or data set", agent));
    if (head.datamask != 0 && (flit.sector != bk_nth_sector(
            head.datamask, 2'(index / 2)
        ) || flit.half != 1'(index % 2)))
      tb_error($sformatf(
               "host: agent %0d snoop data flit %0d carries sector %0d half %0d",
               agent,
               index,
               flit.sector,
               flit.half
               ));
    if (flit.last != (index == total - 1)) begin
      tb_error($sformatf(
               "host: agent %0d snoop response flit %0d of %0d has last %0d", agent, index, total, flit.last
               ));
      if (flit.last) srsp_flits[agent].delete();
      return;
    end
    if (index == total - 1) begin
      process_snoop_response(agent, srsp_flits[agent]);
      srsp_flits[agent].delete();
    end
  endfunction

  // response channel

  function automatic bk_hrsp_flit_t rsp_flit_of(input int agent, input msg_t message, input int index);
    bk_hrsp_flit_t flit;
    int total;
    logic [1:0] sector;
    flit = '0;
    flit.agent = BK_AGENT_W'(agent);
    flit.op = message.op;
    flit.txn = message.txn;
    flit.granted = (message.op == BK_HRSP_GRANT) ? message.granted : 4'b0;
    flit.excl = message.excl;
    flit.datamask = message.datamask;
    flit.status = message.status;
    total = message.datamask != 0 ? 2 * int'(bk_popcount4(message.datamask)) : 1;
    if (message.datamask != 0) begin
      sector = bk_nth_sector(message.datamask, 2'(index / 2));
      flit.sector = sector;
      flit.half = 1'(index % 2) && !message.bad_half;
      flit.data = flit.half ? message.data[sector][511:256] : message.data[sector][255:0];
    end
    flit.last = (index == total - 1);
    return flit;
  endfunction

  function automatic void inject(input int agent, input inject_t item);
    msg_t message;
    message = '{op: BK_HRSP_GRANT, status: BK_STATUS_OK, default: '0};
    message.txn = item.txn;
    message.not_before = cycle;
    case (item.kind)
      INJECT_WB_ACK_IDLE: message.op = BK_HRSP_WB_ACK;
      INJECT_BAD_FLIT: begin
        message.granted  = 4'b0001;
        message.datamask = 4'b0001;
        message.bad_half = 1;
      end
      default: begin
        message.granted  = inject_granted[agent];
        message.datamask = inject_datamask[agent] & inject_granted[agent];
        for (int s = 0; s < 4; s++) if (message.datamask[s]) message.data[s] = {16{$urandom}};
      end
    endcase
    if (message.op == BK_HRSP_GRANT) dropped_grant_sectors[agent] += longint'(bk_popcount4(message.granted));
    send_msg(agent, message);
  endfunction

  // the tracker entry is free once the acknowledge has been handed over
  function automatic void ack_sent(input int agent, input msg_t message);
    wb_busy[agent][message.txn] = 0;
    for (int s = 0; s < 4; s++) begin
      dir_t d;
      if (!message.granted[s]) continue;
      d = dir_get(key_of(wb_line[agent][message.txn], s));
      d.wb_track[agent] = 0;
      directory[key_of(wb_line[agent][message.txn], s)] = d;
    end
  endfunction

  function automatic int rsp_total(input msg_t message);
    return message.datamask != 0 ? 2 * int'(bk_popcount4(message.datamask)) : 1;
  endfunction

  function automatic void reset_all();
    directory.delete();
    tx.delete();
    waiting.delete();
    for (int a = 0; a < AGENTS; a++) begin
      for (int id = 0; id < 256; id++) begin
        snoop_out[a][id] = '{op: BK_SNP_INV, default: 0};
        wb_busy[a][id]   = 0;
      end
      snoop_fifo[a].delete();
      snoop_fifo_index[a].delete();
      rsp_q[a].delete();
      rsp_current[a] = -1;
      rsp_flit[a] = 0;
      req_flits[a].delete();
      srsp_flits[a].delete();
    end
    host_busy = 0;
  endfunction

  function automatic void random_third();
    third_req_t request;
    int pick;
    if (host_third_permille == 0 || $urandom_range(999) >= host_third_permille) return;
    request.line =
        line_of(host_third_base_line + int'($urandom_range(host_third_lines - 1)) * host_third_stride);
    request.mask = 4'($urandom_range(14) + 1);
    request.broadcast = rand_pct(host_broadcast_pct);
    request.write = rand_pct(50);
    pick = $urandom_range(99);
    request.op = pick < 30 ? THIRD_READ : pick < 70 ? THIRD_OWN : pick < 85 ? THIRD_SNOOP_INV :
        THIRD_SNOOP_SHARED;
    add_third(request, 0);
  endfunction

  /* verilator lint_off BLKSEQ */
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_all();
      req_ready  <= '0;
      srsp_ready <= '0;
      rsp_valid  <= '0;
      snp_valid  <= '0;
      for (int a = 0; a < AGENTS; a++) begin
        rsp[a] <= '0;
        snp[a] <= '0;
      end
    end else begin
      // inputs
      for (int a = 0; a < AGENTS; a++) begin
        if (req_valid[a] && req_ready[a]) receive_request(a, req[a]);
        if (srsp_valid[a] && srsp_ready[a]) receive_snoop_response(a, srsp[a]);
        if (snp_valid[a] && snp_ready[a]) begin
          int id;
          id = snoop_fifo_index[a].pop_front();
          void'(snoop_fifo[a].pop_front());
          snoop_out[a][id].sent_cycle = cycle;
          if (tb_trace)
            $display(
                "[%0d] host -> agent %0d snoop %s id %0d line %h mask %b",
                cycle,
                a,
                snoop_out[a][id].op == BK_SNP_INV ? "invalidate" : "shared",
                id,
                snoop_out[a][id].line,
                snoop_out[a][id].mask
            );
          for (int s = 0; s < 4; s++)
          if (tracked(key_of(snoop_out[a][id].line, s), a)) snoop_out[a][id].wb_tracked[s] = 1;
        end
        if (rsp_valid[a] && rsp_ready[a]) begin
          if (tb_trace)
            $display(
                "[%0d] host -> agent %0d %s txn %0d granted %b excl %b data %b status %0d flit %0d",
                cycle,
                a,
                rsp[a].op == BK_HRSP_GRANT ? "grant" : "write-back ack",
                rsp[a].txn,
                rsp[a].granted,
                rsp[a].excl,
                rsp[a].datamask,
                rsp[a].status,
                rsp_flit[a]
            );
          rsp_flit[a]++;
          if (rsp_flit[a] == rsp_total(rsp_q[a][rsp_current[a]])) begin
            if (rsp_q[a][rsp_current[a]].op == BK_HRSP_WB_ACK && wb_busy[a][rsp_q[a][rsp_current[a]].txn])
              ack_sent(a, rsp_q[a][rsp_current[a]]);
            rsp_q[a].delete(rsp_current[a]);
            rsp_current[a] = -1;
            rsp_flit[a] = 0;
          end
        end
      end

      // transactions
      while (third_q.size() > 0) add_third(third_q.pop_front(), 0);
      for (int a = 0; a < AGENTS; a++)
      while (raw_snoop_q[a].size() > 0) begin
        bk_snp_t raw;
        raw = raw_snoop_q[a].pop_front();
        send_snoop(a, -1, raw.op, raw.line, raw.mask);
      end
      for (int a = 0; a < AGENTS; a++) while (inject_q[a].size() > 0) inject(a, inject_q[a].pop_front());
      for (int a = 0; a < AGENTS; a++)
      while (timed_ack_q[a].size() > 0) begin
        timed_ack_t item;
        msg_t message;
        item = timed_ack_q[a].pop_front();
        message = '{op: BK_HRSP_WB_ACK, status: BK_STATUS_OK, default: '0};
        message.txn = item.txn;
        message.not_before = item.at;
        send_msg(a, message);
      end
      random_third();
      if (schedule_dirty || waiting.size() > 0) begin
        schedule_dirty = 0;
        schedule();
      end
      advance();
      if (schedule_dirty) begin
        schedule_dirty = 0;
        schedule();
      end

      // outputs
      host_busy = tx.size() + waiting.size();
      host_waiting = waiting.size();
      host_queued = 0;
      for (int a = 0; a < AGENTS; a++) host_queued += rsp_q[a].size() + snoop_fifo[a].size();
      for (int a = 0; a < AGENTS; a++) begin
        host_busy += rsp_q[a].size() + snoop_fifo[a].size();
        if (rsp_current[a] < 0) begin
          for (int i = 0; i < rsp_q[a].size() && rsp_current[a] < 0; i++)
          if (rsp_q[a][i].not_before <= cycle) rsp_current[a] = i;
        end
        if (rsp_current[a] >= 0) begin
          rsp[a] <= rsp_flit_of(a, rsp_q[a][rsp_current[a]], rsp_flit[a]);
          rsp_valid[a] <= 1'b1;
        end else begin
          rsp_valid[a] <= 1'b0;
        end
        if (snoop_fifo[a].size() > 0) begin
          if (snoop_out[a][snoop_fifo_index[a][0]].valid_cycle < 0)
            snoop_out[a][snoop_fifo_index[a][0]].valid_cycle = cycle + 1;
          snp[a] <= snoop_fifo[a][0];
          snp_valid[a] <= 1'b1;
        end else begin
          snp_valid[a] <= 1'b0;
        end
        req_ready[a]  <= !rand_pct(host_req_stall_pct);
        srsp_ready[a] <= 1'b1;
      end
      for (int a = 0; a < AGENTS; a++)
      for (int id = 0; id < 256; id++) if (snoop_out[a][id].busy) host_busy++;
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule
