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
     - Top of the unit, tag limit ready and idle
   * - ``hn_cmd_tracker_inbuf``
     - Input buffers of every port source with registered readies, and the
       holds that keep the order of one tag's events between buffers
   * - ``hn_cmd_tracker_event``
     - Input buffers, event sources, their holds and room, the places
       reserved for buffered sources, and the select stage of the event
       pipeline
   * - ``hn_cmd_tracker_decide``
     - Decide and write stages, same-tag forwarding, firmware event and abort
       FIFOs
   * - ``hn_cmd_tracker_state``
     - Per-tag state RAM, its copies for the sweep, the timeout scan and the
       generation check, write-through bypass and reset clear
   * - ``hn_cmd_tracker_sweep``
     - Fence edges, whole-function aborts, abort output register and sweep
   * - ``hn_cmd_tracker_disp``
     - Landing register, PRP context, dispatch queues, output registers,
       waiting dispatch events and the places given back to the fetch unit
   * - ``hn_cmd_tracker_join``
     - Command records, join queue, completion build, dispatch times and
       timeout scan
   * - ``hn_cmd_tracker_prp``
     - Transfer request part, PRP context invalidation FIFO and its select
       against the landing context, and the end of a firmware completion
   * - ``hn_cmd_tracker_xfer``
     - Transfer request FIFO toward the PRP engine and stray table of
       firmware chunk starts
   * - ``hn_cmd_tracker_count``
     - Per-function and per-SQ counts, reservations, limits, room, busy,
       quarantine count and SQ drain
   * - ``hn_cmd_tracker_room``
     - Places held per function at the back-end transfer port and the
       ``be_xfer_room_o`` register
   * - ``hn_cmd_tracker_gen``
     - Free list, the enable after the reset fill and the ``gen_chk``
       answer
   * - ``hn_cmd_tracker_tagq``
     - Tag queue in a one-read one-write RAM with a three-entry read-ahead
       buffer, used for the free list (tag and generation) and the join queue
       (tag and lstat)
   * - ``hn_fifo``
     - Shared small flop FIFO, used without bypass for the event, abort,
       invalidation and dispatch queues and the two-entry input buffers

Each tag has the per-tag fields below. They are written only by the event
pipeline, which also carries allocation and the two dispatch handshakes as
events, so every field has one writer.

.. list-table:: Per-tag state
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
     - 4
     - Status set by the block (section 2.5)
   * - abort, fwait
     - 2
     - Single-tag abort outstanding, free waiting for an acknowledgement
   * - tout
     - 1
     - Timeout already reported
   * - quar, acked
     - 2
     - Taken back from firmware and quarantined, acknowledgement seen
   * - mbdisp
     - 1
     - Delivered to the mailbox

2. Pipeline
===========

2.1 Landing and dispatch
------------------------

An SQE is accepted when the free list has a tag ready, no SQE was accepted
in the cycle before, and the landing register is empty or its PRP context is
being taken. In the accept cycle the tag is popped, the record is written,
the counts move and an allocation event is sent to the event pipeline. The
free list carries the generation with each tag, so the landing needs no read
of the per-tag state. The landing register then presents the PRP context,
and the command enters its queue in the cycle the PRP context is taken.
The fetch unit hands an SQE over only with a place taken in the queue of
its destination, so the queue always has room and the landing never waits
for it. A queue head
is loaded into an output register and presented on ``be_cmd`` or ``mbox``,
and the handshake sends a dispatch event (section 2.3). From ``sqe_valid_i``
taken to the dispatch valid takes 3 cycles with the PRP engine ready, and
one SQE can be accepted every second cycle (section 2.3).

The landing checks FUSE (CDW0 bits 9:8) and PSDT (CDW0 bits 15:14) as
listed below. A command that completes at once skips the PRP context and
the queues and goes to the event pipeline as an immediate completion with
Invalid Field in Command. Its landing register is empty one cycle after the
immediate event is taken, before the next SQE is accepted, which keeps the
event grant off ``sqe_ready_o``.

.. list-table:: Landing check
   :header-rows: 1
   :widths: 40 60

   * - Command
     - Outcome
   * - FUSE not 00b, any command
     - Completes at once
   * - PSDT 11b, any command
     - Completes at once
   * - PSDT 01b or 10b, admin command
     - Completes at once
   * - PSDT 01b or 10b, I/O command
     - Dispatched, context written with ``sgl`` set
   * - PSDT 00b
     - Dispatched, context written with ``sgl`` clear

