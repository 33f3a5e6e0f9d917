module bk_host_rsp
  import bk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable,

    input  logic          hrsp_valid,
    input  bk_hrsp_flit_t hrsp,
    output logic          hrsp_ready,

    // granted sectors into the fill path
    output logic     hfill_valid,
    output bk_fill_t hfill,
    input  logic     hfill_ready,

    output logic        wback_valid,
    output bk_wb_done_t wback,

    // flip grants, release acknowledges and the acknowledges the agent owes for them
    input  logic        flip_sent_valid,
    input  bk_own_req_t flip_sent,
    output logic        flp_grant_valid,
    output bk_ack_t     flp_grant,
    output logic        fack_valid,
    output bk_ack_t     fack,
    input  logic        fack_ready,

    output logic    err_valid,
    output bk_err_t err,
    input  logic    err_taken
);

  localparam int unsigned FLIP_LINES = 16;
  localparam int unsigned FILL_DEPTH = 2;
  localparam int unsigned FACK_DEPTH = 2;

  typedef struct packed {
    bk_hrsp_op_e           op;
    logic [BK_TXN_W-1:0]   txn;
    logic [BK_SECTORS-1:0] granted;
    logic [BK_SECTORS-1:0] excl;
    logic [BK_SECTORS-1:0] datamask;
    bk_status_e            status;
  } header_t;

  function automatic logic [1:0] lowest(input logic [BK_SECTORS-1:0] mask);
    logic [1:0] result;
    result = '0;
    for (int s = BK_SECTORS - 1; s >= 0; s--) begin
      if (mask[s]) result = 2'(s);
    end
    return result;
  endfunction

  // message in progress
  logic                                            msg_open;
  header_t                                         msg_header;
  logic                                            msg_discard;
  logic       [    BK_SECTORS-1:0]                 msg_left;
  logic                                            msg_half;
  logic                                            dropping;
  logic       [  BK_FLIT_BITS-1:0]                 half_data;

  // sectors granted without data, handed out one a cycle
  logic       [    BK_SECTORS-1:0]                 walk_left;
  logic       [     BK_MSHR_W-1:0]                 walk_txn;
  logic       [    BK_SECTORS-1:0]                 walk_excl;
  bk_status_e                                      walk_status;
  logic       [               1:0]                 walk_sector;
  logic                                            walk_push;

  // flip transactions
  logic       [    FLIP_LINES-1:0][BK_SECTORS-1:0] flip_open;
  logic       [    FLIP_LINES-1:0]                 release_open;
  logic       [BK_PAGE_LINE_W-1:0]                 flip_page;

  header_t                                         header;
  logic                                            first;
  logic                                            has_data;
  logic       [               1:0]                 expect_sector;
  logic                                            expect_half;
  logic                                            expect_last;
  logic                                            sequence_ok;
  logic                                            flip_txn;
  logic       [               3:0]                 flip_index;
  logic                                            flip_in_range;
  logic       [    BK_SECTORS-1:0]                 flip_outstanding;
  logic                                            fire;
  logic                                            err_free;
  logic                                            fill_room;
  logic                                            fack_room;
  logic                                            wb_ack;

  logic                                            data_push;
  logic                                            fill_push;
  bk_fill_t                                        fill_in;
  logic                                            fack_push;
  bk_ack_t                                         fack_in;
  bk_fill_t                                        fill_entry;
  logic                                            raise;
  bk_err_t                                         raise_err;
  logic                                            open_next;
  logic                                            drop_next;

  // the agent field is not checked, and only the op of a flip request matters
  logic                                            unused_fields;
  assign unused_fields = ^{hrsp.agent, flip_sent.nodata};

  // expected shape of the flit
  always_comb begin
    header.op = hrsp.op;
    header.txn = hrsp.txn;
    header.granted = hrsp.granted;
    header.excl = hrsp.excl;
    header.datamask = hrsp.datamask;
    header.status = hrsp.status;

    first = !msg_open && !dropping;
    has_data = (hrsp.op == BK_HRSP_GRANT) && (hrsp.status == BK_STATUS_OK) && (hrsp.datamask != '0);
    if (first) begin
      expect_sector = has_data ? lowest(hrsp.datamask) : 2'd0;
      expect_half   = 1'b0;
      expect_last   = !has_data;
      sequence_ok   = 1'b1;
    end else begin
      expect_sector = lowest(msg_left);
      expect_half   = msg_half;
      expect_last   = msg_half && $onehot(msg_left);
      sequence_ok   = header == msg_header;
    end
    sequence_ok = sequence_ok && (hrsp.sector == expect_sector) && (hrsp.half == expect_half) &&
        (hrsp.last == expect_last);
  end

  // flip transaction lookup
  assign flip_txn = hrsp.txn >= BK_TXN_FLIP_BASE;
  assign flip_in_range = hrsp.txn < BK_TXN_FLIP_BASE + BK_TXN_W'(FLIP_LINES);
  assign flip_index = hrsp.txn[3:0];
  assign flip_outstanding = flip_in_range ? flip_open[flip_index] : '0;

  // flow control
  assign err_free = !err_valid || err_taken;
  assign hrsp_ready = enable && err_free && !(first && walk_left != '0) && !(hrsp.half && !fill_room) &&
      !(first && flip_txn && !fack_room);
  assign fire = hrsp_valid && hrsp_ready;

  // per-flit action
  always_comb begin
    data_push = 1'b0;
    fill_in = '0;
    fack_push = 1'b0;
    fack_in = '0;
    raise = 1'b0;
    raise_err = '0;
    open_next = msg_open;
    drop_next = dropping;

    fill_in.txn = BK_MSHR_W'(msg_header.txn);
    fill_in.sector = hrsp.sector;
    fill_in.has_data = 1'b1;
    fill_in.excl = msg_header.excl[hrsp.sector];
    fill_in.status = BK_STATUS_OK;
    fill_in.last = hrsp.last && (walk_left == '0);
    fill_in.data = {hrsp.data, half_data};
    fack_in.txn = hrsp.txn;
    fack_in.mask = hrsp.granted;
    fack_in.status = hrsp.status;

    if (fire) begin
      if (dropping) begin
        drop_next = !hrsp.last;
      end else if (!sequence_ok) begin
        // sectors that completed before the faulty flit have gone to the fill path already and stay there
        raise = 1'b1;
        raise_err.code = BK_ERR_FLIT_COUNT;
        open_next = 1'b0;
        drop_next = !hrsp.last;
      end else if (first) begin
        open_next = has_data;
        if (hrsp.op == BK_HRSP_GRANT && flip_txn) begin
          if (flip_outstanding == '0) begin
            raise = 1'b1;
            raise_err.code = BK_ERR_GRANT_IDLE;
            open_next = 1'b0;
            drop_next = has_data;
          end else if (hrsp.granted == '0 || (hrsp.granted & ~flip_outstanding) != '0) begin
            raise = 1'b1;
            raise_err.code = BK_ERR_GRANT_SECTOR;
            raise_err.addr = {flip_page, flip_index, 8'h00};
            open_next = 1'b0;
            drop_next = has_data;
          end else begin
            fack_push = 1'b1;
            if (hrsp.status == BK_STATUS_ERR) begin
              raise = 1'b1;
              raise_err.code = BK_ERR_GRANT_STATUS;
              raise_err.addr = {flip_page, flip_index, 8'h00};
            end
          end
        end else if (hrsp.op == BK_HRSP_WB_ACK && flip_txn &&
                     !(flip_in_range && release_open[flip_index])) begin
          raise = 1'b1;
          raise_err.code = BK_ERR_WB_ACK;
        end
      end else if (hrsp.half) begin
        data_push = !msg_discard && msg_header.granted[hrsp.sector];
        open_next = !hrsp.last;
      end
    end
  end

  // message state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msg_open <= 1'b0;
      dropping <= 1'b0;
      msg_left <= '0;
      msg_half <= 1'b0;
      msg_discard <= 1'b0;
      walk_left <= '0;
    end else begin
      msg_open <= open_next;
      dropping <= drop_next;
      if (fire && first && sequence_ok) begin
        msg_left <= hrsp.datamask;
        msg_half <= 1'b1;
        msg_discard <= flip_txn;
        if (hrsp.op == BK_HRSP_GRANT && !flip_txn) begin
          walk_left <= (hrsp.status == BK_STATUS_OK) ? hrsp.granted & ~hrsp.datamask : hrsp.granted;
        end
      end else begin
        if (fire && msg_open && sequence_ok) begin
          msg_half <= !hrsp.half;
          if (hrsp.half) msg_left[hrsp.sector] <= 1'b0;
        end
        if (walk_push) walk_left[walk_sector] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fire && first) begin
      msg_header <= header;
      walk_txn <= BK_MSHR_W'(hrsp.txn);
      walk_excl <= hrsp.excl;
      walk_status <= hrsp.status;
    end
    if (fire && !hrsp.half) half_data <= hrsp.data;
  end

  // fill records, data sectors ahead of the walk
  assign walk_sector = lowest(walk_left);
  assign walk_push   = (walk_left != '0) && !data_push && fill_room;
  assign fill_push   = data_push || walk_push;

  always_comb begin
    fill_entry = fill_in;
    if (!data_push) begin
      fill_entry.txn = walk_txn;
      fill_entry.sector = walk_sector;
      fill_entry.has_data = 1'b0;
      fill_entry.excl = (walk_status == BK_STATUS_OK) && walk_excl[walk_sector];
      fill_entry.status = walk_status;
      fill_entry.last = $onehot(walk_left) && !msg_open;
      fill_entry.data = '0;
    end
  end

  bk_fifo #(
      .T    (bk_fill_t),
      .DEPTH(FILL_DEPTH)
  ) u_fill (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fill_push),
      .in_ready (fill_room),
      .in_data  (fill_entry),
      .out_valid(hfill_valid),
      .out_ready(hfill_ready),
      .out_data (hfill),
      // the ready flag is enough here
      /* verilator lint_off PINCONNECTEMPTY */
      .level    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // acknowledges owed for flip grants
  bk_fifo #(
      .T    (bk_ack_t),
      .DEPTH(FACK_DEPTH)
  ) u_fack (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fack_push),
      .in_ready (fack_room),
      .in_data  (fack_in),
      .out_valid(fack_valid),
      .out_ready(fack_ready),
      .out_data (fack),
      /* verilator lint_off PINCONNECTEMPTY */
      .level    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // flip bookkeeping
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flip_open <= '0;
      release_open <= '0;
    end else begin
      if (flip_sent_valid) begin
        if (flip_sent.op == BK_HREQ_UPGRADE) flip_open[flip_sent.txn[3:0]] <= flip_sent.mask;
        else release_open[flip_sent.txn[3:0]] <= 1'b1;
      end
      if (fack_push) flip_open[flip_index] <= flip_open[flip_index] & ~hrsp.granted;
      if (fire && first && sequence_ok && hrsp.op == BK_HRSP_WB_ACK && flip_txn && flip_in_range) begin
        release_open[flip_index] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (flip_sent_valid) flip_page <= flip_sent.line[BK_LINE_W-1:4];
  end

  // write-back acknowledges and flip grants
  assign wb_ack = fire && first && sequence_ok && hrsp.op == BK_HRSP_WB_ACK;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wback_valid <= 1'b0;
      flp_grant_valid <= 1'b0;
    end else begin
      wback_valid <= wb_ack && !flip_txn;
      flp_grant_valid <= fack_push || (wb_ack && flip_txn && !raise);
    end
  end

  always_ff @(posedge clk) begin
    wback.txn <= BK_TRACKER_W'(hrsp.txn);
    wback.status <= BK_STATUS_OK;
    flp_grant.txn <= hrsp.txn;
    flp_grant.mask <= fack_push ? hrsp.granted : '1;
    flp_grant.status <= fack_push ? hrsp.status : BK_STATUS_OK;
  end

  // error register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) err_valid <= 1'b0;
    else if (raise) err_valid <= 1'b1;
    else if (err_taken) err_valid <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (raise) err <= raise_err;
  end

`ifndef SYNTHESIS
  a_fill_room :
  assert property (@(posedge clk) disable iff (!rst_n) data_push |-> fill_room);
  a_fack_room :
  assert property (@(posedge clk) disable iff (!rst_n) fack_push |-> fack_room);
  a_raise_free :
  assert property (@(posedge clk) disable iff (!rst_n) raise |-> err_free);
  a_walk_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) fire && first |-> walk_left == '0);
  a_not_open_and_dropping :
  assert property (@(posedge clk) disable iff (!rst_n) !(msg_open && dropping));
  a_open_has_left :
  assert property (@(posedge clk) disable iff (!rst_n) msg_open |-> msg_left != '0);
  a_idle_without_enable :
  assert property (@(posedge clk) disable iff (!rst_n) !enable |-> !hrsp_ready);
`endif

endmodule
