==================================
Heuchera-NVMe PRP Engine
==================================

1. Structure
============

The PRP engine (``hn_prp_engine``) turns each transfer request into host
segments. A command's data pointer is either PRP1 and PRP2, which give one
or two segments a chunk, or SGL1, which gives one or more. Back-end requests
come from the tracker (``be_xfer``, of type ``trk_xfer_t``), which has
already counted their chunks. Firmware requests come from the firmware
registers, and for each accepted one the engine sends a ``chunk_start`` so
that the tracker counts it. The engine is built from the parts below.

.. list-table:: Parts
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Content
   * - ``hn_prp_engine``
     - Stage 3 register, line demand, emit or park decision
   * - ``hn_prp_engine_seg``
     - PRP segment build of stage 3 and the walk write-back register
   * - ``hn_prp_engine_ctx``
     - Request select, context RAM (one port, one row per tag), generation
       check and answer of firmware requests, stage 1 and 2 registers
   * - ``hn_prp_engine_geom``
     - Page split and list line geometry of stage 2
   * - ``hn_prp_engine_line``
     - Line states, demand marks, allocation, read queue and line events of
       a line cache, one instance in each of the two caches below
   * - ``hn_prp_engine_lines``
     - Cache of eight PRP list lines: lookup, entries, link lines and the
       list read address
   * - ``hn_prp_engine_park``
     - Twenty-four park slots for chunks that wait for a list line, a
       descriptor line, a read credit or an earlier chunk of their tag
   * - ``hn_prp_engine_order``
     - Exhaustion order of one kind of line and its first waiter, one
       instance for list lines and one for descriptor lines
   * - ``hn_prp_engine_func_order``
     - Wait order of the park slots whose chunks wait for read slots, one
       list per function
   * - ``hn_prp_engine_read_order``
     - Wait order of the first waiters of their functions that are short of
       the read slots of all functions
   * - ``hn_prp_engine_walk``
     - SGL walk step and descriptor lines of stage 3
   * - ``hn_prp_engine_sgl``
     - SGL walk state, decode of the row in stage 2, one walk step a cycle
   * - ``hn_prp_engine_desc``
     - Cache of eight descriptor lines: lookup, descriptors, cursors and the
       descriptor read address
   * - ``hn_prp_engine_port``
     - List read port shared by both kinds of line, read slot credits,
       back-end room strobe
   * - ``hn_prp_engine_out``
     - Start queue and segment queue, four entries each
   * - ``hn_prp_engine_pkg``
     - Context row and request types, park, line and sequence widths

A context row holds the fields below. The row is written whole, by the
tracker's ``ctx`` and by the walk write-back. An SGL row reuses the PRP
fields for its walk state, as the last column gives.

