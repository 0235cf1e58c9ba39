.. ============================================================================
.. test_plan.rst : features and rules mapped to tests and cover points
.. ============================================================================

==========================
Potto-RTS Test Plan
==========================

1 Method
========

Every feature and rule of the Interface specification, the Design
description and the unit specifications is checked by at least one
self-checking test, and the hard-to-reach ones also by a named cover point.
Tests compare the ports with the transaction-level model or with a model of
the unit specification written inside the unit testbench, never with values
taken from the RTL. Top-level and coarse delay tests are listed in
``dv/tests/tests.txt`` and run by ``dv/run_tests.py``. The other unit
testbenches live under ``dv/unit/`` and print ``N passed, N failed``.

The coverage run builds every testbench under Verilator with line and user
coverage, runs it, and merges the data of all runs and both builds. It is
started by ``make coverage``, which calls ``dv/coverage/coverage.py``. The
run fails when line or branch coverage of the RTL is below 90 %, when a cover
point of section 4 was never hit, or when a testbench fails to build, run or
write its data.

2 Testbenches
=============

The following table lists the testbenches that the coverage run uses.

=====================  ==================  ======  ==========================================
Testbench              Top                 Builds  Runs
=====================  ==================  ======  ==========================================
Top-level harness      ``prt_top``         W, M    Every top-level line of the test list
Coarse delay           ``tb_coarse``       W       Every ``coarse_*`` line of the test list
Grouper                ``prt_group``       W, M    One run, seed 1, every case
Grouper smoke          ``tb_group_smoke``  W, M    One run, seed 1
Tap bank               ``prt_taps``        W, M    One run, seed 1, every case
Tap bank smoke         ``prt_taps``        W, M    impulse, random, fullscale, flush, reset
Geometry               ``tb_geom``         W       One run, seed 1
Amplitude              ``tb_amp``          W, M    One run, seed 20,261,220
Host interface         ``prt_host``        W       One run
Timing                 ``tb_timing``       W       One run
Ingress                ``tb_ingress``      W, M    One run
Clutter                ``tb_clutter``      W, M    One run
Noise                  ``tb_noise``        W       One run
AGC                    ``tb_agc``          W       One run
AGC sum                ``tb_agc_sum``      W       One run
Status record          ``tb_status``       W       One run
Tables and rotation    ``tb_tables_cov``   W       One run
Grouper coverage       ``tb_group_cov``    W, M    One run
AGC coverage           ``tb_agc_cov``      W       One run
=====================  ==================  ======  ==========================================

A folder ``dv/unit/<unit>_cov/`` holds a testbench added for coverage. Its
``bench.txt`` names the top, the sources and the runs, and the coverage run
picks it up without further changes.

3 Features and tests
====================

3.1 Ports, reset and registers
------------------------------

The following table maps the rules of the Interface specification,
sections 2 and 3, to tests.

=====================================================  ======================================================
Rule                                                   Tests
=====================================================  ======================================================
No port active while ``i_rst_n`` is low, output zero   ``top_reset_output_quiet``, ``top_reset_mid_pulse``
Every port accepts a transfer in the first clock       ``top_axil_after_reset``, host testbench (reset
after reset                                            values), amplitude testbench (set start after reset)
Reset in mid-pulse never replays old window words      ``top_reset_mid_pulse``, tap bank ``case_reset_mid_pulse``
AXI4-Lite access rules, SLVERR outside the map,        Host testbench (write and read back, reset values)
``wstrb`` per byte, read-only writes ignored
Counters saturate and clear on write                   Grouper ``case_count_saturates``, host testbench
Interrupt level and W1C status                         Host testbench, cover point ``host_irq``
Error log order of sources and overflow                Host testbench (error log), cover points ``log_*``
Status record once per CPI, snapshot reads             Status testbench, ``top_gain_step``
=====================================================  ======================================================

3.2 Descriptor and scene activation
-----------------------------------

The following table maps the checks and activation rules of the Interface
specification, sections 4.5 and 4.6, to tests.

=====================================================  ======================================================
Rule                                                   Tests and cover points
=====================================================  ======================================================
CRC, RANGE, BUS and BUSY rejections                    ``top_desc_rejects``, host testbench (rejections);
                                                       ``host_reject_crc``, ``host_reject_range``,
                                                       ``host_reject_bus``, ``host_reject_busy``
WINDOW on the new scene, STEP against the active one   Host testbench (scene rules); ``host_reject_window``,
                                                       ``host_reject_step``
BUDGET cannot fail inside the ranges                   ``host_reject_budget``, excluded, see section 6
First scene active at once after reset                 ``top_first_scene``; ``timing_scene_at_once``
Pending scene swaps at the next CPI-first strobe       ``top_scene_change``; ``host_pending_swap``,
                                                       ``timing_scene_swap``
