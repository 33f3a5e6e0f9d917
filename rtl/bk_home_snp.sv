module bk_home_snp
  import bk_home_pkg::*;
  import bk_home_tt_pkg::*;
#(
    parameter bk_home_cfg_t CFG = BKH_CFG_DEFAULT,
    parameter int unsigned ENTRIES = 224
) (
    input logic clk,
    input logic rst_n,

    // candidates of the transaction and eviction entries, per agent, and per sector whether
    // its data is charged to the requester
    input bkh_tt_snp_cand_t [ CFG.agents-1:0]                  cand  [ENTRIES],
    input logic             [ BKH_LINE_W-1:0]                  lines [ENTRIES],
    input logic             [BKH_SECTORS-1:0]                  paid  [ENTRIES],
    input logic             [BKH_SECTORS-1:0][BKH_AGENT_W-1:0] payers[ENTRIES],

    // snoops taken from their entries, and those given back for want of room
    output logic [CFG.agents-1:0]                  sent_valid,
    output logic [CFG.agents-1:0][BKH_ENTRY_W-1:0] sent_entry,
    output logic [CFG.agents-1:0][BKH_SECTORS-1:0] sent_mask,
    input  logic [CFG.agents-1:0]                  cancel,
    output logic [CFG.agents-1:0]                  back_valid,
    output logic [CFG.agents-1:0][BKH_ENTRY_W-1:0] back_entry,
    output logic [CFG.agents-1:0][BKH_SECTORS-1:0] back_mask,

    // agent channels
    output logic         [CFG.agents-1:0]                                   snoop_valid,
    input  logic         [CFG.agents-1:0]                                   snoop_ready,
    output bk_home_snp_t                                                    snoop      [CFG.agents],
    output logic         [CFG.agents-1:0][BKH_SECTORS-1:0]                  snoop_paid,
    output logic         [CFG.agents-1:0][BKH_SECTORS-1:0][BKH_AGENT_W-1:0] snoop_payer,

    // snoop responses from ingress
    input  logic      srsp_valid,
    output logic      srsp_ready,
    input  bkh_srsp_t srsp,

    // outcomes of transaction entries to the pipe, of eviction entries straight to the entry
    output logic         snpres_valid,
    input  logic         snpres_ready,
    output bkh_op_t      snpres,
    output logic         direct_valid,
    output bkh_snp_res_t direct,

    // data slots of a response that matches nothing
    output logic [BKH_SECTORS-1:0]                 drop_valid,
    output logic [BKH_SECTORS-1:0][BKH_SLOT_W-1:0] drop_slot,

    // reservation of an answered snoop settled, paid data charged on its slot
    output logic                                    settle_valid,
    output logic [BKH_SECTORS-1:0]                  settle_mask,
    output logic [BKH_SECTORS-1:0]                  settle_paid,
    output logic [BKH_SECTORS-1:0][BKH_AGENT_W-1:0] settle_payer,
    output logic [BKH_AGENT_W-1:0]                  settle_agent,
    output logic [BKH_SECTORS-1:0]                  settle_data,
    output logic [BKH_SECTORS-1:0][ BKH_SLOT_W-1:0] settle_slot,

    output logic     err_valid,
    output bkh_err_t err
);

  localparam int unsigned AGENTS = CFG.agents;
  localparam int unsigned ENTRY_IDX_W = $clog2(ENTRIES);

  // per-agent senders
  logic [AGENTS-1:0] lookup_valid;
  logic [AGENTS-1:0] lookup_hit;
  logic [AGENTS-1:0][BKH_ENTRY_W-1:0] lookup_entry;
  logic [AGENTS-1:0][BKH_SECTORS-1:0] lookup_mask;
  bkh_snp_op_e [AGENTS-1:0] lookup_op;
  logic [AGENTS-1:0][BKH_SECTORS-1:0] lookup_paid;
  logic [AGENTS-1:0][BKH_SECTORS-1:0][BKH_AGENT_W-1:0] lookup_payer;

  for (genvar a = 0; a < AGENTS; a++) begin : g_agent
    bkh_tt_snp_cand_t agent_cand[ENTRIES];

    for (genvar e = 0; e < ENTRIES; e++) begin : g_cand
      assign agent_cand[e] = cand[e][a];
    end

    assign lookup_valid[a] = srsp_valid && srsp_ready && (32'(srsp.agent) == a);

    bk_home_snp_agent #(
        .CFG    (CFG),
        .AGENT  (a),
        .ENTRIES(ENTRIES)
    ) u_agent (
        .clk         (clk),
        .rst_n       (rst_n),
        .cand        (agent_cand),
        .lines       (lines),
        .paid        (paid),
        .payers      (payers),
        .sent_valid  (sent_valid[a]),
        .sent_entry  (sent_entry[a]),
        .sent_mask   (sent_mask[a]),
        .cancel      (cancel[a]),
        .back_valid  (back_valid[a]),
        .back_entry  (back_entry[a]),
        .back_mask   (back_mask[a]),
        .snoop_valid (snoop_valid[a]),
        .snoop_ready (snoop_ready[a]),
        .snoop       (snoop[a]),
        .snoop_paid  (snoop_paid[a]),
        .snoop_payer (snoop_payer[a]),
        .lookup_valid(lookup_valid[a]),
        .lookup_id   (srsp.id),
        .lookup_hit  (lookup_hit[a]),
        .lookup_entry(lookup_entry[a]),
        .lookup_mask (lookup_mask[a]),
        .lookup_op   (lookup_op[a]),
        .lookup_paid (lookup_paid[a]),
        .lookup_payer(lookup_payer[a])
    );
  end

  // response matched to its entry
  logic take;
  logic hit;
  logic [BKH_ENTRY_W-1:0] entry;
  logic [BKH_SECTORS-1:0] mask;
  bkh_snp_op_e snoop_op;
  logic kept_bad;
  logic apply;
  logic to_pipe;
  bkh_snp_res_t res;
  logic [BKH_SECTORS-1:0] hit_paid;
  logic [BKH_SECTORS-1:0][BKH_AGENT_W-1:0] hit_payer;

  assign srsp_ready = !snpres_valid || snpres_ready;
  assign take = srsp_valid && srsp_ready;

  always_comb begin
    hit = 1'b0;
    entry = '0;
    mask = '0;
    snoop_op = BKH_SNP_INV;
    hit_paid = '0;
    hit_payer = '0;
    for (int a = 0; a < AGENTS; a++) begin
      if (lookup_hit[a]) begin
        hit = 1'b1;
        entry = lookup_entry[a];
        mask = lookup_mask[a];
        snoop_op = lookup_op[a];
        hit_paid = lookup_paid[a];
        hit_payer = lookup_payer[a];
      end
    end
    // kept_s after a snoop-invalidate, or error set, counts as I without data on the
    // snoop's sectors
    kept_bad = snoop_op == BKH_SNP_INV && srsp.kept_s != '0;
    apply = !kept_bad && !srsp.error;
    to_pipe = 32'(entry) < CFG.txns;
    res = '0;
    res.agent = srsp.agent;
    res.entry = entry;
    res.line = lines[ENTRY_IDX_W'(entry)];
    res.mask = mask;
    if (apply) begin
      res.kept_s   = srsp.kept_s & mask;
      res.datamask = srsp.datamask & mask;
      res.wbpend   = srsp.wbpend & mask;
    end
    res.error = srsp.error;
    res.recorded = srsp.recorded || kept_bad || (srsp.mask != mask) || srsp.error;
    res.slot = srsp.slot;
  end

  // a response for other sectors than its snoop is applied to the snoop's sectors and recorded
  logic mask_bad;
  logic response_bad;
  logic device_bad;
  logic record;
  bkh_err_e record_code;

  assign mask_bad = take && hit && (srsp.mask != mask);
  assign response_bad = take && hit && kept_bad;
  assign device_bad = take && hit && srsp.error;
  // a response that ingress has recorded already is not recorded again
  assign record = ((take && !hit) || mask_bad || response_bad || device_bad) && !srsp.recorded;

  // first code by precedence
  always_comb begin
    if (response_bad) record_code = BKH_ERR_FLIT;
    else if (!hit || mask_bad) record_code = BKH_ERR_SNP_MATCH;
    else record_code = BKH_ERR_SNP_DEVICE;
  end

  assign direct_valid = take && hit && !to_pipe;
  assign direct = res;

  // The reservation of every snooped sector ends with the response. Paid data keeps its
  // payer's charge until the slot is given back.
  assign settle_valid = take && hit;
  assign settle_mask = mask;
  assign settle_paid = hit_paid;
  assign settle_payer = hit_payer;
  assign settle_agent = srsp.agent;
  assign settle_data = res.datamask & hit_paid;
  assign settle_slot = srsp.slot;

  // data of sectors that were not snooped, of a response that matches nothing, or of one
  // taken as I without data
  always_comb begin
    for (int s = 0; s < BKH_SECTORS; s++) begin
      drop_valid[s] = take && srsp.datamask[s] && !(hit && apply && mask[s]);
      drop_slot[s]  = srsp.slot[s];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snpres_valid <= 1'b0;
      err_valid <= 1'b0;
    end else begin
      if (take && hit && to_pipe) begin
        snpres_valid <= 1'b1;
      end else if (snpres_ready) begin
        snpres_valid <= 1'b0;
      end
      err_valid <= record;
    end
  end

  always_ff @(posedge clk) begin
    if (take && hit && to_pipe) begin
      snpres <= '0;
      snpres.kind <= BKH_OP_SNPRES;
      snpres.snp <= res;
    end
    if (record) begin
      err.code  <= record_code;
      err.agent <= srsp.agent;
      err.addr  <= record_code == BKH_ERR_SNP_DEVICE ? BKH_ADDR_W'({res.line, 8'h00}) : '0;
    end
  end