.. list-table:: Context row (237 bits)
   :header-rows: 1
   :widths: 16 8 38 38

   * - Field
     - Bits
     - PRP content
     - SGL content
   * - ``gen``
     - 4
     - Tag generation, checked against firmware requests
     - As PRP
   * - ``func``
     - 6
     - Function, for the fence and the list reads
     - As PRP
   * - ``sgl``
     - 1
     - 0
     - 1
   * - ``prp1``
     - 64
     - PRP1
     - Address of the current descriptor's next byte (SGL1 bytes 7:0 until
       the first walk)
   * - ``prp2``
     - 64
     - PRP2, replaced by the qword address of the current list line once the
       walk leaves the first line
     - Address of the next descriptor (SGL1 bytes 15:8 until the first
       walk)
   * - ``widx``
     - 10
     - Index of the first data entry of the current list line (entry 0 is
       the first page after PRP1's page)
     - Bit 9: a chunk is parked in the middle of its walk. Bits 8:0: the
       descriptors that chunk has taken.
   * - ``werr``
     - 4
     - Sticky list error. Every later list entry of the command fails with it.
     - Sticky walk error. Every later chunk of the command fails with it.
   * - ``walk.init``
     - 1
     - 0
     - SGL1 not yet decoded
   * - ``walk.len``
     - 32
     - 0
     - Bytes left in the current descriptor (0: none)
   * - ``walk.bucket``
     - 1
     - 0
     - The current descriptor is a bit bucket
   * - ``walk.left``
     - 28
     - 0
     - Descriptors left in the current segment
   * - ``walk.last_seg``
     - 1
     - 0
     - The current segment is the last one
   * - ``walk.woff``
     - 21
     - 0
     - Byte offset of the command's data that the walk has reached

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
free of a landed line by a context write or by a chunk that passes it as a
link line, or the clear of a demand mark.
Chunks that meet exhaustion are kept in an exhaustion order, in the order
in which they first met it, until each is emitted. The oldest chunk of the
order keeps the demand marks of its tag, also later while it waits for a
line it has allocated. Every other chunk that parks at exhaustion clears
them. When no chunk is the first waiter, the oldest chunk of the order that
is parked at exhaustion becomes the first waiter, and it stays so until it
stops waiting at exhaustion. While there is a first waiter, no other chunk
allocates a line, no read ahead is made, and the others that wait at
exhaustion are not replayed, so the first waiter takes the next line that
becomes free or evictable. A chunk of the order that waits for its own
read, a credit or the read bound holds back no other chunk. When the first
waiter is emitted, or stops waiting at exhaustion, the others are woken as
by a line event. The oldest chunk, holding at most two lines, is emitted,
and each chunk of the order becomes the oldest in turn.

The first waiter is parked again at exhaustion at most ``EXH_TRIES`` = 17
times (twice the eight lines, plus one) before it takes a line. While it
waits no other chunk allocates, so no line becomes pending, and each line
gives at most two line events that leave no line free or evictable: the
landing of a line that carries a demand mark, and the fall of a demand mark
while the line is pending. The event of its own park can wake it once
more. A chunk at exhaustion is offered only as the first waiter, so it
waits while the chunks of the order ahead of it that wait there take their
lines, and is parked at exhaustion at most 18 times before it takes its
own: once when it meets exhaustion and at most 17 times as the first
waiter. An assertion of ``hn_prp_engine_order`` checks the bound in every
run.

With these rules the lines of one function whose reads the host holds are
at most four: two pending, and one landed line for each tag whose next line
is pending or that is the first waiter. Four lines stay for the
other functions, and a chunk needs at most two.

A chain pointer is a list entry, so bits 11:0 of it are checked as it
lands. A nonzero page offset sets the line's next status to
``CHUNK_PRP_ERR``, and the line it names is never read. The chunk that
moves the walk past the chain writes that status to ``werr``, and every
later list entry of the command fails with it. A chunk whose second
segment needs the first entry after the chain fails that segment with the
same status.

A chain target therefore starts its list page, and only PRP2 on the last
slot of its page, with more than one entry left, names a link line: one
slot that holds the chain pointer and no data entry. Its index is that of
the first entry after the chain, which is entry 0. A link line is read on
demand only, as one beat. The chunk that needs a list entry parks on it,
and once it has landed the chunk writes the chain target back as its
current line, frees the link line and is replayed. A lookup of a data line
never matches a link line. The line after the current one always starts on
a 64-byte boundary and holds at least one entry, so it is never a link
line, and a chunk passes at most one link line. A list that chains back to
one of its own pages ends all the same, because every line the walk takes
after the link line holds at least one of the command's entries.
Assertions of ``hn_prp_engine_lines`` check that a link line is only the
first line of a list and that every landed chain target starts its page.

The walk state names the current line. A chunk uses entries of the current
line and at most the first entry of the next line. When the next chunk will
start in the next line, the context is written back with that line's address
and index. The next line is read ahead when a chunk uses the current line,
so with eight 4 KiB entries a line covers 32 KiB, far more than a read
latency of 384 cycles consumes at 32 bytes a cycle.

4. SGL walk
===========

The walk state of a tag sits in its context row, so a chunk starts from
where the previous chunk of its tag ended. Stage 2 decodes the row, and an
SGL chunk then holds stage 3 for one walk step a cycle until it ends or
parks. When the row's ``walk.init`` is set, SGL1 is decoded first. A Data
Block or Bit Bucket becomes the current descriptor, and a Segment or Last
Segment descriptor becomes the next-descriptor address with ``walk.left``
set to its length over 16 and no current descriptor. Each step does one of
the actions below, in this order of precedence.

.. list-table:: Walk step
   :header-rows: 1
   :widths: 35 65

   * - Condition
     - Action
   * - Fault recorded, or the chunk is fenced, failed or meets a sticky
       error
     - Emit the closing segment (section 6) and end the chunk
   * - Current descriptor has bytes
     - Emit a segment of the lesser of the chunk's remaining bytes, the
       descriptor's remaining bytes and, for a data block, the bytes to the
       next 4 KiB boundary. The chunk parks instead when the segment is a
       read that needs a credit its function does not have.
   * - No current descriptor, ``walk.left`` is 0
     - Record Data SGL Length Invalid
   * - No current descriptor, 256 descriptors taken by the chunk
     - Record Invalid Number of SGL Descriptors
   * - No current descriptor, line pointer set
     - Take the descriptor at the pointer, check it, and make it the current
       descriptor or, for a Segment or Last Segment descriptor, the new
       next-descriptor address
   * - No current descriptor, no line pointer
     - Look up the next-descriptor address in the descriptor lines. A landed
       line sets the pointer for the next cycle. A pending line, or a line
       allocated now, parks the chunk until it lands. Without a line the
       chunk parks at the read bound or at exhaustion.

A Bit Bucket taken in a transfer from the host gets no bytes, so it is
skipped like a zero-length Data Block. The chunk's descriptor count includes
every descriptor taken, zero-length blocks and Segment descriptors
included. A chunk ends when its last byte is emitted, and the row is then
written back with the walk offset at the chunk's end. A chunk that parks in
the middle of its walk writes the row back with ``widx`` bit 9 set, and
when it is replayed it continues from the offset in the row. Its earlier
segments stand, and its progress in the chunk is the walk offset less its
own offset.

Chunks of one tag walk in order. A later chunk of the tag waits in stage 0
while the earlier one is in stages 1 to 3 or the write-back register, and
parks behind it when it is parked. An assertion checks that a chunk that
starts its walk finds the walk offset equal to its own offset, or, when it
resumes its own walk, within its bytes.

The 64-bit arithmetic is split across stages. Stage 2 computes the page
number plus one of the current descriptor and its length above bit 10
less one. A step adds only the low 12 bits of the address and the low 10
bits of the length, and takes the high part from those two values when a
carry or borrow leaves the low part. A chunk of at most 512 bytes crosses
at most one 4 KiB boundary and one 1 KiB length boundary of one
descriptor, and a descriptor taken in the step is given its own values
there. The next-descriptor address after a taken descriptor comes from its
line, which keeps its base page and the page after it.

5. Descriptor lines
===================

Eight lines hold up to four descriptors each, 104 bits a descriptor
(address, length and identifier). A line starts at the next descriptor's
own address and holds the lesser of four descriptors and ``walk.left``. It
is read from the 32-byte beat of its first byte to the beat of its last,
one to three beats, as two bursts with the same ID when it crosses 4 KiB.
Its reads use ID ``{MID_PRP, 2'b10, line}``, so their R beats are told from
PRP list lines by ID bit 4. A line keeps a cursor, the address of its first
descriptor not yet taken, and the lookup compares the tag and the cursor.
A line whose last descriptor is taken, or whose Segment descriptor is taken,
is freed.

A demand allocation takes a free line, or else a landed line that no
parked chunk waits for and that the walk does not point at. Such a line is
evicted and read again when needed. The next line is read ahead, into a
free line only, in the cycle after the walk takes the last descriptor of a
line when the segment has more descriptors and the transfer needs bytes
past the one taken. The bound of two list reads per function counts PRP
list lines and descriptor lines together, from allocation until the last R
beat or the fence drop. A chunk that finds no line parks until the next
descriptor line event: a line lands, is dropped or cut by the fence, is
freed, or loses its demand mark.

Chunks at descriptor line exhaustion keep an exhaustion order of their own,
with the rules and the bound of section 3. A chunk keeps no demand marks at
exhaustion, because the walk needs one line at a time, and while there is a
first waiter no descriptor line is read ahead.

The lines of a tag are freed, and those still pending marked stale, when
the tag's context is written, when a chunk of the tag closes with an error
or the fence, and when a chunk ends at the command's total length. A stale
line is freed when its last beat lands and is never found by a lookup. A
fenced line read is dropped before its first burst is presented, or cut
after its first burst, and the descriptors of a cut line fail with
``CHUNK_FENCED``. An error response marks the descriptors whose bytes came
in that beat, and taking one fails the chunk with ``CHUNK_DATA_ERR``.

6. Segments, credits and room
=============================

Every segment carries its chunk's handle, its offset in the chunk's buffer
and the chunk's first and last flags. An SGL chunk has one or more
segments, each within one data block and one 4 KiB page, or within one bit
bucket. The segments of an SGL chunk are shown in the table below.

.. list-table:: SGL segments
   :header-rows: 1
   :widths: 30 18 12 40

   * - Segment
     - ``haddr``
     - ``bucket``
     - ``skip``
   * - Data block part
     - Host address
     - 0
     - ``CHUNK_OK``
   * - Bit bucket part, toward the host
     - 0
     - 1
     - ``CHUNK_OK``
   * - Closing segment, with ``last`` set, covering the chunk's remaining
       bytes
     - 0
     - 0
     - The fault, fence or sticky status

A chunk that fails before it emits anything has just the closing segment,
which then covers the whole chunk. Segments of one tag leave in walk order.

A read segment that moves data (``DIR_FROM_HOST``, ``skip`` of
``CHUNK_OK``, not a bucket) holds a read slot credit from its push into the
segment queue until the data mover returns it on ``rd_credit``, which it
does when the segment ends there. The engine counts these segments per
function and in all. A segment of function f is pushed only while f's
count is below the read limit L and the count of all is below
``READ_SLOTS`` (32). L is ``cfg_read_func_limit``, where 0 and every value
above 32 stand for 32. The limit is registered, so a change applies one
cycle later. A PRP chunk reserves both of its segments before their status
is known and parks when they do not fit. At a limit of 1 two segments
never fit, so a split read chunk passes its first segment alone, parks
with ``half`` set in its request and passes only its second segment when it
replays. The write-back of the walk waits for the second segment. An SGL
step parks its chunk when the segment it would emit does not fit. A limit
lowered below a function's count leaves the count as it is, and the
function passes no read segment until it is below the new limit. A chunk
without a read segment, a fenced or failed one among them, is never short,
also while its function's count stands above a lowered limit.

Chunks that wait for read slots are kept in the wait order of their
function (``hn_prp_engine_func_order``), one list of park slots per
function in the order in which their chunks began to wait. The park slots
share one next pointer each, and each function has a tail and a flag that
its list holds a chunk. A chunk joins the tail of its function's list when
it parks short of its function's slots or of the slots of all functions.
Every other chunk of the function that reaches S3 with a read segment while
the list holds a chunk, new or replayed, parks and joins the tail as well,
so no chunk of a function that begins to wait later passes a read segment
while an earlier one waits. A request of a tag that has a parked chunk
parks behind it in the tag order (section 8) without joining the list, and
joins at the tail only when it is replayed after that chunk has left, so
the chunks of one command pass in order and each begins to wait once the
one before it has passed. Only the first chunk of a list, the first waiter, is offered for
replay, after a credit of its function or when the waiter before it
leaves. The first waiter leaves when its read segments have passed, or
when it parks for another reason (a list or descriptor line, the list read
bound), and a chunk that comes back joins at the tail. A split chunk that
passed its first half at a limit of 1 stays first, as does an SGL chunk
that parks again for a credit in the middle of its walk. S3 reads the flag
of its chunk's function and the first waiter bit of its chunk's park slot
from flops, in parallel with the credit counts. The lists of two functions
never meet, so a function never waits for the limit of another.

A first waiter that is short only of the read slots of all functions also
joins the read slot order (``hn_prp_engine_read_order``), a list of park
slots kept in the order in which their chunks joined it. That order
therefore holds at most one chunk of each function. Only its first chunk, the head, is
offered for replay, after any credit or when the previous head leaves.
Every other chunk that reaches S3 with a read segment, new or replayed,
counts the head's need of slots (1 or 2) as taken from the 32, and from its
function's limit when it belongs to the head's function. A first waiter
that does not fit with that count joins the order at its tail. The head
leaves when it passes, or when it parks for another reason (its function's
limit, a list line), and a chunk that comes back joins at the tail. Chunks
that move no data, write chunks and SGL steps that take descriptors never
count the head's need, and a chunk at its own function's limit waits only
in its function's order, so the read slot order never holds slots for a
function that cannot use them. The head's park slot, function and need are
kept in flops, so S3 only compares its chunk's park slot and function with
them.

The bounds of both orders follow from the rules above. The table below
gives them, with the assertions that check them in every run.

.. list-table:: Read slot wait bounds
   :header-rows: 1
   :widths: 34 40 26

   * - Waiter
     - Bound
     - Assertion
   * - First waiter of its function, short of the function's slots
     - Passes the limit at its first replay after 2 credits of its function
       since it became first, last parked or last passed a segment
     - ``a_func_order_bound``
   * - Chunk of a function whose list holds a chunk
     - Passes no read segment unless it is the first waiter
     - ``a_func_no_pass``
   * - Head of the read slot order
     - Passes at its first replay after 2 credits of any function since it
       became the head, last parked or last passed a segment
     - ``a_order_bound``

No chunk of its function that begins to wait later passes a waiting
chunk, and the chunks ahead of it add no more to its function's count than
their own read segments. A PRP chunk that begins to wait with k PRP chunks
of its function ahead of it therefore passes its function's limit after at
most 2(k + 1) credits of that function since it began to wait. The room bits keep at most eight back-end chunks of a
function in the engine, and firmware adds at most one, so k is at most 8
and the bound at most 18 credits. An SGL chunk ahead counts one credit for
each of its read segments instead of two, and an SGL waiter needs one for
each of its own. When the chunk is then short of the slots of all, it
waits for at most one head of each other function in the read slot order,
each of which passes after two credits of any function and one replay once
it leads the order. A limit lowered below a function's count adds the
excess to the function's bound, and ``a_func_order_bound`` is left out for
that function until it passes a read segment or its count falls to 0.

A first waiter that waits for a credit always has one due, of its
function, or of any function as the head of the read slot order, and the
chunks behind it are woken when it leaves. An assertion
checks that every such wait ends in a replay.

Each count is 0 when a function reset ends, because the fence falls only
after the function's chunks have ended in the data mover. An assertion
checks this at the fall of the fence, and others check that no count
underflows or is pushed past its bound. The engine does not report idle
while any credit is due (section 11).

The engine sends one ``room_free`` strobe, with the function, for every
back-end request, in the cycle after its last segment leaves the segment
queue for the data mover. The strobe of a stray request has
``room_free_stray`` set and function 0. Firmware requests send none. One park slot is
kept for firmware's transfer, so a back-end request enters stage 1 only
while two more park slots are free than new requests are in stages 1 to 3.
The room bits keep the back-end places at 20 (``ROOM_TOTAL``), and each
parked or new back-end chunk holds one. Firmware holds at most one slot or
one new request. A back-end request offered under the room bits therefore
finds at least 24 - 19 - 1 = 4 free slots against at most 3 new requests
ahead of it, and S0 never holds it back for want of a slot. The free count
is kept in a register, because stage 3 takes or frees at most one slot a
cycle.
The ports of the engine beyond those of the PRP walk are listed below.

.. list-table:: Room and credit ports
   :header-rows: 1
   :widths: 28 10 62

   * - Port
     - Direction
     - Content
   * - ``room_free_o``, ``room_free_func_o``
     - out
     - One-cycle strobe and function, from a register, once per back-end
       request
   * - ``room_free_stray_o``
     - out
     - Set with the strobe of a request that the tracker forwarded stray,
       whose function is then 0
   * - ``rd_credit_i``, ``rd_credit_func_i``
     - in
     - One-cycle strobe and function from the data mover, once per read
       segment with DMA that has ended (its read slot freed, or dropped
       without a slot)
   * - ``cfg_read_func_limit_i``
     - in
     - Read limit L, the 6-bit ``FW_SLOT_LIMIT.READ_FUNC`` level that the
       data mover also takes

7. Pipeline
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
       for the turn rule of section 8). Read or write the context RAM. A
       stray request reads no row.
   * - S1
     - Context available. Check a firmware request's generation and answer
       it, and push its ``chunk_start``. Sample the function's fence and
       register the context row, or a blank row for a stray request.
   * - S2
     - Compute pages, lengths, entries and the current line's geometry from
       the registered row, or decode the SGL walk state.
   * - S3
     - Look up the current and next line, then emit the chunk to the segment
       queue, or park it and allocate the missing line. Queue a read-ahead
       line and the walk write-back. An SGL chunk takes one walk step a
       cycle here (section 4).

The context row is registered in S1 and no arithmetic is done on the RAM
output, because that output arrives late through the RAM wrapper's read-hold
multiplexer. A request waits in S0 while its tag is in S1 to S3 or in the
write-back register, so chunks of one tag enter at most once every four
cycles, or every five when the walk is written back. Every SGL chunk that
walks is written back. An SGL chunk emits its first segment in the cycle it
reaches S3 when the current descriptor in its row holds its first bytes,
and one segment a cycle after that. Taking a descriptor from a landed line
costs one cycle, and finding the line one more.

Up to three new requests can be in S1 to S3, and each of them may park in
S3. With twenty-four park slots and one kept for firmware, one back-end
request still enters every cycle while nineteen chunks are parked.

A firmware chunk's segments leave the segment queue only after its
``chunk_start`` has been taken. ``chunk_start`` leaves in the order of
acceptance, segments in the order of emission, which differ when a chunk is
parked. A back-end request needs no place in the start queue.

8. Ordering and collisions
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
       only as the first waiter of the exhaustion order (section 3).
   * - Descriptor line exhaustion
     - The chunk parks until a descriptor line event and is offered only as
       the first waiter of the descriptor exhaustion order (section 5).
   * - Function at its list read bound
     - The chunk parks until a read of its function ends and clears the
       demand marks of its tag. A newer chunk of the function may take the
       read that frees first.
   * - Chunk short of its function's read slots, or with a read segment
       while its function has a waiter
     - The chunk joins its function's wait order, and only the first waiter
       of each function is replayed (section 6).
   * - First waiter short of the read slots of all functions
     - The chunk joins the read slot order as well, and no newer chunk takes
       the slots that the head of the order needs (section 6).
   * - Replay offer
     - A parked chunk is offered only when every line it waits for has
       landed, or, when it parked without a line, after the end of a read of
       its function (read bound) or a line event (exhaustion) since it
       parked. It takes no S0 cycle before that. Line events are
       registered and wake the slots one cycle after they occur.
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
generation does not match or the tag is not live. The tracker's live bit of
the tag (``tag_live_i``) is sampled into S1 with the request, through a
multiplexer of ``NUM_TAGS`` inputs from the tracker's flops. A refused request produces nothing else. The tracker writes the context of a freed admin tag again with the next
generation and both PRPs 0, so a late request that names the old generation
is refused.

9. Held list reads
==================

A list read whose R beats the host holds keeps the line pending and the
chunks that wait for it parked. The parts of the engine are affected as
listed below. The room bits of the back-end port hold the function to 8
requests that the engine has taken and not yet emitted, so at most 8 of its
chunks are parked, and no request of another function waits for the held
read.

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
       held. Only the first waiter of an exhaustion order is also woken by
       line events of other functions.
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
engine cannot take holds every request behind it. The room bits of the
back-end port, counted by the tracker from ``room_free``, keep one function
at eight places (``ROOM_FUNC``) and all functions at twenty, so the
requests of a held function cannot fill the park slots. Descriptor line reads held by the host
behave as PRP list reads: the chunk waiting for the line, and the later
chunks of its tag, stay parked and take no S0 cycles until the line lands.

A chunk of the exhaustion order that waits for its own held read is not a
waiter at exhaustion, so the chunks behind it in the order are served in
turn while the read is held.

Held reads of two functions at once can pin all eight lines, and list
chunks of the other functions then wait for them at exhaustion. Chunks
without a list still pass until those waiting chunks fill the park slots.

10. Errors and fence
====================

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
   * - Back-end request with ``stray`` set (``failed`` is set too)
     - One segment of the whole chunk with ``CHUNK_STRAY``, also when a
       function is fenced
   * - PRP1 bits 1:0 not zero
     - ``CHUNK_PRP_ERR`` for every segment of the command
   * - PRP2 used as a page with a nonzero offset
     - ``CHUNK_PRP_ERR``
   * - PRP2 as a list pointer with bits 2:0 not zero
     - ``CHUNK_PRP_ERR`` for every list entry
   * - Chain pointer with bits 11:0 not zero
     - ``CHUNK_PRP_ERR`` for every entry after it, and the page it names
       is not read
   * - List entry with a nonzero offset
     - ``CHUNK_PRP_ERR``, and every later list entry of the command
   * - Error response on a list read
     - ``CHUNK_DATA_ERR``, and every later list entry of the command
   * - Function fenced when a line read would be presented
     - The read is dropped and every entry of the line is ``CHUNK_FENCED``

A stray request names a tag that holds no command, so the row of its tag
belongs to an earlier command of any kind, or to none since reset. The
request reads no row. S1 registers a blank row in its place, with function
0, both PRPs 0, the SGL bit clear, no walk state and no fence, and with
``failed`` set the chunk takes the direct PRP path. It therefore reads no
list or descriptor, loads no SGL walk, needs no read credit and writes
nothing back, so the command that holds the tag before or after it keeps
its walk. S3 emits a single segment for the whole chunk, with ``haddr``,
``buf_off`` and the function 0, ``first`` and ``last`` set and ``skip`` =
``CHUNK_STRAY``. A stray request still waits in S0 and parks behind the
chunks of its tag like any request. Assertions check the blank row, the
direct path, the absent write-back and the function 0 of its strobe.

The SGL faults give the statuses below. A fault closes the chunk that met
it with the closing segment, is kept in ``werr``, and fails every later
chunk of the tag with one segment of that status.

.. list-table:: SGL statuses
   :header-rows: 1
   :widths: 60 40

   * - Condition
     - Segment status
   * - Descriptor of type 4h to Fh or with a subtype other than 0h, SGL1
       included
     - ``CHUNK_SGL_TYPE``
   * - Segment or Last Segment descriptor with an address not a multiple of
       8, a length of 0 or not a multiple of 16, not last in its segment, or
       in the last segment
     - ``CHUNK_SGL_SEG``
   * - Data Block with address or length not a multiple of 4, Bit Bucket
       with length not a multiple of 4
     - ``CHUNK_SGL_GRAN``
   * - A 257th descriptor needed by one chunk
     - ``CHUNK_SGL_NUM``
   * - Bytes needed past the last descriptor of the SGL
     - ``CHUNK_SGL_LEN``
   * - Error response on the beat of a descriptor taken
     - ``CHUNK_DATA_ERR``
   * - Descriptor of a line cut by the fence, or chunk fenced in S1
     - ``CHUNK_FENCED``

11. Idle
========

``idle_o`` is high when no request is in S1, S2, S3 or the write-back
register, no chunk is parked, no line read of either kind is queued or
outstanding, the start and segment queues are empty, no ``room_free``
strobe and no registered line event is due, and every passed read segment
has returned its credit. The top masks ``rd_credit`` with the engine's
clock enable, so a credit due while the clock is stopped would be lost.
Landed lines may stay cached while idle.

12. Not built
=============

The engine does not check that a chunk
lies within the command's total length beyond the list entry count. The
walk does not forward its state from one chunk to the next chunk of its tag
in the pipeline. The next chunk reads the row after the write-back, so
chunks of one SGL tag start at most once every five cycles.
