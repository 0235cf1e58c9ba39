.. ============================================================================
.. known_issues.rst : open items, missed targets and limits
.. ============================================================================

==========================
Potto-RTS Known Issues
==========================

1 Open items
============

Each line below is an open item with its reason, and each names the make
target or document that shows it where one exists. None of them is a
known data corruption or hang. Items 26, 29 and 33 hold the known failures
of the test list that measure intra-pulse Doppler against the echo model, in
pulsed and continuous-wave scenes.

The following table lists the open items.

====  ==============================================================  ==========================================================
No.   Item                                                            Reason or figure
====  ==============================================================  ==========================================================
1     The full-size tap bank and the whole top have not been laid     The tap bank has over a million cells. It is laid out at
      out                                                             one window copy and module by module (Implementation
                                                                      report, sections 5 and 12), which does not cover the
                                                                      assembled word fanning out to four copies or the tap sums
                                                                      crossing a full bank to the tree input register. On the
                                                                      final RTL the bank at one copy was laid out by ``make
                                                                      pnr`` in both builds, and both routed netlists are
                                                                      equivalent to their RTL
2     Unit port budgets add up only under a top that is not laid      Every unit times its ports against the clock at one of its
      out                                                             registers, with budgets that leave 146 ps for the top
                                                                      (Implementation report, section 2). Two units that each
                                                                      close also close between them only if the top's tree
                                                                      reaches the registers of both at one edge and its merge of
                                                                      count strobes and wires stay within 146 ps. The top's
                                                                      synthesis times it before placement, at the slow corner
                                                                      only and with the reset cut, so neither is checked at WC
                                                                      and BC. Paths through a unit with no register are left out
                                                                      of the unit constraints. The lead match of the tap shadow
                                                                      and the step decision of the rotator are timed in the
                                                                      bank at one copy only, and the reset to the AXI-Lite ready
                                                                      outputs of ``prt_host`` nowhere
3     The netlist tests of the top run one harness test               ``make gate`` runs ``coarse_d0`` on each top netlist and
                                                                      an X check with idle inputs. Three tests read signals
                                                                      inside the top and are refused on a netlist
4     Look-angle error grows at very short range                      The vectoring CORDIC works on the unnormalized vector:
                                                                      about 10 LSB at 1 mm (Geometry unit specification, section
                                                                      8)
5     The port-level carrier phase figure covers contributions of at  Below that, rounding to 18 bits dominates the angle
      least 1,024 LSB                                                 (Amplitude unit specification, section 8). The full-range
                                                                      tests also compare the phase word of every kept
                                                                      contribution
6     The aspect table near a zero of cos θ has a fixed absolute      Up to 0.053 % of the value where c(θ) is at least 0.02
      error of 0.88 LSB                                               (Amplitude unit specification, section 6.1)
7     The BUDGET rule counts half the contributions, while the        At most 128 clocks, inside the 256-clock overhead. The
      amplitude unit spends a clock on an odd path of a scatterer     rule cannot fail within the descriptor ranges
8     M clutter mixing factors are valid from 200 clocks after reset  A descriptor fetch takes at least 1,577 clocks, so no
                                                                      window can start earlier
9     The coarse delay needs 4 clocks between a pulse's last output   The scene rules give at least 64 (the quiet gap)
      group and the next marker
10    Outside the scene rules, a trigger that comes before the        The scene rules keep every set shorter than the strobe
      pulse's compute command has left is ignored without a log       spacing (at most about 1,300 against at least 3,440
      entry                                                           clocks). The flywheel progress proof bounds busy to 3
                                                                      clocks in a row (Formal Proofs, section 3)
11    Two mutant rows are waived                                      Rows 3 and 14 of the mutant table, each with its reason in
                                                                      the table. Row 66, a reset value that no test can see
                                                                      either, is proved instead (item 20)
12    Dropping a finished set on a full set queue is not exercised    An assertion forbids it, and at most seven sets are in
                                                                      flight
13    The update-time test reads three signals inside the top         A metacomment keeps them visible to every simulator
14    The moving-target test uses one scatterer and one path per      It checks range and Doppler of isolated targets, with a
      target, a flat antenna and look angles up to 69.5°              flat antenna, no Swerling, clutter or noise
