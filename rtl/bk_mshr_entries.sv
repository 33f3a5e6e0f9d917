module bk_mshr_entries
  import bk_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_DEFAULT,
    parameter int unsigned N = CFG.mshrs,
    parameter int unsigned INDEX_W = bk_clog2(CFG.mshrs)
) (
    input logic clk,
    input logic rst_n,

    // allocations and merges at T3
    input  logic     [BK_PIPES-1:0]         miss_valid,
    input  bk_miss_t                        miss        [BK_PIPES],
    input  logic     [BK_PIPES-1:0]         alloc,
    input  logic     [ INDEX_W-1:0]         offer_index [BK_PIPES],
    input  logic     [BK_PIPES-1:0]         fast_load,
    output logic     [BK_PIPES-1:0][N-1:0]  merge_hit,
    input  logic                            cap_done_valid,
    input  logic     [BK_VICTIM_W-1:0]      cap_done_victim,

    // requests sent and fills taken
    input logic                  send_load,
    input logic [   INDEX_W-1:0] send_pick,
    input logic [BK_SECTORS-1:0] send_open,
    input logic [BK_SECTORS-1:0] send_held,
    input logic                  head_move,
    input logic [   INDEX_W-1:0] head_index,
    input logic [           1:0] head_sector,
    input logic                  bounced,
    input logic [   INDEX_W-1:0] bounce_index,
    input logic [           1:0] bounce_sector,
    input logic                  retry_load,
    input logic [   INDEX_W-1:0] retry_index,
    input logic [           1:0] retry_sector,

    // installs, deferred primaries, acknowledges and releases
    input logic                  filled_valid,
    input logic [   INDEX_W-1:0] filled_index,
    input logic [           1:0] filled_sector,
    input logic                  filled_deferred,
    input logic                  filled_host,
    input logic                  primary_load,
    input logic [   INDEX_W-1:0] primary_index,
    input logic [           1:0] primary_sector,
    input logic [  BK_PIPES-1:0] primary_done,
    input logic [   INDEX_W-1:0] primary_done_index [BK_PIPES],
    input logic [           1:0] primary_done_sector[BK_PIPES],
    input logic                  ack_load,
    input logic [   INDEX_W-1:0] ack_pick,
    input logic                  release_start,
    input logic [   INDEX_W-1:0] release_pick,
    input logic [  BK_PIPES-1:0] release_done,
    input logic [   INDEX_W-1:0] release_index      [BK_PIPES],
    input logic [  BK_PIPES-1:0] release_kill,
    input logic                  early_release,
    input logic [   INDEX_W-1:0] early_index,

    // entry fields
    output logic       [         N-1:0] entry_valid,
    output logic       [         N-1:0] entry_pipe,
    output logic       [  BK_SET_W-1:0] entry_set         [N],
    output logic       [  BK_WAY_W-1:0] entry_way         [N],
    output logic       [ BK_LINE_W-1:0] entry_line        [N],
    output logic       [         N-1:0] entry_device,
    output logic       [         N-1:0] entry_wait_capture,
    output logic       [         N-1:0] entry_send,
    output logic       [         N-1:0] entry_releasing,
    output logic       [BK_SECTORS-1:0] entry_pending     [N],
    output logic       [BK_SECTORS-1:0] entry_requested   [N],
    output logic       [BK_SECTORS-1:0] entry_filled      [N],
    output logic       [BK_SECTORS-1:0] entry_error_wait  [N],
    output logic       [BK_SECTORS-1:0] entry_has_target  [N],
    output logic       [BK_SECTORS-1:0] entry_deferred    [N],
    output logic       [BK_SECTORS-1:0] entry_issued      [N],
    output logic       [BK_SECTORS-1:0] entry_ack         [N],
    output logic [BK_SECTORS-1:0][1:0]  entry_kind        [N],
    output bk_target_t                  entry_target      [N][BK_SECTORS],

    // page of a flip still held by an entry
    input  logic                      flip_active,
    input  logic [BK_PAGE_LINE_W-1:0] flip_page,
    output logic                      flip_page_busy
);

  localparam int unsigned SLOT_BITS = bk_clog2(CFG.sdb_slots);

  localparam logic [1:0] KIND_SHARED = 2'd0;
  localparam logic [1:0] KIND_OWN = 2'd1;
  localparam logic [1:0] KIND_UPGRADE = 2'd2;

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [BK_SECTORS-1:0] sectors_t;

  logic [BK_VICTIM_W-1:0] entry_victim[N];

  // merges find their entry by pipe, set and way
  logic [N-1:0] capture_hit;

  always_comb begin
    for (int p = 0; p < BK_PIPES; p++) begin
      for (int i = 0; i < N; i++) begin
        merge_hit[p][i] = miss_valid[p] && !miss[p].alloc && entry_valid[i] && (entry_pipe[i] == 1'(p)) &&
            (entry_set[i] == miss[p].set) && (entry_way[i] == miss[p].way);
      end
    end
    for (int i = 0; i < N; i++) begin
      capture_hit[i] = cap_done_valid && entry_valid[i] && entry_wait_capture[i] &&
          (entry_victim[i] == cap_done_victim);
    end
  end

  // entry updates
  logic [N-1:0] valid_next;
  logic [N-1:0] wait_capture_next;
  logic [N-1:0] send_next;
  logic [N-1:0] releasing_next;
  sectors_t pending_next[N];
  sectors_t requested_next[N];
  sectors_t filled_next[N];
  sectors_t error_wait_next[N];
  sectors_t has_target_next[N];
  sectors_t deferred_next[N];
  sectors_t issued_next[N];
  sectors_t ack_next[N];

  always_comb begin
    for (int i = 0; i < N; i++) begin
      valid_next[i] = entry_valid[i];
      wait_capture_next[i] = entry_wait_capture[i];
      send_next[i] = entry_send[i];
      releasing_next[i] = entry_releasing[i];
      pending_next[i] = entry_pending[i];
      requested_next[i] = entry_requested[i];
      filled_next[i] = entry_filled[i];
      error_wait_next[i] = entry_error_wait[i];
      has_target_next[i] = entry_has_target[i];
      deferred_next[i] = entry_deferred[i];
      issued_next[i] = entry_issued[i];
      ack_next[i] = entry_ack[i];

      // requests sent and fills taken
      if (send_load && send_pick == index_t'(i)) begin
        requested_next[i] = requested_next[i] | send_open;
        send_next[i] = send_held != '0;
      end
      if (head_move && head_index == index_t'(i)) begin
        filled_next[i][head_sector] = 1'b1;
      end
      if (bounced && bounce_index == index_t'(i)) begin
        error_wait_next[i][bounce_sector] = 1'b1;
      end
      if (retry_load && retry_index == index_t'(i)) begin
        error_wait_next[i][retry_sector] = 1'b0;
      end

      // acknowledges go out after the install, or after the deferred primary
      if (ack_load && ack_pick == index_t'(i)) begin
        ack_next[i] = '0;
      end
      if (filled_valid && filled_index == index_t'(i)) begin
        pending_next[i][filled_sector] = 1'b0;
        requested_next[i][filled_sector] = 1'b0;
        filled_next[i][filled_sector] = 1'b0;
        deferred_next[i][filled_sector] = filled_deferred;
        if (filled_host && !filled_deferred) ack_next[i][filled_sector] = 1'b1;
      end
      if (primary_load && primary_index == index_t'(i)) begin
        issued_next[i][primary_sector] = 1'b1;
      end
      for (int p = 0; p < BK_PIPES; p++) begin
        if (primary_done[p] && primary_done_index[p] == index_t'(i)) begin
          deferred_next[i][primary_done_sector[p]] = 1'b0;
          issued_next[i][primary_done_sector[p]]   = 1'b0;
          if (!entry_device[i]) ack_next[i][primary_done_sector[p]] = 1'b1;
        end
      end

      // capture done and merges
      if (capture_hit[i]) begin
        wait_capture_next[i] = 1'b0;
        send_next[i] = 1'b1;
      end
      for (int p = 0; p < BK_PIPES; p++) begin
        if (merge_hit[p][i]) begin
          pending_next[i] = pending_next[i] | miss[p].target_mask;
          has_target_next[i] = has_target_next[i] | miss[p].target_mask;
          if (!wait_capture_next[i]) send_next[i] = 1'b1;
        end
      end

      // release
      if (release_start && release_pick == index_t'(i)) releasing_next[i] = 1'b1;
      for (int p = 0; p < BK_PIPES; p++) begin
        if (release_done[p] && release_index[p] == index_t'(i)) begin
          releasing_next[i] = 1'b0;
          if (!release_kill[p]) valid_next[i] = 1'b0;
        end
      end

      if (early_release && early_index == index_t'(i)) valid_next[i] = 1'b0;

      // allocation of a free entry
      for (int p = 0; p < BK_PIPES; p++) begin
        if (alloc[p] && offer_index[p] == index_t'(i)) begin
          valid_next[i] = 1'b1;
          wait_capture_next[i] = miss[p].wait_capture;
          send_next[i] = !miss[p].wait_capture;
          releasing_next[i] = 1'b0;
          pending_next[i] = miss[p].target_mask;
          requested_next[i] = '0;
          if (fast_load[p]) begin
            send_next[i] = 1'b0;
            requested_next[i] = miss[p].target_mask;
          end
          filled_next[i] = '0;
          error_wait_next[i] = '0;
          has_target_next[i] = miss[p].target_mask;
          deferred_next[i] = '0;
          issued_next[i] = '0;
          ack_next[i] = '0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid        <= '0;
      entry_wait_capture <= '0;
      entry_send         <= '0;
      entry_releasing    <= '0;
      for (int i = 0; i < N; i++) begin
        entry_pending[i]    <= '0;
        entry_requested[i]  <= '0;
        entry_filled[i]     <= '0;
        entry_error_wait[i] <= '0;
        entry_has_target[i] <= '0;
        entry_deferred[i]   <= '0;
        entry_issued[i]     <= '0;
        entry_ack[i]        <= '0;
      end
    end else begin
      entry_valid        <= valid_next;
      entry_wait_capture <= wait_capture_next;
      entry_send         <= send_next;
      entry_releasing    <= releasing_next;
      for (int i = 0; i < N; i++) begin
        entry_pending[i]    <= pending_next[i];
        entry_requested[i]  <= requested_next[i];
        entry_filled[i]     <= filled_next[i];
        entry_error_wait[i] <= error_wait_next[i];
        entry_has_target[i] <= has_target_next[i];
        entry_deferred[i]   <= deferred_next[i];
        entry_issued[i]     <= issued_next[i];
        entry_ack[i]        <= ack_next[i];
      end
    end
  end

  // entry fields without reset
  always_ff @(posedge clk) begin
    for (int i = 0; i < N; i++) begin
      for (int p = 0; p < BK_PIPES; p++) begin
        if ((alloc[p] && offer_index[p] == index_t'(i)) || merge_hit[p][i]) begin
          for (int s = 0; s < BK_SECTORS; s++) begin
            if (miss[p].target_mask[s]) begin
              entry_target[i][s].port <= miss[p].target.port;
              entry_target[i][s].eng_id <= miss[p].target.eng_id;
              entry_target[i][s].eng_op <= miss[p].target.eng_op;
              entry_target[i][s].sdb_slot <= BK_SDB_W'(SLOT_BITS'(miss[p].target.sdb_slot + BK_SDB_W'(s)));
              if (miss[p].rd_shared[s]) entry_kind[i][s] <= KIND_SHARED;
              else if (miss[p].rd_own[s]) entry_kind[i][s] <= KIND_OWN;
              else entry_kind[i][s] <= KIND_UPGRADE;
            end
          end
        end
        if (alloc[p] && offer_index[p] == index_t'(i)) begin
          entry_pipe[i]   <= 1'(p);
          entry_set[i]    <= miss[p].set;
          entry_way[i]    <= miss[p].way;
          entry_line[i]   <= miss[p].line;
          entry_device[i] <= miss[p].device;
          entry_victim[i] <= miss[p].victim;
        end
      end
    end
  end

  // page of a flip still held by an entry
  logic page_busy;

  always_comb begin
    page_busy = 1'b0;
    for (int i = 0; i < N; i++) begin
      if (entry_valid[i] && entry_line[i][BK_LINE_W-1:4] == flip_page) page_busy = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) flip_page_busy <= 1'b0;
    else flip_page_busy <= flip_active && page_busy;
  end

`ifndef SYNTHESIS
  for (genvar p = 0; p < BK_PIPES; p++) begin : g_check
    a_merge_found :
    assert property (@(posedge clk) disable iff (!rst_n) miss_valid[p] && !miss[p].alloc |-> $onehot(
        merge_hit[p]
    ));
    a_alloc_free :
    assert property (@(posedge clk) disable iff (!rst_n) alloc[p] |-> !entry_valid[offer_index[p]]);
    // a freed entry has no sector outstanding and no merge into it in that cycle, apart from the sector that
    // its last fill installs now
    a_free_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        release_done[p] && !release_kill[p] |-> !merge_hit[p][release_index[p]] &&
        (entry_pending[release_index[p]] & ~((filled_valid && filled_index == release_index[p]) ?
        (BK_SECTORS'(1) << filled_sector) : '0)) == '0 && entry_deferred[release_index[p]] == '0 &&
        entry_ack[release_index[p]] == '0);
  end
  // an entry released at its booking has that sector left and nothing else, and no merge reaches it
  a_early_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      early_release |-> entry_valid[early_index] && !entry_releasing[early_index] &&
      entry_pending[early_index] != '0 && entry_deferred[early_index] == '0 && entry_ack[early_index] == '0);
  for (genvar p = 0; p < BK_PIPES; p++) begin : g_freed_once
    a_freed_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
        release_done[p] && !release_kill[p] |-> entry_valid[release_index[p]]);
    a_freed_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(early_release && release_done[p] && release_index[p] == early_index));
  end
  for (genvar i = 0; i < N; i++) begin : g_entry
    a_requested_pending :
    assert property (@(posedge clk) disable iff (!rst_n)
        entry_valid[i] |-> (entry_requested[i] & ~entry_pending[i]) == '0);
  end
`endif

endmodule
