module bk_home_tt_resp
  import bk_home_pkg::*;
  import bk_home_tt_pkg::*;
#(
    parameter bk_home_cfg_t CFG = BKH_CFG_DEFAULT,
    parameter int unsigned ENTRIES = 256
) (
    input logic clk,
    input logic rst_n,

    // grants and write-back acknowledges ready in the entries
    input logic                         gc_valid[ENTRIES],
    input bkh_grant_t                   gc      [ENTRIES],
    input logic       [BKH_SECTORS-1:0] gc_mask [ENTRIES],
    input logic                         gc_wback[ENTRIES],

    output logic                   gp_valid,
    output logic [BKH_ENTRY_W-1:0] gp_entry,
    output logic [BKH_SECTORS-1:0] gp_mask,
    output logic [BKH_SECTORS-1:0] gp_datamask,
    output logic                   gp_wback,

    // error grants and acknowledges that need no entry
    input logic           now_valid,
    input logic           now_wback,
    input bkh_tt_waiter_t now,

    output logic       grant_valid,
    input  logic       grant_ready,
    output bkh_grant_t grant,

    // response channel places given back, and the agents with room for any message
    input  logic [    CFG.agents-1:0] data_freed,
    input  logic [    CFG.agents-1:0] short_freed,
    output logic [BKH_AGENTS_MAX-1:0] grant_room,

    output logic error_grant
);

  localparam int unsigned AGENTS = CFG.agents;
  localparam int unsigned AGENT_IDX_W = (AGENTS > 1) ? $clog2(AGENTS) : 1;
  localparam int unsigned ENTRY_IDX_W = $clog2(ENTRIES);
  // every record of the agent, a request and a write-back each
  localparam int unsigned QUEUE_DEPTH = 2 * BKH_REQ_IDS;
  localparam logic [BKH_RSP_CREDIT_W-1:0] DATA_PLACES = BKH_RSP_CREDIT_W'(BKH_RSP_DATA_DEPTH);
  localparam logic [BKH_RSP_CREDIT_W-1:0] SHORT_PLACES = BKH_RSP_CREDIT_W'(BKH_RSP_SHORT_DEPTH);

  // entry pick
  logic [ENTRIES-1:0] req;
  logic entry_any;
  logic [ENTRY_IDX_W-1:0] entry_index;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) req[e] = gc_valid[e];
  end

  bk_home_tt_pick #(
      .N(ENTRIES)
  ) u_pick (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (req),
      .take (gp_valid),
      .valid(entry_any),
      .index(entry_index)
  );

  // per-agent queues of answers without an entry
  logic [AGENTS-1:0] short_room;
  logic [AGENTS-1:0] agent_in;
  logic [AGENTS-1:0] agent_valid;
  logic [AGENTS-1:0] agent_ready;
  logic [AGENTS-1:0] agent_wback;
  bkh_tt_waiter_t agent_out[AGENTS];
  logic [AGENTS-1:0] agent_req;
  logic [AGENTS-1:0] agent_pick;
  logic queue_valid;
  logic queue_ready;
  logic queue_wback;
  bkh_tt_waiter_t queue_out;
  bkh_grant_t queue_grant;

  for (genvar a = 0; a < AGENTS; a++) begin : g_queue
    assign agent_in[a] = now_valid && (32'(now.rec[BKH_REC_W-1:BKH_TXN_W]) == a);

    bk_home_tt_respq #(
        .DEPTH(QUEUE_DEPTH)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (agent_in[a]),
        .in_wback (now_wback),
        .in_data  (now),
        .out_valid(agent_valid[a]),
        .out_ready(agent_ready[a]),
        .out_wback(agent_wback[a]),
        .out_data (agent_out[a])
    );
  end

  // a queue head leaves only for an agent with room
  assign agent_req   = agent_valid & short_room;
  assign agent_ready = agent_pick & {AGENTS{queue_ready}};
  assign queue_valid = agent_req != '0;

  bk_rr_arb #(
      .N(AGENTS)
  ) u_queue_arb (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (agent_req),
      .grant(agent_pick),
      .take (queue_ready)
  );

  always_comb begin
    queue_wback = 1'b0;
    queue_out   = '0;
    for (int a = 0; a < AGENTS; a++) begin
      if (agent_pick[a]) begin
        queue_wback = agent_wback[a];
        queue_out   = agent_out[a];
      end
    end
  end

  always_comb begin
    queue_grant = '0;
    queue_grant.agent = queue_out.rec[BKH_REC_W-1:BKH_TXN_W];
    queue_grant.txn = queue_out.rec[BKH_TXN_W-1:0];
    if (queue_wback) begin
      queue_grant.op = BKH_RSP_WB_ACK;
      queue_grant.status = BKH_OK;
    end else begin
      queue_grant.op = BKH_RSP_GRANT;
      queue_grant.granted = queue_out.mask;
      queue_grant.status = BKH_ERR;
    end
  end

  // output register, the two sources in turn
  logic out_free;
  logic queue_turn;
  logic take_queue;
  logic take_entry;

  assign out_free = !grant_valid || grant_ready;
  assign take_queue = out_free && queue_valid && (queue_turn || !entry_any);
  assign take_entry = out_free && entry_any && !take_queue;
  assign queue_ready = take_queue;

  assign gp_valid = take_entry;
  assign gp_entry = BKH_ENTRY_W'(entry_index);
  assign gp_mask = gc_mask[entry_index];
  assign gp_datamask = gc[entry_index].datamask;
  assign gp_wback = gc_wback[entry_index];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_valid <= 1'b0;
      queue_turn  <= 1'b0;
      error_grant <= 1'b0;
    end else begin
      if (take_queue || take_entry) begin
        grant_valid <= 1'b1;
        queue_turn  <= take_entry;
      end else if (grant_ready) begin
        grant_valid <= 1'b0;
      end
      error_grant <= (take_queue && !queue_wback) ||
          (take_entry && !gc_wback[entry_index] && (gc[entry_index].status == BKH_ERR));
    end
  end

  always_ff @(posedge clk) begin
    if (take_queue) begin
      grant <= queue_grant;
    end else if (take_entry) begin
      grant <= gc[entry_index];
    end
  end

  // channel places as credits, taken with the grant and given back as the channel's queue
  // moves on, so the output register never holds a grant that its channel cannot take
  logic [AGENT_IDX_W-1:0] take_agent;
  logic take_data;
  logic take_short;
  logic [AGENTS-1:0][BKH_RSP_CREDIT_W-1:0] data_credits;
  logic [AGENTS-1:0][BKH_RSP_CREDIT_W-1:0] short_credits;
  logic [AGENTS-1:0][BKH_RSP_CREDIT_W-1:0] data_credits_d;
  logic [AGENTS-1:0][BKH_RSP_CREDIT_W-1:0] short_credits_d;

  always_comb begin
    take_agent = '0;
    take_data  = 1'b0;
    if (take_queue) begin
      for (int a = 0; a < AGENTS; a++) begin
        if (agent_pick[a]) take_agent = AGENT_IDX_W'(a);
      end
    end else if (take_entry) begin
      take_agent = AGENT_IDX_W'(gc[entry_index].agent);
      take_data  = gc[entry_index].datamask != '0;
    end
    take_short = (take_queue || take_entry) && !take_data;

    for (int a = 0; a < AGENTS; a++) begin
      data_credits_d[a] = data_credits[a] + BKH_RSP_CREDIT_W'(data_freed[a]) -
          BKH_RSP_CREDIT_W'(take_data && (32'(take_agent) == a));
      short_credits_d[a] = short_credits[a] + BKH_RSP_CREDIT_W'(short_freed[a]) -
          BKH_RSP_CREDIT_W'(take_short && (32'(take_agent) == a));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int a = 0; a < AGENTS; a++) begin
        data_credits[a]  <= DATA_PLACES;
        short_credits[a] <= SHORT_PLACES;
      end
      short_room <= '1;
      grant_room <= BKH_AGENTS_MAX'((1 << AGENTS) - 1);
    end else begin
      grant_room <= '0;
      for (int a = 0; a < AGENTS; a++) begin
        data_credits[a] <= data_credits_d[a];
        short_credits[a] <= short_credits_d[a];
        short_room[a] <= short_credits_d[a] != '0;
        grant_room[a] <= (data_credits_d[a] != '0) && (short_credits_d[a] != '0);
      end
    end
  end

