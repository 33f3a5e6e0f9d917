rtl/bk_pkg.sv
rtl/bk_fifo.sv
rtl/bk_rr_arb.sv
rtl/bk_ram_2p.sv
rtl/bk_host_req.sv
rtl/bk_host_rsp.sv
rtl/bk_host_snp.sv
rtl/bk_host.sv
dv/unit/host/host_env.sv
dv/unit/host/tb_host.sv
