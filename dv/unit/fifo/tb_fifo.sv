module tb_fifo;

  typedef struct packed {
    logic [5:0]  id;
    logic [39:0] line;
    logic [3:0]  mask;
  } entry_t;

  localparam int unsigned CHECKERS = 4;

  logic clk = 1'b0;
  int   errors [CHECKERS];
  int   pops   [CHECKERS];
  logic done   [CHECKERS];

  always #5 clk = ~clk;

  fifo_check #(
      .T    (logic [15:0]),
      .DEPTH(1)
  ) u_depth1 (
      .clk   (clk),
      .errors(errors[0]),
      .pops  (pops[0]),
      .done  (done[0])
  );

  fifo_check #(
      .T    (logic [7:0]),
      .DEPTH(3)
  ) u_depth3 (
      .clk   (clk),
      .errors(errors[1]),
      .pops  (pops[1]),
      .done  (done[1])
  );

  fifo_check #(
      .T    (entry_t),
      .DEPTH(4)
  ) u_depth4 (
      .clk   (clk),
      .errors(errors[2]),
      .pops  (pops[2]),
      .done  (done[2])
  );

  fifo_check #(
      .T    (logic [31:0]),
      .DEPTH(8)
  ) u_depth8 (
      .clk   (clk),
      .errors(errors[3]),
      .pops  (pops[3]),
      .done  (done[3])
  );

  initial begin
    int total_errors;
    // the checkers clear their done flags at time zero, which may come after this block starts
    @(negedge clk);
    wait (done.and());
    total_errors = 0;
    for (int i = 0; i < CHECKERS; i++) begin
      total_errors += errors[i];
      if (pops[i] < 2000) begin
        total_errors++;
        $error("checker %0d popped only %0d entries", i, pops[i]);
      end
    end
    if (total_errors != 0) $fatal(1, "%0d errors", total_errors);
    $display("PASS");
    $finish;
  end

endmodule
