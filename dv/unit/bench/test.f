-f rtl/bk_cache.f
+incdir+dv/tb
dv/tb/bk_tb_pkg.sv
dv/tb/bk_tb_cover.sv
dv/tb/bk_tb_chan_sva.sv
dv/tb/bk_tb_engine.sv
dv/tb/bk_tb_host.sv
dv/tb/bk_tb_mem.sv
dv/tb/bk_tb_apb.sv
dv/tb/bk_tb_fake_cache.sv
dv/tb/bk_tb_tests.sv
dv/tb/tb_top.sv
dv/unit/bench/tb_bench.sv
