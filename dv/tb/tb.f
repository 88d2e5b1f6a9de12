dv/tb/sop_tb_pkg.sv
dv/tb/sop_tb_axil_master.sv
dv/tb/sop_tb_job_source.sv
dv/tb/sop_tb_llr_source.sv
dv/tb/sop_tb_result_sink.sv
dv/tb/sop_tb_top.sv
