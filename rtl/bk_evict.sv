module bk_evict
  import bk_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // tag pipes
    input  logic             [   BK_PIPES-1:0] victim_alloc_valid,
    input  bk_victim_alloc_t                   victim_alloc      [BK_PIPES],
    output logic             [   BK_PIPES-1:0] vb_avail,
    output logic                               vb_spare,
    output logic             [BK_VICTIM_W-1:0] vb_alloc_idx      [BK_PIPES],
    input  logic             [  BK_LINE_W-1:0] vb_look_t1_line   [BK_PIPES],
    input  logic             [  BK_LINE_W-1:0] vb_look_line      [BK_PIPES],
    output bk_vb_look_t                        vb_look           [BK_PIPES],
    input  logic             [   BK_PIPES-1:0] victim_take_valid,
    input  bk_victim_take_t                    victim_take       [BK_PIPES],

    // capture reads
    output logic            [   BK_PIPES-1:0] cap_valid,
    output bk_pipe_op_t                       cap_op         [  BK_PIPES],
    input  logic            [   BK_PIPES-1:0] cap_grant,
    input  logic            [ BK_SECTORS-1:0] cap_data_valid,
    input  bk_sector_data_t                   cap_data       [BK_SECTORS],
    output logic                              cap_done_valid,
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
    input  logic                                flip_active,
    input  logic [          BK_PAGE_LINE_W-1:0] flip_page,
    output logic                                flip_page_busy,
    output logic [                BK_PIPES-1:0] vb_free,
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
  logic [    BK_SECTORS-1:0] vb_held         [   VICTIMS];
  logic [    BK_SECTORS-1:0] vb_captured     [   VICTIMS];
  logic [    BK_SECTORS-1:0] held_taken      [   VICTIMS];
  logic [       VICTIMS-1:0] vb_frozen;
  logic [       VICTIMS-1:0] vb_device;
  logic [     BK_LINE_W-1:0] vb_line         [   VICTIMS];
  logic [       VICTIMS-1:0] vb_busy;
  logic [  VICTIM_IDX_W-1:0] cap_tag         [BK_SECTORS];
  logic                      victim_busy;
  logic                      page_formed;
  logic [       VICTIMS-1:0] busy_seen;

  // snoop jobs
  logic [      BK_PIPES-1:0] job_valid;
  logic [    BK_SECTORS-1:0] job_mask        [  BK_PIPES];
  logic [  VICTIM_IDX_W-1:0] job_owner       [  BK_PIPES] [BK_SECTORS];

  // victim array reads
  logic [       READERS-1:0] rd_valid;
  logic [               1:0] rd_sector       [   READERS];
  logic [  VICTIM_IDX_W-1:0] rd_victim       [   READERS];
  logic [       READERS-1:0] rd_grant;
  logic [BK_SECTOR_BITS-1:0] bank_data       [BK_SECTORS];

  // senders
  logic [       SENDERS-1:0] send_ready;
  logic [       SENDERS-1:0] freeze;
  logic [  VICTIM_IDX_W-1:0] pick_victim;
  logic [ TRACKER_IDX_W-1:0] pick_tracker;
  logic [       SENDERS-1:0] fresh_valid;
  logic [  VICTIM_IDX_W-1:0] fresh_victim    [   SENDERS];
  logic [ TRACKER_IDX_W-1:0] fresh_tracker   [   SENDERS];
  logic [       SENDERS-1:0] drop_valid;
  logic [  VICTIM_IDX_W-1:0] drop_victim     [   SENDERS];
  logic [ TRACKER_IDX_W-1:0] drop_tracker    [   SENDERS];
  logic [       SENDERS-1:0] out_valid;
  logic [       SENDERS-1:0] out_ready;
  logic [BK_SECTOR_BITS-1:0] out_data        [   SENDERS];
  logic [  VICTIM_IDX_W-1:0] out_victim      [   SENDERS];
  logic [ TRACKER_IDX_W-1:0] out_tracker     [   SENDERS];
  logic [               1:0] out_sector      [   SENDERS];
  logic [       SENDERS-1:0] out_first;
  logic [       SENDERS-1:0] out_last;
  logic [       SENDERS-1:0] out_accept;
  logic [       SENDERS-1:0] out_complete;
  logic [       SENDERS-1:0] out_started;
  logic                      wb_half;

  // trackers
  logic [      BK_PIPES-1:0] tracker_avail;
  logic [ TRACKER_IDX_W-1:0] tracker_free    [  BK_PIPES];
  logic [    BK_SECTORS-1:0] tracked         [  BK_PIPES];
  logic                      tracker_busy;
  logic [  CFG.trackers-1:0] tracker_entries;
  logic [      BK_PIPES-1:0] tracker_freed;
  logic                      update_valid;
  logic [ TRACKER_IDX_W-1:0] update_index;
  logic [    BK_SECTORS-1:0] update_mask;
  logic [ TRACKER_IDX_W-1:0] sent_index      [  BK_PIPES];

  // victim entries, lookups, captures and offers
  for (genvar b = 0; b < BK_SECTORS; b++) begin : g_cap_tag
    assign cap_tag[b] = cap_data[b].tag[VICTIM_IDX_W-1:0];
  end

  bk_evict_vb #(
      .CFG(CFG)
  ) u_vb (
      .clk               (clk),
      .rst_n             (rst_n),
      .victim_alloc_valid(victim_alloc_valid),
      .victim_alloc      (victim_alloc),
      .vb_avail          (vb_avail),
      .vb_alloc_idx      (vb_alloc_idx),
      .vb_look_t1_line   (vb_look_t1_line),
      .vb_look_line      (vb_look_line),
      .vb_look           (vb_look),
      .tracked           (tracked),
      .victim_take_valid (victim_take_valid),
      .victim_take       (victim_take),
      .cap_valid         (cap_valid),
      .cap_op            (cap_op),
      .cap_grant         (cap_grant),
      .cap_data_valid    (cap_data_valid),
      .cap_tag           (cap_tag),
      .cap_done_valid    (cap_done_valid),
      .cap_done_victim   (cap_done_victim),
      .job_valid         (job_valid),
      .job_mask          (job_mask),
      .job_owner         (job_owner),
      .snoop_read        (rd_grant[READ_SNOOP]),
      .snoop_read_victim (rd_victim[READ_SNOOP]),
      .snoop_read_sector (rd_sector[READ_SNOOP]),
      .freeze            (freeze != '0),
      .frozen_victim     (pick_victim),
      .drop_valid        (drop_valid),
      .drop_victim       (drop_victim),
      .out_complete      (out_complete),
      .out_victim        (out_victim),
      .vb_valid          (vb_valid),
      .vb_held           (vb_held),
      .vb_captured       (vb_captured),
      .held_taken        (held_taken),
      .vb_frozen         (vb_frozen),
      .vb_device         (vb_device),
      .vb_line           (vb_line),
      .vb_busy           (vb_busy),
      .flip_page         (flip_page),
      .page_busy         (victim_busy)
  );

  // entry to freeze next
  bk_evict_pick #(
      .CFG(CFG)
  ) u_pick (
      .clk          (clk),
      .rst_n        (rst_n),
      .vb_valid     (vb_valid),
      .vb_held      (vb_held),
      .vb_captured  (vb_captured),
      .vb_frozen    (vb_frozen),
      .vb_device    (vb_device),
      .vb_line      (vb_line),
      .tracker_avail(tracker_avail),
      .tracker_free (tracker_free),
      .send_ready   (send_ready),
      .freeze       (freeze),
      .pick_victim  (pick_victim),
      .pick_tracker (pick_tracker)
  );

  // message start and end
  assign out_accept[SEND_HOST] = wbf_valid && wbf_ready;
  assign out_accept[SEND_MEM] = mwb_valid && mwb_ready;
  assign out_started[SEND_HOST] = out_accept[SEND_HOST] && out_first[SEND_HOST] && !wb_half;
  assign out_started[SEND_MEM] = out_accept[SEND_MEM] && out_first[SEND_MEM];
  assign out_complete[SEND_HOST] = out_accept[SEND_HOST] && out_last[SEND_HOST] && wb_half;
  assign out_complete[SEND_MEM] = out_accept[SEND_MEM] && out_last[SEND_MEM];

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
      .alloc_line    (vb_line[pick_victim]),
      .alloc_mask    (held_taken[pick_victim]),
      .alloc_device  (vb_device[pick_victim]),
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
      .look_t1_line  (vb_look_t1_line),
      .tracked       (tracked),
      .flip_page     (flip_page),
      .page_busy     (tracker_busy),
      .freed         (tracker_freed),
      .entries       (tracker_entries),
      .err_valid     (err_valid),
      .err           (err)
  );

  // flip drain. The flags of the buffer and the trackers are registered, so a flip reads as busy
  // in its first cycle, before a flag formed for its page exists.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) page_formed <= 1'b0;
    else page_formed <= flip_active;
  end

  assign flip_page_busy = flip_active && (victim_busy || tracker_busy || !page_formed);
  assign busy_entries   = {tracker_entries, vb_busy};

  // the victim buffer is shared, so a victim entry coming free wakes the waiters of both pipes.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) busy_seen <= '0;
    else busy_seen <= vb_busy;
  end

  assign vb_free = {BK_PIPES{(busy_seen & ~vb_busy) != '0}} | tracker_freed;
  assign vb_spare = !(&vb_busy);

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

  // the flip sequencer holds its page from the cycle it starts to the cycle it ends
  logic [BK_PAGE_LINE_W-1:0] flip_page_seen;

  always_ff @(posedge clk) flip_page_seen <= flip_page;

  a_flip_page_held :
  assert property (@(posedge clk) disable iff (!rst_n) flip_active && page_formed |-> flip_page == flip_page_seen);

  // senders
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

  // entry life cycle across the buffer and the senders, also proved on the unit
  logic [VICTIMS-1:0] ghost_sending;
  logic [VICTIMS-1:0] ghost_sent;
  logic [BK_SECTORS-1:0] ghost_dirty[VICTIMS];
  logic [BK_SECTORS-1:0] ghost_taken[VICTIMS];
  logic [VICTIMS-1:0] freeze_now;
  logic [VICTIMS-1:0] end_now;
  logic [VICTIMS-1:0] complete_now;
  logic [VICTIMS-1:0] alloc_now;
  logic [VICTIMS-1:0] free_allowed;
  logic [VICTIM_IDX_W-1:0] alloc_offered[BK_PIPES];

  always_ff @(posedge clk) begin
    for (int p = 0; p < BK_PIPES; p++) alloc_offered[p] <= vb_alloc_idx[p][VICTIM_IDX_W-1:0];
  end

  always_comb begin
    for (int e = 0; e < VICTIMS; e++) begin
      freeze_now[e] = freeze != '0 && pick_victim == VICTIM_IDX_W'(e);
      alloc_now[e]  = 1'b0;
      for (int p = 0; p < BK_PIPES; p++) begin
        if (victim_alloc_valid[p] && alloc_offered[p] == VICTIM_IDX_W'(e)) alloc_now[e] = 1'b1;
      end
      complete_now[e] = 1'b0;
      end_now[e] = 1'b0;
      for (int k = 0; k < SENDERS; k++) begin
        if (out_complete[k] && out_victim[k] == VICTIM_IDX_W'(e)) complete_now[e] = 1'b1;
        if (drop_valid[k] && drop_victim[k] == VICTIM_IDX_W'(e)) end_now[e] = 1'b1;
      end
      end_now[e] = end_now[e] || complete_now[e];
      free_allowed[e] = !ghost_sending[e] && !end_now[e] && vb_held[e] == '0 &&
          (ghost_sent[e] || (ghost_dirty[e] & ~ghost_taken[e]) == '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ghost_sending <= '0;
      ghost_sent <= '0;
      for (int e = 0; e < VICTIMS; e++) begin
        ghost_dirty[e] <= '0;
        ghost_taken[e] <= '0;
      end
    end else begin
      for (int e = 0; e < VICTIMS; e++) begin
        if (end_now[e]) ghost_sending[e] <= 1'b0;
        if (freeze_now[e]) ghost_sending[e] <= 1'b1;
        if (complete_now[e]) ghost_sent[e] <= 1'b1;
        ghost_taken[e] <= ghost_taken[e] | (vb_held[e] & ~held_taken[e]);
        for (int p = 0; p < BK_PIPES; p++) begin
          if (victim_alloc_valid[p] && alloc_offered[p] == VICTIM_IDX_W'(e)) begin
            ghost_sent[e]  <= 1'b0;
            ghost_dirty[e] <= victim_alloc[p].dirty;
            ghost_taken[e] <= '0;
          end
        end
      end
    end
  end

  for (genvar e = 0; e < VICTIMS; e++) begin : g_check_entry
    // freed once, by its write-back or by snoops taking every sector, with no sender holding it
    a_free_done :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        vb_valid[e]
    ) && !vb_valid[e] |-> $past(
        free_allowed[e]
    ));
    a_freeze_live :
    assert property (@(posedge clk) disable iff (!rst_n)
        freeze_now[e] |-> vb_valid[e] && !ghost_sending[e] && vb_held[e] != '0);
    a_end_frozen :
    assert property (@(posedge clk) disable iff (!rst_n) end_now[e] |-> vb_valid[e] && ghost_sending[e]);
    a_alloc_not_sending :
    assert property (@(posedge clk) disable iff (!rst_n) alloc_now[e] |-> !ghost_sending[e]);
    a_frozen_in_sender :
    assert property (@(posedge clk) disable iff (!rst_n) vb_frozen[e] == ghost_sending[e]);
  end
`endif

endmodule
