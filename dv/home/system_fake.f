+define+BK_TB_HOME
+incdir+dv/home
rtl/bk_home_pkg.sv
dv/home/fake/bk_home.sv
-f dv/tb/tb.f
dv/home/bk_home_tb_router.sv
dv/home/bk_home_tb_sysmem.sv
dv/home/bk_home_tb_apb.sv
