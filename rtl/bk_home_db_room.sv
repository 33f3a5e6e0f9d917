module bk_home_db_room
  import bk_home_pkg::*;
#(
    parameter bk_home_cfg_t CFG = BKH_CFG_DEFAULT,
    localparam int unsigned AGENTS = CFG.agents,
    localparam int unsigned COUNT_W = $clog2(CFG.db_slots + 1) + 1
) (
    input logic clk,
    input logic rst_n,

    // slots of a memory read, each charged to the agent of its sector; the read is pending
    // from the cycle after its pick until the cycle of its charge
    input logic                                    pending,
    input logic                                    charge_valid,
    input logic [BKH_SECTORS-1:0]                  charge_mask,
    input logic [BKH_SECTORS-1:0][ BKH_SLOT_W-1:0] charge_slot,
    input logic [BKH_SECTORS-1:0][BKH_AGENT_W-1:0] charge_agent,

    // slot given back by the tables
    input logic                  slot_free_valid,
    input logic [BKH_SLOT_W-1:0] slot_free,

    // free slots not reserved for snoops
    input logic [COUNT_W-1:0] spare,

    output logic [AGENTS-1:0] read_room
);

  localparam int unsigned SLOTS = CFG.db_slots;
  localparam int unsigned SLOT_IDX_W = $clog2(SLOTS);
  localparam int unsigned TABLE = 2 ** SLOT_IDX_W;
  localparam int unsigned SHARES = SLOTS / (4 * AGENTS * BKH_SECTORS);
  localparam int unsigned AGENT_MIN = 2 * BKH_SECTORS * ((SHARES > 1) ? SHARES : 1);
  // The flags are registered, so the read picked in the cycle before they apply is not yet
  // counted. Room is therefore kept for it as well as for the read they admit.
  localparam int unsigned MARGIN = 2 * BKH_SECTORS;

  if (SLOTS < AGENTS * AGENT_MIN) begin : g_size_check
    $error("db_slots %0d cannot keep %0d slots for each of %0d agents", SLOTS, AGENT_MIN, AGENTS);
  end

  logic                                    charge_q;
  logic [BKH_SECTORS-1:0]                  charge_mask_q;
  logic [BKH_SECTORS-1:0][ BKH_SLOT_W-1:0] charge_slot_q;
  logic [BKH_SECTORS-1:0][BKH_AGENT_W-1:0] charge_agent_q;

  logic [      TABLE-1:0]                  owned;
  logic [      TABLE-1:0][BKH_AGENT_W-1:0] owner;
  logic                                    free_owned;
  logic [BKH_AGENT_W-1:0]                  free_owner;

  logic [     AGENTS-1:0][    COUNT_W-1:0] used;
  logic [     AGENTS-1:0][    COUNT_W-1:0] used_ahead;
  logic [    COUNT_W-1:0]                  pending_count;
  logic [    COUNT_W-1:0]                  spare_ahead;
  logic [     AGENTS-1:0][            2:0] gained;
  logic [     AGENTS-1:0]                  lost;
  logic [     AGENTS-1:0][    COUNT_W-1:0] deficit;
  logic [    COUNT_W-1:0]                  owed;
  logic [     AGENTS-1:0]                  room_next;

  // owner of the freed slot
  assign free_owned = slot_free_valid && owned[SLOT_IDX_W'(slot_free)];
  assign free_owner = owner[SLOT_IDX_W'(slot_free)];

  // slots held by each agent's reads
  always_comb begin
    for (int a = 0; a < AGENTS; a++) begin
      gained[a] = '0;
      for (int s = 0; s < BKH_SECTORS; s++) begin
        if (charge_valid && charge_mask[s] && (32'(charge_agent[s]) == a))
          gained[a] = gained[a] + 3'd1;
      end
      lost[a] = free_owned && (32'(free_owner) == a);
    end
  end

  // pending read counted as taken
  always_comb begin
    pending_count = pending ? COUNT_W'(bkh_popcount4(charge_mask)) : '0;
    spare_ahead   = (spare > pending_count) ? spare - pending_count : '0;
    for (int a = 0; a < AGENTS; a++) begin
      used_ahead[a] = used[a];
      for (int s = 0; s < BKH_SECTORS; s++) begin
        if (pending && charge_mask[s] && (32'(charge_agent[s]) == a))
          used_ahead[a] = used_ahead[a] + 1'b1;
      end
    end
  end

  // An agent reads within its own minimum, or beyond it only while the spare slots still
  // cover what every agent is owed, so that held grants never take another agent's minimum.
  always_comb begin
    owed = '0;
    for (int a = 0; a < AGENTS; a++) begin
      deficit[a] = (used_ahead[a] < COUNT_W'(AGENT_MIN)) ? COUNT_W'(AGENT_MIN) - used_ahead[a] : '0;
      owed = owed + deficit[a];
    end
    for (int a = 0; a < AGENTS; a++) begin
      room_next[a] = (used_ahead[a] + COUNT_W'(MARGIN) <= COUNT_W'(AGENT_MIN))
          || (spare_ahead >= owed + COUNT_W'(MARGIN));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charge_q <= 1'b0;
      charge_mask_q <= '0;
      charge_slot_q <= '0;
      charge_agent_q <= '0;
      owned <= '0;
      owner <= '0;
      used <= '0;
      read_room <= '0;
    end else begin
      charge_q <= charge_valid;
      charge_mask_q <= charge_mask;
      charge_slot_q <= charge_slot;
      charge_agent_q <= charge_agent;
      if (slot_free_valid) owned[SLOT_IDX_W'(slot_free)] <= 1'b0;
      for (int s = 0; s < BKH_SECTORS; s++) begin
        if (charge_q && charge_mask_q[s]) begin
          owned[SLOT_IDX_W'(charge_slot_q[s])] <= 1'b1;
          owner[SLOT_IDX_W'(charge_slot_q[s])] <= charge_agent_q[s];
        end
      end
      for (int a = 0; a < AGENTS; a++) used[a] <= used[a] + COUNT_W'(gained[a]) - COUNT_W'(lost[a]);
      read_room <= room_next;
    end
  end

`ifndef SYNTHESIS
  logic [31:0] used_total;

  always_comb begin
    used_total = '0;
    for (int a = 0; a < AGENTS; a++) used_total = used_total + 32'(used[a]);
  end

  // the owner is written a cycle after the charge, long before the slot's R beat
  for (genvar s = 0; s < BKH_SECTORS; s++) begin : g_charge
    a_charge_agent :
    assert property (@(posedge clk) disable iff (!rst_n) charge_valid && charge_mask[s] |->
        32'(charge_agent[s]) < AGENTS);
    a_free_after_owner :
    assert property (@(posedge clk) disable iff (!rst_n) charge_q && charge_mask_q[s] |->
        !(slot_free_valid && slot_free == charge_slot_q[s]));
  end
  for (genvar a = 0; a < AGENTS; a++) begin : g_used
    a_used_returned :
    assert property (@(posedge clk) disable iff (!rst_n) lost[a] |-> used[a] != '0);
  end
  a_used_within :
  assert property (@(posedge clk) disable iff (!rst_n) used_total <= SLOTS);
`endif

endmodule
