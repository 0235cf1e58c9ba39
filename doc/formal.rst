.. ============================================================================
.. formal.rst : formal proofs of ordering, ownership and progress
.. ============================================================================

=======================
Potto-RTS Formal Proofs
=======================

1 Method
========

The formal jobs prove the properties that random simulation reaches least
often: queue order, exclusive use of a single RAM port, nothing lost or
duplicated, and progress within a bound. Each job is a SymbiYosys file in
``formal/`` that reads the RTL through Yosys's ``read_slang`` with
``SYNTHESIS`` and ``FORMAL`` defined, so the units' own assertions are left
out of the proof and the properties come from ``formal/``.

Every job has three parts. A harness (``fv_<job>.sv``) instantiates the unit
and drives it from one free stimulus word, shaped so that every input follows
the rules that the unit's neighbours keep (an AXI request is held until
ready, a contribution arrives only while a set is collected, a tag FIFO is
never pushed when full). A property module (``<job>_props.sv``) is bound into
the unit by ``<job>_bind.sv`` and holds the trackers and the properties. In
the proof each property is an immediate assertion of one expression, checked
in every clock out of reset. In simulation the same property is a concurrent
SVA assertion.

Order is proved with a tracked item. A free ``arm`` input picks one push,
the tracker records its value and the number of items ahead of it, and the
property requires the item to be at the head, unchanged, when that number
reaches zero. Because the choice is free, the proof covers every item, so no
item is lost, duplicated or reordered. The set queue RAM is replaced in the
proof by an abstraction that keeps one word at a free address and returns a
free value for every other address (``fv_ram_sp.sv``). A property about a
read of the kept word therefore holds at every address of the real RAM.

The harnesses start in reset and may reset again in any clock. A task passes
only when the engine ends with PASS. A failure, an error, a timeout or an
undecided result fails it. Most unbounded proofs use ABC's PDR engine. The
bounded ones use ABC's BMC3 engine and check every clock up to the stated
depth from reset. Each job also has a cover task that reaches the deepest
case of its properties, to show that they are not vacuous.

The grouper and set queue proofs are unbounded proofs by k-induction
(SymbiYosys ``smtbmc`` with Yices, depth 2). The base case checks every
property in the first two clocks from reset, and the step shows that two
clocks in which every property holds, from any state, are followed by a
third in which they hold too. PDR finds no short clauses for wide data held
in several places, so the property modules add helper properties that state
how the unit's long-lived state matches its pipeline and the trackers. Each
helper is proved like any other property and, unless marked as proof only,
is also asserted in simulation. The following table lists them.

==========================  ==========  ================================================
Helper property             Job         States that
==========================  ==========  ================================================
``a_quiet``                 group       The contribution pipeline empties one stage a
                                        clock of the drain and is empty while idle or
                                        writing a set
``a_aligned``               group       The property module's copies of the pipeline
                                        registers equal the match registers of the same
                                        stage, keys for valid lanes only
``a_in_flight``             group       Contributions received equal those accumulated,
                                        dropped and still in the two match stages
``a_accept_valid``          group       An accepted lane in the match is a valid lane
``a_slots_in_order``        group       The valid slots are the first ``used_r``
``a_keys_in_range``         group       An accepted key lies inside the window
``a_same_key``              group       The equal-key flag of a pair matches its keys
``a_taken_last``            group       The slots taken last clock are the newest
``a_taken_keys``            group       The slots taken last clock hold the keys of the
                                        pair that took them
``a_stage1_ahead``          group       A forwarding match of stage 1 equals a key
                                        compare with that pair
``a_seen_rows``             group       Last clock's tag rows, which stage 1 compared
                                        against, equal the rows now but for the slots
                                        taken since (proof only)
``a_pointers_apart``        set_queue   The write pointer is ``count_r`` sets ahead of
                                        the read pointer
``a_header_stored``         set_queue   A tracked header sits in the entry that its
                                        place in the queue names
``a_slot_one_state``        set_queue   A tracked slot is written or queued, never both
``a_kept_slot``             set_queue   The word that the RAM abstraction keeps is the
                                        tracked slot, at its set's place in the queue
                                        (proof only, as it names the abstraction)
==========================  ==========  ================================================

