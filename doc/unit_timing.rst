.. ============================================================================
.. unit_timing.rst : trigger, flywheel and pulse numbering unit
.. ============================================================================

===================================
Potto-RTS Timing Unit Specification
===================================

1 Design
========

``prt_timing`` turns the asynchronous transmit trigger into pulses. The
trigger passes a three-stage synchronizer (``prt_sync``) and a glitch filter,
and every trigger that survives the filter is one event with a known
reference clock. A PRI flywheel compares each event with an accept window
around the predicted reference, issues the pulse for an event inside the
window, and issues it by itself at the end of the window when no trigger
came. Every pulse starts the scene path on the set of the following pulse
(the compute command) and, a fixed time after its reference, places the
transmit gate in ``prt_ingress`` (the gate command). Pulse and CPI numbers,
the scene bank of each pulse and the scene swap strobe are decided here.

In continuous-wave (CW) scenes the same machinery issues updates instead of
pulses. An update comes from an accepted trigger or the flywheel as a pulse
does, or from an internal source every ``pri`` clocks. The gate command of
the first update opens a gate that stays open across the run, and a stop
command closes it when the run ends (section 9). Pulse numbers, CPI numbers
and the compute command are the same for both kinds of scene, and this
specification says pulse for either.

The unit is split into ``prt_glitch_filter`` (synchronizer and filter) and
``prt_flywheel`` (windows, numbering, enable sequence, log), with
``prt_timing`` as a thin wrapper.

2 Ports
=======

The following table lists the ports. Types are those of ``prt_pkg``.

=====================  =====  ===================  ==============================================
Port                   Dir    Type                 Meaning
=====================  =====  ===================  ==============================================
``i_trigger``          in     logic                Transmit trigger, asynchronous, active high
``i_ctrl``             in     ``ctrl_t``           ``enable``, ``glitch_len``, ``missing_limit``
``i_scene``            in     ``scene_t [1:0]``    Both scene banks
``i_scene_valid``      in     logic                A scene is active
``i_scene_bank``       in     logic                Bank of the active scene
``i_scene_pending``    in     logic                A validated scene waits for a CPI boundary
``i_scene_activated``  in     logic                One-clock strobe, a scene became active at once
``o_scene_swap``       out    logic                One-clock strobe, make the pending scene active
``o_idle``             out    logic                Disabled or not started, nothing in flight
``i_coarse_idle``      in     logic                No tag waiting and no pulse being read
``i_window_clear``     in     logic                The window memory holds only zeros
``i_shadow_valid``     in     logic                The taps hold a set in their shadow registers
``i_scene_busy``       in     logic                The scene path is computing a set
``i_release``          in     ``marker_t``         Release marker at the tap bank input
``i_rotator_busy``     in     logic                The rotator has a rotating pulse not yet reported
``o_gate_cmd``         out    ``pulse_cmd_t``      Gate command, one clock
``o_gate_stop``        out    logic                Stop command for the CW gate, one clock
``o_notice``           out    ``notice_t``         Notice of each pulse, one clock
``o_compute_cmd``      out    ``pulse_cmd_t``      Compute command, one clock
``o_flush``            out    logic                Flush strobe, one clock
``o_log``              out    ``log_evt_t``        Error log entry, one clock
``o_report``           out    ``timing_report_t``  Trigger fault report, one clock
``o_count``            out    ``count_evt_t``      Counter strobes, bits 0 to 6 only
=====================  =====  ===================  ==============================================

Every output is driven from a register.

3 Clock numbering
=================

A value at a pin "in clock n" is the value sampled by the rising edge that
ends clock n. A register output "in clock n" is the value loaded at the edge
that starts clock n. A chain of k registers from a pin therefore shows the
pin's clock-n value in clock n + k.

4 Trigger filter
================

4.1 Reference clock
-------------------

Let L be ``glitch_len`` with 0 read as 1 and values above
``GLITCH_MAX_CLOCKS`` (8) read as 8. A trigger is a run of clocks in which
``i_trigger`` is sampled high. Its reference clock n_ref is the first clock of
the run, which is the clock in which the synchronizer's first flop samples
it high. A run of at least L clocks is a trigger event. A run of 1 to L − 1
clocks is a glitch whose width is the run length in clocks. A run longer than
L gives one event only.

