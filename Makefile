# Lint, elaboration, tests, coverage and synthesis of the shipped builds
SHELL := /bin/bash
.SHELLFLAGS := -euo pipefail -c
# The tile build is the engine of tile2, the block of two engines
BUILDS := small large tile tile2
OUT := build
export JOBS ?= $(shell nproc)

include tools/tools.mk

# A build list holds its own lines and those of the lists it names with -f. A build is checked
# through its top once its list holds the engine's top level, and module by module before that.
# An engine build's top is its wrapper tme_top_NAME, and a block's top is tme_NAME itself.
# The RAM wrappers are also checked at sizes that tile macros.
sources = $(shell grep -v -e '^//' -e '^-f ' rtl/tme_$(1).f; sed -n 's|^-f ||p' rtl/tme_$(1).f | xargs -r grep -hv '^//')
modules = $(filter-out tme_pkg tme_top_%,$(basename $(notdir $(filter %.sv,$(call sources,$(1))))))
top_of = $(if $(wildcard rtl/tme_top_$(1).sv),tme_top_$(1),tme_$(1))
tops = $(if $(filter rtl/tme_top.sv,$(call sources,$(1))),$(call top_of,$(1)),$(call modules,$(1)))
RAM_CHECKS := tme_ram_sp:Depth=2048:Width=100 tme_ram_sp:Depth=300:Width=40 \
  tme_ram_1r1w:Depth=100:Width=300 tme_ram_1r1w:Depth=512:Width=64

# Verilator waivers are lint_off lines; slang waivers are '// slang: -Wno-NAME reason' lines
WAIVERS := rtl/lint_waivers.vlt
SLANG_WAIVERS := $(shell sed -n 's|^// slang: *\(-W[^ ]*\).*|\1|p' $(WAIVERS))
OPEN_TOOLS := verilator verilator_coverage slang gcc timeout xargs python3 eqy yosys sby

# Splits TOP:NAME=VALUE:.. into $top and parameter flags for each tool
define split_item
IFS=: read -ra parts <<< "$$item"; top=$${parts[0]}; g=(); gs=(); \
for p in "$${parts[@]:1}"; do g+=("-G$$p"); gs+=(-G "$$p"); done
endef

.PHONY: lint lint-rams elab test coverage synth check-tools format clean

elab: $(addprefix elab-,$(BUILDS))
synth: synth-small synth-large synth-tile synth-tile2

# The builds are checked side by side, and the RAM wrappers once, since every build takes them from
# the common list. The tile build is checked within tme_tile2, which places the tile build's top
# twice with no parameters, so that a run of its own would repeat the same check.
LINT_BUILDS := $(filter-out tile,$(BUILDS))
lint:
	@$(MAKE) --no-print-directory -j $(JOBS) --output-sync=target --keep-going lint-rams $(addprefix lint-,$(LINT_BUILDS))

define lint_items
for item in $(1); do \
  $(split_item); \
  echo "lint $(2) $$item"; \
  verilator --lint-only -Wall --quiet-stats -f rtl/macros_sim.f -f rtl/tme_$(2).f $(WAIVERS) \
    --top-module $$top "$${g[@]}"; \
  slang -q -Wextra -Werror $(SLANG_WAIVERS) -f rtl/macros_sim.f -f rtl/tme_$(2).f \
    --top $$top "$${gs[@]}"; \
done
endef

lint-rams:
	@$(call lint_items,$(RAM_CHECKS),common)

lint-%:
	@$(call lint_items,$(call tops,$*),$*)

elab-%:
	@for item in $(call tops,$*) $(RAM_CHECKS); do \
	  $(split_item); \
	  echo "elab $* $$item"; \
	  $(ELAB) --top $$top "$${g[@]}" -f rtl/tme_$*.f; \
	done

# TESTS="NAME.." runs only those lines of the list
test:
	dv/run_tests.sh -s $(SIM_TEST) -o $(OUT)/tests $(addprefix -n ,$(TESTS))

# The test list of dv/coverage.sh tests, or with TESTS="NAME.." only those lines of it, run in
# that list's order. Each model of the list is built once, beside the tests, and a test starts as
# soon as its own model is built. The builds run under this recipe's shell, so that their CPU time is counted with the
# target's. A test keeps two hours, since its time includes the wait for its model.
coverage:
	rm -rf $(OUT)/coverage && mkdir -p $(OUT)/coverage/models
	dv/coverage.sh tests $(TESTS) > $(OUT)/coverage.list
	dv/coverage.sh build $(OUT)/coverage.list $(OUT)/coverage & \
	echo $$! > $(OUT)/coverage/models/pid; \
	TEST_LIST=$(OUT)/coverage.list TEST_ORDER=list TEST_TIMEOUT=$${TEST_TIMEOUT:-7200} \
	  dv/run_tests.sh -s 'dv/coverage.sh run' -o $(OUT)/coverage || status=$$?; \
	wait; \
	dv/coverage.sh report $(OUT)/coverage; exit $${status:-0}

# Every proof of formal/, each of which must pass
.PHONY: formal
formal:
	formal/run.sh $(OUT)/formal

# Every mutant of dv/mutants/table.rst, with MUTANTS=ci those that ci_units.txt lists, or with
# MUTANTS="ID.." only those rows
.PHONY: mutants
mutants:
	dv/mutants/run.py --build-hook $(SIM_BUILD) --test-hook $(SIM_TEST) -o $(OUT)/mutants \
	  $(if $(filter ci,$(MUTANTS)),--ci) $(filter-out ci,$(MUTANTS))

