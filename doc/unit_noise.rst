.. ============================================================================
.. unit_noise.rst : receiver noise unit and Gaussian source specification
.. ============================================================================

==================================
Potto-RTS Noise Unit Specification
==================================

1 Function
==========

``prt_noise`` adds independent complex white Gaussian noise to every sample
of every channel, four complex samples per clock, at all times. The noise is
added to the tree output in the second stage of ``prt_agc``. Each lane has a
Gaussian source of its own (``prt_gauss``), which draws one complex value per
clock. The standard deviation is set per scene by ``noise_power``, and the
sources are reseeded from the scene's ``noise_seed`` at the first pulse of
every scene, so a scene played twice gives the same noise.

The Gaussian source is shared with ``prt_clutter`` and is specified in
section 3. The unit is made of the following modules.

==========================  ====================================================
Module                      Contents
==========================  ====================================================
``prt_noise``               Marker delay, bank, scaling, enable and output
``prt_gauss``               Box-Muller source (shared primitive)
``prt_lfsr``                64-bit LFSR, 32 bits per step (shared primitive)
``prt_gauss_rom``           Radius and cosine tables, generated
==========================  ====================================================

``prt_gauss_rom`` is written by ``scripts/gen_gauss_tables.py`` from the
formulas of section 3.3.

2 Ports
=======

The following table lists the ports of ``prt_noise``. Types are those of
``prt_pkg``.

==================  =====  ==================  ================================================
Port                Dir    Type                Description
==================  =====  ==================  ================================================
``i_clk``           in     logic               Clock
``i_rst_n``         in     logic               Synchronous reset, active low
``i_release``       in     ``marker_t``        Release marker at the tap bank input
``i_marker``        in     ``marker_t``        Marker at the AGC input, ``LAT_TAPS`` clocks later
``i_ctrl``          in     ``ctrl_t``          Instrument set-up, ``noise_enable`` is read
``i_scene``         in     ``scene_t [1:0]``   Scene parameters of both banks
``o_noise``         out    ``tree_group_t``    Noise for the AGC input group of the clock before
==================  =====  ==================  ================================================

3 Gaussian source
=================

3.1 LFSR
--------

Every source holds a 64-bit state T of the binary sequence b with

  b[n + 64] = b[n] xor b[n + 1] xor b[n + 3] xor b[n + 4]

whose characteristic polynomial x^64 + x^4 + x^3 + x + 1 is primitive. Bit i
of T is b[n + i]. One step produces the 32 new bits N[j] = T[j] xor T[j + 1]
xor T[j + 3] xor T[j + 4] for j = 0 to 31, and the next state is T' = {N,
T[63:32]}, that is T'[i] = T[i + 32] for i below 32 and T'[32 + j] = N[j].

A source is loaded with a 32-bit seed s as T0 = {s xor HI, s xor LO}, with
the constants of the following table. HI differs from LO in every row, so
T0 is never zero.

==================================  ============  ============
Source                              HI            LO
==================================  ============  ============
Noise lane 0                        0x6A09E667    0xBB67AE85
Noise lane 1                        0x3C6EF372    0xA54FF53A
Noise lane 2                        0x510E527F    0x9B05688C
Noise lane 3                        0x1F83D9AB    0x5BE0CD19
Clutter common                      0x428A2F98    0x71374491
Clutter independent, channels 0, 1  0xB5C0FBCF    0xE9B5DBA5
Clutter independent, channels 2, 3  0x3956C25B    0x59F111F1
==================================  ============  ============

Draw d of a seed (d = 0, 1, 2 and so on) uses the word X_d = N of step
d + 1 from T0, so draw 0 uses the bits made by the first step. Reset loads
every source with seed 0.

3.2 Box-Muller draw
-------------------

Draw d turns X = X_d into a complex value G = (G_re, G_im) with every step
exact.

1. U = X[15:0] and A = X[25:16]. Bits 31:26 are not used.
2. z is the number of leading zeros of U as a 16-bit word (16 when U = 0).
3. m is bits 14:10 of (U << z) mod 2^16, and the radius index is 32z + m.
4. R = RADIUS[32z + m], unsigned, 2^-13.
5. q = A[9:8] and i = A[7:0]. With Ca = COS[i] and Cb = COS[255 − i], the
   cosine and sine (c, s) are (Ca, Cb), (−Cb, Ca), (−Ca, −Cb) or (Cb, −Ca)
   for q = 0, 1, 2 or 3.
6. G_re = (R·c + 2^15) >> 16 and G_im = (R·s + 2^15) >> 16, arithmetic shift.

G_re and G_im are 16-bit signed in 2^-12. Their standard deviation is 4,096
(1.0), and their magnitude is at most 19,885.

3.3 Tables
----------

