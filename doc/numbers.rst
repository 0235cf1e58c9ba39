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

5.4 Fraction drift
------------------

A tap keeps one integer delay for the pulse, so the fraction of a moving
member drifts over the played samples and may leave [0, 1]. The integer
delay and fraction of a member are taken at the middle of the played
samples, m_mid = S·N/2, with N the ``gate_width`` in pulsed mode and the
``pri`` in continuous-wave mode (Amplitude unit specification, section
4.2). The drift over the played length is δ = \|α\|·S·N, and the fraction
then leaves [0, 1] by at most

  δ_out = \|α\|·S·N/2 = δ/2

which is 0.0115 sample over 8,192 samples at 425 m/s, and 0.21 sample over
the longest gate that the WINDOW rule allows (0.41 from the gate start).
The tap extrapolates linearly from x[n − d] and x[n − d − 1]. For a signal of
normalized bandwidth b (bandwidth over sample rate) and a fraction past the
edge by δ_out, the error is bounded by

  \|e\| ≤ (δ_out·(1 + δ_out)/2) · (2πb)² · max \|x\|

which at δ_out = 0.0115 and b = 0.4 is 0.037·max \|x\|, and at 0.21 is
0.80·max \|x\|.

With the fraction at the middle uniform over [0, 1), the mean square
excursion past the edge over the pulse is δ³/96, against δ³/12 with the
fraction taken at the gate start, because the drift is split between both
ends of the pulse. The mean error power therefore falls by a factor of eight
for every drift. Long gates at high rates and wide bandwidths can still fall
outside the accuracy that the targets assume.

The middle adds the term α·m_mid to the programmed delay. With \|α\| at
most 2^29 LSB of 2^-40 sample and S·N at most 262,140 in W and 65,535 in M,
\|α·m_mid\| stays below 64 samples in W and 16 in M for every rate of the
full velocity format, every gate and every PRI. The sum P_k + α·m_mid is
therefore held with one integer bit more than P_k (77 bits at 2^-56
sample), and it never wraps. The rotator's moment time m2 − S·N lies in
−262,140 to 524,287 half samples and is held in 20 signed bits.

In continuous-wave mode the played length is the whole PRI, so at the
reference ranges a fraction in W drifts by up to 0.308 sample over an update
(Known issues, item 33). A refresh of the set within the update was
evaluated in the bit-true and double-precision models and is not part of the
RTL. The update is cut into k = ⌈``pri`` / U_max⌉ equal parts. The set of each
part is computed from the positions advanced to the part's start, keyed and
referenced at the part's own middle, and the taps switch to it at the part's
first group as they do at an update switch. Markers, numbering, logs and
status stay per update. A part lasts between U_max/2 and U_max clocks, and
the drift over a part of U clocks falls to \|α\|·S·U, at most 0.046 sample
in W at 425 m/s and U_max = 4,096 clocks.

The following table gives the figures of ``make accuracy`` (lines
``model_cw_refresh_w`` and ``model_cw_refresh_m``), which play the 200 scenes
per build of ``top_full_cw_*`` through the models alone. The NRMSE is taken
against the double-precision model with the contributions that the set of
each part kept, and the drift is the largest \|α\|·S·U of a kept contribution
over a part. The phase is the phase within the update, RMS over every
contribution sample.

============  ===========  ============  =========  ======  ==========  ============  =========  ======  ==========
U_max         W, NRMSE     W, NRMSE      W, scenes  W,      W, phase    M, NRMSE      M, scenes  M,      M, phase
(clocks)      mean         worst         above      drift                worst         above      drift
============  ===========  ============  =========  ======  ==========  ============  =========  ======  ==========
No refresh    0.111 %      1.96 %        26         0.308   0.0092°     0.168 %       0          0.085   0.0098°
9,600         0.0365 %     0.425 %       3          0.081   0.0095°     0.0499 %      0          0.021   0.0101°
8,192         0.0323 %     0.425 %       3          0.067   0.0096°     0.0499 %      0          0.018   0.0101°
5,488         0.0240 %     0.199 %       0          0.051   0.0095°     0.0499 %      0          0.012   0.0103°
4,096         0.0179 %     0.129 %       0          0.034   0.0098°     0.0489 %      0          0.009   0.0104°
============  ===========  ============  =========  ======  ==========  ============  =========  ======  ==========

Without the refresh the models give 26 W scenes above 0.25 % and a largest
drift of 0.308 sample, as the RTL lines do. The worst scene, at a PRI of
32,865 clocks and a drift of 0.308 sample, gives 1.96 % against 1.93 % on
the RTL, and the worst M scene 0.168 % against 0.166 %. The models play
another realization of the white input and leave out the clocks of each
descriptor load and drain, which the RTL lines count in the scene's RMS.

No scene of any row misses below a part drift of 0.046 sample. Without the
refresh, 1 of 58 W scenes with a drift of 0.025 to 0.05 sample misses, 5 of
48 from 0.05 to 0.1, 13 of 28 from 0.1 to 0.2 and 7 of 8 above. The three
misses at each of 9,600 and 8,192 clocks lie at part drifts of 0.046 to
0.067 sample. The carrier phase word, measured on the set of every part,
stays between 0.0055° and 0.0069° RMS in both builds.

U_max = 4,096 keeps the part drift at 425 m/s at 0.046 sample, but its
shortest parts of 2,048 clocks leave less than the update time target of
2,600 clocks plus the notice lead of 144 clocks for each set, although more
than the 1,154 clocks that ``top_update_time_cw_w`` and ``_m`` measure under
``make test``. U_max = 5,488 keeps every part at 2,744 clocks or more and
met the target over these scenes, while its part drift can reach 0.062
sample at 425 m/s.

The refresh also moves the grouper's drop decisions into the parts. In 7 W
scenes and 6 to 9 M scenes of the 200, a contribution is kept in one part of
an update and dropped in another. Against the contributions that each
update kept, which the status record reports, these scenes reach 2.3 % (W)
and 6.9 % (M), so a built refresh needs its drops and their counts defined
per part.

6 Unit specifications
=====================

Each unit's own numbers are in its specification: the Timing, Ingress,
Coarse Delay, Tap Bank, AGC and Status, Host, Geometry, Amplitude, Grouper,
Clutter and Noise unit specifications.
