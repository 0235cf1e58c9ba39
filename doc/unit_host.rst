.. ============================================================================
.. unit_host.rst : host interface unit specification
.. ============================================================================

=================================
Potto-RTS Host Unit Specification
=================================

1 Design
========

``prt_host`` is the register periphery of the block and the owner of the
scene tables. It contains the AXI4-Lite subordinate with the register file,
counters, interrupt and status record, the AXI4 read manager that fetches
scene descriptors, a CRC-32 and range checker that runs on the fetched beats,
the priority order builder, two banks of scene tables and the error log. The
register map, descriptor layout and reason codes are those of the Interface
specification, sections 3 and 4. This document adds the cycle behaviour and
every rule that a transaction-level model of the unit needs.

The unit is split into the following submodules.

=======================  ======================================================
Module                   Contents
=======================  ======================================================
``prt_host``             Doorbell, scene activation and bank ownership
``prt_axil_regs``        AXI4-Lite handshakes, register file, interrupt
``prt_host_counters``    Nineteen 32-bit saturating counters
``prt_desc_fetch``       AXI4 read manager and beat numbering
``prt_crc32``            CRC-32 over one 128-bit beat per clock
``prt_desc_check``       Header, range and scene rule checks
``prt_scene_tables``     Scene parameters and table RAMs of both banks
``prt_target_order``     Priority order of the targets, one target per clock
``prt_log``              64-entry error log with four pushes per clock
=======================  ======================================================

2 Ports
=======

The ports are those connected in ``prt_top``. The following table lists the
ports beside the AXI4-Lite and AXI4 channels, whose signals follow the AXI
specification.

=======================  =====  =================  ===============================================
Port                     Dir    Type               Meaning
=======================  =====  =================  ===============================================
``o_irq``                out    1                  Interrupt, level
``o_ctrl``               out    ``ctrl_t``         Register values, see 3.2
``o_scene``              out    ``scene_t[2]``     Scene parameters of each bank
``o_scene_valid``        out    1                  A scene is active
``o_scene_bank``         out    1                  Bank of the active scene
``o_scene_pending``      out    1                  A validated scene waits for a swap
``o_scene_activated``    out    1                  One clock, a scene became active at once
``i_scene_swap``         in     1                  One clock, make the pending scene active
``i_timing_idle``        in     1                  Timing is disabled and nothing is in flight
``i_out_marker``         in     ``marker_t``       Marker of the first output group of a pulse
``i_order_rd_*``         --     --                 Order table read, 1 clock latency
``i_target_rd_*``        --     --                 Target table read, 1 clock latency
``i_scat_rd_*``          --     --                 Scatterer table read, 1 clock latency
``i_path_rd_*``          --     --                 Path table read, 1 clock latency
``i_antenna_rd_*``       --     --                 Antenna table read, 1 clock latency
``i_clutter_rd_*``       --     --                 Clutter profile read, 1 clock latency
``i_log``                in     ``log_evt_t[4]``   Log entries of timing, ingress and taps
``i_count``              in     ``count_evt_t``    Counter strobes, one clock each
``i_record_valid``       in     1                  New status record
``i_record``             in     ``status_rec_t``   Status record
=======================  =====  =================  ===============================================

The clutter profile read has an enable, a bank and a 7-bit word address w
(``i_clutter_rd_en``, ``i_clutter_rd_bank``, ``i_clutter_rd_addr``) and
returns the 128-bit beat on ``o_clutter_rd_data``, with entry 8w + e in bits
16e + 15 to 16e. The three inputs read as zero when left unconnected.

Entry 3 of ``i_log`` (host) is not used. The host's own entries are made
inside the unit.

3 Registers
===========

3.1 AXI4-Lite timing
--------------------

The following table gives the timing of each channel.

===============  =====================================================================
Channel          Behaviour
===============  =====================================================================
AW               ``awready`` is high when ``i_rst_n`` is high and no write address is held
W                ``wready`` is high when ``i_rst_n`` is high and no write data is held
Write            Takes effect at the edge after the later of the AW and W handshakes, or later while a response waits, and ``bvalid`` rises at that edge
B                ``bvalid`` stays high until ``bready``
AR               ``arready`` is high when ``i_rst_n`` is high and ``rvalid`` is low
R                ``rvalid`` rises at the edge of the AR handshake, with data taken from the state before that edge
===============  =====================================================================

