.. ============================================================================
.. unit_group.rst : delay grouper and set queue
.. ============================================================================

===============================
Potto-RTS Grouper Specification
===============================

1 Design
========

``prt_group`` turns the contributions of one pulse into a coefficient set of
32 integer-delay slots and keeps finished sets in a queue for ``prt_taps``.
Contributions whose integer delays are equal share one slot, and their
interpolation weights are accumulated separately, as in "A Resource-Efficient
Streaming FPGA Radar Channel Emulator for Real-Time HIL Testing of SAR/GMTI
Systems", section 5.2. A slot holds the tap delay d and the weights W0 (for
x[n−d]) and W1 (for x[n−d−1]) per channel. For intra-pulse Doppler a slot is
keyed on the delay, a phase rate bin and the instant at which its members
first cross to the next sample. It also holds the reference rate β_ref of
its bin, the crossing index and delay rate that steer the tap's delay steps,
its member count, and the delay and phase moments C, B0 and B1 per channel
(3.8).

The unit takes two contributions per clock without backpressure. A five-stage
pipeline compares both keys with the 32 slot keys, allocates slots in
arrival order, forms the weight and moment products and adds them into one
accumulator per slot, term, channel and component. When the set ends, the
accumulators are rounded and saturated slot by slot and written into the set
queue, which holds ``SET_QUEUE_DEPTH`` (8) sets in one single-port RAM of 256
words.

The unit is made of four modules.

========================  ======================================================
Module                    Contents
========================  ======================================================
``prt_group``             Set control, input register, header counts, set write
                          with rounding and saturation
``prt_group_match``       Key compare, slot allocation, forwarding
``prt_group_slots``       Weight and moment products, slot accumulators,
                          dropped power
``prt_set_queue``         Queue RAM, headers, pointers, read and pop
========================  ======================================================

2 Ports
=======

The following table lists the ports. Types are those of ``prt_pkg``. C is the
number of channels of the build (1 in W, 4 in M).

=====================  =====  ====================  ==============================================
Port                   Dir    Type                  Description
=====================  =====  ====================  ==============================================
``i_clk``              in     logic                 Clock
``i_rst_n``            in     logic                 Synchronous reset, active low
``i_compute``          in     ``pulse_cmd_t``       Start a set when ``valid``, latch ``info``
``i_rate_bin_shift``   in     5 bits                Rate bin shift of the set, with ``i_compute``
``i_contrib``          in     ``contrib_t[1:0]``    Two contributions, index 0 first in order
``i_set_end``          in     logic                 End of the set, one clock after the last
                                                    contribution
``i_flush``            in     logic                 Empty the queue
``o_busy``             out    logic                 A set is being collected or written
``o_setq_valid``       out    logic                 The queue holds at least one set
``o_setq_header``      out    ``set_header_t``      Header of the oldest set
``i_setq_rd_en``       in     logic                 Read a slot of the oldest set
``i_setq_rd_slot``     in     5 bits                Slot index of the read
``o_setq_rd_data``     out    ``slot_t``            Slot read, one clock after ``i_setq_rd_en``
``i_setq_pop``         in     logic                 Remove the oldest set
``o_setq_count``       out    4 bits                Sets held, 0 to 8
``o_set_done``         out    logic                 One clock, a set was written to the queue
``o_set_header``       out    ``set_header_t``      Header of that set, valid with ``o_set_done``
``o_count``            out    ``count_evt_t``       Counter strobes ``CNT_COEF_SAT`` and
                                                    ``CNT_DROPPED``, other bits zero
=====================  =====  ====================  ==============================================

3 Operation
===========

3.1 Set sequence
----------------

A set starts with ``i_compute.valid``. In that clock the unit latches
``i_compute.info`` as the header's ``info``, marks all 32 slots free, clears
every accumulator and clears the header counters. ``o_busy`` is high from the
next clock until the set has been written to the queue (or discarded, see
3.7). Contributions may arrive from the clock after ``i_compute``, in any
pattern of valid lanes, and ``i_set_end`` follows one clock after the last of
them. A set without contributions has ``i_set_end`` alone. ``i_compute``
must not be given while ``o_busy`` is high, and is ignored if it is.
Contributions and ``i_set_end`` are only given between ``i_compute`` and
``i_set_end``, and are ignored elsewhere.

3.2 Admission
-------------

