module bk_home_tb_agent
  import bk_home_pkg::*;
  import bk_home_tb_pkg::*;
#(
    parameter int AGENT = 0,
    parameter int SNOOPS = 8
) (
    input  logic               clk,
    input  logic               rst_n,
    output logic               req_valid,
    output bk_home_req_flit_t  req,
    input  logic               req_ready,
    input  logic               rsp_valid,
    input  bk_home_rsp_flit_t  rsp,
    output logic               rsp_ready,
    input  logic               snp_valid,
    input  bk_home_snp_t       snp,
    output logic               snp_ready,
    output logic               srsp_valid,
    output bk_home_srsp_flit_t srsp,
    input  logic               srsp_ready
);

  localparam int FLIP_LINES = BKH_PAGE_LINES;

  typedef logic [BKH_LINE_W-1:0] line_addr_t;

  typedef struct {
    logic [3:0][1:0] state;
    int              version[4];
    logic [3:0]      pending;
    logic [3:0]      owning;
    logic [3:0]      victim;
    logic [3:0]      wb;
    logic [3:0]      unacked;
    int              txn;
  } line_t;

  typedef struct {
    bk_home_req_flit_t flit;
    bit                raw;
  } req_item_t;

  typedef struct {
    bk_home_srsp_flit_t flits[$];
    int                 snoop_id;
    int                 ack_txn;
  } srsp_msg_t;

  typedef struct {
    int     txn;
    int     mask;
    longint due;
  } ack_t;

  typedef struct {
    line_addr_t line;
    longint     due;
  } victim_t;

  typedef struct {
    bk_home_snp_t snoop;
    longint       due;
  } snoop_item_t;

  line_t lines[line_addr_t];

  // miss entries and write-back tracker
  bit         mshr_live[MSHRS];
  line_addr_t mshr_line[MSHRS];
  bit         wbt_live[WB_IDS];
  bit         wbt_raw[WB_IDS];
  line_addr_t wbt_line[WB_IDS];
  logic [3:0] wbt_mask[WB_IDS];
  int         mshrs_used;
  int         wbs_used;

  req_item_t req_q[$];
  srsp_msg_t snoop_rsp_q[$];
  srsp_msg_t srsp_cur;
  bit        srsp_busy;
  ack_t      ack_q[$];
  victim_t   victim_q[$];
  snoop_item_t snoop_q[$];
  bit        snoop_live[256];
  int        snoops_open;

  // grant being received
  bk_home_rsp_flit_t rsp_head;
  int        rsp_flits;
  int        rsp_expect;
  int        rsp_version[4];
  bit        rsp_bad_data;

  // flip: 0 idle, 1 evicting, 2 upgrades out, 3 device bias, 4 releases out
  int         flip_phase;
  line_addr_t flip_first;
  bit [15:0]  flip_granted;
  logic [3:0] flip_got[FLIP_LINES];
  bit [15:0]  flip_answered;
  bit [15:0]  flip_failed;
  bit [15:0]  flip_released;
  bit [15:0]  flip_to_release;
  longint     flip_until;

  longint sweep_next;
  agent_knobs_t k;

  function automatic void agent_error(input string text);
    agent_errors++;
    $error("agent %0d: %s", AGENT, text);
  endfunction

  function automatic void ref_result(input int result, input string what);
    if (result != 0) agent_error($sformatf("reference model refused %s", what));
  endfunction

  function automatic int wline(input line_addr_t line);
    return int'(line[BKH_WLINE_W-1:0]);
  endfunction

  function automatic line_t blank_line();
    line_t entry;
    entry.state = '0;
    for (int s = 0; s < 4; s++) entry.version[s] = 0;
    entry.pending = '0;
    entry.owning = '0;
    entry.victim = '0;
    entry.wb = '0;
    entry.unacked = '0;
    entry.txn = -1;
    return entry;
  endfunction

  function automatic void touch(input line_addr_t line);
    if (!lines.exists(line)) lines[line] = blank_line();
  endfunction

  function automatic logic [3:0] busy_of(input line_addr_t line);
    line_t entry = lines[line];
    return entry.pending | entry.victim | entry.wb | entry.unacked;
  endfunction

  function automatic logic [3:0] with_state(input line_addr_t line, input logic [1:0] state);
    logic [3:0] mask = '0;
    for (int s = 0; s < 4; s++) mask[s] = lines[line].state[s] == state;
    return mask;
  endfunction

  function automatic bit in_flip_page(input line_addr_t line);
    return flip_phase != 0 && line[BKH_LINE_W-1:4] == flip_first[BKH_LINE_W-1:4];
  endfunction

  function automatic logic [3:0] pick_sectors(input logic [3:0] allowed);
    logic [3:0] mask;
    int choices[$];
    if (allowed == 0) return 0;
    for (int s = 0; s < 4; s++) if (allowed[s]) choices.push_back(s);
    if (k.single_sector) return 4'(1 << choices[$urandom_range(choices.size() - 1)]);
    do mask = allowed & 4'($urandom_range(15)); while (mask == 0);
    return mask;
  endfunction

  function automatic int free_id(ref bit live[128], input int limit = 128);
    int start = $urandom_range(limit - 1);
    for (int i = 0; i < limit; i++) if (!live[(start + i) % limit]) return (start + i) % limit;
    return -1;
  endfunction

  // messages
  function automatic bk_home_req_flit_t req_header(input bkh_req_op_e op, input int txn,
                                                   input line_addr_t line, input logic [3:0] mask);
    bk_home_req_flit_t flit = '0;
    flit.agent = BKH_AGENT_W'(AGENT);
    flit.op = op;
    flit.txn = BKH_TXN_W'(txn);
    flit.line = line;
    flit.mask = mask;
    flit.last = 1'b1;
    return flit;
  endfunction

  function automatic void push_req(input bk_home_req_flit_t flit, input bit raw = 0);
    req_item_t item;
    item.flit = flit;
    item.raw = raw;
    req_q.push_back(item);
  endfunction

  function automatic void push_data_req(input bk_home_req_flit_t head, input int versions[4],
                                        input bit raw = 0);
    bk_home_req_flit_t flit;
    bit [511:0] data;
    int last_sector = 0;
    for (int s = 0; s < 4; s++) if (head.mask[s]) last_sector = s;
    for (int s = 0; s < 4; s++) begin
      if (!head.mask[s]) continue;
      bkh_ref_pattern(wline(head.line), s, versions[s], data);
      for (int h = 0; h < 2; h++) begin
        flit = head;
        flit.sector = 2'(s);
        flit.half = 1'(h);
        flit.last = s == last_sector && h == 1;
        flit.data = data[256*h+:256];
        push_req(flit, raw);
      end
    end
  endfunction

  // requests
  function automatic bit issue(input bkh_req_op_e op, input line_addr_t line, input logic [3:0] mask,
                               input bit raw = 0, input int wanted_txn = -1);
    int txn;
    touch(line);
    if (mask == 0 || (busy_of(line) & mask) != 0) return 0;
    if (op == BKH_REQ_UPGRADE && (with_state(line, ST_S) & mask) != mask) return 0;
    if (op != BKH_REQ_UPGRADE && (with_state(line, ST_I) & mask) != mask) return 0;
    txn = lines[line].txn;
    if (wanted_txn >= 0 && (txn >= 0 ? txn != wanted_txn : mshr_live[wanted_txn])) return 0;
    if (txn < 0) begin
      txn = wanted_txn >= 0 ? wanted_txn : free_id(mshr_live, k.txn_limit);
      if (txn < 0) return 0;
      mshr_live[txn] = 1;
      mshr_line[txn] = line;
      mshrs_used++;
      lines[line].txn = txn;
    end
    lines[line].pending |= mask;
    if (op != BKH_REQ_RD_SHARED) lines[line].owning |= mask;
    push_req(req_header(op, txn, line, mask), raw);
    sent_requests[AGENT]++;
    return 1;
  endfunction

  function automatic bit start_writeback(input line_addr_t line, input logic [3:0] mask);
    victim_t item;
    touch(line);
    mask &= with_state(line, ST_M) & ~busy_of(line);
    if (mask == 0) return 0;
    lines[line].victim |= mask;
    item.line = line;
    item.due = cycle + $urandom_range(k.victim_delay);
    victim_q.push_back(item);
    return 1;
  endfunction

  // a victim whose sectors the snoops have not taken becomes a write-back on the channel
  function automatic bit commit_victim(input line_addr_t line);
    bk_home_req_flit_t head;
    int versions[4];
    logic [3:0] mask = lines[line].victim;
    int id;
    if (mask == 0) return 1;
    id = free_id(wbt_live);
    if (id < 0) return 0;
    wbt_live[id] = 1;
    wbt_raw[id] = 0;
    wbt_line[id] = line;
    wbt_mask[id] = mask;
    wbs_used++;
    ref_result(bkh_ref_writeback(AGENT, id, wline(line), int'(mask)), "a write-back");
    for (int s = 0; s < 4; s++) begin
      versions[s] = lines[line].version[s];
      if (mask[s]) lines[line].state[s] = ST_I;
    end
    lines[line].victim &= ~mask;
    lines[line].wb |= mask;
    head = req_header(BKH_REQ_WRITEBACK, id, line, mask);
    push_data_req(head, versions);
    return 1;
  endfunction

  // write-back of data the agent does not own; the home acknowledges it and drops the data
  function automatic bit raw_writeback(input line_addr_t line, input logic [3:0] mask,
                                       input int version);
    int versions[4];
    int id = free_id(wbt_live);
    if (id < 0) return 0;
    wbt_live[id] = 1;
    wbt_raw[id] = 1;
    wbt_line[id] = line;
    wbt_mask[id] = mask;
    wbs_used++;
    for (int s = 0; s < 4; s++) versions[s] = version;
    push_data_req(req_header(BKH_REQ_WRITEBACK, id, line, mask), versions, 1);
    return 1;
  endfunction

  function automatic void raw_srsp(input bk_home_srsp_flit_t flit);
    srsp_msg_t msg;
    msg.flits.push_back(flit);
    msg.snoop_id = -1;
    msg.ack_txn = -1;
    snoop_rsp_q.push_back(msg);
  endfunction

  function automatic bit drop_clean(input line_addr_t line, input logic [3:0] mask);
    touch(line);
    mask &= (with_state(line, ST_S) | with_state(line, ST_E)) & ~busy_of(line);
    for (int s = 0; s < 4; s++)
      if (mask[s]) begin
        ref_result(bkh_ref_drop(AGENT, wline(line), s), "a silent drop");
        lines[line].state[s] = ST_I;
      end
    return mask != 0;
  endfunction

  // flips
  function automatic bit start_flip(input line_addr_t line);
    if (flip_phase != 0) return 0;
    flip_first = {line[BKH_LINE_W-1:4], 4'h0};
    flip_phase = 1;
    flip_granted = '0;
    for (int i = 0; i < FLIP_LINES; i++) flip_got[i] = '0;
    flip_answered = '0;
    flip_failed = '0;
    flip_released = '0;
    return 1;
  endfunction

  function automatic bit page_quiet();
    for (int i = 0; i < FLIP_LINES; i++) begin
      line_addr_t line = flip_first + BKH_LINE_W'(i);
      if (!lines.exists(line)) continue;
      if (lines[line].txn >= 0 || busy_of(line) != 0) return 0;
      if (with_state(line, ST_I) != 4'hf) return 0;
    end
    return 1;
  endfunction

  function automatic void flip_step();
    case (flip_phase)
      1: begin
        for (int i = 0; i < FLIP_LINES; i++) begin
          line_addr_t line = flip_first + BKH_LINE_W'(i);
          if (!lines.exists(line)) continue;
          void'(drop_clean(line, 4'hf));
          if ((with_state(line, ST_M) & ~busy_of(line)) != 0) void'(start_writeback(line, 4'hf));
        end
        if (page_quiet()) begin
          for (int i = 0; i < FLIP_LINES; i++) begin
            bk_home_req_flit_t flit = req_header(BKH_REQ_UPGRADE, BKH_FLIP_TXN_BASE + i,
                                                 flip_first + BKH_LINE_W'(i), 4'hf);
            flit.nodata = 1'b1;
            push_req(flit);
          end
          flip_phase = 2;
        end
      end
      2: begin
        if (flip_answered == 16'hffff && ack_q.size() == 0 && !srsp_busy) begin
          if (flip_failed != 0) begin
            flip_to_release = flip_granted;
            flips_failed[AGENT]++;
            flip_release();
          end else begin
            flip_phase = 3;
            flip_until = cycle + k.flip_hold;
          end
        end
      end
      3: begin
        // the owner writes the page straight to device memory
        if (chance(5)) begin
          line_addr_t line = flip_first + BKH_LINE_W'($urandom_range(15));
          int s = $urandom_range(3);
          int version = bkh_ref_dev_write(AGENT, wline(line), s);
          bit [511:0] data;
          bkh_ref_pattern(wline(line), s, version, data);
          mem_store[{line, 2'(s)}] = data;
        end
        if (cycle >= flip_until) begin
          flip_to_release = 16'hffff;
          flip_release();
        end
      end
      4: begin
        if ((flip_released & flip_to_release) == flip_to_release) begin
          if (flip_to_release == 16'hffff) flips_done[AGENT]++;
          flip_phase = 0;
        end
      end
      default: ;
    endcase
  endfunction

  function automatic void flip_release();
    for (int i = 0; i < FLIP_LINES; i++)
      if (flip_to_release[i])
        push_req(req_header(BKH_REQ_RELEASE, BKH_FLIP_TXN_BASE + i, flip_first + BKH_LINE_W'(i),
                            4'hf));
    flip_phase = 4;
  endfunction

  // directed commands of the tests
  function automatic bit run_command(input command_t command);
    line_addr_t line = command.line;
    touch(line);
    case (command.kind)
      CMD_REQUEST: return issue(command.op, line, command.mask, 0, command.txn);
      CMD_WRITEBACK: begin
        if ((busy_of(line) & command.mask) != 0) return 0;
        void'(start_writeback(line, command.mask));
        return 1;
      end
      CMD_DROP: begin
        if ((busy_of(line) & command.mask) != 0) return 0;
        void'(drop_clean(line, command.mask));
        return 1;
      end
      CMD_FLIP: return start_flip(line);
      CMD_BAD_REQUEST: begin
        bk_home_req_flit_t flit;
        int txn;
        if ((busy_of(line) & command.mask) != 0 || lines[line].txn >= 0) return 0;
        txn = free_id(mshr_live);
        if (txn < 0) return 0;
        mshr_live[txn] = 1;
        mshr_line[txn] = line;
        mshrs_used++;
        lines[line].txn = txn;
        lines[line].pending |= command.mask;
        flit = req_header(command.op, txn, line, command.mask);
        flit.agent = BKH_AGENT_W'(command.agent_field);
        push_req(flit, 1);
        return 1;
      end
      CMD_RAW_SRSP: begin
        raw_srsp(command.srsp);
        return 1;
      end
      CMD_RAW_WRITEBACK: return raw_writeback(line, command.mask, 0);
      default: return 1;
    endcase
  endfunction

  // random traffic
  function automatic line_addr_t pick_line();
    longint index;
    if (k.sweep) begin
      index = k.line_base + sweep_next;
      sweep_next = (sweep_next + 1) % k.line_count;
    end else begin
      index = k.line_base + k.line_stride * $urandom_range(k.line_count - 1);
    end
    return window_line(index);
  endfunction

  function automatic void random_action();
    int total = k.weight_rd_shared + k.weight_rd_own + k.weight_upgrade + k.weight_writeback +
        k.weight_drop + k.weight_flip;
    int roll;
    line_addr_t line;
    logic [3:0] free;
    if (total == 0) return;
    roll = $urandom_range(total - 1);
    line = pick_line();
    touch(line);
    if (in_flip_page(line)) return;
    free = ~busy_of(line);
    if (roll < k.weight_rd_shared) begin
      if (k.sweep) void'(drop_clean(line, 4'hf));
      void'(issue(BKH_REQ_RD_SHARED, line, pick_sectors(with_state(line, ST_I) & free)));
      return;
    end
    roll -= k.weight_rd_shared;
    if (roll < k.weight_rd_own) begin
      void'(issue(BKH_REQ_RD_OWN, line, pick_sectors(with_state(line, ST_I) & free)));
      return;
    end
    roll -= k.weight_rd_own;
    if (roll < k.weight_upgrade) begin
      void'(issue(BKH_REQ_UPGRADE, line, pick_sectors(with_state(line, ST_S) & free)));
      return;
    end
    roll -= k.weight_upgrade;
    if (roll < k.weight_writeback) begin
      void'(start_writeback(line, pick_sectors(with_state(line, ST_M) & free)));
      return;
    end
    roll -= k.weight_writeback;
    if (roll < k.weight_drop) begin
      void'(drop_clean(line, pick_sectors((with_state(line, ST_S) | with_state(line, ST_E)) & free)));
      return;
    end
    // a flip takes a page of the agent's own flip range when it has one
    if (k.flip_lines > 0) line = window_line(k.flip_base + $urandom_range(k.flip_lines - 1));
    void'(start_flip(line));
  endfunction

  // responses from the home
  function automatic void take_grant();
    int txn = int'(rsp_head.txn);
    logic [3:0] granted = rsp_head.granted;
    logic [3:0] writes;
    line_addr_t line;
    ack_t ack;
    got_grants[AGENT]++;
    if (rsp_head.status == BKH_ERR) got_error_grants[AGENT]++;
    if (txn >= BKH_FLIP_TXN_BASE && txn < BKH_REQ_IDS) begin
      int index = txn - BKH_FLIP_TXN_BASE;
      if (flip_phase != 2 || flip_answered[index]) begin
        agent_error($sformatf("flip grant for txn %0d outside a flip", txn));
        return;
      end
      ref_result(bkh_ref_grant(AGENT, txn, int'(granted), int'(rsp_head.excl), int'(rsp_head.datamask),
                               int'(rsp_head.status), -1, -1, -1, -1), "a flip grant");
      if (rsp_head.status == BKH_ERR) flip_failed[index] = 1;
      flip_got[index] |= granted;
      if (flip_got[index] == 4'hf) begin
        flip_answered[index] = 1;
        flip_granted[index] = !flip_failed[index];
      end
      ack.txn = txn;
      ack.mask = int'(granted);
      ack.due = cycle;
      ack_q.push_back(ack);
      return;
    end
    if (txn >= MSHRS || !mshr_live[txn]) begin
      agent_error($sformatf("grant for txn %0d, which has no request", txn));
      return;
    end
    line = mshr_line[txn];
    if ((lines[line].pending & granted) != granted) begin
      agent_error($sformatf("grant of %b for txn %0d, pending %b", granted, txn, lines[line].pending));
      return;
    end
    ref_result(bkh_ref_grant(AGENT, txn, int'(granted), int'(rsp_head.excl), int'(rsp_head.datamask),
                             int'(rsp_head.status), rsp_version[0], rsp_version[1], rsp_version[2],
                             rsp_version[3]), $sformatf("grant txn %0d line %h", txn, line));
    writes = granted & lines[line].owning;
    for (int s = 0; s < 4; s++) begin
      if (!granted[s]) continue;
      if (rsp_head.status == BKH_ERR) begin
        lines[line].state[s] = ST_I;
        continue;
      end
      lines[line].state[s] = rsp_head.excl[s] ? ST_E : ST_S;
      if (rsp_head.datamask[s]) lines[line].version[s] = rsp_version[s];
      if (writes[s]) begin
        lines[line].version[s] = bkh_ref_write(AGENT, wline(line), s);
        lines[line].state[s] = ST_M;
      end
    end
    lines[line].pending &= ~granted;
    lines[line].owning &= ~granted;
    lines[line].unacked |= granted;
    ack.txn = txn;
    ack.due = cycle + $urandom_range(k.ack_delay);
    for (int s = 0; s < 4; s++) begin
      if (k.ack_split && !granted[s]) continue;
      ack.mask = k.ack_split ? 1 << s : int'(granted);
      ack_q.push_back(ack);
      if (!k.ack_split) break;
    end
  endfunction

  function automatic void take_wb_ack();
    int txn = int'(rsp_head.txn);
    got_wb_acks[AGENT]++;
    if (txn >= BKH_FLIP_TXN_BASE && txn < BKH_REQ_IDS) begin
      int index = txn - BKH_FLIP_TXN_BASE;
      if (flip_phase != 4 || !flip_to_release[index] || flip_released[index]) begin
        agent_error($sformatf("release acknowledge for txn %0d outside a release", txn));
        return;
      end
      ref_result(bkh_ref_wb_ack(AGENT, txn), "a release acknowledge");
      flip_released[index] = 1;
      return;
    end
    if (txn >= WB_IDS || !wbt_live[txn]) begin
      agent_error($sformatf("write-back acknowledge for id %0d, which is not in use", txn));
      return;
    end
    if (!wbt_raw[txn]) begin
      ref_result(bkh_ref_wb_ack(AGENT, txn), "a write-back acknowledge");
      lines[wbt_line[txn]].wb &= ~wbt_mask[txn];
    end
    wbt_live[txn] = 0;
    wbs_used--;
  endfunction

  function automatic void take_rsp_flit(input bk_home_rsp_flit_t flit);
    int version;
    if (rsp_flits == 0) begin
      rsp_head = flit;
      rsp_bad_data = 0;
      for (int s = 0; s < 4; s++) rsp_version[s] = -1;
      rsp_expect = flit.op == BKH_RSP_GRANT ? 2 * $countones(flit.datamask) : 0;
      if (rsp_expect == 0) rsp_expect = 1;
    end else if (flit.agent != rsp_head.agent || flit.op != rsp_head.op || flit.txn != rsp_head.txn ||
                 flit.granted != rsp_head.granted || flit.excl != rsp_head.excl ||
                 flit.datamask != rsp_head.datamask || flit.status != rsp_head.status) begin
      agent_error("response flit header differs from the first flit");
    end
    if (flit.agent != BKH_AGENT_W'(AGENT)) agent_error($sformatf("response for agent %0d", flit.agent));
    if (flit.op == BKH_RSP_GRANT && flit.datamask != 0) begin
      int seen = 0;
      int want_sector = -1;
      for (int s = 0; s < 4; s++)
        if (flit.datamask[s]) begin
          if (seen == rsp_flits / 2) want_sector = s;
          seen++;
        end
      if (int'(flit.sector) != want_sector || int'(flit.half) != rsp_flits % 2)
        agent_error($sformatf("grant flit %0d carries sector %0d half %0d", rsp_flits, flit.sector, flit.half));
      if (int'(flit.txn) < MSHRS && mshr_live[flit.txn] && want_sector >= 0) begin
        version = bkh_ref_decode_half(wline(mshr_line[flit.txn]), int'(flit.sector), int'(flit.half),
                                      flit.data);
        if (flit.half == 0) rsp_version[want_sector] = version;
        else if (rsp_version[want_sector] != version) rsp_version[want_sector] = -2;
      end
    end
    rsp_flits++;
    if (flit.last != (rsp_flits == rsp_expect))
      agent_error($sformatf("response flit %0d of %0d has last %0b", rsp_flits, rsp_expect, flit.last));
    if (rsp_flits == rsp_expect || flit.last) begin
      rsp_flits = 0;
      if (rsp_head.op == BKH_RSP_GRANT) take_grant();
      else take_wb_ack();
    end
  endfunction

  // snoops
  function automatic void answer_snoop(input bk_home_snp_t snoop);
    srsp_msg_t msg;
    bk_home_srsp_flit_t head = '0;
    bk_home_srsp_flit_t flit;
    line_addr_t line = snoop.line;
    logic [3:0] kept = '0;
    logic [3:0] datamask = '0;
    logic [3:0] wbpend = '0;
    int versions[4];
    bit device = in_flip_page(line) && flip_phase == 3;
    touch(line);
    for (int s = 0; s < 4; s++) begin
      versions[s] = lines[line].version[s];
      if (!snoop.mask[s] || device) continue;
      if (lines[line].victim[s]) begin
        datamask[s] = 1;
        lines[line].victim[s] = 0;
        lines[line].state[s] = ST_I;
      end else if (lines[line].wb[s]) begin
        wbpend[s] = 1;
      end else begin
        case (lines[line].state[s])
          ST_M: begin
            datamask[s] = 1;
            kept[s] = snoop.op == BKH_SNP_SHARED;
          end
          ST_E, ST_S: kept[s] = snoop.op == BKH_SNP_SHARED;
          default: ;
        endcase
        lines[line].state[s] = kept[s] ? ST_S : ST_I;
      end
    end
    if (device) agent_error($sformatf("snoop to line %h in device bias", line));
    ref_result(bkh_ref_snoop_resp(AGENT, int'(snoop.id), int'(kept), int'(datamask), int'(wbpend), int'(device)),
               $sformatf("snoop response id %0d line %h", snoop.id, line));
    head.agent = BKH_AGENT_W'(AGENT);
    head.op = BKH_SRSP_SNOOP;
    head.id = snoop.id;
    head.mask = snoop.mask;
    head.kept_s = kept;
    head.datamask = datamask;
    head.wbpend = wbpend;
    head.error = device;
    head.last = 1'b1;
    if (datamask == 0) begin
      msg.flits.push_back(head);
    end else begin
      int last_sector = 0;
      for (int s = 0; s < 4; s++) if (datamask[s]) last_sector = s;
      for (int s = 0; s < 4; s++) begin
        bit [511:0] data;
        if (!datamask[s]) continue;
        bkh_ref_pattern(wline(line), s, versions[s], data);
        for (int h = 0; h < 2; h++) begin
          flit = head;
          flit.sector = 2'(s);
          flit.half = 1'(h);
          flit.last = s == last_sector && h == 1;
          flit.data = data[256*h+:256];
          msg.flits.push_back(flit);
        end
      end
    end
    msg.snoop_id = int'(snoop.id);
    msg.ack_txn = -1;
    snoop_rsp_q.push_back(msg);
  endfunction

  function automatic void take_snoop(input bk_home_snp_t snoop);
    snoop_item_t item;
    got_snoops[AGENT]++;
    if (snoop.agent != BKH_AGENT_W'(AGENT)) agent_error($sformatf("snoop for agent %0d", snoop.agent));
    if (int'(snoop.id) >= SNOOPS) agent_error($sformatf("snoop id %0d outside the pool of %0d", snoop.id, SNOOPS));
    if (snoop_live[snoop.id]) agent_error($sformatf("snoop id %0d reused while outstanding", snoop.id));
    if (snoops_open >= SNOOPS) agent_error($sformatf("snoop with %0d already outstanding", snoops_open));
    ref_result(bkh_ref_snoop(AGENT, int'(snoop.op), int'(snoop.id), wline(snoop.line), int'(snoop.mask)),
               $sformatf("snoop id %0d line %h mask %b", snoop.id, snoop.line, snoop.mask));
    snoop_live[snoop.id] = 1;
    snoops_open++;
    if (snoops_open > max_snoops_open[AGENT]) max_snoops_open[AGENT] = snoops_open;
    item.snoop = snoop;
    item.due = cycle + $urandom_range(k.snoop_delay);
    snoop_q.push_back(item);
  endfunction

  // snoop responses before acknowledges
  function automatic bit next_srsp();
    if (snoop_rsp_q.size() != 0) begin
      srsp_cur = snoop_rsp_q.pop_front();
      return 1;
    end
    foreach (ack_q[i]) begin
      if (k.ack_hold && (ack_q[i].txn != k.ack_pass_txn || k.ack_pass_count <= 0)) continue;
      if (ack_q[i].due <= cycle) begin
        bk_home_srsp_flit_t flit = '0;
        if (k.ack_hold) begin
          k.ack_pass_count--;
          knobs[AGENT].ack_pass_count--;
        end
        flit.agent = BKH_AGENT_W'(AGENT);
        flit.op = BKH_SRSP_COMPACK;
        flit.id = BKH_SNP_ID_W'(ack_q[i].txn);
        flit.mask = 4'(ack_q[i].mask);
        flit.last = 1'b1;
        srsp_cur.flits = {};
        srsp_cur.snoop_id = -1;
        srsp_cur.ack_txn = ack_q[i].txn;
        ack_q.delete(i);
        if (k.ack_merge)
          for (int j = ack_q.size() - 1; j >= 0; j--)
            if (ack_q[j].txn == srsp_cur.ack_txn && ack_q[j].due <= cycle) begin
              flit.mask |= 4'(ack_q[j].mask);
              ack_q.delete(j);
            end
        srsp_cur.flits.push_back(flit);
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic void acked(input int txn, input logic [3:0] mask);
    line_addr_t line;
    ref_result(bkh_ref_comp_ack(AGENT, txn, int'(mask)), $sformatf("acknowledge of txn %0d", txn));
    if (txn >= BKH_FLIP_TXN_BASE) return;
    line = mshr_line[txn];
    lines[line].unacked &= ~mask;
    if (lines[line].pending == 0 && lines[line].unacked == 0) begin
      lines[line].txn = -1;
      mshr_live[txn] = 0;
      mshrs_used--;
    end
  endfunction

  function automatic void clear_all();
    lines.delete();
    for (int i = 0; i < MSHRS; i++) mshr_live[i] = 0;
    for (int i = 0; i < WB_IDS; i++) wbt_live[i] = 0;
    for (int i = 0; i < 256; i++) snoop_live[i] = 0;
    mshrs_used = 0;
    wbs_used = 0;
    snoops_open = 0;
    req_q.delete();
    snoop_rsp_q.delete();
    ack_q.delete();
    victim_q.delete();
    snoop_q.delete();
    srsp_busy = 0;
    rsp_flits = 0;
    flip_phase = 0;
    sweep_next = 0;
  endfunction

  function automatic int outstanding();
    return mshrs_used + wbs_used + req_q.size() + victim_q.size() + snoop_q.size() + ack_q.size() +
        snoop_rsp_q.size() + int'(srsp_busy) + int'(flip_phase != 0) + snoops_open +
        commands[AGENT].size();
  endfunction

  initial clear_all();

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_all();
      req_valid <= 1'b0;
      req <= '0;
      rsp_ready <= 1'b0;
      snp_ready <= 1'b0;
      srsp_valid <= 1'b0;
      srsp <= '0;
    end else if (manual[AGENT]) begin
      if (req_valid && req_ready) void'(manual_req[AGENT].pop_front());
      if (rsp_valid && rsp_ready) manual_rsp[AGENT].push_back(rsp);
      if (snp_valid && snp_ready) manual_snp[AGENT].push_back(snp);
      if (srsp_valid && srsp_ready) void'(manual_srsp[AGENT].pop_front());
      open_work[AGENT] = manual_req[AGENT].size() + manual_srsp[AGENT].size();
      req_valid <= manual_req[AGENT].size() != 0;
      req <= manual_req[AGENT].size() != 0 ? manual_req[AGENT][0] : '0;
      rsp_ready <= 1'b1;
      snp_ready <= 1'b1;
      srsp_valid <= manual_srsp[AGENT].size() != 0;
      srsp <= manual_srsp[AGENT].size() != 0 ? manual_srsp[AGENT][0] : '0;
    end else begin
      k = knobs[AGENT];

      // handshakes of the cycle that ends
      if (req_valid && req_ready) begin
        automatic req_item_t item = req_q.pop_front();
        automatic bk_home_req_flit_t flit = item.flit;
        if (flit.last) taken_by_op[flit.op]++;
        if (flit.last && flit.op != BKH_REQ_WRITEBACK) begin
          automatic int bad = flit.agent != BKH_AGENT_W'(AGENT) || flit.line[BKH_LINE_W-1:BKH_WLINE_W] != window_base ||
              item.raw || window_state == 0 ? 1 : window_state == 1 ? 2 : 0;
          ref_result(bkh_ref_request(AGENT, int'(flit.txn), int'(flit.op), wline(flit.line), int'(flit.mask),
                                     int'(flit.nodata), bad), "a request");
        end
      end
      if (rsp_valid && rsp_ready) take_rsp_flit(rsp);
      if (snp_valid && snp_ready) take_snoop(snp);
      if (srsp_valid && srsp_ready) begin
        automatic bk_home_srsp_flit_t flit = srsp_cur.flits.pop_front();
        if (flit.last) begin
          if (srsp_cur.snoop_id >= 0) begin
            snoop_live[srsp_cur.snoop_id] = 0;
            snoops_open--;
          end
          if (srsp_cur.ack_txn >= 0) acked(srsp_cur.ack_txn, flit.mask);
        end
        if (srsp_cur.flits.size() == 0) srsp_busy = 0;
      end

      // work of the agent
      while (snoop_q.size() != 0 && snoop_q[0].due <= cycle) begin
        automatic snoop_item_t item = snoop_q.pop_front();
        answer_snoop(item.snoop);
      end
      for (int i = 0; i < victim_q.size(); i++) begin
        if (victim_q[i].due <= cycle && commit_victim(victim_q[i].line)) begin
          victim_q.delete(i);
          i--;
        end
      end
      if (flip_phase != 0) flip_step();
      if (commands[AGENT].size() != 0 && req_q.size() < k.command_room)
        if (run_command(commands[AGENT][0])) void'(commands[AGENT].pop_front());
      if (k.enable && req_q.size() < 4 && mshrs_used + wbs_used < k.max_outstanding && chance(k.rate))
        random_action();
      open_work[AGENT] = outstanding();

      // outputs of the next cycle
      if (req_q.size() != 0 && ((req_valid && !req_ready) || (!k.req_hold && (req_valid || !chance(k.req_gap)))))
      begin
        req_valid <= 1'b1;
        req <= req_q[0].flit;
      end else begin
        req_valid <= 1'b0;
        req <= '0;
      end
      rsp_ready <= !chance(k.rsp_stall);
      snp_ready <= !chance(k.snp_stall);
      if (!srsp_busy) srsp_busy = next_srsp();
      if (srsp_busy) begin
        srsp_valid <= 1'b1;
        srsp <= srsp_cur.flits[0];
      end else begin
        srsp_valid <= 1'b0;
        srsp <= '0;
      end
    end
  end

endmodule
