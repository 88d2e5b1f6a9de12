[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS gold_pkg.sv gold_ripple.sv gold_less.sv gold_select.sv gold_lane.sv --top sop_ldpc_lane
setattr -mod -unset keep_hierarchy
flatten
hierarchy -top sop_ldpc_lane
rename sop_ldpc_lane m21_gold
design -stash gold
read_slang -DSYNTHESIS gate_pkg.sv gate_ripple.sv gate_less.sv gate_select.sv gate_lane.sv --top sop_ldpc_lane
setattr -mod -unset keep_hierarchy
flatten
hierarchy -top sop_ldpc_lane
rename sop_ldpc_lane m21_gate
design -copy-from gold -as m21_gold m21_gold
read_verilog -formal -sv sop_ldpc_m21_miter.sv
logger -werror Resizing
prep -top sop_ldpc_m21_miter
setundef -zero -init

[files]
gold_pkg.sv gold/rtl/ldpc/sop_ldpc_pkg.sv
gold_ripple.sv gold/rtl/ldpc/sop_ldpc_lane_ripple.sv
gold_less.sv gold/rtl/ldpc/sop_ldpc_lane_less.sv
gold_select.sv gold/rtl/ldpc/sop_ldpc_lane_select.sv
gold_lane.sv gold/rtl/ldpc/sop_ldpc_lane.sv
gate_pkg.sv rtl/ldpc/sop_ldpc_pkg.sv
gate_ripple.sv rtl/ldpc/sop_ldpc_lane_ripple.sv
gate_less.sv rtl/ldpc/sop_ldpc_lane_less.sv
gate_select.sv rtl/ldpc/sop_ldpc_lane_select.sv
gate_lane.sv rtl/ldpc/sop_ldpc_lane.sv
sop_ldpc_m21_miter.sv dv/ldpc/mutants/sop_ldpc_m21_miter.sv
