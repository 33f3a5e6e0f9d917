module fifo_formal (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] in_valid,
    input logic [2:0] out_ready,
    input logic [3:0] in_data  [3],
    input logic [2:0] mark
);

  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  always_comb begin
    if (first) assume (!rst_n);
  end

  fifo_token #(.DEPTH(1)) u_depth1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid[0]),
      .out_ready(out_ready[0]),
      .in_data  (in_data[0]),
      .mark     (mark[0])
  );

  fifo_token #(.DEPTH(3)) u_depth3 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid[1]),
      .out_ready(out_ready[1]),
      .in_data  (in_data[1]),
      .mark     (mark[1])
  );

  fifo_token #(.DEPTH(4)) u_depth4 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid[2]),
      .out_ready(out_ready[2]),
      .in_data  (in_data[2]),
      .mark     (mark[2])
  );

endmodule

// One item taken in is marked at a free choice of cycle. The items ahead of it are counted, and it must
// leave when that count reaches zero, with its own data. Because the marked item is arbitrary, every item
// leaves once, in order, with its data.
module fifo_token #(
    parameter int unsigned DEPTH = 4
) (
    input logic       clk,
    input logic       rst_n,
    input logic       in_valid,
    input logic       out_ready,
    input logic [3:0] in_data,
    input logic       mark
);

  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);

  logic in_ready;
  logic out_valid;
  logic [3:0] out_data;
  logic [LEVEL_W-1:0] level;

  bk_fifo #(
      .T    (logic [3:0]),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .level    (level)
  );

  logic push;
  logic pop;
  logic tracking_q;
  logic done_q;
  logic [3:0] token_q;
  logic [LEVEL_W-1:0] ahead_q;
  logic [LEVEL_W:0] count_q;
  logic take;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;
  assign take = push && mark && !tracking_q && !done_q;

  // items in and out, counted independently of the pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + (LEVEL_W + 1)'(push) - (LEVEL_W + 1)'(pop);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking_q <= 1'b0;
      done_q <= 1'b0;
      ahead_q <= '0;
      token_q <= '0;
    end else if (take) begin
      tracking_q <= 1'b1;
      token_q <= in_data;
      ahead_q <= level - LEVEL_W'(pop);
    end else if (tracking_q && pop) begin
      if (ahead_q == '0) begin
        tracking_q <= 1'b0;
        done_q <= 1'b1;
      end else begin
        ahead_q <= ahead_q - LEVEL_W'(1);
      end
    end
  end

  // handshake
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !push || count_q < (LEVEL_W + 1)'(DEPTH));
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !pop || count_q != '0);
  a_level_in_depth :
  assert property (@(posedge clk) disable iff (!rst_n) level <= LEVEL_W'(DEPTH));
  a_level_count :
  assert property (@(posedge clk) disable iff (!rst_n) (LEVEL_W + 1)'(level) == count_q);
  a_ready_room :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready == (level != LEVEL_W'(DEPTH)));
  a_valid_items :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (level != '0));

  // the head stays while it is not taken
  logic stalled_q;
  logic [3:0] stalled_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stalled_q <= 1'b0;
    end else begin
      stalled_q <= out_valid && !out_ready;
    end
  end

  always_ff @(posedge clk) stalled_data_q <= out_data;

  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !stalled_q || (out_valid && out_data == stalled_data_q));

  // the marked item
  a_token_in_fifo :
  assert property (@(posedge clk) disable iff (!rst_n) !tracking_q || ahead_q < level);
  a_token_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(tracking_q && pop && ahead_q == '0) || out_data == token_q);

endmodule
