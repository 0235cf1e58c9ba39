.. ============================================================================
.. interface.rst : ports, registers, descriptor and timing at the block edge
.. ============================================================================

=================================
Potto-RTS Interface Specification
=================================

1 Overview
==========

Potto-RTS is one synchronous block on ``i_clk`` (384 MHz) with a synchronous
active-low reset ``i_rst_n``. The only asynchronous input is ``i_trigger``.
The build parameter ``BUILD`` of ``prt_top`` selects W (one channel, four
samples per clock) or M (four channels, one sample per clock each). All widths
and codes quoted here are constants of ``prt_pkg``, and the C register header
``sw/prt_regs.h`` repeats the register map for software.

The following table gives the parameters of ``prt_top``.

==============  =======  =====================================================
Parameter       Default  Meaning
==============  =======  =====================================================
``BUILD``       0        0 builds W, 1 builds M
``TAP_COPIES``  4        Window copies built in the tap bank, 1 to 4, each
                         with eight taps
==============  =======  =====================================================

The product ships with ``TAP_COPIES`` at 4 in both builds. A smaller value
builds only taps 0 to 8 × ``TAP_COPIES`` − 1. It exists for layout at
reduced size and for gate-level simulation, and the output is then the
product's output only for scenes whose coefficient sets occupy no other tap
slot (Tap Bank specification, section 1.1).

2 Ports
=======

2.1 Port list
-------------

The following table lists the ports of ``prt_top``.

=====================  =====  ======  =================================================
Port                   Dir    Width   Description
=====================  =====  ======  =================================================
``i_clk``              in     1       Clock, 384 MHz
``i_rst_n``            in     1       Synchronous reset, active low
``i_adc_valid``        in     4       Lane valid
``i_adc_data``         in     128     Four lanes of 16-bit I and Q (``group_t``)
``i_adc_ovr``          in     4       Lane overrange flag from the converter
``i_trigger``          in     1       Transmit trigger, asynchronous, active high
``i_axil_*``           in     --      AXI4-Lite subordinate, 12-bit address, 32-bit data
``o_axil_*``           out    --      AXI4-Lite subordinate responses
``o_axi_ar*``          out    --      AXI4 read address, 40-bit address, 4-bit ID
``i_axi_r*``           in     --      AXI4 read data, 128-bit
``o_axi_rready``       out    1       AXI4 read data ready
``o_dac_valid``        out    4       Lane valid
``o_dac_data``         out    128     Four lanes of 16-bit I and Q
``o_dac_ovr``          out    4       Lane saturated in the AGC
``o_pulse_marker``     out    1       First output group of a pulse's receive window
``o_cpi_marker``       out    1       As ``o_pulse_marker``, first pulse of a CPI only
``o_irq``              out    1       Interrupt, level, active high
``o_record_valid``     out    1       Status record strobe, one clock
``o_record``           out    226     Per-CPI status record (``status_rec_t``)
=====================  =====  ======  =================================================

2.2 Sample lanes
----------------

Lane k occupies bits 32k+15 to 32k (I) and 32k+31 to 32k+16 (Q) of the
128-bit group. The lane mapping depends on the build.

=====  ==========================================================
Build  Lane k carries
=====  ==========================================================
W      Sample 4n+k of the single channel in clock n (lane 0 oldest)
M      Sample n of channel k
=====  ==========================================================

The output uses the same mapping. ``o_dac_valid`` is all ones from the first
clock after reset, and the output is zero wherever no echo is present.

2.3 Reset
---------

While ``i_rst_n`` is low, every AXI4-Lite ready is low, the AXI4 manager
issues no address, converter input is ignored, ``o_dac_valid`` is low, the
output data, markers, interrupt and record strobe are zero. Registers return
to the reset values of section 3. Scene tables are not cleared, but no scene
is valid after reset. The interconnect must be reset with the block, because a
read response in flight at reset is not accepted. Every port accepts a
transfer in the first clock after ``i_rst_n`` rises.

Window memory words that have not been written since reset read as zero, so a
reset in mid-pulse never replays old samples.

3 Registers
===========

3.1 Access rules
----------------

The AXI4-Lite subordinate has one write and one read in progress at most. A
write address and write data may arrive in either order. ``*_prot`` is ignored
and ``wstrb`` applies per byte. An access to an address outside the map
returns SLVERR, and a read of it returns zero. A write to a read-only register
is ignored and returns OKAY.

A read returns the state of the clock in which its address is accepted, and
``rvalid`` is high from the next clock. A write takes effect at the end of the
clock before its ``bvalid`` goes high. Let n be the clock of the later of the
AW and W handshakes. ``bvalid`` is high from clock n + 2, or from clock k + 2
when the B handshake of the previous write comes in a clock k after n. A read
of the written register accepted before the first clock of that ``bvalid``
returns the old value, and one accepted in that clock or later returns the new
value. A read accepted in the same clock as the write handshake, or in the
clock after it, therefore returns the old value. Counter and ``IRQ_STATUS``
clears and the ``DESC_RESULT`` of a doorbell follow the same rule.

3.2 Register map
----------------

The following table gives the register map. Offsets are in bytes.

