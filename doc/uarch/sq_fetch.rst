==================================
Heuchera-NVMe SQ Fetch
==================================

1. Structure
============

The fetch unit (``hn_sq_fetch``) has 16 fetch slots. A slot is taken when a
grant is accepted and freed when every SQE of its read has been handed to the
tracker, or dropped with its reservation given back. Each slot owns 512 bytes
of the landing buffer, so every R beat is accepted in the cycle it arrives.
The unit also keeps the base address and size of every SQ and the consumed
head of every SQ, which it alone writes. It counts the slots that each
function holds and tells the arbiter which functions and SQs have reached
their fetch limits (section 5), so that a read the host holds leaves slots
for the other functions, and does the same for the admin and I/O
destinations (section 6).

A slot moves through the states below.

.. list-table:: Fetch slot states
   :header-rows: 1
   :widths: 15 85

   * - State
     - Meaning
   * - Free
     - No read
   * - Address
     - Grant accepted, read address being formed or presented
   * - Read
     - AR issued, beats landing
   * - Landed
     - Every beat in, waiting for its turn to hand off
   * - Hand-off
     - SQEs being read from the landing buffer and sent
   * - Release
     - Reservation release or error report waiting for its output register

2. Pipeline
===========

2.1 Read issue
--------------

A grant is accepted when a slot is free, the address stages are empty and no
queue creation writes the base RAM in that cycle. The base RAM is read in the
accept cycle, the address is formed in the next, and the AR is presented from
a register in the cycle after. The AR carries ID ``{01, 0, slot}``, the
address base + head x 64, a length of 2 x count - 1 beats and the function.
From the grant handshake to ``ar_valid_o`` takes 2 cycles, and a grant can be
accepted every 3 cycles.

The fence and the stale flag (section 4) are checked in the first cycle the
AR would be presented. A fenced or stale read is never presented, and its
slot goes to Release with the whole count. Once presented, the AR is held
until taken.

2.2 Landing
-----------

R beats are registered and written in the next cycle to the bank of their
beat parity. The beat count of the slot gives the row. A read becomes Landed
two cycles after its last beat is taken.

2.3 SQE hand-off
----------------

A landed slot may be handed off once its predecessor of the same SQ has been
freed and the tracker's dispatch queue of its destination has a free place
(section 6). The hand-off serves one slot at a time. Of the slots that may
go, it takes the first in slot order after the slot it took last, wrapping
from 15 to 0, so a slot that may go waits for at most one read of each
other slot. A slot whose destination runs out of places part way through
its read is parked: it goes back to Landed with the position of its next
SQE, and the hand-off takes another slot. A parked slot resumes from that
position when it is taken again. A slot whose error flag, stale flag or
function fence was set in the cycle before may go without a place, because
its SQEs are dropped, so a function reset never waits for a stopped
destination to take its fetch slots. Its commands already in a dispatch
queue behind another function's command are dropped only as they reach the
head (interface section 11.3).

Each SQE needs its low half from bank 0 and its high half from bank 1.
A half is read in any cycle in which its bank takes no beat, and it is
captured into the output register the cycle after. An SQE therefore leaves
every 2 cycles when no beat is in the way, and the first SQE of a read is
presented on ``sqe_o`` 3 cycles after its slot is taken. Before each SQE the
slot's error flag, stale flag, function fence and the places of its
destination are checked. A slot with no place left is parked. If any flag
or the fence is set, the rest of
the read is dropped and the count not yet sent is given back on ``rsv_rel``,
with the CQ slot and generation that the grant named and the charged bit of
the slot (section 4).
A read with an error response drops all its SQEs and posts
``EVT_SQE_FETCH_ERROR`` with the qid and a one-cycle ``fatal`` pulse. An
error beat that lands while the function is fenced is the host master's own
answer to a read it did not issue, so the SQEs are dropped and their
reservations given back without the event or the pulse.

