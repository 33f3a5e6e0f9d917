module bk_port_pick
  import bk_pkg::*;
  import bk_port_pkg::*;
#(
    parameter int unsigned CREDIT_W = 5
) (
    input logic clk,
    input logic rst_n,

    // candidates
    input  logic        [BK_PIPES-1:0] snp_valid,
    input  bk_pipe_op_t                snp_op    [BK_PIPES],
    output logic        [BK_PIPES-1:0] snp_grant,
    input  logic        [BK_PIPES-1:0] cap_valid,
    input  bk_pipe_op_t                cap_op    [BK_PIPES],
    output logic        [BK_PIPES-1:0] cap_grant,
    input  logic        [BK_PORTS-1:0] rep_valid [BK_PIPES],
    input  bk_pipe_op_t                rep_op    [BK_PIPES][BK_PORTS],
    output logic        [BK_PORTS-1:0] rep_grant [BK_PIPES],
    input  logic        [BK_PIPES-1:0] mnt_valid,
    input  bk_pipe_op_t                mnt_op    [BK_PIPES],
    output logic        [BK_PIPES-1:0] mnt_grant,
    input  logic        [BK_PIPES-1:0] flp_valid,
    input  bk_pipe_op_t                flp_op    [BK_PIPES],
    output logic        [BK_PIPES-1:0] flp_grant,
    input  logic        [BK_PORTS-1:0] head_valid[BK_PIPES],
    input  bk_pipe_op_t                head_op   [BK_PIPES][BK_PORTS],
    output logic        [BK_PORTS-1:0] head_pop  [BK_PIPES],

    // checks made in the previous cycle
    input cand_mask_t                      checked_q[BK_PIPES],
    input cand_mask_t                      slot_q   [BK_PIPES],
    input cand_mask_t                      clear_q  [BK_PIPES],
    input window_t                         window_q [BK_PIPES][CANDIDATES],
    input logic        [HAZARD_LINE_W-1:0] line_q   [BK_PIPES][CANDIDATES],
    input logic        [   BK_SECTORS-1:0] mask_q   [BK_PIPES][CANDIDATES],
    input logic        [              2:0] beats_q  [BK_PIPES][CANDIDATES],
    input cand_mask_t                      behind_q [BK_PIPES][CANDIDATES],
    input credit_fit_t                     credit_q [BK_PIPES][CANDIDATES],
    input logic                            pair_q   [BK_PORTS][         2][2],
    input logic        [              1:0] wait_q   [BK_PIPES][  BK_PORTS],

    // the fill offered now
    input foot_t                fill_offer,
    input logic  [BK_PORTS-1:0] fill_ret_offer,
    input logic  [         1:0] credit_back   [BK_PORTS],

    // due claims
    input logic       [CLAIMS-1:0] claim_due,
    input cand_mask_t              holder_hot_q[BK_PIPES],

    // picks
    output logic        [          BK_PIPES-1:0]               pick_valid,
    output bk_pipe_op_t                                        pick_op       [BK_PIPES],
    output logic        [          BK_PIPES-1:0]               lookup_enable,
    output logic        [BK_TAG_READ_COPIES-1:0][BK_SET_W-1:0] lookup_set    [BK_PIPES],
    output logic        [         BK_LINE_W-1:0]               bias_line     [BK_PIPES],
    output cand_mask_t                                         pick          [BK_PIPES],
    output cand_mask_t                                         cand_valid    [BK_PIPES],
    output cand_mask_t                                         refused       [BK_PIPES],
    output foot_t       [          BK_PIPES-1:0]               book,
    output logic        [          CREDIT_W-1:0]               credit_take   [BK_PORTS],
    output logic        [          BK_PIPES-1:0]               picked_valid,
    output bk_pipe_op_t                                        picked_op     [BK_PIPES],
    output logic        [                   1:0]               replay_pointer[BK_PIPES],
    output logic        [          INFLIGHT-1:0]               inflight      [BK_PIPES][BK_PORTS]
);

  localparam int unsigned MNT_SHARE = 8;
  localparam int unsigned NEW_SHARE = 4;

  // The round-robin pointer is kept as the set of ports ahead of each port, which spreads its load over
  // sixteen registers instead of two.
  typedef logic [BK_PORTS-1:0][BK_PORTS-1:0] order_t;

  function automatic order_t order_from(input logic [1:0] pointer);
    order_t order;
    for (int q = 0; q < BK_PORTS; q++) begin
      for (int r = 0; r < BK_PORTS; r++) begin
        logic [1:0] distance_q;
        logic [1:0] distance_r;
        distance_q  = 2'(q) - pointer;
        distance_r  = 2'(r) - pointer;
        order[q][r] = distance_r < distance_q;
      end
    end
    return order;
  endfunction

  function automatic logic [BK_PORTS-1:0] round_robin(input logic [BK_PORTS-1:0] req, input order_t order);
    logic [BK_PORTS-1:0] grant;
    for (int q = 0; q < BK_PORTS; q++) begin
      grant[q] = req[q] && !(|(req & order[q]));
    end
    return grant;
  endfunction

  function automatic cand_mask_t pick_fn(input cand_mask_t ok, input logic due_snoop, input logic due_other,
                                         input cand_mask_t holder_hot, input logic mnt_promoted,
                                         input logic new_promoted, input order_t rep_order,
                                         input order_t new_order, input logic flip_turn);
    cand_mask_t sel;
    logic [1:0] mnt_sel;
    sel = '0;
    mnt_sel = '0;
    if (ok[C_MNT] && ok[C_FLP]) begin
      mnt_sel = flip_turn ? 2'b10 : 2'b01;
    end else begin
      mnt_sel = {ok[C_FLP], ok[C_MNT]};
    end
    if (due_snoop && ok[C_SNP]) begin
      sel[C_SNP] = 1'b1;
    end else if (due_other && (|(ok & holder_hot))) begin
      sel = holder_hot;
    end else if (ok[C_SNP]) begin
      sel[C_SNP] = 1'b1;
    end else if (ok[C_CAP]) begin
      sel[C_CAP] = 1'b1;
    end else if (mnt_promoted && (|mnt_sel)) begin
      sel[C_FLP:C_MNT] = mnt_sel;
    end else if (new_promoted && (|ok[C_NEW+:BK_PORTS])) begin
      sel[C_NEW+:BK_PORTS] = round_robin(ok[C_NEW+:BK_PORTS], new_order);
    end else if (|ok[C_REP+:BK_PORTS]) begin
      sel[C_REP+:BK_PORTS] = round_robin(ok[C_REP+:BK_PORTS], rep_order);
    end else if (|mnt_sel) begin
      sel[C_FLP:C_MNT] = mnt_sel;
    end else if (|ok[C_NEW+:BK_PORTS]) begin
      sel[C_NEW+:BK_PORTS] = round_robin(ok[C_NEW+:BK_PORTS], new_order);
    end
    return sel;
  endfunction

  // state
  cand_mask_t pick_q[BK_PIPES];
  logic [CREDIT_BACKS-1:0] back_q[BK_PORTS];
  window_t booked_q;
  logic [1:0] rep_pointer_q[BK_PIPES];
  logic [BK_PIPES-1:0] flip_turn_q;
  order_t rep_order_q[BK_PIPES];
  order_t new_order_q[BK_PIPES];
  logic [2:0] mnt_wait_q[BK_PIPES];
  logic [1:0] new_wait_q[BK_PIPES];
  logic [BK_PIPES-1:0] mnt_promoted_q;
  logic [BK_PIPES-1:0] new_promoted_q;
  logic lead_q;

  // live candidates
  bk_pipe_op_t cand_op[BK_PIPES][CANDIDATES];

  always_comb begin
    for (int p = 0; p < BK_PIPES; p++) begin
      cand_valid[p][C_SNP] = snp_valid[p];
      cand_op[p][C_SNP] = snp_op[p];
      cand_valid[p][C_CAP] = cap_valid[p];
      cand_op[p][C_CAP] = cap_op[p];
      cand_valid[p][C_MNT] = mnt_valid[p];
      cand_op[p][C_MNT] = mnt_op[p];
      cand_valid[p][C_FLP] = flp_valid[p];
      cand_op[p][C_FLP] = flp_op[p];
      for (int q = 0; q < BK_PORTS; q++) begin
        cand_valid[p][C_REP+q] = rep_valid[p][q];
        cand_op[p][C_REP+q] = rep_op[p][q];
        cand_valid[p][C_NEW+q] = head_valid[p][q];
        cand_op[p][C_NEW+q] = head_op[p][q];
      end
    end
  end

  // Credit case of each port, for the fill return offered on it and not. What the previous picks took on the
  // port is registered decoded, because pick_q drives too many checks to reach the credit case in time.
  localparam int unsigned OUTCOME_PAIRS = PICK_OUTCOMES * PICK_OUTCOMES;

  logic [CREDIT_CASES-1:0] credit_case[BK_PORTS][2];
  logic [OUTCOME_PAIRS-1:0] outcome_pair[BK_PORTS];
  logic [OUTCOME_PAIRS-1:0] outcome_pair_q[BK_PORTS];

  function automatic logic [OUTCOME_PAIRS-1:0] outcome_pair_of(input cand_mask_t picked[BK_PIPES],
                                                               input int unsigned port);
    logic [PICK_OUTCOMES-1:0] outcome[BK_PIPES];
    logic [OUTCOME_PAIRS-1:0] pair;
    for (int p = 0; p < BK_PIPES; p++) begin
      outcome[p][1] = picked[p][C_REP+port];
      outcome[p][2] = picked[p][C_NEW+port];
      outcome[p][0] = !(outcome[p][1] || outcome[p][2]);
    end
    for (int o0 = 0; o0 < PICK_OUTCOMES; o0++) begin
      for (int o1 = 0; o1 < PICK_OUTCOMES; o1++) begin
        pair[o0*PICK_OUTCOMES+o1] = outcome[0][o0] && outcome[1][o1];
      end
    end
    return pair;
  endfunction

  // the case is selected first, which spreads the load of the late case bits over few gates
  function automatic logic fits(input credit_fit_t fit, input logic [CREDIT_CASES-1:0] case_hot,
                                input logic [CREDIT_BACKS-1:0] back);
    logic [CREDIT_BACKS-1:0] by_back;
    for (int e = 0; e < CREDIT_BACKS; e++) begin
      by_back[e] = |(fit[e] & case_hot);
    end
    return |(by_back & back);
  endfunction

  always_comb begin
    for (int q = 0; q < BK_PORTS; q++) begin
      outcome_pair[q] = outcome_pair_of(pick, q);
      for (int offered = 0; offered < 2; offered++) begin
        for (int f = 0; f < 2; f++) begin
          for (int pair = 0; pair < OUTCOME_PAIRS; pair++) begin
            credit_case[q][offered][f*OUTCOME_PAIRS+pair] = (offered == f) && outcome_pair_q[q][pair];
          end
        end
      end
    end
  end

  // Corrections for the previous picks and the offered fill. Every check but the fill's is formed from
  // registers, for the fill return offered on the candidate's port and not, and the offer only selects and
  // masks, which keeps the fill booking input off the long checks. An operation of the other classes is held
  // until it is granted, so the registered stay stands for its valid and the late valid input is left out.
  cand_mask_t cand_ok[BK_PIPES];
  cand_mask_t early_ok[BK_PIPES][2];
  cand_mask_t fill_clash[BK_PIPES];
  window_t fill_window;

  always_comb begin
    for (int r = 0; r < RESOURCES; r++) begin
      fill_window[r] = fill_offer[r][WINDOW-1:0];
    end
    for (int p = 0; p < BK_PIPES; p++) begin
      for (int i = 0; i < CANDIDATES; i++) begin
        logic live;
        logic early_slot_ok;
        logic slot_ok;
        logic hazard_ok;
        logic [1:0] credit_by_offer;
        logic credit_ok;
        logic wait_ok;
        logic offered;
        live = (i < C_NEW) ? checked_q[p][i] : cand_valid[p][i] && checked_q[p][i];
        early_slot_ok = slot_q[p][i] && ~|(window_q[p][i] & booked_q);
        fill_clash[p][i] = |(window_q[p][i] & fill_window);
        slot_ok = early_slot_ok && !fill_clash[p][i];
        hazard_ok = clear_q[p][i] && !(|(behind_q[p][i] & pick_q[p]));
        credit_by_offer = '1;
        offered = 1'b0;
        wait_ok = 1'b1;
        if (engine_slot(i)) begin
          for (int f = 0; f < 2; f++) begin
            credit_by_offer[f] = fits(credit_q[p][i], credit_case[port_of(i)][f], back_q[port_of(i)]);
          end
          offered = fill_ret_offer[port_of(i)];
        end
        credit_ok = credit_by_offer[offered];
        if (i >= C_NEW) begin
          wait_ok = pick_q[p][i] ? wait_q[p][i-C_NEW][1] : wait_q[p][i-C_NEW][0];
        end
        for (int f = 0; f < 2; f++) begin
          early_ok[p][f][i] = live && early_slot_ok && hazard_ok && credit_by_offer[f] && wait_ok;
        end
        cand_ok[p][i] = early_ok[p][offered][i] && !fill_clash[p][i];
        refused[p][i] = live && !slot_ok && credit_ok && hazard_ok;
      end
    end
  end

  // due claims and shares
  logic [BK_PIPES-1:0] due_snoop;
  logic [BK_PIPES-1:0] due_other;
  cand_mask_t due_holder[BK_PIPES];
  logic [BK_PIPES-1:0] mnt_promoted;
  logic [BK_PIPES-1:0] new_promoted;

  always_comb begin
    for (int p = 0; p < BK_PIPES; p++) begin
      due_snoop[p] = claim_due[p];
      due_other[p] = claim_due[2+p];
      due_holder[p] = holder_hot_q[p];
      mnt_promoted[p] = mnt_promoted_q[p];
      new_promoted[p] = new_promoted_q[p];
    end
  end

  // each pipe on its own
  cand_mask_t pick_alone[BK_PIPES];
  always_comb begin
    for (int p = 0; p < BK_PIPES; p++) begin
      pick_alone[p] = pick_fn(
        cand_ok[p],
        due_snoop[p],
        due_other[p],
        due_holder[p],
        mnt_promoted[p],
        new_promoted[p],
        rep_order_q[p],
        new_order_q[p],
        flip_turn_q[p]
      );
    end
  end

  // the following pipe, for every pick of the leading pipe
  cand_mask_t conflict[CANDIDATES];
  cand_mask_t follow_variant[BK_PIPES][VARIANTS];
  cand_mask_t follow[BK_PIPES];

  always_comb begin
    for (int v = 0; v < CANDIDATES; v++) begin
      for (int j = 0; j < CANDIDATES; j++) begin
        conflict[v][j] = |(window_q[0][v] & window_q[1][j]);
        if (engine_slot(v) && engine_slot(j) && (port_of(v) == port_of(j))) begin
          if (!pair_q[port_of(v)][v>=C_NEW][j>=C_NEW]) begin
            conflict[v][j] = 1'b1;
          end
        end
      end
    end
    for (int p = 0; p < BK_PIPES; p++) begin
      for (int v = 0; v < VARIANTS; v++) begin
        cand_mask_t ok;
        ok = cand_ok[p];
        if (v < CANDIDATES) begin
          for (int j = 0; j < CANDIDATES; j++) begin
            if ((p == 1) ? conflict[v][j] : conflict[j][v]) ok[j] = 1'b0;
          end
        end
        follow_variant[p][v] = pick_fn(
          ok,
          due_snoop[p],
          due_other[p],
          due_holder[p],
          mnt_promoted[p],
          new_promoted[p],
          rep_order_q[p],
          new_order_q[p],
          flip_turn_q[p]
        );
      end
      follow[p] = follow_variant[p][CANDIDATES];
      for (int v = 0; v < CANDIDATES; v++) begin
        if (pick_alone[1-p][v]) follow[p] = follow_variant[p][v];
      end
    end
  end

  // the pipes take turns at leading, so that neither starves the other of banks
  assign pick[0] = lead_q ? follow[0] : pick_alone[0];
  assign pick[1] = lead_q ? pick_alone[1] : follow[1];

  // outputs of the pick
  always_comb begin
    for (int p = 0; p < BK_PIPES; p++) begin
      window_t booked;
      pick_valid[p] = |pick[p];
      pick_op[p] = '0;
      booked = '0;
      for (int i = 0; i < CANDIDATES; i++) begin
        if (pick[p][i]) begin
          pick_op[p] = pick_op[p] | cand_op[p][i];
          booked = booked | window_q[p][i];
        end
      end
      book[p] = foot_of_window(booked);
      snp_grant[p] = pick[p][C_SNP];
      cap_grant[p] = pick[p][C_CAP];
      mnt_grant[p] = pick[p][C_MNT];
      flp_grant[p] = pick[p][C_FLP];
      rep_grant[p] = pick[p][C_REP+:BK_PORTS];
      head_pop[p] = pick[p][C_NEW+:BK_PORTS];
    end
  end

  // Tag RAM and bias table read, on nets of their own so that the macro pins do not load pick_op. The enable
  // needs only a live candidate. The set is formed in copies from different registers, the candidates' check
  // registers and their ops, which synthesis cannot merge, and each copy drives a share of the macros. The
  // bias table line takes its low bits from the check registers too.
  always_comb begin
    for (int p = 0; p < BK_PIPES; p++) begin
      lookup_enable[p] = |(cand_valid[p] & checked_q[p]);
      lookup_set[p] = '0;
      bias_line[p] = '0;
      for (int i = 0; i < CANDIDATES; i++) begin
        for (int copy = 0; copy < BK_TAG_READ_COPIES; copy++) begin
          logic [BK_SET_W-1:0] set;
          set = (copy % 2 == 0) ? line_q[p][i][BK_SET_W-1:0] : cand_op[p][i].line[BK_SET_W-1:0];
          if (pick[p][i]) lookup_set[p][copy] = lookup_set[p][copy] | set;
        end
        if (pick[p][i]) begin
          bias_line[p] = bias_line[p] | {cand_op[p][i].line[BK_LINE_W-1:HAZARD_LINE_W], line_q[p][i]};
        end
      end
    end
  end

  // credit taken
  always_comb begin
    for (int q = 0; q < BK_PORTS; q++) begin
      credit_take[q] = '0;
      for (int p = 0; p < BK_PIPES; p++) begin
        logic [2:0] beats;
        beats = (pick[p][C_REP+q] ? beats_q[p][C_REP+q] : 3'd0) | (pick[p][C_NEW+q] ? beats_q[p][C_NEW+q] : 3'd0);
        credit_take[q] = credit_take[q] + CREDIT_W'(beats);
      end
    end
  end

  // state updates
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < BK_PIPES; p++) begin
        pick_q[p] <= '0;
        rep_pointer_q[p] <= '0;
        rep_order_q[p] <= order_from(2'd0);
        new_order_q[p] <= order_from(2'd0);
        mnt_wait_q[p] <= '0;
        new_wait_q[p] <= '0;
        mnt_promoted_q[p] <= 1'b0;
        new_promoted_q[p] <= 1'b0;
        for (int q = 0; q < BK_PORTS; q++) begin
          inflight[p][q] <= '0;
        end
      end
      booked_q <= '0;
      picked_valid <= '0;
      for (int q = 0; q < BK_PORTS; q++) begin
        back_q[q] <= CREDIT_BACKS'(1);
        outcome_pair_q[q] <= OUTCOME_PAIRS'(1);
      end
      flip_turn_q <= '0;
      lead_q <= 1'b0;
    end else begin
      window_t booked;
      lead_q <= !lead_q;
      booked = '0;
      for (int p = 0; p < BK_PIPES; p++) begin
        pick_q[p] <= pick[p];
        for (int r = 0; r < RESOURCES; r++) begin
          booked[r] = booked[r] | book[p][r][WINDOW:1];
        end

        for (int q = 0; q < BK_PORTS; q++) begin
          inflight[p][q] <= {inflight[p][q][INFLIGHT-2:0], pick[p][C_NEW+q]};
        end

        for (int q = 0; q < BK_PORTS; q++) begin
          if (pick[p][C_REP+q]) begin
            rep_pointer_q[p] <= 2'(q + 1);
            rep_order_q[p]   <= order_from(2'(q + 1));
          end
          if (pick[p][C_NEW+q]) begin
            new_order_q[p] <= order_from(2'(q + 1));
          end
        end

        if (pick[p][C_MNT] || pick[p][C_FLP]) begin
          flip_turn_q[p] <= pick[p][C_MNT];
        end

        if ((mnt_valid[p] || flp_valid[p]) && !(pick[p][C_MNT] || pick[p][C_FLP])) begin
          if (32'(mnt_wait_q[p]) < MNT_SHARE - 1) mnt_wait_q[p] <= mnt_wait_q[p] + 3'd1;
          mnt_promoted_q[p] <= 32'(mnt_wait_q[p]) + 1 >= MNT_SHARE - 1;
        end else begin
          mnt_wait_q[p] <= '0;
          mnt_promoted_q[p] <= 1'b0;
        end

        // Only a cycle in which a new request could have been picked counts towards its share. Counting
        // the cycles in which the tracker holds the heads back would promote them over the replays held
        // by the same store at every release, and a port that streams stores to a line would starve them.
        if ((|head_valid[p]) && !(|pick[p][C_NEW+:BK_PORTS])) begin
          if (|cand_ok[p][C_NEW+:BK_PORTS]) begin
            if (32'(new_wait_q[p]) < NEW_SHARE - 1) new_wait_q[p] <= new_wait_q[p] + 2'd1;
            new_promoted_q[p] <= 32'(new_wait_q[p]) + 1 >= NEW_SHARE - 1;
          end
        end else begin
          new_wait_q[p] <= '0;
          new_promoted_q[p] <= 1'b0;
        end
      end
      booked_q <= booked;
      picked_valid <= pick_valid;
      for (int q = 0; q < BK_PORTS; q++) begin
        back_q[q] <= CREDIT_BACKS'(1) << credit_back[q];
        outcome_pair_q[q] <= outcome_pair[q];
      end
    end
  end

  assign replay_pointer = rep_pointer_q;

  // previous picks
  always_ff @(posedge clk) begin
    picked_op <= pick_op;
  end

`ifndef SYNTHESIS
  a_pick0_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pick[0]));
  a_pick1_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pick[1]));
  a_pick0_ok :
  assert property (@(posedge clk) disable iff (!rst_n)~|(pick[0] & ~cand_ok[0]));
  a_pick1_ok :
  assert property (@(posedge clk) disable iff (!rst_n)~|(pick[1] & ~cand_ok[1]));
  for (genvar p = 0; p < BK_PIPES; p++) begin : g_shares
    a_mnt_promoted :
    assert property (@(posedge clk) disable iff (!rst_n) mnt_promoted_q[p] == (32'(mnt_wait_q[p]) >= MNT_SHARE - 1));
    a_new_promoted :
    assert property (@(posedge clk) disable iff (!rst_n) new_promoted_q[p] == (32'(new_wait_q[p]) >= NEW_SHARE - 1));
    a_rep_order :
    assert property (@(posedge clk) disable iff (!rst_n) rep_order_q[p] == order_from(rep_pointer_q[p]));
  end
  // a due snoop claim is booked by its snoop, so a refused snoop claims once
  a_snoop_claim_booked :
  assert property (@(posedge clk) disable iff (!rst_n)
    (claim_due[0] && cand_valid[0][C_SNP] |-> pick[0][C_SNP]) and
    (claim_due[1] && cand_valid[1][C_SNP] |-> pick[1][C_SNP]));
  // the tracker never refuses a claimed read replay when its claim falls due
  for (genvar p = 0; p < BK_PIPES; p++) begin : g_replay_due
    for (genvar q = 0; q < BK_PORTS; q++) begin : g_port
      a_claimed_replay_clear :
      assert property (@(posedge clk) disable iff (!rst_n)
        due_other[p] && holder_hot_q[p][C_REP+q] && cand_valid[p][C_REP+q] && checked_q[p][C_REP+q] &&
        !rmw(cand_op[p][C_REP+q].kind, cand_op[p][C_REP+q].eng_op)
        |-> clear_q[p][C_REP+q] && !(|(behind_q[p][C_REP+q] & pick_q[p])));
    end
  end
  a_lookup :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pick_valid[0] |-> lookup_enable[0] && lookup_set[0] == {BK_TAG_READ_COPIES{pick_op[0].line[BK_SET_W-1:0]}}) and
    (pick_valid[1] |-> lookup_enable[1] && lookup_set[1] == {BK_TAG_READ_COPIES{pick_op[1].line[BK_SET_W-1:0]}}));
  for (genvar q = 0; q < BK_PORTS; q++) begin : g_outcome
    a_outcome_pair :
    assert property (@(posedge clk) disable iff (!rst_n) outcome_pair_q[q] == outcome_pair_of(pick_q, q));
  end
  a_bias_line :
  assert property (@(posedge clk) disable iff (!rst_n)
    (bias_line[0] == pick_op[0].line) && (bias_line[1] == pick_op[1].line));
  for (genvar p = 0; p < BK_PIPES; p++) begin : g_held
    for (genvar i = 0; i < C_NEW; i++) begin : g_candidate
      a_held_until_granted :
      assert property (@(posedge clk) disable iff (!rst_n) checked_q[p][i] |-> cand_valid[p][i]);
    end
  end
  a_pick_line_pipe :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pick_valid[0] |-> !pick_op[0].line[0]) and (pick_valid[1] |-> pick_op[1].line[0]));
  for (genvar p = 0; p < BK_PIPES; p++) begin : g_checked
    for (genvar i = 0; i < CANDIDATES; i++) begin : g_candidate
      a_checked_window :
      assert property (@(posedge clk) disable iff (!rst_n)
        cand_valid[p][i] && checked_q[p][i] |->
          window_q[p][i] == window_of(
          i, cand_op[p][i].kind, cand_op[p][i].eng_op, cand_op[p][i].mask
      ));
      a_checked_beats :
      assert property (@(posedge clk) disable iff (!rst_n)
        cand_valid[p][i] && checked_q[p][i] |->
          (mask_q[p][i] == cand_op[p][i].mask) &&
          (line_q[p][i] == cand_op[p][i].line[HAZARD_LINE_W-1:0]));
    end
  end
`endif

endmodule
