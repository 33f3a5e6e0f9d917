module bk_home_in
  import bk_home_pkg::*;
#(
    parameter bk_home_cfg_t CFG = BKH_CFG_DEFAULT,
    parameter type req_flit_t = bk_home_req_flit_t,
    parameter type srsp_flit_t = bk_home_srsp_flit_t,
    localparam int unsigned AGENTS = CFG.agents
) (
    input logic clk,
    input logic rst_n,
    input logic enable,

    input logic [BKH_BASE_W-1:0] window_base,
    input logic                  window_en,

    // agent channels
    input  logic       [AGENTS-1:0] agt_req_valid,
    input  req_flit_t               agt_req       [AGENTS],
    output logic       [AGENTS-1:0] agt_req_ready,
    input  logic       [AGENTS-1:0] agt_srsp_valid,
    input  srsp_flit_t              agt_srsp      [AGENTS],
    output logic       [AGENTS-1:0] agt_srsp_ready,

    // directory pipe
    output logic     [AGENTS-1:0] new_valid,
    output bkh_req_t              new_req  [AGENTS],
    input  logic     [AGENTS-1:0] new_ready,
    output logic     [AGENTS-1:0] wb_valid,
    output bkh_wb_t               wb       [AGENTS],
    input  logic     [AGENTS-1:0] wb_ready,

    // tables
    output logic                        srsp_valid,
    output bkh_srsp_t                   srsp,
    input  logic                        srsp_ready,
    output logic                        ack_valid,
    output bkh_ack_t                    ack,
    input  logic                        ack_ready,
    input  logic                        rec_read,
    input  logic      [  BKH_REC_W-1:0] rec_id,
    input  logic      [BKH_SECTORS-1:0] rec_mask,
    output bkh_req_t                    rec,

    // data buffer
    output logic                                      alloc_valid,
    output logic [BKH_SECTORS-1:0]                    alloc_mask,
    output logic [            2:0]                    alloc_release,
    input  logic                                      alloc_ready,
    input  logic [BKH_SECTORS-1:0][   BKH_SLOT_W-1:0] alloc_slot,
    output logic [            1:0]                    write_valid,
    input  logic [            1:0]                    write_ready,
    output logic [            1:0][   BKH_SLOT_W-1:0] write_slot,
    output logic [            1:0][BKH_FLIT_BITS-1:0] write_data,
    output logic [BKH_SECTORS-1:0]                    free_valid,
    output logic [BKH_SECTORS-1:0][   BKH_SLOT_W-1:0] free_slot,

    // request channel errors of every agent, then snoop-response channel errors
    output logic     [2*AGENTS-1:0] err_valid,
    output bkh_err_t                err      [2*AGENTS],
    output bkh_evt_t                evt
);

  // data writers: request channels first, then snoop-response channels
  localparam int unsigned WRITERS = 2 * AGENTS;
  localparam int unsigned AGENT_IDX_W = (AGENTS > 1) ? $clog2(AGENTS) : 1;

  logic      [       AGENTS-1:0]                 arrive_valid;
  bkh_req_t                                      arrive              [ AGENTS];
  logic      [       AGENTS-1:0]                 ack_seen;
  logic      [    BKH_TXN_W-1:0]                 ack_seen_txn        [ AGENTS];
  logic      [  BKH_SECTORS-1:0]                 ack_seen_mask       [ AGENTS];
  logic      [       AGENTS-1:0]                 arrive_ready;

  logic      [      WRITERS-1:0]                 writer_alloc_valid;
  logic      [  BKH_SECTORS-1:0]                 writer_alloc_mask   [WRITERS];
  logic      [              2:0]                 writer_alloc_release[WRITERS];
  logic      [      WRITERS-1:0]                 writer_alloc_ready;
  logic      [      WRITERS-1:0]                 writer_alloc_grant;
  logic      [      WRITERS-1:0]                 writer_alloc_pick;
  logic                                          srsp_alloc_any;
  logic                                          wb_alloc_any;
  logic                                          srsp_alloc_turn;
  logic                                          wb_alloc_turn;
  logic      [      WRITERS-1:0]                 writer_write_valid;
  logic      [      WRITERS-1:0]                 writer_write_half;
  logic      [   BKH_SLOT_W-1:0]                 writer_write_slot   [WRITERS];
  logic      [BKH_FLIT_BITS-1:0]                 writer_write_data   [WRITERS];
  logic      [      WRITERS-1:0]                 writer_write_ready;
  logic      [      WRITERS-1:0]                 writer_free_valid;
  logic      [  BKH_SECTORS-1:0]                 writer_free_mask    [WRITERS];
  logic      [  BKH_SECTORS-1:0][BKH_SLOT_W-1:0] writer_free_slot    [WRITERS];
  logic      [      WRITERS-1:0]                 writer_free_grant;
  logic      [      WRITERS-1:0]                 half_request        [      2];
  logic      [      WRITERS-1:0]                 half_grant          [      2];

  logic      [       AGENTS-1:0]                 srsp_pending;
  bkh_srsp_t                                     srsp_head           [ AGENTS];
  logic      [       AGENTS-1:0]                 srsp_pick;
  logic      [       AGENTS-1:0]                 srsp_grant;
  logic      [       AGENTS-1:0]                 srsp_kept;
  logic                                          srsp_locked;
  logic      [       AGENTS-1:0]                 ack_pending;
  bkh_ack_t                                      ack_head            [ AGENTS];
  logic      [       AGENTS-1:0]                 ack_pick;
  logic      [       AGENTS-1:0]                 ack_grant;
  logic      [       AGENTS-1:0]                 ack_kept;
  logic                                          ack_locked;

  logic      [       AGENTS-1:0]                 rec_agent_read;
  logic      [       AGENTS-1:0]                 agent_rec_bad;
  logic      [              2:0]                 agent_rec_op        [ AGENTS];
  logic      [   BKH_LINE_W-1:0]                 agent_rec_line      [ AGENTS];
  logic      [       AGENTS-1:0]                 agent_rec_nodata;
  logic      [  BKH_SECTORS-1:0]                 agent_rec_request   [ AGENTS];
  logic      [  AGENT_IDX_W-1:0]                 rec_agent;
  logic      [    BKH_TXN_W-1:0]                 rec_txn;
  logic      [  BKH_SECTORS-1:0]                 rec_sectors;
  logic      [              1:0]                 rec_sector;
  bkh_evt_t                                      agent_evt           [ AGENTS];

  for (genvar a = 0; a < AGENTS; a++) begin : g_agent
    bk_home_in_req #(
        .req_flit_t(req_flit_t),
        .AGENT     (a)
    ) u_req (
        .clk          (clk),
        .rst_n        (rst_n),
        .enable       (enable),
        .window_base  (window_base),
        .window_en    (window_en),
        .agt_req_valid(agt_req_valid[a]),
        .agt_req      (agt_req[a]),
        .agt_req_ready(agt_req_ready[a]),
        .arrive_valid (arrive_valid[a]),
        .arrive       (arrive[a]),
        .arrive_ready (arrive_ready[a]),
        .ack_seen     (ack_seen[a]),
        .ack_seen_txn (ack_seen_txn[a]),
        .ack_seen_mask(ack_seen_mask[a]),
        .rec_read     (rec_agent_read[a]),
        .rec_txn      (rec_id[BKH_TXN_W-1:0]),
        .rec_sector   (rec_sector),
        .rec_bad      (agent_rec_bad[a]),
        .rec_op       (agent_rec_op[a]),
        .rec_line     (agent_rec_line[a]),
        .rec_nodata   (agent_rec_nodata[a]),
        .rec_request  (agent_rec_request[a]),
        .alloc_valid  (writer_alloc_valid[a]),
        .alloc_mask   (writer_alloc_mask[a]),
        .alloc_ready  (writer_alloc_ready[a]),
        .alloc_slot   (alloc_slot),
        .write_valid  (writer_write_valid[a]),
        .write_half   (writer_write_half[a]),
        .write_slot   (writer_write_slot[a]),
        .write_data   (writer_write_data[a]),
        .write_ready  (writer_write_ready[a]),
        .free_valid   (writer_free_valid[a]),
        .free_mask    (writer_free_mask[a]),
        .free_slot    (writer_free_slot[a]),
        .free_ready   (writer_free_grant[a]),
        .wb_valid     (wb_valid[a]),
        .wb           (wb[a]),
        .wb_ready     (wb_ready[a]),
        .err_valid    (err_valid[a]),
        .err          (err[a]),
        .evt          (agent_evt[a])
    );

    bk_home_in_srsp #(
        .srsp_flit_t(srsp_flit_t),
        .AGENT      (a)
    ) u_srsp (
        .clk           (clk),
        .rst_n         (rst_n),
        .enable        (enable),
        .agt_srsp_valid(agt_srsp_valid[a]),
        .agt_srsp      (agt_srsp[a]),
        .agt_srsp_ready(agt_srsp_ready[a]),
        .alloc_valid   (writer_alloc_valid[AGENTS+a]),
        .alloc_mask    (writer_alloc_mask[AGENTS+a]),
        .alloc_release (writer_alloc_release[AGENTS+a]),
        .alloc_ready   (writer_alloc_ready[AGENTS+a]),
        .alloc_slot    (alloc_slot),
        .write_valid   (writer_write_valid[AGENTS+a]),
        .write_half    (writer_write_half[AGENTS+a]),
        .write_slot    (writer_write_slot[AGENTS+a]),
        .write_data    (writer_write_data[AGENTS+a]),
        .write_ready   (writer_write_ready[AGENTS+a]),
        .free_valid    (writer_free_valid[AGENTS+a]),
        .free_mask     (writer_free_mask[AGENTS+a]),
        .free_slot     (writer_free_slot[AGENTS+a]),
        .free_ready    (writer_free_grant[AGENTS+a]),
        .srsp_valid    (srsp_pending[a]),
        .srsp          (srsp_head[a]),
        .srsp_ready    (srsp_grant[a] && srsp_ready),
        .ack_valid     (ack_pending[a]),
        .ack           (ack_head[a]),
        .ack_ready     (ack_grant[a] && ack_ready),
        .ack_seen      (ack_seen[a]),
        .ack_seen_txn  (ack_seen_txn[a]),
        .ack_seen_mask (ack_seen_mask[a]),
        .err_valid     (err_valid[AGENTS+a]),
        .err           (err[AGENTS+a])
    );

    // arrival queue, deep enough for every id an agent can have open
    bk_home_in_queue #(
        .T    (bkh_req_t),
        .DEPTH(BKH_REQ_IDS)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (arrive_valid[a]),
        .in_ready (arrive_ready[a]),
        .in_data  (arrive[a]),
        .out_valid(new_valid[a]),
        .out_ready(new_ready[a]),
        .out_data (new_req[a])
    );

    assign writer_alloc_release[a] = '0;
    assign rec_agent_read[a] = rec_read && (32'(rec_id[BKH_REC_W-1-:BKH_AGENT_W]) == a);
  end

  // The id and mask of a woken record read are registered once for every agent, because
  // rec_id arrives late from the wake pick and every further load on it lengthens that path.
  always_ff @(posedge clk) begin
    if (rec_read) begin
      rec_agent   <= AGENT_IDX_W'(rec_id[BKH_REC_W-1-:BKH_AGENT_W]);
      rec_txn     <= rec_id[BKH_TXN_W-1:0];
      rec_sectors <= rec_mask;
    end
  end

  // The woken sectors all belong to one request of the record, so the lowest of them selects
  // it. The rebuilt request keeps its own sectors, and the pipe decides the woken ones alone.
  always_comb begin
    rec_sector = 2'd0;
    for (int index = BKH_SECTORS - 1; index >= 0; index--) begin
      if (rec_sectors[index]) rec_sector = 2'(index);
    end
  end

  always_comb begin
    rec = '0;
    for (int a = 0; a < AGENTS; a++) begin
      if (rec_agent == AGENT_IDX_W'(a)) begin
        rec.bad = agent_rec_bad[a];
        rec.op = bkh_req_op_e'(agent_rec_op[a]);
        rec.line = agent_rec_line[a];
        rec.nodata = agent_rec_nodata[a];
        rec.mask = agent_rec_request[a];
      end
    end
    rec.agent = BKH_AGENT_W'(rec_agent);
    rec.txn   = rec_txn;
  end

  // Slot allocation, one writer a cycle. Snoop responses draw on reserved room and go first,
  // but when write-backs wait as well the two classes take turns, so that a write-back header
  // is tried every other cycle and a snoop response waits at most one cycle for a write-back
  // that finds no room.
  assign srsp_alloc_any = |writer_alloc_valid[WRITERS-1:AGENTS];
  assign wb_alloc_any = |writer_alloc_valid[AGENTS-1:0];
  assign srsp_alloc_turn = srsp_alloc_any && !(wb_alloc_any && wb_alloc_turn);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_alloc_turn <= 1'b0;
    end else if (srsp_alloc_any && wb_alloc_any) begin
      wb_alloc_turn <= srsp_alloc_turn;
    end
  end

  bk_rr_arb #(
      .N(AGENTS)
  ) u_alloc_wb_arb (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (writer_alloc_valid[AGENTS-1:0]),
      .grant(writer_alloc_grant[AGENTS-1:0]),
      .take (alloc_ready && !srsp_alloc_turn)
  );

  bk_rr_arb #(
      .N(AGENTS)
  ) u_alloc_srsp_arb (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (writer_alloc_valid[WRITERS-1:AGENTS]),
      .grant(writer_alloc_grant[WRITERS-1:AGENTS]),
      .take (alloc_ready && srsp_alloc_turn)
  );

  assign writer_alloc_pick = srsp_alloc_turn ? {writer_alloc_grant[WRITERS-1:AGENTS], AGENTS'(0)}
                                             : {AGENTS'(0), writer_alloc_grant[AGENTS-1:0]};

  always_comb begin
    alloc_mask = '0;
    alloc_release = '0;
    for (int writer = 0; writer < WRITERS; writer++) begin
      if (writer_alloc_pick[writer]) begin
        alloc_mask = writer_alloc_mask[writer];
        alloc_release = writer_alloc_release[writer];
      end
    end
  end

  assign alloc_valid = |writer_alloc_valid;
  assign writer_alloc_ready = alloc_ready ? writer_alloc_pick : '0;

  // slots of messages cut short, one writer a cycle
  bk_rr_arb #(
      .N(WRITERS)
  ) u_free_arb (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (writer_free_valid),
      .grant(writer_free_grant),
      .take (1'b1)
  );

  always_comb begin
    free_valid = '0;
    for (int sector = 0; sector < BKH_SECTORS; sector++) free_slot[sector] = '0;
    for (int writer = 0; writer < WRITERS; writer++) begin
      if (writer_free_grant[writer]) begin
        free_valid = writer_free_mask[writer];
        free_slot  = writer_free_slot[writer];
      end
    end
  end

  // data flits, one writer for each half a cycle
  for (genvar half = 0; half < 2; half++) begin : g_half
    assign half_request[half] = writer_write_valid & (half ? writer_write_half : ~writer_write_half);

    bk_rr_arb #(
        .N(WRITERS)
    ) u_write_arb (
        .clk  (clk),
        .rst_n(rst_n),
        .req  (half_request[half]),
        .grant(half_grant[half]),
        .take (write_ready[half])
    );

    always_comb begin
      write_slot[half] = '0;
      write_data[half] = '0;
      for (int writer = 0; writer < WRITERS; writer++) begin
        if (half_grant[half][writer]) begin
          write_slot[half] = writer_write_slot[writer];
          write_data[half] = writer_write_data[writer];
        end
      end
    end

    assign write_valid[half] = |half_request[half];
  end

  assign writer_write_ready = (write_ready[0] ? half_grant[0] : '0) | (write_ready[1] ? half_grant[1] : '0);

  // snoop responses and acknowledges to the tables, round-robin over agents; a choice that
  // waits is kept, so the output stays stable until taken
  bk_rr_arb #(
      .N(AGENTS)
  ) u_srsp_arb (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (srsp_pending),
      .grant(srsp_pick),
      .take (srsp_ready && !srsp_locked)
  );

  bk_rr_arb #(
      .N(AGENTS)
  ) u_ack_arb (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (ack_pending),
      .grant(ack_pick),
      .take (ack_ready && !ack_locked)
  );

  assign srsp_grant = srsp_locked ? srsp_kept : srsp_pick;
  assign ack_grant  = ack_locked ? ack_kept : ack_pick;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srsp_locked <= 1'b0;
      srsp_kept <= '0;
      ack_locked <= 1'b0;
      ack_kept <= '0;
    end else begin
      srsp_locked <= srsp_valid && !srsp_ready;
      srsp_kept <= srsp_grant;
      ack_locked <= ack_valid && !ack_ready;
      ack_kept <= ack_grant;
    end
  end

  always_comb begin
    srsp = '0;
    ack  = '0;
    for (int a = 0; a < AGENTS; a++) begin
      if (srsp_grant[a]) srsp = srsp_head[a];
      if (ack_grant[a]) ack = ack_head[a];
    end
  end

  assign srsp_valid = |srsp_pending;
  assign ack_valid  = |ack_pending;

  // arrivals of every agent
  always_comb begin
    evt = '0;
    for (int a = 0; a < AGENTS; a++) begin
      evt.rd_shared = evt.rd_shared + agent_evt[a].rd_shared;
      evt.rd_own = evt.rd_own + agent_evt[a].rd_own;
      evt.upgrades = evt.upgrades + agent_evt[a].upgrades;
      evt.writebacks = evt.writebacks + agent_evt[a].writebacks;
    end
  end

