.. ============================================================================
.. unit_taps.rst : tap bank, window memory and adder tree
.. ============================================================================

==========================
prt_taps Tap Bank
==========================

1 Design
========

``prt_taps`` applies the coefficient set of each pulse to the coarse-delayed
sample stream. It keeps the recent coarse output in a window memory, gives
each of its 32 taps the samples at n−d and n−d−1 for every sample of the
clock, forms two exact complex products per sample and channel, and sums the
32 taps in an exact 41-bit adder tree. Paths that share an integer delay share
one tap, and their interpolation weights arrive already summed, as in "A
Resource-Efficient Streaming FPGA Radar Channel Emulator for Real-Time HIL
Testing of SAR/GMTI Systems", section 5.

The window is held in 1,024-bit words of eight consecutive groups. In W a
word is 32 consecutive samples, in M it is eight sample times of all four
channels. There are four copies of the window memory, each serving eight
taps, and each copy is split into an even-word and an odd-word single-port
bank. A fixed 16-clock frame gives every tap one read of each bank and every
bank one write, so the memories never see two requests in one clock. Each tap
keeps up to three words in a prefetch buffer. A word that has just been
completed is broadcast to all prefetch buffers, so a tap with a small delay
never waits for the RAM.

The coefficient sets come from the set queue of ``prt_group``. The unit loads
the next set into shadow registers ahead of time and makes it active when the
pulse's release marker passes.

The unit is made of these modules.

======================  ======================================================
Module                  Contents
======================  ======================================================
``prt_taps``            Word assembly, broadcast, marker pipeline, read
                        counters, window-clear flag
``prt_tap_shadow``      Set queue reader, shadow registers, pulse matching,
                        log and counter strobes
``prt_window``          One window copy: even and odd banks, written bits,
                        read schedule
``prt_tap_prefetch``    One tap: delay state, three-word buffer, sample
                        selection
``prt_tap_mac``         One tap: active coefficients, complex products, tap sum
``prt_tap_tree``        Adder tree over the built taps
======================  ======================================================

1.1 Parameters
--------------

The following table gives the parameters of ``prt_taps``.

==========  =======  =========================================================
Parameter   Default  Meaning
==========  =======  =========================================================
``BUILD``   W        Build, W or M
``COPIES``  4        Window copies built, 1 to 4
==========  =======  =========================================================

Copy c serves taps 8c to 8c + 7, and taps of index 8 × ``COPIES`` and above
are not built. The shadow still loads all 32 slots of a set with the same
handshake, and the slots of absent taps are ignored. The adder tree keeps its
five levels and sums only the built taps, so the latency is 26 clocks at every
size. For a set whose valid slots all lie below 8 × ``COPIES``, ``o_tree`` is
bit-identical to that of the full bank. The product builds 4 copies, and the
smaller sizes exist for layout (section 10) and gate-level simulation.

2 Ports
=======

The following table lists the ports. Types are those of ``prt_pkg``.

=====================  =====  ==================  =================================================
Port                   Dir    Type                Meaning
=====================  =====  ==================  =================================================
``i_clk``              in     logic               Clock
``i_rst_n``            in     logic               Synchronous reset, active low
``i_data``             in     ``group_t``         Coarse delay output, one group per clock
``i_marker``           in     ``marker_t``        Release marker, valid with the pulse's first group
``i_flush``            in     logic               Empty the shadow, forget the expected pulse
``i_setq_valid``       in     logic               The set queue holds a set
``i_setq_header``      in     ``set_header_t``    Header of the oldest set
``o_setq_rd_en``       out    logic               Read one slot of the oldest set
``o_setq_rd_slot``     out    5 bits              Slot index of the read
``i_setq_rd_data``     in     ``slot_t``          Slot, one clock after the read
``o_setq_pop``         out    logic               Remove the oldest set, one clock
``o_tree``             out    ``tree_group_t``    Sum of the 32 taps, four lanes
``o_marker``           out    ``marker_t``        Marker aligned to ``o_tree``
``o_shadow_valid``     out    logic               The shadow holds a set
``o_window_clear``     out    logic               The window holds only zeros
``o_log``              out    ``log_evt_t``       Error log entry, one clock
``o_count``            out    ``count_evt_t``     Strobes ``CNT_SET_LATE`` and ``CNT_SET_STALE``
=====================  =====  ==================  =================================================

