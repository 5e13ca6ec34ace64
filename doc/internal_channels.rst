========================================
Heuchera-NVMe Internal Channels
========================================

1. Conventions
==============

Every channel between units is a valid/ready handshake unless it is marked
as a level or a fixed-latency port. A transfer happens in a cycle where both
valid and ready are high. A sender holds valid and the payload stable until
the transfer, and a receiver's ready never depends on its own valid input
combinationally where this document says so. The types are those of
``hn_pkg``.

The command path units (arbiter and fetch, tracker, PRP engine, data mover,
completion engine, MSI-X unit) run on gated clocks. The top qualifies every
valid and ready of a gated unit with that unit's clock enable, so a unit sees
no transfer while its clock is stopped. A unit must report ``idle_o`` only
when it holds no work, has no valid output pending and waits for no
response. The power manager never stops a unit that is not idle, and starts a
unit the cycle after any valid is presented to it.

Function state is given to the units as one bit per function, as levels.

.. list-table:: Function state levels
   :header-rows: 1

   * - Signal
     - Driver
     - Meaning
   * - ``func_fence``
     - Controller state
     - The function is being reset. Its doorbells are dropped, no new host
       transaction may be issued for it, and every holder of its work lets go
       of it (section 6).
   * - ``func_fetch_en``
     - Controller state
     - CSTS.RDY is 1, CSTS.CFS is 0, no shutdown is in progress and the
       function is not fenced. The arbiter grants only such functions.
   * - ``func_wrr``
     - Controller state
     - CC.AMS selects weighted round robin with urgent class.
   * - ``func_online``
     - Controller state
     - The secondary is online. The primary always reads 1.
   * - ``func_room``
     - Tracker
     - At least eight tags can be reserved for I/O commands of the function,
       within its limit, its reserve and the free tags.
   * - ``func_admin_room``
     - Tracker
     - At least one tag of the function's admin reserve is free.
   * - ``fetch_room``
     - Fetch unit
     - The function holds fewer fetch slots than FETCH_FUNC of
       ``FW_SLOT_LIMIT``, counting a grant of it offered on ``grant``.
   * - ``trk_busy``
     - Tracker
     - The function holds tags, tag reservations or an unacknowledged abort.
   * - ``trk_drain_busy``
     - Tracker
     - As ``trk_busy``, but not counting Asynchronous Event Requests held by
       firmware. Used by shutdown.
   * - ``dma_busy``
     - Host master mux
     - The function has a host read or write issued without its last
       response.

2. Doorbells and contexts
=========================

``db`` (register decode to queue contexts) carries one decoded doorbell
write: function, queue identifier, SQ or CQ and the 16-bit value. The register
decode sends every doorbell write whose dword strobes are all set, at one a
cycle. ``db_wake`` pulses in the cycle the slave accepts a write address that
falls in the doorbell region, ahead of the data.

The queue contexts look the queue up in the VQ map (``vq_req``/``vq_rsp``).
Map lookups are accepted on ready, and the response is valid exactly one cycle
after acceptance. A miss, a context that is not valid, a function that is
fenced or not ready, a value above the queue size, or a partial strobe drops
the write and posts an event to firmware (``EVT_INVALID_DB_REG`` or
``EVT_INVALID_DB_VALUE``, info = queue identifier). A good SQ tail write sends
``sq_tail`` (slot, new tail) to the arbiter, and a good CQ head write sends
``cq_head`` (slot, new head) to the completion engine. Neither receiver checks
the value again.

``qevt`` broadcasts every context change to the arbiter, the fetch unit and
the completion engine. It transfers only when all of them are ready, and each
takes it in that cycle. Its ``qsize`` is the queue's entry count less one, as
in the QSIZE field of the creation command.

.. list-table:: Context events
   :header-rows: 1

   * - Operation
     - Fields used
     - Receivers' action
   * - ``QEVT_CREATE_SQ``
     - slot, func, qid, base_page, qsize, cq_slot, is_admin, prio
     - Arbiter sets tail and fetch head to 0 and records size, class,
       function and qid. Fetch records base and sets consumed head to 0.
       Completion engine records the SQ's CQ slot and qid.
   * - ``QEVT_CREATE_CQ``
     - slot, func, qid, base_page, qsize, vi_slot, ien
     - Completion engine sets head and tail to 0, phase to 1 and the charge
       to 0, records base, size, vector and interrupt enable, empties the
       wait list and clears the wake bit of the slot. Arbiter and fetch mark
       their grants and reads of the slot uncharged (section 3).
   * - ``QEVT_DELETE_SQ``
     - slot, func
     - Arbiter marks the slot dead. A dead slot is discarded when popped and
       ``unlinked`` is then sent, or sent at once if the slot is not listed,
       which includes a slot held aside by the parking cap.
       Completion engine drops the SQ's parked CQEs and frees their tags.
   * - ``QEVT_DELETE_CQ``
     - slot, func
     - Completion engine marks the CQ invalid.
   * - ``QEVT_CLEAR_FUNC``
     - func
     - Arbiter empties every ready list of the function and clears the
       listed bit of every slot of the function in the same cycle. Other
       receivers clear any per-function state.

