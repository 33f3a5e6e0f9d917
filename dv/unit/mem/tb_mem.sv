module tb_mem;
  import bk_pkg::*;

  logic clk;
  int   errors[2];
  logic done  [2];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  mem_env #(
      .CFG   (BK_CFG_SMALL),
      .CYCLES(20000),
      .FLIPS (30)
  ) u_small (
      .clk   (clk),
      .errors(errors[0]),
      .done  (done[0])
  );

  mem_env #(
      .CFG   (BK_CFG_DEFAULT),
      .CYCLES(4000),
      .FLIPS (6)
  ) u_default (
      .clk   (clk),
      .errors(errors[1]),
      .done  (done[1])
  );

  initial begin
    repeat (2) @(posedge clk);
    fork
      wait (done[0] && done[1]);
      begin
        #2000000;
        $fatal(1, "timeout");
      end
    join_any
    if (errors[0] + errors[1] != 0) $fatal(1, "%0d errors", errors[0] + errors[1]);
    $display("PASS");
    $finish;
  end

endmodule
