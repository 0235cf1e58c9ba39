# Potto-RTS

Potto-RTS is the synthesizable SystemVerilog RTL of a radar target and
channel emulator. It turns a pulsed radar's transmitted baseband into the
echo of up to 2,048 moving scatterer paths per pulse, merged onto 32 shared
fractional-delay taps, and scales the result to 16 bits in a two-stage AGC.
It runs on one 384 MHz clock, at 1,536 MS/s on one channel (build W) or
384 MS/s on each of four channels (build M), in ASAP7.

Version 1.2, which adds continuous-wave mode for FMCW radars to version 1.1,
with the integer-delay steps of version 1.3 built. The results below are of
version 1.2 unless a row says otherwise, and the checks of version 1.3 that
have not yet run are listed in the Known Issues document. The `VERSION` register reads major version 1 in bits 23:16, minor
version 2 in bits 15:8, the Doppler capability in bit 24 and the
continuous-wave capability in bit 25 (Interface specification, section 3.2).

## Block diagram

```
 i_trigger -> prt_timing --compute command--> prt_geom -> prt_amp -> prt_group
                  |                              ^           ^          |
                  | gate command                 +-- scene tables ---+  | set queue (8)
                  v                                                 |   v
 converter -> prt_ingress --gated groups, tags--> prt_coarse --groups, marker--> prt_taps
                                                                                 |
                                          converter out <-- prt_agc <-- 32-tap tree
 AXI4-Lite <-> prt_host <-- AXI4 read (descriptors)     prt_status --> status record
```

## Features

- Converter port of four lanes of 16-bit I and Q per clock, with valid and
  overrange flags, in and out.
- Asynchronous trigger with synchronizer, glitch filter and a PRI flywheel
  that tolerates early, late and missing triggers.
- Transmit gate from the trigger and a programmed width, or from an envelope
  detector with hysteresis.
- Scene descriptors fetched over AXI4 on a doorbell, checked by CRC-32 and
  scene rules, double-buffered, and swapped only at CPI boundaries.
- Per pulse, exact integer motion of up to 64 targets, range, look angle,
  antenna gain, aspect and Swerling-I amplitude, carrier phase and delay.
- Grouping of up to 2,048 contributions onto 32 integer-delay slots with
  linear-interpolation weights, dropping by priority on overflow.
- Coarse delay up to 16,384 clocks followed by a scene window of 2,048 clocks.
- Intra-pulse Doppler, on per scene: every contribution's delay and carrier
  phase move within the pulse at its own range rate. Taps are keyed on delay
  and rate bin, and a coefficient rotator in the tap bank rewrites every
  tap's coefficients every 4 clocks from the delay and phase moments of its
  group, and holds a set that does not move. A moving contribution takes its
  integer delay and fraction at the first sample of the gate, and a tap steps
  its integer delay within the set at fixed instants, every 16,384 samples of
  local time plus delay, where its members cross 0 or 1. Off, the output is
  bit-identical to version 1.0.
- Continuous-wave mode, on per scene: the transmit never stops, and the
  coefficient set changes at every update exactly at one output group, with
  no sample lost, repeated or zeroed. Updates come from the trigger, with the
  glitch filter, flywheel and trigger offsets, or from an internal source
  every PRI. Each tap has a second prefetch buffer filled from spare slots of
  the read schedule and a pending coefficient register, and the rotator plays
  a signed local time. Off, the output is bit-identical to version 1.1.
- AGC with coarse shift and fine gain, updated per CPI.
- Error log, saturating counters and a per-CPI status record.

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one folder per unit, file lists `prt_w.f` and `prt_m.f` |
| `dv/` | Reference model, testbenches, test list, mutant table |
| `doc/` | Interface, design, number and unit specifications, design review |
| `syn/` | Timing constraints and layout settings |
| `sw/` | C register header |
| `tools/` | Commands of the synthesis, layout, simulation and equivalence tools |

The commands of the team's tools are kept in `tools/`, whose README lists
their versions and which tool runs each step.

## Running

