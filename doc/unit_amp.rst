.. ============================================================================
.. unit_amp.rst : amplitude and phase unit
.. ============================================================================

======================================
Potto-RTS Amplitude Unit Specification
======================================

1 Design
========

``prt_amp`` expands every scatterer record from ``prt_geom`` into its paths
and forms one contribution per path: the integer and fractional delay, and the
complex amplitude a = A·e^(−jφ) per channel. It follows the echo model of "A
Resource-Efficient Streaming FPGA Radar Channel Emulator for Real-Time HIL
Testing of SAR/GMTI Systems", section 4, equations 6 to 15. Two paths are
handled per clock, which is one 128-bit word of the path table, so a scatterer
with eight paths takes four clocks.

Records enter a FIFO of ``SCAT_CREDITS`` (16) entries. A sequencer reads one
path word per clock for the scatterer at the head of the FIFO and sends both
paths of the word down one pipeline that has two path lanes. The quantities
that belong to the scatterer (antenna gain, aspect term, Swerling factor,
channel phase offsets) are computed once per word and shared by the two lanes.
Each lane then forms the path range, the delay, the carrier phase and the
amplitude, and a CORDIC rotation per channel turns amplitude and phase into I
and Q.

The delay rate α and the phase rate β of section 4.10 also belong to the
scatterer. The record's ``range_rate`` is taken with the word and forced to
zero when the scene's ``doppler_enable`` is 0. The two products with
``k_delay`` and ``k_phase`` are formed in the two clocks after the path
read, and α and β then travel beside the lanes in a delay line. Each 72-bit
product is split into two 40 x 16 products in the first clock, whose sum is
rounded in the second, because a 40 x 32 product does not fit one clock at
the slow corner.

Every contribution is given its delay at local time 0 and a crossing index
(section 4.11), the step instant nearest to the first time its fraction
reaches 0 or 1. The reciprocal of \|α\| is formed once per word, by a second
normalized reciprocal beside the one of the path range, and each lane
multiplies it by the distance of its own fraction to the next integer delay.
The lanes compute the index and the key delay while the amplitude is
rotated, so the index adds no latency.

The unit is made of the following modules.

==========================  ====================================================
Module                      Contents
==========================  ====================================================
``prt_amp``                 FIFO, sequencer, table reads, set control, output
``prt_amp_lane``            Delay, carrier phase and amplitude of one path lane
``prt_amp_gain``            Antenna, aspect and target factors of a word
``prt_amp_swerling``        Swerling-I draws, LFSR, draw table, 64-entry RAM
``prt_amp_mul``             Pipelined wide unsigned multiplier
``prt_amp_pair_mul``        Two-stage product of amplitude pairs
``prt_amp_normalize``       Amplitude pair of an integer
``prt_amp_delay``           Fixed delay line for fields that travel alongside
``prt_amp_rate``            Range rate times a scene constant, rounded, two stages
``prt_amp_cos_rom``         Aspect table, generated
``prt_amp_swerling_rom``    Draw table, generated
``prt_recip``               Normalized reciprocal (shared primitive)
``prt_cordic_rot``          Pipelined CORDIC rotation (shared primitive)
==========================  ====================================================

The two generated tables are written by ``scripts/gen_amp_tables.py`` from
the formulas of section 5.

2 Ports
=======

The following table lists the ports. Types are those of ``prt_pkg``.

======================  =====  ====================  ==============================================
Port                    Dir    Type                  Description
======================  =====  ====================  ==============================================
``i_clk``               in     logic                 Clock
``i_rst_n``             in     logic                 Synchronous reset, active low
``i_compute``           in     ``pulse_cmd_t``       Start a set when ``valid``
``i_scene``             in     ``scene_t[1:0]``      Scene parameters of both banks
``i_scat``              in     ``scat_rec_t``        Scatterer record, at most one per clock
``o_credit``            out    logic                 One clock per record taken from the FIFO
``o_path_rd_en``        out    logic                 Path table read
``o_path_rd_bank``      out    logic                 Bank of the read
``o_path_rd_addr``      out    10 bits               Word 4·(4t+s) + w
``i_path_rd_data``      in     128 bits              Paths 2w (63:0) and 2w+1 (127:64), one clock
                                                     after the read
``o_antenna_rd_en``     out    logic                 Antenna table read
``o_antenna_rd_bank``   out    logic                 Bank of the read
``o_antenna_rd_addr``   out    8 bits                Entry a = θ[15:8]
``i_antenna_rd_data``   in     32 bits               g[a] (15:0) and g[a+1 mod 256] (31:16)
``o_contrib``           out    ``contrib_t[1:0]``    Two contributions, index 0 first in order
``o_set_end``           out    logic                 One clock after the last contribution
======================  =====  ====================  ==============================================

