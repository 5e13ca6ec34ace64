==================================
Heuchera-NVMe Completion Engine
==================================

1. Structure
============

The completion engine (``hn_cpl_engine``) builds and writes CQEs, parks
CQEs for full CQs, returns tags to the tracker and raises vector events. One
pipeline alone writes the CQ head, tail and phase and the wait lists, and
every operation on a CQ passes through it. The unit is built from the parts
below.

.. list-table:: Parts
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Content
   * - ``hn_cpl_engine``
     - Admission P0, P1 registers, SQ map, ops and freed-tag queues,
       credits, tag free merge
   * - ``hn_cpl_engine_gen``
     - SQ epoch and CQ generation RAMs and their forwarding, RAM clear
       after reset
   * - ``hn_cpl_engine_cq``
     - P2 and P3, CQ state RAM and forwarding, wait lists, CQE build
   * - ``hn_cpl_engine_charge``
     - Charge and room of every CQ, caps in force, room events
   * - ``hn_cpl_engine_wake``
     - Wake bits of the CQs and the ``cq_wake`` offer
   * - ``hn_cpl_engine_walk``
     - Fence walk and parking cap walk, and the turn of the walk
   * - ``hn_cpl_engine_write``
     - CQE job queue, AW and W registers, 32 outstanding writes, B handling
   * - ``hn_cpl_engine_coal``
     - Interrupt coalescing per vector

The operations of the pipeline are listed below.

.. list-table:: Operations
   :header-rows: 1
   :widths: 20 80

   * - Operation
     - Source and action
   * - Completion
     - ``cpl_i``. Post the CQE, park it, or drop it and free the tag.
   * - Head
     - ``cq_head_i``. Write the head and start a release chain when CQEs are
       parked.
   * - Release
     - Ops queue. Post the oldest parked CQE if the CQ has room, then
       requeue itself while CQEs remain.
   * - Flush
     - Ops queue or fence walk. Free the oldest parked CQE's tag and requeue
       itself while CQEs remain.
   * - Rotate
     - Ops queue, after an SQ deletion. Pop the oldest parked CQE, free its
       tag if its SQ was deleted or link it at the tail again, and requeue
       itself until the last CQE parked before the deletion has been seen.
   * - Context event
     - ``qevt_i``. Create or delete a CQ, delete an SQ, clear a function.
   * - Recap
     - Parking cap walk. Decide the room of the CQ again from its charge and
       the function's cap in force.

2. Pipeline
===========

2.1 Stages
----------

Operations are admitted at P0 in the priority order context event, ops queue,
head update, completion, fence and cap walk. An operation of a walk that has
yielded for 8 cycles is given the next turn instead (section 2.4). The
context event is taken in every cycle its valid is high, and ``qevt_ready_o``
depends only on the ops-queue credit, on a running SQ deletion (section
4.1), on the RAM clear after reset and on the turn of the walk. At admission
every operation reserves a place in each queue it may write (CQE jobs, freed
tags, ops queue), so no stage after P0 ever stalls. A release, flush or rotate
chain keeps its ops-queue place from one pass to the next.

.. list-table:: Stages
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - P0
     - Admission. The CQ of a completion is read from the SQ map flops.
       The CQ configuration RAM and the CQ state RAM are read, for a
       ``QEVT_CREATE_SQ`` at the slot of its CQ. When a
       release or rotation is at the head of the ops queue, its list head is
       noted and its parked CQE is read, whether or not it is admitted in
       that cycle, so the read does not wait for the admission priority.
   * - P1
     - The CQ state row is taken from the RAM or forwarded (section 2.2).
       ``chead_rd_slot_o`` presents the SQ slot of the completion to the
       fetch unit's read register. The SQ epoch RAM is read for the SQ of a
       completion, of an SQ deletion, or of the parked CQE that a release or
       rotation has just read.
   * - P2
     - Consumed head taken from the fetch unit's read register. SQ epoch
       taken from the RAM or forwarded and compared with that of a parked
       CQE. Head, tail, phase and list update, full test, charge and room,
       CQE build, job push, park write, link read or write, tag free, ops
       push, CQ state write, epoch write of an SQ deletion
   * - P3
     - New list head from the link RAM after a pop

