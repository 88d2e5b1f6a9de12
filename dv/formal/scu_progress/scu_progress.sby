[tasks]
n32 prove
n64 prove

[options]
prove: mode prove
prove: depth 8

[engines]
smtbmc yices

[script]
n32: read_slang -D SYNTHESIS -D FORMAL -G N_LOG=5 --top scu_progress_formal sop_pkg.sv sop_clock_gate.sv sop_ram_1r1w.sv sop_scu_pe_adder.sv sop_scu_pe_output.sv sop_scu_pe.sv sop_scu_llrmem.sv sop_scu_psum.sv sop_scu.sv scu_progress_formal.sv
n64: read_slang -D SYNTHESIS -D FORMAL -G N_LOG=6 --top scu_progress_formal sop_pkg.sv sop_clock_gate.sv sop_ram_1r1w.sv sop_scu_pe_adder.sv sop_scu_pe_output.sv sop_scu_pe.sv sop_scu_llrmem.sv sop_scu_psum.sv sop_scu.sv scu_progress_formal.sv
prep -top scu_progress_formal

[files]
../../../rtl/sop_pkg.sv
../../../rtl/sop_clock_gate.sv
../../../rtl/sop_ram_1r1w.sv
../../../rtl/sop_scu_pe_adder.sv
../../../rtl/sop_scu_pe_output.sv
../../../rtl/sop_scu_pe.sv
../../../rtl/sop_scu_llrmem.sv
../../../rtl/sop_scu_psum.sv
../../../rtl/sop_scu.sv
scu_progress_formal.sv