The wait of a slot is counted from the first cycle it may go to the cycle it
is taken, and starts again in any cycle in which its destination has no
place. A read of n SQEs keeps the hand-off for 2n + 1 cycles from the
cycle it is taken to the cycle the next read can be taken, and a dropped read
for no longer. With at most 15 reads ahead, the wait is at most
15 x (2N + 1) cycles, where N is the largest count of a read
(``MAX_BURST_SQE``, 8). The bound does not depend on the slot number. It
leaves out the cycles in which the hand-off is held, which are the cycles in
which a half of the current SQE is still needed and is not read. A half is
not read while the SQE register is full and ``sqe_ready_i`` is low, or while
a beat is written into its bank. Each cycle that the tracker holds the SQE
register therefore adds one cycle to the wait.

A beat holds an SQE for at most one cycle when the beats of different reads
are not interleaved, because the banks are then written in turn. When they
are interleaved, a run of beats into one bank can hold an SQE for up to 15
cycles, one beat from each other slot, because every slot writes its two
banks in turn. With ``sqe_ready_i`` high and beats not interleaved, a read of
n SQEs therefore keeps the hand-off for at most 3n + 1 cycles, and the first
SQE of the read that waited is presented at most 4 cycles after it is taken.
The figures of the bound are listed below.

.. list-table:: Hand-off wait of a slot that may go
   :header-rows: 1
   :widths: 60 40

   * - Case
     - Cycles
   * - Hand-off of one read of n SQEs, held cycles left out
     - 2n + 1
   * - Wait, held cycles left out
     - 15 x (2N + 1) = 255
   * - Wait with ``sqe_ready_i`` high and beats not interleaved
     - 15 x (3N + 1) = 375
   * - Last beat taken to first SQE on ``sqe_o``, same case
     - 2 + 375 + 4 = 381

The assertion ``a_hand_bound`` checks the wait with held cycles left out,
with a counter per slot. The ``sqf_hand_bound`` test keeps every slot
landing reads with ``sqe_ready_i`` high and the beats of each read sent
together, and checks that the first SQE of every read is presented within
381 cycles of its last beat, or of the last SQE of its predecessor when that
comes later.

3. Memories
===========

The arrays are listed below for the large build.

.. list-table:: Arrays
   :header-rows: 1
   :widths: 30 20 50

   * - Array
     - Size
     - Kind
   * - Landing buffer
     - 2 banks of 128 x 256
     - One-port, bank 0 even beats, bank 1 odd beats
   * - Base page and size
     - 514 x 64
     - One-port, written at create, read at grant
   * - Consumed head
     - 514 x 12
     - Flops, registered read on ``chead_rd``
   * - Slot records
     - 16 x 90
     - Flops
   * - Function slot counts and fetch room
     - 64 x 6
     - Flops

Landing rows are read only after the slot's beats have been written. The base
RAM is read only for a slot created since reset.

4. Ordering and collisions
==========================

Reads of one SQ are chained in grant order. Each new slot records the
youngest slot of its SQ still held as its predecessor, and may hand off only
once that slot has been freed. Both hand-off and consumed head updates are
therefore in grant order per SQ. When the last SQE of a slot is captured, the
consumed head of its SQ is written with the fetch head after the read, so it
covers only entries that have landed.

A creation, deletion or function clear that names a held slot's SQ or
function marks it stale, and so does one that names the SQ or function of a
grant accepted in its cycle. A grant that arrives with its ``stale`` bit set,
because the arbiter held it at such an event, is stale from the start. A
stale slot still lands its beats, then drops its SQEs and gives its
reservation back, and it never writes the consumed head.
A creation in the same cycle as a slot's last SQE wins the consumed head
write.

Each slot has a charged bit, taken from the grant's ``charged`` bit when the
grant is accepted. A ``QEVT_CREATE_CQ`` clears it in every held slot whose
grant names the created CQ slot, and in a slot whose grant is accepted in the
cycle of the creation. The ``rsv_rel`` output register copies the bit when it is loaded and clears
its copy at such a creation while it waits for ready. A give-back taken in
the cycle of the creation keeps its bit, because the completion engine
applies it before the creation sets the charge to 0. The bit is the only
field of ``rsv_rel`` that changes while it is offered, and it only falls. The
tracker does not read it. The cases below are checked by the ``sqf_charged``
test.

