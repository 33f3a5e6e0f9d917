module bk_port_hazard
  import bk_pkg::*;
  import bk_port_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // picks of the previous cycle
    input logic        [BK_PIPES-1:0] picked_valid,
    input bk_pipe_op_t                picked_op   [BK_PIPES],

    // entries as they stand in the next cycle
    output rmw_entry_t [TRACK-1:1] ahead[BK_PIPES]
);

  // A sector stays a hazard until its write slot has passed, counted from the pick.
  function automatic rmw_entry_t aged(input rmw_entry_t entry, input int unsigned age);
    rmw_entry_t result;
    result = entry;
    for (int s = 0; s < BK_SECTORS; s++) begin
      if (BK_BANK_OFS + BK_RMW_LAT + 32'(entry.rank[s]) <= age + 1) result.hazard[s] = 1'b0;
    end
    return result;
  endfunction

  rmw_entry_t [TRACK-1:1] held_q[BK_PIPES];
  rmw_entry_t fresh[BK_PIPES];

  always_comb begin
    for (int p = 0; p < BK_PIPES; p++) begin
      fresh[p] = entry_of(
        picked_valid[p],
        picked_op[p].kind,
        picked_op[p].eng_op,
        picked_op[p].line[HAZARD_LINE_W-1:0],
        picked_op[p].mask
      );
      ahead[p][1] = aged(fresh[p], 1);
      for (int a = 2; a < TRACK; a++) begin
        ahead[p][a] = aged(held_q[p][a-1], a);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < BK_PIPES; p++) begin
        held_q[p] <= '0;
      end
    end else begin
      for (int p = 0; p < BK_PIPES; p++) begin
        held_q[p] <= ahead[p];
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar p = 0; p < BK_PIPES; p++) begin : g_check
    a_tracker_length :
    assert property (@(posedge clk) disable iff (!rst_n) held_q[p][TRACK-1].valid |-> ~|aged(
        held_q[p][TRACK-1], TRACK
    ).hazard);
  end
`endif

endmodule