Queue creation and deletion commands come from firmware (``qcmd``) and from
the controller state manager (``qctl``: admin queue creation at CC.EN 0 to 1,
and clearing of every queue of a function at the end of a reset). The queue
context unit answers each with ``*_done`` and a status. An SQ deletion
completes only after ``unlinked`` for its slot and ``sq_drain`` done from the
tracker (no command of that SQ outstanding).

3. Arbitration and fetch
========================

``grant`` (arbiter to fetch) names one SQ slot, its function and qid, the
slot and generation of the SQ's CQ, the fetch head, a count of one to
eight SQEs and the ``charged`` and ``stale`` bits of this section. These two
bits are the only fields of a grant that may change while it is offered. The
count never passes the queue's wrap point or a 4 KiB boundary of the queue.
With the grant the arbiter sends ``rsv`` (function, count, ``release_rsv`` =
0) to the tracker, which reserves that many tags, and ``cq_charge`` (CQ
slot, function, count) to the completion engine, which adds the count to the
CQ's charge. The arbiter must not grant one function twice within the
latency of its room signal, and pops no list while a ``cq_charge`` waits,
so every grant is decided on a room that includes every earlier grant. It
sends ``unlinked`` when a dead slot leaves its list.

The fetch unit accepts every grant it has a free slot for, whatever the
slot limits, because a grant refused in the grant register would hold back
the grants of every other function. The limits of ``FW_SLOT_LIMIT`` are
applied by the arbiter before a grant is made, from two levels of the fetch
unit. ``fetch_room`` (one bit per function) falls while the function holds
FETCH_FUNC slots or more, counting a grant offered on ``grant``. It shows a
grant from the second cycle after the arbiter loads it, which is within the
hold of section 3 of the arbiter page, so the rule of the room signal above
covers it too. ``slot_sq`` gives the SQ slot of every fetch slot not free.
The arbiter counts the slots of the SQ in list stage two, where every
earlier grant has been accepted, and holds aside, without a grant, an SQ
that holds FETCH_SQ slots or more. It puts the SQ back when it sees the
valid bit of one of those slots fall. A slot counts from the acceptance of
its grant until it is freed, as section 5 of the fetch unit page gives.
Stale grants, fenced reads and reads of deleted SQs count until then.
``slot_sq`` shows a release in the next cycle and ``fetch_room`` two cycles
after it.

