module bk_port_arb
  import bk_pkg::*;
#(
    parameter int unsigned HORIZON = 2 * BK_HORIZON,
    parameter int unsigned RESOURCES = 12,
    parameter int unsigned CLAIMS = 4,
    parameter int unsigned HOLDER_W = 3,
    parameter int unsigned DELAY_W = 5,
    parameter int unsigned CREDIT_W = 5
) (
    input logic clk,
    input logic rst_n,

    // candidates of the other classes
    input  logic        [BK_PIPES-1:0] snp_valid,
    input  bk_pipe_op_t                snp_op   [BK_PIPES],
    output logic        [BK_PIPES-1:0] snp_grant,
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

    // queue heads of the engine ports
    input  logic        [BK_PORTS-1:0] head_valid[BK_PIPES],
    input  bk_pipe_op_t                head_op   [BK_PIPES][BK_PORTS],
    output logic        [BK_PORTS-1:0] head_pop  [BK_PIPES],

    // picks
    output logic        [BK_PIPES-1:0] pick_valid,
    output bk_pipe_op_t                pick_op   [BK_PIPES],

    // response credit
    input  logic [CREDIT_W-1:0] credit     [BK_PORTS],
    input  logic [BK_PORTS-1:0] fill_take,
    output logic [CREDIT_W-1:0] credit_take[BK_PORTS],

    // reservation table
    input logic [RESOURCES-1:0][HORIZON-1:0] busy,
    input logic [RESOURCES-1:0][HORIZON-1:0] fill_offer,
    input logic [CLAIMS-1:0] claim_valid,
    input logic [CLAIMS-1:0][HOLDER_W-1:0] claim_holder,
    input logic [CLAIMS-1:0] claim_due,
    input logic [CLAIMS-1:0][RESOURCES-1:0][HORIZON-1:0] claim_foot,
    output logic [BK_PIPES-1:0] book_valid,
    output logic [BK_PIPES-1:0][RESOURCES-1:0][HORIZON-1:0] book,
    output logic claim_set,
    output logic [$clog2(CLAIMS)-1:0] claim_set_index,
    output logic [HOLDER_W-1:0] claim_set_holder,
    output logic [DELAY_W-1:0] claim_set_delay,
    output logic [RESOURCES-1:0][HORIZON-1:0] claim_set_foot,
    output logic [CLAIMS-1:0] claim_clear
);

  // candidate slots of one pipe
  localparam int unsigned CANDIDATES = 12;
  localparam int unsigned C_SNP = 0;
  localparam int unsigned C_CAP = 1;
  localparam int unsigned C_REP = 2;
  localparam int unsigned C_MNT = 6;
  localparam int unsigned C_FLP = 7;
  localparam int unsigned C_NEW = 8;
  localparam int unsigned VARIANTS = CANDIDATES + 1;

  localparam int unsigned RET_BASE = BK_SECTORS;
  localparam int unsigned SDB_BASE = BK_SECTORS + BK_PORTS;

  // a claim lands past every slot that a pick of the same cycle can book
  localparam int unsigned CLAIM_MIN = 8;
  localparam int unsigned CLAIM_MAX = 15;

  localparam int unsigned TRACK = BK_BANK_OFS + BK_RMW_LAT + BK_SECTORS - 2;
  localparam int unsigned WINDOW = BK_BANK_OFS + BK_RMW_LAT + BK_SECTORS;
  localparam int unsigned HAZARD_LINE_W = 16;
  localparam int unsigned INFLIGHT = 4;
  localparam int unsigned MNT_SHARE = 8;
  localparam int unsigned NEW_SHARE = 4;

  typedef logic [RESOURCES-1:0][HORIZON-1:0] foot_t;
  typedef logic [CANDIDATES-1:0] cand_mask_t;

  function automatic logic returns(input bk_kind_e kind);
    return (kind == BK_KIND_REQ) || (kind == BK_KIND_PRIMARY);
  endfunction

  function automatic logic rmw(input bk_kind_e kind, input bk_eng_op_e eng_op);
    return returns(kind) && (eng_op != BK_OP_READ);
  endfunction

  function automatic logic reads_bank(input bk_kind_e kind);
    return (kind != BK_KIND_MAINT) && (kind != BK_KIND_FLIP);
  endfunction

  function automatic logic [CREDIT_W-1:0] beats_of(input bk_kind_e kind, input logic [BK_SECTORS-1:0] mask);
    return returns(kind) ? CREDIT_W'(bk_popcount4(mask)) : '0;
  endfunction

  // every slot an operation books, counted from its arbitration cycle
  function automatic foot_t foot_of(input bk_kind_e kind, input bk_eng_op_e eng_op, input logic [1:0] port,
                                    input logic [BK_SECTORS-1:0] mask);
    foot_t foot;
    logic [1:0] rank;
    foot = '0;
    if (reads_bank(kind)) begin
      for (int s = 0; s < BK_SECTORS; s++) begin
        rank = bk_sector_rank(mask, 2'(s));
        if (mask[s]) begin
          foot[s][BK_BANK_OFS+32'(rank)] = 1'b1;
          if (returns(kind)) begin
            foot[RET_BASE+32'(port)][BK_RET_OFS+32'(rank)] = 1'b1;
          end
          if (rmw(kind, eng_op)) begin
            foot[s][BK_BANK_OFS+BK_RMW_LAT+32'(rank)] = 1'b1;
            foot[SDB_BASE+32'(port)][BK_BANK_OFS+32'(rank)] = 1'b1;
          end
        end
      end
    end
    return foot;
  endfunction

  function automatic foot_t foot_shift(input foot_t foot, input int unsigned delay);
    foot_t shifted;
    for (int r = 0; r < RESOURCES; r++) begin
      shifted[r] = foot[r] << delay;
    end
    return shifted;
  endfunction

  function automatic logic [BK_PORTS-1:0] round_robin(input logic [BK_PORTS-1:0] req,
                                                      input logic [1:0] pointer);
    logic [BK_PORTS-1:0] grant;
    logic found;
    logic [1:0] index;
    grant = '0;
    found = 1'b0;
    for (int i = 0; i < BK_PORTS; i++) begin
      index = pointer + 2'(i);
      if (req[index] && !found) begin
        grant[index] = 1'b1;
        found = 1'b1;
      end
    end
    return grant;
  endfunction

  function automatic cand_mask_t pick_fn(input cand_mask_t ok, input logic due_snoop, input logic due_other,
                                         input logic [HOLDER_W-1:0] holder, input logic mnt_promoted,
                                         input logic new_promoted, input logic [1:0] rep_pointer,
                                         input logic [1:0] new_pointer, input logic flip_turn);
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
    end else if (due_other && ok[{1'b0, holder}]) begin
      sel[{1'b0, holder}] = 1'b1;
    end else if (ok[C_SNP]) begin
      sel[C_SNP] = 1'b1;
    end else if (ok[C_CAP]) begin
      sel[C_CAP] = 1'b1;
    end else if (mnt_promoted && (|mnt_sel)) begin
      sel[C_FLP:C_MNT] = mnt_sel;
    end else if (new_promoted && (|ok[C_NEW+:BK_PORTS])) begin
      sel[C_NEW+:BK_PORTS] = round_robin(ok[C_NEW+:BK_PORTS], new_pointer);
    end else if (|ok[C_REP+:BK_PORTS]) begin
      sel[C_REP+:BK_PORTS] = round_robin(ok[C_REP+:BK_PORTS], rep_pointer);
    end else if (|mnt_sel) begin
      sel[C_FLP:C_MNT] = mnt_sel;
    end else if (|ok[C_NEW+:BK_PORTS]) begin
      sel[C_NEW+:BK_PORTS] = round_robin(ok[C_NEW+:BK_PORTS], new_pointer);
    end
    return sel;
  endfunction

  typedef struct packed {
    logic valid;
    logic [HAZARD_LINE_W-1:0] line;
    logic [BK_SECTORS-1:0] hazard;
    logic [BK_SECTORS-1:0][1:0] rank;
  } rmw_entry_t;

  // state
  rmw_entry_t [TRACK-1:0] rmw_q[BK_PIPES];
  logic [INFLIGHT-1:0] inflight_q[BK_PIPES][BK_PORTS];
  logic [1:0] rep_pointer_q[BK_PIPES];
  logic [1:0] new_pointer_q[BK_PIPES];
  logic [BK_PIPES-1:0] flip_turn_q;
  logic [2:0] mnt_wait_q[BK_PIPES];
  logic [1:0] new_wait_q[BK_PIPES];
  logic claim_turn_q;

  // candidates
  logic [CANDIDATES-1:0] cand_valid[BK_PIPES];
  bk_pipe_op_t cand_op[BK_PIPES][CANDIDATES];
  foot_t cand_foot[BK_PIPES][CANDIDATES];
  logic [CREDIT_W-1:0] cand_beats[BK_PIPES][CANDIDATES];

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
      for (int i = 0; i < CANDIDATES; i++) begin
        cand_foot[p][i] =
            foot_of(cand_op[p][i].kind, cand_op[p][i].eng_op, cand_op[p][i].port, cand_op[p][i].mask);
        cand_beats[p][i] = beats_of(cand_op[p][i].kind, cand_op[p][i].mask);
      end
    end
  end

  // slots each candidate may not book, within the reach of a pick
  typedef logic [RESOURCES-1:0][WINDOW-1:0] window_t;
  window_t claimed_all_q;
  window_t claimed_except_q[CLAIMS];
  window_t blocked[BK_PIPES][CANDIDATES];
  logic [CANDIDATES-1:0] holder_hot_q[BK_PIPES];
  always_comb begin
    for (int p = 0; p < BK_PIPES; p++) begin
      for (int i = 0; i < CANDIDATES; i++) begin
        window_t claimed;
        // claims 0 and 1 belong to the snoops of pipes 0 and 1, claims 2 and 3 to the others
        if (i == C_SNP) begin
          claimed = claimed_except_q[p];
        end else if ((i < C_NEW) && holder_hot_q[p][i]) begin
          claimed = claimed_except_q[2+p];
        end else begin
          claimed = claimed_all_q;
        end
        for (int r = 0; r < RESOURCES; r++) begin
          blocked[p][i][r] = busy[r][WINDOW-1:0] | claimed[r];
        end
      end
    end
  end

  // per-candidate checks
  logic [CANDIDATES-1:0] slot_free[BK_PIPES];
  logic [CANDIDATES-1:0] credit_ok[BK_PIPES];
  logic [CANDIDATES-1:0] hazard_ok[BK_PIPES];
  logic [CANDIDATES-1:0] other_ok[BK_PIPES];
  logic [CANDIDATES-1:0] cand_ok[BK_PIPES];
  logic [CANDIDATES-1:0] refused[BK_PIPES];
  logic [BK_PORTS-1:0] replay_claimed;

  always_comb begin
    replay_claimed = '0;
    for (int c = 2; c < CLAIMS; c++) begin
      for (int q = 0; q < BK_PORTS; q++) begin
        if (claim_valid[c] && (32'(claim_holder[c]) == C_REP + q)) replay_claimed[q] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < BK_PIPES; p++) begin
      for (int i = 0; i < CANDIDATES; i++) begin
        logic [2:0] pending;
        // the offered fill and its credit arrive late, so they only gate the result
        slot_free[p][i] = 1'b1;
        for (int r = 0; r < RESOURCES; r++) begin
          if (|(cand_foot[p][i][r][WINDOW-1:0] & blocked[p][i][r])) slot_free[p][i] = 1'b0;
          if (|(cand_foot[p][i][r][WINDOW-1:0] & fill_offer[r][WINDOW-1:0])) slot_free[p][i] = 1'b0;
        end
        credit_ok[p][i] = !returns(cand_op[p][i].kind) ||
            ((credit[cand_op[p][i].port] >= cand_beats[p][i]) &&
             !(fill_take[cand_op[p][i].port] && (credit[cand_op[p][i].port] == cand_beats[p][i])));

        // no read of a sector whose read-modify-write has not written yet
        hazard_ok[p][i] = 1'b1;
        if (reads_bank(cand_op[p][i].kind)) begin
          for (int a = 0; a < TRACK; a++) begin
            if (rmw_q[p][a].valid && (rmw_q[p][a].line == cand_op[p][i].line[HAZARD_LINE_W-1:0]) &&
                (|(rmw_q[p][a].hazard & cand_op[p][i].mask))) begin
              hazard_ok[p][i] = 1'b0;
            end
          end
        end

        // stores stand back while a snoop or capture of their sectors waits
        if ((i > C_CAP) && rmw(
                cand_op[p][i].kind, cand_op[p][i].eng_op
            ) && snp_valid[p] && (snp_op[p].line[HAZARD_LINE_W-1:0] == cand_op[p][i].line[HAZARD_LINE_W-1:0])
                && (|(snp_op[p].mask & cand_op[p][i].mask))) begin
          hazard_ok[p][i] = 1'b0;
        end
        if ((i > C_CAP) && rmw(
                cand_op[p][i].kind, cand_op[p][i].eng_op
            ) && cap_valid[p] && (cap_op[p].line[HAZARD_LINE_W-1:0] == cand_op[p][i].line[HAZARD_LINE_W-1:0])
                && (|(cap_op[p].mask & cand_op[p][i].mask))) begin
          hazard_ok[p][i] = 1'b0;
        end

        other_ok[p][i] = 1'b1;
        if (i >= C_NEW) begin
          pending = 3'(inflight_q[p][i-C_NEW][0]) + 3'(inflight_q[p][i-C_NEW][1]) +
              3'(inflight_q[p][i-C_NEW][2]) + 3'(inflight_q[p][i-C_NEW][3]);
          other_ok[p][i] = (wait_free[p][i-C_NEW] > (BK_WAIT_W + 1)'(pending)) && !replay_claimed[i-C_NEW];
        end

        cand_ok[p][i] = cand_valid[p][i] && slot_free[p][i] && credit_ok[p][i] && hazard_ok[p][i] &&
            other_ok[p][i];
        refused[p][i] = cand_valid[p][i] && !slot_free[p][i] && credit_ok[p][i] && hazard_ok[p][i];
      end
    end
  end

  // due claims
  logic [BK_PIPES-1:0] due_snoop;
  logic [BK_PIPES-1:0] due_other;
  logic [HOLDER_W-1:0] due_holder[BK_PIPES];
  logic [BK_PIPES-1:0] mnt_promoted;
  logic [BK_PIPES-1:0] new_promoted;

  always_comb begin
    for (int p = 0; p < BK_PIPES; p++) begin
      due_snoop[p] = claim_due[p];
      due_other[p] = claim_due[2+p];
      due_holder[p] = claim_holder[2+p];
      mnt_promoted[p] = 32'(mnt_wait_q[p]) >= MNT_SHARE - 1;
      new_promoted[p] = 32'(new_wait_q[p]) >= NEW_SHARE - 1;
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
        rep_pointer_q[p],
        new_pointer_q[p],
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
        logic [CREDIT_W:0] pair_beats;
        conflict[v][j] = |(cand_foot[0][v] & cand_foot[1][j]);
        pair_beats = (CREDIT_W + 1)'(cand_beats[0][v]) + (CREDIT_W + 1)'(cand_beats[1][j]);
        if (returns(
                cand_op[0][v].kind
            ) && returns(
                cand_op[1][j].kind
            ) && (cand_op[0][v].port == cand_op[1][j].port) &&
                (((CREDIT_W + 1)'(credit[cand_op[0][v].port]) < pair_beats) ||
                 (fill_take[cand_op[0][v].port] &&
                  ((CREDIT_W + 1)'(credit[cand_op[0][v].port]) == pair_beats)))) begin
          conflict[v][j] = 1'b1;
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
          rep_pointer_q[p],
          new_pointer_q[p],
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
  logic lead_q;
  cand_mask_t pick[BK_PIPES];
  assign pick[0] = lead_q ? follow[0] : pick_alone[0];
  assign pick[1] = lead_q ? pick_alone[1] : follow[1];

  // outputs of the pick
  always_comb begin
    for (int p = 0; p < BK_PIPES; p++) begin
      pick_valid[p] = |pick[p];
      pick_op[p] = '0;
      book[p] = '0;
      for (int i = 0; i < CANDIDATES; i++) begin
        if (pick[p][i]) begin
          pick_op[p] = pick_op[p] | cand_op[p][i];
          book[p] = book[p] | cand_foot[p][i];
        end
      end
      snp_grant[p] = pick[p][C_SNP];
      cap_grant[p] = pick[p][C_CAP];
      mnt_grant[p] = pick[p][C_MNT];
      flp_grant[p] = pick[p][C_FLP];
      rep_grant[p] = pick[p][C_REP+:BK_PORTS];
      head_pop[p]  = pick[p][C_NEW+:BK_PORTS];
    end
    book_valid = pick_valid;
  end

  // credit taken, selected by the one-hot picks from beat counts prepared per candidate
  logic [CREDIT_W-1:0] pipe_take[BK_PIPES][BK_PORTS];
  always_comb begin
    for (int p = 0; p < BK_PIPES; p++) begin
      for (int q = 0; q < BK_PORTS; q++) begin
        pipe_take[p][q] = '0;
        for (int i = 0; i < CANDIDATES; i++) begin
          if (pick[p][i] && (32'(cand_op[p][i].port) == q)) begin
            pipe_take[p][q] = pipe_take[p][q] | cand_beats[p][i];
          end
        end
      end
    end
    for (int q = 0; q < BK_PORTS; q++) begin
      credit_take[q] = pipe_take[0][q] + pipe_take[1][q];
    end
  end

  // claims: one new claim a cycle
  logic [BK_PIPES-1:0] snoop_claimer;
  logic [BK_PIPES-1:0] other_claimer;
  logic [HOLDER_W-1:0] other_index[BK_PIPES];
  logic [1:0] claim_found;

  always_comb begin
    for (int p = 0; p < BK_PIPES; p++) begin
      logic [BK_PORTS-1:0] rep_refused;
      logic [BK_PORTS-1:0] rep_first;
      snoop_claimer[p] = refused[p][C_SNP] && !claim_valid[p];
      other_claimer[p] = 1'b0;
      other_index[p] = '0;
      rep_refused = refused[p][C_REP+:BK_PORTS];
      rep_first = round_robin(rep_refused, rep_pointer_q[p]);
      if (!claim_valid[2+p]) begin
        if (refused[p][C_CAP]) begin
          other_claimer[p] = 1'b1;
          other_index[p]   = HOLDER_W'(C_CAP);
        end else if (|rep_refused) begin
          other_claimer[p] = 1'b1;
          for (int q = 0; q < BK_PORTS; q++) begin
            if (rep_first[q]) other_index[p] = HOLDER_W'(C_REP + q);
          end
        end else if (refused[p][C_MNT]) begin
          other_claimer[p] = 1'b1;
          other_index[p]   = HOLDER_W'(C_MNT);
        end else if (refused[p][C_FLP]) begin
          other_claimer[p] = 1'b1;
          other_index[p]   = HOLDER_W'(C_FLP);
        end
      end
    end
  end

  // a claimer is chosen in one cycle and its start searched in the next, to keep the search off the
  // candidate checks; a claimer picked meanwhile places no claim
  logic [CLAIMS-1:0] want;
  logic stage_valid_q;
  logic [1:0] stage_index_q;
  logic [HOLDER_W-1:0] stage_holder_q;
  foot_t stage_foot_q;

  always_comb begin
    want = {other_claimer[1], other_claimer[0], snoop_claimer[1], snoop_claimer[0]};
    if (stage_valid_q) want[stage_index_q] = 1'b0;
    claim_found = '0;
    if (want[0]) begin
      claim_found = 2'd0;
    end else if (want[1]) begin
      claim_found = 2'd1;
    end else if (want[2] && (!want[3] || !claim_turn_q)) begin
      claim_found = 2'd2;
    end else if (want[3]) begin
      claim_found = 2'd3;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q  <= 1'b0;
      stage_index_q  <= '0;
      stage_holder_q <= '0;
    end else begin
      stage_valid_q  <= |want;
      stage_index_q  <= claim_found;
      stage_holder_q <= (claim_found < 2) ? HOLDER_W'(C_SNP) : other_index[claim_found[0]];
    end
  end

  always_ff @(posedge clk) begin
    if (|want) begin
      stage_foot_q <= (claim_found < 2) ? cand_foot[claim_found[0]][C_SNP] :
          cand_foot[claim_found[0]][{1'b0, other_index[claim_found[0]]}];
    end
  end

  // earliest free start; a snoop overrides the claims of other classes only when no start avoids them
  logic stage_pipe;
  logic stage_live;
  logic found_all;
  logic found_snoops;
  logic [DELAY_W-1:0] delay_all;
  logic [DELAY_W-1:0] delay_snoops;
  foot_t avoid_all;
  foot_t avoid_snoops;

  assign stage_pipe = stage_index_q[0];
  logic claim_offer;
  assign stage_live = stage_valid_q && !claim_valid[stage_index_q] &&
      cand_valid[stage_pipe][{1'b0, stage_holder_q}];

  always_comb begin
    avoid_snoops = busy | fill_offer;
    for (int o = 0; o < 2; o++) begin
      if (claim_valid[o]) avoid_snoops = avoid_snoops | claim_foot[o];
    end
    avoid_all = avoid_snoops;
    for (int o = 2; o < CLAIMS; o++) begin
      if (claim_valid[o]) avoid_all = avoid_all | claim_foot[o];
    end
    found_all = 1'b0;
    found_snoops = 1'b0;
    delay_all = '0;
    delay_snoops = '0;
    for (int d = CLAIM_MAX; d >= CLAIM_MIN; d--) begin
      if (~|(foot_shift(stage_foot_q, d) & avoid_all)) begin
        found_all = 1'b1;
        delay_all = DELAY_W'(d);
      end
      if (~|(foot_shift(stage_foot_q, d) & avoid_snoops)) begin
        found_snoops = 1'b1;
        delay_snoops = DELAY_W'(d);
      end
    end
    if (stage_index_q >= 2 || found_all) begin
      claim_offer = stage_live && found_all;
      claim_set_delay = delay_all;
    end else begin
      claim_offer = stage_live && found_snoops;
      claim_set_delay = delay_snoops;
    end
    claim_set = claim_offer && !pick[stage_pipe][{1'b0, stage_holder_q}];
    claim_set_index = stage_index_q;
    claim_set_holder = stage_holder_q;
    claim_set_foot = foot_shift(stage_foot_q, 32'(claim_set_delay));
  end

  // a claim ends early when its holder goes or leaves
  always_comb begin
    for (int c = 0; c < CLAIMS; c++) begin
      logic pipe;
      logic [HOLDER_W-1:0] holder;
      pipe = 1'(c % 2);
      holder = (c < 2) ? HOLDER_W'(C_SNP) : claim_holder[c];
      claim_clear[c] = claim_valid[c] && (pick[pipe][{1'b0, holder}] || !cand_valid[pipe][{1'b0, holder}]);
    end
  end

  // the new tracker entry, prepared per candidate and selected by the one-hot pick
  rmw_entry_t rmw_entry[BK_PIPES];
  always_comb begin
    for (int p = 0; p < BK_PIPES; p++) begin
      rmw_entry[p] = '0;
      for (int i = 0; i < CANDIDATES; i++) begin
        rmw_entry_t entry;
        entry.valid  = rmw(cand_op[p][i].kind, cand_op[p][i].eng_op);
        entry.line   = cand_op[p][i].line[HAZARD_LINE_W-1:0];
        entry.hazard = cand_op[p][i].mask;
        for (int s = 0; s < BK_SECTORS; s++) begin
          entry.rank[s] = bk_sector_rank(cand_op[p][i].mask, 2'(s));
        end
        if (pick[p][i]) rmw_entry[p] = rmw_entry[p] | entry;
      end
    end
  end

  // holders of the claims of the other classes, decoded a cycle early in step with the scheduler
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < BK_PIPES; p++) begin
        holder_hot_q[p] <= CANDIDATES'(1);
      end
    end else begin
      for (int p = 0; p < BK_PIPES; p++) begin
        if (!claim_valid[2+p] && (32'(claim_set_index) == 2 + p)) begin
          holder_hot_q[p] <= CANDIDATES'(1) << claim_set_holder;
        end
      end
    end
  end

  // Claimed slots of the next cycle are formed here for the candidate checks. A claim is kept or placed
  // unless its holder is picked now, and that late pick only gates the last OR.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claimed_all_q <= '0;
      for (int c = 0; c < CLAIMS; c++) begin
        claimed_except_q[c] <= '0;
      end
    end else begin
      window_t gated[CLAIMS];
      logic [CLAIMS-1:0] drop;
      window_t all;
      for (int c = 0; c < CLAIMS; c++) begin
        logic pipe;
        logic [HOLDER_W-1:0] holder;
        logic offer;
        pipe  = 1'(c % 2);
        offer = claim_offer && (32'(claim_set_index) == c);
        if (claim_valid[c]) begin
          holder = (c < 2) ? HOLDER_W'(C_SNP) : claim_holder[c];
          for (int r = 0; r < RESOURCES; r++) begin
            gated[c][r] = claim_foot[c][r][WINDOW:1];
          end
          if (claim_due[c] || !cand_valid[pipe][{1'b0, holder}]) gated[c] = '0;
        end else begin
          holder = claim_set_holder;
          for (int r = 0; r < RESOURCES; r++) begin
            gated[c][r] = claim_set_foot[r][WINDOW:1];
          end
          if (!offer) gated[c] = '0;
        end
        drop[c] = pick[pipe][{1'b0, holder}];
      end
      all = '0;
      for (int c = 0; c < CLAIMS; c++) begin
        if (!drop[c]) all = all | gated[c];
      end
      claimed_all_q <= all;
      for (int x = 0; x < CLAIMS; x++) begin
        window_t except;
        except = '0;
        for (int c = 0; c < CLAIMS; c++) begin
          if ((c != x) && !drop[c]) except = except | gated[c];
        end
        claimed_except_q[x] <= except;
      end
    end
  end

  // state updates
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < BK_PIPES; p++) begin
        rmw_q[p] <= '0;
        rep_pointer_q[p] <= '0;
        new_pointer_q[p] <= '0;
        mnt_wait_q[p] <= '0;
        new_wait_q[p] <= '0;
        for (int q = 0; q < BK_PORTS; q++) begin
          inflight_q[p][q] <= '0;
        end
      end
      flip_turn_q <= '0;
      claim_turn_q <= 1'b0;
      lead_q <= 1'b0;
    end else begin
      lead_q <= !lead_q;
      for (int p = 0; p < BK_PIPES; p++) begin
        // read-modify-write tracker
        for (int a = TRACK - 1; a > 0; a--) begin
          rmw_q[p][a] <= rmw_q[p][a-1];
          for (int s = 0; s < BK_SECTORS; s++) begin
            if (BK_BANK_OFS + BK_RMW_LAT + 32'(rmw_q[p][a-1].rank[s]) <= a + 1) begin
              rmw_q[p][a].hazard[s] <= 1'b0;
            end
          end
        end
        rmw_q[p][0] <= rmw_entry[p];

        for (int q = 0; q < BK_PORTS; q++) begin
          inflight_q[p][q] <= {inflight_q[p][q][INFLIGHT-2:0], pick[p][C_NEW+q]};
        end

        for (int q = 0; q < BK_PORTS; q++) begin
          if (pick[p][C_REP+q]) rep_pointer_q[p] <= 2'(q + 1);
          if (pick[p][C_NEW+q]) new_pointer_q[p] <= 2'(q + 1);
        end

        if (pick[p][C_MNT] || pick[p][C_FLP]) begin
          flip_turn_q[p] <= pick[p][C_MNT];
        end

        if ((mnt_valid[p] || flp_valid[p]) && !(pick[p][C_MNT] || pick[p][C_FLP])) begin
          if (32'(mnt_wait_q[p]) < MNT_SHARE - 1) mnt_wait_q[p] <= mnt_wait_q[p] + 3'd1;
        end else begin
          mnt_wait_q[p] <= '0;
        end

        if ((|head_valid[p]) && !(|pick[p][C_NEW+:BK_PORTS])) begin
          if (32'(new_wait_q[p]) < NEW_SHARE - 1) new_wait_q[p] <= new_wait_q[p] + 2'd1;
        end else begin
          new_wait_q[p] <= '0;
        end
      end

      if ((|want) && (claim_found >= 2)) begin
        claim_turn_q <= (claim_found == 2'd2);
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar p = 0; p < BK_PIPES; p++) begin : g_window_check
    for (genvar i = 0; i < CANDIDATES; i++) begin : g_candidate
      for (genvar r = 0; r < RESOURCES; r++) begin : g_resource
        a_foot_in_window :
        assert property (@(posedge clk) disable iff (!rst_n) cand_foot[p][i][r][HORIZON-1:WINDOW] == '0);
      end
    end
  end
  for (genvar q = 0; q < BK_PORTS; q++) begin : g_fill_credit
    a_fill_take_credit :
    assert property (@(posedge clk) disable iff (!rst_n) fill_take[q] |-> credit[q] != '0);
  end
  a_holder_decoded :
  assert property (@(posedge clk) disable iff (!rst_n)
    (holder_hot_q[0] == CANDIDATES'(1) << claim_holder[2]) &&
    (holder_hot_q[1] == CANDIDATES'(1) << claim_holder[3]));
  a_claim_on_free :
  assert property (@(posedge clk) disable iff (!rst_n) claim_set |-> !claim_valid[claim_set_index]);
  a_pick0_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pick[0]));
  a_pick1_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pick[1]));
  a_pick0_ok :
  assert property (@(posedge clk) disable iff (!rst_n)~|(pick[0] & ~cand_ok[0]));
  a_pick1_ok :
  assert property (@(posedge clk) disable iff (!rst_n)~|(pick[1] & ~cand_ok[1]));
  a_pick_line_pipe :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pick_valid[0] |-> !pick_op[0].line[0]) and (pick_valid[1] |-> pick_op[1].line[0]));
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
`endif

endmodule
