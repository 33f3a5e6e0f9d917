module fifo_check #(
    parameter type T = logic [15:0],
    parameter int unsigned DEPTH = 4,
    parameter int unsigned CYCLES = 20000
) (
    input  logic clk,
    output int   errors,
    output int   pops,
    output logic done
);

  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);
  localparam int unsigned BITS = $bits(T);

  logic               rst_n;
  logic               in_valid;
  logic               in_ready;
  T                   in_data;
  logic               out_valid;
  logic               out_ready;
  T                   out_data;
  logic [LEVEL_W-1:0] level;

  bk_fifo #(
      .T    (T),
      .DEPTH(DEPTH)
  ) u_dut (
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

  T   queue      [$];
  int fill_bias;
  int drain_bias;
  int full_seen;

  task automatic fail(input string what);
    errors++;
    $error("bk_fifo depth %0d: %s", DEPTH, what);
  endtask

  initial begin
    errors = 0;
    pops = 0;
    full_seen = 0;
    done = 1'b0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    out_ready = 1'b0;
    in_data = '0;
    fill_bias = 5;
    drain_bias = 5;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // phases of mostly filling and mostly draining, and an occasional reset
      if (cycle % 500 == 0) begin
        fill_bias  = $urandom_range(9, 1);
        drain_bias = $urandom_range(9, 1);
      end
      if (cycle % 4999 == 4998) begin
        rst_n = 1'b0;
        queue.delete();
        #1;
        if (out_valid !== 1'b0 || level !== '0) fail("not empty in reset");
        @(negedge clk);
        rst_n = 1'b1;
      end

      // outputs against the queue
      if (out_valid !== (queue.size() != 0))
        fail($sformatf("out_valid %b with %0d queued", out_valid, queue.size()));
      if (in_ready !== (queue.size() < DEPTH))
        fail($sformatf("in_ready %b with %0d queued", in_ready, queue.size()));
      if (level !== LEVEL_W'(queue.size())) fail($sformatf("level %0d with %0d queued", level, queue.size()));
      if (queue.size() != 0 && out_data !== queue[0])
        fail($sformatf("head %h, expected %h", out_data, queue[0]));
      if (queue.size() == DEPTH) full_seen++;

      in_valid  = ($urandom_range(9, 0) < fill_bias);
      out_ready = ($urandom_range(9, 0) < drain_bias);
      in_data   = T'({$urandom(), $urandom(), $urandom()});

      // model moves at the coming edge
      if (out_valid && out_ready) begin
        void'(queue.pop_front());
        pops++;
      end
      if (in_valid && in_ready) queue.push_back(in_data);
    end

    @(negedge clk);
    in_valid  = 1'b0;
    out_ready = 1'b0;
    if (full_seen == 0) fail("never full");
    if (BITS > 96) fail("payload wider than the stimulus");
    done = 1'b1;
  end

endmodule