A completion posts its CQE job in P2, 2 cycles after it is taken, and the AW
and W of the CQE are presented 2 cycles later. One completion can be taken per
cycle while the job queue has room, and one CQE write is issued every 2
cycles.

2.2 Same-CQ forwarding
----------------------

The CQ state row (head, tail, phase, list tail and release pending) is read
at P0 and written at P2. The RAM returns the old row when it is
read in the cycle of a write to the same address, and an operation in P1 was
read before the write of the operation ahead of it. P1 therefore takes the
row, in this order of priority, from the P2 write of the same cycle, from the
write register that holds the P2 write of the cycle before, or from the RAM,
and registers it for P2. This is the forwarding of the arbiter's slot RAM with
one more stage between read and write. Two operations on one CQ in consecutive
cycles see each other without a stall, and back-to-back CQEs to one CQ get
consecutive tails. A head update followed by a completion sees the new head,
and a completion parked just before a head update is released by it. After a
pop, the new list head arrives from the link RAM in P3 and is forwarded to P0
and P2 in that cycle. A release whose noted head no longer matches in P2 puts
itself back on the ops queue and reads again.

The SQ epoch RAM is read at P1 and written at P2 by an SQ creation or
deletion, so an
operation in P2 takes the epoch from the write register of the cycle before
when that write named its SQ, and from the RAM otherwise. A release or
rotation of a CQE of an SQ whose deletion is one stage ahead therefore sees
the new epoch. The CQ generation RAM is read in the cycle a give-back
is taken and written at P2 of a creation. The comparison a cycle later takes
the generation from the write register of the cycle before in the same way.
Each forwarding path has an assertion that compares the value taken with a
copy of the array in flops, kept for simulation only
(``a_row_fwd_gen``, ``a_epoch_fwd``, ``a_gen_fwd``).

2.3 Parking and release
-----------------------

A CQ is full when tail + 1, wrapped at the CQ size, equals the head. A
completion for a full CQ, or for a CQ that already has parked CQEs, is
written to the parked CQE RAM at its tag and linked at the tail of the CQ's
wait list. The consumed SQ head of a parked CQE is the one read when it was
parked. A head update on a CQ with parked CQEs starts one release chain,
unless one is already running. Each pass of the chain posts the oldest parked
CQE while the CQ has room. A chain posts one CQE every 3 cycles, and chains
of different CQs interleave, up to 4 at a time.

2.4 Charge and parking cap
--------------------------

The charge of a CQ (section 6.3 of the interface specification) changes at
three ports, which can name three different CQs in one cycle.

.. list-table:: Charge ports
   :header-rows: 1
   :widths: 25 75

   * - Port
     - Change
   * - ``charge_i``
     - Adds the count of a grant, in the cycle it is taken. Taken in every
       cycle it is valid.
   * - ``rsv_rel_i``
     - Takes off the count of reservations the fetch unit gives back, when
       ``rsv_rel_charged_i`` is 1 and the generation it names is that of the
       CQ in the slot. Registered once, with the generation compared after
       the register.
   * - P2
     - Takes off one for a completion that is not parked, which is posted
       or has its tag freed, and for each CQE that leaves the wait list,
       other than by a rotation that links it at the tail again
       (``do_pop`` without ``do_append``). Registered once, together with
       the recap and the creation.

Each port reads the charge of its CQ, adds the changes of every port that
names the same CQ and writes the sum, so ports that meet on one CQ write the
same value. The charge never goes below 0, and an assertion checks that no
port would take it below. Each port writes the room of its CQ in the same
cycle: 8 while the cap is off, 0 while the charge is at or above the cap in
force C, and otherwise C less the charge, at most 8. For the admin CQ, C is
16 while the function's cap is on. The rooms form the
``cq_room_o`` vector that the arbiter reads. A CQ creation writes a charge
of 0 and the room of an empty CQ, and the P2 port writes last, so a
creation wins over a give-back in the same cycle. A CQ deletion writes
neither.

