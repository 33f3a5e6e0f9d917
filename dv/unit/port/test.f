rtl/bk_pkg.sv
rtl/bk_port_pkg.sv
rtl/bk_fifo.sv
rtl/bk_ram_2p.sv
rtl/bk_data_sched.sv
rtl/bk_port_hazard.sv
rtl/bk_port_check.sv
rtl/bk_port_claim.sv
rtl/bk_port_pick.sv
rtl/bk_port_arb.sv
rtl/bk_port_ingress.sv
rtl/bk_port_sdb.sv
rtl/bk_port_rsp.sv
rtl/bk_port.sv
dv/unit/port/port_env.sv
dv/unit/port/arb_env.sv
dv/unit/port/sched_env.sv
dv/unit/port/tb_port.sv
