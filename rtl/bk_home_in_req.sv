module bk_home_in_req
  import bk_home_pkg::*;
#(
    parameter type req_flit_t = bk_home_req_flit_t,
    parameter int unsigned AGENT = 0
) (
    input logic clk,
    input logic rst_n,
    input logic enable,

    input logic [BKH_BASE_W-1:0] window_base,
    input logic                  window_en,

    input  logic      agt_req_valid,
    input  req_flit_t agt_req,
    output logic      agt_req_ready,

    // new requests for the arrival queue
    output logic     arrive_valid,
    output bkh_req_t arrive,
    input  logic     arrive_ready,

    // acknowledges close the sectors of a record
    input logic                   ack_seen,
    input logic [  BKH_TXN_W-1:0] ack_seen_txn,
    input logic [BKH_SECTORS-1:0] ack_seen_mask,

    // record read for a woken request, data the cycle after; rec_sector selects the request
    input  logic                   rec_read,
    input  logic [  BKH_TXN_W-1:0] rec_txn,
    input  logic [            1:0] rec_sector,
    output logic                   rec_bad,
    output logic [            2:0] rec_op,
    output logic [ BKH_LINE_W-1:0] rec_line,
    output logic                   rec_nodata,
    output logic [BKH_SECTORS-1:0] rec_request,

    // write-back data
    output logic                                     alloc_valid,
    output logic [  BKH_SECTORS-1:0]                 alloc_mask,
    input  logic                                     alloc_ready,
    input  logic [  BKH_SECTORS-1:0][BKH_SLOT_W-1:0] alloc_slot,
    output logic                                     write_valid,
    output logic                                     write_half,
    output logic [   BKH_SLOT_W-1:0]                 write_slot,
    output logic [BKH_FLIT_BITS-1:0]                 write_data,
    input  logic                                     write_ready,
    output logic                                     free_valid,
    output logic [  BKH_SECTORS-1:0]                 free_mask,
    output logic [  BKH_SECTORS-1:0][BKH_SLOT_W-1:0] free_slot,
    input  logic                                     free_ready,

    output logic    wb_valid,
    output bkh_wb_t wb,
    input  logic    wb_ready,

    output logic     err_valid,
    output bkh_err_t err,
    output bkh_evt_t evt
);

  localparam int unsigned RECORD_ADDR_W = $clog2(BKH_REQ_IDS);
  localparam logic [BKH_SECTORS-1:0] ALL_SECTORS = '1;
  localparam int unsigned CLASH_WAIT = 255;
  localparam int unsigned CLASH_COUNT_W = 8;
  localparam int unsigned HELD_COUNT_W = $clog2(BKH_REQ_IDS + 2);

  typedef enum logic [1:0] {
    ST_HEAD,
    ST_DATA,
    ST_DROP
  } state_e;

  // header fields that every flit of a message repeats
  typedef struct packed {
    logic [BKH_AGENT_W-1:0] agent;
    bkh_req_op_e            op;
    logic [BKH_TXN_W-1:0]   txn;
    logic [BKH_LINE_W-1:0]  line;
    logic [BKH_SECTORS-1:0] mask;
    logic                   nodata;
  } header_t;

  // a record: one line, and per sector the op, error mark, nodata and sectors of its request
  typedef struct packed {
    logic [BKH_LINE_W-1:0]                   line;
    logic [BKH_SECTORS-1:0]                  bad;
    logic [BKH_SECTORS-1:0][2:0]             op;
    logic [BKH_SECTORS-1:0]                  nodata;
    logic [BKH_SECTORS-1:0][BKH_SECTORS-1:0] request;
  } record_t;

  // a request held behind a clash, with the error it is answered with when it leaves
  typedef struct packed {
    logic [BKH_TXN_W-1:0]   txn;
    logic [BKH_LINE_W-1:0]  line;
    logic [BKH_SECTORS-1:0] mask;
    bkh_req_op_e            op;
    logic                   nodata;
    logic                   flip;
    logic                   bad;
    bkh_err_e               code;
  } held_t;

  state_e                                state;
  logic                                  hold_valid;
  req_flit_t                             hold;
  bk_home_req_flit_t                     flit;
  logic                                  hold_done;
  logic                                  take;

  logic                                  op_reserved;
  logic                                  is_request;
  logic                                  is_writeback;
  logic                                  is_release;
  logic                                  is_flip;
  logic                                  agent_bad;
  logic                                  window_bad;
  logic                                  shape_bad;
  logic                                  drop_silent;
  logic                                  id_misfit;
  logic                                  id_clash;
  logic              [  BKH_SECTORS-1:0] flit_open;
  logic                                  record_open;
  logic                                  record_release;
  logic                                  is_new;
  logic                                  to_held;
  logic                                  arrive_flit;
  logic                                  arrive_wait;
  logic                                  held_busy;
  logic              [ HELD_COUNT_W-1:0] held_count;
  logic                                  held_push;
  logic                                  held_room;
  held_t                                 held_in;
  logic                                  held_valid;
  logic                                  held_pop;
  held_t                                 held_out;
  logic                                  wait_valid;
  logic                                  wait_fresh;
  held_t                                 wait_request;
  record_t                               wait_record;
  record_t                               wait_old;
  logic              [  BKH_SECTORS-1:0] wait_open;
  logic                                  wait_clash;
  logic                                  wait_timeout;
  logic                                  wait_leave;
  bkh_err_e                              wait_code;
  logic              [CLASH_COUNT_W-1:0] wait_count;
  logic              [RECORD_ADDR_W-1:0] shadow_address;
  logic                                  flit_err_new;
  logic              [   BKH_LINE_W-1:0] err_line;
  logic                                  bad;
  bkh_err_e                              head_code;
  logic                                  head_error;

  logic              [  BKH_SECTORS-1:0] open_mask      [BKH_REQ_IDS];
  logic                                  shadow_read;
  record_t                               shadow_data;
  record_t                               old_record;
  logic                                  last_write;
  logic              [    BKH_TXN_W-1:0] last_txn;
  record_t                               last_record;
  logic                                  record_write;
  record_t                               record_next;

  record_t                               rec_data;

  header_t                               first;
  header_t                               flit_header;
  bkh_wb_t                               current;
  logic              [  BKH_SECTORS-1:0] remaining;
  logic                                  half;
  logic              [              1:0] sector;
  logic                                  final_flit;
  logic                                  data_bad;

  logic                                  wb_push;
  bkh_wb_t                               wb_next;
  logic                                  wb_room;
  logic                                  err_new;
  bkh_err_e                              err_code;

  // flit register; the record of the flit's id is read as it comes in
  assign agt_req_ready = enable && (!hold_valid || hold_done);
  assign take = agt_req_ready && agt_req_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid <= 1'b0;
    end else if (agt_req_ready) begin
      hold_valid <= agt_req_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (take) hold <= agt_req;
  end

  // the flit type may be the cache's own, with the same layout
  assign flit = bk_home_req_flit_t'(hold);

  // header checks
  assign op_reserved = 32'(flit.op) > 32'(BKH_REQ_RELEASE);
  assign is_writeback = flit.op == BKH_REQ_WRITEBACK;
  assign is_release = flit.op == BKH_REQ_RELEASE;
  assign is_request = !op_reserved && !is_writeback;
  assign is_flip = is_release || (flit.op == BKH_REQ_UPGRADE && flit.nodata);
  assign agent_bad = flit.agent != BKH_AGENT_W'(AGENT);
  assign window_bad = !window_en || (flit.line[BKH_LINE_W-1:BKH_WLINE_W] != window_base);
  // a write-back's first flit is not its last, its data flits are checked one by one
  assign shape_bad = is_writeback ? (flit.mask == '0)
      : (!flit.last || (flit.nodata && flit.op != BKH_REQ_UPGRADE)
         || (is_flip && flit.mask != ALL_SECTORS) || (flit.mask == '0));
  // a zero mask leaves nothing to answer, except for a release
  assign drop_silent = op_reserved || (is_request && !is_release && flit.mask == '0);

  // transaction ids: flips use 128 + line[3:0] on a closed record, other requests 0 to 127,
  // and may join an open record of the same line on sectors that are not open
  function automatic logic clashes(
      input logic [BKH_TXN_W-1:0] txn, input logic [BKH_LINE_W-1:0] line,
      input logic [BKH_SECTORS-1:0] mask, input logic flip, input logic [BKH_SECTORS-1:0] open,
      input logic [BKH_LINE_W-1:0] open_line);
    if (32'(txn) >= BKH_REQ_IDS || open == '0) return 1'b0;
    return flip || (open_line != line) || ((open & mask) != '0);
  endfunction

  function automatic record_t merged(input record_t old, input logic open,
                                     input logic [BKH_LINE_W-1:0] line,
                                     input logic [BKH_SECTORS-1:0] mask, input bkh_req_op_e op,
                                     input logic nodata, input logic request_bad);
    record_t result;
    result = open ? old : '0;
    result.line = line;
    for (int index = 0; index < BKH_SECTORS; index++) begin
      if (mask[index]) begin
        result.bad[index]     = request_bad;
        result.op[index]      = 3'(op);
        result.nodata[index]  = nodata;
        result.request[index] = mask;
      end
    end
    return result;
  endfunction

  assign old_record = (last_write && last_txn == flit.txn) ? last_record : shadow_data;
  assign flit_open = (32'(flit.txn) < BKH_REQ_IDS) ? open_mask[RECORD_ADDR_W'(flit.txn)] : '0;
  assign record_open = flit_open != '0;
  assign id_misfit = (32'(flit.txn) >= BKH_REQ_IDS)
      || (is_flip ? flit.txn != BKH_TXN_W'(BKH_FLIP_TXN_BASE + 32'(flit.line[3:0]))
                  : 32'(flit.txn) >= BKH_FLIP_TXN_BASE);
  assign id_clash = clashes(flit.txn, flit.line, flit.mask, is_flip, flit_open, old_record.line);

  assign bad = agent_bad || window_bad || shape_bad;

  always_comb begin
    head_code = BKH_ERR_NONE;
    if (drop_silent) head_code = BKH_ERR_FLIT;
    else if (is_request && id_misfit) head_code = BKH_ERR_REQ_ID;
    else if (agent_bad) head_code = BKH_ERR_AGENT;
    else if (window_bad) head_code = BKH_ERR_WINDOW;
    else if (shape_bad) head_code = BKH_ERR_FLIT;
  end

  assign head_error = head_code != BKH_ERR_NONE;

  // An agent may reuse an id as soon as it has sent the acknowledge that closes it, and that
  // acknowledge can arrive after the request on the other channel. A clashing request is
  // therefore taken off the channel into the held queue, and every later request of the agent
  // joins it there while the queue is not empty. Its errors are recorded when it leaves.
  assign held_busy = held_count != '0;
  assign is_new = hold_valid && (state == ST_HEAD) && is_request && !drop_silent && !id_misfit;
  assign to_held = is_new && (held_busy || id_clash);
  assign arrive_flit = is_new && !to_held;
  assign held_push = to_held && held_room;

  always_comb begin
    held_in.txn = flit.txn;
    held_in.line = flit.line;
    held_in.mask = flit.mask;
    held_in.op = flit.op;
    held_in.nodata = flit.nodata;
    held_in.flip = is_flip;
    held_in.bad = bad;
    held_in.code = head_code;
  end

  bk_home_in_queue #(
      .T    (held_t),
      .DEPTH(BKH_REQ_IDS)
  ) u_held (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (held_push),
      .in_ready (held_room),
      .in_data  (held_in),
      .out_valid(held_valid),
      .out_ready(held_pop),
      .out_data (held_out)
  );

  // The oldest held request moves to the wait register, which reads its record in the cycle
  // it is loaded, and waits up to CLASH_WAIT cycles for the record to close before it is
  // refused. A flit taken in that cycle goes to the held queue, so it needs no record read.
  assign held_pop = held_valid && !wait_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_valid <= 1'b0;
      wait_fresh <= 1'b0;
      wait_count <= '0;
      held_count <= '0;
    end else begin
      if (held_pop) begin
        wait_valid <= 1'b1;
      end else if (wait_leave) begin
        wait_valid <= 1'b0;
      end
      wait_fresh <= held_pop;
      if (held_pop || !wait_valid) begin
        wait_count <= '0;
      end else if (wait_clash && !wait_timeout) begin
        wait_count <= wait_count + CLASH_COUNT_W'(1);
      end
      held_count <= held_count + HELD_COUNT_W'(held_push) - HELD_COUNT_W'(wait_leave);
    end
  end

  always_ff @(posedge clk) begin
    if (held_pop) wait_request <= held_out;
    if (wait_valid) wait_record <= wait_old;
  end

  assign wait_old = !wait_fresh ? wait_record
      : (last_write && last_txn == wait_request.txn) ? last_record : shadow_data;
  assign wait_open = open_mask[RECORD_ADDR_W'(wait_request.txn)];
  assign wait_clash = clashes(
      wait_request.txn,
      wait_request.line,
      wait_request.mask,
      wait_request.flip,
      wait_open,
      wait_old.line
  );
  assign wait_timeout = wait_count == CLASH_COUNT_W'(CLASH_WAIT);
  assign wait_code = wait_clash ? BKH_ERR_REQ_ID : wait_request.code;
  // the error port goes to the flit register first, the wait register waits a cycle
  assign wait_leave = wait_valid && (!wait_clash || wait_timeout)
      && !(wait_code != BKH_ERR_NONE && flit_err_new);
  assign arrive_wait = wait_leave && !wait_clash;

  // requests without data, from the flit register while nothing is held, else from the wait
  // register
  assign arrive_valid = arrive_flit || arrive_wait;
  always_comb begin
    arrive.agent = BKH_AGENT_W'(AGENT);
    if (arrive_wait) begin
      arrive.bad = wait_request.bad;
      arrive.txn = wait_request.txn;
      arrive.op = wait_request.op;
      arrive.line = wait_request.line;
      arrive.mask = wait_request.mask;
      arrive.nodata = wait_request.nodata;
      record_next = merged(
        wait_old,
        wait_open != '0,
        wait_request.line,
        wait_request.mask,
        wait_request.op,
        wait_request.nodata,
        wait_request.bad
      );
    end else begin
      arrive.bad = bad;
      arrive.txn = flit.txn;
      arrive.op = flit.op;
      arrive.line = flit.line;
      arrive.mask = flit.mask;
      arrive.nodata = flit.nodata;
      record_next =
          merged(old_record, record_open, flit.line, flit.mask, flit.op, flit.nodata, bad);
    end
  end

  assign record_write   = arrive_valid && arrive_ready;
  assign record_release = arrive.op == BKH_REQ_RELEASE;

  // open sectors of every record; a release opens nothing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int id = 0; id < BKH_REQ_IDS; id++) open_mask[id] <= '0;
      last_write <= 1'b0;
    end else begin
      for (int id = 0; id < BKH_REQ_IDS; id++) begin
        logic [BKH_SECTORS-1:0] next;
        next = open_mask[id];
        if (ack_seen && ack_seen_txn == BKH_TXN_W'(id)) next = next & ~ack_seen_mask;
        if (record_write && !record_release && arrive.txn == BKH_TXN_W'(id))
          next = next | arrive.mask;
        open_mask[id] <= next;
      end
      last_write <= record_write;
    end
  end

  always_ff @(posedge clk) begin
    if (record_write) begin
      last_txn <= arrive.txn;
      last_record <= record_next;
    end
  end

  // two copies of the records: one checked at arrival, one read for woken requests
  assign shadow_read = held_pop || (take && (32'(agt_req.txn) < BKH_REQ_IDS));
  assign shadow_address = held_pop ? RECORD_ADDR_W'(held_out.txn) : RECORD_ADDR_W'(agt_req.txn);

  bk_ram_2p #(
      .DEPTH(BKH_REQ_IDS),
      .WIDTH($bits(record_t))
  ) u_shadow (
      .clk  (clk),
      .re   (shadow_read),
      .raddr(shadow_address),
      .rdata(shadow_data),
      .we   (record_write),
      .waddr(RECORD_ADDR_W'(arrive.txn)),
      .wdata(record_next)
  );

  bk_ram_2p #(
      .DEPTH(BKH_REQ_IDS),
      .WIDTH($bits(record_t))
  ) u_table (
      .clk  (clk),
      .re   (rec_read),
      .raddr(RECORD_ADDR_W'(rec_txn)),
      .rdata(rec_data),
      .we   (record_write),
      .waddr(RECORD_ADDR_W'(arrive.txn)),
      .wdata(record_next)
  );

  assign rec_bad = rec_data.bad[rec_sector];
  assign rec_op = rec_data.op[rec_sector];
  assign rec_line = rec_data.line;
  assign rec_nodata = rec_data.nodata[rec_sector];
  assign rec_request = rec_data.request[rec_sector];

  // write-back flits, two per sector in ascending order
  always_comb begin
    sector = 2'd0;
    for (int index = BKH_SECTORS - 1; index >= 0; index--) begin
      if (remaining[index]) sector = 2'(index);
    end
  end

  assign final_flit = half && (bkh_popcount4(remaining) == 3'd1);
  assign flit_header = '{
          agent: flit.agent,
          op: flit.op,
          txn: flit.txn,
          line: flit.line,
          mask: flit.mask,
          nodata: flit.nodata
      };
  assign data_bad = (flit_header != first) || (flit.sector != sector) || (flit.half != half)
      || (flit.last != final_flit);

  // a write-back with a bad header takes no slots, its data flits are dropped
  assign alloc_valid = hold_valid && (state == ST_HEAD) && is_writeback && !bad && !free_valid;
  assign alloc_mask = flit.mask;

  assign write_valid = hold_valid && (state == ST_DATA) && !data_bad && (!final_flit || wb_room);
  assign write_half = half;
  assign write_slot = current.slot[sector];
  assign write_data = flit.data;

  always_comb begin
    hold_done = 1'b0;
    case (state)
      ST_HEAD: begin
        if (to_held) hold_done = held_room;
        else if (arrive_flit) hold_done = arrive_ready;
        else if (is_writeback && !bad) hold_done = 1'b0;
        else if (is_writeback) hold_done = wb_room;
        else hold_done = 1'b1;
      end
      ST_DATA: hold_done = data_bad ? wb_room : write_ready;
      default: hold_done = 1'b1;
    endcase
  end

  // write-back answers: a bad header at once, a good one after its final flit, and one
  // with a bad data flit at that flit, its slots given back
  always_comb begin
    wb_push = 1'b0;
    wb_next = current;
    if (state == ST_HEAD) begin
      wb_push = hold_valid && is_writeback && bad && wb_room;
      wb_next.bad = 1'b1;
      wb_next.agent = BKH_AGENT_W'(AGENT);
      wb_next.txn = flit.txn;
      wb_next.line = flit.line;
      wb_next.mask = flit.mask;
      wb_next.slot = '0;
    end else if (state == ST_DATA) begin
      wb_push = hold_valid && (data_bad ? wb_room : (write_ready && final_flit));
      if (data_bad) begin
        wb_next.bad  = 1'b1;
        wb_next.slot = '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_HEAD;
    end else if (hold_valid) begin
      case (state)
        ST_HEAD: begin
          if (alloc_valid && alloc_ready) state <= ST_DATA;
          else if (hold_done && !flit.last) state <= ST_DROP;
        end
        ST_DATA: begin
          if (hold_done && flit.last) state <= ST_HEAD;
          else if (hold_done && data_bad) state <= ST_DROP;
          else if (hold_done && final_flit) state <= ST_HEAD;
        end
        default: if (flit.last) state <= ST_HEAD;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid && alloc_ready) begin
      first <= flit_header;
      current.bad <= 1'b0;
      current.agent <= BKH_AGENT_W'(AGENT);
      current.txn <= flit.txn;
      current.line <= flit.line;
      current.mask <= flit.mask;
      current.slot <= alloc_slot;
      remaining <= flit.mask;
      half <= 1'b0;
    end else if (state == ST_DATA && write_valid && write_ready) begin
      if (half) remaining[sector] <= 1'b0;
      half <= !half;
    end
  end

  // slots of a write-back cut short go back to the free list
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid <= 1'b0;
    end else if (hold_valid && state == ST_DATA && data_bad && wb_room) begin
      free_valid <= 1'b1;
    end else if (free_ready) begin
      free_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (hold_valid && state == ST_DATA && data_bad && wb_room) begin
      free_mask <= current.mask;
      free_slot <= current.slot;
    end
  end

  // write-backs for the pipe, deep enough for every write-back id, so that one waiting for a
  // write-back entry never holds up the channel
  bk_home_in_queue #(
      .T    (bkh_wb_t),
      .DEPTH(BKH_WB_IDS)
  ) u_wb_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wb_push),
      .in_ready (wb_room),
      .in_data  (wb_next),
      .out_valid(wb_valid),
      .out_ready(wb_ready),
      .out_data (wb)
  );

  // one error a message, at its header or at its first bad data flit
  always_comb begin
    flit_err_new = 1'b0;
    if (hold_valid && state == ST_HEAD) begin
      flit_err_new = hold_done && head_error && !to_held;
    end else if (hold_valid && state == ST_DATA) begin
      flit_err_new = data_bad && hold_done;
    end
    err_new  = flit_err_new || (wait_leave && wait_code != BKH_ERR_NONE);
    err_code = (state == ST_DATA) ? BKH_ERR_FLIT : head_code;
    err_line = flit.line;
    if (!flit_err_new) begin
      err_code = wait_code;
      err_line = wait_request.line;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid <= 1'b0;
    end else begin
      err_valid <= err_new;
    end
  end

  always_ff @(posedge clk) begin
    if (err_new) begin
      err.code  <= err_code;
      err.agent <= BKH_AGENT_W'(AGENT);
      err.addr  <= {err_line, 8'd0};
    end
  end

  // messages taken, by kind
  always_comb begin
    evt = '0;
    if (hold_valid && state == ST_HEAD && hold_done) begin
      evt.rd_shared = 4'(flit.op == BKH_REQ_RD_SHARED);
      evt.rd_own = 4'(flit.op == BKH_REQ_RD_OWN);
      evt.upgrades = 4'(flit.op == BKH_REQ_UPGRADE);
      evt.writebacks = 4'(is_writeback);
    end else if (hold_valid && state == ST_HEAD && alloc_valid && alloc_ready) begin
      evt.writebacks = 4'd1;
    end
  end

`ifndef SYNTHESIS
  a_ready_low_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) !enable |-> !agt_req_ready);
  a_wb_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_valid && !wb_ready |=> wb_valid && $stable(
      wb
  ));
  a_wb_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) wb_push |-> wb_room);
  a_data_has_sectors :
  assert property (@(posedge clk) disable iff (!rst_n) state == ST_DATA |-> remaining != '0);
  a_write_in_data :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> state == ST_DATA);
  a_request_taken :
  assert property (@(posedge clk) disable iff (!rst_n) is_new |-> hold_done || !held_room);
  a_held_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(held_count) <= BKH_REQ_IDS + 1);
  a_held_behind_wait :
  assert property (@(posedge clk) disable iff (!rst_n) held_valid || wait_valid |-> held_busy);
  a_arrival_taken :
  assert property (@(posedge clk) disable iff (!rst_n) arrive_valid |-> arrive_ready);
  a_free_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid && !free_ready |=> free_valid && $stable(
      free_slot
  ) && $stable(
      free_mask
  ));
`endif

endmodule
