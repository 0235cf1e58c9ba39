# =============================================================================
# set_queue.sby : set queue order and slot data, unbounded proof
# =============================================================================

[tasks]
prove_depth2 prove d2
prove_depth4 prove d4
prove_depth8 prove d8
cover_depth2 cover d2

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
d2: read_slang -D SYNTHESIS -D FORMAL -G DEPTH=2 --top fv_set_queue prt_pkg.sv fv_ram_sp.sv prt_set_queue.sv set_queue_props.sv set_queue_bind.sv fv_set_queue.sv
d4: read_slang -D SYNTHESIS -D FORMAL -G DEPTH=4 --top fv_set_queue prt_pkg.sv fv_ram_sp.sv prt_set_queue.sv set_queue_props.sv set_queue_bind.sv fv_set_queue.sv
d8: read_slang -D SYNTHESIS -D FORMAL -G DEPTH=8 --top fv_set_queue prt_pkg.sv fv_ram_sp.sv prt_set_queue.sv set_queue_props.sv set_queue_bind.sv fv_set_queue.sv
setundef -undriven -anyseq
prep -top fv_set_queue

[files]
rtl/common/prt_pkg.sv
formal/fv_ram_sp.sv
rtl/group/prt_set_queue.sv
formal/set_queue_props.sv
formal/set_queue_bind.sv
formal/fv_set_queue.sv