======  ====================  ======  ===========  ============================================
Offset  Name                  Access  Reset        Fields
======  ====================  ======  ===========  ============================================
0x000   ``ID``                RO      0x50525453   "PRTS"
0x004   ``VERSION``           RO      0x03010200   Release and capabilities, see below
0x008   ``CTRL``              RW      0            See 3.3
0x00C   ``STATUS``            RO      --           See 3.4
0x010   ``DESC_ADDR_LO``      RW      0            Descriptor address bits 31:0
0x014   ``DESC_ADDR_HI``      RW      0            Descriptor address bits 39:32 in 7:0
0x018   ``DOORBELL``          WO      --           Write with bit 0 set to fetch a descriptor
0x01C   ``DESC_RESULT``       RO      0            Bits 3:0 reason, bit 8 done, bit 9 fetching
0x020   ``SCENE_ACTIVE``      RO      0            Scene ID of the active scene
0x024   ``SCENE_PENDING``     RO      0            Scene ID of the pending scene
0x028   ``IRQ_STATUS``        W1C     0            See 3.5
0x02C   ``IRQ_ENABLE``        RW      0            Same bits as ``IRQ_STATUS``
0x030   ``TRIG_CFG``          RW      0x00000304   Bits 3:0 glitch filter length, 11:8 missing limit (5.1)
0x034   ``ENV_HIGH``          RW      0            Envelope open threshold, bits 15:0
0x038   ``ENV_LOW``           RW      0            Envelope close threshold, bits 15:0
0x03C   ``ENV_MIN_WIDTH``     RW      0            Minimum envelope gate width in clocks, bits 15:0
0x040   ``DC_CFG``            RW      0            Bits 3:0 DC tracker shift
0x044   ``AGC_TARGET``        RW      0x4000       Peak target, bits 14:0
0x048   ``AGC_MANUAL``        RW      0x00118000   Bits 15:0 fine gain, 21:16 shift
0x080   ``COUNTER[i]``        RC      0            Counter i at 0x080 + 4i, see 3.6
0x100   ``RECORD[i]``         RO      0            Word i of the last status record, i = 0 to 7
0x180   ``LOG_STATUS``        RO      0            Bits 6:0 entries held
0x184   ``LOG_DATA_LO``       RO      0            Head entry bits 31:0 (info)
0x188   ``LOG_DATA_HI``       RO      0            Head entry: 15:0 pulse, 20:16 code, 31 valid
======  ====================  ======  ===========  ============================================

``VERSION`` holds the release in bits 23:16 (major) and 15:8 (minor). Bit
24 is 1 when the block can play intra-pulse Doppler (5.4), bit 25 is 1 when
it can play continuous-wave scenes (4.2), and bit 31 is 1 in build M. The
other bits are zero. Version 1.2 reads 0x03010200 in build W, and version
1.1 read 0x01010100, with bit 25 clear.

3.3 CTRL
--------

The following table gives the fields of ``CTRL``.

=====  ==================  ======================================================
Bits   Field               Meaning
=====  ==================  ======================================================
0      ``ENABLE``          Run the emulator; clearing it drains and stops
1      ``GATE_ENVELOPE``   0 gate from trigger and width, 1 gate from envelope
2      ``DC_ENABLE``       Track and subtract the input DC offset
9:8    ``AGC_MODE``        0 automatic, 1 manual (``AGC_MANUAL``), 2 frozen, 3 as 0
10     ``NOISE_ENABLE``    Receiver noise on
11     ``CLUTTER_ENABLE``  Clutter on
=====  ==================  ======================================================

``AGC_MODE``, ``NOISE_ENABLE`` and ``CLUTTER_ENABLE`` are shadowed and take
effect when the next CPI-first marker reaches the output side. The other
fields take effect in the clock after the write, except that ``DC_ENABLE``
and ``DC_CFG`` wait for the end of a continuous-wave run (5.6).

Clutter is never played while the active scene is a continuous-wave scene.
``CLUTTER_ENABLE`` keeps the value written and reads back as written, but it
is passed to the sample path as 0 while ``SCENE_VALID`` is 1 and the active
scene has ``cw_mode`` set. A continuous-wave descriptor that arrives while
``CLUTTER_ENABLE`` is 1 is rejected (4.5), and the mask covers a later write
of the bit.

3.4 STATUS
----------

The following table gives the fields of ``STATUS``.

=====  ===============  ======================================================================
Bit    Field            Meaning
=====  ===============  ======================================================================
0      ``RUNNING``      ``CTRL.ENABLE`` is 1 and ``IDLE`` is 0
1      ``SCENE_VALID``  A scene is active
2      ``PENDING``      A validated scene waits for a CPI boundary
3      ``FETCHING``     A descriptor fetch is in progress
4      ``BANK``         Bank of the active scene
5      ``IDLE``         Disabled or without a scene, nothing in flight
6      ``LOCK_LOST``    The flywheel stopped after missing triggers, cleared by the next pulse
7      ``BANK_FREE``    No fetch running, no scene pending and the old bank no longer in use
=====  ===============  ======================================================================

No scene is valid from reset until the first scene is activated. In that time
``FETCHING`` is 1 while a fetch runs, ``BANK_FREE`` is 1 while none runs,
``IDLE`` is 1, and every other bit is 0 whatever ``CTRL.ENABLE`` holds.

3.5 Interrupts
--------------

``o_irq`` is high while any bit of ``IRQ_STATUS`` and ``IRQ_ENABLE`` are both
set. A status bit set by an event in the clock in which a clearing write
takes effect stays set.

=====  ====================  =================================================
Bit    Name                  Set when
=====  ====================  =================================================
0      ``DESC_DONE``         A descriptor was accepted
1      ``DESC_REJECT``       A doorbell or descriptor was rejected
2      ``RECORD``            A status record was written
3      ``LOG``               The error log became non-empty
4      ``LOCK_LOST``         The flywheel lost lock
5      ``LOG_OVERFLOW``      An entry was dropped because the log was full
=====  ====================  =================================================

3.6 Counters
------------

