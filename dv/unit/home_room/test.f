rtl/bk_home_pkg.sv
rtl/bk_rr_arb.sv
rtl/bk_ram_2p.sv
rtl/bk_home_db_room.sv
rtl/bk_home_db.sv
dv/unit/home_room/tb_home_room.sv
