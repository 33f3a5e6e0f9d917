rtl/bk_pkg.sv
rtl/bk_fifo.sv
rtl/bk_rr_arb.sv
rtl/bk_mshr_pick.sv
rtl/bk_mshr_alloc.sv
rtl/bk_mshr_wait.sv
rtl/bk_mshr_fill.sv
rtl/bk_mshr_send.sv
rtl/bk_mshr_replay.sv
rtl/bk_mshr_entries.sv
rtl/bk_mshr.sv
dv/unit/mshr/mshr_env.sv
dv/unit/mshr/tb_mshr.sv