The two decrement ports are registered because only an increment has to
reach the arbiter in time. A decrement applied a cycle late leaves the room
lower for that cycle and cannot break the bound.

Each CQ slot has a 2-bit generation, kept in the CQ state row and, for the
give-backs, in a RAM of its own. Both are advanced at P2 of every creation.
``QEVT_CREATE_SQ`` reads the row of its CQ and writes the generation to the
SQ map at P2, two cycles after the CQ slot. The arbiter reads the pair only
for a pop of the SQ, which comes after its tail event and link, at least
three cycles after the creation. ``sq_cq_o`` carries both to the arbiter,
and the grant and its give-back carry them back.

A give-back that the fetch unit held while the CQ slot was created arrives
with ``rsv_rel_charged_i`` at 0 and leaves every charge as it stands. A
give-back taken in the cycle of a ``QEVT_CREATE_CQ``, or before, is taken
off the charge a cycle after it is taken. The creation reaches P2 two cycles
after it is taken and sets the charge to 0 in the cycle after that, so the
give-back is always applied first. The assertion
``a_create_after_give_back`` holds the creation to that timing. A
give-back that is charged and names the earlier generation, taken in the two
cycles after the creation, is compared with the generation before the
creation and may be taken off the earlier charge, which the creation then
sets to 0. Later, the generation no longer matches.

Every grant is charged, admin grants included, and every completion and
given-back reservation is taken off, so no port needs to tell admin
commands apart. Only the room does. A flop per CQ slot marks the admin CQ,
written from the queue identifier of the creation at P2, and the room of a
marked CQ is taken against ``ADMIN_CQ_CAP`` (16, ``hn_pkg``) instead of the
function's cap in force, unless that cap is off. A
creation and a grant for the same slot in one cycle read the flag of the
creation. The CQ state row holds a copy of the mark for the CQE write, which
marks the vector events of admin CQEs so that they fire at once. The arbiter
holds the admin SQ on a room of 0 like an I/O SQ, so its one-SQE grants keep
the admin charge at or below 16. The charge falls when a CQE is handed to the write queue rather than at its B
response, because P2 is the last place that knows the CQ, and the write
never waits for the host to reap.

Each function keeps its parking cap (``park_cap_cfg_i``, reset ``NUM_TAGS`` /
4), half the grant room of its tag limit (``tag_cfg_i``, (L - 10) / 2 and at
least 1, reset (``NUM_TAGS`` - 10) / 2) and the cap in force of section 6.3
of the interface specification, with 0 for a cap that is off. A setting is
stored at once and requests a walk for its function. The fence walk logic
visits every CQ, one a cycle, and admits a recap operation for each valid CQ
of the function, at the lowest priority of admission. The recap reserves no
queue place and writes the room from the charge at P2.

An operation of the walk that is not admitted counts the cycles it waits.
After 8 of them it is given the next turn. ``qevt_ready_o``,
``cq_head_ready_o`` and ``cpl_ready_o`` are low in that cycle, the ops queue
waits, and the walk is admitted. The turn comes from the count register
alone, so the walk lookup stays off the ready outputs. A flush of the fence
walk needs a place in the freed-tag and ops queues, and while it waits for
one on its turn the ops queue still goes, because only the chains in it can
give places back. Each CQ slot of a walk therefore takes at most 9 cycles,
and a walk that applies caps alone ends within 9 x ``NUM_VQ`` cycles of its
start, which ``a_walk_bound`` checks, counting only cycles in which the
pipeline admits an operation. Walks run one at a time. A walk that carries a
fence can take longer, by the cycles its flushes wait for queue places.

