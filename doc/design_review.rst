.. ============================================================================
.. design_review.rst : findings against the plan and their coverage
.. ============================================================================

==========================
Potto-RTS Design Review
==========================

1 Findings
==========

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and a second reading of the plan added five cases
(S1 to S5). Every finding below was taken into the design. The last column
names the test of the top-level or unit testbench that covers it. A test
name without a build suffix runs in both builds (``_w`` and ``_m``). Every
test named here is in the test list, and its results are given in the Test
plan, sections 3 and 8.

The following table gives the first review's findings.

====  ========  =================================================  ====================================================  ==========================
ID    Severity  Failing case                                       Fix                                                   Test
====  ========  =================================================  ====================================================  ==========================
R1    High      Scene swap at strobe 63 with D = 16,384 gives      Set header and marker carry bank and scene-first;     ``top_scene_change``,
                pulses 59 to 63 the new scene's gate and gain,     sample-side units read the pulse's own bank;          ``top_scene_change_clutter``
                and a doorbell may overwrite their bank            doorbell BUSY until the old bank has left the output
R2    High      No first scene after reset; a short-PRI scene      Activation at once with no active scene or a          ``top_first_scene``,
                passes WINDOW against the old scene's PRI          disabled idle block; BUDGET and WINDOW on the new     ``top_desc_rejects``,
                                                                   scene's own PRI, STEP alone against the active one    ``top_disable_new_scene``
R3    High      Taps and AGC switch at release while the last      Marker travels with the samples; taps and AGC         ``top_window_limit``,
                echoes of the previous pulse are still playing     switch when it reaches them; guard G in WINDOW and    ``top_gain_step``
                                                                   STEP
R4    High      8,192 words of 256 bits hold 16,384 groups, so     Storage for 16,384 groups plus pipeline plus two      ``coarse_d16383``,
                D = 16,383 and 16,384 read overwritten data                                                              ``top_coarse_d16384``
R5    High      R = 13,000 m wraps a 17-bit delay to a false       18 integer delay bits; ranges past the window are     ``top_group_corners``
                echo at 209 m                                      marked out of window before the delay is formed
R6    Medium    PRI of 4,740.48 clocks logs half the triggers      Accept window from early to late; flywheel fires at   ``top_jitter_quiet``,
                twice                                              its end with the gate at the predicted time           ``top_trigger_faults``
R7    Medium    Early window of 1,600 clocks puts nine sets in     Early window at most 384 clocks under RANGE; at most  ``top_shortest_pri``
                an 8-entry queue                                   seven sets in flight, asserted
R8    Medium    M independent clutter has no Gaussian source       Independent generators per channel and cell           ``top_clutter_correlation_m``
R9    Medium    Reset in mid-pulse, reload and trigger: a tap at   Written bit per window word cleared by reset; first   ``top_reset_mid_pulse``
                d = 6,000 reads words from before the reset        trigger after enable waits for a window of zeros
====  ========  =================================================  ====================================================  ==========================

The following table gives the cases of the second reading.

====  ========  =================================================  ====================================================  ==========================
ID    Severity  Failing case                                       Fix                                                   Test
====  ========  =================================================  ====================================================  ==========================
S1    High      A trigger 100 clocks after enable is released      The first trigger after enable is accepted only       ``top_early_after_enable``
                before the first set exists, so the scene's        when the first set is in the tap shadow registers
                flags are lost with the missing header
S2    High      A look-ahead set survives a disable and is used    Disable drains, then flushes set queue, tag FIFO      ``top_disable_new_scene``,
                for the first pulse of the next run                and shadow before the next first set is computed      ``top_scene_first_after_drain``
S3    Medium    After loss of lock a stopped flywheel locks to a   Loss of lock drains, flushes, primes a CPI-first set  ``top_lock_lost_rearm``,
                trigger 4 clocks after its last pulse              and re-arms by itself; the broken CPI is recorded     ``top_record_after_lock_loss``
S4    Medium    A tap going from d = 4,000 to d = 0 restarts its   Prefetch pointers restart at the window write point,  ``unit_taps_w`` (large_delay_to_zero)
                prefetch after the pulse's first word has gone     coefficients switch at the read point
S5    Medium    An envelope gate 300 clocks late shortens the      Arming window is a descriptor field and is added to   ``top_envelope_late_burst``
                quiet gap below zero                               the gate delay in WINDOW and STEP
