.. ============================================================================
.. unit_geom.rst : geometry unit specification
.. ============================================================================

=====================================
Potto-RTS Geometry Unit Specification
=====================================

1 Function
==========

``prt_geom`` turns the active scene into one scatterer record per scatterer
and pulse. On a compute command it advances the platform and every target of
the scene by one pulse of motion, walks the targets in priority order, and
for each scatterer forms the position relative to the platform, the slant
range R, the look angle θ and sin θ. The records go to ``prt_amp`` at up to
one per clock under credit flow control. Every step is exact integer
arithmetic or has its rounding fixed below, so a bit-true model reproduces
every record field.

The geometry follows the echo model of "A Resource-Efficient Streaming FPGA
Radar Channel Emulator for Real-Time HIL Testing of SAR/GMTI Systems",
section 4 (slant range, equation 6, without the range offset and extra path
length, and look angle, equation 7).

The unit is built from the following modules. ``prt_geom`` holds the set
walk, the motion stages and the credit counter.

======================  ======================================================
Module                  Function
======================  ======================================================
``prt_geom_scatter``    Scatterer read, relative position, range and angle
``prt_geom_queue``      Output queue of 64 records on a single-port RAM
``prt_sqrt``            Pipelined integer square root, floor, one bit a stage
``prt_cordic_vec``      Pipelined vectoring CORDIC, atan2 in turns, sin and cos
``prt_fifo``            Target queue
``prt_ram_sp``          Motion state RAM and output queue RAM
======================  ======================================================

2 Ports
=======

The following table lists the ports. Types are those of ``prt_pkg``.

=======================  =====  ============  ==================================================
Port                     Dir    Type          Description
=======================  =====  ============  ==================================================
``i_clk``                in     1             Clock
``i_rst_n``              in     1             Synchronous reset, active low
``i_compute``            in     pulse_cmd_t   Start the set of pulse ``info.pulse``
``i_scene``              in     scene_t [2]   Scene parameters of both banks
``o_order_rd_bank``      out    1             Order table bank
``o_order_rd_index``     out    6             Priority position
``i_order_rd_target``    in     6             Target index, one clock after the index
``o_target_rd_en``       out    1             Target table read
``o_target_rd_bank``     out    1             Target table bank
``o_target_rd_addr``     out    6             Target index t
``i_target_rd_data``     in     target_rec_t  Target record, one clock after the read
``o_scat_rd_en``         out    1             Scatterer table read
``o_scat_rd_bank``       out    1             Scatterer table bank
``o_scat_rd_addr``       out    8             Scatterer index 4t+s
``i_scat_rd_data``       in     scat_tab_t    Scatterer record, one clock after the read
``o_scat``               out    scat_rec_t    Scatterer record toward ``prt_amp``
``i_credit``             in     1             One credit returned per clock high
=======================  =====  ============  ==================================================

Every output is registered. The bank of every table read is ``info.bank`` of
the compute command, and the scene parameters used are those of
``i_scene[info.bank]``.

3 Set walk
==========

3.1 Order of records
--------------------

A compute command starts the walk of one set. Priority positions 0 to
``targets`` − 1 of the scene are read from the order table in turn, which
gives every target of the scene exactly once, highest priority first. For
each target t, scatterers s = 0 to ``scatterers`` − 1 of that target are
read at scatterer index 4t+s and produce one record each, in that order.
A target with no scatterers produces no record but is still advanced.

The last record of the set has ``last`` set. A set without any scatterer,
because ``targets`` is zero or every target has no scatterers, is sent as one
record with ``valid`` low and ``last`` high and every other field zero. A
clock without a record shows ``valid`` and ``last`` both low.

3.2 Credits
-----------

A credit counter starts at ``SCAT_CREDITS`` (16) after reset, gains one in
every clock with ``i_credit`` high and loses one for every record driven on
``o_scat``, including the empty-set record. A record is only driven when a
credit is held, so at most 16 records are ever in the input queue of
``prt_amp``, and the counter never exceeds 16.

Records wait for credits in an output queue of 64 entries at the end of the
pipeline. An entry is reserved when a scatterer is read, and a scatterer is
only read when an entry is free, so the pipeline never stalls. The credit
loop to ``prt_amp`` then spans only the output register and its queue, and
16 credits sustain one record per clock, whereas a credit taken at the
scatterer read would have to cover the whole 47-clock pipeline.

