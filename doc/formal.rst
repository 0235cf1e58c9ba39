.. ============================================================================
.. formal.rst : formal proofs of ordering, ownership and progress
.. ============================================================================

==============
Formal Proofs
==============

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
undecided result fails it. The unbounded proofs use ABC's PDR engine. The
bounded ones use ABC's BMC3 engine and check every clock up to the stated
depth from reset. Each job also has a cover task that reaches the deepest
case of its properties, to show that they are not vacuous.

2 Results
=========

The following table lists the jobs, their properties, methods and results as
run on two cores. A depth is given for bounded proofs only.

=========  =====================================================  ===========  =====  ======  ======================================
Job        Property                                               Method       Depth  Result  Reductions
=========  =====================================================  ===========  =====  ======  ======================================
fifo       Tracked word leaves once, in order, unchanged. Count   prove (PDR)  --     Pass    ``DEPTH`` 3 and 4, ``WIDTH`` 4
           equals pushes less pops and agrees with the pointers
set_queue  Headers leave in commit order. A slot read of the      prove (PDR)  --     Pass    ``DEPTH`` 2 and 4, RAM abstraction
           oldest set returns the last word written to that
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
group      Each accepted contribution is accumulated or dropped,  BMC3         20     Pass    Rates from 8 values, bin shift 0
           never both. Accepted equals accumulated plus dropped                               to 3
           at the end of the set. Header counts match
group      An accumulated contribution goes to the one slot       BMC3         9      Pass    Delays from 16 values, rates from
           whose key is its delay and reference rate. Slot keys                               8 values, bin shift 0 to 3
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
=========  =====================================================  ===========  =====  ======  ======================================

The whole run (``formal/run.py``, 19 tasks) took about five and a half
minutes on two cores with delay-only slot keys. After the change to rate
keys only the ``group`` and ``set_queue`` jobs were run again, on a machine
shared with other jobs. The following table gives their times.

======================  ======  ========
Task                    Result  Time
======================  ======  ========
group/bmc_counts        Pass    248 s
group/bmc_slots         Pass    86 s
group/prove_queue       Pass    17 s
group/cover             Pass    50 s
set_queue/prove_depth2  Pass    89 s
set_queue/prove_depth4  Pass    380 s
set_queue/cover_depth2  Pass    3 s
======================  ======  ========

The set queue proof at ``DEPTH`` 4 stores the wider slot word and took 380
of the 480 seconds that ``formal/run.py`` allows a task.

3 Limits
========

The grouper has no parameter for its slot count, so its conservation and
slot proofs are bounded. The slots can fill 22 clocks after reset. With
delay-only keys the conservation proof reached depth 24 and so drops on
slot overflow as well as drops of out-of-window delays. With rate keys it
reaches depth 20 within the task timeout, so it covers drops of
out-of-window delays only, and drops on overflow are left to simulation
(``a_every_contribution`` and the 33-key cases of the unit testbenches).
Depth 23 had not finished after 11 minutes on a shared machine. The slot
proof draws every delay from 16 values to reach its depth in time, which
makes hits, equal pairs and forwarding frequent but never fills the slots.

A slot key is the delay and the reference rate of a rate bin, and the slot
proof draws rates from 8 values (−4 to 3) and bin shifts from 0 to 3. Rates
then fall into one bin or into neighbouring bins on both sides of zero, so
equal delays in one bin and in different bins meet in one clock and in
consecutive clocks. The 28-bit rate compare makes every clock of the proof
costlier, and the proof now reaches depth 9 instead of the 14 of the
delay-only keys, in which some five clocks of contribution pairs reach the
slot decision. In trials each further clock multiplied the solver time
several times, and depth 10 of the same proof with the rates held at zero
had not finished after five minutes. The slot proof with delay-only keys
took about as long per clock on the same shared machine, so the depths of
24 and 14 may be reachable again on an idle machine. That was not tried.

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
shortest PRI and the compute handshake. All seven harnesses ran to the end
with no assertion failure on seed 1. After the change to rate keys the
``group`` and ``set_queue`` harnesses were run again and passed, the others
were not run again. The ``group`` harness draws rates and bin shifts over
their full ranges in simulation.
