module bk_mshr_fill
  import bk_pkg::*;
#(
    parameter int unsigned INDEX_W = 7
) (
    input logic clk,
    input logic rst_n,

    // sector data arriving
    input  logic     hfill_valid,
    input  bk_fill_t hfill,
    output logic     hfill_ready,
    input  logic     mfill_valid,
    input  bk_fill_t mfill,
    output logic     mfill_ready,

    // the fill at the head and its check against the entry
    output logic [BK_MSHR_W-1:0] head_txn,
    output logic [          1:0] head_sector,
    output logic                 head_error,
    output logic                 head_host,
    output logic                 head_last,
    input  logic                 head_ok,
    output logic                 head_move,
    output logic                 head_drop,

    // an error fill taken up again from its entry
    input  logic               retry_valid,
    input  logic [INDEX_W-1:0] retry_index,
    input  logic [        1:0] retry_sector,
    output logic               retry_load,

    // entries of the head and of the retried fill, looked up side by side
    input logic                       head_pipe,
    input logic       [ BK_SET_W-1:0] head_set,
    input logic       [ BK_WAY_W-1:0] head_way,
    input logic       [BK_LINE_W-1:0] head_line,
    input logic                       head_device,
    input logic                       head_has_target,
    input bk_target_t                 head_target,
    input logic                       retry_pipe,
    input logic       [ BK_SET_W-1:0] retry_set,
    input logic       [ BK_WAY_W-1:0] retry_way,
    input logic       [BK_LINE_W-1:0] retry_line,
    input logic                       retry_device,
    input logic                       retry_has_target,
    input bk_target_t                 retry_target,

    // booking and fill pass
    output logic                        fill_book_valid,
    output bk_fill_book_t               fill_book,
    input  logic                        fill_book_ready,
    input  logic                        fill_ret_ok,
    output logic                        fill_valid,
    output bk_fill_cmd_t                fill_cmd,
    output logic                        bounced,
    output logic          [INDEX_W-1:0] bounce_index,
    output logic          [        1:0] bounce_sector,

    // fill pass in f+11, a cycle before its install
    output logic                      pass_valid,
    output logic      [  INDEX_W-1:0] pass_index,
    output logic                      pass_pipe,
    output logic      [ BK_SET_W-1:0] pass_set,
    output logic      [ BK_WAY_W-1:0] pass_way,
    output logic      [BK_LINE_W-1:0] pass_line,
    output logic      [          1:0] pass_sector,
    output bk_state_e                 pass_state,
    output logic                      pass_deferred,
    output logic                      pass_host,
    output logic                      pass_visible,
    output logic                      pass_released,

    // device fills in flight from the head to the pass, and the early release of their entries
    output logic                      fit_valid[BK_FILL_FLIGHT],
    output logic      [BK_LINE_W-1:0] fit_line [BK_FILL_FLIGHT],
    output logic      [  INDEX_W-1:0] book_index,
    output logic      [          1:0] book_sector,
    input  logic                      book_idle,
    output logic                      early_release
);

  localparam int unsigned FILL_STAGES = BK_FILL_WR_OFS - 1;

  typedef logic [INDEX_W-1:0] index_t;

  // fill inputs
  logic host_head_valid;
  bk_fill_t host_head;
  logic host_pop;
  logic mem_head_valid;
  bk_fill_t mem_head;
  logic mem_pop;
  logic mem_bypass;

  bk_fifo #(
      .T    (bk_fill_t),
      .DEPTH(2)
  ) u_host_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (hfill_valid),
      .in_ready (hfill_ready),
      .in_data  (hfill),
      .out_valid(host_head_valid),
      .out_ready(host_pop),
      .out_data (host_head),
      // the level is not needed, in_ready already tells whether a fill fits
      /* verilator lint_off PINCONNECTEMPTY */
      .level    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  bk_fifo #(
      .T    (bk_fill_t),
      .DEPTH(2)
  ) u_mem_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mfill_valid && !mem_bypass),
      .in_ready (mfill_ready),
      .in_data  (mfill),
      .out_valid(mem_head_valid),
      .out_ready(mem_pop),
      .out_data (mem_head),
      // the level is not needed, in_ready already tells whether a fill fits
      /* verilator lint_off PINCONNECTEMPTY */
      .level    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // the two sources take turns into a head register, so that the entry lookup starts from flops
  logic turn_mem;
  logic take_mem;
  logic head_load;
  logic head_valid;
  bk_fill_t head;

  // a memory fill goes straight to a free head when its queue is empty, which keeps a cycle off every
  // device miss; the queue is empty then, so mfill_ready does not depend on the bypass
  logic mem_ready;
  bk_fill_t mem_next;

  assign mem_ready  = mem_head_valid || mfill_valid;
  assign mem_next   = mem_head_valid ? mem_head : mfill;
  assign take_mem   = mem_ready && (!host_head_valid || turn_mem);
  assign head_load  = (host_head_valid || mem_ready) && (!head_valid || head_move || head_drop);
  assign host_pop   = head_load && !take_mem;
  assign mem_pop    = head_load && take_mem && mem_head_valid;
  assign mem_bypass = head_load && take_mem && !mem_head_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
      head_host  <= 1'b0;
    end else if (head_load) begin
      head_valid <= 1'b1;
      head_host  <= !take_mem;
    end else if (head_move || head_drop) begin
      head_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (head_load) head <= take_mem ? mem_next : host_head;
  end

  assign head_txn = head.txn;
  assign head_sector = head.sector;
  assign head_error = head.status == BK_STATUS_ERR;
  assign head_last = head.last;

  // A device fill is seen by the tag pipes from the head register on, so that no merge reaches its entry
  // after the booking releases it. Error fills keep their entry and are never seen.
  logic head_visible;

  assign head_visible = head_valid && head_ok && !head_host && !head_error;

  // fill pass waiting for its booking
  logic book_valid;
  // the last flag is only needed at the head, for the error count
  /* verilator lint_off UNUSEDSIGNAL */
  bk_fill_t book_fill;
  /* verilator lint_on UNUSEDSIGNAL */
  logic book_pipe;
  logic [BK_SET_W-1:0] book_set;
  logic [BK_WAY_W-1:0] book_way;
  logic [BK_LINE_W-1:0] book_line;
  logic book_device;
  logic book_has_target;
  bk_target_t book_target_raw;
  bk_target_t book_target;
  logic book_error;
  logic book_store;
  logic booked;
  logic book_complete;
  logic retry_turn;
  bk_fill_t retry_fill;
  logic book_visible;

  assign book_error = book_fill.status == BK_STATUS_ERR;
  // a sector without a primary carries no target, so the raw copy of its unused entry slot is masked here
  assign book_target = book_has_target ? book_target_raw : '0;
  assign book_store = book_target.eng_op != BK_OP_READ;
  assign book_complete = book_has_target && fill_ret_ok;

  // an error fill whose port has no return credit goes back to its entry and is tried again later,
  // because the sector stays invalid and a deferred primary could not hit it
  assign booked = book_valid && fill_book_ready && !(book_error && book_has_target && !fill_ret_ok);
  assign bounced = book_valid && fill_book_ready && book_error && book_has_target && !fill_ret_ok;
  assign bounce_index = index_t'(book_fill.txn);
  assign bounce_sector = book_fill.sector;

  // retried error fills and new fills take turns, and the turn leaves out the head check, which is a long
  // lookup of its own
  assign retry_load = retry_valid && !book_valid && (retry_turn || !head_valid);
  assign head_move = head_valid && head_ok && (!book_valid || booked) && !retry_load;
  assign head_drop = head_valid && !head_ok;

  always_comb begin
    retry_fill = '0;
    retry_fill.txn = BK_MSHR_W'(retry_index);
    retry_fill.sector = retry_sector;
    retry_fill.status = BK_STATUS_ERR;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_mem     <= 1'b0;
      retry_turn   <= 1'b0;
      book_valid   <= 1'b0;
      book_visible <= 1'b0;
    end else begin
      if (head_load) turn_mem <= !take_mem;
      if (retry_load) retry_turn <= 1'b0;
      else if (head_move) retry_turn <= 1'b1;
      if (head_move || retry_load) begin
        book_valid   <= 1'b1;
        book_visible <= !retry_load && head_visible;
      end else if (booked || bounced) begin
        book_valid   <= 1'b0;
        book_visible <= 1'b0;
      end
    end
  end

  // the data is taken whenever the register is free, so that the wide enable does not wait for the entry
  // lookup of the head check, and book_valid says whether it holds a fill
  always_ff @(posedge clk) begin
    if (!book_valid || fill_book_ready) begin
      book_fill <= retry_load ? retry_fill : head;
      if (retry_load) begin
        book_pipe <= retry_pipe;
        book_set <= retry_set;
        book_way <= retry_way;
        book_line <= retry_line;
        book_device <= retry_device;
        book_has_target <= retry_has_target;
        book_target_raw <= retry_target;
      end else begin
        book_pipe <= head_pipe;
        book_set <= head_set;
        book_way <= head_way;
        book_line <= head_line;
        book_device <= head_device;
        book_has_target <= head_has_target;
        book_target_raw <= head_target;
      end
    end
  end

  // The slots of the next offer are decoded from the fill being loaded and registered with its valid,
  // so that the arbiter checks its candidates against registers.
  logic                        next_has_target;
  logic       [           1:0] next_port;
  bk_eng_op_e                  next_op;
  logic                        next_read;
  logic                        next_store;
  logic       [           1:0] next_sector;
  logic       [BK_SECTORS-1:0] offer_read;
  logic       [  BK_PORTS-1:0] offer_sdb;
  logic       [  BK_PORTS-1:0] offer_ret;

  always_comb begin
    next_has_target = retry_load ? retry_has_target : head_has_target;
    next_port = retry_load ? retry_target.port : head_target.port;
    next_op = retry_load ? retry_target.eng_op : head_target.eng_op;
    next_sector = retry_load ? retry_sector : head.sector;
    next_store = next_has_target && (next_op != BK_OP_READ);
    next_read = next_store && !retry_load && (head.status != BK_STATUS_ERR) && !head.has_data;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_read <= '0;
      offer_sdb  <= '0;
      offer_ret  <= '0;
    end else if (!book_valid || fill_book_ready) begin
      offer_read <= '0;
      offer_sdb  <= '0;
      offer_ret  <= '0;
      if (head_move || retry_load) begin
        offer_read[next_sector] <= next_read;
        offer_sdb[next_port] <= next_store;
        offer_ret[next_port] <= next_has_target;
      end
    end
  end

  // booking and the command to the data unit in the same cycle
  always_comb begin
    fill_book_valid = book_valid;
    fill_book.offer_read = offer_read;
    fill_book.offer_sdb = offer_sdb;
    fill_book.offer_ret = offer_ret;
    fill_book.bank = book_fill.sector;
    fill_book.need_ret = book_has_target;
    fill_book.need_sdb = book_has_target && book_store;
    fill_book.need_read = book_has_target && book_store && !book_error && !book_fill.has_data;
    fill_book.target = book_target;

    fill_valid = booked;
    fill_cmd.set = book_set;
    fill_cmd.way = book_way;
    fill_cmd.sector = book_fill.sector;
    fill_cmd.has_data = book_fill.has_data;
    fill_cmd.complete = book_complete;
    fill_cmd.ret = book_complete;
    fill_cmd.status = book_fill.status;
    fill_cmd.target = book_target;
    fill_cmd.data = book_fill.data;
  end

  // fill pass in flight until its install, in the cycle of its bank write
  typedef struct packed {
    index_t               index;
    logic                 pipe;
    logic [BK_SET_W-1:0]  set;
    logic [BK_WAY_W-1:0]  way;
    logic [BK_LINE_W-1:0] line;
    logic [1:0]           sector;
    bk_state_e            state;
    logic                 deferred;
    logic                 host;
    logic                 visible;
    logic                 released;
  } pass_t;

  pass_t pass_new;
  logic [FILL_STAGES:1] stage_valid;
  pass_t stage[1:FILL_STAGES];

  always_comb begin
    pass_new.index = index_t'(book_fill.txn);
    pass_new.pipe = book_pipe;
    pass_new.set = book_set;
    pass_new.way = book_way;
    pass_new.line = book_line;
    pass_new.sector = book_fill.sector;
    pass_new.deferred = book_has_target && !book_complete;
    pass_new.host = !book_device;
    pass_new.visible = book_visible;
    pass_new.released = early_release;
    if (book_error) pass_new.state = BK_I;
    else if (book_complete && book_store) pass_new.state = BK_M;
    else if (book_fill.excl) pass_new.state = BK_E;
    else pass_new.state = BK_S;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[FILL_STAGES-1:1], booked};
    end
  end

  always_ff @(posedge clk) begin
    if (booked) stage[1] <= pass_new;
    for (int k = 2; k <= FILL_STAGES; k++) begin
      if (stage_valid[k-1]) stage[k] <= stage[k-1];
    end
  end

  assign pass_valid = stage_valid[FILL_STAGES];
  assign pass_index = stage[FILL_STAGES].index;
  assign pass_pipe = stage[FILL_STAGES].pipe;
  assign pass_set = stage[FILL_STAGES].set;
  assign pass_way = stage[FILL_STAGES].way;
  assign pass_line = stage[FILL_STAGES].line;
  assign pass_sector = stage[FILL_STAGES].sector;
  assign pass_state = stage[FILL_STAGES].state;
  assign pass_deferred = stage[FILL_STAGES].deferred;
  assign pass_host = stage[FILL_STAGES].host;
  assign pass_visible = stage[FILL_STAGES].visible;
  assign pass_released = stage[FILL_STAGES].released;

  // early release of a seen fill whose primary completes in the pass and whose entry has nothing else
  assign book_index = index_t'(book_fill.txn);
  assign book_sector = book_fill.sector;
  assign early_release = booked && book_visible && (book_complete || !book_has_target) && book_idle;

  // lines in flight, the head first
  always_comb begin
    fit_valid[0] = head_visible;
    fit_line[0]  = head_line;
    fit_valid[1] = book_valid && book_visible;
    fit_line[1]  = book_line;
    for (int k = 1; k <= FILL_STAGES; k++) begin
      fit_valid[k+1] = stage_valid[k] && stage[k].visible;
      fit_line[k+1]  = stage[k].line;
    end
  end