A bad descriptor mid-CPI leaves the old scene          ``top_bad_desc_mid_cpi``
Disabled, idle block takes a new scene at once         ``top_disable_new_scene``
=====================================================  ======================================================

3.3 Trigger and pulse timing
----------------------------

The following table maps the rules of the Interface specification,
section 5, and the timing unit specification to tests.

=====================================================  ======================================================
Rule                                                   Tests and cover points
=====================================================  ======================================================
Jitter inside the accept window logs nothing           ``top_jitter_quiet``; ``timing_trigger_accepted``
Glitch, early, missing and late triggers, one entry    ``top_trigger_faults``, timing testbench;
each                                                   ``timing_glitch``, ``timing_early``,
                                                       ``timing_missing``, ``timing_late``
Loss of lock drains, flushes and re-arms               ``top_lock_lost_rearm``; ``timing_lock_lost``,
                                                       ``timing_flush``
First trigger after enable waits for the first set     ``top_early_after_enable``
Pulse and CPI numbering, CPI-first compute command     Timing testbench; ``timing_pulse``,
                                                       ``timing_cpi_first``
=====================================================  ======================================================

3.4 Sample path
---------------

The following table maps the sample path rules of the Design description
and the ingress, coarse delay, tap bank and AGC specifications to tests.

=====================================================  ======================================================
Rule                                                   Tests and cover points
=====================================================  ======================================================
Samples outside the gate are zero                      Ingress testbench, ``top_coarse_d0``
Overrange and gaps in the gate, one log entry per      ``top_ingress_faults``, ingress testbench;
pulse and kind, lane mismatch in W                     ``ingress_overrange_pulse``, ``ingress_gap_pulse``,
                                                       ``ingress_lane_mismatch``
Envelope gate, minimum and maximum width, missing      ``top_envelope_late_burst``, ingress testbench;
envelope gives an empty tag                            ``ingress_envelope_mode``, ``ingress_envelope_miss``,
                                                       ``coarse_empty_tag``
DC tracking outside the gate                           Ingress testbench; ``ingress_dc_tracking``
Coarse delay D = 0, 1, 16,383 and 16,384               ``coarse_d*``, ``top_coarse_d*``;
                                                       ``coarse_release_d0``, ``coarse_release_dmax``
Seven sets and tags in flight at the shortest PRI      ``top_shortest_pri``, ``coarse_random_*``;
                                                       ``coarse_seven_tags``, ``group_queue_full``
Set switch at the marker, late and stale sets          Tap bank ``case_set_late``, ``case_stale``;
                                                       ``taps_marker_with_set``, ``taps_marker_without_set``,
                                                       ``taps_set_late``, ``taps_set_stale``
Flush after disable or loss of lock                    ``coarse_flush``, tap bank ``case_flush``;
                                                       ``taps_flush``, ``coarse_flush``
32 in-phase taps at full-scale input                   ``top_full_scale_taps``, tap bank ``case_full_scale``
Tap at the largest d at the WINDOW limit               ``top_window_limit``
Latency Λ at zero programmed delay                     ``top_latency``, tap bank ``case_latency``
Output saturation counted                              AGC testbench; ``agc_saturation``
Gain modes at CPI-first markers, frozen mode keeps     ``top_gain_step``, AGC testbench, AGC coverage
the gain                                               testbench; ``agc_cpi_auto``,
                                                       ``agc_cpi_manual``, ``agc_cpi_frozen``,
                                                       ``agc_scene_first``
Clutter AR(2) cells, profile and M mixing              Clutter testbench
Noise power and seeding                                Noise testbench
=====================================================  ======================================================

3.5 Scene path
--------------

The following table maps the scene path rules to tests.

=====================================================  ======================================================
Rule                                                   Tests and cover points
=====================================================  ======================================================
Exact position advance, range and look angle           Geometry testbench
Amplitude, phase, delay and Swerling draw              Amplitude testbench
Aspect and Swerling tables, every entry                Tables testbench
CORDIC rotation, bit-exact, saturation at the limits   Tables testbench (20,000 random rotations and the
                                                       quarter-turn edges at the largest amplitude)
Box-Muller radius and cosine tables, every entry       Tables testbench
33 distinct delays, the 33rd dropped and counted       Grouper ``case_distinct33``, ``top_group_corners``;
                                                       ``group_set_dropped``
Equal delays in one clock and again in the next        Grouper ``case_equal_delays``, ``top_group_corners``;
                                                       ``group_equal_same_clock``,
                                                       ``group_equal_then_next``, ``group_back_to_back_hit``
