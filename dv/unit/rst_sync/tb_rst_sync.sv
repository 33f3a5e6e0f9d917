module tb_rst_sync;

  localparam int unsigned ROUNDS = 2000;

  logic clk = 1'b0;
  logic rst_n_in;
  logic rst_n_out;
  int   errors;
  int   edges_since_release;
  bit   released;

  always #5 clk = ~clk;

  bk_rst_sync u_dut (
      .clk      (clk),
      .rst_n_in (rst_n_in),
      .rst_n_out(rst_n_out)
  );

  // reference: low while the input is low, high from the second rising edge after release
  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      edges_since_release <= 0;
    end else if (edges_since_release < 2) begin
      edges_since_release <= edges_since_release + 1;
    end
  end

  always @(negedge clk) begin
    if (released && rst_n_out !== (edges_since_release >= 2)) begin
      errors++;
      $error("rst_n_out %b after %0d edges", rst_n_out, edges_since_release);
    end
  end

  initial begin
    errors   = 0;
    released = 1'b0;
    rst_n_in = 1'b0;
    repeat (2) @(negedge clk);
    released = 1'b1;

    for (int round = 0; round < ROUNDS; round++) begin
      // release between edges, never on one, and hold for a random time
      #($urandom_range(4, 1) + 5 * $urandom_range(1, 0));
      rst_n_in = 1'b1;
      #(10 * $urandom_range(6, 0));

      // assert at the same phase, away from both edges, and see the output fall at once
      rst_n_in = 1'b0;
      #1;
      if (rst_n_out !== 1'b0) begin
        errors++;
        $error("rst_n_out did not fall with the input");
      end
      #($urandom_range(20, 1));
      @(negedge clk);
    end

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
