+define+BK_ASAP7_MACROS
rtl/bk_pkg.sv
-f rtl/asap7/models.f
rtl/bk_ram_sp.sv
rtl/bk_ram_2p.sv
dv/unit/ram/ram_sp_check.sv
dv/unit/ram/ram_2p_check.sv
dv/unit/ram/tb_ram.sv
dv/unit/ram_asap7/tb_ram_asap7.sv
