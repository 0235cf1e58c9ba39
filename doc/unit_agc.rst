.. ============================================================================
.. unit_agc.rst : AGC and status record unit specification
.. ============================================================================

======================================
Potto-RTS AGC and Status Specification
======================================

1 Function
==========

``prt_agc`` adds clutter and noise to the 41-bit tree output and scales the
sum to the 16-bit converter output with a coarse shift and a fine gain,
rounds, saturates, and drives the output pins and markers. It measures the
peak magnitude of the sum over each CPI, and in automatic mode sets the gain
of every CPI from the peak of the one before. The gain changes only at the
group of a CPI-first marker. In a continuous-wave scene the peak window of
each CPI starts a fixed number of groups before its first marker, which the
unit learns from the update notice of the timing unit.

``prt_status`` collects the counts of each CPI from the units that see its
pulses, and emits one status record per CPI when the CPI has left the output.

2 AGC ports
===========

The following table lists the ports of ``prt_agc``.

==================  =====  ==================  ============================================
Port                Dir    Type                Description
==================  =====  ==================  ============================================
``i_clk``           in     logic               Clock
``i_rst_n``         in     logic               Synchronous reset, active low
``i_tree``          in     ``tree_group_t``    Tree output, four lanes of 41-bit I and Q
``i_marker``        in     ``marker_t``        Marker, valid with the first group of a pulse
``i_clutter``       in     ``tree_group_t``    Clutter of the group on ``i_tree`` one clock before
``i_noise``         in     ``tree_group_t``    Noise of the group on ``i_tree`` one clock before
``i_notice``        in     ``notice_t``        Notice of an update, one clock per update
``i_ctrl``          in     ``ctrl_t``          Instrument set-up
``i_scene``         in     ``scene_t [1:0]``   Scene parameters of both banks
``o_dac_valid``     out    4 bits              Lane valid
``o_dac_data``      out    ``group_t``         Output group
``o_dac_ovr``       out    4 bits              Lane saturated
``o_pulse_marker``  out    logic               Marker on the output group
``o_cpi_marker``    out    logic               Marker of a CPI-first pulse on the output group
``o_out_marker``    out    ``marker_t``        The marker as it leaves
``o_gain_shift``    out    6 bits              Shift applied to the output group
``o_gain_fine``     out    16 bits             Fine gain applied to the output group
``o_saturations``   out    3 bits              Lanes saturated in the output group
``o_count``         out    ``count_evt_t``     ``CNT_OUT_SAT`` strobe
==================  =====  ==================  ============================================

3 Output timing
===============

The clutter and noise that belong to the group on ``i_tree`` in clock t are
on ``i_clutter`` and ``i_noise`` in clock t + 1. Both inputs read as zero
when left unconnected, and so does ``i_notice``, which is read only in
continuous-wave scenes (section 5.2).

A group on ``i_tree`` in clock t leaves on ``o_dac_data`` in clock t + 10
(``LAT_AGC``). Its marker, if any, leaves in the same clock on
``o_out_marker``, ``o_pulse_marker`` (``valid``) and ``o_cpi_marker``
(``valid`` and ``cpi_first``). ``o_dac_ovr``, ``o_saturations``,
``o_count``, ``o_gain_shift`` and ``o_gain_fine`` belong to the group on
``o_dac_data`` in the same clock.

``o_dac_valid`` is all ones in every clock that follows a clock edge with
``i_rst_n`` high, and zero otherwise. The group of clock t is output as
computed only if ``i_rst_n`` is high at every clock edge from the end of
clock t to the end of clock t + 9. Otherwise the output data, flags, counts
and marker of that clock are zero.

4 Output arithmetic
===================

Every real component s (I or Q of a lane) is the exact sum s = tree + clutter
+ noise of that component. The tree is bounded by 2^39 (Numbers
specification, section 2), the clutter by 2^34 (Clutter unit specification,
section 7) and the noise by 2^31 (Noise unit specification, section 4.2), so
s stays below 2^40 in magnitude and is held in 41 bits without wrap. s is
scaled with the gain in use as given in the Numbers specification, section 3.

  y = sat16((s · fine + 2^(14 + shift)) >> (15 + shift))

The product is exact (57 bits), the shift is arithmetic, the rounding is
half up, and sat16 clamps to −32,768 and 32,767. The formula holds for every
shift from 0 to 63, and a shift past 41 gives 0 or −1 before saturation. A
lane saturates when its I or Q is clamped, which sets its ``o_dac_ovr`` bit.
``o_saturations`` is the number of saturated lanes (0 to 4), and
``o_count[CNT_OUT_SAT]`` is high when it is not zero.