Because the ready signals are gated by ``i_rst_n`` only, a transfer is
accepted in the first clock after reset. Address bits 1:0 are ignored. An
address that is not in the register map answers SLVERR, and a read of it
returns zero. A write to a read-only register is ignored and answers OKAY.

3.2 Register behaviour
----------------------

RW registers store each byte whose ``wstrb`` bit is set, and bits without a
field read as zero. The following table gives the rules that are not plain
storage.

====================  ===========================================================================
Register              Rule
====================  ===========================================================================
``VERSION``           ``VERSION_VALUE`` of ``prt_pkg``, with bit 31 set in build M (0x03010200 and 0x83010200 in version 1.2)
``STATUS``            See 3.3
``DOORBELL``          A write with ``wstrb[0]`` and ``wdata[0]`` set rings the doorbell, reads return 0
``DESC_RESULT``       Bits 3:0 reason of the last doorbell, bit 8 done, bit 9 fetching
``SCENE_ACTIVE``      ``scene_id`` of the active bank, 0 until a scene is active
``SCENE_PENDING``     ``scene_id`` of the pending scene, 0 when nothing is pending
``IRQ_STATUS``        Bits set by events, a write clears the bits written as 1 in byte 0
``COUNTER[i]``        A write of any value and strobes clears the counter, reads have no effect
``RECORD[0]``         Returns word 0 of the last record and copies the whole record to a snapshot
``RECORD[1..7]``      Return words 1 to 7 of the snapshot
``LOG_STATUS``        Entries held, 0 to 64
``LOG_DATA_LO``       Info word of the oldest entry, 0 when empty
``LOG_DATA_HI``       Pulse, code and bit 31 set for the oldest entry, 0 when empty, a read removes it
====================  ===========================================================================

``o_ctrl`` carries the stored fields, except that ``clutter_enable`` is driven
as 0 in every clock in which ``o_scene_valid`` is high and the scene of
``o_scene_bank`` has ``cw_mode`` set. The register itself reads back as
written. ``VERSION`` bit 25 (``VERSION_CAP_CW``) comes only from
``VERSION_VALUE``, so the unit has no logic of its own for it.

A read accepted at or before the edge at which a write takes effect returns
the value before the write. An event and a clear of the same ``IRQ_STATUS``
bit in one clock leave the bit set. An event and a clear of the same counter
in one clock leave it zero. A new record in the clock of a
``RECORD[0]`` read is stored after the read, so the snapshot holds the old
record.

3.3 STATUS
----------

The following table gives how each ``STATUS`` bit is formed inside the unit.

=====  ===============  ==========================================================
Bit    Field            Source
=====  ===============  ==========================================================
0      ``RUNNING``      ``CTRL.ENABLE`` and not ``i_timing_idle``
1      ``SCENE_VALID``  ``o_scene_valid``
2      ``PENDING``      ``o_scene_pending``
3      ``FETCHING``     Doorbell accepted and result not yet written
4      ``BANK``         ``o_scene_bank``
5      ``IDLE``         ``i_timing_idle``
6      ``LOCK_LOST``    Set by the ``LOCK_LOST`` counter strobe, cleared by the ``PULSES`` strobe
7      ``BANK_FREE``    Not fetching, nothing pending and the old bank released
=====  ===============  ==========================================================

``LOCK_LOST`` is set when both strobes come in one clock. It resets to zero.

3.4 Counters and interrupt
--------------------------

A counter adds its events at each edge and saturates at 0xFFFFFFFF. Its
strobe is bit i of ``i_count`` ORed with the unit's own events in the
following table. ``LOG_OVERFLOW`` adds the number of entries dropped in the
clock (0 to 4) and one more when its ``i_count`` bit is set.

=====================  ============================================
Counter                Unit's own event
=====================  ============================================
``DESC_ACCEPTED``      A descriptor is accepted
``DESC_REJECTED``      A doorbell or descriptor is rejected
``LOG_OVERFLOW``       Log entries dropped because the log was full
``CPIS``               ``i_record_valid``
=====================  ============================================

``o_irq`` is the OR of ``IRQ_STATUS`` AND ``IRQ_ENABLE`` formed from the
registers without a further stage. The following table gives the set
condition of each interrupt bit in the clock of the event.

