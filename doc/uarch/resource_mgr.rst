==================================
Heuchera-NVMe Resource Manager
==================================

1. Structure
============

The resource manager (``hn_resource_mgr``) holds the VQ and VI pools, the
forward maps from (function, identifier) to slot and the per-function counts,
and carries out the firmware's resource commands. It is always on. Each
resource type is one instance of ``hn_resource_mgr_pool``, and the command
sequencer in ``hn_resource_mgr`` drives both. The parts are listed below.

.. list-table:: Parts
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Content
   * - ``hn_resource_mgr``
     - Command sequencer, rule checks, pending primary allocation, online
       and offline requests
   * - ``hn_resource_mgr_pool``
     - Free list, owner table, forward map, counts, lookup ports and the move
       engine of one type (VQ with one lookup port, VI with two)

A pool keeps the state below. Every count includes the primary's private
slots, which never enter the free list or the map RAM.

.. list-table:: Pool state
   :header-rows: 1
   :widths: 22 26 52

   * - State
     - Size (large build)
     - Content
   * - Free list
     - 512 x 10, one-read one-write RAM
     - Free flexible slots as a FIFO, filled by a sweep after reset
   * - Forward map
     - 4,546 x 10, one-port RAM
     - Slot of every mapped identifier
   * - Owner table
     - 512 x 7 flops, not synthesized
     - Valid bit and function of every flexible slot, for the checks
   * - Counts
     - 64 x 10 flops
     - Identifiers held by each function
   * - Free count
     - 10 flops
     - Entries in the free list

The map row of a secondary's identifier q is ``func * 64 + q``. The
primary's identifiers 0 to 63 use rows 0 to 63, which no secondary occupies,
and its identifiers from 64 continue after the last secondary at
``NUM_FUNC * 64 + q - 64``. The small build has 1,090 rows and a 128-entry
free list.

2. Lookups
==========

A lookup is accepted on ready and answered exactly one cycle later. At
acceptance the pool compares the identifier with the function's count, and
reads the map row only on a hit. The primary's identifiers 0 and 1 return
slots 0 and 1 without a read. A function number not below ``NUM_FUNC``
misses. The VI pool serves the queue-context port (port 0) and the MSI-X
port (port 1) in round robin when both ask in one cycle.

The map RAM has one port, which lookups share with the map steps of a move
(section 3) and with the firmware map query. The parameter ``PRIO_PORTS``
names the lookup ports that go ahead of both. It holds the MSI-X port in the
VI pool and no port in the VQ pool. A move step takes the map only in a
cycle in which no priority port asks, and in which no other port asks
unless the step is owed a turn. The flop ``move_owed_q`` is set when a
lookup of a non-priority port is taken while a step waits, and cleared when
the step takes the map, so lookups and steps alternate. A map query takes
the map only while ``query_ready_o`` is high, that is while no priority port
asks, and the sequencer stays in ``CMD_QUERY`` until then.

No lookup ready depends on the valid of its own port. A non-priority port is
closed in the cycle a query is taken, and while a step is owed its turn and
no priority port asks. A priority port is closed only by the round robin.
Every port is also closed while the pool sweeps its free list after reset
(``VQ_FLEX`` or ``VI_FLEX`` cycles, 512 in the large build).

The waits after the sweep are listed below. A wait counts the cycles in which
a request is held without being taken. The bounds hold because the MSI-X
unit drops its lookup valid for at least one cycle after each acceptance and
the sequencer leaves at least four cycles between two queries.

.. list-table:: Waits
   :header-rows: 1
   :widths: 30 48 10 12

   * - Request
     - Can wait for
     - Cycles
     - Check
   * - MSI-X lookup (VI port 1)
     - The round robin, behind one queue-creation lookup
     - 1
     - ``a_prio_wait``
   * - Queue-creation lookup (VI port 0)
     - One move step or one map query, and one MSI-X lookup
     - 2
     - ``a_port_wait``
   * - VQ lookup (doorbell or queue context)
     - One move step or one map query
     - 1
     - ``a_port_wait``
   * - Move step, VQ pool
     - One VQ lookup
     - 1
     - ``a_step_wait``
   * - Move step, VI pool
     - An MSI-X lookup, a queue-creation lookup and a second MSI-X lookup
     - 3
     - ``a_step_wait``
   * - Map query of the VI map
     - One MSI-X lookup and its round-robin turn
     - 2
     - ``a_query_wait``
   * - Map query of the VQ map
     - Nothing
     - 0
     - ``a_query_wait``

The formal proof of the pool shows the first five bounds (section 3 of the
formal page).

3. Moves
========

A count change moves slots through a two-stage pipeline. Each slot needs one
map step, which takes the map on its turn (section 2).

