# =============================================================================
# switch.sby : continuous-wave fill and switch of one tap copy, bounded
# =============================================================================

[tasks]
switch
fill_tap0
cover
cancel
cancel_cover

[options]
switch: mode bmc
switch: depth 72
fill_tap0: mode bmc
fill_tap0: depth 56
cover: mode cover
cover: depth 64
cancel: mode bmc
cancel: depth 56
cancel_cover: mode cover
cancel_cover: depth 60

[engines]
switch: abc bmc3
fill_tap0: abc bmc3
cover: smtbmc yices
cancel: abc bmc3
cancel_cover: smtbmc yices

[script]
switch: read_slang -D SYNTHESIS -D FORMAL -D FV_SWITCH_ONLY --top fv_switch prt_pkg.sv prt_taps_pkg.sv fv_ram_sp.sv fv_tap_tree.sv prt_fifo.sv prt_window.sv prt_tap_prefetch.sv prt_tap_shadow.sv fv_tap_mac.sv fv_tap_rotator.sv prt_taps.sv fill_props.sv switch_props.sv switch_step_props.sv switch_bind.sv fv_switch.sv
fill_tap0: read_slang -D SYNTHESIS -D FORMAL -D FV_FILL_ONLY --top fv_switch prt_pkg.sv prt_taps_pkg.sv fv_ram_sp.sv fv_tap_tree.sv prt_fifo.sv prt_window.sv prt_tap_prefetch.sv prt_tap_shadow.sv fv_tap_mac.sv fv_tap_rotator.sv prt_taps.sv fill_props.sv switch_props.sv switch_step_props.sv switch_bind.sv fv_switch.sv
cover: read_slang -D SYNTHESIS -D FORMAL --top fv_switch prt_pkg.sv prt_taps_pkg.sv fv_ram_sp.sv fv_tap_tree.sv prt_fifo.sv prt_window.sv prt_tap_prefetch.sv prt_tap_shadow.sv fv_tap_mac.sv fv_tap_rotator.sv prt_taps.sv fill_props.sv switch_props.sv switch_step_props.sv switch_bind.sv fv_switch.sv
cancel: read_slang -D SYNTHESIS -D FORMAL -D FV_CANCEL -D FV_SWITCH_ONLY --top fv_switch prt_pkg.sv prt_taps_pkg.sv fv_ram_sp.sv fv_tap_tree.sv prt_fifo.sv prt_window.sv prt_tap_prefetch.sv prt_tap_shadow.sv fv_tap_mac.sv fv_tap_rotator.sv prt_taps.sv fill_props.sv switch_props.sv switch_step_props.sv switch_bind.sv fv_switch.sv
cancel_cover: read_slang -D SYNTHESIS -D FORMAL -D FV_CANCEL --top fv_switch prt_pkg.sv prt_taps_pkg.sv fv_ram_sp.sv fv_tap_tree.sv prt_fifo.sv prt_window.sv prt_tap_prefetch.sv prt_tap_shadow.sv fv_tap_mac.sv fv_tap_rotator.sv prt_taps.sv fill_props.sv switch_props.sv switch_step_props.sv switch_bind.sv fv_switch.sv
setundef -undriven -anyseq
prep -top fv_switch

[files]
rtl/common/prt_pkg.sv
rtl/taps/prt_taps_pkg.sv
formal/fv_ram_sp.sv
formal/fv_tap_tree.sv
rtl/common/prt_fifo.sv
rtl/taps/prt_window.sv
rtl/taps/prt_tap_prefetch.sv
rtl/taps/prt_tap_shadow.sv
formal/fv_tap_mac.sv
formal/fv_tap_rotator.sv
rtl/taps/prt_tap_sine_rom.sv
rtl/taps/prt_tap_rotator_channel.sv
rtl/taps/prt_tap_rotator_lane.sv
rtl/taps/prt_tap_rotator_steps.sv
rtl/taps/prt_tap_rotator.sv
rtl/taps/prt_tap_mac.sv
rtl/taps/prt_tap_tree.sv
rtl/taps/prt_taps.sv
formal/fill_props.sv
formal/switch_props.sv
formal/switch_step_props.sv
formal/switch_bind.sv
formal/fv_switch.sv
