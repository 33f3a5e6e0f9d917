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

    // wait buffers
    input  logic        [BK_PIPES-1:0] wo_look_valid,
    input  bk_pipe_op_t                wo_look_op  [BK_PIPES],
    output logic        [BK_PIPES-1:0] wo_conflict,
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

    // victim buffer, tracker and flip
    input  logic                      cap_done_valid,
    input  logic [BK_VICTIM_W-1:0]    cap_done_victim,
    input  logic [BK_PIPES-1:0]       vb_free,
    input  logic                      flip_active,
    input  logic [BK_PAGE_LINE_W-1:0] flip_page,
    output logic                      flip_page_busy,

    output bk_evt_t evt,
    output logic    err_valid,
    output bk_err_t err
);

  localparam int unsigned N = CFG.mshrs;
  localparam int unsigned INDEX_W = bk_clog2(CFG.mshrs);
  localparam int unsigned SLOT_BITS = bk_clog2(CFG.sdb_slots);
  localparam int unsigned BUFFERS = BK_PIPES * BK_PORTS;

  localparam logic [1:0] KIND_SHARED = 2'd0;
  localparam logic [1:0] KIND_OWN = 2'd1;
  localparam logic [1:0] KIND_UPGRADE = 2'd2;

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
  logic [N-1:0] e_valid;
  logic [N-1:0] e_pipe;
  logic [BK_SET_W-1:0] e_set[N];
  logic [BK_WAY_W-1:0] e_way[N];
  logic [BK_LINE_W-1:0] e_line[N];
  logic [N-1:0] e_device;
  logic [N-1:0] e_wait_capture;
  logic [BK_VICTIM_W-1:0] e_victim[N];
  logic [N-1:0] e_send;
  logic [N-1:0] e_releasing;
  sectors_t e_pending[N];
  sectors_t e_requested[N];
  sectors_t e_filled[N];
  sectors_t e_error_wait[N];
  sectors_t e_has_target[N];
  sectors_t e_deferred[N];
  sectors_t e_issued[N];
  sectors_t e_ack[N];
  logic [BK_SECTORS-1:0][1:0] e_kind[N];
  bk_target_t e_target[N][BK_SECTORS];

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
      .entry_valid(e_valid),
      .consume    (alloc),
      .offer_valid(offer_valid),
      .offer_index(offer_index),
      .avail      (avail)
  );

  // merges find their entry by pipe, set and way
  logic [BK_PIPES-1:0][N-1:0] merge_hit;
  logic [N-1:0] capture_hit;

  always_comb begin
    for (int p = 0; p < BK_PIPES; p++) begin
      for (int i = 0; i < N; i++) begin
        merge_hit[p][i] = miss_valid[p] && !miss[p].alloc && e_valid[i] && (e_pipe[i] == 1'(p)) &&
            (e_set[i] == miss[p].set) && (e_way[i] == miss[p].way);
      end
    end
    for (int i = 0; i < N; i++) begin
      capture_hit[i] = cap_done_valid && e_valid[i] && e_wait_capture[i] && (e_victim[i] == cap_done_victim);
    end
  end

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
      .req       (e_send & e_valid & ~e_wait_capture),
      .pick_valid(send_pick_valid),
      .pick_index(send_pick)
  );

  // acknowledges, several sectors of one entry at a time
  always_comb begin
    for (int i = 0; i < N; i++) ack_req[i] = e_valid[i] && (e_ack[i] != '0);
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

  bk_mshr_send #(
      .INDEX_W(INDEX_W)
  ) u_send (
      .clk(clk),
      .rst_n(rst_n),
      .pick_valid(send_pick_valid && e_send[send_pick] && e_valid[send_pick] && !e_wait_capture[send_pick]),
      .pick_index(send_pick),
      .pick_open(e_pending[send_pick] & ~e_requested[send_pick]),
      .pick_blocked(e_deferred[send_pick] | e_ack[send_pick]),
      .pick_kind(e_kind[send_pick]),
      .pick_line(e_line[send_pick]),
      .pick_device(e_device[send_pick]),
      .send_load(send_load),
      .send_open(send_open),
      .send_held(send_held),
      .ack_pick_valid(ack_pick_valid && (e_ack[ack_pick] != '0)),
      .ack_pick_index(ack_pick),
      .ack_pick_mask(e_ack[ack_pick]),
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
  index_t head_index;
  logic head_known;
  logic head_ok;
  logic head_move;
  logic head_drop;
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

  assign head_index = index_t'(head_txn);
  assign head_known = (32'(head_txn) < N) && e_valid[head_index];
  assign head_ok = head_known && e_requested[head_index][head_sector] && !e_filled[head_index][head_sector];

  // error fills waiting for a return slot
  always_comb begin
    for (int i = 0; i < N; i++) retry_req[i] = e_valid[i] && (e_error_wait[i] != '0);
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
    retry_open = e_error_wait[retry_pick];
    if (retry_load && retry_pick == retry_index) retry_open = retry_open & ~sector_bit(retry_sector);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_valid <= 1'b0;
    end else if (!retry_valid || retry_load) begin
      retry_valid <= retry_pick_valid && e_valid[retry_pick] && (retry_open != '0);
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
      .head_ok         (head_ok),
      .head_move       (head_move),
      .head_drop       (head_drop),
      .retry_valid     (retry_valid),
      .retry_index     (retry_index),
      .retry_sector    (retry_sector),
      .retry_load      (retry_load),
      .head_pipe       (e_pipe[head_index]),
      .head_set        (e_set[head_index]),
      .head_way        (e_way[head_index]),
      .head_line       (e_line[head_index]),
      .head_device     (e_device[head_index]),
      .head_has_target (e_has_target[head_index][head_sector]),
      .head_target     (e_target[head_index][head_sector]),
      .retry_pipe      (e_pipe[retry_index]),
      .retry_set       (e_set[retry_index]),
      .retry_way       (e_way[retry_index]),
      .retry_line      (e_line[retry_index]),
      .retry_device    (e_device[retry_index]),
      .retry_has_target(e_has_target[retry_index][retry_sector]),
      .retry_target    (e_target[retry_index][retry_sector]),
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
      .pass_host       (pass_host)
  );

  // release of an entry with nothing left, as an install of no sector
  logic release_pick_valid;
  index_t release_pick;
  logic [N-1:0] release_req;
  logic release_start;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      release_req[i] = e_valid[i] && !e_releasing[i] && !e_send[i] && !e_wait_capture[i] &&
          (e_pending[i] == '0) && (e_deferred[i] == '0) && (e_ack[i] == '0);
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
      !(ack_busy && ack_index == release_pick) && !merge_hit[e_pipe[release_pick]][release_pick] &&
      !(pass_valid && pass_pipe == e_pipe[release_pick]);

  // installs, registered
  logic [BK_PIPES-1:0] install_q;
  bk_install_t install_data[BK_PIPES];
  logic [BK_PIPES-1:0] release_q;
  index_t release_index[BK_PIPES];
  logic [BK_PIPES-1:0] release_kill;
  logic [BK_PIPES-1:0] release_sent;
  logic filled_valid;
  index_t filled_index;
  logic [1:0] filled_sector;
  logic filled_deferred;
  logic filled_host;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      install_q    <= '0;
      release_q    <= '0;
      filled_valid <= 1'b0;
    end else begin
      filled_valid <= pass_valid;
      for (int p = 0; p < BK_PIPES; p++) begin
        install_q[p] <= (pass_valid && pass_pipe == 1'(p)) ||
            (release_start && e_pipe[release_pick] == 1'(p));
        release_q[p] <= release_start && e_pipe[release_pick] == 1'(p);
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
        install_data[p].hold_pending <= pass_deferred;
        install_data[p].release_line <= 1'b0;
      end else begin
        install_data[p].set          <= e_set[release_pick];
        install_data[p].way          <= e_way[release_pick];
        install_data[p].line         <= e_line[release_pick];
        install_data[p].mask         <= '0;
        install_data[p].state        <= BK_I;
        install_data[p].hold_pending <= 1'b0;
        install_data[p].release_line <= 1'b1;
      end
      release_index[p] <= release_pick;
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
    end
  end

  // deferred primaries
  logic primary_pick_valid;
  index_t primary_pick;
  logic [N-1:0] primary_req;
  logic [1:0] primary_sector;
  bk_target_t primary_target;
  logic primary_ready;
  logic primary_load;
  bk_pipe_op_t primary_op;

  always_comb begin
    for (int i = 0; i < N; i++) primary_req[i] = e_valid[i] && ((e_deferred[i] & ~e_issued[i]) != '0);
  end

  bk_mshr_pick #(
      .N      (N),
      .INDEX_W(INDEX_W)
  ) u_primary_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (primary_req),
      .pick_valid(primary_pick_valid),
      .pick_index(primary_pick)
  );

  // the candidate is registered, so that its entry lookup starts from flops, and taken afresh every cycle so
  // that a busy replay slot holds up no other port
  index_t   primary_index;
  sectors_t primary_open;

  always_comb begin
    primary_open = e_deferred[primary_pick] & ~e_issued[primary_pick];
    if (primary_load && primary_pick == primary_index)
      primary_open = primary_open & ~sector_bit(primary_sector);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) primary_ready <= 1'b0;
    else primary_ready <= primary_pick_valid && e_valid[primary_pick] && (primary_open != '0);
  end

  always_ff @(posedge clk) begin
    primary_index  <= primary_pick;
    primary_sector <= lowest_sector(primary_open);
  end

  assign primary_target = e_target[primary_index][primary_sector];

  always_comb begin
    primary_op = '0;
    primary_op.kind = BK_KIND_PRIMARY;
    primary_op.replay = 1'b1;
    primary_op.port = primary_target.port;
    primary_op.eng_id = primary_target.eng_id;
    primary_op.eng_op = primary_target.eng_op;
    primary_op.line = e_line[primary_index];
    primary_op.mask = sector_bit(primary_sector);
    primary_op.sdb_slot = primary_target.sdb_slot;
    primary_op.way = e_way[primary_index];
    primary_op.mshr = BK_MSHR_W'(primary_index);
  end

  // deferred primaries between their grant and T3
  localparam int unsigned PRIMARY_STAGES = BK_BANK_OFS;
  logic [PRIMARY_STAGES-1:0] primary_flight[BK_PIPES];
  index_t primary_flight_entry[BK_PIPES][PRIMARY_STAGES];
  logic [1:0] primary_flight_sector[BK_PIPES][PRIMARY_STAGES];
  logic [BK_LINE_W-1:0] primary_flight_line[BK_PIPES][PRIMARY_STAGES];
  logic [BK_PIPES-1:0] primary_done;

  // wait buffers, one per pipe and port
  logic [BUFFERS-1:0] buffer_park;
  logic [BUFFERS-1:0] mshr_waiting;
  logic [BUFFERS-1:0] mshr_reason;
  logic [BUFFERS-1:0] mshr_wake;
  logic [BUFFERS-1:0] mshr_wake_req;
  logic [BUFFERS-1:0] cand_valid;
  bk_pipe_op_t cand_op[BUFFERS];
  logic [BUFFERS-1:0] buffer_grant;
  logic [BUFFERS-1:0] look_conflict;
  logic any_mshr_reason;

  // replay slots
  logic [BK_PORTS-1:0] slot_valid[BK_PIPES];
  logic [BK_PORTS-1:0] slot_primary[BK_PIPES];
  bk_pipe_op_t slot_op[BK_PIPES][BK_PORTS];
  index_t slot_entry[BK_PIPES][BK_PORTS];
  logic [1:0] slot_sector[BK_PIPES][BK_PORTS];

  for (genvar p = 0; p < BK_PIPES; p++) begin : g_pipe
    for (genvar q = 0; q < BK_PORTS; q++) begin : g_port
      localparam int unsigned B = p * BK_PORTS + q;

      assign buffer_park[B] = park_valid[p] && (park[p].op.kind == BK_KIND_REQ) && (park[p].op.port == 2'(q));
      assign buffer_grant[B] = slot_valid[p][q] && !slot_primary[p][q] && rep_grant[p][q];

      bk_mshr_wait #(
          .CFG(CFG)
      ) u_wait (
          .clk          (clk),
          .rst_n        (rst_n),
          .park_valid   (buffer_park[B]),
          .park         (park[p]),
          .install_valid(install_q[p] && !install_data[p].hold_pending),
          .install_line (install_data[p].line),
          .install_mask (install_data[p].mask),
          .done_valid   (primary_done[p]),
          .done_line    (primary_flight_line[p][PRIMARY_STAGES-1]),
          .done_mask    (sector_bit(primary_flight_sector[p][PRIMARY_STAGES-1])),
          .entry_freed  (|release_sent),
          .release_valid(release_sent[p]),
          .release_set  (install_data[p].set[bk_clog2(CFG.sets)-1:0]),
          .victim_free  (vb_free[p]),
          .flip_active  (flip_active),
          .mshr_wake    (mshr_wake[B]),
          .mshr_waiting (mshr_waiting[B]),
          .mshr_reason  (mshr_reason[B]),
          .cand_valid   (cand_valid[B]),
          .cand_op      (cand_op[B]),
          .grant        (buffer_grant[B]),
          .grant_index  (slot_op[p][q].wait_idx[bk_clog2(CFG.wait_depth)-1:0]),
          .free_count   (wait_free[p][q]),
          .look_line    (wo_look_op[p].line),
          .look_mask    (wo_look_op[p].mask & ~wo_look_op[p].served),
          .look_replay  (wo_look_op[p].replay),
          .look_wait_idx(wo_look_op[p].wait_idx[bk_clog2(CFG.wait_depth)-1:0]),
          .look_conflict(look_conflict[B])
      );

      assign mshr_wake_req[B] = mshr_waiting[B] && avail[p];
    end

    always_comb begin
      wo_conflict[p] = 1'b0;
      for (int q = 0; q < BK_PORTS; q++) begin
        if (wo_look_op[p].port == 2'(q)) wo_conflict[p] = wo_look_valid[p] && look_conflict[p*BK_PORTS+q];
      end
    end
  end

  // a freed entry wakes one request parked for want of an entry, taking the buffers in turn
  bk_rr_arb #(
      .N(BUFFERS)
  ) u_mshr_wake (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (mshr_wake_req),
      .grant(mshr_wake),
      .take (1'b1)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) any_mshr_reason <= 1'b0;
    else any_mshr_reason <= |mshr_reason;
  end

  always_comb begin
    for (int p = 0; p < BK_PIPES; p++) begin
      mshr_avail_replay[p] = avail[p];
      mshr_avail_new[p] = avail[p] && !any_mshr_reason;
    end
  end

  // replay slots hold their op until it is granted, and a deferred primary goes ahead of the wait buffer
  logic primary_slot_free;

  always_comb begin
    primary_slot_free = 1'b0;
    for (int p = 0; p < BK_PIPES; p++) begin
      for (int q = 0; q < BK_PORTS; q++) begin
        if ((e_pipe[primary_index] == 1'(p)) && (primary_target.port == 2'(q)) && !slot_valid[p][q]) begin
          primary_slot_free = 1'b1;
        end
      end
    end
  end

  assign primary_load = primary_ready && primary_slot_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < BK_PIPES; p++) begin
        slot_valid[p]   <= '0;
        slot_primary[p] <= '0;
      end
    end else begin
      for (int p = 0; p < BK_PIPES; p++) begin
        for (int q = 0; q < BK_PORTS; q++) begin
          if (slot_valid[p][q]) begin
            if (rep_grant[p][q]) slot_valid[p][q] <= 1'b0;
          end else if (primary_load && (e_pipe[primary_index] == 1'(p)) &&
                       (primary_target.port == 2'(q))) begin
            slot_valid[p][q]   <= 1'b1;
            slot_primary[p][q] <= 1'b1;
          end else if (cand_valid[p*BK_PORTS+q]) begin
            slot_valid[p][q]   <= 1'b1;
            slot_primary[p][q] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < BK_PIPES; p++) begin
      for (int q = 0; q < BK_PORTS; q++) begin
        if (!slot_valid[p][q]) begin
          if (primary_load && (e_pipe[primary_index] == 1'(p)) && (primary_target.port == 2'(q))) begin
            slot_op[p][q]     <= primary_op;
            slot_entry[p][q]  <= primary_index;
            slot_sector[p][q] <= primary_sector;
          end else begin
            slot_op[p][q] <= cand_op[p*BK_PORTS+q];
          end
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < BK_PIPES; p++) begin
      rep_valid[p] = slot_valid[p];
      for (int q = 0; q < BK_PORTS; q++) rep_op[p][q] = slot_op[p][q];
    end
  end

  // a granted deferred primary completes at its T3, three cycles after the grant, because it never parks,
  // and its waiters wake then rather than at the install that kept the sector pending
  logic [BK_LINE_W-1:0] primary_grant_line[BK_PIPES];
  logic [BK_PIPES-1:0] primary_grant;
  index_t primary_grant_entry[BK_PIPES];
  logic [1:0] primary_grant_sector[BK_PIPES];

  always_comb begin
    for (int p = 0; p < BK_PIPES; p++) begin
      primary_grant[p] = 1'b0;
      primary_grant_entry[p] = '0;
      primary_grant_sector[p] = '0;
      primary_grant_line[p] = '0;
      for (int q = 0; q < BK_PORTS; q++) begin
        if (slot_valid[p][q] && slot_primary[p][q] && rep_grant[p][q]) begin
          primary_grant[p] = 1'b1;
          primary_grant_entry[p] = slot_entry[p][q];
          primary_grant_sector[p] = slot_sector[p][q];
          primary_grant_line[p] = slot_op[p][q].line;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < BK_PIPES; p++) primary_flight[p] <= '0;
    end else begin
      for (int p = 0; p < BK_PIPES; p++) begin
        primary_flight[p] <= {primary_flight[p][PRIMARY_STAGES-2:0], primary_grant[p]};
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < BK_PIPES; p++) begin
      primary_flight_entry[p][0]  <= primary_grant_entry[p];
      primary_flight_sector[p][0] <= primary_grant_sector[p];
      primary_flight_line[p][0]   <= primary_grant_line[p];
      for (int k = 1; k < PRIMARY_STAGES; k++) begin
        primary_flight_entry[p][k]  <= primary_flight_entry[p][k-1];
        primary_flight_sector[p][k] <= primary_flight_sector[p][k-1];
        primary_flight_line[p][k]   <= primary_flight_line[p][k-1];
      end
    end
  end

  always_comb begin
    for (int p = 0; p < BK_PIPES; p++) primary_done[p] = primary_flight[p][PRIMARY_STAGES-1];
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
      valid_next[i] = e_valid[i];
      wait_capture_next[i] = e_wait_capture[i];
      send_next[i] = e_send[i];
      releasing_next[i] = e_releasing[i];
      pending_next[i] = e_pending[i];
      requested_next[i] = e_requested[i];
      filled_next[i] = e_filled[i];
      error_wait_next[i] = e_error_wait[i];
      has_target_next[i] = e_has_target[i];
      deferred_next[i] = e_deferred[i];
      issued_next[i] = e_issued[i];
      ack_next[i] = e_ack[i];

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
        if (primary_flight[p][PRIMARY_STAGES-1] &&
            primary_flight_entry[p][PRIMARY_STAGES-1] == index_t'(i)) begin
          deferred_next[i][primary_flight_sector[p][PRIMARY_STAGES-1]] = 1'b0;
          issued_next[i][primary_flight_sector[p][PRIMARY_STAGES-1]]   = 1'b0;
          if (!e_device[i]) ack_next[i][primary_flight_sector[p][PRIMARY_STAGES-1]] = 1'b1;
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
        if (install_q[p] && release_q[p] && release_index[p] == index_t'(i)) begin
          releasing_next[i] = 1'b0;
          if (!release_kill[p]) valid_next[i] = 1'b0;
        end
      end

      // allocation of a free entry
      for (int p = 0; p < BK_PIPES; p++) begin
        if (alloc[p] && offer_index[p] == index_t'(i)) begin
          valid_next[i] = 1'b1;
          wait_capture_next[i] = miss[p].wait_capture;
          send_next[i] = !miss[p].wait_capture;
          releasing_next[i] = 1'b0;
          pending_next[i] = miss[p].target_mask;
          requested_next[i] = '0;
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
      e_valid        <= '0;
      e_wait_capture <= '0;
      e_send         <= '0;
      e_releasing    <= '0;
      for (int i = 0; i < N; i++) begin
        e_pending[i]    <= '0;
        e_requested[i]  <= '0;
        e_filled[i]     <= '0;
        e_error_wait[i] <= '0;
        e_has_target[i] <= '0;
        e_deferred[i]   <= '0;
        e_issued[i]     <= '0;
        e_ack[i]        <= '0;
      end
    end else begin
      e_valid        <= valid_next;
      e_wait_capture <= wait_capture_next;
      e_send         <= send_next;
      e_releasing    <= releasing_next;
      for (int i = 0; i < N; i++) begin
        e_pending[i]    <= pending_next[i];
        e_requested[i]  <= requested_next[i];
        e_filled[i]     <= filled_next[i];
        e_error_wait[i] <= error_wait_next[i];
        e_has_target[i] <= has_target_next[i];
        e_deferred[i]   <= deferred_next[i];
        e_issued[i]     <= issued_next[i];
        e_ack[i]        <= ack_next[i];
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
              e_target[i][s].port <= miss[p].target.port;
              e_target[i][s].eng_id <= miss[p].target.eng_id;
              e_target[i][s].eng_op <= miss[p].target.eng_op;
              e_target[i][s].sdb_slot <= BK_SDB_W'(SLOT_BITS'(miss[p].target.sdb_slot + BK_SDB_W'(s)));
              if (miss[p].rd_shared[s]) e_kind[i][s] <= KIND_SHARED;
              else if (miss[p].rd_own[s]) e_kind[i][s] <= KIND_OWN;
              else e_kind[i][s] <= KIND_UPGRADE;
            end
          end
        end
        if (alloc[p] && offer_index[p] == index_t'(i)) begin
          e_pipe[i]   <= 1'(p);
          e_set[i]    <= miss[p].set;
          e_way[i]    <= miss[p].way;
          e_line[i]   <= miss[p].line;
          e_device[i] <= miss[p].device;
          e_victim[i] <= miss[p].victim;
        end
      end
    end
  end

  // page of a flip still held by an entry
  logic page_busy;

  always_comb begin
    page_busy = 1'b0;
    for (int i = 0; i < N; i++) begin
      if (e_valid[i] && e_line[i][BK_LINE_W-1:4] == flip_page) page_busy = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) flip_page_busy <= 1'b0;
    else flip_page_busy <= flip_active && page_busy;
  end

  // errors of dropped or failed grants
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid <= 1'b0;
      err       <= '0;
    end else begin
      err_valid <= 1'b0;
      err       <= '0;
      if (head_drop && head_host) begin
        err_valid <= 1'b1;
        err.code  <= head_known ? BK_ERR_GRANT_SECTOR : BK_ERR_GRANT_IDLE;
        err.addr  <= head_known ? {e_line[head_index], 8'h00} : '0;
      end else if (head_move && head_host && head_error) begin
        err_valid <= 1'b1;
        err.code  <= BK_ERR_GRANT_STATUS;
        err.addr  <= {e_line[head_index], 8'h00};
      end
    end
  end

  assign evt = '0;

`ifndef SYNTHESIS
  for (genvar p = 0; p < BK_PIPES; p++) begin : g_check
    a_alloc_offered :
    assert property (@(posedge clk) disable iff (!rst_n) alloc[p] |-> offer_valid[p]);
    a_merge_found :
    assert property (@(posedge clk) disable iff (!rst_n) miss_valid[p] && !miss[p].alloc |-> $onehot(
        merge_hit[p]
    ));
    a_install_from_flop :
    assert property (@(posedge clk) disable iff (!rst_n) install_valid[p] |-> install[p].set[0] == 1'(p));
    for (genvar q = 0; q < BK_PORTS; q++) begin : g_slot
      a_replay_stable :
      assert property (@(posedge clk) disable iff (!rst_n)
          rep_valid[p][q] && !rep_grant[p][q] |=> rep_valid[p][q]);
    end
    a_primary_report :
    assert property (@(posedge clk) disable iff (!rst_n)
        park_valid[p] && park[p].done && park[p].op.kind == BK_KIND_PRIMARY |-> primary_done[p] &&
        primary_flight_entry[p][PRIMARY_STAGES-1] == index_t'(park[p].op.mshr));
    a_primary_not_parked :
    assert property (@(posedge clk) disable iff (!rst_n)
        park_valid[p] && park[p].op.kind == BK_KIND_PRIMARY |-> !park[p].park);
  end
`endif

endmodule