The test command is `bash .ci/run`, which installs what it needs and runs
`make ci`.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make test` | Unit and top-level tests, directed and random, on fixed seeds |
| `make accuracy` | The full-range scene lines but line 0 of W, lines 1 to 7 of the 200-scene W test, the moving-target and port phase-error tests, the 400 full-range scenes with intra-pulse Doppler, the full-range CW lines and the full-range Doppler lines at the format's velocities, outside the per-landing CI |
| `make long` | The longest lines of the test list (line 0 of the full-range W scenes and of the 200-scene W test, the enable toggle and the wide-bin lines), outside the per-landing CI, where shorter lines of the same cases run |
| `make elab` | Synthesis elaboration check: no latch, loop, undriven or multiply driven net |
| `make mutants` | Mutant rows of the units whose own tests pass, but the rows that only a proof resolves |
| `make mutants-prove` | Equivalence proofs of the mutant rows that no test can kill, outside the per-landing CI |
| `make coverage` | The tests under Verilator with line and branch coverage |
| `make synth` | Full-size synthesis and timing of both builds |
| `make formal` | Proofs at reduced sizes, and their properties as assertions in the simulator |
| `make pnr` | Layout unit by unit and of the tap bank designs, with equivalence of each routed netlist |
| `make gate` | Netlist tests of the timing unit and of the synthesized top of each build, from X |

## Measured results

The following table gives the requirement targets and what the named make
target measured. Every figure is of the final RTL of version 1.1 (commit
`e32134a`, in which the coefficient rotators hold a still set), and with
intra-pulse Doppler off it equals that of version 1.0 to the digits given.

| Target | Requirement | Measured | Make target (test) |
|---|---|---|---|
| Latency at zero programmed delay | at most 80 clocks | 72 clocks in W and M, equal to the package constant | `make test` (`top_latency_w`, `top_latency_m`) |
| NRMSE against the double-precision model, scenes from the reference parameter ranges | at most 0.25 % over 200 random scenes | W: 0.0032 % mean, 0.023 % worst over 200 scenes; M: 0.0036 % mean, 0.026 % worst over 200 scenes | `make long` (`top_full_scenes_w_0`) and `make accuracy` (`top_full_scenes_w_1` to `_7`, `top_full_scenes_m_0` to `_7`) |
| Carrier phase error per contribution, 1 to 10 GHz, up to 6.4 km | at most 0.05 degrees RMS | Phase word of every kept contribution: 0.0067 degrees RMS (W), 0.0058 (M); angle of contributions of at least 1,024 LSB: 0.0106 (W), 0.0105 (M), same scenes | `make long` (`top_full_scenes_w_0`) and `make accuracy` (the other `top_full_scenes_*` lines) |
| Carrier phase error at the ports, 10 GHz, up to 6.4 km | at most 0.05 degrees RMS | 0.0133 degrees RMS (W), 0.0135 (M), on e32134a and again on the RTL of version 1.2 at commit 6733736 | `make accuracy` (`top_phase_error_w`, `top_phase_error_m`) |
| Update time of 2,048 contributions | within 2,600 clocks of the pulse strobe | 1,168 clocks worst, W and M | `make test` (`top_update_time_w`, `top_update_time_m`) |
| Range and Doppler of isolated targets | within c/2B and one Doppler bin | 3 of 3 targets (W), 12 of 12 target channels (M) | `make test` (`top_range_doppler_w`, `top_range_doppler_m`) |
| Range and Doppler of moving targets from the reference parameter ranges | within c/2B and one Doppler bin | 16 of 16 targets in two W scenes, 64 of 64 target channels in two M scenes, on e32134a and again on 6733736 | `make accuracy` (`top_moving_targets_w`, `top_moving_targets_2_w`, `top_moving_targets_m`, `top_moving_targets_2_m`) |

Every output clock of the 400 full-range scenes is also bit-exact with the
bit-true model. The Test plan, section 3.7, gives the scene draw and the
figures of each build, and section 8 the CI run time.

The following table gives the figures of intra-pulse Doppler (version 1.1),
on the same RTL. Every test named compares every output clock bit-exactly
with the bit-true model. Two rows hold a bound of the specification or a
check of the Test plan instead of a requirement.

| Target | Requirement or bound | Measured | Make target (test) |
|---|---|---|---|
| NRMSE with the feature on, bin shift 0, full-range scenes with extended targets and gates up to the WINDOW rule's limit | at most 0.25 % over 200 random scenes | On the RTL of version 1.2 at commit 6733736, and with the same figures on the final RTL f7134f8, W: 0.0076 % mean, 0.64 % worst over 200 scenes, worst 0.011 % up to 1,024 clocks, 0.056 % up to 8,192 and 0.64 % above (one miss of 8 scenes, at a drift of 0.183 sample); M: 0.0050 % mean, 0.065 % worst, no miss. Against the echo model; missed above 8,192 clocks in W (Known issues, item 17) | `make accuracy` (`top_full_doppler_w_0` to `_7`, `top_full_doppler_m_0` to `_7`) |
| Carrier phase error per contribution, per sample within the pulse | at most 0.05 degrees RMS | On 6733736, W 0.0086 degrees RMS, M 0.0096 (same scenes), at most 0.0154 in any band of gate width; played coefficient angle of at least 1,024 LSB 0.0157 (W), 0.0162 (M) | `make accuracy` (`top_full_doppler_*`) |
| NRMSE and carrier phase over a gate of 32,000 clocks at 425 m/s under a chirp over 0.6 of the sample rate | at most 0.25 % and 0.05 degrees RMS | On 6733736, NRMSE 8.9 % (W) and 2.2 % (M) in the first pulse, 0.17 % and 0.055 % in the second; phase 0.031 (W) and 0.033 (M) degrees RMS; missed (Known issues, item 17) | `make test` (`top_doppler_long_w`, `_m`) and `make accuracy` (`top_doppler_long_targets_w`, `_m`) |
| Added error of the widest recommended bin (shift 14 in W, 16 in M) | bound of the Numbers specification, section 5.3: 5.4·10^-4 RMS of the member amplitudes for a full bin | On 6733736, W 1.8·10^-4 RMS, M 2.5·10^-4 RMS, no segment above the bound for its offsets; NRMSE at most 0.018 % | `make long` (`top_full_doppler_wide_w`, `_m`) |
| Phase at d = 0 and 425 m/s, first 16 clocks of the window | at most 0.05 degrees RMS | 0.0311 degrees RMS (W and M) | `make test` (`top_doppler_d0_w`, `_m`) |
| Phase slope within the pulse against the step between pulses (radial target) | check of the Test plan, section 3.9: within 10^-4 turn over a PRI | within 4.1·10^-5 turn (W and M) | `make test` (`top_doppler_radial_w`, `_m`) |
| Update time of 2,048 moving contributions, bin shift 0 and 16 | within 2,600 clocks of the pulse strobe | 1,168 clocks worst, W and M | `make test` (`top_update_time_doppler_w`, `_m`) |
| Latency at zero programmed delay with a moving target | at most 80 clocks | 72 clocks in W and M | `make test` (`top_latency_doppler_w`, `_m`) |
| Range and Doppler of isolated moving targets under a long chirp | within c/2B and one Doppler bin | 3 of 3 targets (W), 12 of 12 target channels (M); phase slope within 0.20 % (W) and 0.053 % (M) of the physical rate | `make test` (`top_doppler_chirp_w`, `_m`) |

The pulsed figures above are of pulsed scenes. Moving contributions take
their delay at the middle of the played samples since version 1.2. The
full-range, long-gate and wide-bin rows are of the RTL of version 1.2
(commit `6733736`) against the echo model, and they equal those of the RTL
of the middle reference (commit `9b8257e`) to the digits given (Test plan,
section 3.12).

The following table gives the figures of continuous-wave mode (version
1.2), on the final RTL. Every test named compares every output clock
bit-exactly with the bit-true model and runs in both builds.

| Target | Requirement | Measured | Make target (test) |
|---|---|---|---|
| Switch of a still set under a continuous chirp, 200 updates | no sample lost, repeated or changed | output equal to the input delayed and scaled at every switch, W and M | `make test` (`top_cw_still_w`, `_m`) |
| NRMSE and carrier phase of moving targets up to 425 m/s with intra-pulse Doppler, impulse input, 200 and 25 updates | at most 0.25 % and 0.05 degrees RMS | M: 0.065 % and 0.059 %, phase 0.017 to 0.034 degrees RMS per contribution. W: 0.30 % and 0.38 %, phase 0.018 to 0.033 degrees RMS; NRMSE missed in W (Known issues, item 29) | `make test` (`top_cw_doppler_m`, `top_cw_offset_m`; `top_cw_doppler_w` and `top_cw_offset_w` are known) |
| NRMSE and carrier phase over 200 full-range CW scenes per build, reference ranges, intra-pulse Doppler on, both update sources | at most 0.25 % and 0.05 degrees RMS | every output clock bit-exact in all 400 scenes. M: worst scene 0.166 %, mean 0.012 %, phase within the update 0.0098 degrees RMS, phase word 0.0059 degrees. W: worst scene 1.93 %, mean 0.111 %, 26 of 200 scenes above 0.25 %, all at a PRI above 10,000 clocks; phase within the update 0.0092 degrees RMS, phase word 0.0055 degrees. NRMSE missed in W, every W line known (Known issues, item 33). At the format's velocities and carriers, beyond the reference ranges, both builds miss both targets (64.8 % and 17.2 % worst, same item). A refresh of the set in parts of at most 5,488 clocks, evaluated in the models and not built, brings every W scene within 0.25 % (worst 0.199 %, Numbers specification, section 5.4) | `make accuracy` (`top_full_cw_m_*`; `top_full_cw_w_*` and `top_full_cw_format_*` are known; the refresh in `model_cw_refresh_w`, `_m`) |
| Range and Doppler of isolated targets under an FMCW transmit signal | within c/2B and one Doppler bin | every target within c/2B (0.39 m in W, 0.78 m in M) and one bin of 3,125 Hz | `make test` (`top_cw_fmcw_w`, `_m`) |
| Update time of 2,048 contributions with CW on | within 2,600 clocks of the update strobe | 1,154 clocks worst, W and M | `make test` (`top_update_time_cw_w`, `_m`) |
| Latency at zero programmed delay in CW | at most 80 clocks | 72 clocks in W and M | `make test` (`top_latency_cw_w`, `_m`) |
| Saturations of the status record at the end of a CW update that no next load cuts short | as the bit-true model | `COEF_SAT` and the record count of the last saturating update as the model in all four parts, after a disable, a loss of lock and before both swaps (W 21, 46, 469 and 492, M 232, 228, 1,788 and 1,824) | `make test` (`top_cw_sat_end_w`, `_m`) |

The following table gives the verification and implementation figures.

| Check | Measured | Make target |
|---|---|---|
| Tests, both builds, in the simulator | On the RTL of the drain end and the held CW step (commit `0240f5e`), in its CI run: 341 passed, 0 failed, and 4 known failures (Known issues, items 26, 29 and 43), the lines under `make accuracy` and `make long` left out. Version 1.2: 285 passed, 0 failed, and 9 known failures (measures of intra-pulse Doppler against the echo model in long gates, at gate edges and in W CW scenes, Known issues), in the 8-core CI run of the final RTL of version 1.2, the lines under `make accuracy` left out. Version 1.1: 232 passed, 0 failed | `make test` |
| Full-range scene lines outside CI | With the gate drawn over its whole range: all 16 feature-off lines passed on version 1.2, worst scene NRMSE 0.057 % (W) and 0.031 % (M), contribution angle at most 0.0120 degrees RMS in a line (Test plan, section 3.7). On commit 6733736: 15 of the 16 Doppler lines and both wide lines passed, `top_full_doppler_w_5` is known (0.64 %), all eight 200-scene W lines and the port phase-error and moving-target tests passed, and `top_doppler_long_targets_w` and `_m` are known (8.9 % and 2.2 %), every figure as before (Test plan, section 3.12) | `make long` (`top_full_scenes_w_0`), `make accuracy` |
| Line and branch coverage of the RTL | On `0240f5e`, in its CI run: 99.5 % lines (4,172 of 4,192), 99.4 % branches (3,490 of 3,510), 105 of 106 cover points hit and one excluded with its reason. Version 1.2: 99.5 % lines (3,890 of 3,910), 99.4 % branches (3,260 of 3,279), 98 of 99 cover points hit and one excluded with its reason, in the 8-core CI run of the final RTL. The lines changed since commit d6300b5, the start of version 1.2: 292 of 292 lines and 260 of 260 branches, against 99.4 % and 99.4 % for the rest, with two exclusions given reasons (Known issues, item 35) | `make coverage` (`--new-since d6300b5`) |
| M clutter cross-channel correlation | 0.7518, 0.7534 and 0.7522 for channel 0 against 1, 2 and 3, against the programmed 0.7500 | `make test` (`top_clutter_correlation_m`) |
| Formal proofs | On `0240f5e`, in its CI run: 28 of 28 proof and cover tasks and the properties of the nine harnesses as assertions in the simulator, with the flywheel's drain wait and the held CW step. Version 1.2: 26 of 26 proof and cover tasks, with the unbounded spare-slot proof of CW mode and the CW switch and fill proofs bounded at depths 72 and 56, and the properties of the nine harnesses as assertions in the simulator | `make formal` |
| Mutants | 55 rows (12 drawn from the lines of CW mode and the middle reference): 46 killed and 2 waived by `make mutants` in the CI run of version 1.2, and the other 7 proved equivalent by `make mutants-prove` on the final RTL (27212da), row 66 through a harness of the window read (Test plan, section 9) | `make mutants`, `make mutants-prove` |
| Full CI (`bash .ci/run`) | On `060ce72`: 3,280 s (55 minutes) on 8 cores from a fresh clone with an empty HOME, nothing else running, every step passing (341 tests passed, 0 failed, 4 known; coverage, formal and mutants as on `0240f5e`), against a target of 30 minutes. On `0240f5e`: 4,042 s (67 minutes) on 8 cores from a fresh clone with an empty HOME, every step passing, with layout, synthesis and test jobs running beside it for most of the run, against a target of 30 minutes. Not run on 2 cores, where it is estimated at 3.3 hours against the limit of 120 minutes (Known issues, item 42). Version 1.2, final RTL, with the longest lines under `make long`: 15 minutes 16 seconds on 8 cores and 63 minutes 7 seconds on 2 cores, from a fresh clone with an empty HOME, nothing else running, every step passing, against targets of 30 and 100 minutes (Test plan, section 8.9). Version 1.1: 14 minutes 20 seconds on 8 cores, 48 minutes 42 seconds on 2 cores | `make ci` |
| Synthesis at the slow corner, 2,604 ps | `make synth` as one call on `8a74f31`, in a clean clone: every unit and both tops meet the estimate, W top 2.30 million cells met by 15 ps, M top 3.52 million cells met by 48 ps, the full-size tap bank met by 3 ps (W) and 4 ps (M), the smallest unit margin 0 ps (`prt_host` M) (Implementation report, section 12) | `make synth` |
| Layout and equivalence | `make pnr` as one call on `c732de5`, in a clean clone, at the port budgets of the Implementation report, section 2: every unit whole in W and M, the tap bank at one window copy (`prt_taps_c1`) and each tap bank module, 32 layouts (once where both builds give one netlist), each with every net routed, no router DRC, a minimum and a maximum delay on every port, no negative setup or hold slack at WC and BC and a routed netlist equivalent to its RTL; the smallest margins +37.5 ps of WC setup (`prt_amp` W) and +3.3 ps of BC hold (`prt_host` W) (Implementation report, section 12). The full-size tap bank and the whole top were not laid out (Known issues, item 1) | `make pnr` |
| Netlist tests from X | Version 1.2, final RTL (f7134f8), and 347847c before it: on the W top netlist `coarse_d0` is bit-true and the X check after reset passes; on the M top netlist the X check passes. `coarse_d0` was not run on the M netlist because its harness build needs some 26 GB, against 23 GB on this machine, and lower optimization saved at most 5 % (Known issues, item 16). The timing unit smoke test passed on the netlist of f7134f8 (Implementation report, section 9). Version 1.1 and 1.0: `coarse_d0` and the X check pass on every W netlist, and the X check on every M netlist | `make gate` |

Synthesis, layout, equivalence and the netlist tests are described in the
Implementation report (`doc/`). Layout is done unit by unit, and the tap
bank, with some 1.15 million cells, at one window copy of four and module by
module.

## Known issues

The open items, each with its reason, are listed in the Known Issues
document in `doc/`.
