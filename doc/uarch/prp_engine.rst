==================================
Heuchera-NVMe PRP Engine
==================================

1. Structure
============

The PRP engine (``hn_prp_engine``) turns each transfer request into one or
two host segments. Back-end requests come from the tracker (``be_xfer``, of
type ``trk_xfer_t``), which has already counted their chunks. Firmware
requests come from the firmware registers, and for each accepted one the
engine sends a ``chunk_start`` so that the tracker counts it. The engine is
built from the parts below.

.. list-table:: Parts
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Content
   * - ``hn_prp_engine``
     - Stage 3 register, line demand and segment build, walk write-back
   * - ``hn_prp_engine_ctx``
     - Request select, context RAM (one port, one row per tag), generation
       check and answer of firmware requests, stage 1 and 2 registers
   * - ``hn_prp_engine_geom``
     - Page split and list line geometry of stage 2
   * - ``hn_prp_engine_lines``
     - Cache of eight PRP list lines and the list reads
   * - ``hn_prp_engine_park``
     - Sixteen park slots for chunks that wait for a list line or for an
       earlier chunk of their tag
   * - ``hn_prp_engine_out``
     - Start queue and segment queue, four entries each
   * - ``hn_prp_engine_pkg``
     - Context row and request types, park and sequence widths

A context row holds the fields below. The row is written whole, by the
tracker's ``ctx`` and by the walk write-back.

