module tb_host;
  import bk_pkg::*;

  logic clk;
  int   errors     [2];
  int   snoops_done[2];
  int   fills_seen [2];
  int   max_latency[2];
  logic done       [2];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  host_env #(
      .AGENT (4'h5),
      .CYCLES(30000),
      .SALT  (1)
  ) u_busy (
      .clk             (clk),
      .errors          (errors[0]),
      .snoops_done     (snoops_done[0]),
      .fills_seen      (fills_seen[0]),
      .max_idle_latency(max_latency[0]),
      .done            (done[0])
  );

  host_env #(
      .AGENT (4'hc),
      .CYCLES(10000),
      .SALT  (2)
  ) u_other (
      .clk             (clk),
      .errors          (errors[1]),
      .snoops_done     (snoops_done[1]),
      .fills_seen      (fills_seen[1]),
      .max_idle_latency(max_latency[1]),
      .done            (done[1])
  );

  initial begin
    repeat (2) @(posedge clk);
    fork
      wait (done[0] && done[1]);
      begin
        #5000000;
        $fatal(1, "timeout");
      end
    join_any
    $display("snoops %0d %0d, fill records %0d %0d, idle snoop latency at most %0d cycles", snoops_done[0],
             snoops_done[1], fills_seen[0], fills_seen[1],
             max_latency[0] > max_latency[1] ? max_latency[0] : max_latency[1]);
    if (errors[0] + errors[1] != 0) $fatal(1, "%0d errors", errors[0] + errors[1]);
    if (snoops_done[0] < 1000 || fills_seen[0] < 3000) $fatal(1, "too little traffic");
    $display("PASS");
    $finish;
  end

endmodule
