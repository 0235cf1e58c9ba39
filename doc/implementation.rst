.. ============================================================================
.. implementation.rst : synthesis, layout and equivalence results
.. ============================================================================

==============================
Potto-RTS Implementation
==============================

1 Flow
======

Potto-RTS is implemented on the ASAP7 PDK with one clock of 2.604 ns
(384 MHz). Synthesis maps both builds at the slow corner (RVT, SS) with the
fakeram macros read from their Liberty views. Arrays over 4,096 bits are
placed in ``fakeram7_256x256`` or ``fakeram7_64x256`` tiles by the RAM
wrapper, and smaller arrays stay in flops. Layout runs the stock
OpenROAD-flow-scripts on the synthesized netlist and closes timing at the
slow (WC) and fast (BC) corners together. Each routed netlist is then
proved equivalent to its RTL.

The full design is far past 40,000 cells, so layout is done unit by unit.
Every unit is taken whole from one configuration (``syn/config.mk``) and
one unit constraint file (``syn/prt_unit.sdc``). The commands behind each
step are listed in the tool notes in ``tools/``.

The following table gives the make targets and what each one measures.

=================  ==========================================================
Target             Measures
=================  ==========================================================
``make synth``     Cells, area and estimated slack of every unit and of
                   ``prt_top``, builds W and M
``make pnr``       Routed nets, router DRC count, setup and hold slack at
                   WC and BC, and equivalence of the routed netlist, for the
                   units in ``PNR_UNITS``
``make gate``      Timing unit smoke test on its synthesized netlist,
                   started from X
=================  ==========================================================

2 Constraints
=============

``syn/prt_top.sdc`` constrains the top, and ``syn/prt_unit.sdc`` gives
every unit the same port budget so that unit results add up at the top.
Before placement the reset is unbuffered, so the ``_pre`` variants of both
files leave it untimed. Layout times it.

The following table lists the constraints.

=========================  =============  ====================================
Constraint                 Value          Applies to
=========================  =============  ====================================
Clock period               2604 ps        ``i_clk``
Clock uncertainty          50 ps          ``core_clk``
Input delay, max / min     900 / 100 ps   Every input but the clock
Output delay, max / min    900 / 100 ps   Every output
False path                 from port      ``i_trigger`` (asynchronous, enters
                                          the synchronizer wrapper only)
=========================  =============  ====================================

3 Synthesis
===========

Synthesis builds for the clock and trades any slack left for area, so a
result that meets the clock by a few picoseconds is expected. The slack
below is the synthesis estimate of the layout, which counts wires, the
clock tree and the buffers that layout will add. A unit with no ``BUILD``
parameter is built once (W/M).

The following table gives the results of ``make synth``.

===============  =====  =========  ===========  ===========
Top              Build  Cells      Area (um2)   Slack (ps)
===============  =====  =========  ===========  ===========
``prt_timing``   W/M        1,941        261.5          +54
``prt_ingress``  W         16,192      2,466.6           +4
``prt_ingress``  M         16,036      2,443.3           +1
``prt_coarse``   W         10,646     92,300.0         +307
``prt_coarse``   M         10,646     92,300.0         +307
``prt_taps``     W      1,138,807    259,894.3           +2
``prt_taps``     M      1,176,482    265,150.7         +130
``prt_agc``      W         28,425      4,201.8          +16
``prt_agc``      M         28,425      4,201.8          +16
``prt_clutter``  W         12,059     12,707.1          +15
``prt_clutter``  M         61,217     19,962.3          +27
``prt_noise``    W         17,114      2,220.8           +1
``prt_noise``    M         17,114      2,220.8           +1
``prt_status``   W/M       11,321      1,653.9            0
``prt_geom``     W         58,376     12,038.9          +60
``prt_geom``     M         58,376     12,038.9          +60
``prt_amp``      W         50,670      7,596.0           +8
``prt_amp``      M         80,948     12,662.6           +1
``prt_group``    W         39,193      8,637.5          +14
``prt_group``    M        132,281     25,381.3          +11
``prt_host``     W         68,048     46,019.3          +22
``prt_host``     M         67,903     46,016.6           +7
``prt_top``      W      1,443,601    450,777.0          +17
``prt_top``      M      1,647,624    484,845.9          +66
===============  =====  =========  ===========  ===========

Area includes the macros (33 tiles in ``prt_coarse``). The tap bank holds
about 80% of the cells and 200,000 of the 269,000 registers of build W.

4 Paths that missed the clock
=============================

Three paths missed the clock in earlier runs of ``make synth`` and were
shortened in the RTL. The figures for ``prt_geom`` and the units not named
below come from the run before those changes, and ``prt_top`` of both builds
and the units named below from the run after. The ``prt_amp`` rows come from
a later run of the same script for that unit alone, after its amplitude
products became normalized pairs, and ``prt_top`` has not been synthesized
again since.

The following table lists the paths and the slack before and after.

=========  =====  ==========================================  ==========  ==========  ==============================================
Top        Build  Path                                        Before      After       Change
=========  =====  ==========================================  ==========  ==========  ==============================================
prt_top    W      ``u_taps`` MAC sums to tree level 1         -206 ps     +17 ps      Register at the tree input, read point one
                                                                                      clock earlier, same ``LAT_TAPS``
