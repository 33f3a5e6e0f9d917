module home_dir_env
  import bk_home_pkg::*;
#(
    parameter bk_home_cfg_t CFG = BKH_CFG_SMALL,
    parameter int unsigned SEED = 1,
    parameter int unsigned CYCLES = 20000,
    parameter int unsigned USED_SETS = 4,
    parameter int unsigned TAGS = 6,
    parameter int unsigned FLIP_RATE = 5,
    parameter int unsigned REQ_PERCENT = 30,
    parameter int unsigned HOLD_MIN = 4,
    parameter bit          CLASH = 1'b0,
    // directed rounds of a write-back whose entry ends as it is decided, instead of random traffic
    parameter bit          DIRECTED = 1'b0
) (
    input  logic clk,
    output logic finished,
    output int   errors
);

  localparam int unsigned AGENTS = CFG.agents;
  localparam int unsigned WAYS = CFG.sf_ways;
  localparam int unsigned SET_W = $clog2(CFG.sf_sets);
  localparam int unsigned TXNS = CFG.txns;
  localparam int unsigned EVICTS = CFG.evicts;
  localparam int unsigned WBS = CFG.wbs;
  localparam int unsigned ENTRIES = TXNS + EVICTS + WBS;
  localparam int unsigned MAX_ERRORS = 20;
  localparam logic [BKH_BASE_W-1:0] BASE = BKH_BASE_W'(20'h00042);
  localparam int KIND_TXN = 0;
  localparam int KIND_EVICT = 1;
  localparam int KIND_WB = 2;

  typedef logic [BKH_REC_W-1:0] rec_t;
  typedef logic [BKH_SECTORS-1:0] mask_t;
  typedef logic [BKH_AGENTS_MAX-1:0] agents_t;

  logic                           rst_n;

  // inputs of the pipe, set at the clock edge from what the bench chose at the falling edge
  logic         [     AGENTS-1:0] new_valid;
  logic         [     AGENTS-1:0] new_ready;
  bkh_req_t                       new_req          [AGENTS];
  logic         [     AGENTS-1:0] wb_valid;
  logic         [     AGENTS-1:0] wb_ready;
  bkh_wb_t                        wb               [AGENTS];
  logic                           wake_valid;
  logic                           wake_ready;
  bkh_op_t                        wake;
  logic                           snpres_valid;
  logic                           snpres_ready;
  bkh_op_t                        snpres;
  logic         [ BKH_LINE_W-1:0] match_line;
  bkh_match_t                     match;
  logic         [BKH_ENTRY_W-1:0] free_txns;
  logic         [BKH_ENTRY_W-1:0] free_evicts;
  logic         [BKH_ENTRY_W-1:0] free_wbs;
  logic         [BKH_ENTRY_W-1:0] free_txn_entry;
  logic         [BKH_ENTRY_W-1:0] free_evict_entry;
  logic         [BKH_ENTRY_W-1:0] free_wb_entry;
  logic                           entry_waiting;
  logic                           cmd_valid;
  bkh_dir_cmd_t                   cmd;
  logic                           pt_init;
  logic                           init_done;
  bkh_evt_t                       evt;
  logic                           err_valid;
  bkh_err_t                       err;

  bk_home_dir #(
      .CFG(CFG)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .new_valid       (new_valid),
      .new_ready       (new_ready),
      .new_req         (new_req),
      .wb_valid        (wb_valid),
      .wb_ready        (wb_ready),
      .wb              (wb),
      .wake_valid      (wake_valid),
      .wake_ready      (wake_ready),
      .wake            (wake),
      .snpres_valid    (snpres_valid),
      .snpres_ready    (snpres_ready),
      .snpres          (snpres),
      .match_line      (match_line),
      .match           (match),
      .free_txns       (free_txns),
      .free_evicts     (free_evicts),
      .free_wbs        (free_wbs),
      .free_txn_entry  (free_txn_entry),
      .free_evict_entry(free_evict_entry),
      .free_wb_entry   (free_wb_entry),
      .entry_waiting   (entry_waiting),
      .cmd_valid       (cmd_valid),
      .cmd             (cmd),
      .window_base     (BASE),
      .pt_init         (pt_init),
      .init_done       (init_done),
      .evt             (evt),
      .err_valid       (err_valid),
      .err             (err)
  );

  // random numbers
  int unsigned rand_state;

  function automatic int unsigned rnd(input int unsigned range);
    rand_state = rand_state ^ (rand_state << 13);
    rand_state = rand_state ^ (rand_state >> 17);
    rand_state = rand_state ^ (rand_state << 5);
    return (range == 0) ? 0 : (rand_state % range);
  endfunction

  function automatic bit chance(input int unsigned percent);
    return rnd(100) < percent;
  endfunction

  int cycle;

  function automatic void fail(input string text);
    errors++;
    if (errors <= MAX_ERRORS) $error("[%0d] cycle %0d: %s", SEED, cycle, text);
  endfunction

  function automatic logic [BKH_LINE_W-1:0] make_line(input int unsigned tag, input int unsigned set);
    logic [BKH_WLINE_W-1:0] window_line;
    window_line = BKH_WLINE_W'((tag << SET_W) | set);
    return {BASE, window_line};
  endfunction

  function automatic int unsigned set_of(input logic [BKH_LINE_W-1:0] line);
    return int'(line[SET_W-1:0]);
  endfunction

  function automatic int unsigned page_of(input logic [BKH_LINE_W-1:0] line);
    return int'(line[BKH_WLINE_W-1:4]) % CFG.pages;
  endfunction

  //
  // reference filter, page table and flip records
  //
  bit                            ref_valid   [CFG.sf_sets]  [WAYS];
  logic        [BKH_WLINE_W-1:0] ref_line    [CFG.sf_sets]  [WAYS];
  agents_t                       ref_sharers [CFG.sf_sets]  [WAYS] [BKH_SECTORS];
  bit                            ref_excl    [CFG.sf_sets]  [WAYS] [BKH_SECTORS];
  bit                            page_device [int unsigned];
  int unsigned                   page_owner  [int unsigned];
  // a line goes to the flip decided first, so a no-data upgrade refused once stays refused
  bit                            flip_lost   [      rec_t];
  bit                            flip_busy   [     AGENTS];
  bit                            flip_to_host[     AGENTS];
  int unsigned                   flip_page   [     AGENTS];
  logic        [           15:0] flip_lines  [     AGENTS];

  function automatic int find_way(input logic [BKH_LINE_W-1:0] line);
    int unsigned set;
    set = set_of(line);
    for (int w = 0; w < WAYS; w++) begin
      if (ref_valid[set][w] && ref_line[set][w] == line[BKH_WLINE_W-1:0]) return w;
    end
    return -1;
  endfunction

  // a line granted to a flip to device, or in a device page and not yet released
  function automatic bit line_owned(input int unsigned agent, input logic [BKH_LINE_W-1:0] line, input bit is_flip);
    int unsigned page;
    int unsigned index;
    page  = page_of(line);
    index = int'(line[3:0]);
    for (int a = 0; a < AGENTS; a++) begin
      if (flip_busy[a] && !flip_to_host[a] && flip_page[a] == page && flip_lines[a][index]) return 1'b1;
    end
    if (page_device.exists(page) && page_device[page]) begin
      int unsigned owner;
      owner = page_owner[page];
      return !(flip_busy[owner] && flip_to_host[owner] && flip_page[owner] == page && flip_lines[owner][index]);
    end
    return 1'b0;
  endfunction

  function automatic bit device_page(input int unsigned page);
    return page_device.exists(page) && page_device[page];
  endfunction

  //
  // tables model: entries, sector wait lists, entry and way waiters
  //
  bit                            e_valid          [    ENTRIES];
  int                            e_kind           [    ENTRIES];
  logic         [BKH_LINE_W-1:0] e_line           [    ENTRIES];
  int unsigned                   e_way            [    ENTRIES];
  bit                            e_held           [    ENTRIES] [BKH_SECTORS];
  int                            e_end            [    ENTRIES] [BKH_SECTORS];
  bit                            e_handed         [    ENTRIES] [BKH_SECTORS];
  rec_t                          e_handed_rec     [    ENTRIES] [BKH_SECTORS];
  agents_t                       e_wb_from        [    ENTRIES] [BKH_SECTORS];
  rec_t                          e_waiters        [    ENTRIES] [BKH_SECTORS] [$];
  int                            free_txn_q       [          $];
  int                            free_evict_q     [          $];
  int                            free_wb_q        [          $];
  rec_t                          entry_wait_q     [          $];
  mask_t                         entry_wait_mask  [          $];
  rec_t                          way_wait_q       [CFG.sf_sets] [          $];
  mask_t                         way_wait_mask    [CFG.sf_sets] [          $];
  int                            entry_wakes_out;
  int                            entry_woken      [      rec_t];
  int                            way_woken        [      rec_t];
  int                            way_wakes_out    [CFG.sf_sets];

  // records: what each open request still needs
  bkh_req_t                      records          [      rec_t];
  mask_t                         pending          [      rec_t];
  bkh_op_t                       wake_q           [          $];
  bkh_op_t                       snpres_q         [          $];
  int                            snpres_due       [          $];

  // operations in the pipe, with the line match they were given
  bkh_op_t                       sent_op          [          $];
  bkh_match_t                    sent_match       [          $];
  int                            sent_cycle       [          $];

  // commands already applied, for the reference's own forwarding
  bkh_dir_cmd_t                  log_cmd          [          $];
  int                            log_cycle        [          $];
  int                            log_txn          [          $];
  int                            log_evict        [          $];
  int                            log_wb           [          $];

  // counters
  int                            count_cmds;
  int                            count_served;
  int                            count_waits;
  int                            count_refused;
  int                            count_device_errors = 0;
  int                            count_device_recorded = 0;
  int                            count_evicts;
  int                            count_wait_entry;
  int                            count_wait_way;
  int                            count_wb_entry;
  int                            count_wb_to;
  int                            count_wb_error;
  int                            count_flips_done;
  int                            count_bad_releases;
  int                            count_forwarded;
  int                            count_wb_orphans;

  function automatic bkh_match_t table_match(input logic [BKH_LINE_W-1:0] line);
    bkh_match_t result;
    result = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (e_valid[e] && e_line[e][BKH_WLINE_W-1:0] == line[BKH_WLINE_W-1:0]) begin
        if (e_kind[e] == KIND_TXN) begin
          result.txn_hit   = 1'b1;
          result.txn_entry = BKH_ENTRY_W'(e);
        end
        for (int s = 0; s < BKH_SECTORS; s++) begin
          if (e_held[e][s]) begin
            result.busy[s]    = 1'b1;
            result.holder[s]  = BKH_ENTRY_W'(e);
            result.wb_from[s] = e_wb_from[e][s];
          end
          if (e_handed[e][s]) begin
            result.handed[s]     = 1'b1;
            result.handed_rec[s] = e_handed_rec[e][s];
            result.holder[s]     = BKH_ENTRY_W'(e);
          end
        end
      end
      if (e_valid[e] && e_kind[e] != KIND_EVICT && set_of(e_line[e]) == set_of(line)) begin
        result.way_open[e_way[e]] = 1'b1;
      end
    end
    result.way_waiting = way_wait_q[set_of(line)].size() != 0 || way_wakes_out[set_of(line)] != 0;
    return result;
  endfunction

  function automatic int holder_of(input logic [BKH_LINE_W-1:0] line, input int unsigned s);
    for (int e = 0; e < ENTRIES; e++) begin
      if (e_valid[e] && e_held[e][s] && e_line[e][BKH_WLINE_W-1:0] == line[BKH_WLINE_W-1:0]) begin
        return e;
      end
    end
    return -1;
  endfunction

  // the named entry if it is still open for the line, else the line's open transaction entry
  function automatic int live_entry(input logic [BKH_ENTRY_W-1:0] named, input logic [BKH_LINE_W-1:0] line);
    if (int'(named) < ENTRIES && e_valid[named] && e_line[named][BKH_WLINE_W-1:0] == line[BKH_WLINE_W-1:0]) begin
      return int'(named);
    end
    for (int e = 0; e < TXNS; e++) begin
      if (e_valid[e] && e_line[e][BKH_WLINE_W-1:0] == line[BKH_WLINE_W-1:0]) return e;
    end
    return -1;
  endfunction

  function automatic void push_wake(input rec_t rec, input mask_t mask);
    bkh_op_t op;
    if (!records.exists(rec)) begin
      fail($sformatf("wake of unknown record %0h", rec));
      return;
    end
    op = '0;
    op.kind = BKH_OP_REQ;
    op.woken = 1'b1;
    op.wake_mask = mask;
    op.req = records[rec];
    wake_q.push_back(op);
  endfunction

  // a sector with no holder left goes to its oldest waiter
  function automatic void hand_next(input int e, input int unsigned s);
    if (e_waiters[e][s].size() != 0) begin
      rec_t next;
      next = e_waiters[e][s].pop_front();
      e_handed[e][s] = 1'b1;
      e_handed_rec[e][s] = next;
      push_wake(next, mask_t'(1 << s));
    end
  endfunction

  // an ended entry rests for three cycles, because commands decided on older line matches may still name it
  bit e_resting [ENTRIES];
  int e_rest_end[ENTRIES];

  function automatic void wake_way_waiter(input int unsigned set);
    if (way_wait_q[set].size() != 0) begin
      rec_t rec;
      rec = way_wait_q[set].pop_front();
      way_woken[rec] = way_woken.exists(rec) ? way_woken[rec] + 1 : 1;
      way_wakes_out[set]++;
      push_wake(rec, way_wait_mask[set].pop_front());
    end
  endfunction

  function automatic void free_entry(input int e);
    e_valid[e] = 1'b0;
    e_resting[e] = 1'b1;
    e_rest_end[e] = cycle + 3;
  endfunction

  function automatic void release_rested();
    for (int e = 0; e < ENTRIES; e++) begin
      if (e_resting[e] && cycle >= e_rest_end[e]) begin
        e_resting[e] = 1'b0;
        put_free(e);
      end
    end
  endfunction

  function automatic void put_free(input int e);
    int unsigned set;
    set = set_of(e_line[e]);
    if (e_kind[e] == KIND_TXN) free_txn_q.push_back(e);
    else if (e_kind[e] == KIND_EVICT) free_evict_q.push_back(e);
    else free_wb_q.push_back(e);
    if (e_kind[e] != KIND_WB && entry_wait_q.size() != 0) begin
      rec_t rec;
      rec = entry_wait_q.pop_front();
      entry_woken[rec] = entry_woken.exists(rec) ? entry_woken[rec] + 1 : 1;
      entry_wakes_out++;
      push_wake(rec, entry_wait_mask.pop_front());
    end
    if (e_kind[e] != KIND_EVICT) wake_way_waiter(set);
  endfunction

  function automatic void try_end(input int e);
    if (!e_valid[e]) return;
    for (int s = 0; s < BKH_SECTORS; s++) begin
      if (e_held[e][s] || e_handed[e][s] || e_waiters[e][s].size() != 0) return;
    end
    free_entry(e);
  endfunction

  function automatic void open_entry(input int e, input int kind, input logic [BKH_LINE_W-1:0] line,
                                     input int unsigned way);
    e_valid[e] = 1'b1;
    e_kind[e]  = kind;
    e_line[e]  = line;
    e_way[e]   = way;
    for (int s = 0; s < BKH_SECTORS; s++) begin
      e_held[e][s] = 1'b0;
      e_handed[e][s] = 1'b0;
      e_wb_from[e][s] = '0;
    end
  endfunction

  function automatic void hold_sector(input int e, input int unsigned s, input agents_t wb_from);
    int other;
    other = holder_of(e_line[e], s);
    if (other >= 0 && other != e)
      fail($sformatf("sector %0d of line %0h held by entries %0d and %0d", s, e_line[e], other, e));
    e_held[e][s] = 1'b1;
    e_end[e][s] = cycle + int'(HOLD_MIN) + int'(rnd(40));
    e_wb_from[e][s] = wb_from;
  endfunction

  function automatic void join_wait(input int e, input int unsigned s, input rec_t rec);
    if (e >= 0 && e < ENTRIES && e_valid[e] && (e_held[e][s] || e_handed[e][s] || e_waiters[e][s].size() != 0)) begin
      e_waiters[e][s].push_back(rec);
    end else begin
      push_wake(rec, mask_t'(1 << s));
    end
  endfunction

  function automatic bit way_left(input int unsigned set, input bkh_match_t open_ways);
    for (int w = 0; w < WAYS; w++) begin
      if (!ref_valid[set][w] || !open_ways.way_open[w]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // sectors whose transaction ends this cycle
  function automatic void end_sectors();
    for (int e = 0; e < ENTRIES; e++) begin
      if (!e_valid[e]) continue;
      for (int s = 0; s < BKH_SECTORS; s++) begin
        if (e_held[e][s] && cycle >= e_end[e][s]) begin
          e_held[e][s] = 1'b0;
          e_wb_from[e][s] = '0;
          if (!e_handed[e][s]) hand_next(e, s);
        end
      end
      try_end(e);
    end
  endfunction

  //
  // reference decision
  //
  function automatic logic [BKH_WLINE_W-1:0] op_wline(input bkh_op_t op);
    case (op.kind)
      BKH_OP_WB: return op.wb.line[BKH_WLINE_W-1:0];
      BKH_OP_SNPRES: return op.snp.line[BKH_WLINE_W-1:0];
      default: return op.req.line[BKH_WLINE_W-1:0];
    endcase
  endfunction

  // what an applied command did to the line match of another operation
  function automatic bkh_match_t forward(input bkh_match_t before_cmd, input logic [BKH_LINE_W-1:0] line,
                                         input int index);
    bkh_match_t result;
    bkh_dir_cmd_t old;
    mask_t used;
    result = before_cmd;
    old = log_cmd[index];
    used = old.serve | old.error_grant;
    if (old.action == BKH_DO_REQ && old.wait_way && set_of(old.op.req.line) == set_of(line)) result.way_waiting = 1'b1;
    if (old.action == BKH_DO_REQ && !old.wait_way && !old.wait_entry) begin
      if (op_wline(old.op) == line[BKH_WLINE_W-1:0] && used != '0) begin
        result.txn_hit   = 1'b1;
        result.txn_entry = BKH_ENTRY_W'(log_txn[index]);
        for (int s = 0; s < BKH_SECTORS; s++) begin
          if (used[s]) begin
            result.busy[s] = 1'b1;
            result.holder[s] = BKH_ENTRY_W'(log_txn[index]);
            result.handed[s] = 1'b0;
            result.wb_from[s] = old.snoop_agents[s];
          end
        end
      end
      if (used != '0 && set_of(old.op.req.line) == set_of(line)) result.way_open[old.way] = 1'b1;
      if (old.evict && old.evict_line[BKH_WLINE_W-1:0] == line[BKH_WLINE_W-1:0]) begin
        for (int s = 0; s < BKH_SECTORS; s++) begin
          result.busy[s] = 1'b1;
          result.holder[s] = BKH_ENTRY_W'(log_evict[index]);
          result.handed[s] = 1'b0;
          result.wb_from[s] = old.evict_holders[s];
        end
      end
    end
    // an awaited sector is held again by the tables if its entry has ended, so it stays busy under wait_on
    if ((old.action == BKH_DO_WB_ENTRY || old.action == BKH_DO_WB_TO) && op_wline(old.op) == line[BKH_WLINE_W-1:0]) begin
      for (int s = 0; s < BKH_SECTORS; s++) begin
        if (old.serve[s]) begin
          result.busy[s] = 1'b1;
          result.holder[s] = BKH_ENTRY_W'(log_wb[index]);
          result.wb_from[s] = '0;
        end else if (old.wait_sector[s]) begin
          result.busy[s] = 1'b1;
          result.holder[s] = old.wait_on[s];
        end
      end
    end
    if (old.action == BKH_DO_WB_ENTRY && set_of(old.op.wb.line) == set_of(line)) result.way_open[old.way] = 1'b1;
    return result;
  endfunction

  // values the pipe saw in the cycle before its command
  int unsigned seen_free_txns;
  int unsigned seen_free_evicts;
  int unsigned seen_free_wbs;
  bit          seen_entry_waiting;
  int unsigned prev_free_txns;
  int unsigned prev_free_evicts;
  int unsigned prev_free_wbs;
  bit          prev_entry_waiting;
  int unsigned last_alloc_txn;
  int unsigned last_alloc_evict;
  int unsigned last_alloc_wb;

  function automatic void check_cmd();
    bkh_op_t op;
    bkh_match_t m;
    int snapshot_cycle;
    logic [BKH_LINE_W-1:0] line;
    int unsigned set;
    int way;
    int unsigned agent;
    agents_t me;
    bkh_dir_cmd_t want;
    bit err_want;
    bkh_err_e err_code;
    mask_t used;
    int new_txn;
    int new_evict;
    int new_wb;
    int txn_avail;
    int evict_avail;

    if (sent_op.size() == 0) begin
      fail("command with no operation in the pipe");
      return;
    end
    op = sent_op.pop_front();
    m = sent_match.pop_front();
    snapshot_cycle = sent_cycle.pop_front();
    if (cmd.op !== op) fail("command for another operation than the oldest in the pipe");
    count_cmds++;

    line = op.kind == BKH_OP_WB ? op.wb.line : (op.kind == BKH_OP_SNPRES ? op.snp.line : op.req.line);
    set  = set_of(line);

    // the reference's own forwarding over every command applied since the match was taken
    for (int i = 0; i < log_cmd.size(); i++) begin
      if (log_cycle[i] >= snapshot_cycle) begin
        bkh_match_t forwarded;
        forwarded = forward(m, line, i);
        if (forwarded != m) count_forwarded++;
        m = forwarded;
      end
    end

    way = find_way(line);
    agent = op.kind == BKH_OP_WB ? op.wb.agent : (op.kind == BKH_OP_SNPRES ? op.snp.agent : op.req.agent);
    me = agents_t'(1) << agent;
    want = '0;
    want.op = op;
    err_want = 1'b0;
    err_code = BKH_ERR_NONE;
    txn_avail = int'(prev_free_txns) - int'(last_alloc_txn);
    evict_avail = int'(prev_free_evicts) - int'(last_alloc_evict);

    if (op.kind == BKH_OP_SNPRES) begin
      want.action = BKH_DO_SNPRES;
      // every error of a snoop response is recorded before the pipe
      count_device_errors += int'(op.snp.error);
      count_device_recorded += int'(op.snp.error && op.snp.recorded);
    end else if (op.kind == BKH_OP_WB && op.wb.bad) begin
      want.action = BKH_DO_BAD;
    end else if (op.kind == BKH_OP_WB) begin
      for (int s = 0; s < BKH_SECTORS; s++) begin
        if (!op.wb.mask[s]) continue;
        if (m.busy[s] && (m.wb_from[s][agent] || (way >= 0 && ref_excl[set][way][s] && ref_sharers[set][way][s] == me))) begin
          want.wait_sector[s] = 1'b1;
        end else if (!m.busy[s] && way >= 0 && ref_excl[set][way][s] && ref_sharers[set][way][s] == me) begin
          want.serve[s] = 1'b1;
        end else begin
          want.error_grant[s] = 1'b1;
        end
      end
      // a write-back with one sector that nobody takes is dropped whole
      if (want.error_grant != '0) begin
        want.serve = '0;
        want.wait_sector = '0;
        want.error_grant = op.wb.mask;
      end
      want.action = want.serve != '0 ? BKH_DO_WB_ENTRY : (want.wait_sector != '0 ? BKH_DO_WB_TO : BKH_DO_WB_ERROR);
      err_want = want.error_grant != '0;
      err_code = BKH_ERR_WB_OWNER;
    end else if (op.req.bad && op.req.op != BKH_REQ_RELEASE) begin
      want.action = BKH_DO_BAD;
    end else if (op.req.op == BKH_REQ_RELEASE) begin
      int unsigned page;
      int unsigned index;
      bit aborting;
      bit owner;
      page = page_of(line);
      index = int'(line[3:0]);
      want.action = BKH_DO_RELEASE;
      aborting = flip_busy[agent] && !flip_to_host[agent] && flip_page[agent] == page && flip_lines[agent][index];
      owner = device_page(page) && page_owner[page] == agent &&
          (!flip_busy[agent] || (flip_to_host[agent] && flip_page[agent] == page));
      // a bad release is acknowledged with no other effect
      err_want = !op.req.bad && !aborting && !owner;
      err_code = BKH_ERR_RELEASE;
      count_bad_releases += int'(op.req.bad);
    end else begin
      mask_t considered;
      mask_t blocked;
      mask_t open_sectors;
      mask_t waiting;
      bit self_owned;
      mask_t refused;
      mask_t served;
      bit is_flip;
      bit is_shared;
      bit flip_refused;
      bit need_way;
      bit any_invalid;
      bit any_empty;
      bit legal_way;
      bit evict;
      bit hold_way;
      bit hold_entry;
      bit new_entry;
      rec_t rec;

      rec = {op.req.agent, op.req.txn};
      is_flip = op.req.op == BKH_REQ_UPGRADE && op.req.nodata;
      is_shared = op.req.op == BKH_REQ_RD_SHARED;
      considered = op.woken ? (op.req.mask & op.wake_mask) : op.req.mask;
      for (int s = 0; s < BKH_SECTORS; s++) begin
        blocked[s] = m.busy[s] || (m.handed[s] && m.handed_rec[s] != rec);
      end
      open_sectors = considered & ~blocked;
      waiting = considered & blocked;
      flip_refused = is_flip && flip_busy[agent] && !(!flip_to_host[agent] && flip_page[agent] == page_of(line));
      // a woken no-data upgrade goes on with a line that its own first sectors took
      self_owned = (flip_busy[agent] && !flip_to_host[agent] && flip_page[agent] == page_of(line) &&
                    flip_lines[agent][line[3:0]]) || (device_page(page_of(line)) && page_owner[page_of(line)] == agent);
      refused = ((line_owned(agent, line, is_flip) && !(is_flip && op.woken && self_owned)) || flip_refused ||
                 (is_flip && op.woken && flip_lost.exists(rec))) ?
          open_sectors : '0;
      served = open_sectors & ~refused;

      need_way = way < 0 && served != '0 && !is_flip;
      any_invalid = 1'b0;
      any_empty = 1'b0;
      legal_way = 1'b0;
      for (int w = 0; w < WAYS; w++) begin
        bit empty;
        empty = 1'b1;
        for (int s = 0; s < BKH_SECTORS; s++) if (ref_sharers[set][w][s] != '0) empty = 1'b0;
        if (!ref_valid[set][w]) any_invalid = 1'b1;
        if (ref_valid[set][w] && !m.way_open[w]) legal_way = 1'b1;
        if (ref_valid[set][w] && !m.way_open[w] && empty) any_empty = 1'b1;
      end
      hold_way = (need_way && !any_invalid && !legal_way) || (!op.woken && m.way_waiting);
      evict = 1'b0;
      if (need_way && !hold_way) begin
        // the pipe picks the way; the reference checks that its choice is allowed
        // an invalid way first, then a line with no holder, and no way whose line has an open entry
        bit chosen_empty;
        chosen_empty = 1'b1;
        for (int s = 0; s < BKH_SECTORS; s++) if (ref_sharers[set][cmd.way][s] != '0) chosen_empty = 1'b0;
        if (any_invalid ? ref_valid[set][cmd.way] : (m.way_open[cmd.way] || !ref_valid[set][cmd.way] ||
                                                     (any_empty && !chosen_empty))) begin
          fail($sformatf("new line %0h placed in way %0d, which is not free to take", line, cmd.way));
        end
        for (int s = 0; s < BKH_SECTORS; s++) begin
          if (!any_invalid && ref_sharers[set][cmd.way][s] != '0) evict = 1'b1;
        end
      end
      new_entry = (served | refused) != '0 && !m.txn_hit;
      hold_entry = !hold_way && ((new_entry && (txn_avail <= 0 || (prev_entry_waiting && !op.woken))) ||
                                 (evict && evict_avail <= 0));

      want.action = BKH_DO_REQ;
      want.wait_way = hold_way;
      want.wait_entry = hold_entry;
      if (!hold_way && !hold_entry) begin
        agents_t cur[BKH_SECTORS];
        bit excl_other[BKH_SECTORS];
        for (int s = 0; s < BKH_SECTORS; s++) begin
          cur[s] = way >= 0 ? ref_sharers[set][way][s] : '0;
          excl_other[s] = way >= 0 && ref_excl[set][way][s] && (cur[s] & ~me) != '0;
        end
        want.serve = served;
        want.wait_sector = waiting;
        want.error_grant = refused;
        want.flip = is_flip && served != '0;
        want.evict = evict;
        if (evict) begin
          want.evict_line = {BASE, ref_line[set][cmd.way]};
          for (int s = 0; s < BKH_SECTORS; s++) begin
            want.evict_holders[s] = ref_sharers[set][cmd.way][s];
            want.evict_excl[s] = ref_excl[set][cmd.way][s];
          end
        end
        for (int s = 0; s < BKH_SECTORS; s++) begin
          if (!served[s]) continue;
          if (is_flip) begin
            want.snoop_agents[s] = cur[s] & ~me;
            want.excl[s] = 1'b1;
          end else if (is_shared) begin
            want.snoop_agents[s] = excl_other[s] ? cur[s] & ~me : '0;
            want.mem_read[s] = !excl_other[s];
            want.mem_if_clean[s] = excl_other[s];
            want.excl[s] = (cur[s] & ~me) == '0;
            want.need_data[s] = 1'b1;
          end else begin
            want.snoop_agents[s] = cur[s] & ~me;
            want.need_data[s] = op.req.op == BKH_REQ_RD_OWN || (cur[s] & me) == '0 || excl_other[s];
            want.mem_read[s] = want.need_data[s] && !excl_other[s];
            want.mem_if_clean[s] = excl_other[s];
            want.excl[s] = 1'b1;
          end
        end
      end
    end

    // compare what the command does, field by field
    if (cmd.action != want.action)
      fail($sformatf("action %s, want %s for line %0h", cmd.action.name(), want.action.name(), line));
    if (cmd.serve != want.serve || cmd.wait_sector != want.wait_sector || cmd.error_grant != want.error_grant) begin
      fail($sformatf(
           "line %0h op %0d: serve/wait/refuse %b/%b/%b, want %b/%b/%b",
           line,
           op.kind,
           cmd.serve,
           cmd.wait_sector,
           cmd.error_grant,
           want.serve,
           want.wait_sector,
           want.error_grant
           ));
    end
    if (cmd.wait_entry != want.wait_entry || cmd.wait_way != want.wait_way) begin
      fail(
          $sformatf(
          "line %0h: wait entry/way %b%b, want %b%b", line, cmd.wait_entry, cmd.wait_way, want.wait_entry, want.wait_way
          ));
    end
    if (want.action == BKH_DO_REQ) begin
      if (cmd.snoop_agents != want.snoop_agents || cmd.mem_read != want.mem_read ||
          cmd.mem_if_clean != want.mem_if_clean || cmd.excl != want.excl ||
          cmd.need_data != want.need_data || cmd.flip != want.flip) begin
        fail($sformatf(
             "line %0h: snoops %h read %b if clean %b excl %b data %b flip %b, want %h %b %b %b %b %b",
             line,
             cmd.snoop_agents,
             cmd.mem_read,
             cmd.mem_if_clean,
             cmd.excl,
             cmd.need_data,
             cmd.flip,
             want.snoop_agents,
             want.mem_read,
             want.mem_if_clean,
             want.excl,
             want.need_data,
             want.flip
             ));
      end
      if (want.serve != '0 && want.snoop_agents != '0 &&
          cmd.snoop_op != (op.req.op == BKH_REQ_RD_SHARED ? BKH_SNP_SHARED : BKH_SNP_INV)) begin
        fail("snoop kind");
      end
      if (cmd.evict != want.evict || (want.evict && (cmd.evict_line != want.evict_line ||
          cmd.evict_holders != want.evict_holders || cmd.evict_excl != want.evict_excl))) begin
        fail($sformatf(
             "line %0h: evict %b line %0h, want %b line %0h",
             line,
             cmd.evict,
             cmd.evict_line,
             want.evict,
             want.evict_line
             ));
      end
      if ((want.serve | want.error_grant) != '0 && m.txn_hit && (!cmd.use_existing || cmd.entry != m.txn_entry)) begin
        fail($sformatf(
             "line %0h: entry %0d existing %b, want existing %0d", line, cmd.entry, cmd.use_existing, m.txn_entry));
      end
      if ((want.serve | want.error_grant) != '0 && !m.txn_hit && cmd.use_existing) fail("existing entry named");
      if (way >= 0 && want.serve != '0 && cmd.way != way) fail("way of a present line");
    end
    for (int s = 0; s < BKH_SECTORS; s++) begin
      if (want.wait_sector[s] && cmd.wait_on[s] != m.holder[s]) begin
        fail($sformatf("line %0h sector %0d waits on %0d, want %0d", line, s, cmd.wait_on[s], m.holder[s]));
      end
    end
    if (err_valid != err_want || (err_want && err.code != err_code)) begin
      fail($sformatf("error %b code %0d, want %b code %0d", err_valid, err.code, err_want, err_code));
    end

    // the reference follows the command it expected
    if (CLASH) clash_observe(op, want);
    apply_reference(op, want, line, way);
    count_served += $countones(want.serve);
    if (op.kind == BKH_OP_REQ) count_refused += $countones(want.error_grant);
    count_waits += $countones(want.wait_sector);
    count_evicts += int'(want.evict);
    count_wait_entry += int'(want.wait_entry);
    count_wait_way += int'(want.wait_way);
    count_wb_entry += int'(want.action == BKH_DO_WB_ENTRY);
    count_wb_to += int'(want.action == BKH_DO_WB_TO);
    count_wb_error += int'(want.action == BKH_DO_WB_ERROR);
  endfunction

  function automatic void apply_reference(input bkh_op_t op, input bkh_dir_cmd_t want,
                                          input logic [BKH_LINE_W-1:0] line, input int way);
    int unsigned set;
    int unsigned agent;
    agents_t me;
    int unsigned page;
    int unsigned index;
    set   = set_of(line);
    page  = page_of(line);
    index = int'(line[3:0]);
    if (op.kind == BKH_OP_SNPRES) begin
      agent = op.snp.agent;
      me = agents_t'(1) << agent;
      if (way < 0) return;
      for (int s = 0; s < BKH_SECTORS; s++) begin
        if (!op.snp.mask[s]) continue;
        if (op.snp.wbpend[s]) begin
          // listed until its write-back comes
        end else if (!op.snp.kept_s[s]) begin
          ref_sharers[set][way][s] &= ~me;
          if (ref_sharers[set][way][s] == '0) ref_excl[set][way][s] = 1'b0;
        end else if (ref_sharers[set][way][s] == me) begin
          ref_excl[set][way][s] = 1'b0;
        end
      end
      return;
    end
    if (op.kind == BKH_OP_WB) begin
      agent = op.wb.agent;
      me = agents_t'(1) << agent;
      if (way < 0 || op.wb.bad) return;
      for (int s = 0; s < BKH_SECTORS; s++) begin
        if (want.serve[s] || want.wait_sector[s]) begin
          ref_sharers[set][way][s] &= ~me;
          if (ref_sharers[set][way][s] == '0) ref_excl[set][way][s] = 1'b0;
        end
      end
      return;
    end
    agent = op.req.agent;
    me = agents_t'(1) << agent;
    if (want.action == BKH_DO_RELEASE) begin
      if (op.req.bad) return;
      if (flip_busy[agent] && !flip_to_host[agent] && flip_page[agent] == page && flip_lines[agent][index]) begin
        flip_lines[agent][index] = 1'b0;
        flip_busy[agent] = flip_lines[agent] != '0;
      end else if (device_page(
              page
          ) && page_owner[page] == agent &&
              (!flip_busy[agent] || (flip_to_host[agent] && flip_page[agent] == page))) begin
        if (!flip_busy[agent]) flip_lines[agent] = '0;
        flip_busy[agent] = 1'b1;
        flip_to_host[agent] = 1'b1;
        flip_page[agent] = page;
        flip_lines[agent][index] = 1'b1;
        if (flip_lines[agent] == 16'hffff) begin
          flip_busy[agent]  = 1'b0;
          page_device[page] = 1'b0;
          count_flips_done++;
        end
      end
      return;
    end
    if (want.action != BKH_DO_REQ || want.wait_way || want.wait_entry) return;
    if (op.req.op == BKH_REQ_UPGRADE && op.req.nodata && want.error_grant != '0) begin
      flip_lost[{op.req.agent, op.req.txn}] = 1'b1;
    end
    if (way >= 0) begin
      for (int s = 0; s < BKH_SECTORS; s++) begin
        if (want.error_grant[s]) begin
          ref_sharers[set][way][s] &= ~me;
          if (ref_sharers[set][way][s] == '0) ref_excl[set][way][s] = 1'b0;
        end
      end
    end
    if (want.flip && device_page(page) && page_owner[page] == agent) begin
      // a late sector of a flip that has given the page to its agent
      if (way >= 0) begin
        for (int s = 0; s < BKH_SECTORS; s++) begin
          if (want.serve[s]) begin
            ref_sharers[set][way][s] = '0;
            ref_excl[set][way][s] = 1'b0;
          end
        end
      end
      return;
    end
    if (want.flip) begin
      if (!flip_busy[agent]) flip_lines[agent] = '0;
      flip_busy[agent] = 1'b1;
      flip_to_host[agent] = 1'b0;
      flip_page[agent] = page;
      flip_lines[agent][index] = 1'b1;
      if (flip_lines[agent] == 16'hffff) begin
        flip_busy[agent]  = 1'b0;
        page_device[page] = 1'b1;
        page_owner[page]  = agent;
        count_flips_done++;
      end
      if (way >= 0) begin
        for (int s = 0; s < BKH_SECTORS; s++) begin
          if (want.serve[s]) begin
            ref_sharers[set][way][s] = '0;
            ref_excl[set][way][s] = 1'b0;
          end
        end
      end
      return;
    end
    if (want.serve == '0) return;
    if (way < 0) begin
      way = cmd.way;
      ref_valid[set][way] = 1'b1;
      ref_line[set][way] = line[BKH_WLINE_W-1:0];
      for (int s = 0; s < BKH_SECTORS; s++) begin
        ref_sharers[set][way][s] = '0;
        ref_excl[set][way][s] = 1'b0;
      end
    end
    for (int s = 0; s < BKH_SECTORS; s++) begin
      if (!want.serve[s]) continue;
      if (op.req.op == BKH_REQ_RD_SHARED) begin
        agents_t others;
        others = ref_sharers[set][way][s] & ~me;
        ref_sharers[set][way][s] = others | me;
        ref_excl[set][way][s] = others == '0;
      end else begin
        ref_sharers[set][way][s] = me;
        ref_excl[set][way][s] = 1'b1;
      end
    end
  endfunction

  //
  // the tables model carries out the command
  //
  function automatic void take_cmd();
    bkh_op_t op;
    rec_t rec;
    int txn_entry;
    int evict_entry;
    int wb_entry;
    op = cmd.op;
    rec = {op.req.agent, op.req.txn};
    txn_entry = -1;
    evict_entry = -1;
    wb_entry = -1;
    last_alloc_txn = 0;
    last_alloc_evict = 0;
    last_alloc_wb = 0;

    if (cmd.action == BKH_DO_REQ) begin
      mask_t used;
      used = cmd.serve | cmd.error_grant;
      if (op.woken && entry_woken.exists(rec)) begin
        entry_woken[rec]--;
        if (entry_woken[rec] == 0) entry_woken.delete(rec);
        entry_wakes_out--;
      end
      // a woken way waiter that got past the wait lets the next one of its set try
      if (op.woken && way_woken.exists(rec)) begin
        int unsigned woken_set;
        woken_set = set_of(op.req.line);
        way_woken[rec]--;
        if (way_woken[rec] == 0) way_woken.delete(rec);
        way_wakes_out[woken_set]--;
        if (cmd.wait_way) begin
          way_wait_q[woken_set].push_front(rec);
          way_wait_mask[woken_set].push_front(op.req.mask & op.wake_mask);
          if (way_left(woken_set, table_match(op.req.line))) wake_way_waiter(woken_set);
        end else begin
          wake_way_waiter(woken_set);
        end
      end else if (cmd.wait_way) begin
        int unsigned set;
        set = set_of(op.req.line);
        way_wait_q[set].push_back(rec);
        way_wait_mask[set].push_back(op.woken ? (op.req.mask & op.wake_mask) : op.req.mask);
        if (way_wait_q[set].size() == 1 && way_wakes_out[set] == 0 && way_left(set, table_match(op.req.line))) begin
          wake_way_waiter(set);
        end
      end
      if (cmd.wait_entry) begin
        mask_t considered;
        considered = op.woken ? (op.req.mask & op.wake_mask) : op.req.mask;
        if (free_txn_q.size() != 0 && free_evict_q.size() != 0) begin
          entry_woken[rec] = entry_woken.exists(rec) ? entry_woken[rec] + 1 : 1;
          entry_wakes_out++;
          push_wake(rec, considered);
        end else begin
          entry_wait_q.push_back(rec);
          entry_wait_mask.push_back(considered);
        end
      end else if (!cmd.wait_way) begin
        if (used != '0) begin
          if (cmd.use_existing) begin
            txn_entry = cmd.entry;
            if (e_resting[txn_entry] && e_kind[txn_entry] == KIND_TXN) begin
              e_resting[txn_entry] = 1'b0;
              e_valid[txn_entry]   = 1'b1;
            end
            if (!e_valid[txn_entry] || e_kind[txn_entry] != KIND_TXN ||
                e_line[txn_entry][BKH_WLINE_W-1:0] != op.req.line[BKH_WLINE_W-1:0]) begin
              fail($sformatf("existing entry %0d is not the line's", txn_entry));
            end
            e_way[txn_entry] = cmd.way;
          end else begin
            txn_entry = free_txn_q.pop_front();
            last_alloc_txn = 1;
            if (BKH_ENTRY_W'(txn_entry) != free_txn_entry) fail("new entry is not the one offered");
            open_entry(txn_entry, KIND_TXN, op.req.line, cmd.way);
          end
          for (int s = 0; s < BKH_SECTORS; s++) begin
            if (used[s]) hold_sector(txn_entry, s, cmd.snoop_agents[s]);
          end
          // snoop outcomes come back through the pipe
          for (int a = 0; a < AGENTS; a++) begin
            mask_t snooped;
            for (int s = 0; s < BKH_SECTORS; s++) snooped[s] = cmd.serve[s] && cmd.snoop_agents[s][a];
            if (snooped != '0) begin
              bkh_op_t outcome;
              outcome = '0;
              outcome.kind = BKH_OP_SNPRES;
              outcome.snp.agent = BKH_AGENT_W'(a);
              outcome.snp.entry = BKH_ENTRY_W'(txn_entry);
              outcome.snp.line = op.req.line;
              outcome.snp.mask = snooped;
              // the snoop sender records a response with error set and hands it on as I
              // without data
              outcome.snp.error = chance(2);
              outcome.snp.kept_s = cmd.snoop_op == BKH_SNP_SHARED && !outcome.snp.error ?
                  snooped & mask_t'(rnd(16)) : '0;
              outcome.snp.wbpend = chance(10) && !outcome.snp.error ? snooped & ~outcome.snp.kept_s : '0;
              outcome.snp.recorded = outcome.snp.error || txn_entry[0];
              snpres_q.push_back(outcome);
              snpres_due.push_back(cycle + 3 + int'(rnd(30)));
            end
          end
        end
        if (cmd.evict) begin
          evict_entry = free_evict_q.pop_front();
          last_alloc_evict = 1;
          if (BKH_ENTRY_W'(evict_entry) != free_evict_entry) fail("new eviction entry is not the one offered");
          open_entry(evict_entry, KIND_EVICT, cmd.evict_line, cmd.way);
          for (int s = 0; s < BKH_SECTORS; s++) hold_sector(evict_entry, s, cmd.evict_holders[s]);
          // an eviction ends as a whole, after the write of its dirty data
          for (int s = 1; s < BKH_SECTORS; s++) e_end[evict_entry][s] = e_end[evict_entry][0];
        end
        for (int s = 0; s < BKH_SECTORS; s++) begin
          if (cmd.wait_sector[s]) join_wait(cmd.wait_on[s], s, rec);
        end
        if (pending.exists(rec)) begin
          pending[rec] &= ~used;
          if (pending[rec] == '0) begin
            pending.delete(rec);
            records.delete(rec);
            flip_lost.delete(rec);
          end
        end
      end
      // a woken request gives up the sectors handed to it
      if (op.woken) begin
        for (int e = 0; e < ENTRIES; e++) begin
          if (!e_valid[e]) continue;
          for (int s = 0; s < BKH_SECTORS; s++) begin
            if (e_handed[e][s] && e_handed_rec[e][s] == rec && op.wake_mask[s]) begin
              int now_holder;
              e_handed[e][s] = 1'b0;
              now_holder = holder_of(e_line[e], s);
              if (now_holder >= 0 && now_holder != e) begin
                while (e_waiters[e][s].size() != 0) e_waiters[now_holder][s].push_back(e_waiters[e][s].pop_front());
              end else if (now_holder < 0) begin
                hand_next(e, s);
              end
            end
          end
          try_end(e);
        end
      end
    end else if (cmd.action == BKH_DO_WB_ENTRY || cmd.action == BKH_DO_WB_TO) begin
      if (cmd.action == BKH_DO_WB_ENTRY) begin
        wb_entry = free_wb_q.pop_front();
        last_alloc_wb = 1;
        if (BKH_ENTRY_W'(wb_entry) != free_wb_entry) fail("new write-back entry is not the one offered");
        open_entry(wb_entry, KIND_WB, op.wb.line, cmd.way);
        for (int s = 0; s < BKH_SECTORS; s++) begin
          if (cmd.serve[s]) hold_sector(wb_entry, s, '0);
        end
        for (int s = 0; s < BKH_SECTORS; s++) e_end[wb_entry][s] = cycle + 20;
      end

      // an awaited sector that no entry holds any more reopens in a live entry of the line, else in a
      // write-back entry, and stays held until the write's B
      for (int s = 0; s < BKH_SECTORS; s++) begin
        int taker;
        if (!cmd.wait_sector[s] || holder_of(op.wb.line, s) >= 0) continue;
        taker = live_entry(cmd.wait_on[s], op.wb.line);
        if (taker < 0) begin
          if (wb_entry < 0) begin
            if (free_wb_q.size() == 0) begin
              fail("no write-back entry left for an awaited sector");
              continue;
            end
            wb_entry = free_wb_q.pop_front();
            last_alloc_wb = 1;
            if (BKH_ENTRY_W'(wb_entry) != free_wb_entry) fail("new write-back entry is not the one offered");
            open_entry(wb_entry, KIND_WB, op.wb.line, cmd.way);
          end
          taker = wb_entry;
          count_wb_orphans++;
        end
        hold_sector(taker, s, '0);
        e_end[taker][s] = cycle + 20;
      end
    end
    log_cmd.push_back(cmd);
    log_cycle.push_back(cycle);
    log_txn.push_back(txn_entry);
    log_evict.push_back(evict_entry);
    log_wb.push_back(wb_entry);
    while (log_cycle.size() != 0 && log_cycle[0] < cycle - 8) begin
      void'(log_cmd.pop_front());
      void'(log_cycle.pop_front());
      void'(log_txn.pop_front());
      void'(log_evict.pop_front());
      void'(log_wb.pop_front());
    end
  endfunction

  //
  // stimulus
  //
  bkh_req_t    new_q      [AGENTS] [$];
  bkh_wb_t     wb_q       [AGENTS] [$];
  int unsigned next_txn   [AGENTS];
  int          flip_state [AGENTS];
  int unsigned flip_target[AGENTS];
  int          flip_wait  [AGENTS];

  function automatic bit agent_may_touch(input int unsigned agent, input logic [BKH_LINE_W-1:0] line);
    int unsigned page;
    page = page_of(line);
    if (flip_state[agent] != 0 && flip_target[agent] == page) return 1'b0;
    return !(device_page(page) && page_owner[page] == agent);
  endfunction

  function automatic void queue_request(input int unsigned agent, input bkh_req_op_e kind,
                                        input logic [BKH_LINE_W-1:0] line, input mask_t mask, input bit nodata,
                                        input int txn);
    bkh_req_t req;
    rec_t rec;
    req = '0;
    req.agent = BKH_AGENT_W'(agent);
    req.op = kind;
    req.line = line;
    req.mask = mask;
    req.nodata = nodata;
    if (txn < 0) begin
      for (int tries = 0; tries < 128; tries++) begin
        next_txn[agent] = (next_txn[agent] + 1) % 128;
        if (!records.exists({BKH_AGENT_W'(agent), BKH_TXN_W'(next_txn[agent])})) break;
      end
      req.txn = BKH_TXN_W'(next_txn[agent]);
    end else begin
      req.txn = BKH_TXN_W'(txn);
    end
    rec = {req.agent, req.txn};
    if (records.exists(rec)) return;
    req.bad = !DIRECTED && !CLASH && chance(1);
    new_q[agent].push_back(req);
    if (kind != BKH_REQ_RELEASE && !req.bad) begin
      records[rec] = req;
      pending[rec] = mask;
    end
  endfunction

  // directed case: agent 1 owns a page that agent 0 tries to flip as well
  localparam int unsigned CLASH_PAGE = 5;
  localparam int unsigned WAITED_LINE = 3;
  localparam int unsigned TAKEN_LINE = 9;
  localparam int unsigned CLASH_DONE = 11;

  int clash_stage;
  int waited_refusals;
  int taken_refusals;

  function automatic logic [BKH_LINE_W-1:0] clash_line(input int unsigned index);
    return {BASE, BKH_WLINE_W'((CLASH_PAGE << 4) | index)};
  endfunction

  function automatic rec_t flip_rec(input int unsigned agent, input int unsigned index);
    return {BKH_AGENT_W'(agent), BKH_TXN_W'(128 + index)};
  endfunction

  function automatic bit flips_open(input int unsigned agent);
    for (int i = 0; i < 16; i++) begin
      if (records.exists(flip_rec(agent, i))) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit line_idle(input logic [BKH_LINE_W-1:0] line);
    for (int s = 0; s < BKH_SECTORS; s++) begin
      if (holder_of(line, s) >= 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit owned_by(input int unsigned agent);
    return device_page(CLASH_PAGE) && page_owner[CLASH_PAGE] == agent;
  endfunction

  function automatic void clash_traffic();
    case (clash_stage)
      // agent 1 takes the page
      0: begin
        for (int i = 0; i < 16; i++) queue_request(1, BKH_REQ_UPGRADE, clash_line(i), '1, 1'b1, 128 + i);
        clash_stage = 1;
      end
      // an error grant to agent 2 holds sector 2 of the waited line
      1: begin
        if (!flips_open(1) && owned_by(1) && line_idle(clash_line(WAITED_LINE))) begin
          queue_request(2, BKH_REQ_RD_SHARED, clash_line(WAITED_LINE), 4'b0100, 1'b0, 5);
          clash_stage = 2;
        end
      end
      // agent 0 flips the line and waits for sector 2
      2: begin
        if (!records.exists({BKH_AGENT_W'(2), BKH_TXN_W'(5)}) && holder_of(clash_line(WAITED_LINE), 2) >= 0) begin
          queue_request(0, BKH_REQ_UPGRADE, clash_line(WAITED_LINE), '1, 1'b1, 128 + WAITED_LINE);
          clash_stage = 3;
        end
      end
      // agent 1 hands the page back while sector 2 still waits
      3: begin
        if (records.exists(flip_rec(0, WAITED_LINE)) && pending[flip_rec(0, WAITED_LINE)] != '1) begin
          if (pending[flip_rec(0, WAITED_LINE)] != 4'b0100) fail("the clashing no-data upgrade did not wait on sector 2");
          for (int i = 0; i < 16; i++) queue_request(1, BKH_REQ_RELEASE, clash_line(i), '1, 1'b0, 128 + i);
          clash_stage = 4;
        end
      end
      4: begin
        if (!device_page(CLASH_PAGE) && new_q[1].size() == 0) clash_stage = 5;
      end
      // agent 1 takes the page again and releases one line
      5: begin
        if (!records.exists(flip_rec(0, WAITED_LINE))) begin
          for (int i = 0; i < 16; i++) queue_request(1, BKH_REQ_UPGRADE, clash_line(i), '1, 1'b1, 128 + i);
          clash_stage = 6;
        end
      end
      6: begin
        if (!flips_open(1) && owned_by(1) && line_idle(clash_line(TAKEN_LINE))) begin
          queue_request(1, BKH_REQ_RELEASE, clash_line(TAKEN_LINE), '1, 1'b0, 128 + TAKEN_LINE);
          clash_stage = 7;
        end
      end
      // agent 0 flips the released line, and agent 2 reads it
      7: begin
        if (flip_busy[1] && flip_to_host[1] && flip_lines[1][TAKEN_LINE]) begin
          queue_request(0, BKH_REQ_UPGRADE, clash_line(TAKEN_LINE), '1, 1'b1, 128 + TAKEN_LINE);
          clash_stage = 8;
        end
      end
      8: begin
        if (!records.exists(flip_rec(0, TAKEN_LINE))) begin
          queue_request(2, BKH_REQ_RD_SHARED, clash_line(TAKEN_LINE), '1, 1'b0, 6);
          clash_stage = 9;
        end
      end
      // both agents release
      9: begin
        if (!records.exists({BKH_AGENT_W'(2), BKH_TXN_W'(6)})) begin
          queue_request(0, BKH_REQ_RELEASE, clash_line(TAKEN_LINE), '1, 1'b0, 128 + TAKEN_LINE);
          for (int i = 0; i < 16; i++) begin
            if (i != TAKEN_LINE) queue_request(1, BKH_REQ_RELEASE, clash_line(i), '1, 1'b0, 128 + i);
          end
          clash_stage = 10;
        end
      end
      10: begin
        if (!device_page(CLASH_PAGE) && !flip_busy[0] && !flip_busy[1]) clash_stage = CLASH_DONE;
      end
      default: ;
    endcase
  endfunction

  function automatic void clash_observe(input bkh_op_t op, input bkh_dir_cmd_t want);
    if (op.kind != BKH_OP_REQ) return;
    if (op.req.agent == 0 && op.woken && op.req.nodata && op.req.line == clash_line(WAITED_LINE)) begin
      if (clash_stage < 5) fail("the waiting sector came back before the owner released the page");
      waited_refusals += $countones(want.error_grant);
    end
    if (op.req.agent == 2 && op.req.txn == 6) taken_refusals += $countones(want.error_grant);
  endfunction

  function automatic void make_traffic();
    if (CLASH) begin
      clash_traffic();
      return;
    end
    for (int a = 0; a < AGENTS; a++) begin
      // plain requests
      if (new_q[a].size() < 2 && chance(REQ_PERCENT)) begin
        logic [BKH_LINE_W-1:0] line;
        bkh_req_op_e kind;
        line = make_line(rnd(TAGS), rnd(USED_SETS));
        kind = bkh_req_op_e'(rnd(3));
        if (agent_may_touch(a, line) || chance(3)) begin
          queue_request(a, kind, line, mask_t'(1 + rnd(15)), 1'b0, -1);
        end
      end

      // write-backs, mostly of sectors the agent owns
      if (wb_q[a].size() == 0 && chance(8)) begin
        bkh_wb_t item;
        item = '0;
        item.agent = BKH_AGENT_W'(a);
        item.line = make_line(rnd(TAGS), rnd(USED_SETS));
        item.mask = mask_t'(1 + rnd(15));
        if (chance(80)) begin
          int unsigned set;
          set = rnd(USED_SETS);
          for (int w = 0; w < WAYS; w++) begin
            mask_t owned;
            for (int s = 0; s < BKH_SECTORS; s++) begin
              owned[s] = ref_valid[set][w] && ref_excl[set][w][s] && ref_sharers[set][w][s] == agents_t'(1) << a;
            end
            if (owned != '0) begin
              item.line = {BASE, ref_line[set][w]};
              item.mask = owned;
            end
          end
        end
        item.bad = chance(1);
        wb_q[a].push_back(item);
      end

      // flips of a page: sixteen no-data upgrades, later sixteen releases
      case (flip_state[a])
        0: begin
          if (cycle < CYCLES && rnd(10000) < FLIP_RATE) begin
            flip_target[a] = page_of(make_line(rnd(TAGS), 0));
            if (!device_page(flip_target[a])) begin
              for (int i = 0; i < 16; i++) begin
                logic [BKH_LINE_W-1:0] line;
                line = {BASE, BKH_WLINE_W'((flip_target[a] << 4) | i)};
                queue_request(a, BKH_REQ_UPGRADE, line, '1, 1'b1, 128 + i);
              end
              flip_state[a] = 1;
            end
          end
        end
        1: begin
          bit open;
          open = 1'b0;
          for (int i = 0; i < 16; i++) begin
            if (records.exists({BKH_AGENT_W'(a), BKH_TXN_W'(128 + i)})) open = 1'b1;
          end
          if (!open) begin
            flip_state[a] = 2;
            flip_wait[a]  = cycle + 50 + int'(rnd(400));
          end
        end
        2: begin
          if (cycle >= flip_wait[a] || !(device_page(flip_target[a]) && page_owner[flip_target[a]] == a)) begin
            for (int i = 0; i < 16; i++) begin
              logic [BKH_LINE_W-1:0] line;
              line = {BASE, BKH_WLINE_W'((flip_target[a] << 4) | i)};
              if ((device_page(
                      flip_target[a]
                  ) && page_owner[flip_target[a]] == a) || (flip_busy[a] && flip_lines[a][i])) begin
                queue_request(a, BKH_REQ_RELEASE, line, '1, 1'b0, 128 + i);
              end
            end
            flip_state[a] = 3;
          end
        end
        default: begin
          if (new_q[a].size() == 0 && !(device_page(
                  flip_target[a]
              ) && page_owner[flip_target[a]] == a) && !flip_busy[a]) begin
            flip_state[a] = 0;
          end
        end
      endcase
    end
  endfunction

  //
  // directed rounds
  //
  // Agent 0 is granted sector 0 of a new line and writes it back while its transaction still holds it. The
  // sector ends script_delay cycles after the write-back is picked, and agent 1 asks for it one or two
  // operations behind the write-back (a refused write-back of agent 2 in between). In the second half of
  // the rounds agent 0 also owns sector 1, whose transaction has ended, and writes back both sectors, so
  // that the write-back opens an entry for sector 1 and sends sector 0 to the transaction.
  localparam int ROUNDS = 16;

  int                    round;
  int                    script_state;
  int                    script_holder;
  int                    script_delay;
  int                    script_gap;
  int                    script_settle;
  logic [BKH_LINE_W-1:0] script_line;
  bit                    script_done;
  bit                    script_both;

  function automatic void directed_traffic();
    bkh_wb_t item;
    case (script_state)
      0: begin
        if (round == ROUNDS) begin
          script_done = 1'b1;
          return;
        end
        script_gap = 1 + round % 2;
        script_delay = (round / 2) % 4;
        script_both = round >= ROUNDS / 2;
        script_line = make_line(1 + round, round % USED_SETS);
        queue_request(0, BKH_REQ_RD_OWN, script_line, script_both ? 4'b0011 : 4'b0001, 1'b0, -1);
        script_state = 1;
      end
      1: begin
        if (records.size() == 0 && pipe_empty()) begin
          script_holder = holder_of(script_line, 0);
          if (script_holder < 0) begin
            fail("directed sector not held after its grant");
            script_state = 3;
            return;
          end
          e_end[script_holder][0] = cycle + 1000;
          if (script_both) e_end[script_holder][1] = cycle + 1;
          script_state = 4;
        end
      end
      4: begin
        if (!e_held[script_holder][1]) begin
          item = '0;
          item.agent = BKH_AGENT_W'(0);
          item.line = script_line;
          item.mask = script_both ? 4'b0011 : 4'b0001;
          wb_q[0].push_back(item);
          if (script_gap == 1) queue_request(1, BKH_REQ_RD_SHARED, script_line, 4'b0001, 1'b0, -1);
          script_state = 2;
        end
      end
      2: begin
        if (script_gap == 2) begin
          item = '0;
          item.agent = BKH_AGENT_W'(2);
          item.line = make_line(1 + round, (round + 1) % USED_SETS);
          item.mask = 4'b0001;
          wb_q[2].push_back(item);
          queue_request(1, BKH_REQ_RD_SHARED, script_line, 4'b0001, 1'b0, -1);
        end
        script_settle = cycle + 60;
        script_state = 3;
      end
      default: begin
        if (records.size() == 0 && pipe_empty() && cycle >= script_settle) begin
          round++;
          script_state = 0;
        end
      end
    endcase
  endfunction

  //
  // one cycle of the bench, at the falling edge
  //
  bkh_match_t              match_next;
  logic       [AGENTS-1:0] new_valid_next;
  logic       [AGENTS-1:0] wb_valid_next;
  bkh_req_t                new_next          [AGENTS];
  bkh_wb_t                 wb_next           [AGENTS];
  logic                    wake_valid_next;
  bkh_op_t                 wake_next;
  logic                    snpres_valid_next;
  bkh_op_t                 snpres_next;
  bit                      stop_traffic;

  function automatic bit pipe_empty();
    return sent_op.size() == 0 && wake_q.size() == 0 && snpres_q.size() == 0 && !wake_valid &&
        !snpres_valid && new_valid == '0 && wb_valid == '0;
  endfunction

  function automatic void bench_cycle();
    bkh_op_t picked;
    bit picked_any;

    seen_free_txns = free_txns;
    seen_free_evicts = free_evicts;
    seen_free_wbs = free_wbs;
    seen_entry_waiting = entry_waiting;

    // the operation picked this cycle and the line match it will read
    picked_any = 1'b0;
    picked = '0;
    if (snpres_valid && snpres_ready) begin
      picked = snpres;
      picked_any = 1'b1;
      void'(snpres_q.pop_front());
      void'(snpres_due.pop_front());
    end
    if (wake_valid && wake_ready) begin
      picked = wake;
      picked_any = 1'b1;
      void'(wake_q.pop_front());
    end
    for (int a = 0; a < AGENTS; a++) begin
      if (wb_valid[a] && wb_ready[a]) begin
        picked = '0;
        picked.kind = BKH_OP_WB;
        picked.wb = wb[a];
        picked_any = 1'b1;
        void'(wb_q[a].pop_front());
      end
      if (new_valid[a] && new_ready[a]) begin
        picked = '0;
        picked.kind = BKH_OP_REQ;
        picked.req = new_req[a];
        picked_any = 1'b1;
        void'(new_q[a].pop_front());
      end
    end
    match_next = table_match(match_line);
    if (DIRECTED && picked_any && picked.kind == BKH_OP_WB && script_holder >= 0 &&
        picked.wb.line == script_line) begin
      e_end[script_holder][0] = cycle + script_delay;
      script_holder = -1;
    end
    if (picked_any) begin
      if (match_line[BKH_WLINE_W-1:0] != op_wline(picked)) fail("line match asked for another line");
      sent_op.push_back(picked);
      sent_match.push_back(match_next);
      sent_cycle.push_back(cycle);
    end

    // the command of this cycle
    if (cmd_valid) begin
      check_cmd();
      take_cmd();
    end else begin
      last_alloc_txn = 0;
      last_alloc_evict = 0;
      last_alloc_wb = 0;
      if (err_valid) fail("error with no command");
    end
    prev_free_txns = seen_free_txns;
    prev_free_evicts = seen_free_evicts;
    prev_free_wbs = seen_free_wbs;
    prev_entry_waiting = seen_entry_waiting;

    end_sectors();
    release_rested();
    if (stop_traffic) begin
    end else if (DIRECTED) begin
      directed_traffic();
    end else begin
      make_traffic();
    end

    // inputs for the next cycle
    for (int a = 0; a < AGENTS; a++) begin
      new_valid_next[a] = new_q[a].size() != 0 && (DIRECTED || chance(80));
      new_next[a] = new_q[a].size() != 0 ? new_q[a][0] : '0;
      if (new_valid[a] && !new_ready[a]) new_valid_next[a] = 1'b1;
      wb_valid_next[a] = wb_q[a].size() != 0;
      wb_next[a] = wb_q[a].size() != 0 ? wb_q[a][0] : '0;
    end
    wake_valid_next = wake_q.size() != 0;
    wake_next = wake_q.size() != 0 ? wake_q[0] : '0;
    snpres_valid_next = snpres_q.size() != 0 && snpres_due[0] <= cycle;
    if (snpres_valid && !snpres_ready) snpres_valid_next = 1'b1;
    snpres_next = snpres_q.size() != 0 ? snpres_q[0] : '0;
  endfunction

  // inputs change a little after the edge, so that every sampler sees the old values at the edge
  always @(posedge clk) begin
    #1;
    if (rst_n) begin
      new_valid = new_valid_next;
      wb_valid  = wb_valid_next;
      for (int a = 0; a < AGENTS; a++) begin
        new_req[a] = new_next[a];
        wb[a] = wb_next[a];
      end
      wake_valid = wake_valid_next;
      wake = wake_next;
      snpres_valid = snpres_valid_next;
      snpres = snpres_next;
      match = match_next;
      free_txns = BKH_ENTRY_W'(free_txn_q.size());
      free_evicts = BKH_ENTRY_W'(free_evict_q.size());
      // one write-back entry is kept for an awaited sector whose entry has ended
      free_wbs = free_wb_q.size() != 0 ? BKH_ENTRY_W'(free_wb_q.size() - 1) : '0;
      free_txn_entry = free_txn_q.size() != 0 ? BKH_ENTRY_W'(free_txn_q[0]) : '0;
      free_evict_entry = free_evict_q.size() != 0 ? BKH_ENTRY_W'(free_evict_q[0]) : '0;
      free_wb_entry = free_wb_q.size() != 0 ? BKH_ENTRY_W'(free_wb_q[0]) : '0;
      entry_waiting = entry_wait_q.size() != 0 || entry_wakes_out != 0;
    end
  end

  initial begin
    rand_state = 32'h9e37_79b9 ^ SEED;
    errors = 0;
    finished = 1'b0;
    stop_traffic = 1'b0;
    cycle = 0;
    entry_wakes_out = 0;
    count_wb_orphans = 0;
    round = 0;
    script_state = 0;
    script_holder = -1;
    script_done = 1'b0;
    clash_stage = 0;
    waited_refusals = 0;
    taken_refusals = 0;
    rst_n = 1'b0;
    pt_init = 1'b0;
    init_done = 1'b0;
    new_valid = '0;
    wb_valid = '0;
    wake_valid = 1'b0;
    snpres_valid = 1'b0;
    wake = '0;
    snpres = '0;
    match = '0;
    entry_waiting = 1'b0;
    for (int a = 0; a < AGENTS; a++) begin
      new_req[a] = '0;
      wb[a] = '0;
      next_txn[a] = 0;
      flip_state[a] = 0;
      flip_busy[a] = 1'b0;
      flip_to_host[a] = 1'b0;
      flip_page[a] = 0;
      flip_lines[a] = '0;
    end
    for (int set = 0; set < CFG.sf_sets; set++) begin
      way_wakes_out[set] = 0;
      for (int w = 0; w < WAYS; w++) ref_valid[set][w] = 1'b0;
    end
    for (int e = 0; e < ENTRIES; e++) begin
      e_valid[e]   = 1'b0;
      e_resting[e] = 1'b0;
    end
    for (int e = 0; e < TXNS; e++) free_txn_q.push_back(e);
    for (int e = 0; e < EVICTS; e++) free_evict_q.push_back(TXNS + e);
    for (int e = 0; e < WBS; e++) free_wb_q.push_back(TXNS + EVICTS + e);
    free_txns = BKH_ENTRY_W'(TXNS);
    free_evicts = BKH_ENTRY_W'(EVICTS);
    free_wbs = BKH_ENTRY_W'(WBS - 1);
    free_txn_entry = '0;
    free_evict_entry = BKH_ENTRY_W'(TXNS);
    free_wb_entry = BKH_ENTRY_W'(TXNS + EVICTS);
    for (int a = 0; a < AGENTS; a++) begin
      new_next[a] = '0;
      wb_next[a]  = '0;
    end
    new_valid_next = '0;
    wb_valid_next = '0;
    wake_valid_next = 1'b0;
    snpres_valid_next = 1'b0;
    wake_next = '0;
    snpres_next = '0;
    match_next = '0;

    repeat (3) @(negedge clk);
    rst_n   = 1'b1;

    // page table clear
    pt_init = 1'b1;
    repeat (CFG.init_cycles) @(negedge clk);
    pt_init   = 1'b0;
    init_done = 1'b1;

    while (cycle < CYCLES && !script_done) begin
      @(negedge clk);
      cycle++;
      bench_cycle();
    end

    // drain: no new traffic, every open request must be answered
    stop_traffic = 1'b1;
    for (int i = 0; i < 20000 && !(pipe_empty() && records.size() == 0); i++) begin
      @(negedge clk);
      cycle++;
      bench_cycle();
    end
    if (records.size() != 0) begin
      fail($sformatf("%0d requests never answered", records.size()));
      foreach (records[r]) $display("[%0d] open record %h needs sectors %b", SEED, r, pending[r]);
      for (int set = 0; set < USED_SETS; set++) begin
        $display("[%0d] set %0d: way waiters %0d, woken %0d", SEED, set, way_wait_q[set].size(), way_wakes_out[set]);
      end
      $display("[%0d] entry waiters %0d, woken %0d, wakes queued %0d", SEED, entry_wait_q.size(), entry_wakes_out,
               wake_q.size());
    end
    if (entry_wait_q.size() != 0) fail("requests left waiting for an entry");

    $display(
        "[%0d] commands %0d, sectors served %0d waiting %0d refused %0d, evictions %0d entry waits %0d way waits %0d",
        SEED, count_cmds, count_served, count_waits, count_refused, count_evicts, count_wait_entry, count_wait_way);
    $display("[%0d] write-backs to entries %0d, new entries %0d, refused %0d; flips done %0d, bad releases %0d; forwarded %0d",
             SEED, count_wb_to, count_wb_entry, count_wb_error, count_flips_done, count_bad_releases, count_forwarded);
    $display("[%0d] snoop responses with error %0d, of which recorded before the pipe %0d", SEED,
             count_device_errors, count_device_recorded);
    if (count_cmds == 0 || count_served == 0) fail("nothing was checked");
    if (DIRECTED) begin
      $display("[%0d] directed rounds %0d, awaited sectors whose entry had ended %0d", SEED, round, count_wb_orphans);
      if (!script_done || count_wb_to != ROUNDS / 2 || count_wb_entry != ROUNDS / 2) begin
        fail($sformatf("directed write-backs: %0d to entries and %0d with a new entry, want %0d each", count_wb_to,
                       count_wb_entry, ROUNDS / 2));
      end
      if (count_wb_orphans == 0) fail("no directed write-back found its entry ended");
    end
    if (CLASH && (clash_stage != CLASH_DONE || waited_refusals != 1 || taken_refusals != 4)) begin
      fail($sformatf("directed clash ended at stage %0d with %0d and %0d refused sectors, want %0d, 1 and 4",
                     clash_stage, waited_refusals, taken_refusals, CLASH_DONE));
    end
    finished = 1'b1;
  end

endmodule
