# =============================================================================
# tools.mk : commands of the team's simulator and synthesis tools
# =============================================================================

# Simulator, in its Verilator-compatible build mode
SIM_VERILATE := poppy verilate
export SIM_VERILATE

# Simulator in four states, for the testbenches that run from X
SIM_FOUR_STATE := bash tools/four_state.sh
export SIM_FOUR_STATE

# Elaboration check: no latch, loop, undriven or multiply driven net
ELAB_CHECK := gatesyn lint --top prt_top --rules chip --no-latches

# Full-size synthesis and timing, outside the per-landing CI
SYNTH_FULL := bash tools/synth.sh $(BUILD_DIR)/synth

# Layout unit by unit for both builds, then equivalence of each routed netlist
# The tap bank is laid out with one window copy and module by module
PNR_TAPS  ?= prt_tap_mac prt_tap_prefetch prt_tap_tree prt_tap_shadow prt_tap_rotator \
  prt_window prt_taps:COPIES=1
PNR_UNITS ?= prt_timing prt_agc prt_coarse prt_status prt_ingress \
  prt_clutter prt_noise prt_group prt_amp prt_geom prt_host $(PNR_TAPS)

# The two builds are laid out and checked side by side, each into a log of
# its own, which is printed when both have ended. Each layout peaked at some
# 6 GB, and the two builds together at some 18 GB.
EQ_BUDGET ?= 2400
PNR_FLOW   = status=0; \
  bash tools/synth.sh $(BUILD_DIR)/pnr_synth $(PNR_UNITS) || status=1; \
  mkdir -p $(BUILD_DIR)/pnr; \
  pids=""; \
  for build in w m; do \
    ( rc=0; \
      PNR_BUILD=$$build SYNTH_DIR=$(BUILD_DIR)/pnr_synth \
        bash tools/pnr.sh $(BUILD_DIR)/pnr/$$build $(PNR_UNITS) || rc=1; \
      PNR_BUILD=$$build SYNTH_DIR=$(BUILD_DIR)/pnr_synth \
        PNR_DIR=$(BUILD_DIR)/pnr/$$build EQ_BUDGET=$(EQ_BUDGET) \
        bash tools/eqcheck.sh $(BUILD_DIR)/eq/$$build $(PNR_UNITS) || rc=1; \
      exit $$rc ) > $(BUILD_DIR)/pnr/$$build.log 2>&1 & \
    pids="$$pids $$!"; \
  done; \
  for pid in $$pids; do wait $$pid || status=1; done; \
  cat $(BUILD_DIR)/pnr/w.log $(BUILD_DIR)/pnr/m.log; \
  exit $$status

# Netlist checks from X: the timing unit smoke test, then one harness test
# and the X check of the synthesized top of each build in GATE_BUILDS
GATE_BUILDS ?= w m
GATE_SIM = status=0; \
  SYNTH_BUILDS="$(GATE_BUILDS)" bash tools/synth.sh $(BUILD_DIR)/gate_synth \
    prt_timing prt_top || status=1; \
  bash tools/gate_sim.sh timing $(BUILD_DIR)/gate/timing \
    $(BUILD_DIR)/gate_synth/wm/prt_timing/prt_timing.v || status=1; \
  for build in $(GATE_BUILDS); do \
    bash tools/gate_sim.sh top $(BUILD_DIR)/gate/top_$$build \
      $(BUILD_DIR)/gate_synth/$$build/prt_top/prt_top.v $$build || status=1; \
  done; \
  exit $$status

# Proof properties as concurrent assertions in the simulator
FORMAL_SIM := bash tools/formal_sim.sh $(BUILD_DIR)/formal/sim