The output queue behaves at its ports as a flop FIFO with a registered
count. A record pushed in one clock can be driven on ``o_scat`` from the
next clock on, and one push and one pop are accepted in every clock.
The records are stored in three parts, in order from oldest to newest:
a head of eight flop entries, a RAM of 32 words of two records, and a
staging buffer of four flop entries. The RAM is written in alternate clocks
and read in the others, each access moving a pair of records, so its single
port carries one push and one pop per clock. A record goes straight into the
head while the RAM and the staging buffer are empty. The RAM is read only
while the head has room for a pair, and eight head entries are enough to
cover the read latency and the wait for a read clock, so the oldest record
is always in the head when a credit allows a pop.

3.3 Timing
----------

The walk reads one target per clock at most and reads one scatterer per
clock while the output queue has a free entry. The following table gives the latencies in clocks,
counted from the clock in which ``i_compute`` is valid or the scatterer read
is driven.

===============================================  ======
Interval                                         Clocks
===============================================  ======
``i_compute`` to the first scatterer read        10
Scatterer read to its record at ``o_scat``       47
``i_compute`` to the last of n records           n + 56
===============================================  ======

A record is held in the last stage until the next record of the set or the
end of the set reaches it, because only then is it known whether it is the
last one. The table gives the latency of a record that is followed at once
by another record or by the end of the set, with a credit held. The last row
holds for targets of four scatterers each and credits returned every clock,
and gives 312 clocks for 256 scatterers. Targets of one scatterer each are
fetched at nearly one per clock, and 64 of them took 127 clocks in the
testbench. A compute command that arrives while a walk is still being issued
is an error, flagged by an assertion, and is ignored.

4 Motion
========

4.1 State
---------

Each target and the platform hold a motion state of two 60-bit signed
accumulators (x and y, in units of 2^-40 m) and the 16-bit pulse number
``p_state`` that the accumulators belong to. Target states are kept in RAM
(64 entries, one read and one write per target and pulse, in two copies used
alternately so that the read and the write of a pulse never share a port),
and the platform state in flops. The position used by the geometry is the
upper 40 bits of an accumulator (2^-20 m). The accumulators are kept modulo
2^60, that is the positions modulo 2^40 LSB (about 1,049 km), and every
difference of positions below is taken modulo the same, so relative
positions are exact for any separation below 2^19 m.

4.2 Update rule
---------------

Let p be ``info.pulse`` of the compute command, PRI the scene's ``pri``
in clocks and e the command's ``info.offset`` (signed, zero in every pulsed
scene, Timing unit specification, section 9.2). The step of a body with
velocity v (24-bit signed, 2^-40 m per clock) is the exact product
v · (PRI + e) in units of 2^-40 m, with PRI + e a 17-bit signed number.

