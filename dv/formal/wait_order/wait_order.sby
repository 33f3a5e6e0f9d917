[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang bk_pkg.sv bk_mshr_wait.sv wait_order_formal.sv --top wait_order_formal
prep -top wait_order_formal

[files]
../../../rtl/bk_pkg.sv
../../../rtl/bk_mshr_wait.sv
wait_order_formal.sv
