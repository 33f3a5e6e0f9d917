module sched_env
  import bk_pkg::*;
  import bk_port_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   errors
);

  localparam int unsigned CREDIT_W = 5;
  localparam int SNOOP_BOUND = 32;
  localparam int RMW_SPAN = BK_BANK_OFS + BK_RMW_LAT + BK_SECTORS;

  // dut
  logic [BK_PIPES-1:0] snp_valid;
  bk_pipe_op_t snp_op[BK_PIPES];
  logic [BK_PIPES-1:0] snp_grant;
  // no snoop bursts here
  logic [BK_SECTORS-1:0] snp_hold;
  assign snp_hold = '0;
  logic [BK_SECTORS-1:0] bank_hold;
  logic [BK_PIPES-1:0] cap_valid;
  bk_pipe_op_t cap_op[BK_PIPES];
  logic [BK_PIPES-1:0] cap_grant;
  logic [BK_PORTS-1:0] rep_valid[BK_PIPES];
  bk_pipe_op_t rep_op[BK_PIPES][BK_PORTS];
  logic [BK_PORTS-1:0] rep_grant[BK_PIPES];
  logic [BK_PIPES-1:0] mnt_valid;
  bk_pipe_op_t mnt_op[BK_PIPES];
  logic [BK_PIPES-1:0] mnt_grant;
  logic [BK_PIPES-1:0] flp_valid;
  bk_pipe_op_t flp_op[BK_PIPES];
  logic [BK_PIPES-1:0] flp_grant;
  logic [BK_WAIT_W:0] wait_free[BK_PIPES][BK_PORTS];
  logic [BK_PORTS-1:0] head_valid[BK_PIPES];
  bk_pipe_op_t head_op[BK_PIPES][BK_PORTS];
  bk_pipe_op_t head_next_op[BK_PIPES][BK_PORTS][HEAD_CASES];
  logic [2:0] head_next_need[BK_PIPES][BK_PORTS][HEAD_CASES];
  logic [BK_PORTS-1:0] head_pop[BK_PIPES];
  logic [BK_PIPES-1:0] pick_valid;
  bk_pipe_op_t pick_op[BK_PIPES];
  logic [BK_PIPES-1:0] lookup_enable;
  logic [BK_TAG_READ_COPIES-1:0][BK_SET_W-1:0] lookup_set[BK_PIPES];
  logic [BK_LINE_W-1:0] bias_line[BK_PIPES];
  logic [BK_PIPES-1:0] picked_valid;
  bk_pipe_op_t picked_op[BK_PIPES];
  logic [CREDIT_W-1:0] credit[BK_PORTS];
  logic [BK_PORTS-1:0] fill_ret_offer;
  logic [BK_PORTS-1:0] fill_credit;
  logic [1:0] credit_back[BK_PORTS];
  logic [CREDIT_W-1:0] credit_take[BK_PORTS];
  foot_t busy;
  window_t busy_ahead;
  foot_t fill_offer;
  logic fill_book_valid;
  bk_fill_book_t fill_book;
  logic fill_book_ready;

  // the fill unit registers the offered slots together with the valid
  bk_fill_book_t fill_book_shown;
  always_comb begin
    fill_book_shown = fill_book;
    fill_book_shown.offer_read = (fill_book_valid && fill_book.need_read) ? BK_SECTORS'(1) << fill_book.bank : '0;
    fill_book_shown.offer_sdb = (fill_book_valid && fill_book.need_sdb) ? BK_PORTS'(1) << fill_book.target.port : '0;
    fill_book_shown.offer_ret = (fill_book_valid && fill_book.need_ret) ? BK_PORTS'(1) << fill_book.target.port : '0;
  end
  logic fill_ret_ok;
  logic [CLAIMS-1:0] claim_valid;
  logic [CLAIMS-1:0][HOLDER_W-1:0] claim_holder;
  logic [CLAIMS-1:0] claim_due;
  logic [CLAIMS-1:0] claim_due_pick;
  foot_t [CLAIMS-1:0] claim_foot;
  logic [BK_PIPES-1:0] book_valid;
  foot_t [BK_PIPES-1:0] book;
  logic claim_set;
  logic [$clog2(CLAIMS)-1:0] claim_set_index;
  logic [HOLDER_W-1:0] claim_set_holder;
  logic [DELAY_W-1:0] claim_set_delay;
  foot_t claim_set_foot;
  logic [CLAIMS-1:0] claim_clear;

  always_comb begin
    for (int q = 0; q < BK_PORTS; q++) begin
      fill_credit[q] = credit[q] != '0;
      fill_ret_offer[q] = fill_book_valid && fill_book.need_ret && (int'(fill_book.target.port) == q);
    end
  end

  bk_data_sched u_sched (
      .clk             (clk),
      .rst_n           (rst_n),
      .book_valid      (book_valid),
      .book            (book),
      .fill_book_valid (fill_book_valid),
      .fill_book       (fill_book_shown),
      .fill_book_ready (fill_book_ready),
      .fill_ret_ok     (fill_ret_ok),
      .fill_credit     (fill_credit),
      .fill_offer      (fill_offer),
      .claim_set       (claim_set),
      .claim_set_index (claim_set_index),
      .claim_set_holder(claim_set_holder),
      .claim_set_delay (claim_set_delay),
      .claim_set_foot  (claim_set_foot),
      .claim_clear     (claim_clear),
      .snp_hold     (snp_hold),
      .bank_hold    (bank_hold),
      .busy            (busy),
      .busy_ahead      (busy_ahead),
      .claim_valid     (claim_valid),
      .claim_holder    (claim_holder),
      .claim_due       (claim_due),
      .claim_due_pick  (claim_due_pick),
      .claim_foot      (claim_foot)
  );

  bk_port_arb #(
      .CREDIT_W(CREDIT_W)
  ) u_arb (
      .clk             (clk),
      .rst_n           (rst_n),
      .snp_valid       (snp_valid),
      .snp_op          (snp_op),
      .snp_grant       (snp_grant),
      .snp_hold        (snp_hold),
      .cap_valid       (cap_valid),
      .cap_op          (cap_op),
      .cap_grant       (cap_grant),
      .rep_valid       (rep_valid),
      .rep_op          (rep_op),
      .rep_grant       (rep_grant),
      .mnt_valid       (mnt_valid),
      .mnt_op          (mnt_op),
      .mnt_grant       (mnt_grant),
      .flp_valid       (flp_valid),
      .flp_op          (flp_op),
      .flp_grant       (flp_grant),
      .wait_free       (wait_free),
      .head_valid      (head_valid),
      .head_op         (head_op),
      .head_next_op    (head_next_op),
      .head_next_need  (head_next_need),
      .head_pop        (head_pop),
      .pick_valid      (pick_valid),
      .pick_op         (pick_op),
      .lookup_enable   (lookup_enable),
      .lookup_set      (lookup_set),
      .bias_line       (bias_line),
      .picked_valid    (picked_valid),
      .picked_op       (picked_op),
      .credit          (credit),
      .credit_back     (credit_back),
      .fill_ret_offer  (fill_ret_offer),
      .credit_take     (credit_take),
      .busy            (busy),
      .busy_ahead      (busy_ahead),
      .fill_offer      (fill_offer),
      .claim_valid     (claim_valid),
      .claim_holder    (claim_holder),
      .claim_due       (claim_due),
      .claim_due_pick  (claim_due_pick),
      .claim_foot      (claim_foot),
      .book_valid      (book_valid),
      .book            (book),
      .claim_set       (claim_set),
      .claim_set_index (claim_set_index),
      .claim_set_holder(claim_set_holder),
      .claim_set_delay (claim_set_delay),
      .claim_set_foot  (claim_set_foot),
      .claim_clear     (claim_clear)
  );

  int cycle;

  task automatic fail(string text);
    errors++;
    $display("ERROR sched cycle %0d: %s", cycle, text);
  endtask

  function automatic bk_pipe_op_t make_op(bk_kind_e kind, bk_eng_op_e eng_op, logic [1:0] port,
                                          logic [BK_LINE_W-1:0] line, logic [3:0] mask, int tag);
    bk_pipe_op_t op;
    op = '0;
    op.kind = kind;
    op.port = port;
    op.eng_id = 6'(tag);
    op.eng_op = eng_op;
    op.line = line;
    op.mask = mask;
    op.snp_op = BK_SNP_INV;
    return op;
  endfunction

  // queue of each pipe and port, each request with the first cycle it may be picked
  bk_pipe_op_t queue_op[BK_PIPES][BK_PORTS][$];
  int queue_at[BK_PIPES][BK_PORTS][$];

  task automatic push(int pipe, int port, int at, bk_pipe_op_t op);
    queue_op[pipe][port].push_back(op);
    queue_at[pipe][port].push_back(at);
  endtask

  // slot owners by absolute cycle, and the read-modify-writes picked so far
  string owner[longint];
  int rmw_cycle[$];
  logic [BK_LINE_W-1:0] rmw_line[$];
  logic [3:0] rmw_mask[$];

  function automatic int rank_of(logic [3:0] mask, int sector);
    int rank;
    rank = 0;
    for (int s = 0; s < sector; s++) if (mask[s]) rank++;
    return rank;
  endfunction

  task automatic take(int resource, int at, string who);
    longint key;
    key = longint'(at) * RESOURCES + resource;
    if (owner.exists(key)) begin
      fail($sformatf("resource %0d in cycle %0d booked by %s and by %s", resource, at, owner[key], who));
    end else begin
      owner[key] = who;
    end
  endtask

  task automatic record_pick(int pipe, bk_pipe_op_t op);
    bit returns;
    bit store;
    string who;
    returns = (op.kind == BK_KIND_REQ) || (op.kind == BK_KIND_PRIMARY);
    store = returns && (op.eng_op != BK_OP_READ);
    who = $sformatf("pipe %0d kind %0d line %0h", pipe, op.kind, op.line);
    for (int s = 0; s < BK_SECTORS; s++) begin
      if (op.mask[s]) begin
        int rank;
        int read_at;
        rank = rank_of(op.mask, s);
        read_at = cycle + BK_BANK_OFS + rank;
        take(s, read_at, who);
        if (returns) take(RET_BASE + int'(op.port), cycle + BK_RET_OFS + rank, who);
        if (store) begin
          take(s, cycle + BK_BANK_OFS + BK_RMW_LAT + rank, who);
          take(SDB_BASE + int'(op.port), read_at, who);
        end

        // the read must come after the write of every earlier merge of the sector
        for (int e = 0; e < rmw_cycle.size(); e++) begin
          if (rmw_line[e] == op.line && rmw_mask[e][s]) begin
            int write_at;
            write_at = rmw_cycle[e] + BK_BANK_OFS + BK_RMW_LAT + rank_of(rmw_mask[e], s);
            if (read_at <= write_at) begin
              fail($sformatf(
                   "%s reads sector %0d in cycle %0d before the merge write of cycle %0d", who, s, read_at, write_at));
            end
          end
        end
      end
    end
    if (store) begin
      rmw_cycle.push_back(cycle);
      rmw_line.push_back(op.line);
      rmw_mask.push_back(op.mask);
    end
    while (rmw_cycle.size() > 0 && rmw_cycle[0] + RMW_SPAN < cycle) begin
      void'(rmw_cycle.pop_front());
      void'(rmw_line.pop_front());
      void'(rmw_mask.pop_front());
    end
  endtask

  // inputs of one cycle
  task automatic drive();
    for (int p = 0; p < BK_PIPES; p++) begin
      for (int q = 0; q < BK_PORTS; q++) begin
        int size;
        size = queue_op[p][q].size();
        head_valid[p][q] = size > 0 && queue_at[p][q][0] <= cycle;
        head_op[p][q] = head_valid[p][q] ? queue_op[p][q][0] : '0;
        for (int k = 0; k < HEAD_CASES; k++) begin
          head_next_op[p][q][k]   = '0;
          head_next_need[p][q][k] = '0;
          if (size > k && queue_at[p][q][k] <= cycle + 1) begin
            head_next_op[p][q][k]   = queue_op[p][q][k];
            head_next_need[p][q][k] = bk_popcount4(queue_op[p][q][k].mask);
          end
        end
      end
    end
  endtask

  int count_claims[CLAIMS];
  int fill_cycle;
  int snoop_cycle;
  int last_pick[BK_PIPES][BK_PORTS];

  // one clock: drive, let the picks settle, then record them
  task automatic step();
    bit fill_taken;
    bit snoop_taken;
    fill_taken = 1'b0;
    @(negedge clk);
    drive();
    #1;
    for (int p = 0; p < BK_PIPES; p++) begin
      bk_pipe_op_t op;
      int grants;
      grants = 0;
      op = '0;
      if (snp_grant[p]) begin
        op = snp_op[p];
        grants++;
        snoop_cycle = cycle;
      end
      for (int q = 0; q < BK_PORTS; q++) begin
        if (head_pop[p][q]) begin
          op = queue_op[p][q].pop_front();
          void'(queue_at[p][q].pop_front());
          last_pick[p][q] = cycle;
          grants++;
        end
      end
      if (grants > 1) fail($sformatf("pipe %0d granted %0d candidates", p, grants));
      if (pick_valid[p] != (grants == 1)) fail($sformatf("pipe %0d pick valid without a grant", p));
      if (grants == 1) begin
        if ($test$plusargs("trace")) $display("cycle %0d pipe %0d picks line %0h mask %b", cycle, p, op.line, op.mask);
        if (pick_op[p] != op) fail($sformatf("pipe %0d pick differs from its grant", p));
        record_pick(p, op);
      end
    end
    if (fill_book_valid && fill_book_ready) begin
      string who;
      int bank;
      who = "fill";
      bank = int'(fill_book.bank);
      fill_cycle = cycle;
      fill_taken = 1'b1;
      take(bank, cycle + BK_FILL_WR_OFS, who);
      if (fill_book.need_read) take(bank, cycle + BK_FILL_RD_OFS, who);
      if (fill_book.need_sdb) take(SDB_BASE + int'(fill_book.target.port), cycle + BK_FILL_RD_OFS, who);
      if (fill_ret_ok) take(RET_BASE + int'(fill_book.target.port), cycle + BK_FILL_RET_OFS, who);
    end
    if (claim_set) count_claims[claim_set_index]++;
    snoop_taken = snp_grant[0];

    // inputs of the next cycle change after the edge
    @(posedge clk);
    #1;
    if (fill_taken) fill_book_valid = 1'b0;
    if (snoop_taken) snp_valid[0] = 1'b0;
    cycle++;
  endtask

  task automatic idle();
    for (int p = 0; p < BK_PIPES; p++) begin
      snp_valid[p] = 1'b0;
      cap_valid[p] = 1'b0;
      mnt_valid[p] = 1'b0;
      flp_valid[p] = 1'b0;
      rep_valid[p] = '0;
      snp_op[p] = '0;
      cap_op[p] = '0;
      mnt_op[p] = '0;
      flp_op[p] = '0;
      for (int q = 0; q < BK_PORTS; q++) begin
        rep_op[p][q] = '0;
        wait_free[p][q] = (BK_WAIT_W + 1)'(7);
        last_pick[p][q] = -1;
      end
    end
    for (int q = 0; q < BK_PORTS; q++) begin
      credit[q] = CREDIT_W'(16);
      credit_back[q] = '0;
    end
    fill_book_valid = 1'b0;
    fill_book = '0;
  endtask

  function automatic bit queues_empty();
    for (int p = 0; p < BK_PIPES; p++) begin
      for (int q = 0; q < BK_PORTS; q++) if (queue_op[p][q].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic drain();
    for (int n = 0; n < 100 && !(queues_empty() && !snp_valid[0] && !fill_book_valid); n++) step();
    if (!queues_empty() || snp_valid[0] || fill_book_valid) fail("directed case did not drain");
    repeat (2 * RMW_SPAN) step();
  endtask

  initial begin
    int held_cases;
    int raced_cases;
    errors = 0;
    done = 1'b0;
    cycle = 0;
    held_cases = 0;
    raced_cases = 0;
    for (int c = 0; c < CLAIMS; c++) count_claims[c] = 0;
    idle();
    drive();
    wait (rst_n);
    repeat (2) step();

    // A fill that reads the old data of bank 3 is offered in cycle f, after an INT32 add of port 2 was
    // picked in f-o with sector 3 as its k-th access. The fill must wait while the add's merge write holds
    // the bank in the fill's read slot, and no slot may be booked twice.
    for (int o = 1; o <= 4; o++) begin
      for (int k = 0; k < BK_SECTORS; k++) begin
        int f;
        int pick_at;
        bit collides;
        logic [3:0] mask;
        mask = 4'b1000 | 4'((1 << k) - 1);
        f = cycle + 4 + o;
        pick_at = f - o;
        push(0, 2, pick_at, make_op(
             BK_KIND_REQ, BK_OP_ADD_INT32, 2'd2, 40'h66_0000_0000 + 40'(2 * (4 * o + k)), mask, 4 * o + k));
        while (cycle < f) step();
        fill_book_valid = 1'b1;
        fill_book = '0;
        fill_book.bank = 2'd3;
        fill_book.need_ret = 1'b1;
        fill_book.need_sdb = 1'b1;
        fill_book.need_read = 1'b1;
        fill_book.target.port = 2'd0;
        fill_book.target.eng_id = 6'(40 + 4 * o + k);
        fill_book.target.eng_op = BK_OP_WRITE;
        fill_cycle = -1;
        drain();
        collides = pick_at + BK_BANK_OFS + BK_RMW_LAT + k == f + BK_FILL_RD_OFS;
        if (last_pick[0][2] != pick_at) begin
          fail($sformatf("add of case o=%0d k=%0d picked in cycle %0d, not %0d", o, k, last_pick[0][2], pick_at));
        end
        if (collides && fill_cycle == f) fail($sformatf("fill of case o=%0d k=%0d booked onto the merge write", o, k));
        if (!collides && fill_cycle != f) begin
          fail($sformatf("fill of case o=%0d k=%0d booked in cycle %0d, not in its offer cycle %0d", o, k, fill_cycle, f
               ));
        end
        if (collides) held_cases++;
      end
    end

    // A snoop of sector 1 of line L is held off by a stream of pipe 1 reads from ports 2 and 3 until its claim
    // comes due. An FP32 add of port 0 to sectors 0 and 1 of L arrives x cycles after the snoop. The add's
    // slots miss the snoop's, so only the rule that stores wait behind a waiting snoop of their sectors keeps
    // it back. Either order must leave the snoop's read after the add's write, with one claim at most.
    for (int x = -2; x <= 16; x++) begin
      int start;
      int claims_before;
      int add_at;
      logic [BK_LINE_W-1:0] line;
      line  = 40'h77_0000_0000 + 40'(2 * (x + 2));
      start = cycle + 4;
      for (int n = 0; n < 48; n++) begin
        push(1, 2 + n % 2, start - 3 + n, make_op(
             BK_KIND_REQ, BK_OP_READ, 2'(2 + n % 2), 40'h78_0000_0001 + 40'(2 * n), 4'b0011, n));
      end
      add_at = start + x;
      push(0, 0, add_at, make_op(BK_KIND_REQ, BK_OP_ADD_FP32, 2'd0, line, 4'b0011, 50));
      while (cycle < start) step();
      snp_valid[0] = 1'b1;
      snp_op[0] = make_op(BK_KIND_SNOOP, BK_OP_READ, 2'd0, line, 4'b0010, 0);
      snp_op[0].snp_id = 8'(x + 2);
      claims_before = count_claims[0];
      snoop_cycle = -1;
      while (snp_valid[0] && cycle < start + 2 * SNOOP_BOUND) begin
        if (x > 0 && add_at <= cycle && claim_valid[0] && queue_op[0][0].size() != 0) raced_cases++;
        step();
      end
      drain();
      if ($test$plusargs("trace")) begin
        $display("x=%0d start %0d snoop %0d add %0d claims %0d", x, start, snoop_cycle, last_pick[0][0],
                 count_claims[0] - claims_before);
      end
      if (snoop_cycle < 0 || snoop_cycle - start > SNOOP_BOUND) begin
        fail($sformatf("snoop of case x=%0d granted in cycle %0d, offered in %0d", x, snoop_cycle, start));
      end
      if (count_claims[0] - claims_before > 1) begin
        fail($sformatf("snoop of case x=%0d placed %0d claims", x, count_claims[0] - claims_before));
      end
      if (x > 0 && last_pick[0][0] <= snoop_cycle) begin
        fail($sformatf(
             "add of case x=%0d picked in cycle %0d ahead of the waiting snoop (granted in %0d)",
             x,
             last_pick[0][0],
             snoop_cycle
             ));
      end
    end

    // on an idle unit a snoop that follows an add to its sector waits for the merge write alone
    for (int y = 0; y <= RMW_SPAN; y++) begin
      int start;
      logic [BK_LINE_W-1:0] line;
      line  = 40'h79_0000_0000 + 40'(2 * y);
      start = cycle + 4;
      push(0, 1, start, make_op(BK_KIND_REQ, BK_OP_ADD_INT32, 2'd1, line, 4'b0110, 60 + y));
      while (cycle < start + y) step();
      snp_valid[0] = 1'b1;
      snp_op[0] = make_op(BK_KIND_SNOOP, BK_OP_READ, 2'd0, line, 4'b0100, 0);
      snoop_cycle = -1;
      drain();
      if (last_pick[0][1] != start) fail($sformatf("add of case y=%0d picked in cycle %0d", y, last_pick[0][1]));
      if (snoop_cycle < 0 || snoop_cycle - (start + y) > SNOOP_BOUND) begin
        fail($sformatf("snoop of case y=%0d granted in cycle %0d", y, snoop_cycle));
      end
    end

    if (held_cases == 0) fail("no fill met a merge write in its read slot");
    if (raced_cases == 0) fail("no add was offered while the snoop held a claim");
    $display("sched directed checks done, %0d fills held, %0d cycles of an add beside a claimed snoop", held_cases,
             raced_cases);
    done = 1'b1;
  end

endmodule
