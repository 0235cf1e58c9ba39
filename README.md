# Potto-RTS

Potto-RTS is the synthesizable SystemVerilog RTL of a radar target and
channel emulator. It turns a pulsed radar's transmitted baseband into the
echo of up to 2,048 moving scatterer paths per pulse, merged onto 32 shared
fractional-delay taps, and scales the result to 16 bits in a two-stage AGC.
It runs on one 384 MHz clock, at 1,536 MS/s on one channel (build W) or
384 MS/s on each of four channels (build M), in ASAP7.

Version 1.1, which adds intra-pulse Doppler to version 1.0. The `VERSION`
register reads major version 1 in bits 23:16, minor version 1 in bits 15:8
and the Doppler capability in bit 24 (Interface specification, section 3.2).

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
  group, and holds a set that does not move. Off, the output is
  bit-identical to version 1.0.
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
| `make accuracy` | The 400 full-range scenes with intra-pulse Doppler, outside the per-landing CI |
| `make elab` | Synthesis elaboration check: no latch, loop, undriven or multiply driven net |
| `make mutants` | Mutant rows of the units whose own tests pass |
| `make coverage` | The tests under Verilator with line and branch coverage |
| `make synth` | Full-size synthesis and timing of both builds |
| `make formal` | Proofs at reduced sizes, and their properties as assertions in the simulator |
| `make pnr` | Layout unit by unit and of the tap bank designs, with equivalence of each routed netlist |
| `make gate` | Netlist tests of the timing unit and of the synthesized top of each build, from X |

## Measured results

The following table gives the requirement targets and what the named make
target measured on the current RTL.

| Target | Requirement | Measured | Make target (test) |
|---|---|---|---|
| Latency at zero programmed delay | at most 80 clocks | 72 clocks in W and M, equal to the package constant | `make test` (`top_latency_w`, `top_latency_m`) |
| NRMSE against the double-precision model, scenes from the reference parameter ranges | at most 0.25 % over 200 random scenes | W: 0.0032 % mean, 0.023 % worst over 200 scenes; M: 0.0036 % mean, 0.026 % worst over 200 scenes | `make test` (`top_full_scenes_w_0`) and `make accuracy` (`top_full_scenes_w_1` to `_7`, `top_full_scenes_m_0` to `_7`) |
| Carrier phase error per contribution, 1 to 10 GHz, up to 6.4 km | at most 0.05 degrees RMS | Phase word of every kept contribution: 0.0067 degrees RMS (W), 0.0058 (M); angle of contributions of at least 1,024 LSB: 0.0106 (W), 0.0105 (M) | `make test` (`top_full_scenes_w_0`) and `make accuracy` (the other `top_full_scenes_*` lines) |
| Carrier phase error at the ports, 10 GHz, up to 6.4 km | at most 0.05 degrees RMS | 0.0133 degrees RMS (W), 0.0135 (M) | `make accuracy` (`top_phase_error_w`, `top_phase_error_m`) |
| Update time of 2,048 contributions | within 2,600 clocks of the pulse strobe | 1,168 clocks worst, W and M | `make test` (`top_update_time_w`, `top_update_time_m`) |
| Range and Doppler of isolated targets | within c/2B and one Doppler bin | 3 of 3 targets (W), 12 of 12 target channels (M) | `make test` (`top_range_doppler_w`, `top_range_doppler_m`) |
| Range and Doppler of moving targets from the reference parameter ranges | within c/2B and one Doppler bin | 16 of 16 targets in two W scenes, 64 of 64 target channels in two M scenes, carriers 2.2 to 9.0 GHz | `make accuracy` (`top_moving_targets_w`, `top_moving_targets_2_w`, `top_moving_targets_m`, `top_moving_targets_2_m`) |
| M clutter cross-channel correlation | 1 - independent fraction | 0.752 against 0.750 | `make test` (`top_clutter_correlation_m`) |

Every output clock of the 400 full-range scenes is also bit-exact with the
bit-true model. The full-range figures are from the run before the CORDIC
change of version 1.0, whose results are bit-identical. The Test plan,
section 3.7, gives the scene draw, and section 8 the CI run time.

The following table gives the figures of intra-pulse Doppler (version 1.1)
against the same targets. Every test named compares every output clock
bit-exactly with the bit-true model.