Every output is driven from a register.

3 Timing at the ports
=====================

3.1 Clock numbering
-------------------

A value at an input in clock n is the value sampled by the rising edge that
ends clock n. Group n is the group on ``i_data`` in clock n, where n counts
clocks from the first clock after reset (the first group after reset is group
0).

3.2 Latency and markers
-----------------------

The tree output for group n is on ``o_tree`` in clock n + 26
(``LAT_TAPS``). A marker on ``i_marker`` in clock n0 appears on ``o_marker``
in clock n0 + 26 with the same ``info`` and with ``set_present`` set when the
pulse found its set (section 5.3). ``o_marker.valid`` is low in every other
clock. Markers must be at least 32 clocks apart.

3.3 Output equation
-------------------

Let n0 be the group of the most recent marker at or before group n. A sample
belongs to the pulse when its group is n0 or later. Every sample of an
earlier group is read as zero by the pulse, whatever the input held then.
Let x(i) be sample i of a channel, with this rule applied.

For each tap t with an active slot, let d be its delay and W0, W1 its
coefficients. For lane k = 0 to 3 of the output group n:

=====  ====================================  ====================================  ==============
Build  x0                                    x1                                    Coefficients
=====  ====================================  ====================================  ==============
W      sample 4n + k − d                     sample 4n + k − d − 1                 channel 0
M      channel k, sample time n − d          channel k, sample time n − d − 1      channel k
=====  ====================================  ====================================  ==============

In W, sample i is lane i mod 4 of group ⌊i/4⌋. The output lane is then

  re = Σ (W0.re·x0.re − W0.im·x0.im + W1.re·x1.re − W1.im·x1.im)

  im = Σ (W0.re·x0.im + W0.im·x0.re + W1.re·x1.im + W1.im·x1.re)

summed over the taps with a valid slot, exactly, as 41-bit signed values.
Taps with an invalid slot contribute zero.

The groups n0 − 14 to n0 − 1 before every marker give an output of exactly
zero on all lanes. In these clocks the taps already hold the delays of the
new pulse while the old coefficients are still active. The quiet gap after
every receive window keeps the input zero there, so a running system never
sees the difference.

The active set for groups n0 and later is the one chosen at the marker of n0
(section 5.3). Before the first marker after reset no slot is valid and the
output is zero. A reset of at least 13 clocks leaves every pipeline register
of the datapath at zero.

3.4 Delay range
---------------

The tap delay d is ``TAP_DELAY_W`` (13) bits. In W every value works,
0 to 8,191, and the specified range is 0 to 8,190. In M the specified range
is 0 to 2,046, and a slot whose delay exceeds 2,047 is loaded as invalid.

4 Arithmetic
============

Samples are 16-bit signed and coefficients 18-bit signed (``coef_t``). Each
tap and lane splits every sample into a signed high byte and an unsigned low
byte. The first stage sums, for each byte, the two real products that meet in
the real or imaginary part of a complex product (27 bits). The second adds
the W0 and W1 terms of each byte (28 bits), and the third joins the two bytes
into the tap sum (36 bits), in which bits 7 to 0 of the low byte's sum pass
straight through. No carry chain of the MAC is longer than 28 bits.

The tree adds the 32 taps pairwise in five levels. Every tap sum is split
into a low half (bits 17 to 0, unsigned) and a high half (bits 35 to 18,
signed), and each level adds the halves separately, so the sums of a half
grow from 19 to 23 bits. A last stage adds the carries out of the low half
(bits 22 to 18 of its sum) into the high half and gives the 41-bit result.
No carry chain of the tree is longer than 23 bits. Nothing is rounded or
saturated, and the widths follow the bound in the Numbers specification,
section 2.

