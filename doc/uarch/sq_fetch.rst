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
head of every SQ, which it alone writes.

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

R beats are registered and written in the next cycle to the bank of their
beat parity. The beat count of the slot gives the row.

A landed slot is handed off once its predecessor of the same SQ has been
freed. Each SQE needs its low half from bank 0 and its high half from bank 1.
A half is read in any cycle in which its bank takes no beat, and it is
captured into the output register the cycle after. An SQE therefore leaves
every 2 cycles when no beat is in the way. Before each SQE the slot's error
flag, stale flag and function fence are checked. If any is set, the rest of
the read is dropped and the count not yet sent is given back on ``rsv_rel``,
with the CQ slot and generation that the grant named and the charged bit of
the slot (section 4).
A read with an error response drops all its SQEs and posts
``EVT_SQE_FETCH_ERROR`` with the qid and a one-cycle ``fatal`` pulse. An
error beat that lands while the function is fenced is the host master's own
answer to a read it did not issue, so the SQEs are dropped and their
reservations given back without the event or the pulse.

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
     - 16 x 86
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

With the read registered, synthesis of the unit alone at the slow corner (the
script of ``make synth`` with ``TOP=hn_sq_fetch``) meets 2,600 ps by the
layout estimate with 50 ps to spare, and the latest path runs from the
candidate index register to the candidate address. The netlist slack of the
read register is -5 ps, set by a select net of the 514-to-1 selection that
drives 231 pins unbuffered in the netlist.

A beat and a hand-off read never meet on one bank. The beat takes the bank,
and the hand-off reads the other half in that cycle. The delay is bounded
because the beats in flight are bounded by the 16 slots.

5. Idle
=======

``idle_o`` is high when every slot is free and no address stage, landing
register or output register (SQE, release, event, fatal) holds anything.

6. Not built
============

The hand-off takes landed slots in fixed priority of slot index, not in
round robin.
