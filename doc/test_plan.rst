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
started by ``make coverage``, which calls ``dv/coverage/coverage.py``. Each
unit line of the test list runs on the coverage testbench of its name, with
the runner's arguments, so every testbench is built once. The runner takes
the other lines, and the unit testbenches build and run beside them. The
run fails when line or branch coverage of the RTL is below 90 %, when a cover
point of section 4 was never hit, or when a testbench fails to build, run or
write its data.

2 Testbenches
=============

The following table lists the testbenches. The coverage run uses every one
but the two four-state testbenches, which run in the simulator alone.

=====================  ===================  ======  ==========================================
Testbench              Top                  Builds  Runs
=====================  ===================  ======  ==========================================
Top-level harness      ``prt_top``          W, M    Every top-level line of the test list, and
                                                    M with one window copy for the ``m1`` lines
Coarse delay           ``tb_coarse``        W       Every ``coarse_*`` line of the test list
Grouper                ``prt_group``        W, M    One run, seed 1, every case
Grouper smoke          ``tb_group_smoke``   W, M    One run, seed 1
Tap bank               ``prt_taps``         W, M    One run, seed 1, every case
Tap bank smoke         ``prt_taps``         W, M    impulse, random, fullscale, flush, reset, cw,
                                                    cw_reset, cw_pulsed
Geometry               ``tb_geom``          W       One run, seed 1
Amplitude              ``tb_amp``           W, M    One run, seed 20,261,220
Host interface         ``prt_host``         W       One run
Timing                 ``tb_timing``        W       One run
Ingress                ``tb_ingress``       W, M    One run
Clutter                ``tb_clutter``       W, M    One run
Noise                  ``tb_noise``         W       One run
AGC                    ``tb_agc``           W       One run
AGC sum                ``tb_agc_sum``       W       One run
Status record          ``tb_status``        W       One run
Coefficient rotator    ``prt_tap_rotator``  W, M    ``unit_rotator_w`` and ``unit_rotator_m``
Four-state rotator     ``tb_rotator_x``     W, M    ``unit_rotator_x_w`` and ``unit_rotator_x_m``
Four-state tap bank    ``tb_taps_x``        W, M    ``unit_taps_x_w`` and ``unit_taps_x_m``
Tables and rotation    ``tb_tables_cov``    W       One run
Grouper coverage       ``tb_group_cov``     W, M    One run
AGC coverage           ``tb_agc_cov``       W       One run
=====================  ===================  ======  ==========================================

Each unit testbench also runs the unit lines of the test list that carry its
name (``unit_taps_m`` on the build M tap bank, with seed 2).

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
AXI4-Lite access in the first clock after a reset      ``top_axil_after_reset_mid_scene``
of a running scene, every register at reset value
Doorbell in the first clock after reset, fetch from    ``top_doorbell_after_reset``
the reset address, scene runs bit-exact
Reset in mid-fetch with the AXI4 memory stalling,      ``top_reset_mid_fetch``
new fetch in the first clocks after it
Reset in mid-pulse never replays old window words      ``top_reset_mid_pulse``, tap bank ``case_reset_mid_pulse``
AXI4-Lite access rules, SLVERR outside the map,        Host testbench (write and read back, reset values)
``wstrb`` per byte, read-only writes ignored
A read accepted with or before its register's write    ``top_axil_same_clock``
returns the old value, two clocks after it the new
one, AW and W in either order
Counters saturate and clear on write                   Grouper ``case_count_saturates``, host testbench
Interrupt level and W1C status                         Host testbench, cover point ``host_irq``
Error log order of sources and overflow                Host testbench (error log), cover points ``log_*``,
                                                       ``top_log_overflow``
Log read while entries arrive, none lost or added      ``top_log_read_while_filling``
Status record once per CPI, snapshot reads; a          Status testbench, ``top_gain_step``,
RECORD[0] read accepted in the clock of the strobe     ``top_record_snapshot`` (RECORD[0] accepted at
or earlier gives the old record, one accepted in       offsets −8, −4, −3, −2, −1, 0, +1 and +3 clocks
the next clock or later the new one                    from a record strobe, each read checked against
                                                       the rule)
Record set counts of issued pulses only, never of a    Status testbench, ``top_doppler_probe_rearm_cpi``,
set flushed by a disable or a loss of lock             ``top_doppler_probe_lock_rearm``,
                                                       ``top_doppler_probe_quick_rearm``;
                                                       ``status_hold_flushed``
Record of a drained CPI on ``o_record`` no later than  ``top_drain_record`` (pulsed, also on ``m1``),
the first clock of ``STATUS.IDLE``, and in             ``top_cw_drain_record`` (CW)
``RECORD[0..7]``, ``CPIS`` and ``IRQ_STATUS`` when
software reads them after IDLE, after a disable and
a loss of lock
Record of a drained CPI counts every saturated lane    ``top_drain_saturation`` (pulsed),
up to the last group of the window at the largest      ``top_cw_drain_saturation`` (CW)
delay, in n_idle − 1, and no echo after that group,
after a disable and a loss of lock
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
Back-to-back doorbells refused with BUSY during a      ``top_doorbell_busy``
fetch and with a scene pending, the fetch finishing
with its own result
BUSY and ``BANK_FREE`` low until the new scene's       ``top_doorbell_bank_in_use``
first window leaves the output, a fetch after it
Disabled, idle block takes a new scene at once         ``top_disable_new_scene``
=====================================================  ======================================================

3.3 Trigger and pulse timing
----------------------------

The following table maps the rules of the Interface specification,
section 5, and the Timing unit specification to tests.

=====================================================  ======================================================
Rule                                                   Tests and cover points
=====================================================  ======================================================
Jitter inside the accept window logs nothing           ``top_jitter_quiet``; ``timing_trigger_accepted``
Glitch, early, missing and late triggers, one entry    ``top_trigger_faults``, timing testbench;
each                                                   ``timing_glitch``, ``timing_early``,
                                                       ``timing_missing``, ``timing_late``
Loss of lock drains, flushes and re-arms               ``top_lock_lost_rearm``; ``timing_lock_lost``,
                                                       ``timing_flush``
No flush and no ``STATUS.IDLE`` before the marker of   ``top_drain_marker``,
every pulse in flight has left the output, whatever    ``top_drain_marker_wide`` (zero input),
the gated samples hold                                 ``top_drain_record``
First trigger after enable waits for the first set     ``top_early_after_enable``, timing testbench
At most one compute command per pulse, also with the   Timing testbench, flywheel proof; assertion
shadow flag left set                                   ``a_one_command_per_pulse``
Enable, disable and enable again within 0 to 40        ``top_enable_toggle_short`` (7 toggles), and
clocks, also around the priming set's completion:      ``top_enable_toggle`` (20 toggles) under
one compute command per priming and per pulse, one     ``make long``
set per pulse, records and counters, an empty log
Triggers every 8 clocks from just before the priming   ``top_rearm_trigger_train``,
command after a drain or a loss of lock: the first     ``top_lock_loss_trigger_train``
accepted one plays its own set, the later ones are
early, records and counters as the model gives them
Pulse and CPI numbering, CPI-first compute command     Timing testbench; ``timing_pulse``,
                                                       ``timing_cpi_first``
Change of update source at a CW swap, placed from the  ``top_cw_source_swap`` (section 3.15)
last reference of the old scene, both ways
First trigger long after the enable                    ``top_cw_source_swap``
Missing count cleared by an internal update, then a    ``top_cw_source_swap_lock``
loss of lock and a re-prime in the scene after it
Disable and new enable during an internal scene, then  ``top_cw_source_swap_disable``
a swap to the trigger source
Disable and loss of lock between a source-changing     ``top_cw_source_swap_restart``
swap and the new scene's first update, priming with
the scene-first flag
Disable after the set of a source-changing swap is     ``top_cw_swap_drain``
written, before the new scene's first update or
window, a new enable and a pulsed scene after the
drain
Disable after the old scene's last update has          ``top_cw_swap_drain_late``
outlasted its PRI, ahead of the first window of a
trigger-sourced scene: gate close from the clock of
the write
Disable and new enable during a trigger-sourced        ``top_cw_source_swap_to_internal``
scene, then a swap to the internal source
=====================================================  ======================================================

The drain tests poll ``STATUS`` with AXI4-Lite reads of no random delay, one
every other clock, and software reads ``RECORD[0..7]``, ``CPIS`` and
``IRQ_STATUS`` right after the first read that shows IDLE. Each record is
compared field by field with the model, and the output bit-exactly.

The following table lists the stimulus of each.

============================  ================================================================
Test                          Stimulus
============================  ================================================================
``top_drain_record``          Random input. A scene with ``pri`` 4,000, ``early`` 16, ``late``
                              8, ``gate_width`` 100, ``gate_delay`` 10, ``cpi_len`` 1, D = 0
                              and one still echo 8,100.5 (W) or 2,020.5 (M) samples into the
                              window. Two triggers 4,000 clocks apart and a disable written
                              40 clocks after the second, then a scene of ``cpi_len`` 4 and
                              D = 2,000 with two triggers and a loss of lock at the third
                              window, decided before the last window has left, after which
                              the enable is cleared once ``LOCK_LOST`` reads 1
``top_drain_marker``,         Zero input. For each ``gate_width`` of 1 to 8 (the first line)
``top_drain_marker_wide``     and 9 to 16 and 32 (the second), a scene
                              with ``pri`` 3,840, ``early`` 0, ``late`` 4, ``gate_delay`` 0,
                              ``cpi_len`` 1 and D = 2,000, one trigger high for 6 clocks from
                              t0 and a disable written in t0 + 30. The polls alternate in
                              parity from one width to the next
``top_cw_drain_record``       Random input, trigger source. A CW scene of ``cpi_len`` 2 with
                              the same echo, three updates and a disable a third into the
                              third, then one update and a loss of lock with the enable
                              cleared as above
``top_drain_saturation``      Three runs, each with a new scene of ``cpi_len`` 1 and one still
                              path at integer delay 8,190 (W) or 2,046 (M), its fraction
                              drawn from 0.03 to 0.95 and its coefficient from 8,000 to
                              20,000 LSB, with the AGC manual. Pulse 0 plays an impulse at
                              shift 0 and fine gain 0x8000. ``AGC_MANUAL`` is then written
                              1 to 200 clocks after pulse 0's marker with a shift of 6 to 10
                              and fine gain 0xFFFF, and pulse 1's gate holds full-scale input
                              of random sign. Two runs end with a disable written 30 clocks
                              after pulse 1's trigger, and the third with a loss of lock at
                              the missing third trigger, the enable left set
``top_cw_drain_saturation``   Three trigger-sourced runs with the same path, full-scale input
                              of random sign throughout, the manual gain written before the
                              enable, ``cpi_len`` 1 or 2 and two to four updates. The first
                              run ends with a disable in its last update, the second with a
                              disable from two clocks before the next predicted reference to
                              the last clock before the flywheel decides it, and the third
                              with a loss of lock, the enable left set
============================  ================================================================

The saturation tests count the set bits of ``o_dac_ovr`` in every CPI from
its first marker to the clock before the next CPI's first marker, and in the
drained CPI up to the last group of the window, the group that carries the
W1 echo of the last gated sample at the largest delay (Interface
specification, sections 5.2 and 5.5). Each count must equal the model's and
the record's ``out_saturations``. In the impulse pulse the two echo samples
of every channel must be the only saturated lanes. Every record is compared
field by field with the model in its clock, the drained one in n_idle − 1,
and no lane may be nonzero or saturated from the clock after the last group
to n_idle + 64. After a disable ``STATUS.IDLE`` must rise in n_idle, polled
at opposite parities in the two disable runs, and ``RECORD[0..7]``, ``CPIS``
and ``IRQ_STATUS`` are read as in ``top_drain_record``. After the loss of
lock ``STATUS.IDLE`` must read 0 from n_idle − 8 to n_idle + 8. A stimulus
check fails the line unless the set holds one slot at the largest delay with
both weights nonzero on every channel, the model saturates a lane in the last
group, the loss of lock of a pulsed run comes before its window has left,
and the late CW disable closes the gate from its own clock.

Each run draws its scene on the line's seed, with ``early``, ``late`` and
``gate_delay`` over every value that the descriptor checks accept. The
following table gives the draws that are narrower than the ranges of the
descriptor.

==============================  ================================================================
Draw                            Reason
==============================  ================================================================
``pri`` 3,840 to 4,600          The drain clocks do not depend on the PRI, and a short PRI keeps
                                each run short
``gate_width`` 1 to 600         The drain end moves with m + w at any width, and a gate of at
                                most 600 clocks leaves ``gate_delay`` and ``early`` a wide draw
                                within the WINDOW check
D 0 to 63, and 2,600 to 2,663   D moves every clock of the window alike. After a loss of lock
for a pulsed loss of lock       the window must outlast n_d + 6 at the largest drawn PRI, or
                                the drain end does not depend on it
Coefficient 8,000 to 20,000     A level that saturates at the drawn gains on full-scale input
LSB
Shift 6 to 10, and at most the  The last group carries W1 alone, which then saturates on
largest at which f times the    full-scale input of random sign, because one of I and Q sums
coefficient times 65,535 /      the magnitudes of the two parts of W1 at full scale
2^(15 + shift) is 1.25 or more
``cpi_len`` 1 (pulsed), 1 or    Every run closes one CPI by its next marker and one by the
2 (CW), two to four updates     drain
==============================  ================================================================

``top_drain_record`` also runs on build M with one window copy
(``TAP_COPIES`` = 1, build ``m1`` of the test list) under ``make long``.

On the RTL of commit ``aafeb9a`` every line fails. The record of the drained
CPI comes 2,083 clocks after the first clock of ``STATUS.IDLE`` (pulsed and
CW, in W, M and ``m1``), and the zero-input drain fires ``a_flush_idle`` of
the tap bank at the first gate width. On the RTL of commit ``6201ed0``
the new lines passed, with the 17 widths as one line, and so did 60 of
the 62 top-level lines of the drain, enable, loss of lock, idle and record
cases, of the CW ends and of the tests whose wait for the record was cut.
The two lines of ``top_lock_loss_trigger_train`` failed, with the record of
the CPI that lost lock not marked broken. On commit ``e079434``, whose drain
lasts at least three clocks, every new line passes in both builds and on
``m1``, and so do ``top_lock_loss_trigger_train``,
``top_record_after_lock_loss``, ``top_lock_lost_rearm``,
``top_scene_first_after_drain``, ``top_scene_first_after_lock_loss``,
``top_enable_toggle_short`` and ``top_cw_swap_drain`` in both builds. The
other lines were not run again on that commit. Every run used
``dv/run_tests.py --sim simulator``.

On the RTL of commit ``15e26fc``, whose drains end three clocks earlier,
every saturation line fails. The drained record counts 11 lanes fewer in W
and 8 fewer in M than ``o_dac_ovr`` shows up to the last group, the lanes of
the last three (W) or two (M) output clocks of the window, and it comes three
clocks before n_idle − 1, with ``STATUS.IDLE`` three clocks early. The twelve
lines of ``top_drain_record``, ``top_drain_marker``,
``top_drain_marker_wide``, ``top_cw_drain_record``, ``top_cw_idle_arm`` and
``top_cw_drain`` (M) fail there on the drain end alone. On the RTL of commit
``587b084``, whose flush waits until the last group has been counted, the
saturation lines pass, and so do ``model_check`` and the 69 other top-level
lines of the drain, idle, record, loss of lock, CW end and saturation cases.
These runs used ``dv/run_tests.py --sim verilator``, and the saturation lines
also passed under ``--sim simulator`` on commit ``587b084``.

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
Shift and enable written in pulsed mode and during     Ingress testbench (``unit_ingress_w``, ``_m``)
two CW runs, held to the gate close
DC estimate held through a CW run, and ``DC_CFG`` and  ``top_cw_dc_write``, ``top_cw_dc_open``,
``DC_ENABLE`` written during it taken at the gate      ``model_check``
close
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
NRMSE at most 0.25 % over 200 random scenes            ``top_full_scenes_w_*`` and ``top_full_scenes_m_*``
                                                       over the full ranges (section 3.7). The RMS error
                                                       over the RMS signal, a more conservative figure, is held to
                                                       the same 0.25 % by ``top_rms_error_200_w_0`` to
                                                       ``top_rms_error_200_w_7`` (25 scenes each, the
                                                       worst scene of all eight decides)
Carrier phase error at most 0.05° RMS                  ``top_phase_error_*``, ``top_full_scenes_*``
Bit-exact output against the bit-true model            ``top_rms_error_12``, ``top_full_scenes_*``
Update time within 2,600 clocks of the pulse strobe    Geometry testbench, ``top_shortest_pri``
Latency at most 80 clocks                              ``top_latency``
Pulses bit-identical with all velocities zero          ``top_zero_velocity``
Isolated targets within c/2B in range and one          ``top_range_doppler``, ``top_moving_targets``
Doppler bin
=====================================================  ======================================================

``top_moving_targets`` draws one scene per seed from the ranges of Table 2
of "A Resource-Efficient Streaming FPGA Radar Channel Emulator for Real-Time
HIL Testing of SAR/GMTI Systems", section 3. The platform starts at 50 to
1,000 m on each axis and moves at up to ±250 m/s on each. Eight targets start
within half the scene width of the origin on each axis and move at up to
±50 m/s on each. The scene width is 0.9 of the 800 m scene window, as in the
paper's equation 2. The carrier is drawn from the quarter of the 1 to 10 GHz
range that the seed modulo 4 selects, so the four lines of the test list,
two per build, cover the whole range. The PRI is the shortest (10 µs), and
the CPI has 128 pulses, doubled while a Doppler bin is wider than 60 m/s.
The coarse delay centres the scene window on the range of the origin. A
target is drawn again when its range leaves the scene window during the CPI,
when it lies within 10 range cells of another target, or when its look angle
is more than 69.5° from the y axis (\|cos θ\| below 0.35), where the aspect
term nearly cancels the echo. Echo levels are made equal through the target
amplitude. The input is an LFM chirp of 128 clocks (300 MHz in W, 150 MHz in
M). The test compares the output with the double-precision model and then
runs ``dv/tests/range_doppler.py``, which takes the expected range and radial
velocity of every target from the scene geometry alone, and fails on any
target that is not isolated in range and Doppler.

3.7 Scenes over the full ranges
-------------------------------

The lines ``top_full_scenes_w_0`` to ``top_full_scenes_w_7`` and
``top_full_scenes_m_0`` to ``top_full_scenes_m_7`` run 25 random scenes each,
200 per build. The scenes are drawn from the radar and scene parameters of "A
Resource-Efficient Streaming FPGA Radar Channel Emulator for Real-Time HIL
Testing of SAR/GMTI Systems", section 3 (Table 2), and from the block's own
sizes. Each scene is loaded and enabled, triggered at its PRI and disabled
after its last trigger. The next scene is loaded once the block is idle, so a
scene ends when its last window has left the output. Lines 0 and 1 (case
``full_scenes_cpi``) start with a whole CPI, and lines 2 to 7 (case
``full_scenes``) have short scenes only. Line 0 of W runs under ``make
long`` and the others under ``make accuracy``. The per-landing CI runs
``top_full_scenes_short_w`` (case ``full_scenes_short``), which draws 8
short scenes in the same way (section 8.8).

The following table gives the draw. Ranges are uniform unless stated.

==============================  ===============================================================
Quantity                        Draw
==============================  ===============================================================
Platform position               50 to 1,000 m on each axis
Platform velocity               ±250 m/s on each axis
Target position                 ± half the scene width on each axis, with the width starting
                                at 0.9 of the window (799 m) and shrinking by 10 % until every
                                path of the run fits the window
Target velocity                 ±50 m/s on each axis
Range offset                    ±1 m per target, on a 1 m base in the extra length of each of
                                its paths, because that field is unsigned
Targets, scatterers, paths      1 to 64, 1 to 4 and 1 to 8, and 64, 4 and 8 in every sixth
                                scene (2,048 contributions)
Scatterer offset                ±7 m on each axis
Extra path length               0 for path 0, 0 to 25 m for the others
Path attenuation                0.6 in half of the scenes, 0 to 1 in the others
Amplitude factors               0.25 to 1 for each target and scatterer, Swerling-I on every
                                target, priority 0 to 255
Antenna table                   Four random harmonics over the whole turn, scaled between a
                                floor of 0.05 to 0.5 and 1
Carrier                         1 to 10 GHz
PRI                             3,840 to 38,400 clocks, uniform in its logarithm
Pulses and CPI length           2 pulses, or 2 to 4 below a PRI of 8,000 clocks, with a CPI
                                length of 1 or 2 in a quarter of the scenes and 128 to 1,024
                                in the others
Whole CPI (first scene of       65 pulses at a PRI of 3,840 to 4,200 clocks and a CPI length
lines 0 and 1)                  of 64, so pulse 64 takes a new Swerling draw
Gate and accept window          Gate delay 0 to 64 clocks, width from 64 clocks up to the limit
                                of the WINDOW rule at the drawn PRI (36,288 clocks at the
                                longest), uniform in its logarithm, early 0 to 64, late 0 to 8
M channel phase                 ±1 turn per channel
==============================  ===============================================================

Scatterers nearer than 100 m are drawn again, because at an amplitude scale
of one such an echo alone comes close to full scale. The coarse delay places
the nearest path of the run 16 samples inside the window. The amplitude scale
puts the largest sum of kept magnitudes over the pulses, and every single
contribution, at no more than 0.8 of full scale. With the input at ±24,000
per component and the AGC at unity, neither the coefficients nor the output
can then saturate. A scene that cannot reach 0.2 of full scale is drawn
again. The test fails when the bit-true model counts a coefficient
saturation, when a rotation input reaches its limit of 79,593, when the model
output saturates or exceeds 16 bits, or when a status record shows a
saturation.

The output ports are compared bit for bit with the bit-true model over the
whole run. The NRMSE of the same paper, section 5.4 (equation 33), is taken
per scene over all lanes from the scene's enable to the next scene's. For
this test the double-precision model takes from the bit-true set of each
pulse the contributions that found a slot, with the bit-true Swerling draws,
and computes their delays and values in double precision
(``kept_contributions`` in the model and ``PathSetting::kept_from_bit_true``
in the harness). No slot, integer delay or rounding of the bit-true set
enters the double values. Drops by the priority rule in a scene with more
than 32 integer delays are a discrete decision, so the NRMSE measures the
error of the kept echoes only. The other tests keep
the double mode that groups in double precision.

The carrier phase is measured on the scene path of the bit-true model, which
the bit-exact port comparison ties to the RTL. For every kept contribution of
every pulse, the 24-bit phase word is compared with the double-precision
phase of the same path, and the angle of the rotated contribution with the
double-precision amplitude is taken per channel for contributions of at least
1,024 LSB, as in the Amplitude unit specification, section 8. Both are held
to 0.05° RMS. The port-level test ``top_phase_error_*`` is unchanged.

The gate width is drawn over its whole range, and every gate is simulated
whole with 25 scenes a line as before. The clocks grow little, because a
scene runs for its PRI whatever its gate. On the RTL of commit ``9b8257e``
``top_full_scenes_w_0`` simulated 832,749 clocks in 178 s (169 s of CPU
time) with two jobs on the machine, against 793,394 clocks and 196 s of CPU
time with the gates of at most 1,024 clocks in section 3.12, and passed with
a worst NRMSE of 0.0079 %. ``top_full_scenes_w_2`` passed in 133 s, and
``top_full_scenes_m_0`` in 262 s with a worst NRMSE of 0.0091 %. The other
13 lines ran on the new draw on the RTL of version 1.2 (commit ``03b2181``,
``dv/run_tests.py --sim simulator --jobs 8 --only top_full_scenes_...``),
and every one passed, bit-exact with the bit-true model in every output
clock. Over the 16 lines the worst scene NRMSE was 0.057 % in W
(``top_full_scenes_w_4``) and 0.031 % in M (``top_full_scenes_m_6``), the
phase word at most 0.0083° RMS in a line and the contribution angle at most
0.0120° RMS in a line. The table below holds the figures of the earlier
draw.

Line 0 of W runs under ``make test``, and the other lines under ``make
accuracy``, with ``top_phase_error_*`` and ``top_moving_targets_*``
(section 8.6). The figures below are those of all eight lines of each build
on the RTL of commit ``e32134a``, in which the rotators hold a still set
(Tap Bank specification, section 11.2). Each line was run by a call of the
runner of its own (``dv/run_tests.py --sim simulator --jobs 1 --only
top_full_scenes_...``), three lines at a time on a shared machine, and
section 3.12 gives its result and run time. Lines 0 and 1 of W and line 0
of M had already passed on this RTL, and they were run again with the
others and gave the same figures. Every line passed and printed its own
figures, and the totals combine the eight lines of each build. The NRMSE
mean is taken over scenes, and the phase figures over contributions. The
following table gives the results.

========================================  ====================  ====================  ========
Quantity                                  W                     M                     Target
========================================  ====================  ====================  ========
Lines run                                 0 to 7                0 to 7                0 to 7
Scenes, of them at 2,048 contributions    200, 32               200, 32               200
Pulses                                    608                   579                   --
Contributions kept, of those computed     21,414 of 351,122     26,356 of 316,141     --
Output clocks differing from bit-true     0                     0                     0
NRMSE, mean over scenes                   0.0032 %              0.0036 %              --
NRMSE, worst scene                        0.023 %               0.026 %               0.25 %
Carrier phase word, RMS                   0.0067°               0.0058°               0.05°
Carrier phase word, worst                 0.031°                0.036°                --
Angles of at least 1,024 LSB measured     10,504                48,736                --
Contribution angle, RMS                   0.0106°               0.0105°               0.05°
Contribution angle, worst                 0.048°                0.057°                --
Clocks simulated                          5,256,395             5,553,499             --
========================================  ====================  ====================  ========

No model, output or record saturation was seen. The worst NRMSE scenes are
in ``top_full_scenes_w_4`` and ``top_full_scenes_m_6``. The largest phase
word errors are in ``top_full_scenes_w_3`` and ``top_full_scenes_m_7``, and
the largest contribution angle errors in ``top_full_scenes_w_4`` and
``top_full_scenes_m_7``. The NRMSE figures equal, to the digits given, those
of the last run of all 200 scenes of each build on release 1.0 before its
CORDIC change.

The eight lines ``top_rms_error_200_w_0`` to ``top_rms_error_200_w_7`` of
section 3.6 ran in the same way on the same RTL. Line 0 runs under ``make
long`` and lines 1 to 7 under ``make accuracy``. Each line runs 25 random
scenes of two pulses, compares every output clock with the bit-true model
and takes the RMS error over the RMS signal of each scene against the
double-precision model, which here groups in double precision. All eight
lines passed. The following table gives the results.

========================================  ====================  ========
Quantity                                  W, lines 0 to 7       Target
========================================  ====================  ========
Scenes                                    200                   200
Output clocks differing from bit-true     0                     0
RMS error over RMS signal, mean           0.025 %               --
RMS error over RMS signal, worst scene    0.059 %               0.25 %
Clocks simulated                          2,566,690             --
========================================  ====================  ========

The worst scene is in ``top_rms_error_200_w_7``, and the worst scene of each
line lies between 0.043 % and 0.059 %.

All eight lines ran again on the RTL of version 1.2 (commit
``6733736``), lines 1 to 7 in one call of the runner as ``make accuracy``
runs them and line 0 in a call of its own (``dv/run_tests.py --sim simulator
--jobs 2 --only top_rms_error_200_w_...``). All eight passed with every
output clock bit-exact with the bit-true model, and they gave the figures of
the table above to the digits given, with the same clocks in each line as on
commit ``e32134a`` (section 3.12).

3.8 Scenes over the full ranges with intra-pulse Doppler
--------------------------------------------------------

The sixteen lines ``top_full_doppler_w_0`` to ``_m_7`` run under ``make
accuracy`` and are left out of ``make test`` and ``make coverage``, because
they take about as long as the rest of the test list and CI must finish
within its time on 2 cores. The two wide lines run under ``make long``, and
``make test`` runs ``top_full_doppler_wide_short_w`` and ``_m`` (case
``full_doppler_wide_short``), which draw 4 scenes each in the same way
(section 8.8).

The lines ``top_full_doppler_w_0`` to ``top_full_doppler_w_7`` and
``top_full_doppler_m_0`` to ``top_full_doppler_m_7`` rerun the draw and the
run of section 3.7 with ``doppler_enable`` at 1 and ``rate_bin_shift`` at 0,
25 scenes a line and 200 per build. Lines 0 and 1 (case
``full_doppler_cpi``) start with a whole CPI, and lines 2 to 7 (case
``full_doppler``) have short scenes only. The lines
``top_full_doppler_wide_w`` and ``top_full_doppler_wide_m`` (case
``full_doppler_wide``) run 10 short scenes each at the widest recommended
shift, 14 in W and 16 in M. The gate width is drawn over its whole range
as in section 3.7, except in the wide lines, which keep gates of 64 to 1,024
clocks because their shift is the widest recommended for gates of up to
2,048 clocks (Interface specification, section 5.4).

The draw of section 3.7 is extended by extended targets, whose scatterers
share a range sample at different range rates. Every third target (targets
0, 3, 6 and so on) is extended, and in the wide lines every target is. The
following table gives the changes to the draw.

==============================  ===============================================================
Quantity                        Draw
==============================  ===============================================================
Scatterers of an extended       2 to 4, and 4 in the scenes of 2,048 contributions
target
Scatterer offsets               In a row across the line of sight from the platform at pulse 0,
                                1 to 4 m apart and centred on the target, each pulled back along
                                the line of sight by c²/2R so that the ranges agree within a
                                millimetre
Paths of an extended target     The same count and extra lengths for every scatterer, drawn as
                                in section 3.7
Wide lines                      1 to 4 targets, all extended, with 1 or 2 paths, so that at
                                most 32 contributions exist and none is dropped at shift 0
==============================  ===============================================================

The range rates of the scatterers of an extended target differ by the
relative velocity across the line of sight times their spacing over the
range, about 1 to 10 m/s at the reference speeds. At shift 0 each such
scatterer takes a slot of its own at a shared delay, and at the wide shift
they mostly share one slot through its phase moments.

Every output clock is compared bit for bit with the bit-true model, which
includes the coefficient rotator. The NRMSE is taken per scene as in section
3.7, against the double-precision model, which evaluates the echo model of
"A Resource-Efficient Streaming FPGA Radar Channel Emulator for Real-Time HIL
Testing of SAR/GMTI Systems", section 4, per contribution and per sample.
Output sample n of a kept contribution plays the transmit instant t that
solves n = t + P(t), with P(t) = P + α·t and t counted from the first sample
of the gate. Its integer delay is the floor of P(t), so it steps wherever
the fraction crosses 0 or 1, the two input samples around the delay are
interpolated linearly, and the phase is φ + β·t. α and β are taken in
double from the exact range rate of the scatterer. No slot, rate bin,
middle reference or extrapolation of the block enters the model, so the
figures contain the drift error of the Numbers specification, section 5.4.

