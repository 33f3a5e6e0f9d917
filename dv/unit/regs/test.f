rtl/bk_pkg.sv
rtl/bk_data_add.sv
rtl/bk_regs.sv
dv/unit/regs/tb_regs.sv
