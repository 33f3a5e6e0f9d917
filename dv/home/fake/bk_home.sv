// behavioural home for checking the bench itself: unbounded filter, one burst per sector
module bk_home
  import bk_home_pkg::*;
#(
    parameter bk_home_cfg_t CFG = BKH_CFG_DEFAULT,
    parameter type req_flit_t = bk_home_req_flit_t,
    parameter type rsp_flit_t = bk_home_rsp_flit_t,
    parameter type snp_t = bk_home_snp_t,
    parameter type srsp_flit_t = bk_home_srsp_flit_t,
    parameter type axi_ax_t = bk_home_axi_ax_t,
    parameter type axi_w_t = bk_home_axi_w_t,
    parameter type axi_r_t = bk_home_axi_r_t,
    parameter type axi_b_t = bk_home_axi_b_t
) (
    input logic clk,
    input logic rst_n,

    input  logic [CFG.agents-1:0] agt_req_valid,
    input  req_flit_t             agt_req        [CFG.agents],
    output logic [CFG.agents-1:0] agt_req_ready,
    output logic [CFG.agents-1:0] agt_rsp_valid,
    output rsp_flit_t             agt_rsp        [CFG.agents],
    input  logic [CFG.agents-1:0] agt_rsp_ready,
    output logic [CFG.agents-1:0] agt_snp_valid,
    output snp_t                  agt_snp        [CFG.agents],
    input  logic [CFG.agents-1:0] agt_snp_ready,
    input  logic [CFG.agents-1:0] agt_srsp_valid,
    input  srsp_flit_t            agt_srsp       [CFG.agents],
    output logic [CFG.agents-1:0] agt_srsp_ready,

    output logic    axi_ar_valid,
    output axi_ax_t axi_ar,
    input  logic    axi_ar_ready,
    input  logic    axi_r_valid,
    input  axi_r_t  axi_r,
    output logic    axi_r_ready,
    output logic    axi_aw_valid,
    output axi_ax_t axi_aw,
    input  logic    axi_aw_ready,
    output logic    axi_w_valid,
    output axi_w_t  axi_w,
    input  logic    axi_w_ready,
    input  logic    axi_b_valid,
    input  axi_b_t  axi_b,
    output logic    axi_b_ready,

    input  logic        apb_psel,
    input  logic        apb_penable,
    input  logic        apb_pwrite,
    input  logic [11:0] apb_paddr,
    input  logic [31:0] apb_pwdata,
    input  logic [3:0]  apb_pstrb,
    input  logic [2:0]  apb_pprot,
    output logic [31:0] apb_prdata,
    output logic        apb_pready,
    output logic        apb_pslverr,

    output logic irq
);

  localparam int A = CFG.agents;

  typedef logic [BKH_LINE_W+1:0] key_t;

  // one transaction: the sectors of one decision of one request
  class txn_c;
    int agent;
    int txn;
    bkh_req_op_e op;
    bit nodata;
    logic [BKH_LINE_W-1:0] line;
    logic [3:0] mask;
    logic [3:0] need_data;
    logic [3:0] have_data;
    logic [3:0] mem_after_snoop;
    logic [3:0] reading;
    logic [3:0] granted;
    logic [3:0] acked;
    logic [3:0] excl;
    bit [511:0] data[4];
    logic [3:0] snoop_wait[16];
    logic [3:0] wb_wait[16];
    logic [3:0] wb_got[16];
    logic [3:0] finished;
    int writes;
  endclass

  typedef struct {
    int agent;
    int txn;
    bkh_req_op_e op;
    bit nodata;
    logic [BKH_LINE_W-1:0] line;
    logic [3:0] mask;
  } req_t;

  typedef struct {
    txn_c t;
    int wb_agent;
    int wb_txn;
    logic [BKH_LINE_W-1:0] line;
    int sector;
    bit [511:0] data;
  } write_t;

  typedef struct {
    int agent;
    int txn;
    int writes;
    bit done;
  } wb_ack_t;

  logic [15:0] sharers[key_t];
  bit exclusive[key_t];
  txn_c holder[key_t];
  int wb_holder[key_t];
  req_t waiters[key_t][$];
  int owner[logic [BKH_LINE_W-1:0]];
  logic [3:0] flip_got[logic [BKH_LINE_W-1:0]];

  req_t ops[$];
  req_flit_t req_buf[A][$];
  srsp_flit_t srsp_buf[A][$];
  rsp_flit_t rsp_q[A][$];
  snp_t snp_q[A][$];
  bit snp_busy[A][8];
  txn_c snp_owner[A][8];
  snp_t snp_pending[A][$];
  txn_c snp_pending_t[A][$];
  write_t writes_q[$];
  write_t writes_out[128];
  bit write_live[128];
  txn_c reads_out[128];
  int read_sector[128];
  logic [BKH_LINE_W-1:0] read_line[128];
  bit read_live[128];
  axi_ax_t ar_q[$];
  axi_ax_t aw_q[$];
  axi_w_t w_q[$];
  wb_ack_t wb_acks[$];
  txn_c txns[$];
  logic [3:0] error_open[longint];

  logic [31:0] window_lo;
  logic [31:0] window_hi;
  logic [31:0] err_status;
  logic [31:0] err_count;
  longint counters[BKH_COUNTERS];
  logic [31:0] cnt_hi;
  int init_count;
  bit apb_done;

  function automatic key_t key(input logic [BKH_LINE_W-1:0] line, input int sector);
    return {line, 2'(sector)};
  endfunction

  function automatic void record(input int code);
    err_status[code] = 1'b1;
    err_count++;
  endfunction

  function automatic bit in_window(input logic [BKH_LINE_W-1:0] line);
    return window_lo[0] && line[39:20] == {window_hi[15:0], window_lo[31:28]};
  endfunction

  function automatic void grant(input int agent, input int txn, input logic [3:0] granted,
                                input logic [3:0] excl, input logic [3:0] datamask, input bit error,
                                input txn_c t);
    rsp_flit_t flit = '0;
    int last = 0;
    flit.agent = BKH_AGENT_W'(agent);
    flit.op = type(flit.op)'(BKH_RSP_GRANT);
    flit.txn = BKH_TXN_W'(txn);
    flit.granted = granted;
    flit.excl = excl;
    flit.datamask = datamask;
    flit.status = type(flit.status)'(error ? BKH_ERR : BKH_OK);
    if (error) begin
      counters[8]++;
      error_open[{agent, txn}] = (error_open.exists({agent, txn}) ? error_open[{agent, txn}] : 4'h0) | granted;
    end
    if (datamask == 0) begin
      flit.last = 1'b1;
      rsp_q[agent].push_back(flit);
      return;
    end
    for (int s = 0; s < 4; s++) if (datamask[s]) last = s;
    for (int s = 0; s < 4; s++)
      if (datamask[s])
        for (int h = 0; h < 2; h++) begin
          rsp_flit_t beat = flit;
          beat.sector = 2'(s);
          beat.half = 1'(h);
          beat.last = s == last && h == 1;
          beat.data = t.data[s][256*h+:256];
          rsp_q[agent].push_back(beat);
        end
  endfunction

  function automatic void wb_ack(input int agent, input int txn);
    rsp_flit_t flit = '0;
    flit.agent = BKH_AGENT_W'(agent);
    flit.op = type(flit.op)'(BKH_RSP_WB_ACK);
    flit.txn = BKH_TXN_W'(txn);
    flit.last = 1'b1;
    rsp_q[agent].push_back(flit);
  endfunction

  function automatic void send_snoop(input int agent, input bkh_snp_op_e op, input txn_c t,
                                     input logic [3:0] mask);
    snp_t snoop = '0;
    snoop.agent = BKH_AGENT_W'(agent);
    snoop.op = type(snoop.op)'(op);
    snoop.line = t.line;
    snoop.mask = mask;
    t.snoop_wait[agent] |= mask;
    snp_pending[agent].push_back(snoop);
    snp_pending_t[agent].push_back(t);
  endfunction

  function automatic void mem_read(input txn_c t, input int sector);
    for (int id = 0; id < 128; id++)
      if (!read_live[id]) begin
        axi_ax_t ar = '0;
        read_live[id] = 1;
        reads_out[id] = t;
        read_sector[id] = sector;
        read_line[id] = t.line;
        ar.id = BKH_AXI_ID_W'(id);
        ar.addr = {t.line, 2'(sector), 6'h0};
        ar.size = BKH_AXI_SIZE_64B;
        ar.burst = BKH_AXI_BURST_INCR;
        ar_q.push_back(ar);
        t.reading[sector] = 1;
        return;
      end
    $fatal(1, "fake home: out of read ids");
  endfunction

  function automatic void mem_write(input txn_c t, input int wb_agent, input int wb_txn,
                                    input logic [BKH_LINE_W-1:0] line, input int sector, input bit [511:0] data);
    write_t item;
    item.t = t;
    item.wb_agent = wb_agent;
    item.wb_txn = wb_txn;
    item.line = line;
    item.sector = sector;
    item.data = data;
    if (t != null) t.writes++;
    writes_q.push_back(item);
  endfunction

  // a sector whose snoops and data are in is granted; the grant of a flip also waits for its writes
  function automatic void try_grant(input txn_c t);
    logic [3:0] ready = '0;
    bit snooping = 0;
    for (int a = 0; a < A; a++) if (t.snoop_wait[a] != 0 || t.wb_wait[a] != 0) snooping = 1;
    if (snooping) return;
    for (int s = 0; s < 4; s++) begin
      if (!t.mask[s] || t.granted[s]) continue;
      if (t.need_data[s] && !t.have_data[s]) begin
        if (!t.reading[s]) mem_read(t, s);
        continue;
      end
      ready[s] = 1;
    end
    if (t.nodata && (t.writes != 0 || ready != t.mask)) return;
    if (ready == 0) return;
    if (t.nodata) begin
      for (int s = 0; s < 4; s++)
        if (t.mask[s]) begin
          sharers.delete(key(t.line, s));
          exclusive.delete(key(t.line, s));
        end
      flip_got[t.line] = (flip_got.exists(t.line) ? flip_got[t.line] : 4'h0) | t.mask;
      if (flip_got[t.line] == 4'hf) begin
        owner[t.line] = t.agent;
        flip_got.delete(t.line);
      end
    end
    grant(t.agent, t.txn, ready, ready & t.excl, ready & t.need_data, 0, t);
    t.granted |= ready;
  endfunction

  function automatic void finish_sector(input logic [BKH_LINE_W-1:0] line, input int sector);
    key_t k = key(line, sector);
    holder.delete(k);
    wb_holder.delete(k);
    if (waiters.exists(k) && waiters[k].size() != 0) begin
      req_t woken = waiters[k].pop_front();
      ops.push_front(woken);
    end
  endfunction

  function automatic void try_end(input txn_c t);
    for (int s = 0; s < 4; s++)
      if (t.mask[s] && t.acked[s] && t.writes == 0 && !t.finished[s]) begin
        t.finished[s] = 1;
        finish_sector(t.line, s);
      end
    if (t.finished == t.mask)
      foreach (txns[i])
        if (txns[i] == t) begin
          txns.delete(i);
          break;
        end
  endfunction

  function automatic void decide(input req_t r);
    logic [3:0] serve = '0;
    logic [3:0] errors = '0;
    txn_c t;
    bkh_snp_op_e snoop_op;
    logic [3:0] per_agent[16];
    if (!in_window(r.line)) begin
      record(BKH_ERR_WINDOW);
      grant(r.agent, r.txn, r.mask, 0, 0, 1, null);
      return;
    end
    if (r.nodata)
      for (int s = 0; s < 4; s++) begin
        key_t k = key(r.line, s);
        if (holder.exists(k) || wb_holder.exists(k)) begin
          waiters[k].push_back(r);
          return;
        end
      end
    for (int s = 0; s < 4; s++) begin
      key_t k = key(r.line, s);
      if (!r.mask[s]) continue;
      if (owner.exists(r.line) && owner[r.line] >= 0 && owner[r.line] != r.agent) errors[s] = 1;
      else if (holder.exists(k) || wb_holder.exists(k)) waiters[k].push_back('{r.agent, r.txn, r.op, r.nodata,
                                                                                r.line, 4'(1 << s)});
      else serve[s] = 1;
    end
    if (errors != 0) begin
      grant(r.agent, r.txn, errors, 0, 0, 1, null);
      for (int s = 0; s < 4; s++)
        if (errors[s] && waiters.exists(key(r.line, s)) && waiters[key(r.line, s)].size() != 0)
          ops.push_front(waiters[key(r.line, s)].pop_front());
    end
    if (serve == 0) return;
    t = new();
    t.agent = r.agent;
    t.txn = r.txn;
    t.op = r.op;
    t.nodata = r.nodata;
    t.line = r.line;
    t.mask = serve;
    t.writes = 0;
    t.finished = 0;
    t.granted = 0;
    t.acked = 0;
    t.have_data = 0;
    t.need_data = 0;
    t.reading = 0;
    t.excl = 0;
    t.mem_after_snoop = 0;
    for (int a = 0; a < 16; a++) begin
      per_agent[a] = 0;
      t.snoop_wait[a] = 0;
      t.wb_wait[a] = 0;
      t.wb_got[a] = 0;
    end
    snoop_op = r.op == BKH_REQ_RD_SHARED ? BKH_SNP_SHARED : BKH_SNP_INV;
    for (int s = 0; s < 4; s++) begin
      key_t k = key(r.line, s);
      logic [15:0] listed = sharers.exists(k) ? sharers[k] : 16'h0;
      logic [15:0] others = listed & ~16'(1 << r.agent);
      bit other_excl = exclusive.exists(k) && exclusive[k] && others != 0;
      if (!serve[s]) continue;
      holder[k] = t;
      case (r.op)
        BKH_REQ_RD_SHARED: begin
          t.need_data[s] = 1;
          if (other_excl) begin
            for (int a = 0; a < A; a++) if (others[a]) per_agent[a][s] = 1;
            t.mem_after_snoop[s] = 1;
          end
          t.excl[s] = others == 0;
          sharers[k] = t.excl[s] ? 16'(1 << r.agent) : listed | 16'(1 << r.agent);
          exclusive[k] = t.excl[s];
        end
        default: begin
          t.need_data[s] = r.nodata ? 0 : r.op == BKH_REQ_UPGRADE ? !listed[r.agent] : 1;
          for (int a = 0; a < A; a++) if (others[a]) per_agent[a][s] = 1;
          t.excl[s] = 1;
          if (!r.nodata) begin
            sharers[k] = 16'(1 << r.agent) | others;
            exclusive[k] = 1;
          end
        end
      endcase
    end
    for (int a = 0; a < A; a++) if (per_agent[a] != 0) send_snoop(a, snoop_op, t, per_agent[a]);
    txns.push_back(t);
    for (int s = 0; s < 4; s++)
      if (t.need_data[s] && !(r.op == BKH_REQ_RD_SHARED && t.mem_after_snoop[s]) && per_agent_any(per_agent, s) == 0)
        mem_read(t, s);
    try_grant(t);
  endfunction

  function automatic int per_agent_any(input logic [3:0] per_agent[16], input int s);
    int count = 0;
    for (int a = 0; a < 16; a++) if (per_agent[a][s]) count++;
    return count;
  endfunction

  function automatic void take_writeback(input int agent, input req_flit_t head, input bit [511:0] data[4]);
    wb_ack_t ack;
    int writes = 0;
    if (!in_window(head.line)) begin
      record(BKH_ERR_WINDOW);
      wb_ack(agent, head.txn);
      return;
    end
    for (int s = 0; s < 4; s++) begin
      key_t k = key(head.line, s);
      if (!head.mask[s]) continue;
      if (holder.exists(k) && (holder[k].snoop_wait[agent][s] || holder[k].wb_wait[agent][s] ||
                               snoop_queued(agent, holder[k], s))) continue;
      if (holder.exists(k) && holder[k].agent == agent) continue;
      if (!holder.exists(k) && !wb_holder.exists(k) && sharers.exists(k) && sharers[k] == 16'(1 << agent) &&
          exclusive[k])
        continue;
      record(BKH_ERR_WB_OWNER);
      wb_ack(agent, head.txn);
      return;
    end
    ack.agent = agent;
    ack.txn = head.txn;
    ack.done = 0;
    for (int s = 0; s < 4; s++) begin
      key_t k = key(head.line, s);
      if (!head.mask[s]) continue;
      writes++;
      if (holder.exists(k)) begin
        txn_c t = holder[k];
        if (sharers.exists(k)) sharers[k][agent] = 0;
        t.wb_wait[agent][s] = 0;
        t.wb_got[agent][s] = 1;
        t.data[s] = data[s];
        t.have_data[s] = 1;
        mem_write(t, agent, head.txn, head.line, s, data[s]);
        try_grant(t);
      end else begin
        wb_holder[k] = 1;
        sharers.delete(k);
        exclusive.delete(k);
        mem_write(null, agent, head.txn, head.line, s, data[s]);
      end
    end
    ack.writes = writes;
    wb_acks.push_back(ack);
  endfunction

  function automatic bit snoop_queued(input int agent, input txn_c t, input int s);
    for (int i = 0; i < snp_pending_t[agent].size(); i++) if (snp_pending_t[agent][i] == t && snp_pending[agent][i].mask[s]) return 1;
    return 0;
  endfunction

  function automatic void take_srsp(input int agent, input srsp_flit_t flits[$]);
    srsp_flit_t head = flits[0];
    if (head.op == BKH_SRSP_COMPACK) begin
      bit matched = 0;
      longint id = {agent, int'(head.id)};
      if (error_open.exists(id) && (error_open[id] & head.mask) != 0) begin
        error_open[id] &= ~head.mask;
        matched = 1;
      end
      foreach (txns[i]) begin
        txn_c t = txns[i];
        if (t.agent == agent && t.txn == int'(head.id) && (t.granted & head.mask & ~t.acked) != 0) begin
          t.acked |= t.granted & head.mask;
          matched = 1;
          try_end(t);
        end
      end
      if (!matched) record(BKH_ERR_ACK_MATCH);
      return;
    end
    if (int'(head.id) >= 8 || !snp_busy[agent][head.id]) begin
      record(BKH_ERR_SNP_MATCH);
      return;
    end
    begin
      txn_c t = snp_owner[agent][head.id];
      snp_busy[agent][head.id] = 0;
      for (int s = 0; s < 4; s++) begin
        key_t k = key(t.line, s);
        if (!t.snoop_wait[agent][s]) continue;
        t.snoop_wait[agent][s] = 0;
        if (head.datamask[s]) begin
          foreach (flits[i])
            if (flits[i].sector == 2'(s)) t.data[s][256*flits[i].half+:256] = flits[i].data;
          t.have_data[s] = t.need_data[s];
          mem_write(t, -1, 0, t.line, s, t.data[s]);
        end
        if (head.wbpend[s]) t.wb_wait[agent][s] = !t.wb_got[agent][s];
        if (!head.kept_s[s] && !head.wbpend[s] && sharers.exists(k)) sharers[k][agent] = 0;
        if (head.kept_s[s] && exclusive.exists(k) && sharers[k] != 16'(1 << agent)) exclusive[k] = 0;
      end
      try_grant(t);
    end
  endfunction


  // registers
  function automatic logic [31:0] reg_read(input logic [11:0] addr, output bit error);
    error = 0;
    case (addr)
      BKH_REG_ID: return BKH_ID_VALUE;
      BKH_REG_STATUS: return {31'h0, init_count == 0};
      BKH_REG_WINDOW_LO: return window_lo;
      BKH_REG_WINDOW_HI: return window_hi;
      BKH_REG_ERR_STATUS: return err_status;
      BKH_REG_ERR_COUNT: return err_count;
      BKH_REG_CNT_HI: return cnt_hi;
      default: begin
        if (addr >= BKH_REG_COUNTER_BASE && addr < BKH_REG_COUNTER_BASE + 4 * BKH_COUNTERS) begin
          longint value = counters[(addr - BKH_REG_COUNTER_BASE) / 4];
          cnt_hi = value[63:32];
          return value[31:0];
        end
        error = 1;
        return 0;
      end
    endcase
  endfunction

  initial begin
    agt_req_ready = '0;
    agt_srsp_ready = '0;
    agt_rsp_valid = '0;
    agt_snp_valid = '0;
    for (int a = 0; a < A; a++) begin
      agt_rsp[a] = '0;
      agt_snp[a] = '0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sharers.delete();
      exclusive.delete();
      holder.delete();
      wb_holder.delete();
      waiters.delete();
      owner.delete();
      flip_got.delete();
      ops.delete();
      for (int a = 0; a < A; a++) begin
        req_buf[a].delete();
        srsp_buf[a].delete();
        rsp_q[a].delete();
        snp_q[a].delete();
        snp_pending[a].delete();
        snp_pending_t[a].delete();
        for (int i = 0; i < 8; i++) snp_busy[a][i] = 0;
      end
      writes_q.delete();
      for (int i = 0; i < 128; i++) begin
        write_live[i] = 0;
        read_live[i] = 0;
      end
      ar_q.delete();
      aw_q.delete();
      w_q.delete();
      wb_acks.delete();
      txns.delete();
      error_open.delete();
      window_lo = 0;
      window_hi = 0;
      err_status = 0;
      err_count = 0;
      for (int i = 0; i < BKH_COUNTERS; i++) counters[i] = 0;
      init_count = CFG.init_cycles;
      apb_done = 0;
      agt_req_ready <= '0;
      agt_srsp_ready <= '0;
      agt_rsp_valid <= '0;
      agt_snp_valid <= '0;
      axi_ar_valid <= 0;
      axi_aw_valid <= 0;
      axi_w_valid <= 0;
      axi_r_ready <= 0;
      axi_b_ready <= 0;
      apb_pready <= 0;
      apb_prdata <= 0;
      apb_pslverr <= 0;
      irq <= 0;
    end else begin
      if (init_count > 0) init_count--;

      // channel handshakes
      for (int a = 0; a < A; a++) begin
        if (agt_req_valid[a] && agt_req_ready[a]) begin
          req_buf[a].push_back(agt_req[a]);
          if (agt_req[a].last) begin
            automatic req_flit_t head = req_buf[a][0];
            counters[head.op == BKH_REQ_RELEASE ? 0 : int'(head.op)] += head.op == BKH_REQ_RELEASE ? 0 : 1;
            if (head.agent != BKH_AGENT_W'(a)) begin
              record(BKH_ERR_AGENT);
              if (head.op == BKH_REQ_WRITEBACK || head.op == BKH_REQ_RELEASE) wb_ack(a, head.txn);
              else grant(a, head.txn, head.mask, 0, 0, 1, null);
            end else if (head.op == BKH_REQ_WRITEBACK) begin
              bit [511:0] data[4];
              for (int i = 0; i < req_buf[a].size(); i++) data[req_buf[a][i].sector][256*req_buf[a][i].half+:256] = req_buf[a][i].data;
              take_writeback(a, head, data);
            end else if (head.op == BKH_REQ_RELEASE) begin
              owner[head.line] = -1;
              wb_ack(a, head.txn);
            end else begin
              ops.push_back('{a, int'(head.txn), bkh_req_op_e'(head.op), head.nodata, head.line, head.mask});
            end
            req_buf[a].delete();
          end
        end
        if (agt_srsp_valid[a] && agt_srsp_ready[a]) begin
          srsp_buf[a].push_back(agt_srsp[a]);
          if (agt_srsp[a].last) begin
            take_srsp(a, srsp_buf[a]);
            srsp_buf[a].delete();
          end
        end
        if (agt_rsp_valid[a] && agt_rsp_ready[a]) void'(rsp_q[a].pop_front());
        if (agt_snp_valid[a] && agt_snp_ready[a]) begin
          void'(snp_q[a].pop_front());
          counters[4]++;
        end
      end
      if (axi_ar_valid && axi_ar_ready) begin
        void'(ar_q.pop_front());
        counters[6]++;
      end
      if (axi_aw_valid && axi_aw_ready) begin
        void'(aw_q.pop_front());
        counters[7]++;
      end
      if (axi_w_valid && axi_w_ready) void'(w_q.pop_front());
      if (axi_r_valid && axi_r_ready) begin
        automatic int id = int'(axi_r.id);
        automatic txn_c t = reads_out[id];
        automatic int s = read_sector[id];
        read_live[id] = 0;
        t.reading[s] = 0;
        if (axi_r.resp != BKH_AXI_OKAY) begin
          record(BKH_ERR_AXI_READ);
          grant(t.agent, t.txn, 4'(1 << s), 0, 0, 1, null);
          t.granted[s] = 1;
          t.need_data[s] = 0;
          t.acked[s] = 1;
          try_end(t);
        end else begin
          t.data[s] = axi_r.data;
          t.have_data[s] = 1;
          try_grant(t);
        end
      end
      if (axi_b_valid && axi_b_ready) begin
        automatic write_t item = writes_out[axi_b.id];
        write_live[axi_b.id] = 0;
        if (axi_b.resp != BKH_AXI_OKAY) record(BKH_ERR_AXI_WRITE);
        if (item.t != null) begin
          item.t.writes--;
          try_grant(item.t);
          try_end(item.t);
        end else begin
          finish_sector(item.line, item.sector);
        end
        if (item.wb_agent >= 0)
          foreach (wb_acks[i])
            if (wb_acks[i].agent == item.wb_agent && wb_acks[i].txn == item.wb_txn && !wb_acks[i].done) begin
              wb_acks[i].writes--;
              if (wb_acks[i].writes == 0) begin
                wb_ack(item.wb_agent, item.wb_txn);
                wb_acks.delete(i);
              end
              break;
            end
      end

      // one decision a cycle
      if (init_count == 0 && ops.size() != 0) decide(ops.pop_front());

      // snoop ids
      for (int a = 0; a < A; a++)
        while (snp_pending[a].size() != 0) begin
          automatic int id = -1;
          for (int i = 0; i < 8; i++) if (!snp_busy[a][i] && id < 0) id = i;
          if (id < 0) break;
          begin
            automatic snp_t snoop = snp_pending[a].pop_front();
            snoop.id = BKH_SNP_ID_W'(id);
            snp_busy[a][id] = 1;
            snp_owner[a][id] = snp_pending_t[a].pop_front();
            snp_q[a].push_back(snoop);
          end
        end

      // writes to the AXI queues
      while (writes_q.size() != 0) begin
        automatic int id = -1;
        automatic bit same = 0;
        for (int i = 0; i < 128; i++) if (!write_live[i] && id < 0) id = i;
        for (int i = 0; i < 128; i++)
          if (write_live[i] && writes_out[i].line == writes_q[0].line && writes_out[i].sector == writes_q[0].sector)
            same = 1;
        if (id < 0 || same) break;
        begin
          automatic write_t item = writes_q.pop_front();
          automatic axi_ax_t aw = '0;
          axi_w_t w;
          write_live[id] = 1;
          writes_out[id] = item;
          aw.id = BKH_AXI_ID_W'(id);
          aw.addr = {item.line, 2'(item.sector), 6'h0};
          aw.size = BKH_AXI_SIZE_64B;
          aw.burst = BKH_AXI_BURST_INCR;
          aw_q.push_back(aw);
          w.data = item.data;
          w.strb = '1;
          w.last = 1;
          w_q.push_back(w);
        end
      end

      // registers
      if (apb_psel && apb_penable && !apb_done && (init_count == 0 || apb_paddr == BKH_REG_STATUS)) begin
        automatic bit error = 0;
        if (apb_pwrite) begin
          case (apb_paddr)
            BKH_REG_WINDOW_LO: window_lo = apb_pwdata;
            BKH_REG_WINDOW_HI: window_hi = apb_pwdata;
            BKH_REG_ERR_STATUS: err_status &= ~apb_pwdata;
            default: ;
          endcase
          apb_prdata <= 0;
        end else begin
          apb_prdata <= reg_read(apb_paddr, error);
        end
        apb_pslverr <= error;
        apb_pready <= 1;
        apb_done = 1;
      end else begin
        apb_pready <= 0;
        if (!apb_psel) apb_done = 0;
      end

      for (int a = 0; a < A; a++) begin
        agt_rsp_valid[a] <= rsp_q[a].size() != 0;
        agt_rsp[a] <= rsp_q[a].size() != 0 ? rsp_q[a][0] : '0;
        agt_snp_valid[a] <= snp_q[a].size() != 0;
        agt_snp[a] <= snp_q[a].size() != 0 ? snp_q[a][0] : '0;
      end
      agt_req_ready <= init_count == 0 ? '1 : '0;
      agt_srsp_ready <= init_count == 0 ? '1 : '0;
      axi_ar_valid <= ar_q.size() != 0;
      axi_ar <= ar_q.size() != 0 ? ar_q[0] : '0;
      axi_aw_valid <= aw_q.size() != 0;
      axi_aw <= aw_q.size() != 0 ? aw_q[0] : '0;
      axi_w_valid <= w_q.size() != 0;
      axi_w <= w_q.size() != 0 ? w_q[0] : '0;
      axi_r_ready <= init_count == 0;
      axi_b_ready <= init_count == 0;
      irq <= 0;
    end
  end

endmodule
