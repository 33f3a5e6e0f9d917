module bk_mshr
  import bk_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // tag pipes at T3
    input  logic     [BK_PIPES-1:0] miss_valid,
    input  bk_miss_t                miss              [BK_PIPES],
    input  logic     [BK_PIPES-1:0] park_valid,
    input  bk_park_t                park              [BK_PIPES],
    output logic     [BK_PIPES-1:0] mshr_avail_new,
    output logic     [BK_PIPES-1:0] mshr_avail_replay,

    // wait buffers, looked up by the op in T1 and answered in its T2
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

    // host and device memory requests
    output logic        own_valid,
    output bk_own_req_t own,
    input  logic        own_ready,
    output logic        ack_valid,
    output bk_ack_t     ack,
    input  logic        ack_ready,
    output logic        mrd_valid,
    output bk_mem_rd_t  mrd,
    input  logic        mrd_ready,

    // sector data arriving
    input  logic     hfill_valid,
    input  bk_fill_t hfill,
    output logic     hfill_ready,
    input  logic     mfill_valid,
    input  bk_fill_t mfill,
    output logic     mfill_ready,

    // fill pass
    output logic          fill_book_valid,
    output bk_fill_book_t fill_book,
    input  logic          fill_book_ready,
    input  logic          fill_ret_ok,
    output logic          fill_valid,
    output bk_fill_cmd_t  fill_cmd,
    output logic          [BK_PIPES-1:0] install_valid,
    output bk_install_t                  install      [BK_PIPES],
    // the same installs from registers of their own, for the forwarding in the tag pipes
    output logic          [BK_PIPES-1:0] fix_install_valid,
    output bk_install_t                  fix_install  [BK_PIPES],
    // device fills in flight, which the tag pipes hold merges back from
    output logic                         fit_valid    [BK_FILL_FLIGHT],
    output logic          [BK_LINE_W-1:0] fit_line     [BK_FILL_FLIGHT],

    // victim buffer, tracker and flip
    input  logic                      cap_done_valid,
    input  logic [BK_VICTIM_W-1:0]    cap_done_victim,
    input  logic [BK_PIPES-1:0]       vb_free,
    input  logic                      flip_active,
    input  logic                      hold_wait,
    input  logic [BK_PAGE_LINE_W-1:0] flip_page,
    output logic                      flip_page_busy,

    output bk_evt_t evt,
    output logic    err_valid,
    output bk_err_t err
);

  localparam int unsigned N = CFG.mshrs;
  localparam int unsigned INDEX_W = bk_clog2(CFG.mshrs);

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

  // entries
  logic [N-1:0] entry_valid;
  logic [N-1:0] entry_pipe;
  logic [BK_SET_W-1:0] entry_set[N];
  logic [BK_WAY_W-1:0] entry_way[N];
  logic [BK_LINE_W-1:0] entry_line[N];
  logic [N-1:0] entry_device;
  logic [N-1:0] entry_wait_capture;
  logic [N-1:0] entry_send;
  logic [N-1:0] entry_releasing;
  sectors_t entry_pending[N];
  sectors_t entry_requested[N];
  sectors_t entry_filled[N];
  sectors_t entry_error_wait[N];
  sectors_t entry_has_target[N];
  sectors_t entry_deferred[N];
  sectors_t entry_issued[N];
  sectors_t entry_ack[N];
  logic [BK_SECTORS-1:0][1:0] entry_kind[N];
  bk_target_t entry_target[N][BK_SECTORS];
  logic [BK_PIPES-1:0][N-1:0] merge_hit;

  // free entries offered to the pipes
  logic [BK_PIPES-1:0] alloc;
  logic [BK_PIPES-1:0] offer_valid;
  index_t offer_index[BK_PIPES];
  logic [BK_PIPES-1:0] avail;

  always_comb begin
    for (int p = 0; p < BK_PIPES; p++) alloc[p] = miss_valid[p] && miss[p].alloc;
  end

  bk_mshr_alloc #(
      .N      (N),
      .INDEX_W(INDEX_W)
  ) u_alloc (
      .clk        (clk),
      .rst_n      (rst_n),
      .entry_valid(entry_valid),
      .consume    (alloc),
      .offer_valid(offer_valid),
      .offer_index(offer_index),
      .avail      (avail)
  );

  // request and acknowledge senders
  logic ack_pick_valid;
  index_t ack_pick;
  logic [N-1:0] ack_req;
  logic ack_load;
  logic ack_busy;
  index_t ack_index;
  logic send_pick_valid;
  index_t send_pick;
  logic send_load;
  sectors_t send_open;
  sectors_t send_held;

  bk_mshr_pick #(
      .N      (N),
      .INDEX_W(INDEX_W)
  ) u_send_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (entry_send & entry_valid & ~entry_wait_capture),
      .pick_valid(send_pick_valid),
      .pick_index(send_pick)
  );

  // acknowledges, several sectors of one entry at a time
  always_comb begin
    for (int i = 0; i < N; i++) ack_req[i] = entry_valid[i] && (entry_ack[i] != '0);
  end

  bk_mshr_pick #(
      .N      (N),
      .INDEX_W(INDEX_W)
  ) u_ack_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (ack_req),
      .pick_valid(ack_pick_valid),
      .pick_index(ack_pick)
  );

  // new entries of both pipes go to the request register, or wait for it in the sender's queue
  logic [BK_PIPES-1:0] fast_valid;
  logic [BK_PIPES-1:0] fast_load;
  logic [BK_SECTORS-1:0][1:0] fast_kind[BK_PIPES];
  logic [BK_SECTORS-1:0] fast_open[BK_PIPES];
  logic [BK_LINE_W-1:0] fast_line[BK_PIPES];
  logic [BK_PIPES-1:0] fast_device;

  always_comb begin
    for (int p = 0; p < BK_PIPES; p++) begin
      fast_valid[p] = alloc[p] && !miss[p].wait_capture;
      fast_open[p] = miss[p].target_mask;
      fast_line[p] = miss[p].line;
      fast_device[p] = miss[p].device;
      for (int s = 0; s < BK_SECTORS; s++) begin
        if (miss[p].rd_shared[s]) fast_kind[p][s] = 2'd0;
        else if (miss[p].rd_own[s]) fast_kind[p][s] = 2'd1;
        else fast_kind[p][s] = 2'd2;
      end
    end
  end

  bk_mshr_send #(
      .INDEX_W(INDEX_W)
  ) u_send (
      .clk(clk),
      .rst_n(rst_n),
      .pick_valid(send_pick_valid && entry_send[send_pick] && entry_valid[send_pick] && !entry_wait_capture[send_pick]),
      .pick_index(send_pick),
      .pick_open(entry_pending[send_pick] & ~entry_requested[send_pick]),
      .pick_blocked(entry_deferred[send_pick] | entry_ack[send_pick]),
      .pick_kind(entry_kind[send_pick]),
      .pick_line(entry_line[send_pick]),
      .pick_device(entry_device[send_pick]),
      .send_load(send_load),
      .send_open(send_open),
      .send_held(send_held),
      .fast_valid(fast_valid),
      .fast_index(offer_index),
      .fast_open(fast_open),
      .fast_kind(fast_kind),
      .fast_line(fast_line),
      .fast_device(fast_device),
      .fast_load(fast_load),
      .ack_pick_valid(ack_pick_valid && (entry_ack[ack_pick] != '0)),
      .ack_pick_index(ack_pick),
      .ack_pick_mask(entry_ack[ack_pick]),
      .ack_load(ack_load),
      .ack_index(ack_index),
      .own_valid(own_valid),
      .own(own),
      .own_ready(own_ready),
      .ack_valid(ack_valid),
      .ack(ack),
      .ack_ready(ack_ready),
      .mrd_valid(mrd_valid),
      .mrd(mrd),
      .mrd_ready(mrd_ready)
  );

  assign ack_busy = ack_valid;

  // fill path
  logic [BK_MSHR_W-1:0] head_txn;
  logic [1:0] head_sector;
  logic head_error;
  logic head_host;
  logic head_last;
  index_t head_index;
  logic head_known;
  logic head_ok;
  logic head_move;
  logic head_drop;
  logic head_dropped;
  logic host_installed;
  logic retry_pick_valid;
  index_t retry_pick;
  logic [N-1:0] retry_req;
  logic [1:0] retry_sector;
  logic retry_load;
  logic bounced;
  index_t bounce_index;
  logic [1:0] bounce_sector;
  logic pass_valid;
  index_t pass_index;
  logic pass_pipe;
  logic [BK_SET_W-1:0] pass_set;
  logic [BK_WAY_W-1:0] pass_way;
  logic [BK_LINE_W-1:0] pass_line;
  logic [1:0] pass_sector;
  bk_state_e pass_state;
  logic pass_deferred;
  logic pass_host;
  logic pass_visible;
  logic pass_released;
  index_t book_index;
  logic [1:0] book_sector;
  logic book_idle;
  logic early_release;

  assign head_index = index_t'(head_txn);
  assign head_known = (32'(head_txn) < N) && entry_valid[head_index];
  assign head_ok = head_known && entry_requested[head_index][head_sector] && !entry_filled[head_index][head_sector];

  // error fills waiting for a return slot
  always_comb begin
    for (int i = 0; i < N; i++) retry_req[i] = entry_valid[i] && (entry_error_wait[i] != '0);
  end

  bk_mshr_pick #(
      .N      (N),
      .INDEX_W(INDEX_W)
  ) u_retry_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (retry_req),
      .pick_valid(retry_pick_valid),
      .pick_index(retry_pick)
  );

  // the retried sector is registered, so that its entry lookup starts from flops
  logic retry_valid;
  index_t retry_index;
  sectors_t retry_open;

  always_comb begin
    retry_open = entry_error_wait[retry_pick];
    if (retry_load && retry_pick == retry_index) retry_open = retry_open & ~sector_bit(retry_sector);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_valid <= 1'b0;
    end else if (!retry_valid || retry_load) begin
      retry_valid <= retry_pick_valid && entry_valid[retry_pick] && (retry_open != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!retry_valid || retry_load) begin
      retry_index  <= retry_pick;
      retry_sector <= lowest_sector(retry_open);
    end
  end

  bk_mshr_fill #(
      .INDEX_W(INDEX_W)
  ) u_fill (
      .clk             (clk),
      .rst_n           (rst_n),
      .hfill_valid     (hfill_valid),
      .hfill           (hfill),
      .hfill_ready     (hfill_ready),
      .mfill_valid     (mfill_valid),
      .mfill           (mfill),
      .mfill_ready     (mfill_ready),
      .head_txn        (head_txn),
      .head_sector     (head_sector),
      .head_error      (head_error),
      .head_host       (head_host),
      .head_last       (head_last),
      .head_ok         (head_ok),
      .head_move       (head_move),
      .head_drop       (head_drop),
      .retry_valid     (retry_valid),
      .retry_index     (retry_index),
      .retry_sector    (retry_sector),
      .retry_load      (retry_load),
      .head_pipe       (entry_pipe[head_index]),
      .head_set        (entry_set[head_index]),
      .head_way        (entry_way[head_index]),
      .head_line       (entry_line[head_index]),
      .head_device     (entry_device[head_index]),
      .head_has_target (entry_has_target[head_index][head_sector]),
      .head_target     (entry_target[head_index][head_sector]),
      .retry_pipe      (entry_pipe[retry_index]),
      .retry_set       (entry_set[retry_index]),
      .retry_way       (entry_way[retry_index]),
      .retry_line      (entry_line[retry_index]),
      .retry_device    (entry_device[retry_index]),
      .retry_has_target(entry_has_target[retry_index][retry_sector]),
      .retry_target    (entry_target[retry_index][retry_sector]),
      .fill_book_valid (fill_book_valid),
      .fill_book       (fill_book),
      .fill_book_ready (fill_book_ready),
      .fill_ret_ok     (fill_ret_ok),
      .fill_valid      (fill_valid),
      .fill_cmd        (fill_cmd),
      .bounced         (bounced),
      .bounce_index    (bounce_index),
      .bounce_sector   (bounce_sector),
      .pass_valid      (pass_valid),
      .pass_index      (pass_index),
      .pass_pipe       (pass_pipe),
      .pass_set        (pass_set),
      .pass_way        (pass_way),
      .pass_line       (pass_line),
      .pass_sector     (pass_sector),
      .pass_state      (pass_state),
      .pass_deferred   (pass_deferred),
      .pass_host       (pass_host),
      .pass_visible    (pass_visible),
      .pass_released   (pass_released),
      .fit_valid       (fit_valid),
      .fit_line        (fit_line),
      .book_index      (book_index),
      .book_sector     (book_sector),
      .book_idle       (book_idle),
      .early_release   (early_release)
  );

  // an entry whose booked sector is all it has left is released at the booking
  assign book_idle = entry_valid[book_index] && !entry_releasing[book_index] && !entry_send[book_index] &&
      !entry_wait_capture[book_index] && (entry_pending[book_index] == sector_bit(book_sector)) &&
      (entry_deferred[book_index] == '0) && (entry_ack[book_index] == '0) &&
      (entry_error_wait[book_index] == '0) && !merge_hit[entry_pipe[book_index]][book_index];

  // release of an entry with nothing left, as an install of no sector
  logic release_pick_valid;
  index_t release_pick;
  logic [N-1:0] release_req;
  logic release_start;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      release_req[i] = entry_valid[i] && !entry_releasing[i] && !entry_send[i] && !entry_wait_capture[i] &&
          (entry_pending[i] == '0) && (entry_deferred[i] == '0) && (entry_ack[i] == '0);
    end
  end

  bk_mshr_pick #(
      .N      (N),
      .INDEX_W(INDEX_W)
  ) u_release_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (release_req),
      .pick_valid(release_pick_valid),
      .pick_index(release_pick)
  );

  assign release_start = release_pick_valid && release_req[release_pick] &&
      !(ack_busy && ack_index == release_pick) && !merge_hit[entry_pipe[release_pick]][release_pick] &&
      !(pass_valid && pass_pipe == entry_pipe[release_pick]);

  // a device entry whose last sector fills with nothing owed releases in the install of that pass,
  // because a separate release waits for a cycle without fills and holds entries back while misses stream
  logic pass_release;

  assign pass_release = pass_valid && !pass_host && !pass_deferred && !pass_released && entry_valid[pass_index] &&
      !entry_releasing[pass_index] && !entry_send[pass_index] && !entry_wait_capture[pass_index] &&
      (entry_pending[pass_index] == sector_bit(pass_sector)) && (entry_deferred[pass_index] == '0) &&
      (entry_ack[pass_index] == '0) && !merge_hit[pass_pipe][pass_index];

  // installs, registered, with copies that synthesis keeps apart for the forwarding of the tag pipes,
  // because the installs also reach the write decode of every set of the state flops
  logic [BK_PIPES-1:0] install_q;
  bk_install_t install_data[BK_PIPES];
  logic [BK_PIPES-1:0] release_q;
  (* keep *) logic [BK_PIPES-1:0] fix_install_q;
  (* keep *) bk_install_t fix_install_data[BK_PIPES];
  (* keep *) logic [BK_PIPES-1:0] fix_release_q;
  logic [BK_PIPES-1:0] fix_release_kill;
  index_t release_index[BK_PIPES];
  logic [BK_PIPES-1:0] release_kill;
  logic [BK_PIPES-1:0] release_sent;
  logic filled_valid;
  index_t filled_index;
  logic [1:0] filled_sector;
  logic filled_deferred;
  logic filled_host;
  logic [BK_PIPES-1:0] visible_q;
  logic [BK_PIPES-1:0] released_q;
  logic line_free;

  // the install of a fill whose entry was released at its booking also releases the line
  assign line_free = pass_release || (pass_valid && pass_released);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      install_q     <= '0;
      release_q     <= '0;
      fix_install_q <= '0;
      fix_release_q <= '0;
      visible_q     <= '0;
      released_q    <= '0;
      filled_valid  <= 1'b0;
    end else begin
      filled_valid <= pass_valid && !pass_released;
      for (int p = 0; p < BK_PIPES; p++) begin
        install_q[p] <= (pass_valid && pass_pipe == 1'(p)) ||
            (release_start && entry_pipe[release_pick] == 1'(p));
        release_q[p] <= (release_start && entry_pipe[release_pick] == 1'(p)) ||
            (line_free && pass_pipe == 1'(p));
        fix_install_q[p] <= (pass_valid && pass_pipe == 1'(p)) ||
            (release_start && entry_pipe[release_pick] == 1'(p));
        fix_release_q[p] <= (release_start && entry_pipe[release_pick] == 1'(p)) ||
            (line_free && pass_pipe == 1'(p));
        visible_q[p] <= pass_valid && pass_pipe == 1'(p) && pass_visible;
        released_q[p] <= pass_valid && pass_pipe == 1'(p) && pass_released;
      end
    end
  end

  always_ff @(posedge clk) begin
    filled_index    <= pass_index;
    filled_sector   <= pass_sector;
    filled_deferred <= pass_deferred;
    filled_host     <= pass_host;
    for (int p = 0; p < BK_PIPES; p++) begin
      if (pass_valid && pass_pipe == 1'(p)) begin
        install_data[p].set          <= pass_set;
        install_data[p].way          <= pass_way;
        install_data[p].line         <= pass_line;
        install_data[p].mask         <= sector_bit(pass_sector);
        install_data[p].state        <= pass_state;
        install_data[p].error        <= pass_state == BK_I;
        install_data[p].hold_pending <= pass_deferred;
        install_data[p].release_line <= line_free;
        fix_install_data[p]          <= '{
            set: pass_set,
            way: pass_way,
            line: pass_line,
            mask: sector_bit(pass_sector),
            state: pass_state,
            error: pass_state == BK_I,
            hold_pending: pass_deferred,
            release_line: line_free
        };
        release_index[p]             <= pass_index;
      end else begin
        install_data[p].set          <= entry_set[release_pick];
        install_data[p].way          <= entry_way[release_pick];
        install_data[p].line         <= entry_line[release_pick];
        install_data[p].mask         <= '0;
        install_data[p].state        <= BK_I;
        install_data[p].error        <= 1'b0;
        install_data[p].hold_pending <= 1'b0;
        install_data[p].release_line <= 1'b1;
        fix_install_data[p]          <= '{
            set: entry_set[release_pick],
            way: entry_way[release_pick],
            line: entry_line[release_pick],
            mask: '0,
            state: BK_I,
            error: 1'b0,
            hold_pending: 1'b0,
            release_line: 1'b1
        };
        release_index[p]             <= release_pick;
      end
    end
  end

  // a merge at T3 into the same line keeps the entry, so the release is withdrawn and comes again later
  always_comb begin
    for (int p = 0; p < BK_PIPES; p++) begin
      release_kill[p] = miss_valid[p] && !miss[p].alloc && (miss[p].set == install_data[p].set) &&
          (miss[p].way == install_data[p].way);
      // waiters wake on the release even when a merge withdraws it, which only costs them a pass
      release_sent[p] = install_q[p] && release_q[p];
      install_valid[p] = install_q[p];
      install[p] = install_data[p];
      install[p].release_line = release_q[p] && !release_kill[p];
      fix_release_kill[p] = miss_valid[p] && !miss[p].alloc && (miss[p].set == fix_install_data[p].set) &&
          (miss[p].way == fix_install_data[p].way);
      fix_install_valid[p] = fix_install_q[p];
      fix_install[p] = fix_install_data[p];
      fix_install[p].release_line = fix_release_q[p] && !fix_release_kill[p];
    end
  end

  // a line release after an early release frees no entry
  logic [BK_PIPES-1:0] entry_release;

  assign entry_release = release_sent & ~released_q;

  // entries in use from the next cycle on
  logic [INDEX_W:0] entries_q;
  logic [INDEX_W:0] entries_next;

  always_comb begin
    entries_next = entries_q;
    for (int p = 0; p < BK_PIPES; p++) begin
      if (alloc[p]) entries_next = entries_next + (INDEX_W + 1)'(1);
      if (entry_release[p] && !release_kill[p]) entries_next = entries_next - (INDEX_W + 1)'(1);
    end
    if (early_release) entries_next = entries_next - (INDEX_W + 1)'(1);
  end

  // Waiters held back by a fill in flight wake on its install whichever sector they wait for. A deferred
  // primary still holds its own sector, so its waiters keep waiting for it.
  bk_install_t wake_install[BK_PIPES];

  always_comb begin
    for (int p = 0; p < BK_PIPES; p++) begin
      wake_install[p] = install_data[p];
      if (visible_q[p]) begin
        wake_install[p].mask = install_data[p].hold_pending ? ~install_data[p].mask : '1;
        wake_install[p].hold_pending = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) entries_q <= '0;
    else entries_q <= entries_next;
  end

  // deferred primaries, replay slots and wait buffers
  logic primary_load;
  index_t primary_index;
  logic [1:0] primary_sector;
  logic [BK_PIPES-1:0] primary_done;
  index_t primary_done_index[BK_PIPES];
  logic [1:0] primary_done_sector[BK_PIPES];

  bk_mshr_replay #(
      .CFG    (CFG),
      .N      (N),
      .INDEX_W(INDEX_W)
  ) u_replay (
      .clk                (clk),
      .rst_n              (rst_n),
      .entry_valid        (entry_valid),
      .entry_pipe         (entry_pipe),
      .entry_line         (entry_line),
      .entry_way          (entry_way),
      .entry_deferred     (entry_deferred),
      .entry_issued       (entry_issued),
      .entry_target       (entry_target),
      .park_valid         (park_valid),
      .park               (park),
      .install_valid      (install_q),
      .install            (wake_install),
      .release_sent       (release_sent),
      .vb_free            (vb_free),
      .flip_active        (flip_active),
      .hold_wait          (hold_wait),
      .avail              (avail),
      .entries_next       (entries_next),
      .mshr_avail_new     (mshr_avail_new),
      .mshr_avail_replay  (mshr_avail_replay),
      .wo_t1_valid        (wo_t1_valid),
      .wo_t1_op           (wo_t1_op),
      .wo_look_valid      (wo_look_valid),
      .wo_look_op         (wo_look_op),
      .wo_conflict        (wo_conflict),
      .wo_failed          (wo_failed),
      .wo_ways            (wo_ways),
      .wo_entries         (wo_entries),
      .wait_free          (wait_free),
      .rep_valid          (rep_valid),
      .rep_op             (rep_op),
      .rep_grant          (rep_grant),
      .primary_load       (primary_load),
      .primary_index      (primary_index),
      .primary_sector     (primary_sector),
      .primary_done       (primary_done),
      .primary_done_index (primary_done_index),
      .primary_done_sector(primary_done_sector)
  );

  // entry table
  logic entries_page_busy;
  logic fit_page_busy;

  bk_mshr_entries #(
      .CFG    (CFG),
      .N      (N),
      .INDEX_W(INDEX_W)
  ) u_entries (
      .clk                (clk),
      .rst_n              (rst_n),
      .miss_valid         (miss_valid),
      .miss               (miss),
      .alloc              (alloc),
      .offer_index        (offer_index),
      .fast_load          (fast_load),
      .merge_hit          (merge_hit),
      .cap_done_valid     (cap_done_valid),
      .cap_done_victim    (cap_done_victim),
      .send_load          (send_load),
      .send_pick          (send_pick),
      .send_open          (send_open),
      .send_held          (send_held),
      .head_move          (head_move),
      .head_index         (head_index),
      .head_sector        (head_sector),
      .bounced            (bounced),
      .bounce_index       (bounce_index),
      .bounce_sector      (bounce_sector),
      .retry_load         (retry_load),
      .retry_index        (retry_index),
      .retry_sector       (retry_sector),
      .filled_valid       (filled_valid),
      .filled_index       (filled_index),
      .filled_sector      (filled_sector),
      .filled_deferred    (filled_deferred),
      .filled_host        (filled_host),
      .primary_load       (primary_load),
      .primary_index      (primary_index),
      .primary_sector     (primary_sector),
      .primary_done       (primary_done),
      .primary_done_index (primary_done_index),
      .primary_done_sector(primary_done_sector),
      .ack_load           (ack_load),
      .ack_pick           (ack_pick),
      .release_start      (release_start),
      .release_pick       (release_pick),
      .release_done       (entry_release),
      .early_release      (early_release),
      .early_index        (book_index),
      .release_index      (release_index),
      .release_kill       (release_kill),
      .entry_valid        (entry_valid),
      .entry_pipe         (entry_pipe),
      .entry_set          (entry_set),
      .entry_way          (entry_way),
      .entry_line         (entry_line),
      .entry_device       (entry_device),
      .entry_wait_capture (entry_wait_capture),
      .entry_send         (entry_send),
      .entry_releasing    (entry_releasing),
      .entry_pending      (entry_pending),
      .entry_requested    (entry_requested),
      .entry_filled       (entry_filled),
      .entry_error_wait   (entry_error_wait),
      .entry_has_target   (entry_has_target),
      .entry_deferred     (entry_deferred),
      .entry_issued       (entry_issued),
      .entry_ack          (entry_ack),
      .entry_kind         (entry_kind),
      .entry_target       (entry_target),
      .flip_active        (flip_active),
      .flip_page          (flip_page),
      .flip_page_busy     (entries_page_busy)
  );

  // a flip also waits for the fills in flight of its page, whose entries may be gone

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fit_page_busy <= 1'b0;
    end else begin
      fit_page_busy <= 1'b0;
      for (int k = 0; k < BK_FILL_FLIGHT; k++) begin
        if (flip_active && fit_valid[k] && fit_line[k][BK_LINE_W-1:4] == flip_page) fit_page_busy <= 1'b1;
      end
    end
  end

  assign flip_page_busy = entries_page_busy || fit_page_busy;

  // A grant is one message, so it records one error however many of its sectors are dropped or failed.
  // head_dropped marks a grant whose earlier record was dropped, up to its last record.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_dropped <= 1'b0;
    end else if ((head_move || head_drop) && head_host) begin
      head_dropped <= !head_last && (head_dropped || head_drop);
    end
  end

  // errors of dropped or failed grants
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid <= 1'b0;
      err       <= '0;
    end else begin
      err_valid <= 1'b0;
      err       <= '0;
      if (head_drop && head_host && !head_dropped) begin
        err_valid <= 1'b1;
        err.code  <= head_known ? BK_ERR_GRANT_SECTOR : BK_ERR_GRANT_IDLE;
        err.addr  <= head_known ? {entry_line[head_index], 8'h00} : '0;
      end else if (head_move && head_host && head_error && head_last && !head_dropped) begin
        err_valid <= 1'b1;
        err.code  <= BK_ERR_GRANT_STATUS;
        err.addr  <= {entry_line[head_index], 8'h00};
      end
    end
  end

  // host fill sectors installed, which leaves out the records dropped above
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) host_installed <= 1'b0;
    else host_installed <= head_move && head_host && !head_error;
  end

  always_comb begin
    evt = '0;
    evt.fills_host = 2'(host_installed);
  end

`ifndef SYNTHESIS
  for (genvar p = 0; p < BK_PIPES; p++) begin : g_fix_install
    a_fix_install_copy :
    assert property (@(posedge clk) disable iff (!rst_n)
        fix_install_valid[p] == install_valid[p] && (!install_valid[p] || fix_install[p] == install[p]));
  end
  for (genvar p = 0; p < BK_PIPES; p++) begin : g_check
    a_alloc_offered :
    assert property (@(posedge clk) disable iff (!rst_n) alloc[p] |-> offer_valid[p]);
    a_install_from_flop :
    assert property (@(posedge clk) disable iff (!rst_n) install_valid[p] |-> install[p].set[0] == 1'(p));
  end
  // a line with a fill in flight is never allocated, and the install of a fill whose entry was
  // released at its booking finds no entry of its line
  for (genvar p = 0; p < BK_PIPES; p++) begin : g_flight
    logic alloc_in_flight;
    logic line_entry;

    always_comb begin
      alloc_in_flight = 1'b0;
      for (int k = 0; k < BK_FILL_FLIGHT; k++) begin
        if (fit_valid[k] && fit_line[k] == miss[p].line) alloc_in_flight = 1'b1;
      end
      line_entry = 1'b0;
      for (int i = 0; i < N; i++) begin
        if (entry_valid[i] && entry_pipe[i] == 1'(p) && entry_set[i] == install_data[p].set &&
            entry_way[i] == install_data[p].way) begin
          line_entry = 1'b1;
        end
      end
    end

    a_alloc_not_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n) alloc[p] |-> !alloc_in_flight);
    a_released_line_free :
    assert property (@(posedge clk) disable iff (!rst_n) install_q[p] && released_q[p] |-> !line_entry);
    a_released_not_kept :
    assert property (@(posedge clk) disable iff (!rst_n) install_q[p] && released_q[p] |-> !release_kill[p]);
  end
  a_entries_counted :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(entries_q) == $countones(entry_valid));

  // The page check is registered, so it reports an entry or a fill in flight of the page a cycle late. A
  // flip that has been active for a cycle takes no new entry of its page, so the check misses none.
  logic page_entry;
  logic page_fill;

  always_comb begin
    page_entry = 1'b0;
    for (int i = 0; i < N; i++) begin
      if (entry_valid[i] && entry_line[i][BK_LINE_W-1:4] == flip_page) page_entry = 1'b1;
    end
    page_fill = 1'b0;
    for (int k = 0; k < BK_FILL_FLIGHT; k++) begin
      if (fit_valid[k] && fit_line[k][BK_LINE_W-1:4] == flip_page) page_fill = 1'b1;
    end
  end

  a_page_busy :
  assert property (@(posedge clk) disable iff (!rst_n) flip_active && $past(
      flip_active
  ) && $stable(
      flip_page
  ) && $past(
      page_entry || page_fill
  ) |-> flip_page_busy);
  for (genvar p = 0; p < BK_PIPES; p++) begin : g_page
    a_page_no_alloc :
    assert property (@(posedge clk) disable iff (!rst_n) alloc[p] && flip_active && $past(
        flip_active
    ) && $stable(
        flip_page
    ) |-> miss[p].line[BK_LINE_W-1:4] != flip_page);
  end
`endif

endmodule
