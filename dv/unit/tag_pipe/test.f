rtl/bk_pkg.sv
rtl/bk_ram_2p.sv
rtl/bk_evict_plru.sv
rtl/bk_tag_state.sv
rtl/bk_tag_decide.sv
rtl/bk_tag_pipe.sv
dv/unit/tag_pipe/tag_pipe_env.sv
dv/unit/tag_pipe/tb_tag_pipe.sv