3 Operation
===========

3.1 Set start
-------------

A set starts with ``i_compute.valid``. The unit latches ``info.bank`` and
takes every scene parameter of the set from ``i_scene[bank]``. In the
following clocks it computes the path attenuation pairs (section 4.6). When
``info.cpi_first`` or ``info.scene_first`` is set it also draws the 64
Swerling values (section 4.7), and when ``info.scene_first`` is set the LFSR
is first loaded from ``swerling_seed``. Records are taken from the FIFO only
once the powers and the draws are complete, which is 8 clocks after
``i_compute`` without a draw and 72 clocks with one. Records that arrive
earlier wait in the FIFO, and ``prt_geom`` stops on credit.

``i_compute`` must not arrive while a set is in progress, that is from one
``i_compute`` to its ``o_set_end``.

3.2 Scatterer expansion
-----------------------

A record with ``valid`` high and ``paths`` = P takes ceil(P/2) clocks at the
head of the FIFO, one for each path word w = 0 to ceil(P/2) − 1, and is then
removed. Word w carries path 2w in lane 0 and path 2w+1 in lane 1, and lane 1
is empty in the last word of an odd P. A record with P = 0, or with ``valid``
low, is removed in one clock without a path word. ``o_credit`` is high for one
clock for every record removed, in the clock after its removal.

For each path word the unit reads the path table at address 4·(4t+s) + w,
with t the record's ``target`` and s its ``scatterer``. For the first word of
a record it also reads the antenna table at a = θ[15:8] (θ is
``look_angle``), and later words of the record reuse that value. Both reads
use the bank latched at ``i_compute``.

3.3 Output
----------

Contributions leave in record order and, within a record, in path order,
path 2w on ``o_contrib[0]`` and path 2w+1 on ``o_contrib[1]`` of the same
clock. Index 1 is never valid without index 0. A contribution has ``valid``
high even when ``out_of_window`` is set; its amplitude is computed as for any
other path. In W only channel 0 of ``re`` and ``im`` is used and channels 1 to
3 are zero. In M channel c carries the rotation with the phase of channel c.
Both contributions of a clock carry ``alpha`` and ``beta`` of their record.

The following table lists the fields of ``contrib_t`` that the unit writes.

===================  ==================  =================================================
Field                Width               Value
===================  ==================  =================================================
``valid``            1                   Contribution present
``out_of_window``    1                   Window decision of section 4.2
``delay_int``        18                  Key delay dk, or 0 out of window
``delay_frac``       18, signed          Key fraction fk in 2^-16 sample, or 0 out of window
``crossing``         4                   Crossing index c, or 15 (``CROSS_NONE``)
``alpha``            30, signed          Delay rate α of section 4.10
``beta``             28, signed          Phase rate β of section 4.10
``re``, ``im``       4 x 18, signed      Rotated amplitude per channel, section 4.9
===================  ==================  =================================================

``o_set_end`` is high for one clock, one clock after the output clock of the
last path word of the set. For a set whose last record has no path (a record
with ``valid`` low and ``last`` high, or ``paths`` = 0), it is high in the
clock where a path word of that record would have left plus one. The latency
from the clock in which a path word's table read is presented to its output
clock is 31 clocks, and from the clock in which a record is presented on
``i_scat`` to the first output clock of its contributions it is at least 33
clocks. The crossing index of section 4.11 leaves both latencies as they
were in version 1.2. The path read data is registered before its first use. Records with eight paths keep both lanes busy, so 2,048
contributions leave in 1,024 consecutive clocks.

4 Arithmetic
============

All quantities are unsigned unless stated. ">>" is an arithmetic shift right
(floor) and "round" adds half of the dropped weight before the shift, which is
round half up. The record gives R (``range``, 2^-20 m), θ (``look_angle``,
2^-16 turn), sin θ (``sin_look``, signed 2^-17), ``rcs_amp`` (2^-16),
``swerling``, ``target`` and ``out_of_range``. The path record gives
``extra_length`` (2^-20 m).

4.1 Path range
--------------

The range of path p is Rp = R + extra_length, 35 bits, exact.

4.2 Delay
---------

Let S be the samples per clock (4 in W, 1 in M), Λ the package constant
``LATENCY_CLOCKS`` (72 at present), D the scene's ``coarse_delay`` and
``k_delay`` the scene constant in 2^-56 samples per range LSB. The delay is
formed in exact integer arithmetic.

  ND = Rp · k_delay (75 bits, 56 fraction bits)

  PD = ND − S·(Λ + D)·2^56 (signed, 76 bits)