=====================  ===================================================================
Bit                    Set in the clock when
=====================  ===================================================================
``DESC_DONE``          The result OK is written to ``DESC_RESULT``
``DESC_REJECT``        A reason other than OK is written to ``DESC_RESULT``
``RECORD``             ``i_record_valid`` is high
``LOG``                The log holds no entry and at least one entry is pushed
``LOCK_LOST``          ``i_count[CNT_LOCK_LOST]`` is high
``LOG_OVERFLOW``       At least one entry is dropped
=====================  ===================================================================

4 Descriptor fetch
==================

4.1 Doorbell
------------

A doorbell is handled at the edge where its write takes effect, and the
first read address of an accepted doorbell is valid from the second edge
after it. It is refused
with BUSY when a fetch is running, a scene is pending, or the old bank has not
been released (6.2). Otherwise it is refused with BUS when bits 3:0 of
``DESC_ADDR_LO`` are not zero. Otherwise the fetch starts at the address
``{DESC_ADDR_HI[7:0], DESC_ADDR_LO}``, which is copied at the doorbell, and
``DESC_RESULT`` becomes fetching with reason 0 and done clear. A refusal
writes ``DESC_RESULT`` with done set and the reason, and leaves the fetching
bit as it was. A running fetch carries on and writes its own result when it
finishes. The fetch always loads the bank that is not active.

The result of a fetch is written at the 72nd edge after the edge that
accepts its last beat, together with the activation decision of 6.1. When a
doorbell write takes effect at that edge, the result is written one edge
later, so the host never makes two log entries in one clock. A BUS result
after an error response is written at the third edge after the edge that
accepts the last beat of the last outstanding burst, or later when an address
handshake was still in progress at the error.

4.2 Read bursts
---------------

The 1,577 beats are read in address order with INCR bursts. A burst starts
at the next unread beat and has length min(16, beats left, beats to the next
4 KB boundary). The following table gives the fixed read address fields.

===========  ==============  ===========================================
Field        Value           Note
===========  ==============  ===========================================
``arid``     0               One ID, so data returns in order
``arsize``   4               16 bytes a beat
``arburst``  1               INCR
``arcache``  4'b0011         Modifiable, bufferable
``arprot``   0               Unprivileged, secure, data
===========  ==============  ===========================================

At most 8 bursts are outstanding. An address is issued at most every third
clock, which is enough for one beat per clock on 16-beat bursts.
``rready`` is high from the doorbell until the last beat of the last
outstanding burst. Beats are numbered from 0 in arrival order.

A beat with ``rresp`` of SLVERR or DECERR stops the issue of new bursts. The
fetch waits for the last beat of every outstanding burst and then finishes
with BUS. No checks run and the order table is not built.

4.3 CRC
-------

The CRC is the reflected CRC-32 of IEEE 802.3 with polynomial 0xEDB88320,
initial value 0xFFFFFFFF and final inversion, as zlib's ``crc32``. Beat bits
are taken from bit 0 to bit 127, which is byte order and least significant
bit first within each byte. The register advances one beat per clock over
beats 0 to 1,575, and the inverted result is compared with bits 31:0 of beat
1,576. The next-state function is a 32 by 160 XOR matrix computed at
elaboration from the bit-serial definition.

5 Checks
========

5.1 Order of checks
-------------------

After the last beat the checks of the Interface specification, section 4.5,
are evaluated and the first failing reason in the order BUS, CRC, RANGE,
BUDGET, WINDOW, MODE, STEP is written. The following table gives the exact
conditions, with all sums formed without wrap. PRI_min is ``pri`` minus
``early``, G is ``GUARD_CLOCKS`` (64), and CW stands for
``cw_mode`` of the new scene.

