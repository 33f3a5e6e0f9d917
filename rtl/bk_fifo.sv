module bk_fifo #(
    parameter type T = logic [7:0],
    parameter int unsigned DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    input  logic in_valid,
    output logic in_ready,
    input  T     in_data,

    output logic out_valid,
    input  logic out_ready,
    output T     out_data,

    output logic [$clog2(DEPTH+1)-1:0] level
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);

  T entries[DEPTH];
  logic [PTR_W-1:0] head;
  logic [PTR_W-1:0] tail;
  logic push;
  logic pop;

  assign in_ready = level != LEVEL_W'(DEPTH);
  assign out_valid = level != '0;
  assign out_data = entries[head];
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  // storage
  always_ff @(posedge clk) begin
    if (push) begin
      entries[tail] <= in_data;
    end
  end

  // pointers and level
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head  <= '0;
      tail  <= '0;
      level <= '0;
    end else begin
      if (push) begin
        tail <= (tail == PTR_W'(DEPTH - 1)) ? '0 : tail + PTR_W'(1);
      end
      if (pop) begin
        head <= (head == PTR_W'(DEPTH - 1)) ? '0 : head + PTR_W'(1);
      end
      if (push && !pop) begin
        level <= level + LEVEL_W'(1);
      end else if (pop && !push) begin
        level <= level - LEVEL_W'(1);
      end
    end
  end

`ifndef SYNTHESIS
  logic stalled;
  assign stalled = out_valid && !out_ready;

  if ((2 ** LEVEL_W) - 1 > DEPTH) begin : g_level_range
    a_level_range :
    assert property (@(posedge clk) disable iff (!rst_n) level <= LEVEL_W'(DEPTH));
  end
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> level < LEVEL_W'(DEPTH));
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> level != '0);
  a_pointers_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      (level == '0 || level == LEVEL_W'(DEPTH)) == (head == tail));
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n) stalled |=> out_valid && out_data === $past(out_data));
  a_handshake_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({in_valid, out_ready}));

  // every entry leaves once and in order, checked by numbering the pushes
  logic [31:0] pushed;
  logic [31:0] popped;
  logic [31:0] number[DEPTH];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed <= '0;
      popped <= '0;
    end else begin
      pushed <= pushed + 32'(push);
      popped <= popped + 32'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) number[tail] <= pushed;
  end

  a_count_level :
  assert property (@(posedge clk) disable iff (!rst_n) pushed - popped == 32'(level));
  a_pop_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> number[head] == popped);
`endif

endmodule
