+incdir+dv/tb
dv/tb/tg_tb_pkg.sv
dv/tb/tg_tb_cover.sv
dv/tb/tg_tb_top.sv