The match properties of the grouper bind the match registers into the
property module by hierarchical names in the bind statement, which both
Yosys and the simulator accept. A slot key is the delay and one further
field that joins the rate bin, the crossing index and the direction, and
every key property compares both. The harness drives every crossing index,
and the cover task draws crossings from three values (none, 0 and 1).

The slot proof is split in two tasks. ``prove_pairs`` picks two free slot
indices, held for the whole run, and proves that they never hold the same
key and that no lane hits both. Because the pair is free, both hold for
every pair. With ``a_seen_rows`` and ``a_taken_last`` this gives the one-hot
hit vector (``a_hit_onehot``) and the stage 1 tag hits (``a_stage1_hits``)
for every slot. ``prove_results`` assumes those two and proves that every
accumulated contribution goes to the slot holding its key
(``a_result_slots``, ``a_right_slot``). ``prove_pairs`` assumes nothing of
the grouper, so what it proves may be assumed by ``prove_results``. Both
tasks map the design to an and-inverter graph with ABC (``techmap`` and
``abc -g AND``) before the proof. On the word-level model a tag write at a
slot index known only at run time becomes a wide shift, and there the
induction step had not finished within 5 to 10 minutes with Yices, Bitwuzla,
Boolector or ABC's PDR. ``formal/run.py`` runs every job with ``TMPDIR`` set
to ``/tmp``, because the abc pass of Yosys can hang under a long one.

2 Results
=========

The following table lists the jobs, their properties, methods and results.
A depth is given for bounded proofs only.

=========  =====================================================  ===========  =====  ======  ======================================
Job        Property                                               Method       Depth  Result  Reductions
=========  =====================================================  ===========  =====  ======  ======================================
fifo       Tracked word leaves once, in order, unchanged. Count   prove (PDR)  --     Pass    ``DEPTH`` 3 and 4, ``WIDTH`` 4
           equals pushes less pops and agrees with the pointers
set_queue  Headers leave in commit order. A slot read of the      k-induction  --     Pass    ``DEPTH`` 2, 4 and 8 (shipped),
           oldest set returns the last word written to that                                   RAM abstraction
           slot for that set. No write in a read clock, count
           within the depth
log        Tracked entry leaves in source and arrival order.      prove (PDR)  --     Pass    ``DEPTH`` 4
           Entries kept equal the lesser of arrivals and room,
           and every other arrival is in ``o_dropped``
axil       No ready in reset. BVALID and RVALID held with         prove (PDR)  --     Pass    None
           their payload until ready. A response only for an
           accepted request, at most two writes and one read
           open. A write response is valid in the second clock
           after its address and data are both in, unless an
           earlier response still waits for BREADY
group      Each accepted contribution is accumulated or dropped,  k-induction  --     Pass    None
           never both. Accepted equals accumulated plus dropped
           at the end of the set. Header counts match
group      An accumulated contribution goes to the one slot       k-induction  --     Pass    None
           whose key is its delay and reference rate. Slot keys
           are unique. An accepted contribution hits at most
           one slot, by key compare or forwarding
group      The set write never takes a clock with a queue read    prove (PDR)  --     Pass    RAM abstraction
           and never writes into a full queue
coarse     Releases in tag order, one marker per release in       BMC3         40     Pass    Coarse delay 0 to 15 clocks, tags 12
           order within six clocks, tags kept until released                                  clocks apart, RAM abstraction
flywheel   While locked and enabled, a pulse strobe within        prove (PDR)  --     Pass    PRI 8 to 15 clocks, early window up
           PRI plus the late window (clamped to 16) of the                                    to 7, scene path busy for at most 3
           last strobe                                                                        clocks in a row
flywheel   At most one compute command per pulse: from the        prove (PDR)  --     Pass    None
           clock of a pulse strobe to the next strobe or
           flush, at most one command on ``o_compute_cmd``
flywheel   No ``o_flush`` while a compute command is              prove (PDR)  --     Pass    None
           outstanding: valid on ``o_compute_cmd``, or busy not
           yet seen high after it and then low
spare      A spare-slot read never takes a bank clock with a      prove (PDR)  --     Pass    One window copy, RAM abstraction
           write or a main read of that bank, writes never meet
           main reads, and spare reads take only the free
           phases of their bank
