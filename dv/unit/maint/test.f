rtl/bk_pkg.sv
rtl/bk_maint.sv
dv/unit/maint/tb_maint.sv
