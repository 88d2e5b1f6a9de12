[gold]
read_slang -DSYNTHESIS gold/rtl/sop_pkg.sv gold/rtl/sop_ram_1r1w.sv gold/rtl/sop_clock_gate.sv gold/rtl/sop_fifo.sv gold/rtl/sop_host_seq.sv --top sop_host_seq
prep -top sop_host_seq

[gate]
read_slang -DSYNTHESIS rtl/sop_pkg.sv rtl/sop_ram_1r1w.sv rtl/sop_clock_gate.sv rtl/sop_fifo.sv rtl/sop_host_seq.sv --top sop_host_seq
prep -top sop_host_seq

[strategy sat]
use sat
depth 1
