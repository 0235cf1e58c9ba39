.. ============================================================================
.. unit_clutter.rst : clutter unit specification
.. ============================================================================

====================================
Potto-RTS Clutter Unit Specification
====================================

1 Function
==========

``prt_clutter`` produces correlated clutter for every sample of the scene
window, as in the reference paper ("A Resource-Efficient Streaming FPGA Radar
Channel Emulator for Real-Time HIL Testing of SAR/GMTI Systems"), section 4.
The window of 2,048 clocks is divided into 1,024 range cells of two clocks,
so a cell is 8 samples wide in build W and 2 samples in build M. Each cell
holds a complex AR(2) process across pulses,

  c_k = a1·c_(k−1) + a2·c_(k−2) + drive·g

with g a complex Gaussian draw. The cell state (the last two values of every
cell) is kept in a single-port RAM of 1,024 words. As the window plays, one
cell is read, updated and written back every two clocks. The new cell value
is scaled by the range profile of the pulse's own scene bank, and output
samples interpolate linearly between neighbouring cells.

In build M every channel gets the common process rotated by its own
``clutter_phase``, mixed with an independent white Gaussian part drawn per
channel and cell from two further sources. The clutter is added to the tree
output in the second stage of ``prt_agc``, aligned to the release marker, and
is zero outside the window.

The unit is made of the following modules.

==========================  ====================================================
Module                      Contents
==========================  ====================================================
``prt_clutter``             Window control, state RAM, AR(2) update, profile,
                            interpolation and output
``prt_clutter_mix``         Build M channel rotation, mixing and the per-bank
                            rotation and mixing factors
``prt_clutter_gain``        Build M drive of the independent part per bank
``prt_gauss``               Box-Muller source (shared primitive)
``prt_cordic_rot``          CORDIC rotation (shared primitive)
``prt_sqrt``                Integer square root (shared primitive)
``prt_ram_sp``              Single-port RAM wrapper (shared primitive)
==========================  ====================================================

2 Ports
=======

The following table lists the ports. Types are those of ``prt_pkg``.

======================  =====  ==================  ==============================================
Port                    Dir    Type                Description
======================  =====  ==================  ==============================================
``i_clk``               in     logic               Clock
``i_rst_n``             in     logic               Synchronous reset, active low
``i_release``           in     ``marker_t``        Release marker at the tap bank input
``i_marker``            in     ``marker_t``        Marker at the AGC input, ``LAT_TAPS`` clocks later
``i_ctrl``              in     ``ctrl_t``          Instrument set-up, ``clutter_enable`` is read
``i_scene``             in     ``scene_t [1:0]``   Scene parameters of both banks
``o_profile_rd_en``     out    logic               Clutter profile read
``o_profile_rd_bank``   out    logic               Bank of the read
``o_profile_rd_addr``   out    7 bits              Profile word, entries 8w to 8w + 7
``i_profile_rd_data``   in     128 bits            Entry 8w + e in bits 16e + 15 to 16e, one
                                                   clock after the read
``o_clutter``           out    ``tree_group_t``    Clutter for the AGC input group of the clock
                                                   before
======================  =====  ==================  ==============================================

3 Window timing
===============

Let a marker be on ``i_marker`` in clock m, with bank b. The window of that
marker is the AGC input groups of clocks m + j for window clocks j = 0 to
2,047, and cell c covers window clocks 2c and 2c + 1. ``o_clutter`` in clock
t + 1 holds the clutter for the AGC input group of clock t. It is zero on
every lane for a group outside a window.

The unit times the window from ``i_release``, so every marker must be on
``i_release`` exactly ``LAT_TAPS`` (26) clocks before ``i_marker``, as the
tap bank guarantees. Releases must be at least 2,080 clocks apart, which the
scene rules (window plus ``GUARD_CLOCKS``) keep. A release that comes earlier
abandons the rest of the running window. Cells of that window that were not
yet written keep their state, and the draws made for it are undefined.

The scene parameters of a window are those of ``i_scene[b]``. The per-bank
factors of build M (section 6.1) are recomputed continuously and follow a
change of the bank's clutter fields within 200 clocks, and they are first
valid 200 clocks after reset. The header of a descriptor is written at the
start of a fetch of 1,577 beats, and the bank is played only after the fetch
has ended, so a window never sees a stale factor.

4 Cell update
=============

4.1 State and restart
---------------------

The state of cell c is the pair (C1, C2) of complex values, 18-bit signed I
and Q, where C1 is the value of the last window and C2 that of the window
before. A window reads zero for C1 and C2 of every cell when its marker has
``scene_first`` set, or when no window has written cell 1,023 since reset.
Otherwise it reads the stored values.

4.2 Draw order
--------------

The common source is loaded with ``i_scene[b].clutter_seed`` at the start of
a window whose marker has ``scene_first``. It makes exactly one draw per cell
in cell order, so cell c of the w-th window after the load (w = 0 first) uses
draw 1,024·w + c. After reset the common source runs from seed 0.

4.3 AR(2) update
----------------

With a1 = ``clutter_a1`` and a2 = ``clutter_a2`` (signed, 2^-14), D =
``clutter_drive`` (unsigned) and g the draw of the cell (section 3.2 of the
Noise unit specification, 2^-12), every component of the new value C0 is

  acc = a1·C1 + a2·C2

  C0 = sat18((4·acc + D·g + 2^15) >> 16)

with an arithmetic shift, and sat18 clamps to −131,072 and 131,071. acc is
exact in 35 bits and the sum in 38 bits. The cell is written back with (C1,
C2) = (C0, C1). The drive term alone has a standard deviation of D/16 state
LSB. The update runs in every window whether or not the clutter is enabled.

5 Build W output
================

5.1 Scaling
-----------

P = profile entry c of bank b, unsigned 16 bits. The cell value is the exact
product S[c] = C0·P per component (34 bits signed, abs(S) ≤ 2^33), in AGC input
LSB. For the last cell, S[1024] = S[1023].

5.2 Interpolation
-----------------

Window clock j belongs to cell c = j >> 1. Lane k carries sample 8c + f with
f = 4·(j mod 2) + k, and its value for every component is

  x = ((8 − f)·S[c] + f·S[c + 1] + 4) >> 3

with an arithmetic shift (round half up). x lies between S[c] and S[c + 1].

6 Build M output
================

6.1 Rotation and mixing factors
-------------------------------

For every bank and channel k, the unit keeps cos_k and sin_k, the ``re`` and
``im`` outputs of the CORDIC rotation of the Amplitude unit specification,
section 4.9, with amplitude a = 39,797 (round(2^16/K)) and angle ψ =
``clutter_phase[k]``·2^8. Both are 18-bit signed with 2^16 for 1.0.

With ρ = ``clutter_indep`` (unsigned, 2^-16) it keeps

  α = floor(√((2^16 − ρ)·2^16)) and β = floor(√(ρ·2^16))

so α is 0 to 65,536 and β is 0 to 65,535, both 2^-16, and α² + β² ≤ 2^32.

The independent part must have the stationary power of the common AR(2)
process, so every bank also keeps a drive D' scaled by the root of the
process power gain. With a1, a2 and D as in section 4.3, all steps exact,

  u = 16,384 − a2, w = 16,384 + a2 and q = u² − a1²

  V = 2^32 if u ≤ 0, w ≤ 0 or q ≤ 0, otherwise V = min(floor(u·2^44/(w·q)), 2^32)

  G = floor(√V) and D' = floor(G·D/256)

V is the power gain (1 − a2)/((1 + a2)((1 − a2)² − a1²)) in 2^-16, clamped
at 65,536 and outside the stable region of the coefficients. G is its root
in 2^-8, and D' is 0 to 16,776,960 (24 bits).

6.2 Independent draws
---------------------

Two further sources are loaded with ``clutter_seed`` together with the common
source. The first serves channels 0 and 1, the second channels 2 and 3. Each
draws twice per cell in cell order, first for the lower channel, so channel
k of cell c in window w after the load uses draw 2·(1,024·w + c) + (k mod 2)
of its source. Each draw h gives the independent value

  J_k = sat18((D'·h + 2^15) >> 16)

per component, with the arithmetic shift and sat18 of section 4.3.

6.3 Channel value
-----------------

For channel k the rotated common value R_k, the mixed value M_k and the
scaled cell value S_k[c] are, with arithmetic shifts,

  R_k.re = (C0.re·cos_k − C0.im·sin_k + 2^15) >> 16

  R_k.im = (C0.re·sin_k + C0.im·cos_k + 2^15) >> 16

  M_k = (α·R_k + β·J_k + 2^15) >> 16, per component

  S_k[c] = M_k·P, per component

with P as in section 5.1. R_k fits 19 bits signed, M_k 19 bits and S_k 35
bits (abs(S_k) < 2^34). S_k[1024] = S_k[1023].

The common and independent parts have the same stationary power, so the
correlation between channels k and l is 1 − ρ in magnitude, with the phase
``clutter_phase[k] − clutter_phase[l]``. It departs from 1 − ρ only where V
is clamped, where values saturate, and in the first windows after a restart,
while the common process builds up from zero.

6.4 Interpolation
-----------------

Window clock j belongs to cell c = j >> 1, f = j mod 2, and lane k carries
channel k with the value

  x = ((2 − f)·S_k[c] + f·S_k[c + 1] + 1) >> 1

per component, with an arithmetic shift.

7 Enable and output
===================

The enable E is the shadowed ``CLUTTER_ENABLE`` (``i_ctrl.clutter_enable``).
It is sampled in every clock with a marker that has ``cpi_first`` on
``i_marker``, and the sampled value already applies to that marker's own
group. E is 0 after reset.

``o_clutter`` holds x sign-extended to 41 bits on every lane inside a window
while E is 1, and exact zeros otherwise. With abs(x) < 2^34, the tree bound of
2^39 and the noise bound of 2^31, the AGC sum stays below 2^40 and fits its
41 bits.

8 Profile reads
===============

The unit reads profile word w of bank b once per window, at the start of
cell 8w, so a window makes 128 reads. The scene tables do not read a bank
while the host loads it, and the host does not load a bank that a pulse in
flight still uses, so the reads never conflict with loading.

9 Reset
=======

Reset clears E, the window control, the pending RAM writes and the record of
a full window, and loads every source with seed 0. ``o_clutter`` is zero from
the first clock after reset. A window cut by reset is not resumed, and the
next window reads zero state (section 4.1). The state RAM is not cleared.

10 Assertions
=============

The unit asserts that every marker on ``i_marker`` was on ``i_release``
``LAT_TAPS`` clocks before with the same bank and flags, that a RAM read and
a RAM write never fall in the same clock, and that the output is zero outside
a window and while E is 0.

11 Verification
===============

``dv/unit/clutter/tb_clutter.sv`` checks the unit in both builds against a
model written from this specification, including the Gaussian source, the
CORDIC and the square roots. The test list runs it as ``unit_clutter_w`` and
``unit_clutter_m``, with assertions on. The following table gives the checks.

==========================================  =================================================
Check                                       Pass condition
==========================================  =================================================
Clutter off, enable at the next CPI-first   Exact zeros, while the state still advances
Windows after a scene-first marker          Every sample bit-exact with the model
Restart at a second scene-first marker      Bit-exact
Reset in mid-window                         Zero output, then a bit-exact zero-state window
W, release in the first clock after reset   Bit-exact
Coefficients outside the stable region      Bit-exact, with V clamped
Outside the windows                         Exact zeros
W, a1 = 1.2, a2 = −0.5, 40 windows          Mean within 10, variance within 10 percent of
                                            the AR(2) value, lag-1 correlation 0.77 to 0.83,
                                            lag-2 correlation 0.41 to 0.51
M, same AR(2), ρ = 0.25, 40 windows         Correlation of channel 0 with 1, 2 and 3 within
                                            0.73 to 0.77, phase within 0.01 turn
==========================================  =================================================

In the last run of ``make test`` build W passed 20 checks and build M 21,
with none failing.
The bench ``unit_agc_sum`` checks that the AGC output is the scaled sum of
tree, clutter and noise for 20,000 random groups and for the extremes of the
three bounds, and it passed in the same run.

12 Implementation results
=========================

Each build of the unit was synthesized alone for the ASAP7 slow corner (RVT
cells) with a 2,604 ps clock and the unit constraints, before placement, by
the synthesis script of ``make synth``. The area includes the state
RAM, which the RAM wrapper maps onto four 256 x 256 macros. The following
table gives the result.

===============  ======  =========  ==========  ====================
Build            Cells   Registers  Area (µm²)  Setup slack estimate
===============  ======  =========  ==========  ====================
W                12,059  1,860      12,707      15 ps
M                61,217  8,416      19,962      27 ps
===============  ======  =========  ==========  ====================

The estimate includes wires, the clock tree and port buffers. Synthesis
trades spare time for area, so the slack is small.

