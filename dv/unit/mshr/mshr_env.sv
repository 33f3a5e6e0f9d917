module mshr_env
  import bk_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_SMALL,
    parameter int unsigned SEED = 1,
    parameter int unsigned CYCLES = 20000,
    parameter int unsigned TAGS = 6,
    parameter int unsigned USED_SETS = CFG.sets
) (
    input  logic clk,
    output logic finished,
    output int   errors
);

  // integer arguments and ops of which only some fields matter are normal in the testbench
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int unsigned SET_BITS = bk_clog2(CFG.sets);
  localparam int unsigned SETS = CFG.sets;
  localparam int unsigned WAYS = CFG.ways;
  localparam int unsigned DEPTH = CFG.wait_depth;
  localparam int unsigned VICTIMS = CFG.victims;
  localparam int unsigned DRAIN = 20000;
  localparam int unsigned MAX_ERRORS = 20;
  localparam int WAKE_LIMIT = 200;
  localparam logic [BK_SDB_W-1:0] SLOT_MASK = BK_SDB_W'(CFG.sdb_slots - 1);

  // dut
  logic                               rst_n;
  logic          [      BK_PIPES-1:0] miss_valid;
  bk_miss_t                           miss              [BK_PIPES];
  logic          [      BK_PIPES-1:0] park_valid;
  bk_park_t                           park              [BK_PIPES];
  logic          [      BK_PIPES-1:0] mshr_avail_new;
  logic          [      BK_PIPES-1:0] mshr_avail_replay;
  logic          [      BK_PIPES-1:0] wo_t1_valid;
  bk_pipe_op_t                        wo_t1_op          [BK_PIPES];
  logic          [      BK_PIPES-1:0] wo_look_valid;
  bk_pipe_op_t                        wo_look_op        [BK_PIPES];
  logic          [      BK_PIPES-1:0] wo_conflict;
  logic          [    BK_SECTORS-1:0] wo_failed         [BK_PIPES];
  logic          [      BK_PIPES-1:0] wo_ways;
  logic          [      BK_PIPES-1:0] wo_entries;
  logic          [       BK_WAIT_W:0] wait_free         [BK_PIPES] [BK_PORTS];
  logic          [      BK_PORTS-1:0] rep_valid         [BK_PIPES];
  bk_pipe_op_t                        rep_op            [BK_PIPES] [BK_PORTS];
  logic          [      BK_PORTS-1:0] rep_grant         [BK_PIPES];
  logic                               own_valid;
  bk_own_req_t                        own;
  logic                               own_ready;
  logic                               ack_valid;
  bk_ack_t                            ack;
  logic                               ack_ready;
  logic                               mrd_valid;
  bk_mem_rd_t                         mrd;
  logic                               mrd_ready;
  logic                               hfill_valid;
  bk_fill_t                           hfill;
  logic                               hfill_ready;
  logic                               mfill_valid;
  bk_fill_t                           mfill;
  logic                               mfill_ready;
  logic                               fill_book_valid;
  bk_fill_book_t                      fill_book;
  logic                               fill_book_ready;
  logic                               fill_ret_ok;
  logic                               fill_valid;
  bk_fill_cmd_t                       fill_cmd;
  logic          [      BK_PIPES-1:0] install_valid;
  bk_install_t                        install           [BK_PIPES];
  logic                               fit_valid         [BK_FILL_FLIGHT];
  logic          [     BK_LINE_W-1:0] fit_line          [BK_FILL_FLIGHT];
  logic                               cap_done_valid;
  logic          [   BK_VICTIM_W-1:0] cap_done_victim;
  logic          [      BK_PIPES-1:0] vb_free;
  logic                               flip_active;
  logic          [BK_PAGE_LINE_W-1:0] flip_page;
  logic                               flip_page_busy;
  bk_evt_t                            evt;
  logic                               err_valid;
  bk_err_t                            err;

  bk_mshr #(
      .CFG(CFG)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .miss_valid       (miss_valid),
      .miss             (miss),
      .park_valid       (park_valid),
      .park             (park),
      .mshr_avail_new   (mshr_avail_new),
      .mshr_avail_replay(mshr_avail_replay),
      .wo_t1_valid      (wo_t1_valid),
      .wo_t1_op         (wo_t1_op),
      .wo_look_valid    (wo_look_valid),
      .wo_look_op       (wo_look_op),
      .wo_conflict      (wo_conflict),
      .wo_failed        (wo_failed),
      .wo_ways          (wo_ways),
      .wo_entries       (wo_entries),
      .wait_free        (wait_free),
      .rep_valid        (rep_valid),
      .rep_op           (rep_op),
      .rep_grant        (rep_grant),
      .own_valid        (own_valid),
      .own              (own),
      .own_ready        (own_ready),
      .ack_valid        (ack_valid),
      .ack              (ack),
      .ack_ready        (ack_ready),
      .mrd_valid        (mrd_valid),
      .mrd              (mrd),
      .mrd_ready        (mrd_ready),
      .hfill_valid      (hfill_valid),
      .hfill            (hfill),
      .hfill_ready      (hfill_ready),
      .mfill_valid      (mfill_valid),
      .mfill            (mfill),
      .mfill_ready      (mfill_ready),
      .fill_book_valid  (fill_book_valid),
      .fill_book        (fill_book),
      .fill_book_ready  (fill_book_ready),
      .fill_ret_ok      (fill_ret_ok),
      .fill_valid       (fill_valid),
      .fill_cmd         (fill_cmd),
      .install_valid    (install_valid),
      .install          (install),
      .fit_valid        (fit_valid),
      .fit_line         (fit_line),
      .cap_done_valid   (cap_done_valid),
      .cap_done_victim  (cap_done_victim),
      .vb_free          (vb_free),
      .flip_active      (flip_active),
      .hold_wait        (1'b0),
      .flip_page        (flip_page),
      .flip_page_busy   (flip_page_busy),
      .evt              (evt),
      .err_valid        (err_valid),
      .err              (err)
  );

  // random numbers of this bench only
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
  int salt;
  bit trace;

  function automatic void fail(input string text);
    errors++;
    if (errors <= MAX_ERRORS) $error("[%0d] cycle %0d: %s", SEED, cycle, text);
  endfunction

  // engine requests
  typedef enum int {
    R_QUEUED,
    R_FLIGHT,
    R_PARKED,
    R_WAITING,
    R_DONE
  } req_phase_e;

  typedef struct {
    bk_pipe_op_t op;
    req_phase_e phase;
    logic [BK_SECTORS-1:0] remaining;
  } request_t;

  request_t requests[int];
  int next_rid;
  int by_port_id[BK_PORTS][64];
  int queue[BK_PORTS][BK_PIPES][$];
  logic [63:0] ids_busy[BK_PORTS];

  // line state as the tag pipe keeps it
  typedef struct {
    logic [BK_LINE_W-1:0] line;
    logic [BK_SECTORS-1:0][1:0] state;
    logic [BK_SECTORS-1:0] pending;
    logic active;
    logic device;
  } way_t;

  way_t ways[SETS][WAYS];

  // expected mshr entries, per set and way
  typedef struct {
    logic active;
    logic [BK_LINE_W-1:0] line;
    logic device;
    int txn;
    logic wait_capture;
    int victim;
    logic captured;
    logic [BK_SECTORS-1:0] pending;
    logic [BK_SECTORS-1:0] requested;
    logic [BK_SECTORS-1:0] booked;
    logic [BK_SECTORS-1:0] deferred;
    logic [BK_SECTORS-1:0] owed;
    logic [BK_SECTORS-1:0] excl;
    int owed_cycle[BK_SECTORS];
    int kind[BK_SECTORS];
    bk_target_t target[BK_SECTORS];
    int target_rid[BK_SECTORS];
    bk_target_t deferred_target[BK_SECTORS];
    int deferred_rid[BK_SECTORS];
    // freed at the booking of its last fill, the line stays active until that install
    logic released;
    // last cycle of an install or a deferred primary, which the entry table sees a cycle later
    int touched_at;
  } entry_t;

  entry_t entries[SETS][WAYS];
  int valid_from[SETS][WAYS];
  int valid_until[SETS][WAYS];

  // wait buffers as the bench sees them, oldest first
  typedef struct {
    int rid;
    bk_pipe_op_t op;
    bk_wait_e reason;
    logic flight;
    int index;
    int parked_at;
    int sector_event;
    int victim_event;
    int ways_event;
    // releases of its set while it was its buffer's oldest way waiter of that set
    int ways_turns;
    int woken_at;
    int ready_since;
    logic [BK_SECTORS-1:0] failed;
  } parked_t;

  parked_t buffers[BK_PIPES][BK_PORTS][$];

  // victims and flips
  typedef struct {
    logic busy;
    logic [BK_LINE_W-1:0] line;
    logic [BK_SECTORS-1:0] held;
    int done_at;
    int free_at;
    logic done_sent;
  } victim_t;

  victim_t victims[VICTIMS];
  logic [BK_PIPES-1:0] vb_free_next;
  int flip_until;
  int flip_next;

  // pipes
  typedef struct {
    logic valid;
    int rid;
    logic primary;
    int key;
    int sector;
    bk_pipe_op_t op;
    // a device fill of the op's line was in flight when the op was in T1
    logic filling;
  } stage_t;

  stage_t t1[BK_PIPES];
  stage_t t2[BK_PIPES];
  logic [BK_PIPES-1:0] t3_miss_valid;
  bk_miss_t t3_miss[BK_PIPES];
  logic [BK_PIPES-1:0] t3_park_valid;
  bk_park_t t3_park[BK_PIPES];
  int t3_rid[BK_PIPES];
  logic [BK_PIPES-1:0] n3_miss_valid;
  bk_miss_t n3_miss[BK_PIPES];
  logic [BK_PIPES-1:0] n3_park_valid;
  bk_park_t n3_park[BK_PIPES];
  int n3_rid[BK_PIPES];
  logic busy_expect;
  logic room_q;
  int free_seen;
  int waiters_seen;
  stage_t primary_t3[BK_PIPES][3];
  logic [BK_PIPES-1:0] primary_done_valid;
  logic [BK_LINE_W-1:0] primary_done_line[BK_PIPES];
  logic [BK_SECTORS-1:0] primary_done_mask[BK_PIPES];

  // host and memory
  typedef struct {
    int due;
    bk_fill_t fill;
    logic host;
    logic bogus;
  } grant_t;

  grant_t grants[$];
  grant_t host_out[$];
  grant_t mem_out[$];
  logic host_busy;
  logic mem_busy;

  typedef struct {
    bk_err_e code;
    logic [BK_ADDR_W-1:0] addr;
  } expect_err_t;

  expect_err_t expect_errs[$];

  // fill passes waiting for their install
  typedef struct {
    int due;
    int pipe;
    bk_install_t install;
    int key;
    int sector;
    logic deferred;
  } expect_install_t;

  expect_install_t expect_installs[$];

  logic [BK_PORTS-1:0] credit;
  logic phase_slow;

  // counts for the end check
  int count_requests;
  int count_fills;
  int count_deferred;
  int count_primaries;
  int count_acks;
  int count_releases;
  int count_parks[6];
  int count_replays;
  int count_error_grants;
  int count_failed_waits;
  int count_admit_waiting;
  int count_failed_done;
  logic [BK_PIPES-1:0] last_install_valid;
  bk_install_t last_install[BK_PIPES];
  int count_bogus;
  int host_fills_ok;
  int host_fill_events;
  int count_capture_waits;
  int count_order_checks;
  int count_ways_queued;
  int count_bounces;
  int count_races;
  int count_splits;
  int count_fill_releases;
  int count_filling;
  int count_early_releases;

  function automatic int key_of(input int set, input int way);
    return set * WAYS + way;
  endfunction

  function automatic int set_of_line(input logic [BK_LINE_W-1:0] line);
    return int'(line[SET_BITS-1:0]);
  endfunction

  function automatic int pipe_of_line(input logic [BK_LINE_W-1:0] line);
    return int'(line[0]);
  endfunction

  function automatic logic device_page(input logic [BK_LINE_W-1:0] line);
    return line[SET_BITS+1] ^ line[SET_BITS];
  endfunction

  function automatic logic [BK_SECTORS-1:0] in_state(input logic [BK_SECTORS-1:0][1:0] states,
                                                     input bk_state_e state);
    logic [BK_SECTORS-1:0] result;
    for (int s = 0; s < BK_SECTORS; s++) result[s] = states[s] == state;
    return result;
  endfunction

  function automatic int find_way(input logic [BK_LINE_W-1:0] line);
    int set;
    set = set_of_line(line);
    for (int w = 0; w < WAYS; w++) begin
      if (ways[set][w].line == line && (ways[set][w].active || ways[set][w].state != '0)) return w;
    end
    return -1;
  endfunction

  function automatic int entry_by_txn(input int txn);
    for (int s = 0; s < SETS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        if (entries[s][w].active && !entries[s][w].released && entries[s][w].txn == txn) return key_of(s, w);
      end
    end
    return -1;
  endfunction

  function automatic int entry_by_line(input logic [BK_LINE_W-1:0] line);
    for (int s = 0; s < SETS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        if (entries[s][w].active && !entries[s][w].released && entries[s][w].line == line) return key_of(s, w);
      end
    end
    return -1;
  endfunction

  // new engine requests
  function automatic void new_request(input int port);
    bk_pipe_op_t op;
    int id;
    int first;
    int last;
    logic [BK_LINE_W-1:0] line;
    id = -1;
    for (int k = 0; k < 64; k++) begin
      if (!ids_busy[port][k]) begin
        id = k;
        break;
      end
    end
    if (id < 0) return;
    line = '0;
    line[SET_BITS-1:0] = SET_BITS'(rnd(USED_SETS));
    line[SET_BITS+:8] = 8'(rnd(TAGS));
    first = rnd(4);
    last = first + rnd(4 - first);
    if (chance(60)) last = first;
    op = '0;
    op.kind = BK_KIND_REQ;
    op.port = 2'(port);
    op.eng_id = BK_ENG_ID_W'(id);
    op.eng_op = chance(50) ? BK_OP_READ : (chance(50) ? BK_OP_WRITE : BK_OP_ADD_INT32);
    op.line = line;
    for (int s = first; s <= last; s++) op.mask[s] = 1'b1;
    op.sdb_slot = BK_SDB_W'(rnd(CFG.sdb_slots));
    requests[next_rid] = '{op: op, phase: R_QUEUED, remaining: op.mask};
    by_port_id[port][id] = next_rid;
    ids_busy[port][id] = 1'b1;
    queue[port][pipe_of_line(line)].push_back(next_rid);
    next_rid++;
  endfunction

  function automatic void complete_sector(input int rid, input int sector);
    if (!requests.exists(rid)) begin
      fail($sformatf("completion for unknown request %0d", rid));
      return;
    end
    if (!requests[rid].remaining[sector])
      fail($sformatf("sector %0d of request %0d completed twice", sector, rid));
    requests[rid].remaining[sector] = 1'b0;
    if (requests[rid].remaining == '0) begin
      ids_busy[requests[rid].op.port][requests[rid].op.eng_id] = 1'b0;
      requests.delete(rid);
    end
  endfunction

  function automatic logic [BK_SECTORS-1:0] open_of(input bk_pipe_op_t op);
    return op.mask & ~op.served;
  endfunction

  // order conflict that the wait buffer must report for an op at T2
  function automatic logic expect_conflict(input int pipe, input bk_pipe_op_t op, input int rid);
    logic found;
    found = 1'b0;
    foreach (buffers[pipe][op.port][i]) begin
      bk_pipe_op_t other;
      if (buffers[pipe][op.port][i].rid == rid) break;
      other = buffers[pipe][op.port][i].op;
      if (t3_park_valid[pipe] && t3_park[pipe].done && t3_rid[pipe] == buffers[pipe][op.port][i].rid)
        continue;
      if (other.line == op.line && (open_of(other) & open_of(op)) != '0) found = 1'b1;
    end
    return found;
  endfunction

  // a way waiter of the op's set in any buffer of the pipe, unless the op replays a way or entry waiter
  function automatic logic expect_ways(input int pipe, input bk_pipe_op_t op, input int rid);
    logic found;
    found = 1'b0;
    foreach (buffers[pipe][op.port][i]) begin
      if (buffers[pipe][op.port][i].rid == rid && buffers[pipe][op.port][i].reason == BK_WAIT_WAYS) begin
        return 1'b0;
      end
    end
    // a way park in T3 of this cycle counts as well
    if (t3_park_valid[pipe] && t3_park[pipe].park && t3_park[pipe].op.kind == BK_KIND_REQ &&
        t3_park[pipe].reason == BK_WAIT_WAYS && set_of_line(t3_park[pipe].op.line) == set_of_line(op.line)) begin
      found = 1'b1;
    end
    for (int q = 0; q < BK_PORTS; q++) begin
      foreach (buffers[pipe][q][i]) begin
        if (t3_park_valid[pipe] && t3_park[pipe].done && t3_rid[pipe] == buffers[pipe][q][i].rid) continue;
        if (buffers[pipe][q][i].reason == BK_WAIT_WAYS &&
            set_of_line(buffers[pipe][q][i].op.line) == set_of_line(op.line)) begin
          found = 1'b1;
        end
      end
    end
    return found;
  endfunction

  // the T2 decision of a request, as the tag pipe takes it
  task automatic decide_request(input int pipe, input stage_t st);
    bk_pipe_op_t op;
    int set;
    int way;
    logic present;
    logic [BK_SECTORS-1:0] valid_sectors;
    logic [BK_SECTORS-1:0] hit_sectors;
    logic [BK_SECTORS-1:0] upgrade_sectors;
    logic [BK_SECTORS-1:0] read_sectors;
    logic is_store;
    logic need_mshr;
    logic need_new;
    logic order;
    logic held;
    int victim_way;
    logic [BK_SECTORS-1:0] victim_dirty;
    int free_victim;
    logic wait_now;
    bk_wait_e reason;
    logic expected;
    logic [BK_SECTORS-1:0] open;
    logic [BK_SECTORS-1:0] held_sectors;
    logic [BK_SECTORS-1:0] blocked;
    logic [BK_SECTORS-1:0] split_hits;
    logic [BK_SECTORS-1:0] split_misses;
    logic split;
    logic [BK_SECTORS-1:0] failed;

    op = requests[st.rid].op;
    set = set_of_line(op.line);
    way = find_way(op.line);
    present = way >= 0;
    valid_sectors = present ? ~in_state(ways[set][way].state, BK_I) : '0;
    is_store = op.eng_op != BK_OP_READ;
    open = open_of(op);
    hit_sectors = is_store ? open & (in_state(ways[set][way].state, BK_E) |
                                     in_state(ways[set][way].state, BK_M)) : open & valid_sectors;
    if (!present) hit_sectors = '0;
    upgrade_sectors = (is_store && present) ? open & in_state(ways[set][way].state, BK_S) : '0;
    read_sectors = open & ~valid_sectors;
    need_mshr = (read_sectors | upgrade_sectors) != '0;
    need_new = need_mshr && !(present && ways[set][way].active);

    // the wait buffer lookup and the forwarded park in T3
    wo_look_valid[pipe] = 1'b1;
    wo_look_op[pipe] = op;
    wo_look_op[pipe].replay = st.op.replay;
    wo_look_op[pipe].wait_idx = st.op.wait_idx;
    #1;
    expected = expect_conflict(pipe, op, st.op.replay ? st.rid : -1);
    count_order_checks++;
    if (wo_conflict[pipe] !== expected) begin
      fail($sformatf("pipe %0d wo_conflict %0b expected %0b for %p", pipe, wo_conflict[pipe], expected, op));
    end
    // this bench's pipe does not queue behind way waiters, it only checks the lookup
    if (wo_ways[pipe] !== expect_ways(pipe, op, st.op.replay ? st.rid : -1)) begin
      fail($sformatf("pipe %0d wo_ways %0b for %p", pipe, wo_ways[pipe], op));
    end
    if (wo_ways[pipe] === 1'b1) count_ways_queued++;
    order = expected || (t3_park_valid[pipe] && t3_park[pipe].park && !t3_park[pipe].op.replay &&
        !st.op.replay && t3_park[pipe].op.port == op.port && t3_park[pipe].op.line == op.line &&
        (open_of(t3_park[pipe].op) & open) != '0);

    // sectors that failed while the replayed op was parked on them complete with ERR in this pass
    failed = '0;
    if (st.op.replay) begin
      foreach (buffers[pipe][op.port][i]) begin
        if (buffers[pipe][op.port][i].rid == st.rid) failed = buffers[pipe][op.port][i].failed & open;
      end
    end
    if (wo_failed[pipe] !== failed) begin
      fail($sformatf("pipe %0d wo_failed %b expected %b for %p", pipe, wo_failed[pipe], failed, op));
    end
    open = open & ~failed;
    hit_sectors = hit_sectors & ~failed;
    upgrade_sectors = upgrade_sectors & ~failed;
    read_sectors = read_sectors & ~failed;
    need_mshr = (read_sectors | upgrade_sectors) != '0;
    need_new = need_mshr && !(present && ways[set][way].active);
    for (int s = 0; s < BK_SECTORS; s++) if (failed[s]) complete_sector(st.rid, s);
    if (failed != '0) count_failed_waits++;

    held_sectors = '0;
    for (int v = 0; v < VICTIMS; v++) begin
      if (victims[v].busy && victims[v].line == op.line) held_sectors = held_sectors | (victims[v].held & open);
    end
    held = held_sectors != '0;

    victim_way   = -1;
    victim_dirty = '0;
    if (!present) begin
      int candidates[$];
      for (int w = 0; w < WAYS; w++) begin
        if (!ways[set][w].active && ways[set][w].state == '0) begin
          victim_way = w;
          break;
        end
      end
      if (victim_way < 0) begin
        for (int w = 0; w < WAYS; w++) if (!ways[set][w].active) candidates.push_back(w);
        if (candidates.size() != 0) victim_way = candidates[rnd(candidates.size())];
      end
      if (victim_way >= 0) victim_dirty = in_state(ways[set][victim_way].state, BK_M);
    end
    free_victim = -1;
    for (int v = 0; v < VICTIMS; v++) begin
      if (!victims[v].busy) begin
        free_victim = v;
        break;
      end
    end

    wait_now = 1'b1;
    reason   = BK_WAIT_SECTOR;
    if (order) reason = BK_WAIT_ORDER;
    else if (present && (ways[set][way].pending & open) != '0) reason = BK_WAIT_SECTOR;
    else if (present && st.filling && need_mshr) reason = BK_WAIT_SECTOR;
    else if (held) reason = BK_WAIT_VICTIM;
    else if (flip_active && op.line[BK_LINE_W-1:4] == flip_page) reason = BK_WAIT_FLIP;
    else if (need_new && !(st.op.replay ? mshr_avail_replay[pipe] : mshr_avail_new[pipe]))
      reason = BK_WAIT_MSHR;
    else if (!present && victim_way < 0) reason = BK_WAIT_WAYS;
    else if (!present && victim_dirty != '0 && free_victim < 0) reason = BK_WAIT_VICTIM;
    else wait_now = 1'b0;

    n3_rid[pipe] = st.rid;
    n3_park[pipe] = '0;
    n3_park[pipe].op = st.op;
    n3_miss[pipe] = '0;
    if (open == '0) begin
      n3_park_valid[pipe] = 1'b1;
      n3_park[pipe].done  = 1'b1;
      count_failed_done++;
      return;
    end
    if (failed != '0) requests[st.rid].op.served = op.served | failed;

    // a waiting request serves the sectors that nothing blocks and parks with the rest
    blocked = open & ((present ? ways[set][way].pending : '0) | held_sectors);
    split_hits = hit_sectors & ~blocked;
    split_misses = (present && ways[set][way].active && !st.filling) ?
        ((read_sectors | upgrade_sectors) & ~blocked) : '0;
    split = wait_now && present && !order && !(flip_active && op.line[BK_LINE_W-1:4] == flip_page) &&
        (split_hits | split_misses) != '0;

    if (wait_now) begin
      n3_park_valid[pipe]  = 1'b1;
      n3_park[pipe].park   = 1'b1;
      n3_park[pipe].reason = reason;
      count_parks[int'(reason)]++;
      n3_park[pipe].op.served = op.served | failed;
      if (!split) return;
      n3_park[pipe].op.served = op.served | failed | split_hits | split_misses;
      requests[st.rid].op.served = n3_park[pipe].op.served;
      hit_sectors = split_hits;
      read_sectors = read_sectors & split_misses;
      upgrade_sectors = upgrade_sectors & split_misses;
      need_mshr = split_misses != '0;
      need_new = 1'b0;
      count_splits++;
    end else begin
      n3_park_valid[pipe] = st.op.replay;
      n3_park[pipe].done  = 1'b1;
    end

    // hits
    for (int s = 0; s < BK_SECTORS; s++) begin
      if (hit_sectors[s]) begin
        if (is_store) ways[set][way].state[s] = BK_M;
        complete_sector(st.rid, s);
      end
    end
    if (!need_mshr) return;

    if (!present) begin
      way = victim_way;
      if (victim_dirty != '0) begin
        victims[free_victim] = '{
            busy: 1'b1,
            line: ways[set][way].line,
            held: victim_dirty,
            done_at: cycle + 2 + rnd(20),
            free_at: 0,
            done_sent: 1'b0
        };
      end
      ways[set][way].line = op.line;
      ways[set][way].state = '0;
      ways[set][way].pending = read_sectors;
      ways[set][way].active = 1'b1;
      ways[set][way].device = device_page(op.line);
    end else begin
      ways[set][way].pending = ways[set][way].pending | read_sectors | upgrade_sectors;
      ways[set][way].active  = 1'b1;
    end
    n3_miss_valid[pipe] = 1'b1;
    n3_miss[pipe].alloc = need_new;
    n3_miss[pipe].set = BK_SET_W'(set);
    n3_miss[pipe].way = BK_WAY_W'(way);
    n3_miss[pipe].line = op.line;
    n3_miss[pipe].device = ways[set][way].device;
    n3_miss[pipe].rd_shared = is_store ? '0 : read_sectors;
    n3_miss[pipe].rd_own = is_store ? read_sectors : '0;
    n3_miss[pipe].upgrade = upgrade_sectors;
    n3_miss[pipe].target.port = op.port;
    n3_miss[pipe].target.eng_id = op.eng_id;
    n3_miss[pipe].target.eng_op = op.eng_op;
    n3_miss[pipe].target.sdb_slot = op.sdb_slot - BK_SDB_W'(bk_nth_sector(op.mask, 2'd0));
    n3_miss[pipe].target_mask = read_sectors | upgrade_sectors;
    n3_miss[pipe].wait_capture = !present && victim_dirty != '0;
    n3_miss[pipe].victim = BK_VICTIM_W'(free_victim < 0 ? 0 : free_victim);
    n3_miss[pipe].primary_replay = st.op.replay;
  endtask

  // expected entry changes for a miss at T3
  task automatic take_miss(input int pipe);
    int set;
    int way;
    bk_miss_t m;
    m = t3_miss[pipe];
    if (trace) $display("[%0d] %0d miss p%0d %p rid %0d", SEED, cycle, pipe, m, t3_rid[pipe]);
    set = int'(m.set);
    way = int'(m.way);
    if (m.alloc) begin
      if (entries[set][way].active) fail("allocation of a line whose entry is active");
      entries[set][way] = '{
          active: 1'b1,
          line: m.line,
          device: m.device,
          txn: -1,
          wait_capture: m.wait_capture,
          victim: int'(m.victim),
          captured: 1'b0,
          pending: '0,
          requested: '0,
          booked: '0,
          deferred: '0,
          owed: '0,
          excl: '0,
          owed_cycle: '{default: 0},
          kind: '{default: 0},
          target: '{default: '0},
          target_rid: '{default: -1},
          deferred_target: '{default: '0},
          deferred_rid: '{default: -1},
          released: 1'b0,
          touched_at: -1
      };
      valid_from[set][way] = cycle + 1;
      valid_until[set][way] = 32'h7fffffff;
      if (m.wait_capture) count_capture_waits++;
    end else if (!entries[set][way].active) begin
      fail("merge into a line without an entry");
    end else if (entries[set][way].released) begin
      fail("merge into an entry released at the booking of its fill");
    end
    for (int s = 0; s < BK_SECTORS; s++) begin
      if (m.target_mask[s]) begin
        if (entries[set][way].pending[s]) fail("merge of a pending sector");
        entries[set][way].pending[s] = 1'b1;
        entries[set][way].requested[s] = 1'b0;
        entries[set][way].booked[s] = 1'b0;
        entries[set][way].kind[s] = m.rd_shared[s] ? 0 : (m.rd_own[s] ? 1 : 2);
        entries[set][way].target[s] = m.target;
        entries[set][way].target[s].sdb_slot = (m.target.sdb_slot + BK_SDB_W'(s)) & SLOT_MASK;
        entries[set][way].target_rid[s] = t3_rid[pipe];
      end
    end
    count_requests++;
  endtask

  // error installs of this cycle and the cycle before fail the sectors that a park with the sector reason
  // leaves open, because the pipe may not have seen them
  function automatic logic [BK_SECTORS-1:0] park_failed(input int pipe, input bk_park_t pk);
    logic [BK_SECTORS-1:0] result;
    result = '0;
    if (pk.reason != BK_WAIT_SECTOR) return result;
    if (install_valid[pipe] && install[pipe].error && install[pipe].line == pk.op.line) result = install[pipe].mask;
    if (last_install_valid[pipe] && last_install[pipe].error && last_install[pipe].line == pk.op.line)
      result = result | last_install[pipe].mask;
    return result & open_of(pk.op);
  endfunction

  // an error install fails the open sectors of every op whose last park was for a sector
  function automatic void note_error_install(input int pipe);
    if (!install_valid[pipe] || !install[pipe].error) return;
    for (int q = 0; q < BK_PORTS; q++) begin
      foreach (buffers[pipe][q][i]) begin
        if (buffers[pipe][q][i].reason == BK_WAIT_SECTOR && buffers[pipe][q][i].op.line == install[pipe].line)
          buffers[pipe][q][i].failed = buffers[pipe][q][i].failed | (install[pipe].mask & open_of(buffers[pipe][q][i].op));
      end
    end
  endfunction

  // wait buffer changes for a park at T3
  task automatic take_park(input int pipe);
    bk_park_t pk;
    int port;
    int found;
    pk   = t3_park[pipe];
    port = int'(pk.op.port);
    if (pk.op.kind == BK_KIND_PRIMARY) return;
    if (pk.park && pk.reason == BK_WAIT_SECTOR && install_valid[pipe] && install[pipe].line == pk.op.line &&
        (install[pipe].mask & open_of(pk.op)) != '0) begin
      count_races++;
      if (trace) $display("[%0d] %0d race rid %0d replay %0b", SEED, cycle, t3_rid[pipe], pk.op.replay);
    end
    if (pk.park && !pk.op.replay) begin
      buffers[pipe][port].push_back('{rid: t3_rid[pipe], op: requests[t3_rid[pipe]].op, reason: pk.reason,
                                    flight: 1'b0, index: -1, parked_at: cycle, sector_event: -1,
                                    victim_event: -1, ways_event: -1, ways_turns: 0, woken_at: -1, ready_since: -1,
                                    failed: park_failed(pipe, pk)});
      requests[t3_rid[pipe]].phase = R_PARKED;
      return;
    end
    found = -1;
    foreach (buffers[pipe][port][i]) if (buffers[pipe][port][i].rid == t3_rid[pipe]) found = i;
    if (found < 0) begin
      fail("replay outcome for an op the bench did not park");
      return;
    end
    if (pk.done) begin
      buffers[pipe][port].delete(found);
      if (requests.exists(t3_rid[pipe])) requests[t3_rid[pipe]].phase = R_WAITING;
    end else begin
      buffers[pipe][port][found].reason = pk.reason;
      buffers[pipe][port][found].op.served = pk.op.served;
      buffers[pipe][port][found].failed = park_failed(pipe, pk);
      buffers[pipe][port][found].flight = 1'b0;
      buffers[pipe][port][found].woken_at = -1;
      buffers[pipe][port][found].ways_turns = 0;
      buffers[pipe][port][found].parked_at = cycle;
      buffers[pipe][port][found].ready_since = -1;
      requests[t3_rid[pipe]].phase = R_PARKED;
    end
  endtask

  // A parked op whose wake-up has happened, with no older op of its line and sectors in front of it, must be
  // replayed within WAKE_LIMIT cycles. The bench's pipe sees every event at once, so only events from
  // the cycle of the park on count.
  task automatic watch_wakeups();
    for (int p = 0; p < BK_PIPES; p++) begin
      for (int q = 0; q < BK_PORTS; q++) begin
        foreach (buffers[p][q][i]) begin
          parked_t b;
          logic sector_now;
          logic victim_now;
          logic ways_now;
          logic blocked;
          b = buffers[p][q][i];
          sector_now = (install_valid[p] && !install[p].hold_pending && install[p].line == b.op.line &&
                        (install[p].mask & open_of(b.op)) != '0) ||
              (install_valid[p] && install[p].mask != '0 && !install[p].error && device_page(install[p].line) &&
               install[p].line == b.op.line &&
               ((install[p].hold_pending ? ~install[p].mask : 4'hf) & open_of(b.op)) != '0) ||
              (primary_done_valid[p] && primary_done_line[p] == b.op.line &&
               (primary_done_mask[p] & open_of(b.op)) != '0);
          victim_now = vb_free[p];
          ways_now = install_valid[p] && install[p].release_line &&
              install[p].set[SET_BITS-1:0] == b.op.line[SET_BITS-1:0];
          if (sector_now) b.sector_event = cycle;
          if (victim_now) b.victim_event = cycle;
          if (ways_now) b.ways_event = cycle;
          // A release wakes the oldest way waiter of its set in one buffer, taking the buffers in turn,
          // so a waiter is surely woken once it has been its buffer's oldest for one release per port.
          if (ways_now && b.reason == BK_WAIT_WAYS && !b.flight && b.parked_at <= cycle) begin
            logic oldest;
            oldest = 1'b1;
            for (int k = 0; k < i; k++) begin
              if (buffers[p][q][k].reason == BK_WAIT_WAYS &&
                  buffers[p][q][k].op.line[SET_BITS-1:0] == b.op.line[SET_BITS-1:0]) begin
                oldest = 1'b0;
              end
            end
            if (oldest) b.ways_turns++;
          end
          if (!b.flight && b.woken_at < 0) begin
            unique case (b.reason)
              BK_WAIT_SECTOR: if (b.sector_event >= b.parked_at) b.woken_at = cycle;
              BK_WAIT_VICTIM: if (b.victim_event >= b.parked_at) b.woken_at = cycle;
              BK_WAIT_WAYS: if (b.ways_turns >= BK_PORTS) b.woken_at = cycle;
              BK_WAIT_FLIP: if (!flip_active) b.woken_at = cycle;
              BK_WAIT_ORDER: b.woken_at = cycle;
              default: ;
            endcase
          end
          blocked = 1'b0;
          for (int k = 0; k < i; k++) begin
            if (buffers[p][q][k].op.line == b.op.line && (open_of(buffers[p][q][k].op) & open_of(b.op)) != '0) begin
              blocked = 1'b1;
            end
          end
          if (b.flight || b.woken_at < 0 || blocked) b.ready_since = -1;
          else if (b.ready_since < 0) b.ready_since = cycle;
          if (b.ready_since >= 0 && cycle - b.ready_since == WAKE_LIMIT) begin
            fail($sformatf(
                 "op %p parked for %s not replayed %0d cycles after its wake-up",
                 b.op,
                 b.reason.name(),
                 WAKE_LIMIT
                 ));
          end
          buffers[p][q][i] = b;
        end
      end
    end
  endtask

  // a grant for a requested sector, some time later, in any order
  task automatic schedule_grants(input int key, input logic [BK_SECTORS-1:0] mask, input int op,
                                 input logic host);
    int set;
    int way;
    set = key / WAYS;
    way = key % WAYS;
    for (int s = 0; s < BK_SECTORS; s++) begin
      if (mask[s]) begin
        grant_t g;
        g.due = cycle + 2 + (phase_slow ? 100 + rnd(200) : rnd(40));
        g.host = host;
        g.bogus = 1'b0;
        g.fill = '0;
        g.fill.txn = BK_MSHR_W'(entries[set][way].txn);
        g.fill.sector = 2'(s);
        g.fill.status = chance(4) ? BK_STATUS_ERR : BK_STATUS_OK;
        // every grant here answers one sector, so it is its own message
        g.fill.last = 1'b1;
        g.fill.data = {16{$urandom}};
        if (!host) begin
          g.fill.has_data = g.fill.status == BK_STATUS_OK;
          g.fill.excl = 1'b1;
        end else if (g.fill.status == BK_STATUS_ERR) begin
          g.fill.has_data = 1'b0;
          g.fill.excl = 1'b0;
        end else if (op == 2) begin
          g.fill.has_data = chance(30);
          g.fill.excl = 1'b1;
        end else begin
          g.fill.has_data = 1'b1;
          g.fill.excl = (op == 1) || chance(30);
        end
        entries[set][way].excl[s] = g.fill.excl;
        grants.push_back(g);
      end
    end
  endtask

  // a request message leaves the mshr file
  task automatic take_request(input logic host, input int txn, input logic [BK_LINE_W-1:0] line,
                              input logic [BK_SECTORS-1:0] mask, input int op);
    int key;
    int set;
    int way;
    key = entry_by_line(line);
    if (trace)
      $display(
          "[%0d] %0d request host %0b txn %0d line %h mask %b op %0d", SEED, cycle, host, txn, line, mask, op
      );
    if (key < 0) begin
      fail($sformatf("request for line %h without an entry", line));
      return;
    end
    set = key / WAYS;
    way = key % WAYS;
    if (entries[set][way].device == host) fail("request on the wrong channel for the line's bias");
    if (mask == '0) fail("request with an empty mask");
    if (entries[set][way].wait_capture && !entries[set][way].captured) fail("request before the capture");
    if (entries[set][way].txn < 0) begin
      if (entry_by_txn(txn) >= 0) fail($sformatf("txn %0d used by two entries", txn));
      entries[set][way].txn = txn;
    end else if (entries[set][way].txn != txn) begin
      fail($sformatf("txn %0d, entry has %0d", txn, entries[set][way].txn));
    end
    for (int s = 0; s < BK_SECTORS; s++) begin
      if (mask[s]) begin
        if (entries[set][way].owed[s])
          fail($sformatf("request for sector %0d before its last acknowledge", s));
        if (!entries[set][way].pending[s] || entries[set][way].requested[s]) begin
          fail($sformatf("request for sector %0d that is not missing", s));
        end
        if (host && entries[set][way].kind[s] != op) begin
          fail($sformatf("request kind %0d for sector %0d, expected %0d", op, s, entries[set][way].kind[s]));
        end
        entries[set][way].requested[s] = 1'b1;
      end
    end
    schedule_grants(key, mask, op, host);
  endtask

  // a fill pass booked
  task automatic take_fill_pass();
    int key;
    int set;
    int way;
    int s;
    bk_fill_cmd_t c;
    logic store;
    logic complete;
    expect_install_t e;
    c = fill_cmd;
    if (trace)
      $display(
          "[%0d] %0d fill set %0d way %0d sector %0d complete %0b status %0d",
          SEED,
          cycle,
          c.set,
          c.way,
          c.sector,
          c.complete,
          c.status
      );
    set = int'(c.set);
    way = int'(c.way);
    s   = int'(c.sector);
    count_fills++;
    if (!entries[set][way].active) begin
      fail("fill pass for a line without an entry");
      return;
    end
    if (!entries[set][way].requested[s] || entries[set][way].booked[s])
      fail("fill pass for a sector not waiting");
    entries[set][way].booked[s] = 1'b1;
    if (c.target !== entries[set][way].target[s])
      fail($sformatf("fill target %p expected %p", c.target, entries[set][way].target[s]));
    if (fill_book.target !== c.target || fill_book.bank != c.sector)
      fail("booking differs from the fill pass");
    if (!fill_book.need_ret) fail("booking without return for a sector with a primary");
    store = c.target.eng_op != BK_OP_READ;
    if (fill_book.need_sdb != store) fail("need_sdb wrong");
    if (fill_book.need_read != (store && c.status == BK_STATUS_OK && !c.has_data)) fail("need_read wrong");
    complete = fill_ret_ok;
    if (c.complete !== complete || c.ret !== complete) fail("fill complete or ret wrong");
    if (c.status == BK_STATUS_ERR && !complete) fail("error fill passed without a return slot");
    e.due = cycle + BK_FILL_WR_OFS;
    e.pipe = pipe_of_line(entries[set][way].line);
    e.install = '0;
    e.install.set = BK_SET_W'(set);
    e.install.way = BK_WAY_W'(way);
    e.install.line = entries[set][way].line;
    e.install.mask = 4'(1) << s;
    e.install.hold_pending = !complete;
    e.install.error = c.status == BK_STATUS_ERR;
    if (c.status == BK_STATUS_ERR) e.install.state = BK_I;
    else if (complete && store) e.install.state = BK_M;
    else e.install.state = entries[set][way].excl[s] ? BK_E : BK_S;
    e.key = key_of(set, way);
    e.sector = s;
    e.deferred = !complete;
    expect_installs.push_back(e);
    // a device entry whose booked sector completes in the pass and is all it has left is freed now
    if (entries[set][way].device && complete && c.status == BK_STATUS_OK &&
        entries[set][way].pending == (BK_SECTORS'(1) << s) && entries[set][way].deferred == '0 &&
        entries[set][way].owed == '0 && entries[set][way].touched_at != cycle) begin
      entries[set][way].released = 1'b1;
      valid_until[set][way] = cycle + 1;
      count_early_releases++;
      // the admission of the next cycle already counts this entry as free
      free_seen++;
      room_q = free_seen > waiters_seen + BK_PIPES;
    end
    if (complete) begin
      complete_sector(entries[set][way].target_rid[s], s);
    end else begin
      count_deferred++;
    end
  endtask

  // installs and releases from the mshr file
  task automatic take_install(input int pipe);
    bk_install_t in;
    int set;
    int way;
    in = install[pipe];
    if (trace) $display("[%0d] %0d install p%0d %p", SEED, cycle, pipe, in);
    set = int'(in.set);
    way = int'(in.way);
    if (in.set[0] != 1'(pipe)) fail("install on the wrong pipe");
    if (in.mask != '0) begin
      int found;
      found = -1;
      foreach (expect_installs[i]) begin
        if (expect_installs[i].due == cycle && expect_installs[i].pipe == pipe) found = i;
      end
      if (found < 0) begin
        fail($sformatf("install %p not expected now", in));
        return;
      end
      // the last fill of a device entry may carry the release, which the checks below judge
      begin
        bk_install_t want;
        want = expect_installs[found].install;
        want.release_line = entries[set][way].released || (in.release_line && entries[set][way].device);
        if (in !== want) fail($sformatf("install %p expected %p", in, want));
        if (in.release_line) count_fill_releases++;
      end
      if ((ways[set][way].pending & in.mask) != in.mask) fail("install of a sector that is not pending");
      entries[set][way].touched_at = cycle;
      for (int s = 0; s < BK_SECTORS; s++) begin
        if (in.mask[s]) begin
          ways[set][way].state[s] = in.state;
          if (!in.hold_pending) ways[set][way].pending[s] = 1'b0;
          entries[set][way].pending[s]   = 1'b0;
          entries[set][way].requested[s] = 1'b0;
          if (expect_installs[found].deferred) begin
            entries[set][way].deferred[s] = 1'b1;
            entries[set][way].deferred_target[s] = entries[set][way].target[s];
            entries[set][way].deferred_rid[s] = entries[set][way].target_rid[s];
          end else if (!entries[set][way].device) begin
            entries[set][way].owed[s] = 1'b1;
            entries[set][way].owed_cycle[s] = cycle;
          end
        end
      end
      expect_installs.delete(found);
    end else if (!in.release_line) begin
      // a release that meets a merge of its line is withdrawn, and only then is nothing installed
      if (!(t3_miss_valid[pipe] && !t3_miss[pipe].alloc && t3_miss[pipe].set == in.set &&
            t3_miss[pipe].way == in.way)) begin
        fail("install of nothing");
      end
    end
    if (in.release_line) begin
      if (!entries[set][way].active) fail("release of a line without an entry");
      if (entries[set][way].pending != '0 || entries[set][way].deferred != '0 ||
          entries[set][way].owed != '0) begin
        fail($sformatf(
             "release with work left: pending %b deferred %b owed %b",
             entries[set][way].pending,
             entries[set][way].deferred,
             entries[set][way].owed
             ));
      end
      if (t3_miss_valid[pipe] && !t3_miss[pipe].alloc && t3_miss[pipe].set == in.set &&
          t3_miss[pipe].way == in.way) begin
        fail("release in the cycle of a merge into the line");
      end
      entries[set][way].active = 1'b0;
      ways[set][way].active = 1'b0;
      if (!entries[set][way].released) valid_until[set][way] = cycle + 1;
      entries[set][way].released = 1'b0;
      count_releases++;
    end
  endtask

  // the host and memory side
  task automatic drive_fills();
    if (hfill_valid && hfill_ready) host_out.pop_front();
    if (mfill_valid && mfill_ready) mem_out.pop_front();

    for (int i = 0; i < grants.size(); i++) begin
      if (grants[i].due <= cycle) begin
        if (grants[i].host) host_out.push_back(grants[i]);
        else mem_out.push_back(grants[i]);
        if (grants[i].host && grants[i].fill.status == BK_STATUS_OK) host_fills_ok++;
        if (grants[i].host && grants[i].fill.status == BK_STATUS_ERR) begin
          int key;
          key = entry_by_txn(int'(grants[i].fill.txn));
          expect_errs.push_back('{code: BK_ERR_GRANT_STATUS, addr: {entries[key/WAYS][key%WAYS].line, 8'h00}
                                });
          count_error_grants++;
        end
        grants.delete(i);
        break;
      end
    end

    // unexpected grants: an index no entry can have, or a sector whose fill has passed
    if (!phase_slow && chance(1) && host_out.size() < 2) begin
      grant_t g;
      g.due = cycle;
      g.host = 1'b1;
      g.bogus = 1'b1;
      g.fill = '0;
      g.fill.status = BK_STATUS_OK;
      g.fill.has_data = 1'b1;
      g.fill.sector = 2'(rnd(4));
      g.fill.last = 1'b1;
      g.fill.txn = BK_MSHR_W'(CFG.mshrs + rnd(128 - CFG.mshrs));
      if (CFG.mshrs < 128) begin
        host_out.push_back(g);
        expect_errs.push_back('{code: BK_ERR_GRANT_IDLE, addr: '0});
        count_bogus++;
      end
    end
    if (!phase_slow && chance(10) && host_out.size() < 2) begin
      for (int k = 0; k < SETS * WAYS; k++) begin
        int set;
        int way;
        set = k / WAYS;
        way = k % WAYS;
        if (entries[set][way].active && !entries[set][way].device && entries[set][way].txn >= 0 &&
            (entries[set][way].booked & entries[set][way].pending) != '0) begin
          grant_t g;
          g.due = cycle;
          g.host = 1'b1;
          g.bogus = 1'b1;
          g.fill = '0;
          g.fill.txn = BK_MSHR_W'(entries[set][way].txn);
          g.fill.sector = bk_nth_sector(entries[set][way].booked & entries[set][way].pending, 2'd0);
          g.fill.has_data = 1'b1;
          g.fill.last = 1'b1;
          host_out.push_back(g);
          expect_errs.push_back('{code: BK_ERR_GRANT_SECTOR, addr: {entries[set][way].line, 8'h00}});
          count_bogus++;
          break;
        end
      end
    end

    hfill_valid = host_out.size() != 0;
    hfill = hfill_valid ? host_out[0].fill : '0;
    mfill_valid = mem_out.size() != 0;
    mfill = mfill_valid ? mem_out[0].fill : '0;
  endtask

  // victims: capture done after a while, then the entry frees
  task automatic drive_victims();
    cap_done_valid = 1'b0;
    cap_done_victim = '0;
    vb_free = vb_free_next;
    vb_free_next = '0;
    for (int v = 0; v < VICTIMS; v++) begin
      if (victims[v].busy && !victims[v].done_sent && victims[v].done_at <= cycle && !cap_done_valid) begin
        cap_done_valid = 1'b1;
        cap_done_victim = BK_VICTIM_W'(v);
        victims[v].done_sent = 1'b1;
        victims[v].free_at = cycle + 1 + rnd(30);
        for (int s = 0; s < SETS; s++) begin
          for (int w = 0; w < WAYS; w++) begin
            if (entries[s][w].active && entries[s][w].wait_capture && entries[s][w].victim == v) begin
              entries[s][w].captured = 1'b1;
            end
          end
        end
      end else if (victims[v].busy && victims[v].done_sent && victims[v].free_at <= cycle) begin
        victims[v].busy = 1'b0;
        vb_free_next = '1;
      end
    end
  endtask

  // the arbiter: replays first, new requests when the wait buffer has room
  task automatic arbitrate(input int pipe);
    int order[$];
    stage_t pick;
    pick = '{valid: 1'b0, rid: -1, primary: 1'b0, key: -1, sector: 0, op: '0, filling: 1'b0};
    rep_grant[pipe] = '0;
    if (chance(10)) begin
      t1[pipe] = pick;
      return;
    end
    for (int q = 0; q < BK_PORTS; q++) order.push_back((q + int'(rnd(4))) % BK_PORTS);
    foreach (order[i]) begin
      int q;
      q = order[i];
      if (!pick.valid && rep_valid[pipe][q] && chance(70)) begin
        bk_pipe_op_t op;
        op = rep_op[pipe][q];
        rep_grant[pipe][q] = 1'b1;
        pick.valid = 1'b1;
        pick.op = op;
        if (op.kind == BK_KIND_PRIMARY) begin
          int key;
          key = entry_by_txn(int'(op.mshr));
          pick.primary = 1'b1;
          pick.key = key;
          pick.sector = int'(bk_nth_sector(op.mask, 2'd0));
          count_primaries++;
          if (key < 0 || !entries[key/WAYS][key%WAYS].deferred[pick.sector]) begin
            fail($sformatf("primary replay %p with nothing deferred", op));
          end else begin
            bk_target_t t;
            t = entries[key/WAYS][key%WAYS].deferred_target[pick.sector];
            if (op.replay !== 1'b1 || op.port != t.port || op.eng_id != t.eng_id || op.eng_op != t.eng_op ||
                op.sdb_slot != t.sdb_slot || op.line != entries[key/WAYS][key%WAYS].line ||
                $countones(
                    op.mask
                ) != 1 || int'(op.port) != q) begin
              fail($sformatf("primary replay %p does not match its target %p", op, t));
            end
          end
        end else begin
          int rid;
          int found;
          rid   = by_port_id[q][op.eng_id];
          found = -1;
          foreach (buffers[pipe][q][k]) if (buffers[pipe][q][k].rid == rid) found = k;
          count_replays++;
          if (found < 0) begin
            fail($sformatf("replay %p of an op that is not parked", op));
          end else begin
            bk_pipe_op_t mine;
            mine = buffers[pipe][q][found].op;
            mine.replay = 1'b1;
            mine.wait_idx = op.wait_idx;
            if (op !== mine) fail($sformatf("replay %p differs from the parked op %p", op, mine));
            if (buffers[pipe][q][found].flight) fail("replay of an op in flight");
            if (buffers[pipe][q][found].index >= 0 &&
                buffers[pipe][q][found].index != int'(op.wait_idx)) begin
              fail("replay wait_idx changed");
            end
            for (int k = 0; k < found; k++) begin
              bk_pipe_op_t older;
              older = buffers[pipe][q][k].op;
              if (older.line == op.line && (open_of(older) & open_of(op)) != '0)
                fail("replay overtakes an older op of its line");
            end
            if (trace)
              $display(
                  "[%0d] %0d replay rid %0d reason %s",
                  SEED,
                  cycle,
                  rid,
                  buffers[pipe][q][found].reason.name()
              );
            buffers[pipe][q][found].flight = 1'b1;
            buffers[pipe][q][found].index  = int'(op.wait_idx);
            if (requests.exists(rid)) requests[rid].phase = R_FLIGHT;
            pick.rid = rid;
          end
        end
      end
    end

    if (!pick.valid) begin
      foreach (order[i]) begin
        int q;
        int inflight;
        q = order[i];
        if (pick.valid || queue[q][pipe].size() == 0) continue;
        inflight = 0;
        if (park_valid[pipe] && park[pipe].park && !park[pipe].op.replay && park[pipe].op.port == 2'(q))
          inflight++;
        if (t2[pipe].valid && !t2[pipe].primary && !t2[pipe].op.replay && t2[pipe].op.port == 2'(q))
          inflight++;
        if (t3_park_valid[pipe] && t3_park[pipe].park && !t3_park[pipe].op.replay &&
            t3_park[pipe].op.port == 2'(q)) begin
          inflight++;
        end
        if (int'(wait_free[pipe][q]) > inflight) begin
          pick.valid = 1'b1;
          pick.rid = queue[q][pipe].pop_front();
          pick.op = requests[pick.rid].op;
          requests[pick.rid].phase = R_FLIGHT;
        end
      end
    end
    t1[pipe] = pick;
  endtask

  // one cycle of the bench, driven between clock edges
  task automatic step();
    cycle++;

    // T3 of the ops decided last cycle
    for (int p = 0; p < BK_PIPES; p++) begin
      miss_valid[p] = t3_miss_valid[p];
      miss[p] = t3_miss[p];
      park_valid[p] = t3_park_valid[p];
      park[p] = t3_park[p];
    end
    #1;

    // outputs of the mshr file in this cycle
    if (evt.fills_host > 1) fail("more than one host fill counted in a cycle");
    host_fill_events += int'(evt.fills_host);
    begin
      bk_evt_t others;
      others = evt;
      others.fills_host = '0;
      if (others !== '0) fail("event other than a host fill");
    end
    for (int p = 0; p < BK_PIPES; p++) begin
      for (int q = 0; q < BK_PORTS; q++) begin
        if (int'(wait_free[p][q]) != DEPTH - buffers[p][q].size()) begin
          fail($sformatf(
               "wait_free[%0d][%0d] %0d, bench has %0d parked", p, q, wait_free[p][q], buffers[p][q].size()));
        end
      end
      if (install_valid[p]) take_install(p);
      note_error_install(p);
    end
    foreach (expect_installs[i]) if (expect_installs[i].due < cycle) fail("install missing");

    // deferred primaries reach T3
    for (int p = 0; p < BK_PIPES; p++) begin
      primary_done_valid[p] = primary_t3[p][0].valid;
      primary_done_line[p]  = primary_t3[p][0].op.line;
      primary_done_mask[p]  = primary_t3[p][0].op.mask;
      if (primary_t3[p][0].valid) begin
        int key;
        int s;
        key = primary_t3[p][0].key;
        s   = primary_t3[p][0].sector;
        if (key >= 0) begin
          entries[key/WAYS][key%WAYS].deferred[s] = 1'b0;
          entries[key/WAYS][key%WAYS].touched_at = cycle;
          complete_sector(entries[key/WAYS][key%WAYS].deferred_rid[s], s);
          if (!entries[key/WAYS][key%WAYS].device) begin
            entries[key/WAYS][key%WAYS].owed[s] = 1'b1;
            entries[key/WAYS][key%WAYS].owed_cycle[s] = cycle;
          end
        end
      end
      primary_t3[p][0] = '{valid: 1'b0, rid: -1, primary: 1'b0, key: -1, sector: 0, op: '0, filling: 1'b0};
    end

    drive_victims();
    if (cycle >= flip_next && !flip_active) begin
      logic [BK_LINE_W-1:0] line;
      line = '0;
      line[SET_BITS+:8] = 8'(rnd(TAGS));
      flip_active = 1'b1;
      flip_page = line[BK_LINE_W-1:4];
      flip_until = cycle + 50 + rnd(200);
    end else if (flip_active && cycle >= flip_until) begin
      flip_active = 1'b0;
      flip_next   = cycle + 200 + rnd(1000);
    end
    drive_fills();
    own_ready = chance(80);
    mrd_ready = chance(80);
    // acknowledges wait while an unexpected grant is on its way, so its entry cannot retire and take new
    // requests
    ack_ready = chance(80);
    foreach (expect_errs[i]) if (expect_errs[i].code == BK_ERR_GRANT_SECTOR) ack_ready = 1'b0;
    for (int q = 0; q < BK_PORTS; q++) if (chance(2)) credit[q] = !credit[q];

    #1;
    fill_book_ready = fill_book_valid && chance(70);
    fill_ret_ok = fill_book_valid && fill_book_ready && fill_book.need_ret && credit[fill_book.target.port];

    // T2 decisions see the bench's buffers without this cycle's parks, as the wait buffers do; every
    // request in T2 is looked up, as the tag pipe does
    for (int p = 0; p < BK_PIPES; p++) begin
      wo_look_valid[p] = t2[p].valid && (t2[p].op.kind == BK_KIND_REQ);
      wo_look_op[p] = t2[p].op;
      n3_miss_valid[p] = 1'b0;
      n3_park_valid[p] = 1'b0;
      n3_rid[p] = -1;
      if (t3_miss_valid[p]) take_miss(p);
    end
    for (int p = 0; p < BK_PIPES; p++) begin
      if (t2[p].valid && t2[p].primary) begin
        int set;
        int way;
        int key;
        key = t2[p].key;
        if (key >= 0) begin
          set = key / WAYS;
          way = key % WAYS;
          if (ways[set][way].line != t2[p].op.line || ways[set][way].state[t2[p].sector] == BK_I) begin
            fail("deferred primary finds its sector invalid");
          end else begin
            if (t2[p].op.eng_op != BK_OP_READ) ways[set][way].state[t2[p].sector] = BK_M;
            ways[set][way].pending[t2[p].sector] = 1'b0;
          end
        end
        primary_t3[p][0] = t2[p];
        n3_park_valid[p] = 1'b1;
        n3_park[p] = '0;
        n3_park[p].done = 1'b1;
        n3_park[p].op = t2[p].op;
      end else if (t2[p].valid && requests.exists(t2[p].rid)) begin
        decide_request(p, t2[p]);
      end
    end
    // new misses get an entry only while more are free than requests wait for one, less one per pipe
    for (int p = 0; p < BK_PIPES; p++) begin
      if (mshr_avail_new[p] !== (mshr_avail_replay[p] && room_q)) begin
        fail($sformatf(
             "pipe %0d mshr_avail_new %0b with avail_replay %0b, %0d entries free and %0d requests waiting",
             p,
             mshr_avail_new[p],
             mshr_avail_replay[p],
             free_seen,
             waiters_seen
             ));
      end
    end
    waiters_seen = 0;
    for (int p = 0; p < BK_PIPES; p++) begin
      for (int q = 0; q < BK_PORTS; q++) begin
        foreach (buffers[p][q][i]) if (buffers[p][q][i].reason == BK_WAIT_MSHR) waiters_seen++;
      end
    end
    free_seen = CFG.mshrs;
    for (int s = 0; s < SETS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        if (valid_from[s][w] <= cycle + 1 && valid_until[s][w] > cycle + 1) free_seen--;
      end
    end
    room_q = free_seen > waiters_seen + BK_PIPES;
    if (room_q && waiters_seen != 0) count_admit_waiting++;
    for (int p = 0; p < BK_PIPES; p++) begin
      if (t3_park_valid[p]) take_park(p);
      last_install_valid[p] = install_valid[p];
      last_install[p] = install[p];
      t3_miss_valid[p] = n3_miss_valid[p];
      t3_miss[p] = n3_miss[p];
      t3_park_valid[p] = n3_park_valid[p];
      t3_park[p] = n3_park[p];
      t3_rid[p] = n3_rid[p];
    end
    watch_wakeups();

    // picks of this cycle; the op in T1 notes the device fills in flight of its line
    for (int p = 0; p < BK_PIPES; p++) begin
      t1[p].filling = 1'b0;
      for (int k = 0; k < BK_FILL_FLIGHT; k++) begin
        if (fit_valid[k] === 1'b1 && fit_line[k] == t1[p].op.line) t1[p].filling = 1'b1;
      end
      if (t1[p].valid && t1[p].filling) count_filling++;
      t2[p] = t1[p];
      arbitrate(p);
      // the op picked last cycle is in T1 now, and is looked up in the wait buffers a cycle ahead of its T2
      wo_t1_valid[p] = t2[p].valid;
      wo_t1_op[p] = t2[p].op;
    end
    #1;

    // handshakes of this cycle
    if (own_valid && own_ready) take_request(1'b1, int'(own.txn), own.line, own.mask, int'(own.op));
    if (mrd_valid && mrd_ready) take_request(1'b0, int'(mrd.txn), mrd.line, mrd.mask, 0);
    if (fill_valid) take_fill_pass();
    if (fill_book_valid && fill_book_ready && fill_cmd.status == BK_STATUS_ERR && !fill_ret_ok)
      count_bounces++;
    if (fill_valid && !(fill_book_valid && fill_book_ready)) fail("fill pass without a booking");
    if (ack_valid && ack_ready) begin
      int key;
      key = entry_by_txn(int'(ack.txn));
      count_acks++;
      if (key < 0) begin
        fail($sformatf("acknowledge of txn %0d without an entry", ack.txn));
      end else begin
        for (int s = 0; s < BK_SECTORS; s++) begin
          if (ack.mask[s]) begin
            if (!entries[key/WAYS][key%WAYS].owed[s] ||
                entries[key/WAYS][key%WAYS].owed_cycle[s] >= cycle) begin
              fail($sformatf("acknowledge of txn %0d sector %0d not owed", ack.txn, s));
            end
            entries[key/WAYS][key%WAYS].owed[s] = 1'b0;
          end
        end
        if (ack.mask == '0) fail("acknowledge of nothing");
      end
    end
    if (err_valid) begin
      if (expect_errs.size() == 0) begin
        fail($sformatf("unexpected error %p", err));
      end else begin
        expect_err_t e;
        e = expect_errs.pop_front();
        if (err.code != e.code || err.addr != e.addr) fail($sformatf("error %p expected %p", err, e));
      end
    end

    // the page check looks at entries valid in the cycle before
    if (flip_page_busy !== busy_expect) begin
      fail($sformatf("flip_page_busy %0b, expected %0b", flip_page_busy, busy_expect));
    end
    busy_expect = 1'b0;
    primary_done_valid = '0;
    for (int s = 0; s < SETS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        if (((valid_from[s][w] <= cycle && valid_until[s][w] > cycle) ||
             (entries[s][w].active && entries[s][w].released)) &&
            entries[s][w].line[BK_LINE_W-1:4] == flip_page && flip_active) begin
          busy_expect = 1'b1;
        end
      end
    end
  endtask

  function automatic int outstanding();
    int count;
    count = requests.size() + grants.size() + host_out.size() + mem_out.size();
    for (int s = 0; s < SETS; s++) for (int w = 0; w < WAYS; w++) if (entries[s][w].active) count++;
    return count;
  endfunction

  initial begin
    finished = 1'b0;
    errors = 0;
    salt = 0;
    void'($value$plusargs("salt=%d", salt));
    rand_state = (SEED + salt * 1000) * 32'd2654435761 + 32'd1;
    trace = $test$plusargs("trace");
    cycle = 0;
    next_rid = 0;
    last_install_valid = '0;
    rst_n = 1'b0;
    miss_valid = '0;
    park_valid = '0;
    wo_t1_valid = '0;
    wo_look_valid = '0;
    own_ready = 1'b0;
    ack_ready = 1'b0;
    mrd_ready = 1'b0;
    hfill_valid = 1'b0;
    mfill_valid = 1'b0;
    hfill = '0;
    mfill = '0;
    fill_book_ready = 1'b0;
    fill_ret_ok = 1'b0;
    cap_done_valid = 1'b0;
    cap_done_victim = '0;
    vb_free = '0;
    vb_free_next = '0;
    flip_active = 1'b0;
    busy_expect = 1'b0;
    room_q = 1'b1;
    free_seen = 0;
    waiters_seen = 0;
    flip_page = '0;
    flip_next = 300;
    credit = '1;
    phase_slow = 1'b0;
    for (int p = 0; p < BK_PIPES; p++) begin
      miss[p] = '0;
      park[p] = '0;
      wo_t1_op[p] = '0;
      wo_look_op[p] = '0;
      rep_grant[p] = '0;
      t1[p] = '{valid: 1'b0, rid: -1, primary: 1'b0, key: -1, sector: 0, op: '0, filling: 1'b0};
      t2[p] = t1[p];
      t3_miss_valid[p] = 1'b0;
      t3_park_valid[p] = 1'b0;
      t3_miss[p] = '0;
      t3_park[p] = '0;
      t3_rid[p] = -1;
      for (int k = 0; k < 3; k++) primary_t3[p][k] = t1[p];
    end
    for (int q = 0; q < BK_PORTS; q++) ids_busy[q] = '0;
    for (int s = 0; s < SETS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        ways[s][w] = '{line: '1, state: '0, pending: '0, active: 1'b0, device: 1'b0};
        entries[s][w].active = 1'b0;
        entries[s][w].released = 1'b0;
        entries[s][w].line = '1;
        valid_from[s][w] = 32'h7fffffff;
        valid_until[s][w] = 0;
      end
    end
    for (int v = 0; v < VICTIMS; v++)
    victims[v] = '{busy: 1'b0, line: '0, held: '0, done_at: 0, free_at: 0, done_sent: 1'b0};
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int c = 0; c < CYCLES; c++) begin
      @(negedge clk);
      // a slow host for a while fills every entry while the ports keep replaying
      phase_slow = (c % 5000) >= 3500 && (c % 5000) < 4200;
      for (int q = 0; q < BK_PORTS; q++) begin
        if (queue[q][0].size() + queue[q][1].size() < 3 && chance(phase_slow ? 80 : 40)) new_request(q);
      end
      step();
    end
    phase_slow = 1'b0;
    for (int c = 0; c < DRAIN && outstanding() != 0; c++) begin
      @(negedge clk);
      step();
    end
    repeat (20) begin
      @(negedge clk);
      step();
    end

    // three OK sectors under the index of a free entry: one error, and nothing installed or counted
    for (int s = 0; s < 3; s++) begin
      grant_t g;
      g.due = cycle;
      g.host = 1'b1;
      g.bogus = 1'b1;
      g.fill = '0;
      g.fill.txn = '0;
      g.fill.sector = 2'(s);
      g.fill.status = BK_STATUS_OK;
      g.fill.has_data = 1'b1;
      g.fill.last = s == 2;
      host_out.push_back(g);
    end
    expect_errs.push_back('{code: BK_ERR_GRANT_IDLE, addr: '0});
    repeat (40) begin
      @(negedge clk);
      step();
    end
    if (host_fill_events != host_fills_ok)
      fail($sformatf("host fills counted %0d, sectors installed from OK grants %0d", host_fill_events,
                     host_fills_ok));

    if (outstanding() != 0) begin
      fail($sformatf("%0d requests, grants or entries left after the drain", outstanding()));
      foreach (requests[rid]) begin
        if (errors < MAX_ERRORS)
          $display("left: request %0d phase %s op %p", rid, requests[rid].phase.name(), requests[rid].op);
      end
    end
    if (expect_errs.size() != 0) fail("expected errors not reported");
    if (u_dut.entry_valid != '0) fail("entries still valid after the drain");
    for (int p = 0; p < BK_PIPES; p++) begin
      if (!mshr_avail_new[p]) fail("no entry offered after the drain");
    end
    $display("[%0d] requests %0d fills %0d deferred %0d primaries %0d acks %0d releases %0d (%0d with a fill) replays %0d",
             SEED, count_requests, count_fills, count_deferred, count_primaries, count_acks, count_releases,
             count_fill_releases, count_replays);
    $display("[%0d] parks sector %0d order %0d victim %0d flip %0d mshr %0d ways %0d", SEED, count_parks[0],
             count_parks[1], count_parks[2], count_parks[3], count_parks[4], count_parks[5]);
    $display("[%0d] wake-ups in the park cycle %0d, requests served in part %0d", SEED, count_races, count_splits);
    $display("[%0d] entries freed at the booking of their fill %0d, ops that met a fill in flight %0d", SEED,
             count_early_releases, count_filling);
    $display("[%0d] requests behind a way waiter of their set %0d", SEED, count_ways_queued);
    $display("[%0d] replays with failed sectors %0d, done by them alone %0d", SEED, count_failed_waits,
             count_failed_done);
    if (count_failed_waits == 0) fail("no waiting request saw its sector fail");
    $display("[%0d] cycles with new misses admitted while requests waited for an entry %0d", SEED,
             count_admit_waiting);
    if (count_splits == 0) fail("no waiting request was served in part");
    $display("[%0d] error grants %0d retried %0d unexpected grants %0d capture waits %0d order checks %0d",
             SEED, count_error_grants, count_bounces, count_bogus, count_capture_waits, count_order_checks);
    if (count_deferred == 0 || count_primaries == 0 || count_parks[0] == 0 || count_parks[1] == 0 ||
        count_parks[2] == 0 || count_parks[3] == 0 || count_parks[4] + count_parks[5] == 0 ||
        count_error_grants == 0 || count_bounces == 0 || count_capture_waits == 0 || count_bogus == 0 ||
        count_fill_releases == 0 || count_early_releases == 0 || count_filling == 0) begin
      fail("a case the test must reach did not happen");
    end
    finished = 1'b1;
  end

endmodule
