[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang bk_pkg.sv bk_rr_arb.sv bk_mshr_pick.sv bk_mshr_wait.sv bk_mshr_replay.sv replay_order_formal.sv --top replay_order_formal
prep -top replay_order_formal

[files]
../../../rtl/bk_pkg.sv
../../../rtl/bk_rr_arb.sv
../../../rtl/bk_mshr_pick.sv
../../../rtl/bk_mshr_wait.sv
../../../rtl/bk_mshr_replay.sv
replay_order_formal.sv
