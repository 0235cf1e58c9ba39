.. ============================================================================
.. numbers.rst : word lengths and rounding points
.. ============================================================================

==========================
Potto-RTS Numbers
==========================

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
real component, formed in 41 bits as the AGC specification shows. The output
is

  y = sat16((s · fine + 2^(14 + shift)) >> (15 + shift))

with an arithmetic shift, where ``fine`` is the unsigned 16-bit fine gain and
``shift`` the coarse shift (0 to 40). A lane whose I or Q saturates has its
``o_dac_ovr`` bit set and counts once in ``out_saturations``. The gain in use
comes from ``AGC_MANUAL`` in manual mode, from the scene's initial gain in the
first CPI of a scene in automatic mode, and from the automatic update at every
later CPI-first marker; the frozen mode keeps the gain in use. The automatic
update is specified with ``prt_agc`` in the AGC unit specification.

4 Unit specifications
=====================

Each unit's own numbers are in its specification: the Timing, Ingress,
Coarse Delay, Tap Bank, AGC and Status, Host, Geometry, Amplitude, Grouper,
Clutter and Noise unit specifications.