The context carries SQE bytes 24 to 39 in ``prp1`` and ``prp2`` for both
kinds of data pointer, so an SGL command's context holds SGL1 as the SQE
gives it.

The back-end queue holds four commands and the mailbox queue two. The
places are counted by the fetch unit (fetch unit page, section 6), and
``disp_free_o`` gives them back one cycle after a command leaves its queue
into the output register, is dropped for a fence, or completes at once at
the landing. Up to two places of one destination are given back in a cycle.
A stalled back end therefore never blocks the mailbox and the reverse, and
``a_be_place`` and ``a_mb_place`` check that no command enters a full
queue. The unit is not idle while ``disp_free_o`` is nonzero.

A queue head of a fenced function is not loaded. It is sent to the event pipeline as a drop, and its command
completes with ``drop`` set. The queues see ``func_fence_i`` one cycle late,
so a head loaded in the first fenced cycle is still sent. A command already
in the mailbox output register when its function is fenced stays offered
until the mailbox takes it. The sweep then takes it back like any other
command held by firmware.

2.2 Input buffers
-----------------

``be_xfer``, ``be_cpl``, ``be_abort_ack``, ``evt_ack``, ``chunk_start``,
``chunk_done``, ``tag_free`` and ``fw_abort`` each enter through a FIFO of
two entries, and the FIFO heads are the event sources. The ready of each is
high while its FIFO is not full and the free list fill is done. It comes
from registers, so no ready of the unit depends on a valid or a payload of
the same cycle, and no path runs from an input port through the event
select to an output port. An event from a port reaches the select stage one
cycle after its handshake.

``chunk_start``, ``tag_free`` and ``fw_abort`` may each put an entry into a
queue behind the pipeline: the stray table, the context invalidation FIFO
and the abort FIFO. Their readies also need a place in that queue for every
entry of the buffer after the push, counted one cycle ahead from the queue,
the events in the decide and write stages and the event granted in that
cycle. Those places are kept free of the other sources that use the queue,
so a buffered entry of these three waits only for its turn and is decided
within a few cycles of its handshake. The stray table has three entries and
serves chunk starts alone. The other two queues have four, so the other
sources keep three places.

``fw_cpl`` is copied into a register while its posting write holds it, and
the copy is the event source. Its ready rises, from a register, once the
event has been taken and, when the event accepted the completion, once the
PRP engine has taken the context that ends the command's transfers. That
context is counted through the pops of the invalidation FIFO from its push.
The write to ``FW_CPL_STATUS`` therefore ends after the context is written,
and a transfer started after it is refused. The completion's CQE may leave
before the write ends.

The buffers keep the order of the handshakes where one event of a tag must
be decided before another. The holds below apply to the buffer heads. Where
a hold looks at a port, it reads a register that holds the port's valid and
tag of the cycle before, taken when the port was refused, so no port
reaches the select stage.

.. list-table:: Holds between buffers
   :header-rows: 1
   :widths: 30 70

   * - Head
     - Held while
   * - ``be_cpl``
     - A transfer request of its tag is in the ``be_xfer`` buffer or was
       refused on ``be_xfer`` in the cycle before. The back end offers a
       completion only after its last request has been accepted or while
       that request is still offered, so every earlier request of the tag is
       selected first.
   * - ``fw_cpl`` register
     - A ``chunk_start`` is buffered or was refused in the cycle before,
       whatever its tag. The register is selected one cycle after the offer
       at the earliest, so a start offered no later than the completion is
       counted first.
   * - ``be_xfer``
     - A ``chunk_done`` of its tag is buffered, so a data error whose done
       was taken before the request fails the request
   * - ``chunk_done``
     - A ``chunk_start`` is buffered, whatever its tag, so a firmware chunk
       is counted before its done. The buffered start waits only for a
       mailbox dispatch event and its turn, so the hold is short.

The back end holds a tag from the cycle after its ``be_cmd`` handshake until
the handshake of its completion. A request transferred outside that span is
stray, but it can wait in its buffer while the dispatch event of its tag is
taken, or be decided ahead of a completion that the hold above keeps in its
buffer. Its row then shows the tag held, so the buffer marks the request
refused in the cases below, and the decide stage treats a marked request as
stray whatever the row shows.

.. list-table:: Requests marked refused
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Mark
   * - Request transferred in the cycle of the ``be_cmd`` handshake of its
       tag
     - Set at the push
   * - Request buffered in the cycle of the ``be_cmd`` handshake of its tag
     - Set on the entry
   * - Request transferred while a completion of its tag waits in the
       ``be_cpl`` buffer
     - Set at the push, unless the request was offered and refused in the
       cycle that completion was taken. Each completion lets one such
       request through.