The event is seen by the flywheel in clock n_ref + 10, which is
``SYNC_STAGES`` + ``GLITCH_MAX_CLOCKS`` − 1, for every L. A glitch is detected
in clock n_end + 3, where n_end is the first low clock after the run.

4.2 Glitch widths
-----------------

The glitch width is held in 4 bits and saturates at 15, which only matters
when L changes during a run. ``glitch_len`` must be changed only while the
unit is idle, because the event delay line depends on it.

5 Flywheel
==========

5.1 Accept window
-----------------

Let R be the reference of the last pulse and let ``pri``, ``early`` and
``late`` be the fields of the scene bank of the pulse being waited for (its
bank was fixed by its compute command, see section 6). The offset of a
trigger is n_ref − R in clocks. The following table gives the outcome of an
event in the running state.

================================================  ============  ===========================================
Offset of the event                               Outcome       Info word
================================================  ============  ===========================================
``pri − early`` to ``pri + late``                 Pulse         None
Below ``pri − early``, last pulse triggered       EARLY         ``pri − early`` − offset
Below ``pri − early``, last pulse from flywheel   LATE          offset − ``late`` of the missed pulse
================================================  ============  ===========================================

An early or late trigger is ignored otherwise. An offset above ``pri +
late`` cannot occur, because the flywheel acts at that offset. A ``late``
field above ``LATE_MAX_CLOCKS`` (16) acts as 16, and an ``early`` field above
``pri`` gives a window that opens at offset 0.

5.2 Missing trigger
-------------------

When no event has an offset up to ``pri + late``, the flywheel decides in the
clock in which an event of offset ``pri + late`` would have been seen. It
issues the pulse with reference R + ``pri`` (the predicted clock), counts a
missing trigger and logs MISSING with info 0. The consecutive-missing count
then increments, and an accepted trigger or a pulse of the internal source
clears it.

When ``missing_limit`` is not zero and the missing trigger would bring the
consecutive count to ``missing_limit`` or above, no pulse is issued. Lock is
lost instead: LOCK_LOST is logged with info ``missing_limit``, and the unit
drains as in section 7.2 and re-primes by itself. The count saturates at 15.

5.3 Pulse strobe and gate command
---------------------------------

The pulse strobe is the clock of the decision: n_ref + 10 for a trigger, and
R + ``pri`` + ``late`` + 10 for a flywheel pulse. The gate command of the
pulse is valid in clock n_ref + ``ALIGN_CLOCKS`` (n_ref + 27), with n_ref the
predicted clock for a flywheel pulse. In that clock the ingress alignment
delay outputs the converter group that was at the pins in clock n_ref.

Consecutive gate commands are at least ``pri − early`` apart. Consecutive
pulse strobes are at least ``pri − early − late`` apart, because a flywheel
strobe is ``late`` clocks after its reference.

5.4 Notice
----------

``o_notice`` is valid for one clock in the clock after every pulse strobe,
in pulsed and CW scenes alike. Its ``info`` is the ``pulse_info_t`` of the
pulse issued, the same word as its gate command, with the bank and the
trigger offset. Its ``age`` is the clock in which it is valid less the
pulse's reference n_ref, as a signed number. The following table gives the
age for each source.

==============================  ======================================
Source of the pulse             ``age``
==============================  ======================================
Accepted trigger                11
Flywheel                        ``late`` + 11 (11 to 27)
Internal source (CW only)       −``NOTICE_LEAD_CLOCKS`` (−144)
==============================  ======================================

Here ``late`` is the clamped late window of the pulse's bank. A unit that
prepares the switch of a pulse finds its reference as the notice clock less
``age``. The gate command follows the notice by 16 clocks for a trigger,
16 − ``late`` clocks for a flywheel pulse and ``NOTICE_LEAD_CLOCKS`` + 27
clocks for the internal source.

The notice lead does not shorten the time left to compute a set. A compute
command is still requested at the pulse strobe, and the strobe of the
internal source comes ``NOTICE_LEAD_CLOCKS`` + 1 clocks before the reference,
so its set gets more time than that of a trigger, not less.

6 Pulse numbering and scenes
============================

6.1 Numbers
-----------

Pulse numbers count the pulses issued. Each pulse also has a CPI number and
an index within its CPI. The pulse after a pulse of index i is CPI-first when
i + 1 ≥ ``cpi_len`` of the earlier pulse's bank, and then takes the next CPI
number and index 0. A ``cpi_len`` of 0 acts as 1. The width of the numbers
and their values after reset, a disable and a loss of lock are given in the
Interface specification, section 5.2.

