// =============================================================================
// prt_w.f : file list of build W
// =============================================================================

common/prt_pkg.sv
taps/prt_taps_pkg.sv
macros/fakeram7_256x256.sv
macros/fakeram7_64x256.sv
common/prt_ram_sp.sv
common/prt_sync.sv
common/prt_fifo.sv
common/prt_sqrt.sv
common/prt_cordic_vec.sv
common/prt_cordic_rot.sv
common/prt_recip.sv
common/prt_lfsr.sv
common/prt_gauss_rom.sv
common/prt_gauss.sv
host/prt_crc32.sv
host/prt_desc_fetch.sv
host/prt_desc_check.sv
host/prt_scene_tables.sv
host/prt_target_order.sv
host/prt_log.sv
host/prt_host_counters.sv
host/prt_axil_regs.sv
host/prt_host.sv
timing/prt_glitch_filter.sv
timing/prt_flywheel.sv
timing/prt_timing.sv
ingress/prt_dc_track.sv
ingress/prt_envelope.sv
ingress/prt_gate.sv
ingress/prt_ingress.sv
coarse/prt_coarse.sv
taps/prt_window.sv
taps/prt_tap_prefetch.sv
taps/prt_tap_shadow.sv
taps/prt_tap_sine_rom.sv
taps/prt_tap_rotator_channel.sv
taps/prt_tap_rotator_lane.sv
taps/prt_tap_rotator_steps.sv
taps/prt_tap_rotator.sv
taps/prt_tap_mac.sv
taps/prt_tap_tree.sv
taps/prt_taps.sv
clutter/prt_clutter_gain.sv
clutter/prt_clutter_mix.sv
clutter/prt_clutter.sv
noise/prt_noise.sv
agc/prt_agc.sv
agc/prt_status.sv
geom/prt_geom_queue.sv
geom/prt_geom_scatter.sv
geom/prt_geom.sv
amp/prt_amp_cos_rom.sv
amp/prt_amp_swerling_rom.sv
amp/prt_amp_mul.sv
amp/prt_amp_normalize.sv
amp/prt_amp_pair_mul.sv
amp/prt_amp_swerling.sv
amp/prt_amp_gain.sv
amp/prt_amp_delay.sv
amp/prt_amp_rate.sv
amp/prt_amp_lane.sv
amp/prt_amp.sv
group/prt_group_match.sv
group/prt_group_slots.sv
group/prt_set_queue.sv
group/prt_group.sv
prt_top.sv