A contribution is taken when its ``valid`` bit is high. Let DMAX be the
largest tap delay of the build.

=====  ======  =========================================
Build  DMAX    Slot tag width in use
=====  ======  =========================================
W      8,190   13 bits
M      2,046   11 bits (upper bits of ``delay`` zero)
=====  ======  =========================================

A contribution with ``out_of_window`` set, or with ``delay_int`` above DMAX,
is dropped. ``delay_frac`` and the amplitudes of a dropped contribution are
used only for the dropped power (3.6).

3.3 Slot allocation
-------------------

The result of allocation is defined by the following sequential rule, which
the pipeline reproduces exactly. Contributions are taken one at a time in
arrival order: by clock, and within a clock index 0 before index 1. Let n be
the number of slots in use, 0 at the start of the set.

1. If the contribution is dropped by 3.2, it is counted as dropped.
2. Otherwise, if a slot in use has the contribution's key, the
   contribution is accumulated into that slot.
3. Otherwise, if n < 32, slot n is taken with ``delay`` = ``delay_int``,
   ``beta_ref`` = β_ref, ``crossing`` = ``crossing``, ``alpha`` = α and
   ``valid`` = 1, n is incremented, and the contribution is accumulated into
   it.
4. Otherwise the contribution is counted as dropped.

The key of a contribution has four fields, given in the following table. A
slot's key holds the same fields of the contribution that took it, and two
keys are equal only when every field is equal.

===============  =====  ====================================================
Field            Bits   Value
===============  =====  ====================================================
Delay            13     ``delay_int``
Reference rate   28     β_ref of 3.8
Crossing         4      ``crossing``, 0 to 10, or ``CROSS_NONE`` (15)
Down             1      1 when ``crossing`` is not ``CROSS_NONE`` and α < 0
===============  =====  ====================================================

The down bit keeps members that step in opposite directions out of one slot,
so the sign of a slot's ``alpha`` is the step direction of every member that
has a crossing index. With intra-pulse Doppler off every β_ref is zero and
every crossing is ``CROSS_NONE``, and the key is the delay alone, as in
release 1.0.

Slots are therefore filled in order from slot 0, and every key appears in
at most one slot. A slot is never freed within a set. Because ``prt_amp``
delivers contributions in descriptor priority order, the contributions
dropped for want of a slot are those of the lowest priority. Note that a
contribution whose delay already has a slot is still accumulated after the
slots have run out.

Two contributions with equal keys in one clock share one slot, and a
contribution whose key was given a new slot in the previous clock finds
that slot (section 5). Equal delays with different reference rates, crossing
indices or directions take different slots.

3.4 Weights and accumulation
----------------------------

Let a be one component (re or im) of one channel of a contribution, an 18-bit
signed integer in units of 2^-17, and f = ``delay_frac``, an 18-bit signed
integer in units of 2^-16 from −65,536 to 131,071. The weights are the
integers

  w1 = f,  w0 = 2^16 − f

so w1 is 18 bits signed and w0, from −65,535 to 131,072, is 19 bits signed.
A member without a crossing index, or with one of 1 or more, has f from 0 to
65,535 and the weights of release 1.0. A member keyed one sample away from
its delay at local time 0 (crossing index 0, 3.8) has f from −65,536 to −1
or from 65,536 to 131,071, so one weight is negative and the other above 1.
The exact products a·w0 and a·w1 (36-bit signed, units 2^-33) are rounded
half up to 2^-21:

  r0 = floor((a·w0 + 2^11) / 2^12),  r1 = floor((a·w1 + 2^11) / 2^12)

Each rounded product lies from −2^22 to 2^22 and fits 24 bits signed. For
each slot s, channel c, component and weight k the accumulator is

  A_k[s][c] = sum of r_k over the contributions accumulated into slot s

in 36-bit signed arithmetic. 4,096 contributions reach at most 2^34 in
magnitude, so an accumulator never wraps. Only channel 0 exists in W. In M
every channel of a contribution is accumulated into the same slot.

3.5 Rounding and saturation at the set end
------------------------------------------

When the set ends, each accumulator is rounded half up to 2^-17 and
saturated to ``COEF_W`` (18) bits:

  W_k = clamp(floor((A_k + 8) / 16), −131,072, 131,071)

