rtl/bk_home_pkg.sv
rtl/bk_rst_sync.sv
rtl/bk_ram_sp.sv
rtl/bk_ram_2p.sv
rtl/bk_fifo.sv
rtl/bk_rr_arb.sv
rtl/bk_home_sf_tags.sv
rtl/bk_home_sf_plru.sv
rtl/bk_home_sf_touch.sv
rtl/bk_home_sf_victim.sv
rtl/bk_home_sf_banks.sv
rtl/bk_home_dir_page.sv
rtl/bk_home_dir_flip.sv
rtl/bk_home_dir_pick.sv
rtl/bk_home_dir_fwd.sv
rtl/bk_home_dir_decide.sv
rtl/bk_home_dir.sv
rtl/bk_home_db_room.sv
rtl/bk_home_db.sv
rtl/bk_home_mem_ids.sv
rtl/bk_home_mem_rd.sv
rtl/bk_home_mem_wr.sv
rtl/bk_home_mem.sv
rtl/bk_home_in_queue.sv
rtl/bk_home_in_req.sv
rtl/bk_home_in_srsp.sv
rtl/bk_home_in.sv
rtl/bk_home_rsp_chan.sv
rtl/bk_home_rsp.sv
rtl/bk_home_regs.sv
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
rtl/bk_home.sv
