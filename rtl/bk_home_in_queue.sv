module bk_home_in_queue #(
    parameter type T = logic [7:0],
    parameter int unsigned DEPTH = 144
) (
    input logic clk,
    input logic rst_n,

    input  logic in_valid,
    output logic in_ready,
    input  T     in_data,

    output logic out_valid,
    input  logic out_ready,
    output T     out_data
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned STAGE = 2;
  localparam int unsigned STAGE_W = $clog2(STAGE + 1);

  logic [  PTR_W-1:0] head;
  logic [  PTR_W-1:0] tail;
  logic [COUNT_W-1:0] ram_count;
  logic               read_pending;
  logic               read_issue;
  logic               ram_write;
  logic               bypass;
  T                   ram_data;

  logic               stage_push;
  T                   stage_data;
  logic               stage_room;
  logic [STAGE_W-1:0] stage_level;

  // the head is kept in a small stage in front of the RAM, and a new entry goes straight to
  // the stage while the RAM is empty
  assign bypass = (ram_count == '0) && !read_pending && stage_room;
  assign in_ready = bypass || (ram_count != COUNT_W'(DEPTH));
  assign ram_write = in_valid && !bypass && (ram_count != COUNT_W'(DEPTH));
  assign read_issue = (ram_count != '0) && (32'(stage_level) + 32'(read_pending) < STAGE);
  assign stage_push = read_pending || (in_valid && bypass);
  assign stage_data = read_pending ? ram_data : in_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head <= '0;
      tail <= '0;
      ram_count <= '0;
      read_pending <= 1'b0;
    end else begin
      if (ram_write) tail <= (tail == PTR_W'(DEPTH - 1)) ? '0 : tail + PTR_W'(1);
      if (read_issue) head <= (head == PTR_W'(DEPTH - 1)) ? '0 : head + PTR_W'(1);
      ram_count <= ram_count + COUNT_W'(ram_write) - COUNT_W'(read_issue);
      read_pending <= read_issue;
    end
  end

  bk_ram_2p #(
      .DEPTH(DEPTH),
      .WIDTH($bits(T))
  ) u_ram (
      .clk  (clk),
      .re   (read_issue),
      .raddr(head),
      .rdata(ram_data),
      .we   (ram_write),
      .waddr(tail),
      .wdata(in_data)
  );

  bk_fifo #(
      .T    (T),
      .DEPTH(STAGE)
  ) u_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stage_push),
      .in_ready (stage_room),
      .in_data  (stage_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .level    (stage_level)
  );

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_ready);
  a_stage_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_pending |-> stage_room);
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(ram_count) <= DEPTH);
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));
`endif

endmodule
