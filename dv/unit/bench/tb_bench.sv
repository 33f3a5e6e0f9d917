// the bench against its behavioural stand-in for the block, so that its own models are tested without the RTL
module tb_bench;

  tb_top #(
      .FAKE(1),
      .DEFAULT_TEST("rand_share")
  ) u_top ();

endmodule
