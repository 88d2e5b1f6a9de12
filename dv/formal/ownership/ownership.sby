[tasks]
prove
cover

[options]
multiclock on
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 30

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL --top ownership_formal sop_pkg.sv sop_clock_gate.sv sop_ram_1rw.sv sop_pathmem.sv ownership_formal.sv
prep -top ownership_formal

[files]
../../../rtl/sop_pkg.sv
../../../rtl/sop_clock_gate.sv
../../../rtl/sop_ram_1rw.sv
../../../rtl/sop_pathmem.sv
ownership_formal.sv
