==================================
Heuchera-NVMe SQ Arbiter
==================================

1. Structure
============

The arbiter (``hn_sq_arbiter``) alone owns the SQ tail, the SQ fetch head and
the listed bit of every VQ slot. One list pipeline of two stages decides list
membership and makes every grant. A selection front end of two stages
(``hn_sq_arbiter_select``) picks the function and the class whose list the
pipeline pops next, and keeps the credits, the settings and the holds. The
arbiter runs on the fetch clock enable, shared with the fetch unit. The unit
is built from the parts below.

.. list-table:: Parts
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Content
   * - ``hn_sq_arbiter``
     - Tail event queue, list stage one and the choice of its operation
   * - ``hn_sq_arbiter_stage2``
     - List stage two: stage registers and forwarding, slot flags, burst
       size, pop outcome and the writes of slot, link and list state
   * - ``hn_sq_arbiter_lists``
     - List heads, tails and valid bits, deleted slots still listed
   * - ``hn_sq_arbiter_rams``
     - Slot and link RAMs with the forwarding of their writes
   * - ``hn_sq_arbiter_select``
     - Function and class selection, credits, settings, function holds
   * - ``hn_sq_arbiter_hold``
     - Held and turn bits of the parking cap, wakes of CQs and their
       put-backs
   * - ``hn_sq_arbiter_unlink``
     - Pending unlink marks of a function clear and their scan
   * - ``hn_sq_arbiter_limit``
     - SQ fetch limit of stage two, limit bits of the SQs held for it and
       their put-backs
   * - ``hn_sq_arbiter_out``
     - Grant, reservation, charge and credit registers
   * - ``hn_sq_arbiter_pkg``
     - Class and operation types

The pipeline takes one operation a cycle from four sources, in the priority
order below. Context events are never held, so ``qevt_ready_o`` is a
constant 1 once reset has ended. Tail events wait in a two-entry queue whose
ready depends on its own fill level only.

.. list-table:: Operations of the list pipeline
   :header-rows: 1
   :widths: 12 18 70

   * - Priority
     - Operation
     - Effect in stage two
   * - 1
     - Create SQ
     - Tail and fetch head 0, valid, not dead, not listed, function recorded.
       The class is admin, the QPRIO class when ``func_wrr`` is set, or
       medium otherwise.
   * - 1
     - Delete SQ
     - The slot is marked dead. ``unlinked`` is sent at once if the slot is
       not listed, or when it is popped.
   * - 1
     - Clear function
     - Every list of the function is emptied, and every slot of the function
       is made unlisted and invalid, in one cycle.
   * - 2
     - Pop
     - The head of one list is granted, moved to the list tail, or discarded
       (section 4).
   * - 3
     - Put-back
     - A slot held aside by the parking cap, put back by a wake of its CQ
       (section 5), or held aside by the fetch limit and put back after a
       release of its fetch slots (section 6). Its held bit is cleared, and
       it is pushed on its list when it is valid, live, unlisted and its
       tail differs from its fetch head. Put-backs of wakes go first.
   * - 4
     - Tail event
     - The tail is written. A valid, live, unlisted slot that is not held
       aside and whose new tail differs from its fetch head is pushed on its
       list. A held slot keeps its new tail and is listed again only by a
       put-back.

2. Pipeline
===========

The stages are listed below. Stage one reads the slot flags from flops and
registers them, and starts the read of the slot row (tail, fetch head, size
and qid) in the slot RAM. Stage two writes the flags and the whole row back.
When stage two writes the same slot in the cycle of a stage one read, its
flags and its row are registered and used in place of the flags and the RAM
data in the next cycle, because the RAM returns the old row on that
collision. A function clear in stage two is registered in the same way and
clears the listed and valid bits of a slot of that function when the slot
reaches stage two. An operation therefore always sees the state left by the
one before it. No result of stage two reaches the stage one read in the same
cycle, so the burst size stays off the flag and RAM address paths.

