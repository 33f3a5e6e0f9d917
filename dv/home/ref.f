dv/home/tb_home_ref.sv
