rtl/bk_pkg.sv
rtl/bk_ram_sp.sv
rtl/bk_fifo.sv
rtl/bk_rr_arb.sv
rtl/bk_mem_axi_rd.sv
rtl/bk_mem_axi_wr.sv
rtl/bk_mem_bias.sv
rtl/bk_mem_flip.sv
rtl/bk_mem.sv
dv/unit/mem/mem_env.sv
dv/unit/mem/tb_mem.sv