switch     At a CW switch the buffer exchange comes in the clock  BMC3         72     Pass    One copy, rotator, MACs and tree
           whose read group is the last group of the old set,                                 abstracted, gate delay and D 0 to 15,
           and the MACs take the pending coefficients two                                     notice age −4 to 27
           clocks later, when the switch group is the next to
           enter them
switch     At the exchange the idle buffer of tap 0 holds the     BMC3         56     Pass    As above
           word before the first group of the new delay, every
           unmasked read finds its word at the buffer head, and
           no buffer holds more than three words
switch     At an integer-delay step of any subset of taps, only   BMC3         72     Pass    As above, step decisions taken from
           the stepping taps start a lead and exchange their                                  free rotator outputs one at a time,
           buffers, the exchange comes in the clock whose read                                away from CW leads and markers
           group is the one before the instant group, a tap
           takes its pending coefficients only after its
           exchange and its pending write, and only the taps
           that the decision names are turned off
switch     A CW lead start at a step count of 1 to 46 holds the   BMC3         56     Pass    As above, a CW lead free to start in
           step: no tap has a step exchange, turn-off or                                      any clock of a step, fill properties
           coefficient switch to make, and the step never made                                left out
           its main switch. After any lead start no step lead
           or main switch is left, and only the turned-off
           taps of a step that is not held lose their valid bit
=========  =====================================================  ===========  =====  ======  ======================================

``formal/run.py --jobs 2`` ran every task of the main line with the
integer-delay steps and before the step cancel (the RTL of commit
``efd7bce``), which is how ``make formal`` runs them with ``JOBS=2``. Other
jobs kept the load average of the 8-core machine between 18 and 23. Every
task passed but ``switch/fill_tap0``, which reached depth 54 in the 480 s
limit of the script and failed it. Run alone with no limit under the same
load, that task passed at depth 56 in 1,580 s of wall time and 529 s of
CPU time, which is above the limit on an idle machine as well. Once the
step cancel had joined the main line (commit ``433053b``),
``formal/run.py --jobs 2 --timeout 2400 switch`` ran the five tasks of the
switch job again, at a load average between 20 and 39, and every task
passed. The following table gives the time of each task in both runs.

==========================  ======  ========  ======================
Task                        Result  Time      Time with the cancel
==========================  ======  ========  ======================
``axil/cover``              Pass    2 s
``axil/prove``              Pass    5 s
``coarse/bmc``              Pass    57 s
``coarse/cover``            Pass    8 s
``fifo/cover_depth3``       Pass    1 s
``fifo/prove_depth3``       Pass    2 s
``fifo/prove_depth4``       Pass    3 s
``flywheel/cover``          Pass    3 s
``flywheel/prove``          Pass    8 s
``flywheel/single``         Pass    3 s
``group/cover``             Pass    29 s
``group/prove_counts``      Pass    12 s
``group/prove_pairs``       Pass    96 s
``group/prove_queue``       Pass    17 s
``group/prove_results``     Pass    96 s
``log/cover_depth4``        Pass    1 s
``log/prove_depth4``        Pass    29 s
``set_queue/cover_depth2``  Pass    2 s
``set_queue/prove_depth2``  Pass    10 s
``set_queue/prove_depth4``  Pass    14 s
``set_queue/prove_depth8``  Pass    32 s
``spare/cover``             Pass    2 s
``spare/prove``             Pass    2 s
``switch/cancel``                             119 s, Pass
``switch/cancel_cover``                       250 s, Pass
``switch/cover``            Pass    148 s     211 s, Pass
``switch/fill_tap0``        Fail    480 s     482 s, Pass
``switch/switch``           Pass    305 s     349 s, Pass
==========================  ======  ========  ======================

``switch/fill_tap0`` passed with the cancel only because the second run was
given 2,400 s a task. ``formal/run.py`` now allows 2,400 s of wall-clock
time a task, so that the fill proof completes when the CI steps share the
cores. In the CI run of commit ``c2edcba`` on 8 cores, before the limit was
raised and beside other jobs, all 28 tasks of ``make formal`` passed, the
fill proof within the old limit. The grouper proofs with the crossing index in the
slot key (``group/prove_pairs`` and ``group/prove_results``) are
unbounded, by k-induction at depth 2, and the bounded tasks have the depths
of the table above and of section 3. The cover task ``switch/cover``
reached a filled idle buffer at a CW exchange in clock 50, the coefficient
switch of a step of some but not all taps and of a step with a turned-off
tap in clock 52, and a CW coefficient switch in clock 53. The cover task
``switch/cancel_cover`` reached a held step with a turned-off tap in clock
5, a hold at count 46 (the main switch stopped two clocks ahead of the lead
start) in clock 49, a lead start at count 47 (exchange in its clock and the
late CW lead) in clock 50 and one at count 48 in clock 51.