Every counter is 32 bits and saturates at all ones. A write of any value to a
counter clears it, and an event in the clock in which that write takes effect
is lost. The index i is ``counter_e`` of ``prt_pkg``.

===  ====================  ==================================================
i    Name                  Counts
===  ====================  ==================================================
0    ``PULSES``            Pulse strobes issued
1    ``TRIGGERS``          Triggers accepted in the window, and the first trigger after an enable or a loss of lock
2    ``GLITCHES``          Triggers shorter than the glitch filter
3    ``EARLY``             Triggers before the accept window (5.1)
4    ``MISSING``           Flywheel pulses for missing triggers
5    ``LATE``              Triggers after a missed accept window (5.1)
6    ``LOCK_LOST``         Losses of lock
7    ``OVR_PULSES``        Pulses with overrange inside the gate
8    ``GAP_PULSES``        Pulses with valid gaps inside the gate
9    ``ENV_MISSING``       Armed envelope gates that never opened
10   ``SET_LATE``          Pulses released without their set
11   ``SET_STALE``         Sets discarded as older than the released pulse
12   ``DESC_ACCEPTED``     Descriptors accepted
13   ``DESC_REJECTED``     Doorbells and descriptors rejected
14   ``LOG_OVERFLOW``      Log entries dropped
15   ``CPIS``              Status records written
16   ``OUT_SAT``           Clocks with at least one saturated output lane
17   ``COEF_SAT``          Sets with at least one saturated coefficient, and pulses with at least one saturated rotated coefficient
18   ``DROPPED``           Sets with at least one dropped contribution, and pulses with at least one member turned off at the window edge
===  ====================  ==================================================

3.7 Error log
-------------

The log holds 64 entries. An entry is added for each fault in the table
below. OVERRANGE, GAP and LANE_MISMATCH come once per pulse and carry the
pulse's count, and the other codes come once per fault, so two glitches
before one pulse give two GLITCH entries with the same pulse number. A
trigger fault names the pulse being waited for (GLITCH, EARLY), the flywheel
pulse issued (MISSING), the flywheel pulse whose window was missed (LATE) or
the last pulse issued (LOCK_LOST). ``LOG_DATA_LO`` and
``LOG_DATA_HI`` show the oldest entry, and a read of ``LOG_DATA_HI`` removes
it. An entry that arrives while the log is full is dropped and counted. Two
sources reporting in the same clock are both kept, in the order timing,
ingress, taps, host.

The following table lists the codes (``log_code_e``).

====  =====================  =======================================
Code  Name                   Info word
====  =====================  =======================================
1     ``GLITCH``             Width of the glitch in clocks
2     ``EARLY``              Clocks before the accept window
3     ``MISSING``            0
4     ``LATE``               Clocks after the accept window
5     ``LOCK_LOST``          Consecutive missing triggers
6     ``OVERRANGE``          Overrange samples in the gate
7     ``GAP``                Invalid samples in the gate
8     ``ENVELOPE_MISS``      0
9     ``SET_LATE``           0
10    ``SET_STALE``          Pulse number of the discarded set
11    ``DESC_REJECT``        Reason code
12    ``LANE_MISMATCH``      Clocks with partly valid groups (W)
====  =====================  =======================================

3.8 Status record
-----------------

One record is written per CPI, in the clock after ``o_pulse_marker`` of the
next CPI's first pulse, or when the block drains after a disable or a loss of lock (5.5).
In a continuous-wave scene there is no quiet gap after the last update of a
CPI, and the record is written in the clock after ``o_cpi_marker`` of the
next CPI, whose first release then has left the output. The last CPI before
a drain is closed by the drain as in pulsed mode. The record of a CPI closed
by a drain has ``o_record_valid`` high in clock n_idle − 1, with n_idle the
clock in which the drain ends (5.2 for a pulsed run, 5.5 for a
continuous-wave run). A ``RECORD[0]`` read, ``CPIS`` and
``IRQ_STATUS.RECORD`` therefore show it from the first clock in which
``STATUS.IDLE`` reads 1. After a loss of lock the record comes in the same
clock, although ``IDLE`` stays 0. A record is
driven on ``o_record`` with a one-clock ``o_record_valid`` and kept in
``RECORD[0..7]`` (``status_rec_t`` packed, bit 0 of the struct in bit 0 of
word 0). A read of ``RECORD[0]`` takes a snapshot of the whole record in the
clock in which its address is accepted, and ``RECORD[1..7]`` read from that
snapshot until the next ``RECORD[0]`` read, so the eight words always come
from one record. A ``RECORD[0]`` read accepted in the clock of
``o_record_valid`` or earlier snapshots the previous record (zero after
reset), and one accepted in the next clock or later snapshots the new record.
``IRQ_STATUS.RECORD`` and the ``CPIS`` counter change in that next clock as
well. A read made in response to the interrupt therefore sees the new record.

The following table gives the fields, from the most significant.

========================  =====  ==================================================
Field                     Bits   Meaning
========================  =====  ==================================================
``cpi``                   16     CPI number
``scene_id``              32     Scene of the CPI
``pulses``                11     Pulses released in the CPI
``broken``                1      Lock was lost in the CPI, or its pulse count
                                 differs from ``cpi_len``
``gain_shift``            6      AGC shift applied in the CPI
``gain_fine``             16     AGC fine gain applied in the CPI
``dropped``               16     Contributions dropped, and members turned off at the window edge, saturating
``dropped_power``         32     Sum of the dropped contributions' squared magnitude
``coef_saturations``      16     Coefficients saturated, in the sets and in the rotator
``out_saturations``       32     Output lanes saturated
``overrange``             16     Overrange samples inside the gates
``gaps``                  16     Invalid samples inside the gates
``trigger_faults``        8      Glitch, early, missing and late triggers
``set_faults``            8      Pulses released without their set
========================  =====  ==================================================

