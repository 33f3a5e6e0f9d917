module bk_home_tt
  import bk_home_pkg::*;
  import bk_home_tt_pkg::*;
#(
    parameter bk_home_cfg_t CFG = BKH_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // directory pipe
    input  logic         [ BKH_LINE_W-1:0] match_line,
    output bkh_match_t                     match,
    input  logic                           cmd_valid,
    input  bkh_dir_cmd_t                   cmd,
    output logic         [BKH_ENTRY_W-1:0] free_txns,
    output logic         [BKH_ENTRY_W-1:0] free_evicts,
    output logic         [BKH_ENTRY_W-1:0] free_wbs,
    output logic         [BKH_ENTRY_W-1:0] free_txn_entry,
    output logic         [BKH_ENTRY_W-1:0] free_evict_entry,
    output logic         [BKH_ENTRY_W-1:0] free_wb_entry,
    output logic                           entry_waiting,
    output logic                           wake_valid,
    input  logic                           wake_ready,
    output bkh_op_t                        wake,
    output logic                           snpres_valid,
    input  logic                           snpres_ready,
    output bkh_op_t                        snpres,

    // ingress
    output logic                        rec_read,
    output logic      [  BKH_REC_W-1:0] rec_id,
    output logic      [BKH_SECTORS-1:0] rec_mask,
    input  bkh_req_t                    rec,
    input  logic                        srsp_valid,
    output logic                        srsp_ready,
    input  bkh_srsp_t                   srsp,
    input  logic                        ack_valid,
    output logic                        ack_ready,
    input  bkh_ack_t                    ack,

    // snoops to the agents
    output logic         [CFG.agents-1:0] snoop_valid,
    input  logic         [CFG.agents-1:0] snoop_ready,
    output bk_home_snp_t                  snoop      [CFG.agents],

    // payer of each snooped sector's data, and snoops that the data buffer gives back
    output logic [CFG.agents-1:0][BKH_SECTORS-1:0]                  snoop_paid,
    output logic [CFG.agents-1:0][BKH_SECTORS-1:0][BKH_AGENT_W-1:0] snoop_payer,
    input  logic [CFG.agents-1:0]                                   snoop_cancel,

    // memory
    output logic           rd_valid,
    input  logic           rd_ready,
    output bkh_mem_rd_t    rd,
    input  logic           rdata_valid,
    input  bkh_mem_rdata_t rdata,
    output logic           wr_valid,
    input  logic           wr_ready,
    output bkh_mem_wr_t    wr,
    input  logic           wdone_valid,
    input  bkh_mem_wdone_t wdone,

    // responses and data buffer
    output logic                             grant_valid,
    input  logic                             grant_ready,
    output bkh_grant_t                       grant,
    input  logic                             grant_done_valid,
    input  bkh_grant_done_t                  grant_done,
    input  logic            [CFG.agents-1:0] data_freed,
    input  logic            [CFG.agents-1:0] short_freed,
    output logic                             slot_free_valid,
    output logic            [BKH_SLOT_W-1:0] slot_free,

    // agents whose memory reads and snoops may take data-buffer slots
    input logic [CFG.agents-1:0] read_room,
    input logic [CFG.agents-1:0] snoop_room,

    // answered snoops with their paid data, and write-back data that a grant took, for the
    // data buffer's count of each agent's slots
    output logic                                    settle_valid,
    output logic [BKH_SECTORS-1:0]                  settle_mask,
    output logic [BKH_SECTORS-1:0]                  settle_paid,
    output logic [BKH_SECTORS-1:0][BKH_AGENT_W-1:0] settle_payer,
    output logic [BKH_AGENT_W-1:0]                  settle_agent,
    output logic [BKH_SECTORS-1:0]                  settle_data,
    output logic [BKH_SECTORS-1:0][ BKH_SLOT_W-1:0] settle_slot,
    output logic [BKH_SECTORS-1:0]                  claim_valid,
    output logic [BKH_SECTORS-1:0][ BKH_SLOT_W-1:0] claim_slot,
    output logic [BKH_SECTORS-1:0][BKH_AGENT_W-1:0] claim_agent,

    // registers, snoop response errors first, then acknowledge errors
    output bkh_evt_t       evt,
    output logic     [1:0] err_valid,
    output bkh_err_t       err      [2]
);

  localparam int unsigned AGENTS = CFG.agents;
  localparam int unsigned TXNS = CFG.txns;
  localparam int unsigned EVICTS = CFG.evicts;
  localparam int unsigned WBS = CFG.wbs;
  localparam int unsigned ENTRIES = TXNS + EVICTS + WBS;
  localparam int unsigned SNOOPERS = TXNS + EVICTS;
  localparam int unsigned ENTRY_IDX_W = $clog2(ENTRIES);
  localparam int unsigned RECS = AGENTS * BKH_REQ_IDS;
  localparam int unsigned REC_IDX_W = $clog2(RECS);
  localparam int unsigned SET_BITS = $clog2(CFG.sf_sets);
  localparam int unsigned HISTORY = 3;
  localparam int unsigned REL_PORTS = 5 * BKH_SECTORS;
  // every way of a set with a way waiter holds an entry; a few more cover woken waiters on
  // their way back
  localparam int unsigned WAY_SLOTS = (ENTRIES + CFG.sf_ways - 1) / CFG.sf_ways + 4;

  function automatic logic [REC_IDX_W-1:0] rec_index(input logic [BKH_AGENT_W-1:0] agent,
                                                     input logic [BKH_TXN_W-1:0] txn);
    return REC_IDX_W'(agent) * REC_IDX_W'(BKH_REQ_IDS) + REC_IDX_W'(txn);
  endfunction

  function automatic logic [BKH_ENTRY_W-1:0] lowest(input logic [ENTRIES-1:0] mask);
    logic [BKH_ENTRY_W-1:0] index;
    index = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (mask[e]) index = BKH_ENTRY_W'(e);
    end
    return index;
  endfunction

  // entries
  bkh_tt_view_t view[ENTRIES];
  logic gc_valid[ENTRIES];
  bkh_grant_t gc[ENTRIES];
  logic [BKH_SECTORS-1:0] gc_mask[ENTRIES];
  logic gc_wback[ENTRIES];
  bkh_mem_rd_t rc[ENTRIES];
  bkh_mem_wr_t wc[ENTRIES];
  bkh_tt_snp_cand_t [AGENTS-1:0] sc[ENTRIES];
  logic [BKH_SECTORS-1:0] sc_paid[ENTRIES];
  logic [BKH_SECTORS-1:0] claim[ENTRIES];
  logic [BKH_SECTORS-1:0] rel_valid[ENTRIES];
  logic [BKH_SECTORS-1:0][BKH_SLOT_W-1:0] rel_slot[ENTRIES];
  logic [BKH_SECTORS-1:0] ack_hit[ENTRIES];
  logic [ENTRIES-1:0] ack_found;

  // command fields
  bkh_op_t op;
  logic [BKH_REC_W-1:0] cmd_rec;
  logic [BKH_SECTORS-1:0] req_mask;
  logic is_req;
  logic req_go;
  logic [BKH_SECTORS-1:0] serve;
  logic [BKH_SECTORS-1:0] errg;
  logic [BKH_SECTORS-1:0] waits;
  logic is_bad_req;
  logic wb_new;
  logic wb_cmd;
  logic wb_error;
  logic wb_ack_now;
  logic [BKH_SECTORS-1:0] wb_new_mask;
  logic [BKH_SECTORS-1:0] wb_to_mask;
  logic [BKH_SECTORS-1:0] wb_dropped;

  assign op = cmd.op;
  assign cmd_rec = (op.kind == BKH_OP_WB) ? bkh_tt_rec(
      op.wb.agent, op.wb.txn
  ) : bkh_tt_rec(
      op.req.agent, op.req.txn
  );
  assign req_mask = op.woken ? op.wake_mask : op.req.mask;
  assign is_req = cmd_valid && (cmd.action == BKH_DO_REQ);
  assign req_go = is_req && !cmd.wait_entry && !cmd.wait_way;
  assign serve = req_go ? cmd.serve : '0;
  assign errg = req_go ? cmd.error_grant : '0;
  assign waits = req_go ? cmd.wait_sector : '0;
  assign is_bad_req = cmd_valid && (cmd.action == BKH_DO_BAD) && (op.kind == BKH_OP_REQ);
  assign wb_cmd = cmd_valid && ((cmd.action == BKH_DO_WB_ENTRY) || (cmd.action == BKH_DO_WB_TO));
  assign wb_error = cmd_valid && (cmd.action == BKH_DO_WB_ERROR);
  // free entries
  logic [ENTRIES-1:0] free_q;
  logic [ENTRIES-1:0] txn_pool;
  logic [ENTRIES-1:0] evict_pool;
  logic [ENTRIES-1:0] wb_pool;
  logic [BKH_ENTRY_W-1:0] new_txn;
  logic [BKH_ENTRY_W-1:0] new_evict;
  logic [BKH_ENTRY_W-1:0] new_wb;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      txn_pool[e] = free_q[e] && (e < TXNS);
      evict_pool[e] = free_q[e] && (e >= TXNS) && (e < SNOOPERS);
      wb_pool[e] = free_q[e] && (e >= SNOOPERS);
    end
  end

  assign new_txn = lowest(txn_pool);
  assign new_evict = lowest(evict_pool);
  assign new_wb = lowest(wb_pool);
  assign free_txn_entry = new_txn;
  assign free_evict_entry = new_evict;
  assign free_wb_entry = new_wb;

  // The command's line is compared with every entry at once, so that the command's entry
  // numbers select single flags, and the entries take the request's transaction entry as a
  // one-hot select.
  logic [BKH_WLINE_W-1:0] cmd_line;
  logic [ENTRIES-1:0] line_eq;

  assign cmd_line = (op.kind == BKH_OP_WB) ? op.wb.line[BKH_WLINE_W-1:0] : op.req.line[BKH_WLINE_W-1:0];

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      line_eq[e] = view[e].line[BKH_WLINE_W-1:0] == cmd_line;
    end
  end

  // transaction entry of the line: the pipe's hint, else one allocated in the last cycles,
  // which the pipe's line match could not see yet, else a new one
  //
  // Every served request that did not take its hint is recorded with the entry it took, also
  // one taken from the history. Requests behind it that still name the ended entry by
  // forwarding then reach the line's entry however long their chain is.
  logic [HISTORY-1:0] hist_valid;
  logic [BKH_WLINE_W-1:0] hist_line[HISTORY];
  logic [BKH_ENTRY_W-1:0] hist_entry[HISTORY];
  logic hint_ok;
  logic hist_ok;
  logic [BKH_ENTRY_W-1:0] hist_pick;
  logic [BKH_ENTRY_W-1:0] txn_entry;
  logic txn_alloc;
  logic txn_alloc_valid;
  logic hist_push;
  logic [ENTRIES-1:0] hint_hot;
  logic [ENTRIES-1:0] hist_hot;
  logic [ENTRIES-1:0] new_hot;
  logic [ENTRIES-1:0] txn_hot;

  function automatic logic entry_on_line(input logic [BKH_ENTRY_W-1:0] entry);
    return (32'(entry) < TXNS) && view[ENTRY_IDX_W'(entry)].valid && line_eq[ENTRY_IDX_W'(entry)];
  endfunction

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      hint_hot[e] = cmd.use_existing && (32'(cmd.entry) == e) && (e < TXNS) && view[e].valid &&
          line_eq[e];
    end
    hint_ok   = hint_hot != '0;
    hist_ok   = 1'b0;
    hist_pick = '0;
    for (int h = HISTORY - 1; h >= 0; h--) begin
      if (hist_valid[h] && (hist_line[h] == cmd_line) && entry_on_line(hist_entry[h])) begin
        hist_ok   = 1'b1;
        hist_pick = hist_entry[h];
      end
    end
    txn_alloc = !hint_ok && !hist_ok;
    txn_entry = hint_ok ? cmd.entry : (hist_ok ? hist_pick : new_txn);
  end

  // the same choice one-hot, for the entries
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      hist_hot[e] = 32'(hist_pick) == e;
      new_hot[e]  = 32'(new_txn) == e;
      txn_hot[e]  = hint_hot[e] || (!hint_ok && (hist_ok ? hist_hot[e] : new_hot[e]));
    end
  end

  assign txn_alloc_valid = ((serve | errg) != '0) && txn_alloc;
  assign hist_push = ((serve | errg) != '0) && !hint_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_valid <= '0;
    end else begin
      hist_valid <= {hist_valid[HISTORY-2:0], hist_push};
    end
  end

  always_ff @(posedge clk) begin
    hist_line[0]  <= op.req.line[BKH_WLINE_W-1:0];
    hist_entry[0] <= txn_entry;
    for (int h = 1; h < HISTORY; h++) begin
      hist_line[h]  <= hist_line[h-1];
      hist_entry[h] <= hist_entry[h-1];
    end
  end

  // filter victim with holders becomes an eviction entry
  logic evict_do;
  logic [BKH_SECTORS-1:0] evict_sectors;

  always_comb begin
    for (int s = 0; s < BKH_SECTORS; s++) begin
      evict_sectors[s] = (cmd.evict_holders[s] & BKH_AGENTS_MAX'((1 << AGENTS) - 1)) != '0;
    end
  end

  assign evict_do = req_go && cmd.evict && (evict_sectors != '0);

  // sectors handed to this woken request, and the entry that handed them
  logic [BKH_SECTORS-1:0] from_found;
  logic [BKH_SECTORS-1:0][BKH_ENTRY_W-1:0] from_entry;
  logic [BKH_SECTORS-1:0] xfer_valid;
  logic [BKH_SECTORS-1:0][BKH_REC_W-1:0] xfer_head;
  logic [BKH_SECTORS-1:0][BKH_REC_W-1:0] xfer_tail;
  logic [BKH_SECTORS-1:0] hclr_valid;

  always_comb begin
    for (int s = 0; s < BKH_SECTORS; s++) begin
      from_found[s] = 1'b0;
      from_entry[s] = '0;
      for (int e = 0; e < ENTRIES; e++) begin
        if (view[e].handed[s] && (view[e].rec[s] == cmd_rec)) begin
          from_found[s] = 1'b1;
          from_entry[s] = from_entry[s] | BKH_ENTRY_W'(e);
        end
      end
      from_found[s] = from_found[s] && is_req && op.woken && op.wake_mask[s];
      xfer_valid[s] = 1'b0;
      xfer_head[s]  = view[ENTRY_IDX_W'(from_entry[s])].head[s];
      xfer_tail[s]  = view[ENTRY_IDX_W'(from_entry[s])].tail[s];
      hclr_valid[s] = 1'b0;
      if (from_found[s] && (serve[s] || errg[s]) && (from_entry[s] != txn_entry)) begin
        xfer_valid[s] = view[ENTRY_IDX_W'(from_entry[s])].waiters[s];
        hclr_valid[s] = 1'b1;
      end
    end
  end

  // wait list joins; a sector that is no longer held wakes the request at once
  logic [BKH_SECTORS-1:0] app_valid;
  logic [BKH_SECTORS-1:0] app_link;
  logic [BKH_SECTORS-1:0][BKH_REC_W-1:0] app_tail;
  logic [BKH_SECTORS-1:0] immediate;

  always_comb begin
    for (int s = 0; s < BKH_SECTORS; s++) begin
      logic [ENTRY_IDX_W-1:0] holder;
      logic holder_ok;
      holder = ENTRY_IDX_W'(cmd.wait_on[s]);
      // a request never waits behind a sector handed to itself
      holder_ok = (32'(cmd.wait_on[s]) < ENTRIES) && view[holder].held[s] && line_eq[holder] &&
          !(view[holder].handed[s] && (view[holder].rec[s] == cmd_rec));
      app_valid[s] = waits[s] && holder_ok;
      app_link[s] = view[holder].waiters[s];
      app_tail[s] = view[holder].tail[s];
      immediate[s] = waits[s] && !holder_ok;
    end
  end

  // entry end, one a cycle; entries a command may still name are kept
  logic [ENTRIES-1:0] idle;
  logic fr_valid;
  logic [ENTRY_IDX_W-1:0] fr_index;
  logic [BKH_ENTRY_W-1:0] fr_entry;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      idle[e] = view[e].idle && !(cmd_valid && (32'(cmd.entry) == e));
      for (int h = 0; h < HISTORY; h++) begin
        if (hist_valid[h] && (32'(hist_entry[h]) == e)) idle[e] = 1'b0;
      end
    end
  end

  bk_home_tt_pick #(
      .N(ENTRIES)
  ) u_free_pick (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (idle),
      .take (fr_valid),
      .valid(fr_valid),
      .index(fr_index)
  );

  assign fr_entry = BKH_ENTRY_W'(fr_index);

  // write-back target of each sector: the entry that holds it now, which is the one the pipe
  // named or, when that one ended after the decision, a transaction entry that the line's
  // requests took in the last cycles
  logic [BKH_SECTORS-1:0] wb_taken;
  logic [BKH_SECTORS-1:0] wb_existing;
  logic [BKH_SECTORS-1:0][BKH_ENTRY_W-1:0] wb_holder;

  function automatic logic holds_sector(input logic [BKH_ENTRY_W-1:0] entry,
                                        input logic [1:0] sector);
    return (32'(entry) < ENTRIES) && view[ENTRY_IDX_W'(entry)].held[sector] &&
        line_eq[ENTRY_IDX_W'(entry)];
  endfunction

  function automatic logic entry_live(input logic [BKH_ENTRY_W-1:0] entry);
    return (32'(entry) < ENTRIES) && view[ENTRY_IDX_W'(entry)].valid &&
        line_eq[ENTRY_IDX_W'(entry)] && !(fr_valid && (fr_entry == entry));
  endfunction

  always_comb begin
    logic hist_live;
    logic [BKH_ENTRY_W-1:0] hist_live_entry;
    logic [BKH_SECTORS-1:0] hist_holds;
    logic [BKH_SECTORS-1:0][BKH_ENTRY_W-1:0] hist_holder;
    hist_live = 1'b0;
    hist_live_entry = '0;
    for (int h = HISTORY - 1; h >= 0; h--) begin
      if (hist_valid[h] && entry_live(hist_entry[h])) begin
        hist_live = 1'b1;
        hist_live_entry = hist_entry[h];
      end
    end
    for (int s = 0; s < BKH_SECTORS; s++) begin
      wb_taken[s] = wb_cmd && op.wb.mask[s] && (cmd.serve[s] || cmd.wait_sector[s]);
      hist_holds[s] = 1'b0;
      hist_holder[s] = '0;
      for (int h = HISTORY - 1; h >= 0; h--) begin
        if (hist_valid[h] && holds_sector(hist_entry[h], 2'(s))) begin
          hist_holds[s]  = 1'b1;
          hist_holder[s] = hist_entry[h];
        end
      end

      // an awaited sector that is no longer held goes to a live entry of the line, which
      // reopens it, so that a request behind the write-back in the pipe finds the data there
      wb_existing[s] = 1'b1;
      if (holds_sector(cmd.wait_on[s], 2'(s))) begin
        wb_holder[s] = cmd.wait_on[s];
      end else if (hist_holds[s]) begin
        wb_holder[s] = hist_holder[s];
      end else if (cmd.wait_sector[s] && entry_live(cmd.wait_on[s])) begin
        wb_holder[s] = cmd.wait_on[s];
      end else if (cmd.wait_sector[s] && hist_live) begin
        wb_holder[s] = hist_live_entry;
      end else begin
        wb_existing[s] = 1'b0;
        wb_holder[s]   = cmd.wait_on[s];
      end
    end
  end

  // a sector with no such entry takes a new write-back entry, and one is kept out of free_wbs
  // for an awaited sector whose entry ended after the decision
  assign wb_new_mask = wb_taken & ~wb_existing;
  assign wb_to_mask = wb_taken & wb_existing;
  assign wb_new = wb_new_mask != '0;
  // a bad write-back holds no slots; a refused sector's data is dropped
  assign wb_dropped = (wb_cmd || wb_error) ? (op.wb.mask & ~wb_new_mask & ~wb_to_mask) : '0;
  assign wb_ack_now = wb_error || (cmd_valid && ((cmd.action == BKH_DO_RELEASE) ||
      ((cmd.action == BKH_DO_BAD) && (op.kind == BKH_OP_WB))));

  // free pools and counts
  logic [ENTRIES-1:0] alloc_bits;
  logic [BKH_ENTRY_W-1:0] txn_count;
  logic [BKH_ENTRY_W-1:0] evict_count;
  logic [BKH_ENTRY_W-1:0] wb_count;
  logic [BKH_ENTRY_W-1:0] txn_count_next;
  logic [BKH_ENTRY_W-1:0] evict_count_next;
  logic [BKH_ENTRY_W-1:0] wb_count_next;

  always_comb begin
    alloc_bits = '0;
    if (txn_alloc_valid) alloc_bits[ENTRY_IDX_W'(new_txn)] = 1'b1;
    if (evict_do) alloc_bits[ENTRY_IDX_W'(new_evict)] = 1'b1;
    if (wb_new) alloc_bits[ENTRY_IDX_W'(new_wb)] = 1'b1;
    txn_count_next = txn_count - BKH_ENTRY_W'(txn_alloc_valid) +
        BKH_ENTRY_W'(fr_valid && (32'(fr_index) < TXNS));
    evict_count_next = evict_count - BKH_ENTRY_W'(evict_do) +
        BKH_ENTRY_W'(fr_valid && (32'(fr_index) >= TXNS) && (32'(fr_index) < SNOOPERS));
    wb_count_next = wb_count - BKH_ENTRY_W'(wb_new) + BKH_ENTRY_W'(fr_valid && (32'(fr_index) >= SNOOPERS));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q <= '1;
      txn_count <= BKH_ENTRY_W'(TXNS);
      evict_count <= BKH_ENTRY_W'(EVICTS);
      wb_count <= BKH_ENTRY_W'(WBS);
      free_txns <= '0;
      free_evicts <= '0;
      free_wbs <= '0;
    end else begin
      free_q <= (free_q & ~alloc_bits) | (fr_valid ? (ENTRIES'(1) << fr_index) : '0);
      txn_count <= txn_count_next;
      evict_count <= evict_count_next;
      wb_count <= wb_count_next;
      free_txns <= txn_count_next;
      free_evicts <= evict_count_next;
      free_wbs <= (wb_count_next != '0) ? wb_count_next - BKH_ENTRY_W'(1) : '0;
    end
  end

  // completion acknowledges: record to entry, one cycle; the error grant of a bad request has
  // no entry, and its acknowledge is taken without one
  logic ack_row_write;
  logic [BKH_ENTRY_W-1:0] ack_entry;
  logic ack_known;
  logic ack_q_valid;
  logic ack_q_known;
  logic ack_q_err;
  bkh_ack_t ack_q;
  logic [BKH_SECTORS-1:0] ack_hits;
  logic [BKH_LINE_W-1:0] ack_line;
  logic ack_error;
  logic [RECS-1:0] err_answered;
  logic [REC_IDX_W-1:0] cmd_rec_index;
  logic [REC_IDX_W-1:0] ack_rec_index;

  assign ack_ready = 1'b1;
  assign ack_known = (32'(ack.agent) < AGENTS) && (32'(ack.txn) < BKH_REQ_IDS);
  assign ack_row_write = (serve | errg) != '0;
  assign cmd_rec_index = rec_index(op.req.agent, op.req.txn);
  assign ack_rec_index = rec_index(ack.agent, ack.txn);

  bk_ram_2p #(
      .DEPTH(RECS),
      .WIDTH(BKH_ENTRY_W)
  ) u_ack_rows (
      .clk  (clk),
      .re   (ack_valid && ack_known),
      .raddr(ack_rec_index),
      .rdata(ack_entry),
      .we   (ack_row_write),
      .waddr(cmd_rec_index),
      .wdata(txn_entry)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_q_valid <= 1'b0;
      ack_q_known <= 1'b0;
      ack_q_err <= 1'b0;
      err_answered <= '0;
    end else begin
      ack_q_valid <= ack_valid;
      ack_q_known <= ack_known;
      ack_q_err   <= ack_known && err_answered[ack_rec_index];
      if (is_bad_req) begin
        err_answered[cmd_rec_index] <= 1'b1;
      end else if ((serve | errg) != '0) begin
        err_answered[cmd_rec_index] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ack_valid) ack_q <= ack;
  end

  always_comb begin
    ack_hits = '0;
    for (int e = 0; e < ENTRIES; e++) ack_hits = ack_hits | ack_hit[e];
  end

  // line of the entry that holds the acknowledge's record open, 0 when none does
  always_comb begin
    ack_line = '0;
    for (int e = 0; e < ENTRIES; e++) ack_line = ack_line | (ack_found[e] ? view[e].line : '0);
  end

  // an acknowledge that ingress has recorded already is not recorded again
  assign ack_error = ack_q_valid && !ack_q.recorded && (!ack_q_known || (ack_q.mask == '0) ||
      (((ack_q.mask & ~ack_hits) != '0) && !ack_q_err));

  // write-back acknowledges: a write-back split over entries is acknowledged by the part
  // whose B comes last
  localparam int unsigned WB_IDS = AGENTS * 128;
  localparam int unsigned WB_IDX_W = $clog2(WB_IDS);

  // write-back ids are below 128
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [WB_IDX_W-1:0] wb_index(input logic [BKH_REC_W-1:0] record);
    return WB_IDX_W'({record[BKH_REC_W-1:BKH_TXN_W], record[6:0]});
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic [2:0] wb_parts[WB_IDS];
  logic [ENTRY_IDX_W-1:0] wdone_index;
  logic wdone_in;
  logic [BKH_SECTORS-1:0] wdone_owed;
  logic [BKH_REC_W-1:0] wdone_rec;
  logic [2:0] wdone_count;
  logic wdone_last;

  assign wdone_index = ENTRY_IDX_W'(wdone.entry);
  assign wdone_in = wdone_valid && (32'(wdone.entry) < ENTRIES);
  assign wdone_owed = wdone_in ? (view[wdone_index].wback_owed & wdone.mask) : '0;
  assign wdone_rec = view[wdone_index].wback_rec[bkh_tt_first(wdone_owed)];
  assign wdone_count = bkh_popcount4(wdone_owed);
  assign wdone_last = wb_parts[wb_index(wdone_rec)] == wdone_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < WB_IDS; i++) wb_parts[i] <= '0;
    end else begin
      if (wdone_owed != '0) begin
        wb_parts[wb_index(wdone_rec)] <= wb_parts[wb_index(wdone_rec)] - wdone_count;
      end
      if (wb_cmd) begin
        wb_parts[wb_index(cmd_rec)] <= bkh_popcount4(wb_new_mask | wb_to_mask);
      end
    end
  end

  // snoop sender
  bkh_tt_snp_cand_t [AGENTS-1:0] snp_cand[SNOOPERS];
  logic [BKH_LINE_W-1:0] snp_lines[SNOOPERS];
  logic [BKH_SECTORS-1:0] snp_paid[SNOOPERS];
  logic [BKH_SECTORS-1:0][BKH_AGENT_W-1:0] snp_payers[SNOOPERS];
  logic [AGENTS-1:0] ss_valid;
  logic [AGENTS-1:0][BKH_ENTRY_W-1:0] ss_entry;
  logic [AGENTS-1:0][BKH_SECTORS-1:0] ss_mask;
  logic [AGENTS-1:0] sb_valid;
  logic [AGENTS-1:0][BKH_ENTRY_W-1:0] sb_entry;
  logic [AGENTS-1:0][BKH_SECTORS-1:0] sb_mask;
  logic direct_valid;
  bkh_snp_res_t direct;
  logic [BKH_SECTORS-1:0] srsp_drop_valid;
  logic [BKH_SECTORS-1:0][BKH_SLOT_W-1:0] srsp_drop_slot;
  logic snp_err_valid;
  bkh_err_t snp_err;

  for (genvar e = 0; e < SNOOPERS; e++) begin : g_snp_cand
    assign snp_cand[e]  = sc[e];
    assign snp_lines[e] = view[e].line;
    assign snp_paid[e]  = sc_paid[e];
    for (genvar s = 0; s < BKH_SECTORS; s++) begin : g_payer
      assign snp_payers[e][s] = view[e].rec[s][BKH_REC_W-1-:BKH_AGENT_W];
    end
  end

  bk_home_snp #(
      .CFG    (CFG),
      .ENTRIES(SNOOPERS)
  ) u_snp (
      .clk         (clk),
      .rst_n       (rst_n),
      .cand        (snp_cand),
      .lines       (snp_lines),
      .paid        (snp_paid),
      .payers      (snp_payers),
      .sent_valid  (ss_valid),
      .sent_entry  (ss_entry),
      .sent_mask   (ss_mask),
      .cancel      (snoop_cancel),
      .back_valid  (sb_valid),
      .back_entry  (sb_entry),
      .back_mask   (sb_mask),
      .snoop_valid (snoop_valid),
      .snoop_ready (snoop_ready),
      .snoop       (snoop),
      .snoop_paid  (snoop_paid),
      .snoop_payer (snoop_payer),
      .srsp_valid  (srsp_valid),
      .srsp_ready  (srsp_ready),
      .srsp        (srsp),
      .snpres_valid(snpres_valid),
      .snpres_ready(snpres_ready),
      .snpres      (snpres),
      .direct_valid(direct_valid),
      .direct      (direct),
      .drop_valid  (srsp_drop_valid),
      .drop_slot   (srsp_drop_slot),
      .settle_valid(settle_valid),
      .settle_mask (settle_mask),
      .settle_paid (settle_paid),
      .settle_payer(settle_payer),
      .settle_agent(settle_agent),
      .settle_data (settle_data),
      .settle_slot (settle_slot),
      .err_valid   (snp_err_valid),
      .err         (snp_err)
  );

  // grants and write-back acknowledges
  logic gp_valid;
  logic [BKH_ENTRY_W-1:0] gp_entry;
  logic [BKH_SECTORS-1:0] gp_mask;
  logic [BKH_SECTORS-1:0] gp_datamask;
  logic gp_wback;
  logic now_valid;
  logic now_wback;
  bkh_tt_waiter_t now;
  logic error_grant;
  logic [BKH_AGENTS_MAX-1:0] grant_room;

  always_comb begin
    now_valid = wb_ack_now || is_bad_req;
    now_wback = wb_ack_now;
    now.rec   = cmd_rec;
    now.mask  = is_bad_req ? req_mask : '0;
  end

  bk_home_tt_resp #(
      .CFG    (CFG),
      .ENTRIES(ENTRIES)
  ) u_resp (
      .clk        (clk),
      .rst_n      (rst_n),
      .gc_valid   (gc_valid),
      .gc         (gc),
      .gc_mask    (gc_mask),
      .gc_wback   (gc_wback),
      .gp_valid   (gp_valid),
      .gp_entry   (gp_entry),
      .gp_mask    (gp_mask),
      .gp_datamask(gp_datamask),
      .gp_wback   (gp_wback),
      .now_valid  (now_valid),
      .now_wback  (now_wback),
      .now        (now),
      .grant_valid(grant_valid),
      .grant_ready(grant_ready),
      .grant      (grant),
      .data_freed (data_freed),
      .short_freed(short_freed),
      .grant_room (grant_room),
      .error_grant(error_grant)
  );

  // memory requests
  logic rp_valid;
  logic [BKH_ENTRY_W-1:0] rp_entry;
  logic [BKH_SECTORS-1:0] rp_mask;
  logic wp_valid;
  logic [BKH_ENTRY_W-1:0] wp_entry;
  logic [BKH_SECTORS-1:0] wp_mask;

  // A sector is read from memory only for an agent with room in the data buffer, so that the
  // read of an agent without room never waits in front of the others.
  bkh_mem_rd_t rc_room[ENTRIES];
  logic [BKH_AGENTS_MAX-1:0] room_of;

  assign room_of = BKH_AGENTS_MAX'(read_room);

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      rc_room[e] = rc[e];
      for (int s = 0; s < BKH_SECTORS; s++) begin
        rc_room[e].agent[s] = view[e].rec[s][BKH_REC_W-1-:BKH_AGENT_W];
        rc_room[e].mask[s]  = rc[e].mask[s] && room_of[rc_room[e].agent[s]];
      end
    end
  end

  bk_home_tt_mem #(
      .CFG    (CFG),
      .ENTRIES(ENTRIES)
  ) u_mem (
      .clk     (clk),
      .rst_n   (rst_n),
      .rc      (rc_room),
      .wc      (wc),
      .rp_valid(rp_valid),
      .rp_entry(rp_entry),
      .rp_mask (rp_mask),
      .wp_valid(wp_valid),
      .wp_entry(wp_entry),
      .wp_mask (wp_mask),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd      (rd),
      .wr_valid(wr_valid),
      .wr_ready(wr_ready),
      .wr      (wr)
  );

  // hand-over of ended sectors to their oldest waiter
  logic [WAY_SLOTS-1:0] way_slot_valid;
  logic [WAY_SLOTS-1:0][SET_BITS-1:0] way_slot_set;
  logic way_pend_valid;
  logic [SET_BITS-1:0] way_pend_set;
  logic [ENTRIES-1:0] hand_req;
  logic hc_any;
  logic [ENTRY_IDX_W-1:0] hc_index;
  logic [ENTRIES-1:0] hc_grant;
  logic [1:0] hc_sector;
  logic [BKH_REC_W-1:0] hc_head;
  logic hc_take;
  logic hp_valid;
  logic [BKH_ENTRY_W-1:0] hp_entry;
  logic [1:0] hp_sector;
  logic [BKH_REC_W-1:0] hp_next;
  logic hp_last;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) hand_req[e] = view[e].hand_req != '0;
  end

  // The search over every entry is registered. The held pick is checked against the entry's
  // state when the wake unit takes it, and a pick gone stale is replaced.
  logic hand_valid;
  logic [ENTRY_IDX_W-1:0] hand_entry;
  logic [1:0] hand_sector;
  logic [BKH_REC_W-1:0] hand_head;
  logic [BKH_SECTORS-1:0][REC_IDX_W-1:0] hand_head_addr;
  logic hand_live;
  logic hand_load;

  assign hand_live = hand_valid && view[hand_entry].hand_req[hand_sector];
  assign hand_load = !hand_live || hc_take;

  bk_rr_arb #(
      .N(ENTRIES)
  ) u_hand_pick (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (hand_req),
      .grant(hc_grant),
      .take (hand_load && hc_any)
  );

  assign hc_any = hand_req != '0;

  // entry, sector and list head of the pick, selected by the one-hot grant
  always_comb begin
    hc_index  = '0;
    hc_sector = '0;
    hc_head   = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (hc_grant[e]) begin
        hc_index  = hc_index | ENTRY_IDX_W'(e);
        hc_sector = hc_sector | bkh_tt_first(view[e].hand_req);
        hc_head   = hc_head | view[e].head[bkh_tt_first(view[e].hand_req)];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hand_valid <= 1'b0;
    end else if (hand_load) begin
      hand_valid <= hc_any;
    end
  end

  always_ff @(posedge clk) begin
    if (hand_load) begin
      hand_entry  <= hc_index;
      hand_sector <= hc_sector;
      hand_head   <= hc_head;
      // one copy of the link read address per sector array, each driving only its own macros
      for (int l = 0; l < BKH_SECTORS; l++) begin
        hand_head_addr[l] <= rec_index(hc_head[BKH_REC_W-1:BKH_TXN_W], hc_head[BKH_TXN_W-1:0]);
      end
    end
  end

  bk_home_tt_wake #(
      .CFG          (CFG),
      .WAY_SLOTS_OUT(WAY_SLOTS)
  ) u_wake (
      .clk            (clk),
      .rst_n          (rst_n),
      .app_valid      (app_valid),
      .app_link       (app_link),
      .app_entry      (cmd.wait_on),
      .app_tail       (app_tail),
      .app_rec        (cmd_rec),
      .hc_valid       (hand_live),
      .hc_entry       (BKH_ENTRY_W'(hand_entry)),
      .hc_sector      (hand_sector),
      .hc_head        (hand_head),
      .hc_head_addr   (hand_head_addr),
      .hc_tail        (view[hand_entry].tail[hand_sector]),
      .hc_take        (hc_take),
      .hp_valid       (hp_valid),
      .hp_entry       (hp_entry),
      .hp_sector      (hp_sector),
      .hp_next        (hp_next),
      .hp_last        (hp_last),
      .cmd_ent_push   (is_req && cmd.wait_entry),
      .cmd_way_push   (is_req && !cmd.wait_entry && cmd.wait_way),
      .cmd_direct_push(immediate != '0),
      .cmd_woken      (is_req && op.woken),
      .cmd_rec        (cmd_rec),
      .cmd_mask       (req_mask),
      .cmd_req_mask   (op.req.mask),
      .cmd_direct_mask(immediate),
      .cmd_set        (cmd.set),
      .end_valid      (fr_valid),
      .end_set        (BKH_SET_W'(view[fr_index].line[SET_BITS-1:0])),
      .free_txns      (free_txns),
      .free_evicts    (free_evicts),
      .rec_read       (rec_read),
      .rec_id         (rec_id),
      .rec_mask       (rec_mask),
      .rec            (rec),
      .wake_valid     (wake_valid),
      .wake_ready     (wake_ready),
      .wake           (wake),
      .entry_waiting  (entry_waiting),
      .way_slot_valid (way_slot_valid),
      .way_slot_set   (way_slot_set),
      .way_pend_valid (way_pend_valid),
      .way_pend_set   (way_pend_set)
  );

  // entries
  logic snpa_valid;

  assign snpa_valid = cmd_valid && (cmd.action == BKH_DO_SNPRES);

  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    bk_home_tt_entry #(
        .CFG  (CFG),
        .INDEX(e)
    ) u_entry (
        .clk         (clk),
        .rst_n       (rst_n),
        .req_here    (((serve | errg) != '0) && txn_hot[e]),
        .req_alloc   (txn_alloc),
        .req_serve   (serve),
        .req_error   (errg),
        .req_rec     (cmd_rec),
        .cmd         (cmd),
        .xfer_valid  (xfer_valid),
        .xfer_head   (xfer_head),
        .xfer_tail   (xfer_tail),
        .evict_valid (evict_do),
        .evict_entry (new_evict),
        .wbd_alloc   (wb_new),
        .wbd_entry   (new_wb),
        .wbd_new_mask(wb_new_mask),
        .wbd_to_mask (wb_to_mask),
        .wbd_to_entry(wb_holder),
        .wbd         (op.wb),
        .snpa_valid  (snpa_valid),
        .snpa        (op.snp),
        .snpb_valid  (direct_valid),
        .snpb        (direct),
        .ack_valid   (ack_q_valid && ack_q_known),
        .ack_entry   (ack_entry),
        .ack_rec     (bkh_tt_rec(ack_q.agent, ack_q.txn)),
        .ack_mask    (ack_q.mask),
        .ack_hit     (ack_hit[e]),
        .ack_found   (ack_found[e]),
        .rdata_valid (rdata_valid),
        .rdata       (rdata),
        .wdone_valid (wdone_valid),
        .wdone_last  (wdone_last),
        .wdone       (wdone),
        .gdone_valid (grant_done_valid),
        .gdone       (grant_done),
        .gp_valid    (gp_valid),
        .gp_entry    (gp_entry),
        .gp_mask     (gp_mask),
        .gp_datamask (gp_datamask),
        .gp_wback    (gp_wback),
        .grant_room  (grant_room),
        .snoop_room  (BKH_AGENTS_MAX'(snoop_room)),
        .rp_valid    (rp_valid),
        .rp_entry    (rp_entry),
        .rp_mask     (rp_mask),
        .wp_valid    (wp_valid),
        .wp_entry    (wp_entry),
        .wp_mask     (wp_mask),
        .ss_valid    (ss_valid),
        .ss_entry    (ss_entry),
        .ss_mask     (ss_mask),
        .sb_valid    (sb_valid),
        .sb_entry    (sb_entry),
        .sb_mask     (sb_mask),
        .fr_valid    (fr_valid),
        .fr_entry    (fr_entry),
        .hp_valid    (hp_valid),
        .hp_entry    (hp_entry),
        .hp_sector   (hp_sector),
        .hp_next     (hp_next),
        .hp_last     (hp_last),
        .hclr_valid  (hclr_valid),
        .hclr_entry  (from_entry),
        .app_valid   (app_valid),
        .app_entry   (cmd.wait_on),
        .app_rec     (cmd_rec),
        .view        (view[e]),
        .gc_valid    (gc_valid[e]),
        .gc          (gc[e]),
        .gc_mask     (gc_mask[e]),
        .gc_wback    (gc_wback[e]),
        .rc          (rc[e]),
        .wc          (wc[e]),
        .sc          (sc[e]),
        .sc_paid     (sc_paid[e]),
        .claim       (claim[e]),
        .rel_valid   (rel_valid[e]),
        .rel_slot    (rel_slot[e])
    );
  end

  // line match

  bk_home_tt_match #(
      .CFG      (CFG),
      .ENTRIES  (ENTRIES),
      .WAY_SLOTS(WAY_SLOTS + 1)
  ) u_match (
      .clk           (clk),
      .rst_n         (rst_n),
      .view          (view),
      .way_slot_valid({way_pend_valid, way_slot_valid}),
      .way_slot_set  ({way_pend_set, way_slot_set}),
      .match_line    (match_line),
      .match         (match)
  );

  // Write-back data that a command handed to a grant is charged to the requester a cycle
  // later, read from the entry that the command named for the sector.
  logic [BKH_SECTORS-1:0][ENTRY_IDX_W-1:0] claim_entry;

  always_ff @(posedge clk) begin
    for (int s = 0; s < BKH_SECTORS; s++) begin
      claim_entry[s] <= ENTRY_IDX_W'(wb_cmd ? wb_holder[s] : txn_entry);
    end
  end

  always_comb begin
    for (int s = 0; s < BKH_SECTORS; s++) begin
      claim_valid[s] = claim[claim_entry[s]][s];
      claim_slot[s]  = wc[claim_entry[s]].slot[s];
      claim_agent[s] = view[claim_entry[s]].rec[s][BKH_REC_W-1-:BKH_AGENT_W];
    end
  end

  // slots given back: entries release only on a write response, a grant read or a grant
  logic [REL_PORTS-1:0] slot_rel_valid;
  logic [REL_PORTS-1:0][BKH_SLOT_W-1:0] slot_rel_slot;
  logic [ENTRY_IDX_W-1:0] gdone_index;
  logic [ENTRY_IDX_W-1:0] gp_index;
  logic gdone_in;
  logic gp_in;

  assign gdone_index = ENTRY_IDX_W'(grant_done.entry);
  assign gp_index = ENTRY_IDX_W'(gp_entry);
  assign gdone_in = grant_done_valid && (32'(grant_done.entry) < ENTRIES) &&
      !(wdone_in && (wdone_index == gdone_index));
  assign gp_in = gp_valid && !(wdone_in && (wdone_index == gp_index)) &&
      !(gdone_in && (gdone_index == gp_index));

  // the slots of dropped write-back sectors are given back one cycle after the command
  logic [BKH_SECTORS-1:0] drop_valid;
  logic [BKH_SECTORS-1:0][BKH_SLOT_W-1:0] drop_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_valid <= '0;
    end else begin
      drop_valid <= wb_dropped;
    end
  end

  always_ff @(posedge clk) begin
    drop_slot <= op.wb.slot;
  end

  always_comb begin
    for (int s = 0; s < BKH_SECTORS; s++) begin
      slot_rel_valid[s] = wdone_in && rel_valid[wdone_index][s];
      slot_rel_slot[s] = rel_slot[wdone_index][s];
      slot_rel_valid[BKH_SECTORS+s] = gdone_in && rel_valid[gdone_index][s];
      slot_rel_slot[BKH_SECTORS+s] = rel_slot[gdone_index][s];
      slot_rel_valid[2*BKH_SECTORS+s] = gp_in && rel_valid[gp_index][s];
      slot_rel_slot[2*BKH_SECTORS+s] = rel_slot[gp_index][s];
      slot_rel_valid[3*BKH_SECTORS+s] = srsp_drop_valid[s];
      slot_rel_slot[3*BKH_SECTORS+s] = srsp_drop_slot[s];
      slot_rel_valid[4*BKH_SECTORS+s] = drop_valid[s];
      slot_rel_slot[4*BKH_SECTORS+s] = drop_slot[s];
    end
  end

  bk_home_tt_slots #(
      .CFG  (CFG),
      .PORTS(REL_PORTS)
  ) u_slots (
      .clk            (clk),
      .rst_n          (rst_n),
      .rel_valid      (slot_rel_valid),
      .rel_slot       (slot_rel_slot),
      .slot_free_valid(slot_free_valid),
      .slot_free      (slot_free)
  );

  // events and errors
  logic [3:0] snoops_sent;

  always_comb begin
    snoops_sent = '0;
    for (int a = 0; a < AGENTS; a++)
    snoops_sent = snoops_sent + 4'(snoop_valid[a] && snoop_ready[a]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt <= '0;
      err_valid <= '0;
      for (int i = 0; i < 2; i++) err[i] <= '0;
    end else begin
      evt <= '0;
      evt.snoops <= snoops_sent;
      evt.back_inv <= 2'(evict_do);
      evt.error_grants <= 2'(error_grant);
      err_valid <= {ack_error, snp_err_valid};
      if (snp_err_valid) begin
        err[0] <= snp_err;
      end
      if (ack_error) begin
        err[1].code  <= BKH_ERR_ACK_MATCH;
        err[1].agent <= ack_q.agent;
        err[1].addr  <= {ack_line, 8'd0};
      end
    end
  end

`ifndef SYNTHESIS
  a_errors_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_err_valid && ack_error |=> err_valid == 2'b11);
  // the acknowledge's line comes from the entry that its record row names
  a_ack_line_gathered :
  assert property (@(posedge clk) disable iff (!rst_n)
      ack_found != '0 |-> ack_found[ENTRY_IDX_W'(ack_entry)] &&
      ack_line == view[ENTRY_IDX_W'(ack_entry)].line);
  a_wb_parts :
  assert property (@(posedge clk) disable iff (!rst_n) wdone_owed != '0 |-> wb_parts[wb_index(
      wdone_rec
  )] >= wdone_count);

  int released_all;
  int released_taken;

  always_comb begin
    released_all = 0;
    for (int e = 0; e < ENTRIES; e++) released_all += $countones(rel_valid[e]);
    released_taken = $countones(slot_rel_valid[3*BKH_SECTORS-1:0]);
  end

  a_release_gathered :
  assert property (@(posedge clk) disable iff (!rst_n) released_all == released_taken);

  int claimed_all;

  always_comb begin
    claimed_all = 0;
    for (int e = 0; e < ENTRIES; e++) claimed_all += $countones(claim[e]);
  end

  a_claim_gathered :
  assert property (@(posedge clk) disable iff (!rst_n) claimed_all == $countones(claim_valid));
  a_txn_room :
  assert property (@(posedge clk) disable iff (!rst_n) txn_alloc_valid |-> txn_pool != '0);
  a_evict_room :
  assert property (@(posedge clk) disable iff (!rst_n) evict_do |-> evict_pool != '0);
  a_wb_room :
  assert property (@(posedge clk) disable iff (!rst_n) wb_new |-> wb_pool != '0);
  // write-back data goes to the sector's one holder, or to a new entry when it has none
  logic [BKH_SECTORS-1:0] wb_other_holder;

  always_comb begin
    for (int s = 0; s < BKH_SECTORS; s++) begin
      wb_other_holder[s] = 1'b0;
      for (int e = 0; e < ENTRIES; e++) begin
        if (view[e].held[s] && (view[e].line[BKH_WLINE_W-1:0] == op.wb.line[BKH_WLINE_W-1:0]) &&
            !(wb_to_mask[s] && (32'(wb_holder[s]) == e))) begin
          wb_other_holder[s] = 1'b1;
        end
      end
    end
  end

  logic [BKH_SECTORS-1:0] wb_holder_live;

  always_comb begin
    for (int s = 0; s < BKH_SECTORS; s++) wb_holder_live[s] = entry_live(wb_holder[s]);
  end

  for (genvar s = 0; s < BKH_SECTORS; s++) begin : g_wb_to
    a_wb_to_entry :
    assert property (@(posedge clk) disable iff (!rst_n) wb_to_mask[s] |-> wb_holder_live[s]);
    a_wb_one_holder :
    assert property (@(posedge clk) disable iff (!rst_n) wb_taken[s] |-> !wb_other_holder[s]);
  end
  // a held hand-over pick keeps its list head, and a pop is the last one exactly when the list
  // holds one waiter
  a_hand_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      hand_live |-> view[hand_entry].head[hand_sector] == hand_head);
  a_hand_last :
  assert property (@(posedge clk) disable iff (!rst_n) hp_valid |-> hp_last == (view[ENTRY_IDX_W'(
      hp_entry
  )].head[hp_sector] == view[ENTRY_IDX_W'(hp_entry)].tail[hp_sector]));
  // an entry is freed once: it is allocated again only after it was freed
  a_free_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      fr_valid |-> !free_q[fr_index] && ((alloc_bits & (ENTRIES'(1) << fr_index)) == '0));
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) (alloc_bits & ~free_q) == '0);
  a_txn_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(txn_hot) && txn_hot[ENTRY_IDX_W'(txn_entry)]);
  a_count_txn :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(txn_count) == $countones(txn_pool));
`endif

endmodule