- Growth pops the free list in stage 0. The map step of stage 1 writes the
  map row of the next identifier, and stage 1 advances only once the row is
  written. In the VQ pool the count rises in the cycle of the write. The VI
  pool offers the slot on ``vi_init`` from the cycle after the write, and
  raises the count and sets the owner entry in the cycle the MSI-X unit
  takes it.
- Shrinking reads the map row of the highest identifier in the map step of
  stage 0 and lowers the count in that cycle, so lookups stop hitting it at
  once. Stage 1 pushes the slot onto the free list and clears its owner
  entry.

A lookup therefore sees either the old or the new mapping of an identifier,
never a row that is being written. A new row is written before the count
covers it, so it cannot be hit early.

A move holds the map for one cycle per slot and never closes the lookup
ports for a run of cycles. The cycles that the pool spends in
``POOL_MOVE`` for a move of n slots, at least one, that no lookup delays
are listed below. ``move_done`` rises in the next cycle. Each map step can
also wait as section 2 gives, and a VI grow waits for every cycle that
``vi_init`` is held.

.. list-table:: Move times
   :header-rows: 1
   :widths: 40 60

   * - Move
     - Cycles in ``POOL_MOVE``
   * - VQ grow, VQ or VI shrink
     - n + 2
   * - VI grow
     - 2n + 2, one slot every two cycles

The lookup ports stay open while ``vi_init`` waits because the MSI-X unit
takes a new slot only when its control engine is idle. A BAR access or walk
that it has already started needs further lookups to end, and a closed port
would leave both units waiting on each other.

Ownership is held by the free list and the maps, where every flexible slot
sits in exactly one place, and the move engine is their only writer. The
owner table shadows that state for simulation and formal runs. No logic reads
it, so it is left out of synthesis. The assertions ``a_own_single`` and
``a_own_release`` check that a slot is given only while unowned and taken back
only from its owner, and ``a_conserve`` keeps owned, free and in-flight slots
equal to ``VQ_FLEX`` in every cycle.

4. Commands
===========

The sequencer takes one command at a time. It registers the command, then
its count limits, makes its checks two cycles after acceptance, and either
answers in the next cycle or starts a move, an online request or a map
query. The outcomes are listed below. Reasons are
checked in the order given.

.. list-table:: Command outcomes
   :header-rows: 1
   :widths: 22 50 28

   * - Op
     - Action
     - Refusals, in order
   * - ``RSC_SET_COUNT``
     - Move the secondary's count of the type to count, answer after the
       last slot
     - INVALID_CTRL, NOT_OFFLINE, TOO_MANY
   * - ``RSC_ONLINE``
     - Answer at once if online, else ``online_req`` and wait for
       ``online_done``
     - INVALID_CTRL, TOO_FEW
   * - ``RSC_OFFLINE``
     - Answer at once if offline, else ``online_req`` with online 0 and wait
     - INVALID_CTRL
   * - ``RSC_QUERY_FUNC``
     - Flexible count, and for the primary the pending allocation
     - INVALID_CTRL
   * - ``RSC_QUERY_POOL``
     - Free count less the primary's reservation
     - None
   * - ``RSC_PRIMARY_SET``
     - Record the pending allocation of the type
     - INVALID_CTRL, TOO_MANY
   * - ``RSC_PRIMARY_RESTORE``
     - Move the primary's count at once, drop the pending allocation of the
       type
     - INVALID_CTRL, TOO_MANY, SEQUENCE
   * - Op 7 (map query)
     - Look the identifier up, data bit 31 hit and bits 9:0 slot
     - INVALID_CTRL

TOO_MANY for a secondary means a count above 64, or above the free slots
less the reservation plus the slots the function holds. For the primary it
means a count above the free slots plus its flexible slots. The reservation
of a type is the growth of its pending allocation over the primary's present
flexible count. It is registered, one cycle behind the counts.

A ``pf_alloc_apply`` pulse is latched. Once the sequencer is idle it moves
the primary to each pending allocation, VQ first, and no firmware command is
taken until both types are done. ``rsc_cmd_ready_o`` is low during the sweep
after reset and while a command or an apply runs.

5. First enable of the primary
==============================

No port shows the primary's CSTS.RDY. The unit takes the primary's first
enable from its first lookup of a primary vector on the queue-context port,
which only the admin queue creation at CC.EN 0 to 1, or an I/O CQ creation of
an enabled primary, makes. ``RSC_PRIMARY_RESTORE`` is refused with SEQUENCE
from then on. This is a few cycles before CSTS.RDY rises.

6. Not built
============

Everything above is built. The first enable of the primary is inferred as
section 5 describes, because the unit has no CSTS.RDY input.
