# =============================================================================
# tools.mk : commands of the team's simulator and synthesis tools
# =============================================================================

# Simulator, in its Verilator-compatible build mode
SIM_VERILATE := poppy verilate
export SIM_VERILATE

# Elaboration check: no latch, loop, undriven or multiply driven net
ELAB_CHECK := gatesyn lint --top prt_top --rules chip --no-latches

# Full-size synthesis and timing, outside the per-landing CI
SYNTH_FULL := bash tools/synth.sh $(BUILD_DIR)/synth

# Place and route of the reduced-size blocks, outside the per-landing CI
PNR_FLOW := bash tools/pnr.sh $(BUILD_DIR)/pnr