.. list-table:: Pipeline stages
   :header-rows: 1
   :widths: 15 85

   * - Stage
     - Work
   * - Select
     - Deficit round robin over the ready functions (section 3), registered
       as the pick.
   * - Class
     - Admin, urgent or weighted class of the picked function, registered as
       the pop request. The function is held from here on.
   * - One
     - Operation select. Slot flags, slot RAM and link RAM are read with
       the slot. For a pop the slot is the list head. A pop of an empty list
       waits one cycle while stage two holds a tail event, which may push
       onto that list, and tail events wait with it.
   * - Two
     - List heads and tails are read, the burst size is computed, and slot
       and list state are written. Grant and reservation are loaded
       together. The credit of the grant is taken in the next cycle.

A tail event that makes an SQ ready reaches ``grant_valid_o`` 7 cycles after
its handshake (queue, stage one, stage two, select, class, stage one, stage
two) when no other operation is in the way, and the fetch unit's AR leaves
the host master mux 3 cycles later. Only one pop is in flight at a time, and a pop
enters stage one only when the grant, reservation and charge registers are
free or being taken, so a grant can be made every 3 cycles.

3. Function and class selection
===============================

A function is ready when it is fetch-enabled, not held, below its fetch
limit (``fetch_room``), and has either a non-empty I/O list and
``func_room`` or a non-empty admin list and ``func_admin_room``. The unit
takes ``func_room`` only where the fetch unit's ``dest_room.io`` is set and
``func_admin_room`` only where ``dest_room.admin`` is set, so a destination
whose consumer stops taking commands stops the grants of its own lists and
no other (fetch unit page, section 6). Stage two reads the same rooms. Every
function has a credit in SQEs. The ready functions with positive credit are
taken in round robin after the last one granted. When no ready function has positive credit, every function with a
listed SQ gets its quantum of 8 times its weight (a weight of 0 acts as 1),
and the credit is capped at two quanta. The refill is applied in the cycle after it
is decided, and a grant subtracts its count in the cycle after the grant. A
function that had no listed SQ in the cycle before holds exactly one quantum,
so it can be taken as soon as an SQ of it is listed.

A function is held from the cycle its pop request is formed until 4 cycles
after the tracker takes the reservation. This covers the two registers of the
tracker's room signals and the select stage, so a function is never granted
on a room signal that does not yet show its last reservation. It also covers
``fetch_room``, which shows a grant from the second cycle after the grant is
loaded (section 5 of the fetch unit page). A pop that ends without a grant
releases the hold at once.

A function at its fetch limit is not ready, so it takes no turn and does not
block the refill of the others. It keeps its credit and is refilled, up to
two quanta, like every function with a listed SQ. The class stage checks
``fetch_room`` again, with the hold, before it forms the pop request.

Inside the function the admin list goes first when ``func_admin_room`` is
set. With ``func_room`` set the urgent list goes next, then the high, medium
and low lists by weighted round robin, each class keeping the turn for
HPW + 1, MPW + 1 or LPW + 1 grants. Under plain round robin every I/O SQ sits
on the medium list, so the same logic serves both modes.

The settings below apply after reset until firmware writes them.

.. list-table:: Reset values of the arbitration settings
   :header-rows: 1
   :widths: 30 20 50

   * - Setting
     - Reset value
     - Use
   * - Weight
     - 1
     - Quantum of 8 x weight SQEs
   * - Arbitration burst
     - 3
     - A grant holds at most 2^burst SQEs, and 8 from a burst of 3 up
   * - HPW, MPW, LPW
     - 0
     - Grants per turn minus one

4. Grants
=========

A pop of slot s from list L of function f ends in one of the outcomes below.

.. list-table:: Pop outcomes
   :header-rows: 1
   :widths: 40 60

   * - Condition
     - Outcome
   * - s is dead, invalid, or owned by another function
     - Discarded, listed bit cleared, ``unlinked`` sent when dead
   * - The room of the CQ of s is 0, for an I/O or the admin list
     - Removed, listed bit cleared, held bit set, no grant
   * - Drain pop, or f not fetch-enabled, or room gone
     - Moved to the tail of L, no grant
   * - Fetch head equal to tail
     - Removed, listed bit cleared, no grant
   * - s holds FETCH_SQ fetch slots or more
     - Removed, listed bit cleared, held and limit bits set, no grant
   * - Otherwise
     - Granted, fetch head advanced, moved to the tail of L when entries
       remain, removed otherwise

