==================================
Heuchera-NVMe Command Tracker
==================================

1. Structure
============

The command tracker (``hn_cmd_tracker``) owns the tags. A tag is popped from
the free list for every landed SQE, holds the command through dispatch, data
and completion, and is pushed back after the completion engine returns it.
The unit is built from the parts below.

.. list-table:: Parts
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Content
   * - ``hn_cmd_tracker``
     - Per-tag flops, event stage, abort output, fence sweep
   * - ``hn_cmd_tracker_disp``
     - Landing register, PRP context, dispatch queues and output registers
   * - ``hn_cmd_tracker_join``
     - Command records, join queue, completion build, dispatch times and
       timeout scan
   * - ``hn_cmd_tracker_xfer``
     - Transfer request FIFO toward the PRP engine and stray table
   * - ``hn_cmd_tracker_count``
     - Per-function and per-SQ counts, reservations, limits, room, busy and
       SQ drain
   * - ``hn_cmd_tracker_tagq``
     - Tag queue in a one-read one-write RAM with a three-entry read-ahead
       buffer, used for the free list and the join queue
   * - ``hn_cmd_tracker_fifo``
     - Small flop FIFO

The state that the join and the abort rules look at in every cycle is held in
flops per tag, listed below. It is written only by the landing path, the
event stage and the two dispatch handshakes, and the landing path only ever
writes a free tag.

.. list-table:: Per-tag flops
   :header-rows: 1
   :widths: 20 10 70

   * - Field
     - Bits
     - Meaning
   * - busy
     - 1
     - Tag in use
   * - gen
     - 4
     - Generation, incremented when the tag is freed
   * - func
     - 6
     - Function of the command
   * - admin, aer
     - 2
     - Admin command, Asynchronous Event Request
   * - bedisp, fwheld
     - 2
     - Dispatched to the back end, held by firmware
   * - done
     - 1
     - Completion has arrived
   * - chunks
     - 7
     - Chunks in flight
   * - lstat
     - 2
     - Status set by the block (none, Invalid Field, Data Transfer Error,
       PRP Offset Invalid)
   * - abort, fwait
     - 2
     - Single-tag abort outstanding, free waiting for an acknowledgement
   * - tout
     - 1
     - Timeout already reported

2. Pipeline
===========

2.1 Landing and dispatch
------------------------

An SQE is accepted when the free list has a tag ready and the landing
register is empty or leaving. In the accept cycle the tag is popped, its
flops are set, the record is written and the counts move. The landing
register then presents the PRP context, whose valid waits until the
destination dispatch queue has room, so the command enters its queue in the
cycle the PRP context is taken. A queue head is loaded into an output
register and presented on ``be_cmd`` or ``mbox``. From ``sqe_valid_i`` taken
to the dispatch valid takes 3 cycles with the PRP engine ready, and one SQE
can be accepted per cycle. A command with PSDT or FUSE not 0 skips the PRP
context and the queues and goes to the event stage as an immediate
completion.

The two dispatch queues hold two commands each, so a stalled back end never
blocks the mailbox and the reverse. A queue head of a fenced function is not
loaded. It is sent to the event stage as a drop, and its command completes
with ``drop`` set. The queues see ``func_fence_i`` one cycle late, so a head
loaded in the first fenced cycle is still sent.

2.2 Event stage
---------------

Every per-tag update other than allocation passes through one event stage,
one event per cycle, chosen by round robin among the thirteen sources below.
The event is registered in the cycle its input is taken and applied in the
next, so the event stage reads the flops after every earlier event has
written them and needs no forwarding.

