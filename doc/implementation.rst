.. ============================================================================
.. implementation.rst : synthesis, layout and equivalence results
.. ============================================================================

===============================
Potto-RTS Implementation Report
===============================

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
Every unit but the tap bank is taken whole. The tap bank is laid out at one
window copy of four (``prt_taps`` with ``COPIES`` = 1) and module by module.
Every design comes from one configuration (``syn/config.mk``) and one unit
constraint file (``syn/prt_unit.sdc``). The commands behind each
step are listed in Tools, section 3.

The following table gives the make targets and what each one measures.

=================  ==========================================================
Target             Measures
=================  ==========================================================
``make synth``     Cells, area and estimated slack of every unit and of
                   ``prt_top``, builds W and M
``make pnr``       Routed nets, router DRC count, setup and hold slack at
                   WC and BC, and equivalence of the routed netlist, for the
                   units in ``PNR_UNITS`` and the tap bank designs in
                   ``PNR_TAPS``
``make gate``      Timing unit smoke test on its synthesized netlist, and a
                   top-level test and X check of the synthesized top of
                   each build
=================  ==========================================================

2 Constraints
=============

``syn/prt_top.sdc`` constrains the top at the chip's pins, and
``syn/prt_unit.sdc`` gives every unit port budgets that add up between
units. Unit outputs leave registers or a read multiplexer, while unit inputs
feed logic, so an input may arrive 900 ps after the edge and an output must
be ready 1,800 ps before the next one. The two sum to 2,700 ps, which is the
2,554 ps between uncertainties plus 146 ps for the wires and logic of the top
between units, whose only logic is the merge of count strobes into
``prt_host``. Minimum delays are 0 at both ends, so an output may change at
the edge and every input assumes that it may, with the uncertainty counted at
each end. Before placement the reset is unbuffered, so the ``_pre`` variants
of both files leave it untimed. Layout times it.

Unit ports are timed against the clock as it reaches one of the unit's
registers, not at its clock pin. The top balances its clock tree at the
registers of all units, while the units' own trees differ in latency by
hundreds of picoseconds (604 ps at WC in ``prt_host``), so only this
reference lets two budgets add up. Two units that each close also close
between them if the top's glue stays within 146 ps and its tree reaches the
registers of both at one edge. The top is not laid out, so neither condition
is checked at WC and BC (Known issues, item 2).

The following table lists the constraints.

=========================  ==============  ===================================
Constraint                 Value           Applies to
=========================  ==============  ===================================
Clock period               2604 ps         ``i_clk``
Clock uncertainty          50 ps           ``core_clk``
Input delay, max / min     900 / 0 ps      Every unit input but the clock,
                                           against a register of the unit
Output delay, max / min    1800 / 0 ps     Every unit output, against a
                                           register of the unit
Input delay, max / min     900 / 100 ps    Every top input but the clock and
                                           ``i_trigger``
