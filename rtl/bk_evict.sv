module bk_evict
  import bk_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // tag pipes
    input  logic             [BK_PIPES-1:0] victim_alloc_valid,
    input  bk_victim_alloc_t                victim_alloc      [BK_PIPES],
    output logic             [BK_PIPES-1:0] vb_avail,
    output logic             [BK_VICTIM_W-1:0] vb_alloc_idx   [BK_PIPES],
    input  logic             [BK_LINE_W-1:0] vb_look_line     [BK_PIPES],
    output bk_vb_look_t                     vb_look           [BK_PIPES],
    input  logic             [BK_PIPES-1:0] victim_take_valid,
    input  bk_victim_take_t                 victim_take       [BK_PIPES],

    // capture reads
    output logic            [BK_PIPES-1:0]   cap_valid,
    output bk_pipe_op_t                      cap_op         [BK_PIPES],
    input  logic            [BK_PIPES-1:0]   cap_grant,
    input  logic            [BK_SECTORS-1:0] cap_data_valid,
    input  bk_sector_data_t                  cap_data       [BK_SECTORS],
    output logic                             cap_done_valid,
    output logic            [BK_VICTIM_W-1:0] cap_done_victim,

    // write-backs
    output logic          wbf_valid,
    output bk_hreq_flit_t wbf,
    input  logic          wbf_ready,
    output logic          mwb_valid,
    output bk_mem_wb_t    mwb,
    input  logic          mwb_ready,
    input  logic          wback_valid,
    input  bk_wb_done_t   wback,
    input  logic          mwb_done_valid,
    input  bk_wb_done_t   mwb_done,

    // snoop data from captured victims
    output logic            vsnp_data_valid,
    output bk_sector_data_t vsnp_data,
    input  logic            vsnp_data_ready,

    // flip drain and waiter wake-up
    input  logic                      flip_active,
    input  logic [BK_PAGE_LINE_W-1:0] flip_page,
    output logic                      flip_page_busy,
    output logic [BK_PIPES-1:0]       vb_free,
    output logic [CFG.victims+CFG.trackers-1:0] busy_entries,

    output bk_evt_t evt,
    output logic    err_valid,
    output bk_err_t err
);

  localparam int unsigned VICTIMS = CFG.victims;
  localparam int unsigned VICTIM_IDX_W = bk_clog2(CFG.victims);
  localparam int unsigned TRACKER_IDX_W = bk_clog2(CFG.trackers);
  localparam int unsigned READERS = 3;
  localparam int unsigned READ_SNOOP = 0;
  localparam int unsigned READ_HOST = 1;
  localparam int unsigned READ_MEM = 2;
  localparam int unsigned SENDERS = 2;
  localparam int unsigned SEND_HOST = 0;
  localparam int unsigned SEND_MEM = 1;

  // victim entries
  logic [       VICTIMS-1:0] vb_valid;
  logic [    BK_SECTORS-1:0] vb_held          [   VICTIMS];
  logic [    BK_SECTORS-1:0] vb_captured      [   VICTIMS];
  logic [    BK_SECTORS-1:0] vb_inflight      [   VICTIMS];
  logic [    BK_SECTORS-1:0] vb_snoop_read    [   VICTIMS];
  logic [       VICTIMS-1:0] vb_frozen;
  logic [       VICTIMS-1:0] vb_fresh;
  logic [       VICTIMS-1:0] vb_done;
  logic [       VICTIMS-1:0] vb_device;
  logic [     BK_LINE_W-1:0] vb_line          [   VICTIMS];
  logic [      BK_SET_W-1:0] vb_set           [   VICTIMS];
  logic [      BK_WAY_W-1:0] vb_way           [   VICTIMS];
  logic [       VICTIMS-1:0] vb_busy;

  logic [       VICTIMS-1:0] valid_next;
  logic [    BK_SECTORS-1:0] held_next        [   VICTIMS];
  logic [    BK_SECTORS-1:0] captured_next    [   VICTIMS];
  logic [    BK_SECTORS-1:0] inflight_next    [   VICTIMS];
  logic [    BK_SECTORS-1:0] snoop_read_next  [   VICTIMS];
  logic [       VICTIMS-1:0] frozen_next;
  logic [       VICTIMS-1:0] fresh_next;
  logic [       VICTIMS-1:0] done_next;
  logic [       VICTIMS-1:0] busy_next;
  logic [    BK_SECTORS-1:0] held_taken       [   VICTIMS];

  // allocation offers
  logic [      BK_PIPES-1:0] offer_valid;
  logic [  VICTIM_IDX_W-1:0] offer_index      [  BK_PIPES];
  logic [      BK_PIPES-1:0] last_offer_valid;
  logic [  VICTIM_IDX_W-1:0] last_offer_index [  BK_PIPES];
  logic                      offer_turn;
  logic [       VICTIMS-1:0] offer_free;
  logic                      offer_any;
  logic                      offer_two;
  logic [  VICTIM_IDX_W-1:0] offer_low;
  logic [  VICTIM_IDX_W-1:0] offer_high;

  // captures
  logic [    BK_SECTORS-1:0] vb_need          [   VICTIMS];
  logic [       VICTIMS-1:0] cap_candidate    [  BK_PIPES];
  logic [      BK_PIPES-1:0] cap_any;
  logic [  VICTIM_IDX_W-1:0] cap_pick         [  BK_PIPES];
  logic [  VICTIM_IDX_W-1:0] cap_victim       [  BK_PIPES];
  logic [      BK_PIPES-1:0] cap_fire;

  logic [       VICTIMS-1:0] done_ready;
  logic                      done_any;
  logic [  VICTIM_IDX_W-1:0] done_pick;

  // snoop takes
  logic [       VICTIMS-1:0] vb_same          [   VICTIMS];
  logic [       VICTIMS-1:0] vb_listed;
  logic [       VICTIMS-1:0] vb_open;
  logic [       VICTIMS-1:0] vb_report;
  logic [       VICTIMS-1:0] take_row         [  BK_PIPES];
  logic [       VICTIMS-1:0] take_match       [  BK_PIPES];
  logic [    BK_SECTORS-1:0] take_owned       [  BK_PIPES] [   VICTIMS];
  logic [      BK_PIPES-1:0] job_valid;
  logic [    BK_SECTORS-1:0] job_mask         [  BK_PIPES];
  logic [  VICTIM_IDX_W-1:0] job_owner        [  BK_PIPES] [BK_SECTORS];

  // victim array reads
  logic [       READERS-1:0] rd_valid;
  logic [               1:0] rd_sector        [   READERS];
  logic [  VICTIM_IDX_W-1:0] rd_victim        [   READERS];
  logic [       READERS-1:0] rd_grant;
  logic [BK_SECTOR_BITS-1:0] bank_data        [BK_SECTORS];

  // senders
  logic [       SENDERS-1:0] send_ready;
  logic [       VICTIMS-1:0] send_candidate   [   SENDERS];
  logic [       VICTIMS-1:0] send_grant       [   SENDERS];
  logic [       SENDERS-1:0] send_any;
  logic [       SENDERS-1:0] freeze;
  logic                      pick_valid;
  logic                      pick_turn;
  logic                      pick_mem;
  logic                      pick_mem_next;
  logic                      pick_live;
  logic [  VICTIM_IDX_W-1:0] pick_victim;
  logic [  VICTIM_IDX_W-1:0] pick_victim_next;
  logic [ TRACKER_IDX_W-1:0] pick_tracker;
  logic [       SENDERS-1:0] pick_take;
  logic [  VICTIM_IDX_W-1:0] candidate_victim [   SENDERS];
  logic [  VICTIM_IDX_W-1:0] frozen_victim;
  logic [       SENDERS-1:0] fresh_valid;
  logic [  VICTIM_IDX_W-1:0] fresh_victim     [   SENDERS];
  logic [ TRACKER_IDX_W-1:0] fresh_tracker    [   SENDERS];
  logic [       SENDERS-1:0] drop_valid;
  logic [  VICTIM_IDX_W-1:0] drop_victim      [   SENDERS];
  logic [ TRACKER_IDX_W-1:0] drop_tracker     [   SENDERS];
  logic [       SENDERS-1:0] out_valid;
  logic [       SENDERS-1:0] out_ready;
  logic [BK_SECTOR_BITS-1:0] out_data         [   SENDERS];
  logic [  VICTIM_IDX_W-1:0] out_victim       [   SENDERS];
  logic [ TRACKER_IDX_W-1:0] out_tracker      [   SENDERS];
  logic [               1:0] out_sector       [   SENDERS];
  logic [       SENDERS-1:0] out_first;
  logic [       SENDERS-1:0] out_last;
  logic [       SENDERS-1:0] out_accept;
  logic [       SENDERS-1:0] out_complete;
  logic [       SENDERS-1:0] out_started;
  logic                      wb_half;

  // trackers
  logic [      BK_PIPES-1:0] tracker_avail;
  logic [ TRACKER_IDX_W-1:0] tracker_free     [  BK_PIPES];
  logic [    BK_SECTORS-1:0] tracked          [  BK_PIPES];
  logic                      tracker_busy;
  logic [CFG.trackers-1:0]   tracker_entries;
  logic [      BK_PIPES-1:0] tracker_freed;
  logic                      update_valid;
  logic [ TRACKER_IDX_W-1:0] update_index;
  logic [    BK_SECTORS-1:0] update_mask;
  logic [ TRACKER_IDX_W-1:0] sent_index       [  BK_PIPES];
  logic                      victim_busy;
  logic [       VICTIMS-1:0] busy_seen;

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
  for (genvar p = 0; p < BK_PIPES; p++) begin : g_look
    logic [VICTIMS-1:0] match;

    always_comb begin
      for (int e = 0; e < VICTIMS; e++) match[e] = vb_listed[e] && vb_line[e] == vb_look_line[p];
    end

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

  // the entry to freeze is picked a cycle ahead from state alone, so the freeze itself only
  // checks that the entry still holds sectors and that its sender is ready.
  for (genvar k = 0; k < SENDERS; k++) begin : g_pick
    always_comb begin
      for (int e = 0; e < VICTIMS; e++) begin
        send_candidate[k][e] = vb_valid[e] && !vb_frozen[e] && vb_held[e] != '0 &&
            (vb_held[e] & ~vb_captured[e]) == '0 && vb_device[e] == (k == SEND_MEM) &&
            tracker_avail[vb_line[e][0]] && !(pick_valid && pick_victim == VICTIM_IDX_W'(e));
      end
    end

    bk_rr_arb #(
        .N(VICTIMS)
    ) u_pick (
        .clk  (clk),
        .rst_n(rst_n),
        .req  (send_candidate[k]),
        .grant(send_grant[k]),
        .take (pick_take[k])
    );

    always_comb begin
      candidate_victim[k] = '0;
      for (int e = 0; e < VICTIMS; e++) begin
        if (send_grant[k][e]) candidate_victim[k] = VICTIM_IDX_W'(e);
      end
      send_any[k] = send_grant[k] != '0;
    end
  end

  assign pick_mem_next = send_any[SEND_MEM] && (!send_any[SEND_HOST] || pick_turn);
  assign pick_take[SEND_HOST] = send_any[SEND_HOST] && !pick_mem_next;
  assign pick_take[SEND_MEM] = pick_mem_next;
  assign pick_victim_next = pick_mem_next ? candidate_victim[SEND_MEM] : candidate_victim[SEND_HOST];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid <= 1'b0;
      pick_turn  <= 1'b0;
    end else begin
      pick_valid <= send_any != '0;
      if (send_any == '1) pick_turn <= !pick_turn;
    end
  end

  always_ff @(posedge clk) begin
    pick_mem <= pick_mem_next;
    pick_victim <= pick_victim_next;
    pick_tracker <= tracker_free[vb_line[pick_victim_next][0]];
  end

  assign pick_live = pick_valid && vb_valid[pick_victim] && !vb_frozen[pick_victim] &&
      vb_held[pick_victim] != '0;
  assign freeze[SEND_HOST] = pick_live && !pick_mem && send_ready[SEND_HOST];
  assign freeze[SEND_MEM] = pick_live && pick_mem && send_ready[SEND_MEM];
  assign frozen_victim = pick_victim;

  // message start and end
  assign out_accept[SEND_HOST] = wbf_valid && wbf_ready;
  assign out_accept[SEND_MEM] = mwb_valid && mwb_ready;
  assign out_started[SEND_HOST] = out_accept[SEND_HOST] && out_first[SEND_HOST] && !wb_half;
  assign out_started[SEND_MEM] = out_accept[SEND_MEM] && out_first[SEND_MEM];
  assign out_complete[SEND_HOST] = out_accept[SEND_HOST] && out_last[SEND_HOST] && wb_half;
  assign out_complete[SEND_MEM] = out_accept[SEND_MEM] && out_last[SEND_MEM];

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
        inflight_next[cap_data[b].tag[VICTIM_IDX_W-1:0]][b] = 1'b0;
        captured_next[cap_data[b].tag[VICTIM_IDX_W-1:0]][b] = 1'b1;
      end
    end
    for (int p = 0; p < BK_PIPES; p++) begin
      if (cap_fire[p]) inflight_next[cap_victim[p]] |= cap_op[p].mask;
    end

    if (rd_grant[READ_SNOOP]) snoop_read_next[rd_victim[READ_SNOOP]][rd_sector[READ_SNOOP]] = 1'b0;
    for (int p = 0; p < BK_PIPES; p++) begin
      for (int e = 0; e < VICTIMS; e++) begin
        held_next[e] &= ~take_owned[p][e];
        snoop_read_next[e] |= take_owned[p][e] & ~victim_take[p].from_array;
      end
    end

    if (done_any) done_next[done_pick] = 1'b1;

    if (freeze != '0) begin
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

  // offers skip the entries offered this cycle and last cycle, because an allocation arrives one
  // cycle after the offer it used. An entry named by a capture still on offer to the arbiter is
  // skipped too, so a late grant cannot land in a reused entry.
  always_comb begin
    for (int e = 0; e < VICTIMS; e++) begin
      offer_free[e] = !vb_busy[e];
      for (int p = 0; p < BK_PIPES; p++) begin
        if (offer_valid[p] && offer_index[p] == VICTIM_IDX_W'(e)) offer_free[e] = 1'b0;
        if (last_offer_valid[p] && last_offer_index[p] == VICTIM_IDX_W'(e)) offer_free[e] = 1'b0;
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid <= '0;
      last_offer_valid <= '0;
      offer_turn <= 1'b0;
      for (int p = 0; p < BK_PIPES; p++) begin
        offer_index[p] <= '0;
        last_offer_index[p] <= '0;
      end
    end else begin
      last_offer_valid <= offer_valid;
      last_offer_index <= offer_index;
      offer_valid[0]   <= offer_two || (offer_any && !offer_turn);
      offer_valid[1]   <= offer_two || (offer_any && offer_turn);
      offer_index[0]   <= offer_low;
      offer_index[1]   <= offer_two ? offer_high : offer_low;
      if (offer_any && !offer_two) offer_turn <= !offer_turn;
    end
  end

  assign vb_avail = offer_valid;
  for (genvar p = 0; p < BK_PIPES; p++) begin : g_offer
    assign vb_alloc_idx[p] = BK_VICTIM_W'(offer_index[p]);
  end

  // victim data array
  bk_evict_data #(
      .CFG(CFG)
  ) u_data (
      .clk           (clk),
      .rst_n         (rst_n),
      .cap_data_valid(cap_data_valid),
      .cap_data      (cap_data),
      .rd_valid      (rd_valid),
      .rd_sector     (rd_sector),
      .rd_victim     (rd_victim),
      .rd_grant      (rd_grant),
      .bank_data     (bank_data)
  );

  // snoop data from captured sectors
  bk_evict_vsnp #(
      .CFG(CFG)
  ) u_vsnp (
      .clk            (clk),
      .rst_n          (rst_n),
      .job_valid      (job_valid),
      .job_snp_id     ('{victim_take[0].snp_id, victim_take[1].snp_id}),
      .job_mask       (job_mask),
      .job_owner      (job_owner),
      .rd_valid       (rd_valid[READ_SNOOP]),
      .rd_sector      (rd_sector[READ_SNOOP]),
      .rd_victim      (rd_victim[READ_SNOOP]),
      .rd_grant       (rd_grant[READ_SNOOP]),
      .bank_data      (bank_data),
      .vsnp_data_valid(vsnp_data_valid),
      .vsnp_data      (vsnp_data),
      .vsnp_data_ready(vsnp_data_ready)
  );

  // host and memory senders
  for (genvar k = 0; k < SENDERS; k++) begin : g_send
    localparam int unsigned READER = (k == SEND_HOST) ? READ_HOST : READ_MEM;

    bk_evict_send #(
        .CFG(CFG)
    ) u_send (
        .clk           (clk),
        .rst_n         (rst_n),
        .freeze_ready  (send_ready[k]),
        .freeze        (freeze[k]),
        .freeze_victim (pick_victim),
        .freeze_tracker(pick_tracker),
        .held          (vb_held),
        .fresh_valid   (fresh_valid[k]),
        .fresh_victim  (fresh_victim[k]),
        .fresh_tracker (fresh_tracker[k]),
        .drop_valid    (drop_valid[k]),
        .drop_victim   (drop_victim[k]),
        .drop_tracker  (drop_tracker[k]),
        .rd_valid      (rd_valid[READER]),
        .rd_sector     (rd_sector[READER]),
        .rd_victim     (rd_victim[READER]),
        .rd_grant      (rd_grant[READER]),
        .bank_data     (bank_data),
        .out_valid     (out_valid[k]),
        .out_ready     (out_ready[k]),
        .out_data      (out_data[k]),
        .out_victim    (out_victim[k]),
        .out_tracker   (out_tracker[k]),
        .out_sector    (out_sector[k]),
        .out_first     (out_first[k]),
        .out_last      (out_last[k])
    );
  end

  // host write-back flits
  always_comb begin
    wbf_valid = out_valid[SEND_HOST];
    wbf = '0;
    wbf.op = BK_HREQ_WRITEBACK;
    wbf.txn = BK_TXN_W'(out_tracker[SEND_HOST]);
    wbf.line = vb_line[out_victim[SEND_HOST]];
    wbf.mask = vb_held[out_victim[SEND_HOST]];
    wbf.sector = out_sector[SEND_HOST];
    wbf.half = wb_half;
    wbf.last = out_last[SEND_HOST] && wb_half;
    wbf.data = wb_half ? out_data[SEND_HOST][BK_SECTOR_BITS-1:BK_FLIT_BITS] :
        out_data[SEND_HOST][BK_FLIT_BITS-1:0];
  end

  assign out_ready[SEND_HOST] = wbf_ready && wb_half;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wb_half <= 1'b0;
    else if (out_accept[SEND_HOST]) wb_half <= !wb_half;
  end

  // memory write-back beats
  always_comb begin
    mwb_valid = out_valid[SEND_MEM];
    mwb.txn = BK_TRACKER_W'(out_tracker[SEND_MEM]);
    mwb.line = vb_line[out_victim[SEND_MEM]];
    mwb.mask = vb_held[out_victim[SEND_MEM]];
    mwb.sector = out_sector[SEND_MEM];
    mwb.last = out_last[SEND_MEM];
    mwb.data = out_data[SEND_MEM];
  end

  assign out_ready[SEND_MEM] = mwb_ready;

  // write-back trackers
  always_comb begin
    update_valid = fresh_valid != '0;
    update_index = fresh_valid[SEND_MEM] ? fresh_tracker[SEND_MEM] : fresh_tracker[SEND_HOST];
    update_mask = fresh_valid[SEND_MEM] ? held_taken[fresh_victim[SEND_MEM]] :
        held_taken[fresh_victim[SEND_HOST]];
    for (int k = 0; k < SENDERS; k++) sent_index[k] = out_tracker[k];
  end

  bk_evict_track #(
      .CFG(CFG)
  ) u_track (
      .clk           (clk),
      .rst_n         (rst_n),
      .free_avail    (tracker_avail),
      .free_index    (tracker_free),
      .alloc_valid   (freeze != '0),
      .alloc_index   (pick_tracker),
      .alloc_line    (vb_line[frozen_victim]),
      .alloc_mask    (held_taken[frozen_victim]),
      .alloc_device  (vb_device[frozen_victim]),
      .update_valid  (update_valid),
      .update_index  (update_index),
      .update_mask   (update_mask),
      .release_valid (drop_valid != '0),
      .release_index (drop_valid[SEND_MEM] ? drop_tracker[SEND_MEM] : drop_tracker[SEND_HOST]),
      .sent_valid    (out_started),
      .sent_index    (sent_index),
      .wback_valid   (wback_valid),
      .wback         (wback),
      .mwb_done_valid(mwb_done_valid),
      .mwb_done      (mwb_done),
      .look_line     (vb_look_line),
      .tracked       (tracked),
      .flip_active   (flip_active),
      .flip_page     (flip_page),
      .page_busy     (tracker_busy),
      .freed         (tracker_freed),
      .entries       (tracker_entries),
      .err_valid     (err_valid),
      .err           (err)
  );

  // flip drain
  always_comb begin
    victim_busy = 1'b0;
    for (int e = 0; e < VICTIMS; e++) begin
      if (vb_valid[e] && vb_line[e][BK_LINE_W-1:4] == flip_page) victim_busy = 1'b1;
    end
  end

  assign flip_page_busy = flip_active && (victim_busy || tracker_busy);
  assign busy_entries = {tracker_entries, vb_busy};

  // the victim buffer is shared, so a victim entry coming free wakes the waiters of both pipes.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) busy_seen <= '0;
    else busy_seen <= vb_busy;
  end

  assign vb_free = {BK_PIPES{(busy_seen & ~vb_busy) != '0}} | tracker_freed;

  always_comb begin
    evt = '0;
    evt.wb_host = 3'(out_accept[SEND_HOST] && wb_half);
    evt.wb_mem = 3'(out_accept[SEND_MEM]);
  end

`ifndef SYNTHESIS
  logic          wbf_hold;
  logic          mwb_hold;
  bk_hreq_flit_t wbf_prev;
  bk_mem_wb_t    mwb_prev;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbf_hold <= 1'b0;
      mwb_hold <= 1'b0;
    end else begin
      wbf_hold <= wbf_valid && !wbf_ready;
      mwb_hold <= mwb_valid && !mwb_ready;
    end
  end

  always_ff @(posedge clk) begin
    wbf_prev <= wbf;
    mwb_prev <= mwb;
  end

  // handshakes
  a_wbf_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wbf_hold |-> wbf_valid && wbf == wbf_prev);
  a_mwb_stable :
  assert property (@(posedge clk) disable iff (!rst_n) mwb_hold |-> mwb_valid && mwb == mwb_prev);

  // entries
  a_offers_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      offer_valid == '1 |-> offer_index[0] != offer_index[1]);
  a_one_freeze :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(freeze));
  a_one_settle :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(fresh_valid));
  a_one_drop :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(drop_valid));
  a_host_sends_frozen :
  assert property (@(posedge clk) disable iff (!rst_n)
      wbf_valid |-> vb_valid[out_victim[SEND_HOST]] && vb_frozen[out_victim[SEND_HOST]]);
  a_mem_sends_frozen :
  assert property (@(posedge clk) disable iff (!rst_n)
      mwb_valid |-> vb_valid[out_victim[SEND_MEM]] && vb_frozen[out_victim[SEND_MEM]]);

  for (genvar b = 0; b < BK_SECTORS; b++) begin : g_check_capture
    a_capture_expected :
    assert property (@(posedge clk) disable iff (!rst_n)
        cap_data_valid[b] |-> vb_inflight[cap_data[b].tag[VICTIM_IDX_W-1:0]][b]);
  end

  for (genvar p = 0; p < BK_PIPES; p++) begin : g_check
    logic                         cap_hold;
    bk_pipe_op_t                  cap_prev;
    logic        [BK_SECTORS-1:0] take_found;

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
  end
`endif

endmodule
