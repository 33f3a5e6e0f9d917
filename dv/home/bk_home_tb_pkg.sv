package bk_home_tb_pkg;
  import bk_home_pkg::*;

  // reference model
  import "DPI-C" function void bkh_ref_setup(
    input int agents,
    input int snoops_max,
    input longint completion_bound
  );
  import "DPI-C" function void bkh_ref_time(input longint cycle);
  import "DPI-C" function void bkh_ref_trace(input int line);
  import "DPI-C" function void bkh_ref_release(input longint cycle);
  import "DPI-C" function void bkh_ref_set_bound(input longint cycles);
  import "DPI-C" function void bkh_ref_pattern(
    input int line,
    input int sector,
    input int version,
    output bit [511:0] data
  );
  import "DPI-C" function int bkh_ref_decode_half(
    input int line,
    input int sector,
    input int half,
    input bit [255:0] data
  );
  import "DPI-C" function int bkh_ref_decode(
    input int line,
    input int sector,
    input bit [511:0] data
  );
  import "DPI-C" function int bkh_ref_request(
    input int agent,
    input int txn,
    input int op,
    input int line,
    input int mask,
    input int nodata,
    input int bad
  );
  import "DPI-C" function int bkh_ref_grant(
    input int agent,
    input int txn,
    input int granted,
    input int excl,
    input int datamask,
    input int status,
    input int version0,
    input int version1,
    input int version2,
    input int version3
  );
  import "DPI-C" function int bkh_ref_comp_ack(
    input int agent,
    input int txn,
    input int mask
  );
  import "DPI-C" function int bkh_ref_write(
    input int agent,
    input int line,
    input int sector
  );
  import "DPI-C" function int bkh_ref_drop(
    input int agent,
    input int line,
    input int sector
  );
  import "DPI-C" function int bkh_ref_writeback(
    input int agent,
    input int txn,
    input int line,
    input int mask
  );
  import "DPI-C" function int bkh_ref_wb_ack(
    input int agent,
    input int txn
  );
  import "DPI-C" function int bkh_ref_snoop(
    input int agent,
    input int op,
    input int id,
    input int line,
    input int mask
  );
  import "DPI-C" function int bkh_ref_snoop_resp(
    input int agent,
    input int id,
    input int kept_s,
    input int datamask,
    input int wbpend,
    input int error
  );
  import "DPI-C" function int bkh_ref_mem_write(
    input int line,
    input int sector,
    input bit [511:0] data,
    input int failed
  );
  import "DPI-C" function void bkh_ref_mem_read(
    input int line,
    input int sector,
    input int failed
  );
  import "DPI-C" function int bkh_ref_dev_write(
    input int agent,
    input int line,
    input int sector
  );
  import "DPI-C" function int bkh_ref_final();
  import "DPI-C" function void bkh_ref_reset();
  import "DPI-C" function longint bkh_ref_stat(input string name);

  localparam int AGENTS_MAX = 16;
  localparam int MSHRS = 128;
  localparam int WB_IDS = 128;

  typedef enum logic [1:0] {
    ST_I = 2'd0,
    ST_S = 2'd1,
    ST_E = 2'd2,
    ST_M = 2'd3
  } sector_state_e;

  // what an agent does, and how hard it pushes; the tests set these before and during a run
  typedef struct {
    bit      enable;
    int      rate;
    int      weight_rd_shared;
    int      weight_rd_own;
    int      weight_upgrade;
    int      weight_writeback;
    int      weight_drop;
    int      weight_flip;
    int      write_sectors;
    longint  line_base;
    int      line_count;
    // distance between the lines of the range, in lines
    longint  line_stride;
    bit      sweep;
    bit      single_sector;
    int      max_outstanding;
    int      ack_delay;
    int      snoop_delay;
    int      victim_delay;
    int      rsp_stall;
    int      snp_stall;
    int      req_gap;
    int      flip_hold;
    longint  flip_base;
    int      flip_lines;
    // exact timing for directed tests. While ack_hold is set, up to ack_pass_count acknowledges
    // of txn ack_pass_txn still go.
    bit      req_hold;
    bit      ack_hold;
    int      ack_pass_txn;
    int      ack_pass_count;
    bit      ack_split;
    // acknowledges of one txn that are due go in one message
    bit      ack_merge;
    int      txn_limit;
    // request flits queued before the next directed command waits
    int      command_room;
  } agent_knobs_t;

  agent_knobs_t knobs[AGENTS_MAX];

  // memory model
  typedef struct {
    int read_min;
    int read_max;
    int write_min;
    int write_max;
    int read_err;
    int write_err;
    int ar_stall;
    int aw_stall;
    int w_stall;
    int r_stall;
    int b_stall;
    // B responses of writes to b_hold_line wait while b_hold is set
    bit b_hold;
    logic [BKH_LINE_W-1:0] b_hold_line;
    // percent of B responses and last R beats followed in the next cycle by a stray one of the same id
    int b_repeat;
    int r_repeat;
  } mem_knobs_t;

  mem_knobs_t mem_knobs;

  // directed work for an agent, taken in order; a command that cannot start yet stays at the head
  typedef enum int {
    CMD_REQUEST,
    CMD_WRITEBACK,
    CMD_DROP,
    CMD_FLIP,
    CMD_BAD_REQUEST,
    CMD_RAW_SRSP,
    CMD_RAW_WRITEBACK
  } command_kind_e;

  typedef struct {
    command_kind_e      kind;
    bkh_req_op_e        op;
    logic [BKH_LINE_W-1:0] line;
    logic [3:0]         mask;
    int                 agent_field;
    int                 txn;
    bk_home_srsp_flit_t srsp;
  } command_t;

  command_t commands[AGENTS_MAX][$];

  // a test that takes an agent's channels over queues the flits to send and finds what the home sent
  bit                 manual[AGENTS_MAX];
  bk_home_req_flit_t  manual_req[AGENTS_MAX][$];
  bk_home_srsp_flit_t manual_srsp[AGENTS_MAX][$];
  bk_home_rsp_flit_t  manual_rsp[AGENTS_MAX][$];
  bk_home_snp_t       manual_snp[AGENTS_MAX][$];

  function automatic void order(input int agent, input command_kind_e kind, input logic [BKH_LINE_W-1:0] line,
                                input logic [3:0] mask = 4'h1, input bkh_req_op_e op = BKH_REQ_RD_SHARED,
                                input int agent_field = -1);
    command_t command;
    command.kind = kind;
    command.op = op;
    command.line = line;
    command.mask = mask;
    command.agent_field = agent_field < 0 ? agent : agent_field;
    command.txn = -1;
    command.srsp = '0;
    commands[agent].push_back(command);
  endfunction

  // device memory, one 512-bit word a sector, keyed by line and sector; the memory model and
  // the device-bias writes of a flip owner share it
  bit [511:0] mem_store[logic [BKH_LINE_W+1:0]];

  // window and counters shared by the bench
  logic [BKH_BASE_W-1:0] window_base = 20'h0_0a5c;
  longint cycle;
  // 0 window off, 1 being written, 2 on; a request taken while it is written may be refused
  int window_state;
  int max_snoops_open[AGENTS_MAX];
  int errors_seen;
  int agent_errors;

  // per agent counts for the figures and the directed tests
  int sent_requests[AGENTS_MAX];
  int got_grants[AGENTS_MAX];
  int got_error_grants[AGENTS_MAX];
  int got_snoops[AGENTS_MAX];
  int got_wb_acks[AGENTS_MAX];
  int open_work[AGENTS_MAX];
  int flips_done[AGENTS_MAX];
  int flips_failed[AGENTS_MAX];
  longint taken_by_op[8];

  function automatic logic [BKH_LINE_W-1:0] window_line(input longint index);
    return {window_base, BKH_WLINE_W'(index)};
  endfunction

  function automatic agent_knobs_t quiet_agent();
    agent_knobs_t k;
    k.enable = 0;
    k.rate = 0;
    k.weight_rd_shared = 4;
    k.weight_rd_own = 2;
    k.weight_upgrade = 2;
    k.weight_writeback = 2;
    k.weight_drop = 1;
    k.weight_flip = 0;
    k.write_sectors = 1;
    k.line_base = 0;
    k.line_count = 64;
    k.line_stride = 1;
    k.sweep = 0;
    k.single_sector = 0;
    k.max_outstanding = 16;
    k.ack_delay = 20;
    k.snoop_delay = 8;
    k.victim_delay = 8;
    k.rsp_stall = 0;
    k.snp_stall = 0;
    k.req_gap = 0;
    k.flip_hold = 200;
    k.flip_base = 0;
    k.flip_lines = 0;
    k.req_hold = 0;
    k.ack_hold = 0;
    k.ack_pass_txn = -1;
    k.ack_pass_count = 0;
    k.ack_split = 0;
    k.ack_merge = 0;
    k.txn_limit = MSHRS;
    k.command_room = 8;
    return k;
  endfunction

  function automatic mem_knobs_t plain_memory();
    mem_knobs_t k;
    k.read_min = 20;
    k.read_max = 60;
    k.write_min = 20;
    k.write_max = 80;
    k.read_err = 0;
    k.write_err = 0;
    k.ar_stall = 0;
    k.aw_stall = 0;
    k.w_stall = 0;
    k.r_stall = 0;
    k.b_stall = 0;
    k.b_hold = 0;
    k.b_hold_line = '0;
    k.b_repeat = 0;
    k.r_repeat = 0;
    return k;
  endfunction

  function automatic bit chance(input int percent);
    return $urandom_range(99) < percent;
  endfunction

endpackage
