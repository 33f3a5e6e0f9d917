package bk_home_pkg;

  // geometry, shared with the cache's host port
  localparam int unsigned BKH_ADDR_W = 48;
  localparam int unsigned BKH_LINE_W = 40;
  localparam int unsigned BKH_SECTORS = 4;
  localparam int unsigned BKH_SECTOR_BITS = 512;
  localparam int unsigned BKH_SECTOR_BYTES = 64;
  localparam int unsigned BKH_FLIT_BITS = 256;
  localparam int unsigned BKH_AGENT_W = 4;
  localparam int unsigned BKH_TXN_W = 8;
  localparam int unsigned BKH_SNP_ID_W = 8;
  localparam int unsigned BKH_AXI_ID_W = 7;

  // window: 256 MiB, 65536 pages of 16 lines
  localparam int unsigned BKH_WLINE_W = 20;
  localparam int unsigned BKH_BASE_W = BKH_LINE_W - BKH_WLINE_W;
  localparam int unsigned BKH_PAGE_W = 16;
  localparam int unsigned BKH_PAGE_LINES = 16;

  // field widths sized for the largest configuration; smaller builds use the low bits
  localparam int unsigned BKH_AGENTS_MAX = 16;
  localparam int unsigned BKH_REQ_IDS = 144;
  localparam int unsigned BKH_FLIP_TXN_BASE = 128;
  // write-back ids an agent can have outstanding
  localparam int unsigned BKH_WB_IDS = 128;
  localparam int unsigned BKH_REC_W = BKH_AGENT_W + BKH_TXN_W;
  localparam int unsigned BKH_ENTRY_W = 9;
  localparam int unsigned BKH_SLOT_W = 8;
  localparam int unsigned BKH_SET_W = 12;
  localparam int unsigned BKH_WAY_W = 3;
  localparam int unsigned BKH_WAYS_MAX = 8;

  // host obligation of the cache: snoops outstanding to one agent
  localparam int unsigned BKH_SNOOPS_OUT = 8;
  localparam int unsigned BKH_SNP_SLOT_W = 3;

  localparam logic [31:0] BKH_ID_VALUE = 32'h424b_4801;

  typedef struct packed {
    int unsigned agents;
    int unsigned sf_sets;
    int unsigned sf_ways;
    int unsigned txns;
    int unsigned evicts;
    int unsigned wbs;
    int unsigned axi_reads;
    int unsigned axi_writes;
    int unsigned db_slots;
    int unsigned snoops;
    int unsigned pages;
    int unsigned init_cycles;
  } bk_home_cfg_t;

  localparam bk_home_cfg_t BKH_CFG_DEFAULT = '{
      agents: 9,
      sf_sets: 4096,
      sf_ways: 8,
      txns: 192,
      evicts: 32,
      wbs: 32,
      axi_reads: 128,
      axi_writes: 64,
      db_slots: 192,
      snoops: 8,
      pages: 65536,
      init_cycles: 2048
  };

  // small filter and tables for the standalone tests of capacity and ordering
  localparam bk_home_cfg_t BKH_CFG_SMALL = '{
      agents: 3,
      sf_sets: 16,
      sf_ways: 2,
      txns: 8,
      evicts: 4,
      wbs: 4,
      axi_reads: 8,
      axi_writes: 4,
      db_slots: 24,
      snoops: 8,
      pages: 256,
      init_cycles: 16
  };

  // global entry numbers: transactions first, then evictions, then write-backs
  function automatic logic [BKH_ENTRY_W-1:0] bkh_evict_entry(input bk_home_cfg_t cfg,
                                                             input int unsigned index);
    return BKH_ENTRY_W'(cfg.txns + index);
  endfunction

  function automatic logic [BKH_ENTRY_W-1:0] bkh_wb_entry(input bk_home_cfg_t cfg,
                                                          input int unsigned index);
    return BKH_ENTRY_W'(cfg.txns + cfg.evicts + index);
  endfunction

  // coherence port messages, the field layout of the cache's host port
  typedef enum logic [2:0] {
    BKH_REQ_RD_SHARED = 3'd0,
    BKH_REQ_RD_OWN    = 3'd1,
    BKH_REQ_UPGRADE   = 3'd2,
    BKH_REQ_WRITEBACK = 3'd3,
    BKH_REQ_RELEASE   = 3'd4
  } bkh_req_op_e;

  typedef enum logic {
    BKH_RSP_GRANT  = 1'b0,
    BKH_RSP_WB_ACK = 1'b1
  } bkh_rsp_op_e;

  typedef enum logic {
    BKH_SNP_INV    = 1'b0,
    BKH_SNP_SHARED = 1'b1
  } bkh_snp_op_e;

  typedef enum logic {
    BKH_SRSP_SNOOP   = 1'b0,
    BKH_SRSP_COMPACK = 1'b1
  } bkh_srsp_op_e;

  typedef enum logic {
    BKH_OK  = 1'b0,
    BKH_ERR = 1'b1
  } bkh_status_e;

  typedef struct packed {
    logic [BKH_AGENT_W-1:0]    agent;
    bkh_req_op_e               op;
    logic [BKH_TXN_W-1:0]      txn;
    logic [BKH_LINE_W-1:0]     line;
    logic [BKH_SECTORS-1:0]    mask;
    logic                      nodata;
    logic [1:0]                sector;
    logic                      half;
    logic                      last;
    logic [BKH_FLIT_BITS-1:0]  data;
  } bk_home_req_flit_t;

  typedef struct packed {
    logic [BKH_AGENT_W-1:0]    agent;
    bkh_rsp_op_e               op;
    logic [BKH_TXN_W-1:0]      txn;
    logic [BKH_SECTORS-1:0]    granted;
    logic [BKH_SECTORS-1:0]    excl;
    logic [BKH_SECTORS-1:0]    datamask;
    bkh_status_e               status;
    logic [1:0]                sector;
    logic                      half;
    logic                      last;
    logic [BKH_FLIT_BITS-1:0]  data;
  } bk_home_rsp_flit_t;

  typedef struct packed {
    logic [BKH_AGENT_W-1:0]   agent;
    bkh_snp_op_e              op;
    logic [BKH_SNP_ID_W-1:0]  id;
    logic [BKH_LINE_W-1:0]    line;
    logic [BKH_SECTORS-1:0]   mask;
  } bk_home_snp_t;

  typedef struct packed {
    logic [BKH_AGENT_W-1:0]    agent;
    bkh_srsp_op_e              op;
    logic [BKH_SNP_ID_W-1:0]   id;
    logic [BKH_SECTORS-1:0]    mask;
    logic [BKH_SECTORS-1:0]    kept_s;
    logic [BKH_SECTORS-1:0]    datamask;
    logic [BKH_SECTORS-1:0]    wbpend;
    logic                      error;
    logic [1:0]                sector;
    logic                      half;
    logic                      last;
    logic [BKH_FLIT_BITS-1:0]  data;
  } bk_home_srsp_flit_t;

  // axi4 manager payloads, as the cache's
  typedef struct packed {
    logic [BKH_AXI_ID_W-1:0]  id;
    logic [BKH_ADDR_W-1:0]    addr;
    logic [7:0]               len;
    logic [2:0]               size;
    logic [1:0]               burst;
  } bk_home_axi_ax_t;

  typedef struct packed {
    logic [BKH_SECTOR_BITS-1:0]   data;
    logic [BKH_SECTOR_BYTES-1:0]  strb;
    logic                         last;
  } bk_home_axi_w_t;

  typedef struct packed {
    logic [BKH_AXI_ID_W-1:0]     id;
    logic [BKH_SECTOR_BITS-1:0]  data;
    logic [1:0]                  resp;
    logic                        last;
  } bk_home_axi_r_t;

  typedef struct packed {
    logic [BKH_AXI_ID_W-1:0]  id;
    logic [1:0]               resp;
  } bk_home_axi_b_t;

  localparam logic [1:0] BKH_AXI_BURST_INCR = 2'b01;
  localparam logic [2:0] BKH_AXI_SIZE_64B = 3'd6;
  localparam logic [1:0] BKH_AXI_OKAY = 2'b00;

  // a request record, one per agent and transaction id; bad marks a wrong agent field or an
  // address outside the window, answered with an error grant
  typedef struct packed {
    logic                    bad;
    logic [BKH_AGENT_W-1:0]  agent;
    logic [BKH_TXN_W-1:0]    txn;
    bkh_req_op_e             op;
    logic [BKH_LINE_W-1:0]   line;
    logic [BKH_SECTORS-1:0]  mask;
    logic                    nodata;
  } bkh_req_t;

  // a write-back whose data sits in the data buffer
  typedef struct packed {
    logic                                      bad;
    logic [BKH_AGENT_W-1:0]                    agent;
    logic [BKH_TXN_W-1:0]                      txn;
    logic [BKH_LINE_W-1:0]                     line;
    logic [BKH_SECTORS-1:0]                    mask;
    logic [BKH_SECTORS-1:0][BKH_SLOT_W-1:0]    slot;
  } bkh_wb_t;

  // a snoop response matched to the entry that sent the snoop
  typedef struct packed {
    logic [BKH_AGENT_W-1:0]                    agent;
    logic [BKH_ENTRY_W-1:0]                    entry;
    logic [BKH_LINE_W-1:0]                     line;
    logic [BKH_SECTORS-1:0]                    mask;
    logic [BKH_SECTORS-1:0]                    kept_s;
    logic [BKH_SECTORS-1:0]                    datamask;
    logic [BKH_SECTORS-1:0]                    wbpend;
    logic                                      error;
    // an error of this response has been recorded, so later checks record none
    logic                                      recorded;
    logic [BKH_SECTORS-1:0][BKH_SLOT_W-1:0]    slot;
  } bkh_snp_res_t;

  // a snoop response as it arrives, data already in the data buffer
  typedef struct packed {
    logic [BKH_AGENT_W-1:0]                    agent;
    logic [BKH_SNP_ID_W-1:0]                   id;
    logic [BKH_SECTORS-1:0]                    mask;
    logic [BKH_SECTORS-1:0]                    kept_s;
    logic [BKH_SECTORS-1:0]                    datamask;
    logic [BKH_SECTORS-1:0]                    wbpend;
    logic                                      error;
    logic                                      recorded;
    logic [BKH_SECTORS-1:0][BKH_SLOT_W-1:0]    slot;
  } bkh_srsp_t;

  // completion acknowledge from an agent
  typedef struct packed {
    logic [BKH_AGENT_W-1:0]  agent;
    logic [BKH_TXN_W-1:0]    txn;
    logic [BKH_SECTORS-1:0]  mask;
    logic                    recorded;
  } bkh_ack_t;

  // operations of the directory pipe
  typedef enum logic [1:0] {
    BKH_OP_REQ    = 2'd0,
    BKH_OP_WB     = 2'd1,
    BKH_OP_SNPRES = 2'd2
  } bkh_op_kind_e;

  typedef struct packed {
    bkh_op_kind_e    kind;
    // a request woken from a wait list, for the sectors of wake_mask alone
    logic            woken;
    logic [BKH_SECTORS-1:0] wake_mask;
    bkh_req_t        req;
    bkh_wb_t         wb;
    bkh_snp_res_t    snp;
  } bkh_op_t;

  // line match over the three tables, per sector of the looked-up line
  typedef struct packed {
    logic                                      txn_hit;
    logic [BKH_ENTRY_W-1:0]                    txn_entry;
    logic [BKH_SECTORS-1:0]                    busy;
    logic [BKH_SECTORS-1:0][BKH_ENTRY_W-1:0]   holder;
    // sectors handed to a woken waiter, and the record it is
    logic [BKH_SECTORS-1:0]                    handed;
    logic [BKH_SECTORS-1:0][BKH_REC_W-1:0]     handed_rec;
    // agents whose write-back of the sector the holder takes: a snoop of that agent is
    // outstanding or it answered with wbpend
    logic [BKH_SECTORS-1:0][BKH_AGENTS_MAX-1:0] wb_from;
    // ways of the looked-up set whose line has an open transaction or write-back entry
    logic [BKH_WAYS_MAX-1:0]                   way_open;
    // a request waits for a way of the looked-up set, or has been woken for one
    logic                                      way_waiting;
  } bkh_match_t;

  // the decision of the directory pipe for one operation, carried out by the tables
  typedef enum logic [3:0] {
    BKH_DO_NONE      = 4'd0,
    // request: serve, wait or answer with an error grant, sector by sector
    BKH_DO_REQ       = 4'd1,
    // write-back with no transaction of its own: a write-back entry until B
    BKH_DO_WB_ENTRY  = 4'd2,
    // write-back that an entry waits for: its data goes to that entry
    BKH_DO_WB_TO     = 4'd3,
    // write-back from an agent that is not the owner: acknowledged, data dropped
    BKH_DO_WB_ERROR  = 4'd4,
    // snoop outcome applied to the filter, handed to the entry
    BKH_DO_SNPRES    = 4'd5,
    // release of a device-bias line, acknowledged
    BKH_DO_RELEASE   = 4'd6,
    // a message for an address outside the window or with the wrong agent field
    BKH_DO_BAD       = 4'd7
  } bkh_do_e;

  typedef struct packed {
    bkh_do_e                                   action;
    bkh_op_t                                   op;
    // sectors served now, waiting per sector on an entry, or answered with an error grant
    logic [BKH_SECTORS-1:0]                    serve;
    logic [BKH_SECTORS-1:0]                    wait_sector;
    logic [BKH_SECTORS-1:0][BKH_ENTRY_W-1:0]   wait_on;
    logic [BKH_SECTORS-1:0]                    error_grant;
    // whole request waits for a free transaction entry or a way of its set
    logic                                      wait_entry;
    logic                                      wait_way;
    logic [BKH_SET_W-1:0]                      set;
    // filter way of the line, kept by the entry for way_open
    logic [BKH_WAY_W-1:0]                      way;
    // entry: an existing transaction entry of the line, or a new one
    logic                                      use_existing;
    logic [BKH_ENTRY_W-1:0]                    entry;
    // per served sector: agents to snoop and how, memory read, grant kind
    logic [BKH_SECTORS-1:0][BKH_AGENTS_MAX-1:0] snoop_agents;
    bkh_snp_op_e                               snoop_op;
    logic [BKH_SECTORS-1:0]                    mem_read;
    // memory read only if the snooped exclusive holder returns no data
    logic [BKH_SECTORS-1:0]                    mem_if_clean;
    logic [BKH_SECTORS-1:0]                    excl;
    logic [BKH_SECTORS-1:0]                    need_data;
    // no-data upgrade of a flip: wait for every B, grant without data
    logic                                      flip;
    // filter victim moved into an eviction entry with its holders
    logic                                      evict;
    logic [BKH_LINE_W-1:0]                     evict_line;
    logic [BKH_SECTORS-1:0][BKH_AGENTS_MAX-1:0] evict_holders;
    logic [BKH_SECTORS-1:0]                    evict_excl;
  } bkh_dir_cmd_t;

  // memory requests from the tables, completions back
  typedef struct packed {
    logic [BKH_ENTRY_W-1:0]                    entry;
    logic [BKH_LINE_W-1:0]                     line;
    logic [BKH_SECTORS-1:0]                    mask;
    logic [BKH_SECTORS-1:0][BKH_AGENT_W-1:0]   agent;
  } bkh_mem_rd_t;

  typedef struct packed {
    logic [BKH_ENTRY_W-1:0]   entry;
    logic [1:0]               sector;
    logic [BKH_SLOT_W-1:0]    slot;
    bkh_status_e              status;
  } bkh_mem_rdata_t;

  typedef struct packed {
    logic [BKH_ENTRY_W-1:0]                    entry;
    logic [BKH_LINE_W-1:0]                     line;
    logic [BKH_SECTORS-1:0]                    mask;
    logic [BKH_SECTORS-1:0][BKH_SLOT_W-1:0]    slot;
  } bkh_mem_wr_t;

  typedef struct packed {
    logic [BKH_ENTRY_W-1:0]   entry;
    logic [BKH_SECTORS-1:0]   mask;
    bkh_status_e              status;
  } bkh_mem_wdone_t;

  // grants and write-back acknowledges from the tables to the response unit
  typedef struct packed {
    logic [BKH_AGENT_W-1:0]                    agent;
    bkh_rsp_op_e                               op;
    logic [BKH_TXN_W-1:0]                      txn;
    logic [BKH_SECTORS-1:0]                    granted;
    logic [BKH_SECTORS-1:0]                    excl;
    logic [BKH_SECTORS-1:0]                    datamask;
    bkh_status_e                               status;
    logic [BKH_SECTORS-1:0][BKH_SLOT_W-1:0]    slot;
    logic [BKH_ENTRY_W-1:0]                    entry;
  } bkh_grant_t;

  // a response whose data flits have been read from the data buffer
  typedef struct packed {
    logic [BKH_ENTRY_W-1:0]   entry;
    logic [BKH_SECTORS-1:0]   datamask;
  } bkh_grant_done_t;

  // places of a response channel's two queues, which the tables count as credits
  localparam int unsigned BKH_RSP_DATA_DEPTH = 2;
  localparam int unsigned BKH_RSP_SHORT_DEPTH = 4;
  localparam int unsigned BKH_RSP_CREDIT_W = 3;

  // snoops from the tables to the snoop sender, and the map back
  typedef struct packed {
    logic [BKH_AGENT_W-1:0]   agent;
    bkh_snp_op_e              op;
    logic [BKH_ENTRY_W-1:0]   entry;
    logic [BKH_LINE_W-1:0]    line;
    logic [BKH_SECTORS-1:0]   mask;
  } bkh_snoop_t;

  // events counted by the registers
  typedef struct packed {
    logic [3:0] rd_shared;
    logic [3:0] rd_own;
    logic [3:0] upgrades;
    logic [3:0] writebacks;
    logic [3:0] snoops;
    logic [1:0] back_inv;
    logic [1:0] mem_reads;
    logic [1:0] mem_writes;
    logic [1:0] error_grants;
  } bkh_evt_t;

  typedef enum logic [3:0] {
    BKH_ERR_NONE       = 4'd0,
    BKH_ERR_AGENT      = 4'd1,
    BKH_ERR_WINDOW     = 4'd2,
    BKH_ERR_SNP_MATCH  = 4'd3,
    BKH_ERR_ACK_MATCH  = 4'd4,
    BKH_ERR_WB_OWNER   = 4'd5,
    BKH_ERR_FLIT       = 4'd6,
    BKH_ERR_AXI_READ   = 4'd7,
    BKH_ERR_AXI_WRITE  = 4'd8,
    BKH_ERR_AXI_ID     = 4'd9,
    BKH_ERR_REQ_ID     = 4'd10,
    BKH_ERR_SNP_DEVICE = 4'd11,
    BKH_ERR_RELEASE    = 4'd12
  } bkh_err_e;

  typedef struct packed {
    bkh_err_e                 code;
    logic [BKH_AGENT_W-1:0]   agent;
    logic [BKH_ADDR_W-1:0]    addr;
  } bkh_err_t;

  // registers, 12-bit byte offsets
  localparam logic [11:0] BKH_REG_ID = 12'h000;
  localparam logic [11:0] BKH_REG_CONFIG = 12'h004;
  localparam logic [11:0] BKH_REG_STATUS = 12'h008;
  localparam logic [11:0] BKH_REG_WINDOW_LO = 12'h010;
  localparam logic [11:0] BKH_REG_WINDOW_HI = 12'h014;
  localparam logic [11:0] BKH_REG_PT_CMD = 12'h020;
  localparam logic [11:0] BKH_REG_ERR_STATUS = 12'h050;
  localparam logic [11:0] BKH_REG_ERR_ADDR_LO = 12'h054;
  localparam logic [11:0] BKH_REG_ERR_ADDR_HI = 12'h058;
  localparam logic [11:0] BKH_REG_ERR_COUNT = 12'h05c;
  localparam logic [11:0] BKH_REG_IRQ_ENABLE = 12'h060;
  localparam logic [11:0] BKH_REG_IRQ_STATUS = 12'h064;
  localparam logic [11:0] BKH_REG_CNT_HI = 12'h0fc;
  localparam logic [11:0] BKH_REG_COUNTER_BASE = 12'h100;
  localparam int unsigned BKH_COUNTERS = 9;

  // helpers
  function automatic logic [2:0] bkh_popcount4(input logic [BKH_SECTORS-1:0] mask);
    return 3'(mask[0]) + 3'(mask[1]) + 3'(mask[2]) + 3'(mask[3]);
  endfunction

  function automatic logic [BKH_WLINE_W-1:0] bkh_window_line(input logic [BKH_LINE_W-1:0] line);
    return line[BKH_WLINE_W-1:0];
  endfunction

  function automatic logic [BKH_PAGE_W-1:0] bkh_page(input logic [BKH_LINE_W-1:0] line);
    return line[BKH_WLINE_W-1:4];
  endfunction

endpackage
