.. ============================================================================
.. unit_ingress.rst : converter input, DC tracker and transmit gate
.. ============================================================================

====================================
Potto-RTS Ingress Unit Specification
====================================

1 Design
========

``prt_ingress`` registers the four converter lanes, delays them by a fixed
alignment delay, removes the DC offset, and passes only the groups inside the
transmit gate of a pulse. The alignment delay matches the time that
``prt_timing`` needs to place a pulse (synchronizer, longest glitch filter
and longest late window), so a gate command and the group at its reference
meet in the same clock. Inside the gate, invalid samples are replaced by zero
and counted, and overrange samples are passed and counted. The counts of
each pulse are reported and logged when its gate closes.

In a continuous-wave (CW) scene the gate opens with the first update of a
run and stays open until a stop command from ``prt_timing``, so no sample
is discarded. Each update still gets its own tag, counts, report and log
entries, over its own part of the gate.

The unit is split into ``prt_dc_track`` (per-lane DC estimate),
``prt_envelope`` (threshold compares) and ``prt_gate`` (gate states, counts,
tags, reports and log), with ``prt_ingress`` holding the input register, the
alignment delay and the correction stage.

2 Ports
=======

The following table lists the ports. Types are those of ``prt_pkg``.

===================  =====  =====================  ==========================================
Port                 Dir    Type                   Meaning
===================  =====  =====================  ==========================================
``i_adc_valid``      in     logic [3:0]            Lane valid
``i_adc_data``       in     ``group_t``            Four lanes of 16-bit I and Q
``i_adc_ovr``        in     logic [3:0]            Lane overrange
``i_ctrl``           in     ``ctrl_t``             Gate mode, DC and envelope settings
``i_scene``          in     ``scene_t [1:0]``      Both scene banks
``i_gate_cmd``       in     ``pulse_cmd_t``        Gate command from ``prt_timing``
``i_gate_stop``      in     logic                  Stop command for the CW gate
``o_data``           out    ``group_t``            Gated, corrected group, zero outside the gate
``o_gate``           out    logic                  ``o_data`` is inside a gate
``o_tag``            out    ``pulse_cmd_t``        Tag, valid with the first gated group
``o_tag_empty``      out    logic                  The tag belongs to a gate that never opened
``o_log``            out    ``log_evt_t``          Error log entry, one clock
``o_report``         out    ``ingress_report_t``   Per-pulse counts, one clock
``o_count``          out    ``count_evt_t``        Counter strobes, bits 7 to 9 only
===================  =====  =====================  ==========================================

Every output is driven from a register. The parameter ``BUILD`` selects W or
M.

3 Pipeline
==========

A value at a pin "in clock n" is the value sampled by the rising edge that
ends clock n, and a register output "in clock n" is loaded at the edge that
starts clock n. Group m is the group at the pins in clock m. The following
table gives where group m is in each clock.

=======  ============  ==================================================
Stage    Clock         Contents
=======  ============  ==================================================
1        m + 1         Input register (data, valid, overrange)
2 to 27  m + 2 to 27   Alignment delay, group m aligned in clock m + 27
28       m + 28        DC-corrected group, registered gate command
29       m + 29        Gate decision applied, flags for the counts
30       m + 30        ``o_data``, ``o_gate``, ``o_tag``
=======  ============  ==================================================

The latency from the pins to ``o_data`` is ``LAT_INGRESS`` (30) clocks. A gate
command valid in clock m + 27 has group m as its reference group r. The
alignment delay is 27 flop stages of 136 bits (3,672 bits), below the
4,096-bit RAM threshold.

Valid and overrange bits of the input register and the delay line are reset,
so after reset every group in the pipeline is invalid until real input
arrives. The data bits are not reset.

4 Lane checks
=============

A sample is good when its lane is valid, as follows.

=====  ============================================================
Build  Sample of lane k is good when
=====  ============================================================
W      all four ``i_adc_valid`` bits of the group are high
M      ``i_adc_valid[k]`` is high
=====  ============================================================

A W group whose valid bits are neither all high nor all low is partly valid,
so all four of its samples count as gaps. A sample that is not good is
replaced by zero at stage 28, inside and outside the gate.

Inside the gate, every sample that is not good adds one to the pulse's gap
count, every good sample with its overrange bit high adds one to the
overrange count, and in W every partly valid group adds one to the lane
mismatch count. All three counts are 16 bits and saturate at 65,535.

