rtl/bk_pkg.sv
rtl/bk_rr_arb.sv
dv/unit/rr_arb/rr_arb_check.sv
dv/unit/rr_arb/tb_rr_arb.sv
