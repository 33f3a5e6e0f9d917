[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS bk_pkg.sv bk_evict_track.sv evict_track_formal.sv --top evict_track_formal
prep -flatten -top evict_track_formal
memory_map
opt -fast

[files]
../../../rtl/bk_pkg.sv
../../../rtl/bk_evict_track.sv
evict_track_formal.sv
