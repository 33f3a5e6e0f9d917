rtl/bk_home_pkg.sv
rtl/bk_rst_sync.sv
rtl/bk_ram_sp.sv
rtl/bk_ram_2p.sv
rtl/bk_fifo.sv
rtl/bk_rr_arb.sv