The priming command (section 7.1) takes its numbers from the last pulse
issued, which the unit holds from each pulse strobe. A set that was computed
but never issued is flushed, so its numbers are used again by the priming
command.

6.2 Compute command
-------------------

A compute command is requested at every pulse strobe, for the pulse after the
one just issued, and when priming (section 7.1), for a CPI-first pulse. It is
issued in the first clock from the request on in which ``i_scene_busy`` is
low, and is valid on ``o_compute_cmd`` in the clock after that. A pending
request is cancelled by a disable or a loss of lock. Cancellation has
priority over issue, so no command is issued in a clock in which ``enable``
is low in the armed or running state, a loss of lock is decided, or the unit
is draining.

The command of the pulse being waited for is tracked in four states, given
in the following table.

==============  ===========================================================
State           Meaning
==============  ===========================================================
``CMD_IDLE``    No command requested (off, draining, or after reset)
``CMD_WAIT``    Requested, waiting for ``i_scene_busy`` to fall
``CMD_ISSUED``  Valid on ``o_compute_cmd`` in this clock
``CMD_SENT``    Valid on ``o_compute_cmd`` in an earlier clock
==============  ===========================================================

A pulse strobe is only decided in the ``CMD_SENT`` state, so the flywheel
issues at most one compute command per pulse whatever its inputs do. A
command that is valid on ``o_compute_cmd`` in the clock of a strobe would
belong to the pulse just decided, and would come too late for it. Within the
scene rules a set takes far less than the shortest spacing of pulse strobes
(section 5.3), so the rule delays no pulse. Outside them, an event that would
be accepted while the state is not ``CMD_SENT`` is ignored and not logged,
and a flywheel pulse waits at the end of its window until the command has
been sent.

The bank and flags of the command are decided from the inputs in the clock in
which it is issued.

===================================================  ========================  ==========  ===============
Condition                                            ``bank``                  Swap        ``scene_first``
===================================================  ========================  ==========  ===============
CPI-first and ``i_scene_pending``                    not ``i_scene_bank``      yes         1
``i_scene_activated`` since the last command         ``i_scene_bank``          no          1
Prime after a flush of an unplayed scene-first set   ``i_scene_bank``          no          1
Otherwise                                            ``i_scene_bank``          no          0
===================================================  ========================  ==========  ===============

``i_scene_activated`` counts from the clock in which it is high, so a
priming command in that same clock already carries ``scene_first``. The host
must raise it no later than ``i_scene_valid``. A scene-first command whose
pulse was never issued before a drain (a disable or a loss of lock right after
the swap) passes its flag to the priming command after the flush, so the new
scene still starts from its own gain, clutter and noise state.

``o_scene_swap`` is high in the clock in which the swapping command is valid
on ``o_compute_cmd``. The gate command of a pulse
carries the same ``pulse_info_t`` as its compute command.

6.3 Scene values
----------------

The accept window of a pulse uses ``pri``, ``early`` and ``late`` of that
pulse's bank, so a new scene's values apply from its first pulse. The CPI
length that ends a CPI is that of the CPI's own bank.

7 Enable, disable and loss of lock
==================================

7.1 Enable
----------

The unit is off after reset. ``o_idle`` is high in the clock after a clock in
which the unit is off, ``enable`` and ``i_scene_valid`` are not both high and
``o_flush`` is low.
When both are high the unit leaves the off state and requests the priming
compute command. It then waits in the armed state and accepts the first
trigger event only in a clock in which ``i_shadow_valid``, ``i_coarse_idle``
and ``i_window_clear`` are all high, ``i_scene_busy`` is low, and the priming
command was valid on ``o_compute_cmd`` in an earlier clock. Because the scene
path is busy from the clock after a command until its set is written, the
first trigger waits for the priming set even if ``i_shadow_valid`` is still
high from an earlier run. That first event is a pulse whatever its time.
Events, glitches and early triggers before that clock are ignored and not
logged. Glitches are logged only in the armed-and-ready and running states.

7.2 Drain
---------

Clearing ``enable`` in any state but off, or a loss of lock, starts a drain.
No further pulse is issued, triggers are ignored and a compute request not
yet issued is cancelled. A gate command already scheduled is still issued.
The drain ends in the first clock in which all of these hold:

- at least three clocks have passed since the clock in which the drain was
  decided, so that a fault report of that clock, and a glitch held behind a
  loss of lock, reach the status table before the flush closes the record;
- no gate command is scheduled;
- at least ``gate_delay`` + a + 8 clocks have passed since the last gate
  command, so that its tag has reached the coarse delay. The arming time a
  is max(``arm_window``, 1) for a pulsed bank and 1 for a CW bank, which
  arms no gate and whose ``arm_window`` is not read;
- ``i_coarse_idle`` and ``i_window_clear`` are high and ``i_scene_busy`` is
  low;
- no set is open. A set is open from the clock in which its compute command
  is issued until ``i_scene_busy`` has been sampled high in a clock after the
  one in which the command is valid on ``o_compute_cmd``;
- the window wait is zero and ``i_release.valid`` was low in the clock
  before;
- ``i_rotator_busy`` was low in the clock before.

The window wait times the last receive window out of the output, whatever
the samples hold. ``i_release`` and ``i_rotator_busy`` are registered on
entry. In the clock after a release of a pulsed bank (``cw_mode`` 0 in
``i_scene[info.bank]``) the wait is loaded with max(``gate_width``, 1) +
2,081, and in the clock of ``o_gate_stop`` with ``gate_delay`` + D + 2,091,
both from the bank of the release or of the last pulse. It then counts down
to zero. A release of a CW bank loads nothing, because its window lasts
until the stop. The following table gives the clocks of a drain that the
window wait ends, with a the clock of the release at the tap bank input, w
the max(``gate_width``, 1) of its bank and c the gate close of a CW run.

============================  ==================  ====================
Event                         Pulsed              CW
============================  ==================  ====================
Drain end decided             a + w + 2,083       c + D + 2,119
``o_flush``                   a + w + 2,084       c + D + 2,120
``o_idle`` high (disable)     a + w + 2,086       c + D + 2,122
============================  ==================  ====================

The last output group of a pulsed window is a + w + 2,082 in M and
a + w + 2,083 in W, where the largest tap reaches 8,191 samples, and that of
a CW run c + D + 2,118 in M and c + D + 2,119 in W. Both builds decide in the
clock of the last group of W, so the flush comes after the last group of
either build and the status record counts its saturations. The tap bank's
window-clear flag rises in the clock of the decision at the latest, because
the input is zero after the gate, and the coarse delay is idle by then, so
neither sets the clock. The rotator reports a pulse at least 18 clocks
before the decision.

The ``gate_delay``, ``arm_window`` and ``cw_mode`` of the wait are those of
the bank of the last gated pulse, read when its gate command is issued. A
drain that starts just after a scene swap therefore still waits for the tag
of the old scene's last pulse, whatever the new scene's values. The old bank is not released
before the unit is idle (Interface specification, section 4.6), so it cannot
be reloaded while that tag is on its way.

The open-set condition keeps a flush away from a set the scene path has
accepted but not yet marked busy. With the grouper, which raises
``o_busy`` in the clock after the command, it delays no flush.

``o_flush`` is then high for one clock. After a disable the unit goes off and
``o_idle`` rises in the second clock after ``o_flush``, so that the status
record of the drained CPI, strobed in the clock after ``o_flush``, is visible
at the registers when ``STATUS.IDLE`` first reads 1. After a loss of lock, with
``enable`` still high and a scene valid, it primes again at once. The consecutive
missing count is cleared by the flush.

8 Log, reports and counters
===========================

Every fault gives one ``o_log`` entry and one ``o_report`` in the same
clock. The pulse number and the info of the report are those of the pulse
concerned, as below.

=============  ===========================================  ======================
Code           Pulse concerned                              Counter
=============  ===========================================  ======================
GLITCH         The pulse being waited for                   ``CNT_GLITCHES``
EARLY          The pulse being waited for                   ``CNT_EARLY``
MISSING        The flywheel pulse issued                    ``CNT_MISSING``
LATE           The flywheel pulse whose window was missed   ``CNT_LATE``
LOCK_LOST      The last pulse issued                        ``CNT_LOCK_LOST``
=============  ===========================================  ======================

The report has exactly one of ``glitch``, ``early``, ``missing``, ``late`` and
``lock_lost`` set. The entry of a trigger fault (EARLY, MISSING, LATE,
LOCK_LOST) is issued in the clock after the decision. A glitch entry is
issued in the first clock, from the clock after its detection on, in which
no trigger-fault entry is issued. Until then it waits in a one-entry hold,
and glitch entries leave in the order of detection.

