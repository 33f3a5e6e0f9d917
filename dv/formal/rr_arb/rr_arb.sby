[options]
mode prove

[engines]
abc pdr

[script]
read_slang bk_rr_arb.sv rr_arb_formal.sv --top rr_arb_formal
prep -top rr_arb_formal

[files]
../../../rtl/bk_rr_arb.sv
rr_arb_formal.sv
