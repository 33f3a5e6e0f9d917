[options]
mode prove

[engines]
abc pdr

[script]
read_slang bk_fifo.sv fifo_formal.sv --top fifo_formal
prep -top fifo_formal

[files]
../../../rtl/bk_fifo.sv
fifo_formal.sv