The multiply is split into three partial products of s (bits 13:0, 27:14
and 40:28) with the fine gain, and the sum, the rounding and the saturation
each take a clock of their own. The three clocks before the multiply hold the
input register and the sum. The sum is split at bit 21 because the clutter
and noise ports are timed late in the clock. In the second clock the low 21
bits of the three operands are added with their carry, and the high 20 bits
are added without it. In the third clock the carry is added to the high
part, and the magnitude for the peak of section 5 is taken from the same
result. That clock was a plain copy of the sum before the split, so the
latency and the timing of every output are unchanged.

5 Peak measurement
==================

5.1 Pulsed scenes
-----------------

The peak P_n of CPI n is the largest magnitude of I or Q over the four lanes
of every group of s whose tree part arrives on ``i_tree`` in clocks m_n to
m_{n+1} − 15, where m_n is the arrival clock of the CPI-first marker of
CPI n. The magnitude is taken as a 41-bit unsigned value, so −2^40 gives
2^40 and nothing saturates. The last 14 groups before the next CPI-first
marker are not counted. They lie inside the quiet gap of ``GUARD_CLOCKS``
(64) that the scene rules keep before every release, so no echo is lost.
The peak restarts with the marker's own group, and markers without
``cpi_first`` do not affect it. Before the first CPI-first marker after
reset, the peak covers every group that arrived after the reset.

5.2 Continuous-wave scenes
--------------------------

A continuous-wave scene has no quiet gap, so the last groups before a
CPI-first marker carry echo. Their peak is counted toward the next CPI
instead, and the gain of every CPI is still ready at its first marker. The
peak of CPI n covers the groups that arrive on ``i_tree`` in clocks r_n to
r_{n+1} − 1, where r_n is the restart clock of CPI n, normally
m_n − ``AGC_LEAD_CLOCKS``. ``AGC_LEAD_CLOCKS`` (L_agc, 14) is the time from a
group's arrival to the last stored peak that the gain calculation of section
7 reads for the next marker, so the end of each CPI's window is the same as
in a pulsed scene and only its start moves 14 groups earlier. The following
table gives the values that set r_n.

=========================  ====================================================================
Value                      Definition
=========================  ====================================================================
t                          Clock in which ``i_notice.valid`` is high
b                          ``i_notice.info.bank``
m                          t − ``i_notice.age`` + ``gate_delay``\ (b) + ``coarse_delay``\ (b) + ``LATENCY_CLOCKS`` − ``LAT_AGC``
r                          max(m − ``AGC_LEAD_CLOCKS``, t)
=========================  ====================================================================

A notice is used when ``info.cpi_first`` is set and ``i_scene[b].cw_mode`` is
1, both read in clock t. m is then the arrival clock of the update's
CPI-first marker on ``i_marker``, because ``o_pulse_marker`` leaves the top
at n_ref + ``gate_delay`` + Λ + D and the AGC adds ``LAT_AGC``. With
``LATENCY_CLOCKS`` at 72 and ``LAT_AGC`` at 10, m = t − age + gate_delay + D
+ 62. The peak restarts with the group of clock r, and the restart is exact
when the notice comes at least 14 clocks before the marker (age ≤
gate_delay + D + 48). A later notice restarts the peak with the group of its
own clock t, and the groups from m − 14 to t − 1 then count toward neither
CPI. Other notices are ignored.

In a continuous-wave scene the CPI-first marker itself does not restart the
peak. The scene is that of ``i_scene[info.bank]`` of the marker, read in
clock m + 2, when the marker also selects the gain (section 6). The gain is
replaced only at the marker, as in a pulsed scene.

Up to 8 restarts can wait at once, one per CPI-first update between its
notice and its restart. They are kept in order of arrival, and each restart
clock must not lie before that of the notice ahead of it. Both conditions
are asserted. In a pulsed scene no notice is used, so the peak, the gain
and the output are bit-identical to release 1.1.

6 Gain selection
================

The gain in use is a 6-bit shift and a 16-bit unsigned fine gain (2^-15). It
is replaced only at a marker with ``cpi_first`` set, and the new value
already applies to the marker's own group. The mode is ``i_ctrl.agc_mode``
sampled in clock m + 2, where m is the marker's arrival clock, so a change of
the mode register takes effect at the next CPI-first marker. The following
table gives the new gain.

