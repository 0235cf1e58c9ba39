.. ============================================================================
.. known_issues.rst : open items, missed targets and limits
.. ============================================================================

==========================
Potto-RTS Known Issues
==========================

1 Open items
============

Each line below is an open item with its reason. None of them is a failing
test of ``make test``, and each names the make target or document that shows
it where one exists.

The following table lists the open items.

====  ==============================================================  ==========================================================
No.   Item                                                            Reason or figure
====  ==============================================================  ==========================================================
1     Layout has not been run for the tap bank or the whole top       About 1.1 million cells in the tap bank, past what a
                                                                      unit-by-unit ``make pnr`` run takes in minutes
2     Layout of build M is missing for the grouper, host, AGC,        Those runs did not finish; the Implementation report,
      coarse delay, noise and geometry units                          section 8, lists what ran
3     Layout results predate the three timing fixes of the            Build M of ``prt_amp`` missed setup at WC by 7.3 ps
      Implementation report, section 4                                before its fix, and its layout and equivalence have not
                                                                      been run again
4     The gate-level check runs on the timing unit only               ``make gate``; the top-level netlist test was not run
5     Look-angle error grows at very short range                      The vectoring CORDIC works on the unnormalized vector:
                                                                      about 10 LSB at 1 mm (Geometry unit specification)
6     Carrier phase error is stated for contributions of at least     Below that, rounding to 18 bits dominates the angle
      1,024 LSB                                                       (Amplitude unit specification)
7     The BUDGET rule counts half the contributions, while the        At most 128 clocks, inside the 256-clock overhead; the
      amplitude unit spends a clock on an odd path of a scatterer     rule cannot fail within the descriptor ranges
8     M clutter mixing factors are valid from 200 clocks after reset  A descriptor fetch takes at least 1,577 clocks, so no
                                                                      window can start earlier
9     The coarse delay needs 4 clocks between a pulse's last output   The scene rules give at least 64 (the quiet gap)
      group and the next marker
10    Two mutant rows are waived                                      Rows 3 and 14 of the mutant table, each with its
                                                                      reason in the table
11    Dropping a finished set on a full set queue is not exercised    An assertion forbids it, and at most seven sets are in
                                                                      flight
12    The top-level update-time test reads three signals inside the   A metacomment keeps them visible to every simulator
      top
13    The full CI took 42 minutes on 8 cores (``bash .ci/run``)       Coverage builds the top level twice with coverage and
                                                                      reruns every test; on a 2-core machine the run would
                                                                      pass the two-hour CI limit
14    The flywheel may issue two compute commands in a row if the     Formal run with an unconstrained shadow flag; the tap
      tap shadow flag is already set when it starts                   bank clears the flag at every flush, so no test reaches
                                                                      it (Formal report)
====  ==============================================================  ==========================================================
