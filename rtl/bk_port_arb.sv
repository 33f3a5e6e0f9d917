module bk_port_arb
  import bk_pkg::*;
  import bk_port_pkg::*;
#(
    parameter int unsigned CREDIT_W = 5
) (
    input logic clk,
    input logic rst_n,

    // candidates of the other classes
    input  logic        [BK_PIPES-1:0] snp_valid,
    input  bk_pipe_op_t                snp_op   [BK_PIPES],
    output logic        [BK_PIPES-1:0] snp_grant,
    input  logic        [BK_SECTORS-1:0] snp_hold,
    input  logic        [BK_PIPES-1:0] cap_valid,
    input  bk_pipe_op_t                cap_op   [BK_PIPES],
    output logic        [BK_PIPES-1:0] cap_grant,
    input  logic        [BK_PORTS-1:0] rep_valid[BK_PIPES],
    input  bk_pipe_op_t                rep_op   [BK_PIPES][BK_PORTS],
    output logic        [BK_PORTS-1:0] rep_grant[BK_PIPES],
    input  logic        [BK_PIPES-1:0] mnt_valid,
    input  bk_pipe_op_t                mnt_op   [BK_PIPES],
    output logic        [BK_PIPES-1:0] mnt_grant,
    input  logic        [BK_PIPES-1:0] flp_valid,
    input  bk_pipe_op_t                flp_op   [BK_PIPES],
    output logic        [BK_PIPES-1:0] flp_grant,
    input  logic        [ BK_WAIT_W:0] wait_free[BK_PIPES][BK_PORTS],

    // queue heads of the engine ports, now and in the next cycle
    input  logic        [BK_PORTS-1:0] head_valid    [BK_PIPES],
    input  bk_pipe_op_t                head_op       [BK_PIPES][BK_PORTS],
    input  bk_pipe_op_t                head_next_op  [BK_PIPES][BK_PORTS][HEAD_CASES],
    input  logic        [         2:0] head_next_need[BK_PIPES][BK_PORTS][HEAD_CASES],
    output logic        [BK_PORTS-1:0] head_pop      [BK_PIPES],

    // picks, and those of the previous cycle
    output logic        [BK_PIPES-1:0] pick_valid,
    output bk_pipe_op_t                pick_op     [BK_PIPES],
    output logic        [BK_PIPES-1:0] lookup_enable,
    output logic        [BK_TAG_READ_COPIES-1:0][BK_SET_W-1:0] lookup_set[BK_PIPES],
    output logic        [BK_LINE_W-1:0] bias_line[BK_PIPES],
    output logic        [BK_PIPES-1:0] picked_valid,
    output bk_pipe_op_t                picked_op   [BK_PIPES],

    // response credit
    input  logic [CREDIT_W-1:0] credit        [BK_PORTS],
    input  logic [         1:0] credit_back   [BK_PORTS],
    input  logic [BK_PORTS-1:0] fill_ret_offer,
    output logic [CREDIT_W-1:0] credit_take   [BK_PORTS],

    // reservation table
    input  foot_t                                      busy,
    input  window_t                                    busy_ahead,
    input  foot_t                                      fill_offer,
    input  logic    [        CLAIMS-1:0]               claim_valid,
    input  logic    [        CLAIMS-1:0][HOLDER_W-1:0] claim_holder,
    input  logic    [        CLAIMS-1:0]               claim_due,
    input  logic    [        CLAIMS-1:0]               claim_due_pick,
    input  foot_t   [        CLAIMS-1:0]               claim_foot,
    output logic    [      BK_PIPES-1:0]               book_valid,
    output foot_t   [      BK_PIPES-1:0]               book,
    output logic                                       claim_set,
    output logic    [$clog2(CLAIMS)-1:0]               claim_set_index,
    output logic    [      HOLDER_W-1:0]               claim_set_holder,
    output logic    [       DELAY_W-1:0]               claim_set_delay,
    output foot_t                                      claim_set_foot,
    output logic    [        CLAIMS-1:0]               claim_clear
);

  // checks of the next cycle's candidates
  cand_mask_t checked_q[BK_PIPES];
  cand_mask_t slot_q[BK_PIPES];
  cand_mask_t clear_q[BK_PIPES];
  window_t window_q[BK_PIPES][CANDIDATES];
  logic [HAZARD_LINE_W-1:0] line_q[BK_PIPES][CANDIDATES];
  logic [BK_SECTORS-1:0] mask_q[BK_PIPES][CANDIDATES];
  logic [2:0] beats_q[BK_PIPES][CANDIDATES];
  cand_mask_t behind_q[BK_PIPES][CANDIDATES];
  credit_fit_t credit_q[BK_PIPES][CANDIDATES];
  logic pair_q[BK_PORTS][2][2];
  logic [1:0] wait_q[BK_PIPES][BK_PORTS];
  cand_mask_t holder_hot_q[BK_PIPES];

  // picks and tracker
  cand_mask_t pick[BK_PIPES];
  cand_mask_t cand_valid[BK_PIPES];
  cand_mask_t refused[BK_PIPES];
  logic [1:0] rep_pointer[BK_PIPES];
  logic [INFLIGHT-1:0] inflight[BK_PIPES][BK_PORTS];
  rmw_entry_t [TRACK-1:1] ahead[BK_PIPES];
  logic stage_valid;
  logic [$clog2(CLAIMS)-1:0] stage_index;
  logic [HOLDER_W-1:0] stage_holder;

  bk_port_check #(
      .CREDIT_W(CREDIT_W)
  ) u_check (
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
      .head_op         (head_op),
      .head_next_op    (head_next_op),
      .head_next_need  (head_next_need),
      .head_pop        (head_pop),
      .busy_ahead      (busy_ahead),
      .claim_valid     (claim_valid),
      .claim_due       (claim_due),
      .claim_holder    (claim_holder),
      .claim_foot      (claim_foot),
      .claim_set_index (claim_set_index),
      .claim_set_holder(claim_set_holder),
      .stage_valid     (stage_valid),
      .stage_index     (stage_index),
      .stage_holder    (stage_holder),
      .ahead           (ahead),
      .wait_free       (wait_free),
      .inflight        (inflight),
      .credit          (credit),
      .fill_ret_offer  (fill_ret_offer),
      .checked_q       (checked_q),
      .slot_q          (slot_q),
      .clear_q         (clear_q),
      .window_q        (window_q),
      .line_q          (line_q),
      .mask_q          (mask_q),
      .beats_q         (beats_q),
      .behind_q        (behind_q),
      .credit_q        (credit_q),
      .pair_q          (pair_q),
      .wait_q          (wait_q),
      .holder_hot_q    (holder_hot_q)
  );

  bk_port_pick #(
      .CREDIT_W(CREDIT_W)
  ) u_pick (
      .clk           (clk),
      .rst_n         (rst_n),
      .snp_valid     (snp_valid),
      .snp_op        (snp_op),
      .snp_grant     (snp_grant),
      .cap_valid     (cap_valid),
      .cap_op        (cap_op),
      .cap_grant     (cap_grant),
      .rep_valid     (rep_valid),
      .rep_op        (rep_op),
      .rep_grant     (rep_grant),
      .mnt_valid     (mnt_valid),
      .mnt_op        (mnt_op),
      .mnt_grant     (mnt_grant),
      .flp_valid     (flp_valid),
      .flp_op        (flp_op),
      .flp_grant     (flp_grant),
      .head_valid    (head_valid),
      .head_op       (head_op),
      .head_pop      (head_pop),
      .checked_q     (checked_q),
      .slot_q        (slot_q),
      .clear_q       (clear_q),
      .window_q      (window_q),
      .line_q        (line_q),
      .mask_q        (mask_q),
      .beats_q       (beats_q),
      .behind_q      (behind_q),
      .credit_q      (credit_q),
      .pair_q        (pair_q),
      .wait_q        (wait_q),
      .holder_hot_q  (holder_hot_q),
      .fill_offer    (fill_offer),
      .fill_ret_offer(fill_ret_offer),
      .credit_back   (credit_back),
      .claim_due     (claim_due_pick),
      .pick_valid    (pick_valid),
      .pick_op       (pick_op),
      .lookup_enable (lookup_enable),
      .lookup_set    (lookup_set),
      .bias_line     (bias_line),
      .pick          (pick),
      .cand_valid    (cand_valid),
      .refused       (refused),
      .book          (book),
      .credit_take   (credit_take),
      .picked_valid  (picked_valid),
      .picked_op     (picked_op),
      .replay_pointer(rep_pointer),
      .inflight      (inflight)
  );

  assign book_valid = pick_valid;

  bk_port_claim u_claim (
      .clk             (clk),
      .rst_n           (rst_n),
      .cand_valid      (cand_valid),
      .refused         (refused),
      .pick            (pick),
      .window_q        (window_q),
      .rep_pointer     (rep_pointer),
      .busy            (busy),
      .fill_offer      (fill_offer),
      .claim_valid     (claim_valid),
      .claim_holder    (claim_holder),
      .claim_foot      (claim_foot),
      .claim_set       (claim_set),
      .claim_set_index (claim_set_index),
      .claim_set_holder(claim_set_holder),
      .claim_set_delay (claim_set_delay),
      .claim_set_foot  (claim_set_foot),
      .claim_clear     (claim_clear),
      .stage_valid     (stage_valid),
      .stage_index     (stage_index),
      .stage_holder    (stage_holder)
  );

  bk_port_hazard u_hazard (
      .clk         (clk),
      .rst_n       (rst_n),
      .picked_valid(picked_valid),
      .picked_op   (picked_op),
      .ahead       (ahead)
  );

