.. ============================================================================
.. design.rst : units and the interfaces between them
.. ============================================================================

============================
Potto-RTS Design Description
============================

1 Structure
===========

The block is two machines that meet at a queue of coefficient sets. The scene
path (``prt_geom``, ``prt_amp``, ``prt_group``) runs once per pulse and turns
the active scene into one set of 32 delay slots. The sample path
(``prt_ingress``, ``prt_coarse``, ``prt_taps``, ``prt_agc``) runs every clock
and applies the set of each pulse to the gated converter input.
``prt_timing`` issues the pulses and ``prt_host`` holds registers, scene
tables and the log. ``prt_status`` collects the per-CPI record.

The following table lists the file lists.

=====================  ==============================================
File                   Contents
=====================  ==============================================
``rtl/prt_w.f``        Build W, top ``prt_top`` with ``BUILD = BUILD_W``
``rtl/prt_m.f``        Build M, the same sources with ``-GBUILD=1``
=====================  ==============================================

2 Unit interfaces
=================

Every interface below is registered at its source and has no backpressure
unless stated. Types are those of ``prt_pkg``.

2.1 Pulse commands
------------------

``prt_timing`` drives three pulse streams (``pulse_cmd_t``), each valid for
one clock.

=================  ==========================================================
Signal             Meaning
=================  ==========================================================
``o_compute_cmd``  Start the set for pulse ``info.pulse``. Issued at the pulse
                   strobe of the previous pulse, or when priming after an
                   enable. Read by ``prt_geom``, ``prt_amp`` and ``prt_group``.
``o_gate_cmd``     Pulse ``info.pulse`` has its reference at the group that
                   the ingress alignment delay outputs in this clock
                   (``ALIGN_CLOCKS`` after the reference clock at the pin).
``o_flush``        Drop every queued set, tag and shadow set. Issued only when
                   the sample path and the scene path are idle.
=================  ==========================================================

``info.bank`` names the scene bank of the pulse, and every unit takes that
pulse's scene parameters from ``i_scene[info.bank]``. ``o_scene_swap`` is a
one-clock strobe, in the clock of a compute command for a CPI-first pulse,
that makes the pending scene active in ``prt_host``. ``i_scene_activated``
from the host marks a scene that became active at once, so that the next
compute command carries ``scene_first``.

2.2 Ingress to coarse delay
---------------------------

``o_data`` carries one gated, DC-corrected group per clock, zero outside the
gate, ``o_gate`` is high for gated groups, and ``o_tag`` is valid with the
first gated group of a pulse. In envelope mode an armed gate that never opens
gives a tag with ``o_tag_empty`` high at the end of the arming window, and no
gated group.

2.3 Coarse delay to taps
------------------------

``o_data`` is the input delayed by ``LAT_COARSE`` + D clocks while a pulse is
being read, and zero otherwise. ``o_marker`` is valid with the first group of
the pulse (its gate start, or the release clock of an empty tag);
``set_present`` is left zero, and the taps fill it in. ``o_idle`` is high when
no tag is waiting and no pulse is being read.

2.4 Set queue to taps
---------------------

``prt_group`` owns the set queue (8 sets of 32 slots). ``o_setq_valid`` and
``o_setq_header`` show the oldest set. The taps read its slots with
``i_setq_rd_en`` and ``i_setq_rd_slot`` and get ``o_setq_rd_data`` one clock
later, then remove the set with a one-clock ``i_setq_pop``. ``prt_taps``
loads its shadow registers from the queue head ahead of time. When a marker
enters the tap bank, the shadow set is chosen for the pulse if its pulse
number equals the marker's; otherwise the pulse is played with an empty set
and ``SET_LATE`` is logged. The chosen set becomes active when the marker
reaches the tap read point. A queued set older than the next pulse to be
released is popped and logged as ``SET_STALE``. The match is made at the taps
rather than in the coarse delay, because the shadow registers, not the
queue, hold the set at release time.

Each pulse treats every sample from before its own first group as zero, and
the tree output is zero for the 14 groups before each marker. Both are
invisible at the ports while the scene rules hold, because the quiet gap
after every receive window is longer.

2.5 Scene path
--------------

``prt_geom`` sends one ``scat_rec_t`` per clock at most to ``prt_amp`` under
credit flow control: it starts with ``SCAT_CREDITS`` credits and regains one
for each clock with ``i_credit`` high. The last record of a set has ``last``
set; a set with no scatterer sends one record with ``valid`` low and ``last``
high. ``prt_amp`` sends two ``contrib_t`` per clock at most to ``prt_group``,
which always accepts them, and ``o_set_end`` one clock after the last. The
group writes the finished set to the queue and lowers ``o_busy``.

2.6 Scene tables
----------------

``prt_host`` serves the scene path's table reads with one clock of latency.
Each read names its bank, and the host never writes a bank that the scene
path can read, so the ports need no arbitration. The following table lists
the read ports.

=================  =========  ======================================================
Port               Width      Word
=================  =========  ======================================================
``order``          6          Target index at priority position i
``target``         256        ``target_rec_t`` of target t
``scat``           128        ``scat_tab_t`` of scatterer 4t+s
``path``           128        Path records 2w (bits 63:0) and 2w+1 (bits 127:64)
``antenna``        32         Entries a (bits 15:0) and a+1 mod 256 (bits 31:16)
=================  =========  ======================================================

3 Latency
=========

The latency from the converter input to the output at zero programmed delay
is ``LATENCY_CLOCKS`` (Λ), the sum of the unit budgets below. Each unit
meets its budget exactly, and ``prt_top`` checks the sum against the
80-clock limit at elaboration.

===============  ======  ======================================================
Unit             Clocks  From, to
===============  ======  ======================================================
``prt_ingress``  30      Converter pins to ``o_data``, including ``ALIGN_CLOCKS``
``prt_coarse``   6       ``i_data`` to ``o_data`` at D = 0
``prt_taps``     26      ``i_data`` to ``o_tree`` at d = 0
``prt_agc``      10      ``i_tree`` to the output pins
===============  ======  ======================================================