* A compute command with ``scene_first`` set loads every state of the walk
  from the scene, acc = pos · 2^20 with pos the target record's ``x`` and
  ``y`` (or the scene's ``platform_x`` and ``platform_y``), and sets
  ``p_state`` = p.
* Any other compute command reads the state and advances it by one step if
  p ≠ ``p_state``, or leaves it unchanged if p = ``p_state``, and sets
  ``p_state`` = p. The difference p − ``p_state`` (modulo 2^16) must be 0 or
  1, which an assertion checks.

The position of a body at pulse p is therefore exactly pos(p) = pos0 +
v · Σ (PRI + e) over the advancing commands since the last ``scene_first``
command (modulo 2^60 in accumulator units), which is pos0 + (p − p_first)
· v · PRI in a pulsed scene, with p_first the pulse of that command. A pulse that is
computed again after a disable (difference 0) gets the same positions as the
first time, and a pulse number that continues after a disable (difference 1)
advances by one step. The platform is updated in the same way in every
compute command, also when the scene has no targets.

5 Scatterer geometry
====================

5.1 Relative position
---------------------

For scatterer s of target t with offsets ox and oy (24-bit signed, 2^-20 m)
and the platform position (px, py):

  dx = (tx + ox − px) mod 2^40, read as signed 40-bit

  dy = (ty + oy − py) mod 2^40, read as signed 40-bit

The scatterer is out of range (``out_of_range`` = 1) when the magnitude of dx or
dy is 2^33 or more (2^13 m). Its record is still sent, with ``range``,
``look_angle`` and ``sin_look`` zero and the other fields as for any record.
Otherwise dx and dy lie in −2^33 + 1 to 2^33 − 1, and the steps below are
exact in the stated widths.

5.2 Range
---------

  R² = dx² + dy²   (exact, below 2^67)

  R = round(sqrt(R²)), half up

R is 34-bit unsigned in 2^-20 m and lies within 0.5 LSB of the true root. The
square root is computed as R = (q + 1) >> 1 with q = floor(sqrt(4 · R²)), the
floor root of a 70-bit radicand (35 root bits). A tie cannot occur, because
(n + 0.5)² is never an integer. The floor root uses the restoring
digit-by-digit method, one root bit per pipeline stage, which gives the exact
floor for every input. The largest R is below 2^33.5.

5.3 Look angle and sin θ
------------------------

θ = atan2(dx, dy) is the angle from the +y axis toward the +x axis, as in the
reference paper, and is given as ``look_angle``, a 16-bit unsigned fraction
of a turn (0 is +y, 16,384 is +x, 32,768 is −y, 49,152 is −x). ``sin_look``
is sin θ as an 18-bit signed value in units of 2^-17.

Both come from one vectoring CORDIC with X = dy and Y = dx. A second vector
(U, V) is rotated with the opposite direction at every iteration, so it turns
by θ from the +x axis and ends at (cos θ, sin θ), to the CORDIC's own angle
accuracy. No separate rotation is needed.

The following table gives the working formats.

========  =======  =========================================================
Variable  Width    Format
========  =======  =========================================================
X, Y      39       Signed, input LSB times 2^3 (three guard bits)
Z         24       Unsigned fraction of a turn, modulo 2^24
U, V      25       Signed, 2^-23
========  =======  =========================================================

Pre-rotation. If dy < 0: X0 = −8·dy, Y0 = −8·dx, Z0 = 2^23 (half a turn),
U0 = −G, V0 = 0. Otherwise: X0 = 8·dy, Y0 = 8·dx, Z0 = 0, U0 = G, V0 = 0.
G = 5,094,007 is round(2^23 / K) with K = ∏ sqrt(1 + 2^-2i) over the 18
iterations (K = 1.6467602581).

Iterations i = 0 to 17, where ``>>>`` is an arithmetic shift right (floor):

* if Y_i < 0: X = X − (Y >>> i), Y = Y + (X >>> i), Z = Z − α_i,
  U = U + (V >>> i), V = V − (U >>> i)
* otherwise: X = X + (Y >>> i), Y = Y − (X >>> i), Z = Z + α_i,
  U = U − (V >>> i), V = V + (U >>> i)

All right-hand sides use the values before the iteration, and Z is taken
modulo 2^24. The angle table is α_i = round(atan(2^-i) / 2π · 2^24).

The following table gives the angle table.

===  =========  ===  =========  ===  =========
i    α_i        i    α_i        i    α_i
===  =========  ===  =========  ===  =========
0    2,097,152  6    41,718     12   652
1    1,238,021  7    20,860     13   326
2    654,136    8    10,430     14   163
3    332,050    9    5,215      15   81
4    166,669    10   2,608      16   41
5    83,416     11   1,304      17   20
===  =========  ===  =========  ===  =========

Outputs, after iteration 17:

  look_angle = ((Z + 128) mod 2^24) >> 8

  sin_look = sat18((V + 32) >>> 6), saturated to −131,072 to 131,071

The cosine ((U + 32) >>> 6, saturated alike) and the magnitude
(X >>> 3, which is K · R) are available at the primitive's ports and are not
used in the record. A scatterer exactly at the platform (dx = dy = 0) follows
the same iterations and has R = 0.

5.4 Range rate
--------------

The range rate of a scatterer is the relative velocity of its target
projected on the look direction. The scatterers of a target move with it, so
they share its velocity, and their rates differ only through the look
direction. With the target velocity (vtx, vty) and the platform velocity
(vpx, vpy), all 24-bit signed in 2^-40 m per clock:

  vrx = vtx − vpx,  vry = vty − vpy   (25-bit signed, exact)

  Q = vrx · sin_look + vry · cos_look   (44-bit signed, exact)

  range_rate = (Q + 2^10) >>> 11   (32-bit signed, 2^-46 m per clock)

``sin_look`` is the record field of section 5.3, and ``cos_look`` is the
cosine that the same CORDIC gives, sat18((U + 32) >>> 6) with the same
saturation. Since sin θ = dx/R and cos θ = dy/R, Q is the derivative of R,
so a positive ``range_rate`` is a receding scatterer. \|Q\| stays below
2^41.6, so ``range_rate`` never exceeds 2^30.6 in magnitude and needs no
saturation. An out-of-range scatterer has ``range_rate`` zero. The rate is
formed whether or not the scene has intra-pulse Doppler enabled.

The relative velocity is formed as a target enters the target queue, and it
travels with each scatterer of the target and through the CORDIC as its tag.
It is cleared at the range check of an out-of-range scatterer, which makes Q
zero. The two products are registered with the record after the square root,
and their sum is rounded on the way into the register where each record
waits for the next one (3.3), so the rate adds no clock to the latencies of
section 3.3.

5.5 Pipeline
------------

The square root and the CORDIC start from the same registered dx and dy and
deliver their results in the same clock. The following table gives their
stages.

===========  ===================================================  ======
Path         Stages                                               Clocks
===========  ===================================================  ======
Range        Squares and R² (3), square root, one bit a stage     38
             (35)
Look angle   Pre-rotation (1), 18 iterations of two clocks (36),  38
             output rounding (1)
===========  ===================================================  ======

Each CORDIC iteration of X and Y takes two clocks. The first adds the low 19
bits of both words, with the direction taken from the sign of Y, and
registers the carries. The second adds the high 20 bits with those carries.
The sign of Y drives every adder of its iteration, so the clock that
starts from it carries through at most 20 bits. Z, U and V need only the
directions, which are held in a register chain per iteration, so they run
one iteration a clock, start 18 clocks after the pre-rotation and finish in
the same clock as X. The results are bit-identical to those of one
iteration a clock.

6 Record
========

The following table gives the fields of ``scat_rec_t`` for a valid record.

==================  ====  ==================================================
Field               Bits  Value
==================  ====  ==================================================
``valid``           1     1
``last``            1     1 on the last record of the set
``target``          6     Target index t
``scatterer``       2     Scatterer index s within the target
``paths``           4     ``paths`` of the scatterer record, copied
``out_of_range``    1     Section 5.1
``range``           34    R, section 5.2, zero when out of range
``look_angle``      16    Section 5.3, zero when out of range
``sin_look``        18    Section 5.3, zero when out of range
``rcs_amp``         16    (a_t · a_s + 2^15) >> 16, see below
``swerling``        1     ``swerling`` of the target record, copied
``range_rate``      32    Section 5.4, zero when out of range
==================  ====  ==================================================

``rcs_amp`` is the product of the target's and the scatterer's ``rcs_amp``
(both unsigned 2^-16), rounded half up to unsigned 2^-16. Its largest value
is 65,534, so it never saturates.

7 Reset and errors
==================

Reset clears the walk, the credit counter (to 16), the pipeline valid bits,
both queues, the platform state's pulse number and the record output, so no
record leaves the unit in the first clock after reset. The motion RAM is not
cleared. After reset the first compute command must carry ``scene_first``,
which the activation rules of the host and the timing unit guarantee, and an
assertion checks it. A compute command is accepted in the first clock after
reset.

The following table lists the assertions of the unit.

==========================  ======================================================
Assertion                   Condition
==========================  ======================================================
Credit bound                The credit counter never exceeds 16
Credit use                  A record is never driven without a credit
Walk overlap                No compute command arrives while a walk is issued
Pulse step                  p − ``p_state`` is 0 or 1 for every non-first update
First after reset           The first compute after reset carries ``scene_first``
Pipeline alignment          Square root and CORDIC outputs leave in the same clock
Target queue                Fetches in flight never exceed the free entries
Output queue                Reserved entries never exceed the free entries
Queue overflow              No record is pushed into a full output queue
Queue underflow             No record is popped from an empty output queue
Queue head                  The head holds a record whenever the queue does
Queue port                  The queue RAM is never read and written in one clock
==========================  ======================================================

8 Accuracy
==========

The unit testbench compares every record with a bit-true model written from
this specification, and the records of scatterers with R of 1 m and more
also with double precision. The following table gives the worst errors
against double precision over seeds 1 to 4 (27,428 such records), and
the bounds that follow from the algorithm.

=====================  ===================  =================================
Quantity               Worst case measured  Bound from the algorithm
=====================  ===================  =================================
R                      0.500 LSB            0.5 LSB
look_angle             0.581 LSB            0.5 LSB rounding + 0.12 LSB
sin_look               1.493 LSB            0.5 LSB rounding + 1.2 LSB
range_rate             1.36 LSB of sin      0.5 LSB rounding + 1.7 LSB of sin
=====================  ===================  =================================

The range rate is compared with (dx·vrx + dy·vry)/R, and its error beyond
the rounding is given in LSB of ``sin_look`` and the cosine, that is divided
by (\|vrx\| + \|vry\|)/2^11. Its figure was measured over seeds 1 and 2
(13,940 records), with relative velocities up to the largest of the format,
where the error reaches 15,268 LSB of ``range_rate`` (10^-5 of the largest
rate).

The angle bound is the CORDIC residual after 18 iterations (atan 2^-17) plus
the rounding of the 18 table entries. The sin bound adds the truncation of
the (U, V) shifts. The CORDIC works on the unnormalized vector, so its
truncation error is a fixed number of input LSBs and the angle error grows
as the range falls. At R = 2^10 LSB (1 mm) the angle error reaches about 10
LSB. Scatterers that close to the platform have no physical meaning in the
emulator.

9 Unit testbench
================

The testbench (``dv/unit/geom``) drives the unit with scene tables of one
clock of read latency and a model of the ``prt_amp`` input queue that frees
entries at a random rate. The following table lists its cases. Every case
compares each record with the bit-true model and counts a queue overflow as
a failure. The test list runs it as ``unit_geom`` and ``unit_geom_seed2``, and it
ends with one line of passed and failed checks.

==========================  ===================================================
Case                        Stimulus
==========================  ===================================================
Full set                    64 targets of 4 scatterers, credits every clock, latencies and set time
Motion                      Five further pulses, the same pulse again, slow credits
Single                      64 targets of one scatterer, set time
Sparse                      One scatterer per target, trailing targets without scatterers
Empty sets                  No targets, and targets without scatterers
Edges                       Axes, the range limit from both sides, the platform itself
Reset                       Reset in the middle of a walk, then a scene-first compute in the first clock after it
Random scenes               12 scenes in both banks, 6 pulses each, random credit rates
Range rates                 24 look angles at 1 km and near the range limit, largest closing and receding velocities, 4 pulses each
Long motion                 40 pulses at full velocity and the largest PRI
==========================  ===================================================

10 Implementation
=================

The unit was synthesized alone for ASAP7 at the slow corner with the block
clock of 2,604 ps and 900 ps of delay on every port, with the output queue on
its RAM and the range rate of section 5.4, by the synthesis step of ``make
pnr``. The following table gives the result, whose timing is an estimate
before placement.

=====================  =====================================================
Item                   Result
=====================  =====================================================
Cells                  51,703, of which 15,858 are registers
Area                   12,784 µm², with three 64 × 256 RAM macros
Slack                  +57 ps, from ``i_scene`` (PRI) through the step multiply
Motion RAM             Two 64 × 136 arrays, each on one 64 × 256 macro
Queue RAM              32 × 264 bits, 256 on one 64 × 256 macro and 8 in flops
=====================  =====================================================

The range rate adds the 50-bit relative velocity to the target queue, to six
stages of the scatterer pipeline and to the 38 stages of the CORDIC, and adds
the two 43-bit products. Its paths are not among the twenty worst endpoints.
With the rate a record is 132 bits, so a pair of records no longer fits one
256-bit macro word. The queue keeps the top 8 bits of each pair in a second
RAM of 32 × 8 bits, which the RAM wrapper builds from flops, rather than in a
second macro. The synthesis took the CORDIC of two clocks an iteration
(5.5).

Version 1.0, without the range rate, synthesized to 41,365 cells (12,309
registers) with +70 ps of slack, and its layout closed in both builds at
+103.3 ps of WC setup, +79.8 ps of WC hold, +924.1 ps of BC setup and
+12.7 ps of BC hold, with no router DRC, every net routed and each routed
netlist equivalent to its RTL (``make pnr``).

The unit with the range rate was laid out in both builds, with the
configuration and unit constraints of the Implementation report, section
2, by the synthesis, layout and equivalence steps of ``make pnr``
with ``PNR_UNITS`` set to ``prt_amp prt_geom``. It was laid out again on the
RTL of version 1.2, in which the advance takes the trigger offset of CW mode,
by the same steps with ``PNR_UNITS`` set to ``prt_geom``. The two builds give
the same netlist, byte for byte, so version 1.2 was laid out once. Cells are standard cells after synthesis and after layout (tap
cells included, fill cells left out), and slack is in ps from the routed
layout with extracted parasitics at the slow (WC) and fast (BC) corners.

The following table gives the layout results.

===========  =====  =========  =======  ===  ========  ========  =======  ========  =======
RTL          Build  Synthesis  Layout   DRC  Unrouted  WC setup  WC hold  BC setup  BC hold
===========  =====  =========  =======  ===  ========  ========  =======  ========  =======
Version 1.2  W/M       51,764  100,919    0         0    +120.2    +67.9    +926.5    +15.6
Range rate   W         51,703   98,734    0         0    +122.8    +86.9    +930.6    +13.7
Range rate   M         51,703   98,734    0         0    +122.8    +86.9    +930.6    +13.7
===========  =====  =========  =======  ===  ========  ========  =======  ========  =======

The routed netlist of each build was proved equivalent to the RTL by the
equivalence check of ``make pnr``, from two clocks of reset.
