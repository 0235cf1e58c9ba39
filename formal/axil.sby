# =============================================================================
# axil.sby : AXI4-Lite handshakes, one response per request, unbounded proof
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 10

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top fv_axil prt_pkg.sv prt_axil_regs.sv axil_props.sv axil_bind.sv fv_axil.sv
setundef -undriven -anyseq
prep -top fv_axil

[files]
rtl/common/prt_pkg.sv
rtl/host/prt_axil_regs.sv
formal/axil_props.sv
formal/axil_bind.sv
formal/fv_axil.sv
