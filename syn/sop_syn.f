syn/asap7_macros.sv
rtl/sop_pkg.sv
rtl/sop_tables_pkg.sv
rtl/sop_ram_1r1w.sv
rtl/sop_ram_1rw.sv
rtl/sop_clock_gate.sv
rtl/sop_host.sv
rtl/sop_ratercv.sv
rtl/sop_pattern.sv
rtl/sop_scu.sv
rtl/sop_pathmem.sv
rtl/sop_select.sv
rtl/sop_crc.sv
rtl/sop_top.sv
