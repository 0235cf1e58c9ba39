# =============================================================================
# flywheel.sby : pulse strobe within PRI plus late window, unbounded proof
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top fv_flywheel prt_pkg.sv prt_flywheel.sv flywheel_props.sv flywheel_bind.sv fv_flywheel.sv
setundef -undriven -anyseq
prep -top fv_flywheel

[files]
rtl/common/prt_pkg.sv
rtl/timing/prt_flywheel.sv
formal/flywheel_props.sv
formal/flywheel_bind.sv
formal/fv_flywheel.sv