============  ================  ==================================================
Mode          Marker            New gain
============  ================  ==================================================
1 manual      any               ``agc_manual_shift`` and ``agc_manual_fine`` in clock m + 2
2 frozen      any               Unchanged
0 or 3 auto   ``scene_first``   ``agc_init_shift`` and ``agc_init_fine`` of ``i_scene[info.bank]`` in clock m + 2
0 or 3 auto   other             Automatic update of section 7 from P of the CPI that ends
============  ================  ==================================================

After reset the gain in use is shift 17 and fine 0x8000, the reset value of
``AGC_MANUAL``, and the stored peak is zero.

7 Automatic update
==================

The update sets the gain so that the last CPI's peak P lands at the target T
(``i_ctrl.agc_target``, sampled in clock m − 8). It uses a normalized
reciprocal from a 64-entry table and one Newton step, and no division. Every
step below is exact integer arithmetic, and floor() truncates toward zero on
these non-negative values.

1. If P = 0 or T = 0 the gain is unchanged.
2. k is the position of the leading one of P (0 to 40).
3. m = floor(P · 2^(15 − k)), so 2^15 ≤ m < 2^16.
4. i is bits 14:9 of m, and Y0 = floor(2^31 / (2^15 + 512 · i + 256)).
5. d = 2^32 − m · Y0, which lies between 0 and 2^32.
6. R = floor(Y0 · d / 2^31).
7. Q = T · R, and q is the position of the leading one of Q (15 to 31).
8. raw = 16 + k − q.
9. If raw < 0, shift = 0 and fine = 65,535 (largest gain).
   If raw > 40, shift = 40 and fine = floor(Q / 2^(q − 14)).
   Otherwise shift = raw and fine = floor(Q / 2^(q − 15)).

Over every m, R is below 2^31 / m by less than 2^-13 of its value, so
outside the clamps of step 9 the peak lands just below T. The table values
lie from 32,896 (i = 63) to 65,027 (i = 0). The calculation runs every clock
in a ten-clock pipeline from the stored peak, so its result is ready at every
marker.

8 AGC assertions
================

The unit asserts that every output marker is the input marker of ten clocks
before, that the restarts of section 5.2 neither overflow nor come out of
order, that a continuous-wave CPI-first marker arrives 14 clocks after the
restart that was computed for it when its notice came in time, that clutter and noise stay within their bounds, that the gain in use
changes only at a CPI-first marker, that a saturated lane is clamped to a
full-scale value, and that ``o_saturations`` equals the number of
``o_dac_ovr`` bits set.

9 Status record
===============

9.1 Ports
---------

The following table lists the ports of ``prt_status``.

======================  =====  =====================  ==========================================
Port                    Dir    Type                   Description
======================  =====  =====================  ==========================================
``i_clk``               in     logic                  Clock
``i_rst_n``             in     logic                  Synchronous reset, active low
``i_scene``             in     ``scene_t [1:0]``      Scene parameters of both banks
``i_timing_report``     in     ``timing_report_t``    Trigger faults of a pulse
``i_ingress_report``    in     ``ingress_report_t``   Gate counts of a pulse, at gate close
``i_set_done``          in     logic                  A set was queued
``i_set_header``        in     ``set_header_t``       Header of that set
``i_gate_cmd``          in     ``pulse_cmd_t``        Gate command of an issued pulse
``i_rotator_report``    in     ``rotator_report_t``   Rotated saturations and turned-off members of a pulse
``i_out_marker``        in     ``marker_t``           Marker leaving the output
``i_out_saturations``   in     3 bits                 Lanes saturated at the output
``i_gain_shift``        in     6 bits                 Gain of the output group
``i_gain_fine``         in     16 bits                Gain of the output group
``i_flush``             in     logic                  End of a drain, one clock
``o_record_valid``      out    logic                  Record strobe, one clock
``o_record``            out    ``status_rec_t``       Record of the CPI that ended
======================  =====  =====================  ==========================================

9.2 Collection
--------------

Each count belongs to the CPI of the pulse it came from, taken from the
``info.cpi`` of the report, the set header or the marker. Several CPIs can
be in flight at once, so the counts that arrive ahead of the output are kept
in a table of 16 entries indexed by bits 3:0 of the CPI number. Each entry
has four groups of fields, one per source, and each group remembers the CPI
number that last wrote it. A report for a CPI whose number differs from the
stored one restarts the group at zero before adding. The following table
gives the sources.