==========  ==============================================================================================
Reason      Rejected when
==========  ==============================================================================================
CRC         Inverted CRC register differs from beat 1,576 bits 31:0
RANGE       Any condition of 5.2
BUDGET      ``UPDATE_OVERHEAD_CLOCKS`` + max(S, ceil(C / 2)) + ``early`` > ``pri``
WINDOW      CW is 0 and ``gate_delay`` + ``arm_window`` + ``gate_width`` + 2,048 + G + ``early`` > ``pri``
MODE        CW differs from ``cw_mode``\ (A)
STEP        CW is 0 and ``pri``\ (new) + ``gate_delay``\ (new) + D(new) < ``gate_delay``\ (A) + ``arm_window``\ (A) + ``gate_width``\ (A) + 2,048 + G + D(A) + ``early``\ (new), or ``pri``\ (new) + ``gate_delay``\ (new) < ``gate_delay``\ (A) + ``arm_window``\ (A) + ``gate_width``\ (A) + ``early``\ (new)
STEP        CW is 1 and D(new) differs from D(A), or ``pri``\ (new) + ``gate_delay``\ (new) < ``gate_delay``\ (A) + G + ``early``\ (new)
==========  ==============================================================================================

S is the number of used scatterers and C the number of contributions. Target
t is used when t < ``targets``. Scatterer s of target t is used when the
target is used and s < ``scatterers`` of that target. C is the sum of
``paths`` over the used scatterers. A is the active scene, and MODE and STEP are
evaluated only when a scene is active and the new scene is not activated at
once (6.1). When STEP is reached the two scenes have the same mode, so the
rule of that mode applies.

5.2 Range conditions
--------------------

The following table lists every RANGE condition. Fields not listed are not
checked.

=====================  ===========================================
Field                  Accepted values
=====================  ===========================================
``magic``              0x31545250
``targets``            0 to 64
``pri``                3,840 to 38,400
``cpi_len``            1 to 1,024
``early``              0 to 384
``late``               0 to 16
``coarse_delay``       0 to 16,384
``gate_width``         At least 1
``agc_init_shift``     0 to 40
``rate_bin_shift``     0 to 16
``scatterers``         0 to 4, on used targets only
``paths``              0 to 8, on used scatterers only
=====================  ===========================================

A scene with ``cw_mode`` at 1 is also rejected with RANGE in the three cases of
the following table. ``ctrl.clutter_enable`` is the stored register bit in the
clock in which the result is written, not the masked value on ``o_ctrl``.

================================================================  ====================================================
Condition                                                         Reason for the rule
================================================================  ====================================================
``ctrl.clutter_enable`` is 1                                      Clutter has no receive window to play in
``update_internal`` is 0 and gate_delay + D < CW_NOTICE_MIN       A trigger-sourced update gives too little notice
gate_delay + G + ``early`` > ``pri``                              No more updates in flight than in pulsed mode
================================================================  ====================================================

CW_NOTICE_MIN is the package constant ``CW_NOTICE_MIN_CLOCKS``, the shortest
notice of a switch that the prefetch of the tap bank can serve.

6 Scene banks
=============

6.1 Activation
--------------

The result of a fetch that passes every check is written in the same clock as
the activation decision. The scene is activated at once when no scene is
valid, or when ``i_timing_idle`` is high and ``CTRL.ENABLE`` is clear in that
clock. Then ``o_scene_bank`` takes the loaded bank, ``o_scene_valid`` rises
and ``o_scene_activated`` is high for one clock, all from the next edge.
Otherwise ``o_scene_pending`` rises, and at the next ``i_scene_swap`` the
active bank changes and pending falls. A swap strobe with nothing pending is
ignored. ``o_scene_valid`` stays high until reset.

6.2 Bank release
----------------

After a swap the old bank stays in use until ``i_out_marker.valid`` comes
with ``info.bank`` equal to the new active bank, or until ``i_timing_idle``
is high. An immediate activation never holds the old bank. While the old bank
is held, a doorbell is refused with BUSY.

The rule is the same in a continuous-wave run. There the marker of the new
scene's first update leaves the output exactly when the last update of the old
scene stops playing, so the bank is released as soon as no unit of the sample
path reads it.

6.3 Tables
----------

Each bank has its own RAMs, so the host writes the inactive bank while the
scene path reads the active one. The following table gives the storage of
one bank and the beats that fill it.

===============  ============  ======================================  ===================================
Table            Words         Beats                                   Read port word
===============  ============  ======================================  ===================================
Scene header     ``scene_t``   0 to 6                                  ``o_scene[bank]``
Target           64 x 256      8 + 2t (bits 127:0), 9 + 2t (255:128)   ``target_rec_t``, bits 271:256 zero
Scatterer        256 x 128     136 + j                                 Beat as ``scat_tab_t``
Path             1,024 x 128   392 + w                                 Beat, records 2w and 2w+1
Antenna          2 x 32 x 64   1,416 to 1,447                          {g[(a+1) mod 256], g[a]}
Clutter          128 x 128     1,448 to 1,575                          Beat, entries 8w to 8w + 7
Order            64 x 6        Built after the fetch                   Target at position i
===============  ============  ======================================  ===================================

