module tb_tag_pipe;
  import bk_pkg::*;

  logic clk;
  logic [1:0] finished;
  int errors[2];

  initial clk = 1'b0;
  always #5 clk = !clk;

  // reduced size on pipe 1, full size on pipe 0
  tag_pipe_env #(
      .CFG         (BK_CFG_SMALL),
      .PIPE        (1),
      .SEED        (11),
      .CYCLES      (20000),
      .USED_SETS   (4),
      .TAGS_PER_SET(7)
  ) u_small (
      .clk     (clk),
      .finished(finished[0]),
      .errors  (errors[0])
  );

  tag_pipe_env #(
      .CFG         (BK_CFG_DEFAULT),
      .PIPE        (0),
      .SEED        (23),
      .CYCLES      (20000),
      .USED_SETS   (3),
      .TAGS_PER_SET(22)
  ) u_default (
      .clk     (clk),
      .finished(finished[1]),
      .errors  (errors[1])
  );

  initial begin
    wait (finished == 2'b11);
    if (errors[0] + errors[1] != 0) $fatal(1, "tag pipe test failed with %0d errors", errors[0] + errors[1]);
    $display("PASS");
    $finish;
  end

endmodule