=====================  ==============================  ================================================
Record field           Source                          Added
=====================  ==============================  ================================================
``trigger_faults``     ``i_timing_report.valid``       Number of ``glitch``, ``early``, ``missing``, ``late`` set
``broken``             ``i_timing_report.valid``       Set by ``lock_lost``
``overrange``          ``i_ingress_report.valid``      ``overrange``
``gaps``               ``i_ingress_report.valid``      ``gaps``
``dropped``            ``i_set_done``, see below       ``dropped``
``dropped``            ``i_rotator_report.valid``      ``dropped``
``dropped_power``      ``i_set_done``, see below       ``dropped_power``
``coef_saturations``   ``i_set_done``, see below       ``coef_saturations``
``coef_saturations``   ``i_rotator_report.valid``      ``saturations``
``pulses``             ``i_out_marker.valid``          1
``set_faults``         ``i_out_marker.valid``          1 when ``set_present`` is low
``out_saturations``    Every clock of the output CPI   ``i_out_saturations``
``gain_shift``         First marker of the CPI         ``i_gain_shift``
``gain_fine``          First marker of the CPI         ``i_gain_fine``
``scene_id``           First marker of the CPI         ``i_scene[info.bank].scene_id``
``cpi``                First marker of the CPI         ``info.cpi``
=====================  ==============================  ================================================

Every count saturates at the largest value of its record field. The record's
``coef_saturations`` is the saturating sum of the grouper's and the rotator's
groups, and its ``dropped`` likewise sums the grouper's dropped contributions
and the members that the taps turned off at the window edge. The members
turned off add no dropped power. A report takes two clocks to reach the table and a set header three,
so a report that arrives later than that before its CPI's record is emitted
is not counted in it.

A set header counts only for a pulse that has been issued, which the unit
sees as the pulse's gate command (``i_gate_cmd``). Sets are computed one
pulse ahead, so the set computed at the last strobe before a drain is
flushed unplayed, and the prime after the drain computes the same pulse
again. A header whose ``info.pulse`` is newer than that of the last gate
command, or that arrives before any gate command since reset, is therefore
held. Any other header, such as that of a late or stale set, goes to the
table directly. Pulse numbers are compared modulo 2^16.

Up to two headers are held, in pulse order. The oldest is added to the table
three clocks after the gate command of its pulse, and ``i_flush`` discards
both. The compute command of the next pulse is requested at the strobe of
the pulse just decided, and the gate command of that pulse follows its
strobe by the delay in the following table. A set that takes less than this
delay finishes while the header of the decided pulse still waits, so two are
held. This happens with the internal source for any set shorter than 172
clocks. A third header cannot arrive, because the next compute command is
requested only at the next strobe, which comes at least
``pri`` − ``early`` − ``late`` clocks (3,440) after the last and thus after
every gate command of the earlier pulse.

======================  ======================================
Source of the pulse     Gate command after the strobe (clocks)
======================  ======================================
Accepted trigger        17
Flywheel                17 − ``late``
Internal source (CW)    ``NOTICE_LEAD_CLOCKS`` + 28 (172)
======================  ======================================

Every gate command comes long before its pulse's marker reaches the output.

The rotator's report of a pulse is the latest of them. In the top it leaves
the tap bank G + 2,065 clocks after the pulse's marker enters it, where G is
``gate_width`` of the pulse's scene, or 4 clocks after the next marker enters
it when that marker comes first (Tap Bank specification, section 11.7). A
CW update that the next load cuts short is reported 14 clocks after the next
marker enters, because the old set's results still in the rotator are
counted with it. The report reaches the table two clocks later.

When the next CPI's first marker closes the record, the marker leaves the
output 36 clocks (``LAT_TAPS`` + ``LAT_AGC``) after it enters the tap bank.
The scene rules keep the markers at least G + 2,112 clocks apart (G of the
earlier pulse). Across a scene change STEP gives this spacing for any
``arm_window``, also with ``arm_window`` 0 and ``gate_width`` 1 (2,113
clocks). Within a scene WINDOW gives at least ``gate_delay`` + G + 2,112 at
the shortest PRI_min of 3,456 clocks (G up to 1,344). The report is thus in
the table at least 81 clocks before the record is taken, and a report is
never cut short by the scene rules.

When a drain closes the record, the flush comes at the earliest
max(G, 1) + 2,084 clocks after the last marker enters the tap bank, at least
19 clocks after the report leaves it, also in envelope mode, where the gate
can close early while G stays ``gate_width``. The timing unit also holds the
flush until three clocks after the tap bank's rotator busy flag has fallen
(Timing unit specification, section 7.2), so the report is in the table
when the record is taken.

