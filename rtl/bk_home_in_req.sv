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

    // new requests, to the request table and the arrival queue
    output logic     arrive_valid,
    output bkh_req_t arrive,

    // ids close on their acknowledges, a release when it leaves the arrival queue
    input logic                   ack_seen,
    input logic [  BKH_TXN_W-1:0] ack_seen_txn,
    input logic [BKH_SECTORS-1:0] ack_seen_mask,
    input logic                   release_taken,
    input logic [  BKH_TXN_W-1:0] release_txn,

    // write-back data
    output logic                                   alloc_valid,
    output logic [    BKH_SECTORS-1:0]             alloc_mask,
    input  logic                                   alloc_ready,
    input  logic [    BKH_SECTORS-1:0][BKH_SLOT_W-1:0] alloc_slot,
    output logic                                   write_valid,
    output logic                                   write_half,
    output logic [     BKH_SLOT_W-1:0]             write_slot,
    output logic [  BKH_FLIT_BITS-1:0]             write_data,
    input  logic                                   write_ready,

    output logic    wb_valid,
    output bkh_wb_t wb,
    input  logic    wb_ready,

    output logic     err_valid,
    output bkh_err_t err,
    output bkh_evt_t evt
);

  typedef enum logic [1:0] {
    ST_HEAD,
    ST_DATA,
    ST_DROP
  } state_e;

  typedef struct packed {
    logic [BKH_AGENT_W-1:0] agent;
    bkh_req_op_e            op;
    logic [BKH_TXN_W-1:0]   txn;
    logic [BKH_LINE_W-1:0]  line;
    logic [BKH_SECTORS-1:0] mask;
  } header_t;

  state_e                   state;
  logic                     hold_valid;
  req_flit_t                hold;
  logic                     hold_done;

  logic                     is_request;
  logic                     is_writeback;
  logic                     agent_bad;
  logic                     window_bad;
  logic                     id_bad;
  logic                     single_bad;
  logic                     head_bad;
  bkh_err_e                 head_code;

  logic [BKH_SECTORS-1:0]   open_mask [BKH_REQ_IDS];

  header_t                  first;
  header_t                  flit_header;
  bkh_wb_t                  current;
  logic                     current_error;
  logic [BKH_SECTORS-1:0]   remaining;
  logic                     half;
  logic [            1:0]   sector;
  logic                     final_flit;
  logic                     data_bad;
  logic                     data_error_new;

  logic                     wb_push;
  bkh_wb_t                  wb_next;
  logic                     wb_room;
  logic                     err_new;
  bkh_err_e                 err_code;

  // flit register
  assign agt_req_ready = enable && (!hold_valid || hold_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid <= 1'b0;
    end else if (agt_req_ready) begin
      hold_valid <= agt_req_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (agt_req_ready && agt_req_valid) hold <= agt_req;
  end

  // header checks
  assign is_request = (hold.op == BKH_REQ_RD_SHARED) || (hold.op == BKH_REQ_RD_OWN)
      || (hold.op == BKH_REQ_UPGRADE) || (hold.op == BKH_REQ_RELEASE);
  assign is_writeback = hold.op == BKH_REQ_WRITEBACK;
  assign agent_bad = hold.agent != BKH_AGENT_W'(AGENT);
  assign window_bad = !window_en || (hold.line[BKH_LINE_W-1:BKH_WLINE_W] != window_base);
  assign id_bad = (32'(hold.txn) >= BKH_REQ_IDS) || (open_mask[hold.txn] != '0)
      || (hold.mask == '0);
  assign single_bad = !hold.last;
  assign head_bad = agent_bad || window_bad || single_bad;

  always_comb begin
    head_code = BKH_ERR_NONE;
    if (agent_bad) head_code = BKH_ERR_AGENT;
    else if (window_bad) head_code = BKH_ERR_WINDOW;
    else if (single_bad) head_code = BKH_ERR_FLIT;
  end

  // a request with an id that is open or out of range has no record to go to and is dropped
  assign arrive_valid = hold_valid && (state == ST_HEAD) && is_request && !id_bad;
  always_comb begin
    arrive.bad = head_bad;
    arrive.agent = BKH_AGENT_W'(AGENT);
    arrive.txn = hold.txn;
    arrive.op = hold.op;
    arrive.line = hold.line;
    arrive.mask = hold.mask;
    arrive.nodata = hold.nodata;
  end

  // open ids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int id = 0; id < BKH_REQ_IDS; id++) open_mask[id] <= '0;
    end else begin
      for (int id = 0; id < BKH_REQ_IDS; id++) begin
        logic [BKH_SECTORS-1:0] next;
        next = open_mask[id];
        if (ack_seen && ack_seen_txn == BKH_TXN_W'(id)) next = next & ~ack_seen_mask;
        if (release_taken && release_txn == BKH_TXN_W'(id)) next = '0;
        if (arrive_valid && hold.txn == BKH_TXN_W'(id)) next = hold.mask;
        open_mask[id] <= next;
      end
    end
  end

  // write-back flits, two per sector in ascending order
  always_comb begin
    sector = 2'd0;
    for (int index = BKH_SECTORS - 1; index >= 0; index--) begin
      if (remaining[index]) sector = 2'(index);
    end
  end

  assign final_flit = half && (bkh_popcount4(remaining) == 3'd1);
  assign flit_header = '{
          agent: hold.agent,
          op: hold.op,
          txn: hold.txn,
          line: hold.line,
          mask: hold.mask
      };
  assign data_bad = (flit_header != first) || (hold.sector != sector) || (hold.half != half)
      || (hold.last != final_flit);
  assign data_error_new = data_bad && !current_error;

  assign alloc_valid = hold_valid && (state == ST_HEAD) && is_writeback && (hold.mask != '0);
  assign alloc_mask = hold.mask;

  assign write_valid = hold_valid && (state == ST_DATA) && (!(final_flit || hold.last) || wb_room);
  assign write_half = half;
  assign write_slot = current.slot[sector];
  assign write_data = hold.data;

  always_comb begin
    hold_done = 1'b0;
    case (state)
      ST_HEAD: begin
        if (is_writeback) hold_done = (hold.mask == '0) && wb_room;
        else hold_done = 1'b1;
      end
      ST_DATA: hold_done = write_ready;
      default: hold_done = 1'b1;
    endcase
  end

  // a write-back ends at its last counted flit, or early at a flit with last set
  always_comb begin
    wb_push = 1'b0;
    wb_next = current;
    if (state == ST_HEAD) begin
      wb_push = hold_valid && is_writeback && (hold.mask == '0) && wb_room;
      wb_next.bad = 1'b1;
      wb_next.agent = BKH_AGENT_W'(AGENT);
      wb_next.txn = hold.txn;
      wb_next.line = hold.line;
      wb_next.mask = '0;
      wb_next.slot = '0;
    end else if (state == ST_DATA) begin
      wb_push = write_ready && (final_flit || hold.last);
      wb_next.bad = current.bad || data_bad;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_HEAD;
    end else if (hold_valid) begin
      case (state)
        ST_HEAD: begin
          if (alloc_valid && alloc_ready) state <= ST_DATA;
          else if (hold_done && !hold.last) state <= ST_DROP;
        end
        ST_DATA: begin
          if (write_ready && hold.last) state <= ST_HEAD;
          else if (write_ready && final_flit) state <= ST_DROP;
        end
        default: if (hold.last) state <= ST_HEAD;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid && alloc_ready) begin
      first <= flit_header;
      current.bad <= agent_bad || window_bad;
      current.agent <= BKH_AGENT_W'(AGENT);
      current.txn <= hold.txn;
      current.line <= hold.line;
      current.mask <= hold.mask;
      current.slot <= alloc_slot;
      current_error <= agent_bad || window_bad;
      remaining <= hold.mask;
      half <= 1'b0;
    end else if (state == ST_DATA && write_ready) begin
      if (data_bad) begin
        current.bad <= 1'b1;
        current_error <= 1'b1;
      end
      if (half) remaining[sector] <= 1'b0;
      half <= !half;
    end
  end

  bk_fifo #(
      .T    (bkh_wb_t),
      .DEPTH(2)
  ) u_wb_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wb_push),
      .in_ready (wb_room),
      .in_data  (wb_next),
      .out_valid(wb_valid),
      .out_ready(wb_ready),
      .out_data (wb),
      /* verilator lint_off PINCONNECTEMPTY */
      .level    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // one error a message, at its header or its first bad data flit
  always_comb begin
    err_new  = 1'b0;
    err_code = BKH_ERR_NONE;
    if (hold_valid && state == ST_HEAD) begin
      if (is_request && id_bad) begin
        err_new  = 1'b1;
        err_code = BKH_ERR_REQ_ID;
      end else if (is_request || (is_writeback && (hold.mask == '0 ? wb_room : alloc_ready))) begin
        err_new  = head_bad || (is_writeback && hold.mask == '0);
        err_code = head_bad ? head_code : BKH_ERR_FLIT;
      end else if (!is_request && !is_writeback) begin
        err_new  = 1'b1;
        err_code = BKH_ERR_FLIT;
      end
    end else if (hold_valid && state == ST_DATA) begin
      err_new  = write_ready && data_error_new;
      err_code = BKH_ERR_FLIT;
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
      err.code <= err_code;
      err.agent <= BKH_AGENT_W'(AGENT);
      err.addr <= {hold.line, 8'd0};
    end
  end

  // arrivals by kind
  always_comb begin
    evt = '0;
    evt.rd_shared = 4'(arrive_valid && hold.op == BKH_REQ_RD_SHARED);
    evt.rd_own = 4'(arrive_valid && hold.op == BKH_REQ_RD_OWN);
    evt.upgrades = 4'(arrive_valid && hold.op == BKH_REQ_UPGRADE);
    evt.writebacks = 4'(wb_push);
  end

`ifndef SYNTHESIS
  a_ready_low_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) !enable |-> !agt_req_ready);
  a_wb_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_valid && !wb_ready |=> wb_valid && $stable(wb));
  a_wb_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) wb_push |-> wb_room);
  a_data_has_sectors :
  assert property (@(posedge clk) disable iff (!rst_n) state == ST_DATA |-> remaining != '0);
  a_write_in_data :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> state == ST_DATA);
`endif

endmodule
