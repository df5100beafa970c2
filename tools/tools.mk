# Commands of the team tools, included by the Makefile
TEAM_TOOLS := poppy gatesyn laypnr eqcheck

# Macro models are trusted declarations for elaboration and stay black boxes
MACRO_MODELS := $(shell grep -v '^//' rtl/macros_sim.f)
MACRO_NAMES := $(basename $(filter fake%,$(notdir $(MACRO_MODELS))))

ELAB = gatesyn lint --rules chip --no-latches \
  $(addprefix --ours ,$(MACRO_MODELS)) $(addprefix --blackbox ,$(MACRO_NAMES))
SIM_TEST := tools/sim.sh
SIM_BUILD := tools/sim_build.sh
SYNTH = gatesyn tools/synth.tcl

# Layout runs the stock OpenROAD flow with the router in place of openroad. ROUTED_REPAIR_TCL is
# the router's repair after detailed routing, which a unit's block of syn/config.mk may hook in.
PNR_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile OPENROAD_EXE=$(shell command -v laypnr) \
  ROUTED_REPAIR_TCL=$(abspath tools/repair_routed.tcl)
EQUIV_UNIT := tools/eqcheck_unit.sh
GATE_SIM := tools/gate_sim.sh