``dropped``, ``dropped_power`` and the set part of ``coef_saturations`` are
summed over the coefficient sets of the pulses issued in the CPI, one set per
pulse, including a set that finished too late to be played. ``dropped`` also
adds, for every pulse of the CPI that the taps played, the members of the
slots turned off at the window edge during the pulse (5.4). These add
nothing to ``dropped_power``. A set that was
computed but flushed by a drain is never counted, also when the priming after
the drain computes the same pulse number again.

``out_saturations`` counts the ``o_dac_ovr`` bits set in the output clocks
from that of the CPI's first ``o_pulse_marker`` up to two clocks before its
``o_record_valid``. The record of a drained CPI therefore counts every group
of the last window in both builds (5.2, 5.5).

GLITCH, EARLY, MISSING and LATE are counted in ``trigger_faults``, and
LOCK_LOST sets ``broken``, in the record of the CPI of the pulse that the log
entry names (3.7). A GLITCH or EARLY fault whose pulse is not issued before a
drain is counted in the next record with that pulse's CPI number. That is the
record of the drained CPI, or that of the first CPI of the next run when the
pulse would have been CPI-first.

4 Descriptor
============

4.1 Layout
----------

A descriptor is a fixed block of 1,577 beats of 16 bytes in host memory,
little-endian, at a 16-byte aligned address. Beat b is bytes 16b to 16b+15,
and bit i of a beat is bit i mod 8 of byte 16b + i div 8.

The following table gives the sections.

==========  ======  ==========================================================
First beat  Beats   Contents
==========  ======  ==========================================================
0           8       Header (4.2)
8           128     64 target records of two beats (4.3)
136         256     256 scatterer records, index 4t+s (4.4)
392         1024    2,048 path records of 64 bits, two a beat, index 8(4t+s)+p
1416        32      Antenna table, 256 entries of 16 bits, eight a beat
1448        128     Clutter range profile, 1,024 entries of 16 bits
1576        1       CRC-32 in bits 31:0, other bits zero
==========  ======  ==========================================================

The CRC is CRC-32 as in IEEE 802.3 (reflected, initial value all ones, final
inversion), computed over bytes 0 to 25,215 in address order.

4.2 Header
----------

The following table gives the header fields as beat and bit ranges.

====  ========  ====================  ===================================================
Beat  Bits      Field                 Meaning and range
====  ========  ====================  ===================================================
0     31:0      ``magic``             0x31545250 ("PRT1")
0     63:32     ``scene_id``          Any
0     70:64     ``targets``           0 to 64
1     15:0      ``pri``               PRI in clocks, 3,840 to 38,400
1     26:16     ``cpi_len``           Pulses per CPI, 1 to 1,024
1     40:32     ``early``             Early trigger window, 0 to 384 clocks
1     52:48     ``late``              Late trigger window, 0 to 16 clocks
1     78:64     ``coarse_delay``      D in clocks, 0 to 16,384
1     95:80     ``gate_delay``        Gate delay after the pulse reference, clocks
1     111:96    ``gate_width``        Gate width in clocks, at least 1
1     127:112   ``arm_window``        Envelope arming window in clocks
2     39:0      ``k_phase``           Carrier turns per range LSB, units of 2^-52
2     79:40     ``k_delay``           Samples per range LSB, units of 2^-56
2     95:80     ``amp_scale``         Amplitude scale (Amplitude unit specification, section 4.4)
2     111:96    ``path_ratio``        Attenuation per path index, unsigned 2^-16 (0.6 is 39,322)
2     117:112   ``agc_init_shift``    Initial AGC shift, 0 to 40
3     15:0      ``agc_init_fine``     Initial AGC fine gain, unsigned 2^-15
3     31:16     ``noise_power``       Noise standard deviation per component
3     95:32     ``chan_phase[4]``     M channel phase factor k_c, signed turns 2^-15
3     127:96    ``swerling_seed``     Seed of the Swerling-I draws
4     39:0      ``platform_x``        Platform x, signed 2^-20 m
4     79:40     ``platform_y``        Platform y, signed 2^-20 m
4     103:80    ``platform_vx``       Platform x velocity, signed 2^-40 m per clock
4     127:104   ``platform_vy``       Platform y velocity, signed 2^-40 m per clock
5     15:0      ``clutter_a1``        AR(2) coefficient a1, signed 2^-14
5     31:16     ``clutter_a2``        AR(2) coefficient a2, signed 2^-14
5     47:32     ``clutter_drive``     Drive standard deviation
5     63:48     ``clutter_indep``     M independent power fraction, unsigned 2^-16
5     127:64    ``clutter_phase[4]``  M clutter channel phase, turns 2^-16
6     31:0      ``noise_seed``        Seed of the noise generators
6     63:32     ``clutter_seed``      Seed of the clutter generators
6     64        ``doppler_enable``    Intra-pulse Doppler on (5.4)
6     65        ``cw_mode``           Continuous-wave scene, see below
6     66        ``update_internal``   Continuous-wave updates every ``pri`` clocks without a trigger
6     76:72     ``rate_bin_shift``    Rate bin of the grouper, 0 to 16 (5.4)
====  ========  ====================  ===================================================

Unlisted bits are reserved and must be zero. They are covered by the CRC but
not checked.

