rtl/bk_pkg.sv
rtl/bk_ram_sp.sv
rtl/bk_ram_2p.sv
rtl/bk_data_add.sv
rtl/bk_data_lane.sv
rtl/bk_data_merge.sv
rtl/bk_data_fill.sv
rtl/bk_data.sv
dv/unit/data/tb_data.sv