The following table gives the pipeline of group n.

=======  ==========================================================
Clock    Step
=======  ==========================================================
n        Group on ``i_data``, marker decision
n + 14   Read point: buffer word and group select, pulse mask
n + 15   Lane select (W offset d mod 4, M pass-through)
n + 16   Byte sums of the real products, eight per lane
n + 17   W0 and W1 terms added per byte
n + 18   Bytes joined into the tap sum per lane
n + 19   Tap sums registered at the tree input
n + 20   Tree levels 1 to 5, one per clock, in two halves
n + 25   Join of the halves
n + 26   ``o_tree``
=======  ==========================================================

5 Coefficient sets
==================

5.1 Shadow load
---------------

The shadow is a copy of one full set (32 slots and the pulse number). It is
loaded when it is empty, the queue holds a set and the head is not stale
(5.4). The unit reads slots 0 to 31 of the oldest set with ``o_setq_rd_en``
on 32 consecutive clocks, takes each slot from ``i_setq_rd_data`` one clock
later, and raises ``o_setq_pop`` for one clock with the last slot's data. The
shadow is full from the clock after the pop. The queue header is examined
again no earlier than the second clock after a pop, and no load starts in a
clock with ``i_marker.valid`` high. ``o_shadow_valid`` is high while the
shadow is full or waiting to be made active.

5.2 Expected pulse
------------------

The unit keeps the pulse number expected at the next marker. It is unknown
after reset and after ``i_flush``, and becomes p + 1 at a marker of pulse p.
Pulse numbers are compared modulo 2^16: a is older than b when
(a − b) mod 2^16 is 2^15 or more.

5.3 Matching
------------

The decision is made when a marker arrives on ``i_marker`` (clock n0), which
is the window write point. The pulse finds its set when the shadow is full
and its pulse number equals ``i_marker.info.pulse``. The prefetch pointers
restart from the shadow delays at the end of clock n0 + 1, before the pulse's
first word completes, so a tap moving from a large delay to d = 0 still sees
the first words of the pulse. The coefficients switch at the read point and
take effect exactly with group n0. The shadow is empty again from clock
n0 + 18.

When the pulse does not find its set, it plays with an empty set (all slots
invalid, output zero), ``o_marker.set_present`` is low, and ``SET_LATE`` is
logged. A shadow set for a later pulse is kept.

A shadow set that arrives at the shadow only after the decision of its marker
is not used, even if it is complete before the marker reaches the read point,
because the prefetch has already restarted for the empty set.

5.4 Stale sets
--------------

A set is stale when the expected pulse is known and the set's pulse number is
older than it. A stale head of the queue is popped without being read, and a
stale set in the shadow is dropped in the first clock in which it is full,
stale and ``i_marker.valid`` is low. Either logs ``SET_STALE``. Stale checks
are not made in a clock with ``i_marker.valid`` high, so a shadow set made
stale by a marker in clock n0 is dropped in clock n0 + 1.

5.5 Log and counters
--------------------

The following table gives the log entries and counter strobes. Each is one
clock of ``o_log`` and ``o_count``, and the unit gives at most one per clock.

================  ===============  ===============  ============  ==================
Event             Clock            ``code``         ``info``      ``o_count`` bit
================  ===============  ===============  ============  ==================
No set            n0 + 1           ``SET_LATE``     0             ``CNT_SET_LATE``
Stale head pop    pop clock + 1    ``SET_STALE``    Set's pulse   ``CNT_SET_STALE``
Stale shadow      drop clock + 1   ``SET_STALE``    Set's pulse   ``CNT_SET_STALE``
================  ===============  ===============  ============  ==================

The ``pulse`` field is the marker's pulse for ``SET_LATE`` and the set's
pulse for ``SET_STALE``. When a marker arrives in the clock of a stale pop,
its ``SET_LATE`` entry comes first and the ``SET_STALE`` entry follows one
clock later (pop clock + 2).

