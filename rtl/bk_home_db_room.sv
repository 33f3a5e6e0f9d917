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

    // reservation of the snoop offered this cycle; a paid sector is charged to its payer,
    // the others to the snooped agent's channel
    input logic                                    reserve_take,
    input logic [BKH_SECTORS-1:0]                  reserve_mask,
    input logic [BKH_SECTORS-1:0]                  reserve_paid,
    input logic [BKH_SECTORS-1:0][BKH_AGENT_W-1:0] reserve_payer,
    input logic [BKH_AGENT_W-1:0]                  reserve_agent,

    // the snoop in each agent's channel register, and whether it has room
    input  logic [AGENTS-1:0]                                   offer_valid,
    input  logic [AGENTS-1:0][BKH_SECTORS-1:0]                  offer_mask,
    input  logic [AGENTS-1:0][BKH_SECTORS-1:0]                  offer_paid,
    input  logic [AGENTS-1:0][BKH_SECTORS-1:0][BKH_AGENT_W-1:0] offer_payer,
    output logic [AGENTS-1:0]                                   offer_room,
    output logic [AGENTS-1:0]                                   offer_wait,

    // snoop answered: every reserved sector is settled, and paid data keeps its charge on
    // its slot
    input logic                                    settle_valid,
    input logic [BKH_SECTORS-1:0]                  settle_mask,
    input logic [BKH_SECTORS-1:0]                  settle_paid,
    input logic [BKH_SECTORS-1:0][BKH_AGENT_W-1:0] settle_payer,
    input logic [BKH_AGENT_W-1:0]                  settle_agent,
    input logic [BKH_SECTORS-1:0]                  settle_data,
    input logic [BKH_SECTORS-1:0][ BKH_SLOT_W-1:0] settle_slot,

    // write-back data that a transaction took for its grant, counted a cycle later
    input logic [BKH_SECTORS-1:0]                  claim_valid,
    input logic [BKH_SECTORS-1:0][ BKH_SLOT_W-1:0] claim_slot,
    input logic [BKH_SECTORS-1:0][BKH_AGENT_W-1:0] claim_agent,

    // slot given back by the tables, counted a cycle later
    input logic                  slot_free_valid,
    input logic [BKH_SLOT_W-1:0] slot_free,

    // free slots not reserved for snoops
    input logic [COUNT_W-1:0] spare,

    output logic [AGENTS-1:0] read_room,
    output logic [AGENTS-1:0] snoop_room
);

  localparam int unsigned SLOTS = CFG.db_slots;
  localparam int unsigned SHARES = SLOTS / (4 * AGENTS * BKH_SECTORS);
  localparam int unsigned AGENT_MIN = 2 * BKH_SECTORS * ((SHARES > 1) ? SHARES : 1);
  // The shared flags are registered, so the read picked in the cycle before they apply is not
  // yet counted. Room is therefore kept for it as well as for the read they admit.
  localparam int unsigned MARGIN = 2 * BKH_SECTORS;
  // The snoop flags also leave room for the reservation of the cycle they are made in and for
  // the slots that come back to their agents meanwhile, which the count of what is owed has
  // not yet seen: a settled snoop's sectors, and two cycles of claimed and freed slots.
  localparam int unsigned RETURNS = BKH_SECTORS + 2 * (BKH_SECTORS + 1);
  localparam int unsigned SNOOP_MARGIN = MARGIN + BKH_SECTORS + RETURNS;
  localparam int unsigned STEP_W = $clog2(CFG.snoops * BKH_SECTORS + 1);
  localparam int unsigned SHORT_W = $clog2(AGENT_MIN + 1);
  localparam int unsigned OWED_W = $clog2(AGENTS * AGENT_MIN + 1);
  // headroom is kept down to this far past the minimum, more than an agent gives back in a cycle
  localparam int unsigned FLOOR = 16;
  localparam int unsigned ROOM_W = $clog2(AGENT_MIN + FLOOR + 1) + 1;
  // flags indexed by a count of sectors, the counts past four never set
  localparam int unsigned STEPS = 8;

  if (SLOTS < AGENTS * AGENT_MIN) begin : g_size_check
    $error("db_slots %0d cannot keep %0d slots for each of %0d agents", SLOTS, AGENT_MIN, AGENTS);
  end

  logic                                    charge_q;
  logic [BKH_SECTORS-1:0]                  charge_mask_q;
  logic [BKH_SECTORS-1:0][ BKH_SLOT_W-1:0] charge_slot_q;
  logic [     AGENTS-1:0][            2:0] charge_count_q;
  logic [     AGENTS-1:0][            2:0] charge_count;

  logic                                    free_q;
  logic [ BKH_SLOT_W-1:0]                  free_slot_q;

  logic                                    reserve_q;
  logic [            2:0]                  reserve_unpaid_q;
  logic [BKH_AGENT_W-1:0]                  reserve_agent_q;
  logic [     AGENTS-1:0][            2:0] reserve_paid_count;
  logic [     AGENTS-1:0][            2:0] reserve_charge_q;

  logic                                    settle_q;
  logic [BKH_SECTORS-1:0]                  settle_mask_q;
  logic [BKH_SECTORS-1:0]                  settle_paid_q;
  logic [BKH_SECTORS-1:0][BKH_AGENT_W-1:0] settle_payer_q;
  logic [BKH_AGENT_W-1:0]                  settle_agent_q;
  logic [BKH_SECTORS-1:0]                  settle_data_q;
  logic [BKH_SECTORS-1:0][ BKH_SLOT_W-1:0] settle_slot_q;

  logic [BKH_SECTORS-1:0]                  claim_q;
  logic [BKH_SECTORS-1:0][ BKH_SLOT_W-1:0] claim_slot_q;
  logic [BKH_SECTORS-1:0][BKH_AGENT_W-1:0] claim_agent_q;

  // The owner table takes its writes from copies of its own, so that the valids and slots
  // that the counts read drive none of its entries.
  (* dont_touch *)logic [BKH_SECTORS-1:0]                  charge_store_q;
  (* dont_touch *)logic [BKH_SECTORS-1:0]                  settle_store_q;
  (* dont_touch *)logic [BKH_SECTORS-1:0]                  claim_store_q;
  (* dont_touch *)logic [BKH_SECTORS-1:0][ BKH_SLOT_W-1:0] claim_store_slot_q;
  (* dont_touch *)logic [BKH_SECTORS-1:0][BKH_AGENT_W-1:0] charge_store_agent_q;
  (* dont_touch *)logic [BKH_SECTORS-1:0][BKH_AGENT_W-1:0] settle_store_payer_q;
  (* dont_touch *)logic [BKH_SECTORS-1:0][BKH_AGENT_W-1:0] claim_store_agent_q;
  (* dont_touch *)logic                                    free_store_q;
  (* dont_touch *)logic [ BKH_SLOT_W-1:0]                  free_store_slot_q;

  logic [      SLOTS-1:0]                  owned;
  logic [      SLOTS-1:0][BKH_AGENT_W-1:0] owner;
  logic [      SLOTS-1:0]                  owner_write;
  logic [      SLOTS-1:0][BKH_AGENT_W-1:0] owner_value;
  logic                                    free_owned;
  logic [BKH_AGENT_W-1:0]                  free_owner;
  logic [BKH_SECTORS-1:0]                  claim_owned;
  logic [BKH_SECTORS-1:0][BKH_AGENT_W-1:0] claim_owner;
  logic [     AGENTS-1:0][            2:0] returned;
  logic [     AGENTS-1:0][            2:0] returned_q;

  logic [     AGENTS-1:0][    COUNT_W-1:0] used;
  logic [     AGENTS-1:0][    COUNT_W-1:0] used_next;
  logic [     AGENTS-1:0][     ROOM_W-1:0] room_left;
  logic [     AGENTS-1:0][     ROOM_W-1:0] room_needed;
  logic [     AGENTS-1:0][     STEP_W-1:0] channel;
  logic [     AGENTS-1:0][     STEP_W-1:0] channel_next;
  logic [    COUNT_W-1:0]                  pending_count;
  logic [     AGENTS-1:0][            4:0] gained;
  logic [     AGENTS-1:0][            3:0] lost;
  logic [     AGENTS-1:0][    SHORT_W-1:0] deficit_q;
  logic [     AGENTS-1:0][     ROOM_W-1:0] own_left;
  logic [     AGENTS-1:0][            2:0] pending_own;
  logic [     AGENTS-1:0]                  charge_offered;
  logic [     AGENTS-1:0][     ROOM_W-1:0] unseen;
  logic [     AGENTS-1:0]                  read_own;
  logic [     AGENTS-1:0]                  read_own_q;
  logic                                    read_shared;
  logic [     OWED_W-1:0]                  owed;
  logic [    COUNT_W-1:0]                  owed_ahead;
  logic [     AGENTS-1:0]                  room_next;

  // registered snoop admission: own room per agent and count, channel room, shared room
  logic [     AGENTS-1:0][      STEPS-1:0] own_ok;
  logic [     AGENTS-1:0][      STEPS-1:0] own_later;
  logic [     AGENTS-1:0][      STEPS-1:0] channel_ok;
  logic [      STEPS-1:0]                  shared_ok;

  // owners of the freed slot and of the claimed slots
  always_comb begin
    free_owned  = 1'b0;
    free_owner  = '0;
    claim_owned = '0;
    claim_owner = '0;
    for (int i = 0; i < SLOTS; i++) begin
      if (32'(free_slot_q) == i) begin
        free_owned = free_owned | (free_q && owned[i]);
        free_owner = free_owner | owner[i];
      end
      for (int s = 0; s < BKH_SECTORS; s++) begin
        if (32'(claim_slot_q[s]) == i) begin
          claim_owned[s] = claim_owned[s] | (claim_q[s] && owned[i]);
          claim_owner[s] = claim_owner[s] | owner[i];
        end
      end
    end
  end

  // Every slot is written by at most one port in a cycle, so the ports are merged without
  // priority.
  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      owner_write[i] = 1'b0;
      owner_value[i] = '0;
      for (int s = 0; s < BKH_SECTORS; s++) begin
        if (charge_store_q[s] && (32'(charge_slot_q[s]) == i)) begin
          owner_write[i] = 1'b1;
          owner_value[i] = owner_value[i] | charge_store_agent_q[s];
        end
        if (settle_store_q[s] && (32'(settle_slot_q[s]) == i)) begin
          owner_write[i] = 1'b1;
          owner_value[i] = owner_value[i] | settle_store_payer_q[s];
        end
        if (claim_store_q[s] && (32'(claim_store_slot_q[s]) == i)) begin
          owner_write[i] = 1'b1;
          owner_value[i] = owner_value[i] | claim_store_agent_q[s];
        end
      end
    end
  end

  // The owner table is read a cycle before the count, so that its wide selects stay off the
  // path into the room flags. The slots therefore return to their owners a cycle late.
  always_comb begin
    for (int a = 0; a < AGENTS; a++) begin
      returned[a] = '0;
      if (free_owned && (32'(free_owner) == a)) returned[a] = returned[a] + 3'd1;
      for (int s = 0; s < BKH_SECTORS; s++) begin
        if (claim_owned[s] && (32'(claim_owner[s]) == a)) returned[a] = returned[a] + 3'd1;
      end
    end
  end

  // sectors per agent of the read offered and of the snoop reserved, counted before their
  // registers
  always_comb begin
    for (int a = 0; a < AGENTS; a++) begin
      charge_count[a] = '0;
      reserve_paid_count[a] = '0;
      for (int s = 0; s < BKH_SECTORS; s++) begin
        if (charge_mask[s] && (32'(charge_agent[s]) == a)) charge_count[a] = charge_count[a] + 3'd1;
        if (reserve_mask[s] && reserve_paid[s] && (32'(reserve_payer[s]) == a))
          reserve_paid_count[a] = reserve_paid_count[a] + 3'd1;
      end
    end
  end

  // Slots and promises held for each agent's grants, and the unpaid reservations of the
  // snoops in its channel. A snoop that waits for a held agt_snp_ready therefore takes room
  // of the held agent only.
  always_comb begin
    for (int a = 0; a < AGENTS; a++) begin
      gained[a] = '0;
      lost[a]   = 4'(returned_q[a]);
      if (charge_q) gained[a] = gained[a] + 5'(charge_count_q[a]);
      if (reserve_q) gained[a] = gained[a] + 5'(reserve_charge_q[a]);
      if (settle_q && (32'(settle_agent_q) == a))
        lost[a] = lost[a] + 4'(bkh_popcount4(settle_mask_q & ~settle_paid_q));
      for (int s = 0; s < BKH_SECTORS; s++) begin
        if (claim_q[s] && (32'(claim_agent_q[s]) == a)) gained[a] = gained[a] + 5'd1;
        if (settle_q && settle_mask_q[s] && settle_paid_q[s] && !settle_data_q[s] &&
            (32'(settle_payer_q[s]) == a))
          lost[a] = lost[a] + 4'd1;
      end
      used_next[a] = used[a] + COUNT_W'(gained[a]) - COUNT_W'(lost[a]);
    end
  end

  // The flags compare the small changes of the cycle with the headroom that the registered
  // count leaves, instead of waiting for the new count.
  always_comb begin
    for (int a = 0; a < AGENTS; a++) begin
      room_left[a] = ROOM_W'(lost[a]);
      if (32'(used[a]) < AGENT_MIN + FLOOR)
        room_left[a] = room_left[a] + ROOM_W'(AGENT_MIN + FLOOR) - ROOM_W'(used[a]);
      room_needed[a] = ROOM_W'(gained[a]) + ROOM_W'(FLOOR);
    end
  end

  // unpaid reservations per snooped channel
  always_comb begin
    for (int a = 0; a < AGENTS; a++) begin
      channel_next[a] = channel[a];
      if (reserve_q && (32'(reserve_agent_q) == a))
        channel_next[a] = channel_next[a] + STEP_W'(reserve_unpaid_q);
      if (settle_q && (32'(settle_agent_q) == a))
        channel_next[a] = channel_next[a] - STEP_W'(bkh_popcount4(settle_mask_q & ~settle_paid_q));
    end
  end

  // What every agent is owed comes from the registered shortfalls alone, which leaves the
  // pending read and the one charged in the cycle before counted against the free slots but
  // not yet against their agents' shortfalls. The shared flags therefore err on the safe side
  // by up to their eight sectors.
  always_comb begin
    pending_count = pending ? COUNT_W'(bkh_popcount4(charge_mask)) : '0;
    owed = '0;
    for (int a = 0; a < AGENTS; a++) owed = owed + OWED_W'(deficit_q[a]);
    owed_ahead = pending_count + COUNT_W'(owed);
  end

  // Room left in each agent's minimum once the read in the memory unit is charged. A read
  // that the own flag admitted in the cycle before is not yet pending.
  always_comb begin
    for (int a = 0; a < AGENTS; a++) begin
      unseen[a] = read_own_q[a] ? ROOM_W'(BKH_SECTORS) : '0;
      pending_own[a] = pending ? charge_count[a] : '0;
      own_left[a] = '0;
      if (room_left[a] > room_needed[a] + ROOM_W'(pending_own[a]))
        own_left[a] = room_left[a] - room_needed[a] - ROOM_W'(pending_own[a]);
    end
  end

  // agents charged by the snoops that wait in the channel registers for a reservation
  always_comb begin
    charge_offered = '0;
    for (int c = 0; c < AGENTS; c++) begin
      for (int s = 0; s < BKH_SECTORS; s++) begin
        if (offer_valid[c] && offer_mask[c][s] && !offer_paid[c][s]) charge_offered[c] = 1'b1;
        for (int a = 0; a < AGENTS; a++) begin
          if (offer_valid[c] && offer_mask[c][s] && offer_paid[c][s] &&
              (32'(offer_payer[c][s]) == a))
            charge_offered[a] = 1'b1;
        end
      end
    end
  end

  // An agent reads within its own minimum, or beyond it only while the spare slots still
  // cover what every agent is owed, so that held grants never take another agent's minimum.
  // A read that the own flag admits now is not counted yet, so the next own flag keeps room
  // for it. The own flag yields to a snoop that charges the agent, which waits for it.
  always_comb begin
    read_shared = spare >= owed_ahead + COUNT_W'(MARGIN);
    for (int a = 0; a < AGENTS; a++) begin
      read_own[a]  = !charge_offered[a] && (own_left[a] >= ROOM_W'(BKH_SECTORS) + unseen[a]);
      room_next[a] = read_own[a] || read_shared;
    end
  end

  // A snoop is reserved when each payer stays within its minimum and each channel within one
  // snoop's sectors, or when the spare slots still cover what every agent is owed. The counts
  // take a reservation a cycle late, so a snoop that shares a payer or a channel's unpaid room
  // with the one reserved in the cycle before takes only the shared room. Every channel's
  // snoop is checked at once, beside the pick.
  always_comb begin
    logic [2:0] need;
    logic [AGENTS-1:0][2:0] paid_count;
    logic [AGENTS-1:0][2:0] charge_offer;
    logic [2:0] unpaid_count;
    logic own_fits;
    logic own_fits_later;
    logic clash;
    for (int c = 0; c < AGENTS; c++) begin
      need = '0;
      unpaid_count = '0;
      for (int a = 0; a < AGENTS; a++) paid_count[a] = '0;
      for (int s = 0; s < BKH_SECTORS; s++) begin
        if (offer_mask[c][s]) begin
          need = need + 1'b1;
          if (!offer_paid[c][s]) unpaid_count = unpaid_count + 1'b1;
          for (int a = 0; a < AGENTS; a++) begin
            if (offer_paid[c][s] && (32'(offer_payer[c][s]) == a))
              paid_count[a] = paid_count[a] + 1'b1;
          end
        end
      end
      own_fits = 1'b1;
      own_fits_later = 1'b1;
      clash = 1'b0;
      for (int a = 0; a < AGENTS; a++) begin
        charge_offer[a] = paid_count[a] + ((a == c) ? unpaid_count : '0);
        if (!own_ok[a][charge_offer[a]]) own_fits = 1'b0;
        if (!own_later[a][charge_offer[a]]) own_fits_later = 1'b0;
        if (reserve_q && (charge_offer[a] != '0) && (reserve_charge_q[a] != '0)) clash = 1'b1;
      end
      offer_room[c] = (own_fits && channel_ok[c][unpaid_count] && !clash) || shared_ok[need];
      offer_wait[c] = !offer_room[c] && own_fits_later && channel_ok[c][unpaid_count] && !clash;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charge_q <= 1'b0;
      charge_mask_q <= '0;
      charge_slot_q <= '0;
      charge_count_q <= '0;
      free_q <= 1'b0;
      free_slot_q <= '0;
      charge_store_q <= '0;
      settle_store_q <= '0;
      claim_store_q <= '0;
      claim_store_slot_q <= '0;
      charge_store_agent_q <= '0;
      settle_store_payer_q <= '0;
      claim_store_agent_q <= '0;
      free_store_q <= 1'b0;
      free_store_slot_q <= '0;
      reserve_q <= 1'b0;
      reserve_charge_q <= '0;
      reserve_unpaid_q <= '0;
      reserve_agent_q <= '0;
      settle_q <= 1'b0;
      settle_mask_q <= '0;
      settle_paid_q <= '0;
      settle_payer_q <= '0;
      settle_agent_q <= '0;
      settle_data_q <= '0;
      settle_slot_q <= '0;
      claim_q <= '0;
      claim_slot_q <= '0;
      claim_agent_q <= '0;
      owned <= '0;
      owner <= '0;
      returned_q <= '0;
      for (int a = 0; a < AGENTS; a++) deficit_q[a] <= SHORT_W'(AGENT_MIN);
      used <= '0;
      channel <= '0;
      read_room <= '0;
      snoop_room <= '0;
      own_ok <= '0;
      own_later <= '0;
      read_own_q <= '0;
      channel_ok <= '0;
      shared_ok <= '0;
    end else begin
      charge_q <= charge_valid;
      charge_mask_q <= charge_mask;
      charge_slot_q <= charge_slot;
      charge_count_q <= charge_count;
      reserve_q <= reserve_take;
      for (int a = 0; a < AGENTS; a++) begin
        reserve_charge_q[a] <= reserve_paid_count[a] +
            ((32'(reserve_agent) == a) ? 3'(bkh_popcount4(reserve_mask & ~reserve_paid)) : '0);
      end
      reserve_unpaid_q <= 3'(bkh_popcount4(reserve_mask & ~reserve_paid));
      reserve_agent_q <= reserve_agent;
      settle_q <= settle_valid;
      settle_mask_q <= settle_mask;
      settle_paid_q <= settle_paid;
      settle_payer_q <= settle_payer;
      settle_agent_q <= settle_agent;
      settle_data_q <= settle_data;
      settle_slot_q <= settle_slot;
      claim_q <= claim_valid;
      claim_slot_q <= claim_slot;
      claim_agent_q <= claim_agent;
      free_q <= slot_free_valid;
      free_slot_q <= slot_free;
      charge_store_q <= charge_valid ? charge_mask : '0;
      settle_store_q <= settle_valid ? settle_mask & settle_paid & settle_data : '0;
      claim_store_q <= claim_valid;
      claim_store_slot_q <= claim_slot;
      charge_store_agent_q <= charge_agent;
      settle_store_payer_q <= settle_payer;
      claim_store_agent_q <= claim_agent;
      free_store_q <= slot_free_valid;
      free_store_slot_q <= slot_free;
      for (int i = 0; i < SLOTS; i++) begin
        if (owner_write[i]) begin
          owned[i] <= 1'b1;
          owner[i] <= owner_value[i];
        end else if (free_store_q && (32'(free_store_slot_q) == i)) begin
          owned[i] <= 1'b0;
        end
      end
      returned_q <= returned;
      used <= used_next;
      for (int a = 0; a < AGENTS; a++) begin
        deficit_q[a] <= (room_left[a] > room_needed[a]) ?
            SHORT_W'(room_left[a] - room_needed[a]) : '0;
      end
      channel <= channel_next;
      read_room <= room_next;
      read_own_q <= read_own;
      for (int n = 0; n < STEPS; n++) begin
        shared_ok[n] <= (n <= BKH_SECTORS) && (spare >= owed_ahead + COUNT_W'(SNOOP_MARGIN + n));
        for (int a = 0; a < AGENTS; a++) begin
          own_ok[a][n] <= (n == 0) || ((n <= BKH_SECTORS) && (read_own[a] ?
              (ROOM_W'(n + BKH_SECTORS) + unseen[a] <= own_left[a]) :
              (ROOM_W'(n) + unseen[a] <= own_left[a])));
          own_later[a][n] <= (n == 0) || ((n <= BKH_SECTORS) && (ROOM_W'(n) <= own_left[a]));
          channel_ok[a][n] <= (n == 0) || (32'(channel_next[a]) + n <= BKH_SECTORS);
        end
      end
      for (int a = 0; a < AGENTS; a++) begin
        snoop_room[a] <= (ROOM_W'(BKH_SECTORS) <= own_left[a]) ||
            (spare >= owed_ahead + COUNT_W'(SNOOP_MARGIN + BKH_SECTORS));
      end
    end
  end

`ifndef SYNTHESIS
  // the owner is written a cycle after the charge, long before the slot's R beat
  for (genvar s = 0; s < BKH_SECTORS; s++) begin : g_charge
    a_charge_agent :
    assert property (@(posedge clk) disable iff (!rst_n) charge_valid && charge_mask[s] |->
        32'(charge_agent[s]) < AGENTS);
    a_free_after_owner :
    assert property (@(posedge clk) disable iff (!rst_n) charge_q && charge_mask_q[s] |->
        !(free_q && free_slot_q == charge_slot_q[s]));
    a_settle_before_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        settle_q && settle_mask_q[s] && settle_paid_q[s] && settle_data_q[s] |->
        !(free_q && free_slot_q == settle_slot_q[s]));
    a_claim_before_free :
    assert property (@(posedge clk) disable iff (!rst_n) claim_q[s] |->
        !(free_q && free_slot_q == claim_slot_q[s]));
    a_claim_agent :
    assert property (@(posedge clk) disable iff (!rst_n) claim_valid[s] |-> 32'(claim_agent[s]) < AGENTS);
  end
  for (genvar a = 0; a < AGENTS; a++) begin : g_used
    a_lost_above_floor :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(lost[a]) < FLOOR);
    a_used_returned :
    assert property (@(posedge clk) disable iff (!rst_n) COUNT_W'(lost[a]) <= used[a] + COUNT_W'(gained[a]));
    a_channel_returned :
    assert property (@(posedge clk) disable iff (!rst_n)
        settle_q && (32'(settle_agent_q) == a) |->
        32'(bkh_popcount4(
        settle_mask_q & ~settle_paid_q
    )) <=
        32'(channel[a]) + ((reserve_q && (32'(reserve_agent_q) == a)) ? 32'(reserve_unpaid_q) : 0));
    a_channel_within :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(channel[a]) <= CFG.snoops * BKH_SECTORS);
    a_deficit_follows :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(deficit_q[a]) == ((32'(used[a]) < AGENT_MIN) ? AGENT_MIN - 32'(used[a]) : 0));
  end

  // the room that the counts hold in reservations never exceeds the buffer
  int unsigned reserved_total;

  always_comb begin
    reserved_total = 0;
    for (int a = 0; a < AGENTS; a++) reserved_total = reserved_total + 32'(channel[a]);
  end

  // at most one port writes a slot's owner in a cycle
  logic [SLOTS-1:0] owner_clash;

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      int unsigned writers;
      writers = 0;
      for (int s = 0; s < BKH_SECTORS; s++) begin
        if (charge_q && charge_mask_q[s] && (32'(charge_slot_q[s]) == i)) writers++;
        if (settle_q && settle_mask_q[s] && settle_paid_q[s] && settle_data_q[s] &&
            (32'(settle_slot_q[s]) == i))
          writers++;
        if (claim_q[s] && (32'(claim_slot_q[s]) == i)) writers++;
      end
      owner_clash[i] = writers > 1;
    end
  end

  a_owner_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n) owner_clash == '0);
  // the owner table's copies follow the registers that the counts read, unknown bits included
  a_store_valids :
  assert property (@(posedge clk) disable iff (!rst_n)
      charge_store_q === (charge_q ? charge_mask_q : '0) &&
      settle_store_q === (settle_q ? settle_mask_q & settle_paid_q & settle_data_q : '0) &&
      claim_store_q === claim_q && free_store_q === free_q);
  a_store_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) free_q |-> free_store_slot_q == free_slot_q);
  for (genvar s = 0; s < BKH_SECTORS; s++) begin : g_store
    a_store_claim :
    assert property (@(posedge clk) disable iff (!rst_n) claim_q[s] |->
        claim_store_slot_q[s] == claim_slot_q[s] && claim_store_agent_q[s] == claim_agent_q[s]);
    a_store_settle :
    assert property (@(posedge clk) disable iff (!rst_n) settle_store_q[s] |->
        settle_store_payer_q[s] == settle_payer_q[s]);
  end
  a_reserved_within :
  assert property (@(posedge clk) disable iff (!rst_n) reserved_total <= SLOTS);
  a_reserve_agent :
  assert property (@(posedge clk) disable iff (!rst_n) reserve_take |-> 32'(reserve_agent) < AGENTS);

  // every unpaid reservation is held in its snooped agent's own count, and a snoop kept for
  // its agents' reads is reserved or given back by its third cycle
  for (genvar a = 0; a < AGENTS; a++) begin : g_channel_charged
    a_channel_charged :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(channel[a]) <= 32'(used[a]));
    a_wait_ends :
    assert property (@(posedge clk) disable iff (!rst_n)
        offer_valid[a] && offer_wait[a] ##1
        (offer_valid[a] && $stable(
        offer_mask[a]
    ) && $stable(
        offer_paid[a]
    ) && $stable(
        offer_payer[a]
    )) [* 2] |-> !offer_wait[a]);
    a_read_yields :
    assert property (@(posedge clk) disable iff (!rst_n)
        charge_offered[a] && !read_shared |=> !read_room[a]);
  end
`endif

endmodule