15    A CI run needs 5 to 11 GB of free disk, and ``make pnr`` 18 GB  Seen in the CI runs of the Test plan, section 8, and in
                                                                      ``make pnr`` on the final RTL (Implementation report,
                                                                      section 12), whose layouts keep 15 GB of final views and
                                                                      whose synthesis and equivalence folders take 2.7 GB more.
                                                                      Coverage builds take 4 to 8 GB. A layout keeps only its
                                                                      final views, and the one-copy tap bank still needs about 9
                                                                      GB while it runs
16    The netlist check ``coarse_d0`` has not run on an M top         The harness build holds the netlist in the front end of
      netlist of version 1.1 or 1.2                                   the simulator at about 7.8 kB per cell. On the M netlist
                                                                      of 347847c (3,322,938 cells) it was stopped at 22.7 GB
                                                                      with the lowest optimization, and it needs some 26 GB,
                                                                      while the machine has 23 GB. ``coarse_d0`` and the X check
                                                                      pass on the W netlists of 347847c and of every RTL of
                                                                      version 1.1 that was synthesized, and the X check passes
                                                                      on the M netlists of 347847c, of the first RTL of version
                                                                      1.1, of 639ead6 and of e32134a (Implementation report,
                                                                      section 7)
18    The full-range scene lines, the 200-scene W test, the moving-   They keep the CI within its time on 2 cores (Test plan,
      target and port phase-error tests, the 400 full-range scenes    sections 8.6 and 8.8). Line 0 of the full-range W scenes
      with intra-pulse Doppler, ``top_doppler_long_targets``,         and of the 200-scene W test, ``top_enable_toggle`` and
      ``top_enable_toggle`` and the wide-bin lines run outside the    ``top_full_doppler_wide`` run under ``make long``, and the
      per-landing CI                                                  others under ``make accuracy``. CI keeps shorter lines of
                                                                      the same cases (``top_full_scenes_short_w``,
                                                                      ``top_rms_error_12``, ``top_enable_toggle_short`` and
                                                                      ``top_full_doppler_wide_short``), which pass in the CI
                                                                      runs of the final RTL of version 1.2 (``f7134f8``, Test
                                                                      plan, section 8.9). The lines of ``make long`` passed on
                                                                      ``347847c`` with the logs of the CI run and again on
                                                                      ``f7134f8``. With the draw over the whole gate range,
                                                                      ``top_full_scenes_w_2`` and ``_m_0`` passed on the RTL of
                                                                      the middle reference and the other 13 feature-off lines on
                                                                      version 1.2 (Test plan, section 3.7). On the RTL of the
                                                                      integer-delay steps only the lines of Test plan, section
                                                                      3.19 have run (item 41)
19    The event counters ``DROPPED`` and ``COEF_SAT`` also count a    The status record counts only the sets of pulses that were
      set that a drain flushed before it was played                   issued (Interface specification, section 3.8), while the
                                                                      counters count every set the grouper and the rotators
                                                                      finished
20    Seven mutant rows are left to ``make mutants-prove``,           Rows 17, 35, 36, 38, 47, 57 and 66 (Test plan, sections
      outside the per-landing CI                                      9.4 and 9.5). ``make mutants`` reports them as left to
                                                                      that target. ``make mutants-prove`` passed all seven on
                                                                      commit ``27212da`` in 19 minutes with two jobs. It must
                                                                      pass again whenever a file that holds such a row changes,
                                                                      and the per-landing CI does not check that. Row 66 is
                                                                      proved through a harness that passes on the window's
                                                                      buffer number only under its read strobe, after a check
                                                                      that the row reaches no other window output
21    The coverage run of CI leaves out 261 top-level tests whose     They were picked on the data of three 8-core CI runs and,
      lines, branches and cover points the other tests hit            for the CW and step lines, of one run of the test list
                                                                      under Verilator (Test plan, sections 8.5, 8.8 and 8.10).
                                                                      A later change of the RTL whose lines only a left-out
                                                                      test reaches lowers the figures without failing CI while
                                                                      every cover point is hit and each total stays above 90 %.
                                                                      ``python3 dv/coverage/coverage.py --with-left-out`` runs
                                                                      them and fails on any difference