The count is the smallest of 8, 2^burst, the entries from the fetch head to
the tail or to the end of the queue, the entries to the next 64-entry (4 KiB)
boundary, 1 for the admin class, and the room of the CQ for an I/O class.
The new fetch head wraps to 0 at the queue size. The reservation and the
charge carry the same count. The grant carries the CQ slot and its
generation, which the fetch unit gives back with any reservation it
returns, and the charge carries the CQ slot.

A grant leaves stage two charged and not stale. While it waits in the grant
register, a ``QEVT_CREATE_CQ`` of its CQ slot clears its charged bit, and a
``QEVT_CREATE_SQ`` or ``QEVT_DELETE_SQ`` of its SQ slot or a
``QEVT_CLEAR_FUNC`` of its function sets its stale bit. An event in the
cycle in which the grant is loaded counts as well, because the fetch unit
sees the grant only from the next cycle and marks only the grants it takes
in the cycle of the event. These two bits are the only fields of a grant
that change while it is offered.

The CQ of s and its generation are looked up in stage one from ``sq_cq_i``
and registered, and
its room on ``cq_room_i`` is read in stage two, in parallel with the slot
RAM read. The room limits the burst size before the compare with the
entries available, so it adds nothing after the RAM read. The charge of a
grant is presented on ``charge_o`` from the cycle after the grant, and no
pop enters stage one until it is taken. The completion engine writes the
room with the charge, so the next pop of any SQ of that CQ, which reads the
room in its stage two, sees the grant. The room is what keeps the charge of
a CQ at or below its cap, and the held bit only spares the function the
turns of an SQ that could not be granted. The admin SQ is held and put back
in the same way. Its grant is always of 1, so a room of 1 or more lets it
through. The hold is recorded at the end of the cycle in which stage two
reads the room of 0. A slot held aside is on no list, and tail events do
not push it, so it costs no pop until a wake of its CQ puts it back.

The SQ limit is checked in stage two, because the slot of a pop is known
only from its list head. Stage two counts the fetch slots whose valid bit on
``slot_sq_i`` is set and whose SQ slot is s, and compares the count with
FETCH_SQ (``cfg_fetch_sq_limit_i``). A FETCH_SQ of 0 or above 16 sets no
bound. The count is exact, because a pop enters stage one only when the
grant before it is being accepted or already was, and the fetch unit records
an accepted grant by the next cycle. The check comes after the other
outcomes, so only a pop that would otherwise be granted is stopped by it.

A pop stopped by the SQ limit holds s aside as the parking cap does, and
also sets its limit bit. It costs f that turn and no credit. The admin,
urgent and other lists of f go on without s, and a function whose SQs are
all held aside has no listed SQ and takes no turn. The limit bit keeps s out
of the wakes of CQs, and s is put back after one of its fetch slots is
freed (section 6). The limit bit is cleared wherever the held bit is, by a
put-back, a deletion, a creation or a function clear.

A deleted slot that is still listed waits for a pop. Because its function
may no longer be selected, a function holding such a slot (counted per
function) is picked for drain pops whenever no function has credit to be
served. A drain pop rotates its list by one and never grants. A function clear
marks its dead, listed slots for an unlink report. A scan looks at one group
of 32 slots a cycle, sends one report a cycle when stage two sends none, and
moves to the next group when the group is empty.

5. Wakes of CQs
===============

The completion engine offers the slot of a CQ whose room went from 0 to
above 0 on ``cq_wake_i`` (valid and ready). The arbiter keeps a held bit, a
turn bit and a match bit per SQ slot, in flops because a wake compares every
slot in one cycle. It is ready for a wake when it serves none and no
put-back of the last one waits in its queue or is in stage two, so the held
bits it compares show every earlier put-back. A wake goes through the steps
below.

.. list-table:: Steps of a wake
   :header-rows: 1
   :widths: 15 85

   * - Step
     - Work
   * - Take
     - The slot is registered in the cycle of the handshake.
   * - Match
     - In the next cycle the slot is compared with the CQ slot of every SQ
       slot on ``sq_cq_i``, and the held slots without the limit bit that
       match are registered as the match bits. When every one of them has its turn bit set, those
       turn bits are cleared.
   * - Put-back
     - One matching slot a cycle is put into a queue of two, while
       ``cq_room_i`` of the woken CQ is above 0. Slots with a clear turn bit
       go first, then those with it set, each group in slot order.
   * - End
     - The wake ends in the first cycle in which no matching slot is left or
       the room is 0. Slots it did not reach stay held for the next wake of
       the CQ.