.. list-table:: Charged bit of a give-back at a creation of its CQ slot
   :header-rows: 1
   :widths: 60 40

   * - Give-back
     - Charged
   * - Taken one or two cycles before the creation
     - 1
   * - Taken in the cycle of the creation
     - 1
   * - Taken one or two cycles after the creation, offered meanwhile
     - 0
   * - Of a read held at the creation, or of a grant accepted in its cycle
     - 0
   * - Of a grant that arrives with ``charged`` at 0
     - 0
   * - Naming another CQ slot
     - 1

The consumed head read (``chead_rd_slot_i`` to ``chead_rd_o``) is a
514-to-1 selection into the ``chead_rd_o`` register, so the slot input has the
cycle less its input budget and the output leaves a flop. The value is that
of the cycle in which the slot was presented. An update of the same slot in
that cycle is seen one read later. The consumed head only advances, so a
CQE never reports a head beyond the entries that have landed.

The timing of the unit is given in ``doc/timing.rst``.

A beat and a hand-off read never meet on one bank. The beat takes the bank,
and the hand-off reads the other half in that cycle (section 2.3).

5. Slot limits
==============

Two limits from ``FW_SLOT_LIMIT`` (section 9.13 of the interface
specification) bound the slots of one function and of one SQ. Both steer the
arbiter's choice before a grant is made. The fetch unit never refuses a
grant for a limit, because a grant waiting in the arbiter's grant register
would hold back the grants of every other function. ``grant_ready_o`` is
therefore the same as without the limits.

A slot counts against its function and its SQ from the cycle its grant is
accepted until the cycle it becomes Free, whatever the path. The paths that
free a slot are listed below.

.. list-table:: Release of a slot's counts
   :header-rows: 1
   :widths: 35 65

   * - Path
     - Cycle the slot is freed
   * - Hand-off
     - The last SQE of the read is captured into the SQE output register
   * - Release (Release state)
     - The give-back is loaded into the ``rsv_rel`` register, and the error
       event into its register when the read has one to report

A slot enters Release when a stale or fenced read is dropped in the first
cycle its AR would be presented, or when the hand-off finds a landed read
stale, fenced or in error. Release is left in slot order, one slot a cycle,
when the output registers it needs are free or being taken. A slot can
therefore wait in Release from one cycle upwards, while the ``rsv_rel`` or
event register is full or a slot of lower index is in Release, and it keeps
counting meanwhile. It is freed when its give-back is loaded, not when the
tracker takes it. A stale slot keeps counting until its beats land. A read
the host holds for an SQ that is then deleted and created again therefore
counts against the new SQ of that slot until the host answers it. Function
clears and creations change no count.

The function limit is kept by a count per function (0 to 16) and the level
``fetch_room_o``, one bit per function. The count rises when a grant is
accepted and falls by one for each slot of the function freed in the cycle.
Two slots can be freed in one cycle, one by the hand-off and one by the
release. The level is registered from the count, plus one when a grant of
the function is offered on ``grant_i`` and not yet accepted, compared with
the limit. It is 1 when FETCH_FUNC is 0 or above 16, and otherwise when that
sum is below FETCH_FUNC. The offered grant is counted so that a grant that
waits in the arbiter's grant register is seen without a gap until its slot
counts it.

The SQ limit is applied in the arbiter's list stage two, which needs the SQ
of every slot held. The unit shows it on the level ``slot_sq_o``, a valid
bit and the SQ slot of each fetch slot, from the slot records. The valid bit
is set while the slot is not Free. A slot stays Free for at least the cycle
after it is freed, so the arbiter sees every release as a valid bit that
falls, and puts back an SQ held aside for the limit from it.

The timing of the limits is listed below for a grant loaded into the
arbiter's grant register at the end of cycle G, accepted in cycle A and
freed in cycle F.