24    Version 1.2 has not been laid out as a whole                    Both tops of the final RTL (f7134f8) meet the synthesis
                                                                      estimate (W by 8 ps, M by 30 ps). On their netlists
                                                                      ``coarse_d0`` and the X check of ``make gate`` pass in W,
                                                                      and the X check in M (item 16). The timing unit smoke test
                                                                      passed on f7134f8. Every unit and tap bank module that
                                                                      changed was laid out, in both builds or once where both
                                                                      builds give one netlist, with every net routed, no router
                                                                      DRC violation, no negative slack at WC and BC and a routed
                                                                      netlist equivalent to its RTL, ``prt_host`` M on its
                                                                      second layout with a setup margin of 20 ps. ``prt_group``
                                                                      synthesizes to the netlist of version 1.1. ``prt_taps_c1``
                                                                      on 347847c, whose tap bank RTL is that of f7134f8, closes
                                                                      at +170.5 ps (W) and +307.6 ps (M) of WC setup and +20.1
                                                                      ps and +21.9 ps of BC hold in ``make pnr`` (item 1;
                                                                      Implementation report, sections 3, 7 and 9)
25    In continuous-wave mode a fraction is extrapolated between the  Version 1.3 steps each tap's integer delay at instants
      integer-delay steps of its tap, and an update shorter than the  16,384 samples apart (Numbers specification, section 5.4).
      first step instant is not stepped                               The first step leaves a member extrapolated by at most
                                                                      \|α\|·U_s/2 and later steps by at most \|α\|·U_s, 0.023
                                                                      and 0.046 sample at 425 m/s, in place of the drift over
                                                                      the whole PRI of version 1.2. An update with no instant
                                                                      inside its skip bound (a PRI of at most 4,160 clocks in W
                                                                      and 16,448 in M with no early trigger or offset) keeps the
                                                                      drift of version 1.2 over its PRI, as item 29 shows. A
                                                                      refresh of the set in parts of a long update was evaluated
                                                                      in the models before the steps were chosen and was not
                                                                      built. Its figures are kept in the Design review
26    At a gate edge, the first or last echo sample of a moving       The tap's integer delay changes only at its step instants
      contribution can differ from the echo model by more than 1 %    and the echo model's wherever the fraction crosses 0 or 1,
      of the sample                                                   while the gated input steps at the gate edges. Where the
                                                                      two delays differ at an edge, the tap interpolates across
                                                                      the edge and the output leaves the 1 % tolerance of the
                                                                      probe. On the RTL of version 1.3 (commit efd7bce), at the
                                                                      format's largest velocity, ``top_doppler_probe_drift_w``
                                                                      and ``_m`` have 6 of 31,380 and 4 of 31,394 output clocks
                                                                      outside it, all at the gate edges of the two echoes, with
                                                                      every output clock bit-exact with the bit-true model and
                                                                      an NRMSE of 0.117 % (W) and 0.048 % (M). Both are listed
                                                                      as known. ``top_doppler_probe_long_gate_w``, which showed
                                                                      the effect on version 1.2, passes (NRMSE 0.044 %, Test
                                                                      plan, section 3.19)
27    The carrier phase of a moving contribution is applied at the    The echo model plays the transmit instant m − f, so each
      transmit sample of the tap's first sample                       contribution carries a constant phase offset of β·f, at
                                                                      most 0.0066° in W and 0.027° in M at 425 m/s and 10 GHz.
                                                                      It is found by reasoning and is part of the measured phase
                                                                      within the pulse
28    The wide-bin lines draw gates of at most 1,024 clocks           Their shift is the widest recommended for gates of up to
                                                                      2,048 clocks (Interface specification, section 5.4), so
                                                                      the added error of a wide bin over longer gates is
                                                                      measured only by ``top_doppler_probe_long_gate_*`` at one
                                                                      less shift per doubling