.. list-table:: Event sources
   :header-rows: 1
   :widths: 25 75

   * - Source
     - Action
   * - ``be_cpl``
     - Completion arrived, status and dword 0 written. Dropped with
       ``EVT_STRAY_CPL`` (function 0, info = tag) and a simulation warning
       when the tag is not busy, not dispatched to the back end or already
       complete.
   * - ``fw_cpl``
     - As ``be_cpl`` for a firmware-held command with a matching
       generation. Dropped without notice otherwise.
   * - ``be_xfer``
     - Chunk count up, and the request forwarded to the PRP engine
       (section 2.3)
   * - ``chunk_start``
     - Chunk count up, while firmware holds the command and it is not
       complete. A later one (after a reclaim) is not counted and its tag
       goes to the stray table (section 2.3).
   * - ``chunk_done``
     - Chunk count down. An error status sets lstat if it is empty.
   * - ``tag_free``
     - Free, or wait when an abort that names the tag is outstanding
   * - ``be_abort_ack``
     - Clears a single-tag abort and frees a waiting tag, or clears a
       whole-function abort and starts a release sweep. Posts
       ``EVT_ABORT_DONE`` with the function of the abort and info = tag,
       with bit 15 set for a whole-function abort.
   * - ``fw_abort``
     - Single-tag abort to the back end, or a whole-function abort request
   * - Immediate, queue drops
     - Completion arrived with no chunks
   * - Sweep
     - Reclaim or release one tag (section 2.5)
   * - Timeout
     - Timeout report and abort (section 2.6)

A ``be_cpl`` is not taken in a cycle where ``be_xfer`` is offered, and a
``fw_cpl`` is not taken in a cycle where ``chunk_start`` is offered. The
request is therefore counted first, and a completion that the back end sends
in the cycle after its last transfer request still finds the chunk in
flight.

A command joins when its completion has arrived and its chunk count is zero,
in whichever event makes the second condition true. The tag then goes on the
join queue, whose RAM holds every tag, so the event stage never stalls on
it. Sources that may post a firmware event or an abort are taken only while
the event FIFO and the abort FIFO (four entries each) have a free place.
``tag_free`` is accepted within one round-robin turn unless the context
invalidation FIFO (section 2.3) is full.

2.3 Transfer requests
---------------------

A back-end transfer request is taken by the event stage and counted in the
cycle after it is accepted. It is accepted only while the forward FIFO (four
entries) and the stray table (two entries) have room for it and for a
request still in the event stage. The event stage pushes it into the FIFO as
``trk_xfer_t``, with ``failed`` set when lstat already holds Data Transfer
Error or PRP Offset Invalid, and the FIFO head is presented on ``xfer``. The
PRP engine turns a failed request into skipped segments, so every chunk
requested after the first error of a command does no DMA.

A request for a tag that is not busy, not dispatched to the back end, or
already complete is a back-end protocol error. It is not counted. It is
forwarded with ``failed`` set, so its Transfer done still returns with the
error flag, and a simulation warning is printed. No firmware event is
posted. Its tag is held in the stray table, and the next ``chunk_done`` of
that tag is retired there instead of being counted. A firmware
``chunk_start`` for a command that firmware no longer holds, which happens
when a transfer was accepted just before a reclaim, is handled the same way
without a warning.

A tag freed from an admin command is also sent to the PRP engine on the
context channel, with the next generation and both PRPs 0, through a FIFO of
four entries. The PRP engine then refuses a late firmware transfer that still
names the old generation. This invalidation goes ahead of a landing's
context unless that context is already being presented. Sources that may
free a tag (``tag_free``, ``be_abort_ack`` and the sweep) are taken only
while the FIFO has room.

2.4 Completion build
--------------------

The join queue head is popped when the build stage is empty or leaving. The
record RAM and the status RAM are read in the pop cycle, the request is
formed the next cycle into the ``cpl`` output register, and ``drop`` is set
when the function is fenced. The per-SQ count falls when ``cpl`` is taken.
From the joining event to ``cpl_valid_o`` takes 5 cycles, and one request
can leave per cycle.

2.5 Fence, abort and sweep
--------------------------

A rising ``func_fence_i`` bit requests a whole-function abort and a reclaim
sweep for that function. Several functions can be handled at once. The abort
output register takes a whole-function request before the single-tag abort
FIFO. A whole-function abort of a function waits while the back-end output
register holds a command of that function, so the abort follows every
command the back end receives.