5 DC tracker
============

5.1 Estimate
------------

Each lane and component (I and Q, eight in all) has its own estimator, in
both builds. In W this also removes a fixed offset per lane of an interleaved
converter. Let s be ``dc_shift`` (0 to 15) and x the 16-bit raw sample. The
accumulator A is 32-bit signed and reset to 0. The DC estimate is

  dc = sat16((A + 2^(s−1)) >>> s) for s ≥ 1, and dc = sat16(A) for s = 0,

where >>> is an arithmetic shift (round half up), and the update is

  A ← A − (A >>> s) + x.

For a fixed s, A stays within −2^(s+15) to 2^(s+15) − 1, and for any sequence
of s values from 0 to 15 it stays within 31 signed bits, so no step wraps. A
settles near 2^s times the mean of x, so dc follows the mean with a time
constant of about 2^s updates.

5.2 Update and use
------------------

The update by group m happens when all of these hold:

- ``dc_enable`` is high in clock m + 28;
- group m is neither inside a gate nor, in envelope mode, armed and not yet
  open;
- the sample is good.

While ``dc_enable`` is low in clock m + 28, A is loaded with zero instead.
The estimate subtracted from group m is the one formed from A after the
updates by groups up to m − 3, and it is zero when ``dc_enable`` was low in
clock m + 26. The update by group m uses ``dc_shift`` of clock m + 28, and
the estimate for group m uses ``dc_shift`` of clock m + 26. The corrected
sample is

  y = sat16(x − dc),

with the difference formed in 17 bits. A sample that is not good gives y = 0.

5.3 Continuous-wave run
-----------------------

In CW the gate is open for the whole run, so A takes no update from the
first gated group to the last, and the settings are held with it. Let the
gate of a run hold groups g0 to c − 1 (section 6.4). In clocks g0 + 28 to
c + 27, while a group of that gate is at stage 28, A is neither updated nor
loaded with zero, whatever ``dc_enable`` holds. The estimate register keeps
its value from clock g0 + 29 to clock c + 29, so groups g0 + 2 to c + 2
have the estimate formed in clock g0 + 28 subtracted, from A after the
updates by groups up to g0 − 1 and with ``dc_shift`` and ``dc_enable`` of
that clock. Groups g0 and g0 + 1, and every group from c + 3 on, follow
section 5.2.

A value of ``dc_enable`` or ``dc_shift`` that first reaches the unit in a
clock from g0 + 29 to c + 27 is therefore first used in clock c + 28, by the
update with group c, which loads A with zero instead when ``dc_enable`` is
low. A pulsed gate holds nothing, so pulsed scenes and the clocks before
and after a run are unchanged.

The hold is built from one flag of ``prt_gate``, high in the clock in which
a group of a CW gate is at stage 28, which blocks the load of zero. Its copy
one clock later holds the estimate register, so that the held estimate
includes the update by group g0 − 1.

6 Gate
======

6.1 Trigger mode
----------------

With ``gate_envelope`` low in clock r + 27, the gate of a pulse with reference
group r holds groups r + d to r + d + w − 1, where d is ``gate_delay`` and w
is max(``gate_width``, 1), both from ``i_scene[info.bank]`` of the gate
command. The tag is valid with group r + d on ``o_data``.

6.2 Envelope mode
-----------------

With ``gate_envelope`` high in clock r + 27 the gate follows the envelope.
The envelope of a group is the largest of abs(I) and abs(Q) over its four lanes
after correction and zeroing, 17 bits unsigned (abs(−32,768) is 32,768). Let a
be max(``arm_window``, 1). The gate is armed from group r + d until it opens
or group r + d + a − 1 has passed. It opens on the first armed group g0 whose
envelope is above ``env_high``, and that group is the first gated group.
Group g0 + j (j ≥ 1) closes the gate and is not gated when j ≥ w, or when
j ≥ ``env_min_width`` and its envelope is below ``env_low``. The gate may run
past the end of the arming window. The thresholds are the register values in
the clock in which the group is at stage 28.

When no armed group opens the gate, the pulse gets a tag with
``o_tag_empty`` high, valid with the last armed group (r + d + a − 1) on
``o_data``, with ``o_gate`` low.

6.3 Overlapping commands
------------------------

