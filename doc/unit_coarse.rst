.. ============================================================================
.. unit_coarse.rst : coarse delay unit specification
.. ============================================================================

=========================================
Potto-RTS Coarse Delay Unit Specification
=========================================

1 Function
==========

``prt_coarse`` delays the gated input stream by the coarse delay D of each
pulse, from 0 to 16,384 clocks (``COARSE_MAX_CLOCKS``), and releases the
pulses to the taps in order. Every input group is written to a single-port
RAM of 256-bit words, two groups to a word, whether or not the gate is open.
A pulse is played from its gate start to its gate end, and the output is zero
at every other clock. A release marker leaves with the first played group.

The unit has a fixed latency of ``LAT_COARSE`` (6) clocks, so a group that
enters at clock n leaves at clock n + 6 + D. D is taken per pulse from
``i_scene[info.bank].coarse_delay`` of the pulse's tag, so it can change
between pulses of different scenes.

In a continuous-wave (CW) run the gate stays open across many updates. The
unit then reads continuously at the write pointer less D and the pipeline,
and each update's tag only places its release marker beside the group at
which it leaves.

2 Ports
=======

The following table lists the ports. Types are those of ``prt_pkg``.

==================  =====  ==================  ==============================================
Port                Dir    Type                Description
==================  =====  ==================  ==============================================
``i_clk``           in     logic               Clock
``i_rst_n``         in     logic               Synchronous reset, active low
``i_data``          in     ``group_t``         Gated input group, one per clock
``i_gate``          in     logic               Group is inside a transmit gate
``i_tag``           in     ``pulse_cmd_t``     Pulse tag, valid with the first gated group
``i_tag_empty``     in     logic               The tag has no gated group (envelope miss)
``i_scene``         in     ``scene_t [1:0]``   Scene parameters of both banks
``i_flush``         in     logic               Drop every tag and stop playing
``o_data``          out    ``group_t``         Delayed group, zero outside a played pulse
``o_marker``        out    ``marker_t``        Release marker, valid with the first played group
``o_idle``          out    logic               No tag waiting and no pulse being played
``o_tag_count``     out    4 bits              Tags accepted and not yet released
==================  =====  ==================  ==============================================

3 Timing at the ports
=====================

3.1 Normal pulses
-----------------

Let a tag be accepted at clock s (``i_tag.valid`` high, ``i_tag_empty``
low, ``i_gate`` high). The gate end e is the last clock of the run of
``i_gate`` high that starts at s. With D read from the tag's bank in clock s,
the unit drives the following.

==========================  ================================================
Clock t                     Output
==========================  ================================================
s + 6 + D                   ``o_marker.valid`` high, first group of the pulse
s + 6 + D to e + 6 + D      ``o_data`` = ``i_data`` of clock t − 6 − D
Any other clock             ``o_data`` = 0 and ``o_marker.valid`` low
==========================  ================================================

``o_marker.info`` is the tag's ``info`` and ``o_marker.set_present`` is
always 0, because the taps fill it in. The samples between the end of one
pulse and the release of the next are forced to zero, so a change of D at a
scene boundary can neither replay nor skip samples.

3.2 Empty tags
--------------

A tag with ``i_tag_empty`` high at clock s plays no group. Its marker leaves
at clock s + 6 + D with ``o_data`` zero, and ``o_data`` stays zero until the
next release.

3.3 Idle and tag count
----------------------

``o_tag_count`` counts the tags that have been accepted and not yet released.
It rises in the clock after acceptance and falls in the clock after the
release decision, which is made in clock (s with bit 0 cleared) + 2 + D'
where D' is D with bit 0 cleared. With at most seven sets in flight it never
exceeds 8 (``SETS_IN_FLIGHT_MAX`` + 1).

``o_idle`` is low from the clock after a tag is accepted until the clock in
which the pulse's last group (or an empty tag's marker) is on ``o_data``,
and high when no tag is counted and no pulse is being played.

3.4 Continuous-wave runs
------------------------

A tag accepted in a clock in which ``i_gate`` was already high in the clock
before joins the gate that is open. Only the tags of a CW run after its
first update do so, because a pulsed tag always comes with the first clock
of its gate. The first tag of a CW run is accepted as in section 3.1.

Let the run's first tag be accepted at clock s_0 and its gate end be e, the
last clock of the run of ``i_gate`` high, which lies after the last tag of
the run. A joining tag accepted at clock s_k is released in the same clock
as it would be alone, from the D of its own bank, and the unit drives the
following.

