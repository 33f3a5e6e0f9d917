module bk_home_in_srsp
  import bk_home_pkg::*;
#(
    parameter type srsp_flit_t = bk_home_srsp_flit_t,
    parameter int unsigned AGENT = 0
) (
    input logic clk,
    input logic rst_n,
    input logic enable,

    input  logic       agt_srsp_valid,
    input  srsp_flit_t agt_srsp,
    output logic       agt_srsp_ready,

    // every snoop response gives back its snoop's reservation and takes its data slots
    output logic                                     alloc_valid,
    output logic [  BKH_SECTORS-1:0]                 alloc_mask,
    output logic [              2:0]                 alloc_release,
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

    output logic      srsp_valid,
    output bkh_srsp_t srsp,
    input  logic      srsp_ready,
    output logic      ack_valid,
    output bkh_ack_t  ack,
    input  logic      ack_ready,

    // acknowledges close their request records
    output logic                   ack_seen,
    output logic [  BKH_TXN_W-1:0] ack_seen_txn,
    output logic [BKH_SECTORS-1:0] ack_seen_mask,

    output logic     err_valid,
    output bkh_err_t err
);

  typedef enum logic [1:0] {
    ST_HEAD,
    ST_DATA,
    ST_DROP
  } state_e;

  typedef struct packed {
    logic [BKH_AGENT_W-1:0]  agent;
    bkh_srsp_op_e            op;
    logic [BKH_SNP_ID_W-1:0] id;
    logic [BKH_SECTORS-1:0]  mask;
    logic [BKH_SECTORS-1:0]  kept_s;
    logic [BKH_SECTORS-1:0]  datamask;
    logic [BKH_SECTORS-1:0]  wbpend;
    logic                    error;
  } header_t;

  state_e                               state;
  logic                                 hold_valid;
  srsp_flit_t                           hold;
  bk_home_srsp_flit_t                   flit;
  logic                                 hold_done;

  logic                                 is_snoop;
  logic                                 agent_bad;
  logic                                 fields_bad;
  logic                                 has_data;
  logic                                 head_error;
  bkh_err_e                             head_code;
  header_t                              first;
  header_t                              flit_header;
  logic               [BKH_SECTORS-1:0] remaining;
  logic                                 half;
  logic               [            1:0] sector;
  logic                                 final_flit;
  logic                                 data_bad;
  bkh_srsp_t                            current;
  bkh_srsp_t                            head_srsp;

  logic                                 srsp_push;
  bkh_srsp_t                            srsp_next;
  logic                                 srsp_room;
  logic                                 ack_push;
  bkh_ack_t                             ack_next;
  logic                                 ack_room;
  logic                                 err_new;
  bkh_err_e                             err_code;

  // flit register
  assign agt_srsp_ready = enable && (!hold_valid || hold_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid <= 1'b0;
    end else if (agt_srsp_ready) begin
      hold_valid <= agt_srsp_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (agt_srsp_ready && agt_srsp_valid) hold <= agt_srsp;
  end

  // the flit type may be the cache's own, with the same layout
  assign flit = bk_home_srsp_flit_t'(hold);

  // header checks; a response with inconsistent fields counts as I without data
  assign is_snoop = flit.op == BKH_SRSP_SNOOP;
  assign agent_bad = flit.agent != BKH_AGENT_W'(AGENT);
  assign fields_bad = (((flit.kept_s | flit.datamask | flit.wbpend) & ~flit.mask) != '0)
      || ((flit.datamask & flit.wbpend) != '0) || (flit.datamask == '0 && !flit.last);
  assign has_data = is_snoop && !fields_bad && (flit.datamask != '0);

  always_comb begin
    head_code = BKH_ERR_NONE;
    if (agent_bad) head_code = BKH_ERR_AGENT;
    else if (is_snoop && fields_bad) head_code = BKH_ERR_FLIT;
    else if (!is_snoop && !flit.last) head_code = BKH_ERR_FLIT;
  end

  assign head_error = head_code != BKH_ERR_NONE;

  always_comb begin
    head_srsp.agent = BKH_AGENT_W'(AGENT);
    head_srsp.id = flit.id;
    head_srsp.mask = flit.mask;
    head_srsp.kept_s = fields_bad ? '0 : flit.kept_s;
    head_srsp.datamask = fields_bad ? '0 : flit.datamask;
    head_srsp.wbpend = fields_bad ? '0 : flit.wbpend;
    head_srsp.error = flit.error;
    head_srsp.recorded = head_error;
    head_srsp.slot = '0;
  end

  assign flit_header = '{
          agent: flit.agent,
          op: flit.op,
          id: flit.id,
          mask: flit.mask,
          kept_s: flit.kept_s,
          datamask: flit.datamask,
          wbpend: flit.wbpend,
          error: flit.error
      };

  // data flits, two per sector in ascending order
  always_comb begin
    sector = 2'd0;
    for (int index = BKH_SECTORS - 1; index >= 0; index--) begin
      if (remaining[index]) sector = 2'(index);
    end
  end

  assign final_flit = half && (bkh_popcount4(remaining) == 3'd1);
  assign data_bad = (flit_header != first) || (flit.sector != sector) || (flit.half != half)
      || (flit.last != final_flit);

  // a response without data passes the allocation only to give back its reservation
  assign alloc_valid = hold_valid && (state == ST_HEAD) && is_snoop && !free_valid
      && (has_data || srsp_room);
  assign alloc_mask = has_data ? flit.datamask : '0;
  assign alloc_release = bkh_popcount4(flit.mask);

  assign write_valid = hold_valid && (state == ST_DATA) && !data_bad && (!final_flit || srsp_room);
  assign write_half = half;
  assign write_slot = current.slot[sector];
  assign write_data = flit.data;

  // a data flit that breaks the message turns it into I without data
  always_comb begin
    srsp_next = head_srsp;
    if (state == ST_DATA) begin
      srsp_next = current;
      if (data_bad) begin
        srsp_next.kept_s = '0;
        srsp_next.datamask = '0;
        srsp_next.wbpend = '0;
        srsp_next.recorded = 1'b1;
        srsp_next.slot = '0;
      end
    end
    ack_next.agent = BKH_AGENT_W'(AGENT);
    ack_next.txn = BKH_TXN_W'(flit.id);
    ack_next.mask = flit.mask;
    ack_next.recorded = head_error;
  end

  always_comb begin
    hold_done = 1'b0;
    srsp_push = 1'b0;
    ack_push  = 1'b0;
    case (state)
      ST_HEAD: begin
        if (!is_snoop) begin
          ack_push  = hold_valid && ack_room;
          hold_done = ack_room;
        end else begin
          srsp_push = alloc_valid && alloc_ready && !has_data;
          hold_done = alloc_ready && !has_data;
        end
      end
      ST_DATA: begin
        hold_done = data_bad ? srsp_room : write_ready;
        srsp_push = hold_valid && (data_bad ? srsp_room : (write_ready && final_flit));
      end
      default: hold_done = 1'b1;
    endcase
  end

  // A record closes only once its acknowledge has been handed to the tables, one cycle
  // after the handshake. A reuse of the id then reaches the tables after the acknowledge has
  // read its entry, never before.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_seen <= 1'b0;
    end else begin
      ack_seen <= ack_valid && ack_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (ack_valid && ack_ready) begin
      ack_seen_txn  <= ack.txn;
      ack_seen_mask <= ack.mask;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_HEAD;
    end else if (hold_valid) begin
      case (state)
        ST_HEAD: begin
          if (alloc_valid && alloc_ready && has_data) state <= ST_DATA;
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
    if (alloc_valid && alloc_ready && has_data) begin
      first <= flit_header;
      current <= head_srsp;
      current.slot <= alloc_slot;
      remaining <= flit.datamask;
      half <= 1'b0;
    end else if (state == ST_DATA && write_valid && write_ready) begin
      if (half) remaining[sector] <= 1'b0;
      half <= !half;
    end
  end

  // slots of a response cut short go back to the free list
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid <= 1'b0;
    end else if (hold_valid && state == ST_DATA && data_bad && srsp_room) begin
      free_valid <= 1'b1;
    end else if (free_ready) begin
      free_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (hold_valid && state == ST_DATA && data_bad && srsp_room) begin
      free_mask <= current.datamask;
      free_slot <= current.slot;
    end
  end

  // one place for every snoop the agent can have outstanding
  bk_fifo #(
      .T    (bkh_srsp_t),
      .DEPTH(BKH_SNOOPS_OUT)
  ) u_srsp_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (srsp_push),
      .in_ready (srsp_room),
      .in_data  (srsp_next),
      .out_valid(srsp_valid),
      .out_ready(srsp_ready),
      .out_data (srsp),
      /* verilator lint_off PINCONNECTEMPTY */
      .level    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  bk_fifo #(
      .T    (bkh_ack_t),
      .DEPTH(2)
  ) u_ack_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ack_push),
      .in_ready (ack_room),
      .in_data  (ack_next),
      .out_valid(ack_valid),
      .out_ready(ack_ready),
      .out_data (ack),
      /* verilator lint_off PINCONNECTEMPTY */
      .level    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // one error a message: at its header, else at its first bad data flit
  always_comb begin
    err_new  = 1'b0;
    err_code = head_code;
    if (hold_valid && state == ST_HEAD) begin
      err_new = head_error && (hold_done || (alloc_valid && alloc_ready));
    end else if (hold_valid && state == ST_DATA) begin
      err_new  = hold_done && data_bad && !current.recorded;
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
      err.code  <= err_code;
      err.agent <= BKH_AGENT_W'(AGENT);
      err.addr  <= '0;
    end
  end

`ifndef SYNTHESIS
  a_ready_low_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) !enable |-> !agt_srsp_ready);
  a_srsp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      srsp_valid && !srsp_ready |=> srsp_valid && $stable(
      srsp
  ));
  a_ack_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ack_valid && !ack_ready |=> ack_valid && $stable(
      ack
  ));
  a_srsp_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) srsp_push |-> srsp_room);
  a_data_has_sectors :
  assert property (@(posedge clk) disable iff (!rst_n) state == ST_DATA |-> remaining != '0);
  a_ack_seen_handed :
  assert property (@(posedge clk) disable iff (!rst_n) ack_seen |-> $past(ack_valid && ack_ready));
  a_data_in_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      srsp_push |-> (srsp_next.datamask & ~srsp_next.mask) == '0);
`endif

endmodule