`ifndef SYNTHESIS
  a_offer :
  assert property (@(posedge clk) disable iff (!rst_n)
    (offer_read == ((book_valid && fill_book.need_read) ? BK_SECTORS'(1) << fill_book.bank : '0)) &&
    (offer_sdb == ((book_valid && fill_book.need_sdb) ? BK_PORTS'(1) << fill_book.target.port : '0)) &&
    (offer_ret == ((book_valid && fill_book.need_ret) ? BK_PORTS'(1) << fill_book.target.port : '0)));
  a_fill_book_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_book_valid && !booked && !bounced |=> fill_book_valid && $stable(
      fill_book
  ));
  a_ret_complete :
  assert property (@(posedge clk) disable iff (!rst_n) fill_valid && fill_cmd.ret |-> fill_cmd.complete);
  a_bypass_empty :
  assert property (@(posedge clk) disable iff (!rst_n) mem_bypass |-> mfill_valid && mfill_ready);
  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(host_pop && mem_pop));
  a_visible_device :
  assert property (@(posedge clk) disable iff (!rst_n) book_valid && book_visible |-> book_device && !book_error);
  a_release_completes :
  assert property (@(posedge clk) disable iff (!rst_n) early_release |-> !pass_new.deferred);
  a_retry_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(retry_load && head_move));
`endif

endmodule
