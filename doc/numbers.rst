.. ============================================================================
.. numbers.rst : word lengths and rounding points
.. ============================================================================

===============================
Potto-RTS Numbers Specification
===============================

1 Formats
=========

Every word length and rounding point is fixed here and in the unit
specifications, so the bit-true model matches the RTL exactly. No arithmetic
stage wraps: each is wide enough by construction or saturates and counts.

The following table gives the formats that cross unit boundaries.

=========================  ==================================================
Quantity                   Format
=========================  ==================================================
Samples in and out         16-bit signed I and Q
Position                   40-bit signed, 2^-20 m, 20 more fraction bits in the accumulators
Velocity                   24-bit signed, 2^-40 m per clock
Range R                    34-bit unsigned, 2^-20 m
Carrier phase              24-bit unsigned fraction of a turn
Look angle                 16-bit fraction of a turn, atan2(dx, dy)
Delay                      18 integer and 16 fraction bits of a sample
Contribution I and Q       18-bit signed per channel
Coefficients W0, W1        18-bit signed I and Q, 2^-17, saturating
Tap tree                   41-bit signed, exact
AGC                        6-bit shift and 16-bit unsigned fine gain, 2^-15
=========================  ==================================================

2 Taps and tree
===============

Each tap forms W0·x[n−d] + W1·x[n−d−1] per sample and channel as exact
complex products of 16-bit samples and 18-bit coefficients (35 bits for a
real part, 36 bits for the pair), and the tree sums the 32 taps in 41 bits.
A full-scale sample (−2^15) times a full-scale coefficient (−2^17) on both
parts gives at most 2^33 per product pair, 2^34 per tap and 2^39 over 32
taps, which fits 41 signed bits with one bit to spare.

3 AGC output
============

Let s be the sum of the 41-bit tree value, the clutter and the noise of one
real component, formed in 41 bits as the AGC and Status specification shows. The output
is

  y = sat16((s · fine + 2^(14 + shift)) >> (15 + shift))

with an arithmetic shift, where ``fine`` is the unsigned 16-bit fine gain and
``shift`` the coarse shift (0 to 40). A lane whose I or Q saturates has its
``o_dac_ovr`` bit set and counts once in ``out_saturations``. The gain in use
comes from ``AGC_MANUAL`` in manual mode, from the scene's initial gain in the
first CPI of a scene in automatic mode, and from the automatic update at every
later CPI-first marker; the frozen mode keeps the gain in use. The automatic
update is specified with ``prt_agc`` in the AGC and Status specification.

4 Intra-pulse Doppler formats
=============================

The following table gives the formats that the intra-pulse Doppler feature
adds. Every one is sized for the full velocity and scene-constant formats,
so none wraps whatever the descriptor holds, and the reference ranges only
set the accuracy.

=========================  ==================================================
Quantity                   Format
=========================  ==================================================
Range rate                 32-bit signed, 2^-46 m per clock
Delay rate α               30-bit signed, 2^-40 sample per sample
Phase rate β               28-bit signed, 2^-34 turn per sample
Rate bin shift s           0 to 16
Reference rate β_ref       β with its s low bits cleared, 28-bit signed
Rate offset Δβ             β − β_ref, 0 to 2^s − 1, 16-bit unsigned
Delay moment C             32-bit signed per component, 2^-40 of full scale per sample
Phase moments B0, B1       32-bit signed per component, 2^-48 of full scale turn per sample
Local time m2              19-bit unsigned, half samples
Rotator phase              24-bit fraction of a turn
Rotator operands P0, P1    24-bit signed per component, 2^-21 of full scale
=========================  ==================================================

At the largest reference rate (425 m/s at 10 GHz) β is about 316,000 LSB in
W and 1,264,000 LSB in M, and α about 3,100,000 LSB in either build.

5 Intra-pulse Doppler accuracy
==============================

5.1 Update
----------

Each tap's coefficients are held for a segment of 4 clocks (16 samples in W,
4 in M) at their value for the middle of the segment. At a phase rate β the
phase then moves by 4·S·β turns per segment, and the error is a sawtooth of
RMS 4·S·β/√12 turns. At 425 m/s and 10 GHz that is 0.106° per segment and
0.031° RMS in both builds. The delay moves by 4·S·α per segment, below
2.3·10^-5 sample at the same rate.

5.2 Rounding
------------

The grouper rounds W0 and W1 to 18 bits as in release 1.0, and the rotator
rounds its result to 18 bits again. The moment products are carried at
2^-21 of full scale, four bits below the coefficient LSB, so the rotator's
own error before its final rounding is below 2^-19 of full scale. The second
rounding adds a uniform error of ±0.5 LSB per component, independent of the
first, so the angle error of a coefficient of magnitude M LSB grows from
about 0.29/M to 0.41/M rad RMS. For coefficients of at least 1,024 LSB this
takes the port figure of release 1.0 (0.0133° in ``top_phase_error_w``, which
``make accuracy`` runs) to about 0.019°, and with the
sawtooth of 5.1 the phase error stays near 0.036° RMS against the
requirement of 0.05°. Sine and cosine come from a table of 1,024 entries with
a first-order step, within 4.8·10^-6 of the exact values. The rate words carry
the rounding of β (0.5 LSB times m, 2^-22 turn at m = 8,192) and the error of
the look direction's sine and cosine, whose saturation at 131,071 LSB alone
makes a rate up to 7.6·10^-6 of its value low (0.0004° at the end of the
window at 425 m/s).