5.6 Flush
---------

``i_flush`` empties the shadow (a load in progress is abandoned without a
pop) and makes the expected pulse unknown. The active set is kept. A flush is
given only while no marker is inside the unit.

6 Window memory
===============

6.1 Words and banks
-------------------

Groups 8w to 8w + 7 form word w, counted from reset. A word is written into
the bank of its parity (even or odd) at address ⌊w/2⌋ mod 129 of every copy.
Each bank holds 129 words of 1,024 bits (``prt_ram_sp``), one more than the
128 that 2,048 clocks need, for the read offset and prefetch lead. The word
is complete in clock 8w + 8 and is broadcast and written in clock 8w + 9.

A written bit per bank word is cleared by reset and set by the write, and a
word whose bit is clear reads as zero.

6.2 Schedule
------------

The frame phase of clock c is φ = (c − 9) mod 16, so the even bank is written
at φ = 0 and the odd bank at φ = 8. Tap t of a copy (t = 0 to 7) reads the
even bank at φ = 1 + t and the odd bank at φ = 9 + t (mod 16). Every bank thus
uses 9 of the 16 slots, and no write meets a read. A read that a tap does not
need (its delay is served by the broadcast) is not issued.

6.3 Prefetch
------------

A tap with group delay g (⌊d/4⌋ in W, d in M) needs word w from read clock
8w + g + 14 to 8w + g + 21. A tap with g ≤ 11 takes every word from the
broadcast. A tap with g ≥ 12 reads word w in its slot of clock
8w + 10 + t + 16j, with lag j = ⌊(g + 1 − t)/16⌋, which is the newest word of
that parity less 2j. The read data is registered once and reaches the buffer
four clocks after the slot's address is formed, never later than the word is
needed. A word therefore stays in the buffer for at most 23 clocks, so three
words always suffice. The largest lag is 128, which sets the bank depth.

6.4 Window clear
----------------

``o_window_clear`` is high when no nonzero sample has arrived on ``i_data``
since reset, or the last 2,080 groups were all zero. That covers both banks
(2 × 129 words of 8 groups) and the two words in the write path. A nonzero
group in clock c makes it low from clock c + 1, and it rises again in the
clock after the 2,080th zero group.

7 Reset
=======

While ``i_rst_n`` is low the shadow is emptied, the expected pulse becomes
unknown, no slot is active, the queue is neither read nor popped, every
written bit is cleared, ``o_window_clear`` is high and ``o_marker``,
``o_log`` and ``o_count`` are zero. The first group after reset is group 0.

8 Assertions
============

The RTL checks these properties in simulation.

======================  ===================================================================
Module                  Property
======================  ===================================================================
``prt_window``          No bank sees a read and a write in one clock
``prt_tap_prefetch``    The buffer never overflows
``prt_tap_prefetch``    The word of every unmasked group is at the buffer head
``prt_tap_shadow``      The queue is read and popped only with ``i_setq_valid``
``prt_taps``            A marker leaves 26 clocks after it entered, with the same ``info``
``prt_taps``            Markers are at least 32 clocks apart
``prt_taps``            A flush arrives only while no marker is inside the unit
======================  ===================================================================

9 Verification status
=====================

The unit smoke test (``dv/unit/taps_smoke``) drives the unit alone, with a
model of the set queue, and compares ``o_tree``, ``o_marker``, ``o_log`` and
``o_count`` in every clock with the equation of section 3.3 and the rules of
section 5. Its cases are listed below, and all of them passed in both builds
with the assertions on, from a random initial state.

=============  ===============================================================  =======
Case           Contents                                                         Seeds
=============  ===============================================================  =======
``impulse``    One tap, an impulse, d = 0 in one pulse and d = 100 in the next  1
``random``     Seven pulses of random data and sets at random word and frame    1 to 8
               phases, with a late, a stale and a skipped set, delays at the
               broadcast limit and the largest delay, and RAM words that
               arrive exactly when needed or a frame early