The queue feeds list stage one as its third source, after context events
and pops, so a pop never waits for a put-back and the pick of the next one
never waits for the pipeline. The pick looks at the held and matching slots
split by turn bit, in groups of 32 slots (34 groups in the large build). It
takes the first group with a candidate and the first candidate in it.

A slot that is deleted, created or cleared with its function after the match
leaves the match, and only slots still held are picked, so no slot is put
back by the wake of a CQ it no longer belongs to. A put-back that meets a
deletion or a function clear of its slot in the pipeline finds the held bit
cleared in stage two and pushes nothing.

The turn bit of an SQ is set when it is granted and cleared when it is
created. SQs that share a CQ at its cap therefore take the rooms that open in
turn, as long as each room opens after all of them are held again. A wake
puts back every matching SQ while the room is above 0, because the room
falls only once the first of them is granted. The others are held again at
their next pop, each at the cost of one turn of its function.

The cycles of a wake that meets no other wake are listed below, counted from
the first cycle R in which the room of the CQ is above 0.

.. list-table:: Cycles of a wake
   :header-rows: 1
   :widths: 15 85

   * - Cycle
     - Event
   * - R
     - The room and the room event of the charge unit are registered
   * - R + 1
     - The wake bit is set
   * - R + 2
     - The group of the next wake bit is registered
   * - R + 3
     - The wake is offered and taken
   * - R + 4
     - Match
   * - R + 5
     - The first put-back is picked
   * - R + 6
     - The put-back enters list stage one
   * - R + 7
     - Stage two pushes the SQ on its list
   * - R + 8
     - The SQ is on its ready list

A pop in list stage one delays the put-back by a cycle. In the whole design a
stopped fetch clock starts the cycle after the wake is offered, which adds
one more. The arbiter unit test ``sqa_park_cap`` (``make test``) times the
wakes that meet no other wake, with the completion engine's wake bits in
the testbench and its room events registered with the rooms as the charge
unit does, and fails any wake above the 16 cycles of section 6.3 of the
interface specification.

6. Put-backs after the fetch limit
==================================

The SQs held aside by the fetch limit are put back by ``hn_sq_arbiter_limit``
from a pending bit per SQ slot. The unit registers ``slot_sq_i`` every cycle.
A fetch slot whose valid bit was set in the cycle before and is clear now
has been freed, and the pending bit of the SQ slot it held is set. At most
two fetch slots are freed in one cycle. The hold of stage two clears the
pending bit of its slot, and wins over a set in the same cycle, because a
fetch slot seen free in that cycle was freed before the count that the hold
was decided on.

Every fetch slot that stage two counted for the hold is freed in or after the
cycle of the hold, and is seen freed from the next cycle, so each SQ held
for the limit gets a pending bit once the first of those slots is freed.
The pending bits of slots with the limit bit set are searched in groups of
32, and the first is loaded into a put-back register, which clears its
pending bit. List stage one takes the register as its third source, after
the put-backs of wakes. A put-back whose slot is no longer held, because it
was deleted, created or cleared meanwhile, pushes nothing.

The cycles of a put-back that meets no other operation are listed below,
counted from the cycle F in which the fetch unit frees the slot.

.. list-table:: Cycles of a put-back after the fetch limit
   :header-rows: 1
   :widths: 15 85

   * - Cycle
     - Event
   * - F
     - The last SQE or the give-back of the fetch slot is loaded
   * - F + 1
     - The slot is seen freed and the pending bit is set
   * - F + 2
     - The put-back register is loaded
   * - F + 3
     - The put-back enters list stage one
   * - F + 4
     - Stage two pushes the SQ on its list
   * - F + 5
     - The SQ is on its ready list