A scene with ``cw_mode`` at 1 is a continuous-wave scene. Its gate stays open
while updates are issued, each update plays one coefficient set and the sets
change without a gap. ``pri`` is then the update interval and ``cpi_len`` the
number of updates per CPI. With ``update_internal`` at 0 each update is started
by a trigger as a pulse is, and with it at 1 the block starts an update every
``pri`` clocks and ignores the trigger input. ``update_internal`` is ignored
when ``cw_mode`` is 0, and a scene with ``cw_mode`` at 0 plays exactly as in
release 1.1 whatever bit 66 holds. ``gate_width`` and ``arm_window`` are not
used in a continuous-wave scene but are still range-checked.

4.3 Target record
-----------------

A target record is two beats, read by the scene path as one 256-bit word
(``target_rec_t``). Targets at index ``targets`` and above are ignored.

========  ====================  =================================================
Bits      Field                 Meaning
========  ====================  =================================================
39:0      ``x``                 Position x, signed 2^-20 m
79:40     ``y``                 Position y, signed 2^-20 m
103:80    ``vx``                Velocity x, signed 2^-40 m per clock
127:104   ``vy``                Velocity y, signed 2^-40 m per clock
135:128   ``priority_level``    Larger is processed first, ties in index order
138:136   ``scatterers``        0 to 4
139       ``swerling``          Swerling-I fluctuation on
159:144   ``rcs_amp``           Target amplitude factor, unsigned 2^-16
========  ====================  =================================================

4.4 Scatterer and path records
------------------------------

A scatterer record is one beat (``scat_tab_t``). Scatterers at index
``scatterers`` and above of their target are ignored.

========  ====================  =================================================
Bits      Field                 Meaning
========  ====================  =================================================
23:0      ``offset_x``          Offset from the target, signed 2^-20 m
47:24     ``offset_y``          Offset from the target, signed 2^-20 m
63:48     ``rcs_amp``           Square root of the scatterer's RCS, unsigned 2^-16
67:64     ``paths``             0 to 8
========  ====================  =================================================

A path record is 64 bits (``path_rec_t``) with ``extra_length`` in bits 31:0,
unsigned 2^-20 m. Path p of a scatterer is attenuated by ``path_ratio`` to the
power p, and path 0 is normally the direct path with an extra length of zero.

4.5 Checks
----------

A descriptor is fetched into the inactive bank, checked, and either becomes
pending or is rejected with a reason. A rejected descriptor changes nothing
else. When several checks fail the first in this table is reported.

==========  =======================================================================
Reason      Rejected when
==========  =======================================================================
BUSY (7)    A doorbell arrives while a fetch runs, a scene is pending, or the old bank is still in use
BUS (6)     The address is not 16-byte aligned, or a read returns SLVERR or DECERR
CRC (1)     The CRC beat does not match
RANGE (5)   ``magic`` differs, any field is outside the range in 4.2 to 4.4 (``rate_bin_shift`` above 16 included), or a continuous-wave rule below fails
BUDGET (2)  256 + max(scatterers, ceil(contributions / 2)) > PRI_min
WINDOW (3)  Pulsed scene only: gate_delay + arm_window + gate_width + 2,048 + G > PRI_min
MODE (8)    With a scene A active: ``cw_mode``\ (new) differs from ``cw_mode``\ (A)
STEP (4)    With a scene A active, pulsed: PRI_min(new) + gate_delay(new) + D(new) < gate_delay(A) + arm_window(A) + gate_width(A) + 2,048 + G + D(A), or PRI_min(new) + gate_delay(new) < gate_delay(A) + arm_window(A) + gate_width(A)
STEP (4)    With a scene A active, continuous-wave: D(new) differs from D(A), or PRI_min(new) + gate_delay(new) < gate_delay(A) + G
==========  =======================================================================

The following table gives the continuous-wave rules of RANGE, which apply only
to a descriptor with ``cw_mode`` at 1.

=====================================  ===============================================================
Rule                                   Rejected when
=====================================  ===============================================================
Clutter                                ``CTRL.CLUTTER_ENABLE`` is 1 in the clock in which the result is written
Notice                                 ``update_internal`` is 0 and gate_delay + D < ``CW_NOTICE_MIN_CLOCKS``
Gate delay                             gate_delay + G > PRI_min
=====================================  ===============================================================

``CW_NOTICE_MIN_CLOCKS`` (27 clocks, ``prt_pkg``) is the shortest notice of a switch that
the prefetch of the tap bank can serve. With the internal source the notice is
always long enough, and the rule does not apply. The gate delay rule takes the
place of WINDOW, so that no more updates are in flight than in pulsed mode,
and the second term of the continuous-wave STEP keeps the first update of the
new scene after the last of the active one at the ingress. STEP lets a
continuous-wave scene change ``gate_delay``, which moves the instant that its
positions refer to (section 5.5). A swap that brings the first switch of the new scene
closer to the last switch of the active one than the delay steps of the
active scene allow for holds the steps in the way, and every tap plays on
up to the switch (Tap Bank specification, section 13.3.1).

PRI_min is ``pri − early`` of the scene in question, and G is 64 clocks (``GUARD_CLOCKS``). BUDGET and WINDOW use the new descriptor's own fields. STEP
compares the last pulse of the active scene with the first pulse of the new
one, which follows it by the new scene's PRI_min because the flywheel takes
the new PRI from the first pulse of the new scene. Its second term keeps the
two gates apart at the ingress. MODE and STEP
are skipped when the new scene becomes active at once, so a scene of the
other mode is accepted only after a disable has drained the block or before
the first scene. A continuous-wave run keeps one D from its first scene to
the drain, because a jump of the coarse read point would misplace every echo
in the window. D changes through a disable and a new enable. BUSY leaves a running
fetch untouched; its result replaces the BUSY result when it finishes. Within
the ranges of 4.2 the BUDGET rule cannot fail (at most 1,280 clocks against a
PRI_min of at least 3,456), and it is kept as a check all the same.

