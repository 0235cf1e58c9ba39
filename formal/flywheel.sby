# =============================================================================
# flywheel.sby : strobe progress and one compute command per pulse, unbounded
# =============================================================================

[tasks]
prove
single
cover

[options]
prove: mode prove
single: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
single: abc pdr
cover: smtbmc yices

[script]
prove: read_slang -D SYNTHESIS -D FORMAL -D FV_PROGRESS --top fv_flywheel prt_pkg.sv prt_flywheel.sv flywheel_props.sv flywheel_bind.sv fv_flywheel.sv
cover: read_slang -D SYNTHESIS -D FORMAL -D FV_PROGRESS --top fv_flywheel prt_pkg.sv prt_flywheel.sv flywheel_props.sv flywheel_bind.sv fv_flywheel.sv
single: read_slang -D SYNTHESIS -D FORMAL -D FV_FREE_SCENE --top fv_flywheel prt_pkg.sv prt_flywheel.sv flywheel_props.sv flywheel_bind.sv fv_flywheel.sv
setundef -undriven -anyseq
prep -top fv_flywheel

[files]
rtl/common/prt_pkg.sv
rtl/timing/prt_flywheel.sv
formal/flywheel_props.sv
formal/flywheel_bind.sv
formal/fv_flywheel.sv