The carrier phase error within the pulse is measured per contribution and
per sample. For every kept contribution i of every pulse, held in slot k at
delay d, and for every transmit sample m of the gate (0 ≤ m < S·width, and
m + d within the window), the sample n = m + d lies in a segment of tap k
with local time m2 (Tap Bank specification, section 11.3). The error is

  e_i(m) = φ_i + ψ_k(m2) + atan(2π·Δβ_i·2^-34·m2/2)/2π − (φ_i' + β_i'·t)

in turns, wrapped to ±0.5 turn and given in degrees. φ_i is the 24-bit
carrier phase word of channel 0 in turns, ψ_k(m2) the angle in turns of the
interpolated cosine and sine that the rotator takes for the slot's
``beta_ref`` at m2 (Tap Bank specification, section 11.4), Δβ_i the
contribution's rate offset in its bin, φ_i' and β_i' the double phase
at the pulse and the double phase rate in turns per sample, and t the
transmit instant of the double model that reaches sample n. The atan term
is the angle of the first-order factor 1 − j2π·Δβ·m and is zero at shift 0.
The RMS of e_i(m) over every contribution and sample of the line must be at
most 0.05°. The measure contains the phase word rounding, the rate rounding,
the 4-clock sawtooth, the rotator phase rounding and the sine table. It
excludes the amplitude rounding of the coefficients, which the next measure
contains.

The played coefficient angle is measured per slot and per sample. For every
valid slot, channel and transmit sample m as above, the coefficients W0 and
W1 that the tap plays in the segment holding m are compared in angle with
the double coefficients of the slot's kept members,

  W0'(m) = Σ a_i·(1 − f_i − α_i·m)·e^(−j2πβ_i·m),  W1'(m) = Σ a_i·(f_i + α_i·m)·e^(−j2πβ_i·m)

where a_i is the double amplitude at the pulse and f_i the double fraction
within the slot's delay. Each of W0 and W1 counts where its double
magnitude is at least 1,024 LSB, and the RMS must be at most 0.05°. For a
slot with one member this is the phase error of that contribution as the
ports see it, second rounding included.

The wide lines measure the remainder of the rate bins (Numbers
specification, section 5.3) as the added error of the wide shift. Each pulse
is also computed by the bit-true model at shift 0, which keeps the same
contributions, because none is dropped. For every slot of the wide set, the
slots of the shift-0 set with the same delay and a rate in the same bin
hold exactly its members. At every segment of the wide slot's tap over the
whole 2,048-clock window, both are rotated at the same local time m2, and
the error per channel is

  e = \|W0 − ΣW0_j\| + \|W1 − ΣW1_j\|

with j over those shift-0 slots. At every segment e must stay within the
bound Σ\|a_i\|·((2π·Δβ_i·m)²/2 + 2π·\|α_i\|·Δβ_i·m²) of the members plus
4 LSB for each rounded slot (n + 1 for n shift-0 slots), which covers the
rounding of W0 and W1 in the grouper and in the rotator and the error of the
sine table on both. The figure is the RMS of e over the member magnitude
sum Σ\|a_i\|, over the segments of slots of at least 16,384 LSB, and it must
be at most 5.4·10^-4, the RMS bound of a full bin over the window. A pulse whose two sets keep different
contributions is skipped and counted. The wide lines also measure the NRMSE
and both phase errors above and hold them to the same targets.

Each line fails as the lines of section 3.7 do, and also when the model
counts a rotated saturation, when a kept contribution finds no slot of its
key, when no two slots share a delay (shift 0) or no slot holds two rates
(wide shift), when the phase within the pulse of a band of gate width
exceeds 0.05° RMS, or when there is nothing to measure. Each line prints,
for every scene, the gate width, the largest drift \|α\|·S·N of a kept
contribution, the NRMSE, the phase within the pulse and the fraction
excursion, then per band of gate width (up to 1,024 clocks, 1,025 to 8,192,
and above 8,192) the worst and mean NRMSE, the phase within the pulse, the
largest drift and the largest fraction excursion, and the smallest drift of
a scene that misses a target.

The fraction excursion is taken from the bit-true set and its step plan
(Tap Bank specification, section 12), without the RTL. For every kept
member of slot k, the fraction against the tap's current delay d is
f + α·m + d_0 − d at transmit sample m, where d_0 is the slot's key delay
and f the member's double fraction within it. The excursion is the largest
distance of that fraction below 0 or above 1 over the transmit samples of
the gate, taken at both ends of every interval between the tap's steps,
because the fraction is linear between them. A turned-off tap is measured
up to its turn-off.

The lines ``top_full_doppler_format_w`` and ``top_full_doppler_format_m``
(case ``full_doppler_format``, seeds 450 and 470) run 25 short scenes each
with the draw of the other shift-0 lines, except that every velocity word
is drawn over its whole 24-bit field and ``k_phase`` from 1 LSB over its
whole 40-bit field, as in the CW format lines of section 3.16. To leave room
for the extrapolated fractions, the amplitude scale is divided by 1 + 2h,
with h = 2v/c·min(S·N, U_s), v the platform speed plus the fastest target
speed and U_s the step interval of 16,384 samples. These scenes lie outside
the reference ranges that the targets apply to, and the lines show the
accuracy of the format there. They run under ``make accuracy``.

The figures below are those of the sixteen lines of ``make accuracy`` and
the two wide lines on the RTL of version 1.2 (commit ``6733736``), in
which the rotator counts signed local time for continuous-wave mode, against
the double-precision model of this section. The eighteen lines ran in one
call of the runner (``dv/run_tests.py --sim simulator --jobs 2 --only
top_full_doppler_...``). No output clock differed from the bit-true model.
The sixteen lines of ``make accuracy`` ran again on the final RTL
(``f7134f8``, three lines at a time) and gave the same figures in every
band, with the same known line, and the two wide lines passed again under
``make long``.
Fifteen lines and both wide lines passed, and ``top_full_doppler_w_5``
failed on the NRMSE of one scene and is listed as known. Every figure of the
tables below equals, to the digits given, that of the same lines on the RTL
of the middle reference (commit ``9b8257e``). The NRMSE mean is taken over
scenes, and the phase figures over contribution samples and coefficient
samples. The following table gives the totals at shift 0.

========================================  ====================  ====================  ========
Quantity                                  W, lines 0 to 7       M, lines 0 to 7       Target
========================================  ====================  ====================  ========
Scenes, of them at 2,048 contributions    200, 32               200, 32               200
Pulses                                    601                   581                   --
Contributions kept, of those computed     18,941 of 343,535     19,013 of 352,590     --
Slots, of them sharing a delay            18,793, 6,939         18,226, 9,245         --
Largest range rate                        374.6 m/s             352.3 m/s             --
Output clocks differing from bit-true     0                     0                     0
NRMSE, mean over scenes                   0.0076 %              0.0050 %              --
NRMSE, worst scene                        0.64 %                0.065 %               0.25 %
Phase within the pulse, RMS               0.0086°               0.0096°               0.05°
Phase within the pulse, worst             0.050°                0.063°                --
Played coefficient angle, RMS             0.0157°               0.0162°               0.05°
Played coefficient angle, worst           0.105°                0.126°                --
Clocks simulated                          5,459,300             5,758,297             --
========================================  ====================  ====================  ========

The following table gives the same lines by band of gate width. The phase
within the pulse of a band is the largest of the eight lines' figures for
that band.

=======================  ======  =========  =========  ==========  ==========  ========
Band, build              Scenes  NRMSE,     NRMSE,     Phase,      Largest     Misses
                                 mean       worst      RMS         drift
=======================  ======  =========  =========  ==========  ==========  ========
Up to 1,024, W           129     0.0027 %   0.011 %    0.0100°     0.0080      0
1,025 to 8,192, W        63      0.0061 %   0.056 %    0.0111°     0.061       0
Above 8,192, W           8       0.097 %    0.64 %     0.0154°     0.183       1
Up to 1,024, M           106     0.0027 %   0.014 %    0.0131°     0.0014      0
1,025 to 8,192, M        76      0.0058 %   0.018 %    0.0130°     0.0089      0
Above 8,192, M           18      0.015 %    0.065 %    0.0116°     0.028       0
=======================  ======  =========  =========  ==========  ==========  ========

The band above 8,192 clocks of W misses the NRMSE target in one scene of 8,
with 0.64 % at a gate of 28,042 clocks and a drift of 0.183 sample (scene 0
of ``top_full_doppler_w_5``). The largest drift of a scene within both
targets is 0.108 sample (0.072 % at a gate of 15,713 clocks), so in this
draw the misses start between a drift of 0.108 and 0.183 sample. The same
scene of 15,713 clocks gave 0.40 % on the RTL that took the delay at the
gate start. Every band meets the phase target. In M the drift per clock is
a quarter of that in W, so no scene of the draw reaches 0.03 sample. Few
scenes reach the longest gates, because the gate is drawn uniform in its
logarithm up to a limit set by the drawn PRI. Section 3.13 measures the
longest gates at the largest reference rate directly.

The following table gives the wide lines of the same run, both of which
compare every output clock bit-exactly with the bit-true model that includes
the rotator.

========================================  ====================  ====================  ===========
Quantity                                  W, shift 14           M, shift 16           Bound
========================================  ====================  ====================  ===========
Scenes, pulses, contributions kept        10, 23, 248           10, 23, 306           --
Output clocks differing from bit-true     0                     0                     0
Pulses compared with shift 0, skipped     23, 0                 23, 0                 --
Segments measured (16,384 LSB or more)    25,629                77,928                --
Rate bin remainder, RMS                   1.8·10^-4             2.5·10^-4             5.4·10^-4
Bound for the drawn offsets, RMS          1.7·10^-4             2.5·10^-4             --
Rate bin remainder, worst                 1.1·10^-3             1.2·10^-3             --
Segments above the bound with rounding    0 of 43,572           0 of 200,968          0
NRMSE, mean and worst scene               0.0012 %, 0.0020 %    0.0028 %, 0.018 %     0.25 %
Phase within the pulse, RMS               0.0065°               0.0067°               0.05°
Played coefficient angle, RMS             0.0088°               0.0126°               0.05°
========================================  ====================  ====================  ===========

The remainder follows the second-order bound of the offsets that were
drawn. The W figure is above the bound's RMS for its offsets because it
also holds the rounding of W0 and W1, which the segment check allows for.

Timed against the release RTL, a line of ``full_doppler`` took 295 s of user
time and the matching line of section 3.7 took 311 s, so the draw and the
measures add little. Section 3.12 gives the run time of each line.

3.9 Intra-pulse Doppler directed tests
--------------------------------------

The top-level tests of intra-pulse Doppler (case names ``doppler_*``) run in
both builds on fixed seeds, with a few pulses each at a carrier of 10 GHz.
Every one compares every output clock of the run bit-exactly with the
bit-true model, and the echo with the double model on the contributions that
the bit-true sets kept, within 1 % of the sample plus 5 LSB. The largest
reference rate is a closing range rate of 425 m/s. Unless stated otherwise
the input is a tone of 16,000 LSB on every lane, so that the phase of each
output sample is that of the coefficients.

The following table gives the tests and what each one measures.

==============================  ==============================================================
Test                            Stimulus and check
==============================  ==============================================================
``top_doppler_radial``          One target on the line of sight at 425 m/s, four pulses. The
                                phase slope within each pulse (a least-squares fit over the
                                echo) times the PRI in samples must equal the phase step to
                                the next pulse within 10^-4 turn, and the slope must be the
                                physical rate 2·fc·Ṙ/(c·Fs) within 0.1 %
``top_doppler_d0``              One target at d = 0 and 425 m/s, three pulses. Per-sample
                                phase error against the double model, over the first 16
                                clocks of each window and over the whole echo, at most
                                0.05° RMS each, and an echo in the first output clock
``top_doppler_extended``        Three targets of four scatterers, each target's scatterers
                                on a circle round the platform (250 m/s across them), so
                                they share a range sample and differ in rate by up to about
                                35 m/s. Run at bin shift 0 and at the widest recommended
                                shift (14 in W, 16 in M) with the same input. Every sample of
                                the difference between the two runs must stay within the
                                bound of the Numbers specification, section 5.3, summed over
                                the kept contributions at the sample's local time, plus
                                3 LSB of rounding
``top_doppler_keys``            Bin shift 12, 16 delays with rates in bins 0 and 3, a lead
                                scatterer of four equal-key paths, and a third contribution
                                per delay in bin 0, so equal delays in one bin and in
                                different bins meet in one clock and in the next for either
                                pairing. A 33rd key is dropped and a known key after it is
                                still accumulated. The stimulus is checked on the bit-true
                                grouping (33 keys, 16 delays, one drop), and each status
                                record must show one drop per pulse
``top_doppler_zero``            Three still targets, periodic random input, noise and clutter
                                off, bin shift 6. Windows bit-identical from pulse to pulse,
                                and bit-identical with a second run of the same scene with
                                the feature off
``top_doppler_swap``            Scenes of one CPI each with the feature off, on (bin shift 8)
                                and off again, swapped at CPI boundaries, with two moving
                                targets
``top_doppler_reset``           Reset inside the second gate of a scene with the feature on,
                                a ``VERSION`` read accepted in the first clock after it (the
                                Doppler capability bit set), then an immediate reload and
                                three pulses against the models
``top_doppler_chirp``           A chirp of 1,024 clocks (40 MHz in W, 10 MHz in M) over 16
                                pulses, with a target closing at 425 m/s nearest and two
                                slower ones apart in range and Doppler. ``doppler_chirp.py``
                                builds the echo of every target from its range and velocity
                                alone, fits one complex scale per target over the CPI
                                (residual at most 1 %), measures the phase slope of the fast
                                echo within each pulse (within 1 % of the physical rate) and
                                the move of its compressed peak from the still echo (within
                                0.3 sample of the built echo, and within 20 % of f_D/k). It
                                then checks every target within c/2B and one Doppler bin with
                                the processing of ``range_doppler.py``
==============================  ==============================================================

The following table gives the figures of one run of these tests in the
simulator (the test runner of ``make test``, on these test lines only), in
which all 16 passed. Every output clock of
every test was bit-exact with the bit-true model.

==============================  ====================================  ====================================
Test                            W                                     M
==============================  ====================================  ====================================
``top_doppler_radial``          Slope 1.8459·10^-5 turn per sample    Slope 7.3835·10^-5 turn per sample
                                (physical value within 0.002 %),      (within 0.002 %), slope times PRI
                                slope times PRI against step at most  against step at most 4.0·10^-5 turn
                                4.1·10^-5 turn
``top_doppler_d0``              0.0311° RMS over the first 16         0.0311° RMS over the first 16
                                clocks, 0.0316° RMS over the echo     clocks, 0.0307° RMS over the echo
``top_doppler_extended``        12 slots at shift 0 and 7 at 14.      12 slots at shift 0 and 6 at 16.
                                Added error 1.12 LSB RMS, 4 LSB       Added error 1.86 LSB RMS, 5 LSB
                                worst (6.0·10^-5 and 2.1·10^-4 of     worst (1.1·10^-4 and 3.0·10^-4 of
                                the kept magnitudes), at most 0.47    the kept magnitudes), at most 0.47
                                of the bound                          of the bound
``top_doppler_keys``            33 keys on 16 delays, 32 slots, one   Same
                                drop per pulse in each record
``top_doppler_zero``            No window clock differs between       Same
                                pulses or from the feature off
``top_doppler_chirp``           Fit residual 0.025 %, slope within    Fit residual 0.021 %, slope within
                                0.21 % of the physical rate, peak     0.054 %, peak moved −2.435 samples
                                moved −2.801 samples as built         as built (formula −2.903), 12 of
                                (formula −2.903), 3 of 3 targets      12 target channels within c/2B and
                                within c/2B and one Doppler bin       one Doppler bin
==============================  ====================================  ====================================

The NRMSE against the double model was between 0.011 % and 0.057 % in
every test. ``top_doppler_swap`` and ``top_doppler_reset`` give no figure
beyond these comparisons. The 16 tests, with two release 1.0 tests beside
them, took 8 minutes 15 seconds with four at a time (38 to 214 seconds
each), on a machine shared with other jobs.

The tests ``top_doppler_probe_*`` (case names ``doppler_probe_*``) aim at
the ends of the formats and scene rules, which the tests above stay inside.
Each one first checks its stimulus on the bit-true scene path, and compares
every output clock of the run bit-exactly with the bit-true model. Where the
Numbers specification bounds the error for the stimulus, the echo is also
compared with the double model on the kept contributions, within 1 % of the
sample plus 5 LSB (marked "both models" below). The following table gives
the tests.

=====================================  ==============================================================
Test                                   Stimulus and check
=====================================  ==============================================================
``top_doppler_probe_shift_range``      A scene at bin shift 16 with three moving targets over two
                                       CPIs, with a gate of 300 clocks in W, where 16 is beyond the
                                       recommended shift, and 800 in M. While it runs, descriptors at
                                       shift 17, at 31 and at 17 with the feature off are rejected
                                       with RANGE (``DESC_RESULT``, ``IRQ_STATUS.DESC_REJECT``,
                                       ``DESC_REJECTED`` and one ``DESC_REJECT`` log entry each),
                                       and the active scene keeps running. A second scene at shift 16
                                       then swaps in at the CPI boundary. Both models
``top_doppler_probe_rate_limits``      Platform and targets at the ends of the velocity format on
                                       both axes and ``k_phase`` at 2^40 − 1 (38.4 GHz), which gives
                                       range rates of ±8,286 m/s (0.71 of the range rate format, and
                                       0.71 of the β format in M). The phase slope of each echo must
                                       be the physical rate within 0.1 % in every pulse and channel
``top_doppler_probe_drift``            Gate of 8,000 clocks with targets closing and receding at
                                       5,859 m/s, so that the fractions run from 0.15 to below 0 and
                                       from 0.85 to above 1 within the gate (by 1.25 samples in W and
                                       0.31 in M), under a slow complex tone. Both models
``top_doppler_probe_long_gate``        The longest gate that WINDOW accepts (36,256 clocks at a PRI
                                       of 38,400) at its recommended shift (9 in W, 11 in M), with two
                                       rates in one bin on one delay and a third target near the
                                       largest tap delay, under a slow complex tone. Both models, and
                                       ``COEF_SAT`` at zero
``top_doppler_probe_long_products``    The longest gate at shift 16 and the largest carrier, with
                                       targets at ±8,286 m/s and two scatterers that share a slot, so
                                       that the rotator's products of β_ref, C, B0 and B1 with the
                                       local time reach their full widths. Bit-true model and the
                                       record's ``coef_saturations``
``top_doppler_probe_moments``          32 delays of 64 equal full-scale contributions closing at
                                       5,859 m/s at shift 16, with the carrier chosen so that the
                                       rate offset lies in the upper part of its bin. W0, W1, C, B0
                                       and B1 clamp, and the rotated count of each pulse and the
                                       record's ``coef_saturations`` saturate at 65,535. The record,
                                       the ``COEF_SAT`` counter and ``RECORD[0..7]`` read over
                                       AXI4-Lite are checked against the models
``top_doppler_probe_step_swap``        A scene at shift 0 with D = 3,000 and an echo near the largest
                                       tap delay, then a scene at the widest recommended shift that
                                       meets both STEP terms and WINDOW with equality (D = 2,888,
                                       gate of 1,696 clocks), whose first trigger comes at the start
                                       of its accept window. The markers are then G + 2,112 clocks
                                       apart. A descriptor one clock short of STEP is rejected
                                       first. Both models, and the marker spacing
``top_doppler_probe_swap_saturation``  Saturating scenes of one pulse per CPI with gates of 3,000 and
                                       1,000 clocks, swapped at a CPI boundary, so that the new scene
                                       is active while the last pulse of the old one plays. The
                                       ``coef_saturations`` of every record must be counted over the
                                       gate of the pulse's own scene
``top_doppler_probe_swap_to_still``    As ``top_doppler_probe_swap_saturation``, with the feature
                                       off in the new scene, whose sets take the release 1.0 path
                                       while the old scene's last rotator report is still on its way
``top_doppler_probe_busy``             The widest recommended shift with clutter, noise, automatic
                                       AGC, channel and clutter phases in M, an extended target whose
                                       four scatterers share a delay at four rates, and two targets
                                       off the axis, with the input stepped between CPIs. Both
                                       models, and the gain of every record
``top_doppler_probe_envelope``         Envelope gate with bursts of a slow tone at the first, middle
                                       and last clock of the arming window, and one longer than the
                                       gate. Both models
``top_doppler_probe_envelope_drain``   Envelope gate with saturating moving taps and a
                                       ``gate_width`` of 3,000 clocks. Bursts close the gate after 40
                                       clocks, the middle pulse has none, and the block is disabled
                                       200 clocks after the last gate, so the drain closes the record
                                       while the rotator still counts. The record's
                                       ``coef_saturations`` must hold both played gates and the
                                       empty gate counted over ``gate_width``, never the header count
                                       of the next pulse's set, which is flushed unplayed, with
                                       ``pulses``, ``broken`` and ``ENV_MISSING``
``top_doppler_probe_quick_rearm``      Saturating taps near the largest delay and no input, so that
                                       the window memory stays clear. The block is disabled after one
                                       pulse and enabled again as soon as it is idle, and the next
                                       trigger comes 1,500 clocks later. The drain waits for the last
                                       window, so the next marker must come at least G + 2,064 clocks
                                       after the last one and no rotated saturation of the first pulse
                                       may be lost. Each record's ``coef_saturations`` must hold the
                                       results as the bit-true model counts them
``top_doppler_probe_rearm_cpi``        Two pulses per CPI with one contribution out of the window,
                                       a disable in the last pulse of CPI 0 and a new enable. Each
                                       record's ``dropped`` must count each played pulse once
``top_doppler_probe_lock_rearm``       One pulse per CPI with one contribution out of the window.
                                       Triggers stop after pulse 2, two flywheel pulses follow, the
                                       third missing trigger loses lock, and triggers resume after
                                       the block has primed again. Each record's ``dropped`` must
                                       count its pulse once
=====================================  ==============================================================

The following table gives one run of these 30 test lines in the simulator
(the test runner of ``make test``, on these lines only), with the figures
that each one prints and its processor time (user and system time of the
test alone, run two at a time on a machine shared with other jobs). Every
output clock of every run was bit-exact with the bit-true model.

=====================================  ====================================  ====================================
Test                                   W                                     M
=====================================  ====================================  ====================================
``top_doppler_probe_shift_range``      Pass, NRMSE 0.058 %, three RANGE      Pass, NRMSE 0.053 %, same, 28 s
                                       rejects, 20 s
``top_doppler_probe_rate_limits``      Pass, range rate 0.71 and β 0.18 of   Pass, range rate and β 0.71 of their
                                       their formats, slope within           formats, slope within 5.1·10^-5 of
                                       4.4·10^-5 of the physical rate, 12 s  the physical rate, 19 s
``top_doppler_probe_drift``            Pass, fractions −1.10 and 2.10 at     Pass, fractions −0.26 and 1.26,
                                       the gate end, NRMSE 0.036 %, 15 s     NRMSE 0.038 %, 24 s
``top_doppler_probe_long_gate``        Pass, shift 9, NRMSE 0.044 %, 28 s    Pass, shift 11, NRMSE 0.042 %, 43 s
``top_doppler_probe_long_products``    Pass, β_ref·m2 up to 2^42.7, 24 s     Pass, same, 35 s
``top_doppler_probe_moments``          Pass, C clamped in 22 slots, B0 and   Pass, C clamped in 24 slots, B0 and
                                       B1 in 32, record at 65,535, 17 s      B1 in 32, record at 65,535, 21 s
``top_doppler_probe_step_swap``        Pass, markers 3,712 clocks apart      Pass, same, NRMSE 0.053 %, 23 s
                                       (G + 2,112), NRMSE 0.055 %, 21 s
``top_doppler_probe_swap_saturation``  Pass, four records as counted over    Pass, same, 25 s
                                       each pulse's own gate, 17 s
``top_doppler_probe_swap_to_still``    Pass, records of the old scene as     Pass, same, 21 s
                                       counted over its gate, no rotated
                                       saturation in the new one, 16 s
``top_doppler_probe_busy``             Pass, four rates on one delay,        Pass, same, NRMSE 0.029 %, 27 s
                                       NRMSE 0.034 %, 16 s
``top_doppler_probe_envelope``         Pass, NRMSE 0.053 %, 19 s             Pass, NRMSE 0.052 %, 29 s
``top_doppler_probe_envelope_drain``   Pass, record 4,857 clocks after the   Pass, same, 25 s
                                       disable with every count, without
                                       the flushed set of pulse 3, 18 s
``top_doppler_probe_quick_rearm``      Pass, 23 s. Markers 6,644 clocks      Pass, 21 s. Markers 6,649 clocks
                                       apart, and CPI 0 holds all 10,714     apart, CPI 0 holds all 8,092
                                       rotated saturations of its gate, as   rotated saturations, each record
                                       specified. Each record holds          ``dropped`` 1
                                       ``dropped`` 1 and the header count
                                       of its played set
``top_doppler_probe_rearm_cpi``        Pass, 12 s. Both records hold         Pass, 24 s, as in W
                                       ``dropped`` 2
``top_doppler_probe_lock_rearm``       Pass, 28 s. Each of the seven         Pass, 38 s, as in W
                                       records holds ``dropped`` 1, also
                                       CPI 5, the first after the loss of
                                       lock
=====================================  ====================================  ====================================

The 30 lines take 673 seconds of processor time (274 in W and 399 in M),
about 84 seconds of ``make test`` on 8 cores. Two behaviours that the tests rely
on follow the unit specifications but are not stated in the Interface
specification. The ``COEF_SAT`` and ``DROPPED`` counters also count the set
that was computed for the next pulse before a flush, and the tests accept
that set in them, while the record leaves it out. The rotated count
of a pulse cut short by the next marker holds only the results written up
to the next load. The bit-true sample path model cuts each pulse's count at
the next marker of the test's plan, and ``top_doppler_probe_quick_rearm``
takes its expected counts from that model.

3.10 Update time and latency with intra-pulse Doppler
-----------------------------------------------------

The update time and latency targets are measured again with
``doppler_enable`` at 1 and moving targets, in the same way as
``top_update_time`` and ``top_latency`` measure them with the feature off.
The carrier is 10 GHz, and every output clock of each run is compared
bit-exactly with the bit-true model.

The update time test loads a scene of 2,048 contributions (64 targets of 4
scatterers of 8 paths), all inside the window. The targets form 16 delay
groups of four that share position, priority, scatterer offsets and path
lengths. The four targets of a group take range rates from the four
quarters of ±425 m/s, at least 100 m/s apart, so that equal delays fall
into different rate bins at every shift. The scatterers of a target lie
across the line of sight and the platform moves across it at 250 m/s, so
their rates differ slightly. The scene is run from reset at bin shift 0 and
again at bin shift 16, each with 10 triggers in CPIs of 8 pulses. For every
pulse strobe the test measures the clocks to the finished set of the next
compute command, as the release 1.0 test does. The stimulus is first
checked on the bit-true grouping of pulse 0: every contribution moves and
lies in the window, at least 8 rate bins are used, all 32 slots are taken,
and at least two slots share a delay.

The latency test places one target at d = 0 and D = 0 (fraction 0.25),
closing at 425 m/s, at bin shift 0. A full-scale impulse is given at the
first gated clock, followed by 7 clocks of silence and random samples to the
end of a 512-clock gate. The first nonzero output clock must come exactly Λ
(the package constant) clocks after the impulse, carry the pulse marker and
show the echo on every channel. The echo is also compared with the double
model on the kept contributions, within 1 % of the sample plus 5 LSB.

The following table gives the tests and their limits.

=================================  ====================================================
Test                               Limit
=================================  ====================================================
``top_update_time_doppler_w``,     Every set within 2,600 clocks of its pulse strobe at
``top_update_time_doppler_m``      both shifts, at least 9 sets measured per shift, and
                                   ``SET_LATE`` and ``SET_STALE`` at 0
``top_latency_doppler_w``,         First echo exactly Λ clocks after its input and at
``top_latency_doppler_m``          most 80 clocks
=================================  ====================================================

The following table gives the figures of one run of these four test lines in
the simulator (the test runner of ``make test``, on these lines only), in
which all four passed and every output clock was bit-exact with the bit-true
model.

==========================  ====================================  ====================================
Quantity                    W                                     M
==========================  ====================================  ====================================
Update time, worst          1,168 clocks from the pulse strobe    1,168 clocks from the pulse strobe
                            (1,167 from the compute command) at   (1,167 from the compute command) at
                            shift 0 and at shift 16, 11 sets per  shift 0 and at shift 16, 11 sets per
                            shift, the other sets 1,154           shift, the other sets 1,154
Stimulus at shift 0         256 rate bins, 2,048 keys, 32 slots,  256 rate bins, 2,048 keys, 32 slots,
                            all on shared delays                  all on shared delays
Stimulus at shift 16        9 rate bins, 537 keys, 32 slots, all  21 rate bins, 562 keys, 32 slots,
                            on shared delays                      all on shared delays
Latency                     72 clocks, equal to Λ                 72 clocks, equal to Λ
Latency echo NRMSE          0.063 %                               0.059 %
against the double model
==========================  ====================================  ====================================

The worst update time equals that of release 1.0 in both builds. The four
tests took 130, 166, 27 and 35 seconds (update time W and M, latency W and
M), run four at a time on a machine shared with other jobs.

3.11 Still sets in the tap bank
-------------------------------

A window copy of the tap bank whose loaded set is still, with no valid slot
that has a nonzero ``beta_ref``, C, B0 or B1, writes each tap's coefficients
once, with the result of its first segment, and then holds them until the
next load (Tap Bank specification, section 11.2). The output at every port
must not change. The tests ``top_hold_*`` (case names ``hold_*``) place
still and moving sets where a wrong judgement or a stale coefficient would
show, in both builds. Every one compares every output clock of its run
bit-exactly with the bit-true model, whose rotator rewrites every tap in
every segment and never holds.

Each test first checks its stimulus on the bit-true scene path: which slots
and copies move, and by which term. Where a copy moves, the test also runs
the sample path model once more with the rates and moments of that copy's
slots set to zero, which is what a rotator that took the copy for still
would play. That run must differ from the bit-true output in at least 50
output clocks, so a wrong hold cannot pass unseen. The input is the random
converter stimulus of the harness. The tests that move a slot by one term
raise the manual AGC gain so that the echo of that slot lies near a third of
full scale.