29    The NRMSE target is missed in CW in W on a wideband input at    On the RTL of version 1.3 (commit efd7bce)
      a PRI that holds no step instant                                ``top_cw_offset_w`` gives 0.380 % (±425 m/s) against the
                                                                      double model on an impulse input, with every output clock
                                                                      bit-exact with the bit-true model and a carrier phase of
                                                                      0.031° and 0.033° RMS per target. Its PRI of 3,840 clocks
                                                                      holds no step instant, so its fractions drift over the
                                                                      whole update as on version 1.2 (item 25). It is listed as
                                                                      known. ``top_cw_doppler_w``, known on version 1.2 at
                                                                      0.30 %, passes at 0.228 % on the integrated RTL of the
                                                                      steps before the cancel (``make test``)
30    A scene swap moves every tap far only at every second CW        A new scene's bank is freed by the first release of the
      switch                                                          scene before it, so ``top_cw_taps_move`` and
                                                                      ``top_cw_notice`` swap every two updates, and in between
                                                                      the taps move by less than a sample at 2,500 m/s. Found
                                                                      by reasoning
31    ``top_cw_fmcw`` cannot see a fault at a switch                  The dechirp skips the samples of each chirp that still
                                                                      hold the echo of the one before, which are the ones next
                                                                      to the switch. It passed on RTL whose switches zeroed the
                                                                      taps. The bit-true tests cover the switches
32    The bounded CW switch proofs reach only the first update        Depths 72 and 56 (Formal proofs, section 3). Later
      after reset                                                     switches are checked in simulation only
33    Full-range continuous-wave scenes of W missed the NRMSE target  Over 200 scenes per build from the reference ranges, on
      at PRIs above 10,000 clocks on version 1.2, and scenes at the   the final RTL of version 1.2 (f7134f8), every output clock
      format's velocities and carriers miss both targets              was bit-exact with the bit-true model. M met both targets
                                                                      (worst scene 0.166 %, phase within the update 0.0098°
                                                                      RMS), and W met the phase target (0.0092° RMS) and missed
                                                                      the NRMSE target in 26 scenes, worst 1.93 % at a drift of
                                                                      0.308 sample, because the tap extrapolated the fraction
                                                                      over the whole PRI. At the format's velocities (range
                                                                      rates up to about 8,300 m/s) and carriers up to 38.4 GHz
                                                                      the worst scene NRMSE was 64.8 % (W) and 17.2 % (M) and
                                                                      the phase within the update 0.364° and 0.410° RMS
                                                                      (6733736). Version 1.3 bounds the extrapolation by its
                                                                      steps (item 25), and none of these lines has a result on
                                                                      its RTL yet (Test plan, section 3.19).
                                                                      ``top_full_doppler_format_w`` and ``_m``, the pulsed lines
                                                                      at the format's velocities and carriers, have not run
                                                                      either. ``make accuracy``, ``top_full_cw_w_*``,
                                                                      ``top_full_cw_format_*`` and ``top_full_doppler_format_*``
                                                                      listed as known, ``top_full_cw_m_*`` passing (Test plan,
                                                                      sections 3.8 and 3.16)
34    The adder tree at one window copy does not elaborate in the     Its zero assignments by ``'{default: ...}`` are refused
      proof flow                                                      there, so the CW switch proof takes a stand-in tree with
                                                                      free outputs (Formal proofs, section 3). Synthesis and
                                                                      simulation read the RTL as it is
35    The coverage of the lines changed for version 1.2 rests on two  The changed lines are covered at 292 of 292 lines and 262
      exclusions                                                      of 262 branches against 99.4 % for the rest, in the CI
                                                                      runs of the final RTL (``coverage.py --new-since
                                                                      d6300b5``, Test plan, section 8.9). The saturation of the
                                                                      trigger offset in the flywheel, which the accept window
                                                                      never reaches, and a simulation-only saturation of the
                                                                      rotator report age are excluded with their reasons (Test
                                                                      plan, section 7.4)
