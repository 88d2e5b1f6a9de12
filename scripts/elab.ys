read_slang -f rtl/sop_top.f --top sop_top --keep-hierarchy
hierarchy -check -top sop_top
proc
opt_expr -mux_undef
opt_clean
tee -o build/elab/check.log check -assert
# the clock-gate wrapper holds the only intended latch
select -assert-none t:$dlatch t:$adlatch %u t:$dlatchsr %u t:$sr %u sop_clock_gate$* %n %i
stat
