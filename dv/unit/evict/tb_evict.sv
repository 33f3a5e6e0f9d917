module tb_evict;
  import bk_pkg::*;

  logic clk = 1'b0;
  int   errors      [2];
  int   sectors_sent[2];
  logic done        [2];

  always #5 clk = ~clk;

  evict_check #(
      .CFG   (BK_CFG_DEFAULT),
      .CYCLES(20000),
      .SALT  (1)
  ) u_full (
      .clk         (clk),
      .errors      (errors[0]),
      .sectors_sent(sectors_sent[0]),
      .done        (done[0])
  );

  evict_check #(
      .CFG   (BK_CFG_SMALL),
      .CYCLES(20000),
      .SALT  (2)
  ) u_small (
      .clk         (clk),
      .errors      (errors[1]),
      .sectors_sent(sectors_sent[1]),
      .done        (done[1])
  );

  initial begin
    // the benches clear their done flags at time zero
    repeat (2) @(posedge clk);
    fork
      wait (done[0] && done[1]);
      begin
        #2000000;
        $fatal(1, "timeout");
      end
    join_any
    if (errors[0] + errors[1] != 0) $fatal(1, "%0d errors", errors[0] + errors[1]);
    if (sectors_sent[0] < 1000 || sectors_sent[1] < 500) $fatal(1, "too little write-back traffic");
    $display("PASS");
    $finish;
  end

endmodule