``fullscale``  All 32 taps at full-scale coefficients on full-scale input       1
``flush``      A flush of a full shadow and of the expected pulse               1
``reset``      A reset in the middle of a pulse, then a set queued in the       1
               first clock after it
=============  ===============================================================  =======

Synthesis of ``prt_top`` at full size, at the slow corner with the
2,604 ps clock, meets timing by the synthesis estimate in both builds with
the tree and MAC sums in split halves (20 ps to spare in each). The latest
path of either build lies outside the tap bank. The tap bank synthesized
alone meets it by 7 ps (W) and 11 ps (M). The unit
testbench written from this specification (``dv/unit/taps``) passed all its
cases in both builds with seeds 1 and 2, and again at one window copy
(``unit_taps_c1_w``, ``unit_taps_c1_m``), where its sets occupy only slots 0
to 7. Two of its cases give every tap of a copy a group delay of 10 to 13,
around the broadcast limit, and a delay whose read word reaches the buffer in
the clock in which it is first needed.

10 Layout
=========

The unit has some 1.1 million cells, so it is laid out at one window copy
(``prt_taps`` with ``COPIES`` = 1, named ``prt_taps_c1``) and module by
module. At one copy it holds one window copy with its two banks, eight taps
with their prefetch buffers and MACs, the shadow and the adder tree. The
broadcast from a window copy reaches eight prefetch buffers at every size,
so this layout covers that fan-out. It does not cover the fan-out of the
assembled word to four copies, nor the tap sums crossing a full bank to the
tree input register.

Every design is laid out from ``syn/config.mk`` and ``syn/prt_unit.sdc``,
with the 2,604 ps clock at the slow (WC) and fast (BC) corners. The adder tree and the bank at one copy
time their ports against the clock at one of their registers
(``PORTS_AT_REGISTERS`` in ``syn/config.mk``). Against the clock pin, the
clock tree latency (250 ps for the tree, 400 ps at one copy) shows as a hold
violation at every input register, more than hold buffers can cover.

The following table gives the results of ``make pnr`` (its list
``PNR_TAPS``), whose synthesis, layout and equivalence steps were run one
design at a time with the same scripts and settings. Cells are standard
cells after synthesis and after layout, the latter without fill and tap
cells, and slack is in ps from the routed layout with extracted parasitics.

======================  =====  =========  =========  ===  ========  ========  =======  ========  =======
Design                  Build  Synthesis  Layout     DRC  Unrouted  WC setup  WC hold  BC setup  BC hold
======================  =====  =========  =========  ===  ========  ========  =======  ========  =======
``prt_window``          W/M        7,597     40,482    0         0    +249.4    +30.6   +1022.5    +20.8
``prt_tap_shadow``      W          8,826     18,814    0         0    +857.7    +44.5   +1278.6    +17.6
``prt_tap_shadow``      M         29,692     70,950    0         0    +803.5    +83.0   +1284.1    +17.5
``prt_tap_prefetch``    W         14,203     27,913    0         0    +985.8    +50.0   +1335.9    +18.2
``prt_tap_prefetch``    M         14,227     26,438    0         0    +918.9    +32.0   +1315.2    +17.8
``prt_tap_mac``         W         20,356     26,182    0         0    +167.3    +59.8    +943.2    +18.5
``prt_tap_mac``         M         20,855     27,669    0         0    +165.8    +57.6    +947.1    +17.3
``prt_tap_tree``        W/M       38,408     74,631    0         0    +986.0    +22.2   +1564.2    +14.1
``prt_taps_c1``         W        276,240    428,226    0         0    +485.0    +62.3   +1099.9     +3.4
``prt_taps_c1``         M        286,361    440,192    0         0    +497.4    +63.4   +1120.4     +1.9
======================  =====  =========  =========  ===  ========  ========  =======  ========  =======

Every row is of the present RTL. The synthesis estimate of ``prt_taps_c1`` W
misses the clock by 69 ps on the product stage of a MAC, and its layout
closes at +485.0 ps, so the estimate is pessimistic there.