# Full-size synthesis at the slow corner; SYNTH_TOP and SYNTH_PARAMS pick another top, and
# SYNTH_BLACKBOXES names modules that are left as instances without a body. A run with another top
# goes into a folder of its own and keeps its inner stages for the equivalence check.
synth_dir = $(OUT)/synth/$(1)$(if $(SYNTH_TOP),/$(SYNTH_TOP))
synth-%:
	rm -rf $(call synth_dir,$*) && mkdir -p $(call synth_dir,$*)
	$(SYNTH) $(or $(SYNTH_TOP),$(call top_of,$*)) rtl/tme_$*.f syn/tme.sdc $(call synth_dir,$*) $(SYNTH_PARAMS) \
	  2>&1 | tee $(call synth_dir,$*)/synth.log

synth-%: export SYNTH_STAGES ?= $(if $(SYNTH_TOP),$(abspath $(call synth_dir,$*))/stages)

# A unit with hardened blocks is synthesized alone around them
synth-%: export SYNTH_BLACKBOXES ?= $(HARD_BLOCKS_$*_$(SYNTH_TOP))

# Two whole engines would need about twice the memory of the large build, which a shared machine
# cannot spare, so tme_tile2 is built around its engines as black boxes and make synth-tile builds
# the engine itself
synth-tile2: export SYNTH_BLACKBOXES ?= tme_top_tile

# Layout of one unit of a build from its module in the synthesized netlist, so make synth comes
# first: UNIT=tme_regs BUILD=small by default, and PNR_ARGS for settings of the flow. A unit that
# was synthesized alone (SYNTH_TOP) is laid out from that netlist. The large and tile builds' units
# are synthesized one at a time and take their configuration.
UNIT ?= tme_regs
BUILD ?= small
PNR_JOBS ?= 4
unit_dir = $(abspath $(OUT)/pnr/$(BUILD)/$(UNIT))
unit_synth = $(firstword $(wildcard $(OUT)/synth/$(BUILD)/$(UNIT)/netlist.v) $(OUT)/synth/$(BUILD)/netlist.v)
UNIT_PARAMS ?= $(if $(filter large,$(BUILD)),Cfg=tme_pkg::TmeCfgLarge,$(if $(filter tile,$(BUILD)),Cfg=tme_pkg::TmeCfgTile))

# Hardened blocks of a unit, by build and unit. Each block is synthesized, laid out and proved
# alone first, and its layout gives the abstract and timing models that the unit's layout places.
# One layout of the patch RAM serves all three RAMs of the slot.
HARD_BLOCKS_small_tme_fme := tme_fme_patch_ram tme_fme_interp tme_fme_satd
hard_blocks = $(HARD_BLOCKS_$(BUILD)_$(UNIT))
is_block = $(filter $(UNIT),$(foreach name,$(filter HARD_BLOCKS_$(BUILD)_%,$(.VARIABLES)),$($(name))))

.PHONY: pnr equiv
pnr:
	$(foreach block,$(hard_blocks),test -s $(OUT)/pnr/$(BUILD)/$(block)/results/asap7/$(BUILD)_$(block)/base/$(block).lef \
	  || { echo "$(UNIT) places $(block): make pnr UNIT=$(block) BUILD=$(BUILD) first" >&2; exit 1; }; )
	rm -rf $(unit_dir) && mkdir -p $(unit_dir)
	awk '/^module $(UNIT)[ (]/,/^endmodule/' $(unit_synth) > $(unit_dir)/$(UNIT).v
	test -s $(unit_dir)/$(UNIT).v
	$(PNR_FLOW) DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(unit_dir) NUM_CORES=$(PNR_JOBS) \
	  UNIT=$(UNIT) BUILD=$(BUILD) UNIT_NETLIST=$(unit_dir)/$(UNIT).v \
	  HARD_BLOCKS="$(hard_blocks)" HARD_BLOCK=$(if $(is_block),1) BLOCKS_HOME=$(abspath $(OUT)/pnr/$(BUILD)) \
	  $(PNR_ARGS) \
	  all $(if $(is_block),generate_abstract) > $(unit_dir)/flow.log 2>&1 \
	  || { tail -20 $(unit_dir)/flow.log; exit 1; }
	syn/layout_report.py $(unit_dir) | tee $(unit_dir)/summary.txt

# Equivalence of the routed netlist of a unit to its RTL, with its hardened blocks as black boxes on
# both sides. The stages of the unit's own synthesis guide the check where they exist.
equiv: export EQUIV_BLACKBOXES ?= $(hard_blocks)
equiv: export EQUIV_STAGES ?= $(wildcard $(abspath $(OUT)/synth/$(BUILD)/$(UNIT)/stages))
equiv:
	$(EQUIV_UNIT) $(BUILD) $(UNIT) $(unit_dir)/results/asap7/$(BUILD)_$(UNIT)/base/6_final.v \
	  $(unit_dir)/equiv $(UNIT_PARAMS)

# Gate-level tests of the synthesized netlists (make synth first), outside CI for their run time
.PHONY: gate
gate:
	TEST_LIST=dv/gate/tests.list dv/run_tests.sh -s '$(GATE_SIM) $(abspath $(OUT))/synth' \
	  -o $(OUT)/gate $(addprefix -n ,$(TESTS))

check-tools:
	@for tool in $(OPEN_TOOLS) $(TEAM_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool" >&2; exit 1; }; \
	done
	@test -n "$${FLOW_HOME:-}" || echo "FLOW_HOME is not set, so synthesis cannot find the PDK" >&2

format:
	verible-verilog-format --inplace $$(git ls-files 'rtl/*.sv' 'dv/*.sv')

clean:
	rm -rf $(OUT)