====  ========  =================================================  ====================================================  ==========================

2 Later changes
===============

Three later changes altered the design: the compute command states of the
PRI flywheel, the normalized pair arithmetic of the amplitude chain, and the
window copy count of the tap bank with its byte-wise product stage. They were
reviewed in the same way, from the requirements and the specifications only.
The amplitude chain and the tap bank held against every case worked (every
exponent and mantissa range of the Amplitude unit specification, section
4.4, the update time with the new set start, the byte split at -32,768 and
at the most negative coefficient, and bit-identical output at one copy for
sets within the built slots). The flywheel gave the three findings below.
Worked against the RTL, none of the three cases failed as written, because
the Timing unit specification left out rules that the design already had.
The specification now states them, and L1 also showed a real gap for a
scene path that raises busy late, which the design closes.

The following table gives the findings of that review.

====  ========  =================================================  ====================================================  ==========================
ID    Severity  Failing case                                       Fix                                                   Test
====  ========  =================================================  ====================================================  ==========================
L1    High      A disable in the clock of the re-prime after a     Cancellation already had priority over issue, and     Timing testbench (disable
                loss of lock issues the command and flushes two    the specification now says so. The drain also waits   in the priming clock and
                clocks later, before the grouper is busy, so the   until busy has been seen high after the last          during a held re-prime),
                orphan set plays for the reused pulse number       command, so no flush comes while a set is open,       flywheel proof
                                                                   whenever the scene path raises busy                   ``a_no_flush_outstanding``
L2    Medium    MISSING, then LATE, then a glitch detected in      None needed in the design, which holds the glitch     Timing testbench (glitch
                the same window: two trigger-fault entries claim   entry until the first clock with no other             behind two trigger faults)
                one clock and the glitch entry is lost             trigger-fault entry. The specification wrongly said
                                                                   one clock, and now gives the rule and the example
L3    Low       A drain after a swap to a scene with a shorter     None needed in the design, which waits with the       Timing testbench (drain with
                gate delay ends before the old scene's last gate   ``gate_delay`` and ``arm_window`` of the bank of the  the gate delay of the
                has opened                                         last gated pulse. The specification now says so       swapped-out bank)
====  ========  =================================================  ====================================================  ==========================

3 Intra-pulse Doppler
=====================

The plan of intra-pulse Doppler by per-group resampling was reviewed before
its specification by one reviewer who had only the requirements and the
plan, and gave D1 to D5. Every one was taken into the plan. Working the
specification's formulas through the phase convention of the amplitude unit
added D6. The specification and the RTL were then reviewed in the same way,
which gave D7 to D9, and the specification and the design were fixed.
D10 came from reading the rotator against its power with the feature off.

The following table gives the findings.

====  ========  =================================================  ====================================================  ==========================
ID    Severity  Failing case                                       Fix                                                   Test
====  ========  =================================================  ====================================================  ==========================
D1    High      W, 10 GHz, platform at 250 m/s, ten vehicles of    Slots keyed on delay and a rate bin. Each slot sums   ``top_doppler_extended``,
                four scatterers 2 m apart broadside at 2 km,       the delay moment, exact for every member, and two     ``top_doppler_keys``,
                three paths each. Keyed on the exact rate, 120     phase moments that the rotator applies to first       ``top_full_doppler_wide``
                slots are needed and 88 contributions drop. A      order. The remainder is second order in the rate
                rate tolerance of 0.75 m/s keeps 30 slots but      offset and bounded by the bin (Numbers
                leaves 0.055° RMS of phase error                   specification, section 5.3)
D2    Medium    Rotator sized for 8 rotations per clock in W and   Sized for 16 rotations and 24 moment products per     ``unit_rotator``,
                32 in M updates a tap every 8 clocks, 0.061° RMS   clock in W, 64 and 96 in M, every tap updated every   ``top_doppler_d0``
                of sawtooth alone                                  4 clocks
D3    Medium    α = 2Ṙ/(c·Fs) is 10^-15 per sample, not            α and β are the scene's own delay and phase           ``top_doppler_radial``
                2.8·10^-6, and β with a minus sign turns the       constants times the range rate in range LSBs per
                phase within a pulse against the step between      sample (Amplitude unit specification, section 4.10)
                pulses
