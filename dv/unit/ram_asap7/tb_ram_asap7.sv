module tb_ram_asap7;

  tb_ram u_bench ();

endmodule