The following table gives the tests.

=============================  ==============================================================
Test                           Stimulus and check
=============================  ==============================================================
``top_hold_swap_to_still``     A scene whose 32 slots all move (bin shift 8) for two pulses,
                               then a still scene of 19 slots at other delays, whose first
                               marker follows at the STEP limit (3,712 clocks, checked). The
                               taps of slots 19 to 31 lose their slot, the others take new
                               coefficients
``top_hold_swap_to_moving``    A still scene of 32 slots, then a scene of 21 moving slots in
                               copies 0 to 2 at the STEP limit
``top_hold_copy_swap``         A scene in which only copy 0 moves, then at the STEP limit one
                               in which only copy 3 moves, so that two copies change state in
                               opposite directions at one load. A hold of copy 0 and a hold
                               of copy 3 are checked apart
``top_hold_shortest_pri``      Triggers 3,456 clocks apart (PRI 3,840 at the start of each
                               early window), gates at the WINDOW limit, three pulses of a
                               moving scene and three of a still scene of 27 slots, so sets
                               load back to back at the shortest spacing in both states
``top_hold_disable_swaps``     A moving scene, a still scene and a moving scene at bin shift
                               12, two pulses each, each loaded while the block is disabled
                               and idle, so that every change of set follows a flush
``top_hold_lock_loss``         Two triggered and two flywheel pulses of a moving scene, loss
                               of lock at the third missing trigger, and a still scene that
                               became active at the strobe of the last pulse and plays after
                               the re-arm
``top_hold_feature_off``       A moving scene, then the same targets with the feature off for
                               four pulses: still sets whose coefficients change from pulse
                               to pulse (checked), each of which must be written anew
``top_hold_empty_set``         A moving scene, a scene without targets (no valid slot) for a
                               CPI of four pulses, and a moving scene at bin shift 4
``top_hold_one_tap``           31 still slots and one moving slot, at tap 31 (copy 3, update
                               phase 3) in a first run and at tap 13 (copy 1, phase 1) in a
                               second
``top_hold_one_channel``       Carrier scale zero, so no rate or carrier phase arises, and a
                               cluster of 1,408 equal contributions at slot 20 (copy 2) whose
                               delay moment is nonzero only in channel 3 of M, or only in its
                               real part in W. The M channel phases put channel 3 on the real
                               axis and channels 0 to 2 at odd multiples of 45°, where each
                               contribution's rounded delay term is zero
``top_hold_phase_moment``      A cluster of 32 contributions at slot 12 (copy 1) with a
                               fraction above 65,531/65,536 and a rate inside the first bin of
                               shift 16, so that B1 alone is nonzero: the (1 − f) weights
                               round B0 to zero and the delay rate is too small for C
``top_hold_reference_rate``    Bin shift 0, the largest carrier scale and a cluster of 64
                               contributions at slot 27 (copy 3, phase 3) whose delay terms
                               round to zero, so that β_ref alone is nonzero
``top_hold_one_lsb``           β_ref of +1 at slot 9 (copy 1) and of −1 at slot 26 (copy 3),
                               every moment zero, over a gate of 6,000 clocks in W and 22,000
                               in M, long enough for a turn of one LSB to reach the output
``top_hold_reset_mid_pulse``   A reset in the middle of the second echo of a moving scene, a
                               still scene loaded at once, a reset in the middle of its second
                               echo, and the moving scene again. Each part is compared up to
                               the next reset
``top_hold_group_limit``       One pulse of a moving scene, then a quiet time of 67,000 clocks
                               after its marker, in which the rotator keeps rewriting the set
                               past group 65,535, then one pulse of a still scene. The markers
                               must be at least 65,564 clocks apart
=============================  ==============================================================

A pulse that does not find its set cannot be made at the ports, because the
block accepts a trigger only when the pulse's set is ready (Interface
specification, section 5.2). The empty set of ``top_hold_empty_set`` is the
nearest case at the ports, and the rotator testbench loads sets with
``i_found`` low.

At the tap bank ports such a marker is sent after reset by
``unit_rotator_x_w`` and ``unit_rotator_x_m``, which run in four states and
check that every tap is written with zero coefficients. Both pass, because
the rotator loads every base value of an invalid slot as zero, the delay
included, although the delay register of the shadow has no reset.
``unit_taps_x_w`` and ``unit_taps_x_m`` play moving
and still sets, a reset in mid-pulse and a marker without a set in four
states, and check that no port of the tap bank is unknown in any clock after
reset. A moment of one LSB in C, B0 or B1 leaves every operand of
the rotation unchanged at every local time (Tap Bank specification, section
11.4), so at the ports only a β_ref of one LSB can show a wrong hold.

The following table gives the results of the 30 lines run by the test
runner of ``make test`` (on these lines only) on the RTL with the hold. Each
cell gives the output clocks that a hold of the moving copies would have
changed, with two figures where the test checks two runs or two copies
apart, and for ``top_hold_group_limit`` the clocks between its two markers.
The last figure is the processor time of the test.

============================  ===========================  ===========================
Test                          W                            M
============================  ===========================  ===========================
``top_hold_swap_to_still``    Pass, 6,734, 23 s            Pass, 6,733, 24 s
``top_hold_swap_to_moving``   Pass, 9,313, 24 s            Pass, 9,305, 21 s
``top_hold_copy_swap``        Pass, 3,961 and 6,098, 12 s  Pass, 3,958 and 6,100, 18 s
``top_hold_shortest_pri``     Pass, 9,480, 24 s            Pass, 9,478, 27 s
``top_hold_disable_swaps``    Pass, 12,078, 42 s           Pass, 12,067, 46 s
``top_hold_lock_loss``        Pass, 13,734, 33 s           Pass, 13,723, 38 s
``top_hold_feature_off``      Pass, 5,140, 14 s            Pass, 5,158, 26 s
``top_hold_empty_set``        Pass, 12,192, 22 s           Pass, 12,171, 31 s
``top_hold_one_tap``          Pass, 3,588 and 3,597, 34 s  Pass, 3,590 and 3,595, 31 s
``top_hold_one_channel``      Pass, 2,603, 12 s            Pass, 6,837, 18 s
``top_hold_phase_moment``     Pass, 2,269, 10 s            Pass, 1,635, 12 s
``top_hold_reference_rate``   Pass, 1,903, 10 s            Pass, 2,236, 14 s
``top_hold_one_lsb``          Pass, 2,312 and 1,792, 18 s  Pass, 4,059 and 1,567, 46 s
``top_hold_reset_mid_pulse``  Pass, 6,863, 20 s            Pass, 6,857, 16 s
``top_hold_group_limit``      Pass, 73,702, 51 s           Pass, 73,710, 53 s
============================  ===========================  ===========================

All 30 lines passed on that RTL (commit ``e32134a``), and the 28 lines
other than ``top_hold_copy_swap`` also before it, on the RTL that rewrote
every tap every 4 clocks (commit ``639ead6``), with every output clock
bit-exact with the bit-true model. The 28 lines took 740 seconds of
processor time with the hold (338 in W and 403 in M) and 831 seconds before
it, on a machine shared with other jobs, so the two totals do not measure
the hold. The quiet time of ``top_hold_group_limit`` gives writes of a
moving set more than 65,550 clocks after its load, the condition of the
cover point ``taps_rotator_group_limit``. Section 7.2 gives the coverage of
the 17 of these lines that were run under Verilator.

3.12 Runs of the accuracy lines
-------------------------------

The full-range lines of sections 3.7 and 3.8 and the eight lines of
``top_rms_error_200_w`` were run on commit ``e32134a``, which adds the hold
of a still set, each by a call of the runner of its own
(``dv/run_tests.py --sim simulator --jobs 1 --only LINE``). Three lines ran
at a time, under ``nice`` on cores 2 to 7 only, beside the CI measurement
on cores 0 and 1 and other jobs, at a load average of about 9 to 12 on 8
cores. Every line passed. Wall and CPU times are from ``usage.tsv`` of
the runner, and the clocks from the last line of each log. The following
table gives each line.

====================================  =======  ========  =======  ======  =========  ===========
Line                                  RTL      Result    Wall     CPU     Clocks     Clocks per
                                                         (s)      (s)                CPU second
====================================  =======  ========  =======  ======  =========  ===========
``top_full_scenes_w_0``               e32134a  Pass         211     196    793,394        4,042
``top_full_scenes_w_1``               e32134a  Pass         266     250    929,908        3,720
``top_full_scenes_w_2``               e32134a  Pass         193     149    594,149        3,996
``top_full_scenes_w_3``               e32134a  Pass         260     173    611,721        3,532
``top_full_scenes_w_4``               e32134a  Pass         175     137    658,996        4,814
``top_full_scenes_w_5``               e32134a  Pass         102     100    560,152        5,574
``top_full_scenes_w_6``               e32134a  Pass         121     116    578,798        5,007
``top_full_scenes_w_7``               e32134a  Pass         138     124    529,277        4,282
``top_full_scenes_m_0``               e32134a  Pass         287     270    831,573        3,080
``top_full_scenes_m_1``               e32134a  Pass         275     236    833,315        3,532
``top_full_scenes_m_2``               e32134a  Pass         192     182    674,540        3,708
``top_full_scenes_m_3``               e32134a  Pass         163     156    609,645        3,903
``top_full_scenes_m_4``               e32134a  Pass         253     197    627,579        3,182
``top_full_scenes_m_5``               e32134a  Pass         252     200    664,194        3,326
``top_full_scenes_m_6``               e32134a  Pass         218     189    662,219        3,508
``top_full_scenes_m_7``               e32134a  Pass         274     206    650,434        3,154
``top_rms_error_200_w_0``             e32134a  Pass          89      86    321,978        3,727
``top_rms_error_200_w_1``             e32134a  Pass          74      66    323,997        4,879
``top_rms_error_200_w_2``             e32134a  Pass          74      68    320,447        4,678
``top_rms_error_200_w_3``             e32134a  Pass          74      70    318,714        4,579
``top_rms_error_200_w_4``             e32134a  Pass          82      79    321,448        4,090
``top_rms_error_200_w_5``             e32134a  Pass          78      76    318,813        4,189
``top_rms_error_200_w_6``             e32134a  Pass          77      75    321,166        4,288
``top_rms_error_200_w_7``             e32134a  Pass          76      73    320,127        4,409
``top_full_doppler_w_0``              e32134a  Pass         233     214    805,542        3,771
``top_full_doppler_w_1``              e32134a  Pass         239     221    854,044        3,863
``top_full_doppler_w_2``              e32134a  Pass         182     164    576,054        3,504
``top_full_doppler_w_3``              e32134a  Pass         188     153    594,237        3,892
``top_full_doppler_w_4``              e32134a  Pass         174     137    532,031        3,892
``top_full_doppler_w_5``              e32134a  Pass         366     265    606,965        2,291
``top_full_doppler_w_6``              e32134a  Pass         218     152    593,846        3,894
``top_full_doppler_w_7``              e32134a  Pass         227     161    650,264        4,046
``top_full_doppler_m_0``              e32134a  Pass         317     296    903,664        3,050
``top_full_doppler_m_1``              e32134a  Pass         279     262    778,227        2,975
``top_full_doppler_m_2``              e32134a  Pass         216     202    635,206        3,137
``top_full_doppler_m_3``              e32134a  Pass         253     244    662,370        2,711
``top_full_doppler_m_4``              e32134a  Pass         202     196    540,364        2,761
``top_full_doppler_m_5``              e32134a  Pass         224     218    624,334        2,869
``top_full_doppler_m_6``              e32134a  Pass         244     235    629,237        2,673
``top_full_doppler_m_7``              e32134a  Pass         229     221    592,513        2,685
``top_full_doppler_wide_w``           e32134a  Pass          71      70    245,783        3,531
``top_full_doppler_wide_m``           e32134a  Pass          89      83    234,339        2,827
====================================  =======  ========  =======  ======  =========  ===========

The 42 lines took 6,967 s of CPU time. Over each kind of line, the release
lines ran at 4,220 (W) and 3,400 (M) clocks per CPU second and the 200-scene
W lines at 4,330. The shift-0 lines with intra-pulse Doppler, whose
rotators work in every clock, ran at 3,550 (W) and 2,860 (M). The two kinds of line differ in
more than the rotators, so this ratio is not the gain of the hold. The CPU
time of a line varies with the load beside it, as in section 8.5.
``top_full_doppler_w_5`` took 265 s here against 137 s for
``top_full_doppler_w_4``, which simulates nearly as many clocks, and in an
earlier run on commit ``639ead6`` at a load average of 8 to 32 they took
332 s and 277 s. Timed alone on release 1.0, the release lines ran at
7,100 (W) and 6,700 (M) clocks per second.

The lines of ``make accuracy`` other than the feature-off full-range lines
of section 3.7 ran again on the RTL of version 1.2 (commit
``6733736``), with the two wide lines and ``top_rms_error_200_w_0``. They
ran with two jobs in five calls of the runner, one after the other
(``dv/run_tests.py --sim simulator --jobs 2 --only ...``): the eighteen
Doppler lines, lines 1 to 7 of ``top_rms_error_200_w``, the port phase-error
and moving-target tests, ``top_doppler_long_targets_*``, and line 0.
Synthesis, layouts and other simulations ran beside them at a load average
of about 13 to 22 on 8 cores. ``top_full_doppler_w_5`` and both
``top_doppler_long_targets`` lines failed as listed (Known issues, item 17),
and every other line passed. The port phase-error and moving-target tests
compare the output with the double-precision model only. Every other line
compared every output clock of its run with the bit-true model and found no
difference. The following table gives each line.

====================================  ========  =======  ======  =========  ===========
Line                                  Result    Wall     CPU     Clocks     Clocks per
                                                (s)      (s)                CPU second
====================================  ========  =======  ======  =========  ===========
``top_full_doppler_w_0``              Pass        545     339    849,792        2,507
``top_full_doppler_w_1``              Pass        618     380    886,016        2,329
``top_full_doppler_w_2``              Pass        384     236    616,713        2,610
``top_full_doppler_w_3``              Pass        353     226    614,917        2,727
``top_full_doppler_w_4``              Pass        341     220    543,076        2,471
``top_full_doppler_w_5``              Known       394     267    660,307        2,474
``top_full_doppler_w_6``              Pass        344     261    611,865        2,348
``top_full_doppler_w_7``              Pass        329     256    676,614        2,640
``top_full_doppler_m_0``              Pass        911     552    950,880        1,723
``top_full_doppler_m_1``              Pass        822     471    795,430        1,690
``top_full_doppler_m_2``              Pass        492     367    686,007        1,868
``top_full_doppler_m_3``              Pass        564     407    712,220        1,749
``top_full_doppler_m_4``              Pass        410     306    569,900        1,865
``top_full_doppler_m_5``              Pass        460     367    688,415        1,877
``top_full_doppler_m_6``              Pass        512     388    698,115        1,799
``top_full_doppler_m_7``              Pass        543     363    657,330        1,810
``top_full_doppler_wide_w``           Pass        116      86    244,082        2,838
``top_full_doppler_wide_m``           Pass        171     109    233,475        2,150
``top_rms_error_200_w_0``             Pass        111     110    321,978        2,935
``top_rms_error_200_w_1``             Pass        158     111    323,997        2,922
``top_rms_error_200_w_2``             Pass        148     106    320,447        3,009
``top_rms_error_200_w_3``             Pass        159     119    318,714        2,669
``top_rms_error_200_w_4``             Pass        162     122    321,448        2,646
``top_rms_error_200_w_5``             Pass        144     107    318,813        2,974
``top_rms_error_200_w_6``             Pass        144     107    321,166        2,996
``top_rms_error_200_w_7``             Pass        103     102    320,127        3,142
``top_phase_error_w``                 Pass        396     254    678,212        2,670
``top_phase_error_m``                 Pass        450     288    611,849        2,127
``top_moving_targets_w``              Pass        172     137    503,601        3,676
``top_moving_targets_2_w``            Pass        162     137    503,605        3,679
``top_moving_targets_m``              Pass        280     202    503,659        2,488
``top_moving_targets_2_m``            Pass        290     201    503,653        2,507
``top_doppler_long_targets_w``        Known        34      28     83,336        2,955
``top_doppler_long_targets_m``        Known        39      34     83,394        2,475
====================================  ========  =======  ======  =========  ===========

The 34 lines took 7,765 s of CPU time. The eight 200-scene lines simulated
the same clocks as on commit ``e32134a`` in the table above and took 1.5
times their CPU time there, on a machine more heavily loaded than then. The
sixteen Doppler lines of shift 0 simulated in total the clocks of their run
on commit ``9b8257e`` (section 3.8).

The port phase-error test measures the carrier phase at the ports for
contributions at 10 GHz up to 6.4 km, and the moving-target tests check
every target in range and Doppler with ``dv/tests/range_doppler.py`` and
take the RMS error over the RMS signal against the double-precision model.
The following table gives their results on the same run.

========================================  ====================  ====================  ========
Quantity                                  W                     M                     Target
========================================  ====================  ====================  ========
Phase error test, contributions           60 in 10 scenes       240 in 10 scenes      --
Phase error test, carrier phase RMS       0.0133°               0.0135°               0.05°
Phase error test, carrier phase worst     0.033°                0.034°                --
Moving targets, within c/2B and one bin   16 of 16 targets      64 of 64 target       all
                                                                channels
Moving targets, RMS error over RMS        0.044 %, 0.048 %      0.040 %, 0.042 %      --
signal (first and second test)
========================================  ====================  ====================  ========

The carrier phase figures equal those of version 1.1 (commit ``e32134a``),
and every target lies within c/2B in range and one Doppler bin, as on that
commit.

3.13 Long gates with intra-pulse Doppler
----------------------------------------

These tests play gates of 32,000 clocks, beyond most gates of the
full-range draw, with fast targets whose fractions cross an integer within
the pulse, and measure the block against the echo model of section 3.8. Each
runs in both builds (``_w`` and ``_m``) at a carrier of 10 GHz.

The following table gives the tests.

================================  ==============================================================
Test                              Stimulus and check
================================  ==============================================================
``top_doppler_echo_numpy``        The double-precision model alone. One target receding at
                                  425 m/s with a fraction of 0.85 (W) or 0.97 (M) at the gate
                                  start, under a linear chirp over 0.6 of the sample rate that
                                  fills a gate of 32,000 clocks, so its integer delay steps once
                                  within the pulse. ``echo_double`` is written out with its input
                                  and the positions and velocities of the scene, and
                                  ``doppler_echo.py`` rebuilds the echo with NumPy from the
                                  motion alone: the transmit instant t of each output sample n
                                  from n = t + P(t), the input at t by ``np.interp``, and the
                                  carrier phase of the range at t. Every sample must agree
                                  within 10^-7 of the peak. The integer delay must step within
                                  the pulse, and an echo with the integer delay of the gate
                                  start kept and the fraction extrapolated must differ by at
                                  least 10^-3 of the peak, so that the check tells them apart
``top_doppler_long``              PRI of 38,400 clocks, a gate of 32,000 clocks and two pulses
                                  of the chirp above. Four point targets on the line of sight
                                  at −425, +425, +300 and −200 m/s are spread over the window,
                                  and three of them cross an integer within the first pulse
                                  (drift 0.363, 0.256 and 0.171 sample in W and a quarter of
                                  that in M). Every output clock is compared bit for bit with
                                  the bit-true model. The NRMSE of each pulse against the
                                  double-precision model and the carrier phase per
                                  contribution and sample are printed
``top_doppler_long_targets``      The same run, which fails when the NRMSE of a pulse exceeds
                                  0.25 % or the phase exceeds 0.05° RMS. It runs under ``make
                                  accuracy`` and is listed as known (Known issues)
================================  ==============================================================

The phase of ``top_doppler_long`` is taken for every kept contribution and
transmit sample m of the gate from the coefficients W0 + W1 that its tap
plays at sample m + d, whose only member it is, against a·e^(−j2πβt) of the
double model at the transmit instant t of the same output sample. Each
channel counts where the played sum is at least 1,024 LSB.

The following table gives the figures of one run of the four tests of each
build in the simulator (``dv/run_tests.py --sim simulator --jobs 2``) on the
RTL of commit ``9b8257e``, with the delay at the middle of the gate. Every
output clock was bit-exact with the bit-true model.

========================================  ====================  ====================  ========
Quantity                                  W                     M                     Target
========================================  ====================  ====================  ========
NumPy echo, largest difference            1.7·10^-10            1.7·10^-10            10^-7
Frozen integer delay, difference          0.56                  0.16                  --
Output clocks differing from bit-true     0                     0                     0
NRMSE, first pulse                        8.88 %                2.20 %                0.25 %
NRMSE, second pulse                       0.167 %               0.055 %               0.25 %
Carrier phase, RMS                        0.0312°               0.0328°               0.05°
Carrier phase, worst                      0.099°                0.091°                --
Run time of ``top_doppler_long``          24 s                  27 s                  --
========================================  ====================  ====================  ========

The first pulse misses the NRMSE target in both builds. Its fractions at
the middle of the gate lie within 0.03 sample of an integer, so each of the
three crossing targets is extrapolated by up to 0.16 sample (W) or 0.045
sample (M) at one end of the gate, which is close to the largest excursion
δ/2 that the middle reference leaves. With a chirp over 0.6 of the sample
rate that gives an error of several percent of the echo, as the bound of the
Numbers specification, section 5.4, predicts. In the second pulse the
targets have moved by one PRI, their fractions lie further inside [0, 1],
and the NRMSE is within the target. The carrier phase is within its target
in both pulses.

``top_doppler_long_targets_w`` and ``_m`` ran again on the RTL of
version 1.2 (commit ``6733736``, ``dv/run_tests.py --sim simulator --jobs 2
--only top_doppler_long_targets_w,top_doppler_long_targets_m``, as ``make
accuracy`` runs them). Every output clock was bit-exact with the bit-true
model, and the NRMSE of both pulses and the carrier phase equal those of the
table above to the digits given. Both lines fail on the NRMSE of the first
pulse and stay listed as known.

3.14 Continuous-wave mode
-------------------------

A CW run plays the continuous input through the set of each update and
switches sets at one output group, the group that carries the update's
marker (Interface specification, section 5.5). The tests of this section
(bench ``top``, case names ``cw_*``) load CW scenes, run them for tens to
hundreds of updates, and compare every output clock of both builds
bit-exactly with the bit-true model of the run (``cw_plays`` and
``run_sample_path`` with ``cw_mode`` set). The trigger model gives each
update's reference and trigger offset, the test gives the scene of each
update's bank, and a drain gives the clock in which it begins. With the
internal source the references are taken from the pulse strobes inside the
block, ``NOTICE_LEAD_CLOCKS`` + 1 clocks before each reference, and the test
checks that they are exactly ``pri`` apart. The carrier is 10 GHz, the AGC is
manual at unity unless stated, and the targets lie on one line of sight with
one scatterer and one path each.

A new scene can take effect at most at every second update of a CW run,
because its bank is freed only by the first release of the scene before
it. The tests that move every tap at every switch therefore swap scenes in
CPIs of two updates, so that every tap jumps to a distant delay at every
second switch, and every target moves at 2,500 m/s, so that every
coefficient also changes at the switches in between. At the shortest PRI a
target at the largest velocity moves less than one sample per update, so
delays far apart can only come from a swap.

The following table gives the tests. Each runs in both builds, with the
suffix ``_w`` or ``_m``.

===============================  ==================================================  ==============================================
Test                             Stimulus                                            Checks
===============================  ==================================================  ==============================================
``top_cw_still``                 Two still echoes, D = 600, under a chirp of 2,000   Every output clock against the model and
                                 samples, 200 updates on triggers jittered by up     against a delayed copy of the input made
                                 to 2 clocks                                         from the first set alone, which the model
                                                                                     must match as well; every set equal, no log
                                                                                     entry, no set fault
``top_cw_taps_move``             18 scenes of 32 taps, from d = 0, up to the         Every set with 32 slots and different from
                                 largest d, and packed into one window word per      the one before; every output clock; no set
                                 copy, in turn, swapped every CPI of two updates     fault
``top_cw_notice``                12 scenes at the least notice, ``gate_delay`` 0     As ``top_cw_taps_move``, and a trigger-
                                 and D = ``CW_NOTICE_MIN_CLOCKS`` (27) with the      sourced scene one clock short of the least
                                 trigger source, then both at 0 with the internal    notice refused with RANGE
                                 source; every tap of every copy moves to group
                                 delays 1,000 + 16k whose first words lie in one
                                 bank, and the next scene uses the other bank
``top_cw_trigger``               A glitch, an early and a missing trigger in the     Every output clock up to idle, with the gate
                                 second CPI, then no triggers until lock is lost     closed at the strobe of the lost window;
                                                                                     log, trigger counters, a broken record,
                                                                                     ``STATUS.LOCK_LOST``
``top_cw_internal``              Internal source, 40 updates, trigger input          Updates ``pri`` apart, every output clock,
                                 toggling at random with glitches and long pulses    an empty log, trigger counters at 0
``top_cw_swap``                  A swap with the same D, then a scene with another   Reasons STEP, MODE, RANGE and CRC, the
                                 D, a pulsed scene, a CW scene with                  active scene kept, the log, every output
                                 ``CTRL.CLUTTER_ENABLE`` set and a bad CRC, each in  clock with the swap at its CPI boundary
                                 mid-CPI
``top_cw_drain``                 A disable in mid-update and, after a reset, a loss  Every output clock up to idle with the gate
                                 of lock, each followed by a pulsed scene, with an   closed at the stop reference, zero output
                                 ``arm_window`` of 50,000                            once the window has drained, ``STATUS.IDLE``
                                                                                     after the disable at its clock of the
                                                                                     Interface specification, section 5.5, a
                                                                                     broken record, the pulsed scene accepted
                                                                                     at once and its pulses compared with the
                                                                                     model
``top_cw_idle_arm``              The same trigger-sourced scene at ``arm_window``    ``STATUS.IDLE`` at its clock of the Interface
                                 0, 1, 32,768 and 65,535, each disabled a third      specification, section 5.5, the same after
                                 into its update, enabled again and drained by a     the gate close for every ``arm_window`` and
                                 loss of lock at a missing limit of 1, with          D + 2,122 clocks after it;
                                 ``gate_delay`` 0 and D = 27, then 3,760 and         every output clock up to idle; the pulsed
                                 D = 1,000; then a pulsed scene                      scene against the model
``top_cw_lock_arm_window``       A trigger-sourced run with ``arm_window`` at 0 and  The first update after the loss within
                                 then at 60,000, six updates, no trigger until lock  15,000 clocks, seen from ``STATUS.LOCK_LOST``
                                 is lost, then triggers again 1,000 clocks after
                                 the loss
``top_cw_internal_disable``      Internal source, a disable right after the enable,  No strobe and zero output in the first run,
                                 then a new enable and a disable 58 clocks after     and every output clock of the second up to
                                 the strobe of the fourth update, before its         idle, with that update played for a whole
                                 reference                                           PRI
``top_cw_agc``                   Automatic AGC, CPIs of four updates, input level    Every output clock, with the gain of each
                                 stepping every CPI                                  CPI-first marker; the gain changes at CPI
                                                                                     boundaries only, and at least three times
``top_cw_reset``                 Reset in mid-update, a write and a read in the      Both accepted in the first clock, quiet
                                 first clock after it, then a reload and 9 updates   output, every output clock of the second run
``top_cw_doppler``               Four targets at 400, 250, −150 and −400 m/s with    Every output clock; per echo phase and
                                 intra-pulse Doppler, one impulse every 257 (W) or   NRMSE against the double model, below
                                 67 (M) samples, 200 updates
``top_cw_offset``                Two targets at ±425 m/s with intra-pulse Doppler,   As ``top_cw_doppler``, and the offset of
                                 accepted triggers at both edges of an accept        every update as the stimulus sets it
                                 window of −384 to +16 clocks, 24 updates
``top_cw_fmcw``                  Four targets from 40 to 350 m/s, a sawtooth chirp   ``tests/cw_fmcw.py``, below
                                 of one update locked to the triggers, 32 chirps
``top_latency_cw``               One still echo at d = 0 and D = 0, one impulse in   First echo exactly Λ clocks after its input
                                 the middle of an update                             and at most 80 clocks
``top_update_time_cw``           2,048 moving contributions with intra-pulse         Every set within 2,600 clocks of its update
                                 Doppler, 10 updates                                 strobe, no set fault
``top_cw_coef_saturation``       Two receding targets a quarter turn apart in one    ``coef_saturations`` of every record against
                                 slot, whose coefficient clamps near both ends of    the bit-true model, and every output clock
                                 each update, one update per CPI, 12 updates. The
                                 ``_late`` lines add every second trigger 8 clocks
                                 late, with a delay below 16 samples
``top_cw_sat_end``               Two receding scatterers in one slot whose           ``coef_saturations`` of every record and
                                 coefficient clamps only late in the last update of  ``COEF_SAT`` against the bit-true model, and
                                 a run, one update per CPI, in four parts: ended by  every output clock
                                 a disable and by a loss of lock, and followed by a
                                 swap whose first update comes 3,000 clocks after
                                 the old PRI
``top_cw_dc_write``              Internal source, an offset of 1,050 to 3,400 LSB    Every output clock against the model with the
                                 on every lane with DC tracking at shift 8,          estimate held to the gate close, three pulses
                                 ``DC_CFG`` written to shift 5 and ``DC_ENABLE``     of the pulsed scene, the mean of the corrected
                                 cleared in the third update and set again in the    input in the gates within 250 LSB, the
                                 fourth, a disable in the sixth, then a pulsed       records and the log
                                 scene with tracking on
``top_cw_dc_open``               Internal source, DC tracking at shift 4, four runs  Every output clock against the model, and
                                 of one update from reset, each with a clear of      against the model with the clear a clock
                                 ``DC_ENABLE`` that lands 26, 27, 28 or 29 clocks    earlier and later, which must differ where
                                 after the first gated input clock g0                the rule tells those clocks apart
===============================  ==================================================  ==============================================

The Doppler and offset tests drive an impulse on every channel at a fixed
spacing and place each target's delay a quarter of that spacing from the
next, so the echo of every contribution to every impulse stands alone in
the output. Each echo is a run of nonzero samples of the double model. The
test sums it, with one sample either side, in the output and in the model,
and takes the phase of their ratio as the carrier phase error of that
contribution at that transmit sample. The sums do not depend on which
integer delay either side chose, so a fraction that crosses 0 or 1 inside an
update is measured like any other. The limits are the mission targets, an
NRMSE of at most 0.25 % over all echo samples and at most 0.05 degrees RMS
of phase error per contribution, and at most 0.25 degrees for any one echo,
which covers the hold of an old coefficient before the switch (under 0.2
degrees at 28 kHz) and the output rounding. Echoes within 16 clocks of a
switch are also reported apart, and at least one must exist.