The sweep walks the tags in a circle for the functions in its reclaim and
release masks. It takes back a firmware-held command (its generation moves
on when it is freed, and ``EVT_FUNC_RESET`` is posted with the tag), and it
frees tags whose free waited for a whole-function acknowledgement. It probes
one tag a cycle. A tag that needs one of these actions, or that the event
stage or a mailbox dispatch writes in its probe cycle, is held in a register
until its event is taken, and the probe waits meanwhile. The event decides
again from the flops. Any other tag is passed without an event.

Requests are taken into the masks only when the mailbox output register
holds no command of a function to reclaim. A request joins a running sweep,
which then goes on for ``NUM_TAGS`` more tags from where it stands, so every
tag is visited after every request it carries. A function that holds no tag
and no reservation, and has no abort outstanding, leaves the reclaim mask at
once, because nothing of it is left to reclaim. This lets its reset end
without waiting for the sweep, and keeps a sweep that is still running from
reclaiming the function's next commands. A sweep with no competing source
takes ``NUM_TAGS`` cycles from its last request (1,024 in the large build,
256 in the small one), plus the wait for an event at each tag it acts on.

2.6 Timeout
-----------

The dispatch handshake writes the cycle count into one of two time RAMs, one
for each dispatch path. When ``timeout_i`` is not 0, a scan reads one tag per
cycle. A tag that is busy, dispatched, not complete, not an Asynchronous
Event Request and not yet reported is compared two cycles later, and a
command older than ``timeout_i`` cycles is sent to the event stage with its
generation. The event stage posts ``EVT_CMD_TIMEOUT`` (info = tag) and, for
a back-end command without an abort outstanding, a single-tag abort. A
finding that meets a full candidate register rewinds the scan to its tag. A
command is reported between ``timeout_i`` and ``timeout_i`` + ``NUM_TAGS`` +
16 cycles after its dispatch while the event FIFO has room.

2.7 Other latencies
-------------------

The latencies below are measured from the cycle the input is taken.

.. list-table:: Latencies
   :header-rows: 1
   :widths: 50 50

   * - Path
     - Cycles
   * - ``gen_chk`` to ``gen_chk_rsp_valid_o``
     - 1
   * - ``arb_rsv`` to ``func_room_o`` and ``func_admin_room_o``
     - 2
   * - ``tag_free`` to the tag being ready for allocation
     - 4
   * - Count of an SQ reaching 0 to ``sq_drain_done_o``
     - 0 (the first cycle the count is 0)

The arbiter must therefore not grant one function twice within 2 cycles.

3. Memories
===========

The arrays are listed below for the large build.

.. list-table:: Arrays
   :header-rows: 1
   :widths: 30 20 50

   * - Array
     - Size
     - Kind
   * - Free list
     - 1,024 x 10
     - 1R1W, filled with every tag by a sweep after reset
   * - Join queue
     - 1,024 x 10
     - 1R1W
   * - Command record
     - 1,024 x 42
     - 1R1W: function, SQ slot, qid, CID
   * - Status
     - 1,024 x 47
     - 1R1W: status and dword 0 of the completion
   * - Dispatch time
     - 2 x 1,024 x 32
     - 1R1W, back end and mailbox
   * - Per-tag state
     - 1,024 x 28
     - Flops
   * - Transfer request FIFO
     - 4 x 79
     - Flops
   * - Stray table
     - 2 x 10
     - Flops
   * - Context invalidation FIFO
     - 4 x 20
     - Flops
   * - Per-SQ counts
     - 514 x 11
     - Flops
   * - Per-function counts and limits
     - 64 x 44
     - Flops

The free list is filled with tags 0 to ``NUM_TAGS`` - 1 in ``NUM_TAGS``
cycles after reset. No input is accepted and ``func_room_o`` stays 0 until
the fill is done. Every other RAM is read only for a tag that has been
written since reset.

4. Counts and room
==================

Each function keeps the tags it holds, the tags reserved for it, the
Asynchronous Event Requests it holds and its limit (reset value
``NUM_TAGS``). Reservations rise by the count of ``arb_rsv``, fall by the
count of ``fetch_rel`` and fall by one for each landed SQE. The room outputs
are registered from these conditions, with used = held + reserved.

