# =============================================================================
# fifo.sby : flop FIFO order and occupancy, unbounded proof
# =============================================================================

[tasks]
prove_depth3 prove d3
prove_depth4 prove d4
cover_depth3 cover d3

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
d3: read_slang -D SYNTHESIS -D FORMAL -G DEPTH=3 --top fv_fifo prt_fifo.sv fifo_props.sv fifo_bind.sv fv_fifo.sv
d4: read_slang -D SYNTHESIS -D FORMAL -G DEPTH=4 --top fv_fifo prt_fifo.sv fifo_props.sv fifo_bind.sv fv_fifo.sv
setundef -undriven -anyseq
prep -top fv_fifo

[files]
rtl/common/prt_fifo.sv
formal/fifo_props.sv
formal/fifo_bind.sv
formal/fv_fifo.sv
