module tb_home_ref;

  import "DPI-C" function int bkh_ref_selftest();

  initial begin
    if (bkh_ref_selftest() != 0) $fatal(1, "home reference model self-test failed");
    $display("PASS");
    $finish;
  end

endmodule
