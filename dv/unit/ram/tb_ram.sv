module tb_ram;

  localparam int unsigned CHECKERS = 9;

  logic clk = 1'b0;
  int   errors [CHECKERS];
  int   checks [CHECKERS];
  logic done   [CHECKERS];

  always #5 clk = ~clk;

  // sizes the design uses, plus ragged ones for the tiling edges
  ram_sp_check #(
      .DEPTH(2048),
      .WIDTH(512)
  ) u_sp_bank (
      .clk   (clk),
      .errors(errors[0]),
      .checks(checks[0]),
      .done  (done[0])
  );

  ram_sp_check #(
      .DEPTH(256),
      .WIDTH(256)
  ) u_sp_bias (
      .clk   (clk),
      .errors(errors[1]),
      .checks(checks[1]),
      .done  (done[1])
  );

  ram_sp_check #(
      .DEPTH(48),
      .WIDTH(300)
  ) u_sp_ragged (
      .clk   (clk),
      .errors(errors[2]),
      .checks(checks[2]),
      .done  (done[2])
  );

  ram_sp_check #(
      .DEPTH(40),
      .WIDTH(100)
  ) u_sp_flops (
      .clk   (clk),
      .errors(errors[3]),
      .checks(checks[3]),
      .done  (done[3])
  );

  ram_2p_check #(
      .DEPTH(64),
      .WIDTH(528)
  ) u_2p_tag (
      .clk   (clk),
      .errors(errors[4]),
      .checks(checks[4]),
      .done  (done[4])
  );

  ram_2p_check #(
      .DEPTH(32),
      .WIDTH(576)
  ) u_2p_store (
      .clk   (clk),
      .errors(errors[5]),
      .checks(checks[5]),
      .done  (done[5])
  );

  ram_2p_check #(
      .DEPTH(200),
      .WIDTH(70)
  ) u_2p_ragged (
      .clk   (clk),
      .errors(errors[6]),
      .checks(checks[6]),
      .done  (done[6])
  );

  ram_2p_check #(
      .DEPTH(16),
      .WIDTH(64)
  ) u_2p_flops (
      .clk   (clk),
      .errors(errors[7]),
      .checks(checks[7]),
      .done  (done[7])
  );

  ram_2p_check #(
      .DEPTH(8),
      .WIDTH(15)
  ) u_2p_tiny (
      .clk   (clk),
      .errors(errors[8]),
      .checks(checks[8]),
      .done  (done[8])
  );

  initial begin
    int total_errors;
    // the checkers clear their done flags at time zero, which may come after this block starts
    @(negedge clk);
    wait (done.and());
    total_errors = 0;
    for (int i = 0; i < CHECKERS; i++) begin
      total_errors += errors[i];
      if (checks[i] < 1000) begin
        total_errors++;
        $error("checker %0d compared only %0d reads", i, checks[i]);
      end
    end
    if (total_errors != 0) $fatal(1, "%0d errors", total_errors);
    $display("PASS");
    $finish;
  end

endmodule
