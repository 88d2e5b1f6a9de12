dv/ldpc/tb/sop_ldpc_tb.vlt
rtl/sop_pkg.sv
dv/tb/sop_tb_pkg.sv
dv/tb/sop_tb_axil_master.sv
dv/tb/sop_tb_result_sink.sv
dv/ldpc/tb/sop_ldpc_tb_pkg.sv
dv/ldpc/tb/sop_ldpc_tb_job_source.sv
dv/ldpc/tb/sop_ldpc_tb_llr_source.sv
dv/ldpc/tb/sop_ldpc_tb_cover.sv
dv/ldpc/tb/sop_ldpc_tb_top.sv
