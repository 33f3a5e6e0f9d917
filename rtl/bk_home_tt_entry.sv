module bk_home_tt_entry
  import bk_home_pkg::*;
  import bk_home_tt_pkg::*;
#(
    parameter bk_home_cfg_t CFG   = BKH_CFG_DEFAULT,
    parameter int unsigned  INDEX = 0
) (
    input logic clk,
    input logic rst_n,

    // request served by this entry, which may be a new one
    input logic                                          req_here,
    input logic                                          req_alloc,
    input logic         [BKH_SECTORS-1:0]                req_serve,
    input logic         [BKH_SECTORS-1:0]                req_error,
    input logic         [  BKH_REC_W-1:0]                req_rec,
    // an entry takes the fields of its own sectors from the command and the messages
    /* verilator lint_off UNUSEDSIGNAL */
    input bkh_dir_cmd_t                                  cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         [BKH_SECTORS-1:0]                xfer_valid,
    input logic         [BKH_SECTORS-1:0][BKH_REC_W-1:0] xfer_head,
    input logic         [BKH_SECTORS-1:0][BKH_REC_W-1:0] xfer_tail,

    // filter victim moved into an eviction entry
    input logic                   evict_valid,
    input logic [BKH_ENTRY_W-1:0] evict_entry,

    // write-back data, into a new write-back entry and to the entries that wait for it
    input logic                                       wbd_alloc,
    input logic    [BKH_ENTRY_W-1:0]                  wbd_entry,
    input logic    [BKH_SECTORS-1:0]                  wbd_new_mask,
    input logic    [BKH_SECTORS-1:0]                  wbd_to_mask,
    input logic    [BKH_SECTORS-1:0][BKH_ENTRY_W-1:0] wbd_to_entry,
    /* verilator lint_off UNUSEDSIGNAL */
    input bkh_wb_t                                    wbd,
    /* verilator lint_on UNUSEDSIGNAL */

    // snoop outcomes of transaction entries (from the pipe) and eviction entries (direct)
    input logic         snpa_valid,
    input bkh_snp_res_t snpa,
    input logic         snpb_valid,
    input bkh_snp_res_t snpb,

    // completion acknowledge, looked up one cycle after arrival
    input  logic                   ack_valid,
    input  logic [BKH_ENTRY_W-1:0] ack_entry,
    input  logic [  BKH_REC_W-1:0] ack_rec,
    input  logic [BKH_SECTORS-1:0] ack_mask,
    output logic [BKH_SECTORS-1:0] ack_hit,
    output logic                   ack_found,

    // memory and response completions
    input logic            rdata_valid,
    input bkh_mem_rdata_t  rdata,
    input logic            wdone_valid,
    input logic            wdone_last,
    // write errors are recorded by the memory unit
    /* verilator lint_off UNUSEDSIGNAL */
    input bkh_mem_wdone_t  wdone,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic            gdone_valid,
    input bkh_grant_done_t gdone,

    // picks of the tables
    input logic                                    gp_valid,
    input logic [BKH_ENTRY_W-1:0]                  gp_entry,
    input logic [BKH_SECTORS-1:0]                  gp_mask,
    input logic [BKH_SECTORS-1:0]                  gp_datamask,
    input logic                                    gp_wback,
    input logic                                    rp_valid,
    input logic [BKH_ENTRY_W-1:0]                  rp_entry,
    input logic [BKH_SECTORS-1:0]                  rp_mask,
    input logic                                    wp_valid,
    input logic [BKH_ENTRY_W-1:0]                  wp_entry,
    input logic [BKH_SECTORS-1:0]                  wp_mask,
    input logic [ CFG.agents-1:0]                  ss_valid,
    input logic [ CFG.agents-1:0][BKH_ENTRY_W-1:0] ss_entry,
    input logic [ CFG.agents-1:0][BKH_SECTORS-1:0] ss_mask,
    input logic [ CFG.agents-1:0]                  sb_valid,
    input logic [ CFG.agents-1:0][BKH_ENTRY_W-1:0] sb_entry,
    input logic [ CFG.agents-1:0][BKH_SECTORS-1:0] sb_mask,
    input logic                                    fr_valid,
    input logic [BKH_ENTRY_W-1:0]                  fr_entry,

    // wait lists
    input logic                                    hp_valid,
    input logic [BKH_ENTRY_W-1:0]                  hp_entry,
    input logic [            1:0]                  hp_sector,
    input logic [  BKH_REC_W-1:0]                  hp_next,
    input logic                                    hp_last,
    input logic [BKH_SECTORS-1:0]                  hclr_valid,
    input logic [BKH_SECTORS-1:0][BKH_ENTRY_W-1:0] hclr_entry,
    input logic [BKH_SECTORS-1:0]                  app_valid,
    input logic [BKH_SECTORS-1:0][BKH_ENTRY_W-1:0] app_entry,
    input logic [  BKH_REC_W-1:0]                  app_rec,

    // agents whose response channel can take a message, and agents with data-buffer room
    // for a snoop's data
    input logic [BKH_AGENTS_MAX-1:0] grant_room,
    input logic [BKH_AGENTS_MAX-1:0] snoop_room,

    // state and candidates
    output bkh_tt_view_t                                       view,
    output logic                                               gc_valid,
    output bkh_grant_t                                         gc,
    output logic             [BKH_SECTORS-1:0]                 gc_mask,
    output logic                                               gc_wback,
    output bkh_mem_rd_t                                        rc,
    output bkh_mem_wr_t                                        wc,
    output bkh_tt_snp_cand_t [ CFG.agents-1:0]                 sc,
    output logic             [BKH_SECTORS-1:0]                 sc_paid,
    output logic             [BKH_SECTORS-1:0]                 claim,
    output logic             [BKH_SECTORS-1:0]                 rel_valid,
    output logic             [BKH_SECTORS-1:0][BKH_SLOT_W-1:0] rel_slot
);

  localparam int unsigned AGENTS = CFG.agents;
  localparam bkh_tt_kind_e KIND = (INDEX < CFG.txns) ? BKH_TT_TXN :
      (INDEX < CFG.txns + CFG.evicts) ? BKH_TT_EVICT : BKH_TT_WB;
  localparam logic [BKH_ENTRY_W-1:0] ME = BKH_ENTRY_W'(INDEX);
  localparam logic [BKH_AGENTS_MAX-1:0] AGENT_MASK = BKH_AGENTS_MAX'((1 << AGENTS) - 1);
  localparam logic IS_TXN = KIND == BKH_TT_TXN;

  logic valid_q;
  logic [BKH_LINE_W-1:0] line_q;
  logic [BKH_WAY_W-1:0] way_q;
  logic [BKH_WAY_W-1:0] way_d;
  bkh_tt_sector_t [BKH_SECTORS-1:0] sec_q;

  logic valid_d;
  logic [BKH_LINE_W-1:0] line_d;
  bkh_tt_sector_t [BKH_SECTORS-1:0] sec_d;

  // sector phase
  logic [BKH_SECTORS-1:0] open;
  logic [BKH_SECTORS-1:0] held;
  logic [BKH_SECTORS-1:0] awaited;
  logic [BKH_SECTORS-1:0] second;
  logic [BKH_SECTORS-1:0] sector_ready;
  logic [BKH_SECTORS-1:0] grant_ready;
  logic [BKH_SECTORS-1:0] wback_ready;
  logic [BKH_SECTORS-1:0] claim_d;
  logic [BKH_SECTORS-1:0] serves;

  always_comb begin
    for (int s = 0; s < BKH_SECTORS; s++) begin
      open[s] = sec_q[s].grant_need || sec_q[s].ack_pend || (sec_q[s].snp_out != '0) ||
          sec_q[s].mem_if_clean || sec_q[s].rd_need || sec_q[s].rd_busy || sec_q[s].wb_wait ||
          sec_q[s].wr_need || sec_q[s].wr_busy || sec_q[s].wback_owed || sec_q[s].wback_need ||
          sec_q[s].slot_valid || sec_q[s].wb2_valid;
      held[s] = open[s] || sec_q[s].waiters || sec_q[s].handed;
      sector_ready[s] = IS_TXN && sec_q[s].grant_need && (sec_q[s].snp_out == '0) &&
          !sec_q[s].wb_wait && !sec_q[s].mem_if_clean && !sec_q[s].rd_need && !sec_q[s].rd_busy &&
          (!sec_q[s].need_data || sec_q[s].have_data) &&
          (!sec_q[s].flip || (!sec_q[s].wr_need && !sec_q[s].wr_busy));
      wback_ready[s] = sec_q[s].wback_need;
    end

    for (int s = 0; s < BKH_SECTORS; s++) begin
      grant_ready[s] = sector_ready[s];
    end
  end

  // view
  always_comb begin
    view = '0;
    view.valid = valid_q;
    view.line = line_q;
    view.way = way_q;
    view.idle = valid_q && (held == '0);
    for (int s = 0; s < BKH_SECTORS; s++) begin
      view.open[s] = valid_q && open[s];
      // a handed sector belongs to its waiter even while its last owner's write is going
      view.busy[s] = valid_q && !sec_q[s].handed && (open[s] || sec_q[s].waiters);
      view.held[s] = valid_q && held[s];
      view.handed[s] = valid_q && sec_q[s].handed;
      view.hand_req[s] = valid_q && !open[s] && sec_q[s].waiters && !sec_q[s].handed;
      view.rec[s] = sec_q[s].rec;
      view.head[s] = sec_q[s].head;
      view.tail[s] = sec_q[s].tail;
      view.waiters[s] = sec_q[s].waiters;
      view.wback_owed[s] = sec_q[s].wback_owed;
      view.wback_rec[s] = sec_q[s].wback_rec;
      view.wb_from[s] = sec_q[s].snp_out;
      if (sec_q[s].wb_wait) begin
        view.wb_from[s][sec_q[s].wb_agent] = 1'b1;
      end
      if (sec_q[s].owner_valid && !sec_q[s].grant_need && !sec_q[s].ack_pend && !sec_q[s].wb2_valid) begin
        view.wb_from[s][sec_q[s].owner] = 1'b1;
      end
    end
  end

  // grant or write-back acknowledge candidate, only to an agent with room
  logic [BKH_SECTORS-1:0] grant_go;
  logic [BKH_SECTORS-1:0] wback_go;

  always_comb begin
    for (int s = 0; s < BKH_SECTORS; s++) begin
      grant_go[s] = grant_ready[s] && grant_room[sec_q[s].rec[BKH_REC_W-1:BKH_TXN_W]];
      wback_go[s] = wback_ready[s] && grant_room[sec_q[s].wback_rec[BKH_REC_W-1:BKH_TXN_W]];
    end
  end

  always_comb begin
    logic [1:0] first;
    logic [BKH_REC_W-1:0] rec;
    logic err;
    first = '0;
    rec = '0;
    err = 1'b0;
    gc = '0;
    gc_mask = '0;
    gc_wback = 1'b0;
    gc_valid = (grant_go != '0) || (wback_go != '0);
    gc.entry = ME;
    if (grant_go != '0) begin
      first = bkh_tt_first(grant_go);
      rec   = sec_q[first].rec;
      err   = sec_q[first].data_err;
      for (int s = 0; s < BKH_SECTORS; s++) begin
        gc_mask[s] = grant_ready[s] && (sec_q[s].rec == rec) && (sec_q[s].req_mask == sec_q[first].req_mask) &&
          (sec_q[s].data_err == err);
        gc.slot[s] = sec_q[s].slot;
      end
      gc.op = BKH_RSP_GRANT;
      gc.agent = rec[BKH_REC_W-1:BKH_TXN_W];
      gc.txn = rec[BKH_TXN_W-1:0];
      gc.granted = gc_mask;
      gc.status = err ? BKH_ERR : BKH_OK;
      for (int s = 0; s < BKH_SECTORS; s++) begin
        gc.excl[s] = gc_mask[s] && !err && sec_q[s].excl;
        gc.datamask[s] = gc_mask[s] && !err && sec_q[s].need_data && sec_q[s].have_data && !sec_q[s].flip;
      end
    end else begin
      first = bkh_tt_first(wback_go);
      rec   = sec_q[first].wback_rec;
      for (int s = 0; s < BKH_SECTORS; s++) begin
        gc_mask[s] = wback_ready[s] && (sec_q[s].wback_rec == rec);
      end
      gc_wback = 1'b1;
      gc.op = BKH_RSP_WB_ACK;
      gc.agent = rec[BKH_REC_W-1:BKH_TXN_W];
      gc.txn = rec[BKH_TXN_W-1:0];
      gc.status = BKH_OK;
    end
  end

  // memory read and write candidates
  always_comb begin
    logic [1:0] first;
    logic [BKH_SECTORS-1:0] need;
    rc = '0;
    rc.entry = ME;
    rc.line = line_q;
    for (int s = 0; s < BKH_SECTORS; s++) begin
      // a read waits for every write and every snoop of the sector and for its slot
      rc.mask[s] = sec_q[s].rd_need && !sec_q[s].wr_need && !sec_q[s].wr_busy && !sec_q[s].wb2_valid &&
          !sec_q[s].slot_valid && (sec_q[s].snp_out == '0);
      need[s] = sec_q[s].wr_need;
    end
    // one write per write-back, so that its acknowledge follows a single B
    wc = '0;
    wc.entry = ME;
    wc.line = line_q;
    first = bkh_tt_first(need);
    for (int s = 0; s < BKH_SECTORS; s++) begin
      wc.mask[s] = need[s] && (sec_q[s].wback_owed == sec_q[first].wback_owed) &&
          (!sec_q[s].wback_owed || (sec_q[s].wback_rec == sec_q[first].wback_rec));
      wc.slot[s] = sec_q[s].slot;
    end
  end

  // Snoop candidates per agent, sectors of one kind of snoop together. A snoop of the exclusive
  // holder is charged to the requester and any other to the snooped agent, which need room.
  always_comb begin
    logic [BKH_SECTORS-1:0] todo;
    logic [1:0] first;
    for (int s = 0; s < BKH_SECTORS; s++) begin
      sc_paid[s] = IS_TXN && sec_q[s].mem_if_clean;
    end
    for (int a = 0; a < AGENTS; a++) begin
      for (int s = 0; s < BKH_SECTORS; s++) begin
        todo[s] = sec_q[s].snp_out[a] && !sec_q[s].snp_sent[a] &&
            (sc_paid[s] ? snoop_room[sec_q[s].rec[BKH_REC_W-1:BKH_TXN_W]] : snoop_room[a]);
      end
      first = bkh_tt_first(todo);
      sc[a].op = sec_q[first].snp_op;
      for (int s = 0; s < BKH_SECTORS; s++) begin
        sc[a].mask[s] = todo[s] && (sec_q[s].snp_op == sec_q[first].snp_op);
      end
    end
  end

  assign ack_hit = ack_valid && (ack_entry == ME) && valid_q ? ack_mask & ack_pend_rec(ack_rec) : '0;

  function automatic logic [BKH_SECTORS-1:0] ack_pend_rec(input logic [BKH_REC_W-1:0] key);
    logic [BKH_SECTORS-1:0] hit;
    for (int s = 0; s < BKH_SECTORS; s++) begin
      hit[s] = IS_TXN && sec_q[s].ack_pend && (sec_q[s].rec == key);
    end
    return hit;
  endfunction

  // a sector of the acknowledge's record between its request and its acknowledge
  always_comb begin
    ack_found = 1'b0;
    for (int s = 0; s < BKH_SECTORS; s++) begin
      if (IS_TXN && (sec_q[s].grant_need || sec_q[s].ack_pend) && (sec_q[s].rec == ack_rec)) begin
        ack_found = ack_valid && (ack_entry == ME) && valid_q;
      end
    end
  end

  // snoop outcome on one sector
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bkh_tt_sector_t snoop_outcome(input bkh_tt_sector_t sector, input bkh_snp_res_t res,
                                                   input int s);
    bkh_tt_sector_t next;
    next = sector;
    next.snp_out[res.agent] = 1'b0;
    next.snp_sent[res.agent] = 1'b0;
    if (res.datamask[s]) begin
      next.slot = res.slot[s];
      next.slot_valid = 1'b1;
      next.slot_write = 1'b1;
      next.slot_grant = IS_TXN && sector.need_data && !sector.flip && sector.grant_need;
      next.have_data = 1'b1;
      next.wr_need = 1'b1;
      next.mem_if_clean = 1'b0;
    end else if (res.wbpend[s] && !sector.wb_in) begin
      next.wb_wait = 1'b1;
      next.wb_agent = res.agent;
      next.mem_if_clean = 1'b0;
    end
    return next;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Slot given back once its last reader is done, found from the state and the readers'
  // reports. A command only adds slots that still have a reader to come, except that a serve
  // hands the last owner's write-back data to its grant, so only that part of it is looked at.
  logic [BKH_SECTORS-1:0] rel_grant;
  logic [BKH_SECTORS-1:0] rel_write;

  always_comb begin
    for (int s = 0; s < BKH_SECTORS; s++) begin
      rel_grant[s] = sec_q[s].slot_grant;
      if (req_here && (req_serve[s] || req_error[s]) && sec_q[s].wback_owed &&
          sec_q[s].slot_valid && !sec_q[s].wb2_valid) begin
        rel_grant[s] = cmd.need_data[s] && !cmd.flip;
      end
      if (gdone_valid && (gdone.entry == ME) && gdone.datamask[s]) begin
        rel_grant[s] = 1'b0;
      end
      if (gp_valid && (gp_entry == ME) && gp_mask[s] && !gp_wback && !gp_datamask[s]) begin
        rel_grant[s] = 1'b0;
      end
      rel_write[s] = sec_q[s].slot_write && !(wdone_valid && (wdone.entry == ME) && wdone.mask[s]);
      rel_valid[s] = sec_q[s].slot_valid && !rel_grant[s] && !rel_write[s];
      rel_slot[s] = sec_q[s].slot;
    end
  end

`ifndef SYNTHESIS
  logic [BKH_SECTORS-1:0] chain_release;
  logic [BKH_SECTORS-1:0][BKH_SLOT_W-1:0] chain_slot;
`endif

  // next state
  always_comb begin
    valid_d = valid_q;
    line_d = line_q;
    way_d = way_q;
    sec_d = sec_q;
    claim_d = '0;
    serves = '0;

    if (fr_valid && (fr_entry == ME)) begin
      valid_d = 1'b0;
    end

    // allocation
    if ((req_here && req_alloc) || (evict_valid && (evict_entry == ME)) ||
        (wbd_alloc && (wbd_entry == ME))) begin
      valid_d = 1'b1;
      sec_d   = '0;
    end
    if (req_here && req_alloc) begin
      line_d = cmd.op.req.line;
    end
    if (req_here || (wbd_alloc && (wbd_entry == ME))) begin
      way_d = cmd.way;
    end
    if (evict_valid && (evict_entry == ME)) begin
      line_d = cmd.evict_line;
      for (int s = 0; s < BKH_SECTORS; s++) begin
        sec_d[s].snp_out = cmd.evict_holders[s] & AGENT_MASK;
        sec_d[s].snp_op  = BKH_SNP_INV;
      end
    end
    if (wbd_alloc && (wbd_entry == ME)) begin
      line_d = wbd.line;
    end

    // sectors served for a request
    for (int s = 0; s < BKH_SECTORS; s++) begin
      if (req_here && (req_serve[s] || req_error[s])) begin
        sec_d[s].rec = req_rec;
        sec_d[s].req_mask = cmd.op.req.mask;
        sec_d[s].grant_need = 1'b1;
        sec_d[s].ack_pend = 1'b0;
        sec_d[s].excl = cmd.excl[s];
        sec_d[s].need_data = cmd.need_data[s];
        sec_d[s].flip = cmd.flip;
        sec_d[s].snp_op = cmd.snoop_op;
        sec_d[s].snp_out = cmd.snoop_agents[s] & AGENT_MASK;
        sec_d[s].snp_sent = '0;
        sec_d[s].mem_if_clean = cmd.mem_if_clean[s];
        sec_d[s].rd_need = cmd.mem_read[s] && !cmd.mem_if_clean[s];
        sec_d[s].rd_busy = 1'b0;
        sec_d[s].wb_wait = 1'b0;
        sec_d[s].wb_in = 1'b0;
        sec_d[s].have_data = 1'b0;
        // an error grant is a transaction of its own that holds the sector until its acknowledge
        sec_d[s].data_err = req_error[s];
        sec_d[s].handed = 1'b0;
        sec_d[s].owner_valid = 1'b0;
        // the last owner's write-back came in before this transaction: its data is the
        // newest and serves the grant, and the sector stays open until its B
        if (sec_q[s].wback_owed && sec_q[s].slot_valid && !sec_q[s].wb2_valid) begin
          sec_d[s].have_data = 1'b1;
          sec_d[s].wb_in = 1'b1;
          sec_d[s].rd_need = 1'b0;
          sec_d[s].mem_if_clean = 1'b0;
          sec_d[s].slot_grant = cmd.need_data[s] && !cmd.flip;
          claim_d[s] = cmd.need_data[s] && !cmd.flip;
        end
        if (xfer_valid[s]) begin
          sec_d[s].waiters = 1'b1;
          sec_d[s].head = xfer_head[s];
          sec_d[s].tail = xfer_tail[s];
        end
      end
    end

    // write-back data; one that finds a write of the sector still going waits for it
    for (int s = 0; s < BKH_SECTORS; s++) begin
      awaited[s] = (sec_d[s].wb_wait && (sec_d[s].wb_agent == wbd.agent)) || sec_d[s].snp_out[wbd.agent];
      second[s]  = sec_d[s].slot_valid || sec_d[s].wr_need || sec_d[s].wr_busy || sec_d[s].wback_owed;
      if ((wbd_alloc && (wbd_entry == ME) && wbd_new_mask[s]) ||
          (wbd_to_mask[s] && (wbd_to_entry[s] == ME))) begin
        if (awaited[s]) begin
          sec_d[s].wb_wait = 1'b0;
          sec_d[s].wb_in = 1'b1;
          sec_d[s].mem_if_clean = 1'b0;
        end
        if (second[s]) begin
          sec_d[s].wb2_valid = 1'b1;
          sec_d[s].wb2_slot  = wbd.slot[s];
          sec_d[s].wb2_rec   = bkh_tt_rec(wbd.agent, wbd.txn);
          if (awaited[s] && sec_d[s].need_data && sec_d[s].grant_need && !sec_d[s].have_data) begin
            sec_d[s].rd_need = 1'b1;
          end
        end else begin
          // The data serves the grant only while the requester has room for it. Otherwise it
          // is only written, and the grant reads memory after the write's B, so that the slot
          // never waits for a held response channel.
          serves[s] = awaited[s] && IS_TXN && sec_d[s].need_data && !sec_d[s].flip &&
              sec_d[s].grant_need;
          sec_d[s].slot_grant = serves[s] && snoop_room[sec_d[s].rec[BKH_REC_W-1:BKH_TXN_W]];
          claim_d[s] = sec_d[s].slot_grant;
          sec_d[s].slot = wbd.slot[s];
          sec_d[s].slot_valid = 1'b1;
          sec_d[s].slot_write = 1'b1;
          sec_d[s].have_data = !serves[s] || sec_d[s].slot_grant;
          if (serves[s] && !sec_d[s].slot_grant) begin
            sec_d[s].rd_need = 1'b1;
          end
          sec_d[s].wr_need = 1'b1;
          sec_d[s].wback_owed = 1'b1;
          sec_d[s].wback_rec = bkh_tt_rec(wbd.agent, wbd.txn);
        end
      end
    end

    // snoop outcomes
    for (int s = 0; s < BKH_SECTORS; s++) begin
      if (snpa_valid && (snpa.entry == ME) && snpa.mask[s]) begin
        sec_d[s] = snoop_outcome(sec_d[s], snpa, s);
      end
      if (snpb_valid && (snpb.entry == ME) && snpb.mask[s]) begin
        sec_d[s] = snoop_outcome(sec_d[s], snpb, s);
      end
    end

    // memory read data
    if (rdata_valid && (rdata.entry == ME)) begin
      sec_d[rdata.sector].have_data = 1'b1;
      sec_d[rdata.sector].slot = rdata.slot;
      sec_d[rdata.sector].slot_valid = 1'b1;
      sec_d[rdata.sector].slot_grant = 1'b1;
      sec_d[rdata.sector].slot_write = 1'b0;
      sec_d[rdata.sector].data_err = rdata.status == BKH_ERR;
      sec_d[rdata.sector].rd_busy = 1'b0;
    end

    for (int s = 0; s < BKH_SECTORS; s++) begin
      // write responses
      if (wdone_valid && (wdone.entry == ME) && wdone.mask[s]) begin
        sec_d[s].wr_busy = 1'b0;
        sec_d[s].slot_write = 1'b0;
        // only the last part of a write-back split over entries acknowledges it
        if (sec_d[s].wback_owed) begin
          sec_d[s].wback_need = wdone_last;
          sec_d[s].wback_owed = wdone_last;
        end
      end

      // grant data read by the response unit
      if (gdone_valid && (gdone.entry == ME) && gdone.datamask[s]) begin
        sec_d[s].slot_grant = 1'b0;
      end

      // grant or acknowledge handed to the response unit
      if (gp_valid && (gp_entry == ME) && gp_mask[s]) begin
        if (gp_wback) begin
          sec_d[s].wback_need = 1'b0;
          sec_d[s].wback_owed = 1'b0;
        end else begin
          sec_d[s].grant_need = 1'b0;
          sec_d[s].ack_pend   = 1'b1;
          if (!gp_datamask[s]) begin
            sec_d[s].slot_grant = 1'b0;
          end
        end
      end

      // memory requests sent
      if (rp_valid && (rp_entry == ME) && rp_mask[s]) begin
        sec_d[s].rd_need = 1'b0;
        sec_d[s].rd_busy = 1'b1;
      end
      if (wp_valid && (wp_entry == ME) && wp_mask[s]) begin
        sec_d[s].wr_need = 1'b0;
        sec_d[s].wr_busy = 1'b1;
      end

      // snoops sent, and snoops given back unsent
      for (int a = 0; a < AGENTS; a++) begin
        if (ss_valid[a] && (ss_entry[a] == ME) && ss_mask[a][s]) begin
          sec_d[s].snp_sent[a] = 1'b1;
        end
        if (sb_valid[a] && (sb_entry[a] == ME) && sb_mask[a][s]) begin
          sec_d[s].snp_sent[a] = 1'b0;
        end
      end

      // completion acknowledge
      if (ack_hit[s]) begin
        sec_d[s].ack_pend = 1'b0;
        sec_d[s].owner_valid = sec_q[s].excl;
        sec_d[s].owner = sec_q[s].rec[BKH_REC_W-1:BKH_TXN_W];
      end
    end

    // oldest waiter takes the sector
    if (hp_valid && (hp_entry == ME)) begin
      sec_d[hp_sector].handed = 1'b1;
      sec_d[hp_sector].rec = sec_q[hp_sector].head;
      sec_d[hp_sector].head = hp_next;
      if (hp_last) begin
        sec_d[hp_sector].waiters = 1'b0;
      end
    end

    for (int s = 0; s < BKH_SECTORS; s++) begin
      // the list moved to the entry that serves the handed sector
      if (hclr_valid[s] && (hclr_entry[s] == ME)) begin
        sec_d[s].handed  = 1'b0;
        sec_d[s].waiters = 1'b0;
      end

      // join a wait list
      if (app_valid[s] && (app_entry[s] == ME)) begin
        if (!sec_d[s].waiters) begin
          sec_d[s].head = app_rec;
        end
        sec_d[s].tail = app_rec;
        sec_d[s].waiters = 1'b1;
      end

      // the exclusive holder answered without data, so memory has the newest copy
      if (sec_d[s].mem_if_clean && (sec_d[s].snp_out == '0) && !sec_d[s].have_data &&
          !sec_d[s].wb_wait && !sec_d[s].wb_in) begin
        sec_d[s].mem_if_clean = 1'b0;
        sec_d[s].rd_need = 1'b1;
      end

`ifndef SYNTHESIS
      chain_release[s] = sec_d[s].slot_valid && !sec_d[s].slot_grant && !sec_d[s].slot_write;
      chain_slot[s] = sec_d[s].slot;
`endif
      if (rel_valid[s]) begin
        sec_d[s].slot_valid = 1'b0;
      end

      // the second write-back starts once the first write and its slot are done
      if (sec_d[s].wb2_valid && !sec_d[s].slot_valid && !sec_d[s].wr_need && !sec_d[s].wr_busy &&
          !sec_d[s].wback_owed && !sec_d[s].wback_need) begin
        sec_d[s].wb2_valid = 1'b0;
        sec_d[s].slot = sec_d[s].wb2_slot;
        sec_d[s].slot_valid = 1'b1;
        sec_d[s].slot_write = 1'b1;
        sec_d[s].slot_grant = 1'b0;
        sec_d[s].wr_need = 1'b1;
        sec_d[s].wback_owed = 1'b1;
        sec_d[s].wback_rec = sec_d[s].wb2_rec;
      end
    end
  end

  // write-back data handed to a grant, reported to the data buffer a cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      sec_q   <= '0;
      claim   <= '0;
    end else begin
      valid_q <= valid_d;
      sec_q   <= sec_d;
      claim   <= claim_d;
    end
  end

  always_ff @(posedge clk) begin
    line_q <= line_d;
    way_q  <= way_d;
  end

`ifndef SYNTHESIS
  logic [BKH_SECTORS-1:0] slot_set;

  always_comb begin
    for (int s = 0; s < BKH_SECTORS; s++) begin
      slot_set[s] = (rdata_valid && (rdata.entry == ME) && (rdata.sector == 2'(s))) ||
          (snpa_valid && (snpa.entry == ME) && snpa.mask[s] && snpa.datamask[s]) ||
          (snpb_valid && (snpb.entry == ME) && snpb.mask[s] && snpb.datamask[s]);
    end
  end

  a_free_idle :
  assert property (@(posedge clk) disable iff (!rst_n) fr_valid && (fr_entry == ME) |-> view.idle);
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      (req_here && req_alloc) || (evict_valid && (evict_entry == ME)) ||
      (wbd_alloc && (wbd_entry == ME)) |-> !valid_q);
  if (!IS_TXN) begin : g_not_txn
    a_kind_txn :
    assert property (@(posedge clk) disable iff (!rst_n) !req_here);
  end
  if (KIND != BKH_TT_EVICT) begin : g_not_evict
    a_kind_evict :
    assert property (@(posedge clk) disable iff (!rst_n) !(evict_valid && (evict_entry == ME)));
  end
  a_serve_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_here && !req_alloc |-> valid_q && (line_q == cmd.op.req.line));
  a_rdata_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      rdata_valid && (rdata.entry == ME) |-> valid_q && sec_q[rdata.sector].rd_busy);
  logic [BKH_SECTORS-1:0] wr_busy_now;

  always_comb begin
    for (int s = 0; s < BKH_SECTORS; s++) wr_busy_now[s] = sec_q[s].wr_busy;
  end

  a_wdone_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      wdone_valid && (wdone.entry == ME) |-> valid_q && ((wdone.mask & ~wr_busy_now) == '0));

  for (genvar s = 0; s < BKH_SECTORS; s++) begin : g_sector_checks
    // a sector may only be open with a write-back of its last owner when it is served
    a_serve_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_here && (req_serve[s] || req_error[s]) |-> !open[s] || (sec_q[s].wback_owed && !sec_q[s].grant_need && !sec_q[s].ack_pend));
    a_serve_handed :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_here && (req_serve[s] || req_error[s]) && sec_q[s].handed |-> sec_q[s].rec == req_rec);
    a_second_write_single :
    assert property (@(posedge clk) disable iff (!rst_n)
        ((wbd_alloc && (wbd_entry == ME) && wbd_new_mask[s]) || (wbd_to_mask[s] && (wbd_to_entry[s] == ME)))
        |-> !sec_q[s].wb2_valid);
    a_slot_single :
    assert property (@(posedge clk) disable iff (!rst_n) slot_set[s] |-> !sec_q[s].slot_valid);
    a_one_snoop_per_agent :
    assert property (@(posedge clk) disable iff (!rst_n) (sec_q[s].snp_sent & ~sec_q[s].snp_out) == '0);
    a_pop_has_waiters :
    assert property (@(posedge clk) disable iff (!rst_n)
        hp_valid && (hp_entry == ME) && (hp_sector == 2'(s)) |-> sec_q[s].waiters && !sec_q[s].handed);
    a_handed_not_open :
    assert property (@(posedge clk) disable iff (!rst_n)
        sec_q[s].handed |-> !open[s] || (sec_q[s].wback_owed && !sec_q[s].grant_need && !sec_q[s].ack_pend));
  end
  // the early release agrees with the state that every update of the cycle leaves
  for (genvar s = 0; s < BKH_SECTORS; s++) begin : g_release_checks
    a_release_early :
    assert property (@(posedge clk) disable iff (!rst_n)
        (rel_valid[s] == chain_release[s]) && (!rel_valid[s] || (rel_slot[s] == chain_slot[s])));
  end
  a_candidate_room :
  assert property (@(posedge clk) disable iff (!rst_n) gc_valid |-> grant_room[gc.agent]);
  // a grant answers sectors of one request, and a served read-own or upgrade sector is exclusive
  logic [BKH_SECTORS-1:0] owed_excl;

  always_ff @(posedge clk) begin
    for (int s = 0; s < BKH_SECTORS; s++) begin
      if (req_here && (req_serve[s] || req_error[s])) begin
        owed_excl[s] <= req_serve[s] && !cmd.op.req.bad &&
            ((cmd.op.req.op == BKH_REQ_RD_OWN) || (cmd.op.req.op == BKH_REQ_UPGRADE));
      end
    end
  end

  a_grant_one_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      gc_valid && (grant_go != '0) |-> (gc.granted & ~sec_q[bkh_tt_first(grant_go)].req_mask) == '0);
  a_grant_own_excl :
  assert property (@(posedge clk) disable iff (!rst_n)
      gc_valid && (grant_go != '0) && (gc.status == BKH_OK) |->
      ((gc.granted & owed_excl) & ~gc.excl) == '0);
  for (genvar s = 0; s < BKH_SECTORS; s++) begin : g_claim_checks
    if (IS_TXN) begin : g_txn
      a_claim_slot :
      assert property (@(posedge clk) disable iff (!rst_n)
          claim[s] |-> sec_q[s].slot_valid && sec_q[s].slot_grant);
    end
    for (genvar a = 0; a < AGENTS; a++) begin : g_back
      a_back_unsent :
      assert property (@(posedge clk) disable iff (!rst_n)
          sb_valid[a] && (sb_entry[a] == ME) && sb_mask[a][s] |->
          sec_q[s].snp_out[a] && sec_q[s].snp_sent[a]);
    end
  end
`endif

endmodule
