module bk_port_check
  import bk_pkg::*;
  import bk_port_pkg::*;
#(
    parameter int unsigned CREDIT_W = 5
) (
    input logic clk,
    input logic rst_n,

    // candidates of this cycle and their grants
    input logic        [BK_PIPES-1:0] snp_valid,
    input bk_pipe_op_t                snp_op   [BK_PIPES],
    input logic        [BK_PIPES-1:0] snp_grant,
    input logic      [BK_SECTORS-1:0] snp_hold,
    input logic        [BK_PIPES-1:0] cap_valid,
    input bk_pipe_op_t                cap_op   [BK_PIPES],
    input logic        [BK_PIPES-1:0] cap_grant,
    input logic        [BK_PORTS-1:0] rep_valid[BK_PIPES],
    input bk_pipe_op_t                rep_op   [BK_PIPES][BK_PORTS],
    input logic        [BK_PORTS-1:0] rep_grant[BK_PIPES],
    input logic        [BK_PIPES-1:0] mnt_valid,
    input bk_pipe_op_t                mnt_op   [BK_PIPES],
    input logic        [BK_PIPES-1:0] mnt_grant,
    input logic        [BK_PIPES-1:0] flp_valid,
    input bk_pipe_op_t                flp_op   [BK_PIPES],
    input logic        [BK_PIPES-1:0] flp_grant,

    // queue heads of this cycle, and of the next as they stay and after a pop
    input bk_pipe_op_t                head_op       [BK_PIPES][BK_PORTS],
    input bk_pipe_op_t                head_next_op  [BK_PIPES][BK_PORTS][HEAD_CASES],
    input logic        [         2:0] head_next_need[BK_PIPES][BK_PORTS][HEAD_CASES],
    input logic        [BK_PORTS-1:0] head_pop      [BK_PIPES],

    // state that the next cycle starts from, without the picks of this cycle
    input window_t                                       busy_ahead,
    input logic       [        CLAIMS-1:0]               claim_valid,
    input logic       [        CLAIMS-1:0]               claim_due,
    input logic       [        CLAIMS-1:0][HOLDER_W-1:0] claim_holder,
    input foot_t      [        CLAIMS-1:0]               claim_foot,
    input logic       [$clog2(CLAIMS)-1:0]               claim_set_index,
    input logic       [      HOLDER_W-1:0]               claim_set_holder,
    input logic                                          stage_valid,
    input logic       [$clog2(CLAIMS)-1:0]               stage_index,
    input logic       [      HOLDER_W-1:0]               stage_holder,
    input rmw_entry_t [         TRACK-1:1]               ahead           [BK_PIPES],
    input logic       [       BK_WAIT_W:0]               wait_free       [BK_PIPES][BK_PORTS],
    input logic       [      INFLIGHT-1:0]               inflight        [BK_PIPES][BK_PORTS],
    input logic       [      CREDIT_W-1:0]               credit          [BK_PORTS],
    input logic       [      BK_PORTS-1:0]               fill_ret_offer,

    // checks of the next cycle's candidates
    output cand_mask_t                      checked_q   [BK_PIPES],
    output cand_mask_t                      slot_q      [BK_PIPES],
    output cand_mask_t                      clear_q     [BK_PIPES],
    output window_t                         window_q    [BK_PIPES][CANDIDATES],
    output logic        [HAZARD_LINE_W-1:0] line_q      [BK_PIPES][CANDIDATES],
    output logic        [   BK_SECTORS-1:0] mask_q      [BK_PIPES][CANDIDATES],
    output logic        [              2:0] beats_q     [BK_PIPES][CANDIDATES],
    output cand_mask_t                      behind_q    [BK_PIPES][CANDIDATES],
    output credit_fit_t                     credit_q    [BK_PIPES][CANDIDATES],
    output logic                            pair_q      [BK_PORTS][         2][2],
    output logic        [              1:0] wait_q      [BK_PIPES][  BK_PORTS],
    output cand_mask_t                      holder_hot_q[BK_PIPES]
);

  localparam int unsigned ROOM_W = CREDIT_W + 2;

  typedef struct packed {
    logic slot;
    logic clear;
    window_t window;
    logic [HAZARD_LINE_W-1:0] line;
    logic [BK_SECTORS-1:0] mask;
    logic [2:0] beats;
    cand_mask_t behind;
  } check_t;

  // stores among this cycle's candidates, each of which adds a tracker entry when picked
  cand_mask_t store_now[BK_PIPES];
  logic [HAZARD_LINE_W-1:0] store_line[BK_PIPES][CANDIDATES];
  logic [BK_SECTORS-1:0] store_mask[BK_PIPES][CANDIDATES];

  always_comb begin
    for (int p = 0; p < BK_PIPES; p++) begin
      store_now[p] = '0;
      for (int j = 0; j < CANDIDATES; j++) begin
        store_line[p][j] = '0;
        store_mask[p][j] = '0;
      end
      for (int q = 0; q < BK_PORTS; q++) begin
        store_now[p][C_REP+q]  = rmw(rep_op[p][q].kind, rep_op[p][q].eng_op);
        store_line[p][C_REP+q] = rep_op[p][q].line[HAZARD_LINE_W-1:0];
        store_mask[p][C_REP+q] = rep_op[p][q].mask;
        store_now[p][C_NEW+q]  = rmw(head_op[p][q].kind, head_op[p][q].eng_op);
        store_line[p][C_NEW+q] = head_op[p][q].line[HAZARD_LINE_W-1:0];
        store_mask[p][C_NEW+q] = head_op[p][q].mask;
      end
    end
  end

  // A read that a store picked in this cycle would hide, found here rather than against the store's tracker
  // entry in the next cycle, so that the arbitration cycle only looks up the registered pick.
  function automatic cand_mask_t behind_of(input logic reads, input logic [HAZARD_LINE_W-1:0] line,
                                           input logic [BK_SECTORS-1:0] mask, input cand_mask_t stores,
                                           input logic [HAZARD_LINE_W-1:0] lines[CANDIDATES],
                                           input logic [BK_SECTORS-1:0] masks[CANDIDATES]);
    cand_mask_t result;
    for (int j = 0; j < CANDIDATES; j++) begin
      result[j] = reads && stores[j] && (lines[j] == line) && (|(masks[j] & mask));
    end
    return result;
  endfunction

  // A claim of the other classes holds back from the cycle in which it is placed, so that stores checked in
  // that cycle are held back as well.
  logic [CLAIMS-1:0] claim_holding;
  logic [CLAIMS-1:0][HOLDER_W-1:0] claim_holding_holder;

  always_comb begin
    for (int c = 0; c < CLAIMS; c++) begin
      claim_holding[c] = claim_valid[c] || (stage_valid && (32'(stage_index) == c));
      claim_holding_holder[c] = claim_valid[c] ? claim_holder[c] : stage_holder;
    end
  end

  // claims still valid in the next cycle
  window_t claimed_next[CLAIMS];
  window_t claimed_all;
  window_t claimed_except[CLAIMS];
  logic [BK_PORTS-1:0] replay_claimed;

  always_comb begin
    for (int c = 0; c < CLAIMS; c++) begin
      for (int r = 0; r < RESOURCES; r++) begin
        claimed_next[c][r] = (claim_valid[c] && !claim_due[c]) ? claim_foot[c][r][WINDOW:1] : '0;
      end
    end
    claimed_all = '0;
    for (int c = 0; c < CLAIMS; c++) begin
      claimed_all = claimed_all | claimed_next[c];
    end
    for (int x = 0; x < CLAIMS; x++) begin
      claimed_except[x] = '0;
      for (int c = 0; c < CLAIMS; c++) begin
        if (c != x) claimed_except[x] = claimed_except[x] | claimed_next[c];
      end
    end
    replay_claimed = '0;
    for (int c = 2; c < CLAIMS; c++) begin
      for (int q = 0; q < BK_PORTS; q++) begin
        if (claim_holding[c] && (32'(claim_holding_holder[c]) == C_REP + q)) replay_claimed[q] = 1'b1;
      end
    end
  end

  // The sectors of a replay that holds a claim. Stores of other ports stand back from them until it is
  // picked, so that their read-modify-writes cannot refuse it at every claim.
  logic [BK_PIPES-1:0] rep_claim_valid;
  cand_mask_t rep_claim_self[BK_PIPES];
  logic [HAZARD_LINE_W-1:0] rep_claim_line[BK_PIPES];
  logic [BK_SECTORS-1:0] rep_claim_mask[BK_PIPES];

  always_comb begin
    for (int p = 0; p < BK_PIPES; p++) begin
      rep_claim_valid[p] = 1'b0;
      rep_claim_self[p] = '0;
      rep_claim_line[p] = '0;
      rep_claim_mask[p] = '0;
      for (int q = 0; q < BK_PORTS; q++) begin
        if (claim_holding[2+p] && (32'(claim_holding_holder[2+p]) == C_REP + q) && rep_valid[p][q]) begin
          rep_claim_valid[p] = 1'b1;
          rep_claim_self[p][C_REP+q] = 1'b1;
          rep_claim_line[p] = rep_op[p][q].line[HAZARD_LINE_W-1:0];
          // the whole mask, because the tracker check of the replay covers its served sectors too
          rep_claim_mask[p] = rep_op[p][q].mask;
        end
      end
    end
  end

  // banks held for a burst of snoops, which the holders of other claims may still book
  window_t held_banks;
  always_comb begin
    held_banks = '0;
    for (int s = 0; s < BK_SECTORS; s++) begin
      if (snp_hold[s]) held_banks[s] = '1;
    end
  end

  // slots each candidate may not book
  window_t blocked[BK_PIPES][CANDIDATES];
  always_comb begin
    for (int p = 0; p < BK_PIPES; p++) begin
      for (int i = 0; i < CANDIDATES; i++) begin
        window_t claimed;
        // claims 0 and 1 belong to the snoops of pipes 0 and 1, claims 2 and 3 to the others
        if (i == C_SNP) begin
          claimed = claimed_except[p];
        end else if ((i < C_NEW) && holder_hot_q[p][i]) begin
          claimed = claimed_except[2+p];
        end else begin
          claimed = claimed_all;
        end
        blocked[p][i] = busy_ahead | claimed;
        if ((i != C_SNP) && !((i < C_NEW) && holder_hot_q[p][i] && claim_valid[2+p])) begin
          blocked[p][i] = blocked[p][i] | held_banks;
        end
      end
    end
  end

  function automatic check_t check_of(
      input int unsigned candidate, input bk_kind_e kind, input bk_eng_op_e eng_op,
      input logic [HAZARD_LINE_W-1:0] line, input logic [BK_SECTORS-1:0] mask, input window_t blocked_slots,
      input rmw_entry_t [TRACK-1:1] entries, input logic snoop_valid,
      input logic [HAZARD_LINE_W-1:0] snoop_line, input logic [BK_SECTORS-1:0] snoop_mask,
      input logic capture_valid, input logic [HAZARD_LINE_W-1:0] capture_line,
      input logic [BK_SECTORS-1:0] capture_mask, input logic claimed, input logic replay_valid,
      input logic [HAZARD_LINE_W-1:0] replay_line, input logic [BK_SECTORS-1:0] replay_mask);
    check_t result;
    result.window = window_of(candidate, kind, eng_op, mask);
    result.slot   = ~|(result.window & blocked_slots);
    result.line   = line;
    result.mask   = mask;
    result.beats  = engine_slot(candidate) ? beats_of(kind, mask) : '0;
    result.behind = '0;

    // no read of a sector whose read-modify-write has not written yet
    result.clear  = !claimed;
    if (reads_bank(kind)) begin
      for (int a = 1; a < TRACK; a++) begin
        if (entries[a].valid && (entries[a].line == line) && (|(entries[a].hazard & mask))) begin
          result.clear = 1'b0;
        end
      end
    end

    // stores stand back while a snoop or capture of their sectors waits
    if (engine_slot(candidate) && rmw(kind, eng_op)) begin
      if (snoop_valid && (snoop_line == line) && (|(snoop_mask & mask))) begin
        result.clear = 1'b0;
      end
      if (capture_valid && (capture_line == line) && (|(capture_mask & mask))) begin
        result.clear = 1'b0;
      end
      if (replay_valid && (replay_line == line) && (|(replay_mask & mask))) begin
        result.clear = 1'b0;
      end
    end
    return result;
  endfunction

  // other classes, as offered now
  check_t other_check[BK_PIPES][C_NEW];
  cand_mask_t other_stays[BK_PIPES];

  always_comb begin
    for (int p = 0; p < BK_PIPES; p++) begin
      bk_pipe_op_t op[C_NEW];
      op[C_SNP] = snp_op[p];
      op[C_CAP] = cap_op[p];
      op[C_MNT] = mnt_op[p];
      op[C_FLP] = flp_op[p];
      other_stays[p] = '0;
      other_stays[p][C_SNP] = snp_valid[p] && !snp_grant[p];
      other_stays[p][C_CAP] = cap_valid[p] && !cap_grant[p];
      other_stays[p][C_MNT] = mnt_valid[p] && !mnt_grant[p];
      other_stays[p][C_FLP] = flp_valid[p] && !flp_grant[p];
      for (int q = 0; q < BK_PORTS; q++) begin
        op[C_REP+q] = rep_op[p][q];
        other_stays[p][C_REP+q] = rep_valid[p][q] && !rep_grant[p][q];
      end
      for (int i = 0; i < C_NEW; i++) begin
        other_check[p][i] = check_of(
          i,
          op[i].kind,
          op[i].eng_op,
          op[i].line[HAZARD_LINE_W-1:0],
          op[i].mask,
          blocked[p][i],
          ahead[p],
          snp_valid[p],
          snp_op[p].line[HAZARD_LINE_W-1:0],
          snp_op[p].mask,
          cap_valid[p],
          cap_op[p].line[HAZARD_LINE_W-1:0],
          cap_op[p].mask,
          1'b0,
          rep_claim_valid[p] && !rep_claim_self[p][i],
          rep_claim_line[p],
          rep_claim_mask[p]
        );
        other_check[p][i].behind = behind_of(
          reads_bank(
            op[i].kind
          ),
          other_check[p][i].line,
          other_check[p][i].mask,
          store_now[p],
          store_line[p],
          store_mask[p]
        );
      end
    end
  end

  // both cases of queue head
  check_t head_check[BK_PIPES][BK_PORTS][HEAD_CASES];

  always_comb begin
    for (int p = 0; p < BK_PIPES; p++) begin
      for (int q = 0; q < BK_PORTS; q++) begin
        for (int k = 0; k < HEAD_CASES; k++) begin
          head_check[p][q][k] = check_of(
            C_NEW + q,
            head_next_op[p][q][k].kind,
            head_next_op[p][q][k].eng_op,
            head_next_op[p][q][k].line[HAZARD_LINE_W-1:0],
            head_next_op[p][q][k].mask,
            blocked[p][C_NEW+q],
            ahead[p],
            snp_valid[p],
            snp_op[p].line[HAZARD_LINE_W-1:0],
            snp_op[p].mask,
            cap_valid[p],
            cap_op[p].line[HAZARD_LINE_W-1:0],
            cap_op[p].mask,
            replay_claimed[q],
            rep_claim_valid[p] && !rep_claim_self[p][C_REP+q],
            rep_claim_line[p],
            rep_claim_mask[p]
          );
          head_check[p][q][k].behind = behind_of(
            reads_bank(
              head_next_op[p][q][k].kind
            ),
            head_check[p][q][k].line,
            head_check[p][q][k].mask,
            store_now[p],
            store_line[p],
            store_mask[p]
          );
        end
      end
    end
  end

  // Credit left on a port in the next cycle, for every pair of picks that this cycle can make on it, for a
  // fill offered in the next cycle and for the beats handed back in this cycle. The picks of this cycle come
  // late and the beats handed back depend on the engine's ready, so the arbitration cycle selects the case
  // from registers. The fill offered now is counted as taking its beat. Each case is kept as levels of room,
  // so that the late choice of queue head only selects how many beats are needed.
  localparam int unsigned NEEDS = 2 * BK_SECTORS + 1;
  localparam int unsigned LEVELS = NEEDS + CREDIT_BACKS - 1;

  typedef logic [NEEDS-1:0] need_t;
  typedef logic [LEVELS-1:0] level_t;

  level_t level[BK_PORTS][CREDIT_CASES];
  level_t least_level[BK_PORTS];

  always_comb begin
    for (int q = 0; q < BK_PORTS; q++) begin
      for (int f = 0; f < 2; f++) begin
        for (int o0 = 0; o0 < PICK_OUTCOMES; o0++) begin
          for (int o1 = 0; o1 < PICK_OUTCOMES; o1++) begin
            logic [2:0] take0;
            logic [2:0] take1;
            logic signed [ROOM_W-1:0] room;
            take0 = (o0 == 1) ? beats_q[0][C_REP+q] : (o0 == 2) ? beats_q[0][C_NEW+q] : 3'd0;
            take1 = (o1 == 1) ? beats_q[1][C_REP+q] : (o1 == 2) ? beats_q[1][C_NEW+q] : 3'd0;
            room = $signed(ROOM_W'(credit[q])) - $signed(ROOM_W'(fill_ret_offer[q])) -
                $signed(ROOM_W'(take0)) - $signed(ROOM_W'(take1)) - $signed(ROOM_W'(f));
            for (int m = 0; m < LEVELS; m++) begin
              level[q][(f*PICK_OUTCOMES+o0)*PICK_OUTCOMES+o1][m] = room >=
                  $signed(ROOM_W'(m)) - $signed(ROOM_W'(CREDIT_BACKS - 1));
            end
          end
        end
      end
    end
    for (int q = 0; q < BK_PORTS; q++) begin
      logic [2:0] most0;
      logic [2:0] most1;
      logic signed [ROOM_W-1:0] room;
      most0 = (beats_q[0][C_REP+q] > beats_q[0][C_NEW+q]) ? beats_q[0][C_REP+q] : beats_q[0][C_NEW+q];
      most1 = (beats_q[1][C_REP+q] > beats_q[1][C_NEW+q]) ? beats_q[1][C_REP+q] : beats_q[1][C_NEW+q];
      room = $signed(ROOM_W'(credit[q])) - $signed(ROOM_W'(fill_ret_offer[q])) - $signed(ROOM_W'(most0)) -
          $signed(ROOM_W'(most1)) - $signed(ROOM_W'(1));
      for (int m = 0; m < LEVELS; m++) begin
        least_level[q][m] = room >= $signed(ROOM_W'(m)) - $signed(ROOM_W'(CREDIT_BACKS - 1));
      end
    end
  end

  function automatic need_t need_of(input logic [3:0] beats);
    return need_t'(1) << beats;
  endfunction

  function automatic credit_fit_t fits(input level_t levels[CREDIT_CASES], input need_t need);
    credit_fit_t result;
    result = '0;
    for (int e = 0; e < CREDIT_BACKS; e++) begin
      for (int n = 0; n < CREDIT_CASES; n++) begin
        for (int b = 0; b < NEEDS; b++) begin
          if (need[b] && levels[n][b-e+CREDIT_BACKS-1]) result[e][n] = 1'b1;
        end
      end
    end
    return result;
  endfunction

  // The pop comes late, so both cases of a queue head are registered and the registered pop selects one in
  // the next cycle.
  credit_fit_t other_credit[BK_PIPES][C_NEW];
  credit_fit_t head_credit[BK_PIPES][BK_PORTS][HEAD_CASES];
  logic pair_credit[BK_PORTS][2][2][HEAD_CASES][HEAD_CASES];
  logic [1:0] next_wait[BK_PIPES][BK_PORTS];

  always_comb begin
    for (int p = 0; p < BK_PIPES; p++) begin
      for (int i = 0; i < C_NEW; i++) begin
        other_credit[p][i] = '1;
        if (engine_slot(i)) begin
          other_credit[p][i] = fits(level[port_of(i)], need_of({1'b0, other_check[p][i].beats}));
        end
      end
      for (int q = 0; q < BK_PORTS; q++) begin
        for (int k = 0; k < HEAD_CASES; k++) begin
          head_credit[p][q][k] = fits(level[q], need_of({1'b0, head_next_need[p][q][k]}));
        end
      end
    end

    // Both pipes on one port go together only when the credit suffices after the largest picks that this
    // cycle can make on the port, which keeps the pairs off the case selection.
    for (int q = 0; q < BK_PORTS; q++) begin
      logic [2:0] first [2][HEAD_CASES];
      logic [2:0] second[2][HEAD_CASES];
      for (int k = 0; k < HEAD_CASES; k++) begin
        first[0][k]  = other_check[0][C_REP+q].beats;
        first[1][k]  = head_next_need[0][q][k];
        second[0][k] = other_check[1][C_REP+q].beats;
        second[1][k] = head_next_need[1][q][k];
      end
      for (int v = 0; v < 2; v++) begin
        for (int j = 0; j < 2; j++) begin
          for (int a = 0; a < HEAD_CASES; a++) begin
            for (int b = 0; b < HEAD_CASES; b++) begin
              pair_credit[q][v][j][a][b] =
                  |(least_level[q] &
                    (level_t'(need_of(4'(first[v][a]) + 4'(second[j][b]))) << (CREDIT_BACKS - 1)));
            end
          end
        end
      end
    end

    // wait-buffer room for a new request, with one entry taken in this cycle
    for (int p = 0; p < BK_PIPES; p++) begin
      for (int q = 0; q < BK_PORTS; q++) begin
        logic [BK_WAIT_W+1:0] pending;
        pending = (BK_WAIT_W + 2)'(1);
        for (int n = 0; n < INFLIGHT - 1; n++) begin
          pending = pending + (BK_WAIT_W + 2)'(inflight[p][q][n]);
        end
        next_wait[p][q][0] = (BK_WAIT_W + 2)'(wait_free[p][q]) > pending;
        next_wait[p][q][1] = (BK_WAIT_W + 2)'(wait_free[p][q]) > pending + (BK_WAIT_W + 2)'(1);
      end
    end
  end

  cand_mask_t stays_q[BK_PIPES];
  check_t other_q[BK_PIPES][C_NEW];
  credit_fit_t other_credit_q[BK_PIPES][C_NEW];
  check_t head_q[BK_PIPES][BK_PORTS][HEAD_CASES];
  credit_fit_t head_credit_q[BK_PIPES][BK_PORTS][HEAD_CASES];
  logic pair_credit_q[BK_PORTS][2][2][HEAD_CASES][HEAD_CASES];
  logic [BK_PORTS-1:0] popped_q[BK_PIPES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < BK_PIPES; p++) begin
        stays_q[p]  <= '0;
        popped_q[p] <= '0;
        for (int i = 0; i < C_NEW; i++) begin
          other_q[p][i] <= '0;
          other_credit_q[p][i] <= '0;
        end
        for (int q = 0; q < BK_PORTS; q++) begin
          wait_q[p][q] <= '0;
          for (int k = 0; k < HEAD_CASES; k++) begin
            head_q[p][q][k] <= '0;
            head_credit_q[p][q][k] <= '0;
          end
        end
      end
      for (int q = 0; q < BK_PORTS; q++) begin
        pair_credit_q[q] <= '{default: '0};
      end
    end else begin
      for (int p = 0; p < BK_PIPES; p++) begin
        stays_q[p]  <= other_stays[p];
        popped_q[p] <= head_pop[p];
        for (int i = 0; i < C_NEW; i++) begin
          other_q[p][i] <= other_check[p][i];
          other_credit_q[p][i] <= other_credit[p][i];
        end
        for (int q = 0; q < BK_PORTS; q++) begin
          wait_q[p][q] <= next_wait[p][q];
          for (int k = 0; k < HEAD_CASES; k++) begin
            head_q[p][q][k] <= head_check[p][q][k];
            head_credit_q[p][q][k] <= head_credit[p][q][k];
          end
        end
      end
      for (int q = 0; q < BK_PORTS; q++) begin
        pair_credit_q[q] <= pair_credit[q];
      end
    end
  end

  // checks of this cycle's candidates
  always_comb begin
    for (int p = 0; p < BK_PIPES; p++) begin
      checked_q[p] = stays_q[p] | (cand_mask_t'({BK_PORTS{1'b1}}) << C_NEW);
      for (int i = 0; i < CANDIDATES; i++) begin
        check_t held;
        if (i < C_NEW) begin
          held = other_q[p][i];
          credit_q[p][i] = other_credit_q[p][i];
        end else begin
          held = popped_q[p][i-C_NEW] ? head_q[p][i-C_NEW][HEAD_POPPED] : head_q[p][i-C_NEW][HEAD_KEPT];
          credit_q[p][i] = popped_q[p][i-C_NEW] ? head_credit_q[p][i-C_NEW][HEAD_POPPED] :
              head_credit_q[p][i-C_NEW][HEAD_KEPT];
        end
        slot_q[p][i]   = held.slot;
        clear_q[p][i]  = held.clear;
        window_q[p][i] = held.window;
        line_q[p][i]   = held.line;
        mask_q[p][i]   = held.mask;
        beats_q[p][i]  = held.beats;
        behind_q[p][i] = held.behind;
      end
    end
    for (int q = 0; q < BK_PORTS; q++) begin
      for (int v = 0; v < 2; v++) begin
        for (int j = 0; j < 2; j++) begin
          logic first_kept;
          logic first_popped;
          first_kept = popped_q[1][q] ? pair_credit_q[q][v][j][HEAD_KEPT][HEAD_POPPED] :
              pair_credit_q[q][v][j][HEAD_KEPT][HEAD_KEPT];
          first_popped = popped_q[1][q] ? pair_credit_q[q][v][j][HEAD_POPPED][HEAD_POPPED] :
              pair_credit_q[q][v][j][HEAD_POPPED][HEAD_KEPT];
          pair_q[q][v][j] = popped_q[0][q] ? first_popped : first_kept;
        end
      end
    end
  end

  // holders of the claims of the other classes, decoded in step with the scheduler
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < BK_PIPES; p++) begin
        holder_hot_q[p] <= cand_mask_t'(1);
      end
    end else begin
      for (int p = 0; p < BK_PIPES; p++) begin
        if (!claim_valid[2+p] && (32'(claim_set_index) == 2 + p)) begin
          holder_hot_q[p] <= cand_mask_t'(1) << claim_set_holder;
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_holder_decoded :
  assert property (@(posedge clk) disable iff (!rst_n)
    (holder_hot_q[0] == cand_mask_t'(1) << claim_holder[2]) &&
    (holder_hot_q[1] == cand_mask_t'(1) << claim_holder[3]));
  for (genvar p = 0; p < BK_PIPES; p++) begin : g_check
    for (genvar q = 0; q < BK_PORTS; q++) begin : g_port
      a_replay_own_port :
      assert property (@(posedge clk) disable iff (!rst_n) rep_valid[p][q] |-> rep_op[p][q].port == 2'(q));
      a_claimed_replay_first :
      assert property (@(posedge clk) disable iff (!rst_n)
        rep_claim_valid[p] && !rep_claim_self[p][C_REP+q] && rmw(rep_op[p][q].kind, rep_op[p][q].eng_op) &&
        (rep_op[p][q].line[HAZARD_LINE_W-1:0] == rep_claim_line[p]) && (|(rep_op[p][q].mask & rep_claim_mask[p]))
        |-> !other_check[p][C_REP+q].clear);
      for (genvar k = 0; k < HEAD_CASES; k++) begin : g_head
        a_claimed_replay_before_heads :
        assert property (@(posedge clk) disable iff (!rst_n)
          rep_claim_valid[p] && !rep_claim_self[p][C_REP+q] &&
          rmw(head_next_op[p][q][k].kind, head_next_op[p][q][k].eng_op) &&
          (head_next_op[p][q][k].line[HAZARD_LINE_W-1:0] == rep_claim_line[p]) &&
          (|(head_next_op[p][q][k].mask & rep_claim_mask[p])) |-> !head_check[p][q][k].clear);
      end
    end
  end
`endif

endmodule