D4    Medium    d = 0 at 425 m/s: first rotated values some 20     The rotator starts on the shadow set at the matching  ``top_doppler_d0``,
                clocks after the switch, 0.5° late, 0.04° RMS      decision, 14 clocks ahead of the read point, so the   ``unit_rotator``
                over the window                                    first values are in place for the first group. The
                                                                   second rounding is budgeted (Numbers specification,
                                                                   section 5.2)
D5    Medium    Tolerance 10 LSB: c1 (d = 100, rate 0) and c2      No tolerance match. The key is the delay and the      ``top_doppler_keys``,
                (d = 100, rate 15) open two slots, and c3 (rate    bin's lower edge, compared for equality, so every     ``unit_group_w``,
                8) matches both and is added twice, also within    hit vector is one-hot, asserted and proved at a       ``make formal``
                one clock and back to back                         reduced size
D6    Medium    The plan rotates by e^(+j2πβ_ref·m). The           The rotator turns by −2πβ_ref·m and applies the       ``top_doppler_radial``,
                contributions are a·e^(−j2πφ), so a receding       phase moments as −j2π·m·B (Tap Bank specification,    ``top_doppler_d0``
                target would gain phase within the pulse while     section 11.4)
                it loses phase from pulse to pulse, the fault of
                D3 again
D7    High      W, one tap at d = 8,190 whose W1 saturates late    A segment counts while its middle lies inside the     ``unit_rotator``
                in the pulse: rotated saturations were counted     pulse's gate, and the report waits for the last of    (late_saturation),
                only for segments that begin before group 2,048,   them. A drain of the status record waits for the      ``top_doppler_saturation``
                so the record showed none of its 198 clamped       report of a pulse that has rates or moments
                writes
D8    High      A gate of 36,000 clocks at 425 m/s and bin shift   The bounds are stated over the whole gate, and the    ``top_full_doppler_wide``
                14: the rate bin remainder reaches 0.37 of the     recommended shift falls by one for every doubling of  (gates of up to 1,024
                member, against a bound stated for 8,192 samples   a gate longer than 2,048 clocks (Numbers              clocks)
                                                                   specification, sections 5.3 and 5.4)
D9    Low       A component clamped by both the operand and the    A component counts once when either clamp acts        ``unit_rotator``,
                result saturation counted twice, unlike the                                                              ``model_check``
                grouper's count
D10   Low       Feature off, or every velocity zero: the rotators  A set with no rate or moment in a copy is written     ``unit_rotator``
                of all four copies rewrite every tap every 4       once per tap, and the lanes load their input          (still_sets),
                clocks with results equal to W0 and W1, so 64      registers only with an update (Tap Bank               ``top_hold_*``
                complex rotations per clock toggle in M for        specification, section 11.2)
                nothing
D11   High      W, gate of 30,000 clocks at a closing rate of      The double-precision model follows each               ``top_doppler_long``,
                425 m/s: the fraction drifts by about 0.4 sample   contribution's own delay per sample and steps its     ``top_doppler_long_targets``
                in the pulse. The double-precision model kept the  integer part. A moving contribution takes its         (known),
                integer delay of the pulse start and extrapolated  integer delay and fraction at the middle of the       ``top_doppler_echo_numpy``,
                like the design, so its figures did not measure    played local times, and the rotator's delay moment    ``top_full_doppler_*``,
                the extrapolation, and the full-range draw capped  time runs from there, which cuts the error power by   ``top_full_scenes_w_0``
                the gate at 1,024 clocks                           eight. The draws cover the whole gate range, and the
                                                                   figures are given in bands of gate width (Numbers
                                                                   specification, section 5.4)
====  ========  =================================================  ====================================================  ==========================

D11 was found after version 1.1 had landed, and the plan of intra-pulse
Doppler was corrected for it before the change.

4 Continuous-wave mode
======================

The plan of continuous-wave mode was reviewed before its specification by one
reviewer who had only the requirements and the plan, with the project's
documents for reference. Every finding below was taken into the plan before
the specification was written.

The following table gives the findings.

====  ========  =================================================  ====================================================  ==========================
ID    Severity  Failing case                                       Fix                                                   Test
====  ========  =================================================  ====================================================  ==========================
C1    High      W, CW, D = 0. The tag of an update is written at   The tap bank takes its notice from the update         ``top_cw_notice``,
                its start and its release leaves the coarse delay  notice of the timing unit, which comes ahead of the   ``unit_taps_cw``
                6 clocks later, so the tap bank has about 20       release by the gate delay and D and more. The lead
                clocks of notice. Eight taps of one copy moving    is set so that the spare slots fill every tap within
                to group delays 1,000 to 1,112 in steps of 16      the shortest notice, and a trigger-sourced CW scene
                need their first words from one bank, 8 to 16      with too little gate delay plus D is rejected with
                reads against 7 spare slots per frame              RANGE
