[options]
mode bmc
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top select_net_formal sop_select_net.sv select_net_formal.sv
prep -top select_net_formal

[files]
../../../rtl/sop_select_net.sv
select_net_formal.sv