The antenna entries are held as even and odd entries in two RAMs of four
entries a word, so that one read gives both entries of a pair. Every read
port returns the word of the named bank at the edge after the request, and
holds its last value when no read is requested. The scene header registers
are written as their beats arrive and reset to zero. The table RAMs are not
cleared at reset.

``scene_t.cw_mode`` is beat 6 bit 65. ``scene_t.update_internal`` is the AND of
beat 6 bits 66 and 65, so a pulsed scene always shows the trigger source to
the units.

6.4 Priority order
------------------

After the last beat the order builder ranks the targets, one target per
clock, from the priorities captured during the fetch. The rank of target t,
with t < ``targets``, is the number of targets u < ``targets`` with a higher
``priority_level``, or an equal one and u < t, and position rank of the
order table gets t. Positions at ``targets`` and above keep their old
contents. The order is complete before the result of 4.1 is written.

7 Error log
===========

The log is a FIFO of 64 entries of code, pulse and info. In each clock up to
four entries are pushed, in the order timing, ingress, taps and host, from
``i_log[0..2]`` with ``valid`` set and the host's own entry. When fewer
places are free than entries arrive, the first entries in that order are kept
and the rest are dropped and counted. A read of ``LOG_DATA_HI`` removes the
oldest entry at the edge after the AR handshake, and the place it frees is
available from the next clock.

The host adds one ``DESC_REJECT`` entry for each refused doorbell and each
rejected descriptor, with the reason code as info and the pulse number of the
last ``i_out_marker`` (0 after reset). It is pushed one clock after the
refusal or result is written.

8 Reset
=======

While ``i_rst_n`` is low the AXI4-Lite ready signals are low, no read address
is issued and ``rready`` is low. At reset the registers take the values of the
Interface specification, section 3.2, the counters, log and interrupt status
are cleared, no scene is valid or pending, bank 0 is the active bank, and the
scene header registers are zero. A fetch in progress is abandoned.

9 Verification
==============

The smoke test ``dv/unit/host/tb_host.cpp`` drives ``prt_host`` alone from a
C++ harness with an AXI4 memory model that has random address ready, random
data gaps and a latency of 12 to 19 clocks per burst. Expected values come
from the Interface specification and a table-driven CRC-32 written in the
harness. The following table lists what it covers.

===================================  =====================================================
Case                                 Checked
===================================  =====================================================
Reset                                Ready low in reset, reset values, a read and a write accepted in the first clock after reset
Register access                      Field masks, byte strobes, read-only and unmapped addresses
Good descriptor                      Burst rules, at least 4 bursts outstanding, activation at once, scene fields (intra-pulse Doppler on at bin shift 16, reserved bits beside it set), counters, interrupt
Table read-back                      Target, scatterer, path and antenna words (pairs at 0, 1, 100, 254 and 255), order table
Rejections                           CRC, RANGE for a scatterer count and for a rate bin shift of 17, BUS for a misaligned address and for SLVERR, each with its log entry
Running block                        BUSY during a fetch, pending scene, swap, bank release by the output marker
Scene rules                          WINDOW, STEP while running, STEP skipped on an activation at once
Error log                            Three sources in one clock, overflow count and interrupt, counter clear, drain
Reset in mid-fetch                   Reset values after it, and a reload into bank 1
Continuous-wave scenes               Fields, mode changes at once in both directions, MODE while running and WINDOW ahead of it, STEP on another D, a gate past the WINDOW limit, both clutter cases of RANGE, the clutter mask, bank release by the new marker
Notice rule                          Gate delay + D at ``CW_NOTICE_MIN_CLOCKS`` (27), and one below it, rejected with the trigger source and accepted with the internal source
===================================  =====================================================

The test list runs it as ``unit_host``. It was run under Verilator 5.052
and in the simulator through ``dv/run_tests.py`` (the runner of ``make
test``), with assertions on, and passed all 588 checks in both, the rejection
of a trigger-sourced scene one clock short of the notice included.