PD is the delay at local time 0, the first sample of the gate. Its integer
delay and fraction are

  d0 = PD >> 56, f = (PD >> 40) mod 2^16

so the fraction is truncated. Section 4.11 turns d0 and f into the key delay
dk and the key fraction fk of the contribution, which equal d0 and f unless
the contribution crosses an integer delay before the first step instant.

A path is out of window when ``out_of_range`` is set, when PD < 0, when d0
exceeds the tap maximum DMAX (8,190 in W, 2,046 in M), or when dk < 0 or dk >
DMAX. An out-of-window contribution has ``out_of_window`` high,
``delay_int`` and ``delay_frac`` zero and ``crossing`` at ``CROSS_NONE``
(15). Otherwise ``delay_int`` = dk, ``delay_frac`` = fk and ``crossing`` =
c of section 4.11. The delay word is formed only after this decision, so it
never wraps.

With ``doppler_enable`` at 0, with a zero range rate, or with a rate that
rounds to α = 0, dk = d0, fk = f and ``crossing`` is ``CROSS_NONE``, so the
delay is that of version 1.2 with the feature off, carried in the wider
signed ``delay_frac``.

4.3 Carrier phase
-----------------

With ``k_phase`` in 2^-52 turns per range LSB, the carrier phase of the path
is a 24-bit fraction of a turn, truncated.

  φ = (Rp · k_phase >> 28) mod 2^24

In W the rotation angle of channel 0 is φ0 = φ. In M each channel c adds its
phase offset, with ``chan_phase[c]`` signed in 2^-15 turns.

  off_c = (chan_phase[c] · sin_look + 2^7) >> 8 (signed)

  φc = (φ + off_c) mod 2^24

The CORDIC angle is ψc = (2^24 − φc) mod 2^24, so the contribution is
A·e^(−j2πφc).

4.4 Amplitude
-------------

The contribution of path p in output LSB (2^-17 of full scale) is, in double
precision,

  \|a\| = amp_scale · 2^27 · g(θ) · c(θ) · (rcs_amp/2^16) · √γ · (path_ratio/2^16)^p / Rm²

with Rm = Rp·2^-20 the path range in metres, g(θ) the antenna gain of
section 4.5 (linear interpolation of the table, no rounding), c(θ) = \|cos
2πθ\|^2.5 with θ in turns, and √γ from section 4.7. This is the reference
paper's equation 14 with equation 13 under the square root, so the aspect
term \|cos θ\|^5 of σ becomes \|cos θ\|^2.5 of the amplitude. The constants
G0 and 4π fold into ``amp_scale``, which the host chooses per scene. A
scatterer at 6.4 km with every other factor at 1 reaches full scale at
``amp_scale`` = 40,000, and one at 100 m at ``amp_scale`` = 10.

The bit-true computation follows. The CORDIC gain K (section 4.9) is folded
into the aspect table, so the amplitude a below is the rotation input and the
rotation output has magnitude K·a.

The factors are multiplied as floating-point pairs, so that a small factor
costs no precision. A pair (m, e) stands for m·2^e, where the mantissa m is a
24-bit integer with bit 23 set and the exponent e is a signed integer. A pair
can also be zero. For an integer x > 0 with its leading one at bit λ(x),

  N(x) = x·2^(23 − λ(x)) when λ(x) ≤ 23, and N(x) = x >> (λ(x) − 23) otherwise

  ν(x) = λ(x) − 23

so N(x) truncates x to 24 significant bits and N(x)·2^ν(x) ≤ x. The pair of
an integer x in units of 2^-k is F(x, k) = (N(x), ν(x) − k), or zero when x is
0. The product of two pairs is

  (ma, ea) ⊗ (mb, eb) = (N(ma·mb), ea + eb + ν(ma·mb))

where ma·mb is the exact 48-bit product, so ν(ma·mb) is 23 or 24. The product
is zero when either pair is zero. Every rounding of the chain is this
truncation, and the only rounding to nearest is in the last step.

The following table gives the steps. A range of a pair is the range of its
exponent. Every exponent fits a 9-bit signed word.

====  ========================================================  ========  ===================
Step  Computation                                               Word      Range
====  ========================================================  ========  ===================
1     G24 = g[a]·(256 − f) + g[a+1 mod 256]·f, section 4.5      24 bits   0 to 16,776,960
2     C22 = TC[i]·(64 − ρ) + TC[i+1]·ρ, section 5.1             22 bits   0 to 2,547,008
3     RW = rcs_amp · W                                          32 bits   0 to 3,685,819,470
4     A = F(G24, 24) ⊗ F(C22, 22)                               pair      −69 to −24
5     V = F(RW, 30) ⊗ Qp                                        pair      −165 to −6
6     X = A ⊗ V                                                 pair      −211 to −6
7     Y = F(y·y, 34)                                            pair      −25 to −23
8     Z = X ⊗ Y                                                 pair      −213 to −5
9     s = Ze + 67 − 2L                                          9 bits    −214 to 62
10    a = min(shift(Zm, s), 79,593), and a = 0 when Z is zero   17 bits   0 to 79,593
====  ========================================================  ========  ===================

