module bk_home
  import bk_home_pkg::*;
#(
    parameter bk_home_cfg_t CFG = BKH_CFG_DEFAULT,
    parameter type req_flit_t = bk_home_req_flit_t,
    parameter type rsp_flit_t = bk_home_rsp_flit_t,
    parameter type snp_t = bk_home_snp_t,
    parameter type srsp_flit_t = bk_home_srsp_flit_t,
    parameter type axi_ax_t = bk_home_axi_ax_t,
    parameter type axi_w_t = bk_home_axi_w_t,
    parameter type axi_r_t = bk_home_axi_r_t,
    parameter type axi_b_t = bk_home_axi_b_t
) (
    input logic clk,
    input logic rst_n,

    // agent ports, the home side of the cache's host port
    input  logic       [CFG.agents-1:0] agt_req_valid,
    input  req_flit_t                   agt_req       [CFG.agents],
    output logic       [CFG.agents-1:0] agt_req_ready,
    output logic       [CFG.agents-1:0] agt_rsp_valid,
    output rsp_flit_t                   agt_rsp       [CFG.agents],
    input  logic       [CFG.agents-1:0] agt_rsp_ready,
    output logic       [CFG.agents-1:0] agt_snp_valid,
    output snp_t                        agt_snp       [CFG.agents],
    input  logic       [CFG.agents-1:0] agt_snp_ready,
    input  logic       [CFG.agents-1:0] agt_srsp_valid,
    input  srsp_flit_t                  agt_srsp      [CFG.agents],
    output logic       [CFG.agents-1:0] agt_srsp_ready,

    // device memory
    output logic    axi_ar_valid,
    output axi_ax_t axi_ar,
    input  logic    axi_ar_ready,
    input  logic    axi_r_valid,
    input  axi_r_t  axi_r,
    output logic    axi_r_ready,
    output logic    axi_aw_valid,
    output axi_ax_t axi_aw,
    input  logic    axi_aw_ready,
    output logic    axi_w_valid,
    output axi_w_t  axi_w,
    input  logic    axi_w_ready,
    input  logic    axi_b_valid,
    input  axi_b_t  axi_b,
    output logic    axi_b_ready,

    // registers
    input  logic        apb_psel,
    input  logic        apb_penable,
    input  logic        apb_pwrite,
    input  logic [11:0] apb_paddr,
    input  logic [31:0] apb_pwdata,
    input  logic [ 3:0] apb_pstrb,
    input  logic [ 2:0] apb_pprot,
    output logic [31:0] apb_prdata,
    output logic        apb_pready,
    output logic        apb_pslverr,

    output logic irq
);

  localparam int unsigned AGENTS = CFG.agents;

  // error sources: ingress per agent and channel, pipe, snoop responses and acknowledges of
  // the tables, memory reads and writes
  localparam int unsigned ERR_IN = 0;
  localparam int unsigned ERR_DIR = 2 * AGENTS;
  localparam int unsigned ERR_TT = ERR_DIR + 1;
  localparam int unsigned ERR_MEM = ERR_TT + 2;
  localparam int unsigned ERR_SOURCES = ERR_MEM + 2;

  // event sources: requests by kind from ingress, snoops, evictions and error grants from the
  // tables, memory accesses from the memory unit
  localparam int unsigned EVT_IN = 0;
  localparam int unsigned EVT_TT = 1;
  localparam int unsigned EVT_MEM = 2;
  localparam int unsigned EVT_SOURCES = 3;

  typedef logic [BKH_SECTORS-1:0][BKH_AGENT_W-1:0] sector_agents_t;

  logic                                                     rst_sync_n;
  logic                                                     init_done;
  logic                                                     pt_init;
  logic            [     BKH_BASE_W-1:0]                    window_base;
  logic                                                     window_en;

  // ingress and pipe
  logic            [         AGENTS-1:0]                    new_valid;
  bkh_req_t                                                 new_req          [     AGENTS];
  logic            [         AGENTS-1:0]                    new_ready;
  logic            [         AGENTS-1:0]                    wb_valid;
  bkh_wb_t                                                  wb               [     AGENTS];
  logic            [         AGENTS-1:0]                    wb_ready;

  // ingress and tables
  logic                                                     srsp_valid;
  bkh_srsp_t                                                srsp;
  logic                                                     srsp_ready;
  logic                                                     ack_valid;
  bkh_ack_t                                                 ack;
  logic                                                     ack_ready;
  logic                                                     rec_read;
  logic            [      BKH_REC_W-1:0]                    rec_id;
  logic            [    BKH_SECTORS-1:0]                    rec_mask;
  bkh_req_t                                                 rec;

  // tables and pipe
  logic                                                     wake_valid;
  bkh_op_t                                                  wake;
  logic                                                     wake_ready;
  logic                                                     snpres_valid;
  bkh_op_t                                                  snpres;
  logic                                                     snpres_ready;
  logic            [     BKH_LINE_W-1:0]                    match_line;
  bkh_match_t                                               match;
  logic            [    BKH_ENTRY_W-1:0]                    free_txns;
  logic            [    BKH_ENTRY_W-1:0]                    free_evicts;
  logic            [    BKH_ENTRY_W-1:0]                    free_wbs;
  logic            [    BKH_ENTRY_W-1:0]                    free_txn_entry;
  logic            [    BKH_ENTRY_W-1:0]                    free_evict_entry;
  logic            [    BKH_ENTRY_W-1:0]                    free_wb_entry;
  logic                                                     entry_waiting;
  logic                                                     cmd_valid;
  bkh_dir_cmd_t                                             cmd;

  // snoops, held back until their data has room
  logic            [         AGENTS-1:0]                    snoop_valid;
  bk_home_snp_t                                             snoop            [     AGENTS];
  logic            [         AGENTS-1:0]                    snoop_ready;
  logic            [         AGENTS-1:0]                    snoop_open;
  logic            [         AGENTS-1:0][  BKH_SECTORS-1:0] snoop_mask;
  logic            [         AGENTS-1:0][  BKH_SECTORS-1:0] snoop_paid;
  sector_agents_t  [         AGENTS-1:0]                    snoop_payer;
  logic            [         AGENTS-1:0]                    snoop_sent;
  logic            [         AGENTS-1:0]                    snoop_cancel;
  logic            [         AGENTS-1:0]                    snoop_room;

  // data-buffer room of answered snoops and of data that grants took
  logic                                                     settle_valid;
  logic            [    BKH_SECTORS-1:0]                    settle_mask;
  logic            [    BKH_SECTORS-1:0]                    settle_paid;
  sector_agents_t                                           settle_payer;
  logic            [    BKH_AGENT_W-1:0]                    settle_agent;
  logic            [    BKH_SECTORS-1:0]                    settle_data;
  logic            [    BKH_SECTORS-1:0][   BKH_SLOT_W-1:0] settle_slot;
  logic            [    BKH_SECTORS-1:0]                    claim_valid;
  logic            [    BKH_SECTORS-1:0][   BKH_SLOT_W-1:0] claim_slot;
  sector_agents_t                                           claim_agent;

  // tables and memory
  logic                                                     rd_valid;
  bkh_mem_rd_t                                              rd;
  logic                                                     rd_ready;
  logic                                                     rdata_valid;
  bkh_mem_rdata_t                                           rdata;
  logic                                                     wr_valid;
  bkh_mem_wr_t                                              wr;
  logic                                                     wr_ready;
  logic                                                     wdone_valid;
  bkh_mem_wdone_t                                           wdone;

  // tables and responses
  logic                                                     grant_valid;
  bkh_grant_t                                               grant;
  logic                                                     grant_ready;
  logic                                                     grant_done_valid;
  bkh_grant_done_t                                          grant_done;
  logic            [         AGENTS-1:0]                    data_freed;
  logic            [         AGENTS-1:0]                    short_freed;
  logic                                                     slot_free_valid;
  logic            [     BKH_SLOT_W-1:0]                    slot_free;

  // data buffer
  logic                                                     mem_alloc_valid;
  logic            [    BKH_SECTORS-1:0]                    mem_alloc_mask;
  logic                                                     mem_alloc_ready;
  logic            [    BKH_SECTORS-1:0][   BKH_SLOT_W-1:0] mem_alloc_slot;
  logic            [         AGENTS-1:0]                    read_room;
  logic                                                     in_alloc_valid;
  logic            [    BKH_SECTORS-1:0]                    in_alloc_mask;
  logic            [                2:0]                    in_alloc_release;
  logic                                                     in_alloc_ready;
  logic            [    BKH_SECTORS-1:0][   BKH_SLOT_W-1:0] in_alloc_slot;
  logic            [    BKH_SECTORS-1:0]                    in_free_valid;
  logic            [    BKH_SECTORS-1:0][   BKH_SLOT_W-1:0] in_free;
  logic                                                     mem_claim;
  logic                                                     mem_write;
  logic            [     BKH_SLOT_W-1:0]                    mem_write_slot;
  logic            [BKH_SECTOR_BITS-1:0]                    mem_write_data;
  logic            [                1:0]                    half_write_valid;
  logic            [                1:0]                    half_write_ready;
  logic            [                1:0][   BKH_SLOT_W-1:0] half_write_slot;
  logic            [                1:0][BKH_FLIT_BITS-1:0] half_write_data;
  logic                                                     rsp_read_valid;
  logic                                                     rsp_read_ready;
  logic            [     BKH_SLOT_W-1:0]                    rsp_read_slot;
  logic                                                     wr_read_valid;
  logic                                                     wr_read_ready;
  logic            [     BKH_SLOT_W-1:0]                    wr_read_slot;
  logic            [BKH_SECTOR_BITS-1:0]                    read_data;

  // events and errors
  logic            [    ERR_SOURCES-1:0]                    err_valid;
  bkh_err_t                                                 err              [ERR_SOURCES];
  bkh_evt_t                                                 evt              [EVT_SOURCES];
  bkh_evt_t                                                 dir_evt;
  logic                                                     unused_dir_evt;

  bk_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_sync_n)
  );

  bk_home_in #(
      .CFG        (CFG),
      .req_flit_t (req_flit_t),
      .srsp_flit_t(srsp_flit_t)
  ) u_in (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .enable        (init_done),
      .window_base   (window_base),
      .window_en     (window_en),
      .agt_req_valid (agt_req_valid),
      .agt_req       (agt_req),
      .agt_req_ready (agt_req_ready),
      .agt_srsp_valid(agt_srsp_valid),
      .agt_srsp      (agt_srsp),
      .agt_srsp_ready(agt_srsp_ready),
      .new_valid     (new_valid),
      .new_req       (new_req),
      .new_ready     (new_ready),
      .wb_valid      (wb_valid),
      .wb            (wb),
      .wb_ready      (wb_ready),
      .srsp_valid    (srsp_valid),
      .srsp          (srsp),
      .srsp_ready    (srsp_ready),
      .ack_valid     (ack_valid),
      .ack           (ack),
      .ack_ready     (ack_ready),
      .rec_read      (rec_read),
      .rec_id        (rec_id),
      .rec_mask      (rec_mask),
      .rec           (rec),
      .alloc_valid   (in_alloc_valid),
      .alloc_mask    (in_alloc_mask),
      .alloc_release (in_alloc_release),
      .alloc_ready   (in_alloc_ready),
      .alloc_slot    (in_alloc_slot),
      .write_valid   (half_write_valid),
      .write_ready   (half_write_ready),
      .write_slot    (half_write_slot),
      .write_data    (half_write_data),
      .free_valid    (in_free_valid),
      .free_slot     (in_free),
      .err_valid     (err_valid[ERR_IN+:2*AGENTS]),
      .err           (err[ERR_IN:ERR_IN+2*AGENTS-1]),
      .evt           (evt[EVT_IN])
  );

  bk_home_dir #(
      .CFG(CFG)
  ) u_dir (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .new_valid       (new_valid),
      .new_ready       (new_ready),
      .new_req         (new_req),
      .wb_valid        (wb_valid),
      .wb_ready        (wb_ready),
      .wb              (wb),
      .wake_valid      (wake_valid),
      .wake_ready      (wake_ready),
      .wake            (wake),
      .snpres_valid    (snpres_valid),
      .snpres_ready    (snpres_ready),
      .snpres          (snpres),
      .match_line      (match_line),
      .match           (match),
      .free_txns       (free_txns),
      .free_evicts     (free_evicts),
      .free_wbs        (free_wbs),
      .free_txn_entry  (free_txn_entry),
      .free_evict_entry(free_evict_entry),
      .free_wb_entry   (free_wb_entry),
      .entry_waiting   (entry_waiting),
      .cmd_valid       (cmd_valid),
      .cmd             (cmd),
      .window_base     (window_base),
      .pt_init         (pt_init),
      .init_done       (init_done),
      .evt             (dir_evt),
      .err_valid       (err_valid[ERR_DIR]),
      .err             (err[ERR_DIR])
  );

  bk_home_tt #(
      .CFG(CFG)
  ) u_tt (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .srsp_valid      (srsp_valid),
      .srsp_ready      (srsp_ready),
      .srsp            (srsp),
      .ack_valid       (ack_valid),
      .ack_ready       (ack_ready),
      .ack             (ack),
      .rec_read        (rec_read),
      .rec_id          (rec_id),
      .rec_mask        (rec_mask),
      .rec             (rec),
      .wake_valid      (wake_valid),
      .wake_ready      (wake_ready),
      .wake            (wake),
      .snpres_valid    (snpres_valid),
      .snpres_ready    (snpres_ready),
      .snpres          (snpres),
      .match_line      (match_line),
      .match           (match),
      .free_txns       (free_txns),
      .free_evicts     (free_evicts),
      .free_wbs        (free_wbs),
      .free_txn_entry  (free_txn_entry),
      .free_evict_entry(free_evict_entry),
      .free_wb_entry   (free_wb_entry),
      .entry_waiting   (entry_waiting),
      .cmd_valid       (cmd_valid),
      .cmd             (cmd),
      .snoop_valid     (snoop_valid),
      .snoop_ready     (snoop_ready),
      .snoop           (snoop),
      .snoop_paid      (snoop_paid),
      .snoop_payer     (snoop_payer),
      .snoop_cancel    (snoop_cancel),
      .rd_valid        (rd_valid),
      .rd_ready        (rd_ready),
      .rd              (rd),
      .rdata_valid     (rdata_valid),
      .rdata           (rdata),
      .wr_valid        (wr_valid),
      .wr_ready        (wr_ready),
      .wr              (wr),
      .wdone_valid     (wdone_valid),
      .wdone           (wdone),
      .grant_valid     (grant_valid),
      .grant_ready     (grant_ready),
      .grant           (grant),
      .grant_done_valid(grant_done_valid),
      .grant_done      (grant_done),
      .data_freed      (data_freed),
      .short_freed     (short_freed),
      .slot_free_valid (slot_free_valid),
      .slot_free       (slot_free),
      .read_room       (read_room),
      .snoop_room      (snoop_room),
      .settle_valid    (settle_valid),
      .settle_mask     (settle_mask),
      .settle_paid     (settle_paid),
      .settle_payer    (settle_payer),
      .settle_agent    (settle_agent),
      .settle_data     (settle_data),
      .settle_slot     (settle_slot),
      .claim_valid     (claim_valid),
      .claim_slot      (claim_slot),
      .claim_agent     (claim_agent),
      .evt             (evt[EVT_TT]),
      .err_valid       (err_valid[ERR_TT+:2]),
      .err             (err[ERR_TT:ERR_TT+1])
  );

  // a snoop reaches its agent only once the data buffer has reserved room for its data
  for (genvar a = 0; a < AGENTS; a++) begin : g_snoop
    assign snoop_mask[a] = snoop[a].mask;
    assign agt_snp_valid[a] = snoop_valid[a] && snoop_open[a];
    assign agt_snp[a] = snp_t'(snoop[a]);
    assign snoop_ready[a] = agt_snp_ready[a] && snoop_open[a];
    assign snoop_sent[a] = agt_snp_valid[a] && agt_snp_ready[a];
  end

  // The pipe counts requests without the refused ones, while the counters take every request
  // taken from an agent, so ingress supplies them.
  assign unused_dir_evt = ^dir_evt;

  bk_home_db #(
      .CFG(CFG)
  ) u_db (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .mem_alloc_valid  (mem_alloc_valid),
      .mem_alloc_mask   (mem_alloc_mask),
      .mem_alloc_ready  (mem_alloc_ready),
      .mem_alloc_slot   (mem_alloc_slot),
      .mem_alloc_pending(rd_valid),
      .mem_alloc_agent  (rd.agent),
      .read_room        (read_room),
      .in_alloc_valid   (in_alloc_valid),
      .in_alloc_mask    (in_alloc_mask),
      .in_alloc_release (in_alloc_release),
      .in_alloc_ready   (in_alloc_ready),
      .in_alloc_slot    (in_alloc_slot),
      .snoop_valid      (snoop_valid),
      .snoop_mask       (snoop_mask),
      .snoop_paid       (snoop_paid),
      .snoop_payer      (snoop_payer),
      .snoop_sent       (snoop_sent),
      .snoop_open       (snoop_open),
      .snoop_cancel     (snoop_cancel),
      .snoop_room       (snoop_room),
      .settle_valid     (settle_valid),
      .settle_mask      (settle_mask),
      .settle_paid      (settle_paid),
      .settle_payer     (settle_payer),
      .settle_agent     (settle_agent),
      .settle_data      (settle_data),
      .settle_slot      (settle_slot),
      .claim_valid      (claim_valid),
      .claim_slot       (claim_slot),
      .claim_agent      (claim_agent),
      .slot_free_valid  (slot_free_valid),
      .slot_free        (slot_free),
      .in_free_valid    (in_free_valid),
      .in_free          (in_free),
      .mem_claim        (mem_claim),
      .mem_write        (mem_write),
      .mem_write_slot   (mem_write_slot),
      .mem_write_data   (mem_write_data),
      .half_write_valid (half_write_valid),
      .half_write_ready (half_write_ready),
      .half_write_slot  (half_write_slot),
      .half_write_data  (half_write_data),
      .rsp_read_valid   (rsp_read_valid),
      .rsp_read_ready   (rsp_read_ready),
      .rsp_read_slot    (rsp_read_slot),
      .wr_read_valid    (wr_read_valid),
      .wr_read_ready    (wr_read_ready),
      .wr_read_slot     (wr_read_slot),
      .read_data        (read_data)
  );

  bk_home_mem #(
      .CFG     (CFG),
      .axi_ax_t(axi_ax_t),
      .axi_w_t (axi_w_t),
      .axi_r_t (axi_r_t),
      .axi_b_t (axi_b_t)
  ) u_mem (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .enable       (init_done),
      .rd_valid     (rd_valid),
      .rd           (rd),
      .rd_ready     (rd_ready),
      .rdata_valid  (rdata_valid),
      .rdata        (rdata),
      .wr_valid     (wr_valid),
      .wr           (wr),
      .wr_ready     (wr_ready),
      .wdone_valid  (wdone_valid),
      .wdone        (wdone),
      .alloc_valid  (mem_alloc_valid),
      .alloc_mask   (mem_alloc_mask),
      .alloc_ready  (mem_alloc_ready),
      .alloc_slot   (mem_alloc_slot),
      .db_claim     (mem_claim),
      .db_write     (mem_write),
      .db_write_slot(mem_write_slot),
      .db_write_data(mem_write_data),
      .db_read_valid(wr_read_valid),
      .db_read_ready(wr_read_ready),
      .db_read_slot (wr_read_slot),
      .db_read_data (read_data),
      .axi_ar_valid (axi_ar_valid),
      .axi_ar       (axi_ar),
      .axi_ar_ready (axi_ar_ready),
      .axi_r_valid  (axi_r_valid),
      .axi_r        (axi_r),
      .axi_r_ready  (axi_r_ready),
      .axi_aw_valid (axi_aw_valid),
      .axi_aw       (axi_aw),
      .axi_aw_ready (axi_aw_ready),
      .axi_w_valid  (axi_w_valid),
      .axi_w        (axi_w),
      .axi_w_ready  (axi_w_ready),
      .axi_b_valid  (axi_b_valid),
      .axi_b        (axi_b),
      .axi_b_ready  (axi_b_ready),
      .err_valid    (err_valid[ERR_MEM+:2]),
      .err          (err[ERR_MEM:ERR_MEM+1]),
      .evt          (evt[EVT_MEM])
  );

  bk_home_rsp #(
      .CFG       (CFG),
      .rsp_flit_t(rsp_flit_t)
  ) u_rsp (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .grant_valid     (grant_valid),
      .grant           (grant),
      .grant_ready     (grant_ready),
      .grant_done_valid(grant_done_valid),
      .grant_done      (grant_done),
      .data_freed      (data_freed),
      .short_freed     (short_freed),
      .db_read_valid   (rsp_read_valid),
      .db_read_ready   (rsp_read_ready),
      .db_read_slot    (rsp_read_slot),
      .db_read_data    (read_data),
      .agt_rsp_valid   (agt_rsp_valid),
      .agt_rsp         (agt_rsp),
      .agt_rsp_ready   (agt_rsp_ready)
  );

  bk_home_regs #(
      .CFG        (CFG),
      .ERR_SOURCES(ERR_SOURCES),
      .EVT_SOURCES(EVT_SOURCES)
  ) u_regs (
      .clk        (clk),
      .rst_n      (rst_sync_n),
      .psel       (apb_psel),
      .penable    (apb_penable),
      .pwrite     (apb_pwrite),
      .paddr      (apb_paddr),
      .pwdata     (apb_pwdata),
      .pstrb      (apb_pstrb),
      .pprot      (apb_pprot),
      .prdata     (apb_prdata),
      .pready     (apb_pready),
      .pslverr    (apb_pslverr),
      .pt_init    (pt_init),
      .init_done  (init_done),
      .evt        (evt),
      .err_valid  (err_valid),
      .err        (err),
      .window_base(window_base),
      .window_en  (window_en),
      .irq        (irq)
  );

`ifndef SYNTHESIS
  a_closed_in_init :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      !init_done |-> agt_req_ready == '0 && agt_srsp_ready == '0 && !axi_r_ready && !axi_b_ready);
  a_snoop_stable :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      (agt_snp_valid & ~agt_snp_ready) != '0
      |=> ($past(
      agt_snp_valid & ~agt_snp_ready
  ) & ~agt_snp_valid) == '0);
`endif

endmodule
