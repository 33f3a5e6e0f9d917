[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS bk_pkg.sv bk_evict_plru.sv bk_tag_state.sv bk_tag_decide.sv tag_state_formal.sv --top tag_state_formal
prep -flatten -top tag_state_formal
memory_map
opt -fast

[files]
../../../rtl/bk_pkg.sv
../../../rtl/bk_evict_plru.sv
../../../rtl/bk_tag_state.sv
../../../rtl/bk_tag_decide.sv
tag_state_formal.sv
