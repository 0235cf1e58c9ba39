# =============================================================================
# Makefile : lint, test, elaboration, mutants and implementation targets
# =============================================================================

BUILD_DIR ?= build
JOBS      ?= 2
RTL_DIR   ?= rtl
PYTHON    ?= python3

BUILDS    := w m

# RECORD_COSTS=1 writes the CPU time of every test, build, proof and mutant
# of the run into dv/tests/costs.txt, which orders the next runs longest first
RECORD    := $(if $(RECORD_COSTS),--record-costs)

# Units whose own tests pass, so their mutant rows run in CI
MUTANT_UNITS ?= host timing ingress coarse taps agc geom amp group clutter noise
TOP       := prt_top
WAIVERS   := $(RTL_DIR)/lint/verilator.vlt

include tools/tools.mk

# Compiler cache of the Verilator builds, kept in the build folder
ifneq ($(shell command -v ccache 2>/dev/null),)
export OBJCACHE   := ccache
export CCACHE_DIR := $(abspath $(BUILD_DIR))/ccache
endif

.PHONY: all ci lint test accuracy long elab mutants mutants-prove mutants-draw coverage formal formal-proofs \
  formal-sim synth pnr gate clean

all: lint test elab

# The steps of the CI run side by side and share JOBS workers through the job
# server of make, so the long tests of one step overlap the short ones of the
# others. Their output is interleaved line by line as it comes, and each
# runner prints its results as one block. The runners find the job server by
# its named pipe, which make has offered since 4.4, so an older make runs the
# steps one after another.
CI_STEPS := lint elab test coverage formal mutants

ifneq ($(filter jobserver-fifo,$(.FEATURES)),)
ci:
	+$(MAKE) -j$(JOBS) --jobserver-style=fifo --output-sync=line --no-print-directory --keep-going $(CI_STEPS)
else
ci: $(CI_STEPS)
endif

# =============================================================================
# Lint
# =============================================================================

lint: $(addprefix lint-,$(BUILDS))
	$(PYTHON) dv/mutants/mutants.py check --table dv/mutants/mutants.tsv --rtl-dir $(RTL_DIR)

lint-%:
	verilator --lint-only -Wall --top-module $(TOP) $(WAIVERS) \
	  -F $(RTL_DIR)/prt_$*.f
	slang --top $(TOP) -q -F $(RTL_DIR)/prt_$*.f

# =============================================================================
# Simulation
# =============================================================================

# The long random-scene lines would take most of the simulation time, so the
# per-landing CI keeps one short full-range line, which measures the NRMSE
# and phase targets, and the others run under make accuracy.
ACCURACY_TESTS := top_full_cw_[wm]_*,top_full_cw_format_[wm]_*,top_full_doppler_[wm]_*,top_full_doppler_format_[wm],top_full_scenes_m_*,top_full_scenes_w_[1-7],top_rms_error_200_w_[1-7],top_moving_targets_*,top_phase_error_*,top_doppler_long_targets_*
ACCURACY_LINES := ^(top_full_cw_[wm]_[0-7]|top_full_cw_format_[wm]_[0-7]|top_full_doppler_[wm]_[0-9]|top_full_doppler_format_[wm]|top_full_scenes_m_[0-7]|top_full_scenes_w_[1-7]|top_rms_error_200_w_[1-7]|top_moving_targets_(2_)?[wm]|top_phase_error_[wm]|top_doppler_long_targets_[wm])$$

# The longest lines of the rest run under make long. Each but the 200-scene
# line has a shorter line of the same case that stays in make test, and the
# 200-scene test keeps its 12-scene line there. The line of build M with one
# window copy runs there too, because it needs a harness build of its own.
LONG_TESTS := top_full_scenes_w_0,top_rms_error_200_w_0,top_enable_toggle_[wm],top_full_doppler_wide_[wm],top_drain_record_m1
LONG_LINES := ^(top_full_scenes_w_0|top_rms_error_200_w_0|top_enable_toggle_[wm]|top_full_doppler_wide_[wm]|top_drain_record_m1)$$

test:
	$(PYTHON) dv/run_tests.py --build-dir $(BUILD_DIR)/dv --sim simulator \
	  --jobs $(JOBS) --skip "$(ACCURACY_TESTS)" --skip "$(LONG_TESTS)" $(RECORD)

accuracy:
	$(PYTHON) dv/run_tests.py --build-dir $(BUILD_DIR)/dv --sim simulator \
	  --jobs $(JOBS) --only "$$(awk '$$1 ~ /$(ACCURACY_LINES)/ {print $$1}' \
	  dv/tests/tests.txt | paste -sd, -)"

long:
	$(PYTHON) dv/run_tests.py --build-dir $(BUILD_DIR)/dv --sim simulator \
	  --jobs $(JOBS) --only "$$(awk '$$1 ~ /$(LONG_LINES)/ {print $$1}' \
	  dv/tests/tests.txt | paste -sd, -)"

coverage:
	$(PYTHON) dv/coverage/coverage.py --build-dir $(BUILD_DIR)/cov \
	  --rtl-dir $(RTL_DIR) --jobs $(JOBS) $(RECORD)

# =============================================================================
# Formal proofs, and the same properties as assertions in simulation
# =============================================================================

formal: formal-proofs formal-sim

formal-proofs:
	$(PYTHON) formal/run.py --build-dir $(BUILD_DIR)/formal --jobs $(JOBS) $(RECORD)

formal-sim:
	$(FORMAL_SIM)

# =============================================================================
# Elaboration check
# =============================================================================

elab: $(addprefix elab-,$(BUILDS))

elab-%:
	mkdir -p $(BUILD_DIR)/elab
	$(ELAB_CHECK) -F $(RTL_DIR)/prt_$*.f > $(BUILD_DIR)/elab/$*.log 2>&1 \
	  || (cat $(BUILD_DIR)/elab/$*.log; exit 1)
	@echo "elab $*: no latch, loop, undriven or multiply driven net"

# =============================================================================
# Mutants
# =============================================================================

# The per-landing CI runs every row against its test. The equivalence proofs
# of the rows that no test can kill take some 1,400 CPU seconds, so they run
# under make mutants-prove, which must pass again whenever a file with such a
# row changes.
mutants:
	$(PYTHON) dv/mutants/mutants.py run --table dv/mutants/mutants.tsv \
	  --work $(BUILD_DIR)/mutants --jobs $(JOBS) --proofs skip \
	  --units "$(MUTANT_UNITS)" $(RECORD)

mutants-prove:
	$(PYTHON) dv/mutants/mutants.py run --table dv/mutants/mutants.tsv \
	  --work $(BUILD_DIR)/mutants --jobs $(JOBS) --proofs only \
	  --units "$(MUTANT_UNITS)" $(RECORD)

mutants-draw:
	$(PYTHON) dv/mutants/mutants.py draw --table dv/mutants/mutants.tsv \
	  --units "$(UNITS)" --count $(COUNT) --seed $(SEED) \
	  --files "$(FILES)" $(if $(CONTROL),--control $(CONTROL)) $(if $(SINCE),--since $(SINCE)) \
	  --tests "$(TESTS)"

# =============================================================================
# Implementation, outside the per-landing CI
# =============================================================================

synth:
	$(SYNTH_FULL)

pnr:
	$(PNR_FLOW)

gate:
	$(GATE_SIM)

clean:
	rm -rf $(BUILD_DIR)
