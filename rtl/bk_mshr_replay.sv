module bk_mshr_replay
  import bk_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_DEFAULT,
    parameter int unsigned N = CFG.mshrs,
    parameter int unsigned INDEX_W = bk_clog2(CFG.mshrs)
) (
    input logic clk,
    input logic rst_n,

    // entry table
    input logic       [        N-1:0] entry_valid,
    input logic       [        N-1:0] entry_pipe,
    input logic       [BK_LINE_W-1:0] entry_line    [N],
    input logic       [ BK_WAY_W-1:0] entry_way     [N],
    input logic       [BK_SECTORS-1:0] entry_deferred[N],
    input logic       [BK_SECTORS-1:0] entry_issued  [N],
    input bk_target_t                 entry_target  [N][BK_SECTORS],

    // parks from the tag pipes and wake-up events
    input logic        [BK_PIPES-1:0] park_valid,
    input bk_park_t                   park        [BK_PIPES],
    input logic        [BK_PIPES-1:0] install_valid,
    input bk_install_t                install     [BK_PIPES],
    input logic        [BK_PIPES-1:0] release_sent,
    input logic        [BK_PIPES-1:0] vb_free,
    input logic                       flip_active,
    input logic                       hold_wait,
    input logic        [BK_PIPES-1:0] avail,
    input logic        [  INDEX_W:0] entries_next,
    output logic       [BK_PIPES-1:0] mshr_avail_new,
    output logic       [BK_PIPES-1:0] mshr_avail_replay,

    // order lookup and replays towards the arbiter
    input  logic        [BK_PIPES-1:0] wo_t1_valid,
    input  bk_pipe_op_t                wo_t1_op    [BK_PIPES],
    input  logic        [BK_PIPES-1:0] wo_look_valid,
    input  bk_pipe_op_t                wo_look_op  [BK_PIPES],
    output logic        [BK_PIPES-1:0] wo_conflict,
    output logic        [BK_SECTORS-1:0] wo_failed [BK_PIPES],
    output logic        [BK_PIPES-1:0] wo_ways,
    output logic        [BK_PIPES-1:0] wo_entries,
    output logic        [BK_WAIT_W:0]  wait_free   [BK_PIPES][BK_PORTS],
    output logic        [BK_PORTS-1:0] rep_valid   [BK_PIPES],
    output bk_pipe_op_t                rep_op      [BK_PIPES][BK_PORTS],
    input  logic        [BK_PORTS-1:0] rep_grant   [BK_PIPES],

    // deferred primaries issued and completed
    output logic                         primary_load,
    output logic        [ INDEX_W-1:0]   primary_index,
    output logic        [         1:0]   primary_sector,
    output logic        [BK_PIPES-1:0]   primary_done,
    output logic        [ INDEX_W-1:0]   primary_done_index [BK_PIPES],
    output logic        [         1:0]   primary_done_sector[BK_PIPES]
);

  localparam int unsigned BUFFERS = BK_PIPES * BK_PORTS;
  localparam int unsigned SET_BITS = bk_clog2(CFG.sets);
  localparam int unsigned PRIMARY_STAGES = BK_BANK_OFS;

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [BK_SECTORS-1:0] sectors_t;

  function automatic sectors_t sector_bit(input logic [1:0] sector);
    return sectors_t'(1) << sector;
  endfunction

  function automatic logic [1:0] lowest_sector(input sectors_t mask);
    logic [1:0] result;
    result = '0;
    for (int s = BK_SECTORS - 1; s >= 0; s--) begin
      if (mask[s]) result = 2'(s);
    end
    return result;
  endfunction

  // deferred primaries
  logic primary_pick_valid;
  index_t primary_pick;
  logic [N-1:0] primary_req;
  bk_target_t primary_target;
  logic primary_ready;
  bk_pipe_op_t primary_op;

  always_comb begin
    for (int i = 0; i < N; i++) primary_req[i] = entry_valid[i] && ((entry_deferred[i] & ~entry_issued[i]) != '0);
  end

  bk_mshr_pick #(
      .N      (N),
      .INDEX_W(INDEX_W)
  ) u_primary_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (primary_req),
      .pick_valid(primary_pick_valid),
      .pick_index(primary_pick)
  );

  // the candidate is registered, so that its entry lookup starts from flops, and taken afresh every cycle so
  // that a busy replay slot holds up no other port
  sectors_t primary_open;

  always_comb begin
    primary_open = entry_deferred[primary_pick] & ~entry_issued[primary_pick];
    if (primary_load && primary_pick == primary_index)
      primary_open = primary_open & ~sector_bit(primary_sector);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) primary_ready <= 1'b0;
    else primary_ready <= primary_pick_valid && entry_valid[primary_pick] && (primary_open != '0);
  end

  always_ff @(posedge clk) begin
    primary_index  <= primary_pick;
    primary_sector <= lowest_sector(primary_open);
  end

  assign primary_target = entry_target[primary_index][primary_sector];

  always_comb begin
    primary_op = '0;
    primary_op.kind = BK_KIND_PRIMARY;
    primary_op.replay = 1'b1;
    primary_op.port = primary_target.port;
    primary_op.eng_id = primary_target.eng_id;
    primary_op.eng_op = primary_target.eng_op;
    primary_op.line = entry_line[primary_index];
    primary_op.mask = sector_bit(primary_sector);
    primary_op.sdb_slot = primary_target.sdb_slot;
    primary_op.way = entry_way[primary_index];
    primary_op.mshr = BK_MSHR_W'(primary_index);
  end

  // deferred primaries between their grant and T3
  logic [PRIMARY_STAGES-1:0] primary_flight[BK_PIPES];
  index_t primary_flight_entry[BK_PIPES][PRIMARY_STAGES];
  logic [1:0] primary_flight_sector[BK_PIPES][PRIMARY_STAGES];
  logic [BK_LINE_W-1:0] primary_flight_line[BK_PIPES][PRIMARY_STAGES];

  // wait buffers, one per pipe and port
  logic [BUFFERS-1:0] buffer_park;
  logic [BUFFERS-1:0] mshr_waiting;
  logic [bk_clog2(CFG.wait_depth):0] mshr_count[BUFFERS];
  logic [BUFFERS-1:0] mshr_wake;
  logic [BUFFERS-1:0] mshr_wake_req;
  logic [BUFFERS-1:0] cand_valid;
  bk_pipe_op_t cand_op[BUFFERS];
  logic [BUFFERS-1:0] buffer_grant;
  logic [BUFFERS-1:0] look_conflict;
  logic [BK_SECTORS-1:0] look_failed[BUFFERS];
  logic [BUFFERS-1:0] look_ways;
  logic [BUFFERS-1:0] look_exempt;
  logic [BUFFERS-1:0] look_way_turn;
  logic [CFG.wait_depth-1:0] early_order[BUFFERS];
  logic [BK_SECTORS-1:0] early_failed[BUFFERS];
  logic [CFG.wait_depth-1:0] early_ways[BUFFERS];
  logic [BUFFERS-1:0] early_exempt;
  logic [BUFFERS-1:0] early_way_turn;

  // The op in T1 is matched against the wait buffers a cycle ahead, so that the answers in T2 come from
  // registers and the T3 park alone. Its fields reach T2 unchanged, because the pipes never stall.
  localparam int unsigned WAIT_INDEX_W = bk_clog2(CFG.wait_depth);
  localparam int unsigned BUFFERS_PIPE = BK_PORTS << WAIT_INDEX_W;
  localparam int unsigned PARK_SLOT_W = 2 + WAIT_INDEX_W;

  logic [BK_PIPES-1:0] early_valid;
  logic [BK_SECTORS-1:0] early_mask[BK_PIPES];
  logic [BK_PIPES-1:0] early_replay;
  logic [1:0] early_port[BK_PIPES];
  logic [WAIT_INDEX_W-1:0] early_wait_idx[BK_PIPES];
  logic [SET_BITS-1:0] early_set[BK_PIPES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_valid <= '0;
    end else begin
      for (int p = 0; p < BK_PIPES; p++) early_valid[p] <= wo_t1_valid[p] && (wo_t1_op[p].kind == BK_KIND_REQ);
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < BK_PIPES; p++) begin
      early_mask[p]     <= wo_t1_op[p].mask & ~wo_t1_op[p].served;
      early_replay[p]   <= wo_t1_op[p].replay;
      early_port[p]     <= wo_t1_op[p].port;
      early_wait_idx[p] <= wo_t1_op[p].wait_idx[WAIT_INDEX_W-1:0];
      early_set[p]      <= wo_t1_op[p].line[SET_BITS-1:0];
    end
  end

  // way events, way wake-ups and ways passed on
  logic [BK_PIPES-1:0] ways_event;
  logic [SET_BITS-1:0] ways_event_set[BK_PIPES];
  logic [BK_PIPES-1:0] ways_free;
  logic [BUFFERS-1:0] ways_waiting;
  logic [BUFFERS-1:0] ways_wake;
  logic [BUFFERS-1:0] ways_pass;
  logic [BK_PIPES-1:0] park_ways_now;
  logic [SET_BITS-1:0] ways_pass_set[BUFFERS];

  // While any request waits for an entry, no new sector merges into an active entry, so that the entries
  // retire and reach the waiters. Requests that would merge park for an entry as well.
  logic entry_waiters_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) entry_waiters_q <= 1'b0;
    else entry_waiters_q <= |mshr_waiting;
  end

  // replay slots
  logic [BK_PORTS-1:0] slot_valid[BK_PIPES];
  logic [BK_PORTS-1:0] slot_primary[BK_PIPES];
  bk_pipe_op_t slot_op[BK_PIPES][BK_PORTS];
  index_t slot_entry[BK_PIPES][BK_PORTS];
  logic [1:0] slot_sector[BK_PIPES][BK_PORTS];

  for (genvar p = 0; p < BK_PIPES; p++) begin : g_pipe
    for (genvar q = 0; q < BK_PORTS; q++) begin : g_port
      localparam int unsigned B = p * BK_PORTS + q;

      assign buffer_park[B] = park_valid[p] && (park[p].op.kind == BK_KIND_REQ) && (park[p].op.port == 2'(q));
      assign buffer_grant[B] = slot_valid[p][q] && !slot_primary[p][q] && rep_grant[p][q];

      bk_mshr_wait #(
          .CFG(CFG)
      ) u_wait (
          .clk           (clk),
          .rst_n         (rst_n),
          .park_valid    (buffer_park[B]),
          .park          (park[p]),
          .install_valid (install_valid[p] && !install[p].hold_pending),
          .install_line  (install[p].line),
          .install_mask  (install[p].mask),
          .install_error (install[p].error),
          .done_valid    (primary_done[p]),
          .done_line     (primary_flight_line[p][PRIMARY_STAGES-1]),
          .done_mask     (sector_bit(primary_flight_sector[p][PRIMARY_STAGES-1])),
          .entry_freed   (|release_sent),
          .release_valid (ways_event[p]),
          .release_set   (ways_event_set[p]),
          .ways_free     (ways_free[p]),
          .ways_wake     (ways_wake[B]),
          .ways_waiting  (ways_waiting[B]),
          .ways_pass     (ways_pass[B]),
          .ways_pass_set (ways_pass_set[B]),
          .victim_free   (vb_free[p]),
          .flip_active   (flip_active),
          .hold_wait     (hold_wait),
          .mshr_wake     (mshr_wake[B]),
          .mshr_waiting  (mshr_waiting[B]),
          .mshr_count    (mshr_count[B]),
          .cand_valid    (cand_valid[B]),
          .cand_op       (cand_op[B]),
          .grant         (buffer_grant[B]),
          .grant_index   (slot_op[p][q].wait_idx[bk_clog2(CFG.wait_depth)-1:0]),
          .free_count    (wait_free[p][q]),
          .look_line     (wo_look_op[p].line),
          .look_mask     (wo_look_op[p].mask & ~wo_look_op[p].served),
          .look_replay   (wo_look_op[p].replay),
          .look_wait_idx (wo_look_op[p].wait_idx[bk_clog2(CFG.wait_depth)-1:0]),
          .look_conflict (look_conflict[B]),
          .look_failed   (look_failed[B]),
          .look_ways     (look_ways[B]),
          .look_exempt   (look_exempt[B]),
          .look_way_turn (look_way_turn[B]),
          .early_line    (wo_t1_op[p].line),
          .early_mask    (early_mask[p]),
          .early_replay  (early_replay[p]),
          .early_wait_idx(early_wait_idx[p]),
          .early_order   (early_order[B]),
          .early_failed  (early_failed[B]),
          .early_ways    (early_ways[B]),
          .early_exempt  (early_exempt[B]),
          .early_way_turn(early_way_turn[B])
      );

      assign mshr_wake_req[B] = mshr_waiting[B] && avail[p];
    end

    // A way park in T3 reaches the buffers only at the end of the cycle, so the op in T2 is matched against
    // it here.
    assign park_ways_now[p] = park_valid[p] && park[p].park && (park[p].op.kind == BK_KIND_REQ) &&
        (park[p].reason == BK_WAIT_WAYS) && (park[p].op.line[SET_BITS-1:0] == early_set[p]);

    // The answers come from registers, but for the replay that the T3 park ends in this cycle. Its entry
    // no longer counts, so each answer is formed with every entry left out in turn and picked by the park.
    logic [CFG.wait_depth-1:0] order_entries;
    logic order_any;
    logic [CFG.wait_depth-1:0] order_others;
    logic [BUFFERS_PIPE-1:0] way_entries;
    logic way_any;
    logic [BUFFERS_PIPE-1:0] way_others;
    logic [BK_PORTS-1:0] exempt;
    logic [BK_PORTS-1:0] way_turn;
    logic park_removes;
    logic [PARK_SLOT_W-1:0] park_slot;
    logic order_removed;

    always_comb begin
      order_entries = '0;
      way_entries = '0;
      wo_failed[p] = '0;
      for (int q = 0; q < BK_PORTS; q++) begin
        way_entries[(q<<WAIT_INDEX_W)+:CFG.wait_depth] = early_ways[p*BK_PORTS+q];
        exempt[q] = early_exempt[p*BK_PORTS+q];
        way_turn[q] = early_way_turn[p*BK_PORTS+q];
        if (early_port[p] == 2'(q)) begin
          order_entries = early_order[p*BK_PORTS+q];
          if (early_valid[p]) wo_failed[p] = early_failed[p*BK_PORTS+q];
        end
      end
      order_any = |order_entries;
      for (int i = 0; i < CFG.wait_depth; i++) begin
        order_others[i] = |(order_entries & ~(CFG.wait_depth'(1) << i));
      end
      way_any = |way_entries;
      for (int k = 0; k < BUFFERS_PIPE; k++) way_others[k] = |(way_entries & ~(BUFFERS_PIPE'(1) << k));
    end

    assign park_removes = park_valid[p] && park[p].done && park[p].op.replay && (park[p].op.kind == BK_KIND_REQ);
    assign park_slot = {park[p].op.port, park[p].op.wait_idx[WAIT_INDEX_W-1:0]};
    assign order_removed = park_removes && (park[p].op.port == early_port[p]);

    assign wo_entries[p] = early_valid[p] && entry_waiters_q && !exempt[early_port[p]];
    assign wo_conflict[p] = early_valid[p] &&
        (order_removed ? order_others[park[p].op.wait_idx[WAIT_INDEX_W-1:0]] : order_any);
    assign wo_ways[p] = early_valid[p] && !way_turn[early_port[p]] &&
        ((park_removes ? way_others[park_slot] : way_any) || park_ways_now[p]);

`ifndef SYNTHESIS
    // the same answers looked up directly with the op in T2
    logic direct_park_ways;
    logic direct_conflict;
    logic [BK_SECTORS-1:0] direct_failed;
    logic direct_ways;
    logic direct_entries;

    always_comb begin
      direct_park_ways = park_valid[p] && park[p].park && (park[p].op.kind == BK_KIND_REQ) &&
          (park[p].reason == BK_WAIT_WAYS) &&
          (park[p].op.line[SET_BITS-1:0] == wo_look_op[p].line[SET_BITS-1:0]);
      direct_conflict = 1'b0;
      direct_failed = '0;
      direct_ways = 1'b0;
      direct_entries = 1'b0;
      for (int q = 0; q < BK_PORTS; q++) begin
        if (wo_look_op[p].port == 2'(q)) begin
          direct_entries  = wo_look_valid[p] && entry_waiters_q && !look_exempt[p*BK_PORTS+q];
          direct_conflict = wo_look_valid[p] && look_conflict[p*BK_PORTS+q];
          if (wo_look_valid[p]) direct_failed = look_failed[p*BK_PORTS+q];
          direct_ways = wo_look_valid[p] && ((|look_ways[p*BK_PORTS+:BK_PORTS]) || direct_park_ways) &&
              !look_way_turn[p*BK_PORTS+q];
        end
      end
    end

    a_early_op :
    assert property (@(posedge clk) disable iff (!rst_n)
        wo_look_valid[p] == early_valid[p] && (!wo_look_valid[p] ||
        (wo_look_op[p].port == early_port[p] && wo_look_op[p].replay == early_replay[p] &&
        (wo_look_op[p].mask & ~wo_look_op[p].served) == early_mask[p] &&
        wo_look_op[p].wait_idx[WAIT_INDEX_W-1:0] == early_wait_idx[p] &&
        wo_look_op[p].line[SET_BITS-1:0] == early_set[p])));
    a_early_answer :
    assert property (@(posedge clk) disable iff (!rst_n)
        wo_conflict[p] == direct_conflict && wo_failed[p] == direct_failed && wo_ways[p] == direct_ways &&
        wo_entries[p] == direct_entries);
`endif

    // A line release of the set, or else a way that a woken waiter passed on, wakes the oldest way waiter
    // of one buffer, taking the ports in turn. Passes wait in a set mask behind releases.
    logic [CFG.sets-1:0] pass_pending;
    logic [CFG.sets-1:0] pass_taken;
    logic [SET_BITS-1:0] pass_first;

    always_comb begin
      pass_first = '0;
      for (int set = CFG.sets - 1; set >= 0; set--) begin
        if (pass_pending[set]) pass_first = SET_BITS'(set);
      end
      ways_event[p] = release_sent[p] || (|pass_pending);
      ways_event_set[p] = release_sent[p] ? install[p].set[SET_BITS-1:0] : pass_first;
      pass_taken = '0;
      if (!release_sent[p] && (|pass_pending)) pass_taken[pass_first] = 1'b1;
      ways_free[p] = ways_event[p] && !(|ways_waiting[p*BK_PORTS+:BK_PORTS]);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pass_pending <= '0;
      end else begin
        pass_pending <= pass_pending & ~pass_taken;
        for (int q = 0; q < BK_PORTS; q++) begin
          if (ways_pass[p*BK_PORTS+q]) pass_pending[ways_pass_set[p*BK_PORTS+q]] <= 1'b1;
        end
      end
    end

    bk_rr_arb #(
        .N(BK_PORTS)
    ) u_ways_wake (
        .clk  (clk),
        .rst_n(rst_n),
        .req  (ways_waiting[p*BK_PORTS+:BK_PORTS]),
        .grant(ways_wake[p*BK_PORTS+:BK_PORTS]),
        .take (1'b1)
    );

`ifndef SYNTHESIS
    a_ways_one_pass :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ways_pass[p*BK_PORTS+:BK_PORTS]));
    a_ways_wake_event :
    assert property (@(posedge clk) disable iff (!rst_n)
        (|ways_wake[p*BK_PORTS+:BK_PORTS]) |-> ways_event[p] && !ways_free[p]);
`endif
  end

  // a freed entry wakes one request parked for want of an entry, taking the buffers in turn
  bk_rr_arb #(
      .N(BUFFERS)
  ) u_mshr_wake (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (mshr_wake_req),
      .grant(mshr_wake),
      .take (1'b1)
  );

  // New misses take an entry only while more entries are free than requests wait for one, so that freed
  // entries still go to the waiters first. The margin covers the allocation of each pipe that the count of
  // the next cycle cannot see yet.
  localparam int unsigned ADMIT_MARGIN = BK_PIPES;

  int unsigned waiters;
  logic room_q;

  always_comb begin
    waiters = 0;
    for (int b = 0; b < BUFFERS; b++) waiters = waiters + 32'(mshr_count[b]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) room_q <= 1'b0;
    else room_q <= 32'(N) - 32'(entries_next) > waiters + ADMIT_MARGIN;
  end

  always_comb begin
    for (int p = 0; p < BK_PIPES; p++) begin
      mshr_avail_replay[p] = avail[p];
      mshr_avail_new[p] = avail[p] && room_q;
    end
  end

  // replay slots hold their op until it is granted, and a deferred primary goes ahead of the wait buffer
  logic primary_slot_free;

  always_comb begin
    primary_slot_free = 1'b0;
    for (int p = 0; p < BK_PIPES; p++) begin
      for (int q = 0; q < BK_PORTS; q++) begin
        if ((entry_pipe[primary_index] == 1'(p)) && (primary_target.port == 2'(q)) && !slot_valid[p][q]) begin
          primary_slot_free = 1'b1;
        end
      end
    end
  end

  assign primary_load = primary_ready && primary_slot_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < BK_PIPES; p++) begin
        slot_valid[p]   <= '0;
        slot_primary[p] <= '0;
      end
    end else begin
      for (int p = 0; p < BK_PIPES; p++) begin
        for (int q = 0; q < BK_PORTS; q++) begin
          if (slot_valid[p][q]) begin
            if (rep_grant[p][q]) slot_valid[p][q] <= 1'b0;
          end else if (primary_load && (entry_pipe[primary_index] == 1'(p)) &&
                       (primary_target.port == 2'(q))) begin
            slot_valid[p][q]   <= 1'b1;
            slot_primary[p][q] <= 1'b1;
          end else if (cand_valid[p*BK_PORTS+q]) begin
            slot_valid[p][q]   <= 1'b1;
            slot_primary[p][q] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < BK_PIPES; p++) begin
      for (int q = 0; q < BK_PORTS; q++) begin
        if (!slot_valid[p][q]) begin
          if (primary_load && (entry_pipe[primary_index] == 1'(p)) && (primary_target.port == 2'(q))) begin
            slot_op[p][q]     <= primary_op;
            slot_entry[p][q]  <= primary_index;
            slot_sector[p][q] <= primary_sector;
          end else begin
            slot_op[p][q] <= cand_op[p*BK_PORTS+q];
          end
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < BK_PIPES; p++) begin
      rep_valid[p] = slot_valid[p];
      for (int q = 0; q < BK_PORTS; q++) rep_op[p][q] = slot_op[p][q];
    end
  end

  // a granted deferred primary completes at its T3, three cycles after the grant, because it never parks,
  // and its waiters wake then rather than at the install that kept the sector pending
  logic [BK_LINE_W-1:0] primary_grant_line[BK_PIPES];
  logic [BK_PIPES-1:0] primary_grant;
  index_t primary_grant_entry[BK_PIPES];
  logic [1:0] primary_grant_sector[BK_PIPES];

  always_comb begin
    for (int p = 0; p < BK_PIPES; p++) begin
      primary_grant[p] = 1'b0;
      primary_grant_entry[p] = '0;
      primary_grant_sector[p] = '0;
      primary_grant_line[p] = '0;
      for (int q = 0; q < BK_PORTS; q++) begin
        if (slot_valid[p][q] && slot_primary[p][q] && rep_grant[p][q]) begin
          primary_grant[p] = 1'b1;
          primary_grant_entry[p] = slot_entry[p][q];
          primary_grant_sector[p] = slot_sector[p][q];
          primary_grant_line[p] = slot_op[p][q].line;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < BK_PIPES; p++) primary_flight[p] <= '0;
    end else begin
      for (int p = 0; p < BK_PIPES; p++) begin
        primary_flight[p] <= {primary_flight[p][PRIMARY_STAGES-2:0], primary_grant[p]};
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < BK_PIPES; p++) begin
      primary_flight_entry[p][0]  <= primary_grant_entry[p];
      primary_flight_sector[p][0] <= primary_grant_sector[p];
      primary_flight_line[p][0]   <= primary_grant_line[p];
      for (int k = 1; k < PRIMARY_STAGES; k++) begin
        primary_flight_entry[p][k]  <= primary_flight_entry[p][k-1];
        primary_flight_sector[p][k] <= primary_flight_sector[p][k-1];
        primary_flight_line[p][k]   <= primary_flight_line[p][k-1];
      end
    end
  end

  always_comb begin
    for (int p = 0; p < BK_PIPES; p++) begin
      primary_done[p] = primary_flight[p][PRIMARY_STAGES-1];
      primary_done_index[p] = primary_flight_entry[p][PRIMARY_STAGES-1];
      primary_done_sector[p] = primary_flight_sector[p][PRIMARY_STAGES-1];
    end
  end

`ifndef SYNTHESIS
  for (genvar p = 0; p < BK_PIPES; p++) begin : g_check
    for (genvar q = 0; q < BK_PORTS; q++) begin : g_slot
      a_replay_stable :
      assert property (@(posedge clk) disable iff (!rst_n)
          rep_valid[p][q] && !rep_grant[p][q] |=> rep_valid[p][q]);
    end
    a_primary_report :
    assert property (@(posedge clk) disable iff (!rst_n)
        park_valid[p] && park[p].done && park[p].op.kind == BK_KIND_PRIMARY |-> primary_done[p] &&
        primary_done_index[p] == index_t'(park[p].op.mshr));
    a_primary_not_parked :
    assert property (@(posedge clk) disable iff (!rst_n)
        park_valid[p] && park[p].op.kind == BK_KIND_PRIMARY |-> !park[p].park);
  end
`endif

`ifndef SYNTHESIS
  // a replay slot that is not a deferred primary holds a request of its own port from its own buffer
  for (genvar p = 0; p < BK_PIPES; p++) begin : g_slot_check
    for (genvar q = 0; q < BK_PORTS; q++) begin : g_port
      a_slot_own_port :
      assert property (@(posedge clk) disable iff (!rst_n) slot_valid[p][q] && !slot_primary[p][q] |->
        slot_op[p][q].replay && (slot_op[p][q].kind == BK_KIND_REQ) && (slot_op[p][q].port == 2'(q)));
    end
  end
`endif

endmodule