C2    High      A CW scene runs and the enable is cleared or lock  The ingress closes the gate at the first update that  ``top_cw_drain``
                is lost. The gate never closes, so the coarse      is not issued, so the coarse output falls to zero,
                delay keeps playing, the drain never ends, every   the echoes stop and the drain ends as in pulsed mode
                pulsed descriptor is rejected and the last record
                never closes
C3    High      One rotator write covers a 4-group segment, and    A pending coefficient register per tap and channel,   ``top_cw_taps_move``,
                the segments of 24 of the 32 taps straddle the     loaded in the lead with the new set's first value     ``unit_taps_cw``
                switch group. A tap moving from a target at        and made active at the switch group with the new
                d = 1,000 to one at d = 3,000 plays two groups     delay and valid bit. The old value holds up to the
                with the wrong set, about 2.9 % NRMSE with every   switch, at most 7 groups
                slot changing at the shortest PRI
C4    High      W, a target at 1,100 clocks of total delay, D      D is constant for a CW run. STEP rejects a CW scene   ``top_cw_swap``
                from 1,000 to 900 with the gate delay from 100 to  whose D differs from the active one, and D changes
                200. The taps read pre-jump data for 200 clocks,   through a disable and a new enable
                the echo is 100 clocks late, then skips, and the
                coarse RAM port has two accesses due in one clock
C5    Medium    PRI of 10 µs, early window of 384 clocks, 28 kHz   The accepted trigger's offset from its predicted      ``top_cw_offset``
                of Doppler. A trigger 384 clocks early starts the  clock travels with its update, and the new set's
                set computed for the predicted time 1 µs early, a  local time starts at that offset times S
                phase step of about 10° at the switch
