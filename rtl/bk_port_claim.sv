module bk_port_claim
  import bk_pkg::*;
  import bk_port_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // candidates refused for slots, and the picks
    input cand_mask_t       cand_valid [BK_PIPES],
    input cand_mask_t       refused    [BK_PIPES],
    input cand_mask_t       pick       [BK_PIPES],
    input window_t          window_q   [BK_PIPES][CANDIDATES],
    input logic       [1:0] rep_pointer[BK_PIPES],

    // reservation table
    input  foot_t                                    busy,
    input  foot_t                                    fill_offer,
    input  logic  [        CLAIMS-1:0]               claim_valid,
    input  logic  [        CLAIMS-1:0][HOLDER_W-1:0] claim_holder,
    input  foot_t [        CLAIMS-1:0]               claim_foot,
    output logic                                     claim_set,
    output logic  [$clog2(CLAIMS)-1:0]               claim_set_index,
    output logic  [      HOLDER_W-1:0]               claim_set_holder,
    output logic  [       DELAY_W-1:0]               claim_set_delay,
    output foot_t                                    claim_set_foot,
    output logic  [        CLAIMS-1:0]               claim_clear,

    // the claimer whose claim is placed in this cycle
    output logic                                     stage_valid,
    output logic  [$clog2(CLAIMS)-1:0]               stage_index,
    output logic  [      HOLDER_W-1:0]               stage_holder
);

  function automatic logic [BK_PORTS-1:0] first_from(input logic [BK_PORTS-1:0] req,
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

  function automatic foot_t foot_shift(input foot_t foot, input int unsigned delay);
    foot_t shifted;
    for (int r = 0; r < RESOURCES; r++) begin
      shifted[r] = foot[r] << delay;
    end
    return shifted;
  endfunction

  // claimers of each pipe
  logic [BK_PIPES-1:0] snoop_claimer;
  logic [BK_PIPES-1:0] other_claimer;
  logic [HOLDER_W-1:0] other_index[BK_PIPES];

  always_comb begin
    for (int p = 0; p < BK_PIPES; p++) begin
      logic [BK_PORTS-1:0] rep_refused;
      logic [BK_PORTS-1:0] rep_first;
      snoop_claimer[p] = refused[p][C_SNP] && !claim_valid[p];
      other_claimer[p] = 1'b0;
      other_index[p] = '0;
      rep_refused = refused[p][C_REP+:BK_PORTS];
      rep_first = first_from(rep_refused, rep_pointer[p]);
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

  // A claimer is chosen in one cycle and its start searched in the next, to keep the search off the
  // candidate checks. A claimer picked meanwhile places no claim.
  logic [CLAIMS-1:0] want;
  logic [1:0] claim_found;
  logic claim_turn_q;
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
      claim_turn_q   <= 1'b0;
    end else begin
      stage_valid_q  <= |want;
      stage_index_q  <= claim_found;
      stage_holder_q <= (claim_found < 2) ? HOLDER_W'(C_SNP) : other_index[claim_found[0]];
      if ((|want) && (claim_found >= 2)) begin
        claim_turn_q <= (claim_found == 2'd2);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (|want) begin
      stage_foot_q <= foot_of_window((claim_found < 2) ? window_q[claim_found[0]][C_SNP] :
          window_q[claim_found[0]][{1'b0, other_index[claim_found[0]]}]);
    end
  end

  assign stage_valid  = stage_valid_q;
  assign stage_index  = stage_index_q;
  assign stage_holder = stage_holder_q;

  // Earliest free start. A snoop overrides the claims of other classes only when no start avoids them.
  logic stage_pipe;
  logic stage_replay;
  logic stage_live;
  logic claim_offer;
  logic claim_override;
  logic found_all;
  logic found_snoops;
  logic [DELAY_W-1:0] delay_all;
  logic [DELAY_W-1:0] delay_snoops;
  foot_t avoid_all;
  foot_t avoid_snoops;

  assign stage_pipe = stage_index_q[0];
  assign stage_live = stage_valid_q && !claim_valid[stage_index_q] && cand_valid[stage_pipe][{1'b0, stage_holder_q}];
  assign stage_replay = (32'(stage_holder_q) >= C_REP) && (32'(stage_holder_q) < C_REP + BK_PORTS);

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
    // A store of another port picked in the placing cycle was checked before the replay's hold-back
    // started, and the tracker keeps its sectors from reads for up to TRACK cycles after that pick, so a
    // replay claims a start past them.
    for (int d = CLAIM_MAX; d >= CLAIM_MIN; d--) begin
      if (~|(foot_shift(stage_foot_q, d) & avoid_all) && !(stage_replay && (d <= TRACK))) begin
        found_all = 1'b1;
        delay_all = DELAY_W'(d);
      end
      if (~|(foot_shift(stage_foot_q, d) & avoid_snoops)) begin
        found_snoops = 1'b1;
        delay_snoops = DELAY_W'(d);
      end
    end
    claim_override = 1'b0;
    if (stage_index_q >= 2 || found_all) begin
      claim_offer = stage_live && found_all;
      claim_set_delay = delay_all;
    end else begin
      claim_offer = stage_live && found_snoops;
      claim_override = 1'b1;
      claim_set_delay = delay_snoops;
    end
    claim_set = claim_offer && !pick[stage_pipe][{1'b0, stage_holder_q}];
    claim_set_index = stage_index_q;
    claim_set_holder = stage_holder_q;
    claim_set_foot = foot_shift(stage_foot_q, 32'(claim_set_delay));
  end

  // A claim ends early when its holder goes or leaves. A snoop claim that overrides the claims of other
  // classes ends them, because both would otherwise fall due together and block each other.
  always_comb begin
    for (int c = 0; c < CLAIMS; c++) begin
      logic pipe;
      logic [HOLDER_W-1:0] holder;
      pipe = 1'(c % 2);
      holder = (c < 2) ? HOLDER_W'(C_SNP) : claim_holder[c];
      claim_clear[c] = claim_valid[c] && (pick[pipe][{1'b0, holder}] || !cand_valid[pipe][{1'b0, holder}]);
      if ((c >= 2) && claim_set && claim_override) claim_clear[c] = claim_valid[c];
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (CLAIM_MAX + WINDOW <= HORIZON)
    else $fatal(1, "claims of delay %0d do not fit the table of %0d slots", CLAIM_MAX, HORIZON);
    assert (CLAIM_MAX > TRACK)
    else $fatal(1, "no replay claim can start past the tracker of %0d cycles", TRACK);
  end
  a_claim_on_free :
  assert property (@(posedge clk) disable iff (!rst_n) claim_set |-> !claim_valid[claim_set_index]);
  a_replay_claim_late :
  assert property (@(posedge clk) disable iff (!rst_n)
    claim_set && (claim_set_index >= 2) && stage_replay |-> 32'(claim_set_delay) > TRACK);
  a_claim_clear_of_picks :
  assert property (@(posedge clk) disable iff (!rst_n)
    claim_set |-> ~|(claim_set_foot & (busy | fill_offer)));
`endif

endmodule
