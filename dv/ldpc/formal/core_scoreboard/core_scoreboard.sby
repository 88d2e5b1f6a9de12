[tasks]
bmc
cover

[options]
multiclock on
bmc: mode bmc
bmc: depth 28
cover: mode cover
cover: depth 30

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -D SOP_LDPC_LANES=32 --top core_scoreboard_formal sop_ldpc_pkg.sv sop_ram_1r1w.sv sop_clock_gate.sv sop_ldpc_core_replay.sv sop_ldpc_core.sv core_scoreboard_formal.sv
read_verilog -formal core_scoreboard_clock.v
prep -top core_scoreboard_clock

[files]
../../../../rtl/ldpc/sop_ldpc_pkg.sv
../../../../rtl/sop_ram_1r1w.sv
../../../../rtl/sop_clock_gate.sv
../../../../rtl/ldpc/sop_ldpc_core_replay.sv
../../../../rtl/ldpc/sop_ldpc_core.sv
core_scoreboard_formal.sv
core_scoreboard_clock.v
