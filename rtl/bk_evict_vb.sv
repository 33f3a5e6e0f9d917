module bk_evict_vb
  import bk_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_DEFAULT,
    localparam int unsigned VICTIM_IDX_W = bk_clog2(CFG.victims)
) (
    input logic clk,
    input logic rst_n,

    // tag pipes
    input  logic             [   BK_PIPES-1:0] victim_alloc_valid,
    input  bk_victim_alloc_t                   victim_alloc      [BK_PIPES],
    output logic             [   BK_PIPES-1:0] vb_avail,
    output logic             [BK_VICTIM_W-1:0] vb_alloc_idx      [BK_PIPES],
    input  logic             [  BK_LINE_W-1:0] vb_look_t1_line   [BK_PIPES],
    input  logic             [  BK_LINE_W-1:0] vb_look_line      [BK_PIPES],
    output bk_vb_look_t                        vb_look           [BK_PIPES],
    input  logic             [ BK_SECTORS-1:0] tracked           [BK_PIPES],
    input  logic             [   BK_PIPES-1:0] victim_take_valid,
    input  bk_victim_take_t                    victim_take       [BK_PIPES],

    // capture reads
    output logic        [    BK_PIPES-1:0] cap_valid,
    output bk_pipe_op_t                    cap_op         [  BK_PIPES],
    input  logic        [    BK_PIPES-1:0] cap_grant,
    input  logic        [  BK_SECTORS-1:0] cap_data_valid,
    input  logic        [VICTIM_IDX_W-1:0] cap_tag        [BK_SECTORS],
    output logic                           cap_done_valid,
    output logic        [ BK_VICTIM_W-1:0] cap_done_victim,

    // snoop jobs for captured sectors
    output logic [    BK_PIPES-1:0] job_valid,
    output logic [  BK_SECTORS-1:0] job_mask         [BK_PIPES],
    output logic [VICTIM_IDX_W-1:0] job_owner        [BK_PIPES][BK_SECTORS],
    input  logic                    snoop_read,
    input  logic [VICTIM_IDX_W-1:0] snoop_read_victim,
    input  logic [             1:0] snoop_read_sector,

    // senders
    input logic                    freeze,
    input logic [VICTIM_IDX_W-1:0] frozen_victim,
    input logic [             1:0] drop_valid,
    input logic [VICTIM_IDX_W-1:0] drop_victim  [2],
    input logic [             1:0] out_complete,
    input logic [VICTIM_IDX_W-1:0] out_victim   [2],

    // entry state
    output logic [CFG.victims-1:0] vb_valid,
    output logic [ BK_SECTORS-1:0] vb_held    [CFG.victims],
    output logic [ BK_SECTORS-1:0] vb_captured[CFG.victims],
    output logic [ BK_SECTORS-1:0] held_taken [CFG.victims],
    output logic [CFG.victims-1:0] vb_frozen,
    output logic [CFG.victims-1:0] vb_device,
    output logic [  BK_LINE_W-1:0] vb_line    [CFG.victims],
    output logic [CFG.victims-1:0] vb_busy,

    input  logic [BK_PAGE_LINE_W-1:0] flip_page,
    output logic                      page_busy
);

  localparam int unsigned VICTIMS = CFG.victims;
  localparam int unsigned SENDERS = 2;

  // victim entries
  logic [BK_SECTORS-1:0] vb_inflight    [VICTIMS];
  logic [BK_SECTORS-1:0] vb_snoop_read  [VICTIMS];
  logic [   VICTIMS-1:0] vb_fresh;
  logic [   VICTIMS-1:0] vb_done;
  logic [  BK_SET_W-1:0] vb_set         [VICTIMS];
  logic [  BK_WAY_W-1:0] vb_way         [VICTIMS];

  logic [   VICTIMS-1:0] valid_next;
  logic [BK_SECTORS-1:0] held_next      [VICTIMS];
  logic [BK_SECTORS-1:0] captured_next  [VICTIMS];
  logic [BK_SECTORS-1:0] inflight_next  [VICTIMS];
  logic [BK_SECTORS-1:0] snoop_read_next[VICTIMS];
  logic [   VICTIMS-1:0] frozen_next;
  logic [   VICTIMS-1:0] fresh_next;
  logic [   VICTIMS-1:0] done_next;
  logic [   VICTIMS-1:0] busy_next;

  // allocation offers
  localparam int unsigned OFFER_HOLD = 16;
  localparam int unsigned HOLD_W = $clog2(OFFER_HOLD + 1);

  logic [    BK_PIPES-1:0] offer_valid;
  logic [VICTIM_IDX_W-1:0] offer_index      [BK_PIPES];
  logic [    BK_PIPES-1:0] offer_kept;
  logic [      HOLD_W-1:0] offer_age        [BK_PIPES];
  logic [VICTIM_IDX_W-1:0] last_offer_index [BK_PIPES];
  logic                    offer_turn;
  logic [     VICTIMS-1:0] offer_free;
  logic                    offer_any;
  logic                    offer_two;
  logic [VICTIM_IDX_W-1:0] offer_low;
  logic [VICTIM_IDX_W-1:0] offer_high;
  logic [    BK_PIPES-1:0] offer_usable;
  logic [    BK_PIPES-1:0] offer_yield;
  logic [    BK_PIPES-1:0] offer_keep;
  logic [    BK_PIPES-1:0] next_offer_valid;
  logic [VICTIM_IDX_W-1:0] next_offer_index [BK_PIPES];
  logic [    BK_PIPES-1:0] next_offer_kept;
  logic                    next_offer_turn;
  logic                    offer_pick;

  // captures
  logic [  BK_SECTORS-1:0] vb_need          [ VICTIMS];
  logic [     VICTIMS-1:0] cap_candidate    [BK_PIPES];
  logic [    BK_PIPES-1:0] cap_any;
  logic [VICTIM_IDX_W-1:0] cap_pick         [BK_PIPES];
  logic [VICTIM_IDX_W-1:0] cap_victim       [BK_PIPES];
  logic [    BK_PIPES-1:0] cap_fire;

  logic [     VICTIMS-1:0] done_ready;
  logic                    done_any;
  logic [VICTIM_IDX_W-1:0] done_pick;

  // snoop takes
  logic [     VICTIMS-1:0] vb_same          [ VICTIMS];
  logic [     VICTIMS-1:0] vb_listed;
  logic [     VICTIMS-1:0] vb_open;
  logic [     VICTIMS-1:0] vb_report;
  logic [     VICTIMS-1:0] take_row         [BK_PIPES];
  logic [     VICTIMS-1:0] take_match       [BK_PIPES];
  logic [  BK_SECTORS-1:0] take_owned       [BK_PIPES] [VICTIMS];

  // a second entry of a line can exist while an older one waits to send. Of the two, the one
  // with uncaptured sectors is reported, because a snoop reads those at its way. The choice is
  // made from state alone to keep it off the lookup path.
  always_comb begin
    for (int e = 0; e < VICTIMS; e++) begin
      vb_listed[e] = vb_valid[e] && !vb_frozen[e] && vb_held[e] != '0;
      vb_open[e]   = (vb_held[e] & ~vb_captured[e]) != '0;
    end
    for (int e = 0; e < VICTIMS; e++) begin
      vb_report[e] = vb_listed[e];
      for (int k = 0; k < VICTIMS; k++) begin
        if (k != e && vb_listed[k] && vb_same[e][k] &&
            ((vb_open[k] && !vb_open[e]) || (vb_open[k] == vb_open[e] && k < e)))
          vb_report[e] = 1'b0;
      end
    end
  end

  // the lookup answers from the state at the start of the cycle. The tag pipe forwards the
  // allocation of its own op in T3.
  //
  // The line is compared in T1, a cycle ahead, against the lines the entries will hold in T2, so
  // an entry allocated in the T1 cycle is compared against its new line. T2 then only combines the
  // registered match with the entry state.
  for (genvar p = 0; p < BK_PIPES; p++) begin : g_look
    logic [BK_PIPES-1:0] alloc_same;
    logic [ VICTIMS-1:0] match_next;
    logic [ VICTIMS-1:0] look_match;
    logic [ VICTIMS-1:0] match;

    always_comb begin
      for (int q = 0; q < BK_PIPES; q++) alloc_same[q] = victim_alloc[q].line == vb_look_t1_line[p];
      for (int e = 0; e < VICTIMS; e++) begin
        match_next[e] = vb_line[e] == vb_look_t1_line[p];
        for (int q = 0; q < BK_PIPES; q++) begin
          if (victim_alloc_valid[q] && last_offer_index[q] == VICTIM_IDX_W'(e))
            match_next[e] = alloc_same[q];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) look_match <= '0;
      else look_match <= match_next;
    end

    assign match = vb_listed & look_match;

    always_comb begin
      vb_look[p] = '0;
      for (int e = 0; e < VICTIMS; e++) begin
        if (match[e]) begin
          vb_look[p].held |= vb_held[e];
          vb_look[p].captured |= vb_held[e] & vb_captured[e];
        end
        if (match[e] && vb_report[e]) begin
          vb_look[p].victim |= BK_VICTIM_W'(e);
          vb_look[p].set |= vb_set[e];
          vb_look[p].way |= vb_way[e];
        end
      end
      vb_look[p].tracked = tracked[p];
    end
  end

  // snoop takes by sector owner
  for (genvar p = 0; p < BK_PIPES; p++) begin : g_take
    assign take_row[p] = vb_same[victim_take[p].victim[VICTIM_IDX_W-1:0]];

    always_comb begin
      job_mask[p] = '0;
      for (int s = 0; s < BK_SECTORS; s++) job_owner[p][s] = '0;
      for (int e = 0; e < VICTIMS; e++) begin
        take_match[p][e] = vb_valid[e] && (!vb_frozen[e] || vb_fresh[e]) && take_row[p][e];
        take_owned[p][e] = (victim_take_valid[p] && take_match[p][e]) ? victim_take[p].take & vb_held[e] : '0;
        for (int s = 0; s < BK_SECTORS; s++) begin
          if (take_owned[p][e][s] && !victim_take[p].from_array[s]) begin
            job_mask[p][s]  = 1'b1;
            job_owner[p][s] = VICTIM_IDX_W'(e);
          end
        end
      end
      job_valid[p] = job_mask[p] != '0;
    end
  end

  // an entry being frozen or settling can only lose sectors to snoops in that cycle, so the
  // tracker masks use this instead of the full next state.
  always_comb begin
    for (int e = 0; e < VICTIMS; e++) held_taken[e] = vb_held[e] & ~take_owned[0][e] & ~take_owned[1][e];
  end

  // a capture stays on offer unchanged until granted, because the arbiter may have claimed its
  // slots.
  always_comb begin
    for (int e = 0; e < VICTIMS; e++) vb_need[e] = vb_held[e] & ~vb_captured[e] & ~vb_inflight[e];
  end

  for (genvar p = 0; p < BK_PIPES; p++) begin : g_cap
    assign cap_victim[p] = cap_op[p].victim[VICTIM_IDX_W-1:0];
    assign cap_fire[p]   = cap_valid[p] && cap_grant[p];

    always_comb begin
      cap_pick[p] = '0;
      for (int e = 0; e < VICTIMS; e++) begin
        cap_candidate[p][e] = vb_valid[e] && vb_need[e] != '0 && vb_line[e][0] == 1'(p) &&
            !(cap_valid[p] && cap_victim[p] == VICTIM_IDX_W'(e));
      end
      for (int e = VICTIMS - 1; e >= 0; e--) begin
        if (cap_candidate[p][e]) cap_pick[p] = VICTIM_IDX_W'(e);
      end
      cap_any[p] = cap_candidate[p] != '0;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) cap_valid[p] <= 1'b0;
      else if (!cap_valid[p] || cap_grant[p]) cap_valid[p] <= cap_any[p];
    end

    always_ff @(posedge clk) begin
      if (!cap_valid[p] || cap_grant[p]) begin
        cap_op[p] <= '0;
        cap_op[p].kind <= BK_KIND_CAPTURE;
        cap_op[p].eng_op <= BK_OP_READ;
        cap_op[p].line <= vb_line[cap_pick[p]];
        cap_op[p].mask <= vb_need[cap_pick[p]];
        cap_op[p].victim <= BK_VICTIM_W'(cap_pick[p]);
        cap_op[p].way <= vb_way[cap_pick[p]];
      end
    end
  end

  // capture done reports
  always_comb begin
    done_pick = '0;
    for (int e = 0; e < VICTIMS; e++) begin
      done_ready[e] = vb_valid[e] && !vb_done[e] && (vb_held[e] & ~vb_captured[e]) == '0;
    end
    for (int e = VICTIMS - 1; e >= 0; e--) begin
      if (done_ready[e]) done_pick = VICTIM_IDX_W'(e);
    end
    done_any = done_ready != '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_done_valid  <= 1'b0;
      cap_done_victim <= '0;
    end else begin
      cap_done_valid  <= done_any;
      cap_done_victim <= BK_VICTIM_W'(done_pick);
    end
  end

  // entry next state
  always_comb begin
    valid_next = vb_valid;
    held_next = vb_held;
    captured_next = vb_captured;
    inflight_next = vb_inflight;
    snoop_read_next = vb_snoop_read;
    frozen_next = vb_frozen;
    fresh_next = '0;
    done_next = vb_done;

    for (int b = 0; b < BK_SECTORS; b++) begin
      if (cap_data_valid[b]) begin
        inflight_next[cap_tag[b]][b] = 1'b0;
        captured_next[cap_tag[b]][b] = 1'b1;
      end
    end
    for (int p = 0; p < BK_PIPES; p++) begin
      if (cap_fire[p]) inflight_next[cap_victim[p]] |= cap_op[p].mask;
    end

    if (snoop_read) snoop_read_next[snoop_read_victim][snoop_read_sector] = 1'b0;
    for (int p = 0; p < BK_PIPES; p++) begin
      for (int e = 0; e < VICTIMS; e++) begin
        held_next[e] &= ~take_owned[p][e];
        snoop_read_next[e] |= take_owned[p][e] & ~victim_take[p].from_array;
      end
    end

    if (done_any) done_next[done_pick] = 1'b1;

    if (freeze) begin
      frozen_next[frozen_victim] = 1'b1;
      fresh_next[frozen_victim]  = 1'b1;
    end
    for (int k = 0; k < SENDERS; k++) begin
      if (drop_valid[k]) frozen_next[drop_victim[k]] = 1'b0;
      if (out_complete[k]) begin
        held_next[out_victim[k]]   = '0;
        frozen_next[out_victim[k]] = 1'b0;
      end
    end

    for (int e = 0; e < VICTIMS; e++) begin
      if (vb_valid[e] && vb_done[e] && vb_held[e] == '0 && !vb_frozen[e]) valid_next[e] = 1'b0;
    end

    for (int p = 0; p < BK_PIPES; p++) begin
      if (victim_alloc_valid[p]) begin
        valid_next[last_offer_index[p]] = 1'b1;
        held_next[last_offer_index[p]] = victim_alloc[p].dirty;
        captured_next[last_offer_index[p]] = '0;
        frozen_next[last_offer_index[p]] = 1'b0;
        done_next[last_offer_index[p]] = 1'b0;
      end
    end

    for (int e = 0; e < VICTIMS; e++) begin
      busy_next[e] = valid_next[e] || inflight_next[e] != '0 || snoop_read_next[e] != '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vb_valid  <= '0;
      vb_frozen <= '0;
      vb_fresh  <= '0;
      vb_done   <= '0;
      vb_busy   <= '0;
      for (int e = 0; e < VICTIMS; e++) begin
        vb_held[e] <= '0;
        vb_captured[e] <= '0;
        vb_inflight[e] <= '0;
        vb_snoop_read[e] <= '0;
      end
    end else begin
      vb_valid <= valid_next;
      vb_held <= held_next;
      vb_captured <= captured_next;
      vb_inflight <= inflight_next;
      vb_snoop_read <= snoop_read_next;
      vb_frozen <= frozen_next;
      vb_fresh <= fresh_next;
      vb_done <= done_next;
      vb_busy <= busy_next;
    end
  end

  // entries of one line are paired when the second is allocated, to keep the line compare off
  // the take path. Entries of different pipes never share a line.
  always_ff @(posedge clk) begin
    for (int p = 0; p < BK_PIPES; p++) begin
      if (victim_alloc_valid[p]) begin
        for (int e = 0; e < VICTIMS; e++) begin
          vb_same[last_offer_index[p]][e] <= vb_line[e] == victim_alloc[p].line &&
              !(victim_alloc_valid[1-p] && last_offer_index[1-p] == VICTIM_IDX_W'(e));
          vb_same[e][last_offer_index[p]] <= vb_line[e] == victim_alloc[p].line &&
              !(victim_alloc_valid[1-p] && last_offer_index[1-p] == VICTIM_IDX_W'(e));
        end
        vb_same[last_offer_index[p]][last_offer_index[p]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < BK_PIPES; p++) begin
      if (victim_alloc_valid[p]) begin
        vb_line[last_offer_index[p]]   <= victim_alloc[p].line;
        vb_set[last_offer_index[p]]    <= victim_alloc[p].set;
        vb_way[last_offer_index[p]]    <= victim_alloc[p].way;
        vb_device[last_offer_index[p]] <= victim_alloc[p].device;
      end
    end
  end

  // an offer stays with its pipe until that pipe takes it, so an op that replays finds it whatever
  // the phase of its replay. A taken offer arrives as an allocation a cycle later, so the cycle
  // after a take shows no offer when the same entry is still on offer. Fresh offers go to a pipe
  // without one first, and otherwise move a pipe to another entry so that back-to-back takes
  // stay possible. An entry that the other pipe needs is yielded after OFFER_HOLD cycles, and
  // it skips a cycle before its new pipe, because the old pipe may take it in the yield cycle.
  always_comb begin
    for (int e = 0; e < VICTIMS; e++) begin
      offer_free[e] = !vb_busy[e];
      for (int p = 0; p < BK_PIPES; p++) begin
        if (offer_valid[p] && offer_index[p] == VICTIM_IDX_W'(e)) offer_free[e] = 1'b0;
        if (victim_alloc_valid[p] && last_offer_index[p] == VICTIM_IDX_W'(e)) offer_free[e] = 1'b0;
        if (cap_valid[p] && cap_victim[p] == VICTIM_IDX_W'(e)) offer_free[e] = 1'b0;
      end
    end
    offer_low  = '0;
    offer_high = '0;
    for (int e = VICTIMS - 1; e >= 0; e--) begin
      if (offer_free[e]) offer_low = VICTIM_IDX_W'(e);
    end
    for (int e = 0; e < VICTIMS; e++) begin
      if (offer_free[e]) offer_high = VICTIM_IDX_W'(e);
    end
    offer_any = offer_free != '0;
    offer_two = offer_any && offer_low != offer_high;
  end

  always_comb begin
    for (int p = 0; p < BK_PIPES; p++) begin
      offer_usable[p] = offer_valid[p] && !vb_busy[offer_index[p]] && !(offer_kept[p] && victim_alloc_valid[p]);
    end
    for (int p = 0; p < BK_PIPES; p++) begin
      offer_yield[p] = offer_usable[p] && !offer_usable[1-p] && !offer_any && 32'(offer_age[p]) == OFFER_HOLD;
      offer_keep[p] = offer_usable[p] && !offer_yield[p];
    end

    // a lone entry goes to the pipe that did not take one last
    offer_pick = offer_turn;
    if (victim_alloc_valid[0] && !victim_alloc_valid[1]) offer_pick = 1'b1;
    if (victim_alloc_valid[1] && !victim_alloc_valid[0]) offer_pick = 1'b0;

    next_offer_valid = offer_keep;
    next_offer_kept  = offer_keep;
    next_offer_turn  = offer_pick;
    for (int p = 0; p < BK_PIPES; p++) next_offer_index[p] = offer_index[p];

    // pipes without an offer first, then a move to a fresh entry
    if (offer_keep == '0) begin
      if (offer_two) begin
        next_offer_valid    = '1;
        next_offer_index[0] = offer_low;
        next_offer_index[1] = offer_high;
      end else if (offer_any) begin
        next_offer_valid[offer_pick] = 1'b1;
        next_offer_index[offer_pick] = offer_low;
        next_offer_turn = !offer_pick;
      end
    end else if (offer_keep != '1) begin
      for (int p = 0; p < BK_PIPES; p++) begin
        if (!offer_keep[p] && offer_any) begin
          next_offer_valid[p] = 1'b1;
          next_offer_index[p] = offer_low;
        end
        if (offer_keep[p] && offer_two) begin
          next_offer_kept[p]  = 1'b0;
          next_offer_index[p] = offer_high;
        end
      end
    end else if (offer_two) begin
      next_offer_kept     = '0;
      next_offer_index[0] = offer_low;
      next_offer_index[1] = offer_high;
    end
    for (int p = 0; p < BK_PIPES; p++) begin
      if (offer_yield[p]) next_offer_turn = 1'(1 - p);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid <= '0;
      offer_kept  <= '0;
      offer_turn  <= 1'b0;
      for (int p = 0; p < BK_PIPES; p++) begin
        offer_index[p] <= '0;
        offer_age[p] <= '0;
        last_offer_index[p] <= '0;
      end
    end else begin
      last_offer_index <= offer_index;
      offer_valid <= next_offer_valid;
      offer_index <= next_offer_index;
      offer_kept <= next_offer_kept;
      offer_turn <= next_offer_turn;
      for (int p = 0; p < BK_PIPES; p++) begin
        if (!next_offer_kept[p]) offer_age[p] <= '0;
        else if (32'(offer_age[p]) != OFFER_HOLD) offer_age[p] <= offer_age[p] + HOLD_W'(1);
      end
    end
  end

  for (genvar p = 0; p < BK_PIPES; p++) begin : g_offer
    assign vb_avail[p] = offer_valid[p] && !(offer_kept[p] && victim_alloc_valid[p]);
    assign vb_alloc_idx[p] = BK_VICTIM_W'(offer_index[p]);
  end

  // flip drain, registered with the allocations of the cycle so that a new entry counts at once
  logic page_hit;

  always_comb begin
    page_hit = 1'b0;
    for (int e = 0; e < VICTIMS; e++) begin
      if (vb_valid[e] && vb_line[e][BK_LINE_W-1:4] == flip_page) page_hit = 1'b1;
    end
    for (int p = 0; p < BK_PIPES; p++) begin
      if (victim_alloc_valid[p] && victim_alloc[p].line[BK_LINE_W-1:4] == flip_page)
        page_hit = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) page_busy <= 1'b0;
    else page_busy <= page_hit;
  end

`ifndef SYNTHESIS
  logic [BK_PIPES-1:0] last_offer_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) last_offer_valid <= '0;
    else last_offer_valid <= offer_valid;
  end

  a_offers_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      offer_valid == '1 |-> offer_index[0] != offer_index[1]);

  for (genvar b = 0; b < BK_SECTORS; b++) begin : g_check_capture
    a_capture_expected :
    assert property (@(posedge clk) disable iff (!rst_n) cap_data_valid[b] |-> vb_inflight[cap_tag[b]][b]);
  end

  for (genvar p = 0; p < BK_PIPES; p++) begin : g_check
    logic                         cap_hold;
    bk_pipe_op_t                  cap_prev;
    logic        [BK_SECTORS-1:0] take_found;
    logic        [ BK_LINE_W-1:0] t1_line_seen;
    logic        [   VICTIMS-1:0] look_direct;
    bk_vb_look_t                  look_expect;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) cap_hold <= 1'b0;
      else cap_hold <= cap_valid[p] && !cap_grant[p];
    end

    always_ff @(posedge clk) cap_prev <= cap_op[p];

    always_comb begin
      take_found = '0;
      for (int e = 0; e < VICTIMS; e++) take_found |= take_owned[p][e];
    end

    // captures
    a_cap_stable :
    assert property (@(posedge clk) disable iff (!rst_n) cap_hold |-> cap_valid[p] && cap_op[p] == cap_prev);
    a_grant_valid :
    assert property (@(posedge clk) disable iff (!rst_n) cap_grant[p] |-> cap_valid[p]);

    // allocations and takes from the tag pipe
    a_alloc_offered :
    assert property (@(posedge clk) disable iff (!rst_n) victim_alloc_valid[p] |-> last_offer_valid[p]);
    a_alloc_idle_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
        victim_alloc_valid[p] |-> !vb_busy[last_offer_index[p]]);
    a_take_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        victim_take_valid[p] |-> victim_take[p].take == take_found);

    // a line comes back for a second eviction a fill round trip after its first, long after the
    // first entry captured, so at most one entry of a line is still capturing.
    a_look_one_uncaptured :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(g_look[p].match & vb_open));
    a_look_one_reported :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        g_look[p].match & vb_report
    ) && (g_look[p].match == '0 || (g_look[p].match & vb_report) != '0));

    // the registered lookup against a compare of the T2 line with the entries as they stand
    always_ff @(posedge clk) t1_line_seen <= vb_look_t1_line[p];

    always_comb begin
      look_expect = '0;
      for (int e = 0; e < VICTIMS; e++) begin
        look_direct[e] = vb_listed[e] && vb_line[e] == vb_look_line[p];
        if (look_direct[e]) begin
          look_expect.held |= vb_held[e];
          look_expect.captured |= vb_held[e] & vb_captured[e];
        end
        if (look_direct[e] && vb_report[e]) begin
          look_expect.victim |= BK_VICTIM_W'(e);
          look_expect.set |= vb_set[e];
          look_expect.way |= vb_way[e];
        end
      end
      look_expect.tracked = tracked[p];
    end

    a_look_line_moved :
    assert property (@(posedge clk) disable iff (!rst_n) vb_look_line[p] == t1_line_seen);
    a_look_registered :
    assert property (@(posedge clk) disable iff (!rst_n)
        g_look[p].match == look_direct && vb_look[p] == look_expect);
  end

  // the registered flip flag covers every entry of the page it was formed for
  logic [BK_PAGE_LINE_W-1:0] page_seen;
  logic                      page_direct;

  always_ff @(posedge clk) page_seen <= flip_page;

  always_comb begin
    page_direct = 1'b0;
    for (int e = 0; e < VICTIMS; e++) begin
      if (vb_valid[e] && vb_line[e][BK_LINE_W-1:4] == page_seen) page_direct = 1'b1;
    end
  end

  a_page_busy_covers :
  assert property (@(posedge clk) disable iff (!rst_n) page_direct |-> page_busy);

  // entry bookkeeping, also proved on the unit
  logic [BK_SECTORS-1:0] cap_owed      [VICTIMS];
  logic [BK_SECTORS-1:0] cap_owed_next [VICTIMS];
  logic [BK_SECTORS-1:0] read_owed     [VICTIMS];
  logic [BK_SECTORS-1:0] read_owed_next[VICTIMS];
  logic [  BK_PIPES-1:0] alloc_clash;
  logic [           7:0] empty_age     [VICTIMS];

  always_comb begin
    cap_owed_next  = cap_owed;
    read_owed_next = read_owed;
    for (int b = 0; b < BK_SECTORS; b++) begin
      if (cap_data_valid[b]) cap_owed_next[cap_tag[b]][b] = 1'b0;
    end
    for (int p = 0; p < BK_PIPES; p++) begin
      if (cap_fire[p]) cap_owed_next[cap_victim[p]] |= cap_op[p].mask;
    end
    if (snoop_read) read_owed_next[snoop_read_victim][snoop_read_sector] = 1'b0;
    for (int p = 0; p < BK_PIPES; p++) begin
      for (int s = 0; s < BK_SECTORS; s++) begin
        if (job_mask[p][s]) read_owed_next[job_owner[p][s]][s] = 1'b1;
      end
    end
    for (int p = 0; p < BK_PIPES; p++) begin
      alloc_clash[p] = 1'b0;
      for (int e = 0; e < VICTIMS; e++) begin
        if (vb_valid[e] && vb_line[e] == victim_alloc[p].line && (vb_held[e] & victim_alloc[p].dirty) != '0)
          alloc_clash[p] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < VICTIMS; e++) begin
        cap_owed[e]  <= '0;
        read_owed[e] <= '0;
        empty_age[e] <= '0;
      end
    end else begin
      cap_owed  <= cap_owed_next;
      read_owed <= read_owed_next;
      for (int e = 0; e < VICTIMS; e++) begin
        if (!(vb_valid[e] && vb_held[e] == '0 && !vb_frozen[e])) empty_age[e] <= '0;
        else if (empty_age[e] != '1) empty_age[e] <= empty_age[e] + 8'd1;
      end
    end
  end

  a_allocs_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      victim_alloc_valid == '1 |-> last_offer_index[0] != last_offer_index[1]);

  for (genvar p = 0; p < BK_PIPES; p++) begin : g_check_alloc
    a_alloc_sectors_free :
    assert property (@(posedge clk) disable iff (!rst_n) victim_alloc_valid[p] |-> !alloc_clash[p]);
    a_alloc_dirty_own :
    assert property (@(posedge clk) disable iff (!rst_n)
        victim_alloc_valid[p] |-> victim_alloc[p].dirty != '0 && victim_alloc[p].line[0] == 1'(p));
  end

  // every busy entry has a reason, and an entry left empty is freed once its capture report is out
  for (genvar e = 0; e < VICTIMS; e++) begin : g_check_entry
    a_capture_owed :
    assert property (@(posedge clk) disable iff (!rst_n) vb_inflight[e] == cap_owed[e]);
    a_snoop_read_owed :
    assert property (@(posedge clk) disable iff (!rst_n) vb_snoop_read[e] == read_owed[e]);
    a_busy_reason :
    assert property (@(posedge clk) disable iff (!rst_n)
        vb_busy[e] == (vb_valid[e] || vb_inflight[e] != '0 || vb_snoop_read[e] != '0));
    a_empty_freed :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(empty_age[e]) < VICTIMS + 2);
  end

  // a pipe without an offer gets one within the yield time while some entry is free. An entry
  // whose allocation arrives in this cycle is taken, although it is not yet busy.
  logic [VICTIMS-1:0] free_entries;
  logic [        7:0] offer_wait   [BK_PIPES];

  always_comb begin
    for (int e = 0; e < VICTIMS; e++) begin
      free_entries[e] = !vb_busy[e];
      for (int p = 0; p < BK_PIPES; p++) begin
        if (victim_alloc_valid[p] && last_offer_index[p] == VICTIM_IDX_W'(e))
          free_entries[e] = 1'b0;
        if (cap_valid[p] && cap_victim[p] == VICTIM_IDX_W'(e)) free_entries[e] = 1'b0;
      end
    end
  end

  for (genvar p = 0; p < BK_PIPES; p++) begin : g_check_offer
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) offer_wait[p] <= '0;
      else if (vb_avail[p] || free_entries == '0) offer_wait[p] <= '0;
      else if (offer_wait[p] != '1) offer_wait[p] <= offer_wait[p] + 8'd1;
    end

    a_offer_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        offer_kept[p] |-> last_offer_valid[p] && offer_valid[p] && offer_index[p] == last_offer_index[p]);
    a_offer_bound :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(offer_wait[p]) <= OFFER_HOLD + 4);
  end
`endif

endmodule
