rtl/bk_pkg.sv
dv/tb/bk_tb_pkg.sv
dv/tb/bk_tb_mem.sv
dv/unit/mem_model/tb_mem_model.sv
