module bk_tag_decide
  import bk_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // op in T2 and its set, with this cycle's writes applied
    input logic                                                              op_valid,
    input bk_pipe_op_t                                                       op,
    input logic        [CFG.ways-1:0]                                        way_tag_equal,
    input logic        [CFG.ways-1:0]                                        way_in_range,
    input logic        [CFG.ways-1:0][BK_LINE_W-bk_clog2(CFG.sets)-1:0]      way_tags,
    input logic        [CFG.ways-1:0][                  BK_SECTORS-1:0][1:0] way_state,
    input logic        [CFG.ways-1:0][                  BK_SECTORS-1:0]      way_pending,
    input logic        [CFG.ways-1:0]                                        way_active,
    input logic        [CFG.ways-1:0]                                        way_device,
    input logic        [CFG.ways-2:0]                                        plru,
    input logic                                                              bias_device,

    // victim buffer, wait buffers, flips and resources, with the op in T3 forwarded
    input logic [ BK_SECTORS-1:0] held,
    input logic [ BK_SECTORS-1:0] captured,
    input logic [BK_VICTIM_W-1:0] held_victim,
    input logic [   BK_WAY_W-1:0] held_way,
    input logic [ BK_SECTORS-1:0] tracked,
    input logic                   order_conflict,
    input logic [ BK_SECTORS-1:0] failed,
    input logic                   flip_match,
    input logic                   hold_match,
    input logic                   ways_queued,
    input logic                   entries_queued,
    input logic                   line_filling,
    input logic                   mshr_avail_new,
    input logic                   mshr_avail_replay,
    input logic                   vb_avail,
    input logic                   vb_spare,
    input logic [BK_VICTIM_W-1:0] vb_alloc_idx,

    // outcome for T3
    output logic             bank_cmd_valid,
    output bk_bank_cmd_t     bank_cmd,
    output logic             miss_valid,
    output bk_miss_t         miss,
    output logic             park_valid,
    output bk_park_t         park,
    output logic             victim_alloc_valid,
    output bk_victim_alloc_t victim_alloc,
    output logic             victim_take_valid,
    output bk_victim_take_t  victim_take,
    output logic             snp_res_valid,
    output bk_snp_res_t      snp_res,
    output logic             probe_res_valid,
    output bk_probe_res_t    probe_res,
    // line evicted by a maintenance probe, which the pipe puts into probe_res.line after its register
    output logic             probe_evict,
    output logic [BK_LINE_W-1:0] probe_evict_line,

    // line, tag and plru writes in T3
    output logic                               write_valid,
    output logic [          CFG.ways-1:0]      write_ways,
    output logic [        BK_SECTORS-1:0]      write_state_enable,
    output logic [        BK_SECTORS-1:0][1:0] write_state,
    output logic [        BK_SECTORS-1:0]      write_pending_set,
    output logic [        BK_SECTORS-1:0]      write_pending_clear,
    output logic                               write_active_set,
    output logic                               write_device_enable,
    output logic                               write_device,
    output logic                               tag_write_valid,
    output logic [bk_clog2(CFG.ways)-1:0]      tag_write_way,
    output logic                               plru_write,
    output logic [          CFG.ways-2:0]      plru_next,

    // sectors counted by the event counters
    output logic [BK_SECTORS-1:0] event_hits,
    output logic [BK_SECTORS-1:0] event_misses,
    output logic [BK_SECTORS-1:0] event_upgrades,
    output logic                  event_snoop,
    output logic [BK_SECTORS-1:0] event_snoop_data,
    output logic [BK_SECTORS-1:0] event_victim_hits
);

  localparam int unsigned SET_BITS = bk_clog2(CFG.sets);
  localparam int unsigned WAYS = CFG.ways;
  localparam int unsigned WAY_BITS = bk_clog2(CFG.ways);
  localparam int unsigned TAG_W = BK_LINE_W - SET_BITS;

  typedef logic [BK_SECTORS-1:0][1:0] sector_states_t;
  typedef logic [WAY_BITS-1:0] way_t;
  typedef logic [TAG_W-1:0] tag_t;

  function automatic way_t way_index(input logic [WAYS-1:0] onehot);
    way_t result;
    result = '0;
    for (int w = 0; w < WAYS; w++) begin
      if (onehot[w]) result = result | way_t'(w);
    end
    return result;
  endfunction

  function automatic logic [WAYS-1:0] lowest_way(input logic [WAYS-1:0] ways);
    return ways & (~ways + WAYS'(1));
  endfunction

  function automatic logic [BK_SECTORS-1:0] sectors_in(input sector_states_t states, input bk_state_e state);
    logic [BK_SECTORS-1:0] result;
    for (int s = 0; s < BK_SECTORS; s++) result[s] = (states[s] == state);
    return result;
  endfunction

  logic [SET_BITS-1:0] full_set;

  assign full_set = op.line[SET_BITS-1:0];

  // the looked-up line
  logic [WAYS-1:0] live;
  logic [WAYS-1:0] hit_ways;
  logic present;
  way_t hit_way;
  sector_states_t line_state;
  logic [BK_SECTORS-1:0] line_pending;
  logic line_active;
  logic line_device;

  always_comb begin
    line_state   = '0;
    line_pending = '0;
    line_active  = 1'b0;
    line_device  = 1'b0;
    for (int w = 0; w < WAYS; w++) begin
      live[w] = way_active[w] || (way_state[w] != '0);
      hit_ways[w] = way_tag_equal[w] && live[w];
      if (hit_ways[w]) begin
        line_state   = line_state | way_state[w];
        line_pending = line_pending | way_pending[w];
        line_active  = line_active | way_active[w];
        line_device  = line_device | way_device[w];
      end
    end
    present = |hit_ways;
    hit_way = way_index(hit_ways);
  end

  // victim choice
  logic [WAYS-1:0] plru_victim;
  logic plru_victim_valid;
  logic [WAYS-1:0] victim_ways;
  way_t victim_way;
  way_t access_way;
  logic [BK_SECTORS-1:0] victim_dirty;
  logic victim_device;
  tag_t victim_tag;

  assign access_way = present ? hit_way : victim_way;
  assign tag_write_way = victim_way;

  bk_evict_plru #(
      .WAYS(WAYS)
  ) u_plru (
      .bits        (plru),
      .allowed     (~way_active),
      .victim_valid(plru_victim_valid),
      .victim      (plru_victim),
      .access_way  (access_way),
      .bits_next   (plru_next)
  );

  always_comb begin
    victim_ways = (|(~live)) ? lowest_way(~live) : plru_victim;
    victim_way = way_index(victim_ways);
    victim_dirty = '0;
    victim_device = 1'b0;
    victim_tag = '0;
    for (int w = 0; w < WAYS; w++) begin
      if (victim_ways[w]) begin
        victim_dirty  = victim_dirty | sectors_in(way_state[w], BK_M);
        victim_device = victim_device | way_device[w];
        victim_tag    = victim_tag | way_tags[w];
      end
    end
  end

  // outcome rules
  logic [BK_SECTORS-1:0] open_sectors;
  logic [BK_SECTORS-1:0] failed_sectors;
  logic [BK_SECTORS-1:0] valid_sectors;
  logic [BK_SECTORS-1:0] hit_sectors;
  logic [BK_SECTORS-1:0] read_sectors;
  logic [BK_SECTORS-1:0] upgrade_sectors;
  logic is_store;
  logic need_mshr;
  logic need_new;
  logic needs_victim_entry;
  logic must_wait;
  bk_wait_e wait_reason;
  logic [BK_SECTORS-1:0] blocked_sectors;
  logic [BK_SECTORS-1:0] split_hits;
  logic [BK_SECTORS-1:0] split_misses;
  logic split;
  logic [WAYS-1:0] maint_ways;
  logic [WAYS-1:0] maint_evictable;
  logic [WAYS-1:0] maint_chosen;
  way_t maint_way;
  tag_t maint_tag;
  logic [BK_SECTORS-1:0] maint_dirty;
  logic maint_device;
  logic maint_blocked;
  logic maint_evict;

  always_comb begin
    failed_sectors = failed & op.mask & ~op.served;
    open_sectors = op.mask & ~op.served & ~failed_sectors;
    valid_sectors = present ? ~sectors_in(line_state, BK_I) : '0;
    is_store = (op.eng_op != BK_OP_READ);
    hit_sectors = '0;
    upgrade_sectors = '0;
    read_sectors = open_sectors & ~valid_sectors;
    if (is_store) begin
      hit_sectors = open_sectors & (sectors_in(line_state, BK_E) | sectors_in(line_state, BK_M));
      upgrade_sectors = open_sectors & sectors_in(line_state, BK_S);
    end else begin
      hit_sectors = open_sectors & valid_sectors;
    end
    need_mshr = (read_sectors | upgrade_sectors) != '0;
    need_new = need_mshr && !(present && line_active);
    needs_victim_entry = !present && (victim_dirty != '0);

    must_wait = 1'b1;
    if (order_conflict) begin
      wait_reason = BK_WAIT_ORDER;
    end else if (present && (line_pending & open_sectors) != '0) begin
      wait_reason = BK_WAIT_SECTOR;
    end else if (present && line_filling && need_mshr) begin
      // the entry of a line with a fill in flight may be gone, so the request waits for the install
      wait_reason = BK_WAIT_SECTOR;
    end else if (((held | tracked) & open_sectors) != '0) begin
      wait_reason = BK_WAIT_VICTIM;
    end else if (flip_match) begin
      wait_reason = BK_WAIT_FLIP;
    end else if (hold_match) begin
      wait_reason = BK_WAIT_HOLD;
    end else if (need_mshr && ways_queued) begin
      wait_reason = BK_WAIT_WAYS;
    end else if (need_mshr && !need_new && entries_queued) begin
      wait_reason = BK_WAIT_MSHR;
    end else if (need_new && !(op.replay ? mshr_avail_replay : mshr_avail_new)) begin
      wait_reason = BK_WAIT_MSHR;
    end else if (!present && !plru_victim_valid) begin
      wait_reason = BK_WAIT_WAYS;
    end else if (needs_victim_entry && !vb_avail && vb_spare) begin
      // a victim entry is free but on offer to the other pipe, or this pipe took its offer last
      // cycle. No entry freeing will wake the op, so it replays at once.
      wait_reason = BK_WAIT_ORDER;
    end else if (needs_victim_entry && !vb_avail) begin
      wait_reason = BK_WAIT_VICTIM;
    end else begin
      wait_reason = BK_WAIT_SECTOR;
      must_wait   = 1'b0;
    end

    // sectors of a waiting request that can go ahead on their own
    blocked_sectors = open_sectors & ((present ? line_pending : '0) | held | tracked);
    split_hits = hit_sectors & ~blocked_sectors;
    split_misses = (line_active && !ways_queued && !entries_queued && !line_filling) ?
        ((read_sectors | upgrade_sectors) & ~blocked_sectors) : '0;
    split = must_wait && present && !order_conflict && !flip_match && !hold_match && ((split_hits | split_misses) != '0);

    maint_ways = way_in_range & live;
    maint_evictable = maint_ways & ~way_active;
    for (int w = 0; w < WAYS; w++) begin
      if (way_state[w] == '0) maint_evictable[w] = 1'b0;
    end
    maint_chosen = lowest_way(maint_evictable);
    maint_way = way_index(maint_chosen);
    maint_dirty = '0;
    maint_device = 1'b0;
    maint_tag = '0;
    for (int w = 0; w < WAYS; w++) begin
      if (maint_chosen[w]) begin
        maint_dirty  = maint_dirty | sectors_in(way_state[w], BK_M);
        maint_device = maint_device | way_device[w];
        maint_tag    = maint_tag | way_tags[w];
      end
    end
    if (op.maint_op == BK_MAINT_INVAL && maint_device) maint_dirty = '0;
    maint_blocked = (maint_dirty != '0) && !vb_avail;
    maint_evict   = (maint_evictable != '0) && !maint_blocked;
  end

  logic [BK_SECTORS-1:0] first_booked;

  always_comb begin
    bank_cmd_valid = 1'b0;
    bank_cmd = '0;
    bank_cmd.op = BK_BANK_NONE;
    bank_cmd.set = BK_SET_W'(full_set);
    bank_cmd.way = BK_WAY_W'(hit_way);
    bank_cmd.booked = op.mask;
    bank_cmd.alt_way = held_way;
    bank_cmd.port = op.port;
    bank_cmd.eng_id = op.eng_id;
    bank_cmd.eng_op = op.eng_op;
    bank_cmd.sdb_slot = op.sdb_slot;
    bank_cmd.snp_id = op.snp_id;
    bank_cmd.victim = op.victim;

    miss_valid = 1'b0;
    miss = '0;
    miss.set = BK_SET_W'(full_set);
    miss.way = BK_WAY_W'(access_way);
    miss.line = op.line;
    miss.device = present ? line_device : bias_device;
    miss.target.port = op.port;
    miss.target.eng_id = op.eng_id;
    miss.target.eng_op = op.eng_op;
    // slot of sector 0, so that sector s of the request sits in target.sdb_slot + s
    miss.target.sdb_slot = op.sdb_slot - BK_SDB_W'(bk_nth_sector(op.mask, 2'd0));
    miss.victim = vb_alloc_idx;
    miss.primary_replay = op.replay;

    park_valid = 1'b0;
    park = '0;
    park.op = op;
    park.reason = wait_reason;

    victim_alloc_valid = 1'b0;
    victim_alloc = '0;
    victim_alloc.line = {victim_tag, full_set};
    victim_alloc.set = BK_SET_W'(full_set);
    victim_alloc.way = BK_WAY_W'(victim_way);
    victim_alloc.dirty = victim_dirty;
    victim_alloc.device = victim_device;

    victim_take_valid = 1'b0;
    victim_take = '0;
    victim_take.victim = held_victim;
    victim_take.snp_id = op.snp_id;

    snp_res_valid = 1'b0;
    snp_res = '0;
    snp_res.id = op.snp_id;
    snp_res.op = op.snp_op;
    snp_res.mask = op.mask;

    probe_res_valid = 1'b0;
    probe_res = '0;
    probe_res.op = op.maint_op;
    probe_res.set = BK_SET_W'(full_set);
    probe_res.line = op.line;
    probe_evict = 1'b0;
    probe_evict_line = {maint_tag, full_set};

    write_valid = 1'b0;
    write_state_enable = '0;
    write_state = '0;
    write_pending_set = '0;
    write_pending_clear = '0;
    write_active_set = 1'b0;
    write_device_enable = 1'b0;
    write_device = 1'b0;
    write_ways = hit_ways;
    tag_write_valid = 1'b0;
    plru_write = 1'b0;
    event_hits = '0;
    event_misses = '0;
    event_upgrades = '0;
    event_snoop = 1'b0;
    event_snoop_data = '0;
    event_victim_hits = '0;

    if (op_valid) begin
      unique case (op.kind)
        BK_KIND_REQ: begin
          bank_cmd_valid = 1'b1;
          // failed sectors return ERR in their booked slots whatever else the op does, and take no effect,
          // so no older request of the port needs to go first
          bank_cmd.fail = failed_sectors;
          if (failed_sectors != '0) bank_cmd.op = is_store ? BK_BANK_RMW : BK_BANK_READ;
          if (open_sectors == '0) begin
            park_valid = 1'b1;
            park.done  = 1'b1;
          end else if (split) begin
            park_valid = 1'b1;
            park.park = 1'b1;
            park.op.served = op.served | failed_sectors | split_hits | split_misses;
            bank_cmd.hit = split_hits;
            if (split_hits != '0) begin
              bank_cmd.op = is_store ? BK_BANK_RMW : BK_BANK_READ;
            end
            plru_write = 1'b1;
            write_valid = 1'b1;
            write_state_enable = is_store ? split_hits : '0;
            write_state = {BK_SECTORS{BK_M}};
            write_pending_set = split_misses;
            if (split_misses != '0) begin
              miss_valid = 1'b1;
              miss.rd_shared = is_store ? '0 : (read_sectors & split_misses);
              miss.rd_own = is_store ? (read_sectors & split_misses) : '0;
              miss.upgrade = upgrade_sectors & split_misses;
              miss.target_mask = split_misses;
            end
            event_hits = split_hits;
            event_misses = read_sectors & split_misses;
            event_upgrades = upgrade_sectors & split_misses;
            if (wait_reason == BK_WAIT_VICTIM) begin
              event_victim_hits = (held | tracked) & open_sectors;
            end
          end else if (must_wait) begin
            park_valid = 1'b1;
            park.park  = 1'b1;
            park.op.served = op.served | failed_sectors;
            if (wait_reason == BK_WAIT_VICTIM) begin
              event_victim_hits = (held | tracked) & open_sectors;
            end
          end else begin
            park_valid = op.replay;
            park.done = 1'b1;
            park.way_taken = need_new;
            bank_cmd.hit = hit_sectors;
            if (hit_sectors != '0) begin
              bank_cmd.op = is_store ? BK_BANK_RMW : BK_BANK_READ;
            end
            plru_write  = 1'b1;
            write_valid = 1'b1;
            write_ways  = present ? hit_ways : victim_ways;
            if (present) begin
              write_state_enable = is_store ? hit_sectors : '0;
              write_state = {BK_SECTORS{BK_M}};
              write_pending_set = read_sectors | upgrade_sectors;
              write_active_set = need_mshr;
            end else begin
              write_state_enable = '1;
              write_state = {BK_SECTORS{BK_I}};
              write_pending_set = read_sectors;
              write_active_set = 1'b1;
              write_device_enable = 1'b1;
              write_device = bias_device;
              tag_write_valid = 1'b1;
            end
            if (need_mshr) begin
              miss_valid = 1'b1;
              miss.alloc = need_new;
              miss.rd_shared = is_store ? '0 : read_sectors;
              miss.rd_own = is_store ? read_sectors : '0;
              miss.upgrade = upgrade_sectors;
              miss.target_mask = read_sectors | upgrade_sectors;
              miss.wait_capture = needs_victim_entry;
            end
            victim_alloc_valid = needs_victim_entry;
            event_hits = hit_sectors;
            event_misses = read_sectors;
            event_upgrades = upgrade_sectors;
          end
        end

        BK_KIND_PRIMARY: begin
          bank_cmd_valid = 1'b1;
          bank_cmd.hit   = op.mask & valid_sectors;
          if ((op.mask & valid_sectors) != '0) begin
            bank_cmd.op = is_store ? BK_BANK_RMW : BK_BANK_READ;
          end
          // the deferred primary ends the hold on its sectors that the install left pending
          plru_write = present;
          write_valid = present;
          write_state_enable = is_store ? (op.mask & valid_sectors) : '0;
          write_state = {BK_SECTORS{BK_M}};
          write_pending_clear = op.mask;
          event_hits = op.mask & valid_sectors;
        end

        BK_KIND_SNOOP: begin
          bank_cmd_valid = 1'b1;
          snp_res_valid = 1'b1;
          event_snoop = 1'b1;
          if (present && line_device) begin
            snp_res.error = 1'b1;
          end else begin
            write_valid = present;
            if (op.snp_op == BK_SNP_INV) begin
              write_state_enable = op.mask & valid_sectors;
              write_state = {BK_SECTORS{BK_I}};
            end else begin
              write_state_enable = op.mask & (sectors_in(line_state, BK_E) | sectors_in(line_state, BK_M)) &
                  valid_sectors;
              write_state = {BK_SECTORS{BK_S}};
              snp_res.kept_s = op.mask & valid_sectors;
            end
            bank_cmd.hit = op.mask & sectors_in(line_state, BK_M) & valid_sectors;
            bank_cmd.alt_mask = op.mask & held & ~captured;
            if ((bank_cmd.hit | bank_cmd.alt_mask) != '0) bank_cmd.op = BK_BANK_SNOOP;
            victim_take.take = op.mask & held;
            victim_take.from_array = op.mask & held & ~captured;
            victim_take_valid = (op.mask & held) != '0;
            snp_res.bank_data = bank_cmd.hit | bank_cmd.alt_mask;
            snp_res.victim_data = op.mask & held & captured;
            snp_res.wbpend = op.mask & tracked;
            event_snoop_data = snp_res.bank_data | snp_res.victim_data;
            event_victim_hits = op.mask & (held | tracked);
          end
        end

        BK_KIND_CAPTURE: begin
          bank_cmd_valid = 1'b1;
          bank_cmd.op = BK_BANK_CAPTURE;
          bank_cmd.way = op.way;
          bank_cmd.hit = op.mask;
        end

        BK_KIND_FLIP: begin
          if (op.mask != '0 || op.maint_op != BK_MAINT_FLIP) begin
            bank_cmd_valid  = 1'b1;
            probe_res_valid = 1'b1;
            if (present) begin
              probe_res.busy = line_active || (sectors_in(line_state, BK_M) != '0 && !vb_avail);
              if (!probe_res.busy) begin
                write_valid = 1'b1;
                write_state_enable = '1;
                write_state = {BK_SECTORS{BK_I}};
                victim_alloc_valid = sectors_in(line_state, BK_M) != '0;
                victim_alloc.line = op.line;
                victim_alloc.way = BK_WAY_W'(hit_way);
                victim_alloc.dirty = sectors_in(line_state, BK_M);
                victim_alloc.device = line_device;
              end
            end
          end
        end

        BK_KIND_MAINT: begin
          bank_cmd_valid  = 1'b1;
          probe_res_valid = 1'b1;
          probe_res.busy  = ((maint_ways & way_active) != '0) || maint_blocked;
          probe_res.more  = (maint_ways & ~(maint_evict ? maint_chosen : '0)) != '0;
          if (maint_evict) begin
            probe_evict = 1'b1;
            write_valid = 1'b1;
            write_ways = maint_chosen;
            write_state_enable = '1;
            write_state = {BK_SECTORS{BK_I}};
            victim_alloc_valid = maint_dirty != '0;
            victim_alloc.line = {maint_tag, full_set};
            victim_alloc.way = BK_WAY_W'(maint_way);
            victim_alloc.dirty = maint_dirty;
            victim_alloc.device = maint_device;
          end
        end

        default: begin
        end
      endcase
    end

    // first access, so that the data array takes its bank address straight from the T3 register
    first_booked = bank_cmd.booked & (~bank_cmd.booked + BK_SECTORS'(1));
    if (bank_cmd.op != BK_BANK_NONE) begin
      bank_cmd.first_bank = first_booked;
    end
    bank_cmd.first_way = ((bank_cmd.alt_mask & first_booked) != '0) ? bank_cmd.alt_way : bank_cmd.way;
  end

`ifndef SYNTHESIS
  a_one_hit_way :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid |-> $onehot0(hit_ways));
  // a line with a device fill in flight takes no merge and no new entry
  a_filling_no_miss :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid && present && line_filling |-> !miss_valid);
  a_pending_needs_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid && present && line_pending != '0 |-> line_active);
  a_plru_victim :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid && plru_victim_valid |-> $onehot(
      plru_victim
  ) && (plru_victim & way_active) == '0);
  a_primary_hits :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid && op.kind == BK_KIND_PRIMARY |-> present && (op.mask & ~valid_sectors) == '0);
  a_victim_entry_available :
  assert property (@(posedge clk) disable iff (!rst_n) victim_alloc_valid |-> vb_avail);
  a_write_one_way :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> $onehot(write_ways));
  a_split_leaves_some :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid && op.kind == BK_KIND_REQ && split |-> (open_sectors & ~(split_hits | split_misses)) != '0);
  a_served_in_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid && op.kind == BK_KIND_REQ |-> (op.served & ~op.mask) == '0 && (open_sectors | failed_sectors) != '0);
  a_no_hit_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid && op.kind == BK_KIND_REQ |-> (bank_cmd.hit & (present ? line_pending : '0)) == '0);
  a_failed_replayed :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid && op.kind == BK_KIND_REQ && failed_sectors != '0 |-> op.replay);

  // also proved with the state flops
  a_no_hit_pending_any :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid && op.kind inside {BK_KIND_REQ, BK_KIND_SNOOP} |->
      ((bank_cmd.hit | event_hits) & (present ? line_pending : '0)) == '0);
  a_store_primary_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid && op.kind == BK_KIND_PRIMARY && is_store |->
      (op.mask & ~(sectors_in(line_state, BK_E) | sectors_in(line_state, BK_M))) == '0);
  a_ways_queue_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid && op.kind == BK_KIND_REQ && ways_queued |-> !miss_valid);
  a_entries_queue_merges :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid && op.kind == BK_KIND_REQ && entries_queued && present && line_active |-> !miss_valid);
`endif

endmodule