.. list-table:: Context row (150 bits)
   :header-rows: 1
   :widths: 20 10 70

   * - Field
     - Bits
     - Content
   * - ``gen``
     - 4
     - Tag generation, checked against firmware requests
   * - ``func``
     - 6
     - Function, for the fence and the list reads
   * - ``prp1``
     - 64
     - PRP1
   * - ``prp2``
     - 64
     - PRP2, replaced by the qword address of the current list line once the
       walk leaves the first line
   * - ``widx``
     - 10
     - Index of the first data entry of the current list line (entry 0 is
       the first page after PRP1's page)
   * - ``werr``
     - 2
     - Sticky list error. Every later list entry of the command fails with it.

2. Page arithmetic
==================

Page 0 is PRP1's page and holds 4096 minus PRP1's offset bytes (``p0``).
Byte offset x of a command lies in page 0 when x < p0, and otherwise in data
entry (x - p0) / 4096 at page offset (x - p0) mod 4096. The command uses a
list when its total length exceeds p0 + 4096. Without a list, entry 0 is
PRP2. With a list, the N = ceil((total - p0) / 4096) data entries are read
from list pages. A list page runs from the list pointer's slot to the end of
its 4 KiB page, and its last slot holds the pointer to the next list page
when more than one entry remains.

A chunk is at most 512 bytes, so it touches at most two pages and becomes one
segment, or two split at the page boundary. The second segment's
``buf_off`` is the first segment's length.

3. List lines
=============

A line is an aligned 64-byte group of eight list slots. The cache keeps 3,328
bits of page numbers in flops, under the 4,096-bit limit for flop arrays. It
is read as one or two beats, from the beat holding its first needed slot to the end of the
line, with ID ``{MID_PRP, line}``. The line is allocated before its AR is
queued, so every R beat is taken at once. On landing, each entry's page
number is kept with a 2-bit status, and the chain slot's pointer is kept as
the line's next address. A line that no parked chunk waits for can be
evicted, and the chunk that needs it again reads it again. A read ahead only
takes a free line. When more than about eight commands walk lists at once,
lines are evicted before use and their entries are read again, which costs
list read bandwidth and one read latency per miss.

A function has at most two line reads outstanding, read-aheads included,
counted from allocation until the last R beat or the fence drop. A chunk
that needs a new line while its function is at that bound allocates nothing.
It parks until a read of its function ends, and the lines of its tag lose
their demand mark, so they can be evicted while it waits. A read ahead is
skipped at the bound.

When no line is free or evictable (line exhaustion), the chunk parks until
the next line event, which is the last R beat of a read, a fence drop, the
free of a landed line by a context write, or the clear of a demand mark.
Chunks that meet exhaustion are kept in the order in which they first met
it, until each is emitted. The first of them keeps the demand marks of its
tag, also while it waits for a line it has allocated. Every other chunk that
parks at exhaustion clears them. While the first chunk waits at exhaustion,
no other chunk allocates a line, no read ahead is made, and the others that
wait at exhaustion are not replayed, so the first chunk takes the next line
that becomes evictable and, holding at most two lines, is emitted. While it
waits for its own read, the others allocate as usual. When the first chunk
is emitted, or stops waiting at exhaustion, the others are woken as by a
line event.

With these rules the lines of one function whose reads the host holds are
at most four: two pending, and one landed line for each tag whose next line
is pending or that is the first of the exhaustion order. Four lines stay for the
other functions, and a chunk needs at most two.

The walk state names the current line. A chunk uses entries of the current
line and at most the first entry of the next line. When the next chunk will
start in the next line, the context is written back with that line's address
and index. The next line is read ahead when a chunk uses the current line,
so with eight 4 KiB entries a line covers 32 KiB, far more than a read
latency of 384 cycles consumes at 32 bytes a cycle.

4. Pipeline
===========

Each request passes the stages below. Without a list, one chunk of a
different tag enters every cycle that the context RAM is not written.

.. list-table:: Pipeline stages
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - S0
     - Select one of: walk write-back, ``ctx`` write, replay of a parked
       chunk, firmware request, back-end request (in that priority, except
       for the turn rule of section 5). Read or write the context RAM.
   * - S1
     - Context available. Check a firmware request's generation and answer
       it, and push its ``chunk_start``. Sample the function's fence and
       register the context row.
   * - S2
     - Compute pages, lengths, entries and the current line's geometry from
       the registered row.
   * - S3
     - Look up the current and next line, then emit the chunk to the segment
       queue, or park it and allocate the missing line. Queue a read-ahead
       line and the walk write-back.

The context row is registered in S1 and no arithmetic is done on the RAM
output, because that output arrives late through the RAM wrapper's read-hold
multiplexer. A request waits in S0 while its tag is in S1 to S3 or in the
write-back register, so chunks of one tag enter at most once every four
cycles, or every five when the walk is written back.

Up to three new requests can be in S1 to S3, and each of them may park in
S3. With sixteen park slots, one request still enters every cycle while
twelve chunks are parked.

A firmware chunk's segments leave the segment queue only after its
``chunk_start`` has been taken. ``chunk_start`` leaves in the order of
acceptance, segments in the order of emission, which differ when a chunk is
parked. A back-end request needs no place in the start queue.

5. Ordering and collisions
==========================

The outcomes below hold inside the engine.

.. list-table:: Ordering and collisions
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - Two requests of one tag in flight
     - S0 holds a request, context write or replay whose tag is in S1, S2,
       S3 or the write-back register, so each reads the walk state its
       predecessor wrote.
   * - Request of a tag that has a parked chunk
     - It parks behind it. A parked chunk replays only when no older parked
       chunk of its tag remains, so chunks of one tag leave in order. The
       older chunks of its tag are recorded when it parks.
   * - ``ctx`` for a tag with cached lines
     - Landed lines of the tag are freed, and lines still in flight are
       freed when they land.
   * - Park slot exhaustion
     - A new request enters S1 only when a park slot is free for it and for
       every new request ahead of it, so S3 never stalls on parking.
   * - Line exhaustion
     - The chunk parks until a line event. It keeps its tag's demand marks
       only when it is the first chunk of the exhaustion order (section 3).
   * - Function at its list read bound
     - The chunk parks until a read of its function ends and clears the
       demand marks of its tag. A newer chunk of the function may take the
       read that frees first.
   * - Replay offer
     - A parked chunk is offered only when every line it waits for has
       landed, or, when it parked without a line, after the end of a read of
       its function (read bound) or a line event (exhaustion) since it
       parked. It takes no S0 cycle before that.
   * - Replay and a waiting request
     - After a replay is taken while a back-end request is valid, that
       request goes before the next replay in the first cycle in which it
       can enter S1. A firmware request needs no turn, because firmware
       starts a chunk only after its last one is done, so its tag has no
       parked chunk.
   * - Line landed and allocated again before the chunk waiting for it
       replays
     - The chunk does not wait for the new read. A wait bit is cleared in
       the cycle after its line stops being pending.

A firmware request is answered in S1: ``fw_xfer_ready_o`` is high for one
cycle, and ``fw_xfer_refused_o`` is high in the same cycle when the
generation does not match. A refused request produces nothing else. The tracker writes the context of a freed admin tag again with the next
generation and both PRPs 0, so a late request that names the old generation
is refused.

6. Held list reads
==================

A list read whose R beats the host holds keeps the line pending and the
chunks that wait for it parked. The parts of the engine are affected as
listed below. While the held function has at most twelve requests that
the engine has taken and not yet emitted, at most twelve of its chunks are
parked, and no request of another function waits for the held read.

.. list-table:: Effect of a held list read
   :header-rows: 1
   :widths: 30 70

   * - Part
     - Effect
   * - Park slots
     - Hold the chunk that waits for the line, every later chunk of its tag
       that has entered, and chunks of the function that wait at its list
       read bound. Held chunks are offered for replay only when a read of
       their function ends, so they take no S0 cycles while the reads are
       held. Only a chunk that is first in the exhaustion order and waits
       there is also woken by line events of other functions.
   * - List lines
     - At most four lines of the function are pinned (section 3).
   * - List read queue
     - Not held. A read leaves it when its AR is taken, and R beats of
       other lines pass it, because each line has its own ID. A host that
       does not take the AR holds the queue, as it holds every other read
       of the master port.
   * - Stages S0 to S3
     - Not held. S3 parks a chunk rather than waiting, and S0 waits only
       while the request's own tag is in S1 to S3 or the write-back
       register.
   * - Start and segment queues
     - Not held. They take only accepted firmware chunks and emitted
       chunks.
   * - Firmware requests
     - Need a free park slot, as back-end requests do, and are otherwise
       held only for firmware's own transfer, which stays busy until its
       chunk is done.

The tracker's requests arrive in one ordered channel, so a request that the
engine cannot take holds every request behind it. A back end that has more
than twelve requests of the held function outstanding can fill the park
slots, and no request of any function then enters until the host answers.
Isolation without that condition would need the back end steered by a
per-function level, or a per-function refusal on ``be_xfer``, and the ports
of the block have neither.

When the first chunk of the exhaustion order belongs to the held function
and waits for its held read, the other chunks at exhaustion are served
without that order until the read returns. Chunks that need two lines can
then lose a landed line to eviction and read it again.

Held reads of two functions at once can pin all eight lines, and list
chunks of the other functions then wait for them at exhaustion. Chunks
without a list still pass until those waiting chunks fill the park slots.

7. Errors and fence
===================

The error rules below give each segment's ``skip``.

.. list-table:: Segment errors
   :header-rows: 1
   :widths: 45 55

   * - Condition
     - Segment status
   * - Function fenced when the chunk reaches S1
     - ``CHUNK_FENCED`` for every segment, no list read
   * - Back-end request with ``failed`` set
     - ``CHUNK_DATA_ERR`` for every segment, no list read and no walk
       write-back
   * - PRP1 bits 1:0 not zero
     - ``CHUNK_PRP_ERR`` for every segment of the command
   * - PRP2 used as a page with a nonzero offset
     - ``CHUNK_PRP_ERR``
   * - List pointer or chain pointer with bits 2:0 not zero
     - ``CHUNK_PRP_ERR`` for every entry it covers
   * - List entry with a nonzero offset
     - ``CHUNK_PRP_ERR``, and every later list entry of the command
   * - Error response on a list read
     - ``CHUNK_DATA_ERR``, and every later list entry of the command
   * - Function fenced when a line read would be presented
     - The read is dropped and every entry of the line is ``CHUNK_FENCED``

8. Idle
=======

``idle_o`` is high when no request is in S1, S2, S3 or the write-back
register, no chunk is parked, no line read is queued or outstanding, and the
start and segment queues are empty. Landed lines may stay cached while idle.

9. Not built
============

A list pointer or chain pointer in the last slot of a page when more than one
entry remains (a list page holding only its chain pointer) is reported as a
PRP error instead of being followed. The engine does not check that a chunk
lies within the command's total length beyond the list entry count.
