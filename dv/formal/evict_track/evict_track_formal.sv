module evict_track_formal
  import bk_pkg::*;
#(
    // cycles that a fair sender, host or memory may keep an entry waiting in one phase
    parameter int unsigned PATIENCE   = 3,
    // cycles from allocation to free
    parameter int unsigned FREE_BOUND = 12
) (
    input logic clk,
    input logic rst_n,

    input logic                                  alloc_valid,
    input logic        [               1:0]      alloc_index,
    input logic        [     BK_LINE_W-1:0]      alloc_line,
    input logic        [    BK_SECTORS-1:0]      alloc_mask,
    input logic                                  alloc_device,
    input logic                                  update_valid,
    input logic        [               1:0]      update_index,
    input logic        [    BK_SECTORS-1:0]      update_mask,
    input logic                                  release_valid,
    input logic        [               1:0]      release_index,
    input logic        [      BK_PIPES-1:0]      sent_valid,
    input logic        [      BK_PIPES-1:0][1:0] sent_index,
    input logic                                  wback_valid,
    input bk_wb_done_t                           wback,
    input logic                                  mwb_done_valid,
    input bk_wb_done_t                           mwb_done,
    input logic        [     BK_LINE_W-1:0]      look_line,
    input logic        [BK_PAGE_LINE_W-1:0]      flip_page
);

  localparam bk_cfg_t CFG = '{
      sets: 8,
      ways: 4,
      mshrs: 8,
      victims: 2,
      trackers: 4,
      sdb_slots: 8,
      wait_depth: 4,
      rsp_depth: 8,
      queue_depth: 2,
      bias_pages: 256,
      init_cycles: 16
  };
  localparam int unsigned TRACKERS = CFG.trackers;
  localparam int unsigned HALF = TRACKERS / 2;
  localparam int unsigned IDX_W = bk_clog2(CFG.trackers);

  // reset once at the start
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb assume (rst_n == started);

  // design under proof
  logic    [  BK_PIPES-1:0] free_avail;
  logic    [     IDX_W-1:0] free_index [BK_PIPES];
  logic    [     IDX_W-1:0] sent_list  [BK_PIPES];
  logic    [ BK_LINE_W-1:0] look_list  [BK_PIPES];
  logic    [BK_SECTORS-1:0] tracked    [BK_PIPES];
  logic                     page_busy;
  logic    [  BK_PIPES-1:0] freed;
  logic    [  TRACKERS-1:0] entries;
  logic                     err_valid;
  bk_err_t                  err;

  always_comb begin
    for (int p = 0; p < BK_PIPES; p++) begin
      sent_list[p] = sent_index[p];
      look_list[p] = look_line;
    end
  end

  bk_evict_track #(
      .CFG(CFG)
  ) u_track (
      .clk           (clk),
      .rst_n         (rst_n),
      .free_avail    (free_avail),
      .free_index    (free_index),
      .alloc_valid   (alloc_valid),
      .alloc_index   (alloc_index),
      .alloc_line    (alloc_line),
      .alloc_mask    (alloc_mask),
      .alloc_device  (alloc_device),
      .update_valid  (update_valid),
      .update_index  (update_index),
      .update_mask   (update_mask),
      .release_valid (release_valid),
      .release_index (release_index),
      .sent_valid    (sent_valid),
      .sent_index    (sent_list),
      .wback_valid   (wback_valid),
      .wback         (wback),
      .mwb_done_valid(mwb_done_valid),
      .mwb_done      (mwb_done),
      .look_t1_line  (look_list),
      .tracked       (tracked),
      .flip_page     (flip_page),
      .page_busy     (page_busy),
      .freed         (freed),
      .entries       (entries),
      .err_valid     (err_valid),
      .err           (err)
  );

  // ghost entry phases: taken at a freeze, settled a cycle later, then sent or released empty,
  // and a sent entry waits for its acknowledge or its write response
  typedef enum logic [1:0] {
    FREE    = 2'd0,
    FRESH   = 2'd1,
    SETTLED = 2'd2,
    SENT    = 2'd3
  } phase_e;

  phase_e phase[TRACKERS];
  phase_e phase_next[TRACKERS];
  logic [BK_SECTORS-1:0] ghost_mask[TRACKERS];
  logic [TRACKERS-1:0] ghost_device;
  logic [BK_PIPES-1:0] avail_seen;
  logic [IDX_W-1:0] offered[BK_PIPES];
  logic alloc_seen;
  logic [IDX_W-1:0] alloc_seen_index;

  logic good_ack;
  logic bad_ack;
  logic write_failed;
  logic [TRACKERS-1:0] ack_now;
  logic [TRACKERS-1:0] done_now;
  logic [TRACKERS-1:0] release_now;
  logic [TRACKERS-1:0] sent_now;

  always_comb begin
    good_ack = wback_valid && 32'(wback.txn) < TRACKERS && phase[IDX_W'(wback.txn)] == SENT &&
        !ghost_device[IDX_W'(wback.txn)];
    bad_ack = wback_valid && !good_ack;
    write_failed = mwb_done_valid && mwb_done.status == BK_STATUS_ERR;
    for (int i = 0; i < TRACKERS; i++) begin
      ack_now[i] = good_ack && IDX_W'(wback.txn) == IDX_W'(i);
      done_now[i] = mwb_done_valid && IDX_W'(mwb_done.txn) == IDX_W'(i);
      release_now[i] = release_valid && release_index == IDX_W'(i);
      sent_now[i] = 1'b0;
      for (int p = 0; p < BK_PIPES; p++)
      if (sent_valid[p] && sent_index[p] == IDX_W'(i)) sent_now[i] = 1'b1;
      phase_next[i] = phase[i];
      if (phase[i] == FRESH) phase_next[i] = SETTLED;
      if (sent_now[i]) phase_next[i] = SENT;
      if (ack_now[i] || done_now[i] || release_now[i]) phase_next[i] = FREE;
      if (alloc_valid && alloc_index == IDX_W'(i)) phase_next[i] = FRESH;
    end
  end

  always_ff @(posedge clk) begin
    alloc_seen <= rst_n && alloc_valid;
    alloc_seen_index <= alloc_index;
    for (int p = 0; p < BK_PIPES; p++) begin
      avail_seen[p] <= rst_n && free_avail[p];
      offered[p] <= free_index[p];
    end
    for (int i = 0; i < TRACKERS; i++) begin
      if (!rst_n) phase[i] <= FREE;
      else phase[i] <= phase_next[i];
      if (alloc_valid && alloc_index == IDX_W'(i)) begin
        ghost_mask[i]   <= alloc_mask;
        ghost_device[i] <= alloc_device;
      end
      if (update_valid && update_index == IDX_W'(i)) ghost_mask[i] <= update_mask;
    end
  end

  // the picker allocates the entry offered to the line's pipe a cycle before; its sender settles
  // the mask in the next cycle, then releases an empty message or sends the first flit of one
  // with sectors; the memory unit reports a write response only for a write that it carries
  always_comb begin
    if (rst_n) begin
      assume (!alloc_valid || (avail_seen[alloc_line[0]] && alloc_index == offered[alloc_line[0]]));
      assume (update_valid == alloc_seen);
      assume (!update_valid || (update_index == alloc_seen_index &&
          (update_mask & ~ghost_mask[update_index]) == '0));
      assume (!release_valid || (phase[release_index] == SETTLED && ghost_mask[release_index] == '0));
      for (int p = 0; p < BK_PIPES; p++) begin
        assume (!sent_valid[p] || (phase[sent_index[p]] == SETTLED && ghost_mask[sent_index[p]] != '0 &&
            ghost_device[sent_index[p]] == 1'(p)));
      end
      if (sent_valid == '1) assume (sent_index[0] != sent_index[1]);
      assume (!mwb_done_valid || (32'(mwb_done.txn) < TRACKERS && phase[IDX_W'(mwb_done.txn)] == SENT &&
          ghost_device[IDX_W'(mwb_done.txn)]));
    end
  end

  // fairness: an entry waits at most PATIENCE cycles in each phase
  localparam int unsigned WAIT_W = $clog2(PATIENCE + 2);
  logic [WAIT_W-1:0] waited[TRACKERS];

  for (genvar i = 0; i < TRACKERS; i++) begin : g_fair
    always_ff @(posedge clk) begin
      if (!rst_n || phase_next[i] != phase[i] || phase[i] == FREE) waited[i] <= '0;
      else waited[i] <= waited[i] + WAIT_W'(1);
    end

    always_comb if (rst_n) assume (waited[i] < WAIT_W'(PATIENCE));
  end

  // error report history: acknowledge errors owed, and write errors of the last two cycles
  logic [7:0] acks_owed;
  logic [2:1] write_failed_q;
  logic bad_ack_q;
  logic ack_flag;
  logic write_flag;

  assign ack_flag   = err_valid && err.code == BK_ERR_WB_ACK;
  assign write_flag = err_valid && err.code == BK_ERR_AXI_WRITE;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acks_owed <= '0;
      write_failed_q <= '0;
      bad_ack_q <= 1'b0;
    end else begin
      acks_owed <= acks_owed + 8'(bad_ack) - 8'(ack_flag);
      write_failed_q <= {write_failed_q[1], write_failed};
      bad_ack_q <= bad_ack;
    end
  end

  // ages
  localparam int unsigned AGE_W = $clog2(FREE_BOUND + 2);
  logic [AGE_W-1:0] live_age[TRACKERS];

  always_ff @(posedge clk) begin
    for (int i = 0; i < TRACKERS; i++) begin
      if (!rst_n || !entries[i]) live_age[i] <= '0;
      else if (live_age[i] != '1) live_age[i] <= live_age[i] + AGE_W'(1);
    end
  end

  // properties
  always_comb begin
    if (rst_n) begin
      // offers and allocations name free entries of the pipe's own half
      for (int p = 0; p < BK_PIPES; p++) begin
        if (free_avail[p]) assert (!entries[free_index[p]] && 32'(free_index[p]) / HALF == p);
      end
      if (alloc_valid) assert (!entries[alloc_index]);
      for (int i = 0; i < TRACKERS; i++) begin
        // an entry is in use from its allocation until its acknowledge, its write response or its
        // release, so each frees it exactly once and nothing else frees it
        assert (entries[i] == (phase[i] != FREE));
        assert (32'(live_age[i]) < FREE_BOUND);
      end
      // a write error is reported two cycles later, and every acknowledge for an entry not in
      // use is reported once: the report is never idle while one is owed from before the last
      // cycle, and the count of those owed stays bounded
      assert (write_flag == write_failed_q[2]);
      if (!err_valid) assert (acks_owed == 8'(bad_ack_q));
      assert (32'(acks_owed) == 32'(bad_ack_q) + 32'(u_track.ack_waiting) + 32'(ack_flag));
      assert (32'(acks_owed) <= TRACKERS + 10);
    end
  end

endmodule
