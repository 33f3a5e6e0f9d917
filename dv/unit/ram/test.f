rtl/bk_pkg.sv
rtl/bk_ram_sp.sv
rtl/bk_ram_2p.sv
dv/unit/ram/ram_sp_check.sv
dv/unit/ram/ram_2p_check.sv
dv/unit/ram/tb_ram.sv