2.3 Event pipeline
------------------

Every per-tag update passes through one event pipeline, which takes one
event per cycle. Allocation is taken in every cycle it is offered, because
the landing path has already popped the tag, and allocation never comes in
two cycles in a row. A sweep event that has waited two cycles goes next,
because a function reset waits for the sweep. Every other cycle is given to
one of three classes in turn: the back-end dispatch event, the mailbox
dispatch event and the round robin of the other event sources.
A class that is given a turn is passed over until both others have had one
or have not asked. The round robin asks for a turn only once one of its
sources has waited a cycle, so the turn is chosen from registers, and a
turn it asked for is spent even when its source has meanwhile lost its
room. A cycle that no class asks for goes to the sweep, then to the round
robin.

Each dispatch path holds its dispatch event in a register from the cycle
after the handshake until the pipeline takes it, which keeps
``be_cmd_ready_i`` and ``mbox_ready_i`` off the event arbiter. Its output
register is not reloaded while that register is full, and it still holds
the command, so it names the waiting tag. While a dispatch
event waits, the heads of the ``be_cpl``, ``be_xfer`` and ``fw_cpl`` buffers
are not selected if they name its tag. The ``chunk_start`` head is not
selected while any mailbox dispatch event waits, whatever its tag. A
completion or transfer request that follows the handshake by one cycle is
therefore decided after bedisp or fwheld is set.
Landing and dispatch share the pipeline, so a steady stream of SQEs is taken
at one per two cycles while no other source waits, which the 64-byte SQE on
the 256-bit fetch path does not exceed.

Every source has the wait bound below, in cycles in a row in which it is
offered with room and not taken. A sweep turn comes at most once in five
cycles, because a taken sweep tag is followed by at least two cycles
without one. A class therefore has its turn after at most two turns of the
other classes, with the allocations and sweep turns between them, and a
round-robin source waits behind every other source of the round robin at
most once. Each bound is asserted per source in simulation
(``a_*_wait_bound`` in ``hn_cmd_tracker_event``).

.. list-table:: Wait bounds in the select stage
   :header-rows: 1
   :widths: 40 20 40

   * - Source
     - Cycles
     - Counted while
   * - Allocation
     - 0
     - Offered
   * - Sweep
     - 3
     - The event and invalidation FIFOs have room
   * - ``be_fire``, ``mb_fire``
     - 8
     - The dispatch event waits
   * - Each round-robin source
     - 129
     - Its head is valid, not held, and its queues have room

The round-robin bound is 9 cycles to the first turn of the round robin and
10 cycles between turns, for each of the 12 other sources, so 9 + 12 x 10.
In the unit tests the longest wait of a round-robin source is 25 cycles.

.. list-table:: Event sources
   :header-rows: 1
   :widths: 25 75

   * - Source
     - Action
   * - Allocation
     - Sets busy, func, admin, aer and lstat (Invalid Field for an immediate
       completion) and clears the other fields
   * - ``be_fire``, ``mb_fire``
     - Sets bedisp or fwheld
   * - ``be_cpl``
     - Completion arrived, status and dword 0 written. Dropped with
       ``EVT_STRAY_CPL`` (function 0, info = tag) and a simulation warning
       when the tag is not busy, not dispatched to the back end or already
       complete.
   * - ``fw_cpl``
     - As ``be_cpl`` for a firmware-held command with a matching
       generation. Dropped without notice otherwise.
   * - ``be_xfer``
     - Chunk count up, and the request forwarded to the PRP engine. A stray
       request is forwarded stray and posts ``EVT_STRAY_CPL`` (section 2.4).
   * - ``chunk_start``
     - Chunk count up, while firmware holds the command and it is not
       complete. A later one (after a reclaim) is not counted and its tag
       goes to the stray table (section 2.4).
   * - ``chunk_done``
     - Chunk count down. An error status sets lstat if it is empty. A done
       with ``CHUNK_STRAY`` is retired without a count.
   * - ``tag_free``
     - Free, or wait when an abort that names the tag is outstanding. A
       quarantined tag is freed but not pushed to the free list unless its
       acknowledgement has been seen.
   * - ``be_abort_ack``
     - Clears a single-tag abort and frees a waiting tag, or clears a
       whole-function abort and starts a release sweep. Posts
       ``EVT_ABORT_DONE`` with the function of the abort and info = tag,
       with bit 15 set for a whole-function abort.
   * - ``fw_abort``
     - Single-tag abort to the back end, or a whole-function abort request
   * - ``evt_ack``
     - Ends the quarantine of its tag (section 2.8)
   * - Immediate, queue drops
     - Completion arrived with no chunks
   * - Sweep
     - Reclaim or release one tag (section 2.7)
   * - Timeout
     - Timeout report and abort (section 2.9)

