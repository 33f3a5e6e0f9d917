rtl/bk_pkg.sv
rtl/bk_data_add.sv
rtl/bk_data_lane.sv
rtl/bk_data_merge.sv
dv/unit/fpadd/tb_fpadd.sv
