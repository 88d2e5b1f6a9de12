rtl/sop_pkg.sv
rtl/sop_tables_pkg.sv
rtl/sop_pattern_pkg.sv
rtl/sop_ram_1r1w.sv
rtl/sop_ram_1rw.sv
rtl/sop_clock_gate.sv
rtl/sop_fifo.sv
rtl/sop_host_regs.sv
rtl/sop_host_seq.sv
rtl/sop_host_result.sv
rtl/sop_host.sv
rtl/sop_ratercv.sv
rtl/sop_pattern_eligible.sv
rtl/sop_pattern_setup.sv
rtl/sop_pattern_stream.sv
rtl/sop_pattern.sv
rtl/sop_scu_pe_adder.sv
rtl/sop_scu_pe_output.sv
rtl/sop_scu_pe.sv
rtl/sop_scu_llrmem.sv
rtl/sop_scu_psum.sv
rtl/sop_scu.sv
rtl/sop_pathmem.sv
rtl/sop_select_net.sv
rtl/sop_select.sv
rtl/sop_crc.sv
rtl/sop_top.sv
