module bk_port
  import bk_pkg::*;
  import bk_port_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_DEFAULT,
    parameter type req_t = bk_eng_req_t,
    parameter type rsp_t = bk_eng_rsp_t
) (
    input logic clk,
    input logic rst_n,
    input logic enable,

    // engine ports
    input  logic [BK_PORTS-1:0] eng_req_valid,
    input  req_t                eng_req      [BK_PORTS],
    output logic [BK_PORTS-1:0] eng_req_ready,
    output logic [BK_PORTS-1:0] eng_rsp_valid,
    output rsp_t                eng_rsp      [BK_PORTS],
    input  logic [BK_PORTS-1:0] eng_rsp_ready,

    // candidates of the other classes
    input  logic        [BK_PIPES-1:0] snp_valid,
    input  bk_pipe_op_t                snp_op   [BK_PIPES],
    output logic        [BK_PIPES-1:0] snp_grant,
    input  logic        [BK_SECTORS-1:0] snp_hold,
    input  logic        [BK_PIPES-1:0] cap_valid,
    input  bk_pipe_op_t                cap_op   [BK_PIPES],
    output logic        [BK_PIPES-1:0] cap_grant,
    input  logic        [BK_PORTS-1:0] rep_valid[BK_PIPES],
    input  bk_pipe_op_t                rep_op   [BK_PIPES][BK_PORTS],
    output logic        [BK_PORTS-1:0] rep_grant[BK_PIPES],
    input  logic        [BK_PIPES-1:0] mnt_valid,
    input  bk_pipe_op_t                mnt_op   [BK_PIPES],
    output logic        [BK_PIPES-1:0] mnt_grant,
    input  logic        [BK_PIPES-1:0] flp_valid,
    input  bk_pipe_op_t                flp_op   [BK_PIPES],
    output logic        [BK_PIPES-1:0] flp_grant,
    input  logic        [ BK_WAIT_W:0] wait_free[BK_PIPES][BK_PORTS],

    // picks towards the tag pipes, in the arbitration cycle
    output logic        [          BK_PIPES-1:0]               pick_valid,
    output bk_pipe_op_t                                        pick_op      [BK_PIPES],
    output logic        [          BK_PIPES-1:0]               lookup_enable,
    output logic        [BK_TAG_READ_COPIES-1:0][BK_SET_W-1:0] lookup_set   [BK_PIPES],
    output logic        [         BK_LINE_W-1:0]               bias_line    [BK_PIPES],

    // fill pass booking
    input  logic          fill_book_valid,
    input  bk_fill_book_t fill_book,
    output logic          fill_book_ready,
    output logic          fill_ret_ok,

    // store data and slot release
    output logic        [BK_SECTORS-1:0] st_valid,
    output bk_st_data_t                  st_data      [BK_SECTORS],
    output logic                         fill_st_valid,
    output bk_st_data_t                  fill_st_data,
    input  logic        [  BK_PORTS-1:0] sdb_free,
    input  logic        [  BK_SDB_W-1:0] sdb_free_slot[  BK_PORTS],

    // completions from the data array
    input logic    [BK_PORTS-1:0] ret_valid,
    input bk_ret_t                ret      [BK_PORTS],

    output bk_evt_t evt
);

  localparam int unsigned CREDIT_W = bk_clog2(CFG.rsp_depth + 1) + 1;
  localparam int unsigned SLOT_W = bk_clog2(CFG.sdb_slots);

  // queue heads
  logic [BK_PIPES-1:0] port_head_valid[BK_PORTS];
  bk_pipe_op_t port_head_op[BK_PORTS][BK_PIPES];
  bk_pipe_op_t port_head_next_op[BK_PORTS][BK_PIPES][HEAD_CASES];
  logic [2:0] port_head_next_need[BK_PORTS][BK_PIPES][HEAD_CASES];
  logic [BK_PIPES-1:0] port_head_pop[BK_PORTS];
  logic [BK_PORTS-1:0] head_valid[BK_PIPES];
  bk_pipe_op_t head_op[BK_PIPES][BK_PORTS];
  bk_pipe_op_t head_next_op[BK_PIPES][BK_PORTS][HEAD_CASES];
  logic [2:0] head_next_need[BK_PIPES][BK_PORTS][HEAD_CASES];
  logic [BK_PORTS-1:0] head_pop[BK_PIPES];

  always_comb begin
    for (int p = 0; p < BK_PIPES; p++) begin
      for (int q = 0; q < BK_PORTS; q++) begin
        head_valid[p][q] = port_head_valid[q][p];
        head_op[p][q] = port_head_op[q][p];
        head_next_op[p][q] = port_head_next_op[q][p];
        head_next_need[p][q] = port_head_next_need[q][p];
        port_head_pop[q][p] = head_pop[p][q];
      end
    end
  end

  // reservation table
  logic [BK_PIPES-1:0] book_valid;
  foot_t [BK_PIPES-1:0] book;
  foot_t busy;
  window_t busy_ahead;
  foot_t fill_offer;
  logic claim_set;
  logic [$clog2(CLAIMS)-1:0] claim_set_index;
  logic [HOLDER_W-1:0] claim_set_holder;
  logic [DELAY_W-1:0] claim_set_delay;
  foot_t claim_set_foot;
  logic [CLAIMS-1:0] claim_clear;
  logic [BK_SECTORS-1:0] bank_hold;
  logic [CLAIMS-1:0] claim_valid;
  logic [CLAIMS-1:0][HOLDER_W-1:0] claim_holder;
  logic [CLAIMS-1:0] claim_due;
  logic [CLAIMS-1:0] claim_due_pick;
  foot_t [CLAIMS-1:0] claim_foot;
  logic [BK_PORTS-1:0] fill_credit;
  logic [BK_PORTS-1:0] fill_take;
  logic [BK_PORTS-1:0] fill_ret_offer;
  logic [CREDIT_W-1:0] credit[BK_PORTS];
  logic [1:0] credit_back[BK_PORTS];
  logic [CREDIT_W-1:0] pick_credit[BK_PORTS];
  logic [BK_PIPES-1:0] picked_valid;
  bk_pipe_op_t picked_op[BK_PIPES];
  logic fill_booked;

  assign fill_booked = fill_book_valid && fill_book_ready;

  always_comb begin
    for (int q = 0; q < BK_PORTS; q++) begin
      fill_credit[q] = credit[q] != '0;
      fill_take[q] = fill_ret_ok && (32'(fill_book.target.port) == q);
      fill_ret_offer[q] = fill_book.offer_ret[q];
    end
  end

  bk_data_sched u_sched (
      .clk             (clk),
      .rst_n           (rst_n),
      .book_valid      (book_valid),
      .book            (book),
      .fill_book_valid (fill_book_valid),
      .fill_book       (fill_book),
      .fill_book_ready (fill_book_ready),
      .fill_ret_ok     (fill_ret_ok),
      .fill_credit     (fill_credit),
      .fill_offer      (fill_offer),
      .claim_set       (claim_set),
      .claim_set_index (claim_set_index),
      .claim_set_holder(claim_set_holder),
      .claim_set_delay (claim_set_delay),
      .claim_set_foot  (claim_set_foot),
      .claim_clear     (claim_clear),
      .snp_hold        (snp_hold),
      .bank_hold       (bank_hold),
      .busy            (busy),
      .busy_ahead      (busy_ahead),
      .claim_valid     (claim_valid),
      .claim_holder    (claim_holder),
      .claim_due       (claim_due),
      .claim_due_pick  (claim_due_pick),
      .claim_foot      (claim_foot)
  );

  bk_port_arb #(
      .CREDIT_W(CREDIT_W)
  ) u_arb (
      .clk             (clk),
      .rst_n           (rst_n),
      .snp_valid       (snp_valid),
      .snp_op          (snp_op),
      .snp_grant       (snp_grant),
      .snp_hold        (bank_hold),
      .cap_valid       (cap_valid),
      .cap_op          (cap_op),
      .cap_grant       (cap_grant),
      .rep_valid       (rep_valid),
      .rep_op          (rep_op),
      .rep_grant       (rep_grant),
      .mnt_valid       (mnt_valid),
      .mnt_op          (mnt_op),
      .mnt_grant       (mnt_grant),
      .flp_valid       (flp_valid),
      .flp_op          (flp_op),
      .flp_grant       (flp_grant),
      .wait_free       (wait_free),
      .head_valid      (head_valid),
      .head_op         (head_op),
      .head_next_op    (head_next_op),
      .head_next_need  (head_next_need),
      .head_pop        (head_pop),
      .pick_valid      (pick_valid),
      .pick_op         (pick_op),
      .lookup_enable   (lookup_enable),
      .lookup_set      (lookup_set),
      .bias_line       (bias_line),
      .picked_valid    (picked_valid),
      .picked_op       (picked_op),
      .credit          (credit),
      .credit_back     (credit_back),
      .fill_ret_offer  (fill_ret_offer),
      .credit_take     (pick_credit),
      .busy            (busy),
      .busy_ahead      (busy_ahead),
      .fill_offer      (fill_offer),
      .claim_valid     (claim_valid),
      .claim_holder    (claim_holder),
      .claim_due       (claim_due),
      .claim_due_pick  (claim_due_pick),
      .claim_foot      (claim_foot),
      .book_valid      (book_valid),
      .book            (book),
      .claim_set       (claim_set),
      .claim_set_index (claim_set_index),
      .claim_set_holder(claim_set_holder),
      .claim_set_delay (claim_set_delay),
      .claim_set_foot  (claim_set_foot),
      .claim_clear     (claim_clear)
  );

  // per engine port
  logic [BK_PORTS-1:0][BK_SECTORS-1:0] port_st_valid;
  bk_st_data_t port_st_data[BK_PORTS];
  logic [BK_PORTS-1:0] port_fill_st_valid;

  for (genvar q = 0; q < BK_PORTS; q++) begin : g_port
    logic sdb_we;
    logic [SLOT_W-1:0] sdb_waddr;
    bk_st_data_t sdb_wdata;
    logic sdb_re;
    logic [SLOT_W-1:0] sdb_raddr;
    bk_st_data_t sdb_rdata;
    logic sdb_read_busy;
    logic acc_valid;
    logic [BK_ENG_ID_W-1:0] acc_id;
    logic [2:0] acc_count;
    logic [1:0] acc_lowest;
    logic link_valid;
    logic [BK_ENG_ID_W-1:0] link_carrier;
    logic [BK_ENG_ID_W-1:0] link_merged;
    logic side_take;
    logic side_room;
    logic err_valid;
    logic [BK_ENG_ID_W-1:0] err_id;
    logic [1:0] err_sector;
    logic err_room;
    logic [BK_PIPES-1:0] picked_store;
    logic fill_store_q;
    logic [BK_SDB_W-1:0] fill_slot_q;

    always_comb begin
      for (int p = 0; p < BK_PIPES; p++) begin
        picked_store[p] = picked_valid[p] && (32'(picked_op[p].port) == q) &&
            rmw(picked_op[p].kind, picked_op[p].eng_op);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fill_store_q <= 1'b0;
      end else begin
        fill_store_q <= fill_booked && fill_book.need_sdb && (32'(fill_book.target.port) == q);
      end
    end

    always_ff @(posedge clk) begin
      fill_slot_q <= fill_book.target.sdb_slot;
    end

    bk_port_ingress #(
        .CFG  (CFG),
        .req_t(req_t),
        .PORT (q)
    ) u_ingress (
        .clk           (clk),
        .rst_n         (rst_n),
        .enable        (enable),
        .req_valid     (eng_req_valid[q]),
        .req           (eng_req[q]),
        .req_ready     (eng_req_ready[q]),
        .head_valid    (port_head_valid[q]),
        .head_op       (port_head_op[q]),
        .head_pop      (port_head_pop[q]),
        .head_next_op  (port_head_next_op[q]),
        .head_next_need(port_head_next_need[q]),
        .sdb_we        (sdb_we),
        .sdb_waddr     (sdb_waddr),
        .sdb_wdata     (sdb_wdata),
        .sdb_re        (sdb_re),
        .sdb_raddr     (sdb_raddr),
        .sdb_rdata     (sdb_rdata),
        .sdb_read_busy (sdb_read_busy),
        .sdb_free      (sdb_free[q]),
        .sdb_free_slot (sdb_free_slot[q]),
        .acc_valid     (acc_valid),
        .acc_id        (acc_id),
        .acc_count     (acc_count),
        .acc_lowest    (acc_lowest),
        .link_valid    (link_valid),
        .link_carrier  (link_carrier),
        .link_merged   (link_merged),
        .side_take     (side_take),
        .side_room     (side_room),
        .err_valid     (err_valid),
        .err_id        (err_id),
        .err_sector    (err_sector),
        .err_room      (err_room)
    );

    bk_port_sdb #(
        .CFG(CFG)
    ) u_sdb (
        .clk          (clk),
        .rst_n        (rst_n),
        .we           (sdb_we),
        .waddr        (sdb_waddr),
        .wdata        (sdb_wdata),
        .merge_re     (sdb_re),
        .merge_raddr  (sdb_raddr),
        .rdata        (sdb_rdata),
        .read_busy    (sdb_read_busy),
        .picked_store (picked_store),
        .picked_op    (picked_op),
        .fill_booked  (fill_store_q),
        .fill_slot    (fill_slot_q),
        .st_valid     (port_st_valid[q]),
        .st_data      (port_st_data[q]),
        .fill_st_valid(port_fill_st_valid[q])
    );

    bk_port_rsp #(
        .CFG     (CFG),
        .rsp_t   (rsp_t),
        .CREDIT_W(CREDIT_W)
    ) u_rsp (
        .clk         (clk),
        .rst_n       (rst_n),
        .acc_valid   (acc_valid),
        .acc_id      (acc_id),
        .acc_count   (acc_count),
        .acc_lowest  (acc_lowest),
        .link_valid  (link_valid),
        .link_carrier(link_carrier),
        .link_merged (link_merged),
        .side_take   (side_take),
        .side_room   (side_room),
        .err_valid   (err_valid),
        .err_id      (err_id),
        .err_sector  (err_sector),
        .err_room    (err_room),
        .ret_valid   (ret_valid[q]),
        .ret         (ret[q]),
        .slot_now    (busy[RET_BASE+q][0]),
        .pick_take   (pick_credit[q]),
        .fill_take   (fill_take[q]),
        .credit      (credit[q]),
        .credit_back (credit_back[q]),
        .rsp_valid   (eng_rsp_valid[q]),
        .rsp         (eng_rsp[q]),
        .rsp_ready   (eng_rsp_ready[q])
    );
  end

  // store data towards the banks, at most one port per bank in a cycle
  always_comb begin
    fill_st_valid = |port_fill_st_valid;
    fill_st_data  = '0;
    for (int b = 0; b < BK_SECTORS; b++) begin
      st_valid[b] = 1'b0;
      st_data[b]  = '0;
    end
    for (int q = 0; q < BK_PORTS; q++) begin
      if (port_fill_st_valid[q]) fill_st_data = port_st_data[q];
      for (int b = 0; b < BK_SECTORS; b++) begin
        if (port_st_valid[q][b]) begin
          st_valid[b] = 1'b1;
          st_data[b]  = port_st_data[q];
        end
      end
    end
  end

  assign evt = '0;

`ifndef SYNTHESIS
  for (genvar b = 0; b < BK_SECTORS; b++) begin : g_bank_check
    a_one_store_per_bank :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {port_st_valid[3][b], port_st_valid[2][b], port_st_valid[1][b], port_st_valid[0][b]}
    ));
  end
  a_one_fill_store :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(port_fill_st_valid));
  a_no_accept_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) !enable |-> eng_req_ready == '0);
`endif

endmodule
