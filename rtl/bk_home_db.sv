module bk_home_db
  import bk_home_pkg::*;
#(
    parameter bk_home_cfg_t CFG = BKH_CFG_DEFAULT,
    localparam int unsigned AGENTS = CFG.agents
) (
    input logic clk,
    input logic rst_n,

    // slot allocation for memory reads
    input  logic                                    mem_alloc_valid,
    input  logic [BKH_SECTORS-1:0]                  mem_alloc_mask,
    output logic                                    mem_alloc_ready,
    output logic [BKH_SECTORS-1:0][ BKH_SLOT_W-1:0] mem_alloc_slot,
    input  logic                                    mem_alloc_pending,
    input  logic [BKH_SECTORS-1:0][BKH_AGENT_W-1:0] mem_alloc_agent,

    // agents whose memory reads may take slots
    output logic [AGENTS-1:0] read_room,

    // slot allocation for write-backs and snoop data; a snoop response takes its data slots
    // out of its snoop's reservation and gives back the rest, counted by release
    input  logic                                   in_alloc_valid,
    input  logic [BKH_SECTORS-1:0]                 in_alloc_mask,
    input  logic [            2:0]                 in_alloc_release,
    output logic                                   in_alloc_ready,
    output logic [BKH_SECTORS-1:0][BKH_SLOT_W-1:0] in_alloc_slot,

    // every snoop reserves a slot per sector before it is offered to its agent; a paid sector
    // is charged to its payer, and a snoop without room goes back to its entry
    input  logic [AGENTS-1:0]                                   snoop_valid,
    input  logic [AGENTS-1:0][BKH_SECTORS-1:0]                  snoop_mask,
    input  logic [AGENTS-1:0][BKH_SECTORS-1:0]                  snoop_paid,
    input  logic [AGENTS-1:0][BKH_SECTORS-1:0][BKH_AGENT_W-1:0] snoop_payer,
    input  logic [AGENTS-1:0]                                   snoop_sent,
    output logic [AGENTS-1:0]                                   snoop_open,
    output logic [AGENTS-1:0]                                   snoop_cancel,
    output logic [AGENTS-1:0]                                   snoop_room,

    // snoops answered, and data that transactions took for their grants
    input logic                                    settle_valid,
    input logic [BKH_SECTORS-1:0]                  settle_mask,
    input logic [BKH_SECTORS-1:0]                  settle_paid,
    input logic [BKH_SECTORS-1:0][BKH_AGENT_W-1:0] settle_payer,
    input logic [BKH_AGENT_W-1:0]                  settle_agent,
    input logic [BKH_SECTORS-1:0]                  settle_data,
    input logic [BKH_SECTORS-1:0][ BKH_SLOT_W-1:0] settle_slot,
    input logic [BKH_SECTORS-1:0]                  claim_valid,
    input logic [BKH_SECTORS-1:0][ BKH_SLOT_W-1:0] claim_slot,
    input logic [BKH_SECTORS-1:0][BKH_AGENT_W-1:0] claim_agent,

    // slots given back by the tables, and by ingress for data it dropped
    input logic                                   slot_free_valid,
    input logic [ BKH_SLOT_W-1:0]                 slot_free,
    input logic [BKH_SECTORS-1:0]                 in_free_valid,
    input logic [BKH_SECTORS-1:0][BKH_SLOT_W-1:0] in_free,

    // whole sectors of R beats; claim comes from a register with every beat, wanted or not
    input logic                       mem_claim,
    input logic                       mem_write,
    input logic [     BKH_SLOT_W-1:0] mem_write_slot,
    input logic [BKH_SECTOR_BITS-1:0] mem_write_data,

    // half sectors of data flits, one port per half
    input  logic [1:0]                    half_write_valid,
    output logic [1:0]                    half_write_ready,
    input  logic [1:0][   BKH_SLOT_W-1:0] half_write_slot,
    input  logic [1:0][BKH_FLIT_BITS-1:0] half_write_data,

    // whole sector reads, data the cycle after the handshake
    input  logic                       rsp_read_valid,
    output logic                       rsp_read_ready,
    input  logic [     BKH_SLOT_W-1:0] rsp_read_slot,
    input  logic                       wr_read_valid,
    output logic                       wr_read_ready,
    input  logic [     BKH_SLOT_W-1:0] wr_read_slot,
    output logic [BKH_SECTOR_BITS-1:0] read_data
);

  localparam int unsigned SLOTS = CFG.db_slots;
  localparam int unsigned SLOT_IDX_W = $clog2(SLOTS);
  localparam int unsigned RING = 2 ** SLOT_IDX_W;
  localparam int unsigned COUNT_W = $clog2(SLOTS + 1) + 1;
  localparam int unsigned POPS = 2 * BKH_SECTORS;
  localparam int unsigned PUSHES = BKH_SECTORS + 1;
  localparam int unsigned HALF_BITS = BKH_SECTOR_BITS / 2;
  localparam int unsigned PAYER_W = BKH_SECTORS * BKH_AGENT_W;
  // sizes that the room checks compare, enough for a reservation and both allocations
  localparam int unsigned LOOK = 2 ** $clog2(3 * BKH_SECTORS + 1);
  localparam int unsigned SIZES = 2 ** $clog2(BKH_SECTORS + 1);

  logic [     BKH_SLOT_W-1:0] ring            [  RING];
  logic [     SLOT_IDX_W-1:0] head;
  logic [     SLOT_IDX_W-1:0] tail;
  logic [        COUNT_W-1:0] free_count;
  logic [        COUNT_W-1:0] reserved;
  logic [        COUNT_W-1:0] spare;
  logic                       in_first;

  logic [     BKH_SLOT_W-1:0] pop_list        [  POPS];
  logic [        COUNT_W-1:0] mem_need;
  logic [        COUNT_W-1:0] in_need;
  logic [        COUNT_W-1:0] in_release;
  logic                       mem_grant;
  logic                       in_grant;
  logic [                3:0] mem_base;
  logic [                3:0] in_base;
  logic [                3:0] popped;

  logic [         AGENTS-1:0] held;
  logic [         AGENTS-1:0] reserve_request;
  logic [         AGENTS-1:0] reserve_pick;
  logic                       reserve_any;
  logic [        COUNT_W-1:0] reserve_need;
  logic [    BKH_SECTORS-1:0] reserve_mask;
  logic [    BKH_SECTORS-1:0] reserve_paid;
  logic [        PAYER_W-1:0] reserve_payer;
  logic [    BKH_AGENT_W-1:0] reserve_agent;
  logic                       reserve_room;
  logic [         AGENTS-1:0] offer_room;
  logic [         AGENTS-1:0] offer_wait;
  logic [         AGENTS-1:0] offer_valid;
  logic                       reserve_wait;
  logic                       reserve_fit;
  logic                       reserve_grant;

  logic [                2:0] offer_need      [AGENTS];
  logic [         AGENTS-1:0] offer_fit;
  logic [                2:0] reserve_taken;
  logic [           LOOK-1:0] spare_covers;
  logic [           LOOK-1:0] released_covers;
  logic [          SIZES-1:0] mem_grant_by;
  logic [          SIZES-1:0] in_grant_by;
  logic [                2:0] outcome;

  // counts for each outcome of the grants, kept apart so that no adder follows a grant
  (* dont_touch *)logic [     SLOT_IDX_W-1:0] head_by         [     4];
  (* dont_touch *)logic [        COUNT_W-1:0] free_by         [     4];
  (* dont_touch *)logic [        COUNT_W-1:0] reserved_by     [     8];
  (* dont_touch *)logic [        COUNT_W-1:0] spare_by        [     8];

  logic [                3:0] pushed;
  logic [     BKH_SLOT_W-1:0] push_list       [PUSHES];
  logic [         PUSHES-1:0] push_valid;
  logic [     BKH_SLOT_W-1:0] push_slot       [PUSHES];

  logic                       read_wr_turn;
  logic                       read_fire;
  logic [                1:0] half_fire;
  logic [          SLOTS-1:0] from_memory;
  logic                       read_memory;
  logic [BKH_SECTOR_BITS-1:0] memory_data;
  logic [BKH_SECTOR_BITS-1:0] flit_data;

  // free list, read ahead eight deep
  always_comb begin
    for (int k = 0; k < POPS; k++) pop_list[k] = ring[SLOT_IDX_W'(head+SLOT_IDX_W'(k))];
  end

  assign mem_need = mem_alloc_valid ? COUNT_W'(bkh_popcount4(mem_alloc_mask)) : '0;
  assign in_need = in_alloc_valid ? COUNT_W'(bkh_popcount4(in_alloc_mask)) : '0;
  assign in_release = ((reserved >= COUNT_W'(8)) || (in_alloc_release <= 3'(reserved))) ?
      COUNT_W'(in_alloc_release) : reserved;

  // Snoop reservations, one agent a cycle, ahead of the allocations. A snoop refused for room
  // goes back to its entry, so that it never holds up its channel's snoops of other payers. A
  // snoop that only waits for its payer's reads to be counted stays in the register.
  assign offer_valid = snoop_valid & ~held;
  assign reserve_request = offer_valid & ~snoop_cancel;
  assign reserve_any = reserve_request != '0;

  bk_rr_arb #(
      .N(AGENTS)
  ) u_reserve_arb (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (reserve_request),
      .grant(reserve_pick),
      .take (reserve_any)
  );

  // size and fit of every channel's snoop, ahead of the pick
  always_comb begin
    for (int a = 0; a < AGENTS; a++) begin
      offer_need[a] = 3'(bkh_popcount4(snoop_mask[a]));
      offer_fit[a]  = spare_covers[4'(offer_need[a])];
    end
  end

  always_comb begin
    reserve_mask  = '0;
    reserve_paid  = '0;
    reserve_payer = '0;
    reserve_agent = '0;
    reserve_need  = '0;
    reserve_taken = '0;
    for (int a = 0; a < AGENTS; a++) begin
      if (reserve_pick[a]) begin
        reserve_mask  = reserve_mask | snoop_mask[a];
        reserve_paid  = reserve_paid | snoop_paid[a];
        reserve_payer = reserve_payer | snoop_payer[a];
        reserve_agent = reserve_agent | BKH_AGENT_W'(a);
        reserve_need  = reserve_need | COUNT_W'(offer_need[a]);
        if (offer_fit[a]) reserve_taken = reserve_taken | offer_need[a];
      end
    end
  end

  // The spare count is a register, and the room checks compare it with every size at once,
  // so that the late sizes of the picked snoop and of the allocations only select a result.
  always_comb begin
    for (int k = 0; k < LOOK; k++) spare_covers[k] = spare >= COUNT_W'(k);
  end

  // the slots a snoop response gives back shift the sizes that the spare slots cover
  assign released_covers = (spare_covers << in_release[2:0]) |
      LOOK'((LOOK'(2) << in_release[2:0]) - LOOK'(1));

  // the allocations leave room for the picked snoop before its room is known, which keeps the
  // room check off their path and only holds them back in a cycle of refusal
  assign reserve_fit = (reserve_pick & offer_fit) != '0;
  assign reserve_room = (reserve_pick & offer_room) != '0;
  assign reserve_grant = reserve_fit && reserve_room;
  assign reserve_wait = reserve_fit && ((reserve_pick & offer_wait) != '0);
  assign snoop_open = held | (reserve_grant ? reserve_pick : '0);

  // The counts are worked out for each outcome of the two allocations and of the
  // reservation, and the late grants only choose among them.
  always_comb begin
    for (int choice = 0; choice < 8; choice++) begin
      logic [COUNT_W-1:0] taken;
      logic [COUNT_W-1:0] given;
      logic [COUNT_W-1:0] booked;
      taken  = (choice[0] ? mem_need : '0) + (choice[1] ? in_need : '0);
      given  = choice[1] ? in_release : '0;
      booked = choice[2] ? reserve_need : '0;
      if (choice < 4) begin
        head_by[choice] = head + SLOT_IDX_W'(taken);
        free_by[choice] = free_count + COUNT_W'(pushed) - taken;
      end
      reserved_by[choice] = reserved - given + booked;
      spare_by[choice] = spare + COUNT_W'(pushed) - taken + given - booked;
    end
  end

  assign outcome = {reserve_grant, in_grant, mem_grant};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) snoop_cancel <= '0;
    else snoop_cancel <= (reserve_any && !reserve_grant && !reserve_wait) ? reserve_pick : '0;
  end

  // Both allocations may be served in one cycle, and the one refused last time goes first.
  // They are decided for every size that the picked snoop may take, and its size chooses.
  always_comb begin
    for (int size = 0; size < SIZES; size++) begin
      if (in_first) begin
        in_grant_by[size] = in_alloc_valid && released_covers[4'(in_need)+4'(size)];
        mem_grant_by[size] = mem_alloc_valid && (in_grant_by[size] ?
            released_covers[4'(mem_need)+4'(in_need)+4'(size)] :
            spare_covers[4'(mem_need)+4'(size)]);
      end else begin
        mem_grant_by[size] = mem_alloc_valid && spare_covers[4'(mem_need)+4'(size)];
        in_grant_by[size] = in_alloc_valid && (mem_grant_by[size] ?
            released_covers[4'(in_need)+4'(mem_need)+4'(size)] :
            released_covers[4'(in_need)+4'(size)]);
      end
    end
  end

  assign mem_grant = mem_grant_by[reserve_taken];
  assign in_grant = in_grant_by[reserve_taken];

  assign mem_base = in_first && in_grant ? 4'(in_need) : 4'd0;
  assign in_base = !in_first && mem_grant ? 4'(mem_need) : 4'd0;
  assign popped = (mem_grant ? 4'(mem_need) : 4'd0) + (in_grant ? 4'(in_need) : 4'd0);
  assign mem_alloc_ready = mem_grant;
  assign in_alloc_ready = in_grant;

  // popped slots handed to the requested sectors in ascending order
  always_comb begin
    logic [3:0] mem_rank;
    logic [3:0] in_rank;
    mem_rank = mem_base;
    in_rank  = in_base;
    for (int sector = 0; sector < BKH_SECTORS; sector++) begin
      mem_alloc_slot[sector] = pop_list[3'(mem_rank)];
      in_alloc_slot[sector] = pop_list[3'(in_rank)];
      mem_rank = mem_rank + 4'(mem_alloc_mask[sector]);
      in_rank = in_rank + 4'(in_alloc_mask[sector]);
    end
  end

  // freed slots packed for the ring
  always_comb begin
    push_valid[0] = slot_free_valid;
    push_slot[0]  = slot_free;
    for (int sector = 0; sector < BKH_SECTORS; sector++) begin
      push_valid[1+sector] = in_free_valid[sector];
      push_slot[1+sector]  = in_free[sector];
    end
    pushed = '0;
    for (int k = 0; k < PUSHES; k++) push_list[k] = '0;
    for (int k = 0; k < PUSHES; k++) begin
      if (push_valid[k]) begin
        push_list[3'(pushed)] = push_slot[k];
        pushed = pushed + 4'd1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < RING; index++) ring[index] <= BKH_SLOT_W'(index);
      head <= '0;
      tail <= SLOT_IDX_W'(SLOTS);
      free_count <= COUNT_W'(SLOTS);
      reserved <= '0;
      spare <= COUNT_W'(SLOTS);
      held <= '0;
      in_first <= 1'b0;
    end else begin
      for (int k = 0; k < PUSHES; k++) begin
        if (4'(k) < pushed) ring[SLOT_IDX_W'(tail+SLOT_IDX_W'(k))] <= push_list[k];
      end
      head <= head_by[outcome[1:0]];
      tail <= tail + SLOT_IDX_W'(pushed);
      free_count <= free_by[outcome[1:0]];
      reserved <= reserved_by[outcome];
      spare <= spare_by[outcome];
      held <= snoop_open & ~snoop_sent;
      if (in_alloc_valid && !in_grant) in_first <= 1'b1;
      else if (in_grant) in_first <= 1'b0;
    end
  end

  // slots held for each agent's grants
  bk_home_db_room #(
      .CFG(CFG)
  ) u_room (
      .clk            (clk),
      .rst_n          (rst_n),
      .pending        (mem_alloc_pending),
      .charge_valid   (mem_grant),
      .charge_mask    (mem_alloc_mask),
      .charge_slot    (mem_alloc_slot),
      .charge_agent   (mem_alloc_agent),
      .reserve_take   (reserve_grant),
      .reserve_mask   (reserve_mask),
      .reserve_paid   (reserve_paid),
      .reserve_payer  (reserve_payer),
      .reserve_agent  (reserve_agent),
      .offer_valid    (offer_valid),
      .offer_mask     (snoop_mask),
      .offer_paid     (snoop_paid),
      .offer_payer    (snoop_payer),
      .offer_room     (offer_room),
      .offer_wait     (offer_wait),
      .settle_valid   (settle_valid),
      .settle_mask    (settle_mask),
      .settle_paid    (settle_paid),
      .settle_payer   (settle_payer),
      .settle_agent   (settle_agent),
      .settle_data    (settle_data),
      .settle_slot    (settle_slot),
      .claim_valid    (claim_valid),
      .claim_slot     (claim_slot),
      .claim_agent    (claim_agent),
      .slot_free_valid(slot_free_valid),
      .slot_free      (slot_free),
      .spare          (spare),
      .read_room      (read_room),
      .snoop_room     (snoop_room)
  );

  localparam int unsigned READ_COPIES = 2;

  logic rsp_from_memory;
  logic wr_from_memory;

  // Each array takes its read address, enable and reader choice in copies that synthesis
  // keeps apart, so that no late net drives more than a few macros and the ready to the
  // response unit drives none of them.
  (* dont_touch *) logic [1:0][READ_COPIES-1:0][SLOT_IDX_W-1:0] memory_read_slot;
  (* dont_touch *) logic [1:0][READ_COPIES-1:0][SLOT_IDX_W-1:0] flit_read_slot;
  (* dont_touch *) logic [1:0][READ_COPIES-1:0] memory_read_rsp;
  (* dont_touch *) logic [1:0][READ_COPIES-1:0] flit_read_rsp;
  (* dont_touch *) logic [1:0] memory_read_enable;
  (* dont_touch *) logic [1:0] flit_read_enable;

  // one sector read a cycle, the two readers take turns when both ask
  assign rsp_read_ready = rsp_read_valid && !(wr_read_valid && read_wr_turn);
  assign wr_read_ready = wr_read_valid && !rsp_read_ready;
  assign read_fire = rsp_read_ready || wr_read_ready;

  always_comb begin
    for (int half = 0; half < 2; half++) begin
      memory_read_enable[half] = rsp_read_valid || wr_read_valid;
      flit_read_enable[half]   = rsp_read_valid || wr_read_valid;
      for (int copy = 0; copy < READ_COPIES; copy++) begin
        memory_read_rsp[half][copy] = rsp_read_valid && !(wr_read_valid && read_wr_turn);
        flit_read_rsp[half][copy] = rsp_read_valid && !(wr_read_valid && read_wr_turn);
        memory_read_slot[half][copy] = SLOT_IDX_W'(memory_read_rsp[half][copy] ? rsp_read_slot
                                                                                : wr_read_slot);
        flit_read_slot[half][copy] = SLOT_IDX_W'(flit_read_rsp[half][copy] ? rsp_read_slot
                                                                            : wr_read_slot);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_wr_turn <= 1'b0;
    end else if (rsp_read_valid && wr_read_valid) begin
      read_wr_turn <= rsp_read_ready;
    end
  end

  // R beats and data flits write separate RAMs, so a flit never waits for an R beat. Each
  // slot remembers which of the two its data was last written to.
  assign half_write_ready = half_write_valid;
  assign half_fire = half_write_ready;

  // the flag is looked up for each reader apart from the copies of the read address
  assign rsp_from_memory = from_memory[SLOT_IDX_W'(rsp_read_slot)];
  assign wr_from_memory = from_memory[SLOT_IDX_W'(wr_read_slot)];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      from_memory <= '0;
      read_memory <= 1'b0;
    end else begin
      for (int half = 0; half < 2; half++) begin
        if (half_fire[half]) from_memory[SLOT_IDX_W'(half_write_slot[half])] <= 1'b0;
      end
      if (mem_write) from_memory[SLOT_IDX_W'(mem_write_slot)] <= 1'b1;
      if (read_fire) read_memory <= rsp_read_ready ? rsp_from_memory : wr_from_memory;
    end
  end

  // sector halves of R beats and of data flits
  for (genvar half = 0; half < 2; half++) begin : g_half
    bk_ram_2p #(
        .DEPTH      (SLOTS),
        .WIDTH      (HALF_BITS),
        .READ_COPIES(READ_COPIES)
    ) u_memory_ram (
        .clk  (clk),
        .re   (memory_read_enable[half]),
        .raddr(memory_read_slot[half]),
        .rdata(memory_data[half*HALF_BITS+:HALF_BITS]),
        .we   (mem_write),
        .waddr(SLOT_IDX_W'(mem_write_slot)),
        .wdata(mem_write_data[half*HALF_BITS+:HALF_BITS])
    );

    bk_ram_2p #(
        .DEPTH      (SLOTS),
        .WIDTH      (HALF_BITS),
        .READ_COPIES(READ_COPIES)
    ) u_ram (
        .clk  (clk),
        .re   (flit_read_enable[half]),
        .raddr(flit_read_slot[half]),
        .rdata(flit_data[half*HALF_BITS+:HALF_BITS]),
        .we   (half_fire[half]),
        .waddr(SLOT_IDX_W'(half_write_slot[half])),
        .wdata(half_write_data[half])
    );
  end

  assign read_data = read_memory ? memory_data : flit_data;

`ifndef SYNTHESIS
  // every slot is out at most once, and only an allocated slot comes back
  logic [SLOTS-1:0] slot_out;
  logic [SLOTS-1:0] slot_taken;
  logic [SLOTS-1:0] slot_given;

  always_comb begin
    slot_taken = '0;
    slot_given = '0;
    if (slot_free_valid) slot_given[SLOT_IDX_W'(slot_free)] = 1'b1;
    for (int sector = 0; sector < BKH_SECTORS; sector++) begin
      if (mem_grant && mem_alloc_mask[sector])
        slot_taken[SLOT_IDX_W'(mem_alloc_slot[sector])] = 1'b1;
      if (in_grant && in_alloc_mask[sector]) slot_taken[SLOT_IDX_W'(in_alloc_slot[sector])] = 1'b1;
      if (in_free_valid[sector]) slot_given[SLOT_IDX_W'(in_free[sector])] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) slot_out <= '0;
    else slot_out <= (slot_out | slot_taken) & ~slot_given;
  end

  a_alloc_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_taken & slot_out) == '0);
  a_free_out_slot :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_given & ~slot_out) == '0);
  a_alloc_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(slot_taken) == 32'(popped));
  a_free_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(slot_given) == 32'(pushed));
  a_spare_follows :
  assert property (@(posedge clk) disable iff (!rst_n) spare == free_count - reserved);
  a_reserve_covered :
  assert property (@(posedge clk) disable iff (!rst_n) reserved <= free_count);
  a_snoop_sent_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) (snoop_sent & ~snoop_open) == '0);
  a_snoop_sent_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (snoop_sent & ~snoop_valid) == '0);
  a_cancel_unopened :
  assert property (@(posedge clk) disable iff (!rst_n) (snoop_cancel & (held | snoop_sent)) == '0);
  a_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(free_count) + $countones(
      slot_out
  ) == SLOTS);
  a_writes_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_write |-> !(half_fire[0] && half_write_slot[0] == mem_write_slot)
          && !(half_fire[1] && half_write_slot[1] == mem_write_slot));
  a_claim_before_write :
  assert property (@(posedge clk) disable iff (!rst_n) mem_write |-> mem_claim);
  a_read_enable_copies :
  assert property (@(posedge clk) disable iff (!rst_n) read_fire == (rsp_read_valid || wr_read_valid));
  a_read_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n) read_fire |->
      32'(rsp_read_ready ? rsp_read_slot : wr_read_slot) < SLOTS);
`endif

endmodule