Steps 1 and 2 are the interpolation sums of sections 4.5 and 5.1, which are
not rounded. W is the Swerling factor of the record's
target (section 4.7) when ``swerling`` is set and 16,384 (1.0 in 2^-14) when
it is not. Qp is the pair of ``amp_scale``·(``path_ratio``/2^16)^p formed at
the set start (section 4.6) for the path index p. y and L come from the
reciprocal of Rp (section 4.8), and y·y is exact, 2^32 to 2^34. Zm and Ze are
the mantissa and exponent of Z. shift(T, s) is T·2^s for s ≥ 0 and (T +
2^(−s−1)) >> (−s) for s < 0. For s ≥ −6 the result is at least 2^17, and for
s ≤ −25 it is 0. The limit 79,593 is floor(131,071/K), so the rotated
magnitude stays within the 18-bit word, and a larger value is saturated
without a count.

Without its truncations and the final rounding, the chain gives a0 = ``amp_scale``·(G24/2^24)·(C22/2^22)·
(``rcs_amp``/2^16)·(W/2^14)·(``path_ratio``/2^16)^p·(y²/2^34)·2^(67 − 2L),
which is the double-precision \|a\| above divided by K, with the factors as
the tables give them. Section 6.1 bounds the difference.

4.5 Antenna gain
----------------

The antenna entries are unsigned 16-bit gains in 2^-16, the normalized
pattern g of the reference paper's equation 12 (one way, so that g² is the
two-way power pattern). With a = θ[15:8] and f = θ[7:0], the interpolation
sum is

  G24 = g[a]·(256 − f) + g[a+1 mod 256]·f

which is 2^24·g(θ) exactly and is not rounded.

4.6 Path attenuation
--------------------

At every set start the unit forms the pair Qk of ``amp_scale``·(r/2^16)^k for
the path indices k = 0 to 7, with r = ``path_ratio``, by repeated products of
section 4.4, one per clock.

  Q0 = F(``amp_scale``, 0)

  Qk = Qk−1 ⊗ F(r, 16) for k = 1 to 7

Q0 is zero when ``amp_scale`` is 0, and Q1 to Q7 are zero when either
``amp_scale`` or r is 0. The exponent of Qk lies in −135 to −8.

4.7 Swerling-I draw
-------------------

The LFSR is 32 bits, Galois form, with the polynomial x^32 + x^22 + x^2 + x +
1. One step is: b = s[0], s = s >> 1, and if b is 1, s = s XOR 0x80200003.
At a ``scene_first`` set start s is loaded with ``swerling_seed``, or with 1
when the seed is zero. At every ``cpi_first`` or ``scene_first`` set start 64
values are drawn, for targets 0 to 63 in index order, whether or not the
target exists or has its flag set. Each draw steps the LFSR 32 times and takes
U = s[31:16] of the new state as the uniform variate u = (U + 0.5)/2^16. The
state carries on from draw to draw and from CPI to CPI within a scene.

Each U is mapped to W ≈ 2^14·√(−ln u), the square root of a unit-mean
exponential variate γ, by a table with octave indexing. Let h = U[15]. If h
is 0 then X = U[14:0], else X = (NOT U)[14:0], and the table TL (h = 0) or TH
(h = 1) of section 5.2 is used. Let q be the position of the leading one of X.

* If X < 32: i = X, and W = T[i].
* If X ≥ 32: i = 32 + 16·(q − 5) + X[q−1:q−4], ρ = X[q−5:0] (q − 4 bits), and
  W = T[i] + ((T[i+1] − T[i])·ρ + 2^(q−5)) >> (q − 4), with a signed
  difference.

The 64 values are kept in a RAM indexed by target and are used for every set
of the CPI. In double precision √γ = √(−ln u) with the same u.

4.8 Reciprocal
--------------

L is the position of the leading one of Rp (0 to 34), and Rp = 0 is taken as
L = 0. The normalized range n = Rp << (34 − L) has bit 34 set. With i =
n[33:26] and ρ = n[25:16],

  y = TR[i] − (((TR[i] − TR[i+1])·ρ + 2^9) >> 10)