With the hold of a step at a CW lead start (Tap Bank specification, section
13.3.1), ``formal/run.py --jobs 1 switch`` ran the five tasks of the switch
job again at a load average near 17, and every task passed: ``switch`` in
166 s, ``fill_tap0`` in 730 s, ``cover`` in 182 s, ``cancel`` in 38 s and
``cancel_cover`` in 253 s.

3 Limits
========

The ``spare`` harness drives one window copy as the tap bank does: a word
completes every 8 clocks, so that the write of an even word takes access
phase 0 and that of an odd word phase 8, and the spare slot owners follow
the frame phase and number of the Tap Bank specification, section 12.4.
The start phase and frame number are free, and so are the lags, broadcast
flags, buffer numbers and spare requests of all eight taps. The proof
therefore covers every request pattern, but the owner schedule of
``prt_taps`` is taken from the specification. The simulation runs of the
tap bank check the same properties with the owners that ``prt_taps``
forms.

The ``switch`` harness drives ``prt_taps`` with one copy (``COPIES`` 1) in
build W. The rotator, the MACs and the adder tree are replaced by modules
with free outputs (``fv_tap_rotator.sv``, ``fv_tap_mac.sv`` and
``fv_tap_tree.sv``), because no property reads their data and the tree
cannot be read by Yosys at one copy. Every update is a CW update of one
scene, with a gate delay and D of 0 to 15 clocks each, taken in reset, and a
notice age of −4 to 27 clocks that never exceeds their sum (the least
notice rule). The marker arrives exactly in the clock that the notice sets,
and the next notice waits 16 clocks after it. Slot delays and valid bits
are free at every slot read. The properties of the switch are proved in
task ``switch`` and those of the fill in task ``fill_tap0``, on tap 0 of
the copy, so that each task stays within the limit of ``formal/run.py``
(480 s a task when the depths were chosen, 2,400 s since the step
properties were added).

Both tasks are bounded. The first exchange of the buffers can come 49
clocks after the first notice, in clock 50 after reset, and the cover task
reaches the exchange with two words filled in clock 52 and the coefficient
switch in clock 53. Depth 72 of ``switch`` therefore covers every first
update whose exchange falls in clocks 50 to 72, and depth 56 of
``fill_tap0`` covers those in clocks 50 to 56. Neither bound reaches a
second update, so a tap moving between two valid delays, and the switch
groups of other frame phases, are checked only in simulation. The fill of
every pair of delays and every frame phase is shown by the exhaustive
check of the spare schedule in the Tap Bank specification, section 12.6,
against the specification's rules rather than the RTL.

The step properties of task ``switch`` hold for every subset of the copy's
taps, with the new delays and the turn-offs free at each decision. The
step outputs of the abstracted rotator are free as well, and the harness
assumes of them only what the rotator states in the Tap Bank
specification, section 13: one decision at a time, none while a CW lead or
a marker is due or in progress, no tap both stepping and turned off, new
delays up to DMAX, and one pending write for each stepping tap in the last
four clocks of its step. The cover task reaches the coefficient switch of a
step of some but not all taps, and of a step with a turned-off tap, in
clock 52 after reset. Depth 72 therefore covers every step whose switch
falls in clocks 52 to 72, which is a step decided at most 20 clocks after
the earliest decision. It reaches no second step of a set and no step that
follows a CW switch, which are checked only in simulation.

The task ``cancel`` lets a CW lead start in any clock of a step, and the
rotator then decides nothing from the lead start on and writes no pending
coefficients for a held step. It leaves out the fill properties to stay
within the limit of a task, and only ``cancel_cover`` keeps them bound
while it reaches its cover statements. A CW exchange that follows a held
step late in its lead lies beyond these depths and is checked only in
simulation (``unit_taps_cw_cancel_w`` and ``_m``).

