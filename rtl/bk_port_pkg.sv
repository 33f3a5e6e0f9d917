package bk_port_pkg;
  import bk_pkg::*;

  // arbitration candidates of one pipe
  localparam int unsigned CANDIDATES = 12;
  localparam int unsigned C_SNP = 0;
  localparam int unsigned C_CAP = 1;
  localparam int unsigned C_REP = 2;
  localparam int unsigned C_MNT = 6;
  localparam int unsigned C_FLP = 7;
  localparam int unsigned C_NEW = 8;
  localparam int unsigned VARIANTS = CANDIDATES + 1;

  // the head of a queue in the next cycle, as it stays and after a pop
  localparam int unsigned HEAD_KEPT = 0;
  localparam int unsigned HEAD_POPPED = 1;
  localparam int unsigned HEAD_CASES = 2;

  // reservation table rows
  localparam int unsigned RET_BASE = BK_SECTORS;
  localparam int unsigned SDB_BASE = BK_SECTORS + BK_PORTS;
  localparam int unsigned RESOURCES = BK_SECTORS + 2 * BK_PORTS;

  // slots a pick may book, and the table, which claims reach past them
  localparam int unsigned WINDOW = BK_BANK_OFS + BK_RMW_LAT + BK_SECTORS;
  localparam int unsigned HORIZON = 2 * BK_HORIZON;
  localparam int unsigned FIRST_OFS = (BK_BANK_OFS < BK_RET_OFS) ? BK_BANK_OFS : BK_RET_OFS;

  // claims
  localparam int unsigned CLAIMS = 4;
  localparam int unsigned HOLDER_W = 3;
  localparam int unsigned DELAY_W = 5;
  // A new claim reaches the prechecks a cycle after it is placed, so it must start past every slot that the
  // picks of the placing cycle and of the next one can book.
  localparam int unsigned CLAIM_MIN = WINDOW + 1 - FIRST_OFS;
  localparam int unsigned CLAIM_MAX = CLAIM_MIN + 7;

  // read-modify-write tracker
  localparam int unsigned TRACK = BK_BANK_OFS + BK_RMW_LAT + BK_SECTORS - 2;
  localparam int unsigned HAZARD_LINE_W = 16;
  localparam int unsigned INFLIGHT = 4;

  // Credit cases of a port: what each pipe picked on it (nothing, its replay or its queue head), and whether a
  // fill is offered.
  localparam int unsigned PICK_OUTCOMES = 3;
  localparam int unsigned CREDIT_CASES = 2 * PICK_OUTCOMES * PICK_OUTCOMES;
  localparam int unsigned CREDIT_BACKS = 3;

  typedef logic [RESOURCES-1:0][HORIZON-1:0] foot_t;
  typedef logic [RESOURCES-1:0][WINDOW-1:0] window_t;
  typedef logic [CANDIDATES-1:0] cand_mask_t;
  typedef logic [CREDIT_BACKS-1:0][CREDIT_CASES-1:0] credit_fit_t;

  typedef struct packed {
    logic valid;
    logic [HAZARD_LINE_W-1:0] line;
    logic [BK_SECTORS-1:0] hazard;
    logic [BK_SECTORS-1:0][1:0] rank;
  } rmw_entry_t;

  function automatic logic returns(input bk_kind_e kind);
    return (kind == BK_KIND_REQ) || (kind == BK_KIND_PRIMARY);
  endfunction

  function automatic logic rmw(input bk_kind_e kind, input bk_eng_op_e eng_op);
    return returns(kind) && (eng_op != BK_OP_READ);
  endfunction

  function automatic logic reads_bank(input bk_kind_e kind);
    return (kind != BK_KIND_MAINT) && (kind != BK_KIND_FLIP);
  endfunction

  // replays and queue heads
  function automatic logic engine_slot(input int unsigned candidate);
    return ((candidate >= C_REP) && (candidate < C_MNT)) || (candidate >= C_NEW);
  endfunction

  function automatic int unsigned port_of(input int unsigned candidate);
    return (candidate >= C_NEW) ? candidate - C_NEW : candidate - C_REP;
  endfunction

  function automatic logic [2:0] beats_of(input bk_kind_e kind, input logic [BK_SECTORS-1:0] mask);
    return returns(kind) ? bk_popcount4(mask) : '0;
  endfunction

  // Every slot that an operation of this candidate books, counted from its arbitration cycle. The port is
  // the candidate's own, and snoops and captures neither return nor store, which leaves their return and
  // store-data rows constant.
  function automatic window_t window_of(input int unsigned candidate, input bk_kind_e kind,
                                        input bk_eng_op_e eng_op, input logic [BK_SECTORS-1:0] mask);
    window_t window;
    logic [1:0] rank;
    logic [1:0] port;
    logic ret;
    logic store;
    window = '0;
    port = engine_slot(candidate) ? 2'(port_of(candidate)) : 2'd0;
    ret = engine_slot(candidate) && returns(kind);
    store = engine_slot(candidate) && rmw(kind, eng_op);
    if (reads_bank(kind)) begin
      for (int s = 0; s < BK_SECTORS; s++) begin
        rank = bk_sector_rank(mask, 2'(s));
        if (mask[s]) begin
          window[s][BK_BANK_OFS+32'(rank)] = 1'b1;
          if (ret) window[RET_BASE+32'(port)][BK_RET_OFS+32'(rank)] = 1'b1;
          if (store) begin
            window[s][BK_BANK_OFS+BK_RMW_LAT+32'(rank)] = 1'b1;
            window[SDB_BASE+32'(port)][BK_BANK_OFS+32'(rank)] = 1'b1;
          end
        end
      end
    end
    return window;
  endfunction

  function automatic foot_t foot_of_window(input window_t window);
    foot_t foot;
    foot = '0;
    for (int r = 0; r < RESOURCES; r++) begin
      foot[r][WINDOW-1:0] = window[r];
    end
    return foot;
  endfunction

  function automatic rmw_entry_t entry_of(input logic valid, input bk_kind_e kind, input bk_eng_op_e eng_op,
                                          input logic [HAZARD_LINE_W-1:0] line,
                                          input logic [BK_SECTORS-1:0] mask);
    rmw_entry_t entry;
    entry.valid  = valid && rmw(kind, eng_op);
    entry.line   = line;
    entry.hazard = mask;
    for (int s = 0; s < BK_SECTORS; s++) begin
      entry.rank[s] = bk_sector_rank(mask, 2'(s));
    end
    return entry;
  endfunction

endpackage
