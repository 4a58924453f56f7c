# Unit layout of Akebia-EC and Akebia-RC in ASAP7
# DESIGN_NAME, SYNTH_NETLIST_FILES and NUM_CORES come with each unit's run.

export PLATFORM = asap7
export DESIGN_NICKNAME = $(DESIGN_NAME)
export SDC_FILE = $(dir $(DESIGN_CONFIG))constraints.sdc

# slow corner for the steps, both corners for timing and repair
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros of the RAM wrapper in both blocks. Their Liberty files have one
# corner, which serves both.
RAM_MACROS = fakeram7_64x256 fakeram7_256x256 fakeram7_256x32
export ADDITIONAL_LEFS = $(foreach ram,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(ram).lef)
export ADDITIONAL_LIBS = $(foreach ram,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(ram).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# floorplan and placement
export CORE_UTILIZATION = 35
export PLACE_DENSITY = 0.60

# Some units have thousands of port bits (the macroblock store 6,166, the
# header writer 5,120), more than their die edge holds on one layer each way,
# so pins go on two, and a margin of 10 um around the core lengthens the edge.
# Pins on every track instead left shorts at the edge that the router did not
# clear.
export CORE_MARGIN = 10
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7

# Repair every failing endpoint, not only the worst share of them.
export TNS_END_PERCENT = 100

# Hold is repaired on estimated wires and then timed on extracted ones,
# which took up to a few picoseconds back at the fast corner, so repair aims
# 20 ps past zero.
export HOLD_SLACK_MARGIN = 20

# hooks
export PRE_CTS_TCL = $(dir $(DESIGN_CONFIG))tree_constraints.tcl
export POST_CTS_TCL = $(dir $(DESIGN_CONFIG))hold_repair.tcl
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))unit_report.tcl