where TR[k] = round(2^25/(256 + k)) for k = 0 to 256. y lies in 2^16 to 2^17
and approximates 2^17/M, with M = Rp/2^L in [1, 2), so 1/Rm² is close to
(y²/2^34)·2^(40−2L). The table is computed at elaboration from this formula
by an integer long division in a constant function.

4.9 CORDIC rotation
-------------------

Each channel rotates the vector (a, 0) by ψ with 16 iterations on 23-bit
signed x and y that carry 4 fraction bits. The rotation starts with a
quarter-turn step.

  u = (ψ + 2^21) mod 2^24, Q = u >> 22, z = (u mod 2^22) − 2^21 (signed)

  (x, y) = (16a, 0), (0, 16a), (−16a, 0), (0, −16a) for Q = 0, 1, 2, 3

Iteration i = 0 to 15 uses the previous x, y and z. If z ≥ 0 then x ← x −
(y >> i), y ← y + (x >> i), z ← z − ATAN[i], otherwise x ← x + (y >> i), y ← y
− (x >> i), z ← z + ATAN[i]. ATAN[i] = round(2^24·atan(2^-i)/(2π)).

The following table gives the angle table.

===  =========  ===  =========  ===  =========  ===  =========
i    ATAN[i]    i    ATAN[i]    i    ATAN[i]    i    ATAN[i]
===  =========  ===  =========  ===  =========  ===  =========
0    2,097,152  4    166,669    8    10,430     12   652
1    1,238,021  5    83,416     9    5,215      13   326
2    654,136    6    41,718     10   2,608      14   163
3    332,050    7    20,860     11   1,304      15   81
===  =========  ===  =========  ===  =========  ===  =========

The outputs are ``re`` = sat18((x + 8) >> 4) and ``im`` = sat18((y + 8) >>
4), where sat18 limits to −131,072 to 131,071. The gain of the iterations is
K = Π √(1 + 2^-2i) = 1.6467602578654548 for i = 0 to 15.

4.10 Rates
----------

Each contribution carries the delay rate α and the phase rate β of its
scatterer, which ``prt_group`` turns into moments for the coefficient
rotator of ``prt_taps``. Both are products of the record's ``range_rate``
(signed, 2^-46 m per clock) with the scene constants of sections 4.2 and
4.3. Let L be 2 in W and 0 in M, so that 2^L is the number of samples per
clock.

  α = (k_delay · range_rate + 2^(41+L)) >>> (42 + L)   (30-bit signed, 2^-40 sample per sample)

  β = (k_phase · range_rate + 2^(43+L)) >>> (44 + L)   (28-bit signed, 2^-34 turn per sample)

The products are exact (72 bits) and each result is rounded half up once.
With ``range_rate`` below 2^30.6 in magnitude and both constants below 2^40,
\|α\| < 2^28.6 and \|β\| < 2^26.6, so neither wraps. The paths of a
scatterer share its α and β, because their extra path lengths are constant.
When the scene's ``doppler_enable`` is 0, α and β are zero for every
contribution. An out-of-window contribution carries α and β as computed,
and they are not used.

A contribution's echo of transmit sample m of the pulse (m counted from the
first sample of the gate) then has the delay ND + α·m and the carrier phase
φ + β·m, in the units of sections 4.2 and 4.3 scaled to one sample. With the
phase convention of section 4.3 the contribution is A·e^(−j2π(φc + β·m)).
The delay of section 4.2, the amplitude and its phase φc are those of m = 0.

4.11 Crossing index
-------------------

A contribution with α ≠ 0 first reaches the next integer delay in the
direction of its motion at local time m_c = (1 − f/2^16)/\|α·2^-40\| for α > 0
and (f/2^16)/\|α·2^-40\| for α < 0. Its tap plays that time at u = m_c + d0,
and the crossing index is the step instant nearest to u, counted in
``STEP_SAMPLES`` (U_s = 16,384 samples).

The reciprocal of \|α\| follows section 4.8 with \|α\| (0 to 2^29) in place
of Rp. Let Lα be the position of the leading one of \|α\| (0 to 29), and n =
\|α\|·2^(34 − Lα), with i = n[33:26] and ρ = n[25:16].

  yα = TR[i] − (((TR[i] − TR[i+1])·ρ + 2^9) >> 10)

yα is formed once per path word and is shared by the two lanes. The distance
to the next integer delay, in 2^-16 sample, is

  dist = 2^16 − f when α > 0, and dist = f when α < 0 (0 to 65,536)

and the first crossing time, in samples and saturated to 20 bits, is

  mc = min(⌊dist·yα·2^(7 − Lα)⌋, 2^20 − 1)

