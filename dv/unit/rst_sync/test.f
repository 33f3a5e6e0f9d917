rtl/bk_pkg.sv
rtl/bk_rst_sync.sv
dv/unit/rst_sync/tb_rst_sync.sv