The put-back does not wait for the count of the SQ to fall below FETCH_SQ.
An SQ still at its limit when it is popped again is held aside again, which
happens at most once for each fetch slot of it that is freed. A new FETCH_SQ
applies to an SQ held for the limit at its next pop after a put-back, so a
raised limit reaches an SQ whose read the host holds only when one of its
slots is freed.

7. Memories
===========

The arrays are listed below for the large build (514 slots, 64 functions).

.. list-table:: Arrays
   :header-rows: 1
   :widths: 30 20 50

   * - Array
     - Size
     - Kind
   * - Slot rows (size, qid, tail, fetch head)
     - 514 x 46
     - 1R1W, read in stage one, written in stage two
   * - Ready-list links
     - 514 x 10
     - 1R1W, written in stage two, read in stage one
   * - Function, class
     - 514 x 9
     - Flops
   * - Valid, dead, listed, unlink pending, held
     - 514 x 5
     - Flops
   * - Turn, match
     - 514 x 2
     - Flops
   * - Limit, pending
     - 514 x 2
     - Flops
   * - Fetch slots seen in the cycle before
     - 16 x 11
     - Flops
   * - Put-back queue
     - 2 x 10
     - Flops
   * - Charge register
     - 1 x 20
     - Flops: CQ slot, function, count
   * - List head, tail, valid
     - 320 x 21
     - Flops
   * - Credits, settings, class turns
     - 64 x 60
     - Flops

No RAM content is trusted after reset. A link is read only for a listed slot
and a row only for a created one. A tail event to a slot that was never
created writes back an undefined row, which its create overwrites. The flags
stay in flops because a function clear changes every slot of the function in
one cycle.

8. Ordering and collisions
==========================

Operations on one slot take effect in the order they enter stage one. Slot
state written in stage two is forwarded to the next operation on the slot,
and a link written in stage two is forwarded to a read of the same address
in stage one. A pop of an empty list does not enter stage one in a cycle in
which stage two holds a tail event, because that event may push onto the
list. No tail event enters in that cycle either, so the pop enters in the
next one with the list head written. A tail event that meets the grant of
the last entries of its SQ sees the new fetch head and pushes the SQ again. Two tail events to one empty
SQ push it once, because the second sees the listed bit. Every valid,
live slot whose tail differs from its fetch head is listed. This invariant
is asserted on every write of stage two, which is the only place a tail, a
fetch head or a listed bit changes, because the pointers sit in RAM. A
function clear only drops valid bits, which keeps it. A slot held aside by
the parking cap is the one exception. It is valid and live with entries but
not listed, and its held bit is set instead. Every valid, live slot with
entries is therefore listed or held, and never both.

A deletion of a held slot sends ``unlinked`` at once and clears its held
bit, as for any slot that is not listed. A function clear clears the held
bits of the function with its listed bits. Both take the slot out of a wake
in progress (section 5). A hold decided in the cycle in which a wake is
taken is seen by that wake's match in the next cycle.

9. Idle
=======

``idle_o`` is high when every ready list is empty, the tail queue, both
pipeline stages, the pick, the pop request, the grant, reservation, charge
and unlink registers are empty, no unlink report is pending, no function is
held, no wake is served or has a put-back queued or in stage two, and no
SQ held for the fetch limit has its pending bit set or waits in the
put-back register. A slot held aside does not keep the unit awake, because
the top starts the fetch clock while ``cq_wake`` is valid, and the fetch
unit, which shares the clock enable, is not idle while a fetch slot that
would put back an SQ is held. A listed SQ keeps the unit awake even while
its function has no room, because a change of room does not wake the unit.

10. Not built
=============

The class weights count grants, not SQEs. The turns of SQs that share a CQ
at its cap are kept only among the SQs held when a wake matches. An SQ that
is still on its list when the room opens again, because it was granted and
not yet popped since, can take that room before the SQs put back behind it.
The cross-function part of ``func_room`` (the free tags of the pool) can lag by the tracker's latency
when two functions are granted within it, because the hold covers only each
function's own reservations.

The timing of the unit is given in ``doc/timing.rst``. A path runs from
``cq_room_i`` through the burst size to a list head. When the unit is
synthesized alone, ``cq_room_i`` starts at the input delay of a port, while
in the whole design it leaves flops of the completion engine.