which approximates dist·2^24/\|α\|. Let N be the played length in clocks,
which is the scene's ``gate_width`` when ``cw_mode`` is 0 and its ``pri``
when ``cw_mode`` is 1, taken from the scene of the set's bank like
``k_delay``, and P = S·N the played length in samples. With

  c = min((mc + d0 + 2^13) >> 14, 14)

the crossing, the key delay dk and the key fraction fk are given by the
following table. The first row that applies is used.

===================================  ============  =======  ============
Condition                            ``crossing``  dk       fk
===================================  ============  =======  ============
α = 0                                15            d0       f
mc ≥ P                               15            d0       f
c ≥ 1                                c             d0       f
c = 0 and α > 0                      0             d0 + 1   f − 2^16
c = 0 and α < 0                      0             d0 − 1   f + 2^16
===================================  ============  =======  ============

A contribution with c = 0 crosses before the first instant, so it is keyed
one sample on in the direction of its motion, and its fraction, which is
−65,536 to −1 for α > 0 and 65,536 to 131,071 for α < 0, places it just
outside that sample pair. fk is carried in ``delay_frac`` as an 18-bit
two's complement word. The window decision of section 4.2 is taken on dk as
well as on d0.

The host accepts a PRI of at most 38,400 clocks and a gate shorter than the
PRI, so mc + d0 stays below 161,792 samples in W and 40,448 in M, and c is at
most 10 in W and 2 in M. The limit of 14 applies only to a played length
that the host rejects, and it keeps c apart from ``CROSS_NONE``.

5 Tables
========

5.1 Aspect term
---------------

Let t = θ[13:0] when θ[14] is 0 and t = 2^14 − θ[13:0] when θ[14] is 1, so t
is the angle from the nearest multiple of a half turn, 0 to 2^14 in 2^-16
turn. With i = t >> 6 (0 to 256) and ρ = t mod 64,

  C22 = TC[i]·(64 − ρ) + TC[i+1]·ρ

  TC[k] = round(2^16 · cos(2πk/1024)^2.5 / K) for k = 0 to 256, TC[257] = 0

TC[0] is 39,797 and TC[256] is 0. The sum C22 is not rounded, and C22/2^22
approximates c(θ)/K.

5.2 Swerling draw
-----------------

For table index i (0 to 192) let Xi = i for i < 32, Xi = 2^q + j·2^(q−4) for
i = 32 + 16·(q − 5) + j with q = 5 to 14 and j = 0 to 15, and X192 = 2^15.
With xi = (Xi + 0.5)/2^16,

  TL[i] = round(2^14·√(−ln xi))

  TH[i] = round(2^14·√(−ln(1 − xi)))

TL[0] is 56,242, the largest value of W. Over all 65,536 values of U the
interpolated W is within 2.8 LSB of 2^14·√(−ln u).

6 Accuracy
==========

6.1 Word lengths
----------------

The delay is exact to its truncation (2^-16 sample). The reciprocal yα is
within 2 LSB of 2^17/Mα, with Mα = \|α\|/2^Lα, so mc lies within 0.004 % of
dist·2^24/\|α\| before its truncation, and c differs from the rounded index
of the exact crossing time only when that time lies within 7 samples of a
half instant. The phase into the CORDIC is truncated to 2^-24 turn, and 16
iterations leave a residual angle below 2^-15 rad.

The amplitude of a path passes at most 13 truncations to 24 significant bits,
the six of steps 4 to 8 of section 4.4 and the seven of section 4.6, and each
loses less than 2^-23 of its value. Before saturation, a therefore lies
between round(a0·(1 − 13·2^-23)) and round(a0), with a0 the exact value of
section 4.4, so it is within 0.5 + 1.6·10^-6·a0 LSB of a0 and within 0.63 LSB
over the whole 17-bit range. This holds whatever the sizes of the factors, so
a keeps at least 16 significant bits at full scale and is exact to its own
LSB apart from the final rounding.

The factors carry the errors of their own tables. The antenna interpolation
and the path powers are exact. The reciprocal y is within 2 LSB of 2^17/M, so
y² is within 0.0061 % of 2^34/M². The draw is within 2.8 LSB of
2^14·√(−ln u). The aspect sum C22/64 is within 0.88 LSB of 2^16·c(θ)/K, an
absolute error whose relative size grows towards the zero of cos 2πθ: it is
at most 0.053 % where c(θ) ≥ 0.02 and 0.017 % where c(θ) ≥ 0.1. The unit smoke
test measures the amplitude and phase error against the double formula of
section 4.4 (see section 8).

6.2 M channel phase
-------------------