In the first layout at one copy, before the split sums, the worst setup path
at WC ended on a tap sum register of a MAC in W and on the third adder tree
level in M. The worst hold paths at BC ended
on the write data pins of the window RAMs, which the broadcast register
drives. Timing repair adds some 110,000 buffers at one copy, mostly for
hold, where the 50 ps clock uncertainty of the unit constraints also
applies.

Each routed netlist was compared with a reference elaborated from the RTL by
the equivalence check of ``make pnr``, from two clocks of reset (the adder
tree, which has no reset, from any power-up state).

The following table gives the results.

======================  =====  ==============
Design                  Build  Result
======================  =====  ==============
``prt_window``          W/M    Equivalent
``prt_tap_shadow``      W      Equivalent
``prt_tap_shadow``      M      Equivalent
``prt_tap_prefetch``    W      Equivalent
``prt_tap_prefetch``    M      Equivalent
``prt_tap_mac``         W      Equivalent
``prt_tap_mac``         M      Equivalent
``prt_tap_tree``        W/M    Equivalent
``prt_taps_c1``         W      Equivalent
``prt_taps_c1``         M      Equivalent
======================  =====  ==============

11 Coefficient rotator
======================

11.1 Function
-------------

The rotator plays intra-pulse Doppler (Interface specification, section
5.4). It keeps, for every tap, the base values of the tap's slot in the set
being played (W0, W1, C, B0 and B1 per channel, and ``beta_ref``), and
rewrites the tap's active coefficients from them every 4 clocks. With zero
rates and moments it writes W0 and W1 unchanged, so the output with the
feature off, or with every velocity zero, is that of release 1.0. The MACs,
the adder tree, ``LAT_TAPS`` and Λ do not change.

Eight rotation lanes work in parallel, two in each window copy, so a copy
with its eight taps keeps its own rotator (``prt_tap_rotator``) and the
reduced sizes of section 1.1 keep their meaning. Lane l serves taps 4l to
4l + 3, and tap t has the update phase q = t mod 4. Each lane updates one tap
per clock, all channels of it at once: 8 channel updates per clock in W and
32 in M, each with two complex rotations and three real-by-complex moment
products.

11.2 Base values
----------------

The base values of all taps are loaded from the shadow when the matching
decision of a marker is made (section 5.3), and the rotator works on the new
set from then on. The set of the previous pulse is no longer rotated, and
none of its results is written after the first result of the new set. The
groups read from that decision until the marker's group reaches the read
point are masked (section 3.3), so values written in those clocks never
reach the output. When the pulse does not find its set, every base slot is
invalid and the tap's coefficients are zero, as before. A flush keeps the
base values, like the active set, and reset makes every base slot invalid.

11.3 Local time and segments
----------------------------

Let g be the group of the pulse counted from the marker's group (g = 0 for
the first group of the pulse), saturating at 65,535. For tap t with delay d
and phase q, the group g lies in the segment that begins at group

  a = g − ((g + q) mod 4)

and covers groups a to a + 3, so the first segment of a tap with q > 0 is
cut short by the marker. The coefficients of tap t for every group of the
segment are the rotator's result for the local time at the middle of the
segment, in half samples:

  m2 = clamp(2S·a + 4S − 1 − 2d, 0, 2^19 − 1)

with S = 4 in W and 1 in M. m2/2 is the transmit sample m at the middle
of the segment, counted from the first sample of the
pulse's gate. Local time before the tap's first sample is taken as 0.

11.4 Arithmetic
---------------

All values are integers. ">>>" is an arithmetic shift right (floor),
"mod 2^k" keeps the low k bits as unsigned, and clampN saturates to N-bit
signed. For tap t with base values β_ref (28-bit signed), and per channel W0
and W1 (18-bit signed per component, 2^-17), C (2^-40) and B0, B1 (2^-48),
all as in the Grouper specification, section 3.8:

