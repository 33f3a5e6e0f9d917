module arb_env
  import bk_pkg::*;
  import bk_port_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   errors
);

  localparam int unsigned CREDIT_W = 5;

  // dut
  logic [BK_PIPES-1:0] snp_valid;
  bk_pipe_op_t snp_op[BK_PIPES];
  logic [BK_PIPES-1:0] snp_grant;
  // no snoop bursts here
  logic [BK_SECTORS-1:0] snp_hold;
  assign snp_hold = '0;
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
  logic [1:0] credit_back[BK_PORTS];
  logic [CREDIT_W-1:0] credit_take[BK_PORTS];
  foot_t busy;
  foot_t busy_table;
  window_t busy_ahead;
  foot_t fill_offer;
  logic [CLAIMS-1:0] claim_valid;
  logic [CLAIMS-1:0][HOLDER_W-1:0] claim_holder;
  logic [CLAIMS-1:0] claim_due;
  foot_t [CLAIMS-1:0] claim_foot;
  logic [BK_PIPES-1:0] book_valid;
  foot_t [BK_PIPES-1:0] book;
  logic claim_set;
  logic [$clog2(CLAIMS)-1:0] claim_set_index;
  logic [HOLDER_W-1:0] claim_set_holder;
  logic [DELAY_W-1:0] claim_set_delay;
  foot_t claim_set_foot;
  logic [CLAIMS-1:0] claim_clear;

  bk_port_arb #(
      .CREDIT_W(CREDIT_W)
  ) u_dut (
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
      .busy            (busy_table),
      .busy_ahead      (busy_ahead),
      .fill_offer      (fill_offer),
      .claim_valid     (claim_valid),
      .claim_holder    (claim_holder),
      .claim_due       (claim_due),
      .claim_due_pick  (claim_due),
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
  int count_claims;

  task automatic fail(string text);
    errors++;
    $display("ERROR arb cycle %0d: %s", cycle, text);
  endtask

  function automatic bk_pipe_op_t make_op(bk_kind_e kind, int pipe, logic [1:0] port, logic [3:0] mask,
                                          int tag);
    bk_pipe_op_t op;
    op = '0;
    op.kind = kind;
    op.port = port;
    op.eng_id = 6'(tag);
    op.eng_op = BK_OP_READ;
    op.line = 40'h55_0000_0000 + 40'(2 * tag + pipe);
    op.mask = mask;
    op.maint_op = (kind == BK_KIND_FLIP) ? BK_MAINT_FLIP : BK_MAINT_FLUSH;
    return op;
  endfunction

  // slots booked by one pick
  function automatic bit model_returns(bk_kind_e kind);
    return (kind == BK_KIND_REQ) || (kind == BK_KIND_PRIMARY);
  endfunction

  function automatic foot_t model_foot(bk_kind_e kind, bk_eng_op_e eng_op, logic [1:0] port,
                                       logic [3:0] mask);
    foot_t foot;
    int rank;
    bit store;
    foot  = '0;
    rank  = 0;
    store = model_returns(kind) && (eng_op != BK_OP_READ);
    if (kind == BK_KIND_MAINT || kind == BK_KIND_FLIP) return foot;
    for (int s = 0; s < BK_SECTORS; s++) begin
      if (mask[s]) begin
        foot[s][BK_BANK_OFS+rank] = 1'b1;
        if (model_returns(kind)) foot[RET_BASE+int'(port)][BK_RET_OFS+rank] = 1'b1;
        if (store) begin
          foot[s][BK_BANK_OFS+BK_RMW_LAT+rank] = 1'b1;
          foot[SDB_BASE+int'(port)][BK_BANK_OFS+rank] = 1'b1;
        end
        rank++;
      end
    end
    return foot;
  endfunction

  // claim register of the data unit
  logic [CLAIMS-1:0] model_valid_q;
  logic [CLAIMS-1:0][HOLDER_W-1:0] model_holder_q;
  logic [CLAIMS-1:0][DELAY_W-1:0] model_count_q;
  foot_t model_foot_q[CLAIMS];

  always_comb begin
    for (int c = 0; c < CLAIMS; c++) begin
      claim_valid[c] = model_valid_q[c];
      claim_holder[c] = model_holder_q[c];
      claim_due[c] = model_valid_q[c] && (model_count_q[c] == '0);
      claim_foot[c] = model_foot_q[c];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_valid_q  <= '0;
      model_holder_q <= '0;
      model_count_q  <= '0;
      for (int c = 0; c < CLAIMS; c++) model_foot_q[c] <= '0;
    end else begin
      for (int c = 0; c < CLAIMS; c++) begin
        bit load;
        load = !model_valid_q[c] && (int'(claim_set_index) == c);
        if (claim_set && (int'(claim_set_index) == c)) begin
          model_valid_q[c] <= 1'b1;
        end else if (claim_clear[c] || claim_due[c]) begin
          model_valid_q[c] <= 1'b0;
        end
        for (int r = 0; r < RESOURCES; r++) begin
          model_foot_q[c][r] <= load ? (claim_set_foot[r] >> 1) : (model_foot_q[c][r] >> 1);
        end
        if (load) begin
          model_holder_q[c] <= claim_set_holder;
          model_count_q[c]  <= claim_set_delay - DELAY_W'(1);
        end else begin
          model_count_q[c] <= model_count_q[c] - DELAY_W'(1);
        end
      end
    end
  end

  // The table is held still, so the slots booked for the next cycle are those booked for this one. Heads
  // stay as they are. A return stream on port 0 books its return slot in every cycle that claim 2 leaves
  // free.
  logic ret_stream;
  logic [HORIZON-1:0] stream_now;
  logic [HORIZON-1:0] stream_next;

  always_comb begin
    stream_now  = '0;
    stream_next = '0;
    if (ret_stream) begin
      stream_now[BK_RET_OFS]  = !(model_valid_q[2] && model_foot_q[2][RET_BASE+0][BK_RET_OFS]);
      stream_next[BK_RET_OFS] = !(model_valid_q[2] && model_count_q[2] != '0 &&
                                  model_foot_q[2][RET_BASE+0][BK_RET_OFS+1]);
    end
    busy_table = busy;
    busy_table[RET_BASE+0] = busy[RET_BASE+0] | stream_now;
    for (int r = 0; r < RESOURCES; r++) busy_ahead[r] = busy_table[r][WINDOW-1:0];
    busy_ahead[RET_BASE+0] = busy[RET_BASE+0][WINDOW-1:0] | stream_next[WINDOW-1:0];
    for (int p = 0; p < BK_PIPES; p++) begin
      for (int q = 0; q < BK_PORTS; q++) begin
        for (int k = 0; k < HEAD_CASES; k++) head_next_op[p][q][k] = head_op[p][q];
        for (int k = 0; k < HEAD_CASES; k++) head_next_need[p][q][k] = bk_popcount4(head_op[p][q].mask);
      end
    end
  end

  // pick, booking, credit and claim checks
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
      count_claims <= 0;
    end else begin
      int beats[BK_PORTS];
      cycle <= cycle + 1;
      if (claim_set) count_claims <= count_claims + 1;
      for (int q = 0; q < BK_PORTS; q++) beats[q] = 0;
      for (int p = 0; p < BK_PIPES; p++) begin
        int index;
        bk_pipe_op_t op;
        index = -1;
        op = '0;
        if (snp_grant[p]) begin
          index = 0;
          op = snp_op[p];
        end
        if (cap_grant[p]) begin
          index = C_CAP;
          op = cap_op[p];
        end
        if (mnt_grant[p]) begin
          index = C_MNT;
          op = mnt_op[p];
        end
        if (flp_grant[p]) begin
          index = C_FLP;
          op = flp_op[p];
        end
        for (int q = 0; q < BK_PORTS; q++) begin
          if (rep_grant[p][q]) begin
            index = C_REP + q;
            op = rep_op[p][q];
          end
          if (head_pop[p][q]) begin
            index = C_NEW + q;
            op = head_op[p][q];
          end
        end
        if (pick_valid[p] != (index >= 0) || book_valid[p] != pick_valid[p]) begin
          fail($sformatf("pipe %0d pick valid %b without a matching grant", p, pick_valid[p]));
        end
        if (index >= 0) begin
          foot_t foot;
          foot = model_foot(op.kind, op.eng_op, op.port, op.mask);
          if (pick_op[p] != op)
            fail($sformatf("pipe %0d pick differs from the granted candidate %0d", p, index));
          if (book[p] != foot)
            fail($sformatf("pipe %0d booking differs from the slots of candidate %0d", p, index));
          if (model_returns(op.kind)) beats[int'(op.port)] += $countones(op.mask);
          for (int c = 0; c < CLAIMS; c++) begin
            int holder;
            holder = (c < 2) ? 0 : int'(model_holder_q[c]);
            if (model_valid_q[c] && !((c % 2 == p) && (holder == index))) begin
              for (int r = 0; r < RESOURCES; r++) begin
                if (|(foot[r][WINDOW-1:0] & model_foot_q[c][r][WINDOW-1:0])) begin
                  fail($sformatf(
                       "pipe %0d candidate %0d took resource %0d claimed by claim %0d", p, index, r, c));
                end
              end
            end
          end
        end
      end
      for (int q = 0; q < BK_PORTS; q++) begin
        if (int'(credit_take[q]) != beats[q]) begin
          fail($sformatf("port %0d credit taken %0d, expected %0d", q, credit_take[q], beats[q]));
        end
      end
    end
  end

  task automatic idle();
    for (int p = 0; p < BK_PIPES; p++) begin
      snp_valid[p] = 1'b0;
      cap_valid[p] = 1'b0;
      mnt_valid[p] = 1'b0;
      flp_valid[p] = 1'b0;
      rep_valid[p] = '0;
      head_valid[p] = '0;
      snp_op[p] = '0;
      cap_op[p] = '0;
      mnt_op[p] = '0;
      flp_op[p] = '0;
      for (int q = 0; q < BK_PORTS; q++) begin
        rep_op[p][q] = '0;
        head_op[p][q] = '0;
        wait_free[p][q] = (BK_WAIT_W + 1)'(7);
      end
    end
    for (int q = 0; q < BK_PORTS; q++) begin
      credit[q] = CREDIT_W'(8);
      credit_back[q] = '0;
    end
    fill_ret_offer = '0;
    ret_stream = 1'b0;
    busy = '0;
    fill_offer = '0;
  endtask

  // inputs change on the falling edge and the grants are read just after
  task automatic settle();
    @(negedge clk);
    #1;
  endtask

  initial begin
    errors = 0;
    done   = 1'b0;
    idle();
    wait (rst_n);
    repeat (2) @(posedge clk);

    // A candidate is checked in the cycle it is first offered and may be picked from the next. A replay goes
    // ahead of a maintenance operation that has not waited its share.
    settle();
    rep_valid[0][1] = 1'b1;
    rep_op[0][1] = make_op(BK_KIND_REQ, 0, 1, 4'b0001, 1);
    mnt_valid[0] = 1'b1;
    mnt_op[0] = make_op(BK_KIND_MAINT, 0, 0, 4'b1111, 2);
    #1;
    if (rep_grant[0] != '0 || mnt_grant[0]) fail("a candidate was granted in the cycle it was first offered");
    settle();
    if (rep_grant[0] != 4'b0010 || mnt_grant[0]) begin
      fail($sformatf(
           "replay of port 1 beside maintenance: replay grant %b, maintenance grant %b",
           rep_grant[0],
           mnt_grant[0]
           ));
    end
    settle();
    rep_valid[0] = '0;
    #1;
    if (!mnt_grant[0]) fail("maintenance alone not granted");
    settle();
    mnt_valid[0] = 1'b0;

    // a lone replay with free slots and credit is granted
    rep_valid[1][2] = 1'b1;
    rep_op[1][2] = make_op(BK_KIND_REQ, 1, 2, 4'b0110, 3);
    settle();
    if (rep_grant[1] != 4'b0100) fail($sformatf("lone replay of port 2 got grant %b", rep_grant[1]));
    settle();
    rep_valid[1] = '0;

    // A replay held off by its return slot places a claim. A capture offered before the claim is due must not
    // take the claimed bank slot, and goes once the claim has ended.
    settle();
    busy[RET_BASE+0][BK_RET_OFS] = 1'b1;
    rep_valid[0][0] = 1'b1;
    rep_op[0][0] = make_op(BK_KIND_REQ, 0, 0, 4'b0001, 4);
    #1;
    if (rep_grant[0] != '0) fail("replay granted on a busy return slot");
    begin
      int waited;
      waited = 0;
      while (!(model_valid_q[2] && model_foot_q[2][0][BK_BANK_OFS+1]) && waited < 40) begin
        settle();
        waited++;
      end
      if (waited >= 40) fail("the held-off replay placed no claim over bank 0");
      if (model_holder_q[2] != HOLDER_W'(C_REP)) fail("claim 2 is not held by the replay of port 0");
      cap_valid[0] = 1'b1;
      cap_op[0] = make_op(BK_KIND_CAPTURE, 0, 0, 4'b0001, 5);
      settle();
      if (!(model_valid_q[2] && model_foot_q[2][0][BK_BANK_OFS])) fail("the replay's claim is not due");
      if (cap_grant[0]) fail("capture granted on a bank slot claimed by the replay");
      waited = 0;
      while (!cap_grant[0] && waited < 40) begin
        settle();
        waited++;
      end
      if (!cap_grant[0]) fail("capture never granted");
      // a replay is held until it is granted, so it is taken off only after its return slot comes free
      settle();
      cap_valid[0] = 1'b0;
      busy = '0;
      #1;
      waited = 0;
      while (!rep_grant[0][0] && waited < 40) begin
        settle();
        waited++;
      end
      if (!rep_grant[0][0]) fail("the held-off replay was not granted once its return slot was free");
    end
    settle();
    rep_valid[0] = '0;
    repeat (4) settle();

    // A read replay of port 0 on sector 3 meets a return stream and claims. A four-sector store of port 1
    // on the same line is offered at every offset around the claim, and picked in the placing cycle or
    // the one after at some of them. Its merge writes keep the tracker busy until the claim could fall due,
    // so the replay must still be picked when its first claim falls due, and the store after it.
    for (int offset = 0; offset <= 16; offset++) begin
      bk_pipe_op_t store;
      int waited;
      int replay_claims;
      bit replay_done;
      bit store_done;
      // the stream starts after a cycle with no op of port 0 checked, since no slot appears unbooked
      settle();
      rep_op[0][0] = '0;
      settle();
      ret_stream = 1'b1;
      settle();
      rep_valid[0][0] = 1'b1;
      rep_op[0][0] = make_op(BK_KIND_REQ, 0, 0, 4'b1000, 6);
      store = make_op(BK_KIND_REQ, 0, 1, 4'b1111, 7);
      store.eng_op = BK_OP_WRITE;
      store.line = rep_op[0][0].line;
      replay_claims = 0;
      replay_done = 1'b0;
      store_done = 1'b0;
      waited = 0;
      while (!(replay_done && store_done) && waited < 80) begin
        if (waited == offset && !store_done) begin
          rep_valid[0][1] = 1'b1;
          rep_op[0][1] = store;
        end
        #1;
        if (claim_set && claim_set_index == 2'd2 && claim_set_holder == HOLDER_W'(C_REP)) begin
          replay_claims++;
        end
        if (rep_grant[0][0]) begin
          if (!(claim_due[2] && model_holder_q[2] == HOLDER_W'(C_REP))) begin
            fail($sformatf("store offset %0d: replay picked outside its claim", offset));
          end
          replay_done = 1'b1;
        end
        if (rep_grant[0][1]) store_done = 1'b1;
        settle();
        if (replay_done) rep_valid[0][0] = 1'b0;
        if (store_done) rep_valid[0][1] = 1'b0;
        waited++;
      end
      if (!replay_done || !store_done) begin
        fail($sformatf("store offset %0d: replay granted %0b, store granted %0b", offset, replay_done,
                       store_done));
      end
      if (replay_claims != 1) begin
        fail($sformatf("store offset %0d: the replay claimed %0d times", offset, replay_claims));
      end
      ret_stream = 1'b0;
      rep_valid[0] = '0;
      repeat (16) settle();
    end

    if (count_claims == 0) fail("no claim was placed");
    $display("arb directed checks done, %0d claims", count_claims);
    done = 1'b1;
  end

endmodule
