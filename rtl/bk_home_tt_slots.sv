module bk_home_tt_slots
  import bk_home_pkg::*;
#(
    parameter bk_home_cfg_t CFG   = BKH_CFG_DEFAULT,
    parameter int unsigned  PORTS = 16
) (
    input logic clk,
    input logic rst_n,

    input logic [PORTS-1:0]                 rel_valid,
    input logic [PORTS-1:0][BKH_SLOT_W-1:0] rel_slot,

    output logic                  slot_free_valid,
    output logic [BKH_SLOT_W-1:0] slot_free
);

  localparam int unsigned SLOTS = CFG.db_slots;

  // The releases are registered before they are decoded, because an entry's release follows
  // the pipe's command in the same cycle. A slot therefore reaches the data buffer a cycle
  // later, which only keeps it out of the free count for that cycle.
  logic [PORTS-1:0] taken_valid;
  logic [PORTS-1:0][BKH_SLOT_W-1:0] taken_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_valid <= '0;
    end else begin
      taken_valid <= rel_valid;
    end
  end

  always_ff @(posedge clk) begin
    taken_slot <= rel_slot;
  end

  // slots waiting to go back, one a cycle
  logic [SLOTS-1:0] pending;
  logic [SLOTS-1:0] arrive;
  logic [SLOTS-1:0] leave;
  logic pick_valid;
  logic [BKH_SLOT_W-1:0] pick;

  always_comb begin
    arrive = '0;
    for (int p = 0; p < PORTS; p++) begin
      for (int i = 0; i < SLOTS; i++) begin
        if (taken_valid[p] && (32'(taken_slot[p]) == i)) arrive[i] = 1'b1;
      end
    end
    pick_valid = pending != '0;
    pick = '0;
    for (int i = SLOTS - 1; i >= 0; i--) begin
      if (pending[i]) pick = BKH_SLOT_W'(i);
    end
    leave = '0;
    if (pick_valid) leave[pick] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= '0;
      slot_free_valid <= 1'b0;
      slot_free <= '0;
    end else begin
      pending <= (pending & ~leave) | arrive;
      slot_free_valid <= pick_valid;
      slot_free <= pick;
    end
  end

`ifndef SYNTHESIS
  logic [SLOTS-1:0] twice;

  always_comb begin
    twice = '0;
    for (int p = 0; p < PORTS; p++) begin
      for (int q = p + 1; q < PORTS; q++) begin
        if (taken_valid[p] && taken_valid[q] && (taken_slot[p] == taken_slot[q])) begin
          twice[taken_slot[p]] = 1'b1;
        end
      end
    end
  end

  // a slot is given back once for every time it was handed to the tables
  for (genvar p = 0; p < PORTS; p++) begin : g_range
    a_slot_range :
    assert property (@(posedge clk) disable iff (!rst_n) rel_valid[p] |-> 32'(rel_slot[p]) < SLOTS);
  end
  a_no_double_free :
  assert property (@(posedge clk) disable iff (!rst_n) ((pending & ~leave & arrive) | twice) == '0);
`endif

endmodule