``W0`` of a slot is (W_0 re, W_0 im) and ``W1`` is (W_1 re, W_1 im), per
channel. Every real component that is clamped counts one coefficient
saturation, so a set has at most 32·C·4 of them. Slots that were not taken
are written with every field zero, ``valid`` included. In W the fields of
channels 1 to 3 are zero in every slot.

3.6 Header and counters
-----------------------

The header of a set (``set_header_t``) is built as follows. Every count
saturates at its largest value (4,095 for 12 bits, 2^32 − 1 for 32 bits).

======================  =====  ================================================
Field                   Bits   Value
======================  =====  ================================================
``info``                --     ``i_compute.info`` of the set
``contributions``       12     Contributions with ``valid`` high in the set
``dropped``             12     Contributions dropped by 3.2 or 3.3
``dropped_power``       32     Sum of P over the dropped contributions
``coef_saturations``    12     Coefficient components clamped by 3.5
======================  =====  ================================================

The power of a dropped contribution uses channel 0 only, with re and im its
18-bit components:

  P = floor((re² + im²) / 2^12)

in units of 2^-22 of full scale squared. P is at most 2^23, so 511
full-scale drops fit before the sum saturates.

``o_count`` carries one-clock strobes. ``CNT_DROPPED`` is high once per set
whose ``dropped`` is nonzero and ``CNT_COEF_SAT`` once per set whose
``coef_saturations`` is nonzero, in the clock of ``o_set_done`` (for a
discarded set, the clock in which ``o_busy`` falls). All other bits of
``o_count`` are zero.

3.7 Set queue
-------------

The queue holds up to 8 sets. Each set is 32 words of ``slot_t`` in the RAM,
at word 32·q + slot for queue position q, with its header in flops. A RAM
word holds ``valid``, ``delay``, ``beta_ref``, ``crossing``, ``alpha`` and
``members`` (88 bits), followed per channel of the build by W0, W1, C, B0 and
B1 (264 bits), so it is 352 bits wide in W and 1,144 bits in M. The fields of
channels 1 to 3 are not stored in W and read as zero.

The RAM wrapper tiles the 256 words in columns of ``fakeram7_256x256``
macros, two in W (512 bits) and five in M (1,280 bits). Release 1.0 used one
and two.

The read side serves ``prt_taps``. ``o_setq_valid`` and ``o_setq_header``
show the oldest set whenever ``o_setq_count`` is nonzero. A clock with
``i_setq_rd_en`` high reads slot ``i_setq_rd_slot`` of the oldest set, and
``o_setq_rd_data`` holds that slot from the next clock until the next read.
``i_setq_pop`` removes the oldest set. A read in the same clock as a pop
reads the set being removed. ``i_setq_rd_en`` and ``i_setq_pop`` must only be
given while ``o_setq_valid`` is high.

The write side writes the finished set one slot per clock, slot 0 first. The
RAM has a single port and the taps read without a ready signal, so the writer
yields: in a clock with ``i_setq_rd_en`` high the write sequence does not
advance, and no write is made. A read is therefore never delayed. The set
being written is not visible on the read side until its last slot has been
written.

When the set has been written, in one clock ``o_set_done`` is high,
``o_set_header`` shows its header, the set becomes the newest in the queue
and ``o_setq_count`` rises by one (unchanged if the oldest set is popped in
the same clock). ``o_set_header`` holds its value until the next
``o_set_done``.

The queue is checked just before the write sequence begins. If it holds 8
sets then, the finished set is discarded: nothing is written, ``o_set_done``
stays low, and of the strobes of 3.6 only ``CNT_DROPPED`` can be given.
This cannot happen while at most seven sets are in flight, and an assertion
checks that it never does.

``i_flush`` empties the queue in one clock (``o_setq_count`` is zero from the
next clock). It is issued only while ``o_busy`` is low, and it wins over a
pop in the same clock.

3.8 Rate bins, moments and step fields
--------------------------------------

Each contribution carries its delay rate α (30-bit signed, 2^-40 sample per
sample) and phase rate β (28-bit signed, 2^-34 turn per sample) from
``prt_amp``. Let s be the value of ``i_rate_bin_shift`` in the clock of ``i_compute``,
which the top drives with ``rate_bin_shift`` of the set's scene, 0 to 16. The contribution's
reference rate and rate offset are

  β_ref = (β >>> s) · 2^s,  Δβ = β − β_ref   (0 ≤ Δβ < 2^s)

