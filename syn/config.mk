# Layout of one unit or hardened block on ASAP7 from its synthesized module: UNIT (tme_regs ..),
# BUILD (small or large) and UNIT_NETLIST are given on the command line, and for a unit with
# hardened blocks also HARD_BLOCKS and BLOCKS_HOME, the folder of the blocks' layouts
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

# Hardened blocks are placed from the abstract and the timing model of each corner that their own
# layouts wrote, and their layouts join the GDS. The flow's BLOCKS setting expects typical, fast
# and slow models, where these layouts write one for each of the corners WC and BC.
block_results = $(BLOCKS_HOME)/$(1)/results/$(PLATFORM)/$(BUILD)_$(1)/base
export ADDITIONAL_LEFS += $(foreach block,$(HARD_BLOCKS),$(call block_results,$(block))/$(block).lef)
export ADDITIONAL_GDS = $(foreach block,$(HARD_BLOCKS),$(call block_results,$(block))/6_final.gds)
WC_LIB_FILES += $(foreach block,$(HARD_BLOCKS),$(call block_results,$(block))/$(block)_WC.lib)
BC_LIB_FILES += $(foreach block,$(HARD_BLOCKS),$(call block_results,$(block))/$(block)_BC.lib)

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

# A hardened block (HARD_BLOCK=1) ends its power grid in straps on M7, and the unit that places it
# reaches them from straps on M8 (syn/pdn_hier.tcl)
ifneq ($(HARD_BLOCK)$(HARD_BLOCKS),)
export PDN_TCL = $(SYN_DIR)pdn_hier.tcl
endif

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

ifeq ($(UNIT),tme_bi)
# Hold repair aims 10 ps past zero, because the routed wires left block_i short of hold into the
# first block's sum registers by 2.1 ps at BC with no margin
export HOLD_SLACK_MARGIN = 10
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
# The tree of the tall die reached the source RAMs 174 ps and the far flops 556 ps after the edge
# at WC, and inputs held from the earliest of them took up to 30 hold buffers, which broke setup
# from job_i by 108 ps. The skew is bounded to 150 ps instead.
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -max_skew 150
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
# Hold repair before routing aims 15 ps past zero, because the routed wires took 3.4 ps of hold
# slack at BC from a short path between the trackers' registers, and the routed tree reached the
# earliest register 0.8 ps sooner, which left line_i short of hold into the line buffer RAM by
# 0.3 ps with 10 ps
export HOLD_SLACK_MARGIN = 15
endif

# tme_fme: the patch RAMs, the interpolator and the SATD are hardened blocks, laid out first. The
# three patch RAMs stand in a column on the west, the interpolator east of them with a channel of
# 120 um between for the half select and the loader, the SATD east of the interpolator and the
# table and result RAMs in one column pair above the SATD. Pins keep off the west edge, which the
# RAMs' own pins face. With the RAMs in a row along the bottom, global routing ended 126,733
# tracks over on this die and 234,523 on one of 600 um x 540 um, because the wires of equal
# write data pins ran across the row.
ifeq ($(UNIT),tme_fme)
export CORE_UTILIZATION =
export DIE_AREA = 0 0 699.84 583.2
export CORE_AREA = 2.16 2.16 697.68 581.04
export MACRO_PLACEMENT_TCL = $(SYN_DIR)macros_tme_fme.tcl
export MACRO_ROWS_HALO_X = 4
export MACRO_ROWS_HALO_Y = 4
export PLACE_PINS_ARGS = -min_distance 2 -min_distance_in_tracks -exclude left:*
# The blocks take M1 to M7, so wires between their far sides cross them on M8 and M9
export MAX_ROUTING_LAYER = M9
# Repair aims 30 ps past zero for hold and setup, and once more on the routed design with 5 ps,
# because the detailed routes took up to 50 ps of hold back from the loader's patch registers in
# the layout of the unit as a whole
export HOLD_SLACK_MARGIN = 30
export SETUP_SLACK_MARGIN = 30
export POST_DETAIL_ROUTE_TCL = $(ROUTED_REPAIR_TCL)
export ROUTED_HOLD_MARGIN = 5
export ROUTED_SETUP_MARGIN = 5
endif

# tme_fme_patch_ram: the 20 macros of a patch RAM come in three pieces of six or seven, and each
# piece fills one column pair, four macros tall, so that its enable and address registers sit
# beside their own macros. The die leaves channels of about 20 um at the edges and 38 um between
# the pairs. The pins keep off the bottom edge, so that in the column of RAMs of tme_fme the gap
# above a RAM serves its own top pins alone.
ifeq ($(UNIT),tme_fme_patch_ram)
export CORE_UTILIZATION =
export DIE_AREA = 0 0 172.8 159.84
export CORE_AREA = 2.16 2.16 170.64 157.68
export MACRO_PLACEMENT_TCL = $(SYN_DIR)macros_tme_fme_patch_ram.tcl
export MACRO_ROWS_HALO_X = 4
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks -exclude bottom:*
endif