One entry is enough. Trigger-fault entries come in at most two clocks in a
row, one decided at the end of a window and one decided on an event, because
events are at least L + 1 clocks apart and a window-end decision restarts the
window. Glitches are detected at least two clocks apart. A glitch entry is
therefore at most two clocks late. For example, with L = 4 and a MISSING
decision in clock d, a 4-clock trigger run from d − 9 is LATE and decided in
d + 1, and a 1-clock glitch from d − 4 is detected in d. The entries are
MISSING in d + 1, LATE in d + 2 and GLITCH in d + 3.

Counter strobes are one clock long, in the clock after the decision.
``CNT_PULSES`` counts every pulse strobe and ``CNT_TRIGGERS`` every accepted
trigger, including the first after enable. Bits 7 and above of ``o_count``
are zero.

9 Continuous-wave mode
======================

9.1 Source of each pulse
------------------------

A pulse belongs to a CW scene when ``cw_mode`` of its bank is 1. The source
of the pulse being waited for is the internal source when ``cw_mode`` and
``update_internal`` of its bank are both 1, and the trigger otherwise. Both
fields are read from the same bank as ``pri``, ``early`` and ``late``
(section 6.3). With ``cw_mode`` at 0, ``update_internal`` is ignored and the
unit behaves exactly as in the sections before this one.

With the trigger source a CW pulse is decided as in section 5. The glitch
filter, the accept window, the flywheel, the missing count, loss of lock,
the log and the counters are unchanged. A loss of lock drains the unit and
marks the CPI broken as in pulsed mode.

9.2 Trigger offset
------------------

Every pulse issued carries a signed offset e in ``info.offset``. For a CW
pulse decided on an accepted trigger in the running state, e is the
trigger's reference less its predicted clock:

  e = n_ref − (R + ``pri``) = offset of the event − ``pri``

with R and ``pri`` as in section 5.1. A trigger before the predicted clock
has a negative e and a trigger after it a positive e, so e lies from
−``early`` to ``late`` (−384 to 16 under the scene rules). The value
saturates to −512 and 511, the range of ``TRIG_OFFSET_W`` (10) bits, which
the scene rules never reach. The offset is 0 for the first pulse after an
enable or a loss of lock, for a flywheel pulse, for a pulse of the internal
source and for every pulse of a pulsed scene.

The compute command requested at the strobe of a CW pulse carries that
pulse's offset e. Its set is computed for the predicted clock of the next
pulse, which lies ``pri`` + e after the predicted clock of the pulse just
decided, so the geometry advances every position by that many clocks of
motion (Geometry unit specification, section 4.2). A compute command of a
pulsed scene, and the priming command after an enable, a loss of lock or a
flush, carry an offset of 0.

The offset is placed in the pulse's ``pulse_info_t`` at its strobe, so the
gate command, the notice, the tag and the release marker all carry it.
Reports and log entries that name the pulse carry it as well.

9.3 Internal source
-------------------

With the internal source no trigger is waited for. Trigger events, glitches
and triggers outside a window are ignored, logged nowhere and counted
nowhere, and ``CNT_TRIGGERS`` stays still. There is no missing trigger and
no loss of lock.

Let R be the reference of the last pulse. The strobe of the next pulse is in
clock R + ``pri`` − ``NOTICE_LEAD_CLOCKS`` − 1, its reference is R + ``pri``
and its gate command is valid in clock R + ``pri`` + ``ALIGN_CLOCKS``. The
references are therefore exactly ``pri`` clocks apart. As for a flywheel
pulse, a strobe waits while the pulse's compute command has not been sent,
and its reference is then the clock of the strobe plus
``NOTICE_LEAD_CLOCKS`` + 1. This does not happen within the scene rules.

A change of source at a scene swap takes effect with the new scene's first
pulse. Its window, or its internal strobe, is placed from the reference of
the last pulse of the old scene. A trigger before the window after a pulse
of the internal source is EARLY. Each pulse of the internal source clears the
consecutive-missing count, so a trigger-sourced scene that follows an
internal one counts its missing triggers from zero.

9.4 First pulse after enable
----------------------------

The first pulse waits for the conditions of section 7.1, except that
``i_window_clear`` is not required when the priming set's bank has
``cw_mode`` at 1. With the trigger source the first event in a clock in
which these hold is the pulse. With the internal source the first such clock
is the strobe, and the pulse's reference is that clock plus
``NOTICE_LEAD_CLOCKS`` + 1.