`ifndef SYNTHESIS
  a_grant_taken :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> grant_ready);
  a_now_agent :
  assert property (@(posedge clk) disable iff (!rst_n)
      now_valid |-> 32'(now.rec[BKH_REC_W-1:BKH_TXN_W]) < AGENTS);
  a_entry_room :
  assert property (@(posedge clk) disable iff (!rst_n) take_entry |-> grant_room[gc[entry_index].agent]);
  // no place taken twice or given back twice
  for (genvar a = 0; a < AGENTS; a++) begin : g_credit_checks
    logic data_take_here;
    logic short_take_here;

    assign data_take_here  = take_data && (32'(take_agent) == a);
    assign short_take_here = take_short && (32'(take_agent) == a);

    a_data_taken :
    assert property (@(posedge clk) disable iff (!rst_n) data_take_here |-> data_credits[a] != '0);
    a_data_given :
    assert property (@(posedge clk) disable iff (!rst_n)
        data_freed[a] && !data_take_here |-> data_credits[a] < DATA_PLACES);
    a_short_taken :
    assert property (@(posedge clk) disable iff (!rst_n) short_take_here |-> short_credits[a] != '0);
    a_short_given :
    assert property (@(posedge clk) disable iff (!rst_n)
        short_freed[a] && !short_take_here |-> short_credits[a] < SHORT_PLACES);
  end
  a_grant_stable :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid && !grant_ready |=> grant_valid && $stable(
      grant
  ));
  a_excl_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid && (grant.op == BKH_RSP_GRANT) |->
      ((grant.excl | grant.datamask) & ~grant.granted) == '0);
  a_grant_sectors :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid && (grant.op == BKH_RSP_GRANT) |-> grant.granted != '0);
`endif

endmodule