The grouper has no parameter for its slot count. Its conservation proof is
unbounded, over the full delay and rate ranges, so it covers drops on slot
overflow as well as drops of out-of-window delays. The cover task reaches a
drop with all 32 slots taken (``c_slots_full_drop``).

The slot proof is unbounded as well, over the full delay and rate ranges,
so it covers all 32 slots taken, equal keys in one clock and in consecutive
clocks, and equal delays in different rate bins.

The hit vector of a lane is its 32 tag hits and its two forwarding sources
(a slot that the pair one stage ahead has just taken), and the property
requires at most one of them to be set for an accepted contribution. The
compare registers are not reset, so a lane that is not accepted is not
checked. The cover task also reaches a forwarded hit while another slot
holds the same delay in a different bin.

The error log places the entries of one clock at ``count + offset``, which
must not wrap in ``COUNT_W`` bits. This holds for ``DEPTH`` 4 and above with
four sources, and for the shipped depth of 64. The pointers also wrap at a
power of two, so ``DEPTH`` must be a power of two.

The flywheel proofs cover the flywheel alone. The glitch filter and the
trigger synchronizer add a fixed delay to every event, which leaves the
spacing of strobes unchanged.

The compute command proof (task ``single``) leaves the tap shadow flag, the
scene path's busy flag and the trigger fields of both scene banks free in
every clock, so it holds whatever the tap bank, the scene path and the host
do, including a shadow flag that a flush never cleared. The property module counts the commands on ``o_compute_cmd`` from
the clock of each pulse strobe on, clears the count at a flush, and asserts
that it is at most one. A command in the strobe clock counts against the new
pulse, because it was issued too late to compute that pulse's set.

Because that count restarts at a flush, it cannot see a set that is still
being computed when the flush comes. The flush property (proved in both the
``single`` and the ``prove`` tasks) therefore tracks the last command on its
own: the command is outstanding from the clock in which it is valid until
busy, sampled high in a later clock, is low again. With busy free this
includes a scene path that raises busy late or never, and the proof needs
the flywheel's rule that a drain ends only after busy has been seen high
after the last command. Without that rule the property fails at depth 5.

A pulse is decided only once its compute command has been sent, so strobe
progress depends on the scene path finishing its set in time. The progress
proof (task ``prove``) therefore holds the busy flag high for at most three
clocks in a row, which ends every set well inside the shortest PRI of the
proof, as the BUDGET rule does for the real PRI. The shadow flag is free in
that task as well.

4 Simulation
============

Every harness also runs in the simulator with a testbench
(``formal/tb_formal.sv``) that drives the stimulus word at random for 50,000
clocks, with a reset in about one clock in 20,000. The bound property modules
check the concurrent form of each property, and the units' own assertions
are on. The coefficient set queue and the coarse delay use the real RAM
wrapper and macro models in simulation. The flywheel harness keeps the full
PRI and early ranges in simulation and models the shadow coefficients and
the scene path's busy flag, because the unit's own assertions check the
shortest PRI and the compute handshake. All nine harnesses ran to the end
with no assertion failure on seed 1 (``make formal-sim``), with the helper
properties of section 1 as concurrent assertions, both on the RTL before the
step cancel and on that of commit ``433053b``.

The ``switch`` harness reads the RTL rotator, MACs and tree in simulation.
The abstraction files hold their module only when ``FORMAL`` is defined,
and the job lists the RTL files beside them, so the simulator takes the
real units and the proof reads only the files that its script names. The
fill properties are bound into all eight prefetch units of the copy in
simulation, where the harness keeps its markers at the shortest PRI of the
scene rules, because the RTL rotator reports each set before the next.

In the simulator, on seed 1, the ``spare`` and ``switch`` harnesses ran to
the end with no assertion failure (``tools/formal_sim.sh`` through ``make
formal-sim``). The ``switch`` harness drives ``i_pri`` of both banks at
``PRI_MIN_CLOCKS``, because the rotator takes the PRI as the played length of
a CW update. A first version left that port open, and the unknown length
made the rotator's own assertions fail in four states. The ``group`` harness
draws delays, rates and bin shifts over their full ranges in simulation.