In M the offset of channel c enters as a phase only. The exact response of a
phase centre displaced so that its carrier phase moves by kc·sin θ turns is a
delay Δτc = kc·sin θ/fc, applied to the whole signal. The unit applies
2π·kc·sin θ at every frequency of the band instead, so a baseband component
at frequency f is given a phase error of 2π·kc·sin θ·f/fc radians, and the
envelope is misplaced by Δτc. For a signal of bandwidth B at baseband the
error is bounded by

  \|Δφ\| ≤ 2π·\|kc\|·(B/2)/fc radians, \|Δτc\| ≤ \|kc\|/fc

``chan_phase`` limits \|kc\| to 1 turn. With B = 300 MHz and fc = 10 GHz
the bound is then 0.094 rad (5.4°) at the band edge, and the envelope shift
is at most 0.1 ns, well below one sample at 384 MS/s. The approximation is
exact at f = 0, and the error scales with \|kc\|·B/fc.

7 Reset and errors
==================

A reset empties the FIFO, stops the sequencer and clears every valid bit of
the pipeline, so no contribution or ``o_set_end`` leaves after it and a set in
progress is lost. The LFSR is reset to 1 and is loaded from the seed at the
next ``scene_first`` set start. The Swerling RAM and the attenuation pairs
are not reset, because they are written at every set start that uses them.

The unit keeps no counts and writes no log entries. Saturation of the
amplitude (step 10) and of the rotation output is not counted.

8 Verification
==============

The unit smoke test in ``dv/unit/amp`` (tests ``unit_amp_w`` and
``unit_amp_m`` of the test list) runs the unit with assertions on, in both builds, with a table model of the host
and a credit-driven record source that leaves random gaps. Every contribution
is compared bit for bit with a C++ model written from this specification, and
the amplitude and phase are compared with the double-precision formula of
section 4.4. The sets cover a scene start with draws, a full set of 2,048
contributions, a new CPI, a second bank with a zero seed, an empty set, a set
of records without paths, a saturating set with path ranges from 0 to the
largest value and look angles on the quarter turns, and a reset in the middle
of a set followed by a set start in the first clock after reset. The seed of
the stimulus is the seed of its row in the test list.

The sets also include one of small factors (aspect near its zero, small
draws and deep path attenuation), in which most amplitudes are a few LSB,
and one with a path ratio of zero.

Every record carries a range rate from a generator of its own, so the other
draws of a seed are those of release 1.0. Half of the rates lie within the
425 m/s of the reference ranges, 40% within the 2^30.6 LSB that the geometry
can give, and the rest are the limits ±1,627,000,000, 0, ±1 and ±2^30. The
sets above have ``doppler_enable`` at 0 and check that α and β are zero. With
it at 1 the bench runs a partial set, a full set of back-to-back words, four
sets in which a Doppler bank and a plain bank take turns, and a set with
``k_delay`` and ``k_phase`` at 2^40 − 1 and rates at the limits. α and β are
compared bit for bit with the model, and in the 10 GHz scenes also with the
physical rates 2v/c and 2v·fc/(c·fs) in double precision.

The crossing index, key delay and key fraction are compared bit for bit in
every set. Three sets of single-path records aim the delay at local time 0
and the rate at the cases of section 4.11: members keyed at d0 ± 1, keys
one sample beyond either window edge, a fraction of 0 moving down, rates of
±1 LSB whose crossing time saturates, and crossings on either side of the
first half instant. The first set is pulsed with a gate of 20,000 clocks,
the second is a CW scene whose PRI of 38,400 clocks sets the played length
while its gate is 100 clocks, and the third is pulsed with the largest gate,
65,535 clocks, which reaches the index limit of 14 in W. A last set takes
``k_delay`` at 2^40 − 1 and the most negative rate, which gives \|α\| = 2^29
in M. The random gate widths include 0, 1 and 65,535 clocks. The bench
counts each case and fails when one of them is not reached.

The phase error is the angle between the rotated contribution and the double
reference, taken over contributions of at least 1,024 LSB, because the
rounding of smaller words to 18 bits dominates their angle. The following
table gives the results of ``make test`` (``unit_amp_w``, ``unit_amp_m``).
The limits are the block's NRMSE and phase targets and the unit's rate of
two contributions per clock.

============================================  ==========  ==========  ========
Quantity                                      W           M           Limit
============================================  ==========  ==========  ========
Checks of the bench                           18,319      18,657      --
Mismatches with the bit-true model            0           0           0
Contributions in the NRMSE measurement        6,715       27,424      --
NRMSE against double precision                0.00215%    0.00190%    0.25%
Contributions in the phase measurement        2,302       9,476       --
Phase error, RMS                              0.00867°    0.00904°    0.05°
Phase error, largest                          0.0355°     0.0503°     --
Contributions in the rate measurement         2,762       2,845       --
α against the physical rate, largest          0.498 LSB   0.498 LSB   --
β against the physical rate, largest          0.500 LSB   0.499 LSB   --
Clocks for 2,048 contributions                1,024       1,024       1,024
============================================  ==========  ==========  ========

