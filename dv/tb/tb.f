dv/tb/sop_tb_pkg.sv
dv/tb/sop_tb_top.sv
