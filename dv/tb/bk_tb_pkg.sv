// bench records carry whole messages and requests, of which each check reads only some fields
/* verilator lint_off UNUSEDSIGNAL */
// each build of the bench uses a part of the shared definitions
/* verilator lint_off UNUSEDPARAM */
package bk_tb_pkg;
  import bk_pkg::*;

  // reference model and backing store
  import "DPI-C" function int bk_dpi_init(input longint seed);
  import "DPI-C" function void bk_dpi_set_limit(input int max_configs);
  import "DPI-C" function int bk_dpi_write_begin(
    input int source,
    input longint sector_addr,
    input int kind,
    input bit [511:0] data,
    input longint strb
  );
  import "DPI-C" function int bk_dpi_write_end(input int handle);
  import "DPI-C" function int bk_dpi_write_abort(input int handle);
  import "DPI-C" function int bk_dpi_read_begin(
    input int source,
    input longint sector_addr
  );
  import "DPI-C" function int bk_dpi_read_end(
    input int handle,
    input bit [511:0] data
  );
  import "DPI-C" function void bk_dpi_read_cancel(input int handle);
  import "DPI-C" function int bk_dpi_observe(
    input longint sector_addr,
    input bit [511:0] data
  );
  import "DPI-C" function int bk_dpi_final(
    input longint sector_addr,
    input bit [511:0] data
  );
  import "DPI-C" function void bk_dpi_resync();
  import "DPI-C" function void bk_dpi_allow_store(input longint sector_addr);
  import "DPI-C" function void bk_dpi_set_droppable(
    input longint sector_addr,
    input int on
  );
  import "DPI-C" function int bk_dpi_sector_count();
  import "DPI-C" function longint bk_dpi_sector_addr(input int index);
  import "DPI-C" function int bk_dpi_pending(input longint sector_addr);
  import "DPI-C" function void bk_dpi_explain(
    input longint sector_addr,
    input bit [511:0] seen
  );
  import "DPI-C" function void bk_dpi_stats(
    output longint checks,
    output longint saturations,
    output longint max_configs
  );
  import "DPI-C" function void bk_dpi_store_read(
    input longint sector_addr,
    output bit [511:0] data
  );
  import "DPI-C" function void bk_dpi_store_write(
    input longint sector_addr,
    input bit [511:0] data,
    input longint strb
  );
  import "DPI-C" function int bk_dpi_fp32_of_int(input int value);
  import "DPI-C" function int bk_dpi_fp32_add(
    input int old_bits,
    input int addend_bits
  );

  localparam int REF_OK = 0;
  localparam int REF_MISMATCH = 1;
  localparam int REF_ORDER = 2;
  localparam int REF_SATURATED = 3;

  localparam int KIND_WRITE = 1;
  localparam int KIND_FP32 = 2;
  localparam int KIND_INT32 = 3;

  localparam int AGENTS = 2;
  localparam int ENGINES = AGENTS * BK_PORTS;
  localparam int THIRD_AGENT = 2;
  localparam int THIRD_SOURCE = ENGINES;

  // engine traffic
  typedef enum int {
    ENG_IDLE,
    ENG_RANDOM,
    ENG_DIRECTED
  } eng_mode_e;

  typedef struct packed {
    logic [2:0]           opcode;
    logic [BK_ADDR_W-1:0] addr;
    logic [8:0]           len;
    logic [3:0][511:0]    data;
    logic [3:0][63:0]     strb;
    logic                 expect_error;
  } tb_req_t;

  typedef struct {
    int read_pct;
    int write_pct;
    int fp_pct;
    int int_pct;
    int full_line_pct;
    int random_len_pct;
    int error_pct;
    int base_line;
    int lines;
    int stride;
    int hot_lines;
    int hot_pct;
    int max_outstanding;
    int valid_gap_pct;
    int rsp_stall_pct;
    int fixed_sector;
  } eng_cfg_t;

  eng_mode_e eng_mode[ENGINES];
  eng_cfg_t eng_cfg[ENGINES];
  tb_req_t dir_q[ENGINES][$];
  bit rsp_hold[ENGINES];

  longint eng_accepted[ENGINES];
  longint eng_completed[ENGINES];
  longint eng_beats[ENGINES];
  longint eng_err_rsp[ENGINES];
  int eng_outstanding[ENGINES];
  longint eng_max_age[ENGINES];
  longint eng_max_store_age[ENGINES];
  longint eng_lat_first_min[ENGINES];
  longint eng_lat_first_max[ENGINES];
  longint eng_last_lat_first[ENGINES];
  longint eng_first_accept[ENGINES];
  longint first_ready_cycle[ENGINES];

  // host model
  typedef enum int {
    THIRD_READ,
    THIRD_OWN,
    THIRD_SNOOP_INV,
    THIRD_SNOOP_SHARED
  } third_op_e;

  typedef struct packed {
    third_op_e            op;
    logic [BK_LINE_W-1:0] line;
    logic [3:0]           mask;
    logic                 broadcast;
    logic                 write;
  } third_req_t;

  int host_rt = 200;
  int host_third_permille = 0;
  int host_grant_err_pct = 0;
  int host_broadcast_pct = 25;
  bit host_grant_e = 1;
  int host_req_stall_pct = 0;
  int host_split_pct = 25;
  int host_upgrade_data_pct = 20;
  int host_third_base_line = 0;
  int host_third_lines = 64;
  int host_third_stride = 1;
  third_req_t third_q[$];
  // a request for one of these lines lets a third-agent transaction go ahead of it
  third_req_t race_q[$];

  // a request of this agent for this line waits this many cycles before the host orders it
  typedef struct packed {
    int                   agent;
    logic [BK_LINE_W-1:0] line;
    int                   cycles;
  } defer_t;

  defer_t defer_q[$];

  // messages the block must drop and record as errors
  typedef enum int {
    INJECT_GRANT_IDLE,
    INJECT_WB_ACK_IDLE,
    INJECT_BAD_FLIT
  } inject_e;

  typedef struct packed {
    inject_e             kind;
    logic [BK_TXN_W-1:0] txn;
  } inject_t;

  inject_t inject_q[AGENTS][$];
  logic [3:0] inject_granted[AGENTS] = '{default: 4'b0001};
  // sectors of an injected grant whose data follows
  logic [3:0] inject_datamask[AGENTS] = '{default: 4'b0000};
  // sectors added with their data to the agent's next read-shared or read-own grant, never held by it
  logic [3:0] grant_extra[AGENTS] = '{default: 4'b0000};
  // OK grant sectors that the host model sent for nothing outstanding, which the block drops
  longint dropped_grant_sectors[AGENTS] = '{default: 0};

  // write-back acknowledges sent no sooner than a given cycle, for tracker entries not in use
  typedef struct packed {
    logic [BK_TXN_W-1:0] txn;
    longint              at;
  } timed_ack_t;

  timed_ack_t timed_ack_q[AGENTS][$];
  // snoops sent outside the host's ordering, and their responses
  bk_snp_t raw_snoop_q[AGENTS][$];
  bk_srsp_flit_t raw_snoop_rsp[AGENTS][$];
  bit inject_wrong_sector[AGENTS];
  logic irq_level[AGENTS];

  longint host_bytes_in[AGENTS];
  longint host_bytes_out[AGENTS];
  longint host_grants[AGENTS];
  longint host_granted[AGENTS];
  longint host_wb_sectors[AGENTS];
  longint host_writebacks[AGENTS];
  longint host_snoops[AGENTS];
  longint host_wbpend_seen[AGENTS];
  longint snoop_lat_max[AGENTS];
  longint snoop_lat_sum[AGENTS];
  longint snoop_lat_count[AGENTS];
  int host_busy;
  int host_waiting;
  int host_queued;
  longint host_req_log_line[$];
  logic [3:0] host_req_log_mask[$];
  bk_hreq_op_e host_req_log_op[$];
  int host_req_log_agent[$];

  // registers
  typedef struct packed {
    logic        write;
    logic [11:0] addr;
    logic [31:0] data;
  } apb_cmd_t;

  typedef struct packed {
    logic [31:0] data;
    logic        error;
    logic        done;
    longint      cycle;
  } apb_rsp_t;

  apb_cmd_t apb_q[AGENTS][$];
  apb_rsp_t apb_result[AGENTS][$];
  bit apb_busy[AGENTS];
  logic [3:0] apb_strobe[AGENTS] = '{default: 4'hf};

  // device memory
  int mem_latency = 120;
  int mem_err_pct = 0;
  // response of every injected error, SLVERR or DECERR
  logic [1:0] mem_err_resp = 2'b10;
  int mem_b_latency = 120;
  // B responses wait until this cycle, so that a test can release them back to back
  longint mem_b_release[AGENTS];
  int mem_b_due[AGENTS];

  typedef struct {
    longint               cycle;
    int                   agent;
    bk_hreq_op_e          op;
    logic [BK_TXN_W-1:0]  txn;
    logic [BK_LINE_W-1:0] line;
    logic [3:0]           mask;
    bit                   nodata;
  } host_trace_t;

  typedef struct {
    longint               cycle;
    bit                   write;
    logic [6:0]           id;
    logic [BK_LINE_W-1:0] line;
    logic [3:0]           mask;
    logic [1:0]           resp;
  } mem_trace_t;

  // address and response traces, and the faults the device memory is told to inject
  host_trace_t host_req_trace[$];
  mem_trace_t mem_ar_trace[AGENTS][$];
  mem_trace_t mem_aw_trace[AGENTS][$];
  mem_trace_t mem_b_trace[AGENTS][$];
  longint mem_fail_read[AGENTS][$];
  longint mem_fail_write[AGENTS][$];
  int mem_stray_r[AGENTS];
  int mem_stray_b[AGENTS];
  longint mem_r_okay[AGENTS];
  longint mem_r_error[AGENTS];
  longint mem_w_dirty[AGENTS];
  longint mem_errors_injected[AGENTS];
  longint mem_reads_open_sum[AGENTS];
  longint mem_r_stall[AGENTS];
  longint mem_r_idle[AGENTS];

  // bias of every window page the tests touched, as far as the tests know
  typedef enum int {
    PAGE_HOST,
    PAGE_TO_DEVICE,
    PAGE_DEVICE,
    PAGE_TO_HOST
  } page_bias_e;

  page_bias_e page_bias[AGENTS][int];
  logic [BK_LINE_W-1:20] window_base = 20'd1;
  bit window_on[AGENTS];
  bit eng_err_ok[ENGINES];

  // cycles an accepted request may wait with its response channel open
  longint wd_bound = 20000;

  // the completion bound, counted by the engine model from the acceptance or from the last time the
  // port's response ready and the instance's host and AXI ready inputs rose, whichever is later; zero
  // turns the check off
  longint eng_bound = 0;
  longint eng_bound_checks[ENGINES];
  longint eng_bound_over[ENGINES];
  longint eng_bound_worst[ENGINES];

  longint cycle;
  int tb_errors;
  bit tb_trace;

  function automatic void tb_error(input string message);
    tb_errors++;
    if (tb_errors <= 50) $error("[%0d] %s", cycle, message);
  endfunction

  function automatic void clear_stats();
    tb_errors = 0;
    for (int key = 0; key < ENGINES; key++) begin
      eng_accepted[key] = 0;
      eng_completed[key] = 0;
      eng_beats[key] = 0;
      eng_err_rsp[key] = 0;
      eng_max_age[key] = 0;
      eng_max_store_age[key] = 0;
      eng_lat_first_min[key] = 0;
      eng_lat_first_max[key] = 0;
      eng_last_lat_first[key] = 0;
      eng_bound_checks[key] = 0;
      eng_bound_over[key] = 0;
      eng_bound_worst[key] = 0;
    end
    for (int a = 0; a < AGENTS; a++) begin
      host_bytes_in[a] = 0;
      host_bytes_out[a] = 0;
      host_grants[a] = 0;
      host_granted[a] = 0;
      host_wb_sectors[a] = 0;
      host_writebacks[a] = 0;
      host_snoops[a] = 0;
      snoop_lat_max[a] = 0;
      snoop_lat_sum[a] = 0;
      snoop_lat_count[a] = 0;
      inject_wrong_sector[a] = 0;
    end
  endfunction

  function automatic bit rand_pct(input int pct);
    return $urandom_range(99) < pct;
  endfunction

  function automatic logic [BK_LINE_W-1:0] line_of(input int line);
    return {{(BK_LINE_W - 32) {1'b0}}, line};
  endfunction

  function automatic longint sector_key(input logic [BK_LINE_W-1:0] line, input int sector);
    return longint'({line, 2'(sector), 6'd0});
  endfunction

  // bytes [addr, addr + len) of one sector
  function automatic logic [63:0] range_strobe(input logic [BK_ADDR_W-1:0] addr, input logic [8:0] len,
                                               input int sector);
    // kept as a function of its own, because Verilator unrolls the byte loop at every call
    /*verilator no_inline_task*/
    logic [63:0] strobe;
    int first_byte;
    int last_byte;
    first_byte = int'(addr[7:0]);
    last_byte  = first_byte + int'(len) - 1;
    for (int b = 0; b < 64; b++) begin
      int offset;
      offset = sector * 64 + b;
      strobe[b] = (offset >= first_byte) && (offset <= last_byte);
    end
    return strobe;
  endfunction

  function automatic bit request_is_bad(input tb_req_t request);
    /*verilator no_inline_task*/
    int first_byte;
    logic [BK_SECTORS-1:0] mask;
    first_byte = int'(request.addr[7:0]);
    if (request.opcode > 3'd3) return 1;
    if (request.len == 0 || request.len > 9'd256) return 1;
    if (first_byte + int'(request.len) > 256) return 1;
    if (request.opcode == BK_OP_ADD_FP32 || request.opcode == BK_OP_ADD_INT32) begin
      if (request.addr[1:0] != 0 || request.len[1:0] != 0) return 1;
      mask = bk_sector_mask(request.addr[7:0], request.len);
      for (int s = 0; s < 4; s++) begin
        if (!mask[s]) continue;
        for (int lane = 0; lane < 16; lane++) begin
          logic [3:0] lane_strobe;
          logic [3:0] lane_range;
          lane_strobe = request.strb[s][lane*4+:4];
          lane_range  = 4'(range_strobe(request.addr, request.len, s) >> (lane * 4));
          if (lane_range == 4'hf && lane_strobe != 4'h0 && lane_strobe != 4'hf) return 1;
        end
      end
    end
    return 0;
  endfunction

  // flits a request carries: one for a read or a reserved opcode, else one per sector up to the line end
  function automatic int request_flits(input tb_req_t request);
    int first_sector;
    int last_byte;
    if (request.opcode == BK_OP_READ || request.opcode > 3'd3 || request.len == 0) return 1;
    first_sector = int'(request.addr[7:6]);
    last_byte = int'(request.addr[7:0]) + int'(request.len) - 1;
    if (last_byte > 255) last_byte = 255;
    return last_byte / 64 - first_sector + 1;
  endfunction

endpackage