4.6 Activation
--------------

A validated scene becomes active at once when no scene is active, or when the
block is disabled and idle. Otherwise it is pending and becomes active at the
pulse strobe that starts the set of the first pulse of the next CPI. The old
bank stays in use until the first receive window of the new scene has reached
the output, or until the block is idle, and ``STATUS.BANK_FREE`` shows when it
may be loaded again.

The same rule holds in a continuous-wave run. The old bank is released in the
clock of ``o_pulse_marker`` of the new scene's first update, when its first
release has passed every unit of the sample path, and ``BANK_FREE`` rises in
the next clock. Until then the last update of the old scene is still playing.

A scene that is pending when ``ENABLE`` is cleared stays pending through the
drain and while the block is disabled. It becomes active when the next enable
starts the set of the first pulse (5.2), and until then a doorbell is refused
with BUSY.

5 Timing
========

5.1 Pulse reference
-------------------

The reference clock of a triggered pulse is the first clock edge at which
``i_trigger`` is sampled high, counting only triggers that then stay high for
``GLITCH_LEN`` samples (a length of 0 counts as 1, and lengths above 8 count
as 8). The predicted reference of the next pulse is the last reference plus
``pri``. A trigger whose reference lies from ``pri − early`` to ``pri + late``
after the last reference is the pulse, and resynchronizes the prediction. A
shorter pulse is a glitch. When no trigger has come by the end of the window
the flywheel issues the pulse with its reference at the predicted clock, and
counts a missing trigger. A trigger whose reference lies Δ clocks after the
last reference, with Δ below ``pri − early``, is ignored. It is LATE when the
last pulse came from the flywheel, whose window it missed, and its info word
is then Δ − ``late`` of that pulse. Otherwise it is EARLY, with the info word
``pri − early`` − Δ. After ``MISSING_LIMIT``
consecutive missing triggers (0 means never) lock is lost: the CPI in
progress is marked broken, the block drains and flushes as for a disable, and
then re-arms on the next trigger by itself.

5.2 Enable
----------

When ``ENABLE`` is set with a scene active, the block computes the set of the
first pulse, a CPI-first pulse, and accepts the first trigger only when that
set is ready, no pulse is in flight and the window memory holds only zeros.
Triggers before that are ignored and not logged. When ``ENABLE`` is cleared no
further pulse is issued, pulses in flight finish, and then every queued set,
tag and shadow coefficient is flushed.

A pulse is in flight until the last group of its receive window has left the
output, whatever the samples hold. Let m be the output clock of
``o_pulse_marker`` of the last pulse issued, w its scene's max(``gate_width``,
1), and n_d the clock in which the drain begins (5.5). After a disable of a
pulsed run, ``STATUS.IDLE`` reads 0 before clock n_idle and 1 from it on,
where

  n_idle = max(m + w + 2,050, n_d + 6)

The group of output clock m + w + 2,046 in M, or m + w + 2,047 in W, carries
the echo of the last gated group at the largest delay, and is the last of the
window. In trigger mode m + w + 2,050 is c + D + 2,122, with c = n_ref +
``gate_delay`` + w the first input clock after the gate (5.3). In envelope mode m is the clock of the
gate's opening, or of the last armed group when the gate never opened, and
the formula holds also for a gate that closes before w groups. With no pulse
issued since the enable, the drain also waits for the set of the first
pulse to be finished, so n_idle can then be later than n_d + 6. A scene of
either mode can be loaded from n_idle on.

After a loss of lock the drain ends in the same clock n_idle, with n_d the
clock in which lock is lost (5.5), and ``STATUS.IDLE`` stays 0. The block
then primes its next run as after an enable that takes effect in clock
n_idle − 2. A trigger decided in clock n_idle − 1 or later starts the next
run once the set of its first pulse is ready, and one decided earlier is
ignored and not logged. Both rules hold for a continuous-wave run with its
own n_idle (5.5).

Pulse and CPI numbers are 16 bits and wrap. The first pulse after reset is
pulse 0 of CPI 0, also when the block was enabled and disabled again before
it. The first pulse after a disable and a new enable, or after a loss of lock,
is CPI-first. Its pulse number is one above that of the last pulse issued, and
its CPI number is one above that pulse's CPI number, whether that CPI was
complete or broken.

5.3 Echo timing
---------------

Let n_ref be the input clock of a pulse's reference. In trigger mode the gate
holds input clocks n_ref + ``gate_delay`` to n_ref + ``gate_delay`` +
``gate_width`` − 1. In envelope mode the gate is armed over the same first
clock for max(``arm_window``, 1) clocks, opens on the first clock whose envelope
exceeds ``ENV_HIGH``, closes on the first clock below ``ENV_LOW`` after
``ENV_MIN_WIDTH`` clocks, and never exceeds ``gate_width`` clocks. Input
outside the gate is replaced by zero.

Let x be the gated input stream of a channel, indexed by sample, and S the
samples per clock (4 in W, 1 in M). A contribution of complex amplitude a with
total delay N_d samples (2R·Fs/c) is produced as

  y[m] += W0 · x[m − S·Λ − S·D − d] + W1 · x[m − S·Λ − S·D − d − 1]