Phase and its sine and cosine, once per tap update:

  θ = ((β_ref · m2 + 2^10) >>> 11) mod 2^24   (fraction of a turn)

  k = ((θ + 2^13) >>> 14) mod 1024,  δ = ((θ + 2^13) mod 2^14) − 2^13

  e = (δ · 411,775 + 2^7) >>> 8   (411,775 = round(2π · 2^16), e in 2^-32 rad)

  cosθ = CT[k] − ((ST[k] · e + 2^31) >>> 32)

  sinθ = ST[k] + ((CT[k] · e + 2^31) >>> 32)

with CT[k] = round(2^20 · cos(2πk/1024)) and ST[k] = round(2^20 ·
sin(2πk/1024)), rounded to nearest with halves away from zero (22-bit
signed). At θ = 0, cosθ = 2^20 and sinθ = 0 exactly.

Time factor of the phase moments, once per tap update:

  mπ = (m2 · 205,887 + 2^11) >>> 12   (205,887 = round(π · 2^16))

Per channel and component, the moment terms:

  mC = (m2 · C + 2^19) >>> 20

  pB0 = (mπ · B0 + 2^30) >>> 31,  pB1 = (mπ · B1 + 2^30) >>> 31

The operands, in 2^-21 of full scale:

  P0.re = clamp24(16·W0.re − mC.re + pB0.im),  P0.im = clamp24(16·W0.im − mC.im − pB0.re)

  P1.re = clamp24(16·W1.re + mC.re + pB1.im),  P1.im = clamp24(16·W1.im + mC.im − pB1.re)

which is P0 = W0 − m·C − j2π·m·B0 and P1 = W1 + m·C − j2π·m·B1. The result
is P·e^(−j2πθ), rounded half up to 2^-17 and saturated:

  W.re = clamp18((P.re · cosθ + P.im · sinθ + 2^23) >>> 24)

  W.im = clamp18((P.im · cosθ − P.re · sinθ + 2^23) >>> 24)

for W0 from P0 and W1 from P1. A tap whose base slot is invalid has zero
coefficients.

The rotation is by −θ because a contribution is a·e^(−j2πφ) (Amplitude unit
specification, section 4.3), so a phase that grows within the pulse turns
the coefficient clockwise, as the phase step between pulses does.

11.5 Saturation
---------------

Every clamp24 and clamp18 that changes its value counts one rotated
saturation, for taps with a valid base slot and for segments that begin
before group 2,048 of the pulse (a < 2,048). The count is kept per pulse,
saturating at 65,535. Once the segments that begin before group 2,048 have
all been written, the unit gives one ``rotator_report_t`` with the pulse's
CPI and count on ``o_rotator_report``, and a ``CNT_COEF_SAT`` strobe on
``o_count`` when the count is nonzero. The status unit adds the count to the
CPI's ``coef_saturations``. Segments that begin later are rotated but not
counted, which matters only for gates longer than the scene window.

11.6 Assertions
---------------

The rotator checks that no tap is updated twice in one clock, that every tap
is updated once in every 4 clocks, that no result of the old set is written
after the first result of the new one, and that a result is written for
each tap before the first group of its segment reaches the MACs.


11.7 Ports of prt_tap_rotator
-----------------------------

One ``prt_tap_rotator`` serves the eight taps of a window copy with its two
lanes. It has the parameters ``BUILD`` and ``CHANNELS`` (1 in W, 4 in M) and
the following ports. Tap t of the rotator is tap 8c + t of the bank in copy
c, and its update phase is q = t mod 4.

