[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang bk_pkg.sv bk_port_pkg.sv bk_data_sched.sv bk_port_hazard.sv bk_port_check.sv bk_port_claim.sv bk_port_pick.sv bk_port_arb.sv slot_table_formal.sv --top slot_table_formal --unroll-limit=1000000
prep -top slot_table_formal

[files]
../../../rtl/bk_pkg.sv
../../../rtl/bk_port_pkg.sv
../../../rtl/bk_data_sched.sv
../../../rtl/bk_port_hazard.sv
../../../rtl/bk_port_check.sv
../../../rtl/bk_port_claim.sv
../../../rtl/bk_port_pick.sv
../../../rtl/bk_port_arb.sv
slot_table_formal.sv
