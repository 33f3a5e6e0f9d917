module tag_pipe_env
  import bk_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_DEFAULT,
    parameter int unsigned PIPE = 0,
    parameter int unsigned SEED = 1,
    parameter int unsigned CYCLES = 20000,
    parameter int unsigned USED_SETS = 3,
    parameter int unsigned TAGS_PER_SET = 20
) (
    input  logic clk,
    output logic finished,
    output int   errors
);

  // integer arguments and ops of which only some fields matter are normal in the testbench
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int unsigned SET_BITS = bk_clog2(CFG.sets);
  localparam int unsigned PIPE_SETS = CFG.sets / 2;
  localparam int unsigned WAYS = CFG.ways;
  localparam int unsigned VICTIMS = CFG.victims;
  localparam int unsigned DEPTH = CFG.wait_depth;
  localparam int unsigned POOL = USED_SETS * TAGS_PER_SET;
  localparam int unsigned MAX_ERRORS = 20;

  // dut
  logic                                  rst_n;
  logic                                  pick_valid;
  bk_pipe_op_t                           pick_op;
  logic                                  lookup_enable;
  logic             [BK_TAG_READ_COPIES-1:0][BK_SET_W-1:0] lookup_set;
  logic             [     BK_LINE_W-1:0] bias_t1_line;
  logic                                  bias_device;
  logic                                  flip_active;
  logic             [BK_PAGE_LINE_W-1:0] flip_page;
  logic             [     BK_LINE_W-1:0] maint_lo;
  logic             [     BK_LINE_W-1:0] maint_hi;
  logic                                  hold_valid;
  logic             [      SET_BITS-1:0] hold_set;
  logic                                  probe_hold;
  logic             [     BK_LINE_W-1:0] vb_look_line;
  bk_vb_look_t                           vb_look;
  logic                                  wo_look_valid;
  bk_pipe_op_t                           wo_look_op;
  logic                                  wo_conflict;
  logic             [    BK_SECTORS-1:0] wo_failed;
  // way waiters are not modelled here, the top-level tests cover them
  logic                                  wo_ways;
  logic                                  wo_entries;
  logic                                  mshr_avail_new;
  logic                                  mshr_avail_replay;
  logic                                  vb_avail;
  // the free-entry retry is covered at the top level
  logic                                  vb_spare;
  assign vb_spare = 1'b0;
  logic             [   BK_VICTIM_W-1:0] vb_alloc_idx;
  logic                                  bank_cmd_valid;
  bk_bank_cmd_t                          bank_cmd;
  logic                                  miss_valid;
  bk_miss_t                              miss;
  logic                                  park_valid;
  bk_park_t                              park;
  logic                                  victim_alloc_valid;
  bk_victim_alloc_t                      victim_alloc;
  logic                                  victim_take_valid;
  bk_victim_take_t                       victim_take;
  logic                                  snp_res_valid;
  bk_snp_res_t                           snp_res;
  logic                                  probe_res_valid;
  bk_probe_res_t                         probe_res;
  logic                                  install_valid;
  bk_install_t                           install;
  // no device fills in flight in this bench
  logic                                  fit_valid          [BK_FILL_FLIGHT];
  logic                  [BK_LINE_W-1:0] fit_line           [BK_FILL_FLIGHT];

  always_comb begin
    for (int k = 0; k < BK_FILL_FLIGHT; k++) begin
      fit_valid[k] = 1'b0;
      fit_line[k]  = '0;
    end
  end
  bk_evt_t                               evt;

  // the arbiter's tag RAM read follows its pick
  assign lookup_enable = pick_valid;
  assign lookup_set = {BK_TAG_READ_COPIES{pick_op.line[BK_SET_W-1:0]}};

  bk_tag_pipe #(
      .CFG (CFG),
      .PIPE(PIPE)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .pick_valid        (pick_valid),
      .pick_op           (pick_op),
      .lookup_enable     (lookup_enable),
      .lookup_set        (lookup_set),
      .bias_t1_line      (bias_t1_line),
      .bias_device       (bias_device),
      .flip_active       (flip_active),
      .flip_page         (flip_page),
      .maint_lo          (maint_lo),
      .maint_hi          (maint_hi),
      .hold_valid        (hold_valid),
      .hold_set          (hold_set),
      .vb_look_line      (vb_look_line),
      .vb_look           (vb_look),
      .wo_look_valid     (wo_look_valid),
      .wo_look_op        (wo_look_op),
      .wo_conflict       (wo_conflict),
      .wo_failed         (wo_failed),
      .wo_ways           (wo_ways),
      .wo_entries        (wo_entries),
      .mshr_avail_new    (mshr_avail_new),
      .mshr_avail_replay (mshr_avail_replay),
      .vb_avail          (vb_avail),
      .vb_spare          (vb_spare),
      .vb_alloc_idx      (vb_alloc_idx),
      .bank_cmd_valid    (bank_cmd_valid),
      .bank_cmd          (bank_cmd),
      .miss_valid        (miss_valid),
      .miss              (miss),
      .park_valid        (park_valid),
      .park              (park),
      .victim_alloc_valid(victim_alloc_valid),
      .victim_alloc      (victim_alloc),
      .victim_take_valid (victim_take_valid),
      .victim_take       (victim_take),
      .snp_res_valid     (snp_res_valid),
      .snp_res           (snp_res),
      .probe_res_valid   (probe_res_valid),
      .probe_res         (probe_res),
      .probe_hold        (probe_hold),
      .install_valid     (install_valid),
      .install           (install),
      .fix_install_valid (install_valid),
      .fix_install       (install),
      .fit_valid         (fit_valid),
      .fit_line          (fit_line),
      .evt               (evt)
  );

  // random numbers, identical in every simulator
  logic [63:0] random_state = 64'h9e37_79b9_7f4a_7c15 ^ 64'(SEED);

  function automatic int unsigned random32();
    random_state = random_state ^ (random_state << 13);
    random_state = random_state ^ (random_state >> 7);
    random_state = random_state ^ (random_state << 17);
    return random_state[47:16];
  endfunction

  function automatic int unsigned below(input int unsigned limit);
    return (limit == 0) ? 0 : random32() % limit;
  endfunction

  function automatic logic chance(input int unsigned percent);
    return below(100) < percent;
  endfunction

  // reference model: one entry per set and way of this pipe
  bk_state_e                  model_state  [PIPE_SETS] [WAYS] [BK_SECTORS];
  logic      [BK_SECTORS-1:0] model_pending[PIPE_SETS] [WAYS];
  logic      [BK_SECTORS-1:0] model_held   [PIPE_SETS] [WAYS];
  logic                       release_due  [PIPE_SETS] [WAYS];
  logic                       model_active [PIPE_SETS] [WAYS];
  logic                       model_device [PIPE_SETS] [WAYS];
  logic      [ BK_LINE_W-1:0] model_line   [PIPE_SETS] [WAYS];
  logic      [      WAYS-2:0] model_plru   [PIPE_SETS];

  // victim buffer as the model sees it (updated at the decision) and as the dut sees it (at T3)
  typedef struct packed {
    logic                  valid;
    logic [BK_LINE_W-1:0]  line;
    logic [BK_WAY_W-1:0]   way;
    logic [BK_SECTORS-1:0] held;
    logic [BK_SECTORS-1:0] captured;
    logic [31:0]           age;
  } victim_entry_t;

  victim_entry_t model_victims[VICTIMS];
  victim_entry_t dut_victims  [VICTIMS];
  int unsigned   victim_age;

  typedef struct packed {
    logic [BK_LINE_W-1:0]  line;
    logic [BK_SECTORS-1:0] mask;
  } tracker_entry_t;

  tracker_entry_t trackers[$];

  // wait buffers of this pipe, per port
  typedef struct packed {
    logic        valid;
    logic        in_flight;
    logic [31:0] age;
    bk_pipe_op_t op;
  } wait_entry_t;

  wait_entry_t                  model_waits  [ BK_PORTS] [DEPTH];
  wait_entry_t                  dut_waits    [ BK_PORTS] [DEPTH];
  int unsigned                  wait_age;
  int unsigned                  new_in_flight[ BK_PORTS];

  // miss handling as the mshr file would do it
  logic        [BK_SECTORS-1:0] mshr_pending [PIPE_SETS] [ WAYS];
  bk_state_e                    mshr_fill    [PIPE_SETS] [ WAYS] [BK_SECTORS];
  int unsigned                  mshr_ready   [PIPE_SETS] [ WAYS] [BK_SECTORS];

  // ops in T1 and T2, and the bias each saw in T1
  bk_pipe_op_t                  t1_op;
  bk_pipe_op_t                  t2_op;
  logic                         t1_valid;
  logic                         t2_valid;
  logic                         t1_bias;
  logic                         t2_bias;

  // line pool
  logic        [ BK_LINE_W-1:0] pool         [     POOL];

  // expected T3 outputs
  typedef struct {
    logic                   bank_cmd_valid;
    bk_bank_cmd_t           bank_cmd;
    logic                   miss_valid;
    bk_miss_t               miss;
    logic                   park_valid;
    bk_park_t               park;
    logic                   victim_alloc_valid;
    bk_victim_alloc_t       victim_alloc;
    logic                   victim_take_valid;
    bk_victim_take_t        victim_take;
    logic                   snp_res_valid;
    bk_snp_res_t            snp_res;
    logic                   probe_res_valid;
    bk_probe_res_t          probe_res;
    logic                   probe_hold;
    bk_evt_t                evt;
    logic [31:0]            written_set;
    logic [31:0]            written_way;
    logic [BK_SECTORS-1:0]  written;
    logic [BK_LINE_W-1:0]   line;
    logic [BK_VICTIM_W-1:0] victim_index;
    victim_entry_t          new_victim;
    int                     park_index;
  } expect_t;

  expect_t expected;
  expect_t expected_next;

  // directed ordering sequences at the start: outcome per engine id (7 means served without parking)
  localparam int unsigned DIRECTED_END = 48;
  localparam int unsigned SERVED = 7;
  int unsigned directed_outcome[64];

  function automatic expect_t empty_expect();
    expect_t result;
    result.bank_cmd_valid = 1'b0;
    result.bank_cmd = '0;
    result.miss_valid = 1'b0;
    result.miss = '0;
    result.park_valid = 1'b0;
    result.park = '0;
    result.victim_alloc_valid = 1'b0;
    result.victim_alloc = '0;
    result.victim_take_valid = 1'b0;
    result.victim_take = '0;
    result.snp_res_valid = 1'b0;
    result.snp_res = '0;
    result.probe_res_valid = 1'b0;
    result.probe_res = '0;
    result.probe_hold = 1'b0;
    result.evt = '0;
    result.written_set = '1;
    result.written_way = '0;
    result.written = '0;
    result.line = '0;
    result.victim_index = '0;
    result.new_victim = '0;
    result.park_index = -1;
    return result;
  endfunction

  // coverage of the interesting outcomes
  int unsigned count_reason[8];
  int unsigned count_hits;
  int unsigned count_alloc;
  int unsigned count_merge;
  int unsigned count_upgrade;
  int unsigned count_dirty_victim;
  int unsigned count_clean_victim;
  int unsigned count_snoop_data;
  int unsigned count_snoop_victim;
  int unsigned count_snoop_array;
  int unsigned count_wbpend;
  int unsigned count_snoop_error;
  int unsigned count_snoop_upgrade;
  int unsigned count_snoop_pending;
  int unsigned count_installs;
  int unsigned count_install_race;
  int unsigned count_probe_evict;
  int unsigned count_probe_busy;
  int unsigned count_probe_hold;
  int unsigned count_hold_park;
  int unsigned count_hold_forward;
  int unsigned count_hold_set;
  int unsigned count_hold_absent;

  function automatic logic same_set(input logic [BK_LINE_W-1:0] first, input logic [BK_LINE_W-1:0] second);
    return first[SET_BITS-1:0] == second[SET_BITS-1:0];
  endfunction
  int unsigned count_replay_done;
  int unsigned count_failed;
  int unsigned count_failed_done;
  logic [BK_SECTORS-1:0] t2_failed;
  int unsigned count_split;
  int unsigned count_forward_victim;
  int unsigned count_forward_order;

  function automatic logic [SET_BITS-2:0] local_set(input logic [BK_LINE_W-1:0] line);
    return line[SET_BITS-1:1];
  endfunction

  // bias of a line: a fixed pattern, with groups of pages flipped now and then
  logic [15:0] bias_flipped = '0;

  function automatic logic is_device(input logic [BK_LINE_W-1:0] line);
    return (line[SET_BITS+:2] == 2'b11) ^ bias_flipped[line[SET_BITS+2+:4]];
  endfunction

  function automatic logic way_live(input int set, input int way);
    logic live;
    live = model_active[set][way];
    for (int s = 0; s < BK_SECTORS; s++) if (model_state[set][way][s] != BK_I) live = 1'b1;
    return live;
  endfunction

  function automatic logic [BK_SECTORS-1:0] state_mask(input int set, input int way, input bk_state_e state);
    logic [BK_SECTORS-1:0] mask;
    for (int s = 0; s < BK_SECTORS; s++) mask[s] = model_state[set][way][s] == state;
    return mask;
  endfunction

  // tree pseudo-lru walked from the root over halving ranges of ways
  function automatic int plru_choose(input logic [WAYS-2:0] bits, input logic [WAYS-1:0] allowed);
    int   node;
    int   low;
    int   size;
    logic low_ok;
    logic high_ok;
    node = 0;
    low  = 0;
    size = WAYS;
    while (size > 1) begin
      low_ok  = 1'b0;
      high_ok = 1'b0;
      for (int w = low; w < low + size / 2; w++) low_ok = low_ok | allowed[w];
      for (int w = low + size / 2; w < low + size; w++) high_ok = high_ok | allowed[w];
      if (bits[node] ? high_ok : !low_ok) begin
        low  = low + size / 2;
        node = 2 * node + 2;
      end else begin
        node = 2 * node + 1;
      end
      size = size / 2;
    end
    return allowed[low] ? low : -1;
  endfunction

  function automatic logic [WAYS-2:0] plru_touch(input logic [WAYS-2:0] bits, input int way);
    int node;
    int low;
    int size;
    node = 0;
    low  = 0;
    size = WAYS;
    while (size > 1) begin
      if (way < low + size / 2) begin
        bits[node] = 1'b1;
        node = 2 * node + 1;
      end else begin
        bits[node] = 1'b0;
        low = low + size / 2;
        node = 2 * node + 2;
      end
      size = size / 2;
    end
    return bits;
  endfunction

  // victim buffer lookup: union of the entries of the line, index and way of the newest
  function automatic bk_vb_look_t victim_lookup(input victim_entry_t entries[VICTIMS],
                                                input logic [BK_LINE_W-1:0] line);
    bk_vb_look_t look;
    logic [31:0] newest;
    look   = '0;
    newest = '0;
    for (int v = 0; v < VICTIMS; v++) begin
      if (entries[v].valid && entries[v].line == line && entries[v].held != '0) begin
        look.held = look.held | entries[v].held;
        look.captured = look.captured | (entries[v].captured & entries[v].held);
        if (entries[v].age >= newest) begin
          newest = entries[v].age;
          look.victim = BK_VICTIM_W'(v);
          look.way = entries[v].way;
          look.set = BK_SET_W'(line[SET_BITS-1:0]);
        end
      end
    end
    foreach (trackers[t]) if (trackers[t].line == line) look.tracked = look.tracked | trackers[t].mask;
    return look;
  endfunction

  // order rule of the wait buffers: an older entry of the port with a shared sector of the line
  function automatic logic order_blocked(input wait_entry_t entries[BK_PORTS][DEPTH], input bk_pipe_op_t op,
                                         input int skip);
    logic [31:0] own_age;
    logic blocked;
    own_age = '1;
    if (op.replay) own_age = entries[op.port][int'(op.wait_idx)].age;
    blocked = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      if (entries[op.port][i].valid && i != skip && entries[op.port][i].age < own_age
          && entries[op.port][i].op.line == op.line
          && (entries[op.port][i].op.mask & ~entries[op.port][i].op.served & op.mask & ~op.served) != '0)
        blocked = 1'b1;
    end
    return blocked;
  endfunction

  function automatic int unsigned wait_age_of(input int port, input int index);
    return model_waits[port][index].age;
  endfunction

  task automatic fail(input string what);
    errors++;
    if (errors <= MAX_ERRORS) $error("pipe %0d sets %0d: %s", PIPE, CFG.sets, what);
  endtask

  task automatic add_victim(input logic [BK_LINE_W-1:0] line, input int way,
                            input logic [BK_SECTORS-1:0] dirty, inout expect_t out);
    victim_entry_t entry;
    entry.valid = 1'b1;
    entry.line = line;
    entry.way = BK_WAY_W'(way);
    entry.held = dirty;
    entry.captured = '0;
    entry.age = victim_age;
    victim_age++;
    if (model_victims[int'(vb_alloc_idx)].valid) fail("testbench offered a busy victim entry");
    model_victims[int'(vb_alloc_idx)] = entry;
    out.victim_index = vb_alloc_idx;
    out.new_victim = entry;
  endtask

  // decision of the op in T2 against the model, producing the outputs expected in T3
  task automatic decide(input bk_pipe_op_t op, input int unsigned cycle, output expect_t out);
    int set;
    int way;
    logic present;
    logic is_store;
    logic [BK_SECTORS-1:0] valid_sectors;
    logic [BK_SECTORS-1:0] hit;
    logic [BK_SECTORS-1:0] upgrade;
    logic [BK_SECTORS-1:0] fetch;
    logic [BK_SECTORS-1:0] dirty;
    logic [WAYS-1:0] allowed;
    int victim;
    logic alloc_new;
    logic need_entry;
    logic do_wait;
    bk_wait_e reason;
    bk_vb_look_t look;
    logic op_in_range;
    logic [BK_SECTORS-1:0] open;
    logic [BK_SECTORS-1:0] blocked;
    logic [BK_SECTORS-1:0] split_hits;
    logic [BK_SECTORS-1:0] split_misses;
    logic split;
    logic line_held;
    logic [BK_SECTORS-1:0] failed;

    out = empty_expect();
    out.line = op.line;
    set = int'(local_set(op.line));
    present = 1'b0;
    way = 0;
    for (int w = 0; w < WAYS; w++) begin
      if (way_live(set, w) && model_line[set][w] == op.line) begin
        present = 1'b1;
        way = w;
      end
    end
    op_in_range = op.line >= maint_lo && op.line <= maint_hi;
    valid_sectors = '0;
    if (present) valid_sectors = ~state_mask(set, way, BK_I);
    is_store = op.eng_op != BK_OP_READ;
    look = victim_lookup(model_victims, op.line);

    out.bank_cmd.op = BK_BANK_NONE;
    out.bank_cmd.set = BK_SET_W'(op.line[SET_BITS-1:0]);
    out.bank_cmd.booked = op.mask;
    out.bank_cmd.port = op.port;
    out.bank_cmd.eng_id = op.eng_id;
    out.bank_cmd.eng_op = op.eng_op;
    out.bank_cmd.sdb_slot = op.sdb_slot;
    out.bank_cmd.snp_id = op.snp_id;
    out.bank_cmd.victim = op.victim;
    out.bank_cmd.way = BK_WAY_W'(way);

    case (op.kind)
      BK_KIND_REQ: begin
        out.bank_cmd_valid = 1'b1;
        failed = t2_failed & op.mask & ~op.served;
        open = op.mask & ~op.served & ~failed;
        out.bank_cmd.fail = failed;
        if (failed != '0) begin
          out.bank_cmd.op = is_store ? BK_BANK_RMW : BK_BANK_READ;
          count_failed++;
        end
        hit = '0;
        upgrade = '0;
        fetch = open & ~valid_sectors;
        if (present && is_store) begin
          hit = open & (state_mask(set, way, BK_E) | state_mask(set, way, BK_M));
          upgrade = open & state_mask(set, way, BK_S);
        end else if (present) begin
          hit = open & valid_sectors;
        end
        alloc_new = (fetch | upgrade) != '0 && !(present && model_active[set][way]);
        for (int w = 0; w < WAYS; w++) allowed[w] = !model_active[set][w];
        victim = -1;
        for (int w = WAYS - 1; w >= 0; w--) if (!way_live(set, w)) victim = w;
        if (victim < 0) victim = plru_choose(model_plru[set], allowed);
        dirty = '0;
        if (!present && victim >= 0) dirty = state_mask(set, victim, BK_M);
        need_entry = !present && dirty != '0;

        // every line of the range in the walker's held set, present or not, also for a probe in T3
        line_held = op_in_range && ((hold_valid && op.line[SET_BITS-1:0] == hold_set) ||
                                    (expected.probe_hold && same_set(op.line, expected.line)));

        do_wait = 1'b1;
        reason = BK_WAIT_SECTOR;
        if (order_blocked(model_waits, op, op.replay ? int'(op.wait_idx) : -1)) reason = BK_WAIT_ORDER;
        else if (present && (model_pending[set][way] & open) != '0) reason = BK_WAIT_SECTOR;
        else if (((look.held | look.tracked) & open) != '0) reason = BK_WAIT_VICTIM;
        else if (flip_active && op.line[BK_LINE_W-1:4] == flip_page) reason = BK_WAIT_FLIP;
        else if (line_held) begin
          reason = BK_WAIT_HOLD;
          count_hold_park++;
          if (present && !model_active[set][way]) count_hold_set++;
          if (!present) count_hold_absent++;
          if (!hold_valid || op.line[SET_BITS-1:0] != hold_set) count_hold_forward++;
        end
        else if (alloc_new && !(op.replay ? mshr_avail_replay : mshr_avail_new)) reason = BK_WAIT_MSHR;
        else if (!present && victim < 0) reason = BK_WAIT_WAYS;
        else if (need_entry && !vb_avail) reason = BK_WAIT_VICTIM;
        else do_wait = 1'b0;

        // a waiting request serves the sectors that nothing blocks and parks with the rest
        blocked = open & ((present ? model_pending[set][way] : '0) | look.held | look.tracked);
        split_hits = hit & ~blocked;
        split_misses = (present && model_active[set][way]) ? ((fetch | upgrade) & ~blocked) : '0;
        split = do_wait && present && !order_blocked(model_waits, op, op.replay ? int'(op.wait_idx) : -1) &&
            !(flip_active && op.line[BK_LINE_W-1:4] == flip_page) && !line_held &&
            (split_hits | split_misses) != '0;

        out.park.op = op;
        if (cycle < DIRECTED_END) directed_outcome[op.eng_id] = do_wait ? int'(reason) : SERVED;
        // failed sectors return ERR, and an op with nothing else left is done without a look at the line
        if (open == '0) begin
          out.park_valid = 1'b1;
          out.park.done = 1'b1;
          model_waits[op.port][int'(op.wait_idx)].valid = 1'b0;
          count_failed_done++;
        end else if (do_wait) begin
          out.park.op.served = op.served | failed;
          count_reason[reason]++;
          out.park_valid  = 1'b1;
          out.park.park   = 1'b1;
          out.park.reason = reason;
          if (split) begin
            out.park.op.served = op.served | failed | split_hits | split_misses;
            hit = split_hits;
            fetch = fetch & split_misses;
            upgrade = upgrade & split_misses;
            count_split++;
          end
          if (reason == BK_WAIT_VICTIM) begin
            out.evt.victim_hits = bk_popcount4((look.held | look.tracked) & open);
          end
          if (op.replay) begin
            model_waits[op.port][int'(op.wait_idx)].in_flight = 1'b0;
            model_waits[op.port][int'(op.wait_idx)].op.replay = 1'b0;
            model_waits[op.port][int'(op.wait_idx)].op.served = out.park.op.served;
          end else begin
            for (int i = 0; i < DEPTH; i++) begin
              if (!model_waits[op.port][i].valid) begin
                model_waits[op.port][i].valid = 1'b1;
                model_waits[op.port][i].in_flight = 1'b0;
                model_waits[op.port][i].age = wait_age;
                wait_age++;
                model_waits[op.port][i].op = out.park.op;
                out.park_index = i;
                break;
              end
              if (i == DEPTH - 1) fail("testbench wait buffer overflow");
            end
          end
        end else if (op.replay) begin
          out.park_valid = 1'b1;
          out.park.done = 1'b1;
          out.park.way_taken = alloc_new && ((fetch | upgrade) != '0);
          model_waits[op.port][int'(op.wait_idx)].valid = 1'b0;
          count_replay_done++;
        end
        if (open != '0 && (!do_wait || split)) begin
          if (!present) way = victim;
          out.bank_cmd.hit = hit;
          out.bank_cmd.way = BK_WAY_W'(way);
          if (hit != '0) out.bank_cmd.op = is_store ? BK_BANK_RMW : BK_BANK_READ;
          out.evt.hits = 4'(bk_popcount4(hit));
          out.evt.misses = 4'(bk_popcount4(fetch));
          out.evt.upgrades = bk_popcount4(upgrade);
          count_hits += int'(bk_popcount4(hit));
          model_plru[set] = plru_touch(model_plru[set], way);
          out.written_set = set;
          out.written_way = way;
          out.written = fetch | upgrade;
          if (need_entry) begin
            out.victim_alloc_valid = 1'b1;
            out.victim_alloc.line = model_line[set][way];
            out.victim_alloc.set = BK_SET_W'(op.line[SET_BITS-1:0]);
            out.victim_alloc.way = BK_WAY_W'(way);
            out.victim_alloc.dirty = dirty;
            out.victim_alloc.device = model_device[set][way];
            add_victim(model_line[set][way], way, dirty, out);
            count_dirty_victim++;
          end else if (!present && way_live(set, way)) begin
            count_clean_victim++;
          end
          if ((fetch | upgrade) != '0) begin
            out.miss_valid = 1'b1;
            out.miss.alloc = alloc_new;
            out.miss.set = BK_SET_W'(op.line[SET_BITS-1:0]);
            out.miss.way = BK_WAY_W'(way);
            out.miss.line = op.line;
            out.miss.device = present ? model_device[set][way] : t2_bias;
            out.miss.rd_shared = is_store ? '0 : fetch;
            out.miss.rd_own = is_store ? fetch : '0;
            out.miss.upgrade = upgrade;
            out.miss.target.port = op.port;
            out.miss.target.eng_id = op.eng_id;
            out.miss.target.eng_op = op.eng_op;
            out.miss.target.sdb_slot = op.sdb_slot - BK_SDB_W'(bk_nth_sector(op.mask, 2'd0));
            out.miss.target_mask = fetch | upgrade;
            out.miss.wait_capture = need_entry;
            out.miss.victim = need_entry ? vb_alloc_idx : '0;
            out.miss.primary_replay = op.replay;
            if (alloc_new) count_alloc++;
            else count_merge++;
            if (upgrade != '0) count_upgrade++;
          end
          if (!present) begin
            for (int s = 0; s < BK_SECTORS; s++) model_state[set][way][s] = BK_I;
            model_line[set][way] = op.line;
            model_device[set][way] = t2_bias;
            model_pending[set][way] = fetch;
            model_active[set][way] = 1'b1;
            out.written = '1;
          end else begin
            for (int s = 0; s < BK_SECTORS; s++) if (is_store && hit[s]) model_state[set][way][s] = BK_M;
            model_pending[set][way] = model_pending[set][way] | fetch | upgrade;
            if ((fetch | upgrade) != '0) model_active[set][way] = 1'b1;
            out.written = out.written | (is_store ? hit : '0);
          end
          // the mshr file side
          for (int s = 0; s < BK_SECTORS; s++) begin
            if (fetch[s] || upgrade[s]) begin
              mshr_pending[set][way][s] = 1'b1;
              // the entry keeps the line, so a release that was due is withdrawn
              release_due[set][way] = 1'b0;
              mshr_ready[set][way][s]   = cycle + 2 + (chance(15) ? below(400) : below(40));
              if (upgrade[s] || is_store) mshr_fill[set][way][s] = BK_M;
              else if (model_device[set][way]) mshr_fill[set][way][s] = BK_E;
              else mshr_fill[set][way][s] = chance(50) ? BK_S : BK_E;
              if (chance(5)) mshr_fill[set][way][s] = BK_I;
            end
          end
        end
        if (!op.replay) new_in_flight[op.port]--;
      end

      BK_KIND_PRIMARY: begin
        out.bank_cmd_valid = 1'b1;
        if (!present || (op.mask & ~valid_sectors) != '0) fail("testbench sent a primary that misses");
        out.bank_cmd.hit = op.mask & valid_sectors;
        if (out.bank_cmd.hit != '0) out.bank_cmd.op = is_store ? BK_BANK_RMW : BK_BANK_READ;
        out.evt.hits = 4'(bk_popcount4(out.bank_cmd.hit));
        if (present) begin
          model_plru[set] = plru_touch(model_plru[set], way);
          model_pending[set][way] = model_pending[set][way] & ~op.mask;
          if ((model_held[set][way] & op.mask) != '0 && (model_held[set][way] & ~op.mask) == '0
              && mshr_pending[set][way] == '0) begin
            release_due[set][way] = 1'b1;
          end
          model_held[set][way] = model_held[set][way] & ~op.mask;
          if (is_store) begin
            for (int s = 0; s < BK_SECTORS; s++) if (out.bank_cmd.hit[s]) model_state[set][way][s] = BK_M;
            out.written_set = set;
            out.written_way = way;
            out.written = out.bank_cmd.hit;
          end
        end
      end

      BK_KIND_SNOOP: begin
        out.bank_cmd_valid = 1'b1;
        out.snp_res_valid = 1'b1;
        out.snp_res.id = op.snp_id;
        out.snp_res.op = op.snp_op;
        out.snp_res.mask = op.mask;
        out.evt.snoops = 2'd1;
        if (present && model_device[set][way]) begin
          out.snp_res.error = 1'b1;
          count_snoop_error++;
        end else begin
          out.written_set = set;
          out.written_way = way;
          for (int s = 0; s < BK_SECTORS; s++) begin
            if (op.mask[s] && present && model_pending[set][way][s]) begin
              if (model_state[set][way][s] == BK_S && op.snp_op == BK_SNP_INV) count_snoop_upgrade++;
              else count_snoop_pending++;
            end
            if (op.mask[s] && valid_sectors[s]) begin
              if (model_state[set][way][s] == BK_M) out.bank_cmd.hit[s] = 1'b1;
              if (op.snp_op == BK_SNP_INV) begin
                model_state[set][way][s] = BK_I;
                out.written[s] = 1'b1;
              end else begin
                if (model_state[set][way][s] != BK_S) out.written[s] = 1'b1;
                model_state[set][way][s] = BK_S;
                out.snp_res.kept_s[s] = 1'b1;
              end
            end
          end
          if ((op.mask & look.held) != '0) begin
            out.victim_take_valid = 1'b1;
            out.victim_take.victim = look.victim;
            out.victim_take.take = op.mask & look.held;
            out.victim_take.from_array = op.mask & look.held & ~look.captured;
            out.victim_take.snp_id = op.snp_id;
            out.bank_cmd.alt_mask = op.mask & look.held & ~look.captured;
            out.bank_cmd.alt_way = look.way;
            for (int v = 0; v < VICTIMS; v++) begin
              if (model_victims[v].valid && model_victims[v].line == op.line) begin
                model_victims[v].held = model_victims[v].held & ~op.mask;
                if (model_victims[v].held == '0) model_victims[v].valid = 1'b0;
              end
            end
            count_snoop_victim++;
            if (out.bank_cmd.alt_mask != '0) count_snoop_array++;
          end
          out.snp_res.bank_data = out.bank_cmd.hit | out.bank_cmd.alt_mask;
          out.snp_res.victim_data = op.mask & look.held & look.captured;
          out.snp_res.wbpend = op.mask & look.tracked;
          if ((out.bank_cmd.hit | out.bank_cmd.alt_mask) != '0) out.bank_cmd.op = BK_BANK_SNOOP;
          out.evt.snoop_data  = bk_popcount4(out.snp_res.bank_data | out.snp_res.victim_data);
          out.evt.victim_hits = bk_popcount4(op.mask & (look.held | look.tracked));
          if ((out.snp_res.bank_data | out.snp_res.victim_data) != '0) count_snoop_data++;
          if (out.snp_res.wbpend != '0) count_wbpend++;
        end
      end

      BK_KIND_CAPTURE: begin
        out.bank_cmd_valid = 1'b1;
        out.bank_cmd.op = BK_BANK_CAPTURE;
        out.bank_cmd.way = op.way;
        out.bank_cmd.hit = op.mask;
      end

      BK_KIND_FLIP: begin
        if (op.mask != '0 || op.maint_op != BK_MAINT_FLIP) begin
          out.bank_cmd_valid = 1'b1;
          out.probe_res_valid = 1'b1;
          out.probe_res.op = op.maint_op;
          out.probe_res.set = BK_SET_W'(op.line[SET_BITS-1:0]);
          out.probe_res.line = op.line;
          if (present) begin
            dirty = state_mask(set, way, BK_M);
            out.probe_res.busy = model_active[set][way] || (dirty != '0 && !vb_avail);
            if (out.probe_res.busy) begin
              count_probe_busy++;
            end else begin
              count_probe_evict++;
              if (dirty != '0) begin
                out.victim_alloc_valid = 1'b1;
                out.victim_alloc.line = op.line;
                out.victim_alloc.set = BK_SET_W'(op.line[SET_BITS-1:0]);
                out.victim_alloc.way = BK_WAY_W'(way);
                out.victim_alloc.dirty = dirty;
                out.victim_alloc.device = model_device[set][way];
                add_victim(op.line, way, dirty, out);
              end
              out.written_set = set;
              out.written_way = way;
              out.written = '1;
              for (int s = 0; s < BK_SECTORS; s++) model_state[set][way][s] = BK_I;
            end
          end
        end
      end

      BK_KIND_MAINT: begin
        logic [WAYS-1:0] in_range;
        logic [WAYS-1:0] evictable;
        int chosen;
        out.bank_cmd_valid = 1'b1;
        out.probe_res_valid = 1'b1;
        out.probe_res.op = op.maint_op;
        out.probe_res.set = BK_SET_W'(op.line[SET_BITS-1:0]);
        out.probe_res.line = op.line;
        chosen = -1;
        for (int w = 0; w < WAYS; w++) begin
          in_range[w]  = way_live(set, w) && model_line[set][w] >= maint_lo && model_line[set][w] <= maint_hi;
          evictable[w] = in_range[w] && !model_active[set][w] && state_mask(set, w, BK_I) != '1;
          if (in_range[w] && model_active[set][w]) out.probe_res.busy = 1'b1;
        end
        for (int w = WAYS - 1; w >= 0; w--) begin
          if (in_range[w] && model_active[set][w]) begin
            out.probe_hold = 1'b1;
          end
        end
        if (out.probe_hold) count_probe_hold++;
        for (int w = WAYS - 1; w >= 0; w--) if (evictable[w]) chosen = w;
        if (chosen >= 0) begin
          dirty = state_mask(set, chosen, BK_M);
          if (op.maint_op == BK_MAINT_INVAL && model_device[set][chosen]) dirty = '0;
          if (dirty != '0 && !vb_avail) begin
            out.probe_res.busy = 1'b1;
            count_probe_busy++;
          end else begin
            count_probe_evict++;
            in_range[chosen]   = 1'b0;
            out.probe_res.line = model_line[set][chosen];
            if (dirty != '0) begin
              out.victim_alloc_valid = 1'b1;
              out.victim_alloc.line = model_line[set][chosen];
              out.victim_alloc.set = BK_SET_W'(op.line[SET_BITS-1:0]);
              out.victim_alloc.way = BK_WAY_W'(chosen);
              out.victim_alloc.dirty = dirty;
              out.victim_alloc.device = model_device[set][chosen];
              add_victim(model_line[set][chosen], chosen, dirty, out);
            end
            out.written_set = set;
            out.written_way = chosen;
            out.written = '1;
            for (int s = 0; s < BK_SECTORS; s++) model_state[set][chosen][s] = BK_I;
          end
        end
        out.probe_res.more = in_range != '0;
      end

      default: begin
      end
    endcase
  endtask

  // field by field comparison; a field that the outcome leaves open is skipped
  task automatic compare(input expect_t want);
    bk_bank_cmd_t got_cmd;
    bk_bank_cmd_t want_cmd;
    logic         way_open;
    int           first;
    if (bank_cmd_valid !== want.bank_cmd_valid) fail($sformatf("bank_cmd_valid %b", bank_cmd_valid));
    if (want.bank_cmd_valid) begin
      got_cmd  = bank_cmd;
      want_cmd = want.bank_cmd;
      way_open = want_cmd.hit == '0 && want_cmd.op != BK_BANK_CAPTURE;
      if (way_open) got_cmd.way = want_cmd.way;
      if (want_cmd.alt_mask == '0) got_cmd.alt_way = want_cmd.alt_way;
      // first booked sector of a bank operation, and its way, open where the way is
      for (int s = BK_SECTORS - 1; s >= 0; s--) begin
        if (want_cmd.booked[s]) first = s;
      end
      want_cmd.first_bank = '0;
      want_cmd.first_way  = want_cmd.way;
      if (want_cmd.op != BK_BANK_NONE && want_cmd.booked != '0) begin
        want_cmd.first_bank[first] = 1'b1;
        if (want_cmd.alt_mask[first]) want_cmd.first_way = want_cmd.alt_way;
      end
      if (want_cmd.first_bank == '0 || (way_open && !want_cmd.alt_mask[first])) got_cmd.first_way = want_cmd.first_way;
      if (got_cmd !== want_cmd) fail($sformatf("bank_cmd %p expected %p", got_cmd, want_cmd));
    end
    if (miss_valid !== want.miss_valid) fail($sformatf("miss_valid %b", miss_valid));
    if (want.miss_valid) begin
      bk_miss_t got_miss;
      got_miss = miss;
      if (!want.miss.wait_capture) got_miss.victim = want.miss.victim;
      if (got_miss !== want.miss) fail($sformatf("miss %p expected %p", got_miss, want.miss));
    end
    if (park_valid !== want.park_valid) fail($sformatf("park_valid %b", park_valid));
    if (want.park_valid) begin
      bk_park_t got_park;
      got_park = park;
      if (!want.park.park) got_park.reason = want.park.reason;
      if (got_park !== want.park) fail($sformatf("park %p expected %p", got_park, want.park));
    end
    if (victim_alloc_valid !== want.victim_alloc_valid) fail("victim_alloc_valid");
    if (want.victim_alloc_valid && victim_alloc !== want.victim_alloc)
      fail($sformatf("victim_alloc %p expected %p", victim_alloc, want.victim_alloc));
    if (victim_take_valid !== want.victim_take_valid) fail("victim_take_valid");
    if (want.victim_take_valid && victim_take !== want.victim_take)
      fail($sformatf("victim_take %p expected %p", victim_take, want.victim_take));
    if (snp_res_valid !== want.snp_res_valid) fail("snp_res_valid");
    if (want.snp_res_valid && snp_res !== want.snp_res)
      fail($sformatf("snp_res %p expected %p", snp_res, want.snp_res));
    if (probe_res_valid !== want.probe_res_valid) fail("probe_res_valid");
    if (want.probe_res_valid && probe_res !== want.probe_res)
      fail($sformatf("probe_res %p expected %p", probe_res, want.probe_res));
    if (probe_hold !== want.probe_hold) fail($sformatf("probe_hold %b", probe_hold));
    if (evt !== want.evt) fail($sformatf("evt %p expected %p", evt, want.evt));
  endtask

  // T3 effects on the units around the pipe, one cycle after the model saw them
  task automatic apply_t3(input expect_t seen);
    if (seen.victim_alloc_valid) begin
      dut_victims[int'(seen.victim_index)] = seen.new_victim;
    end
    if (seen.victim_take_valid) begin
      for (int v = 0; v < VICTIMS; v++) begin
        if (dut_victims[v].valid && dut_victims[v].line == seen.line) begin
          dut_victims[v].held = dut_victims[v].held & ~seen.victim_take.take;
          if (dut_victims[v].held == '0) dut_victims[v].valid = 1'b0;
        end
      end
    end
    if (seen.park_valid) begin
      bk_pipe_op_t op;
      op = seen.park.op;
      if (seen.park.done) begin
        dut_waits[op.port][int'(op.wait_idx)].valid = 1'b0;
      end else if (!op.replay) begin
        dut_waits[op.port][seen.park_index] = '{1'b1, 1'b0, 32'(wait_age_of(op.port, seen.park_index)), op};
      end else begin
        dut_waits[op.port][int'(op.wait_idx)].op.served = op.served;
      end
    end
  endtask

  function automatic logic [BK_SECTORS-1:0] random_range();
    int unsigned first;
    int unsigned last;
    first = below(4);
    last  = chance(60) ? first : first + below(4 - first);
    return BK_SECTORS'(((1 << (last + 1)) - 1) & ~((1 << first) - 1));
  endfunction

  function automatic logic [BK_LINE_W-1:0] random_line();
    return pool[below(POOL)];
  endfunction

  function automatic logic [BK_PAGE_LINE_W-1:0] random_page();
    logic [BK_LINE_W-1:0] line;
    line = random_line();
    return line[BK_LINE_W-1:4];
  endfunction

  task automatic new_op(output logic valid, output bk_pipe_op_t op);
    int unsigned pick;
    logic [95:0] bits;
    bits = {random32(), random32(), random32()};
    op = bits[$bits(bk_pipe_op_t)-1:0];
    op.replay = 1'b0;
    op.served = '0;
    op.line = random_line();
    op.mask = random_range();
    // back-to-back ops on one line and port reach the forwarding paths
    if (chance(25) && t1_valid) begin
      op.line = t1_op.line;
      op.port = t1_op.port;
    end
    valid = 1'b1;
    pick  = below(100);
    if (pick < 10) begin
      valid = 1'b0;
    end else if (pick < 55) begin
      op.kind   = BK_KIND_REQ;
      op.eng_op = bk_eng_op_e'(below(4));
      begin
        int used;
        used = int'(new_in_flight[op.port]);
        for (int i = 0; i < DEPTH; i++) if (model_waits[op.port][i].valid) used++;
        if (used >= int'(DEPTH)) valid = 1'b0;
      end
      if (valid) new_in_flight[op.port]++;
    end else if (pick < 70) begin
      int port;
      int index;
      port  = int'(below(BK_PORTS));
      index = -1;
      for (int i = 0; i < DEPTH; i++)
      if (model_waits[port][i].valid && !model_waits[port][i].in_flight && (index < 0 || chance(50)))
        index = i;
      if (index < 0) begin
        valid = 1'b0;
      end else begin
        op = model_waits[port][index].op;
        op.replay = 1'b1;
        op.wait_idx = BK_WAIT_W'(index);
        model_waits[port][index].in_flight = 1'b1;
      end
    end else if (pick < 74) begin
      int set;
      int way;
      logic [BK_SECTORS-1:0] usable;
      op.kind = BK_KIND_PRIMARY;
      op.eng_op = bk_eng_op_e'(below(4));
      set = int'(local_set(op.line));
      way = int'(below(WAYS));
      usable = ~state_mask(set, way, BK_I) & (~model_pending[set][way] | model_held[set][way]);
      if (model_held[set][way] != '0 && chance(70)) usable = usable & model_held[set][way];
      // a store's fill is exclusive, so its deferred primary finds the sector in E or M
      if (op.eng_op != BK_OP_READ) usable = usable & (state_mask(set, way, BK_E) | state_mask(set, way, BK_M));
      if (!way_live(set, way) || usable == '0) valid = 1'b0;
      if (t1_valid && int'(local_set(t1_op.line)) == set) valid = 1'b0;
      if (t2_valid && int'(local_set(t2_op.line)) == set) valid = 1'b0;
      op.line = model_line[set][way];
      op.mask = usable & (~usable + 1'b1);
    end else if (pick < 88) begin
      op.kind = BK_KIND_SNOOP;
      op.mask = BK_SECTORS'(below(15) + 1);
      if (chance(30)) begin
        for (int v = 0; v < VICTIMS; v++)
        if (model_victims[v].valid && chance(50)) op.line = model_victims[v].line;
      end
      if (chance(15) && trackers.size() > 0) op.line = trackers[below(trackers.size())].line;
      if (chance(20)) begin
        int set;
        int way;
        set = int'(local_set(op.line));
        way = int'(below(WAYS));
        if (model_active[set][way]) op.line = model_line[set][way];
      end
    end else if (pick < 92) begin
      op.kind = BK_KIND_CAPTURE;
      op.way  = BK_WAY_W'(below(WAYS));
    end else if (pick < 96) begin
      op.kind = BK_KIND_FLIP;
      op.maint_op = BK_MAINT_FLIP;
      op.mask = chance(15) ? '0 : '1;
    end else begin
      op.kind = BK_KIND_MAINT;
      op.maint_op = chance(50) ? BK_MAINT_FLUSH : BK_MAINT_INVAL;
    end
  endtask

  // install from the mshr side, avoiding the sectors that T3 writes in the same cycle
  task automatic new_install(input int unsigned cycle, input expect_t busy, output logic valid,
                             output bk_install_t value);
    int start;
    valid = 1'b0;
    value = '0;
    start = int'(below(PIPE_SETS * WAYS));

    // an entry whose deferred primaries have all completed is released on its own
    for (int n = 0; n < PIPE_SETS * WAYS && !valid; n++) begin
      int set;
      int way;
      set = n / WAYS;
      way = n % WAYS;
      if (release_due[set][way] && !(busy.written_set == set && busy.written_way == way)) begin
        valid = 1'b1;
        value.set = BK_SET_W'({set[SET_BITS-2:0], 1'(PIPE)});
        value.way = BK_WAY_W'(way);
        value.line = model_line[set][way];
        value.release_line = 1'b1;
        release_due[set][way] = 1'b0;
      end
    end

    for (int n = 0; n < PIPE_SETS * WAYS && !valid; n++) begin
      int set;
      int way;
      set = ((start + n) % (PIPE_SETS * WAYS)) / WAYS;
      way = (start + n) % WAYS;
      for (int s = 0; s < BK_SECTORS && !valid; s++) begin
        if (mshr_pending[set][way][s] && mshr_ready[set][way][s] <= cycle
            && !(busy.written_set == set && busy.written_way == way && busy.written[s])) begin
          valid = 1'b1;
          value.set = BK_SET_W'({set[SET_BITS-2:0], 1'(PIPE)});
          value.way = BK_WAY_W'(way);
          value.line = model_line[set][way];
          value.mask = BK_SECTORS'(1 << s);
          value.state = mshr_fill[set][way][s];
          mshr_pending[set][way][s] = 1'b0;
          value.hold_pending = (value.state != BK_I) && chance(10);
          // a deferred store fills exclusive, and its primary then makes the sector M
          if (value.hold_pending && value.state == BK_M) value.state = BK_E;
          value.release_line = mshr_pending[set][way] == '0 && !value.hold_pending
                               && model_held[set][way] == '0;
        end
      end
    end
  endtask

  task automatic model_install(input bk_install_t value);
    int set;
    int way;
    set = int'(value.set[SET_BITS-1:1]);
    way = int'(value.way);
    for (int s = 0; s < BK_SECTORS; s++) begin
      if (value.mask[s]) begin
        model_state[set][way][s] = value.state;
        if (value.hold_pending) model_held[set][way][s] = 1'b1;
        else model_pending[set][way][s] = 1'b0;
      end
    end
    if (value.release_line) model_active[set][way] = 1'b0;
    count_installs++;
  endtask

  // captures, sends and acknowledges in the victim buffer, applied to both views at once
  task automatic victim_events();
    for (int v = 0; v < VICTIMS; v++) begin
      if (model_victims[v] == dut_victims[v] && model_victims[v].valid) begin
        if (chance(10)) begin
          for (int s = 0; s < BK_SECTORS; s++) begin
            if (model_victims[v].held[s] && !model_victims[v].captured[s] && chance(50)) begin
              model_victims[v].captured[s] = 1'b1;
              break;
            end
          end
          dut_victims[v] = model_victims[v];
        end else if ((model_victims[v].held & ~model_victims[v].captured) == '0 && chance(5)) begin
          trackers.push_back('{model_victims[v].line, model_victims[v].held});
          model_victims[v].valid = 1'b0;
          dut_victims[v].valid   = 1'b0;
        end
      end
    end
    if (trackers.size() > 0 && chance(4)) trackers.delete(below(trackers.size()));
  endtask

  // next offer of a victim entry, never the one offered in this cycle
  logic [BK_VICTIM_W-1:0] offered;

  task automatic offer_victim();
    int   start;
    logic found;
    start = int'(below(VICTIMS));
    found = 1'b0;
    for (int n = 0; n < VICTIMS && !found; n++) begin
      int v;
      v = (start + n) % VICTIMS;
      if (!model_victims[v].valid && !dut_victims[v].valid && BK_VICTIM_W'(v) != offered) begin
        found   = 1'b1;
        offered = BK_VICTIM_W'(v);
      end
    end
    vb_avail <= found && chance(85);
    vb_alloc_idx <= offered;
  endtask

  task automatic reset_model();
    for (int set = 0; set < PIPE_SETS; set++) begin
      model_plru[set] = '0;
      for (int way = 0; way < WAYS; way++) begin
        for (int s = 0; s < BK_SECTORS; s++) begin
          model_state[set][way][s] = BK_I;
          mshr_fill[set][way][s]   = BK_I;
          mshr_ready[set][way][s]  = 0;
        end
        model_pending[set][way] = '0;
        model_held[set][way] = '0;
        release_due[set][way] = 1'b0;
        model_active[set][way] = 1'b0;
        model_device[set][way] = 1'b0;
        model_line[set][way] = '0;
        mshr_pending[set][way] = '0;
      end
    end
    for (int v = 0; v < VICTIMS; v++) begin
      model_victims[v] = '0;
      dut_victims[v]   = '0;
    end
    trackers.delete();
    for (int p = 0; p < BK_PORTS; p++) begin
      new_in_flight[p] = 0;
      for (int i = 0; i < DEPTH; i++) begin
        model_waits[p][i] = '0;
        dut_waits[p][i]   = '0;
      end
    end
    expected = empty_expect();
    t1_valid = 1'b0;
    t2_valid = 1'b0;
  endtask

  task automatic new_maint_range();
    logic [BK_LINE_W-1:0] first;
    logic [BK_LINE_W-1:0] second;
    first  = random_line();
    second = random_line();
    maint_lo <= (first < second) ? first : second;
    maint_hi <= (first < second) ? second : first;
    if (chance(20)) begin
      maint_lo <= '0;
      maint_hi <= '1;
    end
  endtask

  // port 0 writes a pending sector and then reads it while the fill installs; then a write parked for
  // a full mshr file followed by a read of the same shared sector, and a replay of that read; last an
  // upgrade from port 1 and a snoop-invalidate of that sector while the upgrade is pending
  task automatic directed(input int unsigned cycle, output logic valid, output bk_pipe_op_t op,
                          output logic fill_valid, output bk_install_t fill);
    logic [BK_LINE_W-1:0] first;
    logic [BK_LINE_W-1:0] second;
    first = pool[0];
    second = pool[1];
    valid = 1'b0;
    op = '0;
    op.kind = BK_KIND_REQ;
    op.port = 2'd0;
    fill_valid = 1'b0;
    fill = '0;
    case (cycle)
      2: begin
        valid = 1'b1;
        op.eng_id = 1;
        op.line = first;
        op.mask = 4'b0010;
      end
      4: begin
        valid = 1'b1;
        op.eng_id = 2;
        op.eng_op = BK_OP_WRITE;
        op.line = first;
        op.mask = 4'b0010;
      end
      5: begin
        valid = 1'b1;
        op.eng_id = 3;
        op.line = first;
        op.mask = 4'b0010;
      end
      7:  directed_fill(first, 1, BK_S, fill_valid, fill);
      10: begin
        valid = 1'b1;
        op.eng_id = 4;
        op.line = second;
        op.mask = 4'b0100;
      end
      20: directed_fill(second, 2, BK_S, fill_valid, fill);
      24: begin
        valid = 1'b1;
        op.eng_id = 5;
        op.eng_op = BK_OP_ADD_FP32;
        op.line = second;
        op.mask = 4'b0100;
      end
      25: begin
        valid = 1'b1;
        op.eng_id = 6;
        op.line = second;
        op.mask = 4'b0100;
      end
      30: begin
        for (int i = 0; i < DEPTH; i++) begin
          if (model_waits[0][i].valid && model_waits[0][i].op.eng_id == 6) begin
            valid = 1'b1;
            op = model_waits[0][i].op;
            op.replay = 1'b1;
            op.wait_idx = BK_WAIT_W'(i);
            op.eng_id = 6;
            model_waits[0][i].in_flight = 1'b1;
          end
        end
      end
      34: begin
        valid = 1'b1;
        op.port = 2'd1;
        op.eng_id = 7;
        op.eng_op = BK_OP_ADD_INT32;
        op.line = second;
        op.mask = 4'b0100;
      end
      38: begin
        valid = 1'b1;
        op.kind = BK_KIND_SNOOP;
        op.snp_op = BK_SNP_INV;
        op.snp_id = 8'd9;
        op.line = second;
        op.mask = 4'b0110;
      end
      default: begin
      end
    endcase
    if (valid && op.kind == BK_KIND_REQ) begin
      if (!op.replay) new_in_flight[op.port]++;
      directed_outcome[op.eng_id] = 99;
    end
  endtask

  task automatic directed_fill(input logic [BK_LINE_W-1:0] line, input int sector, input bk_state_e state,
                               output logic valid, output bk_install_t value);
    int set;
    set   = int'(local_set(line));
    valid = 1'b0;
    value = '0;
    for (int w = 0; w < WAYS; w++) begin
      if (model_active[set][w] && model_line[set][w] == line && mshr_pending[set][w][sector]) begin
        valid = 1'b1;
        value.set = BK_SET_W'(line[SET_BITS-1:0]);
        value.way = BK_WAY_W'(w);
        value.line = line;
        value.mask = BK_SECTORS'(1 << sector);
        value.state = state;
        mshr_pending[set][w][sector] = 1'b0;
        value.release_line = mshr_pending[set][w] == '0;
      end
    end
    if (!valid) fail("directed fill finds no pending sector");
  endtask

  task automatic directed_check();
    int unsigned want[8] = '{
        0,
        SERVED,
        int'(BK_WAIT_SECTOR),
        int'(BK_WAIT_ORDER),
        SERVED,
        int'(BK_WAIT_MSHR),
        int'(BK_WAIT_ORDER),
        SERVED
    };
    for (int id = 1; id <= 7; id++) begin
      if (directed_outcome[id] != want[id])
        fail($sformatf("directed request %0d ended %0d, expected %0d", id, directed_outcome[id], want[id]));
    end
    if (count_snoop_upgrade == 0) fail("directed snoop did not meet an S sector with its upgrade pending");
  endtask

  task automatic drive_idle();
    pick_valid <= 1'b0;
    pick_op <= '0;
    install_valid <= 1'b0;
    install <= '0;
    vb_look <= '0;
    wo_conflict <= 1'b0;
    wo_failed <= '0;
    wo_ways <= 1'b0;
    wo_entries <= 1'b0;
    bias_device <= 1'b0;
  endtask

  initial begin
    logic op_valid;
    bk_pipe_op_t op;
    logic fill_valid;
    bk_install_t fill;
    int unsigned quiet;

    finished = 1'b0;
    errors = 0;
    victim_age = 1;
    wait_age = 1;
    offered = '0;
    for (int i = 0; i < POOL; i++) begin
      logic [BK_LINE_W-1:0] line;
      line = BK_LINE_W'({random32(), random32()});
      line[SET_BITS-1:0] = SET_BITS'({(i % USED_SETS) * (PIPE_SETS / USED_SETS), 1'(PIPE)});
      // the directed sequences use host-bias lines
      if (i < 2) line[SET_BITS+1] = 1'b0;
      pool[i] = line;
    end
    rst_n = 1'b0;
    flip_active <= 1'b0;
    flip_page <= '0;
    hold_valid <= 1'b0;
    hold_set <= '0;
    mshr_avail_new <= 1'b0;
    mshr_avail_replay <= 1'b0;
    vb_avail <= 1'b0;
    vb_alloc_idx <= '0;
    new_maint_range();
    drive_idle();
    reset_model();
    quiet = 0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      #1;

      // reset once in mid-traffic
      if (cycle == CYCLES / 2) begin
        rst_n = 1'b0;
        drive_idle();
        reset_model();
        #1 rst_n = 1'b1;
        continue;
      end

      compare(expected);
      if (bias_t1_line !== t1_op.line && t1_valid) fail("bias_t1_line");
      if (t2_valid && vb_look_line !== t2_op.line) fail("vb_look_line");
      if (wo_look_valid !== (t2_valid && t2_op.kind == BK_KIND_REQ)) fail("wo_look_valid");
      if (wo_look_valid && wo_look_op !== t2_op) fail("wo_look_op");

      // inputs of this cycle
      fill_valid = 1'b0;
      fill = '0;
      if (cycle < DIRECTED_END) begin
        directed(cycle, op_valid, op, fill_valid, fill);
      end else if (chance(35)) begin
        new_install(cycle, expected, fill_valid, fill);
      end
      if (cycle == DIRECTED_END) directed_check();
      install_valid <= fill_valid;
      install <= fill;
      if (fill_valid && t2_valid && local_set(t2_op.line) == fill.set[SET_BITS-1:1]) count_install_race++;

      if (cycle < DIRECTED_END) begin
        quiet = 0;
      end else if (quiet > 0) begin
        op_valid = 1'b0;
        op = '0;
        quiet--;
        if (quiet == 0) new_maint_range();
      end else begin
        new_op(op_valid, op);
        if (cycle % 211 == 0) quiet = 4;
      end
      pick_valid <= op_valid;
      pick_op <= op;
      t1_bias = t1_valid ? is_device(t1_op.line) : chance(50);
      bias_device <= t1_bias;
      vb_look <= t2_valid ? victim_lookup(dut_victims, t2_op.line) : bk_vb_look_t'('0);
      if (t2_valid && t2_op.kind == BK_KIND_REQ) begin
        int skip;
        skip = t2_op.replay ? int'(t2_op.wait_idx) : -1;
        if (expected.park_valid && expected.park.done && expected.park.op.port == t2_op.port)
          dut_waits[t2_op.port][int'(expected.park.op.wait_idx)].valid = 1'b0;
        // sectors that a replay in T3 served, failed ones among them, no longer order the op behind it
        if (expected.park_valid && expected.park.park && expected.park.op.replay &&
            expected.park.op.port == t2_op.port)
          dut_waits[t2_op.port][int'(expected.park.op.wait_idx)].op.served = expected.park.op.served;
        wo_conflict <= order_blocked(dut_waits, t2_op, skip);
        // sectors of a replay whose fill failed while it was parked
        t2_failed = '0;
        if (t2_op.replay && cycle > DIRECTED_END && chance(10)) begin
          t2_failed = t2_op.mask & ~t2_op.served & 4'($urandom);
        end
        wo_failed <= t2_failed;
        if (!order_blocked(dut_waits, t2_op, skip) && order_blocked(model_waits, t2_op, skip))
          count_forward_order++;
      end else begin
        wo_conflict <= chance(50);
        t2_failed = '0;
        wo_failed <= 4'($urandom);
      end
      if (t2_valid && victim_lookup(dut_victims, t2_op.line) != victim_lookup(model_victims, t2_op.line))
        count_forward_victim++;
      offer_victim();
      mshr_avail_new <= (cycle < DIRECTED_END) ? !(cycle inside {26, 27}) : chance(80);
      mshr_avail_replay <= chance(90);
      if (cycle % 300 == 0) begin
        flip_active <= (cycle < DIRECTED_END) ? 1'b0 : chance(50);
        flip_page   <= random_page();
      end
      if (cycle > DIRECTED_END && cycle % 16 == 0) begin
        hold_valid <= chance(50);
        hold_set   <= SET_BITS'((t1_valid && chance(50)) ? t1_op.line : random_line());
      end
      #1;

      // model: installs of this cycle first, then the decision of the op in T2
      if (fill_valid) model_install(fill);
      expected_next = empty_expect();
      if (t2_valid) decide(t2_op, cycle, expected_next);

      apply_t3(expected);
      victim_events();

      expected = expected_next;
      t2_valid = t1_valid;
      t2_bias  = t1_bias;
      if (cycle > DIRECTED_END && chance(1) && chance(20)) bias_flipped[below(16)] ^= 1'b1;
      t2_op = t1_op;
      t1_valid = op_valid;
      t1_op = op;
      if (errors > MAX_ERRORS) break;
    end

    $display("pipe %0d sets %0d ways %0d: %0d errors", PIPE, CFG.sets, CFG.ways, errors);
    $display("  waits order %0d sector %0d victim %0d flip %0d hold %0d mshr %0d ways %0d",
             count_reason[BK_WAIT_ORDER], count_reason[BK_WAIT_SECTOR], count_reason[BK_WAIT_VICTIM],
             count_reason[BK_WAIT_FLIP], count_reason[BK_WAIT_HOLD], count_reason[BK_WAIT_MSHR],
             count_reason[BK_WAIT_WAYS]);
    $display("  hit sectors %0d, new entries %0d, merges %0d, upgrades %0d, replays done %0d, split %0d",
             count_hits, count_alloc, count_merge, count_upgrade, count_replay_done, count_split);
    $display("  dirty victims %0d, clean victims %0d, probe evictions %0d, probes busy %0d",
             count_dirty_victim, count_clean_victim, count_probe_evict, count_probe_busy);
    $display("  probes holding a set %0d, requests parked on a held set %0d (%0d on a probe in T3, %0d present and inactive, %0d absent)",
             count_probe_hold, count_hold_park, count_hold_forward, count_hold_set, count_hold_absent);
    if (count_probe_hold == 0 || count_hold_park == 0 || count_hold_absent == 0)
      fail("no probe held a set, or no request parked on one, or none to an absent line");
    $display("  snoops with data %0d, from victims %0d, from the array %0d, wbpend %0d, device errors %0d",
             count_snoop_data, count_snoop_victim, count_snoop_array, count_wbpend, count_snoop_error);
    $display("  snoop-invalidates of S with an upgrade pending %0d, snoops of other pending sectors %0d",
             count_snoop_upgrade, count_snoop_pending);
    $display("  installs %0d, installs racing T2 %0d, forwarded victims %0d, forwarded order %0d",
             count_installs, count_install_race, count_forward_victim, count_forward_order);
    if (count_split == 0) fail("no waiting request served part of its sectors");
    $display("  replays with failed sectors %0d, of them done by the failures alone %0d", count_failed,
             count_failed_done);
    if (count_failed == 0 || count_failed_done == 0) fail("no replay completed failed sectors");
    finished = 1'b1;
  end

endmodule
