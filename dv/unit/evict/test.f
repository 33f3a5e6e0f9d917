rtl/bk_pkg.sv
rtl/bk_ram_2p.sv
rtl/bk_fifo.sv
rtl/bk_rr_arb.sv
rtl/bk_evict_data.sv
rtl/bk_evict_send.sv
rtl/bk_evict_vsnp.sv
rtl/bk_evict_track.sv
rtl/bk_evict_vb.sv
rtl/bk_evict_pick.sv
rtl/bk_evict.sv
dv/unit/evict/evict_check.sv
dv/unit/evict/tb_evict.sv