The fetch unit reserves a free fetch slot (512-byte landing buffer) before it
issues the read of a grant, so R beats are always accepted. Its AR carries ID
``{MID_FETCH, 1'b0, slot}``. Every landed SQE goes to the tracker as
``sqe`` (slot, function, qid, queue index, 64 bytes). When every SQE of a
read has landed, and every earlier read of the same SQ has done so, the
consumed head of the SQ advances past it. ``chead_rd`` is a registered read
of the consumed head array for the completion engine. The value for the slot
presented in one cycle is valid in the next cycle and holds the consumed
head as it was in the cycle of the address. The completion engine presents
the slot one cycle after it takes the completion and uses the value in the
cycle after that. Because the read register is clocked by the fetch unit's
enable, the top takes a completion into the completion engine only in a
cycle in which the fetch unit's clock runs, and a completion valid wakes the
fetch unit, so its clock also runs in the cycle of the address.

The fetch unit hands an SQE over on ``sqe`` only with a place in the
tracker's dispatch queue of its destination, the mailbox for an admin SQE
and the back end for an I/O SQE. The tracker gives each place back on
``disp_free`` (a count per destination, a pulse of one cycle) when the
command leaves its queue, so its landing never waits for a full queue. The
fetch unit stays clocked while any place is out, and the tracker while a
count is nonzero, so no count is lost to a stopped clock. ``dest_room``
(one bit for admin reads and one for I/O reads, shared by every function)
falls as the reads of that destination near their share of the fetch
slots, counting a grant offered on ``grant``. The arbiter uses
``func_admin_room`` only with ``dest_room.admin`` and ``func_room`` only
with ``dest_room.io``. The places, the shares and the rule of the level are
given in section 6 of the fetch unit page.

The arbiter holds back SQs whose CQ is capped, by the parking cap for an
I/O CQ and by ``ADMIN_CQ_CAP`` for the admin CQ, and limits the grants of the
others (section 6). It reads two levels from the completion engine.
``sq_cq`` gives the CQ slot of every SQ slot and the generation of the CQ in
that slot, written by ``QEVT_CREATE_SQ``. ``cq_room`` gives four bits per CQ
slot: 0 while the CQ is capped, otherwise the cap in force less the charge,
at most 8, and 8 while the cap is off. Both are flops
of the completion engine, so they keep their values while its clock is
stopped. ``sq_cq`` stays in flops because the arbiter compares the CQ slot
of every SQ slot with a woken CQ in one cycle, and ``cq_room`` because up to
three CQs change their charge in one cycle.

``cq_wake`` (completion engine to arbiter, valid and ready) carries the slot
of one woken CQ. The completion engine sets the wake bit of a valid CQ slot
at the end of every cycle in which it writes a room above 0 over a room of
0, other than by the creation of the CQ. It loads the set bits in slot
order, from the slot after the last one taken, into an output register that
holds the slot until the arbiter takes it, and clears a bit when its slot is
loaded. A bit that is set again in the cycle of its load stays set.
``QEVT_CREATE_CQ``, ``QEVT_DELETE_CQ`` and ``QEVT_CLEAR_FUNC`` clear the
bits of their CQ slots but not a slot already in the output register. The
handshake completes only in a cycle in which the clocks of both units run.
The top wakes both units from the valid of the output register before it is
qualified. The completion engine is not idle while a wake bit is set or a
slot is offered, and the arbiter is not idle while it serves a wake.

The arbiter records a hold at the end of the cycle in which it reads a room
of 0. In the cycle after it takes a slot, it compares the slot with the CQ
of every SQ it holds aside, so every SQ held on a room read in or before the
cycle of the change of room is seen. It then puts back the matching SQs in
the order of section 7.2 of the interface specification. A put-back enters
list stage one like a return, after context events and pops, and only for a
slot that is valid, live and held aside with the woken CQ in that cycle. The
wake ends when no matching SQ is left or ``cq_room`` of the slot is 0, and
the arbiter then takes the next wake.

For a fenced function the fetch unit issues no read, and drops SQEs of reads
already issued when they land. It gives the tag reservations of every dropped
SQE and unissued grant back with ``rsv_rel`` (``release_rsv`` = 1), which
also names the CQ slot and generation of the grant and a ``charged`` bit.
The tracker and the
completion engine take ``rsv_rel`` in the same cycle, and the completion
engine takes the count off that CQ's charge when ``charged`` is 1 and the
generation is that of the CQ in the slot. Every grant leaves the arbiter
with ``charged`` set. A ``QEVT_CREATE_CQ`` clears ``charged`` of a grant
that the arbiter still holds, of every grant and read that the fetch unit
holds, including a grant it takes in that cycle, and of a ``rsv_rel`` not
yet taken, when they name the created slot. ``charged`` is the one field of
``rsv_rel`` that may change while it is offered. It only falls, and the
tracker ignores it. The completion engine sets the charge of the created CQ
to 0 after every ``rsv_rel`` it took in or before the cycle of that
``QEVT_CREATE_CQ`` has been applied. A read of a deleted SQ is
dropped and given back in the same way. An error response on an SQE read
drops the read's SQEs, gives back their reservations, and reports ``fatal``
(function) to the controller state manager, which sets CSTS.CFS, plus
``EVT_SQE_FETCH_ERROR``. An error that the host master mux gives for a
request of a fenced function only drops the SQEs and gives back the
reservations.

A ``QEVT_CREATE_SQ``, ``QEVT_DELETE_SQ`` or ``QEVT_CLEAR_FUNC`` that names
the SQ slot or the function of a grant that the arbiter still holds, or of a
grant that the fetch unit takes in that cycle, sets ``stale`` of that grant,
and the fetch unit treats it as a stale read of its own. Its read is never
issued and its reservations are given back.

4. Tracker
==========

The tracker pops a tag for every landed SQE and takes one unit of the
function's reservation. It writes the command record (function, SQ slot, qid,
CID, opcode, admin flag), sends the PRP context (tag, generation, function,
PRP1, PRP2) to the PRP engine before the command is dispatched, and
dispatches an I/O command on ``be_cmd`` (top port) and an admin command on
``mbox`` (tag, generation, function, SQE) to firmware. A command with PSDT or
FUSE nonzero goes straight to completion with Invalid Field in Command.