``tests/cw_fmcw.py`` dechirps each chirp of the captured frame, skipping the
samples that still hold the previous chirp's echo, and finds each target
near the beat frequency that its range and velocity give, with the
range-Doppler coupling of the chirp. A target passes when its range is
within c/2B, its Doppler frequency across the 32 chirps within one bin, and
its peak at least 12 dB above the median of the spectrum. The script was
checked on an echo built in NumPy from the same description, where every
target passed in both builds.

The following table gives one run of the 28 lines in the simulator
(``dv/run_tests.py --sim simulator --jobs 2``), on the RTL of commit
``3aadcd8``. The drain lines were run again on the same RTL after their
record check was moved past the idle count of the status unit. The notice,
internal-source, Doppler and offset lines were run again on the RTL of
commit ``03c9a9d``, which holds the status unit's fix of its set headers and
the rotator's signed local time, with the bit-true model measured beside the
ports, and the table gives that run for them. CPU times are those of the
runner's ``usage.tsv``. The Doppler and offset lines were run a last time
on the RTL of version 1.2 with the model's segment count of section 3.14
fixed, where the M lines passed and the W lines failed only on the NRMSE
target.

========================  ========  ========  ===========  ===========
Test                      W         M         W time (s)   M time (s)
========================  ========  ========  ===========  ===========
``top_cw_still``          Pass      Pass      250 CPU      306 CPU
``top_cw_taps_move``      Pass      Pass      47 CPU       55 CPU
``top_cw_notice``         Pass      Pass      50 CPU       60 CPU
``top_cw_trigger``        Pass      Pass      33 CPU       42 CPU
``top_cw_internal``       Pass      Pass      40 CPU       52 CPU
``top_cw_swap``           Pass      Pass      32 CPU       35 CPU
``top_cw_drain``          Pass      Pass      52 CPU       57 CPU
``top_cw_agc``            Pass      Pass      29 CPU       34 CPU
``top_cw_reset``          Pass      Pass      22 CPU       22 CPU
``top_cw_fmcw``           Pass      Pass      45 CPU       47 CPU
``top_cw_doppler``        Known     Pass      211 CPU      341 CPU
``top_cw_offset``         Known     Pass      25 CPU       41 CPU
``top_update_time_cw``    Pass      Pass      15 CPU       20 CPU
``top_latency_cw``        Pass      Pass      4 CPU        6 CPU
========================  ========  ========  ===========  ===========

Every still set switched bit-exactly at every marker, with no sample lost,
repeated or changed, in both builds. The update time was at most 1,154
clocks from the update strobe in both builds against 2,600
(``top_update_time_cw``), and the latency 72 clocks, equal to Λ, against 80
(``top_latency_cw``). In ``top_cw_fmcw`` every target fell within c/2B in
range (0.39 m in W, 0.78 m in M) and one bin of 3,125 Hz in Doppler.

On the final RTL of version 1.2 every CW line is bit-exact with the
bit-true model in every output clock. Earlier runs found three faults, each
fixed before it: the status unit held one set header where the internal
source can finish two ahead of their gate commands, the rotator clamped the
CW local time at zero, and the bit-true model counted the CW segments from
the tap bank's group count instead of the set's own marker. The bit-true
model against the double model gives the figures of the following table. The
ports give the same NRMSE, so the W lines fail on it and are listed as
known (Known issues, item 29).

=============================  ===================  ============================
Line                           NRMSE                Phase error per contribution
=============================  ===================  ============================
``top_cw_doppler_w``           0.30 %               0.018° to 0.032° RMS
``top_cw_doppler_m``           0.065 %              0.017° to 0.034° RMS
``top_cw_offset_w``            0.38 %               0.031° to 0.033° RMS
``top_cw_offset_m``            0.059 %              0.021° to 0.030° RMS
=============================  ===================  ============================

``top_cw_still`` and ``top_cw_doppler`` run 200 updates and take four to
five minutes of CPU time each, above the minute that the other lines keep to.

``top_cw_lock_arm_window`` failed in both builds on the RTL of version 1.2.
With ``arm_window`` at 0 the first update came 4,854 clocks after the loss
of lock, and at 60,000 it came 62,456 clocks after it in W and 62,455 in M,
because the drain counted ``arm_window`` in its tag wait. On f7134f8, where
a CW bank no longer counts it, both lines pass. The first update comes 4,854
clocks after the loss at an ``arm_window`` of 0, and 4,856 (W) and 4,859 (M)
clocks after it at 60,000, in 21 and 25 s of CPU time.
``top_cw_internal_disable`` passed in both builds on the same RTL,
with the first run idle 152 clocks after its enable and the second idle
6,120 clocks after its disable, in 4.0 and 4.6 s of CPU time.

``top_cw_dc_write`` gives the tracker some 3,000 clocks to settle before the
enable, so the run holds an estimate close to the offset. The model takes
each write from the first clock of its ``bvalid`` and applies the rule of
the Interface specification, section 5.6 (``dc_track``), and ``model_check``
works the rule by hand on a constant input. The test also checks that its
stimulus shows both halves of the rule: the model with the writes taken at
once differs from the expected output of the run, and the model that keeps
shift 8 after the run differs from the expected pulsed output. On the RTL
of commit ``62086ea``, before the DC hold, both lines fail. The output matches the model up to the shift write, and from
there 14,714 (W) and 14,765 (M) output clocks of the run differ, every one
equal to the model with the writes taken at once, in which the mean of the
corrected input over one update reaches 8,146 (W) and 8,163 (M) LSB against
at most 81 and 83 in the expected run. The pulsed scene after the run is
bit-exact, with the mean of the corrected input at most 84 (W) and 103 (M)
LSB in its gates. Each line takes about 18 s of CPU time.

``top_cw_dc_open`` raises both valids of the clear two clocks before its
landing and checks that it lands there. A clear that lands in clock g0 +
26, g0 + 27 or g0 + 28 removes the estimate from group g0, from group g0 + 1
or from every group from g0 + 2 on, and one in clock g0 + 29 waits for the
end of the run (Interface specification, section 5.6). In the model the
landings 26 and 27, and 27 and 28, differ in the 4 output clocks that echo
one group, and 28 and 29 in over 4,100. On the RTL of
commit ``62086ea`` the landings 26 to 28 are bit-exact in both builds, and
the landing 29 fails in 4,138 (W) and 4,188 (M) output clocks of its run,
each equal to the model with the clear taken at once. Each line takes about
20 s of CPU time.
On the RTL of commit ``bf857f8``, whose ingress holds the settings through
the run, ``top_cw_dc_write`` and ``top_cw_dc_open`` pass in both builds,
every output clock bit-exact, together with ``top_cw_swap_drain_late``,
``top_cw_swap_drain``, ``top_cw_drain`` and ``top_dc_offset``, and all
four DC lines are listed as passing.

``top_cw_idle_arm`` reads ``STATUS`` every other clock from the drain on,
and the reads for one ``arm_window`` fall on the other clock parity from
those for the next, so rises of one placement that are equal meet in
exactly one clock. The gate close c and the clock of the rise follow the
Interface specification, section 5.5, and the rise is due at c + D +
2,122 whatever the input. After the loss of lock the
host clears ``ENABLE`` as soon as it reads ``STATUS.LOCK_LOST``, long
before the drain ends, so ``STATUS.IDLE`` rises when the drain ends, in the
clock given for a disable. The two placements pair ``gate_delay`` 0 with
the least notice (D = 27) and the largest gate delay at the shortest PRI
(3,760) with D = 1,000, rather than crossing them, to keep the line short.

On the RTL before the timing unit stopped counting ``arm_window`` for a CW
bank (commit ``66b806f``), the rise came at c + D + 2,118 at an
``arm_window`` of 0 and 1, after both drains and at both placements, and 37
or 38 clocks past ``arm_window`` at 32,768 and 65,535. Both lines failed
there, in 102 s (W) and 120 s (M) of CPU time, most of it spent waiting for
the late rises. On commit ``68d065b``, which holds the fix, both lines pass
in 32 s (W) and 37 s (M) of CPU time, with every rise at c + D + 2,118
(2,145 and 3,118 clocks after the gate close). In every run of both RTLs
the output was bit-exact with the bit-true model up to idle, and the pulsed
scene after the last drain played as the model expects. ``top_cw_drain``
passed in both builds on both RTLs.

``top_cw_sat_end`` (case ``cw_sat_end``) checks the rotated saturation
count of a CW update that ends without a next load within the wait of the
rotator. Its slot holds two scatterers that recede at 2,000 m/s in W, and in
M at 2,900 m/s from a platform that moves the other way at 2,900 m/s, so the
delay drifts by about 0.2 (W) and 0.15 (M) sample over an update of 3,840
clocks. The two scatterers lie a whole number of half wavelengths apart (one
in W and four in M, 0.154 sample in both), so they stay in phase, and each
has a coefficient of 0.57 of full scale. The leading one is placed so that
its fraction reaches 0.99 at the end of the played samples of the second
and last saturating update. Neither scatterer crosses an integer delay
inside the played length, so that set is not keyed one sample on (Amplitude
unit specification, section 4.11). The summed W1 passes full scale once the
leading fraction has passed about 0.95, and it then clamps at the phases
near an axis late in the update and in every segment played after it. In
the sets computed after the last update the leading scatterer is keyed one
sample on and the trailing one is not, so the two fall into separate slots
of half the level.

The carrier is raised in steps of a sixteenth of a turn of two-way phase at
the target's range, which leaves the delay. The test plans every step with
the bit-true model and takes the one that puts the most rotated saturations
into the groups where the two counts part, among the steps whose sets never
clamp in the grouper, the sets flushed by the drain included. A part whose
chosen step plans no such saturation fails as a stimulus fault. With no set
clamped in the grouper, ``COEF_SAT`` counts one event per update with a
rotated saturation. Each part starts from reset, and the following table
gives them.

========================  ====================================================  ================================
Part                      Stimulus                                              Groups where the counts part
========================  ====================================================  ================================
Disable                   Tap 100 groups deep, disable a third of the way into  The 98 groups after the PRI,
                          the second update                                     whose transmit samples lie
                                                                                inside it
Loss of lock              Tap at delay 1, ``missing_limit`` 1, no trigger for   The 18 groups from the end of
                          a third update                                        the PRI to the gate close
Swap to a longer PRI      Tap 100 groups deep, a still scene of PRI 6,840       From the end of the first PRI
                          pending at the CPI boundary, a disable in its first   of transmit samples to the
                          update                                                switch
Swap to a larger          Tap at delay 1, a still scene with ``gate_delay``     As for the longer PRI
``gate_delay``            3,032 against 32 and the same PRI
========================  ====================================================  ================================

The following table gives the run of both lines in the simulator
(``dv/run_tests.py --sim simulator --jobs 1``) on the RTL of commit
``6cad435``. Each entry is the record's ``coef_saturations`` of the last
saturating update, which equals the model's in every part, with the rotated
saturations planned in the groups where the counts part in parentheses.
Every output clock was bit-exact, no set clamped in the grouper, and
``COEF_SAT`` was 1 in every part, as in the model. Both lines pass.

======================  =========  ============  ===========  =================  ========
Line                    Disable    Loss of lock  Longer PRI   Larger gate delay  CPU time
======================  =========  ============  ===========  =================  ========
``top_cw_sat_end_w``    21 (21)    46 (6)        469 (74)     492 (70)           46 s
``top_cw_sat_end_m``    232 (72)   228 (24)      1,788 (192)  1,824 (188)        50 s
======================  =========  ============  ===========  =================  ========

Up to version 1.2 the test placed a single target with a coefficient of
0.9997 of full scale, whose fraction was 0.97 at the middle of the last
update. Once the delay is taken at local time 0, that placement keys the M
set one sample on, because its crossing comes before the first step
instant. Its W0 then lies above full scale, so it clamps early in the
update, and with the tap 100 groups deep it clamps in the grouper too. The
search then planned no rotated saturation in the groups where the counts
part in any M part. The two runs below used that placement.

On the RTL of commit ``bdf4e9c`` both lines were run in the simulator
(``dv/run_tests.py --sim simulator --jobs 2``), with the results of the
following table. Each entry is the record's ``coef_saturations`` of the last
saturating update, with the model's in parentheses. Every output clock was
bit-exact and ``COEF_SAT`` equal to the model's in every part, and every
record count seen equals the count of the segments whose middle lies inside
one PRI of transmit samples (Tap Bank specification, section 11.5), which
the test prints beside it. Both lines were then listed as known.

======================  =========  ============  ===========  =================  ========
Line                    Disable    Loss of lock  Longer PRI   Larger gate delay  CPU time
======================  =========  ============  ===========  =================  ========
``top_cw_sat_end_w``    111 (86)   92 (97)       86 (565)     88 (590)           18 s
``top_cw_sat_end_m``    296 (208)  240 (260)     248 (1,840)  232 (1,828)        21 s
======================  =========  ============  ===========  =================  ========

Once a CW set counted every segment up to its next load or, for the last
update of a run, up to the bound of its gate close (Tap Bank specification,
section 12.7), both lines were run again in the same way. The loss of lock
and both swaps then match the model in both builds. The disable still
differs by the segments that play the echo of the last samples before the
gate close through the tap 100 samples (W) or 400 samples (M) deep. The
rotator counts them, because the transmit sample at their middle was gated,
as in a pulsed scene, and the model leaves them out because they begin
after the gate close. Every output clock was bit-exact and ``COEF_SAT``
equal to the model's in every part. Both lines stayed known. The following
table gives the counts in the same form.

======================  =========  ============  =============  =================
Line                    Disable    Loss of lock  Longer PRI     Larger gate delay
======================  =========  ============  =============  =================
``top_cw_sat_end_w``    111 (86)   97 (97)       565 (565)      590 (590)
``top_cw_sat_end_m``    296 (208)  260 (260)     1,840 (1,840)  1,828 (1,828)
======================  =========  ============  =============  =================

3.15 Change of update source at a CW swap
-----------------------------------------

A swap between two CW scenes may change the update source. The new scene's
first window, or its first internal strobe, is placed from the reference of
the old scene's last update (Timing unit specification, section 9.3).
``top_cw_source_swap`` (case ``cw_source_swap``, both builds) runs three
scenes of the same D, each for two CPIs of 8 updates, with the stimulus of
the following table.

=====  ================  ==========  ================  ==================================================
Scene  Source            PRI         Accept window     Stimulus
=====  ================  ==========  ================  ==================================================
A      Trigger           3,840       −64 to +16        First trigger 135,000 clocks after the enable,
                                                       triggers at both window edges and in between, no
                                                       trigger for the last update, so the flywheel
                                                       issues it
B      Internal          4,224       Not used          A glitch and a long trigger pulse between every
                                                       two strobes, which nothing logs or counts
C      Trigger           3,968       −128 to +12       A trigger 1,000 clocks after the last internal
                                                       reference (EARLY), no trigger in the first window,
                                                       so the flywheel issues the first update, then the
                                                       second update 125 clocks early and triggers at
                                                       both window edges
=====  ================  ==========  ================  ==================================================

Every scene holds the same four targets at 250, 100, −150 and −250 m/s with
intra-pulse Doppler on, under one impulse every 257 (W) or 67 (M) samples
as in ``top_cw_doppler``. B is rung after the first update of A's second
CPI and C after that of B's second CPI, so each is pending before the strobe
that starts the next CPI. The first trigger comes after the flywheel's
17-bit clock count has saturated, which no other test reaches.

The trigger model (``decide_trigger_scenes``) decides the run with the
fields of each update's own scene. The test checks that its references and
offsets are those of the stimulus, and that every pulse strobe inside the
block lies where that reference gives it: 10 clocks after a trigger,
``late`` + 10 clocks after a flywheel reference and
``NOTICE_LEAD_CLOCKS`` + 1 clocks before an internal one. It then checks
every output clock against the bit-true model, the markers, a log of exactly
the MISSING of updates 15 and 32 and the EARLY before update 32, the trigger
counters, the status record of every closed CPI with its own scene, no run of
zero output clocks as long as the impulse period from the first switch on,
the NRMSE and per-contribution phase against the double model as in
section 3.14, and the update time of every set from its strobe. The targets
move at up to 250 m/s, below those of ``top_cw_doppler``, because a W run at
400 m/s misses the NRMSE target on the fraction crossings of Known issues,
item 29, which this test does not set out to measure.

The following table gives the run of both lines in the simulator
(``dv/run_tests.py --sim simulator --jobs 2``) on the RTL of commit ``6733736``.
Both passed, with every strobe in place and every output clock bit-exact.

========================  =========  ============================  ===========  ========
Line                      NRMSE      Phase error per contribution  Update time  CPU time
========================  =========  ============================  ===========  ========
``top_cw_source_swap_w``  0.233 %    0.014° to 0.023° RMS          148 clocks   113 s
``top_cw_source_swap_m``  0.037 %    0.013° to 0.021° RMS          148 clocks   131 s
========================  =========  ============================  ===========  ========

The largest phase error of one echo was 0.064° (W) and 0.056° (M), and the
echoes within 16 clocks of a switch gave 0.018° and 0.017° RMS. The bit-true
model gives the same figures against the double model.

Two more lines swap the source next to a loss of lock and a disable, on the
same four targets and impulses. Each update of the internal source clears
the consecutive-missing count (Timing unit specification, sections 5.2 and
9.3), so a trigger-sourced scene after an internal one counts its missing
triggers from zero. The following table gives their stimulus. CPIs have 8
updates and ``missing_limit`` is 3.

==================================  ==============================================================================
Line                                Stimulus
==================================  ==============================================================================
``top_cw_source_swap_lock``         A (trigger) for two CPIs whose last two windows get no trigger, so A ends with
                                    a missing count of 2. B (internal) for two CPIs, with the trigger input
                                    toggling. C (trigger) gets no trigger in its first three windows, then a
                                    trigger 15,000 clocks after the loss of lock and three more ``pri`` apart
``top_cw_source_swap_disable``      A (trigger) for one CPI, B (internal) disabled a third of the way into its
                                    third update, enabled again once idle, one CPI of B, then C (trigger) for one
                                    CPI with accepted triggers from −128 to +12 clocks of the predicted clock
==================================  ==============================================================================

In ``top_cw_source_swap_lock`` C's first two windows give flywheel updates
with MISSING, and the third loses lock. A count carried over from A would
lose lock in C's first window instead. The test checks the strobes of every
update up to the loss of lock and of the update that locks again, every
output clock up to that update against the bit-true model with the gate
closed at the stop reference of the loss of lock, zero output once the
window has drained, and a log of exactly the MISSING of updates 14, 15, 32
and 33 and LOCK_LOST with pulse 33 and info 3. It also checks
``STATUS.LOCK_LOST``, the trigger counters, the records of CPIs 0 to 3 whole
and in their own scenes, and the record of CPI 4 broken with 2 pulses and 2
trigger faults. The run after the re-prime starts at pulse 34 of CPI 5 and
is compared clock by clock with the same model, the gate closed from the
drain until the new update and the motion of C continuing (Geometry unit
specification, section 4.2).

In ``top_cw_source_swap_disable`` the first update after the new enable is
pulse 11 of CPI 2, with its reference ``NOTICE_LEAD_CLOCKS`` + 1 clocks after
its strobe, and C's first window is placed from B's last reference. The test
checks every strobe, every output clock before and after the new enable in
the same way, the markers, an empty log, the trigger counters, and the
records of CPI 0 (A, whole), CPI 1 (B, 3 pulses, broken) and CPI 2 (B,
whole).

The following table gives the run of these lines in the simulator
(``dv/run_tests.py --sim simulator --jobs 2``) on the RTL of commit
``f16234a``. All four passed, and the run after the re-prime or the new
enable matched the model from its first update on.

==================================  ========  ========
Line                                Result    CPU time
==================================  ========  ========
``top_cw_source_swap_lock_w``       Pass      62 s
``top_cw_source_swap_lock_m``       Pass      64 s
``top_cw_source_swap_disable_w``    Pass      45 s
``top_cw_source_swap_disable_m``    Pass      43 s
==================================  ========  ========

Two further lines drain the block next to a source-changing swap. A swapping
command whose pulse is never issued before a drain passes its
``scene_first`` flag to the priming command after the flush (Timing unit
specification, section 6.2), so the restart must start the new scene from
its own positions and gain. Both lines use the same four targets and
impulses, and CPIs of 8 updates. The following table gives their stimulus.

=====================================  ===========================================================================
Line                                   Stimulus
=====================================  ===========================================================================
``top_cw_source_swap_restart``         ``missing_limit`` is 1. A (trigger) for one CPI with B (internal) pending,
                                       disabled about 50 clocks after A's last reference, while the swapping set
                                       is computed, and enabled again once idle. B plays one CPI with the trigger
                                       input toggling and C (trigger) pending. C's first window gets no trigger,
                                       so lock is lost after the swapping set has been written, and triggers
                                       come again 15,000 clocks after the decision
``top_cw_source_swap_to_internal``     ``missing_limit`` is 3. A (trigger) for 11 updates, the last one a
                                       flywheel update, disabled a third of the way into it and enabled again
                                       once idle. A plays one more CPI from the first trigger after the new
                                       enable, with B (internal) pending, and B plays 10 updates with the trigger
                                       input toggling
=====================================  ===========================================================================

In ``top_cw_source_swap_restart`` the test checks, from the probes inside the
block, that exactly one compute command lies between the last strobe of the
old scene and each drain. The first update after the new enable is pulse 8
of CPI 1 in B, and the update that locks again is pulse 16 of CPI 2 in C,
each the first of its scene in the model. The test checks every strobe,
every output clock against the bit-true model with the gates closed at the
stop references of the disable and of the loss of lock, zero output from the
drained window until the trigger that locks again, the markers,
``STATUS.LOCK_LOST``, a log of exactly LOCK_LOST with pulse 15 and info 1,
and the trigger counters. The record of CPI 0 (A, 8 pulses) is whole,
because it was closed by a disable with all its pulses, and that of CPI 1
(B, 8 pulses) is broken, because the loss of lock was reported with B's last
pulse (AGC and Status specification, section 9.3). No record of CPI 2 may be
written while it runs. When the expected output was computed with the
``scene_first`` flag cleared on either restart, the line failed at the first
echo after that restart.

In ``top_cw_source_swap_to_internal`` the first update after the new enable
is pulse 11 of CPI 2 at the first trigger, and B's first internal reference
is A's last reference plus B's ``pri``. The test checks every strobe, every
output clock before and after the new enable against the bit-true model, the
markers, a log of exactly the MISSING of update 10, the trigger counters, the
records of CPI 0 (A, whole), CPI 1 (A, 3 pulses, broken, 1 trigger fault),
CPI 2 (A, whole) and CPI 3 (B, whole), and the clocks of the records of CPIs
2 and 3.

The following table gives the run of these lines in the simulator
(``dv/run_tests.py --sim simulator --jobs 2``) on the RTL of commit
``542e843``. All four passed with every strobe in place and every output
clock bit-exact.

======================================  ========  ========
Line                                    Result    CPU time
======================================  ========  ========
``top_cw_source_swap_restart_w``        Pass      30 s
``top_cw_source_swap_restart_m``        Pass      39 s
``top_cw_source_swap_to_internal_w``    Pass      39 s
``top_cw_source_swap_to_internal_m``    Pass      52 s
======================================  ========  ========

``top_cw_swap_drain`` (case ``cw_swap_drain``, both builds) disables the
block after the swapping set has been written and before the new scene
plays. Scene O runs one CPI of two updates with scene N pending, so N's
first set is computed at the strobe of O's second update. Each scene holds a
target at 250 m/s and a still one, with intra-pulse Doppler on, and N's
echoes lie 137.5 (W) or 37.5 (M) samples further than O's, so every tap
moves at the swap. The input is random. The following table gives the two
cases, run one after the other from reset.

==============================  ==============================================================================
Case                            Stimulus
==============================  ==============================================================================
Swap to the trigger source      O internal (PRI 4,224), N trigger-sourced (PRI 3,968, accept window −128 to
                                +12). The disable comes about 200 clocks before N's first window opens, and a
                                trigger at N's predicted reference falls in the drain
Swap to the internal source     O trigger-sourced (PRI 3,968, its second trigger 20 clocks early), N internal
                                (PRI 4,224). The disable is written 16 clocks after the swapping set, and a
                                trigger at O's next predicted reference falls in the drain
==============================  ==============================================================================

In both cases the block drains to idle with N active, and is enabled again.
The priming command starts N as a new scene from its own positions, N plays
pulses 2 and 3 as CPI 1, and a disable in its second update drains the
block again. A pulsed scene is then accepted at once and plays three pulses,
numbered on from pulse 4 of CPI 2. The test checks that the swapping set was
written before the disable (from the probes inside the block), the strobes
of the four CW updates, every output clock of both runs against the bit-true
model with each gate closed at its stop reference, the markers, the
records of CPI 0 (O), CPI 1 (N) and CPI 2 (pulsed scene), each whole, not
broken and in its own scene, no other record, the pulse, trigger, fault and
``CPIS`` counters and an empty log. The trigger in each drain gives no
update and is not counted.

The following table gives the run of both lines in the simulator
(``dv/run_tests.py --sim simulator --jobs 2``) on the RTL of commit
``bdf4e9c``. Both passed.

=========================  ========  ========
Line                       Result    CPU time
=========================  ========  ========
``top_cw_swap_drain_w``    Pass      20 s
``top_cw_swap_drain_m``    Pass      23 s
=========================  ========  ========

``top_cw_swap_drain_late`` (case ``cw_swap_drain_late``, both builds) runs
the swap to the trigger source of ``top_cw_swap_drain`` with N's PRI raised
by 2,400 to 6,368 clocks, so that N's first window opens 6,240 clocks after
O's last reference. The disable comes 1,000 clocks after O's PRI of 4,224
has passed, so the gate closes ``gate_delay`` clocks after the drain begins,
in the first clock of the ``bvalid`` of the write (Interface specification,
section 5.5). The test takes that clock from the handshakes of the write,
checks that the model's gate close follows it and that a drain one clock
earlier or later changes the output, and checks the rest as
``top_cw_swap_drain`` does. The trigger at N's predicted reference falls in
the drain. Both lines passed on the RTL of commit ``62086ea``, in 19 s (W)
and 23 s (M) of CPU time.

3.16 Continuous-wave scenes over the full ranges
------------------------------------------------

The lines ``top_full_cw_w_0`` to ``top_full_cw_w_7`` and ``top_full_cw_m_0``
to ``top_full_cw_m_7`` (case ``full_cw``) run 25 random continuous-wave
scenes each, 200 per build, with ``doppler_enable`` at 1 and
``rate_bin_shift`` at 0. Their carrier and velocities are drawn from the
reference ranges that the accuracy targets apply to, as in sections 3.7 and
3.8. The lines ``top_full_cw_format_w_0`` to ``_7`` and
``top_full_cw_format_m_0`` to ``_7`` (case ``full_cw_format``) run the same
kind of scenes with the carrier and the velocities over their whole fields,
to show the accuracy of the format beyond those ranges. All 32 lines run
under ``make accuracy`` and are left out of ``make test`` and ``make
coverage``.

Each scene is loaded and enabled, runs two updates and is disabled a third of
a PRI into its second update. The next scene is loaded once the block is
idle. The first update ends at the switch to the second, and the second
plays a whole PRI up to the gate close of the drain (Interface
specification, section 5.5), so every scene has two whole updates after its
first switch and both ends of each are measured. Even scenes take their
updates from the trigger through the flywheel and odd scenes from the
internal source, 13 and 12 scenes a line. A trigger-sourced scene triggers
its first update 1,200 clocks after its update budget from the enable, and
its second one PRI later plus an offset drawn from −``early`` to +``late``.
In one trigger-sourced scene of eight the second trigger is left out, so
the flywheel issues the update.

The draw is that of sections 3.7 and 3.8, extended targets included, with
the changes of the following table. Ranges are uniform unless stated.

==============================  ===============================================================
Quantity                        Draw
==============================  ===============================================================
Mode                            ``cw_mode`` 1, ``update_internal`` 0 in even scenes and 1 in
                                odd ones, ``doppler_enable`` 1, ``rate_bin_shift`` 0
Platform and target velocity    Up to 250 m/s (platform) and 50 m/s (targets) on each axis,
                                as in section 3.7. In the format lines the whole 24-bit
                                field on each axis (±2,930 m/s), so range rates reach about
                                8,300 m/s
Carrier                         1 to 10 GHz, as in section 3.7. In the format lines
                                ``k_phase`` from 1 LSB over the whole 40-bit field, up to
                                38.4 GHz
Amplitude factors               0 to 1 (0 to 65,535) for each target and scatterer
M channel phase                 The whole 16-bit field per channel
CPI length                      1 in a quarter of the scenes, so that the second update takes a
                                new Swerling draw, and 2 to 1,024 in the others
Accept window                   ``early`` 0 to 384, ``late`` 0 to 16 clocks
Gate delay                      From the least that the notice rule allows (the larger of 0
                                and 27 − D with the trigger source, 0 with the internal one)
                                up to PRI_min − 64, uniform in the logarithm of one more than
                                the value
``gate_width``, ``arm_window``  1 to 65,535 and 0 to 65,535, uniform in the logarithm of one
                                more than the value. Neither is used in a CW scene, and both
                                are range-checked
Amplitude scale                 As in section 3.7, with every magnitude multiplied by 1 + 2h,
                                where h = \|α\|·S·(``pri`` + ``late``)/2 is the largest
                                extrapolation of a fraction within an update
==============================  ===============================================================

The following quantities are drawn over less than their field, for the
reasons given (Known issues, item 38).

==============================  ===============================================================
Quantity and draw               Reason
==============================  ===============================================================
``k_delay`` at the physical     Any other value describes no radar at the block's sample rate
value of the sample rate
``coarse_delay`` from the       A farther scene cannot reach 0.2 of full scale at the largest
placement of section 3.7, at    amplitude scale, because the echo falls as 1/R²
most 3,403 clocks in these
lines
Extra path length 0 to 27 m     Longer paths spread a scene past the window, as in section 3.7
At least one target, scatterer  A zero count adds no echo to measure
and path
AGC, noise and clutter fields   The AGC is manual at unity and noise and clutter are off,
at 17, 0x8000 and 0             because the NRMSE target is noise- and clutter-free and a CW
                                scene refuses clutter
