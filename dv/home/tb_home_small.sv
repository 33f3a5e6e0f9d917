module tb_home_small;
  import bk_home_pkg::*;

  tb_home #(.CFG(BKH_CFG_SMALL)) bench ();

endmodule
