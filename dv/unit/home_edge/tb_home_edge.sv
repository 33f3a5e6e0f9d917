// waits up to 500 cycles for a condition of the models, and counts it as a check
`define WAIT_FOR(WHAT, COND) \
  begin \
    int waited; \
    waited = 0; \
    while (!(COND) && waited < 500) begin \
      @(posedge clk); \
      waited++; \
    end \
    check(COND, {"timed out waiting for ", WHAT}); \
  end

module tb_home_edge;
  import bk_home_pkg::*;

  localparam bk_home_cfg_t CFG = BKH_CFG_SMALL;
  localparam int unsigned AGENTS = CFG.agents;
  localparam logic [BKH_BASE_W-1:0] BASE = 20'h00abc;
  localparam int unsigned MEM_LATENCY = 6;

  logic clk;
  // the bench drives reset and also qualifies its checks with it
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  int   errors = 0;
  int   checks = 0;
  int   cycle = 0;

  // the models update their own state in order within one edge
  /* verilator lint_off BLKSEQ */
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string what);
    errors++;
    $error("%s", what);
  endtask

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) fail(what);
  endtask

  // ports of the units
  logic                                                        enable;
  logic               [     BKH_BASE_W-1:0]                    window_base;
  logic                                                        window_en;
  logic               [         AGENTS-1:0]                    agt_req_valid;
  bk_home_req_flit_t                                           agt_req          [  AGENTS];
  logic               [         AGENTS-1:0]                    agt_req_ready;
  logic               [         AGENTS-1:0]                    agt_srsp_valid;
  bk_home_srsp_flit_t                                          agt_srsp         [  AGENTS];
  logic               [         AGENTS-1:0]                    agt_srsp_ready;
  logic               [         AGENTS-1:0]                    agt_rsp_valid;
  bk_home_rsp_flit_t                                           agt_rsp          [  AGENTS];
  logic               [         AGENTS-1:0]                    agt_rsp_ready;
  logic               [         AGENTS-1:0]                    new_valid;
  bkh_req_t                                                    new_req          [  AGENTS];
  logic               [         AGENTS-1:0]                    new_ready;
  logic               [         AGENTS-1:0]                    wb_valid;
  bkh_wb_t                                                     wb               [  AGENTS];
  logic               [         AGENTS-1:0]                    wb_ready;
  logic                                                        srsp_valid;
  bkh_srsp_t                                                   srsp;
  logic                                                        srsp_ready;
  logic                                                        ack_valid;
  bkh_ack_t                                                    ack;
  logic                                                        ack_ready;
  logic                                                        rec_read;
  logic               [      BKH_REC_W-1:0]                    rec_id;
  logic               [    BKH_SECTORS-1:0]                    rec_mask;
  bkh_req_t                                                    rec;
  logic               [         AGENTS-1:0]                    snoop_valid;
  logic               [         AGENTS-1:0][  BKH_SECTORS-1:0] snoop_mask;
  logic               [         AGENTS-1:0]                    snoop_sent;
  logic               [         AGENTS-1:0]                    snoop_open;
  // the tables' settlement of a snoop's reservation, given as the snoop is sent
  logic                                                        settle_valid = 1'b0;
  logic               [    BKH_SECTORS-1:0]                    settle_mask = '0;
  logic               [    BKH_AGENT_W-1:0]                    settle_agent = '0;
  logic                                                        rd_valid;
  bkh_mem_rd_t                                                 rd;
  logic                                                        rd_ready;
  logic                                                        rdata_valid;
  bkh_mem_rdata_t                                              rdata;
  logic                                                        wr_valid;
  bkh_mem_wr_t                                                 wr;
  logic                                                        wr_ready;
  logic                                                        wdone_valid;
  bkh_mem_wdone_t                                              wdone;
  logic                                                        grant_valid;
  bkh_grant_t                                                  grant;
  logic                                                        grant_ready;
  logic                                                        grant_done_valid;
  bkh_grant_done_t                                             grant_done;
  logic               [         AGENTS-1:0]                    data_freed;
  logic               [         AGENTS-1:0]                    short_freed;
  logic                                                        slot_free_valid;
  logic               [     BKH_SLOT_W-1:0]                    slot_free;
  logic                                                        axi_ar_valid;
  bk_home_axi_ax_t                                             axi_ar;
  logic                                                        axi_ar_ready;
  logic                                                        axi_r_valid;
  bk_home_axi_r_t                                              axi_r;
  logic                                                        axi_r_ready;
  logic                                                        axi_aw_valid;
  bk_home_axi_ax_t                                             axi_aw;
  logic                                                        axi_aw_ready;
  logic                                                        axi_w_valid;
  bk_home_axi_w_t                                              axi_w;
  logic                                                        axi_w_ready;
  logic                                                        axi_b_valid;
  bk_home_axi_b_t                                              axi_b;
  logic                                                        axi_b_ready;
  logic               [       2*AGENTS-1:0]                    in_err_valid;
  bkh_err_t                                                    in_err           [2*AGENTS];
  logic               [                1:0]                    mem_err_valid;
  bkh_err_t                                                    mem_err          [       2];
  bkh_evt_t                                                    in_evt;
  bkh_evt_t                                                    mem_evt;

  // connections between the units
  logic                                                        mem_alloc_valid;
  logic               [    BKH_SECTORS-1:0]                    mem_alloc_mask;
  logic                                                        mem_alloc_ready;
  logic               [    BKH_SECTORS-1:0][   BKH_SLOT_W-1:0] mem_alloc_slot;
  logic                                                        in_alloc_valid;
  logic               [    BKH_SECTORS-1:0]                    in_alloc_mask;
  logic               [                2:0]                    in_alloc_release;
  logic                                                        in_alloc_ready;
  logic               [    BKH_SECTORS-1:0][   BKH_SLOT_W-1:0] in_alloc_slot;
  logic               [    BKH_SECTORS-1:0]                    in_free_valid;
  logic               [    BKH_SECTORS-1:0][   BKH_SLOT_W-1:0] in_free;
  logic                                                        mem_claim;
  logic                                                        mem_write;
  logic               [     BKH_SLOT_W-1:0]                    mem_write_slot;
  logic               [BKH_SECTOR_BITS-1:0]                    mem_write_data;
  logic               [                1:0]                    half_write_valid;
  logic               [                1:0]                    half_write_ready;
  logic               [                1:0][   BKH_SLOT_W-1:0] half_write_slot;
  logic               [                1:0][BKH_FLIT_BITS-1:0] half_write_data;
  logic                                                        rsp_read_valid;
  logic                                                        rsp_read_ready;
  logic               [     BKH_SLOT_W-1:0]                    rsp_read_slot;
  logic                                                        wr_read_valid;
  logic                                                        wr_read_ready;
  logic               [     BKH_SLOT_W-1:0]                    wr_read_slot;
  logic               [BKH_SECTOR_BITS-1:0]                    read_data;

  bk_home_in #(
      .CFG(CFG)
  ) u_in (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (enable),
      .window_base   (window_base),
      .window_en     (window_en),
      .agt_req_valid (agt_req_valid),
      .agt_req       (agt_req),
      .agt_req_ready (agt_req_ready),
      .agt_srsp_valid(agt_srsp_valid),
      .agt_srsp      (agt_srsp),
      .agt_srsp_ready(agt_srsp_ready),
      .new_valid     (new_valid),
      .new_req       (new_req),
      .new_ready     (new_ready),
      .wb_valid      (wb_valid),
      .wb            (wb),
      .wb_ready      (wb_ready),
      .srsp_valid    (srsp_valid),
      .srsp          (srsp),
      .srsp_ready    (srsp_ready),
      .ack_valid     (ack_valid),
      .ack           (ack),
      .ack_ready     (ack_ready),
      .rec_read      (rec_read),
      .rec_id        (rec_id),
      .rec_mask      (rec_mask),
      .rec           (rec),
      .alloc_valid   (in_alloc_valid),
      .alloc_mask    (in_alloc_mask),
      .alloc_release (in_alloc_release),
      .alloc_ready   (in_alloc_ready),
      .alloc_slot    (in_alloc_slot),
      .write_valid   (half_write_valid),
      .write_ready   (half_write_ready),
      .write_slot    (half_write_slot),
      .write_data    (half_write_data),
      .free_valid    (in_free_valid),
      .free_slot     (in_free),
      .err_valid     (in_err_valid),
      .err           (in_err),
      .evt           (in_evt)
  );

  bk_home_db #(
      .CFG(CFG)
  ) u_db (
      .clk             (clk),
      .rst_n           (rst_n),
      .mem_alloc_valid (mem_alloc_valid),
      .mem_alloc_mask  (mem_alloc_mask),
      .mem_alloc_ready (mem_alloc_ready),
      .mem_alloc_slot  (mem_alloc_slot),
      .mem_alloc_pending(rd_valid),
      .mem_alloc_agent (rd.agent),
      .read_room       (),
      .in_alloc_valid  (in_alloc_valid),
      .in_alloc_mask   (in_alloc_mask),
      .in_alloc_release(in_alloc_release),
      .in_alloc_ready  (in_alloc_ready),
      .in_alloc_slot   (in_alloc_slot),
      .snoop_valid     (snoop_valid),
      .snoop_mask      (snoop_mask),
      .snoop_paid      ('0),
      .snoop_payer     ('0),
      .snoop_sent      (snoop_sent),
      .snoop_open      (snoop_open),
      .snoop_cancel    (),
      .snoop_room      (),
      .settle_valid    (settle_valid),
      .settle_mask     (settle_mask),
      .settle_paid     ('0),
      .settle_payer    ('0),
      .settle_agent    (settle_agent),
      .settle_data     ('0),
      .settle_slot     ('0),
      .claim_valid     ('0),
      .claim_slot      ('0),
      .claim_agent     ('0),
      .slot_free_valid (slot_free_valid),
      .slot_free       (slot_free),
      .in_free_valid   (in_free_valid),
      .in_free         (in_free),
      .mem_claim       (mem_claim),
      .mem_write       (mem_write),
      .mem_write_slot  (mem_write_slot),
      .mem_write_data  (mem_write_data),
      .half_write_valid(half_write_valid),
      .half_write_ready(half_write_ready),
      .half_write_slot (half_write_slot),
      .half_write_data (half_write_data),
      .rsp_read_valid  (rsp_read_valid),
      .rsp_read_ready  (rsp_read_ready),
      .rsp_read_slot   (rsp_read_slot),
      .wr_read_valid   (wr_read_valid),
      .wr_read_ready   (wr_read_ready),
      .wr_read_slot    (wr_read_slot),
      .read_data       (read_data)
  );

  bk_home_mem #(
      .CFG(CFG)
  ) u_mem (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (enable),
      .rd_valid     (rd_valid),
      .rd           (rd),
      .rd_ready     (rd_ready),
      .rdata_valid  (rdata_valid),
      .rdata        (rdata),
      .wr_valid     (wr_valid),
      .wr           (wr),
      .wr_ready     (wr_ready),
      .wdone_valid  (wdone_valid),
      .wdone        (wdone),
      .alloc_valid  (mem_alloc_valid),
      .alloc_mask   (mem_alloc_mask),
      .alloc_ready  (mem_alloc_ready),
      .alloc_slot   (mem_alloc_slot),
      .db_claim     (mem_claim),
      .db_write     (mem_write),
      .db_write_slot(mem_write_slot),
      .db_write_data(mem_write_data),
      .db_read_valid(wr_read_valid),
      .db_read_ready(wr_read_ready),
      .db_read_slot (wr_read_slot),
      .db_read_data (read_data),
      .axi_ar_valid (axi_ar_valid),
      .axi_ar       (axi_ar),
      .axi_ar_ready (axi_ar_ready),
      .axi_r_valid  (axi_r_valid),
      .axi_r        (axi_r),
      .axi_r_ready  (axi_r_ready),
      .axi_aw_valid (axi_aw_valid),
      .axi_aw       (axi_aw),
      .axi_aw_ready (axi_aw_ready),
      .axi_w_valid  (axi_w_valid),
      .axi_w        (axi_w),
      .axi_w_ready  (axi_w_ready),
      .axi_b_valid  (axi_b_valid),
      .axi_b        (axi_b),
      .axi_b_ready  (axi_b_ready),
      .err_valid    (mem_err_valid),
      .err          (mem_err),
      .evt          (mem_evt)
  );

  bk_home_rsp #(
      .CFG(CFG)
  ) u_rsp (
      .clk             (clk),
      .rst_n           (rst_n),
      .grant_valid     (grant_valid),
      .grant           (grant),
      .grant_ready     (grant_ready),
      .grant_done_valid(grant_done_valid),
      .grant_done      (grant_done),
      .data_freed      (data_freed),
      .short_freed     (short_freed),
      .db_read_valid   (rsp_read_valid),
      .db_read_ready   (rsp_read_ready),
      .db_read_slot    (rsp_read_slot),
      .db_read_data    (read_data),
      .agt_rsp_valid   (agt_rsp_valid),
      .agt_rsp         (agt_rsp),
      .agt_rsp_ready   (agt_rsp_ready)
  );

  // data of a sector half, unique per line, sector, half and version
  function automatic logic [BKH_FLIT_BITS-1:0] pattern(
      input logic [BKH_LINE_W-1:0] line, input int sector, input int half, input int version);
    logic [31:0] word;
    word = {line[15:0], 4'(sector), 4'(half), 8'(version)};
    return {8{word ^ 32'h5a5a_0000}};
  endfunction

  function automatic logic [BKH_LINE_W-1:0] window_line(input int index);
    return {BASE, 20'(index)};
  endfunction

  // memory model: sectors in an associative array, reads answered after MEM_LATENCY
  logic [BKH_SECTOR_BITS-1:0] memory[logic [BKH_LINE_W+1:0]];
  bk_home_axi_ax_t ar_queue[$];
  int ar_time[$];
  bk_home_axi_r_t r_queue[$];
  bk_home_axi_ax_t aw_queue[$];
  bk_home_axi_w_t w_queue[$];
  bk_home_axi_b_t b_queue[$];
  bit inject_read_error = 1'b0;
  bit stray_r = 1'b0;
  int r_handshake_cycle[$];
  int ar_handshake_cycle[$];
  int rd_handshake_cycle;

  assign axi_ar_ready = 1'b1;
  assign axi_aw_ready = 1'b1;
  assign axi_w_ready  = 1'b1;

  always @(posedge clk) begin
    if (rst_n && rd_valid && rd_ready) rd_handshake_cycle = cycle;
    if (rst_n && axi_ar_valid && axi_ar_ready) begin
      ar_handshake_cycle.push_back(cycle);
      ar_queue.push_back(axi_ar);
      ar_time.push_back(cycle + MEM_LATENCY);
    end
    if (rst_n && axi_r_valid && axi_r_ready) begin
      r_handshake_cycle.push_back(cycle);
      void'(r_queue.pop_front());
    end
    if (rst_n && axi_aw_valid && axi_aw_ready) aw_queue.push_back(axi_aw);
    if (rst_n && axi_w_valid && axi_w_ready) w_queue.push_back(axi_w);
    if (rst_n && axi_b_valid && axi_b_ready) void'(b_queue.pop_front());
  end

  // bursts become beats once their latency has passed
  always @(negedge clk) begin
    if (ar_queue.size() != 0 && cycle >= ar_time[0]) begin
      bk_home_axi_ax_t burst;
      burst = ar_queue.pop_front();
      void'(ar_time.pop_front());
      for (int beat = 0; beat <= int'(burst.len); beat++) begin
        bk_home_axi_r_t r;
        logic [BKH_LINE_W+1:0] key;
        key = {burst.addr[BKH_ADDR_W-1:8], 2'(burst.addr[7:6] + 2'(beat))};
        r.id = burst.id;
        r.data = memory.exists(key) ? memory[key] : '0;
        r.resp = inject_read_error ? 2'b10 : 2'b00;
        r.last = beat == int'(burst.len);
        r_queue.push_back(r);
      end
    end
    if (stray_r) begin
      bk_home_axi_r_t r;
      r = '0;
      r.id = 7'd5;
      r.last = 1'b1;
      r_queue.push_back(r);
      stray_r = 1'b0;
    end
    // a write completes once its AW and every beat are in
    if (aw_queue.size() != 0 && w_queue.size() > int'(aw_queue[0].len)) begin
      bk_home_axi_ax_t burst;
      bk_home_axi_b_t  b;
      burst = aw_queue.pop_front();
      for (int beat = 0; beat <= int'(burst.len); beat++) begin
        bk_home_axi_w_t w;
        w = w_queue.pop_front();
        check(w.last == (beat == int'(burst.len)), "W last on the final beat only");
        check(w.strb == '0 || w.strb == '1, "W strobe all ones or all zeros");
        if (w.strb == '1)
          memory[{burst.addr[BKH_ADDR_W-1:8], 2'(burst.addr[7:6]+2'(beat))}] = w.data;
      end
      b.id   = burst.id;
      b.resp = 2'b00;
      b_queue.push_back(b);
    end
    axi_r_valid = r_queue.size() != 0;
    axi_r = r_queue.size() != 0 ? r_queue[0] : '0;
    axi_b_valid = b_queue.size() != 0;
    axi_b = b_queue.size() != 0 ? b_queue[0] : '0;
  end

  // tables side: everything the units offer is taken and kept for the scenarios
  bkh_req_t new_seen[AGENTS][$];
  bkh_wb_t wb_seen[$];
  bkh_srsp_t srsp_seen[$];
  bkh_ack_t ack_seen[$];
  bkh_mem_rdata_t rdata_seen[$];
  int rdata_cycle[$];
  bkh_mem_wdone_t wdone_seen[$];
  bkh_grant_done_t done_seen[$];
  bkh_err_t err_seen[$];
  bk_home_rsp_flit_t flit_seen[AGENTS][$];
  int flit_cycle[AGENTS][$];
  bkh_grant_t grant_queue[$];

  assign new_ready = '1;
  bit wb_stall = 1'b0;
  assign wb_ready = wb_stall ? '0 : '1;
  bit srsp_stall = 1'b0;
  assign srsp_ready = !srsp_stall;
  bit ack_stall = 1'b0;
  assign ack_ready = !ack_stall;
  // random backpressure on the response channels in the random phase
  bit rsp_stall = 1'b0;

  always @(negedge clk) begin
    for (int a = 0; a < AGENTS; a++) agt_rsp_ready[a] = !rsp_stall || ($urandom_range(3) != 0);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int a = 0; a < AGENTS; a++) begin
        if (new_valid[a] && new_ready[a]) new_seen[a].push_back(new_req[a]);
        if (wb_valid[a] && wb_ready[a]) wb_seen.push_back(wb[a]);
        if (agt_rsp_valid[a] && agt_rsp_ready[a]) begin
          flit_seen[a].push_back(agt_rsp[a]);
          flit_cycle[a].push_back(cycle);
        end
      end
      if (srsp_valid && srsp_ready) srsp_seen.push_back(srsp);
      if (ack_valid && ack_ready) ack_seen.push_back(ack);
      if (rdata_valid) begin
        rdata_seen.push_back(rdata);
        rdata_cycle.push_back(cycle);
      end
      if (wdone_valid) wdone_seen.push_back(wdone);
      if (grant_done_valid) done_seen.push_back(grant_done);
      for (int source = 0; source < 2 * AGENTS; source++) begin
        if (in_err_valid[source]) err_seen.push_back(in_err[source]);
      end
      for (int source = 0; source < 2; source++) begin
        if (mem_err_valid[source]) err_seen.push_back(mem_err[source]);
      end
      if (grant_valid && grant_ready) void'(grant_queue.pop_front());
    end
  end

  // every message gives its queue place back with its last flit
  always @(posedge clk) begin
    bit leaves;
    if (rst_n) begin
      for (int a = 0; a < AGENTS; a++) begin
        leaves = agt_rsp_valid[a] && agt_rsp_ready[a] && agt_rsp[a].last;
        if (data_freed[a] != (leaves && agt_rsp[a].datamask != '0) ||
            short_freed[a] != (leaves && agt_rsp[a].datamask == '0)) begin
          fail($sformatf("channel %0d gave back a queue place apart from a message's last flit", a));
        end
      end
    end
  end

  // the tables' fastest answer: a grant offered the cycle after the read data
  bit auto_grant = 1'b0;

  always @(posedge clk) begin
    if (rst_n && auto_grant && rdata_valid) begin
      bkh_grant_t g;
      g = '0;
      g.agent = 4'd2;
      g.op = BKH_RSP_GRANT;
      g.txn = 8'd9;
      g.granted = 4'(1) << rdata.sector;
      g.excl = g.granted;
      g.datamask = g.granted;
      g.slot[rdata.sector] = rdata.slot;
      g.entry = rdata.entry;
      grant_queue.push_back(g);
    end
  end

  always @(negedge clk) begin
    grant_valid = grant_queue.size() != 0;
    grant = grant_queue.size() != 0 ? grant_queue[0] : '0;
  end

  // cycles in which an agent channel holds a flit that ingress does not take
  bit watch_ready = 1'b0;
  int req_refused[AGENTS];
  int srsp_refused[AGENTS];
  int r_beside_req = 0;

  always @(posedge clk) begin
    if (rst_n && watch_ready) begin
      for (int a = 0; a < AGENTS; a++) begin
        if (agt_req_valid[a] && !agt_req_ready[a]) req_refused[a]++;
        if (agt_srsp_valid[a] && !agt_srsp_ready[a]) srsp_refused[a]++;
      end
      if (axi_r_valid && axi_r_ready && agt_req_valid[0]) r_beside_req++;
    end
  end

  // agent channel drivers
  bk_home_req_flit_t  req_queue [AGENTS][$];
  bk_home_srsp_flit_t srsp_queue[AGENTS][$];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int a = 0; a < AGENTS; a++) begin
        if (agt_req_valid[a] && agt_req_ready[a]) void'(req_queue[a].pop_front());
        if (agt_srsp_valid[a] && agt_srsp_ready[a]) void'(srsp_queue[a].pop_front());
      end
    end
  end

  always @(negedge clk) begin
    for (int a = 0; a < AGENTS; a++) begin
      agt_req_valid[a] = req_queue[a].size() != 0;
      agt_req[a] = req_queue[a].size() != 0 ? req_queue[a][0] : '0;
      agt_srsp_valid[a] = srsp_queue[a].size() != 0;
      agt_srsp[a] = srsp_queue[a].size() != 0 ? srsp_queue[a][0] : '0;
    end
  end

  task automatic send_request(input int port, input int agent_field, input bkh_req_op_e op,
                              input int txn, input logic [BKH_LINE_W-1:0] line,
                              input logic [BKH_SECTORS-1:0] mask, input bit nodata);
    bk_home_req_flit_t flit;
    flit = '0;
    flit.agent = 4'(agent_field);
    flit.op = op;
    flit.txn = 8'(txn);
    flit.line = line;
    flit.mask = mask;
    flit.nodata = nodata;
    flit.last = 1'b1;
    req_queue[port].push_back(flit);
  endtask

  task automatic send_writeback(input int port, input int txn, input logic [BKH_LINE_W-1:0] line,
                                input logic [BKH_SECTORS-1:0] mask, input int version);
    bk_home_req_flit_t flit;
    int left;
    left = 2 * $countones(mask);
    for (int sector = 0; sector < BKH_SECTORS; sector++) begin
      for (int half = 0; half < 2; half++) begin
        if (mask[sector]) begin
          left--;
          flit = '0;
          flit.agent = 4'(port);
          flit.op = BKH_REQ_WRITEBACK;
          flit.txn = 8'(txn);
          flit.line = line;
          flit.mask = mask;
          flit.sector = 2'(sector);
          flit.half = half[0];
          flit.last = left == 0;
          flit.data = pattern(line, sector, half, version);
          req_queue[port].push_back(flit);
        end
      end
    end
  endtask

  task automatic send_snoop_response(
      input int port, input int id, input logic [BKH_SECTORS-1:0] mask,
      input logic [BKH_SECTORS-1:0] datamask, input logic [BKH_LINE_W-1:0] line, input int version);
    bk_home_srsp_flit_t flit;
    int left;
    left = 2 * $countones(datamask);
    flit = '0;
    flit.agent = 4'(port);
    flit.op = BKH_SRSP_SNOOP;
    flit.id = 8'(id);
    flit.mask = mask;
    flit.datamask = datamask;
    if (datamask == '0) begin
      flit.last = 1'b1;
      srsp_queue[port].push_back(flit);
    end
    for (int sector = 0; sector < BKH_SECTORS; sector++) begin
      for (int half = 0; half < 2; half++) begin
        if (datamask[sector]) begin
          left--;
          flit.sector = 2'(sector);
          flit.half   = half[0];
          flit.last   = left == 0;
          flit.data   = pattern(line, sector, half, version);
          srsp_queue[port].push_back(flit);
        end
      end
    end
  endtask

  task automatic send_ack(input int port, input int txn, input logic [BKH_SECTORS-1:0] mask);
    bk_home_srsp_flit_t flit;
    flit = '0;
    flit.agent = 4'(port);
    flit.op = BKH_SRSP_COMPACK;
    flit.id = 8'(txn);
    flit.mask = mask;
    flit.last = 1'b1;
    srsp_queue[port].push_back(flit);
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // the tables give back one slot a cycle
  task automatic free_slots(input logic [BKH_SECTORS-1:0] mask,
                            input logic [BKH_SECTORS-1:0][BKH_SLOT_W-1:0] slot);
    for (int sector = 0; sector < BKH_SECTORS; sector++) begin
      if (mask[sector]) begin
        @(negedge clk);
        slot_free_valid = 1'b1;
        slot_free = slot[sector];
      end
    end
    @(negedge clk);
    slot_free_valid = 1'b0;
  endtask

  task automatic memory_read(input int entry, input logic [BKH_LINE_W-1:0] line,
                             input logic [BKH_SECTORS-1:0] mask);
    @(negedge clk);
    rd_valid = 1'b1;
    rd.entry = 9'(entry);
    rd.line  = line;
    rd.mask  = mask;
    rd.agent = '0;
    do @(posedge clk); while (!rd_ready);
    @(negedge clk);
    rd_valid = 1'b0;
  endtask

  // grants a data message from the slots and checks its flits
  task automatic grant_and_check(input int agent, input int txn, input int entry,
                                 input logic [BKH_SECTORS-1:0] datamask,
                                 input logic [BKH_SECTORS-1:0][BKH_SLOT_W-1:0] slot,
                                 input logic [BKH_LINE_W-1:0] line, input int version);
    bkh_grant_t g;
    int flits;
    int sizes;
    g = '0;
    g.agent = 4'(agent);
    g.op = BKH_RSP_GRANT;
    g.txn = 8'(txn);
    g.granted = datamask;
    g.excl = datamask;
    g.datamask = datamask;
    g.status = BKH_OK;
    g.slot = slot;
    g.entry = 9'(entry);
    flits = 2 * $countones(datamask);
    sizes = flit_seen[agent].size();
    grant_queue.push_back(g);
    `WAIT_FOR("grant flits", flit_seen[agent].size() >= sizes + flits)
    for (int sector = 0, n = 0; sector < BKH_SECTORS; sector++) begin
      for (int half = 0; half < 2; half++) begin
        if (datamask[sector] && flit_seen[agent].size() != 0) begin
          bk_home_rsp_flit_t f;
          f = flit_seen[agent].pop_front();
          void'(flit_cycle[agent].pop_front());
          n++;
          check(f.agent == 4'(agent) && f.txn == 8'(txn) && f.op == BKH_RSP_GRANT, "grant header");
          check(f.granted == datamask && f.datamask == datamask && f.excl == datamask,
                "grant masks");
          check(f.sector == 2'(sector) && f.half == half[0], "grant flit order");
          check(f.last == (n == flits), "grant last flit");
          check(f.data == pattern(line, sector, half, version), $sformatf(
                "grant data of sector %0d half %0d", sector, half));
        end
      end
    end
  endtask

  // random phase: the tables write every write-back to memory, read it back and grant it,
  // and forward snoop data, giving back every slot one a cycle
  typedef struct {
    int agent;
    int txn;
    logic [BKH_SECTORS-1:0] datamask;
    logic [BKH_LINE_W-1:0] line;
    int version;
    logic [BKH_SECTORS-1:0] written;
  } expect_t;

  bit random_phase = 1'b0;
  bkh_mem_wr_t write_queue[$];
  bkh_mem_rd_t read_queue[$];
  logic [BKH_SLOT_W-1:0] free_queue[$];
  logic [BKH_SECTORS-1:0][BKH_SLOT_W-1:0] write_slots[int];
  logic [BKH_SLOT_W-1:0] read_slot[int][BKH_SECTORS];
  int line_version[logic [BKH_LINE_W-1:0]];
  logic [BKH_SECTORS-1:0] line_written[logic [BKH_LINE_W-1:0]];
  expect_t expect_queue[AGENTS][$];
  int writes_done = 0;
  int random_flits = 0;
  int srsp_grants = 0;

  task automatic push_grant(
      input int agent, input int txn, input int entry, input logic [BKH_SECTORS-1:0] datamask,
      input logic [BKH_SECTORS-1:0][BKH_SLOT_W-1:0] slot, input logic [BKH_LINE_W-1:0] line,
      input int version, input logic [BKH_SECTORS-1:0] written);
    bkh_grant_t g;
    expect_t e;
    g = '0;
    g.agent = 4'(agent);
    g.op = BKH_RSP_GRANT;
    g.txn = 8'(txn);
    g.granted = datamask;
    g.excl = datamask;
    g.datamask = datamask;
    g.slot = slot;
    g.entry = 9'(entry);
    grant_queue.push_back(g);
    e.agent = agent;
    e.txn = txn;
    e.datamask = datamask;
    e.line = line;
    e.version = version;
    e.written = written;
    expect_queue[agent].push_back(e);
  endtask

  always @(posedge clk) begin
    if (rst_n && random_phase) begin
      for (int a = 0; a < AGENTS; a++) begin
        if (wb_valid[a] && wb_ready[a]) begin
          bkh_mem_wr_t item;
          item.entry = 9'(wb[a].txn);
          item.line  = wb[a].line;
          item.mask  = wb[a].mask;
          item.slot  = wb[a].slot;
          write_queue.push_back(item);
          write_slots[int'(wb[a].txn)] = wb[a].slot;
        end
      end
      if (wr_valid && wr_ready) void'(write_queue.pop_front());
      if (rd_valid && rd_ready) void'(read_queue.pop_front());
      if (wdone_valid) begin
        for (int sector = 0; sector < BKH_SECTORS; sector++) begin
          if (wdone.mask[sector]) free_queue.push_back(write_slots[int'(wdone.entry)][sector]);
        end
        writes_done++;
      end
      if (rdata_valid) begin
        logic [BKH_SECTORS-1:0][BKH_SLOT_W-1:0] slot;
        logic [BKH_LINE_W-1:0] line;
        line = window_line(200 + int'(rdata.entry));
        slot = '0;
        slot[rdata.sector] = rdata.slot;
        read_slot[int'(rdata.entry)][rdata.sector] = rdata.slot;
        push_grant(int'(rdata.entry) % AGENTS, int'(rdata.entry), int'(rdata.entry),
                   BKH_SECTORS'(1) << rdata.sector, slot, line, line_version[line],
                   line_written[line]);
      end
      if (grant_done_valid && grant_done.entry < 9'(256)) begin
        for (int sector = 0; sector < BKH_SECTORS; sector++) begin
          if (grant_done.datamask[sector]) begin
            free_queue.push_back(read_slot[int'(grant_done.entry)][sector]);
          end
        end
      end
      if (srsp_valid && srsp_ready) begin
        int target;
        target = (int'(srsp.agent) + 1) % AGENTS;
        push_grant(target, 100 + int'(srsp.id), 256 + int'(srsp.id), srsp.datamask, srsp.slot,
                   window_line(400 + int'(srsp.id)), 50 + int'(srsp.id), srsp.datamask);
        read_slot[256+int'(srsp.id)] = '{srsp.slot[0], srsp.slot[1], srsp.slot[2], srsp.slot[3]};
      end
      if (grant_done_valid && grant_done.entry >= 9'(256)) begin
        for (int sector = 0; sector < BKH_SECTORS; sector++) begin
          if (grant_done.datamask[sector]) begin
            free_queue.push_back(read_slot[int'(grant_done.entry)][sector]);
          end
        end
        srsp_grants++;
      end
      // flits of every agent against the grants offered to it, in order
      for (int a = 0; a < AGENTS; a++) begin
        if (agt_rsp_valid[a] && agt_rsp_ready[a]) begin
          bk_home_rsp_flit_t f;
          int flits;
          f = agt_rsp[a];
          if (expect_queue[a].size() == 0) begin
            fail($sformatf("agent %0d: flit with no grant", a));
          end else begin
            expect_t e;
            e = expect_queue[a][0];
            flits = 2 * $countones(e.datamask);
            check(f.txn == 8'(e.txn) && f.datamask == e.datamask, "random grant header");
            // sectors that no write-back wrote read as zero
            check(f.data == (e.written[f.sector] ? pattern(
                  e.line, int'(f.sector), int'(f.half), e.version) : '0), $sformatf(
                  "random grant data, agent %0d txn %0d sector %0d half %0d",
                  a,
                  e.txn,
                  f.sector,
                  f.half
                  ));
            random_flits++;
            if (f.last) void'(expect_queue[a].pop_front());
          end
        end
      end
    end
  end

  always @(negedge clk) begin
    if (random_phase) begin
      wr_valid = write_queue.size() != 0;
      wr = write_queue.size() != 0 ? write_queue[0] : '0;
      rd_valid = read_queue.size() != 0;
      rd = read_queue.size() != 0 ? read_queue[0] : '0;
      slot_free_valid = free_queue.size() != 0;
      slot_free = free_queue.size() != 0 ? free_queue.pop_front() : '0;
    end
  end

  task automatic settle(input int port, input logic [BKH_SECTORS-1:0] mask);
    settle_valid = 1'b1;
    settle_mask  = mask;
    settle_agent = BKH_AGENT_W'(port);
    @(negedge clk);
    settle_valid = 1'b0;
  endtask

  // a snoop of agent `port`: reserve room, send it, then answer it with data
  task automatic snoop_and_answer(input int port, input int id,
                                  input logic [BKH_SECTORS-1:0] datamask);
    @(negedge clk);
    snoop_valid[port] = 1'b1;
    snoop_mask[port]  = datamask;
    while (!snoop_open[port]) @(negedge clk);
    snoop_sent[port] = 1'b1;
    @(negedge clk);
    snoop_valid[port] = 1'b0;
    snoop_sent[port]  = 1'b0;
    settle(port, datamask);
    send_snoop_response(port, id, datamask, datamask, window_line(400 + id), 50 + id);
  endtask

  initial begin
    bkh_wb_t w;
    bkh_srsp_t s;
    bkh_mem_rdata_t r;
    bk_home_rsp_flit_t f;
    logic [BKH_SECTORS-1:0][BKH_SLOT_W-1:0] slots;
    int latency;
    int ar_latency;
    int rbeat;

    rst_n = 1'b0;
    enable = 1'b0;
    window_base = BASE;
    window_en = 1'b1;
    rd_valid = 1'b0;
    rd = '0;
    wr_valid = 1'b0;
    wr = '0;
    rec_read = 1'b0;
    rec_id = '0;
    rec_mask = '0;
    snoop_valid = '0;
    snoop_mask = '0;
    snoop_sent = '0;
    slot_free_valid = 1'b0;
    slot_free = '0;
    idle(3);
    rst_n = 1'b1;
    idle(2);
    check(agt_req_ready == '0 && agt_srsp_ready == '0 && !axi_r_ready, "closed before enable");
    enable = 1'b1;
    idle(2);

    // write-back of sectors 0 and 2 to memory, then acknowledged
    send_writeback(0, 11, window_line(3), 4'b0101, 1);
    `WAIT_FOR("write-back", wb_seen.size() >= 1)
    w = wb_seen.pop_front();
    check(!w.bad && w.agent == 4'd0 && w.txn == 8'd11 && w.mask == 4'b0101, "write-back record");
    @(negedge clk);
    wr_valid = 1'b1;
    wr.entry = 9'd20;
    wr.line  = w.line;
    wr.mask  = w.mask;
    wr.slot  = w.slot;
    do @(posedge clk); while (!wr_ready);
    @(negedge clk);
    wr_valid = 1'b0;
    `WAIT_FOR("write done", wdone_seen.size() >= 1)
    check(
        wdone_seen[0].entry == 9'd20 && wdone_seen[0].mask == 4'b0101
          && wdone_seen[0].status == BKH_OK,
        "write done");
    void'(wdone_seen.pop_front());
    check(memory[{window_line(3), 2'd0}] == {pattern(window_line(3), 0, 1, 1), pattern(
          window_line(3), 0, 0, 1)}, "memory sector 0");
    check(memory[{window_line(3), 2'd2}] == {pattern(window_line(3), 2, 1, 1), pattern(
          window_line(3), 2, 0, 1)}, "memory sector 2");
    check(!memory.exists({window_line(3), 2'd1}), "sector 1 not written");
    free_slots(w.mask, w.slot);

    // memory read of the same sectors, granted to agent 1 as soon as each beat is in
    memory_read(30, window_line(3), 4'b0101);
    `WAIT_FOR("read data", rdata_seen.size() >= 2)
    slots = '0;
    for (int k = 0; k < 2; k++) begin
      r = rdata_seen.pop_front();
      void'(rdata_cycle.pop_front());
      check(r.entry == 9'd30 && r.status == BKH_OK, "read data entry");
      slots[r.sector] = r.slot;
    end
    grant_and_check(1, 4, 30, 4'b0101, slots, window_line(3), 1);
    `WAIT_FOR("grant done", done_seen.size() >= 1)
    check(done_seen[0].entry == 9'd30 && done_seen[0].datamask == 4'b0101, "grant done");
    void'(done_seen.pop_front());
    free_slots(4'b0101, slots);

    // R beat to first grant flit, with the grant offered the cycle after the read data
    r_handshake_cycle.delete();
    auto_grant = 1'b1;
    memory_read(31, window_line(3), 4'b0001);
    `WAIT_FOR("grant flits", flit_seen[2].size() >= 2)
    auto_grant = 1'b0;
    r = rdata_seen.pop_front();
    check(rdata_cycle.pop_front() - r_handshake_cycle[0] == 1, "R beat to read data report");
    rbeat = r_handshake_cycle[0];
    ar_latency = ar_handshake_cycle[$] - rd_handshake_cycle;
    check(ar_latency == 1, $sformatf("read request to AR %0d cycles", ar_latency));
    check(r.status == BKH_OK && rdata_cycle.size() == 0, "one read data report");
    latency = flit_cycle[2][0] - rbeat;
    check(latency <= 4, $sformatf("R beat to first grant flit %0d cycles", latency));
    for (int half = 0; half < 2; half++) begin
      f = flit_seen[2].pop_front();
      void'(flit_cycle[2].pop_front());
      check(f.data == pattern(window_line(3), 0, half, 1
            ) && f.half == half[0] && f.last == (half == 1), "granted read data");
    end
    `WAIT_FOR("grant done", done_seen.size() >= 1)
    void'(done_seen.pop_front());
    slots = '0;
    slots[0] = r.slot;
    free_slots(4'b0001, slots);

    // snoop with reserved room, its data forwarded to agent 0
    @(negedge clk);
    snoop_valid[2] = 1'b1;
    snoop_mask[2]  = 4'b0010;
    while (!snoop_open[2]) @(negedge clk);
    snoop_sent[2] = 1'b1;
    @(negedge clk);
    snoop_valid[2] = 1'b0;
    snoop_sent[2]  = 1'b0;
    settle(2, 4'b0010);
    send_snoop_response(2, 3, 4'b0010, 4'b0010, window_line(7), 2);
    `WAIT_FOR("snoop response", srsp_seen.size() >= 1)
    s = srsp_seen.pop_front();
    check(s.agent == 4'd2 && s.id == 8'd3 && s.datamask == 4'b0010, "snoop response");
    grant_and_check(0, 5, 40, 4'b0010, s.slot, window_line(7), 2);
    void'(done_seen.pop_front());
    free_slots(4'b0010, s.slot);

    // requests: one id joined on another sector of its line
    send_request(1, 1, BKH_REQ_RD_SHARED, 3, window_line(9), 4'b0001, 1'b0);
    send_request(1, 1, BKH_REQ_RD_OWN, 3, window_line(9), 4'b0010, 1'b0);
    `WAIT_FOR("requests", new_seen[1].size() >= 2)
    check(
        new_seen[1][0].op == BKH_REQ_RD_SHARED && new_seen[1][1].op == BKH_REQ_RD_OWN
          && !new_seen[1][0].bad && !new_seen[1][1].bad,
        "requests in order");
    new_seen[1].delete();
    @(negedge clk);
    rec_read = 1'b1;
    rec_id   = {4'd1, 8'd3};
    rec_mask = 4'b0010;
    @(negedge clk);
    rec_read = 1'b0;
    check(rec.op == BKH_REQ_RD_OWN && rec.line == window_line(9) && rec.agent == 4'd1
          && rec.txn == 8'd3, "woken record of sector 1");
    @(negedge clk);
    rec_read = 1'b1;
    rec_mask = 4'b0001;
    @(negedge clk);
    rec_read = 1'b0;
    check(rec.op == BKH_REQ_RD_SHARED, "woken record of sector 0");

    // an open sector asked again waits for its acknowledge, which closes the record
    send_request(1, 1, BKH_REQ_UPGRADE, 3, window_line(9), 4'b0001, 1'b0);
    idle(20);
    check(new_seen[1].size() == 0 && err_seen.size() == 0, "clashing request waits");
    send_ack(1, 3, 4'b0011);
    `WAIT_FOR("acknowledge", ack_seen.size() >= 1)
    check(ack_seen[0].txn == 8'd3 && ack_seen[0].mask == 4'b0011 && ack_seen[0].agent == 4'd1,
          "acknowledge");
    ack_seen.delete();
    `WAIT_FOR("request after the acknowledge", new_seen[1].size() >= 1)
    check(new_seen[1][0].op == BKH_REQ_UPGRADE && err_seen.size() == 0,
          "request taken once its record closed");
    new_seen[1].delete();

    // a clash that no acknowledge resolves is refused after its wait
    send_request(1, 1, BKH_REQ_RD_SHARED, 3, window_line(12), 4'b0001, 1'b0);
    `WAIT_FOR("refused request", err_seen.size() >= 1)
    idle(300);
    check(err_seen.size() == 1 && err_seen[0].code == BKH_ERR_REQ_ID && new_seen[1].size() == 0,
          "unresolved clash refused");
    err_seen.delete();

    // the acknowledge closes the record, which then takes another line
    send_ack(1, 3, 4'b0001);
    `WAIT_FOR("acknowledge", ack_seen.size() >= 1)
    ack_seen.delete();
    send_request(1, 1, BKH_REQ_RD_SHARED, 3, window_line(10), 4'b1000, 1'b0);
    `WAIT_FOR("request on a closed record", new_seen[1].size() >= 1)
    new_seen[1].delete();

    // a reuse of the id waits until its acknowledge has been handed to the tables
    @(negedge clk);
    ack_stall = 1'b1;
    send_ack(1, 3, 4'b1000);
    send_request(1, 1, BKH_REQ_RD_OWN, 3, window_line(13), 4'b1111, 1'b0);
    idle(30);
    check(new_seen[1].size() == 0 && err_seen.size() == 0, "reuse waits for its acknowledge");
    @(negedge clk);
    ack_stall = 1'b0;
    `WAIT_FOR("held acknowledge", ack_seen.size() >= 1)
    check(ack_seen[0].txn == 8'd3 && ack_seen[0].mask == 4'b1000, "held acknowledge");
    check(new_seen[1].size() == 0, "acknowledge handed before the reuse");
    ack_seen.delete();
    `WAIT_FOR("reused id", new_seen[1].size() >= 1)
    check(new_seen[1][0].line == window_line(13) && err_seen.size() == 0, "reused id taken");
    new_seen[1].delete();

    // a held request and the requests behind it leave the channel free and keep their order
    watch_ready = 1'b1;
    req_refused[1] = 0;
    send_request(1, 1, BKH_REQ_RD_SHARED, 3, window_line(14), 4'b0001, 1'b0);
    send_request(1, 1, BKH_REQ_RD_SHARED, 4, window_line(15), 4'b0001, 1'b0);
    send_request(1, 1, BKH_REQ_RD_OWN, 5, window_line(16), 4'b0011, 1'b0);
    idle(20);
    check(req_refused[1] == 0, $sformatf("held requests refused for %0d cycles", req_refused[1]));
    check(new_seen[1].size() == 0 && err_seen.size() == 0, "requests behind a held one wait");
    send_ack(1, 3, 4'b1111);
    `WAIT_FOR("held requests", new_seen[1].size() >= 3)
    check(new_seen[1][0].txn == 8'd3 && new_seen[1][0].line == window_line(14)
          && new_seen[1][1].txn == 8'd4 && new_seen[1][2].txn == 8'd5
          && new_seen[1][2].op == BKH_REQ_RD_OWN && err_seen.size() == 0,
          "held requests in arrival order");
    new_seen[1].delete();
    ack_seen.delete();
    watch_ready = 1'b0;

    // wrong agent field and a line outside the window are answered as bad requests
    send_request(2, 0, BKH_REQ_RD_SHARED, 7, window_line(11), 4'b0001, 1'b0);
    send_request(2, 2, BKH_REQ_RD_SHARED, 8, {20'h1, 20'h0}, 4'b0001, 1'b0);
    `WAIT_FOR("bad requests", new_seen[2].size() >= 2)
    check(new_seen[2][0].bad && new_seen[2][1].bad && new_seen[2][0].agent == 4'd2,
          "bad requests marked");
    check(
        err_seen.size() == 2 && err_seen[0].code == BKH_ERR_AGENT
          && err_seen[1].code == BKH_ERR_WINDOW,
        "bad requests recorded");
    err_seen.delete();
    new_seen[2].delete();

    // a write-back flit out of order is dropped and its slots come back
    begin
      bk_home_req_flit_t flit;
      send_writeback(0, 12, window_line(4), 4'b0011, 3);
      flit = req_queue[0][1];
      flit.half = 1'b0;
      req_queue[0][1] = flit;
    end
    `WAIT_FOR("cut write-back", wb_seen.size() >= 1)
    w = wb_seen.pop_front();
    check(w.bad && w.mask == 4'b0011, "cut write-back answered");
    check(err_seen.size() == 1 && err_seen[0].code == BKH_ERR_FLIT, "cut write-back recorded");
    err_seen.delete();

    // read error and a stray R beat
    inject_read_error = 1'b1;
    memory_read(32, window_line(5), 4'b0100);
    `WAIT_FOR("read data", rdata_seen.size() >= 1)
    r = rdata_seen.pop_front();
    void'(rdata_cycle.pop_front());
    check(r.status == BKH_ERR && r.sector == 2'd2, "read error reported");
    slots = '0;
    slots[2] = r.slot;
    free_slots(4'b0100, slots);
    inject_read_error = 1'b0;
    stray_r = 1'b1;
    idle(4);
    check(
        err_seen.size() == 2 && err_seen[0].code == BKH_ERR_AXI_READ
          && err_seen[0].addr == {window_line(
        5), 8'd0} && err_seen[1].code == BKH_ERR_AXI_ID, "memory errors recorded");
    err_seen.delete();

    // random phase: write-backs of every agent and snoop data at once, read back and granted
    random_phase = 1'b1;
    rsp_stall = 1'b1;
    err_seen.delete();
    for (int index = 0; index < 48; index++) begin
      logic [BKH_SECTORS-1:0] mask;
      mask = 4'($urandom_range(15, 1));
      line_version[window_line(200+index)] = 10 + index;
      line_written[window_line(200+index)] = mask;
      send_writeback(index % AGENTS, index, window_line(200 + index), mask, 10 + index);
    end
    fork
      for (int id = 0; id < 12; id++) begin
        snoop_and_answer(id % AGENTS, id, 4'($urandom_range(15, 1)));
      end
    join_none
    `WAIT_FOR("random write-backs", writes_done >= 48)
    for (int index = 0; index < 48; index++) begin
      bkh_mem_rd_t item;
      item.entry = 9'(index);
      item.line  = window_line(200 + index);
      item.mask  = 4'b1111;
      item.agent = '0;
      read_queue.push_back(item);
    end
    begin
      int waited;
      waited = 0;
      while ((read_queue.size() != 0 || grant_queue.size() != 0 || srsp_grants < 12
              || expect_queue[0].size() + expect_queue[1].size() + expect_queue[2].size() != 0
              || free_queue.size() != 0) && waited < 5000) begin
        @(posedge clk);
        waited++;
      end
      check(waited < 5000, "random phase drains");
    end
    check(random_flits > 48 * 8, $sformatf("random phase flits %0d", random_flits));
    check(err_seen.size() == 0, "no errors in the random phase");
    for (int index = 0; index < 48; index++) begin
      for (int sector = 0; sector < BKH_SECTORS; sector++) begin
        logic [BKH_LINE_W+1:0] key;
        key = {window_line(200 + index), 2'(sector)};
        if (memory.exists(key)) begin
          check(memory[key] == {pattern(window_line(200 + index), sector, 1, 10 + index), pattern(
                window_line(200 + index), sector, 0, 10 + index)}, "random write-back in memory");
        end
      end
    end
    random_phase = 1'b0;
    rsp_stall = 1'b0;

    // snoop responses of every agent held back by the tables, then merged round-robin
    srsp_seen.delete();
    @(negedge clk);
    srsp_stall = 1'b1;
    for (int a = 0; a < AGENTS; a++) begin
      send_snoop_response(a, 20 + a, 4'b0001, 4'b0000, window_line(300 + a), 0);
    end
    idle(8);
    @(negedge clk);
    srsp_stall = 1'b0;
    `WAIT_FOR("stalled snoop responses", srsp_seen.size() >= AGENTS)
    for (int index = 1; index < AGENTS; index++) begin
      check(int'(srsp_seen[index].agent) == (int'(srsp_seen[index-1].agent) + 1) % AGENTS,
            $sformatf("snoop response %0d from agent %0d after agent %0d", index, srsp_seen[index].agent,
                      srsp_seen[index-1].agent));
    end
    srsp_seen.delete();

    // write-back flits during a stream of R beats are taken at once
    wb_seen.delete();
    rdata_seen.delete();
    rdata_cycle.delete();
    r_handshake_cycle.delete();
    watch_ready = 1'b1;
    fork
      for (int index = 0; index < 4; index++) memory_read(50 + index, window_line(20 + index), 4'b1111);
    join_none
    `WAIT_FOR("first R beat", r_handshake_cycle.size() >= 1)
    send_writeback(0, 13, window_line(30), 4'b1111, 4);
    `WAIT_FOR("write-back during R beats", wb_seen.size() >= 1)
    // the header waits one cycle for its slots, no flit waits for an R beat
    check(req_refused[0] <= 1, $sformatf("write-back flits refused for %0d cycles during R beats",
                                         req_refused[0]));
    check(r_beside_req >= 6, $sformatf("%0d R beats beside write-back flits", r_beside_req));
    `WAIT_FOR("read data", rdata_seen.size() >= 16)
    w = wb_seen.pop_front();
    check(!w.bad && w.mask == 4'b1111, "write-back during R beats");
    free_slots(w.mask, w.slot);
    while (rdata_seen.size() != 0) begin
      r = rdata_seen.pop_front();
      void'(rdata_cycle.pop_front());
      slots = '0;
      slots[r.sector] = r.slot;
      free_slots(BKH_SECTORS'(1) << r.sector, slots);
    end

    // write-backs that the pipe does not take yet do not hold up their channel beyond the
    // header's cycle for its slots
    @(negedge clk);
    wb_stall = 1'b1;
    req_refused[1] = 0;
    for (int index = 0; index < 4; index++) begin
      send_writeback(1, 20 + index, window_line(40 + index), 4'b0001, 5);
    end
    idle(40);
    check(wb_seen.size() == 0, "pipe held back");
    check(req_refused[1] <= 4, $sformatf("write-backs refused for %0d cycles", req_refused[1]));
    @(negedge clk);
    wb_stall = 1'b0;
    `WAIT_FOR("held write-backs", wb_seen.size() >= 4)
    for (int index = 0; index < 4; index++) begin
      w = wb_seen.pop_front();
      check(!w.bad && w.txn == 8'(20 + index), "held write-backs in order");
      free_slots(w.mask, w.slot);
    end

    // nor do snoop responses that the tables do not take yet
    @(negedge clk);
    srsp_stall = 1'b1;
    srsp_refused[2] = 0;
    for (int index = 0; index < 4; index++) begin
      send_snoop_response(2, 30 + index, 4'b0001, 4'b0000, window_line(50 + index), 0);
    end
    idle(40);
    check(srsp_seen.size() == 0, "tables held back");
    check(srsp_refused[2] == 0, $sformatf("snoop responses refused for %0d cycles",
                                          srsp_refused[2]));
    @(negedge clk);
    srsp_stall = 1'b0;
    `WAIT_FOR("held snoop responses", srsp_seen.size() >= 4)
    for (int index = 0; index < 4; index++) begin
      s = srsp_seen.pop_front();
      check(s.id == 8'(30 + index) && s.datamask == '0, "held snoop responses in order");
    end
    watch_ready = 1'b0;

    // every slot is back in the free list
    idle(4);
    check(u_db.free_count == ($bits(u_db.free_count))'(CFG.db_slots), "every slot freed");
    check(u_db.reserved == '0, "no reservation left");

    $display("FIGURE rd_to_ar %0d", ar_latency);
    $display("FIGURE r_beat_to_grant_flit %0d", latency);
    if (checks == 0) fail("no checks");
    if (errors != 0) $fatal(1, "%0d errors in %0d checks", errors, checks);
    $display("%0d checks", checks);
    $display("PASS");
    $finish;
  end

  initial begin
    #2000000;
    $fatal(1, "timeout");
  end

endmodule