Each of the three charge ports reports the slot of a CQ whose room it
raises from 0, from a register written with the room. A creation raises the
room of its slot too and is no such event. ``hn_cpl_engine_wake`` keeps one
wake bit per CQ slot in flops, because the three ports, the offer and the
context events each change the bit of a different CQ in one cycle. A bit is
set by an event and dropped while its CQ is not valid, which a deletion and
a function clear make it. The bits are offered in slot order from the slot
after the last one offered, in two registered steps. The first finds the
group of 32 slots that holds the next set bit, and the second the bit in
that group, which is loaded into the ``cq_wake_o`` register and cleared. A
bit set again in the cycle of its load stays set. The register holds its
slot until the arbiter takes it, even if the CQ is deleted meanwhile, since
no SQ can be held on a deleted CQ. A wake is offered 3 cycles after the
first cycle that shows the new room, when no other bit is set. The
assertion ``a_wake_bound`` in ``hn_cpl_engine`` checks the bound of section
6.3 of the interface specification in every simulation. Each set bit must be
loaded into the offer, or dropped with its CQ, within 6 x ``NUM_VQ`` cycles of
the first cycle it is set, and cycles in which a context event is taken are
not counted. Its counters are kept for simulation only.

The arbiter pops no list while a charge waits on ``charge_i``, and the charge
and the room are written in the cycle the charge is taken. The arbiter's
next pop reads the room in its stage two, at least one cycle later, so every
grant is decided on a room that includes the grants before it. A grant is
never larger than the room, and the other ports only lower the charge, so
the charge of an I/O CQ stays at or below C while C is not lowered.

2.5 Writes and vectors
----------------------

A CQE job takes a free outstanding entry (32 entries, ID ``{MID_CPL, entry}``)
and is presented as one AW of one beat at base + tail x 16 and one W beat with
the strobes of the 16-byte half that holds the CQE. A job can wait for a free
entry past the rise of its function's fence. Its AW and W are then never
shown. The entry is given back and the tag returned on ``tag_free`` as for a
dropped CQE, in a cycle without a write response, so the host master never
sees a new write of a fenced function. After the B response the
tag is returned on ``tag_free`` within 2 cycles, and if the CQ has
interrupts enabled one event goes to the coalescer. An error response pulses
``fatal_valid_o`` for the function, posts ``EVT_CQE_WRITE_ERROR`` with the SQ
identifier in its info field, and still returns the tag, with no vector
event. An error response that arrives while the function is fenced is the
host master's own answer to a write it did not issue, and it only returns
the tag. Tags from the pipeline and from B responses are merged into the
``tag_free`` register in alternate order.

2.6 Coalescing
--------------

Each vector keeps its held count, its tick count and its function in flops,
and the prescaler value at its first held event in the phase RAM. The
prescaler runs free with a period of 38,400 cycles and ticks when it wraps.
An event fires at once when a CQE of the admin CQ raised it, for a vector
with coalescing disabled, when THR or TIME of the function is 0, or when THR
events are already held. Otherwise it is held. A first held event writes the
prescaler value to the phase RAM and sets the tick count to 0, or to 1 when
the prescaler wraps in that cycle.

The time since the first held event is ticks x 38,400 + prescaler - phase.
A vector is due once this reaches TIME x 38,400 - ``LEAD``, with ``LEAD`` =
``NUM_VI`` + 6 cycles. A lead counter runs ``LEAD`` cycles ahead of the
prescaler, modulo 38,400, with a flag that is set while it has wrapped and
the prescaler has not. The vector is then due when its ticks plus the flag
exceed TIME, or equal TIME with the lead counter at or above the phase, so
no adder follows the RAM read. The time scan visits one vector per cycle in
the stages below.

.. list-table:: Time scan
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - S0
     - Phase RAM read at the scan address, function of the vector
   * - S1
     - Ticks the vector will have in S2 compared with TIME (above, equal,
       one below)
   * - S2
     - Phase registered from the RAM and compared with the lead counter,
       held bit read, due flag
   * - S3
     - Fire into the ``vec`` output register

A due vector in S3 waits while the output register is full, and the scan
waits with it. The stages behind it keep their entries, and a tick during
the wait moves the S2 tick compare up by one. ``ready_o`` is low while S3
holds a due vector, so a fire from the scan never meets an event, and a B
response waits until S3 is empty.

