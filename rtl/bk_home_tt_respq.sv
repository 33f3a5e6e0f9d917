module bk_home_tt_respq
  import bk_home_pkg::*;
  import bk_home_tt_pkg::*;
#(
    parameter int unsigned DEPTH = 2592
) (
    input logic clk,
    input logic rst_n,

    input logic           in_valid,
    input logic           in_wback,
    input bkh_tt_waiter_t in_data,

    output logic           out_valid,
    input  logic           out_ready,
    output logic           out_wback,
    output bkh_tt_waiter_t out_data
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned WIDTH = $bits(bkh_tt_waiter_t) + 1;

  logic [PTR_W-1:0] head;
  logic [PTR_W-1:0] tail;
  logic [PTR_W:0] level;
  logic read;
  logic read_q;
  logic [WIDTH-1:0] rdata;
  logic out_free;

  bk_ram_2p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .re   (read),
      .raddr(head),
      .rdata(rdata),
      .we   (in_valid),
      .waddr(tail),
      .wdata({in_wback, in_data})
  );

  // one read ahead into the output register
  assign out_free = !out_valid || out_ready;
  assign read = (level != '0) && !read_q && out_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head <= '0;
      tail <= '0;
      level <= '0;
      read_q <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      read_q <= read;
      if (in_valid) begin
        tail <= (tail == PTR_W'(DEPTH - 1)) ? '0 : tail + PTR_W'(1);
      end
      if (read) begin
        head <= (head == PTR_W'(DEPTH - 1)) ? '0 : head + PTR_W'(1);
      end
      level <= level + (PTR_W + 1)'(in_valid) - (PTR_W + 1)'(read);
      if (read_q) begin
        out_valid <= 1'b1;
      end else if (out_ready) begin
        out_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_q) begin
      {out_wback, out_data} <= rdata;
    end
  end

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> 32'(level) < DEPTH);
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));
  a_read_held :
  assert property (@(posedge clk) disable iff (!rst_n) read_q |-> !out_valid || out_ready);
`endif

endmodule
