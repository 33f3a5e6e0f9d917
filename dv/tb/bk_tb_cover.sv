// bench records carry whole messages and requests, of which each cover point reads only some fields
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
package bk_tb_cover_pkg;
  import bk_pkg::*;
  import bk_tb_pkg::*;

  // where a snoop was answered, per sector
  typedef enum int {
    COV_TAGS_M,
    COV_TAGS_E,
    COV_TAGS_S,
    COV_ABSENT,
    COV_MSHR,
    COV_UPGRADE,
    COV_VICTIM,
    COV_VICTIM_CAPTURED,
    COV_TRACKER,
    COV_DEVICE
  } cov_where_e;

  // rows of the race table
  typedef enum int {
    COV_RACE_UPGRADE_INV,
    COV_RACE_PENDING_RD_SHARED,
    COV_RACE_PENDING_RD_OWN,
    COV_RACE_VICTIM_BEFORE_CAPTURE,
    COV_RACE_VICTIM_CAPTURED,
    COV_RACE_WRITEBACK_SENT,
    COV_RACE_OTHER_SECTOR_UPGRADE,
    COV_RACE_DEVICE_LINE
  } cov_race_e;

  // sector state changes, by cause
  typedef enum int {
    COV_CAUSE_GRANT,
    COV_CAUSE_MEM_FILL,
    COV_CAUSE_STORE,
    COV_CAUSE_SNOOP,
    COV_CAUSE_WRITEBACK,
    COV_CAUSE_MEM_WRITE,
    COV_CAUSE_DROP
  } cov_cause_e;

  // a snoop as the tag pipe saw it at T2, filled in by the probe on the decision stage
  typedef struct packed {
    logic                        seen;
    logic                        hit;
    logic                        device;
    logic [BK_SECTORS-1:0][1:0]  state;
    logic [BK_SECTORS-1:0]       pending;
    logic [BK_SECTORS-1:0]       held;
    logic [BK_SECTORS-1:0]       captured;
    logic [BK_SECTORS-1:0]       tracked;
  } cov_snp_view_t;

  cov_snp_view_t cov_snp_view[AGENTS][256];

  // victim entries a snoop took from the array before capture, by agent and snoop id
  logic [BK_SECTORS-1:0] cov_snp_from_array[AGENTS][256];

  // MSHR entries in use as the host port and AXI read channel show them
  int cov_mshr_busy[AGENTS];

  // +cover_trace prints every sample, so that a simulator without a coverage database can count bins
  bit cov_trace;

  function automatic void cov_note(input string what);
    if (cov_trace) $display("[%0d] cover %s", cycle, what);
  endfunction

  // agent of a probe inside bk_cache, from the instance path of the bench
  function automatic int cov_agent_of(input string path);
    for (int i = 0; i + 8 <= path.len(); i++)
    if (path.substr(i, i + 6) == "g_inst[") return int'(path[i+7]) - int'("0");
    return -1;
  endfunction

endpackage

// snoops at the decision stage of a tag pipe: the tag state, the victim buffer and the tracker
// are internal, so the probe reads them from this unit's inputs
module bk_tb_cover_decide
  import bk_pkg::*;
  import bk_tb_pkg::*;
  import bk_tb_cover_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_DEFAULT
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       op_valid,
    input bk_pipe_op_t                                op,
    input logic        [CFG.ways-1:0]                 way_tag_equal,
    input logic        [CFG.ways-1:0][BK_SECTORS-1:0][1:0] way_state,
    input logic        [CFG.ways-1:0][BK_SECTORS-1:0] way_pending,
    input logic        [CFG.ways-1:0]                 way_active,
    input logic        [CFG.ways-1:0]                 way_device,
    input logic                                       bias_device,
    input logic        [BK_SECTORS-1:0]               held,
    input logic        [BK_SECTORS-1:0]               captured,
    input logic        [BK_SECTORS-1:0]               tracked,
    input logic                                       victim_take_valid,
    input bk_victim_take_t                            victim_take
);

  int agent;

  initial begin
    agent = cov_agent_of($sformatf("%m"));
    if (agent < 0 || agent >= AGENTS) tb_error($sformatf("cover probe %m: no agent in the instance path"));
  end

  always @(posedge clk) begin
    if (rst_n && op_valid && op.kind == BK_KIND_SNOOP && agent >= 0) begin
      cov_snp_view_t view;
      view = '0;
      view.seen = 1'b1;
      view.device = bias_device;
      view.held = held;
      view.captured = captured;
      view.tracked = tracked;
      // a way whose tag matches holds the line, whatever its sectors
      for (int w = 0; w < CFG.ways; w++) begin
        if (way_tag_equal[w] && (!view.hit || way_state[w] != 0)) begin
          view.hit = 1'b1;
          view.device |= way_device[w];
          view.state = way_state[w];
          view.pending = way_pending[w];
        end
      end
      cov_snp_view[agent][op.snp_id] = view;
    end
    if (rst_n && victim_take_valid && agent >= 0)
      cov_snp_from_array[agent][victim_take.snp_id] |= victim_take.take & victim_take.from_array;
  end

