[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS bk_pkg.sv bk_fifo.sv bk_rr_arb.sv bk_evict_vb.sv bk_evict_pick.sv bk_evict_send.sv evict_vb_formal.sv --top evict_vb_formal -G PROGRESS=1 -G VICTIM_ENTRIES=1 -G PATIENCE=2 -G CAPTURE_BOUND=16 -G SEND_BOUND=32 -G IDLE_BOUND=16
prep -flatten -top evict_vb_formal
memory_map
opt -fast

[files]
../../../rtl/bk_pkg.sv
../../../rtl/bk_fifo.sv
../../../rtl/bk_rr_arb.sv
../../../rtl/bk_evict_vb.sv
../../../rtl/bk_evict_pick.sv
../../../rtl/bk_evict_send.sv
../evict_vb/evict_vb_formal.sv