Out-of-window delay dropped, not wrapped               Grouper ``case_window``, ``top_group_corners``;
                                                       ``group_out_of_window``
Coefficient saturation counted                         Grouper ``case_saturation``; ``group_set_coef_sat``
Empty set written with every slot invalid              Grouper ``case_empty_set``, grouper coverage
                                                       testbench; ``group_empty_set``
Slot order and W0, W1 rounding per channel             Grouper coverage testbench
Queue full and empty, pop in the clock of a write      Grouper ``case_queue_full_empty``;
                                                       ``group_queue_full``, ``group_pop_with_write``
Flush with sets queued, winning over a pop             Grouper ``case_flush``, grouper coverage testbench;
                                                       ``group_flush_with_sets``
=====================================================  ======================================================

3.6 Targets
-----------

The following table maps the targets of the requirements to tests.

=====================================================  ======================================================
Target                                                 Test
=====================================================  ======================================================
NRMSE at most 0.25 % over 200 random scenes            ``top_nrmse_200_w_0`` to ``top_nrmse_200_w_7``, 25
                                                       scenes each, the worst scene of all eight decides
Bit-exact output against the bit-true model            ``top_random_scenes``
Update time within 2,600 clocks of the pulse strobe    Geometry testbench, ``top_shortest_pri``
Latency at most 80 clocks                              ``top_latency``
Pulses bit-identical with all velocities zero          ``top_zero_velocity``
=====================================================  ======================================================

4 Cover points
==============

Cover points are SVA ``cover property`` statements in bind files under
``dv/coverage/``, one file per unit, so the RTL carries none of them. Each is
counted in every clock in which its condition holds outside reset, and the
coverage run prints the merged count of every point. Covergroups are not
used, because Verilator reports no coverage for them.

The following table lists the cover points.

============================  ================  ==============================================
Cover point                   Bound into        Condition
============================  ================  ==============================================
``group_equal_same_clock``    ``prt_group``     Both lanes valid, in the window, equal delays
``group_equal_then_next``     ``prt_group``     As above, then a hit on the same delay next clock
``group_back_to_back_hit``    ``prt_group``     A lane hits a delay given in the previous clock
``group_out_of_window``       ``prt_group``     A valid lane marked out of window
``group_flush_with_sets``     ``prt_group``     Flush with sets in the queue
``group_empty_set``           ``prt_group``     Set written without contributions
``group_set_dropped``         ``prt_group``     Set with a dropped contribution
``group_set_coef_sat``        ``prt_group``     Set with a saturated coefficient
``group_queue_full``          ``prt_group``     Eight sets queued
``group_pop_with_write``      ``prt_group``     Pop in the clock a set is written
``timing_pulse``              ``prt_timing``    Pulse strobe
``timing_trigger_accepted``   ``prt_timing``    Trigger in the accept window
``timing_glitch``             ``prt_timing``    Glitch
``timing_early``              ``prt_timing``    Early trigger
``timing_missing``            ``prt_timing``    Flywheel pulse for a missing trigger
``timing_late``               ``prt_timing``    Late trigger
``timing_lock_lost``          ``prt_timing``    Loss of lock
``timing_flush``              ``prt_timing``    Flush command
``timing_scene_swap``         ``prt_timing``    Scene swap strobe
``timing_scene_at_once``      ``prt_timing``    Scene activated at once
``timing_cpi_first``          ``prt_timing``    Compute command of a CPI-first pulse
``host_desc_accepted``        ``prt_host``      Descriptor accepted
``host_reject_crc``           ``prt_host``      Rejected with CRC
``host_reject_budget``        ``prt_host``      Rejected with BUDGET
``host_reject_window``        ``prt_host``      Rejected with WINDOW
``host_reject_step``          ``prt_host``      Rejected with STEP
``host_reject_range``         ``prt_host``      Rejected with RANGE
``host_reject_bus``           ``prt_host``      Rejected with BUS
``host_reject_busy``          ``prt_host``      Rejected with BUSY
``host_pending_swap``         ``prt_host``      Swap strobe with a scene pending
``host_irq``                  ``prt_host``      Interrupt asserted
``host_record``               ``prt_host``      Status record received
``log_two_sources``           ``prt_log``       Two or more entries in one clock
``log_push_and_pop``          ``prt_log``       Entry added in the clock of a pop
``log_full``                  ``prt_log``       64 entries held
``log_dropped``               ``prt_log``       Entry dropped on a full log
``ingress_overrange_pulse``   ``prt_ingress``   Pulse with overrange in the gate
``ingress_gap_pulse``         ``prt_ingress``   Pulse with a valid gap in the gate
``ingress_envelope_miss``     ``prt_ingress``   Armed envelope gate that never opened
``ingress_lane_mismatch``     ``prt_ingress``   Lane mismatch log entry
``ingress_envelope_mode``     ``prt_ingress``   Tag issued in envelope mode
``ingress_dc_tracking``       ``prt_ingress``   Tag issued with DC tracking on
``coarse_release``            ``prt_coarse``    Release marker
``coarse_empty_tag``          ``prt_coarse``    Empty tag accepted
``coarse_seven_tags``         ``prt_coarse``    Seven or more tags held
``coarse_flush``              ``prt_coarse``    Flush
``coarse_release_d0``         ``prt_coarse``    Release at D = 0
``coarse_release_dmax``       ``prt_coarse``    Release at D = 16,384
``taps_marker_with_set``      ``prt_taps``      Marker with its set
``taps_marker_without_set``   ``prt_taps``      Marker played with an empty set
``taps_set_late``             ``prt_taps``      ``SET_LATE`` counted
``taps_set_stale``            ``prt_taps``      ``SET_STALE`` counted
``taps_flush``                ``prt_taps``      Flush
``agc_saturation``            ``prt_agc``       Saturated output lane
``agc_cpi_auto``              ``prt_agc``       CPI-first marker in automatic mode, not scene-first
``agc_cpi_manual``            ``prt_agc``       CPI-first marker in manual mode
``agc_cpi_frozen``            ``prt_agc``       CPI-first marker in frozen mode
``agc_scene_first``           ``prt_agc``       CPI-first marker of a new scene
============================  ================  ==============================================