5.3 Rate bins
-------------

A contribution at a rate offset Δβ from its slot's reference rate is applied
as e^(−j2πβ_ref·m)·(1 − j2πΔβ·m) instead of e^(−j2πβ·m). For a member of
amplitude \|a\| at local time m the remainder is bounded by

  \|e\| ≤ \|a\| · ((2π·Δβ·m)²/2 + 2π·\|α\|·Δβ·m²)

with Δβ < 2^(s − 34) turn per sample. The second term is the product of the
delay drift and the phase offset, and is below 10^-4 of the first at the
reference rates. Local time runs over the gate, so m reaches S times
``gate_width``. For a gate of at most 2,048 clocks, s = 14 in W (m up to
8,192) and s = 16 in M (m up to 2,048) keep 2π·Δβ·m below 0.049 rad, so
\|e\| is below 1.2·10^-3·\|a\| at the end of the gate and 5.4·10^-4·\|a\|
RMS over it. Each is a bin of 1,465 Hz of Doppler, 22 m/s at 10 GHz. The bound
grows with the square of the gate, so the largest recommended shift is

  s_max = 14 − ⌈log2(gate_width / 2,048)⌉ in W,  16 − ⌈log2(gate_width / 2,048)⌉ in M

for gates longer than 2,048 clocks, and 14 and 16 for shorter ones. With
s = 0 the offset is zero and the remainder vanishes.

5.4 Integer-delay steps
-----------------------

A moving member's delay drifts over the played samples, so its fraction
leaves [0, 1] unless the tap follows it. Each tap keeps one coefficient set
for the pulse or update, and steps its integer delay within that set at
fixed instants. The integer delay d and fraction f of a member are those of
local time 0, the first sample of the gate (Amplitude unit specification,
section 4.2).

Instants lie on the axis u = m + d, local time plus tap delay, which counts
output samples from the group at which the set becomes active. Instant i
(i = 1, 2, ...) is at u = i·U_s with U_s = 16,384 samples
(``STEP_SAMPLES``) in both builds, which is 4,096 clocks in W and 16,384
clocks in M. Every tap that steps at an instant does so at the same output
group (Tap Bank specification, section 13).

A member with delay rate α first crosses 0 or 1 at local time
m_c = (1 − f)/α for α > 0 and m_c = f/\|α\| for α < 0, which its tap plays at
u = m_c + d. Its crossing index is c = round(u/U_s). A member whose m_c is
not inside the played length has no crossing index. A member with c = 0 is
keyed one sample on from the start (d + 1 with fraction f − 1 for α > 0,
d − 1 with fraction f + 1 for α < 0), so its weights lie in [−1, 2]. The
grouper keys a slot on the delay, the rate bin and the crossing index with
its direction, so the members of one slot cross within half a step interval
of one instant.

At the instant of its crossing index the slot's tap steps by one sample, up
for α > 0 and down for α < 0, and its coefficients are re-expressed on the
new sample pair. For a step up (W0, W1) becomes (2·W0 + W1, −W0), and for a
step down (−W1, W0 + 2·W1). The sum W0 + W1 is unchanged, and so is the
delay moment C. For a member that crosses exactly at the instant the step
is exact. Any other member is extrapolated past the edge of its sample pair
by at most

  δ_first = \|α\|·U_s/2

which is 0.023 sample at 425 m/s (α about 3,100,000 LSB). After its first
step a slot steps again at the instant nearest each further sample of drift
at the delay rate of its first member. A member is then extrapolated by at
most δ_later = \|α\|·U_s, because its later crossings are not centred on an
instant. The error of an extrapolation by δ past the edge is bounded, for a
signal of normalized bandwidth b, by

  \|e\| ≤ (δ·(1 + δ)/2) · (2πb)² · max \|x\|

which at δ = 0.023 and b = 0.4 is 0.074·max \|x\| at the worst sample, and
far less on average because the excursion grows from zero.

Over the whole velocity format \|α\| < 2^28.6 LSB of 2^-40 sample, so
\|α\|·U_s < 6.1 samples. A slot may then step by up to 7 samples at one
instant (``STEP_COUNT_W``), and the transform is applied once per sample in
closed form. At the reference ranges \|α\|·U_s is below 0.047 sample and a
slot steps at most once in a played length. A W update of 38,400 clocks
with a tap at 8,190 samples reaches u = 161,790, so c is at most 10 in W and
2 in M, held in 4 bits with one code for none (``CROSS_NONE``).

The rotator re-bases a tap at each step: the transformed values at the
step become the tap's new base, and its moment time counts from there. A
base is then at most (1 + \|α\|·U_s/2)·Σ\|A\| at the step, while a
transform of the values at local time 0 would grow with every sample of
drift (2·W0 + W1 of one member at f = 0.57 and 0.9 of full scale is 1.29 of
full scale).

6 Unit specifications
=====================

Each unit's own numbers are in its specification: the Timing, Ingress,
Coarse Delay, Tap Bank, AGC and Status, Host, Geometry, Amplitude, Grouper,
Clutter and Noise unit specifications.
