module bk_home_tt_match
  import bk_home_pkg::*;
  import bk_home_tt_pkg::*;
#(
    parameter bk_home_cfg_t CFG = BKH_CFG_DEFAULT,
    parameter int unsigned ENTRIES = 256,
    parameter int unsigned WAY_SLOTS = 36
) (
    input logic clk,
    input logic rst_n,

    input bkh_tt_view_t view[ENTRIES],

    // sets with way waiters
    input logic [WAY_SLOTS-1:0]                          way_slot_valid,
    input logic [WAY_SLOTS-1:0][$clog2(CFG.sf_sets)-1:0] way_slot_set,

    // every entry line lies in the window, so the window line bits decide the match
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [BKH_LINE_W-1:0] match_line,
    /* verilator lint_on UNUSEDSIGNAL */
    output bkh_match_t                  match
);

  localparam int unsigned SET_BITS = $clog2(CFG.sf_sets);
  localparam int unsigned COPIES = 16;
  localparam int unsigned GROUP = (ENTRIES + COPIES - 1) / COPIES;

  // The line is registered as the pipe presents it and compared in the next cycle, against the
  // entries as they are then. Each group of entries has its own copy of the line, and the way
  // waiters one more, so that no copy drives more than a few compares.
  (* dont_touch *) logic [COPIES:0][BKH_WLINE_W-1:0] line_q;

  always_ff @(posedge clk) begin
    for (int c = 0; c <= COPIES; c++) line_q[c] <= match_line[BKH_WLINE_W-1:0];
  end

  logic [ENTRIES-1:0] hit;
  logic [ENTRIES-1:0] same_set;
  bkh_match_t found;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      hit[e] = view[e].valid && (view[e].line[BKH_WLINE_W-1:0] == line_q[e/GROUP]);
      // eviction entries hold lines that have left the filter
      same_set[e] = view[e].valid && ((e < CFG.txns) || (e >= CFG.txns + CFG.evicts)) &&
          (view[e].line[SET_BITS-1:0] == line_q[e/GROUP][SET_BITS-1:0]);
    end
  end

  always_comb begin
    found = '0;
    for (int w = 0; w < WAY_SLOTS; w++) begin
      found.way_waiting = found.way_waiting |
          (way_slot_valid[w] && (way_slot_set[w] == line_q[COPIES][SET_BITS-1:0]));
    end
    for (int e = 0; e < ENTRIES; e++) begin
      if (e < CFG.txns) begin
        found.txn_hit   = found.txn_hit | hit[e];
        found.txn_entry = found.txn_entry | (hit[e] ? BKH_ENTRY_W'(e) : '0);
      end
      if (same_set[e]) begin
        found.way_open[view[e].way] = 1'b1;
      end
      for (int s = 0; s < BKH_SECTORS; s++) begin
        found.busy[s] = found.busy[s] | (hit[e] && view[e].busy[s]);
        found.holder[s] = found.holder[s] | ((hit[e] && view[e].held[s]) ? BKH_ENTRY_W'(e) : '0);
        found.handed[s] = found.handed[s] | (hit[e] && view[e].handed[s]);
        found.handed_rec[s] = found.handed_rec[s] | ((hit[e] && view[e].handed[s]) ? view[e].rec[s] : '0);
        found.wb_from[s] = found.wb_from[s] | (hit[e] ? view[e].wb_from[s] : '0);
      end
    end
  end

  assign match = found;

`ifndef SYNTHESIS
  logic [ENTRIES-1:0] txn_hits;
  logic [BKH_SECTORS-1:0][ENTRIES-1:0] held_hits;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      txn_hits[e] = hit[e] && (e < CFG.txns);
      for (int s = 0; s < BKH_SECTORS; s++) held_hits[s][e] = hit[e] && view[e].held[s];
    end
  end

  // one transaction entry per line, one entry per sector
  a_one_txn_entry :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(txn_hits));
  for (genvar s = 0; s < BKH_SECTORS; s++) begin : g_sector
    a_one_holder :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(held_hits[s]));
  end
`endif

endmodule
