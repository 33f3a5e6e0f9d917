module tb_rr_arb;

  localparam int unsigned CHECKERS = 4;

  logic clk = 1'b0;
  int   errors [CHECKERS];
  int   grants [CHECKERS];
  logic done   [CHECKERS];

  always #5 clk = ~clk;

  rr_arb_check #(
      .N(1)
  ) u_n1 (
      .clk   (clk),
      .errors(errors[0]),
      .grants(grants[0]),
      .done  (done[0])
  );

  rr_arb_check #(
      .N(3)
  ) u_n3 (
      .clk   (clk),
      .errors(errors[1]),
      .grants(grants[1]),
      .done  (done[1])
  );

  rr_arb_check #(
      .N(4)
  ) u_n4 (
      .clk   (clk),
      .errors(errors[2]),
      .grants(grants[2]),
      .done  (done[2])
  );

  rr_arb_check #(
      .N(8)
  ) u_n8 (
      .clk   (clk),
      .errors(errors[3]),
      .grants(grants[3]),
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
      if (grants[i] < 5000) begin
        total_errors++;
        $error("checker %0d saw only %0d grants", i, grants[i]);
      end
    end
    if (total_errors != 0) $fatal(1, "%0d errors", total_errors);
    $display("PASS");
    $finish;
  end

endmodule
