==================================
Heuchera-NVMe MSI-X Unit
==================================

1. Structure
============

``hn_msix`` runs on its own gated clock. It holds the message address and
data of every VI slot in one RAM, and the mask and pending bit of every slot
in flops. Vector events name the physical slot and go straight to the RAM.
BAR accesses, FLR and controller resets, new slots and unmask scans run in a
control engine that looks vectors up in the VI map, one lookup at a time.
Messages leave through a four-entry FIFO (``hn_fifo``) and a port register
that drives the message port.

2. Pipeline
===========

A vector event is accepted when the RAM port is free and the message FIFO has
room. A message reaches the port three cycles after the event, and one
event per cycle is sustained. The control engine takes the RAM port ahead of vector events.

The control engine operations are listed below with their cost.

.. list-table:: Control operations
   :header-rows: 1
   :widths: 30 70

   * - Operation
     - Action and cycles
   * - Table read
     - Lookup, RAM read, response. 5 cycles with the map ready.
   * - Table write
     - Lookup, RAM read, byte merge, RAM write, response. 6 cycles. An
       unmask of a vector with its pending bit set and its function open
       sends the message and clears the bit.
   * - PBA read
     - One lookup per vector of the qword, 2 cycles each or 3 when the
       lookup waits, stopping at the first miss. Up to 129 cycles, 193 when
       every lookup waits. BAR requests behind it wait for the whole walk.
   * - PBA write
     - Dropped, response at once
   * - New slot (``vi_init``)
     - Taken in ``CT_IDLE``, then a RAM write of address and data 0, mask
       set, pending cleared. 2 cycles. Takes turns with BAR requests like a
       walk step.
   * - Function reset
     - Walk of the function's vectors from 0 until the first miss, clearing
       each pending bit. 2 cycles per vector, 2 more after each BAR access
       served between two steps. ``msix_reset`` is acknowledged after the
       last step.
   * - PBA read during a function reset
     - The PBA of the function under reset reads 0 without a walk.
   * - Unmask scan
     - Started when MSI-X Enable rises or Function Mask falls. Walk of the
       function's vectors, sending and clearing each pending bit of an
       unmasked entry. 2 cycles per vector plus one per message, 2 more
       after each BAR access served between two steps.

Walks cover at most 64 vectors of a secondary and ``NUM_VI`` of the primary.
The function reset and the unmask scan keep their own positions
(``clear_func_q``, ``clear_idx_q``, ``clear_end_q`` and ``scan_func_q``,
``scan_idx_q``, ``scan_end_q``) and give way to a waiting BAR request after
every step.

New slots, reset steps and scan steps are the internal steps of the control
engine, and they take turns with the BAR requests. After a BAR request,
``turn_owed_q`` gives the next turn to one internal step, a new slot ahead of
the reset and the reset ahead of the scan. The first step of a scan takes a
turn like the others. After a slot is taken, the next internal turn goes to a
waiting walk before another slot (``slot_last_q``), so an allocation cannot
hold a reset or a scan. The turn rules are summarized below.

.. list-table:: Turns in ``CT_IDLE``
   :header-rows: 1
   :widths: 40 60

   * - Condition
     - Taken
   * - BAR request waiting, turn not owed
     - The BAR request
   * - Turn owed, or no BAR request waiting, and an internal step waits
     - One internal step: a slot, then a reset step, then a scan step
   * - Last internal step was a slot and a walk waits
     - The walk step, ahead of the next slot

``vi_init_ready`` is driven from flops only. It is high in ``CT_IDLE`` when
the turn is owed or when no BAR request waited in the previous cycle
(``bar_wait_q``), and low after a slot while a walk waits. A BAR request that
arrives in the cycle a slot is taken is therefore served after that slot,
2 cycles later, and the take clears the owed turn. A BAR request waits for at
most one internal step, and a walk advances at least one vector for every
slot taken while it waits. ``a_bar_walk_steps`` and ``a_walk_slot_turns``
check the two bounds, and ``a_idle_progress`` checks that a waiting BAR
request or slot always gets a ready or a walk step in ``CT_IDLE``.

A step of the reset is a lookup and its response, 3 cycles at most. A step
of the scan adds the message read, 4 cycles at most. A scan step that finds
no room in the message FIFO waits for it only while no BAR request waits.
Otherwise it gives way without sending and leaves its position on the
vector, which is looked up again on the next turn. It gives way only once
for each vector (``scan_waited_q``). Direct events are taken in every cycle
outside the port states, so with a steady stream of them the room that a
pop frees could be taken before every turn of the scan. On its second try
the step therefore waits for room in ``CT_SCAN_SEND``, where no event is
taken, and a BAR request behind it waits for one message to leave. A PBA
read does not take turns.
Scans are serialized, lowest function first, and skipped when no pending bit
is set. A scan sends each vector that is pending and unmasked when the scan
reaches it, and clears its pending bit as the message is queued, so no
vector is sent twice.

3. Memories
===========

The table RAM is one ``hn_ram_sp`` of ``NUM_VI`` rows of 96 bits (64-bit
address and 32-bit data). The mask bits (reset to 1) and pending bits are
``NUM_VI`` flops each, so that a reset walk and the per-event mask test need
no RAM access. After block reset a sweep writes every row to zero in
``NUM_VI`` cycles, and every ready stays low until it ends.

4. Ordering and collisions
==========================

The outcomes below hold inside the unit.

.. list-table:: Collisions
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Outcome
   * - Event on a vector whose pending bit is set
     - Merges into the pending bit. The scan or unmask sends one message.
   * - Event in the cycle an unmask write lands
     - Cannot happen, the write owns the RAM port. An earlier event is seen
       as pending by the write, a later one sees the entry unmasked.
   * - Event while the function's reset walk runs
     - Dropped from the start of the walk to its acknowledgement, BAR turns
       included, like an event of a fenced function. A table write of that
       function that unmasks a pending vector sends no message.
   * - Table write during a scan of the same function
     - A vector masked before the scan reaches it stays pending and is not
       sent. An unmask of a pending vector sends its message at once and
       clears the bit, so the scan finds nothing to send. A vector the scan
       has passed is not visited again.
   * - New slot while a BAR access or walk runs
     - Taken when the control engine is next idle and its turn has come
       (section 2). The resource manager serves lookups while the slot
       waits, so the running operation ends first. A walk with no BAR
       request waiting runs to its end before the slot. The function's VI
       count covers the new identifier from the cycle the slot is taken, so
       no access reads the entry before it is masked and cleared.
   * - Function fenced with messages in the FIFO
     - Messages at the FIFO head, and a message in the port register that
       has not been presented, are dropped. A message already presented
       stays until it is taken.

A lookup waits at most 1 cycle for the map. The VI map serves this unit
ahead of slot moves and map queries, so only a lookup of queue creation can
go first, for one round-robin turn. The lookup request drops for at least one
cycle after each acceptance (``CT_RESP``), which lets a waiting move or query
take the map. ``a_lookup_progress`` and ``a_lookup_gap`` check the two
rules.

The unit reports ``idle_o`` when the control engine is idle, no scan is
requested or under way, no pending bit is set in any slot and the message pipeline,
FIFO and port register are empty. A set pending bit keeps the unit awake, because a change of
MSI-X Enable or Function Mask does not wake a stopped unit.

5. Not built
============

Resetting the table at an FLR is done by the register decode through MSI-X
BAR writes, because ``msix_reset`` does not say which reset it belongs to.
``msix_reset`` therefore only clears pending bits, which is what a controller
reset and a secondary offline need.
