# =============================================================================
# coarse.sby : coarse delay release order and markers, 40-clock bound
# =============================================================================

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 40
cover: mode cover
cover: depth 40

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top fv_coarse prt_pkg.sv fv_ram_sp.sv prt_fifo.sv prt_coarse.sv coarse_props.sv coarse_bind.sv fv_coarse.sv
setundef -undriven -anyseq
prep -top fv_coarse

[files]
rtl/common/prt_pkg.sv
formal/fv_ram_sp.sv
rtl/common/prt_fifo.sv
rtl/coarse/prt_coarse.sv
formal/coarse_props.sv
formal/coarse_bind.sv
formal/fv_coarse.sv