so the bins are 2^s LSB wide, β_ref is the lower edge of the bin, and a zero
rate has a zero offset. β_ref is the rate part of the key (3.3).

Beside W0 and W1, a slot accumulates three moments per channel and
component. For each component a of a channel, with r0 and r1 the rounded
weight products of 3.4:

  rC = (α · a + 2^16) >>> 17   (2^-40 of full scale per sample)

  rB0 = (Δβ · r0 + 2^6) >>> 7,  rB1 = (Δβ · r1 + 2^6) >>> 7   (2^-48 of full scale turn per sample)

Each accumulator (AC, AB0, AB1) is 44-bit signed and sums its term over the
contributions of the slot. \|rC\| < 2^28.6 and \|rB\| < 2^31, so 4,096
terms never wrap it. At the set end the moments are saturated to 32 bits,
without rounding:

  C = clamp(AC, −2^31, 2^31 − 1),  B0 = clamp(AB0, ...),  B1 = clamp(AB1, ...)

Every clamped component counts one coefficient saturation in the header, as
in 3.5. The slot word (``slot_t``) carries ``beta_ref`` and, per channel,
``c``, ``b0`` and ``b1`` (``moment_t``: re and im). Slots that were not taken
are zero in every field, and in W the fields of channels 1 to 3 are zero.

``delay_int`` and ``delay_frac`` of a contribution are its key delay and key
fraction at local time 0, and ``crossing`` is the index of the step instant
nearest its first crossing of the fraction to 0 or 1, or ``CROSS_NONE`` when
it does not cross within the played samples (Amplitude unit specification,
section 4.2). A contribution of crossing index 0 arrives already keyed one
sample on, at d + 1 with a negative fraction for α > 0 and at d − 1 with a
fraction of 1 or more for α < 0. The window check of 3.2, the key of 3.3 and
the weights of 3.4 use these fields as they arrive. The tap bank steps each
slot's delay at the instants that follow from its crossing index (Tap Bank
specification, section 12).

Three fields of the slot word serve the steps. They are given in the
following table.

=============  =====  ==========================================================
Field          Bits   Value in a slot in use
=============  =====  ==========================================================
``crossing``   4      Crossing index of the key
``alpha``      30     α of the contribution that took the slot, signed
``members``    12     Contributions accumulated into the slot, saturating at
                      4,095
=============  =====  ==========================================================

A slot that was not taken has ``crossing``, ``alpha`` and ``members`` zero,
like every other field. Note that a slot in use without a crossing index
holds ``CROSS_NONE``, and its ``alpha`` may still be nonzero.

With intra-pulse Doppler off, α, β, Δβ and every moment are zero, every
crossing is ``CROSS_NONE``, and every field of release 1.0 in the set is
bit-identical to release 1.0. With s = 0, Δβ is zero and the phase moments
are zero.

4 Timing
========

The following table gives the port timing when no read meets the write
sequence. Clock e is the clock with ``i_set_end`` high.

==================================  ============================================
Event                               Clock
==================================  ============================================
``i_compute.valid``                 c
``o_busy`` rises                    c + 1
Contributions                       c + 1 to e − 1
``i_set_end``                       e
First slot written to the RAM       e + 7
Last slot written to the RAM        e + 38
``o_set_done``, strobes, set shown  e + 39
``o_busy`` low                      e + 39
==================================  ============================================

Every clock from e + 5 to the last slot write in which ``i_setq_rd_en`` is
high delays the writes that follow, ``o_set_done`` and the fall of
``o_busy`` by one clock. The queue is checked in clock e + 4, and a
discarded set has its strobes and the fall of ``o_busy`` in clock e + 5. The
moments of 3.8 are accumulated in the same pipeline stages as W0 and W1, so
this timing is that of release 1.0.

A set of 2,048 contributions at two per clock thus takes 1,024 clocks of
input plus 39 clocks and the read stalls.

5 Pipeline
==========

The following table gives the stages of a contribution pair that enters in
clock t. Each stage ends in a register.

=====  ========  ==============================================================
Stage  Clock     Work
=====  ========  ==============================================================
1      t + 1     Input register with β_ref, Δβ and the down bit, window
                 check, key compare of both contributions with the 32 slot
                 keys, compare of the two keys with each other and with the
                 pair one stage ahead, products a·f, squares for the power