The pipeline has three stages. In the select stage an event is chosen and
its tag is given to the read port of the state RAM. In the decide stage the
row is read, the actions above are decided and the new row is formed. In
the write stage the row is written back and the side effects (join, free
list push, firmware event, abort, transfer forward, context invalidation,
counts) take place. An event in the decide stage that names the tag of the
event in the write stage, or of the row written in the cycle before, takes
that row instead of the RAM data. The first is forwarded in the decide
stage, the second by the RAM's write-through bypass. The decision therefore
always sees every earlier event, and two events on one tag may follow each
other in consecutive cycles. The pipeline never stalls, so every room
condition of this section counts the events in both later stages.

The pairs of events below on one tag are decided in consecutive cycles in
the unit tests (``trk_pipe``, ``trk_pipe_large``). Each of them is required
to occur there at least once.

.. list-table:: Same-tag pairs in consecutive cycles
   :header-rows: 1
   :widths: 40 60

   * - Earlier event
     - Later event
   * - Allocation
     - Immediate completion
   * - ``be_fire``
     - ``be_cpl``, ``be_xfer``
   * - ``mb_fire``
     - ``chunk_start``
   * - ``be_xfer``
     - ``be_cpl``
   * - ``be_cpl``
     - ``chunk_done``
   * - ``chunk_done``
     - ``be_cpl``
   * - ``chunk_start``
     - ``fw_cpl``
   * - ``fw_cpl``
     - ``chunk_done``

The ``gen_chk`` port, the sweep and the timeout scan each read their own
copy of the fields they need (section 3). The write stage writes every copy
in the same cycle, and a ``gen_chk`` read of the tag written in that cycle
takes the written value, so a generation moved in cycle n fails a check
made in cycle n or later.

A command joins when its completion has arrived and its chunk count is zero,
in whichever event makes the second condition true. The tag then goes on the
join queue, whose RAM holds every tag, so the pipeline never stalls on it.
Sources that may post a firmware event or an abort are taken only while the
event FIFO and the abort FIFO (four entries each) have a free place for them
and for the events already in the decide and write stages. A buffered
``fw_abort`` already holds its place (section 2.2). ``tag_free`` is
accepted while the context invalidation FIFO (section 2.4) has a place for
it, and is then decided within one round-robin turn.

2.4 Transfer requests
---------------------

A back-end transfer request is taken from its buffer by the event pipeline
and counted in its write stage. It is taken only while the forward FIFO
(four entries) has room for it and for the requests already in the
pipeline. The write stage pushes it into the FIFO as ``trk_xfer_t``, with
``failed`` set when lstat already holds an error status, and the FIFO head
is presented on ``xfer``. The PRP engine turns a failed request into
skipped segments, so every chunk requested after the first error of a
command does no DMA.

A request for a tag that the back end does not hold is stray: its tag is
not busy, not dispatched to the back end or already complete, or the
request is marked refused (section 2.2). A stray request is not counted and
changes no row. It is forwarded with ``failed`` and ``stray`` set. The PRP
engine gives each of its segments ``skip`` = ``CHUNK_STRAY``, above the
fence, so it reads no list or descriptor, writes no walk state back and
does no DMA, and the data mover returns its Transfer done with the error
flag. Its ``chunk_done`` comes back with ``CHUNK_STRAY``, which the decide
stage retires without a count, so the chunks of a command that later holds
the tag are never touched. Its place is released as for any other request
(section 2.6).

A stray request posts ``EVT_STRAY_CPL`` with function 0 and info = tag with
bit 15 set, and a simulation warning is printed. The port never waits for
firmware, so the request is admitted without room in the event FIFO. The
decide stage posts the event only if the FIFO has a place after the push of
the write stage, and otherwise drops it. The other sources that post events
count every transfer request in the decide and write stages as a poster,
so a posted stray event never takes a place reserved for them.

A firmware ``chunk_start`` for a command that firmware no longer holds,
which happens when a transfer was accepted just before a reclaim, is not
counted either. Its tag is held in the stray table, and the next
``chunk_done`` of that tag is retired there instead of being counted.

