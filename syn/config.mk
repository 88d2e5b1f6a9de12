export DESIGN_NAME = sop_top
export DESIGN_NICKNAME = soursop
export PLATFORM = asap7

export SYNTH_HDL_FRONTEND = slang
export VERILOG_FILES = $(shell sed -n 's#^rtl/#$(SOP_ROOT)/rtl/#p' $(SOP_ROOT)/rtl/sop_top.f)
export VERILOG_DEFINES = -DSOP_ASAP7_MACROS
export SDC_FILE = $(SOP_ROOT)/syn/constraint.sdc

export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=
export SYNTH_HIERARCHICAL = 1

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_256x32.lef \
                         $(PLATFORM_DIR)/lef/fakeram_512x8.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram_512x8.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60

# the constant tables are read as ROMs of up to 6,144 bits, which become logic, not flops
export SYNTH_MEMORY_MAX_BITS = 8192

# the selection network routes densely
ifeq ($(DESIGN_NAME),sop_select)
  export CORE_UTILIZATION = 35
endif

# the survivor-history macro is taller than the core at the default utilization
ifeq ($(DESIGN_NAME),sop_pathmem)
  export CORE_UTILIZATION = 35
endif

# extraction after routing left flop-to-macro hold paths of these units up to 1 ps
# short at the BC corner, so their hold is repaired with a margin
ifneq ($(filter $(DESIGN_NAME),sop_pathmem sop_pattern),)
  export HOLD_SLACK_MARGIN = 20
endif

export POST_FINAL_REPORT_TCL = $(SOP_ROOT)/syn/pnr_checks.tcl
