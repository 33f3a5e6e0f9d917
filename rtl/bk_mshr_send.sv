module bk_mshr_send
  import bk_pkg::*;
#(
    parameter int unsigned INDEX_W = 7
) (
    input logic clk,
    input logic rst_n,

    // entry picked for its requests, with the fields the requests need
    input  logic                       pick_valid,
    input  logic [   INDEX_W-1:0]      pick_index,
    input  logic [BK_SECTORS-1:0]      pick_open,
    input  logic [BK_SECTORS-1:0]      pick_blocked,
    input  logic [BK_SECTORS-1:0][1:0] pick_kind,
    input  logic [ BK_LINE_W-1:0]      pick_line,
    input  logic                       pick_device,
    output logic                       send_load,
    output logic [BK_SECTORS-1:0]      send_open,
    output logic [BK_SECTORS-1:0]      send_held,

    // entries allocated in this cycle, sent at once or queued when no picked entry needs the register
    input  logic [  BK_PIPES-1:0]      fast_valid,
    input  logic [   INDEX_W-1:0]      fast_index [BK_PIPES],
    input  logic [BK_SECTORS-1:0]      fast_open  [BK_PIPES],
    input  logic [BK_SECTORS-1:0][1:0] fast_kind  [BK_PIPES],
    input  logic [ BK_LINE_W-1:0]      fast_line  [BK_PIPES],
    input  logic [  BK_PIPES-1:0]      fast_device,
    output logic [  BK_PIPES-1:0]      fast_load,

    // entry picked for its acknowledge
    input  logic                  ack_pick_valid,
    input  logic [   INDEX_W-1:0] ack_pick_index,
    input  logic [BK_SECTORS-1:0] ack_pick_mask,
    output logic                  ack_load,
    output logic [   INDEX_W-1:0] ack_index,

    // host and device memory
    output logic        own_valid,
    output bk_own_req_t own,
    input  logic        own_ready,
    output logic        ack_valid,
    output bk_ack_t     ack,
    input  logic        ack_ready,
    output logic        mrd_valid,
    output bk_mem_rd_t  mrd,
    input  logic        mrd_ready
);

  localparam logic [1:0] KIND_SHARED = 2'd0;
  localparam logic [1:0] KIND_OWN = 2'd1;
  localparam logic [1:0] KIND_UPGRADE = 2'd2;

  typedef logic [BK_SECTORS-1:0] sectors_t;

  // acknowledge register
  sectors_t ack_mask;

  assign ack_load = ack_pick_valid && (!ack_valid || ack_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_valid <= 1'b0;
    end else if (ack_load) begin
      ack_valid <= 1'b1;
    end else if (ack_ready) begin
      ack_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ack_load) begin
      ack_index <= ack_pick_index;
      ack_mask  <= ack_pick_mask;
    end
  end

  always_comb begin
    ack.txn    = BK_TXN_W'(ack_index);
    ack.mask   = ack_mask;
    ack.status = BK_STATUS_OK;
  end

  // request register, one message per request kind
  logic send_valid;
  logic [INDEX_W-1:0] send_index;
  logic [BK_LINE_W-1:0] send_line;
  logic send_device;
  sectors_t send_shared;
  sectors_t send_own;
  sectors_t send_upgrade;
  logic send_last;

  // a sector whose last grant is not yet acknowledged is not asked for again until the acknowledge has left,
  // because the host runs one transaction per sector at a time
  always_comb begin
    send_held = pick_open & (pick_blocked | ((ack_valid && ack_index == pick_index) ? ack_mask : '0));
    send_open = pick_open & ~send_held;
  end

  always_comb begin
    send_last = 1'b0;
    if (send_valid) begin
      if (send_device) begin
        send_last = mrd_ready;
      end else if (own_ready) begin
        if (send_shared != '0) send_last = (send_own == '0) && (send_upgrade == '0);
        else if (send_own != '0) send_last = (send_upgrade == '0);
        else send_last = 1'b1;
      end
    end
  end

  // New entries of both pipes go to the register at once when it is free, or else into a short queue that
  // it drains ahead of the send pick, which sees an entry only three cycles after its allocation. A
  // reused index waits in the queue while the acknowledge of its last life is still in the register.
  localparam int unsigned QUEUE = 2;

  typedef struct packed {
    logic [INDEX_W-1:0]         index;
    sectors_t                   open;
    logic [BK_SECTORS-1:0][1:0] kind;
    logic [BK_LINE_W-1:0]       line;
    logic                       device;
  } fresh_t;

  logic [QUEUE-1:0] queue_valid;
  fresh_t queue[QUEUE];
  logic [QUEUE-1:0] queue_valid_next;
  fresh_t queue_next[QUEUE];
  logic register_free;
  logic queue_pop;
  logic [BK_PIPES-1:0] fast_direct;
  logic [BK_PIPES-1:0] fast_push;
  logic fast_any;
  fresh_t fast_entry[BK_PIPES];
  fresh_t load_entry;

  always_comb begin
    for (int p = 0; p < BK_PIPES; p++) begin
      fast_entry[p].index  = fast_index[p];
      fast_entry[p].open   = fast_open[p];
      fast_entry[p].kind   = fast_kind[p];
      fast_entry[p].line   = fast_line[p];
      fast_entry[p].device = fast_device[p];
    end
  end

  assign register_free = !send_valid || send_last;
  assign send_load = pick_valid && register_free;
  assign queue_pop = queue_valid[0] && !pick_valid && register_free &&
      !(ack_valid && ack_index == queue[0].index);

  always_comb begin
    logic direct_free;
    int unsigned room;
    direct_free = !queue_valid[0] && !pick_valid && register_free;
    room = QUEUE - $countones(queue_valid);
    fast_direct = '0;
    fast_push = '0;
    for (int p = 0; p < BK_PIPES; p++) begin
      if (fast_valid[p]) begin
        if (direct_free && !(ack_valid && ack_index == fast_index[p])) begin
          fast_direct[p] = 1'b1;
          direct_free = 1'b0;
        end else if (room != 0) begin
          fast_push[p] = 1'b1;
          room = room - 1;
        end
      end
    end
    fast_load  = fast_direct | fast_push;
    fast_any   = fast_direct != '0;
    load_entry = queue[0];
    if (!queue_pop) begin
      for (int p = 0; p < BK_PIPES; p++) begin
        if (fast_direct[p]) load_entry = fast_entry[p];
      end
    end
  end

  // queue, oldest in place 0
  always_comb begin
    int unsigned fill;
    queue_valid_next = queue_valid;
    queue_next = queue;
    if (queue_pop) begin
      for (int k = 0; k < QUEUE - 1; k++) begin
        queue_valid_next[k] = queue_valid[k+1];
        queue_next[k] = queue[k+1];
      end
      queue_valid_next[QUEUE-1] = 1'b0;
    end
    fill = $countones(queue_valid_next);
    for (int p = 0; p < BK_PIPES; p++) begin
      if (fast_push[p] && fill < QUEUE) begin
        queue_valid_next[fill] = 1'b1;
        queue_next[fill] = fast_entry[p];
        fill = fill + 1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) queue_valid <= '0;
    else queue_valid <= queue_valid_next;
  end

  always_ff @(posedge clk) begin
    queue <= queue_next;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_valid <= 1'b0;
    end else if (send_load) begin
      send_valid <= send_open != '0;
    end else if (queue_pop || fast_any) begin
      send_valid <= 1'b1;
    end else if (send_last) begin
      send_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (send_load) begin
      send_index  <= pick_index;
      send_line   <= pick_line;
      send_device <= pick_device;
      for (int s = 0; s < BK_SECTORS; s++) begin
        send_shared[s]  <= send_open[s] && (pick_kind[s] == KIND_SHARED);
        send_own[s]     <= send_open[s] && (pick_kind[s] == KIND_OWN);
        send_upgrade[s] <= send_open[s] && (pick_kind[s] == KIND_UPGRADE);
      end
    end else if (queue_pop || fast_any) begin
      send_index  <= load_entry.index;
      send_line   <= load_entry.line;
      send_device <= load_entry.device;
      for (int s = 0; s < BK_SECTORS; s++) begin
        send_shared[s]  <= load_entry.open[s] && (load_entry.kind[s] == KIND_SHARED);
        send_own[s]     <= load_entry.open[s] && (load_entry.kind[s] == KIND_OWN);
        send_upgrade[s] <= load_entry.open[s] && (load_entry.kind[s] == KIND_UPGRADE);
      end
    end else if (send_valid && !send_device && own_ready) begin
      if (send_shared != '0) send_shared <= '0;
      else if (send_own != '0) send_own <= '0;
      else send_upgrade <= '0;
    end
  end

  always_comb begin
    own = '0;
    own.txn = BK_TXN_W'(send_index);
    own.line = send_line;
    if (send_shared != '0) begin
      own.op   = BK_HREQ_RD_SHARED;
      own.mask = send_shared;
    end else if (send_own != '0) begin
      own.op   = BK_HREQ_RD_OWN;
      own.mask = send_own;
    end else begin
      own.op   = BK_HREQ_UPGRADE;
      own.mask = send_upgrade;
    end
    own_valid = send_valid && !send_device;
    mrd_valid = send_valid && send_device;
    mrd.txn   = BK_MSHR_W'(send_index);
    mrd.line  = send_line;
    mrd.mask  = send_shared | send_own | send_upgrade;
  end

`ifndef SYNTHESIS
  a_own_stable :
  assert property (@(posedge clk) disable iff (!rst_n) own_valid && !own_ready |=> own_valid && $stable(own));
  a_mrd_stable :
  assert property (@(posedge clk) disable iff (!rst_n) mrd_valid && !mrd_ready |=> mrd_valid && $stable(mrd));
  a_ack_stable :
  assert property (@(posedge clk) disable iff (!rst_n) ack_valid && !ack_ready |=> ack_valid && $stable(ack));
  for (genvar p = 0; p < BK_PIPES; p++) begin : g_fast
    a_fast_not_empty :
    assert property (@(posedge clk) disable iff (!rst_n) fast_valid[p] |-> fast_open[p] != '0);
  end
  a_queue_packed :
  assert property (@(posedge clk) disable iff (!rst_n) !queue_valid[0] |-> queue_valid == '0);
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'($countones(queue_valid)) + 32'($countones(fast_push)) <= QUEUE);
  a_ack_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) ack_valid |-> ack_mask != '0);
`endif

endmodule