A tag freed from an admin command is also sent to the PRP engine on the
context channel, with the next generation, both PRPs 0 and ``sgl`` clear,
through a FIFO of
four entries. The PRP engine then refuses a late firmware transfer that
still names the old generation. A firmware completion and a reclaim send the
same context at once rather than at the free, because the command stops
being live for firmware there (interface specification, section 11.6). A
transfer checked once that context has reached the PRP engine is refused
even while the CQE is still in flight. One checked in the few cycles between
the completion event and the context write is still accepted, and its chunk
is absorbed as stray.
This invalidation goes ahead of a landing's context unless that context is
already being presented. Sources that may free or reclaim a tag
(``tag_free``, ``be_abort_ack``, ``fw_cpl`` and the sweep) are taken only
while the FIFO has room for them and for the events in the pipeline. A
buffered ``tag_free`` already holds its place.

Context rows and generations are not cleared by block reset, and an I/O
tag's row is never invalidated, so the generation alone cannot tell a free
tag. The tracker keeps a live bit per tag in flops (``tag_live_o``, one bit
per tag). It is set when the PRP engine takes the tag's landing context,
cleared at every free and at the invalidation of a firmware completion or a
reclaim, and cleared by block reset. The PRP engine refuses a firmware
transfer whose tag is not live.

2.5 Completion build
--------------------

The join queue head is popped when the build stage is empty or leaving. The
record RAM and the status RAM are read in the pop cycle, the request is
formed the next cycle into the ``cpl`` output register, and ``drop`` is set
when the function is fenced. The join queue carries lstat with the tag, so
the build reads no per-tag state. The per-SQ count falls when ``cpl`` is
taken. From the decide stage of the joining event to ``cpl_valid_o`` takes 6
cycles, and one request can leave per cycle.

A ``chunk_done`` with a status other than ``CHUNK_OK`` sets lstat while it
is still empty, so the first error recorded wins. A lstat other than none
replaces the status with the generic status below, and Invalid Field also
clears dword 0.

.. list-table:: Status set by the block
   :header-rows: 1
   :widths: 35 35 30

   * - Cause
     - lstat
     - Status (SCT 0h)
   * - Immediate completion
     - Invalid Field
     - 02h
   * - ``CHUNK_DATA_ERR``, ``CHUNK_FENCED``
     - Data Transfer Error
     - 04h
   * - ``CHUNK_PRP_ERR``
     - PRP Offset Invalid
     - 13h
   * - ``CHUNK_SGL_TYPE``
     - SGL Descriptor Type Invalid
     - 11h
   * - ``CHUNK_SGL_SEG``
     - Invalid SGL Segment Descriptor
     - 0Dh
   * - ``CHUNK_SGL_NUM``
     - Invalid Number of SGL Descriptors
     - 0Eh
   * - ``CHUNK_SGL_LEN``
     - Data SGL Length Invalid
     - 0Fh
   * - ``CHUNK_SGL_GRAN``
     - SGL Data Block Granularity Invalid
     - 1Eh

2.6 Room per function at the back-end port
------------------------------------------

``hn_cmd_tracker_room`` counts the places of the back-end transfer port of
interface section 8.5. A request is pending from its transfer on
``be_xfer`` until the write stage of its event, which names its tag's
function, and is then counted for that function until the PRP engine's
``room_free_i`` strobe with that function. Every request the unit accepts is
forwarded to the PRP engine, so each is freed by exactly one strobe. A
pending request is reserved in every function's bit, because its function
is not known at the port. A stray request has no function, so it stays
pending until its strobe, which comes with ``room_free_stray_i`` set. The
counts and the bits are registers.

.. list-table:: Room registers
   :header-rows: 1
   :widths: 25 15 60

   * - Register
     - Bits
     - Content
   * - count, per function
     - 5
     - Requests of the function from the write stage to their free (0 to 8)
   * - total
     - 5
     - Sum of the counts (0 to 20)
   * - pending
     - 5
     - Requests taken at the port and not yet in the write stage, and stray
       requests not yet freed
   * - room
     - ``NUM_FUNC``
     - ``be_xfer_room_o``

Bit f of the next cycle is set when count f plus pending is below
``ROOM_FUNC`` (8) and total plus pending is below ``ROOM_TOTAL`` (20), with
the counts after the cycle's transfer, write-stage event and free. A
transfer in cycle n that takes the last place of a function, or of all,
therefore clears the bits in cycle n + 1, and a ``room_free_i`` strobe in
cycle n sets them again in cycle n + 1. Moving a request from pending to
its function's count never lowers a bit. The bits are 0 in reset and until
the free list fill is done.

