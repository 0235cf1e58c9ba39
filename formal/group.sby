# =============================================================================
# group.sby : grouper conservation, slot choice, hits and set queue use
# =============================================================================

[tasks]
prove_counts prove counts
prove_pairs prove pairs aig
prove_results prove results aig
prove_queue pdr queue
cover cover_mode narrow

[options]
prove: mode prove
prove: depth 2
pdr: mode prove
cover_mode: mode cover
cover_mode: depth 24

[engines]
prove: smtbmc yices
pdr: abc pdr
cover_mode: smtbmc yices

[script]
counts: read_slang -D SYNTHESIS -D FORMAL -D GROUP_COUNTS --top fv_group prt_pkg.sv fv_ram_sp.sv prt_set_queue.sv prt_group_match.sv prt_group_slots.sv prt_group.sv group_props.sv group_match_props.sv group_bind.sv fv_group.sv
pairs: read_slang -D SYNTHESIS -D FORMAL -D GROUP_SLOTS -D GROUP_PAIRS --top fv_group prt_pkg.sv fv_ram_sp.sv prt_set_queue.sv prt_group_match.sv prt_group_slots.sv prt_group.sv group_props.sv group_match_props.sv group_bind.sv fv_group.sv
results: read_slang -D SYNTHESIS -D FORMAL -D GROUP_SLOTS -D GROUP_RESULTS --top fv_group prt_pkg.sv fv_ram_sp.sv prt_set_queue.sv prt_group_match.sv prt_group_slots.sv prt_group.sv group_props.sv group_match_props.sv group_bind.sv fv_group.sv
queue: read_slang -D SYNTHESIS -D FORMAL -D GROUP_QUEUE --top fv_group prt_pkg.sv fv_ram_sp.sv prt_set_queue.sv prt_group_match.sv prt_group_slots.sv prt_group.sv group_props.sv group_match_props.sv group_bind.sv fv_group.sv
narrow: read_slang -D SYNTHESIS -D FORMAL -D NARROW_RATES --top fv_group prt_pkg.sv fv_ram_sp.sv prt_set_queue.sv prt_group_match.sv prt_group_slots.sv prt_group.sv group_props.sv group_match_props.sv group_bind.sv fv_group.sv
setundef -undriven -anyseq
prep -top fv_group
aig: flatten
aig: techmap
aig: opt -fast
aig: abc -g AND
aig: opt_clean

[files]
rtl/common/prt_pkg.sv
formal/fv_ram_sp.sv
rtl/group/prt_set_queue.sv
rtl/group/prt_group_match.sv
rtl/group/prt_group_slots.sv
rtl/group/prt_group.sv
formal/group_props.sv
formal/group_match_props.sv
formal/group_bind.sv
formal/fv_group.sv
