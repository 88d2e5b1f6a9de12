BUILD ?= build
PYTHON ?= python3
JOBS ?= 4

RTL_LIST := rtl/sop_top.f

# rtl/sop_tables_pkg.sv is written by scripts/gen_tables.py, so its layout is left as generated
FORMAT_FILES := $(filter-out rtl/sop_tables_pkg.sv,$(wildcard rtl/*.sv)) $(sort $(shell find dv -name '*.sv'))

# layout runs one unit at a time, UNIT=sop_scu for one of them
UNITS := sop_scu sop_select sop_crc sop_pathmem sop_ratercv sop_pattern sop_host
UNIT ?= $(UNITS)

.PHONY: all lint test elab formal coverage mutants synth gls pnr accuracy tables clean

all: lint elab test

tables:
	$(PYTHON) scripts/gen_tables.py rtl/sop_tables_pkg.sv

lint:
	verilator --lint-only -Wall --top-module sop_top -f $(RTL_LIST)
	slang --top sop_top -f $(RTL_LIST)
	slang --top sop_top -DSYNTHESIS -DSOP_ASAP7_MACROS syn/asap7_macros.sv -f $(RTL_LIST)
	@status=0; \
	for file in $(FORMAT_FILES); do \
	  verible-verilog-format --verify $$file || status=1; \
	done; \
	exit $$status

elab:
	bash scripts/elab.sh $(BUILD)

test:
	bash scripts/run_tests.sh $(BUILD)

formal:
	bash scripts/run_formal.sh $(BUILD)

coverage:
	bash scripts/run_coverage.sh $(BUILD)

mutants:
	bash scripts/run_mutants.sh $(BUILD)

synth:
	bash syn/run_synth.sh $(BUILD)

gls:
	bash scripts/run_gls.sh $(BUILD)

pnr:
	bash syn/run_pnr.sh $(BUILD) $(UNIT)

accuracy:
	cd dv/model && $(PYTHON) accuracy.py --processes $(JOBS) --frames 1500 --config 40,432
	cd dv/model && $(PYTHON) accuracy.py --processes $(JOBS) --frames 1500 --config 140,1728

clean:
	rm -rf $(BUILD)