=====================  =====  ===============================  ===========================================================
Port                   Dir    Type                             Meaning
=====================  =====  ===============================  ===========================================================
``i_clk``              in     logic                            Clock
``i_rst_n``            in     logic                            Synchronous reset, active low
``i_load``             in     logic                            Matching decision of a marker, one clock
``i_found``            in     logic                            The pulse found its set, valid with ``i_load``
``i_cpi``              in     ``CPI_W`` bits                   CPI of the pulse, valid with ``i_load``
``i_slot``             in     ``slot_t [7:0]``                 Shadow slots of the eight taps, valid with ``i_load``
``o_write``            out    8 bits                           Write strobe of tap t
``o_w0``               out    ``coef_t [7:0][CHANNELS-1:0]``   W0 of tap t per channel, valid with ``o_write[t]``
``o_w1``               out    ``coef_t [7:0][CHANNELS-1:0]``   W1 of tap t per channel, valid with ``o_write[t]``
``o_saturations``      out    7 bits                           Counted saturations of the results written one clock before
``o_report``           out    ``rotator_report_t``             Counted saturations of one pulse
=====================  =====  ===============================  ===========================================================

Every output is driven from a register. ``i_slot`` is read only in the clock
of ``i_load``. Its ``valid`` bits are taken as they are, so the tap bank
clears the valid bit of an M slot that it loads as invalid (section 3.4).
In W only channel 0 of ``w0``, ``w1``, ``c``, ``b0`` and ``b1`` is read.

The following table gives the timing. Clock l is a clock with ``i_load``
high, and l' is the clock of the next ``i_load``. The constant ``ROT_LEAD``
of ``prt_taps_pkg`` is 14.

=========================================  ======================================================
Clock                                      Event
=========================================  ======================================================
l                                          Base values of all eight taps taken from ``i_slot``,
                                           valid bits ANDed with ``i_found``
l + ``ROT_LEAD`` + a                       ``o_write[t]`` high with the result of tap t for the
                                           segment that begins at group a, for every a ≥ −q
                                           with (a + q) mod 4 = 0, up to clock l'
l + 1 to l + ``ROT_LEAD`` − 4              ``o_write`` is zero
c + 1                                      ``o_saturations`` counts the results written in clock c
min(l + ``ROT_LEAD`` + 2049, l' + 2)       ``o_report.valid`` high for one clock
=========================================  ======================================================

The result for segment a is that of section 11.4 for the tap's base values
and the local time m2 of section 11.3, in which g counts groups from the
marker's group and saturates at 65,535, so a never exceeds 65,535 and m2
stays clamped. Every tap is therefore written every 4 clocks from its first
result until l', each lane writes exactly one of its taps in every clock from
l + ``ROT_LEAD`` − 3 on, and the first result of a tap comes 3 − q clocks
after the first result of the set. The results of the previous set in flight at clock l are
dropped, so the last of them is written in clock l itself. A tap whose base
slot is invalid is written with zero coefficients.

``o_saturations`` is the number of clamp24 and clamp18 operations (section
11.4) that changed their value in the results written in the clock before,
counting only taps with a valid base slot and segments with a < 2,048. It is
at most 16 × ``CHANNELS``. ``o_report`` carries the pulse's ``i_cpi`` and
the sum of ``o_saturations`` from clock l + 1 up to the clock before the
report, saturated at 65,535. A pulse cut short by the next load (markers
closer than 2,064 clocks, which only a unit testbench gives) is reported
with the count of the results written up to clock l'. No report is given
before the first load after reset, and every load after it gives exactly one,
a pulse without its set included (with a count of zero).

Reset clears the base slots, stops the writes and drops the open report.
``o_w0`` and ``o_w1`` are not reset and are meaningful only with their
strobe.

In ``prt_taps`` the load is the clock after the marker decision (l = n0 + 1),
so segment a of a tap is written in clock n0 + 15 + a. The active
coefficients of a tap are taken from the strobe at the end of that clock and
are used by the product stage of group n0 + a and the three groups after
it, which is the first clock in which they are needed. Group 0 of the pulse
thus uses the result written in the switch clock (n0 + 15) for q = 0 and
earlier ones for q > 0. The valid bit of the active coefficients still
switches at the switch clock as in section 5.3. Writes between the decision
and the switch only reach the groups masked by section 3.3. The tap bank
adds the reports of its copies into ``o_rotator_report`` one clock later, in
clock n0 + 2,065 for a pulse that is not cut short.
