module bk_home_snp_agent
  import bk_home_pkg::*;
  import bk_home_tt_pkg::*;
#(
    parameter bk_home_cfg_t CFG = BKH_CFG_DEFAULT,
    parameter int unsigned AGENT = 0,
    parameter int unsigned ENTRIES = 224
) (
    input logic clk,
    input logic rst_n,

    // candidates of the transaction and eviction entries for this agent, and per sector
    // whether its data is charged to the requester
    input bkh_tt_snp_cand_t                                    cand  [ENTRIES],
    input logic             [ BKH_LINE_W-1:0]                  lines [ENTRIES],
    input logic             [BKH_SECTORS-1:0]                  paid  [ENTRIES],
    input logic             [BKH_SECTORS-1:0][BKH_AGENT_W-1:0] payers[ENTRIES],

    // snoop taken from its entry
    output logic                   sent_valid,
    output logic [BKH_ENTRY_W-1:0] sent_entry,
    output logic [BKH_SECTORS-1:0] sent_mask,

    // snoop refused room, given back to its entry
    input  logic                   cancel,
    output logic                   back_valid,
    output logic [BKH_ENTRY_W-1:0] back_entry,
    output logic [BKH_SECTORS-1:0] back_mask,

    // agent channel, with the payers of the snoop in the channel register
    output logic                                            snoop_valid,
    input  logic                                            snoop_ready,
    output bk_home_snp_t                                    snoop,
    output logic         [BKH_SECTORS-1:0]                  snoop_paid,
    output logic         [BKH_SECTORS-1:0][BKH_AGENT_W-1:0] snoop_payer,

    // snoop response: id back to entry and sectors
    input  logic                                            lookup_valid,
    input  logic        [BKH_SNP_ID_W-1:0]                  lookup_id,
    output logic                                            lookup_hit,
    output logic        [ BKH_ENTRY_W-1:0]                  lookup_entry,
    output logic        [ BKH_SECTORS-1:0]                  lookup_mask,
    output bkh_snp_op_e                                     lookup_op,
    output logic        [ BKH_SECTORS-1:0]                  lookup_paid,
    output logic        [ BKH_SECTORS-1:0][BKH_AGENT_W-1:0] lookup_payer
);

  localparam int unsigned IDS = CFG.snoops;
  localparam int unsigned ENTRY_IDX_W = $clog2(ENTRIES);

  typedef struct packed {
    logic [BKH_ENTRY_W-1:0]                  entry;
    logic [BKH_SECTORS-1:0]                  mask;
    bkh_snp_op_e                             op;
    logic [BKH_SECTORS-1:0]                  paid;
    logic [BKH_SECTORS-1:0][BKH_AGENT_W-1:0] payer;
  } map_t;

  logic [IDS-1:0] busy_q;
  map_t map_q[IDS];

  // entry pick
  logic [ENTRIES-1:0] want;
  logic [ENTRIES-1:0] pick;
  logic [ENTRY_IDX_W-1:0] pick_index;
  logic load;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      want[e] = cand[e].mask != '0;
    end
  end

  logic [BKH_SECTORS-1:0] pick_paid;
  logic [BKH_SECTORS-1:0][BKH_AGENT_W-1:0] pick_payer;

  always_comb begin
    pick_index = '0;
    pick_paid  = '0;
    pick_payer = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      pick_index = pick_index | (pick[e] ? ENTRY_IDX_W'(e) : '0);
      pick_paid  = pick_paid | (pick[e] ? paid[e] : '0);
      pick_payer = pick_payer | (pick[e] ? payers[e] : '0);
    end
  end

  bk_rr_arb #(
      .N(ENTRIES)
  ) u_arb (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (want),
      .grant(pick),
      .take (load)
  );

  // id pool
  logic id_free;
  logic [BKH_SNP_SLOT_W-1:0] id_pick;

  always_comb begin
    id_free = 1'b0;
    id_pick = '0;
    for (int i = IDS - 1; i >= 0; i--) begin
      if (!busy_q[i]) begin
        id_free = 1'b1;
        id_pick = BKH_SNP_SLOT_W'(i);
      end
    end
  end

  assign load = (want != '0) && id_free && (!snoop_valid || snoop_ready);
  assign sent_valid = load;
  assign sent_entry = BKH_ENTRY_W'(pick_index);
  assign sent_mask = cand[pick_index].mask;

  // lookup
  logic id_known;

  assign id_known = 32'(lookup_id) < IDS;
  assign lookup_hit = lookup_valid && id_known && busy_q[lookup_id[BKH_SNP_SLOT_W-1:0]];
  assign lookup_entry = map_q[lookup_id[BKH_SNP_SLOT_W-1:0]].entry;
  assign lookup_mask = map_q[lookup_id[BKH_SNP_SLOT_W-1:0]].mask;
  assign lookup_op = map_q[lookup_id[BKH_SNP_SLOT_W-1:0]].op;
  assign lookup_paid = map_q[lookup_id[BKH_SNP_SLOT_W-1:0]].paid;
  assign lookup_payer = map_q[lookup_id[BKH_SNP_SLOT_W-1:0]].payer;

  // a refused snoop frees its id and leaves the channel register
  logic [BKH_SNP_SLOT_W-1:0] held_id;

  assign held_id = snoop.id[BKH_SNP_SLOT_W-1:0];
  assign back_valid = cancel;
  assign back_entry = map_q[held_id].entry;
  assign back_mask = map_q[held_id].mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
      snoop_valid <= 1'b0;
    end else begin
      if (lookup_hit) begin
        busy_q[lookup_id[BKH_SNP_SLOT_W-1:0]] <= 1'b0;
      end
      if (cancel) begin
        busy_q[held_id] <= 1'b0;
      end
      if (load) begin
        busy_q[id_pick] <= 1'b1;
        snoop_valid <= 1'b1;
      end else if (snoop_ready || cancel) begin
        snoop_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      map_q[id_pick].entry <= sent_entry;
      map_q[id_pick].mask <= sent_mask;
      map_q[id_pick].op <= cand[pick_index].op;
      map_q[id_pick].paid <= pick_paid & sent_mask;
      map_q[id_pick].payer <= pick_payer;
      snoop_paid <= pick_paid & sent_mask;
      snoop_payer <= pick_payer;
      snoop.agent <= BKH_AGENT_W'(AGENT);
      snoop.op <= cand[pick_index].op;
      snoop.id <= BKH_SNP_ID_W'(id_pick);
      snoop.line <= lines[pick_index];
      snoop.mask <= sent_mask;
    end
  end

`ifndef SYNTHESIS
  a_snoop_stable :
  assert property (@(posedge clk) disable iff (!rst_n) snoop_valid && !snoop_ready && !cancel |=> snoop_valid && $stable(
      snoop
  ));
  a_snoop_mask :
  assert property (@(posedge clk) disable iff (!rst_n) snoop_valid |-> snoop.mask != '0);
  a_id_unique :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> !busy_q[id_pick]);
  a_lookup_known :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_valid && id_known |-> !$isunknown(busy_q));
  a_pick_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pick));
  a_cancel_held :
  assert property (@(posedge clk) disable iff (!rst_n) cancel |-> snoop_valid && !snoop_ready && !load &&
      busy_q[held_id]);
`endif

endmodule
