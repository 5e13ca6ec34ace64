==================================
Heuchera-NVMe Queue Contexts
==================================

1. Structure
============

The queue context unit (``hn_queue_ctx``) checks doorbell writes, keeps the
SQ and CQ contexts, and carries out queue creation and deletion for firmware
(``qcmd``) and for the controller state manager (``qctl``). It is always on,
and only its context banks are gated. The parts are listed below.

.. list-table:: Parts
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Content
   * - ``hn_queue_ctx``
     - Queue state flops, pending SQ deletion, VQ map port select
   * - ``hn_queue_ctx_bank``
     - Context banks with their clock gates, bank port shared by the
       doorbell pipeline and the command engine
   * - ``hn_queue_ctx_db``
     - Doorbell pipeline, pointer update FIFO, event register
   * - ``hn_queue_ctx_eng``
     - Command engine, map lookups, context row writes, ``qevt`` broadcast
   * - ``hn_queue_ctx_pkg``
     - Context row type

The state of the unit is listed below. The valid bits and the slot's
function sit in flops, so no RAM is swept after reset.

.. list-table:: State
   :header-rows: 1
   :widths: 24 28 48

   * - State
     - Size (large build)
     - Content
   * - Context banks
     - 4 banks of 258 x 35, one-port RAM
     - One SQ row and one CQ row per slot, in the bank of the slot's two low
       bits
   * - Valid bits
     - 2 x 514 flops
     - SQ created, CQ created
   * - Slot function
     - 514 x 6 flops
     - Function that created a queue in the slot
   * - Pointer FIFO
     - 8 x 23 flops
     - Checked SQ tail and CQ head updates in doorbell order

A context row holds the queue size, a link slot (the SQ's CQ slot or the
CQ's vector slot), the number of SQs bound to a CQ, the SQ priority, and a
flag (the SQ's admin bit or the CQ's interrupt enable). Base addresses are
not kept, since only the broadcast carries them. Each bank runs on a clock
gate enabled by ``bank_en_i[b] | test_en_i``. The small build has banks of
66 x 35.

2. Doorbell pipeline
====================

The pipeline takes one doorbell per cycle in the stages below.

.. list-table:: Doorbell stages
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - A
     - Doorbell register, VQ map lookup presented
   * - B
     - Map response registered
   * - C
     - Valid bit, slot function, CSTS.RDY and fence checked from flops, and
       the context row read when they pass
   * - D
     - Value compared with the queue size, result written to the FIFO or
       the event register

A good write leaves on ``sq_tail`` or ``cq_head`` five cycles after its
acceptance, when the receiver is ready. Nothing after stage A stalls, so a
doorbell is accepted only while fewer than eight doorbells are between
acceptance and their pointer update. Results leave in doorbell order, so two
doorbells to one queue are forwarded in the order written.

A miss, a queue that is not created or belongs to another function, and a
function that is fenced or not ready give ``EVT_INVALID_DB_REG``. A value
above the queue size gives ``EVT_INVALID_DB_VALUE``. The info field holds the
queue identifier in bits 9:0 and bit 15 for a CQ doorbell. The event
register never holds the pipeline. An event that finds it still full is
dropped, so bad doorbells of one function cannot stall other functions.

``db_ready_o`` is low until the maps are swept after reset, while any
context bank is disabled, and while the command engine holds the pipeline.
The doorbell itself raises the power manager's wake, so the banks are on
before the doorbell is taken.

3. Commands
===========

The engine runs one job at a time, with ``qctl`` ahead of ``qcmd`` and the
end of a pending SQ deletion ahead of both. A job first closes the doorbell
input and waits until every doorbell already taken has left stage D. Only
then does it look up the maps, read and write contexts and change valid bits.
A doorbell is therefore checked wholly before or wholly after a command, and
its pointer update reaches the arbiter before the command's broadcast.

The steps of a job take one cycle each, and a job of firmware takes about ten
cycles plus the waits for ``qevt_ready_i``. The checks of ``qcmd`` are made in
the order below, and the first that fails gives the status.

.. list-table:: Queue command checks
   :header-rows: 1
   :widths: 22 52 26

   * - Op
     - Check
     - Status
   * - All
     - Function below ``NUM_FUNC``, ready and not fenced
     - Invalid Queue Identifier
   * - Create
     - QID not 0, mapped, no queue of that kind in the slot
     - Invalid Queue Identifier
   * - Create
     - QSIZE not 0
     - Invalid Queue Size
   * - Create SQ
     - CQID not 0, mapped, CQ created by the same function
     - Completion Queue Invalid
   * - Create CQ
     - IV below 1,024 and mapped in the VI map
     - Invalid Interrupt Vector
   * - Create
     - PC is 1
     - Invalid Field in Command
   * - Delete
     - QID not 0, mapped, queue of that kind created
     - Invalid Queue Identifier
   * - Delete CQ
     - No SQ bound
     - Invalid Queue Deletion

Every status other than Invalid Field in Command is command specific with
DNR set. An SQ creation adds one to its CQ's bound count, and the end of an
SQ deletion takes one off. Each creation or deletion is broadcast on
``qevt``. The admin creation writes the CQ (vector 0, interrupts on) and
then the SQ of the slot of identifier 0, broadcasts both in that order, and
answers ``qctl_ok_o`` = 0 when identifier 0 or vector 0 is not mapped.

A function clear drops every valid bit of the function in one cycle,
comparing the slot function flops, and broadcasts ``QEVT_CLEAR_FUNC`` once.
It does not depend on the VQ map, so a primary allocation applied during the
same reset cannot leave a context behind.

4. SQ deletion
==============

An SQ deletion clears the SQ's valid bit and broadcasts ``QEVT_DELETE_SQ``,
and the engine is then free for other jobs. The deletion waits for
``arb_unlinked`` with its slot, then sends ``sq_drain`` and waits for its
done. A clear of the function stands for the unlink, since the arbiter
empties the function's lists without sending one. The engine then lowers
the CQ's bound count, unless the CQ is no longer the function's, and answers
``qcmd_done_o``. No ``qcmd`` is taken while a deletion is pending, and
``qctl`` still is, so a function reset can overtake the deletion it waits
for.

5. Idle
=======

``idle_o`` is high when no doorbell is between acceptance and its pointer
update, the event register is empty, the engine is idle and no SQ deletion
is pending.

6. Not built
============

Everything above is built.
