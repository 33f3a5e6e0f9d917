module tb_mshr;
  import bk_pkg::*;

  logic clk;
  int   errors  [3];
  logic finished[3];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  mshr_env #(
      .CFG   (BK_CFG_SMALL),
      .SEED  (11),
      .CYCLES(20000),
      .TAGS  (6)
  ) u_small (
      .clk     (clk),
      .finished(finished[0]),
      .errors  (errors[0])
  );

  mshr_env #(
      .CFG   (BK_CFG_DEFAULT),
      .SEED  (23),
      .CYCLES(10000),
      .TAGS  (24),
      .USED_SETS(16)
  ) u_full (
      .clk     (clk),
      .finished(finished[1]),
      .errors  (errors[1])
  );

  // two sets only, so every way of a set is often busy
  mshr_env #(
      .CFG      (BK_CFG_SMALL),
      .SEED     (37),
      .CYCLES   (20000),
      .TAGS     (8),
      .USED_SETS(2)
  ) u_ways (
      .clk     (clk),
      .finished(finished[2]),
      .errors  (errors[2])
  );

  initial begin
    repeat (2) @(posedge clk);
    fork
      wait (finished[0] && finished[1] && finished[2]);
      begin
        #5000000;
        $fatal(1, "timeout");
      end
    join_any
    if (errors[0] + errors[1] + errors[2] != 0) $fatal(1, "%0d errors", errors[0] + errors[1] + errors[2]);
    $display("PASS");
    $finish;
  end

endmodule
