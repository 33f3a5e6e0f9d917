rtl/bk_home_pkg.sv
rtl/bk_fifo.sv
rtl/bk_rr_arb.sv
rtl/bk_ram_2p.sv
rtl/bk_home_tt_pkg.sv
rtl/bk_home_tt_pick.sv
rtl/bk_home_tt_entry.sv
rtl/bk_home_tt_match.sv
rtl/bk_home_tt_mem.sv
rtl/bk_home_tt_respq.sv
rtl/bk_home_tt_resp.sv
rtl/bk_home_tt_slots.sv
rtl/bk_home_tt_wake.sv
rtl/bk_home_snp_agent.sv
rtl/bk_home_snp.sv
rtl/bk_home_tt.sv
dv/unit/home_tt/tb_home_tt.sv
dv/unit/home_tt_chain/tb_home_tt_chain.sv