`ifndef SYNTHESIS
  bk_pipe_op_t snp_op_seen[BK_PIPES];
  bk_pipe_op_t cap_op_seen[BK_PIPES];
  always_ff @(posedge clk) begin
    snp_op_seen <= snp_op;
    cap_op_seen <= cap_op;
  end
  for (genvar p = 0; p < BK_PIPES; p++) begin : g_stable
    a_snoop_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      snp_valid[p] && !snp_grant[p] |=> snp_valid[p] && (snp_op[p] == snp_op_seen[p]));
    a_capture_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      cap_valid[p] && !cap_grant[p] |=> cap_valid[p] && (cap_op[p] == cap_op_seen[p]));
  end

  // Every bank read of a pick, claimed or not, must land after the merge write of each earlier pick of its
  // sector. This is checked from a history of its own rather than from the tracker.
  localparam int unsigned ORDER_DEPTH = BK_RMW_LAT + BK_SECTORS - 1;

  logic [ ORDER_DEPTH:1] history_rmw [BK_PIPES];
  logic [ BK_LINE_W-1:0] history_line[BK_PIPES] [ORDER_DEPTH:1];
  logic [BK_SECTORS-1:0] history_mask[BK_PIPES] [ORDER_DEPTH:1];

  logic [  BK_PIPES-1:0] merge_now;
  always_comb begin
    for (int p = 0; p < BK_PIPES; p++) merge_now[p] = pick_valid[p] && rmw(pick_op[p].kind, pick_op[p].eng_op);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < BK_PIPES; p++) history_rmw[p] <= '0;
    end else begin
      for (int p = 0; p < BK_PIPES; p++) begin
        history_rmw[p] <= {history_rmw[p][ORDER_DEPTH-1:1], merge_now[p]};
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < BK_PIPES; p++) begin
      history_line[p][1] <= pick_op[p].line;
      history_mask[p][1] <= pick_op[p].mask;
      for (int a = 2; a <= ORDER_DEPTH; a++) begin
        history_line[p][a] <= history_line[p][a-1];
        history_mask[p][a] <= history_mask[p][a-1];
      end
    end
  end

  function automatic logic read_too_early(
      input logic [BK_LINE_W-1:0] line, input logic [BK_SECTORS-1:0] mask, input logic [ORDER_DEPTH:1] merges,
      input logic [BK_LINE_W-1:0] lines[ORDER_DEPTH:1], input logic [BK_SECTORS-1:0] masks[ORDER_DEPTH:1]);
    logic early;
    early = 1'b0;
    for (int a = 1; a <= ORDER_DEPTH; a++) begin
      if (merges[a] && (lines[a] == line)) begin
        for (int s = 0; s < BK_SECTORS; s++) begin
          int unsigned read_at;
          int unsigned write_at;
          read_at  = a + BK_BANK_OFS + 32'(bk_sector_rank(mask, 2'(s)));
          write_at = BK_BANK_OFS + BK_RMW_LAT + 32'(bk_sector_rank(masks[a], 2'(s)));
          if (mask[s] && masks[a][s] && (read_at <= write_at)) early = 1'b1;
        end
      end
    end
    return early;
  endfunction

  for (genvar p = 0; p < BK_PIPES; p++) begin : g_order
    logic reads;
    assign reads = pick_valid[p] && reads_bank(pick_op[p].kind);
    a_read_after_merge :
    assert property (@(posedge clk) disable iff (!rst_n) reads |-> !read_too_early(
        pick_op[p].line, pick_op[p].mask, history_rmw[p], history_line[p], history_mask[p]
    ));
  end
`endif

