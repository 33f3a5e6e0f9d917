module bk_home_rsp
  import bk_home_pkg::*;
#(
    parameter bk_home_cfg_t CFG = BKH_CFG_DEFAULT,
    parameter type rsp_flit_t = bk_home_rsp_flit_t,
    localparam int unsigned AGENTS = CFG.agents
) (
    input logic clk,
    input logic rst_n,

    input  logic       grant_valid,
    input  bkh_grant_t grant,
    output logic       grant_ready,

    output logic            grant_done_valid,
    output bkh_grant_done_t grant_done,

    // channel queue places given back, per agent
    output logic [AGENTS-1:0] data_freed,
    output logic [AGENTS-1:0] short_freed,

    // data buffer
    output logic                       db_read_valid,
    input  logic                       db_read_ready,
    output logic [     BKH_SLOT_W-1:0] db_read_slot,
    input  logic [BKH_SECTOR_BITS-1:0] db_read_data,

    output logic      [AGENTS-1:0] agt_rsp_valid,
    output rsp_flit_t              agt_rsp      [AGENTS],
    input  logic      [AGENTS-1:0] agt_rsp_ready
);

  logic            [    AGENTS-1:0] chan_grant_valid;
  logic            [    AGENTS-1:0] chan_grant_ready;
  logic            [    AGENTS-1:0] read_request;
  logic            [BKH_SLOT_W-1:0] read_slot        [AGENTS];
  logic            [    AGENTS-1:0] read_pick;
  logic            [    AGENTS-1:0] done_valid;
  bkh_grant_done_t                  done             [AGENTS];

  for (genvar a = 0; a < AGENTS; a++) begin : g_agent
    assign chan_grant_valid[a] = grant_valid && (32'(grant.agent) == a);

    bk_home_rsp_chan #(
        .rsp_flit_t(rsp_flit_t)
    ) u_chan (
        .clk             (clk),
        .rst_n           (rst_n),
        .grant_valid     (chan_grant_valid[a]),
        .grant           (grant),
        .grant_ready     (chan_grant_ready[a]),
        .read_valid      (read_request[a]),
        .read_slot       (read_slot[a]),
        .read_ready      (read_pick[a] && db_read_ready),
        .read_data       (db_read_data),
        .rsp_valid       (agt_rsp_valid[a]),
        .rsp             (agt_rsp[a]),
        .rsp_ready       (agt_rsp_ready[a]),
        .grant_done_valid(done_valid[a]),
        .grant_done      (done[a]),
        .data_freed      (data_freed[a]),
        .short_freed     (short_freed[a])
    );
  end

  assign grant_ready = |(chan_grant_ready & chan_grant_valid);

  // one sector read a cycle over the channels
  bk_rr_arb #(
      .N(AGENTS)
  ) u_read_arb (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (read_request),
      .grant(read_pick),
      .take (db_read_ready)
  );

  assign db_read_valid = |read_request;

  always_comb begin
    db_read_slot = '0;
    for (int a = 0; a < AGENTS; a++) begin
      if (read_pick[a]) db_read_slot = read_slot[a];
    end
  end

  // at most one read returns a cycle, so at most one grant ends
  assign grant_done_valid = |done_valid;
  always_comb begin
    grant_done = '0;
    for (int a = 0; a < AGENTS; a++) begin
      if (done_valid[a]) grant_done = done[a];
    end
  end

`ifndef SYNTHESIS
  a_grant_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid && !grant_ready |=> grant_valid && $stable(
      grant
  ));
  a_grant_agent_range :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> 32'(grant.agent) < AGENTS);
  a_one_done :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(done_valid));
`endif

endmodule