with N_d − S·Λ = S·D + d + f, W0 = (1 − f)·a and W1 = f·a, where Λ is
``LATENCY_CLOCKS`` and D is the scene's ``coarse_delay``. A contribution with
N_d − S·Λ − S·D outside 0 to 8,190 samples (W) or 0 to 2,046 (M) is dropped
and counted. ``o_pulse_marker`` is high with output clock g0 + Λ + D, where
g0 is the first gated input clock (n_ref + ``gate_delay`` in trigger mode).
This is the group that carries the echo of the first gated group at d = 0.
When an envelope gate never opens, the marker is high with output clock
a + Λ + D, where a is the last armed input clock, n_ref + ``gate_delay`` +
max(``arm_window``, 1) − 1.

5.4 Intra-pulse Doppler
-----------------------

With ``doppler_enable`` at 0 every contribution is held still for the whole
receive window, as in 5.3. With it at 1 each contribution moves within the
pulse at the range rate that its positions and velocities give at the pulse.
Let m be the transmit sample of the pulse, counted from the first sample of
the gate (m = 0). The integer delay d and the fraction f of 5.3 are taken at
m = 0, and the fraction and phase then follow the transmit sample, so that
W0 and W1 of 5.3 become

  W0(m) = (1 − f − α·m) · a · e^(−j2πβ·m),  W1(m) = (f + α·m) · a · e^(−j2πβ·m)

where a, α and β are those of the pulse, a with the carrier phase of its
first sample, α the delay rate in samples per sample and β the phase rate in
turns per sample (Amplitude unit specification, section 4.10). Positions
still advance by exactly one PRI of motion per pulse, so the phase slope
within a pulse and the phase step between pulses come from the same motion.

A fraction that drifts past 0 or 1 is followed by steps of the tap delay.
Step instants lie on the axis u = m + d at u = i·U_s, i = 1, 2, and so on,
with U_s = 16,384 samples (``STEP_SAMPLES``). Instant i falls on the output
group i·U_s/S − e after the group that carries ``o_pulse_marker``, with e
the trigger offset of a continuous-wave update (5.5) and 0 in pulsed mode.
A contribution whose fraction first reaches 1 (α > 0) or 0 (α < 0) at
transmit sample m_c < S·N, with N the ``gate_width`` in pulsed mode and the
``pri`` in continuous-wave mode, has the crossing index c, the instant
nearest m_c + d. A contribution of index 0 starts keyed at d + 1 (α > 0) or
d − 1 (α < 0) with its fraction moved by one, so that its weights lie just
outside [0, 1]. A contribution that does not cross within S·N samples, or has
α = 0, has no crossing index. The window check of 5.3 applies to the delay
at m = 0 and to the key delay.

At the instant of its crossing index a tap steps its delay by one sample, up
for α > 0 and down for α < 0, and re-expresses its coefficients on the new
sample pair, and afterwards it steps at the instant nearest each further
sample of drift at the rate of its first contribution. Where that drift
exceeds one sample between instants the tap steps by several samples at
once. A tap whose step would take its delay outside 0 to 8,190 samples (W)
or 0 to 2,046 (M) is turned off at that instant instead and plays zero
until the next set takes over. Its contributions are counted in the status record's
``dropped`` and in the ``DROPPED`` counter (3.6, 3.8). No step is made at an
instant that lies ``gate_width`` + 2,048 or more clocks after the marker
group in pulsed mode, or ``pri`` − E − 64 or more clocks after it in
continuous-wave mode, with E the ``early`` field for the trigger source and
0 for the internal source, because the next set takes over there. The
accuracy of the steps is given in the Numbers specification, section 5.4,
and their clocks in the Tap Bank specification, section 12.

The block evaluates this per delay group rather than per contribution.
Contributions share a tap when their integer delays, crossing indices and
step directions are equal and their phase rates fall into one rate bin of
width 2^``rate_bin_shift`` LSB of β.
Within a group the delay rate is applied exactly and the phase offsets from
the bin's lower edge to first order. Each tap's coefficients are updated
every 4 clocks from values at the middle of that time, as given in the Tap
Bank specification, section 11. A ``rate_bin_shift`` of 0 makes the
rotation exact apart from rounding and the 4-clock update, and larger bins
trade a second-order error, bounded in the Numbers specification, section
5.3, for fewer taps. The largest shift recommended is 14 in W and 16 in M
for gates of up to 2,048 clocks, and one less for every doubling of a longer
gate.

A rotated coefficient that saturates is counted in the status record's
``coef_saturations``, and each pulse with at least one such saturation
counts once in the ``COEF_SAT`` counter, beside the grouper's saturations of
the set.

With ``doppler_enable`` at 0, or with every velocity zero, the output is
bit-identical to that of release 1.0.

5.5 Continuous-wave mode
------------------------

With ``cw_mode`` at 1 the scene is played as a continuous echo of the
input. Updates take the place of pulses. Each update has a reference clock,
a pulse number, a CPI number and a coefficient set of its own, a CPI is
``cpi_len`` updates, and the output carries the pulse and CPI markers as in
pulsed mode. With ``cw_mode`` at 0 the block behaves as in sections 5.1 to
5.4, bit for bit.

With ``update_internal`` at 0, updates come from ``TRIGGER`` exactly as the
pulses of section 5.1, with the same glitch filter, accept window, flywheel,
missing count and loss of lock. With ``update_internal`` at 1 the block
issues an update every ``pri`` clocks, ignores ``TRIGGER`` and logs and
counts no trigger fault.

Each update decided on an accepted trigger carries the trigger's offset e,
its reference less the predicted reference (the last reference plus
``pri``). A trigger before the predicted reference has a negative offset. The offset is zero for
the first update after an enable, for a flywheel update and for the
internal source. The set of an update is computed for its predicted
reference, so the taps start its local time at S·e, and the set computed
at its strobe for the next update advances every position by the velocity
times ``pri`` + e instead of ``pri`` (Geometry unit specification, section
4.2). Every set then stays referenced to the predicted reference of its own
update, and the echo is continuous across every switch, whatever the offsets
of the triggers.