`ifndef SYNTHESIS
  // A claimed slot is booked by its own holder alone, so never by an operation of a lower class. A
  // registered slot check still holds in the cycle of the pick against the table less the picks of the
  // cycle before, and against every claim that it was checked against.
  window_t busy_now;
  window_t booked_before;
  window_t claim_now[CLAIMS];

  always_comb begin
    for (int r = 0; r < RESOURCES; r++) begin
      busy_now[r] = busy[r][WINDOW-1:0];
      for (int c = 0; c < CLAIMS; c++) claim_now[c][r] = claim_foot[c][r][WINDOW-1:0];
    end
  end

  always_ff @(posedge clk) begin
    for (int r = 0; r < RESOURCES; r++) booked_before[r] <= book[0][r][WINDOW:1] | book[1][r][WINDOW:1];
  end

  function automatic logic claim_owner(input int unsigned pipe, input int unsigned claim,
                                       input cand_mask_t picked);
    if (claim < 2) return (claim == pipe) && picked[C_SNP];
    return (claim == 2 + pipe) && picked[{1'b0, claim_holder[claim]}];
  endfunction

  function automatic logic checked_against(input int unsigned pipe, input int unsigned candidate,
                                           input int unsigned claim);
    if (candidate == C_SNP) return claim != pipe;
    if (candidate < C_NEW) return (claim != 2 + pipe) || !holder_hot_q[pipe][candidate];
    return 1'b1;
  endfunction

  // a bank held for a snoop burst in the checking cycle is booked by snoops and claim holders alone
  logic [BK_SECTORS-1:0] hold_seen;
  logic [BK_PIPES-1:0] other_claim_seen;
  cand_mask_t holder_seen[BK_PIPES];
  always_ff @(posedge clk) begin
    hold_seen <= snp_hold;
    other_claim_seen <= claim_valid[2+:BK_PIPES];
    holder_seen <= holder_hot_q;
  end

  for (genvar p = 0; p < BK_PIPES; p++) begin : g_hold_kept
    logic [BK_SECTORS-1:0] banks_booked;
    always_comb begin
      for (int b = 0; b < BK_SECTORS; b++) banks_booked[b] = |book[p][b];
    end
    a_hold_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && pick_valid[p] && !pick[p][C_SNP] && !(other_claim_seen[p] && (|(pick[p] & holder_seen[p])))
      |-> ~|(banks_booked & hold_seen));
  end

  for (genvar p = 0; p < BK_PIPES; p++) begin : g_claims_kept
    for (genvar c = 0; c < CLAIMS; c++) begin : g_claim
      a_claim_kept :
      assert property (@(posedge clk) disable iff (!rst_n)
        claim_valid[c] && !claim_owner(p, c, pick[p]) |-> ~|(book[p] & claim_foot[c]));
    end
    for (genvar i = 0; i < CANDIDATES; i++) begin : g_candidate
      a_slot_still_free :
      assert property (@(posedge clk) disable iff (!rst_n)
        $past(rst_n) && slot_q[p][i] |-> ~|(window_q[p][i] & busy_now & ~booked_before));
      for (genvar c = 0; c < CLAIMS; c++) begin : g_claim
        a_slot_clear_of_claim :
        assert property (@(posedge clk) disable iff (!rst_n)
          slot_q[p][i] && claim_valid[c] && checked_against(p, i, c) |-> ~|(window_q[p][i] & claim_now[c]));
      end
    end
  end
`endif

endmodule