`ifndef SYNTHESIS
  for (genvar a = 0; a < AGENTS; a++) begin : g_stable
    bkh_req_t new_seen;
    bkh_wb_t  wb_seen;
    assign new_seen = new_req[a];
    assign wb_seen  = wb[a];

    a_new_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        new_valid[a] && !new_ready[a] |=> new_valid[a] && $stable(
        new_seen
    ));
    a_wb_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        wb_valid[a] && !wb_ready[a] |=> wb_valid[a] && $stable(
        wb_seen
    ));
  end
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
  // an acknowledge of open sectors reaches the tables before a request reopens its id
  for (genvar a = 0; a < AGENTS; a++) begin : g_ack_order
    logic                          pushed;
    logic        [  BKH_TXN_W-1:0] pushed_txn;
    logic        [BKH_SECTORS-1:0] pushed_open;
    logic                          handed;
    logic                          handed_counted;
    int unsigned                   on_way         [BKH_REQ_IDS];

    assign pushed = g_agent[a].u_srsp.ack_push;
    assign pushed_txn = g_agent[a].u_srsp.ack_next.txn;
    assign pushed_open = (32'(pushed_txn) < BKH_REQ_IDS) ?
        g_agent[a].u_req.open_mask[32'(pushed_txn)] & g_agent[a].u_srsp.ack_next.mask : '0;
    assign handed = ack_pending[a] && ack_grant[a] && ack_ready;

    // whether each queued acknowledge was counted, in step with the agent's queue
    bk_fifo #(
        .T    (logic),
        .DEPTH(2)
    ) u_counted (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (pushed),
        /* verilator lint_off PINCONNECTEMPTY */
        .in_ready (),
        /* verilator lint_on PINCONNECTEMPTY */
        .in_data  (pushed_open != '0),
        /* verilator lint_off PINCONNECTEMPTY */
        .out_valid(),
        /* verilator lint_on PINCONNECTEMPTY */
        .out_ready(handed),
        .out_data (handed_counted),
        /* verilator lint_off PINCONNECTEMPTY */
        .level    ()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int id = 0; id < BKH_REQ_IDS; id++) on_way[id] <= 0;
      end else begin
        for (int id = 0; id < BKH_REQ_IDS; id++) begin
          on_way[id] <= on_way[id] + 32'(pushed && pushed_open != '0 && 32'(pushed_txn) == id)
              - 32'(handed && handed_counted && 32'(ack_head[a].txn) == id);
        end
      end
    end

    a_ack_before_reuse :
    assert property (@(posedge clk) disable iff (!rst_n)
        arrive_valid[a] && arrive_ready[a] && 32'(arrive[a].txn) < BKH_REQ_IDS
            && g_agent[a].u_req.open_mask[32'(arrive[a].txn)] == '0
            |-> on_way[32'(arrive[a].txn)] == 0);
  end
  a_rec_agent_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_read |-> 32'(rec_id[BKH_REC_W-1-:BKH_AGENT_W]) < AGENTS
          && 32'(rec_id[BKH_TXN_W-1:0]) < BKH_REQ_IDS);
  // the sectors of a woken request belong to one request of the record
  logic rec_read_past;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rec_read_past <= 1'b0;
    else rec_read_past <= rec_read;
  end

  a_rec_one_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_read_past |-> (rec_sectors & ~rec.mask) == '0);
  a_alloc_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(writer_alloc_ready));
`endif

endmodule
