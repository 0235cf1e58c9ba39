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
known data corruption or hang. Item 25 holds the only known failures of the
test list, two four-state unit tests that do not fail CI.

The following table lists the open items.

====  ==============================================================  ==========================================================
No.   Item                                                            Reason or figure
====  ==============================================================  ==========================================================
1     The full-size tap bank and the whole top have not been laid     About 1.15 million cells in the tap bank. It is laid out
      out                                                             at one window copy and module by module (Implementation
                                                                      report, section 5), which does not cover the assembled
                                                                      word fanning out to four copies or the tap sums crossing
                                                                      a full bank to the tree input register
2     The adder tree, the tap shadow and the tap bank at one copy     Their clock tree latency (250, 480 and 400 ps) shows as
      time their ports against the clock at one of their registers    hold violations at every input register against the clock
                                                                      pin, more than hold repair covers. Every other unit
                                                                      times its ports against the clock pin
3     The netlist tests of the top run one harness test               ``make gate`` runs ``coarse_d0`` on each top netlist and
                                                                      an X check with idle inputs. Three tests read signals
                                                                      inside the top and are refused on a netlist
4     Look-angle error grows at very short range                      The vectoring CORDIC works on the unnormalized vector:
                                                                      about 10 LSB at 1 mm (Geometry unit specification, section 8)
5     The port-level carrier phase figure covers contributions of     Below that, rounding to 18 bits dominates the angle
      at least 1,024 LSB                                              (Amplitude unit specification, section 8). The full-range tests
                                                                      also compare the phase word of every kept contribution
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
11    Two mutant rows are waived                                      Rows 3 and 14 of the mutant table, each with its reason
                                                                      in the table
12    Dropping a finished set on a full set queue is not exercised    An assertion forbids it, and at most seven sets are in
                                                                      flight
13    The update-time test reads three signals inside the top         A metacomment keeps them visible to every simulator
14    The moving-target test uses one scatterer and one path per      It checks range and Doppler of isolated targets, with a
      target, a flat antenna and look angles up to 69.5°              flat antenna, no Swerling, clutter or noise
15    A CI run needs 5 to 11 GB of free disk, and ``make pnr`` 20 GB  Coverage builds take 4 to 8 GB. A layout keeps only its
                                                                      final views, and the one-copy tap bank still needs about
                                                                      9 GB while it runs
16    The netlist check ``coarse_d0`` has not run on an M top         The harness build of an M top netlist needs some 21 GB.
      netlist of version 1.1, and the top netlists checked predate    ``coarse_d0`` and the X check pass on the W netlists of
      the split MAC and the status set hold                           both RTL versions of version 1.1 that were synthesized,
                                                                      and the X check passes on the first M netlist
                                                                      (Implementation report, section 7)
17    The accuracy bounds of intra-pulse Doppler grow with the gate   The rate bin remainder grows with the square of the gate
      length, and the full-range scene tests draw gates of at most    and the fraction drift with its length (Numbers
      1,024 clocks                                                    specification, sections 5.3 and 5.4). Long, fast, wideband
                                                                      pulses fall outside the accuracy that the targets assume,
                                                                      and no test measures them
18    Layout with intra-pulse Doppler is incomplete: the tap bank at  ``prt_taps_c1`` W (ten-stage rotator, MAC before the
      one window copy misses hold in W and was not laid out in M,     split) misses BC hold by 5.6 ps, from the broadcast
      and the ten-stage rotator and the split MAC were not laid out   register to a window RAM's write data pins, in one
                                                                      attempt. M needs some 14 GB free for two hours or more
                                                                      (Implementation report, sections 8 and 9). Every other
                                                                      design that was laid out closed with no DRC and no
                                                                      negative slack, and is equivalent
19    ``make synth`` of the M top has not completed on the RTL with   Three runs were stopped when the shared machine ran out of
      the ten-stage rotator                                           memory, at up to 13.9 GB. The M top met the estimate by 13
                                                                      ps on the first RTL of version 1.1, and the W top meets it
                                                                      by 50 ps with the ten-stage rotator. It was not run again
                                                                      in this session
20    The full-range scene lines of both builds but line 0, lines 1   Since the coefficient rotators joined the tap bank, a
      to 7 of the 200-scene W test, and the 400 full-range scenes     full-range line of M simulates at some 1,400 clocks per
      with intra-pulse Doppler run under ``make accuracy``, outside   second against 6,700 in version 1.0, and these lines took
      the per-landing CI                                              most of the CI time. Every line of make accuracy passed on
                                                                      the first RTL of version 1.1, and the lines with intra-
                                                                      pulse Doppler also on the ten-stage rotator. Lines 1 and 2
                                                                      of the release M lines passed on the final RTL; the other
                                                                      release lines were not run on it
21    The full CI misses its time on 8 cores (42 minutes 4 seconds,   Measured in one run of ``bash .ci/run`` from a fresh clone
      target 30) and has not been measured on 2 cores                 with an empty home folder (Test plan, section 8), in which
                                                                      three simulations of a stopped run went on for its first
                                                                      11 minutes. The coefficient rotators are evaluated in
                                                                      every clock of every top-level test, also with the feature
                                                                      off. The planned change holds the rotators of a set whose
                                                                      slots all have zero rates and moments, which also saves
                                                                      their power
22    The event counters ``DROPPED`` and ``COEF_SAT`` also count a    The status record counts only the sets of pulses that were
      set that a drain flushed before it was played                   issued (Interface specification, section 3.8), while the
                                                                      counters count every set the grouper and the rotators
                                                                      finished
====  ==============================================================  ==========================================================

2 CI run time
=============

The full CI (``bash .ci/run``) of version 1.1 took 42 minutes 4 seconds on
8 cores, with every step passing (Test plan, section 8). Version 1.0 took
18 minutes 50 seconds on 8 cores and 49 minutes 12 seconds on 2 cores.
