# Layout of one unit on ASAP7 from its synthesized module: UNIT (tme_regs ..), BUILD (small or
# large) and UNIT_NETLIST are given on the command line
SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
MACROS := $(basename $(filter fake%,$(notdir $(shell grep -v '^//' $(SYN_DIR)../rtl/macros_sim.f))))

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(BUILD)_$(UNIT)
export SYNTH_NETLIST_FILES = $(UNIT_NETLIST)
export SDC_FILE = $(SYN_DIR)tme.sdc

# Timing at the slow and fast corners
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Memory macros, of which the netlist uses some
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(LIB_DIR)/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
# MACRO_HALO=8 widens the channels between macros placed side by side, whose pins on M4 crowd the
# router there
MACRO_HALO ?= 2
export MACRO_PLACE_HALO = $(MACRO_HALO) $(MACRO_HALO)

# Units have many ports for their size, so pins take every track on two layers each way.
# PIN_SPACING=2 leaves every other track free where the pins crowd the edge routing.
PIN_SPACING ?= 1
export PLACE_PINS_ARGS = -min_distance $(PIN_SPACING) -min_distance_in_tracks
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7

export CORE_UTILIZATION ?= 45
export PLACE_DENSITY ?= 0.60
export TNS_END_PERCENT = 100

# Design-rule repair aims 20% inside the slew and capacitance limits. The limits are checked on
# the extracted wires after routing, which load the drivers more than the placement estimate did.
export SLEW_MARGIN = 20
export CAP_MARGIN = 20

export POST_CTS_TCL = $(SYN_DIR)repair_hold.tcl
export POST_FINAL_REPORT_TCL = $(SYN_DIR)layout_checks.tcl

ifeq ($(UNIT),tme_hv)
# Hold repair aims 20 ps past zero, because the detailed routes took 14 ps to 19 ps of hold slack
# at BC from the write data of the V ring RAMs, whose clock arrives about 40 ps after that of the
# flops driving them. With 10 ps one of them missed hold by 4.2 ps.
export HOLD_SLACK_MARGIN = 20
endif

ifeq ($(UNIT),tme_rd)
# The macro placer set the two burst address macros side by side with their pins facing each
# other 5 um apart, where the router left 183 violations on M4
export MACRO_PLACEMENT_TCL = $(SYN_DIR)macros_tme_rd.tcl
endif

# tme_win: the macro placer put source and ring RAMs side by side, and the router could not fit
# the wires of their facing pins on M4. The macros stand in two columns on the west and east edges
# instead, facing the core, with a 6 um channel in front of their pins. The die is as tall as
# the eight ring RAMs of the east column and leaves the cells about 72 um between the columns.
# Pins go on the top and bottom edges only, because the macros cover the sides.
ifeq ($(UNIT),tme_win)
export CORE_UTILIZATION =
export DIE_AREA = 0 0 142.56 684.72
export CORE_AREA = 2.16 2.16 140.4 682.56
export MACRO_PLACEMENT_TCL = $(SYN_DIR)macros_tme_win.tcl
export MACRO_ROWS_HALO_X = 6
export MACRO_ROWS_HALO_Y = 2
export PLACE_PINS_ARGS = -min_distance 2 -min_distance_in_tracks -exclude left:* -exclude right:*
# Hold repair aims 20 ps past zero, because the routed wires left input paths from rd_beat_i
# short of hold by 0.4 ps at BC with no margin and by 7.8 ps at WC with 10 ps
export HOLD_SLACK_MARGIN = 20
endif

# tme_mvp: the macro placer put result RAMs side by side with their pins 1 um apart, and the
# router could not fit their wires on M4 there. The macros stand in two columns on the left and
# right edges instead, facing the core, with an 8 um channel in front of their pins. The die
# holds the macros, their channels and the cells, which fill 38% of the core. Pins go on the top
# and bottom edges only, because the macros cover the sides.
ifeq ($(UNIT),tme_mvp)
export CORE_UTILIZATION =
export DIE_AREA = 0 0 205.2 205.2
export CORE_AREA = 2.16 2.16 203.04 203.04
export MACRO_PLACEMENT_TCL = $(SYN_DIR)macros_tme_mvp.tcl
export MACRO_ROWS_HALO_X = 8
export MACRO_ROWS_HALO_Y = 2
export PLACE_PINS_ARGS = -min_distance 2 -min_distance_in_tracks -exclude left:* -exclude right:*
# Hold repair before routing aims 10 ps past zero, because the routed wires took 3.4 ps of hold
# slack at BC from a short path between the trackers' registers
export HOLD_SLACK_MARGIN = 10
endif

# tme_fme: the macro placer would set RAM macros side by side, where the router cannot reach
# their pins on M4. The 73 macros stand in four back-to-back column pairs across the core instead,
# each column's pins facing a wide channel of cells. Rows stop 4 um short of the macros so that
# the wires from the pins have room to turn, and the die is a little larger than the others' to
# give each channel room.
ifeq ($(UNIT),tme_fme)
export MACRO_PLACEMENT_TCL = $(SYN_DIR)macros_tme_fme.tcl
export MACRO_ROWS_HALO_X = 4
# Routes go up to M9. Every east-west wire crosses the column pairs, and up to M7 only M6 runs
# that way above the macros. Its overflow made the detailed router take nets of 30 um around
# detours of 300 um to 570 um, which left 2,029 slew violations after routing.
export MAX_ROUTING_LAYER = M9
# At 40% the router left 298 shorts on M6 in the channels between the column pairs
export CORE_UTILIZATION = 35
# Repair aims 30 ps past zero for hold and setup, because the detailed routes took 30 ps to
# 50 ps of hold from the patch RAM pins and the patch register inputs, and 17 ps of setup from
# the loader's next-read outputs, after a repair that aimed 10 ps and 0 ps past zero
export HOLD_SLACK_MARGIN = 30
export SETUP_SLACK_MARGIN = 30
# The detailed routes still took up to 50 ps of hold back at those pins, so the routed design is
# repaired once more on extracted wires and its touched nets are routed again. That repair aims
# 5 ps past zero, since the final extraction sees the same wires.
export POST_DETAIL_ROUTE_TCL = $(ROUTED_REPAIR_TCL)
export ROUTED_HOLD_MARGIN = 5
export ROUTED_SETUP_MARGIN = 5
endif
