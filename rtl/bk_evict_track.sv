module bk_evict_track
  import bk_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // free entry offers
    output logic [              BK_PIPES-1:0] free_avail,
    output logic [bk_clog2(CFG.trackers)-1:0] free_index[BK_PIPES],

    // allocation at freeze
    input logic                              alloc_valid,
    input logic [bk_clog2(CFG.trackers)-1:0] alloc_index,
    input logic [             BK_LINE_W-1:0] alloc_line,
    input logic [            BK_SECTORS-1:0] alloc_mask,
    input logic                              alloc_device,

    // final mask after the settle cycle
    input logic                              update_valid,
    input logic [bk_clog2(CFG.trackers)-1:0] update_index,
    input logic [            BK_SECTORS-1:0] update_mask,

    // message emptied by snoops
    input logic                              release_valid,
    input logic [bk_clog2(CFG.trackers)-1:0] release_index,

    // first flit or beat accepted
    input logic [              BK_PIPES-1:0] sent_valid,
    input logic [bk_clog2(CFG.trackers)-1:0] sent_index[BK_PIPES],

    input logic        wback_valid,
    // the host acknowledge carries no error status.
    /* verilator lint_off UNUSEDSIGNAL */
    input bk_wb_done_t wback,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        mwb_done_valid,
    input bk_wb_done_t mwb_done,

    input  logic [ BK_LINE_W-1:0] look_t1_line[BK_PIPES],
    output logic [BK_SECTORS-1:0] tracked     [BK_PIPES],

    input  logic [BK_PAGE_LINE_W-1:0] flip_page,
    output logic                      page_busy,

    output logic    [BK_PIPES-1:0] freed,
    output logic    [CFG.trackers-1:0] entries,
    output logic                   err_valid,
    output bk_err_t                err
);

  localparam int unsigned TRACKERS = CFG.trackers;
  localparam int unsigned HALF = CFG.trackers / 2;
  localparam int unsigned TRACKER_IDX_W = bk_clog2(CFG.trackers);
  localparam int unsigned ACK_WAIT_STOP = 8;
  localparam int unsigned ACK_WAIT_MAX = ACK_WAIT_STOP + TRACKERS;
  localparam int unsigned ACK_WAIT_W = bk_clog2(ACK_WAIT_MAX + 1);

  logic [TRACKERS-1:0] entry_valid;

  assign entries = entry_valid;
  logic [     TRACKERS-1:0] entry_sent;
  logic [     TRACKERS-1:0] entry_device;
  logic [     TRACKERS-1:0] valid_seen;
  logic [   BK_SECTORS-1:0] entry_mask       [TRACKERS];
  logic [    BK_LINE_W-1:0] entry_line       [TRACKERS];

  logic                     ack_hit;
  logic                     done_hit;
  logic [TRACKER_IDX_W-1:0] ack_index;
  logic [TRACKER_IDX_W-1:0] done_index;
  logic                     ack_error;
  logic                     write_error;
  logic [     TRACKERS-1:0] release_now;

  logic                     ack_error_seen;
  logic                     write_error_seen;
  logic [TRACKER_IDX_W-1:0] write_index;
  logic [    BK_ADDR_W-1:0] write_addr;
  logic [   ACK_WAIT_W-1:0] ack_waiting;
  logic                     ack_out;
  logic                     ack_stop;

  // the free entry of each pipe is found a cycle ahead and used a cycle after it is offered.
  // The offers of this cycle and the last one are skipped because either may still be taken.
  // No entry is offered while many acknowledge errors wait, see the error report below.
  for (genvar p = 0; p < BK_PIPES; p++) begin : g_free
    logic                     found;
    logic [TRACKER_IDX_W-1:0] found_index;
    logic                     last_avail;
    logic [TRACKER_IDX_W-1:0] last_index;

    always_comb begin
      found = 1'b0;
      found_index = '0;
      for (int i = HALF - 1; i >= 0; i--) begin
        if (!entry_valid[p*HALF+i] && !(free_avail[p] && free_index[p] == TRACKER_IDX_W'(p * HALF + i)) &&
            !(last_avail && last_index == TRACKER_IDX_W'(p * HALF + i))) begin
          found = 1'b1;
          found_index = TRACKER_IDX_W'(p * HALF + i);
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        free_avail[p] <= 1'b0;
        free_index[p] <= '0;
        last_avail <= 1'b0;
        last_index <= '0;
      end else begin
        free_avail[p] <= found && !ack_stop;
        free_index[p] <= found_index;
        last_avail <= free_avail[p];
        last_index <= free_index[p];
      end
    end
  end

  // acknowledges
  assign ack_index = TRACKER_IDX_W'(wback.txn);
  assign done_index = mwb_done.txn[TRACKER_IDX_W-1:0];
  assign ack_hit = wback_valid && 32'(wback.txn) < TRACKERS && entry_valid[ack_index] &&
      entry_sent[ack_index] && !entry_device[ack_index];
  assign done_hit = mwb_done_valid && 32'(mwb_done.txn) < TRACKERS &&
      entry_valid[done_index] && entry_sent[done_index] && entry_device[done_index];
  assign ack_error = wback_valid && !ack_hit;
  assign write_error = done_hit && mwb_done.status == BK_STATUS_ERR;

  always_comb begin
    release_now = '0;
    if (ack_hit) release_now[ack_index] = 1'b1;
    if (done_hit) release_now[done_index] = 1'b1;
    if (release_valid) release_now[release_index] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid <= '0;
      entry_sent  <= '0;
      for (int i = 0; i < TRACKERS; i++) entry_mask[i] <= '0;
    end else begin
      for (int i = 0; i < TRACKERS; i++) begin
        if (release_now[i]) entry_valid[i] <= 1'b0;
      end
      if (alloc_valid) begin
        entry_valid[alloc_index] <= 1'b1;
        entry_sent[alloc_index]  <= 1'b0;
        entry_mask[alloc_index]  <= alloc_mask;
      end
      if (update_valid) entry_mask[update_index] <= update_mask;
      for (int p = 0; p < BK_PIPES; p++) begin
        if (sent_valid[p]) entry_sent[sent_index[p]] <= 1'b1;
      end
    end
  end

  // every entry is compared at once, so the lines sit in flops with a write enable each rather
  // than in an array that synthesis would take for a memory.
  for (genvar i = 0; i < TRACKERS; i++) begin : g_entry
    always_ff @(posedge clk) begin
      if (alloc_valid && alloc_index == TRACKER_IDX_W'(i)) begin
        entry_line[i]   <= alloc_line;
        entry_device[i] <= alloc_device;
      end
    end
  end

  // lookups per pipe, compared in T1 against the lines the entries will hold in T2. An entry
  // allocated in the T1 cycle takes the compare of its new line.
  for (genvar p = 0; p < BK_PIPES; p++) begin : g_look
    logic            alloc_same;
    logic [HALF-1:0] match_next;
    logic [HALF-1:0] look_match;

    always_comb begin
      alloc_same = alloc_line == look_t1_line[p];
      for (int i = 0; i < HALF; i++) begin
        match_next[i] = entry_line[p*HALF+i] == look_t1_line[p];
        if (alloc_valid && alloc_index == TRACKER_IDX_W'(p * HALF + i)) match_next[i] = alloc_same;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) look_match <= '0;
      else look_match <= match_next;
    end

    always_comb begin
      tracked[p] = '0;
      for (int i = 0; i < HALF; i++) begin
        if (entry_valid[p*HALF+i] && look_match[i]) tracked[p] |= entry_mask[p*HALF+i];
      end
    end
  end

  // flip drain, registered with the allocation of the cycle so that a new entry counts at once
  logic page_hit;

  always_comb begin
    page_hit = alloc_valid && alloc_line[BK_LINE_W-1:4] == flip_page;
    for (int i = 0; i < TRACKERS; i++) begin
      if (entry_valid[i] && entry_line[i][BK_LINE_W-1:4] == flip_page) page_hit = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) page_busy <= 1'b0;
    else page_busy <= page_hit;
  end

  // release wake-ups
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_seen <= '0;
    else valid_seen <= entry_valid;
  end

  always_comb begin
    freed = '0;
    for (int i = 0; i < TRACKERS; i++) begin
      if (valid_seen[i] && !entry_valid[i]) freed[i/HALF] = 1'b1;
    end
  end

  // the failed line is read a cycle after its release, which is safe because a freed entry is
  // rewritten at the earliest by an allocation in that cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_error_seen   <= 1'b0;
      write_error_seen <= 1'b0;
    end else begin
      ack_error_seen   <= ack_error;
      write_error_seen <= write_error;
    end
  end

  always_ff @(posedge clk) write_index <= done_index;

  assign write_addr = {entry_line[write_index], 8'h00};

  // errors leave one a cycle, write errors first, so a write error never waits. Acknowledge
  // errors all have the same record, so the ones that wait are only counted. While
  // ACK_WAIT_STOP or more wait, no tracker entry is offered, so at most TRACKERS write errors
  // can still come ahead of them and the count stays within ACK_WAIT_MAX.
  assign ack_out = !write_error_seen && (ack_error_seen || ack_waiting != '0);
  assign ack_stop = 32'(ack_waiting) >= ACK_WAIT_STOP;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid   <= 1'b0;
      ack_waiting <= '0;
    end else begin
      err_valid   <= write_error_seen || ack_out;
      ack_waiting <= ack_waiting + ACK_WAIT_W'(ack_error_seen) - ACK_WAIT_W'(ack_out);
    end
  end

  always_ff @(posedge clk) begin
    if (write_error_seen) begin
      err <= '{code: BK_ERR_AXI_WRITE, addr: write_addr};
    end else if (ack_out) begin
      err <= '{code: BK_ERR_WB_ACK, addr: '0};
    end
  end

`ifndef SYNTHESIS
  for (genvar p = 0; p < BK_PIPES; p++) begin : g_check_free
    a_offer_free :
    assert property (@(posedge clk) disable iff (!rst_n) free_avail[p] |-> !entry_valid[free_index[p]]);
  end
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> !entry_valid[alloc_index]);
  a_release_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid |-> entry_valid[release_index] && entry_mask[release_index] == '0);
  a_update_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_valid |-> entry_valid[update_index] && !entry_sent[update_index]);
  a_update_narrows :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_valid |-> (update_mask & ~entry_mask[update_index]) == '0);
  for (genvar p = 0; p < BK_PIPES; p++) begin : g_check
    a_sent_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
        sent_valid[p] |-> entry_valid[sent_index[p]] && entry_mask[sent_index[p]] != '0);
  end

  // entry life cycle, also proved on the unit
  logic [     BK_PIPES-1:0] offer_seen;
  logic [TRACKER_IDX_W-1:0] offer_seen_index[BK_PIPES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_seen <= '0;
    end else begin
      offer_seen <= free_avail;
    end
  end

  always_ff @(posedge clk) offer_seen_index <= free_index;

  a_alloc_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid |-> offer_seen[alloc_line[0]] && alloc_index == offer_seen_index[alloc_line[0]]);
  for (genvar p = 0; p < BK_PIPES; p++) begin : g_check_life
    a_offer_own_half :
    assert property (@(posedge clk) disable iff (!rst_n) free_avail[p] |-> 32'(free_index[p]) / HALF == p);
    a_sent_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        sent_valid[p] |-> !entry_sent[sent_index[p]] && entry_device[sent_index[p]] == 1'(p));
  end
  a_update_settles :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_valid |-> $past(alloc_valid) && update_index == $past(alloc_index));
  a_release_unsent :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> !entry_sent[release_index]);
  a_done_known :
  assert property (@(posedge clk) disable iff (!rst_n) mwb_done_valid |-> done_hit);
  a_write_error_flagged :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_error |-> ##2 (err_valid && err.code == BK_ERR_AXI_WRITE));
  a_ack_flag_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      err_valid && err.code == BK_ERR_WB_ACK |-> $past(ack_out));
  a_ack_waiting_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(ack_waiting) <= ACK_WAIT_MAX);

  // registered lookups and flip flag against direct compares on the lines of the last cycle
  logic [     BK_LINE_W-1:0] look_line_seen[BK_PIPES];
  logic [BK_PAGE_LINE_W-1:0] page_seen;
  logic [    BK_SECTORS-1:0] tracked_direct[BK_PIPES];
  logic                      page_direct;

  always_ff @(posedge clk) begin
    look_line_seen <= look_t1_line;
    page_seen <= flip_page;
  end

  always_comb begin
    page_direct = 1'b0;
    for (int i = 0; i < TRACKERS; i++) begin
      if (entry_valid[i] && entry_line[i][BK_LINE_W-1:4] == page_seen) page_direct = 1'b1;
    end
    for (int p = 0; p < BK_PIPES; p++) begin
      tracked_direct[p] = '0;
      for (int i = 0; i < HALF; i++) begin
        if (entry_valid[p*HALF+i] && entry_line[p*HALF+i] == look_line_seen[p])
          tracked_direct[p] |= entry_mask[p*HALF+i];
      end
    end
  end

  for (genvar p = 0; p < BK_PIPES; p++) begin : g_check_look
    a_look_registered :
    assert property (@(posedge clk) disable iff (!rst_n) tracked[p] == tracked_direct[p]);
  end
  a_page_busy_covers :
  assert property (@(posedge clk) disable iff (!rst_n) page_direct |-> page_busy);
`endif

endmodule