| Target | Requirement | Measured | Make target (test) |
|---|---|---|---|
| NRMSE with the feature on, bin shift 0, full-range scenes with extended targets | at most 0.25 % over 200 random scenes | W: 0.0030 % mean, 0.0115 % worst over 200 scenes; M: 0.0033 % mean, 0.0137 % worst over 200 scenes; no scene above the target | `make accuracy` (`top_full_doppler_w_0` to `_7`, `top_full_doppler_m_0` to `_7`) |
| Carrier phase error per contribution, per sample within the pulse | at most 0.05 degrees RMS | W 0.0082 degrees RMS, M 0.0091 (same scenes); played coefficient angle of at least 1,024 LSB 0.0154 (W), 0.0164 (M) | `make accuracy` (`top_full_doppler_*`) |
| Added error of the widest recommended bin (shift 14 in W, 16 in M) | within the bound of the Numbers specification, section 5.3 (5.4·10^-4 RMS of the member amplitudes for a full bin) | W 1.9·10^-4 RMS, M 2.5·10^-4 RMS, no segment above the bound for its offsets; NRMSE at most 0.019 % | `make test` (`top_full_doppler_wide_w`, `_m`) |
| Phase at d = 0 and 425 m/s, first 16 clocks of the window | at most 0.05 degrees RMS | 0.0311 degrees RMS (W and M) | `make test` (`top_doppler_d0_w`, `_m`) |
| Phase slope within the pulse against the step between pulses (radial target) | equal within rounding | within 4.1·10^-5 turn over a PRI (W and M) | `make test` (`top_doppler_radial_w`, `_m`) |
| Update time of 2,048 moving contributions, bin shift 0 and 16 | within 2,600 clocks of the pulse strobe | 1,168 clocks worst, W and M | `make test` (`top_update_time_doppler_w`, `_m`) |
| Latency at zero programmed delay with a moving target | at most 80 clocks | 72 clocks in W and M | `make test` (`top_latency_doppler_w`, `_m`) |
| Range and Doppler of isolated moving targets under a long chirp | within c/2B and one Doppler bin | 3 of 3 targets (W), 12 of 12 target channels (M); phase slope within 0.21 % (W) and 0.054 % (M) of the physical rate | `make test` (`top_doppler_chirp_w`, `_m`) |

The following table gives the verification and implementation figures.

| Check | Measured | Make target |
|---|---|---|
| Tests, both builds, in the simulator | Version 1.1: 207 passed, 0 failed, in the CI run of this version (the lines under `make accuracy` left out). Version 1.0: 172 passed, 0 failed before its CORDIC change | `make test` |
| Full-range scene lines outside CI | Version 1.1: the 16 lines with intra-pulse Doppler, 400 scenes, passed on the RTL with the ten-stage rotator (line 0 of each build again on the split MAC); the release lines 1 to 7 of each build and lines 1 to 7 of the 200-scene W test were not run again on the final RTL: M lines 1 and 2 passed on it in a stopped CI run, and every line passed on the first RTL of version 1.1 | `make accuracy` |
| Line and branch coverage of the RTL | Version 1.1: 99.5 % lines, 99.2 % branches, 67 of 68 cover points (one excluded with its reason); the lines added or changed since release 1.0: 100.0 % lines, 99.5 % branches, against 99.3 % and 99.1 % for the rest. Version 1.0: 99.4 % lines, 99.1 % branches, 57 of 58 | `make coverage` |
| Formal proofs | 21 of 21 proof and cover tasks, the grouper and set queue proofs unbounded by k-induction or PDR, and their 7 properties in simulation | `make formal` |
| Mutants | 33 killed, 5 proved equivalent, 2 waived, of 40 rows (10 rows drawn from the lines of intra-pulse Doppler) | `make mutants` |
| Full CI (`bash .ci/run`) | Version 1.1: 42 minutes 4 seconds on 8 cores (`JOBS=8`), every step passing, against the 30-minute target (Known issues); 2 cores not measured on this RTL. Version 1.0: 18 minutes 50 seconds on 8 cores, 49 minutes 12 seconds on 2 cores | `make ci` |
| Synthesis at the slow corner, 2,604 ps | Version 1.1 with the ten-stage rotator: W 1.81 million cells, met by 50 ps; M not completed, stopped three times when the shared machine ran out of memory. First RTL of version 1.1: W 1.78 million cells, met by 1 ps; M 2.79 million cells, met by 13 ps. The tap bank at one window copy with the split MAC meets the estimate by 7 ps (W) and 21 ps (M). Version 1.0: W 1.45 million cells, met by 23 ps; M 1.66 million cells, met by 15 ps | `make synth` |
| Layout and equivalence | Every net routed, no router DRC, no negative setup or hold slack at WC and BC, and every routed netlist equivalent to its RTL, for every unit of version 1.1 in W and M but the tap bank: `prt_geom`, `prt_amp`, `prt_group` and `prt_host` (W and M) and `prt_status` with intra-pulse Doppler before its set hold, the others as in version 1.0. Tap bank modules: `prt_tap_rotator` (nine stages), `prt_tap_mac` (before the split) and `prt_tap_shadow` in W and M. The tap bank at one window copy in W routes clean, is equivalent and meets setup but misses BC hold by 5.6 ps; M was not laid out. The full-size tap bank and the whole top were not laid out (Known issues) | `make pnr` |
| Netlist tests from X | Version 1.1 W top netlists (first RTL and ten-stage rotator): `coarse_d0` bit-true and the X check after reset pass. First M top netlist: X check passes, `coarse_d0` not run because its harness build needs some 21 GB. Timing unit smoke test passes. Version 1.0: W `coarse_d0` and the X check pass; M before its CORDIC change the same | `make gate` |

Synthesis, layout, equivalence and the netlist tests are described in the
Implementation report (`doc/`). Layout is done unit by unit, and the tap
bank, with some 1.15 million cells, at one window copy of four and module by
module.

## Known issues

The open items, each with its reason, are listed in the Known Issues
document in `doc/`.
