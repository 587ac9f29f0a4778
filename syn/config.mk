DKD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
DKD_BLOCK ?= dkd_top

export PLATFORM = asap7
export DESIGN_NAME = $(DKD_BLOCK)
export DESIGN_NICKNAME = $(DKD_BLOCK)

# sources from the flattened list that syn.mk writes
export VERILOG_FILES = $(shell sed -n 's|^\(rtl/.*\.v\)$$|$(DKD_ROOT)/\1|p' $(DKD_ROOT)/build/syn/files.lst)
export VERILOG_INCLUDE_DIRS = $(DKD_ROOT)/rtl/include
export VERILOG_DEFINES = -D DKD_RAM_MACRO
export SDC_FILE = $(DKD_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# Modules above the platform's keep size are mapped one by one, which brings the
# full top through ABC in a fraction of the flat run time. The netlist keeps
# every cell and macro, only the module boundaries stay.
export SYNTH_HIERARCHICAL = 1
# One mapping pass instead of the five of the speed script, because with the
# speed script ABC spent more than 20 minutes on the first predictor half alone.
export ABC_AREA = 1

# macros
DKD_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram7_256x34 fakeram7_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(DKD_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(DKD_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export ADDER_MAP_FILE :=

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan and placement
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
export TNS_END_PERCENT = 100

# Hold margins. The routed check (route_check.tcl) once timed every net with
# its pin loads alone, because the extracted wires were not read back into the
# timer. The margins below were chosen from routed hold figures of that check,
# which were short by about the wire delay of each path. Read with the
# extracted wires, the routed hold slack at BC of the blocks laid out with
# these margins ends within a few ps of the repair margin or above it. The
# margins tighten and relax nothing, and the routed runs of syn/README.rst
# were made with them, so they stay as set.
#
# Hold is repaired to 8 ps rather than to 0.
export HOLD_SLACK_MARGIN = 8

# The I-TCM repairs its macro pins to 80 ps, as the caches do below. The
# fakeram7 data pins have a library hold time of 50 ps. With error checking
# the I-TCM holds its DMA request, read-modify-write, scrub and answer
# registers, and with every path repaired to 80 ps its clock tree step
# stopped at the resizer's buffer limit after 3,191 hold buffers on them.
ifeq ($(DKD_BLOCK),dkd_itcm)
export DKD_MACRO_HOLD_MARGIN = 80
export PRE_CTS_TCL = $(DKD_ROOT)/syn/macro_hold.tcl
export PRE_GLOBAL_ROUTE_TCL = $(DKD_ROOT)/syn/macro_hold.tcl
endif

# The D-TCM's 16 macros hang on a clock tree of their own. Built with the
# default clustering, that tree reached the far macros about 1 ns after the
# registers' clock, and the hold repair for that skew put hundreds of ps of
# buffers on the macro data nets, which the bank arbitration paths share.
# Clusters of at most two macros, balanced levels and a buffer every 40 um
# leave the macros about 400 ps late. Hold is then repaired to the default
# 8 ps at the macro pins too, and the buffer limit is raised to 50% through
# macro_hold.tcl. Setup is repaired to 300 ps, because the routed wires to the
# far macros add about 170 ps to the global route estimate, and a run with
# 150 ps ended 105.5 ps short of setup at WC.
ifeq ($(DKD_BLOCK),dkd_dtcm)
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -macro_clustering_size 2 \
	-macro_clustering_max_diameter 60 -balance_levels -distance_between_buffers 40
export SETUP_SLACK_MARGIN = 300
export DKD_MACRO_HOLD_MARGIN = 8
export PRE_CTS_TCL = $(DKD_ROOT)/syn/macro_hold.tcl
export PRE_GLOBAL_ROUTE_TCL = $(DKD_ROOT)/syn/macro_hold.tcl
endif

# The caches repair the macro pins to the same 80 ps, and their register paths
# to the margin above. With every path repaired to 80 ps, the I-cache's clock
# tree step stopped at the resizer's buffer limit after 8,735 hold buffers, on
# its valid and way flops. macro_hold.tcl gives the method.
ifneq ($(filter dkd_icache dkd_dcache,$(DKD_BLOCK)),)
export DKD_MACRO_HOLD_MARGIN = 80
export PRE_CTS_TCL = $(DKD_ROOT)/syn/macro_hold.tcl
export PRE_GLOBAL_ROUTE_TCL = $(DKD_ROOT)/syn/macro_hold.tcl
endif

# The system registers repair hold to 32 ps.
ifeq ($(DKD_BLOCK),dkd_apb_regs)
export HOLD_SLACK_MARGIN = 32
endif

# The issue outputs of the merge unit are reached from its inputs through the
# ALU and load/store arbiters in series. Setup is repaired to 30 ps on that unit,
# because a repair to 0 ps left -9.9 ps after global routing.
ifeq ($(DKD_BLOCK),dkd_merge)
export SETUP_SLACK_MARGIN = 30
endif

# The D-cache's four 2048x39 data macros are 166 um tall in a 218 um core.
# With the default 2 um halo the macro placer left a 1.1 um channel above one
# of them that the power grid could not strap (PDN-0179). A 4 um halo leaves
# the grid room between the macros and the core edge.
ifeq ($(DKD_BLOCK),dkd_dcache)
export MACRO_PLACE_HALO = 4 4
endif

# The merge unit has 2,414 ports for 11,000 cells and EX2 2,015 ports for 6,100,
# more than the die edge of a 40% utilization holds at two tracks per pin, so
# their cores are made larger. The trap unit has 5,781 ports for 29,600 cells,
# which needs the edge of a 15% core.
ifneq ($(filter dkd_merge dkd_pipe_ex2,$(DKD_BLOCK)),)
export CORE_UTILIZATION = 30
endif
ifeq ($(DKD_BLOCK),dkd_trap)
export CORE_UTILIZATION = 15
endif

# The RD stage is laid out as its own logic, about 10,000 cells, with the
# 11,838 pins of its submodules as ports (rd_glue.tcl). Its pins go on two
# layers in each direction, which fits them on the edge of a 3.5% core. On
# M4 and M5 alone they needed a 1.5% core, whose detailed routing ran out of
# the machine's 24 GB.
ifeq ($(DKD_BLOCK),dkd_pipe_rd)
export SYNTH_CANONICALIZE_TCL = $(DKD_ROOT)/syn/rd_glue.tcl
export CORE_UTILIZATION = 3.5
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
endif