Each tag has a generation that increments when the tag is freed.
``gen_chk`` answers, one cycle after acceptance, whether a (tag, generation)
pair still names a live command. Firmware completions (``fw_cpl``) carry the
generation and are dropped when it does not match.

A back-end chunk is counted in flight when the tracker accepts its
``be_xfer``, a firmware chunk when ``chunk_start`` arrives, and
``chunk_done`` counts either finished with its status. A data error or PRP error sets the
command's status unless a status is already recorded, and the recorded status
replaces the status and dword 0 of the completion at the build, in whichever
order the two arrived. A command is complete
when its completion has arrived (back end ``be_cpl``, firmware ``fw_cpl``, or
an immediate status) and it has no chunk in flight. The tracker then sends
``cpl`` to the completion engine: tag, function, SQ slot, SQ identifier,
CID, status, dword 0, and ``drop`` when the function is fenced. The
completion engine answers with ``tag_free`` once the CQE's B response has
arrived, or at once for a dropped CQE, and the tracker then frees the tag.

When an admin tag is freed, the tracker rewrites its PRP context with the
next generation and both PRPs zero, so a firmware transfer that still names
the old generation is refused. A firmware ``chunk_start`` counts only while
firmware holds the command. Every abort acknowledgement is reported to
firmware as ``EVT_ABORT_DONE``.

At a fence the tracker sends one whole-function abort on ``be_abort``,
drops commands of the function still queued for dispatch, takes back the
tags of admin commands held by firmware (their generation moves on, and
``EVT_FUNC_RESET`` is posted), and keeps ``trk_busy`` until no tag, no
reservation and no unacknowledged abort remains. A tag taken back from
firmware is quarantined when it is freed. It no longer counts for its
function or as free, and it is pushed to the free list only after
``evt_ack`` (firmware registers to tracker: tag and the generation of the
event) names it with the generation its ``EVT_FUNC_RESET`` gave. Any other
``evt_ack`` is taken and dropped. The tracker invalidates the PRP context of
a reclaimed tag at the reclaim, so a firmware transfer checked after it is
refused.

``be_xfer``, ``be_cpl``, ``be_abort_ack``, ``chunk_start``, ``chunk_done``,
``tag_free`` and ``fw_abort`` enter the tracker through buffers of two
entries, whose readies come from registers. The readies of ``chunk_start``,
``tag_free`` and ``fw_abort`` also wait for a place kept free in the queue
each of them fills, so a buffered entry waits only for its turn. ``fw_cpl`` is
copied into a register while it is offered, and its ready rises from a
register once the tracker has taken it and the PRP engine has taken the
context that ends the command's transfers. No ready of the tracker depends
on a valid of the same cycle. A timeout posts
``EVT_CMD_TIMEOUT`` and sends a single-tag abort for a command that was
dispatched to the back end. Asynchronous Event Requests (admin opcode 0Ch) are
never timed out.

``sq_drain`` is a request for one SQ slot. The tracker answers ``done`` in
the first cycle in which that SQ has no command outstanding.

5. Data
=======

A transfer request (``be_xfer`` from the back end, ``fw_xfer`` from firmware
with a generation) names a tag, direction, buffer handle, byte offset in the
command's data, length in dwords and total length. A back-end request enters
the tracker first. The tracker counts the chunk against its tag in the same
event order as ``be_cpl``. A buffered completion is held back while a
request of its tag is buffered, or was offered on ``be_xfer`` and refused in
the cycle before, so a completion can never join before a chunk the back end
requested earlier or offered with it. It then forwards the request to the PRP engine as
``trk_xfer_t``, with ``failed`` set when the command already has an error
status. The PRP engine checks a firmware request's generation against the
context and refuses a mismatch with ``fw_xfer_refused``. For an accepted
firmware request it sends ``chunk_start``, which the tracker counts. A
failed back-end request becomes a skipped segment with ``CHUNK_DATA_ERR``, or
``CHUNK_FENCED`` when its function is fenced. A request for a tag that the
back end does not hold is forwarded with ``failed`` and ``stray`` set, and
each of its segments carries ``CHUNK_STRAY``, which its ``chunk_done``
returns to the tracker. The PRP engine then splits the chunk at page boundaries into one or two ``seg`` segments
with host addresses. ``seg.buf_off`` is the byte offset of the segment within
the chunk's buffer (buffers are filled from byte 0). PRP list entries are
read with ID ``{MID_PRP, index}``. A bad PRP entry offset gives a segment with
``skip`` = ``CHUNK_PRP_ERR``, and a fenced function gives ``CHUNK_FENCED``,
so the chunk still reaches the data mover and completes.

