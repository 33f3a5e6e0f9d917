module tb_ref_model;

  import "DPI-C" function int bk_ref_selftest();

  initial begin
    if (bk_ref_selftest() != 0) $fatal(1, "reference model self-test failed");
    $display("PASS");
    $finish;
  end

endmodule