Events reach the scan through a register, one cycle late, so that the scan
compares stay off the event path. An event fire drops the entry that S2
found due in the same cycle, from S3. A first held event drops the entry of
its vector that was in S0 or S1 when the phase was written, from S1 or S2.
A function clear drops the entries of its vectors in S2 and S3 at once. No
vector therefore fires on the phase of an earlier hold.

The window of a time fire is given below. It is counted from the B
handshake on ``b_i`` that raised the first held event to the rise of
``vec_valid_o``, while ``vec_ready_i`` stays high and no other message is
sent in the meantime.

.. list-table:: Time fire window at the unit
   :header-rows: 1
   :widths: 30 70

   * - Bound
     - Cycles
   * - Earliest
     - TIME x 38,400 - (``NUM_VI`` + 4)
   * - Latest
     - TIME x 38,400 - 5

Each message sent while the vector is due holds S3 for one cycle, and each
cycle that ``vec_ready_i`` is low while a message waits holds it for one
more, so the fire is later by that many cycles. The 5 cycles left before
TIME units are for the B register of the host master mux (1 cycle) and for
the MSI-X unit, which must raise ``msix_valid_o`` within 4 cycles of the
rise of ``vec_valid_o``, including the wake of its gated clock. This
gives the window of section 6.4 of the specification. The ``vec`` output
register sends one event every 2 cycles at most.

3. Memories
===========

The RAMs of the unit are listed below for the large build. Each sits behind
``hn_ram_1r1w``, which keeps an array of fewer than 4,097 bits in flops of
its own and tiles a larger one from macros.

.. list-table:: RAMs
   :header-rows: 1
   :widths: 22 14 30 34

   * - RAM
     - Size
     - Content
     - Read and written
   * - CQ configuration
     - 514 x 75
     - Base page, size, vector slot, interrupt enable
     - Read at P0, written at P0 by a creation
   * - CQ state
     - 514 x 39
     - Head, tail, phase, list tail, release pending, generation, admin mark
     - Read at P0, written at P2, forwarded at P1
   * - SQ epochs
     - 514 x 5
     - Epoch of each SQ slot, and a bit set from its deletion to its next
       creation
     - Read at P1, written at P2 by an SQ creation or deletion, forwarded
       at P2
   * - CQ generations
     - 514 x 2
     - Generation of each CQ slot, for the give-backs
     - Read when a give-back is taken, written at P2 by a creation,
       forwarded a cycle later
   * - Parked CQEs
     - 1,024 x 105
     - Function, SQ slot, SQ id, CID, status, dword 0, SQ head, SQ epoch
     - Read at P0 by tag, written at P2
   * - Wait-list links
     - 1,024 x 10
     - Next tag of each parked CQE
     - Read and written at P2
   * - Coalescing phase
     - 514 x 16
     - Prescaler value at the first held event
     - Read by the time scan

After reset the CQ state, SQ epoch and CQ generation RAMs are cleared, one
row of each per cycle for ``NUM_VQ`` cycles. ``qevt_ready_o``,
``cq_head_ready_o`` and ``cpl_ready_o`` stay low and ``idle_o`` stays low
until the clear ends, which is well inside the block's initialization of
section 11.1 of the interface specification. The other RAMs are read only
for a CQ or tag written since reset, because the CQ valid and list valid
flops guard them.

The arrays that stay in flops are listed below with the reason for each.

