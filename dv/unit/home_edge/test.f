rtl/bk_home_pkg.sv
rtl/bk_rst_sync.sv
rtl/bk_ram_sp.sv
rtl/bk_ram_2p.sv
rtl/bk_fifo.sv
rtl/bk_rr_arb.sv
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
dv/unit/home_edge/tb_home_edge.sv