endmodule

// hit, miss and upgrade per operation, from the outcome of a tag pipe pass
module bk_tb_cover_access
  import bk_pkg::*;
  import bk_tb_pkg::*;
  import bk_tb_cover_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         bank_cmd_valid,
    input bk_bank_cmd_t bank_cmd,
    input logic         miss_valid,
    input bk_miss_t     miss
);

  localparam int OP_READ = int'(BK_OP_READ);
  localparam int OP_WRITE = int'(BK_OP_WRITE);
  localparam int OP_ADD_FP32 = int'(BK_OP_ADD_FP32);
  localparam int OP_ADD_INT32 = int'(BK_OP_ADD_INT32);
  localparam int OUT_HIT = 0;
  localparam int OUT_MISS = 1;
  localparam int OUT_UPGRADE = 2;

  int cov_op;

  // The probes take their values as sample arguments. Verilator 5.052 reads the module variables named
  // in a covergroup from one instance only, the same for every instance of a module built with the
  // same parameters, and these probes sit in both agents and both pipes.

  // one value per operation and outcome, because crosses cannot leave bins out in every simulator
  covergroup cg_cov_access with function sample (int op, int outcome);
    cp_op_outcome: coverpoint op * 4 + outcome {
      bins read_hit = {OP_READ * 4 + OUT_HIT};
      bins read_miss = {OP_READ * 4 + OUT_MISS};
      bins write_hit = {OP_WRITE * 4 + OUT_HIT};
      bins write_miss = {OP_WRITE * 4 + OUT_MISS};
      bins write_upgrade = {OP_WRITE * 4 + OUT_UPGRADE};
      bins add_fp32_hit = {OP_ADD_FP32 * 4 + OUT_HIT};
      bins add_fp32_miss = {OP_ADD_FP32 * 4 + OUT_MISS};
      bins add_fp32_upgrade = {OP_ADD_FP32 * 4 + OUT_UPGRADE};
      bins add_int32_hit = {OP_ADD_INT32 * 4 + OUT_HIT};
      bins add_int32_miss = {OP_ADD_INT32 * 4 + OUT_MISS};
      bins add_int32_upgrade = {OP_ADD_INT32 * 4 + OUT_UPGRADE};
    }
  endgroup

  covergroup cg_cov_miss_bias with function sample (int op, bit device);
    cp_op: coverpoint op {
      bins read = {OP_READ};
      bins write = {OP_WRITE};
      bins add_fp32 = {OP_ADD_FP32};
      bins add_int32 = {OP_ADD_INT32};
    }
    cp_bias: coverpoint device {bins host = {0}; bins device = {1};}
    x_op_bias: cross cp_op, cp_bias;
  endgroup

  cg_cov_access u_cov_access = new;
  cg_cov_miss_bias u_cov_miss_bias = new;

  always @(posedge clk) begin
    if (rst_n && bank_cmd_valid && bank_cmd.hit != 0 &&
        (bank_cmd.op == BK_BANK_READ || bank_cmd.op == BK_BANK_RMW)) begin
      cov_op = int'(bank_cmd.eng_op);
      u_cov_access.sample(cov_op, OUT_HIT);
      cov_note($sformatf("access op %0d hit", cov_op));
    end
    if (rst_n && miss_valid) begin
      cov_op = int'(miss.target.eng_op);
      if ((miss.rd_shared | miss.rd_own) != 0) begin
        u_cov_access.sample(cov_op, OUT_MISS);
        u_cov_miss_bias.sample(cov_op, miss.device);
        cov_note($sformatf("access op %0d miss device %0d", cov_op, miss.device));
      end
      if (miss.upgrade != 0) begin
        u_cov_access.sample(cov_op, OUT_UPGRADE);
        cov_note($sformatf("access op %0d upgrade", cov_op));
      end
    end
  end

endmodule

