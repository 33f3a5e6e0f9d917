rtl/bk_home_pkg.sv
rtl/bk_home_regs.sv
dv/unit/home_regs/tb_home_regs.sv
