rtl/bk_pkg.sv
rtl/bk_fifo.sv
dv/unit/fifo/fifo_check.sv
dv/unit/fifo/tb_fifo.sv
