dv/tb/trv_tb_if.sv
dv/tb/trv_tb_pkg.sv
dv/tb/trv_tb_top.sv
