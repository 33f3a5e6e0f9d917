module bk_home_tt_wake
  import bk_home_pkg::*;
  import bk_home_tt_pkg::*;
#(
    parameter bk_home_cfg_t CFG = BKH_CFG_DEFAULT,
    parameter int unsigned WAY_SLOTS_OUT = 36
) (
    input logic clk,
    input logic rst_n,

    // joins of sector wait lists; tail is the list's tail before the join
    input logic [BKH_SECTORS-1:0]                  app_valid,
    input logic [BKH_SECTORS-1:0]                  app_link,
    input logic [BKH_SECTORS-1:0][BKH_ENTRY_W-1:0] app_entry,
    input logic [BKH_SECTORS-1:0][  BKH_REC_W-1:0] app_tail,
    input logic [  BKH_REC_W-1:0]                  app_rec,

    // a sector whose transaction ended with waiters
    input  logic                                                       hc_valid,
    input  logic [BKH_ENTRY_W-1:0]                                     hc_entry,
    input  logic [            1:0]                                     hc_sector,
    input  logic [  BKH_REC_W-1:0]                                     hc_head,
    input  logic [  BKH_REC_W-1:0]                                     hc_tail,
    // registered copies of the head's record index, one per link array
    input  logic [BKH_SECTORS-1:0][$clog2(CFG.agents*BKH_REQ_IDS)-1:0] hc_head_addr,
    output logic                                                       hc_take,

    // its oldest waiter takes it, one cycle later
    output logic                   hp_valid,
    output logic [BKH_ENTRY_W-1:0] hp_entry,
    output logic [            1:0] hp_sector,
    output logic [  BKH_REC_W-1:0] hp_next,
    output logic                   hp_last,

    // the command: waits for an entry or for a way of its set, a join of a sector that has
    // ended, and a woken request coming back
    input logic                   cmd_ent_push,
    input logic                   cmd_way_push,
    input logic                   cmd_direct_push,
    input logic                   cmd_woken,
    input logic [  BKH_REC_W-1:0] cmd_rec,
    input logic [BKH_SECTORS-1:0] cmd_mask,
    input logic [BKH_SECTORS-1:0] cmd_req_mask,
    input logic [BKH_SECTORS-1:0] cmd_direct_mask,
    input logic [  BKH_SET_W-1:0] cmd_set,

    // an entry ended, and the free entries
    input logic                   end_valid,
    input logic [  BKH_SET_W-1:0] end_set,
    input logic [BKH_ENTRY_W-1:0] free_txns,
    input logic [BKH_ENTRY_W-1:0] free_evicts,

    // request table of ingress
    output logic                       rec_read,
    output logic     [  BKH_REC_W-1:0] rec_id,
    output logic     [BKH_SECTORS-1:0] rec_mask,
    input  bkh_req_t                   rec,

    // woken requests to the pipe
    output logic    wake_valid,
    input  logic    wake_ready,
    output bkh_op_t wake,

    // a request waits for an entry, or was woken for one and is still on its way
    output logic entry_waiting,

    // sets with a request that waits for a way, or was woken for one and is on its way
    output logic [      WAY_SLOTS_OUT-1:0]                          way_slot_valid,
    output logic [      WAY_SLOTS_OUT-1:0][$clog2(CFG.sf_sets)-1:0] way_slot_set,
    output logic                                                    way_pend_valid,
    output logic [$clog2(CFG.sf_sets)-1:0]                          way_pend_set
);

  localparam int unsigned RECS = CFG.agents * BKH_REQ_IDS;
  localparam int unsigned REC_IDX_W = $clog2(RECS);
  localparam int unsigned WAY_SLOTS = WAY_SLOTS_OUT;
  localparam int unsigned WAY_IDX_W = $clog2(WAY_SLOTS);
  localparam int unsigned SET_BITS = $clog2(CFG.sf_sets);
  localparam int unsigned CREDIT_W = 4;
  localparam int unsigned WAKE_DEPTH = 4;
  // wakes of one record on their way, at most one per request of the record
  localparam int unsigned WOKEN_W = $clog2(BKH_SECTORS + 1);

  typedef enum logic [1:0] {
    SRC_DIRECT = 2'd0,
    SRC_SECTOR = 2'd1,
    SRC_WAY    = 2'd2,
    SRC_ENTRY  = 2'd3
  } src_e;

  // A listed waiter with the sectors of its request and its record index, so that no list
  // address is summed on a late net. A node kept for the next request of a record that a way
  // credit has woken is paid, and launches from its way list without another credit.
  typedef struct packed {
    bkh_tt_waiter_t         waiter;
    logic [BKH_SECTORS-1:0] req_mask;
    logic [REC_IDX_W-1:0]   index;
    logic                   paid;
  } node_t;

  typedef struct packed {
    logic                 valid;
    logic                 listed;
    logic [CREDIT_W-1:0]  inflight;
    logic [SET_BITS-1:0]  set;
    node_t                head;
    logic [BKH_REC_W-1:0] tail;
    logic [REC_IDX_W-1:0] tail_index;
    logic [CREDIT_W-1:0]  credit;
  } way_list_t;

  function automatic logic [REC_IDX_W-1:0] rec_index(input logic [BKH_REC_W-1:0] rec_value);
    return REC_IDX_W'(rec_value[BKH_REC_W-1:BKH_TXN_W]) * REC_IDX_W'(BKH_REQ_IDS) +
        REC_IDX_W'(rec_value[BKH_TXN_W-1:0]);
  endfunction

  // The command reaches the lists one cycle after the tables carry it out, to keep the record
  // lookups off the pipe's command path. entry_waiting and the pending way push cover that
  // cycle for the pipe.
  logic ent_push;
  logic way_push;
  logic direct_push;
  logic woken;
  logic ended;
  logic [BKH_REC_W-1:0] push_rec;
  logic [REC_IDX_W-1:0] push_index;
  logic [BKH_SECTORS-1:0] push_mask;
  logic [BKH_SECTORS-1:0] push_req_mask;
  logic [BKH_SECTORS-1:0] direct_mask;
  logic [BKH_SET_W-1:0] push_set;
  logic [BKH_SET_W-1:0] ended_set;
  logic ent_front;
  logic way_front;
  logic [BKH_SET_W-1:0] way_set;
  bkh_tt_waiter_t ent_waiter;
  bkh_tt_waiter_t way_waiter;
  bkh_tt_waiter_t direct_waiter;
  logic [WAY_SLOTS-1:0] set_match;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_push <= 1'b0;
      way_push <= 1'b0;
      direct_push <= 1'b0;
      woken <= 1'b0;
      ended <= 1'b0;
    end else begin
      ent_push <= cmd_ent_push;
      way_push <= cmd_way_push;
      direct_push <= cmd_direct_push;
      woken <= cmd_woken;
      ended <= end_valid;
    end
  end

  always_ff @(posedge clk) begin
    push_rec <= cmd_rec;
    push_index <= rec_index(cmd_rec);
    push_mask <= cmd_mask;
    push_req_mask <= cmd_req_mask;
    direct_mask <= cmd_direct_mask;
    push_set <= cmd_set;
    ended_set <= end_set;
  end

  assign ent_front = woken;
  assign way_front = woken;
  assign way_set = push_set;
  assign ent_waiter = '{rec: push_rec, mask: push_mask};
  assign way_waiter = '{rec: push_rec, mask: push_mask};
  assign direct_waiter = '{rec: push_rec, mask: direct_mask};

  // launch stage
  logic stage_valid;
  src_e stage_src;
  logic [BKH_ENTRY_W-1:0] stage_entry;
  logic [1:0] stage_sector;
  logic [WAY_IDX_W-1:0] stage_way;
  bkh_tt_waiter_t stage_waiter;
  logic stage_single;
  logic stage_append;
  logic [BKH_REC_W-1:0] stage_append_rec;
  logic stage_forward;
  logic [BKH_REC_W-1:0] stage_forward_rec;
  logic stage_keep;
  node_t stage_keep_node;

  // lists of whole requests
  logic ent_valid;
  node_t ent_head;
  logic [BKH_REC_W-1:0] ent_tail;
  logic [REC_IDX_W-1:0] ent_tail_index;
  way_list_t way_q[WAY_SLOTS];
  logic [WOKEN_W-1:0] entry_woken[CFG.agents][BKH_REQ_IDS];
  logic [BKH_ENTRY_W-1:0] entry_inflight;

  // sector link arrays, one per sector
  //
  // A join's link write is registered and lands one cycle after the command, to keep the
  // command's entry lookup off the macros. A take in that cycle reads the old word, so the
  // joining record is forwarded when the take reads the link being written.
  logic [BKH_SECTORS-1:0][BKH_REC_W-1:0] sector_next;
  logic [BKH_SECTORS-1:0] join_write;
  logic [BKH_SECTORS-1:0][REC_IDX_W-1:0] join_index;
  // one copy of the joining record per array and one for the forward
  (* keep *) logic [BKH_SECTORS-1:0][BKH_REC_W-1:0] join_rec;
  (* keep *) logic [BKH_REC_W-1:0] join_forward_rec;
  logic join_forward;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      join_write <= '0;
    end else begin
      join_write <= app_valid & app_link;
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < BKH_SECTORS; s++) begin
      join_index[s] <= rec_index(app_tail[s]);
      join_rec[s]   <= app_rec;
    end
    join_forward_rec <= app_rec;
  end

  assign join_forward = join_write[hc_sector] && (join_index[hc_sector] == hc_head_addr[hc_sector]);

  for (genvar s = 0; s < BKH_SECTORS; s++) begin : g_links
    logic read;
    assign read = hc_take && (hc_sector == 2'(s));

    bk_ram_2p #(
        .DEPTH(RECS),
        .WIDTH(BKH_REC_W)
    ) u_links (
        .clk  (clk),
        .re   (read),
        .raddr(hc_head_addr[s]),
        .rdata(sector_next[s]),
        .we   (join_write[s]),
        .waddr(join_index[s]),
        .wdata(join_rec[s])
    );
  end

  // links of the entry and way lists, each carrying the next waiter's sectors
  logic list_read;
  logic [REC_IDX_W-1:0] list_raddr;
  node_t list_next;
  logic list_write;
  logic [REC_IDX_W-1:0] list_waddr;
  node_t list_wdata;

  bk_ram_2p #(
      .DEPTH(RECS),
      .WIDTH($bits(node_t))
  ) u_list_links (
      .clk  (clk),
      .re   (list_read),
      .raddr(list_raddr),
      .rdata(list_next),
      .we   (list_write),
      .waddr(list_waddr),
      .wdata(list_wdata)
  );

  // direct wakes of joins that found the sector free
  logic direct_in_ready;
  logic direct_out_valid;
  logic direct_out_ready;
  bkh_tt_waiter_t direct_out;
  logic direct_spill;
  logic [2:0] direct_level;

  bk_fifo #(
      .T    (bkh_tt_waiter_t),
      .DEPTH(4)
  ) u_direct (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (direct_push && direct_in_ready),
      .in_ready (direct_in_ready),
      .in_data  (direct_waiter),
      .out_valid(direct_out_valid),
      .out_ready(direct_out_ready),
      .out_data (direct_out),
      .level    (direct_level)
  );

  assign direct_spill = direct_push && !direct_in_ready;

  // way list lookup
  //
  // The set compare of the push is registered with the command (set_match), so the lookup
  // starts from flops. A set has at most one valid slot, so the hits are one-hot.
  logic [WAY_SLOTS-1:0] way_valid;
  logic [WAY_SLOTS-1:0] way_hits;
  logic way_hit;
  logic way_room;
  logic [WAY_SLOTS-1:0] way_free_first;
  logic [WAY_SLOTS-1:0] push_slot;
  logic [WAY_SLOTS-1:0] way_cands;
  logic [WAY_SLOTS-1:0] way_cand_first;
  logic way_cand;
  logic [WAY_IDX_W-1:0] way_cand_index;
  logic way_to_entry;
  logic [WAY_SLOTS-1:0] stage_way_onehot;
  node_t way_cand_head;
  logic way_cand_single;

  always_comb begin
    for (int w = 0; w < WAY_SLOTS; w++) begin
      way_valid[w] = way_q[w].valid;
      way_hits[w] = way_q[w].valid && set_match[w];
      way_cands[w] = way_q[w].listed && ((way_q[w].credit != '0) || way_q[w].head.paid) &&
          !(stage_valid && (stage_src == SRC_WAY) && stage_way_onehot[w]) &&
          !(way_push && way_hits[w]);
    end
    way_hit = way_hits != '0;
    way_room = way_valid != '1;
    way_free_first = ~way_valid & (way_valid + WAY_SLOTS'(1));
    push_slot = way_hit ? way_hits : way_free_first;
    way_cand = way_cands != '0;
    way_cand_first = way_cands & (~way_cands + WAY_SLOTS'(1));
    way_to_entry = way_push && !way_hit && !way_room;
  end

  always_comb begin
    way_cand_index  = '0;
    way_cand_head   = '0;
    way_cand_single = 1'b0;
    for (int w = 0; w < WAY_SLOTS; w++) begin
      if (way_cand_first[w]) begin
        way_cand_index  = way_cand_index | WAY_IDX_W'(w);
        way_cand_head   = way_cand_head | way_q[w].head;
        way_cand_single = way_cand_single | (way_q[w].tail == way_q[w].head.waiter.rec);
      end
    end
  end

  // A record is on the entry and way lists once. Sectors of the record that wait while it is
  // listed are kept in a small table, one place per record, with the sectors of the request
  // that each of them belongs to. A launch of the node takes the sectors of the node's own
  // request alone. When sectors of another request are left, the node stays at the head of
  // its list as the next of those requests, so that every wake is one request.
  localparam int unsigned EXTRA = 16;

  typedef struct packed {
    logic                                    valid;
    logic [BKH_REC_W-1:0]                    rec;
    logic [BKH_SECTORS-1:0]                  mask;
    logic [BKH_SECTORS-1:0][BKH_SECTORS-1:0] req_mask;
  } extra_t;

  logic [RECS-1:0] in_list;
  extra_t extra_q[EXTRA];
  logic list_push_any;
  bkh_tt_waiter_t push_request;
  logic merge;
  logic extra_hit;
  logic [$clog2(EXTRA)-1:0] extra_hit_index;
  logic extra_room;
  logic [$clog2(EXTRA)-1:0] extra_free_index;
  logic [$clog2(EXTRA)-1:0] extra_index;

  // places of the two list heads that can launch, looked up before the launch pick
  logic [EXTRA-1:0] way_extra_hits;
  logic [EXTRA-1:0] ent_extra_hits;
  extra_t way_extra;
  extra_t ent_extra;
  logic [BKH_SECTORS-1:0] way_extra_mask;
  logic [BKH_SECTORS-1:0] ent_extra_mask;

  always_comb begin
    way_extra = '0;
    ent_extra = '0;
    for (int x = 0; x < EXTRA; x++) begin
      way_extra_hits[x] = extra_q[x].valid && (extra_q[x].rec == way_cand_head.waiter.rec);
      ent_extra_hits[x] = extra_q[x].valid && (extra_q[x].rec == ent_head.waiter.rec);
      if (way_extra_hits[x]) way_extra = way_extra | extra_q[x];
      if (ent_extra_hits[x]) ent_extra = ent_extra | extra_q[x];
    end
  end

  // Sectors of one request are told apart by equal request masks. Two open requests of a
  // record never have equal masks, but their masks can overlap once sectors have closed.
  function automatic logic [BKH_SECTORS-1:0] same_request(
      input logic [BKH_SECTORS-1:0] mask, input logic [BKH_SECTORS-1:0][BKH_SECTORS-1:0] req_masks,
      input logic [BKH_SECTORS-1:0] req_mask);
    logic [BKH_SECTORS-1:0] sectors;
    for (int s = 0; s < BKH_SECTORS; s++) sectors[s] = mask[s] && (req_masks[s] == req_mask);
    return sectors;
  endfunction

  assign way_extra_mask = same_request(way_extra.mask, way_extra.req_mask, way_cand_head.req_mask);
  assign ent_extra_mask = same_request(ent_extra.mask, ent_extra.req_mask, ent_head.req_mask);

  // the request that a kept node goes on with
  function automatic node_t next_node(
      input logic [BKH_SECTORS-1:0] rest, input logic [BKH_SECTORS-1:0][BKH_SECTORS-1:0] req_masks,
      input logic [BKH_REC_W-1:0] record, input logic [REC_IDX_W-1:0] index);
    node_t node;
    node.waiter.rec = record;
    node.req_mask = req_masks[bkh_tt_first(rest)];
    node.waiter.mask = same_request(rest, req_masks, node.req_mask);
    node.index = index;
    node.paid = 1'b1;
    return node;
  endfunction

  logic [BKH_SECTORS-1:0] way_rest;
  logic [BKH_SECTORS-1:0] ent_rest;
  node_t way_next_node;
  node_t ent_next_node;

  assign way_rest = way_extra.mask & ~way_extra_mask;
  assign ent_rest = ent_extra.mask & ~ent_extra_mask;
  assign way_next_node = next_node(
      way_rest, way_extra.req_mask, way_cand_head.waiter.rec, way_cand_head.index
  );
  assign ent_next_node = next_node(
      ent_rest, ent_extra.req_mask, ent_head.waiter.rec, ent_head.index
  );

  assign list_push_any = ent_push || way_push || direct_spill;

  always_comb begin
    push_request = ent_waiter;
    if (direct_spill) push_request = direct_waiter;
    if (way_push) push_request = way_waiter;
    merge = list_push_any && in_list[push_index];
    extra_hit = 1'b0;
    extra_hit_index = '0;
    extra_room = 1'b0;
    extra_free_index = '0;
    for (int x = EXTRA - 1; x >= 0; x--) begin
      if (extra_q[x].valid && (extra_q[x].rec == push_request.rec)) begin
        extra_hit = 1'b1;
        extra_hit_index = $clog2(EXTRA)'(x);
      end
      if (!extra_q[x].valid) begin
        extra_room = 1'b1;
        extra_free_index = $clog2(EXTRA)'(x);
      end
    end
  end

  assign extra_index = extra_hit ? extra_hit_index : extra_free_index;

  // launch pick
  logic [3:0] src_req;
  logic [3:0] src_grant;
  logic room;
  logic launch;
  logic avail;
  logic sector_blocked;
  logic entry_pushing;

  logic [$clog2(WAKE_DEPTH+1)-1:0] wake_level;

  assign room = (32'(wake_level) + 32'(stage_valid)) < WAKE_DEPTH;
  // entry waiters are woken only for entries that no earlier woken waiter will take
  assign avail = (free_txns > entry_inflight) && (free_evicts > entry_inflight);
  assign entry_pushing = ent_push || direct_spill || way_to_entry;

  assign sector_blocked = stage_valid && (stage_src == SRC_SECTOR) && (stage_entry == hc_entry) &&
      (stage_sector == hc_sector);

  assign src_req[SRC_DIRECT] = room && direct_out_valid;
  assign src_req[SRC_SECTOR] = room && hc_valid && !sector_blocked;
  assign src_req[SRC_WAY] = room && way_cand && !list_push_any;
  // a launch changes the place of its record, so a way push of the same record holds it
  assign src_req[SRC_ENTRY] = room && ent_valid && avail && !entry_pushing &&
      !(way_push && (push_index == ent_head.index)) &&
      !(stage_valid && (stage_src == SRC_ENTRY));
  assign launch = src_req != '0;

  bk_rr_arb #(
      .N(4)
  ) u_src_arb (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (src_req),
      .grant(src_grant),
      .take (launch)
  );

  assign hc_take = src_grant[SRC_SECTOR];
  assign direct_out_ready = src_grant[SRC_DIRECT];

  // launch: request table read, link read
  bkh_tt_waiter_t launch_waiter;

  always_comb begin
    launch_waiter = '0;
    unique case (1'b1)
      src_grant[SRC_DIRECT]: launch_waiter = direct_out;
      src_grant[SRC_SECTOR]: begin
        launch_waiter.rec  = hc_head;
        launch_waiter.mask = BKH_SECTORS'(1) << hc_sector;
      end
      src_grant[SRC_WAY]: begin
        launch_waiter = way_cand_head.waiter;
        launch_waiter.mask = launch_waiter.mask | way_extra_mask;
      end
      src_grant[SRC_ENTRY]: begin
        launch_waiter = ent_head.waiter;
        launch_waiter.mask = launch_waiter.mask | ent_extra_mask;
      end
      default: launch_waiter = '0;
    endcase
  end

  // record index of a list pop, and whether its node stays for another request
  logic list_pop_launch;
  logic [REC_IDX_W-1:0] launch_index;
  logic [BKH_SECTORS-1:0] launch_rest;
  node_t launch_next_node;
  logic launch_keep;
  logic [BKH_SECTORS-1:0] launch_left;

  assign list_pop_launch = src_grant[SRC_WAY] || src_grant[SRC_ENTRY];
  assign launch_index = src_grant[SRC_WAY] ? way_cand_head.index : ent_head.index;
  assign launch_rest = src_grant[SRC_WAY] ? way_rest : ent_rest;
  assign launch_next_node = src_grant[SRC_WAY] ? way_next_node : ent_next_node;
  assign launch_keep = list_pop_launch && (launch_rest != '0);
  assign launch_left = launch_rest & ~launch_next_node.waiter.mask;

  assign rec_read = launch;
  assign rec_id = launch_waiter.rec;
  assign rec_mask = launch_waiter.mask;
  assign list_read = list_pop_launch;
  assign list_raddr = launch_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
    end else begin
      stage_valid <= launch;
    end
  end

  always_ff @(posedge clk) begin
    if (launch) begin
      stage_waiter <= launch_waiter;
      stage_entry <= hc_entry;
      stage_sector <= hc_sector;
      stage_way <= way_cand_index;
      stage_way_onehot <= way_cand_first;
      stage_src <= SRC_DIRECT;
      stage_single <= 1'b1;
      stage_append <= 1'b0;
      stage_append_rec <= app_rec;
      stage_forward <= 1'b0;
      stage_forward_rec <= join_forward_rec;
      stage_keep <= launch_keep;
      stage_keep_node <= launch_next_node;
      if (src_grant[SRC_SECTOR]) begin
        stage_src <= SRC_SECTOR;
        stage_single <= hc_tail == hc_head;
        stage_append <= app_valid[hc_sector] && (app_entry[hc_sector] == hc_entry);
        stage_forward <= join_forward;
      end else if (src_grant[SRC_WAY]) begin
        stage_src <= SRC_WAY;
        stage_single <= way_cand_single;
      end else if (src_grant[SRC_ENTRY]) begin
        stage_src <= SRC_ENTRY;
        stage_single <= ent_tail == ent_head.waiter.rec;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_list <= '0;
      for (int x = 0; x < EXTRA; x++) extra_q[x].valid <= 1'b0;
    end else begin
      if (list_pop_launch) begin
        if (!launch_keep) in_list[launch_index] <= 1'b0;
        for (int x = 0; x < EXTRA; x++) begin
          if ((src_grant[SRC_WAY] && way_extra_hits[x]) || (src_grant[SRC_ENTRY] && ent_extra_hits[x])) begin
            extra_q[x].mask <= launch_left;
            if (launch_left == '0) extra_q[x].valid <= 1'b0;
          end
        end
      end
      if (list_push_any && !merge) begin
        in_list[push_index] <= 1'b1;
      end
      if (merge) begin
        if (extra_hit) begin
          extra_q[extra_hit_index].mask <= extra_q[extra_hit_index].mask | push_request.mask;
        end else begin
          extra_q[extra_free_index].valid <= 1'b1;
          extra_q[extra_free_index].rec   <= push_request.rec;
          extra_q[extra_free_index].mask  <= push_request.mask;
        end
        for (int s = 0; s < BKH_SECTORS; s++) begin
          if (push_request.mask[s]) begin
            extra_q[extra_index].req_mask[s] <= push_req_mask;
          end
        end
      end
    end
  end

  // pop completion of a sector list
  assign hp_valid  = stage_valid && (stage_src == SRC_SECTOR);
  assign hp_entry  = stage_entry;
  assign hp_sector = stage_sector;
  // A join in the cycle of the take writes the link of the old tail, which the take read
  // before the write. A lone waiter's next is then the joining record.
  always_comb begin
    if (stage_single && stage_append) begin
      hp_next = stage_append_rec;
    end else if (stage_forward) begin
      hp_next = stage_forward_rec;
    end else begin
      hp_next = sector_next[stage_sector];
    end
  end

  assign hp_last = stage_single && !stage_append;

  // woken request to the pipe
  bkh_op_t wake_in;
  logic wake_in_ready;

  always_comb begin
    wake_in = '0;
    wake_in.kind = BKH_OP_REQ;
    wake_in.woken = 1'b1;
    wake_in.wake_mask = stage_waiter.mask;
    wake_in.req = rec;
  end

  bk_fifo #(
      .T    (bkh_op_t),
      .DEPTH(WAKE_DEPTH)
  ) u_wake (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stage_valid),
      .in_ready (wake_in_ready),
      .in_data  (wake_in),
      .out_valid(wake_valid),
      .out_ready(wake_ready),
      .out_data (wake),
      .level    (wake_level)
  );


  // entry and way lists: pop completion, then this cycle's push
  logic ent_pop;
  logic way_pop;
  logic ent_keep;
  logic way_keep;
  logic list_front;
  logic [REC_IDX_W-1:0] list_tail_index;
  logic list_empty_after;
  node_t list_head_after;
  node_t push_node;
  logic push_entry;
  logic push_way;
  logic push_way_listed;
  logic push_way_popped;
  logic [REC_IDX_W-1:0] push_way_tail_index;
  node_t push_way_head;

  assign ent_pop = stage_valid && (stage_src == SRC_ENTRY) && !stage_keep;
  assign way_pop = stage_valid && (stage_src == SRC_WAY) && !stage_keep;
  assign ent_keep = stage_valid && (stage_src == SRC_ENTRY) && stage_keep;
  assign way_keep = stage_valid && (stage_src == SRC_WAY) && stage_keep;
  assign push_entry = entry_pushing && !merge;
  assign push_way = way_push && (way_hit || way_room) && !merge;

  // list of the pushed slot, selected by the one-hot slot
  always_comb begin
    push_way_listed = 1'b0;
    push_way_popped = 1'b0;
    push_way_tail_index = '0;
    push_way_head = '0;
    for (int w = 0; w < WAY_SLOTS; w++) begin
      if (push_slot[w]) begin
        push_way_listed = push_way_listed | way_q[w].listed;
        push_way_popped = push_way_popped | stage_way_onehot[w];
        push_way_tail_index = push_way_tail_index | way_q[w].tail_index;
        push_way_head = push_way_head | way_q[w].head;
      end
    end
  end

  always_comb begin
    push_node  = '{waiter: ent_waiter, req_mask: push_req_mask, index: push_index, paid: 1'b0};
    list_front = ent_push && ent_front;
    if (direct_spill) begin
      push_node.waiter = direct_waiter;
      list_front = 1'b0;
    end
    if (way_push) begin
      push_node.waiter = way_waiter;
      list_front = way_front && !way_to_entry;
    end

    // state of the list pushed to, after a pop completing in this cycle
    if (push_entry) begin
      list_tail_index = ent_tail_index;
      list_empty_after = !ent_valid || (ent_pop && stage_single);
      list_head_after  = ent_keep ? stage_keep_node : (ent_pop && !stage_single) ? list_next : ent_head;
    end else begin
      list_tail_index = push_way_tail_index;
      list_empty_after = !way_hit || !push_way_listed || (way_pop && push_way_popped && stage_single);
      list_head_after = (way_keep && push_way_popped) ? stage_keep_node
          : (way_pop && push_way_popped && !stage_single) ? list_next : push_way_head;
    end

    list_write = (push_entry || push_way) && !list_empty_after;
    list_waddr = list_front ? push_index : list_tail_index;
    list_wdata = list_front ? list_head_after : push_node;
  end

  // set compare of the next push, against the slot sets as this cycle leaves them
  always_ff @(posedge clk) begin
    for (int w = 0; w < WAY_SLOTS; w++) begin
      if (push_way && push_slot[w]) begin
        set_match[w] <= way_set[SET_BITS-1:0] == cmd_set[SET_BITS-1:0];
      end else begin
        set_match[w] <= way_q[w].set == cmd_set[SET_BITS-1:0];
      end
    end
  end

  // way waiters on their way through the pipe keep their set's slot
  logic [WOKEN_W-1:0] way_woken[RECS];
  logic [REC_IDX_W-1:0] way_back_index;
  logic way_back;
  logic [CREDIT_W-1:0] inflight_next[WAY_SLOTS];
  logic [WAY_SLOTS-1:0] listed_next;

  assign way_back_index = push_index;
  assign way_back = woken && (way_woken[way_back_index] != '0);

  always_comb begin
    for (int w = 0; w < WAY_SLOTS; w++) begin
      inflight_next[w] = way_q[w].inflight;
      if (src_grant[SRC_WAY] && way_cand_first[w]) begin
        inflight_next[w] = inflight_next[w] + CREDIT_W'(1);
      end
      if (way_back && way_hits[w] && (way_q[w].inflight != '0)) begin
        inflight_next[w] = inflight_next[w] - CREDIT_W'(1);
      end
      listed_next[w] = (way_q[w].listed && !(way_pop && stage_single && stage_way_onehot[w])) ||
          (push_way && push_slot[w]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int r = 0; r < RECS; r++) way_woken[r] <= '0;
    end else begin
      for (int r = 0; r < RECS; r++) begin
        way_woken[r] <= way_woken[r] +
            WOKEN_W'(src_grant[SRC_WAY] && (way_cand_head.index == REC_IDX_W'(r))) -
            WOKEN_W'(way_back && (way_back_index == REC_IDX_W'(r)));
      end
    end
  end

  always_comb begin
    for (int w = 0; w < WAY_SLOTS; w++) begin
      way_slot_valid[w] = way_q[w].valid;
      way_slot_set[w]   = way_q[w].set;
    end
  end

  assign way_pend_valid = push_way;
  assign way_pend_set   = push_set[SET_BITS-1:0];

  // ended entries give the waiters of their set one try each
  logic [CREDIT_W-1:0] credit_next[WAY_SLOTS];

  always_comb begin
    for (int w = 0; w < WAY_SLOTS; w++) begin
      credit_next[w] = way_q[w].credit;
      if (src_grant[SRC_WAY] && way_cand_first[w] && !way_q[w].head.paid) begin
        credit_next[w] = credit_next[w] - CREDIT_W'(1);
      end
      if (ended && way_q[w].listed && (way_q[w].set == ended_set[SET_BITS-1:0]) &&
          (credit_next[w] != '1)) begin
        credit_next[w] = credit_next[w] + CREDIT_W'(1);
      end
      if ((way_pop && stage_single && stage_way_onehot[w]) ||
          (push_way && !way_hit && push_slot[w])) begin
        credit_next[w] = '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_valid <= 1'b0;
      for (int w = 0; w < WAY_SLOTS; w++) begin
        way_q[w].valid <= 1'b0;
        way_q[w].listed <= 1'b0;
        way_q[w].inflight <= '0;
        way_q[w].credit <= '0;
      end
    end else begin
      // pops
      if (ent_pop) begin
        if (stage_single) begin
          ent_valid <= 1'b0;
        end else begin
          ent_head <= list_next;
        end
      end
      if (ent_keep) ent_head <= stage_keep_node;
      if (way_pop) begin
        if (stage_single) begin
          way_q[stage_way].listed <= 1'b0;
        end else begin
          way_q[stage_way].head <= list_next;
        end
      end
      if (way_keep) way_q[stage_way].head <= stage_keep_node;
      for (int w = 0; w < WAY_SLOTS; w++) begin
        way_q[w].credit   <= credit_next[w];
        way_q[w].inflight <= inflight_next[w];
        if (!listed_next[w] && (inflight_next[w] == '0)) begin
          way_q[w].valid <= 1'b0;
        end
      end

      // pushes
      if (push_entry) begin
        ent_valid <= 1'b1;
        if (list_empty_after) begin
          ent_head <= push_node;
          ent_tail <= push_node.waiter.rec;
          ent_tail_index <= push_index;
        end else if (list_front) begin
          ent_head <= push_node;
        end else begin
          ent_tail <= push_node.waiter.rec;
          ent_tail_index <= push_index;
        end
      end
      for (int w = 0; w < WAY_SLOTS; w++) begin
        if (push_way && push_slot[w]) begin
          way_q[w].valid <= 1'b1;
          way_q[w].listed <= 1'b1;
          way_q[w].set <= way_set[SET_BITS-1:0];
          if (list_empty_after) begin
            way_q[w].head <= push_node;
            way_q[w].tail <= push_node.waiter.rec;
            way_q[w].tail_index <= push_index;
          end else if (list_front) begin
            way_q[w].head <= push_node;
          end else begin
            way_q[w].tail <= push_node.waiter.rec;
            way_q[w].tail_index <= push_index;
          end
        end
      end
    end
  end

  // entry waiters on their way through the pipe
  //
  // The return of a woken entry waiter is taken from the command itself, not from the
  // registered copy, so that entry_waiting falls in the cycle after the command. The counts
  // are kept per agent to leave the record index arithmetic off this path. A record can be
  // woken from the entry list again before its first wake is back, so each record counts its
  // wakes on their way rather than holding one flag.
  logic [BKH_AGENT_W-1:0] launch_agent;
  logic [BKH_TXN_W-1:0] launch_txn;
  logic [BKH_AGENT_W-1:0] back_agent;
  logic [BKH_TXN_W-1:0] back_txn;
  logic woken_back;

  assign launch_agent = ent_head.waiter.rec[BKH_REC_W-1:BKH_TXN_W];
  assign launch_txn = ent_head.waiter.rec[BKH_TXN_W-1:0];
  assign back_agent = cmd_rec[BKH_REC_W-1:BKH_TXN_W];
  assign back_txn = cmd_rec[BKH_TXN_W-1:0];
  assign woken_back = cmd_woken && (entry_woken[back_agent][back_txn] != '0);
  // a way push always finds a slot, so only these pushes reach the entry list
  assign entry_waiting = ent_valid || (entry_inflight != '0) || ent_push || direct_spill;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int a = 0; a < CFG.agents; a++) begin
        for (int t = 0; t < BKH_REQ_IDS; t++) entry_woken[a][t] <= '0;
      end
      entry_inflight <= '0;
    end else begin
      for (int a = 0; a < CFG.agents; a++) begin
        for (int t = 0; t < BKH_REQ_IDS; t++) begin
          entry_woken[a][t] <= entry_woken[a][t] +
              WOKEN_W'(src_grant[SRC_ENTRY] && (launch_agent == BKH_AGENT_W'(a)) &&
                       (launch_txn == BKH_TXN_W'(t))) -
              WOKEN_W'(woken_back && (back_agent == BKH_AGENT_W'(a)) &&
                       (back_txn == BKH_TXN_W'(t)));
        end
      end
      entry_inflight <= entry_inflight + BKH_ENTRY_W'(src_grant[SRC_ENTRY]) - BKH_ENTRY_W'(woken_back);
    end
  end

`ifndef SYNTHESIS
  a_wake_room :
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid |-> wake_in_ready);
  a_direct_spill :
  assert property (@(posedge clk) disable iff (!rst_n) direct_spill |-> direct_level == 3'd4);
  int woken_count;

  always_comb begin
    woken_count = 0;
    for (int a = 0; a < CFG.agents; a++) begin
      for (int t = 0; t < BKH_REQ_IDS; t++) woken_count += 32'(entry_woken[a][t]);
    end
  end

  a_way_woken_room :
  assert property (@(posedge clk) disable iff (!rst_n) src_grant[SRC_WAY] |-> way_woken[way_cand_head.index] != '1);
  a_woken_count_room :
  assert property (@(posedge clk) disable iff (!rst_n) src_grant[SRC_ENTRY] |-> entry_woken[launch_agent][launch_txn] != '1);
  a_entry_launch_head :
  assert property (@(posedge clk) disable iff (!rst_n) src_grant[SRC_ENTRY] |-> launch_waiter.rec == ent_head.waiter.rec);

  a_inflight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(entry_inflight) == woken_count);
  a_way_slot :
  assert property (@(posedge clk) disable iff (!rst_n) way_push |-> way_hit || way_room);
  a_way_hits_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(way_hits));
  a_ent_index :
  assert property (@(posedge clk) disable iff (!rst_n) ent_valid |-> (ent_head.index == rec_index(
      ent_head.waiter.rec
  )) && (ent_tail_index == rec_index(
      ent_tail
  )));
  localparam int unsigned PAID_BOUND = 256;

  for (genvar w = 0; w < WAY_SLOTS; w++) begin : g_way_checks
    a_set_match :
    assert property (@(posedge clk) disable iff (!rst_n) way_q[w].valid |-> set_match[w] == (way_q[w].set == push_set[SET_BITS-1:0]));
    // a request kept at the head of a way list is woken soon, whatever the set's credit
    a_way_paid_launch :
    assert property (@(posedge clk) disable iff (!rst_n)
        way_q[w].listed && way_q[w].head.paid |-> ##[0:PAID_BOUND] !(way_q[w].listed && way_q[w].head.paid));
    a_way_index :
    assert property (@(posedge clk) disable iff (!rst_n) way_q[w].listed |-> (way_q[w].head.index == rec_index(
        way_q[w].head.waiter.rec
    )) && (way_q[w].tail_index == rec_index(
        way_q[w].tail
    )));
  end
  // every wake is the sectors of one request of its record
  a_launch_one_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      list_pop_launch |-> (launch_waiter.mask & ~(src_grant[SRC_WAY] ? way_cand_head.req_mask : ent_head.req_mask)) == '0);
  a_stage_one_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid |-> (stage_waiter.mask & ~rec.mask) == '0);
  a_keep_sectors :
  assert property (@(posedge clk) disable iff (!rst_n)
      launch_keep |-> (launch_next_node.waiter.mask != '0) && ((launch_next_node.waiter.mask & ~launch_rest) == '0));
  a_push_one_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      list_push_any |-> (push_request.mask & ~push_req_mask) == '0);
  a_extra_room :
  assert property (@(posedge clk) disable iff (!rst_n) merge |-> extra_hit || extra_room);
  a_one_list_push :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({ent_push, way_push, direct_push}));
  a_launch_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(src_grant));
  a_wake_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wake_valid && !wake_ready |=> wake_valid && $stable(
      wake
  ));
  // wait lists keep arrival order: a pop returns the head, and a list never pops empty
  a_entry_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) src_grant[SRC_ENTRY] |-> ent_valid);
  a_way_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) src_grant[SRC_WAY] |-> way_q[way_cand_index].listed);
  a_head_addr :
  assert property (@(posedge clk) disable iff (!rst_n) hc_take |-> hc_head_addr[hc_sector] == rec_index(
      hc_head
  ));
  // the links as a join would write them at once, for the successor of every take
  logic [BKH_REC_W-1:0] link_model [BKH_SECTORS][RECS];
  logic [BKH_REC_W-1:0] take_model;

  always_ff @(posedge clk) begin
    if (hc_take) take_model <= link_model[hc_sector][hc_head_addr[hc_sector]];
    for (int s = 0; s < BKH_SECTORS; s++) begin
      if (app_valid[s] && app_link[s]) link_model[s][rec_index(app_tail[s])] <= app_rec;
    end
  end

  a_link_successor :
  assert property (@(posedge clk) disable iff (!rst_n) hp_valid && !stage_single |-> hp_next == take_model);
  a_sector_pop_head :
  assert property (@(posedge clk) disable iff (!rst_n) hc_take |=> stage_waiter.rec == $past(
      hc_head
  ));
`endif

endmodule
