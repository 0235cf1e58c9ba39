# =============================================================================
# log.sby : error log source order and overflow count, unbounded proof
# =============================================================================

[tasks]
prove_depth4 prove d4
cover_depth4 cover d4

[options]
prove: mode prove
cover: mode cover
cover: depth 8

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
d4: read_slang -D SYNTHESIS -D FORMAL -G DEPTH=4 --top fv_log prt_pkg.sv prt_log.sv log_props.sv log_bind.sv fv_log.sv
setundef -undriven -anyseq
prep -top fv_log

[files]
rtl/common/prt_pkg.sv
rtl/host/prt_log.sv
formal/log_props.sv
formal/log_bind.sv
formal/fv_log.sv
