rtl/bk_pkg.sv
rtl/bk_port_pkg.sv
rtl/bk_rst_sync.sv
rtl/bk_ram_sp.sv
rtl/bk_ram_2p.sv
rtl/bk_fifo.sv
rtl/bk_rr_arb.sv
rtl/bk_data_sched.sv
rtl/bk_port_sdb.sv
rtl/bk_port_ingress.sv
rtl/bk_port_rsp.sv
rtl/bk_port_hazard.sv
rtl/bk_port_check.sv
rtl/bk_port_claim.sv
rtl/bk_port_pick.sv
rtl/bk_port_arb.sv
rtl/bk_port.sv
rtl/bk_evict_plru.sv
rtl/bk_tag_state.sv
rtl/bk_tag_decide.sv
rtl/bk_tag_pipe.sv
rtl/bk_data_add.sv
rtl/bk_data_lane.sv
rtl/bk_data_merge.sv
rtl/bk_data_fill.sv
rtl/bk_data.sv
rtl/bk_mshr_pick.sv
rtl/bk_mshr_alloc.sv
rtl/bk_mshr_wait.sv
rtl/bk_mshr_fill.sv
rtl/bk_mshr_send.sv
rtl/bk_mshr_replay.sv
rtl/bk_mshr_entries.sv
rtl/bk_mshr.sv
rtl/bk_host_req.sv
rtl/bk_host_rsp.sv
rtl/bk_host_snp.sv
rtl/bk_host.sv
rtl/bk_mem_axi_rd.sv
rtl/bk_mem_axi_wr.sv
rtl/bk_mem_bias.sv
rtl/bk_mem_flip.sv
rtl/bk_mem.sv
rtl/bk_evict_data.sv
rtl/bk_evict_send.sv
rtl/bk_evict_vsnp.sv
rtl/bk_evict_track.sv
rtl/bk_evict_vb.sv
rtl/bk_evict_pick.sv
rtl/bk_evict.sv
rtl/bk_maint.sv
rtl/bk_regs.sv
rtl/bk_cache.sv
