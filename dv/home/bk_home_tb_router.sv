// joins the host model and bk_home on one cache host port: window lines go to bk_home
module bk_home_tb_router
  import bk_pkg::*;
#(
    parameter int SNOOPS = 8
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [BK_LINE_W-1:20]  window_base,
    input  logic                   window_on,

    // the cache
    input  logic                   c_req_valid,
    input  bk_hreq_flit_t          c_req,
    output logic                   c_req_ready,
    output logic                   c_rsp_valid,
    output bk_hrsp_flit_t          c_rsp,
    input  logic                   c_rsp_ready,
    output logic                   c_snp_valid,
    output bk_snp_t                c_snp,
    input  logic                   c_snp_ready,
    input  logic                   c_srsp_valid,
    input  bk_srsp_flit_t          c_srsp,
    output logic                   c_srsp_ready,

    // the host model
    output logic                   m_req_valid,
    output bk_hreq_flit_t          m_req,
    input  logic                   m_req_ready,
    input  logic                   m_rsp_valid,
    input  bk_hrsp_flit_t          m_rsp,
    output logic                   m_rsp_ready,
    input  logic                   m_snp_valid,
    input  bk_snp_t                m_snp,
    output logic                   m_snp_ready,
    output logic                   m_srsp_valid,
    output bk_srsp_flit_t          m_srsp,
    input  logic                   m_srsp_ready,

    // bk_home, whose flit types have the same layout
    output logic                   h_req_valid,
    output bk_hreq_flit_t          h_req,
    input  logic                   h_req_ready,
    input  logic                   h_rsp_valid,
    input  bk_hrsp_flit_t          h_rsp,
    output logic                   h_rsp_ready,
    input  logic                   h_snp_valid,
    input  bk_snp_t                h_snp,
    output logic                   h_snp_ready,
    output logic                   h_srsp_valid,
    output bk_srsp_flit_t          h_srsp,
    input  logic                   h_srsp_ready
);

  localparam int HOST_IDS = 128;
  localparam int REQ_IDS = 144;

  // request channel, split by the line of the first flit
  logic req_busy;
  logic req_home_held;
  logic req_home;
  logic txn_home[REQ_IDS];

  // an idle channel may carry unknown fields, which must not make the ready unknown
  assign req_home = req_busy ? req_home_held : window_on && c_req.line[BK_LINE_W-1:20] === window_base;
  assign h_req_valid = c_req_valid && req_home;
  assign m_req_valid = c_req_valid && !req_home;
  assign h_req = c_req;
  assign m_req = c_req;
  assign c_req_ready = req_home ? h_req_ready : m_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_busy <= 1'b0;
      req_home_held <= 1'b0;
      for (int i = 0; i < REQ_IDS; i++) txn_home[i] <= 1'b0;
    end else if (c_req_valid && c_req_ready) begin
      req_busy <= !c_req.last;
      req_home_held <= req_home;
      if (c_req.op != BK_HREQ_WRITEBACK && int'(c_req.txn) < REQ_IDS) txn_home[c_req.txn] <= req_home;
    end
  end

  // snoop-response channel: acknowledges by the side that granted the sector, snoop responses by id. A
  // txn can name a host line and later a window line while an acknowledge of the first is still due,
  // because a cache may acknowledge after its entry retired, so the side is kept per txn and sector.
  logic [3:0] granted_home[REQ_IDS];
  logic [3:0] granted_host[REQ_IDS];
  logic srsp_busy;
  logic srsp_home_held;
  logic srsp_home;
  logic [7:0] host_id[HOST_IDS];
  logic [HOST_IDS-1:0] host_id_used;

  always_comb begin
    if (srsp_busy) srsp_home = srsp_home_held;
    else if ($isunknown({c_srsp.op, c_srsp.id})) srsp_home = 1'b0;
    else if (c_srsp.op == BK_SRSP_COMPACK)
      srsp_home = int'(c_srsp.id) < REQ_IDS &&
          ((granted_home[c_srsp.id] & c_srsp.mask) != 0 ||
           ((granted_host[c_srsp.id] & c_srsp.mask) == 0 && txn_home[c_srsp.id]));
    else srsp_home = c_srsp.id < 8'(HOST_IDS);
  end

  always_comb begin
    h_srsp = c_srsp;
    m_srsp = c_srsp;
    if (c_srsp.op == BK_SRSP_SNOOP && !srsp_home) m_srsp.id = host_id[c_srsp.id[6:0]];
  end

  assign h_srsp_valid = c_srsp_valid && srsp_home;
  assign m_srsp_valid = c_srsp_valid && !srsp_home;
  assign c_srsp_ready = srsp_home ? h_srsp_ready : m_srsp_ready;

  // snoops of both sides, at most SNOOPS outstanding at the cache; the host's take ids 128 and up
  logic snp_held;
  logic snp_from_home;
  logic snp_pick_home;
  logic snp_turn_home;
  int   snoops_open;
  int   free_id;
  logic snp_room;
  int   snp_id_held;
  int   host_pick;

  always_comb begin
    free_id = -1;
    for (int i = HOST_IDS - 1; i >= 0; i--) if (!host_id_used[i]) free_id = i;
  end

  assign snp_room = snoops_open < SNOOPS;

  always_comb begin
    if (snp_held) snp_pick_home = snp_from_home;
    else if (h_snp_valid && m_snp_valid) snp_pick_home = snp_turn_home;
    else snp_pick_home = h_snp_valid;
  end

  always_comb begin
    host_pick = snp_held ? snp_id_held : free_id;
    c_snp = snp_pick_home ? h_snp : m_snp;
    if (!snp_pick_home) c_snp.id = 8'(HOST_IDS + host_pick);
    c_snp_valid = (snp_held || snp_room) && (snp_pick_home ? h_snp_valid : m_snp_valid && host_pick >= 0);
  end

  assign h_snp_ready = c_snp_valid && snp_pick_home && c_snp_ready;
  assign m_snp_ready = c_snp_valid && !snp_pick_home && c_snp_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_held <= 1'b0;
      snp_from_home <= 1'b0;
      snp_turn_home <= 1'b0;
      snoops_open <= 0;
      snp_id_held <= 0;
      host_id_used <= '0;
      srsp_busy <= 1'b0;
      srsp_home_held <= 1'b0;
      for (int i = 0; i < HOST_IDS; i++) host_id[i] <= '0;
    end else begin
      automatic int open_next = snoops_open;
      snp_held <= c_snp_valid && !c_snp_ready;
      snp_from_home <= snp_pick_home;
      snp_id_held <= host_pick;
      if (c_snp_valid && c_snp_ready) begin
        open_next++;
        snp_turn_home <= !snp_pick_home;
        if (!snp_pick_home) begin
          host_id_used[host_pick] <= 1'b1;
          host_id[host_pick] <= m_snp.id;
        end
      end
      if (c_srsp_valid && c_srsp_ready) begin
        srsp_busy <= !c_srsp.last;
        srsp_home_held <= srsp_home;
        if (c_srsp.last && c_srsp.op == BK_SRSP_SNOOP) begin
          open_next--;
          if (!srsp_home) host_id_used[c_srsp.id[6:0]] <= 1'b0;
        end
      end
      snoops_open <= open_next;
    end
  end

  // responses of both sides, a whole message at a time
  logic rsp_held;
  logic rsp_from_home;
  logic rsp_pick_home;
  logic rsp_turn_home;

  always_comb begin
    if (rsp_held) rsp_pick_home = rsp_from_home;
    else if (h_rsp_valid && m_rsp_valid) rsp_pick_home = rsp_turn_home;
    else rsp_pick_home = h_rsp_valid;
  end

  assign c_rsp_valid = rsp_pick_home ? h_rsp_valid : m_rsp_valid;
  assign c_rsp = rsp_pick_home ? h_rsp : m_rsp;
  assign h_rsp_ready = rsp_pick_home && c_rsp_ready;
  assign m_rsp_ready = !rsp_pick_home && c_rsp_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < REQ_IDS; i++) begin
        granted_home[i] <= '0;
        granted_host[i] <= '0;
      end
    end else begin
      automatic bit granting = c_rsp_valid && c_rsp_ready && c_rsp.last && c_rsp.op == BK_HRSP_GRANT;
      automatic bit acking = c_srsp_valid && c_srsp_ready && c_srsp.op == BK_SRSP_COMPACK;
      for (int t = 0; t < REQ_IDS; t++) begin
        automatic logic [3:0] given = granting && int'(c_rsp.txn) == t ? c_rsp.granted : 4'h0;
        automatic logic [3:0] taken = acking && int'(c_srsp.id) == t ? c_srsp.mask : 4'h0;
        granted_home[t] <= (granted_home[t] | (rsp_pick_home ? given : 4'h0)) & ~(srsp_home ? taken : 4'h0);
        granted_host[t] <= (granted_host[t] | (rsp_pick_home ? 4'h0 : given)) & ~(srsp_home ? 4'h0 : taken);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_held <= 1'b0;
      rsp_from_home <= 1'b0;
      rsp_turn_home <= 1'b0;
    end else begin
      rsp_from_home <= rsp_pick_home;
      if (c_rsp_valid && c_rsp_ready) begin
        rsp_held <= !c_rsp.last;
        if (c_rsp.last) rsp_turn_home <= !rsp_pick_home;
      end else begin
        rsp_held <= rsp_held || c_rsp_valid;
      end
    end
  end

endmodule