2      t + 2     Slot resolve and allocation, key, ``alpha`` and ``crossing``
                 write, drop count, rounded weight products r0 and r1, power
                 terms
3      t + 3     Moment products rC, rB0 and rB1 with their rounding,
                 dropped power selection, member counts
4      t + 4     Pair sums for a shared slot, per-slot adder selection, dropped
                 power accumulation
5      t + 5     Accumulator update
=====  ========  ==============================================================

The input register forms β_ref and Δβ by masking the low s bits of β, with
a mask held from ``i_compute``, and the down bit from ``crossing`` and the
sign of α. A key is 46 bits (the 13-bit delay, the 28-bit β_ref, the 4-bit
crossing index and the down bit), and every compare of two keys is an
equality on all four fields: the 32 slot compares of each lane, the compare
of the two lanes of one clock, and the compare with the pair one stage
ahead. The compare with the pair ahead uses the full 18-bit ``delay_int``.

The member count of a slot is a 12-bit saturating counter that adds, one
clock after the slot resolve, the number of lanes (0 to 2) accumulated into
the slot. The counts are final when the set write reads them.

The key compare in stage 1 does not see the slots taken by the pair that is
in stage 2 in the same clock, because those keys are written at the end of
that clock. Stage 1 therefore also compares its keys with the keys of
that pair, and stage 2 uses the slot that the pair was given if it took a
new one. Each accumulator is a register with its own adder and is read and
written in the same clock, so hits on one slot in consecutive clocks never
lose an update. Two contributions of one clock into one slot are summed
before the accumulator add.

The product a·f of stage 1 is 18 by 18 bits signed, and stage 2 forms
a·w0 as a·2^16 − a·f, so each lane and component needs one multiplier for
both weights. The weight products are rounded in stage 2, so that the phase
moment products Δβ·r0 and Δβ·r1 (17 by 24 bits signed) can be formed in
stage 3 beside the delay moment product α·a (30 by 18 bits). Each rounding
constant is an addend of its product. These products are the longest paths
of the unit, with one multiply and its rounding per stage. The W0 and W1
accumulators are 36 bits wide, with a 36-bit add behind the slot select. A 44-bit moment add does not fit the clock behind the slot
select, so each moment accumulator is split at bit 28. The carry out of the
low part is registered and added into the high part in the next clock, and
the set write adds a carry that is still pending when it reads the slot.

6 Reset
=======

``i_rst_n`` low empties the queue (``o_setq_count`` = 0), abandons a set in
progress (``o_busy`` low) and clears ``o_set_done``, ``o_set_header`` and
``o_count``. The queue RAM and the accumulators are not reset. A set is always
cleared at its ``i_compute``, and the queue words are only read after they
have been written.

7 Assertions
============

The following properties are checked in simulation.

==========================  ===================================================
Property                    Meaning
==========================  ===================================================
``a_compute_idle``          ``i_compute`` only while ``o_busy`` is low
``a_contrib_in_set``        Contributions and ``i_set_end`` only inside a set
``a_bin_shift_range``       ``i_rate_bin_shift`` at most 16 with ``i_compute``
``a_tags_unique``           No two slots in use have equal keys (all four
                            fields)
``a_hit_onehot``            A key hits at most one slot, by key compare or
                            forwarding
``a_slot_onehot``           A contribution is added into at most one slot
``a_every_contribution``    At the set end, contributions = accumulated +
                            dropped
``a_members_total``         At the set end, the member counts of the slots
                            sum to the contributions accumulated, while no
                            count has saturated
``a_queue_no_overflow``     The write sequence never begins with 8 sets held
``a_read_yield``            No RAM write in a clock with ``i_setq_rd_en``
``a_read_valid``            Reads and pops only while ``o_setq_valid``
``a_flush_idle``            ``i_flush`` only while ``o_busy`` is low
==========================  ===================================================

8 Unit testbenches
==================

Three self-checking testbenches drive the unit against their own models of
sections 3.2 to 3.8, and all run in both builds with the assertions of
section 7 enabled. The following table lists them.

=========================  ========================  =================================
Testbench                  Test list entries         Checks
=========================  ========================  =================================
``dv/unit/group``          ``unit_group_w``,         Every output port in every clock
                           ``unit_group_m``          against a port model, and the
                                                     cover points of that model
``dv/unit/group_smoke``    ``unit_group_smoke_w``,   Every header, every slot read
                           ``unit_group_smoke_m``    back, the strobes and the
                                                     ``o_set_done`` clock of section 4