A bit that is low while its function holds at most 6 places and all hold
at most 18 is held low only by pending requests, and it rises in the cycle
after enough of them have reached the write stage. A request that finds the
event pipeline free is written 3 cycles after its transfer, and the input
buffer leaves one idle cycle in a burst after its second request. In the
``trk_room`` row, a burst of four requests of one function against a
function holding 6 places raises the second function's bit 3 cycles after
the first cycle without a request (4 cycles after the last transfer). A
free raises a bit 1 cycle after the ``room_free_i`` strobe. Both are within
the 6 cycles of the liveness rule in interface section 8.5.

Note that every cycle a pending request waits in its input buffer delays
the rise by one more cycle. The wait is bounded by section 2.3, because the
request is a round-robin source. A request waits at most 129 cycles as the
head of its buffer, and longer only while an earlier event of its tag is
decided first or the forward FIFO is full. The liveness rule is met with 3
cycles to spare while the event pipeline takes the pending requests without
waiting.

Both limits are compared with and without this cycle's transfer, and the
port's handshake only selects between the two results, so ``be_xfer_valid_i``
reaches the room register through one mux and no ready depends on the room
logic.

The unit asserts that the counts never exceed 8 and 20 and never fall below
0, that pending plus total never exceeds 20, that a stray free has a stray
request to free, and that every request's function had its bit set in the
cycle the request was first offered. The
last check keeps the room bits of that cycle in a simulation-only FIFO,
from the transfer to the write stage, because requests reach the write
stage in the order of their transfers.

2.7 Fence, abort and sweep
--------------------------

A rising ``func_fence_i`` bit requests a whole-function abort and a reclaim
sweep for that function. Several functions can be handled at once. The abort
output register takes a whole-function request before the single-tag abort
FIFO. A whole-function abort of a function waits while the back-end output
register holds a command of that function, so the abort follows every
command the back end receives.

The sweep walks the tags in a circle for the functions in its reclaim and
release masks. It takes back a firmware-held command, posts
``EVT_FUNC_RESET`` with the tag and the generation the command had, sets
quar and sends the context invalidation. It also frees tags whose free
waited for a whole-function acknowledgement. It reads one row of its copy a
cycle and judges it in the cycle after. A tag that needs one of these
actions, or that a waiting dispatch event or an event in the decide or
write stage names in the cycle of its read or the cycle after, is held in a
register until its event is taken, and the sweep waits meanwhile. The read
issued in the cycle a tag is held is dropped and issued again later. The sweep and scan copies take the write-through
bypass of the generation copy, so a read in the cycle of a write returns the
written row. The event decides again from the pipeline's row. Any other tag
is passed without an event.

Requests are taken into the masks only when neither the mailbox output
register nor a waiting mailbox dispatch event holds a command of a function
to reclaim. A request joins a running sweep,
which then goes on for ``NUM_TAGS`` more tags from where it stands, so every
tag is visited after every request it carries. A function that holds no tag
and no reservation, and has no abort outstanding, leaves the reclaim mask at
once, because nothing of it is left to reclaim. This lets its reset end
without waiting for the sweep, and keeps a sweep that is still running from
reclaiming the function's next commands.

A held tag goes ahead of the dispatch events once it has waited two cycles,
and allocation never comes in two cycles in a row. While the event FIFO and
the invalidation FIFO have room, a held tag is therefore taken within three
cycles, and each held tag delays the sweep by at most five cycles, whatever
the traffic. A pass ends within ``NUM_TAGS`` + 5 x h cycles of its last
request, where h is the number of tags it held, plus two cycles for every
cycle in which a held tag waits for room in either FIFO. With no tag held
this is 1,024 cycles in the large build and 256 in the small one. A
function whose tag frees waited for its whole-function acknowledgement stays
busy until the release sweep has reached those tags, which can take the
whole bound after the acknowledgement.

2.8 Quarantine
--------------

A reclaimed tag keeps quar set through its free. At the free its generation
moves on and its function's counts fall as for any tag. If acked is clear,
the tag stays out of the free list and the quarantine count rises. If acked
is set, the free clears quar and acked in the same write and pushes the tag.
An ``evt_ack`` event is matched when quar is set, acked is clear and its
generation equals the generation the command had, which is gen while the
tag is still busy and gen - 1 once it has been freed. A matched
acknowledgement of a busy tag sets acked. A matched acknowledgement of a
freed tag clears quar, pushes the tag and lowers the quarantine count. Every
other ``evt_ack`` writes nothing, so a repeated acknowledgement can never
push a tag twice. No tag on the free list has quar set.