.. list-table:: Timing of the limits
   :header-rows: 1
   :widths: 45 55

   * - Event
     - Seen by the arbiter
   * - The grant waits in the grant register
     - In ``fetch_room_o`` from G + 2, as an offered grant
   * - The grant is accepted
     - In ``fetch_room_o`` without a gap, and in ``slot_sq_o`` from A + 1
   * - The grant is made stale in the register or in its slot
     - No change. It counts until its slot is freed.
   * - The slot is freed
     - In ``slot_sq_o`` from F + 1 and in ``fetch_room_o`` from F + 2. An
       SQ held aside for the limit is on its list again from F + 5.
   * - ``FW_SLOT_LIMIT`` is written
     - FETCH_SQ from the cycle after the write, FETCH_FUNC in
       ``fetch_room_o`` one cycle later

The arbiter holds a function from its pop request until at least G + 5
(section 3 of the arbiter page), so its next pop request always sees its
last grant in ``fetch_room_o``. A pop reaches stage two only after the grant
before it has been accepted, so ``slot_sq_o`` holds every earlier grant when
stage two reads it. A release is seen up to two cycles late, which costs
only rate. Both limits hold exactly for every grant decided after the
write has reached the arbiter. A pop decided before a write that lowers
FETCH_FUNC is still granted, so a function can receive one grant after such
a write. Slots held above a lowered limit keep their reads.

6. Destinations
===============

Admin SQEs go to the mailbox and I/O SQEs to the back end, through a
dispatch queue of the tracker each. The unit keeps a count of the free
places of each queue and takes a place when an SQE is captured into the
SQE register, so the tracker never receives an SQE that its queue cannot
take and its landing register never waits for a full queue. The tracker
gives a place back on ``disp_free_i`` when a command leaves its queue. A
destination whose consumer stops taking commands therefore stops only the
hand-off of its own slots. The counts are listed below.

.. list-table:: Dispatch places
   :header-rows: 1
   :widths: 25 25 50

   * - Destination
     - Places after reset
     - Given back by the tracker when
   * - Admin (``mbox``)
     - 2 (``ADMIN_DISP_DEPTH``)
     - The command is loaded into the mailbox output register, dropped for a
       fence, or completed at once at the landing
   * - I/O (``be_cmd``)
     - 4 (``IO_DISP_DEPTH``)
     - The same for the back-end output register

The slots of a stopped destination stay held until it takes commands
again, so each destination has a share of the fetch slots. The unit counts
the slots held by admin reads and by I/O reads, like the function counts of
section 5, and shows the room of each on the level ``dest_room_o``. The
arbiter grants an admin SQ only while ``dest_room_o.admin`` is set and an
I/O SQ only while ``dest_room_o.io`` is set (section 3 of the arbiter page).
Each level is registered from the count, plus one when a grant of the
destination is offered and not yet accepted, plus ``DEST_ROOM_AHEAD`` (2),
and is set while that sum is below the share. The two extra slots cover the
grants that the arbiter can decide before the level shows them: the pop
that enters list stage one in the cycle of the decision and the grant
loaded into the grant register in the cycle before. The function hold of
the arbiter does not cover them, because the level is shared by every
function.

.. list-table:: Fetch slot shares
   :header-rows: 1
   :widths: 30 20 50

   * - Destination
     - Share
     - Level set while
   * - Admin
     - 8 (``ADMIN_FETCH_SLOTS``)
     - held + offered + 2 < 8
   * - I/O
     - 15 (``IO_FETCH_SLOTS``)
     - held + offered + 2 < 15

A stopped destination's reads therefore hold at most its share, and at
least one slot is left to the other destination. ``a_admin_slots_max`` and
``a_io_slots_max`` check the shares, and ``a_credit_taken`` that no SQE is
captured without a place.

7. Idle
=======

``idle_o`` is high when every slot is free, no address stage, landing
register or output register (SQE, release, event, fatal) holds anything,
and every dispatch place has been given back. A place still held keeps the
unit clocked, because the pulse that gives it back would be lost while the
clock is gated.
