module tb_home_tt_chain;

  tb_home_tt u_bench ();

endmodule
