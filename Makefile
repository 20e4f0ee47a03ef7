include tools/tools.mk

BUILD ?= full
SEED ?= 1
TESTS ?=
JOBS ?= $(shell nproc)

TOP = dtau_top
RTL_LIST = rtl/dtau.f
BUILD_DIR = build
LINT_BUILDS = full min reduced

define_full =
define_min = DTAU_BUILD_MIN
define_reduced = DTAU_BUILD_REDUCED

LINT_TARGETS = $(addprefix lint-verilator-,$(LINT_BUILDS)) $(addprefix lint-slang-,$(LINT_BUILDS))
ELAB_TARGETS = $(addprefix elab-,$(LINT_BUILDS))

.PHONY: all lint test elab coverage formal mutants synth synth-units print-tools clean $(LINT_TARGETS) $(ELAB_TARGETS)

all: lint test elab

# LINT

# The six runs are independent, so they share the job slots.
lint:
	$(MAKE) -j$(JOBS) $(LINT_TARGETS)

$(filter lint-verilator-%,$(LINT_TARGETS)): lint-verilator-%: $(RTL_LIST)
	verilator --lint-only -Wall --quiet --top-module $(TOP) \
	  $(addprefix +define+,$(define_$*)) lint/verilator.vlt -f $(RTL_LIST)
	@echo "verilator lint $*: clean"

$(filter lint-slang-%,$(LINT_TARGETS)): lint-slang-%: $(RTL_LIST)
	slang -q -Werror --top $(TOP) \
	  $(addprefix -D ,$(define_$*)) -f $(RTL_LIST)
	@echo "slang lint $*: clean"

# TEST

test:
	python3 dv/run_tests.py --tests "$(TESTS)" --seed $(SEED) --build $(BUILD) \
	  --sim $(SIM) --hook "$(SIM_HOOK)" --jobs $(JOBS) --out $(BUILD_DIR)/tests

# COVERAGE

COVER_DIR = $(BUILD_DIR)/coverage

# The whole suite runs in Verilator with counters, and the report is written
# even when a test fails.
coverage:
	rm -rf $(COVER_DIR)
	python3 dv/run_tests.py --seed $(SEED) --build full --sim verilator --coverage \
	  --jobs $(JOBS) --out $(COVER_DIR)/tests; tests=$$?; \
	python3 dv/coverage/report.py $(COVER_DIR)/tests --out $(COVER_DIR) && test $$tests -eq 0

# ELABORATION IN SYNTHESIS

elab:
	$(MAKE) -j$(JOBS) $(ELAB_TARGETS)

$(ELAB_TARGETS): elab-%: $(RTL_LIST)
	$(ELAB_CHECK) $(TOP) $(RTL_LIST) $(BUILD_DIR)/elab/$* $*

# FORMAL

# The longest proofs come first, so they start before the job slots fill.
PROOFS = readout_window ditau_best bank_commit lane_recovery seed_count cand_count top_latency timing secded seed_grid jet_seeds jet_count jet_conserved sums_et exch_lanes exch_unused ditau_boundary readout_order readout_busy readout_hold prbs_count prbs_constant lane_test_hold out_frames top_pins
PROOF_TARGETS = $(addprefix formal-,$(PROOFS))
FORMAL_JOBS ?= 4

# Left out of make formal for their run time, each is run by its own target.
SLOW_PROOFS = eg_seed_count ditau_boundary_finders
SLOW_PROOF_TARGETS = $(addprefix formal-,$(SLOW_PROOFS))
.PHONY: $(PROOF_TARGETS) $(SLOW_PROOF_TARGETS)

formal:
	$(MAKE) -j$(FORMAL_JOBS) $(PROOF_TARGETS)

# The proof tool takes its task slots from the make job server.
$(PROOF_TARGETS) $(SLOW_PROOF_TARGETS): formal-%:
	+sby -f formal/$*.sby --prefix $(BUILD_DIR)/formal/$*

# MUTANTS

# MUTANTS= names the rows to run, all by default.
MUTANTS ?=

mutants:
	python3 dv/mutants/run.py --ids "$(MUTANTS)" --sim $(SIM) --hook "$(SIM_HOOK)" \
	  --equiv "$(EQUIV_RESET)" --seed $(SEED) --jobs $(JOBS) --out $(BUILD_DIR)/mutants

# SYNTHESIS AND TIMING
# The constraints of the top and of a unit share a file, which they find in
# this folder also when the router reads a copy of them.
export DTAU_SDC_DIR = $(CURDIR)/syn

SYNTH_UNITS = timing link_lane prbs_check grid row_pipe jet_finder tower_sums energy_sums cand_path out_stage csr
SYNTH_TARGETS = $(addprefix synth-,$(LINT_BUILDS))
SYNTH_UNIT_TARGETS = $(addprefix synth-unit-,$(SYNTH_UNITS))
.PHONY: $(SYNTH_TARGETS) $(SYNTH_UNIT_TARGETS)

synth: synth-$(BUILD)

synth-units: $(SYNTH_UNIT_TARGETS)