38    The full-range CW lines draw some descriptor fields over less   ``k_delay`` stays at the physical value of the sample
      than their whole range                                          rate, D follows from the placement of the scene (at most
                                                                      3,403 clocks), extra path lengths are at most 27 m, every
                                                                      scene has at least one target, scatterer and path, and the
                                                                      AGC, noise and clutter fields are fixed. The reasons are
                                                                      given in the Test plan, section 3.16
41    Checks of the integer-delay steps that have not run             On the final RTL of the steps: ``make gate``, ``make
                                                                      mutants-prove`` as a whole
                                                                      (rows 17, 35, 38, 47, 57 and 74 were proved, row 36
                                                                      stopped unfinished), and the CI time on 2 cores. Of ``make
                                                                      accuracy``, the full-range CW lines, the feature-off
                                                                      lines, the format lines and 12 of the 16 full-range
                                                                      Doppler lines (Test plan, section 3.19). The layouts of
                                                                      the changed units are given in the Implementation report
                                                                      as far as they ran. In the bit-true model against the
                                                                      double-precision model, 200 full-range CW scenes per build
                                                                      gave a worst NRMSE of 0.103 % (W) and 0.168 % (M), which
                                                                      the RTL lines have not yet measured
42    The CI exceeds its time targets on the RTL and model of the     The CI (``bash .ci/run``) of commit ``0240f5e``, which
      integer-delay steps                                             holds the drain end and the held CW step, took 4,042 s on
                                                                      the 8-core machine in a fresh clone with an empty HOME,
                                                                      every step passing, with layout, synthesis and test jobs
                                                                      running beside it for most of the run. That of
                                                                      ``530d008`` took 3,089 s and that of ``060ce72`` 3,280 s,
                                                                      each with nothing else running, against a target of 30
                                                                      minutes. Profiles of four lines put 97 to
                                                                      99 % of their time in the simulated RTL and at most 1.5 %
                                                                      in the model (Test plan, section 8.10). The RTL of the
                                                                      steps takes 1.5 to 3 times the simulation time per clock
                                                                      of version 1.2. With the 73 lines that left the coverage
                                                                      run, the CI needs an estimated 24,000 CPU seconds, some
                                                                      3.3 hours on 2 cores against a limit of 120 minutes. A
                                                                      run on 2 cores was not made
43    The W line of rotated saturations after group 2,048 no longer   ``top_doppler_saturation_w`` places its receding targets
      reaches its case                                                at fractions of 0.97 and 0.64 near the largest tap delay,
                                                                      so that with the delay taken at the middle of the gate a
                                                                      W1 passes full scale late in the gate. With the delay at
                                                                      the gate start the first target crosses 1 within the first
                                                                      half step interval and is keyed one sample on, and the
                                                                      line's own check finds fewer than two pulses that saturate
                                                                      after group 2,048. Every output clock, record and counter
                                                                      matches the bit-true model, and
                                                                      ``top_doppler_saturation_m`` passes. Found by the CI run
                                                                      of commit ``530d008``; the line is listed as known until
                                                                      its targets are placed again
====  ==============================================================  ==========================================================

2 CI run time
=============

The full CI (``bash .ci/run``) of the RTL of the integer-delay steps took
3,089 s on 8 cores, and an estimated 3.3 hours on 2 cores, over the limit
of 120 minutes (item 42 and Test plan, section 8.10). The full CI
(``bash .ci/run``) of the final RTL of version 1.2, with the
lines of ``make long`` outside it, took 15 minutes 16 seconds on 8 cores and
63 minutes 7 seconds on 2 cores, from a fresh clone with an empty HOME and
nothing else running, every step passing, against targets of 30 and 100
minutes (Test plan, section 8.9). Before the longest lines moved, a run of
the RTL before the CW drain fix took 26 minutes 34 seconds on 8 cores, and
a run on 2 cores was stopped after 69.5 minutes, short of its end (Test
plan, section 8.7). The full CI of the final RTL of version 1.1 took 14
minutes 20 seconds and 15 minutes 57 seconds in two runs on 8 cores and 48
minutes 42 seconds on 2 cores (Test plan, section 8.6). Version 1.0 took 18
minutes 50 seconds on 8 cores and 49 minutes 12 seconds on 2 cores.
