# =============================================================================
# group.sby : grouper conservation, slot choice and hits, bounded from reset
# =============================================================================

[tasks]
bmc_counts bmc counts
bmc_slots bmc slots
prove_queue prove queue
cover bmc_cover counts

[options]
bmc: mode bmc
counts: depth 20
slots: depth 9
prove: mode prove
bmc_cover: mode cover
bmc_cover: depth 24

[engines]
bmc: abc bmc3
prove: abc pdr
bmc_cover: smtbmc yices

[script]
counts: read_slang -D SYNTHESIS -D FORMAL -D GROUP_COUNTS -D NARROW_RATES --top fv_group prt_pkg.sv fv_ram_sp.sv prt_set_queue.sv prt_group_match.sv prt_group_slots.sv prt_group.sv group_props.sv group_match_props.sv group_bind.sv fv_group.sv
slots: read_slang -D SYNTHESIS -D FORMAL -D GROUP_SLOTS -D GROUP_HITS -D NARROW_DELAYS -D NARROW_RATES --top fv_group prt_pkg.sv fv_ram_sp.sv prt_set_queue.sv prt_group_match.sv prt_group_slots.sv prt_group.sv group_props.sv group_match_props.sv group_bind.sv fv_group.sv
queue: read_slang -D SYNTHESIS -D FORMAL -D GROUP_QUEUE --top fv_group prt_pkg.sv fv_ram_sp.sv prt_set_queue.sv prt_group_match.sv prt_group_slots.sv prt_group.sv group_props.sv group_match_props.sv group_bind.sv fv_group.sv
setundef -undriven -anyseq
prep -top fv_group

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