.. list-table:: Arrays in flops
   :header-rows: 1
   :widths: 22 14 64

   * - Array
     - Size
     - Reason
   * - SQ map
     - 514 x 12
     - CQ slot and generation of each SQ slot. The arbiter reads every entry
       on ``sq_cq_o`` in every cycle.
   * - Charges
     - 514 x 11
     - Three ports change up to three CQs in one cycle.
   * - Rooms
     - 514 x 4
     - The arbiter reads every entry on ``cq_room_o``, and three ports write
       in one cycle.
   * - Admin CQ marks
     - 514 x 1
     - Read with the charge by each of the three ports in one cycle.
   * - CQ valid and function
     - 514 x 7
     - A function clear compares the function of every CQ and clears the
       valid bit of each CQ of the function in one cycle.
   * - List valid
     - 514 x 1
     - Read in one cycle for the CQ of the ops-queue head at P0, for the
       walk and at P2.
   * - List heads
     - 514 x 10
     - Read in one cycle for the CQ of the ops-queue head at P0 and at P2,
       and written at P2 and at P3 in one cycle.
   * - Wake bits
     - 514 x 1
     - Set by the three charge ports and cleared by the offer and the
       context events, each for a different CQ, in one cycle.
   * - Parking caps
     - 64 x 33
     - Parking cap, half grant room and cap in force of each function, read
       by the three charge ports in one cycle.
   * - Coalescing
     - 514 x 25 and 64 x 16
     - Held bit, held count, ticks, function and disable bit of each vector,
       THR and TIME of each function. A function clear drops the held events
       of every vector of the function in one cycle.
   * - Outstanding writes
     - 32 x 38
     - Searched for a free entry in one cycle.

A row of the CQ state RAM read for a CQ that was never created is never
written back, because P2 writes the row only for an operation that changes
it on a valid CQ or for the creation.

The SQ epochs and CQ generations are kept in RAMs of one row per slot. The
epoch and generation RAMs (2,570 and 1,028 bits) stay below the macro size,
so the wrapper keeps them in flops, and each epoch row holds the bit of a
deleted SQ. The flop bits of the unit at the large build are counted by
``dv/tb/gen_flop_counts.py`` into ``dv/tb/hn_tb_flops.svh``.

4. Context events and resets
============================

``QEVT_CREATE_CQ`` writes the configuration RAM at P0 and sets head and tail
to 0, phase to 1, the list to empty, the charge to 0 and the room to that of
an empty CQ at P2, where it also advances the generation in the CQ state row
and in the generation RAM. ``QEVT_CREATE_SQ`` writes the CQ slot to the SQ
map at P0, so every later completion of that SQ finds its CQ, and the
generation at P2.
``QEVT_DELETE_CQ`` marks the CQ invalid and starts a flush chain.
``QEVT_DELETE_SQ`` advances the SQ's 4-bit epoch, and a parked CQE of an
older epoch is discarded and its tag freed (section 4.1).
``QEVT_CLEAR_FUNC`` marks every CQ of the function invalid and clears its
held vector events.

A completion for an invalid CQ, a fenced function, an SQ whose deletion has
started or with ``drop`` set writes no CQE and frees its tag at once. A rising fence bit starts a walk
over every CQ, one per cycle, that starts a flush chain on each valid CQ of
a fenced function with parked CQEs. Several functions can be walked at once.
The walk takes ``NUM_VQ`` cycles (514 in the large build), and each parked
CQE then takes 3 cycles on its CQ's chain. A release chain on a fenced CQ
frees its CQEs in the same way.

4.1 SQ deletion
---------------

A deleted SQ's parked CQEs must leave without a head update, because the
deletion waits for every command of the SQ and the host may never reap the
CQ. The deletion reads the SQ's CQ from the SQ map at P0. At P2, if that CQ
is valid, not fenced and has parked CQEs, it notes the list tail as the stop
tag and starts a rotate chain. Each pass pops the list head and either frees
its tag (older SQ epoch) or links it at the tail again. The chain ends after
the pass that pops the stop tag, so every CQE parked before the deletion is
visited once and the survivors keep their order. A pass takes 3 cycles, so
a list of N CQEs is rotated in about 3 x N cycles.

The deletion also marks the SQ's row of the epoch RAM at P2, and the next
``QEVT_CREATE_SQ`` of the slot clears the mark. The commands of the SQ still
held by the tracker or the back end complete after the ``QEVT_DELETE_SQ``,
because the deletion waits for them, and their completions are dropped at
P2 with their tags freed, as section 9.7 of the interface specification
requires. The ``cpl_delete_late`` test sends completions on both sides of
the deletion.

From the admission of the deletion to the end of its chain,
``qevt_ready_o`` and ``cpl_ready_o`` are held low, so no new CQE is parked
among CQEs that are still to be rotated, and only one rotation runs at a
time. A release chain on the rotating CQ requeues itself without popping
until the rotation ends, and a head update keeps its normal meaning. If the
CQ is deleted or fenced during the rotation, the chain ends and the flush
frees the rest.

