[tasks]
prove
cover

[options]
multiclock on
prove: mode prove
prove: depth 16
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top host_order_formal sop_pkg.sv sop_clock_gate.sv sop_ram_1r1w.sv sop_fifo.sv sop_host_seq.sv sop_host_result.sv sop_host_regs.sv sop_host.sv host_order_formal.sv
read_verilog -formal host_order_clock.v
prep -top host_order_clock

[files]
../../../rtl/sop_pkg.sv
../../../rtl/sop_clock_gate.sv
../../../rtl/sop_ram_1r1w.sv
../../../rtl/sop_fifo.sv
../../../rtl/sop_host_seq.sv
../../../rtl/sop_host_result.sv
../../../rtl/sop_host_regs.sv
../../../rtl/sop_host.sv
host_order_formal.sv
host_order_clock.v
