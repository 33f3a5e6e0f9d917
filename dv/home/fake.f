+incdir+dv/home
rtl/bk_home_pkg.sv
dv/home/fake/bk_home.sv
dv/home/bk_home_tb_pkg.sv
dv/home/bk_home_tb_agent.sv
dv/home/bk_home_tb_mem.sv
dv/home/bk_home_tb_apb.sv
dv/home/tb_home.sv
dv/home/tb_home_small.sv