The saturating set and the set cut by the reset are left out of the error
measurement. In M the NRMSE and phase error are taken over all four
channels.

The following table gives the crossing cases that the same runs reached,
over the contributions with α ≠ 0.

============================================  ==========  ==========
Case                                          W           M
============================================  ==========  ==========
In window, no crossing in the played length   2,152       2,215
Crossing index 1 or more                      30          12
Keyed at d0 + 1                               3           6
Keyed at d0 − 1                               8           6
Out of window by the key delay alone          6           12
Crossing time saturated at 2^20 − 1           232         266
Crossing index at the limit of 14             3           0
============================================  ==========  ==========

The unit was also synthesized alone in both builds for the slow corner at
the 2.604 ns clock, by the synthesis script of ``make synth`` run for
``prt_amp`` only, after the rates of section 4.10 were added. The synthesis
estimate, made before layout, meets the clock in both. In both builds the
longest path is the low 40 x 16 half of the delay rate product
(``u_alpha``), from ``k_delay_r``, which also feeds the delay products of
both lanes. Synthesis trades spare time for area, so the slack it reports is
small by construction. The rates added about 8,500 cells, of which 1,750 are
registers (the rate delay line of 28 stages and the product stages). The
following table gives the sizes.

=====  ==========  ==========  ================
Build  Cells       Registers   Slack estimate
=====  ==========  ==========  ================
W      59,154      11,783      19 ps
M      89,525      20,622      15 ps
=====  ==========  ==========  ================

With the delay taken at the middle of the played samples (version 1.2), the
unit was synthesized again in both builds by the same script. The estimate
still meets the clock, and the latest path is now the delay product of a
lane (``u_delay_mul``) from the path range register. With the rates ahead
of the lanes, the product α·h and the wider delay, the unit has about 3,300
cells more in W and 3,600 more in M than in the table above. The
following table gives the sizes.

=====  ==========  ==========  ================
Build  Cells       Registers   Slack estimate
=====  ==========  ==========  ================
W      62,478      12,832      76 ps
M      93,120      21,752      6 ps
=====  ==========  ==========  ================

With the delay at local time 0 and the crossing index of section 4.11, the
unit was synthesized alone again in both builds by the same script. The
estimate meets the clock, and the latest paths are those of earlier runs,
the path factor product of a lane (``u_path_mul``) in W and the low half of
the delay rate product (``u_alpha``) in M. No endpoint of the crossing index
has negative slack in the timing before buffering. Against version 1.2 the
unit has about 2,000 cells more in each build, which is the second
reciprocal and the index stages less the product α·h. The following table
gives the sizes.

=====  ==========  ==========  ================
Build  Cells       Registers   Slack estimate
=====  ==========  ==========  ================
W      64,472      13,084      11 ps
M      95,065      22,076      30 ps
=====  ==========  ==========  ================

The unit has not been laid out with the crossing index.

9 Layout
========

The unit was laid out in both builds with the rates of section 4.10, from
the configuration and unit constraints of the Implementation report,
section 2, by the synthesis, layout and equivalence steps of ``make
pnr`` with ``PNR_UNITS`` set to ``prt_amp prt_geom``, and again on the RTL
of version 1.2, with the delay at the middle of the played samples, by the
same steps with ``PNR_UNITS`` set to ``prt_amp``. Cells are standard
cells after synthesis and after layout (tap cells included, fill cells left
out), and slack is in ps from the routed layout with extracted parasitics at
the slow (WC) and fast (BC) corners.

The following table gives the results.

===========  =====  =========  =======  ===  ========  ========  =======  ========  =======
RTL          Build  Synthesis  Layout   DRC  Unrouted  WC setup  WC hold  BC setup  BC hold
===========  =====  =========  =======  ===  ========  ========  =======  ========  =======
Version 1.2  W         62,478   97,198    0         0    +210.9    +86.7    +976.2    +16.0
Version 1.2  M         93,120  149,913    0         0    +128.3    +74.5    +949.9    +10.9
Rates        W         59,154   91,055    0         0    +136.5    +69.1    +943.2    +15.1
Rates        M         89,525  141,914    0         0     +94.9    +78.2    +935.1    +13.0
===========  =====  =========  =======  ===  ========  ========  =======  ========  =======

The routed netlist of each build was proved equivalent to the RTL by the
equivalence check of ``make pnr``, from two clocks of reset.