5 Line and branch coverage
==========================

Line and branch figures count only files under the RTL root, so testbench
and model code are left out. A point is merged over tests, builds and
instances by its source position. A line counts as covered when every block
that Verilator records on it was executed. A branch is one arm of an ``if``,
``else`` or ``case`` item, or one side of a conditional operator.
Exclusions are listed in ``dv/coverage/exclusions.txt``, each with its
reason, and name the excluded lines by their text so that they follow edits
of the RTL. They cover the RAM macro simulation models, a constant function
that runs only at elaboration, default arms of fully decoded cases, the set
discard on a full queue that an assertion rules out, the failure action of
an assertion that the simulator counts as lines, and the unreachable BUDGET
check of section 6. The run stops when an exclusion has no reason or
its text is no longer found.

The report is printed per unit (the folder under ``rtl/``) and in total, and
written to ``coverage.txt`` in the build folder with the uncovered lines and
branches in ``uncovered.txt``.

6 Known gaps
============

``host_reject_budget`` and the BUDGET arm of the host check cannot be reached
by a descriptor inside the ranges of the Interface specification,
section 4.2, because RANGE is reported first and the largest update time
(1,280 clocks) is below the smallest PRI_min (3,456 clocks). Both stay in the
RTL as the specification asks, and both are listed in the exclusion file
with this reason. The count of the cover point is still printed.

7 Results
=========

The figures below were measured with ``dv/coverage/coverage.py`` on both
builds, with the same exclusions in every row. The first row counts the unit
testbenches and coarse delay tests that existed before the coverage
testbenches, and the second adds the tables, grouper and AGC coverage
testbenches. The third adds the top-level test list of both builds. Its
harness was built by hand with the runner's options except ``-O1``, because
the runner's coverage build at ``-O1`` did not finish within the run (one
generated file of ``prt_top`` compiled for more than 24 minutes). Every
top-level test of that run passed.

The following table gives the totals.

=================================================  ===========  ===========
Run                                                Lines        Branches
=================================================  ===========  ===========
Unit testbenches and coarse delay tests            82.6 %       80.3 %
The same with the coverage testbenches             98.4 %       97.9 %
All of the above and the top-level test list       99.0 %       98.3 %
=================================================  ===========  ===========

The following table gives the units below 98 % in the last run, with the
parts left uncovered.

=========  ======  ========  ==========================================================
Unit       Lines   Branches  Uncovered
=========  ======  ========  ==========================================================
timing     87.9 %  89.8 %    Flywheel clamps of the late and early windows that RANGE
                             keeps out, saturation of the elapsed and missing
                             counters, and the default state arm
ingress    96.0 %  92.7 %    DC estimate saturation, and gate commands that overlap a
                             running gate
host       97.7 %  96.5 %    Register arms of a few addresses, a path count above 8
                             (RANGE), and BUDGET taken from the scatterer count
=========  ======  ========  ==========================================================

Every cover point was hit in the last run except ``log_push_and_pop``, an
error log entry that arrives in the clock of a log read. No test reads the
log while new entries arrive, so the coverage run fails on it until one does.
