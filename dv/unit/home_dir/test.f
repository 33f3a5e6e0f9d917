rtl/bk_home_pkg.sv
rtl/bk_ram_sp.sv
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
dv/unit/home_dir/home_dir_env.sv
dv/unit/home_dir/tb_home_dir.sv
