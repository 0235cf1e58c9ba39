.. ============================================================================
.. known_issues.rst : open items, missed targets and limits
.. ============================================================================

==========================
Potto-RTS Known Issues
==========================

1 Open items
============

Each line below is an open item with its reason, and each names the make
target or document that shows it where one exists. None of them holds a
failing test of ``make test`` or a known data corruption or hang.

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
                                                                      about 10 LSB at 1 mm (Geometry unit specification)
5     The port-level carrier phase figure covers contributions of     Below that, rounding to 18 bits dominates the angle
      at least 1,024 LSB                                              (Amplitude unit specification). The full-range tests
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
                                                                      clocks in a row (Formal report)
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
16    The netlist checks of ``make gate`` have not been run on the    Version 1.0 W (``coarse_d0`` and the X check) and M
      M top of version 1.0, nor on either top with intra-pulse        before its CORDIC change passed (Implementation report,
      Doppler                                                         section 7). The harness build of a top netlist needs
                                                                      more than 11 GB
17    The accuracy bounds of intra-pulse Doppler grow with the gate   The rate bin remainder grows with the square of the gate
      length, and the full-range scene tests draw gates of at most    and the fraction drift with its length (Numbers
      1,024 clocks                                                    specification, sections 5.3 and 5.4). Long, fast,
                                                                      wideband pulses fall outside the accuracy that the
                                                                      targets assume, and no test measures them
18    Layout with intra-pulse Doppler is incomplete: the tap bank     ``prt_taps_c1`` W misses BC hold by 5.6 ps, from the
      at one window copy misses hold in W and was not laid out in     broadcast register to a window RAM's write data pins. M
      M                                                               needs some 14 GB free for two hours or more (Implementation
                                                                      report, sections 8 and 9). Every other design that was laid
                                                                      out closed with no DRC and no negative slack, and is
                                                                      equivalent
19    The synthesis estimate of the tap bank at one window copy       From the sine register of a rotator lane (about 70 loads)
      misses the clock by 49 ps in W                                  through a rotation product. The rotator alone meets it by
                                                                      3 ps and closes at +315.7 ps in layout, and both tops
                                                                      meet it (W +1 ps, M +13 ps)
20    The 400 full-range scenes with intra-pulse Doppler run under    They take about as long as the rest of the test list, and
      ``make accuracy``, outside the per-landing CI                   CI must finish within its time on 2 cores. Every line has
                                                                      been run and passed, bit-exact, on the RTL with the
                                                                      ten-stage rotator (Test plan, section 3.8)
21    ``make formal`` and ``make mutants`` have not been seen to      ``make test`` (198 tests) and ``make coverage`` (99.4 %
      their end in one CI run of version 1.1                          lines, 99.2 % branches, 66 of 67 cover points) passed in
                                                                      it. ``make formal`` passed on its own with the unbounded
                                                                      proofs (Formal report, section 2), and the ten new mutant
                                                                      rows ran one by one and passed
22    The coverage of the RTL of intra-pulse Doppler against the      ``make coverage`` did not finish on the shared machine.
      rest was measured on partial data                               With the rotator and status record testbenches added, the
                                                                      new lines were all covered (Test plan, section 7.1), but
                                                                      most build M lines had not run for the rest
====  ==============================================================  ==========================================================

2 CI run time
=============

The full CI (``bash .ci/run``) of version 1.0 took 49 minutes 12 seconds on
2 cores and 18 minutes 50 seconds on 8 cores. With intra-pulse Doppler its
test step took 28 minutes on 8 cores, and the 2-core time has not been
measured (Test plan, section 8).