9.5 Gate stop and drain
-----------------------

The gate of a CW run stays open from the first pulse on, so the unit closes
it with a stop command when the run ends. Let c be the clock in which a drain
is decided in the running state (the clock in which ``enable`` is seen low,
or in which loss of lock is decided). ``i_ctrl.enable`` comes from the
register without a further stage, so after a disable c is the first clock
in which the ``bvalid`` of the write that clears it is high (Interface
specification, section 3.1). A pulse is issued only when its strobe (section
5.3) comes before c, because every strobe needs ``enable`` high in its own
clock. When the last pulse issued is a CW pulse with reference R and ``pri``
P of its own bank, the stop reference is

  n_stop = max(c, R + P)

which is the predicted reference of the first pulse that is not issued, or
the clock of the drain when that has passed. P is taken at the strobe of
the last pulse, so it stays that of the last pulse's bank after a swap has
made the other bank active. A disable after the last pulse of a scene has
outlasted its PRI, while the unit waits for the first window of a
trigger-sourced scene swapped in at that pulse, therefore gives n_stop = c,
and the new scene's set is flushed by the drain. ``o_gate_stop`` is high for one
clock in clock n_stop + ``ALIGN_CLOCKS`` (n_stop + 27), after any gate
command still scheduled. In that clock the ingress alignment delay outputs
the group of clock n_stop, and the gate closes as given in the Ingress unit
specification, section 6.4. A drain from the armed state, or after a pulsed
pulse, issues no stop command.

The drain then ends as in section 7.2, with the stop command taking the
place of the last gate command. No drain ends before the stop command has
been issued, and the wait of ``gate_delay`` + 9 clocks is counted from it,
with ``gate_delay`` of the last pulse's bank. ``arm_window`` plays no part.
As far as the wait is concerned, the drain can end from clock n_stop +
``gate_delay`` + 36 on. The stop loads the window wait (section 7.2), which
ends the drain in clock n_stop + ``gate_delay`` + D + 2,119 whatever the
samples hold. The clock at which ``STATUS.IDLE`` then rises is given in the
Interface specification, section 5.5.

10 Reset
========

Reset clears the synchronizer, the filter, all states and counts. After reset
the unit is off, ``o_idle`` is high, the next pulse is pulse 0 of CPI 0 and
every output strobe is low, ``o_gate_stop`` and ``o_notice`` included. A
reset in the middle of a CW run issues no stop command, because the ingress
gate is reset at the same edge.

11 Assertions
=============

The unit asserts that no compute command is issued while ``i_scene_busy`` is
high, that consecutive gate commands are at least ``PRI_MIN_CLOCKS −
EARLY_MAX_CLOCKS`` apart, that consecutive pulse strobes are at least
``PRI_MIN_CLOCKS − EARLY_MAX_CLOCKS − LATE_MAX_CLOCKS`` apart, that a strobe
comes only in the ``CMD_SENT`` state, that ``o_flush`` comes with neither a
gate nor a compute command, that ``o_flush`` never comes while a set is
outstanding (``a_no_flush_outstanding``), and that ``o_scene_swap`` comes only with a
CPI-first compute command. The spacing checks restart after every flush.

For CW it asserts that a stop is decided only while draining and for a CW
bank with an arming time of one clock, that
``o_gate_stop`` comes with no gate command, compute command or flush and is
never high two clocks in a row, that every ``o_gate_cmd`` has exactly one
``o_notice`` after the gate command before it (its own clock included), and
that every pulse and every compute command of a pulsed scene carries an
offset of 0. A drain never ends in a clock with a release on ``i_release``
(``a_no_release_at_drain_end``), and the window wait is nonzero in the clock
after every ``o_gate_stop`` (``a_stop_starts_wait``).

It also counts the compute commands on ``o_compute_cmd`` from the clock of
each pulse strobe on, and asserts that the count never exceeds one
(``a_one_command_per_pulse``). A command in the strobe clock itself counts
against the new pulse. A flush clears the count.

For ``a_no_flush_outstanding`` a set is outstanding from the clock in which
its command is valid on ``o_compute_cmd`` until ``i_scene_busy``, sampled
high in a later clock, is low again. The check is kept apart from the
design's own open-set flag, so it holds for a scene path that raises busy
any number of clocks after the command.