==============================  ===============================================================

Every output clock of a line is compared bit for bit with the bit-true model
of its runs (``cw_plays`` and ``run_sample_path`` with ``cw_mode``). The NRMSE
is taken per scene as in section 3.7, from the scene's load to the next
scene's, against the double-precision model, which takes the contributions
that each update's bit-true set kept, moves them by the same PRI + e steps
and evaluates the echo model per contribution and sample as in section 3.8,
with local time 0 at the predicted reference of the update. The carrier
phase word and the contribution angle are measured as in section 3.7 on
every update. The phase within the update is measured as the phase within
the pulse of section 3.8, over every output sample of each update from its
switch up to the next switch or the gate close, where each tap plays the
segment of the CW rule of the bit-true model (a segment that holds the next
switch is replaced by the one before it). The played coefficient angle and
the rate bin remainder of section 3.8 are not measured.

A line fails when an output clock differs from the bit-true model, when a
scene's NRMSE exceeds 0.25 %, when the carrier phase word, the contribution
angle or the phase within the update of the line exceeds 0.05° RMS, on any
saturation of section 3.7 or of the rotator, or when there is nothing to
measure. Each line prints, for every scene, the PRI, the update source, D,
the largest count of kept contributions, the largest drift \|α\|·S·``pri``
of a kept contribution, the NRMSE, the phase within the update and the
clocks from the gate close to ``STATUS.IDLE`` beyond D + 2,122. It then
prints the same figures by PRI band (up to 10,000 clocks, 10,001 to 20,000
and above) and by update source.

The lines of the reference ranges were run on the final RTL of version 1.2
(commit ``f7134f8``, test list of ``0c31ffe``) by ``dv/run_tests.py --sim
simulator --only top_full_cw_...``, four lines at a time. No output clock of
any of the 400 scenes differed from the bit-true model, no saturation was
seen, and ``STATUS.IDLE`` rose at most 9 clocks after D + 2,118 from the
gate close in every scene. Every M line passes. Every W line misses the
NRMSE target in one to seven scenes, each at a PRI above 10,000 clocks, and
is listed as known (Known issues, item 33). The phase targets are met in
both builds. The following table gives the totals.

A first run on ``347847c``, before the CW drain fix, gave the same counts
with a worst W scene of 1.74 % and a W mean of 0.107 %. The fix brings each
scene's load earlier, so every scene after the first plays another stretch
of the random input.

============================================  =================  =================  ======
Quantity                                      W, lines 0 to 7    M, lines 0 to 7    Target
============================================  =================  =================  ======
Scenes, trigger source and internal           200, 104 and 96    200, 104 and 96    200
Scenes not bit-exact with the bit-true model  0                  0                  0
NRMSE, mean over scenes                       0.111 %            0.0122 %           --
NRMSE, worst scene                            1.93 %             0.166 %            0.25 %
Scenes above 0.25 %                           26                 0                  0
Carrier phase word, RMS                       0.0055°            0.0059°            0.05°
Contribution angle, RMS                       0.0098°            0.0100°            0.05°
Phase within the update, RMS                  0.0092°            0.0098°            0.05°
Phase within the update, worst scene          0.0216°            0.0243°            0.05°
Largest drift (samples)                       0.308              0.085              --
============================================  =================  =================  ======

The following table gives the scenes by PRI band and by update source. A
miss is a scene above either target.

=========================  ======  ===========  ============  ==================  =============  ======
PRI band or source, build  Scenes  NRMSE, mean  NRMSE, worst  Phase, worst scene  Largest drift  Misses
=========================  ======  ===========  ============  ==================  =============  ======
Up to 10,000, W            85      0.0212 %     0.157 %       0.0216°             0.081          0
10,001 to 20,000, W        63      0.0927 %     0.643 %       0.0170°             0.138          9
Above 20,000, W            52      0.282 %      1.93 %        0.0197°             0.308          17
Trigger source, W          104     0.110 %      1.93 %        0.0210°             0.308          13
Internal source, W         96      0.113 %      1.44 %        0.0216°             0.269          13
Up to 10,000, M            87      0.0095 %     0.0492 %      0.0199°             0.020          0
10,001 to 20,000, M        66      0.0125 %     0.166 %       0.0185°             0.035          0
Above 20,000, M            47      0.0167 %     0.0754 %      0.0243°             0.085          0
Trigger source, M          104     0.0126 %     0.166 %       0.0243°             0.085          0
Internal source, M         96      0.0118 %     0.0572 %      0.0218°             0.053          0
=========================  ======  ===========  ============  ==================  =============  ======

The W misses come from the fraction extrapolated over a whole PRI (Known
issues, item 25). A scene of W at a PRI of 32,865 clocks and a drift of
0.308 sample gives the worst NRMSE of 1.93 %, and the smallest drift of a
miss is 0.049 sample. The M lines, whose drift is four times smaller at the
same PRI, stay within 0.166 %.

The following table gives each line of the reference ranges with its
result, worst and mean scene NRMSE, phase within the update and run time
from the runner's ``usage.tsv``.

===================  ======  ============  ===========  ==========  ========  =======  =========
Line                 Result  NRMSE, worst  NRMSE, mean  Phase, RMS  Wall (s)  CPU (s)  Clocks
===================  ======  ============  ===========  ==========  ========  =======  =========
``top_full_cw_w_0``  Known   0.329 %       0.0510 %     0.0071°     202       202      885,360
``top_full_cw_w_1``  Known   0.379 %       0.0507 %     0.0081°     185       182      787,541
``top_full_cw_w_2``  Known   1.93 %        0.218 %      0.0099°     268       268      1,134,713
``top_full_cw_w_3``  Known   1.44 %        0.123 %      0.0103°     243       235      951,928
``top_full_cw_w_4``  Known   0.643 %       0.164 %      0.0110°     281       272      1,101,827
``top_full_cw_w_5``  Known   0.884 %       0.103 %      0.0074°     190       189      749,171
``top_full_cw_w_6``  Known   1.16 %        0.147 %      0.0077°     245       245      1,008,714
``top_full_cw_w_7``  Known   0.334 %       0.0350 %     0.0101°     182       182      766,615
``top_full_cw_m_0``  Pass    0.0754 %      0.0137 %     0.0115°     252       245      746,675
``top_full_cw_m_1``  Pass    0.0285 %      0.0092 %     0.0072°     299       292      879,833
``top_full_cw_m_2``  Pass    0.0659 %      0.0141 %     0.0115°     310       310      962,310
``top_full_cw_m_3``  Pass    0.0370 %      0.0103 %     0.0103°     332       332      1,016,678
``top_full_cw_m_4``  Pass    0.0325 %      0.0106 %     0.0122°     282       278      856,842
``top_full_cw_m_5``  Pass    0.166 %       0.0173 %     0.0085°     278       277      852,255
``top_full_cw_m_6``  Pass    0.0406 %      0.0108 %     0.0079°     306       305      952,349
``top_full_cw_m_7``  Pass    0.0492 %      0.0117 %     0.0083°     266       266      864,434
===================  ======  ============  ===========  ==========  ========  =======  =========

The figures below are those of the sixteen format lines on the RTL of commit
``6733736`` (version 1.2), run by ``dv/run_tests.py --sim simulator --only
top_full_cw_...`` with at most three lines at a time on a shared machine,
when they were named ``top_full_cw_w_*`` and ``top_full_cw_m_*``. Their draw
has not changed since. No
output clock of any scene differed from the bit-true model, and no model,
rotator or record saturation was seen. Every line misses the NRMSE target in
some scenes and the phase target within the update, and every line is listed
as known (Known issues, item 33). The NRMSE mean is taken over scenes, and
the phase figures over contributions and contribution samples. The following
table gives the totals.

============================================  =================  =================  ======
Quantity                                      W, lines 0 to 7    M, lines 0 to 7    Target
============================================  =================  =================  ======
Scenes, of them at 2,048 contributions        200, 32            200, 32            200
Scenes by source, trigger and internal        104, 96            104, 96            --
Updates                                       400                400                --
Contributions kept, of those computed         12,775 of 249,984  12,963 of 242,084  --
Scenes not bit-exact with the bit-true model  0                  0                  0
NRMSE, mean over scenes                       8.06 %             1.18 %             --
NRMSE, worst scene                            64.8 %             17.2 %             0.25 %
Scenes within 0.25 %                          15                 82                 --
Carrier phase word, RMS                       0.0201°            0.0206°            0.05°
Carrier phase word, worst                     0.0997°            0.0987°            --
Angles of at least 1,024 LSB measured         4,568              20,492             --
Contribution angle, RMS                       0.0221°            0.0221°            0.05°
Contribution angle, worst                     0.113°             0.115°             --
Phase within the update, RMS                  0.364°             0.410°             0.05°
Phase within the update, worst                6.21°              6.29°              --
Scenes within both targets                    7                  17                 --
Largest drift (samples)                       5.27               1.37               --
Largest D (clocks)                            3,403              3,218              16,384
Clocks simulated                              8,851,941          8,768,937          --
============================================  =================  =================  ======

The following table gives the scenes by PRI band and by update source. The
phase within the update of a group is the largest of the eight lines'
figures for it, and a miss is a scene above either target.

=========================  ======  ===========  ============  ==========  =============  ======
PRI band or source, build  Scenes  NRMSE, mean  NRMSE, worst  Phase, RMS  Largest drift  Misses
=========================  ======  ===========  ============  ==========  =============  ======
Up to 10,000, W            84      2.24 %       11.5 %        0.517°      1.31           78
10,001 to 20,000, W        56      5.58 %       26.2 %        0.368°      2.29           55
Above 20,000, W            60      18.5 %       64.8 %        0.523°      5.27           60
Trigger source, W          104     8.06 %       64.8 %        0.500°      4.33           101
Internal source, W         96      8.07 %       59.4 %        0.472°      5.27           92
Up to 10,000, M            79      0.326 %      2.76 %        0.578°      0.339          69
10,001 to 20,000, M        57      0.623 %      3.26 %        0.552°      0.643          52
Above 20,000, M            64      2.73 %       17.2 %        0.543°      1.37           62
Trigger source, M          104     0.968 %      15.0 %        0.582°      1.37           96
Internal source, M         96      1.41 %       17.2 %        0.595°      1.2            87
=========================  ======  ===========  ============  ==========  =============  ======

The NRMSE follows the drift \|α\|·S·``pri`` of the fraction over an update,
which reaches 5.27 sample in W and 1.37 in M at the format's velocities. The
tap keeps one integer delay per update and extrapolates the fraction past 0
and 1 at both ends of it (Known issues, item 25), while the echo model steps
its integer delay, so on the white input of these lines the error grows with
the drift. The misses start at a drift of 0.046 sample, and 11 of the 12
scenes with a drift of at most 0.05 sample are within the target. The
trigger-sourced and internal scenes differ only by their draws.

The phase within the update follows the largest Doppler frequency α·f_c of a
scene, which reaches 1.55 MHz at range rates of about 8,300 m/s and a
carrier of up to 38.4 GHz. It contains the hold of each coefficient over its
4-clock segment and the constant offset β·f of the Known issues, item 27,
and both grow with that frequency. The following table gives the scenes by
their largest Doppler frequency. The reference range rate of 425 m/s gives
28 kHz at 10 GHz.

================================  ======  ====================================  ==================
Largest Doppler frequency, build  Scenes  Phase within the update, worst scene  Scenes above 0.05°
================================  ======  ====================================  ==================
Up to 30 kHz, W                   12      0.0266°                               0
30 to 100 kHz, W                  26      0.0981°                               9
100 to 300 kHz, W                 62      0.317°                                61
Above 300 kHz, W                  100     1.15°                                 100
Up to 30 kHz, M                   12      0.0388°                               0
30 to 100 kHz, M                  22      0.116°                                11
100 to 300 kHz, M                 63      0.337°                                62
Above 300 kHz, M                  103     1.25°                                 103
================================  ======  ====================================  ==================

The carrier phase word and the contribution angle meet the target in both
builds. In W they are 0.0201° and 0.0221° RMS against 0.0067° and 0.0106°
in section 3.7, whose carrier is at most 10 GHz against 38.4 GHz here.

The lines also time the drain, which they report and do not fail on. On
that RTL ``STATUS.IDLE`` was seen 30 to 79 clocks after D + 2,090 from the
gate close in most scenes, which is 2 to 51 clocks after the clock of the
Interface specification, section 5.5, but ``arm_window`` + 41 clocks after
the gate close where that was later, up to 61,946 clocks late at an
``arm_window`` of 65,109. The timing unit has since stopped counting
``arm_window`` for a CW bank (Timing unit specification, section 7.2), and
the lines, which now report the clocks beyond D + 2,122, were not run again
on that RTL. With a long ``arm_window``, ``top_cw_drain`` checks the idle
clock after a disable, and the timing unit testbench the flush that ends a
CW drain.

The following table gives each line with its worst scene NRMSE, its phase
within the update, its run time from the runner's ``usage.tsv`` and the
clocks from its last line. The CPU time of ``top_full_cw_w_4`` was not
recorded, and every other line took at most 686 s of CPU time, within the
15 minutes allowed for a line.

==========================  ======  ============  ==========  ========  =======  =========
Line                        Result  NRMSE, worst  Phase, RMS  Wall (s)  CPU (s)  Clocks
==========================  ======  ============  ==========  ========  =======  =========
``top_full_cw_format_w_0``  Known   64.8 %        0.399°      947       468      1,135,884
``top_full_cw_format_w_1``  Known   26.2 %        0.263°      837       403      983,506
``top_full_cw_format_w_2``  Known   49.0 %        0.322°      706       398      1,018,778
``top_full_cw_format_w_3``  Known   55.5 %        0.455°      1,033     590      1,290,438
``top_full_cw_format_w_4``  Known   28.1 %        0.402°      762       --       927,765
``top_full_cw_format_w_5``  Known   28.2 %        0.354°      437       387      1,187,106
``top_full_cw_format_w_6``  Known   60.5 %        0.347°      480       430      1,387,827
``top_full_cw_format_w_7``  Known   23.9 %        0.302°      654       574      920,637
``top_full_cw_format_m_0``  Known   5.10 %        0.474°      1,113     568      961,226
``top_full_cw_format_m_1``  Known   16.7 %        0.342°      1,178     599      1,053,105
``top_full_cw_format_m_2``  Known   17.2 %        0.331°      1,332     686      1,183,156
``top_full_cw_format_m_3``  Known   4.14 %        0.504°      1,136     620      1,058,328
``top_full_cw_format_m_4``  Known   5.99 %        0.440°      1,189     680      1,136,775
``top_full_cw_format_m_5``  Known   3.48 %        0.348°      675       576      1,233,728
``top_full_cw_format_m_6``  Known   12.1 %        0.433°      492       453      1,026,597
``top_full_cw_format_m_7``  Known   5.10 %        0.395°      549       495      1,116,022
==========================  ======  ============  ==========  ========  =======  =========

3.17 Refresh of the set within a CW update, in the models
---------------------------------------------------------

Version 1.2 evaluated a refresh of the set in equal parts of a long CW
update in the bit-true and double-precision models, on the 200 scenes per
build of ``top_full_cw_*``. The integer-delay steps of section 3.18 replace
it, so its model lines and the refresh option of the model were removed.
Its figures, and the reasons it was not built, are kept in the Design
review, section 4 (C9).

3.18 Integer-delay steps
------------------------

These lines check the steps of a tap's integer delay at the instants of its
set (Interface specification, section 5.4, and Tap Bank specification,
section 12). Each runs in both builds (``_w`` and ``_m``) on bench case
``steps_*`` of ``dv/tb/tb_steps.cpp``, and every output clock is compared bit
for bit with the bit-true model.

Before its run each line plans its scene in double precision. From the
delay and delay rate of every member at local time 0 of each pulse or
update it takes the crossing index, the key and the steps of every tap by
the rules of the Numbers specification, section 5.4, with the skip bounds of
the Tap Bank specification. The line fails when a planned crossing lies
within 0.04 instant of the edge at which its index would round the other
way, when the plan misses the case that the line is written for, and when
the keys of the bit-true set, its crossing indices, steps and turned-off
members differ from the plan. Members are point targets on the line of
sight at a carrier of 10 GHz, one scatterer and one path each, with the
physical K_delay unless stated.

The following table gives the tests.

=================================  ==============================================================
Test                               Stimulus and check
=================================  ==============================================================
``top_steps_all_taps``             Two pulsed scenes of 32 members at 32 delays across the window,
                                   one slot each, white input. Scene A (one CPI of two pulses)
                                   recedes at 425 m/s, and every member crosses at instant 1 of
                                   its second pulse, so all 32 taps step up at one group. Scene B,
                                   swapped in at the next CPI, closes at 425 m/s, and all 32 taps
                                   step down at instant 1 of its first pulse, the next instant
                                   played. Gate of 6,000 (W) or 17,500 (M) clocks
``top_steps_same_key``             Six delays with three members each of one velocity, so of one
                                   rate bin, whose fractions give two crossing indices in the
                                   order x, y, x: 1, 2, 1 and 2, none, 2 in W, and 1, none, 1 and
                                   1, 0, 1 in M, where index 0 is a member keyed from the sample
                                   beside. Three members a delay put two keys of one delay into
                                   one clock and into consecutive clocks for either pairing of
                                   the amplitude unit. The set holds 12 slots and drops nothing
``top_steps_keyed_start``          Receding and closing members at 425 m/s with crossing index 0,
                                   keyed at d + 1 and d − 1, one of them at key 0 and one beside
                                   a still member of the same delay, and a closing member at
                                   d = 0 (in M also a receding one at DMAX) whose key leaves the
                                   window. The gate of 2,000 (W) or 4,000 (M) clocks holds every
                                   first crossing and no instant. The dropped
                                   count of the CPI's record must equal the model's
``top_steps_s1_base``              Design review S1. CW, trigger source, PRI 38,400 clocks, one
                                   member at d = 1,000, f = 0.57, 0.9 of full scale, receding at
                                   425 m/s, crossing index 9. M has no crossing within that PRI
                                   at 425 m/s for f below 0.89, so it takes f = 0.87 at 600 m/s
                                   (index 2, 2W0 + W1 of 1.02 of full scale). White input of
                                   ±20,000 on I and Q, as the full-range CW lines take it, because
                                   the NRMSE divides by the range of the echo magnitude, which a
                                   chirp of constant envelope leaves near zero. Every update must
                                   be within 0.25 % NRMSE of the double-precision model, and
                                   COEF_SAT must stay at zero
``top_steps_s2_offsets``           Design review S2. CW, trigger source, early 384 and late 16,
                                   triggers at offsets 0, −384, +16, 0, +16, −384 in turn, PRI
                                   9,000 (W) or 17,300 (M) clocks, nine (W) or six (M) updates.
                                   Six (W) or five (M) members at
                                   ±425 m/s are placed through the planned motion to cross in
                                   updates of early and of late triggers. In W one crossing falls
                                   on an instant that the early trigger moves past the skip
                                   bound. Impulse input, with the carrier phase of every echo and
                                   the error power over the echoes measured against the
                                   double-precision model as ``top_cw_offset`` measures them
``top_steps_s3_after_cw``          Design review S3. A CW run of four updates with moving
                                   members, a disable in mid-update and the drain, then a pulsed
                                   scene whose slot 0 holds a member of zero amplitude (scatterer
                                   RCS of 0) at 10 m/s crossing at instant 5 of a 24,000-clock
                                   gate (W) or instant 2 of a 32,000-clock gate (M), with eight
                                   still members in the other slots. Both parts bit for bit
``top_steps_s4_largest_rate``      Design review S4. K_delay at its largest (2^40 − 1) and every
                                   velocity word at its end along the diagonal, the platform
                                   moving against the targets, so a receding and a closing member
                                   drift 1.41 (W) or 5.65 (M) samples an instant and step at 5 (W)
                                   or 2 (M) instants by up to 2 or 6 samples. Chirp input. The
                                   NRMSE of each pulse is printed and not judged
``top_steps_s5_window_edge``       Design review S5. CW, PRI 38,400 clocks, one update a CPI. At
                                   d = 0 a closing member (in W f = 0.40, index 9) is turned off
                                   at its step and a receding one steps up, and at DMAX a
                                   receding member is turned off and a closing one steps down.
                                   The dropped count of each record is the set's drops plus the
                                   turned-off members of its update: 2 turned off in update 0,
                                   2 dropped by the grouper in update 1. The DROPPED counter
                                   counts one event for every set with a drop and one for every
                                   update with a turned-off member, and may count one more for a
                                   set finished ahead
``top_steps_skip_bound``           CW, trigger source, early 16, PRI of U_G + 81 clocks (an
                                   instant one clock inside the skip bound) and of U_G + 80 (at
                                   the bound). Members cross at instant 1 of updates whose next
                                   trigger comes 16 clocks early. Inside the bound every crossing
                                   steps, and at the bound none does
``top_steps_drain_in_lead``        Two runs whose members cross in update 1: a disable and a loss
                                   of lock (missing limit 1, with the coarse delay chosen from a
                                   model run of the planned triggers), each between a step's lead
                                   start n_i − 34 and its step group n_i. Each drain runs to idle
                                   and is compared with the drain clock given to the model, and
                                   the last set must still step at n_i
``top_steps_reset_in_lead``        The same scene with a reset between n_i − 34 and n_i. The
                                   output before the reset is compared with the model. An
                                   AXI4-Lite write and read must be accepted in the first clock
                                   after it, the output must stay quiet, and the scene, loaded
                                   again, must run and step bit for bit
``top_steps_cancel``               Two swaps of CW scenes of the internal source at a CPI
                                   boundary (Tap Bank specification, section 13.3.1). Scene A
                                   plays one CPI of two updates. In the second, four members at
                                   ±425 m/s cross at instant 1, a closing member at delay 0 is
                                   turned off there and a still member plays on. Scene B has two
                                   still members. In the first run A has a PRI of 38,400 clocks
                                   and B one of U_G + 37 (W) or U_G + 48 (M). In W B's lead start
                                   comes after the instant's decision and before n_i + 13, so
                                   the instant is held, with the step updates of two taps made
                                   in full and two replaced. In M it comes in the clock of the
                                   exchange, and the step is made. In the second run A has a PRI
                                   of 12,000 (W) or 24,000 (M) clocks and B one of U_G − 2, so
                                   B's lead start comes before the decision and the instant is
                                   skipped. The updates are taken from the markers at the port,
                                   one PRI of the later scene apart. The line fails unless the
                                   model's step plan of A's last update, given B's switch, holds
                                   all five taps of the instant (W), makes the four steps and the
                                   turn-off (M) or decides no instant (second run), where without
                                   the swap four step and one is turned off. The record of CPI 0
                                   and ``DROPPED`` must count the turned-off member only where
                                   the step is made
``top_steps_swap_echo``            A swap of CW scenes of the internal source whose first switch
                                   comes k groups after a step instant, with k = 19 in W and 1
                                   and 2 in M. Scene A has a PRI of 4,411 (W) or 16,500 (M)
                                   clocks, gate delay 100, coarse delay 8, three (W) or two (M)
                                   updates and one member receding at 113 m/s, whose tap in the
                                   last update has delay 7,316 and fraction 0.9916 (W) or 1,829
                                   and 0.9894 (M) and steps at instant 1. Scene B has one still
                                   member, gate delay 296 and a PRI of U_G + k − 196 (3,919 in
                                   W), and is loaded during the update before A's last. Random
                                   converter input. Every output clock is compared bit for bit,
                                   and the groups from the instant to the switch, the 200 groups
                                   before them and the groups after the switch must each be
                                   within 0.25 % NRMSE of the double-precision model
=================================  ==============================================================

The lines were run by ``dv/run_tests.py --sim simulator --jobs 2 --only`` with
the bit-true model of the steps and the RTL of version 1.2, which has no
steps. In both builds every plan agreed with the bit-true sets and their step
plans, and every stimulus check passed. Every line failed its bit-for-bit
comparison, as RTL without steps must, so none has passed on RTL yet. With
the model of version 1.2 the W lines ``all_taps``, ``keyed_start``,
``s1_base``, ``s3_after_cw``, ``s4_largest_rate``, ``skip_bound`` and the
drain, loss of lock and reset runs passed bit for bit, which checks their
triggers, drains, reset and record timing at the ports. The disable, the loss
of lock and the reset landed 14 to 17 clocks before their step groups.

``top_steps_cancel`` and ``top_steps_swap_echo`` were run on the RTL that
holds a step at a CW lead start (Tap Bank specification, section 13.3.1)
and passed bit for bit in both builds, in 58 s and 13 s (W) and 142 s and
83 s (M) of CPU time on a machine with a load average near 17. The
following table gives the NRMSE of ``top_steps_swap_echo`` against the
double-precision model.

=====  ===========  ==========================  ======================  =====================
Build  k (groups)   Instant to switch           200 groups before       After the switch
=====  ===========  ==========================  ======================  =====================
W      19           0.026 %                     0.019 %                 0.017 %
M      1            0.130 %                     0.049 %                 0.017 %
M      2            0.094 %                     0.050 %                 0.015 %
=====  ===========  ==========================  ======================  =====================

On RTL that silences the stepping taps from the instant to the switch, the
line fails in both builds, at 79.9 % (W) and 134 % and 68.6 % (M).

The following table gives the figures of the bit-true model against the
double-precision model in these runs. They are the figures that the RTL must
give once it matches the model.

=================================  ======================================  ======================================
Line                               W                                       M
=================================  ======================================  ======================================
``top_steps_s1_base``              0.224 % (update 0), 0.029 % after       0.058 % (update 0), 0.042 % after
``top_steps_s2_offsets``           0.065 % of the echo power, phase        0.062 % of the echo power
                                   0.031° to 0.033° RMS
``top_steps_s4_largest_rate``      37.0 % and 22.2 %                       139 % and 146 %
``top_steps_all_taps``             0.022 % to 0.029 %                      0.027 % to 0.072 %
``top_steps_same_key``             0.077 % and 0.055 %                     0.078 % and 0.163 %
``top_doppler_long_targets``       0.040 %, phase 0.033° RMS               0.044 %, phase 0.038° RMS
``top_cw_doppler``                 0.228 %, phase up to 0.032° RMS         0.124 %, phase up to 0.034° RMS
``top_cw_offset``                  0.380 %, phase up to 0.033° RMS         0.059 %, phase up to 0.029° RMS
=================================  ======================================  ======================================

The largest rate drifts 1.41 (W) and 5.65 (M) samples between instants,
and a member is extrapolated over up to half of that, so its figure is far
from the target, as the design review expects. ``top_cw_offset_w`` runs at a
PRI of 3,840 clocks, below the first instant of W (4,096 groups), so its
crossings are never stepped and its figure stays above the target.

3.19 Accuracy on the RTL of version 1.3
---------------------------------------

The lines of this section ran on the integrated RTL of version 1.3 (commit
``efd7bce``), in which every tap steps its integer delay at the instants of
its set, with the testbench of the same tree and the changes of section 3.8
(band means, fraction excursion and the format lines). They belong to
``make accuracy``, except the directed probes and ``top_doppler_long_*``,
which belong to ``make test``. The first call of the runner took the sixteen
Doppler lines with three jobs (``dv/run_tests.py --sim simulator --jobs 3
--only top_full_doppler_...``). It ran M lines first and was stopped after
three of them had ended, so that the W lines could run. Every other line ran by a call of its
own (``--jobs 1 --only LINE``), three lines at a time, and the last six
probes by one call with three jobs. The machine was shared
at a load average of 15 to 42 on 8 cores, so each line had 35 to 40 % of a
core and took 1.5 to 2 times the CPU time of its run on version 1.2 (section
3.12). Wall and CPU times are those that the runner printed.

Every line that finished compared every output clock with the bit-true model
and found no difference, and simulated exactly the clocks of its run on
version 1.2, because the draws have not changed. The following table gives
the full-range lines, with the largest fraction excursion of each line in
samples.

========================  ======  ============  ===========  ==========  =========  ========  =======  =======
Line                      Result  NRMSE, worst  NRMSE, mean  Phase, RMS  Excursion  Wall (s)  CPU (s)  Clocks
========================  ======  ============  ===========  ==========  =========  ========  =======  =======
``top_full_doppler_w_2``  Pass    0.012 %       0.0043 %     0.0084°     0.0063     1,426     523      616,713
``top_full_doppler_w_3``  Pass    0.014 %       0.0034 %     0.0099°     0.0002     1,479     526      614,917
``top_full_doppler_w_5``  Pass    0.050 %       0.0062 %     0.0111°     0.0118     1,438     535      660,307
``top_full_doppler_m_2``  Pass    0.023 %       0.0054 %     0.0090°     0.0078     1,712     604      686,007
========================  ======  ============  ===========  ==========  =========  ========  =======  =======

``top_full_doppler_m_0`` and ``_m_1`` (case ``full_doppler_cpi``) reached
the runner's limit of 1,800 s of wall time after 634 and 639 s of CPU time
and were stopped, so they have no result on this RTL. They passed on version
1.2 in 552 and 471 s of CPU time.

The following table gives the Doppler lines that finished by band of gate width.

=================  ======  ===========  ============  ==========  =============  =========  ======
Band, build        Scenes  NRMSE, mean  NRMSE, worst  Phase, RMS  Largest drift  Excursion  Misses
=================  ======  ===========  ============  ==========  =============  =========  ======
Up to 1,024, W     47      0.0026 %     0.0086 %      0.0100°     0.008          0.0008     0
1,025 to 8,192, W  23      0.0060 %     0.016 %       0.0111°     0.032          0.0107     0
Above 8,192, W     5       0.017 %      0.050 %       0.0154°     0.183          0.0118     0
Up to 1,024, M     12      0.0029 %     0.0073 %      0.0107°     0.001          0.0000     0
1,025 to 8,192, M  11      0.0062 %     0.012 %       0.0081°     0.009          0.0048     0
Above 8,192, M     2       0.016 %      0.023 %       0.0113°     0.024          0.0078     0
=================  ======  ===========  ============  ==========  =============  =========  ======

The worst scene of ``top_full_doppler_w_5`` (scene 0, gate of 28,042
clocks, drift 0.183 sample), which missed the NRMSE target on version 1.2
with 0.64 %, gives 0.050 % here, with a fraction excursion of 0.012 sample.
Every excursion lies within the bound of the Numbers specification, section
5.4 (0.035 sample at the largest range rate of these lines, 321.5 m/s).
The phase within the pulse meets its target in every band, and the phase
figure of a band is the largest of the lines' figures for that band.

