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
TIME_NETLISTS = gatesyn tools/time_netlists.tcl

# Layout runs the stock OpenROAD flow with the router in place of openroad
PNR_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile OPENROAD_EXE=$(shell command -v laypnr)
EQUIV_UNIT := tools/eqcheck_unit.sh
GATE_SIM := tools/gate_sim.sh