`ifndef SYNTHESIS
  a_snpres_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      snpres_valid && !snpres_ready |=> snpres_valid && $stable(
      snpres
  ));
  a_srsp_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(srsp_valid));
  a_one_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lookup_hit));
  a_invalidate_not_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && hit && snoop_op == BKH_SNP_INV |-> res.kept_s == '0);
  a_bad_response_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      response_bad |-> drop_valid == srsp.datamask && res.datamask == '0);
  a_mask_bad_applied :
  assert property (@(posedge clk) disable iff (!rst_n)
      mask_bad && !response_bad && !device_bad |-> res.datamask == (srsp.datamask & mask));
  a_device_taken_as_invalid :
  assert property (@(posedge clk) disable iff (!rst_n)
      device_bad |-> res.kept_s == '0 && res.datamask == '0 && res.wbpend == '0 &&
      drop_valid == srsp.datamask && settle_data == '0);
  a_device_recorded :
  assert property (@(posedge clk) disable iff (!rst_n) device_bad && !srsp.recorded |-> record);
  a_device_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      device_bad && !srsp.recorded && !mask_bad && !response_bad |=>
      err_valid && err.code == BKH_ERR_SNP_DEVICE && err.addr[BKH_LINE_W+7:8] == $past(
      res.line
  ));
  a_response_passed_on :
  assert property (@(posedge clk) disable iff (!rst_n) take && hit |-> res.recorded || !record);
`endif

endmodule