No full-range CW line has a result on this RTL. At 06:00 UTC every process
of the run was ended from outside by a termination signal, which stopped
``top_full_cw_w_7`` at scene 8 of 25, ``top_full_doppler_w_4`` after 728 s
and ``top_doppler_probe_long_gate_m`` after 77 s, and none of them was run
again. The CW lines keep the status and figures of version 1.2 (section
3.16) until they run on this RTL.

The following table gives the directed lines that measure intra-pulse
Doppler against the echo model. Every one compared every output clock with
the bit-true model and found no difference.

==================================  ======  ===============================================  ========================
Line                                Result  Figure on version 1.3                            Version 1.2
==================================  ======  ===============================================  ========================
``top_doppler_long_targets_w``      Pass    NRMSE 0.040 % (worst pulse), phase 0.0328° RMS   Known, 8.9 %
``top_doppler_long_targets_m``      Pass    NRMSE 0.054 % (worst pulse), phase 0.0384° RMS   Known, 2.2 %
``top_doppler_probe_long_gate_w``   Pass    NRMSE 0.044 % over a gate of 36,256 clocks       Known
``top_doppler_probe_drift_w``       Known   6 of 31,380 clocks outside 1 % at the gate       Known
                                            edges, NRMSE 0.117 %
``top_doppler_probe_drift_m``       Known   4 of 31,394 clocks outside 1 % at the gate       Known
                                            edges, NRMSE 0.048 %
``top_cw_offset_w``                 Known   NRMSE 0.380 %, phase 0.031° and 0.033° RMS       Known, 0.38 %
==================================  ======  ===============================================  ========================

The long-gate lines took 216 and 219 s (73 and 72 s of CPU time) and the
long-gate probe 76 s. ``top_cw_offset_w`` runs at a PRI of 3,840 clocks,
which holds no step instant, so its figure is that of version 1.2 (Known
issues, item 29). The probes ``moments``, ``rate_limits``, ``shift_range``,
``step_swap``, ``busy``, ``envelope`` and ``envelope_drain`` of both builds and
``long_gate_m`` (NRMSE 0.047 %) passed in 17 to 165 s each.

The following lines of the accuracy run did not run on this RTL:
lines 0, 1, 6 and 7 of ``top_full_doppler_w`` and lines 3 to 7 of
``top_full_doppler_m``, every ``top_full_cw_*`` and ``top_full_cw_format_*``
line, both ``top_full_doppler_format`` lines, every feature-off line of
section 3.7 (``top_full_scenes_*``, ``top_rms_error_200_w_*``,
``top_moving_targets_*`` and ``top_phase_error_*``), ``top_cw_doppler_*``,
``top_cw_offset_m``, ``top_doppler_long_w`` and ``_m``, and the probes
``swap_saturation``, ``long_products``, ``quick_rearm``,
``swap_to_still``, ``rearm_cpi`` and ``lock_rearm`` of both builds.

4 Cover points
==============

Cover points are SVA ``cover property`` statements in bind files under
``dv/coverage/``, one file per unit, so the RTL carries none of them. Each is
counted in every clock in which its condition holds outside reset, and the
coverage run prints the merged count of every point. Covergroups are not
used, because Verilator reports no coverage for them.

The following table lists the cover points.

====================================  =========================  ====================================================
Cover point                           Bound into                 Condition
====================================  =========================  ====================================================
``group_equal_same_clock``            ``prt_group``              Both lanes valid, in the window, equal delays
``group_equal_then_next``             ``prt_group``              As above, then a hit on the same delay next clock
``group_back_to_back_hit``            ``prt_group``              A lane hits a delay given in the previous clock
``group_out_of_window``               ``prt_group``              A valid lane marked out of window
``group_flush_with_sets``             ``prt_group``              Flush with sets in the queue
``group_empty_set``                   ``prt_group``              Set written without contributions
``group_set_dropped``                 ``prt_group``              Set with a dropped contribution
``group_set_coef_sat``                ``prt_group``              Set with a saturated coefficient
``group_queue_full``                  ``prt_group``              Eight sets queued
``group_pop_with_write``              ``prt_group``              Pop in the clock a set is written
``group_other_bin_same_clock``        ``prt_group``              Both lanes valid, in the window, equal delays in
                                                                 different rate bins
``group_other_bin_next``              ``prt_group``              A lane on a delay given in the previous clock, in
                                                                 another rate bin
``group_key_other_lane``              ``prt_group``              A lane on the key, with nonzero rates, that the
                                                                 other lane gave in the previous clock
``group_moment_saturation``           ``prt_group``              Slot read from the queue with a moment at its clamp
                                                                 value
``taps_rotated_saturation``           ``prt_tap_rotator``        Rotated saturation counted
``taps_rotator_cut_short``            ``prt_tap_rotator``        Load before the report of the open pulse
``taps_rotator_group_limit``          ``prt_tap_rotator``        Write at least ``ROT_LEAD`` + 65,536 clocks after
                                                                 the load, with the group count held at 65,535.
                                                                 Only a moving set writes that late
``taps_rotator_still_after_moving``   ``prt_tap_rotator``        Set judged still four clocks after its load, the
                                                                 set judged before it moving
``taps_rotator_moving_after_still``   ``prt_tap_rotator``        Set judged moving four clocks after its load, the
                                                                 set judged before it still
``status_rotated_report``             ``prt_status``             Rotated report with a nonzero count
``status_record_rotated``             ``prt_status``             Record with coefficient saturations after such a
                                                                 report
``status_hold_flushed``               ``prt_status``             Set header held ahead of its pulse and discarded
                                                                 by a flush
``status_two_held``                   ``prt_status``             Two set headers held ahead of their gate commands
``timing_pulse``                      ``prt_timing``             Pulse strobe
``timing_trigger_accepted``           ``prt_timing``             Trigger in the accept window
``timing_glitch``                     ``prt_timing``             Glitch
``timing_early``                      ``prt_timing``             Early trigger
``timing_missing``                    ``prt_timing``             Flywheel pulse for a missing trigger
``timing_late``                       ``prt_timing``             Late trigger
``timing_lock_lost``                  ``prt_timing``             Loss of lock
``timing_flush``                      ``prt_timing``             Flush command
``timing_scene_swap``                 ``prt_timing``             Scene swap strobe
``timing_scene_at_once``              ``prt_timing``             Scene activated at once
``timing_cpi_first``                  ``prt_timing``             Compute command of a CPI-first pulse
``host_desc_accepted``                ``prt_host``               Descriptor accepted
``host_reject_crc``                   ``prt_host``               Rejected with CRC
``host_reject_budget``                ``prt_host``               Rejected with BUDGET
``host_reject_window``                ``prt_host``               Rejected with WINDOW
``host_reject_step``                  ``prt_host``               Rejected with STEP
``host_reject_range``                 ``prt_host``               Rejected with RANGE
``host_reject_bus``                   ``prt_host``               Rejected with BUS
``host_reject_busy``                  ``prt_host``               Rejected with BUSY
``host_pending_swap``                 ``prt_host``               Swap strobe with a scene pending
``host_irq``                          ``prt_host``               Interrupt asserted
``host_record``                       ``prt_host``               Status record received
``log_two_sources``                   ``prt_log``                Two or more entries in one clock
``log_push_and_pop``                  ``prt_log``                Entry added in the clock of a pop
``log_full``                          ``prt_log``                64 entries held
``log_dropped``                       ``prt_log``                Entry dropped on a full log
``ingress_overrange_pulse``           ``prt_ingress``            Pulse with overrange in the gate
``ingress_gap_pulse``                 ``prt_ingress``            Pulse with a valid gap in the gate
``ingress_envelope_miss``             ``prt_ingress``            Armed envelope gate that never opened
``ingress_lane_mismatch``             ``prt_ingress``            Lane mismatch log entry
``ingress_envelope_mode``             ``prt_ingress``            Tag issued in envelope mode
``ingress_dc_tracking``               ``prt_ingress``            Tag issued with DC tracking on
``coarse_release``                    ``prt_coarse``             Release marker
``coarse_empty_tag``                  ``prt_coarse``             Empty tag accepted
``coarse_seven_tags``                 ``prt_coarse``             Seven or more tags held
``coarse_flush``                      ``prt_coarse``             Flush
``coarse_release_d0``                 ``prt_coarse``             Release at D = 0
``coarse_release_dmax``               ``prt_coarse``             Release at D = 16,384
``taps_marker_with_set``              ``prt_taps``               Marker with its set
``taps_marker_without_set``           ``prt_taps``               Marker played with an empty set
``taps_set_late``                     ``prt_taps``               ``SET_LATE`` counted
``taps_set_stale``                    ``prt_taps``               ``SET_STALE`` counted
``taps_flush``                        ``prt_taps``               Flush
``agc_saturation``                    ``prt_agc``                Saturated output lane
``agc_cpi_auto``                      ``prt_agc``                CPI-first marker in automatic mode, not scene-first
``agc_cpi_manual``                    ``prt_agc``                CPI-first marker in manual mode
``agc_cpi_frozen``                    ``prt_agc``                CPI-first marker in frozen mode
``agc_scene_first``                   ``prt_agc``                CPI-first marker of a new scene
``timing_cw_trigger_update``          ``prt_flywheel``           CW update on an accepted trigger
``timing_cw_internal_update``         ``prt_flywheel``           CW update of the internal source
``timing_cw_flywheel_update``         ``prt_flywheel``           CW update that the flywheel issues for a missing
                                                                 trigger
``timing_cw_offset_early``            ``prt_flywheel``           Update issued with a negative trigger offset
``timing_cw_offset_late``             ``prt_flywheel``           Update issued with a positive trigger offset
``timing_cw_gate_stop``               ``prt_flywheel``           Stop command of the CW gate
``timing_cw_drain_disable``           ``prt_flywheel``           Flush ending a CW drain that a disable started
``timing_cw_drain_lock_lost``         ``prt_flywheel``           Flush ending a CW drain that a loss of lock started
``ingress_cw_gate_open``              ``prt_gate``               CW command that opens the gate
``ingress_cw_update_join``            ``prt_gate``               CW command that finds the gate open, gate delay 0
``ingress_cw_update_join_delayed``    ``prt_gate``               As above, with a nonzero gate delay
``ingress_cw_gate_stop``              ``prt_gate``               Stop taken with the gate open, gate delay 0
``ingress_cw_gate_stop_delayed``      ``prt_gate``               As above, with a nonzero gate delay
``host_reject_mode``                  ``prt_host``               Rejected with MODE
``host_reject_step_cw``               ``prt_host``               CW scene rejected with STEP
``host_reject_range_cw_clutter``      ``prt_host``               CW scene rejected with RANGE for clutter on, every
                                                                 field in range
``host_reject_range_notice``          ``prt_host``               Trigger-sourced CW scene rejected with RANGE, gate
                                                                 delay plus D below ``CW_NOTICE_MIN_CLOCKS``
``host_cw_accepted``                  ``prt_host``               CW descriptor accepted
``coarse_cw_join``                    ``prt_coarse``             Release of a tag that joins the running read
``agc_cw_peak_restart``               ``prt_agc``                CW peak window restarted ahead of a CPI-first
                                                                 marker
``agc_cw_cpi_start``                  ``prt_agc``                CPI-first marker of a CW scene at the AGC
``taps_cw_move_up``                   ``prt_tap_prefetch``       Buffer exchange to a longer delay
``taps_cw_move_down``                 ``prt_tap_prefetch``       Buffer exchange to a shorter delay
``taps_cw_move_same``                 ``prt_tap_prefetch``       Buffer exchange to the same delay
``taps_cw_spare_fill``                ``prt_tap_prefetch``       Idle buffer takes a word from a spare-slot read
``taps_cw_first_word_carried``        ``prt_tap_prefetch``       Exchange whose previous group ends the first word
                                                                 of the idle buffer
``taps_cw_pending_taken``             ``prt_tap_mac``            CW switch that activates the pending coefficients
``taps_cw_write_at_switch``           ``prt_tap_mac``            CW switch in the clock of a new-set write
``group_keyed_next_sample``           ``prt_group``              A valid lane in the window with crossing index 0,
                                                                 keyed one sample on from its delay
``taps_step_up``                      ``prt_tap_rotator_steps``  Step decision with a tap moving to a longer delay
``taps_step_down``                    ``prt_tap_rotator_steps``  Step decision with a tap moving to a shorter delay
``taps_step_skipped``                 ``prt_tap_rotator_steps``  Instant skipped by the skip rule while a tap would
                                                                 step at it
``taps_step_turn_off``                ``prt_tap_rotator_steps``  Step decision with a tap turned off at the window
                                                                 edge
``taps_step_twice``                   ``prt_tap_rotator_steps``  Step decision with a tap that has already stepped in
                                                                 its set
``taps_step_several``                 ``prt_tap_rotator_steps``  Step decision with a tap moving by more than one
                                                                 sample
====================================  =========================  ====================================================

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
that runs only at elaboration, default arms of fully decoded cases, the
default arm of the quarter-wave sine table, whose index never exceeds 256,
the set discard on a full queue that an assertion rules out, the failure
action of an assertion that the simulator counts as lines, the limit arms of
two clamp functions and the high-half arms of two half-select functions of
the rotator channel, which end in ``return`` and are never counted by
Verilator, the unreachable BUDGET check of section 6, the saturation arms
of the CW trigger offset in the flywheel, which the accept window keeps
within −384 to 16 clocks, and the saturation of the rotator's report age, a
count outside synthesis that its own assertion bounds far below the limit.
The run stops when an exclusion has no reason or its text is no longer
found.

The report is printed per unit (the folder under ``rtl/``) and in total, and
written to ``coverage.txt`` in the build folder with the uncovered lines and
branches in ``uncovered.txt``. With ``--new-since REV`` the script also
splits the figures into the lines added or changed since that git revision
and the rest of the RTL, found by ``git diff``, and writes the split with
the uncovered changed lines to ``coverage_new.txt``. With ``--report-only``
it merges the data already in the build folder without running anything.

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

The figures below were measured by ``make coverage`` in the 8-core run of
``bash .ci/run`` of section 8.6 (commit ``9256080``, the final RTL), on both
builds and with the exclusions of section 6. Every test of that run passed,
and the 2-core run of the same section gave the same figures.

The following table gives the line and branch coverage per unit folder.

===========  ====================  ====================
Unit         Lines                 Branches
===========  ====================  ====================
agc          180 of 180, 100.0 %   121 of 123, 98.4 %
amp          828 of 828, 100.0 %   750 of 750, 100.0 %
clutter      141 of 141, 100.0 %   90 of 90, 100.0 %
coarse       38 of 38, 100.0 %     47 of 47, 100.0 %
common       926 of 928, 99.8 %    879 of 881, 99.8 %
geom         82 of 82, 100.0 %     101 of 101, 100.0 %
group        185 of 185, 100.0 %   111 of 111, 100.0 %
host         294 of 298, 98.7 %    239 of 244, 98.0 %
ingress      120 of 125, 96.0 %    89 of 96, 92.7 %
noise        13 of 13, 100.0 %     14 of 14, 100.0 %
taps         728 of 733, 99.3 %    497 of 497, 100.0 %
timing       120 of 124, 96.8 %    130 of 137, 94.9 %
top          4 of 4, 100.0 %       2 of 2, 100.0 %
Total        3,659 of 3,679,       3,070 of 3,093,
             99.5 %                99.3 %
===========  ====================  ====================

