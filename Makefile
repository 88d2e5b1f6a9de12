BUILD ?= build

# Verilator's C++ compiles go through ccache where it is installed. The cache is in the
# build folder, so an empty HOME works, and with the base folder set the mutants' copies
# of the tree under the build folder hit the entries of the first build.
export OBJCACHE ?= $(if $(shell command -v ccache),ccache)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
PYTHON ?= python3
JOBS ?= 4

# every target runs each block named here, BLOCK=polar, BLOCK=ldpc or BLOCK=cfe for one of them
BLOCK ?= polar ldpc cfe

RTL_LIST := rtl/sop_top.f
LDPC_LIST := rtl/ldpc/sop_ldpc_top.f
CFE_LIST := rtl/cfe/sop_cfe_top.f

# the table packages are written by scripts/gen_tables.py and scripts/gen_ldpc_tables.py,
# so their layout is left as generated
FORMAT_FILES := $(filter-out rtl/sop_tables_pkg.sv,$(wildcard rtl/*.sv)) $(sort $(shell find dv -name '*.sv' -not -path 'dv/ldpc/*' -not -path 'dv/cfe/*'))
LDPC_FORMAT_FILES := $(filter-out rtl/ldpc/sop_ldpc_tables_pkg.sv,$(wildcard rtl/ldpc/*.sv)) $(sort $(shell find dv/ldpc -name '*.sv'))
CFE_FORMAT_FILES := $(wildcard rtl/cfe/*.sv) $(sort $(shell find dv/cfe -name '*.sv'))

# layout runs one unit at a time, UNIT=sop_scu for one of them
UNITS := sop_scu sop_select sop_crc sop_pathmem sop_ratercv sop_pattern sop_host
UNIT ?= $(UNITS)

# the lanes and the shift network are laid out at a reduced lane count, unit:lanes
LDPC_UNITS := sop_ldpc_harq sop_ldpc_core sop_ldpc_ratercv sop_ldpc_graph sop_ldpc_output sop_ldpc_host \
  sop_ldpc_shift:96 sop_ldpc_lanes:32
LDPC_UNIT ?= $(LDPC_UNITS)

TARGETS := lint elab test formal coverage mutants synth gls pnr accuracy tables

.PHONY: all clean $(TARGETS) $(foreach target,$(TARGETS),$(target)-polar $(target)-ldpc $(target)-cfe)

all: lint elab test

$(foreach target,$(TARGETS),$(eval $(target): $(addprefix $(target)-,$(BLOCK))))

tables-polar:
	$(PYTHON) scripts/gen_tables.py rtl/sop_tables_pkg.sv

tables-ldpc:
	$(PYTHON) scripts/gen_ldpc_tables.py rtl/ldpc/sop_ldpc_tables_pkg.sv

tables-cfe:
	@echo "$@: the control-channel front end has no generated table"

lint-polar:
	verilator --lint-only -Wall --top-module sop_top -f $(RTL_LIST)
	slang --top sop_top -f $(RTL_LIST)
	slang --top sop_top -DSYNTHESIS -DSOP_ASAP7_MACROS syn/asap7_macros.sv -f $(RTL_LIST)
	@status=0; \
	for file in $(FORMAT_FILES); do \
	  verible-verilog-format --verify $$file || status=1; \
	done; \
	exit $$status

lint-ldpc:
	verilator --lint-only -Wall --top-module sop_ldpc_top -f $(LDPC_LIST)
	verilator --lint-only -Wall --top-module sop_ldpc_top +define+SOP_LDPC_LANES=64 -f $(LDPC_LIST)
	slang --top sop_ldpc_top -f $(LDPC_LIST)
	slang --top sop_ldpc_top -DSYNTHESIS -DSOP_ASAP7_MACROS syn/asap7_macros.sv -f $(LDPC_LIST)
	verilator --lint-only -Wall --timing --top-module sop_ldpc_tb_top -f $(LDPC_LIST) -f dv/ldpc/tb/tb.f
	verilator --lint-only -Wall --timing --top-module sop_ldpc_tb_top +define+SOP_LDPC_LANES=64 -f $(LDPC_LIST) -f dv/ldpc/tb/tb.f
	@status=0; \
	for file in $(LDPC_FORMAT_FILES); do \
	  verible-verilog-format --verify $$file || status=1; \
	done; \
	exit $$status

lint-cfe:
	verilator --lint-only -Wall --top-module sop_cfe_top -f $(CFE_LIST)
	slang --top sop_cfe_top -f $(CFE_LIST)
	slang --top sop_cfe_top -DSYNTHESIS -DSOP_ASAP7_MACROS syn/asap7_macros.sv -f $(CFE_LIST)
	@status=0; \
	for file in $(CFE_FORMAT_FILES); do \
	  verible-verilog-format --verify $$file || status=1; \
	done; \
	exit $$status
	@if [ ! -f dv/cfe/tb/tb.f ]; then \
	  echo "$@: dv/cfe/tb/tb.f is missing, the front end's testbench cannot be linted"; \
	  exit 1; \
	fi
	verilator --lint-only -Wall --timing --top-module sop_cfe_tb_top -f $(CFE_LIST) -f dv/cfe/tb/tb.f

elab-polar:
	bash scripts/elab.sh $(BUILD)

elab-ldpc:
	bash scripts/elab.sh $(BUILD)/ldpc ldpc

elab-cfe:
	bash scripts/elab.sh $(BUILD)/cfe cfe

test-polar:
	bash scripts/run_tests.sh $(BUILD)

test-ldpc:
	bash scripts/run_tests.sh $(BUILD)/ldpc dv/ldpc/tests.list $(JOBS)

test-cfe:
	bash scripts/run_tests.sh $(BUILD)/cfe dv/cfe/tests.list $(JOBS)

formal-polar:
	bash scripts/run_formal.sh $(BUILD)

coverage-polar:
	bash scripts/run_coverage.sh $(BUILD)

mutants-polar:
	bash scripts/run_mutants.sh $(BUILD)

synth-polar:
	bash syn/run_synth.sh $(BUILD)

synth-ldpc:
	bash syn/run_synth.sh $(BUILD)/ldpc ldpc

synth-cfe:
	bash syn/run_synth.sh $(BUILD)/cfe cfe

gls-polar:
	bash scripts/run_gls.sh $(BUILD)

gls-ldpc:
	bash scripts/run_ldpc_gls.sh $(BUILD)/ldpc

pnr-polar:
	bash syn/run_pnr.sh $(BUILD) polar $(UNIT)

coverage-ldpc:
	bash scripts/run_ldpc_coverage.sh $(BUILD)/ldpc

formal-ldpc:
	bash scripts/run_ldpc_formal.sh $(BUILD)/ldpc

mutants-ldpc:
	bash scripts/run_mutants.sh --block ldpc $(BUILD)/ldpc

pnr-ldpc:
	bash syn/run_pnr.sh $(BUILD)/ldpc ldpc $(LDPC_UNIT)

formal-cfe:
	bash scripts/run_cfe_formal.sh $(BUILD)/cfe

coverage-cfe:
	bash scripts/run_cfe_coverage.sh $(BUILD)/cfe

mutants-cfe:
	bash scripts/run_mutants.sh --block cfe $(BUILD)/cfe

pnr-cfe:
	bash syn/run_pnr.sh $(BUILD)/cfe cfe sop_cfe_top

# the front end's netlist run is not built yet and fails, so that a default run
# never passes without it
gls-cfe:
	@echo "$@: not built yet for the control-channel front end"
	@exit 1

accuracy-ldpc:
	$(PYTHON) dv/ldpc/model/accuracy.py --processes 3

accuracy-cfe:
	cd dv/cfe/model && $(PYTHON) accuracy.py --processes 3

accuracy-polar:
	cd dv/model && $(PYTHON) accuracy.py --processes $(JOBS) --frames 1500 --config 40,432
	cd dv/model && $(PYTHON) accuracy.py --processes $(JOBS) --frames 1500 --config 140,1728

clean:
	rm -rf $(BUILD)