The PRP engine takes the tracker's requests in order. A chunk that waits
for a PRP list line, or for an earlier chunk of its tag, is parked in the
engine. A request enters only with a park slot kept for it, and the room
bits of the back-end port (section 5, last part) keep the back-end requests
within 20 of the 24 park slots, so the requests behind a parked chunk are
always taken.

The data mover moves each segment. Toward the host (``DIR_TO_HOST``) it
reads the back-end buffer with ``buf_rd`` (data returns on ``buf_rdata`` in
request order, always accepted), shifts it to the host byte offset and
writes it with IDs ``{MID_DATA, slot}``. From the host it reads with IDs
``{MID_DATA, slot}`` into its reorder buffer and writes the buffer with
``buf_wr``. A chunk is done when its last segment's last B response has
arrived or its last buffer write was accepted. It then sends ``be_done`` (for
back-end chunks) or ``fw_done`` (for firmware chunks) with the error flag,
and ``chunk_done`` to the tracker. A skipped segment does no DMA and its
chunk ends with the error flag set. After an error response the remaining
back-end chunks of that command skip DMA, because the tracker forwards
their requests with ``failed`` set and the PRP engine turns them into
skipped segments. The data mover's own tag error flag covers only the
chunks of the tag that it still holds. A firmware chunk after an error is
firmware's decision, since firmware sees the error flag of every one of its
chunks.

Chunks finish and retire in any order, so ``chunk_done`` may name the tags
of different commands in any order, and the chunks of one tag in any order.
The tracker only counts them, so the order changes no count. When chunks of
one command end with different errors, the status recorded for the command
is that of the first ``chunk_done`` with an error to reach the tracker. The
``chunk_done`` of a chunk and its ``be_done`` or ``fw_done`` are loaded in
the same cycle, so the two streams carry the chunks in the same order, and
Transfer done of a chunk from the host never comes before the last
``buf_wr`` of that chunk.

``cfg_read_func_limit`` (6 bits, a level from the firmware registers, field
READ_FUNC of ``FW_SLOT_LIMIT``) bounds the read slots of the data mover that
one function may hold. A value of 0 means no bound below the 32 slots. A
change applies to the next read the data mover starts, and reads already
started keep their slots.

The context write ``prp_ctx`` carries ``sgl``. With it set, ``prp1`` and
``prp2`` hold SGL1 as the SQE gives it, and the PRP engine walks an SGL. A
chunk status other than ``CHUNK_OK`` names its fault, and the tracker turns
the first one it records into the CQE status (``CHUNK_SGL_TYPE`` to
SGL Descriptor Type Invalid, ``CHUNK_SGL_SEG`` to Invalid SGL Segment
Descriptor, ``CHUNK_SGL_NUM`` to Invalid Number of SGL Descriptors,
``CHUNK_SGL_LEN`` to Data SGL Length Invalid, ``CHUNK_SGL_GRAN`` to SGL
Data Block Granularity Invalid). An SGL chunk can have any number of
segments, and a ``bucket`` segment covers buffer bytes that a Bit Bucket
discards and moves no data.

The places of the back-end port (interface section 8.5) are counted by the
tracker, which drives ``be_xfer_room_o``. The channels below carry the
counts. Each is a one-cycle strobe with a function and no ready, and each
fires at most once a cycle.

.. list-table:: Room and credit strobes
   :header-rows: 1

   * - Signal
     - Driver
     - Meaning
   * - ``room_free``, ``room_free_func``, ``room_free_stray``
     - PRP engine
     - A back-end chunk's last segment has left the segment queue for the
       data mover, or the chunk has ended in the engine without one, and
       frees its place. Exactly one for every request the tracker forwards.
       ``room_free_stray`` is set for a stray request, whose place belongs
       to no function.
   * - ``rd_credit``, ``rd_credit_func``
     - Data mover
     - A data read segment that the PRP engine passed has ended: its read
       slot freed after its last event, or the segment was dropped without
       a slot (fence, tag error or skip in the input register or the wait
       list). Exactly one for every such segment.