Once the rotation of a deletion has ended, no CQE parked before the deletion
of its SQ slot is left on the wait list of a valid CQ of an unfenced
function. A deletion whose CQ is deleted or fenced starts no rotation, and
the flush of that CQ frees the CQEs instead, before they can be posted. Every
parked CQE that a rotation or a release compares was therefore parked at the
current epoch of its SQ or, during the rotation of its own deletion, at the
one before. The 4-bit epoch cannot wrap between the park and the comparison,
however often the slot is deleted and created again. The rule holds under
the host and firmware rules below.

- A CQ is deleted only after every SQ that completes into it.
- An SQ slot is created again only after its deletion has ended, and no
  completion of the deleted SQ arrives after that.
- A function is cleared, and its fence falls, only when none of its CQs has
  parked CQEs. A CQ or SQ of a fenced function is not created.
- A CQ slot is created only when the wait list of the earlier CQ in the
  slot is empty.

The table below lists the checks of the rule.

.. list-table:: Checks of the deletion rule
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Scope
   * - ``a_no_stale_parked``, ``a_no_stale_post`` (``hn_cpl_engine_cq``)
     - Every simulation of the unit, alone or in the whole design
   * - ``cpl epoch_bmc`` (``make formal``)
     - Bounded proof of the same two properties, depth 17, at small sizes
       (``doc/formal.rst``, section 2)
   * - ``cpl_delete_cycle`` (``make test``)
     - One SQ slot deleted and created again 20 times with CQEs of the SQ
       parked each time, and each deletion frees exactly those CQEs

5. Ordering and collisions
==========================

The outcomes below hold inside the unit.

.. list-table:: Collisions
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - Head update and a CQE being parked on one CQ
     - Applied in P2 order. A CQE tested after the head sees the space, and
       a CQE parked before it is released by the chain it starts.
   * - Two CQEs to one CQ back to back
     - Consecutive tails and correct phase, with no stall
   * - New CQE for a CQ with parked CQEs and room
     - Parked behind them, so CQEs of one CQ are written in order
   * - Context event and other inputs in one cycle
     - The context event goes first
   * - SQ deleted while its CQEs are parked
     - The CQEs are discarded by a rotation of the wait list and their tags
       freed at once. The other CQEs keep their order.
   * - Release and rotation on one CQ
     - The release waits on the ops queue until the rotation ends
   * - Release and flush chains on one CQ
     - Both pop the current head, so every parked CQE leaves once

6. Idle
=======

``idle_o`` is 1 when the RAM clear after reset has ended, no operation is
in P1, P2 or P3, the ops queue, the
freed-tag queues and the ``tag_free`` register are empty, no CQE write is
queued, presented or outstanding, no vector event is held or presented, no
fence walk is running or requested, no SQ deletion is running, and every
fence edge has been seen, and no wake bit is set or offered.
Parked CQEs do not keep the unit awake, because only a head update, a fence
or a context event can move them, and each of those wakes it.

7. Timing
=========

The timing of the unit is given in ``doc/timing.rst``. A flush on its turn
lets the ops queue go while it waits for queue places, which puts the walk
pointer, the walk lookup and the ops-queue admission on the path to
``cpl_ready_o``.

8. Not built
============

The items below are not built.

- The SQ epoch has 4 bits and is not made wider. It is exact only because
  no CQE outlives a deletion of its SQ slot on a CQ that can post it
  (section 4.1). That rule is proved to a bounded depth and checked in
  simulation, and has no unbounded proof.
- Completion inputs wait while head updates arrive in every cycle.
- Completions of every CQ wait while an SQ deletion rotates a wait list.
- The wait-list heads and list valid bits stay in flops. A RAM would need a
  read of the head for the ops-queue head a cycle ahead of admission, and
  one write port for the P2 and P3 writes.
- The SQ map stays in flops, because the arbiter reads every entry.