Output delay, max / min    900 / 100 ps    Every top output
False path                 input to        Paths through a unit with no
                           output          register, timed where both of their
                                           ends lie (the tap bank at one copy
                                           or the top's synthesis)
False path                 from port       ``i_trigger`` (asynchronous, enters
                                           the synchronizer wrapper only)
False path                 from port       ``i_rst_n``, synthesis only (the
                                           reset is unbuffered before
                                           placement)
Max delay                  300 ps          Between the flops of the trigger
                                           synchronizer, which are kept
                                           together and not retimed
=========================  ==============  ===================================

The top's ports face the converters and the host bus. A unit input that a
top input drives is timed at the same latest and an earlier first arrival,
and a unit output that reaches a top output is due earlier and held longer
than the top asks. ASAP7 has no synchronizer cell, so the trigger
synchronizer is a chain of three plain flops. Synthesis keeps its block
whole (``dont_touch``), and the 300 ps limit between stages keeps the flops
side by side in layout and leaves over 2.2 ns of the period for settling.

The constraints that layout writes with each routed unit of section 11 were
checked port by port. Every input but the clock and every output carries
both a minimum and a maximum delay.

3 Synthesis
===========

Synthesis builds for the clock and trades any slack left for area, so a
result that meets the clock by a few picoseconds is expected. The slack
below is the synthesis estimate of the layout, which counts wires, the
clock tree and the buffers that layout will add. A unit with no ``BUILD``
parameter is built once (W/M).

The following table gives the results of the synthesis script of ``make
synth`` for the units. The rows of ``prt_geom``, ``prt_amp`` and
``prt_group`` are of the RTL with intra-pulse Doppler (section 8) and come
from the synthesis step of ``make pnr``, which runs the same script. The
other rows, ``prt_taps`` among them (without the coefficient rotator), are
of release 1.0. The top is given in the second table.

===============  =====  =========  ===========  ==========  ===========
Top              Build  Cells      Area (um2)   Registers   Slack (ps)
===============  =====  =========  ===========  ==========  ===========
``prt_timing``   W/M        1,968        264.1         412          +20
``prt_ingress``  W         16,192      2,466.6       5,069           +4
``prt_ingress``  M         16,036      2,443.3       5,040           +1
``prt_coarse``   W         10,646     92,300.0       1,710         +307
``prt_coarse``   M         10,646     92,300.0       1,710         +307
``prt_taps``     W      1,149,904    262,394.5     201,228           +7
``prt_taps``     M      1,193,043    267,505.6     217,932          +11
``prt_agc``      W         28,425      4,201.8       5,433          +16
``prt_agc``      M         28,425      4,201.8       5,433          +16
``prt_clutter``  W         12,059     12,707.1       1,860          +15
``prt_clutter``  M         61,217     19,962.3       8,416          +27
``prt_noise``    W         17,114      2,220.8       1,701           +1
``prt_noise``    M         17,114      2,220.8       1,701           +1
``prt_status``   W/M       11,301      1,655.9       2,821           +1
``prt_geom``     W         51,703     12,783.5      15,858          +57
``prt_geom``     M         51,703     12,783.5      15,858          +57
``prt_amp``      W         59,154      8,888.7      11,783          +19
``prt_amp``      M         89,525     13,966.9      20,622          +15
``prt_group``    W        110,567     21,787.9      19,283          +48
``prt_group``    M        397,397     72,358.8      67,111          +90
``prt_host``     W         68,181     46,042.9      16,874          +17
``prt_host``     M         68,101     46,046.1      16,874          +13
===============  =====  =========  ===========  ==========  ===========

Area includes the macros (33 tiles in ``prt_coarse``). The rows of
release 1.0 are from one run of ``make synth``, which took some 70 minutes
for the units on a shared machine under heavy load, and in which both tops
of release 1.0 met the estimate (W by 23 ps, M by 15 ps).
``prt_status`` with the set header hold of version 1.1 gives 14,091 cells
and +73 ps by the synthesis script of ``make synth`` run on that unit alone
(AGC and Status specification, section 10).

With intra-pulse Doppler each top was synthesized alone by the same script,
with ``prt_top`` as its only top and one build at a time (``SYNTH_BUILDS``),
at a lower priority beside other jobs. Four versions of the RTL were built:

- the first RTL with the feature, before the later changes of the tap bank;
- the ten-stage coefficient rotator with split products, which counts
  rotated segments only inside the pulse's gate and gives the status record
  a busy flag of the rotators (Tap Bank specification, section 11);
- commit 639ead6, which adds the MAC with split coefficients and the set
  hold of the status unit;
- commit e32134a, the final RTL, in which a rotator writes each tap of a
  set with no rate or moment once and then holds its lanes.

The following table gives the synthesis results of ``prt_top`` by the
synthesis script of ``make synth``. Peak memory is the resident size of the
synthesis process, sampled every 20 to 30 s.

=========  =====  =========  ===========  ==========  ==========  ========  =========
RTL        Build  Cells      Area (um2)   Registers   Slack (ps)  Run time  Peak (GB)
=========  =====  =========  ===========  ==========  ==========  ========  =========
f7134f8    W      2,187,011    588,787.2     456,620          +8  4 min          --
f7134f8    M      3,325,003    762,030.1     647,411         +30  5 min          --
347847c    W      2,189,598    589,266.9     456,620         +35  16 min         14.2
347847c    M      3,322,938    761,895.5     647,411         +28  11 min         --
6733736    W      2,187,592    589,076.1     456,361         +38  13 min         14.2
e32134a    W      1,943,813    523,398.8     348,087         +82  12 min         12.9
e32134a    M      2,999,810    688,870.8     531,352         +13  7 min          19.1
639ead6    W      1,941,763    523,163.1     348,059         +56  15 min         11.6
639ead6    M      2,996,270    688,430.9     531,305         +58  16 min         19.0
Ten-stage  W      1,810,398    507,498.0     326,065         +50  15 min    --
Ten-stage  M      --         --           --          --          Stopped   --
First      W      1,777,723    503,204.3     318,483          +1  8 min     --
First      M      2,786,410    662,108.3     489,042         +13  21 min         11
=========  =====  =========  ===========  ==========  ==========  ========  =========

Version 1.2 was synthesized on the final RTL (f7134f8), on 347847c,
which differs from it only in the drain wait of the timing unit, and, for W,
on 6733736, before the split input sum of ``prt_agc`` and the CW saturation
count of the rotator. The latest estimated paths of f7134f8 and 347847c run
inside ``prt_amp`` (W, from the squared range to a lane's copy of it) and
``prt_clutter`` (M, in the divider of the mixing gain), in units that did
not change between the two. The margin of that W path moved from 35 to 8 ps
between the two runs with no change to its unit. The runs on f7134f8 had
the machine nearly to themselves with four threads, and their peaks were
not sampled. The peak of W is the largest resident size of the process,
sampled every 20 s in the run on 6733736. The run of M was not sampled,
and the machine had some 20 GB in use while it ran.

Every top that was synthesized meets the estimate. The synthesis of M on
the ten-stage rotator was stopped three times when the shared machine ran
out of memory, at 13.0 GB after 14 minutes, at 13.9 GB after 19 minutes
and at 12.9 GB after 6 minutes, each time before the netlist was written.
On 639ead6 the same synthesis completed on a machine with few other jobs
and peaked at 19.0 GB, so a synthesis of the M top needs some 20 GB free.

The M top was synthesized on e32134a alone on the machine, after the other
long jobs had ended. Its peak is the maximum resident size of the process.
The run time of 7 minutes on the idle machine against 16 minutes for
639ead6 comes from the load beside the earlier run.

The W top of commit ``0240f5e``, which holds the drain end, the held CW
step and the kept synchronizer chain, was synthesized by the same script
with the top constraints of section 2, at a lower priority beside the CI run
and other jobs. It gives 2,307,261 cells, 476,933 of them registers, and an
area of 603,502.0 um2, and meets the estimate by 96 ps, with its latest
estimated path from the DC settings of ``prt_host`` to the DC accumulator of
``prt_ingress``. The run took 48 minutes and peaked at 13.3 GB. The M top of the same commit, synthesized
alone after the CI run with eight threads, gives 3,583,042 cells, 685,401 of
them registers, and an area of 795,885.4 um2, and meets the estimate by
40 ps, with its latest estimated path inside the slot moments of
``prt_group``. It took 8 minutes and peaked at 23.3 GB, the whole memory
of the machine. In both builds the worst slack before placement (-545.8 ps
in W, -845.5 ps in M) is at the address pins of the coarse delay's macros,
reached from one register over an unbuffered net to 33 macros. The estimate counts the buffers that layout adds, and ``prt_coarse``
closed in layout at +314.6 ps of WC setup (section 11).

4 Paths that missed the clock
=============================

Five paths missed the clock in earlier runs of ``make synth`` and were
shortened in the RTL. The slack after each change is the estimate of the
whole top or unit in the run that followed it. Section 3 gives the present
figures.

The following table lists the paths and the slack before and after.

=========  =====  ==========================================  ==========  ==========  ==============================================
Top        Build  Path                                        Before      After       Change
=========  =====  ==========================================  ==========  ==========  ==============================================
prt_top    W      ``u_taps`` MAC sums to tree level 1         -206 ps     -6 ps       Register at the tree input, read point one
                                                                                      clock earlier, same ``LAT_TAPS``
prt_top    W      ``u_taps.u_tree`` level 1 to level 2        -6 ps       +20 ps      Tree and MAC sums in split halves, join
                                                                                      stage, read point one more clock earlier,
                                                                                      same ``LAT_TAPS`` (-6 ps on another path in
                                                                                      the final run, see below)
prt_top    M      ``u_group.u_slots`` select to accumulator   -187 ps     +61 ps      One select copy per channel and weight
prt_amp    M      ``i_path_rd_data`` to the range sum         -200 ps     +1 ps       Path read data registered first
prt_top    W      ``u_geom.u_scatter.u_cordic`` ``y_r[5]``    -6 ps       +23 ps      CORDIC iterations of x and y in two clocks,
                  to ``y_r[6]``                                                       low halves first, CORDIC of 38 clocks, same
                                                                                      unit latency
=========  =====  ==========================================  ==========  ==========  ==============================================

Build M of ``prt_amp`` also missed setup at WC by 7.3 ps in layout before
that change. Laid out again on the present RTL, with its normalized
amplitude products and the rates of intra-pulse Doppler, it closes at
+94.9 ps. No other path missed in layout. ``prt_geom`` was laid out again
after the change of its CORDIC (below) and again with the range rate.
In the earlier layouts the smallest setup slack at WC was that of
``prt_coarse`` (+12.5 ps, both builds) and the smallest hold slack at BC
that of ``prt_clutter`` W (+7.4 ps). Section 9 gives the layouts of version
1.2.

The tree path of ``prt_top`` W (``u_taps.u_tree.l1_r`` to ``l2_r``,
-6 ps) was a carry chain, not a long wire. The estimate shows a ripple-carry
adder of some 60 cells with small loads, which synthesis had chosen for the
38-bit add to save area. A register between levels 1 and 2, tried first,
only moved the miss to levels 2 and 3 (-6 ps again). Every level of the tree
now adds the low and the high 18 bits of its operands separately, and a join
stage after level 5 adds the carries of the low half into the high half. The
join stage takes the clock that the read point gives up by moving one more
clock earlier (n + 14), and the groups read in the marker clock are masked
as well. ``LAT_TAPS``, the 14 zero groups before each marker and the clock
at which the shadow is freed are unchanged.

With the tree changed, the latest path of the W top moved to a MAC
(+62 ps), and the tap bank alone missed by 14 ps in M on the 36-bit add of
the W0 and W1 terms of a MAC. The MAC now adds the two terms per byte before
it joins the bytes, at the same latency. No carry chain of the tree is
longer than 23 bits, and none of the MAC is longer than 28.

After both changes the latest paths of the two tops lie outside the tap
bank, at +20 ps each: ``u_geom.bank_r`` to ``u_geom.platform_step_y_r`` in
W and ``u_clutter.clock_r`` to ``u_clutter.base_r`` in M. Both start at
registers with an enable, whose launch the estimate places 287 ps (clutter)
and 417 ps (geometry) after the clock edge. They were not changed.

In the run before this report ``prt_top`` W missed the estimate by 6 ps on
a stage of the vectoring CORDIC of the geometry unit
(``u_geom.u_scatter.u_cordic.y_r[5]`` to ``y_r[6]``), and the same CORDIC
was the latest path of ``prt_top`` M (+61 ps). Each 39-bit add was a
ripple-carry chain that started from the sign of y, which drove 106 loads
through one inverter. Each iteration of x and y now takes two clocks. The
first adds the low 19 bits, with the direction from the sign of y, and the
second adds the high 20 bits with the carries, so the clock after the sign
carries through at most 20 bits. The z, u and v words need only the
directions, which are held in a register chain, and run one iteration a
clock. The CORDIC takes 38 clocks, as long as the square root beside it, so
its angle delay line is gone and the record latency is unchanged. The
results are bit-identical to those before. The unit gains 827 registers and
237 um2, and its latest path is now in the motion step (+70 ps).

In the run of section 3 ``prt_top`` W meets the estimate by 23 ps. Its latest
path runs from ``u_geom.bank_r`` to ``u_geom.platform_step_y_r``, which
starts at a register with an enable whose launch the estimate places 385 ps
after the clock edge, as in the runs before. ``prt_top`` M meets it by 15 ps, with its latest path from
``u_host.u_regs.dc_cfg_r`` to ``u_ingress.u_dc.acc_r``, and the CORDIC is
no longer the latest path of either top.

On the first RTL with intra-pulse Doppler (section 3) the latest paths of
both tops again lie outside the tap bank and start at registers with an
enable: ``u_geom.bank_r`` to ``u_geom.step_x_r`` in W (+1 ps) and
``u_clutter.clock_r`` to ``u_clutter.base_r`` in M (+13 ps). The top grows
by some 330,000 cells in W and 1,127,000 in M, of which the four coefficient
rotators take some 221,000 and 742,000 by their synthesis alone.

On the ten-stage rotator the latest path of ``prt_top`` W runs from
``u_geom.platform_y_r[0]`` to ``u_geom.platform_y_r[56]`` (+50 ps), the
platform position add of the motion step. It is a carry chain of 55 cells,
27 of them full adders. No path of the rotator is the latest, and the two
changes of the tap bank add some 33,000 cells to W.

No path missed the estimate on 639ead6 or e32134a. On 639ead6 the latest path of W runs from
``u_host.u_regs.dc_cfg_r`` to ``u_ingress.u_dc.acc_r`` (+56 ps) and that
of M from ``u_clutter.clock_r`` to ``u_clutter.base_r`` (+58 ps). On
e32134a the latest path of W runs from ``u_geom.bank_r`` to
``u_geom.platform_step_y_r`` (+82 ps), as in the runs of release 1.0, and
that of M from the report register of a rotator
(``u_taps.g_copy[0].u_rotator.report_r``) to the saturation strobe of the
tap bank (``u_taps.coef_sat_r``), +13 ps, the only latest path of a top
that lies in the tap bank.
Each is a carry chain of 19 to 35 full adders behind a control register
whose output is buffered to many loads. The MAC with split coefficients and
the held rotator add some 133,000 cells to W over the ten-stage rotator.

Synthesis spends the slack that the shorter carry chains free on smaller
adders and multipliers. The tap bank alone therefore meets the estimate by
only 7 ps (W) and 11 ps (M), on the first stage of a MAC, with 1.5% less
area in W than before the change (266,265.6 um2).

Before layout the synthesis timer also reports paths with unbuffered nets
(``failing.txt`` of ``make synth``). Their slack is pessimistic where
layout buffers a large fan-out (``prt_coarse`` reads -446 ps there and
closes at +12.5 ps after layout), so they are not listed as failures. In
the tops of 639ead6 and e32134a the worst of them reads -904.9 ps (M) and
-960.8 ps (W), each from ``u_coarse.wr_valid_r`` to the address pins of the
coarse delay macros, a net that layout buffers.

5 Layout
========

Each unit is laid out at 40% core utilization (30% for ``prt_coarse`` and
15% for ``prt_tap_shadow``), with the macros behind a 2 um halo. Unit ports
outnumber what one pair of layers holds on so small a die, so pins are
placed on M4 to M7 at every track. Hold is repaired at both corners, with a
second repair after clock tree synthesis (``syn/hold_repair.tcl``) because
the flow caps hold buffers at a share that long shift registers exceed. The
tap bank at one copy, the coarse delay and the grouper are repaired a third
time after routing, on the extracted wires (section 8). Hold repair may use
the platform's hold buffers (HB1xp67 to HB4xp67), which the platform's list
of cells not to use bars with every other fractional-drive cell and
``syn/config.mk`` lets back in. An HB4xp67 delays some 45 ps at BC against
17 ps for a BUFx2, for 40% more area.

Every unit but the tap bank was laid out in both builds for release 1.0,
with the layout and equivalence scripts that ``make pnr`` calls, one unit
and build at a time and two runs at once on three cores. The stage
databases of a unit take up to 4 GB of disk, so the layout script keeps only
the final views.

The units that changed with intra-pulse Doppler were laid out again on the
RTL with the feature (section 8), and their rows below replace those of
release 1.0. These are ``prt_geom``, ``prt_amp``, ``prt_group``,
``prt_host`` and ``prt_status``, whose row is of the unit with its set
header hold. The units that changed with version 1.2 were laid out again
(section 9), and the rows of ``prt_timing``, ``prt_agc``, ``prt_coarse``,
``prt_status``, ``prt_ingress``, ``prt_amp`` and ``prt_geom`` below are of
that RTL, as is the row of ``prt_host`` with its setup margin. The rows of
``prt_group`` are of version 1.1, and those of ``prt_clutter`` and
``prt_noise`` of release 1.0.

The following table gives the layout results for build W. Cells are
standard cells after layout, tap cells included and fill cells left out,
and slack is in ps from the routed layout with extracted parasitics
(``syn/signoff.tcl``). DRC is the count of the detailed router.

===============  =======  =====  ========  =========  =========  =========  =========
Unit             Cells    DRC    Unrouted  WC setup   WC hold    BC setup   BC hold
===============  =======  =====  ========  =========  =========  =========  =========
``prt_timing``     3,972      0         0     +409.6      +35.8    +1060.8      +16.5
``prt_agc``       45,476      0         0     +291.6      +80.7    +1040.4      +12.7
``prt_coarse``    55,340      0         0     +104.5      +21.2     +974.5      +15.3
``prt_status``    23,762      0         0     +311.8      +34.9    +1029.1      +18.7
``prt_ingress``   33,372      0         0     +117.7      +64.6     +921.0      +18.4
``prt_clutter``   21,286      0         0     +267.3      +77.8     +998.4       +7.4
``prt_noise``     21,069      0         0     +502.5      +67.5    +1381.9      +18.3
``prt_group``    173,009      0         0     +229.5      +81.1    +1019.1      +12.8
``prt_amp``       97,198      0         0     +210.9      +86.7     +976.2      +16.0
``prt_geom``     100,919      0         0     +120.2      +67.9     +926.5      +15.6
``prt_host``     162,714      0         0     +147.5      +90.3     +492.4      +17.2
===============  =======  =====  ========  =========  =========  =========  =========

The following table gives the layout results for build M. A unit with no
``BUILD`` parameter (``prt_timing``, ``prt_status``) appears in the build W
table only.

===============  =======  =====  ========  =========  =========  =========  =========
Unit             Cells    DRC    Unrouted  WC setup   WC hold    BC setup   BC hold
===============  =======  =====  ========  =========  =========  =========  =========
``prt_agc``       45,476      0         0     +291.6      +80.7    +1040.4      +12.7
``prt_coarse``    55,340      0         0     +104.5      +21.2     +974.5      +15.3
``prt_ingress``   33,340      0         0      +88.9      +51.8     +900.5      +17.1
``prt_clutter``   87,282      0         0      +41.6      +84.6     +897.6       +9.9
``prt_noise``     21,069      0         0     +502.5      +67.5    +1381.9      +18.3
``prt_group``    564,495      0         0     +197.4      +52.6     +992.1      +11.7
``prt_amp``      149,913      0         0     +128.3      +74.5     +949.9      +10.9
``prt_geom``     100,919      0         0     +120.2      +67.9     +926.5      +15.6
``prt_host``     155,621      0         0      +39.3      +74.3     +447.4      +12.5
===============  =======  =====  ========  =========  =========  =========  =========

The tap bank is laid out at one window copy (``prt_taps_c1``, one window
copy with its two banks, eight taps with their prefetch buffers and MACs,
the shadow and the adder tree) and module by module (``prt_window``,
``prt_tap_prefetch``, ``prt_tap_mac``, ``prt_tap_tree`` and
``prt_tap_shadow``, and ``prt_tap_rotator`` with the feature), in both
builds where the module has a ``BUILD`` parameter. Their figures are given
in the Tap Bank specification, section 10. Every module layout has every
net routed, no router DRC violation and no negative setup or hold slack at
WC and BC, and every routed netlist is equivalent to its RTL. The bank at
one copy with the rotator was laid out in both builds (section 8). The
full-size tap bank, with four window copies, was not laid out.

The cell counts grow in layout mostly by hold buffers. In ``prt_ingress``
hold repair added some 13,000 of them. Its worst hold paths at BC end on
the lane alignment registers (``align_data_r``), which are chained with no
logic between them.

6 Equivalence
=============

Each routed netlist is compared with a reference elaborated from the RTL
of its unit. Both start from two clocks of reset, and synthesis may merge
or move registers. Only a proof counts as equivalent.

The following table gives the equivalence results of the layouts of
section 5.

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
``prt_agc``      M      Equivalent
``prt_coarse``   M      Equivalent
``prt_ingress``  M      Equivalent
``prt_clutter``  M      Equivalent
``prt_noise``    M      Equivalent
``prt_group``    M      Equivalent
``prt_amp``      M      Equivalent
``prt_geom``     M      Equivalent
``prt_host``     M      Equivalent
===============  =====  ==============

7 Gate-level check
==================

The synthesized netlists run in the simulator with the ASAP7 cell models,
without specify blocks, and with the RAM macro models of ``rtl/macros/``.
``prt_timing`` runs its smoke test (``dv/unit/timing/tb_timing.sv``) with
the bound checker ``dv/gate/prt_timing_xcheck.sv``, which asserts that every
control output is known from the first clock after reset.

The full-size ``prt_top`` of each build runs two checks. First, the C++
harness is built against the netlist with ``PRT_GATE`` (Verification notes,
section 5) and runs ``coarse_d0`` from random register values: a scene is
loaded over AXI4, four pulses are played, and every output clock is compared
bit-true with the model. Second, ``dv/gate/tb_top_xcheck.sv`` runs in four
states with every register and RAM word at X. It holds reset for eight
clocks with the inputs idle, reads the ID register in the first clock after
reset, and for 400 clocks asserts that the AXI4-Lite readies and response
valids, ``o_axi_arvalid`` and ``o_axi_rready``, ``o_dac_valid``, the pulse
and CPI markers, ``o_irq`` and ``o_record_valid`` are known, and that the
outputs held low in reset are low.

The top netlists of version 1.1 are those of section 3, and those of
version 1.2 were synthesized from f7134f8, the final RTL, and earlier from
347847c by the synthesis script of ``make synth`` (section 3). Each was run with the
harness, model and macro models of the RTL that it was synthesized from.
The timing unit netlist was synthesized from e32134a (1,954 cells), and its
smoke test passed all 132 checks with no assertion failure.

The following table gives the results of the scripts of ``make gate`` for
each top netlist. Times are wall-clock times at a lower priority on the
shared machine.

============================  =========  ==============  ===============  ===========
Netlist                       Cells      Harness build   ``coarse_d0``    X check
============================  =========  ==============  ===============  ===========
W, f7134f8                    2,187,011  79 s            Pass, 201 s      Pass, 13 s
M, f7134f8                    3,325,003  Not run         Not run          Pass, 17 s
W, 347847c                    2,189,598  197 s           Pass, 381 s      Pass, 66 s
M, 347847c                    3,322,938  Stopped         Not run          Pass, 99 s
W, e32134a                    1,943,813  384 s           Pass, 413 s      Pass, 45 s
M, e32134a                    2,999,810  Not run         Not run          Pass, 23 s
W, 639ead6                    1,941,763  386 s           Pass, 356 s      Pass, 82 s
M, 639ead6                    2,996,270  Not run         Not run          Pass, 113 s
W, ten-stage rotator          1,810,398  217 s           Pass, 384 s      Pass, 172 s
W, version 1.1, first         1,777,723  468 s           Pass, 435 s      Pass, 90 s
M, version 1.1, first         2,786,410  Stopped         Not run          Pass, 165 s
W, version 1.0                1,447,338  381 s           Pass             Pass, 118 s
M, version 1.0 before the     1,659,591  79 s            Pass, 251 s      Pass, 16 s
CORDIC change
============================  =========  ==============  ===============  ===========

``coarse_d0`` runs 33,147 clocks at the seed of the test list, and the X
check 407 clocks. A pass of ``coarse_d0`` means every output clock was
bit-true with the model.

The harness build holds the whole netlist in memory. It peaked at 13.6 GB
for the first W netlist of version 1.1, about 7.7 kB per cell, and at
14.0 GB for the W netlist of 639ead6. The build of the first M netlist was
stopped at 15.4 GB, when less than 4 GB of the 23 GB machine was left, and
at the same rate an M netlist of 639ead6 needs some 23 GB. ``coarse_d0`` has
therefore not run on any M netlist of version 1.1, and the harness build of
that size needs a machine with more memory than this one. The X checks of
the M netlists of 639ead6 and e32134a were run alone, by the command of the
script, and each peaked at 5.9 GB. The run on e32134a had the machine to
itself.

On the netlists of version 1.2 the steps ran one build at a time with the
changed script, which takes the checks to run from ``GATE_STEPS`` and
prints the peak memory of each step. The harness build of W peaked at
17.1 GB, about 7.8 kB per cell, all of it in the netlist front end of the
simulator, while the compile of the harness sources stayed under 0.3 GB a
process. ``coarse_d0`` then took 0.15 GB and the X check 5.1 GB. The X check
of M ran alone (``GATE_STEPS=xcheck``) and peaked at 7.1 GB.

The netlists of f7134f8 were checked the same way, W first and then the X
check of M, with the machine nearly to themselves. The harness build of W
peaked at 17.2 GB, ``coarse_d0`` at 0.15 GB and the X check at 4.7 GB, and
the X check of M at 7.0 GB. The harness build of M was not tried again.

The harness build of M was tried once, with the front end and the compile
at the lowest optimization (``GATE_ARGS=-O0``, ``GATE_OPT_FAST=-O0``) and
one compile job. On unit netlists of 51,000 and 93,000 cells these options
and ``-fno-inline`` changed the peak of the front end by at most 5%. The
build was stopped in its front end after about two minutes, at 22.7 GB, when
the machine had no memory left. At the rate of W the M netlist of 3,322,938
cells needs some 26 GB, so ``coarse_d0`` on an M top netlist needs a machine
with more memory than this one.

On the W netlist of e32134a the harness was first built in 384 s, but
``coarse_d0`` was paused with the other long jobs on the machine after some
50 s of its run. The script limits each step to 1,800 s of wall-clock time,
and that limit passed while the run was paused, so that run was stopped
without a result. The script was then run again on the same netlist, and
both checks passed. The times of the table are from that run.

The W netlist of version 1.0 was built in 381 s on the second attempt,
after the first ran out of memory, and its ``coarse_d0`` time on a loaded
machine is not given. On the W netlist before the CORDIC change the same
build took 69 s and ``coarse_d0`` passed in 187 s.

8 Intra-pulse Doppler
=====================

The feature adds the range rate to ``prt_geom``, the delay and phase rates
to ``prt_amp``, rate keys and moments to ``prt_group``, and a coefficient
rotator per window copy to the tap bank, with wider shadow slots. These
designs were synthesized, laid out and checked for equivalence again on the
RTL with the feature, with the scripts and settings of ``make pnr``.
``prt_amp`` and ``prt_geom`` ran as one call of ``make pnr``. ``prt_group``
and the tap bank designs ran the same steps with the two builds side by side.
The machine was shared with other jobs, at a load average of 30 to 50 on
eight cores, and the layout steps ran at a lower priority.

The results of ``prt_geom``, ``prt_amp`` and ``prt_group`` W are in sections
5 and 6. Those of ``prt_tap_rotator`` and ``prt_tap_mac``, with the
nine-stage rotator and the MAC before its split, were in the Tap bank
specification, section 10, where the rows of the later layouts below have
taken their place. Every one of these layouts
has every net routed, no router DRC violation and no negative setup or hold
slack at WC and BC, and each routed netlist is equivalent to its RTL. The
smallest margins are +94.9 ps of WC setup (``prt_amp`` M) and +10.1 ps of BC
hold (``prt_tap_rotator`` W, nine-stage).

The layout of ``prt_tap_rotator`` M (185,622 cells after synthesis) ran
past the one-hour limit of the layout script. Its flow was let run to the
end outside the limit, and the sign-off and equivalence steps of the
scripts were then run on the result.

In a later run the remaining designs were synthesized, laid out and checked
by the same scripts, one design and build at a time and at most two layouts
at once. These are ``prt_group`` M, ``prt_status``, ``prt_host``,
``prt_tap_shadow`` in both builds and ``prt_taps_c1`` W with the ten-stage
rotator. The layout script now stops a layout after four hours instead of
one, which is a limit of the script and not a layout setting (Tools,
section 3). The following table gives the time and peak memory of each
layout, from the logs of the layout step of ``make pnr``.

==================  =====  ===========  ===========
Design              Build  Time (min)   Peak (GB)
==================  =====  ===========  ===========
``prt_status``      W/M              4          0.5
``prt_host``        W               42          2.2
``prt_host``        M               16          2.1
``prt_group``       M               91          6.4
``prt_tap_shadow``  M               20          2.9
``prt_tap_shadow``  W                3          1.0
``prt_taps_c1``     W               62          6.2
==================  =====  ===========  ===========

The equivalence check of ``prt_group`` M took 25 minutes.

The shadow of build M closed in its third layout, at 15% utilization with
its ports timed at a register's clock pin (Tap Bank specification, section
10). At 4%, and at 15% with its ports timed against the clock pin, hold
repair stopped at the buffer limit of the flow, because the clock reached
the input registers some 480 ps after the clock pin.

The first layout of ``prt_taps_c1`` W with the ten-stage rotator, on the RTL
before the split MAC, had every net routed, no router DRC violation and a
routed netlist equivalent to its RTL, which took 12 minutes to prove. It
missed hold at BC by 5.6 ps, from the broadcast register of the window copy
(``bcast_word_r``) to the write data pins of a window RAM macro.

In the last round the designs that had changed since their last layout were
laid out again by the same scripts, one design and build at a time, at most
two layouts at once and with four threads each. These are ``prt_tap_mac`` in
both builds with its split coefficients, ``prt_status`` with its set header
hold and ``prt_taps_c1`` W on the same RTL, and then ``prt_tap_rotator`` in
both builds and ``prt_taps_c1`` W on the RTL in which the rotator holds a
still set (Tap Bank specification, section 11.2). ``prt_window``, which did
not change, was laid out again on the RTL with the split MAC and gave every
figure of its row in the Tap Bank specification, section 10, unchanged.

The following table gives the time and peak memory of each layout of the last
round, from the logs of the layout step of ``make pnr``, and the time of its
equivalence check. The RTL is that with the split MAC (split) or that with
the still-set hold (hold).

====================  =====  =====  ============  =========  ============
Design                Build  RTL    Layout (min)  Peak (GB)  Equivalence
                                                             (min)
====================  =====  =====  ============  =========  ============
``prt_status``        W/M    split             4        0.5           0.3
``prt_tap_mac``       W      split             5        0.6           1.5
``prt_tap_mac``       M      split             5        0.6           0.9
``prt_taps_c1``       W      split            59        6.2  Not finished
``prt_tap_rotator``   W      hold             18        1.4           3.0
``prt_tap_rotator``   M      hold             15        4.2           4.6
``prt_taps_c1``       W      hold             18        8.2           7.4
``prt_taps_c1``       M      hold             13       11.5           5.9
====================  =====  =====  ============  =========  ============

Hold repair had not left the path of the first layout at a limit. In the
layout on the split RTL the repair of the flow after clock tree synthesis
stopped at its buffer limit (86,256 buffers, -6.8 ps), the second repair of
``syn/hold_repair.tcl`` finished with every endpoint at +20 ps or more at both
corners, and the repair after global routing kept that margin. After
routing, the worst hold paths at BC run from ``bcast_word_r`` through one
inverter and a long net to the write data pin of a RAM macro, with no hold
buffer. The macro pin needs 50 ps of hold and the 50 ps clock uncertainty
applies as well, while the clock reaches the macro some 27 ps after the
register. Before routing, the estimated delay of the long net covered that.
Routed, the net is faster than its estimate, and these paths lost at least
18 ps, while the flow repairs no hold after routing. A larger margin would
add buffers across the whole bank, where hold repair already treats some
50,000 endpoints, so the bank at one copy now repairs hold once more after
routing, on the extracted wires and to the same 20 ps margin
(``syn/config.mk``, with its hook in ``tools/``).

The layout on the split RTL ran that repair with a margin of 5 ps. It found
the worst hold at +6.4 ps after routing and changed nothing, and the layout
closes at +6.5 ps of BC hold, so this layout shows the cause but not the
repair at work.

The layouts of ``prt_taps_c1`` W on the hold RTL, with the repair at
20 ps, and of ``prt_tap_rotator`` M were first paused while the CI time was
measured and did not finish. Both were run again to the end, one beside the
other and beside the accuracy lines on six cores, while the CI ran on the
other two, and closed. The
equivalence check of ``prt_taps_c1`` W on the split RTL was not run again.

In the layout of ``prt_taps_c1`` W on the hold RTL the repair of the flow
after clock tree synthesis stopped at its buffer limit (91,315 buffers), the
second repair added 7,266 buffers and the repair after global routing 3,789,
each ending at +20.0 ps. On the routed wires the worst hold was then
+11.9 ps, at an input of the tree, with 1,193 endpoints under the 20 ps
margin. The repair after routing added 7,396 hold buffers and resized
54,240 cells in its first round, after which the router wired the changed
nets again with no DRC violation, and one more buffer in its second round.
The layout closes at +22.3 ps of BC hold, on a path inside a MAC. The worst
hold at a RAM write data pin is now +33.1 ps, from ``bcast_word_r`` through
a hold buffer. The repair ran the router a second time, which raised the
peak memory of the layout from 6.0 GB to 8.2 GB, and the equivalence check
peaked at 9.0 GB.

``prt_taps_c1`` M (582,181 cells after synthesis on the hold RTL) had not
been laid out in the earlier rounds, because it was estimated to need some
14 GB of memory for two hours or more. It was laid out last, alone on the
machine with six threads, and closed with 810,204 cells, no router DRC
violation and +20.5 ps of BC hold. Its repair after routing started from
-0.1 ps with 1,922 endpoints under the margin, added 10,441 hold buffers and
resized 80,324 cells, and the router wired the changed nets again with no
DRC violation. The layout peaked at 11.5 GB and the equivalence check at
13.4 GB.

The first synthesis of ``prt_top`` W was stopped after 25 minutes when the
machine ran out of memory. It was run again alone and completed (section
3).

On the final RTL (e32134a) the rotator holds a set with no rate or moment,
and each lane loads its input registers only with an update. The rotator
and the tap bank at one copy were synthesized again, each alone by the
synthesis script of ``make synth``, to see whether the load enables cost
timing. Their RTL and scripts were identical to those of e32134a. The
following table gives the estimates beside those of 639ead6, whose tap bank
RTL had not changed since the figures of the Tap Bank specification,
sections 10 and 11.9.

=====================  =====  =======  =========  ==========  ======  ========
Design                 Build  RTL      Cells      Area (um2)  Slack   639ead6
=====================  =====  =======  =========  ==========  ======  ========
``prt_tap_rotator``    W      e32134a     64,117     9,313.2  +53 ps  +3 ps
``prt_tap_rotator``    M      e32134a    217,318    31,883.1  +23 ps  +1 ps
``prt_taps_c1``        W      e32134a    402,308    81,420.7  +18 ps  +7 ps
``prt_taps_c1``        M      e32134a    582,181   107,561.8  +2 ps   +21 ps
=====================  =====  =======  =========  ==========  ======  ========

Every design meets the estimate. The registers are unchanged within 20 in
each design (9,280 and 32,182 in the rotator, 70,680 and 100,619 at one
copy). The latest path of the rotator alone runs from a copy of the
local time (``m2_copy_r``) to a part of the delay moment product m · C in
W, and from ``mpi_r`` to a part of a phase moment product in M. At one copy
in both builds it runs from ``b1_r`` of a lane, now loaded with an enable,
through a part of mπ · B1. In M that register drives 20 loads and
launches 384 ps after the clock edge, which leaves 2 ps. Synthesis trades
spare slack for area, so the margin of a met estimate is not a measure of
the path. The bank at one copy gains some 25,000 cells in each build, none
of them registers, against a rotator that is some 700 (W) and 3,200 (M)
cells smaller alone.

9 Version 1.2
=============

Version 1.2 adds continuous-wave mode and the middle reference of
intra-pulse Doppler. The units whose RTL changed with it since release 1.1
(d6300b5) were synthesized, laid out and checked for equivalence again by
the synthesis, layout and equivalence scripts of ``make pnr``, called as the
target calls them, with ``PNR_UNITS`` set to one design and one build at a
time. Each layout ran with two threads at a lower priority, beside at
most one other layout, and the tap bank at one copy with four threads. The
settings of ``syn/`` are those of version 1.1 but for the setup margin of
``prt_host`` described below. The RTL column gives the
commit that each design was built from. ec7a89e is the first RTL of version
1.2, f16234a adds the split input sum of ``prt_agc`` (AGC and Status
specification, section 4), and 347847c the CW saturation count of the
rotator. Between these commits the other units changed only in formatting
and in assertions, and ``prt_coarse`` and ``prt_geom`` synthesized from
347847c give the netlists of their rows byte for byte.

``prt_coarse``, ``prt_geom`` and ``prt_agc`` synthesize to the same netlist
in both builds, byte for byte, so each was laid out once and its row holds
for both builds. ``prt_timing``, ``prt_status`` and ``prt_window`` have no
``BUILD`` parameter.

``prt_group`` was not laid out again. None of its files changed, and the
common package gained only constants and a notice type that it does not
read. Its netlists synthesized from d6300b5 and from ec7a89e by the same
script are identical byte for byte in both builds (110,504 cells in W and
398,752 in M), so its layout of section 5 stands.

The following table gives the layout results. Cells are standard cells
after synthesis and after layout, and slack is in ps from the routed layout
with extracted parasitics, as in section 5.

====================  =====  =======  =========  =======  ===  ========  ========  =======  ========  =======
Design                Build  RTL      Synthesis  Layout   DRC  Unrouted  WC setup  WC hold  BC setup  BC hold
====================  =====  =======  =========  =======  ===  ========  ========  =======  ========  =======
``prt_timing``        W/M    ec7a89e      2,706    3,972    0         0    +409.6    +35.8   +1060.8    +16.5
``prt_timing``        W/M    f7134f8      2,717    4,011    0         0    +484.0    +27.5   +1095.4    +19.0
``prt_status``        W/M    ec7a89e     14,241   23,762    0         0    +311.8    +34.9   +1029.1    +18.7
``prt_coarse``        W/M    ec7a89e     11,148   55,340    0         0    +104.5    +21.2    +974.5    +15.3
``prt_ingress``       W      ec7a89e     16,880   33,372    0         0    +117.7    +64.6    +921.0    +18.4
``prt_ingress``       M      ec7a89e     16,799   33,340    0         0     +88.9    +51.8    +900.5    +17.1
``prt_geom``          W/M    ec7a89e     51,764  100,919    0         0    +120.2    +67.9    +926.5    +15.6
``prt_amp``           W      ec7a89e     62,478   97,198    0         0    +210.9    +86.7    +976.2    +16.0
``prt_amp``           M      ec7a89e     93,120  149,913    0         0    +128.3    +74.5    +949.9    +10.9
``prt_agc``           W/M    f16234a     28,579   45,476    0         0    +291.6    +80.7   +1040.4    +12.7
``prt_host``          M      347847c     68,707  154,908    0         0      -2.3    +87.9    +438.0    +13.6
``prt_host``          M      347847c     68,707  155,621    0         0     +39.3    +74.3    +447.4    +12.5
``prt_host``          W      347847c     68,629  162,714    0         0    +147.5    +90.3    +492.4    +17.2
``prt_window``        W/M    ec7a89e     11,119   45,890    0         0    +314.8    +30.6   +1059.1    +16.4
``prt_tap_shadow``    W      ec7a89e     30,151   65,632    0         0    +493.6    +50.7    +631.1    +16.4
``prt_tap_shadow``    M      ec7a89e    106,255  232,332    0         0    +489.1    +70.2    +627.7     +9.5
``prt_tap_prefetch``  W      ec7a89e     26,790   60,095    0         0    +814.8    +65.8   +1275.7    +18.2
``prt_tap_prefetch``  M      ec7a89e     26,759   57,485    0         0    +858.7    +51.2   +1291.1    +16.1
``prt_tap_mac``       W      ec7a89e     24,306   29,588    0         0    +369.4    +45.7   +1055.4    +16.6
``prt_tap_mac``       M      ec7a89e     25,735   33,130    0         0    +386.6    +49.4   +1063.7    +17.1
``prt_tap_rotator``   W      347847c     66,178   99,814    0         0    +357.3    +70.0   +1091.4    +10.8
``prt_tap_rotator``   M      347847c    222,259  388,212    0         0    +145.0    +62.6    +969.8     +8.0
``prt_taps_c1``       M      ec7a89e    660,543  958,729    0         0    +258.7    +53.2    +977.6    +21.9
``prt_taps_c1``       W      347847c    469,974  725,869    0         0    +170.5    +50.3    +907.6    +20.1
``prt_taps_c1``       M      347847c    655,530  965,629    0         0    +307.6    +56.7   +1015.1    +21.9
====================  =====  =======  =========  =======  ===  ========  ========  =======  ========  =======

The following table gives the wall-clock time and peak memory of each
layout, from the logs of the layout step, and the result, time and peak
memory of its equivalence check.

====================  =====  =======  ============  =========  ==============  ============  =========
Design                Build  RTL      Layout (min)  Peak (GB)  Equivalence     Check (min)   Peak (GB)
====================  =====  =======  ============  =========  ==============  ============  =========
``prt_timing``        W/M    ec7a89e           1.3        0.4  Equivalent               0.1        0.2
``prt_timing``        W/M    f7134f8           0.6        0.4  Equivalent               0.1        0.3
``prt_status``        W/M    ec7a89e           2.7        0.5  Equivalent               0.3        0.5
``prt_coarse``        W/M    ec7a89e           9.9        1.9  Equivalent               0.3        0.6
``prt_ingress``       W      ec7a89e           1.8        0.5  Equivalent               0.2        0.5
``prt_ingress``       M      ec7a89e           2.5        0.5  Equivalent               0.4        0.5
``prt_geom``          W/M    ec7a89e           4.1        1.1  Equivalent               0.9        1.6
``prt_amp``           W      ec7a89e           5.3        1.2  Equivalent              12.0        3.6
``prt_amp``           M      ec7a89e           5.5        1.6  Equivalent              11.3        4.0
``prt_agc``           W/M    f16234a           2.9        0.7  Equivalent               0.6        1.0
``prt_host``          M      347847c          12.0        2.1  Equivalent               0.7        1.9
``prt_host``          M      347847c           8.7        2.1  Equivalent               0.8        1.8
``prt_host``          W      347847c          12.8        1.9  Equivalent               0.7        1.8
``prt_window``        W/M    ec7a89e           2.9        0.8  Equivalent               0.2        0.4
``prt_tap_shadow``    W      ec7a89e           3.4        0.9  Equivalent               0.2        0.6
``prt_tap_shadow``    M      ec7a89e           8.2        2.9  Equivalent               0.7        1.8
``prt_tap_prefetch``  W      ec7a89e           3.2        0.8  Equivalent               0.4        0.9
``prt_tap_prefetch``  M      ec7a89e           3.0        0.8  Equivalent               0.3        0.9
``prt_tap_mac``       W      ec7a89e           2.4        0.6  Equivalent               0.7        1.0
``prt_tap_mac``       M      ec7a89e           2.8        0.6  Equivalent               0.9        1.0
``prt_tap_rotator``   W      347847c           7.0        1.3  Equivalent               2.8        2.5
``prt_tap_rotator``   M      347847c          17.7        4.2  Equivalent               4.1        4.9
``prt_taps_c1``       M      ec7a89e          60.1       14.1  Not run                   --         --
``prt_taps_c1``       W      347847c          10.7       10.9  Equivalent               5.9       10.2
``prt_taps_c1``       M      347847c          22.2       14.1  Equivalent               7.4       13.0
====================  =====  =======  ============  =========  ==============  ============  =========

Every layout of the table has every net routed and no router DRC
violation, and every one but the first of ``prt_host`` M has no negative
setup or hold slack at WC or BC. Every routed netlist that was checked is
equivalent to its RTL. The smallest margins are +39.3 ps of WC setup
(``prt_host`` M) and +8.0 ps of BC hold (``prt_tap_rotator`` M). Only the
trial layout of the bank at one copy on ec7a89e was not checked.

The first layout of ``prt_host`` M missed setup at WC by 2.3 ps, from the
input port ``i_count[17]`` to ``u_counters.value_r[545]``. The path leaves
the port at its 900 ps input delay and passes a chain of some 30 OR and
AND gates of the counters, with 19 hold buffers along the chain and 16 more
in a row in front of the register. Hold repair had added those buffers
because the clock reaches the counter registers about 500 ps after the
clock pin, while the port's minimum delay is 100 ps, and with a setup
margin of 0 it was free to spend the whole setup slack of the path. The routed wires then took the
last 2.3 ps. The host now repairs setup and hold with 20 ps of setup margin
(``SETUP_SLACK_MARGIN`` in ``syn/config.mk``), and ``syn/hold_repair.tcl``
passes the same margin to its second repair. Every other unit keeps a
margin of 0, which that repair used before, so their settings are
unchanged. With the margin the second layout of ``prt_host`` M closed at
+39.3 ps of WC setup (its second row in the tables).

``prt_taps_c1`` M was laid out on ec7a89e, before the rotator's change of
347847c, which reached the branch while the layout ran. The layout closed.
Its repair after routing started from +10.6 ps of hold with 1,807
endpoints under the 20 ps margin, added 5,631 hold buffers and resized
61,314 cells, and the router then wired the changed nets again with no DRC
violation. The layout step peaked at 14.1 GB, more than the 11.5 GB of
version 1.1 (section 8). Its equivalence check, which took 13.4 GB on
version 1.1, was stopped at its start, because the machine was needed for
the synthesis of the tops. The bank at one copy has 660,543 cells after
synthesis in M, against 582,181 in version 1.1. The layout on 347847c
replaces this one.

The bank at one copy was laid out on 347847c in both builds after the
netlist checks of section 7, M first, one build at a time with four threads
and beside smaller jobs. The netlists were
synthesized from a later commit whose tap bank and common RTL are those of
347847c. Synthesis met the estimate by 8 ps in M (129,899 registers) and by
24 ps in W (98,137 registers), in both builds on a path from ``m2_r`` to
``mpi_r`` of a rotator lane. Both layouts closed at the first attempt with
the settings of ``syn/`` unchanged.

In M the hold repair after clock tree synthesis stopped at its buffer limit
(149,541 buffers, -6.9 ps), the second repair added 56,500 buffers and the
repair after global routing 7,962, each ending at +20.0 ps. On the routed
wires the worst hold was +9.1 ps, with 2,082 endpoints under the 20 ps
margin. The repair after routing added 3,835 hold buffers and resized
57,195 cells in one round, and the router wired the changed nets again with
no DRC violation. The layout closes at +21.9 ps of BC hold, at an entry of
a prefetch buffer. Its worst setup path at WC (+307.6 ps) ends at a
rotation product register of the rotator (``pb_r``).

In W the repair after clock tree synthesis stopped at its buffer limit as
well (110,288 buffers, -12.4 ps), the second repair added 58,078 buffers and
the repair after global routing 5,588. On the routed wires the worst hold
was +10.8 ps, with 1,093 endpoints under the margin. The first round of the
repair after routing (1,602 hold buffers, 40,179 cells resized) fell to
+5.7 ps once the nets were routed again, so the repair undid it. Two
smaller rounds then added 262 hold buffers and resized 1,132 cells, each
wired again with no DRC violation. The layout closes at +20.1 ps of BC
hold, at an input register of the tree (``u_tree.taps_r``). Its worst setup
path at WC (+170.5 ps) ends in the notice queue (``u_notice_queue.mem_r``).

Both layouts peaked in detailed routing, at 14.1 GB in M, as on ec7a89e,
and at 10.9 GB in W, against 8.2 GB on version 1.1. The peaks of their
equivalence checks are the largest resident size of the check's processes
together, sampled every 10 s. The final views take 3.2 GB of disk in M and
2.5 GB in W.

The timing unit was built again on f7134f8, on which a CW bank no longer
counts ``arm_window`` in the drain wait (Timing unit specification, section
7.2). It was synthesized, laid out and checked for equivalence by ``make
pnr`` with ``PNR_UNITS`` set to ``prt_timing`` and both builds, which lay
out its one netlist once, with two threads at a lower priority. The whole
run took 2 minutes 15 seconds. Synthesis meets the estimate by 26 ps, with
2,717 cells of which 597 are registers. Its latest path runs from the
``enable`` bit of the input port ``i_ctrl`` to ``u_flywheel.tag_wait_r``,
with an unbuffered slack of −93.0 ps. The RTL before the change (bdf4e9c),
synthesized by the same script, meets the estimate by 4 ps on the same path
(−102.3 ps unbuffered, 2,706 cells). The timing unit smoke test with the
bound checker of section 7 passed all 296 checks on the synthesized netlist
of f7134f8 with no assertion failure.

The ingress unit with the DC hold of a CW run (Ingress unit specification,
section 5.3) was synthesized alone by the synthesis script of ``make synth``
with two threads, and the ingress of the RTL before the hold (f896f60)
beside it. It meets the estimate by 1 ps in both builds (17,138 cells in W
and 17,012 in M), against 20 ps and 12 ps before the hold (16,880 and 16,799
cells). The latest path is the same in all four runs, from ``dc_shift`` of
the input port ``i_ctrl`` to the accumulator of ``u_dc``, with an unbuffered
slack that moves from −164.5 to −196.4 ps in W and from −196.1 to
−188.7 ps in M. In the RTL the hold adds no logic between ``dc_shift`` and
the accumulator, only a term to the condition that clears it. The layout of ec7a89e closed the unit at +117.7 ps
(W) and +88.9 ps (M) of WC setup. The rotator with the CW count up to the
gate close was synthesized in the same way, with the figures in the Tap
Bank specification, section 11.9. Neither unit was laid out again, and the
top was not synthesized on this RTL.

10 Version 1.3
==============

10.1 Runs
---------

Version 1.3 adds the integer-delay steps. Since version 1.2 (f7134f8) the
RTL changed in ``prt_amp`` (crossing index), ``prt_group`` (crossing in the
slot key, signed weights), ``prt_status`` (members turned off at the window
edge), ``prt_ingress`` (DC hold through a CW run, with its gate module) and
the tap bank (the step logic of the rotator in ``prt_tap_rotator_steps``,
the MAC, the prefetch buffers, the shadow and ``prt_taps``). The units
outside the tap bank were built from efd7bce, on which their RTL is final.
The tap bank designs were built from 433053b, which adds the cancel of a
step at the lead start of a CW update (Tap Bank specification, section
11.9) and changes no file outside ``rtl/taps``. The other units and the
common package were not built again.

The synthesis step of ``make pnr`` ran as the target calls it, once with
``PNR_UNITS`` set to the four units and once with the six tap bank designs.
The layout and equivalence steps then ran by the scripts of the target
with its arguments, one build per process and the builds side by side, so
that the long layout of ``prt_group`` M did not hold up the rest. Each
layout ran with four threads at a lower priority, beside up to three other
layouts or checks of this report, on a machine shared with other jobs at a
load average of 15 to 36 on eight cores. The settings of ``syn/`` are those
of version 1.2.

At 06:01 UTC every long process on the machine ended at once, the jobs of
this report among them. Four minutes earlier the kernel had stopped a
process of the equivalence check of ``prt_group`` M, at 9.5 GB resident,
because the machine had run out of memory. The checks and small layouts
under way were started again at 06:04 where the time left allowed, and the
work stopped at 06:25. A run without a result is listed as not finished.

10.2 Synthesis
--------------

The following table gives the results of the synthesis step. Slack is the
estimate of the layout, as in section 3, and every design meets it.

====================  =====  =======  =========  ==========  ===========  ========
Design                Build  RTL      Cells      Registers   Area (um2)   Estimate
====================  =====  =======  =========  ==========  ===========  ========
``prt_amp``           W      efd7bce     64,472      13,084      9,634.5  +11 ps
``prt_amp``           M      efd7bce     95,065      22,076     14,773.6  +30 ps
``prt_group``         W      efd7bce    117,140      21,329     22,951.5  +6 ps
``prt_group``         M      efd7bce    411,262      70,111     74,759.5  +50 ps
``prt_status``        W/M    efd7bce     15,341       3,890      2,268.6  +0 ps
``prt_ingress``       W      efd7bce     17,138       5,257      2,589.9  +1 ps
``prt_ingress``       M      efd7bce     17,012       5,228      2,567.3  +1 ps
``prt_tap_rotator``   W      433053b     81,716      12,343     11,861.6  +2 ps
``prt_tap_rotator``   M      433053b    263,234      39,553     38,532.8  +9 ps
``prt_tap_mac``       W      433053b     24,184       2,414      3,500.2  +50 ps
``prt_tap_mac``       M      433053b     25,122       2,630      3,641.1  +11 ps
``prt_tap_prefetch``  W      433053b     26,829       6,782      4,025.3  +185 ps
``prt_tap_prefetch``  M      433053b     26,804       6,872      4,021.5  +139 ps
``prt_tap_shadow``    W      433053b     34,501      11,369      5,177.1  +417 ps
``prt_tap_shadow``    M      433053b    110,697      36,713     16,730.0  +415 ps
``prt_window``        W/M    433053b     11,119       3,458     23,755.9  +522 ps
``prt_taps_c1``       W      433053b    492,718     101,735    100,663.8  +16 ps
``prt_taps_c1``       M      433053b    694,921     137,701    131,265.9  +15 ps
====================  =====  =======  =========  ==========  ===========  ========

``prt_status`` meets the estimate with no picosecond to spare, on a path
from ``add_cpi_r`` to the set power sum (``set_power_t``). The latest
paths of ``prt_group`` run in both builds from the beta offset of stage 2
of the slots to a moment term of stage 3 (``s3_moment_r``), and those of
``prt_ingress`` from the DC shift of ``i_ctrl`` to the accumulator of
``u_dc``, as in version 1.2. In ``prt_amp`` they end at the path
attenuation product of a lane (W) and at the delay rate reciprocal
(``u_alpha``, M). The rotator and the bank at one copy have their latest
paths in the moment products of a rotator channel, from
``moment_down_r``. The rotator figures are those of the Tap Bank
specification, section 11.9, for the RTL with the cancel.

10.3 Layout
-----------

The following table gives the layout results. Cells are standard cells
after layout, and slack is in ps from the routed layout with extracted
parasitics, as in section 5.

====================  =====  =========  =======  ===  ========  ========  =======  ========  =======
Design                Build  Synthesis  Layout   DRC  Unrouted  WC setup  WC hold  BC setup  BC hold
====================  =====  =========  =======  ===  ========  ========  =======  ========  =======
``prt_amp``           W         64,472  101,039    0         0     +57.4    +85.3    +906.1    +15.9
``prt_group``         W        117,140  173,682    0         0    +192.1    +78.7    +993.3    +16.0
``prt_group``         M        411,262  649,633    0         0     +45.8    +66.2    +924.3     +8.6
``prt_status``        W/M       15,341   25,476    0         0    +317.2    +39.2   +1033.4    +17.9
``prt_ingress``       W         17,138   33,812    0         0    +111.6    +42.9    +916.3    +17.0
``prt_ingress``       M         17,012   33,644    0         0    +103.7    +75.3    +910.4    +16.2
``prt_tap_rotator``   W         81,716  127,187    0         0    +187.1    +83.3    +549.0    +14.6
``prt_tap_mac``       W         24,184   29,350    0         0    +394.5    +39.3   +1065.7    +17.8
``prt_tap_prefetch``  W         26,829   58,747    0         0    +760.3    +59.6   +1250.9    +18.5
``prt_amp``           M         95,065  153,116    0         0     +86.7    +82.2    +943.4    +11.3
``prt_tap_mac``       M         25,122   32,447    0         0    +301.0    +65.7   +1024.9    +18.1
``prt_tap_prefetch``  M         26,804   59,579    0         0    +842.1    +59.8   +1277.2    +17.6
``prt_tap_shadow``    W         34,501   74,879    0         0    +478.0    +59.1    +627.5    +14.3
``prt_window``        W/M       11,119   45,890    0         0    +314.8    +30.6   +1059.1    +16.4
====================  =====  =========  =======  ===  ========  ========  =======  ========  =======

Every layout of the table has every net routed, no router DRC violation and
no negative setup or hold slack at WC and BC. The smallest margins are
+45.8 ps of WC setup and +8.6 ps of BC hold, both in ``prt_group`` M. In
that layout the hold repair after clock tree synthesis stopped at its
buffer limit (93,751 buffers) against 63,709 endpoints that missed hold, and
the clock tree step took 30 of the 71.5 minutes of the layout.

The layouts of ``prt_amp`` M, ``prt_tap_rotator`` M, ``prt_tap_mac`` M,
``prt_tap_shadow`` W and ``prt_window`` and the layout of ``prt_taps_c1`` W
were under way at 06:01 and ended without a result. All but those of the
rotator and of the bank at one copy were started again after 06:04, with
``prt_tap_prefetch`` M, and closed. ``prt_tap_rotator`` M,
``prt_tap_shadow`` M and ``prt_taps_c1`` in both builds were not laid out,
because each needs more than the time that was left.

10.4 Time and equivalence
-------------------------

The following table gives the time and peak memory of each layout, from
the logs of the layout step, and the result and time of its equivalence
check. The peak of a check is the largest resident size of its process,
sampled every 10 s.

====================  =====  ============  =========  ==============  ===========  =========
Design                Build  Layout (min)  Peak (GB)  Equivalence     Check (min)  Peak (GB)
====================  =====  ============  =========  ==============  ===========  =========
``prt_amp``           W               5.8        1.3  Equivalent              7.1        2.3
``prt_group``         W              13.6        2.3  Equivalent              4.6        3.3
``prt_group``         M              71.5        6.9  Not finished             --         --
``prt_status``        W/M             2.1        0.5  Equivalent              0.3        0.5
``prt_ingress``       W               1.7        0.5  Equivalent              0.3        0.5
``prt_ingress``       M               1.8        0.5  Equivalent              0.2        0.5
``prt_tap_rotator``   W              12.6        1.6  Equivalent              4.2        2.6
``prt_tap_mac``       W               3.3        0.6  Equivalent              1.6        1.0
``prt_tap_prefetch``  W               4.3        0.8  Equivalent              0.7        0.8
``prt_tap_mac``       M               3.6        0.6  Equivalent              0.9        0.9
``prt_tap_prefetch``  M               3.7        0.8  Equivalent              0.4        0.9
``prt_tap_shadow``    W               2.5        1.0  Equivalent              0.2        0.7
``prt_window``        W/M             2.7        0.8  Equivalent              0.1        0.4
``prt_amp``           M               7.0        1.7  Equivalent              7.4        3.1
====================  =====  ============  =========  ==============  ===========  =========

Every routed netlist that was checked is equivalent to its RTL. The
equivalence check of ``prt_group`` M was run twice. The first run ended
at 06:01 with the other jobs, and the second was stopped at 06:25 after 21
minutes without a result, at 19 minutes of search against its budget of 40.

10.5 Tops
---------

Neither top was synthesized on 433053b, so ``make synth`` gives no estimate
and no latest path of version 1.3, and ``make gate`` did not run. The tap
bank layouts came first, and while they ran the machine had less free
memory than a top synthesis needs (some 13 GB for W and 20 GB for M,
section 3). After 06:01 the time left was too short for one. The estimates
that stand for the tap bank are those of the bank at one copy in section
10.2, which meet the clock by 16 ps (W) and 15 ps (M). Section 12 gives both tops and the
full-size tap bank of the final RTL.

11 Port budgets that add up
===========================

11.1 Runs
---------

The rows of sections 5, 9 and 10 were laid out at the port budgets of
release 1.0, 900 ps (max) and 100 ps (min) at every port, timed at the clock
pin in all designs but the adder tree, the shadow and the bank at one copy.
Two units that each closed there could miss between them by 754 ps. This
section gives the layouts at the budgets of section 2, which replace those
rows where a design appears in both.

Two sets of RTL were built. The units that the drain and CW step changes do
not touch (``prt_host``, ``prt_ingress``, ``prt_agc``, ``prt_coarse``,
``prt_noise``, ``prt_clutter``, ``prt_geom``, ``prt_amp`` and ``prt_group``)
were built from 839848e and e668334, on which their RTL is that of version
1.3 (efd7bce). ``prt_timing``, ``prt_status`` and the tap bank designs were
built from 961973d, which adds the drain end of the status record, the
drain end at the last output group in the timing unit, the held step of the
tap bank at a CW lead start and the synchronizer chain kept whole.

The synthesis, layout and equivalence steps ran by the scripts of ``make
pnr``, first as ``make pnr`` itself with ``PNR_UNITS`` set to ``prt_host``,
to the five units ``prt_ingress``, ``prt_agc``, ``prt_coarse``,
``prt_noise`` and ``prt_clutter``, and to ``prt_group`` (stopped after
build W), each in a ``BUILD_DIR`` of its own. The other designs then ran one
design and build at a time, by the same three scripts with the arguments of
the target, two at once. Every layout ran with four threads at a lower
priority, on a machine shared with other jobs at a load average of 15 to 20
on eight cores.

11.2 Results
------------

The following table gives the layout and equivalence results. Cells are
standard cells after layout, slack is in ps from the routed layout with
extracted parasitics (``syn/signoff.tcl``), DRC is the count of the detailed
router, and Layout and Check are the minutes of the layout flow and of the
equivalence check.

====================  =====  =======  ===  ========  ========  =======  ========  =======  ===========  ======  =====
Design                Build    Cells  DRC  Unrouted  WC setup  WC hold  BC setup  BC hold  Equivalence  Layout  Check
====================  =====  =======  ===  ========  ========  =======  ========  =======  ===========  ======  =====
``prt_timing``        W/M      4,963    0         0     +51.0    +91.7    +156.1    +17.0  Equivalent      0.6    0.1
``prt_status``        W/M     25,879    0         0     +82.9    +90.1    +652.2    +15.4  Equivalent      1.6    0.2
``prt_host``          W      127,986    0         0     +63.4    +66.3    +423.3    +15.1  Equivalent      8.3    1.7
``prt_host``          M      128,972    0         0     +79.1    +38.8    +455.5    +11.0  Equivalent     18.6    2.0
``prt_ingress``       W       34,750    0         0    +157.4    +92.2    +653.6    +16.1  Equivalent      2.2    0.4
``prt_ingress``       M       33,931    0         0     +39.3    +91.2    +651.5    +17.9  Equivalent      3.0    0.2
``prt_agc``           W       44,287    0         0    +139.2    +85.7    +645.5    +15.4  Equivalent      3.4    1.1
``prt_agc``           M       44,287    0         0    +139.2    +85.7    +645.5    +15.4  Equivalent      4.2    0.4
``prt_coarse``        W       44,159    0         0    +314.6    +70.5    +578.0    +26.5  Equivalent      7.4    0.1
``prt_coarse``        M       44,159    0         0    +314.6    +70.5    +578.0    +26.5  Equivalent     10.6    0.2
``prt_noise``         W       22,367    0         0    +520.1    +93.9    +650.4    +17.8  Equivalent      4.8    0.9
``prt_noise``         M       22,367    0         0    +520.1    +93.9    +650.4    +17.8  Equivalent      1.7    0.5
``prt_clutter``       W       21,490    0         0    +109.3    +86.1    +533.5     +7.1  Equivalent      3.1    0.5
``prt_clutter``       M       85,883    0         0    +194.5    +73.6    +529.6     +4.2  Equivalent      4.4    1.1
``prt_geom``          W       96,957    0         0     +53.1    +73.4    +607.7     +6.9  Equivalent      2.8    0.4
``prt_geom``          M       96,957    0         0     +53.1    +73.4    +607.7     +6.9  Equivalent      5.0    0.8
``prt_amp``           W       98,629    0         0     +80.9    +82.2    +623.5    +13.1  Equivalent      5.7    4.2
``prt_amp``           M      149,059    0         0    +129.7    +80.6    +627.3    +14.3  Equivalent      9.0    7.9
``prt_group``         W      165,318    0         0    +195.4    +84.8    +470.3     +7.5  Equivalent     13.9    5.0
``prt_tap_prefetch``  W       55,641    0         0    +502.6    +84.1    +633.4    +15.6  Equivalent      1.9    0.2
``prt_tap_prefetch``  M       56,068    0         0    +442.1    +94.0    +607.1    +14.0  Equivalent      2.4    0.9
``prt_tap_rotator``   W      118,001    0         0    +194.2    +77.9    +568.4    +14.4  Equivalent      4.1    3.0
``prt_tap_rotator``   M      392,056    0         0    +184.7    +59.6    +572.8     +7.3  Equivalent     19.4    5.7
``prt_tap_mac``       W       29,944    0         0    +266.0    +87.7    +661.2    +16.6  Equivalent      1.6    0.7
``prt_tap_mac``       M       32,755    0         0    +244.3    +65.8    +653.5    +14.6  Equivalent      2.3    0.8
``prt_tap_shadow``    W       84,466    0         0    +346.9    +52.0    +560.5     +5.9  Equivalent      2.6    0.2
``prt_tap_shadow``    M      276,644    0         0    +367.6    +64.9    +563.4     +7.7  Equivalent      7.1    0.4
``prt_window``        W/M     41,866    0         0    +353.9    +87.1    +576.9    +10.2  Equivalent      1.7    0.1
====================  =====  =======  ===  ========  ========  =======  ========  =======  ===========  ======  =====

Every layout of the table has every net routed, no router DRC violation and
no negative setup or hold slack at WC and BC, and every routed netlist is
equivalent to its RTL. The smallest margins are +39.3 ps of WC setup
(``prt_ingress`` M) and +4.2 ps of BC hold (``prt_clutter`` M). Where both
builds give one netlist (``prt_agc``, ``prt_coarse``, ``prt_noise`` and
``prt_geom``) the two layouts give the same figures and differ only in run
time. Every port of every layout but the clock carries both a minimum and a
maximum delay in the constraints that layout wrote with it.

The first layout of ``prt_host`` W at these budgets timed its ports at the
clock pin and missed WC setup by 340.9 ps at ``o_path_rd_data[112]``. That
path leaves the bank register of the path table 604 ps after the clock pin,
so the 754 ps that the output budget leaves were nearly spent on the unit's
own tree. With the ports timed at a register of the unit (section 2) both
builds closed. Without the hold buffers that the clock pin reference needed
at the inputs, ``prt_host`` W has 127,986 cells against 162,714 in section
5, and ``prt_coarse`` 44,159 against 55,340.

The first layout of ``prt_coarse`` W at the final constraints missed hold at
BC by 6.0 ps, on ``o_data[61]`` and four more outputs. Hold repair after
clock tree synthesis had left no violation at its 20 ps margin, so routing
took 26 ps off these paths. The coarse delay now repairs hold again after
routing (``syn/config.mk``), as the bank at one copy does, and closed in both
builds at +26.5 ps of BC hold.

In ``prt_timing`` the 300 ps limit of the synchronizer chain gives the
smallest setup margins of the unit, +51.0 ps at WC and +156.1 ps at BC. Its
latest path otherwise ends at ``u_flywheel.tag_wait_r`` with +128.6 ps.

``prt_tap_tree`` did not close at these budgets with buffers of full drive
only. It registers each of its 9,216 input bits at the port, and at a
minimum input delay of 0 against a register of the tree some 19,700
endpoints missed hold at BC by up to 78 ps. With the hold buffers of
section 5 it closes (section 12).

No script or patch of an ECO or metal change exists in ``syn/`` or
``tools/``. The layout hooks that these layouts used (``syn/hold_repair.tcl``
for every design, ``tools/route_repair.tcl`` for ``prt_coarse`` and the bank
at one copy) are part of the flow.

12 Final RTL
============

12.1 Runs
---------

``make synth`` and then ``make pnr`` ran as plain calls, each in a clean
clone of the repository, on 8 cores shared with formal proofs and test runs of one or two cores
for part of the time.
``make synth`` ran on commit ``8a74f31`` and took 37 minutes. ``make pnr``
ran on ``c732de5``, whose RTL, constraints and layout settings are those of
``8a74f31``, and took 2 hours 21 minutes. Both passed. The RTL holds the drain end
after the last group of the window (Interface specification, section 5.2),
the shorter clamp stage of the rotator channel and the tree output register
of the tap bank (Tap Bank specification), and the layout settings hold the
hold buffers and the repair after routing of section 5.

12.2 Synthesis
--------------

The following table gives every design of ``make synth``. Cells and area
are those after synthesis, and the estimate is the slack that synthesis
estimates with layout buffering, which decides the target.

==================  =====  =========  ==========  ========
Design              Build      Cells  Area (um2)  Estimate
==================  =====  =========  ==========  ========
``prt_host``        W         70,362    46,180.3    +17 ps
``prt_host``        M         68,523    46,116.1     +0 ps
``prt_timing``      W/M        2,955       397.1     +2 ps
``prt_ingress``     W         16,846     2,566.7     +2 ps
``prt_ingress``     M         16,711     2,551.1     +8 ps
``prt_coarse``      W         11,061    92,372.8    +99 ps
``prt_coarse``      M         11,061    92,372.8    +99 ps
``prt_taps``        W      1,878,607   394,689.2     +3 ps
``prt_taps``        M      2,770,375   521,722.3     +4 ps
``prt_agc``         W         28,611     4,318.2    +19 ps
``prt_agc``         M         28,611     4,318.2    +19 ps
``prt_clutter``     W         12,337    12,729.5    +43 ps
``prt_clutter``     M         61,438    19,988.4     +8 ps
``prt_noise``       W         17,768     2,282.9    +18 ps
``prt_noise``       M         17,768     2,282.9    +18 ps
``prt_geom``        W         52,024    12,803.5    +57 ps
``prt_geom``        M         52,024    12,803.5    +57 ps
``prt_amp``         W         64,500     9,640.5    +40 ps
``prt_amp``         M         95,089    14,776.2     +3 ps
``prt_group``       W        118,006    23,073.3     +4 ps
``prt_group``       M        412,630    74,919.0    +28 ps
``prt_status``      W/M       15,314     2,264.2     +3 ps
``prt_top``         W      2,296,974   603,251.9    +15 ps
``prt_top``         M      3,524,279   794,803.8    +48 ps
==================  =====  =========  ==========  ========

Every unit and both tops meet the estimate. The smallest margin is 0 ps, in
``prt_host`` M, on the read data of the path table from its bank register to
``o_path_rd_data``. The full-size tap bank meets by 3 ps in W, on the
coefficient saturation count from the rotator reports, and by 4 ps in M, in
the moment product of a step. The latest path of the W top runs from the DC
configuration register of ``prt_host`` into the DC accumulator of
``prt_ingress`` (+15 ps), and that of the M top is the moment product of the
tap bank (+48 ps).

12.3 Layout and equivalence
---------------------------

The following table gives every design of ``make pnr``: each unit whole, the
tap bank at one window copy (``prt_taps_c1``) and each module of the tap
bank. A design that both builds give as one netlist is laid out once.
Cells are standard cells after layout, DRC is the count of the detailed
router, slack is in ps from the routed layout with extracted parasitics
(``syn/signoff.tcl``), and Equivalence is the result of the check of the
routed netlist against its RTL.

====================  =====  =========  ===  ========  ========  =======  ========  =======  ===========
Design                Build      Cells  DRC  Unrouted  WC setup  WC hold  BC setup  BC hold  Equivalence
====================  =====  =========  ===  ========  ========  =======  ========  =======  ===========
``prt_timing``        W/M        4,446    0         0     +46.8    +89.8    +155.6    +16.7  Equivalent 
``prt_agc``           W         37,362    0         0    +136.8    +85.8    +642.1    +14.8  Equivalent 
``prt_agc``           M         37,362    0         0    +136.8    +85.8    +642.1    +14.8  Equivalent 
``prt_coarse``        W         50,025    0         0    +380.0    +57.6    +587.3    +26.0  Equivalent 
``prt_coarse``        M         50,025    0         0    +380.0    +57.6    +587.3    +26.0  Equivalent 
``prt_status``        W/M       22,093    0         0    +105.0    +91.9    +649.5    +16.0  Equivalent 
``prt_ingress``       W         24,867    0         0     +42.2    +90.5    +650.0    +16.4  Equivalent 
``prt_ingress``       M         24,671    0         0     +48.9    +87.6    +647.2    +16.3  Equivalent 
``prt_clutter``       W         19,927    0         0    +152.7    +87.7    +545.4    +10.4  Equivalent 
``prt_clutter``       M         79,903    0         0    +169.7    +81.3    +535.4     +8.6  Equivalent 
``prt_noise``         W         21,121    0         0    +541.2    +92.5    +652.2    +15.8  Equivalent 
``prt_noise``         M         21,121    0         0    +541.2    +92.5    +652.2    +15.8  Equivalent 
``prt_group``         W        156,924    0         0    +182.7    +86.2    +472.5    +20.8  Equivalent 
``prt_group``         M        541,043    0         0    +150.7    +89.5    +461.8    +20.1  Equivalent 
``prt_amp``           W         83,858    0         0     +37.5    +83.4    +630.6    +14.9  Equivalent 
``prt_amp``           M        125,588    0         0    +125.7    +77.6    +624.8    +15.3  Equivalent 
``prt_geom``          W         77,132    0         0     +59.1    +70.3    +616.7    +11.9  Equivalent 
``prt_geom``          M         77,132    0         0     +59.1    +70.3    +616.7    +11.9  Equivalent 
``prt_host``          W        112,417    0         0     +73.4    +13.4    +419.9     +3.3  Equivalent 
``prt_host``          M        110,720    0         0     +90.4    +25.6    +487.2    +11.3  Equivalent 
``prt_tap_mac``       W         29,083    0         0    +220.6    +90.6    +653.9    +14.4  Equivalent 
``prt_tap_mac``       M         30,869    0         0    +206.7    +80.8    +646.6    +13.3  Equivalent 
``prt_tap_prefetch``  W         43,796    0         0    +458.7    +90.1    +619.9    +15.9  Equivalent 
``prt_tap_prefetch``  M         43,951    0         0    +469.0    +80.1    +620.3    +11.4  Equivalent 
``prt_tap_tree``      W/M       83,987    0         0    +467.7    +79.8    +624.5    +14.4  Equivalent 
``prt_tap_shadow``    W         68,770    0         0    +359.0    +84.7    +568.4    +14.7  Equivalent 
``prt_tap_shadow``    M        229,650    0         0    +366.5    +75.1    +567.6    +12.1  Equivalent 
``prt_tap_rotator``   W        106,269    0         0    +223.9    +76.8    +610.1    +12.9  Equivalent 
``prt_tap_rotator``   M        343,658    0         0    +153.9    +53.6    +588.7    +12.5  Equivalent 
``prt_window``        W/M       33,701    0         0    +306.5    +89.7    +552.8     +7.7  Equivalent 
``prt_taps_c1``       W        671,011    0         0    +160.8    +72.2    +605.2    +20.6  Equivalent 
``prt_taps_c1``       M        940,834    0         0    +119.8    +87.8    +581.9    +20.7  Equivalent 
====================  =====  =========  ===  ========  ========  =======  ========  =======  ===========

Every layout has every net routed, no router DRC violation, both a
minimum and a maximum delay on every port but the clock in the constraints
that layout wrote, and no negative setup or hold slack at WC and BC. The
smallest margins are +37.5 ps of WC setup (``prt_amp`` W), +13.4 ps of WC
hold and +3.3 ps of BC hold (both ``prt_host`` W). The layouts of build W
took 68 minutes and those of build M 96 minutes, side by side, the largest
being ``prt_taps_c1`` M with 940,834 cells (33 minutes) and ``prt_group`` M
with 541,043 cells. Of the 83,987 cells of the adder tree, 40,927 are HB hold
buffers, which the minimum input delay of 0 at its 9,216 input registers
calls for. Every routed netlist is equivalent to its RTL.

13 Not run
==========

The following were not run, and each stands as an open item:

- layout of the full-size tap bank and of the whole top;
- with intra-pulse Doppler, the synthesis of the full-size tap bank alone;
- the equivalence check of ``prt_taps_c1`` W on the RTL before the hold of
  a still set, whose layout on the final RTL of version 1.1 is equivalent
  (section 8);
- the equivalence check of the trial layout of ``prt_taps_c1`` M on
  ec7a89e, which the layout on 347847c replaces (section 9);
- any DRC other than the router's own count, and LVS;
- top-level tests other than ``coarse_d0`` on the top netlists, and an X
  check with scene traffic;
- ``make gate`` as one call (section 7 lists how its scripts were run);
- ``coarse_d0`` on any M top netlist of version 1.1 or 1.2 (section 7);
- layout and synthesis of the top, and layout of ``prt_ingress``,
  ``prt_tap_rotator`` and ``prt_taps_c1``, on the RTL with the DC hold of a
  CW run and the CW count up to the gate close (section 9), of which the
  later RTL of version 1.3 has ``prt_ingress`` in both builds and
  ``prt_tap_rotator`` W laid out (section 10);
- on the final RTL, ``make gate`` (section 12 gives the synthesis of both
  tops);
- any timing of the assembled unit netlists at WC and BC.