prt_top    M      ``u_group.u_slots`` select to accumulator   -187 ps     +66 ps      One select copy per channel and weight
prt_amp    M      ``i_path_rd_data`` to the range sum         -200 ps     +5 ps       Path read data registered first
=========  =====  ==========================================  ==========  ==========  ==============================================

Before layout the synthesis timer also reports paths with unbuffered nets
(``failing.txt`` of ``make synth``). Their slack is pessimistic where
layout buffers a large fan-out (``prt_coarse`` reads -446 ps there and
closes at +12 ps after layout), so they are not listed as failures.

5 Layout
========

Each unit is laid out at 40% core utilization (30% for ``prt_coarse``),
with the macros behind a 2 um halo. Unit ports outnumber what one pair of
layers holds on so small a die, so pins are placed on M4 to M7 at every
track. Hold is repaired at
both corners, with a second repair after clock tree synthesis
(``syn/hold_repair.tcl``) because the flow caps hold buffers at a share
that long shift registers exceed.

The following table gives the results of ``make pnr`` for build W. Cells
are standard cells after layout, without fill and tap cells, and slack is
in ps from the routed layout with extracted parasitics
(``syn/signoff.tcl``).

===============  =======  =====  ========  =========  =========  =========  =========
Unit             Cells    DRC    Unrouted  WC setup   WC hold    BC setup   BC hold
===============  =======  =====  ========  =========  =========  =========  =========
``prt_timing``     2,909      0         0     +404.2      +30.5    +1054.5      +18.2
``prt_agc``       43,803      0         0     +106.8      +65.3     +934.4      +14.8
``prt_coarse``    65,861      0         0      +12.5      +77.7     +962.0      +17.2
``prt_status``    18,842      0         0     +291.8      +40.0    +1023.4      +18.5
``prt_ingress``   32,358      0         0     +150.3      +48.9     +937.9      +12.3
``prt_clutter``   21,286      0         0     +267.3      +77.8     +998.4       +7.4
``prt_noise``     21,069      0         0     +502.5      +67.5    +1381.9      +18.3
``prt_group``     56,915      0         0     +254.7      +83.6    +1121.6      +12.7
``prt_amp``       70,364      0         0      +21.1      +78.4     +870.3      +15.8
``prt_geom``     104,740      0         0      +91.9      +76.4     +897.1      +14.0
``prt_host``     164,873      0         0      +12.8      +92.7     +444.0      +16.0
===============  =======  =====  ========  =========  =========  =========  =========

The following table gives the results of ``make pnr`` for build M, for the
units that differ between the builds and were laid out.

===============  =======  =====  ========  =========  =========  =========  =========
Unit             Cells    DRC    Unrouted  WC setup   WC hold    BC setup   BC hold
===============  =======  =====  ========  =========  =========  =========  =========
``prt_ingress``   32,274      0         0     +107.3      +71.4     +920.1      +16.8
``prt_clutter``   87,282      0         0      +41.6      +84.6     +897.6       +9.9
``prt_amp``      118,533      0         0       -7.3      +80.5     +858.7      +12.8
===============  =======  =====  ========  =========  =========  =========  =========

Build M of ``prt_amp`` misses setup at WC by 7.3 ps, on the range sum
registers (``g_lane[0].u_lane.range2_r[30]``) that end the path of
section 4. Its equivalence was not run. Both layouts of ``prt_amp`` predate
its present amplitude products and have not been run again.

The cell counts grow in layout mostly by hold buffers. In ``prt_ingress``
hold repair added some 13,000 of them. Its worst hold paths at BC end on
the lane alignment registers (``align_data_r``), which are chained with no
logic between them.

6 Equivalence
=============

Each routed netlist is compared with a reference elaborated from the RTL
of its unit. Both start from two clocks of reset, and synthesis may merge
or move registers.

The following table gives the results of ``make pnr``.

===============  =====  ==============
Unit             Build  Result
===============  =====  ==============
``prt_timing``   W/M    Equivalent
``prt_agc``      W      Equivalent
``prt_coarse``   W      Equivalent
``prt_status``   W/M    Equivalent
``prt_ingress``  W      Equivalent
``prt_clutter``  W      Equivalent
``prt_noise``    W      Equivalent
``prt_group``    W      Equivalent
``prt_amp``      W      Equivalent
``prt_geom``     W      Equivalent
``prt_host``     W      Equivalent
``prt_ingress``  M      Equivalent
``prt_clutter``  M      Equivalent
===============  =====  ==============

The ``prt_amp`` result predates its present amplitude products.

7 Gate-level check
==================

The synthesized netlist of ``prt_timing`` runs the unit smoke test
(``dv/unit/timing/tb_timing.sv``) in the simulator with the ASAP7 cell
models, without specify blocks, and every register starting at X. A bound
checker (``dv/gate/prt_timing_xcheck.sv``) asserts that every control
output is known from the first clock after reset. ``make gate`` passed
all 77 checks of the smoke test with no assertion failure.

8 Not run
=========

The following were not run, and each stands as an open item:

- layout and equivalence of build M for the units that are not in the
  build M table of section 5, and equivalence of ``prt_amp`` build M;
- layout and equivalence of ``prt_amp`` in both builds since its amplitude
  products became normalized pairs;
- layout of ``prt_taps``, whose 1.1 million cells are far past what a
  unit run takes in minutes, and of the whole top;
- the gate-level test at the top.
