`verilator_config
// The register and result models are reused from the polar decoder's
// testbench, so their packages come along with constants this testbench never reads.
lint_off -rule UNUSEDPARAM -file "*rtl/sop_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*dv/tb/sop_tb_pkg.sv"