// replay requests of the wait buffers, which the ports cannot show, while the MSHR file is full
module bk_tb_cover_mshr
  import bk_pkg::*;
  import bk_tb_pkg::*;
  import bk_tb_cover_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_DEFAULT
) (
    input logic                clk,
    input logic                rst_n,
    input logic [BK_PIPES-1:0] mshr_avail_new,
    input logic [BK_PORTS-1:0] rep_valid      [BK_PIPES]
);

  int agent;
  int since_reset;
  int cov_replaying;
  bit cov_full;
  bit cov_no_entry;

  // sample arguments for the reason given in bk_tb_cover_access
  covergroup cg_cov_mshr_full with function sample (int replaying, bit full, bit no_entry);
    cp_full_replaying: coverpoint replaying iff (full) {bins ports[] = {[0 : 4]};}
    cp_no_entry_replaying: coverpoint replaying iff (no_entry) {bins ports[] = {[0 : 4]};}
  endgroup

  cg_cov_mshr_full u_cov_mshr_full = new;

  initial begin
    agent = cov_agent_of($sformatf("%m"));
    if (agent < 0 || agent >= AGENTS) tb_error($sformatf("cover probe %m: no agent in the instance path"));
  end

  // the file has no free entry during initialization, which is not the corner case
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_reset <= 0;
    else if (since_reset <= int'(CFG.init_cycles) + 8) since_reset <= since_reset + 1;
  end

  always @(posedge clk) begin
    if (rst_n && agent >= 0 && since_reset > int'(CFG.init_cycles) + 8) begin
      logic [BK_PORTS-1:0] waiting;
      waiting = '0;
      for (int p = 0; p < BK_PIPES; p++) waiting |= rep_valid[p];
      cov_replaying = int'(bk_popcount4(waiting));
      cov_full = cov_mshr_busy[agent] >= int'(CFG.mshrs);
      cov_no_entry = mshr_avail_new == '0;
      u_cov_mshr_full.sample(cov_replaying, cov_full, cov_no_entry);
      if (cov_full || cov_no_entry)
        cov_note($sformatf("mshr agent %0d full %0d no entry %0d replaying %0d", agent, cov_full, cov_no_entry,
                           cov_replaying));
    end
  end

endmodule

// functional coverage of one agent, from its host and AXI ports and the bench's history of each sector
module bk_tb_cover
  import bk_pkg::*;
  import bk_tb_pkg::*;
  import bk_tb_cover_pkg::*;
#(
    parameter int INST = 0,
    parameter bk_cfg_t CFG = BK_CFG_DEFAULT
) (
    input logic                clk,
    input logic                rst_n,
    input logic                host_req_valid,
    input bk_hreq_flit_t       host_req,
    input logic                host_req_ready,
    input logic                host_rsp_valid,
    input bk_hrsp_flit_t       host_rsp,
    input logic                host_rsp_ready,
    input logic                host_snp_valid,
    input bk_snp_t             host_snp,
    input logic                host_snp_ready,
    input logic                host_srsp_valid,
    input bk_srsp_flit_t       host_srsp,
    input logic                host_srsp_ready,
    input logic                axi_ar_valid,
    input bk_axi_ax_t          axi_ar,
    input logic                axi_ar_ready,
    input logic                axi_r_valid,
    input bk_axi_r_t           axi_r,
    input logic                axi_r_ready,
    input logic                axi_aw_valid,
    input bk_axi_ax_t          axi_aw,
    input logic                axi_aw_ready,
    input logic                axi_w_valid,
    input bk_axi_w_t           axi_w,
    input logic                axi_w_ready,
    input logic                axi_b_valid,
    input bk_axi_b_t           axi_b,
    input logic                axi_b_ready,
    input logic                apb_psel,
    input logic                apb_penable,
    input logic                apb_pwrite,
    input logic [11:0]         apb_paddr,
    input logic [31:0]         apb_pwdata,
    input logic [31:0]         apb_prdata,
    input logic                apb_pready,
    input logic                apb_pslverr
);

  localparam int IDS = 128;
  localparam int REQ_NONE = 0;
  localparam int REQ_SHARED = 1;
  localparam int REQ_OWN = 2;
  localparam int REQ_UPGRADE = 3;

  // move encoding of the state bins, cause * 16 + from * 4 + to
  localparam int STATE_I = int'(BK_I);
  localparam int STATE_S = int'(BK_S);
  localparam int STATE_E = int'(BK_E);
  localparam int STATE_M = int'(BK_M);
  localparam int CAUSE_GRANT = int'(COV_CAUSE_GRANT);
  localparam int CAUSE_MEM_FILL = int'(COV_CAUSE_MEM_FILL);
  localparam int CAUSE_STORE = int'(COV_CAUSE_STORE);
  localparam int CAUSE_SNOOP = int'(COV_CAUSE_SNOOP);
  localparam int CAUSE_WRITEBACK = int'(COV_CAUSE_WRITEBACK);
  localparam int CAUSE_MEM_WRITE = int'(COV_CAUSE_MEM_WRITE);
  localparam int CAUSE_DROP = int'(COV_CAUSE_DROP);
  localparam int SNOOP_INV = int'(BK_SNP_INV);
  localparam int SNOOP_SHARED = int'(BK_SNP_SHARED);
  localparam int CODE_GRANT_IDLE = int'(BK_ERR_GRANT_IDLE);
  localparam int CODE_GRANT_SECTOR = int'(BK_ERR_GRANT_SECTOR);
  localparam int CODE_WB_ACK = int'(BK_ERR_WB_ACK);
  localparam int CODE_FLIT_COUNT = int'(BK_ERR_FLIT_COUNT);
  localparam int CODE_SNP_DEVICE = int'(BK_ERR_SNP_DEVICE);
  localparam int CODE_GRANT_STATUS = int'(BK_ERR_GRANT_STATUS);
  localparam int CODE_AXI_READ = int'(BK_ERR_AXI_READ);
  localparam int CODE_AXI_WRITE = int'(BK_ERR_AXI_WRITE);
  localparam int CODE_FLIP_BUSY = int'(BK_ERR_FLIP_BUSY);
  localparam int CODE_AXI_ID = int'(BK_ERR_AXI_ID);

  typedef struct {
    bk_snp_op_e            op;
    logic [BK_LINE_W-1:0]  line;
    logic [BK_SECTORS-1:0] mask;
    logic [BK_SECTORS-1:0][1:0] state;
    int                    request[BK_SECTORS];
    logic [BK_SECTORS-1:0] upgrading;
  } cov_snoop_t;

  typedef struct {
    logic [BK_LINE_W-1:0] line;
    int                   first;
    int                   last;
    int                   beat;
  } cov_burst_t;

  // history of every sector this agent touched, as the ports show it
  logic [1:0] cov_state[longint];
  int cov_request[longint];
  logic [BK_LINE_W-1:0] cov_txn_line[IDS];
  logic [BK_SECTORS-1:0] cov_txn_open[IDS];
  logic [BK_SECTORS-1:0] cov_txn_unacked[IDS];
  logic [BK_LINE_W-1:0] cov_wb_line[IDS];
  logic [BK_SECTORS-1:0] cov_wb_mask[IDS];
  cov_burst_t cov_reads[IDS][$];
  logic [BK_LINE_W-1:0] cov_aw_line[IDS];
  bit cov_aw_open[IDS];
  cov_burst_t cov_writes[$];
  bit cov_w_dirty[$];
  cov_snoop_t cov_snoops[256];
  bit cov_req_mid;
  bit cov_rsp_mid;
  bit cov_srsp_mid;

  // registers
  logic [BK_ADDR_W-1:28] cov_window;
  logic [BK_PAGE_W-1:0] cov_flip_page;

  // sample values, which the covergroups read directly because INST makes each instance a module of its own
  int cov_agent;
  int cov_move;
  int cov_snp_kind;
  int cov_where;
  int cov_race;
  int cov_axi_err;
  int cov_err_code;
  int cov_flip_dir;
  bit cov_flip_misses;
  bit cov_flip_wbs;

  covergroup cg_cov_state;
    cp_agent: coverpoint cov_agent {bins agent[] = {[0 : AGENTS - 1]};}
    cp_move: coverpoint cov_move {
      bins grant_i_s = {CAUSE_GRANT * 16 + STATE_I * 4 + STATE_S};
      bins grant_i_e = {CAUSE_GRANT * 16 + STATE_I * 4 + STATE_E};
      bins grant_s_e = {CAUSE_GRANT * 16 + STATE_S * 4 + STATE_E};
      bins mem_fill_i_e = {CAUSE_MEM_FILL * 16 + STATE_I * 4 + STATE_E};
      bins store_e_m = {CAUSE_STORE * 16 + STATE_E * 4 + STATE_M};
      bins snoop_m_s = {CAUSE_SNOOP * 16 + STATE_M * 4 + STATE_S};
      bins snoop_e_s = {CAUSE_SNOOP * 16 + STATE_E * 4 + STATE_S};
      bins snoop_m_i = {CAUSE_SNOOP * 16 + STATE_M * 4 + STATE_I};
      bins snoop_e_i = {CAUSE_SNOOP * 16 + STATE_E * 4 + STATE_I};
      bins snoop_s_i = {CAUSE_SNOOP * 16 + STATE_S * 4 + STATE_I};
      bins writeback_m_i = {CAUSE_WRITEBACK * 16 + STATE_M * 4 + STATE_I};
      bins mem_write_m_i = {CAUSE_MEM_WRITE * 16 + STATE_M * 4 + STATE_I};
      bins drop_s_i = {CAUSE_DROP * 16 + STATE_S * 4 + STATE_I};
      bins drop_e_i = {CAUSE_DROP * 16 + STATE_E * 4 + STATE_I};
    }
    x_agent_move: cross cp_agent, cp_move;
  endgroup

  covergroup cg_cov_snoop;
    cp_kind: coverpoint cov_snp_kind {bins invalidate = {SNOOP_INV}; bins shared = {SNOOP_SHARED};}
    cp_where: coverpoint cov_where {
      bins tags_m = {COV_TAGS_M};
      bins tags_e = {COV_TAGS_E};
      bins tags_s = {COV_TAGS_S};
      bins absent = {COV_ABSENT};
      bins mshr = {COV_MSHR};
      bins upgrade = {COV_UPGRADE};
      bins victim = {COV_VICTIM};
      bins victim_captured = {COV_VICTIM_CAPTURED};
      bins tracker = {COV_TRACKER};
      bins device = {COV_DEVICE};
    }
    x_kind_where: cross cp_kind, cp_where;
  endgroup

  // kinds that a row does not name stay out of the bins
  covergroup cg_cov_race;
    cp_race: coverpoint cov_race * 2 + cov_snp_kind {
      bins upgrade_invalidated = {COV_RACE_UPGRADE_INV * 2 + SNOOP_INV};
      bins pending_rd_shared_invalidate = {COV_RACE_PENDING_RD_SHARED * 2 + SNOOP_INV};
      bins pending_rd_shared_shared = {COV_RACE_PENDING_RD_SHARED * 2 + SNOOP_SHARED};
      bins pending_rd_own_invalidate = {COV_RACE_PENDING_RD_OWN * 2 + SNOOP_INV};
      bins pending_rd_own_shared = {COV_RACE_PENDING_RD_OWN * 2 + SNOOP_SHARED};
      bins victim_before_capture_invalidate = {COV_RACE_VICTIM_BEFORE_CAPTURE * 2 + SNOOP_INV};
      bins victim_before_capture_shared = {COV_RACE_VICTIM_BEFORE_CAPTURE * 2 + SNOOP_SHARED};
      bins victim_captured_invalidate = {COV_RACE_VICTIM_CAPTURED * 2 + SNOOP_INV};
      bins victim_captured_shared = {COV_RACE_VICTIM_CAPTURED * 2 + SNOOP_SHARED};
      bins writeback_sent_invalidate = {COV_RACE_WRITEBACK_SENT * 2 + SNOOP_INV};
      bins writeback_sent_shared = {COV_RACE_WRITEBACK_SENT * 2 + SNOOP_SHARED};
      bins other_sector_upgrade = {COV_RACE_OTHER_SECTOR_UPGRADE * 2 + SNOOP_INV};
      bins device_line_invalidate = {COV_RACE_DEVICE_LINE * 2 + SNOOP_INV};
      bins device_line_shared = {COV_RACE_DEVICE_LINE * 2 + SNOOP_SHARED};
    }
  endgroup

  covergroup cg_cov_flip;
    cp_dir: coverpoint cov_flip_dir {bins to_host = {0}; bins to_device = {1};}
    cp_misses: coverpoint cov_flip_misses {bins none = {0}; bins outstanding = {1};}
    cp_wbs: coverpoint cov_flip_wbs {bins none = {0}; bins outstanding = {1};}
    x_dir_misses: cross cp_dir, cp_misses;
    x_dir_wbs: cross cp_dir, cp_wbs;
  endgroup

  covergroup cg_cov_axi_err;
    cp_axi_err: coverpoint cov_axi_err {
      bins read_slverr = {2};
      bins read_decerr = {3};
      bins write_slverr = {6};
      bins write_decerr = {7};
    }
  endgroup

  covergroup cg_cov_err_code;
    cp_code: coverpoint cov_err_code {
      bins grant_idle = {CODE_GRANT_IDLE};
      bins grant_sector = {CODE_GRANT_SECTOR};
      bins wb_ack = {CODE_WB_ACK};
      bins flit_count = {CODE_FLIT_COUNT};
      bins snp_device = {CODE_SNP_DEVICE};
      bins grant_status = {CODE_GRANT_STATUS};
      bins axi_read = {CODE_AXI_READ};
      bins axi_write = {CODE_AXI_WRITE};
      bins flip_busy = {CODE_FLIP_BUSY};
      bins axi_id = {CODE_AXI_ID};
    }
  endgroup

  cg_cov_state u_cov_state = new;
  cg_cov_snoop u_cov_snoop = new;
  cg_cov_race u_cov_race = new;
  cg_cov_flip u_cov_flip = new;
  cg_cov_axi_err u_cov_axi_err = new;
  cg_cov_err_code u_cov_err_code = new;

  // history helpers

  function automatic longint cov_key(input logic [BK_LINE_W-1:0] line, input int sector);
    return longint'({line, 2'(sector)});
  endfunction

  function automatic logic [1:0] cov_state_of(input longint key);
    return cov_state.exists(key) ? cov_state[key] : BK_I;
  endfunction

  function automatic int cov_request_of(input longint key);
    return cov_request.exists(key) ? cov_request[key] : REQ_NONE;
  endfunction

  function automatic void cov_set(input longint key, input logic [1:0] to, input cov_cause_e cause);
    logic [1:0] from;
    from = cov_state_of(key);
    if (from == to) return;
    cov_agent = INST;
    cov_move  = int'(cause) * 16 + int'(from) * 4 + int'(to);
    u_cov_state.sample();
    cov_note($sformatf("state agent %0d %s %0d>%0d line %h sector %0d", INST, cause.name(), from, to, key >> 2,
                       key & 3));
    cov_state[key] = to;
  endfunction

  // a store's E to M move is taken when dirty data leaves the agent, because the response of a
  // multi-sector store does not tell when each of its sectors took effect
  function automatic void cov_dirty(input longint key);
    if (cov_state_of(key) == BK_E) cov_set(key, BK_M, COV_CAUSE_STORE);
  endfunction

  // a request for a sector the history still holds shows a clean drop that no message announced
  function automatic void cov_dropped(input longint key);
    logic [1:0] held;
    held = cov_state_of(key);
    if (held == BK_S || held == BK_E) cov_set(key, BK_I, COV_CAUSE_DROP);
  endfunction

  function automatic void cov_reset();
    cov_state.delete();
    cov_request.delete();
    for (int id = 0; id < IDS; id++) begin
      cov_txn_open[id] = '0;
      cov_txn_unacked[id] = '0;
      cov_wb_mask[id] = '0;
      cov_reads[id].delete();
      cov_aw_open[id] = 0;
    end
    cov_writes.delete();
    cov_w_dirty.delete();
    cov_req_mid = 0;
    cov_rsp_mid = 0;
    cov_srsp_mid = 0;
    cov_window = '0;
    cov_flip_page = '0;
    cov_mshr_busy[INST] = 0;
    for (int id = 0; id < 256; id++) begin
      cov_snp_view[INST][id] = '0;
      cov_snp_from_array[INST][id] = '0;
    end
  endfunction

  // host request channel

  function automatic void cov_host_request(input bk_hreq_flit_t flit);
    case (flit.op)
      BK_HREQ_RD_SHARED, BK_HREQ_RD_OWN, BK_HREQ_UPGRADE: begin
        if (flit.nodata) return;
        cov_txn_line[flit.txn[6:0]] = flit.line;
        cov_txn_open[flit.txn[6:0]] |= flit.mask;
        for (int s = 0; s < BK_SECTORS; s++) begin
          if (!flit.mask[s]) continue;
          if (flit.op != BK_HREQ_UPGRADE) cov_dropped(cov_key(flit.line, s));
          cov_request[cov_key(flit.line, s)] = flit.op == BK_HREQ_RD_SHARED ? REQ_SHARED :
              flit.op == BK_HREQ_RD_OWN ? REQ_OWN : REQ_UPGRADE;
        end
      end
      BK_HREQ_WRITEBACK: begin
        cov_wb_line[flit.txn[6:0]] = flit.line;
        cov_wb_mask[flit.txn[6:0]] = flit.mask;
        for (int s = 0; s < BK_SECTORS; s++) begin
          if (!flit.mask[s]) continue;
          cov_dirty(cov_key(flit.line, s));
          cov_set(cov_key(flit.line, s), BK_I, COV_CAUSE_WRITEBACK);
        end
      end
      default: ;
    endcase
  endfunction

  // host response channel

  function automatic void cov_host_response(input bk_hrsp_flit_t flit);
    logic [BK_LINE_W-1:0] line;
    if (flit.txn >= BK_TXN_FLIP_BASE) return;
    if (flit.op == BK_HRSP_WB_ACK) begin
      cov_wb_mask[flit.txn[6:0]] = '0;
      return;
    end
    line = cov_txn_line[flit.txn[6:0]];
    for (int s = 0; s < BK_SECTORS; s++) begin
      longint key;
      if (!flit.granted[s] || !cov_txn_open[flit.txn[6:0]][s]) continue;
      key = cov_key(line, s);
      if (cov_request_of(key) == REQ_NONE) continue;
      cov_request.delete(key);
      cov_txn_open[flit.txn[6:0]][s] = 1'b0;
      cov_txn_unacked[flit.txn[6:0]][s] = 1'b1;
      if (flit.status == BK_STATUS_OK) cov_set(key, flit.excl[s] ? BK_E : BK_S, COV_CAUSE_GRANT);
    end
  endfunction

  // snoops and their responses

  function automatic void cov_snoop_in(input bk_snp_t snoop);
    cov_snoop_t record;
    record.op = snoop.op;
    record.line = snoop.line;
    record.mask = snoop.mask;
    record.upgrading = '0;
    for (int s = 0; s < BK_SECTORS; s++) begin
      record.state[s] = cov_state_of(cov_key(snoop.line, s));
      record.request[s] = cov_request_of(cov_key(snoop.line, s));
      if (record.request[s] == REQ_UPGRADE) record.upgrading[s] = 1'b1;
    end
    cov_snoops[snoop.id] = record;
    cov_snp_view[INST][snoop.id] = '0;
    cov_snp_from_array[INST][snoop.id] = '0;
  endfunction

  function automatic void cov_snoop_out(input bk_srsp_flit_t flit);
    cov_snoop_t record;
    cov_snp_view_t view;
    logic [BK_SECTORS-1:0] from_array;
    record = cov_snoops[flit.id];
    view = cov_snp_view[INST][flit.id];
    from_array = cov_snp_from_array[INST][flit.id];
    cov_snp_kind = int'(record.op);
    for (int s = 0; s < BK_SECTORS; s++) begin
      longint key;
      logic [1:0] held;
      logic [1:0] seen_state;
      bit race;
      cov_where_e where_name;
      cov_race_e race_name;
      if (!record.mask[s]) continue;
      key = cov_key(record.line, s);
      held = record.state[s];
      seen_state = view.seen && view.hit ? view.state[s] : BK_I;
      race = 1;
      if (flit.error) begin
        cov_where = COV_DEVICE;
        cov_race = COV_RACE_DEVICE_LINE;
      end else if (flit.wbpend[s]) begin
        cov_where = COV_TRACKER;
        cov_race = COV_RACE_WRITEBACK_SENT;
      end else if (flit.datamask[s] && view.seen && view.held[s]) begin
        cov_where = from_array[s] ? COV_VICTIM : COV_VICTIM_CAPTURED;
        cov_race = from_array[s] ? COV_RACE_VICTIM_BEFORE_CAPTURE : COV_RACE_VICTIM_CAPTURED;
      end else if (record.request[s] == REQ_UPGRADE && held == BK_S && (!view.seen || seen_state == BK_S)) begin
        cov_where = COV_UPGRADE;
        cov_race  = COV_RACE_UPGRADE_INV;
        race = record.op == BK_SNP_INV;
      end else if (record.request[s] != REQ_NONE) begin
        cov_where = COV_MSHR;
        cov_race  = record.request[s] == REQ_OWN ? COV_RACE_PENDING_RD_OWN : COV_RACE_PENDING_RD_SHARED;
      end else if (flit.datamask[s]) begin
        cov_where = COV_TAGS_M;
        race = 0;
      end else if (seen_state == BK_E || seen_state == BK_M) begin
        cov_where = COV_TAGS_E;
        race = 0;
      end else if (seen_state == BK_S) begin
        cov_where = COV_TAGS_S;
        cov_race = COV_RACE_OTHER_SECTOR_UPGRADE;
        race = record.op == BK_SNP_INV && (record.upgrading & ~(BK_SECTORS'(1) << s)) != 0;
      end else begin
        cov_where = COV_ABSENT;
        race = 0;
      end
      u_cov_snoop.sample();
      where_name = cov_where_e'(cov_where);
      race_name = cov_race_e'(cov_race);
      cov_note($sformatf("snoop agent %0d %s %s line %h sector %0d", INST, record.op.name(), where_name.name(),
                         record.line, s));
      if (race) begin
        u_cov_race.sample();
        cov_note($sformatf("race agent %0d %s %s", INST, record.op.name(), race_name.name()));
      end

      // history after the snoop
      if (flit.error) continue;
      if (flit.datamask[s]) cov_dirty(key);
      if (flit.kept_s[s]) cov_set(key, BK_S, COV_CAUSE_SNOOP);
      else if (cov_where == COV_ABSENT) cov_set(key, BK_I, COV_CAUSE_DROP);
      else cov_set(key, BK_I, COV_CAUSE_SNOOP);
    end
    cov_snp_view[INST][flit.id] = '0;
    cov_snp_from_array[INST][flit.id] = '0;
  endfunction

  function automatic void cov_compack(input bk_srsp_flit_t flit);
    if (flit.id >= BK_TXN_FLIP_BASE) return;
    cov_txn_unacked[flit.id[6:0]] &= ~flit.mask;
  endfunction

  // device memory

  function automatic void cov_read_beat(input bk_axi_r_t beat);
    cov_burst_t burst;
    int sector;
    if (beat.resp[1]) begin
      cov_axi_err = int'(beat.resp);
      u_cov_axi_err.sample();
      cov_note($sformatf("axi agent %0d read resp %0d", INST, beat.resp));
    end
    if (cov_reads[beat.id].size() == 0) return;
    burst = cov_reads[beat.id][0];
    sector = burst.first + burst.beat;
    if (beat.resp == 2'b00 && (sector == burst.first || sector == burst.last))
      cov_set(cov_key(burst.line, sector), BK_E, COV_CAUSE_MEM_FILL);
    cov_reads[beat.id][0].beat++;
    if (beat.last) void'(cov_reads[beat.id].pop_front());
  endfunction

  // W beats come in AW order and may come before their AW
  function automatic void cov_write_match();
    while (cov_writes.size() != 0 && cov_w_dirty.size() != 0) begin
      longint key;
      bit dirty;
      dirty = cov_w_dirty.pop_front();
      key = cov_key(cov_writes[0].line, cov_writes[0].first + cov_writes[0].beat);
      if (dirty) begin
        cov_dirty(key);
        cov_set(key, BK_I, COV_CAUSE_MEM_WRITE);
      end
      cov_writes[0].beat++;
      if (cov_writes[0].first + cov_writes[0].beat > cov_writes[0].last) void'(cov_writes.pop_front());
    end
  endfunction

  function automatic void cov_write_address(input bk_axi_ax_t ax);
    cov_aw_line[ax.id] = ax.addr[BK_ADDR_W-1:8];
    cov_aw_open[ax.id] = 1;
    cov_writes.push_back('{line: ax.addr[BK_ADDR_W-1:8], first: int'(ax.addr[7:6]),
                           last: int'(ax.addr[7:6]) + int'(ax.len), beat: 0});
    cov_write_match();
  endfunction

  // bias flips

  function automatic bit cov_in_page(input logic [BK_LINE_W-1:0] line);
    return line[BK_LINE_W-1:20] == cov_window && line[19:4] == cov_flip_page;
  endfunction

  function automatic void cov_flip_command(input logic [31:0] data);
    cov_flip_dir = int'(data[1]);
    cov_flip_misses = 0;
    cov_flip_wbs = 0;
    for (int id = 0; id < IDS; id++) begin
      if ((cov_txn_open[id] | cov_txn_unacked[id]) != 0 && cov_in_page(cov_txn_line[id])) cov_flip_misses = 1;
      for (int i = 0; i < cov_reads[id].size(); i++) if (cov_in_page(cov_reads[id][i].line)) cov_flip_misses = 1;
      if (cov_wb_mask[id] != 0 && cov_in_page(cov_wb_line[id])) cov_flip_wbs = 1;
      if (cov_aw_open[id] && cov_in_page(cov_aw_line[id])) cov_flip_wbs = 1;
    end
    u_cov_flip.sample();
    cov_note($sformatf("flip agent %0d direction %0d misses %0d write-backs %0d page %h", INST, cov_flip_dir,
                       cov_flip_misses, cov_flip_wbs, cov_flip_page));
  endfunction

  function automatic void cov_apb(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                                  input logic [31:0] rdata);
    if (write) begin
      case ({addr[11:2], 2'b00})
        12'h010: cov_window[31:28] = wdata[31:28];
        12'h014: cov_window[BK_ADDR_W-1:32] = wdata[15:0];
        12'h040: cov_flip_page = wdata[BK_PAGE_W-1:0];
        12'h044: if (wdata[0]) cov_flip_command(wdata);
        default: ;
      endcase
    end else if ({addr[11:2], 2'b00} == 12'h050) begin
      for (int code = 1; code <= 10; code++) begin
        if (!rdata[code]) continue;
        cov_err_code = code;
        u_cov_err_code.sample();
        cov_note($sformatf("status agent %0d code %0d", INST, code));
      end
    end
  endfunction

  initial if (INST == 0) cov_trace = $test$plusargs("cover_trace");

  /* verilator lint_off BLKSEQ */
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cov_reset();
    end else begin
      int busy;
      if (host_rsp_valid && host_rsp_ready) begin
        if (!cov_rsp_mid) cov_host_response(host_rsp);
        cov_rsp_mid = !host_rsp.last;
      end
      if (host_req_valid && host_req_ready) begin
        if (!cov_req_mid) cov_host_request(host_req);
        cov_req_mid = !host_req.last;
      end
      if (host_srsp_valid && host_srsp_ready) begin
        if (!cov_srsp_mid) begin
          if (host_srsp.op == BK_SRSP_SNOOP) cov_snoop_out(host_srsp);
          else cov_compack(host_srsp);
        end
        cov_srsp_mid = !host_srsp.last;
      end
      if (host_snp_valid && host_snp_ready) cov_snoop_in(host_snp);

      if (axi_ar_valid && axi_ar_ready) begin
        cov_burst_t burst;
        burst = '{line: axi_ar.addr[BK_ADDR_W-1:8], first: int'(axi_ar.addr[7:6]),
                  last: int'(axi_ar.addr[7:6]) + int'(axi_ar.len), beat: 0};
        cov_dropped(cov_key(burst.line, burst.first));
        cov_dropped(cov_key(burst.line, burst.last));
        cov_reads[axi_ar.id].push_back(burst);
      end
      if (axi_r_valid && axi_r_ready) cov_read_beat(axi_r);
      if (axi_aw_valid && axi_aw_ready) cov_write_address(axi_aw);
      if (axi_w_valid && axi_w_ready) begin
        cov_w_dirty.push_back(axi_w.strb == '1);
        cov_write_match();
      end
      if (axi_b_valid && axi_b_ready) begin
        cov_aw_open[axi_b.id] = 0;
        if (axi_b.resp[1]) begin
          cov_axi_err = 4 + int'(axi_b.resp);
          u_cov_axi_err.sample();
          cov_note($sformatf("axi agent %0d write resp %0d", INST, axi_b.resp));
        end
      end

      if (apb_psel && apb_penable && apb_pready && !apb_pslverr)
        cov_apb(apb_pwrite, apb_paddr, apb_pwdata, apb_prdata);

      busy = 0;
      for (int id = 0; id < IDS; id++)
      if ((cov_txn_open[id] | cov_txn_unacked[id]) != 0 || cov_reads[id].size() != 0) busy++;
      cov_mshr_busy[INST] = busy;
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule
