[gold]
read_slang -DSYNTHESIS -DSOP_LDPC_LANES=32 gold/rtl/ldpc/sop_ldpc_pkg.sv gold/rtl/ldpc/sop_ldpc_shift_hold.sv gold/rtl/ldpc/sop_ldpc_shift_lane.sv gold/rtl/ldpc/sop_ldpc_shift.sv --top sop_ldpc_shift
prep -top sop_ldpc_shift
flatten

[gate]
read_slang -DSYNTHESIS -DSOP_LDPC_LANES=32 rtl/ldpc/sop_ldpc_pkg.sv rtl/ldpc/sop_ldpc_shift_hold.sv rtl/ldpc/sop_ldpc_shift_lane.sv rtl/ldpc/sop_ldpc_shift.sv --top sop_ldpc_shift
prep -top sop_ldpc_shift
flatten

[match *]
gold-nomatch g_*

[partition *]
merge *

[strategy sat]
use sat
depth 1
