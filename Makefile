BUILD ?= build
PYTHON ?= python3
JOBS ?= 4

RTL_LIST := rtl/sop_top.f
SYN_LIST := syn/sop_syn.f

.PHONY: all lint test elab formal coverage mutants synth tables clean

all: lint elab test

tables:
	$(PYTHON) scripts/gen_tables.py rtl/sop_tables_pkg.sv

lint:
	verilator --lint-only -Wall --top-module sop_top -f $(RTL_LIST)
	slang --top sop_top -f $(RTL_LIST)
	slang --top sop_top -DSYNTHESIS -DSOP_ASAP7_MACROS -f $(SYN_LIST)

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

clean:
	rm -rf $(BUILD)
