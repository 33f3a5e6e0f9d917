// data-buffer room of agents whose grants do not leave: snoop reservations, snoop data and
// write-back data charged to the agent whose grant takes them
module tb_home_room;
  import bk_home_pkg::*;

  localparam bk_home_cfg_t CFG = BKH_CFG_DEFAULT;
  localparam int AGENTS = CFG.agents;
  localparam int SLOTS = CFG.db_slots;
  // the minimum that every agent is owed, from the design notes, section Data buffer
  localparam int MINIMUM = 8;
  localparam int WAIT = 20;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   errors = 0;
  int   checks = 0;

  always #5 clk = ~clk;

  task automatic fail(input string what);
    errors++;
    $error("%s", what);
  endtask

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) fail(what);
  endtask

  // snoops in the agents' channel registers
  logic [AGENTS-1:0] snoop_valid = '0;
  logic [AGENTS-1:0][BKH_SECTORS-1:0] snoop_mask = '0;
  logic [AGENTS-1:0][BKH_SECTORS-1:0] snoop_paid = '0;
  logic [AGENTS-1:0][BKH_SECTORS-1:0][BKH_AGENT_W-1:0] snoop_payer = '0;
  logic [AGENTS-1:0] snoop_sent;
  logic [AGENTS-1:0] snoop_open;
  logic [AGENTS-1:0] snoop_cancel;
  logic [AGENTS-1:0] snoop_room;
  logic [AGENTS-1:0] read_room;

  // snoop responses and write-backs through the allocation port, answered snoops, slots back
  logic in_alloc_valid = 1'b0;
  logic [BKH_SECTORS-1:0] in_alloc_mask = '0;
  logic [2:0] in_alloc_release = '0;
  logic in_alloc_ready;
  logic [BKH_SECTORS-1:0][BKH_SLOT_W-1:0] in_alloc_slot;
  logic settle_valid = 1'b0;
  logic [BKH_SECTORS-1:0] settle_mask = '0;
  logic [BKH_SECTORS-1:0] settle_paid = '0;
  logic [BKH_SECTORS-1:0][BKH_AGENT_W-1:0] settle_payer = '0;
  logic [BKH_AGENT_W-1:0] settle_agent = '0;
  logic [BKH_SECTORS-1:0] settle_data = '0;
  logic [BKH_SECTORS-1:0][BKH_SLOT_W-1:0] settle_slot = '0;
  logic [BKH_SECTORS-1:0] claim_valid = '0;
  logic [BKH_SECTORS-1:0][BKH_SLOT_W-1:0] claim_slot = '0;
  logic [BKH_SECTORS-1:0][BKH_AGENT_W-1:0] claim_agent = '0;
  logic slot_free_valid = 1'b0;
  logic [BKH_SLOT_W-1:0] slot_free = '0;
  logic [BKH_SECTOR_BITS-1:0] read_data;
  logic mem_alloc_ready;
  logic [BKH_SECTORS-1:0][BKH_SLOT_W-1:0] mem_alloc_slot;
  logic [1:0] half_write_ready;
  logic rsp_read_ready;
  logic wr_read_ready;

  // every agent's channel is ready
  assign snoop_sent = snoop_valid & snoop_open;

  bk_home_db #(
      .CFG(CFG)
  ) u_db (
      .clk              (clk),
      .rst_n            (rst_n),
      .mem_alloc_valid  (1'b0),
      .mem_alloc_mask   ('0),
      .mem_alloc_ready  (mem_alloc_ready),
      .mem_alloc_slot   (mem_alloc_slot),
      .mem_alloc_pending(1'b0),
      .mem_alloc_agent  ('0),
      .read_room        (read_room),
      .in_alloc_valid   (in_alloc_valid),
      .in_alloc_mask    (in_alloc_mask),
      .in_alloc_release (in_alloc_release),
      .in_alloc_ready   (in_alloc_ready),
      .in_alloc_slot    (in_alloc_slot),
      .snoop_valid      (snoop_valid),
      .snoop_mask       (snoop_mask),
      .snoop_paid       (snoop_paid),
      .snoop_payer      (snoop_payer),
      .snoop_sent       (snoop_sent),
      .snoop_open       (snoop_open),
      .snoop_cancel     (snoop_cancel),
      .snoop_room       (snoop_room),
      .settle_valid     (settle_valid),
      .settle_mask      (settle_mask),
      .settle_paid      (settle_paid),
      .settle_payer     (settle_payer),
      .settle_agent     (settle_agent),
      .settle_data      (settle_data),
      .settle_slot      (settle_slot),
      .claim_valid      (claim_valid),
      .claim_slot       (claim_slot),
      .claim_agent      (claim_agent),
      .slot_free_valid  (slot_free_valid),
      .slot_free        (slot_free),
      .in_free_valid    ('0),
      .in_free          ('0),
      .mem_claim        (1'b0),
      .mem_write        (1'b0),
      .mem_write_slot   ('0),
      .mem_write_data   ('0),
      .half_write_valid ('0),
      .half_write_ready (half_write_ready),
      .half_write_slot  ('0),
      .half_write_data  ('0),
      .rsp_read_valid   (1'b0),
      .rsp_read_ready   (rsp_read_ready),
      .rsp_read_slot    ('0),
      .wr_read_valid    (1'b0),
      .wr_read_ready    (wr_read_ready),
      .wr_read_slot     ('0),
      .read_data        (read_data)
  );

  // slots that stay with their payer until the bench gives them back
  int unsigned held[AGENTS][$];
  int unsigned taken = 0;

  // slots of every allocation, as the port hands them out
  logic [BKH_SECTORS-1:0][BKH_SLOT_W-1:0] alloc_seen[$];

  always @(posedge clk) begin
    if (in_alloc_valid && in_alloc_ready) alloc_seen.push_back(in_alloc_slot);
  end

  task automatic allocate(input logic [BKH_SECTORS-1:0] mask, input logic [2:0] release_count,
                          output logic [BKH_SECTORS-1:0][BKH_SLOT_W-1:0] slots, output int waited);
    @(negedge clk);
    in_alloc_valid = 1'b1;
    in_alloc_mask = mask;
    in_alloc_release = release_count;
    waited = 0;
    @(posedge clk);
    while (!in_alloc_ready && waited < WAIT) begin
      waited++;
      @(posedge clk);
    end
    check(in_alloc_ready, "allocation never taken");
    @(negedge clk);
    in_alloc_valid = 1'b0;
    slots = alloc_seen.size() != 0 ? alloc_seen.pop_front() : '0;
  endtask

  // Offers a snoop on a channel until it is sent or given back, and tells which.
  task automatic offer(input int channel, input logic [BKH_SECTORS-1:0] mask,
                       input logic [BKH_SECTORS-1:0] paid, input int payer, output bit sent);
    int waited;
    @(negedge clk);
    snoop_valid[channel] = 1'b1;
    snoop_mask[channel] = mask;
    snoop_paid[channel] = paid;
    for (int s = 0; s < BKH_SECTORS; s++) snoop_payer[channel][s] = BKH_AGENT_W'(payer);
    sent = 1'b0;
    waited = 0;
    forever begin
      @(posedge clk);
      if (snoop_sent[channel]) begin
        sent = 1'b1;
        break;
      end
      if (snoop_cancel[channel]) break;
      waited++;
      if (waited > WAIT) break;
    end
    check(sent || snoop_cancel[channel], $sformatf("snoop on channel %0d neither sent nor given back", channel));
    @(negedge clk);
    snoop_valid[channel] = 1'b0;
  endtask

  // Answers a sent snoop: its data takes slots out of the reservation, and paid data stays
  // charged to its payer.
  task automatic answer(input int channel, input logic [BKH_SECTORS-1:0] mask,
                        input logic [BKH_SECTORS-1:0] paid, input int payer,
                        input logic [BKH_SECTORS-1:0] data);
    logic [BKH_SECTORS-1:0][BKH_SLOT_W-1:0] slots;
    int waited;
    allocate(data, 3'(bkh_popcount4(mask)), slots, waited);
    settle_valid = 1'b1;
    settle_mask = mask;
    settle_paid = paid;
    for (int s = 0; s < BKH_SECTORS; s++) settle_payer[s] = BKH_AGENT_W'(payer);
    settle_agent = BKH_AGENT_W'(channel);
    settle_data = data & paid;
    settle_slot = slots;
    for (int s = 0; s < BKH_SECTORS; s++) begin
      if (data[s]) begin
        held[payer].push_back(slots[s]);
        taken++;
      end
    end
    @(negedge clk);
    settle_valid = 1'b0;
  endtask

  task automatic give_back(input int payer);
    while (held[payer].size() != 0) begin
      @(negedge clk);
      slot_free_valid = 1'b1;
      slot_free = BKH_SLOT_W'(held[payer].pop_front());
      taken--;
      @(negedge clk);
      slot_free_valid = 1'b0;
    end
  endtask

  initial begin
    bit sent;
    bit refused;
    int snoops;
    int held_by_holder;
    int waited;
    logic [BKH_SECTORS-1:0][BKH_SLOT_W-1:0] slots;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    // The holder's grants never leave: its snoops of exclusive holders return data that stays.
    // It must be refused before it takes the minimum of the other agents.
    refused = 1'b0;
    snoops  = 0;
    while (!refused && snoops < SLOTS / BKH_SECTORS) begin
      offer(1 + snoops % (AGENTS - 1), 4'hf, 4'hf, 0, sent);
      if (sent) begin
        answer(1 + snoops % (AGENTS - 1), 4'hf, 4'hf, 0, 4'hf);
        snoops++;
      end else begin
        refused = 1'b1;
      end
    end
    held_by_holder = held[0].size();
    check(refused, $sformatf("the holder was never refused, %0d slots held", held_by_holder));
    check(held_by_holder >= 4 * MINIMUM, $sformatf("the holder was refused at %0d slots", held_by_holder));
    check(SLOTS - held_by_holder >= (AGENTS - 1) * MINIMUM,
          $sformatf("the holder took %0d slots, which leaves less than the others' minimums", held_by_holder));
    $display("FIGURE holder_slots %0d", held_by_holder);
    repeat (4) @(negedge clk);
    check(!snoop_room[0], "snoop room of the holder still high");

    // its snoop is given back and does not hold up the channel for other payers
    offer(4, 4'hf, 4'hf, 0, sent);
    check(!sent, "the holder's snoop was reserved");
    for (int payer = 1; payer < AGENTS; payer++) begin
      int channel = payer == 4 ? 5 : 4;
      check(snoop_room[payer], $sformatf("agent %0d has no snoop room", payer));
      offer(channel, 4'hf, 4'hf, payer, sent);
      check(sent, $sformatf("agent %0d's snoop was not reserved beside the holder", payer));
      if (sent) answer(channel, 4'hf, 4'hf, payer, 4'hf);
    end

    // a snoop without payer and a write-back still find room
    offer(6, 4'hf, 4'h0, 0, sent);
    check(sent, "an eviction snoop was not reserved beside the holder");
    if (sent) answer(6, 4'hf, 4'h0, 0, 4'h0);
    allocate(4'hf, '0, slots, waited);
    check(waited == 0, $sformatf("a write-back's slots waited %0d cycles beside the holder", waited));
    for (int s = 0; s < BKH_SECTORS; s++) begin
      slot_free_valid = 1'b1;
      slot_free = slots[s];
      @(negedge clk);
    end
    slot_free_valid = 1'b0;

    // write-back data handed to the holder's grant is charged to it as well
    allocate(4'h1, '0, slots, waited);
    claim_valid = 4'h1;
    claim_slot[0] = slots[0];
    claim_agent[0] = '0;
    held[0].push_back(slots[0]);
    @(negedge clk);
    claim_valid = '0;
    repeat (2) @(negedge clk);
    check(u_db.u_room.used[0] == ($bits(u_db.u_room.used[0]))'(held[0].size()),
          $sformatf("the holder is charged %0d slots, holds %0d", u_db.u_room.used[0], held[0].size()));

    // once its grants leave, the holder has room again and nothing is left charged
    for (int payer = 0; payer < AGENTS; payer++) give_back(payer);
    repeat (4) @(negedge clk);
    check(snoop_room == '1, "snoop room not back for every agent");
    check(read_room == '1, "read room not back for every agent");
    offer(2, 4'hf, 4'hf, 0, sent);
    check(sent, "the holder's snoop not reserved once its slots are back");
    if (sent) answer(2, 4'hf, 4'hf, 0, 4'h0);
    repeat (4) @(negedge clk);
    check(u_db.free_count == ($bits(u_db.free_count))'(SLOTS), "every slot back in the free list");
    check(u_db.reserved == '0, "no reservation left");
    for (int a = 0; a < AGENTS; a++) begin
      check(u_db.u_room.used[a] == '0, $sformatf("agent %0d still charged", a));
      check(u_db.u_room.channel[a] == '0, $sformatf("channel %0d still holds reservations", a));
    end

    if (checks == 0) fail("no checks");
    if (errors != 0) $fatal(1, "%0d errors in %0d checks", errors, checks);
    $display("%0d checks", checks);
    $display("PASS");
    $finish;
  end

  initial begin
    #2000000;
    $fatal(1, "timeout");
  end

endmodule