The radius table has 544 entries and the cosine table 256, both unsigned 16
bits. RADIUS holds the root mean square radius of the values of U that map to
each index, so the second moment of R is exact apart from the rounding of the
entries.

  RADIUS[k] = round(2^13 · √(mean over U with index k of −2·ln((U + 0.5)/2^16)))

  COS[i] = round(2^15 · cos(2π·(i + 0.5)/1024))

Here round(v) = floor(v + 0.5), computed in double precision. An index that
no U reaches holds 0. The largest entries are RADIUS[512] = 39,769 (U = 0)
and COS[0] = 32,768. Over all U the mean of R² is 1.99998 (2^26 units), and
the mean of c² over the 1,024 angles is 0.5 (2^30 units).

3.4 Timing
----------

``prt_gauss`` has a load input with a seed, an advance input and one output.
A draw is made in every clock with advance or load high. In a load clock the
source draws from T0 of the new seed, so the draws of that clock and later
are draws 0, 1, 2 and so on of the new seed. The value of a draw made in
clock t is on the output in clock t + 6 (``GAUSS_LAT``).

4 Noise
=======

4.1 Draws and seeding
---------------------

Let m be a clock in which a marker with ``scene_first`` is on ``i_marker``,
and b its bank. Lane k is loaded with ``i_scene[b].noise_seed`` so that the
noise for the AGC input group of clock m + j is draw j of lane k, for j from
0 up to the next such marker. A marker must be on ``i_release`` exactly
``LAT_TAPS`` (26) clocks before it reaches ``i_marker``, as the tap bank
guarantees, because the load is timed from ``i_release``.

Every lane draws once per clock whether or not the noise is enabled.

4.2 Value
---------

The noise of lane k for the group of clock t is, for the real and imaginary
part alike,

  n = G · P

where G is the draw of section 4.1 and P = ``i_scene[b].noise_power`` is
unsigned. b is the bank of the latest marker at or before clock t (0 before
the first marker after reset). The product is exact, signed, at most 31 bits
plus sign (abs(n) ≤ 19,885 · 65,535), and in units of the AGC input LSB (the
tree LSB, 2^-17 of a converter LSB at unity coefficient). The standard
deviation is therefore 4,096·P tree LSB, or P/32 converter LSB at unity
gain. In build M lane k is channel k, and in build W lane k is sample 4n + k.

4.3 Enable and output
---------------------

The enable E is the shadowed ``NOISE_ENABLE`` (``i_ctrl.noise_enable``). It
is sampled in every clock with a marker that has ``cpi_first`` on
``i_marker``, and the sampled value already applies to that marker's own
group. E is 0 after reset.

``o_noise`` in clock t + 1 holds the noise of the AGC input group of clock
t, sign-extended to 41 bits, or exact zeros on every lane when E is 0. The
AGC adds it in its second stage.

5 Reset
=======

Reset clears E and the bank, loads every source with seed 0 and clears the
marker delay, so ``o_noise`` is zero from the first clock after reset until a
CPI-first marker finds the noise enabled. No draw value before the first
scene-first marker after reset is specified.

6 Assertions
============

The unit asserts that every marker on ``i_marker`` was on ``i_release``
``LAT_TAPS`` clocks before with the same bank and flags, and that the output
is zero while E is 0. ``prt_gauss`` asserts that its outputs stay within
±19,885.

7 Verification
==============

``dv/unit/noise/tb_noise.sv`` checks the unit against a model of sections 3
and 4 written from this specification. The test list runs it as ``unit_noise``, with
assertions on. The following table gives the checks.

==========================================  =================================================
Check                                       Pass condition
==========================================  =================================================
Noise off across a scene-first marker       Exact zeros for 3,000 clocks
Enable waits for a CPI-first marker         Zeros until the marker
3,000 groups after a scene-first marker     Every lane bit-exact with the model
40,000 groups, every lane and part          Mean within 4 standard errors, variance within
                                            3 percent of 4,096²
Lanes 0 and 1                               Correlation within ±0.03
Reset in mid-traffic                        Zeros until the next CPI-first marker
Release in the first clock after reset      100 groups bit-exact with the model
Marker without ``cpi_first``                Enable unchanged
Noise power of bank 0                       Every value a multiple of that bank's power
==========================================  =================================================

In the last run of ``make test`` all 24 checks passed.

8 Implementation results
========================

The unit was synthesized alone for the ASAP7 slow corner (RVT cells) with a
2,604 ps clock and the unit constraints, before placement, by the synthesis
script of ``make synth``. It has 17,114 cells, 1,701 of them
registers, and an area of 2,221 µm². The estimate of the layout (wires, clock
tree and port buffers) meets the clock with 1 ps to spare, on the multiply of
a draw by the noise power. Synthesis trades spare time for area, so the slack
is small.