.. list-table:: Room
   :header-rows: 1
   :widths: 30 70

   * - Output
     - Condition
   * - ``func_room_o``
     - used + 8 + 2 <= limit, and all used + 8 + 2 x ``NUM_FUNC`` <=
       ``NUM_TAGS``
   * - ``func_admin_room_o``
     - used + 1 <= limit, and all used < ``NUM_TAGS``

``trk_busy_o`` is set while the function holds or has reserved a tag, has a
whole-function abort requested or unacknowledged, has a fence edge not yet
taken or a reclaim sweep not yet finished. ``trk_drain_busy_o`` is the same
without Asynchronous Event Requests and without the sweep.

5. Ordering and collisions
==========================

The outcomes below hold inside the unit.

.. list-table:: Collisions
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - ``be_xfer`` and ``be_cpl`` offered together
     - The request is taken first. A completion of its tag then waits for
       the chunk.
   * - ``be_cpl`` and ``chunk_done`` of one tag together
     - Taken in round-robin order. The command joins once, in the later
       event.
   * - ``tag_free`` while an abort names the tag
     - The free waits, and the acknowledgement (or the release sweep after a
       whole-function acknowledgement) frees it
   * - Back-end completion in the cycle its abort is issued
     - The completion counts, and the tag is freed after the acknowledgement
   * - Timeout and completion of one tag
     - A timeout event taken after the completion is ignored. One taken
       before it posts the event and the abort, and the command still
       completes once.
   * - ``fw_cpl`` after the reclaim of its tag
     - Dropped, because the command is no longer held by firmware
   * - Fence while a command of the function waits in a dispatch queue
     - The command is dropped at the queue head and completes with ``drop``
   * - Fence while a command of the function is in a dispatch output
       register
     - The command is still sent. The whole-function abort or the reclaim
       sweep waits for it.
   * - Allocation and an event on the same tag
     - Cannot happen, because events on a free tag write nothing

6. Idle
=======

``idle_o`` is 1 when the free list is filled and no event, landing,
dispatch, join, build, abort, sweep, timeout candidate, ``gen_chk`` response,
forwarded transfer request, context invalidation or SQ drain is pending, every fence edge has been seen, and either
``timeout_i`` is 0 or no command other than an Asynchronous Event Request is
in flight. Tags held by the back end or firmware do not keep the unit awake,
because their completions wake it. The timeout clock counts only while the
unit is clocked.

7. Not built
============

The items below are not built.

- A single-tag ``fw_abort`` of a command that has not yet been dispatched,
  or of one already complete, is ignored.
- A timeout of a command still queued for dispatch is not reported. The time
  is counted from the dispatch handshake.
- The dispatch time is 32 bits. A command outstanding for more than 2^32
  cycles after ``timeout_i`` was 0 may be reported late.
- A firmware chunk is counted when its ``chunk_start`` arrives, a few
  cycles after the PRP engine accepted ``fw_xfer``. A ``fw_cpl`` of the same
  command that arrives in between joins without the chunk, so firmware must
  post an admin completion only after ``FW_XFER_STATUS`` of its last chunk
  shows done.
- A firmware transfer accepted just before the reclaim of its tag is not
  counted, so the function reset does not wait for its chunk. The data
  mover checks the fence before the chunk's DMA, but the reset can end
  before the chunk reaches that check.
- A request forwarded before the first error of its command was recorded
  is not failed. The data mover's tag error flag covers it while an earlier
  chunk of the tag is still held there.
- A stray transfer request whose tag also has counted chunks in flight is
  retired by the first ``chunk_done`` of that tag, so one counted chunk is
  then retired by the stray chunk's done, and its error status may be taken
  for the command.
- Synthesis of the unit alone at the slow corner misses the 2.6 ns clock.
  The worst paths are the timeout age compare in ``hn_cmd_tracker_join``
  (32-bit subtract behind the high fanout of the cycle count), the
  per-function counts in ``hn_cmd_tracker_count``, and the input valids
  through the event arbiter to the readies.