A gate command that arrives while the previous pulse is still waiting out its
delay, armed or open ends that pulse first. The old gate holds no group from
r on, and its report comes with group r. An old pulse that has not yet sent
its tag gets an empty tag with group r, unless the new gate opens on group r,
in which case the old pulse gets no tag. When the new pulse's own report
falls on group r as well (an arming window of one group that does not open),
the old pulse's report is kept and the new one is lost. This cannot happen
under the scene rules (``gate_delay + arm_window + gate_width`` + 2,048 + G
≤ PRI_min), and an assertion checks that it never does.

6.4 Continuous-wave gate
------------------------

A gate command is a CW command when ``cw_mode`` of ``i_scene[info.bank]``
is 1. Let update k have reference group r_k and ``gate_delay`` d_k from its
own bank. ``gate_width``, ``arm_window`` and ``gate_envelope`` are not used.
A CW command is always placed as in trigger mode, also when
``gate_envelope`` is high.

The first CW command of a run, which arrives with no gate open, opens the
gate on group r_0 + d_0. Every later CW command, which arrives with the gate
open, ends the part of the previous update with group r_k + d_k − 1 and
starts its own part on group r_k + d_k. The gate stays open across the
change, with no group lost or repeated, and the tag of update k is valid
with group r_k + d_k on ``o_data``, as is the report of update k − 1.

A stop command valid in clock n + 27 has reference group n. It ends the
part of the last update with group n + d − 1, where d is ``gate_delay`` of
that update's bank, and the gate is closed from group n + d on. The report
of the last update is valid with group n + d on ``o_data``, with ``o_gate``
low. A stop command with no CW gate open is ignored. The timing unit never
issues one while a CW update is still waiting out its delay, and an
assertion checks this. The timing unit sets n to the later of the last
update's reference plus its ``pri`` and the clock in which the drain begins,
which after a disable is the first clock in which ``CTRL.ENABLE`` reads 0
(Timing unit specification, section 9.5). The ingress takes n as it comes
and adds no clock of its own to the drain.

The following table summarizes the gate of a CW run with updates 0 to K
and a stop of reference n.

==================================  ================
Groups                              Part of the gate
==================================  ================
r_0 + d_0 to r_1 + d_1 − 1          Update 0
r_k + d_k to r_(k+1) + d_(k+1) − 1  Update k
r_K + d_K to n + d_K − 1            Update K
n + d_K on                          Closed
==================================  ================

The scene rules must keep d_k below r_(k+1) − r_k, so that each update's
tag is placed before the next command arrives. With ``pri`` at least
``PRI_MIN_CLOCKS`` (3,840) and ``early`` at most 384, a ``gate_delay`` up to
3,455 clocks always meets it. A CW command that arrives while a CW update
is still waiting out its delay breaks the rule, and an assertion checks
that it never happens. A pulsed command never arrives while a CW gate is
open, because a change of mode needs a drain.

7 Reports, log and counters
===========================

The report of a pulse (``o_report``) is valid with the first group after its
last gated group on ``o_data``, or with its empty tag. For a CW update that
is the first group after its own part of the gate (section 6.4). It carries the pulse's
``pulse_info_t`` and its overrange and gap counts (zero for an empty tag).

The log entries of a pulse follow its report, one per clock starting in the
report clock, in this order and only when the count is not zero. A pulse whose
arming window expired has the single ENVELOPE_MISS entry, in the report
clock.

=================  =============================  ======================
Code               Info                           Counter strobe
=================  =============================  ======================
OVERRANGE          Overrange count                ``CNT_OVR_PULSES``
GAP                Gap count                      ``CNT_GAP_PULSES``
LANE_MISMATCH      Partly valid groups (W only)   None
ENVELOPE_MISS      0, arming window expired       ``CNT_ENV_MISSING``
=================  =============================  ======================

Counter strobes are one clock long, in the report clock. The pulse number of
each entry is ``info.pulse`` of the pulse.

8 Reset
=======

Reset clears the gate, the DC accumulators and estimates, the counts, the
pending log entries and the valid and overrange bits of the pipeline. While
reset is low the converter input is ignored, and ``o_data`` is zero with
``o_gate``, ``o_tag``, ``o_report``, ``o_log`` and ``o_count`` low. A reset in the
middle of a CW run closes the gate at once, with no report for the update
being played.
