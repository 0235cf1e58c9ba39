# =============================================================================
# spare.sby : window spare-slot reads against writes and main reads, unbounded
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
read_slang -D SYNTHESIS -D FORMAL --top fv_spare prt_pkg.sv prt_taps_pkg.sv fv_ram_sp.sv prt_window.sv spare_props.sv spare_bind.sv fv_spare.sv
setundef -undriven -anyseq
prep -top fv_spare

[files]
rtl/common/prt_pkg.sv
rtl/taps/prt_taps_pkg.sv
formal/fv_ram_sp.sv
rtl/taps/prt_window.sv
formal/spare_props.sv
formal/spare_bind.sv
formal/fv_spare.sv
