// bench records carry whole messages and requests, of which each check reads only some fields
/* verilator lint_off UNUSEDSIGNAL */
// behavioural stand-in for bk_cache with the same ports, one request at a time; the bench runs against it
// to check its own models, and +fake_bug=N plants a known fault so that each checker is seen to fire
module bk_tb_fake_cache
  import bk_pkg::*;
  import bk_tb_pkg::*;
#(
    parameter int AGENT_ID = 0
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         init_busy,
    input  logic          [BK_PORTS-1:0] eng_req_valid,
    input  bk_eng_req_t                  eng_req        [BK_PORTS],
    output logic          [BK_PORTS-1:0] eng_req_ready,
    output logic          [BK_PORTS-1:0] eng_rsp_valid,
    output bk_eng_rsp_t                  eng_rsp        [BK_PORTS],
    input  logic          [BK_PORTS-1:0] eng_rsp_ready,
    output logic                         host_req_valid,
    output bk_hreq_flit_t                host_req,
    input  logic                         host_req_ready,
    input  logic                         host_rsp_valid,
    input  bk_hrsp_flit_t                host_rsp,
    output logic                         host_rsp_ready,
    input  logic                         host_snp_valid,
    input  bk_snp_t                      host_snp,
    output logic                         host_snp_ready,
    output logic                         host_srsp_valid,
    output bk_srsp_flit_t                host_srsp,
    input  logic                         host_srsp_ready
);

  localparam int CAPACITY = 48;

  typedef struct {
    bk_state_e         state[4];
    logic [3:0][511:0] data;
    logic [3:0]        wb_pending;
  } line_t;

  typedef struct {
    int                port;
    bk_eng_req_t       head;
    logic [3:0][511:0] data;
    logic [3:0][63:0]  strb;
  } job_t;

  line_t lines[longint];
  bk_eng_req_t port_flits[BK_PORTS][$];
  job_t jobs[$];
  bk_eng_rsp_t rsp_q[BK_PORTS][$];
  bk_hreq_flit_t req_q[$];
  bk_srsp_flit_t snoop_q[$];
  bk_srsp_flit_t ack_q[$];
  bk_hrsp_flit_t grant_flits[$];
  bit srsp_in_snoop;
  bit waiting;
  logic [3:0] awaited;
  bit failed_grant;
  job_t current;
  int wb_next;
  logic [3:0] wb_mask[128];
  logic [BK_LINE_W-1:0] wb_line[128];
  int bug;

  function automatic line_t line_get(input longint line);
    line_t empty;
    if (lines.exists(line)) return lines[line];
    for (int s = 0; s < 4; s++) empty.state[s] = BK_I;
    empty.data = '0;
    empty.wb_pending = '0;
    return empty;
  endfunction

  function automatic void send_req(input bk_hreq_op_e op, input logic [BK_TXN_W-1:0] txn,
                                   input logic [BK_LINE_W-1:0] line, input logic [3:0] mask,
                                   input logic [3:0][511:0] data);
    bk_hreq_flit_t flit;
    int total;
    flit = '0;
    flit.agent = BK_AGENT_W'(AGENT_ID);
    flit.op = op;
    flit.txn = txn;
    flit.line = line;
    flit.mask = mask;
    total = (op == BK_HREQ_WRITEBACK) ? 2 * int'(bk_popcount4(mask)) : 1;
    for (int i = 0; i < total; i++) begin
      flit.sector = (op == BK_HREQ_WRITEBACK) ? bk_nth_sector(mask, 2'(i / 2)) : 2'd0;
      flit.half   = 1'(i % 2);
      flit.data   = flit.half ? data[flit.sector][511:256] : data[flit.sector][255:0];
      flit.last   = (i == total - 1);
      req_q.push_back(flit);
    end
  endfunction

  // dirty sectors leave as one write-back, clean ones are dropped
  function automatic void evict_one(input longint keep);
    longint victim;
    int pick;
    int index;
    line_t entry;
    logic [3:0] dirty;
    pick   = $urandom_range(lines.size() - 1);
    index  = 0;
    victim = -1;
    foreach (lines[line]) begin
      if (index == pick) victim = line;
      index++;
    end
    if (victim < 0 || victim == keep) return;
    entry = lines[victim];
    if (entry.wb_pending != 0) return;
    dirty = '0;
    for (int s = 0; s < 4; s++) if (entry.state[s] == BK_M) dirty[s] = 1;
    if (bug == 2 && dirty != 0) dirty = '0;
    if (dirty != 0) begin
      send_req(BK_HREQ_WRITEBACK, BK_TXN_W'(wb_next), BK_LINE_W'(victim), dirty, entry.data);
      wb_mask[wb_next] = dirty;
      wb_line[wb_next] = BK_LINE_W'(victim);
      wb_next = (wb_next + 1) % 128;
    end
    for (int s = 0; s < 4; s++) entry.state[s] = BK_I;
    entry.wb_pending = dirty;
    if (bug == 3 && dirty != 0)
      send_req(BK_HREQ_WRITEBACK, BK_TXN_W'(wb_next), BK_LINE_W'(victim), dirty, entry.data);
    if (dirty == 0) lines.delete(victim);
    else lines[victim] = entry;
  endfunction

  function automatic void answer_snoop(input bk_snp_t message);
    line_t entry;
    bk_srsp_flit_t flit;
    int total;
    flit = '0;
    flit.agent = BK_AGENT_W'(AGENT_ID);
    flit.op = BK_SRSP_SNOOP;
    flit.id = message.id;
    flit.mask = message.mask;
    entry = line_get(longint'(message.line));
    for (int s = 0; s < 4; s++) begin
      if (!message.mask[s]) continue;
      if (entry.wb_pending[s]) flit.wbpend[s] = 1;
      if (entry.state[s] == BK_M) flit.datamask[s] = 1;
      if (message.op == BK_SNP_SHARED && entry.state[s] != BK_I) begin
        flit.kept_s[s] = 1;
        entry.state[s] = BK_S;
      end else if (!(bug == 1 && entry.state[s] == BK_S)) begin
        entry.state[s] = BK_I;
      end
    end
    if (bug == 1) flit.kept_s = '0;
    if (lines.exists(longint'(message.line))) lines[longint'(message.line)] = entry;
    total = flit.datamask != 0 ? 2 * int'(bk_popcount4(flit.datamask)) : 1;
    for (int i = 0; i < total; i++) begin
      flit.sector = flit.datamask != 0 ? bk_nth_sector(flit.datamask, 2'(i / 2)) : 2'd0;
      flit.half = 1'(i % 2);
      flit.data = flit.datamask == 0 ? '0 : flit.half ? entry.data[flit.sector][511:256] :
          entry.data[flit.sector][255:0];
      flit.last = (i == total - 1);
      snoop_q.push_back(flit);
    end
  endfunction

  function automatic void take_flit(input int port, input bk_eng_req_t flit);
    job_t job;
    int total;
    logic [3:0] mask;
    port_flits[port].push_back(flit);
    job.port = port;
    job.head = port_flits[port][0];
    job.data = '0;
    job.strb = '0;
    begin
      tb_req_t shape;
      shape = '0;
      shape.opcode = job.head.opcode;
      shape.addr = job.head.addr;
      shape.len = job.head.len;
      total = request_flits(shape);
    end
    if (port_flits[port].size() < total) return;
    mask = (total > 1 || job.head.opcode != BK_OP_READ) ? bk_sector_mask(job.head.addr[7:0], job.head.len) :
        '0;
    for (int i = 0; i < total; i++) begin
      logic [1:0] sector;
      sector = (job.head.opcode == BK_OP_READ) ? 2'd0 : bk_nth_sector(mask, 2'(i));
      job.data[sector] = port_flits[port][i].data;
      job.strb[sector] = port_flits[port][i].strb;
    end
    port_flits[port].delete();
    jobs.push_back(job);
  endfunction

  function automatic bit bad(input job_t job);
    tb_req_t shape;
    shape = '0;
    shape.opcode = job.head.opcode;
    shape.addr = job.head.addr;
    shape.len = job.head.len;
    shape.strb = job.strb;
    return request_is_bad(shape);
  endfunction

  // sectors the job still needs from the host, and the message that asks for them
  function automatic bit needs(input job_t job, output bk_hreq_op_e op, output logic [3:0] missing);
    line_t entry;
    logic [3:0] mask;
    entry = line_get(longint'(job.head.addr[BK_ADDR_W-1:8]));
    mask = bk_sector_mask(job.head.addr[7:0], job.head.len);
    missing = '0;
    op = BK_HREQ_RD_SHARED;
    for (int s = 0; s < 4; s++) begin
      if (!mask[s]) continue;
      if (job.head.opcode == BK_OP_READ) begin
        if (entry.state[s] == BK_I) missing[s] = 1;
      end else if (entry.state[s] == BK_I || entry.state[s] == BK_S) begin
        missing[s] = 1;
      end
    end
    if (job.head.opcode != BK_OP_READ) begin
      op = BK_HREQ_RD_OWN;
      for (int s = 0; s < 4; s++) if (missing[s] && entry.state[s] == BK_S) op = BK_HREQ_UPGRADE;
      if (op == BK_HREQ_UPGRADE)
        for (int s = 0; s < 4; s++) if (missing[s] && entry.state[s] != BK_S) missing[s] = 0;
    end
    return missing != 0;
  endfunction

  function automatic void execute(input job_t job, input bit failed);
    line_t entry;
    logic [3:0] mask;
    longint line;
    bk_eng_rsp_t beat;
    line = longint'(job.head.addr[BK_ADDR_W-1:8]);
    entry = line_get(line);
    mask = bk_sector_mask(job.head.addr[7:0], job.head.len);
    beat = '0;
    beat.id = job.head.id;
    if (failed) begin
      beat.status = BK_STATUS_ERR;
      beat.sector = bk_nth_sector(mask, 2'd0);
      beat.last   = 1;
      rsp_q[job.port].push_back(beat);
      return;
    end
    if (job.head.opcode == BK_OP_READ) begin
      for (int s = 0; s < 4; s++) begin
        if (!mask[s]) continue;
        beat.sector = 2'(s);
        beat.data   = entry.data[s];
        beat.last   = (4'(mask >> (s + 1)) == 0);
        rsp_q[job.port].push_back(beat);
      end
      return;
    end
    for (int s = 0; s < 4; s++) begin
      logic [63:0] strobe;
      if (!mask[s]) continue;
      strobe = job.strb[s] & range_strobe(job.head.addr, job.head.len, s);
      for (int lane = 0; lane < 16; lane++) begin
        logic [31:0] old_word;
        logic [31:0] addend;
        old_word = entry.data[s][lane*32+:32];
        addend   = job.data[s][lane*32+:32];
        case (job.head.opcode)
          BK_OP_WRITE:
          for (int b = 0; b < 4; b++) if (strobe[lane*4+b]) entry.data[s][lane*32+b*8+:8] = addend[b*8+:8];
          BK_OP_ADD_FP32:
          if (strobe[lane*4+:4] == 4'hf) entry.data[s][lane*32+:32] = bk_dpi_fp32_add(old_word, addend);
          default: if (strobe[lane*4+:4] == 4'hf) entry.data[s][lane*32+:32] = old_word + addend;
        endcase
      end
      if (bug != 4) entry.state[s] = BK_M;
    end
    lines[line] = entry;
    beat.sector = bk_nth_sector(mask, 2'd0);
    beat.last   = 1;
    rsp_q[job.port].push_back(beat);
  endfunction

  function automatic void install_grant();
    bk_hrsp_flit_t head;
    line_t entry;
    longint line;
    bk_srsp_flit_t ack;
    int k;
    head = grant_flits[0];
    line = longint'(current.head.addr[BK_ADDR_W-1:8]);
    entry = line_get(line);
    k = 0;
    for (int s = 0; s < 4; s++) begin
      if (!head.granted[s]) continue;
      if (head.status == BK_STATUS_ERR) begin
        entry.state[s] = BK_I;
        continue;
      end
      if (head.datamask[s]) begin
        entry.data[s] = {grant_flits[2*k+1].data, grant_flits[2*k].data};
        k++;
      end
      entry.state[s] = head.excl[s] ? BK_E : BK_S;
    end
    lines[line] = entry;
    begin
      ack = '0;
      ack.agent = BK_AGENT_W'(AGENT_ID);
      ack.op = BK_SRSP_COMPACK;
      ack.id = BK_SNP_ID_W'(head.txn);
      ack.mask = head.granted;
      ack.last = 1;
      ack_q.push_back(ack);
    end
    grant_flits.delete();
    awaited &= ~head.granted;
    if (head.status == BK_STATUS_ERR) failed_grant = 1;
    if (awaited != 0) return;
    waiting = 0;
    // the job is looked at again, since an upgrade may have left other sectors to fetch
    if (failed_grant) execute(current, 1);
    else jobs.push_front(current);
  endfunction

  function automatic void receive_rsp(input bk_hrsp_flit_t flit);
    int total;
    if (flit.op == BK_HRSP_WB_ACK) begin
      line_t  entry;
      longint line;
      line = longint'(wb_line[flit.txn[6:0]]);
      if (lines.exists(line)) begin
        entry = lines[line];
        entry.wb_pending &= ~wb_mask[flit.txn[6:0]];
        if (entry.wb_pending == 0 && entry.state[0] == BK_I && entry.state[1] == BK_I &&
            entry.state[2] == BK_I && entry.state[3] == BK_I)
          lines.delete(line);
        else lines[line] = entry;
      end
      return;
    end
    grant_flits.push_back(flit);
    total = grant_flits[0].datamask != 0 ? 2 * int'(bk_popcount4(grant_flits[0].datamask)) : 1;
    if (grant_flits.size() == total) install_grant();
  endfunction

  function automatic void step();
    bk_hreq_op_e op;
    logic [3:0] missing;
    line_t entry;
    if (waiting || jobs.size() == 0) return;
    current = jobs[0];
    if (bad(current)) begin
      bk_eng_rsp_t beat;
      beat = '0;
      beat.id = current.head.id;
      beat.status = BK_STATUS_ERR;
      beat.sector = current.head.addr[7:6];
      beat.last = 1;
      rsp_q[current.port].push_back(beat);
      void'(jobs.pop_front());
      return;
    end
    entry = line_get(longint'(current.head.addr[BK_ADDR_W-1:8]));
    if ((entry.wb_pending & bk_sector_mask(current.head.addr[7:0], current.head.len)) != 0) return;
    void'(jobs.pop_front());
    if (needs(current, op, missing)) begin
      if (!lines.exists(longint'(current.head.addr[BK_ADDR_W-1:8])) && lines.size() >= CAPACITY)
        evict_one(longint'(current.head.addr[BK_ADDR_W-1:8]));
      lines[longint'(current.head.addr[BK_ADDR_W-1:8])] = entry;
      send_req(op, 8'd0, current.head.addr[BK_ADDR_W-1:8], missing, '0);
      waiting = 1;
      awaited = missing;
      failed_grant = 0;
    end else begin
      execute(current, 0);
    end
  endfunction

  /* verilator lint_off BLKSEQ */
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lines.delete();
      jobs.delete();
      req_q.delete();
      snoop_q.delete();
      ack_q.delete();
      grant_flits.delete();
      for (int p = 0; p < BK_PORTS; p++) begin
        port_flits[p].delete();
        rsp_q[p].delete();
      end
      waiting = 0;
      srsp_in_snoop = 0;
      wb_next = 0;
      if (!$value$plusargs("fake_bug=%d", bug)) bug = 0;
      eng_req_ready   <= '0;
      eng_rsp_valid   <= '0;
      host_req_valid  <= 1'b0;
      host_rsp_ready  <= 1'b0;
      host_snp_ready  <= 1'b0;
      host_srsp_valid <= 1'b0;
      for (int p = 0; p < BK_PORTS; p++) eng_rsp[p] <= '0;
      host_req  <= '0;
      host_srsp <= '0;
    end else begin
      for (int p = 0; p < BK_PORTS; p++) begin
        if (eng_req_valid[p] && eng_req_ready[p]) take_flit(p, eng_req[p]);
        if (eng_rsp_valid[p] && eng_rsp_ready[p]) void'(rsp_q[p].pop_front());
      end
      if (host_rsp_valid && host_rsp_ready) receive_rsp(host_rsp);
      if (host_snp_valid && host_snp_ready) answer_snoop(host_snp);
      if (host_req_valid && host_req_ready) void'(req_q.pop_front());
      if (host_srsp_valid && host_srsp_ready) begin
        if (srsp_in_snoop) begin
          bk_srsp_flit_t done;
          done = snoop_q.pop_front();
          srsp_in_snoop = !done.last;
        end else begin
          void'(ack_q.pop_front());
        end
      end
      step();

      for (int p = 0; p < BK_PORTS; p++) begin
        eng_req_ready[p] <= !init_busy && jobs.size() < 8;
        if (rsp_q[p].size() > 0) begin
          eng_rsp[p] <= rsp_q[p][0];
          eng_rsp_valid[p] <= 1'b1;
        end else begin
          eng_rsp_valid[p] <= 1'b0;
        end
      end
      host_rsp_ready <= !init_busy;
      host_snp_ready <= !init_busy;
      if (req_q.size() > 0) begin
        host_req <= req_q[0];
        host_req_valid <= 1'b1;
      end else begin
        host_req_valid <= 1'b0;
      end
      // a snoop response, once started, keeps the channel until its last flit
      if (!srsp_in_snoop && snoop_q.size() > 0) srsp_in_snoop = 1;
      if (srsp_in_snoop) begin
        host_srsp <= snoop_q[0];
        host_srsp_valid <= 1'b1;
      end else if (ack_q.size() > 0) begin
        host_srsp <= ack_q[0];
        host_srsp_valid <= 1'b1;
      end else begin
        host_srsp_valid <= 1'b0;
      end
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule
