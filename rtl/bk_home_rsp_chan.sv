module bk_home_rsp_chan
  import bk_home_pkg::*;
#(
    parameter type rsp_flit_t = bk_home_rsp_flit_t
) (
    input logic clk,
    input logic rst_n,

    input  logic       grant_valid,
    input  bkh_grant_t grant,
    output logic       grant_ready,

    // sector reads, data the cycle after the handshake
    output logic                       read_valid,
    output logic [     BKH_SLOT_W-1:0] read_slot,
    input  logic                       read_ready,
    input  logic [BKH_SECTOR_BITS-1:0] read_data,

    output logic      rsp_valid,
    output rsp_flit_t rsp,
    input  logic      rsp_ready,

    output logic            grant_done_valid,
    output bkh_grant_done_t grant_done,

    // a queue place given back, a pulse
    output logic data_freed,
    output logic short_freed
);

  localparam int unsigned HALF_BITS = BKH_SECTOR_BITS / 2;

  logic                                                    to_data;
  logic                                                    data_push;
  logic                                                    data_room;
  logic                                                    data_waiting;
  bkh_grant_t                                              data_head;
  logic                                                    data_pop;
  logic                                                    short_push;
  logic                                                    short_room;
  logic                                                    short_waiting;
  bkh_grant_t                                              short_head;
  logic                                                    short_pop;

  // the data message at the head of its queue is read and sent from there
  logic                                                    started;
  logic              [    BKH_SECTORS-1:0]                 read_left;
  logic              [    BKH_SECTORS-1:0]                 to_read;
  logic              [    BKH_SECTORS-1:0]                 read_mask;
  logic              [    BKH_SECTORS-1:0][BKH_SLOT_W-1:0] read_slots;
  logic                                                    read_head_valid;
  logic              [                1:0]                 read_sector;
  logic              [                1:0]                 final_sector;
  logic                                                    read_fire;
  logic                                                    pending;
  logic              [                1:0]                 pending_sector;
  logic                                                    pending_final;

  // sector held for its second flit, or for both while the channel waits
  logic                                                    buffer_valid;
  logic                                                    buffer_half;
  logic              [                1:0]                 buffer_sector;
  logic              [BKH_SECTOR_BITS-1:0]                 buffer_data;

  logic                                                    data_flit_valid;
  logic              [                1:0]                 flit_sector;
  logic                                                    flit_half;
  logic              [      HALF_BITS-1:0]                 flit_data;
  logic                                                    data_fire;
  logic                                                    sending_data;
  logic                                                    prefer_short;
  logic                                                    pick_short;
  logic                                                    locked;
  logic                                                    locked_short;
  logic                                                    unused_fields;
  bk_home_rsp_flit_t                                       flit;
  logic                                                    short_fire;

  // data grants and one-flit messages queue apart
  assign to_data = (grant.op == BKH_RSP_GRANT) && (grant.datamask != '0);
  assign data_push = grant_valid && to_data && data_room;
  assign short_push = grant_valid && !to_data && short_room;
  assign grant_ready = to_data ? data_room : short_room;

  bk_fifo #(
      .T    (bkh_grant_t),
      .DEPTH(BKH_RSP_DATA_DEPTH)
  ) u_data_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (data_push),
      .in_ready (data_room),
      .in_data  (grant),
      .out_valid(data_waiting),
      .out_ready(data_pop),
      .out_data (data_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .level    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  bk_fifo #(
      .T    (bkh_grant_t),
      .DEPTH(BKH_RSP_SHORT_DEPTH)
  ) u_short_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (short_push),
      .in_ready (short_room),
      .in_data  (grant),
      .out_valid(short_waiting),
      .out_ready(short_pop),
      .out_data (short_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .level    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // lowest sector still to read, and the last sector of the message
  always_comb begin
    read_sector  = 2'd0;
    final_sector = 2'd0;
    for (int sector = BKH_SECTORS - 1; sector >= 0; sector--) begin
      if (to_read[sector]) read_sector = 2'(sector);
    end
    for (int sector = 0; sector < BKH_SECTORS; sector++) begin
      if (data_head.datamask[sector]) final_sector = 2'(sector);
    end
  end

  // a read is issued only when the buffer is free by the time its data returns
  // A grant that arrives at an empty queue is read in the cycle it arrives, which saves a
  // cycle on the path from an R beat to its grant flit.
  assign read_mask = data_waiting ? data_head.datamask : grant.datamask;
  assign read_slots = data_waiting ? data_head.slot : grant.slot;
  assign read_head_valid = data_waiting || data_push;
  assign to_read = started ? read_left : read_mask;
  assign read_valid = read_head_valid && (to_read != '0) && !pending
      && (!buffer_valid || (buffer_half && data_fire));
  assign read_slot = read_slots[read_sector];
  assign read_fire = read_valid && read_ready;
  assign data_pop = data_fire && flit_half && (flit_sector == final_sector);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started <= 1'b0;
      pending <= 1'b0;
      buffer_valid <= 1'b0;
    end else begin
      if (data_pop) started <= 1'b0;
      else if (read_fire) started <= 1'b1;
      pending <= read_fire;

      // the returned sector goes out at once and the rest waits in the buffer
      if (pending) buffer_valid <= 1'b1;
      else if (data_fire && buffer_half) buffer_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (read_fire) begin
      read_left <= to_read & ~(BKH_SECTORS'(1) << read_sector);
      pending_sector <= read_sector;
      pending_final <= (to_read & ~(BKH_SECTORS'(1) << read_sector)) == '0;
    end
    if (pending) begin
      buffer_data   <= read_data;
      buffer_sector <= pending_sector;
      buffer_half   <= data_fire;
    end else if (data_fire) begin
      buffer_half <= 1'b1;
    end
  end

  assign data_flit_valid = pending || buffer_valid;
  assign flit_sector = pending ? pending_sector : buffer_sector;
  assign flit_half = pending ? 1'b0 : buffer_half;
  assign flit_data = pending ? read_data[HALF_BITS-1:0]
                             : (buffer_half ? buffer_data[BKH_SECTOR_BITS-1:HALF_BITS]
                                            : buffer_data[HALF_BITS-1:0]);

  // messages take turns at their boundaries, a data message runs to its last flit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sending_data <= 1'b0;
      prefer_short <= 1'b0;
      locked <= 1'b0;
      locked_short <= 1'b0;
    end else begin
      locked <= rsp_valid && !rsp_ready;
      locked_short <= pick_short;
      if (data_fire) sending_data <= !(flit_half && flit_sector == final_sector);
      if (short_fire) prefer_short <= 1'b0;
      else if (data_fire && !sending_data) prefer_short <= 1'b1;
    end
  end

  // a flit that waits is kept until taken
  assign pick_short = locked ? locked_short
                             : !sending_data && short_waiting && (prefer_short || !data_flit_valid);
  assign rsp_valid = pick_short || data_flit_valid;
  assign short_fire = pick_short && rsp_ready;
  assign data_fire = !pick_short && data_flit_valid && rsp_ready;
  assign short_pop = short_fire;
  assign data_freed = data_pop;
  assign short_freed = short_pop;

  always_comb begin
    flit = '0;
    if (pick_short) begin
      flit.agent = short_head.agent;
      flit.op = short_head.op;
      flit.txn = short_head.txn;
      flit.granted = short_head.granted;
      flit.excl = short_head.excl;
      flit.datamask = '0;
      flit.status = short_head.status;
      flit.last = 1'b1;
    end else begin
      flit.agent = data_head.agent;
      flit.op = data_head.op;
      flit.txn = data_head.txn;
      flit.granted = data_head.granted;
      flit.excl = data_head.excl;
      flit.datamask = data_head.datamask;
      flit.status = data_head.status;
      flit.sector = flit_sector;
      flit.half = flit_half;
      flit.last = flit_half && (flit_sector == final_sector);
      flit.data = flit_data;
    end
  end

  // the flit type may be the cache's own, with the same layout
  assign rsp = rsp_flit_t'(flit);

  // one-flit messages carry no data
  assign unused_fields = ^{short_head.datamask, short_head.slot, short_head.entry};

  // the slots of a grant may be freed once its last sector has been read
  assign grant_done_valid = pending && pending_final;
  assign grant_done.entry = data_head.entry;
  assign grant_done.datamask = data_head.datamask;

`ifndef SYNTHESIS
  a_rsp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && !rsp_ready |=> rsp_valid && $stable(
      rsp
  ));
  a_buffer_free_at_return :
  assert property (@(posedge clk) disable iff (!rst_n) pending |-> !buffer_valid);
  a_data_grant_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid && to_data |-> grant.status == BKH_OK && (grant.datamask & ~grant.granted) == '0);
  a_excl_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid |-> (grant.excl & ~grant.granted) == '0);
  a_read_in_message :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> read_mask[read_sector]);
  a_started_on_head :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> data_waiting);
  a_flits_of_head :
  assert property (@(posedge clk) disable iff (!rst_n) data_flit_valid |-> data_waiting);
`endif

endmodule