The enable works as in section 5.2, except that the first update does not
wait for the window memory to hold only zeros. With the internal source the
first update's reference is ``NOTICE_LEAD_CLOCKS`` + 1 (145) clocks after
the first clock in which the block is ready for it.

The gate opens at input clock n_ref + ``gate_delay`` of the first update and
then stays open, so every input clock is played. ``CTRL.GATE_ENVELOPE``,
``gate_width`` and ``arm_window`` are not used. The set of update k applies
from output clock n_ref,k + ``gate_delay`` + Λ + D, which carries
``o_pulse_marker``, and the echo formula of section 5.3 holds with x the
continuous input. D is the same for every update of a run.

The positions of an update's set are those at input clock n_pred +
``gate_delay``, with n_pred the update's predicted reference (its reference
when the offset is zero). This is transmit sample 0 of section 5.4, and the
first input clock that the update would play with a zero offset. The
positions and velocities of a CW descriptor therefore describe the scene at
that clock of its first update, and every later update advances them by one
step (Geometry unit specification, section 4.2). A new scene continues the
motion of the active scene A when its positions are those of A's bodies at
input clock n_pred + ``gate_delay``\ (new) of its first update. A scene that
changes ``gate_delay`` moves that clock by the difference, so positions
advanced by the PRIs alone make the emulated motion step by the velocity
times gate_delay(new) − gate_delay(A) at the swap.

A run ends when ``ENABLE`` is cleared or lock is lost, and the block then
drains. Let n_d be the clock in which the drain begins. After a disable,
n_d is the first clock in which ``bvalid`` of the write that clears
``ENABLE`` is high, the clock from which the write has taken effect (3.1).
For a write whose later AW or W handshake is in clock n this is n + 2, when
no earlier write response is still waiting. After a loss of lock, n_d is the
clock in which the missing trigger that loses lock is decided, its predicted
reference plus ``late`` + 10.

An update is issued only when it is decided before n_d. An accepted trigger
is decided 10 clocks after its reference, a flywheel update ``late`` + 10
clocks after its predicted reference, and an update of the internal source
145 clocks (``NOTICE_LEAD_CLOCKS`` + 1) before its reference. Let R be the
reference of the last update issued, and ``pri`` and ``gate_delay`` those of
that update's own scene. The gate is closed from input clock

  c = max(R + ``pri``, n_d) + ``gate_delay``

on, and the group of clock c − 1 is the last one played. A disable with n_d
at or before R + ``pri`` thus closes the gate one PRI after the last
update's gate opened, and a later one ``gate_delay`` clocks after n_d. The
later case includes a disable after a swap to a pending scene whose first
update has not come yet, once the old scene's last update has outlasted its
own PRI, as when a trigger-sourced scene waits for its first window. R,
``pri`` and ``gate_delay`` are then still those of the old scene's last
update, the set computed for the new scene's first update is flushed
unplayed, and a trigger in that window is ignored.

Input from clock c on is replaced by zero, so from output clock c + Λ + D on
only contributions with d > 0 still play, for d samples, the echo of the
input before c. The noise goes on. Loss of lock marks the CPI broken, as in
pulsed mode. A reset ends a run at once, with no drain.

The drain ends once the window of the last group played has left the
output, whatever the samples hold. After a disable, ``STATUS.IDLE`` reads 0
before clock n_idle and 1 from it on, where

  n_idle = c + D + 2,122

The group of output clock c + D + 2,118 in M, or c + D + 2,119 in W, carries
the echo of input clock c − 1 at the largest delay. ``arm_window`` plays no part. A run drained
before its first update ends as a pulsed run with no pulse issued (5.2). A scene of either
mode can be loaded from n_idle on when no scene is pending. After a loss of lock the drain ends in
the same clock, and the block, still enabled, primes its next run as given
in section 5.2. ``STATUS.IDLE`` then rises only when ``ENABLE`` is cleared.

5.6 DC estimate
---------------

The DC tracker of ``CTRL.DC_ENABLE`` and ``DC_CFG`` learns the input offset
only from groups outside a gate and subtracts its estimate from every group
(Ingress unit specification, section 5). The values of the two registers in
a clock are those written by the last write that has taken effect by then,
that is, from the first clock of its ``bvalid`` on (3.1). In a pulsed scene,
and outside the gate of a continuous-wave run, the group of input clock m
updates the estimate with the values of clock m + 28, and the estimate
subtracted from it is formed with the values of clock m + 26. A write
during a pulsed scene works this way, as in release 1.1.

Within a continuous-wave run the estimate is held, and a write neither
scales nor clears it. Let g0 be the input clock at which the run's gate
opens and c the one from which it is closed (5.5). The groups of input
clocks g0 and g0 + 1 are corrected as in a pulsed scene. Every group from
input clock g0 + 2 to c + 2 has the same estimate subtracted: the one formed
from the groups before g0 with the values of clock g0 + 28, or zero when
``DC_ENABLE`` is 0 in that clock. The tracker is neither updated nor
cleared in clocks g0 + 28 to c + 27. Values that are new in a clock from
g0 + 29 to c + 27 therefore take effect when the run ends, in clock c + 28.
In that clock the group of input clock c, the first after the gate, updates
the estimate with them, or clears it when ``DC_ENABLE`` is 0, and from input
clock c + 3 on every group is corrected as in a pulsed scene. A
``DC_ENABLE`` set during a run that had it at 0 in clock g0 + 27 thus starts
tracking from zero with the group of input clock c.