The pipeline asserts the rules below in its decide stage, on the row after
forwarding.

- An allocation event finds busy and quar clear.
- A dispatch event finds busy set.
- Every push to the free list is the free of a busy, complete tag with quar
  clear, the free of a tag with quar and acked set, or a matched
  acknowledgement of a freed tag with quar set and acked clear.
- The quarantine count never falls below 0 nor rises above ``NUM_TAGS``.

The quarantine count is subtracted from the free tags in the room
conditions of section 4. Block reset clears it with the rest of the state,
and the free list fill puts every tag back.

2.9 Timeout
-----------

The dispatch handshake writes the cycle count into one of two time RAMs, one
for each dispatch path. When ``timeout_i`` is not 0, a scan reads one tag per
cycle from its copy of the per-tag state. A tag that is busy, dispatched,
not complete, not an Asynchronous Event Request and not yet reported has
its dispatch time read in the cycle after. Its age is subtracted in two
16-bit halves over two cycles, and it is compared five cycles after its row
was read. A command older than ``timeout_i`` cycles is
sent to the event pipeline with its generation. The pipeline decides again
from its own row, posts ``EVT_CMD_TIMEOUT`` (info = tag) and, for a back-end
command without an abort outstanding, a single-tag abort. A hit of the scan
that meets a full candidate register rewinds the scan to its tag. A command is
reported between ``timeout_i`` and ``timeout_i`` + ``NUM_TAGS`` + 16 cycles
after its dispatch while the event FIFO has room, inside the bound of
``timeout_i`` + 2 x ``NUM_TAGS`` of the interface specification.

2.10 Other latencies
--------------------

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
     - 7
   * - Command leaving a dispatch queue to its place on ``disp_free_o``
     - 1
   * - Count of an SQ reaching 0 to ``sq_drain_done_o``
     - 0 (the first cycle the count is 0)

The arbiter must therefore not grant one function twice within 2 cycles.

3. Memories
===========

The arrays are listed below for the large build. No per-tag array is kept in
flops, because no rule needs every tag in the same cycle. The join, abort
and sweep rules read one tag at a time.

.. list-table:: Arrays
   :header-rows: 1
   :widths: 30 20 50

   * - Array
     - Size
     - Kind
   * - Free list
     - 1,024 x 14
     - 1R1W, tag and generation, filled with every tag (generation 0) after
       reset
   * - Join queue
     - 1,024 x 14
     - 1R1W, tag and lstat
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
     - 1,024 x 33
     - 1R1W: the fields of section 1 and the chunk count, read and written
       by the event pipeline
   * - Sweep copy
     - 1,024 x 10
     - 1R1W: busy, func, fwheld, done, fwait
   * - Scan copy
     - 1,024 x 11
     - 1R1W: busy, gen, admin, aer, bedisp, fwheld, done, tout
   * - Generation copy
     - 1,024 x 6
     - 1R1W: busy, gen, done, for ``gen_chk``
   * - Input buffers
     - 2 entries each
     - Flops, ``be_cpl``, ``be_xfer``, ``be_abort_ack``, ``evt_ack``,
       ``chunk_start``, ``chunk_done``, ``tag_free`` and ``fw_abort``, and
       one register for ``fw_cpl``
   * - Transfer request FIFO
     - 4 x 79
     - Flops
   * - Stray table
     - 3 x 10
     - Flops, firmware chunk starts only
   * - Context invalidation FIFO
     - 4 x 20
     - Flops
   * - Tag queue read-ahead
     - 3 entries each
     - Flops, free list and join queue
   * - Per-SQ counts
     - 514 x 11
     - Flops, the drain answers in the cycle a count reaches 0
   * - Per-function counts and limits
     - 64 x 44
     - Flops, every function's room is computed in every cycle
   * - Back-end port places
     - 64 x 4
     - Flops, with the total, pending and room registers

The free list is filled with tags 0 to ``NUM_TAGS`` - 1 in ``NUM_TAGS``
cycles after reset, and the per-tag state RAM and its three copies are
cleared in the same cycles through their write port. No input is accepted
and ``func_room_o`` stays 0 until the fill is done. Every other RAM is read
only for a tag that has been written since reset.

Each copy is written by the write stage in the same cycle as the state RAM.
Each read port of the state RAM and the copies keeps the word written in its
read cycle when the addresses match and returns it in place of the RAM data,
because the RAM returns the old word for such a read.