In that run 69 of the 70 cover points of section 4 were hit, and
``host_reject_budget`` is excluded with the reason of section 6.
``log_push_and_pop``, an error log entry that arrives in the clock of a log
read, was hit twice (``top_log_read_while_filling``). The lines left
uncovered are mostly clamps and saturations that the RANGE rule keeps out
(the flywheel's early and late window clamps, the DC estimate saturation)
and register arms of a few addresses. Release 1.0 gave 99.4 % of lines and
99.1 % of branches, with 57 of its 58 cover points hit.

7.1 Intra-pulse Doppler
-----------------------

The RTL of intra-pulse Doppler is taken as every line added or changed since
release 1.0 (commit ``ffff37a``), in the new files (the rotator modules, the
sine table and ``amp/prt_amp_rate.sv``) and in the 17 source files that the feature
changed. Its line and branch coverage must be no lower than that of the rest
of the RTL, and each of its nine cover points of section 4 must be hit or
excluded with its reason.

The data of the coverage step of the 8-core CI run of section 8.6 were
merged again by ``coverage.py --report-only --new-since ffff37a``, with the
exclusions of section 5. The following table gives the result.

==================================  ====================  ====================
Part of the RTL                     Lines                 Branches
==================================  ====================  ====================
Added or changed since release 1.0  643 of 643, 100.0 %   411 of 411, 100.0 %
Rest of the RTL                     3,016 of 3,036,       2,659 of 2,682,
                                    99.3 %                99.1 %
Total                               3,659 of 3,679,       3,070 of 3,093,
                                    99.5 %                99.3 %
==================================  ====================  ====================

An earlier partial run, of some testbenches and top-level lines only and on
an earlier RTL of the feature, gave 595 of 595 lines and 369 of 369 branches
of the new RTL.

Every line and branch of the new RTL was covered in the CI run, and each of
the nine cover points of intra-pulse Doppler was hit: the grouper points by
the grouper testbench and the top-level lines, the rotator points by the
rotator testbench and the status points by the status record testbench. Two
rotator testbench cases were added for it. ``report_limit`` holds every slot
at its clamps over the longest gate, so the 16-bit report count stops at
65,535, which no earlier case reached. ``group_saturates_near`` plays a pulse
past the last segment on delays 0 to 3, where the local time of build W
passes the largest ``m2`` and is clamped, which the random long pulse reaches
only on some seeds. The default arm of the sine table is excluded (section
5). The limit arms of the two clamp functions of
``prt_tap_rotator_channel.sv`` are excluded, because the simulator never
counts an arm that ends in ``return``. A function with every arm taken
showed zero on those arms, while the rotator testbench counts over 300,000
rotated saturations, each checked against the model.

7.2 Still-set hold
------------------

The still-set hold changed ``taps/prt_tap_rotator.sv`` and
``taps/prt_tap_rotator_lane.sv`` since commit ``639ead6``. Every changed line
and branch must be covered, and the two cover points of the hold must be
hit, as must ``taps_rotator_group_limit``, which only a moving set can now
reach.

The rotator testbench of both builds was run through ``coverage.py --only
rotator_w,rotator_m``, and the 52 top-level lines of intra-pulse Doppler
(``top_doppler_*``, ``top_update_time_doppler_*`` and
``top_latency_doppler_*``) were run under Verilator with the cover bind
files by the runner, as the coverage run starts it, into the same folder.
So were 17 of the 30 lines of the hold probes: every build W line but
``top_hold_copy_swap_w``, and ``top_hold_shortest_pri_m``,
``top_hold_swap_to_moving_m`` and ``top_hold_swap_to_still_m``. Every one of
these runs passed. The other 11 build M lines did not run to their end,
because the run was held while the CI time was measured, and give no
figures here. The two lines of ``top_hold_copy_swap`` joined the test list
after the run was started. The data were merged by ``coverage.py --report-only --new-since
639ead6``. The other unit testbenches and top-level lines were not run, so
only the figures of the rotator files are given.

The following table gives the figures of the rotator files.

======================================  ====================  ====================
Part of the RTL                         Lines                 Branches
======================================  ====================  ====================
Lines changed since ``639ead6``         no line point         10 of 10, 100.0 %
``taps/prt_tap_rotator.sv``             69 of 69, 100.0 %     53 of 53, 100.0 %
``taps/prt_tap_rotator_lane.sv``        54 of 54, 100.0 %     24 of 24, 100.0 %
``taps/prt_tap_rotator_channel.sv``     101 of 101, 100.0 %   2 of 2, 100.0 %
======================================  ====================  ====================

Verilator records an ``if`` in a clocked block as branch points only, and
no point on a continuous assignment, so the changed lines carry no line
point. Their 10 branches are the two arms of each of the five new register
enables of the lane, and the hold arm was taken in both builds. The update
issue and the still flag are continuous assignments. Both values of the
still flag are shown by the cover points below, and the rotator testbench
checks the write strobe of every tap in every clock. The
high-half arms of the two half-select functions of
``prt_tap_rotator_channel.sv`` were left uncovered in the CI run of section
8.3 as well, and are now excluded (section 5).

The following table gives the count of each cover point and the lines that
hit it.

=====================================  ======  ==============================================
Cover point                            Count   Hit by
=====================================  ======  ==============================================
``taps_rotator_group_limit``           34,412  ``unit_rotator_w``, ``unit_rotator_m``,
                                               ``top_hold_group_limit_w``
``taps_rotator_still_after_moving``    48      ``unit_rotator_w``, ``unit_rotator_m``,
                                               ``top_doppler_swap_w``, ``top_doppler_swap_m``,
                                               ``top_doppler_probe_swap_to_still_w``,
                                               ``top_doppler_probe_swap_to_still_m``,
                                               ``top_hold_swap_to_still_w``,
                                               ``top_hold_swap_to_still_m``,
                                               ``top_hold_shortest_pri_w``,
                                               ``top_hold_shortest_pri_m``,
                                               ``top_hold_disable_swaps_w``,
                                               ``top_hold_empty_set_w``,
                                               ``top_hold_feature_off_w``,
                                               ``top_hold_group_limit_w``,
                                               ``top_hold_lock_loss_w``
``taps_rotator_moving_after_still``    24      ``unit_rotator_w``, ``unit_rotator_m``,
                                               ``top_doppler_swap_w``, ``top_doppler_swap_m``,
                                               ``top_hold_swap_to_moving_w``,
                                               ``top_hold_swap_to_moving_m``,
                                               ``top_hold_disable_swaps_w``,
                                               ``top_hold_empty_set_w``
=====================================  ======  ==============================================

In the rotator testbench, ``taps_rotator_group_limit`` is hit by the cases
``group_saturates`` and ``group_saturates_near``, each of which plays one
moving set for 66,000 clocks. In the CI run of section 8.3, before the hold,
its count of 1,804 was that of these two cases alone. At the top level
``top_hold_group_limit_w`` reaches it with two markers 73,702 clocks apart
around a quiet time, and no other line of this section reaches it.

7.3 Continuous-wave mode
------------------------

Each cover point of continuous-wave mode in section 4 must be hit. The
unit testbenches that test the mode were run through ``coverage.py
--skip-test-list --only`` with the benches ``timing``, ``host``,
``ingress_w``, ``agc`` and ``taps_smoke_w``, and the three coarse delay
lines ``coarse_cw_1``, ``coarse_cw_2`` and ``coarse_cw_reset`` were run by
the runner under Verilator with the cover bind files, into the same folder.
Every run passed. The data were merged by ``coverage.py --report-only``.
The timing, host, ingress and AGC benches ran on the RTL of commit
``9e5b59d``, and the tap bank and coarse delay runs on that of commit
``3220be7``, in which the tap bank joined. The other testbenches and the
top-level lines were not run, so no line or branch figure is given here,
and the top-level CW tests were not yet in the test list.

The following table gives the count of each point and the runs that hit
it.

==================================  =====  ========================================
Cover point                         Count  Hit by
==================================  =====  ========================================
``timing_cw_trigger_update``        12     ``unit_timing``
``timing_cw_internal_update``       12     ``unit_timing``
``timing_cw_flywheel_update``       6      ``unit_timing``
``timing_cw_offset_early``          6      ``unit_timing``
``timing_cw_offset_late``           2      ``unit_timing``
``timing_cw_gate_stop``             4      ``unit_timing``
``timing_cw_drain_disable``         2      ``unit_timing``
``timing_cw_drain_lock_lost``       2      ``unit_timing``
``ingress_cw_gate_open``            4      ``unit_ingress_w``
``ingress_cw_update_join``          2      ``unit_ingress_w``
``ingress_cw_update_join_delayed``  4      ``unit_ingress_w``
``ingress_cw_gate_stop``            2      ``unit_ingress_w``
``ingress_cw_gate_stop_delayed``    2      ``unit_ingress_w``
``host_reject_mode``                2      ``unit_host``
``host_reject_step_cw``             6      ``unit_host``
``host_reject_range_cw_clutter``    4      ``unit_host``
``host_reject_range_notice``        2      ``unit_host``
``host_cw_accepted``                14     ``unit_host``
``coarse_cw_join``                  106    ``coarse_cw_1``, ``coarse_cw_2``,
                                           ``coarse_cw_reset``
``agc_cw_peak_restart``             8      ``unit_agc_cw``
``agc_cw_cpi_start``                8      ``unit_agc_cw``
``taps_cw_move_up``                 1,117  ``unit_taps_cw_w``, ``unit_taps_cw_reset_w``,
                                           ``unit_taps_cw_pulsed_w``
``taps_cw_move_down``               759    As above
``taps_cw_move_same``               44     As above
``taps_cw_spare_fill``              3,917  As above
``taps_cw_first_word_carried``      329    As above
``taps_cw_pending_taken``           1,440  As above
``taps_cw_write_at_switch``         480    As above
==================================  =====  ========================================

The counts of the timing, ingress and host points are those of two runs of
each bench, because the coverage run starts each unit bench once for the
bench and once for its line of the test list. ``host_reject_range_notice``
needs a trigger-sourced CW scene whose gate delay plus D is below
``CW_NOTICE_MIN_CLOCKS`` (27), and the host testbench loads such a scene.
``taps_cw_move_same`` counts exchanges of
taps whose new delay and lane offset equal the old ones, which includes the
taps of invalid slots in both sets.

After the top-level CW tests joined the test list, six of them were run
under Verilator with the bind files on the RTL of commit ``74fce54``.
``top_cw_taps_move_w``, ``top_cw_swap_w`` and ``top_cw_agc_w`` passed.
Together they hit every tap bank, AGC and coarse delay point of the table
again, as well as MODE, the CW STEP and clutter rejections, the trigger
update and both trigger offsets. They reach no gate stop, drain, flywheel
or internal update and no rejection for too little notice. ``top_cw_internal_w``, ``top_cw_drain_w`` and
``top_cw_offset_w`` failed, and failed the same way in the simulator, so
their counts are not used here.

7.4 Lines changed for version 1.2
---------------------------------

The CI run of version 1.2 left four points of the lines changed since commit
``d6300b5`` uncovered: the two saturation arms of the CW trigger offset in
``timing/prt_flywheel.sv``, the saturation of its clock count, and the
saturation of the report age in ``taps/prt_tap_rotator.sv``. The offset and
the report age cannot reach their limits within the scene rules, so both are
excluded with their reasons (section 5). The clock count saturates when no
pulse is decided for 131,071 clocks, which happens while the block is
armed. ``top_cw_source_swap`` gives its first trigger 135,000 clocks after
the enable for this reason (section 3.15). ``status_two_held`` was added
for the status unit holding two set headers.

These points were checked on a partial run, not on the whole coverage set.
``top_cw_source_swap_w`` was run by the runner under Verilator with the
cover bind files, as the coverage run starts it, and the unit benches
``timing``, ``status``, ``agc``, ``rotator_w`` and ``rotator_m`` through
``coverage.py --skip-test-list --only``, into one folder, on the RTL of
commit ``6733736``. Every run passed. ``coverage.py --report-only
--new-since d6300b5`` on that folder found none of the four points
uncovered. The saturation arm of the clock count was taken in 5,666 clocks
of the top line, and ``status_two_held`` was hit 580 times there and 28
times in each run of the status bench. ``top_cw_source_swap_m``, run the
same way before the flywheel update of scene C was added, gave the same two
counts. The following table gives the other figures of the partial run,
which cover only the units that it reaches and are no measure of the whole
RTL.

===========================  ====================  ====================
Part                         Lines                 Branches
===========================  ====================  ====================
Changed since ``d6300b5``    257 of 262, 98.1 %    226 of 245, 92.2 %
Rest                         2,692 of 3,531,       2,131 of 2,968,
                             76.2 %                71.8 %
===========================  ====================  ====================

The whole coverage set (``coverage.py --jobs 2``) was started with these
changes and stopped during its builds, which took about 4 GB, more than
the share of the machine's memory that could be given to it. The figures of
the changed lines against the rest over the whole set are therefore not
measured.

7.5 Integer-delay steps
-----------------------

The RTL of the steps is taken as every line added or changed since commit
``b2ffcbc``, the package change that started them. Its lines and branches
must be covered as those of the rest of the RTL are, and the seven cover
points of the steps in section 4 (``group_keyed_next_sample`` and the six
``taps_step_*`` points) must be hit.

The grouper testbench (``group_w``), the rotator testbench (``rotator_w``)
and the tap bank smoke cases (``taps_smoke_w``, with the lines
``unit_taps_steps_w`` and ``unit_taps_cw_steps_w``) were run through
``coverage.py --only rotator_w,group_w,taps_smoke_w --new-since b2ffcbc`` on
the RTL before the step cancel (commit ``efd7bce``). Every run passed, and
every one of the seven cover points was hit. The following table gives
their counts.

=============================  =====
Cover point                    Count
=============================  =====
``group_keyed_next_sample``    8,186
``taps_step_up``               83
``taps_step_down``             100
``taps_step_skipped``          5
``taps_step_turn_off``         28
``taps_step_twice``            94
``taps_step_several``          79
=============================  =====

The following table gives the line and branch figures of that run, with the
exclusions of section 5. They cover only the files that these three
testbenches reach (the grouper, the tap bank and the common modules that
they hold) and are no measure of the whole RTL.

===========================  ====================  ====================
Part                         Lines                 Branches
===========================  ====================  ====================
Changed since ``b2ffcbc``    246 of 246, 100.0 %   187 of 187, 100.0 %
Rest                         978 of 983, 99.5 %    699 of 702, 99.6 %
===========================  ====================  ====================

Before the exclusions the run left four lines and four branches of the
changed RTL uncovered, all of them limit arms of the two clamp functions
of a step update in ``prt_tap_rotator_channel.sv`` (``clamp32`` and
``clamp_step``). Both end in ``return``, which the simulator never counts,
as for the clamp functions already excluded, so both were excluded with
that reason. The rotator testbench counts 1,300 saturations of step
updates, each checked against the model.

The whole coverage set (``coverage.py --jobs 3 --new-since b2ffcbc``, as
``make coverage`` runs it with ``JOBS=3``) was started on the merged RTL with
the step cancel (commit ``a52a7b6``), at a load average of 20 to 39 on the
8-core machine, and was terminated from outside the run some 30 minutes
later, before its top-level lines had written any data. The
unit benches ``group_m``, ``group_smoke_m``, ``taps_m`` and
``taps_smoke_m`` had finished, but for the ``cw_cancel`` run of
``taps_smoke_m``, which was terminated with the run and wrote no data, as
was the build of ``taps_w``. Their data, merged with
``--report-only``, hit ``group_keyed_next_sample`` and four of the six step
points in build M, and ``taps_step_twice`` and ``taps_step_several`` were
not hit there.

The coverage step of the CI run of commit ``530d008`` (``bash .ci/run`` in
a fresh clone with an empty HOME on 8 cores, section 8) then ran the whole
set, and ``coverage.py --report-only --new-since b2ffcbc`` read its data.
Every cover point but the excluded one was hit, 105 of 106, the seven of
the steps with the counts of the following table.

=============================  ======
Cover point                    Count
=============================  ======
``group_keyed_next_sample``    22,388
``taps_step_up``               253
``taps_step_down``             256
``taps_step_skipped``          39
``taps_step_turn_off``         68
``taps_step_twice``            115
``taps_step_several``          114
=============================  ======

The following table gives the line and branch figures of that run.

===========================  ======================  ======================
Part                         Lines                   Branches
===========================  ======================  ======================
Changed since ``b2ffcbc``    324 of 324, 100.0 %     259 of 259, 100.0 %
Rest                         3,827 of 3,847, 99.5 %  3,216 of 3,235, 99.4 %
Whole RTL                    4,151 of 4,171, 99.5 %  3,475 of 3,494, 99.5 %
===========================  ======================  ======================

That run still held the two full-range Doppler lines at the format's
velocities in the coverage set, which a later commit leaves out with the
other accuracy lines, so the figures of the final commit were not measured
separately.

8 CI run time
=============

``bash .ci/run`` installs what the checks use and runs ``make ci`` with
``JOBS`` set to the number of cores. ``make ci`` starts the six steps (lint,
elab, test, coverage, formal and mutants) in one make with ``JOBS`` job
slots, so the long runs of one step overlap the short runs and the tails of
the others. Each runner (``dv/run_tests.py``, ``dv/coverage/coverage.py``,
``formal/run.py`` and ``dv/mutants/mutants.py``) runs its first job on the
slot that make started it with and takes a slot from the job server of make
for every further job at the same time, so at most ``JOBS`` builds, tests,
proofs and mutant rows run at once. A build holds one slot and compiles with
two jobs. The output of the steps is interleaved line by line, and each
runner prints its results as one block. When a step fails, the run goes on
to the end of every other step and then fails.

Within a step a free slot takes the ready job with the most CPU time ahead
of it, from the cost table ``dv/tests/costs.txt``: a test, a proof or a
mutant row by its own cost, and a build by its own cost and that of its
longest test. The tests of a bench start as soon as it is built. A test
timed only in the simulator takes that time under Verilator, scaled by the
ratio over the tests timed in both, and a test missing from the table takes
the cost of the like tests of its bench (the same case, or the same case
name but for a final number). ``make ci RECORD_COSTS=1`` writes the CPU time
of every job of the run into the table. Verilator and the simulator compile
through a compiler cache in the build folder, which a fresh clone starts
without, so the cache helps only between the builds of one run, where they
share the Verilator run-time library and the testbench sources.

8.1 Version 1.0
---------------

The following table gives the time of each step in one run of
``bash .ci/run`` on 2 cores (under ``taskset -c 6,7``, so ``JOBS=2``), from a
fresh clone with an empty home folder, in minutes and seconds, with the steps
one after another. Every step passed in that run.

========  ==================  ==========
Step      Target              2 cores
========  ==================  ==========
Lint      ``make lint``       0:09
Elab      ``make elab``       under 0:01
Test      ``make test``       23:14
Coverage  ``make coverage``   21:05
Formal    ``make formal``     4:11
Mutants   ``make mutants``    0:33
Total     ``bash .ci/run``    49:12
========  ==================  ==========

The whole run also took 18:50 on 8 cores (``JOBS=8``), from a fresh clone
with an empty home folder, with every step passing.

8.2 Version 1.1, estimated
--------------------------

The run time of version 1.1 under the schedule above has not been measured.
With the steps one after another, one run of ``bash .ci/run`` on the 2-core
CI machine took 4,073 s to the end of the mutant step, and one run on 8 cores
took 28 minutes in ``make test`` alone, on a machine loaded by layout jobs.

The estimate below starts from the CPU time of each job (user and system
time of the process and every process below it, as each runner writes it to
``usage.tsv``). The jobs were timed in sample runs of the runners with at
most three jobs at a time, on an 8-core machine that other jobs kept at a
load average of 22 to 38. The following jobs were timed:

- in the simulator, 92 of the 198 tests of ``make test``: every unit and
  coarse delay test, 34 of the 99 directed top-level tests (every third of
  each build), 4 of the 16 full-range scene lines, one of the eight
  200-scene lines, 6 tests of intra-pulse Doppler, and every bench build;
- under Verilator with coverage, the harness build of W, 6 top-level tests
  and 5 unit benches;
- all 19 proof tasks, the simulation of their properties, lint and elab;
- 4 mutant rows, one of them proved by eqy.

Every other job took the cost of a timed job of its kind:

- a top-level test, the mean of the timed tests of its build and kind
  (directed, full-range scene, CPI or 200-scene line);
- a test of intra-pulse Doppler, its wall time in an earlier run of four at a
  time on the same machine, times 0.26, the ratio of CPU to wall time
  of ``top_full_doppler_wide_w``, which was timed in both runs;
- a top-level test under Verilator with coverage, its time in the simulator
  times 0.31, the ratio over the tests timed in both, and the harness
  build of M as that of W;
- a coverage unit bench, the mean build of the timed benches with a
  testbench of the same language, and its runs as in the simulator;
- a mutant row, its bench build and test in the simulator, and a row proved
  by eqy as the one timed.

A model of both schedules then ran these jobs on 8 and on 2 workers, every
running job taking an equal share of the cores and a build using up to 1.7
of them. The old schedule runs the steps one after another, the test runner
with a pool of half as many build workers as test workers and its tests in
the order their benches were built, and the coverage unit benches in a pool
of their own beside the test list. The new one is that of this section.
CPU time on the shared machine came to about three times that of the CI
machine, so every figure was scaled by one factor, 0.30, set so that the
old schedule on 2 workers gives the 4,073 s of the CI machine.

The following table gives the CPU time of each step on the shared machine
and its share, and the wall time of each step of the old schedule in the
model, in minutes and seconds after scaling.

=============  ==================  ============  =====  =========  =========
Step           Target              CPU time (s)  Share  8 workers  2 workers
=============  ==================  ============  =====  =========  =========
Lint and elab  ``make lint elab``  71            0 %    0:21       0:21
Test           ``make test``       16,058        59 %   10:40      39:44
Coverage       ``make coverage``   8,748         32 %   5:38       21:38
Formal         ``make formal``     668           2 %    1:08       2:11
Mutants        ``make mutants``    1,461         5 %    1:20       3:58
Total          ``make ci``         27,006        100 %  19:07      67:53
=============  ==================  ============  =====  =========  =========

The following table gives the whole run in the model, in minutes and
seconds after scaling, against the limits of the requirements.

=============================  =========  =========
Schedule                       8 workers  2 workers
=============================  =========  =========
Steps one after another (old)  19:07      67:53
Steps side by side (new)       16:16      65:04
Limit                          30:00      100:00
=============================  =========  =========

The longest chain of one build and one test (the harness build of M in the
simulator and its longest full-range scene line) takes about a fifth of the
run on 8 workers, so both schedules are bound by the total CPU time on
either core count. The new schedule gains on 8 workers by filling the tail
of each step with the work of the next, and by running no more jobs than
cores, where the old one slowed the builds that the tests waited for. On 2
workers it gains only the tails. The coverage unit benches now compile at
``-O1``, which took 31 % off the build of the grouper bench and 16 % off
that of the noise bench against the default ``-Os``. Both ran no slower, and
the grouper bench wrote the same coverage data. The figures of the new
schedule include this, at the mean of the two.

The whole run from a fresh clone under the new schedule was not measured
on either core count. The estimate carries the error of the samples and of
the single scaling factor. Tests added to the list after the 4,073 s run
are in the model, so the factor, and every figure with it, is low by their
share.

8.3 Version 1.1, measured
-------------------------

One run of ``bash .ci/run`` on 8 cores (``JOBS=8``), from a fresh clone with
an empty build folder, compiler cache and home folder, took 42 minutes 4
seconds (2,524 s), with every step passing: 207 tests, 21 proof and cover
tasks, coverage and 38 resolved mutant rows. Three simulations of a run
stopped just before it went on beside it for its first 11 minutes, so the
figure is an upper bound. The steps ran side by side, so no time per step
is given. The run misses the 30-minute target, and the run on 2 cores was
not measured (Known issues).

The estimate of section 8.2 assumed that the 4,073 s run of the CI machine
used 2 cores. The figure measured here matches a CI machine of 8 cores
instead. The full-range scene lines 1 to 7 of each build and lines 1 to 7
of the 200-scene W test run under ``make accuracy`` with the 16 lines of
intra-pulse Doppler, and line 0 of W stays in ``make test``. These lines
were taken to run five times slower than in version 1.0 because the
coefficient rotators are evaluated in every clock. Section 8.6 shows that
this was wrong.

8.4 CPU time by step
--------------------

Every runner of the run of section 8.3 wrote the CPU time of each of its
jobs to ``usage.tsv``. The following table gives the CPU time of each step
in that run of ``bash .ci/run`` and the time from the start of the run to
the end of the step. The three simulations of the stopped run are left out.

===================================  ============  ====================  ==========
Step                                 CPU time (s)  Jobs                  Ended (s)
===================================  ============  ====================  ==========
Lint and elab                        65            4                     about 80
Test                                 8,265         34 builds, 207 tests  2,067
Coverage, unit benches               2,906         27 builds, 65 runs    1,062
Coverage, test list under Verilator  5,168         7 builds, 174 tests   2,470
Formal                               571           21 tasks              235
Mutants                              1,418         38 rows               1,882
Total                                18,393                              2,524
===================================  ============  ====================  ==========

The jobs used 91 % of what 8 cores give in 2,524 s, so the run is bound by
its CPU time. On 2 cores it needs at least half the total, 9,197 s, and the
coverage report of 54 s after the last run, some 154 minutes in all. Four
rotator mutants proved by eqy took 1,112 s of the mutant step, and the
Verilator builds of the two harnesses with coverage took 551 s (W) and
640 s (M).

8.5 Cuts of CPU time
--------------------

Three changes cut the CPU time of the coverage step and keep every check.

A test leaves the coverage run when the figures of the run without it are
exactly the same, which means the lines and branches hit and in total of
every RTL file and the cover points hit. The tests still run in
``make test``, or in ``make accuracy`` for the lines that it holds. ``dv/coverage/left_out.txt`` lists them, and
``python3 dv/coverage/coverage.py --with-left-out`` runs them as well and
fails when the figures without them differ. Leaving a test out can only
lower the figures. A later change of the RTL whose lines only a left-out
test reaches therefore fails the coverage run of CI only when a cover point
is missed or a total falls below its goal of 90 %, and a smaller drop shows
only in a run with ``--with-left-out`` (Known issues).

The tests were picked longest first, among those that take more than 2 s
under Verilator, on the per-test data of two runs of ``bash .ci/run``, and
``coverage.py --report-only`` found the figures the same without them on
that data. The first pass, on the run of section 8.3, took only tests that
do not turn on intra-pulse Doppler:

``top_agc_auto_clutter_m``, ``top_agc_auto_clutter_w``, ``top_agc_auto_m``,
``top_agc_auto_w``, ``top_axil_after_reset_mid_scene_m``,
``top_axil_after_reset_mid_scene_w``, ``top_bad_desc_mid_cpi_m``,
``top_bad_desc_mid_cpi_w``, ``top_clutter_correlation_m``,
``top_coarse_d0_m``, ``top_coarse_d0_w``, ``top_coarse_d16383_m``,
``top_coarse_d16383_w``, ``top_coarse_d16384_m``, ``top_coarse_d16384_w``,
``top_coarse_d1_m``, ``top_coarse_d1_w``, ``top_dc_offset_m``,
``top_desc_rejects_m``, ``top_desc_rejects_w``, ``top_disable_new_scene_m``,
``top_disable_new_scene_w``, ``top_doorbell_after_reset_m``,
``top_doorbell_after_reset_w``, ``top_doorbell_bank_in_use_m``,
``top_doorbell_bank_in_use_w``, ``top_doorbell_busy_m``,
``top_doorbell_busy_w``, ``top_early_after_enable_m``,
``top_early_after_enable_w``, ``top_enable_toggle_m``,
``top_enable_toggle_w``, ``top_envelope_late_burst_m``,
``top_envelope_late_burst_w``, ``top_first_scene_m``,
``top_full_scale_taps_m``, ``top_full_scale_taps_w``,
``top_full_scenes_m_0``, ``top_full_scenes_w_0``, ``top_gain_step_m``,
``top_gain_step_w``, ``top_group_corners_m``, ``top_group_corners_w``,
``top_ingress_faults_m``, ``top_ingress_faults_w``, ``top_jitter_quiet_m``,
``top_jitter_quiet_w``, ``top_latency_m``, ``top_latency_w``,
``top_lock_loss_trigger_train_m``, ``top_lock_loss_trigger_train_w``,
``top_lock_lost_rearm_m``, ``top_lock_lost_rearm_w``,
``top_log_overflow_m``, ``top_log_overflow_w``,
``top_log_read_while_filling_m``, ``top_log_read_while_filling_w``,
``top_moving_targets_2_m``, ``top_moving_targets_2_w``,
``top_moving_targets_m``, ``top_moving_targets_w``, ``top_phase_error_m``,
``top_phase_error_w``, ``top_rearm_trigger_train_m``,
``top_rearm_trigger_train_w``, ``top_record_after_lock_loss_m``,
``top_record_after_lock_loss_w``, ``top_record_snapshot_m``,
``top_record_snapshot_w``, ``top_reset_mid_fetch_m``,
``top_reset_mid_fetch_w``, ``top_reset_mid_pulse_m``,
``top_reset_mid_pulse_w``, ``top_reset_output_quiet_m``,
``top_rms_error_12_m``, ``top_rms_error_12_w``,
``top_scene_change_clutter_m``, ``top_scene_change_clutter_w``,
``top_scene_change_m``, ``top_scene_change_w``,
``top_scene_first_after_drain_m``, ``top_scene_first_after_drain_w``,
``top_scene_first_after_lock_loss_m``,
``top_scene_first_after_lock_loss_w``, ``top_shortest_pri_m``,
``top_shortest_pri_w``, ``top_step_new_pri_m``, ``top_step_new_pri_w``,
``top_trigger_faults_m``, ``top_trigger_faults_w``, ``top_update_time_m``,
``top_update_time_w``, ``top_window_limit_m``, ``top_window_limit_w``,
``top_zero_velocity_m``, ``top_zero_velocity_w``.

The second pass, on the 8-core run of the tree with the hold of still sets in
the rotators and the top-level tests of that hold, left out 81 more:

``top_axil_after_reset_m``, ``top_axil_same_clock_m``,
``top_doppler_chirp_m``, ``top_doppler_chirp_w``, ``top_doppler_d0_m``,
``top_doppler_d0_w``, ``top_doppler_extended_m``,
``top_doppler_extended_w``, ``top_doppler_keys_m``, ``top_doppler_keys_w``,
``top_doppler_probe_busy_m``, ``top_doppler_probe_drift_m``,
``top_doppler_probe_drift_w``, ``top_doppler_probe_envelope_drain_m``,
``top_doppler_probe_envelope_m``, ``top_doppler_probe_envelope_w``,
``top_doppler_probe_lock_rearm_m``, ``top_doppler_probe_long_gate_m``,
``top_doppler_probe_long_gate_w``, ``top_doppler_probe_long_products_m``,
``top_doppler_probe_long_products_w``, ``top_doppler_probe_moments_m``,
``top_doppler_probe_quick_rearm_m``, ``top_doppler_probe_quick_rearm_w``,
``top_doppler_probe_rate_limits_m``, ``top_doppler_probe_rate_limits_w``,
``top_doppler_probe_rearm_cpi_m``, ``top_doppler_probe_rearm_cpi_w``,
``top_doppler_probe_shift_range_m``, ``top_doppler_probe_shift_range_w``,
``top_doppler_probe_step_swap_m``, ``top_doppler_probe_step_swap_w``,
``top_doppler_probe_swap_saturation_m``,
``top_doppler_probe_swap_saturation_w``,
``top_doppler_probe_swap_to_still_m``,
``top_doppler_probe_swap_to_still_w``, ``top_doppler_radial_m``,
``top_doppler_radial_w``, ``top_doppler_reset_m``, ``top_doppler_reset_w``,
``top_doppler_saturation_m``, ``top_doppler_saturation_w``,
``top_doppler_swap_m``, ``top_doppler_swap_w``, ``top_doppler_zero_m``,
``top_doppler_zero_w``, ``top_full_doppler_wide_m``,
``top_full_doppler_wide_w``, ``top_hold_disable_swaps_m``,
``top_hold_disable_swaps_w``, ``top_hold_empty_set_m``,
``top_hold_empty_set_w``, ``top_hold_feature_off_m``,
``top_hold_feature_off_w``, ``top_hold_group_limit_m``,
``top_hold_group_limit_w``, ``top_hold_lock_loss_m``,
``top_hold_lock_loss_w``, ``top_hold_one_channel_m``,
``top_hold_one_channel_w``, ``top_hold_one_lsb_m``, ``top_hold_one_lsb_w``,
``top_hold_one_tap_m``, ``top_hold_one_tap_w``, ``top_hold_phase_moment_m``,
``top_hold_phase_moment_w``, ``top_hold_reference_rate_m``,
``top_hold_reference_rate_w``, ``top_hold_reset_mid_pulse_m``,
``top_hold_reset_mid_pulse_w``, ``top_hold_shortest_pri_w``,
``top_hold_swap_to_moving_m``, ``top_hold_swap_to_moving_w``,
``top_hold_swap_to_still_m``, ``top_hold_swap_to_still_w``,
``top_latency_doppler_m``, ``top_latency_doppler_w``,
``top_range_doppler_m``, ``top_range_doppler_w``,
``top_update_time_doppler_m``, ``top_update_time_doppler_w``.

``model_check``, ``unit_taps_c1_w`` and ``unit_taps_c1_m`` leave the run as
well, because they write no coverage data. The model check holds no RTL, and
the coverage hook binds only to ``prt_top``. The coverage run keeps the unit
benches, the coarse delay and geometry queue tests and the 12 top-level
tests that are not listed.

The grouper benches of the coverage flow (``group_smoke_w``,
``group_smoke_m``, ``group_cov_w`` and ``group_cov_m``) compile their model
at ``-O0`` instead of ``-O1``, with the same coverage data in every run.
Benches of one top and the same options verilate to the same model, so
``taps_smoke_w`` and ``taps_smoke_m`` now build after ``taps_w`` and
``taps_m`` and take their objects from the compiler cache.

The following table gives the CPU time that each change saved, in the run
in which it was measured.

=====================================  ==========  =========================================
Change                                 Saved (s)   Measured
=====================================  ==========  =========================================
96 top-level tests left out            3,085       their runs under Verilator in section 8.3
81 more top-level tests left out       1,462       their runs under Verilator in the later
                                                   8-core run
3 tests with no coverage data          164         their builds and runs in section 8.3
Grouper benches at ``-O0``             474         builds and runs in the later 8-core run
                                                   against section 8.3: 365 s against 640 s
                                                   (``group_smoke_m``), 154 s against 270 s,
                                                   137 s against 217 s and 75 s against 79 s
Benches of one model built in turn     155         ``taps_smoke_w`` took 23 s from the cache
                                                   in the later run, 178 s in section 8.3
Total                                  5,340
=====================================  ==========  =========================================

At ``-O0`` the grouper bench with a C++ harness (``group_m``) ran ten times
slower (176 s against 18.5 s for its two runs), and ``clutter_m`` built no
faster and ran three times slower, both timed by ``coverage.py --only``, so
every other bench stays at ``-O1``.

The later 8-core run took 2,413 s with the first pass of left-out tests. Its
coverage step took 5,250 s of CPU time against 8,074 s in the run of section
8.3, 2,356 s in the unit benches and 2,894 s in the test list of 103 tests.
The 207 tests that both runs share took 17 % more CPU time in the simulator
in the later run, so the CPU time of a job on this machine varies by that
much with the load beside it, and the figures of this section carry that
error. The runs with the second pass are given in section 8.6.

8.6 Version 1.1, final
----------------------

The hold of a still set in the coefficient rotators (Tap Bank
specification, section 11.2) was made to bring the top-level tests back to
the speed of version 1.0, on the assumption of section 8.3. Measured, the
rotators were never the main cost, because the simulator evaluates only the
logic whose inputs change, and the hold gains little:

- ``top_rms_error_200_w_0`` took 185 s of CPU time with the rotator lanes
  removed from the build and 208 s with them, on commit ``639ead6``;
- ``top_jitter_quiet_m`` took 61.1 s of CPU time with the hold and 80.1 s
  without it, the two run side by side;
- release 1.0 ran ``top_full_scenes_m_0`` (831,573 clocks) in 541 s of wall
  time on the loaded machine, about as fast as version 1.1 there;
- a sampling profile of one top-level test put some 41 % of its time in the
  compiled design, and little in the harness and the model.

The lines of section 8.3 ran on a loaded machine, where a job took about
three times the CPU time of a quiet one (section 8.2). Three cuts of CPU time were made to the per-landing CI, and every
check that they move runs under a make target of its own:

- the coverage run leaves out 177 top-level tests whose figures the other
  tests give (section 8.5);
- the five mutant rows that only a proof resolves (rows 17, 35, 36, 38 and
  47) run under ``make mutants-prove`` (section 9.4), and ``make mutants``
  reports them as left to that target. Their proofs took some 1,100 s of
  the 1,418 s of CPU time of the mutant step in section 8.4;
- ``top_full_scenes_m_0``, ``top_phase_error_w`` and ``_m`` and the four
  ``top_moving_targets_*`` tests run under ``make accuracy`` with the other
  full-range lines (section 3.12). CI keeps ``top_full_scenes_w_0``, which
  measures the NRMSE and carrier phase targets, ``top_rms_error_200_w_0``
  and ``top_range_doppler_*``.

The following table gives the runs of ``bash .ci/run`` since section 8.3,
each from a fresh clone with an empty build folder, compiler cache and home
folder, and with every step passing. The run on 2 cores ran under
``taskset -c 0,1`` (so ``JOBS=2``) while layouts and accuracy lines ran on
the other six cores. The runs on 8 cores had the machine to themselves.

===========  ==================================  =====  ==========  ========================
Commit       Tree                                Cores  Time        Checks
===========  ==================================  =====  ==========  ========================
``52aa96c``  Final, later documents              8      14:20       Same as ``9256080``
``9256080``  Final, with the four-state tests    8      15:57       232 tests and 2 known
                                                                    failures, 21 proofs, 36
                                                                    mutant rows killed and
                                                                    2 waived
``e8c4317``  Final, before the four-state        2      48:42       230 tests, 21 proofs,
             tests                                                  36 mutant rows killed
                                                                    and 2 waived
``cad48ab``  Hold and first pass of left-out     8      40:13       235 tests, 21 proofs,
             tests, with the proofs and the                         41 mutant rows resolved
             lines above in CI
===========  ==================================  =====  ==========  ========================

The final runs meet the targets of 30 minutes on 8 cores and 100 minutes on
2 cores. The 2-core run used 5,800 s of CPU time: 3,103 s in ``make test``
(34 builds, 230 tests), 1,373 s in the coverage unit benches, 804 s in the
coverage test list (4 builds, 24 tests), 282 s in the proofs and some 150 s
in the mutant rows. The machine had been restarted before these runs, and
the same jobs took about half the CPU time of section 8.4, so part of the
gain is the machine's. ``top_full_scenes_w_0`` took 189 s of CPU time in the
2-core run, and 346 s on the same RTL in an earlier run of the accuracy
lines on the loaded machine.

8.7 Version 1.2
---------------

The full CI of version 1.2 (``bash .ci/run``) was run once from a fresh
clone of commit ``0a89dd5`` in an empty folder, with an empty HOME and
compiler cache, nothing else running on the 8 cores, and ``JOBS`` at 8. It
took 1,361 s (22 minutes 41 seconds), against the target of 30 minutes,
and every step passed. The following table gives the result of each step.

==========  ==============================================================
Step        Result
==========  ==============================================================
lint        Both builds clean, mutant table with no stale row
elab        No latch, loop, undriven or multiply driven net in W and M
test        271 passed, 0 failed, 7 known failures (Known issues, items
            17, 26 and 29)
coverage    57 test runs passed, 99.4 % lines, 99.2 % branches, 97 of 98
            cover points hit and one excluded
formal      26 of 26 proof and cover tasks, 9 of 9 harnesses in the
            simulator
mutants     46 killed, 2 waived, 7 left to ``make mutants-prove``
==========  ==============================================================

The CW and long-gate lines add some 1,900 s of CPU time to the test step,
with ``top_cw_still`` and ``top_cw_doppler`` at 275 to 341 s each.

The CI of the final RTL was started on 2 cores from a fresh clone of
``2c1c6ca`` (RTL of ``347847c``), under ``taskset -c 0,1`` (so ``JOBS`` at
2), with an empty HOME and compiler cache. For its first 32 minutes the
full-range CW lines, layouts and netlist checks ran on the other six cores,
and after that nothing else ran. It was stopped after 69.5 minutes, because
it could not end within the time left for the change. By then lint and elab
had passed, and the coverage step had passed with 99.5 % of lines, 99.4 % of
branches and 98 of 99 cover points hit, one excluded. The test step had run
74 of its 290 lines, worth 6,061 of some 10,000 s of CPU time (9,509 s by
the cost table, which lacks the 14 new CW lines of about 490 s), and the
proofs had started. The rest of the test step alone needs some 3,900 s of
CPU time, at least 32 more minutes on 2 cores, and the proofs and the mutant
step come on top, so at the pace of this run the CI of version 1.2 takes
more than 100 minutes on 2 cores and misses that target (Known issues, item
36). The first 32 minutes shared the machine, so the run is not a
measurement as CI sees it. The test step is the cause. It takes some 10,000 s of CPU time, against 3,103 s in the 2-core run
of version 1.1 (section 8.6), and the ``top_cw_*`` lines and
``top_full_scenes_w_0`` take some 3,000 s of it.

The CI was then run once more from a fresh clone of ``f544c6b`` (RTL of
``347847c``) with an empty HOME and compiler cache, nothing else running on
the 8 cores, and ``JOBS`` at 8. It took 1,594 s (26 minutes 34 seconds),
against the target of 30 minutes, and every step passed: lint and elab
clean, 285 tests passed, 0 failed and 9 known failures (Known issues, items
17, 26, 29 and 33), coverage 99.5 % of lines and 99.4 % of branches with 98
of 99 cover points hit and one excluded, 26 of 26 proof and cover tasks and
9 of 9 harnesses in the simulator, and 46 mutant rows killed with 2 waived
and 7 left to ``make mutants-prove``. The lines changed since ``d6300b5``
are covered at 292 of 292 lines and 260 of 260 branches, against 99.4 % and
99.4 % for the rest (``coverage.py --report-only --new-since d6300b5`` on
the data of this run).

8.8 Lines outside the per-landing CI
------------------------------------

The 8-core run of ``f544c6b`` in section 8.7 recorded some 9,400 s of CPU
time in the ``usage.tsv`` files of its runners, which needs at least 79
minutes on 2 cores before any loss in packing the jobs. Two changes take
about 1,100 s off this, and every function checked by the per-landing CI
keeps a line there.

The first change moves the longest lines of ``make test`` to ``make long``,
with a shorter line of the same case in ``make test`` for each. The
200-scene W test gets none, because ``top_rms_error_12_w`` and ``_m``
already run its case on 12 scenes in CI. The following table gives the
lines and their CPU time, for the long lines from the 8-core run and for the
short lines from a run with two jobs at a load average of 10 to 14, in which
the long lines took 82 % of their time in the 8-core run.

=============================  =======  =================================  =======  ==================================
Line under ``make long``       CPU (s)  Line under ``make test``           CPU (s)  Shorter by
=============================  =======  =================================  =======  ==================================
``top_full_scenes_w_0``        192      ``top_full_scenes_short_w``        36       8 short scenes, against 25 that
                                                                                    start with a whole CPI
``top_rms_error_200_w_0``      77       ``top_rms_error_12_w``, ``_m``     37, 45   12 scenes, already in CI
``top_enable_toggle_w``        71       ``top_enable_toggle_short_w``      25       7 of the 20 toggles, from every
                                                                                    place
``top_enable_toggle_m``        101      ``top_enable_toggle_short_m``      27       As in W
``top_full_doppler_wide_w``    62       ``top_full_doppler_wide_short_w``  22       4 of the 10 scenes
``top_full_doppler_wide_m``    68       ``top_full_doppler_wide_short_m``  22       As in W
=============================  =======  =================================  =======  ==================================

The short lines run on new seeds and passed on the RTL of ``347847c``
with every output clock bit-exact with the bit-true model. ``make long``
passed all six long lines on the same RTL, and each gave the log of the
8-core run. On the final RTL (``f7134f8``) the short lines pass in the CI
runs of section 8.9, and ``make long`` passed all six long lines again. The following table gives the figures
of the short full-range lines against the targets of section 3.6.

=================================  ======  =======  ==========  =========  =================  ==================
Line                               Scenes  Clocks   NRMSE mean  NRMSE      Phase word and     Phase within the
                                                                worst      angle (RMS)        pulse (RMS)
=================================  ======  =======  ==========  =========  =================  ==================
``top_full_scenes_short_w``        8       176,629  0.0034 %    0.0059 %   0.0064°, 0.0104°   --
``top_full_doppler_wide_short_w``  4       103,182  0.0013 %    0.0021 %   0.0057°, 0.0097°   0.0074°
``top_full_doppler_wide_short_m``  4       84,033   0.0015 %    0.0017 %   0.0025°, 0.0057°   0.0051°
=================================  ======  =======  ==========  =========  =================  ==================

Two of the 8 scenes of ``top_full_scenes_short_w`` hold 2,048 contributions.
The rate bin remainder of the wide lines is 2.8·10^-4 RMS (W) and 1.5·10^-4
RMS (M) of the member amplitudes, against 5.4·10^-4 for a full bin, with no
segment above the bound for its offsets and rounding.
``top_enable_toggle_short_w`` and ``_m`` run 118,683 and 118,737 clocks.

The second change concerns the CW lines. ``top_cw_still_*`` and
``top_cw_doppler_*`` take 854 s of the test step but stay in ``make test``.
Each runs 200 updates at the shortest PRI of 3,840 clocks, the fewest that
give the hundreds of switches that these checks need, so no shorter line of
either case exists. They leave the coverage run instead, with
``top_cw_source_swap_m``, because on the data of the 8-core run the other
tests hit every line, branch and cover point of these five, by the rule of
section 8.5. That saves 656 s of the 1,710 s of the test list under
Verilator. ``top_cw_source_swap_w`` stays, because without both source-swap
lines ``timing/prt_flywheel.sv`` loses a point. The five lines, the short
lines and ``top_rms_error_200_w_0`` join ``dv/coverage/left_out.txt``, which
already held the other long lines, so ``coverage.py --with-left-out`` runs
every one of them. No row of the mutant table names a moved line.

The coverage step ran once on this tree, with three jobs and the options
``--with-left-out`` and ``--new-since d6300b5``, and passed. The test list
gave 260 passed, 0 failed and its known failures, every unit bench passed,
188 of the 191 left-out tests ran (the other three write no data), and the
figures without them were the same, so the final set gives them alone. The
tree holds the flywheel change for the CW run ends, which moves two branches
from the rest to the changed lines. The following table compares the figures
with the 8-core run of section 8.7.

==================================  =========================  ========================
Figure                              8-core run of ``f544c6b``  This run
==================================  =========================  ========================
Lines                               3,890 of 3,910 (99.5 %)    3,890 of 3,910 (99.5 %)
Branches                            3,260 of 3,279 (99.4 %)    3,260 of 3,279 (99.4 %)
Cover points                        98 of 99, one excluded     98 of 99, one excluded
Lines changed since ``d6300b5``     292 of 292                 292 of 292
Branches changed since ``d6300b5``  260 of 260                 262 of 262
==================================  =========================  ========================

In this run the test list of the final set took 900 s of CPU time, the
harness builds 607 s and the unit benches 1,312 s.

The following table gives the CPU time of each step in the 8-core run and
the estimate with both changes. The short lines are taken at their time
above divided by 0.82. Lint, elab and the simulation of the proof
properties are not recorded in ``usage.tsv``, and section 8.4 gives 65 s
for lint and elab.

==========================  ===========  ============  ============
Step                        ``f544c6b``  Change (s)    Estimate (s)
                            (s)
==========================  ===========  ============  ============
Test                        5,233        −572, +160    4,821
Coverage, unit benches      1,212        0             1,212
Coverage, harness builds    628          0             628
Coverage, test list         1,710        −656          1,054
Formal proofs               581          0             581
Mutants                     75           0             75
Total                       9,439        −1,068        8,371
==========================  ===========  ============  ============

On 2 cores the estimate needs 70 minutes for the recorded jobs and about a
minute more for lint, elab and the coverage report. The eight CW lines
merged since ``f544c6b`` (``top_cw_lock_arm_window``,
``top_cw_internal_disable``, ``top_cw_sat_end`` and ``top_cw_swap_drain``)
add some 156 s to the test step by the cost table and took 95 s in the
coverage run above, which brings the total to some 8,620 s. The CI should
then take about 75 minutes on 2 cores with the loss in packing, against the
target of 100. It has not been measured. The cost table gives 1,555 s to the
mutant rows, of which 1,398 s belong to the five rows that ``make mutants``
leaves to ``make mutants-prove``, and the mutant step took 75 s in the
8-core run.

8.9 Version 1.2, measured
-------------------------

The CI of commit ``8c37dd3``, which holds the final RTL (``f7134f8``), the
lines of section 8.8 and the CW lines added since, was run twice from a
fresh clone with an empty HOME and an empty build folder and compiler cache,
with nothing else running on the machine. The run on 2 cores was held to
cores 0 and 1, so ``.ci/run`` took JOBS=2. Every step passed in both runs,
and the following table gives their times.

=======  =========  =========================  ======================
Cores    Time       ``make test``              Target
=======  =========  =========================  ======================
8        15 min 16  292 passed, 0 failed       30 min
2        63 min 7   292 passed, 0 failed       100 min (limit 120)
=======  =========  =========================  ======================

Both runs gave the same results in every step. ``make test`` listed 9 lines
as known (section 3 and the Known issues), the coverage step passed with
99.5 % of lines (3,890 of 3,910), 99.4 % of branches (3,260 of 3,279) and
98 of 99 cover points hit with one excluded, the formal step passed 26 of
26 tasks and the properties of the 9 harnesses in the simulator, and
``make mutants`` killed 46 rows, with 2 waived and 7 left to ``make
mutants-prove``. On the data of the 2-core run, ``coverage.py --report-only
--new-since d6300b5`` gives 292 of 292 lines and 262 of 262 branches of the
RTL changed for version 1.2, against 99.4 % of the rest. The later commits
change the testbench's helpers and the documents only.

8.10 Version 1.3
----------------

The CI of commit ``530d008``, which holds the RTL and model of the
integer-delay steps, took 3,089 s on 8 cores with nothing else running
(Known issues, item 42). Its test and coverage steps took some 26,000 s of
CPU time, against some 8,600 s for the whole CI of version 1.2, and the
lines of the test list take 1.5 to 3 times their CPU time of version 1.2
(``top_cw_still_w`` 507 s against 275 s, ``top_coarse_d0_w`` 34 s against
24 s).

The lines below were profiled by sampling (``perf record``) in the
simulator, build W, on the 8-core machine while other jobs ran on it. The
following table gives the share of the samples in the model (the dv/model
sources and the maths library), in the rest of the testbench, and in the
simulator with the RTL that it compiled.

============================  ========  =====  =========  =============
Line                          Clocks    Model  Testbench  Simulated RTL
============================  ========  =====  =========  =============
``top_cw_still_w``            776,814   0.3 %  1.3 %      98.4 %
``top_cw_internal_w``         164,354   0.1 %  1.3 %      98.6 %
``top_steps_all_taps_w``      42,495    1.5 %  1.1 %      97.4 %
``top_full_scenes_short_w``   176,629   0.2 %  1.0 %      98.8 %
============================  ========  =====  =========  =============

The bit-true sample path of the model, with the rotator and the playback of
each tap's steps, is therefore no cause of the CI time, and it was left as
it is. Half of the testbench's share was the converter model, which seeded a
random generator on every clock. It now seeds it only for a periodic
stimulus, and gives the same stimulus group for group. Under Verilator with
coverage, ``top_cw_internal_w`` spends 16 % of its time in the library's
check of the assertion enables (``assertCtlGet`` and ``assertOnMask``) and
the rest in the RTL, with no function of the model above 0.4 %.

The following settings were each run side by side with the usual build on
the same line, and none of them is used:

- the simulator without ``--assert`` ran ``top_steps_all_taps_w`` in 36.6 s
  against 42.1 s, so the assertions take some 13 % of its time;
- the simulator with one simulation thread ran it in 66.3 s against 63.1 s,
  because it already simulates on one thread;
- the Verilator library at ``-O2`` in place of its ``-Os`` ran it in 12.5 s
  against 12.3 s under Verilator with coverage.

Run side by side at a load average of 17, ``top_cw_internal_w`` took 176 s
of CPU time in the simulator and 59 s under Verilator with coverage, and
``top_steps_all_taps_w`` 42 s and 12 s at a load average of 13. On the
quiet CI machine the simulator took 141 s for the first.

Every top-level line of the coverage run (95 lines) was then run under
Verilator with coverage on this machine, at a load average of 13 to 19, with
the table bench of the unit benches. By the rule of section 8.5, longest
first, 73 CW and integer-delay step lines leave the coverage run, because
the other lines and the table bench hit every line, branch and cover point
that they hit, and ``coverage.py --report-only`` over the same data gives
the same figures without them. They took 3,388 of the 3,831 s of the 95
lines in that run, and they all stay in ``make test``, or in ``make
accuracy`` for ``top_doppler_long_targets``. The other unit benches were not
run, so more lines may leave on the data of a whole coverage run.
``dv/tests/costs.txt`` holds the CPU times of this run and of five lines of
the simulator, which the load inflates by up to twice.

The following table gives the estimate of the whole CI from the CI run of
``530d008`` and these changes. The left-out lines are taken at 80 % of
their time above, the ratio of ``top_cw_internal_w`` under Verilator on the
quiet machine and in this run.

===========================================  ============
Part                                         CPU time (s)
===========================================  ============
Test and coverage steps of ``530d008``       26,000
Formal, mutants, lint and elab               1,000
Lines left out of the coverage run           −2,700
Converter model                              −200
Total                                        24,100
===========================================  ============

On 2 cores this needs at least 12,050 s, some 3.3 hours, against the limit
of 120 minutes, which allows some 12,000 s of CPU time with the loss in
packing. The CI of version 1.3 was not run on 2 cores. Meeting the limit
needs the test step to take less than half its present time, which no
change of the testbench, the model or the build settings above gives.

9 Mutants
=========

The mutant table holds one-line faults of the RTL, each with the test that
must catch it. ``make mutants`` applies the rows of the units in
``MUTANT_UNITS`` to a copy of the RTL and runs their tests. The rows proved
equivalent by eqy run under ``make mutants-prove`` instead, which must pass
again whenever a file that holds such a row changes. The drawing rule, the
row rules and the survivor rule are those of the README of the mutant
folder.

9.1 Rows of intra-pulse Doppler
-------------------------------

Rows 35 to 50 were drawn from the lines that intra-pulse Doppler added to
the rotator, the grouper, the amplitude unit and the geometry unit, and were
committed before any of them was run. Rows 37, 42, 44, 45, 49 and 50 did not
build and were moved to the removed rows. The following table gives the
result of each remaining row.

===  ======================================  =======  ==================================  ====================================
Row  File                                    Kind     Fault                               Result
===  ======================================  =======  ==================================  ====================================
35   ``taps/prt_tap_rotator_lane.sv``        control  ``<`` to ``<=`` in the local time   Equivalent, ``prt_tap_rotator_lane``
                                                      clamp
36   ``taps/prt_tap_rotator_channel.sv``     control  ``>`` to ``>=`` in ``clamp18``      Equivalent,
                                                                                          ``prt_tap_rotator_channel``
38   ``taps/prt_tap_rotator_lane.sv``        data     W0 register array two elements      Equivalent, ``prt_tap_rotator_lane``
                                                      wider
39   ``group/prt_group.sv``                  control  ``>`` to ``>=`` in the moment       Killed by ``unit_group_w``
                                                      clamp
40   ``group/prt_group_slots.sv``            data     B0 moment index ``+`` to ``-``      Killed by ``unit_group_w``
41   ``group/prt_group_slots.sv``            data     Moment pair sum ``+`` to ``-``      Killed by ``unit_group_w``
43   ``amp/prt_amp.sv``                      data     Rate delay line deeper              Killed by ``unit_amp_w``
46   ``common/prt_cordic_vec.sv``            data     Sign of the y low operand           Killed by ``unit_geom``
47   ``taps/prt_tap_rotator_channel.sv``     control  ``>`` to ``>=`` in ``clamp24``      Equivalent,
                                                                                          ``prt_tap_rotator_channel``
48   ``taps/prt_tap_rotator.sv``             control  Report strobe set by reset          Killed by ``unit_rotator_w``
===  ======================================  =======  ==================================  ====================================

9.2 Rows of the still-set hold
------------------------------

Rows 51 to 53 were drawn from the lines of ``prt_tap_rotator.sv`` and
``prt_tap_rotator_lane.sv`` that the still-set hold changed, and were
committed before they were run. The changed lines of the lane are register
enables without an operator of the fixed list, so every row lies in
``prt_tap_rotator.sv``. The following table gives the result of each row.

===  ======================================  =======  ==================================  ====================================
Row  File                                    Kind     Fault                               Result
===  ======================================  =======  ==================================  ====================================
51   ``taps/prt_tap_rotator.sv``             control  ``&&`` to ``||`` after              Killed by ``unit_rotator_w``
                                                      ``started_r`` in the update issue
52   ``taps/prt_tap_rotator.sv``             data     ``&&`` to ``||`` before the still   Killed by ``unit_rotator_w``
                                                      term of the update issue
53   ``taps/prt_tap_rotator.sv``             data     Still flag inverted                 Killed by ``unit_rotator_w``
===  ======================================  =======  ==================================  ====================================

Rows 51 and 52 issue updates before the first load after reset. The rotator
testbench sees a write strobe that the model does not give, and the
assertion ``a_first_write`` fails. Row 53 holds every moving set and rotates
every still set, so the testbench sees a write strobe in the second segment
of the first still set.

The hold moved rows 35, 38 and 48 to other line numbers, and changed the
module that rows 35 and 38 are proved on. These three rows were run again
on the RTL of the hold with their own test or proof. Row 48 was killed by
``unit_rotator_w``, and rows 35 and 38 were proved equivalent on
``prt_tap_rotator_lane`` as before, which is the proof that a change of the
lane file asks for. The other rows lie in files that the hold did not
change.

9.3 Results
-----------

The clamp rows 35, 36 and 47 change a compare only where both arms give the
same value, and row 38 adds two array elements that are never read, so no
test can catch them. Each passed its own test and was then proved equivalent
by eqy on the module named in its result, with the sat strategy at depth 5. The proof maps arrays to registers
first, because the sat strategy of eqy skips a partition that holds a
memory and paired the unnamed read ports of an array wrongly, which failed
the first proofs of rows 36 and 47 on partitions that the change does not
reach.

Row 39 is not equivalent. A moment accumulator that ends at exactly
2^31 − 1 is not clamped (Grouper specification, section 3.8), but the
mutant counts it as a coefficient saturation. The grouper testbench case
``moment_limits`` ends one delay moment exactly on 2^31 − 1 and another on
−2^31, with pairs of opposite amplitude that cancel in W0, and
``unit_group_w`` kills the row with it.

The following table gives the result of every row per unit. Rows 1 to 50
are counted as the mutant step of the 8-core ``make ci`` run of section 8.3
gave them on the RTL before the hold, with row 48 as it was run again on
the RTL of the hold and the five proved rows as ``make mutants-prove`` gave
them on that RTL (section 9.4). Rows 51 to 53 are counted from their runs
with ``dv/mutants/mutants.py run`` on that RTL. The whole table has not
been run in one ``make mutants`` on the RTL of the hold.

=======  ====  ======  ==========  ======  ========
Unit     Rows  Killed  Equivalent  Waived  Survived
=======  ====  ======  ==========  ======  ========
agc      3     2       1           0       0
amp      3     3       0           0       0
clutter  2     2       0           0       0
coarse   3     3       0           0       0
geom     4     4       0           0       0
group    7     7       0           0       0
host     3     2       0           1       0
ingress  3     3       0           0       0
noise    1     1       0           0       0
taps     11    6       4           1       0
timing   3     3       0           0       0
Total    43    36      5           2       0
=======  ====  ======  ==========  ======  ========

Row 13 of the tap bank matched two lines of ``prt_taps.sv`` once the line
had moved, so the script reported it as gone. Its line number was set to
the line that still holds the original statement, and it was killed.

9.4 Equivalence proofs
----------------------

``make mutants-prove`` takes the seven rows with an ``eqy:`` test and
proves each on the module that the row names, with the sat strategy at
depth 5, or through its harness (section 9.5), and runs no test. Row 17
widens by two bits the slice of the CPI number that forms the gate index of
the status unit, and the assignment to the ``INDEX_W``-bit index drops those
bits again, so the logic does not change. It was run with ``JOBS=2`` on
commit ``695853c``, whose RTL is that of the merge ``99d4598``: the rotator
with the signed CW local time and the AGC with its split input sum. The
following table gives the result and the wall-clock and CPU time of each
proof.

===  ===========================  ==================================  ==========  =====  =====
Row  Module                       Fault                               Result      Wall   CPU
===  ===========================  ==================================  ==========  =====  =====
17   ``prt_status``               Gate index slice two bits wider     Equivalent  173 s  121 s
35   ``prt_tap_rotator_lane``     ``<`` to ``<=`` in the local time   Equivalent  558 s  263 s
                                  clamp
36   ``prt_tap_rotator_channel``  ``>`` to ``>=`` in ``clamp18``      Equivalent  330 s  153 s
38   ``prt_tap_rotator_lane``     W0 register array two elements      Equivalent  551 s  262 s
                                  wider
47   ``prt_tap_rotator_channel``  ``>`` to ``>=`` in ``clamp24``      Equivalent  335 s  154 s
57   ``prt_gate``                 Reset value of the CW flag          Equivalent  48 s   23 s
66   ``fv_window_read``           Reset value of the read buffer      Equivalent  4 s    2 s
                                  number
===  ===========================  ==================================  ==========  =====  =====

Eqy proved every partition of each proof (2,236 for each lane row, 1,359
for each channel row, 787 for row 17, 200 for row 57 and one for row 66),
and ``make mutants-prove`` passed with seven of seven rows in 19 minutes 13
seconds of wall time and 979 CPU seconds. Other jobs kept the 8 cores at a
load of 15 to 18 during the run, so the wall times are long against the CPU
times and carry the error stated in section 8.5. It was run again on commit
``27212da``, after the fix of the rotator's CW saturation count, which
changed ``prt_tap_rotator.sv`` and no module of these rows, and passed with
seven of seven rows in 18 minutes 32 seconds and 1,023 CPU seconds.

The flow was checked with control faults that reach an output, proved on
the same modules in the same way. The following table gives them. Each
failed, so a passing row is not an artefact of the partitioning.

===========================  =========================================  ==================================
Module                       Control fault                              Failed partitions
===========================  =========================================  ==================================
``prt_gate``                 ``||`` to ``&&`` in ``o_hold``             ``o_hold``
``prt_gate``                 State register reset to ``ST_ARMED``       ``state_r``
``prt_tap_rotator_channel``  ``>`` to ``<`` in ``clamp18``              4 of 1,359 (``result``)
``prt_status``               Gate index inverted                        ``gate_index``
===========================  =========================================  ==================================

9.5 Rows of continuous-wave mode
--------------------------------

Rows 54 to 66 were drawn from the lines that continuous-wave mode added or
changed since commit ``d6300b5``, and each draw was committed before any of
its rows was run. Rows 54 to 60 come from the units on the main line before
the tap bank (timing, ingress, coarse delay, host, AGC, amplitude, geometry
and the rotator files). The AGC had no changed line then. Their six rows
were shared among the units in proportion to the candidate lines, which
gave two each to the timing and ingress units and one each to the host and
amplitude units, half of them control rows. Row 59 did not build and moved
to the removed rows, and row 60 was drawn in its place. Rows 61 to 66 come
from the tap bank files once it joined the main line, three of them control
rows. The following table gives the calls.

=======  ===========  ========================  ====  =======  ================
Rows     ``UNITS``    ``FILES``                 Rows  Control  ``SEED``
=======  ===========  ========================  ====  =======  ================
54-55    timing       all of the unit           2     1        ``cw-rows``
56-57    ingress      all of the unit           2     1        ``cw-rows``
58       host         all of the unit           1     1        ``cw-rows``
59       amp          all of the unit           1     0        ``cw-rows``
60       amp          all of the unit           1     0        ``cw-rows-2``
61-66    taps         ``taps/*.sv``             6     3        ``cw-taps-rows``
=======  ===========  ========================  ====  =======  ================

Each call had the form ``make mutants-draw UNITS=timing COUNT=2 CONTROL=1
SEED=cw-rows SINCE=d6300b5 TESTS="timing=unit_timing"``. The following
table gives the result of each row.

===  ==================================  =======  ==================================  ==================================
Row  File                                Kind     Fault                               Result
===  ==================================  =======  ==================================  ==================================
54   ``timing/prt_flywheel.sv``          control  ``==`` to ``!=`` in the drain       Killed by ``unit_timing``
                                                  start
55   ``timing/prt_flywheel.sv``          data     Trigger offset formed as a sum      Killed by ``unit_timing``
56   ``ingress/prt_gate.sv``             control  No first flag when a CW gate opens  Killed by ``unit_ingress_w``
57   ``ingress/prt_gate.sv``             data     Reset value of the CW flag          Equivalent, ``prt_gate``
58   ``host/prt_host.sv``                control  ``&&`` to ``||`` in the clutter     Killed by ``unit_host``
                                                  mask
60   ``amp/prt_amp_lane.sv``             data     ``||`` to ``&&`` in the window      Killed by ``unit_amp_w``
                                                  check
61   ``taps/prt_tap_prefetch.sv``        control  No push of a main read              Killed by ``unit_taps_cw_w``
62   ``taps/prt_tap_prefetch.sv``        control  ``==`` to ``!=`` in the carry of    Killed by ``unit_taps_cw_w``
                                                  the first word
63   ``taps/prt_tap_prefetch.sv``        control  No push of a spare read             Killed by ``unit_taps_cw_w``
64   ``taps/prt_taps.sv``                data     ``==`` to ``!=`` in the CW marker   Killed by ``unit_taps_cw_w``
                                                  decision
65   ``taps/prt_tap_rotator.sv``         data     ``&&`` to ``||`` in the phase load  Killed by ``unit_rotator_w``
66   ``taps/prt_window.sv``              data     Reset value of the read buffer      Equivalent under the read strobe,
                                                  number                              ``fv_window_read``
===  ==================================  =======  ==================================  ==================================

Each row was run on its own with ``dv/mutants/mutants.py run`` and a table
that holds only the rows being run. Row 54 keeps a CW drain from stopping
its gate, and the timing testbench finds the block not idle before the
flush. Row 55 gives every accepted CW update a wrong offset, which the first
early trigger shows. Row 56 drops the tag of the first CW update. Row 58
masks the clutter enable of every active scene, and the host testbench
reads it back in a pulsed scene. Row 60 keeps contributions that lie before
the window, which an assertion of the amplitude lane catches. Rows 61 to 64
break the CW switch of the tap bank, and its CW smoke test fails on them.
Rows 54 and 55 were run again after the flywheel changed for the compute
command offset, and again after the tap bank joined, with the same result.

Row 57 sets the CW flag of the gate at reset. The flag is read only in the
delay state, and every command that reaches that state writes it first, so
no test can catch the row. Eqy proved it equivalent on ``prt_gate`` with
the sat strategy at depth 5 in 26 s of wall time.

Row 65 loads the rotator's phase at every clock of a pulsed set. It passed
``unit_taps_cw_w``, whose sets are all CW, and the rotator testbench kills
it in its first pulsed load, so the row names that test.

Row 66 sets the buffer number of the read data register at reset. The
register keeps its reset value only until the first clock after reset, when
it takes ``data_buffer_q``, and ``read_valid_r`` is low over the same
clocks, so ``o_read_buffer`` differs from the original only while
``o_read_valid`` is low. A prefetch buffer compares the buffer number only in a main read, which
requires ``i_read_valid``, so no sequence of inputs can make the row visible
at an output. A CW scene right after reset, a first switch, a disable and
re-enable, a pulsed scene after a CW one and a reset in mid-traffic all
leave the register alone except through reset, and the row survived
``unit_taps_cw_w``. The earlier proof on ``prt_window`` alone could not
pass, because the window's own ``o_read_buffer`` differs while reset is
held, and it was stopped after 23 minutes with 2,173 of some 20,000
partitions proved.

The row is now proved through the harness ``fv_window_read`` of the mutant
folder, which wraps ``prt_window`` and passes on only ``o_read_buffer``
while ``o_read_valid`` is high. Before the proof the script checks that
``read_buffer_r`` reaches no window output but ``o_read_buffer``, so every
other output is unchanged by the row. Only the harness ports are matched,
so the proof is one partition of six registers per side (the issue, data
and read stages of the strobe and the buffer number), and the sby strategy
of eqy (smtbmc with Yices) passes it by k-induction at depth 5 in 2 s of
wall time. The following table gives the control faults that were run the
same way, each of which failed as it must.

============================================  ==================================
Control fault                                 Result
============================================  ==================================
``read_buffer_r`` takes ``!data_buffer_q``    Proof fails on ``o_read_buffer``
``read_tap_r`` set to ones at reset           Fan-out check fails on
                                              ``o_read_tap``
``read_valid_r`` set at reset (row 14)        Fan-out check fails on
                                              ``o_read_valid``
============================================  ==================================

The harness uses the sby strategy because the sat strategy passed the
inverted buffer number in a first form of the harness that kept the
window's internal names as match points. With only the ports matched the
sat strategy failed it as well.

Row 57 was proved again after
``prt_gate.sv`` changed, with the same result, and row 56 was killed
again.

9.6 Rows of the integer-delay steps
-----------------------------------

Rows 67 to 76 were drawn from the lines that the integer-delay steps added or
changed since commit ``b2ffcbc``, the package change that started them, in
the amplitude unit, the grouper and the rotator and tap bank files. The
210 candidate lines (24 of the amplitude unit, 24 of the grouper and 162 of
the tap bank) gave eight rows in proportion, one each to the amplitude unit
and the grouper and six to the tap bank, four of them control rows. Each
draw was committed before any of its rows was run. Row 70 did not build and
moved to the removed rows, and row 75 was drawn in its place. The cancel of
a step at a CW lead start then changed the line of row 75, which moved to
the removed rows as well, and row 76 was drawn from the changed lines of
the merged RTL, which hold the cancel. The following table gives the calls.

=======  ===========  ====================================  ====  =======  ================
Rows     ``UNITS``    ``FILES``                             Rows  Control  ``SEED``
=======  ===========  ====================================  ====  =======  ================
67       amp          all of the unit                       1     0        ``steps-rows``
68       group        all of the unit                       1     1        ``steps-rows``
69-74    taps         ``taps/prt_tap_rotator*.sv``,         6     3        ``steps-rows``
                      ``taps/prt_taps.sv``
75       taps         as above                              1     1        ``steps-rows-2``
76       taps         as above                              1     1        ``steps-rows-3``
=======  ===========  ====================================  ====  =======  ================

Each call had the form ``make mutants-draw UNITS=taps COUNT=6 CONTROL=3
SEED=steps-rows SINCE=b2ffcbc FILES="taps=taps/prt_tap_rotator*.sv
taps=taps/prt_taps.sv" TESTS="taps=unit_rotator_w
prt_taps.sv=unit_taps_steps_w"``. Row 76 changes the early window of the
skip rule, which only a CW set uses, so its test was set to
``unit_taps_cw_steps_w`` before the row was committed. The following table
gives the result of each row.

===  ====================================  =======  ==================================  ==================================
Row  File                                  Kind     Fault                               Result
===  ====================================  =======  ==================================  ==================================
67   ``amp/prt_amp_lane.sv``               data     ``-`` to ``+`` in the depth of the  Killed by ``unit_amp_w``
                                                    key delay line
68   ``group/prt_group_match.sv``          control  ``||`` to ``&&`` in the clear of    Killed by ``unit_group_w``
                                                    the member counts
69   ``taps/prt_tap_rotator_steps.sv``     control  ``==`` to ``!=`` in the end of the  Killed by ``unit_rotator_w``
                                                    step window
71   ``taps/prt_tap_rotator_channel.sv``   control  ``+`` to ``-`` in the operand sum   Killed by ``unit_rotator_w``
                                                    of a step
72   ``taps/prt_tap_rotator.sv``           data     Time origin of a step formed as a   Killed by ``unit_rotator_w``
                                                    sum
73   ``taps/prt_tap_rotator_channel.sv``   data     ``^`` to ``&`` in the moment term   Killed by ``unit_rotator_w``
                                                    of a step
74   ``taps/prt_tap_rotator_channel.sv``   data     Upper limit of ``clamp32`` taken    Equivalent,
                                                    two bits wider                      ``prt_tap_rotator_channel``
76   ``taps/prt_taps.sv``                  control  ``&&`` to ``||`` in the early       Killed by ``unit_taps_cw_steps_w``
                                                    window of the skip rule
===  ====================================  =======  ==================================  ==================================

The rows were run with ``dv/mutants/mutants.py run`` and a table that holds
only them, first on the RTL before the step cancel and again, once the
cancel had joined, on the merged RTL of commit ``a52a7b6``, with the same
results. Row 75 (``==`` to ``!=`` in the end of a step in ``prt_taps.sv``)
was killed by ``unit_taps_steps_w`` on the first RTL before its line
changed. Row 67 delays the key of every contribution, which the amplitude
testbench finds against the bit-true model. Row 68 keeps the member counts
of one set into the next, and the grouper's assertion that the member
counts add up to the accumulated contributions fails. Row 69 stops the
saturation count of a tap turned off at the window edge before its step
window ends, so the rotator testbench finds a saturation count of zero
where the model counts two. Rows 71 to 73 give wrong coefficients
at or after the first step, which the rotator testbench compares with the
model. Row 76 gives a CW set of the internal source the early window of the
scene, which skips an instant that must step, and the tree output of the
tap bank differs from the expected one.

Row 74 returns ``MOMENT_TOP[MOMENT_W+1:0]`` where the function returns
``MOMENT_W`` bits, so the two extra bits are dropped again and the logic
does not change. It passed ``unit_rotator_w`` and was proved equivalent on
``prt_tap_rotator_channel`` by eqy, with 1,632 partitions.

The steps changed ``prt_tap_rotator_lane.sv``, ``prt_tap_rotator_channel.sv``,
``prt_status.sv`` and ``prt_gate.sv`` since commit ``62086ea``, so the
proved rows 17, 35, 36, 38, 47 and 57 were proved again with row 74, on the
RTL before the cancel, which changed none of these files. The window file
of row 66 did not change, and its proof was not run. The following table
gives the result and the wall-clock time of each proof. Other jobs kept the
load average of the 8-core machine between 18 and 39.

===  ===========================  ==================================  ============  ======  ======
Row  Module                       Fault                               Result        Wall    CPU
===  ===========================  ==================================  ============  ======  ======
17   ``prt_status``               Gate index slice two bits wider     Equivalent    529 s   175 s
35   ``prt_tap_rotator_lane``     ``<`` to ``<=`` in the local time   Equivalent    1350 s  452 s
                                  clamp
36   ``prt_tap_rotator_channel``  ``>`` to ``>=`` in ``clamp18``      Not finished  --      --
38   ``prt_tap_rotator_lane``     W0 register array two elements      Equivalent    1081 s  384 s
                                  wider
47   ``prt_tap_rotator_channel``  ``>`` to ``>=`` in ``clamp24``      Equivalent    453 s   288 s
57   ``prt_gate``                 Reset value of the CW flag          Equivalent    89 s    36 s
74   ``prt_tap_rotator_channel``  Upper limit of ``clamp32`` two      Equivalent    890 s   298 s
                                  bits wider
===  ===========================  ==================================  ============  ======  ======

The lane rows were proved over 2,796 partitions each, the channel rows over
1,632, row 17 over 807 and row 57 over 201. The proof of row 36 had proved
1,469 of its 1,632 partitions, with none failed, when it was terminated
from outside the run, so row 36 is not yet proved on the RTL of the steps and ``make
mutants-prove`` has not been run as a whole on it.
