module evict_vb_formal
  import bk_pkg::*;
#(
    // a fair neighbour serves a request within this many cycles of its first asking
    parameter int unsigned PATIENCE = 2,
    // cycles that an entry may spend with uncaptured sectors, frozen, empty before its free, and
    // idle but still read by snoops
    parameter int unsigned CAPTURE_BOUND = 12,
    parameter int unsigned SEND_BOUND = 24,
    parameter int unsigned FREE_BOUND = 4,
    parameter int unsigned IDLE_BOUND = 12,
    // the progress bounds are checked in a proof of their own
    parameter bit PROGRESS = 1'b0,
    parameter int unsigned VICTIM_ENTRIES = 2
) (
    input logic clk,
    input logic rst_n,

    input logic             [  BK_PIPES-1:0]      alloc_valid,
    input bk_victim_alloc_t [  BK_PIPES-1:0]      alloc,
    input logic             [  BK_PIPES-1:0]      take_valid,
    input bk_victim_take_t  [  BK_PIPES-1:0]      take,
    input logic             [  BK_PIPES-1:0]      cap_grant,
    input logic             [BK_SECTORS-1:0]      cap_data_valid,
    input logic             [BK_SECTORS-1:0][0:0] cap_tag,
    input logic                                   snoop_read,
    input logic             [           0:0]      snoop_read_victim,
    input logic             [           1:0]      snoop_read_sector,
    input logic             [           1:0]      rd_grant,
    input logic             [           1:0]      out_ready,
    input logic             [  BK_PIPES-1:0]      tracker_avail,
    input logic             [  BK_PIPES-1:0][1:0] tracker_free,
    input logic             [ BK_LINE_W-1:0]      look_line
);

  localparam bk_cfg_t CFG = '{
      sets: 8,
      ways: 4,
      mshrs: 8,
      victims: VICTIM_ENTRIES,
      trackers: 4,
      sdb_slots: 8,
      wait_depth: 4,
      rsp_depth: 8,
      queue_depth: 2,
      bias_pages: 256,
      init_cycles: 16
  };
  localparam int unsigned VICTIMS = CFG.victims;
  localparam int unsigned IDX_W = bk_clog2(CFG.victims);
  localparam int unsigned TRACKER_IDX_W = bk_clog2(CFG.trackers);
  localparam int unsigned SENDERS = 2;

  // reset once at the start
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb assume (rst_n == started);

  // design under proof
  logic             [      BK_PIPES-1:0] vb_avail;
  logic             [   BK_VICTIM_W-1:0] vb_alloc_idx     [  BK_PIPES];
  bk_vb_look_t                           vb_look          [  BK_PIPES];
  logic             [    BK_SECTORS-1:0] tracked          [  BK_PIPES];
  logic             [     BK_LINE_W-1:0] vb_look_line     [  BK_PIPES];
  bk_victim_alloc_t                      victim_alloc     [  BK_PIPES];
  bk_victim_take_t                       victim_take      [  BK_PIPES];
  logic             [      BK_PIPES-1:0] cap_valid;
  bk_pipe_op_t                           cap_op           [  BK_PIPES];
  logic             [         IDX_W-1:0] cap_tag_list     [BK_SECTORS];
  logic                                  cap_done_valid;
  logic             [   BK_VICTIM_W-1:0] cap_done_victim;
  logic             [      BK_PIPES-1:0] job_valid;
  logic             [    BK_SECTORS-1:0] job_mask         [  BK_PIPES];
  logic             [         IDX_W-1:0] job_owner        [  BK_PIPES] [BK_SECTORS];
  logic             [       SENDERS-1:0] freeze;
  logic             [         IDX_W-1:0] pick_victim;
  logic             [ TRACKER_IDX_W-1:0] pick_tracker;
  logic             [       SENDERS-1:0] send_ready;
  logic             [       SENDERS-1:0] fresh_valid;
  logic             [         IDX_W-1:0] fresh_victim     [   SENDERS];
  logic             [ TRACKER_IDX_W-1:0] fresh_tracker    [   SENDERS];
  logic             [       SENDERS-1:0] drop_valid;
  logic             [         IDX_W-1:0] drop_victim      [   SENDERS];
  logic             [ TRACKER_IDX_W-1:0] drop_tracker     [   SENDERS];
  logic             [       SENDERS-1:0] rd_valid;
  logic             [               1:0] rd_sector        [   SENDERS];
  logic             [         IDX_W-1:0] rd_victim        [   SENDERS];
  logic             [BK_SECTOR_BITS-1:0] bank_data        [BK_SECTORS];
  logic             [       SENDERS-1:0] out_valid;
  logic             [BK_SECTOR_BITS-1:0] out_data         [   SENDERS];
  logic             [         IDX_W-1:0] out_victim       [   SENDERS];
  logic             [ TRACKER_IDX_W-1:0] out_tracker      [   SENDERS];
  logic             [               1:0] out_sector       [   SENDERS];
  logic             [       SENDERS-1:0] out_first;
  logic             [       SENDERS-1:0] out_last;
  logic             [       SENDERS-1:0] out_complete;
  logic             [       VICTIMS-1:0] vb_valid;
  logic             [    BK_SECTORS-1:0] vb_held          [   VICTIMS];
  logic             [    BK_SECTORS-1:0] vb_captured      [   VICTIMS];
  logic             [    BK_SECTORS-1:0] held_taken       [   VICTIMS];
  logic             [       VICTIMS-1:0] vb_frozen;
  logic             [       VICTIMS-1:0] vb_device;
  logic             [     BK_LINE_W-1:0] vb_line          [   VICTIMS];
  logic             [       VICTIMS-1:0] vb_busy;
  logic                                  page_busy;
  logic             [ TRACKER_IDX_W-1:0] tracker_free_list[  BK_PIPES];

  always_comb begin
    for (int p = 0; p < BK_PIPES; p++) begin
      victim_alloc[p] = alloc[p];
      victim_take[p] = take[p];
      vb_look_line[p] = look_line;
      tracked[p] = '0;
      tracker_free_list[p] = tracker_free[p];
    end
    for (int s = 0; s < BK_SECTORS; s++) begin
      cap_tag_list[s] = cap_tag[s];
      bank_data[s] = '0;
    end
    for (int k = 0; k < SENDERS; k++) out_complete[k] = out_valid[k] && out_ready[k] && out_last[k];
  end

  bk_evict_vb #(
      .CFG(CFG)
  ) u_vb (
      .clk               (clk),
      .rst_n             (rst_n),
      .victim_alloc_valid(alloc_valid),
      .victim_alloc      (victim_alloc),
      .vb_avail          (vb_avail),
      .vb_alloc_idx      (vb_alloc_idx),
      .vb_look_t1_line   (vb_look_line),
      .vb_look_line      (vb_look_line),
      .vb_look           (vb_look),
      .tracked           (tracked),
      .victim_take_valid (take_valid),
      .victim_take       (victim_take),
      .cap_valid         (cap_valid),
      .cap_op            (cap_op),
      .cap_grant         (cap_grant),
      .cap_data_valid    (cap_data_valid),
      .cap_tag           (cap_tag_list),
      .cap_done_valid    (cap_done_valid),
      .cap_done_victim   (cap_done_victim),
      .job_valid         (job_valid),
      .job_mask          (job_mask),
      .job_owner         (job_owner),
      .snoop_read        (snoop_read),
      .snoop_read_victim (snoop_read_victim),
      .snoop_read_sector (snoop_read_sector),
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
      .flip_page         ('0),
      .page_busy         (page_busy)
  );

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
      .tracker_free (tracker_free_list),
      .send_ready   (send_ready),
      .freeze       (freeze),
      .pick_victim  (pick_victim),
      .pick_tracker (pick_tracker)
  );

  for (genvar k = 0; k < SENDERS; k++) begin : g_send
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
        .rd_valid      (rd_valid[k]),
        .rd_sector     (rd_sector[k]),
        .rd_victim     (rd_victim[k]),
        .rd_grant      (rd_grant[k]),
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

  // neighbour models
  logic [BK_PIPES-1:0] avail_seen;
  logic [IDX_W-1:0] offered[BK_PIPES];
  logic [BK_SECTORS-1:0] cap_open[VICTIMS];
  logic [BK_SECTORS-1:0] cap_open_next[VICTIMS];
  logic [BK_SECTORS-1:0] job_open[VICTIMS];
  logic [BK_SECTORS-1:0] job_open_next[VICTIMS];

  always_ff @(posedge clk) begin
    for (int p = 0; p < BK_PIPES; p++) begin
      avail_seen[p] <= rst_n && vb_avail[p];
      offered[p] <= vb_alloc_idx[p][IDX_W-1:0];
    end
  end

  always_comb begin
    cap_open_next = cap_open;
    job_open_next = job_open;
    for (int s = 0; s < BK_SECTORS; s++) begin
      if (cap_data_valid[s]) cap_open_next[cap_tag[s]][s] = 1'b0;
    end
    for (int p = 0; p < BK_PIPES; p++) begin
      if (cap_valid[p] && cap_grant[p])
        cap_open_next[cap_op[p].victim[IDX_W-1:0]] |= cap_op[p].mask;
    end
    if (snoop_read) job_open_next[snoop_read_victim][snoop_read_sector] = 1'b0;
    for (int p = 0; p < BK_PIPES; p++) begin
      for (int s = 0; s < BK_SECTORS; s++) begin
        if (job_mask[p][s]) job_open_next[job_owner[p][s]][s] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < VICTIMS; e++) begin
        cap_open[e] <= '0;
        job_open[e] <= '0;
      end
    end else begin
      cap_open <= cap_open_next;
      job_open <= job_open_next;
    end
  end

  // allocations, grants, capture data and snoop reads
  always_comb begin
    if (rst_n) begin
      for (int p = 0; p < BK_PIPES; p++) begin
        assume (!alloc_valid[p] || (avail_seen[p] && alloc[p].dirty != '0 && alloc[p].line[0] == 1'(p)));
        assume (!cap_grant[p] || cap_valid[p]);
        // a request to a sector still in the buffer or the tracker waits, so a line never
        // brings back a sector that an entry still holds
        for (int e = 0; e < VICTIMS; e++) begin
          assume (!(alloc_valid[p] && vb_valid[e] && vb_line[e] == alloc[p].line && (vb_held[e] & alloc[p].dirty) != '0));
        end
      end
      for (int s = 0; s < BK_SECTORS; s++) begin
        assume (32'(cap_tag[s]) < VICTIMS);
        assume (!cap_data_valid[s] || cap_open[cap_tag[s]][s]);
      end
      for (int p = 0; p < BK_PIPES; p++) assume (32'(take[p].victim) < VICTIMS);
      assume (32'(snoop_read_victim) < VICTIMS);
      assume (!snoop_read || job_open[snoop_read_victim][snoop_read_sector]);
    end
  end

  // fairness
  localparam int unsigned WAIT_W = $clog2(PATIENCE + 2);
  localparam int unsigned OPEN_BASE = 2 * BK_PIPES + 2 * SENDERS;
  localparam int unsigned WAITERS = OPEN_BASE + 2 * VICTIMS * BK_SECTORS;
  logic [WAITERS-1:0] waiting;
  logic [ WAIT_W-1:0] waited  [WAITERS];

  always_comb begin
    for (int p = 0; p < BK_PIPES; p++) begin
      waiting[p] = cap_valid[p] && !cap_grant[p];
      waiting[BK_PIPES+p] = !tracker_avail[p];
    end
    for (int k = 0; k < SENDERS; k++) begin
      waiting[2*BK_PIPES+k] = rd_valid[k] && !rd_grant[k];
      waiting[2*BK_PIPES+SENDERS+k] = out_valid[k] && !out_ready[k];
    end
    for (int e = 0; e < VICTIMS; e++) begin
      for (int s = 0; s < BK_SECTORS; s++) begin
        waiting[OPEN_BASE+e*BK_SECTORS+s] = cap_open[e][s] && !(cap_data_valid[s] && cap_tag[s] == IDX_W'(e));
        waiting[OPEN_BASE+(VICTIMS+e)*BK_SECTORS+s] = job_open[e][s] &&
            !(snoop_read && snoop_read_victim == IDX_W'(e) && snoop_read_sector == 2'(s));
      end
    end
  end

  for (genvar i = 0; i < WAITERS; i++) begin : g_fair
    always_ff @(posedge clk) begin
      if (!rst_n || !waiting[i]) waited[i] <= '0;
      else waited[i] <= waited[i] + WAIT_W'(1);
    end

    always_comb if (rst_n) assume (waited[i] < WAIT_W'(PATIENCE));
  end

  // ghost state per entry: allocated, dirty sectors at allocation, sectors taken by snoops since,
  // write-back sent, and held by a sender
  logic [VICTIMS-1:0] ghost_live;
  logic [BK_SECTORS-1:0] ghost_dirty[VICTIMS];
  logic [BK_SECTORS-1:0] ghost_taken[VICTIMS];
  logic [VICTIMS-1:0] ghost_sent;
  logic [VICTIMS-1:0] ghost_sending;
  logic [VICTIMS-1:0] alloc_now;
  logic [VICTIMS-1:0] free_now;
  logic [VICTIMS-1:0] freeze_now;
  logic [VICTIMS-1:0] end_now;
  logic [VICTIMS-1:0] complete_now;

  always_comb begin
    for (int e = 0; e < VICTIMS; e++) begin
      alloc_now[e] = 1'b0;
      for (int p = 0; p < BK_PIPES; p++)
      if (alloc_valid[p] && offered[p] == IDX_W'(e)) alloc_now[e] = 1'b1;
      free_now[e] = vb_valid[e] && !u_vb.valid_next[e];
      freeze_now[e] = freeze != '0 && pick_victim == IDX_W'(e);
      complete_now[e] = 1'b0;
      end_now[e] = 1'b0;
      for (int k = 0; k < SENDERS; k++) begin
        if (out_complete[k] && out_victim[k] == IDX_W'(e)) complete_now[e] = 1'b1;
        if ((out_complete[k] && out_victim[k] == IDX_W'(e)) || (drop_valid[k] && drop_victim[k] == IDX_W'(e)))
          end_now[e] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ghost_live <= '0;
      ghost_sent <= '0;
      ghost_sending <= '0;
      for (int e = 0; e < VICTIMS; e++) begin
        ghost_dirty[e] <= '0;
        ghost_taken[e] <= '0;
      end
    end else begin
      for (int e = 0; e < VICTIMS; e++) begin
        if (free_now[e]) ghost_live[e] <= 1'b0;
        if (complete_now[e]) ghost_sent[e] <= 1'b1;
        if (end_now[e]) ghost_sending[e] <= 1'b0;
        if (freeze_now[e]) ghost_sending[e] <= 1'b1;
        ghost_taken[e] <= ghost_taken[e] | (vb_held[e] & ~held_taken[e]);
        for (int p = 0; p < BK_PIPES; p++) begin
          if (alloc_valid[p] && offered[p] == IDX_W'(e)) begin
            ghost_live[e]  <= 1'b1;
            ghost_sent[e]  <= 1'b0;
            ghost_dirty[e] <= alloc[p].dirty;
            ghost_taken[e] <= '0;
          end
        end
      end
    end
  end

  // ages for the bounded progress checks
  localparam int unsigned AGE_W = 6;
  logic [VICTIMS-1:0] aging[4];
  logic [  AGE_W-1:0] age  [4] [VICTIMS];

  always_comb begin
    for (int e = 0; e < VICTIMS; e++) begin
      aging[0][e] = vb_valid[e] && (vb_held[e] & ~vb_captured[e]) != '0;
      aging[1][e] = vb_frozen[e];
      aging[2][e] = vb_valid[e] && vb_held[e] == '0 && !vb_frozen[e];
      aging[3][e] = !vb_valid[e] && vb_busy[e];
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < 4; k++) begin
      for (int e = 0; e < VICTIMS; e++) begin
        if (!rst_n || !aging[k][e]) age[k][e] <= '0;
        else if (age[k][e] != '1) age[k][e] <= age[k][e] + AGE_W'(1);
      end
    end
  end

  // properties
  always_comb begin
    if (rst_n) begin
      for (int p = 0; p < BK_PIPES; p++) begin
        // an allocation lands on an idle entry, never on one of the other pipe
        if (alloc_valid[p]) assert (!vb_busy[offered[p]]);
      end
      if (alloc_valid == '1) assert (offered[0] != offered[1]);
      for (int e = 0; e < VICTIMS; e++) begin
        assert (vb_valid[e] == ghost_live[e]);
        // every entry in use has a reason: a frozen entry sits in a sender, a capture in flight is
        // owed by the bank, a snoop read by the snoop reader
        assert (vb_frozen[e] == ghost_sending[e]);
        assert (u_vb.vb_inflight[e] == cap_open[e]);
        assert (u_vb.vb_snoop_read[e] == job_open[e]);
        assert (vb_busy[e] == (vb_valid[e] || cap_open[e] != '0 || job_open[e] != '0));
        // freed once, with nothing left in a sender, by its send or by snoops taking every sector
        if (free_now[e])
          assert (!ghost_sending[e] && !end_now[e] && vb_held[e] == '0 &&
            (ghost_sent[e] || (ghost_dirty[e] & ~ghost_taken[e]) == '0));
        // a sender takes, drops and completes only a live entry, and each freeze once
        if (freeze_now[e]) assert (vb_valid[e] && !ghost_sending[e] && vb_held[e] != '0);
        if (end_now[e]) assert (vb_valid[e] && ghost_sending[e]);
        if (alloc_now[e]) assert (!ghost_sending[e]);
        // an entry left empty is freed once its capture report is out
        assert (32'(age[2][e]) < FREE_BOUND);
        // no leak under fair neighbours
        if (PROGRESS) begin
          assert (32'(age[0][e]) < CAPTURE_BOUND);
          assert (32'(age[1][e]) < SEND_BOUND);
          assert (32'(age[3][e]) < IDLE_BOUND);
        end
      end
    end
  end

endmodule
