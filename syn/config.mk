# SOP_BLOCK=ldpc selects the LDPC decoder, SOP_BLOCK=cfe the control-channel front end,
# otherwise the polar decoder is built
ifeq ($(SOP_BLOCK),cfe)
export DESIGN_NAME = sop_cfe_top
export DESIGN_NICKNAME = soursop_cfe
export VERILOG_FILES = $(shell sed -n 's#^rtl/#$(SOP_ROOT)/rtl/#p' $(SOP_ROOT)/rtl/cfe/sop_cfe_top.f)
else ifeq ($(SOP_BLOCK),ldpc)
export DESIGN_NAME = sop_ldpc_top
export DESIGN_NICKNAME = soursop_ldpc
export VERILOG_FILES = $(shell sed -n 's#^rtl/#$(SOP_ROOT)/rtl/#p' $(SOP_ROOT)/rtl/ldpc/sop_ldpc_top.f)
else
export DESIGN_NAME = sop_top
export DESIGN_NICKNAME = soursop
export VERILOG_FILES = $(shell sed -n 's#^rtl/#$(SOP_ROOT)/rtl/#p' $(SOP_ROOT)/rtl/sop_top.f)
endif
export PLATFORM = asap7

export SYNTH_HDL_FRONTEND = slang
export VERILOG_DEFINES = -DSOP_ASAP7_MACROS
# a reduced LDPC build for a quick look, make synth BLOCK=ldpc SOP_LDPC_LANES=64
ifneq ($(SOP_LDPC_LANES),)
  export VERILOG_DEFINES += -DSOP_LDPC_LANES=$(SOP_LDPC_LANES)
endif
export SDC_FILE = $(SOP_ROOT)/syn/constraint.sdc

export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=
export SYNTH_HIERARCHICAL = 1

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

ifeq ($(SOP_BLOCK),cfe)
SOP_MACROS = fakeregfile_64x64 fakeregfile_128x64 fakeram7_2048x39 fakeram_256x64 fakeram7_256x32
else ifeq ($(SOP_BLOCK),ldpc)
SOP_MACROS = fakeregfile_64x64 fakeregfile_128x64 fakeram7_64x256 fakeram7_2048x39 fakeram_256x64
else
SOP_MACROS = fakeregfile_64x64 fakeram7_256x32 fakeram_512x8
endif
export ADDITIONAL_LEFS = $(foreach macro,$(SOP_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(SOP_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60

# the constant tables are read as ROMs of up to 6,144 bits, which become logic, not flops
export SYNTH_MEMORY_MAX_BITS = 8192

# the base-graph ROM holds the shift values of eight set indices, about 23,000 bits for base graph 1
ifeq ($(SOP_BLOCK),ldpc)
  export SYNTH_MEMORY_MAX_BITS = 32768
endif

# the selection network routes densely
ifeq ($(DESIGN_NAME),sop_select)
  export CORE_UTILIZATION = 35
endif

# the survivor-history macro is taller than the core at the default utilization
ifeq ($(DESIGN_NAME),sop_pathmem)
  export CORE_UTILIZATION = 35
endif

# extraction after routing left flop-to-macro hold paths of these units up to 3 ps
# short at the BC corner, so their hold is repaired with a margin
ifneq ($(filter $(DESIGN_NAME),sop_pathmem sop_pattern sop_ldpc_host),)
  export HOLD_SLACK_MARGIN = 20
endif

# the LDPC rate recovery's output pins missed hold at BC by 14 ps after routing
ifeq ($(DESIGN_NAME),sop_ldpc_ratercv)
  export HOLD_SLACK_MARGIN = 40
endif

# routing took about 8 ps from the lanes' setup slack at WC, on the path from the
# APP input through a lane's V2C adder, and about 21 ps from their hold at BC into
# the record memory's write enable, so both are repaired with a margin
ifeq ($(DESIGN_NAME),sop_ldpc_lanes)
  export SETUP_SLACK_MARGIN = 40
  export HOLD_SLACK_MARGIN = 50
endif

# the LDPC units' clock trees are built without sink clustering. Neither form closed
# hold at the HARQ banks or the core's APP memory under the macro placer's floorplans,
# whose far clock pins drew the macro clock buffers away from their sinks. The hand
# floorplans below mend that for the HARQ unit. The core still leaves hold unrepaired
# after clock-tree synthesis (README, known issues).
ifeq ($(SOP_BLOCK),ldpc)
  export CTS_ARGS = -repair_clock_nets
endif

# the core's ports at LANES = 384 need a longer die edge than its cells do. At that
# size its memory tiles and the pins of its clock-gated register banks are placed by
# hand, to keep their clock trees short and alike
ifeq ($(DESIGN_NAME),sop_ldpc_core)
  export CORE_UTILIZATION = 20
  ifeq ($(SOP_LDPC_LANES),)
    export MACRO_PLACEMENT_TCL = $(SOP_ROOT)/syn/sop_ldpc_core_macros.tcl
    export IO_CONSTRAINTS = $(SOP_ROOT)/syn/sop_ldpc_core_pins.tcl
  endif
endif

# the front end is floorplanned by hand. The default die put the clock pin and the macro
# clock pins far from the registers, and the chip pins, timed from i_clk, paid for the
# insertion delay with hold buffers at the inputs and setup at the outputs.
ifeq ($(DESIGN_NAME),sop_cfe_top)
  export CORE_UTILIZATION =
  export DIE_AREA = 0 0 231 388
  export CORE_AREA = 1.08 1.08 229.92 386.88
  export MACRO_PLACEMENT_TCL = $(SOP_ROOT)/syn/cfe_macros.tcl
  export IO_CONSTRAINTS = $(SOP_ROOT)/syn/cfe_pins.tcl
  # dummy loads added to balance sink clusters could not be legalized next to the macros
  export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -dont_use_dummy_load
  export PLACE_PINS_ARGS = -exclude top:0-204 -exclude bottom:0-204 -exclude left:0-169 -exclude left:219-388
endif

# the HARQ banks are placed by hand, so that their clock pins sit next to the cells
ifeq ($(DESIGN_NAME),sop_ldpc_harq)
  export CORE_UTILIZATION =
  export DIE_AREA = 0 0 285.6 375.6
  export CORE_AREA = 1.08 1.08 284.52 374.52
  export MACRO_PLACEMENT_TCL = $(SOP_ROOT)/syn/sop_ldpc_harq_macros.tcl
  # without a margin, repair after global routing left the worst hold path 0.03 ps
  # from failing, at a data input of the first-touch table
  export HOLD_SLACK_MARGIN = 20
endif

export POST_FINAL_REPORT_TCL = $(SOP_ROOT)/syn/pnr_checks.tcl
