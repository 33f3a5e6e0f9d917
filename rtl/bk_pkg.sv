package bk_pkg;

  // geometry
  localparam int unsigned BK_ADDR_W = 48;
  localparam int unsigned BK_LINE_W = 40;
  localparam int unsigned BK_SECTORS = 4;
  localparam int unsigned BK_SECTOR_BYTES = 64;
  localparam int unsigned BK_SECTOR_BITS = 512;
  localparam int unsigned BK_FLIT_BITS = 256;
  localparam int unsigned BK_PORTS = 4;
  localparam int unsigned BK_PIPES = 2;
  localparam int unsigned BK_ENG_ID_W = 6;
  localparam int unsigned BK_AGENT_W = 4;
  localparam int unsigned BK_TXN_W = 8;
  localparam int unsigned BK_SNP_ID_W = 8;
  localparam int unsigned BK_AXI_ID_W = 7;
  localparam int unsigned BK_PAGE_W = 16;

  // snoops the host may have outstanding to the block
  localparam int unsigned BK_SNOOPS_OUT = 8;

  // field widths sized for the full configuration; reduced builds use the low bits
  localparam int unsigned BK_SET_W = 7;
  localparam int unsigned BK_WAY_W = 4;
  localparam int unsigned BK_MSHR_W = 7;
  localparam int unsigned BK_VICTIM_W = 3;
  localparam int unsigned BK_TRACKER_W = 7;
  localparam int unsigned BK_SDB_W = 5;
  localparam int unsigned BK_WAIT_W = 3;
  localparam int unsigned BK_TAG_READ_COPIES = 2;

  // fixed slot schedule, in cycles after the arbitration cycle or the fill booking cycle
  localparam int unsigned BK_BANK_OFS = 3;
  localparam int unsigned BK_RET_OFS = 4;
  localparam int unsigned BK_RMW_LAT = 5;
  localparam int unsigned BK_FILL_RD_OFS = 7;
  // the fill pass registers the bank and store data before its merge, one cycle more than a pick's
  localparam int unsigned BK_FILL_WR_OFS = BK_FILL_RD_OFS + BK_RMW_LAT + 1;
  localparam int unsigned BK_FILL_RET_OFS = BK_FILL_WR_OFS + 1;
  // device fills in flight that the tag pipes check: the fill head, the booking and the pass stages
  localparam int unsigned BK_FILL_FLIGHT = BK_FILL_WR_OFS + 1;
  localparam int unsigned BK_HORIZON = 16;

  localparam int unsigned BK_EVT_SOURCES = 7;
  localparam int unsigned BK_ERR_SOURCES = 4;
  localparam int unsigned BK_PAGE_LINE_W = BK_LINE_W - 4;
  localparam logic [31:0] BK_ID_VALUE = 32'h424b_4301;

  typedef struct packed {
    int unsigned sets;
    int unsigned ways;
    int unsigned mshrs;
    int unsigned victims;
    int unsigned trackers;
    int unsigned sdb_slots;
    int unsigned wait_depth;
    int unsigned rsp_depth;
    int unsigned queue_depth;
    int unsigned bias_pages;
    int unsigned init_cycles;
  } bk_cfg_t;

  localparam bk_cfg_t BK_CFG_DEFAULT = '{
      sets: 128,
      ways: 16,
      mshrs: 128,
      victims: 8,
      trackers: 128,
      sdb_slots: 32,
      wait_depth: 8,
      rsp_depth: 8,
      queue_depth: 4,
      bias_pages: 65536,
      init_cycles: 256
  };

  // reduced size for proofs and quick tests
  localparam bk_cfg_t BK_CFG_SMALL = '{
      sets: 8,
      ways: 4,
      mshrs: 8,
      victims: 2,
      trackers: 8,
      sdb_slots: 8,
      wait_depth: 4,
      rsp_depth: 8,
      queue_depth: 2,
      bias_pages: 256,
      init_cycles: 16
  };

  // Layout at reduced size. Every array that passes 4,096 bits in the full build still does, so each keeps
  // its macros.
  localparam bk_cfg_t BK_CFG_REDUCED = '{
      sets: 32,
      ways: 8,
      mshrs: 32,
      victims: 8,
      trackers: 32,
      sdb_slots: 32,
      wait_depth: 4,
      rsp_depth: 8,
      queue_depth: 4,
      bias_pages: 65536,
      init_cycles: 256
  };

  function automatic int unsigned bk_clog2(input int unsigned value);
    int unsigned result;
    result = 0;
    while ((1 << result) < value) result++;
    return (result == 0) ? 1 : result;
  endfunction

  // engine port
  typedef enum logic [2:0] {
    BK_OP_READ      = 3'd0,
    BK_OP_WRITE     = 3'd1,
    BK_OP_ADD_FP32  = 3'd2,
    BK_OP_ADD_INT32 = 3'd3
  } bk_eng_op_e;

  typedef enum logic {
    BK_STATUS_OK  = 1'b0,
    BK_STATUS_ERR = 1'b1
  } bk_status_e;

  typedef struct packed {
    logic [BK_ENG_ID_W-1:0]      id;
    logic [2:0]                  opcode;
    logic [BK_ADDR_W-1:0]        addr;
    logic [8:0]                  len;
    logic [BK_SECTOR_BITS-1:0]   data;
    logic [BK_SECTOR_BYTES-1:0]  strb;
  } bk_eng_req_t;

  typedef struct packed {
    logic [BK_ENG_ID_W-1:0]     id;
    logic [1:0]                 sector;
    bk_status_e                 status;
    logic [BK_SECTOR_BITS-1:0]  data;
    logic                       last;
  } bk_eng_rsp_t;

  // coherence state of a sector
  typedef enum logic [1:0] {
    BK_I = 2'd0,
    BK_S = 2'd1,
    BK_E = 2'd2,
    BK_M = 2'd3
  } bk_state_e;

  // host port
  typedef enum logic [2:0] {
    BK_HREQ_RD_SHARED = 3'd0,
    BK_HREQ_RD_OWN    = 3'd1,
    BK_HREQ_UPGRADE   = 3'd2,
    BK_HREQ_WRITEBACK = 3'd3,
    BK_HREQ_RELEASE   = 3'd4
  } bk_hreq_op_e;

  // transaction numbers at and above this one belong to the bias-flip sequencer
  localparam logic [BK_TXN_W-1:0] BK_TXN_FLIP_BASE = 8'd128;

  typedef enum logic {
    BK_HRSP_GRANT  = 1'b0,
    BK_HRSP_WB_ACK = 1'b1
  } bk_hrsp_op_e;

  typedef enum logic {
    BK_SNP_INV    = 1'b0,
    BK_SNP_SHARED = 1'b1
  } bk_snp_op_e;

  typedef enum logic {
    BK_SRSP_SNOOP   = 1'b0,
    BK_SRSP_COMPACK = 1'b1
  } bk_srsp_op_e;

  typedef struct packed {
    logic [BK_AGENT_W-1:0]    agent;
    bk_hreq_op_e              op;
    logic [BK_TXN_W-1:0]      txn;
    logic [BK_LINE_W-1:0]     line;
    logic [BK_SECTORS-1:0]    mask;
    logic                     nodata;
    logic [1:0]               sector;
    logic                     half;
    logic                     last;
    logic [BK_FLIT_BITS-1:0]  data;
  } bk_hreq_flit_t;

  typedef struct packed {
    logic [BK_AGENT_W-1:0]    agent;
    bk_hrsp_op_e              op;
    logic [BK_TXN_W-1:0]      txn;
    logic [BK_SECTORS-1:0]    granted;
    logic [BK_SECTORS-1:0]    excl;
    logic [BK_SECTORS-1:0]    datamask;
    bk_status_e               status;
    logic [1:0]               sector;
    logic                     half;
    logic                     last;
    logic [BK_FLIT_BITS-1:0]  data;
  } bk_hrsp_flit_t;

  typedef struct packed {
    logic [BK_AGENT_W-1:0]   agent;
    bk_snp_op_e              op;
    logic [BK_SNP_ID_W-1:0]  id;
    logic [BK_LINE_W-1:0]    line;
    logic [BK_SECTORS-1:0]   mask;
  } bk_snp_t;

  typedef struct packed {
    logic [BK_AGENT_W-1:0]    agent;
    bk_srsp_op_e              op;
    logic [BK_SNP_ID_W-1:0]   id;
    logic [BK_SECTORS-1:0]    mask;
    logic [BK_SECTORS-1:0]    kept_s;
    logic [BK_SECTORS-1:0]    datamask;
    logic [BK_SECTORS-1:0]    wbpend;
    logic                     error;
    logic [1:0]               sector;
    logic                     half;
    logic                     last;
    logic [BK_FLIT_BITS-1:0]  data;
  } bk_srsp_flit_t;

  // axi4 manager
  typedef struct packed {
    logic [BK_AXI_ID_W-1:0]  id;
    logic [BK_ADDR_W-1:0]    addr;
    logic [7:0]              len;
    logic [2:0]              size;
    logic [1:0]              burst;
  } bk_axi_ax_t;

  typedef struct packed {
    logic [BK_SECTOR_BITS-1:0]   data;
    logic [BK_SECTOR_BYTES-1:0]  strb;
    logic                        last;
  } bk_axi_w_t;

  typedef struct packed {
    logic [BK_AXI_ID_W-1:0]     id;
    logic [BK_SECTOR_BITS-1:0]  data;
    logic [1:0]                 resp;
    logic                       last;
  } bk_axi_r_t;

  typedef struct packed {
    logic [BK_AXI_ID_W-1:0]  id;
    logic [1:0]              resp;
  } bk_axi_b_t;

  localparam logic [1:0] BK_AXI_BURST_INCR = 2'b01;
  localparam logic [2:0] BK_AXI_SIZE_64B = 3'd6;

  // operations that pass through a tag pipe
  typedef enum logic [2:0] {
    BK_KIND_REQ     = 3'd0,
    BK_KIND_SNOOP   = 3'd1,
    BK_KIND_CAPTURE = 3'd2,
    BK_KIND_MAINT   = 3'd3,
    BK_KIND_FLIP    = 3'd4,
    BK_KIND_PRIMARY = 3'd5
  } bk_kind_e;

  typedef enum logic [1:0] {
    BK_MAINT_FLUSH = 2'd0,
    BK_MAINT_INVAL = 2'd1,
    BK_MAINT_FLIP  = 2'd2
  } bk_maint_op_e;

  typedef struct packed {
    bk_kind_e                   kind;
    logic                       replay;
    logic [1:0]                 port;
    logic [BK_ENG_ID_W-1:0]     eng_id;
    bk_eng_op_e                 eng_op;
    logic [BK_LINE_W-1:0]       line;
    logic [BK_SECTORS-1:0]      mask;
    // sectors that an earlier pass served, while mask keeps the bank slots and store-data slots in step
    logic [BK_SECTORS-1:0]      served;
    logic [BK_SDB_W-1:0]        sdb_slot;
    logic [BK_WAIT_W-1:0]       wait_idx;
    bk_snp_op_e                 snp_op;
    logic [BK_SNP_ID_W-1:0]     snp_id;
    logic [BK_VICTIM_W-1:0]     victim;
    logic [BK_WAY_W-1:0]        way;
    logic [BK_MSHR_W-1:0]       mshr;
    bk_maint_op_e               maint_op;
  } bk_pipe_op_t;

  // bank command from a tag pipe, one per operation, sector k of mask served at +k
  typedef enum logic [2:0] {
    BK_BANK_READ    = 3'd0,
    BK_BANK_RMW     = 3'd1,
    BK_BANK_SNOOP   = 3'd2,
    BK_BANK_CAPTURE = 3'd3,
    BK_BANK_NONE    = 3'd4
  } bk_bank_op_e;

  typedef struct packed {
    bk_bank_op_e                op;
    logic [BK_SET_W-1:0]        set;
    logic [BK_WAY_W-1:0]        way;
    logic [BK_SECTORS-1:0]      booked;
    logic [BK_SECTORS-1:0]      hit;
    logic [BK_SECTORS-1:0]      fail;
    logic [BK_SECTORS-1:0]      alt_mask;
    logic [BK_WAY_W-1:0]        alt_way;
    logic [1:0]                 port;
    logic [BK_ENG_ID_W-1:0]     eng_id;
    bk_eng_op_e                 eng_op;
    logic [BK_SDB_W-1:0]        sdb_slot;
    logic [BK_SNP_ID_W-1:0]     snp_id;
    logic [BK_VICTIM_W-1:0]     victim;
    // bank of the first booked sector, none without a bank operation, and the way it reads
    logic [BK_SECTORS-1:0]      first_bank;
    logic [BK_WAY_W-1:0]        first_way;
  } bk_bank_cmd_t;

  // store data read from a port's store-data buffer
  typedef struct packed {
    logic [BK_SECTOR_BITS-1:0]   data;
    logic [BK_SECTOR_BYTES-1:0]  strb;
  } bk_st_data_t;

  // per-sector completion towards a port's response buffer
  typedef struct packed {
    logic [BK_ENG_ID_W-1:0]     eng_id;
    logic [1:0]                 sector;
    bk_status_e                 status;
    logic                       is_read;
    logic [BK_SECTOR_BITS-1:0]  data;
  } bk_ret_t;

  // bank data handed to the host agent or the victim buffer
  typedef struct packed {
    logic [BK_SNP_ID_W-1:0]     tag;
    logic [1:0]                 sector;
    logic [BK_SECTOR_BITS-1:0]  data;
  } bk_sector_data_t;

  // primary target of a sector request
  typedef struct packed {
    logic [1:0]              port;
    logic [BK_ENG_ID_W-1:0]  eng_id;
    bk_eng_op_e              eng_op;
    logic [BK_SDB_W-1:0]     sdb_slot;
  } bk_target_t;

  // tag pipe to MSHR file at T3
  typedef struct packed {
    logic                   alloc;
    logic [BK_SET_W-1:0]    set;
    logic [BK_WAY_W-1:0]    way;
    logic [BK_LINE_W-1:0]   line;
    logic                   device;
    logic [BK_SECTORS-1:0]  rd_shared;
    logic [BK_SECTORS-1:0]  rd_own;
    logic [BK_SECTORS-1:0]  upgrade;
    bk_target_t             target;
    logic [BK_SECTORS-1:0]  target_mask;
    logic                   wait_capture;
    logic [BK_VICTIM_W-1:0] victim;
    logic                   primary_replay;
  } bk_miss_t;

  typedef enum logic [2:0] {
    BK_WAIT_SECTOR  = 3'd0,
    BK_WAIT_ORDER   = 3'd1,
    BK_WAIT_VICTIM  = 3'd2,
    BK_WAIT_FLIP    = 3'd3,
    BK_WAIT_MSHR    = 3'd4,
    BK_WAIT_WAYS    = 3'd5,
    BK_WAIT_HOLD    = 3'd6
  } bk_wait_e;

  // tag pipe to wait buffer at T3: park an operation, or end a replay
  typedef struct packed {
    logic                   park;
    logic                   done;
    // a replay that ends by allocating an MSHR entry in a way of its set
    logic                   way_taken;
    bk_wait_e               reason;
    bk_pipe_op_t            op;
  } bk_park_t;

  // fill install into the state flops and the line release of an MSHR entry
  typedef struct packed {
    logic [BK_SET_W-1:0]    set;
    logic [BK_WAY_W-1:0]    way;
    logic [BK_LINE_W-1:0]   line;
    logic [BK_SECTORS-1:0]  mask;
    bk_state_e              state;
    logic                   error;
    logic                   hold_pending;
    logic                   release_line;
  } bk_install_t;

  // sector data from the host or device memory into the fill path
  typedef struct packed {
    logic [BK_MSHR_W-1:0]       txn;
    logic [1:0]                 sector;
    logic                       has_data;
    logic                       excl;
    bk_status_e                 status;
    logic                       last;
    logic [BK_SECTOR_BITS-1:0]  data;
  } bk_fill_t;

  // fill pass booked in the slot schedule
  typedef struct packed {
    logic [1:0]                 bank;
    logic                       need_ret;
    logic                       need_sdb;
    logic                       need_read;
    bk_target_t                 target;
    // the slots of the offer that the arbiter checks against, already masked by the valid
    logic [BK_SECTORS-1:0]      offer_read;
    logic [BK_PORTS-1:0]        offer_sdb;
    logic [BK_PORTS-1:0]        offer_ret;
  } bk_fill_book_t;

  // fill pass command to the data array, issued in the booking cycle
  typedef struct packed {
    logic [BK_SET_W-1:0]        set;
    logic [BK_WAY_W-1:0]        way;
    logic [1:0]                 sector;
    logic                       has_data;
    logic                       complete;
    logic                       ret;
    bk_status_e                 status;
    bk_target_t                 target;
    logic [BK_SECTOR_BITS-1:0]  data;
  } bk_fill_cmd_t;

  // ownership request from the MSHR file
  typedef struct packed {
    bk_hreq_op_e            op;
    logic [BK_TXN_W-1:0]    txn;
    logic [BK_LINE_W-1:0]   line;
    logic [BK_SECTORS-1:0]  mask;
    logic                   nodata;
  } bk_own_req_t;

  typedef struct packed {
    logic [BK_TXN_W-1:0]    txn;
    logic [BK_SECTORS-1:0]  mask;
    bk_status_e             status;
  } bk_ack_t;

  // device memory read request from the MSHR file
  typedef struct packed {
    logic [BK_MSHR_W-1:0]   txn;
    logic [BK_LINE_W-1:0]   line;
    logic [BK_SECTORS-1:0]  mask;
  } bk_mem_rd_t;

  // write-back from the victim buffer to device memory, one beat a sector
  typedef struct packed {
    logic [BK_TRACKER_W-1:0]     txn;
    logic [BK_LINE_W-1:0]        line;
    logic [BK_SECTORS-1:0]       mask;
    logic [1:0]                  sector;
    logic                        last;
    logic [BK_SECTOR_BITS-1:0]   data;
  } bk_mem_wb_t;

  typedef struct packed {
    logic [BK_TRACKER_W-1:0]  txn;
    bk_status_e               status;
  } bk_wb_done_t;

  // snoop outcome from a tag pipe at T3
  typedef struct packed {
    logic [BK_SNP_ID_W-1:0]  id;
    bk_snp_op_e              op;
    logic [BK_SECTORS-1:0]   mask;
    logic [BK_SECTORS-1:0]   kept_s;
    logic [BK_SECTORS-1:0]   bank_data;
    logic [BK_SECTORS-1:0]   victim_data;
    logic [BK_SECTORS-1:0]   wbpend;
    logic                    error;
  } bk_snp_res_t;

  // victim buffer and tracker lookup at T2
  typedef struct packed {
    logic [BK_SECTORS-1:0]   held;
    logic [BK_SECTORS-1:0]   captured;
    logic [BK_VICTIM_W-1:0]  victim;
    logic [BK_SET_W-1:0]     set;
    logic [BK_WAY_W-1:0]     way;
    logic [BK_SECTORS-1:0]   tracked;
  } bk_vb_look_t;

  // victim allocation from a tag pipe at T3
  typedef struct packed {
    logic [BK_LINE_W-1:0]   line;
    logic [BK_SET_W-1:0]    set;
    logic [BK_WAY_W-1:0]    way;
    logic [BK_SECTORS-1:0]  dirty;
    logic                   device;
  } bk_victim_alloc_t;

  // snoop taking sectors out of a victim entry at T3
  typedef struct packed {
    logic [BK_VICTIM_W-1:0]  victim;
    logic [BK_SECTORS-1:0]   take;
    logic [BK_SECTORS-1:0]   from_array;
    logic [BK_SNP_ID_W-1:0]  snp_id;
  } bk_victim_take_t;

  // outcome of a maintenance or flip probe at T3
  typedef struct packed {
    bk_maint_op_e           op;
    logic [BK_SET_W-1:0]    set;
    logic [BK_LINE_W-1:0]   line;
    logic                   more;
    logic                   busy;
  } bk_probe_res_t;

  // traffic events, summed by the register file
  typedef struct packed {
    logic [3:0] hits;
    logic [3:0] misses;
    logic [1:0] fills_host;
    logic [1:0] fills_mem;
    logic [2:0] wb_host;
    logic [2:0] wb_mem;
    logic [2:0] upgrades;
    logic [1:0] snoops;
    logic [2:0] snoop_data;
    logic [2:0] victim_hits;
    logic       flips;
    logic [1:0] errors;
  } bk_evt_t;

  typedef enum logic [3:0] {
    BK_ERR_NONE         = 4'd0,
    BK_ERR_GRANT_IDLE   = 4'd1,
    BK_ERR_GRANT_SECTOR = 4'd2,
    BK_ERR_WB_ACK       = 4'd3,
    BK_ERR_FLIT_COUNT   = 4'd4,
    BK_ERR_SNP_DEVICE   = 4'd5,
    BK_ERR_GRANT_STATUS = 4'd6,
    BK_ERR_AXI_READ     = 4'd7,
    BK_ERR_AXI_WRITE    = 4'd8,
    BK_ERR_FLIP_BUSY    = 4'd9,
    BK_ERR_AXI_ID       = 4'd10
  } bk_err_e;

  typedef struct packed {
    bk_err_e               code;
    logic [BK_ADDR_W-1:0]  addr;
  } bk_err_t;

  // helpers
  // sectors covered by a range, cut at the end of the line
  function automatic logic [BK_SECTORS-1:0] bk_sector_mask(input logic [7:0] offset,
                                                           input logic [8:0] len);
    logic [2:0] last_sector;
    logic [BK_SECTORS-1:0] mask;
    last_sector = 3'(({1'b0, offset} + len - 9'd1) >> 6);
    for (int s = 0; s < BK_SECTORS; s++) begin
      mask[s] = (offset[7:6] <= 2'(s)) && (last_sector >= 3'(s));
    end
    return mask;
  endfunction

  function automatic logic [2:0] bk_popcount4(input logic [BK_SECTORS-1:0] mask);
    return 3'(mask[0]) + 3'(mask[1]) + 3'(mask[2]) + 3'(mask[3]);
  endfunction

  // sector of the k-th set bit of mask
  function automatic logic [1:0] bk_nth_sector(input logic [BK_SECTORS-1:0] mask,
                                               input logic [1:0] k);
    logic [2:0] seen;
    logic [1:0] result;
    seen = 3'd0;
    result = 2'd0;
    for (int s = 0; s < BK_SECTORS; s++) begin
      if (mask[s]) begin
        if (seen == {1'b0, k}) result = 2'(s);
        seen = seen + 3'd1;
      end
    end
    return result;
  endfunction

  // position k of sector s within mask
  function automatic logic [1:0] bk_sector_rank(input logic [BK_SECTORS-1:0] mask,
                                                input logic [1:0] sector);
    logic [1:0] rank;
    rank = 2'd0;
    for (int s = 0; s < BK_SECTORS; s++) begin
      if (mask[s] && (2'(s) < sector)) rank = rank + 2'd1;
    end
    return rank;
  endfunction

endpackage
