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

lint: $(LINT_TARGETS)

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

elab: $(ELAB_TARGETS)

$(ELAB_TARGETS): elab-%: $(RTL_LIST)
	$(ELAB_CHECK) $(TOP) $(RTL_LIST) $(BUILD_DIR)/elab/$* $*

# FORMAL

PROOFS = secded seed_grid timing lane_recovery top_latency cand_count
PROOF_TARGETS = $(addprefix formal-,$(PROOFS))
.PHONY: $(PROOF_TARGETS)

formal: $(PROOF_TARGETS)

$(PROOF_TARGETS): formal-%:
	sby -f formal/$*.sby --prefix $(BUILD_DIR)/formal/$*

# MUTANTS

mutants:
	python3 dv/mutants/run.py --sim $(SIM) --hook "$(SIM_HOOK)" --equiv "$(EQUIV_RESET)" \
	  --seed $(SEED) --jobs $(JOBS) --out $(BUILD_DIR)/mutants

# SYNTHESIS AND TIMING

SYNTH_UNITS = timing link_lane grid row_pipe cand_path csr
SYNTH_TARGETS = $(addprefix synth-,$(LINT_BUILDS))
SYNTH_UNIT_TARGETS = $(addprefix synth-unit-,$(SYNTH_UNITS))
.PHONY: $(SYNTH_TARGETS) $(SYNTH_UNIT_TARGETS)

synth: synth-$(BUILD)

synth-units: $(SYNTH_UNIT_TARGETS)

$(SYNTH_TARGETS): synth-%: $(RTL_LIST)
	$(SYNTH) $(TOP) $* $(BUILD_DIR)/synth/$*

$(SYNTH_UNIT_TARGETS): synth-unit-%: $(RTL_LIST)
	$(SYNTH) dtau_$* $(BUILD) $(BUILD_DIR)/synth/unit/$*

$(RTL_LIST):
	@echo "$(RTL_LIST) is missing" >&2
	@false

# Commands of the tool flow that CI looks for before it starts
print-tools:
	@echo $(TOOL_COMMANDS)

clean:
	rm -rf $(BUILD_DIR)/tests $(BUILD_DIR)/elab $(BUILD_DIR)/coverage
