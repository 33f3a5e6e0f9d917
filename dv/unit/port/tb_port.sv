module tb_port;
  import bk_pkg::*;

  logic clk;
  logic rst_n;
  logic [3:0] done;
  int errors[4];

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
  end

  port_env #(
      .CFG (BK_CFG_DEFAULT),
      .SEED(1)
  ) u_full (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[0]),
      .errors(errors[0])
  );

  port_env #(
      .CFG (BK_CFG_SMALL),
      .SEED(2)
  ) u_small (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[1]),
      .errors(errors[1])
  );

  arb_env u_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[2]),
      .errors(errors[2])
  );

  sched_env u_sched (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[3]),
      .errors(errors[3])
  );

  initial begin
    fork
      wait (&done);
      begin
        repeat (200000) @(posedge clk);
        $fatal(1, "timeout");
      end
    join_any
    if (errors[0] + errors[1] + errors[2] + errors[3] != 0) begin
      $error("%0d errors", errors[0] + errors[1] + errors[2] + errors[3]);
      $finish;
    end
    $display("PASS");
    $finish;
  end

endmodule
