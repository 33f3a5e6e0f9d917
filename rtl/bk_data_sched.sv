module bk_data_sched
  import bk_pkg::*;
  import bk_port_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // picks of this cycle, slots relative to the current cycle
    input logic  [BK_PIPES-1:0] book_valid,
    input foot_t [BK_PIPES-1:0] book,

    // fill pass booking
    input  logic                         fill_book_valid,
    // the return offer is left to the credit checks
    /* verilator lint_off UNUSEDSIGNAL */
    input  bk_fill_book_t                fill_book,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                         fill_book_ready,
    output logic                         fill_ret_ok,
    input  logic          [BK_PORTS-1:0] fill_credit,
    output foot_t                        fill_offer,

    // claims
    input logic                       claim_set,
    input logic  [$clog2(CLAIMS)-1:0] claim_set_index,
    input logic  [      HOLDER_W-1:0] claim_set_holder,
    input logic  [       DELAY_W-1:0] claim_set_delay,
    input foot_t                      claim_set_foot,
    input logic  [        CLAIMS-1:0] claim_clear,

    // banks of the waiting snoops, held once a snoop has had to claim
    input  logic [BK_SECTORS-1:0] snp_hold,
    output logic [BK_SECTORS-1:0] bank_hold,

    // table as it stands in this cycle, and the slots of the next cycle booked without this cycle's picks
    output foot_t                              busy,
    output window_t                            busy_ahead,
    output logic    [CLAIMS-1:0]               claim_valid,
    output logic    [CLAIMS-1:0][HOLDER_W-1:0] claim_holder,
    output logic    [CLAIMS-1:0]               claim_due,
    output logic    [CLAIMS-1:0]               claim_due_pick,
    output foot_t   [CLAIMS-1:0]               claim_foot
);

  foot_t busy_q;
  foot_t booked_now;
  foot_t claimed_any_q;
  logic [CLAIMS-1:0] claim_valid_q;
  logic [CLAIMS-1:0][HOLDER_W-1:0] claim_holder_q;
  logic [CLAIMS-1:0][DELAY_W-1:0] claim_count_q;
  // Due claims are registered, because the pick would otherwise wait for the fan-out of the valid bits
  // into the checks. The pick has a copy of its own.
  (* keep *) logic [CLAIMS-1:0] claim_due_q;
  (* keep *) logic [CLAIMS-1:0] claim_due_pick_q;
  foot_t [CLAIMS-1:0] claim_foot_q;

  // fill footprint
  foot_t fill_core;
  foot_t fill_ret;
  logic fill_wants_ret;
  logic fill_core_free;
  logic fill_ret_free;

  // The banks of a snoop burst are held only after a snoop of it has been refused and claimed, so that
  // snoops that find their slots free do not stall the engines.
  logic burst_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) burst_q <= 1'b0;
    else burst_q <= (|snp_hold) && (burst_q || claim_valid_q[0] || claim_valid_q[1]);
  end

  assign bank_hold = burst_q ? snp_hold : '0;

  foot_t held_banks;
  always_comb begin
    held_banks = '0;
    for (int b = 0; b < BK_SECTORS; b++) begin
      if (bank_hold[b]) held_banks[b] = '1;
    end
  end

  always_comb begin
    fill_core = '0;
    fill_ret = '0;
    fill_core[fill_book.bank][BK_FILL_WR_OFS] = 1'b1;
    if (fill_book.need_read) begin
      fill_core[fill_book.bank][BK_FILL_RD_OFS] = 1'b1;
    end
    if (fill_book.need_sdb) begin
      fill_core[SDB_BASE+32'(fill_book.target.port)][BK_FILL_RD_OFS] = 1'b1;
    end
    fill_ret[RET_BASE+32'(fill_book.target.port)][BK_FILL_RET_OFS] = 1'b1;
  end

  assign fill_wants_ret = fill_book.need_ret && fill_credit[fill_book.target.port];
  assign fill_core_free = ~|(fill_core & (busy_q | claimed_any_q | held_banks));
  assign fill_ret_free = ~|(fill_ret & (busy_q | claimed_any_q));
  assign fill_book_ready = fill_core_free && (!fill_wants_ret || fill_ret_free);
  assign fill_ret_ok = fill_book_valid && fill_book_ready && fill_wants_ret;

  foot_t fill_now;
  always_comb begin
    fill_now = '0;
    if (fill_book_valid && fill_book_ready) begin
      fill_now = fill_core | (fill_wants_ret ? fill_ret : '0);
    end
  end

  // picks and claims of this cycle keep clear of the offered fill whether it is taken or not, which
  // keeps the fill's own check off their paths
  // The slots inside the arbiter's window come from the registered offer, the later ones from the decode.
  always_comb begin
    fill_offer = fill_book_valid ? (fill_core | fill_ret) : '0;
    for (int r = 0; r < RESOURCES; r++) begin
      fill_offer[r][BK_FILL_RD_OFS] = 1'b0;
    end
    for (int b = 0; b < BK_SECTORS; b++) begin
      fill_offer[b][BK_FILL_RD_OFS] = fill_book.offer_read[b];
    end
    for (int q = 0; q < BK_PORTS; q++) begin
      fill_offer[SDB_BASE+q][BK_FILL_RD_OFS] = fill_book.offer_sdb[q];
    end
  end

  // bookings of this cycle, shifted into the table
  always_comb begin
    booked_now = fill_now;
    // a pipe without a pick books nothing, so its valid is left off this wide OR
    for (int p = 0; p < BK_PIPES; p++) begin
      booked_now = booked_now | book[p];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else begin
      for (int r = 0; r < RESOURCES; r++) begin
        busy_q[r] <= (busy_q[r] | booked_now[r]) >> 1;
      end
    end
  end

  // claims count down to their pick cycle and end there
  logic [CLAIMS-1:0] claim_valid_next;
  foot_t [CLAIMS-1:0] claim_foot_next;
  // A claim is only placed on a free entry, so the offered footprint, holder and delay are loaded into every
  // free entry of its index whether or not the claim is placed. That keeps the late claim_set off the wide
  // loads, and a free entry is never read.
  logic [CLAIMS-1:0] claim_load;
  logic [CLAIMS-1:0][DELAY_W-1:0] claim_count_next;
  logic [CLAIMS-1:0] claim_due_next;
  always_comb begin
    for (int c = 0; c < CLAIMS; c++) begin
      claim_load[c] = !claim_valid_q[c] && (32'(claim_set_index) == c);
      claim_count_next[c] = claim_load[c] ? claim_set_delay - DELAY_W'(1) : claim_count_q[c] - DELAY_W'(1);
      if (claim_set && (32'(claim_set_index) == c)) begin
        claim_valid_next[c] = 1'b1;
      end else begin
        claim_valid_next[c] = claim_valid_q[c] && !(claim_clear[c] || claim_due[c]);
      end
      for (int r = 0; r < RESOURCES; r++) begin
        claim_foot_next[c][r] = claim_load[c] ? (claim_set_foot[r] >> 1) : (claim_foot_q[c][r] >> 1);
      end
      claim_due_next[c] = claim_valid_next[c] && (claim_count_next[c] == '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claim_valid_q    <= '0;
      claim_due_q      <= '0;
      claim_due_pick_q <= '0;
      claim_holder_q   <= '0;
      claim_count_q    <= '0;
      claim_foot_q     <= '0;
    end else begin
      claim_valid_q    <= claim_valid_next;
      claim_due_q      <= claim_due_next;
      claim_due_pick_q <= claim_due_next;
      claim_foot_q     <= claim_foot_next;
      claim_count_q    <= claim_count_next;
      for (int c = 0; c < CLAIMS; c++) begin
        if (claim_load[c]) claim_holder_q[c] <= claim_set_holder;
      end
    end
  end

  // the fill check reads the union of the claims from a register of its own
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claimed_any_q <= '0;
    end else begin
      foot_t claimed_next;
      claimed_next = '0;
      for (int c = 0; c < CLAIMS; c++) begin
        if (claim_valid_next[c]) claimed_next = claimed_next | claim_foot_next[c];
      end
      claimed_any_q <= claimed_next;
    end
  end

  assign busy = busy_q;
  always_comb begin
    for (int r = 0; r < RESOURCES; r++) begin
      busy_ahead[r] = busy_q[r][WINDOW:1] | fill_now[r][WINDOW:1];
    end
  end
  assign claim_valid = claim_valid_q;
  assign claim_holder = claim_holder_q;
  assign claim_foot = claim_foot_q;
  assign claim_due = claim_due_q;
  assign claim_due_pick = claim_due_pick_q;

`ifndef SYNTHESIS
  a_picks_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    (book_valid[0] |-> ~|(book[0] & (busy_q | fill_now))) and
    (book_valid[1] |-> ~|(book[1] & (busy_q | fill_now))));
  a_book_empty :
  assert property (@(posedge clk) disable iff (!rst_n) (!book_valid[0] |-> book[0] == '0) and
    (!book_valid[1] |-> book[1] == '0));
  a_picks_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n) (&book_valid) |-> ~|(book[0] & book[1]));
  a_fill_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_book_valid && fill_book_ready |-> ~|(fill_now & (busy_q | claimed_any_q)));
  a_claim_set_on_free :
  assert property (@(posedge clk) disable iff (!rst_n) claim_set |-> !claim_valid_q[claim_set_index]);
  a_claim_set_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    claim_set |-> !claim_valid_q[claim_set_index] || claim_due[claim_set_index] ||
    claim_clear[claim_set_index]);
  a_claim_delay :
  assert property (@(posedge clk) disable iff (!rst_n) claim_set |-> claim_set_delay != '0);
`endif

`ifndef SYNTHESIS
  // the fill check sees every claim, and a claim is its holder's window shifted by the cycles it has left
  foot_t claimed_union;

  always_comb begin
    claimed_union = '0;
    for (int c = 0; c < CLAIMS; c++) begin
      if (claim_valid_q[c]) claimed_union = claimed_union | claim_foot_q[c];
    end
  end

  a_claimed_union :
  assert property (@(posedge clk) disable iff (!rst_n) claimed_any_q == claimed_union);
  for (genvar c = 0; c < CLAIMS; c++) begin : g_claim_shape
    a_claim_left :
    assert property (@(posedge clk) disable iff (!rst_n) claim_valid_q[c] |-> claim_count_q[c] < DELAY_W'(CLAIM_MAX));
    a_fill_clear_of_claim :
    assert property (@(posedge clk) disable iff (!rst_n) claim_valid_q[c] |-> ~|(fill_now & claim_foot_q[c]));
    for (genvar r = 0; r < RESOURCES; r++) begin : g_row
      a_claim_in_window :
      assert property (@(posedge clk) disable iff (!rst_n) claim_valid_q[c] |->
        (claim_foot_q[c][r] & ((HORIZON'(1) << (32'(claim_count_q[c]) + FIRST_OFS)) - HORIZON'(1))) == '0 &&
        (claim_foot_q[c][r] >> (32'(claim_count_q[c]) + WINDOW)) == '0);
    end
  end
`endif

endmodule