9.3 Output CPI and emission
---------------------------

An output marker opens a new output CPI when ``cpi_first`` is set, when no
CPI is open, or when its ``info.cpi`` differs from the open one. Output
saturations are added to the open CPI in every clock from its first marker
up to the clock before the next CPI opens or ``i_flush`` closes it, including
the first marker's own clock.

A record is emitted when an open CPI is closed, with ``o_record_valid`` high
for one clock. A CPI closes when the next one opens or at ``i_flush``, and
the record is valid in the clock after that marker or flush. The timing unit
gives the flush at the end of every drain, after a disable or a loss of
lock, once the last window has left the output. Its ``o_idle`` rises in the
clock after the record strobe (Interface specification, sections 3.8 and
5.2). ``broken`` is set when a lock loss was reported for the CPI or when
``pulses`` differs from the ``cpi_len`` of the CPI's scene, sampled at its
first marker. ``o_record`` holds its value until the next record.

9.4 Continuous-wave scenes
--------------------------

The unit has no mode of its own, and the rules of 9.2 and 9.3 give the
record of a continuous-wave CPI. Its record is emitted in the clock after the
first marker of the next CPI has left the output, which is when the next
CPI's first release has left the output, and a drain after a disable or a
loss of lock emits the last record at its flush. The output
saturations of CPI n are those of the output groups from its first marker to
the clock before the next CPI's first marker, with no gap between the two.

The reports reach the table in time also without a quiet gap. The rotator
reports a pulsed update at the latest 4 clocks after the next marker enters
the tap bank, which is 30 clocks before that marker leaves the output, and a
CW update at the latest 14 clocks after it, which is 20 clocks before. A set
header comes one update ahead, and with the internal source the header of
the next update can arrive before the gate command of the current one, which
is the case of two held headers in 9.2. The ingress and timing reports of an
update must reach ``prt_status`` at least two clocks before the next
update's marker leaves the output. The ingress reports an update with the
tag of the next one on the input side, which then still has to pass the
coarse delay and the 36 clocks of the tap bank and the AGC, so this always
holds. The ingress report of the last update of a run comes with the stop
command and is counted by the drain close, which comes more than 2,000
clocks later.

Reset closes the open CPI without a record, marks every table group unused
and discards a held set header. ``o_record`` is zero after reset.

10 Implementation results
=========================

Each unit was synthesized alone for the ASAP7 slow corner (RVT cells) with a
2,604 ps clock and the unit constraints, before placement, by the synthesis
script of ``make synth``. The following table gives the result, which is the
same in both builds.

==============  ======  =========  ===========  ====================
Unit            Cells   Registers  Area (µm²)   Setup slack estimate
==============  ======  =========  ===========  ====================
``prt_agc``     28,579  5,749      4,316        +25 ps
``prt_status``  14,241  3,622      2,108        +24 ps
==============  ======  =========  ===========  ====================

The ``prt_agc`` row is of the unit with the sum split of section 4, from the
synthesis script of ``make synth`` run on that unit alone. Its latest path
runs from the gain in use through a fine-gain partial product. The same run
on the unit before the split gave 28,637 cells, 5,733 registers and an
estimate of −16 ps, with the latest path from the ``i_clutter`` and
``i_noise`` ports into the sum register. The ``prt_status`` row is of the unit with its two-entry set
header hold, from the same script run on that unit alone. The same run on
the unit with the one-entry hold gave 14,037 cells, 3,533 registers and
+25 ps, where an earlier run had given 14,091 cells and an estimate of
+73 ps. Synthesis trades spare time for area, so the slack is small.

Both units were laid out on this RTL by the steps of ``make pnr``, and each
routed netlist is equivalent to its RTL. ``prt_agc`` gives the same netlist
in both builds. The following table gives the layout results, with slack in
ps at the slow (WC) and fast (BC) corners.

==============  =======  ===  ========  ========  =======  ========  =======
Unit            Cells    DRC  Unrouted  WC setup  WC hold  BC setup  BC hold
==============  =======  ===  ========  ========  =======  ========  =======
``prt_agc``      45,476    0         0    +291.6    +80.7   +1040.4    +12.7
``prt_status``   23,762    0         0    +311.8    +34.9   +1029.1    +18.7
==============  =======  ===  ========  ========  =======  ========  =======

The Implementation report, section 9, gives the run times and the
equivalence checks.
