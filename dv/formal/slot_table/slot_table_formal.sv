module slot_table_formal
  import bk_pkg::*;
  import bk_port_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // candidates of every class, queue heads and their next cases
    input logic        [BK_PIPES-1:0]                                 snp_valid,
    input bk_pipe_op_t [BK_PIPES-1:0]                                 snp_op,
    input logic        [BK_PIPES-1:0]                                 cap_valid,
    input bk_pipe_op_t [BK_PIPES-1:0]                                 cap_op,
    input logic        [BK_PIPES-1:0][BK_PORTS-1:0]                   rep_valid,
    input bk_pipe_op_t [BK_PIPES-1:0][BK_PORTS-1:0]                   rep_op,
    input logic        [BK_PIPES-1:0]                                 mnt_valid,
    input bk_pipe_op_t [BK_PIPES-1:0]                                 mnt_op,
    input logic        [BK_PIPES-1:0]                                 flp_valid,
    input bk_pipe_op_t [BK_PIPES-1:0]                                 flp_op,
    input logic        [BK_PIPES-1:0][BK_PORTS-1:0][   BK_WAIT_W:0]   wait_free,
    input logic        [BK_PIPES-1:0][BK_PORTS-1:0]                   head_valid,
    input bk_pipe_op_t [BK_PIPES-1:0][BK_PORTS-1:0]                   head_op,
    input bk_pipe_op_t [BK_PIPES-1:0][BK_PORTS-1:0][HEAD_CASES-1:0]   head_next_op,
    input logic        [BK_PIPES-1:0][BK_PORTS-1:0][HEAD_CASES-1:0][2:0] head_next_need,

    // response credit and the fill pass
    input logic          [BK_PORTS-1:0][4:0] credit,
    input logic          [BK_PORTS-1:0][1:0] credit_back,
    input logic          [BK_PORTS-1:0]      fill_ret_offer,
    input logic          [BK_PORTS-1:0]      fill_credit,
    input logic                              fill_book_valid,
    input bk_fill_book_t                     fill_book
);

  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  always_comb begin
    if (first) assume (!rst_n);
  end

  // the fill unit registers the offered slots with the valid, from the same booking
  always_comb begin
    assume (fill_book.offer_read ==
            ((fill_book_valid && fill_book.need_read) ? BK_SECTORS'(1) << fill_book.bank : '0));
    assume (fill_book.offer_sdb ==
            ((fill_book_valid && fill_book.need_sdb) ? BK_PORTS'(1) << fill_book.target.port : '0));
    assume (fill_book.offer_ret ==
            ((fill_book_valid && fill_book.need_ret) ? BK_PORTS'(1) << fill_book.target.port : '0));
  end

  // unpacked views for the arbiter
  logic        [BK_PORTS-1:0] rep_valid_u    [BK_PIPES];
  bk_pipe_op_t                snp_op_u       [BK_PIPES];
  bk_pipe_op_t                cap_op_u       [BK_PIPES];
  bk_pipe_op_t                rep_op_u       [BK_PIPES][BK_PORTS];
  bk_pipe_op_t                mnt_op_u       [BK_PIPES];
  bk_pipe_op_t                flp_op_u       [BK_PIPES];
  logic        [ BK_WAIT_W:0] wait_free_u    [BK_PIPES][BK_PORTS];
  logic        [BK_PORTS-1:0] head_valid_u   [BK_PIPES];
  bk_pipe_op_t                head_op_u      [BK_PIPES][BK_PORTS];
  bk_pipe_op_t                head_next_op_u [BK_PIPES][BK_PORTS][HEAD_CASES];
  logic        [         2:0] head_next_need_u[BK_PIPES][BK_PORTS][HEAD_CASES];
  logic        [         4:0] credit_u       [BK_PORTS];
  logic        [         1:0] credit_back_u  [BK_PORTS];
  logic        [         4:0] credit_take_u  [BK_PORTS];

  always_comb begin
    for (int p = 0; p < BK_PIPES; p++) begin
      snp_op_u[p] = snp_op[p];
      cap_op_u[p] = cap_op[p];
      mnt_op_u[p] = mnt_op[p];
      flp_op_u[p] = flp_op[p];
      rep_valid_u[p] = rep_valid[p];
      head_valid_u[p] = head_valid[p];
      for (int q = 0; q < BK_PORTS; q++) begin
        rep_op_u[p][q] = rep_op[p][q];
        wait_free_u[p][q] = wait_free[p][q];
        head_op_u[p][q] = head_op[p][q];
        for (int k = 0; k < HEAD_CASES; k++) begin
          head_next_op_u[p][q][k] = head_next_op[p][q][k];
          head_next_need_u[p][q][k] = head_next_need[p][q][k];
        end
      end
    end
    for (int q = 0; q < BK_PORTS; q++) begin
      credit_u[q] = credit[q];
      credit_back_u[q] = credit_back[q];
    end
  end

  // reservation table and arbiter, wired as in the port unit
  logic [BK_PIPES-1:0] book_valid;
  foot_t [BK_PIPES-1:0] book;
  foot_t busy;
  window_t busy_ahead;
  foot_t fill_offer;
  logic fill_book_ready;
  logic fill_ret_ok;
  logic claim_set;
  logic [$clog2(CLAIMS)-1:0] claim_set_index;
  logic [HOLDER_W-1:0] claim_set_holder;
  logic [DELAY_W-1:0] claim_set_delay;
  foot_t claim_set_foot;
  logic [CLAIMS-1:0] claim_clear;
  logic [CLAIMS-1:0] claim_valid;
  logic [CLAIMS-1:0][HOLDER_W-1:0] claim_holder;
  logic [CLAIMS-1:0] claim_due;
  logic [CLAIMS-1:0] claim_due_pick;
  foot_t [CLAIMS-1:0] claim_foot;
  logic [BK_PIPES-1:0] snp_grant;
  // no snoop bursts here
  logic [BK_SECTORS-1:0] snp_hold;
  assign snp_hold = '0;
  logic [BK_SECTORS-1:0] bank_hold;
  logic [BK_PIPES-1:0] cap_grant;
  logic [BK_PORTS-1:0] rep_grant[BK_PIPES];
  logic [BK_PIPES-1:0] mnt_grant;
  logic [BK_PIPES-1:0] flp_grant;
  logic [BK_PORTS-1:0] head_pop[BK_PIPES];
  logic [BK_PIPES-1:0] pick_valid;
  bk_pipe_op_t pick_op[BK_PIPES];
  logic [BK_PIPES-1:0] picked_valid;
  bk_pipe_op_t picked_op[BK_PIPES];

  bk_data_sched u_sched (
      .clk             (clk),
      .rst_n           (rst_n),
      .book_valid      (book_valid),
      .book            (book),
      .fill_book_valid (fill_book_valid),
      .fill_book       (fill_book),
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
      .CREDIT_W(5)
  ) u_arb (
      .clk             (clk),
      .rst_n           (rst_n),
      .snp_valid       (snp_valid),
      .snp_op          (snp_op_u),
      .snp_grant       (snp_grant),
      .snp_hold        (snp_hold),
      .cap_valid       (cap_valid),
      .cap_op          (cap_op_u),
      .cap_grant       (cap_grant),
      .rep_valid       (rep_valid_u),
      .rep_op          (rep_op_u),
      .rep_grant       (rep_grant),
      .mnt_valid       (mnt_valid),
      .mnt_op          (mnt_op_u),
      .mnt_grant       (mnt_grant),
      .flp_valid       (flp_valid),
      .flp_op          (flp_op_u),
      .flp_grant       (flp_grant),
      .wait_free       (wait_free_u),
      .head_valid      (head_valid_u),
      .head_op         (head_op_u),
      .head_next_op    (head_next_op_u),
      .head_next_need  (head_next_need_u),
      .head_pop        (head_pop),
      .pick_valid      (pick_valid),
      .pick_op         (pick_op),
      .picked_valid    (picked_valid),
      .picked_op       (picked_op),
      .credit          (credit_u),
      .credit_back     (credit_back_u),
      .fill_ret_offer  (fill_ret_offer),
      .credit_take     (credit_take_u),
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

  // the table as booked in this cycle
  cand_mask_t pick[BK_PIPES];
  foot_t fill_now;
  foot_t claimed_any;
  logic [BK_PIPES-1:0][CLAIMS-1:0] own_claim;

  assign fill_now = u_sched.fill_now;
  assign claimed_any = u_sched.claimed_any_q;

  always_comb begin
    for (int p = 0; p < BK_PIPES; p++) begin
      pick[p] = u_arb.pick[p];
      for (int c = 0; c < CLAIMS; c++) begin
        if (c < 2) own_claim[p][c] = (c == p) && pick[p][C_SNP];
        else own_claim[p][c] = (c == 2 + p) && pick[p][claim_holder[c]];
      end
    end
  end

  // no slot booked twice
  a_picks_apart :
  assert property (@(posedge clk) disable iff (!rst_n) (book[0] & book[1]) == '0);
  a_fill_apart :
  assert property (@(posedge clk) disable iff (!rst_n) (fill_now & (book[0] | book[1] | busy)) == '0);
  for (genvar p = 0; p < BK_PIPES; p++) begin : g_pipe
    a_pick_free :
    assert property (@(posedge clk) disable iff (!rst_n) (book[p] & busy) == '0);

    // a claimed slot is booked by its own holder only, so never by a lower class
    for (genvar c = 0; c < CLAIMS; c++) begin : g_claim
      a_claim_kept :
      assert property (@(posedge clk) disable iff (!rst_n)
          !claim_valid[c] || own_claim[p][c] || (book[p] & claim_foot[c]) == '0);
    end
  end
  for (genvar c = 0; c < CLAIMS; c++) begin : g_fill_claim
    a_fill_claim :
    assert property (@(posedge clk) disable iff (!rst_n) !claim_valid[c] || (fill_now & claim_foot[c]) == '0);
  end

  // Invariants that close the induction. Each registered slot check still holds against the table of
  // this cycle, less the picks of the cycle before, and against every claim that blocked it. A claim is
  // its holder's window shifted by the cycles left, so a claim placed in the cycle before lies past every
  // window.
  localparam int unsigned HELD = C_NEW + BK_PORTS * HEAD_CASES;

  window_t busy_window;
  window_t booked_q;
  window_t claim_window[CLAIMS];
  foot_t claim_union;
  logic [BK_PIPES-1:0][HELD-1:0] held_slot;
  window_t held_window[BK_PIPES][HELD];
  logic [BK_PIPES-1:0][HELD-1:0][CLAIMS-1:0] held_excluded;

  assign booked_q = u_arb.u_pick.booked_q;

  always_comb begin
    for (int r = 0; r < RESOURCES; r++) begin
      busy_window[r] = busy[r][WINDOW-1:0];
      for (int c = 0; c < CLAIMS; c++) claim_window[c][r] = claim_foot[c][r][WINDOW-1:0];
    end
    claim_union = '0;
    for (int c = 0; c < CLAIMS; c++) begin
      if (claim_valid[c]) claim_union = claim_union | claim_foot[c];
    end
  end

  for (genvar p = 0; p < BK_PIPES; p++) begin : g_held
    for (genvar i = 0; i < C_NEW; i++) begin : g_other
      assign held_slot[p][i] = u_arb.u_check.other_q[p][i].slot;
      assign held_window[p][i] = u_arb.u_check.other_q[p][i].window;
      for (genvar c = 0; c < CLAIMS; c++) begin : g_claim
        if (i == C_SNP) begin : g_snoop
          assign held_excluded[p][i][c] = (c == p);
        end else begin : g_rest
          assign held_excluded[p][i][c] = (c == 2 + p) && u_arb.u_check.holder_hot_q[p][i];
        end
      end
    end
    for (genvar q = 0; q < BK_PORTS; q++) begin : g_head
      for (genvar k = 0; k < HEAD_CASES; k++) begin : g_case
        assign held_slot[p][C_NEW+q*HEAD_CASES+k] = u_arb.u_check.head_q[p][q][k].slot;
        assign held_window[p][C_NEW+q*HEAD_CASES+k] = u_arb.u_check.head_q[p][q][k].window;
        assign held_excluded[p][C_NEW+q*HEAD_CASES+k] = '0;
      end
    end
  end

  a_claimed_union :
  assert property (@(posedge clk) disable iff (!rst_n) claimed_any == claim_union);
  for (genvar c = 0; c < CLAIMS; c++) begin : g_due
    a_claim_due :
    assert property (@(posedge clk) disable iff (!rst_n)
        claim_due[c] == (claim_valid[c] && u_sched.claim_count_q[c] == '0) && claim_due_pick[c] == claim_due[c]);
  end
  a_holder_decoded :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_arb.u_check.holder_hot_q[0] == cand_mask_t'(1) << claim_holder[2] &&
      u_arb.u_check.holder_hot_q[1] == cand_mask_t'(1) << claim_holder[3]);

  // the round-robin orders of the arbiter are rotations, so each pipe picks at most one candidate
  function automatic logic [BK_PORTS-1:0][BK_PORTS-1:0] rotation(input logic [1:0] pointer);
    logic [BK_PORTS-1:0][BK_PORTS-1:0] order;
    for (int q = 0; q < BK_PORTS; q++) begin
      for (int r = 0; r < BK_PORTS; r++) begin
        order[q][r] = (2'(r) - pointer) < (2'(q) - pointer);
      end
    end
    return order;
  endfunction

  for (genvar p = 0; p < BK_PIPES; p++) begin : g_orders
    logic [BK_PORTS-1:0][BK_PORTS-1:0] rep_order;
    logic [BK_PORTS-1:0][BK_PORTS-1:0] new_order;
    assign rep_order = u_arb.u_pick.rep_order_q[p];
    assign new_order = u_arb.u_pick.new_order_q[p];
    a_rep_rotation :
    assert property (@(posedge clk) disable iff (!rst_n) rep_order == rotation(u_arb.u_pick.rep_pointer_q[p]));
    a_new_rotation :
    assert property (@(posedge clk) disable iff (!rst_n)
        new_order == rotation(2'd0) || new_order == rotation(2'd1) || new_order == rotation(2'd2) ||
        new_order == rotation(2'd3));
  end

  for (genvar c = 0; c < CLAIMS; c++) begin : g_claim_shape
    logic [DELAY_W-1:0] left;
    assign left = u_sched.claim_count_q[c];
    a_claim_left :
    assert property (@(posedge clk) disable iff (!rst_n) !claim_valid[c] || left < DELAY_W'(CLAIM_MAX));
    for (genvar r = 0; r < RESOURCES; r++) begin : g_row
      a_claim_row :
      assert property (@(posedge clk) disable iff (!rst_n)
          !claim_valid[c] || ((claim_foot[c][r] & ((HORIZON'(1) << (left + FIRST_OFS)) - HORIZON'(1))) == '0 &&
          (claim_foot[c][r] >> (left + WINDOW)) == '0));
    end
  end

  for (genvar r = 0; r < RESOURCES; r++) begin : g_stage_row
    a_stage_row :
    assert property (@(posedge clk) disable iff (!rst_n) !u_arb.u_claim.stage_valid_q ||
        (u_arb.u_claim.stage_foot_q[r][FIRST_OFS-1:0] == '0 && u_arb.u_claim.stage_foot_q[r][HORIZON-1:WINDOW] == '0));
  end

  for (genvar p = 0; p < BK_PIPES; p++) begin : g_check
    for (genvar h = 0; h < HELD; h++) begin : g_held_check
      for (genvar r = 0; r < RESOURCES; r++) begin : g_row
        a_held_row :
        assert property (@(posedge clk) disable iff (!rst_n) held_window[p][h][r][FIRST_OFS-1:0] == '0);
      end
      a_held_busy :
      assert property (@(posedge clk) disable iff (!rst_n)
          !held_slot[p][h] || (held_window[p][h] & busy_window & ~booked_q) == '0);
      for (genvar c = 0; c < CLAIMS; c++) begin : g_claim
        a_held_claim :
        assert property (@(posedge clk) disable iff (!rst_n)
            !held_slot[p][h] || !claim_valid[c] || held_excluded[p][h][c] ||
            (held_window[p][h] & claim_window[c]) == '0);
      end
    end
  end

endmodule