The PRP engine counts the data read segments it has passed (direction
``DIR_FROM_HOST``, ``skip`` = ``CHUNK_OK``, not ``bucket``) and not yet
returned on ``rd_credit``, per function and in all. It passes such a
segment of function f only while f's count is below the read limit (32 for
a limit of 0) and the count of all is below 32, and otherwise parks the
chunk until a credit of f returns. Each count is 0 when a reset of its
function ends, which an assertion checks.

6. Completion, interrupts and reset
===================================

The completion engine reads the SQ's CQ slot, the CQ context and the
consumed head, and writes the 16-byte CQE with ID ``{MID_CPL, x}`` as one
single-beat burst. A CQE for a full CQ is parked on the CQ's wait list and
released by a later ``cq_head``. After the CQE's B response it sends
``tag_free`` and one ``vec`` event (function, vector slot) when the CQ's
interrupts are enabled. Coalescing holds events per vector against the
function's threshold and time. An error response on a CQE write reports
``fatal`` and ``EVT_CQE_WRITE_ERROR``.

The completion engine keeps the charge of each CQ (section 6.3 of the
interface specification). It adds the count of each ``cq_charge`` in the
cycle it takes it, and ``cq_room`` of that CQ is written at the end of that
cycle. It takes off the count of each charged ``rsv_rel`` whose CQ generation is that
of the CQ now in the slot, and one for each CQE it hands to the write or
drops. These decrements are registered once and applied a cycle later, which
can only leave a room lower for that cycle. A give-back is never taken
before the charge of its grant, because the arbiter presents the charge in
the cycle after the grant, the fetch unit gives back at the earliest in the cycle after
it takes the grant, and the completion engine takes ``cq_charge`` in the
first cycle its clock runs. The charge stays from 0 to ``NUM_TAGS``. The
parking cap of each function arrives from the firmware registers on
``park_cap_cfg`` (function, cap), a handshake sent by ``FW_CFG_APPLY`` bit 4,
and the tag limit on ``tag_cfg`` (function, limit), which the tracker and the
completion engine take in the same cycle. The cap in force is stored at once
and applied to every valid CQ of the function by a walk over the CQs.
Creating a CQ sets its charge to 0, and deleting one leaves it as it stands.
A CQ whose room of 0 becomes larger is woken with ``cq_wake`` (section 3).

The MSI-X unit sends a message for a ``vec`` event, or sets the pending bit
when the entry or function is masked or MSI-X is disabled, and sends pending
messages when they are unmasked. Events of a fenced function are dropped.

A function reset runs in the controller state manager. It raises the fence,
waits until ``trk_busy`` and ``dma_busy`` of the function are both low,
issues ``qctl`` clear (the queue context unit invalidates the function's
contexts and broadcasts ``QEVT_CLEAR_FUNC``), resets the MSI-X state
(``msix_reset``) and, for an FLR, the function's registers
(``regs_reset``), then drops the fence. For a primary FLR it pulses
``pf_alloc_apply`` while the fence is up, before the clear.

7. Resources
============

Firmware resource commands (``rsc_cmd``) are answered with ``rsc_rsp``
(reason, data). Online and offline go through the controller state manager
(``online_req``). Each new VI slot given to a function is sent on
``vi_init`` so the MSI-X unit masks it and clears its address and data. The
pool offers the slot once its map row is written, and the MSI-X unit takes it
in turns with MSI-X BAR requests, at most one slot for each request. The VQ
map gives a function's queue identifier its slot, and the VI map its vector's
slot. In the VI map, lookups of the MSI-X unit go ahead of slot moves and of
the map query of ``RSC_QUERY_MAP``, and wait for nothing but one round-robin
turn behind queue creation. The primary's queues 0 and 1 are slots 0 and 1,
and its vectors 0 and 1 are VI slots 0 and 1.

8. Host master
==============

Units present AXI channels as ``axi_a_t`` (ID, address, length, function in
user), ``axi_w_t``, ``axi_b_t`` and ``axi_r_t``. The mux fixes size to 32
bytes and burst to INCR, routes R and B by the top two ID bits, and grants
write bursts whole so W follows AW order. A unit checks the fence of the
function before it presents AR or AW. The mux checks it again when a request
moves into its port stage. A request of a fenced function is taken from its
unit but never issued, and the mux answers it itself with SLVERR (the read's
beats, or the write's single B after its W beats are taken), so no unit has
to withdraw a request and no request of a fenced function reaches the host.
``dma_busy`` covers such a request until its answer is delivered.
