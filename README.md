# Potto-RTS

Potto-RTS is the synthesizable SystemVerilog RTL of a radar target and
channel emulator. It turns a pulsed radar's transmitted baseband into the
echo of up to 2,048 moving scatterer paths per pulse, merged onto 32 shared
fractional-delay taps, and scales the result to 16 bits in a two-stage AGC.
It runs on one 384 MHz clock, at 1,536 MS/s on one channel (build W) or
384 MS/s on each of four channels (build M), in ASAP7.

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
| `make elab` | Synthesis elaboration check: no latch, loop, undriven or multiply driven net |
| `make mutants` | Mutant rows of the units whose own tests pass |
| `make coverage` | The tests under Verilator with line and branch coverage |
| `make synth` | Full-size synthesis and timing of both builds |

## Measured results

Results are filled in from the named make target only.

## Known issues

See the list in `doc/known_issues.rst`.
