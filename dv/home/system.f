+define+BK_TB_HOME
+incdir+dv/home
-f rtl/bk_home.f
-f dv/tb/tb.f
dv/home/bk_home_tb_router.sv
dv/home/bk_home_tb_sysmem.sv
dv/home/bk_home_tb_apb.sv