C6    Medium    The fix of C5 alone, with the flywheel             The set computed at an update's strobe advances       ``top_cw_offset``
                resynchronizing on every accepted trigger: after   every position by pri + e instead of pri, so every
                one trigger 384 clocks early the next set is       set is referenced to the predicted clock of its own
                computed one PRI after the previous predicted      update and every switch is continuous (Geometry unit
                clock, while the early set's local time started    specification, section 4.2)
                at −384 clocks, so the 10° step moves to the
                following switch
C7    Low       W, CW, one update per CPI, coefficients that       A pulse that a CW load cuts short is reported         ``top_cw_coef_saturation``,
                clamp at both ends of each update. The old set's   ``ROT_DEPTH`` clocks after the load, with the last    ``top_cw_coef_saturation_late``,
                results written in the 10 clocks after a CW load   results. Segments past the gate bound are summed      ``unit_rotator``
                are counted with the next update, so the record    apart and added when the next CW load cuts the
                shows 726 and 295 against 729 and 292, and a       pulse (Tap Bank specification, section 12.7)
                trigger 8 clocks late with d below 32 samples
                loses the counts of the segments past the bound
C8    Low       CW swap from a scene with ``gate_delay`` 100 to    None in the design, because each update's time        None, a rule for the host
                one with 1,100 and the same positions advanced     starts at its own gate. The Interface
                by the PRIs. Each update's time starts at its      specification, section 5.5, gives the input clock
                gate, so every target jumps by v times 1,000       that a CW scene's positions refer to, so the host
                clocks of motion at the swap                       can load a continuous scene
C9    Medium    W, CW, reference ranges, PRI of 32,865 clocks: a   Integer-delay steps within the set (section 5).       ``top_full_cw_w_*``,
                contribution's fraction drifts by 0.308 sample     Before them, a refresh of the set in equal parts of   ``top_steps_s1_base``
                over the update, and the tap extrapolates it past  at most U_max clocks, each part computed after its
                0 and 1 at both ends from one integer delay,       own motion and switched in like an update, was
                1.93 % NRMSE. 26 of 200 full-range W scenes miss   evaluated in the bit-true and double-precision
                0.25 %                                             models. Over the same 200 W scenes it gave a worst
                                                                   NRMSE of 0.425 % (3 misses) at U_max = 9,600 and
                                                                   8,192 clocks, 0.199 % at 5,488 and 0.129 % at
                                                                   4,096, with no miss. It was not built, because it
                                                                   multiplies the scene path's work, the sets in flight
                                                                   and the drop accounting, and cannot serve pulsed
                                                                   mode, where a pulse uses one coefficient set
====  ========  =================================================  ====================================================  ==========================

C6 was found while the specification of the timing unit was written, by
working the case of C5 through two switches.

C7 and C8 were found by a review of the version 1.2 RTL. C9 was found by
the full-range CW lines of version 1.2. The refresh was evaluated in the
models only, and the integer-delay steps of section 5 replace it.

5 Integer-delay steps
=====================

The plan of integer-delay steps, which replaces the middle reference of
version 1.2, was reviewed before its specification by one reviewer who had
only the requirements and the plan, with the project's documents for
reference. The reviewer checked the step transforms, the extrapolation bound
of a first step, the spare-slot cover of any subset of taps stepping at one
group and the budgets, and found them sound. I1 to I5 were taken into the
plan before the specification was written. I6 was found while the tap bank
specification was written, by working a CW scene swap through the skip
rule.

The following table gives the findings.

====  ========  =================================================  ====================================================  ==========================
ID    Severity  Failing case                                       Fix                                                   Test
====  ========  =================================================  ====================================================  ==========================
I1    High      W, CW, PRI 38,400 clocks, one member at d =        The rotator re-bases a tap at each step: the          ``top_steps_s1_base``,
                1,000, f = 0.57, 0.9 of full scale, receding at    transformed values at the step become its base and    ``top_steps_keyed_start``,
                425 m/s, crossing index 9. A transform of the      its moment time counts from there. The grouper's      ``unit_rotator``,
                base values of local time 0 gives W0' = 168,690    weights are signed with one more integer bit          ``unit_group``
                LSB against an 18-bit limit of 131,071, so the
                clamped coefficient plays 31 % low for the rest
                of the update. Members with c = 0 get weights
                2 − f and f − 1 that unsigned weights cannot hold
I2    Medium    W, trigger source, a trigger accepted 384 clocks   Instants lie on the axis of local time plus tap       ``top_steps_s2_offsets``
                early. The set's local time starts at −1,536       delay, at group i·U_s/S − o after the switch, with o
                samples while instants stay at i·U_s after the     the update's trigger offset
                switch, so a member steps 1,536 samples before
                its crossing, 0.0275 sample against the stated
                0.023
I3    Medium    A pulsed scene after a CW run, with one copy       The pending register is written at every step, and    ``top_steps_s3_after_cw``,
                whose slots all have zero rate moments, one of     a copy that holds a slot with a crossing index is     ``unit_rotator``
                them a slow target of zero amplitude that          never still
                crosses at instant 5 of a 30,000-clock gate. The
                still copy's pending register holds a value of
                the last CW set, and the step makes it active
I4    Low       The slot word carries only the phase rate at the   The slot word carries the delay rate of its first     ``top_steps_s4_largest_rate``
                lower edge of its bin. At 6,140 m/s a member       member, and later steps follow it at the instant
                first crossing 8,000 samples after its instant     nearest each further sample of drift, with a bound
                crosses again 0.66 sample from the slot's next     of \|α\|·U_s
                instant, against a bound of 0.34
I5    Low       W, CW, PRI 38,400, a target at d = 0, f = 0.40,    A slot whose step would leave the window is turned    ``top_steps_s5_window_edge``
                closing at 425 m/s. Its delay leaves the window    off at that instant, and its members are counted as
                only at 92 % of the update, but a rule that drops  dropped in the status record
                a member leaving the window at any instant
                removes it for the whole update
I6    Medium    W, internal source, a Doppler CW scene of PRI      A CW lead start up to 46 groups before the switch     ``top_steps_cancel``,
                38,400 swapped for one of PRI 4,106. The next      holds the step of the old set: every tap keeps its    ``unit_taps_cw_cancel``,
                switch comes at 4,106 clocks, while the first      delay and valid bit up to the switch, and a tap       ``unit_rotator``,
                instant of the old set at 4,096 groups has         whose step update was made takes the later results    formal ``switch/cancel``
                started its lead, and both leads claim the idle    through the inverse step transform. At 47 and 48
                prefetch buffers                                   groups the step is made. A STEP rule that rejects
                                                                   such swaps was built first and withdrawn, because
                                                                   it refused swaps that the existing CW tests make
====  ========  =================================================  ====================================================  ==========================