==========================  ================================================
Clock t                     Output
==========================  ================================================
s_0 + 6 + D to e + 6 + D    ``o_data`` = ``i_data`` of clock t − 6 − D
s_k + 6 + D                 ``o_marker.valid`` high, ``o_marker.info`` of tag k
Any other clock             ``o_data`` = 0 and ``o_marker.valid`` low
==========================  ================================================

The read is neither restarted nor interrupted at a joining tag, so the
output is never zeroed while the gate is open, and the release of update k
is the group s_k, played in clock s_k + 6 + D. D must be the same for every
tag of a run, and the unit asserts it. A D that differs would misplace the
marker, and the host rejects such a scene with STEP. When the gate closes,
the run ends with group e in clock e + 6 + D, and the unit becomes idle as
after a pulse.

3.5 Flush and reset
-------------------

``i_flush`` drops every counted tag and every gate end, and stops a pulse
that is being played. The output is zero from the clock after the flush.
The timing unit issues it only when the sample path is idle.

Reset clears the tag store, the read state and the write address, and
ends a CW run at once. The output
is zero from the clock after ``i_rst_n`` is sampled low. The RAM is
not cleared, and no pulse is played from data written before the reset,
because every played group is written after its own tag.

4 Storage
=========

The delay memory is one ``prt_ram_sp`` of 8,196 words of 256 bits, which
holds 16,392 groups, the longest delay plus the unit's six-clock pipeline and
two groups. Group g of the stream is stored at group address g modulo 16,392,
in word (address div 2), with even addresses in bits 127:0 and odd addresses
in bits 255:128.

The RAM has one port, so writes and reads take alternate clocks. A word is
written in the clock after its odd group arrives, and a read is issued in the
clocks between. The following table gives the schedule for a group g that
arrives at clock g and is even. An odd group shares the word of g − 1.

=====================  ==================================================
Clock                  Step
=====================  ==================================================
g + 2                  Word g / 2 written
g + 3 + D'             Word read (D' is D with bit 0 cleared)
g + 4 + D'             Even group selected, odd group one clock later
g + 6 + D              Group on ``o_data``
=====================  ==================================================

An odd D takes one more register on the output side, so the latency is exact
for both parities. With D = 16,384 a word is read at least six clocks before
it is overwritten.

5 Tag store
===========

Tags are kept in a ``prt_fifo`` of ``TAG_FIFO_DEPTH`` (8) entries and the
gate ends in a second one of the same depth. The following table gives an
entry of the tag FIFO, written in the clock the tag is accepted.

=================  ======  ===================================================
Field              Bits    Meaning
=================  ======  ===================================================
``info``           35      ``pulse_info_t`` of the tag
``empty``          1       Empty tag
``odd``            1       Bit 0 of D
``start``          15      Group address of the gate start
``release``        16      Release clock on a free-running 16-bit clock count
``join``           1       The tag joins a gate that is already open (CW)
=================  ======  ===================================================

A gate end entry holds the group address of the last gated group and is
written in the clock after ``i_gate`` falls. The head tag is released in the
clock whose count equals its release clock, and a pulse ends when the group
being selected has the address at the head of the gate end FIFO, which is
then removed. Releases leave in tag order.

6 Rules for the environment
===========================

The scene rules of the Interface specification, section 4.5, keep the
following true, and the unit asserts each of them.

- The marker of pulse k + 1 leaves at least four clocks after the last group
  of pulse k (or after its marker, for an empty tag). The exact bound is
  2 − odd(D_k) + odd(D_k+1) + odd(s_k+1) clocks, because the single RAM port
  must finish the reads of pulse k before the reads of pulse k + 1 begin.
- No tag is offered while the tag FIFO holds 8 entries.
- A tag that is not empty arrives with ``i_gate`` high. ``i_gate`` is
  never high in the clock before a tag, except for a joining tag.
- A joining tag has the same D as the pulse being played, and is released
  while that pulse is being selected.
- A tag is at the head of the FIFO by its release clock.

If a release of a tag that does not join comes while a pulse is still
being selected, the new pulse
takes over the read, the old pulse is cut short, and its gate end is dropped
so that later pulses stay in step.

7 Implementation results
========================

The unit was synthesized alone for the ASAP7 slow corner (RVT cells) with a
2,604 ps clock and the unit constraints, before placement, by the synthesis
script of ``make synth``. The RAM wrapper maps the 8,196 words onto 33
macros of 256 words, and the last of them holds only four words. The
following table gives the result, which is the same in both builds.

=====================  ==========================================
Quantity               Result
=====================  ==========================================
Cells                  10,646, of which 1,710 registers
Area                   92,300 µm², of which 90,812 µm² in macros
Setup slack estimate   +307 ps
=====================  ==========================================

The layout and equivalence results of ``make pnr`` are given in the
Implementation report, sections 5 and 6.