``dv/unit/group_cov``      ``unit_group_cases_w``,   Slot contents worked by hand,
                           ``unit_group_cases_m``    crossing slots, empty set,
                                                     flush over a pop
=========================  ========================  =================================

The following table lists the cases of the first two testbenches. Rates are
zero, and the bin shift has no effect, unless the case names them.

========================  ======================================================
Case                      Stimulus
========================  ======================================================
``distinct33``            33 distinct delays in one set, the last one dropped
``equal delays``          Equal delays in one clock and again in the next, in
                          both lane orders, and a new slot hit in the next clock
``window``                Delays DMAX, DMAX + 1, 2^18 − 1 and the
                          ``out_of_window`` flag
``saturation``            Full-scale contributions into one slot
``power saturation``      928 full-scale drops, beyond the dropped power range
``empty``                 ``i_set_end`` with no contribution
``random``                Sets from small and large delay pools, idle lanes,
                          queue reads from the taps side during the writes
``largest``               2,048 contributions in 1,024 clocks
``flush``                 ``i_flush`` with two sets queued
``reset``                 Reset while collecting and while writing, and a set
                          started in the first clock after reset
``rate bins``             Equal delays in one bin and in neighbouring bins, in
                          one clock and the next, in both lane orders, with
                          rates on both edges of negative bins and at the ends
                          of the β range, at shifts 0, 1, 4 and 16 (0, 4, 8, 12
                          and 16 in the smoke testbench)
``distinct33 keys``       33 distinct keys on one delay at shifts 0 and 16, the
                          last one dropped, then a late hit on a held key
``moment saturation``     Full-scale amplitudes at the largest α and Δβ into one
                          slot, so that C, B0 and B1 clamp
``random rates``          Sets at random shifts from small delay and bin pools,
                          with random α and β, and reads during the writes
``crossings``             Equal delays and bins with different crossing indices
                          and directions, in one clock and the next, in both
                          lane orders, and equal crossings with opposite rates
``keyed on``              Members at crossing index 0 keyed at d + 1 and d − 1
                          with fractions from −65,536 to 131,071 at full scale,
                          so that weights lie outside [0, 1]
``random crossings``      Sets from small delay, bin and crossing pools with
                          random signed fractions, and reads during the writes
``member count``          4,200 contributions on two keys, so that one member
                          count saturates (port model testbench only)
========================  ======================================================

The discard of a set on a full queue is not exercised, because it is covered
by an assertion that fails whenever it happens.

9 Layout
========

The unit with rate keys and moments was synthesized, laid out and checked
for equivalence by the steps of ``make pnr`` for ``prt_group``, one build
at a time, with the configuration and unit constraints of the
Implementation report, section 2. Cells are standard cells after synthesis
and after layout (tap cells included, fill cells left out), and slack is in
ps from the routed layout with extracted parasitics at the slow (WC) and
fast (BC) corners.

The following table gives the results.

=====  =========  =======  ===  ========  ========  =======  ========  =======
Build  Synthesis  Layout   DRC  Unrouted  WC setup  WC hold  BC setup  BC hold
=====  =========  =======  ===  ========  ========  =======  ========  =======
W        110,567  173,009    0         0    +229.5    +81.1   +1019.1    +12.8
M        397,397  564,495    0         0    +197.4    +52.6    +992.1    +11.7
=====  =========  =======  ===  ========  ========  =======  ========  =======

The table is that of the unit before the crossing key, the step fields and
the signed weights of sections 3.3, 3.4 and 3.8 were added, when the
synthesis estimate met the clock by 48 ps in W and by 90 ps in M. With them
the unit has 117,140 cells in W and 411,262 in M after synthesis, and the
estimate meets the clock by 6 ps in W and by 50 ps in M. The longest paths
are the upper bits of the 36-bit weight accumulators behind the slot select,
the delay moment product α·a and the product a·f. The unit has not been
laid out again.
With the moment accumulators of section 3.8 the unit in M has three times
the cells of release 1.0 after synthesis (130,809). The layout of M took
91 minutes on four cores, with a peak of 6.4 GB of memory, and timing
repair added some 151,000 buffers and inverters, most of them for hold. The routed netlists of both builds were proved equivalent to the RTL by the
equivalence check of ``make pnr``, from two clocks of reset.