4. Counts and room
==================

Each function keeps the tags it holds, the tags reserved for it, the
Asynchronous Event Requests it holds and its limit (reset value
``NUM_TAGS``). Reservations rise by the count of ``arb_rsv``, fall by the
count of ``fetch_rel`` and fall by one for each landed SQE. The unit also
keeps the count Q of quarantined tags. The room outputs are registered from
these conditions, with used = held + reserved.

.. list-table:: Room
   :header-rows: 1
   :widths: 30 70

   * - Output
     - Condition
   * - ``func_room_o``
     - used + 8 + 2 <= limit, and all used + Q + 8 + 2 x ``NUM_FUNC`` <=
       ``NUM_TAGS``
   * - ``func_admin_room_o``
     - used + 1 <= limit, and all used + Q < ``NUM_TAGS``

``trk_busy_o`` is set while the function holds or has reserved a tag, has a
whole-function abort requested or unacknowledged, has a fence edge not yet
taken or a reclaim sweep not yet finished. ``trk_drain_busy_o`` is the same
without the sweep and without Asynchronous Event Requests that have been
delivered to the mailbox. An Asynchronous Event Request still waiting for
dispatch counts, and one that firmware has completed is left out until its
tag is freed. A quarantined tag
counts for no function.

5. Ordering and collisions
==========================

The outcomes below hold inside the unit.

.. list-table:: Collisions
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - ``be_xfer`` and ``be_cpl`` of one tag offered together
     - Both may be buffered in the same cycle. The completion is held until
       the request has been selected, so the request is counted first and
       the completion then waits for the chunk.
   * - ``be_cpl`` and ``chunk_done`` of one tag together
     - Taken in round-robin order. The command joins once, in the later
       event.
   * - ``chunk_done`` with an error, then ``be_xfer`` of one tag
     - The request waits for the buffered done and is forwarded failed
   * - ``be_xfer`` of a tag in the cycle of its ``be_cmd`` handshake, or
       buffered in that cycle
     - Refused as stray, also when it is decided after the dispatch event
   * - ``be_xfer`` of a tag after its ``be_cpl`` was taken, the request not
       on offer then
     - Refused as stray, also when it is decided ahead of the completion
   * - ``chunk_start`` and its ``chunk_done``
     - The done waits while the start is buffered, so the chunk count never
       falls below 0
   * - Two events of one tag in consecutive cycles
     - The later one takes the earlier one's row by forwarding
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
   * - ``evt_ack`` before the free of its quarantined tag
     - acked is set, and the free pushes the tag
   * - ``evt_ack`` repeated, or with another generation
     - Writes nothing
   * - Fence while a command of the function waits in a dispatch queue
     - The command is dropped at the queue head and completes with ``drop``
   * - Fence while a command of the function is in a dispatch output
       register
     - The command is still sent. The whole-function abort or the reclaim
       sweep waits for it.
   * - Allocation and an event on the same tag
     - Cannot happen, because events on a free tag write nothing, and a
       quarantined tag is not on the free list

6. Idle
=======

``idle_o`` is 1 when the free list is filled and no event in the pipeline,
landing, dispatch, waiting dispatch event, join, build, abort, sweep read,
timeout candidate, ``gen_chk``
response, buffered input, forwarded transfer request, context invalidation
or SQ drain is pending, every fence edge has been seen, no place of the
back-end port is held or pending, and either ``timeout_i`` is 0 or no
command other than an Asynchronous Event Request is in flight. Tags held by
the back end or firmware, and quarantined tags, do not keep the unit awake,
because their completions and acknowledgements wake it. A held place keeps
it awake, because ``room_free_i`` is a strobe without a ready, so the unit
is always clocked when a free arrives. The timeout clock counts only while
the unit is clocked.

The room bits hold their value while the clock is stopped, and no count can
move then, so the top does not mask them with the unit's enable. A request
that the back end offers on a set bit wakes the unit.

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
- A late firmware chunk start whose tag also has counted chunks in flight
  is retired by the first ``chunk_done`` of that tag, so one counted chunk
  is then retired by the stray chunk's done, and its error status may be
  taken for the command.
- An acknowledgement repeated after its tag has been reused 16 times, and
  quarantined again by a later reset with the same 4-bit generation, ends
  that later quarantine.

The timing of the unit is given in ``doc/timing.rst``. The age subtract of
the timeout scan is split over two cycles to keep it off the unit's latest
paths.