$(SYNTH_TARGETS): synth-%: $(RTL_LIST)
	$(SYNTH) $(TOP) $* $(BUILD_DIR)/synth/$*

$(SYNTH_UNIT_TARGETS): synth-unit-%: $(RTL_LIST)
	$(SYNTH) dtau_$* $(BUILD) $(BUILD_DIR)/synth/unit/$*

# LAYOUT
# The reduced top is laid out whole, and any unit can be laid out alone in any
# build. A release run also synthesizes the whole top and runs it at gate level.
PNR_THREADS ?= 4
PNR_PIECES = top-reduced
PNR_DIR = $(CURDIR)/$(BUILD_DIR)/pnr
PNR_SDC = $(CURDIR)/syn/dtau.sdc
.PHONY: pnr

pnr: $(addprefix pnr-,$(PNR_PIECES))
	$(MAKE) synth gate

# top, piece name
pnr_vars = DESIGN_CONFIG=$(CURDIR)/pnr/config.mk WORK_HOME=$(PNR_DIR)/$(2) \
  PNR_TOP=$(1) PNR_NAME=$(2) PNR_NETLIST=$(PNR_DIR)/$(2)/synth/$(1).v PNR_SDC=$(PNR_SDC) \
  NUM_CORES=$(PNR_THREADS)

# top or unit, build, piece name
define pnr_piece
	SYNTH_STAGES=1 SYNTH_THREADS=$(PNR_THREADS) $(SYNTH) $(1) $(2) $(PNR_DIR)/$(3)/synth
	$(PNR_FLOW) $(call pnr_vars,$(1),$(3))
	$(PNR_FLOW) $(call pnr_vars,$(1),$(3)) run RUN_SCRIPT=$(CURDIR)/pnr/signoff.tcl
	python3 pnr/check_reports.py $(PNR_DIR)/$(3) $(3)
	$(call equiv_piece,$(1),$(2),$(3))
endef

# The routed netlist against the RTL, guided by the stages of its synthesis,
# from any state. A unit that closes only from reset can set
# equiv_mode_dtau_<unit> = reset, and then equiv_unset_free_dtau_<unit> = 1
# and equiv_x_any_dtau_<unit> = 1, each with its reason.

define equiv_piece
	EQUIV_MODE=$(or $(equiv_mode_$(1)),replace) EQUIV_UNSET_FREE=$(or $(equiv_unset_free_$(1)),0) \
	  EQUIV_X_ANY=$(or $(equiv_x_any_$(1)),0) \
	  $(EQUIV) $(1) $(2) $(PNR_DIR)/$(3)/results/asap7/$(3)/base/6_final.v \
	  $(PNR_DIR)/$(3)/synth/stages $(PNR_DIR)/$(3)/equiv
endef

pnr-top-%: $(RTL_LIST)
	$(call pnr_piece,$(TOP),$*,top_$*)

# A unit alone takes the budgets of its registered ports from its own
# constraints, which read the name of the unit from the environment.
pnr-unit-% paths-unit-%: PNR_SDC = $(CURDIR)/syn/dtau_unit.sdc
pnr-unit-%: export SYNTH_SDC = $(CURDIR)/syn/dtau_unit.sdc
pnr-unit-%: export DTAU_UNIT = dtau_$*

# The spy unit is built for speed. Its window response once ran straight from
# an input port to an output port and missed the clock after routing. The
# response now leaves a flop, and the unit has not been laid out for balance
# since.
pnr-unit-spy: export SYNTH_GOAL = speed

pnr-unit-%: $(RTL_LIST)
	$(call pnr_piece,dtau_$*,$(BUILD),$*_$(BUILD))

# The worst endpoints and paths of a finished layout, per corner, in
# reports/.../paths.rpt
paths-top-%:
	$(PNR_FLOW) $(call pnr_vars,$(TOP),top_$*) run RUN_SCRIPT=$(CURDIR)/pnr/paths.tcl

paths-unit-%:
	$(PNR_FLOW) $(call pnr_vars,dtau_$*,$*_$(BUILD)) run RUN_SCRIPT=$(CURDIR)/pnr/paths.tcl

equiv-top-%:
	$(call equiv_piece,$(TOP),$*,top_$*)

equiv-unit-%:
	$(call equiv_piece,dtau_$*,$(BUILD),$*_$(BUILD))

# GATE LEVEL
# The netlist of make synth in the same build, started from an unknown state
GATE_CASE ?= good_crossing
.PHONY: gate

gate:
	$(GATE_SIM) $(BUILD) $(BUILD_DIR)/synth/$(BUILD)/$(TOP).v $(GATE_CASE) $(BUILD_DIR)/gate/$(BUILD)

$(RTL_LIST):
	@echo "$(RTL_LIST) is missing" >&2
	@false

# Commands of the tool flow that CI looks for before it starts
print-tools:
	@echo $(TOOL_COMMANDS)

clean:
	rm -rf $(BUILD_DIR)/tests $(BUILD_DIR)/elab $(BUILD_DIR)/coverage
